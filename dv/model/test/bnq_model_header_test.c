#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "bnq_regs.h"

#include "../bnq_model.h"

static int checks, failures;
static long long cycle = 10;

static void check(const char *what, unsigned addr, long long got, long long want) {
  checks++;
  if (got != want) {
    failures++;
    if (failures <= 40) printf("FAIL %s at 0x%05X: got 0x%llX, want 0x%llX\n", what, addr, got, want);
  }
}

/* ENGINE ACCESS */
static int eng_write(void *m, unsigned addr, uint32_t data) { return bnq_model_apb_write(m, cycle++, (int)addr, (int)data); }

static uint32_t eng_read(void *m, unsigned addr, int *err) {
  int data = 0;
  *err = bnq_model_apb_read(m, cycle++, (int)addr, &data);
  return (uint32_t)data;
}

static uint32_t eng_read_ok(void *m, unsigned addr, const char *what) {
  int err;
  uint32_t v = eng_read(m, addr, &err);
  check(what, addr, err, 0);
  return v;
}

/* HEADER REGISTERS */
#define MAX_FIELDS 8

/* Each field is its macro applied to all ones, so it holds the field's bits as the header places them. */
typedef struct {
  char name[32];
  unsigned addr;
  uint32_t reset;
  uint32_t fields[MAX_FIELDS];
} reg_t;

static reg_t rw_regs[128];
static int rw_count;

static reg_t *rw_add(const char *name, unsigned addr, uint32_t reset) {
  reg_t *r = &rw_regs[rw_count++];
  memset(r, 0, sizeof(*r));
  snprintf(r->name, sizeof(r->name), "%s", name);
  r->addr = addr;
  r->reset = reset;
  return r;
}

static void rw_table(void) {
  reg_t *r;
  char name[32];
  r = rw_add("MODE", BNQ_REG_MODE, BNQ_MODE_RESET);
  r->fields[0] = BNQ_MODE_RATE(~0u);
  r->fields[1] = BNQ_MODE_FMT(~0u);
  r = rw_add("AGC", BNQ_REG_AGC, BNQ_AGC_RESET);
  r->fields[0] = BNQ_AGC_EN;
  r->fields[1] = BNQ_AGC_SHIFT(~0u);
  r->fields[2] = BNQ_AGC_INIT(~0u);
  r = rw_add("AGC_TARGET", BNQ_REG_AGC_TARGET, BNQ_AGC_TARGET_RESET);
  r->fields[0] = BNQ_AGC_TARGET(~0u);
  r = rw_add("EQ", BNQ_REG_EQ, BNQ_EQ_RESET);
  r->fields[0] = BNQ_EQ_NTAPS(~0u);
  r->fields[1] = BNQ_EQ_ADAPT_EN;
  r->fields[2] = BNQ_EQ_ADAPT_BLK(~0u);
  r->fields[3] = BNQ_EQ_CMA_BLOCKS(~0u);
  r->fields[4] = BNQ_EQ_MU_CMA(~0u);
  r->fields[5] = BNQ_EQ_MU_DD(~0u);
  r = rw_add("CMA_R", BNQ_REG_CMA_R, BNQ_CMA_R_RESET);
  r->fields[0] = BNQ_CMA_R(~0u);
  r = rw_add("DD", BNQ_REG_DD, BNQ_DD_RESET);
  r->fields[0] = BNQ_DD_EN;
  r->fields[1] = BNQ_DD_HOLD(~0u);
  r->fields[2] = BNQ_DD_THR(~0u);
  r = rw_add("SING", BNQ_REG_SING, BNQ_SING_RESET);
  r->fields[0] = BNQ_SING_EN;
  r->fields[1] = BNQ_SING_THR(~0u);
  r = rw_add("CPR", BNQ_REG_CPR, BNQ_CPR_RESET);
  r->fields[0] = BNQ_CPR_BPS_P(~0u);
  r->fields[1] = BNQ_CPR_BPS_N(~0u);
  r->fields[2] = BNQ_CPR_DEC_SHIFT(~0u);
  r->fields[3] = BNQ_CPR_FD_EN;
  r->fields[4] = BNQ_CPR_FD_BLK(~0u);
  r->fields[5] = BNQ_CPR_FD_KI(~0u);
  r->fields[6] = BNQ_CPR_FD_KP(~0u);
  r = rw_add("SLIP", BNQ_REG_SLIP, BNQ_SLIP_RESET);
  r->fields[0] = BNQ_SLIP_THR(~0u);
  r = rw_add("NCO_F0", BNQ_REG_NCO_F0, BNQ_NCO_F0_RESET);
  r->fields[0] = BNQ_NCO_F0(~0u);
  r = rw_add("OUTP", BNQ_REG_OUTP, BNQ_OUTP_RESET);
  r->fields[0] = BNQ_OUTP_SHIFT(~0u);
  r->fields[1] = BNQ_OUTP_MLP_EN;
  r->fields[2] = BNQ_OUTP_MLP_BANK(~0u);
  for (unsigned b = 0; b < 2; b++) {
    snprintf(name, sizeof(name), "SHAPE0 bank %u", b);
    r = rw_add(name, BNQ_REG_SHAPE0(b), BNQ_SHAPE_RESET);
    r->fields[0] = BNQ_SHAPE0_WIN(~0u);
    r->fields[1] = BNQ_SHAPE0_NL(~0u);
    r->fields[2] = BNQ_SHAPE0_H1(~0u);
    r->fields[3] = BNQ_SHAPE0_H2(~0u);
    r->fields[4] = BNQ_SHAPE0_H3(~0u);
    snprintf(name, sizeof(name), "SHAPE1 bank %u", b);
    r = rw_add(name, BNQ_REG_SHAPE1(b), BNQ_SHAPE_RESET);
    r->fields[0] = BNQ_SHAPE1_SH1(~0u);
    r->fields[1] = BNQ_SHAPE1_SH2(~0u);
    r->fields[2] = BNQ_SHAPE1_SH3(~0u);
    r->fields[3] = BNQ_SHAPE1_SHO(~0u);
    r->fields[4] = BNQ_SHAPE1_ACT(~0u);
    r->fields[5] = BNQ_SHAPE1_INSH(~0u);
  }
  r = rw_add("IRQ_EN", BNQ_REG_IRQ_EN, BNQ_IRQ_EN_RESET);
  r->fields[0] = BNQ_ERR_ALL;
  r = rw_add("MON_CTRL", BNQ_REG_MON_CTRL, BNQ_MON_RESET);
  r->fields[0] = BNQ_MON_BLK(~0u);
}

/* RW FIELDS */
/* Every field alone at all ones and at its lowest bit, then all ones for the union of the fields. */
static void check_rw(void *m, const reg_t *r) {
  char what[96];
  uint32_t all = 0;
  snprintf(what, sizeof(what), "%.31s reset", r->name);
  check(what, r->addr, eng_read_ok(m, r->addr, what), r->reset);
  for (int i = 0; i < MAX_FIELDS && r->fields[i]; i++) {
    uint32_t f = r->fields[i], low = f & -f;
    check("field overlaps another", r->addr, all & f, 0);
    all |= f;
    snprintf(what, sizeof(what), "%.31s field %d at ones", r->name, i);
    check(what, r->addr, eng_write(m, r->addr, f), 0);
    check(what, r->addr, eng_read_ok(m, r->addr, what), f);
    snprintf(what, sizeof(what), "%.31s field %d lowest bit", r->name, i);
    eng_write(m, r->addr, low);
    check(what, r->addr, eng_read_ok(m, r->addr, what), low);
  }
  snprintf(what, sizeof(what), "%.31s all fields", r->name);
  eng_write(m, r->addr, 0xFFFFFFFFu);
  check(what, r->addr, eng_read_ok(m, r->addr, what), all);
  eng_write(m, r->addr, r->reset);
}

static void test_rw(void *m) {
  for (int i = 0; i < rw_count; i++) check_rw(m, &rw_regs[i]);

  check("ERR_ALL is the union of the ERR bits", BNQ_REG_ERR, BNQ_ERR_ALL,
        BNQ_ERR_OVERRUN | BNQ_ERR_LATE | BNQ_ERR_CMT_RANGE | BNQ_ERR_CMT_BUDGET | BNQ_ERR_CMT_BUSY | BNQ_ERR_SAT |
            BNQ_ERR_SLIP | BNQ_ERR_SING | BNQ_ERR_SHORT | BNQ_ERR_APB);

  for (unsigned f = 0; f < 4; f++)
    for (unsigned k = 0; k < BNQ_TAPS; k++) {
      unsigned a = BNQ_REG_TAP(f, k);
      check("tap reset", a, eng_read_ok(m, a, "tap reset"), BNQ_TAP_RESET(f, k));
      eng_write(m, a, BNQ_TAP_VALUE(~0u, 0));
      check("tap I", a, eng_read_ok(m, a, "tap I"), BNQ_TAP_VALUE(~0u, 0));
      eng_write(m, a, BNQ_TAP_VALUE(0, ~0u));
      check("tap Q", a, eng_read_ok(m, a, "tap Q"), BNQ_TAP_VALUE(0, ~0u));
      eng_write(m, a, 0xFFFFFFFFu);
      check("tap both", a, eng_read_ok(m, a, "tap both"), BNQ_TAP_VALUE(~0u, ~0u));
      eng_write(m, a, BNQ_TAP_RESET(f, k));
    }

  for (unsigned b = 0; b < 2; b++)
    for (unsigned w = 0; w < BNQ_BANK_WORDS; w++)
      for (unsigned i = 0; i < BNQ_BANK_LANES; i++) {
        unsigned a = BNQ_REG_BANK(b, w, i);
        uint32_t v = 0x9E3779B9u * (a + 1);
        check("bank write", a, eng_write(m, a, v), 0);
        check("bank read", a, eng_read_ok(m, a, "bank read"), v);
      }
}

/* RO REGISTERS */
static void check_ro(void *m, const char *name, unsigned addr, uint32_t reset) {
  check(name, addr, eng_read_ok(m, addr, name), reset);
  check(name, addr, eng_write(m, addr, 0xFFFFFFFFu), 0);
  check(name, addr, eng_read_ok(m, addr, name), reset);
}

static void test_ro(void *m) {
  check_ro(m, "ID", BNQ_REG_ID, BNQ_ID_VALUE);
  check_ro(m, "LATENCY", BNQ_REG_LATENCY, BNQ_LATENCY_VALUE);
  check_ro(m, "VERSION", BNQ_REG_VERSION, BNQ_VERSION_VALUE);
  check("VERSION major", BNQ_REG_VERSION, BNQ_VERSION_MAJOR(eng_read_ok(m, BNQ_REG_VERSION, "VERSION")), 1);
  check("VERSION minor", BNQ_REG_VERSION, BNQ_VERSION_MINOR(eng_read_ok(m, BNQ_REG_VERSION, "VERSION")), 0);
  check_ro(m, "STATUS", BNQ_REG_STATUS, BNQ_STATUS_RESET);
  check_ro(m, "ERR", BNQ_REG_ERR, BNQ_ERR_RESET);
  check("CTRL reset", BNQ_REG_CTRL, eng_read_ok(m, BNQ_REG_CTRL, "CTRL"), BNQ_CTRL_RESET);
  check("COMMIT reads 0", BNQ_REG_COMMIT, eng_read_ok(m, BNQ_REG_COMMIT, "COMMIT"), 0);

  static const unsigned counters[] = {BNQ_REG_CNT_OVERRUN, BNQ_REG_CNT_LATE,     BNQ_REG_CNT_SLIP_X,
                                      BNQ_REG_CNT_SLIP_Y,  BNQ_REG_CNT_SING,     BNQ_REG_CNT_SHORT,
                                      BNQ_REG_CNT_BEATS_IN, BNQ_REG_CNT_BEATS_OUT};
  for (size_t i = 0; i < sizeof(counters) / sizeof(counters[0]); i++) check_ro(m, "counter", counters[i], BNQ_CNT_RESET);
  for (int p = 0; p < BNQ_SP_N; p++) check_ro(m, "CNT_SAT", BNQ_REG_CNT_SAT(p), BNQ_CNT_RESET);

  static const unsigned monitor[] = {BNQ_REG_MON_STATUS, BNQ_REG_MON_X,      BNQ_REG_MON_Y,
                                     BNQ_REG_SNAP_U,     BNQ_REG_SNAP_THETA, BNQ_REG_SNAP_FREQ};
  for (size_t i = 0; i < sizeof(monitor) / sizeof(monitor[0]); i++) check_ro(m, "monitor", monitor[i], BNQ_MON_RESET);
  for (unsigned f = 0; f < 4; f++)
    for (unsigned k = 0; k < BNQ_TAPS; k++) check_ro(m, "tap snapshot", BNQ_REG_TAP_SNAP(f, k), BNQ_MON_RESET);

  /* the first address past each array is unmapped */
  int err;
  static const unsigned past[] = {BNQ_REG_TAP(0, BNQ_TAPS), BNQ_REG_TAP_SNAP(3, BNQ_TAPS), BNQ_REG_CNT_SAT(BNQ_SP_N),
                                  BNQ_REG_BANK(1, BNQ_BANK_WORDS, 0), BNQ_REG_SHAPE1(1) + 4u,
                                  BNQ_REG_OUTP + 4u, BNQ_REG_SNAP_FREQ + 4u};
  for (size_t i = 0; i < sizeof(past) / sizeof(past[0]); i++) {
    check("past the array reads 0", past[i], eng_read(m, past[i], &err), 0);
    check("past the array is unmapped", past[i], err, 1);
  }
  check("ERR.APB after unmapped reads", BNQ_REG_ERR, eng_read_ok(m, BNQ_REG_ERR, "ERR"), BNQ_ERR_APB);
  eng_write(m, BNQ_REG_ERR, BNQ_ERR_APB);
  check("ERR.APB cleared by W1C", BNQ_REG_ERR, eng_read_ok(m, BNQ_REG_ERR, "ERR"), 0);
}

/* STATUS, ERR, CTRL AND COUNTER BITS BY THEIR EFFECT */
static void commit(void *m) { eng_write(m, BNQ_REG_COMMIT, BNQ_COMMIT_GO | BNQ_COMMIT_RESTART); }

static void expect_err(void *m, const char *what, uint32_t want) {
  check(what, BNQ_REG_ERR, eng_read_ok(m, BNQ_REG_ERR, what), want);
  eng_write(m, BNQ_REG_ERR, want);
  check(what, BNQ_REG_ERR, eng_read_ok(m, BNQ_REG_ERR, what), 0);
}

static void beat(void *m, long long at, int sof) {
  uint32_t tdata[8] = {0};
  bnq_model_beat(m, at, tdata, sof, 0);
}

static void test_effects(void) {
  void *m = bnq_model_new();
  bnq_model_rst(m, 0);

  /* refused commits */
  eng_write(m, BNQ_REG_MODE, BNQ_MODE_RATE(3));
  commit(m);
  expect_err(m, "MODE.RATE 3 refused", BNQ_ERR_CMT_RANGE);
  eng_write(m, BNQ_REG_MODE, BNQ_MODE_RESET);
  eng_write(m, BNQ_REG_EQ, (BNQ_EQ_RESET & ~BNQ_EQ_NTAPS(~0u)) | BNQ_EQ_NTAPS(4));
  commit(m);
  expect_err(m, "even EQ.NTAPS refused", BNQ_ERR_CMT_RANGE);
  eng_write(m, BNQ_REG_EQ, BNQ_EQ_RESET);
  eng_write(m, BNQ_REG_CPR, (BNQ_CPR_RESET & ~BNQ_CPR_DEC_SHIFT(~0u)) | BNQ_CPR_DEC_SHIFT(4));
  commit(m);
  expect_err(m, "CPR.DEC_SHIFT 4 refused", BNQ_ERR_CMT_RANGE);
  eng_write(m, BNQ_REG_CPR, BNQ_CPR_RESET);

  /* bank 0 holds a shape over the mode-4 budget, bank 1 no legal shape */
  eng_write(m, BNQ_REG_SHAPE0(0), BNQ_SHAPE0_WIN(9) | BNQ_SHAPE0_NL(1) | BNQ_SHAPE0_H1(32));
  eng_write(m, BNQ_REG_OUTP, BNQ_OUTP_RESET | BNQ_OUTP_MLP_EN | BNQ_OUTP_MLP_BANK(1));
  commit(m);
  expect_err(m, "bank 1 without a shape refused", BNQ_ERR_CMT_RANGE);
  eng_write(m, BNQ_REG_OUTP, BNQ_OUTP_RESET | BNQ_OUTP_MLP_EN | BNQ_OUTP_MLP_BANK(0));
  commit(m);
  expect_err(m, "bank 0 over the mode-4 budget refused", BNQ_ERR_CMT_BUDGET);
  check("STATUS after refusals", BNQ_REG_STATUS, eng_read_ok(m, BNQ_REG_STATUS, "STATUS"), 0);

  /* accepted in mode 1 */
  eng_write(m, BNQ_REG_MODE, BNQ_MODE_RATE(BNQ_RATE_1));
  commit(m);
  check("STATUS after acceptance", BNQ_REG_STATUS, eng_read_ok(m, BNQ_REG_STATUS, "STATUS"),
        BNQ_STATUS_BUSY | BNQ_STATUS_PENDING);
  commit(m);
  expect_err(m, "commit while pending", BNQ_ERR_CMT_BUSY);
  check("tap write while BUSY", BNQ_REG_TAP(0, 0), eng_write(m, BNQ_REG_TAP(0, 0), 1), 1);
  check("pending bank write", BNQ_REG_BANK(0, 0, 0), eng_write(m, BNQ_REG_BANK(0, 0, 0), 1), 1);
  check("shape write of the pending bank", BNQ_REG_SHAPE0(0), eng_write(m, BNQ_REG_SHAPE0(0), 0), 1);
  check("other bank write", BNQ_REG_BANK(1, 0, 0), eng_write(m, BNQ_REG_BANK(1, 0, 0), 1), 0);
  expect_err(m, "locked writes", BNQ_ERR_APB);

  /* a frame start lands the set, then a third beat overruns the mode-1 input */
  long long t = cycle + 2;
  beat(m, t, 1);
  beat(m, t + 1, 0);
  beat(m, t + 2, 0);
  cycle = t + 3;
  check("mode_rate after the landing", 0, bnq_model_mode_rate(m, cycle), BNQ_RATE_1);
  uint32_t status = eng_read_ok(m, BNQ_REG_STATUS, "STATUS");
  check("STATUS.EPOCH after the landing", BNQ_REG_STATUS, status & BNQ_STATUS_EPOCH, BNQ_STATUS_EPOCH);
  check("STATUS.PENDING after the landing", BNQ_REG_STATUS, status & BNQ_STATUS_PENDING, 0);
  check("STATUS.BUSY during the reload", BNQ_REG_STATUS, status & BNQ_STATUS_BUSY, BNQ_STATUS_BUSY);
  check("CNT_OVERRUN", BNQ_REG_CNT_OVERRUN, eng_read_ok(m, BNQ_REG_CNT_OVERRUN, "CNT_OVERRUN"), 1);
  check("CNT_BEATS_IN", BNQ_REG_CNT_BEATS_IN, eng_read_ok(m, BNQ_REG_CNT_BEATS_IN, "CNT_BEATS_IN"), 3);
  expect_err(m, "overrun", BNQ_ERR_OVERRUN);
  eng_write(m, BNQ_REG_CTRL, BNQ_CTRL_CNT_CLEAR);
  check("CTRL.CNT_CLEAR reads 0", BNQ_REG_CTRL, eng_read_ok(m, BNQ_REG_CTRL, "CTRL"), 0);
  check("CNT_OVERRUN cleared", BNQ_REG_CNT_OVERRUN, eng_read_ok(m, BNQ_REG_CNT_OVERRUN, "CNT_OVERRUN"), 0);
  check("CNT_BEATS_IN cleared", BNQ_REG_CNT_BEATS_IN, eng_read_ok(m, BNQ_REG_CNT_BEATS_IN, "CNT_BEATS_IN"), 0);

  /* snapshot and datapath reset */
  eng_write(m, BNQ_REG_CTRL, BNQ_CTRL_ENABLE | BNQ_CTRL_SNAP);
  check("CTRL.SNAP reads back", BNQ_REG_CTRL, eng_read_ok(m, BNQ_REG_CTRL, "CTRL"), BNQ_CTRL_ENABLE | BNQ_CTRL_SNAP);
  check("MON_STATUS.SNAP_WAIT", BNQ_REG_MON_STATUS,
        eng_read_ok(m, BNQ_REG_MON_STATUS, "MON_STATUS") & (BNQ_MON_SNAP_WAIT | BNQ_MON_SNAP_DONE), BNQ_MON_SNAP_WAIT);
  long long set = cycle;
  eng_write(m, BNQ_REG_CTRL, BNQ_CTRL_ENABLE | BNQ_CTRL_DP_RESET);
  check("CTRL.DP_RESET", BNQ_REG_CTRL, eng_read_ok(m, BNQ_REG_CTRL, "CTRL"), BNQ_CTRL_ENABLE | BNQ_CTRL_DP_RESET);
  check("STATUS.DP_RESET", BNQ_REG_STATUS, eng_read_ok(m, BNQ_REG_STATUS, "STATUS") & BNQ_STATUS_DP_RESET,
        BNQ_STATUS_DP_RESET);
  check("SNAP_WAIT dropped by the datapath reset", BNQ_REG_MON_STATUS,
        eng_read_ok(m, BNQ_REG_MON_STATUS, "MON_STATUS") & BNQ_MON_SNAP_WAIT, 0);
  eng_write(m, BNQ_REG_CTRL, BNQ_CTRL_ENABLE);
  cycle = set + 258;
  check("STATUS.DP_RESET in the drain", BNQ_REG_STATUS, eng_read_ok(m, BNQ_REG_STATUS, "STATUS") & BNQ_STATUS_DP_RESET,
        BNQ_STATUS_DP_RESET);
  check("STATUS.DP_RESET after the drain", BNQ_REG_STATUS,
        eng_read_ok(m, BNQ_REG_STATUS, "STATUS") & BNQ_STATUS_DP_RESET, 0);
  bnq_model_free(m);
}

/* TEST CHIP */
/* The test-chip model takes AXI bursts through its checking calls, and bnq_tc_reg gives the register state. */
static long long tc_cycle = 10;

static void tc_messages(void *tc) {
  const char *msg;
  while (*(msg = bnq_tc_message(tc))) {
    failures++;
    if (failures <= 40) printf("FAIL test-chip model: %s\n", msg);
  }
}

static void tc_run_to(void *tc, long long until) {
  while (tc_cycle < until) bnq_tc_step(tc, tc_cycle++);
  tc_messages(tc);
}

static uint32_t tc_reg(void *tc, unsigned addr) { return (uint32_t)bnq_tc_reg(tc, (int)(addr - BNQ_TC_REGS)); }

/* One 4-byte INCR beat, answered before the call returns, with the value shown two cycles on. */
static int tc_write(void *tc, unsigned addr, uint32_t data) {
  uint32_t beat_data[2] = {0, 0};
  int half = (addr >> 2) & 1;
  beat_data[half] = data;
  int resp = bnq_tc_aw(tc, tc_cycle, 1, (int)addr, 0, 2, 1);
  bnq_tc_w(tc, tc_cycle, beat_data, 0xF << (4 * half), 1);
  tc_run_to(tc, tc_cycle + 3);
  bnq_tc_b(tc, tc_cycle, 1, resp);
  tc_run_to(tc, tc_cycle + 1);
  return resp;
}

/* A 4-byte read whose beat carries the register state, so the model checks it against its history. */
static int tc_read_resp(void *tc, unsigned addr) {
  uint32_t lane[2];
  unsigned base = addr & ~7u;
  int resp = bnq_tc_ar(tc, tc_cycle, tc_cycle, 2, (int)addr, 0, 2, 1);
  tc_run_to(tc, tc_cycle + 2);
  for (int half = 0; half < 2; half++)
    lane[half] = base + 4u * half < BNQ_TC_REG_SLICE + 4u && resp == 0 ? tc_reg(tc, base + 4u * half) : 0;
  checks++;
  if (bnq_tc_r(tc, tc_cycle, 2, lane, resp, 1)) {
    failures++;
    printf("FAIL test-chip read at 0x%05X\n", addr);
  }
  tc_run_to(tc, tc_cycle + 1);
  return resp;
}

/* ones is the all-ones write, which for TC_CTRL leaves RUN clear */
static void tc_rw(void *tc, const char *name, unsigned addr, const uint32_t *fields, int n, uint32_t ones) {
  char what[96];
  uint32_t all = 0;
  for (int i = 0; i < n; i++) {
    uint32_t f = fields[i];
    check("field overlaps another", addr, all & f, 0);
    all |= f;
    snprintf(what, sizeof(what), "%s field %d", name, i);
    check(what, addr, tc_write(tc, addr, f), 0);
    check(what, addr, tc_reg(tc, addr), f);
    tc_write(tc, addr, f & -f);
    check(what, addr, tc_reg(tc, addr), f & -f);
  }
  snprintf(what, sizeof(what), "%s all fields", name);
  tc_write(tc, addr, ones);
  check(what, addr, tc_reg(tc, addr), all);
  tc_write(tc, addr, BNQ_TC_RESET);
}

static void test_tc(void) {
  void *tc = bnq_tc_new();
  bnq_tc_rst(tc, 0);
  tc_run_to(tc, tc_cycle);

  static const unsigned regs[] = {BNQ_TC_REG_CTRL,  BNQ_TC_REG_LEN,   BNQ_TC_REG_SKIP,  BNQ_TC_REG_STATUS,
                                  BNQ_TC_REG_ERR_X, BNQ_TC_REG_ERR_Y, BNQ_TC_REG_COUNT, BNQ_TC_REG_CAPT,
                                  BNQ_TC_REG_SLICE};
  for (size_t i = 0; i < sizeof(regs) / sizeof(regs[0]); i++) {
    check("test-chip register reset", regs[i], tc_reg(tc, regs[i]), BNQ_TC_RESET);
    check("test-chip register read OKAY", regs[i], tc_read_resp(tc, regs[i]), 0);
  }
  check("past TC_SLICE is unmapped", BNQ_TC_REG_SLICE + 4u, tc_read_resp(tc, BNQ_TC_REG_SLICE + 4u), 3);
  check("last playback beat is mapped", BNQ_TC_PLAY, tc_read_resp(tc, BNQ_TC_PLAY + 32u * (BNQ_TC_BEATS - 1u)), 0);
  check("last capture word is mapped", BNQ_TC_CAPT, tc_read_resp(tc, BNQ_TC_CAPT + 32u * (BNQ_TC_BEATS - 1u)), 0);

  /* RW fields; a write with RUN clear starts nothing */
  uint32_t ctrl[] = {BNQ_TC_CTRL_CAPTURE, BNQ_TC_CTRL_COMPARE, BNQ_TC_CTRL_LOOPS(~0u)};
  uint32_t len[] = {BNQ_TC_LEN(~0u)};
  uint32_t skip[] = {BNQ_TC_SKIP(~0u)};
  uint32_t slice[] = {BNQ_TC_SLICE_SHIFT(~0u), BNQ_TC_SLICE_FMT(~0u)};
  tc_rw(tc, "TC_CTRL", BNQ_TC_REG_CTRL, ctrl, 3, ~BNQ_TC_CTRL_RUN);
  tc_rw(tc, "TC_LEN", BNQ_TC_REG_LEN, len, 1, ~0u);
  tc_rw(tc, "TC_SKIP", BNQ_TC_REG_SKIP, skip, 1, ~0u);
  tc_rw(tc, "TC_SLICE", BNQ_TC_REG_SLICE, slice, 2, ~0u);
  check("TC_STATUS after RW writes", BNQ_TC_REG_STATUS, tc_reg(tc, BNQ_TC_REG_STATUS), 0);

  /* read-only registers keep their value */
  for (size_t i = 3; i < 8; i++) {
    check("test-chip read-only write", regs[i], tc_write(tc, regs[i], 0xFFFFFFFFu), 0);
    check("test-chip read-only value", regs[i], tc_reg(tc, regs[i]), BNQ_TC_RESET);
  }

  /* a start with TC_LEN 0 is refused */
  tc_write(tc, BNQ_TC_REG_CTRL, BNQ_TC_CTRL_RUN | BNQ_TC_CTRL_LOOPS(1));
  check("refused start", BNQ_TC_REG_STATUS, tc_reg(tc, BNQ_TC_REG_STATUS), BNQ_TC_STATUS_REFUSED);
  check("refused start keeps LOOPS", BNQ_TC_REG_CTRL, tc_reg(tc, BNQ_TC_REG_CTRL), BNQ_TC_CTRL_LOOPS(1));

  /* an accepted start, then an abort by a write with RUN clear */
  bnq_tc_apb_write(tc, tc_cycle, BNQ_REG_CTRL, BNQ_CTRL_ENABLE);
  tc_write(tc, BNQ_TC_REG_LEN, BNQ_TC_LEN(16));
  tc_write(tc, BNQ_TC_REG_CTRL, BNQ_TC_CTRL_RUN | BNQ_TC_CTRL_LOOPS(1));
  check("TC_STATUS running", BNQ_TC_REG_STATUS, tc_reg(tc, BNQ_TC_REG_STATUS), BNQ_TC_STATUS_RUNNING);
  check("TC_CTRL.RUN reads RUNNING", BNQ_TC_REG_CTRL, tc_reg(tc, BNQ_TC_REG_CTRL),
        BNQ_TC_CTRL_RUN | BNQ_TC_CTRL_LOOPS(1));
  tc_write(tc, BNQ_TC_REG_CTRL, BNQ_TC_CTRL_LOOPS(1));
  tc_run_to(tc, tc_cycle + 12);
  check("TC_STATUS aborted", BNQ_TC_REG_STATUS, tc_reg(tc, BNQ_TC_REG_STATUS), BNQ_TC_STATUS_ABORTED);
  tc_messages(tc);
  bnq_tc_free(tc);
}

int main(void) {
  void *m = bnq_model_new();
  bnq_model_rst(m, 0);
  rw_table();
  test_ro(m);
  test_rw(m);
  bnq_model_free(m);
  test_effects();
  test_tc();
  printf("%d checks, %d failures\n", checks, failures);
  if (checks < 3000) printf("only %d checks made\n", checks);
  if (failures == 0 && checks >= 3000) printf("TEST PASSED\n");
  return failures != 0 || checks < 3000;
}

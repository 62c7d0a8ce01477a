#include <stdint.h>
#include <stdio.h>

#include "../bnq_model.h"

static int checks, failures;
static long long cycle = 10;

static void check(const char *what, int addr, long long got, long long want) {
  checks++;
  if (got != want) {
    failures++;
    if (failures <= 40) printf("FAIL %s at 0x%03X: got 0x%llX, want 0x%llX\n", what, addr, got, want);
  }
}

/* REGISTER TABLE */
/* Fields, reset values and access as the interface specification lists them (Registers), written out
   field by field so that no mask is taken from the model. */
#define FIELD(hi, lo) ((uint32_t)(((1ull << ((hi) - (lo) + 1)) - 1) << (lo)))

typedef struct {
  const char *name;
  int addr;
  uint32_t mask;  /* bits that store a write and read it back */
  uint32_t reset;
} reg_t;

static const reg_t shadow[] = {
    {"MODE", 0x020, FIELD(1, 0) | FIELD(5, 4), 0},
    {"AGC", 0x024, FIELD(0, 0) | FIELD(7, 4) | FIELD(31, 16), 1u | 8u << 4 | 256u << 16},
    {"AGC_TARGET", 0x028, FIELD(15, 0), 32768},
    {"EQ", 0x02C, FIELD(3, 0) | FIELD(4, 4) | FIELD(10, 8) | FIELD(15, 12) | FIELD(20, 16) | FIELD(28, 24),
     15u | 20u << 16 | 20u << 24},
    {"CMA_R", 0x030, FIELD(23, 0), 32768},
    {"DD", 0x034, FIELD(0, 0) | FIELD(7, 4) | FIELD(31, 16), 0},
    {"SING", 0x038, FIELD(0, 0) | FIELD(7, 4), 14u << 4},
    {"CPR", 0x03C,
     FIELD(1, 0) | FIELD(6, 4) | FIELD(11, 8) | FIELD(12, 12) | FIELD(18, 16) | FIELD(24, 20) | FIELD(29, 25),
     1u | 3u << 4 | 7u << 8 | 16u << 20 | 31u << 25},
    {"SLIP", 0x040, FIELD(15, 0), 0x1C00},
    {"NCO_F0", 0x044, FIELD(23, 0), 0},
    {"OUTP", 0x048, FIELD(1, 0) | FIELD(8, 8) | FIELD(9, 9), 2},
    {"SHAPE0 bank 0", 0x080, FIELD(3, 0) | FIELD(5, 4) | FIELD(13, 8) | FIELD(21, 16) | FIELD(29, 24), 0},
    {"SHAPE1 bank 0", 0x084,
     FIELD(4, 0) | FIELD(9, 5) | FIELD(14, 10) | FIELD(19, 15) | FIELD(22, 20) | FIELD(27, 24), 0},
    {"SHAPE0 bank 1", 0x090, FIELD(3, 0) | FIELD(5, 4) | FIELD(13, 8) | FIELD(21, 16) | FIELD(29, 24), 0},
    {"SHAPE1 bank 1", 0x094,
     FIELD(4, 0) | FIELD(9, 5) | FIELD(14, 10) | FIELD(19, 15) | FIELD(22, 20) | FIELD(27, 24), 0},
    {"IRQ_EN", 0x014, FIELD(9, 0), 0},
    {"MON_CTRL", 0x180, FIELD(2, 0), 0},
};

#define TAP_FIELDS (FIELD(11, 0) | FIELD(27, 16))

/* ACCESS */
static int write_reg(void *m, int addr, uint32_t data) { return bnq_model_apb_write(m, cycle++, addr, (int)data); }

static uint32_t read_reg(void *m, int addr, int *err) {
  int data = 0;
  *err = bnq_model_apb_read(m, cycle++, addr, &data);
  return (uint32_t)data;
}

static uint64_t random_state = 0x2545F4914F6CDD1Dull;

static uint32_t random_word(void) {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return (uint32_t)(random_state >> 16);
}

/* Every bit alone, all ones, zero and random words. */
static void check_mask(void *m, const char *name, int addr, uint32_t mask) {
  uint32_t patterns[40];
  int n = 0, err;
  for (int b = 0; b < 32; b++) patterns[n++] = 1u << b;
  patterns[n++] = 0xFFFFFFFFu;
  patterns[n++] = 0;
  while (n < 40) patterns[n++] = random_word();
  for (int i = 0; i < n; i++) {
    char what[64];
    snprintf(what, sizeof(what), "%s write 0x%08X", name, patterns[i]);
    check(what, addr, write_reg(m, addr, patterns[i]), 0);
    uint32_t got = read_reg(m, addr, &err);
    check(what, addr, err, 0);
    check(what, addr, got, patterns[i] & mask);
  }
}

/* RESET VALUES */
static void test_reset(void *m) {
  int err;
  check("ID", 0x000, read_reg(m, 0x000, &err), 0x424E5101);
  check("CTRL reset", 0x004, read_reg(m, 0x004, &err), 0);
  check("STATUS reset", 0x00C, read_reg(m, 0x00C, &err), 0);
  check("ERR reset", 0x010, read_reg(m, 0x010, &err), 0);
  check("LATENCY", 0x018, read_reg(m, 0x018, &err), 128);
  check("VERSION", 0x01C, read_reg(m, 0x01C, &err), 0x100);
  check("VERSION", 0x01C, err, 0);
  check("VERSION write", 0x01C, write_reg(m, 0x01C, 0xFFFFFFFFu), 0);
  check("VERSION after write", 0x01C, read_reg(m, 0x01C, &err), 0x100);
  for (size_t i = 0; i < sizeof(shadow) / sizeof(shadow[0]); i++) {
    char what[64];
    snprintf(what, sizeof(what), "%s reset", shadow[i].name);
    check(what, shadow[i].addr, read_reg(m, shadow[i].addr, &err), shadow[i].reset);
    check(what, shadow[i].addr, err, 0);
  }
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < 15; k++) {
      int addr = 0x400 + 4 * (16 * f + k);
      uint32_t want = k == 7 && (f == 0 || f == 3) ? 1024 : 0;
      check("tap reset", addr, read_reg(m, addr, &err), want);
    }
}

/* WRITE MASKS */
static void test_masks(void *m) {
  int err;
  for (size_t i = 0; i < sizeof(shadow) / sizeof(shadow[0]); i++)
    check_mask(m, shadow[i].name, shadow[i].addr, shadow[i].mask);
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < 15; k++) {
      char name[32];
      snprintf(name, sizeof(name), "tap %d of filter %d", k, f);
      check_mask(m, name, 0x400 + 4 * (16 * f + k), TAP_FIELDS);
    }

  /* CTRL keeps ENABLE, DP_RESET and SNAP, and CNT_CLEAR reads 0 */
  check("CTRL write", 0x004, write_reg(m, 0x004, 0xFFFFFFFFu), 0);
  check("CTRL after ones", 0x004, read_reg(m, 0x004, &err), FIELD(1, 0) | FIELD(3, 3));
  check("CTRL write", 0x004, write_reg(m, 0x004, 0), 0);
  check("CTRL after zero", 0x004, read_reg(m, 0x004, &err), 0);
  check("COMMIT reads 0", 0x008, read_reg(m, 0x008, &err), 0);
  check("COMMIT read error", 0x008, err, 0);

  /* the gaps of the shadow and shape pages are unmapped */
  static const int gaps[] = {0x04C, 0x050, 0x07C, 0x088, 0x08C, 0x098, 0x09C};
  for (size_t i = 0; i < sizeof(gaps) / sizeof(gaps[0]); i++) {
    check("unmapped write", gaps[i], write_reg(m, gaps[i], 0xFFFFFFFFu), 1);
    uint32_t got = read_reg(m, gaps[i], &err);
    check("unmapped read error", gaps[i], err, 1);
    check("unmapped read data", gaps[i], got, 0);
  }
  check("unmapped tap word", 0x43C, write_reg(m, 0x43C, 0xFFFFFFFFu), 1);
}

int main(void) {
  void *m = bnq_model_new();
  bnq_model_rst(m, 0);
  test_reset(m);
  test_masks(m);
  bnq_model_free(m);
  printf("%d checks, %d failures\n", checks, failures);
  if (checks < 3000) printf("only %d checks made\n", checks);
  if (failures == 0 && checks >= 3000) printf("TEST PASSED\n");
  return failures != 0 || checks < 3000;
}

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../bnq_model.h"

enum { REG_CTRL = 0x004, REG_COMMIT = 0x008, REG_STATUS = 0x00C, REG_ERR = 0x010 };
enum { ST_BUSY = 1, ST_PENDING = 2, ST_EPOCH = 4, ST_DP_RESET = 64, ERR_CMT_BUSY = 16 };
enum { QUIET, LANDED, PENDING };

#define DP_REOPEN 259
#define LATENCY 128

static const char *const kind_name[] = {"nothing in flight", "landed epoch in flight", "commit pending"};

static int failures, checks;
static unsigned long long rng;

static unsigned next_rand(void) {
  rng ^= rng << 13;
  rng ^= rng >> 7;
  rng ^= rng << 17;
  return (unsigned)(rng >> 11);
}

static void check(const char *what, int kind, long long cycle, long long got, long long want) {
  checks++;
  if (got != want) {
    failures++;
    if (failures < 40)
      printf("FAIL %s, %s, cycle %lld: got %lld, want %lld\n", what, kind_name[kind], cycle, got, want);
  }
}

/* ENGINE UNDER TEST */
typedef struct {
  void *m;
  long long cycle;
  int kind;
  long long set, clear, fall;
  long long first_leave; /* leaving cycle of the first frame start after the reset */
} run_t;

/* Runs the clock up to the given cycle, taking every output beat the model gives. */
static void run_to(run_t *r, long long cycle) {
  while (r->cycle < cycle) {
    unsigned tdata[5];
    int tuser, tlast;
    long long leave;
    bnq_model_busy(r->m, r->cycle);
    while (bnq_model_out(r->m, tdata, &tuser, &tlast, &leave))
      if (r->clear >= 0 && r->cycle > r->clear && r->first_leave < 0 && (tuser & 1))
        r->first_leave = leave;
    r->cycle++;
  }
}

static void write_at(run_t *r, long long cycle, int addr, int data) {
  run_to(r, cycle);
  check("write pslverr", r->kind, cycle, bnq_model_apb_write(r->m, cycle, addr, data), 0);
}

static int read_at(run_t *r, long long cycle, int addr) {
  int v = 0;
  run_to(r, cycle);
  check("read pslverr", r->kind, cycle, bnq_model_apb_read(r->m, cycle, addr, &v), 0);
  return v;
}

static void beat_at(run_t *r, long long cycle, int sof, int last) {
  unsigned tdata[8];
  run_to(r, cycle);
  for (int w = 0; w < 8; w++) tdata[w] = next_rand() & 0x3F3F3F3Fu;
  bnq_model_beat(r->m, cycle, tdata, sof, last);
}

/* SCENARIOS */
/* Mode 4 at one beat a cycle. A landed epoch lands on the first beat of the stream and is still in
   flight at the reset, a pending commit is written after that beat so that it waits for the next
   frame start. The write that sets DP_RESET comes twelve cycles after the first beat. */
static void to_reset(run_t *r, int kind, unsigned long long seed) {
  memset(r, 0, sizeof(*r));
  r->m = bnq_model_new();
  r->kind = kind;
  r->cycle = 10;
  r->set = r->clear = r->fall = -1;
  r->first_leave = -1;
  rng = seed;
  bnq_model_rst(r->m, r->cycle++);
  write_at(r, r->cycle, REG_CTRL, 1);
  r->cycle += 5;

  if (kind == LANDED) write_at(r, r->cycle, REG_COMMIT, 1);
  long long first = r->cycle + 2;
  for (int b = 0; b < 10; b++) beat_at(r, first + b, b == 0, 0);
  if (kind == PENDING) write_at(r, first + 4, REG_COMMIT, 1);

  int want = kind == QUIET ? 0 : kind == LANDED ? ST_BUSY | ST_EPOCH : ST_BUSY | ST_PENDING;
  int refused = read_at(r, first + 10, REG_ERR) & ERR_CMT_BUSY;
  check("no commit refused before the reset", kind, first + 10, refused, 0);
  check("STATUS before the reset", kind, first + 11, read_at(r, first + 11, REG_STATUS) & 7, want);
  r->set = first + 12;
  write_at(r, r->set, REG_CTRL, 3);
}

static void clear_at(run_t *r, long long cycle) {
  write_at(r, cycle, REG_CTRL, 1);
  r->clear = cycle;
  r->fall = r->set + DP_REOPEN > cycle + 2 ? r->set + DP_REOPEN : cycle + 2;
}

static int busy_rule(const run_t *r, long long cycle) {
  if (r->kind == PENDING) return 1;
  if (r->kind == LANDED) return cycle < r->fall;
  return 0;
}

static void expect_status(run_t *r, long long cycle, int busy, int pending, const char *what) {
  int v = read_at(r, cycle, REG_STATUS);
  char name[96];
  snprintf(name, sizeof(name), "%s, BUSY", what);
  check(name, r->kind, cycle, v & ST_BUSY, busy);
  snprintf(name, sizeof(name), "%s, PENDING", what);
  check(name, r->kind, cycle, (v & ST_PENDING) != 0, pending);
  snprintf(name, sizeof(name), "%s, DP_RESET", what);
  check(name, r->kind, cycle, (v & ST_DP_RESET) != 0, cycle < r->fall);
}

/* Outcome of a commit written in the given cycle: 1 when accepted. */
static int commit_at(run_t *r, long long cycle) {
  write_at(r, cycle, REG_COMMIT, 1);
  int err = read_at(r, cycle + 1, REG_ERR);
  int st = read_at(r, cycle + 2, REG_STATUS);
  if (err & ERR_CMT_BUSY) {
    check("refused commit leaves PENDING", r->kind, cycle, (st & ST_PENDING) != 0, r->kind == PENDING);
    return 0;
  }
  check("accepted commit sets BUSY and PENDING", r->kind, cycle, st & 3, 3);
  return 1;
}

/* BUSY READS AROUND THE FALL OF STATUS.DP_RESET */
static void reads_around_fall(int kind, int hold) {
  run_t r;
  to_reset(&r, kind, 0x5eedull + (unsigned)hold);
  clear_at(&r, r.set + hold);

  long long at[] = {r.clear + 1, r.clear + 2, r.fall - 1, r.fall, r.fall + 1, r.fall + 2};
  long long last = -1;
  for (int i = 0; i < 6; i++) {
    if (at[i] <= last) continue;
    expect_status(&r, at[i], busy_rule(&r, at[i]), kind == PENDING, "read after the clearing write");
    last = at[i];
  }

  /* the pending set lands on the first frame start and holds BUSY until its beat has left */
  if (kind == PENDING) {
    long long first = r.fall + 3;
    for (int b = 0; b < 20; b++) beat_at(&r, first + b, b == 0, b == 19);
    run_to(&r, first + LATENCY + 40);
    check("landing beat leaves on time", kind, first, r.first_leave, first + LATENCY);
    expect_status(&r, first + LATENCY + 40, 0, 0, "after the landing beat");
    int epoch = (read_at(&r, first + LATENCY + 41, REG_STATUS) & ST_EPOCH) != 0;
    check("EPOCH after the landing", kind, first + LATENCY + 41, epoch, 1);
    bnq_model_free(r.m);

    to_reset(&r, kind, 0x5eedull + (unsigned)hold);
    clear_at(&r, r.set + hold);
    for (int b = 0; b < 20; b++) beat_at(&r, first + b, b == 0, b == 19);
    expect_status(&r, first + LATENCY, 1, 0, "in the cycle the landing beat leaves");
    expect_status(&r, first + LATENCY + 1, 0, 0, "in the cycle after the landing beat left");
  }
  bnq_model_free(r.m);
}

/* COMMITS AROUND THE FALL */
/* The commit is accepted exactly when the rule gives BUSY 0 in its cycle. */
static void commit_once(int kind, int hold, long long from_fall) {
  run_t r;
  to_reset(&r, kind, 0xc0ffeeull + (unsigned)hold);
  clear_at(&r, r.set + hold);
  long long cycle = r.fall + from_fall;
  if (cycle <= r.clear) cycle = r.clear + 1;
  char name[80];
  snprintf(name, sizeof(name), "commit %lld cycles from the fall, accepted", cycle - r.fall);
  check(name, kind, cycle, commit_at(&r, cycle), !busy_rule(&r, cycle));
  bnq_model_free(r.m);
}

static void commits_around_fall(int hold) {
  long long from[] = {-1000, -200, -2, -1, 0, 1};
  for (int kind = QUIET; kind <= PENDING; kind++)
    for (int i = 0; i < 6; i++) commit_once(kind, hold, from[i]);
}

/* DP_RESET SET AGAIN BEFORE THE FALL */
/* The second write comes `again` cycles after the first and is cleared two cycles later. BUSY then
   holds until the fall of the second count, and a commit is refused until then. */
static void restart_before_fall(long long again, int commit_from_fall) {
  run_t r;
  to_reset(&r, LANDED, 0xabcdull + (unsigned long long)again);
  clear_at(&r, r.set + 2);
  long long first_fall = r.fall;
  long long second = r.set + again;
  check("second write while STATUS.DP_RESET reads 1", LANDED, second, second < first_fall, 1);
  expect_status(&r, second - 1, 1, 0, "before the second write");
  write_at(&r, second, REG_CTRL, 3);
  r.set = second;
  r.fall = second + DP_REOPEN;
  expect_status(&r, second + 1, 1, 0, "between the second writes");
  clear_at(&r, second + 2);
  check("second count ends later", LANDED, second, r.fall > first_fall, 1);

  if (commit_from_fall > 0) {
    long long at[] = {second + 3, first_fall + 1, r.fall - 1, r.fall, r.fall + 1};
    long long last = -1;
    for (int i = 0; i < 5; i++) {
      if (at[i] <= last) continue;
      expect_status(&r, at[i], at[i] < r.fall, 0, "after the second clearing write");
      last = at[i];
    }
  } else {
    long long cycle = r.fall + commit_from_fall;
    check("commit after the second clearing write, accepted", LANDED, cycle, commit_at(&r, cycle),
          commit_from_fall == 0);
  }
  bnq_model_free(r.m);
}

int main(void) {
  int holds[] = {2, 30, 300};
  for (int h = 0; h < 3; h++)
    for (int kind = QUIET; kind <= PENDING; kind++) reads_around_fall(kind, holds[h]);
  for (int h = 0; h < 3; h++) commits_around_fall(holds[h]);
  long long agains[] = {100, DP_REOPEN - 1};
  for (int a = 0; a < 2; a++) {
    restart_before_fall(agains[a], 1);
    restart_before_fall(agains[a], -1);
    restart_before_fall(agains[a], 0);
  }
  printf("%d checks, %d failed\n", checks, failures);
  if (failures == 0 && checks > 100) {
    printf("TEST PASSED\n");
    return 0;
  }
  printf("TEST FAILED\n");
  return 1;
}

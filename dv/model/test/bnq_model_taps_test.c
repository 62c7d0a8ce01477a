#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../bnq_model.h"

enum { REG_CTRL = 0x004, REG_COMMIT = 0x008, REG_STATUS = 0x00C, REG_TAPS = 0x400 };

#define BEATS 40
#define DP_REOPEN 259

static int failures, checks;
static unsigned long long rng;

static unsigned next_rand(void) {
  rng ^= rng << 13;
  rng ^= rng >> 7;
  rng ^= rng << 17;
  return (unsigned)(rng >> 11);
}

static void check(const char *name, long long got, long long want) {
  checks++;
  if (got != want) {
    failures++;
    if (failures < 20) printf("FAIL %s: got %lld, want %lld\n", name, got, want);
  }
}

/* TAP SETS */
static unsigned tap_value(int i, int q) { return ((unsigned)i & 0xFFFu) | (((unsigned)q & 0xFFFu) << 16); }

/* T1 is near the identity with a small cross term, T2 swaps the polarizations at half gain with a
   rotation, so every symbol of the two differs. */
static unsigned tap_t1(int f, int k) {
  if (k == 7 && (f == 0 || f == 3)) return tap_value(1000, 60);
  if (k == 6 && f == 1) return tap_value(-90, 30);
  return 0;
}

static unsigned tap_t2(int f, int k) {
  if (k == 7 && (f == 1 || f == 2)) return tap_value(360, -360);
  if (k == 8 && f == 0) return tap_value(-200, 0);
  return 0;
}

/* ENGINE UNDER TEST */
typedef struct {
  void *m;
  long long cycle;
  long out;
  unsigned data[3 * BEATS][5];
} run_t;

static void write(run_t *r, int addr, int data) {
  check("write pslverr", bnq_model_apb_write(r->m, r->cycle++, addr, data), 0);
}

static void write_taps(run_t *r, unsigned (*taps)(int, int)) {
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < 15; k++) write(r, REG_TAPS + 4 * (16 * f + k), (int)taps(f, k));
}

static int status(run_t *r) {
  int v = 0;
  bnq_model_apb_read(r->m, r->cycle++, REG_STATUS, &v);
  return v;
}

static void idle(run_t *r, int cycles) {
  for (int i = 0; i < cycles; i++) {
    int tuser, tlast;
    long long leave;
    bnq_model_busy(r->m, r->cycle);
    while (bnq_model_out(r->m, r->data[r->out], &tuser, &tlast, &leave)) r->out++;
    r->cycle++;
  }
}

static void start(run_t *r) {
  memset(r, 0, sizeof(*r));
  r->m = bnq_model_new();
  r->cycle = 10;
  bnq_model_rst(r->m, r->cycle++);
}

/* Mode 4 at one beat a cycle from a fixed seed, frame start on beat `sof` (-1 for none but the
   first), tlast on the last. */
static void stream(run_t *r, unsigned long long seed, int first_sof, int sof) {
  rng = seed;
  for (int b = 0; b < BEATS; b++) {
    unsigned tdata[8];
    for (int w = 0; w < 8; w++) tdata[w] = next_rand() & 0x3F3F3F3Fu;
    bnq_model_beat(r->m, r->cycle, tdata, (b == 0 && first_sof) || b == sof, b == BEATS - 1);
    idle(r, 1);
  }
  idle(r, 400);
}

static void dp_reset(run_t *r) {
  write(r, REG_CTRL, 3);
  long long set = r->cycle - 1;
  write(r, REG_CTRL, 1);
  while (r->cycle < set + DP_REOPEN) idle(r, 1);
  check("STATUS.DP_RESET has fallen", (status(r) >> 6) & 1, 0);
}

static void finish(run_t *r) { bnq_model_free(r->m); }

static int same_beats(const run_t *a, const run_t *b, long from, long to) {
  for (long i = from; i < to; i++)
    if (memcmp(a->data[i], b->data[i], sizeof(a->data[i]))) return 0;
  return 1;
}

/* A first stream with T1 committed under RESTART. */
static void t1_in_use(run_t *r) {
  start(r);
  write_taps(r, tap_t1);
  write(r, REG_COMMIT, 3);
  write(r, REG_CTRL, 1);
  stream(r, 0x11ull, 1, -1);
}

/* DATAPATH RESET WITH UNCOMMITTED TAPS */
static void dp_reset_uncommitted(void) {
  run_t *used = malloc(sizeof(run_t)), *plain = malloc(sizeof(run_t)), *taken = malloc(sizeof(run_t));

  t1_in_use(used);
  write_taps(used, tap_t2);
  dp_reset(used);
  stream(used, 0x22ull, 1, -1);
  check("uncommitted taps, beats out", used->out, 2 * BEATS);

  t1_in_use(plain);
  dp_reset(plain);
  stream(plain, 0x22ull, 1, -1);

  t1_in_use(taken);
  write_taps(taken, tap_t2);
  write(taken, REG_COMMIT, 3);
  dp_reset(taken);
  stream(taken, 0x22ull, 1, -1);

  check("after the datapath reset the second stream uses T1", same_beats(used, plain, BEATS, 2 * BEATS), 1);
  check("T1 and T2 give other outputs", same_beats(plain, taken, BEATS, 2 * BEATS), 0);

  /* the datapath reset restarts every loop, so the first stream's input gives its output again */
  run_t *again = used;
  t1_in_use(again);
  write_taps(again, tap_t2);
  dp_reset(again);
  stream(again, 0x11ull, 1, -1);
  int restarted = 1;
  for (long i = 0; i < BEATS; i++)
    if (memcmp(again->data[i], again->data[BEATS + i], sizeof(again->data[i]))) restarted = 0;
  check("the second stream repeats the first", restarted, 1);

  finish(used);
  finish(plain);
  finish(taken);
  free(used);
  free(plain);
  free(taken);
}

/* RST_N WITH UNCOMMITTED TAPS */
static void rst_uncommitted(void) {
  run_t *used = malloc(sizeof(run_t)), *plain = malloc(sizeof(run_t)), *taken = malloc(sizeof(run_t));

  start(used);
  write_taps(used, tap_t2);
  write(used, REG_CTRL, 1);
  stream(used, 0x33ull, 1, -1);
  check("after rst_n, beats out", used->out, BEATS);

  start(plain);
  write(plain, REG_CTRL, 1);
  stream(plain, 0x33ull, 1, -1);

  start(taken);
  write_taps(taken, tap_t2);
  write(taken, REG_COMMIT, 3);
  write(taken, REG_CTRL, 1);
  stream(taken, 0x33ull, 1, -1);

  check("after rst_n the first stream uses the reset taps", same_beats(used, plain, 0, BEATS), 1);
  check("reset taps and T2 give other outputs", same_beats(plain, taken, 0, BEATS), 0);
  finish(used);
  finish(plain);
  finish(taken);
  free(used);
  free(plain);
  free(taken);
}

/* A COMMIT PENDING ACROSS A DATAPATH RESET */
/* The second stream opens without a frame start, so the old epoch restarts, and its frame start on
   beat 20 lands the pending set with T2. */
static void dp_reset_pending(void) {
  run_t *used = malloc(sizeof(run_t)), *later = malloc(sizeof(run_t)), *plain = malloc(sizeof(run_t));
  const int land = 20;

  t1_in_use(used);
  write_taps(used, tap_t2);
  write(used, REG_COMMIT, 3);
  check("pending before the datapath reset", status(used) & 3, 3);
  dp_reset(used);
  check("pending after the datapath reset", status(used) & 3, 3);
  stream(used, 0x44ull, 0, land);
  check("landed in the second stream", status(used) & 3, 0);
  check("pending commit, beats out", used->out, 2 * BEATS);

  /* the same set committed after the datapath reset */
  t1_in_use(later);
  dp_reset(later);
  write_taps(later, tap_t2);
  write(later, REG_COMMIT, 3);
  stream(later, 0x44ull, 0, land);

  /* a pending set that differs only in its taps, T1 */
  t1_in_use(plain);
  write(plain, REG_COMMIT, 3);
  dp_reset(plain);
  stream(plain, 0x44ull, 0, land);

  check("pending across the reset, whole second stream", same_beats(used, later, BEATS, 2 * BEATS), 1);
  check("the old epoch restarts with T1", same_beats(used, plain, BEATS, BEATS + land), 1);
  check("the landed set runs with T2", same_beats(used, plain, BEATS + land, 2 * BEATS), 0);
  finish(used);
  finish(later);
  finish(plain);
  free(used);
  free(later);
  free(plain);
}

int main(void) {
  dp_reset_uncommitted();
  rst_uncommitted();
  dp_reset_pending();
  printf("%d checks, %d failed\n", checks, failures);
  if (failures) {
    printf("TEST FAILED\n");
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}

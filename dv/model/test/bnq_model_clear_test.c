#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../bnq_model.h"

enum {
  REG_CTRL = 0x004,
  REG_COMMIT = 0x008,
  REG_AGC = 0x024,
  REG_CNT = 0x100,
  REG_CNT_BEATS_IN = 0x118,
  REG_CNT_BEATS_OUT = 0x11C,
  REG_CNT_SAT = 0x120
};

#define COUNTERS 18
#define BEATS 64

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

static int reg_read(void *m, long long cycle, int addr) {
  int v = 0;
  check("read pslverr", bnq_model_apb_read(m, cycle, addr, &v), 0);
  return v;
}

/* ENGINE UNDER TEST */
typedef struct {
  void *m;
  long long cycle;
  long long clear;
  long out;
  long long leave[4 * BEATS];
} run_t;

/* One cycle: the reads of c+1, the beat of the cycle if any, then the clear, as at the ports. */
static void tick(run_t *r, const unsigned *tdata, int sof, int last) {
  if (r->cycle == r->clear + 1)
    for (int n = 0; n < COUNTERS; n++) {
      char name[48];
      snprintf(name, sizeof(name), "counter 0x%03X in c+1", REG_CNT + 4 * n);
      check(name, reg_read(r->m, r->cycle, REG_CNT + 4 * n), 0);
    }
  if (tdata) bnq_model_beat(r->m, r->cycle, tdata, sof, last);
  if (r->cycle == r->clear) bnq_model_apb_write(r->m, r->cycle, REG_CTRL, 5);

  unsigned data[5];
  int tuser, tlast;
  long long leave;
  bnq_model_busy(r->m, r->cycle);
  while (bnq_model_out(r->m, data, &tuser, &tlast, &leave)) r->leave[r->out++] = leave;
  r->cycle++;
}

static void idle(run_t *r, int cycles) {
  for (int i = 0; i < cycles; i++) tick(r, 0, 0, 0);
}

/* Full-scale beats through a gain of 16, so that the AGC and later points saturate. */
static void start(run_t *r, unsigned long long seed) {
  memset(r, 0, sizeof(*r));
  rng = seed;
  r->m = bnq_model_new();
  r->cycle = 10;
  r->clear = -1;
  bnq_model_rst(r->m, r->cycle++);
  bnq_model_apb_write(r->m, r->cycle++, REG_AGC, 4096 << 16);
  bnq_model_apb_write(r->m, r->cycle++, REG_COMMIT, 3);
  bnq_model_apb_write(r->m, r->cycle++, REG_CTRL, 1);
  r->cycle += 4;
}

/* One beat a cycle in mode 4, with random samples. */
static void stream(run_t *r, int beats) {
  for (int b = 0; b < beats; b++) {
    unsigned tdata[8];
    for (int w = 0; w < 8; w++) tdata[w] = next_rand();
    tick(r, tdata, b == 0, b == beats - 1);
  }
}

static void finish(run_t *r) { bnq_model_free(r->m); }

/* THE CLEAR AHEAD OF A STREAM */
/* Written in c with nothing in flight: every counter reads 0 in c+1, and each of the 20 beats from
   c+1 counts in and out. */
static void clear_ahead(void) {
  run_t r;
  start(&r, 0x5EEDull);
  stream(&r, 40);
  idle(&r, 400);
  check("first stream beats in", reg_read(r.m, r.cycle, REG_CNT_BEATS_IN), 40);
  check("first stream saturates", reg_read(r.m, r.cycle, REG_CNT_SAT) > 0, 1);

  long long c = r.cycle;
  bnq_model_apb_write(r.m, c, REG_CTRL, 5);
  r.cycle++;
  for (int i = 0; i < COUNTERS; i++) {
    char name[48];
    snprintf(name, sizeof(name), "counter 0x%03X in c+1", REG_CNT + 4 * i);
    check(name, reg_read(r.m, c + 1, REG_CNT + 4 * i), 0);
  }
  stream(&r, 20);
  idle(&r, 400);
  check("beats in after the clear", reg_read(r.m, r.cycle, REG_CNT_BEATS_IN), 20);
  check("beats out after the clear", reg_read(r.m, r.cycle, REG_CNT_BEATS_OUT), 20);
  finish(&r);
}

/* THE CLEAR WITHIN A STREAM */
/* A beat that arrives in c and a beat that leaves in c are increments of c and read 0 after the
   clear. Every beat that arrives or leaves after c counts. */
static void clear_within(int position) {
  run_t r;
  char name[64];
  start(&r, 0xC1EA0ull + (unsigned)position);
  long long first = r.cycle;
  long long c = first + position;
  r.clear = c;
  stream(&r, BEATS);
  idle(&r, 400);
  check("beats out", r.out, BEATS);

  long in_after = 0, out_after = 0;
  for (int b = 0; b < BEATS; b++) {
    if (first + b > c) in_after++;
    if (r.leave[b] > c) out_after++;
  }
  snprintf(name, sizeof(name), "clear at beat %d, CNT_BEATS_IN", position);
  check(name, reg_read(r.m, r.cycle, REG_CNT_BEATS_IN), in_after);
  snprintf(name, sizeof(name), "clear at beat %d, CNT_BEATS_OUT", position);
  check(name, reg_read(r.m, r.cycle, REG_CNT_BEATS_OUT), out_after);
  finish(&r);
}

/* EVERY LATER EVENT IN FULL */
/* Two runs of the same two streams, one with a clear between them while nothing is in flight. The
   counts of the second stream are the difference of the counts of the run without the clear. */
static void clear_between(void) {
  run_t plain, cleared;
  int mid[COUNTERS], end[COUNTERS];
  start(&plain, 0xB7ull);
  stream(&plain, BEATS);
  idle(&plain, 400);
  for (int i = 0; i < COUNTERS; i++) mid[i] = reg_read(plain.m, plain.cycle, REG_CNT + 4 * i);
  stream(&plain, BEATS);
  idle(&plain, 400);
  for (int i = 0; i < COUNTERS; i++) end[i] = reg_read(plain.m, plain.cycle, REG_CNT + 4 * i);
  finish(&plain);

  start(&cleared, 0xB7ull);
  stream(&cleared, BEATS);
  idle(&cleared, 400);
  bnq_model_apb_write(cleared.m, cleared.cycle, REG_CTRL, 5);
  cleared.cycle++;
  stream(&cleared, BEATS);
  idle(&cleared, 400);
  int events = 0;
  for (int i = 0; i < COUNTERS; i++) {
    char name[48];
    snprintf(name, sizeof(name), "counter 0x%03X of the second stream", REG_CNT + 4 * i);
    check(name, reg_read(cleared.m, cleared.cycle, REG_CNT + 4 * i), end[i] - mid[i]);
    if (i >= 8 && end[i] > mid[i]) events++;
  }
  check("saturation points with events in the second stream", events > 0, 1);
  finish(&cleared);
}

int main(void) {
  clear_ahead();
  for (int position = 0; position < BEATS; position += 7) {
    clear_within(position);
    clear_within(128 + position);
  }
  clear_within(BEATS - 1);
  clear_within(127 + BEATS);
  clear_between();
  printf("%d checks, %d failed\n", checks, failures);
  if (failures) {
    printf("TEST FAILED\n");
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}

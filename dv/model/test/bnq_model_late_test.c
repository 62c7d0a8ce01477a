#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../bnq_model.h"

static int failures, checks;
static unsigned long long rng = 88172645463325252ull;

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

/* BURSTY SOURCE */
/* Bursts of 32 beats at the mode rate, with `gap` cycles between the last beat of a burst and the
   first beat of the next, in one stream that ends with tlast. Returns the late beats that the
   model gave out, and checks that every other beat leaves at L. */
static long run_bursts(int rate, int window, int bursts, int gap, long *counted) {
  void *m = bnq_model_new();
  long long cycle = 10;
  int spacing = 1 << rate;
  int beats = 32 * bursts;
  long long *arrival = calloc((size_t)beats, sizeof(long long));
  long late = 0, out = 0;
  char name[96];

  bnq_model_apb_write(m, cycle++, 0x020, rate);
  bnq_model_apb_write(m, cycle++, 0x03C, 1 | (window / 8 - 1) << 4 | 7 << 8);
  bnq_model_apb_write(m, cycle++, 0x004, 1);
  bnq_model_apb_write(m, cycle++, 0x008, 3);
  cycle += 10;

  for (int b = 0; b < beats; b++) {
    unsigned tdata[8];
    for (int w = 0; w < 8; w++) tdata[w] = next_rand();
    arrival[b] = cycle;
    bnq_model_beat(m, cycle, tdata, b % 64 == 0, b == beats - 1);
    cycle += b % 32 == 31 ? gap : spacing;
    bnq_model_busy(m, cycle);
    unsigned odata[5];
    int tuser, tlast;
    long long leave;
    while (bnq_model_out(m, odata, &tuser, &tlast, &leave)) {
      int is_late = bnq_model_out_late(m);
      snprintf(name, sizeof(name), "mode %d N %d gap %d beat %ld leaves", rate, window, gap, out);
      if (is_late) {
        check(name, leave > arrival[out] + 128, 1);
        late++;
      } else {
        check(name, leave, arrival[out] + 128);
      }
      out++;
    }
  }
  for (int i = 0; i < 400; i++) {
    bnq_model_busy(m, cycle++);
    unsigned odata[5];
    int tuser, tlast;
    long long leave;
    while (bnq_model_out(m, odata, &tuser, &tlast, &leave)) {
      if (bnq_model_out_late(m)) late++;
      out++;
    }
  }
  snprintf(name, sizeof(name), "mode %d N %d gap %d beats out", rate, window, gap);
  check(name, out, beats);
  int v = 0;
  bnq_model_apb_read(m, cycle, 0x104, &v);
  *counted = v;
  bnq_model_apb_read(m, cycle, 0x010, &v);
  snprintf(name, sizeof(name), "mode %d N %d gap %d ERR.LATE", rate, window, gap);
  check(name, (v >> 1) & 1, late > 0);
  free(arrival);
  bnq_model_free(m);
  return late;
}

/* The source rule of the interface specification: beat b + N/8 + 2 within B cycles of beat b, with
   B = 53, 52 and 51 in modes 4, 2 and 1. A gap one cycle longer makes every beat whose look-ahead
   crosses it late. */
static void bound_case(int rate, int window) {
  int steps = 1 << rate;
  int ahead = window / 8 + 2;
  int gap = 53 - rate - (ahead - 1) * steps;
  int bursts = 8;
  long counted;
  char name[96];
  long late = run_bursts(rate, window, bursts, gap, &counted);
  snprintf(name, sizeof(name), "mode %d N %d gap %d late", rate, window, gap);
  check(name, late, 0);
  check(name, counted, 0);
  late = run_bursts(rate, window, bursts, gap + 1, &counted);
  snprintf(name, sizeof(name), "mode %d N %d gap %d late", rate, window, gap + 1);
  check(name, late, (long)ahead * (bursts - 1));
  check(name, counted, late);
  printf("mode code %d, N %d: gap %d no late beat, gap %d %ld late\n", rate, window, gap, gap + 1, late);
}

int main(void) {
  for (int rate = 0; rate < 3; rate++) {
    bound_case(rate, 64);
    bound_case(rate, 32);
  }
  printf("%d checks, %d failed\n", checks, failures);
  if (failures) return 1;
  printf("TEST PASSED\n");
  return 0;
}

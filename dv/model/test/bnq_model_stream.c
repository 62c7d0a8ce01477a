#include <math.h>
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

static int reg_read(void *m, long long cycle, int addr) {
  int v = 0;
  check("read pslverr", bnq_model_apb_read(m, cycle, addr, &v), 0);
  return v;
}

/* RANDOM QPSK SOURCE */
typedef struct {
  int sym[2][2]; /* last rotated symbol per polarization */
  double phase, step;
} source_t;

static void make_beat(source_t *src, unsigned *tdata, int tx[4][2][2]) {
  for (int i = 0; i < 4; i++) {
    int cur[2][2];
    for (int p = 0; p < 2; p++)
      for (int c = 0; c < 2; c++) tx[i][p][c] = (next_rand() & 1) ? 80 : -80;
    double co = cos(src->phase), si = sin(src->phase);
    for (int p = 0; p < 2; p++) {
      cur[p][0] = (int)lround(tx[i][p][0] * co - tx[i][p][1] * si);
      cur[p][1] = (int)lround(tx[i][p][0] * si + tx[i][p][1] * co);
    }
    src->phase += src->step;
    for (int h = 0; h < 2; h++) {
      unsigned word = 0;
      for (int p = 0; p < 2; p++)
        for (int c = 0; c < 2; c++) {
          int v = h == 0 ? cur[p][c] : (cur[p][c] + src->sym[p][c]) / 2;
          v += (int)(next_rand() % 9) - 4;
          word |= ((unsigned)v & 0xFFu) << (8 * (2 * p + c));
        }
      tdata[2 * i + h] = word;
      if (h == 0) memcpy(src->sym, cur, sizeof(cur));
    }
  }
}

static int field10(const unsigned *w, int bit) {
  unsigned long long pair = w[bit >> 5] | ((unsigned long long)(bit / 32 + 1 < 5 ? w[bit / 32 + 1] : 0) << 32);
  int v = (int)((pair >> (bit & 31)) & 0x3FF);
  return v >= 512 ? v - 1024 : v;
}

/* ONE STREAM IN ONE MODE, MLP SWAPPED IN AT THE FIRST FRAME START */
static void run_mode(int rate, int beats) {
  void *m = bnq_model_new();
  long long cycle = 10;
  int spacing = 1 << rate, slots = 1 << rate;
  char name[64];

  /* bank 0: one hidden layer of 8, tiny weights so the corrections stay small */
  bnq_model_apb_write(m, cycle++, 0x080, 3 | 1 << 4 | 8 << 8);
  bnq_model_apb_write(m, cycle++, 0x084, 4 | 12 << 15);
  for (int w = 0; w < 64; w++)
    for (int i = 0; i < 8; i++) {
      unsigned v = 0;
      for (int b = 0; b < 4 && w < 48; b++) v |= ((unsigned)((int)(next_rand() % 5) - 2) & 0xFF) << (8 * b);
      check("bank write", bnq_model_apb_write(m, cycle++, 0x1000 + 32 * w + 4 * i, (int)v), 0);
    }
  bnq_model_apb_write(m, cycle++, 0x020, rate);
  bnq_model_apb_write(m, cycle++, 0x02C, 15 | 1 << 4 | 1 << 8 | 14 << 16);
  bnq_model_apb_write(m, cycle++, 0x03C, 1 | 2 << 4 | 7 << 8 | 1 << 12 | 0 << 16 | 12 << 20 | 20 << 25);
  bnq_model_apb_write(m, cycle++, 0x048, 2 | 1 << 8);
  bnq_model_apb_write(m, cycle++, 0x004, 1);
  bnq_model_apb_write(m, cycle++, 0x008, 3);
  check("pending after commit", reg_read(m, cycle++, 0x00C) & 3, 3);
  check("bank 0 locked", bnq_model_apb_write(m, cycle++, 0x1000, 0), 1);
  check("tap locked", bnq_model_apb_write(m, cycle++, 0x400, 0), 1);
  check("commit while busy", bnq_model_apb_write(m, cycle++, 0x008, 1), 0);
  check("busy error", reg_read(m, cycle++, 0x010) & 0x10, 0x10);
  bnq_model_apb_write(m, cycle++, 0x010, 0x3FF);

  source_t src;
  memset(&src, 0, sizeof(src));
  long long *arrival = calloc((size_t)beats, sizeof(long long));
  int (*tx)[4][2][2] = calloc((size_t)beats, sizeof(*tx));
  long n_out = 0, errors[4] = {0, 0, 0, 0}, compared = 0;
  src.phase = 0.4;
  src.step = 2e-4;
  long long kwin_release = -1, busy_fall = -1;
  int kbeats = 128 / slots;
  cycle += 5;
  for (int n = 0; n < beats || n_out < beats; n++) {
    if (n < beats) {
      unsigned tdata[8];
      make_beat(&src, tdata, tx[n]);
      arrival[n] = cycle;
      bnq_model_beat(m, cycle, tdata, n == 0, n == beats - 1);
    }
    for (int step = 0; step < spacing; step++) {
      if (!bnq_model_busy(m, cycle) && busy_fall < 0) busy_fall = cycle;
      unsigned out[5];
      int tuser, tlast;
      long long release;
      while (bnq_model_out(m, out, &tuser, &tlast, &release)) {
        snprintf(name, sizeof(name), "mode %d release %ld", rate, n_out);
        check(name, release, arrival[n_out] + 128);
        check("tlast", tlast, n_out == beats - 1);
        check("sof", tuser & 1, n_out == 0);
        check("nocorr", (tuser >> 3) & 1, n_out < kbeats);
        if (n_out == kbeats - 1) kwin_release = release;
        if (n_out >= 200)
          for (int i = 0; i < 4; i++)
            for (int p = 0; p < 2; p++) {
              int oi = field10(out, 40 * i + 20 * p), oq = field10(out, 40 * i + 20 * p + 10);
              compared++;
              /* the four quadrant rotations of the decision */
              for (int r = 0; r < 4; r++) {
                int ri = r == 0 ? oi : r == 1 ? oq : r == 2 ? -oi : -oq;
                int rq = r == 0 ? oq : r == 1 ? -oi : r == 2 ? -oq : oi;
                if ((ri < 0) != (tx[n_out][i][p][0] < 0) || (rq < 0) != (tx[n_out][i][p][1] < 0)) errors[r]++;
              }
            }
        n_out++;
      }
      cycle++;
    }
    if (n > beats + 200) break;
  }
  snprintf(name, sizeof(name), "mode %d beats out", rate);
  check(name, n_out, beats);
  check("symbols compared", compared > 0, 1);
  long best = errors[0];
  for (int r = 1; r < 4; r++)
    if (errors[r] < best) best = errors[r];
  snprintf(name, sizeof(name), "mode %d symbol errors", rate);
  check(name, best, 0);
  check("busy falls after the K window", busy_fall, kwin_release + 1);
  check("beats in", reg_read(m, cycle++, 0x118), beats);
  cycle += 200; /* every beat has left */
  check("beats out", reg_read(m, cycle++, 0x11C), beats);
  check("overruns", reg_read(m, cycle++, 0x100), 0);
  check("status loaded", reg_read(m, cycle++, 0x00C) & 0x1F, 0x0C);
  check("bank 1 writable", bnq_model_apb_write(m, cycle++, 0x1800, 5), 0);
  check("unmapped", bnq_model_apb_write(m, cycle++, 0x0F0, 5), 1);
  check("apb error", reg_read(m, cycle++, 0x010) & 0x200, 0x200);
  printf("mode %d: %ld beats, %ld symbols compared, %ld errors\n", rate, n_out, compared, best);
  free(arrival);
  free(tx);
  bnq_model_free(m);
}

/* SHORT TLAST, OVERRUN WITH FRAME-START REPLACEMENT, DATAPATH RESET */
static void run_edges(void) {
  void *m = bnq_model_new();
  long long cycle = 10;
  unsigned tdata[8];
  int tx[4][2][2];
  source_t src;
  memset(&src, 0, sizeof(src));
  bnq_model_apb_write(m, cycle++, 0x004, 1);

  /* tlast on beat 4 of a segment is ignored */
  for (int n = 0; n < 20; n++) {
    make_beat(&src, tdata, tx);
    bnq_model_beat(m, cycle++, tdata, n == 0, n == 4 || n == 19);
  }
  cycle += 300;
  bnq_model_busy(m, cycle);
  int outs = 0, lasts = 0, tuser, tlast;
  long long release;
  unsigned out[5];
  while (bnq_model_out(m, out, &tuser, &tlast, &release)) {
    outs++;
    lasts += tlast;
  }
  check("short stream beats", outs, 20);
  check("short stream tlast", lasts, 1);
  check("short count", reg_read(m, cycle++, 0x114), 1);

  /* mode 1 at one beat a clock: every third beat overruns */
  bnq_model_apb_write(m, cycle++, 0x020, 2);
  bnq_model_apb_write(m, cycle++, 0x008, 1);
  cycle += 2;
  for (int n = 0; n < 12; n++) {
    make_beat(&src, tdata, tx);
    bnq_model_beat(m, cycle++, tdata, n == 0 || n == 6, 0);
  }
  check("overrun count", reg_read(m, cycle++, 0x100), 8);
  check("epoch flipped", (reg_read(m, cycle++, 0x00C) >> 2) & 1, 1);

  /* datapath reset: nothing queued after it */
  long long set = cycle;
  bnq_model_apb_write(m, cycle++, 0x004, 3);
  while (bnq_model_out(m, out, &tuser, &tlast, &release)) check("no output after reset", release < cycle, 1);
  check("dp reset status", (reg_read(m, cycle++, 0x00C) >> 6) & 1, 1);
  bnq_model_apb_write(m, cycle++, 0x004, 1);
  check("busy after the clearing write", bnq_model_busy(m, cycle + 1), 1);
  check("busy before STATUS.DP_RESET falls", bnq_model_busy(m, set + 258), 1);
  check("busy after dp reset", bnq_model_busy(m, set + 259), 0);
  bnq_model_free(m);
}

int main(void) {
  for (int rate = 0; rate < 3; rate++) run_mode(rate, 1500);
  run_edges();
  printf("%d checks, %d failed\n", checks, failures);
  if (failures == 0 && checks > 1000) {
    printf("TEST PASSED\n");
    return 0;
  }
  printf("TEST FAILED\n");
  return 1;
}

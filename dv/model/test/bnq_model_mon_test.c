#include <math.h>
#include <stdio.h>

#include "../bnq_model_int.h"

static int checks, failures;

static void check(const char *name, long long got, long long want) {
  checks++;
  if (got != want) {
    failures++;
    if (failures <= 20) printf("FAIL %s: got %lld, want %lld\n", name, got, want);
  }
}

/* ESTIMATE FROM ITS DEFINITION */
/* Written apart from the model: logarithms by floating point, shifts as floor divisions. */
static long long floor_div(long long x, long long d) {
  long long q = x / d;
  return (x % d != 0 && (x < 0) != (d < 0)) ? q - 1 : q;
}

static void reference(unsigned long long energy, int blk, int u, int fmt, long long *snr, long long *evm) {
  static const int c[3] = {256, 850, 1380};
  if (energy == 0) {
    *snr = 32767;
    *evm = 0;
    return;
  }
  int n = (int)floorl(log2l((long double)energy));
  if ((1ull << n) > energy) n--;
  if (n < 63 && (1ull << (n + 1)) <= energy) n++;
  long long i = (long long)(((long double)energy / ldexpl(1.0L, n) - 1.0L) * 64.0L);
  long long le = 256LL * n + llroundl(256.0L * log2l(1.0L + i / 64.0L));
  long long r = 256LL * (10 + blk + 2 * u) + c[fmt] - le;
  long long s = floor_div(771 * r + 128, 256);
  *snr = s > 32767 ? 32767 : s < -32768 ? -32768 : s;
  long long z = -r, k = floor_div(z, 512), j = floor_div(z, 8) - 64 * floor_div(z, 512);
  long double e = floorl(llroundl(32768.0L * powl(2.0L, j / 64.0L)) * ldexpl(1.0L, (int)(k + 1)));
  *evm = e > 65535.0L ? 65535 : e < 0.0L ? 0 : (long long)e;
}

static void compare(unsigned long long energy, int blk, int u, int fmt) {
  long long snr, evm;
  char name[96];
  reference(energy, blk, u, fmt, &snr, &evm);
  uint32_t word = bnq_mon_estimate(energy, blk, u, fmt);
  snprintf(name, sizeof(name), "SNR E=%llu BLK=%d u=%d fmt=%d", energy, blk, u, fmt);
  check(name, (int16_t)(word & 0xFFFF), snr);
  snprintf(name, sizeof(name), "EVM E=%llu BLK=%d u=%d fmt=%d", energy, blk, u, fmt);
  check(name, word >> 16, evm);
}

/* TABLES */
static void test_tables(void) {
  check("TLOG[0]", bnq_mon_tlog(0), 0);
  check("TLOG[32]", bnq_mon_tlog(32), 150);
  check("TLOG[63]", bnq_mon_tlog(63), 253);
  check("TEXP[0]", bnq_mon_texp(0), 32768);
  check("TEXP[32]", bnq_mon_texp(32), 46341);
  check("TEXP[63]", bnq_mon_texp(63), 64830);
}

/* LIMITS AND SWEEP */
static void test_estimate(void) {
  /* no error, full clamps both ways, and one ULP of the 40-bit sum */
  check("E=0", bnq_mon_estimate(0, 0, 2, 0), 32767u);
  compare(1, 6, 7, 2);
  compare(1, 0, 2, 0);
  compare((1ull << 40) - 1, 0, 2, 0);
  compare((1ull << 40) - 1, 6, 8, 2);

  /* the six bits below the leading one, at every leading position */
  unsigned long long x = 0x9E3779B97F4A7C15ull;
  for (int n = 0; n < 40; n++)
    for (int trial = 0; trial < 40; trial++) {
      x ^= x << 13;
      x ^= x >> 7;
      x ^= x << 17;
      unsigned long long energy = (1ull << n) | (n > 0 ? x % (1ull << n) : 0);
      compare(energy, (int)(x >> 40) % 7, 2 + (int)(x >> 50) % 7, (int)(x >> 60) % 3);
    }
}

int main(void) {
  test_tables();
  test_estimate();
  printf("%d checks, %d failures\n", checks, failures);
  if (failures == 0) printf("TEST PASSED\n");
  return failures != 0;
}

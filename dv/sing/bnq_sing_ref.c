#include <math.h>
#include <stdint.h>
#include <stdlib.h>

/* The reference model keeps its singularity test private, so the decision is computed here again
   from the specification with 128-bit sums. The same code steers the tap sets towards the
   threshold. */

#define FILTERS 4
#define TAPS 15
#define VALUES (FILTERS * TAPS * 2)
#define TAP_MAX 2047
#define TAP_MIN (-2048)
#define BISECT_STEPS 60
#define TUNE_STEPS 400

#define PI 3.14159265358979323846

#define IDX(f, k, c) ((((f) * TAPS) + (k)) * 2 + (c))

enum { FILT_XX, FILT_XY, FILT_YX, FILT_YY };
enum { KIND_NEAR, KIND_NEAR_FULL, KIND_RANDOM, KIND_EXACT, KIND_DEGENERATE };

typedef __int128 wide;

typedef struct {
  wide cr, ci, px, py;
} sums_t;

typedef struct {
  double re, im;
} cpx;

/* RANDOM NUMBERS */
static uint64_t rng_state = 1;

static uint64_t next64(void) {
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double unit(void) { return (double)(next64() >> 11) * 0x1.0p-53; }

static int range(int lo, int hi) { return lo + (int)(next64() % (uint64_t)(hi - lo + 1)); }

void bnq_sing_ref_seed(int seed) {
  rng_state = 0x5EED000000000000ull ^ (uint32_t)seed;
  for (int i = 0; i < 4; i++) (void)next64();
}

/* SPECIFICATION */
static void add_tap(sums_t *s, const int *t, int k, int sign) {
  wide xxr = t[IDX(FILT_XX, k, 0)], xxi = t[IDX(FILT_XX, k, 1)];
  wide xyr = t[IDX(FILT_XY, k, 0)], xyi = t[IDX(FILT_XY, k, 1)];
  wide yxr = t[IDX(FILT_YX, k, 0)], yxi = t[IDX(FILT_YX, k, 1)];
  wide yyr = t[IDX(FILT_YY, k, 0)], yyi = t[IDX(FILT_YY, k, 1)];
  wide cr = xxr * yxr + xxi * yxi + xyr * yyr + xyi * yyi;
  wide ci = xxi * yxr - xxr * yxi + xyi * yyr - xyr * yyi;
  wide px = xxr * xxr + xxi * xxi + xyr * xyr + xyi * xyi;
  wide py = yxr * yxr + yxi * yxi + yyr * yyr + yyi * yyi;
  s->cr += sign * cr;
  s->ci += sign * ci;
  s->px += sign * px;
  s->py += sign * py;
}

static sums_t tap_sums(const int *t) {
  sums_t s = {0, 0, 0, 0};
  for (int k = 0; k < TAPS; k++) add_tap(&s, t, k, 1);
  return s;
}

/* Difference of the two sides of the test, and the decision. */
static int decide(int thr, const sums_t *s, wide *margin) {
  wide lhs = 16 * (s->cr * s->cr + s->ci * s->ci);
  wide rhs = (wide)thr * s->px * s->py;
  *margin = lhs - rhs;
  return s->px != 0 && s->py != 0 && lhs >= rhs;
}

int bnq_sing_ref_hit(int thr, const int *taps) {
  sums_t s = tap_sums(taps);
  wide margin;
  return decide(thr, &s, &margin);
}

/* Relative distance from the threshold, (lhs - rhs) / rhs, or 0 when rhs is 0. */
double bnq_sing_ref_gap(int thr, const int *taps) {
  sums_t s = tap_sums(taps);
  wide margin;
  (void)decide(thr, &s, &margin);
  wide rhs = (wide)thr * s.px * s.py;
  if (rhs == 0) return 0.0;
  return (double)margin / (double)rhs;
}

void bnq_sing_ref_sums(const int *taps, int64_t *sums) {
  sums_t s = tap_sums(taps);
  sums[0] = (int64_t)s.cr;
  sums[1] = (int64_t)s.ci;
  sums[2] = (int64_t)s.px;
  sums[3] = (int64_t)s.py;
}

/* TAP SET HELPERS */
static int used(int ntaps, int k) { return abs(k - 7) <= (ntaps - 1) / 2; }

static int clamp_tap(double v) {
  double r = floor(v + 0.5);
  if (r > TAP_MAX) return TAP_MAX;
  if (r < TAP_MIN) return TAP_MIN;
  return (int)r;
}

static int full_scale_value(void) {
  static const int extremes[] = {TAP_MAX, TAP_MIN, TAP_MIN + 1, TAP_MAX - 1};
  if (next64() & 1) return extremes[range(0, 3)];
  return (next64() & 1) ? range(1536, TAP_MAX) : -range(1536, -TAP_MIN);
}

static int scaled_value(int bits) {
  int hi = (1 << bits) - 1;
  int v = range(-hi - 1, hi);
  return v < TAP_MIN ? TAP_MIN : v > TAP_MAX ? TAP_MAX : v;
}

static void clear(int *t) {
  for (int i = 0; i < VALUES; i++) t[i] = 0;
}

/* Fills two filters, keeping at least one value nonzero. */
static void fill_pair(int *t, int first, int ntaps, int full) {
  static const double densities[] = {1.0, 0.6, 0.25};
  double density = densities[range(0, 2)];
  int bits = range(1, 12);
  int any = 0;
  for (int f = first; f < first + 2; f++)
    for (int k = 0; k < TAPS; k++)
      for (int c = 0; c < 2; c++) {
        int v = 0;
        if (used(ntaps, k) && unit() < density) v = full ? full_scale_value() : scaled_value(bits);
        t[IDX(f, k, c)] = v;
        any |= v != 0;
      }
  if (!any) t[IDX(first + range(0, 1), 7, range(0, 1))] = full ? full_scale_value() : range(1, TAP_MAX);
}

static cpx tap_at(const int *t, int f, int k) {
  cpx z = {t[IDX(f, k, 0)], t[IDX(f, k, 1)]};
  return z;
}

static cpx mul(cpx a, cpx b) {
  cpx z = {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
  return z;
}

/* NEAR-THRESHOLD CONSTRUCTION */
/* The Y taps are a rotated, scaled copy of the X taps plus the rotated orthogonal complement of the
   X taps, mixed by angle t, plus a fixed small offset. Then 16 |C|^2 / (Px Py) is close to
   16 cos^2 t, so a bisection on t brackets the threshold. */
typedef struct {
  int ntaps;
  double scale;
  cpx along, across;
  double offset[2][TAPS][2];
} mix_t;

static void build_y(int *t, const mix_t *m, double angle) {
  for (int g = 0; g < 2; g++)
    for (int k = 0; k < TAPS; k++) {
      if (!used(m->ntaps, k)) {
        t[IDX(FILT_YX + g, k, 0)] = t[IDX(FILT_YX + g, k, 1)] = 0;
        continue;
      }
      cpx x = tap_at(t, FILT_XX + g, k);
      cpx mirror = tap_at(t, g == 0 ? FILT_XY : FILT_XX, TAPS - 1 - k);
      cpx w = g == 0 ? (cpx){-mirror.re, mirror.im} : (cpx){mirror.re, -mirror.im};
      cpx a = mul(m->along, x), b = mul(m->across, w);
      double ca = m->scale * cos(angle), sa = m->scale * sin(angle);
      t[IDX(FILT_YX + g, k, 0)] = clamp_tap(ca * a.re + sa * b.re + m->offset[g][k][0]);
      t[IDX(FILT_YX + g, k, 1)] = clamp_tap(ca * a.im + sa * b.im + m->offset[g][k][1]);
    }
}

static int hit_at(int *t, const mix_t *m, int thr, double angle) {
  build_y(t, m, angle);
  return bnq_sing_ref_hit(thr, t);
}

/* Single-LSB steps that move the set closer to the threshold without crossing it. */
static void tune(int *t, int thr, int ntaps) {
  sums_t s = tap_sums(t);
  wide margin;
  int side = decide(thr, &s, &margin);
  wide best = margin < 0 ? -margin : margin;
  for (int step = 0; step < TUNE_STEPS && best != 0; step++) {
    int f = (next64() % 4 == 0) ? range(FILT_XX, FILT_XY) : range(FILT_YX, FILT_YY);
    int k = range(7 - (ntaps - 1) / 2, 7 + (ntaps - 1) / 2);
    int i = IDX(f, k, range(0, 1));
    int old = t[i];
    int v = old + ((next64() & 1) ? 1 : -1);
    if (v > TAP_MAX || v < TAP_MIN) continue;
    sums_t n = s;
    add_tap(&n, t, k, -1);
    t[i] = v;
    add_tap(&n, t, k, 1);
    wide m;
    int d = decide(thr, &n, &m);
    wide a = m < 0 ? -m : m;
    if (d == side && a < best) {
      s = n;
      best = a;
    } else {
      t[i] = old;
    }
  }
}

static void make_near(int *t, int thr, int ntaps, int full) {
  static const cpx quadrants[] = {{1, 0}, {0, 1}, {-1, 0}, {0, -1}};
  mix_t m;
  m.ntaps = ntaps;
  clear(t);
  fill_pair(t, FILT_XX, ntaps, full);
  double phase = 2 * PI * unit();
  m.along = (cpx){cos(phase), sin(phase)};
  phase = 2 * PI * unit();
  m.across = (cpx){cos(phase), sin(phase)};
  m.scale = full ? 1.0 : pow(2.0, 6 * unit() - 3);
  double spread = (double)range(0, 3) * unit();
  for (int g = 0; g < 2; g++)
    for (int k = 0; k < TAPS; k++)
      for (int c = 0; c < 2; c++) m.offset[g][k][c] = spread * (2 * unit() - 1);

  /* THR 0: exactly orthogonal, which still meets 16 |C|^2 >= 0 */
  if (thr == 0) {
    m.along = quadrants[0];
    m.across = quadrants[range(0, 3)];
    m.scale = 1.0;
    for (int g = 0; g < 2; g++)
      for (int k = 0; k < TAPS; k++) m.offset[g][k][0] = m.offset[g][k][1] = 0.0;
    build_y(t, &m, PI / 2);
    if (next64() & 1) {
      int i = IDX(range(FILT_YX, FILT_YY), 7, range(0, 1));
      t[i] = clamp_tap(t[i] + ((t[i] < 0) ? 1 : -1));
    }
    return;
  }

  /* BISECTION */
  double lo = 0.0, hi = PI / 2;
  if (!hit_at(t, &m, thr, lo) || hit_at(t, &m, thr, hi)) {
    build_y(t, &m, unit() * PI / 2);
    return;
  }
  for (int i = 0; i < BISECT_STEPS; i++) {
    double mid = 0.5 * (lo + hi);
    if (hit_at(t, &m, thr, mid))
      lo = mid;
    else
      hi = mid;
  }
  build_y(t, &m, (next64() & 1) ? lo : hi);
  tune(t, thr, ntaps);
}

/* OTHER SETS */
static void make_exact(int *t, int ntaps) {
  static const cpx quadrants[] = {{1, 0}, {0, 1}, {-1, 0}, {0, -1}};
  mix_t m;
  m.ntaps = ntaps;
  m.scale = 1.0;
  m.along = quadrants[range(0, 3)];
  m.across = quadrants[range(0, 3)];
  for (int g = 0; g < 2; g++)
    for (int k = 0; k < TAPS; k++) m.offset[g][k][0] = m.offset[g][k][1] = 0.0;
  clear(t);
  fill_pair(t, FILT_XX, ntaps, next64() & 1);
  build_y(t, &m, (next64() & 1) ? 0.0 : PI / 2);
}

static void make_degenerate(int *t, int ntaps) {
  int full = next64() & 1;
  clear(t);
  switch (range(0, 4)) {
    case 0:
      break;
    case 1:
      fill_pair(t, FILT_XX, ntaps, full);
      break;
    case 2:
      fill_pair(t, FILT_YX, ntaps, full);
      break;
    case 3: {
      int f = range(FILT_XX, FILT_XY), g = range(FILT_YX, FILT_YY);
      int kx = range(7 - (ntaps - 1) / 2, 7 + (ntaps - 1) / 2);
      int ky = (next64() & 1) ? kx : range(7 - (ntaps - 1) / 2, 7 + (ntaps - 1) / 2);
      t[IDX(f, kx, range(0, 1))] = full ? full_scale_value() : scaled_value(range(1, 12));
      t[IDX(g, ky, range(0, 1))] = full ? full_scale_value() : scaled_value(range(1, 12));
      break;
    }
    default: {
      /* one filter of each side left, the other two zero */
      int fx = range(FILT_XX, FILT_XY), fy = range(FILT_YX, FILT_YY);
      fill_pair(t, FILT_XX, ntaps, full);
      fill_pair(t, FILT_YX, ntaps, full);
      for (int k = 0; k < TAPS; k++)
        for (int c = 0; c < 2; c++) t[IDX(fx, k, c)] = t[IDX(fy, k, c)] = 0;
      break;
    }
  }
}

void bnq_sing_ref_make(int kind, int thr, int ntaps, int *taps) {
  switch (kind) {
    case KIND_NEAR:
      make_near(taps, thr, ntaps, 0);
      break;
    case KIND_NEAR_FULL:
      make_near(taps, thr, ntaps, 1);
      break;
    case KIND_EXACT:
      make_exact(taps, ntaps);
      break;
    case KIND_DEGENERATE:
      make_degenerate(taps, ntaps);
      break;
    default:
      clear(taps);
      fill_pair(taps, FILT_XX, ntaps, next64() & 1);
      fill_pair(taps, FILT_YX, ntaps, next64() & 1);
      break;
  }
}

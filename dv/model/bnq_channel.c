#include "bnq_channel.h"

#include <complex.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

/* PULSE AND DELAY FILTERS */
/* A raised cosine with roll-off 0.25 keeps the symbol instants free of
   intersymbol interference, so sample 2m of a clean channel is symbol m. */
#define ROLLOFF 0.25
#define PULSE_SPAN 12    /* symbols each side */
#define DELAY_SPAN 20    /* samples each side */
#define NL_MEMORY 2      /* symbols each side */
#define RX_SPAN 48       /* samples each side */
#define RX_CUTOFF 0.7    /* receiver filter edge, in symbol rates */

static const double nl_weight[2 * NL_MEMORY + 1] = {0.1, 0.2, 0.4, 0.2, 0.1};

/* PRNG */
static uint64_t splitmix64(uint64_t *x) {
  uint64_t z = (*x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

void bnq_rng_seed(bnq_rng *rng, uint64_t seed) {
  uint64_t x = seed;
  for (int i = 0; i < 4; i++) rng->s[i] = splitmix64(&x);
}

uint64_t bnq_rng_next(bnq_rng *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double bnq_rng_uniform(bnq_rng *rng) { return (double)(bnq_rng_next(rng) >> 11) * 0x1.0p-53; }

double bnq_rng_gauss(bnq_rng *rng) {
  double u = 1.0 - bnq_rng_uniform(rng);
  double v = bnq_rng_uniform(rng);
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

/* HELPERS */
int bnq_chan_levels(int fmt) { return fmt == BNQ_CHAN_QAM64 ? 8 : fmt == BNQ_CHAN_QAM16 ? 4 : 2; }

static double raised_cosine(double t) {
  double x = M_PI * t;
  double sinc = fabs(t) < 1e-12 ? 1.0 : sin(x) / x;
  double d = 1.0 - 4.0 * ROLLOFF * ROLLOFF * t * t;
  if (fabs(d) < 1e-9) return (M_PI / 4.0) * sinc;
  return sinc * cos(ROLLOFF * x) / d;
}

static double delay_tap(double k) {
  double x = M_PI * k;
  double sinc = fabs(k) < 1e-12 ? 1.0 : sin(x) / x;
  double window = 0.5 + 0.5 * cos(M_PI * k / (DELAY_SPAN + 1));
  return fabs(k) > DELAY_SPAN + 1 ? 0.0 : sinc * window;
}

/* The receiver filter passes the whole signal band and limits the noise to
   about the symbol rate, as the subcarrier filter ahead of the engine does. */
static void receive_filter(double complex *x, long n) {
  double taps[2 * RX_SPAN + 1];
  for (int k = -RX_SPAN; k <= RX_SPAN; k++) {
    double cutoff = RX_CUTOFF / 2.0;
    double sinc = k == 0 ? 2.0 * cutoff : sin(2.0 * M_PI * cutoff * k) / (M_PI * k);
    taps[k + RX_SPAN] = sinc * (0.5 + 0.5 * cos(M_PI * k / (RX_SPAN + 1)));
  }
  double complex *src = malloc(sizeof(*src) * n);
  memcpy(src, x, sizeof(*src) * n);
  for (long i = 0; i < n; i++) {
    double complex acc = 0.0;
    for (int k = -RX_SPAN; k <= RX_SPAN; k++)
      if (i - k >= 0 && i - k < n) acc += src[i - k] * taps[k + RX_SPAN];
    x[i] = acc;
  }
  free(src);
}

static void random_unitary(bnq_rng *rng, double complex u[2][2]) {
  double g[4], norm = 0.0;
  for (int i = 0; i < 4; i++) {
    g[i] = bnq_rng_gauss(rng);
    norm += g[i] * g[i];
  }
  norm = sqrt(norm);
  double complex a = (g[0] + I * g[1]) / norm;
  double complex b = (g[2] + I * g[3]) / norm;
  double complex phase = cexp(I * 2.0 * M_PI * bnq_rng_uniform(rng));
  u[0][0] = a * phase;
  u[0][1] = -conj(b) * phase;
  u[1][0] = b * phase;
  u[1][1] = conj(a) * phase;
}

static void mix(double complex u[2][2], double complex *x, double complex *y, long n) {
  for (long i = 0; i < n; i++) {
    double complex p = u[0][0] * x[i] + u[0][1] * y[i];
    double complex q = u[1][0] * x[i] + u[1][1] * y[i];
    x[i] = p;
    y[i] = q;
  }
}

static void fractional_delay(double complex *x, long n, double delay) {
  double complex *src = malloc(sizeof(*src) * n);
  memcpy(src, x, sizeof(*src) * n);
  for (long i = 0; i < n; i++) {
    double complex acc = 0.0;
    for (long k = -DELAY_SPAN; k <= DELAY_SPAN; k++) {
      long j = i - k;
      if (j >= 0 && j < n) acc += src[j] * delay_tap(k - delay);
    }
    x[i] = acc;
  }
  free(src);
}

static int8_t quantize8(double x) {
  double r = round(x);
  if (r > 127.0) r = 127.0;
  if (r < -128.0) r = -128.0;
  return (int8_t)r;
}

/* GENERATOR */
void bnq_chan_defaults(bnq_chan_cfg *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->fmt = BNQ_CHAN_QAM16;
  cfg->snr_db = 20.0;
  cfg->linewidth = 1e-4;
  cfg->dgd = 0.5;
  cfg->pol_rotate = 1;
  cfg->in_rms = 32.0;
  cfg->seed = 1;
}

int bnq_chan_generate(const bnq_chan_cfg *cfg, long nsym, bnq_chan_out *out) {
  long nsamp = 2 * nsym;
  int levels = bnq_chan_levels(cfg->fmt);
  double es = 2.0 * (levels * levels - 1) / 3.0;
  bnq_rng rng;
  bnq_rng_seed(&rng, cfg->seed);

  out->nsym = nsym;
  out->tx = malloc(4 * nsym);
  out->samples = malloc(4 * nsamp);
  double complex *sym[2], *sig[2];
  for (int p = 0; p < 2; p++) {
    sym[p] = malloc(sizeof(double complex) * nsym);
    sig[p] = calloc(nsamp, sizeof(double complex));
  }
  if (!out->tx || !out->samples) return -1;

  /* symbols */
  for (long m = 0; m < nsym; m++) {
    for (int c = 0; c < 4; c++) {
      int level = 2 * (int)(bnq_rng_next(&rng) % (uint64_t)levels) - (levels - 1);
      out->tx[4 * m + c] = (int8_t)level;
    }
    sym[0][m] = out->tx[4 * m] + I * out->tx[4 * m + 1];
    sym[1][m] = out->tx[4 * m + 2] + I * out->tx[4 * m + 3];
  }

  /* nonlinear phase from the power of both polarizations */
  if (cfg->gamma != 0.0) {
    double *power = malloc(sizeof(double) * nsym);
    for (long m = 0; m < nsym; m++)
      power[m] = (creal(sym[0][m] * conj(sym[0][m])) + creal(sym[1][m] * conj(sym[1][m]))) / (2.0 * es);
    for (long m = 0; m < nsym; m++) {
      double phi = 0.0;
      for (int k = -NL_MEMORY; k <= NL_MEMORY; k++)
        if (m + k >= 0 && m + k < nsym) phi += nl_weight[k + NL_MEMORY] * power[m + k];
      double complex rot = cexp(I * cfg->gamma * phi);
      sym[0][m] *= rot;
      sym[1][m] *= rot;
    }
    free(power);
  }

  /* pulse shaping at two samples per symbol */
  double pulse[4 * PULSE_SPAN + 1], pulse_energy = 0.0;
  for (int d = -2 * PULSE_SPAN; d <= 2 * PULSE_SPAN; d++) {
    pulse[d + 2 * PULSE_SPAN] = raised_cosine(d / 2.0);
    pulse_energy += pulse[d + 2 * PULSE_SPAN] * pulse[d + 2 * PULSE_SPAN];
  }
  for (int p = 0; p < 2; p++)
    for (long m = 0; m < nsym; m++)
      for (int d = -2 * PULSE_SPAN; d <= 2 * PULSE_SPAN; d++) {
        long n = 2 * m + d;
        if (n >= 0 && n < nsamp) sig[p][n] += sym[p][m] * pulse[d + 2 * PULSE_SPAN];
      }

  /* DGD between principal states, then polarization rotation */
  double complex u[2][2];
  if (cfg->pol_rotate) {
    random_unitary(&rng, u);
    mix(u, sig[0], sig[1], nsamp);
  }
  if (cfg->dgd != 0.0) {
    fractional_delay(sig[0], nsamp, cfg->dgd);
    fractional_delay(sig[1], nsamp, -cfg->dgd);
  }
  if (cfg->pol_rotate) {
    random_unitary(&rng, u);
    mix(u, sig[0], sig[1], nsamp);
  }

  /* frequency offset and laser phase noise */
  double theta = 2.0 * M_PI * bnq_rng_uniform(&rng);
  double step = sqrt(2.0 * M_PI * cfg->linewidth / 2.0);
  for (long n = 0; n < nsamp; n++) {
    double complex rot = cexp(I * (theta + M_PI * cfg->freq_offset * n));
    sig[0][n] *= rot;
    sig[1][n] *= rot;
    theta += step * bnq_rng_gauss(&rng);
  }

  /* ASE noise, Es/N0 with N0 taken at the sample spacing of T/2 */
  double signal_power = es * pulse_energy / 2.0;
  double noise_power = cfg->snr_db >= 99.0 ? 0.0 : 2.0 * signal_power / pow(10.0, cfg->snr_db / 10.0);
  double sigma = sqrt(noise_power / 2.0);
  for (int p = 0; p < 2; p++)
    for (long n = 0; n < nsamp; n++) sig[p][n] += sigma * (bnq_rng_gauss(&rng) + I * bnq_rng_gauss(&rng));
  for (int p = 0; p < 2; p++) receive_filter(sig[p], nsamp);
  noise_power *= RX_CUTOFF;

  /* 8-bit quantization */
  out->scale = cfg->in_rms / sqrt((signal_power + noise_power) / 2.0);
  for (long n = 0; n < nsamp; n++) {
    out->samples[4 * n] = quantize8(out->scale * creal(sig[0][n]));
    out->samples[4 * n + 1] = quantize8(out->scale * cimag(sig[0][n]));
    out->samples[4 * n + 2] = quantize8(out->scale * creal(sig[1][n]));
    out->samples[4 * n + 3] = quantize8(out->scale * cimag(sig[1][n]));
  }

  for (int p = 0; p < 2; p++) {
    free(sym[p]);
    free(sig[p]);
  }
  return 0;
}

void bnq_chan_release(bnq_chan_out *out) {
  free(out->tx);
  free(out->samples);
  out->tx = NULL;
  out->samples = NULL;
}

/* BEAT PACKING */
void bnq_chan_beat(const bnq_chan_out *out, long beat, uint32_t tdata[8]) {
  for (int k = 0; k < 8; k++) {
    long n = 8 * beat + k;
    uint32_t word = 0;
    if (n < 2 * out->nsym)
      for (int c = 0; c < 4; c++) word |= (uint32_t)(uint8_t)out->samples[4 * n + c] << (8 * c);
    tdata[k] = word;
  }
}

/* OUTPUT SNR */
#define MAX_DELAY 3

static double complex tx_symbol(const int8_t *tx, long m, int pol) { return tx[4 * m + 2 * pol] + I * tx[4 * m + 2 * pol + 1]; }

/* The scale of the received symbols is fitted, so the figure is signal over
   error power whatever the output unit. */
static void fit(const int8_t *tx, long nsym, const double *rx, long first, long count, int out, int source, int quadrant,
                int delay, double *signal, double *error) {
  double complex rot = cpow(I, quadrant);
  double cross = 0.0, ref_power = 0.0, rx_power = 0.0;
  for (long m = first; m < first + count; m++) {
    long t = m - delay;
    if (t < 0 || t >= nsym) continue;
    double complex ref = tx_symbol(tx, t, source);
    double complex got = (rx[4 * m + 2 * out] + I * rx[4 * m + 2 * out + 1]) * rot;
    cross += creal(got * conj(ref));
    ref_power += creal(ref * conj(ref));
    rx_power += creal(got * conj(got));
  }
  double gain = ref_power > 0.0 && cross > 0.0 ? cross / ref_power : 0.0;
  *signal = gain * gain * ref_power;
  *error = rx_power - 2.0 * gain * cross + gain * gain * ref_power;
  if (*error < 1e-30) *error = 1e-30;
}

double bnq_chan_snr(const int8_t *tx, long nsym, const double *rx, long first, long count, bnq_chan_align *align) {
  double best_snr = -1e9;
  for (int swap = 0; swap < 2; swap++) {
    double signal_total = 0.0, error_total = 0.0;
    bnq_chan_align trial;
    for (int out = 0; out < 2; out++) {
      int source = out ^ swap;
      double best = -1.0, best_signal = 0.0, best_error = 1.0;
      for (int quadrant = 0; quadrant < 4; quadrant++)
        for (int delay = -MAX_DELAY; delay <= MAX_DELAY; delay++) {
          double signal, error;
          fit(tx, nsym, rx, first, count, out, source, quadrant, delay, &signal, &error);
          if (signal / error > best) {
            best = signal / error;
            best_signal = signal;
            best_error = error;
            trial.quadrant[out] = quadrant;
            trial.delay[out] = delay;
          }
        }
      trial.source[out] = source;
      trial.snr_db[out] = 10.0 * log10(best);
      signal_total += best_signal;
      error_total += best_error;
    }
    double snr = 10.0 * log10(signal_total / error_total);
    if (snr > best_snr) {
      best_snr = snr;
      if (align) *align = trial;
    }
  }
  return best_snr;
}

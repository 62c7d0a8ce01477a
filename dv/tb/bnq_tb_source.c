#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define SOURCE_PI 3.14159265358979323846

#define SOURCE_CHANNEL 0
#define SOURCE_FULL_SCALE 1
#define SOURCE_UNIFORM 2
#define SOURCE_LEVELS 3

typedef struct {
  uint64_t state;
  int kind;
  int levels;
  double amplitude;
  double noise;
  double frequency; /* radians per sample */
  double linewidth; /* phase walk standard deviation per sample, radians */
  double phase;
  double jones[2][2][2]; /* [out][in][re, im] */
  double isi[2];         /* echo one sample later, re and im */
  double next[2][2];     /* next symbol per polarization */
  double last[2][2];     /* last sample per polarization, before the echo */
  long long samples;     /* samples drawn so far per polarization */
  double step_phase[2];  /* phase added by the steps so far, per received polarization */
  int steps;
  struct {
    long long symbol;
    int mask; /* bit q: received polarization q */
    double radians;
  } step[64];
} source_t;

/* RANDOM NUMBERS */
static uint64_t next_random(source_t *s) {
  s->state ^= s->state >> 12;
  s->state ^= s->state << 25;
  s->state ^= s->state >> 27;
  return s->state * 2685821657736338717ULL;
}

static double uniform(source_t *s) { return (double)(next_random(s) >> 11) * (1.0 / 9007199254740992.0); }

static double gaussian(source_t *s) {
  double u = uniform(s);
  double v = uniform(s);
  if (u < 1e-300) u = 1e-300;
  return sqrt(-2.0 * log(u)) * cos(2.0 * SOURCE_PI * v);
}

static int clamp8(double x) {
  long v = lround(x);
  if (v > 127) return 127;
  if (v < -128) return -128;
  return (int)v;
}

/* SYMBOLS */
static double level(source_t *s) {
  int m = s->levels;
  int k = (int)(next_random(s) >> 33) % m;
  return (double)(2 * k - (m - 1)) / (double)(m - 1);
}

static void draw_symbol(source_t *s, int pol) {
  s->next[pol][0] = level(s);
  s->next[pol][1] = level(s);
}

void *bnq_tb_source_new(int seed, int kind, int format, int amplitude, double snr_db, double frequency,
                        double linewidth) {
  source_t *s = (source_t *)calloc(1, sizeof(source_t));
  if (!s) return NULL;
  s->state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(uint32_t)seed * 0xD1B54A32D192ED03ULL);
  if (s->state == 0) s->state = 1;
  s->kind = kind;
  s->levels = format == 2 ? 8 : format == 1 ? 4 : 2;
  s->amplitude = amplitude;
  s->noise = amplitude * pow(10.0, -snr_db / 20.0) / sqrt(2.0);
  s->frequency = 2.0 * SOURCE_PI * frequency;
  s->linewidth = linewidth;

  /* polarization rotation, a random unitary Jones matrix */
  double theta = uniform(s) * SOURCE_PI;
  double phi = uniform(s) * 2.0 * SOURCE_PI;
  s->jones[0][0][0] = cos(theta);
  s->jones[0][1][0] = -sin(theta) * cos(phi);
  s->jones[0][1][1] = sin(theta) * sin(phi);
  s->jones[1][0][0] = sin(theta) * cos(phi);
  s->jones[1][0][1] = sin(theta) * sin(phi);
  s->jones[1][1][0] = cos(theta);
  s->isi[0] = 0.15 * (uniform(s) - 0.5);
  s->isi[1] = 0.15 * (uniform(s) - 0.5);
  for (int p = 0; p < 2; p++) draw_symbol(s, p);
  return s;
}

void bnq_tb_source_free(void *handle) { free(handle); }

/* CHANNEL SHAPES */
/* Rotation angle theta 0 gives the identity, so each received polarization
   carries its own tributary. */
void bnq_tb_source_jones(void *handle, double theta, double phi, double echo) {
  source_t *s = (source_t *)handle;
  memset(s->jones, 0, sizeof(s->jones));
  s->jones[0][0][0] = cos(theta);
  s->jones[0][1][0] = -sin(theta) * cos(phi);
  s->jones[0][1][1] = sin(theta) * sin(phi);
  s->jones[1][0][0] = sin(theta) * cos(phi);
  s->jones[1][0][1] = sin(theta) * sin(phi);
  s->jones[1][1][0] = cos(theta);
  s->isi[0] *= echo;
  s->isi[1] *= echo;
}

/* The step takes effect on the symbol instant of the given symbol, so the
   sample before it still carries the old phase. Returns 1 when the table is
   full and the step is not taken. */
int bnq_tb_source_step(void *handle, long long symbol, int mask, double radians) {
  source_t *s = (source_t *)handle;
  if (s->steps >= 64) return 1;
  s->step[s->steps].symbol = symbol;
  s->step[s->steps].mask = mask;
  s->step[s->steps].radians = radians;
  s->steps++;
  return 0;
}

long long bnq_tb_source_symbols(void *handle) { return ((source_t *)handle)->samples / 2; }

/* One beat: eight samples per polarization at two samples per symbol. */
void bnq_tb_source_beat(void *handle, uint32_t *tdata) {
  source_t *s = (source_t *)handle;
  for (int k = 0; k < 8; k++) {
    int byte[4];
    if (s->kind == SOURCE_FULL_SCALE) {
      for (int c = 0; c < 4; c++) byte[c] = (next_random(s) >> 40) & 1 ? 127 : -128;
    } else if (s->kind == SOURCE_UNIFORM) {
      for (int c = 0; c < 4; c++) byte[c] = (int)((next_random(s) >> 40) & 0xFF) - 128;
    } else if (s->kind == SOURCE_LEVELS) {
      /* constellation points without noise, held for both samples of a symbol */
      if ((k & 1) == 0)
        for (int p = 0; p < 2; p++) draw_symbol(s, p);
      for (int p = 0; p < 2; p++)
        for (int c = 0; c < 2; c++) byte[2 * p + c] = clamp8(s->amplitude * s->next[p][c]);
    } else {
      /* symbol instant on even samples, the mean of two symbols between them */
      double x[2][2];
      for (int p = 0; p < 2; p++) {
        double current[2] = {s->next[p][0], s->next[p][1]};
        if (k & 1) {
          draw_symbol(s, p);
          x[p][0] = 0.5 * (current[0] + s->next[p][0]);
          x[p][1] = 0.5 * (current[1] + s->next[p][1]);
        } else {
          x[p][0] = current[0];
          x[p][1] = current[1];
        }
      }

      /* echo, polarization rotation, carrier offset and phase noise, then noise */
      double e[2][2];
      for (int p = 0; p < 2; p++) {
        e[p][0] = x[p][0] + s->isi[0] * s->last[p][0] - s->isi[1] * s->last[p][1];
        e[p][1] = x[p][1] + s->isi[0] * s->last[p][1] + s->isi[1] * s->last[p][0];
        s->last[p][0] = x[p][0];
        s->last[p][1] = x[p][1];
      }
      s->phase += s->frequency + s->linewidth * gaussian(s);
      s->phase = fmod(s->phase, 2.0 * SOURCE_PI);
      if (s->samples % 2 == 0)
        for (int i = 0; i < s->steps; i++)
          if (s->step[i].symbol == s->samples / 2)
            for (int q = 0; q < 2; q++)
              if (s->step[i].mask >> q & 1) s->step_phase[q] += s->step[i].radians;
      for (int q = 0; q < 2; q++) {
        double c = cos(s->phase + s->step_phase[q]);
        double sn = sin(s->phase + s->step_phase[q]);
        double re = 0.0;
        double im = 0.0;
        for (int p = 0; p < 2; p++) {
          re += s->jones[q][p][0] * e[p][0] - s->jones[q][p][1] * e[p][1];
          im += s->jones[q][p][0] * e[p][1] + s->jones[q][p][1] * e[p][0];
        }
        double rr = re * c - im * sn;
        double ri = re * sn + im * c;
        byte[2 * q] = clamp8(s->amplitude * rr + s->noise * gaussian(s));
        byte[2 * q + 1] = clamp8(s->amplitude * ri + s->noise * gaussian(s));
      }
    }
    uint32_t word = 0;
    for (int c = 0; c < 4; c++) word |= ((uint32_t)byte[c] & 0xFFu) << (8 * c);
    tdata[k] = word;
    s->samples++;
  }
}

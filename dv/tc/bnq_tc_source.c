#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "../model/bnq_channel.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

typedef struct {
  bnq_chan_out out;
  int fmt;
  int beats;
} tc_source;

static int8_t clamp8(double x) {
  double r = round(x);
  if (r > 127.0) r = 127.0;
  if (r < -128.0) r = -128.0;
  return (int8_t)r;
}

/* A capture of the channel generator with an extra carrier phase: a ramp of
   ramp_turns over the whole capture and a step of step_turns from beat
   step_beat on (negative for none). Both are applied after quantization so
   that the rest of the capture is unchanged. */
void *bnq_tc_src_new(int fmt, int beats, double snr_db, double freq, double linewidth, int pol_rotate, double in_rms,
                     int seed, int step_beat, double step_turns, double ramp_turns) {
  tc_source *s = calloc(1, sizeof(*s));
  bnq_chan_cfg cfg;
  bnq_chan_defaults(&cfg);
  cfg.fmt = fmt;
  cfg.snr_db = snr_db;
  cfg.freq_offset = freq;
  cfg.linewidth = linewidth;
  cfg.pol_rotate = pol_rotate;
  cfg.dgd = pol_rotate ? 0.25 : 0.0;
  cfg.in_rms = in_rms;
  cfg.seed = (uint64_t)(uint32_t)seed * 0x9E3779B97F4A7C15ull + 1;
  s->fmt = fmt;
  s->beats = beats;
  if (bnq_chan_generate(&cfg, 4L * beats, &s->out) != 0) {
    free(s);
    return 0;
  }
  long nsamp = 8L * beats;
  for (long n = 0; n < nsamp; n++) {
    double turns = ramp_turns * (double)n / (double)nsamp;
    if (step_beat >= 0 && n >= 8L * step_beat) turns += step_turns;
    if (turns == 0.0) continue;
    double c = cos(2.0 * M_PI * turns), sn = sin(2.0 * M_PI * turns);
    for (int p = 0; p < 2; p++) {
      int8_t *x = &s->out.samples[4 * n + 2 * p];
      double re = x[0], im = x[1];
      x[0] = clamp8(re * c - im * sn);
      x[1] = clamp8(re * sn + im * c);
    }
  }
  return s;
}

void bnq_tc_src_free(void *h) {
  tc_source *s = h;
  if (!s) return;
  bnq_chan_release(&s->out);
  free(s);
}

void bnq_tc_src_beat(void *h, int beat, uint32_t *tdata) { bnq_chan_beat(&((tc_source *)h)->out, beat, tdata); }

/* Reference word of a beat from the transmitted symbols: byte 4p + i holds
   the level indices of symbol i of polarization p. */
void bnq_tc_src_ref(void *h, int beat, uint32_t *word) {
  tc_source *s = h;
  int m = bnq_chan_levels(s->fmt) - 1;
  memset(word, 0, 32);
  for (int p = 0; p < 2; p++)
    for (int i = 0; i < 4; i++) {
      const int8_t *tx = &s->out.tx[4 * (4L * beat + i) + 2 * p];
      int byte = ((tx[0] + m) / 2) | (((tx[1] + m) / 2) << 3);
      int j = 4 * p + i;
      word[j / 4] |= (uint32_t)byte << (8 * (j % 4));
    }
}

/* Turns the reference levels of polarization p by rot[p] quarter turns and
   moves them to polarization p ^ swap. */
void bnq_tc_ref_turn(uint32_t *word, int fmt, int rot_x, int rot_y, int swap) {
  int m = bnq_chan_levels(fmt) - 1;
  int rot[2] = {rot_x & 3, rot_y & 3};
  uint8_t in[8], out[8];
  for (int j = 0; j < 8; j++) in[j] = (uint8_t)(word[j / 4] >> (8 * (j % 4)));
  for (int p = 0; p < 2; p++)
    for (int i = 0; i < 4; i++) {
      int li = 2 * (in[4 * p + i] & 7) - m, lq = 2 * ((in[4 * p + i] >> 3) & 7) - m;
      for (int k = 0; k < rot[p]; k++) {
        int t = -lq;
        lq = li;
        li = t;
      }
      out[4 * (p ^ swap) + i] = (uint8_t)(((li + m) / 2) | (((lq + m) / 2) << 3));
    }
  word[0] = word[1] = 0;
  for (int j = 0; j < 8; j++) word[j / 4] |= (uint32_t)out[j] << (8 * (j % 4));
}

/* Moves the I level of one reference symbol to another legal level. */
void bnq_tc_ref_flip(uint32_t *word, int fmt, int pol, int sym) {
  int m = bnq_chan_levels(fmt);
  int j = 4 * pol + sym;
  int byte = (int)((word[j / 4] >> (8 * (j % 4))) & 0xFF);
  int idx = byte & 7;
  idx = (idx + 1) % m;
  byte = (byte & ~7) | idx;
  word[j / 4] &= ~(0xFFu << (8 * (j % 4)));
  word[j / 4] |= (uint32_t)byte << (8 * (j % 4));
}

#include <math.h>
#include <string.h>

#include "bnq_model_int.h"

/* ROUNDING AND LIMITS */
int64_t bnq_rnd(int64_t x, int s) {
  if (s <= 0) return x;
  return (x + ((int64_t)1 << (s - 1))) >> s;
}

int64_t bnq_sat(int64_t x, int w, int *count) {
  int64_t hi = ((int64_t)1 << (w - 1)) - 1;
  int64_t lo = -((int64_t)1 << (w - 1));
  return bnq_clamp(x, lo, hi, count);
}

int64_t bnq_clamp(int64_t x, int64_t lo, int64_t hi, int *count) {
  if (x > hi) {
    if (count) (*count)++;
    return hi;
  }
  if (x < lo) {
    if (count) (*count)++;
    return lo;
  }
  return x;
}

/* SINE TABLE */
int bnq_cos[1024], bnq_sin[1024];
static int trig_ready;

void bnq_trig_init(void) {
  if (trig_ready) return;
  const double pi = 3.14159265358979323846;
  for (int k = 0; k < 1024; k++) {
    bnq_cos[k] = (int)round(2047.0 * cos(2.0 * pi * k / 1024.0));
    bnq_sin[k] = (int)round(2047.0 * sin(2.0 * pi * k / 1024.0));
  }
  trig_ready = 1;
}

void bnq_rot(int zr, int zi, int k, int *wr, int *wi) {
  int64_t c = bnq_cos[k & 1023], s = bnq_sin[k & 1023];
  *wr = (int)bnq_rnd(zr * c - zi * s, 11);
  *wi = (int)bnq_rnd(zr * s + zi * c, 11);
}

void bnq_derot(int zr, int zi, int k, int *wr, int *wi) {
  int64_t c = bnq_cos[k & 1023], s = bnq_sin[k & 1023];
  *wr = (int)bnq_rnd(zr * c + zi * s, 11);
  *wi = (int)bnq_rnd(zi * c - zr * s, 11);
}

/* CORDIC ANGLE, PH16 */
int bnq_angle(int zr, int zi) {
  static const int table[12] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5};
  int64_t x = (int16_t)zr, y = (int16_t)zi, a = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    a = 32768;
  }
  for (int i = 0; i < 12; i++) {
    int64_t xs = x >> i, ys = y >> i;
    if (y >= 0) {
      x = x + ys;
      y = y - xs;
      a += table[i];
    } else {
      x = x - ys;
      y = y + xs;
      a -= table[i];
    }
  }
  return (int)(a & 0xFFFF);
}

/* DECISION */
int bnq_fmt_levels(int fmt) { return fmt == 2 ? 8 : fmt == 1 ? 4 : 2; }

int bnq_slice(int u, int dec_shift, int fmt) {
  int m = bnq_fmt_levels(fmt);
  int64_t level = 2 * ((int64_t)u >> (dec_shift + 1)) + 1;
  level = bnq_clamp(level, -(m - 1), m - 1, 0);
  return (int)(level << dec_shift);
}

/* SETTINGS SET FROM ITS BITS */
static uint32_t field(const uint32_t *w, int off, int len) {
  uint32_t v = 0;
  for (int b = 0; b < len; b++) {
    int bit = off + b;
    v |= ((w[bit >> 5] >> (bit & 31)) & 1u) << b;
  }
  return v;
}

void bnq_cfg_from_bits(bnq_cfg *c, const uint32_t *w) {
  memset(c, 0, sizeof(*c));
  c->rate = (int)field(w, 0, 2);
  c->S = c->rate == 0 ? 4 : c->rate == 1 ? 2 : 1;
  c->fmt = (int)field(w, 2, 2);
  c->agc_en = (int)field(w, 4, 1);
  c->agc_shift = (int)field(w, 5, 4);
  c->agc_init = (int)field(w, 9, 16);
  c->agc_target = (int)field(w, 25, 16);
  c->ntaps = (int)field(w, 41, 4);
  c->adapt_en = (int)field(w, 45, 1);
  c->adapt_blk = (int)field(w, 46, 3);
  c->mu_cma = (int)field(w, 49, 5);
  c->mu_dd = (int)field(w, 54, 5);
  c->dd_en = (int)field(w, 59, 1);
  c->dd_hold = (int)field(w, 60, 4);
  c->dd_thr = (int)field(w, 64, 16);
  c->cma_r = (int)field(w, 80, 24);
  c->sing_en = (int)field(w, 104, 1);
  c->sing_thr = (int)field(w, 105, 4);
  c->bps_p = (int)field(w, 109, 2);
  c->bps_n = (int)field(w, 111, 3);
  c->dec_shift = (int)field(w, 114, 4);
  c->fd_en = (int)field(w, 118, 1);
  c->fd_blk = (int)field(w, 119, 3);
  c->fd_ki = (int)field(w, 122, 5);
  c->fd_kp = (int)field(w, 127, 5);
  c->slip_thr = (int)field(w, 132, 16);
  c->nco_f0 = (int)((int32_t)(field(w, 148, 24) << 8) >> 8);
  c->out_shift = (int)field(w, 172, 2);
  c->mlp_en = (int)field(w, 174, 1);
  c->mlp_bank = (int)field(w, 175, 1);
  c->restart = (int)field(w, 176, 1);
  c->cma_blocks = (int)field(w, 177, 4);
}

/* MLP SHAPE */
void bnq_shape_parse(bnq_shape *s, uint32_t shape0, uint32_t shape1) {
  s->win = (int)(shape0 & 0xF);
  s->nl = (int)((shape0 >> 4) & 0x3);
  s->h[0] = (int)((shape0 >> 8) & 0x3F);
  s->h[1] = (int)((shape0 >> 16) & 0x3F);
  s->h[2] = (int)((shape0 >> 24) & 0x3F);
  s->sh[0] = (int)(shape1 & 0x1F);
  s->sh[1] = (int)((shape1 >> 5) & 0x1F);
  s->sh[2] = (int)((shape1 >> 10) & 0x1F);
  s->sho = (int)((shape1 >> 15) & 0x1F);
  s->act = (int)((shape1 >> 20) & 0x7);
  s->insh = (int)((shape1 >> 24) & 0xF);
}

int bnq_shape_legal(const bnq_shape *s) {
  if (s->win != 3 && s->win != 5 && s->win != 7 && s->win != 9) return 0;
  if (s->nl < 1 || s->nl > 3) return 0;
  for (int l = 0; l < s->nl; l++)
    if (s->h[l] < 4 || s->h[l] > 32) return 0;
  return 1;
}

/* Tile rule: every layer, the output layer included, rounds fan-in and width up to 4. */
int bnq_shape_cost(const bnq_shape *s) {
  int cost = 0, fan_in = 4 * s->win;
  for (int l = 0; l <= s->nl; l++) {
    int width = l < s->nl ? s->h[l] : 4;
    cost += 16 * ((fan_in + 3) / 4) * ((width + 3) / 4);
    fan_in = width;
  }
  return cost;
}

/* MLP FORWARD PASS */
static int weight(const uint32_t *bank, int tile, int o, int i) {
  uint32_t lane = bank[(tile >> 1) * 8 + 4 * (tile & 1) + o];
  return (int8_t)((lane >> (8 * i)) & 0xFF);
}

static int bias(const uint32_t *bank, int k, int h) {
  int e = 32 * k + h;
  uint32_t lane = bank[(48 + (e >> 3)) * 8 + (e & 7)];
  return (int32_t)(lane << 8) >> 8;
}

void bnq_mlp_forward(const bnq_shape *sh, const uint32_t *bank, const int *win, int *corr, int *sat_in, int *sat_hid,
                     int *sat_out) {
  int act[36], next[32];
  int fan_in = 4 * sh->win, centre = (sh->win - 1) / 2, tile0 = 0;
  *sat_in = *sat_hid = *sat_out = 0;

  /* input quantization */
  for (int f = 0; f < fan_in; f++) {
    int clipped = 0;
    act[f] = (int)bnq_sat(bnq_rnd(win[f], sh->insh), 8, &clipped);
    if (f / 4 == centre) *sat_in += clipped;
  }

  /* hidden and output layers */
  for (int l = 0; l <= sh->nl; l++) {
    int width = l < sh->nl ? sh->h[l] : 4;
    int chunks = (fan_in + 3) / 4, groups = (width + 3) / 4;
    for (int n = 0; n < width; n++) {
      int64_t sum = bias(bank, l < sh->nl ? l : 3, n);
      for (int f = 0; f < fan_in; f++) sum += (int64_t)weight(bank, tile0 + (n / 4) * chunks + f / 4, n % 4, f % 4) * act[f];
      if (l < sh->nl) {
        int a = (int)bnq_sat(bnq_rnd(sum, sh->sh[l]), 8, sat_hid);
        if ((sh->act >> l) & 1)
          a = a < -64 ? -64 : a > 64 ? 64 : a;
        else
          a = a < 0 ? 0 : a;
        next[n] = a;
      } else {
        corr[n] = (int)bnq_sat(bnq_rnd(sum, sh->sho), 12, sat_out);
      }
    }
    tile0 += chunks * groups;
    if (l < sh->nl) {
      memcpy(act, next, sizeof(int) * (size_t)width);
      fan_in = width;
    }
  }
}

#include <stdlib.h>
#include <string.h>

#include "bnq_model_int.h"

/* SLOT AND SEGMENT STORAGE */
void bnq_eng_init(bnq_eng *e, int use_front, int use_mlp) {
  memset(e, 0, sizeof(*e));
  e->use_front = use_front;
  e->use_mlp = use_mlp;
  bnq_trig_init();
  bnq_eng_reset(e);
}

void bnq_eng_free(bnq_eng *e) {
  free(e->slots);
  free(e->segs);
  e->slots = 0;
  e->segs = 0;
}

/* Slot and segment numbering runs on across resets so that stale references never alias. */
void bnq_eng_reset(bnq_eng *e) {
  long next = e->base + e->count;
  long next_seg = e->seg_base + e->seg_count;
  e->base = next;
  e->count = 0;
  e->seg_base = next_seg;
  e->seg_count = 0;
  e->p_mimo = e->p_cpr1 = e->p_cpr2 = e->p_mlp = next;
  e->tap_qn = e->nco_qn = 0;
  e->dd_mode = e->dd_run = 0;
  e->blocks = 0;
  e->adapt_seen = e->adapt_last_dd = 0;
  e->adapt_skip = 0;
  e->mlp_loaded = 0;
  e->kwin = 0;
  e->taps_valid = 0;
  memset(e->acc_use, 0, sizeof(e->acc_use));
  for (int i = 0; i < 8; i++) e->lsnap[i].lstart = -1;
}

bnq_slot *bnq_eng_slot(bnq_eng *e, long g) { return &e->slots[g - e->base]; }

bnq_seg *bnq_eng_seg(bnq_eng *e, long id) { return &e->segs[id - e->seg_base]; }

long bnq_eng_new_seg(bnq_eng *e) {
  if (e->seg_count > 0) e->segs[e->seg_count - 1].closed = 1;
  if (e->seg_count == e->seg_cap) {
    e->seg_cap = e->seg_cap ? 2 * e->seg_cap : 64;
    e->segs = realloc(e->segs, sizeof(bnq_seg) * (size_t)e->seg_cap);
  }
  bnq_seg *s = &e->segs[e->seg_count++];
  s->first = e->base + e->count;
  s->count = 0;
  s->closed = 0;
  return e->seg_base + e->seg_count - 1;
}

void bnq_eng_close_seg(bnq_eng *e) {
  if (e->seg_count > 0) e->segs[e->seg_count - 1].closed = 1;
}

bnq_slot *bnq_eng_push(bnq_eng *e) {
  if (e->count == e->cap) {
    e->cap = e->cap ? 2 * e->cap : 1024;
    e->slots = realloc(e->slots, sizeof(bnq_slot) * (size_t)e->cap);
  }
  bnq_slot *s = &e->slots[e->count++];
  memset(s, 0, sizeof(*s));
  s->beat = -1;
  return s;
}

/* Drops slots older than keep_from once enough have gathered. */
void bnq_eng_trim(bnq_eng *e, long keep_from) {
  long drop = keep_from - e->base;
  if (drop < 4096) return;
  memmove(e->slots, e->slots + drop, sizeof(bnq_slot) * (size_t)(e->count - drop));
  e->base += drop;
  e->count -= drop;
}

void bnq_eng_add_sat(bnq_eng *e, bnq_slot *s, int point, int n) {
  if (n <= 0) return;
  s->sat[point] += n;
  e->sat[point] += (uint64_t)n;
  e->ev_sat = 1;
}

/* Sample n of the segment of slot s, zero outside the segment. */
int bnq_sample(bnq_eng *e, const bnq_slot *s, long n, int p, int c) {
  bnq_seg *seg = bnq_eng_seg(e, s->seg);
  long per = 2 * s->cfg->S;
  if (n < 0 || n >= seg->count * per) return 0;
  return bnq_eng_slot(e, seg->first + n / per)->x[n % per][p][c];
}

/* True when segment position pos_needed of the segment of s has passed the stage at done_ptr, or
   the segment is closed and all of it has. */
int bnq_seg_ready(bnq_eng *e, const bnq_slot *s, long pos_needed, long done_ptr) {
  bnq_seg *seg = bnq_eng_seg(e, s->seg);
  if (pos_needed < seg->count) return seg->first + pos_needed < done_ptr;
  if (!seg->closed) return 0;
  return seg->first + seg->count - 1 < done_ptr;
}

int bnq_eng_pump(bnq_eng *e) {
  int any = 0, moved;
  do {
    moved = 0;
    if (e->use_front)
      while (bnq_mimo_step(e)) moved = 1;
    while (bnq_cpr1_step(e)) moved = 1;
    while (bnq_cpr2_step(e)) moved = 1;
    if (e->use_mlp)
      while (bnq_mlp_step(e)) moved = 1;
    any |= moved;
  } while (moved);
  return any;
}

/* AGC */
void bnq_agc_slot(bnq_eng *e, bnq_slot *s, const int raw[8][2][2]) {
  const bnq_cfg *c = s->cfg;
  int sat = 0, loop = 0;
  if (s->estart) {
    for (int p = 0; p < 2; p++) {
      if (s->restart || s->rstart) e->agc_use[p] = c->agc_init;
      e->agc_pend[p] = e->agc_use[p];
      e->agc_pow[p] = 0;
    }
    e->agc_samples = 0;
  }

  for (int k = 0; k < 2 * c->S; k++)
    for (int p = 0; p < 2; p++) {
      for (int q = 0; q < 2; q++) s->x[k][p][q] = (int)bnq_sat(bnq_rnd((int64_t)raw[k][p][q] * e->agc_use[p], 8), 10, &sat);
      e->agc_pow[p] += (int64_t)s->x[k][p][0] * s->x[k][p][0] + (int64_t)s->x[k][p][1] * s->x[k][p][1];
    }
  e->agc_samples += 2 * c->S;

  /* block end, update lands two blocks later */
  if (e->agc_samples >= 64) {
    for (int p = 0; p < 2; p++) {
      int64_t err = (int64_t)c->agc_target - (e->agc_pow[p] >> 6);
      e->agc_use[p] = e->agc_pend[p];
      if (c->agc_en) e->agc_pend[p] = (int)bnq_clamp(e->agc_pend[p] + (err >> c->agc_shift), 0, 65535, &loop);
      e->agc_pow[p] = 0;
    }
    e->agc_samples = 0;
  }
  bnq_eng_add_sat(e, s, SP_AGC, sat);
  bnq_eng_add_sat(e, s, SP_LOOP, loop);
}

/* MIMO */
static int tap_used(const bnq_cfg *c, int k) {
  int d = k - 7;
  if (d < 0) d = -d;
  return d <= (c->ntaps - 1) / 2;
}

int bnq_ref_mimo_symbol(const int *taps, int ntaps, const int *regr, int *y) {
  int clipped = 0;
  for (int q = 0; q < 2; q++) {
    int64_t ar = 0, ai = 0;
    for (int p = 0; p < 2; p++)
      for (int k = 0; k < 15; k++) {
        int d = k - 7;
        if (d < 0) d = -d;
        if (d > (ntaps - 1) / 2) continue;
        const int *h = &taps[((2 * q + p) * 15 + k) * 2];
        const int *x = &regr[(k * 2 + p) * 2];
        ar += (int64_t)h[0] * x[0] - (int64_t)h[1] * x[1];
        ai += (int64_t)h[0] * x[1] + (int64_t)h[1] * x[0];
      }
    y[2 * q] = (int)bnq_sat(bnq_rnd(ar, 10), 12, &clipped);
    y[2 * q + 1] = (int)bnq_sat(bnq_rnd(ai, 10), 12, &clipped);
  }
  return clipped;
}

static void lsnap_put(bnq_eng *e, long lstart) {
  int i = e->lsnap_next++ & 7;
  e->lsnap[i].lstart = lstart;
  memcpy(e->lsnap[i].acc, e->acc_use, sizeof(e->acc_use));
}

int bnq_mimo_step(bnq_eng *e) {
  long g = e->p_mimo;
  if (g >= e->base + e->count) return 0;
  bnq_slot *s = bnq_eng_slot(e, g);
  if (s->pad) {
    e->p_mimo++;
    return 1;
  }
  const bnq_cfg *c = s->cfg;
  int S = c->S;
  if (!bnq_seg_ready(e, s, s->pos + (2 * S + 5) / (2 * S), e->base + e->count)) return 0;

  /* block schedule, the update of block b lands on block b+2 */
  long blk = 1L << (c->adapt_blk + 5), off = g - s->lstart;
  if (!s->estart && off % blk == 0 && off / blk >= 2) {
    if (e->p_cpr2 < s->lstart + (off / blk - 1) * blk) return 0;
    for (int i = 0; i < e->tap_qn; i++)
      if (e->tap_q[i].lstart == s->lstart && e->tap_q[i].block == off / blk) {
        memcpy(e->acc_use, e->tap_q[i].acc, sizeof(e->acc_use));
        e->tap_q[i] = e->tap_q[--e->tap_qn];
        break;
      }
  }
  if (s->estart) {
    if (s->restart || s->rstart)
      for (int f = 0; f < 4; f++)
        for (int k = 0; k < 15; k++)
          for (int q = 0; q < 2; q++) e->acc_use[f][k][q] = tap_used(c, k) ? c->taps[f][k][q] * 65536 : 0;
    e->tap_qn = 0;
    e->taps_valid = 1;
    lsnap_put(e, g);
  }

  int taps[4][15][2], regr[15][2][2], y[2][2];
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < 15; k++)
      for (int q = 0; q < 2; q++) taps[f][k][q] = e->acc_use[f][k][q] >> 16;
  int sat = 0;
  for (int l = 0; l < S; l++) {
    long m = s->pos * S + l;
    for (int k = 0; k < 15; k++)
      for (int p = 0; p < 2; p++)
        for (int q = 0; q < 2; q++) regr[k][p][q] = bnq_sample(e, s, 2 * m + 7 - k, p, q);
    sat += bnq_ref_mimo_symbol(&taps[0][0][0], c->ntaps, &regr[0][0][0], &y[0][0]);
    memcpy(s->y[l], y, sizeof(y));
  }
  bnq_eng_add_sat(e, s, SP_MIMO, sat);
  e->p_mimo++;
  return 1;
}

/* ADAPTATION */
#define BLOCKS_MAX 255 /* beyond 16 x 15, the largest CMA_BLOCKS */

static int64_t ring_radius(int64_t r, const bnq_cfg *c) {
  static const int rings16[] = {2, 10, 18};
  static const int rings64[] = {2, 10, 18, 26, 34, 50, 58, 74, 98};
  const int *rings = c->fmt == 1 ? rings16 : rings64;
  int n = c->fmt == 1 ? 3 : 9;
  int64_t a2 = (int64_t)1 << (2 * c->dec_shift), best = rings[0] * a2;
  for (int i = 1; i < n; i++) {
    int64_t cand = rings[i] * a2;
    int64_t db = best - r, dc = cand - r;
    if (db < 0) db = -db;
    if (dc < 0) dc = -dc;
    if (dc < db) best = cand;
  }
  return best;
}

static void sing_rebuild(bnq_eng *e, const bnq_cfg *c, int *loop) {
  int h[4][15][2];
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < 15; k++)
      for (int q = 0; q < 2; q++) h[f][k][q] = tap_used(c, k) ? e->acc_cur[f][k][q] >> 16 : 0;
  int64_t cr = 0, ci = 0, px = 0, py = 0;
  for (int k = 0; k < 15; k++) {
    /* a conj(b) */
    cr += (int64_t)h[0][k][0] * h[2][k][0] + (int64_t)h[0][k][1] * h[2][k][1];
    ci += (int64_t)h[0][k][1] * h[2][k][0] - (int64_t)h[0][k][0] * h[2][k][1];
    cr += (int64_t)h[1][k][0] * h[3][k][0] + (int64_t)h[1][k][1] * h[3][k][1];
    ci += (int64_t)h[1][k][1] * h[3][k][0] - (int64_t)h[1][k][0] * h[3][k][1];
    px += (int64_t)h[0][k][0] * h[0][k][0] + (int64_t)h[0][k][1] * h[0][k][1] + (int64_t)h[1][k][0] * h[1][k][0] +
          (int64_t)h[1][k][1] * h[1][k][1];
    py += (int64_t)h[2][k][0] * h[2][k][0] + (int64_t)h[2][k][1] * h[2][k][1] + (int64_t)h[3][k][0] * h[3][k][0] +
          (int64_t)h[3][k][1] * h[3][k][1];
  }
  if (px == 0 || py == 0) return;
  /* both sides stay below 2^62 for 12-bit taps */
  int64_t lhs = 16 * (cr * cr + ci * ci);
  int64_t rhs = (int64_t)c->sing_thr * px * py;
  if (lhs < rhs) return;
  /* negating a tap of -2048 leaves the accumulator range, so it clamps like an update */
  for (int k = 0; k < 15; k++) {
    if (!tap_used(c, k)) continue;
    e->acc_cur[2][k][0] = (int)bnq_clamp(-(int64_t)h[1][14 - k][0] * 65536, -(1 << 27), (1 << 27) - 1, loop);
    e->acc_cur[2][k][1] = h[1][14 - k][1] * 65536;
    e->acc_cur[3][k][0] = h[0][14 - k][0] * 65536;
    e->acc_cur[3][k][1] = (int)bnq_clamp(-(int64_t)h[0][14 - k][1] * 65536, -(1 << 27), (1 << 27) - 1, loop);
  }
  e->sing_cnt++;
  e->ev_sing = 1;
}

void bnq_adapt_slot(bnq_eng *e, bnq_slot *s) {
  const bnq_cfg *c = s->cfg;
  long g = s - e->slots + e->base;
  int err_sat = 0, loop = 0;
  int start = s->estart, restart = s->restart || s->rstart;

  /* an epoch without DD.EN after one with it leaves out its blocks that start before slot 128 */
  if (s->estart) {
    e->adapt_skip = e->adapt_seen && e->adapt_last_dd && !c->dd_en ? (c->adapt_blk == 3 ? 256 : 128) : 0;
    e->adapt_skip_restart = restart;
  }
  e->adapt_seen = 1;
  e->adapt_last_dd = c->dd_en;
  if (e->adapt_skip) {
    if (g - s->lstart < e->adapt_skip) return;
    if (g - s->lstart == e->adapt_skip) {
      start = 1;
      restart = e->adapt_skip_restart;
    }
  }

  if (start) {
    memset(e->grad, 0, sizeof(e->grad));
    e->dd_sum = 0;
    if (restart) e->dd_mode = e->dd_run = e->blocks = 0;
    for (int i = 0; i < 8; i++)
      if (e->lsnap[i].lstart == s->lstart) memcpy(e->acc_cur, e->lsnap[i].acc, sizeof(e->acc_cur));
  }

  /* lane-0 error, QAM acquires with CMA before RDE */
  int rde = c->fmt != 0 && e->blocks >= 16 * c->cma_blocks;
  /* DD applies only while the epoch has DD.EN, so a later epoch without it can run short blocks */
  int dd = e->dd_mode && c->dd_en;
  int err[2][2];
  for (int q = 0; q < 2; q++) {
    int64_t yr = s->y[0][q][0], yi = s->y[0][q][1];
    int64_t dr = s->fb[q][0] - yr, di = s->fb[q][1] - yi;
    if (c->dd_en) e->dd_sum += dr * dr + di * di;
    if (dd) {
      err[q][0] = (int)bnq_sat(dr, 16, &err_sat);
      err[q][1] = (int)bnq_sat(di, 16, &err_sat);
    } else {
      int64_t r = yr * yr + yi * yi;
      int64_t radius = rde ? ring_radius(r, c) : c->cma_r;
      int sh = 2 * c->dec_shift - 2;
      err[q][0] = (int)bnq_sat(bnq_rnd(yr * (radius - r), sh), 16, &err_sat);
      err[q][1] = (int)bnq_sat(bnq_rnd(yi * (radius - r), sh), 16, &err_sat);
    }
  }

  /* block gradient */
  for (int k = 0; k < 15; k++) {
    if (!tap_used(c, k)) continue;
    for (int p = 0; p < 2; p++) {
      int64_t xr = bnq_sample(e, s, 2 * s->pos * c->S + 7 - k, p, 0);
      int64_t xi = bnq_sample(e, s, 2 * s->pos * c->S + 7 - k, p, 1);
      for (int q = 0; q < 2; q++) {
        e->grad[2 * q + p][k][0] += err[q][0] * xr + err[q][1] * xi;
        e->grad[2 * q + p][k][1] += err[q][1] * xr - err[q][0] * xi;
      }
    }
  }

  long blk = 1L << (c->adapt_blk + 5);
  if ((g - s->lstart + 1) % blk == 0) {
    if (c->adapt_en) {
      if (e->blocks < BLOCKS_MAX) e->blocks++;
      int mu = dd ? c->mu_dd : c->mu_cma;
      for (int f = 0; f < 4; f++)
        for (int k = 0; k < 15; k++) {
          if (!tap_used(c, k)) continue;
          for (int q = 0; q < 2; q++)
            e->acc_cur[f][k][q] =
                (int)bnq_clamp(e->acc_cur[f][k][q] + (e->grad[f][k][q] >> mu), -(1 << 27), (1 << 27) - 1, &loop);
        }
      if (c->sing_en) sing_rebuild(e, c, &loop);
      if (e->tap_qn < UPD_Q) {
        bnq_update *u = &e->tap_q[e->tap_qn++];
        u->lstart = s->lstart;
        u->block = (g - s->lstart) / blk + 2;
        memcpy(u->acc, e->acc_cur, sizeof(u->acc));
      }
    }
    /* like every error, the switch metric counts only while ADAPT_EN is set */
    if (c->dd_en && c->adapt_en && !e->dd_mode) {
      int64_t metric = e->dd_sum >> (c->adapt_blk + 5);
      e->dd_run = metric < c->dd_thr ? e->dd_run + 1 : 0;
      if (e->dd_run >= c->dd_hold) e->dd_mode = 1;
    }
    memset(e->grad, 0, sizeof(e->grad));
    e->dd_sum = 0;
  }
  if (c->adapt_en) bnq_eng_add_sat(e, s, SP_ERR, err_sat);
  bnq_eng_add_sat(e, s, SP_LOOP, loop);
}

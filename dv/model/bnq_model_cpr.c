#include <stdlib.h>
#include <string.h>

#include "bnq_model_int.h"

/* NCO AND BPS SLOT SUMS */
static int bps_phase(int b, int count) { return (b * (16384 / count) - 8192) & 0xFFFF; }

int bnq_cpr1_step(bnq_eng *e) {
  long g = e->p_cpr1;
  if (g >= e->p_mimo) return 0;
  bnq_slot *s = bnq_eng_slot(e, g);
  if (s->pad) {
    e->p_cpr1++;
    return 1;
  }
  const bnq_cfg *c = s->cfg;

  if (s->estart) {
    if (s->restart || s->rstart) {
      e->theta_next = 0;
      e->freq = c->nco_f0;
    }
    e->nco_qn = 0;
  }
  uint32_t theta = e->theta_next;

  /* frequency update of block b lands on block b+2 */
  long blk = 1L << (c->fd_blk + 5), off = g - s->lstart;
  if (!s->estart && off % blk == 0 && off / blk >= 2) {
    if (e->p_cpr2 < s->lstart + (off / blk - 1) * blk) return 0;
    for (int i = 0; i < e->nco_qn; i++)
      if (e->nco_q[i].lstart == s->lstart && e->nco_q[i].block == off / blk) {
        e->freq = e->nco_q[i].freq;
        theta = (theta + (uint32_t)e->nco_q[i].step) & 0xFFFFFF;
        e->nco_q[i] = e->nco_q[--e->nco_qn];
        break;
      }
  }
  s->theta = theta;
  s->freq = e->freq;

  /* derotation */
  int sat = 0;
  for (int l = 0; l < c->S; l++) {
    uint32_t ph = (theta + (uint32_t)(l * e->freq)) & 0xFFFFFF;
    for (int p = 0; p < 2; p++) {
      int wr, wi;
      bnq_derot(s->y[l][p][0], s->y[l][p][1], (int)(ph >> 14), &wr, &wi);
      s->z[l][p][0] = (int)bnq_sat(wr, 12, &sat);
      s->z[l][p][1] = (int)bnq_sat(wi, 12, &sat);
    }
  }
  bnq_eng_add_sat(e, s, SP_NCO, sat);

  /* slot sums of the test phases */
  int count = 16 << c->bps_p;
  int64_t shift = 2 * c->dec_shift - 6;
  for (int p = 0; p < 2; p++)
    for (int b = 0; b < count; b++) {
      int k = bps_phase(b, count) >> 6, sum = 0;
      for (int l = 0; l < c->S; l++) {
        int wr, wi;
        bnq_rot(s->z[l][p][0], s->z[l][p][1], k, &wr, &wi);
        int64_t er = wr - bnq_slice(wr, c->dec_shift, c->fmt);
        int64_t ei = wi - bnq_slice(wi, c->dec_shift, c->fmt);
        int64_t dist = (er * er + ei * ei) >> shift;
        sum += (int)(dist > 1023 ? 1023 : dist);
      }
      s->sums[p][b] = (uint16_t)sum;
    }

  e->theta_next = (theta + (uint32_t)(c->S * e->freq)) & 0xFFFFFF;
  e->p_cpr1++;
  return 1;
}

/* PHASE DECISION, UNWRAP, OUTPUT AND DETECTORS */
static void fd_symbol(bnq_eng *e, const bnq_slot *s, int a[2]) {
  for (int p = 0; p < 2; p++) {
    if (e->fd_prev_valid) e->fd_sum += (int16_t)(uint16_t)(a[p] - e->fd_prev[p]);
    e->fd_prev[p] = a[p];
  }
  e->fd_prev_valid = 1;
  e->fd_prev_seg = s->seg;
}

int bnq_cpr2_step(bnq_eng *e) {
  long g = e->p_cpr2;
  if (g >= e->p_cpr1) return 0;
  bnq_slot *s = bnq_eng_slot(e, g);
  if (s->pad) {
    e->p_cpr2++;
    return 1;
  }
  const bnq_cfg *c = s->cfg;
  long half = (8L * (c->bps_n + 1)) / (2 * c->S);
  if (!bnq_seg_ready(e, s, s->pos + half, e->p_cpr1)) return 0;

  /* window of slot sums over the segment */
  bnq_seg *seg = bnq_eng_seg(e, s->seg);
  long lo = s->pos - half + 1, hi = s->pos + half;
  if (lo < 0) lo = 0;
  if (hi > seg->count - 1) hi = seg->count - 1;
  int count = 16 << c->bps_p;
  int first = s->sstart || s->rstart || (s->estart && s->restart);
  for (int p = 0; p < 2; p++) {
    int64_t best = -1;
    int best_b = 0;
    for (int b = 0; b < count; b++) {
      int64_t w = 0;
      for (long j = lo; j <= hi; j++) w += bnq_eng_slot(e, seg->first + j)->sums[p][b];
      if (best < 0 || w < best) {
        best = w;
        best_b = b;
      }
    }
    int phi = bps_phase(best_b, count);
    s->phi[p] = phi;
    s->slip[p] = 0;
    if (first) {
      e->unwrap[p] = phi;
    } else {
      int delta = ((phi - e->phi_prev[p] + 8192) & 16383) - 8192;
      e->unwrap[p] = (e->unwrap[p] + delta) & 0xFFFF;
      if ((delta < 0 ? -delta : delta) >= c->slip_thr) {
        s->slip[p] = 1;
        e->slip_cnt[p]++;
        e->ev_slip = 1;
      }
    }
    e->phi_prev[p] = phi;
  }

  /* final rotation, decisions and feedback reference */
  int sat = 0;
  for (int l = 0; l < c->S; l++)
    for (int p = 0; p < 2; p++) {
      int wr, wi;
      bnq_rot(s->z[l][p][0], s->z[l][p][1], e->unwrap[p] >> 6, &wr, &wi);
      s->v[l][p][0] = (int)bnq_sat(wr, 12, &sat);
      s->v[l][p][1] = (int)bnq_sat(wi, 12, &sat);
    }
  bnq_eng_add_sat(e, s, SP_CPR, sat);
  for (int p = 0; p < 2; p++) {
    int dr = bnq_slice(s->v[0][p][0], c->dec_shift, c->fmt);
    int di = bnq_slice(s->v[0][p][1], c->dec_shift, c->fmt);
    int br, bi;
    bnq_derot(dr, di, e->unwrap[p] >> 6, &br, &bi);
    bnq_rot(br, bi, (int)(s->theta >> 14), &s->fb[p][0], &s->fb[p][1]);
  }

  /* frequency detector */
  if (s->estart) {
    e->fd_sum = 0;
    e->freq_pend = s->freq;
  }
  if (e->fd_prev_seg != s->seg) e->fd_prev_valid = 0;
  for (int l = 0; l < c->S; l++) {
    int a[2];
    for (int p = 0; p < 2; p++) {
      if (c->fmt == 0) {
        a[p] = (bnq_angle(s->z[l][p][0], s->z[l][p][1]) << 2) & 0xFFFF;
      } else {
        int dr = bnq_slice(s->v[l][p][0], c->dec_shift, c->fmt);
        int di = bnq_slice(s->v[l][p][1], c->dec_shift, c->fmt);
        a[p] = (bnq_angle(s->z[l][p][0], s->z[l][p][1]) - bnq_angle(dr, di)) & 0xFFFF;
      }
    }
    fd_symbol(e, s, a);
  }
  long blk = 1L << (c->fd_blk + 5);
  if ((g - s->lstart + 1) % blk == 0) {
    if (c->fd_en) {
      int loop = 0;
      int64_t scaled = 64 * e->fd_sum;
      e->freq_pend = (int)bnq_clamp(e->freq_pend + (scaled >> c->fd_ki), -(1 << 23), (1 << 23) - 1, &loop);
      bnq_eng_add_sat(e, s, SP_LOOP, loop);
      if (e->nco_qn < UPD_Q) {
        bnq_update *u = &e->nco_q[e->nco_qn++];
        u->lstart = s->lstart;
        u->block = (g - s->lstart) / blk + 2;
        u->freq = e->freq_pend;
        u->step = (int)((scaled >> c->fd_kp) & 0xFFFFFF);
      }
    }
    e->fd_sum = 0;
  }

  if (e->use_front) bnq_adapt_slot(e, s);
  e->p_cpr2++;
  return 1;
}

/* CARRIER RECOVERY REFERENCE STREAM */
typedef struct {
  bnq_eng eng;
  bnq_cfg *cfgs;
  long seg_parity;
  int have_seg;
  long lstart;
  int started;
  long p_get;
  long data_in, data_out;  /* data slots fed and returned */
  long pad_at[256];        /* data slots before each queued pad, oldest first */
  int pad_tag[256];
  int pad_head, pad_count;
} cpr_ref;

void *bnq_ref_cpr_new(void) {
  cpr_ref *r = calloc(1, sizeof(*r));
  bnq_eng_init(&r->eng, 0, 0);
  return r;
}

void bnq_ref_cpr_slot(void *h, const svBitVecVal *cfg, int tag, const int *y) {
  cpr_ref *r = h;
  bnq_eng *e = &r->eng;
  bnq_cfg *c = calloc(1, sizeof(*c));
  bnq_cfg_from_bits(c, (const uint32_t *)cfg);
  c->next = r->cfgs;
  r->cfgs = c;

  bnq_slot *s;
  if ((tag >> 0) & 1) {
    /* Pads never enter the engine, because its loops count data slots only. */
    bnq_eng_close_seg(e);
    r->have_seg = 0;
    int i = (r->pad_head + r->pad_count++) % 256;
    r->pad_at[i] = r->data_in;
    r->pad_tag[i] = tag;
  } else {
    int parity = (tag >> 2) & 1;
    int estart = (tag >> 6) & 1, sstart = (tag >> 7) & 1;
    if (!r->have_seg || parity != r->seg_parity || sstart || estart) {
      bnq_eng_new_seg(e);
      r->have_seg = 1;
      r->seg_parity = parity;
    }
    long g = e->base + e->count;
    s = bnq_eng_push(e);
    s->tag = tag;
    s->cfg = c;
    s->seg = e->seg_base + e->seg_count - 1;
    bnq_seg *seg = bnq_eng_seg(e, s->seg);
    s->pos = seg->count++;
    s->sstart = sstart;
    s->estart = estart || !r->started;
    s->rstart = !r->started;
    s->restart = estart && c->restart;
    if (s->estart) r->lstart = g;
    s->lstart = r->lstart;
    r->started = 1;
    r->data_in++;
    memcpy(s->y, y, sizeof(int) * 16);
  }
  e->p_mimo = e->base + e->count;
  bnq_eng_pump(e);
}

int bnq_ref_cpr_get(void *h, int *tag, int *v, int *slip, int *fb, int *sat_nco, int *sat_out) {
  cpr_ref *r = h;
  bnq_eng *e = &r->eng;
  bnq_eng_pump(e);
  if (r->pad_count > 0 && r->pad_at[r->pad_head] == r->data_out) {
    *tag = r->pad_tag[r->pad_head];
    r->pad_head = (r->pad_head + 1) % 256;
    r->pad_count--;
    memset(v, 0, sizeof(int) * 16);
    slip[0] = slip[1] = 0;
    memset(fb, 0, sizeof(int) * 4);
    *sat_nco = *sat_out = 0;
    return 1;
  }
  if (r->p_get < e->base) r->p_get = e->base;
  if (r->p_get >= e->p_cpr2) return 0;
  r->data_out++;
  bnq_slot *s = bnq_eng_slot(e, r->p_get++);
  bnq_eng_trim(e, r->p_get - 64);
  s = bnq_eng_slot(e, r->p_get - 1);
  *tag = s->tag;
  memcpy(v, s->v, sizeof(int) * 16);
  slip[0] = s->slip[0];
  slip[1] = s->slip[1];
  memcpy(fb, s->fb, sizeof(int) * 4);
  *sat_nco = s->sat[SP_NCO];
  *sat_out = s->sat[SP_CPR];
  return 1;
}

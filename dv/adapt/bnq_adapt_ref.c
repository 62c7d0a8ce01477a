#include <stdlib.h>
#include <string.h>

#include "bnq_model_int.h"

/* The equalizer and its adaptation from the reference model, fed slot by slot. Carrier recovery is
   left out, so adaptation runs right after the MIMO stage on the same slot, which is the order the
   block schedule assumes. The DD reference of a slot stands in for carrier recovery: it is the
   decision of the model's own lane-0 output, with no phase rotation. */
#define REF_CFGS 256
#define REF_TAP_RING 256

typedef struct {
  bnq_eng eng;
  bnq_cfg cfg[REF_CFGS]; /* one per epoch, since finished slots keep pointing at theirs */
  int cfg_count;
  bnq_cfg *cur[2];
  long lstart;
  long next_out;
  int dd_switches;
  int track_taps;
  int tap_ring[REF_TAP_RING][121]; /* taps of a data slot's multiply, then its NTAPS */
  long tap_wr, tap_rd;
  int64_t peaks[8];
} adapt_ref_t;

void *bnq_adapt_ref_new(void) {
  adapt_ref_t *r = calloc(1, sizeof(*r));
  bnq_eng_init(&r->eng, 1, 0);
  r->next_out = r->eng.base;
  return r;
}

void bnq_adapt_ref_free(void *h) {
  adapt_ref_t *r = h;
  bnq_eng_free(&r->eng);
  free(r);
}

/* Settings set of one parity, with the tap registers loaded on a restart. */
void bnq_adapt_ref_cfg(void *h, int parity, const svBitVecVal *bits, const int *taps) {
  adapt_ref_t *r = h;
  bnq_cfg *c = &r->cfg[r->cfg_count++ % REF_CFGS];
  r->cur[parity & 1] = c;
  bnq_cfg_from_bits(c, (const uint32_t *)bits);
  memcpy(c->taps, taps, sizeof(c->taps));
}

static void record_taps(adapt_ref_t *r, const bnq_slot *s) {
  int *entry = r->tap_ring[r->tap_wr++ % REF_TAP_RING];
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < 15; k++)
      for (int c = 0; c < 2; c++) entry[(f * 15 + k) * 2 + c] = r->eng.acc_use[f][k][c] >> 16;
  entry[120] = s->cfg->ntaps;
}

/* Extremes of one slot's products and of the block sums so far. A block's last slot clears the sums,
   so it is not measured, and neither is a slot left out after a DD epoch. */
static void record_peaks(adapt_ref_t *r, const bnq_slot *s, int64_t before[4][15][2]) {
  bnq_eng *e = &r->eng;
  long off = e->p_mimo - 1 - s->lstart;
  long blk = 1L << (s->cfg->adapt_blk + 5);
  if ((off + 1) % blk == 0 || off < e->adapt_skip) return;
  int start = s->estart || (e->adapt_skip && off == e->adapt_skip);
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < 15; k++)
      for (int c = 0; c < 2; c++) {
        int64_t sum = e->grad[f][k][c];
        int64_t slot = sum - (start ? 0 : before[f][k][c]);
        if (slot > r->peaks[2 * c]) r->peaks[2 * c] = slot;
        if (slot < r->peaks[2 * c + 1]) r->peaks[2 * c + 1] = slot;
        if (sum > r->peaks[4 + 2 * c]) r->peaks[4 + 2 * c] = sum;
        if (sum < r->peaks[4 + 2 * c + 1]) r->peaks[4 + 2 * c + 1] = sum;
      }
}

static void pump(adapt_ref_t *r) {
  bnq_eng *e = &r->eng;
  while (bnq_mimo_step(e)) {
    bnq_slot *s = bnq_eng_slot(e, e->p_mimo - 1);
    int64_t before[4][15][2];
    if (r->track_taps) record_taps(r, s);
    for (int p = 0; p < 2; p++)
      for (int q = 0; q < 2; q++) s->fb[p][q] = bnq_slice(s->y[0][p][q], s->cfg->dec_shift, s->cfg->fmt);
    int was_dd = e->dd_mode;
    memcpy(before, e->grad, sizeof(before));
    bnq_adapt_slot(e, s);
    record_peaks(r, s, before);
    if (e->dd_mode && !was_dd) r->dd_switches++;
    e->p_cpr2 = e->p_mimo;
  }
}

/* One data slot. x holds [sample][pol][comp] for the 2S samples of the slot. */
void bnq_adapt_ref_slot(void *h, int parity, int new_seg, int estart, int first, const int *x) {
  adapt_ref_t *r = h;
  bnq_eng *e = &r->eng;
  if (new_seg) bnq_eng_new_seg(e);
  long g = e->base + e->count;
  bnq_slot *s = bnq_eng_push(e);
  s->cfg = r->cur[parity & 1];
  s->seg = e->seg_base + e->seg_count - 1;
  s->pos = bnq_eng_seg(e, s->seg)->count++;
  s->estart = estart;
  s->restart = estart && s->cfg->restart;
  s->rstart = first;
  if (estart) r->lstart = g;
  s->lstart = r->lstart;
  memcpy(s->x, x, sizeof(int) * 2 * s->cfg->S * 4);
  pump(r);
}

void bnq_adapt_ref_close(void *h) {
  adapt_ref_t *r = h;
  bnq_eng_close_seg(&r->eng);
  pump(r);
}

/* Next finished slot: y[lane][pol][comp], its DD reference fb[pol][comp] and its MIMO, ERR and LOOP
   saturation counts. */
int bnq_adapt_ref_get(void *h, int *y, int *fb, int *sat) {
  adapt_ref_t *r = h;
  bnq_eng *e = &r->eng;
  if (r->next_out >= e->p_mimo) return 0;
  bnq_slot *s = bnq_eng_slot(e, r->next_out++);
  memset(y, 0, sizeof(int) * 16);
  memcpy(y, s->y, sizeof(int) * 4 * s->cfg->S);
  memcpy(fb, s->fb, sizeof(int) * 4);
  sat[0] = s->sat[SP_MIMO];
  sat[1] = s->sat[SP_ERR];
  sat[2] = s->sat[SP_LOOP];
  return 1;
}

/* DD mode, the number of singularity rebuilds and the number of switches to DD so far. */
void bnq_adapt_ref_state(void *h, int *state) {
  adapt_ref_t *r = h;
  state[0] = r->eng.dd_mode;
  state[1] = (int)r->eng.sing_cnt;
  state[2] = r->dd_switches;
}

void bnq_adapt_ref_track_taps(void *h) { ((adapt_ref_t *)h)->track_taps = 1; }

/* Taps of the next data slot's multiply, in the layout of adapt_taps. Returns the slot's NTAPS, 0
   when no slot is ready, or -1 when the record overflowed. */
int bnq_adapt_ref_taps(void *h, int *taps) {
  adapt_ref_t *r = h;
  if (r->tap_rd == r->tap_wr) return 0;
  if (r->tap_wr - r->tap_rd > REF_TAP_RING) return -1;
  const int *entry = r->tap_ring[r->tap_rd++ % REF_TAP_RING];
  memcpy(taps, entry, sizeof(int) * 120);
  return entry[120];
}

/* Largest and smallest product of one slot (real, then imaginary) and block sum so far, in that
   order. */
void bnq_adapt_ref_peaks(void *h, int64_t *peaks) {
  memcpy(peaks, ((adapt_ref_t *)h)->peaks, sizeof(int64_t) * 8);
}

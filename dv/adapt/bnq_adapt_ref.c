#include <stdlib.h>
#include <string.h>

#include "bnq_model_int.h"

/* The equalizer and its adaptation from the reference model, fed slot by slot. Carrier recovery is
   left out, so adaptation runs right after the MIMO stage on the same slot, which is the order the
   block schedule assumes. The DD reference of a slot stands in for carrier recovery: it is the
   decision of the model's own lane-0 output, with no phase rotation. */
#define REF_CFGS 256

typedef struct {
  bnq_eng eng;
  bnq_cfg cfg[REF_CFGS]; /* one per epoch, since finished slots keep pointing at theirs */
  int cfg_count;
  bnq_cfg *cur[2];
  long lstart;
  long next_out;
  int dd_switches;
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

static void pump(adapt_ref_t *r) {
  bnq_eng *e = &r->eng;
  while (bnq_mimo_step(e)) {
    bnq_slot *s = bnq_eng_slot(e, e->p_mimo - 1);
    for (int p = 0; p < 2; p++)
      for (int q = 0; q < 2; q++) s->fb[p][q] = bnq_slice(s->y[0][p][q], s->cfg->dec_shift, s->cfg->fmt);
    int was_dd = e->dd_mode;
    bnq_adapt_slot(e, s);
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

#include <string.h>

#include "bnq_model_int.h"

/* UNIT REFERENCES */
int bnq_ref_mlp_cost(int shape0) {
  bnq_shape s;
  bnq_shape_parse(&s, (uint32_t)shape0, 0);
  return bnq_shape_cost(&s);
}

void bnq_ref_mlp_symbol(int shape0, int shape1, const int *bank, const int *win, int *corr, int *sat_in, int *sat_hid,
                        int *sat_out) {
  bnq_shape s;
  uint32_t words[512];
  for (int i = 0; i < 512; i++) words[i] = (uint32_t)bank[i];
  bnq_shape_parse(&s, (uint32_t)shape0, (uint32_t)shape1);
  bnq_mlp_forward(&s, words, win, corr, sat_in, sat_hid, sat_out);
}

/* MLP STAGE */
int bnq_mlp_step(bnq_eng *e) {
  long g = e->p_mlp;
  if (g >= e->p_cpr2) return 0;
  bnq_slot *s = bnq_eng_slot(e, g);
  if (s->pad) {
    e->p_mlp++;
    return 1;
  }
  const bnq_cfg *c = s->cfg;
  int S = c->S;

  /* reload at an epoch start, decided once */
  if (s->estart && !s->estart_seen) {
    if (!c->mlp_en) e->mlp_loaded = 0;
    int reload = c->mlp_en && (!e->mlp_loaded || e->mlp_bank != c->mlp_bank || e->mlp_rate != c->rate);
    if (reload) {
      memcpy(e->mlp_w, e->bank_mem[c->mlp_bank], sizeof(e->mlp_w));
      bnq_shape_parse(&e->mlp_shape, e->shape_reg[c->mlp_bank][0], e->shape_reg[c->mlp_bank][1]);
      e->mlp_loaded = 1;
      e->mlp_bank = c->mlp_bank;
      e->mlp_rate = c->rate;
      e->kwin = KWIN;
      e->kwin_change = s->change;
    } else {
      s->done_mark = 1;
      s->done_change = s->change;
    }
    s->estart_seen = 1;
  }

  int correct = c->mlp_en && e->mlp_loaded && e->kwin == 0;
  int half = correct ? (e->mlp_shape.win - 1) / 2 : 0;
  if (correct && !bnq_seg_ready(e, s, (s->pos * S + S - 1 + half) / S, e->p_cpr2)) return 0;

  if (e->kwin > 0) {
    if (--e->kwin == 0) {
      s->done_mark = 1;
      s->done_change = e->kwin_change;
    }
  }

  bnq_seg *seg = bnq_eng_seg(e, s->seg);
  int sat_in = 0, sat_hid = 0, sat_out = 0;
  for (int l = 0; l < S; l++) {
    s->corr[l] = correct;
    if (!correct) {
      memset(s->c[l], 0, sizeof(s->c[l]));
      continue;
    }
    int win[36], corr[4], si, sh, so;
    long m = s->pos * S + l;
    for (int k = 0; k < e->mlp_shape.win; k++) {
      long idx = m - half + k;
      for (int q = 0; q < 4; q++) {
        if (idx < 0 || idx >= seg->count * S) {
          win[4 * k + q] = 0;
          continue;
        }
        const bnq_slot *src = bnq_eng_slot(e, seg->first + idx / S);
        win[4 * k + q] = src->v[idx % S][q >> 1][q & 1];
      }
    }
    bnq_mlp_forward(&e->mlp_shape, e->mlp_w, win, corr, &si, &sh, &so);
    for (int q = 0; q < 4; q++) s->c[l][q >> 1][q & 1] = corr[q];
    sat_in += si;
    sat_hid += sh;
    sat_out += so;
  }
  bnq_eng_add_sat(e, s, SP_MLP_IN, sat_in);
  bnq_eng_add_sat(e, s, SP_MLP_HID, sat_hid);
  bnq_eng_add_sat(e, s, SP_MLP_OUT, sat_out);
  e->p_mlp++;
  return 1;
}

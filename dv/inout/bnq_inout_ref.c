#include <string.h>

#include "../model/bnq_model_int.h"

/* AGC state of the reference model, one data slot at a time */
static bnq_eng inout_eng;
static bnq_cfg inout_cfg;

void bnq_inout_agc_reset(void) { memset(&inout_eng, 0, sizeof(inout_eng)); }

/* raw and y hold [sample][polarization][component]. Returns the clipped AGC values plus 256 times the
   clamped gains. */
int bnq_inout_agc_slot(const svBitVecVal *cfg, int estart, int first, const int *raw, int *y) {
  bnq_slot slot;
  int samples[8][2][2];

  bnq_cfg_from_bits(&inout_cfg, cfg);
  memset(&slot, 0, sizeof(slot));
  memset(samples, 0, sizeof(samples));
  slot.cfg = &inout_cfg;
  slot.estart = estart;
  slot.restart = estart && inout_cfg.restart;
  slot.rstart = first;
  for (int k = 0; k < 8; k++)
    for (int p = 0; p < 2; p++)
      for (int c = 0; c < 2; c++) samples[k][p][c] = raw[(k * 2 + p) * 2 + c];

  bnq_agc_slot(&inout_eng, &slot, samples);

  for (int k = 0; k < 8; k++)
    for (int p = 0; p < 2; p++)
      for (int c = 0; c < 2; c++) y[(k * 2 + p) * 2 + c] = k < 2 * inout_cfg.S ? slot.x[k][p][c] : 0;
  return slot.sat[SP_AGC] + 256 * slot.sat[SP_LOOP];
}

/* Output requantization of one value; *clip is set when it was clipped. */
int bnq_inout_out_value(int v, int c, int shift, int *clip) {
  int count = 0;
  int o = (int)bnq_sat(bnq_rnd((int64_t)v + c, shift), 10, &count);
  *clip = count;
  return o;
}

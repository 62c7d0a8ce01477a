#include "bnq_run.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bnq_float.h"
#include "bnq_model.h"
#include "bnq_regs.h"

/* OPERATING POINT */
/* QAM acquires with CMA for 64 blocks (32768 symbols), because RDE from
   center-spike taps does not separate rotated polarizations, and then uses RDE
   until the switch to DD, which needs blocks of 128 slots. The AGC initial
   gain matches the generator's input RMS of 32 to the AGC target. */
void bnq_run_regs(uint32_t regs[BNQ_RUN_REGS], int fmt) {
  int qam = fmt != BNQ_CHAN_QPSK;
  int dec_shift = fmt == BNQ_CHAN_QPSK ? 7 : 6;
  uint32_t cma_r = fmt == BNQ_CHAN_QPSK ? 32768u : fmt == BNQ_CHAN_QAM16 ? 54067u : 237568u;
  memset(regs, 0, sizeof(uint32_t) * BNQ_RUN_REGS);
  regs[0] = BNQ_MODE_RATE(BNQ_RATE_4) | BNQ_MODE_FMT((unsigned)fmt);
  regs[1] = BNQ_AGC_EN | BNQ_AGC_SHIFT(8) | BNQ_AGC_INIT(1024);
  regs[2] = 32768;
  regs[3] = qam ? BNQ_EQ_NTAPS(15) | BNQ_EQ_ADAPT_EN | BNQ_EQ_ADAPT_BLK(2) | BNQ_EQ_CMA_BLOCKS(4) |
                     BNQ_EQ_MU_CMA(4) | BNQ_EQ_MU_DD(0)
              : BNQ_EQ_NTAPS(15) | BNQ_EQ_ADAPT_EN | BNQ_EQ_ADAPT_BLK(0) | BNQ_EQ_MU_CMA(1);
  regs[4] = cma_r;
  regs[5] = qam ? BNQ_DD_EN | BNQ_DD_HOLD(4) | BNQ_DD_THR(3000) : 0;
  regs[6] = BNQ_SING_THR(14);
  regs[7] = BNQ_CPR_BPS_P(2) | BNQ_CPR_BPS_N(3) | BNQ_CPR_DEC_SHIFT((unsigned)dec_shift) | BNQ_CPR_FD_EN |
            BNQ_CPR_FD_BLK(2) | BNQ_CPR_FD_KI(12) | BNQ_CPR_FD_KP(31);
  regs[8] = 0x1C00;
  regs[9] = 0;
  regs[10] = BNQ_OUTP_SHIFT(0);
}

void bnq_run_channel(bnq_chan_cfg *cfg, int nonlinear, int rotate, uint64_t seed) {
  bnq_chan_defaults(cfg);
  cfg->fmt = BNQ_CHAN_QAM16;
  cfg->snr_db = 20.0;
  cfg->linewidth = 1e-4;
  cfg->freq_offset = 1e-4;
  cfg->dgd = rotate ? 0.5 : 0.0;
  cfg->pol_rotate = rotate;
  cfg->gamma = nonlinear ? BNQ_RUN_GAMMA : 0.0;
  cfg->seed = seed;
}

void bnq_run_targets(const bnq_chan_out *chan, const double *v, long first, long count, double unit, double *target) {
  bnq_chan_align align;
  bnq_chan_snr(chan->tx, chan->nsym, v, first, count, &align);
  for (long m = first; m < first + count; m++)
    for (int q = 0; q < 2; q++) {
      long t = m - align.delay[q];
      double re = 0.0, im = 0.0;
      if (t >= 0 && t < chan->nsym) {
        re = chan->tx[4 * t + 2 * align.source[q]];
        im = chan->tx[4 * t + 2 * align.source[q] + 1];
      }
      for (int k = 0; k < align.quadrant[q]; k++) {
        double swap = re;
        re = im;
        im = -swap;
      }
      target[4 * m + 2 * q] = unit * re;
      target[4 * m + 2 * q + 1] = unit * im;
    }
}

/* BANK IMAGE */
int bnq_run_image_load(bnq_run_image *image, const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) return -1;
  char line[256];
  int count = 0;
  while (fgets(line, sizeof(line), file) && count < 2 + BNQ_RUN_BANK_WORDS) {
    if (line[0] == '/' || line[0] == '\n') continue;
    uint32_t word = (uint32_t)strtoul(line, NULL, 16);
    if (count == 0)
      image->shape0 = word;
    else if (count == 1)
      image->shape1 = word;
    else
      image->bank[count - 2] = word;
    count++;
  }
  fclose(file);
  return count == 2 + BNQ_RUN_BANK_WORDS ? 0 : -1;
}

/* FIXED-POINT MODEL */
static int sign10(uint32_t x) { return (x & 0x200u) ? (int)x - 1024 : (int)x; }

static uint32_t bits(const svBitVecVal *data, int low, int width) {
  uint64_t pair = data[low / 32];
  if (low / 32 + 1 < 5) pair |= (uint64_t)data[low / 32 + 1] << 32;
  return (uint32_t)(pair >> (low % 32)) & ((1u << width) - 1u);
}

static void collect(void *model, double *out, long nsym, long *next, bnq_run_stats *stats) {
  svBitVecVal data[5];
  int user, last;
  long long release;
  while (bnq_model_out(model, data, &user, &last, &release)) {
    for (int i = 0; i < 4; i++) {
      long m = *next + i;
      if (m >= nsym) break;
      for (int c = 0; c < 4; c++) out[4 * m + c] = sign10(bits(data, 40 * i + 10 * c, 10));
    }
    if (user & 4) {
      if (stats->slip_beats++ == 0) stats->first_slip = *next;
      stats->last_slip = *next;
    }
    *next += 4;
    stats->beats++;
    if (user & 8) stats->nocorr_beats++;
    if (user & 2) stats->sat_beats++;
  }
}

int bnq_run_fixed(const uint32_t regs[BNQ_RUN_REGS], const bnq_chan_out *chan, const bnq_run_image *image, double *out,
                  bnq_run_stats *stats) {
  void *model = bnq_model_new();
  long long cycle = 0;
  memset(stats, 0, sizeof(*stats));
  stats->first_slip = stats->last_slip = -1;
  bnq_model_rst(model, cycle);
  cycle += 8;

  uint32_t settings[BNQ_RUN_REGS];
  memcpy(settings, regs, sizeof(settings));
  if (image) settings[10] |= BNQ_OUTP_MLP_EN | BNQ_OUTP_MLP_BANK(0);

  stats->apb_errors += bnq_model_apb_write(model, cycle, BNQ_REG_CTRL, BNQ_CTRL_ENABLE);
  cycle += 8;
  if (image) {
    for (int k = 0; k < BNQ_RUN_BANK_WORDS; k++) {
      stats->apb_errors += bnq_model_apb_write(model, cycle, BNQ_REG_BANK(0, k / 8, k % 8), (int)image->bank[k]);
      cycle += 8;
    }
    stats->apb_errors += bnq_model_apb_write(model, cycle, BNQ_REG_SHAPE0(0), (int)image->shape0);
    cycle += 8;
    stats->apb_errors += bnq_model_apb_write(model, cycle, BNQ_REG_SHAPE1(0), (int)image->shape1);
    cycle += 8;
  }
  for (int r = 0; r < BNQ_RUN_REGS; r++) {
    stats->apb_errors += bnq_model_apb_write(model, cycle, BNQ_REG_MODE + 4 * r, (int)settings[r]);
    cycle += 8;
  }
  stats->apb_errors += bnq_model_apb_write(model, cycle, BNQ_REG_COMMIT, BNQ_COMMIT_GO | BNQ_COMMIT_RESTART);
  cycle += 8;

  /* one beat every 4/S cycles, the mode rate */
  int period = 1 << (settings[0] & 3u);
  long beats = chan->nsym / 4, next = 0;
  for (long b = 0; b < beats; b++) {
    svBitVecVal data[8];
    bnq_chan_beat(chan, b, data);
    bnq_model_beat(model, cycle, data, b == 0, b == beats - 1);
    cycle += period;
    collect(model, out, chan->nsym, &next, stats);
  }
  bnq_model_flush(model);
  collect(model, out, chan->nsym, &next, stats);
  int err = 0;
  uint32_t status = 0;
  bnq_model_apb_read(model, cycle + 256, BNQ_REG_ERR, (int *)&status);
  bnq_model_apb_read(model, cycle + 256, BNQ_REG_CNT_SLIP_X, (int *)&stats->cnt_slip[0]);
  bnq_model_apb_read(model, cycle + 256, BNQ_REG_CNT_SLIP_Y, (int *)&stats->cnt_slip[1]);
  if (status & (BNQ_ERR_CMT_RANGE | BNQ_ERR_CMT_BUDGET | BNQ_ERR_CMT_BUSY | BNQ_ERR_OVERRUN | BNQ_ERR_LATE)) {
    fprintf(stderr, "model ERR register 0x%x\n", status);
    err = -1;
  }
  bnq_model_free(model);
  if (next < chan->nsym) {
    fprintf(stderr, "model gave %ld of %ld symbols\n", next, chan->nsym);
    err = -1;
  }
  if (stats->apb_errors) {
    fprintf(stderr, "model refused %d register writes\n", stats->apb_errors);
    err = -1;
  }
  return err;
}

/* DOUBLE PATH */
int bnq_run_double(const uint32_t regs[BNQ_RUN_REGS], const bnq_chan_out *chan, int qam_cma, double *v) {
  bnq_float_cfg cfg;
  bnq_float_cfg_regs(&cfg, regs);
  cfg.force_cma = qam_cma;
  return bnq_float_run(&cfg, chan->samples, chan->nsym, v, NULL);
}

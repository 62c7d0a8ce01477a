#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bnq_channel.h"
#include "bnq_model.h"
#include "bnq_regs.h"
#include "bnq_run.h"

#define SYMBOLS 131072
#define STEADY 65536   /* first symbol of the blocks that are scored */
#define MON_BLK 3      /* blocks of 8192 symbols */
#define READ_AFTER 24  /* cycles from a block's last beat to its read */
#define TAIL 256       /* cycles run after the last beat */

/* TARGETS */
#define TRACK_DB 0.5
#define FORMULA_DB 0.09 /* register against the exact logarithm of the block's error power */
#define EVM_RATIO 0.02  /* EVM register against the SNR register */

static const double snr_floor[3] = {10.0, 17.0, 23.0};
static const double mean_power[3] = {2.0, 10.0, 42.0};

typedef struct {
  int fmt;
  double channel_db;
} point_t;

static const point_t points[] = {
    {BNQ_CHAN_QPSK, 9.0},   {BNQ_CHAN_QPSK, 11.0},  {BNQ_CHAN_QPSK, 13.0},  {BNQ_CHAN_QPSK, 16.0},
    {BNQ_CHAN_QPSK, 20.0},  {BNQ_CHAN_QPSK, 25.0},  {BNQ_CHAN_QAM16, 16.0}, {BNQ_CHAN_QAM16, 18.0},
    {BNQ_CHAN_QAM16, 20.0}, {BNQ_CHAN_QAM16, 23.0}, {BNQ_CHAN_QAM16, 27.0}, {BNQ_CHAN_QAM64, 26.0},
    {BNQ_CHAN_QAM64, 29.0}, {BNQ_CHAN_QAM64, 31.0}, {BNQ_CHAN_QAM64, 33.0}, {BNQ_CHAN_QAM64, 36.0},
};

static const char *fmt_name(int fmt) { return fmt == BNQ_CHAN_QPSK ? "QPSK" : fmt == BNQ_CHAN_QAM16 ? "16QAM" : "64QAM"; }

static int sign10(uint32_t x) { return (x & 0x200u) ? (int)x - 1024 : (int)x; }

static uint32_t bits(const svBitVecVal *data, int low, int width) {
  uint64_t pair = data[low / 32];
  if (low / 32 + 1 < 5) pair |= (uint64_t)data[low / 32 + 1] << 32;
  return (uint32_t)(pair >> (low % 32)) & ((1u << width) - 1u);
}

/* FIXED-POINT RUN WITH MONITOR READS */
typedef struct {
  long blocks;
  uint32_t x[SYMBOLS >> (10 + MON_BLK)], y[SYMBOLS >> (10 + MON_BLK)];
  double *out;
  int failures;
} run_t;

static void collect(void *model, run_t *run, long *next) {
  svBitVecVal data[5];
  int user, last;
  long long release;
  while (bnq_model_out(model, data, &user, &last, &release)) {
    for (int i = 0; i < 4; i++)
      for (int c = 0; c < 4; c++)
        if (*next + i < SYMBOLS) run->out[4 * (*next + i) + c] = sign10(bits(data, 40 * i + 10 * c, 10));
    *next += 4;
  }
}

static int mon_read(void *model, long long cycle, int addr, uint32_t *value) {
  int data = 0;
  if (bnq_model_apb_read(model, cycle, addr, &data)) return -1;
  *value = (uint32_t)data;
  return bnq_model_read_mask(model) == -1 ? 0 : -1;
}

static int run_fixed(const uint32_t regs[BNQ_RUN_REGS], const bnq_chan_out *chan, run_t *run) {
  void *model = bnq_model_new();
  long long cycle = 0;
  int refused = 0;
  bnq_model_rst(model, cycle);
  cycle += 8;
  refused += bnq_model_apb_write(model, cycle, BNQ_REG_CTRL, BNQ_CTRL_ENABLE);
  cycle += 8;
  refused += bnq_model_apb_write(model, cycle, BNQ_REG_MON_CTRL, BNQ_MON_BLK(MON_BLK));
  cycle += 8;
  for (int r = 0; r < BNQ_RUN_REGS; r++) {
    refused += bnq_model_apb_write(model, cycle, BNQ_REG_MODE + 4 * r, (int)regs[r]);
    cycle += 8;
  }
  refused += bnq_model_apb_write(model, cycle, BNQ_REG_COMMIT, BNQ_COMMIT_GO | BNQ_COMMIT_RESTART);
  cycle += 8;

  /* mode 4, one beat per cycle; the first beat lands the settings and opens the first block */
  long beats = chan->nsym / 4, next = 0, per_block = 1L << (10 + MON_BLK - 2);
  long long first = cycle;
  run->blocks = 0;
  for (long b = 0; b < beats + TAIL; b++) {
    if (b < beats) {
      svBitVecVal data[8];
      bnq_chan_beat(chan, b, data);
      bnq_model_beat(model, cycle, data, b == 0, b == beats - 1);
    }
    if (b == beats) bnq_model_flush(model);
    collect(model, run, &next);

    /* read a block's results once they must have changed */
    long k = run->blocks;
    long long read_at = first + (k + 1) * per_block - 1 + 128 + READ_AFTER;
    if (k < beats / per_block && cycle >= read_at) {
      uint32_t status = 0, x = 0, y = 0;
      if (mon_read(model, cycle, BNQ_REG_MON_STATUS, &status) || mon_read(model, cycle, BNQ_REG_MON_X, &x) ||
          mon_read(model, cycle, BNQ_REG_MON_Y, &y)) {
        printf("block %ld: a read at cycle %lld is not settled or was refused\n", k, cycle);
        run->failures++;
      } else if (BNQ_MON_SEQ(status) != (uint32_t)(k + 1) || !(status & BNQ_MON_VALID)) {
        printf("block %ld: MON_STATUS 0x%08x, expected SEQ %ld and VALID\n", k, status, k + 1);
        run->failures++;
      }
      run->x[k] = x;
      run->y[k] = y;
      run->blocks++;
    }
    cycle++;
  }
  bnq_model_free(model);
  if (refused || next < chan->nsym) {
    printf("model refused %d writes, gave %ld of %ld symbols\n", refused, next, chan->nsym);
    return -1;
  }
  return 0;
}

/* SCORING */
/* The estimate from the block's error power, in double precision. */
static double exact_snr(const double *out, long first, long count, int q, int u, int fmt) {
  int levels = bnq_chan_levels(fmt);
  double energy = 0.0;
  for (long m = first; m < first + count; m++)
    for (int c = 0; c < 2; c++) {
      long o = (long)out[4 * m + 2 * q + c];
      long level = 2 * (long)floor((double)o / (double)(1L << (u + 1))) + 1;
      if (level > levels - 1) level = levels - 1;
      if (level < -(levels - 1)) level = -(levels - 1);
      double e = (double)o - (double)level * (double)(1L << u);
      energy += e * e;
    }
  if (energy == 0.0) return 32767.0 / 256.0;
  return 10.0 * log10(mean_power[fmt] * pow(2.0, 2 * u) * (double)count / energy);
}

static int score(const point_t *pt, double *worst, int *scored) {
  bnq_chan_cfg cfg;
  bnq_chan_out chan;
  uint32_t regs[BNQ_RUN_REGS];
  bnq_run_channel(&cfg, 0, 1, 200 + (uint64_t)(pt - points));
  cfg.fmt = pt->fmt;
  cfg.snr_db = pt->channel_db;
  bnq_run_regs(regs, pt->fmt);
  if (pt->fmt == BNQ_CHAN_QAM64) {
    /* A unit of 32 keeps the mean power of 42 units squared within reach of the taps. The step sizes and
       the switch threshold are scaled to it, and larger steps diverge. */
    regs[4] = 58u << 10;
    regs[7] = (regs[7] & ~0xF00u) | BNQ_CPR_DEC_SHIFT(5);
    regs[5] = (regs[5] & 0xFFFFu) | BNQ_DD_THR(750);
    regs[3] = (regs[3] & ~(0x1Fu << 16 | 0x1Fu << 24)) | BNQ_EQ_MU_CMA(7) | BNQ_EQ_MU_DD(1);
  }
  if (bnq_chan_generate(&cfg, SYMBOLS, &chan)) return -1;

  static run_t run;
  double *ideal = calloc(4 * SYMBOLS, sizeof(double));
  run.out = calloc(4 * SYMBOLS, sizeof(double));
  run.failures = 0;
  if (!ideal || !run.out) return -1;
  if (run_fixed(regs, &chan, &run) || bnq_run_double(regs, &chan, 0, ideal)) return -1;

  int u = (int)((regs[7] >> 8) & 0xF) - (int)(regs[10] & 3);
  long count = 1L << (10 + MON_BLK);
  int failures = run.failures;
  for (long k = STEADY / count; k < run.blocks; k++) {
    bnq_chan_align align;
    bnq_chan_snr(chan.tx, chan.nsym, ideal, k * count, count, &align);
    for (int q = 0; q < 2; q++) {
      uint32_t reg = q ? run.y[k] : run.x[k];
      double estimate = BNQ_MON_SNR(reg) / 256.0;
      double evm = BNQ_MON_EVM(reg) / 65536.0;
      double truth = align.snr_db[q];
      double exact = exact_snr(run.out, k * count, count, q, u, pt->fmt);
      int in_range = truth >= snr_floor[pt->fmt];
      double evm_want = pow(10.0, -estimate / 20.0);
      printf("%-5s channel %4.1f dB block %2ld pol %c: estimate %6.2f dB, double path %6.2f dB, error power %6.2f dB, "
             "EVM %.4f%s\n",
             fmt_name(pt->fmt), pt->channel_db, k, q ? 'Y' : 'X', estimate, truth, exact, evm,
             in_range ? "" : " (below the stated range)");
      if (fabs(estimate - exact) > FORMULA_DB) {
        printf("  estimate differs from its definition by %.3f dB, limit %.2f\n", estimate - exact, FORMULA_DB);
        failures++;
      }
      if (evm_want < 1.0 && fabs(evm - evm_want) > EVM_RATIO * evm_want + 2.0 / 65536.0) {
        printf("  EVM %.5f against %.5f from the SNR register\n", evm, evm_want);
        failures++;
      }
      if (in_range) {
        double gap = fabs(estimate - truth);
        if (gap > *worst) *worst = gap;
        (*scored)++;
        if (gap > TRACK_DB) {
          printf("  off the double path by %.2f dB, target at most %.1f dB\n", estimate - truth, TRACK_DB);
          failures++;
        }
      }
    }
  }
  free(ideal);
  free(run.out);
  bnq_chan_release(&chan);
  return failures;
}

/* MAIN */
int main(void) {
  double worst = 0.0;
  int scored = 0, failures = 0;
  printf("monitor SNR estimate against the output SNR of the double path, blocks of %d symbols from symbol %d\n",
         1 << (10 + MON_BLK), STEADY);
  for (size_t i = 0; i < sizeof(points) / sizeof(points[0]); i++) {
    int f = score(&points[i], &worst, &scored);
    if (f < 0) {
      printf("could not run\nTARGET MISSED\n");
      return 2;
    }
    failures += f;
  }
  printf("%d block estimates in the stated range, worst gap %.2f dB, target at most %.1f dB\n", scored, worst,
         TRACK_DB);
  if (scored < 40) {
    printf("too few blocks in the stated range\n");
    failures++;
  }
  printf(failures == 0 ? "TARGET MET\nTEST PASSED\n" : "TARGET MISSED\n");
  return failures == 0 ? 0 : 1;
}

#ifndef BNQ_RUN_H
#define BNQ_RUN_H

#include <stdint.h>

#include "bnq_channel.h"

#define BNQ_RUN_REGS 11   /* MODE to OUTP */
#define BNQ_RUN_BANK_WORDS 512

#define BNQ_RUN_GAMMA 0.6  /* nonlinear phase at mean power, rad */

typedef struct {
  uint32_t shape0;
  uint32_t shape1;
  uint32_t bank[BNQ_RUN_BANK_WORDS]; /* word w lane i at 8 w + i */
} bnq_run_image;

typedef struct {
  long beats;
  long nocorr_beats;
  long sat_beats;
  long slip_beats;       /* output beats with tuser.SLIP */
  long first_slip;       /* first symbol of the first and the last of them, -1 for none */
  long last_slip;
  uint32_t cnt_slip[2];  /* CNT_SLIP_X and CNT_SLIP_Y after the run */
  int apb_errors;
} bnq_run_stats;

void bnq_run_channel(bnq_chan_cfg *cfg, int nonlinear, int rotate, uint64_t seed);
void bnq_run_targets(const bnq_chan_out *chan, const double *v, long first, long count, double unit, double *target);
void bnq_run_regs(uint32_t regs[BNQ_RUN_REGS], int fmt);
int bnq_run_image_load(bnq_run_image *image, const char *path);
int bnq_run_fixed(const uint32_t regs[BNQ_RUN_REGS], const bnq_chan_out *chan, const bnq_run_image *image, double *out,
                  bnq_run_stats *stats);
/* qam_cma selects CMA on CMA_R in place of RDE for QAM acquisition */
int bnq_run_double(const uint32_t regs[BNQ_RUN_REGS], const bnq_chan_out *chan, int qam_cma, double *v);

#endif

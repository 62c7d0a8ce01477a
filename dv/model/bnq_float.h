#ifndef BNQ_FLOAT_H
#define BNQ_FLOAT_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* LINEAR AND CARRIER PATH */
/* The double path keeps the block schedules, the loop clamps and the BPS test
   phases of the engine but neither rounds nor saturates. It has no
   singularity rebuild, so runs that compare against it keep SING.EN at 0. */
typedef struct {
  int symbols_per_slot;
  int levels;
  int agc_en;
  int agc_shift;
  double agc_init;
  double agc_target;
  int ntaps;
  int adapt_en;
  int adapt_blk;
  int cma_blocks;           /* QAM switches to RDE after 16 x cma_blocks blocks */
  int mu_cma;
  int mu_dd;
  int dd_en;
  int dd_hold;
  double dd_thr;
  double cma_r;
  int force_cma;            /* QAM stays on CMA with CMA_R, never RDE */
  int bps_p;
  int bps_n;
  int dec_shift;
  int fd_en;
  int fd_blk;
  int fd_ki;
  int fd_kp;
  double nco_f0;
  double taps[4][15][2];    /* XX, XY, YX, YY; I and Q, 1.0 = 1024 */
} bnq_float_cfg;

typedef struct {
  long dd_slot;             /* first slot adapted by DD, -1 if never */
  double gain[2];           /* AGC gain in use at the end */
  double freq;              /* NCO frequency at the end, PH24 per symbol */
} bnq_float_info;

/* regs[i] holds the shadow register at 0x020 + 4 i (MODE to OUTP) */
void bnq_float_cfg_regs(bnq_float_cfg *cfg, const uint32_t regs[11]);
int bnq_float_run(const bnq_float_cfg *cfg, const int8_t *samples, long nsym, double *v, bnq_float_info *info);

/* MLP */
typedef struct {
  int win;
  int layers;               /* hidden layers */
  int width[4];             /* hidden widths, then 4 outputs */
  int act[3];               /* 0 ReLU, 1 hard-tanh */
  double in_scale;          /* applied to the linear symbol */
  double *weight[4];        /* layer l: width[l] rows of its fan-in */
  double *bias[4];
} bnq_float_mlp;

int bnq_float_mlp_load(bnq_float_mlp *mlp, const char *path);
void bnq_float_mlp_free(bnq_float_mlp *mlp);
void bnq_float_mlp_symbol(const bnq_float_mlp *mlp, const double *window, double corr[4]);
void bnq_float_mlp_run(const bnq_float_mlp *mlp, const double *v, long nsym, double *corr);

#ifdef __cplusplus
}
#endif

#endif

#ifndef BNQ_CHANNEL_H
#define BNQ_CHANNEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* FORMATS */
#define BNQ_CHAN_QPSK 0
#define BNQ_CHAN_QAM16 1
#define BNQ_CHAN_QAM64 2

typedef struct {
  int fmt;              /* BNQ_CHAN_QPSK, BNQ_CHAN_QAM16 or BNQ_CHAN_QAM64 */
  double snr_db;        /* Es/N0 per symbol, at or above 99 no noise */
  double linewidth;     /* laser linewidth times symbol period */
  double freq_offset;   /* cycles per symbol */
  double dgd;           /* differential group delay, symbols */
  int pol_rotate;       /* random unitary on both sides of the DGD */
  double gamma;         /* nonlinear phase, rad at mean power */
  double in_rms;        /* RMS of one 8-bit component */
  uint64_t seed;
} bnq_chan_cfg;

typedef struct {
  long nsym;
  int8_t *tx;      /* symbol m: X I, X Q, Y I, Y Q at 4m, odd levels */
  int8_t *samples; /* sample n: X I, X Q, Y I, Y Q at 4n, 2 per symbol */
  double scale;    /* 8-bit units per constellation level */
} bnq_chan_out;

void bnq_chan_defaults(bnq_chan_cfg *cfg);
int bnq_chan_generate(const bnq_chan_cfg *cfg, long nsym, bnq_chan_out *out);
void bnq_chan_release(bnq_chan_out *out);
void bnq_chan_beat(const bnq_chan_out *out, long beat, uint32_t tdata[8]);
int bnq_chan_levels(int fmt);

/* OUTPUT SNR */
typedef struct {
  int source[2];   /* transmitted polarization seen on each output */
  int quadrant[2]; /* rotation of the output by quadrant * pi/2 */
  int delay[2];    /* output symbol m holds transmitted symbol m - delay */
  double snr_db[2];
} bnq_chan_align;

double bnq_chan_snr(const int8_t *tx, long nsym, const double *rx, long first, long count, bnq_chan_align *align);

/* PRNG */
typedef struct {
  uint64_t s[4];
} bnq_rng;

void bnq_rng_seed(bnq_rng *rng, uint64_t seed);
uint64_t bnq_rng_next(bnq_rng *rng);
double bnq_rng_uniform(bnq_rng *rng);
double bnq_rng_gauss(bnq_rng *rng);

#ifdef __cplusplus
}
#endif

#endif

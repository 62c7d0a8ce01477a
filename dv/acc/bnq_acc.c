#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bnq_channel.h"
#include "bnq_float.h"
#include "bnq_run.h"

#define SYMBOLS 131072
#define STEADY 65536    /* first symbol of the steady-state measurement */
#define SEEDS 8         /* channel draws of the convergence test */
#define WINDOW 2048     /* convergence window, moved by half its length */

/* TARGETS */
#define SNR_GAP_DB 0.3
#define CONVERGE_DB 0.5
#define CONVERGE_SYMBOLS 32768
#define MLP_GAIN_DB 0.5
#define INT8_GAP_DB 0.2

static double snr(const bnq_chan_out *chan, const double *v, long first, long count) {
  return bnq_chan_snr(chan->tx, chan->nsym, v, first, count, NULL);
}

static double *alloc_symbols(void) {
  double *v = calloc(4 * SYMBOLS, sizeof(double));
  if (!v) exit(2);
  return v;
}

/* The 16QAM channel of the SNR target through the fixed-point model. Returns 2 when it cannot run. */
static int run_snr_channel(bnq_chan_cfg *cfg, bnq_chan_out *chan, uint32_t regs[BNQ_RUN_REGS], double *fixed,
                           bnq_run_stats *stats) {
  bnq_run_channel(cfg, 0, 1, 1);
  bnq_run_regs(regs, cfg->fmt);
  if (bnq_chan_generate(cfg, SYMBOLS, chan)) return 2;
  return bnq_run_fixed(regs, chan, NULL, fixed, stats) ? 2 : 0;
}

/* FIXED-POINT AGAINST DOUBLE */
static int test_snr(void) {
  bnq_chan_cfg cfg;
  bnq_chan_out chan;
  uint32_t regs[BNQ_RUN_REGS];
  bnq_run_stats stats;
  double *fixed = alloc_symbols(), *ideal = alloc_symbols();
  if (run_snr_channel(&cfg, &chan, regs, fixed, &stats) || bnq_run_double(regs, &chan, 0, ideal)) return 2;

  double snr_fixed = snr(&chan, fixed, STEADY, SYMBOLS - STEADY);
  double snr_double = snr(&chan, ideal, STEADY, SYMBOLS - STEADY);
  double gap = snr_double - snr_fixed;
  printf("16QAM, Es/N0 %.0f dB, linewidth x T %.0e, random rotation and DGD of half a symbol: fixed-point %.2f dB, "
         "double %.2f dB\n",
         cfg.snr_db, cfg.linewidth, snr_fixed, snr_double);
  printf("fixed-point below double by %.2f dB, target at most %.1f dB\n", gap, SNR_GAP_DB);
  return gap <= SNR_GAP_DB ? 0 : 1;
}

/* SLIP FLAGS */
/* The channel of the SNR run. During acquisition the phase estimate of an
   unconverged equalizer can step past the threshold, so only the measured
   symbols must be free of flags. In mode 4 a beat is one slot, so the beats
   with tuser.SLIP are the slots flagged on either polarization. */
static int test_slip(void) {
  bnq_chan_cfg cfg;
  bnq_chan_out chan;
  uint32_t regs[BNQ_RUN_REGS];
  bnq_run_stats stats;
  double *fixed = alloc_symbols();
  if (run_snr_channel(&cfg, &chan, regs, fixed, &stats)) return 2;

  uint32_t x = stats.cnt_slip[0], y = stats.cnt_slip[1];
  int quiet = stats.last_slip < STEADY;
  printf("16QAM, Es/N0 %.0f dB, linewidth x T %.0e, SLIP.THR 0x%04x: %ld beats with a slip flag in %d symbols",
         cfg.snr_db, cfg.linewidth, regs[8], stats.slip_beats, SYMBOLS);
  if (stats.slip_beats > 0) printf(", from symbol %ld to %ld", stats.first_slip, stats.last_slip);
  printf("\nCNT_SLIP_X %u, CNT_SLIP_Y %u\n", x, y);
  printf("slip flags from symbol %d on: %s, expected none\n", STEADY, quiet ? "none" : "some");
  int counted = (long)(x > y ? x : y) <= stats.slip_beats && stats.slip_beats <= (long)x + y;
  if (!counted) printf("the counters do not match the flagged beats\n");
  return quiet && counted ? 0 : 1;
}

/* CONVERGENCE */
/* A steady state below 10 dB means the equalizer never separated the
   polarizations, and no convergence point is given. */
static long converge_point(const bnq_chan_out *chan, const double *v, double *steady) {
  *steady = snr(chan, v, STEADY, SYMBOLS - STEADY);
  if (*steady < 10.0) return -1;
  for (long end = WINDOW; end <= SYMBOLS; end += WINDOW / 2)
    if (snr(chan, v, end - WINDOW, WINDOW) >= *steady - CONVERGE_DB) return end;
  return -1;
}

static const char *point(long symbols, char *text) {
  if (symbols < 0) return "never";
  snprintf(text, 24, "%ld", symbols);
  return text;
}

static int test_converge(int fmt) {
  const char *name = fmt == BNQ_CHAN_QPSK ? "QPSK" : "16QAM";
  double *fixed = alloc_symbols(), *ideal = alloc_symbols();
  long worst = 0;
  printf("%s, random rotation and DGD of half a symbol, Es/N0 20 dB, symbols to come within %.1f dB of steady state\n",
         name, CONVERGE_DB);
  for (int seed = 1; seed <= SEEDS; seed++) {
    bnq_chan_cfg cfg;
    bnq_chan_out chan;
    uint32_t regs[BNQ_RUN_REGS];
    bnq_run_stats stats;
    char text[3][24];
    bnq_run_channel(&cfg, 0, 1, 100 + seed);
    cfg.fmt = fmt;
    bnq_run_regs(regs, fmt);
    if (bnq_chan_generate(&cfg, SYMBOLS, &chan)) return 2;
    if (bnq_run_fixed(regs, &chan, NULL, fixed, &stats) || bnq_run_double(regs, &chan, 0, ideal)) return 2;

    double steady_fixed, steady_double;
    long at_fixed = converge_point(&chan, fixed, &steady_fixed);
    long at_double = converge_point(&chan, ideal, &steady_double);
    printf("draw %d: fixed-point %s at %.2f dB, double %s at %.2f dB", seed, point(at_fixed, text[0]), steady_fixed,
           point(at_double, text[1]), steady_double);
    if (fmt != BNQ_CHAN_QPSK) {
      double steady_cma;
      if (bnq_run_double(regs, &chan, 1, ideal)) return 2;
      long at_cma = converge_point(&chan, ideal, &steady_cma);
      printf(", double with CMA in place of RDE %s at %.2f dB", point(at_cma, text[2]), steady_cma);
    }
    printf("\n");
    if (worst >= 0) worst = at_fixed < 0 ? -1 : at_fixed > worst ? at_fixed : worst;
    bnq_chan_release(&chan);
  }
  if (worst < 0)
    printf("fixed-point path did not acquire on every draw, target at most %d symbols\n", CONVERGE_SYMBOLS);
  else
    printf("fixed-point worst case %ld symbols, target at most %d\n", worst, CONVERGE_SYMBOLS);
  return worst >= 0 && worst <= CONVERGE_SYMBOLS ? 0 : 1;
}

/* MLP GAIN */
static int test_mlp(const char *image_path, const char *float_path) {
  bnq_chan_cfg cfg;
  bnq_chan_out chan;
  uint32_t regs[BNQ_RUN_REGS];
  bnq_run_stats stats_linear, stats_mlp;
  bnq_run_image image;
  bnq_float_mlp mlp;
  if (bnq_run_image_load(&image, image_path) || bnq_float_mlp_load(&mlp, float_path)) {
    fprintf(stderr, "cannot read %s or %s\n", image_path, float_path);
    return 2;
  }
  bnq_run_channel(&cfg, 1, 0, 3);
  bnq_run_regs(regs, cfg.fmt);
  if (bnq_chan_generate(&cfg, SYMBOLS, &chan)) return 2;
  double *linear = alloc_symbols(), *corrected = alloc_symbols(), *corr = alloc_symbols();
  if (bnq_run_fixed(regs, &chan, NULL, linear, &stats_linear) ||
      bnq_run_fixed(regs, &chan, &image, corrected, &stats_mlp))
    return 2;
  bnq_float_mlp_run(&mlp, linear, SYMBOLS, corr);
  for (long i = 0; i < 4 * SYMBOLS; i++) corr[i] += linear[i];

  double snr_linear = snr(&chan, linear, STEADY, SYMBOLS - STEADY);
  double snr_int8 = snr(&chan, corrected, STEADY, SYMBOLS - STEADY);
  double snr_float = snr(&chan, corr, STEADY, SYMBOLS - STEADY);
  printf("16QAM, Es/N0 %.0f dB, nonlinear phase %.2f rad at mean power\n", cfg.snr_db, cfg.gamma);
  printf("linear only %.2f dB, INT8 network %.2f dB, float network %.2f dB, %ld of %ld beats without correction\n",
         snr_linear, snr_int8, snr_float, stats_mlp.nocorr_beats, stats_mlp.beats);
  printf("network gain %.2f dB, target at least %.1f dB\n", snr_int8 - snr_linear, MLP_GAIN_DB);
  printf("INT8 below float by %.2f dB, target at most %.1f dB\n", snr_float - snr_int8, INT8_GAP_DB);
  bnq_float_mlp_free(&mlp);
  return snr_int8 - snr_linear >= MLP_GAIN_DB && snr_float - snr_int8 <= INT8_GAP_DB ? 0 : 1;
}

/* MAIN */
int main(int argc, char **argv) {
  int result = 2;
  if (argc == 2 && strcmp(argv[1], "snr") == 0)
    result = test_snr();
  else if (argc == 2 && strcmp(argv[1], "slip") == 0)
    result = test_slip();
  else if (argc == 2 && strcmp(argv[1], "converge-qpsk") == 0)
    result = test_converge(BNQ_CHAN_QPSK);
  else if (argc == 2 && strcmp(argv[1], "converge-16qam") == 0)
    result = test_converge(BNQ_CHAN_QAM16);
  else if (argc == 4 && strcmp(argv[1], "mlp") == 0)
    result = test_mlp(argv[2], argv[3]);
  else
    fprintf(stderr, "usage: %s snr | slip | converge-qpsk | converge-16qam | mlp IMAGE FLOAT_WEIGHTS\n", argv[0]);
  if (result == 2) printf("could not run\n");
  printf(result == 0 ? "TARGET MET\nTEST PASSED\n" : "TARGET MISSED\n");
  return result;
}

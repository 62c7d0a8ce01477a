#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bnq_channel.h"
#include "bnq_run.h"

#define SKIP 32768  /* symbols left out while the taps converge */
#define BLOCK 1024  /* symbols sharing one alignment to the transmitted data */
#define SLIP_DB 3.0 /* a block this far below the mean holds a cycle slip */

/* Writes one record of eight doubles per symbol: the linear symbol (X I, X Q,
   Y I, Y Q) and the transmitted symbol in the same frame and unit. */
int main(int argc, char **argv) {
  int use_double = 0, arg = 1;
  if (argc > 1 && strcmp(argv[1], "-d") == 0) {
    use_double = 1;
    arg++;
  }
  if (argc - arg != 3) {
    fprintf(stderr, "usage: %s [-d] OUTPUT SYMBOLS SEED\n", argv[0]);
    return 2;
  }
  const char *path = argv[arg];
  long nsym = atol(argv[arg + 1]) / BLOCK * BLOCK;
  uint64_t seed = strtoull(argv[arg + 2], NULL, 0);

  bnq_chan_cfg cfg;
  bnq_chan_out chan;
  uint32_t regs[BNQ_RUN_REGS];
  bnq_run_channel(&cfg, 1, 0, seed);
  bnq_run_regs(regs, cfg.fmt);
  if (nsym <= SKIP || bnq_chan_generate(&cfg, nsym, &chan)) return 1;

  double *v = malloc(sizeof(double) * 4 * nsym);
  double *target = malloc(sizeof(double) * 4 * nsym);
  bnq_run_stats stats;
  int err = use_double ? bnq_run_double(regs, &chan, 0, v) : bnq_run_fixed(regs, &chan, NULL, v, &stats);
  if (err) {
    fprintf(stderr, "linear path failed\n");
    return 1;
  }
  long blocks = (nsym - SKIP) / BLOCK;
  double *block_snr = malloc(sizeof(double) * blocks), mean = 0.0;
  for (long b = 0; b < blocks; b++) {
    long first = SKIP + b * BLOCK;
    bnq_run_targets(&chan, v, first, BLOCK, 64.0, target);
    block_snr[b] = bnq_chan_snr(chan.tx, nsym, v, first, BLOCK, NULL);
    mean += block_snr[b] / blocks;
  }

  /* blocks with a slip are left out, because their targets are wrong */
  FILE *file = fopen(path, "wb");
  if (!file) return 1;
  long kept = 0;
  for (long b = 0; b < blocks; b++) {
    if (block_snr[b] < mean - SLIP_DB) continue;
    for (long m = SKIP + b * BLOCK; m < SKIP + (b + 1) * BLOCK; m++) {
      fwrite(v + 4 * m, sizeof(double), 4, file);
      fwrite(target + 4 * m, sizeof(double), 4, file);
    }
    kept++;
  }
  fclose(file);
  printf("%ld of %ld blocks of %d symbols from the %s path, mean linear SNR %.2f dB\n", kept, blocks, BLOCK,
         use_double ? "double" : "fixed-point", mean);
  return 0;
}

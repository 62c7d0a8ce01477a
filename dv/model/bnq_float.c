#include "bnq_float.h"

#include <complex.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define NTAPS 15
#define CENTER 7
#define PH16 65536.0
#define PH24 16777216.0
#define RING 64    /* BPS slot sums kept, at least twice the look-ahead */

/* SETTINGS */
static unsigned field(uint32_t value, int low, int width) { return (value >> low) & ((1u << width) - 1u); }

void bnq_float_cfg_regs(bnq_float_cfg *cfg, const uint32_t regs[11]) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->symbols_per_slot = 4 >> field(regs[0], 0, 2);
  cfg->levels = 2 << field(regs[0], 4, 2);
  cfg->agc_en = field(regs[1], 0, 1);
  cfg->agc_shift = field(regs[1], 4, 4);
  cfg->agc_init = field(regs[1], 16, 16);
  cfg->agc_target = field(regs[2], 0, 16);
  cfg->ntaps = field(regs[3], 0, 4);
  cfg->adapt_en = field(regs[3], 4, 1);
  cfg->adapt_blk = field(regs[3], 8, 3);
  cfg->cma_blocks = field(regs[3], 12, 4);
  cfg->mu_cma = field(regs[3], 16, 5);
  cfg->mu_dd = field(regs[3], 24, 5);
  cfg->cma_r = field(regs[4], 0, 24);
  cfg->dd_en = field(regs[5], 0, 1);
  cfg->dd_hold = field(regs[5], 4, 4);
  cfg->dd_thr = field(regs[5], 16, 16);
  cfg->bps_p = 16 << field(regs[7], 0, 2);
  cfg->bps_n = 8 * (field(regs[7], 4, 3) + 1);
  cfg->dec_shift = field(regs[7], 8, 4);
  cfg->fd_en = field(regs[7], 12, 1);
  cfg->fd_blk = field(regs[7], 16, 3);
  cfg->fd_ki = field(regs[7], 20, 5);
  cfg->fd_kp = field(regs[7], 25, 5);
  int f0 = (int)field(regs[9], 0, 24);
  cfg->nco_f0 = f0 >= (1 << 23) ? f0 - (1 << 24) : f0;
  cfg->taps[0][CENTER][0] = 1024.0;
  cfg->taps[3][CENTER][0] = 1024.0;
}

/* HELPERS */
static double clampd(double x, double lo, double hi) { return x < lo ? lo : x > hi ? hi : x; }

static double slice(double u, double unit, int levels) {
  double level = 2.0 * floor(u / (2.0 * unit)) + 1.0;
  return unit * clampd(level, -(levels - 1), levels - 1);
}

static double wrap16(double d) {
  double w = fmod(d + PH16 / 2, PH16);
  if (w < 0) w += PH16;
  return w - PH16 / 2;
}

static double angle16(double complex z) { return carg(z) * PH16 / (2.0 * M_PI); }

static double rde_radius(double r, double unit, int levels) {
  static const int rings16[] = {2, 10, 18};
  static const int rings64[] = {2, 10, 18, 26, 34, 50, 58, 74, 98};
  const int *rings = levels == 8 ? rings64 : rings16;
  int count = levels == 8 ? 9 : 3;
  double best = rings[0] * unit * unit;
  for (int i = 1; i < count; i++) {
    double ring = rings[i] * unit * unit;
    if (fabs(r - ring) < fabs(r - best)) best = ring;
  }
  return best;
}

/* LINEAR AND CARRIER PATH */
int bnq_float_run(const bnq_float_cfg *cfg, const int8_t *samples, long nsym, double *v, bnq_float_info *info) {
  int sps = cfg->symbols_per_slot;
  long nslot = nsym / sps;
  long nsamp = 2 * nsym;
  int levels = cfg->levels;
  double unit = ldexp(1.0, cfg->dec_shift);
  int half = (cfg->ntaps - 1) / 2;
  long adapt_block = 1L << (cfg->adapt_blk + 5);
  long freq_block = 1L << (cfg->fd_blk + 5);
  int lookahead = cfg->bps_n / (2 * sps);
  int phases = cfg->bps_p;
  if (nsym % sps || lookahead < 1 || 2 * lookahead > RING) return -1;

  double complex *x[2], *y[2], *z[2];
  for (int p = 0; p < 2; p++) {
    x[p] = malloc(sizeof(double complex) * nsamp);
    y[p] = malloc(sizeof(double complex) * nsym);
    z[p] = malloc(sizeof(double complex) * nsym);
  }
  double *theta_slot = malloc(sizeof(double) * nslot);
  double (*sums)[2][64] = calloc(RING, sizeof(*sums));

  /* AGC */
  for (int p = 0; p < 2; p++) {
    double gain = cfg->agc_init, pending = cfg->agc_init, power = 0.0;
    for (long n = 0; n < nsamp; n++) {
      x[p][n] = gain * (samples[4 * n + 2 * p] + I * samples[4 * n + 2 * p + 1]) / 256.0;
      power += creal(x[p][n] * conj(x[p][n]));
      if (n % 64 == 63) {
        double err = cfg->agc_target - power / 64.0;
        gain = pending;
        if (cfg->agc_en) pending = clampd(pending + ldexp(err, -cfg->agc_shift), 0.0, 65535.0);
        power = 0.0;
      }
    }
    if (info) info->gain[p] = gain;
  }

  /* loop state */
  double complex tap[4][NTAPS], acc[4][NTAPS], tap_next[4][NTAPS], grad[4][NTAPS];
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < NTAPS; k++) {
      int used = abs(k - CENTER) <= half;
      tap[f][k] = used ? cfg->taps[f][k][0] + I * cfg->taps[f][k][1] : 0.0;
      acc[f][k] = tap[f][k] * 65536.0;
      grad[f][k] = 0.0;
    }
  long tap_apply = -1, freq_apply = -1;
  double theta = 0.0, freq = cfg->nco_f0, freq_acc = cfg->nco_f0, freq_next = 0.0, step_next = 0.0;
  double energy = 0.0, dd_sum = 0.0, prev_angle[2] = {0.0, 0.0};
  int dd = 0, dd_count = 0, blocks = 0;
  double phi_prev[2] = {0.0, 0.0}, unwrapped[2] = {0.0, 0.0};
  if (info) info->dd_slot = -1;

  for (long j = 0; j < nslot + lookahead; j++) {
    /* MIMO, NCO and BPS slot sums */
    if (j < nslot) {
      if (j == tap_apply) memcpy(tap, tap_next, sizeof(tap));
      if (j == freq_apply) {
        freq = freq_next;
        theta += step_next;
      }
      theta_slot[j] = theta;
      for (int i = 0; i < sps; i++) {
        long m = j * sps + i;
        for (int q = 0; q < 2; q++) {
          double complex sum = 0.0;
          for (int p = 0; p < 2; p++)
            for (int k = CENTER - half; k <= CENTER + half; k++) {
              long n = 2 * m + CENTER - k;
              if (n >= 0 && n < nsamp) sum += tap[2 * q + p][k] * x[p][n];
            }
          y[q][m] = sum / 1024.0;
          z[q][m] = y[q][m] * cexp(-I * 2.0 * M_PI * (theta + i * freq) / PH24);
        }
      }
      theta += sps * freq;

      for (int p = 0; p < 2; p++)
        for (int b = 0; b < phases; b++) {
          double phase = (b * (16384.0 / phases) - 8192.0) * 2.0 * M_PI / PH16;
          double complex rot = cexp(I * phase);
          double total = 0.0;
          for (int i = 0; i < sps; i++) {
            double complex w = z[p][j * sps + i] * rot;
            double er = creal(w) - slice(creal(w), unit, levels);
            double ei = cimag(w) - slice(cimag(w), unit, levels);
            total += ldexp(er * er + ei * ei, -(2 * cfg->dec_shift - 6));
          }
          sums[j % RING][p][b] = total;
        }
    }

    long jj = j - lookahead;
    if (jj < 0) continue;

    /* phase estimate and unwrapping */
    double complex dq[2], dprime[2][4];
    for (int p = 0; p < 2; p++) {
      long first = jj - lookahead + 1 < 0 ? 0 : jj - lookahead + 1;
      long last = jj + lookahead > nslot - 1 ? nslot - 1 : jj + lookahead;
      int best = 0;
      double best_sum = 0.0;
      for (int b = 0; b < phases; b++) {
        double total = 0.0;
        for (long t = first; t <= last; t++) total += sums[t % RING][p][b];
        if (b == 0 || total < best_sum) {
          best = b;
          best_sum = total;
        }
      }
      double phi = best * (16384.0 / phases) - 8192.0;
      if (jj == 0) {
        unwrapped[p] = phi;
      } else {
        double delta = fmod(phi - phi_prev[p] + 8192.0 + 16384.0 * 4, 16384.0) - 8192.0;
        unwrapped[p] += delta;
      }
      phi_prev[p] = phi;

      double complex back = cexp(-I * 2.0 * M_PI * unwrapped[p] / PH16);
      for (int i = 0; i < sps; i++) {
        long m = jj * sps + i;
        double complex out = z[p][m] / back;
        double complex d = slice(creal(out), unit, levels) + I * slice(cimag(out), unit, levels);
        v[4 * m + 2 * p] = creal(out);
        v[4 * m + 2 * p + 1] = cimag(out);
        dprime[p][i] = d;
        if (i == 0) dq[p] = d * back * cexp(I * 2.0 * M_PI * theta_slot[jj] / PH24);
      }
    }

    /* tap adaptation from lane 0 */
    long m0 = jj * sps;
    if (cfg->adapt_en) {
      int rde = levels != 2 && !cfg->force_cma && blocks >= 16 * cfg->cma_blocks;
      for (int q = 0; q < 2; q++) {
        double complex e;
        double r = creal(y[q][m0] * conj(y[q][m0]));
        if (dd) {
          e = dq[q] - y[q][m0];
        } else {
          double radius = rde ? rde_radius(r, unit, levels) : cfg->cma_r;
          e = ldexp(1.0, -(2 * cfg->dec_shift - 2)) * y[q][m0] * (radius - r);
        }
        for (int p = 0; p < 2; p++)
          for (int k = CENTER - half; k <= CENTER + half; k++) {
            long n = 2 * m0 + CENTER - k;
            if (n >= 0 && n < nsamp) grad[2 * q + p][k] += e * conj(x[p][n]);
          }
        dd_sum += creal((dq[q] - y[q][m0]) * conj(dq[q] - y[q][m0]));
      }
    }
    if ((jj + 1) % adapt_block == 0) {
      if (cfg->adapt_en) {
        int mu = dd ? cfg->mu_dd : cfg->mu_cma;
        blocks++;
        for (int f = 0; f < 4; f++)
          for (int k = CENTER - half; k <= CENTER + half; k++) {
            double re = clampd(creal(acc[f][k]) + ldexp(creal(grad[f][k]), -mu), -134217728.0, 134217727.0);
            double im = clampd(cimag(acc[f][k]) + ldexp(cimag(grad[f][k]), -mu), -134217728.0, 134217727.0);
            acc[f][k] = re + I * im;
            tap_next[f][k] = acc[f][k] / 65536.0;
            grad[f][k] = 0.0;
          }
        for (int f = 0; f < 4; f++)
          for (int k = 0; k < NTAPS; k++)
            if (abs(k - CENTER) > half) tap_next[f][k] = 0.0;
        tap_apply = (jj / adapt_block + 2) * adapt_block;
        if (cfg->dd_en && !dd) {
          dd_count = dd_sum / adapt_block < cfg->dd_thr ? dd_count + 1 : 0;
          if (dd_count >= cfg->dd_hold) {
            dd = 1;
            if (info) info->dd_slot = jj + 1;
          }
        }
      }
      dd_sum = 0.0;
    }

    /* frequency detector */
    for (int i = 0; i < sps; i++) {
      long m = jj * sps + i;
      for (int p = 0; p < 2; p++) {
        double a = levels == 2 ? 4.0 * angle16(z[p][m]) : angle16(z[p][m]) - angle16(dprime[p][i]);
        if (m > 0) energy += wrap16(a - prev_angle[p]);
        prev_angle[p] = a;
      }
    }
    if ((jj + 1) % freq_block == 0) {
      if (cfg->fd_en) {
        freq_acc = clampd(freq_acc + ldexp(64.0 * energy, -cfg->fd_ki), -8388608.0, 8388607.0);
        freq_next = freq_acc;
        step_next = ldexp(64.0 * energy, -cfg->fd_kp);
        freq_apply = (jj / freq_block + 2) * freq_block;
      }
      energy = 0.0;
    }
  }
  if (info) info->freq = freq;

  for (int p = 0; p < 2; p++) {
    free(x[p]);
    free(y[p]);
    free(z[p]);
  }
  free(theta_slot);
  free(sums);
  return 0;
}

/* MLP */
int bnq_float_mlp_load(bnq_float_mlp *mlp, const char *path) {
  memset(mlp, 0, sizeof(*mlp));
  FILE *file = fopen(path, "r");
  if (!file) return -1;
  char line[4096];
  long header = 0;
  while (fgets(line, sizeof(line), file) && line[0] == '#') header = ftell(file);
  fseek(file, header, SEEK_SET);

  int ok = fscanf(file, " win %d layers %d", &mlp->win, &mlp->layers) == 2;
  for (int l = 0; ok && l < mlp->layers; l++) ok = fscanf(file, " width %d act %d", &mlp->width[l], &mlp->act[l]) == 2;
  ok = ok && fscanf(file, " in_scale %lf", &mlp->in_scale) == 1;
  if (!ok || mlp->layers < 1 || mlp->layers > 3) {
    fclose(file);
    return -1;
  }
  mlp->width[mlp->layers] = 4;
  int fanin = 4 * mlp->win;
  for (int l = 0; ok && l <= mlp->layers; l++) {
    int rows = mlp->width[l];
    mlp->weight[l] = malloc(sizeof(double) * rows * fanin);
    mlp->bias[l] = malloc(sizeof(double) * rows);
    for (int i = 0; ok && i < rows * fanin; i++) ok = fscanf(file, "%lf", &mlp->weight[l][i]) == 1;
    for (int i = 0; ok && i < rows; i++) ok = fscanf(file, "%lf", &mlp->bias[l][i]) == 1;
    fanin = rows;
  }
  fclose(file);
  return ok ? 0 : -1;
}

void bnq_float_mlp_free(bnq_float_mlp *mlp) {
  for (int l = 0; l < 4; l++) {
    free(mlp->weight[l]);
    free(mlp->bias[l]);
  }
  memset(mlp, 0, sizeof(*mlp));
}

void bnq_float_mlp_symbol(const bnq_float_mlp *mlp, const double *window, double corr[4]) {
  double in[128], out[128];
  int fanin = 4 * mlp->win;
  for (int i = 0; i < fanin; i++) in[i] = window[i] * mlp->in_scale;
  for (int l = 0; l <= mlp->layers; l++) {
    int rows = mlp->width[l];
    for (int h = 0; h < rows; h++) {
      double sum = mlp->bias[l][h];
      for (int f = 0; f < fanin; f++) sum += mlp->weight[l][h * fanin + f] * in[f];
      if (l < mlp->layers) sum = mlp->act[l] ? clampd(sum, -1.0, 1.0) : (sum > 0.0 ? sum : 0.0);
      out[h] = sum;
    }
    memcpy(in, out, sizeof(double) * rows);
    fanin = rows;
  }
  memcpy(corr, in, sizeof(double) * 4);
}

void bnq_float_mlp_run(const bnq_float_mlp *mlp, const double *v, long nsym, double *corr) {
  int half = (mlp->win - 1) / 2;
  double window[4 * 9];
  for (long m = 0; m < nsym; m++) {
    for (int s = 0; s < mlp->win; s++) {
      long n = m - half + s;
      for (int c = 0; c < 4; c++) window[4 * s + c] = (n >= 0 && n < nsym) ? v[4 * n + c] : 0.0;
    }
    bnq_float_mlp_symbol(mlp, window, corr + 4 * m);
  }
}

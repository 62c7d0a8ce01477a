#ifndef BNQ_MODEL_INT_H
#define BNQ_MODEL_INT_H

#include <stdint.h>

#include "bnq_model.h"

/* SATURATION POINTS */
enum { SP_AGC, SP_MIMO, SP_NCO, SP_CPR, SP_ERR, SP_LOOP, SP_MLP_IN, SP_MLP_HID, SP_MLP_OUT, SP_OUT, SP_N };

#define KWIN 128
#define LATENCY 128
#define MIN_SEG_BEATS 16

/* SETTINGS SET */
typedef struct bnq_cfg {
  int rate, fmt, S;
  int agc_en, agc_shift, agc_init, agc_target;
  int ntaps, adapt_en, adapt_blk, cma_blocks, mu_cma, mu_dd;
  int dd_en, dd_hold, dd_thr;
  int cma_r;
  int sing_en, sing_thr;
  int bps_p, bps_n, dec_shift;
  int fd_en, fd_blk, fd_ki, fd_kp;
  int slip_thr, nco_f0;
  int out_shift, mlp_en, mlp_bank, restart;
  int taps[4][15][2];
  struct bnq_cfg *next; /* owner list */
} bnq_cfg;

/* MLP SHAPE */
typedef struct bnq_shape {
  int win, nl, h[3], sh[3], sho, act, insh;
} bnq_shape;

/* ARITHMETIC */
int64_t bnq_rnd(int64_t x, int s);
int64_t bnq_sat(int64_t x, int w, int *count);
int64_t bnq_clamp(int64_t x, int64_t lo, int64_t hi, int *count);
extern int bnq_cos[1024], bnq_sin[1024];
void bnq_trig_init(void);
void bnq_rot(int zr, int zi, int k, int *wr, int *wi);
void bnq_derot(int zr, int zi, int k, int *wr, int *wi);
int bnq_angle(int zr, int zi);
int bnq_slice(int u, int dec_shift, int fmt);
int bnq_fmt_levels(int fmt);

/* SETTINGS */
void bnq_cfg_from_bits(bnq_cfg *c, const uint32_t *w);
void bnq_shape_parse(bnq_shape *s, uint32_t shape0, uint32_t shape1);
int bnq_shape_legal(const bnq_shape *s);
int bnq_shape_cost(const bnq_shape *s);

/* MLP */
void bnq_mlp_forward(const bnq_shape *sh, const uint32_t *bank, const int *win, int *corr, int *sat_in, int *sat_hid,
                     int *sat_out);

/* SLOT AND SEGMENT RECORDS */
typedef struct bnq_slot {
  const bnq_cfg *cfg;
  long seg;
  long pos;     /* slot index in its segment */
  long lstart;  /* index of the slot that started the loops */
  int pad;
  int tag;
  int estart, restart, sstart, rstart;
  long beat;    /* beat serial, -1 for none */
  long change;      /* epoch change opened at this slot, 0 for none */
  int estart_seen;
  int done_mark;    /* this slot completes the change done_change */
  long done_change;
  int x[8][2][2]; /* AGC output [sample][pol][comp] */
  int y[4][2][2];
  int z[4][2][2];
  uint32_t theta;
  int freq;
  uint16_t sums[2][64];
  int phi[2], slip[2];
  int v[4][2][2];
  int fb[2][2];
  int c[4][2][2];
  int corr[4];
  int sat[SP_N];
} bnq_slot;

typedef struct bnq_seg {
  long first;
  long count;
  int closed;
} bnq_seg;

typedef struct bnq_update {
  long lstart;
  long block;
  int acc[4][15][2];
  int y_rebuilt;
  int freq, step;
} bnq_update;

#define UPD_Q 8

/* DATAPATH ENGINE */
typedef struct bnq_eng {
  bnq_slot *slots;
  long base, count, cap; /* slot g lives at slots[g - base] */
  bnq_seg *segs;
  long seg_base, seg_count, seg_cap;
  long p_mimo, p_cpr1, p_cpr2, p_mlp;
  int use_front; /* 0: MIMO output is given (carrier recovery reference) */
  int use_mlp;

  /* AGC */
  long agc_lstart;
  int agc_use[2], agc_pend[2];
  int64_t agc_pow[2];
  int agc_samples;

  /* TAPS IN USE AND ADAPTATION */
  int acc_use[4][15][2];
  int taps_valid;
  bnq_update tap_q[UPD_Q];
  int tap_qn;
  struct {
    long lstart;
    int acc[4][15][2];
  } lsnap[8];
  int lsnap_next;
  int acc_cur[4][15][2];
  int64_t grad[4][15][2];
  int64_t dd_sum;
  int dd_run, dd_mode;
  int blocks; /* gradient blocks ended since the adaptation started */
  int adapt_seen, adapt_last_dd; /* a data slot since the reset, and its DD.EN */
  long adapt_skip;                /* slots an epoch after DD leaves out of the adaptation */
  int adapt_skip_restart;

  /* NCO AND FREQUENCY LOOP */
  uint32_t theta_next;
  int freq;
  bnq_update nco_q[UPD_Q];
  int nco_qn;
  int freq_pend;
  int64_t fd_sum;
  int fd_prev[2], fd_prev_valid;
  long fd_prev_seg;

  /* UNWRAP */
  int unwrap[2], phi_prev[2];

  /* MLP ARRAY */
  int mlp_loaded, mlp_bank, mlp_rate;
  bnq_shape mlp_shape;
  uint32_t mlp_w[512];
  int kwin;
  long kwin_change;
  const uint32_t (*bank_mem)[512];
  const uint32_t (*shape_reg)[2];

  /* COUNTS */
  uint64_t sat[SP_N];
  uint64_t slip_cnt[2];
  uint64_t sing_cnt;
  int ev_sat, ev_slip, ev_sing;
} bnq_eng;

void bnq_eng_init(bnq_eng *e, int use_front, int use_mlp);
void bnq_eng_free(bnq_eng *e);
void bnq_eng_reset(bnq_eng *e);
bnq_slot *bnq_eng_slot(bnq_eng *e, long g);
bnq_seg *bnq_eng_seg(bnq_eng *e, long id);
long bnq_eng_new_seg(bnq_eng *e);
bnq_slot *bnq_eng_push(bnq_eng *e);
void bnq_eng_close_seg(bnq_eng *e);
void bnq_eng_trim(bnq_eng *e, long keep_from);
int bnq_eng_pump(bnq_eng *e);
void bnq_eng_add_sat(bnq_eng *e, bnq_slot *s, int point, int n);

/* stages */
void bnq_agc_slot(bnq_eng *e, bnq_slot *s, const int raw[8][2][2]);
int bnq_mimo_step(bnq_eng *e);
void bnq_adapt_slot(bnq_eng *e, bnq_slot *s);
int bnq_cpr1_step(bnq_eng *e);
int bnq_cpr2_step(bnq_eng *e);
int bnq_mlp_step(bnq_eng *e);
int bnq_sample(bnq_eng *e, const bnq_slot *s, long n, int p, int c);
int bnq_seg_ready(bnq_eng *e, const bnq_slot *s, long pos_needed, long done_ptr);

/* MONITOR */
#define BNQ_MON_RESULTS 8

typedef struct bnq_mon_out {
  long long release;
  uint32_t tdata[5];
  int fmt, u, start;
} bnq_mon_out;

typedef struct bnq_mon_result {
  long long at; /* release cycle of the block's last beat */
  uint32_t x, y;
} bnq_mon_result;

typedef struct bnq_mon {
  uint32_t ctrl;

  /* block in progress */
  int open, fmt, u;
  long count;
  uint64_t sum[2];

  /* output beats queued by the model that have not yet left */
  bnq_mon_out *q;
  long q_head, q_count, q_cap;

  /* results */
  bnq_mon_result res[BNQ_MON_RESULTS];
  int res_count;
  uint32_t x, y, seq;
  int valid;

  /* snapshot */
  int armed, selected, done, unknown, captured;
  long long arm_cycle, arrival;
  long pick;       /* first slot of the snapshot beat, -1 until it enters the cutter */
  long first_slot; /* first slot after a reset, which finds U at 0 */
  uint32_t new_taps[4][15], new_u, new_theta, new_freq;
  uint32_t snap_taps[4][15], snap_u, snap_theta, snap_freq;
} bnq_mon;

int bnq_mon_tlog(int i);
int bnq_mon_texp(int j);
uint32_t bnq_mon_estimate(uint64_t energy, int blk, int u, int fmt);
void bnq_mon_init(bnq_mon *mon);
void bnq_mon_free(bnq_mon *mon);
void bnq_mon_reset(bnq_mon *mon, long next_slot);
void bnq_mon_beat(bnq_mon *mon, long long release, const uint32_t *tdata, const bnq_cfg *c, int start);
void bnq_mon_dp_reset(bnq_mon *mon, long long cycle, long next_slot);
void bnq_mon_snap_write(bnq_mon *mon, long long cycle);
void bnq_mon_arrive(bnq_mon *mon, long long cycle, long long replaced);
void bnq_mon_enter(bnq_mon *mon, long long arrival, long first_slot);
void bnq_mon_pump(bnq_mon *mon, bnq_eng *e);
int bnq_mon_write(bnq_mon *mon, long long cycle, int addr, uint32_t data);
int bnq_mon_read(bnq_mon *mon, long long cycle, int addr, long long due, uint32_t *data, uint32_t *mask);

#endif

#ifndef BNQ_MODEL_H
#define BNQ_MODEL_H

#include <stdint.h>

#if defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#define BNQ_HAVE_SVDPI 1
#endif
#endif

#ifndef BNQ_HAVE_SVDPI
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* ENGINE MODEL */
void *bnq_model_new(void);
void bnq_model_free(void *h);
void bnq_model_rst(void *h, long long cycle);
int bnq_model_apb_write(void *h, long long cycle, int addr, int data);
int bnq_model_apb_read(void *h, long long cycle, int addr, int *data);
void bnq_model_beat(void *h, long long cycle, const svBitVecVal *tdata, int sof, int last);
int bnq_model_out(void *h, svBitVecVal *tdata, int *tuser, int *tlast, long long *release_cycle);
void bnq_model_flush(void *h);
int bnq_model_out_late(void *h);
int bnq_model_busy(void *h, long long cycle);
int bnq_model_read_mask(void *h);
int bnq_model_mode_rate(void *h, long long cycle);

/* UNIT REFERENCES */
int bnq_ref_mimo_symbol(const int *taps, int ntaps, const int *regr, int *y);

void *bnq_ref_cpr_new(void);
void bnq_ref_cpr_slot(void *h, const svBitVecVal *cfg, int tag, const int *y);
int bnq_ref_cpr_get(void *h, int *tag, int *v, int *slip, int *fb, int *sat_nco, int *sat_out);

void bnq_ref_mlp_symbol(int shape0, int shape1, const int *bank, const int *win, int *corr, int *sat_in,
                        int *sat_hid, int *sat_out);
int bnq_ref_mlp_cost(int shape0);

/* TEST-CHIP MODEL */
void *bnq_tc_new(void);
void bnq_tc_free(void *h);
void bnq_tc_rst(void *h, long long cycle);
void bnq_tc_step(void *h, long long cycle);
const char *bnq_tc_message(void *h);
int bnq_tc_apb_write(void *h, long long cycle, int addr, int data);
int bnq_tc_apb_read(void *h, long long cycle, int addr, int *data);
void bnq_tc_probe_in(long long cycle, const svBitVecVal *tdata, int sof, int last);
int bnq_tc_out(void *h, svBitVecVal *tdata, int *tuser, int *tlast, long long *release_cycle);
int bnq_tc_aw(void *h, long long cycle, int id, int addr, int len, int size, int burst);
void bnq_tc_w(void *h, long long cycle, const svBitVecVal *data, int strb, int last);
int bnq_tc_b(void *h, long long cycle, int id, int resp);
int bnq_tc_ar(void *h, long long cycle, long long presented, int id, int addr, int len, int size, int burst);
int bnq_tc_r(void *h, long long cycle, int id, const svBitVecVal *data, int resp, int last);
int bnq_tc_beat_addr(int addr, int len, int size, int burst, int beat);
int bnq_tc_outstanding(void *h);
void bnq_tc_forget(void *h, int region);
int bnq_tc_reg(void *h, int offset);
int bnq_tc_running(void *h, long long *done_cycle);
long long bnq_tc_played(void *h);
long long bnq_tc_first_beat(void *h);
void bnq_tc_fall(void *h, long long *first, long long *last);
void bnq_tc_ports(void *h, long long cycle, int rready, int mode_rate, int tready_port);
long long bnq_tc_sampled(void *h);
long long bnq_tc_timed_beats(void *h);
int bnq_tc_run_rate(void *h);
long long bnq_tc_dropped(void *h);

#ifdef __cplusplus
}
#endif

#endif

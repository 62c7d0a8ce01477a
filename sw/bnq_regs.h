/* Bryozoan-NNEQ register map for software. */
#ifndef BNQ_REGS_H
#define BNQ_REGS_H

#define BNQ_ID_VALUE 0x424E5101u
#define BNQ_VERSION_VALUE 0x00000100u /* release 1.0 */
#define BNQ_LATENCY_VALUE 128u

/* control and status */
#define BNQ_REG_ID 0x0000u
#define BNQ_REG_CTRL 0x0004u
#define BNQ_REG_COMMIT 0x0008u
#define BNQ_REG_STATUS 0x000Cu
#define BNQ_REG_ERR 0x0010u
#define BNQ_REG_IRQ_EN 0x0014u
#define BNQ_REG_LATENCY 0x0018u
#define BNQ_REG_VERSION 0x001Cu

#define BNQ_CTRL_ENABLE (1u << 0)
#define BNQ_CTRL_DP_RESET (1u << 1)
#define BNQ_CTRL_CNT_CLEAR (1u << 2)
#define BNQ_CTRL_SNAP (1u << 3)
#define BNQ_CTRL_RESET 0u

#define BNQ_VERSION_MINOR(v) ((v) & 0xFFu)
#define BNQ_VERSION_MAJOR(v) (((v) >> 8) & 0xFFu)

#define BNQ_COMMIT_GO (1u << 0)
#define BNQ_COMMIT_RESTART (1u << 1)

#define BNQ_STATUS_BUSY (1u << 0)
#define BNQ_STATUS_PENDING (1u << 1)
#define BNQ_STATUS_EPOCH (1u << 2)
#define BNQ_STATUS_MLP_LOADED (1u << 3)
#define BNQ_STATUS_ACTIVE_BANK (1u << 4)
#define BNQ_STATUS_DD (1u << 5)
#define BNQ_STATUS_DP_RESET (1u << 6)
#define BNQ_STATUS_RESET 0u

#define BNQ_ERR_OVERRUN (1u << 0)
#define BNQ_ERR_LATE (1u << 1)
#define BNQ_ERR_CMT_RANGE (1u << 2)
#define BNQ_ERR_CMT_BUDGET (1u << 3)
#define BNQ_ERR_CMT_BUSY (1u << 4)
#define BNQ_ERR_SAT (1u << 5)
#define BNQ_ERR_SLIP (1u << 6)
#define BNQ_ERR_SING (1u << 7)
#define BNQ_ERR_SHORT (1u << 8)
#define BNQ_ERR_APB (1u << 9)
#define BNQ_ERR_ALL 0x3FFu
#define BNQ_ERR_RESET 0u
#define BNQ_IRQ_EN_RESET 0u /* IRQ_EN takes the ERR bits */

/* shadow settings */
#define BNQ_REG_MODE 0x0020u
#define BNQ_MODE_RATE(v) ((v) & 0x3u)
#define BNQ_MODE_FMT(v) (((v) & 0x3u) << 4)
#define BNQ_RATE_4 0u
#define BNQ_RATE_2 1u
#define BNQ_RATE_1 2u
#define BNQ_FMT_QPSK 0u
#define BNQ_FMT_QAM16 1u
#define BNQ_FMT_QAM64 2u
#define BNQ_MODE_RESET (BNQ_MODE_RATE(BNQ_RATE_4) | BNQ_MODE_FMT(BNQ_FMT_QPSK))

#define BNQ_REG_AGC 0x0024u
#define BNQ_AGC_EN (1u << 0)
#define BNQ_AGC_SHIFT(v) (((v) & 0xFu) << 4)
#define BNQ_AGC_INIT(v) (((v) & 0xFFFFu) << 16)
#define BNQ_AGC_RESET (BNQ_AGC_EN | BNQ_AGC_SHIFT(8) | BNQ_AGC_INIT(256))
#define BNQ_REG_AGC_TARGET 0x0028u
#define BNQ_AGC_TARGET(v) ((v) & 0xFFFFu)
#define BNQ_AGC_TARGET_RESET BNQ_AGC_TARGET(32768)

#define BNQ_REG_EQ 0x002Cu
#define BNQ_EQ_NTAPS(v) ((v) & 0xFu)
#define BNQ_EQ_ADAPT_EN (1u << 4)
#define BNQ_EQ_ADAPT_BLK(v) (((v) & 0x7u) << 8)
#define BNQ_EQ_CMA_BLOCKS(v) (((v) & 0xFu) << 12)
#define BNQ_EQ_MU_CMA(v) (((v) & 0x1Fu) << 16)
#define BNQ_EQ_MU_DD(v) (((v) & 0x1Fu) << 24)
#define BNQ_EQ_RESET (BNQ_EQ_NTAPS(15) | BNQ_EQ_MU_CMA(20) | BNQ_EQ_MU_DD(20))

#define BNQ_REG_CMA_R 0x0030u
#define BNQ_CMA_R(v) ((v) & 0xFFFFFFu)
#define BNQ_CMA_R_RESET BNQ_CMA_R(32768)

#define BNQ_REG_DD 0x0034u
#define BNQ_DD_EN (1u << 0)
#define BNQ_DD_HOLD(v) (((v) & 0xFu) << 4)
#define BNQ_DD_THR(v) (((v) & 0xFFFFu) << 16)
#define BNQ_DD_RESET 0u

#define BNQ_REG_SING 0x0038u
#define BNQ_SING_EN (1u << 0)
#define BNQ_SING_THR(v) (((v) & 0xFu) << 4)
#define BNQ_SING_RESET BNQ_SING_THR(14)

#define BNQ_REG_CPR 0x003Cu
#define BNQ_CPR_BPS_P(v) ((v) & 0x3u)
#define BNQ_CPR_BPS_N(v) (((v) & 0x7u) << 4) /* window of 8 (v + 1) symbols */
#define BNQ_CPR_DEC_SHIFT(v) (((v) & 0xFu) << 8)
#define BNQ_CPR_FD_EN (1u << 12)
#define BNQ_CPR_FD_BLK(v) (((v) & 0x7u) << 16)
#define BNQ_CPR_FD_KI(v) (((v) & 0x1Fu) << 20)
#define BNQ_CPR_FD_KP(v) (((v) & 0x1Fu) << 25)
#define BNQ_BPS_P16 0u
#define BNQ_BPS_P32 1u
#define BNQ_BPS_P64 2u
#define BNQ_CPR_RESET \
  (BNQ_CPR_BPS_P(BNQ_BPS_P32) | BNQ_CPR_BPS_N(3) | BNQ_CPR_DEC_SHIFT(7) | BNQ_CPR_FD_KI(16) | BNQ_CPR_FD_KP(31))

#define BNQ_REG_SLIP 0x0040u
#define BNQ_SLIP_THR(v) ((v) & 0xFFFFu)
#define BNQ_SLIP_RESET BNQ_SLIP_THR(0x1C00)

#define BNQ_REG_NCO_F0 0x0044u
#define BNQ_NCO_F0(v) ((unsigned)(v) & 0xFFFFFFu) /* signed */
#define BNQ_NCO_F0_RESET 0u

#define BNQ_REG_OUTP 0x0048u
#define BNQ_OUTP_SHIFT(v) ((v) & 0x3u)
#define BNQ_OUTP_MLP_EN (1u << 8)
#define BNQ_OUTP_MLP_BANK(b) (((b) & 0x1u) << 9)
#define BNQ_OUTP_RESET BNQ_OUTP_SHIFT(2)

/* bank shapes, bank b */
#define BNQ_REG_SHAPE0(b) (0x0080u + 0x10u * (b))
#define BNQ_REG_SHAPE1(b) (0x0084u + 0x10u * (b))
#define BNQ_SHAPE0_WIN(v) ((v) & 0xFu)
#define BNQ_SHAPE0_NL(v) (((v) & 0x3u) << 4)
#define BNQ_SHAPE0_H1(v) (((v) & 0x3Fu) << 8)
#define BNQ_SHAPE0_H2(v) (((v) & 0x3Fu) << 16)
#define BNQ_SHAPE0_H3(v) (((v) & 0x3Fu) << 24)
#define BNQ_SHAPE1_SH1(v) ((v) & 0x1Fu)
#define BNQ_SHAPE1_SH2(v) (((v) & 0x1Fu) << 5)
#define BNQ_SHAPE1_SH3(v) (((v) & 0x1Fu) << 10)
#define BNQ_SHAPE1_SHO(v) (((v) & 0x1Fu) << 15)
#define BNQ_SHAPE1_ACT(v) (((v) & 0x7u) << 20)
#define BNQ_SHAPE1_INSH(v) (((v) & 0xFu) << 24)
#define BNQ_SHAPE_RESET 0u

/* counters */
#define BNQ_REG_CNT_OVERRUN 0x0100u
#define BNQ_REG_CNT_LATE 0x0104u
#define BNQ_REG_CNT_SLIP_X 0x0108u
#define BNQ_REG_CNT_SLIP_Y 0x010Cu
#define BNQ_REG_CNT_SING 0x0110u
#define BNQ_REG_CNT_SHORT 0x0114u
#define BNQ_REG_CNT_BEATS_IN 0x0118u
#define BNQ_REG_CNT_BEATS_OUT 0x011Cu
#define BNQ_REG_CNT_SAT(i) (0x0120u + 4u * (i))
#define BNQ_SP_AGC 0
#define BNQ_SP_MIMO 1
#define BNQ_SP_NCO 2
#define BNQ_SP_CPR 3
#define BNQ_SP_ERR 4
#define BNQ_SP_LOOP 5
#define BNQ_SP_MLP_IN 6
#define BNQ_SP_MLP_HID 7
#define BNQ_SP_MLP_OUT 8
#define BNQ_SP_OUT 9
#define BNQ_SP_N 10
#define BNQ_CNT_RESET 0u

/* monitor */
#define BNQ_REG_MON_CTRL 0x0180u
#define BNQ_MON_BLK(v) ((v) & 0x7u) /* block of 2^(10 + v) symbols */
#define BNQ_REG_MON_STATUS 0x0184u
#define BNQ_MON_SEQ(r) ((r) & 0xFFFFu)
#define BNQ_MON_VALID (1u << 16)
#define BNQ_MON_SNAP_DONE (1u << 17)
#define BNQ_MON_SNAP_WAIT (1u << 18)
#define BNQ_REG_MON_X 0x0188u
#define BNQ_REG_MON_Y 0x018Cu
#define BNQ_MON_SNR(r) ((int)(((r) & 0xFFFFu) ^ 0x8000u) - 0x8000) /* signed, 1/256 dB */
#define BNQ_MON_EVM(r) (((r) >> 16) & 0xFFFFu) /* 1/65536 */
#define BNQ_REG_SNAP_U 0x0190u
#define BNQ_SNAP_U_X(r) ((r) & 0xFFFFu)
#define BNQ_SNAP_U_Y(r) (((r) >> 16) & 0xFFFFu)
#define BNQ_REG_SNAP_THETA 0x0194u
#define BNQ_SNAP_THETA(r) ((r) & 0xFFFFFFu)
#define BNQ_REG_SNAP_FREQ 0x0198u
#define BNQ_SNAP_FREQ(r) ((int)(((r) & 0xFFFFFFu) ^ 0x800000u) - 0x800000) /* signed */
#define BNQ_MON_RESET 0u /* every monitor and snapshot register */

/* taps: filter f, tap k */
#define BNQ_FILTER_XX 0u
#define BNQ_FILTER_XY 1u
#define BNQ_FILTER_YX 2u
#define BNQ_FILTER_YY 3u
#define BNQ_TAPS 15
#define BNQ_REG_TAP(f, k) (0x0400u + 4u * (16u * (f) + (k)))
#define BNQ_REG_TAP_SNAP(f, k) (0x0600u + 4u * (16u * (f) + (k)))
#define BNQ_TAP_VALUE(i, q) (((unsigned)(i) & 0xFFFu) | (((unsigned)(q) & 0xFFFu) << 16))
#define BNQ_TAP_RESET(f, k) \
  ((k) == 7 && ((f) == BNQ_FILTER_XX || (f) == BNQ_FILTER_YY) ? BNQ_TAP_VALUE(1024, 0) : 0u)

/* weight banks: bank b, 256-bit word w, 32-bit lane i */
#define BNQ_REG_BANK(b, w, i) (0x1000u + 0x800u * (b) + 32u * (w) + 4u * (i))
#define BNQ_BANK_WORDS 64
#define BNQ_BANK_LANES 8
#define BNQ_BIAS_BASE 48

/* test-chip build, AXI addresses */
#define BNQ_TC_PLAY 0x00000u /* beat n at 32 n */
#define BNQ_TC_CAPT 0x10000u /* word k at 32 k */
#define BNQ_TC_BEATS 2048u
#define BNQ_TC_REGS 0x20000u
#define BNQ_TC_RESET 0u /* every test-chip register */
#define BNQ_TC_REG_CTRL 0x20000u
#define BNQ_TC_CTRL_RUN (1u << 0)
#define BNQ_TC_CTRL_CAPTURE (1u << 1)
#define BNQ_TC_CTRL_COMPARE (1u << 2)
#define BNQ_TC_CTRL_LOOPS(v) (((v) & 0xFFu) << 8)
#define BNQ_TC_REG_LEN 0x20004u
#define BNQ_TC_LEN(v) ((v) & 0xFFFu)
#define BNQ_TC_REG_SKIP 0x20008u
#define BNQ_TC_SKIP(v) ((v) & 0xFFFFu)
#define BNQ_TC_REG_STATUS 0x2000Cu
#define BNQ_TC_STATUS_RUNNING (1u << 0)
#define BNQ_TC_STATUS_DONE (1u << 1)
#define BNQ_TC_STATUS_ABORTED (1u << 2)
#define BNQ_TC_STATUS_REFUSED (1u << 3)
#define BNQ_TC_STATUS_FULL (1u << 4)
#define BNQ_TC_STATUS_RATE_CHANGE (1u << 5)
#define BNQ_TC_STATUS_ROT_X(r) (((r) >> 8) & 0x3u)
#define BNQ_TC_STATUS_ROT_Y(r) (((r) >> 10) & 0x3u)
#define BNQ_TC_STATUS_SWAP (1u << 12)
#define BNQ_TC_REG_ERR_X 0x20010u
#define BNQ_TC_REG_ERR_Y 0x20014u
#define BNQ_TC_REG_COUNT 0x20018u
#define BNQ_TC_REG_CAPT 0x2001Cu
#define BNQ_TC_REG_SLICE 0x20020u
#define BNQ_TC_SLICE_SHIFT(v) ((v) & 0xFu)
#define BNQ_TC_SLICE_FMT(v) (((v) & 0x3u) << 4)

#endif

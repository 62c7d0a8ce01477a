// Bryozoan-NNEQ register offsets and fields, kept in step with sw/bnq_regs.h.

localparam BNQ_APB_ADDR_W = 16;
localparam [31:0] BNQ_ID_VALUE = 32'h424E_5101;
localparam [7:0] BNQ_VERSION_MAJOR = 8'd1;
localparam [7:0] BNQ_VERSION_MINOR = 8'd0;

// CONTROL AND STATUS
localparam [15:0] BNQ_REG_ID = 16'h0000;
localparam [15:0] BNQ_REG_CTRL = 16'h0004;
localparam [15:0] BNQ_REG_COMMIT = 16'h0008;
localparam [15:0] BNQ_REG_STATUS = 16'h000C;
localparam [15:0] BNQ_REG_ERR = 16'h0010;
localparam [15:0] BNQ_REG_IRQ_EN = 16'h0014;
localparam [15:0] BNQ_REG_LATENCY = 16'h0018;
localparam [15:0] BNQ_REG_VERSION = 16'h001C;

localparam BNQ_CTRL_ENABLE = 0;
localparam BNQ_CTRL_DP_RESET = 1;
localparam BNQ_CTRL_CNT_CLEAR = 2;
localparam BNQ_CTRL_SNAP = 3;

localparam BNQ_COMMIT_GO = 0;
localparam BNQ_COMMIT_RESTART = 1;

localparam BNQ_STATUS_BUSY = 0;
localparam BNQ_STATUS_PENDING = 1;
localparam BNQ_STATUS_EPOCH = 2;
localparam BNQ_STATUS_MLP_LOADED = 3;
localparam BNQ_STATUS_ACTIVE_BANK = 4;
localparam BNQ_STATUS_DD = 5;
localparam BNQ_STATUS_DP_RESET = 6;

localparam BNQ_ERR_OVERRUN = 0;
localparam BNQ_ERR_LATE = 1;
localparam BNQ_ERR_CMT_RANGE = 2;
localparam BNQ_ERR_CMT_BUDGET = 3;
localparam BNQ_ERR_CMT_BUSY = 4;
localparam BNQ_ERR_SAT = 5;
localparam BNQ_ERR_SLIP = 6;
localparam BNQ_ERR_SING = 7;
localparam BNQ_ERR_SHORT = 8;
localparam BNQ_ERR_APB = 9;
localparam BNQ_ERR_BITS = 10;

// SHADOW SETTINGS
localparam [15:0] BNQ_REG_MODE = 16'h0020;
localparam [15:0] BNQ_REG_AGC = 16'h0024;
localparam [15:0] BNQ_REG_AGC_TARGET = 16'h0028;
localparam [15:0] BNQ_REG_EQ = 16'h002C;
localparam [15:0] BNQ_REG_CMA_R = 16'h0030;
localparam [15:0] BNQ_REG_DD = 16'h0034;
localparam [15:0] BNQ_REG_SING = 16'h0038;
localparam [15:0] BNQ_REG_CPR = 16'h003C;
localparam [15:0] BNQ_REG_SLIP = 16'h0040;
localparam [15:0] BNQ_REG_NCO_F0 = 16'h0044;
localparam [15:0] BNQ_REG_OUTP = 16'h0048;

// BANK SHAPES, bank b at offset 0x10 * b
localparam [15:0] BNQ_REG_SHAPE0 = 16'h0080;
localparam [15:0] BNQ_REG_SHAPE1 = 16'h0084;
localparam [15:0] BNQ_REG_SHAPE_STRIDE = 16'h0010;

// COUNTERS
localparam [15:0] BNQ_REG_CNT_OVERRUN = 16'h0100;
localparam [15:0] BNQ_REG_CNT_LATE = 16'h0104;
localparam [15:0] BNQ_REG_CNT_SLIP_X = 16'h0108;
localparam [15:0] BNQ_REG_CNT_SLIP_Y = 16'h010C;
localparam [15:0] BNQ_REG_CNT_SING = 16'h0110;
localparam [15:0] BNQ_REG_CNT_SHORT = 16'h0114;
localparam [15:0] BNQ_REG_CNT_BEATS_IN = 16'h0118;
localparam [15:0] BNQ_REG_CNT_BEATS_OUT = 16'h011C;
localparam [15:0] BNQ_REG_CNT_SAT = 16'h0120;  // ten counters, BNQ_SP_ order

// MONITOR
localparam [15:0] BNQ_REG_MON_CTRL = 16'h0180;
localparam [15:0] BNQ_REG_MON_STATUS = 16'h0184;
localparam [15:0] BNQ_REG_MON_X = 16'h0188;
localparam [15:0] BNQ_REG_MON_Y = 16'h018C;
localparam [15:0] BNQ_REG_SNAP_U = 16'h0190;
localparam [15:0] BNQ_REG_SNAP_THETA = 16'h0194;
localparam [15:0] BNQ_REG_SNAP_FREQ = 16'h0198;

localparam BNQ_MON_BLK_W = 3;
localparam BNQ_MON_STATUS_VALID = 16;
localparam BNQ_MON_STATUS_SNAP_DONE = 17;
localparam BNQ_MON_STATUS_SNAP_WAIT = 18;

// TAPS AND BANKS
localparam [15:0] BNQ_REG_TAPS = 16'h0400;  // shadow taps, filter f tap k at 4 * (16 f + k)
localparam [15:0] BNQ_REG_TAP_SNAP = 16'h0600;  // live tap snapshot, same layout
localparam [15:0] BNQ_REG_BANK0 = 16'h1000;
localparam [15:0] BNQ_REG_BANK1 = 16'h1800;

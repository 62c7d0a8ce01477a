// Bryozoan-NNEQ shared widths, slot tags, settings layout and constants.
// Included inside every bnq_ module body.

// RATE MODES
localparam BNQ_RATE_W = 2;
localparam [1:0] BNQ_RATE_4 = 2'd0;  // 4 symbols per clock, 1.6 GBd
localparam [1:0] BNQ_RATE_2 = 2'd1;  // 2 symbols per clock, 0.8 GBd
localparam [1:0] BNQ_RATE_1 = 2'd2;  // 1 symbol per clock, 0.4 GBd

// FORMATS
localparam BNQ_FMT_W = 2;
localparam [1:0] BNQ_FMT_QPSK = 2'd0;
localparam [1:0] BNQ_FMT_QAM16 = 2'd1;
localparam [1:0] BNQ_FMT_QAM64 = 2'd2;

// LANES AND SAMPLE WIDTHS
localparam BNQ_LANES = 4;  // symbol lanes in a slot
localparam BNQ_SAMPLES = 8;  // samples per polarization in a beat
localparam BNQ_POLS = 2;
localparam BNQ_FILTERS = BNQ_POLS * BNQ_POLS;  // butterfly filters XX, XY, YX, YY
localparam BNQ_IN_W = 8;  // input I or Q
localparam BNQ_AGC_W = 10;  // AGC output I or Q
localparam BNQ_TAP_W = 12;  // MIMO tap I or Q, unity 1024
localparam BNQ_TAP_FRAC = 10;
localparam BNQ_NTAPS = 15;
localparam BNQ_TAP_CENTER = 7;
localparam BNQ_MIMO_W = 12;  // MIMO output I or Q
localparam BNQ_SYM_W = 12;  // NCO and carrier-recovery output I or Q
localparam BNQ_OUT_W = 10;  // output I or Q
localparam BNQ_TRIG_W = 12;  // sine table values, amplitude 2047
localparam BNQ_TRIG_IDX_W = 10;
localparam BNQ_TRIG_SHIFT = 11;
localparam BNQ_PHASE_W = 16;  // BPS and unwrap phase, 2 pi = 2^16
localparam BNQ_NCO_W = 24;  // NCO phase and frequency, 2 pi = 2^24
localparam BNQ_ERR_W = 16;  // adaptation error I or Q
localparam BNQ_TACC_W = 28;  // tap accumulator, tap = acc >>> 16
localparam BNQ_TACC_FRAC = 16;
localparam BNQ_GAIN_W = 16;  // AGC gain, unsigned Q8.8
localparam BNQ_DIST_W = 10;  // BPS metric of one test point
localparam BNQ_INT8_W = 8;
localparam BNQ_MLP_ACC_W = 32;
localparam BNQ_BIAS_W = 24;
localparam BNQ_CORR_W = 12;  // MLP correction I or Q

// BUS WIDTHS
localparam BNQ_S_TDATA_W = 256;
localparam BNQ_M_TDATA_W = 160;
localparam BNQ_M_TUSER_W = 4;
localparam BNQ_IN_DATA_W = BNQ_SAMPLES * BNQ_POLS * 2 * BNQ_AGC_W;  // 320
localparam BNQ_SYM_DATA_W = BNQ_LANES * BNQ_POLS * 2 * BNQ_SYM_W;  // 192
localparam BNQ_TAPS_W = 4 * BNQ_NTAPS * 2 * BNQ_TAP_W;  // 1440
localparam BNQ_REGR_W = BNQ_NTAPS * BNQ_POLS * 2 * BNQ_AGC_W;  // 600
localparam BNQ_FB_W = BNQ_POLS * 2 * BNQ_SYM_W;  // 48
localparam BNQ_SAT_CNT_W = 6;  // clipped values a unit reports in one cycle
localparam BNQ_LOOP_CNT_W = 7;  // tap clamps of one block end, up to 120
localparam BNQ_HID_CNT_W = 9;  // hidden-layer clips of one cycle
localparam BNQ_MLP_OUT_CNT_W = 8;  // output-layer clips of one cycle

// SLOT TAG
localparam BNQ_TAG_W = 9;
localparam BNQ_TAG_PAD = 0;  // drain slot after tlast, no data, no output
localparam BNQ_TAG_EPOCH = 1;  // epoch parity, selects the settings set
localparam BNQ_TAG_SEG = 2;  // segment parity, windows never mix segments
localparam BNQ_TAG_SOF = 3;  // first slot of a frame-start beat
localparam BNQ_TAG_BEAT = 4;  // first slot of an input beat
localparam BNQ_TAG_LAST = 5;  // last slot of a tlast beat
localparam BNQ_TAG_ESTART = 6;  // first data slot of a new epoch
localparam BNQ_TAG_SSTART = 7;  // first data slot of a new stream
localparam BNQ_TAG_SNAP = 8;  // first slot of the beat that takes the snapshot

// SETTINGS SET (one per epoch parity, captured at commit acceptance)
localparam BNQ_CFG_RATE = 0;  // 2
localparam BNQ_CFG_FMT = 2;  // 2
localparam BNQ_CFG_AGC_EN = 4;  // 1
localparam BNQ_CFG_AGC_SHIFT = 5;  // 4
localparam BNQ_CFG_AGC_INIT = 9;  // 16
localparam BNQ_CFG_AGC_TARGET = 25;  // 16
localparam BNQ_CFG_NTAPS = 41;  // 4
localparam BNQ_CFG_ADAPT_EN = 45;  // 1
localparam BNQ_CFG_ADAPT_BLK = 46;  // 3, block = 2^(value + 5) slots
localparam BNQ_CFG_MU_CMA = 49;  // 5
localparam BNQ_CFG_MU_DD = 54;  // 5
localparam BNQ_CFG_DD_EN = 59;  // 1
localparam BNQ_CFG_DD_HOLD = 60;  // 4
localparam BNQ_CFG_DD_THR = 64;  // 16
localparam BNQ_CFG_CMA_R = 80;  // 24
localparam BNQ_CFG_SING_EN = 104;  // 1
localparam BNQ_CFG_SING_THR = 105;  // 4
localparam BNQ_CFG_BPS_P = 109;  // 2
localparam BNQ_CFG_BPS_N = 111;  // 3, window of 8 (value + 1) symbols
localparam BNQ_CFG_DEC_SHIFT = 114;  // 4
localparam BNQ_CFG_FD_EN = 118;  // 1
localparam BNQ_CFG_FD_BLK = 119;  // 3, block = 2^(value + 5) slots
localparam BNQ_CFG_FD_KI = 122;  // 5
localparam BNQ_CFG_FD_KP = 127;  // 5
localparam BNQ_CFG_SLIP_THR = 132;  // 16
localparam BNQ_CFG_NCO_F0 = 148;  // 24
localparam BNQ_CFG_OUT_SHIFT = 172;  // 2
localparam BNQ_CFG_MLP_EN = 174;  // 1
localparam BNQ_CFG_MLP_BANK = 175;  // 1
localparam BNQ_CFG_RESTART = 176;  // 1
localparam BNQ_CFG_CMA_BLOCKS = 177;  // 4
localparam BNQ_CFG_W = 181;

// MLP SHAPE DESCRIPTOR (one per bank, from SHAPE0 to SHAPE2)
localparam BNQ_SHP_WIN = 0;  // 4, window W
localparam BNQ_SHP_NL = 4;  // 2, hidden layers
localparam BNQ_SHP_H1 = 6;  // 6
localparam BNQ_SHP_H2 = 12;  // 6
localparam BNQ_SHP_H3 = 18;  // 6
localparam BNQ_SHP_SH1 = 24;  // 5
localparam BNQ_SHP_SH2 = 29;  // 5
localparam BNQ_SHP_SH3 = 34;  // 5
localparam BNQ_SHP_SHO = 39;  // 5
localparam BNQ_SHP_ACT = 44;  // 3, bit l: hard-tanh for hidden layer l+1
localparam BNQ_SHP_INSH = 47;  // 4
localparam BNQ_SHP_W = 51;

// MLP ARRAY AND BANKS
localparam BNQ_TILES = 96;
localparam BNQ_TILE_IN = 4;
localparam BNQ_TILE_OUT = 4;
localparam BNQ_BANK_WORDS = 64;
localparam BNQ_BANK_WORD_W = 256;
localparam BNQ_BANK_ADDR_W = 6;
localparam BNQ_BIAS_BASE = 48;  // first bias word of a bank
localparam BNQ_HTANH_MAX = 64;  // hard-tanh limit, 1.0 in activation units

// FIXED TIMING, IN CYCLES OR DATA SLOTS
localparam BNQ_LATENCY = 128;  // input beat to output beat, cycles
localparam BNQ_TIME_W = 16;  // arrival stamp
localparam BNQ_KWIN = 128;  // data slots without correction after a reload
localparam BNQ_PADS = 40;  // drain slots after a tlast beat
localparam BNQ_MIN_STREAM = 16;  // beats in a segment before tlast or a landing
localparam BNQ_DP_DRAIN = 256;  // cycles from the DP_RESET write to the datapath reset
localparam BNQ_AGC_BLOCK = 64;  // samples per polarization in an AGC block

// SATURATION POINTS (bnq_mon counter order)
localparam BNQ_SP_AGC = 0;
localparam BNQ_SP_MIMO = 1;
localparam BNQ_SP_NCO = 2;
localparam BNQ_SP_CPR = 3;
localparam BNQ_SP_ERR = 4;
localparam BNQ_SP_LOOP = 5;
localparam BNQ_SP_MLP_IN = 6;
localparam BNQ_SP_MLP_HID = 7;
localparam BNQ_SP_MLP_OUT = 8;
localparam BNQ_SP_OUT = 9;
localparam BNQ_SP_N = 10;

// Control, shadow registers, settings sets and error registers of the register file.
module bnq_csr_regs (
    clk,
    rst_n,
    pwdata,
    csr_apb_word,
    csr_local_we,
    csr_tap_we,
    csr_apb_error,
    csr_local_rdata,
    csr_tap_rdata,
    csr_shape0,
    csr_shape1,
    csr_cfg0,
    csr_cfg1,
    csr_taps0,
    csr_taps1,
    csr_accept,
    csr_ctrl_enable_q,
    csr_ctrl_dp_reset_q,
    csr_ctrl_dp_reset_next,
    csr_input_open_next,
    csr_dp_rst_n_q,
    csr_cnt_clear_q,
    csr_snap_q,
    csr_err_q,
    csr_irq_en_q,
    csr_busy,
    csr_pending,
    csr_epoch,
    csr_dp_status,
    csr_commit_go,
    csr_check_range_bad,
    csr_check_budget_bad,
    in_overrun,
    in_short,
    out_late,
    mon_slip_evt,
    adapt_sing,
    adapt_dd,
    mon_sat_evt,
    mlp_loaded,
    mlp_bank
);

  `include "bnq_defs.vh"
  `include "bnq_regs.vh"

  localparam WORD_W = BNQ_APB_ADDR_W - 2;

  input wire clk;
  input wire rst_n;

  // WRITES AND READS
  input wire [31:0] pwdata;
  input wire [WORD_W-1:0] csr_apb_word;
  input wire csr_local_we;
  input wire csr_tap_we;
  input wire csr_apb_error;
  output reg [31:0] csr_local_rdata;
  output wire [31:0] csr_tap_rdata;

  // SHAPES
  output wire [BNQ_SHP_W-1:0] csr_shape0;
  output wire [BNQ_SHP_W-1:0] csr_shape1;

  // SETTINGS SETS
  output reg [BNQ_CFG_W-1:0] csr_cfg0;
  output reg [BNQ_CFG_W-1:0] csr_cfg1;
  output reg [BNQ_TAPS_W-1:0] csr_taps0;
  output reg [BNQ_TAPS_W-1:0] csr_taps1;
  input wire csr_accept;

  // CONTROL
  output reg csr_ctrl_enable_q;
  output reg csr_ctrl_dp_reset_q;
  output wire csr_ctrl_dp_reset_next;
  output wire csr_input_open_next;  // ENABLE set and DP_RESET clear in the next cycle
  output reg csr_dp_rst_n_q;
  output reg csr_cnt_clear_q;
  output reg csr_snap_q;
  output reg [BNQ_ERR_BITS-1:0] csr_err_q;
  output reg [BNQ_ERR_BITS-1:0] csr_irq_en_q;

  // EPOCH STATE AND EVENTS
  input wire csr_busy;
  input wire csr_pending;
  input wire csr_epoch;
  input wire csr_dp_status;
  input wire csr_commit_go;
  output wire csr_check_range_bad;
  output wire csr_check_budget_bad;
  input wire in_overrun;
  input wire in_short;
  input wire out_late;
  input wire mon_slip_evt;
  input wire adapt_sing;
  input wire adapt_dd;
  input wire mon_sat_evt;
  input wire mlp_loaded;
  input wire mlp_bank;

  // SHADOW SETTINGS
  reg [31:0] csr_mode_q;
  reg [31:0] csr_eq_q;
  reg [31:0] csr_dd_q;
  reg [31:0] csr_cpr_q;
  reg [31:0] csr_outp_q;
  reg [31:0] csr_agc_q;
  reg [31:0] csr_agc_target_q;
  reg [31:0] csr_cma_r_q;
  reg [31:0] csr_sing_q;
  reg [31:0] csr_slip_q;
  reg [31:0] csr_nco_f0_q;

  // FIELD MASKS AND RESET VALUES
  localparam [31:0] MASK_MODE = 32'h0000_0033;
  localparam [31:0] MASK_AGC = 32'hFFFF_00F1;
  localparam [31:0] MASK_AGC_TARGET = 32'h0000_FFFF;
  localparam [31:0] MASK_EQ = 32'h1F1F_F71F;
  localparam [31:0] MASK_CMA_R = 32'h00FF_FFFF;
  localparam [31:0] MASK_DD = 32'hFFFF_00F1;
  localparam [31:0] MASK_SING = 32'h0000_00F1;
  localparam [31:0] MASK_CPR = 32'h3FF7_1F73;
  localparam [31:0] MASK_SLIP = 32'h0000_FFFF;
  localparam [31:0] MASK_NCO_F0 = 32'h00FF_FFFF;
  localparam [31:0] MASK_OUTP = 32'h0000_0303;
  localparam [31:0] MASK_SHAPE0 = 32'h3F3F_3F3F;
  localparam [31:0] MASK_SHAPE1 = 32'h0F7F_FFFF;

  localparam [31:0] RESET_MODE = 32'h0000_0000;
  localparam [31:0] RESET_AGC = 32'h0100_0081;  // EN 1, SHIFT 8, INIT 256
  localparam [31:0] RESET_AGC_TARGET = 32'h0000_8000;
  localparam [31:0] RESET_EQ = 32'h1414_000F;  // NTAPS 15, MU_CMA 20, MU_DD 20
  localparam [31:0] RESET_CMA_R = 32'h0000_8000;
  localparam [31:0] RESET_DD = 32'h0000_0000;
  localparam [31:0] RESET_SING = 32'h0000_00E0;  // THR 14
  localparam [31:0] RESET_CPR = 32'h3F00_0731;  // P 1, N 3, DEC 7, KI 16, KP 31
  localparam [31:0] RESET_SLIP = 32'h0000_1C00;
  localparam [31:0] RESET_NCO_F0 = 32'h0000_0000;
  localparam [31:0] RESET_OUTP = 32'h0000_0002;  // SHIFT 2

  localparam TAP_REG_W = 2 * BNQ_TAP_W;
  localparam [BNQ_TAPS_W-1:0] TAP_UNITY = 1024;
  localparam [BNQ_TAPS_W-1:0] RESET_TAPS =  // unity center tap I of XX and YY
      (TAP_UNITY << (2 * BNQ_TAP_CENTER * BNQ_TAP_W)) |
      (TAP_UNITY << (2 * (3 * BNQ_NTAPS + BNQ_TAP_CENTER) * BNQ_TAP_W));
  localparam [WORD_W-1:0] WORD_SHAPE0_B0 = BNQ_REG_SHAPE0[15:2];
  localparam [WORD_W-1:0] WORD_SHAPE1_B0 = BNQ_REG_SHAPE1[15:2];
  localparam [WORD_W-1:0] WORD_SHAPE0_B1 = WORD_SHAPE0_B0 + BNQ_REG_SHAPE_STRIDE[15:2];
  localparam [WORD_W-1:0] WORD_SHAPE1_B1 = WORD_SHAPE1_B0 + BNQ_REG_SHAPE_STRIDE[15:2];

  // SETTINGS SET PACKING
  function [BNQ_CFG_W-1:0] cfg_pack;
    input [31:0] mode;
    input [31:0] agc;
    input [31:0] agc_target;
    input [31:0] eq;
    input [31:0] cma_r;
    input [31:0] dd;
    input [31:0] sing;
    input [31:0] cpr;
    input [31:0] slip;
    input [31:0] nco_f0;
    input [31:0] outp;
    input restart;
    begin
      cfg_pack = {BNQ_CFG_W{1'b0}};
      cfg_pack[BNQ_CFG_RATE+:2] = mode[1:0];
      cfg_pack[BNQ_CFG_FMT+:2] = mode[5:4];
      cfg_pack[BNQ_CFG_AGC_EN] = agc[0];
      cfg_pack[BNQ_CFG_AGC_SHIFT+:4] = agc[7:4];
      cfg_pack[BNQ_CFG_AGC_INIT+:16] = agc[31:16];
      cfg_pack[BNQ_CFG_AGC_TARGET+:16] = agc_target[15:0];
      cfg_pack[BNQ_CFG_NTAPS+:4] = eq[3:0];
      cfg_pack[BNQ_CFG_ADAPT_EN] = eq[4];
      cfg_pack[BNQ_CFG_ADAPT_BLK+:3] = eq[10:8];
      cfg_pack[BNQ_CFG_CMA_BLOCKS+:4] = eq[15:12];
      cfg_pack[BNQ_CFG_MU_CMA+:5] = eq[20:16];
      cfg_pack[BNQ_CFG_MU_DD+:5] = eq[28:24];
      cfg_pack[BNQ_CFG_DD_EN] = dd[0];
      cfg_pack[BNQ_CFG_DD_HOLD+:4] = dd[7:4];
      cfg_pack[BNQ_CFG_DD_THR+:16] = dd[31:16];
      cfg_pack[BNQ_CFG_CMA_R+:24] = cma_r[23:0];
      cfg_pack[BNQ_CFG_SING_EN] = sing[0];
      cfg_pack[BNQ_CFG_SING_THR+:4] = sing[7:4];
      cfg_pack[BNQ_CFG_BPS_P+:2] = cpr[1:0];
      cfg_pack[BNQ_CFG_BPS_N+:3] = cpr[6:4];
      cfg_pack[BNQ_CFG_DEC_SHIFT+:4] = cpr[11:8];
      cfg_pack[BNQ_CFG_FD_EN] = cpr[12];
      cfg_pack[BNQ_CFG_FD_BLK+:3] = cpr[18:16];
      cfg_pack[BNQ_CFG_FD_KI+:5] = cpr[24:20];
      cfg_pack[BNQ_CFG_FD_KP+:5] = cpr[29:25];
      cfg_pack[BNQ_CFG_SLIP_THR+:16] = slip[15:0];
      cfg_pack[BNQ_CFG_NCO_F0+:24] = nco_f0[23:0];
      cfg_pack[BNQ_CFG_OUT_SHIFT+:2] = outp[1:0];
      cfg_pack[BNQ_CFG_MLP_EN] = outp[8];
      cfg_pack[BNQ_CFG_MLP_BANK] = outp[9];
      cfg_pack[BNQ_CFG_RESTART] = restart;
    end
  endfunction

  // SHAPE DESCRIPTOR PACKING
  function [BNQ_SHP_W-1:0] shape_pack;
    input [31:0] shape0;
    input [31:0] shape1;
    begin
      shape_pack = {BNQ_SHP_W{1'b0}};
      shape_pack[BNQ_SHP_WIN+:4] = shape0[3:0];
      shape_pack[BNQ_SHP_NL+:2] = shape0[5:4];
      shape_pack[BNQ_SHP_H1+:6] = shape0[13:8];
      shape_pack[BNQ_SHP_H2+:6] = shape0[21:16];
      shape_pack[BNQ_SHP_H3+:6] = shape0[29:24];
      shape_pack[BNQ_SHP_SH1+:5] = shape1[4:0];
      shape_pack[BNQ_SHP_SH2+:5] = shape1[9:5];
      shape_pack[BNQ_SHP_SH3+:5] = shape1[14:10];
      shape_pack[BNQ_SHP_SHO+:5] = shape1[19:15];
      shape_pack[BNQ_SHP_ACT+:3] = shape1[22:20];
      shape_pack[BNQ_SHP_INSH+:4] = shape1[27:24];
    end
  endfunction

  localparam [BNQ_CFG_W-1:0] RESET_CFG = cfg_pack(
      RESET_MODE,
      RESET_AGC,
      RESET_AGC_TARGET,
      RESET_EQ,
      RESET_CMA_R,
      RESET_DD,
      RESET_SING,
      RESET_CPR,
      RESET_SLIP,
      RESET_NCO_F0,
      RESET_OUTP,
      1'b0
  );

  wire csr_ctrl_we = csr_local_we && (csr_apb_word == BNQ_REG_CTRL[15:2]);
  wire csr_err_we = csr_local_we && (csr_apb_word == BNQ_REG_ERR[15:2]);

  // Shape registers of bank b sit at 0x80 + 0x10 b.
  wire csr_shape_access = csr_apb_word[WORD_W-1:5] == 'd1;
  wire csr_shape_bank = csr_apb_word[2];

  // READ MUX
  wire [63:0] csr_shape0_words;  // bank b at 32 b
  wire [63:0] csr_shape1_words;
  reg csr_snap_hold_q;  // SNAP as last written, for reads

  always @(*) begin
    case (csr_apb_word)
      BNQ_REG_ID[15:2]: csr_local_rdata = BNQ_ID_VALUE;
      BNQ_REG_CTRL[15:2]:
      csr_local_rdata = {28'd0, csr_snap_hold_q, 1'b0, csr_ctrl_dp_reset_q, csr_ctrl_enable_q};
      BNQ_REG_STATUS[15:2]:
      csr_local_rdata = {
        25'd0, csr_dp_status, adapt_dd, mlp_bank && mlp_loaded, mlp_loaded, csr_epoch, csr_pending, csr_busy
      };
      BNQ_REG_ERR[15:2]: csr_local_rdata = {{(32 - BNQ_ERR_BITS) {1'b0}}, csr_err_q};
      BNQ_REG_IRQ_EN[15:2]: csr_local_rdata = {{(32 - BNQ_ERR_BITS) {1'b0}}, csr_irq_en_q};
      BNQ_REG_LATENCY[15:2]: csr_local_rdata = BNQ_LATENCY;
      BNQ_REG_VERSION[15:2]: csr_local_rdata = {16'd0, BNQ_VERSION_MAJOR, BNQ_VERSION_MINOR};
      BNQ_REG_MODE[15:2]: csr_local_rdata = csr_mode_q;
      BNQ_REG_AGC[15:2]: csr_local_rdata = csr_agc_q;
      BNQ_REG_AGC_TARGET[15:2]: csr_local_rdata = csr_agc_target_q;
      BNQ_REG_EQ[15:2]: csr_local_rdata = csr_eq_q;
      BNQ_REG_CMA_R[15:2]: csr_local_rdata = csr_cma_r_q;
      BNQ_REG_DD[15:2]: csr_local_rdata = csr_dd_q;
      BNQ_REG_SING[15:2]: csr_local_rdata = csr_sing_q;
      BNQ_REG_CPR[15:2]: csr_local_rdata = csr_cpr_q;
      BNQ_REG_SLIP[15:2]: csr_local_rdata = csr_slip_q;
      BNQ_REG_NCO_F0[15:2]: csr_local_rdata = csr_nco_f0_q;
      BNQ_REG_OUTP[15:2]: csr_local_rdata = csr_outp_q;
      WORD_SHAPE0_B0: csr_local_rdata = csr_shape0_words[0+:32];
      WORD_SHAPE1_B0: csr_local_rdata = csr_shape1_words[0+:32];
      WORD_SHAPE0_B1: csr_local_rdata = csr_shape0_words[32+:32];
      WORD_SHAPE1_B1: csr_local_rdata = csr_shape1_words[32+:32];
      default: csr_local_rdata = 32'd0;
    endcase
  end

  // CONTROL
  assign csr_ctrl_dp_reset_next = csr_ctrl_we ? pwdata[BNQ_CTRL_DP_RESET] : csr_ctrl_dp_reset_q;
  assign csr_input_open_next = (csr_ctrl_we ? pwdata[BNQ_CTRL_ENABLE] : csr_ctrl_enable_q) &&
      !csr_ctrl_dp_reset_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ctrl_enable_q <= 1'b0;
      csr_ctrl_dp_reset_q <= 1'b0;
      csr_snap_hold_q <= 1'b0;
      csr_snap_q <= 1'b0;
      csr_cnt_clear_q <= 1'b0;
      csr_dp_rst_n_q <= 1'b0;
      csr_irq_en_q <= {BNQ_ERR_BITS{1'b0}};
    end else begin
      csr_cnt_clear_q <= csr_ctrl_we && pwdata[BNQ_CTRL_CNT_CLEAR];
      csr_snap_q <= csr_ctrl_we && pwdata[BNQ_CTRL_SNAP];
      csr_ctrl_dp_reset_q <= csr_ctrl_dp_reset_next;
      csr_dp_rst_n_q <= !csr_ctrl_dp_reset_next;
      if (csr_ctrl_we) begin
        csr_ctrl_enable_q <= pwdata[BNQ_CTRL_ENABLE];
        csr_snap_hold_q   <= pwdata[BNQ_CTRL_SNAP];
      end
      if (csr_local_we && (csr_apb_word == BNQ_REG_IRQ_EN[15:2])) begin
        csr_irq_en_q <= pwdata[BNQ_ERR_BITS-1:0];
      end
    end
  end

  // SHADOW SETTINGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_mode_q <= RESET_MODE;
      csr_agc_q <= RESET_AGC;
      csr_agc_target_q <= RESET_AGC_TARGET;
      csr_eq_q <= RESET_EQ;
      csr_cma_r_q <= RESET_CMA_R;
      csr_dd_q <= RESET_DD;
      csr_sing_q <= RESET_SING;
      csr_cpr_q <= RESET_CPR;
      csr_slip_q <= RESET_SLIP;
      csr_nco_f0_q <= RESET_NCO_F0;
      csr_outp_q <= RESET_OUTP;
    end else if (csr_local_we) begin
      case (csr_apb_word)
        BNQ_REG_MODE[15:2]: csr_mode_q <= pwdata & MASK_MODE;
        BNQ_REG_AGC[15:2]: csr_agc_q <= pwdata & MASK_AGC;
        BNQ_REG_AGC_TARGET[15:2]: csr_agc_target_q <= pwdata & MASK_AGC_TARGET;
        BNQ_REG_EQ[15:2]: csr_eq_q <= pwdata & MASK_EQ;
        BNQ_REG_CMA_R[15:2]: csr_cma_r_q <= pwdata & MASK_CMA_R;
        BNQ_REG_DD[15:2]: csr_dd_q <= pwdata & MASK_DD;
        BNQ_REG_SING[15:2]: csr_sing_q <= pwdata & MASK_SING;
        BNQ_REG_CPR[15:2]: csr_cpr_q <= pwdata & MASK_CPR;
        BNQ_REG_SLIP[15:2]: csr_slip_q <= pwdata & MASK_SLIP;
        BNQ_REG_NCO_F0[15:2]: csr_nco_f0_q <= pwdata & MASK_NCO_F0;
        BNQ_REG_OUTP[15:2]: csr_outp_q <= pwdata & MASK_OUTP;
        default: ;
      endcase
    end
  end

  // BANK SHAPES
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_shape
      localparam [0:0] BANK_ID = bank;
      wire shape_we = csr_local_we && csr_shape_access && (csr_shape_bank == BANK_ID);
      reg [31:0] shape0_q;
      reg [31:0] shape1_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shape0_q <= 32'd0;
          shape1_q <= 32'd0;
        end else if (shape_we && !csr_apb_word[0]) begin
          shape0_q <= pwdata & MASK_SHAPE0;
        end else if (shape_we) begin
          shape1_q <= pwdata & MASK_SHAPE1;
        end
      end

      assign csr_shape0_words[32*bank+:32] = shape0_q;
      assign csr_shape1_words[32*bank+:32] = shape1_q;
    end
  endgenerate

  assign csr_shape0 = shape_pack(csr_shape0_words[0+:32], csr_shape1_words[0+:32]);
  assign csr_shape1 = shape_pack(csr_shape0_words[32+:32], csr_shape1_words[32+:32]);

  // SHADOW TAPS
  wire [BNQ_TAPS_W-1:0] csr_tap_shadow;
  wire [64*32-1:0] csr_tap_words;
  genvar filter;
  genvar tap;
  generate
    for (filter = 0; filter < 4; filter = filter + 1) begin : g_filter
      for (tap = 0; tap < 16; tap = tap + 1) begin : g_tap
        if (tap < BNQ_NTAPS) begin : g_reg
          localparam [TAP_REG_W-1:0] TAP_RESET = RESET_TAPS[((15*filter+tap)*2)*BNQ_TAP_W+:TAP_REG_W];
          localparam [5:0] TAP_WORD = 16 * filter + tap;
          reg [TAP_REG_W-1:0] tap_q;  // Q above I

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              tap_q <= TAP_RESET;
            end else if (csr_tap_we && (csr_apb_word[5:0] == TAP_WORD)) begin
              tap_q <= {pwdata[16+:BNQ_TAP_W], pwdata[0+:BNQ_TAP_W]};
            end
          end

          assign csr_tap_shadow[((15*filter+tap)*2)*BNQ_TAP_W+:TAP_REG_W] = tap_q;
          assign csr_tap_words[(16*filter+tap)*32+:32] = {
            4'd0, tap_q[BNQ_TAP_W+:BNQ_TAP_W], 4'd0, tap_q[0+:BNQ_TAP_W]
          };
        end else begin : g_hole
          assign csr_tap_words[(16*filter+tap)*32+:32] = 32'd0;
        end
      end
    end
  endgenerate

  assign csr_tap_rdata = csr_tap_words[{csr_apb_word[5:0], 5'd0}+:32];

  // COMMIT CHECKS
  bnq_csr_check u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .check_rate      (csr_mode_q[1:0]),
      .check_fmt       (csr_mode_q[5:4]),
      .check_ntaps     (csr_eq_q[3:0]),
      .check_adapt_blk (csr_eq_q[10:8]),
      .check_dd_en     (csr_dd_q[0]),
      .check_bps_p     (csr_cpr_q[1:0]),
      .check_dec_shift (csr_cpr_q[11:8]),
      .check_fd_en     (csr_cpr_q[12]),
      .check_fd_blk    (csr_cpr_q[18:16]),
      .check_mlp_en    (csr_outp_q[8]),
      .check_mlp_bank  (csr_outp_q[9]),
      .check_geometry0 (csr_shape0[23:0]),
      .check_geometry1 (csr_shape1[23:0]),
      .check_range_bad (csr_check_range_bad),
      .check_budget_bad(csr_check_budget_bad)
  );

  // SETTINGS SETS
  // An accepted commit writes the set of the other parity, which no slot in the engine uses. The taps
  // are part of the set, so a load after either reset takes the taps of its epoch and not shadow taps
  // written since.
  wire [BNQ_CFG_W-1:0] csr_cfg_shadow = cfg_pack(
      csr_mode_q,
      csr_agc_q,
      csr_agc_target_q,
      csr_eq_q,
      csr_cma_r_q,
      csr_dd_q,
      csr_sing_q,
      csr_cpr_q,
      csr_slip_q,
      csr_nco_f0_q,
      csr_outp_q,
      pwdata[BNQ_COMMIT_RESTART]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_cfg0  <= RESET_CFG;
      csr_cfg1  <= RESET_CFG;
      csr_taps0 <= RESET_TAPS;
      csr_taps1 <= RESET_TAPS;
    end else begin
      if (csr_accept && csr_epoch) begin
        csr_cfg0  <= csr_cfg_shadow;
        csr_taps0 <= csr_tap_shadow;
      end
      if (csr_accept && !csr_epoch) begin
        csr_cfg1  <= csr_cfg_shadow;
        csr_taps1 <= csr_tap_shadow;
      end
    end
  end

  // ERRORS
  wire [BNQ_ERR_BITS-1:0] csr_err_event;
  assign csr_err_event[BNQ_ERR_OVERRUN] = in_overrun;
  assign csr_err_event[BNQ_ERR_LATE] = out_late;
  assign csr_err_event[BNQ_ERR_CMT_RANGE] = csr_commit_go && csr_check_range_bad;
  assign csr_err_event[BNQ_ERR_CMT_BUDGET] = csr_commit_go && csr_check_budget_bad;
  assign csr_err_event[BNQ_ERR_CMT_BUSY] = csr_commit_go && csr_busy;
  assign csr_err_event[BNQ_ERR_SAT] = mon_sat_evt;
  assign csr_err_event[BNQ_ERR_SLIP] = mon_slip_evt;
  assign csr_err_event[BNQ_ERR_SING] = adapt_sing;
  assign csr_err_event[BNQ_ERR_SHORT] = in_short;
  assign csr_err_event[BNQ_ERR_APB] = csr_apb_error;

  wire [BNQ_ERR_BITS-1:0] csr_err_clear = csr_err_we ? pwdata[BNQ_ERR_BITS-1:0] : {BNQ_ERR_BITS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_err_q <= {BNQ_ERR_BITS{1'b0}};
    end else begin
      csr_err_q <= (csr_err_q & ~csr_err_clear) | csr_err_event;
    end
  end

endmodule

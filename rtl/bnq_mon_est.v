// Decision-directed SNR and EVM estimates of both polarizations from the output beats.
module bnq_mon_est (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    csr_mon_addr,
    csr_mon_write,
    csr_mon_wdata,
    m_axis_tvalid,
    m_axis_tdata,
    out_beat_epoch,
    out_beat_estart,
    est_rdata
);

  `include "bnq_defs.vh"
  `include "bnq_regs.vh"

  localparam BNQ_MON_TLOG_W = 8;
  localparam BNQ_MON_TEXP_W = 16;

  `include "bnq_mon_tables.vh"

  input wire clk;
  input wire rst_n;

  // SETTINGS AND REGISTER ACCESS
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire [7:0] csr_mon_addr;
  input wire csr_mon_write;
  input wire [BNQ_MON_BLK_W-1:0] csr_mon_wdata;

  // OUTPUT BEATS
  input wire m_axis_tvalid;
  input wire [BNQ_M_TDATA_W-1:0] m_axis_tdata;
  input wire out_beat_epoch;
  input wire out_beat_estart;

  // RESULTS
  output reg [31:0] est_rdata;

  localparam COMPS = BNQ_LANES * BNQ_POLS * 2;  // components of one beat
  localparam UNIT_W = 4;
  localparam ERR_W = 12;  // slicing error, |e| <= 2^u <= 512 in every legal setting
  localparam SQ_W = 2 * ERR_W;
  localparam PART_W = SQ_W + 2;  // four squares
  localparam ACC_W = 40;
  localparam LIMIT_W = BNQ_OUT_W + 1;  // slicing limit M 2^u, saturated at 2^(OUT_W-1)
  localparam POS_W = 15;  // beats in a block, up to 2^(8+7)
  localparam EXP_W = 6;  // leading-one position in the 40-bit sum
  localparam K_W = 16;
  localparam R_W = 16;
  localparam SNR_W = 16;
  localparam PROD_W = R_W + 11;
  localparam SEQ_W = 16;
  localparam [EXP_W-1:0] TOP_BIT = ACC_W - 1;

  // Register index is the word index from CNT_OVERRUN.
  localparam [15:0] OFFSET_CTRL = BNQ_REG_MON_CTRL - BNQ_REG_CNT_OVERRUN;
  localparam [15:0] OFFSET_STATUS = BNQ_REG_MON_STATUS - BNQ_REG_CNT_OVERRUN;
  localparam [15:0] OFFSET_X = BNQ_REG_MON_X - BNQ_REG_CNT_OVERRUN;
  localparam [15:0] OFFSET_Y = BNQ_REG_MON_Y - BNQ_REG_CNT_OVERRUN;
  localparam [7:0] IDX_CTRL = OFFSET_CTRL[9:2];
  localparam [7:0] IDX_STATUS = OFFSET_STATUS[9:2];
  localparam [7:0] IDX_X = OFFSET_X[9:2];
  localparam [7:0] IDX_Y = OFFSET_Y[9:2];

  localparam [LIMIT_W-1:0] LIMIT_MAX = 1 << (BNQ_OUT_W - 1);
  localparam [K_W-1:0] C_QPSK = 16'd256;  // 256 log2 of the mean symbol power in units of 2^2u
  localparam [K_W-1:0] C_QAM16 = 16'd850;
  localparam [K_W-1:0] C_QAM64 = 16'd1380;
  localparam [K_W-1:0] K_OFFSET = 16'd2560;  // 256 (10 + BLK + 2u) for BLK 0, u 0
  localparam [BNQ_MON_TEXP_W-1:0] EVM_MAX = 16'hFFFF;

  genvar comp;
  genvar pol;
  genvar set;
  integer pol_index;

  // MON_CTRL
  reg [BNQ_MON_BLK_W-1:0] est_blk_q;
  reg est_restart_q;  // a write of MON_CTRL discards the block in progress
  wire est_ctrl_we = csr_mon_write && (csr_mon_addr == IDX_CTRL);

  // SLICING CONSTANTS PER SETTINGS SET
  // A set never changes under a beat that uses it, so the constants are registered from the sets.
  reg [UNIT_W-1:0] est_set_unit_q[0:1];
  reg [ERR_W-1:0] est_set_mask_q[0:1];
  reg [LIMIT_W-1:0] est_set_limit_q[0:1];
  reg [ERR_W-1:0] est_set_outer_q[0:1];
  reg [K_W-1:0] est_set_k_q[0:1];

  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      wire [BNQ_CFG_W-1:0] cfg = (set == 0) ? csr_cfg0 : csr_cfg1;
      wire [UNIT_W-1:0] unit = cfg[BNQ_CFG_DEC_SHIFT+:UNIT_W] - {2'b00, cfg[BNQ_CFG_OUT_SHIFT+:2]};
      reg [3:0] levels;
      reg [K_W-1:0] power_log;
      wire [LIMIT_W+8:0] limit_full = {{(LIMIT_W + 5) {1'b0}}, levels} << unit;

      always @(*) begin
        case (cfg[BNQ_CFG_FMT+:BNQ_FMT_W])
          BNQ_FMT_QAM16: begin
            levels = 4'd4;
            power_log = C_QAM16;
          end
          BNQ_FMT_QAM64: begin
            levels = 4'd8;
            power_log = C_QAM64;
          end
          default: begin
            levels = 4'd2;
            power_log = C_QPSK;
          end
        endcase
      end

      always @(posedge clk) begin
        est_set_unit_q[set] <= unit;
        est_set_mask_q[set] <= ({{(ERR_W - 1) {1'b0}}, 1'b1} << unit) - 1'b1;
        est_set_limit_q[set] <= (limit_full > {9'd0, LIMIT_MAX}) ? LIMIT_MAX : limit_full[LIMIT_W-1:0];
        est_set_outer_q[set] <= {{(ERR_W - 4) {1'b0}}, levels - 4'd1} << unit;
        est_set_k_q[set] <= K_OFFSET + {3'd0, unit, 9'd0} + power_log;
      end
    end
  endgenerate

  // STAGE 0: BLOCK POSITION
  reg [POS_W-1:0] est_count_q;
  wire [UNIT_W-1:0] est_unit_s0 = est_set_unit_q[out_beat_epoch];
  wire [ERR_W-1:0] est_mask_s0 = est_set_mask_q[out_beat_epoch];
  wire [LIMIT_W-1:0] est_limit_s0 = est_set_limit_q[out_beat_epoch];
  wire [ERR_W-1:0] est_outer_s0 = est_set_outer_q[out_beat_epoch];
  wire [K_W-1:0] est_k_s0 = est_set_k_q[out_beat_epoch] + {5'd0, est_blk_q, 8'd0};
  wire [POS_W-1:0] est_end_pos = {POS_W{1'b1}} >> (3'd7 - est_blk_q);
  wire [POS_W-1:0] est_pos_s0 = (est_restart_q || out_beat_estart) ? {POS_W{1'b0}} : est_count_q;
  wire est_first_s0 = est_pos_s0 == {POS_W{1'b0}};
  wire est_last_s0 = est_pos_s0 == est_end_pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_blk_q <= {BNQ_MON_BLK_W{1'b0}};
      est_restart_q <= 1'b1;
      est_count_q <= {POS_W{1'b0}};
    end else begin
      if (est_ctrl_we) begin
        est_blk_q <= csr_mon_wdata;
      end

      if (est_ctrl_we) begin
        est_restart_q <= 1'b1;
      end else if (m_axis_tvalid) begin
        est_restart_q <= 1'b0;
      end

      if (m_axis_tvalid) begin
        est_count_q <= est_last_s0 ? {POS_W{1'b0}} : est_pos_s0 + 1'b1;
      end
    end
  end

  // STAGE 0: SLICING ERRORS
  // Inside the decision range e keeps the u low bits of o above the inverted bit u.
  wire [COMPS*ERR_W-1:0] est_err_s0;

  generate
    for (comp = 0; comp < COMPS; comp = comp + 1) begin : g_slice
      wire signed [BNQ_OUT_W-1:0] value = m_axis_tdata[comp*BNQ_OUT_W+:BNQ_OUT_W];
      wire signed [ERR_W-1:0] value_ext = {{(ERR_W - BNQ_OUT_W) {value[BNQ_OUT_W-1]}}, value};
      wire unit_bit = (est_unit_s0 < BNQ_OUT_W) ? value[est_unit_s0] : value[BNQ_OUT_W-1];
      wire [ERR_W-1:0] in_range = (value_ext & est_mask_s0) | ({ERR_W{!unit_bit}} & ~est_mask_s0);
      wire signed [LIMIT_W-1:0] value_wide = {value[BNQ_OUT_W-1], value};
      wire above = value_wide >= $signed(est_limit_s0);
      wire below = value_wide < -$signed(est_limit_s0);

      assign est_err_s0[comp*ERR_W+:ERR_W] = above ? value_ext - est_outer_s0 :
          below ? value_ext + est_outer_s0 : in_range;
    end
  endgenerate

  // STAGE 1: SQUARES
  reg est_valid_s1;
  reg est_first_s1;
  reg est_last_s1;
  reg [K_W-1:0] est_k_s1;
  reg [COMPS*ERR_W-1:0] est_err_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_s1 <= 1'b0;
      est_first_s1 <= 1'b0;
      est_last_s1  <= 1'b0;
    end else begin
      est_valid_s1 <= m_axis_tvalid;
      est_first_s1 <= m_axis_tvalid && est_first_s0;
      est_last_s1  <= m_axis_tvalid && est_last_s0;
    end
  end

  always @(posedge clk) begin
    est_err_s1 <= est_err_s0;
    est_k_s1   <= est_k_s0;
  end

  reg est_valid_s2;
  reg est_first_s2;
  reg est_last_s2;
  reg [K_W-1:0] est_k_s2;
  reg [COMPS*SQ_W-1:0] est_sq_s2;

  generate
    for (comp = 0; comp < COMPS; comp = comp + 1) begin : g_square
      wire signed [ERR_W-1:0] error = est_err_s1[comp*ERR_W+:ERR_W];
      wire signed [SQ_W-1:0] square = error * error;

      always @(posedge clk) begin
        est_sq_s2[comp*SQ_W+:SQ_W] <= square;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_s2 <= 1'b0;
      est_first_s2 <= 1'b0;
      est_last_s2  <= 1'b0;
    end else begin
      est_valid_s2 <= est_valid_s1;
      est_first_s2 <= est_first_s1;
      est_last_s2  <= est_last_s1;
    end
  end

  always @(posedge clk) begin
    est_k_s2 <= est_k_s1;
  end

  // STAGE 2: HALF-BEAT SUMS
  // Symbol i, polarization p, component c sits at component 4i + 2p + c.
  reg est_valid_s3;
  reg est_first_s3;
  reg est_last_s3;
  reg [K_W-1:0] est_k_s3;
  reg [PART_W-1:0] est_part_s3[0:2*BNQ_POLS-1];  // polarization p, half h at 2p + h

  generate
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin : g_part
      genvar half;
      for (half = 0; half < 2; half = half + 1) begin : g_half
        localparam FIRST = 8 * half + 2 * pol;
        wire [PART_W-1:0] sum = {2'b00, est_sq_s2[(FIRST)*SQ_W+:SQ_W]} +
            {2'b00, est_sq_s2[(FIRST+1)*SQ_W+:SQ_W]} + {2'b00, est_sq_s2[(FIRST+4)*SQ_W+:SQ_W]} +
            {2'b00, est_sq_s2[(FIRST+5)*SQ_W+:SQ_W]};

        always @(posedge clk) begin
          est_part_s3[2*pol+half] <= sum;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_s3 <= 1'b0;
      est_first_s3 <= 1'b0;
      est_last_s3  <= 1'b0;
    end else begin
      est_valid_s3 <= est_valid_s2;
      est_first_s3 <= est_first_s2;
      est_last_s3  <= est_last_s2;
    end
  end

  always @(posedge clk) begin
    est_k_s3 <= est_k_s2;
  end

  // STAGE 3: BLOCK SUMS
  reg [ACC_W-1:0] est_acc_q[0:BNQ_POLS-1];
  reg [ACC_W-1:0] est_end_e_s4[0:BNQ_POLS-1];
  reg [K_W-1:0] est_end_k_s4;
  reg est_end_s4;
  wire [ACC_W-1:0] est_acc_next[0:BNQ_POLS-1];

  generate
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin : g_acc
      assign est_acc_next[pol] = (est_first_s3 ? {ACC_W{1'b0}} : est_acc_q[pol]) +
          {{(ACC_W - PART_W) {1'b0}}, est_part_s3[2*pol]} +
          {{(ACC_W - PART_W) {1'b0}}, est_part_s3[2*pol+1]};

      always @(posedge clk) begin
        if (est_valid_s3) begin
          est_acc_q[pol] <= est_acc_next[pol];
        end
        if (est_last_s3) begin
          est_end_e_s4[pol] <= est_acc_next[pol];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_end_s4 <= 1'b0;
    end else begin
      est_end_s4 <= est_last_s3;
    end
  end

  always @(posedge clk) begin
    if (est_last_s3) begin
      est_end_k_s4 <= est_k_s3;
    end
  end

  // STAGE 4: LEADING ONE
  // The sum is shifted until its leading one reaches the top bit, in steps of 32 down to 1.
  function [EXP_W+6:0] normalize;  // {zero, n, six bits below the leading one}
    input [ACC_W-1:0] energy;
    reg [ACC_W-1:0] shifted;
    reg [EXP_W-1:0] shift;
    begin
      shifted = energy;
      shift = {EXP_W{1'b0}};
      if (shifted[ACC_W-1-:32] == 32'd0) begin
        shifted = shifted << 32;
        shift = shift + 6'd32;
      end
      if (shifted[ACC_W-1-:16] == 16'd0) begin
        shifted = shifted << 16;
        shift = shift + 6'd16;
      end
      if (shifted[ACC_W-1-:8] == 8'd0) begin
        shifted = shifted << 8;
        shift = shift + 6'd8;
      end
      if (shifted[ACC_W-1-:4] == 4'd0) begin
        shifted = shifted << 4;
        shift = shift + 6'd4;
      end
      if (shifted[ACC_W-1-:2] == 2'd0) begin
        shifted = shifted << 2;
        shift = shift + 6'd2;
      end
      if (!shifted[ACC_W-1]) begin
        shifted = shifted << 1;
        shift = shift + 6'd1;
      end
      normalize = {energy == {ACC_W{1'b0}}, TOP_BIT - shift, shifted[ACC_W-2-:6]};
    end
  endfunction

  reg est_end_s5;
  reg [K_W-1:0] est_end_k_s5;
  reg [EXP_W+6:0] est_norm_s5[0:BNQ_POLS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_end_s5 <= 1'b0;
    end else begin
      est_end_s5 <= est_end_s4;
    end
  end

  always @(posedge clk) begin
    est_end_k_s5 <= est_end_k_s4;
    est_norm_s5[0] <= normalize(est_end_e_s4[0]);
    est_norm_s5[1] <= normalize(est_end_e_s4[1]);
  end

  // STAGE 5: POWER RATIO
  // R = K - LE, with LE = 256 n + TLOG[i] formed by concatenation because TLOG stays below 256.
  reg est_end_s6;
  reg [BNQ_POLS-1:0] est_zero_s6;
  reg signed [R_W-1:0] est_ratio_s6[0:BNQ_POLS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_end_s6 <= 1'b0;
    end else begin
      est_end_s6 <= est_end_s5;
    end
  end

  always @(posedge clk) begin
    for (pol_index = 0; pol_index < BNQ_POLS; pol_index = pol_index + 1) begin
      est_zero_s6[pol_index] <= est_norm_s5[pol_index][EXP_W+6];
      est_ratio_s6[pol_index] <= est_end_k_s5 - {2'b00, est_norm_s5[pol_index][6+:EXP_W],
                                             bnq_tlog(est_norm_s5[pol_index][0+:6])};
    end
  end

  // STAGE 6: SNR AND EVM
  wire [31:0] est_result[0:BNQ_POLS-1];

  generate
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin : g_result
      wire signed [R_W-1:0] ratio = est_ratio_s6[pol];
      wire signed [PROD_W-1:0] product = ratio * $signed(11'sd771) + $signed(27'sd128);
      wire signed [PROD_W-1:0] snr_full = product >>> 8;
      // R of a legal setting lies in -3584..9316, so the SNR always fits 16 bits without a clamp.
      wire [SNR_W-1:0] snr = snr_full[SNR_W-1:0];

      // EVM = TEXP[j] 2^(k+1) with z = -R, k = z >>> 9 and j = (z >>> 3) mod 64
      wire signed [R_W:0] minus = -{ratio[R_W-1], ratio};
      wire signed [R_W:0] scale = (minus >>> 9) + $signed(17'sd1);
      wire [BNQ_MON_TEXP_W-1:0] mantissa = bnq_texp(minus[8:3]);
      wire [3:0] drop = 4'd0 - scale[3:0];
      wire [BNQ_MON_TEXP_W-1:0] evm = (scale > $signed(17'sd0)) ? EVM_MAX :
          (scale < -$signed(17'sd15)) ? {BNQ_MON_TEXP_W{1'b0}} : mantissa >> drop;

      assign est_result[pol] = est_zero_s6[pol] ? {16'd0, 16'h7FFF} : {evm, snr};
    end
  endgenerate

  // RESULTS
  reg [31:0] est_x_q;
  reg [31:0] est_y_q;
  reg [SEQ_W-1:0] est_seq_q;
  reg est_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_x_q     <= 32'd0;
      est_y_q     <= 32'd0;
      est_seq_q   <= {SEQ_W{1'b0}};
      est_valid_q <= 1'b0;
    end else if (est_end_s6) begin
      est_x_q     <= est_result[0];
      est_y_q     <= est_result[1];
      est_seq_q   <= est_seq_q + 1'b1;
      est_valid_q <= 1'b1;
    end
  end

  // READ
  always @(*) begin
    case (csr_mon_addr)
      IDX_CTRL:   est_rdata = {{(32 - BNQ_MON_BLK_W) {1'b0}}, est_blk_q};
      IDX_STATUS: est_rdata = {15'd0, est_valid_q, est_seq_q};
      IDX_X:      est_rdata = est_x_q;
      IDX_Y:      est_rdata = est_y_q;
      default:    est_rdata = 32'd0;
    endcase
  end

endmodule

// Frequency detector and second-order loop update of the carrier recovery.
module bnq_cpr_fd #(
    parameter DECISION_AIDED = 0
) (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    src_valid,
    src_tag,
    src_data,
    src_ref,
    src_freq,
    src_blk_first,
    src_blk_last,
    src_gen,
    src_blk_num,
    fd_upd_valid,
    fd_upd_gen,
    fd_upd_src,
    fd_upd_freq,
    fd_upd_step,
    fd_sat_loop
);

  `include "bnq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire src_valid;
  input wire [BNQ_TAG_W-1:0] src_tag;
  input wire [BNQ_SYM_DATA_W-1:0] src_data;
  input wire [BNQ_SYM_DATA_W-1:0] src_ref;  // decisions after the phase search
  input wire [BNQ_NCO_W-1:0] src_freq;
  input wire src_blk_first;
  input wire src_blk_last;
  input wire src_gen;
  input wire [1:0] src_blk_num;
  output wire fd_upd_valid;
  output wire fd_upd_gen;
  output wire [1:0] fd_upd_src;
  output wire [BNQ_NCO_W-1:0] fd_upd_freq;
  output wire [BNQ_NCO_W-1:0] fd_upd_step;
  output wire [BNQ_SAT_CNT_W-1:0] fd_sat_loop;

  localparam SYMS = BNQ_LANES * BNQ_POLS;
  localparam ANGLE_DELAY = 7;
  localparam PAIR_SUM_W = BNQ_PHASE_W + 3;
  localparam ERR_W = 32;
  localparam GAIN_W = ERR_W + 6;
  localparam FREQ_SUM_W = GAIN_W + 1;
  localparam signed [FREQ_SUM_W-1:0] FREQ_MAX = (1 << (BNQ_NCO_W - 1)) - 1;
  localparam signed [FREQ_SUM_W-1:0] FREQ_MIN = -(1 << (BNQ_NCO_W - 1));

  // DETECTOR PHASES
  // The fourth power removes the QPSK modulation, and the decision-aided detector subtracts the angle of the
  // decision instead.
  wire [BNQ_PHASE_W-1:0] fd_angle[0:SYMS-1];
  wire [BNQ_PHASE_W-1:0] fd_phase[0:SYMS-1];

  genvar sym;
  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_angle
      bnq_cpr_angle u_angle (
          .clk   (clk),
          .sym_re(src_data[(2*sym)*BNQ_SYM_W+:BNQ_SYM_W]),
          .sym_im(src_data[(2*sym+1)*BNQ_SYM_W+:BNQ_SYM_W]),
          .angle (fd_angle[sym])
      );

      if (DECISION_AIDED) begin : g_decision
        wire [BNQ_PHASE_W-1:0] ref_angle;

        bnq_cpr_angle u_ref_angle (
            .clk   (clk),
            .sym_re(src_ref[(2*sym)*BNQ_SYM_W+:BNQ_SYM_W]),
            .sym_im(src_ref[(2*sym+1)*BNQ_SYM_W+:BNQ_SYM_W]),
            .angle (ref_angle)
        );

        assign fd_phase[sym] = fd_angle[sym] - ref_angle;
      end else begin : g_fourth
        assign fd_phase[sym] = fd_angle[sym] << 2;
      end
    end
  endgenerate

  // SLOT CONTROL ALIGNED WITH THE ANGLES
  reg     [ANGLE_DELAY-1:0] dly_valid_q;
  reg     [ANGLE_DELAY-1:0] dly_first_q;
  reg     [ANGLE_DELAY-1:0] dly_last_q;
  reg     [  BNQ_TAG_W-1:0] dly_tag_q   [0:ANGLE_DELAY-1];
  reg     [            2:0] dly_gen_q   [0:ANGLE_DELAY-1];  // block number and epoch generation
  reg     [  BNQ_NCO_W-1:0] dly_freq_q  [0:ANGLE_DELAY-1];
  integer                   pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_valid_q <= {ANGLE_DELAY{1'b0}};
      dly_first_q <= {ANGLE_DELAY{1'b0}};
      dly_last_q  <= {ANGLE_DELAY{1'b0}};
      for (pos = 0; pos < ANGLE_DELAY; pos = pos + 1) begin
        dly_tag_q[pos] <= {BNQ_TAG_W{1'b0}};
        dly_gen_q[pos] <= 3'd0;
      end
    end else begin
      dly_valid_q  <= {dly_valid_q[ANGLE_DELAY-2:0], src_valid};
      dly_first_q  <= {dly_first_q[ANGLE_DELAY-2:0], src_blk_first};
      dly_last_q   <= {dly_last_q[ANGLE_DELAY-2:0], src_blk_last};
      dly_tag_q[0] <= src_tag;
      dly_gen_q[0] <= {src_blk_num, src_gen};
      for (pos = 1; pos < ANGLE_DELAY; pos = pos + 1) begin
        dly_tag_q[pos] <= dly_tag_q[pos-1];
        dly_gen_q[pos] <= dly_gen_q[pos-1];
      end
    end
  end

  // The frequency only matters on the last slot of a block.
  always @(posedge clk) begin
    dly_freq_q[0] <= src_freq;
    for (pos = 1; pos < ANGLE_DELAY; pos = pos + 1) begin
      dly_freq_q[pos] <= dly_freq_q[pos-1];
    end
  end

  wire                  ang_valid;
  wire [ BNQ_TAG_W-1:0] ang_tag;
  wire [ BNQ_CFG_W-1:0] ang_cfg;
  wire [BNQ_RATE_W-1:0] ang_rate;
  wire                  ang_data;
  wire                  ang_pair;
  reg  [ BNQ_LANES-1:0] ang_lanes;

  assign ang_valid = dly_valid_q[ANGLE_DELAY-1];
  assign ang_tag   = dly_tag_q[ANGLE_DELAY-1];
  assign ang_cfg   = ang_tag[BNQ_TAG_EPOCH] ? csr_cfg1 : csr_cfg0;
  assign ang_rate  = ang_cfg[BNQ_CFG_RATE+:BNQ_RATE_W];
  assign ang_data  = ang_valid & ~ang_tag[BNQ_TAG_PAD];
  assign ang_pair  = ~ang_tag[BNQ_TAG_SSTART] & ~ang_tag[BNQ_TAG_ESTART];

  always @* begin
    case (ang_rate)
      BNQ_RATE_4: ang_lanes = 4'b1111;
      BNQ_RATE_2: ang_lanes = 4'b0011;
      default: ang_lanes = 4'b0001;
    endcase
  end

  // PHASE DIFFERENCES
  reg     [BNQ_PHASE_W-1:0] pair_prev_q[0:BNQ_POLS-1];
  reg     [BNQ_PHASE_W-1:0] pair_diff_q[    0:SYMS-1];
  reg     [BNQ_PHASE_W-1:0] pair_quad  [    0:SYMS-1];
  reg     [BNQ_PHASE_W-1:0] pair_diff  [    0:SYMS-1];
  reg     [BNQ_PHASE_W-1:0] pair_last  [0:BNQ_POLS-1];
  integer                   lane;
  integer                   pol;

  always @* begin
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin
      pair_last[pol] = pair_prev_q[pol];
      for (lane = 0; lane < BNQ_LANES; lane = lane + 1) begin
        pair_quad[2*lane+pol] = fd_phase[2*lane+pol];
        if (!ang_lanes[lane]) begin
          pair_diff[2*lane+pol] = {BNQ_PHASE_W{1'b0}};
        end else if (lane == 0) begin
          pair_diff[2*lane+pol] = ang_pair ? pair_quad[2*lane+pol] - pair_prev_q[pol] : {BNQ_PHASE_W{1'b0}};
        end else begin
          pair_diff[2*lane+pol] = pair_quad[2*lane+pol] - pair_quad[2*(lane-1)+pol];
        end
        if (ang_lanes[lane]) begin
          pair_last[pol] = pair_quad[2*lane+pol];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin
        pair_prev_q[pol] <= {BNQ_PHASE_W{1'b0}};
      end
    end else if (ang_data) begin
      for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin
        pair_prev_q[pol] <= pair_last[pol];
      end
    end
  end

  always @(posedge clk) begin
    for (pos = 0; pos < SYMS; pos = pos + 1) begin
      pair_diff_q[pos] <= pair_diff[pos];
    end
  end

  // SLOT SUM
  reg                          sum1_data_q;
  reg                          sum1_first_q;
  reg                          sum1_last_q;
  reg         [           2:0] sum1_gen_q;
  reg                          sum1_enable_q;
  reg         [ BNQ_TAG_W-1:0] sum1_tag_q;
  reg         [ BNQ_NCO_W-1:0] sum1_freq_q;
  reg signed  [PAIR_SUM_W-1:0] sum2_part_q   [     0:1];
  reg                          sum2_data_q;
  reg                          sum2_first_q;
  reg                          sum2_last_q;
  reg         [           2:0] sum2_gen_q;
  reg                          sum2_enable_q;
  reg         [ BNQ_TAG_W-1:0] sum2_tag_q;
  reg         [ BNQ_NCO_W-1:0] sum2_freq_q;
  reg signed  [PAIR_SUM_W-1:0] sum3_slot_q;
  reg                          sum3_data_q;
  reg                          sum3_first_q;
  reg                          sum3_last_q;
  reg         [           2:0] sum3_gen_q;
  reg                          sum3_enable_q;
  reg         [ BNQ_TAG_W-1:0] sum3_tag_q;
  reg         [ BNQ_NCO_W-1:0] sum3_freq_q;
  wire signed [PAIR_SUM_W-1:0] sum1_ext      [0:SYMS-1];
  wire                         ang_enable;

  // QPSK uses the fourth-power detector and 16QAM and 64QAM the decision-aided one.
  assign ang_enable = ang_cfg[BNQ_CFG_FD_EN] &
      ((ang_cfg[BNQ_CFG_FMT+:BNQ_FMT_W] == BNQ_FMT_QPSK) == (DECISION_AIDED == 0));

  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_ext
      assign sum1_ext[sym] = {
        {(PAIR_SUM_W - BNQ_PHASE_W) {pair_diff_q[sym][BNQ_PHASE_W-1]}}, pair_diff_q[sym]
      };
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum1_data_q   <= 1'b0;
      sum1_first_q  <= 1'b0;
      sum1_last_q   <= 1'b0;
      sum1_gen_q    <= 3'd0;
      sum1_enable_q <= 1'b0;
      sum1_tag_q    <= {BNQ_TAG_W{1'b0}};
      sum2_data_q   <= 1'b0;
      sum2_first_q  <= 1'b0;
      sum2_last_q   <= 1'b0;
      sum2_gen_q    <= 3'd0;
      sum2_enable_q <= 1'b0;
      sum2_tag_q    <= {BNQ_TAG_W{1'b0}};
      sum3_data_q   <= 1'b0;
      sum3_first_q  <= 1'b0;
      sum3_last_q   <= 1'b0;
      sum3_gen_q    <= 3'd0;
      sum3_enable_q <= 1'b0;
      sum3_tag_q    <= {BNQ_TAG_W{1'b0}};
    end else begin
      sum1_data_q   <= ang_data;
      sum1_first_q  <= dly_first_q[ANGLE_DELAY-1];
      sum1_last_q   <= dly_last_q[ANGLE_DELAY-1];
      sum1_gen_q    <= dly_gen_q[ANGLE_DELAY-1];
      sum1_enable_q <= ang_enable;
      sum1_tag_q    <= ang_tag;
      sum2_data_q   <= sum1_data_q;
      sum2_first_q  <= sum1_first_q;
      sum2_last_q   <= sum1_last_q;
      sum2_gen_q    <= sum1_gen_q;
      sum2_enable_q <= sum1_enable_q;
      sum2_tag_q    <= sum1_tag_q;
      sum3_data_q   <= sum2_data_q;
      sum3_first_q  <= sum2_first_q;
      sum3_last_q   <= sum2_last_q;
      sum3_gen_q    <= sum2_gen_q;
      sum3_enable_q <= sum2_enable_q;
      sum3_tag_q    <= sum2_tag_q;
    end
  end

  always @(posedge clk) begin
    sum1_freq_q <= dly_freq_q[ANGLE_DELAY-1];
    sum2_freq_q <= sum1_freq_q;
    sum3_freq_q <= sum2_freq_q;
    sum2_part_q[0] <= (sum1_ext[0] + sum1_ext[1]) + (sum1_ext[2] + sum1_ext[3]);
    sum2_part_q[1] <= (sum1_ext[4] + sum1_ext[5]) + (sum1_ext[6] + sum1_ext[7]);
    sum3_slot_q <= sum2_part_q[0] + sum2_part_q[1];
  end

  // BLOCK ACCUMULATION
  reg signed  [    ERR_W-1:0] acc_err_q;
  wire signed [    ERR_W-1:0] acc_err_next;
  reg signed  [    ERR_W-1:0] upd1_err_q;
  reg                         upd1_valid_q;
  reg                         upd1_estart_q;
  reg         [          2:0] upd1_gen_q;
  reg         [BNQ_TAG_W-1:0] upd1_tag_q;
  reg         [BNQ_NCO_W-1:0] upd1_freq_q;

  assign acc_err_next = (sum3_first_q ? {ERR_W{1'b0}} : acc_err_q) +
      {{(ERR_W - PAIR_SUM_W) {sum3_slot_q[PAIR_SUM_W-1]}}, sum3_slot_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_err_q     <= {ERR_W{1'b0}};
      upd1_valid_q  <= 1'b0;
      upd1_estart_q <= 1'b0;
      upd1_gen_q    <= 3'd0;
      upd1_tag_q    <= {BNQ_TAG_W{1'b0}};
    end else begin
      if (sum3_data_q) begin
        acc_err_q <= acc_err_next;
      end
      upd1_valid_q  <= sum3_data_q & sum3_last_q & sum3_enable_q;
      upd1_estart_q <= sum3_data_q & sum3_tag_q[BNQ_TAG_ESTART];
      upd1_gen_q    <= sum3_gen_q;
      upd1_tag_q    <= sum3_tag_q;
    end
  end

  always @(posedge clk) begin
    upd1_err_q  <= acc_err_next;
    upd1_freq_q <= sum3_freq_q;
  end

  // LOOP UPDATE
  wire        [BNQ_CFG_W-1:0] upd1_cfg;
  wire        [          4:0] upd1_ki;
  wire        [          4:0] upd1_kp;
  wire signed [   GAIN_W-1:0] upd1_scaled;
  wire signed [   GAIN_W-1:0] upd1_prop;
  reg                         upd2_valid_q;
  reg                         upd2_estart_q;
  reg         [          2:0] upd2_gen_q;
  reg signed  [   GAIN_W-1:0] upd2_int_q;
  reg         [BNQ_NCO_W-1:0] upd2_step_q;
  reg         [BNQ_NCO_W-1:0] upd2_freq_q;

  assign upd1_cfg = upd1_tag_q[BNQ_TAG_EPOCH] ? csr_cfg1 : csr_cfg0;
  assign upd1_ki = upd1_cfg[BNQ_CFG_FD_KI+:5];
  assign upd1_kp = upd1_cfg[BNQ_CFG_FD_KP+:5];
  assign upd1_scaled = {upd1_err_q, 6'b0};
  assign upd1_prop = upd1_scaled >>> upd1_kp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd2_valid_q  <= 1'b0;
      upd2_estart_q <= 1'b0;
      upd2_gen_q    <= 3'd0;
    end else begin
      upd2_valid_q  <= upd1_valid_q;
      upd2_estart_q <= upd1_estart_q;
      upd2_gen_q    <= upd1_gen_q;
    end
  end

  always @(posedge clk) begin
    upd2_int_q  <= upd1_scaled >>> upd1_ki;
    upd2_step_q <= upd1_prop[BNQ_NCO_W-1:0];
    upd2_freq_q <= upd1_freq_q;
  end

  // The loop frequency starts an epoch from the frequency in use and integrates every block from there, one
  // block ahead of the NCO.
  reg         [ BNQ_NCO_W-1:0] loop_freq_q;
  wire signed [FREQ_SUM_W-1:0] upd2_sum;
  wire                         upd2_high;
  wire                         upd2_low;
  wire        [ BNQ_NCO_W-1:0] upd2_clamped;
  reg                          upd3_valid_q;
  reg         [           2:0] upd3_gen_q;
  reg                          upd3_clamp_q;
  reg         [ BNQ_NCO_W-1:0] upd3_freq_q;
  reg         [ BNQ_NCO_W-1:0] upd3_step_q;

  assign upd2_sum = {{(FREQ_SUM_W - BNQ_NCO_W) {loop_freq_q[BNQ_NCO_W-1]}}, loop_freq_q} +
      {upd2_int_q[GAIN_W-1], upd2_int_q};
  assign upd2_high = upd2_sum > FREQ_MAX;
  assign upd2_low = upd2_sum < FREQ_MIN;
  assign upd2_clamped = upd2_high ? FREQ_MAX[BNQ_NCO_W-1:0] :
      upd2_low ? FREQ_MIN[BNQ_NCO_W-1:0] : upd2_sum[BNQ_NCO_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_freq_q  <= {BNQ_NCO_W{1'b0}};
      upd3_valid_q <= 1'b0;
      upd3_gen_q   <= 3'd0;
      upd3_clamp_q <= 1'b0;
    end else begin
      if (upd2_estart_q) begin
        loop_freq_q <= upd2_freq_q;
      end else if (upd2_valid_q) begin
        loop_freq_q <= upd2_clamped;
      end
      upd3_valid_q <= upd2_valid_q;
      upd3_gen_q   <= upd2_gen_q;
      upd3_clamp_q <= upd2_valid_q & (upd2_high | upd2_low);
    end
  end

  always @(posedge clk) begin
    upd3_freq_q <= upd2_clamped;
    upd3_step_q <= upd2_step_q;
  end

  assign fd_upd_valid = upd3_valid_q;
  assign fd_upd_gen   = upd3_gen_q[0];
  assign fd_upd_src   = upd3_gen_q[2:1];
  assign fd_upd_freq  = upd3_freq_q;
  assign fd_upd_step  = upd3_step_q;
  assign fd_sat_loop  = {{(BNQ_SAT_CNT_W - 1) {1'b0}}, upd3_clamp_q};

endmodule

// Adaptation error of one output polarization, CMA, RDE or DD, in six pipeline stages.
module bnq_adapt_err (
    clk,
    err_fmt_s0,
    err_rde_s0,
    err_cma_r_s0,
    err_dec_shift_s0,
    err_y_s0,
    err_d_s0,
    err_dd_s6,
    err_dist_s3,
    err_e_s6,
    err_clip_s6
);

  `include "bnq_defs.vh"

  localparam ERR_SQ_W = 2 * BNQ_MIMO_W;  // one square
  localparam ERR_R_W = ERR_SQ_W + 1;  // |y|^2, unsigned
  localparam ERR_RADIUS_W = 24;
  localparam ERR_D_W = ERR_R_W + 1;  // radius - |y|^2, signed
  localparam ERR_PROD_W = BNQ_MIMO_W + ERR_D_W;
  localparam ERR_SHIFT_W = 5;
  localparam ERR_RINGS16 = 3;
  localparam ERR_RINGS64 = 9;
  localparam ERR_CMP_W = 48;  // thresholds shifted by up to 2 DEC_SHIFT = 30
  localparam ERR_DIFF_W = BNQ_MIMO_W + 1;  // decision minus output
  localparam ERR_DSQ_W = 2 * ERR_DIFF_W;
  localparam ERR_DIST_W = ERR_DSQ_W + 1;

  input wire clk;
  input wire [BNQ_FMT_W-1:0] err_fmt_s0;
  input wire err_rde_s0;  // ring radius in place of CMA_R
  input wire [ERR_RADIUS_W-1:0] err_cma_r_s0;
  input wire [3:0] err_dec_shift_s0;
  input wire [2*BNQ_MIMO_W-1:0] err_y_s0;  // I in the low half
  input wire [2*BNQ_SYM_W-1:0] err_d_s0;  // decision in the MIMO frame
  input wire err_dd_s6;  // decision-directed error for this slot
  output wire [ERR_DIST_W-1:0] err_dist_s3;  // |d - y|^2, squares of 13-bit values never set the top bit
  output wire [2*BNQ_ERR_W-1:0] err_e_s6;
  output wire [1:0] err_clip_s6;

  // STAGE 1: SQUARES
  reg signed  [BNQ_MIMO_W-1:0] err_yr_s1;
  reg signed  [BNQ_MIMO_W-1:0] err_yi_s1;
  reg signed  [  ERR_SQ_W-1:0] err_sqr_s1;
  reg signed  [  ERR_SQ_W-1:0] err_sqi_s1;
  wire signed [BNQ_MIMO_W-1:0] err_yr_s0;
  wire signed [BNQ_MIMO_W-1:0] err_yi_s0;

  assign err_yr_s0 = err_y_s0[BNQ_MIMO_W-1:0];
  assign err_yi_s0 = err_y_s0[2*BNQ_MIMO_W-1:BNQ_MIMO_W];

  reg [BNQ_FMT_W-1:0] err_fmt_s1;
  reg err_rde_s1;
  reg [ERR_RADIUS_W-1:0] err_cma_r_s1;
  reg [3:0] err_dec_shift_s1;

  always @(posedge clk) begin
    err_fmt_s1 <= err_fmt_s0;
    err_rde_s1 <= err_rde_s0;
    err_cma_r_s1 <= err_cma_r_s0;
    err_dec_shift_s1 <= err_dec_shift_s0;
    err_yr_s1 <= err_yr_s0;
    err_yi_s1 <= err_yi_s0;
    err_sqr_s1 <= err_yr_s0 * err_yr_s0;
    err_sqi_s1 <= err_yi_s0 * err_yi_s0;
  end

  // STAGE 2: MODULUS
  reg signed [  BNQ_MIMO_W-1:0] err_yr_s2;
  reg signed [  BNQ_MIMO_W-1:0] err_yi_s2;
  reg        [     ERR_R_W-1:0] err_r_s2;

  reg        [   BNQ_FMT_W-1:0] err_fmt_s2;
  reg                           err_rde_s2;
  reg        [ERR_RADIUS_W-1:0] err_cma_r_s2;
  reg        [             3:0] err_dec_shift_s2;

  always @(posedge clk) begin
    err_fmt_s2 <= err_fmt_s1;
    err_rde_s2 <= err_rde_s1;
    err_cma_r_s2 <= err_cma_r_s1;
    err_dec_shift_s2 <= err_dec_shift_s1;
    err_yr_s2 <= err_yr_s1;
    err_yi_s2 <= err_yi_s1;
    err_r_s2 <= {1'b0, err_sqr_s1} + {1'b0, err_sqi_s1};
  end

  // STAGE 3: RADIUS
  // The nearest ring is found from the midpoints between rings, and a tie takes the smaller ring.
  reg [ERR_CMP_W-1:0] err_mid16[0:ERR_RINGS16-2];
  reg [ERR_CMP_W-1:0] err_mid64[0:ERR_RINGS64-2];
  reg [ERR_CMP_W-1:0] err_ring16[0:ERR_RINGS16-1];
  reg [ERR_CMP_W-1:0] err_ring64[0:ERR_RINGS64-1];
  reg [ERR_RADIUS_W-1:0] err_radius;
  reg [ERR_CMP_W-1:0] err_r_wide;
  integer ring;

  always @* begin
    err_ring16[0] = 48'd2 << (2 * err_dec_shift_s2);
    err_ring16[1] = 48'd10 << (2 * err_dec_shift_s2);
    err_ring16[2] = 48'd18 << (2 * err_dec_shift_s2);
    err_ring64[0] = 48'd2 << (2 * err_dec_shift_s2);
    err_ring64[1] = 48'd10 << (2 * err_dec_shift_s2);
    err_ring64[2] = 48'd18 << (2 * err_dec_shift_s2);
    err_ring64[3] = 48'd26 << (2 * err_dec_shift_s2);
    err_ring64[4] = 48'd34 << (2 * err_dec_shift_s2);
    err_ring64[5] = 48'd50 << (2 * err_dec_shift_s2);
    err_ring64[6] = 48'd58 << (2 * err_dec_shift_s2);
    err_ring64[7] = 48'd74 << (2 * err_dec_shift_s2);
    err_ring64[8] = 48'd98 << (2 * err_dec_shift_s2);
    for (ring = 0; ring < ERR_RINGS16 - 1; ring = ring + 1) begin
      err_mid16[ring] = (err_ring16[ring] + err_ring16[ring+1]) >> 1;
    end
    for (ring = 0; ring < ERR_RINGS64 - 1; ring = ring + 1) begin
      err_mid64[ring] = (err_ring64[ring] + err_ring64[ring+1]) >> 1;
    end

    err_r_wide = {{(ERR_CMP_W - ERR_R_W) {1'b0}}, err_r_s2};
    if (!err_rde_s2) begin
      err_radius = err_cma_r_s2;
    end else if (err_fmt_s2 == BNQ_FMT_QAM16) begin
      err_radius = err_ring16[0][ERR_RADIUS_W-1:0];
      for (ring = 0; ring < ERR_RINGS16 - 1; ring = ring + 1) begin
        if (err_r_wide > err_mid16[ring]) err_radius = err_ring16[ring+1][ERR_RADIUS_W-1:0];
      end
    end else begin
      err_radius = err_ring64[0][ERR_RADIUS_W-1:0];
      for (ring = 0; ring < ERR_RINGS64 - 1; ring = ring + 1) begin
        if (err_r_wide > err_mid64[ring]) err_radius = err_ring64[ring+1][ERR_RADIUS_W-1:0];
      end
    end
  end

  reg signed [  BNQ_MIMO_W-1:0] err_yr_s3;
  reg signed [  BNQ_MIMO_W-1:0] err_yi_s3;
  reg        [     ERR_R_W-1:0] err_r_s3;
  reg        [ERR_RADIUS_W-1:0] err_radius_s3;

  reg        [             3:0] err_dec_shift_s3;
  reg        [             3:0] err_dec_shift_s4;

  always @(posedge clk) begin
    err_dec_shift_s3 <= err_dec_shift_s2;
    err_dec_shift_s4 <= err_dec_shift_s3;
    err_yr_s3 <= err_yr_s2;
    err_yi_s3 <= err_yi_s2;
    err_r_s3 <= err_r_s2;
    err_radius_s3 <= err_radius;
  end

  // STAGE 4: DISTANCE TO THE RADIUS
  reg signed [BNQ_MIMO_W-1:0] err_yr_s4;
  reg signed [BNQ_MIMO_W-1:0] err_yi_s4;
  reg signed [   ERR_D_W-1:0] err_d_s4;

  always @(posedge clk) begin
    err_yr_s4 <= err_yr_s3;
    err_yi_s4 <= err_yi_s3;
    err_d_s4  <= $signed({2'b00, err_radius_s3}) - $signed({1'b0, err_r_s3});
  end

  // STAGE 5: PRODUCT AND ROUNDING HALF
  reg signed [ ERR_PROD_W-1:0] err_pr_s5;
  reg signed [ ERR_PROD_W-1:0] err_pi_s5;
  reg        [ERR_SHIFT_W-1:0] err_shift_s5;
  wire       [ERR_SHIFT_W-1:0] err_shift;

  // rnd(x, s) is plain x for s <= 0, so DEC_SHIFT 0 and 1 give no shift.
  assign err_shift = (err_dec_shift_s4 > 4'd1) ? {err_dec_shift_s4, 1'b0} - 5'd2 : 5'd0;

  always @(posedge clk) begin
    err_pr_s5 <= err_yr_s4 * err_d_s4;
    err_pi_s5 <= err_yi_s4 * err_d_s4;
    err_shift_s5 <= err_shift;
  end

  reg signed  [ ERR_PROD_W-1:0] err_pr_s6;
  reg signed  [ ERR_PROD_W-1:0] err_pi_s6;
  reg         [ERR_SHIFT_W-1:0] err_shift_s6;
  wire signed [ ERR_PROD_W-1:0] err_half;

  assign err_half = (err_shift_s5 == 5'd0) ? {ERR_PROD_W{1'b0}} : $signed(
      {{(ERR_PROD_W - 1) {1'b0}}, 1'b1} << (err_shift_s5 - 5'd1)
  );

  always @(posedge clk) begin
    err_pr_s6 <= err_pr_s5 + err_half;
    err_pi_s6 <= err_pi_s5 + err_half;
    err_shift_s6 <= err_shift_s5;
  end

  // DECISION-DIRECTED DIFFERENCE AND DISTANCE
  wire signed [ BNQ_SYM_W-1:0] err_dr_s0;
  wire signed [ BNQ_SYM_W-1:0] err_di_s0;
  reg signed  [ERR_DIFF_W-1:0] err_ddr_q   [1:6];
  reg signed  [ERR_DIFF_W-1:0] err_ddi_q   [1:6];
  reg signed  [ ERR_DSQ_W-1:0] err_dsqr_s2;
  reg signed  [ ERR_DSQ_W-1:0] err_dsqi_s2;
  reg         [ERR_DIST_W-1:0] err_dist_q;
  integer                      dd_stage;

  assign err_dr_s0 = err_d_s0[BNQ_SYM_W-1:0];
  assign err_di_s0 = err_d_s0[2*BNQ_SYM_W-1:BNQ_SYM_W];

  always @(posedge clk) begin
    err_ddr_q[1] <= $signed(
        {err_dr_s0[BNQ_SYM_W-1], err_dr_s0}
    ) - $signed(
        {err_yr_s0[BNQ_MIMO_W-1], err_yr_s0}
    );
    err_ddi_q[1] <= $signed(
        {err_di_s0[BNQ_SYM_W-1], err_di_s0}
    ) - $signed(
        {err_yi_s0[BNQ_MIMO_W-1], err_yi_s0}
    );
    for (dd_stage = 2; dd_stage <= 6; dd_stage = dd_stage + 1) begin
      err_ddr_q[dd_stage] <= err_ddr_q[dd_stage-1];
      err_ddi_q[dd_stage] <= err_ddi_q[dd_stage-1];
    end
    err_dsqr_s2 <= err_ddr_q[1] * err_ddr_q[1];
    err_dsqi_s2 <= err_ddi_q[1] * err_ddi_q[1];
    err_dist_q  <= {1'b0, err_dsqr_s2} + {1'b0, err_dsqi_s2};
  end

  assign err_dist_s3 = err_dist_q;

  // SHIFT AND SATURATE
  localparam signed [ERR_PROD_W-1:0] ERR_MAX = (1 <<< (BNQ_ERR_W - 1)) - 1;
  localparam signed [ERR_PROD_W-1:0] ERR_MIN = -(1 <<< (BNQ_ERR_W - 1));
  wire signed [ERR_PROD_W-1:0] err_sr;
  wire signed [ERR_PROD_W-1:0] err_si;

  assign err_sr = err_pr_s6 >>> err_shift_s6;
  assign err_si = err_pi_s6 >>> err_shift_s6;

  wire [BNQ_ERR_W-1:0] err_blind_r;
  wire [BNQ_ERR_W-1:0] err_blind_i;
  wire [BNQ_ERR_W-1:0] err_dd_r;
  wire [BNQ_ERR_W-1:0] err_dd_i;

  assign err_blind_r = (err_sr > ERR_MAX) ? ERR_MAX[BNQ_ERR_W-1:0]
      : (err_sr < ERR_MIN) ? ERR_MIN[BNQ_ERR_W-1:0] : err_sr[BNQ_ERR_W-1:0];
  assign err_blind_i = (err_si > ERR_MAX) ? ERR_MAX[BNQ_ERR_W-1:0]
      : (err_si < ERR_MIN) ? ERR_MIN[BNQ_ERR_W-1:0] : err_si[BNQ_ERR_W-1:0];

  // A difference of two 12-bit values always fits the 16-bit error, so sat16 never clips here.
  assign err_dd_r = {{(BNQ_ERR_W - ERR_DIFF_W) {err_ddr_q[6][ERR_DIFF_W-1]}}, err_ddr_q[6]};
  assign err_dd_i = {{(BNQ_ERR_W - ERR_DIFF_W) {err_ddi_q[6][ERR_DIFF_W-1]}}, err_ddi_q[6]};

  assign err_e_s6[BNQ_ERR_W-1:0] = err_dd_s6 ? err_dd_r : err_blind_r;
  assign err_e_s6[2*BNQ_ERR_W-1:BNQ_ERR_W] = err_dd_s6 ? err_dd_i : err_blind_i;
  assign err_clip_s6[0] = !err_dd_s6 && ((err_sr > ERR_MAX) || (err_sr < ERR_MIN));
  assign err_clip_s6[1] = !err_dd_s6 && ((err_si > ERR_MAX) || (err_si < ERR_MIN));

endmodule

// Bias, rounding shift, saturation and activation for the four neurons of one group.
module bnq_mlp_post (
    clk,
    mlp_gather,
    mlp_bias,
    mlp_shift,
    mlp_round,
    mlp_output,
    mlp_htanh,
    mlp_mask,
    mlp_act,
    mlp_corr,
    mlp_clip
);

  `include "bnq_defs.vh"

  localparam SUM_W = 21;
  localparam ACC_W = BNQ_MLP_ACC_W;
  localparam SHIFT_W = 5;

  input wire clk;
  input wire [BNQ_TILE_OUT*SUM_W-1:0] mlp_gather;
  input wire [BNQ_TILE_OUT*BNQ_BIAS_W-1:0] mlp_bias;
  input wire [SHIFT_W-1:0] mlp_shift;
  input wire [ACC_W-1:0] mlp_round;
  input wire mlp_output;
  input wire mlp_htanh;
  input wire [BNQ_TILE_OUT-1:0] mlp_mask;
  output wire [BNQ_TILE_OUT*BNQ_INT8_W-1:0] mlp_act;
  output wire [BNQ_TILE_OUT*BNQ_CORR_W-1:0] mlp_corr;
  output wire [BNQ_TILE_OUT-1:0] mlp_clip;
  localparam signed [ACC_W-1:0] INT8_MAX = 127;
  localparam signed [ACC_W-1:0] INT8_MIN = -128;
  localparam signed [ACC_W-1:0] CORR_MAX = 2047;
  localparam signed [ACC_W-1:0] CORR_MIN = -2048;
  localparam signed [7:0] HTANH_MAX = BNQ_HTANH_MAX;
  localparam signed [7:0] HTANH_MIN = -BNQ_HTANH_MAX;

  // GATHERED SUMS
  reg [BNQ_TILE_OUT*SUM_W-1:0] mlp_sum_s1;

  always @(posedge clk) begin
    mlp_sum_s1 <= mlp_gather;
  end

  // BIAS AND ROUNDING
  // The sum stays below 2^20 and the bias below 2^23, so adding 2^30 for a shift of 31 cannot wrap.
  reg [ACC_W*BNQ_TILE_OUT-1:0] mlp_acc_s2;
  integer neuron;

  always @(posedge clk) begin
    for (neuron = 0; neuron < BNQ_TILE_OUT; neuron = neuron + 1) begin
      mlp_acc_s2[neuron*ACC_W+:ACC_W] <=
          {{(ACC_W - SUM_W) {mlp_sum_s1[neuron*SUM_W+SUM_W-1]}}, mlp_sum_s1[neuron*SUM_W+:SUM_W]} +
          {{(ACC_W - BNQ_BIAS_W) {mlp_bias[neuron*BNQ_BIAS_W+BNQ_BIAS_W-1]}},
           mlp_bias[neuron*BNQ_BIAS_W+:BNQ_BIAS_W]} + mlp_round;
    end
  end

  // SHIFT, SATURATE AND ACTIVATE
  reg [31:0] mlp_act_s3;
  reg [47:0] mlp_corr_s3;
  reg [ 3:0] mlp_clip_s3;

  genvar lane;
  generate
    for (lane = 0; lane < BNQ_TILE_OUT; lane = lane + 1) begin : g_lane
      wire signed [ACC_W-1:0] mlp_shifted = $signed(mlp_acc_s2[lane*ACC_W+:ACC_W]) >>> mlp_shift;
      wire mlp_high8 = mlp_shifted > INT8_MAX;
      wire mlp_low8 = mlp_shifted < INT8_MIN;
      wire mlp_high12 = mlp_shifted > CORR_MAX;
      wire mlp_low12 = mlp_shifted < CORR_MIN;
      wire signed [7:0] mlp_narrow = mlp_high8 ? 8'sd127 : mlp_low8 ? -8'sd128 : mlp_shifted[7:0];
      wire signed [7:0] mlp_tanh = (mlp_narrow > HTANH_MAX) ? HTANH_MAX :
          (mlp_narrow < HTANH_MIN) ? HTANH_MIN : mlp_narrow;
      wire signed [7:0] mlp_relu = mlp_narrow[7] ? 8'sd0 : mlp_narrow;
      wire signed [BNQ_CORR_W-1:0] mlp_wide = mlp_high12 ? 12'sd2047 :
          mlp_low12 ? -12'sd2048 : mlp_shifted[BNQ_CORR_W-1:0];

      always @(posedge clk) begin
        mlp_act_s3[lane*8+:8] <= !mlp_mask[lane] ? 8'sd0 : mlp_htanh ? mlp_tanh : mlp_relu;
        mlp_corr_s3[lane*BNQ_CORR_W+:BNQ_CORR_W] <= mlp_wide;
        mlp_clip_s3[lane] <= mlp_mask[lane] && (mlp_output ? (mlp_high12 || mlp_low12) : (mlp_high8 || mlp_low8));
      end
    end
  endgenerate

  assign mlp_act  = mlp_act_s3;
  assign mlp_corr = mlp_corr_s3;
  assign mlp_clip = mlp_clip_s3;

endmodule

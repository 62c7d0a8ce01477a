// Rounding shift of one rotated component by the trigonometric scale.
module bnq_cpr_round (
    round_sum,
    round_value
);

  `include "bnq_defs.vh"

  parameter SUM_W = 25;
  parameter OUT_W = BNQ_SYM_W;

  localparam [SUM_W-1:0] RND_HALF = 1 << (BNQ_TRIG_SHIFT - 1);

  input wire signed [SUM_W-1:0] round_sum;
  output wire signed [OUT_W-1:0] round_value;

  wire signed [SUM_W-1:0] round_half = round_sum + $signed(RND_HALF);

  assign round_value = round_half[BNQ_TRIG_SHIFT+:OUT_W];

endmodule

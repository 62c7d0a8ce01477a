// Rounding shift and 12-bit saturation of one rotated component.
module bnq_cpr_requant (
    requant_sum,
    requant_value,
    requant_clip
);

  `include "bnq_defs.vh"

  parameter SUM_W = 25;

  localparam RND_W = SUM_W - BNQ_TRIG_SHIFT;
  localparam signed [RND_W-1:0] SYM_MAX = (1 << (BNQ_SYM_W - 1)) - 1;
  localparam signed [RND_W-1:0] SYM_MIN = -(1 << (BNQ_SYM_W - 1));

  input wire signed [SUM_W-1:0] requant_sum;
  output wire [BNQ_SYM_W-1:0] requant_value;
  output wire requant_clip;

  wire signed [RND_W-1:0] requant_rnd;

  bnq_cpr_round #(
      .SUM_W(SUM_W),
      .OUT_W(RND_W)
  ) u_round (
      .round_sum  (requant_sum),
      .round_value(requant_rnd)
  );

  wire requant_high = requant_rnd > SYM_MAX;
  wire requant_low = requant_rnd < SYM_MIN;

  assign requant_clip = requant_high | requant_low;
  assign requant_value = requant_high ? SYM_MAX[BNQ_SYM_W-1:0] :
      requant_low ? SYM_MIN[BNQ_SYM_W-1:0] : requant_rnd[BNQ_SYM_W-1:0];

endmodule

// Rounding shift and 12-bit saturation of one rotated component.
module bnq_cpr_requant #(
    parameter SUM_W = 25
) (
    input  wire signed [SUM_W-1:0] requant_sum,
    output wire        [     11:0] requant_value,
    output wire                    requant_clip
);

  `include "bnq_defs.vh"

  localparam RND_W = SUM_W - BNQ_TRIG_SHIFT;
  localparam [SUM_W-1:0] RND_HALF = 1 << (BNQ_TRIG_SHIFT - 1);
  localparam signed [RND_W-1:0] SYM_MAX = (1 << (BNQ_SYM_W - 1)) - 1;
  localparam signed [RND_W-1:0] SYM_MIN = -(1 << (BNQ_SYM_W - 1));

  wire signed [SUM_W-1:0] requant_half = requant_sum + $signed(RND_HALF);
  wire signed [RND_W-1:0] requant_rnd = requant_half[SUM_W-1:BNQ_TRIG_SHIFT];
  wire requant_high = requant_rnd > SYM_MAX;
  wire requant_low = requant_rnd < SYM_MIN;

  assign requant_clip = requant_high | requant_low;
  assign requant_value = requant_high ? SYM_MAX[BNQ_SYM_W-1:0] :
      requant_low ? SYM_MIN[BNQ_SYM_W-1:0] : requant_rnd[BNQ_SYM_W-1:0];

endmodule

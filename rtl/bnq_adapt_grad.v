// Block gradients of the adaptation: error times conjugate regressor, summed over each block.
module bnq_adapt_grad #(
    parameter GRAD_W     = 36,
    parameter TAPS       = 15,  // taps built per filter
    parameter GROUP_TAPS = 4    // gradient taps behind one bit of the valid and first flags
) (
    clk,
    grad_valid_s8,
    grad_first_s8,
    grad_e_s7,
    grad_regr_s7,
    grad_sum
);

  `include "bnq_defs.vh"

  localparam GRAD_REALS = BNQ_FILTERS * TAPS * 2;
  localparam GRAD_REGR_W = TAPS * BNQ_POLS * 2 * BNQ_AGC_W;
  localparam GRAD_PROD_W = BNQ_ERR_W + BNQ_AGC_W;
  localparam GRAD_GROUPS = (BNQ_FILTERS * TAPS + GROUP_TAPS - 1) / GROUP_TAPS;

  input wire clk;
  input wire [GRAD_GROUPS-1:0] grad_valid_s8;  // equal copies, one per group of taps
  input wire [GRAD_GROUPS-1:0] grad_first_s8;  // the slot starts a block
  input wire [BNQ_POLS*2*BNQ_ERR_W-1:0] grad_e_s7;
  input wire [GRAD_REGR_W-1:0] grad_regr_s7;
  output wire [GRAD_REALS*GRAD_W-1:0] grad_sum;

  // STAGE 8: PRODUCTS
  // G_qp[k] adds e_q conj(x_p[2m + 7 - k]) over the block.
  genvar q;
  genvar p;
  genvar k;
  generate
    for (q = 0; q < BNQ_POLS; q = q + 1) begin : g_grad_out
      for (p = 0; p < BNQ_POLS; p = p + 1) begin : g_grad_in
        for (k = 0; k < TAPS; k = k + 1) begin : g_grad_tap
          localparam GRAD_RE = ((2 * q + p) * TAPS + k) * 2;
          localparam GRAD_E = q * 2 * BNQ_ERR_W;
          localparam GRAD_X = (2 * k + p) * 2 * BNQ_AGC_W;
          localparam GRAD_GROUP = ((2 * q + p) * TAPS + k) / GROUP_TAPS;
          wire signed [BNQ_ERR_W-1:0] grad_er;
          wire signed [BNQ_ERR_W-1:0] grad_ei;
          wire signed [BNQ_AGC_W-1:0] grad_xr;
          wire signed [BNQ_AGC_W-1:0] grad_xi;
          reg signed [GRAD_PROD_W-1:0] grad_rr_s8;
          reg signed [GRAD_PROD_W-1:0] grad_ii_s8;
          reg signed [GRAD_PROD_W-1:0] grad_ir_s8;
          reg signed [GRAD_PROD_W-1:0] grad_ri_s8;
          wire signed [GRAD_W-1:0] grad_rr;
          wire signed [GRAD_W-1:0] grad_ii;
          wire signed [GRAD_W-1:0] grad_ir;
          wire signed [GRAD_W-1:0] grad_ri;
          wire signed [GRAD_W-1:0] grad_slot_re;  // products of this slot
          wire signed [GRAD_W-1:0] grad_slot_im;
          wire signed [GRAD_W-1:0] grad_next_re;  // block sum with this slot
          wire signed [GRAD_W-1:0] grad_next_im;
          reg signed [GRAD_W-1:0] grad_re_q;
          reg signed [GRAD_W-1:0] grad_im_q;

          assign grad_er = grad_e_s7[GRAD_E+:BNQ_ERR_W];
          assign grad_ei = grad_e_s7[GRAD_E+BNQ_ERR_W+:BNQ_ERR_W];
          assign grad_xr = grad_regr_s7[GRAD_X+:BNQ_AGC_W];
          assign grad_xi = grad_regr_s7[GRAD_X+BNQ_AGC_W+:BNQ_AGC_W];

          always @(posedge clk) begin
            grad_rr_s8 <= grad_er * grad_xr;
            grad_ii_s8 <= grad_ei * grad_xi;
            grad_ir_s8 <= grad_ei * grad_xr;
            grad_ri_s8 <= grad_er * grad_xi;
          end

          // STAGE 9: BLOCK SUM
          // The first slot of a block loads its own products through a select after the adder. A
          // select on the adder's input put the fan-out of the first flag in front of the carry chain.
          assign grad_rr = {{(GRAD_W - GRAD_PROD_W) {grad_rr_s8[GRAD_PROD_W-1]}}, grad_rr_s8};
          assign grad_ii = {{(GRAD_W - GRAD_PROD_W) {grad_ii_s8[GRAD_PROD_W-1]}}, grad_ii_s8};
          assign grad_ir = {{(GRAD_W - GRAD_PROD_W) {grad_ir_s8[GRAD_PROD_W-1]}}, grad_ir_s8};
          assign grad_ri = {{(GRAD_W - GRAD_PROD_W) {grad_ri_s8[GRAD_PROD_W-1]}}, grad_ri_s8};
          assign grad_slot_re = grad_rr + grad_ii;
          assign grad_slot_im = grad_ir - grad_ri;
          assign grad_next_re = grad_re_q + grad_slot_re;
          assign grad_next_im = grad_im_q + grad_slot_im;

          always @(posedge clk) begin
            if (grad_valid_s8[GRAD_GROUP]) begin
              grad_re_q <= grad_first_s8[GRAD_GROUP] ? grad_slot_re : grad_next_re;
              grad_im_q <= grad_first_s8[GRAD_GROUP] ? grad_slot_im : grad_next_im;
            end
          end

          assign grad_sum[GRAD_RE*GRAD_W+:GRAD_W] = grad_re_q;
          assign grad_sum[(GRAD_RE+1)*GRAD_W+:GRAD_W] = grad_im_q;
        end
      end
    end
  endgenerate

endmodule

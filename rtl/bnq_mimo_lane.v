// One symbol lane of the MIMO butterfly: 4 x TAPS complex products and four adder trees.
module bnq_mimo_lane #(
    parameter TAPS = 15  // taps built per filter, the central ones of the window
) (
    clk,
    mimo_win_s1,
    mimo_taps_s1,
    mimo_lane_y_s5,
    mimo_lane_clip_s5
);

  `include "bnq_defs.vh"

  localparam LANE_GROUP_W = BNQ_POLS * 2 * BNQ_AGC_W;
  localparam LANE_FILTERS = BNQ_POLS * BNQ_POLS;
  localparam LANE_WIN_W = TAPS * LANE_GROUP_W;
  localparam LANE_TAPS_W = LANE_FILTERS * TAPS * 2 * BNQ_TAP_W;

  input wire clk;
  input wire [LANE_WIN_W-1:0] mimo_win_s1;
  input wire [LANE_TAPS_W-1:0] mimo_taps_s1;
  output wire [BNQ_POLS*2*BNQ_MIMO_W-1:0] mimo_lane_y_s5;
  output wire [BNQ_POLS*2-1:0] mimo_lane_clip_s5;

  localparam LANE_TERMS = BNQ_POLS * TAPS;  // complex products for one output polarization
  localparam LANE_PROD_W = BNQ_AGC_W + BNQ_TAP_W;
  localparam LANE_ACC_W = 28;
  localparam LANE_PAIRS = (LANE_TERMS + 1) / 2;  // 15
  localparam LANE_ITEMS = LANE_PAIRS + 1;  // pairs and the rounding term
  localparam LANE_FAN = 4;  // inputs of a two-level add
  localparam LANE_PER_QUAD_MIN = 3;
  localparam LANE_PER_QUAD_FIT = (LANE_ITEMS + LANE_FAN - 1) / LANE_FAN;
  localparam LANE_PER_QUAD = (LANE_PER_QUAD_FIT > LANE_PER_QUAD_MIN) ? LANE_PER_QUAD_FIT
      : LANE_PER_QUAD_MIN;  // 4
  localparam LANE_QUADS = (LANE_ITEMS + LANE_PER_QUAD - 1) / LANE_PER_QUAD;  // 4
  localparam LANE_OUT_W = LANE_ACC_W - BNQ_TAP_FRAC;
  localparam signed [LANE_ACC_W-1:0] LANE_HALF = 1 <<< (BNQ_TAP_FRAC - 1);
  localparam signed [LANE_OUT_W-1:0] LANE_YMAX = (1 <<< (BNQ_MIMO_W - 1)) - 1;
  localparam signed [LANE_OUT_W-1:0] LANE_YMIN = -(1 <<< (BNQ_MIMO_W - 1));

  // STAGE 2: PRODUCTS
  // Tap k multiplies lane window sample TAPS - 1 - k. With all 15 taps that is h_qp[k] times
  // x_p[2m + 7 - k].
  wire signed [LANE_PROD_W-1:0] lane_rr_s2[0:BNQ_POLS*LANE_TERMS-1];
  wire signed [LANE_PROD_W-1:0] lane_ii_s2[0:BNQ_POLS*LANE_TERMS-1];
  wire signed [LANE_PROD_W-1:0] lane_ri_s2[0:BNQ_POLS*LANE_TERMS-1];
  wire signed [LANE_PROD_W-1:0] lane_ir_s2[0:BNQ_POLS*LANE_TERMS-1];

  genvar q;
  genvar p;
  genvar k;
  generate
    for (q = 0; q < BNQ_POLS; q = q + 1) begin : g_out
      for (p = 0; p < BNQ_POLS; p = p + 1) begin : g_in
        for (k = 0; k < TAPS; k = k + 1) begin : g_tap
          localparam LANE_TERM = q * LANE_TERMS + p * TAPS + k;
          localparam LANE_TAP_BASE = (TAPS * (BNQ_POLS * q + p) + k) * 2 * BNQ_TAP_W;
          localparam LANE_X_BASE = (TAPS - 1 - k) * LANE_GROUP_W + 2 * p * BNQ_AGC_W;
          wire signed [  BNQ_TAP_W-1:0] lane_hr;
          wire signed [  BNQ_TAP_W-1:0] lane_hi;
          wire signed [  BNQ_AGC_W-1:0] lane_xr;
          wire signed [  BNQ_AGC_W-1:0] lane_xi;
          reg signed  [LANE_PROD_W-1:0] lane_rr_q;
          reg signed  [LANE_PROD_W-1:0] lane_ii_q;
          reg signed  [LANE_PROD_W-1:0] lane_ri_q;
          reg signed  [LANE_PROD_W-1:0] lane_ir_q;

          assign lane_hr = mimo_taps_s1[LANE_TAP_BASE+:BNQ_TAP_W];
          assign lane_hi = mimo_taps_s1[LANE_TAP_BASE+BNQ_TAP_W+:BNQ_TAP_W];
          assign lane_xr = mimo_win_s1[LANE_X_BASE+:BNQ_AGC_W];
          assign lane_xi = mimo_win_s1[LANE_X_BASE+BNQ_AGC_W+:BNQ_AGC_W];

          always @(posedge clk) begin
            lane_rr_q <= lane_hr * lane_xr;
            lane_ii_q <= lane_hi * lane_xi;
            lane_ri_q <= lane_hr * lane_xi;
            lane_ir_q <= lane_hi * lane_xr;
          end

          assign lane_rr_s2[LANE_TERM] = lane_rr_q;
          assign lane_ii_s2[LANE_TERM] = lane_ii_q;
          assign lane_ri_s2[LANE_TERM] = lane_ri_q;
          assign lane_ir_s2[LANE_TERM] = lane_ir_q;
        end
      end
    end
  endgenerate

  // STAGE 3: COMPLEX COMBINE AND PAIRS
  reg signed [LANE_ACC_W-1:0] lane_re_s3[0:BNQ_POLS*LANE_PAIRS-1];
  reg signed [LANE_ACC_W-1:0] lane_im_s3[0:BNQ_POLS*LANE_PAIRS-1];

  genvar pair;
  generate
    for (q = 0; q < BNQ_POLS; q = q + 1) begin : g_pair_out
      for (pair = 0; pair < LANE_PAIRS; pair = pair + 1) begin : g_pair
        localparam LANE_TERM = q * LANE_TERMS + 2 * pair;
        wire signed [LANE_ACC_W-1:0] lane_rr0;
        wire signed [LANE_ACC_W-1:0] lane_ii0;
        wire signed [LANE_ACC_W-1:0] lane_ri0;
        wire signed [LANE_ACC_W-1:0] lane_ir0;
        wire signed [LANE_ACC_W-1:0] lane_rr1;
        wire signed [LANE_ACC_W-1:0] lane_ii1;
        wire signed [LANE_ACC_W-1:0] lane_ri1;
        wire signed [LANE_ACC_W-1:0] lane_ir1;

        assign lane_rr0 = {
          {(LANE_ACC_W - LANE_PROD_W) {lane_rr_s2[LANE_TERM][LANE_PROD_W-1]}}, lane_rr_s2[LANE_TERM]
        };
        assign lane_ii0 = {
          {(LANE_ACC_W - LANE_PROD_W) {lane_ii_s2[LANE_TERM][LANE_PROD_W-1]}}, lane_ii_s2[LANE_TERM]
        };
        assign lane_ri0 = {
          {(LANE_ACC_W - LANE_PROD_W) {lane_ri_s2[LANE_TERM][LANE_PROD_W-1]}}, lane_ri_s2[LANE_TERM]
        };
        assign lane_ir0 = {
          {(LANE_ACC_W - LANE_PROD_W) {lane_ir_s2[LANE_TERM][LANE_PROD_W-1]}}, lane_ir_s2[LANE_TERM]
        };
        assign lane_rr1 = {
          {(LANE_ACC_W - LANE_PROD_W) {lane_rr_s2[LANE_TERM+1][LANE_PROD_W-1]}},
          lane_rr_s2[LANE_TERM+1]
        };
        assign lane_ii1 = {
          {(LANE_ACC_W - LANE_PROD_W) {lane_ii_s2[LANE_TERM+1][LANE_PROD_W-1]}},
          lane_ii_s2[LANE_TERM+1]
        };
        assign lane_ri1 = {
          {(LANE_ACC_W - LANE_PROD_W) {lane_ri_s2[LANE_TERM+1][LANE_PROD_W-1]}},
          lane_ri_s2[LANE_TERM+1]
        };
        assign lane_ir1 = {
          {(LANE_ACC_W - LANE_PROD_W) {lane_ir_s2[LANE_TERM+1][LANE_PROD_W-1]}},
          lane_ir_s2[LANE_TERM+1]
        };

        always @(posedge clk) begin
          lane_re_s3[q*LANE_PAIRS+pair] <= (lane_rr0 - lane_ii0) + (lane_rr1 - lane_ii1);
          lane_im_s3[q*LANE_PAIRS+pair] <= (lane_ri0 + lane_ir0) + (lane_ri1 + lane_ir1);
        end
      end
    end
  endgenerate

  // STAGE 4: QUADS, ROUNDING HALF IN THE LAST
  // A quad adds at least three items, so that a lane built with fewer taps keeps both adder levels
  // of stages 4 and 5. Unused inputs of a quad or of the sum are zero.
  reg signed [LANE_ACC_W-1:0] lane_re_s4[0:BNQ_POLS*LANE_QUADS-1];
  reg signed [LANE_ACC_W-1:0] lane_im_s4[0:BNQ_POLS*LANE_QUADS-1];

  genvar quad;
  genvar item;
  generate
    for (q = 0; q < BNQ_POLS; q = q + 1) begin : g_quad_out
      for (quad = 0; quad < LANE_QUADS; quad = quad + 1) begin : g_quad
        wire signed [LANE_ACC_W-1:0] lane_re_item[0:LANE_FAN-1];
        wire signed [LANE_ACC_W-1:0] lane_im_item[0:LANE_FAN-1];

        for (item = 0; item < LANE_FAN; item = item + 1) begin : g_item
          localparam LANE_ITEM = quad * LANE_PER_QUAD + item;
          if (item < LANE_PER_QUAD && LANE_ITEM < LANE_PAIRS) begin : g_pair
            assign lane_re_item[item] = lane_re_s3[q*LANE_PAIRS+LANE_ITEM];
            assign lane_im_item[item] = lane_im_s3[q*LANE_PAIRS+LANE_ITEM];
          end else if (item < LANE_PER_QUAD && LANE_ITEM == LANE_PAIRS) begin : g_half
            assign lane_re_item[item] = LANE_HALF;
            assign lane_im_item[item] = LANE_HALF;
          end else begin : g_zero
            assign lane_re_item[item] = {LANE_ACC_W{1'b0}};
            assign lane_im_item[item] = {LANE_ACC_W{1'b0}};
          end
        end

        always @(posedge clk) begin
          lane_re_s4[q*LANE_QUADS+quad] <= (lane_re_item[0] + lane_re_item[1])
              + (lane_re_item[2] + lane_re_item[3]);
          lane_im_s4[q*LANE_QUADS+quad] <= (lane_im_item[0] + lane_im_item[1])
              + (lane_im_item[2] + lane_im_item[3]);
        end
      end
    end
  endgenerate

  // STAGE 5: SUM
  reg signed [LANE_ACC_W-1:0] lane_re_s5[0:BNQ_POLS-1];
  reg signed [LANE_ACC_W-1:0] lane_im_s5[0:BNQ_POLS-1];

  genvar part;
  generate
    for (q = 0; q < BNQ_POLS; q = q + 1) begin : g_sum
      wire signed [LANE_ACC_W-1:0] lane_re_part[0:LANE_FAN-1];
      wire signed [LANE_ACC_W-1:0] lane_im_part[0:LANE_FAN-1];

      for (part = 0; part < LANE_FAN; part = part + 1) begin : g_part
        if (part < LANE_QUADS) begin : g_quad
          assign lane_re_part[part] = lane_re_s4[q*LANE_QUADS+part];
          assign lane_im_part[part] = lane_im_s4[q*LANE_QUADS+part];
        end else begin : g_zero
          assign lane_re_part[part] = {LANE_ACC_W{1'b0}};
          assign lane_im_part[part] = {LANE_ACC_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        lane_re_s5[q] <= (lane_re_part[0] + lane_re_part[1]) + (lane_re_part[2] + lane_re_part[3]);
        lane_im_s5[q] <= (lane_im_part[0] + lane_im_part[1]) + (lane_im_part[2] + lane_im_part[3]);
      end
    end
  endgenerate

  // ROUND AND SATURATE
  // The rounding half was added in the tree, so only the shift and the clip remain.
  genvar comp;
  generate
    for (q = 0; q < BNQ_POLS; q = q + 1) begin : g_clip_out
      for (comp = 0; comp < 2; comp = comp + 1) begin : g_clip
        wire signed [LANE_OUT_W-1:0] lane_shifted;

        assign lane_shifted = (comp == 0) ? lane_re_s5[q][LANE_ACC_W-1:BNQ_TAP_FRAC]
                                          : lane_im_s5[q][LANE_ACC_W-1:BNQ_TAP_FRAC];

        wire lane_high;
        wire lane_low;

        assign lane_high = lane_shifted > LANE_YMAX;
        assign lane_low = lane_shifted < LANE_YMIN;
        assign mimo_lane_y_s5[(2*q+comp)*BNQ_MIMO_W+:BNQ_MIMO_W] =
            lane_high ? LANE_YMAX[BNQ_MIMO_W-1:0]
          : lane_low ? LANE_YMIN[BNQ_MIMO_W-1:0] : lane_shifted[BNQ_MIMO_W-1:0];
        assign mimo_lane_clip_s5[2*q+comp] = lane_high | lane_low;
      end
    end
  endgenerate

endmodule

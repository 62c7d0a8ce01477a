// Blind phase search distances of one symbol at its test phases.
module bnq_cpr_metric #(
    parameter PHASES = 64  // phases 0 to PHASES-1 are built
) (
    clk,
    sym_re,
    sym_im,
    dec_shift,
    fmt,
    sym_dist
);

  `include "bnq_defs.vh"

  input wire clk;
  input wire [BNQ_SYM_W-1:0] sym_re;
  input wire [BNQ_SYM_W-1:0] sym_im;
  input wire [3:0] dec_shift;
  input wire [BNQ_FMT_W-1:0] fmt;
  output wire [PHASES*BNQ_DIST_W-1:0] sym_dist;

  `include "bnq_trig.vh"

  localparam PROD_W = BNQ_SYM_W + BNQ_TRIG_W;
  localparam SUM_W = PROD_W + 1;
  localparam ROT_W = 13;  // rotated test point, never saturated
  localparam ERR_W = 14;
  localparam NORM_W = 11;  // error magnitude scaled to a fixed decision unit
  localparam SQ_W = 2 * NORM_W + 1;
  localparam NORM_SHIFT = 12;
  localparam [SUM_W-1:0] RND_HALF = 1 << (BNQ_TRIG_SHIFT - 1);
  localparam [BNQ_DIST_W-1:0] DIST_MAX = {BNQ_DIST_W{1'b1}};
  localparam GROUP_PHASES = 8;  // test phases behind one input register
  localparam GROUPS = (PHASES + GROUP_PHASES - 1) / GROUP_PHASES;
  localparam GROUP_W = 2 * BNQ_SYM_W + 4 + BNQ_FMT_W;

  // INPUT REGISTERS
  // The symbol and its settings are registered once per group of phases, so that the input is not
  // spread over every rotation in one cycle. The registers of the groups are equal and kept apart to
  // hold each one near its own phases. The decision error and the scaling share a stage to keep the
  // unit at 4 cycles.
  wire [GROUPS*GROUP_W-1:0] in_group;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      (* keep = "true" *) reg [BNQ_SYM_W-1:0] in_re_q;
      (* keep = "true" *) reg [BNQ_SYM_W-1:0] in_im_q;
      (* keep = "true" *) reg [3:0] in_dec_q;
      (* keep = "true" *) reg [BNQ_FMT_W-1:0] in_fmt_q;

      always @(posedge clk) begin
        in_re_q  <= sym_re;
        in_im_q  <= sym_im;
        in_dec_q <= dec_shift;
        in_fmt_q <= fmt;
      end

      assign in_group[group*GROUP_W+:GROUP_W] = {in_fmt_q, in_dec_q, in_im_q, in_re_q};
    end
  endgenerate

  genvar phase;
  generate
    for (phase = 0; phase < PHASES; phase = phase + 1) begin : g_phase
      localparam GROUP = phase / GROUP_PHASES;
      localparam [BNQ_TRIG_IDX_W-1:0] INDEX = (4 * phase - 128) & 10'h3ff;
      localparam [2*BNQ_TRIG_W-1:0] TRIG = bnq_trig(INDEX);
      localparam signed [BNQ_TRIG_W-1:0] COS = TRIG[0+:BNQ_TRIG_W];
      localparam signed [BNQ_TRIG_W-1:0] SIN = TRIG[BNQ_TRIG_W+:BNQ_TRIG_W];

      wire        [BNQ_SYM_W-1:0] in_re = in_group[GROUP*GROUP_W+:BNQ_SYM_W];
      wire        [BNQ_SYM_W-1:0] in_im = in_group[GROUP*GROUP_W+BNQ_SYM_W+:BNQ_SYM_W];
      wire        [          3:0] in_dec = in_group[GROUP*GROUP_W+2*BNQ_SYM_W+:4];
      wire        [BNQ_FMT_W-1:0] in_fmt = in_group[GROUP*GROUP_W+2*BNQ_SYM_W+4+:BNQ_FMT_W];

      // TEST ROTATION
      wire signed [    SUM_W-1:0] rot_re;
      wire signed [    SUM_W-1:0] rot_im;
      reg signed  [    ROT_W-1:0] m1_re_q;
      reg signed  [    ROT_W-1:0] m1_im_q;
      reg         [          3:0] m1_dec_q;
      reg         [BNQ_FMT_W-1:0] m1_fmt_q;

      assign rot_re = $signed(in_re) * COS - $signed(in_im) * SIN + $signed(RND_HALF);
      assign rot_im = $signed(in_re) * SIN + $signed(in_im) * COS + $signed(RND_HALF);

      always @(posedge clk) begin
        m1_re_q  <= rot_re[BNQ_TRIG_SHIFT+:ROT_W];
        m1_im_q  <= rot_im[BNQ_TRIG_SHIFT+:ROT_W];
        m1_dec_q <= in_dec;
        m1_fmt_q <= in_fmt;
      end

      // Outer decision bound M A and outer level (M-1) A of the format.
      reg signed [ERR_W-1:0] m1_bound;
      reg signed [ERR_W-1:0] m1_outer;

      always @* begin
        case (m1_fmt_q)
          BNQ_FMT_QAM16: begin
            m1_bound = 14'sd4 <<< m1_dec_q;
            m1_outer = 14'sd3 <<< m1_dec_q;
          end
          BNQ_FMT_QAM64: begin
            m1_bound = 14'sd8 <<< m1_dec_q;
            m1_outer = 14'sd7 <<< m1_dec_q;
          end
          default: begin
            m1_bound = 14'sd2 <<< m1_dec_q;
            m1_outer = 14'sd1 <<< m1_dec_q;
          end
        endcase
      end

      // DECISION ERROR
      reg signed [ERR_W-1:0] err_inner[0:1];
      reg signed [ERR_W-1:0] err_point[0:1];
      reg signed [ERR_W-1:0] point[0:1];
      integer comp;

      always @* begin
        point[0] = {m1_re_q[ROT_W-1], m1_re_q};
        point[1] = {m1_im_q[ROT_W-1], m1_im_q};
        for (comp = 0; comp < 2; comp = comp + 1) begin
          // Inside the outer levels the error is the offset from the centre of the decision cell.
          case (m1_dec_q)
            4'd5:
            err_inner[comp] = {{(ERR_W - 6) {~point[comp][5]}}, ~point[comp][5], point[comp][4:0]};
            4'd6:
            err_inner[comp] = {{(ERR_W - 7) {~point[comp][6]}}, ~point[comp][6], point[comp][5:0]};
            4'd7:
            err_inner[comp] = {{(ERR_W - 8) {~point[comp][7]}}, ~point[comp][7], point[comp][6:0]};
            4'd8:
            err_inner[comp] = {{(ERR_W - 9) {~point[comp][8]}}, ~point[comp][8], point[comp][7:0]};
            default:
            err_inner[comp] = {{(ERR_W - 10) {~point[comp][9]}}, ~point[comp][9], point[comp][8:0]};
          endcase
          if (point[comp] >= m1_bound) begin
            err_point[comp] = point[comp] - m1_outer;
          end else if (point[comp] < -m1_bound) begin
            err_point[comp] = point[comp] + m1_outer;
          end else begin
            err_point[comp] = err_inner[comp];
          end
        end
      end

      // MAGNITUDE AND SCALING
      reg [ERR_W-1:0] mag[0:1];
      reg [NORM_W-1:0] m3_norm_q[0:1];
      reg m3_big_q;
      reg [1:0] big;

      always @* begin
        for (comp = 0; comp < 2; comp = comp + 1) begin
          mag[comp] = err_point[comp][ERR_W-1] ? -err_point[comp] : err_point[comp];
          big[comp] = (mag[comp] >> (m1_dec_q + 4'd2)) != {ERR_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        m3_big_q <= |big;
        m3_norm_q[0] <= mag[0][NORM_W-1:0] << (4'd9 - m1_dec_q);
        m3_norm_q[1] <= mag[1][NORM_W-1:0] << (4'd9 - m1_dec_q);
      end

      // DISTANCE
      wire [SQ_W-1:0] square_sum;
      reg [BNQ_DIST_W-1:0] m4_dist_q;

      assign square_sum = m3_norm_q[0] * m3_norm_q[0] + m3_norm_q[1] * m3_norm_q[1];

      always @(posedge clk) begin
        m4_dist_q <= (m3_big_q | square_sum[SQ_W-1]) ? DIST_MAX :
            square_sum[NORM_SHIFT+:BNQ_DIST_W];
      end

      assign sym_dist[phase*BNQ_DIST_W+:BNQ_DIST_W] = m4_dist_q;
    end
  endgenerate

endmodule

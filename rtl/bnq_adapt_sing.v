// Polarization singularity detector, three taps per cycle over the 15 tap positions.
module bnq_adapt_sing (
    clk,
    rst_n,
    sing_start,
    sing_thr,
    sing_taps,
    sing_busy,
    sing_done,
    sing_hit
);

  `include "bnq_defs.vh"

  localparam SING_GROUP = 3;  // tap positions per cycle
  localparam SING_GROUPS = 5;  // 15 positions in groups of three
  localparam SING_GROUP_BITS = SING_GROUP * 4 * 2 * BNQ_TAP_W;  // three positions of the four filters
  localparam SING_GRP_W = 3;
  localparam [SING_GRP_W-1:0] SING_LAST_GRP = 3'd4;
  localparam SING_THR_W = 4;
  localparam SING_PROD_W = 2 * BNQ_TAP_W;
  localparam SING_TERM_W = SING_PROD_W + 2;  // four products of one tap
  localparam SING_ACC_W = 29;  // Px and Py reach 60 x 2^22
  localparam SING_LO_W = 14;
  localparam SING_HI_W = SING_ACC_W - SING_LO_W;
  localparam SING_SQ_W = 2 * SING_ACC_W;
  localparam SING_CMP_W = SING_SQ_W + 5;
  localparam SING_STAGES = 8;

  // Filter order inside the tap bus
  localparam FILT_XX = 0;
  localparam FILT_XY = 1;
  localparam FILT_YX = 2;
  localparam FILT_YY = 3;

  input wire clk;
  input wire rst_n;
  input wire sing_start;
  input wire [SING_THR_W-1:0] sing_thr;
  input wire [BNQ_TAPS_W-1:0] sing_taps;  // unused positions already zero
  output wire sing_busy;
  output wire sing_done;
  output wire sing_hit;

  // SEQUENCER
  reg                    sing_run_q;
  reg  [ SING_GRP_W-1:0] sing_grp_q;
  reg  [ SING_THR_W-1:0] sing_thr_q;
  reg  [SING_STAGES-1:0] sing_vld_q;  // group in flight per stage
  reg  [SING_STAGES-1:0] sing_end_q;  // last group per stage
  reg                    sing_hit_q;
  wire                   sing_last;

  assign sing_last = sing_grp_q == SING_LAST_GRP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sing_run_q <= 1'b0;
      sing_grp_q <= {SING_GRP_W{1'b0}};
      sing_thr_q <= {SING_THR_W{1'b0}};
      sing_vld_q <= {SING_STAGES{1'b0}};
      sing_end_q <= {SING_STAGES{1'b0}};
    end else begin
      if (sing_start) begin
        sing_run_q <= 1'b1;
        sing_grp_q <= {SING_GRP_W{1'b0}};
        sing_thr_q <= sing_thr;
      end else if (sing_run_q) begin
        sing_run_q <= !sing_last;
        sing_grp_q <= sing_grp_q + {{(SING_GRP_W - 1) {1'b0}}, 1'b1};
      end
      sing_vld_q <= {sing_vld_q[SING_STAGES-2:0], sing_run_q};
      sing_end_q <= {sing_end_q[SING_STAGES-2:0], sing_run_q && sing_last};
    end
  end

  assign sing_busy = sing_run_q || (|sing_vld_q);
  assign sing_done = sing_end_q[SING_STAGES-1];
  assign sing_hit  = sing_hit_q;

  // STAGE 1: TAP SELECT
  // Each group is gathered from the tap bus with constant indices, so no read can leave the bus. The
  // counter rests at the group after the last one between checks, and that value selects group 0.
  wire [SING_GROUPS*SING_GROUP_BITS-1:0] sing_group_taps;
  reg [SING_GROUP_BITS-1:0] sing_sel;
  genvar group;
  genvar group_tap;
  genvar group_filt;
  genvar group_comp;

  generate
    for (group = 0; group < SING_GROUPS; group = group + 1) begin : g_group
      for (group_tap = 0; group_tap < SING_GROUP; group_tap = group_tap + 1) begin : g_tap
        for (group_filt = 0; group_filt < 4; group_filt = group_filt + 1) begin : g_filt
          for (group_comp = 0; group_comp < 2; group_comp = group_comp + 1) begin : g_comp
            localparam POSITION = group * SING_GROUP + group_tap;
            localparam BUS_INDEX = (group_filt * BNQ_NTAPS + POSITION) * 2 + group_comp;
            localparam GROUP_INDEX = (group_tap * 4 + group_filt) * 2 + group_comp;
            assign sing_group_taps[group*SING_GROUP_BITS+GROUP_INDEX*BNQ_TAP_W+:BNQ_TAP_W] =
                sing_taps[BUS_INDEX*BNQ_TAP_W+:BNQ_TAP_W];
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    case (sing_grp_q)
      3'd1: sing_sel = sing_group_taps[1*SING_GROUP_BITS+:SING_GROUP_BITS];
      3'd2: sing_sel = sing_group_taps[2*SING_GROUP_BITS+:SING_GROUP_BITS];
      3'd3: sing_sel = sing_group_taps[3*SING_GROUP_BITS+:SING_GROUP_BITS];
      3'd4: sing_sel = sing_group_taps[4*SING_GROUP_BITS+:SING_GROUP_BITS];
      default: sing_sel = sing_group_taps[0+:SING_GROUP_BITS];
    endcase
  end

  reg signed [BNQ_TAP_W-1:0] sing_h_s1[0:SING_GROUP-1][0:3][0:1];
  integer tap;
  integer filt;
  integer comp;

  always @(posedge clk) begin
    for (tap = 0; tap < SING_GROUP; tap = tap + 1) begin
      for (filt = 0; filt < 4; filt = filt + 1) begin
        for (comp = 0; comp < 2; comp = comp + 1) begin
          sing_h_s1[tap][filt][comp] <= sing_sel[((tap*4+filt)*2+comp)*BNQ_TAP_W+:BNQ_TAP_W];
        end
      end
    end
  end

  // STAGE 2: PRODUCTS
  // Per tap: C real and imaginary, Px and Py, four products each.
  reg signed [SING_PROD_W-1:0] sing_cr_s2[0:SING_GROUP-1][0:3];
  reg signed [SING_PROD_W-1:0] sing_ci_s2[0:SING_GROUP-1][0:3];
  reg signed [SING_PROD_W-1:0] sing_px_s2[0:SING_GROUP-1][0:3];
  reg signed [SING_PROD_W-1:0] sing_py_s2[0:SING_GROUP-1][0:3];

  always @(posedge clk) begin
    for (tap = 0; tap < SING_GROUP; tap = tap + 1) begin
      sing_cr_s2[tap][0] <= sing_h_s1[tap][FILT_XX][0] * sing_h_s1[tap][FILT_YX][0];
      sing_cr_s2[tap][1] <= sing_h_s1[tap][FILT_XX][1] * sing_h_s1[tap][FILT_YX][1];
      sing_cr_s2[tap][2] <= sing_h_s1[tap][FILT_XY][0] * sing_h_s1[tap][FILT_YY][0];
      sing_cr_s2[tap][3] <= sing_h_s1[tap][FILT_XY][1] * sing_h_s1[tap][FILT_YY][1];
      sing_ci_s2[tap][0] <= sing_h_s1[tap][FILT_XX][1] * sing_h_s1[tap][FILT_YX][0];
      sing_ci_s2[tap][1] <= sing_h_s1[tap][FILT_XX][0] * sing_h_s1[tap][FILT_YX][1];
      sing_ci_s2[tap][2] <= sing_h_s1[tap][FILT_XY][1] * sing_h_s1[tap][FILT_YY][0];
      sing_ci_s2[tap][3] <= sing_h_s1[tap][FILT_XY][0] * sing_h_s1[tap][FILT_YY][1];
      sing_px_s2[tap][0] <= sing_h_s1[tap][FILT_XX][0] * sing_h_s1[tap][FILT_XX][0];
      sing_px_s2[tap][1] <= sing_h_s1[tap][FILT_XX][1] * sing_h_s1[tap][FILT_XX][1];
      sing_px_s2[tap][2] <= sing_h_s1[tap][FILT_XY][0] * sing_h_s1[tap][FILT_XY][0];
      sing_px_s2[tap][3] <= sing_h_s1[tap][FILT_XY][1] * sing_h_s1[tap][FILT_XY][1];
      sing_py_s2[tap][0] <= sing_h_s1[tap][FILT_YX][0] * sing_h_s1[tap][FILT_YX][0];
      sing_py_s2[tap][1] <= sing_h_s1[tap][FILT_YX][1] * sing_h_s1[tap][FILT_YX][1];
      sing_py_s2[tap][2] <= sing_h_s1[tap][FILT_YY][0] * sing_h_s1[tap][FILT_YY][0];
      sing_py_s2[tap][3] <= sing_h_s1[tap][FILT_YY][1] * sing_h_s1[tap][FILT_YY][1];
    end
  end

  // STAGE 3: TAP SUMS
  reg signed [SING_TERM_W-1:0] sing_cr_s3[0:SING_GROUP-1];
  reg signed [SING_TERM_W-1:0] sing_ci_s3[0:SING_GROUP-1];
  reg signed [SING_TERM_W-1:0] sing_px_s3[0:SING_GROUP-1];
  reg signed [SING_TERM_W-1:0] sing_py_s3[0:SING_GROUP-1];

  function automatic signed [SING_TERM_W-1:0] ext;
    input signed [SING_PROD_W-1:0] value;
    begin
      ext = {{(SING_TERM_W - SING_PROD_W) {value[SING_PROD_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    for (tap = 0; tap < SING_GROUP; tap = tap + 1) begin
      sing_cr_s3[tap] <= (ext(
          sing_cr_s2[tap][0]
      ) + ext(
          sing_cr_s2[tap][1]
      )) + (ext(
          sing_cr_s2[tap][2]
      ) + ext(
          sing_cr_s2[tap][3]
      ));
      sing_ci_s3[tap] <= (ext(
          sing_ci_s2[tap][0]
      ) - ext(
          sing_ci_s2[tap][1]
      )) + (ext(
          sing_ci_s2[tap][2]
      ) - ext(
          sing_ci_s2[tap][3]
      ));
      sing_px_s3[tap] <= (ext(
          sing_px_s2[tap][0]
      ) + ext(
          sing_px_s2[tap][1]
      )) + (ext(
          sing_px_s2[tap][2]
      ) + ext(
          sing_px_s2[tap][3]
      ));
      sing_py_s3[tap] <= (ext(
          sing_py_s2[tap][0]
      ) + ext(
          sing_py_s2[tap][1]
      )) + (ext(
          sing_py_s2[tap][2]
      ) + ext(
          sing_py_s2[tap][3]
      ));
    end
  end

  // STAGE 4: ACCUMULATE OVER THE GROUPS
  reg signed [SING_ACC_W-1:0] sing_cr_q;
  reg signed [SING_ACC_W-1:0] sing_ci_q;
  reg signed [SING_ACC_W-1:0] sing_px_q;
  reg signed [SING_ACC_W-1:0] sing_py_q;
  wire sing_first_s3;

  // The first group of a check is the one entering stage 3 right after the run began.
  assign sing_first_s3 = sing_vld_q[2] && !sing_vld_q[3];

  function automatic signed [SING_ACC_W-1:0] acc3;
    input signed [SING_ACC_W-1:0] base;
    input signed [SING_TERM_W-1:0] term0;
    input signed [SING_TERM_W-1:0] term1;
    input signed [SING_TERM_W-1:0] term2;
    reg signed [SING_ACC_W-1:0] wide0;
    reg signed [SING_ACC_W-1:0] wide1;
    reg signed [SING_ACC_W-1:0] wide2;
    begin
      wide0 = {{(SING_ACC_W - SING_TERM_W) {term0[SING_TERM_W-1]}}, term0};
      wide1 = {{(SING_ACC_W - SING_TERM_W) {term1[SING_TERM_W-1]}}, term1};
      wide2 = {{(SING_ACC_W - SING_TERM_W) {term2[SING_TERM_W-1]}}, term2};
      acc3  = (wide0 + wide1) + (wide2 + base);
    end
  endfunction

  always @(posedge clk) begin
    if (sing_vld_q[2]) begin
      sing_cr_q <= acc3(
          sing_first_s3 ? {SING_ACC_W{1'b0}} : sing_cr_q,
          sing_cr_s3[0],
          sing_cr_s3[1],
          sing_cr_s3[2]
      );
      sing_ci_q <= acc3(
          sing_first_s3 ? {SING_ACC_W{1'b0}} : sing_ci_q,
          sing_ci_s3[0],
          sing_ci_s3[1],
          sing_ci_s3[2]
      );
      sing_px_q <= acc3(
          sing_first_s3 ? {SING_ACC_W{1'b0}} : sing_px_q,
          sing_px_s3[0],
          sing_px_s3[1],
          sing_px_s3[2]
      );
      sing_py_q <= acc3(
          sing_first_s3 ? {SING_ACC_W{1'b0}} : sing_py_q,
          sing_py_s3[0],
          sing_py_s3[1],
          sing_py_s3[2]
      );
    end
  end

  // STAGE 5: PARTIAL PRODUCTS
  // Each wide square or product is split into a high part and a 14-bit low part, so every multiplier
  // stays about 15 by 15.
  reg signed  [2*SING_HI_W-1:0] sing_crhh_s5;
  reg signed  [2*SING_HI_W-1:0] sing_crhl_s5;
  reg         [2*SING_LO_W-1:0] sing_crll_s5;
  reg signed  [2*SING_HI_W-1:0] sing_cihh_s5;
  reg signed  [2*SING_HI_W-1:0] sing_cihl_s5;
  reg         [2*SING_LO_W-1:0] sing_cill_s5;
  reg         [2*SING_HI_W-1:0] sing_pphh_s5;
  reg         [2*SING_HI_W-1:0] sing_pphl_s5;
  reg         [2*SING_HI_W-1:0] sing_pplh_s5;
  reg         [2*SING_LO_W-1:0] sing_ppll_s5;
  reg                           sing_zero_s5;

  wire signed [  SING_HI_W-1:0] sing_cr_hi;
  wire signed [    SING_LO_W:0] sing_cr_lo;
  wire signed [  SING_HI_W-1:0] sing_ci_hi;
  wire signed [    SING_LO_W:0] sing_ci_lo;

  assign sing_cr_hi = sing_cr_q[SING_ACC_W-1:SING_LO_W];
  assign sing_cr_lo = {1'b0, sing_cr_q[SING_LO_W-1:0]};
  assign sing_ci_hi = sing_ci_q[SING_ACC_W-1:SING_LO_W];
  assign sing_ci_lo = {1'b0, sing_ci_q[SING_LO_W-1:0]};

  always @(posedge clk) begin
    sing_crhh_s5 <= sing_cr_hi * sing_cr_hi;
    sing_crhl_s5 <= sing_cr_hi * sing_cr_lo;
    sing_crll_s5 <= sing_cr_q[SING_LO_W-1:0] * sing_cr_q[SING_LO_W-1:0];
    sing_cihh_s5 <= sing_ci_hi * sing_ci_hi;
    sing_cihl_s5 <= sing_ci_hi * sing_ci_lo;
    sing_cill_s5 <= sing_ci_q[SING_LO_W-1:0] * sing_ci_q[SING_LO_W-1:0];
    sing_pphh_s5 <= sing_px_q[SING_ACC_W-1:SING_LO_W] * sing_py_q[SING_ACC_W-1:SING_LO_W];
    sing_pphl_s5 <= sing_px_q[SING_ACC_W-1:SING_LO_W] * sing_py_q[SING_LO_W-1:0];
    sing_pplh_s5 <= sing_px_q[SING_LO_W-1:0] * sing_py_q[SING_ACC_W-1:SING_LO_W];
    sing_ppll_s5 <= sing_px_q[SING_LO_W-1:0] * sing_py_q[SING_LO_W-1:0];
    sing_zero_s5 <= (sing_px_q == {SING_ACC_W{1'b0}}) || (sing_py_q == {SING_ACC_W{1'b0}});
  end

  // STAGE 6: SQUARES AND PRODUCT
  // The high and low partials never overlap, so they are joined and the cross term is added once.
  reg         [SING_SQ_W-1:0] sing_cr2_s6;
  reg         [SING_SQ_W-1:0] sing_ci2_s6;
  reg         [SING_SQ_W-1:0] sing_pp_s6;
  reg                         sing_zero_s6;
  wire signed [SING_SQ_W-1:0] sing_crhl_wide;
  wire signed [SING_SQ_W-1:0] sing_cihl_wide;
  wire        [SING_SQ_W-1:0] sing_pp_mid;

  assign sing_crhl_wide = {{(SING_SQ_W - 2 * SING_HI_W) {sing_crhl_s5[2*SING_HI_W-1]}}, sing_crhl_s5}
      <<< (SING_LO_W + 1);
  assign sing_cihl_wide = {{(SING_SQ_W - 2 * SING_HI_W) {sing_cihl_s5[2*SING_HI_W-1]}}, sing_cihl_s5}
      <<< (SING_LO_W + 1);
  assign sing_pp_mid = ({{(SING_SQ_W - 2 * SING_HI_W) {1'b0}}, sing_pphl_s5}
      + {{(SING_SQ_W - 2 * SING_HI_W) {1'b0}}, sing_pplh_s5}) << SING_LO_W;

  // Squares are never negative, so the high partial is taken as unsigned.
  always @(posedge clk) begin
    sing_cr2_s6  <= {sing_crhh_s5, sing_crll_s5} + sing_crhl_wide;
    sing_ci2_s6  <= {sing_cihh_s5, sing_cill_s5} + sing_cihl_wide;
    sing_pp_s6   <= {sing_pphh_s5, sing_ppll_s5} + sing_pp_mid;
    sing_zero_s6 <= sing_zero_s5;
  end

  // STAGE 7: BOTH SIDES OF THE TEST
  reg  [SING_CMP_W-1:0] sing_lhs_s7;
  reg  [SING_CMP_W-1:0] sing_rhs_s7;
  reg                   sing_zero_s7;
  wire [SING_CMP_W-1:0] sing_pp_wide;

  assign sing_pp_wide = {{(SING_CMP_W - SING_SQ_W) {1'b0}}, sing_pp_s6};

  always @(posedge clk) begin
    sing_lhs_s7 <= ({{(SING_CMP_W - SING_SQ_W) {1'b0}}, sing_cr2_s6}
        + {{(SING_CMP_W - SING_SQ_W) {1'b0}}, sing_ci2_s6}) << 4;
    sing_rhs_s7 <= ((sing_thr_q[0] ? sing_pp_wide : {SING_CMP_W{1'b0}})
        + (sing_thr_q[1] ? sing_pp_wide << 1 : {SING_CMP_W{1'b0}}))
        + ((sing_thr_q[2] ? sing_pp_wide << 2 : {SING_CMP_W{1'b0}})
        + (sing_thr_q[3] ? sing_pp_wide << 3 : {SING_CMP_W{1'b0}}));
    sing_zero_s7 <= sing_zero_s6;
  end

  // STAGE 8: DECISION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sing_hit_q <= 1'b0;
    end else if (sing_end_q[SING_STAGES-2]) begin
      sing_hit_q <= !sing_zero_s7 && (sing_lhs_s7 >= sing_rhs_s7);
    end
  end

endmodule

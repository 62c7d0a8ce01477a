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
  // The high and low partials never overlap, so they are joined and the middle terms are added. Each
  // wide sum of stages 6 and 7 is formed as a lower and an upper part, the upper part once for every
  // carry that the lower part can give, and that carry picks one. Synthesis otherwise builds each sum
  // as one chain of full adders through all its bits.
  localparam SING_JOIN_W = 2 * SING_LO_W;  // lower part of a square or product
  localparam SING_TOP_W = SING_SQ_W - SING_JOIN_W;
  localparam SING_LHS_LO_W = 29;  // lower part of the sum of squares
  localparam SING_LHS_HI_W = SING_SQ_W - SING_LHS_LO_W;
  localparam SING_RHS_LO_W = 31;  // lower part of the threshold product
  localparam SING_RHS_HI_W = SING_CMP_W - SING_RHS_LO_W;

  // {high, low} plus a middle term that starts above bit SING_LO_W
  function automatic [SING_SQ_W-1:0] join_square;
    input [SING_TOP_W-1:0] high;
    input [SING_JOIN_W-1:0] low;
    input [SING_SQ_W-1:0] middle;
    reg [SING_JOIN_W:0] low_sum;
    reg [SING_TOP_W-1:0] high_sum;
    reg [SING_TOP_W-1:0] high_sum_carry;
    begin
      low_sum = {1'b0, low} + {1'b0, middle[SING_JOIN_W-1:0]};
      high_sum = high + middle[SING_SQ_W-1:SING_JOIN_W];
      high_sum_carry = high + middle[SING_SQ_W-1:SING_JOIN_W] + {{(SING_TOP_W - 1) {1'b0}}, 1'b1};
      join_square = {low_sum[SING_JOIN_W] ? high_sum_carry : high_sum, low_sum[SING_JOIN_W-1:0]};
    end
  endfunction

  // {high, low} plus two middle terms, each shifted left by SING_LO_W
  function automatic [SING_SQ_W-1:0] join_product;
    input [SING_TOP_W-1:0] high;
    input [SING_JOIN_W-1:0] low;
    input [2*SING_HI_W-1:0] middle_a;
    input [2*SING_HI_W-1:0] middle_b;
    reg [SING_JOIN_W+1:0] low_sum;
    reg [SING_TOP_W-1:0] upper_a;
    reg [SING_TOP_W-1:0] upper_b;
    reg [SING_TOP_W-1:0] high_sum;
    reg [SING_TOP_W-1:0] high_sum_one;
    reg [SING_TOP_W-1:0] high_sum_two;
    begin
      low_sum = {2'b00, low} + {2'b00, middle_a[SING_LO_W-1:0], {SING_LO_W{1'b0}}}
          + {2'b00, middle_b[SING_LO_W-1:0], {SING_LO_W{1'b0}}};
      upper_a = {{(SING_TOP_W - 2 * SING_HI_W + SING_LO_W) {1'b0}}, middle_a[2*SING_HI_W-1:SING_LO_W]};
      upper_b = {{(SING_TOP_W - 2 * SING_HI_W + SING_LO_W) {1'b0}}, middle_b[2*SING_HI_W-1:SING_LO_W]};
      high_sum = high + upper_a + upper_b;
      high_sum_one = high + upper_a + upper_b + {{(SING_TOP_W - 1) {1'b0}}, 1'b1};
      high_sum_two = high + upper_a + upper_b + {{(SING_TOP_W - 2) {1'b0}}, 2'd2};
      case (low_sum[SING_JOIN_W+1:SING_JOIN_W])
        2'd0: join_product = {high_sum, low_sum[SING_JOIN_W-1:0]};
        2'd1: join_product = {high_sum_one, low_sum[SING_JOIN_W-1:0]};
        default: join_product = {high_sum_two, low_sum[SING_JOIN_W-1:0]};
      endcase
    end
  endfunction

  reg         [SING_SQ_W-1:0] sing_cr2_s6;
  reg         [SING_SQ_W-1:0] sing_ci2_s6;
  reg         [SING_SQ_W-1:0] sing_pp_s6;
  reg                         sing_zero_s6;
  wire signed [SING_SQ_W-1:0] sing_crhl_wide;
  wire signed [SING_SQ_W-1:0] sing_cihl_wide;

  assign sing_crhl_wide = {{(SING_SQ_W - 2 * SING_HI_W) {sing_crhl_s5[2*SING_HI_W-1]}}, sing_crhl_s5}
      <<< (SING_LO_W + 1);
  assign sing_cihl_wide = {{(SING_SQ_W - 2 * SING_HI_W) {sing_cihl_s5[2*SING_HI_W-1]}}, sing_cihl_s5}
      <<< (SING_LO_W + 1);

  // Squares are never negative, so the high partial is taken as unsigned.
  always @(posedge clk) begin
    sing_cr2_s6  <= join_square(sing_crhh_s5, sing_crll_s5, sing_crhl_wide);
    sing_ci2_s6  <= join_square(sing_cihh_s5, sing_cill_s5, sing_cihl_wide);
    sing_pp_s6   <= join_product(sing_pphh_s5, sing_ppll_s5, sing_pphl_s5, sing_pplh_s5);
    sing_zero_s6 <= sing_zero_s5;
  end

  // STAGE 7: BOTH SIDES OF THE TEST
  // 16 (|C|^2) against THR Px Py
  function automatic [SING_CMP_W-1:0] square_sum;
    input [SING_SQ_W-1:0] first;
    input [SING_SQ_W-1:0] second;
    reg [SING_LHS_LO_W:0] low_sum;
    reg [SING_LHS_HI_W:0] high_sum;
    reg [SING_LHS_HI_W:0] high_sum_carry;
    begin
      low_sum = {1'b0, first[SING_LHS_LO_W-1:0]} + {1'b0, second[SING_LHS_LO_W-1:0]};
      high_sum = {1'b0, first[SING_SQ_W-1:SING_LHS_LO_W]} + {1'b0, second[SING_SQ_W-1:SING_LHS_LO_W]};
      high_sum_carry = {1'b0, first[SING_SQ_W-1:SING_LHS_LO_W]} + {1'b0, second[SING_SQ_W-1:SING_LHS_LO_W]}
          + {{SING_LHS_HI_W{1'b0}}, 1'b1};
      square_sum = {low_sum[SING_LHS_LO_W] ? high_sum_carry : high_sum, low_sum[SING_LHS_LO_W-1:0], 4'd0};
    end
  endfunction

  function automatic [SING_CMP_W-1:0] threshold_product;
    input [SING_SQ_W-1:0] product;
    input [SING_THR_W-1:0] threshold;
    reg [SING_CMP_W-1:0] term[0:SING_THR_W-1];
    reg [SING_RHS_LO_W+1:0] low_sum;
    reg [SING_RHS_HI_W-1:0] high_sum[0:3];
    integer bit_index;
    integer carry;
    begin
      for (bit_index = 0; bit_index < SING_THR_W; bit_index = bit_index + 1) begin
        term[bit_index] = threshold[bit_index]
            ? {{(SING_CMP_W - SING_SQ_W) {1'b0}}, product} << bit_index : {SING_CMP_W{1'b0}};
      end
      low_sum = {2'b00, term[0][SING_RHS_LO_W-1:0]} + {2'b00, term[1][SING_RHS_LO_W-1:0]}
          + {2'b00, term[2][SING_RHS_LO_W-1:0]} + {2'b00, term[3][SING_RHS_LO_W-1:0]};
      for (carry = 0; carry < 4; carry = carry + 1) begin
        high_sum[carry] = term[0][SING_CMP_W-1:SING_RHS_LO_W] + term[1][SING_CMP_W-1:SING_RHS_LO_W]
            + term[2][SING_CMP_W-1:SING_RHS_LO_W] + term[3][SING_CMP_W-1:SING_RHS_LO_W]
            + carry[SING_RHS_HI_W-1:0];
      end
      threshold_product = {high_sum[low_sum[SING_RHS_LO_W+1:SING_RHS_LO_W]], low_sum[SING_RHS_LO_W-1:0]};
    end
  endfunction

  reg [SING_CMP_W-1:0] sing_lhs_s7;
  reg [SING_CMP_W-1:0] sing_rhs_s7;
  reg                  sing_zero_s7;

  always @(posedge clk) begin
    sing_lhs_s7  <= square_sum(sing_cr2_s6, sing_ci2_s6);
    sing_rhs_s7  <= threshold_product(sing_pp_s6, sing_thr_q);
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

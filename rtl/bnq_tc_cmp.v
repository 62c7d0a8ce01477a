// Test-chip symbol comparator with resolution windows and error counters.
module bnq_tc_cmp (
    clk,
    rst_n,
    cmp_clear,
    cmp_beat,
    cmp_data,
    cmp_slip,
    cmp_pass_first,
    cmp_ref,
    cmp_window,
    tc_slice_shift,
    tc_slice_fmt,
    tc_err_x,
    tc_err_y,
    tc_count,
    tc_rot_x,
    tc_rot_y,
    tc_swap
);

  `include "bnq_defs.vh"
  `include "bnq_tc_defs.vh"

  localparam SHIFT_W = 4;
  localparam ROT_W = 2;
  localparam INDEX_W = 3;  // level index
  localparam WINDOW_W = 14;  // beats in a window
  // Output beat layout: symbol i of the beat, polarization p, component c (0 I, 1 Q) sits at
  // i * SYMBOL_W + p * POL_W + c * BNQ_OUT_W.
  localparam POL_W = 2 * BNQ_OUT_W;  // I and Q of one polarization
  localparam SYMBOL_W = BNQ_POLS * POL_W;  // one symbol of both polarizations
  localparam EDGE_W = BNQ_M_TDATA_W / SYMBOL_W;  // symbols of one polarization in a beat
  localparam REF_W = BNQ_POLS * EDGE_W * 2 * INDEX_W;
  localparam CASES = 16;  // output polarization, reference polarization, rotation
  localparam ERR_W = 14;  // mismatches of one case in a window of at most 2,048 beats
  localparam SUM_W = ERR_W + 1;
  localparam INC_W = 3;  // mismatches of one case in a beat
  localparam [INDEX_W-1:0] MASK_QPSK = 1;  // M - 1
  localparam [INDEX_W-1:0] MASK_QAM16 = 3;
  localparam [INDEX_W-1:0] MASK_QAM64 = 7;
  localparam signed [BNQ_OUT_W-1:0] HALF_QPSK = 1;  // M / 2
  localparam signed [BNQ_OUT_W-1:0] HALF_QAM16 = 2;
  localparam signed [BNQ_OUT_W-1:0] HALF_QAM64 = 4;

  input wire clk;
  input wire rst_n;

  // BEATS
  input wire cmp_clear;
  input wire cmp_beat;
  input wire [BNQ_M_TDATA_W-1:0] cmp_data;
  input wire cmp_slip;
  input wire cmp_pass_first;
  input wire [REF_W-1:0] cmp_ref;

  // SETTINGS
  input wire [WINDOW_W-1:0] cmp_window;
  input wire [SHIFT_W-1:0] tc_slice_shift;
  input wire [BNQ_FMT_W-1:0] tc_slice_fmt;

  // RESULTS
  output reg [BNQ_TC_CNT_W-1:0] tc_err_x;
  output reg [BNQ_TC_CNT_W-1:0] tc_err_y;
  output reg [BNQ_TC_CNT_W-1:0] tc_count;
  output reg [ROT_W-1:0] tc_rot_x;
  output reg [ROT_W-1:0] tc_rot_y;
  output reg tc_swap;

  genvar symbol;
  genvar pol;
  genvar component;
  genvar out_pol;
  genvar ref_pol;
  genvar rot;
  genvar pair;
  integer index;
  integer edge_symbol;

  // SLICING CONSTANTS
  reg [INDEX_W-1:0] cmp_mask;  // M - 1
  reg signed [BNQ_OUT_W-1:0] cmp_half;  // M / 2
  wire cmp_windowed = cmp_window != {WINDOW_W{1'b0}};

  always @(*) begin
    case (tc_slice_fmt)
      BNQ_FMT_QPSK: begin
        cmp_mask = MASK_QPSK;
        cmp_half = HALF_QPSK;
      end
      BNQ_FMT_QAM16: begin
        cmp_mask = MASK_QAM16;
        cmp_half = HALF_QAM16;
      end
      default: begin
        cmp_mask = MASK_QAM64;
        cmp_half = HALF_QAM64;
      end
    endcase
  end

  // INPUT REGISTERS
  reg cmp_beat_s1;
  reg cmp_slip_s1;
  reg cmp_first_s1;
  reg [BNQ_M_TDATA_W-1:0] cmp_data_s1;
  reg [REF_W-1:0] cmp_ref_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_beat_s1  <= 1'b0;
      cmp_slip_s1  <= 1'b0;
      cmp_first_s1 <= 1'b0;
    end else begin
      cmp_beat_s1  <= cmp_beat;
      cmp_slip_s1  <= cmp_slip;
      cmp_first_s1 <= cmp_pass_first;
    end
  end

  always @(posedge clk) begin
    if (cmp_beat) begin
      cmp_data_s1 <= cmp_data;
      cmp_ref_s1  <= cmp_ref;
    end
  end

  // WINDOW TRACKING
  reg cmp_in_window_q;
  reg [WINDOW_W-1:0] cmp_taken_q;

  // The first beat of a pass opens a new window, which drops one still open from the pass before.
  wire cmp_opens_s1 = cmp_windowed && (cmp_first_s1 || (!cmp_in_window_q && cmp_slip_s1));
  wire cmp_window_beat_s1 = cmp_opens_s1 || cmp_in_window_q;
  wire [WINDOW_W-1:0] cmp_taken_s1 = cmp_opens_s1 ? {{(WINDOW_W - 1) {1'b0}}, 1'b1} :
      cmp_taken_q + 1'b1;
  wire cmp_closes_s1 = cmp_window_beat_s1 && (cmp_taken_s1 == cmp_window);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_in_window_q <= 1'b0;
      cmp_taken_q     <= {WINDOW_W{1'b0}};
    end else if (cmp_clear) begin
      cmp_in_window_q <= 1'b0;
      cmp_taken_q     <= {WINDOW_W{1'b0}};
    end else if (cmp_beat_s1) begin
      cmp_in_window_q <= cmp_window_beat_s1 && !cmp_closes_s1;
      cmp_taken_q     <= cmp_taken_s1;
    end
  end

  // SLICING
  // Decisions are kept as level indices, so a level 2m - (M-1) is held as m.
  reg [BNQ_POLS*EDGE_W*2*INDEX_W-1:0] cmp_decision_s2;
  reg [REF_W-1:0] cmp_ref_s2;

  generate
    for (symbol = 0; symbol < EDGE_W; symbol = symbol + 1) begin : g_symbol
      for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin : g_pol
        for (component = 0; component < 2; component = component + 1) begin : g_component
          localparam VALUE_AT = symbol * SYMBOL_W + pol * POL_W + component * BNQ_OUT_W;
          localparam INDEX_AT = ((pol * EDGE_W + symbol) * 2 + component) * INDEX_W;

          wire signed [BNQ_OUT_W-1:0] cmp_value = cmp_data_s1[VALUE_AT+:BNQ_OUT_W];
          wire signed [BNQ_OUT_W-1:0] cmp_scaled = cmp_value >>> ({1'b0, tc_slice_shift} + 1'b1);
          wire cmp_low = cmp_scaled < -cmp_half;
          wire cmp_high = cmp_scaled >= cmp_half;
          wire [INDEX_W-1:0] cmp_offset = cmp_scaled[INDEX_W-1:0] + cmp_half[INDEX_W-1:0];

          always @(posedge clk) begin
            if (cmp_beat_s1) begin
              cmp_decision_s2[INDEX_AT+:INDEX_W] <= cmp_low ? {INDEX_W{1'b0}} :
                  cmp_high ? cmp_mask : cmp_offset[INDEX_W-1:0];
            end
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (cmp_beat_s1) begin
      cmp_ref_s2 <= cmp_ref_s1;
    end
  end

  // MATCHING
  // Bit ((q * 2 + p) * 4 + r) * 4 + i is a mismatch of symbol i of output polarization q
  // turned by r against reference polarization p.
  reg [CASES*EDGE_W-1:0] cmp_miss_s3;

  generate
    for (out_pol = 0; out_pol < BNQ_POLS; out_pol = out_pol + 1) begin : g_out_pol
      for (ref_pol = 0; ref_pol < BNQ_POLS; ref_pol = ref_pol + 1) begin : g_ref_pol
        for (rot = 0; rot < 4; rot = rot + 1) begin : g_rot
          for (symbol = 0; symbol < EDGE_W; symbol = symbol + 1) begin : g_match
            localparam DECISION_AT = (out_pol * EDGE_W + symbol) * 2 * INDEX_W;
            localparam REF_AT = (ref_pol * EDGE_W + symbol) * 2 * INDEX_W;
            localparam MISS_AT = (((out_pol * 2 + ref_pol) * 4 + rot) * EDGE_W) + symbol;

            wire [INDEX_W-1:0] cmp_i = cmp_decision_s2[DECISION_AT+:INDEX_W];
            wire [INDEX_W-1:0] cmp_q = cmp_decision_s2[DECISION_AT+INDEX_W+:INDEX_W];
            wire [INDEX_W-1:0] cmp_ref_i = cmp_ref_s2[REF_AT+:INDEX_W];
            wire [INDEX_W-1:0] cmp_ref_q = cmp_ref_s2[REF_AT+INDEX_W+:INDEX_W];
            wire [INDEX_W-1:0] cmp_turned_i;
            wire [INDEX_W-1:0] cmp_turned_q;

            // A quarter turn maps (I, Q) to (-Q, I), and negation maps index m to M-1-m.
            if (rot == 0) begin : g_r0
              assign cmp_turned_i = cmp_i;
              assign cmp_turned_q = cmp_q;
            end else if (rot == 1) begin : g_r1
              assign cmp_turned_i = cmp_q ^ cmp_mask;
              assign cmp_turned_q = cmp_i;
            end else if (rot == 2) begin : g_r2
              assign cmp_turned_i = cmp_i ^ cmp_mask;
              assign cmp_turned_q = cmp_q ^ cmp_mask;
            end else begin : g_r3
              assign cmp_turned_i = cmp_q;
              assign cmp_turned_q = cmp_i ^ cmp_mask;
            end

            always @(posedge clk) begin
              cmp_miss_s3[MISS_AT] <= (cmp_turned_i != cmp_ref_i) || (cmp_turned_q != cmp_ref_q);
            end
          end
        end
      end
    end
  endgenerate

  // BEAT FLAGS ALONG THE PIPELINE
  reg cmp_beat_s2;
  reg cmp_window_beat_s2;
  reg cmp_opens_s2;
  reg cmp_closes_s2;
  reg cmp_beat_s3;
  reg cmp_window_beat_s3;
  reg cmp_opens_s3;
  reg cmp_closes_s3;
  reg cmp_closes_s4;
  reg cmp_closes_s5;
  reg cmp_closes_s6;
  reg cmp_counted_s4;
  reg cmp_counted_s5;
  reg cmp_counted_s6;
  reg cmp_counted_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_beat_s2        <= 1'b0;
      cmp_window_beat_s2 <= 1'b0;
      cmp_opens_s2       <= 1'b0;
      cmp_closes_s2      <= 1'b0;
      cmp_beat_s3        <= 1'b0;
      cmp_window_beat_s3 <= 1'b0;
      cmp_opens_s3       <= 1'b0;
      cmp_closes_s3      <= 1'b0;
      cmp_closes_s4      <= 1'b0;
      cmp_closes_s5      <= 1'b0;
      cmp_closes_s6      <= 1'b0;
      cmp_counted_s4     <= 1'b0;
      cmp_counted_s5     <= 1'b0;
      cmp_counted_s6     <= 1'b0;
      cmp_counted_s7     <= 1'b0;
    end else begin
      cmp_beat_s2        <= cmp_beat_s1;
      cmp_window_beat_s2 <= cmp_beat_s1 && cmp_window_beat_s1;
      cmp_opens_s2       <= cmp_beat_s1 && cmp_opens_s1;
      cmp_closes_s2      <= cmp_beat_s1 && cmp_closes_s1;
      cmp_beat_s3        <= cmp_beat_s2;
      cmp_window_beat_s3 <= cmp_window_beat_s2;
      cmp_opens_s3       <= cmp_opens_s2;
      cmp_closes_s3      <= cmp_closes_s2;
      cmp_closes_s4      <= cmp_closes_s3;
      cmp_closes_s5      <= cmp_closes_s4;
      cmp_closes_s6      <= cmp_closes_s5;
      cmp_counted_s4     <= cmp_beat_s3 && !cmp_window_beat_s3;
      cmp_counted_s5     <= cmp_counted_s4;
      cmp_counted_s6     <= cmp_counted_s5;
      cmp_counted_s7     <= cmp_counted_s6;
    end
  end

  // WINDOW COUNTS
  reg [INC_W-1:0] cmp_miss_count_s3[0:CASES-1];
  reg [ERR_W-1:0] cmp_window_err_q[0:CASES-1];

  always @(*) begin
    for (index = 0; index < CASES; index = index + 1) begin
      cmp_miss_count_s3[index] = {INC_W{1'b0}};
      for (edge_symbol = 0; edge_symbol < EDGE_W; edge_symbol = edge_symbol + 1) begin
        cmp_miss_count_s3[index] = cmp_miss_count_s3[index] +
            {{(INC_W - 1) {1'b0}}, cmp_miss_s3[index*EDGE_W+edge_symbol]};
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < CASES; index = index + 1) begin
      if (cmp_window_beat_s3) begin
        cmp_window_err_q[index] <= (cmp_opens_s3 ? {ERR_W{1'b0}} : cmp_window_err_q[index]) +
            {{(ERR_W - INC_W) {1'b0}}, cmp_miss_count_s3[index]};
      end
    end
  end

  // LOCK CHOICE
  // Each pair (q, p) takes its smallest count over the rotations, the lowest rotation on a tie.
  reg [ERR_W-1:0] cmp_best_s5[0:3];
  reg [ROT_W-1:0] cmp_best_rot_s5[0:3];

  generate
    for (pair = 0; pair < 4; pair = pair + 1) begin : g_pair
      wire [ERR_W-1:0] cmp_e0 = cmp_window_err_q[pair*4];
      wire [ERR_W-1:0] cmp_e1 = cmp_window_err_q[pair*4+1];
      wire [ERR_W-1:0] cmp_e2 = cmp_window_err_q[pair*4+2];
      wire [ERR_W-1:0] cmp_e3 = cmp_window_err_q[pair*4+3];
      wire cmp_pick1 = cmp_e1 < cmp_e0;
      wire cmp_pick3 = cmp_e3 < cmp_e2;
      wire [ERR_W-1:0] cmp_low01 = cmp_pick1 ? cmp_e1 : cmp_e0;
      wire [ERR_W-1:0] cmp_low23 = cmp_pick3 ? cmp_e3 : cmp_e2;
      wire cmp_pick23 = cmp_low23 < cmp_low01;

      always @(posedge clk) begin
        if (cmp_closes_s4) begin
          cmp_best_s5[pair]     <= cmp_pick23 ? cmp_low23 : cmp_low01;
          cmp_best_rot_s5[pair] <= cmp_pick23 ? {1'b1, cmp_pick3} : {1'b0, cmp_pick1};
        end
      end
    end
  endgenerate

  // Pairs are numbered q * 2 + p: 0 and 3 are straight, 1 and 2 swapped.
  reg [SUM_W-1:0] cmp_straight_s6;
  reg [SUM_W-1:0] cmp_swapped_s6;
  reg [ROT_W-1:0] cmp_best_rot_s6[0:3];

  always @(posedge clk) begin
    if (cmp_closes_s5) begin
      cmp_straight_s6 <= {1'b0, cmp_best_s5[0]} + {1'b0, cmp_best_s5[3]};
      cmp_swapped_s6  <= {1'b0, cmp_best_s5[1]} + {1'b0, cmp_best_s5[2]};
      for (index = 0; index < 4; index = index + 1) begin
        cmp_best_rot_s6[index] <= cmp_best_rot_s5[index];
      end
    end
  end

  wire cmp_swap_s6 = cmp_swapped_s6 < cmp_straight_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_rot_x <= {ROT_W{1'b0}};
      tc_rot_y <= {ROT_W{1'b0}};
      tc_swap  <= 1'b0;
    end else if (cmp_clear) begin
      tc_rot_x <= {ROT_W{1'b0}};
      tc_rot_y <= {ROT_W{1'b0}};
      tc_swap  <= 1'b0;
    end else if (cmp_closes_s6) begin
      tc_rot_x <= cmp_swap_s6 ? cmp_best_rot_s6[1] : cmp_best_rot_s6[0];
      tc_rot_y <= cmp_swap_s6 ? cmp_best_rot_s6[2] : cmp_best_rot_s6[3];
      tc_swap  <= cmp_swap_s6;
    end
  end

  // COUNTED MISMATCHES
  // The counts wait here until the lock of a window that closed just before them is chosen.
  reg [CASES*INC_W-1:0] cmp_miss_count_s4;
  reg [CASES*INC_W-1:0] cmp_miss_count_s5;
  reg [CASES*INC_W-1:0] cmp_miss_count_s6;

  always @(posedge clk) begin
    for (index = 0; index < CASES; index = index + 1) begin
      cmp_miss_count_s4[index*INC_W+:INC_W] <= cmp_miss_count_s3[index];
    end
    cmp_miss_count_s5 <= cmp_miss_count_s4;
    cmp_miss_count_s6 <= cmp_miss_count_s5;
  end

  wire [3:0] cmp_case_x = {1'b0, tc_swap, tc_rot_x};
  wire [3:0] cmp_case_y = {1'b1, !tc_swap, tc_rot_y};
  reg [INC_W-1:0] cmp_err_x_s7;
  reg [INC_W-1:0] cmp_err_y_s7;

  always @(posedge clk) begin
    cmp_err_x_s7 <= cmp_miss_count_s6[cmp_case_x*INC_W+:INC_W];
    cmp_err_y_s7 <= cmp_miss_count_s6[cmp_case_y*INC_W+:INC_W];
  end

  // COUNTERS
  localparam [BNQ_TC_CNT_W:0] SYMBOLS_PER_BEAT = EDGE_W;
  localparam [BNQ_TC_CNT_W-1:0] CNT_MAX = {BNQ_TC_CNT_W{1'b1}};

  wire [BNQ_TC_CNT_W:0] cmp_err_x_sum = {1'b0, tc_err_x} +
      {{(BNQ_TC_CNT_W - INC_W + 1) {1'b0}}, cmp_err_x_s7};
  wire [BNQ_TC_CNT_W:0] cmp_err_y_sum = {1'b0, tc_err_y} +
      {{(BNQ_TC_CNT_W - INC_W + 1) {1'b0}}, cmp_err_y_s7};
  wire [BNQ_TC_CNT_W:0] cmp_count_sum = {1'b0, tc_count} + SYMBOLS_PER_BEAT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_err_x <= {BNQ_TC_CNT_W{1'b0}};
      tc_err_y <= {BNQ_TC_CNT_W{1'b0}};
      tc_count <= {BNQ_TC_CNT_W{1'b0}};
    end else if (cmp_clear) begin
      tc_err_x <= {BNQ_TC_CNT_W{1'b0}};
      tc_err_y <= {BNQ_TC_CNT_W{1'b0}};
      tc_count <= {BNQ_TC_CNT_W{1'b0}};
    end else if (cmp_counted_s7) begin
      tc_err_x <= cmp_err_x_sum[BNQ_TC_CNT_W] ? CNT_MAX : cmp_err_x_sum[BNQ_TC_CNT_W-1:0];
      tc_err_y <= cmp_err_y_sum[BNQ_TC_CNT_W] ? CNT_MAX : cmp_err_y_sum[BNQ_TC_CNT_W-1:0];
      tc_count <= cmp_count_sum[BNQ_TC_CNT_W] ? CNT_MAX : cmp_count_sum[BNQ_TC_CNT_W-1:0];
    end
  end

endmodule

// Tap accumulators of the adaptation: block update with clamp, Y rebuild and the pending set.
module bnq_adapt_tap #(
    parameter GRAD_W = 36,
    parameter TAPS   = 15   // taps built per filter, odd, centered on the middle tap
) (
    clk,
    rst_n,
    tap_grad,
    tap_mu_s9,
    tap_block_end,
    tap_ntaps_s10,
    tap_reload,
    tap_live,
    tap_rebuild,
    tap_hand_over,
    tap_cur_taps,
    tap_pend,
    tap_sat_loop
);

  `include "bnq_defs.vh"

  localparam TAP_REALS = BNQ_FILTERS * TAPS * 2;
  localparam TAP_CENTER = (TAPS - 1) / 2;
  localparam TAP_TAPS_W = TAP_REALS * BNQ_TAP_W;
  localparam TAP_MU_W = 5;
  localparam TAP_DELTA_W = BNQ_TACC_W + 2;  // anything wider clamps the same way
  localparam TAP_SUM_W = TAP_DELTA_W + 1;

  localparam signed [TAP_SUM_W-1:0] TAP_ACC_MAX = (1 <<< (BNQ_TACC_W - 1)) - 1;
  localparam signed [TAP_SUM_W-1:0] TAP_ACC_MIN = -(1 <<< (BNQ_TACC_W - 1));
  localparam signed [GRAD_W-1:0] TAP_DELTA_MAX = (1 <<< (TAP_DELTA_W - 1)) - 1;
  localparam signed [GRAD_W-1:0] TAP_DELTA_MIN = -(1 <<< (TAP_DELTA_W - 1));
  localparam [BNQ_TAP_W-1:0] TAP_MIN = {1'b1, {(BNQ_TAP_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [TAP_REALS*GRAD_W-1:0] tap_grad;
  input wire [TAP_MU_W-1:0] tap_mu_s9;
  input wire tap_block_end;  // stage 10 ends a block with adaptation on
  input wire [3:0] tap_ntaps_s10;
  input wire tap_reload;  // accumulators take the live taps
  input wire [TAP_REALS*BNQ_TACC_W-1:0] tap_live;
  input wire tap_rebuild;  // Y taps become the complement of the X taps
  input wire tap_hand_over;  // the accumulators go to the pending set
  output wire [TAP_TAPS_W-1:0] tap_cur_taps;
  output wire [TAP_REALS*BNQ_TACC_W-1:0] tap_pend;
  output wire [BNQ_LOOP_CNT_W-1:0] tap_sat_loop;

  // TAP WINDOW OF THE ACCUMULATORS
  reg [3:0] tap_cur_ntaps_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_cur_ntaps_q <= 4'd0;
    end else if (tap_block_end) begin
      tap_cur_ntaps_q <= tap_ntaps_s10;
    end
  end

  // STAGE 10: STEP, STAGE 11: ACCUMULATE
  reg [BNQ_TACC_W-1:0] tap_cur_q[0:TAP_REALS-1];
  reg [TAP_REALS-1:0] tap_clamp_q;

  genvar real_i;
  generate
    for (real_i = 0; real_i < TAP_REALS; real_i = real_i + 1) begin : g_acc
      localparam TAP_F = real_i / (2 * TAPS);
      localparam TAP_K = (real_i / 2) % TAPS;
      localparam TAP_C = real_i % 2;
      localparam TAP_DIST = (TAP_K > TAP_CENTER) ? TAP_K - TAP_CENTER : TAP_CENTER - TAP_K;
      // Orthogonal complement: h_yx[k] = -conj(h_xy[14-k]), h_yy[k] = conj(h_xx[14-k]).
      localparam TAP_Y = TAP_F >= 2;
      localparam TAP_SRC = ((TAP_F == 2 ? 1 : 0) * TAPS + (TAPS - 1 - TAP_K)) * 2 + TAP_C;
      localparam TAP_NEG = (TAP_F == 2 && TAP_C == 0) || (TAP_F == 3 && TAP_C == 1);
      wire signed [GRAD_W-1:0] tap_step;
      reg [TAP_DELTA_W-1:0] tap_delta_q;
      wire signed [TAP_SUM_W-1:0] tap_sum;
      wire tap_used;
      wire tap_cur_used;
      wire tap_high;
      wire tap_low;
      wire [BNQ_TAP_W-1:0] tap_src_tap;
      wire tap_src_min;
      wire [BNQ_TACC_W-1:0] tap_rebuilt;
      wire tap_swap;
      wire [BNQ_TACC_W-1:0] tap_next_cur;
      reg [BNQ_TACC_W-1:0] tap_pend_q;

      assign tap_step = $signed(tap_grad[real_i*GRAD_W+:GRAD_W]) >>> tap_mu_s9;

      always @(posedge clk) begin
        if (tap_step > TAP_DELTA_MAX) begin
          tap_delta_q <= TAP_DELTA_MAX[TAP_DELTA_W-1:0];
        end else if (tap_step < TAP_DELTA_MIN) begin
          tap_delta_q <= TAP_DELTA_MIN[TAP_DELTA_W-1:0];
        end else begin
          tap_delta_q <= tap_step[TAP_DELTA_W-1:0];
        end
      end

      assign tap_used = (2 * TAP_DIST + 1) <= tap_ntaps_s10;
      assign tap_cur_used = (2 * TAP_DIST + 1) <= tap_cur_ntaps_q;
      assign tap_sum = $signed({{(TAP_SUM_W - BNQ_TACC_W) {tap_cur_q[real_i][BNQ_TACC_W-1]}}, tap_cur_q[real_i]})
          + $signed({tap_delta_q[TAP_DELTA_W-1], tap_delta_q});
      assign tap_high = tap_sum > TAP_ACC_MAX;
      assign tap_low = tap_sum < TAP_ACC_MIN;

      // A negated tap of -2048 does not fit, so it clamps to the top of the accumulator range.
      assign tap_src_tap = tap_cur_q[TAP_SRC][BNQ_TACC_W-1:BNQ_TACC_FRAC];
      assign tap_src_min = TAP_NEG && (tap_src_tap == TAP_MIN);
      assign tap_rebuilt = tap_src_min ? TAP_ACC_MAX[BNQ_TACC_W-1:0]
          : {TAP_NEG ? -tap_src_tap : tap_src_tap, {BNQ_TACC_FRAC{1'b0}}};
      assign tap_swap = TAP_Y && tap_rebuild && tap_cur_used;
      assign tap_next_cur = tap_swap ? tap_rebuilt : tap_cur_q[real_i];

      assign tap_cur_taps[real_i*BNQ_TAP_W+:BNQ_TAP_W] = tap_cur_used
          ? tap_cur_q[real_i][BNQ_TACC_W-1:BNQ_TACC_FRAC] : {BNQ_TAP_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tap_cur_q[real_i]   <= {BNQ_TACC_W{1'b0}};
          tap_clamp_q[real_i] <= 1'b0;
        end else begin
          tap_clamp_q[real_i] <= (tap_block_end && tap_used && (tap_high || tap_low)) || (tap_swap && tap_src_min);
          if (tap_reload) begin
            tap_cur_q[real_i] <= tap_live[real_i*BNQ_TACC_W+:BNQ_TACC_W];
          end else if (tap_block_end && tap_used) begin
            tap_cur_q[real_i] <= tap_high ? TAP_ACC_MAX[BNQ_TACC_W-1:0]
                : tap_low ? TAP_ACC_MIN[BNQ_TACC_W-1:0] : tap_sum[BNQ_TACC_W-1:0];
          end else begin
            tap_cur_q[real_i] <= tap_next_cur;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tap_pend_q <= {BNQ_TACC_W{1'b0}};
        end else if (tap_hand_over) begin
          tap_pend_q <= tap_next_cur;
        end
      end

      assign tap_pend[real_i*BNQ_TACC_W+:BNQ_TACC_W] = tap_pend_q;
    end
  endgenerate

  // LOOP SATURATION COUNT
  reg [BNQ_LOOP_CNT_W-1:0] tap_clamp_count;
  integer clamp_i;

  always @* begin
    tap_clamp_count = {BNQ_LOOP_CNT_W{1'b0}};
    for (clamp_i = 0; clamp_i < TAP_REALS; clamp_i = clamp_i + 1) begin
      tap_clamp_count = tap_clamp_count + {{(BNQ_LOOP_CNT_W - 1) {1'b0}}, tap_clamp_q[clamp_i]};
    end
  end

  assign tap_sat_loop = tap_clamp_count;

endmodule

// Pipelined CORDIC angle of one complex symbol, PH16 result.
module bnq_cpr_angle (
    clk,
    sym_re,
    sym_im,
    angle
);

  `include "bnq_defs.vh"

  input wire clk;
  input wire [BNQ_SYM_W-1:0] sym_re;
  input wire [BNQ_SYM_W-1:0] sym_im;
  output wire [BNQ_PHASE_W-1:0] angle;

  localparam CORDIC_W = 16;
  localparam ITERS = 12;
  localparam ITERS_PER_STAGE = 2;
  localparam STAGES = ITERS / ITERS_PER_STAGE;

  function [BNQ_PHASE_W-1:0] cordic_step_angle;
    input integer iter;
    begin
      case (iter)
        0: cordic_step_angle = 16'd8192;
        1: cordic_step_angle = 16'd4836;
        2: cordic_step_angle = 16'd2555;
        3: cordic_step_angle = 16'd1297;
        4: cordic_step_angle = 16'd651;
        5: cordic_step_angle = 16'd326;
        6: cordic_step_angle = 16'd163;
        7: cordic_step_angle = 16'd81;
        8: cordic_step_angle = 16'd41;
        9: cordic_step_angle = 16'd20;
        10: cordic_step_angle = 16'd10;
        default: cordic_step_angle = 16'd5;
      endcase
    end
  endfunction

  // LEFT HALF-PLANE FOLD
  wire signed [   CORDIC_W-1:0] fold_x;
  wire signed [   CORDIC_W-1:0] fold_y;
  reg signed  [   CORDIC_W-1:0] stage_x_q[0:STAGES];
  reg signed  [   CORDIC_W-1:0] stage_y_q[0:STAGES];
  reg         [BNQ_PHASE_W-1:0] stage_a_q[0:STAGES];

  assign fold_x = {{(CORDIC_W - BNQ_SYM_W) {sym_re[BNQ_SYM_W-1]}}, sym_re};
  assign fold_y = {{(CORDIC_W - BNQ_SYM_W) {sym_im[BNQ_SYM_W-1]}}, sym_im};

  always @(posedge clk) begin
    stage_x_q[0] <= fold_x[CORDIC_W-1] ? -fold_x : fold_x;
    stage_y_q[0] <= fold_x[CORDIC_W-1] ? -fold_y : fold_y;
    stage_a_q[0] <= fold_x[CORDIC_W-1] ? 16'd32768 : 16'd0;
  end

  // ROTATIONS
  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      reg signed [   CORDIC_W-1:0] x     [0:ITERS_PER_STAGE];
      reg signed [   CORDIC_W-1:0] y     [0:ITERS_PER_STAGE];
      reg        [BNQ_PHASE_W-1:0] a     [0:ITERS_PER_STAGE];
      integer                      step;
      integer                      shift;

      always @* begin
        x[0] = stage_x_q[stage];
        y[0] = stage_y_q[stage];
        a[0] = stage_a_q[stage];
        for (step = 0; step < ITERS_PER_STAGE; step = step + 1) begin
          shift = stage * ITERS_PER_STAGE + step;
          if (!y[step][CORDIC_W-1]) begin
            x[step+1] = x[step] + (y[step] >>> shift);
            y[step+1] = y[step] - (x[step] >>> shift);
            a[step+1] = a[step] + cordic_step_angle(shift);
          end else begin
            x[step+1] = x[step] - (y[step] >>> shift);
            y[step+1] = y[step] + (x[step] >>> shift);
            a[step+1] = a[step] - cordic_step_angle(shift);
          end
        end
      end

      always @(posedge clk) begin
        stage_x_q[stage+1] <= x[ITERS_PER_STAGE];
        stage_y_q[stage+1] <= y[ITERS_PER_STAGE];
        stage_a_q[stage+1] <= a[ITERS_PER_STAGE];
      end
    end
  endgenerate

  assign angle = stage_a_q[STAGES];

endmodule

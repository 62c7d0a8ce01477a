module bnq_cpr_requant_tb;

  timeunit 1ns; timeprecision 1ps;

  `include "bnq_defs.vh"

  localparam int SumWidth = 2 * BNQ_SYM_W + 1;  // sum of two trigonometric products
  localparam int Edge = 4096;  // sums tried on each side of every rounding edge
  localparam int RandomSums = 200000;
  localparam int MaxReports = 20;
  localparam longint SymMax = (64'sd1 <<< (BNQ_SYM_W - 1)) - 1;
  localparam longint SymMin = -(64'sd1 <<< (BNQ_SYM_W - 1));
  // A rotated component sums two products of a 12-bit value and a table entry of at most 2047, so
  // the top of the 25-bit sum is never used. The rounding would wrap there.
  localparam longint SumMax = 2 * 2048 * 2047;
  localparam longint SumMin = -SumMax;

  logic signed [SumWidth-1:0] requant_sum;
  logic [BNQ_SYM_W-1:0] requant_value;
  logic requant_clip;

  bnq_cpr_requant #(
      .SUM_W(SumWidth)
  ) u_dut (
      .requant_sum  (requant_sum),
      .requant_value(requant_value),
      .requant_clip (requant_clip)
  );

  int checks;
  int errors;
  int clips;
  int at_min;
  int at_max;
  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  // REFERENCE
  // rnd(x, 11) and sat12 as in the arithmetic conventions of the interface specification.
  function automatic longint rounded(input longint sum);
    return (sum + (64'sd1 <<< (BNQ_TRIG_SHIFT - 1))) >>> BNQ_TRIG_SHIFT;
  endfunction

  task automatic check(input longint sum);
    longint value;
    longint want;
    logic want_clip;
    logic signed [BNQ_SYM_W-1:0] got;
    if (sum > SumMax || sum < SumMin) return;
    value = rounded(sum);
    want_clip = (value > SymMax) || (value < SymMin);
    want = (value > SymMax) ? SymMax : (value < SymMin) ? SymMin : value;
    requant_sum = SumWidth'(sum);
    #1;
    got = requant_value;
    checks++;
    if (want_clip) clips++;
    if (value == SymMin) at_min++;
    if (value == SymMax) at_max++;
    if (longint'(got) != want || requant_clip !== want_clip) begin
      errors++;
      if (errors <= MaxReports)
        $error("sum %0d: value %0d clip %b, expected %0d clip %b", sum, got, requant_clip, want,
               want_clip);
      if (stop_on_fail) $fatal(1, "stopped at the first failed check");
    end
  endtask

  // SWEEPS
  // Every sum within Edge of the rounding edges that bound the largest and smallest
  // unclipped values, of zero and of the ends of the sum range.
  initial begin
    longint edges[6];
    edges[0] = (SymMax <<< BNQ_TRIG_SHIFT) + (64'sd1 <<< (BNQ_TRIG_SHIFT - 1));
    edges[1] = (SymMin <<< BNQ_TRIG_SHIFT) - (64'sd1 <<< (BNQ_TRIG_SHIFT - 1));
    edges[2] = 0;
    edges[3] = SumMax;
    edges[4] = SumMin;
    edges[5] = (SymMin <<< BNQ_TRIG_SHIFT) + (64'sd1 <<< (BNQ_TRIG_SHIFT - 1));
    foreach (edges[index]) begin
      for (longint sum = edges[index] - Edge; sum <= edges[index] + Edge; sum++) check(sum);
    end
    repeat (RandomSums) check(longint'($urandom_range(2 * SumMax, 0)) - SumMax);
    $display("bnq_cpr_requant: %0d sums, %0d clipped, %0d at the lowest and %0d at the highest value",
             checks, clips, at_min, at_max);
    if (at_min == 0 || at_max == 0 || clips == 0) begin
      errors++;
      $error("the sweep missed a saturation edge");
      if (stop_on_fail) $fatal(1, "stopped at the first failed check");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

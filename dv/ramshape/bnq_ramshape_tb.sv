module bnq_ramshape_tb;

  timeunit 1ns; timeprecision 1ps;

  localparam int Shapes = 2;
  localparam int CycleLimit = 50000;

  logic clk;
  logic start;
  logic [Shapes-1:0] done;
  int checks[Shapes];
  int errors[Shapes];
  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // NARROW TWO-PORT MACROS
  // Fewer words than the smallest macro holds, so the address is padded and there is one row.
  bnq_ram_1r1w_check #(
      .DEPTH(16),
      .WIDTH(300)
  ) u_1r1w_16x300 (
      .clk   (clk),
      .start (start),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  bnq_ram_1r1w_check #(
      .DEPTH(8),
      .WIDTH(600)
  ) u_1r1w_8x600 (
      .clk   (clk),
      .start (start),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  // RESULT
  initial begin
    int total_checks;
    int total_errors;
    bit starved;
    start = 1'b0;
    repeat (4) @(posedge clk);
    start = 1'b1;

    fork
      wait (&done);
      begin
        repeat (CycleLimit) @(posedge clk);
        $fatal(1, "bnq_ramshape_tb: watchdog after %0d cycles, done %b", CycleLimit, done);
      end
    join_any
    disable fork;

    total_checks = 0;
    total_errors = 0;
    starved = 1'b0;
    for (int shape = 0; shape < Shapes; shape++) begin
      total_checks += checks[shape];
      total_errors += errors[shape];
      if (checks[shape] == 0) begin
        starved = 1'b1;
        $error("bnq_ramshape_tb: shape %0d ran no check", shape);
        if (stop_on_fail) $fatal(1, "stopped at the first failed check");
      end
    end
    $display("bnq_ramshape_tb: %0d checks, %0d errors", total_checks, total_errors);
    if (total_errors == 0 && !starved) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

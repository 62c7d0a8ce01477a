module bnq_ram_tb;

  localparam int Shapes = 10;
  localparam int CycleLimit = 50000;

  logic clk;
  logic start;
  logic rst_n;
  logic rst_sync_n;

  logic [Shapes-1:0] done;
  int checks[Shapes];
  int errors[Shapes];

  int reset_checks;
  int reset_errors;
  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // FLOP ARRAYS
  bnq_ram_sp_check #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_sp_16x32 (
      .clk   (clk),
      .start (start),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  bnq_ram_sp_check #(
      .DEPTH(4096),
      .WIDTH(1)
  ) u_sp_4096x1 (
      .clk   (clk),
      .start (start),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  bnq_ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_1r1w_64x64 (
      .clk   (clk),
      .start (start),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  // SINGLE-PORT MACROS
  bnq_ram_sp_check #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_sp_64x256 (
      .clk   (clk),
      .start (start),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  bnq_ram_sp_check #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_sp_256x256 (
      .clk   (clk),
      .start (start),
      .done  (done[4]),
      .checks(checks[4]),
      .errors(errors[4])
  );

  bnq_ram_sp_check #(
      .DEPTH(3000),
      .WIDTH(50)
  ) u_sp_3000x50 (
      .clk   (clk),
      .start (start),
      .done  (done[5]),
      .checks(checks[5]),
      .errors(errors[5])
  );

  // TWO-PORT MACROS
  bnq_ram_1r1w_check #(
      .DEPTH(128),
      .WIDTH(640)
  ) u_1r1w_128x640 (
      .clk   (clk),
      .start (start),
      .done  (done[6]),
      .checks(checks[6]),
      .errors(errors[6])
  );

  bnq_ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(400)
  ) u_1r1w_64x400 (
      .clk   (clk),
      .start (start),
      .done  (done[7]),
      .checks(checks[7]),
      .errors(errors[7])
  );

  bnq_ram_1r1w_check #(
      .DEPTH(128),
      .WIDTH(200)
  ) u_1r1w_128x200 (
      .clk   (clk),
      .start (start),
      .done  (done[8]),
      .checks(checks[8]),
      .errors(errors[8])
  );

  bnq_ram_1r1w_check #(
      .DEPTH(96),
      .WIDTH(100)
  ) u_1r1w_96x100 (
      .clk   (clk),
      .start (start),
      .done  (done[9]),
      .checks(checks[9]),
      .errors(errors[9])
  );

  // RESET SYNCHRONIZER
  bnq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  task automatic check_reset(input logic expected, input string what);
    reset_checks++;
    if (rst_sync_n !== expected) begin
      reset_errors++;
      $error("bnq_rst_sync: %s, rst_sync_n is %b", what, rst_sync_n);
      if (stop_on_fail) $fatal(1, "stopped at the first failed check");
    end
  endtask

  initial begin
    reset_checks = 0;
    reset_errors = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int pulse = 0; pulse < 4; pulse++) begin
      #0.3ns check_reset(1'b0, "held in reset");
      @(negedge clk) rst_n = 1'b1;
      @(posedge clk) #0.1ns check_reset(1'b0, "released after one edge");
      @(posedge clk) #0.1ns check_reset(1'b1, "not released after two edges");
      repeat ($urandom_range(5)) @(posedge clk);

      // Assert between edges to show that the output drops before the next edge.
      #0.4ns rst_n = 1'b0;
      #0.1ns check_reset(1'b0, "not asserted asynchronously");
      repeat ($urandom_range(1, 3)) @(posedge clk);
    end
  end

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
        $fatal(1, "bnq_ram_tb: watchdog after %0d cycles, done %b", CycleLimit, done);
      end
    join_any
    disable fork;

    total_checks = reset_checks;
    total_errors = reset_errors;
    starved = reset_checks == 0;
    for (int shape = 0; shape < Shapes; shape++) begin
      total_checks += checks[shape];
      total_errors += errors[shape];
      if (checks[shape] == 0) begin
        starved = 1'b1;
        $error("bnq_ram_tb: shape %0d ran no check", shape);
        if (stop_on_fail) $fatal(1, "stopped at the first failed check");
      end
    end
    $display("bnq_ram_tb: %0d checks, %0d errors", total_checks, total_errors);
    if (total_errors == 0 && !starved) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

module bnq_drain_tb;

  timeunit 1ns; timeprecision 1ps;

  `include "bnq_defs.vh"

  localparam int Requests = 400;
  localparam int WatchdogCycles = 1_000_000;
  localparam int MaxReports = 20;
  localparam int Drain = 256;  // cycles the datapath runs on after the request
  localparam int ResetMin = 2;  // datapath reset cycles at least

  logic clk;
  logic rst_n;
  logic csr_dp_rst_n;
  wire drain_hold;
  wire drain_dp_rst_n;

  bnq_rst_drain u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_dp_rst_n  (csr_dp_rst_n),
      .drain_hold    (drain_hold),
      .drain_dp_rst_n(drain_dp_rst_n)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // EXPECTED OUTPUTS
  // The stimulus sets one expected value per output for the cycle it drives, or X where the
  // microarchitecture leaves the cycle open. Cycle n runs from rising edge n to rising edge n+1.
  logic want_hold;
  logic want_rst_n;
  longint cycle;
  int checks;
  int errors;
  int drains;
  int long_requests;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (want_hold !== 1'bx) begin
      checks++;
      if (drain_hold !== want_hold) report($sformatf("drain_hold %b, expected %b", drain_hold, want_hold));
    end
    if (want_rst_n !== 1'bx) begin
      checks++;
      if (drain_dp_rst_n !== want_rst_n)
        report($sformatf("drain_dp_rst_n %b, expected %b", drain_dp_rst_n, want_rst_n));
    end
  end

  task automatic report(input string what);
    errors++;
    if (errors <= MaxReports) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic step(input logic request_n, input logic hold, input logic dp_rst_n);
    csr_dp_rst_n <= request_n;
    want_hold <= hold;
    want_rst_n <= dp_rst_n;
    @(posedge clk);
  endtask

  // A reset request held low for `length` cycles from its first low cycle f. The datapath runs
  // for the cycles f to f+255, is reset in f+256 and f+257 and while the request stays low, and
  // takes input again from max(f+258, r+1), where r is the first cycle with the request high.
  task automatic request(input int length);
    int ready;
    ready = (length + 1 > Drain + ResetMin) ? length + 1 : Drain + ResetMin;
    drains++;
    if (length > Drain + ResetMin) long_requests++;
    for (int offset = 0; offset < ready; offset++) begin
      logic request_n;
      logic dp_rst_n;
      request_n = (offset < length) ? 1'b0 : 1'b1;
      if (offset < Drain) dp_rst_n = 1'b1;
      // The cycle in which the request returns is open once the reset has lasted two cycles.
      else if (offset == length && offset >= Drain + ResetMin) dp_rst_n = 1'bx;
      else dp_rst_n = 1'b0;
      step(request_n, 1'b1, dp_rst_n);
    end
  endtask

  task automatic idle(input int length);
    repeat (length) step(1'b1, 1'b0, 1'b1);
  endtask

  // After rst_n there is nothing to drain. The datapath stays in reset while the request is low
  // and is out of reset two cycles after the request rises.
  task automatic power_on(input int reset_cycles, input int release_cycles);
    rst_n <= 1'b0;
    repeat (reset_cycles) step(1'b0, 1'b1, 1'b0);
    rst_n <= 1'b1;
    repeat (release_cycles) step(1'b0, 1'b1, 1'b0);
    step(1'b1, 1'bx, 1'bx);
    step(1'b1, 1'bx, 1'bx);
  endtask

  // STIMULUS
  initial begin
    int length;
    int edge_lengths[9];
    edge_lengths = '{1, 2, Drain - 1, Drain, Drain + 1, Drain + ResetMin - 1, Drain + ResetMin,
                     Drain + ResetMin + 1, 600};
    rst_n = 1'b0;
    csr_dp_rst_n = 1'b0;
    want_hold = 1'bx;
    want_rst_n = 1'bx;
    repeat (3) @(posedge clk);
    power_on(2, 3);
    idle(5);

    // Lengths at the edges of the drain, then random ones with short and long gaps.
    foreach (edge_lengths[index]) begin
      request(edge_lengths[index]);
      idle(1 + index % 3);
    end
    for (int count = 0; count < Requests; count++) begin
      case ($urandom_range(3, 0))
        0: length = $urandom_range(4, 1);
        1: length = $urandom_range(Drain + 4, Drain - 4);
        default: length = $urandom_range(700, 1);
      endcase
      request(length);
      idle($urandom_range(1, 0) ? 1 : $urandom_range(40, 1));

      // rst_n in the middle of a drain abandons it.
      if (count % 100 == 50) begin
        repeat ($urandom_range(200, 1)) step(1'b0, 1'b1, 1'b1);
        power_on($urandom_range(3, 1), $urandom_range(6, 1));
        idle(3);
      end
    end

    $display("bnq_rst_drain: %0d requests, %0d longer than the drain, %0d checks", drains,
             long_requests, checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    report($sformatf("watchdog after %0d cycles", WatchdogCycles));
    $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

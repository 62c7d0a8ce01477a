module bnq_drain_tb;

  timeunit 1ns; timeprecision 1ps;

  `include "bnq_defs.vh"

  localparam int Requests = 400;
  localparam int WatchdogCycles = 1_000_000;
  localparam int MaxReports = 20;
  localparam int Drain = 256;  // cycles from the first low request cycle to the datapath reset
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

  int resets;  // 1: a new request may come while the last one still holds the input
  longint cycle;
  int checks;
  int errors;
  int requests;
  int long_requests;
  int repeated;

  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  task automatic report(input string what);
    errors++;
    if (errors <= MaxReports) $error("cycle %0d: %s", cycle, what);
    if (stop_on_fail) $fatal(1, "stopped at the first failed check");
  endtask

  // REFERENCE
  // Cycle n runs from rising edge n to rising edge n+1. A request falls in cycle f (the cycle after
  // the write that sets CTRL.DP_RESET) and rises again in cycle r. The datapath runs up to cycle
  // f+255 and is reset from f+256 until the input is taken again in cycle max(f+258, r+1). A
  // request that falls while the input is still held counts from its own first cycle, and once the
  // reset has started the datapath stays in it. A request that falls in the cycle in which the
  // input is taken again starts from idle. After rst_n there is nothing to drain. The request
  // rises in the second cycle after rst_n unless a set was written in the first, and the datapath
  // leaves reset two cycles after that rise, or in cycle r+1 as for a clearing write when the rise
  // comes later. X marks a cycle left open.
  logic last_request_n;
  logic active;
  logic in_reset;
  logic after_power_on;
  longint fall;
  longint rise;
  longint release_cycle;  // first cycle with rst_n high

  function automatic void expect_cycle(input logic request_n, output logic hold, output logic dp_rst_n);
    longint ready;
    if (!rst_n) begin
      active = 1'b1;
      in_reset = 1'b1;
      after_power_on = 1'b1;
      rise = -1;
      release_cycle = cycle + 1;
      hold = 1'b1;
      dp_rst_n = 1'b0;
      last_request_n = request_n;
      return;
    end
    if (!last_request_n && request_n && active) rise = cycle;

    // The hold ends in its ready cycle, and a request that falls in that cycle starts a new one.
    if (active) begin
      if (after_power_on)
        ready = (rise < 0) ? -1 : (rise + 1 > release_cycle + 3) ? rise + 1 : release_cycle + 3;
      else if (rise < 0) ready = -1;
      else ready = (rise + 1 > fall + Drain + ResetMin) ? rise + 1 : fall + Drain + ResetMin;
      if (ready >= 0 && cycle >= ready) begin
        active = 1'b0;
        in_reset = 1'b0;
      end
    end
    // A request seen in the first reset cycle of the last one comes during that reset.
    if (active && !in_reset && cycle >= fall + Drain) in_reset = 1'b1;
    if (last_request_n && !request_n) begin
      if (active) repeated++;
      active = 1'b1;
      after_power_on = 1'b0;
      fall = cycle;
      rise = -1;
    end
    last_request_n = request_n;

    if (!active) begin
      hold = 1'b0;
      dp_rst_n = 1'b1;
      return;
    end
    hold = 1'b1;
    dp_rst_n = !in_reset;
    if (!after_power_on && cycle == rise && rise >= fall + Drain + ResetMin) begin
      dp_rst_n = 1'bx;
    end
  endfunction

  // CHECK
  // Checks start after the first edge, once the reset has reached every flop.
  logic want_hold;
  logic want_rst_n;
  logic started;
  bit trace;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    started <= 1'b1;
  end

  always @(negedge clk) begin
    if (started) expect_cycle(csr_dp_rst_n, want_hold, want_rst_n);
    else begin
      want_hold = 1'bx;
      want_rst_n = 1'bx;
    end
    if (trace)
      $display("%0d rst_n %b request %b hold %b/%b dp_rst_n %b/%b", cycle, rst_n, csr_dp_rst_n, drain_hold,
               want_hold, drain_dp_rst_n, want_rst_n);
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

  // STIMULUS
  // The request is the CTRL.DP_RESET flop, so it changes after a rising edge and stays for at least
  // two cycles between a clearing and a setting write.
  task automatic drive(input logic request_n, input int length);
    repeat (length) begin
      csr_dp_rst_n <= request_n;
      @(posedge clk);
    end
  endtask

  // One request of `length` low cycles, then high until the input is taken again, or only for
  // `gap` cycles when a new request is to come while the input is still held.
  task automatic request(input int length, input int gap);
    requests++;
    if (length > Drain + ResetMin) long_requests++;
    drive(1'b0, length);
    drive(1'b1, gap);
    while (gap == 0 && active) drive(1'b1, 1);
  endtask

  task automatic power_on(input int reset_cycles, input int release_cycles);
    rst_n <= 1'b0;
    drive(1'b0, reset_cycles);
    rst_n <= 1'b1;
    drive(1'b0, release_cycles);
  endtask

  initial begin
    int length;
    int edge_lengths[9];
    if (!$value$plusargs("resets=%d", resets)) resets = 1;
    trace = $test$plusargs("trace");
    started = 1'b0;
    edge_lengths = '{1, 2, Drain - 1, Drain, Drain + 1, Drain + ResetMin - 1, Drain + ResetMin,
                     Drain + ResetMin + 1, 600};
    rst_n = 1'b0;
    csr_dp_rst_n = 1'b0;
    last_request_n = 1'b0;
    active = 1'b1;
    in_reset = 1'b1;
    after_power_on = 1'b1;
    rise = -1;
    repeat (3) @(posedge clk);
    power_on(2, 1);
    drive(1'b1, 5);

    // Lengths at the edges of the drain, then random ones with short and long gaps.
    foreach (edge_lengths[index]) begin
      request(edge_lengths[index], 0);
      drive(1'b1, 1 + index % 3);
    end

    // A second request whose first cycle falls around the end of the drain of the first.
    if (resets != 0) begin
      for (int second = Drain - 4; second <= Drain + ResetMin + 2; second++) begin
        request(second - 2, 2);
        request(second % 3 + 1, 0);
        drive(1'b1, 2);
      end
    end
    for (int count = 0; count < Requests; count++) begin
      case ($urandom_range(3, 0))
        0: length = $urandom_range(4, 1);
        1: length = $urandom_range(Drain + 4, Drain - 4);
        default: length = $urandom_range(700, 1);
      endcase
      // A new request during the drain or the reset restarts the count.
      if (resets != 0 && $urandom_range(3, 0) == 0) request(length, $urandom_range(5, 2));
      else request(length, 0);
      drive(1'b1, $urandom_range(1, 0) ? 1 : $urandom_range(40, 1));

      // rst_n in the middle of a drain abandons it. The request rises in the second cycle after
      // rst_n, or later after a set written in the first cycle, and a new set may follow at once.
      if (count % 50 == 25) begin
        int release_cycles;
        release_cycles = ($urandom_range(2, 0) == 0) ? $urandom_range(40, 2) : 1;
        drive(1'b0, $urandom_range(200, 1));
        power_on($urandom_range(3, 1), release_cycles);
        if (resets != 0 && count % 100 == 25) begin
          drive(1'b1, (release_cycles == 1) ? 1 : 2);
          request($urandom_range(300, 1), 0);
        end
        drive(1'b1, 3);
      end
    end

    $display("bnq_rst_drain: %0d requests, %0d longer than the drain, %0d during a hold, %0d checks",
             requests, long_requests, repeated, checks);
    if (resets != 0 && repeated == 0) report("no request came during a hold");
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

module bnq_sing_tb;

  timeunit 1ns; timeprecision 1ps;

  `include "bnq_defs.vh"

  // REFERENCE
  import "DPI-C" function void bnq_sing_ref_seed(input int seed);
  import "DPI-C" function void bnq_sing_ref_make(
    input  int kind,
    input  int thr,
    input  int ntaps,
    output int taps [120]
  );
  import "DPI-C" function int bnq_sing_ref_hit(
    input int thr,
    input int taps[120]
  );
  import "DPI-C" function real bnq_sing_ref_gap(
    input int thr,
    input int taps[120]
  );
  import "DPI-C" function void bnq_sing_ref_sums(
    input int taps[120],
    output longint sums[4]
  );

  localparam int Sets = 6000;
  localparam int WatchdogCycles = 500000;
  localparam int CheckCycles = 64;  // start to done, far beyond the unit's own delay
  localparam int MaxReports = 20;
  localparam int TapValues = 4 * BNQ_NTAPS * 2;
  localparam int ThrValues = 16;
  localparam int NtapsValues = 7;  // 3, 5, ... 15
  localparam real NearGap = 1.0 / 1024.0;
  localparam longint FullScale = 64'sd1 << 27;  // Px, Py or a part of C in its top bit

  // Set kinds, numbered as in the reference
  localparam int KindNear = 0;
  localparam int KindNearFull = 1;
  localparam int KindRandom = 2;
  localparam int KindExact = 3;
  localparam int KindDegenerate = 4;

  // DUT
  logic clk;
  logic rst_n;
  logic sing_start;
  logic [3:0] sing_thr;
  logic [BNQ_TAPS_W-1:0] sing_taps;
  logic sing_busy;
  logic sing_done;
  logic sing_hit;

  bnq_adapt_sing u_sing (
      .clk       (clk),
      .rst_n     (rst_n),
      .sing_start(sing_start),
      .sing_thr  (sing_thr),
      .sing_taps (sing_taps),
      .sing_busy (sing_busy),
      .sing_done (sing_done),
      .sing_hit  (sing_hit)
  );

  // TEST STATE
  longint cycle;
  int errors;
  int reports;
  int checks;
  int hits_seen;
  int latency_min;
  int latency_max;
  int back_to_back;

  // Checks in flight, oldest first
  int want_q[$];
  int set_q[$];
  longint start_q[$];

  // Stimulus coverage
  int near_hit[ThrValues];
  int near_miss[ThrValues];
  int near_ntaps_hit[NtapsValues];
  int near_ntaps_miss[NtapsValues];
  int full_near_hit;
  int full_near_miss;
  int orthogonal_hit;
  int empty_side;
  int kind_sets[5];
  longint cross_max;
  real gap_min;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  task automatic fail(input string message);
    errors++;
    if (reports < MaxReports) $error("cycle %0d: %s", cycle, message);
    reports++;
    if (stop_on_fail) $fatal(1, "stopped at the first failed check");
  endtask

  function automatic logic [BNQ_TAPS_W-1:0] pack_taps(input int taps[TapValues]);
    logic [BNQ_TAPS_W-1:0] bus;
    for (int i = 0; i < TapValues; i++) bus[i*BNQ_TAP_W+:BNQ_TAP_W] = BNQ_TAP_W'(taps[i]);
    return bus;
  endfunction

  function automatic longint magnitude(input longint value);
    return value < 0 ? -value : value;
  endfunction

  // TAP SETS
  // Every THR and NTAPS pair in turn, with the kind of set drawn at random.
  task automatic draw_set(input int set, output int thr, output int ntaps, output int kind,
                          output int taps[TapValues], output int want);
    automatic int draw = $urandom_range(99, 0);
    thr = set % ThrValues;
    ntaps = 3 + 2 * ((set / ThrValues) % NtapsValues);
    kind = draw < 55 ? KindNear : draw < 75 ? KindNearFull : draw < 85 ? KindRandom :
        draw < 95 ? KindExact : KindDegenerate;
    bnq_sing_ref_make(kind, thr, ntaps, taps);
    want = bnq_sing_ref_hit(thr, taps);
  endtask

  // STIMULUS COVERAGE
  task automatic note_set(input int thr, input int ntaps, input int taps[TapValues],
                          input int want);
    longint sums[4];
    real gap;
    bnq_sing_ref_sums(taps, sums);
    gap = bnq_sing_ref_gap(thr, taps);
    if (sums[2] == 0 || sums[3] == 0) empty_side++;
    if (magnitude(sums[0]) > cross_max) cross_max = magnitude(sums[0]);
    if (magnitude(sums[1]) > cross_max) cross_max = magnitude(sums[1]);
    if (thr == 0 && sums[0] == 0 && sums[1] == 0 && sums[2] != 0 && sums[3] != 0) orthogonal_hit++;
    if (thr == 0 || sums[2] == 0 || sums[3] == 0) return;
    if ((gap < 0.0 ? -gap : gap) >= NearGap) return;
    if ((gap < 0.0 ? -gap : gap) < gap_min) gap_min = gap < 0.0 ? -gap : gap;
    if (want != 0) begin
      near_hit[thr]++;
      near_ntaps_hit[ntaps/2-1]++;
    end else begin
      near_miss[thr]++;
      near_ntaps_miss[ntaps/2-1]++;
    end
    if (sums[2] >= FullScale && sums[3] >= FullScale) begin
      if (want != 0) full_near_hit++;
      else full_near_miss++;
    end
  endtask

  // CHECKER
  // Outputs are read half a cycle after the edge, so a start in the same cycle is already seen.
  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown({sing_busy, sing_done})) fail("busy or done unknown");
      if (sing_done === 1'b1) begin
        if (want_q.size() == 0) begin
          fail("done without a check in flight");
        end else begin
          automatic int want = want_q.pop_front();
          automatic int set = set_q.pop_front();
          automatic int latency = int'(cycle - start_q.pop_front());
          checks++;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (sing_hit !== want[0])
            fail($sformatf("set %0d: hit %b, expected %0d", set, sing_hit, want));
          if (sing_hit === 1'b1) hits_seen++;
        end
      end
      if (start_q.size() > 0 && cycle - start_q[0] > longint'(CheckCycles))
        fail($sformatf("set %0d: no done %0d cycles after its start", set_q[0], CheckCycles));
    end
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail($sformatf("watchdog: no end after %0d cycles", WatchdogCycles));
    $display("TEST FAILED");
    $finish;
  end

  // MAIN
  // Inputs change just after an edge. The taps and the threshold stay put from a start until the
  // next start, or until the last done when none follows, as the adaptation holds them.
  initial begin
    automatic int taps[TapValues];
    automatic int set = 0;
    automatic int gap = 0;
    automatic int thr;
    automatic int ntaps;
    automatic int kind;
    automatic int want;
    automatic logic ready;
    cycle = 0;
    latency_min = CheckCycles + 1;
    latency_max = 0;
    gap_min = 1.0;
    cross_max = 0;
    rst_n = 1'b0;
    sing_start = 1'b0;
    sing_thr = 4'($urandom());
    for (int i = 0; i < BNQ_TAPS_W; i += 32) sing_taps[i+:32] = $urandom();
    bnq_sing_ref_seed($urandom());
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    draw_set(set, thr, ntaps, kind, taps, want);
    gap = $urandom_range(3, 0);

    while (set < Sets) begin
      @(posedge clk);
      #0.2;
      sing_start = 1'b0;
      ready = !sing_busy || sing_done;
      if (ready && gap > 0 && $urandom_range(1, 0) == 0) gap--;
      if (ready && gap == 0) begin
        if (sing_done === 1'b1) back_to_back++;
        sing_start = 1'b1;
        sing_thr   = 4'(thr);
        sing_taps  = pack_taps(taps);
        want_q.push_back(want);
        set_q.push_back(set);
        start_q.push_back(cycle);
        note_set(thr, ntaps, taps, want);
        kind_sets[kind]++;
        set++;
        draw_set(set, thr, ntaps, kind, taps, want);
        gap = $urandom_range(3, 0) == 0 ? 0 : $urandom_range(4, 0);
      end else if (want_q.size() == 0 || (want_q.size() == 1 && sing_done === 1'b1)) begin
        sing_thr = 4'($urandom());
        for (int i = 0; i < BNQ_TAPS_W; i += 32) sing_taps[i+:32] = $urandom();
      end
    end
    @(posedge clk);
    #0.2 sing_start = 1'b0;
    while (want_q.size() > 0) @(posedge clk);
    repeat (CheckCycles) @(posedge clk);

    // RESULTS
    $display("%0d sets checked, %0d hits, %0d started on a done, latency %0d to %0d cycles",
             checks, hits_seen, back_to_back, latency_min, latency_max);
    $display(
        "sets near the threshold %0d, full-scale near %0d, random %0d, exact %0d, degenerate %0d",
        kind_sets[KindNear], kind_sets[KindNearFull], kind_sets[KindRandom], kind_sets[KindExact],
        kind_sets[KindDegenerate]);
    $display("%0d sets with an empty side, %0d orthogonal sets at THR 0, smallest gap %g",
             empty_side, orthogonal_hit, gap_min);
    $display("full-scale sets near the threshold: %0d hits, %0d misses, largest part of C %0d",
             full_near_hit, full_near_miss, cross_max);
    for (int t = 1; t < ThrValues; t++) begin
      $display("THR %0d: %0d hits and %0d misses within %g of the threshold", t, near_hit[t],
               near_miss[t], NearGap);
      if (near_hit[t] == 0 || near_miss[t] == 0)
        fail($sformatf("THR %0d: the stimulus missed one side of the threshold", t));
    end
    for (int n = 0; n < NtapsValues; n++) begin
      $display("NTAPS %0d: %0d hits and %0d misses near the threshold", 2 * n + 3,
               near_ntaps_hit[n], near_ntaps_miss[n]);
      if (near_ntaps_hit[n] == 0 || near_ntaps_miss[n] == 0)
        fail($sformatf("NTAPS %0d: the stimulus missed one side of the threshold", 2 * n + 3));
    end
    if (full_near_hit == 0 || full_near_miss == 0)
      fail("no full-scale set on both sides of the threshold");
    if (cross_max < FullScale) fail("C never reached its top bits");
    if (orthogonal_hit == 0) fail("no orthogonal set at THR 0");
    if (empty_side == 0) fail("no set with an empty side");
    if (back_to_back == 0) fail("no start in the cycle of a done");
    if (checks != Sets) fail($sformatf("%0d sets checked, %0d started", checks, Sets));
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// DATAPATH RESET STATUS AND THE MINIMUM SOURCE RATE

// APB timing with no idle cycles: cycles from the start of an access to the
// cycle in which it completes
int write_lead;
int read_lead;

task automatic measure_apb_leads();
  int value;
  longint start;
  apb_idle_max = 0;
  start = cycle;
  apb_write(BNQ_REG_IRQ_EN, 0);
  write_lead = int'(apb_cycle - start);
  start = cycle;
  apb_read(BNQ_REG_ID, -1, value);
  read_lead = int'(apb_cycle - start);
  $display("APB write completes %0d cycles after it starts, a read %0d", write_lead, read_lead);
endtask

// STATUS.DP_RESET AND S_AXIS_TREADY EXPECTED FROM THE RESET RULES
longint dp_watch_set;  // cycle of the write that set DP_RESET
longint dp_watch_fall;  // max(t + 259, c + 2), or never before the clearing write
bit dp_watch_on;
bit dp_watch_enable;
int dp_watch_cycles;
bit dp_watch_differs;

function automatic bit dp_status_expected(input longint at);
  return at > dp_watch_set && at < dp_watch_fall;
endfunction

always @(negedge clk)
  if (cycle > 0 && rst_n === 1'b1 && dp_watch_on) begin
    bit want;
    want = dp_watch_enable && !dp_status_expected(cycle);
    dp_watch_cycles++;
    if (s_axis_tready !== want) begin
      if (!dp_watch_differs)
        fail($sformatf(
             "s_axis_tready %b, expected %0d (DP_RESET set in cycle %0d, input open from %0d)",
             s_axis_tready,
             want,
             dp_watch_set,
             dp_watch_fall
             ));
      dp_watch_differs = 1'b1;
    end else begin
      dp_watch_differs = 1'b0;
    end
  end

// Reads STATUS so that it samples the register in the target cycle, the
// first cycle of its access phase, and checks DP_RESET against the rule (the
// monitor also checks it against the model).
task automatic dp_status_read_at(input longint target);
  int value;
  bit want;
  while (cycle + 1 < target) step();
  if (cycle + 1 != target) fail($sformatf("STATUS read aimed at cycle %0d too late", target));
  apb_read(BNQ_REG_STATUS, 1 << BNQ_STATUS_DP_RESET, value);
  want = dp_status_expected(target);
  if (value[BNQ_STATUS_DP_RESET] != want)
    fail($sformatf(
         "STATUS.DP_RESET %0d in cycle %0d, expected %0d (set in %0d, falls in %0d)",
         value[BNQ_STATUS_DP_RESET],
         target,
         want,
         dp_watch_set,
         dp_watch_fall
         ));
endtask

task automatic ctrl_write_at(input longint target, input int data);
  while (cycle + write_lead < target) step();
  if (cycle + write_lead != target) fail($sformatf("CTRL write aimed at cycle %0d too late", target));
  apb_write(BNQ_REG_CTRL, data);
  if (apb_cycle != target)
    fail($sformatf("CTRL write completed in cycle %0d, aimed at %0d", apb_cycle, target));
endtask

// One datapath reset: the clearing write follows the setting write by
// delay cycles, and the polling is aligned so that one read samples STATUS
// in the cycle before the fall (phase -1) or in the cycle of the fall
// (phase 0). No read samples the cycle after the clearing write, so a fall
// in c+2 is seen from its own cycle on, and exactly on s_axis_tready, which
// is checked in every cycle while ENABLE is set.
task automatic dp_status_case(input bit enabled, input int delay, input int phase, input bit traffic);
  int ctrl_on = int'(enabled) << BNQ_CTRL_ENABLE;
  int spacing = read_lead + 1;
  longint first;
  longint offset;
  int value;
  $display("cycle %0d: ENABLE %0d, clearing write %0d cycles after the setting write, %s, phase %0d",
           cycle, enabled, delay, traffic ? "traffic" : "no traffic", phase);
  apb_read(BNQ_REG_STATUS, 1 << BNQ_STATUS_DP_RESET, value);
  if (value[BNQ_STATUS_DP_RESET]) fail("STATUS.DP_RESET set before the datapath reset");

  // setting write, then the first read that can follow it
  dp_watch_set = cycle + write_lead;
  dp_watch_fall = 64'h7FFF_FFFF_FFFF_FFFF;
  dp_watch_enable = enabled;
  ctrl_write_at(dp_watch_set, ctrl_on | (1 << BNQ_CTRL_DP_RESET));
  dp_watch_on = 1'b1;
  dp_status_read_at(cycle + 1);
  if (delay > 60) dp_status_read_at(dp_watch_set + delay / 2);

  // clearing write, then polling back to back across the fall
  first_accept = -1;
  ctrl_write_at(dp_watch_set + delay, ctrl_on);
  dp_watch_fall = dp_watch_set + 259 > apb_cycle + 2 ? dp_watch_set + 259 : apb_cycle + 2;
  first = cycle + 1;
  offset = (dp_watch_fall + phase - first) % spacing;
  if (offset < 0) offset += spacing;
  for (longint at = first + offset; at < dp_watch_fall + 2 * spacing; at += spacing)
    dp_status_read_at(at);
  repeat (4) step();
  dp_watch_on = 1'b0;
  if (traffic && enabled && first_accept != dp_watch_fall)
    fail($sformatf("held beat taken in cycle %0d, expected %0d", first_accept, dp_watch_fall));
endtask

// The clearing write at several distances from the end of the drain, with
// and without ENABLE and traffic. Each case runs once with a read in the
// cycle before the fall and once with a read in the cycle of the fall.
task automatic test_dp_status();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_4, 7);
  int delays[6] = '{10, 200, 256, 257, 258, 300};
  int idle_max = apb_idle_max;
  measure_apb_leads();
  apb_idle_max = idle_max;
  start_engine(s);
  apb_idle_max = 0;
  foreach (delays[i])
    for (int phase = -1; phase <= 0; phase++) begin
      dp_status_case(1'b1, delays[i], phase, 1'b0);
      repeat (20) step();
    end
  for (int phase = -1; phase <= 0; phase++) begin
    dp_status_case(1'b0, 20, phase, 1'b0);
    dp_status_case(1'b0, 280, phase, 1'b0);
  end
  apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);

  // a beat waiting at the input is taken in the cycle of the fall
  apb_idle_max = idle_max;
  fork
    stream_frames(0);
    begin
      for (int phase = -1; phase <= 0; phase++) begin
        wait_frames(1);
        wait_mid_frame();
        apb_idle_max = 0;
        dp_status_case(1'b1, 6, phase, 1'b1);
        apb_idle_max = idle_max;
        wait_frames(1);
        wait_mid_frame();
        apb_idle_max = 0;
        dp_status_case(1'b1, 270, phase, 1'b1);
        apb_idle_max = idle_max;
      end
      wait_frames(1);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  $display("s_axis_tready checked in %0d cycles", dp_watch_cycles);
  finish_test(200);
endtask

// MINIMUM SOURCE RATE
// The largest look-ahead of every unit: a 64-symbol BPS window, 15 taps and
// a 9-symbol MLP window. Four frames arrive at exactly the minimum rate, where
// every beat must leave at L, then four frames with one more idle cycle after
// every sixteenth beat, whose late beats must match CNT_LATE and ERR.LATE.
task automatic test_min_rate(input int mode);
  /*verilator no_inline_task*/
  settings_t s = with_bps(default_settings(mode, 15), 2, 7);
  int idle_max = apb_idle_max;
  int late_at_minimum;
  int compared_at_minimum;
  apb_idle_max = 0;
  load_bank(1, make_shape0(9, 1, 4, 4, 4), small_shape1(0), 8, 64, 1'b0, 1'b0);
  apb_idle_max = idle_max;
  s.outp = outp_value(2, 1'b1, 1);
  start_engine(s);
  gap_kind = GapMinimum;
  frame_len = 64;

  gap_index = 0;
  gap_below = 1'b0;
  stream_frames(4);
  check_quiescent();
  late_at_minimum = late_seen;
  compared_at_minimum = compared;
  $display("at the minimum rate: %0d beats compared, %0d late", compared, late_seen);

  allow_late = 1'b1;
  gap_index = 0;
  gap_below = 1'b1;
  stream_frames(4);
  check_quiescent();
  $display("just below the minimum rate: %0d beats compared, %0d late",
           compared - compared_at_minimum, late_seen - late_at_minimum);
  if (corrected == 0) fail("no output beat carried an MLP correction");
  finish_test(512);
endtask

// SOURCE BOUND ON THE LOOK-AHEAD
// Arrival cycles of the accepted beats since the last rule_clear.
longint rule_arrival[$];

always @(negedge clk)
  if (cycle > 0 && rst_n === 1'b1 && s_axis_tvalid && s_axis_tready) rule_arrival.push_back(cycle);

task automatic rule_clear();
  rule_arrival.delete();
endtask

// Late beats of one stream by the source rule of the interface specification
// (Latency and release): beat b leaves at L when beat b+h arrives within B
// cycles, or, near the honoured tlast of beat b+j, when that beat arrives
// within B - (h-j) 4/S cycles. It is exact only for a stream of one segment
// whose beats are at least 4/S cycles apart, as in the tests below.
function automatic int rule_late(input int mode, input int window);
  int steps = mode_gap(mode) + 1;  // slots of a beat
  int ahead = window / 8 + 2;
  int bound = 53 - mode;
  int beats = rule_arrival.size();
  int late = 0;
  for (int b = 0; b < beats; b++) begin
    int j = b + ahead < beats ? ahead : beats - 1 - b;
    if (rule_arrival[b+j] - rule_arrival[b] > bound - (ahead - j) * steps) late++;
  end
  return late;
endfunction

// Idle cycles between beats inside a burst and before the first beat of
// every burst after the first, so that the first beat of a burst arrives gap
// cycles after the last beat of the one before.
task automatic send_bursts(input int mode, input int bursts, input int gap);
  int total = 32 * bursts;
  stream_busy = 1'b1;
  for (int b = 0; b < total; b++) begin
    if (b > 0) idle(b % 32 == 0 ? gap - 1 : mode_gap(mode));
    send_beat(b % 64 == 0, b == total - 1);
  end
  idle(0);
  stream_busy = 1'b0;
endtask

// Checks one stream's late beats against the rule, the model and the design.
task automatic expect_late(input string label, input int want, input int late_before);
  int value;
  int seen = late_seen - late_before;
  apb_read(BNQ_REG_CNT_LATE, -1, value);
  $display("%s: %0d beats, %0d late by the rule, %0d by the model, CNT_LATE %0d (model %0d)",
           label, rule_arrival.size(), want, seen, value, apb_expected);
  if (seen != want)
    fail($sformatf("%s: the model gives %0d late beats, the source rule %0d", label, seen, want));
  if (apb_expected != late_seen)
    fail($sformatf("%s: the model counts %0d late beats and gave out %0d", label, apb_expected,
                   late_seen));
endtask

// Bursts of 32 beats at the mode rate. The first stream keeps the largest gap
// of the source bound and no beat may be late. The second has one more cycle
// in every gap, which makes the h beats before each gap late.
task automatic test_burst_bound(input int mode, input int window, input int bursts);
  /*verilator no_inline_task*/
  settings_t s = with_bps(default_settings(mode, 15), 2, window / 8 - 1);
  int steps = mode_gap(mode) + 1;  // slots of a beat
  int ahead = window / 8 + 2;
  int gap = 53 - mode - (ahead - 1) * steps;
  int want;
  int late_before;
  start_engine(s);

  rule_clear();
  send_bursts(mode, bursts, gap);
  check_quiescent();
  want = rule_late(mode, window);
  if (want != 0) fail($sformatf("the source rule makes %0d beats late at the bound", want));
  expect_late($sformatf("gap %0d", gap), want, 0);

  allow_late = 1'b1;
  late_before = late_seen;
  rule_clear();
  send_bursts(mode, bursts, gap + 1);
  check_quiescent();
  want = rule_late(mode, window);
  if (want != ahead * (bursts - 1))
    fail($sformatf("the source rule makes %0d beats late past the bound, expected %0d", want,
                   ahead * (bursts - 1)));
  expect_late($sformatf("gap %0d", gap + 1), want, late_before);
  if (late_seen == 0) fail("no beat late one cycle past the source bound");
  finish_test(64 * bursts);
endtask

// Bursts of 32 beats at the mode rate with 97 cycles between them. The h =
// 10 beats before each gap are late, 80 of 256.
task automatic test_min_rate_burst();
  /*verilator no_inline_task*/
  settings_t s = with_bps(default_settings(BNQ_RATE_4, 15), 2, 7);
  int idle_max = apb_idle_max;
  int want;
  apb_idle_max = 0;
  load_bank(1, make_shape0(9, 1, 4, 4, 4), small_shape1(0), 8, 64, 1'b0, 1'b0);
  apb_idle_max = idle_max;
  s.outp = outp_value(2, 1'b1, 1);
  start_engine(s);
  gap_kind = GapBurst;
  burst_gap = 96;
  gap_index = 1;
  frame_len = 64;
  allow_late = 1'b1;
  rule_clear();
  stream_frames(4);
  check_quiescent();
  want = rule_late(BNQ_RATE_4, 64);
  if (want != 80) fail($sformatf("the source rule makes %0d beats late, expected 80", want));
  expect_late("bursts with 97 cycles between them", want, 0);
  if (corrected == 0) fail("no output beat carried an MLP correction");
  finish_test(256);
endtask

// STREAM TAIL WITHOUT A DRAIN PAD
// Late beats among the first tail_beats outputs after tail_from compared beats.
int tail_from;
int tail_beats;
int tail_late_base;
int tail_late;
bit tail_watch;

always @(negedge clk)
  if (tail_watch && compared >= tail_from + tail_beats) begin
    tail_late = late_seen - tail_late_base;
    tail_watch = 1'b0;
  end

// A stream of 20 beats ends with tlast, and the next stream starts in the
// cycle after it, so no pad is cut between them. The next stream pauses for
// 100 cycles after its first beat, and the last beats of the first stream
// wait for the windows of the new stream's first slots. The second pass has
// one pad between the streams, and no beat of the first stream is late. The
// first beats of the second stream wait for their own window in both passes.
task automatic test_stream_tail();
  /*verilator no_inline_task*/
  settings_t s = with_bps(default_settings(BNQ_RATE_4, 15), 2, 7);
  int value;
  int tail[2];
  start_engine(s);
  allow_late = 1'b1;
  for (int pass = 0; pass < 2; pass++) begin
    int late_before = late_seen;
    tail_from = compared;
    tail_beats = 20;
    tail_late_base = late_seen;
    tail_watch = 1'b1;
    stream_busy = 1'b1;
    for (int b = 0; b < 20; b++) send_beat(b == 0, b == 19);
    if (pass == 1) idle(1);
    send_beat(1'b1, 1'b0);
    idle(100);
    for (int b = 1; b < 40; b++) send_beat(1'b0, b == 39);
    idle(0);
    stream_busy = 1'b0;
    check_quiescent();
    if (tail_watch) fail("the first stream's beats never left");
    tail[pass] = tail_late;
    apb_read(BNQ_REG_CNT_LATE, -1, value);
    $display("%s: %0d late in the first stream, %0d in the second, CNT_LATE %0d (model %0d)",
             pass == 0 ? "no pad" : "one pad", tail_late, late_seen - late_before - tail_late, value,
             apb_expected);
    if (apb_expected != late_seen)
      fail($sformatf("the model counts %0d late beats and gave out %0d", apb_expected, late_seen));
  end
  if (tail[0] == 0) fail("no beat of the first stream late without a pad");
  if (tail[1] != 0) fail($sformatf("%0d beats of the first stream late after a pad", tail[1]));
  finish_test(118);
endtask

task automatic run_timing_test(output bit found);
  found = 1;
  case (test_name)
    "dp_status": test_dp_status();
    "min_rate_m4": test_min_rate(BNQ_RATE_4);
    "min_rate_m2": test_min_rate(BNQ_RATE_2);
    "min_rate_m1": test_min_rate(BNQ_RATE_1);
    "min_rate_burst": test_min_rate_burst();
    "burst_bound_m4": test_burst_bound(BNQ_RATE_4, 64, 4);
    "burst_bound_m2": test_burst_bound(BNQ_RATE_2, 64, 4);
    "burst_bound_m1": test_burst_bound(BNQ_RATE_1, 64, 4);
    "burst_bound_n32": test_burst_bound(BNQ_RATE_2, 32, 4);
    "stream_tail": test_stream_tail();
    default: found = 0;
  endcase
endtask

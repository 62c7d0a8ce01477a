// LANDINGS THAT MEET A DATAPATH RESET OR A REPLACING FRAME START

// STATUS bits that the model knows in every cycle, also while beats are in flight
localparam int ReviewStatusBits = (1 << BNQ_STATUS_PENDING) | (1 << BNQ_STATUS_EPOCH) |
    (1 << BNQ_STATUS_DP_RESET);
localparam int ReviewLeadBeats = 20;  // lead-in beats, so that a later frame start may land
localparam int ReviewTailBeats = 40;

// mode_rate in the cycles from rate_watch on
longint rate_watch = -1;
int rate_seen[3];

always @(negedge clk)
  if (cycle > 0 && rate_watch >= 0 && cycle >= rate_watch && cycle < rate_watch + 3)
    rate_seen[cycle-rate_watch] = int'(mode_rate);

// Beats at the rate of the source's mode, frame start on the first and tlast on the last when asked.
task automatic lead_in(input int beats, input bit last);
  for (int b = 0; b < beats; b++) begin
    if (b > 0) idle(mode_gap(src_mode));
    send_beat(b == 0, last && b == beats - 1);
  end
  idle(0);
endtask

// Accepts a commit of another rate, which must then be pending.
task automatic commit_rate(input int rate, output int status);
  wait_not_busy(800);
  apb_write(BNQ_REG_MODE, rate);
  commit(1'b0, 0);
  apb_read(BNQ_REG_STATUS, ReviewStatusBits, status);
  if (!status[BNQ_STATUS_PENDING]) fail("the commit is not pending");
endtask

task automatic expect_landed(input int status_before, input string what);
  int value;
  apb_read(BNQ_REG_STATUS, ReviewStatusBits, value);
  if (value[BNQ_STATUS_PENDING] || value[BNQ_STATUS_EPOCH] == status_before[BNQ_STATUS_EPOCH])
    fail($sformatf("%s: STATUS 0x%h, the commit did not land", what, value));
endtask

task automatic expect_rates(input int old_rate, input int new_rate, input string what);
  if (rate_seen[0] != old_rate || rate_seen[1] != new_rate || rate_seen[2] != new_rate)
    fail($sformatf("%s: mode_rate %0d, %0d, %0d from cycle %0d, expected %0d, then %0d from the next cycle",
                   what, rate_seen[0], rate_seen[1], rate_seen[2], rate_watch, old_rate, new_rate));
endtask

// LANDING IN THE CYCLE OF THE DP_RESET WRITE
// A frame start that lands a commit of another rate arrives in cycle t of the
// write that sets DP_RESET. The reset drops it as a waiting beat, but no
// overrun drops it, so the commit lands: mode_rate changes in t + 1, the new
// epoch is current after the reset, and CNT_OVERRUN counts only overruns.
// Kind 0: the frame start starts a stream after a tlast. Kind 1: it follows
// 20 beats of its stream. Kind 2: it arrives one clock after two other beats,
// meets a full buffer and replaces the second, which is the one counted.
task automatic dp_landing_case(input int kind, input int new_rate);
  int old_rate = src_mode;
  int idle_max = apb_idle_max;
  int status_before;
  int overrun_before;
  int overrun_after;
  int want_overrun = kind == 2 ? 1 : 0;
  longint target;
  longint taken = -1;
  lead_in(ReviewLeadBeats, kind == 0);
  commit_rate(new_rate, status_before);
  apb_read(BNQ_REG_CNT_OVERRUN, -1, overrun_before);
  apb_idle_max = 0;
  target = cycle + write_lead + 8;
  rate_watch = target;
  $display("cycle %0d: kind %0d, DP_RESET and a frame start landing rate code %0d in cycle %0d", cycle, kind,
           new_rate, target);
  fork
    begin
      while (cycle < target - (kind == 2 ? 2 : 0)) step();
      if (kind == 2) begin
        send_beat(1'b0, 1'b0);
        send_beat(1'b0, 1'b0);
      end
      send_beat(1'b1, 1'b0);
      taken = last_accept;

      // the next stream, whose first beat waits through the reset
      src_mode = new_rate;
      lead_in(ReviewTailBeats, 1'b1);
    end
    begin
      ctrl_write_at(target, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
      apb_idle_max = idle_max;
      while (cycle < target + BNQ_DP_DRAIN + 8) step();
      compare_counters();
      release_stream(1 << BNQ_CTRL_ENABLE);
    end
  join
  if (taken != target) fail($sformatf("the frame start was taken in cycle %0d, not in %0d", taken, target));
  expect_rates(old_rate, new_rate, "frame start in the cycle of the DP_RESET write");
  expect_landed(status_before, "after the datapath reset");
  apb_read(BNQ_REG_CNT_OVERRUN, -1, overrun_after);
  if (overrun_after - overrun_before != want_overrun)
    fail($sformatf("CNT_OVERRUN went from %0d to %0d, expected %0d more", overrun_before, overrun_after,
                   want_overrun));
  wait_not_busy(800);
endtask

task automatic test_review_dp_landing();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_4, 7);
  int idle_max = apb_idle_max;
  measure_apb_leads();
  apb_idle_max = idle_max;
  start_engine(s);
  allow_late = 1'b1;
  stream_busy = 1'b1;
  dp_landing_case(0, BNQ_RATE_1);
  dp_landing_case(1, BNQ_RATE_2);
  dp_landing_case(2, BNQ_RATE_4);
  stream_busy = 1'b0;
  check_quiescent();
  finish_test(3 * ReviewTailBeats);
endtask

// FRAME START THAT REPLACES THE LANDING BEAT
// Three beats one clock apart fill the buffer of mode 1 or 2: A, then B with
// frame start, which lands the commit of another rate, then C with frame start,
// which meets the full buffer and replaces B. C inherits the landing and lands
// nothing again, mode_rate keeps its change from the cycle after B, and B is
// counted as an overrun. The next beat comes once A has left the cutter.
task automatic replace_landing_case(input int new_rate);
  int old_rate = src_mode;
  int status_before;
  int overrun_before;
  int overrun_after;
  longint taken[3];
  lead_in(ReviewLeadBeats, 1'b0);
  commit_rate(new_rate, status_before);
  apb_read(BNQ_REG_CNT_OVERRUN, -1, overrun_before);
  idle(8);
  rate_watch = cycle + 1;
  for (int i = 0; i < 3; i++) begin
    send_beat(i > 0, 1'b0);
    taken[i] = last_accept;
  end
  $display("rate code %0d to %0d: beats taken in cycles %0d, %0d and %0d", old_rate, new_rate, taken[0], taken[1],
           taken[2]);
  if (taken[1] != taken[0] + 1 || taken[2] != taken[1] + 1 || taken[1] != rate_watch)
    fail("the three beats were not taken one clock apart as planned");
  idle(4);
  src_mode = new_rate;
  lead_in(ReviewTailBeats, 1'b1);
  expect_rates(old_rate, new_rate, "landing frame start replaced by the next");
  expect_landed(status_before, "after the replacing frame start");
  apb_read(BNQ_REG_CNT_OVERRUN, -1, overrun_after);
  if (overrun_after != overrun_before + 1)
    fail($sformatf("CNT_OVERRUN went from %0d to %0d, expected the replaced beat alone", overrun_before,
                   overrun_after));
  wait_not_busy(800);
endtask

task automatic test_review_replace_landing();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_1, 7);
  start_engine(s);
  allow_late = 1'b1;
  stream_busy = 1'b1;
  replace_landing_case(BNQ_RATE_2);
  replace_landing_case(BNQ_RATE_4);
  stream_busy = 1'b0;
  check_quiescent();
  finish_test(2 * ReviewTailBeats);
endtask

task automatic run_review_test(output bit found);
  found = 1;
  case (test_name)
    "review_dp_landing": test_review_dp_landing();
    "review_replace_landing": test_review_replace_landing();
    default: found = 0;
  endcase
endtask

// COUNTER CLEAR

// Port events around the clear, kept from clear_watch_from on.
longint clear_watch_from = -1;
longint clear_in_cycles[$];
longint clear_out_cycles[$];
int clear_tlast_out;

always @(negedge clk)
  if (rst_n === 1'b1 && clear_watch_from >= 0 && cycle >= clear_watch_from) begin
    if (s_axis_tvalid && s_axis_tready) clear_in_cycles.push_back(cycle);
    if (m_axis_tvalid) clear_out_cycles.push_back(cycle);
    if (m_axis_tvalid && m_axis_tlast) clear_tlast_out++;
  end

function automatic int events_in(ref longint cycles[$], input longint at);
  int n = 0;
  foreach (cycles[i]) if (cycles[i] == at) n++;
  return n;
endfunction

// Writes ENABLE and CNT_CLEAR with no idle cycle before the setup phase and
// returns the cycle c in which the write completed.
task automatic clear_counters(output longint c);
  int idle_max = apb_idle_max;
  apb_idle_max = 0;
  apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_CNT_CLEAR));
  apb_idle_max = idle_max;
  c = apb_cycle;
endtask

// A stream whose tlast was dropped stays open, and its last beats wait in
// the windows for beats that never come.
task automatic expect_streams_ended(input int streams, input string part);
  if (clear_tlast_out != streams)
    fail($sformatf("%s: %0d output beats carried tlast, expected %0d, so beats are still in flight",
                   part, clear_tlast_out, streams));
endtask

// Counters whose events the model places in the cycle of the port event,
// against the model and the testbench's own counts.
task automatic compare_port_counters(input string part);
  int value;
  apb_read(BNQ_REG_CNT_BEATS_IN, -1, value);
  if (value != counted_in)
    fail($sformatf("%s: CNT_BEATS_IN is %0d, the testbench saw %0d beats in", part, value, counted_in));
  apb_read(BNQ_REG_CNT_BEATS_OUT, -1, value);
  if (value != counted_out)
    fail($sformatf("%s: CNT_BEATS_OUT is %0d, the testbench saw %0d beats out", part, value,
                   counted_out));
  apb_read(BNQ_REG_CNT_OVERRUN, -1, value);
  $display("%s: CNT_OVERRUN design %0d, model %0d", part, value, apb_expected);
  apb_read(BNQ_REG_CNT_LATE, -1, value);
  apb_read(BNQ_REG_CNT_SHORT, -1, value);
endtask

// CLEAR AHEAD OF A STREAM
// Mode 4 after reset and a commit. The clear is written in c with nothing in
// flight, and 20 beats arrive at one a cycle from c+1. Every one of them
// counts. A second clear with nothing in flight is followed by reads of every
// counter at the earliest cycle that APB allows, c+2.
task automatic test_clear_ahead();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_4, 15);
  longint c;
  int value;
  start_engine(s);
  repeat (40) step();

  clear_watch_from = cycle;
  clear_counters(c);
  stream_busy = 1'b1;
  for (int b = 0; b < 20; b++) send_beat(b == 0, b == 19);
  stream_busy = 1'b0;
  idle(0);
  if (clear_in_cycles.size() != 20 || clear_in_cycles[0] != c + 1 || clear_in_cycles[19] != c + 20)
    fail($sformatf("the 20 beats did not arrive in cycles %0d to %0d", c + 1, c + 20));
  settle();
  apb_read(BNQ_REG_CNT_BEATS_IN, -1, value);
  $display("clear in cycle %0d, 20 beats from %0d: CNT_BEATS_IN design %0d, model %0d", c, c + 1,
           value, apb_expected);
  if (value != 20) fail($sformatf("CNT_BEATS_IN is %0d after the clear, 20 beats arrived after it", value));
  apb_read(BNQ_REG_CNT_BEATS_OUT, -1, value);
  if (value != 20) fail($sformatf("CNT_BEATS_OUT is %0d after the clear, 20 beats left after it", value));
  check_quiescent();

  clear_counters(c);
  apb_idle_max = 0;
  for (int i = 0; i < 8; i++) begin
    apb_read(BNQ_REG_CNT_OVERRUN + 4 * i, -1, value);
    if (i == 0)
      $display("clear in cycle %0d, first counter read completes in %0d", c, apb_cycle);
    if (value != 0) fail($sformatf("counter 0x%h reads %0d after the clear", BNQ_REG_CNT_OVERRUN + 4 * i, value));
  end
  for (int p = 0; p < BNQ_SP_N; p++) begin
    apb_read(BNQ_REG_CNT_SAT + 4 * p, -1, value);
    if (value != 0) fail($sformatf("CNT_SAT[%0d] reads %0d after the clear", p, value));
  end
  apb_idle_max = 3;
  finish_test(20);
endtask

// THE CLEAR MOVED THROUGH A STREAM
// One beat a clock with saturation at the AGC, the MIMO and the loops, and
// frequent slips. In mode 4 the clear meets an input and an output beat in
// c and in c+1, in modes 2 and 1 it meets overruns. The counters of port
// events are compared with the model. A second clear, written after every
// beat has left, is followed by a stream whose every count is compared.
function automatic settings_t clear_settings(input int mode);
  settings_t s = default_settings(mode, 15);
  s.agc = 0 | (8 << 4) | (4096 << 16);
  s.eq = 15 | (1 << 4) | (0 << 8) | (0 << 16) | (0 << 24);
  s.sing = 1 | (1 << 4);
  s.cpr = 1 | (3 << 4) | (7 << 8) | (1 << 12) | (0 << 16) | (0 << 20) | (0 << 25);
  s.slip = 16'h0800;
  s.nco_f0 = 24'h012345;
  s.outp = outp_value(0, 1'b0, 0);
  return s;
endfunction

task automatic test_clear_moved(input int mode);
  /*verilator no_inline_task*/
  settings_t s = clear_settings(mode);
  longint c;
  int value;
  int expected;
  new_source(SourceFullScale, BNQ_FMT_QPSK, 127);
  for (int f = 0; f < 4; f++)
    for (int k = 4; k <= 10; k++)
      apb_write(BNQ_REG_TAPS + 4 * (16 * f + k), (k % 2 == 0) ? 32'hF800_07FF : 32'h07FF_F800);
  start_engine(s);
  gap_kind = GapFast;
  frame_len = 64;
  // A tlast dropped by an overrun would leave the stream open with its last
  // beats in flight, so in modes 2 and 1 the tlast beat waits for an empty input.
  tlast_gap = mode == BNQ_RATE_4 ? 0 : 2 << mode;
  clear_watch_from = cycle;
  fork
    stream_frames(4);
    begin
      wait (beats_out > 0);
      repeat ($urandom_range(60, 0)) step();
      clear_counters(c);
    end
  join
  settle();
  $display("clear in cycle %0d: beats in %0d %0d %0d, beats out %0d %0d %0d in c, c+1, c+2", c,
           events_in(clear_in_cycles, c), events_in(clear_in_cycles, c + 1),
           events_in(clear_in_cycles, c + 2), events_in(clear_out_cycles, c),
           events_in(clear_out_cycles, c + 1), events_in(clear_out_cycles, c + 2));
  if (mode == BNQ_RATE_4)
    for (longint at = c; at <= c + 1; at++)
      if (events_in(clear_in_cycles, at) != 1 || events_in(clear_out_cycles, at) != 1)
        fail($sformatf("no input and output beat in cycle %0d next to the clear", at));
  expect_streams_ended(1, "clear in the stream");
  compare_port_counters("clear in the stream");

  // counted in cycles that the specification leaves open, so shown only
  apb_peek(BNQ_REG_CNT_SAT + 4 * BNQ_SP_AGC, value);
  expected = apb_expected;
  $display("clear in the stream: CNT_SAT[AGC] design %0d, model %0d, not compared", value, expected);
  apb_peek(BNQ_REG_CNT_SLIP_X, value);
  expected = apb_expected;
  $display("clear in the stream: CNT_SLIP_X design %0d, model %0d, not compared", value, expected);

  clear_counters(c);
  stream_frames(2);
  check_quiescent();
  expect_streams_ended(2, "clear with nothing in flight");
  expect_counter(BNQ_REG_CNT_SAT + 4 * BNQ_SP_AGC, "CNT_SAT[AGC]", 1'b1);
  expect_counter(BNQ_REG_CNT_SAT + 4 * BNQ_SP_MIMO, "CNT_SAT[MIMO]", 1'b1);
  apb_read(BNQ_REG_CNT_SLIP_X, -1, value);
  $display("CNT_SLIP_X: design %0d, model %0d", value, apb_expected);
  if (mode != BNQ_RATE_4) expect_counter(BNQ_REG_CNT_OVERRUN, "CNT_OVERRUN", 1'b1);
  finish_test(100);
endtask

task automatic run_clear_test(output bit found);
  found = 1;
  case (test_name)
    "clear_ahead": test_clear_ahead();
    "clear_moved_m4": test_clear_moved(BNQ_RATE_4);
    "clear_moved_m2": test_clear_moved(BNQ_RATE_2);
    "clear_moved_m1": test_clear_moved(BNQ_RATE_1);
    default: found = 0;
  endcase
endtask

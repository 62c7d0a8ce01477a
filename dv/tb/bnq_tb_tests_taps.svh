// TAPS IN FORCE AFTER A RESET

localparam int TapsFirst = 1;  // T1, near the identity with a small cross term
localparam int TapsSecond = 2;  // T2, the polarizations swapped at half gain and rotated

function automatic int tap_word(input int i, input int q);
  return (i & 32'hFFF) | ((q & 32'hFFF) << 16);
endfunction

function automatic int tap_of_set(input int set, input int f, input int k);
  case (set)
    TapsFirst: begin
      if (k == 7 && (f == 0 || f == 3)) return tap_word(1000, 60);
      if (k == 6 && f == 1) return tap_word(-90, 30);
    end
    TapsSecond: begin
      if (k == 7 && (f == 1 || f == 2)) return tap_word(360, -360);
      if (k == 8 && f == 0) return tap_word(-200, 0);
    end
    default: if (k == 7 && (f == 0 || f == 3)) return tap_word(1024, 0);
  endcase
  return 0;
endfunction

// Writes every tap of a set, each write expected to complete without PSLVERR.
task automatic write_tap_set(input int set);
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < BNQ_NTAPS; k++)
      apb_write_expect(BNQ_REG_TAPS + 4 * (16 * f + k), tap_of_set(set, f, k), 1'b0);
endtask

// Reads a few taps back against the model.
task automatic read_taps_back();
  int value;
  for (int f = 0; f < 4; f++) apb_read(BNQ_REG_TAPS + 4 * (16 * f + 7), -1, value);
endtask

// Sets and clears DP_RESET and polls until STATUS.DP_RESET falls.
task automatic dp_reset_and_wait();
  int value;
  int polls = 0;
  apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
  apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);
  do begin
    apb_read(BNQ_REG_STATUS, -1, value);
    polls++;
    if (polls > 400) begin
      fail("STATUS.DP_RESET never fell");
      return;
    end
  end while (value[BNQ_STATUS_DP_RESET]);
endtask

task automatic expect_pending(input bit want, input string part);
  int value;
  apb_read(BNQ_REG_STATUS, -1, value);
  if (value[BNQ_STATUS_PENDING] != want)
    fail($sformatf("%s: STATUS.PENDING is %0d, the test expects %0d", part, value[BNQ_STATUS_PENDING],
                   want));
endtask

// T1 committed with GO and RESTART and in use by a stream of 40 beats at
// the mode pace that has left.
task automatic start_with_first_taps(input settings_t s);
  write_settings(s);
  write_tap_set(TapsFirst);
  commit(1'b1, 0);
  src_mode = s.mode & 3;
  enable();
  send_stream(40, -1, 0);
  settle();
  wait_not_busy(800);
endtask

// DATAPATH RESET WITH UNCOMMITTED TAPS
// T2 is written without a commit before the datapath reset. The second
// stream is equalized with T1, the taps of the settings in force.
task automatic test_taps_dp_reset();
  /*verilator no_inline_task*/
  settings_t s = default_settings($urandom_range(2, 0), 15);
  gap_kind = GapModeRate;
  start_with_first_taps(s);
  write_tap_set(TapsSecond);
  dp_reset_and_wait();
  send_stream(40, -1, 0);
  check_quiescent();
  read_taps_back();
  finish_test(80);
endtask

// RST_N WITH UNCOMMITTED TAPS
// Taps written after rst_n without a commit leave the reset taps in force,
// both after the first reset and after one that follows a commit of T1.
task automatic test_taps_rst();
  /*verilator no_inline_task*/
  settings_t s = default_settings($urandom_range(2, 0), 15);
  gap_kind = GapModeRate;
  write_tap_set(TapsSecond);
  src_mode = BNQ_RATE_4;
  enable();
  send_stream(40, -1, 0);
  settle();

  start_with_first_taps(s);
  pulse_rst_n(5);
  write_tap_set(TapsSecond);
  read_taps_back();
  src_mode = BNQ_RATE_4;
  enable();
  send_stream(40, -1, 0);
  check_quiescent();
  finish_test(120);
endtask

// A COMMIT PENDING ACROSS A DATAPATH RESET
// T2 is committed with RESTART after the first stream and waits for a
// frame start through the datapath reset. The second stream opens without
// frame start, so the old epoch restarts with T1, and its frame start on
// beat 20 lands the pending set with T2.
task automatic test_taps_pending();
  /*verilator no_inline_task*/
  settings_t s = default_settings($urandom_range(2, 0), 15);
  gap_kind = GapModeRate;
  start_with_first_taps(s);
  write_tap_set(TapsSecond);
  commit(1'b1, 0);
  expect_pending(1'b1, "before the datapath reset");
  dp_reset_and_wait();
  expect_pending(1'b1, "after the datapath reset");
  stream_busy = 1'b1;
  for (int b = 0; b < 40; b++) begin
    int gap = b == 0 ? 0 : choose_gap();
    if (gap > 0) idle(gap);
    send_beat(b == 20, b == 39);
  end
  idle(0);
  stream_busy = 1'b0;
  settle();
  expect_pending(1'b0, "after the second stream");
  check_quiescent();
  read_taps_back();
  finish_test(80);
endtask

task automatic run_taps_test(output bit found);
  found = 1;
  case (test_name)
    "taps_dp_reset": test_taps_dp_reset();
    "taps_rst": test_taps_rst();
    "taps_pending": test_taps_pending();
    default: found = 0;
  endcase
endtask

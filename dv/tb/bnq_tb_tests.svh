// HELPERS
int budget_by_mode[3] = '{384, 768, 1536};
longint first_accept;

always @(negedge clk)
  if (rst_n === 1'b1 && s_axis_tvalid && s_axis_tready && first_accept < 0)
    first_accept = cycle;

function automatic int small_shape1(input int act);
  return make_shape1(5, 5, 5, 6, act, 2);
endfunction

// One stream of n beats with frame start on its first beat and tlast on
// its last, plus an early tlast at beat short_at when that is not negative.
task automatic send_stream(input int beats, input int short_at, input int first_gap);
  stream_busy = 1'b1;
  for (int b = 0; b < beats; b++) begin
    int gap = b == 0 ? first_gap : choose_gap();
    if (gap > 0) idle(gap);
    send_beat(b == 0, b == beats - 1 || b == short_at);
  end
  idle(0);
  stream_busy = 1'b0;
endtask

task automatic wait_frames(input int count);
  int target = frames_sent + count;
  wait (frames_sent >= target);
endtask

// Polls until the pending commit has landed.
task automatic wait_landed(input int limit);
  int value;
  int polls = 0;
  do begin
    apb_peek(BNQ_REG_STATUS, value);
    polls++;
    if (polls > limit) begin
      fail("STATUS.PENDING never fell");
      return;
    end
  end while (value[BNQ_STATUS_PENDING]);
endtask

// Takes rst_n low for some cycles, starts an APB read of ID in the first
// cycle after it rises and checks that the read completes soon after the
// synchronizer releases.
task automatic reset_mid_traffic();
  longint released;
  int value;
  int idle_max = apb_idle_max;
  step();
  rst_n = 1'b0;
  repeat (5) step();
  rst_n = 1'b1;
  released = cycle;
  apb_idle_max = 0;
  apb_read(BNQ_REG_ID, -1, value);
  apb_idle_max = idle_max;
  if (apb_cycle - released > 8)
    fail($sformatf(
         "APB read after rst_n took until cycle %0d, reset ended in %0d", apb_cycle, released));
  if (value != BNQ_ID_VALUE) fail($sformatf("ID after rst_n reads 0x%h", value));
  apb_read(BNQ_REG_VERSION, -1, value);
  if (value != 32'h0000_0100) fail($sformatf("VERSION after rst_n reads 0x%h, not 1.0", value));
endtask

// Checks that the beat held during a reset is taken in the cycle after
// the write that lets the stream in. After a datapath reset it is taken two
// cycles after that write, and no earlier than three cycles after the drain
// that follows the write that set DP_RESET.
task automatic release_stream(input int ctrl_value);
  int idle_max = apb_idle_max;
  longint released;
  longint due;
  bit from_dp_reset = dp_reset_on;
  longint drain_end = dp_reset_set + BNQ_DP_DRAIN + 3;
  int value;
  apb_idle_max = 0;
  first_accept = -1;
  apb_write(BNQ_REG_CTRL, ctrl_value);
  released = apb_cycle;
  due = from_dp_reset ? (released + 2 > drain_end ? released + 2 : drain_end) : released + 1;
  apb_peek(BNQ_REG_STATUS, value);
  apb_idle_max = idle_max;
  while (cycle < due + 3) step();
  if (first_accept != due)
    fail($sformatf(
         "held beat taken in cycle %0d, expected %0d, CTRL write completed in %0d", first_accept, due,
         released));
endtask

task automatic dp_reset_pulse(input int cycles);
  apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
  repeat (cycles) step();
  release_stream(1 << BNQ_CTRL_ENABLE);
endtask

// QPSK END TO END
task automatic test_e2e(input int mode);
  /*verilator no_inline_task*/
  settings_t s = default_settings(mode, 3);
  int shape_a = make_shape0(3, 1, 8, 4, 4);
  int shape_b = make_shape0(5, 1, 12, 4, 4);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_frames(3);

      // 15 taps, adaptation restarts from the centre spike
      s.eq = (s.eq & ~32'hF) | 15;
      wait_mid_frame();
      write_settings(s);
      commit(1'b1, 0);
      wait_not_busy(800);

      // first network into bank 1, swapped in at a frame start
      load_bank(1, shape_a, small_shape1(0), 8, 64, 1'b0, 1'b0);
      s.outp = outp_value(2, 1'b1, 1);
      apb_write(BNQ_REG_OUTP, s.outp);
      wait_mid_frame();
      commit(1'b0, 0);
      wait_not_busy(800);
      wait_frames(1);

      // second network into bank 0, swapped in at a frame start
      load_bank(0, shape_b, small_shape1(1), 8, 64, 1'b0, 1'b0);
      s.outp = outp_value(2, 1'b1, 0);
      apb_write(BNQ_REG_OUTP, s.outp);
      wait_mid_frame();
      commit(1'b0, 0);
      wait_not_busy(800);
      wait_frames(2);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  if (corrected == 0) fail("no output beat carried an MLP correction");
  finish_test(1000);
endtask

// QAM WITH RDE, DD AND THE DECISION-AIDED DETECTOR
task automatic test_qam(input int format, input int mode);
  /*verilator no_inline_task*/
  settings_t s = default_settings(mode, 9);
  int dec_shift = format == BNQ_FMT_QAM16 ? 6 : 5;
  int shape0 = make_shape0(3, 1, 8, 4, 4);
  new_source(SourceChannel, format, 100);
  s.mode = mode | (format << 4);
  s.agc_target = format == BNQ_FMT_QAM16 ? 40960 : 43008;
  s.eq = 9 | (1 << 4) | (2 << 8) | (13 << 16) | (11 << 24);
  s.dd = 1 | (2 << 4) | (16'h4000 << 16);
  s.sing = 1 | (14 << 4);
  s.cpr = 2 | (3 << 4) | (dec_shift << 8) | (1 << 12) | (2 << 16) | (16 << 20) | (31 << 25);
  load_bank(1, shape0, small_shape1(0), 8, 64, 1'b0, 1'b0);
  s.outp = outp_value(2, 1'b1, 1);
  start_engine(s);
  fork
    stream_frames(24);
    begin
      wait_frames(8);
      s.eq = (s.eq & ~32'hF) | 15;
      apb_write(BNQ_REG_EQ, s.eq);
      wait_mid_frame();
      commit(1'b0, 0);
    end
  join
  check_quiescent();
  finish_test(1000);
endtask

// FULL RATE
task automatic test_sustain();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_4, 15);
  int shape0 = find_shape(ShapeAtBudget, 384);
  load_bank(1, shape0, small_shape1(0), 4, 64, 1'b0, 1'b0);
  s.outp = outp_value(2, 1'b1, 1);
  start_engine(s);
  gap_kind  = GapModeRate;
  frame_len = 256;
  stream_frames(64);
  check_quiescent();
  expect_counter(BNQ_REG_CNT_OVERRUN, "CNT_OVERRUN", 1'b0);
  if (corrected == 0) fail("no output beat carried an MLP correction");
  finish_test(16384);
endtask

// COMMITS UNDER TRAFFIC
task automatic test_commit();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_1, 7);
  int shape0 = find_shape(ShapeAtBudget, 384);
  int value;
  load_bank(1, shape0, small_shape1(0), 4, 64, 1'b0, 1'b0);
  s.outp = outp_value(2, 1'b1, 1);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_frames(2);
      wait_not_busy(800);

      // landing on the next frame start
      s.eq = (s.eq & ~32'hF) | 9;
      apb_write(BNQ_REG_EQ, s.eq);
      wait_mid_frame();
      commit(1'b1, 0);
      apb_peek(BNQ_REG_STATUS, value);
      if (!value[BNQ_STATUS_PENDING] || !value[BNQ_STATUS_BUSY])
        fail($sformatf("STATUS 0x%h right after an accepted commit", value));
      wait_frames(1);
      repeat (16) step();
      apb_peek(BNQ_REG_STATUS, value);
      if (value[BNQ_STATUS_PENDING]) fail("commit still pending after the next frame start");
      wait_not_busy(800);

      // unmapped addresses
      apb_write_expect(16'h0300, $urandom, 1'b1);
      apb_read(16'h01F0, -1, value);
      if (!apb_err) fail("read of an unmapped address completed without pslverr");
      apb_read(BNQ_REG_ERR, 1 << BNQ_ERR_APB, value);
      if (!value[BNQ_ERR_APB]) fail("ERR.APB not set after an unmapped access");

      // back-to-back commits
      wait_mid_frame();
      commit(1'b0, 0);
      commit(1'b0, 1 << BNQ_ERR_CMT_BUSY);
      wait_not_busy(800);

      // rate change with a bank swap at the legal spacing
      load_bank(0, shape0, small_shape1(1), 4, 64, 1'b0, 1'b0);
      gap_kind = GapModeRate;
      s.mode   = BNQ_RATE_4;
      s.outp   = outp_value(2, 1'b1, 0);
      apb_write(BNQ_REG_MODE, s.mode);
      apb_write(BNQ_REG_OUTP, s.outp);
      wait_mid_frame();
      commit_mode(1'b0, BNQ_RATE_4, 0);

      // locked banks, shapes and taps while the change is in flight
      apb_write_expect(BNQ_REG_BANK0 + 4 * $urandom_range(0, 511), $urandom, 1'b1);
      apb_write_expect(BNQ_REG_BANK1 + 4 * $urandom_range(0, 511), $urandom, 1'b1);
      apb_write_expect(BNQ_REG_SHAPE0, shape0, 1'b1);
      apb_write_expect(BNQ_REG_TAPS + 4 * 7, 1024, 1'b1);
      wait_not_busy(800);
      apb_peek(BNQ_REG_CNT_OVERRUN, value);
      if (value != 0) fail($sformatf("%0d beats overran at the legal spacing", value));

      // back to rate 1 on bank 1
      s.mode = BNQ_RATE_1;
      s.outp = outp_value(2, 1'b1, 1);
      apb_write(BNQ_REG_MODE, s.mode);
      apb_write(BNQ_REG_OUTP, s.outp);
      wait_mid_frame();
      commit_mode(1'b0, BNQ_RATE_1, 0);
      wait_not_busy(800);
      wait_frames(1);

      // the same rate change one clock early
      s.mode = BNQ_RATE_4;
      s.outp = outp_value(2, 1'b1, 0);
      apb_write(BNQ_REG_MODE, s.mode);
      apb_write(BNQ_REG_OUTP, s.outp);
      wait_mid_frame();
      commit_mode(1'b0, BNQ_RATE_4, -1);
      wait_not_busy(800);
      apb_peek(BNQ_REG_CNT_OVERRUN, value);
      if (value == 0) fail("no overrun with the frame start one clock early");
      wait_frames(1);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  finish_test(1000);
endtask

// MLP BUDGET
task automatic test_budget();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_4, 7);
  int kinds[4] = '{ShapeAtBudget, ShapeWeightOver, ShapeTileOver, ShapeOddAtBudget};
  string names[4] = '{"at budget", "one weight over", "one tile over", "odd width at budget"};
  int active = 0;  // bank named by the current set
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_frames(1);
      for (int mode = BNQ_RATE_4; mode <= BNQ_RATE_1; mode++) begin
        int budget = budget_by_mode[mode];
        for (int k = 0; k < 4; k++) begin
          int shape0 = find_shape(kinds[k], budget);
          int bank = 1 - active;
          bit accept = kinds[k] == ShapeAtBudget || kinds[k] == ShapeOddAtBudget;
          $display("rate code %0d %s: SHAPE0 0x%h, %0d MACs, %0d weights", mode, names[k], shape0,
                   16 * shape_tiles(shape0), shape_weights(shape0));
          if (shape0 == 0) begin
            fail($sformatf("no shape %s for %0d MACs", names[k], budget));
            continue;
          end
          if (accept) load_bank(bank, shape0, small_shape1(k == 0 ? 0 : 7), 4, 64, 1'b0, 1'b0);
          else begin
            apb_write_expect(BNQ_REG_SHAPE0 + BNQ_REG_SHAPE_STRIDE * bank, shape0, 1'b0);
            apb_write_expect(BNQ_REG_SHAPE1 + BNQ_REG_SHAPE_STRIDE * bank, small_shape1(0), 1'b0);
          end
          apb_write(BNQ_REG_MODE, mode);
          apb_write(BNQ_REG_OUTP, outp_value(2, 1'b1, bank));
          wait_mid_frame();
          if (!accept) commit(1'b0, 1 << BNQ_ERR_CMT_BUDGET);
          else if (mode != src_mode) commit_mode(1'b0, mode, 0);
          else commit(1'b0, 0);
          if (accept) begin
            wait_not_busy(1000);
            wait_frames(1);
            active = bank;
          end
        end
      end
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  finish_test(1000);
endtask

// SATURATION
task automatic test_saturation();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_4, 15);
  int shape0 = make_shape0(3, 2, 8, 8, 4);
  string names[BNQ_SP_N] = '{
      "AGC",
      "MIMO",
      "NCO",
      "CPR",
      "ERR",
      "LOOP",
      "MLP_IN",
      "MLP_HID",
      "MLP_OUT",
      "OUT"
  };
  new_source(SourceFullScale, BNQ_FMT_QPSK, 127);
  s.agc = 0 | (8 << 4) | (4096 << 16);
  s.eq = 15 | (1 << 4) | (0 << 8) | (0 << 16) | (0 << 24);
  s.cpr = 1 | (3 << 4) | (7 << 8) | (1 << 12) | (0 << 16) | (0 << 20) | (0 << 25);
  s.nco_f0 = 24'h012345;
  s.outp = outp_value(0, 1'b1, 1);
  for (int f = 0; f < 4; f++)
    for (int k = 4; k <= 10; k++)
      apb_write(BNQ_REG_TAPS + 4 * (16 * f + k), (k % 2 == 0) ? 32'hF800_07FF : 32'h07FF_F800);
  load_bank(1, shape0, make_shape1(0, 0, 0, 0, 0, 0), 0, 64, 1'b1, 1'b0);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_frames(4);

      // extreme biases with full-scale weights
      load_bank(0, shape0, make_shape1(2, 2, 0, 1, 2, 0), 0, 0, 1'b1, 1'b1);
      apb_write(BNQ_REG_OUTP, outp_value(0, 1'b1, 0));
      wait_mid_frame();
      commit(1'b0, 0);
      wait_not_busy(800);
      wait_frames(2);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  for (int p = 0; p < BNQ_SP_N; p++)
    expect_counter(BNQ_REG_CNT_SAT + 4 * p, {"CNT_SAT ", names[p]}, 1'b1);
  finish_test(500);
endtask

// RESETS
task automatic test_resets();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_2, 7);
  int shape_a = make_shape0(3, 1, 8, 4, 4);
  int shape_b = make_shape0(5, 1, 8, 4, 4);
  load_bank(1, shape_a, small_shape1(0), 8, 64, 1'b0, 1'b0);
  s.outp = outp_value(2, 1'b1, 1);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      // rst_n under traffic
      wait_frames(2);
      wait_mid_frame();
      reset_mid_traffic();
      apb_write(BNQ_REG_SHAPE0 + BNQ_REG_SHAPE_STRIDE, shape_a);
      apb_write(BNQ_REG_SHAPE1 + BNQ_REG_SHAPE_STRIDE, small_shape1(0));
      write_settings(s);
      commit(1'b1, 0);
      release_stream(1 << BNQ_CTRL_ENABLE);

      // rst_n in the K window of the reload
      wait_landed(400);
      repeat (20) step();
      reset_mid_traffic();
      apb_write(BNQ_REG_SHAPE0 + BNQ_REG_SHAPE_STRIDE, shape_a);
      apb_write(BNQ_REG_SHAPE1 + BNQ_REG_SHAPE_STRIDE, small_shape1(0));
      write_settings(s);
      commit(1'b1, 0);
      release_stream(1 << BNQ_CTRL_ENABLE);
      wait_not_busy(800);

      // datapath reset under traffic
      wait_frames(1);
      wait_mid_frame();
      dp_reset_pulse(6);
      wait_not_busy(800);

      // datapath reset in the K window of a bank swap
      load_bank(0, shape_b, small_shape1(1), 8, 64, 1'b0, 1'b0);
      apb_write(BNQ_REG_OUTP, outp_value(2, 1'b1, 0));
      wait_mid_frame();
      commit(1'b0, 0);
      wait_landed(400);
      repeat (20) step();
      dp_reset_pulse(6);
      wait_not_busy(800);
      wait_mid_frame();
      commit(1'b1, 0);
      wait_not_busy(800);
      wait_frames(1);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  finish_test(500);
endtask

// DRAIN AFTER TLAST
task automatic test_drain();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_1, 15);
  s.cpr = (s.cpr & ~32'h70) | (7 << 4);
  start_engine(s);
  gap_kind = GapModeRate;
  for (int i = 0; i < 3; i++) begin
    send_stream(40, -1, 0);
    idle(600);
  end
  send_stream(48, 8, 0);
  idle(600);
  gap_kind = GapRandom;
  send_stream(64, 20, 0);
  check_quiescent();
  expect_counter(BNQ_REG_CNT_SHORT, "CNT_SHORT", 1'b1);
  finish_test(200);
endtask

// SOURCE BELOW THE MINIMUM RATE
task automatic test_late();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_4, 15);
  start_engine(s);
  allow_late = 1'b1;
  fork
    stream_frames(0);
    begin
      wait_frames(2);
      gap_kind = GapSlow;
      slow_gap = 40;
      wait_frames(1);
      gap_kind = GapRandom;
      wait_frames(1);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  if (late_seen == 0) fail("a source at one beat in 41 clocks made no beat late");
  finish_test(200);
endtask

// SHADOW WRITES AFTER AN ACCEPTED COMMIT
task automatic test_review_shadow();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_1, 7);
  int shape0 = find_shape(ShapeAtBudget, 1536);
  int value;
  $display("SHAPE0 0x%h, %0d MACs", shape0, 16 * shape_tiles(shape0));
  load_bank(1, shape0, small_shape1(0), 2, 64, 1'b0, 1'b0);
  s.outp = outp_value(2, 1'b1, 1);
  write_settings(s);
  commit(1'b1, 0);
  apb_write(BNQ_REG_MODE, BNQ_RATE_4);
  apb_read(BNQ_REG_MODE, -1, value);
  src_mode = BNQ_RATE_1;
  enable();
  fork
    stream_frames(0);
    begin
      wait_not_busy(800);
      wait_frames(1);

      // again under traffic, with a restart
      apb_write(BNQ_REG_MODE, BNQ_RATE_1);
      wait_mid_frame();
      commit(1'b1, 0);
      apb_write(BNQ_REG_MODE, BNQ_RATE_4);
      apb_write(BNQ_REG_OUTP, outp_value(1, 1'b0, 0));
      wait_not_busy(800);
      wait_frames(4);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  finish_test(500);
endtask

// DATAPATH RESET DURING A BANK SWAP
task automatic test_review_dp_reset();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_2, 7);
  int shape_a = make_shape0(3, 1, 8, 4, 4);
  int shape_b = make_shape0(3, 1, 12, 4, 4);
  load_bank(1, shape_a, small_shape1(0), 8, 64, 1'b0, 1'b0);
  s.outp = outp_value(2, 1'b1, 1);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_not_busy(800);
      load_bank(0, shape_b, small_shape1(1), 8, 64, 1'b0, 1'b0);
      apb_write(BNQ_REG_OUTP, outp_value(2, 1'b1, 0));
      wait_mid_frame();
      commit(1'b0, 0);
      wait_landed(400);
      repeat (12) step();
      dp_reset_pulse(5);
      wait_not_busy(800);
      wait_mid_frame();
      commit(1'b1, 0);
      wait_not_busy(800);
      wait_frames(1);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  finish_test(500);
endtask

// RATE CHANGE FROM AN OVERRUNNING SOURCE
task automatic test_review_replace();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_1, 7);
  int value;
  start_engine(s);
  gap_kind = GapFast;
  fork
    stream_frames(0);
    begin
      wait_frames(2);
      apb_write(BNQ_REG_MODE, BNQ_RATE_4);
      wait_mid_frame();
      commit(1'b0, 0);
      wait_frames(1);
      repeat (8) step();
      apb_peek(BNQ_REG_STATUS, value);
      if (value[BNQ_STATUS_PENDING]) fail("rate change still pending after the next frame start");
      wait_not_busy(800);
      wait_frames(3);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  expect_counter(BNQ_REG_CNT_OVERRUN, "CNT_OVERRUN", 1'b1);
  finish_test(200);
endtask

// BACK-TO-BACK STREAMS
task automatic test_review_streams();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_4, 15);
  s.cpr = (s.cpr & ~32'h70) | (7 << 4);
  start_engine(s);
  for (int i = 0; i < 4; i++) send_stream(32, -1, 0);
  send_stream(32, -1, 0);
  check_quiescent();
  finish_test(160);
endtask

task automatic run_test();
  case (test_name)
    "e2e_m4": test_e2e(BNQ_RATE_4);
    "e2e_m2": test_e2e(BNQ_RATE_2);
    "e2e_m1": test_e2e(BNQ_RATE_1);
    "qam16": test_qam(BNQ_FMT_QAM16, BNQ_RATE_2);
    "qam64": test_qam(BNQ_FMT_QAM64, BNQ_RATE_4);
    "sustain": test_sustain();
    "commit": test_commit();
    "budget": test_budget();
    "saturation": test_saturation();
    "resets": test_resets();
    "drain": test_drain();
    "late": test_late();
    "review_shadow": test_review_shadow();
    "review_dp_reset": test_review_dp_reset();
    "review_replace": test_review_replace();
    "review_streams": test_review_streams();
    default: begin
      bit found;
      run_monitor_test(found);
      if (!found) run_counter_test(found);
      if (!found) run_corner_test(found);
      if (!found) run_timing_test(found);
      if (!found) run_pause_test(found);
      if (!found) run_reset_test(found);
      if (!found) run_shape_test(found);
      if (!found) run_blocks_test(found);
      if (!found) run_review_test(found);
      if (!found) run_clear_test(found);
      if (!found) run_taps_test(found);
      if (!found) run_busy_test(found);
      if (!found) begin
        fail({"unknown test ", test_name});
        finish_test(0);
      end
    end
  endcase
endtask

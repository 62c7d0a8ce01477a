// COUNTERS AFTER RESETS AND EPOCH CHANGES

// Every counter, ERR and STATUS against the model. The model knows them
// exactly only while no beat is in flight: after the outputs drained, or in a
// datapath reset once the slots in flight have finished.
task automatic compare_counters();
  int value;
  for (int i = 0; i < 8; i++) apb_read(BNQ_REG_CNT_OVERRUN + 4 * i, -1, value);
  for (int p = 0; p < BNQ_SP_N; p++) apb_read(BNQ_REG_CNT_SAT + 4 * p, -1, value);
  apb_read(BNQ_REG_ERR, -1, value);
  apb_read(BNQ_REG_STATUS, -1, value);
endtask

// Sets DP_RESET, compares once the drain is over and the datapath is
// cleared, and lets the stream in again after a random time.
task automatic dp_reset_checked(input int hold);
  int start;
  apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
  start = cycle;
  while (cycle < start + BNQ_DP_DRAIN + 8) step();
  compare_counters();
  repeat (hold) step();
  release_stream(1 << BNQ_CTRL_ENABLE);
endtask

// Fails unless the model counted at least one event at every point.
task automatic expect_every_point();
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
  for (int p = 0; p < BNQ_SP_N; p++)
    expect_counter(BNQ_REG_CNT_SAT + 4 * p, {"CNT_SAT[", names[p], "]"}, 1'b1);
  expect_counter(BNQ_REG_CNT_SLIP_X, "CNT_SLIP_X", 1'b1);
  expect_counter(BNQ_REG_CNT_SLIP_Y, "CNT_SLIP_Y", 1'b1);
endtask

// DATAPATH RESET UNDER TRAFFIC
// Saturation at every point and frequent slips, with the datapath reset at
// random points of the stream. The first reset is released during its drain,
// the others after it.
task automatic test_counter_dp_reset();
  /*verilator no_inline_task*/
  int mode = $urandom_range(2, 0);
  settings_t s = default_settings(mode, 15);
  int shape0 = make_shape0(3, 2, 8, 8, 4);
  new_source(SourceFullScale, BNQ_FMT_QPSK, 127);
  s.agc = 0 | (8 << 4) | (4096 << 16);
  s.eq = 15 | (1 << 4) | (0 << 8) | (0 << 16) | (0 << 24);
  s.sing = 1 | (1 << 4);
  s.cpr = 1 | (3 << 4) | (7 << 8) | (1 << 12) | (0 << 16) | (0 << 20) | (0 << 25);
  s.slip = 16'h0800;
  s.nco_f0 = 24'h012345;
  s.outp = outp_value(0, 1'b1, 1);
  for (int f = 0; f < 4; f++)
    for (int k = 4; k <= 10; k++)
      apb_write(BNQ_REG_TAPS + 4 * (16 * f + k), (k % 2 == 0) ? 32'hF800_07FF : 32'h07FF_F800);
  load_bank(1, shape0, make_shape1(2, 2, 0, 1, 2, 0), 0, 0, 1'b1, 1'b1);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_frames(2);
      for (int i = 0; i < 3; i++) begin
        repeat ($urandom_range(400, 20)) step();
        dp_reset_checked(i == 0 ? $urandom_range(100, 1) : BNQ_DP_DRAIN + $urandom_range(40, 0));
        wait_not_busy(800);
        wait_frames(1);
      end
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  expect_every_point();
  finish_test(200);
endtask

// EPOCH CHANGES THAT CUT A PENDING BLOCK
// 16QAM from the channel with DD-LMS, changed at frame starts in the middle
// of the stream. Every other epoch has no DD.EN, so the last slots of a DD
// epoch still wait for their decisions when it ends. Block sizes and the
// frequency blocks change at random, and the blocks in progress are cut. From
// the fourth change on, the adaptation restarts on CMA, with no RDE, a radius
// far too large and the largest step, so those last slots also clip their
// errors and clamp their taps.
task automatic test_counter_epoch();
  /*verilator no_inline_task*/
  int mode = $urandom_range(2, 0);
  settings_t s = default_settings(mode, 9);
  int dd_seen = 0;
  int value;
  new_source(SourceChannel, BNQ_FMT_QAM16, 100);
  s.mode = mode | (BNQ_FMT_QAM16 << 4);
  s.agc_target = 40960;
  s.eq = 9 | (1 << 4) | (2 << 8) | (13 << 16) | (11 << 24);
  s.dd = 1 | (2 << 4) | (16'h4000 << 16);
  s.sing = 1 | (14 << 4);
  s.cpr = 2 | (3 << 4) | (6 << 8) | (1 << 12) | (2 << 16) | (16 << 20) | (31 << 25);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_frames(6);
      for (int i = 0; i < 6; i++) begin
        bit dd_on = i % 2 == 1;
        int blk = dd_on ? $urandom_range(3, 2) : $urandom_range(3, 0);
        apb_peek(BNQ_REG_STATUS, value);
        if (value[BNQ_STATUS_DD]) dd_seen++;
        s.eq = (s.eq & ~32'h0000_0700) | (blk << 8);
        s.dd = (s.dd & ~32'h1) | int'(dd_on);
        s.cpr = (s.cpr & ~32'h0007_0000) | ($urandom_range(3, 2) << 16);
        s.agc = (s.agc & ~32'h1) | $urandom_range(1, 0);
        if (i >= 3) begin
          s.cma_r = 24'hFF_FFFF;
          s.eq = (s.eq & ~32'h001F_0000) | (15 << 12);
        end
        write_settings(s);
        wait_mid_frame();
        commit(i == 3, 0);
        wait_not_busy(800);
        wait_frames($urandom_range(3, 1));
      end
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  if (dd_seen == 0) fail("the adaptation never reached DD before an epoch change");
  expect_counter(BNQ_REG_CNT_SAT + 4 * BNQ_SP_ERR, "CNT_SAT[ERR]", 1'b1);
  expect_counter(BNQ_REG_CNT_SAT + 4 * BNQ_SP_LOOP, "CNT_SAT[LOOP]", 1'b1);
  finish_test(1000);
endtask

task automatic run_counter_test(output bit found);
  found = 1;
  case (test_name)
    "counter_dp_reset": test_counter_dp_reset();
    "counter_epoch": test_counter_epoch();
    default: found = 0;
  endcase
endtask

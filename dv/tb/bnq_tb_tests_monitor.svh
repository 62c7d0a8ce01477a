// MONITOR ESTIMATES AND SNAPSHOTS

import "DPI-C" function int bnq_model_read_mask(input chandle h);

int mon_compared;  // monitor reads compared with the model
int mon_unsure;  // reads in a window where either value is correct
int mon_blocks;  // block results seen
bit [31:0] mon_mask;  // certain bits of the last monitor read

// Reads a monitor register and compares it with the model under the bits
// whose value is certain in the cycle of the read.
task automatic mon_read(input int addr, output int value);
  int mask;
  apb_peek(addr, value);
  mask = bnq_model_read_mask(model);
  mon_mask = mask;
  if (mask == 0) begin
    mon_unsure++;
    return;
  end
  mon_compared++;
  if (((value ^ apb_expected) & mask) != 0)
    fail($sformatf(
         "monitor read of 0x%h: 0x%h, expected 0x%h (certain bits 0x%h)",
         addr,
         value,
         apb_expected,
         mask
         ));
endtask

task automatic mon_read_results();
  int value;
  mon_read(BNQ_REG_MON_STATUS, value);
  mon_read(BNQ_REG_MON_X, value);
  mon_read(BNQ_REG_MON_Y, value);
  mon_read(BNQ_REG_MON_STATUS, value);
endtask

// Polls SEQ until it has moved on by count blocks, and reads the results of
// each block once they must have settled.
task automatic mon_wait_blocks(input int count, input int limit);
  int value;
  int seq;
  int polls = 0;
  mon_read(BNQ_REG_MON_STATUS, value);
  seq = value[15:0];
  while (count > 0) begin
    repeat ($urandom_range(4, 40)) step();
    mon_read(BNQ_REG_MON_STATUS, value);
    polls++;
    if (polls > limit) begin
      fail($sformatf("MON_STATUS.SEQ stayed at %0d", seq));
      return;
    end
    if (value[15:0] != seq) begin
      seq = value[15:0];
      count--;
      mon_blocks++;
      if (!value[BNQ_MON_STATUS_VALID]) fail("MON_STATUS.VALID low after a block");
      repeat (12) step();
      mon_read_results();
    end
  end
endtask

// Every monitor register, with the snapshot taps in a random order.
task automatic mon_read_all();
  int value;
  int order[60];
  mon_read(BNQ_REG_MON_CTRL, value);
  mon_read(BNQ_REG_MON_STATUS, value);
  mon_read(BNQ_REG_MON_X, value);
  mon_read(BNQ_REG_MON_Y, value);
  mon_read(BNQ_REG_SNAP_U, value);
  mon_read(BNQ_REG_SNAP_THETA, value);
  mon_read(BNQ_REG_SNAP_FREQ, value);
  for (int i = 0; i < 60; i++) order[i] = i;
  for (int i = 59; i > 0; i--) begin
    int j = $urandom_range(0, i);
    int t = order[i];
    order[i] = order[j];
    order[j] = t;
  end
  for (int i = 0; i < 60; i++)
    mon_read(BNQ_REG_TAP_SNAP + 4 * (16 * (order[i] / 15) + order[i] % 15), value);
  mon_read(BNQ_REG_MON_STATUS, value);
endtask

// Register map of the monitor: read-only registers ignore writes, and the
// sixteenth word of each snapshot filter and the words after SNAP_FREQ are
// unmapped. The pslverr of every access is checked against the model.
task automatic mon_map_checks();
  int value;
  apb_write_expect(BNQ_REG_MON_STATUS, -1, 1'b0);
  apb_write_expect(BNQ_REG_MON_X, -1, 1'b0);
  apb_write_expect(BNQ_REG_SNAP_THETA, -1, 1'b0);
  apb_write_expect(BNQ_REG_TAP_SNAP + 4 * 7, -1, 1'b0);
  apb_write_expect(BNQ_REG_TAP_SNAP + 4 * 15, -1, 1'b1);
  apb_write_expect(BNQ_REG_MON_CTRL, -1, 1'b0);
  mon_read(BNQ_REG_MON_CTRL, value);
  if (value != 7) fail($sformatf("MON_CTRL reads 0x%h after writing ones", value));
  apb_write(BNQ_REG_MON_CTRL, 0);
  apb_read(BNQ_REG_TAP_SNAP + 4 * (16 * 2 + 15), -1, value);
  apb_read(BNQ_REG_SNAP_FREQ + 4, -1, value);
  apb_read(BNQ_REG_ERR, -1, value);
  apb_write(BNQ_REG_ERR, 1 << BNQ_ERR_APB);
  mon_read_all();
endtask

// SETTINGS
function automatic settings_t mon_settings(input int format, input int mode);
  settings_t s = default_settings(mode, 9);
  int dec_shift = format == BNQ_FMT_QAM16 ? 6 : format == BNQ_FMT_QAM64 ? 5 : 7;
  s.mode = mode | (format << 4);
  if (format != BNQ_FMT_QPSK) begin
    s.agc_target = format == BNQ_FMT_QAM16 ? 40960 : 43008;
    s.eq = 9 | (1 << 4) | (2 << 8) | (13 << 16) | (11 << 24);
    s.dd = 1 | (2 << 4) | (16'h4000 << 16);
    s.cpr = 2 | (3 << 4) | (dec_shift << 8) | (1 << 12) | (2 << 16) | (16 << 20) | (31 << 25);
  end
  return s;
endfunction

// ESTIMATES
// Three formats and several block lengths. Each format has a MON_CTRL
// write under traffic and an epoch change that changes the slicing unit
// mid-block; the last has a datapath reset mid-block as well.
task automatic test_mon_estimates();
  /*verilator no_inline_task*/
  settings_t s;
  int value;
  mon_map_checks();

  // QPSK, blocks of 1024 and 2048 symbols
  s = mon_settings(BNQ_FMT_QPSK, BNQ_RATE_4);
  apb_write(BNQ_REG_MON_CTRL, 0);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      mon_wait_blocks(2, 400);
      repeat ($urandom_range(50, 400)) step();
      apb_write(BNQ_REG_MON_CTRL, 1);
      mon_wait_blocks(1, 400);

      // unit 2^6 from the landing frame start on
      s.outp = outp_value(1, 1'b0, 0);
      apb_write(BNQ_REG_OUTP, s.outp);
      wait_mid_frame();
      commit(1'b0, 0);
      wait_landed(400);
      mon_wait_blocks(1, 400);
      stream_stop = 1'b1;
    end
  join
  settle();
  mon_read_all();

  // 16QAM in mode 2, the write of MON_CTRL between streams
  new_source(SourceChannel, BNQ_FMT_QAM16, 100);
  s = mon_settings(BNQ_FMT_QAM16, BNQ_RATE_2);
  write_settings(s);
  commit(1'b1, 0);
  src_mode = BNQ_RATE_2;
  apb_write(BNQ_REG_MON_CTRL, 0);
  fork
    stream_frames(0);
    begin
      mon_wait_blocks(2, 600);
      s.outp = outp_value(3, 1'b0, 0);
      apb_write(BNQ_REG_OUTP, s.outp);
      wait_mid_frame();
      commit(1'b0, 0);
      wait_landed(400);
      mon_wait_blocks(1, 600);
      stream_stop = 1'b1;
    end
  join
  settle();
  mon_read_all();

  // 64QAM, a datapath reset and a MON_CTRL write mid-block
  new_source(SourceChannel, BNQ_FMT_QAM64, 100);
  s = mon_settings(BNQ_FMT_QAM64, BNQ_RATE_4);
  write_settings(s);
  commit(1'b1, 0);
  src_mode = BNQ_RATE_4;
  apb_write(BNQ_REG_MON_CTRL, 1);
  fork
    send_stream(2000, -1, 0);
    begin
      mon_wait_blocks(1, 600);
      repeat ($urandom_range(100, 600)) step();
      if (!stream_busy) fail("the stream ended before the datapath reset");
      dp_reset_pulse($urandom_range(1, 20));
      mon_read_results();
      apb_write(BNQ_REG_MON_CTRL, 0);
      mon_wait_blocks(1, 600);
      repeat ($urandom_range(20, 200)) step();
      apb_write(BNQ_REG_MON_CTRL, 0);
      mon_wait_blocks(1, 600);
    end
  join
  settle();
  mon_read_all();

  $display("monitor: %0d blocks seen, %0d reads compared, %0d in an uncertain window", mon_blocks,
           mon_compared, mon_unsure);
  if (mon_blocks < 10) fail($sformatf("only %0d monitor blocks seen", mon_blocks));
  if (mon_compared < 4 * mon_blocks)
    fail($sformatf("only %0d monitor reads compared", mon_compared));
  finish_test(3000);
endtask

// SNAPSHOTS
// A datapath reset with no beat waiting to be taken after it.
task automatic dp_reset_quiet(input int cycles);
  apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
  repeat (cycles) step();
  apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);
endtask

task automatic snap_write();
  apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_SNAP));
endtask

// Waits until the snapshot is complete in the design and certain in the
// model, then reads every field.
task automatic snap_wait_done(input int limit);
  int value;
  int polls = 0;
  do begin
    repeat ($urandom_range(4, 30)) step();
    mon_read(BNQ_REG_MON_STATUS, value);
    polls++;
    if (polls > limit) begin
      fail("MON_STATUS.SNAP_DONE never rose");
      return;
    end
  end while (!value[BNQ_MON_STATUS_SNAP_DONE] || !mon_mask[BNQ_MON_STATUS_SNAP_DONE]);
  if (value[BNQ_MON_STATUS_SNAP_WAIT]) fail("SNAP_WAIT and SNAP_DONE both set");
  mon_read_all();
endtask

// Reads the status a few times while nothing can take the snapshot.
task automatic snap_check_armed(input bit want_wait);
  int value;
  for (int i = 0; i < 3; i++) begin
    repeat ($urandom_range(5, 60)) step();
    mon_read(BNQ_REG_MON_STATUS, value);
    if (value[BNQ_MON_STATUS_SNAP_WAIT] != want_wait)
      fail($sformatf("MON_STATUS 0x%h, the test expects SNAP_WAIT %0d", value, want_wait));
  end
endtask

// Snapshots at random times under traffic with adaptation and the frequency
// loop running, a second SNAP while armed, SNAP then a datapath reset, SNAP
// with no traffic, and rst_n.
task automatic test_mon_snapshot();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_2, 9);
  s.nco_f0 = 24'hFFF3A1;
  s.cpr = (s.cpr & ~(32'h1F << 20)) | (12 << 20);
  mon_read_all();

  // armed with no traffic, a second SNAP ignored, taken by the first beat
  start_engine(s);
  snap_write();
  snap_check_armed(1'b1);
  snap_write();
  snap_check_armed(1'b1);
  mon_read_all();
  fork
    stream_frames(0);
    begin
      snap_wait_done(200);

      // at random times with the taps and the NCO moving
      for (int i = 0; i < 3; i++) begin
        repeat ($urandom_range(100, 900)) step();
        snap_write();
        snap_wait_done(200);
      end

      // a new NTAPS without restart leaves taps outside the window unread
      s.eq = (s.eq & ~32'hF) | 5;
      apb_write(BNQ_REG_EQ, s.eq);
      wait_mid_frame();
      commit(1'b0, 0);
      wait_landed(400);
      for (int i = 0; i < 2; i++) begin
        repeat ($urandom_range(10, 300)) step();
        snap_write();
        snap_wait_done(200);
      end
      stream_stop = 1'b1;
    end
  join
  settle();

  // SNAP then a datapath reset with no traffic disarms it
  snap_write();
  snap_check_armed(1'b1);
  dp_reset_quiet($urandom_range(1, 10));
  snap_check_armed(1'b0);
  mon_read_all();
  send_stream(40, -1, 0);
  settle();
  snap_check_armed(1'b0);
  mon_read_all();

  // the first beat after a datapath reset finds U at 0
  dp_reset_quiet($urandom_range(1, 10));
  snap_write();
  send_stream(40, -1, 5);
  snap_wait_done(200);
  settle();

  // rst_n clears the fields and both flags
  snap_write();
  snap_check_armed(1'b1);
  pulse_rst_n(4);
  repeat (4) step();
  mon_read_all();

  // and the first beat after it finds U at 0 as well
  s = default_settings(BNQ_RATE_4, 7);
  s.nco_f0 = 24'h000C35;
  start_engine(s);
  snap_write();
  fork
    send_stream(200, -1, 3);
    snap_wait_done(200);
  join
  settle();

  // a beat in every cycle, so one arrives in the cycle of each write
  gap_kind = GapModeRate;
  fork
    send_stream(1200, -1, 3);
    for (int i = 0; i < 2; i++) begin
      repeat ($urandom_range(20, 150)) step();
      snap_write();
      snap_wait_done(200);
    end
  join
  settle();

  $display("snapshot: %0d reads compared, %0d in an uncertain window", mon_compared, mon_unsure);
  if (mon_compared < 500) fail($sformatf("only %0d monitor reads compared", mon_compared));
  finish_test(2000);
endtask

// MODE 1, LONG BLOCKS AND THE LIMITS OF THE ESTIMATE
// Reads a monitor result once the engine is idle, when the model knows it.
task automatic mon_read_settled(input int addr, output int value);
  mon_read(addr, value);
  if (mon_mask != 32'hFFFF_FFFF)
    fail($sformatf("monitor read of 0x%h uncertain in the model after the outputs drained", addr));
endtask

// One block of 4096 and one of 8192 symbols from the channel in mode 1, then
// in mode 4 an output exactly on the decision levels (E = 0) and a
// full-scale input far beyond the decision range (EVM clamped). The SNR
// clamps cannot be driven: with legal settings and E > 0, R stays between
// about -3600 and 9316, which keeps the SNR between about -10800 and 28057.
task automatic test_mon_mode1();
  /*verilator no_inline_task*/
  settings_t s = mon_settings(BNQ_FMT_QPSK, BNQ_RATE_1);
  int value;

  apb_write(BNQ_REG_MON_CTRL, 2);
  gap_kind = GapModeRate;
  start_engine(s);
  fork
    stream_frames(0);
    begin
      mon_wait_blocks(1, 1000);
      apb_write(BNQ_REG_MON_CTRL, 3);
      mon_wait_blocks(1, 1000);
      stream_stop = 1'b1;
    end
  join
  settle();
  mon_read_all();

  // noiseless QPSK at +-64 with a gain of 2, no adaptation, no frequency
  // loop and 16 test phases, so every output component is +-128 = 2^u
  new_source(SourceLevels, BNQ_FMT_QPSK, 64);
  s = default_settings(BNQ_RATE_4, 3);
  s.agc = 0 | (8 << 4) | (512 << 16);
  s.eq = 3 | (0 << 4) | (20 << 16) | (20 << 24);
  s.cpr = 0 | (3 << 4) | (7 << 8) | (0 << 12) | (0 << 16) | (16 << 20) | (31 << 25);
  s.outp = outp_value(0, 1'b0, 0);
  write_taps_center();
  write_settings(s);
  commit(1'b1, 0);
  src_mode = BNQ_RATE_4;
  apb_write(BNQ_REG_MON_CTRL, 0);
  fork
    stream_frames(0);
    begin
      mon_wait_blocks(2, 400);
      stream_stop = 1'b1;
    end
  join
  settle();
  mon_read_settled(BNQ_REG_MON_X, value);
  if (value != 32'h0000_7FFF) fail($sformatf("MON_X 0x%h with every symbol on its level", value));
  mon_read_settled(BNQ_REG_MON_Y, value);
  if (value != 32'h0000_7FFF) fail($sformatf("MON_Y 0x%h with every symbol on its level", value));

  // full-scale input at a gain of 16 and the smallest slicing unit (u = 2)
  new_source(SourceFullScale, BNQ_FMT_QPSK, 127);
  s.agc = 0 | (8 << 4) | (4096 << 16);
  s.cpr = (s.cpr & ~32'hF00) | (5 << 8);
  s.outp = outp_value(3, 1'b0, 0);
  write_settings(s);
  commit(1'b1, 0);
  apb_write(BNQ_REG_MON_CTRL, 0);
  fork
    stream_frames(0);
    begin
      mon_wait_blocks(2, 400);
      stream_stop = 1'b1;
    end
  join
  settle();
  mon_read_settled(BNQ_REG_MON_X, value);
  if (value[31:16] != 16'hFFFF || !value[15])
    fail($sformatf("MON_X 0x%h, expected EVM 0xFFFF and a negative SNR", value));
  mon_read_settled(BNQ_REG_MON_Y, value);
  if (value[31:16] != 16'hFFFF || !value[15])
    fail($sformatf("MON_Y 0x%h, expected EVM 0xFFFF and a negative SNR", value));
  mon_read_all();

  $display("monitor: %0d blocks seen, %0d reads compared, %0d in an uncertain window", mon_blocks,
           mon_compared, mon_unsure);
  if (mon_blocks < 6) fail($sformatf("only %0d monitor blocks seen", mon_blocks));
  finish_test(3500);
endtask

task automatic run_monitor_test(output bit found);
  found = 1;
  case (test_name)
    "mon_estimates": test_mon_estimates();
    "mon_snapshot": test_mon_snapshot();
    "mon_mode1": test_mon_mode1();
    default: found = 0;
  endcase
endtask

// STATUS.BUSY AROUND THE DATAPATH RESET

localparam int BusyStatusBits = (1 << BNQ_STATUS_BUSY) | (1 << BNQ_STATUS_PENDING) |
    (1 << BNQ_STATUS_EPOCH) | (1 << BNQ_STATUS_DP_RESET);
localparam int BusyPollLimit = 400;
localparam longint MaxCycle = 64'h7FFF_FFFF_FFFF_FFFF;

// cycle sampled by the last STATUS read, the first cycle of its access phase
longint status_sampled;
bit status_open;

always @(negedge clk)
  if (cycle > 0 && rst_n === 1'b1) begin
    if (psel && penable && !pwrite && paddr == BNQ_REG_STATUS && !status_open) begin
      status_sampled = cycle;
      status_open = 1'b1;
    end
    if (!penable) status_open = 1'b0;
  end

// first frame start taken once busy_land_armed is set
longint busy_land;
bit busy_land_armed;

always @(negedge clk)
  if (cycle > 0 && rst_n === 1'b1 && busy_land_armed && s_axis_tvalid && s_axis_tready && s_axis_tuser[0]) begin
    busy_land = cycle;
    busy_land_armed = 1'b0;
  end

// Quiet settings count no OUT clip, no slip and no rebuild, loud ones count
// them on almost every slot. The AGC is off with a gain of 8 and DEC_SHIFT is 9,
// so that the linear symbols sit near full scale of the output.
function automatic settings_t busy_settings(input int loudness);
  settings_t s = default_settings(BNQ_RATE_4, 7);
  s.agc = 0 | (8 << 4) | (2048 << 16);
  s.cma_r = 500000;
  s.cpr = 1 | (3 << 4) | (9 << 8) | (1 << 12) | (0 << 16) | (16 << 20) | (31 << 25);
  case (loudness)
    0: begin
      s.outp = outp_value(3, 1'b0, 0);
      s.slip = 16'hFFFF;
      s.sing = 1 | (15 << 4);
    end
    1: begin
      s.outp = outp_value(1, 1'b0, 0);
      s.slip = 16'h0800;
      s.sing = 1 | (8 << 4);
    end
    default: begin
      s.outp = outp_value(0, 1'b0, 0);
      s.slip = 0;
      s.sing = 1;
    end
  endcase
  return s;
endfunction

// Reads STATUS against the model and against the values the rules give.
// STATUS.DP_RESET is expected before the cycle dp_fall.
task automatic expect_status(input bit busy, input bit pending, input longint dp_fall, input string what);
  int value;
  bit dp_reset;
  apb_read(BNQ_REG_STATUS, -1, value);
  dp_reset = status_sampled < dp_fall;
  if (value[BNQ_STATUS_BUSY] != busy || value[BNQ_STATUS_PENDING] != pending ||
      value[BNQ_STATUS_DP_RESET] != dp_reset)
    fail($sformatf("%s: STATUS 0x%h in cycle %0d, expected BUSY %0d, PENDING %0d, DP_RESET %0d", what, value,
                   status_sampled, busy, pending, dp_reset));
endtask

// Commit with GO alone, written at once, and its outcome in ERR.
task automatic commit_go(input int want_bits, input string what);
  int value;
  apb_write(BNQ_REG_COMMIT, 1 << BNQ_COMMIT_GO);
  apb_read(BNQ_REG_ERR, CmtBits, value);
  if ((value & CmtBits) != want_bits)
    fail($sformatf("%s: ERR 0x%h, the test expects commit bits 0x%h", what, value, want_bits));
  apb_write(BNQ_REG_ERR, CmtBits);
endtask

// Counters once the drain is over and no beat is in flight, then the input
// opens again and the pending set lands on its first frame start.
task automatic drain_and_restart(input longint set_cycle, input int status_before);
  int value;
  while (cycle < set_cycle + BNQ_DP_DRAIN + 8) step();
  compare_counters();
  release_stream(1 << BNQ_CTRL_ENABLE);
  wait_landed(BusyPollLimit);
  apb_read(BNQ_REG_STATUS, BusyStatusBits, value);
  if (value[BNQ_STATUS_EPOCH] == status_before[BNQ_STATUS_EPOCH])
    fail($sformatf("STATUS 0x%h, EPOCH did not toggle at the landing", value));
  wait_not_busy(BusyPollLimit);
endtask

// Polls STATUS from the clearing write until BUSY reads 0, with a landed
// epoch in flight, nothing pending and the MLP off. BUSY must read 1 in every
// cycle before STATUS.DP_RESET falls and 0 from that cycle on.
task automatic poll_busy_fall(input longint t, input longint c, output int first_value);
  longint fall = dp_reset_fall(t, c);
  int value;
  int polls = 0;
  do begin
    apb_read(BNQ_REG_STATUS, -1, value);
    if (polls == 0) first_value = value;
    polls++;
    if (value[BNQ_STATUS_BUSY] != (status_sampled < fall) || value[BNQ_STATUS_PENDING])
      fail($sformatf("STATUS 0x%h in cycle %0d, DP_RESET set in %0d and cleared in %0d, STATUS.DP_RESET falls in %0d",
                     value, status_sampled, t, c, fall));
    if (polls > BusyPollLimit) begin
      fail("STATUS.BUSY never fell after the clearing write");
      break;
    end
  end while (value[BNQ_STATUS_BUSY]);
  $display("BUSY read 0 in cycle %0d, %0d cycles after the clearing write, STATUS.DP_RESET falls in %0d",
           status_sampled, status_sampled - c, fall);
endtask

// LANDED EPOCH DRAINED AFTER THE CLEARING WRITE
// A commit of middle settings lands, DP_RESET is set gap cycles after the
// landing beat and cleared by the next write, which also closes the input. The
// old epoch's slots are then still in the drain. A commit of settings opposite
// to the old epoch's is written at once and must be refused, because the
// drained slots still use the old epoch's set. BUSY is then polled, and the
// read that finds it 0 is followed at once by the same commit, accepted.
task automatic busy_drain_case(input int gap, input int old_loudness);
  int idle_max = apb_idle_max;
  int new_loudness = old_loudness == 0 ? 2 : 0;
  int status_landed;
  longint t;
  longint c;
  wait_not_busy(BusyPollLimit);
  write_settings(busy_settings(1));
  apb_idle_max = 0;

  // commit early in a frame, so the next settings are written before its landing
  wait (beat_in_frame == 2);
  busy_land = -1;
  busy_land_armed = 1'b1;
  commit(1'b0, 0);
  write_settings(busy_settings(new_loudness));
  apb_write(BNQ_REG_ERR, CmtBits);
  while (busy_land < 0) step();
  t = busy_land + gap;
  $display("cycle %0d: landing beat in %0d, DP_RESET in %0d, old epoch loudness %0d, next %0d", cycle, busy_land,
           t, old_loudness, new_loudness);

  ctrl_write_at(t, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
  c = cycle + write_lead;
  ctrl_write_at(c, 0);
  $display("DP_RESET set in cycle %0d and cleared in %0d", t, c);

  // BUSY holds until STATUS.DP_RESET falls, the commit follows the first read that shows it 0
  commit_go(1 << BNQ_ERR_CMT_BUSY, "commit in the drain");
  poll_busy_fall(t, c, status_landed);
  commit_go(0, "commit at the fall of BUSY");
  expect_status(1'b1, 1'b1, dp_reset_fall(t, c), "after the commit at the fall of BUSY");
  commit_go(1 << BNQ_ERR_CMT_BUSY, "second commit after the fall of BUSY");
  apb_idle_max = idle_max;
  drain_and_restart(t, status_landed);
endtask

task automatic test_busy_drain();
  /*verilator no_inline_task*/
  int gaps[4] = '{10, 6, 30, 70};
  int loudness = 0;
  int idle_max = apb_idle_max;
  measure_apb_leads();
  apb_idle_max = idle_max;
  gap_kind = GapModeRate;
  start_engine(busy_settings(loudness));
  fork
    stream_frames(0);
    begin
      foreach (gaps[i]) begin
        wait_frames(1);
        busy_drain_case(gaps[i], loudness);
        loudness = loudness == 0 ? 2 : 0;
      end
      wait_frames(1);
      busy_pending_case(2, 30, loudness == 0 ? 2 : 0);
      wait_frames(2);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  compare_counters();
  expect_counter(BNQ_REG_CNT_SAT + 4 * BNQ_SP_OUT, "CNT_SAT OUT", 1'b1);
  expect_counter(BNQ_REG_CNT_SLIP_X, "CNT_SLIP_X", 1'b1);
  expect_counter(BNQ_REG_CNT_SLIP_Y, "CNT_SLIP_Y", 1'b1);
  expect_counter(BNQ_REG_CNT_SING, "CNT_SING", 1'b1);
  finish_test(500);
endtask

// COMMIT PENDING ACROSS THE CLEARING WRITE
// Kind 0: the commit is accepted while DP_RESET is 1. Kind 1: it is accepted
// early in a frame and DP_RESET is set before the next frame start. Kind 2: a
// landed epoch is in flight when DP_RESET is set, a commit in the reset and
// one after the clearing write are refused, and one at the fall of
// STATUS.DP_RESET is accepted. While a set is pending
// BUSY stays 1 and every further commit is refused. A hold of 0 clears
// DP_RESET with the next write.
task automatic busy_pending_case(input int kind, input int hold, input int loudness);
  int idle_max = apb_idle_max;
  int status_before;
  longint t;
  longint c;
  $display("cycle %0d: kind %0d, DP_RESET held %0d cycles", cycle, kind, hold);
  wait_not_busy(BusyPollLimit);
  apb_idle_max = 0;
  if (kind == 2) begin
    write_settings(busy_settings(1));
    wait (beat_in_frame == 2);
    busy_land = -1;
    busy_land_armed = 1'b1;
    commit(1'b0, 0);
    write_settings(busy_settings(loudness));
    while (busy_land < 0) step();
    t = busy_land + 10;
  end else begin
    write_settings(busy_settings(loudness));
    if (kind == 1) begin
      wait (beat_in_frame == 8);
      commit(1'b0, 0);
      expect_status(1'b1, 1'b1, 0, "commit before the datapath reset");
    end
    apb_read(BNQ_REG_STATUS, BusyStatusBits, status_before);
    t = cycle + write_lead + 1;
  end
  ctrl_write_at(t, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));

  // inside the datapath reset
  if (kind == 0) begin
    expect_status(1'b0, 1'b0, MaxCycle, "in the datapath reset, before the commit");
    commit(1'b0, 0);
    expect_status(1'b1, 1'b1, MaxCycle, "commit accepted in the datapath reset");
    commit(1'b0, 1 << BNQ_ERR_CMT_BUSY);
  end else if (kind == 2) begin
    expect_status(1'b1, 1'b0, MaxCycle, "landed epoch in flight in the datapath reset");
    commit(1'b0, 1 << BNQ_ERR_CMT_BUSY);
    apb_write(BNQ_REG_ERR, CmtBits);
  end
  c = hold > 0 ? t + hold : cycle + write_lead;
  ctrl_write_at(c, 0);
  $display("DP_RESET set in cycle %0d and cleared in %0d", t, c);

  // after the clearing write
  if (kind == 2) begin
    expect_status(1'b1, 1'b0, dp_reset_fall(t, c), "landed epoch after the clearing write");
    commit_go(1 << BNQ_ERR_CMT_BUSY, "commit after the clearing write");
    poll_busy_fall(t, c, status_before);
    commit_go(0, "commit at the fall of BUSY");
    apb_read(BNQ_REG_STATUS, BusyStatusBits, status_before);
  end
  expect_status(1'b1, 1'b1, dp_reset_fall(t, c), "pending set after the clearing write");
  commit_go(1 << BNQ_ERR_CMT_BUSY, "second commit after the clearing write");
  expect_status(1'b1, 1'b1, dp_reset_fall(t, c), "after the refused commit");
  apb_idle_max = idle_max;
  drain_and_restart(t, status_before);
endtask

task automatic test_busy_pending();
  /*verilator no_inline_task*/
  int idle_max = apb_idle_max;
  measure_apb_leads();
  apb_idle_max = idle_max;
  gap_kind = GapModeRate;
  start_engine(busy_settings(0));
  fork
    stream_frames(0);
    begin
      wait_frames(1);
      busy_pending_case(0, 40, 2);
      wait_frames(1);
      busy_pending_case(0, 300, 0);
      wait_frames(1);
      busy_pending_case(1, 0, 2);
      wait_frames(1);
      busy_pending_case(1, 120, 0);
      wait_frames(2);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  compare_counters();
  finish_test(300);
endtask

task automatic run_busy_test(output bit found);
  found = 1;
  case (test_name)
    "busy_drain": test_busy_drain();
    "busy_pending": test_busy_pending();
    default: found = 0;
  endcase
endtask

// DATAPATH RESET SET AGAIN AND IN A SHORT SEGMENT

// Expected fall of STATUS.DP_RESET and of the input hold: the write that last
// took DP_RESET from 0 to 1 is t, the write that cleared it last is c.
function automatic longint dp_reset_fall(input longint set_cycle, input longint clear_cycle);
  longint drained = set_cycle + BNQ_DP_DRAIN + 3;
  return drained > clear_cycle + 2 ? drained : clear_cycle + 2;
endfunction

// Reads STATUS back to back across the fall, one read landing in the cycle
// given by phase (-1 before the fall, 0 in it).
task automatic dp_status_poll_fall(input int phase);
  int spacing = read_lead + 1;
  longint first = cycle + 1;
  longint offset = (dp_watch_fall + phase - first) % spacing;
  if (offset < 0) offset += spacing;
  for (longint at = first + offset; at < dp_watch_fall + 2 * spacing; at += spacing)
    dp_status_read_at(at);
endtask

// SET AGAIN DURING THE DRAIN
// A case sets DP_RESET in cycle t and writes it to 1 again again_at cycles
// later. With clear_first above 0 a write clears it clear_first cycles after
// t, so the second write sets it again while STATUS.DP_RESET is still 1 and
// the drain starts over. With clear_first 0 the second write leaves it at 1
// and changes nothing. The last clearing write comes clear_last cycles after
// the second write.
typedef struct {
  int clear_first;
  int again_at;
  int clear_last;
  string name;
} again_case_t;

task automatic dp_reset_again_case(input again_case_t c, input int phase);
  int ctrl_on = 1 << BNQ_CTRL_ENABLE;
  int ctrl_set = ctrl_on | (1 << BNQ_CTRL_DP_RESET);
  longint t;
  longint again;
  longint restart;
  longint clear;
  int value;
  $display("cycle %0d: %s, cleared %0d, set again %0d, cleared last %0d after it, phase %0d",
           cycle, c.name, c.clear_first, c.again_at, c.clear_last, phase);

  // the second write must find STATUS.DP_RESET still set
  if (c.clear_first > 0 && c.again_at >= dp_reset_fall(0, c.clear_first))
    fail($sformatf("case %s sets DP_RESET again after the fall", c.name));
  apb_read(BNQ_REG_STATUS, 1 << BNQ_STATUS_DP_RESET, value);
  if (value[BNQ_STATUS_DP_RESET]) fail("STATUS.DP_RESET set before the datapath reset");

  // first set, and the clear that makes the second write a new set
  t = cycle + write_lead + 2;
  dp_watch_set = t;
  dp_watch_fall = 64'h7FFF_FFFF_FFFF_FFFF;
  dp_watch_enable = 1'b1;
  ctrl_write_at(t, ctrl_set);
  dp_watch_on = 1'b1;
  dp_status_read_at(cycle + 1);
  if (c.clear_first > 0) ctrl_write_at(t + c.clear_first, ctrl_on);
  again = t + c.again_at;
  if (again - 4 > cycle + 1) dp_status_read_at(again - 4);

  // the second write, then STATUS right after it
  ctrl_write_at(again, ctrl_set);
  restart = c.clear_first > 0 ? again : t;
  dp_status_read_at(cycle + 1);

  // counters inside the datapath reset, once the restarted drain is over
  if (c.clear_last > BNQ_DP_DRAIN + 80) begin
    while (cycle < restart + BNQ_DP_DRAIN + 8) step();
    compare_counters();
  end

  // last clear, then polling across the fall
  first_accept = -1;
  clear = again + c.clear_last;
  ctrl_write_at(clear, ctrl_on);
  dp_watch_fall = dp_reset_fall(restart, clear);
  dp_status_poll_fall(phase);
  repeat (4) step();
  dp_watch_on = 1'b0;
  if (first_accept != dp_watch_fall)
    fail($sformatf(
         "%s: held beat taken in cycle %0d, expected %0d", c.name, first_accept, dp_watch_fall));
endtask

task automatic test_dp_reset_again(input int mode);
  /*verilator no_inline_task*/
  settings_t s = default_settings(mode, 7);
  int shape0 = make_shape0(3, 1, 8, 4, 4);
  int idle_max = apb_idle_max;
  again_case_t cases[7] = '{
      '{6, 100, 6, "set again in the drain"},
      '{6, 256, 6, "set again in the last drain cycle"},
      '{6, 257, 6, "set again in the first reset cycle"},
      '{6, 258, 20, "set again in the last held cycle"},
      '{6, 200, 400, "set again, cleared after the restarted drain"},
      '{256, 258, 6, "cleared in the last drain cycle, set again in the last held cycle"},
      '{0, 100, 50, "written to 1 again while set"}
  };
  measure_apb_leads();
  apb_idle_max = idle_max;
  load_bank(1, shape0, small_shape1(0), 8, 64, 1'b0, 1'b0);
  s.outp = outp_value(2, 1'b1, 1);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_not_busy(800);
      foreach (cases[i]) begin
        wait_frames(1);
        wait_mid_frame();
        apb_idle_max = 0;
        dp_reset_again_case(cases[i], i % 2 == 0 ? 0 : -1);
        apb_idle_max = idle_max;
        wait_not_busy(800);
      end
      wait_frames(1);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  $display("s_axis_tready checked in %0d cycles", dp_watch_cycles);
  if (corrected == 0) fail("no output beat carried an MLP correction");
  finish_test(300);
endtask

// RESET A FEW BEATS INTO A SEGMENT
// The driver sends a lead-in at the mode rate from the beat held by the last
// reset, so that beat starts a stream. Once the control side is ready it
// plans the segment a few beats ahead: the lead-in ends (with tlast when the
// segment starts a stream), the segment opens with a frame start, and the
// DP_RESET write lands in the cycle after the segment's last beat arrives.
// The next beat is then held until the reset is over.
localparam int SegLeadMin = 24;  // beats before the segment, so its tlast or landing is honoured
localparam int SegAhead = 4;  // lead-in beats sent after the plan
localparam int SegFinalBeats = 128;
localparam int SegStatusBits = (1 << BNQ_STATUS_PENDING) | (1 << BNQ_STATUS_EPOCH) |
    (1 << BNQ_STATUS_DP_RESET);

int seg_beats;  // beats of the segment before the reset
bit seg_epoch;  // the segment opens with a landing, else with a stream start
bit seg_go;
longint seg_target = -1;  // cycle of the DP_RESET write

task automatic seg_driver(input int cases);
  int gap = mode_gap(src_mode);
  stream_busy = 1'b1;
  for (int c = 0; c < cases; c++) begin
    int sent = 0;
    int ahead = -1;
    bit last_lead = 1'b0;
    while (!last_lead) begin
      last_lead = ahead == 1;
      if (sent > 0) idle(gap);
      send_beat(sent == 0, last_lead && !seg_epoch);
      sent++;
      if (ahead > 1) ahead--;
      else if (ahead < 0 && seg_go && sent >= SegLeadMin) begin
        ahead = SegAhead;
        seg_go = 1'b0;
        seg_target = last_accept + longint'(gap + 1) * (SegAhead + seg_beats) + 1;
      end
    end
    for (int b = 0; b < seg_beats; b++) begin
      idle(gap);
      send_beat(b == 0, 1'b0);
    end
    if (last_accept != seg_target - 1)
      fail($sformatf(
           "segment's last beat taken in cycle %0d, planned for %0d", last_accept, seg_target - 1));
    idle(0);
    while (cycle <= seg_target) step();
  end

  // a normal stream after the last reset
  for (int b = 0; b < SegFinalBeats; b++) begin
    if (b > 0) idle(gap);
    send_beat(b == 0, b == SegFinalBeats - 1);
  end
  idle(0);
  stream_busy = 1'b0;
endtask

task automatic test_dp_reset_seg(input int mode);
  /*verilator no_inline_task*/
  settings_t s = with_bps(default_settings(mode, 15), 2, 7);
  int shape0 = make_shape0(9, 1, 4, 4, 4);
  int counts[6] = '{1, 2, 3, 8, 15, 16};
  int idle_max = apb_idle_max;
  int cases = 2 * $size(counts);
  measure_apb_leads();
  load_bank(1, shape0, small_shape1(0), 8, 64, 1'b0, 1'b0);
  s.outp = outp_value(2, 1'b1, 1);
  start_engine(s);
  fork
    seg_driver(cases);
    begin
      wait (beats_in > 0);
      for (int i = 0; i < cases; i++) begin
        int status_before;
        int value;
        seg_beats = counts[i/2];
        seg_epoch = i % 2 == 1;
        wait_not_busy(800);

        // an epoch change without restart, landed by the segment's frame start
        apb_read(BNQ_REG_STATUS, SegStatusBits, status_before);
        if (seg_epoch) begin
          s.eq = (s.eq & ~32'hF) | ((s.eq & 32'hF) == 15 ? 13 : 15);
          apb_write(BNQ_REG_EQ, s.eq);
          commit(1'b0, 0);
        end
        $display("cycle %0d: reset %0d beats into a segment opened by %s", cycle, seg_beats,
                 seg_epoch ? "a landing" : "a stream start");
        seg_go = 1'b1;
        wait (seg_target >= 0);
        ctrl_write_at(seg_target, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
        if (beats_in == 0 || last_accept != seg_target - 1)
          fail($sformatf(
               "DP_RESET written in cycle %0d, last beat taken in %0d", seg_target, last_accept));
        seg_target = -1;

        // counters once the finished slots are through, then the held beat
        while (cycle < apb_cycle + BNQ_DP_DRAIN + 8) step();
        compare_counters();
        release_stream(1 << BNQ_CTRL_ENABLE);
        apb_read(BNQ_REG_STATUS, SegStatusBits, value);
        if (value[BNQ_STATUS_PENDING]) fail("the commit is still pending after the reset");
        if (seg_epoch && value[BNQ_STATUS_EPOCH] == status_before[BNQ_STATUS_EPOCH])
          fail("the segment's frame start did not land the commit");
      end
    end
  join
  check_quiescent();
  expect_counter(BNQ_REG_CNT_SHORT, "CNT_SHORT", 1'b0);
  apb_idle_max = idle_max;
  finish_test(SegFinalBeats);
endtask

// RST_N IN THE WRITE CYCLE OF A BANK READ-MODIFY-WRITE
// Each case writes one lane of a bank word and takes rst_n low between two clock edges of the
// cycle in which the merged word is written. Every word of both banks is then read back. The word
// being written must hold either its old value or the old value with the new lane, and every
// other word its old value.
function automatic int bank_lane_addr(input int bank, input int word, input int lane);
  return (bank ? BNQ_REG_BANK1 : BNQ_REG_BANK0) + word * 32 + lane * 4;
endfunction

task automatic test_bank_rmw_reset();
  /*verilator no_inline_task*/
  localparam int Words = 64;
  localparam int Lanes = 8;
  localparam int WaitLimit = 100;
  localparam realtime FallDelay[4] = '{0.3, 0.9, 1.5, 1.95};
  int image[2][Words][Lanes];
  int value;
  int idle_max = apb_idle_max;
  apb_idle_max = 0;

  // BANK CONTENTS
  for (int bank = 0; bank < 2; bank++)
    for (int word = 0; word < Words; word++)
      for (int lane = 0; lane < Lanes; lane++) begin
        image[bank][word][lane] = $urandom;
        apb_write(bank_lane_addr(bank, word, lane), image[bank][word][lane]);
      end

  foreach (FallDelay[index]) begin
    int bank = (index % 2 == 0) ? 1 : 0;
    int word = $urandom_range(1, Words - 1);
    int lane = $urandom_range(0, Lanes - 1);
    int old_value = image[bank][word][lane];
    int new_value = ~old_value;
    int waited = 0;
    bit new_seen = 1'b0;

    // WRITE STARTED AND CUT BY RST_N
    step();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = bank_lane_addr(bank, word, lane);
    pwdata = new_value;
    apb_check = 1'b0;
    apb_mask = 0;
    step();
    penable = 1'b1;
    while (u_dut.u_wmem.wmem_op_state_q != 2'd2) begin
      step();
      waited++;
      if (waited > WaitLimit) begin
        fail("bank write never reached its write cycle");
        finish_test(0);
      end
    end
    #(FallDelay[index] - 0.1);
    rst_n = 1'b0;
    step();
    psel = 1'b0;
    penable = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    repeat (4) step();

    // CONTENTS AFTER THE RESET
    for (int read_bank = 0; read_bank < 2; read_bank++)
      for (int read_word = 0; read_word < Words; read_word++)
        for (int read_lane = 0; read_lane < Lanes; read_lane++) begin
          apb_read(bank_lane_addr(read_bank, read_word, read_lane), 0, value);
          if (read_bank == bank && read_word == word && read_lane == lane && value == new_value) begin
            new_seen = 1'b1;
          end else if (value != image[read_bank][read_word][read_lane]) begin
            fail($sformatf(
                 "case %0d: bank %0d word %0d lane %0d reads 0x%h after rst_n, expected 0x%h",
                 index,
                 read_bank,
                 read_word,
                 read_lane,
                 value,
                 image[read_bank][read_word][read_lane]
                 ));
          end
        end
    if (new_seen) image[bank][word][lane] = new_value;
    $display("case %0d: rst_n %.2f ns into the write cycle of bank %0d word %0d, %0s", index,
             FallDelay[index], bank, word, new_seen ? "written" : "not written");
  end
  apb_idle_max = idle_max;
  finish_test(0);
endtask

task automatic run_reset_test(output bit found);
  found = 1;
  case (test_name)
    "dp_reset_again": test_dp_reset_again(BNQ_RATE_4);
    "dp_reset_again_m2": test_dp_reset_again(BNQ_RATE_2);
    "dp_reset_again_m1": test_dp_reset_again(BNQ_RATE_1);
    "dp_reset_seg_m4": test_dp_reset_seg(BNQ_RATE_4);
    "dp_reset_seg_m2": test_dp_reset_seg(BNQ_RATE_2);
    "dp_reset_seg_m1": test_dp_reset_seg(BNQ_RATE_1);
    "bank_rmw_reset": test_bank_rmw_reset();
    default: found = 0;
  endcase
endtask

// HELPERS
localparam int CprDefault = 32'h3F00_0731;
localparam int CprShortWindow = 32'h3F00_0701;  // BPS window of 8 symbols
localparam int SliceQpsk = 5;  // DEC_SHIFT 7 less OUTP.SHIFT 2

chandle capture;

// The commit lands on a short stream on the stream ports, so that mode_rate
// shows the mode before the first run.
task automatic engine_setup(input int rate, input int cpr, input int slip_thr);
  int value;
  apb_write(BNQ_REG_MODE, rate);
  apb_write(BNQ_REG_EQ, 7 | (1 << 4) | (13 << 16) | (20 << 24));
  apb_write(BNQ_REG_CPR, cpr);
  apb_write(BNQ_REG_SLIP, slip_thr);
  apb_write(BNQ_REG_COMMIT, 3);
  apb_read(BNQ_REG_ERR, -1, value);
  if (value != 0) fail($sformatf("engine ERR 0x%h after the commit", value));
  apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);
  stream_beats(20, 4);
  repeat (200) step();
endtask

function automatic int ctrl_value(input bit run, input bit capture_on, input bit compare_on,
                                  input int loops);
  return int'(run) | (int'(capture_on) << 1) | (int'(compare_on) << 2) | (loops << 8);
endfunction

function automatic int rate_gap(input int rate);
  return rate == BNQ_RATE_1 ? 4 : rate == BNQ_RATE_2 ? 2 : 1;
endfunction

// A QPSK capture of the channel generator in the playback memory.
task automatic load_capture(input int beats, input real snr_db, input int step_beat,
                            input real step_turns, input real ramp_turns);
  bit [255:0] words[$];
  if (capture != null) bnq_tc_src_free(capture);
  capture = bnq_tc_src_new(BNQ_FMT_QPSK, beats, snr_db, 0.0, 1.0e-5, 0, 48.0, $urandom, step_beat,
                           step_turns, ramp_turns);
  for (int b = 0; b < beats; b++) begin
    bit [255:0] w;
    bnq_tc_src_beat(capture, b, w);
    words.push_back(w);
  end
  load_words(MemPlay, 0, words);
endtask

// Reference words from the transmitted symbols, turned and edited; the bytes
// above the reference carry junk because the comparator ignores them.
task automatic load_reference(input int beats, input int rot_x, input int rot_y, input int swap,
                              input int flips_x, input int flips_y, input int first_counted);
  bit [255:0] words[$];
  for (int b = 0; b < beats; b++) begin
    bit [255:0] w;
    bnq_tc_src_ref(capture, b, w);
    bnq_tc_ref_turn(w, BNQ_FMT_QPSK, rot_x, rot_y, swap);
    w[255:64] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    words.push_back(w);
  end
  for (int i = 0; i < flips_x + flips_y; i++) begin
    int b = first_counted + (i * 7) % (beats - first_counted);
    int pol = i < flips_x ? 0 : 1;
    bnq_tc_ref_flip(words[b], BNQ_FMT_QPSK, pol, i % 4);
  end
  load_words(MemCapt, 0, words);
endtask

// TIMED STATUS READS
localparam int TimedBeats = 16;
localparam int ReadIssue = 2;  // AR handshake to the first beat on an idle read channel

// A FIXED burst of TC_STATUS on an idle read channel with rready held high, so
// that beat k samples cycle a+2+k. It is placed so that its beats sample the
// cycles around fall, and the test checks that RUNNING is high in cycle fall-1
// and low with DONE or ABORTED in cycle fall. The model checks every beat.
task automatic timed_fall(input longint fall, input bit aborted, input bit rate_change);
  int delay_max = axi_delay_max;
  int ready_pct = rready_pct;
  longint timed_before;
  bit seen_before = 1'b0;
  bit seen_at = 1'b0;
  while (ar_addr.size() > 0 || r_last_seen < ar_issued || aw_addr.size() > 0 || b_seen < aw_issued) step();
  axi_delay_max = 0;
  rready_pct = 100;
  s_axi_rready = 1'b1;
  if (cycle > fall - ReadIssue - 1) begin
    fail($sformatf("the status read for cycle %0d cannot be placed from cycle %0d", fall, cycle));
    return;
  end
  while (cycle < fall - ReadIssue - TimedBeats / 2) step();
  blocking_rdata.delete();
  blocking_rresp.delete();
  blocking_rsample.delete();
  timed_before = bnq_tc_timed_beats(model);
  queue_read(BlockingId, RegBase + BNQ_TC_REG_STATUS - 4, TimedBeats - 1, 3, BNQ_AXI_FIXED);
  while (blocking_rdata.size() < TimedBeats) begin
    step();
    if (cycle > fall + 1000) begin
      fail("the timed status read never finished");
      return;
    end
  end
  axi_delay_max = delay_max;
  rready_pct = ready_pct;
  if (bnq_tc_timed_beats(model) - timed_before != TimedBeats)
    fail($sformatf("only %0d of %0d status beats sampled a known cycle",
                   bnq_tc_timed_beats(model) - timed_before, TimedBeats));
  for (int k = 0; k < TimedBeats; k++) begin
    bit [31:0] value = blocking_rdata[k][63:32];
    if (blocking_rsample[k] == fall - 1) begin
      seen_before = 1'b1;
      if (!value[BNQ_TC_STATUS_RUNNING])
        fail($sformatf("RUNNING low in cycle %0d, the run ends in cycle %0d", fall - 1, fall));
    end
    if (blocking_rsample[k] == fall) begin
      seen_at = 1'b1;
      if (value[BNQ_TC_STATUS_RUNNING] || value[BNQ_TC_STATUS_DONE] != !aborted ||
          value[BNQ_TC_STATUS_ABORTED] != aborted || value[BNQ_TC_STATUS_RATE_CHANGE] != rate_change)
        fail($sformatf("TC_STATUS 0x%h in cycle %0d, expected the run over with ABORTED %0d RATE_CHANGE %0d",
                       value, fall, aborted, rate_change));
    end
  end
  if (!seen_before || !seen_at)
    fail($sformatf("the status beats sampled cycles %0d to %0d, not both %0d and %0d", blocking_rsample[0],
                   blocking_rsample[TimedBeats-1], fall - 1, fall));
  $display("run over in cycle %0d (%s), first beat played in cycle %0d, TC_STATUS sampled in cycles %0d to %0d",
           fall, aborted ? "aborted" : "done", bnq_tc_first_beat(model), blocking_rsample[0],
           blocking_rsample[TimedBeats-1]);
  blocking_rdata.delete();
  blocking_rresp.delete();
  blocking_rsample.delete();
endtask

// A write of one register word under a FIXED read of the word read_offset
// holds. The read is accepted on an idle channel before the write, so its
// beats sample known cycles, and the write is the only burst waiting for B.
// The write reaches the registers in the cycle after its W handshake, and the
// read beat due then waits a cycle. The beat that samples the W cycle must
// show the old value, no beat may sample the next cycle, and the beat after
// it must show the new value. The model checks every beat.
task automatic timed_write(input int read_offset, input int offset, input bit [63:0] value,
                           input bit [7:0] strb, output longint w_cycle);
  int delay_max = axi_delay_max;
  int ready_pct = rready_pct;
  int bready = bready_pct;
  int prev_b = blocking_b;
  int old_value = bnq_tc_reg(model, read_offset);
  int new_value;
  longint start;
  longint r_first = -1;
  longint r_prev = -1;
  int r_gaps = 0;
  int r_count = 0;
  int sample_gaps = 0;
  bit seen_old = 1'b0;
  bit seen_new = 1'b0;
  w_cycle = -1;
  axi_wait_idle();
  axi_delay_max = 0;
  rready_pct = 100;
  bready_pct = 100;
  s_axi_rready = 1'b1;
  blocking_rdata.delete();
  blocking_rresp.delete();
  blocking_rsample.delete();
  queue_read(BlockingId, RegBase + (read_offset & ~7), TimedBeats - 1, 3, BNQ_AXI_FIXED);
  while (ar_addr.size() > 0) step();
  repeat (3) step();
  aw_id.push_back(BlockingId);
  aw_addr.push_back(RegBase + (offset & ~7));
  aw_len.push_back(0);
  aw_size.push_back(3);
  aw_burst.push_back(BNQ_AXI_INCR);
  aw_issued++;
  w_data.push_back(value);
  w_strb.push_back(strb);
  w_last.push_back(1'b1);
  start = cycle;
  while (blocking_b == prev_b || blocking_rdata.size() < TimedBeats) begin
    step();
    if (blocking_rdata.size() > r_count) begin
      if (r_first < 0) r_first = last_r_cycle;
      else if (last_r_cycle != r_prev + 1) r_gaps++;
      r_prev = last_r_cycle;
      r_count = blocking_rdata.size();
    end
    if (cycle > start + AxiTimeout) begin
      fail("the timed register write never finished");
      return;
    end
  end
  void'(blocking_bresp.pop_front());

  // the only write beat since the bus went idle
  w_cycle = last_w_cycle;
  new_value = bnq_tc_reg(model, read_offset);
  axi_delay_max = delay_max;
  rready_pct = ready_pct;
  bready_pct = bready;
  if (old_value == new_value) fail($sformatf("the timed write of 0x%h changes nothing at 0x%h", offset, read_offset));
  for (int k = 0; k < TimedBeats; k++) begin
    int got = read_offset[2] ? blocking_rdata[k][63:32] : blocking_rdata[k][31:0];
    if (k > 0 && blocking_rsample[k] != blocking_rsample[k-1] + 1) sample_gaps++;
    if (blocking_rsample[k] == w_cycle) begin
      seen_old = 1'b1;
      if (got != old_value)
        fail($sformatf("0x%h reads 0x%h in cycle %0d, the W cycle of the write; expected 0x%h", read_offset, got,
                       w_cycle, old_value));
    end
    if (blocking_rsample[k] == w_cycle + 1)
      fail($sformatf("a read beat sampled cycle %0d, in which the write with W in %0d reaches the registers",
                     w_cycle + 1, w_cycle));
    if (blocking_rsample[k] == w_cycle + 2) begin
      seen_new = 1'b1;
      if (got != new_value)
        fail($sformatf("0x%h reads 0x%h in cycle %0d, after the write with W in %0d; expected 0x%h", read_offset,
                       got, w_cycle + 2, w_cycle, new_value));
    end
  end
  if (!seen_old || !seen_new)
    fail($sformatf("the timed read sampled cycles %0d to %0d, not both %0d and %0d", blocking_rsample[0],
                   blocking_rsample[TimedBeats-1], w_cycle, w_cycle + 2));
  if (sample_gaps != 1)
    fail($sformatf("the timed read skipped %0d cycles, the write beat should delay it by exactly one", sample_gaps));
  $display("write of 0x%h with W in cycle %0d: 0x%h reads 0x%h up to cycle %0d and 0x%h from cycle %0d", offset,
           w_cycle, read_offset, old_value, w_cycle, new_value, w_cycle + 2);
  $display("  R beats from cycle %0d with %0d gaps", r_first, r_gaps);
  blocking_rdata.delete();
  blocking_rresp.delete();
  blocking_rsample.delete();
endtask

// The cycle in which RUNNING falls once the model knows it exactly.
task automatic fall_cycle(input int limit, output longint fall);
  longint first;
  longint last;
  longint start = cycle;
  longint next_poll = cycle + $urandom_range(20, 60);
  int value;
  forever begin
    bnq_tc_fall(model, first, last);
    if (first >= 0 && first == last) break;
    if (cycle - start > limit) begin
      fail("the run never ended");
      fall = -1;
      return;
    end

    // random polls well before the end
    if (cycle >= next_poll && (first < 0 || cycle < first - 80)) begin
      reg_read(BNQ_TC_REG_STATUS, value);
      next_poll = cycle + $urandom_range(20, 60);
    end else begin
      step();
    end
  end
  fall = first;
endtask

// Waits for the end of a run and checks the cycle of DONE or ABORTED exactly.
task automatic wait_end(input int limit, input bit aborted, input bit rate_change);
  longint fall;
  longint done_cycle;
  fall_cycle(limit, fall);
  if (fall < 0) return;
  timed_fall(fall, aborted, rate_change);
  if (bnq_tc_running(model, done_cycle) != 0) fail("the model still runs after RUNNING fell");
endtask

task automatic wait_run(input int limit);
  wait_end(limit, 1'b0, 1'b0);
endtask

// The pace comes from the engine's mode; rate is the mode the test set up.
task automatic start_run(input int len, input int loops, input int rate, input bit capture_on,
                         input bit compare_on, input int skip, input int slice);
  reg_write(BNQ_TC_REG_LEN, len);
  reg_write(BNQ_TC_REG_SKIP, skip);
  reg_write(BNQ_TC_REG_SLICE, slice);
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, capture_on, compare_on, loops));
  $display("run started by the write answered in cycle %0d", cycle);
  if ((bnq_tc_reg(model, BNQ_TC_REG_STATUS) & 1) == 0)
    fail("the model refused a start the test means to be legal");
  else if (bnq_tc_run_rate(model) != rate)
    fail($sformatf("the model paces the run by mode %0d, the test set up %0d", bnq_tc_run_rate(model), rate));
endtask

// The same start under a timed read of TC_STATUS, so that the model checks the
// fields that the start clears in every cycle from the start on.
task automatic start_run_timed(input int len, input int loops, input int rate, input bit capture_on,
                               input bit compare_on, input int skip, input int slice);
  longint w_cycle;
  reg_write(BNQ_TC_REG_LEN, len);
  reg_write(BNQ_TC_REG_SKIP, skip);
  reg_write(BNQ_TC_REG_SLICE, slice);
  timed_write(BNQ_TC_REG_STATUS, BNQ_TC_REG_CTRL, 64'(ctrl_value(1'b1, capture_on, compare_on, loops)), 8'h0F,
              w_cycle);
  if ((bnq_tc_reg(model, BNQ_TC_REG_STATUS) & 1) == 0)
    fail("the model refused a start the test means to be legal");
  else if (bnq_tc_run_rate(model) != rate)
    fail($sformatf("the model paces the run by mode %0d, the test set up %0d", bnq_tc_run_rate(model), rate));
endtask

// Reads every test-chip register; the model checks each one.
task automatic read_all_regs();
  int value;
  for (int offset = 0; offset <= BNQ_TC_REG_SLICE; offset += 8) reg_read(offset, value);
endtask

task automatic expect_model(input int offset, input int want, input string what);
  int got = bnq_tc_reg(model, offset);
  if (got != want) fail($sformatf("%s: the model holds 0x%h, the test expects 0x%h", what, got, want));
endtask

// Drives junk on the stream ports that a run must ignore.
bit junk_on;
int junk_beats;
always @(posedge clk) begin
  #0.2;
  if (junk_on) begin
    s_axis_tvalid = $urandom_range(0, 1);
    junk_beats += s_axis_tvalid;
    s_axis_tdata  = {8{$urandom}};
    s_axis_tuser  = $urandom_range(0, 1);
    s_axis_tlast  = $urandom_range(0, 1);
  end
end

task automatic stream_beats(input int beats, input int gap, input bit first_sof = 1'b1,
                            input int first_beat = 0);
  for (int b = 0; b < beats; b++) begin
    bit [255:0] w;
    if (b > 0 && gap > 1) begin
      s_axis_tvalid = 1'b0;
      repeat (gap - 1) step();
    end
    if (capture != null) bnq_tc_src_beat(capture, (first_beat + b) % 16, w);
    else w = '0;
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = w;
    s_axis_tuser  = first_sof && b == 0;
    s_axis_tlast  = b == beats - 1;
    do @(negedge clk); while (!(rst_n === 1'b1 && s_axis_tready === 1'b1));
    step();
  end
  s_axis_tvalid = 1'b0;
  s_axis_tuser  = 1'b0;
  s_axis_tlast  = 1'b0;
endtask

task automatic full_rate_axi();
  axi_delay_max = 0;
  bready_pct = 100;
  rready_pct = 100;
endtask

task automatic random_axi();
  axi_delay_max = 3;
  bready_pct = 70;
  rready_pct = 70;
endtask

// The AXI tests use the lower half of each memory to keep their run time down.
localparam int AxiSpan = 32768;

task automatic init_memories();
  bit [255:0] words[$];
  full_rate_axi();
  for (int i = 0; i < AxiSpan / 32; i++) words.push_back({8{$urandom}});
  load_words(MemPlay, 0, words);
  words.delete();
  for (int i = 0; i < AxiSpan / 32; i++) words.push_back({8{$urandom}});
  load_words(MemCapt, 0, words);
  random_axi();
endtask

// A random legal burst inside one memory.
task automatic random_burst(input bit write, input int mem, input int lo, input int hi);
  int burst = $urandom_range(0, 2);
  int size = $urandom_range(0, 3);
  int bytes = 1 << size;
  int len;
  int addr;
  int base = mem == MemPlay ? PlayBase : CaptBase;
  case (burst)
    BNQ_AXI_FIXED: len = $urandom_range(0, 15);
    BNQ_AXI_WRAP: len = (2 << $urandom_range(0, 3)) - 1;
    default: len = $urandom_range(0, 3) == 0 ? 255 : $urandom_range(0, 63);
  endcase
  addr = $urandom_range(lo, hi - 1);
  if (burst == BNQ_AXI_WRAP) addr = addr & ~(bytes - 1);
  if (burst == BNQ_AXI_INCR) begin
    int aligned = addr & ~(bytes - 1);
    int room = (4096 - (aligned & 4095)) / bytes - 1;
    if (aligned + (len + 1) * bytes > hi) len = (hi - aligned) / bytes - 1;
    if (len > room) len = room;
    if (len < 0) len = 0;
  end
  if (burst == BNQ_AXI_WRAP && ((addr | (bytes * (len + 1) - 1)) >= hi)) addr = lo & ~255;
  if (write) queue_write($urandom_range(0, 14), base + addr, len, size, burst, 1'b1);
  else queue_read($urandom_range(0, 14), base + addr, len, size, burst);
endtask

// AXI: EVERY BURST TYPE AGAINST THE MEMORY MODEL
task automatic test_axi_bursts();
  /*verilator no_inline_task*/
  bit [63:0] data;
  int resp;
  init_memories();

  // writes and reads at once, to different memories and then within one
  for (int phase = 0; phase < 3; phase++) begin
    for (int i = 0; i < 50; i++) begin
      case (phase)
        0: begin
          random_burst(1'b1, MemPlay, 0, AxiSpan);
          random_burst(1'b0, MemCapt, 0, AxiSpan);
        end
        1: begin
          random_burst(1'b1, MemCapt, 0, AxiSpan);
          random_burst(1'b0, MemPlay, 0, AxiSpan);
        end
        default: begin
          random_burst(1'b1, MemPlay, 0, AxiSpan / 2);
          random_burst(1'b0, MemPlay, AxiSpan / 2, AxiSpan);
        end
      endcase
    end
    axi_wait_idle();
  end

  // random writes over both memories, read back afterwards
  for (int i = 0; i < 60; i++) random_burst(1'b1, $urandom_range(0, 1), 0, AxiSpan);
  axi_wait_idle();
  full_rate_axi();
  read_words(MemPlay, 0, AxiSpan / 32);
  read_words(MemCapt, 0, AxiSpan / 32);
  $display("responses: B %0d/%0d/%0d/%0d R %0d/%0d/%0d/%0d", b_resp_count[0], b_resp_count[1],
           b_resp_count[2], b_resp_count[3], r_resp_count[0], r_resp_count[1], r_resp_count[2],
           r_resp_count[3]);
  if (b_resp_count[2] + b_resp_count[3] + r_resp_count[2] + r_resp_count[3] != 0)
    fail("an error response to a legal burst");
  finish_test(0);
endtask

// AXI: A READ RIGHT BEHIND A WRITE OF THE SAME WORD
task automatic test_axi_raw();
  /*verilator no_inline_task*/
  bit [63:0] data;
  int resp;
  bit [255:0] words[$];
  full_rate_axi();
  for (int i = 0; i < 64; i++) words.push_back({8{$urandom}});
  load_words(MemPlay, 0, words);
  load_words(MemCapt, 0, words);
  for (int round = 0; round < 2; round++) begin
    if (round == 1) random_axi();
    for (int size = 0; size < 4; size++)
    for (int gap = 0; gap < 6; gap++) begin
      int addr = (gap & 1 ? CaptBase : PlayBase) + 8 * $urandom_range(0, 255);
      int prev_b = blocking_b;
      queue_write(BlockingId, addr + ($urandom_range(0, 7) & ~((1 << size) - 1)), 0, size,
                  BNQ_AXI_INCR, 1'b1);
      while (blocking_b == prev_b) step();
      void'(blocking_bresp.pop_front());
      repeat (gap) step();
      axi_read64(addr, data, resp);
    end
  end
  axi_wait_idle();
  finish_test(0);
endtask

// AXI: ERROR RESPONSES
task automatic expect_counts(input int b_err[4], input int r_err[4], input string what);
  for (int i = 0; i < 4; i++)
    if (b_resp_count[i] != b_err[i] || r_resp_count[i] != r_err[i])
      fail($sformatf("%s: response %0d seen on %0d write bursts and %0d read beats, the test expects %0d and %0d",
                     what, i, b_resp_count[i], r_resp_count[i], b_err[i], r_err[i]));
endtask

task automatic clear_counts();
  for (int i = 0; i < 4; i++) begin
    b_resp_count[i] = 0;
    r_resp_count[i] = 0;
  end
endtask

task automatic test_axi_errors();
  /*verilator no_inline_task*/
  int want_b[4];
  int want_r[4];
  int value;
  bit [255:0] words[$];
  full_rate_axi();
  for (int i = 0; i < 256; i++) words.push_back({8{$urandom}});
  load_words(MemPlay, 0, words);
  load_words(MemCapt, 0, words);
  random_axi();
  clear_counts();

  // unmapped: DECERR on every beat
  queue_write(1, 20'h30000, 7, 3, BNQ_AXI_INCR, 1'b0);
  queue_read(1, 20'h30000, 7, 3, BNQ_AXI_INCR);
  queue_write(2, 20'hFFF00, 3, 2, BNQ_AXI_INCR, 1'b0);
  queue_read(2, 20'hFFF00, 3, 2, BNQ_AXI_INCR);
  queue_write(3, 20'h20028, 0, 2, BNQ_AXI_INCR, 1'b0);
  queue_read(3, 20'h20100, 1, 3, BNQ_AXI_INCR);
  axi_wait_idle();
  want_b = '{0, 0, 0, 3};
  want_r = '{0, 0, 0, 8 + 4 + 2};
  expect_counts(want_b, want_r, "unmapped");
  clear_counts();

  // illegal WRAP lengths, 4 KiB crossing and sizes over 8 bytes: SLVERR on every beat
  queue_write(4, PlayBase + 20'h100, 2, 3, BNQ_AXI_WRAP, 1'b0);
  queue_read(4, PlayBase + 20'h100, 4, 3, BNQ_AXI_WRAP);
  queue_write(5, PlayBase + 20'h0FF8, 1, 3, BNQ_AXI_INCR, 1'b0);
  queue_read(5, CaptBase + 20'h1FF0, 3, 3, BNQ_AXI_INCR);
  queue_write(6, PlayBase + 20'h200, 1, 4, BNQ_AXI_INCR, 1'b0);
  queue_read(6, CaptBase + 20'h200, 2, 5, BNQ_AXI_INCR);
  axi_wait_idle();
  want_b = '{0, 0, 3, 0};
  want_r = '{0, 0, 5 + 4 + 3, 0};
  expect_counts(want_b, want_r, "illegal bursts");
  clear_counts();

  // nothing above changed a memory word
  read_words(MemPlay, 0, 256);
  read_words(MemCapt, 0, 256);

  // writes to read-only registers get OKAY and change nothing
  reg_write(BNQ_TC_REG_STATUS, -1);
  reg_write(BNQ_TC_REG_ERR_X, -1);
  reg_write(BNQ_TC_REG_COUNT, -1);
  reg_write(BNQ_TC_REG_CAPT, -1);
  read_all_regs();

  // SLVERR during a run, with every beat answered and reads returning 0
  engine_setup(BNQ_RATE_1, CprDefault, 16'h1C00);
  start_run(256, 2, BNQ_RATE_1, 1'b1, 1'b0, 0, SliceQpsk);
  repeat (20) step();
  clear_counts();
  for (int i = 0; i < 6; i++) begin
    queue_write(7, PlayBase + 64 * i, 7, 3, BNQ_AXI_INCR, 1'b0);
    queue_read(7, CaptBase + 64 * i, 7, 3, BNQ_AXI_INCR);
    queue_write(8, CaptBase + 32 * i, 3, 3, BNQ_AXI_FIXED, 1'b0);
    queue_read(8, PlayBase + 32 * i, 3, 3, BNQ_AXI_WRAP);
  end
  axi_wait_idle();
  want_b = '{0, 0, 12, 0};
  want_r = '{0, 0, 48 + 24, 0};
  expect_counts(want_b, want_r, "during a run");
  read_all_regs();
  wait_run(20000);
  read_words(MemPlay, 0, 256);
  read_words(MemCapt, 0, 512);
  read_all_regs();
  finish_test(512);
endtask

// AXI: SUSTAINED RATE
localparam int RateSlack = 16;

task automatic test_axi_rate();
  /*verilator no_inline_task*/
  longint write_cycles;
  longint read_cycles;
  full_rate_axi();
  for (int n = 1; n <= 4; n *= 4) begin
    first_aw_cycle = -1;
    for (int i = 0; i < n; i++)
      queue_write(i, PlayBase + AxiSpan + 2048 * i, 255, 3, BNQ_AXI_INCR, 1'b0);
    axi_wait_idle();
    write_cycles = last_w_cycle - first_aw_cycle + 1;
    first_ar_cycle = -1;
    for (int i = 0; i < n; i++) queue_read(i, PlayBase + AxiSpan + 2048 * i, 255, 3, BNQ_AXI_INCR);
    axi_wait_idle();
    read_cycles = last_r_cycle - first_ar_cycle + 1;
    $display("%0d INCR bursts of 256 full beats: write %0d cycles, read %0d cycles", n, write_cycles,
             read_cycles);
    if (write_cycles > 256 * n + RateSlack || read_cycles > 256 * n + RateSlack)
      fail($sformatf("%0d bursts of 256 beats took %0d and %0d cycles, more than %0d", n, write_cycles,
                     read_cycles, 256 * n + RateSlack));
  end

  // both channels at once, on different memories
  first_aw_cycle = -1;
  first_ar_cycle = -1;
  for (int i = 0; i < 4; i++) begin
    queue_write(i, CaptBase + AxiSpan + 2048 * i, 255, 3, BNQ_AXI_INCR, 1'b0);
    queue_read(i, PlayBase + AxiSpan + 2048 * i, 255, 3, BNQ_AXI_INCR);
  end
  axi_wait_idle();
  write_cycles = last_w_cycle - first_aw_cycle + 1;
  read_cycles  = last_r_cycle - first_ar_cycle + 1;
  $display("4 writes and 4 reads at once: write %0d cycles, read %0d cycles", write_cycles,
           read_cycles);
  if (write_cycles > 1024 + RateSlack || read_cycles > 1024 + RateSlack)
    fail($sformatf("writes and reads at once took %0d and %0d cycles, more than %0d", write_cycles,
                   read_cycles, 1024 + RateSlack));
  read_words(MemCapt, AxiSpan / 32, 256);
  finish_test(0);
endtask

// PLAYBACK AND CAPTURE
task automatic test_play(input int rate);
  /*verilator no_inline_task*/
  int len = rate == BNQ_RATE_4 ? 1024 : 200;
  int loops = 3;
  int total = len * loops;
  int value;
  full_rate_axi();
  load_capture(len, 20.0, -1, 0.0, 0.0);
  random_axi();
  engine_setup(rate, CprDefault, 16'h1C00);

  // the stream ports work while no run is on
  stream_beats(40, rate_gap(rate));
  repeat (300) step();

  // junk on the stream ports from the first played beat to the last
  start_run(len, loops, rate, 1'b1, 1'b0, 0, SliceQpsk);
  fork
    begin
      while (bnq_tc_first_beat(model) < 0) step();
      junk_on = 1'b1;
      while (bnq_tc_played(model) < total - 1) step();
      junk_on = 1'b0;
      step();
      s_axis_tvalid = 1'b0;
    end
    wait_run(total * rate_gap(rate) + 2000);
  join
  $display("junk beats offered during the run: %0d", junk_beats);
  if (junk_beats == 0) fail("no junk beat was offered during the run");
  read_all_regs();
  expect_model(BNQ_TC_REG_CAPT, total < BNQ_TC_WORDS ? total : BNQ_TC_WORDS, "TC_CAPT");
  value = bnq_tc_reg(model, BNQ_TC_REG_STATUS);
  if (value[BNQ_TC_STATUS_FULL] != (total > BNQ_TC_WORDS))
    fail($sformatf("the model's FULL is %0d for %0d beats", value[BNQ_TC_STATUS_FULL], total));
  full_rate_axi();
  read_words(MemCapt, 0, total < BNQ_TC_WORDS ? total : BNQ_TC_WORDS);

  // the stream ports again after the run
  stream_beats(40, rate_gap(rate));
  repeat (300) step();
  finish_test(total + 80);
endtask

// COMPARE
task automatic lock_of_model(output int rot_x, output int rot_y, output int swap);
  int value = bnq_tc_reg(model, BNQ_TC_REG_STATUS);
  rot_x = value[9:8];
  rot_y = value[11:10];
  swap  = value[12];
endtask

task automatic expect_errors(input int want_x, input int want_y, input int want_count);
  int got_x = bnq_tc_reg(model, BNQ_TC_REG_ERR_X);
  int got_y = bnq_tc_reg(model, BNQ_TC_REG_ERR_Y);
  int count = bnq_tc_reg(model, BNQ_TC_REG_COUNT);
  $display("compare: errors %0d %0d, count %0d, lock changes %0d, slip beats %0d", got_x, got_y,
           count, lock_changes, slips_seen);
  if (got_x != want_x || got_y != want_y || (want_count >= 0 && count != want_count))
    fail($sformatf("the model counts %0d %0d errors of %0d, the test expects %0d %0d of %0d", got_x,
                   got_y, count, want_x, want_y, want_count));
endtask

localparam int CmpLen = 256;
localparam int CmpSkip = 256;  // a window of 64 beats

task automatic test_cmp_clean();
  /*verilator no_inline_task*/
  int loops = 2;
  int win = CmpSkip / 4;
  int rx, ry, sw;
  full_rate_axi();
  load_capture(CmpLen, 20.0, -1, 0.0, 0.0);
  engine_setup(BNQ_RATE_4, CprDefault, 16'h1C00);

  // clean: no error after the window
  load_reference(CmpLen, 0, 0, 0, 0, 0, win);
  start_run(CmpLen, loops, BNQ_RATE_4, 1'b0, 1'b1, CmpSkip, SliceQpsk);
  wait_run(20000);
  read_all_regs();
  expect_errors(0, 0, 4 * loops * (CmpLen - win));

  // edited reference symbols are counted once per pass
  load_reference(CmpLen, 0, 0, 0, 5, 3, win);
  start_run(CmpLen, loops, BNQ_RATE_4, 1'b0, 1'b1, CmpSkip + 3, SliceQpsk);
  wait_run(20000);
  read_all_regs();
  expect_errors(5 * loops, 3 * loops, 4 * loops * (CmpLen - win));

  // no window: locked straight with rotation 0 on every pass
  start_run(CmpLen, loops, BNQ_RATE_4, 1'b0, 1'b1, 3, SliceQpsk);
  wait_run(20000);
  read_all_regs();
  lock_of_model(rx, ry, sw);
  if (rx != 0 || ry != 0 || sw != 0) fail("the model did not lock straight without a window");
  finish_test(3 * loops * CmpLen);
endtask

task automatic test_cmp_rot();
  /*verilator no_inline_task*/
  int base_x, base_y, base_swap;
  full_rate_axi();
  load_capture(128, 20.0, -1, 0.0, 0.0);
  engine_setup(BNQ_RATE_2, CprDefault, 16'h1C00);
  load_reference(128, 0, 0, 0, 0, 0, 16);
  start_run(128, 1, BNQ_RATE_2, 1'b0, 1'b1, 64, SliceQpsk);
  wait_run(20000);
  lock_of_model(base_x, base_y, base_swap);
  for (int c = 0; c < 8; c++) begin
    int rot = c % 4;
    int swap = c / 4;
    int rx, ry, sw;
    load_reference(128, rot, (rot + swap) % 4, swap, 0, 0, 16);
    start_run(128, 1, BNQ_RATE_2, 1'b0, 1'b1, 64, SliceQpsk);
    wait_run(20000);
    read_all_regs();
    lock_of_model(rx, ry, sw);
    begin
      // reference polarization p turned by r_p and moved to p ^ swap
      int turn[2] = '{rot, (rot + swap) % 4};
      int want_swap = base_swap ^ swap;
      int want_x = (base_x + turn[0^base_swap]) % 4;
      int want_y = (base_y + turn[1^base_swap]) % 4;
      if (rx != want_x || ry != want_y || sw != want_swap)
        fail($sformatf("case %0d: the model locks %0d %0d swap %0d, the test expects %0d %0d swap %0d",
                       c, rx, ry, sw, want_x, want_y, want_swap));
    end
    expect_errors(0, 0, 4 * (128 - 16));
  end
  finish_test(9 * 128);
endtask

// a quarter turn of carrier phase over each pass, so each pass starts a quadrant on
task automatic test_cmp_loop();
  /*verilator no_inline_task*/
  int loops = 4;
  full_rate_axi();
  load_capture(CmpLen, 20.0, -1, 0.0, 0.25);
  engine_setup(BNQ_RATE_4, CprDefault, 16'h1C00);
  load_reference(CmpLen, 0, 0, 0, 0, 0, 64);
  lock_changes = 0;
  start_run(CmpLen, loops, BNQ_RATE_4, 1'b0, 1'b1, CmpSkip, SliceQpsk);
  wait_run(20000);
  read_all_regs();
  expect_errors(0, 0, 4 * loops * (CmpLen - 64));
  if (lock_changes < loops - 1)
    fail($sformatf("the lock changed %0d times over %0d passes", lock_changes, loops));
  finish_test(loops * CmpLen);
endtask

// a carrier phase step mid-pass that the BPS unwraps a quadrant the wrong way
task automatic test_cmp_slip();
  /*verilator no_inline_task*/
  int loops = 2;
  full_rate_axi();
  load_capture(CmpLen, 25.0, CmpLen / 2, 0.2, 0.0);
  engine_setup(BNQ_RATE_4, CprShortWindow, 16'h0600);
  load_reference(CmpLen, 0, 0, 0, 0, 0, 64);
  lock_changes = 0;
  slips_seen = 0;
  start_run(CmpLen, loops, BNQ_RATE_4, 1'b0, 1'b1, CmpSkip, SliceQpsk);
  wait_run(20000);
  read_all_regs();
  expect_errors(0, 0, -1);
  if (slips_seen == 0) fail("no output beat carried SLIP");
  if (lock_changes < 2) fail($sformatf("the lock changed only %0d times", lock_changes));
  finish_test(loops * CmpLen);
endtask

// RESETS IN MID-RUN
// An AXI read and an APB read presented in the first cycle after the reset ends.
task automatic access_after_reset(input longint ended);
  int value;
  bit [63:0] data;
  int resp;
  int idle_max = apb_idle_max;
  apb_idle_max = 0;
  axi_delay_max = 0;
  fork
    axi_read64(RegBase + BNQ_TC_REG_LEN - 4, data, resp);
    apb_read(BNQ_REG_ID, -1, value);
  join
  apb_idle_max = idle_max;
  if (ar_hs_cycle - ended > 8)
    fail($sformatf("AXI read taken in cycle %0d, the reset ended in %0d", ar_hs_cycle, ended));
  if (apb_cycle - ended > 8)
    fail($sformatf("APB read completed in cycle %0d, the reset ended in %0d", apb_cycle, ended));
  random_axi();
endtask

localparam int RstLen = 512;

task automatic reset_run_setup(input int rate);
  full_rate_axi();
  load_capture(RstLen, 20.0, -1, 0.0, 0.0);
  load_reference(RstLen, 0, 0, 0, 0, 0, 16);
  random_axi();
  engine_setup(rate, CprDefault, 16'h1C00);
endtask

task automatic wait_played(input int beats);
  longint first;
  do step(); while (bnq_tc_first_beat(model) < 0);
  first = bnq_tc_first_beat(model);
  while (cycle < first + beats) step();
endtask

// ABORTED checked in its exact cycle right after the abort
task automatic aborted_run();
  int value;
  full_rate_axi();
  wait_end(2000, 1'b1, 1'b0);
  value = bnq_tc_reg(model, BNQ_TC_REG_STATUS);
  if (!value[BNQ_TC_STATUS_ABORTED]) fail("the model did not abort the run");
  random_axi();
endtask

task automatic test_rst(input int kind, input int rate = BNQ_RATE_4);
  /*verilator no_inline_task*/
  longint ended;
  int value;
  late_slack = 20000;
  reset_run_setup(rate);
  for (int round = 0; round < 2; round++) begin
    bit compare_on = round == 1;
    if (compare_on) begin
      full_rate_axi();
      load_reference(RstLen, 0, 0, 0, 0, 0, 16);
      random_axi();
    end
    allow_late = 1'b1;
    start_run(RstLen, 2, rate, !compare_on, compare_on, 64, SliceQpsk);
    wait_played(round == 0 ? 300 : 700);
    $display("reset of kind %0d in cycle %0d", kind, cycle);
    case (kind)
      0: begin
        // rst_n
        rst_n = 1'b0;
        repeat (5) step();
        rst_n = 1'b1;
        ended = cycle;
        access_after_reset(ended);
        read_all_regs();
        engine_setup(BNQ_RATE_4, CprDefault, 16'h1C00);
      end
      1: begin
        // datapath reset
        apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
        aborted_run();
        repeat (5) step();
        apb_idle_max = 0;
        apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);
        apb_idle_max = 3;
        ended = apb_cycle;
        access_after_reset(ended);
      end
      2: begin
        // CTRL.ENABLE cleared
        apb_write(BNQ_REG_CTRL, 0);
        aborted_run();
        repeat (5) step();
        apb_idle_max = 0;
        apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);
        apb_idle_max = 3;
        ended = apb_cycle;
        access_after_reset(ended);
      end
      default: begin
        // RUN cleared, in another phase of the beat schedule each round
        full_rate_axi();
        repeat ($urandom_range(0, 3)) step();
        reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b0, 1'b1, 1'b0, 2));
        $display("abort write with W in cycle %0d, %0d cycles after a due beat", last_w_cycle,
                 (last_w_cycle - bnq_tc_first_beat(model)) % rate_gap(rate));
        aborted_run();
        ended = cycle;
        access_after_reset(ended);
      end
    endcase

    repeat (300) step();
    read_all_regs();
    if (!compare_on) read_words(MemCapt, 0, 40);
    else read_words(MemPlay, 0, 40);
  end

  // a whole run afterwards, which ends the engine's stream and so lets the
  // last beats of an aborted run leave, late
  repeat (400) step();
  load_reference(RstLen, 0, 0, 0, 0, 0, 16);
  if ($test$plusargs("TIMED_RESTART")) start_run_timed(RstLen, 1, rate, 1'b0, 1'b1, 64, SliceQpsk);
  else start_run(RstLen, 1, rate, 1'b0, 1'b1, 64, SliceQpsk);
  wait_run(20000);
  read_all_regs();
  finish_test(RstLen);
endtask

// REGISTERS, STARTS AND REFUSALS
task automatic expect_refused(input string what);
  int value = bnq_tc_reg(model, BNQ_TC_REG_STATUS);
  if (!value[BNQ_TC_STATUS_REFUSED] || value[BNQ_TC_STATUS_RUNNING])
    fail($sformatf("%s: the model did not refuse the start", what));
  read_all_regs();
endtask

task automatic test_regs();
  /*verilator no_inline_task*/
  int value;
  read_all_regs();

  // every register with random values and strobes
  for (int i = 0; i < 40; i++) begin
    int offset = 8 * $urandom_range(0, 4);
    bit [7:0] strb = $urandom;
    if (offset == 0) strb[0] = 1'b0;  // RUN stays unwritten here
    reg_write_strb(offset, {$urandom, $urandom}, strb);
    reg_read(offset, value);
  end

  // refusals
  full_rate_axi();
  load_capture(64, 20.0, -1, 0.0, 0.0);
  random_axi();
  reg_write(BNQ_TC_REG_SKIP, 0);
  reg_write(BNQ_TC_REG_SLICE, SliceQpsk);
  reg_write(BNQ_TC_REG_LEN, 64);
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, 1'b1, 1'b0, 1));
  expect_refused("s_axis_tready low");
  engine_setup(BNQ_RATE_4, CprDefault, 16'h1C00);
  reg_write(BNQ_TC_REG_LEN, 15);
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, 1'b1, 1'b0, 1));
  expect_refused("TC_LEN 15");
  reg_write(BNQ_TC_REG_LEN, 2049);
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, 1'b1, 1'b0, 1));
  expect_refused("TC_LEN 2049");
  reg_write(BNQ_TC_REG_LEN, 64);
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, 1'b1, 1'b0, 0));
  expect_refused("LOOPS 0");
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, 1'b1, 1'b1, 1));
  expect_refused("CAPTURE and COMPARE");

  // compare with a slicing unit or format out of range
  reg_write(BNQ_TC_REG_SLICE, 0);
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, 1'b0, 1'b1, 3));
  expect_refused("TC_SLICE.SHIFT 0");
  expect_model(BNQ_TC_REG_CTRL, ctrl_value(1'b0, 1'b0, 1'b1, 3), "fields of a refused start");
  reg_write(BNQ_TC_REG_SLICE, 9);
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, 1'b0, 1'b1, 1));
  expect_refused("TC_SLICE.SHIFT 9");
  reg_write(BNQ_TC_REG_SLICE, (3 << BNQ_TC_SLICE_FMT) | 4);
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, 1'b0, 1'b1, 1));
  expect_refused("TC_SLICE.FMT 3");
  reg_write(BNQ_TC_REG_SLICE, SliceQpsk);

  // a start while a slow read of the playback memory is in flight waits for its last beat
  rready_pct = 5;
  queue_read(3, PlayBase, 255, 3, BNQ_AXI_INCR);
  repeat (10) step();

  // the start sees the TC_LEN of its own 64-bit write; twenty passes keep the
  // run going past the register reads queued behind the slow read, so that
  // its end can still be timed
  reg_write(BNQ_TC_REG_LEN, 2049);
  reg_write_strb(BNQ_TC_REG_CTRL, {32'd64, 32'(ctrl_value(1'b1, 1'b1, 1'b0, 20))}, 8'hFF);
  value = bnq_tc_reg(model, BNQ_TC_REG_STATUS);
  if (!value[BNQ_TC_STATUS_RUNNING]) fail("the model refused the start");

  // RUN clear without byte 0 neither aborts nor changes the run
  reg_write_strb(BNQ_TC_REG_CTRL, {32'd64, 32'(ctrl_value(1'b0, 1'b0, 1'b1, 5))}, 8'hFE);
  value = bnq_tc_reg(model, BNQ_TC_REG_STATUS);
  if (!value[BNQ_TC_STATUS_RUNNING]) fail("the model aborted on a write without byte 0");

  // writes during the run keep the values; a write with RUN set changes nothing
  reg_write(BNQ_TC_REG_LEN, 99);
  reg_write(BNQ_TC_REG_SKIP, 12);
  reg_write(BNQ_TC_REG_SLICE, 3);
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, 1'b0, 1'b1, 7));
  read_all_regs();
  axi_wait_idle();
  random_axi();
  wait_run(40000);
  read_all_regs();
  read_words(MemCapt, 0, 128);

  // a refused start after a finished run keeps DONE
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, 1'b1, 1'b0, 0));
  expect_refused("LOOPS 0 after a run");
  finish_test(128);
endtask

// Every writable register at its exact cycle, each half of the word on its
// own and both at once, then a refused and an accepted start timed by
// REFUSED and RUNNING.
task automatic test_regs_timed();
  /*verilator no_inline_task*/
  longint w_cycle;
  read_all_regs();
  timed_write(BNQ_TC_REG_CTRL, BNQ_TC_REG_CTRL, 64'(ctrl_value(1'b0, 1'b1, 1'b0, 9)), 8'h0F, w_cycle);
  timed_write(BNQ_TC_REG_LEN, BNQ_TC_REG_LEN, {32'd777, 32'd0}, 8'hF0, w_cycle);
  timed_write(BNQ_TC_REG_SKIP, BNQ_TC_REG_SKIP, 64'd300, 8'h03, w_cycle);
  timed_write(BNQ_TC_REG_SLICE, BNQ_TC_REG_SLICE, 64'h25, 8'h01, w_cycle);
  timed_write(BNQ_TC_REG_LEN, BNQ_TC_REG_CTRL, {32'd1500, 32'(ctrl_value(1'b0, 1'b0, 1'b1, 3))}, 8'hFF, w_cycle);
  timed_write(BNQ_TC_REG_CTRL, BNQ_TC_REG_CTRL, {32'd1501, 32'(ctrl_value(1'b0, 1'b0, 1'b0, 4))}, 8'h3E, w_cycle);

  full_rate_axi();
  load_capture(64, 20.0, -1, 0.0, 0.0);
  random_axi();
  reg_write(BNQ_TC_REG_SKIP, 0);
  reg_write(BNQ_TC_REG_SLICE, SliceQpsk);
  reg_write(BNQ_TC_REG_LEN, 64);
  timed_write(BNQ_TC_REG_STATUS, BNQ_TC_REG_CTRL, 64'(ctrl_value(1'b1, 1'b1, 1'b0, 1)), 8'h0F, w_cycle);
  expect_refused("s_axis_tready low");

  engine_setup(BNQ_RATE_4, CprDefault, 16'h1C00);
  timed_write(BNQ_TC_REG_STATUS, BNQ_TC_REG_CTRL, 64'(ctrl_value(1'b1, 1'b1, 1'b0, 1)), 8'h0F, w_cycle);
  if ((bnq_tc_reg(model, BNQ_TC_REG_STATUS) & 1) == 0) fail("the model refused the timed start");
  wait_run(20000);
  read_all_regs();
  read_words(MemCapt, 0, 64);
  finish_test(64);
endtask

// RANDOM INITIAL STATE
task automatic test_random_start();
  /*verilator no_inline_task*/
  full_rate_axi();
  load_capture(256, 20.0, -1, 0.0, 0.0);
  load_reference(256, 0, 0, 0, 0, 0, 16);
  random_axi();
  read_all_regs();
  engine_setup(BNQ_RATE_2, CprDefault, 16'h1C00);
  start_run(256, 2, BNQ_RATE_2, 1'b1, 1'b0, 0, SliceQpsk);
  wait_run(20000);
  read_all_regs();
  read_words(MemCapt, 0, 512);
  start_run(256, 1, BNQ_RATE_2, 1'b0, 1'b1, 64, SliceQpsk);
  wait_run(20000);
  read_all_regs();
  finish_test(768);
endtask

// PACE FROM THE ENGINE
// ERR.CMT_RANGE, CMT_BUDGET and CMT_BUSY. ERR.LATE is left out, because the
// held outputs of an aborted run are late and the model does not time them.
localparam int CommitErrors = 32'h1C;

// Lands a commit of another mode with beats on the stream ports, one in four
// clocks, which stays above every mode's minimum source rate.
task automatic commit_mode(input int rate, input int outp_shift);
  int value;
  apb_write(BNQ_REG_MODE, rate);
  apb_write(BNQ_REG_OUTP, outp_shift);
  apb_write(BNQ_REG_COMMIT, 1);
  apb_read(BNQ_REG_ERR, CommitErrors, value);
  if ((value & CommitErrors) != 0) fail($sformatf("engine ERR 0x%h after the commit", value));
endtask

task automatic wait_engine_idle();
  int value;
  int polls = 0;
  do begin
    repeat (20) step();
    apb_read(BNQ_REG_STATUS, 0, value);
    polls++;
  end while (value[BNQ_STATUS_BUSY] && polls < 100);
  if (value[BNQ_STATUS_BUSY]) fail("the engine stayed BUSY");
endtask

task automatic expect_mode_rate(input int rate, input string what);
  if (mode_rate !== rate[1:0]) fail($sformatf("%s: mode_rate %0d, the test expects %0d", what, mode_rate, rate));
endtask

localparam int PaceLen = 128;
localparam int PaceLoops = 2;

task automatic test_pace(input int first_rate, input int second_rate);
  /*verilator no_inline_task*/
  int total = PaceLen * PaceLoops;
  full_rate_axi();
  load_capture(PaceLen, 20.0, -1, 0.0, 0.0);
  random_axi();
  engine_setup(first_rate, CprDefault, 16'h1C00);
  expect_mode_rate(first_rate, "after the first commit");
  for (int round = 0; round < 2; round++) begin
    int rate = round == 0 ? first_rate : second_rate;
    if (round == 1) begin
      wait_engine_idle();
      commit_mode(second_rate, 2);
      stream_beats(40, 4);
      repeat (300) step();
      expect_mode_rate(second_rate, "after the landing on the stream ports");
    end
    start_run(PaceLen, PaceLoops, rate, 1'b1, 1'b0, 0, SliceQpsk);
    wait_run(total * rate_gap(rate) + 2000);
    read_all_regs();
    expect_model(BNQ_TC_REG_CAPT, total, "TC_CAPT");
    full_rate_axi();
    read_words(MemCapt, 0, total);
    random_axi();
  end
  finish_test(2 * total + 40);
endtask

// COMMITS DURING A RUN
localparam int CommitLen = 256;

// The model's epoch bit of the engine, read through APB.
task automatic engine_epoch(output int epoch);
  int value;
  apb_read(BNQ_REG_STATUS, 1 << BNQ_STATUS_EPOCH, value);
  epoch = value[BNQ_STATUS_EPOCH];
endtask

// Waits until played beat n of the run has gone by.
task automatic wait_beat(input int n, input int gap);
  longint first;
  do step(); while (bnq_tc_first_beat(model) < 0);
  first = bnq_tc_first_beat(model);
  while (cycle < first + n * gap) step();
endtask

// Two commits that keep the rate land on the first beats of passes 2 and 3.
task automatic test_commit_keep();
  /*verilator no_inline_task*/
  int loops = 3;
  int rate = BNQ_RATE_2;
  int gap = rate_gap(rate);
  int total = CommitLen * loops;
  int epoch_before;
  int epoch_after;
  full_rate_axi();
  load_capture(CommitLen, 20.0, -1, 0.0, 0.0);
  random_axi();
  engine_setup(rate, CprDefault, 16'h1C00);
  wait_engine_idle();
  engine_epoch(epoch_before);
  start_run(CommitLen, loops, rate, 1'b1, 1'b0, 0, SliceQpsk);
  wait_beat(40, gap);
  commit_mode(rate, 1);
  wait_beat(CommitLen + 100, gap);
  engine_epoch(epoch_after);
  if (epoch_after == epoch_before) fail("the first commit did not land in pass 2");
  wait_engine_idle();
  commit_mode(rate, 3);
  wait_run(total * gap + 2000);
  engine_epoch(epoch_after);
  if (epoch_after != epoch_before) fail("the second commit did not land in pass 3");
  expect_mode_rate(rate, "after two commits that keep the rate");
  read_all_regs();
  expect_model(BNQ_TC_REG_CAPT, total, "TC_CAPT");
  full_rate_axi();
  read_words(MemCapt, 0, total);
  finish_test(total);
endtask

// An aborted run leaves the engine's stream open. Beats on the stream ports
// end it with an honoured tlast, so that the outputs held for it leave, late.
// They go on from beat 1 of the capture, which follows the last played beat.
// With +DP_RESET_AFTER_ABORT a datapath reset discards the open stream
// instead, as software does before a measured run.
task automatic close_stream_after_abort();
  repeat (50) step();
  if ($test$plusargs("DP_RESET_AFTER_ABORT")) begin
    repeat (150) step();
    apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
    repeat (5) step();
    apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);
    repeat (300) step();
    return;
  end
  stream_beats(20, 4, 1'b0, 1);
  repeat (400) step();
endtask


// A rate change landed by played beat n shows on mode_rate in the next cycle,
// the cause of the abort. The beats due up to the cause are played, and the
// output beats that leave by it are taken.
function automatic int played_to_landing(input int n, input int gap);
  return (n * gap + 1) / gap + 1;
endfunction

function automatic int taken_to_landing(input int n, input int gap);
  return (n * gap + 1 - BNQ_LATENCY) / gap + 1;
endfunction

// A commit with another rate lands on the first beat of pass 2 and aborts the run.
task automatic test_commit_rate();
  /*verilator no_inline_task*/
  int loops = 3;
  int win = 16;
  int from_rate[2] = '{BNQ_RATE_4, BNQ_RATE_2};
  int to_rate[2] = '{BNQ_RATE_2, BNQ_RATE_4};
  longint done_cycle;
  int value;
  full_rate_axi();
  load_capture(CommitLen, 20.0, -1, 0.0, 0.0);
  random_axi();
  engine_setup(from_rate[0], CprDefault, 16'h1C00);
  for (int round = 0; round < 2; round++) begin
    bit compare_on = round == 1;
    int gap = rate_gap(from_rate[round]);
    int taken = taken_to_landing(CommitLen, gap);
    int played = played_to_landing(CommitLen, gap);
    // the capture of round 0 writes over the reference, and the words it
    // leaves show that no beat after the abort was stored
    full_rate_axi();
    load_reference(CommitLen, 0, 0, 0, 0, 0, win);
    random_axi();
    wait_engine_idle();
    start_run(CommitLen, loops, from_rate[round], !compare_on, compare_on, 4 * win, SliceQpsk);
    wait_beat(40, gap);
    commit_mode(to_rate[round], 2);
    while (bnq_tc_running(model, done_cycle) != 0) step();
    allow_late = 1'b1;
    wait_end(CommitLen * gap, 1'b1, 1'b1);
    expect_mode_rate(to_rate[round], "after the rate change");
    if (bnq_tc_played(model) != played)
      fail($sformatf("the model played %0d beats, the test expects %0d", bnq_tc_played(model), played));
    read_all_regs();
    if (compare_on) expect_errors(0, 0, 4 * (taken - win));
    else expect_model(BNQ_TC_REG_CAPT, taken, "TC_CAPT");
    full_rate_axi();
    if (compare_on) read_words(MemPlay, 0, 40);
    else read_words(MemCapt, 0, taken + 8);
    random_axi();
    close_stream_after_abort();
    allow_late = 1'b0;
  end

  // a whole run in the new mode afterwards
  start_run(CommitLen, 1, to_rate[1], 1'b0, 1'b1, 4 * win, SliceQpsk);
  wait_run(CommitLen * 4 + 2000);
  read_all_regs();
  expect_errors(0, 0, 4 * (CommitLen - win));
  finish_test(CommitLen);
endtask

// A commit pending at the start lands on the first played beat.
task automatic test_commit_pending();
  /*verilator no_inline_task*/
  int len = 64;
  int played;
  int value;
  full_rate_axi();
  load_capture(len, 20.0, -1, 0.0, 0.0);
  random_axi();
  engine_setup(BNQ_RATE_4, CprDefault, 16'h1C00);
  wait_engine_idle();

  // another rate: the run is aborted after its first beat, and no beat is taken
  played = played_to_landing(0, rate_gap(BNQ_RATE_4));
  commit_mode(BNQ_RATE_1, 2);
  start_run(len, 2, BNQ_RATE_4, 1'b1, 1'b0, 0, SliceQpsk);
  do step(); while (bnq_tc_first_beat(model) < 0);
  allow_late = 1'b1;
  wait_end(2000, 1'b1, 1'b1);
  expect_mode_rate(BNQ_RATE_1, "after the pending commit landed");
  if (bnq_tc_played(model) != played)
    fail($sformatf("the model played %0d beats, the test expects %0d", bnq_tc_played(model), played));
  read_all_regs();
  expect_model(BNQ_TC_REG_CAPT, 0, "TC_CAPT");
  close_stream_after_abort();
  allow_late = 1'b0;

  // the same rate: the run goes on with the new settings from its first beat
  wait_engine_idle();
  commit_mode(BNQ_RATE_1, 1);
  start_run(len, 2, BNQ_RATE_1, 1'b1, 1'b0, 0, SliceQpsk);
  wait_run(2 * len * 4 + 2000);
  expect_mode_rate(BNQ_RATE_1, "after the pending commit that keeps the rate");
  read_all_regs();
  expect_model(BNQ_TC_REG_CAPT, 2 * len, "TC_CAPT");
  full_rate_axi();
  read_words(MemCapt, 0, 2 * len);
  finish_test(2 * len);
endtask

// AXI: A MASTER THAT HOLDS WRITE DATA UNTIL THE READ OF THE SAME WORD RETURNS
task automatic queue_aw(input int id, input int addr, input int len, input int size, input int burst);
  aw_id.push_back(id);
  aw_addr.push_back(addr);
  aw_len.push_back(len);
  aw_size.push_back(size);
  aw_burst.push_back(burst);
  aw_issued++;
endtask

task automatic queue_w(input int addr, input int len, input int size, input int burst,
                       input bit [7:0] extra_strb);
  for (int k = 0; k <= len; k++) begin
    int a = bnq_tc_beat_addr(addr, len, size, burst, k);
    w_data.push_back({$urandom, $urandom});
    w_strb.push_back(beat_lanes(a, size) | extra_strb);
    w_last.push_back(k == len);
  end
endtask

localparam int HoldTimeout = 2000;

task automatic test_axi_hold_w();
  /*verilator no_inline_task*/
  bit [255:0] words[$];
  for (int i = 0; i < 128; i++) words.push_back({8{$urandom}});
  full_rate_axi();
  load_words(MemPlay, 0, words);
  load_words(MemCapt, 0, words);
  for (int round = 0; round < 2; round++) begin
    if (round == 1) random_axi();
    for (int i = 0; i < 48; i++) begin
      int kind = i % 4;
      int base = i % 2 ? CaptBase : PlayBase;
      int word = 32 * $urandom_range(0, 63);
      int size = $urandom_range(0, 3);
      int len = kind == 3 ? $urandom_range(1, 7) : 0;
      int waddr = base + word + 8 * $urandom_range(0, 3);
      int raddr;
      longint r_before = r_last_seen;
      longint b_before = b_seen;
      longint start;
      waddr = waddr + ($urandom_range(0, 7) & ~((1 << size) - 1));
      case (kind)
        0: raddr = waddr;  // the same 64-bit lane
        1: raddr = (waddr & ~31) + ((waddr + 8) & 24);  // another lane of the same memory word
        2: begin  // a register
          waddr = RegBase + BNQ_TC_REG_SKIP;
          raddr = waddr;
          size = 2;
          len = 0;
        end
        default: raddr = waddr & ~7;  // a burst over the written lanes
      endcase
      queue_aw(i % 15, waddr, len, size, BNQ_AXI_INCR);
      repeat ($urandom_range(0, 3)) step();
      queue_read(i % 15, raddr & ~7, len, 3, BNQ_AXI_INCR);
      start = cycle;
      while (r_last_seen == r_before) begin
        step();
        if (cycle - start > HoldTimeout) begin
          fail($sformatf("deadlock: the read of 0x%h never answered while the write to 0x%h waits for its data",
                         raddr, waddr));
          finish_test(0);
        end
      end
      queue_w(waddr, len, size, BNQ_AXI_INCR, 8'h00);
      start = cycle;
      while (b_seen == b_before) begin
        step();
        if (cycle - start > HoldTimeout) begin
          fail($sformatf("the write to 0x%h never answered", waddr));
          finish_test(0);
        end
      end
    end
  end
  axi_wait_idle();
  full_rate_axi();
  read_words(MemPlay, 0, 128);
  read_words(MemCapt, 0, 128);
  read_all_regs();
  finish_test(0);
endtask

// AXI: WRAP BURSTS WITH UNALIGNED START ADDRESSES
// The reads of a round follow its writes once these are answered, because
// the order of a read and a write of one word that overlap in time is open.
task automatic test_axi_wrap();
  /*verilator no_inline_task*/
  int count = 0;
  int rd_addr[$];
  int rd_len[$];
  int rd_size[$];
  init_memories();
  for (int round = 0; round < 2; round++) begin
    if (round == 0) full_rate_axi();
    else random_axi();
    for (int size = 0; size < 4; size++)
    for (int l = 0; l < 4; l++) begin
      int len = (2 << l) - 1;
      int span = (len + 1) << size;
      for (int i = 0; i < 3; i++) begin
        int mem = $urandom_range(0, 1);
        int base = mem == MemPlay ? PlayBase : CaptBase;
        int lower = $urandom_range(0, AxiSpan / span - 1) * span;
        int offset = $urandom_range(0, span - 1);

        // unaligned to the size where the size allows it
        if (size > 0 && (offset & ((1 << size) - 1)) == 0) offset = offset | 1;
        if (offset >= span) offset = span - 1;
        queue_write($urandom_range(0, 14), base + lower + offset, len, size, BNQ_AXI_WRAP, 1'b0);
        rd_addr.push_back(base + lower + (offset ^ 1));
        rd_len.push_back(len);
        rd_size.push_back(size);
        count++;
      end
    end
    axi_wait_idle();
    while (rd_addr.size() > 0)
      queue_read($urandom_range(0, 14), rd_addr.pop_front(), rd_len.pop_front(), rd_size.pop_front(),
                 BNQ_AXI_WRAP);
    axi_wait_idle();
  end
  $display("%0d unaligned WRAP writes and reads", count);
  if (b_resp_count[2] + b_resp_count[3] + r_resp_count[2] + r_resp_count[3] != 0)
    fail("an error response to a legal WRAP burst");
  full_rate_axi();
  read_words(MemPlay, 0, AxiSpan / 32);
  read_words(MemCapt, 0, AxiSpan / 32);
  finish_test(0);
endtask

// AXI: STROBES OUTSIDE A NARROW BEAT'S LANES
task automatic test_axi_strobes();
  /*verilator no_inline_task*/
  int value;
  init_memories();
  for (int i = 0; i < 80; i++) begin
    int size = $urandom_range(0, 2);
    int burst = $urandom_range(0, 2);
    int len = burst == BNQ_AXI_WRAP ? (2 << $urandom_range(0, 3)) - 1 : $urandom_range(0, 15);
    int mem = $urandom_range(0, 1);
    int addr = $urandom_range(0, AxiSpan / 2);
    if (burst == BNQ_AXI_WRAP) addr = addr & ~((1 << size) - 1);
    if ((addr & 4095) + 64 > 4096) addr = addr - 64;
    queue_aw($urandom_range(0, 14), (mem == MemPlay ? PlayBase : CaptBase) + addr, len, size, burst);
    queue_w((mem == MemPlay ? PlayBase : CaptBase) + addr, len, size, burst, $urandom_range(1, 255));
  end
  axi_wait_idle();

  // registers: a narrow write carries RUN and junk on every lane
  full_rate_axi();
  reg_write(BNQ_TC_REG_LEN, 64);
  reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b0, 1'b1, 1'b0, 2));
  queue_aw(3, RegBase + BNQ_TC_REG_LEN, 0, 2, BNQ_AXI_INCR);
  w_data.push_back({32'd100, 32'(ctrl_value(1'b1, 1'b1, 1'b0, 7))});
  w_strb.push_back(8'hFF);
  w_last.push_back(1'b1);
  queue_aw(3, RegBase + BNQ_TC_REG_CTRL + 2, 0, 1, BNQ_AXI_INCR);
  w_data.push_back({32'd200, 32'(ctrl_value(1'b1, 1'b1, 1'b0, 9))});
  w_strb.push_back(8'hFF);
  w_last.push_back(1'b1);
  queue_aw(3, RegBase + BNQ_TC_REG_SLICE, 0, 0, BNQ_AXI_INCR);
  w_data.push_back({32'hFFFF_FFFF, 32'h0000_0035});
  w_strb.push_back(8'hFF);
  w_last.push_back(1'b1);
  axi_wait_idle();
  value = bnq_tc_reg(model, BNQ_TC_REG_STATUS);
  if (value[BNQ_TC_STATUS_RUNNING]) fail("the model started a run from a strobe outside the beat");
  expect_model(BNQ_TC_REG_LEN, 100, "TC_LEN");
  expect_model(BNQ_TC_REG_CTRL, ctrl_value(1'b0, 1'b1, 1'b0, 2), "TC_CTRL");
  expect_model(BNQ_TC_REG_SLICE, 32'h35, "TC_SLICE");
  read_all_regs();
  read_words(MemPlay, 0, AxiSpan / 32);
  read_words(MemCapt, 0, AxiSpan / 32);
  finish_test(0);
endtask

// AXI: REGISTER BURSTS THAT RUN PAST THE LAST REGISTER
// Every beat is decoded on its own: the register beats take effect with OKAY,
// the beats past TC_SLICE get DECERR, change nothing and read 0, and bresp is
// DECERR. The test keeps its own copy of the registers from their field
// masks, and no run starts, so the read-only registers stay at their reset 0.
int reg_shadow[BNQ_TC_REG_END/4];

function automatic int reg_field_mask(input int offset);
  case (offset)
    BNQ_TC_REG_CTRL: return 32'hFF06;  // RUN reads RUNNING
    BNQ_TC_REG_LEN: return 32'h0FFF;
    BNQ_TC_REG_SKIP: return 32'hFFFF;
    BNQ_TC_REG_SLICE: return 32'h003F;
    default: return 0;
  endcase
endfunction

function automatic bit reg_mapped(input int addr);
  return addr >= RegBase && addr < RegBase + BNQ_TC_REG_END;
endfunction

function automatic bit [63:0] shadow_lane(input int addr);
  int offset = (addr & ~7) - RegBase;
  bit [63:0] lane = '0;
  lane[31:0] = reg_shadow[offset/4];
  if (offset + 4 < BNQ_TC_REG_END) lane[63:32] = reg_shadow[offset/4+1];
  return lane;
endfunction

task automatic shadow_write(input int addr, input int size, input bit [63:0] data);
  bit [7:0] lanes = beat_lanes(addr, size);
  for (int half = 0; half < 2; half++) begin
    int offset = (addr & ~7) - RegBase + 4 * half;
    int keep = 0;
    for (int j = 0; j < 4; j++) if (!lanes[4*half+j]) keep |= 32'hFF << (8 * j);
    if (offset < BNQ_TC_REG_END)
      reg_shadow[offset/4] = ((reg_shadow[offset/4] & keep) | (data[32*half+:32] & ~keep)) &
                             reg_field_mask(offset);
  end
endtask

task automatic check_regs(input string what);
  int value;
  for (int offset = 0; offset < BNQ_TC_REG_END; offset += 4) begin
    expect_model(offset, reg_shadow[offset/4], $sformatf("%s, register 0x%h", what, offset));
    reg_read(offset, value);
    if (value != reg_shadow[offset/4])
      fail($sformatf("%s: register 0x%h reads 0x%h, the test expects 0x%h", what, offset, value,
                     reg_shadow[offset/4]));
  end
endtask

function automatic string burst_name(input int addr, input int len, input int size, input int burst);
  return $sformatf("%s of %0d %0d-bit beats at 0x%h", burst == BNQ_AXI_WRAP ? "WRAP" : "INCR", len + 1,
                   8 << size, addr);
endfunction

// Counts the register beats, which must be more than none and fewer than all.
function automatic int partial_beats(input int addr, input int len, input int size, input int burst);
  int count = 0;
  for (int k = 0; k <= len; k++) count += reg_mapped(bnq_tc_beat_addr(addr, len, size, burst, k));
  return count;
endfunction

task automatic partial_write(input int addr, input int len, input int size, input int burst);
  bit [63:0] data[$];
  int prev_b = blocking_b;
  longint start = cycle;
  int bresp;
  string what = {"write ", burst_name(addr, len, size, burst)};
  for (int k = 0; k <= len; k++) begin
    int a = bnq_tc_beat_addr(addr, len, size, burst, k);
    bit [63:0] d = {$urandom, $urandom};
    if ((a & ~7) == RegBase) d[BNQ_TC_CTRL_RUN] = 1'b0;  // no start
    data.push_back(d);
    if (reg_mapped(a)) shadow_write(a, size, d);
  end
  queue_write_data(BlockingId, addr, len, size, burst, data);
  while (blocking_b == prev_b) begin
    step();
    if (cycle - start > AxiTimeout) begin
      fail($sformatf("%s never answered", what));
      finish_test(0);
    end
  end
  bresp = blocking_bresp.pop_front();
  if (bresp != BNQ_AXI_DECERR) fail($sformatf("%s: bresp %0d, expected DECERR", what, bresp));
  check_regs(what);
endtask

task automatic partial_read(input int addr, input int len, input int size, input int burst);
  longint start = cycle;
  string what = {"read ", burst_name(addr, len, size, burst)};
  blocking_rdata.delete();
  blocking_rresp.delete();
  queue_read(BlockingId, addr, len, size, burst);
  while (blocking_rdata.size() <= len) begin
    step();
    if (cycle - start > AxiTimeout) begin
      fail($sformatf("%s never finished", what));
      finish_test(0);
    end
  end
  for (int k = 0; k <= len; k++) begin
    int a = bnq_tc_beat_addr(addr, len, size, burst, k);
    bit [63:0] data = blocking_rdata.pop_front();
    int resp = blocking_rresp.pop_front();
    int want_resp = reg_mapped(a) ? BNQ_AXI_OKAY : BNQ_AXI_DECERR;
    bit [63:0] want = reg_mapped(a) ? shadow_lane(a) : '0;
    if (resp != want_resp || data != want)
      fail($sformatf("%s: beat %0d at 0x%h has rresp %0d and data 0x%h, expected %0d and 0x%h", what, k, a,
                     resp, data, want_resp, want));
  end
  blocking_rsample.delete();
endtask

task automatic test_axi_partial();
  /*verilator no_inline_task*/
  int addrs[6] = '{RegBase + BNQ_TC_REG_SLICE, RegBase + BNQ_TC_REG_SLICE, RegBase + BNQ_TC_REG_LEN,
                   RegBase + BNQ_TC_REG_SKIP, RegBase + BNQ_TC_REG_COUNT, RegBase + BNQ_TC_REG_CAPT};
  int lens[6] = '{3, 7, 11, 5, 7, 15};
  int sizes[6] = '{2, 3, 2, 3, 3, 2};
  int bursts[6] = '{BNQ_AXI_INCR, BNQ_AXI_INCR, BNQ_AXI_INCR, BNQ_AXI_INCR, BNQ_AXI_WRAP, BNQ_AXI_WRAP};
  check_regs("after reset");
  for (int i = 0; i < 6; i++) begin
    int count = partial_beats(addrs[i], lens[i], sizes[i], bursts[i]);
    if (count == 0 || count > lens[i])
      fail($sformatf("%s has %0d register beats, the test needs a burst that is partly mapped",
                     burst_name(addrs[i], lens[i], sizes[i], bursts[i]), count));
  end

  // once at full rate and once with random gaps
  for (int round = 0; round < 2; round++) begin
    if (round == 0) full_rate_axi();
    else random_axi();
    for (int i = 0; i < 6; i++) begin
      partial_write(addrs[i], lens[i], sizes[i], bursts[i]);
      partial_read(addrs[i], lens[i], sizes[i], bursts[i]);
    end
  end
  axi_wait_idle();
  $display("responses: B %0d/%0d/%0d/%0d R %0d/%0d/%0d/%0d", b_resp_count[0], b_resp_count[1],
           b_resp_count[2], b_resp_count[3], r_resp_count[0], r_resp_count[1], r_resp_count[2],
           r_resp_count[3]);
  finish_test(0);
endtask

// AXI: BURSTS WHOSE FIRST ADDRESS IS UNMAPPED
// A burst with one of the SLVERR cases gets DECERR on every beat instead and
// changes nothing. A legal WRAP burst that starts past TC_SLICE is decoded
// beat by beat like any other, so the beats that wrap into the registers take
// effect with OKAY. The data never sets RUN, so no run starts even where a
// beat wrongly reaches TC_CTRL.
task automatic decerr_write(input int addr, input int len, input int size, input int burst);
  bit [63:0] data[$];
  int prev_b = blocking_b;
  longint start = cycle;
  int bresp;
  string what = $sformatf("write of %0d beats of size %0d, burst %0d at 0x%h", len + 1, size, burst, addr);
  for (int k = 0; k <= len; k++) data.push_back({$urandom, $urandom} & ~64'(1 << BNQ_TC_CTRL_RUN));
  queue_write_data(BlockingId, addr, len, size, burst, data);
  while (blocking_b == prev_b) begin
    step();
    if (cycle - start > AxiTimeout) begin
      fail($sformatf("%s never answered", what));
      finish_test(0);
    end
  end
  bresp = blocking_bresp.pop_front();
  if (bresp != BNQ_AXI_DECERR) fail($sformatf("%s: bresp %0d, expected DECERR", what, bresp));
  check_regs(what);
endtask

task automatic decerr_read(input int addr, input int len, input int size, input int burst);
  longint start = cycle;
  string what = $sformatf("read of %0d beats of size %0d, burst %0d at 0x%h", len + 1, size, burst, addr);
  blocking_rdata.delete();
  blocking_rresp.delete();
  queue_read(BlockingId, addr, len, size, burst);
  while (blocking_rdata.size() <= len) begin
    step();
    if (cycle - start > AxiTimeout) begin
      fail($sformatf("%s never finished", what));
      finish_test(0);
    end
  end
  for (int k = 0; k <= len; k++) begin
    bit [63:0] data = blocking_rdata.pop_front();
    int resp = blocking_rresp.pop_front();
    if (resp != BNQ_AXI_DECERR || data != 0)
      fail($sformatf("%s: beat %0d has rresp %0d and data 0x%h, expected DECERR and 0", what, k, resp, data));
  end
  blocking_rsample.delete();
endtask

task automatic test_axi_decerr();
  /*verilator no_inline_task*/
  int bad_addrs[7] = '{20'h30000, 20'h20028, 20'h30000, 20'h20040, 20'h30FF8, 20'h2FFF8, 20'h20028};
  int bad_lens[7] = '{2, 4, 3, 1, 3, 1, 7};
  int bad_sizes[7] = '{3, 3, 4, 5, 3, 3, 3};
  int bad_bursts[7] = '{BNQ_AXI_WRAP, BNQ_AXI_WRAP, BNQ_AXI_INCR, BNQ_AXI_INCR, BNQ_AXI_INCR, BNQ_AXI_INCR, 3};
  int wrap_addrs[5] = '{20'h20028, 20'h2003C, 20'h20024, 20'h20030, 20'h20070};
  int wrap_lens[5] = '{7, 15, 3, 7, 15};
  int wrap_sizes[5] = '{3, 2, 2, 2, 3};
  init_memories();
  check_regs("after reset");
  for (int i = 0; i < 5; i++) begin
    int count = partial_beats(wrap_addrs[i], wrap_lens[i], wrap_sizes[i], BNQ_AXI_WRAP);
    if (reg_mapped(wrap_addrs[i]) || count == 0)
      fail($sformatf("%s has %0d register beats, the test needs a burst from an unmapped address into them",
                     burst_name(wrap_addrs[i], wrap_lens[i], wrap_sizes[i], BNQ_AXI_WRAP), count));
  end

  // once at full rate and once with random gaps
  for (int round = 0; round < 2; round++) begin
    if (round == 0) full_rate_axi();
    else random_axi();

    // SLVERR cases from an unmapped address
    for (int i = 0; i < 7; i++) begin
      decerr_write(bad_addrs[i], bad_lens[i], bad_sizes[i], bad_bursts[i]);
      decerr_read(bad_addrs[i], bad_lens[i], bad_sizes[i], bad_bursts[i]);
    end

    // legal WRAP bursts from past TC_SLICE into the registers
    for (int i = 0; i < 5; i++) begin
      partial_write(wrap_addrs[i], wrap_lens[i], wrap_sizes[i], BNQ_AXI_WRAP);
      partial_read(wrap_addrs[i], wrap_lens[i], wrap_sizes[i], BNQ_AXI_WRAP);
    end
  end
  axi_wait_idle();

  // no beat reached a memory
  full_rate_axi();
  read_words(MemPlay, 0, AxiSpan / 32);
  read_words(MemCapt, 0, AxiSpan / 32);
  $display("responses: B %0d/%0d/%0d/%0d R %0d/%0d/%0d/%0d", b_resp_count[0], b_resp_count[1],
           b_resp_count[2], b_resp_count[3], r_resp_count[0], r_resp_count[1], r_resp_count[2],
           r_resp_count[3]);
  finish_test(0);
endtask

// RST_N BETWEEN CLOCK EDGES AT THE KEPT MEMORIES
// Each case takes rst_n low at a point between two rising edges while a memory is written or read,
// and then reads both memories back over AXI. A word that was being written must hold its old or
// its complete new value, and every other word its old value.
localparam realtime KeepFallDelay[4] = '{0.3, 0.9, 1.5, 1.95};
localparam int KeepPlayWords = 384;
localparam int KeepCaptWords = 1280;

// Words back over AXI, four full beats each; the model has been told not to check them.
task automatic read_back(input int mem, input int first, input int count, output bit [255:0] words[$]);
  int w = 0;
  words.delete();
  blocking_rdata.delete();
  blocking_rresp.delete();
  blocking_rsample.delete();
  full_rate_axi();
  while (w < count) begin
    int addr = (mem == MemPlay ? PlayBase : CaptBase) + 32 * (first + w);
    int room = (4096 - (addr & 4095)) / 32;
    int n = count - w;
    if (n > 64) n = 64;
    if (n > room) n = room;
    queue_read(BlockingId, addr, 4 * n - 1, 3, BNQ_AXI_INCR);
    w += n;
  end
  axi_wait_idle();
  if (blocking_rdata.size() != 4 * count) begin
    fail($sformatf("read back %0d beats of %0d", blocking_rdata.size(), 4 * count));
    finish_test(0);
  end
  for (int i = 0; i < count; i++) begin
    bit [255:0] word;
    for (int j = 0; j < 4; j++) begin
      word[64*j+:64] = blocking_rdata.pop_front();
      if (blocking_rresp.pop_front() != BNQ_AXI_OKAY) fail($sformatf("read back of word %0d not OKAY", first + i));
    end
    words.push_back(word);
  end
  blocking_rsample.delete();
endtask

task automatic keep_pulse(input realtime fall_delay);
  #(fall_delay - 0.1);
  rst_n = 1'b0;
  repeat (4) step();
  rst_n = 1'b1;
  repeat (4) step();
endtask

// Compares a memory read back with the words it held before and the words being written.
task automatic keep_check(input string what, input bit [255:0] got[$], inout bit [255:0] old_words[$],
                          input bit [255:0] new_words[$], input int new_first, input int must_first,
                          output int written);
  written = 0;
  for (int w = 0; w < got.size(); w++) begin
    int k = w - new_first;
    bit in_new = k >= 0 && k < new_words.size();
    if (in_new && got[w] == new_words[k]) begin
      written++;
    end else if (got[w] != old_words[w]) begin
      fail($sformatf("%s word %0d after rst_n: %h, expected the old %h%s", what, w, got[w], old_words[w],
                     in_new ? $sformatf(" or the new %h", new_words[k]) : ""));
    end else if (in_new && k < must_first) begin
      fail($sformatf("%s word %0d was written well before rst_n and holds its old value", what, w));
    end
    old_words[w] = got[w];
  end
endtask

// AXI write bursts into the playback memory, driven here so that the beats taken are known.
task automatic test_keep_axi_write();
  /*verilator no_inline_task*/
  bit [255:0] old_words[$];
  bit [255:0] got[$];
  full_rate_axi();
  for (int w = 0; w < KeepPlayWords; w++) old_words.push_back({8{$urandom}});
  load_words(MemPlay, 0, old_words);

  foreach (KeepFallDelay[index]) begin
    bit [255:0] new_words[$];
    int first = 128 * $urandom_range(0, KeepPlayWords / 128 - 1) + $urandom_range(0, 64);
    int cut = $urandom_range(24, 200);
    int beat = 0;
    int written;
    for (int w = 0; w < 64; w++) new_words.push_back({8{$urandom}});

    // BURST CUT BY RST_N
    s_axi_awid = 4'd3;
    s_axi_awaddr = 20'(PlayBase + 32 * first);
    s_axi_awlen = 8'd255;
    s_axi_awsize = 3'd3;
    s_axi_awburst = 2'(BNQ_AXI_INCR);
    s_axi_awvalid = 1'b1;
    do @(negedge clk); while (!(rst_n === 1'b1 && s_axi_awready === 1'b1));
    step();
    s_axi_awvalid = 1'b0;
    while (beat < cut) begin
      s_axi_wdata = new_words[beat/4][64*(beat%4)+:64];
      s_axi_wstrb = 8'hFF;
      s_axi_wlast = 1'b0;
      s_axi_wvalid = 1'b1;
      @(negedge clk);
      if (s_axi_wready === 1'b1) beat++;
      step();
    end
    s_axi_wdata = new_words[beat/4][64*(beat%4)+:64];
    keep_pulse(KeepFallDelay[index]);
    s_axi_wvalid = 1'b0;

    // CONTENTS AFTER THE RESET
    bnq_tc_forget(model, MemPlay);
    read_back(MemPlay, 0, KeepPlayWords, got);
    keep_check("playback", got, old_words, new_words, first, cut / 4 - 2, written);
    $display("case %0d: rst_n %.2f ns after the edge, %0d beats taken, %0d of 64 words written", index,
             KeepFallDelay[index], cut, written);
  end
  finish_test(0);
endtask

// A capture or a compare run cut by rst_n. Capture word k is the run's output beat k, recorded
// here from the output port.
task automatic test_keep_run(input bit compare_on);
  /*verilator no_inline_task*/
  bit [255:0] play_words[$];
  bit [255:0] capt_words[$];
  bit [255:0] got[$];
  bit [255:0] fill[$];
  bit [255:0] none[$];
  late_slack = 20000;
  reset_run_setup(BNQ_RATE_4);
  for (int w = RstLen; w < KeepCaptWords; w++) fill.push_back({8{$urandom}});
  full_rate_axi();
  load_words(MemCapt, RstLen, fill);
  read_back(MemPlay, 0, RstLen, play_words);
  read_back(MemCapt, 0, KeepCaptWords, capt_words);
  random_axi();

  foreach (KeepFallDelay[index]) begin
    bit [255:0] taken[$];
    bit recording = 1'b1;
    int written;
    allow_late = 1'b1;
    start_run(RstLen, 2, BNQ_RATE_4, !compare_on, compare_on, 64, SliceQpsk);
    fork
      begin
        longint first;
        while (recording) begin
          @(negedge clk);
          #0.02;
          first = bnq_tc_first_beat(model);
          if (recording && rst_n === 1'b1 && m_axis_tvalid === 1'b1 && first >= 0 && cycle >= first + BNQ_LATENCY)
            taken.push_back(256'({m_axis_tlast, m_axis_tuser, m_axis_tdata}));
        end
      end
    join_none
    wait_played(300 + $urandom_range(0, 400));
    keep_pulse(KeepFallDelay[index]);
    recording = 1'b0;
    $display("case %0d: rst_n %.2f ns after the edge, %0d output beats taken", index, KeepFallDelay[index],
             taken.size());

    // CONTENTS AFTER THE RESET
    bnq_tc_forget(model, MemPlay);
    bnq_tc_forget(model, MemCapt);
    read_back(MemPlay, 0, RstLen, got);
    keep_check("playback", got, play_words, none, 0, 0, written);
    read_back(MemCapt, 0, KeepCaptWords, got);
    if (compare_on) keep_check("capture", got, capt_words, none, 0, 0, written);
    else keep_check("capture", got, capt_words, taken, 0, taken.size() - 3, written);
    if (!compare_on) $display("case %0d: %0d capture words written", index, written);
    engine_setup(BNQ_RATE_4, CprDefault, 16'h1C00);
  end
  finish_test(0);
endtask

// A one-byte write to word 0 of the playback memory, cut by rst_n in the cycles after its W
// handshake. A word whose write response was taken before the fall must hold the new byte.
localparam int KeepPartialCycles = 10;
localparam int KeepPartialLane = 5;

task automatic test_keep_axi_partial();
  /*verilator no_inline_task*/
  int answered = 0;
  int written = 0;
  full_rate_axi();

  for (int after = 0; after <= KeepPartialCycles; after++) begin
    foreach (KeepFallDelay[index]) begin
      bit [255:0] old_word = {8{$urandom}};
      bit [255:0] new_word = old_word;
      bit [255:0] old_words[$];
      bit [255:0] got[$];
      bit [7:0] value = 8'($urandom);
      bit aw_done = 1'b0;
      bit w_done = 1'b0;
      bit b_done = 1'b0;
      if (value == old_word[8*KeepPartialLane+:8]) value = ~value;
      new_word[8*KeepPartialLane+:8] = value;
      old_words.push_back(old_word);
      load_words(MemPlay, 0, old_words);

      // WRITE OF ONE BYTE
      s_axi_awid = 4'd6;
      s_axi_awaddr = 20'(PlayBase + KeepPartialLane);
      s_axi_awlen = 8'd0;
      s_axi_awsize = 3'd0;
      s_axi_awburst = 2'(BNQ_AXI_INCR);
      s_axi_awvalid = 1'b1;
      s_axi_wdata = {$urandom, $urandom};
      s_axi_wdata[8*KeepPartialLane+:8] = value;
      s_axi_wstrb = 8'h1 << KeepPartialLane;
      s_axi_wlast = 1'b1;
      s_axi_wvalid = 1'b1;
      while (!w_done) begin
        @(negedge clk);
        if (s_axi_awvalid && s_axi_awready === 1'b1) aw_done = 1'b1;
        if (s_axi_wvalid && s_axi_wready === 1'b1) w_done = 1'b1;
        step();
        if (aw_done) s_axi_awvalid = 1'b0;
      end
      s_axi_wvalid = 1'b0;

      // RST_N AFTER THE HANDSHAKE
      for (int c = 0; c < after; c++) begin
        @(negedge clk);
        if (s_axi_bvalid === 1'b1 && s_axi_bready === 1'b1) b_done = 1'b1;
        step();
      end
      keep_pulse(KeepFallDelay[index]);
      if (b_done) aw_issued++;

      // WORD AFTER THE RESET
      bnq_tc_forget(model, MemPlay);
      read_back(MemPlay, 0, 1, got);
      if (got[0] == new_word) written++;
      if (b_done) answered++;
      if (got[0] != new_word && (b_done || got[0] != old_word))
        fail($sformatf("rst_n %0d cycles after the W handshake, %.2f ns after the edge: word %h, old %h, new %h, %s",
                       after, KeepFallDelay[index], got[0], old_word, new_word,
                       b_done ? "response taken" : "no response"));
    end
  end
  if (answered == 0) fail("no write response was taken before rst_n in any case");
  $display("%0d cases, %0d answered before rst_n, %0d written", (KeepPartialCycles + 1) * 4, answered, written);
  finish_test(0);
endtask

// bvalid and rvalid held by a low bready and rready, then rst_n between clock edges. Both valids
// are checked just after the fall and on both sides of every edge while rst_n is low.
task automatic test_axi_rst_valid();
  /*verilator no_inline_task*/
  full_rate_axi();
  foreach (KeepFallDelay[index]) begin
    int waited = 0;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit ar_done = 1'b0;
    bready_pct = 0;
    rready_pct = 0;

    // RESPONSES HELD
    s_axi_awid = 4'd7;
    s_axi_awaddr = 20'(PlayBase + 32 * index);
    s_axi_awlen = 8'd0;
    s_axi_awsize = 3'd3;
    s_axi_awburst = 2'(BNQ_AXI_INCR);
    s_axi_awvalid = 1'b1;
    s_axi_wdata = {$urandom, $urandom};
    s_axi_wstrb = 8'hFF;
    s_axi_wlast = 1'b1;
    s_axi_wvalid = 1'b1;
    s_axi_arid = 4'd8;
    s_axi_araddr = 20'(CaptBase + 32 * index);
    s_axi_arlen = 8'd3;
    s_axi_arsize = 3'd3;
    s_axi_arburst = 2'(BNQ_AXI_INCR);
    s_axi_arvalid = 1'b1;
    while (!(s_axi_bvalid === 1'b1 && s_axi_rvalid === 1'b1)) begin
      @(negedge clk);
      if (s_axi_awvalid && s_axi_awready === 1'b1) aw_done = 1'b1;
      if (s_axi_wvalid && s_axi_wready === 1'b1) w_done = 1'b1;
      if (s_axi_arvalid && s_axi_arready === 1'b1) ar_done = 1'b1;
      step();
      if (aw_done) s_axi_awvalid = 1'b0;
      if (w_done) s_axi_wvalid = 1'b0;
      if (ar_done) s_axi_arvalid = 1'b0;
      if (++waited > 40) begin
        fail("bvalid and rvalid never both high");
        finish_test(0);
      end
    end

    // FALL BETWEEN EDGES
    #(KeepFallDelay[index] - 0.1);
    rst_n = 1'b0;
    #0.01;
    if (s_axi_bvalid !== 1'b0 || s_axi_rvalid !== 1'b0)
      fail($sformatf("bvalid %b rvalid %b just after rst_n fell %.2f ns after the edge", s_axi_bvalid,
                     s_axi_rvalid, KeepFallDelay[index]));
    if (KeepFallDelay[index] < 1.97) #(1.97 - KeepFallDelay[index]);
    for (int edge_index = 1; edge_index <= 4; edge_index++) begin
      if (s_axi_bvalid !== 1'b0 || s_axi_rvalid !== 1'b0)
        fail($sformatf("bvalid %b rvalid %b just before edge %0d of rst_n low", s_axi_bvalid, s_axi_rvalid,
                       edge_index));
      @(posedge clk);
      #0.01;
      if (s_axi_bvalid !== 1'b0 || s_axi_rvalid !== 1'b0)
        fail($sformatf("bvalid %b rvalid %b just after edge %0d of rst_n low", s_axi_bvalid, s_axi_rvalid,
                       edge_index));
      #1.96;
    end
    @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    full_rate_axi();
    repeat (4) step();
  end
  bnq_tc_forget(model, MemPlay);
  finish_test(0);
endtask

task automatic run_test();
  case (test_name)
    "axi_bursts": test_axi_bursts();
    "axi_errors": test_axi_errors();
    "axi_raw": test_axi_raw();
    "axi_rate": test_axi_rate();
    "play_m4": test_play(BNQ_RATE_4);
    "play_m2": test_play(BNQ_RATE_2);
    "play_m1": test_play(BNQ_RATE_1);
    "cmp_clean": test_cmp_clean();
    "cmp_rot": test_cmp_rot();
    "cmp_loop": test_cmp_loop();
    "cmp_slip": test_cmp_slip();
    "rst_n": test_rst(0);
    "rst_dp": test_rst(1);
    "rst_enable": test_rst(2);
    "rst_abort": test_rst(3);
    "rst_abort_m2": test_rst(3, BNQ_RATE_2);
    "rst_abort_m1": test_rst(3, BNQ_RATE_1);
    "regs": test_regs();
    "regs_timed": test_regs_timed();
    "random_start": test_random_start();
    "pace_m4": test_pace(BNQ_RATE_4, BNQ_RATE_2);
    "pace_m2": test_pace(BNQ_RATE_2, BNQ_RATE_1);
    "pace_m1": test_pace(BNQ_RATE_1, BNQ_RATE_4);
    "commit_keep": test_commit_keep();
    "commit_rate": test_commit_rate();
    "commit_pending": test_commit_pending();
    "axi_hold_w": test_axi_hold_w();
    "axi_wrap": test_axi_wrap();
    "axi_strobes": test_axi_strobes();
    "axi_partial": test_axi_partial();
    "axi_decerr": test_axi_decerr();
    "cmp_16qam": test_cmp_qam(BNQ_FMT_QAM16, BNQ_RATE_2, 20.0);
    "cmp_64qam": test_cmp_qam(BNQ_FMT_QAM64, BNQ_RATE_4, 26.0);
    "start_landing": test_start_landing();
    "commit_held_short": test_commit_held(0);
    "commit_held_reload": test_commit_held(1);
    "tail_abort": test_tail_abort(0, TcRunTail - 1);
    "tail_edge": test_tail_abort(TcRunTail, TcRunTail);
    "keep_axi_write": test_keep_axi_write();
    "keep_capture": test_keep_run(1'b0);
    "keep_compare": test_keep_run(1'b1);
    "keep_axi_partial": test_keep_axi_partial();
    "axi_rst_valid": test_axi_rst_valid();
    default: begin
      fail({"unknown test ", test_name});
      finish_test(0);
    end
  endcase
endtask

// COMPARE OF 16QAM AND 64QAM
// The engine runs as in the stream build's QAM tests: RDE from the first
// block, DD after two quiet blocks, the decision-aided frequency detector and
// 64 test phases. AGC.INIT is close to the gain that the target needs for the
// capture's level, so the window covers the AGC's settling.
localparam int CmpQamLen = 256;
localparam int CmpQamLoops = 2;
localparam int CmpQamWindow = 64;  // beats
localparam int CmpQamFlipsX = 6;
localparam int CmpQamFlipsY = 4;

function automatic int qam_dec_shift(input int fmt);
  return fmt == BNQ_FMT_QAM16 ? 6 : 5;
endfunction

// slicing unit of the output, 2^(DEC_SHIFT - OUTP.SHIFT) with OUTP.SHIFT 2
function automatic int qam_slice(input int fmt);
  return (qam_dec_shift(fmt) - 2) | (fmt << BNQ_TC_SLICE_FMT);
endfunction

task automatic load_capture_fmt(input int fmt, input int beats, input real snr_db);
  bit [255:0] words[$];
  if (capture != null) bnq_tc_src_free(capture);
  capture = bnq_tc_src_new(fmt, beats, snr_db, 0.0, 1.0e-5, 0, 48.0, $urandom, -1, 0.0, 0.0);
  for (int b = 0; b < beats; b++) begin
    bit [255:0] w;
    bnq_tc_src_beat(capture, b, w);
    words.push_back(w);
  end
  load_words(MemPlay, 0, words);
endtask

task automatic load_reference_fmt(input int fmt, input int beats, input int rot_x, input int rot_y,
                                  input int swap, input int flips_x, input int flips_y,
                                  input int first_counted);
  bit [255:0] words[$];
  for (int b = 0; b < beats; b++) begin
    bit [255:0] w;
    bnq_tc_src_ref(capture, b, w);
    bnq_tc_ref_turn(w, fmt, rot_x, rot_y, swap);
    w[255:64] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    words.push_back(w);
  end
  for (int i = 0; i < flips_x + flips_y; i++) begin
    int b = first_counted + (i * 7) % (beats - first_counted);
    int pol = i < flips_x ? 0 : 1;
    bnq_tc_ref_flip(words[b], fmt, pol, i % 4);
  end
  load_words(MemCapt, 0, words);
endtask

task automatic engine_setup_qam(input int rate, input int fmt);
  int value;
  apb_write(BNQ_REG_MODE, rate | (fmt << 4));
  apb_write(BNQ_REG_AGC, 1 | (8 << 4) | (768 << 16));
  apb_write(BNQ_REG_AGC_TARGET, fmt == BNQ_FMT_QAM16 ? 40960 : 43008);
  apb_write(BNQ_REG_EQ, 9 | (1 << 4) | (2 << 8) | (13 << 16) | (11 << 24));
  apb_write(BNQ_REG_DD, 1 | (2 << 4) | (16'h4000 << 16));
  apb_write(BNQ_REG_CPR, 2 | (3 << 4) | (qam_dec_shift(fmt) << 8) | (1 << 12) | (2 << 16) |
            (16 << 20) | (31 << 25));
  apb_write(BNQ_REG_COMMIT, 3);
  apb_read(BNQ_REG_ERR, -1, value);
  if (value != 0) fail($sformatf("engine ERR 0x%h after the commit", value));
  apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);
  stream_beats(20, 4);
  repeat (200) step();
endtask

task automatic engine_dp_pulse();
  int value;
  int polls = 0;
  apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
  repeat (5) step();
  apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);
  do begin
    repeat (20) step();
    apb_read(BNQ_REG_STATUS, 1 << BNQ_STATUS_DP_RESET, value);
    polls++;
  end while (value[BNQ_STATUS_DP_RESET] && polls < 40);
  if (value[BNQ_STATUS_DP_RESET]) fail("STATUS.DP_RESET never fell");
endtask

// A datapath reset before every run, so that each run starts from the same
// engine state and gives the same output beats.
task automatic engine_dp_reset();
  engine_dp_pulse();
  wait_engine_idle();
endtask

task automatic cmp_qam_run(input int fmt, input int rate, output int err_x, output int err_y);
  int count = 4 * CmpQamLoops * (CmpQamLen - CmpQamWindow);
  engine_dp_reset();
  start_run(CmpQamLen, CmpQamLoops, rate, 1'b0, 1'b1, 4 * CmpQamWindow, qam_slice(fmt));
  wait_run(CmpQamLen * CmpQamLoops * rate_gap(rate) + 2000);
  read_all_regs();
  err_x = bnq_tc_reg(model, BNQ_TC_REG_ERR_X);
  err_y = bnq_tc_reg(model, BNQ_TC_REG_ERR_Y);
  $display("compare: errors %0d %0d, count %0d, lock 0x%h", err_x, err_y,
           bnq_tc_reg(model, BNQ_TC_REG_COUNT), bnq_tc_reg(model, BNQ_TC_REG_STATUS) >> 8);
  expect_model(BNQ_TC_REG_COUNT, count, "TC_COUNT");
endtask

// Three runs of one capture: the reference as sent, the same turned and with
// its polarizations swapped, and the reference as sent with edited symbols.
// The turned run must lock to the composed turn and count the same errors.
// An edit of a correctly decided symbol adds one error per pass, and an edit
// of a wrongly decided one removes at most one.
task automatic test_cmp_qam(input int fmt, input int rate, input real snr_db);
  /*verilator no_inline_task*/
  int count = 4 * CmpQamLoops * (CmpQamLen - CmpQamWindow);
  int turn[2] = '{1, 2};
  int base_x, base_y, base_swap;
  int base_err[2];
  int err[2];
  int rx, ry, sw;
  int flips[2] = '{CmpQamFlipsX, CmpQamFlipsY};
  int value;
  full_rate_axi();
  load_capture_fmt(fmt, CmpQamLen, snr_db);
  engine_setup_qam(rate, fmt);

  load_reference_fmt(fmt, CmpQamLen, 0, 0, 0, 0, 0, CmpQamWindow);
  cmp_qam_run(fmt, rate, base_err[0], base_err[1]);
  lock_of_model(base_x, base_y, base_swap);
  if (base_err[0] + base_err[1] > 2 * count / 100)
    fail($sformatf("the model counts %0d errors in %0d symbols, more than 1%%",
                   base_err[0] + base_err[1], 2 * count));

  load_reference_fmt(fmt, CmpQamLen, turn[0], turn[1], 1, 0, 0, CmpQamWindow);
  cmp_qam_run(fmt, rate, err[0], err[1]);
  lock_of_model(rx, ry, sw);
  begin
    int want_swap = base_swap ^ 1;
    int want_x = (base_x + turn[0^base_swap]) % 4;
    int want_y = (base_y + turn[1^base_swap]) % 4;
    if (rx != want_x || ry != want_y || sw != want_swap)
      fail($sformatf("the model locks %0d %0d swap %0d, the test expects %0d %0d swap %0d", rx, ry,
                     sw, want_x, want_y, want_swap));
  end
  if (err[0] != base_err[0] || err[1] != base_err[1])
    fail($sformatf("the turned reference gives %0d %0d errors, the reference as sent %0d %0d",
                   err[0], err[1], base_err[0], base_err[1]));

  load_reference_fmt(fmt, CmpQamLen, 0, 0, 0, flips[0], flips[1], CmpQamWindow);
  cmp_qam_run(fmt, rate, err[0], err[1]);
  for (int q = 0; q < 2; q++) begin
    int added = CmpQamLoops * flips[q];
    int slack = 2 * (base_err[q] < added ? base_err[q] : added);
    if (err[q] > base_err[q] + added || err[q] < base_err[q] + added - slack)
      fail($sformatf("polarization %0d: %0d errors with %0d edits a pass, %0d without", q, err[q],
                     flips[q], base_err[q]));
  end

  // the engine's counters, ERR and STATUS once its outputs have left
  repeat (300) step();
  for (int i = 0; i < 8; i++) apb_read(BNQ_REG_CNT_OVERRUN + 4 * i, -1, value);
  for (int p = 0; p < BNQ_SP_N; p++) apb_read(BNQ_REG_CNT_SAT + 4 * p, -1, value);
  apb_read(BNQ_REG_ERR, -1, value);
  apb_read(BNQ_REG_STATUS, -1, value);
  finish_test(3 * CmpQamLoops * CmpQamLen);
endtask

// BEAT IN THE START CYCLE THAT LANDS A RATE CHANGE
// A beat on the stream ports in the cycle of the start starts a stream with
// frame start, so it lands the pending commit of another rate. mode_rate
// changes in the next cycle, the cause, the run aborts one cycle later while
// it waits for its first memory read, and RUNNING falls with ABORTED and
// RATE_CHANGE 8 cycles after the abort. No beat is played.
localparam int StartLen = 64;
localparam int TcRunTail = 8;  // abort or end of a run to the fall of RUNNING

// STATUS bits that the model knows in every cycle, also while beats are in flight
localparam int LandingStatusBits = (1 << BNQ_STATUS_PENDING) | (1 << BNQ_STATUS_EPOCH) |
    (1 << BNQ_STATUS_DP_RESET);

task automatic start_with_landing(input int old_rate, input int new_rate);
  bit [255:0] beat;
  longint w_cycle = -1;
  longint taken = -1;
  longint first;
  longint last;
  int rate_at_start = -1;
  int rate_after = -1;
  int beats_before;
  int beats_after;
  int status_before;
  int value;
  axi_wait_idle();
  full_rate_axi();
  reg_write(BNQ_TC_REG_LEN, StartLen);
  reg_write(BNQ_TC_REG_SKIP, 0);
  reg_write(BNQ_TC_REG_SLICE, SliceQpsk);
  apb_read(BNQ_REG_CNT_BEATS_IN, -1, beats_before);
  apb_read(BNQ_REG_STATUS, LandingStatusBits, status_before);
  if (!status_before[BNQ_STATUS_PENDING]) fail("no commit pending before the start");
  bnq_tc_src_beat(capture, 0, beat);

  // the beat is presented in the cycle after the W handshake of the start
  fork
    reg_write(BNQ_TC_REG_CTRL, ctrl_value(1'b1, 1'b1, 1'b0, 2));
    begin
      do @(negedge clk); while (!(s_axi_wvalid === 1'b1 && s_axi_wready === 1'b1));
      w_cycle = cycle;
      step();
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = beat;
      s_axis_tuser  = 1'b1;
      s_axis_tlast  = 1'b0;
      @(negedge clk);
      if (s_axis_tready === 1'b1) taken = cycle;
      rate_at_start = int'(mode_rate);
      step();
      s_axis_tvalid = 1'b0;
      s_axis_tuser  = 1'b0;
      @(negedge clk);
      rate_after = int'(mode_rate);
    end
  join
  $display("start in cycle %0d, stream-port beat taken in cycle %0d, mode_rate %0d then %0d", w_cycle + 1, taken,
           rate_at_start, rate_after);
  if (taken < 0 || taken != w_cycle + 1)
    fail($sformatf("the stream-port beat was taken in cycle %0d, the start is in cycle %0d", taken, w_cycle + 1));
  if (bnq_tc_run_rate(model) != old_rate)
    fail($sformatf("the model paces the run by mode %0d, the test set up %0d", bnq_tc_run_rate(model), old_rate));
  if (rate_at_start != old_rate || rate_after != new_rate)
    fail($sformatf("mode_rate %0d in the start cycle and %0d after it, expected %0d and %0d", rate_at_start,
                   rate_after, old_rate, new_rate));

  // cause in the cycle after the start, abort one cycle later
  bnq_tc_fall(model, first, last);
  if (first != w_cycle + 2 + 1 + TcRunTail || last != first)
    fail($sformatf("the model ends the run in cycles %0d to %0d, the test expects %0d", first, last,
                   w_cycle + 2 + 1 + TcRunTail));
  timed_fall(w_cycle + 2 + 1 + TcRunTail, 1'b1, 1'b1);
  repeat (20) step();
  if (bnq_tc_played(model) != 0 || bnq_tc_first_beat(model) >= 0)
    fail($sformatf("the model played %0d beats", bnq_tc_played(model)));
  apb_read(BNQ_REG_CNT_BEATS_IN, -1, beats_after);
  if (beats_after != beats_before + 1)
    fail($sformatf("CNT_BEATS_IN went from %0d to %0d, the stream-port beat alone should enter", beats_before,
                   beats_after));
  apb_read(BNQ_REG_STATUS, LandingStatusBits, value);
  if (value[BNQ_STATUS_PENDING] || value[BNQ_STATUS_EPOCH] == status_before[BNQ_STATUS_EPOCH])
    fail($sformatf("engine STATUS 0x%h, the stream-port beat did not land the commit", value));
  read_all_regs();
  expect_model(BNQ_TC_REG_CAPT, 0, "TC_CAPT");
  expect_mode_rate(new_rate, "after the landing");

  // the stream that the beat opened is discarded
  engine_dp_reset();
endtask

task automatic test_start_landing();
  /*verilator no_inline_task*/
  int rates[4] = '{BNQ_RATE_4, BNQ_RATE_1, BNQ_RATE_2, BNQ_RATE_4};
  full_rate_axi();
  load_capture(StartLen, 20.0, -1, 0.0, 0.0);
  engine_setup(rates[0], CprDefault, 16'h1C00);
  for (int i = 0; i < 3; i++) begin
    wait_engine_idle();
    commit_mode(rates[i+1], 2);
    start_with_landing(rates[i], rates[i+1]);
  end

  // a whole run at the last rate
  wait_engine_idle();
  start_run(StartLen, 2, rates[3], 1'b1, 1'b0, 0, SliceQpsk);
  wait_run(2 * StartLen * rate_gap(rates[3]) + 2000);
  read_all_regs();
  expect_model(BNQ_TC_REG_CAPT, 2 * StartLen, "TC_CAPT");
  full_rate_axi();
  read_words(MemCapt, 0, 2 * StartLen);
  finish_test(2 * StartLen);
endtask

// PENDING COMMIT HELD PAST THE FIRST PLAYED BEAT
// Kind 0: five beats on the stream ports open a stream without tlast, so the
// first played beat neither starts a stream nor follows 16 beats of its
// segment, and the commit lands on the first beat of pass 2. Kind 1: the MLP
// is enabled and a datapath reset comes after the commit, so the first played
// beat starts a stream but also the reload of the active bank. BUSY falls in
// the cycle after the beat of the last slot of the K window has left, and the
// commit lands on the first pass start after that. In each kind the first
// commit keeps the rate and the run goes on, and the second changes it and
// aborts the run.
localparam int HeldOpenBeats = 5;
localparam int HeldShortLen = 32;
localparam int HeldReloadLen = 100;
localparam int MlpReloadSlots = 128;  // K
localparam int HeldLoops = 5;

// An MLP of 128 MACs with small weights in bank 0.
task automatic load_bank0();
  apb_write(BNQ_REG_SHAPE0, 3 | (1 << 4) | (8 << 8) | (4 << 16) | (4 << 24));
  apb_write(BNQ_REG_SHAPE1, 5 | (5 << 5) | (5 << 10) | (6 << 15) | (2 << 24));
  for (int i = 0; i < 512; i++) begin
    int data;
    if (i / 8 >= BNQ_BIAS_BASE) data = $urandom_range(0, 127) - 64;
    else for (int b = 0; b < 4; b++) data[8*b+:8] = 8'($urandom_range(0, 15) - 8);
    apb_write(BNQ_REG_BANK0 + 4 * i, data);
  end
endtask

// Beats on the stream ports at the pace of the rate, frame start on the first, no tlast.
task automatic open_stream(input int beats, input int gap);
  for (int b = 0; b < beats; b++) begin
    bit [255:0] w;
    if (b > 0 && gap > 1) begin
      s_axis_tvalid = 1'b0;
      repeat (gap - 1) step();
    end
    bnq_tc_src_beat(capture, b, w);
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = w;
    s_axis_tuser  = b == 0;
    s_axis_tlast  = 1'b0;
    do @(negedge clk); while (!(rst_n === 1'b1 && s_axis_tready === 1'b1));
    step();
  end
  s_axis_tvalid = 1'b0;
  s_axis_tuser  = 1'b0;
endtask

task automatic expect_pending(input bit want, input string when);
  int value;
  apb_read(BNQ_REG_STATUS, LandingStatusBits, value);
  if (value[BNQ_STATUS_PENDING] != want)
    fail($sformatf("engine STATUS 0x%h %s, the commit should be %s", value, when, want ? "pending" : "landed"));
endtask

task automatic held_round(input int kind, input int rate, input int new_rate, input int shift);
  int len = kind == 0 ? HeldShortLen : HeldReloadLen;
  int gap = rate_gap(rate);
  int total = len * HeldLoops;
  int landing;
  int taken;
  int status_before;
  int value;
  longint t0;
  longint first;
  longint last;
  longint fall;
  string held_name = kind == 0 ? "open stream of 5 beats" : "datapath reset with the MLP on";

  // the played beat that the landing rules allow
  if (kind == 0) begin
    landing = len;
  end else begin
    int busy_fall = ((MlpReloadSlots >> rate) - 1) * gap + BNQ_LATENCY + 1;
    landing = (busy_fall / (len * gap) + 1) * len;
    if (landing * gap - busy_fall < 2 || (landing - len) * gap >= busy_fall - 1)
      fail($sformatf("pass start %0d is too close to the fall of BUSY %0d cycles after the first beat", landing,
                     busy_fall));
  end
  if (landing >= total) fail($sformatf("the landing beat %0d lies past the run", landing));

  if (kind == 0) begin
    open_stream(HeldOpenBeats, gap);
    repeat (50) step();
  end
  commit_mode(new_rate, shift | (kind << 8));
  if (kind == 1) engine_dp_pulse();
  apb_read(BNQ_REG_STATUS, LandingStatusBits, status_before);
  if (!status_before[BNQ_STATUS_PENDING]) fail("no commit pending before the start");
  $display("%s, commit of rate code %0d pending at rate code %0d, landing expected on played beat %0d", held_name,
           new_rate, rate, landing);

  start_run(len, HeldLoops, rate, 1'b1, 1'b0, 0, SliceQpsk);
  wait_beat(4, gap);
  t0 = bnq_tc_first_beat(model);
  expect_pending(1'b1, "after the first played beat");
  wait_beat(landing - 16, gap);
  expect_pending(1'b1, $sformatf("before played beat %0d", landing));
  if (new_rate == rate) begin
    wait_beat(landing + 16, gap);
    apb_read(BNQ_REG_STATUS, LandingStatusBits, value);
    if (value[BNQ_STATUS_PENDING] || value[BNQ_STATUS_EPOCH] == status_before[BNQ_STATUS_EPOCH])
      fail($sformatf("engine STATUS 0x%h after played beat %0d, the commit did not land", value, landing));
    wait_run(total * gap + 2000);
    read_all_regs();
    expect_model(BNQ_TC_REG_CAPT, total, "TC_CAPT");
    full_rate_axi();
    read_words(MemCapt, 0, total);
    random_axi();
    return;
  end

  // another rate: mode_rate changes after the landing beat, the cause, and the
  // abort follows; the outputs that leave by the cause are taken
  fall = t0 + landing * gap + 2 + TcRunTail;
  taken = landing * gap + 1 >= BNQ_LATENCY ? taken_to_landing(landing, gap) : 0;
  while (cycle <= t0 + landing * gap + 1) step();
  expect_mode_rate(new_rate, "in the cycle after the landing beat");
  bnq_tc_fall(model, first, last);
  if (first != fall || last != fall)
    fail($sformatf("the model ends the run in cycles %0d to %0d, the test expects %0d", first, last, fall));
  allow_late = 1'b1;
  timed_fall(fall, 1'b1, 1'b1);
  if (bnq_tc_played(model) != played_to_landing(landing, gap))
    fail($sformatf("the model played %0d beats, the test expects %0d", bnq_tc_played(model),
                   played_to_landing(landing, gap)));
  apb_read(BNQ_REG_STATUS, LandingStatusBits, value);
  if (value[BNQ_STATUS_PENDING] || value[BNQ_STATUS_EPOCH] == status_before[BNQ_STATUS_EPOCH])
    fail($sformatf("engine STATUS 0x%h after the abort, the commit did not land", value));
  read_all_regs();
  expect_model(BNQ_TC_REG_CAPT, taken, "TC_CAPT");
  full_rate_axi();
  read_words(MemCapt, 0, taken + 8);
  random_axi();
  engine_dp_pulse();
  allow_late = 1'b0;
endtask

task automatic test_commit_held(input int kind);
  /*verilator no_inline_task*/
  int rate = kind == 0 ? BNQ_RATE_2 : BNQ_RATE_4;
  int new_rate = kind == 0 ? BNQ_RATE_1 : BNQ_RATE_2;
  int len = kind == 0 ? HeldShortLen : HeldReloadLen;
  full_rate_axi();
  load_capture(len, 20.0, -1, 0.0, 0.0);
  random_axi();
  if (kind == 1) begin
    load_bank0();
    apb_write(BNQ_REG_OUTP, 2 | (1 << 8));
  end
  engine_setup(rate, CprDefault, 16'h1C00);

  // the K window of the first load
  if (kind == 1) stream_beats(MlpReloadSlots + 16, rate_gap(rate));
  wait_engine_idle();
  held_round(kind, rate, rate, 1 + kind);
  wait_engine_idle();
  held_round(kind, rate, new_rate, 2);
  finish_test(len * HeldLoops);
endtask

// CYCLE-EXACT WRITES
// Cycles from the start of an APB write with no idle cycles to its pready
// cycle, and from queueing a register write on an idle AXI bus at full rate to
// its W handshake.
int apb_write_lead = -1;
int axi_write_lead = -1;

task automatic measure_write_leads();
  int idle_max = apb_idle_max;
  int prev_b = blocking_b;
  bit [63:0] d[$];
  longint start;
  apb_idle_max = 0;
  start = cycle;
  apb_write(BNQ_REG_IRQ_EN, 0);
  apb_write_lead = int'(apb_cycle - start);
  apb_idle_max = idle_max;

  full_rate_axi();
  axi_wait_idle();
  start = cycle;
  d.push_back({32'($urandom), 32'(SliceQpsk)});
  queue_write_data(BlockingId, RegBase + BNQ_TC_REG_SLICE, 0, 2, BNQ_AXI_INCR, d);
  while (blocking_b == prev_b) step();
  void'(blocking_bresp.pop_front());
  axi_write_lead = int'(last_w_cycle - start);
  $display("APB write completes %0d cycles after it starts, an AXI write has W %0d cycles after it is queued",
           apb_write_lead, axi_write_lead);
endtask

// An engine CTRL write whose pready cycle is target.
task automatic eng_ctrl_write_at(input longint target, input int data);
  int idle_max = apb_idle_max;
  if (cycle + apb_write_lead > target) fail($sformatf("CTRL write aimed at cycle %0d too late", target));
  while (cycle + apb_write_lead < target) step();
  apb_idle_max = 0;
  apb_write(BNQ_REG_CTRL, data);
  apb_idle_max = idle_max;
  if (apb_cycle != target) fail($sformatf("CTRL write completed in cycle %0d, aimed at %0d", apb_cycle, target));
endtask

// A TC_CTRL write whose W handshake is in w_target, on an idle bus at full rate.
task automatic tc_ctrl_write_at(input longint w_target, input int value);
  bit [63:0] d[$];
  int prev_b = blocking_b;
  longint start = cycle;
  if (cycle + axi_write_lead > w_target) fail($sformatf("TC_CTRL write aimed at cycle %0d too late", w_target));
  while (cycle + axi_write_lead < w_target) step();
  d.push_back({32'($urandom), 32'(value)});
  queue_write_data(BlockingId, RegBase + BNQ_TC_REG_CTRL, 0, 2, BNQ_AXI_INCR, d);
  while (blocking_b == prev_b) begin
    step();
    if (cycle - start > AxiTimeout) begin
      fail("TC_CTRL write never answered");
      finish_test(0);
    end
  end
  void'(blocking_bresp.pop_front());
  if (last_w_cycle != w_target)
    fail($sformatf("TC_CTRL write with W in cycle %0d, aimed at %0d", last_w_cycle, w_target));
endtask

// ABORT CAUSE IN THE TAIL OF A RUN
// The last output beat of a 16-beat run is due in cycle due, and RUNNING falls
// with DONE in due + 8. A write with RUN clear or a datapath reset whose cause
// is in due + k for k from 0 to 7 aborts the run, and RUNNING falls with ABORTED
// alone 9 cycles after the cause. A cause in due + 8 finds RUNNING low and
// changes nothing. The write reaches the registers in the cycle after its W
// handshake, and a datapath reset drops s_axis_tready in the cycle after its
// write.
localparam int TailLen = 16;

task automatic tail_abort(input bit dp_reset, input int offset);
  int gap = rate_gap(BNQ_RATE_4);
  bit aborted = offset < TcRunTail;
  longint due;
  longint cause;
  longint fall;
  longint first;
  longint last;
  int value;
  int taken;
  string cause_name = dp_reset ? "datapath reset" : "TC_CTRL write with RUN clear";
  string outcome = aborted ? "ABORTED" : "DONE";
  full_rate_axi();
  start_run(TailLen, 1, BNQ_RATE_4, 1'b1, 1'b0, 0, SliceQpsk);
  do step(); while (bnq_tc_first_beat(model) < 0);
  due = bnq_tc_first_beat(model) + (TailLen - 1) * gap + BNQ_LATENCY;
  cause = due + offset;
  fall = aborted ? cause + 1 + TcRunTail : due + TcRunTail;

  // a beat that would leave after the write that sets DP_RESET is lost
  taken = dp_reset && offset == 0 ? TailLen - 1 : TailLen;
  $display("%s with its cause in cycle %0d, %0d after the last output beat was due", cause_name, cause, offset);
  if (dp_reset) begin
    fork
      timed_fall(fall, aborted, 1'b0);
      begin
        eng_ctrl_write_at(cause - 1, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
        bnq_tc_fall(model, first, last);
        if (first != fall || last != fall)
          fail($sformatf("the model ends the run in cycles %0d to %0d, the test expects %0d", first, last, fall));
      end
    join
  end else begin
    tc_ctrl_write_at(cause - 1, ctrl_value(1'b0, 1'b1, 1'b0, 1));
    bnq_tc_fall(model, first, last);
    if (first != fall || last != fall)
      fail($sformatf("the model ends the run in cycles %0d to %0d, the test expects %0d", first, last, fall));

    // The write reaches the registers in the cycle of the fall, where a read
    // waits a cycle, so the status is read afterwards.
    if (aborted) timed_fall(fall, 1'b1, 1'b0);
    else while (cycle <= fall) step();
  end
  repeat (20) step();
  read_all_regs();
  value = bnq_tc_reg(model, BNQ_TC_REG_STATUS);
  if (value[BNQ_TC_STATUS_DONE] != !aborted || value[BNQ_TC_STATUS_ABORTED] != aborted ||
      value[BNQ_TC_STATUS_RATE_CHANGE])
    fail($sformatf("the model holds TC_STATUS 0x%h, the test expects %s alone", value, outcome));
  expect_model(BNQ_TC_REG_CAPT, taken, "TC_CAPT");
  read_words(MemCapt, 0, TailLen);
  if (dp_reset) begin
    apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);
    do begin
      repeat (20) step();
      apb_read(BNQ_REG_STATUS, 1 << BNQ_STATUS_DP_RESET, value);
    end while (value[BNQ_STATUS_DP_RESET]);
  end
  wait_engine_idle();
endtask

// Offsets first to last, each with both causes.
task automatic test_tail_abort(input int first, input int last);
  /*verilator no_inline_task*/
  full_rate_axi();
  load_capture(TailLen, 20.0, -1, 0.0, 0.0);
  engine_setup(BNQ_RATE_4, CprDefault, 16'h1C00);
  measure_write_leads();
  for (int kind = 0; kind < 2; kind++)
    for (int offset = first; offset <= last; offset++) tail_abort(kind == 1, offset);
  finish_test(2 * (last - first + 1) * TailLen - 1);
endtask

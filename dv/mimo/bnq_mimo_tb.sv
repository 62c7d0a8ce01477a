module bnq_mimo_tb;

  timeunit 1ns; timeprecision 1ps;

  `include "bnq_defs.vh"

  // MODEL
  import "DPI-C" function int bnq_ref_mimo_symbol(
    input int taps[120],
    input int ntaps,
    input int regr[60],
    output int y[4]
  );

  localparam int Segments = 60;
  localparam int Pads = BNQ_PADS;
  localparam int WatchdogCycles = 400000;
  localparam int MaxReports = 20;
  localparam int TakeToOutput = 6;
  localparam int GroupW = 40;

  // DUT
  logic clk;
  logic rst_n;
  logic [BNQ_CFG_W-1:0] csr_cfg0;
  logic [BNQ_CFG_W-1:0] csr_cfg1;
  logic in_valid;
  logic [BNQ_TAG_W-1:0] in_tag;
  logic [BNQ_IN_DATA_W-1:0] in_data;
  logic [BNQ_TAPS_W-1:0] adapt_taps;
  logic mimo_take;
  logic [BNQ_TAG_W-1:0] mimo_take_tag;
  logic [BNQ_REGR_W-1:0] mimo_regr;
  logic mimo_valid;
  logic [BNQ_TAG_W-1:0] mimo_tag;
  logic [BNQ_SYM_DATA_W-1:0] mimo_data;
  logic [BNQ_SAT_CNT_W-1:0] mimo_sat;

  bnq_mimo u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_cfg0     (csr_cfg0),
      .csr_cfg1     (csr_cfg1),
      .in_valid     (in_valid),
      .in_tag       (in_tag),
      .in_data      (in_data),
      .adapt_taps   (adapt_taps),
      .mimo_take    (mimo_take),
      .mimo_take_tag(mimo_take_tag),
      .mimo_regr    (mimo_regr),
      .mimo_valid   (mimo_valid),
      .mimo_tag     (mimo_tag),
      .mimo_data    (mimo_data),
      .mimo_sat     (mimo_sat)
  );

  // TEST STATE
  longint cycle;
  int errors;
  int reports;
  int symbols_checked;
  int slots_checked;
  int takes_checked;
  int sat_total;
  bit stream_done;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  task automatic fail(input string message);
    errors++;
    if (reports < MaxReports) $error("cycle %0d: %s", cycle, message);
    reports++;
    if (stop_on_fail) $fatal(1, "stopped at the first failed check");
  endtask

  // STREAM RECORD
  // Every input slot is recorded in order. Samples of data slots are kept per segment,
  // so a regressor is built from the record with the segment masking rule.
  int slot_seg[$];
  int slot_pos[$];
  bit slot_pad[$];
  int slot_s[$];
  int slot_ntaps[$];
  logic [BNQ_TAG_W-1:0] slot_tag[$];
  longint slot_ready[$];
  bit slot_is_ready[$];
  int slot_taps[$][120];

  logic [GroupW-1:0] samples[$];  // all data samples, segment after segment
  int seg_base[int];
  int seg_len[int];
  bit seg_closed[int];
  int taken;
  int emitted;
  int in_count;
  longint last_take_cycle;
  int outstanding[2];

  function automatic int ahead_of(input int s);
    return (s == 4) ? 1 : (s == 2) ? 2 : 3;
  endfunction

  // Sample n of segment seg for polarization p and component c, zero outside the segment.
  function automatic int sample_of(input int seg, input int n, input int p, input int c);
    logic [GroupW-1:0] group;
    if (n < 0 || n >= seg_len[seg]) return 0;
    group = samples[seg_base[seg]+n];
    return $signed(group[(2*p+c)*BNQ_AGC_W+:BNQ_AGC_W]);
  endfunction

  function automatic void regressor(input int idx, input int lane, output int regr[60]);
    int m = slot_pos[idx] * slot_s[idx] + lane;
    for (int k = 0; k < BNQ_NTAPS; k++)
    for (int p = 0; p < 2; p++)
    for (int c = 0; c < 2; c++) regr[(k*2+p)*2+c] = sample_of(slot_seg[idx], 2 * m + 7 - k, p, c);
  endfunction

  // TAKE CHECK AND TAP DRIVER
  // Taps change only at the edge that ends a take cycle, and the taken slot uses the new value.
  int taps_cur[120];
  int tap_amp;

  function automatic logic [BNQ_TAPS_W-1:0] pack_taps(input int taps[120]);
    logic [BNQ_TAPS_W-1:0] packed_taps;
    for (int i = 0; i < 120; i++) packed_taps[i*BNQ_TAP_W+:BNQ_TAP_W] = taps[i][BNQ_TAP_W-1:0];
    return packed_taps;
  endfunction

  function automatic int random_tap();
    int value = int'($urandom_range(2 * tap_amp, 0)) - tap_amp;
    if (value > 2047) value = 2047;
    if (value < -2048) value = -2048;
    return value;
  endfunction

  // A slot is ready when its look-ahead has arrived or a pad or another segment follows it.
  // Arrivals are handled first, because a slot can be taken in the cycle it becomes ready.
  task automatic note_arrival();
    int idx = in_count;
    in_count++;
    for (int j = taken; j < idx; j++) begin
      if (!slot_is_ready[j]) begin
        if (slot_pad[idx] || slot_seg[idx] != slot_seg[j] || (idx - j) >= ahead_of(slot_s[j])) begin
          slot_is_ready[j] = 1'b1;
          slot_ready[j] = cycle;
        end
      end
    end
    if (slot_pad[idx]) begin
      slot_is_ready[idx] = 1'b1;
      slot_ready[idx] = cycle;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && in_valid) note_arrival();
    if (rst_n && mimo_take) begin
      automatic int idx = taken;
      int want[60];
      int lane0[60];
      if (idx >= in_count) begin
        fail("take without a waiting slot");
      end else begin
        takes_checked++;
        if (mimo_take_tag !== slot_tag[idx])
          fail($sformatf("take %0d: tag %02x, expected %02x", idx, mimo_take_tag, slot_tag[idx]));
        if (!slot_is_ready[idx]) fail($sformatf("take %0d before its window is complete", idx));
        else begin
          automatic
          longint
          due = (slot_ready[idx] > last_take_cycle + 1) ? slot_ready[idx] : last_take_cycle + 1;
          if (cycle != due) fail($sformatf("take %0d in cycle %0d, expected %0d", idx, cycle, due));
        end
        if (!slot_pad[idx]) regressor(idx, 0, lane0);
        else lane0 = '{default: 0};
        for (int k = 0; k < BNQ_NTAPS; k++)
        for (int p = 0; p < 2; p++)
        for (int c = 0; c < 2; c++) begin
          automatic int got = $signed(mimo_regr[((2*k+p)*2+c)*BNQ_AGC_W+:BNQ_AGC_W]);
          if (got != lane0[(k*2+p)*2+c])
            fail($sformatf(
                 "take %0d: regressor tap %0d pol %0d comp %0d is %0d, expected %0d",
                 idx,
                 k,
                 p,
                 c,
                 got,
                 lane0[(k*2+p)*2+c]
                 ));
        end
        if ($urandom_range(99, 0) < 30) begin
          for (int i = 0; i < 120; i++) taps_cur[i] = random_tap();
          adapt_taps <= pack_taps(taps_cur);
        end
        slot_taps[idx] = taps_cur;
        taken++;
        last_take_cycle = cycle;
      end
    end
  end

  // OUTPUT CHECK
  always @(posedge clk) begin
    if (rst_n && mimo_valid) begin
      automatic int idx = emitted;
      if (idx >= taken) begin
        fail("output slot without a take");
      end else begin
        automatic int want_sat = 0;
        automatic logic [BNQ_SYM_DATA_W-1:0] want = '0;
        slots_checked++;
        if (mimo_tag !== slot_tag[idx])
          fail($sformatf("slot %0d: tag %02x, expected %02x", idx, mimo_tag, slot_tag[idx]));
        if (!slot_pad[idx]) begin
          for (int lane = 0; lane < slot_s[idx]; lane++) begin
            int regr[60];
            int y[4];
            regressor(idx, lane, regr);
            want_sat += bnq_ref_mimo_symbol(slot_taps[idx], slot_ntaps[idx], regr, y);
            for (int q = 0; q < 2; q++)
            for (int c = 0; c < 2; c++)
            want[((2*lane+q)*2+c)*BNQ_MIMO_W+:BNQ_MIMO_W] = y[q*2+c][BNQ_MIMO_W-1:0];
            symbols_checked++;
          end
        end
        if (mimo_data !== want)
          fail($sformatf(
               "slot %0d (seg %0d pos %0d S %0d pad %0d): data %h, expected %h",
               idx,
               slot_seg[idx],
               slot_pos[idx],
               slot_s[idx],
               slot_pad[idx],
               mimo_data,
               want
               ));
        if (mimo_sat != want_sat)
          fail($sformatf("slot %0d: %0d clipped values, expected %0d", idx, mimo_sat, want_sat));
        sat_total += want_sat;
        outstanding[slot_tag[idx][BNQ_TAG_EPOCH]]--;
        emitted++;
      end
    end else if (rst_n && mimo_sat != 0) begin
      fail($sformatf("%0d clipped values reported without an output slot", mimo_sat));
    end
  end

  // TAKE TO OUTPUT DISTANCE
  longint take_cycles[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      take_cycles.delete();
    end else begin
      if (mimo_take) take_cycles.push_back(cycle);
      if (mimo_valid) begin
        if (take_cycles.size() == 0) fail("output without a take");
        else begin
          automatic longint took = take_cycles.pop_front();
          if (cycle - took != TakeToOutput)
            fail($sformatf(
                 "output %0d cycles after its take, expected %0d", cycle - took, TakeToOutput));
        end
      end
    end
  end

  // SETTINGS
  function automatic logic [BNQ_CFG_W-1:0] random_cfg(input int rate);
    logic [BNQ_CFG_W-1:0] cfg;
    for (int i = 0; i < BNQ_CFG_W; i++) cfg[i] = $urandom_range(1, 0);
    cfg[BNQ_CFG_RATE+:BNQ_RATE_W] = rate[1:0];
    cfg[BNQ_CFG_NTAPS+:4] = 4'(2 * $urandom_range(7, 1) + 1);
    return cfg;
  endfunction

  // STREAM DRIVER
  int seg_id;
  int epoch;
  int rate;

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      in_valid <= 1'b0;
      in_tag   <= $urandom();
      in_data  <= {10{$urandom()}};
    end
  endtask

  task automatic gap(input int kind);
    int roll = $urandom_range(99, 0);
    if (kind == 0) return;
    if (roll < 70) return;
    if (roll < 95) idle($urandom_range(2, 1));
    else idle($urandom_range(12, 3));
  endtask

  task automatic send_slot(input bit pad, input logic [BNQ_TAG_W-1:0] tag, input int s,
                           input int amp, input int gaps);
    logic [BNQ_IN_DATA_W-1:0] data = '0;
    gap(gaps);
    slot_pos.push_back(pad ? -1 : seg_len[seg_id] / (2 * s));
    if (!pad) begin
      for (int k = 0; k < 2 * s; k++) begin
        logic [GroupW-1:0] group;
        for (int part = 0; part < 4; part++) begin
          int value = int'($urandom_range(2 * amp, 0)) - amp;
          if (value > 511) value = 511;
          if (value < -512) value = -512;
          group[part*BNQ_AGC_W+:BNQ_AGC_W] = value[BNQ_AGC_W-1:0];
        end
        data[k*GroupW+:GroupW] = group;
        samples.push_back(group);
      end
      seg_len[seg_id] = seg_len[seg_id] + 2 * s;
    end
    slot_seg.push_back(seg_id);
    slot_pad.push_back(pad);
    slot_s.push_back(s);
    slot_ntaps.push_back(
        tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_NTAPS+:4] : csr_cfg0[BNQ_CFG_NTAPS+:4]);
    slot_tag.push_back(tag);
    slot_ready.push_back(0);
    slot_is_ready.push_back(1'b0);
    slot_taps.push_back('{default: 0});
    outstanding[tag[BNQ_TAG_EPOCH]]++;
    @(posedge clk);
    in_valid <= 1'b1;
    in_tag   <= tag;
    in_data  <= data;
  endtask

  task automatic run_stream();
    bit new_epoch = 1'b1;
    bit new_stream = 1'b1;
    int amp;
    int gaps;
    for (int segment = 0; segment < Segments; segment++) begin
      int beats;
      int s;
      bit ends_stream;
      bit first = 1'b1;
      if (new_epoch) begin
        epoch ^= 1;
        while (outstanding[epoch] != 0) idle(1);
        rate = $urandom_range(2, 0);
        if (epoch) csr_cfg1 = random_cfg(rate);
        else csr_cfg0 = random_cfg(rate);
        tap_amp = ($urandom_range(2, 0) == 0) ? 2047 : ($urandom_range(1, 0) ? 300 : 80);
      end
      s = 4 >> rate;
      seg_id++;
      seg_base[seg_id] = samples.size();
      seg_len[seg_id] = 0;
      amp = $urandom_range(1, 0) ? 511 : 200;
      gaps = $urandom_range(2, 0);
      beats = BNQ_MIN_STREAM + $urandom_range(20, 0);
      ends_stream = $urandom_range(1, 0);
      for (int beat = 0; beat < beats; beat++) begin
        for (int q = 0; q < 4 / s; q++) begin
          logic [BNQ_TAG_W-1:0] tag = '0;
          tag[BNQ_TAG_EPOCH] = epoch[0];
          tag[BNQ_TAG_SEG] = seg_id[0];
          tag[BNQ_TAG_BEAT] = (q == 0);
          tag[BNQ_TAG_SOF] = (q == 0) && (beat == 0);
          tag[BNQ_TAG_LAST] = ends_stream && (beat == beats - 1) && (q == 4 / s - 1);
          tag[BNQ_TAG_ESTART] = first && new_epoch;
          tag[BNQ_TAG_SSTART] = first && new_stream;
          send_slot(1'b0, tag, s, amp, gaps);
          first = 1'b0;
        end
      end
      if (ends_stream) begin
        for (int pad = 0; pad < Pads; pad++) begin
          logic [BNQ_TAG_W-1:0] tag = '0;
          tag[BNQ_TAG_PAD]   = 1'b1;
          tag[BNQ_TAG_EPOCH] = epoch[0];
          tag[BNQ_TAG_SEG]   = seg_id[0];
          send_slot(1'b1, tag, s, 0, gaps);
        end
        if ($urandom_range(3, 0) == 0) idle($urandom_range(30, 1));
      end
      new_stream = ends_stream;
      new_epoch  = ends_stream ? $urandom_range(1, 0) : 1'b1;
    end
    @(posedge clk);
    in_valid <= 1'b0;
  endtask

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail($sformatf("watchdog: no end after %0d cycles", WatchdogCycles));
    $display("TEST FAILED");
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // MAIN
  initial begin
    cycle = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_tag = '0;
    in_data = '0;
    csr_cfg0 = random_cfg(0);
    csr_cfg1 = random_cfg(0);
    epoch = 1;
    seg_id = 0;
    tap_amp = 2047;
    for (int i = 0; i < 120; i++) taps_cur[i] = random_tap();
    adapt_taps = pack_taps(taps_cur);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_stream();
    // Drain: the last slots of the last segment wait for look-ahead, so one more segment is sent
    // only to close it; the test ends when every recorded slot up to that segment has come out.
    begin
      automatic logic [BNQ_TAG_W-1:0] tag = '0;
      tag[BNQ_TAG_PAD]   = 1'b1;
      tag[BNQ_TAG_EPOCH] = epoch[0];
      tag[BNQ_TAG_SEG]   = seg_id[0];
      send_slot(1'b1, tag, 4 >> rate, 0, 0);
      @(posedge clk);
      in_valid <= 1'b0;
      while (emitted < slot_seg.size()) @(posedge clk);
    end
    repeat (10) @(posedge clk);
    if (taken != in_count || emitted != in_count)
      fail($sformatf("%0d slots in, %0d taken, %0d out", in_count, taken, emitted));
    if (symbols_checked == 0) fail("no symbol was checked");
    $display("slots %0d, takes %0d, symbols %0d, clipped values %0d", slots_checked, takes_checked,
             symbols_checked, sat_total);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

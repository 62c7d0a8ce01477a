module bnq_adapt_tb;

  timeunit 1ns; timeprecision 1ps;

  `include "bnq_defs.vh"

  // REFERENCE
  import "DPI-C" function chandle bnq_adapt_ref_new();
  import "DPI-C" function void bnq_adapt_ref_free(input chandle h);
  import "DPI-C" function void bnq_adapt_ref_cfg(
    input chandle h,
    input int parity,
    input bit [BNQ_CFG_W-1:0] bits,
    input int taps[120]
  );
  import "DPI-C" function void bnq_adapt_ref_slot(
    input chandle h,
    input int parity,
    input int new_seg,
    input int estart,
    input int first,
    input int x[32]
  );
  import "DPI-C" function void bnq_adapt_ref_close(input chandle h);
  import "DPI-C" function int bnq_adapt_ref_get(
    input chandle h,
    output int y[16],
    output int fb[4],
    output int sat[3]
  );
  import "DPI-C" function void bnq_adapt_ref_state(
    input chandle h,
    output int state[3]
  );
  import "DPI-C" function void bnq_adapt_ref_track_taps(input chandle h);
  import "DPI-C" function int bnq_adapt_ref_taps(
    input chandle h,
    output int taps[120]
  );
  import "DPI-C" function void bnq_adapt_ref_peaks(
    input chandle h,
    output longint peaks[8]
  );

  localparam int WatchdogCycles = 1000000;
  localparam int MaxReports = 20;
  localparam int Epochs = 13;
  localparam int FirstDd = 7;  // epochs from here on exercise DD and the singularity rebuild
  localparam int SingEpoch = 11;
  localparam int FrozenDd = 12;
  localparam int QpskAmp = 128;  // |y|^2 = CMA_R = 32768 at unit gain
  localparam int QamUnit = 64;  // 16QAM unit for DEC_SHIFT 6
  localparam int QamCmaR = 54067;  // E|s|^4 / E|s|^2 of 16QAM at that unit
  localparam int Qam64Unit = 32;  // 64QAM unit for DEC_SHIFT 5
  localparam int EarlySlots = 96;
  localparam int LateSlots = 600;
  localparam int LongEpochs = 8;
  localparam int OffsetWrap = 16384;  // data slots after which a 14-bit slot offset wraps
  localparam int EpochRecords = 64;
  localparam int SetHold = 64;  // cycles from the last MIMO output of a parity to a new set of it

  // DUT
  logic clk;
  logic rst_n;
  logic [BNQ_CFG_W-1:0] csr_cfg0;
  logic [BNQ_CFG_W-1:0] csr_cfg1;
  logic [BNQ_TAPS_W-1:0] csr_taps0;
  logic [BNQ_TAPS_W-1:0] csr_taps1;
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
  logic adapt_dd;
  logic adapt_sing;
  logic cpr_fb_valid;
  logic [BNQ_TAG_W-1:0] cpr_fb_tag;
  logic [BNQ_FB_W-1:0] cpr_fb_ref;
  logic [BNQ_SAT_CNT_W-1:0] adapt_sat_err;
  logic [BNQ_LOOP_CNT_W-1:0] adapt_sat_loop;

  bnq_mimo u_mimo (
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

  bnq_adapt u_adapt (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_cfg0      (csr_cfg0),
      .csr_cfg1      (csr_cfg1),
      .csr_taps0     (csr_taps0),
      .csr_taps1     (csr_taps1),
      .mimo_take     (mimo_take),
      .mimo_take_tag (mimo_take_tag),
      .mimo_regr     (mimo_regr),
      .mimo_valid    (mimo_valid),
      .mimo_tag      (mimo_tag),
      .mimo_data     (mimo_data),
      .cpr_fb_valid  (cpr_fb_valid),
      .cpr_fb_tag    (cpr_fb_tag),
      .cpr_fb_ref    (cpr_fb_ref),
      .adapt_taps    (adapt_taps),
      .adapt_dd      (adapt_dd),
      .adapt_sing    (adapt_sing),
      .adapt_sat_err (adapt_sat_err),
      .adapt_sat_loop(adapt_sat_loop)
  );

  // TEST STATE
  chandle ref_h;
  longint cycle;
  int errors;
  int reports;
  int slots_in;
  int slots_out;
  int symbols_checked;
  int outstanding[2];
  longint sat_mimo_want;
  longint sat_err_want;
  longint sat_err_got;
  longint sat_loop_want;
  longint sat_loop_got;
  int sing_got;
  int dd_rises;
  logic dd_seen;
  int fb_delay;
  bit long_run;
  bit main_run;
  bit edge_run;
  bit full_run;
  bit tap_check;
  bit random_gaps;
  longint set_free[2];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (reports < MaxReports) $error("cycle %0d: %s", cycle, message);
    reports++;
    if ($test$plusargs("STOP_ON_FAIL")) $fatal(1, "stopped at the first failed check");
  endtask

  // EXPECTED SLOTS
  // Pads are not in the reference, so the output check skips them after checking their zero data.
  bit slot_pad[$];
  int slot_s[$];
  int slot_epoch_idx[$];
  int slot_flags[$];  // place in its gradient block, for the edge counts
  int next_flags;

  // CONVERGENCE MEASURE
  // Mean distance of |y_X|^2 from the radius over the first and the last slots of each QPSK epoch.
  longint dist_sum[EpochRecords][2];
  int dist_n[EpochRecords][2];
  int epoch_len[EpochRecords];
  int epoch_seen[EpochRecords];
  int data_mismatches[EpochRecords];
  int first_mismatch[EpochRecords];  // data slot of the epoch
  bit epoch_measured[EpochRecords];

  // Slots whose error used RDE, to show that both QAM epochs switch inside the epoch.
  int rde_slots[EpochRecords];

  // DECISION FEEDBACK
  // Every output slot, pads included, returns its reference a fixed delay later, as carrier recovery
  // does. The reference values come from the model.
  longint fb_due[$];
  logic [BNQ_TAG_W-1:0] fb_tag_line[$];
  logic [BNQ_FB_W-1:0] fb_ref_line[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cpr_fb_valid <= 1'b0;
      cpr_fb_tag   <= '0;
      cpr_fb_ref   <= '0;
    end else if (fb_due.size() > 0 && fb_due[0] <= cycle) begin
      void'(fb_due.pop_front());
      cpr_fb_valid <= 1'b1;
      cpr_fb_tag   <= fb_tag_line.pop_front();
      cpr_fb_ref   <= fb_ref_line.pop_front();
    end else begin
      cpr_fb_valid <= 1'b0;
      cpr_fb_tag   <= $urandom();
      cpr_fb_ref   <= $urandom();
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      sat_err_got += adapt_sat_err;
      sat_loop_got += adapt_sat_loop;
      if (adapt_sing) sing_got++;
      if (adapt_dd && !dd_seen) dd_rises++;
      dd_seen <= adapt_dd;
    end
    if (rst_n && mimo_valid) begin
      if (slots_out >= slot_pad.size()) begin
        fail("output slot without an input slot");
      end else if (slot_pad[slots_out]) begin
        if (mimo_data !== '0) fail($sformatf("pad %0d: data is not zero", slots_out));
        if (mimo_sat != 0) fail($sformatf("pad %0d: clipped values reported", slots_out));
        fb_due.push_back(cycle + fb_delay);
        fb_tag_line.push_back(mimo_tag);
        fb_ref_line.push_back('0);
      end else begin
        automatic int y[16];
        automatic int fb[4];
        automatic int sat[3];
        automatic int ep = slot_epoch_idx[slots_out];
        if (bnq_adapt_ref_get(ref_h, y, fb, sat) == 0) begin
          fail($sformatf("slot %0d: the reference has no slot ready", slots_out));
        end else begin
          automatic logic [BNQ_SYM_DATA_W-1:0] want = '0;
          automatic logic [BNQ_FB_W-1:0] ref_bits;
          automatic int yr;
          automatic int yi;
          automatic int pos;
          for (int i = 0; i < 4; i++) ref_bits[i*BNQ_SYM_W+:BNQ_SYM_W] = fb[i][BNQ_SYM_W-1:0];
          fb_due.push_back(cycle + fb_delay);
          fb_tag_line.push_back(mimo_tag);
          fb_ref_line.push_back(ref_bits);
          for (int i = 0; i < 4 * slot_s[slots_out]; i++)
          want[i*BNQ_MIMO_W+:BNQ_MIMO_W] = y[i][BNQ_MIMO_W-1:0];
          if (mimo_data !== want) begin
            fail($sformatf("slot %0d: data %h, expected %h", slots_out, mimo_data, want));
            if (data_mismatches[ep] == 0) first_mismatch[ep] = epoch_seen[ep];
            data_mismatches[ep]++;
          end
          if (mimo_sat != sat[0])
            fail($sformatf(
                 "slot %0d: %0d clipped MIMO values, expected %0d", slots_out, mimo_sat, sat[0]));
          sat_mimo_want += sat[0];
          sat_err_want += sat[1];
          sat_loop_want += sat[2];
          symbols_checked += slot_s[slots_out];
          if (epoch_measured[ep]) begin
            yr  = y[0];
            yi  = y[1];
            pos = epoch_seen[ep];
            if (pos < EarlySlots) begin
              dist_sum[ep][0] += (yr * yr + yi * yi > 32768) ? yr * yr + yi * yi - 32768 : 32768 - yr * yr - yi * yi;
              dist_n[ep][0]++;
            end else if (pos >= epoch_len[ep] - LateSlots) begin
              dist_sum[ep][1] += (yr * yr + yi * yi > 32768) ? yr * yr + yi * yi - 32768 : 32768 - yr * yr - yi * yi;
              dist_n[ep][1]++;
            end
          end
          epoch_seen[ep]++;
          if (u_adapt.adapt_out_rde) rde_slots[ep]++;
        end
      end
      outstanding[mimo_tag[BNQ_TAG_EPOCH]]--;
      slots_out++;
    end
  end

  // BLOCK EDGES AT THE MIMO OUTPUT
  // Without DD.EN a slot enters the error pipeline in its mimo_valid cycle, so the gaps and pads seen
  // here are those that the block sums see.
  localparam int FlagFirst = 1;  // first slot of a block after the epoch's first
  localparam int FlagLast = 2;
  localparam int FlagStart = 4;  // first slot of an epoch
  localparam int FlagCut = 8;  // epoch start that ends a partial block
  localparam int FlagRestart = 16;
  localparam int FlagShort = 32;  // block of 32 slots
  localparam int DrainGap = 16;  // idle cycles that empty the gradient pipeline
  typedef enum int {
    EdgeFirstGap,
    EdgeFirstDrain,
    EdgeFirstPad,
    EdgeMidGap,
    EdgeMidPad,
    EdgeLastGap,
    EdgeLastPad,
    EdgeCutRestart,
    EdgeCutKeep,
    EdgeCutPad,
    EdgeKinds
  } edge_kind_t;
  int edge_count[EdgeKinds];
  int flags_out;
  int idle_before;
  bit pad_before;
  int run_slots;  // data slots of 32-slot blocks in a row without a gap or pad
  int run_best;

  function automatic void count_edge(input int flags, input int idle, input bit pad);
    bit gap = idle > 0;
    bit clean = !gap && !pad;
    if (flags & FlagStart) begin
      if (flags & FlagCut) begin
        if (pad) edge_count[EdgeCutPad]++;
        else if (clean && (flags & FlagRestart)) edge_count[EdgeCutRestart]++;
        else if (clean) edge_count[EdgeCutKeep]++;
      end
    end else if (flags & FlagFirst) begin
      if (pad) edge_count[EdgeFirstPad]++;
      if (idle >= DrainGap) edge_count[EdgeFirstDrain]++;
      else if (gap) edge_count[EdgeFirstGap]++;
    end else if (flags & FlagLast) begin
      if (pad) edge_count[EdgeLastPad]++;
      if (gap) edge_count[EdgeLastGap]++;
    end else begin
      if (pad) edge_count[EdgeMidPad]++;
      if (gap) edge_count[EdgeMidGap]++;
    end
    run_slots = (clean && (flags & FlagShort)) ? run_slots + 1 : 0;
    if (run_slots > run_best) run_best = run_slots;
  endfunction

  // TAPS AT EVERY DATA-SLOT TAKE
  // The multiply of a slot taken in cycle t uses adapt_taps of cycle t+1, which is checked against
  // the model's taps for that slot inside the NTAPS window.
  bit take_data_q;
  int taps_checked;

  task automatic check_taps();
    int want[120];
    int ntaps = bnq_adapt_ref_taps(ref_h, want);
    int wrong = 0;
    string first;
    if (ntaps <= 0) begin
      fail(ntaps == 0 ? "take of a data slot that the model has not reached"
                      : "model tap record overflowed");
      return;
    end
    for (int f = 0; f < 4; f++)
    for (int k = 0; k < BNQ_NTAPS; k++) begin
      if (k - BNQ_TAP_CENTER > (ntaps - 1) / 2 || BNQ_TAP_CENTER - k > (ntaps - 1) / 2) continue;
      for (int c = 0; c < 2; c++) begin
        logic signed [BNQ_TAP_W-1:0] got = adapt_taps[((BNQ_NTAPS*f+k)*2+c)*BNQ_TAP_W+:BNQ_TAP_W];
        if (got != want[(f*BNQ_NTAPS+k)*2+c]) begin
          if (wrong == 0)
            first = $sformatf("filter %0d tap %0d %s %0d, expected %0d", f, k, c ? "Q" : "I", got,
                              want[(f*BNQ_NTAPS+k)*2+c]);
          wrong++;
        end
      end
    end
    if (wrong != 0) fail($sformatf("take %0d: %0d taps differ, %s", taps_checked, wrong, first));
    taps_checked++;
  endtask

  // STIMULUS
  int model_dd[Epochs];
  int model_sing[Epochs];
  int epoch;
  int seg_id;
  int rate;
  bit first_slot;
  int cur_epoch_idx;
  int taps_reg[120];
  real theta;
  real phase;
  int sym_prev[2][2];
  int fmt;

  function automatic logic [BNQ_TAPS_W-1:0] pack_taps(input int taps[120]);
    logic [BNQ_TAPS_W-1:0] packed_taps;
    for (int i = 0; i < 120; i++) packed_taps[i*BNQ_TAP_W+:BNQ_TAP_W] = taps[i][BNQ_TAP_W-1:0];
    return packed_taps;
  endfunction

  function automatic int clip10(input real v);
    int value = $rtoi(v >= 0.0 ? v + 0.5 : v - 0.5);
    if (value > 511) value = 511;
    if (value < -512) value = -512;
    return value;
  endfunction

  function automatic int level(input int fmt_code);
    if (fmt_code == 0) return $urandom_range(1, 0) ? QpskAmp : -QpskAmp;
    if (fmt_code == 1) return (2 * int'($urandom_range(3, 0)) - 3) * QamUnit;
    return (2 * int'($urandom_range(7, 0)) - 7) * Qam64Unit;
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      in_valid <= 1'b0;
      in_tag   <= $urandom();
    end
  endtask

  // A slot of 2S samples at two samples per symbol, after a polarization rotation by theta and a
  // common phase. Odd samples sit halfway between symbols.
  task automatic send_data(input int s, input logic [BNQ_TAG_W-1:0] tag, input bit new_seg,
                           input bit estart);
    int x[32];
    int sym[2][2];
    x = '{default: 0};
    for (int k = 0; k < 2 * s; k++) begin
      int raw[2][2];
      if (k % 2 == 0) begin
        for (int p = 0; p < 2; p++) begin
          sym[p][0] = level(fmt);
          sym[p][1] = level(fmt);
        end
        for (int p = 0; p < 2; p++) for (int c = 0; c < 2; c++) raw[p][c] = sym[p][c];
        sym_prev = sym;
      end else begin
        for (int p = 0; p < 2; p++) for (int c = 0; c < 2; c++) raw[p][c] = sym_prev[p][c] / 2;
      end
      for (int p = 0; p < 2; p++) begin
        real mr = (p == 0) ? $cos(
            theta
        ) * raw[0][0] - $sin(
            theta
        ) * raw[1][0] : $sin(
            theta
        ) * raw[0][0] + $cos(
            theta
        ) * raw[1][0];
        real mi = (p == 0) ? $cos(
            theta
        ) * raw[0][1] - $sin(
            theta
        ) * raw[1][1] : $sin(
            theta
        ) * raw[0][1] + $cos(
            theta
        ) * raw[1][1];
        int vr = clip10($cos(phase) * mr - $sin(phase) * mi);
        int vi = clip10($sin(phase) * mr + $cos(phase) * mi);
        x[(k*2+p)*2] = vr;
        x[(k*2+p)*2+1] = vi;
      end
    end
    send_samples(s, tag, new_seg, estart, x);
  endtask

  // x holds [sample][pol][comp] for the 2S samples of the slot.
  task automatic send_samples(input int s, input logic [BNQ_TAG_W-1:0] tag, input bit new_seg,
                              input bit estart, input int x[32]);
    logic [BNQ_IN_DATA_W-1:0] data = '0;
    for (int i = 0; i < 8 * s; i++) data[i*BNQ_AGC_W+:BNQ_AGC_W] = x[i][BNQ_AGC_W-1:0];
    bnq_adapt_ref_slot(ref_h, epoch, new_seg, estart, first_slot, x);
    first_slot = 1'b0;
    slot_pad.push_back(1'b0);
    slot_s.push_back(s);
    slot_epoch_idx.push_back(cur_epoch_idx);
    slot_flags.push_back(next_flags);
    next_flags = 0;
    outstanding[epoch]++;
    if (random_gaps && $urandom_range(9, 0) == 0) idle($urandom_range(3, 1));
    @(posedge clk);
    in_valid <= 1'b1;
    in_tag   <= tag;
    in_data  <= data;
  endtask

  task automatic send_pad(input int s, input logic [BNQ_TAG_W-1:0] tag);
    slot_pad.push_back(1'b1);
    slot_s.push_back(s);
    slot_epoch_idx.push_back(cur_epoch_idx);
    slot_flags.push_back(0);
    outstanding[epoch]++;
    @(posedge clk);
    in_valid <= 1'b1;
    in_tag   <= tag;
    in_data  <= '0;
  endtask

  function automatic logic [BNQ_TAG_W-1:0] pad_tag();
    logic [BNQ_TAG_W-1:0] tag = '0;
    tag[BNQ_TAG_PAD]   = 1'b1;
    tag[BNQ_TAG_EPOCH] = epoch[0];
    tag[BNQ_TAG_SEG]   = seg_id[0];
    return tag;
  endfunction

  // stimulus end, one pad slot
  task automatic send_last_pad();
    bnq_adapt_ref_close(ref_h);
    send_pad(4 >> rate, pad_tag());
    @(posedge clk);
    in_valid <= 1'b0;
  endtask

  // The first epoch starts from the reset taps and ends on a block boundary. Later epochs change the
  // mode, the block length and the step, with or without RESTART, and one of them is frozen.
  function automatic logic [BNQ_CFG_W-1:0] epoch_cfg(input int idx, input int rate_code,
                                                     input int fmt_code, input bit restart);
    logic [BNQ_CFG_W-1:0] cfg = '0;
    cfg[BNQ_CFG_RATE+:2] = rate_code[1:0];
    cfg[BNQ_CFG_FMT+:2] = fmt_code[1:0];
    cfg[BNQ_CFG_NTAPS+:4] = 4'd15;
    cfg[BNQ_CFG_ADAPT_EN] = (idx != 3);
    cfg[BNQ_CFG_ADAPT_BLK+:3] = 3'($urandom_range(2, 0));
    cfg[BNQ_CFG_MU_CMA+:5] = 5'($urandom_range(2, 0));
    cfg[BNQ_CFG_MU_DD+:5] = 5'd20;
    cfg[BNQ_CFG_CMA_R+:24] = 24'd32768;
    cfg[BNQ_CFG_DEC_SHIFT+:4] = (fmt_code == 0) ? 4'd7 : 4'd6;
    cfg[BNQ_CFG_RESTART] = restart;
    // The QAM epochs run short blocks, so the switch to RDE falls inside them. The second one keeps
    // the block count of the first, without RESTART, and switches only because of it.
    if (fmt_code != 0) begin
      cfg[BNQ_CFG_ADAPT_BLK+:3] = 3'd0;
      cfg[BNQ_CFG_CMA_R+:24] = 24'(QamCmaR);
      cfg[BNQ_CFG_CMA_BLOCKS+:4] = restart ? 4'd1 : 4'd4;
    end
    // DD epochs run blocks of 128 or 256 slots and switch after a few quiet blocks. QAM starts on RDE
    // at once. The last one is frozen, so it must never switch.
    if (idx >= FirstDd && idx != SingEpoch) begin
      cfg[BNQ_CFG_ADAPT_BLK+:3] = 3'($urandom_range(3, 2));
      cfg[BNQ_CFG_MU_DD+:5] = 5'($urandom_range(3, 1));
      cfg[BNQ_CFG_MU_CMA+:5] =
          5'($urandom_range(2, 0) + 2 * fmt_code);  // blind errors grow as DEC_SHIFT falls
      cfg[BNQ_CFG_DD_EN] = 1'b1;
      cfg[BNQ_CFG_DD_HOLD+:4] = 4'($urandom_range(3, 1));
      cfg[BNQ_CFG_DD_THR+:16] = 16'(fmt_code == 0 ? 3000 : fmt_code == 1 ? 1200 : 2500);
      cfg[BNQ_CFG_CMA_BLOCKS+:4] = 4'd0;
      cfg[BNQ_CFG_ADAPT_EN] = (idx != FrozenDd);
      if (fmt_code == 2) begin
        cfg[BNQ_CFG_DEC_SHIFT+:4] = 4'd5;
        cfg[BNQ_CFG_CMA_R+:24] = 24'd44032;  // E|s|^4 / E|s|^2 of 64QAM at that unit
      end
    end
    // The singularity epoch starts with both outputs on the X tributary and takes tiny steps, so the
    // first block end finds the lock and rebuilds the Y taps.
    if (idx == SingEpoch) begin
      cfg[BNQ_CFG_MU_CMA+:5] = 5'd20;
      cfg[BNQ_CFG_SING_EN] = 1'b1;
      cfg[BNQ_CFG_SING_THR+:4] = 4'd14;
    end
    return cfg;
  endfunction

  task automatic run();
    for (int idx = 0; idx < Epochs; idx++) begin
      logic [BNQ_CFG_W-1:0] cfg;
      bit restart = (idx == 0) || (idx == 2) || (idx == 4) || (idx == 6) || (idx >= FirstDd && idx != 9);
      bit ends_stream = (idx == 1) || (idx == 3);
      int slots;
      int s;
      bit new_seg = 1'b1;
      bit estart = 1'b1;
      epoch ^= 1;
      while (outstanding[epoch] != 0) idle(1);
      // The singularity epoch follows a DD epoch in the same stream, so the DD epoch's last slots still
      // wait for their decisions when it starts and it leaves out its first 128 slots.
      rate = (idx == 0) ? 0 : $urandom_range(2, 0);
      fmt = (idx == 4 || idx == 5 || idx == 8 || idx == 9) ? 1 : (idx == 10) ? 2 : 0;
      s = 4 >> rate;
      cur_epoch_idx = idx;
      $display("cycle %0d: epoch %0d starts, %0d slots out of %0d", cycle, idx, slots_out,
               slot_pad.size());
      cfg = epoch_cfg(idx, rate, fmt, restart);
      if (idx == 2) begin
        for (int i = 0; i < 120; i++) taps_reg[i] = 0;
        taps_reg[(0*15+7)*2]   = 900;
        taps_reg[(3*15+7)*2]   = 900;
        taps_reg[(1*15+7)*2+1] = 200;
        taps_reg[(2*15+7)*2+1] = -200;
      end
      // The last epoch starts from oversized taps with the largest step, so every clip and clamp is used.
      if (idx == 6) begin
        taps_reg[(0*15+7)*2] = 2000;
        taps_reg[(1*15+7)*2] = 1500;
        taps_reg[(2*15+7)*2] = -1500;
        taps_reg[(3*15+7)*2] = 2000;
        cfg[BNQ_CFG_MU_CMA+:5] = 5'd0;
        cfg[BNQ_CFG_ADAPT_BLK+:3] = 3'd2;
      end
      if (idx >= FirstDd) begin
        for (int i = 0; i < 120; i++) taps_reg[i] = 0;
        taps_reg[(0*15+7)*2] = 1024;
        taps_reg[(3*15+7)*2] = 1024;
      end
      // X taps near -2048 make the rebuilt Y taps clamp.
      if (idx == SingEpoch) begin
        for (int i = 0; i < 120; i++) taps_reg[i] = 0;
        taps_reg[(0*15+7)*2]   = 700;
        taps_reg[(0*15+7)*2+1] = -2048;
        taps_reg[(1*15+7)*2]   = -2048;
        taps_reg[(1*15+6)*2+1] = 300;
        taps_reg[(2*15+7)*2]   = 700;
        taps_reg[(2*15+7)*2+1] = -2048;
        taps_reg[(3*15+7)*2]   = -2048;
        taps_reg[(3*15+6)*2+1] = 300;
      end
      write_set(cfg);
      theta = (idx >= FirstDd) ? 0.05 * (idx - FirstDd + 1) : 0.15 + 0.1 * idx;
      phase = (idx >= FirstDd) ? 0.0 : 0.3 * idx;  // the stand-in DD reference has no phase recovery
      slots = (idx == 0) ? 3968 : (idx == 2) ? 4000 : 1200 + $urandom_range(800, 0);
      epoch_len[idx] = slots;
      epoch_measured[idx] = (fmt == 0) && cfg[BNQ_CFG_ADAPT_EN] && restart && (idx < 6);
      seg_id++;
      for (int j = 0; j < slots; j++) begin
        logic [BNQ_TAG_W-1:0] tag = '0;
        tag[BNQ_TAG_EPOCH] = epoch[0];
        tag[BNQ_TAG_SEG] = seg_id[0];
        tag[BNQ_TAG_BEAT] = (j % (4 / s) == 0);
        tag[BNQ_TAG_ESTART] = estart;
        tag[BNQ_TAG_SSTART] = new_seg && (idx == 0 || ends_stream);
        tag[BNQ_TAG_LAST] = ends_stream && (j == slots - 1);
        send_data(s, tag, new_seg, estart);
        new_seg = 1'b0;
        estart  = 1'b0;
      end
      // The model runs a few slots behind, which is close enough to tell whether DD started.
      if (idx >= FirstDd) begin
        automatic int state[3];
        bnq_adapt_ref_state(ref_h, state);
        model_dd[idx]   = state[0];
        model_sing[idx] = state[1];
      end
      if (ends_stream) begin
        bnq_adapt_ref_close(ref_h);
        for (int pad = 0; pad < BNQ_PADS; pad++) send_pad(s, pad_tag());
      end
    end
    send_last_pad();
  endtask

  // LONG EPOCHS AFTER DD
  // Each DD epoch is followed by a 16QAM epoch without DD.EN that runs for more than 2^14 data slots,
  // so a slot offset of 14 bits wraps inside it. The ones with RESTART move from CMA to RDE early, so
  // a second start of the adaptation would show as a return to CMA. The others stay on CMA, whose
  // gradient moves the taps at every block.
  localparam bit LongRestart[LongEpochs] = '{0, 1, 0, 0, 0, 1, 0, 0};
  localparam int LongBlk[LongEpochs] = '{2, 2, 3, 2, 2, 3, 3, 3};  // ADAPT_BLK
  int long_slots[LongEpochs];
  logic [BNQ_CFG_W-1:0] long_cfgs[LongEpochs];

  function automatic int left_out(input int blk);
    return (blk == 256) ? 256 : 128;
  endfunction

  function automatic logic [BNQ_CFG_W-1:0] long_cfg(input int idx, input int rate_code);
    logic [BNQ_CFG_W-1:0] cfg = '0;
    cfg[BNQ_CFG_RATE+:2] = rate_code[1:0];
    cfg[BNQ_CFG_NTAPS+:4] = 4'd15;
    cfg[BNQ_CFG_ADAPT_EN] = 1'b1;
    cfg[BNQ_CFG_ADAPT_BLK+:3] = 3'(LongBlk[idx]);
    if (idx % 2 == 0) begin
      cfg[BNQ_CFG_MU_CMA+:5] = 5'($urandom_range(2, 0));
      cfg[BNQ_CFG_MU_DD+:5] = 5'($urandom_range(3, 1));
      cfg[BNQ_CFG_CMA_R+:24] = 24'd32768;
      cfg[BNQ_CFG_DEC_SHIFT+:4] = 4'd7;
      cfg[BNQ_CFG_DD_EN] = 1'b1;
      cfg[BNQ_CFG_DD_HOLD+:4] = 4'($urandom_range(3, 1));
      cfg[BNQ_CFG_DD_THR+:16] = 16'd3000;
      cfg[BNQ_CFG_RESTART] = 1'b1;
    end else begin
      cfg[BNQ_CFG_FMT+:2] = 2'd1;
      cfg[BNQ_CFG_MU_CMA+:5] = 5'(LongBlk[idx]);  // the step per slot of a 32-slot block at MU_CMA 0
      cfg[BNQ_CFG_MU_DD+:5] = 5'd20;
      cfg[BNQ_CFG_CMA_R+:24] = 24'(QamCmaR);
      cfg[BNQ_CFG_DEC_SHIFT+:4] = 4'd6;
      cfg[BNQ_CFG_RESTART] = LongRestart[idx];
      cfg[BNQ_CFG_CMA_BLOCKS+:4] = LongRestart[idx] ? 4'd1 : 4'd15;
    end
    return cfg;
  endfunction

  task automatic run_long();
    for (int idx = 0; idx < LongEpochs; idx++) begin
      logic [BNQ_CFG_W-1:0] cfg;
      int blk = 1 << (LongBlk[idx] + 5);
      bit new_seg = 1'b1;
      bit estart = 1'b1;
      epoch ^= 1;
      while (outstanding[epoch] != 0) idle(1);
      rate = $urandom_range(2, 0);
      fmt = idx % 2;
      cur_epoch_idx = idx;
      $display("cycle %0d: epoch %0d starts, %0d slots out of %0d", cycle, idx, slots_out,
               slot_pad.size());
      cfg = long_cfg(idx, rate);
      long_cfgs[idx] = cfg;
      if (cfg[BNQ_CFG_RESTART]) begin
        for (int i = 0; i < 120; i++) taps_reg[i] = 0;
        taps_reg[(0*15+7)*2] = 1024;
        taps_reg[(3*15+7)*2] = 1024;
      end
      write_set(cfg);
      theta = 0.05 * (idx + 1);
      phase = (idx % 2 == 0) ? 0.0 : 0.4;
      // The first update after the wrap lands two blocks after the first block left in.
      long_slots[idx] = (idx % 2 == 0) ? 2000 : OffsetWrap + left_out(blk) + 3 * blk;
      epoch_len[idx] = long_slots[idx];
      seg_id++;
      for (int j = 0; j < long_slots[idx]; j++) begin
        logic [BNQ_TAG_W-1:0] tag = '0;
        tag[BNQ_TAG_EPOCH] = epoch[0];
        tag[BNQ_TAG_SEG] = seg_id[0];
        tag[BNQ_TAG_BEAT] = (j % (1 << rate) == 0);
        tag[BNQ_TAG_ESTART] = estart;
        tag[BNQ_TAG_SSTART] = new_seg && (idx == 0);
        send_data(4 >> rate, tag, new_seg, estart);
        new_seg = 1'b0;
        estart  = 1'b0;
      end
      begin
        automatic int state[3];
        bnq_adapt_ref_state(ref_h, state);
        model_dd[idx] = state[0];
      end
    end
    send_last_pad();
  endtask

  // The stimulus must reach the case: every long epoch follows a DD epoch that reached DD, adapts
  // without DD.EN, and has its slots checked past the first update after the wrap.
  task automatic check_long();
    for (int idx = 0; idx < LongEpochs; idx++) begin
      automatic int blk = 1 << (LongBlk[idx] + 5);
      automatic int reach = OffsetWrap + left_out(blk) + 2 * blk;
      automatic int rde_want = LongRestart[idx] ? long_slots[idx] - left_out(blk) - 16 * blk : 0;
      $display("epoch %0d: %0d slots checked, block %0d, RESTART %0d, DD.EN %0d, model DD mode %0d",
               idx, epoch_seen[idx], blk, long_cfgs[idx][BNQ_CFG_RESTART],
               long_cfgs[idx][BNQ_CFG_DD_EN], model_dd[idx]);
      if (data_mismatches[idx] != 0)
        $display("epoch %0d: %0d slots differ from the model, the first at data slot %0d of the epoch",
                 idx, data_mismatches[idx], first_mismatch[idx]);
      if (idx % 2 == 0) begin
        if (model_dd[idx] == 0) fail($sformatf("epoch %0d: the stimulus never reached DD", idx));
      end else begin
        if (!long_cfgs[idx-1][BNQ_CFG_DD_EN] || long_cfgs[idx][BNQ_CFG_DD_EN] ||
            !long_cfgs[idx][BNQ_CFG_ADAPT_EN])
          fail($sformatf("epoch %0d: not an adapting epoch without DD.EN after one with it", idx));
        if (epoch_seen[idx] <= reach)
          fail($sformatf("epoch %0d: %0d slots checked, %0d needed", idx, epoch_seen[idx], reach + 1));
        // RDE starts 16 blocks after the first block left in, or never when CMA_BLOCKS is 15.
        $display("epoch %0d: %0d slots with RDE, expected %0d", idx, rde_slots[idx], rde_want);
        if (rde_slots[idx] != rde_want)
          fail($sformatf("epoch %0d: %0d slots with RDE, expected %0d", idx, rde_slots[idx], rde_want));
      end
    end
    begin
      automatic int with_restart = 0;
      automatic int without_restart = 0;
      for (int idx = 1; idx < LongEpochs; idx += 2)
        if (long_cfgs[idx][BNQ_CFG_RESTART]) with_restart++;
        else without_restart++;
      if (with_restart == 0 || without_restart == 0)
        fail("the long epochs do not cover both settings of RESTART");
    end
  endtask

  // SETTINGS OF A NEW EPOCH
  // The unit reads settings of a slot up to stage 11 and during the singularity check, so a set is
  // written only after every slot of its parity has left the MIMO and SetHold cycles have passed.
  task automatic start_epoch(input logic [BNQ_CFG_W-1:0] cfg);
    while (outstanding[epoch] != 0 || cycle < set_free[epoch]) idle(1);
    write_set(cfg);
  endtask

  // The settings set of the current parity, with taps_reg, in the unit and the model
  task automatic write_set(input logic [BNQ_CFG_W-1:0] cfg);
    if (epoch) begin
      csr_cfg1  = cfg;
      csr_taps1 = pack_taps(taps_reg);
    end else begin
      csr_cfg0  = cfg;
      csr_taps0 = pack_taps(taps_reg);
    end
    bnq_adapt_ref_cfg(ref_h, epoch, cfg, taps_reg);
  endtask

  function automatic logic [BNQ_TAG_W-1:0] data_tag(input int j, input int per_beat, input bit estart,
                                                    input bit sstart, input bit last);
    logic [BNQ_TAG_W-1:0] tag = '0;
    tag[BNQ_TAG_EPOCH]  = epoch[0];
    tag[BNQ_TAG_SEG]    = seg_id[0];
    tag[BNQ_TAG_BEAT]   = (j % per_beat == 0);
    tag[BNQ_TAG_SOF]    = estart;
    tag[BNQ_TAG_ESTART] = estart;
    tag[BNQ_TAG_SSTART] = sstart;
    tag[BNQ_TAG_LAST]   = last;
    return tag;
  endfunction

  // stream end after the current slot, then the pads
  task automatic end_stream(input int s, input int pads);
    bnq_adapt_ref_close(ref_h);
    for (int pad = 0; pad < pads; pad++) send_pad(s, pad_tag());
    seg_id++;
  endtask

  // BLOCK EDGES
  // QPSK epochs of 32-slot blocks, a few of 64, with the largest steps. Gaps fall mostly at the first,
  // second, middle and last slot of a block. Streams end inside an epoch, before the first or last
  // slot of a block or in its middle, and a new stream of the same epoch follows the pads. Epochs end
  // after a partial block, with and without RESTART, and the next block follows at once.
  // A tap shows bits 27:16 of its accumulator, so an error of a few units in a block sum shows only
  // once the accumulator crosses a multiple of 2^16 on one side and not on the other, which is about
  // as likely as the error over 2^16 in each block. The second half of the epochs therefore never
  // reloads the taps, so that such errors add up over some 2600 blocks.
  localparam int EdgeEpochs = 400;
  localparam int LongRunEpoch = 1;  // 1000 blocks of 32 slots without a gap
  localparam int EdgeMinimum = 20;  // cases of each kind the run must reach
  localparam int EdgeGaps[9] = '{1, 2, 3, 4, 6, 9, 14, 20, 33};
  localparam int EdgePads[8] = '{0, 1, 2, 3, 5, 9, 17, 40};

  task automatic gap_before(input int centre, input int blk);
    int rel = ((centre % blk) + blk) % blk;
    if ((rel == 0 || rel == 1 || rel == blk / 2 || rel == blk - 1) && $urandom_range(2, 0) == 0)
      idle(EdgeGaps[$urandom_range(8, 0)]);
    else if ($urandom_range(19, 0) == 0) idle($urandom_range(3, 1));
  endtask

  task automatic run_edges();
    bit prev_cut = 1'b0;
    bit sstart = 1'b1;
    for (int idx = 0; idx < EdgeEpochs; idx++) begin
      logic [BNQ_CFG_W-1:0] cfg = '0;
      bit short_epoch = (idx % 9 == 8);
      bit restart = (idx == 0) || (idx < EdgeEpochs / 2 && $urandom_range(1, 0));
      bit ends_stream = (idx != LongRunEpoch) && $urandom_range(2, 0) == 0;
      int blk_code = (idx % 7 == 6) ? 1 : 0;
      int blk = 32 << blk_code;
      int per_beat;
      int s;
      int look;
      int slots;
      int cut;
      int breaks[$];
      epoch ^= 1;
      rate = (idx % 4 == 3 && !short_epoch) ? $urandom_range(2, 1) : 0;
      per_beat = 1 << rate;
      s = 4 >> rate;
      look = rate + 1;
      fmt = 0;
      cur_epoch_idx = idx % EpochRecords;

      // length, cut and stream ends
      if (short_epoch) begin
        slots = 16 + $urandom_range(15, 0);  // ends inside its first block
      end else begin
        case ($urandom_range(4, 0))
          0: cut = 0;
          1: cut = per_beat;
          2: cut = 2 * per_beat;
          3: cut = blk / 2;
          default: cut = blk - per_beat;
        endcase
        slots = ((idx == LongRunEpoch) ? 1000 : $urandom_range(24, 2)) * blk + cut;
      end
      if (idx != LongRunEpoch && !short_epoch) begin
        repeat ($urandom_range(3, 0)) begin
          int b = $urandom_range(slots / blk - 1, 1);
          int at;
          bit near = 1'b0;
          case ($urandom_range(2, 0))
            0: at = b * blk;
            1: at = b * blk + blk / 2;
            default: at = b * blk + blk - per_beat;
          endcase
          foreach (breaks[i])
          if (at - breaks[i] < 16 * per_beat && breaks[i] - at < 16 * per_beat) near = 1'b1;
          if (!near && at >= 16 * per_beat && slots - at >= 16 * per_beat) breaks.push_back(at);
        end
      end

      cfg[BNQ_CFG_RATE+:2] = rate[1:0];
      cfg[BNQ_CFG_NTAPS+:4] = 4'd15;
      cfg[BNQ_CFG_ADAPT_EN] = 1'b1;
      cfg[BNQ_CFG_ADAPT_BLK+:3] = 3'(blk_code);
      cfg[BNQ_CFG_MU_CMA+:5] = 5'(blk_code);  // B / 2^MU_CMA of 32
      cfg[BNQ_CFG_MU_DD+:5] = 5'd20;
      cfg[BNQ_CFG_CMA_R+:24] = 24'd32768;
      cfg[BNQ_CFG_DEC_SHIFT+:4] = 4'd7;
      cfg[BNQ_CFG_RESTART] = restart;
      if (restart) begin
        for (int i = 0; i < 120; i++) taps_reg[i] = $urandom_range(40, 0) - 20;
        taps_reg[(0*15+7)*2] = 1024;
        taps_reg[(3*15+7)*2] = 1024;
      end
      $display("cycle %0d: epoch %0d starts, block %0d, rate %0d, %0d slots, RESTART %0d, %0d breaks",
               cycle, idx, blk, rate, slots, restart, breaks.size());
      start_epoch(cfg);
      theta = 0.1 * idx;
      phase = 0.3 * idx;
      if (!sstart) seg_id++;  // a stream end has already opened the segment

      for (int j = 0; j < slots; j++) begin
        bit last = (j == slots - 1) ? ends_stream : 1'b0;
        foreach (breaks[i]) if (j == breaks[i] - 1) last = 1'b1;
        if (idx != LongRunEpoch) gap_before(j - look, blk);
        next_flags = (blk == 32) ? FlagShort : 0;
        if (restart) next_flags |= FlagRestart;
        if (j == 0) next_flags |= FlagStart | (prev_cut ? FlagCut : 0);
        else if (j % blk == 0) next_flags |= FlagFirst;
        if (j % blk == blk - 1) next_flags |= FlagLast;
        send_data(s, data_tag(j, per_beat, j == 0, sstart, last), sstart || j == 0, j == 0);
        sstart = 1'b0;
        if (last) begin
          end_stream(s, EdgePads[$urandom_range(7, 0)]);
          sstart = 1'b1;
        end
      end
      prev_cut = (slots % blk != 0);
    end
    send_last_pad();
  endtask

  task automatic check_edges();
    string names[EdgeKinds] = '{
        "first slot after a gap",
        "first slot after a drained pipeline",
        "first slot after pads",
        "middle slot after a gap",
        "middle slot after pads",
        "last slot after a gap",
        "last slot after pads",
        "epoch start at once after a partial block, RESTART",
        "epoch start at once after a partial block, no RESTART",
        "epoch start after pads and a partial block"
    };
    for (int kind = 0; kind < EdgeKinds; kind++) begin
      $display("%0d blocks with %s", edge_count[kind], names[kind]);
      if (edge_count[kind] < EdgeMinimum)
        fail($sformatf("%0d blocks with %s, %0d needed", edge_count[kind], names[kind], EdgeMinimum));
    end
    $display("%0d slots of 32-slot blocks in a row without a gap or pad", run_best);
    if (run_best < 100 * 32)
      fail($sformatf("longest run of 32-slot blocks %0d slots, %0d needed", run_best, 100 * 32));
  endtask

  // FULL SCALE
  // Blocks of 256 slots with samples at or next to -512 and 511. A huge CMA_R saturates the error of
  // every non-zero y to -32768 or 32767 with the sign of y. Each output starts from a single unit tap
  // of phase 1, j, -1 or -j, so y is the input turned by that phase and the centre products of every
  // block add up with one sign. Blocks 1 and 2 of each group of four hold one corner in every sample,
  // and block 1 of each epoch holds -512 - 512j, which takes each complex term to its extreme.
  localparam int FullEpochs = 8;
  localparam int FullBlocks = 16;
  localparam int FullLevels[6] = '{-512, -511, -510, 509, 510, 511};
  localparam longint ProductMax = 64'sd33554432;  // 2 (-32768)(-512)
  localparam longint ProductReMin = -64'sd33553408;  // 2 (32767)(-512)
  localparam longint ProductImMax = 64'sd33553920;  // (-32768)(-512) - (32767)(-512)
  localparam longint SumSlots = 255;  // a block's last slot clears the sums in the model's record

  function automatic void unit_tap(input int filter, input int turn);
    taps_reg[(filter*15+7)*2]   = (turn == 0) ? 1024 : (turn == 2) ? -1024 : 0;
    taps_reg[(filter*15+7)*2+1] = (turn == 1) ? 1024 : (turn == 3) ? -1024 : 0;
  endfunction

  task automatic run_full();
    for (int idx = 0; idx < FullEpochs; idx++) begin
      logic [BNQ_CFG_W-1:0] cfg = '0;
      int s;
      int per_beat;
      int corner[2];
      epoch ^= 1;
      rate = (idx >= FullEpochs - 2) ? idx - FullEpochs + 3 : 0;
      per_beat = 1 << rate;
      s = 4 >> rate;
      cur_epoch_idx = idx;
      cfg[BNQ_CFG_RATE+:2] = rate[1:0];
      cfg[BNQ_CFG_NTAPS+:4] = 4'd15;
      cfg[BNQ_CFG_ADAPT_EN] = 1'b1;
      cfg[BNQ_CFG_ADAPT_BLK+:3] = 3'd3;
      cfg[BNQ_CFG_MU_CMA+:5] = 5'(12 + idx % 3);
      cfg[BNQ_CFG_MU_DD+:5] = 5'd20;
      cfg[BNQ_CFG_CMA_R+:24] = 24'hffffff;
      cfg[BNQ_CFG_DEC_SHIFT+:4] = 4'd5;
      cfg[BNQ_CFG_RESTART] = 1'b1;
      for (int i = 0; i < 120; i++) taps_reg[i] = 0;
      unit_tap((idx % 2) ? 1 : 0, idx % 4);  // XY or XX
      unit_tap((idx / 2 % 2) ? 2 : 3, (idx + 2) % 4);  // YX or YY
      $display("cycle %0d: epoch %0d starts, rate %0d, MU_CMA %0d", cycle, idx, rate, 12 + idx % 3);
      start_epoch(cfg);
      seg_id++;
      for (int j = 0; j < FullBlocks * 256; j++) begin
        int x[32];
        int b = j / 256;
        x = '{default: 0};
        if (j % 256 == 0) begin
          corner[0] = $urandom_range(1, 0) ? 511 : -512;
          corner[1] = $urandom_range(1, 0) ? 511 : -512;
          if (b == 1) corner = '{-512, -512};
        end
        for (int i = 0; i < 8 * s; i++)
          x[i] = (b % 4 == 1 || b % 4 == 2) ? corner[i%2] : FullLevels[$urandom_range(5, 0)];
        send_samples(s, data_tag(j, per_beat, j == 0, idx == 0 && j == 0, 1'b0), j == 0, j == 0, x);
      end
    end
    send_last_pad();
  endtask

  task automatic check_full();
    longint peaks[8];
    bnq_adapt_ref_peaks(ref_h, peaks);
    $display("one slot: real %0d to %0d, imaginary %0d to %0d", peaks[1], peaks[0], peaks[3],
             peaks[2]);
    $display("block sums: real %0d to %0d, imaginary %0d to %0d", peaks[5], peaks[4], peaks[7],
             peaks[6]);
    if (peaks[0] != ProductMax || peaks[1] != ProductReMin || peaks[2] != ProductImMax ||
        peaks[3] != -ProductImMax)
      fail("the products of one slot do not reach all four extremes");
    if (peaks[4] != SumSlots * ProductMax || peaks[5] != SumSlots * ProductReMin ||
        peaks[6] != SumSlots * ProductImMax || peaks[7] != -SumSlots * ProductImMax)
      fail($sformatf("the block sums do not reach %0d slots at each extreme", SumSlots));
  endtask

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail($sformatf("watchdog: no end after %0d cycles", WatchdogCycles));
    $display("TEST FAILED");
    $finish;
  end

  // MAIN
  initial begin
    cycle = 0;
    dd_seen = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_tag = '0;
    in_data = '0;
    ref_h = bnq_adapt_ref_new();
    for (int i = 0; i < 120; i++) taps_reg[i] = 0;
    taps_reg[(0*15+7)*2] = 1024;
    taps_reg[(3*15+7)*2] = 1024;
    // Set 1 differs from the reset taps until its first epoch, so a load from the wrong set shows.
    csr_taps0 = pack_taps(taps_reg);
    csr_taps1 = ~csr_taps0;
    csr_cfg0 = '0;
    csr_cfg1 = '0;
    epoch = 1;
    first_slot = 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fb_delay = $urandom_range(70, 20);
    $display("decision feedback %0d cycles after the MIMO output", fb_delay);
    long_run = $test$plusargs("LONG_AFTER_DD");
    edge_run = $test$plusargs("BLOCK_EDGES");
    full_run = $test$plusargs("FULL_SCALE");
    main_run = !long_run && !edge_run && !full_run;
    tap_check = $test$plusargs("TAP_CHECK") || edge_run || full_run;
    random_gaps = !edge_run;
    if (tap_check) bnq_adapt_ref_track_taps(ref_h);
    if (long_run) run_long();
    else if (edge_run) run_edges();
    else if (full_run) run_full();
    else run();
    while (slots_out < slot_pad.size() || fb_due.size() > 0) @(posedge clk);
    repeat (40) @(posedge clk);
    if (sat_err_got != sat_err_want)
      fail($sformatf("%0d clipped error values, expected %0d", sat_err_got, sat_err_want));
    if (sat_loop_got != sat_loop_want)
      fail($sformatf("%0d clamped tap values, expected %0d", sat_loop_got, sat_loop_want));
    begin
      automatic int state[3];
      bnq_adapt_ref_state(ref_h, state);
      $display(
          "DD mode %0d (model %0d), %0d switches to DD (model %0d), %0d singularity rebuilds (model %0d)",
          adapt_dd, state[0], dd_rises, state[2], sing_got, state[1]);
      if (adapt_dd !== state[0][0]) fail("DD mode differs from the model");
      if (dd_rises != state[2]) fail("number of switches to DD differs from the model");
      if (sing_got != state[1]) fail("singularity rebuild count differs from the model");
    end
    if (long_run) check_long();
    if (edge_run) check_edges();
    if (full_run) check_full();
    if (tap_check) begin
      automatic int spare[120];
      $display("taps checked at %0d takes", taps_checked);
      if (taps_checked == 0) fail("no tap was checked");
      if (bnq_adapt_ref_taps(ref_h, spare) != 0) fail("a data slot of the model was never taken");
    end
    // The stimulus must reach the new paths: DD in every adapting DD epoch, none in the frozen one,
    // and a rebuild in the singularity epoch.
    for (int idx = FirstDd; idx < Epochs && main_run; idx++) begin
      $display("epoch %0d: model DD mode %0d, rebuilds so far %0d", idx, model_dd[idx],
               model_sing[idx]);
      if (idx != SingEpoch && idx != FrozenDd && model_dd[idx] == 0)
        fail($sformatf("epoch %0d: the stimulus never reached DD", idx));
    end
    if (main_run && model_dd[FrozenDd] != 0) fail("the frozen epoch switched to DD");
    if (main_run && model_sing[SingEpoch] == model_sing[SingEpoch-1])
      fail("no singularity rebuild in its epoch");
    for (int idx = 0; idx < Epochs; idx++) begin
      if (epoch_measured[idx]) begin
        automatic real early = real'(dist_sum[idx][0]) / dist_n[idx][0];
        automatic real late = real'(dist_sum[idx][1]) / dist_n[idx][1];
        $display(
            "epoch %0d: mean ||y|^2 - R| %0.0f over the first %0d slots, %0.0f over the last %0d",
            idx, early, dist_n[idx][0], late, dist_n[idx][1]);
        if (!(late < 0.5 * early))
          fail($sformatf("epoch %0d: CMA did not reduce the modulus error", idx));
      end
    end
    for (int idx = 0; idx < Epochs && main_run; idx++) begin
      automatic bit qam = (idx == 4 || idx == 5);
      automatic bit qpsk = (idx < 4 || idx == 6 || idx == 7 || idx > 10);
      $display("epoch %0d: %0d of %0d slots with RDE", idx, rde_slots[idx], epoch_len[idx]);
      if (qam && !(rde_slots[idx] > 0 && rde_slots[idx] < epoch_len[idx]))
        fail($sformatf("epoch %0d: no switch from CMA to RDE inside the epoch", idx));
      if (qpsk && rde_slots[idx] != 0) fail($sformatf("epoch %0d: RDE in a QPSK epoch", idx));
    end
    $display("slots %0d, symbols %0d, clipped MIMO %0d, ERR %0d, LOOP %0d", slots_out,
             symbols_checked, sat_mimo_want, sat_err_want, sat_loop_want);
    if (symbols_checked == 0) fail("no symbol was checked");
    bnq_adapt_ref_free(ref_h);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // EDGE COUNT AND TAP CHECK PROCESSES
  // They come after MAIN, so that the processes above keep the random seeds they had without them.
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_before <= DrainGap;
      pad_before  <= 1'b0;
    end else if (mimo_valid) begin
      set_free[mimo_tag[BNQ_TAG_EPOCH]] <= cycle + SetHold;
      if (!mimo_tag[BNQ_TAG_PAD]) count_edge(slot_flags[flags_out], idle_before, pad_before);
      flags_out++;
      idle_before <= 0;
      pad_before  <= mimo_tag[BNQ_TAG_PAD];
    end else begin
      idle_before <= idle_before + 1;
    end
  end

  always @(posedge clk) begin
    take_data_q <= rst_n && mimo_take && !mimo_take_tag[BNQ_TAG_PAD];
    if (tap_check && take_data_q) check_taps();
  end

endmodule

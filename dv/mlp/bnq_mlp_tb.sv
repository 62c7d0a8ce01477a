module bnq_mlp_tb;

  timeunit 1ns; timeprecision 1ps;

  `include "bnq_defs.vh"

  // MODEL
  import "DPI-C" function void bnq_ref_mlp_symbol(
    input int shape0,
    input int shape1,
    input int bank[512],
    input int win[36],
    output int corr[4],
    output int sat_in,
    output int sat_hid,
    output int sat_out
  );
  import "DPI-C" function int bnq_ref_mlp_cost(input int shape0);

  localparam int Pads = BNQ_PADS;
  localparam int WatchdogCycles = 2000000;
  localparam int MaxReports = 20;
  localparam int TakeToOutput = 42;
  localparam int LookAheadBudget = 48;
  localparam int BankLanes = BNQ_BANK_WORDS * 8;

  // DUT
  logic clk;
  logic rst_n;
  logic dp_rst_n;
  logic [BNQ_CFG_W-1:0] csr_cfg0;
  logic [BNQ_CFG_W-1:0] csr_cfg1;
  logic [BNQ_SHP_W-1:0] csr_shape0;
  logic [BNQ_SHP_W-1:0] csr_shape1;
  logic cpr_valid;
  logic [BNQ_TAG_W-1:0] cpr_tag;
  logic [BNQ_SYM_DATA_W-1:0] cpr_data;
  logic [1:0] cpr_slip;
  logic mlp_load_req;
  logic mlp_load_bank;
  logic wmem_load_valid;
  logic [BNQ_BANK_ADDR_W-1:0] wmem_load_addr;
  logic [BNQ_BANK_WORD_W-1:0] wmem_load_data;
  logic wmem_load_busy;
  logic mlp_valid;
  logic [BNQ_TAG_W-1:0] mlp_tag;
  logic [BNQ_SYM_DATA_W-1:0] mlp_lin;
  logic [BNQ_SYM_DATA_W-1:0] mlp_corr;
  logic [1:0] mlp_slip;
  logic mlp_nocorr;
  logic mlp_done;
  logic mlp_loaded;
  logic mlp_bank;
  logic [BNQ_SAT_CNT_W-1:0] mlp_sat_in;
  logic [BNQ_HID_CNT_W-1:0] mlp_sat_hid;
  logic [BNQ_MLP_OUT_CNT_W-1:0] mlp_sat_out;
  logic csr_wm_req;
  logic csr_wm_write;
  logic [11:0] csr_wm_addr;
  logic [31:0] csr_wm_wdata;
  logic wm_ack;
  logic [31:0] wm_rdata;

  bnq_mlp u_dut (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .csr_cfg0       (csr_cfg0),
      .csr_cfg1       (csr_cfg1),
      .csr_shape0     (csr_shape0),
      .csr_shape1     (csr_shape1),
      .cpr_valid      (cpr_valid),
      .cpr_tag        (cpr_tag),
      .cpr_data       (cpr_data),
      .cpr_slip       (cpr_slip),
      .mlp_load_req   (mlp_load_req),
      .mlp_load_bank  (mlp_load_bank),
      .wmem_load_valid(wmem_load_valid),
      .wmem_load_addr (wmem_load_addr),
      .wmem_load_data (wmem_load_data),
      .wmem_load_busy (wmem_load_busy),
      .mlp_valid      (mlp_valid),
      .mlp_tag        (mlp_tag),
      .mlp_lin        (mlp_lin),
      .mlp_corr       (mlp_corr),
      .mlp_slip       (mlp_slip),
      .mlp_nocorr     (mlp_nocorr),
      .mlp_done       (mlp_done),
      .mlp_loaded     (mlp_loaded),
      .mlp_bank       (mlp_bank),
      .mlp_sat_in     (mlp_sat_in),
      .mlp_sat_hid    (mlp_sat_hid),
      .mlp_sat_out    (mlp_sat_out)
  );

  bnq_wmem u_wmem (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_keep_n     (rst_n),
      .dp_rst_n       (dp_rst_n),
      .csr_wm_req     (csr_wm_req),
      .csr_wm_write   (csr_wm_write),
      .csr_wm_addr    (csr_wm_addr),
      .csr_wm_wdata   (csr_wm_wdata),
      .wm_ack         (wm_ack),
      .wm_rdata       (wm_rdata),
      .mlp_load_req   (mlp_load_req),
      .mlp_load_bank  (mlp_load_bank),
      .wmem_load_valid(wmem_load_valid),
      .wmem_load_addr (wmem_load_addr),
      .wmem_load_data (wmem_load_data),
      .wmem_load_busy (wmem_load_busy)
  );

  // TEST STATE
  longint cycle;
  int errors;
  int reports;
  int symbols_checked;
  int live_slots;
  int nocorr_slots;
  int reloads_seen;
  int want_hid_total;
  int want_out_total;
  int got_hid_total;
  int got_out_total;
  int nonzero_corr;
  int inner_corr;
  int hid_clips_model;
  bit clip_limits = $test$plusargs("CLIP_LIMITS");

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

  // BANKS AND NETWORKS
  // The testbench keeps its own copy of both banks. A network is the bank and shape at a reload.
  int bank_copy [2] [BankLanes];
  int shape_reg0[2];
  int shape_reg1[2];
  int net_shape0[$];
  int net_shape1[$];
  int net_bank  [$] [BankLanes];

  function automatic logic [BNQ_SHP_W-1:0] shape_pack(input int shape0, input int shape1);
    logic [BNQ_SHP_W-1:0] packed_shape = '0;
    packed_shape[BNQ_SHP_WIN+:4]  = shape0[3:0];
    packed_shape[BNQ_SHP_NL+:2]   = shape0[5:4];
    packed_shape[BNQ_SHP_H1+:6]   = shape0[13:8];
    packed_shape[BNQ_SHP_H2+:6]   = shape0[21:16];
    packed_shape[BNQ_SHP_H3+:6]   = shape0[29:24];
    packed_shape[BNQ_SHP_SH1+:5]  = shape1[4:0];
    packed_shape[BNQ_SHP_SH2+:5]  = shape1[9:5];
    packed_shape[BNQ_SHP_SH3+:5]  = shape1[14:10];
    packed_shape[BNQ_SHP_SHO+:5]  = shape1[19:15];
    packed_shape[BNQ_SHP_ACT+:3]  = shape1[22:20];
    packed_shape[BNQ_SHP_INSH+:4] = shape1[27:24];
    return packed_shape;
  endfunction

  // A random legal shape within the budget; at_budget keeps the costliest of many draws.
  function automatic void random_shape(input int budget, input bit at_budget, input int nl_want,
                                       output int shape0, output int shape1);
    int best = -1;
    int draws = at_budget ? 400 : 1;
    int tries = 0;
    while (best < 0 || (tries < draws)) begin
      int win = 2 * $urandom_range(4, 1) + 1;
      int nl = (nl_want > 0) ? nl_want : $urandom_range(3, 1);
      int s0 = win | (nl << 4);
      int cost;
      for (int l = 0; l < 3; l++) begin
        int h = (l < nl) ? $urandom_range(32, 4) : $urandom_range(63, 0);
        if (l < nl && $urandom_range(3, 0) == 0) h = $urandom_range(8, 4);
        s0 |= h << (8 + 8 * l);
      end
      cost = bnq_ref_mlp_cost(s0);
      tries++;
      if (cost <= budget && (best < 0 || cost > bnq_ref_mlp_cost(shape0))) begin
        shape0 = s0;
        best   = cost;
      end
      if (tries > 100000) break;
    end
    // Shifts mostly keep values in range; now and then one is large enough to clear every value.
    shape1 = $urandom_range(13, 5) | ($urandom_range(13, 5) << 5) | ($urandom_range(13, 5) << 10) |
        ($urandom_range(12, 2) << 15) | ($urandom_range(7, 0) << 20) | ($urandom_range(4, 0) << 24);
    if ($urandom_range(5, 0) == 0) shape1 = (shape1 & ~32'h1f) | $urandom_range(31, 20);
    if ($urandom_range(7, 0) == 0) shape1 = (shape1 & ~32'h1f) | $urandom_range(2, 0);
  endfunction

  function automatic int random_weight(input int kind);
    case (kind)
      0: return int'($urandom_range(255, 0)) - 128;
      1: return $urandom_range(1, 0) ? 127 : -128;
      default: return int'($urandom_range(16, 0)) - 8;
    endcase
  endfunction

  // Ordinary biases scale with the layer's shift so that they matter without clipping everything.
  function automatic int random_bias(input int kind, input int shift);
    int span = (shift > 16) ? (1 << 23) : (1 << (shift + 6));
    case (kind)
      1: return $urandom_range(1, 0) ? 8388607 : -8388608;
      2: return int'($urandom_range(2000, 0)) - 1000;
      default: return int'($urandom_range(2 * span - 1, 0)) - span;
    endcase
  endfunction

  // OUTPUT LIMITS
  // Output neuron j sees centre component j through a ReLU. Its bias puts the shifted sum on a
  // limit of sat12 when the activation is small and past or inside it otherwise, so the outputs
  // take the values -2049, -2048, 2047 and 2048 and their neighbours.
  localparam int LimitInShift = 4;
  localparam int LimitOutShift = 4;
  localparam int LimitWeightLane = 4;  // tile 1, the centre symbol of a window of 3
  localparam int LimitOutLane = 12;  // tile 3, the output layer
  localparam int LimitBiasLane = (BNQ_BIAS_BASE + 12) * 8;  // output layer bias 0
  localparam int LimitWeight[4] = '{-1, 1, 1, 1};
  localparam int LimitBias[4] = '{-32768, 32759, -32776, 32736};
  int limit_below;
  int limit_low;
  int limit_high;
  int limit_above;
  int limit_clips;

  // The shifted output sum of the limit network, before sat12.
  function automatic int limit_shifted(input int j, input int x);
    int q = (x + (1 << (LimitInShift - 1))) >>> LimitInShift;
    int a = q > 127 ? 127 : q < 0 ? 0 : q;
    return (LimitWeight[j] * a + LimitBias[j] + (1 << (LimitOutShift - 1))) >>> LimitOutShift;
  endfunction

  task automatic note_limits(input int centre[4], input int corr[4]);
    for (int j = 0; j < 4; j++) begin
      int shifted = limit_shifted(j, centre[j]);
      int clipped = shifted < -2048 ? -2048 : shifted > 2047 ? 2047 : shifted;
      if (corr[j] != clipped)
        fail($sformatf(
             "limit network output %0d: model gives %0d, the testbench %0d", j, corr[j], clipped));
      if (shifted < -2048) limit_below++;
      if (shifted == -2048) limit_low++;
      if (shifted == 2047) limit_high++;
      if (shifted > 2047) limit_above++;
      if (shifted != clipped) limit_clips++;
    end
  endtask

  task automatic write_limit_bank(input int bank);
    int unused;
    for (int lane = 0; lane < BankLanes; lane++) begin
      int value = 0;
      if (lane >= LimitWeightLane && lane < LimitWeightLane + 4)
        value = 1 << (8 * (lane - LimitWeightLane));
      if (lane >= LimitOutLane && lane < LimitOutLane + 4)
        value = (LimitWeight[lane-LimitOutLane] & 255) << (8 * (lane - LimitOutLane));
      if (lane >= LimitBiasLane && lane < LimitBiasLane + 4)
        value = LimitBias[lane-LimitBiasLane] & 32'h00ff_ffff;
      if (lane >= BNQ_BIAS_BASE * 8) value |= $urandom_range(255, 0) << 24;
      wm_access(1'b1, bank, lane, value, unused);
      bank_copy[bank][lane] = value;
    end
  endtask

  // REGISTER PORT
  bit wm_owned;
  longint wm_acked;
  longint load_end_cycle;
  longint reset_cycle;
  int reads_in_load;

  task automatic wm_access(input bit write, input int bank, input int lane_index, input int wdata,
                           output int rdata);
    int waited = 0;
    while (wm_owned) @(posedge clk);
    wm_owned = 1'b1;
    @(posedge clk);
    csr_wm_req   <= 1'b1;
    csr_wm_write <= write;
    csr_wm_addr  <= {bank[0], lane_index[8:0], 2'b00};
    csr_wm_wdata <= wdata;
    @(posedge clk);
    csr_wm_req <= 1'b0;
    while (!wm_ack) begin
      @(posedge clk);
      waited++;
      if (waited > 200) begin
        fail("bank access never answered");
        break;
      end
    end
    rdata = wm_rdata;
    wm_acked = cycle;
    wm_owned = 1'b0;
  endtask

  // A read of the bank being loaded must wait until the load ends or a reset abandons it.
  task automatic read_during_load(input int bank, input longint requested);
    int lane = $urandom_range(BankLanes - 1, 0);
    int got;
    wm_access(1'b0, bank, lane, 0, got);
    if (got != bank_copy[bank][lane])
      fail($sformatf(
           "bank %0d lane %0d read during a load gives %h, expected %h",
           bank,
           lane,
           got,
           bank_copy[bank][lane]
           ));
    if (!((load_end_cycle >= requested && wm_acked > load_end_cycle) || reset_cycle >= requested))
      fail($sformatf("read of bank %0d answered in cycle %0d, before its load ended", bank, wm_acked
           ));
    reads_in_load++;
  endtask

  always @(posedge clk) begin
    if (dp_rst_n && mlp_load_req && $urandom_range(1, 0)) begin
      fork
        read_during_load(mlp_load_bank, cycle);
      join_none
    end
    if (dp_rst_n && wmem_load_valid && wmem_load_addr == 6'd63) load_end_cycle = cycle;
    if (!dp_rst_n && rst_n) reset_cycle = cycle;
  end

  task automatic write_bank(input int bank, input int kind_weights, input int kind_bias,
                            input int shape1);
    int unused;
    int shifts [4];
    shifts[0] = shape1 & 31;
    shifts[1] = (shape1 >> 5) & 31;
    shifts[2] = (shape1 >> 10) & 31;
    shifts[3] = (shape1 >> 15) & 31;
    for (int lane = 0; lane < BankLanes; lane++) begin
      int value;
      if (lane < BNQ_BIAS_BASE * 8) begin
        value = 0;
        for (int b = 0; b < 4; b++) value |= (random_weight(kind_weights) & 255) << (8 * b);
      end else begin
        value = random_bias(kind_bias, shifts[(lane-BNQ_BIAS_BASE*8)/32]) & 32'h00ff_ffff;
        value |= $urandom_range(255, 0) << 24;
      end
      wm_access(1'b1, bank, lane, value, unused);
      bank_copy[bank][lane] = value;
    end
    for (int check = 0; check < 16; check++) begin
      int lane = $urandom_range(BankLanes - 1, 0);
      int got;
      wm_access(1'b0, bank, lane, 0, got);
      if (got != bank_copy[bank][lane])
        fail($sformatf(
             "bank %0d lane %0d reads %h, expected %h", bank, lane, got, bank_copy[bank][lane]));
    end
  endtask

  // STREAM RECORD
  logic [47:0] symbols[$];  // data symbols, segment after segment
  int seg_base[int];
  int seg_len[int];

  int slot_seg[$];
  int slot_first[$];  // first symbol of the slot in its segment
  int slot_s[$];
  bit slot_pad[$];
  logic [BNQ_TAG_W-1:0] slot_tag[$];
  logic [BNQ_SYM_DATA_W-1:0] slot_data[$];
  logic [1:0] slot_slip[$];
  bit slot_live[$];
  bit slot_done[$];
  int slot_net[$];
  longint slot_complete[$];
  bit slot_is_complete[$];
  int in_count;
  int out_count;
  longint last_emit;
  longint slot_emit[$];
  int outstanding[2];

  // Reload rule, applied to data slots in order.
  bit tb_have;
  int tb_bank;
  int tb_rate;
  int tb_kwin;
  int tb_net;
  int last_done;

  function automatic int ahead_of(input int s);
    return 4 / s;
  endfunction

  function automatic int component_of(input int seg, input int m, input int j);
    logic [47:0] symbol;
    if (m < 0 || m >= seg_len[seg]) return 0;
    symbol = symbols[seg_base[seg]+m];
    return $signed(symbol[12*j+:12]);
  endfunction

  // A slot's window is complete when its look-ahead arrived, or a pad or another segment followed.
  task automatic note_arrival();
    int idx = in_count;
    in_count++;
    for (int j = out_count; j < idx; j++) begin
      if (!slot_is_complete[j]) begin
        if (slot_pad[idx] || slot_seg[idx] != slot_seg[j] || (idx - j) >= ahead_of(slot_s[j])) begin
          slot_is_complete[j] = 1'b1;
          slot_complete[j] = cycle;
        end
      end
    end
    if (slot_pad[idx]) begin
      slot_is_complete[idx] = 1'b1;
      slot_complete[idx] = cycle;
    end
  endtask

  // Emission order model: a slot is taken the cycle after its window completes, one per clock.
  int emit_next;
  always @(posedge clk) begin
    if (dp_rst_n && cpr_valid) note_arrival();
    if (dp_rst_n) begin
      while (emit_next < in_count && slot_is_complete[emit_next] && slot_complete[emit_next] < cycle &&
             last_emit < cycle) begin
        slot_emit[emit_next] = cycle;
        last_emit = cycle;
        emit_next++;
      end
    end
  end

  // OUTPUT CHECK
  always @(posedge clk) begin
    if (dp_rst_n) begin
      got_hid_total += mlp_sat_hid;
      got_out_total += mlp_sat_out;
    end
    if (dp_rst_n && mlp_valid) begin
      automatic int idx = out_count;
      if (idx >= in_count) begin
        fail("output slot without an input slot");
      end else begin
        automatic logic [BNQ_SYM_DATA_W-1:0] want = '0;
        automatic int want_sat_in = 0;
        if (mlp_tag !== slot_tag[idx])
          fail($sformatf("slot %0d: tag %02x, expected %02x", idx, mlp_tag, slot_tag[idx]));
        if (mlp_lin !== slot_data[idx])
          fail($sformatf("slot %0d: linear symbol %h, expected %h", idx, mlp_lin, slot_data[idx]));
        if (mlp_slip !== slot_slip[idx])
          fail($sformatf("slot %0d: slip %b, expected %b", idx, mlp_slip, slot_slip[idx]));
        if (!slot_pad[idx]) begin
          if (mlp_nocorr !== !slot_live[idx])
            fail($sformatf("slot %0d: nocorr %b, expected %b", idx, mlp_nocorr, !slot_live[idx]));
          if (mlp_done !== slot_done[idx])
            fail($sformatf("slot %0d: done %b, expected %b", idx, mlp_done, slot_done[idx]));
        end else if (mlp_done !== 1'b0) begin
          fail($sformatf("slot %0d: done on a pad", idx));
        end
        if (slot_live[idx]) begin
          automatic int net = slot_net[idx];
          automatic int shape0 = net_shape0[net];
          automatic int win_size = shape0 & 15;
          automatic int half = (win_size - 1) / 2;
          live_slots++;
          for (int lane = 0; lane < slot_s[idx]; lane++) begin
            int win[36];
            int corr[4];
            int sat_in;
            int sat_hid;
            int sat_out;
            automatic int m = slot_first[idx] + lane;
            win = '{default: 0};
            for (int pos = 0; pos < win_size; pos++)
            for (int j = 0; j < 4; j++)
            win[4*pos+j] = component_of(slot_seg[idx], m - half + pos, j);
            bnq_ref_mlp_symbol(shape0, net_shape1[net], net_bank[net], win, corr, sat_in, sat_hid,
                               sat_out);
            for (int j = 0; j < 4; j++) begin
              want[(4*lane+j)*BNQ_CORR_W+:BNQ_CORR_W] = corr[j][BNQ_CORR_W-1:0];
              if (corr[j] != 0) nonzero_corr++;
              if (corr[j] != 0 && corr[j] != 2047 && corr[j] != -2048) inner_corr++;
            end
            if (clip_limits)
              note_limits('{win[4*half], win[4*half+1], win[4*half+2], win[4*half+3]}, corr);
            want_sat_in += sat_in;
            want_hid_total += sat_hid;
            want_out_total += sat_out;
            symbols_checked++;
          end
        end else if (!slot_pad[idx]) begin
          nocorr_slots++;
        end
        if (mlp_corr !== want)
          fail($sformatf(
               "slot %0d (seg %0d first %0d S %0d net %0d): corr %h, expected %h",
               idx,
               slot_seg[idx],
               slot_first[idx],
               slot_s[idx],
               slot_net[idx],
               mlp_corr,
               want
               ));
        if (mlp_sat_in != want_sat_in)
          fail($sformatf("slot %0d: %0d input clips, expected %0d", idx, mlp_sat_in, want_sat_in));
        if (cycle != slot_emit[idx] + TakeToOutput)
          fail($sformatf(
               "slot %0d out in cycle %0d, expected %0d", idx, cycle, slot_emit[idx] + TakeToOutput
               ));
        if ((slot_emit[idx] == slot_complete[idx] + 1) && (cycle - slot_complete[idx] > LookAheadBudget))
          fail($sformatf(
               "slot %0d: %0d cycles after its window completed", idx, cycle - slot_complete[idx]));
        outstanding[slot_tag[idx][BNQ_TAG_EPOCH]]--;
        out_count++;
      end
    end else if (dp_rst_n && mlp_sat_in != 0) begin
      fail("input clips reported without an output slot");
    end
  end

  // LOAD STREAM CHECK
  int load_words;
  always @(posedge clk) begin
    if (dp_rst_n && mlp_load_req) begin
      reloads_seen++;
      load_words = 0;
    end
    if (dp_rst_n && wmem_load_valid) begin
      if (wmem_load_addr != load_words[5:0])
        fail($sformatf("load word %0d came with address %0d", load_words, wmem_load_addr));
      for (int lane = 0; lane < 8; lane++)
      if (wmem_load_data[32*lane+:32] !== bank_copy[mlp_load_bank][8*wmem_load_addr+lane])
        fail($sformatf(
             "load word %0d lane %0d differs from bank %0d", wmem_load_addr, lane, mlp_load_bank));
      load_words++;
    end
  end

  // STREAM DRIVER
  int seg_id;
  int epoch;
  logic [BNQ_CFG_W-1:0] cfg_now;

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      cpr_valid <= 1'b0;
      cpr_tag   <= $urandom();
      cpr_data  <= {6{$urandom()}};
      cpr_slip  <= $urandom();
    end
  endtask

  task automatic gap(input int kind);
    int roll = $urandom_range(99, 0);
    if (kind == 0) return;
    if (roll < 75) return;
    if (roll < 95) idle($urandom_range(2, 1));
    else idle($urandom_range(12, 3));
  endtask

  function automatic int random_component(input int amp);
    int value = int'($urandom_range(2 * amp, 0)) - amp;
    if (value > 2047) value = 2047;
    if (value < -2048) value = -2048;
    return value;
  endfunction

  task automatic send_slot(input bit pad, input logic [BNQ_TAG_W-1:0] tag, input int s,
                           input int amp, input int gaps, input logic [BNQ_CFG_W-1:0] cfg);
    logic [BNQ_SYM_DATA_W-1:0] data = '0;
    bit live = 1'b0;
    bit done = 1'b0;
    gap(gaps);
    slot_first.push_back(pad ? -1 : seg_len[seg_id]);
    if (!pad) begin
      for (int lane = 0; lane < s; lane++) begin
        logic [47:0] symbol;
        for (int j = 0; j < 4; j++) begin
          int value = random_component(amp);
          symbol[12*j+:12] = value[11:0];
        end
        data[48*lane+:48] = symbol;
        symbols.push_back(symbol);
      end
      seg_len[seg_id] = seg_len[seg_id] + s;

      // Reload rule and K window
      if (tag[BNQ_TAG_ESTART]) begin
        int en = cfg[BNQ_CFG_MLP_EN];
        int bank = cfg[BNQ_CFG_MLP_BANK];
        int rate = cfg[BNQ_CFG_RATE+:2];
        if (en && (!tb_have || bank != tb_bank || rate != tb_rate)) begin
          tb_have = 1'b1;
          tb_bank = bank;
          tb_rate = rate;
          tb_kwin = BNQ_KWIN;
          net_shape0.push_back(shape_reg0[bank]);
          net_shape1.push_back(shape_reg1[bank]);
          net_bank.push_back(bank_copy[bank]);
          tb_net = net_shape0.size() - 1;
        end else begin
          done = 1'b1;
          if (!en) tb_have = 1'b0;
        end
      end
      if (tb_kwin > 0) begin
        tb_kwin--;
        if (tb_kwin == 0) done = 1'b1;
      end else begin
        live = cfg[BNQ_CFG_MLP_EN] && tb_have;
      end
    end
    slot_seg.push_back(seg_id);
    slot_pad.push_back(pad);
    slot_s.push_back(s);
    slot_tag.push_back(tag);
    slot_data.push_back(data);
    slot_slip.push_back($urandom());
    slot_live.push_back(live);
    slot_done.push_back(done);
    if (done) last_done = slot_done.size() - 1;
    slot_net.push_back(tb_net);
    slot_complete.push_back(0);
    slot_is_complete.push_back(1'b0);
    slot_emit.push_back(0);
    outstanding[tag[BNQ_TAG_EPOCH]]++;
    @(posedge clk);
    cpr_valid <= 1'b1;
    cpr_tag   <= tag;
    cpr_data  <= data;
    cpr_slip  <= slot_slip[slot_slip.size()-1];
  endtask

  // DATAPATH RESET
  // Slots in flight are lost. Only slots without correction can be in flight during a reload, so
  // every clip of a slot with correction has been reported by then.
  bit reset_armed;
  int resets_done;

  task automatic datapath_reset();
    @(posedge clk);
    cpr_valid <= 1'b0;
    repeat (2) @(posedge clk);
    if (got_hid_total != want_hid_total || got_out_total != want_out_total)
      fail($sformatf(
           "before the reset: clips %0d and %0d reported, expected %0d and %0d",
           got_hid_total,
           got_out_total,
           want_hid_total,
           want_out_total
           ));
    dp_rst_n <= 1'b0;
    repeat ($urandom_range(4, 1)) @(posedge clk);
    dp_rst_n <= 1'b1;
    out_count = in_count;
    emit_next = in_count;
    outstanding[0] = 0;
    outstanding[1] = 0;
    tb_have = 1'b0;
    tb_kwin = 0;
    reset_armed = 1'b0;
    resets_done++;
  endtask

  // One epoch: settings into the free set, then segments until the next boundary.
  task automatic run_epoch(input int rate, input bit en, input int bank, input int segments,
                           input int gaps, input int amp);
    bit new_stream = 1'b1;
    bit after_reset;
    logic [BNQ_CFG_W-1:0] cfg;
    for (int i = 0; i < BNQ_CFG_W; i++) cfg[i] = $urandom_range(1, 0);
    cfg[BNQ_CFG_RATE+:2]  = rate[1:0];
    cfg[BNQ_CFG_MLP_EN]   = en;
    cfg[BNQ_CFG_MLP_BANK] = bank[0];
    // Like a commit, a new epoch waits until the previous change is done and its set is free.
    while (out_count <= last_done) idle(1);
    epoch ^= 1;
    while (outstanding[epoch] != 0) idle(1);
    if (epoch) csr_cfg1 = cfg;
    else csr_cfg0 = cfg;
    after_reset = 1'b0;
    // The epoch runs on until its K window is over and the done slot has look-ahead behind it.
    for (
        int segment = 0;
        (segment < segments) || (tb_kwin > 0) || (slot_tag.size() - last_done <= 4);
        segment++
    ) begin
      int s = 4 >> rate;
      int beats = BNQ_MIN_STREAM + $urandom_range(24, 0);
      int end_roll = $urandom_range(5, 0);
      bit ends_stream = (segment >= segments - 1) ? (end_roll < 3) : (end_roll < 2);
      bit first = 1'b1;
      // With a reset armed the first segment outlasts the reload, so the reset meets the weight stream.
      if (reset_armed && segment == 0) begin
        beats = 64;
        ends_stream = 1'b0;
      end
      seg_id++;
      seg_base[seg_id] = symbols.size();
      seg_len[seg_id]  = 0;
      for (int beat = 0; beat < beats; beat++) begin
        // A reset in the middle of the weight stream starts a new stream in the same epoch.
        if (reset_armed && wmem_load_valid && wmem_load_addr > 6'd8) begin
          datapath_reset();
          after_reset = 1'b1;
          new_stream = 1'b1;
          first = 1'b1;
          seg_id++;
          seg_base[seg_id] = symbols.size();
          seg_len[seg_id]  = 0;
        end
        for (int q = 0; q < 4 / s; q++) begin
          logic [BNQ_TAG_W-1:0] tag = '0;
          tag[BNQ_TAG_EPOCH] = epoch[0];
          tag[BNQ_TAG_SEG] = seg_id[0];
          tag[BNQ_TAG_BEAT] = (q == 0);
          tag[BNQ_TAG_SOF] = (q == 0) && (beat == 0);
          tag[BNQ_TAG_LAST] = ends_stream && (beat == beats - 1) && (q == 4 / s - 1);
          tag[BNQ_TAG_ESTART] = first && ((segment == 0) || after_reset);
          tag[BNQ_TAG_SSTART] = first && new_stream;
          send_slot(1'b0, tag, s, amp, gaps, cfg);
          first = 1'b0;
          after_reset = 1'b0;
        end
      end
      if (ends_stream) begin
        for (int pad = 0; pad < Pads; pad++) begin
          logic [BNQ_TAG_W-1:0] tag = '0;
          tag[BNQ_TAG_PAD]   = 1'b1;
          tag[BNQ_TAG_EPOCH] = epoch[0];
          tag[BNQ_TAG_SEG]   = seg_id[0];
          send_slot(1'b1, tag, s, 0, gaps, cfg);
        end
        if ($urandom_range(3, 0) == 0) idle($urandom_range(30, 1));
      end
      new_stream = ends_stream;
    end
  endtask

  // A new network in the bank that is not loaded, then an epoch that runs it.
  task automatic network_epoch(input int rate, input bit at_budget, input int nl,
                               input int kind_weights, input int kind_bias, input int segments,
                               input int gaps, input int amp);
    int bank = (tb_bank >= 0) ? 1 - tb_bank : $urandom_range(1, 0);
    int budget = 384 << rate;
    int shape0;
    int shape1;
    idle(1);
    while (out_count <= last_done) idle(1);
    random_shape(budget, at_budget, nl, shape0, shape1);
    shape_reg0[bank] = shape0;
    shape_reg1[bank] = shape1;
    if (bank) csr_shape1 = shape_pack(shape0, shape1);
    else csr_shape0 = shape_pack(shape0, shape1);
    write_bank(bank, kind_weights, kind_bias, shape1);
    $display(
        "network in bank %0d: mode %0d, shape %08h %08h, cost %0d of %0d, weights %0d, biases %0d",
        bank, rate, shape0, shape1, bnq_ref_mlp_cost(shape0), budget, kind_weights, kind_bias);
    run_epoch(rate, 1'b1, bank, segments, gaps, amp);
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
    dp_rst_n = 1'b0;
    cpr_valid = 1'b0;
    cpr_tag = '0;
    cpr_data = '0;
    cpr_slip = '0;
    csr_wm_req = 1'b0;
    csr_wm_write = 1'b0;
    csr_wm_addr = '0;
    csr_wm_wdata = '0;
    csr_cfg0 = '0;
    csr_cfg1 = '0;
    csr_shape0 = '0;
    csr_shape1 = '0;
    epoch = 1;
    seg_id = 0;
    tb_net = -1;
    tb_bank = -1;
    last_done = -1;
    load_end_cycle = -1;
    reset_cycle = -1;
    last_emit = -1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    dp_rst_n <= 1'b1;
    @(posedge clk);

    if (clip_limits) begin
      // The limit network in bank 0, run in each mode
      automatic int shape0 = 3 | (1 << 4) | (4 << 8);
      automatic int shape1 = (LimitOutShift << 15) | (LimitInShift << 24);
      shape_reg0[0] = shape0;
      shape_reg1[0] = shape1;
      csr_shape0 = shape_pack(shape0, shape1);
      write_limit_bank(0);
      for (int rate = 0; rate < 3; rate++) run_epoch(rate, 1'b1, 0, 6, 1, 2047);
    end else begin
      // Disabled network, then one, two and three hidden layers at each mode's budget
      run_epoch(0, 1'b0, 0, 2, 1, 600);
      for (int rate = 0; rate < 3; rate++) begin
        for (int nl = 1; nl <= 3; nl++) begin
          network_epoch(rate, 1'b1, nl, $urandom_range(2, 0), $urandom_range(2, 0), 3,
                        $urandom_range(2, 0), $urandom_range(1, 0) ? 2047 : 300);
        end
      end

      // One bank through a mode change in each direction, no change, disabled and enabled again
      network_epoch(0, 1'b1, 0, 0, 0, 3, 1, 2047);
      run_epoch(1, 1'b1, tb_bank, 2, 1, 2047);
      run_epoch(2, 1'b1, tb_bank, 2, 0, 1000);
      run_epoch(2, 1'b1, tb_bank, 2, 2, 1000);
      run_epoch(2, 1'b0, tb_bank, 1, 1, 1000);
      run_epoch(2, 1'b1, tb_bank, 2, 1, 2047);
      run_epoch(0, 1'b1, tb_bank, 3, 0, 2047);

      // Datapath resets in the middle of a reload, with a new network and with the one loaded
      reset_armed = 1'b1;
      network_epoch(1, 1'b1, 0, 0, 0, 3, 1, 1000);
      reset_armed = 1'b1;
      run_epoch(2, 1'b1, tb_bank, 3, 0, 1000);
      if (resets_done != 2) fail($sformatf("%0d datapath resets made, expected 2", resets_done));

      // Random shapes, full-scale weights and biases first
      for (int round = 0; round < 4; round++) begin
        network_epoch($urandom_range(2, 0), $urandom_range(1, 0), 0,
                      (round == 0) ? 1 : $urandom_range(2, 0), (round == 0) ? 1 : $urandom_range(
                      2, 0), 3, $urandom_range(2, 0), 2047);
      end
    end

    // Close the last segment with a pad and wait for every slot
    begin
      automatic logic [BNQ_TAG_W-1:0] tag = '0;
      tag[BNQ_TAG_PAD]   = 1'b1;
      tag[BNQ_TAG_EPOCH] = epoch[0];
      tag[BNQ_TAG_SEG]   = seg_id[0];
      for (int pad = 0; pad < Pads; pad++) send_slot(1'b1, tag, 4 >> tb_rate, 0, 0, '0);
      @(posedge clk);
      cpr_valid <= 1'b0;
      while (out_count < in_count) @(posedge clk);
    end
    repeat (200) @(posedge clk);
    if (got_hid_total != want_hid_total)
      fail($sformatf("%0d hidden clips reported, expected %0d", got_hid_total, want_hid_total));
    if (got_out_total != want_out_total)
      fail($sformatf("%0d output clips reported, expected %0d", got_out_total, want_out_total));
    if (clip_limits) begin
      $display("limit outputs: below %0d, at -2048 %0d, at 2047 %0d, above %0d", limit_below,
               limit_low, limit_high, limit_above);
      if (limit_below == 0 || limit_low == 0 || limit_high == 0 || limit_above == 0)
        fail("the limit network missed a side of a limit");
      if (limit_clips != want_out_total)
        fail($sformatf(
             "the model counts %0d output clips, the testbench %0d", want_out_total, limit_clips));
    end else if (symbols_checked == 0 || inner_corr < symbols_checked) begin
      fail("too few unclipped corrections were checked");
    end
    $display(
        "slots %0d, live %0d, without correction %0d, symbols %0d, nonzero corrections %0d, reloads %0d",
        out_count, live_slots, nocorr_slots, symbols_checked, nonzero_corr, reloads_seen);
    $display("datapath resets %0d, bank reads during a load %0d", resets_done, reads_in_load);
    // The limit network is loaded only three times, so a read during a load is left to the
    // random seeds there.
    if (!clip_limits && reads_in_load == 0) fail("no bank read was made during a load");
    $display("corrections neither zero nor clipped %0d; clips: hidden %0d, output %0d", inner_corr,
             want_hid_total, want_out_total);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

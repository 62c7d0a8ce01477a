module bnq_cpr_tb;

  `include "bnq_defs.vh"

  import "DPI-C" function chandle bnq_ref_cpr_new();
  import "DPI-C" function void bnq_ref_cpr_slot(
    input chandle h,
    input bit [BNQ_CFG_W-1:0] cfg,
    input int tag,
    input int y[16]
  );
  import "DPI-C" function int bnq_ref_cpr_get(
    input chandle h,
    output int tag,
    output int v[16],
    output int slip[2],
    output int fb[4],
    output int sat_nco,
    output int sat_out
  );
  import "DPI-C" function longint bnq_ref_cpr_loop_clamps(input chandle h);

  localparam int CycleLimit = 4_000_000;
  localparam int Pads = BNQ_PADS;
  localparam real Pi = 3.14159265358979;

  typedef struct {
    int tag;
    int v[16];
    int slip[2];
    int fb[4];
  } expect_t;

  // KNOBS
  int target_slots;  // data slots before the closing stream
  int gap_pct;  // percent of cycles without a slot
  int allow_qam;
  int fixed_fmt;  // -1 random among the allowed formats
  int qam_fd;  // frequency loop on in 16QAM and 64QAM
  int fd_mode;  // 0 off, 1 on, 2 random per epoch
  int fixed_rate;  // -1 random
  int fixed_p;
  int fixed_n;
  int sweep_n;  // window code steps through 0 to 7, one per epoch
  int fixed_ki;  // -1 random
  int expect_loop_clip;
  int epoch_pct;  // chance in percent that a frame start lands new settings
  int stream_pct;  // chance in percent that a segment ends its stream
  int fd_across_pads;  // keep the frequency loop running across a stream end
  real freq_offset;  // radians per symbol
  real phase_noise;  // radians per symbol, random walk
  real noise_rms;  // in decision units
  int spike_per_mil;

  // DUT
  logic clk;
  logic rst_n;
  logic [BNQ_CFG_W-1:0] csr_cfg0;
  logic [BNQ_CFG_W-1:0] csr_cfg1;
  logic mimo_valid;
  logic [BNQ_TAG_W-1:0] mimo_tag;
  logic [BNQ_SYM_DATA_W-1:0] mimo_data;
  wire cpr_valid;
  wire [BNQ_TAG_W-1:0] cpr_tag;
  wire [BNQ_SYM_DATA_W-1:0] cpr_data;
  wire [1:0] cpr_slip;
  wire cpr_fb_valid;
  wire [BNQ_TAG_W-1:0] cpr_fb_tag;
  wire [BNQ_FB_W-1:0] cpr_fb_ref;
  wire [BNQ_SAT_CNT_W-1:0] cpr_sat_nco;
  wire [BNQ_SAT_CNT_W-1:0] cpr_sat_out;
  wire [BNQ_SAT_CNT_W-1:0] cpr_sat_loop;

  bnq_cpr u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr_cfg0    (csr_cfg0),
      .csr_cfg1    (csr_cfg1),
      .mimo_valid  (mimo_valid),
      .mimo_tag    (mimo_tag),
      .mimo_data   (mimo_data),
      .cpr_valid   (cpr_valid),
      .cpr_tag     (cpr_tag),
      .cpr_data    (cpr_data),
      .cpr_slip    (cpr_slip),
      .cpr_fb_valid(cpr_fb_valid),
      .cpr_fb_tag  (cpr_fb_tag),
      .cpr_fb_ref  (cpr_fb_ref),
      .cpr_sat_nco (cpr_sat_nco),
      .cpr_sat_out (cpr_sat_out),
      .cpr_sat_loop(cpr_sat_loop)
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // SCOREBOARD
  chandle model;
  expect_t out_q[$];
  expect_t fb_q[$];
  longint cycle;
  int errors;
  int out_checks;
  int fb_checks;
  int slips_seen;
  longint model_sat_nco;
  longint model_sat_out;
  longint dut_sat_nco;
  longint dut_sat_out;
  longint dut_sat_loop;
  int inflight[2];  // slots of each epoch parity not yet fed back
  int window_slots[8];  // data slots sent with each window code
  int loop_updates;  // frequency loop updates that reached the NCO

  function automatic int sext12(input logic [11:0] value);
    return int'($signed(value));
  endfunction

  task automatic drain_model();
    expect_t item;
    int tag;
    int v[16];
    int slip[2];
    int fb[4];
    int sat_nco;
    int sat_out;
    while (bnq_ref_cpr_get(
        model, tag, v, slip, fb, sat_nco, sat_out
    ) != 0) begin
      item.tag = tag;
      item.v = v;
      item.slip = slip;
      item.fb = fb;
      out_q.push_back(item);
      fb_q.push_back(item);
      model_sat_nco += sat_nco;
      model_sat_out += sat_out;
    end
  endtask

  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  task automatic report_error(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
    if (stop_on_fail) $fatal(1, "stopped at the first failed check");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      dut_sat_nco  <= dut_sat_nco + cpr_sat_nco;
      dut_sat_out  <= dut_sat_out + cpr_sat_out;
      dut_sat_loop <= dut_sat_loop + cpr_sat_loop;
    end
    if (rst_n && u_dut.u_nco.nco_apply) loop_updates++;
    if (rst_n && cpr_valid) begin
      expect_t item;
      if (out_q.size() == 0) begin
        report_error("output slot without a model slot");
      end else begin
        item = out_q.pop_front();
        out_checks++;
        if (cpr_tag !== item.tag[BNQ_TAG_W-1:0]) begin
          report_error($sformatf("tag %02x, model %02x", cpr_tag, item.tag));
        end
        if (cpr_slip !== {item.slip[1][0], item.slip[0][0]}) begin
          report_error(
              $sformatf(
              "slot tag %02x slip %b, model %0d%0d", cpr_tag, cpr_slip, item.slip[1], item.slip[0]
              ));
        end
        if (cpr_slip != 2'b00) slips_seen++;
        for (int k = 0; k < 16; k++) begin
          if (sext12(cpr_data[k*12+:12]) !== item.v[k]) begin
            report_error($sformatf(
                         "slot tag %02x v[%0d] = %0d, model %0d",
                         cpr_tag,
                         k,
                         sext12(
                             cpr_data[k*12+:12]
                         ),
                         item.v[k]
                         ));
          end
        end
      end
    end
    if (rst_n && cpr_fb_valid) begin
      expect_t item;
      if (fb_q.size() == 0) begin
        report_error("feedback without a model slot");
      end else begin
        item = fb_q.pop_front();
        fb_checks++;
        inflight[cpr_fb_tag[BNQ_TAG_EPOCH]]--;
        if (cpr_fb_tag !== item.tag[BNQ_TAG_W-1:0]) begin
          report_error($sformatf("feedback tag %02x, model %02x", cpr_fb_tag, item.tag));
        end
        for (int k = 0; k < 4; k++) begin
          if (sext12(cpr_fb_ref[k*12+:12]) !== item.fb[k]) begin
            report_error($sformatf(
                         "feedback tag %02x ref[%0d] = %0d, model %0d",
                         cpr_fb_tag,
                         k,
                         sext12(
                             cpr_fb_ref[k*12+:12]
                         ),
                         item.fb[k]
                         ));
          end
        end
      end
    end
  end

  // SETTINGS
  logic [BNQ_CFG_W-1:0] cfg_next;
  int cur_rate;
  int cur_dec;
  int cur_fmt;
  int cur_n;
  int epochs;

  function automatic logic [BNQ_CFG_W-1:0] random_cfg(input int restart);
    logic [BNQ_CFG_W-1:0] cfg;
    int fmt;
    int dec_max;
    cfg = '0;
    fmt = (fixed_fmt >= 0) ? fixed_fmt : allow_qam ? $urandom_range(2, 0) : 0;
    dec_max = (fmt == 0) ? 9 : (fmt == 1) ? 8 : 7;
    cfg[BNQ_CFG_RATE+:2] = (fixed_rate >= 0) ? fixed_rate[1:0] : 2'($urandom_range(2, 0));
    cfg[BNQ_CFG_FMT+:2] = 2'(fmt);
    cfg[BNQ_CFG_BPS_P+:2] = (fixed_p >= 0) ? fixed_p[1:0] : 2'($urandom_range(2, 0));
    cfg[BNQ_CFG_BPS_N+:3] = (sweep_n != 0) ? 3'(epochs % 8) :
        (fixed_n >= 0) ? fixed_n[2:0] : 3'($urandom_range(7, 0));
    cfg[BNQ_CFG_DEC_SHIFT+:4] = 4'($urandom_range(dec_max, 5));
    // The decision-aided detector of 16QAM and 64QAM is not built yet.
    cfg[BNQ_CFG_FD_EN] = (fmt != 0 && !qam_fd) ?
        1'b0 : (fd_mode == 2) ? 1'($urandom_range(1, 0)) : 1'(fd_mode);
    cfg[BNQ_CFG_FD_BLK+:3] = 3'($urandom_range(3, (fmt == 0) ? 0 : 2));
    cfg[BNQ_CFG_FD_KI+:5] = (fixed_ki >= 0) ? fixed_ki[4:0] : 5'($urandom_range(16, 6));
    cfg[BNQ_CFG_FD_KP+:5] = 5'($urandom_range(14, 4));
    cfg[BNQ_CFG_SLIP_THR+:16] = ($urandom_range(3, 0) == 0) ? 16'($urandom_range(8192, 0)) :
        16'h1C00;
    cfg[BNQ_CFG_NCO_F0+:24] = 24'($signed($urandom_range(4000, 0)) - 2000);
    cfg[BNQ_CFG_RESTART] = 1'(restart);
    return cfg;
  endfunction

  // STIMULUS
  int  tx_slots;
  int  data_slots;
  bit  stream_open;
  bit  first_slot;
  int  beats_in_seg;
  int  slot_in_beat;
  int  slots_per_beat;
  int  beats_left;
  int  pads_left;
  bit  epoch_q;
  bit  seg_q;
  bit  fd_on;
  real carrier_phase;
  real symbol_freq;

  task automatic idle_cycle();
    mimo_valid <= 1'b0;
    mimo_tag   <= '0;
    mimo_data  <= '0;
    @(posedge clk);
  endtask

  // New settings go into the set of the other parity once none of its slots is left in the unit.
  task automatic new_epoch(input int restart);
    logic [BNQ_CFG_W-1:0] cfg;
    cfg = random_cfg(restart);
    while (inflight[!epoch_q] != 0) idle_cycle();
    if (epoch_q) csr_cfg0 <= cfg;
    else csr_cfg1 <= cfg;
    epoch_q = !epoch_q;
    cur_rate = cfg[BNQ_CFG_RATE+:2];
    cur_fmt = cfg[BNQ_CFG_FMT+:2];
    cur_dec = cfg[BNQ_CFG_DEC_SHIFT+:4];
    cur_n = cfg[BNQ_CFG_BPS_N+:3];
    epochs++;
    fd_on = cfg[BNQ_CFG_FD_EN];
    slots_per_beat = 1 << cur_rate;
  endtask

  function automatic int constellation(input int fmt);
    int levels;
    levels = (fmt == 0) ? 2 : (fmt == 1) ? 4 : 8;
    return 2 * $urandom_range(levels - 1, 0) - (levels - 1);
  endfunction

  function automatic int clip12(input real value);
    int rounded;
    rounded = $rtoi(value + ((value < 0.0) ? -0.5 : 0.5));
    if (rounded > 2047) rounded = 2047;
    if (rounded < -2048) rounded = -2048;
    return rounded;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1_000_000, 1))) / 1_000_001.0;
    u2 = (real'($urandom_range(1_000_000, 0))) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  task automatic send_slot(input bit pad, input logic [BNQ_TAG_W-1:0] tag);
    int y[16];
    logic [BNQ_SYM_DATA_W-1:0] data;
    int lanes;
    real unit;
    data = '0;
    foreach (y[k]) y[k] = 0;
    lanes = 4 >> cur_rate;
    unit  = real'(1 << cur_dec);
    if (!pad) begin
      for (int lane = 0; lane < lanes; lane++) begin
        carrier_phase = carrier_phase + symbol_freq + phase_noise * gauss();
        for (int pol = 0; pol < 2; pol++) begin
          real re;
          real im;
          real scale;
          re = real'(constellation(cur_fmt));
          im = real'(constellation(cur_fmt));
          scale = unit;
          if ($urandom_range(999, 0) < spike_per_mil) scale = unit * 6.0;
          y[(2*lane+pol)*2] = clip12(
              scale * (re * $cos(
                  carrier_phase + pol
              ) - im * $sin(
                  carrier_phase + pol)) + noise_rms * unit * gauss()
          );
          y[(2*lane+pol)*2+1] = clip12(
              scale * (re * $sin(
                  carrier_phase + pol
              ) + im * $cos(
                  carrier_phase + pol)) + noise_rms * unit * gauss()
          );
        end
      end
      foreach (y[k]) data[k*12+:12] = 12'(y[k]);
    end
    mimo_valid <= 1'b1;
    mimo_tag   <= tag;
    mimo_data  <= data;
    inflight[tag[BNQ_TAG_EPOCH]]++;
    tx_slots++;
    @(posedge clk);
    bnq_ref_cpr_slot(model, tag[BNQ_TAG_EPOCH] ? csr_cfg1 : csr_cfg0, int'(tag), y);
    drain_model();
  endtask

  task automatic run_stimulus();
    logic [BNQ_TAG_W-1:0] tag;
    stream_open = 0;
    first_slot = 1;
    epoch_q = 0;
    seg_q = 0;
    fd_on = 0;
    new_epoch(1);
    while (data_slots < target_slots || stream_open || pads_left > 0) begin
      if ($urandom_range(99, 0) < gap_pct) begin
        idle_cycle();
        continue;
      end
      tag = '0;
      if (pads_left > 0) begin
        tag[BNQ_TAG_PAD]   = 1'b1;
        tag[BNQ_TAG_EPOCH] = epoch_q;
        tag[BNQ_TAG_SEG]   = seg_q;
        pads_left--;
        send_slot(1'b1, tag);
        continue;
      end
      if (slot_in_beat == 0) begin
        bit land;
        bit new_stream;
        new_stream = !stream_open;
        land = 0;
        if (new_stream) begin
          land = first_slot || ($urandom_range(99, 0) < epoch_pct) || (fd_on && !fd_across_pads);
          beats_left = $urandom_range(80, 16);
          beats_in_seg = 0;
        end else if (beats_in_seg >= 16 && $urandom_range(99, 0) < epoch_pct) begin
          land = 1;
        end
        if (land) begin
          if (!first_slot) new_epoch($urandom_range(3, 0) == 0);
          tag[BNQ_TAG_ESTART] = 1'b1;
          tag[BNQ_TAG_SOF] = 1'b1;
          beats_in_seg = 0;
        end
        if (new_stream) begin
          tag[BNQ_TAG_SSTART] = 1'b1;
          tag[BNQ_TAG_SOF] = 1'b1;
          stream_open = 1;
        end
        if (land || new_stream) seg_q = !seg_q;
        tag[BNQ_TAG_BEAT] = 1'b1;
        beats_in_seg++;
        beats_left--;
        first_slot = 0;
      end
      tag[BNQ_TAG_EPOCH] = epoch_q;
      tag[BNQ_TAG_SEG]   = seg_q;
      if (beats_left == 0 && slot_in_beat == slots_per_beat - 1) begin
        // Close the stream only once enough data went through.
        if (beats_in_seg < BNQ_MIN_STREAM) begin
          beats_left = BNQ_MIN_STREAM - beats_in_seg;
        end else if (data_slots + 1 >= target_slots || $urandom_range(99, 0) < stream_pct) begin
          tag[BNQ_TAG_LAST] = 1'b1;
        end else begin
          beats_left = $urandom_range(40, 16);
        end
      end
      send_slot(1'b0, tag);
      data_slots++;
      window_slots[cur_n]++;
      slot_in_beat = (slot_in_beat + 1) % slots_per_beat;
      if (tag[BNQ_TAG_LAST]) begin
        stream_open = 0;
        pads_left   = Pads;
      end
    end
    idle_cycle();
  endtask

  initial begin
    if (!$value$plusargs("slots=%d", target_slots)) target_slots = 3000;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("qam=%d", allow_qam)) allow_qam = 0;
    if (!$value$plusargs("fmt=%d", fixed_fmt)) fixed_fmt = -1;
    if (!$value$plusargs("qam_fd=%d", qam_fd)) qam_fd = 1;
    if (!$value$plusargs("fd=%d", fd_mode)) fd_mode = 2;
    if (!$value$plusargs("rate=%d", fixed_rate)) fixed_rate = -1;
    if (!$value$plusargs("p=%d", fixed_p)) fixed_p = -1;
    if (!$value$plusargs("n=%d", fixed_n)) fixed_n = -1;
    if (!$value$plusargs("sweep_n=%d", sweep_n)) sweep_n = 0;
    if (!$value$plusargs("ki=%d", fixed_ki)) fixed_ki = -1;
    if (!$value$plusargs("loop_clip=%d", expect_loop_clip)) expect_loop_clip = 0;
    if (!$value$plusargs("epoch=%d", epoch_pct)) epoch_pct = 10;
    if (!$value$plusargs("stream=%d", stream_pct)) stream_pct = 30;
    if (!$value$plusargs("fd_pads=%d", fd_across_pads)) fd_across_pads = 0;
    if (!$value$plusargs("spike=%d", spike_per_mil)) spike_per_mil = 3;
    if (!$value$plusargs("freq=%f", freq_offset)) freq_offset = 0.002;
    if (!$value$plusargs("pn=%f", phase_noise)) phase_noise = 0.01;
    if (!$value$plusargs("noise=%f", noise_rms)) noise_rms = 0.15;
    symbol_freq = freq_offset;
    carrier_phase = 0.3;

    model = bnq_ref_cpr_new();
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    csr_cfg0 = '0;
    csr_cfg1 = '0;
    mimo_valid = 1'b0;
    mimo_tag = '0;
    mimo_data = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    run_stimulus();

    // DRAIN
    repeat (400) @(posedge clk);
    if (out_q.size() != 0)
      report_error($sformatf("%0d model slots never left the unit", out_q.size()));
    if (fb_q.size() != 0)
      report_error($sformatf("%0d model feedback slots never left the unit", fb_q.size()));
    if (out_checks != tx_slots)
      report_error($sformatf("%0d slots in, %0d out", tx_slots, out_checks));
    if (dut_sat_nco != model_sat_nco) begin
      report_error($sformatf("NCO clips %0d, model %0d", dut_sat_nco, model_sat_nco));
    end
    if (dut_sat_out != model_sat_out) begin
      report_error($sformatf("CPR clips %0d, model %0d", dut_sat_out, model_sat_out));
    end
    $display("slots %0d (data %0d), outputs checked %0d, feedback checked %0d, slips %0d",
             tx_slots, data_slots, out_checks, fb_checks, slips_seen);
    if (fd_mode == 1 && loop_updates == 0) report_error("the frequency loop never updated the NCO");
    if (expect_loop_clip != 0 && dut_sat_loop == 0)
      report_error("the loop frequency never clamped");
    if (dut_sat_loop != bnq_ref_cpr_loop_clamps(model))
      report_error($sformatf("loop clamps %0d, model %0d", dut_sat_loop, bnq_ref_cpr_loop_clamps(model)));
    $display("loop updates applied %0d", loop_updates);
    $display("data slots by window code: %0d %0d %0d %0d %0d %0d %0d %0d", window_slots[0],
             window_slots[1], window_slots[2], window_slots[3], window_slots[4], window_slots[5],
             window_slots[6], window_slots[7]);
    if (sweep_n != 0) begin
      foreach (window_slots[code]) begin
        if (window_slots[code] == 0) report_error($sformatf("no data slot with window code %0d", code));
      end
    end
    $display("clips: NCO %0d, CPR %0d, loop %0d", dut_sat_nco, dut_sat_out, dut_sat_loop);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      $error("cycle limit reached");
      $display("TEST FAILED");
      $finish;
    end
  end

endmodule

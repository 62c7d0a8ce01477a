module bnq_inout_tb;

  `include "bnq_defs.vh"

  localparam int MaxBeats = 4096;

  // REFERENCE MODEL
  import "DPI-C" function void bnq_inout_agc_reset();
  import "DPI-C" function int bnq_inout_agc_slot(
    input bit [BNQ_CFG_W-1:0] cfg,
    input int estart,
    input int first,
    input int raw[32],
    output int y[32]
  );
  import "DPI-C" function int bnq_inout_out_value(
    input  int v,
    input  int c,
    input  int shift,
    output int clip
  );

  // SCENARIO
  int mode0;  // RATE of epoch 0
  int mode1;  // RATE of epoch 1, used after a landing
  int load;  // arrival probability in percent
  int burst;  // cycles of back-to-back beats at the start of every 64
  int sof_pct;
  int last_pct;
  int delay;  // cycles of the stand-in for the middle units
  int beats;
  int gain;
  int out_shift;
  int use_corr;
  int land_at;  // cycle from which csr_land_ok is offered, 0 for never
  int land_every;  // cycles from a landing to the next offer, 0 for one landing only
  int agc_en;
  int agc_shift;
  int agc_target;
  int restart;

  logic clk;
  logic rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // DUT SIGNALS
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [BNQ_S_TDATA_W-1:0] s_axis_tdata;
  logic [0:0] s_axis_tuser;
  logic s_axis_tlast;
  logic [BNQ_CFG_W-1:0] csr_cfg0;
  logic [BNQ_CFG_W-1:0] csr_cfg1;
  logic drain_ready;
  logic csr_epoch;
  logic csr_land_ok;
  logic [BNQ_TIME_W-1:0] out_time;
  logic in_land;
  logic in_valid;
  logic [BNQ_TAG_W-1:0] in_tag;
  logic [BNQ_IN_DATA_W-1:0] in_data;
  logic in_stamp_valid;
  logic [BNQ_TIME_W-1:0] in_stamp;
  logic in_beat;
  logic in_overrun;
  logic in_short;
  logic [BNQ_SAT_CNT_W-1:0] in_sat_agc;
  logic [BNQ_SAT_CNT_W-1:0] in_sat_loop;
  logic mlp_valid;
  logic [BNQ_TAG_W-1:0] mlp_tag;
  logic [BNQ_SYM_DATA_W-1:0] mlp_lin;
  logic [BNQ_SYM_DATA_W-1:0] mlp_corr;
  logic [1:0] mlp_slip;
  logic mlp_nocorr;
  logic mlp_done;
  logic m_axis_tvalid;
  logic [BNQ_M_TDATA_W-1:0] m_axis_tdata;
  logic [BNQ_M_TUSER_W-1:0] m_axis_tuser;
  logic m_axis_tlast;
  logic out_beat;
  logic out_late;
  logic out_epoch_done;
  logic [BNQ_SAT_CNT_W-1:0] out_sat;

  bnq_in u_in (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .csr_cfg0      (csr_cfg0),
      .csr_cfg1      (csr_cfg1),
      .drain_ready   (drain_ready),
      .csr_epoch     (csr_epoch),
      .csr_land_ok   (csr_land_ok),
      .drain_hold    (1'b0),
      .mon_snap_arm  (1'b0),
      .out_time      (out_time),
      .in_land       (in_land),
      .in_valid      (in_valid),
      .in_tag        (in_tag),
      .in_data       (in_data),
      .in_stamp_valid(in_stamp_valid),
      .in_stamp      (in_stamp),
      .in_beat       (in_beat),
      .in_overrun    (in_overrun),
      .in_short      (in_short),
      .in_sat_agc    (in_sat_agc),
      .in_sat_loop   (in_sat_loop)
  );

  bnq_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_cfg0      (csr_cfg0),
      .csr_cfg1      (csr_cfg1),
      .mlp_valid     (mlp_valid),
      .mlp_tag       (mlp_tag),
      .mlp_lin       (mlp_lin),
      .mlp_corr      (mlp_corr),
      .mlp_slip      (mlp_slip),
      .mlp_nocorr    (mlp_nocorr),
      .mlp_done      (mlp_done),
      .in_stamp_valid(in_stamp_valid),
      .in_stamp      (in_stamp),
      .drain_hold    (1'b0),
      .out_time      (out_time),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .out_beat      (out_beat),
      .out_late      (out_late),
      .out_epoch_done(out_epoch_done),
      .out_sat       (out_sat)
  );

  // ARITHMETIC OF THE TESTBENCH
  function automatic int sat(input longint x, input int w);
    longint hi = (64'sd1 <<< (w - 1)) - 1;
    longint lo = -(64'sd1 <<< (w - 1));
    return int'((x > hi) ? hi : (x < lo) ? lo : x);
  endfunction

  function automatic int mix(input int a, input int b);
    int unsigned h = 32'h9e3779b9 ^ a;
    h = (h ^ (h >> 16)) * 32'h85ebca6b;
    h = h ^ b;
    h = (h ^ (h >> 13)) * 32'hc2b2ae35;
    return int'(h ^ (h >> 16));
  endfunction

  function automatic int slots_of(input int rate);
    return (rate == 0) ? 1 : (rate == 1) ? 2 : 4;
  endfunction

  function automatic logic [BNQ_CFG_W-1:0] settings(input int rate);
    logic [BNQ_CFG_W-1:0] cfg = '0;
    cfg[BNQ_CFG_RATE+:2] = rate[1:0];
    cfg[BNQ_CFG_AGC_EN] = agc_en[0];
    cfg[BNQ_CFG_AGC_SHIFT+:4] = agc_shift[3:0];
    cfg[BNQ_CFG_AGC_INIT+:16] = gain[15:0];
    cfg[BNQ_CFG_AGC_TARGET+:16] = agc_target[15:0];
    cfg[BNQ_CFG_RESTART] = restart[0];
    cfg[BNQ_CFG_OUT_SHIFT+:2] = out_shift[1:0];
    return cfg;
  endfunction

  // Stand-in values of the middle units for data slot n
  function automatic int corr_value(input int n, input int index);
    return use_corr ? (mix(n, index) % 700) : 0;
  endfunction

  function automatic int lin_value(input int v, input int n, input int index);
    // The linear symbol is the AGC output scaled up, so the requantization sees large values too.
    return sat(longint'(v) * (1 + (mix(n, 100 + index) & 3)), BNQ_SYM_W);
  endfunction

  // REFERENCE BEATS
  typedef struct {
    longint arrival;
    logic [BNQ_S_TDATA_W-1:0] data;
    bit sof;
    bit tlast;
    bit dropped;
    bit landed;
    longint start;
    longint finish;
    int nslots;
    int epoch;
    bit seg;
    bit sstart;
    bit estart;
    bit honour;
    bit short_last;
    int first_slot;  // running number of its first data slot
  } beat_t;

  beat_t ref_beat[MaxBeats];
  int ref_count;
  int checks;
  int errors;
  int overruns;
  int replaced;
  int inherited;
  int shorts;
  int lands;
  int lates;
  int pads;
  int released;
  int ref_epoch;
  logic [BNQ_CFG_W-1:0] cfg_of[2];

  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  task automatic fail(input string text);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycle, text);
    if (stop_on_fail) $fatal(1, "stopped at the first failed check");
  endtask

  // Stream state over the beats that survive, from the first one on.
  task automatic stream_state(input int upto, output bit open, output int count, output bit seg,
                              output bit fresh);
    open  = 0;
    count = 0;
    seg   = 0;
    fresh = 1;
    for (int i = 0; i < upto; i++) begin
      if (!ref_beat[i].dropped) begin
        bit starts = !open;
        bit new_seg = starts || ref_beat[i].landed;
        count = new_seg ? 1 : ((count >= 16) ? 16 : count + 1);
        seg   = seg ^ new_seg;
        open  = !(ref_beat[i].tlast && count >= 16);
        fresh = 0;
      end
    end
  endtask

  function automatic int last_alive(input int limit);
    for (int i = limit - 1; i >= 0; i--) begin
      if (!ref_beat[i].dropped) return i;
    end
    return -1;
  endfunction

  // ARRIVAL RULE
  task automatic ref_arrival(input logic [BNQ_S_TDATA_W-1:0] data, input bit sof, input bit tlast,
                             input bit land_ok, output bit exp_overrun, output bit exp_land);
    int occupied = 0;
    int waiting = -1;
    int prev;
    bit open;
    bit fresh;
    bit seg;
    int count;
    bit inherit = 0;
    beat_t b;

    for (int i = 0; i < ref_count; i++) begin
      if (!ref_beat[i].dropped && ref_beat[i].finish >= cycle) begin
        occupied++;
        if (ref_beat[i].start > cycle) waiting = i;
      end
    end

    exp_overrun = occupied >= 2;
    exp_land = 0;
    b.arrival = cycle;
    b.data = data;
    b.sof = sof;
    b.tlast = tlast;
    b.dropped = 0;
    b.landed = 0;
    if (exp_overrun && !sof) begin
      b.dropped = 1;
    end else begin
      if (exp_overrun) begin
        ref_beat[waiting].dropped = 1;
        replaced++;
        inherit = ref_beat[waiting].landed;
        inherited += inherit;
      end
      stream_state(ref_count, open, count, seg, fresh);
      if (inherit) begin
        b.landed = 1;
      end else if (sof && land_ok && (!open || count >= 16)) begin
        b.landed = 1;
        exp_land = 1;
      end
    end

    ref_beat[ref_count] = b;
    ref_count++;
    if (b.dropped) return;

    // Derive the beat's own fields from the stream state including it.
    if (exp_land) ref_epoch = 1 - ref_epoch;
    ref_beat[ref_count-1].epoch  = ref_epoch;
    ref_beat[ref_count-1].sstart = !open;
    ref_beat[ref_count-1].estart = b.landed || fresh;
    stream_state(ref_count, open, count, seg, fresh);
    ref_beat[ref_count-1].seg = seg;
    ref_beat[ref_count-1].honour = tlast && count >= 16;
    ref_beat[ref_count-1].short_last = tlast && count < 16;
    ref_beat[ref_count-1].nslots = slots_of(cfg_of[ref_epoch][BNQ_CFG_RATE+:2]);
    prev = last_alive(ref_count - 1);
    ref_beat[ref_count-1].start = cycle + 1;
    ref_beat[ref_count-1].first_slot = 0;
    if (prev >= 0) begin
      if (ref_beat[prev].finish + 1 > cycle + 1)
        ref_beat[ref_count-1].start = ref_beat[prev].finish + 1;
      ref_beat[ref_count-1].first_slot = ref_beat[prev].first_slot + ref_beat[prev].nslots;
    end
    ref_beat[ref_count-1].finish = ref_beat[ref_count-1].start + ref_beat[ref_count-1].nslots - 1;
  endtask

  // AGC REFERENCE
  // Slots are run through it in their order, and every AGC output is kept by data slot number.
  bit agc_loaded;
  int agc_y[int][2][8][2];  // data slot, polarization, lane, component
  int agc_clips;
  int agc_clamps;
  int out_clips;
  int sum_sat_agc;
  int sum_sat_loop;
  int sum_sat_out;

  task automatic agc_slot(input int n, input int beat, input int slot, input bit estart);
    int s = 4 / ref_beat[beat].nslots;
    int raw[32];
    int y[32];
    int counts;
    for (int k = 0; k < 8; k++) begin
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < 2; c++) begin
          raw[(k*2+p)*2+c] = (k < 2 * s) ?
              $signed(ref_beat[beat].data[32*(2*s*slot+k)+16*p+8*c+:8]) : 0;
        end
      end
    end
    counts = bnq_inout_agc_slot(cfg_of[ref_beat[beat].epoch], estart, !agc_loaded, raw, y);
    agc_loaded = 1;
    agc_clips += counts % 256;
    agc_clamps += counts / 256;
    for (int k = 0; k < 8; k++) begin
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < 2; c++) agc_y[n][p][k][c] = y[(k*2+p)*2+c];
      end
    end
  endtask

  // EXPECTED SLOT OF A CUTTER CYCLE
  task automatic ref_slot(input longint at, output bit valid, output logic [BNQ_TAG_W-1:0] tag,
                          output logic [BNQ_IN_DATA_W-1:0] data, output int beat, output int slot);
    int ended = -1;
    valid = 0;
    tag   = '0;
    data  = '0;
    beat  = -1;
    slot  = 0;
    for (int i = 0; i < ref_count; i++) begin
      if (ref_beat[i].dropped) continue;
      if (ref_beat[i].start <= at && ref_beat[i].finish >= at) beat = i;
      if (ref_beat[i].finish < at) ended = i;
    end
    if (beat >= 0) begin
      slot = int'(at - ref_beat[beat].start);
      valid = 1;
      tag[BNQ_TAG_EPOCH] = ref_beat[beat].epoch[0];
      tag[BNQ_TAG_SEG] = ref_beat[beat].seg;
      tag[BNQ_TAG_SOF] = ref_beat[beat].sof && slot == 0;
      tag[BNQ_TAG_BEAT] = slot == 0;
      tag[BNQ_TAG_LAST] = ref_beat[beat].honour && slot == ref_beat[beat].nslots - 1;
      tag[BNQ_TAG_ESTART] = ref_beat[beat].estart && slot == 0;
      tag[BNQ_TAG_SSTART] = ref_beat[beat].sstart && slot == 0;
    end else if (ended >= 0 && ref_beat[ended].honour && at - ref_beat[ended].finish <= BNQ_PADS) begin
      valid = 1;
      tag[BNQ_TAG_PAD] = 1'b1;
      tag[BNQ_TAG_EPOCH] = ref_beat[ended].epoch[0];
      tag[BNQ_TAG_SEG] = ref_beat[ended].seg;
    end
  endtask

  // STAND-IN FOR THE MIDDLE UNITS
  // Slots are delayed by a fixed number of cycles, and each data slot gets its linear symbols,
  // corrections and flags from its running number.
  logic mid_valid[$];
  logic [BNQ_TAG_W-1:0] mid_tag[$];
  logic [BNQ_IN_DATA_W-1:0] mid_data[$];
  int mid_slots;

  task automatic middle_fill(input int n, input logic [BNQ_IN_DATA_W-1:0] data, input bit pad);
    mlp_lin <= '0;
    mlp_corr <= '0;
    mlp_slip <= '0;
    mlp_nocorr <= 1'b0;
    mlp_done <= 1'b0;
    if (pad) return;
    for (int i = 0; i < BNQ_LANES; i++) begin
      for (int j = 0; j < 4; j++) begin
        int v = $signed(data[((2*(2*i)+j/2)*2+j%2)*BNQ_AGC_W+:BNQ_AGC_W]);
        mlp_lin[(4*i+j)*BNQ_SYM_W+:BNQ_SYM_W] <= lin_value(v, n, 4 * i + j);
        mlp_corr[(4*i+j)*BNQ_CORR_W+:BNQ_CORR_W] <= corr_value(n, 4 * i + j);
      end
    end
    mlp_slip   <= (mix(n, 7) % 23 == 0) ? 2'(1 + (mix(n, 8) & 1)) : 2'b00;
    mlp_nocorr <= mix(n, 9) % 17 == 0;
    mlp_done   <= mix(n, 10) % 29 == 0;
  endtask

  // EXPECTED OUTPUT BEAT
  typedef struct {
    longint release_at;
    bit late;
    logic [BNQ_M_TDATA_W-1:0] data;
    logic [BNQ_M_TUSER_W-1:0] user;
    bit last;
    bit done;
  } out_t;

  out_t exp_out[$];
  longint last_release;

  task automatic ref_output(input int b);
    out_t o;
    int s = 4 / ref_beat[b].nslots;
    int shift = cfg_of[ref_beat[b].epoch][BNQ_CFG_OUT_SHIFT+:2];
    longint due = ref_beat[b].arrival + BNQ_LATENCY;
    longint ready = ref_beat[b].finish + 3 + delay + 4;
    o.data = '0;
    o.user = '0;
    o.done = 0;
    o.user[0] = ref_beat[b].sof;
    o.last = ref_beat[b].honour;
    for (int q = 0; q < ref_beat[b].nslots; q++) begin
      int n = ref_beat[b].first_slot + q;
      o.user[2] |= (mix(n, 7) % 23 == 0);
      o.user[3] |= (mix(n, 9) % 17 == 0);
      o.done |= (mix(n, 10) % 29 == 0);
      for (int i = 0; i < s; i++) begin
        for (int j = 0; j < 4; j++) begin
          int v = lin_value(agc_y[n][j/2][2*i][j%2], n, 4 * i + j);
          int clip;
          int r = bnq_inout_out_value(v, corr_value(n, 4 * i + j), shift, clip);
          if (clip != 0) begin
            o.user[1] = 1;
            out_clips++;
          end
          o.data[(s*q+i)*40+10*j+:10] = r[9:0];
        end
      end
    end
    o.release_at = due;
    if (ready > o.release_at) o.release_at = ready;
    if (last_release + 1 > o.release_at) o.release_at = last_release + 1;
    o.late = o.release_at > due;
    last_release = o.release_at;
    exp_out.push_back(o);
  endtask

  // SOURCE
  int sent;
  bit land_offer;

  task automatic drive_next();
    bit go;
    go = (sent < beats) && (($urandom % 100) < load || (cycle % 64) < burst);
    s_axis_tvalid <= go;
    s_axis_tuser  <= (($urandom % 100) < sof_pct) || sent == 0;
    s_axis_tlast  <= ($urandom % 100) < last_pct;
    for (int w = 0; w < 8; w++) s_axis_tdata[32*w+:32] <= $urandom;
    csr_land_ok <= land_offer;
  endtask

  // CHECKS, ONE CYCLE AT A TIME

  always @(posedge clk) begin
    if (rst_n) begin
      bit exp_overrun;
      bit exp_land;
      bit exp_valid;
      logic [BNQ_TAG_W-1:0] exp_tag;
      logic [BNQ_IN_DATA_W-1:0] exp_data;
      int beat;
      int slot;

      // Slot leaving the input unit, cut three cycles earlier
      ref_slot(cycle - 3, exp_valid, exp_tag, exp_data, beat, slot);
      if (exp_valid && !exp_tag[BNQ_TAG_PAD]) begin
        automatic int n = ref_beat[beat].first_slot + slot;
        agc_slot(n, beat, slot, exp_tag[BNQ_TAG_ESTART]);
        for (int k = 0; k < 8; k++) begin
          for (int p = 0; p < 2; p++) begin
            for (int c = 0; c < 2; c++) begin
              exp_data[((2*k+p)*2+c)*BNQ_AGC_W+:BNQ_AGC_W] = agc_y[n][p][k][c][BNQ_AGC_W-1:0];
            end
          end
        end
        if (slot == ref_beat[beat].nslots - 1) ref_output(beat);
      end
      checks++;
      if (in_valid !== exp_valid) begin
        fail($sformatf("in_valid %b, expected %b", in_valid, exp_valid));
      end else if (exp_valid && in_tag !== exp_tag) begin
        fail($sformatf("in_tag %b, expected %b (beat %0d slot %0d)", in_tag, exp_tag, beat, slot));
      end else if (exp_valid && in_data !== exp_data) begin
        fail($sformatf("in_data differs (beat %0d slot %0d)", beat, slot));
      end
      if (exp_valid && exp_tag[BNQ_TAG_PAD]) pads++;

      // Stamp and short tlast on entry to the cutter
      ref_slot(cycle, exp_valid, exp_tag, exp_data, beat, slot);
      if (in_stamp_valid !== (exp_valid && exp_tag[BNQ_TAG_BEAT])) begin
        fail($sformatf("in_stamp_valid %b", in_stamp_valid));
      end else if (in_stamp_valid) begin
        if (in_stamp !== BNQ_TIME_W'(ref_beat[beat].arrival))
          fail("in_stamp is not the arrival time");
        if (in_short !== ref_beat[beat].short_last) fail("in_short differs");
        if (in_short) shorts++;
      end else if (in_short) begin
        fail("in_short without a beat entering the cutter");
      end

      // Output beat
      if (exp_out.size() > 0 && exp_out[0].release_at < cycle) begin
        fail($sformatf("output beat due at %0d missing", exp_out[0].release_at));
        void'(exp_out.pop_front());
      end
      if (m_axis_tvalid) begin
        if (exp_out.size() == 0) begin
          fail("unexpected output beat");
        end else begin
          automatic out_t o = exp_out.pop_front();
          checks++;
          released++;
          if (o.late) lates++;
          if (o.release_at != cycle)
            fail($sformatf("beat released at %0d, due %0d", cycle, o.release_at));
          if (m_axis_tdata !== o.data)
            fail($sformatf("tdata %h, expected %h", m_axis_tdata, o.data));
          if (m_axis_tuser !== o.user)
            fail($sformatf("tuser %b, expected %b", m_axis_tuser, o.user));
          if (m_axis_tlast !== o.last) fail("tlast differs");
          if (out_late !== o.late) fail("out_late differs");
          if (out_epoch_done !== o.done) fail("out_epoch_done differs");
        end
      end

      // Arrival
      if (s_axis_tvalid && s_axis_tready) begin
        ref_arrival(s_axis_tdata, s_axis_tuser[0], s_axis_tlast, csr_land_ok, exp_overrun,
                    exp_land);
        sent++;
        checks++;
        if (in_overrun !== exp_overrun)
          fail($sformatf("in_overrun %b, expected %b", in_overrun, exp_overrun));
        if (in_land !== exp_land) fail($sformatf("in_land %b, expected %b", in_land, exp_land));
        if (exp_overrun) overruns++;
        if (exp_land) lands++;
      end else if (in_overrun || in_land) begin
        fail("in_overrun or in_land without an arrival");
      end
      if (in_land) begin
        csr_epoch <= ~csr_epoch;
        land_offer = 0;
        if (land_every > 0) land_at = int'(cycle) + land_every;
      end
      if (land_at > 0 && cycle == land_at) land_offer = 1;
    end
  end

  // MIDDLE DELAY LINE
  always @(posedge clk) begin
    if (!rst_n) begin
      mlp_valid <= 1'b0;
      mlp_tag   <= '0;
    end else begin
      mid_valid.push_back(in_valid);
      mid_tag.push_back(in_tag);
      mid_data.push_back(in_data);
      if (mid_valid.size() > delay - 1) begin
        automatic logic v = mid_valid.pop_front();
        automatic logic [BNQ_TAG_W-1:0] t = mid_tag.pop_front();
        automatic logic [BNQ_IN_DATA_W-1:0] d = mid_data.pop_front();
        mlp_valid <= v;
        mlp_tag   <= t;
        middle_fill(mid_slots, d, !v || t[BNQ_TAG_PAD]);
        if (v && !t[BNQ_TAG_PAD]) mid_slots++;
      end else begin
        mlp_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      sum_sat_agc += in_sat_agc;
      sum_sat_loop += in_sat_loop;
      sum_sat_out += out_sat;
    end
  end

  // RUN
  initial begin
    if (!$value$plusargs("mode0=%d", mode0)) mode0 = 0;
    if (!$value$plusargs("mode1=%d", mode1)) mode1 = mode0;
    if (!$value$plusargs("load=%d", load)) load = 100;
    if (!$value$plusargs("burst=%d", burst)) burst = 0;
    if (!$value$plusargs("sof=%d", sof_pct)) sof_pct = 5;
    if (!$value$plusargs("last=%d", last_pct)) last_pct = 3;
    if (!$value$plusargs("delay=%d", delay)) delay = 60;
    if (!$value$plusargs("beats=%d", beats)) beats = 600;
    if (!$value$plusargs("gain=%d", gain)) gain = 256;
    if (!$value$plusargs("shift=%d", out_shift)) out_shift = 0;
    if (!$value$plusargs("corr=%d", use_corr)) use_corr = 0;
    if (!$value$plusargs("land=%d", land_at)) land_at = 0;
    if (!$value$plusargs("land_every=%d", land_every)) land_every = 0;
    if (!$value$plusargs("agc_en=%d", agc_en)) agc_en = 0;
    if (!$value$plusargs("agc_shift=%d", agc_shift)) agc_shift = 8;
    if (!$value$plusargs("target=%d", agc_target)) agc_target = 32768;
    if (!$value$plusargs("restart=%d", restart)) restart = 0;
    $display(
        "scenario: mode %0d then %0d, load %0d%%, burst %0d, delay %0d, gain %0d, shift %0d, corr %0d",
        mode0, mode1, load, burst, delay, gain, out_shift, use_corr);

    bnq_inout_agc_reset();
    cfg_of[0] = settings(mode0);
    cfg_of[1] = settings(mode1);
    csr_cfg0 = cfg_of[0];
    csr_cfg1 = cfg_of[1];
    drain_ready = 1'b1;
    csr_epoch = 1'b0;
    csr_land_ok = 1'b0;
    land_offer = 0;
    ref_epoch = 0;
    s_axis_tvalid = 1'b0;
    s_axis_tuser = '0;
    s_axis_tlast = 1'b0;
    s_axis_tdata = '0;
    cycle = 0;
    last_release = -1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5ns rst_n = 1'b1;

    while (sent < beats && cycle < 100000) begin
      @(posedge clk);
      #0.1ns drive_next();
    end
    @(posedge clk);
    #0.1ns s_axis_tvalid <= 1'b0;
    repeat (400) @(posedge clk);

    if (exp_out.size() != 0) fail($sformatf("%0d output beats never left", exp_out.size()));
    $display(
        "beats sent %0d, overruns %0d, replaced %0d, short %0d, landings %0d, released %0d, late %0d",
        sent, overruns, replaced, shorts, lands, released, lates);
    $display("inherited landings %0d, pads %0d, checks %0d", inherited, pads, checks);
    $display("clipped values: AGC %0d, loop %0d, output %0d", agc_clips, agc_clamps, out_clips);
    if (sum_sat_agc != agc_clips) fail($sformatf("in_sat_agc adds up to %0d", sum_sat_agc));
    if (sum_sat_loop != agc_clamps) fail($sformatf("in_sat_loop adds up to %0d", sum_sat_loop));
    if (sum_sat_out != out_clips) fail($sformatf("out_sat adds up to %0d", sum_sat_out));
    if (released == 0) fail("no beat was released");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule

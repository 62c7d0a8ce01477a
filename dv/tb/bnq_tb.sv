module bnq_tb;

  timeunit 1ns; timeprecision 1ps;

  `include "bnq_defs.vh"
  `include "bnq_regs.vh"

  // MODEL
  import "DPI-C" function chandle bnq_model_new();
  import "DPI-C" function void bnq_model_free(input chandle h);
  import "DPI-C" function void bnq_model_rst(
    input chandle h,
    input longint cycle
  );
  import "DPI-C" function int bnq_model_apb_write(
    input chandle h,
    input longint cycle,
    input int addr,
    input int data
  );
  import "DPI-C" function int bnq_model_apb_read(
    input chandle h,
    input longint cycle,
    input int addr,
    output int data
  );
  import "DPI-C" function void bnq_model_beat(
    input chandle h,
    input longint cycle,
    input bit [255:0] tdata,
    input int sof,
    input int last
  );
  import "DPI-C" function int bnq_model_out(
    input chandle h,
    output bit [159:0] tdata,
    output int tuser,
    output int tlast,
    output longint release_cycle
  );
  import "DPI-C" function void bnq_model_flush(input chandle h);
  import "DPI-C" function int bnq_model_out_late(input chandle h);
  import "DPI-C" function int bnq_model_busy(
    input chandle h,
    input longint cycle
  );
  import "DPI-C" function int bnq_model_mode_rate(
    input chandle h,
    input longint cycle
  );

  // SOURCE
  import "DPI-C" function chandle bnq_tb_source_new(
    input int  seed,
    input int  kind,
    input int  format,
    input int  amplitude,
    input real snr_db,
    input real frequency,
    input real linewidth
  );
  import "DPI-C" function void bnq_tb_source_free(input chandle h);
  import "DPI-C" function void bnq_tb_source_beat(
    input chandle h,
    output bit [255:0] tdata
  );

  localparam int SourceChannel = 0;
  localparam int SourceFullScale = 1;
  localparam int SourceUniform = 2;
  localparam int SourceLevels = 3;

  localparam int GapModeRate = 0;  // exactly the mode rate
  localparam int GapRandom = 1;  // between the mode rate and the minimum source rate
  localparam int GapSlow = 2;  // fixed idle cycles, below the minimum
  localparam int GapFast = 3;  // one beat per clock whatever the mode
  localparam int GapMinimum = 4;  // the minimum source rate, see min_rate_gap
  localparam int GapBurst = 5;  // bursts of 32 beats at the mode rate, the minimum over 64 beats

  localparam int ApbTimeout = 4000;
  localparam int MaxReports = 20;

  localparam int CmtBits = (1 << BNQ_ERR_CMT_RANGE) | (1 << BNQ_ERR_CMT_BUDGET) |
      (1 << BNQ_ERR_CMT_BUSY);

  // DUT
  logic clk;
  logic rst_n;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [255:0] s_axis_tdata;
  logic [0:0] s_axis_tuser;
  logic s_axis_tlast;
  logic m_axis_tvalid;
  logic [159:0] m_axis_tdata;
  logic [3:0] m_axis_tuser;
  logic m_axis_tlast;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [1:0] mode_rate;

  bnq_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .mode_rate    (mode_rate)
  );

  // TEST STATE
  string test_name;
  chandle model;
  chandle source;
  longint cycle;
  longint last_activity;
  int errors;
  int reports;
  int compared;
  int corrected;  // compared beats without NOCORR
  int late_seen;
  int max_reports = MaxReports;
  bit allow_late;
  bit rst_seen;
  int watchdog_cycles = 20000;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Drivers change their outputs a little after the rising edge.
  task automatic step();
    @(posedge clk);
    #0.1;
  endtask

  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  task automatic fail(input string message);
    errors++;
    if (reports < max_reports) $display("ERROR cycle %0d: %s", cycle, message);
    reports++;
    if (stop_on_fail) $fatal(1, "stopped at the first failed check");
  endtask

  // STREAM MONITOR AND SCOREBOARD
  // Every sample is taken at the falling edge, half a cycle away from the
  // edges where the drivers and the design change their outputs.
  longint beats_in;
  longint beats_out;
  longint counted_in;  // since rst_n or CNT_CLEAR
  longint counted_out;
  bit counts_cleared;  // CNT_CLEAR written in this cycle
  longint last_accept;

  bit [159:0] dut_data[$];
  int dut_user[$];
  int dut_last[$];
  longint dut_cycle[$];
  bit [159:0] ref_data[$];
  int ref_user[$];
  int ref_last[$];
  longint ref_cycle[$];
  longint ref_ready[$];  // cycle in which the model gave the beat out
  bit ref_late[$];

  // APB COMPLETION, handed from the monitor to the driver
  bit apb_done;
  logic [31:0] apb_rdata;
  logic apb_err;
  int apb_expected;
  longint apb_cycle;
  bit apb_check;
  int apb_mask;
  bit read_sampled;  // the model has answered the read in progress
  int read_expected;
  int read_expected_err;

  int missing_reported = -1;
  longint extra_reported = -1;

  // DATAPATH RESET, as written by the last CTRL write
  bit dp_reset_on;
  longint dp_reset_set;

  // MODE RATE, one report for each run of cycles that differ from the model
  int rate_checked;
  bit rate_differs;

  task automatic check_mode_rate(input int want);
    rate_checked++;
    if (mode_rate !== 2'(want)) begin
      if (!rate_differs)
        fail($sformatf("mode_rate %b, expected %0d", mode_rate, want));
      rate_differs = 1'b1;
    end else begin
      rate_differs = 1'b0;
    end
  endtask

  task automatic compare_outputs();
    bit [159:0] data;
    int user;
    int last;
    longint release_cycle;

    // the model moves a waiting input beat into its cutter only when told the time
    void'(bnq_model_busy(model, cycle));
    while (bnq_model_out(
        model, data, user, last, release_cycle
    ) != 0) begin
      ref_data.push_back(data);
      ref_user.push_back(user);
      ref_last.push_back(last);
      ref_cycle.push_back(release_cycle);
      ref_ready.push_back(cycle);
      ref_late.push_back(bnq_model_out_late(model) != 0);
    end
    while (dut_data.size() > 0 && ref_data.size() > 0) begin
      bit [159:0] got = dut_data.pop_front();
      int got_user = dut_user.pop_front();
      int got_last = dut_last.pop_front();
      longint got_cycle = dut_cycle.pop_front();
      bit [159:0] want = ref_data.pop_front();
      int want_user = ref_user.pop_front();
      int want_last = ref_last.pop_front();
      longint want_cycle = ref_cycle.pop_front();
      bit want_late = ref_late.pop_front();
      void'(ref_ready.pop_front());
      compared++;
      if (!got_user[3]) corrected++;
      if (got !== want || got_user != want_user || got_last != want_last)
        fail($sformatf(
             "output beat %0d differs: tdata %h tuser %h tlast %0d, expected %h %h %0d",
             compared - 1,
             got,
             got_user,
             got_last,
             want,
             want_user,
             want_last
             ));
      // every beat, late or not, leaves in the cycle of the readiness rule
      if (want_late) late_seen++;
      if (got_cycle != want_cycle)
        fail($sformatf(
             "output beat %0d left in cycle %0d, expected exactly %0d (%s)",
             compared - 1,
             got_cycle,
             want_cycle,
             want_late ? "late" : "at L"
             ));
      if (want_late && !allow_late)
        fail($sformatf("output beat %0d is late, and the test allows no late beat", compared - 1));
    end
    if (ref_data.size() > 0 && cycle > ref_cycle[0] && missing_reported != compared) begin
      fail($sformatf("output beat %0d due in cycle %0d never left", compared, ref_cycle[0]));
      missing_reported = compared;
    end
    if (dut_data.size() > 0 && cycle > dut_cycle[0] + 4000 && extra_reported != beats_out) begin
      fail($sformatf("output in cycle %0d has no expected beat", dut_cycle[0]));
      extra_reported = beats_out;
    end
  endtask

  // Beats the model gave out before a reset but due at or after the given
  // cycle are lost.
  task automatic drop_expected(input longint from_cycle);
    compare_outputs();
    while (ref_data.size() > 0 && ref_cycle[ref_data.size()-1] >= from_cycle) begin
      void'(ref_data.pop_back());
      void'(ref_user.pop_back());
      void'(ref_last.pop_back());
      void'(ref_cycle.pop_back());
      void'(ref_ready.pop_back());
      void'(ref_late.pop_back());
    end
  endtask

  // The clock's first assignment at time zero counts as a falling edge and
  // is skipped.
  always @(negedge clk)
    if (cycle > 0) begin
      if (rst_n !== 1'b1) begin
        if (!rst_seen && model != null) begin
          bnq_model_rst(model, cycle);
          drop_expected(cycle);
          counted_in  = 0;
          counted_out = 0;
        end
        rst_seen = 1'b1;
        dp_reset_on = 1'b0;
        read_sampled = 1'b0;
        if (s_axis_tready !== 1'b0) fail("s_axis_tready not low in reset");
        if (m_axis_tvalid !== 1'b0) fail("m_axis_tvalid not low in reset");
        check_mode_rate(BNQ_RATE_4);
      end else begin
        rst_seen = 1'b0;
        if ($isunknown({s_axis_tready, m_axis_tvalid, pready, irq}))
          fail("unknown value on a control output");

        // A read returns the value the register holds in the first cycle of its
        // access phase, so the model answers it before the events of that cycle.
        if (psel && penable && !pwrite && !read_sampled) begin
          read_expected_err = bnq_model_apb_read(model, cycle, int'(paddr), read_expected);
          read_sampled = 1'b1;
        end

        // INPUT BEAT
        if (s_axis_tvalid && s_axis_tready) begin
          bnq_model_beat(model, cycle, s_axis_tdata, int'(s_axis_tuser), int'(s_axis_tlast));
          beats_in++;
          counted_in++;
          last_accept   = cycle;
          last_activity = cycle;
        end

        // APB ACCESS
        counts_cleared = 1'b0;
        if (psel && penable && pready) begin
          int expected;
          int expected_err;
          if (pwrite) begin
            expected = 0;
            expected_err = bnq_model_apb_write(model, cycle, int'(paddr), int'(pwdata));
            if (paddr == BNQ_REG_CTRL && pwdata[BNQ_CTRL_DP_RESET] && expected_err == 0)
              drop_expected(cycle + 1);
            if (paddr == BNQ_REG_CTRL && expected_err == 0) begin
              if (pwdata[BNQ_CTRL_DP_RESET] && !dp_reset_on) dp_reset_set = cycle;
              dp_reset_on = pwdata[BNQ_CTRL_DP_RESET];
            end
            if (paddr == BNQ_REG_CTRL && pwdata[BNQ_CTRL_CNT_CLEAR] && expected_err == 0) begin
              counted_in = 0;
              counts_cleared = 1'b1;
            end
          end else begin
            expected = read_expected;
            expected_err = read_expected_err;
            read_sampled = 1'b0;
          end
          if (pslverr !== expected_err[0])
            fail($sformatf(
                 "APB %s of 0x%h: pslverr %b, expected %0d",
                 pwrite ? "write" : "read",
                 paddr,
                 pslverr,
                 expected_err
                 ));
          if (!pwrite && apb_check && ((prdata ^ expected) & apb_mask) != 0)
            fail($sformatf(
                 "APB read of 0x%h: 0x%h, expected 0x%h (mask 0x%h)",
                 paddr,
                 prdata,
                 expected,
                 apb_mask
                 ));
          apb_rdata = prdata;
          apb_err = pslverr;
          apb_expected = expected;
          apb_cycle = cycle;
          apb_done = 1'b1;
          last_activity = cycle;
        end

        // OUTPUT BEAT
        if (m_axis_tvalid) begin
          if ($isunknown({m_axis_tdata, m_axis_tuser, m_axis_tlast}))
            fail("unknown value on an output beat");
          dut_data.push_back(m_axis_tdata);
          dut_user.push_back(int'(m_axis_tuser));
          dut_last.push_back(int'(m_axis_tlast));
          dut_cycle.push_back(cycle);
          beats_out++;
          counted_out++;
          last_activity = cycle;
        end

        // A beat that leaves in the cycle of the clear is an increment of that cycle and is dropped.
        if (counts_cleared) counted_out = 0;
        if (model != null) begin
          compare_outputs();
          check_mode_rate(bnq_model_mode_rate(model, cycle));
        end
      end

      // WATCHDOG
      if (cycle - last_activity > watchdog_cycles) begin
        fail($sformatf("watchdog: nothing happened for %0d cycles", watchdog_cycles));
        finish_test(0);
      end
    end

  // APB DRIVER
  int apb_idle_max;

  task automatic apb_access(input bit write, input int addr, input int data, input bit check,
                            input int mask, output int rdata, output bit err);
    int waited;
    repeat ($urandom_range(0, apb_idle_max)) step();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr[15:0];
    pwdata = write ? data : $urandom;
    apb_check = check;
    apb_mask = mask;
    step();
    penable  = 1'b1;
    apb_done = 1'b0;
    waited   = 0;
    do begin
      step();
      waited++;
      if (waited > ApbTimeout) begin
        fail($sformatf("APB access to 0x%h never completed", addr));
        finish_test(0);
      end
    end while (!apb_done);
    apb_done = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    rdata = apb_rdata;
    err = apb_err;
  endtask

  task automatic apb_write(input int addr, input int data);
    int rdata;
    bit err;
    apb_access(1'b1, addr, data, 1'b0, 0, rdata, err);
  endtask

  task automatic apb_write_expect(input int addr, input int data, input bit want_err);
    int rdata;
    bit err;
    apb_access(1'b1, addr, data, 1'b0, 0, rdata, err);
    if (err != want_err)
      fail($sformatf("APB write of 0x%h: pslverr %0d, the test expects %0d", addr, err, want_err));
  endtask

  // Checks the read data against the model under the mask.
  task automatic apb_read(input int addr, input int mask, output int rdata);
    bit err;
    apb_access(1'b0, addr, 0, mask != 0, mask, rdata, err);
  endtask

  task automatic apb_peek(input int addr, output int rdata);
    apb_read(addr, 0, rdata);
  endtask

  // STREAM DRIVER
  int frame_len;
  int gap_kind;
  int slow_gap;
  int src_mode;  // rate code the source follows
  int gap_index;
  bit gap_below;  // one more idle cycle after every sixteenth beat
  int burst_gap;
  bit switch_armed;
  int switch_mode;
  longint switch_after;
  int switch_shift;  // added to the gap before the landing frame start
  int tlast_gap;  // least idle cycles before the tlast beat of stream_frames
  bit stream_stop;
  bit stream_busy;
  int frames_sent;
  int beat_in_frame;
  longint arrival[64];
  int arrival_count;

  function automatic int mode_gap(input int mode);
    return mode == BNQ_RATE_1 ? 3 : mode == BNQ_RATE_2 ? 1 : 0;
  endfunction

  // Idle cycles before beat n of a source at exactly the minimum rate: one beat
  // in four clocks, or five beats in 24 clocks in mode 1.
  function automatic int min_rate_gap(input int mode, input int n);
    return mode == BNQ_RATE_1 && n % 5 != 4 ? 4 : 3;
  endfunction

  function automatic int choose_gap();
    int gap;
    int limit;
    int low = mode_gap(src_mode);
    case (gap_kind)
      GapModeRate: gap = low;
      GapSlow: gap = slow_gap;
      GapFast: gap = 0;
      GapMinimum: begin
        gap = min_rate_gap(src_mode, gap_index) + int'(gap_below && gap_index % 16 == 15);
        gap_index++;
      end
      GapBurst: begin
        gap = gap_index % 32 == 0 ? burst_gap : low;
        gap_index++;
      end
      default: begin
        // keep every 64 beats within the minimum source rate, with a margin
        gap   = $urandom_range(low, src_mode == BNQ_RATE_1 ? 4 : 3);
        limit = src_mode == BNQ_RATE_1 ? 300 : 250;
        if (arrival_count >= 63 && last_accept + 1 + gap - arrival[(arrival_count-63)%64] > limit)
          gap = low;
      end
    endcase
    return gap;
  endfunction

  // Presents one beat right after a rising edge and returns after the edge
  // that took it, holding it while s_axis_tready is low.
  task automatic send_beat(input bit sof, input bit last);
    bit [255:0] data;
    bnq_tb_source_beat(source, data);
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = data;
    s_axis_tuser  = sof;
    s_axis_tlast  = last;
    do @(negedge clk); while (!(rst_n === 1'b1 && s_axis_tready === 1'b1));
    step();
    arrival[arrival_count%64] = last_accept;
    arrival_count++;
  endtask

  task automatic idle(input int cycles);
    s_axis_tvalid = 1'b0;
    s_axis_tuser  = 1'b0;
    s_axis_tlast  = 1'b0;
    repeat (cycles) step();
  endtask

  // Sends frames until stream_stop, then one more frame that ends with tlast.
  task automatic stream_frames(input int max_frames);
    bit ending;
    stream_busy = 1'b1;
    ending = 1'b0;
    frames_sent = 0;
    while (!ending) begin
      ending = stream_stop || (max_frames > 0 && frames_sent == max_frames - 1);
      for (int b = 0; b < frame_len; b++) begin
        int gap = choose_gap();
        bit landing = 1'b0;
        beat_in_frame = b;
        if (b == 0 && switch_armed && cycle > switch_after + 1) begin
          landing = 1'b1;
          gap = mode_gap(src_mode) + switch_shift;
          if (gap < 0) gap = 0;
        end
        if (ending && b == frame_len - 1 && gap < tlast_gap) gap = tlast_gap;
        if (gap > 0) idle(gap);
        send_beat(b == 0, ending && b == frame_len - 1);
        if (landing) begin
          src_mode = switch_mode;
          switch_armed = 1'b0;
        end
      end
      frames_sent++;
    end
    idle(0);
    stream_busy = 1'b0;
    stream_stop = 1'b0;
  endtask

  // Commits are issued mid-frame so that the tracked landing frame start is
  // never closer than half a frame.
  task automatic wait_mid_frame();
    if (stream_busy) begin
      wait (beat_in_frame == frame_len / 4);
      wait (beat_in_frame == frame_len / 2);
    end
  endtask

  // SETTINGS
  typedef struct {
    int mode;
    int agc;
    int agc_target;
    int eq;
    int cma_r;
    int dd;
    int sing;
    int cpr;
    int slip;
    int nco_f0;
    int outp;
  } settings_t;

  settings_t cfg;

  function automatic settings_t default_settings(input int mode, input int ntaps);
    settings_t s;
    s.mode = mode;
    s.agc = 1 | (8 << 4) | (256 << 16);
    s.agc_target = 32768;
    s.eq = ntaps | (1 << 4) | (0 << 8) | (13 << 16) | (20 << 24);
    s.cma_r = 32768;
    s.dd = 0;
    s.sing = 14 << 4;
    s.cpr = 1 | (3 << 4) | (7 << 8) | (1 << 12) | (0 << 16) | (16 << 20) | (31 << 25);
    s.slip = 16'h1C00;
    s.nco_f0 = 0;
    s.outp = 2;
    return s;
  endfunction

  function automatic int outp_value(input int shift, input bit mlp_en, input int bank);
    return shift | (int'(mlp_en) << 8) | (bank << 9);
  endfunction

  // Writes every shadow register in a random order.
  task automatic write_settings(input settings_t s);
    int addr[11];
    int data[11];
    addr = '{
        BNQ_REG_MODE,
        BNQ_REG_AGC,
        BNQ_REG_AGC_TARGET,
        BNQ_REG_EQ,
        BNQ_REG_CMA_R,
        BNQ_REG_DD,
        BNQ_REG_SING,
        BNQ_REG_CPR,
        BNQ_REG_SLIP,
        BNQ_REG_NCO_F0,
        BNQ_REG_OUTP
    };
    data = '{
        s.mode,
        s.agc,
        s.agc_target,
        s.eq,
        s.cma_r,
        s.dd,
        s.sing,
        s.cpr,
        s.slip,
        s.nco_f0,
        s.outp
    };
    for (int i = 10; i > 0; i--) begin
      int j = $urandom_range(0, i);
      int a = addr[i];
      int d = data[i];
      addr[i] = addr[j];
      data[i] = data[j];
      addr[j] = a;
      data[j] = d;
    end
    for (int i = 0; i < 11; i++) apb_write(addr[i], data[i]);
  endtask

  // Clears the commit error bits, commits and checks the outcome against
  // both the model and the outcome the test intends.
  task automatic commit(input bit restart, input int want_bits);
    int value;
    apb_write(BNQ_REG_ERR, CmtBits);
    apb_write(BNQ_REG_COMMIT, 1 | (int'(restart) << 1));
    switch_after = apb_cycle;
    apb_read(BNQ_REG_ERR, CmtBits | (1 << BNQ_ERR_APB), value);
    if ((value & CmtBits) != want_bits)
      fail($sformatf("commit: ERR 0x%h, the test expects commit bits 0x%h", value, want_bits));
  endtask

  // Commits a rate change that the source follows from the landing frame start.
  task automatic commit_mode(input bit restart, input int mode, input int shift);
    switch_mode  = mode;
    switch_shift = shift;
    commit(restart, 0);
    switch_after = apb_cycle;
    switch_armed = 1'b1;
  endtask

  task automatic wait_not_busy(input int limit);
    int value;
    int polls = 0;
    do begin
      apb_peek(BNQ_REG_STATUS, value);
      polls++;
      if (polls > limit) begin
        fail("STATUS.BUSY never fell");
        return;
      end
      repeat (8) step();
    end while (value[BNQ_STATUS_BUSY]);
  endtask

  task automatic write_taps_center();
    for (int f = 0; f < 4; f++)
      for (int k = 0; k < BNQ_NTAPS; k++)
        apb_write(BNQ_REG_TAPS + 4 * (16 * f + k), (k == 7 && (f == 0 || f == 3)) ? 1024 : 0);
  endtask

  // MLP SHAPES
  function automatic int ceil4(input int x);
    return (x + 3) / 4;
  endfunction

  function automatic int shape_width(input int shape0, input int layer);
    return (shape0 >> (8 * layer)) & 8'h3F;
  endfunction

  function automatic int shape_tiles(input int shape0);
    int win = shape0 & 4'hF;
    int layers = (shape0 >> 4) & 2'h3;
    int tiles = win * ceil4(shape_width(shape0, 1));
    for (int l = 2; l <= layers; l++)
    tiles += ceil4(shape_width(shape0, l - 1)) * ceil4(shape_width(shape0, l));
    return tiles + ceil4(shape_width(shape0, layers));
  endfunction

  function automatic int shape_weights(input int shape0);
    int win = shape0 & 4'hF;
    int layers = (shape0 >> 4) & 2'h3;
    int weights = 4 * win * shape_width(shape0, 1);
    for (int l = 2; l <= layers; l++)
    weights += shape_width(shape0, l - 1) * shape_width(shape0, l);
    return weights + 4 * shape_width(shape0, layers);
  endfunction

  function automatic int make_shape0(input int win, input int layers, input int h1, input int h2,
                                     input int h3);
    return win | (layers << 4) | (h1 << 8) | (h2 << 16) | (h3 << 24);
  endfunction

  localparam int ShapeAtBudget = 0;  // widths multiples of 4, cost equals the budget
  localparam int ShapeWeightOver = 1;  // weight count one above the budget
  localparam int ShapeTileOver = 2;  // one tile above the budget
  localparam int ShapeOddAtBudget = 3;  // an odd width, padded cost equals the budget

  // Smallest network of the kind, fewest layers first. Unused widths are 4.
  function automatic int find_shape(input int kind, input int budget);
    int best = 0;
    int best_weights = 1 << 30;
    int wins[4] = '{3, 5, 7, 9};
    for (int layers = 1; layers <= 3 && best == 0; layers++)
    for (int w = 0; w < 4; w++)
    for (int h1 = 4; h1 <= 32; h1++)
    for (int h2 = 4; h2 <= (layers >= 2 ? 32 : 4); h2++)
    for (int h3 = 4; h3 <= (layers >= 3 ? 32 : 4); h3++) begin
      int shape0 = make_shape0(wins[w], layers, h1, h2, h3);
      int cost = 16 * shape_tiles(shape0);
      int weights = shape_weights(shape0);
      bit odd = (h1 % 2 == 1) || (layers >= 2 && h2 % 2 == 1) || (layers >= 3 && h3 % 2 == 1);
      bit round = (h1 % 4 == 0) && (h2 % 4 == 0) && (h3 % 4 == 0);
      bit match;
      case (kind)
        ShapeAtBudget: match = round && cost == budget;
        ShapeWeightOver: match = weights == budget + 1;
        ShapeTileOver: match = cost == budget + 16;
        default: match = odd && cost == budget;
      endcase
      if (match && weights < best_weights) begin
        best = shape0;
        best_weights = weights;
      end
    end
    return best;
  endfunction

  function automatic int make_shape1(input int sh1, input int sh2, input int sh3, input int sho,
                                     input int act, input int insh);
    return sh1 | (sh2 << 5) | (sh3 << 10) | (sho << 15) | (act << 20) | (insh << 24);
  endfunction

  // Writes both shape registers and every bank word in a random order.
  // Weights are drawn from [-weight_max, weight_max - 1] or are full scale,
  // biases likewise or +-2^23, and bias bits 31:24 carry junk because they
  // are ignored.
  task automatic load_bank(input int bank, input int shape0, input int shape1, input int weight_max,
                           input int bias_max, input bit weight_full, input bit bias_full);
    int order[512];
    int data;
    apb_write_expect(BNQ_REG_SHAPE0 + BNQ_REG_SHAPE_STRIDE * bank, shape0, 1'b0);
    apb_write_expect(BNQ_REG_SHAPE1 + BNQ_REG_SHAPE_STRIDE * bank, shape1, 1'b0);
    for (int i = 0; i < 512; i++) order[i] = i;
    for (int i = 511; i > 0; i--) begin
      int j = $urandom_range(0, i);
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    for (int i = 0; i < 512; i++) begin
      int word = order[i] / 8;
      int lane = order[i] % 8;
      if (word >= BNQ_BIAS_BASE) begin
        int bias;
        if (bias_full) bias = $urandom_range(0, 1) ? 32'h007F_FFFF : 32'hFF80_0000;
        else bias = $signed($urandom_range(0, 2 * bias_max - 1)) - bias_max;
        data = (bias & 32'h00FF_FFFF) | ($urandom & 32'hFF00_0000);
      end else begin
        for (int b = 0; b < 4; b++) begin
          int weight;
          if (weight_full) weight = $urandom_range(0, 1) ? 127 : -128;
          else weight = $signed($urandom_range(0, 2 * weight_max - 1)) - weight_max;
          data[8*b+:8] = weight[7:0];
        end
      end
      apb_write_expect(BNQ_REG_BANK0 + 16'h0800 * bank + 32 * word + 4 * lane, data, 1'b0);
    end
    for (int i = 0; i < 8; i++) begin
      int value;
      apb_read(BNQ_REG_BANK0 + 16'h0800 * bank + 4 * $urandom_range(0, 511), -1, value);
    end
  endtask

  // QUIESCENT CHECKS
  // Waits until every accepted beat has left and compares every register
  // that the model knows exactly once the engine is idle.
  task automatic settle();
    longint start = cycle;
    wait (!stream_busy);
    idle(0);
    while (cycle - last_accept < 400 || ref_data.size() > 0 || dut_data.size() > 0) begin
      step();
      if (cycle - start > 40000) begin
        fail("outputs never drained");
        return;
      end
    end
  endtask

  task automatic check_quiescent();
    int value;
    int addr  [$];
    settle();
    addr = '{
        BNQ_REG_ID,
        BNQ_REG_CTRL,
        BNQ_REG_STATUS,
        BNQ_REG_IRQ_EN,
        BNQ_REG_LATENCY,
        BNQ_REG_MODE,
        BNQ_REG_AGC,
        BNQ_REG_AGC_TARGET,
        BNQ_REG_EQ,
        BNQ_REG_CMA_R,
        BNQ_REG_DD,
        BNQ_REG_SING,
        BNQ_REG_CPR,
        BNQ_REG_SLIP,
        BNQ_REG_NCO_F0,
        BNQ_REG_OUTP,
        BNQ_REG_SHAPE0,
        BNQ_REG_SHAPE1,
        BNQ_REG_SHAPE0 + BNQ_REG_SHAPE_STRIDE,
        BNQ_REG_SHAPE1 + BNQ_REG_SHAPE_STRIDE,
        BNQ_REG_CNT_OVERRUN,
        BNQ_REG_CNT_SLIP_X,
        BNQ_REG_CNT_SLIP_Y,
        BNQ_REG_CNT_SING,
        BNQ_REG_CNT_SHORT,
        BNQ_REG_CNT_BEATS_IN,
        BNQ_REG_CNT_BEATS_OUT
    };
    for (int p = 0; p < BNQ_SP_N; p++) addr.push_back(BNQ_REG_CNT_SAT + 4 * p);
    for (int i = 0; i < addr.size(); i++) apb_read(addr[i], -1, value);

    apb_read(BNQ_REG_ERR, -1, value);
    if (value[BNQ_ERR_LATE] != (late_seen > 0))
      fail($sformatf("ERR.LATE is %0d after %0d late beats", value[BNQ_ERR_LATE], late_seen));
    // interrupt level against ERR under two enable masks
    apb_read(BNQ_REG_ERR, -1, value);
    for (int i = 0; i < 2; i++) begin
      int enables = i == 0 ? 32'h3FF : 32'h3FF & ~value;
      apb_write(BNQ_REG_IRQ_EN, enables);
      repeat (2) step();
      if (irq !== ((value & enables & 32'h3FF) != 0))
        fail($sformatf("irq %b with ERR 0x%h and IRQ_EN 0x%h", irq, value, enables));
    end
    apb_write(BNQ_REG_IRQ_EN, 0);

    apb_peek(BNQ_REG_CNT_BEATS_IN, value);
    if (value != counted_in)
      fail($sformatf("CNT_BEATS_IN is %0d, the testbench saw %0d beats in", value, counted_in));
    apb_peek(BNQ_REG_CNT_BEATS_OUT, value);
    if (value != counted_out)
      fail($sformatf("CNT_BEATS_OUT is %0d, the testbench saw %0d beats out", value, counted_out));
    apb_read(BNQ_REG_CNT_LATE, -1, value);
    if (value != late_seen)
      fail($sformatf("CNT_LATE is %0d, the testbench saw %0d late beats", value, late_seen));
  endtask

  // Reads a counter both from the design and from the model.
  task automatic expect_counter(input int addr, input string name, input bit want_nonzero);
    int value;
    int expected;
    apb_read(addr, -1, value);
    expected = apb_expected;
    if (want_nonzero && expected == 0)
      fail($sformatf("%s: the model counts 0, the test expects events", name));
    if (!want_nonzero && expected != 0)
      fail($sformatf("%s: the model counts %0d, the test expects none", name, expected));
    $display("%s: design %0d, model %0d", name, value, expected);
  endtask

  task automatic finish_test(input int min_compared);
    if (model != null) begin
      if (dut_data.size() != 0)
        fail($sformatf("%0d output beats left without an expected beat", dut_data.size()));
      if (ref_data.size() != 0) fail($sformatf("%0d expected beats never left", ref_data.size()));
    end
    $display("%s: %0d beats in, %0d out, %0d compared, %0d corrected, %0d late, %0d errors",
             test_name, beats_in, beats_out, compared, corrected, late_seen, errors);
    $display("mode_rate compared in %0d cycles", rate_checked);
    if (compared < min_compared)
      fail($sformatf("only %0d beats compared, the test needs %0d", compared, min_compared));
    if (errors != 0) begin
      $error("TEST FAILED with %0d errors", errors);
      $finish(0);
    end
    $display("TEST PASSED");
    $finish(0);
  endtask

  // RESETS AND START
  task automatic pulse_rst_n(input int cycles);
    step();
    rst_n = 1'b0;
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  task automatic enable();
    apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);
  endtask

  task automatic new_source(input int kind, input int format, input int amplitude);
    if (source != null) bnq_tb_source_free(source);
    source = bnq_tb_source_new($urandom, kind, format, amplitude, 22.0, 2.0e-4, 2.0e-3);
  endtask

  // Commits settings before the traffic starts, so the first frame start lands them.
  task automatic start_engine(input settings_t s);
    write_settings(s);
    commit(1'b1, 0);
    src_mode = s.mode & 3;
    enable();
  endtask

  // The reset is asserted by an edge just after time zero, so that every
  // flop with an asynchronous reset sees it before the first clock edge.
  initial begin
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
  end

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = 1'b0;
    s_axis_tlast = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    cycle = 0;
    last_activity = 0;
    last_accept = -1000;
    frame_len = 64;
    gap_kind = GapRandom;
    slow_gap = 40;
    tlast_gap = 0;
    apb_idle_max = 3;
    src_mode = BNQ_RATE_4;
    model = bnq_model_new();
    rst_seen = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "e2e_m4";
    void'($value$plusargs("MAX_REPORTS=%d", max_reports));
    new_source(SourceChannel, BNQ_FMT_QPSK, 64);
    repeat (4) step();
    rst_n = 1'b1;
    repeat (2) step();
    run_test();
  end

  final begin
    if (model != null) bnq_model_free(model);
    if (source != null) bnq_tb_source_free(source);
  end

  `include "bnq_tb_tests_monitor.svh"
  `include "bnq_tb_tests_counter.svh"
  `include "bnq_tb_tests_corner.svh"
  `include "bnq_tb_tests_pause.svh"
  `include "bnq_tb_tests.svh"
  `include "bnq_tb_tests_timing.svh"
  `include "bnq_tb_tests_reset.svh"
  `include "bnq_tb_tests_shape.svh"
  `include "bnq_tb_tests_blocks.svh"
  `include "bnq_tb_tests_review.svh"
  `include "bnq_tb_tests_clear.svh"
  `include "bnq_tb_tests_taps.svh"
  `include "bnq_tb_tests_busy.svh"

endmodule

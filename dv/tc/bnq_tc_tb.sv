module bnq_tc_tb;

  timeunit 1ns; timeprecision 1ps;

  `include "bnq_defs.vh"
  `include "bnq_regs.vh"
  `include "bnq_tc_defs.vh"

  // MODEL
  import "DPI-C" function chandle bnq_tc_new();
  import "DPI-C" function void bnq_tc_free(input chandle h);
  import "DPI-C" function void bnq_tc_rst(
    input chandle h,
    input longint cycle
  );
  import "DPI-C" function void bnq_tc_step(
    input chandle h,
    input longint cycle
  );
  import "DPI-C" function string bnq_tc_message(input chandle h);
  import "DPI-C" function int bnq_tc_apb_write(
    input chandle h,
    input longint cycle,
    input int addr,
    input int data
  );
  import "DPI-C" function int bnq_tc_apb_read(
    input chandle h,
    input longint cycle,
    input int addr,
    output int data
  );
  import "DPI-C" function int bnq_tc_out(
    input chandle h,
    output bit [159:0] tdata,
    output int tuser,
    output int tlast,
    output longint release_cycle
  );
  import "DPI-C" function int bnq_tc_aw(
    input chandle h,
    input longint cycle,
    input int id,
    input int addr,
    input int len,
    input int size,
    input int burst
  );
  import "DPI-C" function void bnq_tc_w(
    input chandle h,
    input longint cycle,
    input bit [63:0] data,
    input int strb,
    input int last
  );
  import "DPI-C" function int bnq_tc_b(
    input chandle h,
    input longint cycle,
    input int id,
    input int resp
  );
  import "DPI-C" function int bnq_tc_ar(
    input chandle h,
    input longint cycle,
    input longint presented,
    input int id,
    input int addr,
    input int len,
    input int size,
    input int burst
  );
  import "DPI-C" function int bnq_tc_r(
    input chandle h,
    input longint cycle,
    input int id,
    input bit [63:0] data,
    input int resp,
    input int last
  );
  import "DPI-C" function int bnq_tc_outstanding(input chandle h);
  import "DPI-C" function void bnq_tc_forget(
    input chandle h,
    input int region
  );
  import "DPI-C" function int bnq_tc_reg(
    input chandle h,
    input int offset
  );
  import "DPI-C" function int bnq_tc_running(
    input chandle h,
    output longint done_cycle
  );
  import "DPI-C" function longint bnq_tc_first_beat(input chandle h);
  import "DPI-C" function void bnq_tc_fall(
    input chandle h,
    output longint first,
    output longint last
  );
  import "DPI-C" function void bnq_tc_ports(
    input chandle h,
    input longint cycle,
    input int rready,
    input int mode_rate,
    input int tready_port
  );
  import "DPI-C" function longint bnq_tc_sampled(input chandle h);
  import "DPI-C" function longint bnq_tc_timed_beats(input chandle h);
  import "DPI-C" function int bnq_tc_run_rate(input chandle h);
  import "DPI-C" function longint bnq_tc_dropped(input chandle h);
  import "DPI-C" function longint bnq_tc_played(input chandle h);
  import "DPI-C" function int bnq_tc_beat_addr(
    input int addr,
    input int len,
    input int size,
    input int burst,
    input int beat
  );

  // CAPTURES
  import "DPI-C" function chandle bnq_tc_src_new(
    input int fmt,
    input int beats,
    input real snr_db,
    input real freq,
    input real linewidth,
    input int pol_rotate,
    input real in_rms,
    input int seed,
    input int step_beat,
    input real step_turns,
    input real ramp_turns
  );
  import "DPI-C" function void bnq_tc_src_free(input chandle h);
  import "DPI-C" function void bnq_tc_src_beat(
    input chandle h,
    input int beat,
    output bit [255:0] tdata
  );
  import "DPI-C" function void bnq_tc_src_ref(
    input chandle h,
    input int beat,
    output bit [255:0] word
  );
  import "DPI-C" function void bnq_tc_ref_turn(
    inout bit [255:0] word,
    input int fmt,
    input int rot_x,
    input int rot_y,
    input int swap
  );
  import "DPI-C" function void bnq_tc_ref_flip(
    inout bit [255:0] word,
    input int fmt,
    input int pol,
    input int sym
  );

  localparam int PlayBase = 32'h00000;
  localparam int CaptBase = 32'h10000;
  localparam int RegBase = 32'h20000;
  localparam int MemPlay = 0;
  localparam int MemCapt = 1;
  localparam int BlockingId = 15;

  localparam int WatchdogCycles = 20000;
  localparam int ApbTimeout = 4000;
  localparam int AxiTimeout = 20000;
  localparam int MaxReports = 30;

  // DUT
  logic clk;
  logic rst_n;

  `include "bnq_tc_ports.svh"
  `include "bnq_tc_dut.svh"

  // TEST STATE
  string test_name;
  chandle model;
  longint cycle;
  longint last_activity;
  int errors;
  int reports;
  int compared;
  int late_seen;
  bit allow_late;
  int late_slack;  // cycles a late beat may take when allow_late is set
  bit rst_seen;
  longint dp_reset_cycle = -1;  // last datapath reset set while late outputs were allowed
  longint rst_release;  // cycle in which rst_n was first seen high again
  int rst_low_edges;  // rising edges of clk since rst_n fell

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) rst_low_edges <= rst_n === 1'b1 ? 0 : rst_low_edges + 1;

  task automatic step();
    @(posedge clk);
    #0.1;
  endtask

  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  task automatic fail(input string message);
    errors++;
    if (reports < MaxReports) $display("ERROR cycle %0d: %s", cycle, message);
    reports++;
    if (stop_on_fail) $fatal(1, "stopped at the first failed check");
  endtask

  // OUTPUT SCOREBOARD
  bit [159:0] dut_data[$];
  int dut_user[$];
  int dut_last[$];
  longint dut_cycle[$];
  bit [159:0] ref_data[$];
  int ref_user[$];
  int ref_last[$];
  longint ref_cycle[$];
  longint beats_out;
  int missing_reported = -1;
  longint extra_reported = -1;

  task automatic compare_outputs();
    bit [159:0] data;
    int user;
    int last;
    longint release_cycle;
    while (bnq_tc_out(
        model, data, user, last, release_cycle
    ) != 0) begin
      // an output held past a datapath reset is finished in its drain and never leaves
      if (dp_reset_cycle >= 0 && release_cycle <= dp_reset_cycle && cycle > dp_reset_cycle) continue;
      ref_data.push_back(data);
      ref_user.push_back(user);
      ref_last.push_back(last);
      ref_cycle.push_back(release_cycle);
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
      compared++;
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
      if (got_cycle < want_cycle)
        fail($sformatf(
             "output beat %0d left in cycle %0d, before its release cycle %0d",
             compared - 1,
             got_cycle,
             want_cycle
             ));
      else if (got_cycle > want_cycle) begin
        late_seen++;
        if (!allow_late)
          fail($sformatf(
               "output beat %0d left in cycle %0d, expected exactly %0d",
               compared - 1,
               got_cycle,
               want_cycle
               ));
      end
    end
    if (ref_data.size() > 0 && cycle > ref_cycle[0] + (allow_late ? late_slack : 0) &&
        missing_reported != compared) begin
      fail($sformatf("output beat %0d due in cycle %0d never left", compared, ref_cycle[0]));
      missing_reported = compared;
    end
    if (dut_data.size() > 0 && cycle > dut_cycle[0] + 4000 && extra_reported != beats_out) begin
      fail($sformatf("output in cycle %0d has no expected beat", dut_cycle[0]));
      extra_reported = beats_out;
    end
  endtask

  task automatic drop_expected(input longint from_cycle);
    compare_outputs();
    while (ref_data.size() > 0 && ref_cycle[ref_data.size()-1] >= from_cycle) begin
      void'(ref_data.pop_back());
      void'(ref_user.pop_back());
      void'(ref_last.pop_back());
      void'(ref_cycle.pop_back());
    end
  endtask

  // The datapath reset finishes the beats in flight without letting their
  // outputs leave, so a late beat still held then is lost as well.
  task automatic drop_late(input longint before_cycle);
    while (ref_data.size() > 0 && ref_cycle[0] < before_cycle) begin
      void'(ref_data.pop_front());
      void'(ref_user.pop_front());
      void'(ref_last.pop_front());
      void'(ref_cycle.pop_front());
    end
  endtask

  // AXI DRIVER QUEUES
  int aw_id[$];
  int aw_addr[$];
  int aw_len[$];
  int aw_size[$];
  int aw_burst[$];
  bit [63:0] w_data[$];
  bit [7:0] w_strb[$];
  bit w_last[$];
  int ar_id[$];
  int ar_addr[$];
  int ar_len[$];
  int ar_size[$];
  int ar_burst[$];

  int axi_delay_max;  // idle cycles before a valid, drawn per item
  int bready_pct;
  int rready_pct;

  // AXI MONITOR COUNTS
  longint aw_issued;
  longint ar_issued;
  longint b_seen;
  longint r_last_seen;
  int b_resp_count[4];
  int r_resp_count[4];
  int blocking_b;
  int blocking_bresp[$];
  bit [63:0] blocking_rdata[$];
  int blocking_rresp[$];
  longint blocking_rsample[$];  // cycle each register beat sampled, -1 for a range
  longint r_beats_seen;
  longint first_aw_cycle;
  longint last_w_cycle;
  longint first_ar_cycle;
  longint last_r_cycle;

  // AXI and APB hand-offs of the first cycle after a reset
  longint aw_hs_cycle;
  longint ar_hs_cycle;

  // APB COMPLETION
  bit apb_done;
  logic [31:0] apb_rdata;
  logic apb_err;
  int apb_expected;
  longint apb_cycle;
  bit apb_check;
  int apb_mask;

  // LOCK CHANGES seen in the model, for the intent of the compare tests
  int lock_last;
  int lock_changes;
  int slips_seen;

  // previous cycle, for the AXI stability rules
  bit b_wait_q;
  bit [5:0] b_payload_q;
  bit r_wait_q;
  bit [70:0] r_payload_q;
  bit first_after_rst;
  bit axi_trace;
  bit ar_wait_q;  // an address waits for arready
  longint ar_valid_since;

  always @(negedge clk) begin
    #0.01;
    if (cycle > 0) monitor();
  end

  task automatic drain_messages();
    string s;
    forever begin
      s = bnq_tc_message(model);
      if (s == "") break;
      fail(s);
    end
  endtask

  task automatic monitor();
    if (rst_n !== 1'b1) begin
      if (!rst_seen && model != null) begin
        bnq_tc_rst(model, cycle);
        drop_expected(cycle);
      end
      rst_seen = 1'b1;
      if (s_axis_tready !== 1'b0) fail("s_axis_tready not low in reset");
      if (m_axis_tvalid !== 1'b0) fail("m_axis_tvalid not low in reset");
      if (s_axi_bvalid !== 1'b0 || s_axi_rvalid !== 1'b0) fail("an AXI response valid in reset");
      // The slave's reset acts at the first or second rising edge after rst_n falls.
      if (rst_low_edges >= 2 && (s_axi_awready !== 1'b0 || s_axi_wready !== 1'b0 || s_axi_arready !== 1'b0))
        fail("an AXI ready not low in reset");
      b_wait_q = 1'b0;
      r_wait_q = 1'b0;
      ar_wait_q = 1'b0;
      first_after_rst = 1'b1;
      return;
    end
    if (rst_seen) rst_release = cycle;
    rst_seen = 1'b0;
    if (first_after_rst) begin
      // the synchronizer still holds the test chip in reset in this cycle
      if (s_axi_awready !== 1'b0 || s_axi_wready !== 1'b0 || s_axi_arready !== 1'b0)
        fail("an AXI ready high in the first cycle after rst_n");
      first_after_rst = 1'b0;
    end
    if ($isunknown(
            {
              s_axis_tready,
              m_axis_tvalid,
              pready,
              irq,
              s_axi_awready,
              s_axi_wready,
              s_axi_arready,
              s_axi_bvalid,
              s_axi_rvalid
            }
        ))
      fail("unknown value on a control output");

    bnq_tc_step(model, cycle);
    if ($isunknown(mode_rate)) fail("unknown value on mode_rate");
    bnq_tc_ports(model, cycle, int'(s_axi_rready), int'(mode_rate), int'(s_axis_tready));

    // AXI
    if (axi_trace) begin
      if (s_axi_awvalid && s_axi_awready)
        $display("%0d AW id %0d addr %h len %0d size %0d burst %0d", cycle, s_axi_awid, s_axi_awaddr,
                 s_axi_awlen, s_axi_awsize, s_axi_awburst);
      if (s_axi_wvalid && s_axi_wready)
        $display("%0d W %h strb %h last %b", cycle, s_axi_wdata, s_axi_wstrb, s_axi_wlast);
      if (s_axi_bvalid && s_axi_bready) $display("%0d B id %0d resp %0d", cycle, s_axi_bid, s_axi_bresp);
      if (s_axi_arvalid && s_axi_arready)
        $display("%0d AR id %0d addr %h len %0d size %0d burst %0d", cycle, s_axi_arid, s_axi_araddr,
                 s_axi_arlen, s_axi_arsize, s_axi_arburst);
      if (s_axi_rvalid && s_axi_rready)
        $display("%0d R id %0d %h resp %0d last %b", cycle, s_axi_rid, s_axi_rdata, s_axi_rresp,
                 s_axi_rlast);
    end
    if (s_axi_awvalid && s_axi_awready) begin
      void'(bnq_tc_aw(model, cycle, int'(s_axi_awid), int'(s_axi_awaddr), int'(s_axi_awlen),
                      int'(s_axi_awsize), int'(s_axi_awburst)));
      if (first_aw_cycle < 0) first_aw_cycle = cycle;
      aw_hs_cycle = cycle;
      last_activity = cycle;
    end
    if (s_axi_wvalid && s_axi_wready) begin
      bnq_tc_w(model, cycle, s_axi_wdata, int'(s_axi_wstrb), int'(s_axi_wlast));
      last_w_cycle  = cycle;
      last_activity = cycle;
    end
    if (b_wait_q && (s_axi_bvalid !== 1'b1 || {s_axi_bid, s_axi_bresp} !== b_payload_q))
      fail("write response changed before bready");
    if (s_axi_bvalid) begin
      if ($isunknown({s_axi_bid, s_axi_bresp})) fail("unknown write response");
      if (s_axi_bready) begin
        int known = bnq_tc_b(model, cycle, int'(s_axi_bid), int'(s_axi_bresp));
        b_seen++;
        b_resp_count[s_axi_bresp]++;
        if (s_axi_bid == BlockingId && known >= 0) begin
          blocking_b++;
          blocking_bresp.push_back(int'(s_axi_bresp));
        end
        last_activity = cycle;
      end
    end
    b_wait_q = s_axi_bvalid && !s_axi_bready;
    b_payload_q = {s_axi_bid, s_axi_bresp};
    if (s_axi_arvalid === 1'b1 && !ar_wait_q) ar_valid_since = cycle;
    if (s_axi_arvalid && s_axi_arready) begin
      void'(bnq_tc_ar(model, cycle, ar_valid_since, int'(s_axi_arid), int'(s_axi_araddr),
                      int'(s_axi_arlen), int'(s_axi_arsize), int'(s_axi_arburst)));
      if (first_ar_cycle < 0) first_ar_cycle = cycle;
      ar_hs_cycle = cycle;
      last_activity = cycle;
    end
    ar_wait_q = s_axi_arvalid && !s_axi_arready;
    if (r_wait_q &&
        (s_axi_rvalid !== 1'b1 || {s_axi_rid, s_axi_rresp, s_axi_rlast, s_axi_rdata} !== r_payload_q))
      fail("read beat changed before rready");
    if (s_axi_rvalid) begin
      if ($isunknown({s_axi_rid, s_axi_rresp, s_axi_rlast, s_axi_rdata}))
        fail($sformatf("unknown read beat: id %h resp %h data %h", s_axi_rid, s_axi_rresp, s_axi_rdata));
      if (s_axi_rready) begin
        int known = bnq_tc_r(model, cycle, int'(s_axi_rid), s_axi_rdata, int'(s_axi_rresp),
                             int'(s_axi_rlast));
        r_resp_count[s_axi_rresp]++;
        r_beats_seen++;
        if (s_axi_rlast && known >= 0) r_last_seen++;
        if (s_axi_rid == BlockingId && known >= 0) begin
          blocking_rdata.push_back(s_axi_rdata);
          blocking_rresp.push_back(int'(s_axi_rresp));
          blocking_rsample.push_back(bnq_tc_sampled(model));
        end
        last_r_cycle  = cycle;
        last_activity = cycle;
      end
    end
    r_wait_q = s_axi_rvalid && !s_axi_rready;
    r_payload_q = {s_axi_rid, s_axi_rresp, s_axi_rlast, s_axi_rdata};

    // APB
    if (psel && penable && pready) begin
      int expected;
      int expected_err;
      if (pwrite) begin
        expected = 0;
        expected_err = bnq_tc_apb_write(model, cycle, int'(paddr), int'(pwdata));
        if (paddr == BNQ_REG_CTRL && pwdata[BNQ_CTRL_DP_RESET] && expected_err == 0) begin
          drop_expected(cycle + 1);
          if (allow_late) begin
            drop_late(cycle);
            dp_reset_cycle = cycle;
          end
        end
      end else begin
        expected_err = bnq_tc_apb_read(model, cycle, int'(paddr), expected);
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
      if (m_axis_tuser[2]) slips_seen++;
      last_activity = cycle;
    end
    compare_outputs();
    begin
      int lock = (bnq_tc_reg(model, BNQ_TC_REG_STATUS) >> 8) & 5'h1F;
      if (lock != lock_last) lock_changes++;
      lock_last = lock;
    end
    drain_messages();

    if (cycle - last_activity > WatchdogCycles) begin
      fail($sformatf("watchdog: nothing happened for %0d cycles", WatchdogCycles));
      finish_test(0);
    end
  endtask

  // AXI DRIVERS
  // Each channel takes its items in order and holds valid until ready.
  always @(posedge clk) begin
    #0.1;
    s_axi_bready = $urandom_range(0, 99) < bready_pct;
    s_axi_rready = $urandom_range(0, 99) < rready_pct;
  end

  task automatic aw_driver();
    forever begin
      if (aw_addr.size() == 0) begin
        s_axi_awvalid = 1'b0;
        wait (aw_addr.size() > 0);
      end
      if (axi_delay_max > 0) begin
        int d = $urandom_range(0, axi_delay_max);
        if (d > 0) begin
          s_axi_awvalid = 1'b0;
          repeat (d) step();
        end
      end
      s_axi_awid = aw_id[0][3:0];
      s_axi_awaddr = aw_addr[0][19:0];
      s_axi_awlen = aw_len[0][7:0];
      s_axi_awsize = aw_size[0][2:0];
      s_axi_awburst = aw_burst[0][1:0];
      s_axi_awvalid = 1'b1;
      do @(negedge clk); while (!(rst_n === 1'b1 && s_axi_awready === 1'b1));
      step();
      void'(aw_id.pop_front());
      void'(aw_addr.pop_front());
      void'(aw_len.pop_front());
      void'(aw_size.pop_front());
      void'(aw_burst.pop_front());
    end
  endtask

  task automatic w_driver();
    forever begin
      if (w_data.size() == 0) begin
        s_axi_wvalid = 1'b0;
        wait (w_data.size() > 0);
      end
      if (axi_delay_max > 0) begin
        int d = $urandom_range(0, axi_delay_max);
        if (d > 0) begin
          s_axi_wvalid = 1'b0;
          repeat (d) step();
        end
      end
      s_axi_wdata  = w_data[0];
      s_axi_wstrb  = w_strb[0];
      s_axi_wlast  = w_last[0];
      s_axi_wvalid = 1'b1;
      do @(negedge clk); while (!(rst_n === 1'b1 && s_axi_wready === 1'b1));
      step();
      void'(w_data.pop_front());
      void'(w_strb.pop_front());
      void'(w_last.pop_front());
    end
  endtask

  task automatic ar_driver();
    forever begin
      if (ar_addr.size() == 0) begin
        s_axi_arvalid = 1'b0;
        wait (ar_addr.size() > 0);
      end
      if (axi_delay_max > 0) begin
        int d = $urandom_range(0, axi_delay_max);
        if (d > 0) begin
          s_axi_arvalid = 1'b0;
          repeat (d) step();
        end
      end
      s_axi_arid = ar_id[0][3:0];
      s_axi_araddr = ar_addr[0][19:0];
      s_axi_arlen = ar_len[0][7:0];
      s_axi_arsize = ar_size[0][2:0];
      s_axi_arburst = ar_burst[0][1:0];
      s_axi_arvalid = 1'b1;
      do @(negedge clk); while (!(rst_n === 1'b1 && s_axi_arready === 1'b1));
      step();
      void'(ar_id.pop_front());
      void'(ar_addr.pop_front());
      void'(ar_len.pop_front());
      void'(ar_size.pop_front());
      void'(ar_burst.pop_front());
    end
  endtask

  // AXI REQUESTS
  // Lanes of one beat under the AXI rules: an unaligned first beat carries
  // only the bytes from its address to the end of its container.
  function automatic bit [7:0] beat_lanes(input int addr, input int size);
    int bytes = 1 << size;
    int lo = addr & 7;
    int hi = (addr & ~(bytes - 1) & 7) + bytes;
    bit [7:0] lanes = '0;
    for (int j = 0; j < 8; j++) lanes[j] = j >= lo && j < hi;
    return lanes;
  endfunction

  task automatic queue_write(input int id, input int addr, input int len, input int size,
                             input int burst, input bit random_strb);
    aw_id.push_back(id);
    aw_addr.push_back(addr);
    aw_len.push_back(len);
    aw_size.push_back(size);
    aw_burst.push_back(burst);
    aw_issued++;
    for (int k = 0; k <= len; k++) begin
      int a = bnq_tc_beat_addr(addr, len, size > 3 ? 3 : size, burst, k);
      bit [7:0] lanes = beat_lanes(a, size > 3 ? 3 : size);
      bit [63:0] d = {$urandom, $urandom};
      w_data.push_back(d);
      w_strb.push_back(random_strb ? lanes & 8'($urandom) : lanes);
      w_last.push_back(k == len);
    end
  endtask

  // Writes given beats, each on its own lanes.
  task automatic queue_write_data(input int id, input int addr, input int len, input int size,
                                  input int burst, input bit [63:0] data[$]);
    aw_id.push_back(id);
    aw_addr.push_back(addr);
    aw_len.push_back(len);
    aw_size.push_back(size);
    aw_burst.push_back(burst);
    aw_issued++;
    for (int k = 0; k <= len; k++) begin
      int a = bnq_tc_beat_addr(addr, len, size, burst, k);
      w_data.push_back(data[k]);
      w_strb.push_back(beat_lanes(a, size));
      w_last.push_back(k == len);
    end
  endtask

  task automatic queue_read(input int id, input int addr, input int len, input int size,
                            input int burst);
    ar_id.push_back(id);
    ar_addr.push_back(addr);
    ar_len.push_back(len);
    ar_size.push_back(size);
    ar_burst.push_back(burst);
    ar_issued++;
  endtask

  task automatic axi_wait_idle();
    longint start = cycle;
    while (aw_addr.size() > 0 || w_data.size() > 0 || ar_addr.size() > 0 || b_seen < aw_issued ||
           r_last_seen < ar_issued) begin
      step();
      if (cycle - start > AxiTimeout) begin
        fail($sformatf(
             "AXI traffic never finished: %0d of %0d write and %0d of %0d read bursts answered",
             b_seen,
             aw_issued,
             r_last_seen,
             ar_issued
             ));
        finish_test(0);
      end
    end
    repeat (2) step();
    if (bnq_tc_outstanding(model) != 0)
      fail($sformatf("%0d bursts or beats still open in the model", bnq_tc_outstanding(model)));
  endtask

  // One 32-bit register write, waiting for its response.
  task automatic reg_write(input int offset, input int value);
    bit [63:0] d[$];
    int prev_b = blocking_b;
    longint start = cycle;
    d.push_back(offset[2] ? {value, 32'($urandom)} : {32'($urandom), value});
    queue_write_data(BlockingId, RegBase + offset, 0, 2, BNQ_AXI_INCR, d);
    while (blocking_b == prev_b) begin
      step();
      if (cycle - start > AxiTimeout) begin
        fail($sformatf("register write of 0x%h never answered", offset));
        finish_test(0);
      end
    end
    void'(blocking_bresp.pop_front());
  endtask

  task automatic reg_write_strb(input int offset, input bit [63:0] value, input bit [7:0] strb);
    int prev_b = blocking_b;
    longint start = cycle;
    aw_id.push_back(BlockingId);
    aw_addr.push_back(RegBase + (offset & ~7));
    aw_len.push_back(0);
    aw_size.push_back(3);
    aw_burst.push_back(BNQ_AXI_INCR);
    aw_issued++;
    w_data.push_back(value);
    w_strb.push_back(strb);
    w_last.push_back(1'b1);

    // Poll on the clock rather than wait on the count, which changes in the
    // monitor: a request queued from there would reach the bus unseen.
    while (blocking_b == prev_b) begin
      step();
      if (cycle - start > AxiTimeout) begin
        fail($sformatf("register write of 0x%h never answered", offset));
        finish_test(0);
      end
    end
    void'(blocking_bresp.pop_front());
  endtask

  // Reads one 64-bit lane; the model checks the data.
  task automatic axi_read64(input int addr, output bit [63:0] data, output int resp);
    longint start = cycle;
    queue_read(BlockingId, addr, 0, 3, BNQ_AXI_INCR);
    while (blocking_rdata.size() == 0) begin
      step();
      if (cycle - start > AxiTimeout) begin
        fail($sformatf("read of 0x%h never answered", addr));
        finish_test(0);
      end
    end
    data = blocking_rdata.pop_front();
    resp = blocking_rresp.pop_front();
  endtask

  task automatic reg_read(input int offset, output int value);
    bit [63:0] data;
    int resp;
    axi_read64(RegBase + (offset & ~7), data, resp);
    value = offset[2] ? data[63:32] : data[31:0];
  endtask

  // Loads whole memory words with INCR bursts of full beats and tells the model.
  task automatic load_words(input int mem, input int first, input bit [255:0] words[$]);
    int n = words.size();
    int w = 0;
    while (w < n) begin
      int count = n - w;
      int addr = (mem == MemPlay ? PlayBase : CaptBase) + 32 * (first + w);
      int room = (4096 - (addr & 4095)) / 32;
      bit [63:0] beats[$];
      if (count > 64) count = 64;
      if (count > room) count = room;
      for (int i = 0; i < count; i++)
      for (int j = 0; j < 4; j++) beats.push_back(words[w+i][64*j+:64]);
      queue_write_data($urandom_range(0, 14), addr, 4 * count - 1, 3, BNQ_AXI_INCR, beats);
      w += count;
    end
    axi_wait_idle();
  endtask

  // Reads words back with INCR bursts; the model checks every beat.
  task automatic read_words(input int mem, input int first, input int count);
    int w = 0;
    while (w < count) begin
      int addr = (mem == MemPlay ? PlayBase : CaptBase) + 32 * (first + w);
      int room = (4096 - (addr & 4095)) / 32;
      int n = count - w;
      if (n > 64) n = 64;
      if (n > room) n = room;
      queue_read($urandom_range(0, 14), addr, 4 * n - 1, 3, BNQ_AXI_INCR);
      w += n;
    end
    axi_wait_idle();
  endtask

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

  task automatic apb_read(input int addr, input int mask, output int rdata);
    bit err;
    apb_access(1'b0, addr, 0, mask != 0, mask, rdata, err);
  endtask

  // FINISH
  task automatic finish_test(input int min_compared);
    if (model != null) begin
      drain_messages();
      if (dut_data.size() != 0)
        fail($sformatf("%0d output beats left without an expected beat", dut_data.size()));
      if (ref_data.size() != 0) fail($sformatf("%0d expected beats never left", ref_data.size()));
    end
    $display("%s: %0d output beats, %0d compared, %0d late, %0d write and %0d read bursts, %0d errors",
             test_name, beats_out, compared, late_seen, b_seen, r_last_seen, errors);
    if (compared < min_compared)
      fail($sformatf("only %0d beats compared, the test needs %0d", compared, min_compared));
    if (errors != 0) begin
      $error("TEST FAILED with %0d errors", errors);
      $finish(0);
    end
    $display("TEST PASSED");
    $finish(0);
  endtask

  // The reset is asserted by an edge just after time zero, so that every
  // flop with an asynchronous reset sees it before the first clock edge.
  initial begin
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
  end

  initial begin
    ports_idle();
    cycle = 0;
    last_activity = 0;
    first_aw_cycle = -1;
    first_ar_cycle = -1;
    axi_delay_max = 3;
    bready_pct = 70;
    rready_pct = 70;
    apb_idle_max = 3;
    late_slack = 4000;
    model = bnq_tc_new();
    rst_seen = 1'b1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "axi_bursts";
    axi_trace = $test$plusargs("AXI_TRACE");
    fork
      aw_driver();
      w_driver();
      ar_driver();
    join_none
    repeat (4) step();
    rst_n = 1'b1;
    repeat (3) step();
    run_test();
  end

  final begin
    if (model != null) bnq_tc_free(model);
  end

  `include "bnq_tc_tests.svh"

endmodule

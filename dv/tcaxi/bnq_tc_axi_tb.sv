module bnq_tc_axi_tb;

  `include "bnq_defs.vh"
  `include "bnq_tc_defs.vh"

  localparam int CycleLimit = 600000;
  localparam int RandomBursts = 1500;  // per direction
  localparam int Words = 2048;
  localparam int RegBytes = 'h28;
  localparam int RegEnd = 'h24;
  localparam int SpaceBytes = 3 * 65536;

  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;
  localparam logic [1:0] DECERR = 2'd3;
  localparam logic [1:0] FIXED = 2'd0;
  localparam logic [1:0] INCR = 2'd1;
  localparam logic [1:0] WRAP = 2'd2;

  typedef struct {
    int addr;
    logic [1:0] resp;
  } beat_t;

  typedef struct {
    logic [3:0] id;
    int addr;
    int len;
    int size;
    logic [1:0] burst;
    longint accepted;
    beat_t beats[$];
    logic [1:0] worst;
  } burst_t;

  typedef struct {
    longint t;
    byte unsigned v;
  } event_t;

  logic clk;
  logic rst_n;

  `include "bnq_tc_ports.svh"

  // MEMORY PORTS, index 0 playback, 1 capture
  logic ce[2];
  logic we[2];
  logic [10:0] word_addr[2];
  logic [255:0] wdata[2];
  logic [255:0] rdata[2];
  logic busy[2];
  logic idle[2];

  // REGISTER PORT
  logic tc_reg_wr;
  logic tc_reg_rd;
  logic [7:0] tc_reg_addr;
  logic [63:0] tc_reg_wdata;
  logic [7:0] tc_reg_wstrb;
  logic [63:0] tc_reg_rdata;

  longint cycle;
  int checks;
  int errors;
  int hits[string];

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DEVICE UNDER TEST
  bnq_tc_axi u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .rst_keep_n   (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .tc_play_ce   (ce[0]),
      .tc_play_we   (we[0]),
      .tc_play_addr (word_addr[0]),
      .tc_play_wdata(wdata[0]),
      .tc_play_rdata(rdata[0]),
      .tc_capt_ce   (ce[1]),
      .tc_capt_we   (we[1]),
      .tc_capt_addr (word_addr[1]),
      .tc_capt_wdata(wdata[1]),
      .tc_capt_rdata(rdata[1]),
      .tc_play_busy (busy[0]),
      .tc_capt_busy (busy[1]),
      .tc_play_idle (idle[0]),
      .tc_capt_idle (idle[1]),
      .tc_reg_wr    (tc_reg_wr),
      .tc_reg_rd    (tc_reg_rd),
      .tc_reg_addr  (tc_reg_addr),
      .tc_reg_wdata (tc_reg_wdata),
      .tc_reg_wstrb (tc_reg_wstrb),
      .tc_reg_rdata (tc_reg_rdata)
  );

  // CHECKING
  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  function automatic void fail(string what);
    errors++;
    $error("bnq_tc_axi_tb: %s", what);
    if (stop_on_fail) $fatal(1, "stopped at the first failed check");
  endfunction

  function automatic void check(logic ok, string what);
    checks++;
    if (ok !== 1'b1) fail(what);
  endfunction

  function automatic void hit(string what);
    if (hits.exists(what)) hits[what]++;
    else hits[what] = 1;
  endfunction

  // MEMORIES
  // Read data is valid only in the second cycle after a read, and random at all other times.
  logic [255:0] mem[2][Words];
  logic [255:0] read_q1[2];
  logic [255:0] read_q2[2];
  logic read_valid_q1[2];
  logic read_valid_q2[2];
  logic [255:0] noise[2];
  logic owned[2];

  always @(posedge clk) begin
    for (int m = 0; m < 2; m++) begin
      if (ce[m] === 1'b1 && we[m] === 1'b1) mem[m][word_addr[m]] <= wdata[m];
      read_valid_q1[m] <= (ce[m] === 1'b1) && (we[m] === 1'b0);
      if (ce[m] === 1'b1) read_q1[m] <= mem[m][word_addr[m]];
      read_valid_q2[m] <= read_valid_q1[m];
      read_q2[m] <= read_q1[m];
      noise[m] <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      if (rst_n === 1'b1) begin
        if (ce[m] === 1'b1 && owned[m]) fail($sformatf("memory %0d accessed during a run", m));
        if ($isunknown(ce[m]) || (ce[m] && $isunknown({we[m], word_addr[m]}))) begin
          fail($sformatf("memory %0d port has X", m));
        end
      end
    end
  end

  assign rdata[0] = read_valid_q2[0] ? read_q2[0] : noise[0];
  assign rdata[1] = read_valid_q2[1] ? read_q2[1] : noise[1];

  // REGISTER STUB
  logic [63:0] regs[RegEnd/8+1];
  logic reg_read_q;
  logic [63:0] reg_value_q;

  always @(posedge clk) begin
    reg_read_q <= tc_reg_rd === 1'b1;
    if (tc_reg_rd === 1'b1) reg_value_q <= regs[tc_reg_addr[7:3]];
    if (rst_n === 1'b1 && (tc_reg_wr === 1'b1 || tc_reg_rd === 1'b1)) begin
      if (tc_reg_wr && tc_reg_rd) fail("register read and write in one cycle");
      if (tc_reg_addr >= RegEnd || tc_reg_addr[2:0] != 0) begin
        fail($sformatf("register port used at %h", tc_reg_addr));
      end
    end
    if (tc_reg_wr === 1'b1 && tc_reg_addr < RegEnd) begin
      for (int i = 0; i < 8; i++) begin
        if (tc_reg_wstrb[i]) regs[tc_reg_addr[7:3]][8*i+:8] <= tc_reg_wdata[8*i+:8];
      end
    end
  end

  assign tc_reg_rdata = reg_read_q ? reg_value_q : noise[0][63:0];

  // REFERENCE MODEL
  // Every byte keeps its starting value and the list of its changes, so that a read beat can be
  // checked against any value the byte held between the read's acceptance and its data beat.
  byte unsigned start_value[SpaceBytes];
  event_t changes[int][$];

  function automatic byte unsigned value_now(int index);
    if (changes.exists(index) && changes[index].size() > 0) return changes[index][$].v;
    return start_value[index];
  endfunction

  function automatic bit value_legal(int index, byte unsigned v, longint t0, longint t1);
    byte unsigned earlier = start_value[index];
    if (changes.exists(index)) begin
      for (int k = 0; k < changes[index].size(); k++) begin
        if (changes[index][k].t < t0) earlier = changes[index][k].v;
        else if (changes[index][k].t <= t1 && changes[index][k].v == v) return 1'b1;
      end
    end
    return earlier == v;
  endfunction

  function automatic void change(int index, byte unsigned v, longint t);
    changes[index].push_back('{t, v});
  endfunction

  // BURST RULES
  function automatic bit mapped(int addr);
    int region = addr >> 16;
    if (region == 0 || region == 1) return 1'b1;
    return region == 2 && (addr & 'hFFFF) < RegEnd;
  endfunction

  function automatic void plan(ref burst_t b, input logic play_busy, input logic capt_busy);
    int bytes = 1 << b.size;
    int beats = b.len + 1;
    int aligned = (b.addr / bytes) * bytes;
    int total = bytes * beats;
    int boundary = (b.addr / total) * total;
    int region = b.addr >> 16;
    bit fault = 1'b0;
    logic [1:0] fault_resp;
    b.beats.delete();
    b.worst = OKAY;
    if (b.size > 3) begin
      fault = 1'b1;
      hit("size over 8 bytes");
    end
    if (b.burst == 2'd3) begin
      fault = 1'b1;
      hit("reserved burst");
    end
    if (b.burst == WRAP && !(beats inside {2, 4, 8, 16})) begin
      fault = 1'b1;
      hit("illegal wrap");
    end
    if (b.burst == INCR && b.size <= 3 && ((aligned + b.len * bytes) >> 12) != (b.addr >> 12)) begin
      fault = 1'b1;
      hit("4 KiB crossing");
    end
    if ((region == 0 && play_busy) || (region == 1 && capt_busy)) begin
      fault = 1'b1;
      hit($sformatf("busy memory %0d", region));
    end
    fault_resp = mapped(b.addr) ? SLVERR : DECERR;
    for (int n = 0; n < beats; n++) begin
      beat_t beat;
      int addr = b.addr;
      if (n > 0 && b.burst != FIXED) begin
        addr = aligned + n * bytes;
        if (b.burst == WRAP && beats inside {2, 4, 8, 16}) begin
          if (addr >= boundary + total) addr -= total;
        end
      end
      beat.addr = addr & 'hFFFFF;
      if (fault) beat.resp = fault_resp;
      else beat.resp = mapped(beat.addr) ? OKAY : DECERR;
      if (beat.resp > b.worst) b.worst = beat.resp;
      b.beats.push_back(beat);
    end
    if (!fault && b.worst == DECERR) hit(b.beats[0].resp == DECERR ? "unmapped" : "partly unmapped");
    if (!fault && region == 2 && b.beats[0].resp == OKAY) hit("register burst");
  endfunction

  function automatic int space_index(int addr);
    return ((addr >> 16) * 65536) + (addr & 'hFFFF);
  endfunction

  // RANDOM BURSTS
  int hot_base[4];

  function automatic burst_t random_burst();
    burst_t b;
    int pick = $urandom_range(99);
    int bytes;
    b.id = 4'($urandom);
    b.size = ($urandom_range(99) < 65) ? 3 : $urandom_range(2);
    if ($urandom_range(99) < 2) b.size = $urandom_range(7, 4);
    pick = $urandom_range(99);
    b.burst = (pick < 50) ? INCR : (pick < 75) ? WRAP : (pick < 97) ? FIXED : 2'd3;
    pick = $urandom_range(99);
    if (b.burst == WRAP) begin
      b.len = (pick < 90) ? (2 << $urandom_range(3)) - 1 : $urandom_range(20);
    end else begin
      b.len = (pick < 60) ? $urandom_range(7) : (pick < 90) ? $urandom_range(31) : $urandom_range(255);
    end
    pick = $urandom_range(99);
    if (pick < 40) begin
      b.addr = hot_base[$urandom_range(3)] + $urandom_range(255);
    end else if (pick < 80) begin
      b.addr = ($urandom_range(1) << 16) + $urandom_range(65535);
    end else if (pick < 88) begin
      b.addr = 'h20000 + $urandom_range(RegBytes + 8);
    end else if (pick < 92) begin
      b.addr = 'h20000 + $urandom_range(65535);
    end else if (pick < 96) begin
      b.addr = ($urandom_range(15, 3) << 16) + $urandom_range(65535);
    end else begin
      b.addr = ($urandom_range(1) << 16) + ($urandom_range(15) << 12) + 4096 - 8 * $urandom_range(1, 8);
      b.burst = INCR;
    end
    bytes = 1 << b.size;
    if (b.burst == WRAP || $urandom_range(99) < 70) b.addr = (b.addr / bytes) * bytes;
    return b;
  endfunction

  // WRITE MASTER
  burst_t write_data_queue[$];
  burst_t write_resp_queue[$];
  int writes_sent;
  int writes_done;
  int w_gap_percent;
  int strobe_percent;  // beats with random partial strobes
  int b_stall_percent;

  task automatic send_write(burst_t b);
    s_axi_awid = b.id;
    s_axi_awaddr = 20'(b.addr);
    s_axi_awlen = 8'(b.len);
    s_axi_awsize = 3'(b.size);
    s_axi_awburst = b.burst;
    s_axi_awvalid = 1'b1;
    forever begin
      @(negedge clk);
      if (s_axi_awready === 1'b1) break;
    end
    plan(b, busy[0], busy[1]);
    @(posedge clk);
    b.accepted = cycle;
    write_data_queue.push_back(b);
    write_resp_queue.push_back(b);
    writes_sent++;
    #0.2ns s_axi_awvalid = 1'b0;
  endtask

  function automatic logic [7:0] legal_strobes(int addr, int size);
    int bytes = 1 << size;
    int low = addr % 8;
    int high = ((addr / bytes) * bytes) % 8 + bytes - 1;
    logic [7:0] strobes = 8'd0;
    for (int i = low; i <= high; i++) strobes[i] = 1'b1;
    return strobes;
  endfunction

  initial begin : write_data
    s_axi_wvalid = 1'b0;
    s_axi_wdata  = 64'd0;
    s_axi_wstrb  = 8'd0;
    s_axi_wlast  = 1'b0;
    forever begin
      burst_t b;
      while (write_data_queue.size() == 0) @(posedge clk);
      #0.2ns;
      b = write_data_queue[0];
      for (int n = 0; n <= b.len; n++) begin
        automatic logic [7:0] strobes = legal_strobes(b.beats[n].addr, b.size > 3 ? 3 : b.size);
        if ($urandom_range(99) < strobe_percent) strobes &= 8'($urandom);
        if (strobes != legal_strobes(b.beats[n].addr, b.size > 3 ? 3 : b.size)) hit("partial strobes");
        while ($urandom_range(99) < w_gap_percent) begin
          @(posedge clk);
          #0.2ns;
        end
        s_axi_wvalid = 1'b1;
        s_axi_wdata = {$urandom, $urandom};
        s_axi_wstrb = strobes;
        s_axi_wlast = n == b.len;
        forever begin
          @(negedge clk);
          if (s_axi_wready === 1'b1) break;
        end
        @(posedge clk);
        if (b.beats[n].resp == OKAY) begin
          automatic int lane = b.beats[n].addr & ~7;
          for (int i = 0; i < 8; i++) begin
            if (strobes[i]) change(space_index(lane + i), s_axi_wdata[8*i+:8], cycle);
          end
        end
        #0.2ns s_axi_wvalid = 1'b0;
      end
      void'(write_data_queue.pop_front());
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && s_axi_bvalid === 1'b1 && s_axi_bready === 1'b1) begin
      if (write_resp_queue.size() == 0) begin
        fail("write response without a burst");
      end else begin
        automatic burst_t b = write_resp_queue.pop_front();
        check(s_axi_bid === b.id && s_axi_bresp === b.worst, $sformatf(
              "write burst at %h len %0d size %0d burst %0d: bid %h bresp %0d, expected %h %0d",
              b.addr, b.len, b.size, b.burst, s_axi_bid, s_axi_bresp, b.id, b.worst));
        writes_done++;
      end
    end
  end

  // READ MASTER
  burst_t read_queue[$];
  int read_beat;
  int reads_sent;
  int reads_done;
  int r_stall_percent;

  task automatic send_read(burst_t b);
    s_axi_arid = b.id;
    s_axi_araddr = 20'(b.addr);
    s_axi_arlen = 8'(b.len);
    s_axi_arsize = 3'(b.size);
    s_axi_arburst = b.burst;
    s_axi_arvalid = 1'b1;
    forever begin
      @(negedge clk);
      if (s_axi_arready === 1'b1) break;
    end
    plan(b, busy[0], busy[1]);
    @(posedge clk);
    b.accepted = cycle;
    read_queue.push_back(b);
    reads_sent++;
    #0.2ns s_axi_arvalid = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1 && s_axi_rvalid === 1'b1 && s_axi_rready === 1'b1) begin
      if (read_queue.size() == 0) begin
        fail("read data without a burst");
      end else begin
        automatic burst_t b = read_queue[0];
        automatic beat_t beat = b.beats[read_beat];
        automatic string where = $sformatf("read burst at %h len %0d size %0d burst %0d beat %0d (%h)",
                                 b.addr, b.len, b.size, b.burst, read_beat, beat.addr);
        check(s_axi_rid === b.id, $sformatf("%s: rid %h, expected %h", where, s_axi_rid, b.id));
        check(s_axi_rresp === beat.resp, $sformatf(
              "%s: rresp %0d, expected %0d", where, s_axi_rresp, beat.resp));
        check(s_axi_rlast === (read_beat == b.len), $sformatf("%s: rlast %b", where, s_axi_rlast));
        if (beat.resp == OKAY) begin
          automatic int lane = beat.addr & ~7;
          for (int i = 0; i < 8; i++) begin
            check(value_legal(space_index(lane + i), s_axi_rdata[8*i+:8], b.accepted, cycle),
                  $sformatf("%s: byte %0d reads %h, expected %h", where, i, s_axi_rdata[8*i+:8],
                            value_now(space_index(lane + i))));
          end
        end else begin
          check(s_axi_rdata === 64'd0, $sformatf("%s: error beat reads %h", where, s_axi_rdata));
        end
        if (read_beat == b.len) begin
          void'(read_queue.pop_front());
          read_beat = 0;
          reads_done++;
        end else begin
          read_beat++;
        end
      end
    end
  end

  // RESPONSE THROTTLING
  always @(posedge clk) begin
    #0.2ns;
    s_axi_bready = $urandom_range(99) >= b_stall_percent;
    s_axi_rready = $urandom_range(99) >= r_stall_percent;
  end

  // RUNS
  // A run takes a memory once the slave reports it idle, and then changes words behind its back.
  bit runs_on;

  initial begin : runs
    busy[0]  = 1'b0;
    busy[1]  = 1'b0;
    owned[0] = 1'b0;
    owned[1] = 1'b0;
    forever begin
      int which;
      int hold;
      wait (runs_on);
      repeat ($urandom_range(2000, 200)) @(posedge clk);
      if (!runs_on) continue;
      which = $urandom_range(2);
      #0.2ns;
      busy[0] = which != 1;
      busy[1] = which != 0;
      forever begin
        @(negedge clk);
        if ((!busy[0] || idle[0]) && (!busy[1] || idle[1])) break;
      end
      @(posedge clk);
      #0.2ns;
      owned[0] = busy[0];
      owned[1] = busy[1];
      hold = $urandom_range(300, 20);
      for (int k = 0; k < hold; k++) begin
        @(posedge clk);
        for (int m = 0; m < 2; m++) begin
          if (owned[m] && $urandom_range(99) < 5) begin
            automatic int word = $urandom_range(Words - 1);
            automatic logic [255:0] value = {8{$urandom}};
            mem[m][word] = value;
            for (int i = 0; i < 32; i++) change(m * 65536 + word * 32 + i, value[8*i+:8], cycle);
            hit("run changes a word");
          end
        end
      end
      #0.2ns;
      owned[0] = 1'b0;
      owned[1] = 1'b0;
      busy[0]  = 1'b0;
      busy[1]  = 1'b0;
      hit("run");
    end
  end

  // PHASES
  task automatic settle();
    int waited = 0;
    while (writes_done != writes_sent || reads_done != reads_sent || write_data_queue.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail("bursts never completed");
        return;
      end
    end
    while (!(idle[0] && idle[1])) @(posedge clk);
    repeat (4) @(posedge clk);
    #0.2ns;
  endtask

  task automatic reset_and_start();
    burst_t write;
    burst_t read;
    #0.2ns rst_n = 1'b0;
    repeat (5) begin
      @(negedge clk);
      check(!s_axi_awready && !s_axi_wready && !s_axi_arready, "ready high in reset");
    end
    @(posedge clk);
    #0.2ns rst_n = 1'b1;
    // A write and a read are presented in the first cycle after the release.
    write.id = 4'h3;
    write.addr = 'h00040;
    write.len = 3;
    write.size = 3;
    write.burst = INCR;
    read.id = 4'h5;
    read.addr = 'h10020;
    read.len = 1;
    read.size = 3;
    read.burst = INCR;
    fork
      send_write(write);
      send_read(read);
    join
    settle();
    hit("burst after reset");
  endtask

  task automatic throughput();
    burst_t b;
    longint first;
    longint last;
    longint read_first;
    longint read_last;
    int taken;
    int read_taken;
    b_stall_percent = 0;
    r_stall_percent = 0;
    w_gap_percent = 0;
    strobe_percent = 0;
    b.id = 4'h1;
    b.addr = 'h00800;
    b.len = 255;
    b.size = 3;
    b.burst = INCR;
    send_write(b);
    taken = 0;
    while (taken < 256) begin
      @(posedge clk);
      if (s_axi_wvalid && s_axi_wready) begin
        if (taken == 0) first = cycle;
        taken++;
      end
    end
    check(cycle - first <= 256, $sformatf("256 write beats took %0d cycles", cycle - first + 1));
    settle();
    b.id = 4'h2;
    b.addr = 'h00800;
    send_read(b);
    taken = 0;
    while (taken < 256) begin
      @(posedge clk);
      if (s_axi_rvalid && s_axi_rready) begin
        if (taken == 0) first = cycle;
        taken++;
      end
    end
    check(cycle - first <= 256, $sformatf("256 read beats took %0d cycles", cycle - first + 1));
    settle();

    // A write into one memory and a read of the other, at the same time
    b.id = 4'h3;
    b.addr = 'h10800;
    send_write(b);
    b.id = 4'h4;
    b.addr = 'h00800;
    send_read(b);
    taken = 0;
    read_taken = 0;
    while (taken < 256 || read_taken < 256) begin
      @(posedge clk);
      if (s_axi_wvalid && s_axi_wready) begin
        if (taken == 0) first = cycle;
        taken++;
        if (taken == 256) last = cycle;
      end
      if (s_axi_rvalid && s_axi_rready) begin
        if (read_taken == 0) read_first = cycle;
        read_taken++;
        if (read_taken == 256) read_last = cycle;
      end
    end
    check(last - first <= 256 && read_last - read_first <= 256, $sformatf(
          "concurrent 256-beat bursts took %0d write and %0d read cycles", last - first + 1,
          read_last - read_first + 1));
    settle();

    // Narrow beats, so every word is a read-modify-write
    b.id = 4'h5;
    b.addr = 'h00800;
    b.size = 2;
    send_write(b);
    taken = 0;
    while (taken < 256) begin
      @(posedge clk);
      if (s_axi_wvalid && s_axi_wready) begin
        if (taken == 0) first = cycle;
        taken++;
      end
    end
    $display("narrow write: 256 beats in %0d cycles", cycle - first + 1);
    check(cycle - first <= 256 + 8, $sformatf("256 narrow write beats took %0d cycles", cycle - first + 1));
    settle();
    hit("throughput");
  endtask

  // Reads of the words that a write burst is filling, each accepted after some of its beats. A
  // partial write just ahead makes the burst's first beat wait for a read-modify-write.
  task automatic hazards(int rounds);
    for (int n = 0; n < rounds; n++) begin
      burst_t ahead;
      burst_t write;
      write.id = 4'(n);
      write.addr = ($urandom_range(1) << 16) + 32 * $urandom_range(Words - 1);
      write.len = 7;
      write.size = 3;
      write.burst = INCR;
      ahead = write;
      ahead.addr = write.addr ^ ($urandom_range(1) == 1 ? 'h10000 : 'h40);
      ahead.len = 0;
      w_gap_percent = $urandom_range(1) == 1 ? 0 : $urandom_range(80, 40);
      strobe_percent = $urandom_range(1) == 1 ? 0 : 50;
      fork
        begin
          if ($urandom_range(1) == 1) send_write(ahead);
          send_write(write);
        end
        for (int k = 0; k < 16; k++) begin
          burst_t read;
          read.id = 4'(k);
          read.addr = write.addr + 8 * $urandom_range(7);
          read.len = 0;
          read.size = 3;
          read.burst = INCR;
          send_read(read);
        end
      join
    end
    w_gap_percent = 0;
    strobe_percent = 20;
    settle();
    hit("hazard");
  endtask

  task automatic random_traffic(int bursts);
    runs_on = 1'b1;
    strobe_percent = 20;
    fork
      begin
        fork
          for (int n = 0; n < bursts; n++) begin
            repeat ($urandom_range(99) < 60 ? 0 : $urandom_range(6)) @(posedge clk);
            #0.2ns;
            send_write(random_burst());
            while (write_data_queue.size() > 3) @(posedge clk);
          end
          for (int n = 0; n < bursts; n++) begin
            repeat ($urandom_range(99) < 60 ? 0 : $urandom_range(6)) @(posedge clk);
            #0.2ns;
            send_read(random_burst());
          end
        join
      end
      forever begin
        repeat (500) @(posedge clk);
        w_gap_percent   = $urandom_range(1) == 1 ? 0 : $urandom_range(50);
        b_stall_percent = $urandom_range(1) == 1 ? 0 : $urandom_range(80);
        r_stall_percent = $urandom_range(1) == 1 ? 0 : $urandom_range(80);
      end
    join_any
    disable fork;
    runs_on = 1'b0;
    w_gap_percent = 0;
    b_stall_percent = 0;
    r_stall_percent = 0;
    wait (!busy[0] && !busy[1]);
    settle();
  endtask

  task automatic compare_memories();
    for (int m = 0; m < 2; m++) begin
      for (int word = 0; word < Words; word++) begin
        for (int i = 0; i < 32; i++) begin
          check(mem[m][word][8*i+:8] === value_now(m * 65536 + word * 32 + i), $sformatf(
                "memory %0d word %0d byte %0d holds %h, expected %h", m, word, i,
                mem[m][word][8*i+:8], value_now(m * 65536 + word * 32 + i)));
        end
      end
    end
    for (int i = 0; i < RegBytes; i++) begin
      check(regs[i/8][8*(i%8)+:8] === value_now(2 * 65536 + i), $sformatf(
            "register byte %h holds %h, expected %h", i, regs[i/8][8*(i%8)+:8], value_now(2 * 65536 + i)));
    end
  endtask

  // MAIN
  initial begin
    automatic string required[$] = '{"size over 8 bytes", "reserved burst", "illegal wrap", "4 KiB crossing",
                           "busy memory 0", "busy memory 1", "unmapped", "partly unmapped",
                           "register burst", "partial strobes", "run", "run changes a word",
                           "burst after reset", "throughput", "hazard"};
    checks = 0;
    errors = 0;
    cycle = 0;
    runs_on = 1'b0;
    rst_n = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_bready = 1'b1;
    s_axi_rready = 1'b1;
    read_beat = 0;
    writes_sent = 0;
    writes_done = 0;
    reads_sent = 0;
    reads_done = 0;
    w_gap_percent = 0;
    b_stall_percent = 0;
    r_stall_percent = 0;
    strobe_percent = 20;
    foreach (regs[i]) regs[i] = 64'd0;
    for (int m = 0; m < 2; m++) begin
      for (int word = 0; word < Words; word++) begin
        mem[m][word] = {8{$urandom}};
        for (int i = 0; i < 32; i++) start_value[m * 65536 + word * 32 + i] = mem[m][word][8*i+:8];
      end
    end
    for (int i = 0; i < 65536; i++) start_value[2 * 65536 + i] = 8'd0;
    for (int k = 0; k < 4; k++) hot_base[k] = ($urandom_range(1) << 16) + ($urandom_range(255) << 8);
    repeat (3) @(posedge clk);

    fork
      begin
        reset_and_start();
        throughput();
        hazards(200);
        random_traffic(RandomBursts);
        reset_and_start();
        random_traffic(RandomBursts / 2);
        compare_memories();
      end
      begin
        repeat (CycleLimit) @(posedge clk);
        fail($sformatf("watchdog after %0d cycles", CycleLimit));
      end
    join_any
    disable fork;

    foreach (required[i]) begin
      if (!hits.exists(required[i])) fail($sformatf("case never hit: %s", required[i]));
    end
    foreach (hits[name]) $display("bnq_tc_axi_tb: %s %0d", name, hits[name]);
    $display("bnq_tc_axi_tb: %0d write and %0d read bursts, %0d checks, %0d errors", writes_done,
             reads_done, checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

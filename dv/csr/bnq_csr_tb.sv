module bnq_csr_tb;

  `include "bnq_defs.vh"
  `include "bnq_regs.vh"

  localparam int CycleLimit = 400000;
  localparam int RandomShapes = 300;

  // ACCESS TYPES OF THE REGISTER TABLE
  typedef enum int {
    RO,
    RW,
    WO,
    W1C
  } access_t;

  typedef struct {
    string name;
    logic [15:0] addr;
    access_t access;
    logic [31:0] reset;
    logic [31:0] mask;  // writable bits
  } reg_entry_t;

  logic clk;
  logic rst_n;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // SETTINGS
  logic [BNQ_CFG_W-1:0] csr_cfg0;
  logic [BNQ_CFG_W-1:0] csr_cfg1;
  logic [BNQ_SHP_W-1:0] csr_shape0;
  logic [BNQ_SHP_W-1:0] csr_shape1;
  logic [BNQ_TAPS_W-1:0] csr_taps0;
  logic [BNQ_TAPS_W-1:0] csr_taps1;
  logic csr_enable;
  logic csr_dp_rst_n;
  logic drain_hold;
  logic drain_dp_rst_n;
  logic csr_epoch;
  logic csr_land_ok;
  logic csr_cnt_clear;

  // NEIGHBOURS
  logic csr_wm_req;
  logic csr_wm_write;
  logic [11:0] csr_wm_addr;
  logic [31:0] csr_wm_wdata;
  logic wm_ack;
  logic [31:0] wm_rdata;
  logic [7:0] csr_mon_addr;
  logic [31:0] mon_rdata;
  logic in_land;
  logic in_overrun;
  logic in_short;
  logic out_late;
  logic out_epoch_done;
  logic mon_slip_evt;
  logic adapt_sing;
  logic adapt_dd;
  logic mon_sat_evt;
  logic mlp_loaded;
  logic mlp_bank;
  logic in_beat;
  logic out_beat;
  logic cpr_valid;
  logic [BNQ_TAG_W-1:0] cpr_tag;
  logic [1:0] cpr_slip;
  logic [BNQ_SAT_CNT_W-1:0] sat[12];

  // MONITOR ESTIMATES AND SNAPSHOTS
  logic csr_snap;
  logic csr_mon_write;
  logic [BNQ_MON_BLK_W-1:0] csr_mon_wdata;
  logic [5:0] csr_tap_word;
  logic [31:0] mon_tap_rdata;
  logic beat_valid;
  logic [BNQ_M_TDATA_W-1:0] beat_data;
  logic beat_epoch;
  logic beat_estart;
  logic mon_snap_arm;
  logic tb_arrive;
  logic in_snap;
  logic mimo_snap;
  logic [BNQ_TAPS_W-1:0] mimo_taps_used;
  logic cpr_snap_nco;
  logic [BNQ_NCO_W-1:0] cpr_snap_theta;
  logic [BNQ_NCO_W-1:0] cpr_snap_freq;
  logic cpr_snap_unw;
  logic [2*BNQ_PHASE_W-1:0] cpr_snap_u;

  // Events raised by the testbench in the completion cycle of a chosen write
  logic [15:0] hook_addr;
  logic hook_overrun;
  logic hook_sat;
  logic tb_overrun;
  logic tb_sat_agc;

  int checks;
  int errors;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  // DEVICE UNDER TEST
  bnq_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_keep_n    (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .csr_cfg0      (csr_cfg0),
      .csr_cfg1      (csr_cfg1),
      .csr_shape0    (csr_shape0),
      .csr_shape1    (csr_shape1),
      .csr_taps0     (csr_taps0),
      .csr_taps1     (csr_taps1),
      .csr_enable    (csr_enable),
      .csr_dp_rst_n  (csr_dp_rst_n),
      .drain_hold    (drain_hold),
      .csr_epoch     (csr_epoch),
      .csr_land_ok   (csr_land_ok),
      .csr_cnt_clear (csr_cnt_clear),
      .csr_snap      (csr_snap),
      .csr_wm_req    (csr_wm_req),
      .csr_wm_write  (csr_wm_write),
      .csr_wm_addr   (csr_wm_addr),
      .csr_wm_wdata  (csr_wm_wdata),
      .wm_ack        (wm_ack),
      .wm_rdata      (wm_rdata),
      .csr_mon_addr  (csr_mon_addr),
      .csr_mon_write (csr_mon_write),
      .csr_mon_wdata (csr_mon_wdata),
      .csr_tap_word  (csr_tap_word),
      .mon_rdata     (mon_rdata),
      .mon_tap_rdata (mon_tap_rdata),
      .in_land       (in_land),
      .in_fresh      (1'b0),
      .in_overrun    (in_overrun),
      .in_short      (in_short),
      .out_late      (out_late),
      .out_epoch_done(out_epoch_done),
      .mon_slip_evt  (mon_slip_evt),
      .adapt_sing    (adapt_sing),
      .adapt_dd      (adapt_dd),
      .mon_sat_evt   (mon_sat_evt),
      .mlp_loaded    (mlp_loaded),
      .mlp_bank      (mlp_bank)
  );

  // The drain runs as in the engine, so that STATUS.DP_RESET can be timed against the rule.
  bnq_rst_drain u_drain (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_dp_rst_n  (csr_dp_rst_n),
      .drain_hold    (drain_hold),
      .drain_dp_rst_n(drain_dp_rst_n)
  );

  bnq_mon u_mon (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_rst_n       (csr_dp_rst_n),
      .csr_cfg0       (csr_cfg0),
      .csr_cfg1       (csr_cfg1),
      .csr_cnt_clear  (csr_cnt_clear),
      .csr_snap       (csr_snap),
      .csr_mon_addr   (csr_mon_addr),
      .csr_mon_write  (csr_mon_write),
      .csr_mon_wdata  (csr_mon_wdata),
      .csr_tap_word   (csr_tap_word),
      .mon_rdata      (mon_rdata),
      .mon_tap_rdata  (mon_tap_rdata),
      .in_beat        (in_beat),
      .in_overrun     (in_overrun),
      .in_short       (in_short),
      .out_beat       (out_beat),
      .out_late       (out_late),
      .cpr_valid      (cpr_valid),
      .cpr_tag        (cpr_tag),
      .cpr_slip       (cpr_slip),
      .adapt_sing     (adapt_sing),
      .in_sat_agc     (sat[0] | {5'd0, tb_sat_agc}),
      .mimo_sat       (sat[1]),
      .cpr_sat_nco    (sat[2]),
      .cpr_sat_out    (sat[3]),
      .adapt_sat_err  (sat[4]),
      .in_sat_loop    (sat[5]),
      .adapt_sat_loop (sat[6]),
      .cpr_sat_loop   (sat[7]),
      .mlp_sat_in     (sat[8]),
      .mlp_sat_hid    (sat[9]),
      .mlp_sat_out    (sat[10]),
      .out_sat        (sat[11]),
      .m_axis_tvalid  (beat_valid),
      .m_axis_tdata   (beat_data),
      .out_beat_epoch (beat_epoch),
      .out_beat_estart(beat_estart),
      .mon_snap_arm   (mon_snap_arm),
      .in_snap        (in_snap),
      .mimo_snap      (mimo_snap),
      .mimo_taps_used (mimo_taps_used),
      .cpr_snap_nco   (cpr_snap_nco),
      .cpr_snap_theta (cpr_snap_theta),
      .cpr_snap_freq  (cpr_snap_freq),
      .cpr_snap_unw   (cpr_snap_unw),
      .cpr_snap_u     (cpr_snap_u),
      .mon_sat_evt    (mon_sat_evt),
      .mon_slip_evt   (mon_slip_evt)
  );

  // An arriving beat takes the mark while the snapshot is armed, as the input unit does.
  assign in_snap = tb_arrive && mon_snap_arm;

  wire hook_cycle = psel && penable && pready && pwrite && (paddr == hook_addr);
  assign tb_sat_agc = hook_sat && hook_cycle;
  assign in_overrun = tb_overrun || (hook_overrun && hook_cycle);

  // DATAPATH RESET STATUS REFERENCE
  // STATUS.DP_RESET is 1 from cycle t+1 after the write that sets CTRL.DP_RESET (cycle t) and falls in
  // cycle max(t+259, c+2) for the clearing write in cycle c. A set before the fall restarts the rule.
  // Edges are taken before the flops update, so every value seen at an edge is that of the cycle the
  // edge ends, numbered tb_cycle.
  localparam longint NoFall = 64'h7FFF_FFFF_FFFF_FFFF;

  longint tb_cycle;
  logic ref_ctrl;  // CTRL.DP_RESET as written
  longint ref_set;  // cycle of the last setting write, -1 for none
  longint ref_fall;  // cycle in which the status falls, NoFall while CTRL.DP_RESET is 1
  longint obs_set;
  longint obs_clear;
  longint obs_rise;
  longint obs_fall;
  longint obs_read_sample;  // first access cycle of the last read, in which its register is sampled
  logic obs_status;
  logic access_open;
  int status_mismatches;

  function automatic logic ref_status(longint cycle);
    return (ref_set >= 0) && (cycle >= ref_set + 1) && (cycle < ref_fall);
  endfunction

  initial begin
    tb_cycle = 0;
    status_mismatches = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_ctrl    = 1'b0;
      ref_set     = -1;
      ref_fall    = NoFall;
      obs_status  = 1'b0;
      access_open = 1'b0;
    end else begin
      if (u_csr.csr_dp_status !== ref_status(tb_cycle)) begin
        status_mismatches++;
        if (status_mismatches <= 10) begin
          fail($sformatf(
               "cycle %0d: STATUS.DP_RESET %b, expected %b (set %0d, fall %0d)",
               tb_cycle,
               u_csr.csr_dp_status,
               ref_status(
                   tb_cycle
               ),
               ref_set,
               ref_fall
               ));
        end
      end
      if (u_csr.csr_dp_status === 1'b1 && !obs_status) obs_rise = tb_cycle;
      if (u_csr.csr_dp_status === 1'b0 && obs_status) obs_fall = tb_cycle;
      obs_status = u_csr.csr_dp_status === 1'b1;

      if (psel && penable && !pwrite && !access_open) obs_read_sample = tb_cycle;
      access_open = psel && penable && !pready;

      if (psel && penable && pready && pwrite && !pslverr && paddr[15:2] == BNQ_REG_CTRL[15:2]) begin
        if (pwdata[BNQ_CTRL_DP_RESET] && !ref_ctrl) begin
          ref_set  = tb_cycle;
          ref_fall = NoFall;
          obs_set  = tb_cycle;
        end else if (!pwdata[BNQ_CTRL_DP_RESET] && ref_ctrl) begin
          ref_fall  = (ref_set + 259 > tb_cycle + 2) ? ref_set + 259 : tb_cycle + 2;
          obs_clear = tb_cycle;
        end
        ref_ctrl = pwdata[BNQ_CTRL_DP_RESET];
      end
    end
    tb_cycle++;
  end

  // WEIGHT BANK STUB
  logic [31:0] bank_mem[1024];
  int bank_writes;

  initial begin
    wm_ack = 1'b0;
    wm_rdata = 32'd0;
    bank_writes = 0;
    foreach (bank_mem[i]) bank_mem[i] = 32'hB000_0000 | i;
    forever begin
      @(posedge clk);
      if (csr_wm_req) begin
        automatic logic write = csr_wm_write;
        automatic logic [11:0] addr = csr_wm_addr;
        automatic logic [31:0] data = csr_wm_wdata;
        repeat ($urandom_range(4)) @(posedge clk);
        #0.2ns;
        if (addr[1:0] != 2'b00) fail($sformatf("bank address %h has low bits set", addr));
        if (write) begin
          bank_mem[addr[11:2]] = data;
          bank_writes++;
        end
        wm_rdata = bank_mem[addr[11:2]];
        wm_ack   = 1'b1;
        @(posedge clk);
        #0.2ns wm_ack = 1'b0;
      end
    end
  end

  // CHECKING
  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  function automatic void fail(string what);
    errors++;
    $error("bnq_csr_tb: %s", what);
    if (stop_on_fail) $fatal(1, "stopped at the first failed check");
  endfunction

  function automatic void check(logic ok, string what);
    checks++;
    if (ok !== 1'b1) fail(what);
  endfunction

  // APB MASTER
  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic err, output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      #0.2ns;
      if (pready === 1'b1) break;
      waits++;
      if (waits > 100) begin
        fail($sformatf("APB access to %h never completed", addr));
        break;
      end
      @(negedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #0.2ns;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input logic err_expected = 0);
    logic [31:0] rdata;
    logic err;
    int waits;
    apb(1'b1, addr, data, rdata, err, waits);
    check(err === err_expected, $sformatf(
          "write %h: pslverr %b, expected %b", addr, err, err_expected));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data,
                    input logic err_expected = 0);
    logic err;
    int   waits;
    apb(1'b0, addr, 32'd0, data, err, waits);
    check(err === err_expected, $sformatf(
          "read %h: pslverr %b, expected %b", addr, err, err_expected));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data === expected, $sformatf(
          "%s: read %h gives %h, expected %h", what, addr, data, expected));
  endtask

  task automatic clear_err();
    wr(16'h010, 32'hFFFF_FFFF);
  endtask

  // REGISTER TABLE, TYPED FROM THE SPECIFICATION
  reg_entry_t table_regs[$];

  function automatic void build_table();
    table_regs.push_back('{"ID", 16'h000, RO, 32'h424E_5101, 32'h0});
    table_regs.push_back('{"CTRL", 16'h004, RW, 32'h0, 32'h0000_000B});
    table_regs.push_back('{"COMMIT", 16'h008, WO, 32'h0, 32'h0});
    table_regs.push_back('{"STATUS", 16'h00C, RO, 32'h0, 32'h0});
    table_regs.push_back('{"ERR", 16'h010, W1C, 32'h0, 32'h0});
    table_regs.push_back('{"IRQ_EN", 16'h014, RW, 32'h0, 32'h0000_03FF});
    table_regs.push_back('{"LATENCY", 16'h018, RO, 32'd128, 32'h0});
    table_regs.push_back('{"VERSION", 16'h01C, RO, 32'h0000_0100, 32'h0});
    table_regs.push_back('{"MODE", 16'h020, RW, 32'h0, 32'h0000_0033});
    table_regs.push_back('{"AGC", 16'h024, RW, 32'd256 << 16 | 32'd8 << 4 | 32'd1, 32'hFFFF_00F1});
    table_regs.push_back('{"AGC_TARGET", 16'h028, RW, 32'd32768, 32'h0000_FFFF});
    table_regs.push_back('{"EQ", 16'h02C, RW, 32'd20 << 24 | 32'd20 << 16 | 32'd15, 32'h1F1F_F71F});
    table_regs.push_back('{"CMA_R", 16'h030, RW, 32'd32768, 32'h00FF_FFFF});
    table_regs.push_back('{"DD", 16'h034, RW, 32'h0, 32'hFFFF_00F1});
    table_regs.push_back('{"SING", 16'h038, RW, 32'd14 << 4, 32'h0000_00F1});
    table_regs.push_back('{"CPR", 16'h03C, RW,
                         32'd31 << 25 | 32'd16 << 20 | 32'd7 << 8 | 32'd3 << 4 | 32'd1,
                         32'h3FF7_1F73});
    table_regs.push_back('{"SLIP", 16'h040, RW, 32'h1C00, 32'h0000_FFFF});
    table_regs.push_back('{"NCO_F0", 16'h044, RW, 32'h0, 32'h00FF_FFFF});
    table_regs.push_back('{"OUTP", 16'h048, RW, 32'd2, 32'h0000_0303});
    for (int b = 0; b < 2; b++) begin
      table_regs.push_back('{$sformatf("SHAPE0[%0d]", b), 16'h080 + 16'h10 * b, RW, 32'h0,
                           32'h3F3F_3F3F});
      table_regs.push_back('{$sformatf("SHAPE1[%0d]", b), 16'h084 + 16'h10 * b, RW, 32'h0,
                           32'h0F7F_FFFF});
    end
    for (int c = 0; c < 8 + BNQ_SP_N; c++) begin
      table_regs.push_back('{$sformatf("CNT[%0d]", c), 16'h100 + 16'(4 * c), RO, 32'h0, 32'h0});
    end
    for (int f = 0; f < 4; f++) begin
      for (int k = 0; k < 15; k++) begin
        table_regs.push_back('{$sformatf("TAP[%0d][%0d]", f, k), 16'h400 + 16'(4 * (16 * f + k)),
                             RW, ((f == 0 || f == 3) && k == 7) ? 32'd1024 : 32'd0, 32'h0FFF_0FFF});
        table_regs.push_back('{$sformatf("TAP_SNAP[%0d][%0d]", f, k),
                             16'h600 + 16'(4 * (16 * f + k)), RO, 32'd0, 32'h0});
      end
    end
    table_regs.push_back('{"MON_CTRL", 16'h180, RW, 32'h0, 32'h0000_0007});
    table_regs.push_back('{"MON_STATUS", 16'h184, RO, 32'h0, 32'h0});
    table_regs.push_back('{"MON_X", 16'h188, RO, 32'h0, 32'h0});
    table_regs.push_back('{"MON_Y", 16'h18C, RO, 32'h0, 32'h0});
    table_regs.push_back('{"SNAP_U", 16'h190, RO, 32'h0, 32'h0});
    table_regs.push_back('{"SNAP_THETA", 16'h194, RO, 32'h0, 32'h0});
    table_regs.push_back('{"SNAP_FREQ", 16'h198, RO, 32'h0, 32'h0});
  endfunction

  // TEST: RESET VALUES AND ACCESS TYPES
  task automatic test_register_table();
    logic [31:0] data;
    foreach (table_regs[i]) begin
      rd_check(table_regs[i].addr, table_regs[i].access == WO ? 32'h0 : table_regs[i].reset, {
               table_regs[i].name, " reset value"});
    end
    foreach (table_regs[i]) begin
      if (table_regs[i].access == RW) begin
        if (table_regs[i].addr == 16'h004) continue;  // CTRL is exercised on its own
        wr(table_regs[i].addr, 32'hFFFF_FFFF);
        rd_check(table_regs[i].addr, table_regs[i].mask, {table_regs[i].name, " ones"});
        wr(table_regs[i].addr, 32'h0);
        rd_check(table_regs[i].addr, 32'h0, {table_regs[i].name, " zeros"});
        wr(table_regs[i].addr, table_regs[i].reset);
        rd_check(table_regs[i].addr, table_regs[i].reset, {table_regs[i].name, " restored"});
      end else if (table_regs[i].access == RO) begin
        wr(table_regs[i].addr, 32'hFFFF_FFFF);
        rd_check(table_regs[i].addr, table_regs[i].reset, {table_regs[i].name, " read only"});
      end
    end

    // CTRL fields
    wr(16'h004, 32'h0000_0009);
    rd_check(16'h004, 32'h0000_0009, "CTRL ENABLE and SNAP");
    check(csr_enable === 1'b1, "CTRL output follows the register");
    wr(16'h004, 32'h0000_0004);
    rd_check(16'h004, 32'h0, "CTRL CNT_CLEAR reads 0");
    check(csr_enable === 1'b0, "CTRL output cleared");
    rd_check(16'h010, 32'h0, "no error after legal accesses");
  endtask

  // TEST: UNMAPPED ADDRESSES
  task automatic test_unmapped();
    logic [15:0] holes[] = '{
        16'h04C,
        16'h050,
        16'h07C,
        16'h088,
        16'h08C,
        16'h098,
        16'h0A0,
        16'h0FC,
        16'h148,
        16'h17C,
        16'h19C,
        16'h1A0,
        16'h1FC,
        16'h43C,
        16'h47C,
        16'h4FC,
        16'h500,
        16'h5FC,
        16'h63C,
        16'h67C,
        16'h6BC,
        16'h6FC,
        16'h700,
        16'h0800,
        16'h0FFC,
        16'h2000,
        16'hFFFC
    };
    logic [31:0] data;
    foreach (holes[i]) begin
      clear_err();
      rd(holes[i], data, 1'b1);
      check(data === 32'h0, $sformatf("unmapped read %h returns %h", holes[i], data));
      rd_check(16'h010, 32'h200, $sformatf("ERR.APB after unmapped read %h", holes[i]));
      clear_err();
      wr(holes[i], 32'hFFFF_FFFF, 1'b1);
      rd_check(16'h010, 32'h200, $sformatf("ERR.APB after unmapped write %h", holes[i]));
    end
    // Byte-address bits 1:0 are ignored.
    rd_check(16'h003, 32'h424E_5101, "ID with low address bits set");
    clear_err();
    rd_check(16'h010, 32'h0, "ERR cleared");
  endtask

  // TEST: STICKY ERRORS, W1C AND INTERRUPT
  task automatic pulse(ref logic sig);
    @(negedge clk) sig = 1'b1;
    @(negedge clk) sig = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic test_errors();
    logic [31:0] data;
    clear_err();
    wr(16'h014, 32'h0);
    pulse(tb_overrun);
    rd_check(16'h010, 32'h001, "ERR.OVERRUN");
    check(irq === 1'b0, "irq off while IRQ_EN is 0");
    wr(16'h014, 32'h001);
    #0.2ns check(irq === 1'b1, "irq from OVERRUN");
    wr(16'h010, 32'h001);
    #0.2ns check(irq === 1'b0, "irq falls after W1C");
    rd_check(16'h010, 32'h000, "ERR.OVERRUN cleared");
    pulse(out_late);
    pulse(adapt_sing);
    pulse(in_short);
    rd_check(16'h010, 32'h182, "LATE, SING and SHORT");
    wr(16'h010, 32'h080);
    rd_check(16'h010, 32'h102, "W1C clears only the written bit");
    clear_err();

    // Saturation and slip events come through the monitor.
    @(negedge clk) sat[9] = 6'd3;
    @(negedge clk) sat[9] = 6'd0;
    @(negedge clk) {cpr_valid, cpr_tag, cpr_slip} = {1'b1, {BNQ_TAG_W{1'b0}}, 2'b10};
    @(negedge clk) {cpr_valid, cpr_tag, cpr_slip} = {1'b0, {BNQ_TAG_W{1'b0}}, 2'b00};
    repeat (3) @(negedge clk);
    rd_check(16'h010, 32'h060, "SAT and SLIP from the monitor");
    clear_err();

    // An event in the W1C cycle keeps the bit.
    pulse(tb_overrun);
    hook_addr = 16'h010;
    hook_overrun = 1'b1;
    wr(16'h010, 32'h001);
    hook_overrun = 1'b0;
    rd_check(16'h010, 32'h001, "OVERRUN in the W1C cycle stays set");
    hook_sat = 1'b1;
    wr(16'h010, 32'h001);
    hook_sat = 1'b0;
    repeat (2) @(negedge clk);
    rd_check(16'h010, 32'h020, "OVERRUN cleared, SAT one cycle behind the clear");
    clear_err();
    wr(16'h014, 32'h3FF);
    for (int b = 0; b < 10; b++) begin
      wr(16'h014, 32'h1 << b);
      #0.2ns check(irq === 1'b0, $sformatf("irq off with ERR clear, enable %0d", b));
    end
    wr(16'h014, 32'h0);
    rd(16'h04C, data, 1'b1);
    wr(16'h014, 32'h200);
    #0.2ns check(irq === 1'b1, "irq from ERR.APB");
    wr(16'h014, 32'h1FF);
    #0.2ns check(irq === 1'b0, "irq masked");
    wr(16'h014, 32'h0);
    clear_err();
  endtask

  // SETTINGS SET EXPECTED FROM THE SHADOW WORDS
  function automatic logic [BNQ_CFG_W-1:0] expected_set(logic [31:0] w[11], logic restart);
    logic [BNQ_CFG_W-1:0] s;
    s = '0;
    s[BNQ_CFG_RATE+:2] = w[0][1:0];
    s[BNQ_CFG_FMT+:2] = w[0][5:4];
    s[BNQ_CFG_AGC_EN] = w[1][0];
    s[BNQ_CFG_AGC_SHIFT+:4] = w[1][7:4];
    s[BNQ_CFG_AGC_INIT+:16] = w[1][31:16];
    s[BNQ_CFG_AGC_TARGET+:16] = w[2][15:0];
    s[BNQ_CFG_NTAPS+:4] = w[3][3:0];
    s[BNQ_CFG_ADAPT_EN] = w[3][4];
    s[BNQ_CFG_ADAPT_BLK+:3] = w[3][10:8];
    s[BNQ_CFG_CMA_BLOCKS+:4] = w[3][15:12];
    s[BNQ_CFG_MU_CMA+:5] = w[3][20:16];
    s[BNQ_CFG_MU_DD+:5] = w[3][28:24];
    s[BNQ_CFG_CMA_R+:24] = w[4][23:0];
    s[BNQ_CFG_DD_EN] = w[5][0];
    s[BNQ_CFG_DD_HOLD+:4] = w[5][7:4];
    s[BNQ_CFG_DD_THR+:16] = w[5][31:16];
    s[BNQ_CFG_SING_EN] = w[6][0];
    s[BNQ_CFG_SING_THR+:4] = w[6][7:4];
    s[BNQ_CFG_BPS_P+:2] = w[7][1:0];
    s[BNQ_CFG_BPS_N+:3] = w[7][6:4];
    s[BNQ_CFG_DEC_SHIFT+:4] = w[7][11:8];
    s[BNQ_CFG_FD_EN] = w[7][12];
    s[BNQ_CFG_FD_BLK+:3] = w[7][18:16];
    s[BNQ_CFG_FD_KI+:5] = w[7][24:20];
    s[BNQ_CFG_FD_KP+:5] = w[7][29:25];
    s[BNQ_CFG_SLIP_THR+:16] = w[8][15:0];
    s[BNQ_CFG_NCO_F0+:24] = w[9][23:0];
    s[BNQ_CFG_OUT_SHIFT+:2] = w[10][1:0];
    s[BNQ_CFG_MLP_EN] = w[10][8];
    s[BNQ_CFG_MLP_BANK] = w[10][9];
    s[BNQ_CFG_RESTART] = restart;
    return s;
  endfunction

  // Legal defaults of the shadow words MODE to OUTP, addresses 0x20 + 4i
  logic [31:0] shadow[11];

  task automatic write_shadow();
    for (int i = 0; i < 11; i++) wr(16'h020 + 16'(4 * i), shadow[i]);
  endtask

  task automatic default_shadow();
    shadow = '{
        32'h0000_0000,
        32'h0100_0081,
        32'h0000_8000,
        32'h1414_000F,
        32'h0000_8000,
        32'h0000_0000,
        32'h0000_00E0,
        32'h3F00_0731,
        32'h0000_1C00,
        32'h0000_0000,
        32'h0000_0002
    };
  endtask

  // Commit and report which error bits it raised.
  task automatic commit(input logic restart, output logic [2:0] refused);
    logic [31:0] data;
    clear_err();
    wr(16'h008, {30'd0, restart, 1'b1});
    rd(16'h010, data);
    refused = data[4:2];
    clear_err();
  endtask

  // Land a pending commit and finish its epoch change.
  task automatic land_and_finish();
    logic [31:0] data;
    check(csr_land_ok === 1'b1, "land_ok with a pending commit");
    pulse(in_land);
    rd(16'h00C, data);
    check(data[1:0] == 2'b01, $sformatf("after landing STATUS %h: in flight, not pending", data));
    check(csr_land_ok === 1'b0, "no landing while in flight");
    pulse(out_epoch_done);
    rd(16'h00C, data);
    check(data[1:0] == 2'b00, $sformatf("after epoch done STATUS %h", data));
  endtask

  task automatic expect_commit(input string what, input logic [2:0] expected_err);
    logic [2:0] refused;
    logic [BNQ_CFG_W-1:0] before0;
    logic [BNQ_CFG_W-1:0] before1;
    logic epoch;
    logic restart;
    restart = 1'($urandom_range(1));
    before0 = csr_cfg0;
    before1 = csr_cfg1;
    epoch   = csr_epoch;
    commit(restart, refused);
    check(refused == expected_err, $sformatf(
          "%s: error bits %b, expected %b", what, refused, expected_err));
    if (expected_err == 3'b000) begin
      logic [BNQ_CFG_W-1:0] want;
      want = expected_set(shadow, restart);
      check((epoch ? csr_cfg0 : csr_cfg1) === want, $sformatf("%s: set %0d not copied", what, !epoch
            ));
      check((epoch ? csr_cfg1 : csr_cfg0) === (epoch ? before1 : before0), $sformatf(
            "%s: current set changed", what));
      check(u_csr.u_epoch.csr_pending_q === 1'b1, $sformatf("%s: not pending", what));
      land_and_finish();
      check(csr_epoch === !epoch, $sformatf("%s: epoch did not flip", what));
    end else begin
      check(csr_cfg0 === before0 && csr_cfg1 === before1, $sformatf("%s: a set changed", what));
      check(u_csr.u_epoch.csr_pending_q === 1'b0, $sformatf("%s: refused commit pending", what));
    end
  endtask

  // TEST: FIELD RANGES
  task automatic range_case(input string what, input int index, input logic [31:0] value,
                            input logic legal);
    logic [31:0] keep;
    keep = shadow[index];
    shadow[index] = value;
    write_shadow();
    expect_commit(what, legal ? 3'b000 : 3'b001);
    shadow[index] = keep;
    wr(16'h020 + 16'(4 * index), keep);
  endtask

  task automatic test_ranges();
    default_shadow();
    write_shadow();
    expect_commit("defaults", 3'b000);
    range_case("RATE 2", 0, 32'h02, 1);
    range_case("RATE 3", 0, 32'h03, 0);
    range_case("FMT 2", 0, 32'h20, 1);
    range_case("FMT 3", 0, 32'h30, 0);
    range_case("NTAPS 3", 3, 32'h1414_0003, 1);
    range_case("NTAPS 1", 3, 32'h1414_0001, 0);
    range_case("NTAPS 14", 3, 32'h1414_000E, 0);
    range_case("NTAPS 0", 3, 32'h1414_0000, 0);
    range_case("ADAPT_BLK 3", 3, 32'h1414_030F, 1);
    range_case("ADAPT_BLK 4", 3, 32'h1414_040F, 0);
    range_case("ADAPT_BLK 7", 3, 32'h1414_070F, 0);
    range_case("CMA_BLOCKS 10", 3, 32'h1414_A20F, 1);
    shadow[3] = 32'h1414_010F;
    range_case("DD.EN with ADAPT_BLK 1", 5, 32'h0001_0011, 0);
    shadow[3] = 32'h1414_020F;
    range_case("DD.EN with ADAPT_BLK 2", 5, 32'h0001_0011, 1);
    default_shadow();
    range_case("BPS_P 2", 7, 32'h3F00_0722, 1);
    range_case("BPS_P 3", 7, 32'h3F00_0723, 0);
    range_case("DEC 4", 7, 32'h3F00_0421, 0);
    range_case("DEC 5", 7, 32'h3F00_0521, 1);
    range_case("DEC 9 QPSK", 7, 32'h3F00_0921, 1);
    range_case("DEC 10 QPSK", 7, 32'h3F00_0A21, 0);
    shadow[0] = 32'h10;
    range_case("DEC 8 16QAM", 7, 32'h3F00_0821, 1);
    range_case("DEC 9 16QAM", 7, 32'h3F00_0921, 0);
    range_case("16QAM FD_BLK 1", 7, 32'h3F01_1721, 0);
    range_case("16QAM FD_BLK 2", 7, 32'h3F02_1721, 1);
    range_case("16QAM FD_BLK 1 with FD off", 7, 32'h3F01_0721, 1);
    shadow[0] = 32'h20;
    range_case("DEC 7 64QAM", 7, 32'h3F00_0721, 1);
    range_case("DEC 8 64QAM", 7, 32'h3F00_0821, 0);
    range_case("64QAM FD_BLK 0", 7, 32'h3F00_1721, 0);
    shadow[0] = 32'h00;
    range_case("QPSK FD_BLK 0", 7, 32'h3F00_1721, 1);
    default_shadow();
    write_shadow();
  endtask

  // NETWORK COST, WRITTEN FROM THE TILE RULE OF THE SPECIFICATION
  function automatic int tiles(int fan_in, int width);
    return ((fan_in + 3) / 4) * ((width + 3) / 4);
  endfunction

  function automatic int shape_cost(int win, int layers, int h[3]);
    int cost;
    int fan_in;
    cost   = 0;
    fan_in = 4 * win;
    for (int l = 0; l < layers; l++) begin
      cost += 16 * tiles(fan_in, h[l]);
      fan_in = h[l];
    end
    cost += 16 * tiles(fan_in, 4);
    return cost;
  endfunction

  function automatic logic [31:0] shape0_word(int win, int layers, int h[3]);
    return 32'(win) | 32'(layers) << 4 | 32'(h[0]) << 8 | 32'(h[1]) << 16 | 32'(h[2]) << 24;
  endfunction

  int budget[3] = '{384, 768, 1536};

  task automatic shape_case(input string what, input int rate, input int bank, input int win,
                            input int layers, input int h[3], input logic [2:0] expected);
    logic [31:0] word;
    word = shape0_word(win, layers, h);
    wr(16'h080 + 16'(16 * bank), word);
    wr(16'h084 + 16'(16 * bank), 32'($urandom) & 32'h0F7F_FFFF);
    shadow[0]  = 32'(rate);
    shadow[10] = 32'h100 | 32'(bank) << 9;
    write_shadow();
    expect_commit(what, expected);
    // Leave the network off so that the bank unlocks again.
    shadow[10] = 32'h2;
    write_shadow();
    expect_commit({what, ", network off again"}, 3'b000);
  endtask

  task automatic test_budget();
    int h[3];
    default_shadow();
    // Hand-worked cases: tiles per layer are ceil(F/4) ceil(H/4).
    h = '{24, 0, 0};
    shape_case("mode 4 W3 H24, 24 tiles at budget", 0, 0, 3, 1, h, 3'b000);
    h = '{21, 0, 0};
    shape_case("mode 4 W3 H21, odd width padded to budget", 0, 1, 3, 1, h, 3'b000);
    h = '{25, 0, 0};
    shape_case("mode 4 W3 H25, weight count one over", 0, 0, 3, 1, h, 3'b010);
    h = '{12, 16, 0};
    shape_case("mode 4 W3 H12 H16, one tile over", 0, 1, 3, 2, h, 3'b010);
    h = '{12, 15, 0};
    shape_case("mode 4 W3 H12 H15, 384 weights but 25 tiles", 0, 0, 3, 2, h, 3'b010);
    h = '{32, 0, 0};
    shape_case("mode 2 W5 H32, 48 tiles at budget", 1, 1, 5, 1, h, 3'b000);
    h = '{24, 0, 0};
    shape_case("mode 2 W7 H24, 48 tiles at budget", 1, 0, 7, 1, h, 3'b000);
    h = '{20, 0, 0};
    shape_case("mode 2 W9 H20, 50 tiles", 1, 0, 9, 1, h, 3'b010);
    h = '{24, 24, 0};
    shape_case("mode 1 W9 H24 H24, 96 tiles at budget", 2, 1, 9, 2, h, 3'b000);
    h = '{32, 32, 32};
    shape_case("mode 1 W9 H32 H32 H32, 208 tiles", 2, 0, 9, 3, h, 3'b010);
    // Shape ranges apply only to the bank that becomes active.
    h = '{4, 4, 4};
    shape_case("W4 illegal", 2, 0, 4, 1, h, 3'b001);
    shape_case("NL0 illegal", 2, 1, 3, 0, h, 3'b001);
    h = '{3, 4, 4};
    shape_case("H1 3 illegal", 2, 0, 3, 1, h, 3'b001);
    h = '{33, 4, 4};
    shape_case("H1 33 illegal", 2, 1, 3, 1, h, 3'b001);
    h = '{4, 2, 40};
    shape_case("H2 2 illegal with NL2", 2, 0, 3, 2, h, 3'b001);
    shape_case("H2 and H3 unused with NL1", 2, 0, 3, 1, h, 3'b000);
    // An over-budget shape in a bank that stays off does not matter.
    h = '{32, 32, 32};
    wr(16'h080, shape0_word(9, 3, h));
    shadow[0]  = 32'h0;
    shadow[10] = 32'h2;
    write_shadow();
    expect_commit("network off, bank 0 over budget", 3'b000);
    shadow[10] = 32'h200;
    write_shadow();
    expect_commit("network off, bank 1 named", 3'b000);
    // Range and budget failures together
    shadow[0] = 32'h3;
    shadow[10] = 32'h100;
    h = '{32, 32, 32};
    wr(16'h080, shape0_word(9, 3, h));
    write_shadow();
    expect_commit("RATE 3 with a network: range only", 3'b001);
    shadow[0] = 32'h0;
    shadow[3] = 32'h1414_000E;
    write_shadow();
    expect_commit("NTAPS 14 and over budget", 3'b011);

    // Random legal shapes in every mode against the cost rule
    default_shadow();
    for (int n = 0; n < RandomShapes; n++) begin
      int rate = $urandom_range(2);
      int bank = $urandom_range(1);
      int win = 3 + 2 * $urandom_range(3);
      int layers = $urandom_range(1, 3);
      int cost;
      for (int l = 0; l < 3; l++) h[l] = $urandom_range(4, 32);
      cost = shape_cost(win, layers, h);
      shape_case($sformatf(
                 "random mode %0d W%0d NL%0d H %0d %0d %0d cost %0d",
                 rate,
                 win,
                 layers,
                 h[0],
                 h[1],
                 h[2],
                 cost
                 ), rate, bank, win, layers, h, cost > budget[rate] ? 3'b010 : 3'b000);
    end
    default_shadow();
    write_shadow();
  endtask

  // TEST: BUSY, TAP LOCK AND COMMIT REFUSAL
  task automatic test_busy_and_taps();
    logic [2:0] refused;
    logic [31:0] data;
    logic [BNQ_CFG_W-1:0] before0;
    logic [BNQ_CFG_W-1:0] before1;
    logic [BNQ_TAPS_W-1:0] taps_before0;
    logic [BNQ_TAPS_W-1:0] taps_before1;
    logic [BNQ_TAPS_W-1:0] taps_want;
    logic [BNQ_TAPS_W-1:0] taps_got;
    logic epoch;
    default_shadow();
    write_shadow();
    // Tap layout on the settings sets
    taps_before0 = csr_taps0;
    taps_before1 = csr_taps1;
    for (int f = 0; f < 4; f++) begin
      for (int k = 0; k < 15; k++) begin
        logic [11:0] tap_i = 12'($urandom);
        logic [11:0] tap_q = 12'($urandom);
        if (f == 0 && k == 14) {tap_q, tap_i} = {12'h123, 12'h456};
        wr(16'h400 + 16'(4 * (16 * f + k)), {4'hF, tap_q, 4'hF, tap_i});
        taps_want[((15*f+k)*2)*12+:24] = {tap_q, tap_i};
        rd_check(16'h400 + 16'(4 * (16 * f + k)), {4'h0, tap_q, 4'h0, tap_i}, "tap readback");
      end
    end
    check(csr_taps0 === taps_before0 && csr_taps1 === taps_before1,
          "a shadow tap write changed a set");
    epoch = csr_epoch;
    commit(1'b0, refused);
    check(refused == 3'b000, "commit for the busy test");
    taps_got = epoch ? csr_taps0 : csr_taps1;
    for (int f = 0; f < 4; f++) begin
      for (int k = 0; k < 15; k++) begin
        check(taps_got[((15*f+k)*2)*12+:24] === taps_want[((15*f+k)*2)*12+:24], $sformatf(
              "tap filter %0d tap %0d of the accepted set", f, k));
      end
    end
    check((epoch ? csr_taps1 : csr_taps0) === (epoch ? taps_before1 : taps_before0),
          "acceptance changed the taps of the current set");
    taps_before0 = csr_taps0;
    taps_before1 = csr_taps1;
    rd(16'h00C, data);
    check(data[1:0] == 2'b11, $sformatf("BUSY and PENDING after acceptance, STATUS %h", data));
    clear_err();
    wr(16'h438, 32'h0BAD_0BAD, 1'b1);
    rd_check(16'h438, 32'h0123_0456, "tap unchanged while pending");
    rd_check(16'h010, 32'h200, "ERR.APB from a locked tap write");
    clear_err();
    before0 = csr_cfg0;
    before1 = csr_cfg1;
    wr(16'h020, 32'h1);  // shadow writes go to the next commit
    commit(1'b0, refused);
    check(refused == 3'b100, $sformatf("commit while pending: bits %b", refused));
    check(csr_cfg0 === before0 && csr_cfg1 === before1, "refused busy commit changed a set");

    // A frame start in the acceptance cycle is ignored by the CSR.
    pulse(in_land);
    rd(16'h00C, data);
    check(data[1:0] == 2'b01, "in flight after landing");
    wr(16'h438, 32'h0BAD_0BAD, 1'b1);
    commit(1'b0, refused);
    check(refused == 3'b100, "commit while in flight");
    pulse(out_epoch_done);
    wr(16'h438, 32'h0777_0777);
    rd_check(16'h438, 32'h0777_0777, "tap writable after BUSY falls");
    check(csr_cfg0 === before0 && csr_cfg1 === before1, "sets stable through the epoch change");
    check(csr_taps0 === taps_before0 && csr_taps1 === taps_before1,
          "tap sets changed by the epoch change or a later tap write");
    wr(16'h020, 32'h0);
    // No landing is offered in the acceptance cycle itself.
    fork
      begin
        wait (psel && penable && pready && paddr == 16'h008);
        #0.1ns check(csr_land_ok === 1'b0, "land_ok in the acceptance cycle");
        @(posedge clk);
        #0.1ns check(csr_land_ok === 1'b1, "land_ok after acceptance");
      end
      begin
        commit(1'b0, refused);
      end
    join
    land_and_finish();
  endtask

  // TEST: BANK LOCKS AND FORWARDING
  task automatic bank_access(input int bank, input logic write, input logic err_expected,
                             input string what);
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] old_word;
    int writes;
    int word = $urandom_range(63);
    int lane = $urandom_range(7);
    addr = 16'h1000 + 16'(16'h800 * bank + 32 * word + 4 * lane);
    old_word = bank_mem[{bank[0], 6'(word), 3'(lane)}];
    writes = bank_writes;
    if (write) begin
      data = $urandom;
      wr(addr, data, err_expected);
      if (err_expected) begin
        check(bank_writes == writes && bank_mem[{bank[0], 6'(word), 3'(lane)}] === old_word, {
              what, ": locked bank written"});
      end else begin
        check(bank_mem[{bank[0], 6'(word), 3'(lane)}] === data, {what, ": bank word not written"});
        rd_check(addr, data, {what, ": bank read back"});
      end
    end else begin
      rd_check(addr, old_word, {what, ": bank read"});
    end
  endtask

  task automatic test_banks();
    logic [2:0] refused;
    logic [31:0] shape_word;
    int h[3];
    default_shadow();
    write_shadow();
    mlp_loaded = 1'b0;
    for (int n = 0; n < 8; n++) begin
      bank_access(0, 1, 0, "idle bank 0");
      bank_access(1, 1, 0, "idle bank 1");
    end
    clear_err();
    // A loaded bank whose network the current set disables is writable.
    mlp_loaded = 1'b1;
    mlp_bank   = 1'b0;
    bank_access(0, 1, 0, "loaded but disabled bank 0");
    bank_access(0, 0, 0, "loaded bank 0 read");
    mlp_loaded = 1'b0;
    clear_err();

    // Pending commit naming bank 1
    h = '{8, 0, 0};
    wr(16'h090, shape0_word(3, 1, h));
    shadow[10] = 32'h300;
    write_shadow();
    commit(1'b1, refused);
    check(refused == 3'b000, "commit naming bank 1");
    bank_access(1, 1, 1, "pending bank 1");
    wr(16'h090, 32'h0, 1'b1);
    wr(16'h094, 32'h0, 1'b1);
    bank_access(1, 0, 0, "pending bank 1 read");
    bank_access(0, 1, 0, "bank 0 while bank 1 is pending");
    pulse(in_land);
    bank_access(1, 1, 1, "bank 1 named by the current set");
    pulse(out_epoch_done);
    bank_access(1, 1, 1, "bank 1 current after the change");
    wr(16'h090, 32'h0, 1'b1);
    clear_err();
    // Turning the network off unlocks the bank once the array has dropped it.
    shadow[10] = 32'h2;
    write_shadow();
    commit(1'b0, refused);
    check(refused == 3'b000, "commit turning the network off");
    bank_access(1, 1, 1, "bank 1 still named by the current set");
    rd_check(16'h010, 32'h200, "ERR.APB from locked bank writes");
    clear_err();
    land_and_finish();
    bank_access(1, 1, 0, "bank 1 after the network is off");
    wr(16'h090, 32'h0);
    rd_check(16'h090, 32'h0, "SHAPE0 of bank 1 writable again");
    rd_check(16'h010, 32'h0, "no stray errors in the bank test");
  endtask

  // TEST: RESET TAPS
  // Both sets hold the reset taps after rst_n: unity on the center tap I of XX and YY.
  task automatic test_reset_taps();
    logic [BNQ_TAPS_W-1:0] taps_want;
    taps_want = '0;
    taps_want[((15*0+7)*2)*12+:12] = 12'd1024;
    taps_want[((15*3+7)*2)*12+:12] = 12'd1024;
    check(csr_taps0 === taps_want, "tap set 0 after rst_n");
    check(csr_taps1 === taps_want, "tap set 1 after rst_n");
  endtask

  // TEST: DATAPATH RESET
  // The engine's first data slot after a reset reports done when the network does not
  // reload. That report ends no change, and the register block must ignore it.
  task automatic first_slot_done();
    logic [31:0] data;
    rd(16'h00C, data);
    pulse(out_epoch_done);
    rd_check(16'h00C, data, "STATUS unchanged by the first slot's done");
  endtask

  task automatic test_dp_reset();
    logic [2:0] refused;
    logic [31:0] data;
    logic [BNQ_TAPS_W-1:0] taps_before0;
    logic [BNQ_TAPS_W-1:0] taps_before1;
    logic [BNQ_TAPS_W-1:0] taps_got;
    logic epoch;
    default_shadow();
    write_shadow();
    // The reset takes effect in the cycle after the completing write.
    fork
      wr(16'h004, 32'h2);
      begin
        wait (psel && penable && pready && paddr == 16'h004);
        #0.1ns check(csr_dp_rst_n === 1'b1, "datapath reset not yet in the write cycle");
        @(posedge clk);
        #0.1ns check(csr_dp_rst_n === 1'b0, "datapath reset in the cycle after the write");
      end
    join
    rd(16'h00C, data);
    check(data[6] === 1'b1, "STATUS.DP_RESET");
    fork
      wr(16'h004, 32'h0);
      begin
        wait (psel && penable && pready && paddr == 16'h004);
        #0.1ns check(csr_dp_rst_n === 1'b0, "datapath reset held in the clearing write cycle");
        @(posedge clk);
        #0.1ns check(csr_dp_rst_n === 1'b1, "datapath reset released after the clearing write");
      end
    join
    first_slot_done();

    // In flight without a network: BUSY is kept through the drain and falls with STATUS.DP_RESET.
    wait_status_low();
    commit(1'b0, refused);
    pulse(in_land);
    ctrl_at(tb_cycle + 2, 32'h2);
    rd(16'h00C, data);
    check(data[0] === 1'b1, "BUSY held during the datapath reset");
    ctrl_at(obs_set + 10, 32'h0);
    busy_at(obs_clear + 2, 1'b1, "BUSY kept after the clearing write without a network");
    busy_at(obs_set + 256, 1'b1, "BUSY kept near the end of the drain");
    busy_at(obs_set + 259, 1'b0, "BUSY falls with STATUS.DP_RESET without a network");
    first_slot_done();

    // With the network on, BUSY lasts until the reload window is out.
    shadow[10] = 32'h102;
    wr(16'h080, 32'h0000_0413);
    write_shadow();
    commit(1'b0, refused);
    check(refused == 3'b000, "commit enabling the network");
    land_and_finish();
    wr(16'h004, 32'h2);
    wr(16'h004, 32'h0);
    rd(16'h00C, data);
    check(data[1:0] === 2'b01, "BUSY after the datapath reset with the network on");
    check(csr_land_ok === 1'b0, "no landing during the reload");
    wr(16'h400, 32'h0, 1'b1);
    wait_status_low();
    pulse(out_epoch_done);
    rd(16'h00C, data);
    check(data[1:0] === 2'b00, "BUSY falls with the reload window");

    // A pending commit stays pending through the reset, and its taps stay in its set.
    shadow[10] = 32'h2;
    write_shadow();
    wr(16'h45C, 32'h0ABC_0321);
    epoch = csr_epoch;
    commit(1'b0, refused);
    taps_before0 = csr_taps0;
    taps_before1 = csr_taps1;
    taps_got = epoch ? csr_taps0 : csr_taps1;
    check(taps_got[((15*1+7)*2)*12+:24] === 24'hABC_321, "pending set holds the committed tap");
    wr(16'h004, 32'h2);
    wr(16'h004, 32'h0);
    rd(16'h00C, data);
    check(data[1:0] === 2'b11, "pending commit survives the datapath reset");
    check(csr_land_ok === 1'b0, "landing held until the reload window is out");
    check(csr_taps0 === taps_before0 && csr_taps1 === taps_before1,
          "datapath reset changed a tap set");
    wait_status_low();
    pulse(out_epoch_done);
    land_and_finish();
    clear_err();

    // Taps written without a commit reach no set through a datapath reset.
    wr(16'h45C, 32'h0555_0AAA);
    wr(16'h004, 32'h2);
    wr(16'h004, 32'h0);
    first_slot_done();
    check(csr_taps0 === taps_before0 && csr_taps1 === taps_before1,
          "uncommitted taps reached a set through the datapath reset");
  endtask

  // TEST: DATAPATH RESET STATUS
  // A task returns early in a cycle, so an access started there has its first access phase, and for a
  // write its completion, in the next cycle.
  task automatic to_cycle(input longint cycle);
    check(tb_cycle <= cycle, $sformatf(
          "schedule: cycle %0d already passed (now %0d)", cycle, tb_cycle));
    while (tb_cycle < cycle) begin
      @(posedge clk);
      #0.3ns;
    end
  endtask

  task automatic ctrl_at(input longint cycle, input logic [31:0] data);
    to_cycle(cycle - 1);
    wr(BNQ_REG_CTRL, data);
  endtask

  task automatic status_at(input longint cycle, input logic expected, input string what);
    logic [31:0] data;
    to_cycle(cycle - 1);
    rd(BNQ_REG_STATUS, data);
    check(obs_read_sample == cycle, $sformatf(
          "%s: read sampled in cycle %0d, not %0d", what, obs_read_sample, cycle));
    check(data[6] === expected, $sformatf(
          "%s: STATUS.DP_RESET %b in cycle %0d, expected %b", what, data[6], cycle, expected));
  endtask

  // STATUS read in the given cycle, with BUSY and DP_RESET both expected to read busy_expected and
  // PENDING 0.
  task automatic busy_at(input longint cycle, input logic busy_expected, input string what);
    logic [31:0] data;
    to_cycle(cycle - 1);
    rd(BNQ_REG_STATUS, data);
    check(obs_read_sample == cycle, $sformatf(
          "%s: read sampled in cycle %0d, not %0d", what, obs_read_sample, cycle));
    check(data[0] === busy_expected && data[1] === 1'b0 && data[6] === busy_expected, $sformatf(
          "%s: STATUS %h in cycle %0d", what, data, cycle));
  endtask

  task automatic wait_status_low();
    while (u_csr.csr_dp_status !== 1'b0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  // One set and one clear c - t cycles later, with a read sampled in the cycle before the fall when
  // that can follow the clearing write, and one sampled in the cycle of the fall.
  task automatic dp_status_case(input string what, input int clear_after, input logic enable);
    longint t;
    longint c;
    longint fall;
    logic [31:0] on;
    logic [31:0] off;
    on  = 32'(1 << BNQ_CTRL_DP_RESET) | 32'(enable);
    off = 32'(enable);
    wait_status_low();
    ctrl_at(tb_cycle + 2, on);
    t = obs_set;
    if (clear_after >= 5) status_at(t + 2, 1'b1, {what, ", during the drain"});
    ctrl_at(t + clear_after, off);
    c = obs_clear;
    check(c == t + clear_after, $sformatf(
          "%s: clearing write in cycle %0d, not %0d", what, c, t + clear_after));
    fall = (t + 259 > c + 2) ? t + 259 : c + 2;
    if (fall - 1 >= c + 2) status_at(fall - 1, 1'b1, {what, ", cycle before the fall"});
    else status_at(fall, 1'b0, {what, ", cycle of the fall"});
    to_cycle(fall + 2);
    check(obs_rise == t + 1, $sformatf("%s: rose in cycle t+%0d, expected t+1", what, obs_rise - t
          ));
    check(obs_fall == fall, $sformatf(
          "%s: fell in cycle t+%0d, expected t+%0d", what, obs_fall - t, fall - t));
    // The same case again, read in the cycle of the fall.
    wait_status_low();
    ctrl_at(tb_cycle + 2, on);
    t = obs_set;
    ctrl_at(t + clear_after, off);
    fall = (t + 259 > obs_clear + 2) ? t + 259 : obs_clear + 2;
    status_at(fall, 1'b0, {what, ", cycle of the fall"});
    check(obs_fall == fall, $sformatf(
          "%s: fell in cycle t+%0d, expected t+%0d", what, obs_fall - t, fall - t));
  endtask

  // A second set before the fall restarts the rule from its own cycle.
  task automatic dp_status_again(input string what, input int clear_after, input int set_again,
                                 input int clear_again);
    longint t;
    longint t2;
    longint fall;
    wait_status_low();
    ctrl_at(tb_cycle + 2, 32'h3);
    t = obs_set;
    ctrl_at(t + clear_after, 32'h1);
    ctrl_at(t + set_again, 32'h3);
    t2 = obs_set;
    check(t2 == t + set_again, $sformatf("%s: second set in cycle t+%0d", what, t2 - t));
    ctrl_at(t2 + clear_again, 32'h1);
    fall = (t2 + 259 > obs_clear + 2) ? t2 + 259 : obs_clear + 2;
    if (fall - 1 >= obs_clear + 2) status_at(fall - 1, 1'b1, {what, ", cycle before the fall"});
    else status_at(fall, 1'b0, {what, ", cycle of the fall"});
    to_cycle(fall + 2);
    check(obs_fall == fall, $sformatf(
          "%s: fell in cycle t2+%0d, expected t2+%0d", what, obs_fall - t2, fall - t2));
  endtask

  task automatic test_dp_status();
    logic [31:0] data;
    dp_status_case("clear at once", 2, 1'b0);
    dp_status_case("clear at once, enabled", 2, 1'b1);
    dp_status_case("clear at t+100", 100, 1'b1);
    dp_status_case("clear at t+256", 256, 1'b0);
    dp_status_case("clear at t+257", 257, 1'b1);
    dp_status_case("clear at t+258", 258, 1'b0);
    dp_status_case("clear at t+300", 300, 1'b1);

    // ENABLE changes during the drain do not move the fall.
    wait_status_low();
    ctrl_at(tb_cycle + 2, 32'h3);
    ctrl_at(obs_set + 20, 32'h2);
    ctrl_at(obs_set + 40, 32'h0);
    ctrl_at(obs_set + 60, 32'h1);
    status_at(obs_set + 258, 1'b1, "ENABLE toggled, cycle before the fall");
    to_cycle(obs_set + 262);
    check(obs_fall == obs_set + 259, $sformatf(
          "ENABLE toggled: fell in cycle t+%0d, expected t+259", obs_fall - obs_set));

    dp_status_again("set again during the drain", 10, 100, 10);
    dp_status_again("set again in the last drain cycle but one", 10, 255, 2);
    dp_status_again("set again in the last drain cycle", 10, 256, 2);
    dp_status_again("set again in the first reset cycle", 10, 257, 2);
    dp_status_again("set again in the second reset cycle", 10, 258, 300);

    // A set in the cycle of the fall: one cycle low, then up again.
    wait_status_low();
    ctrl_at(tb_cycle + 2, 32'h2);
    ctrl_at(obs_set + 300, 32'h0);
    ctrl_at(obs_clear + 2, 32'h2);
    check(obs_set == obs_clear + 2, "set in the cycle of the fall");
    ctrl_at(obs_set + 2, 32'h0);
    check(obs_fall == obs_set && obs_rise == obs_set + 1, $sformatf(
          "set in the cycle of the fall: fell at t+%0d, rose at t+%0d",
          obs_fall - obs_set,
          obs_rise - obs_set
          ));
    status_at(obs_set + 258, 1'b1, "set in the cycle of the fall, cycle before the next fall");
    to_cycle(obs_set + 262);
    check(obs_fall == obs_set + 259, "set in the cycle of the fall: next fall at t+259");
    rd(BNQ_REG_STATUS, data);
    check(data[6] === 1'b0, "STATUS.DP_RESET low at the end");
    first_slot_done();
    clear_err();
  endtask

  // TEST: COUNTERS
  task automatic test_counters();
    logic [31:0] want[18];
    wr(16'h004, 32'h4);
    repeat (2) @(negedge clk);
    for (int c = 0; c < 18; c++) want[c] = 0;
    for (int n = 0; n < 200; n++) begin
      @(negedge clk);
      tb_overrun = 1'($urandom);
      out_late = 1'($urandom);
      adapt_sing = 1'($urandom);
      in_short = 1'($urandom);
      in_beat = 1'($urandom);
      out_beat = 1'($urandom);
      cpr_valid = 1'($urandom);
      cpr_tag = BNQ_TAG_W'($urandom_range(1)) | BNQ_TAG_W'(1 << BNQ_TAG_EPOCH);
      cpr_slip = 2'($urandom);
      foreach (sat[i]) sat[i] = ($urandom_range(3) == 0) ? 6'($urandom) : 6'd0;
      want[0] += tb_overrun;
      want[1] += out_late;
      want[2] += cpr_valid && !cpr_tag[0] && cpr_slip[0];
      want[3] += cpr_valid && !cpr_tag[0] && cpr_slip[1];
      want[4] += adapt_sing;
      want[5] += in_short;
      want[6] += in_beat;
      want[7] += out_beat;
      want[8] += sat[0];
      want[9] += sat[1];
      want[10] += sat[2];
      want[11] += sat[3];
      want[12] += sat[4];
      want[13] += sat[5] + sat[6] + sat[7];
      want[14] += sat[8];
      want[15] += sat[9];
      want[16] += sat[10];
      want[17] += sat[11];
    end
    @(negedge clk);
    {tb_overrun, out_late, adapt_sing, in_short, in_beat, out_beat, cpr_valid} = '0;
    foreach (sat[i]) sat[i] = 6'd0;
    for (int c = 0; c < 18; c++)
      rd_check(16'h100 + 16'(4 * c), want[c], $sformatf("counter %0d", c));
    clear_err();

    // Saturation: counters are preset just below the top.
    force u_mon.g_counter[0].count_q = 32'hFFFF_FFF0;
    @(negedge clk);
    release u_mon.g_counter[0].count_q;
    repeat (40) begin
      @(negedge clk) tb_overrun = 1'b1;
    end
    @(negedge clk) tb_overrun = 1'b0;
    rd_check(16'h100, 32'hFFFF_FFFF, "CNT_OVERRUN saturates");
    force u_mon.g_counter[13].count_q = 32'hFFFF_FF00;
    @(negedge clk);
    release u_mon.g_counter[13].count_q;
    repeat (3) begin
      @(negedge clk) {sat[5], sat[6], sat[7]} = {6'd63, 6'd63, 6'd63};
    end
    @(negedge clk) {sat[5], sat[6], sat[7]} = '0;
    rd_check(16'h134, 32'hFFFF_FFFF, "CNT_SAT[LOOP] saturates on a multi-count step");
    rd_check(16'h000, 32'h424E_5101, "ID between the presets");
    force u_mon.g_counter[13].count_q = 32'hFFFF_FF00;
    @(negedge clk);
    release u_mon.g_counter[13].count_q;
    @(negedge clk) {sat[5], sat[6], sat[7]} = {6'd63, 6'd63, 6'd63};
    @(negedge clk) {sat[5], sat[6], sat[7]} = '0;
    rd_check(16'h134, 32'hFFFF_FF00 + 189, "CNT_SAT[LOOP] sums the three loop counts");

    // An increment in the cycle of the CNT_CLEAR write is dropped, and one in the next cycle counts.
    fork
      wr(16'h004, 32'h4);
      begin
        wait (psel === 1'b1 && penable === 1'b1 && pready === 1'b1);
        tb_overrun = 1'b1;
        sat[11] = 6'd5;
        wait (csr_cnt_clear === 1'b1);
        #0.1ns sat[11] = 6'd3;
        @(posedge clk);
        #0.1ns tb_overrun = 1'b0;
        sat[11] = 6'd0;
      end
    join
    repeat (2) @(negedge clk);
    for (int c = 0; c < 18; c++) begin
      want[c] = (c == 0) ? 32'd1 : (c == 17) ? 32'd3 : 32'd0;
      rd_check(16'h100 + 16'(4 * c), want[c], $sformatf("counter %0d after clear", c));
    end
    clear_err();
  endtask

  // MONITOR REFERENCE, FROM THE SPECIFICATION
  function automatic int round_away(real value);
    return (value < 0.0) ? -int'($floor(-value + 0.5)) : int'($floor(value + 0.5));
  endfunction

  function automatic int slice_error(int o, int u, int levels);
    int level;
    level = 2 * (o >>> (u + 1)) + 1;
    if (level > levels - 1) level = levels - 1;
    if (level < -(levels - 1)) level = -(levels - 1);
    return o - level * (1 << u);
  endfunction

  function automatic logic [31:0] estimate(longint energy, int blk, int u, int fmt);
    int power_log[3] = '{256, 850, 1380};
    int n, i, le, r, z, k, j, mantissa;
    longint snr, evm;
    if (energy == 0) return {16'd0, 16'h7FFF};
    n = 0;
    while ((energy >> (n + 1)) != 0) n++;
    i   = int'(((energy << 6) >> n) & 63);
    le  = 256 * n + round_away(256.0 * $ln(1.0 + i / 64.0) / $ln(2.0));
    r   = 256 * (10 + blk + 2 * u) + power_log[fmt] - le;
    snr = (771 * longint'(r) + 128) >>> 8;
    if (snr > 32767) snr = 32767;
    if (snr < -32768) snr = -32768;
    z = -r;
    k = z >>> 9;
    j = (z >>> 3) & 63;
    mantissa = round_away(32768.0 * $pow(2.0, j / 64.0));
    if (k + 1 >= 0) evm = longint'(mantissa) << (k + 1);
    else evm = longint'(mantissa) >> (-(k + 1));
    if (evm > 65535) evm = 65535;
    return {evm[15:0], snr[15:0]};
  endfunction

  // Sends output beats. Kind 0 takes random values, kind 1 exact constellation points.
  task automatic send_beats(input int count, input logic epoch, input logic estart, input int kind,
                            input int u, input int levels, output longint energy[2],
                            output int last_sent);
    energy = '{0, 0};
    for (int b = 0; b < count; b++) begin
      @(negedge clk);
      beat_valid  = 1'b1;
      beat_epoch  = epoch;
      beat_estart = estart && (b == 0);
      for (int comp = 0; comp < 16; comp++) begin
        int o;
        int e;
        if (kind == 0) o = $urandom_range(1023) - 512;
        else o = (2 * $urandom_range(levels - 1) - (levels - 1)) * (1 << u);
        beat_data[10*comp+:10] = 10'(o);
        e = slice_error(o, u, levels);
        energy[(comp>>1)&1] += e * e;
      end
      last_sent = b;
      if ($urandom_range(3) == 0) begin
        @(negedge clk);
        beat_valid  = 1'b0;
        beat_estart = 1'b0;
        repeat ($urandom_range(2)) @(negedge clk);
      end
    end
    @(negedge clk);
    beat_valid  = 1'b0;
    beat_estart = 1'b0;
  endtask

  // Sends one whole block and checks that its results arrive within 8 cycles of its last beat.
  task automatic estimate_block(input string what, input int blk, input logic epoch,
                                input logic estart, input int kind, input int u, input int fmt);
    longint energy[2];
    int last_sent;
    int levels;
    logic [15:0] seq;
    logic [31:0] data;
    levels = (fmt == 0) ? 2 : (fmt == 1) ? 4 : 8;
    rd(16'h184, data);
    seq = data[15:0];
    energy = '{0, 0};
    for (int b = 0; b < (256 << blk); b++) begin
      longint part[2];
      int sent;
      if (b == (256 << blk) - 1) begin
        // The last beat is followed by exactly 8 clock edges before the check.
        @(negedge clk);
        beat_valid  = 1'b1;
        beat_epoch  = epoch;
        beat_estart = estart && (b == 0);
        for (int comp = 0; comp < 16; comp++) begin
          int o;
          int e;
          if (kind == 0) o = $urandom_range(1023) - 512;
          else o = (2 * $urandom_range(levels - 1) - (levels - 1)) * (1 << u);
          beat_data[10*comp+:10] = 10'(o);
          e = slice_error(o, u, levels);
          energy[(comp>>1)&1] += e * e;
        end
        check(u_mon.u_est.est_seq_q === seq, $sformatf("%s: SEQ moved before the last beat", what));
        @(negedge clk);
        beat_valid  = 1'b0;
        beat_estart = 1'b0;
        repeat (7) @(posedge clk);
        #0.1ns;
        check(u_mon.u_est.est_seq_q === seq + 16'd1, $sformatf(
              "%s: SEQ not advanced within 8 cycles", what));
      end else begin
        send_beats(1, epoch, estart && (b == 0), kind, u, levels, part, sent);
        energy[0] += part[0];
        energy[1] += part[1];
      end
    end
    rd(16'h184, data);
    check(data[16:0] === {1'b1, seq + 16'd1}, $sformatf("%s: MON_STATUS %h", what, data));
    rd_check(16'h188, estimate(energy[0], blk, u, fmt), {what, ": MON_X"});
    rd_check(16'h18C, estimate(energy[1], blk, u, fmt), {what, ": MON_Y"});
  endtask

  // TEST: MONITOR ESTIMATES
  task automatic test_monitor_estimate();
    logic [2:0] refused;
    logic epoch;
    longint energy[2];
    int last_sent;
    logic [31:0] held;

    // The current set slices QPSK with u = 5, the other set 16QAM with u = 7.
    default_shadow();
    write_shadow();
    commit(1'b0, refused);
    check(refused == 3'b000, "monitor: default commit");
    land_and_finish();
    shadow[0]  = 32'h10;
    shadow[10] = 32'h0;
    write_shadow();
    commit(1'b0, refused);
    check(refused == 3'b000, "monitor: 16QAM commit");
    epoch = csr_epoch;

    wr(16'h180, 32'h0);
    estimate_block("random QPSK block", 0, epoch, 1'b1, 0, 5, 0);
    estimate_block("exact QPSK block", 0, epoch, 1'b0, 1, 5, 0);
    rd_check(16'h188, 32'h0000_7FFF, "a block without error reads the SNR ceiling");

    // A write of MON_CTRL discards the block in progress.
    send_beats(100, epoch, 1'b0, 0, 5, 2, energy, last_sent);
    rd(16'h188, held);
    check(held === 32'h0000_7FFF, "MON_X holds the last block during a partial one");
    wr(16'h180, 32'h1);
    estimate_block("block after a MON_CTRL write", 1, epoch, 1'b0, 0, 5, 0);

    // A beat that leaves in the cycle of the write belongs to the block before it.
    fork
      wr(16'h180, 32'h1);
      begin
        wait (psel && penable && pready && paddr == 16'h180);
        #0.1ns;
        beat_valid = 1'b1;
        beat_epoch = epoch;
        beat_data  = {5{$urandom()}};
        @(posedge clk);
        #0.1ns beat_valid = 1'b0;
      end
    join
    estimate_block("block after a write with a beat in its cycle", 1, epoch, 1'b0, 0, 5, 0);

    // The first beat of a new epoch discards it too and uses the new set.
    send_beats(300, epoch, 1'b0, 0, 5, 2, energy, last_sent);
    estimate_block("16QAM block of the other set", 1, !epoch, 1'b1, 0, 7, 1);
    estimate_block("exact 16QAM block", 1, !epoch, 1'b0, 1, 7, 1);
    wr(16'h180, 32'h0);
  endtask

  // TEST: SNAPSHOTS
  task automatic pulse_field(ref logic strobe);
    @(negedge clk) strobe = 1'b1;
    @(negedge clk) strobe = 1'b0;
  endtask

  task automatic check_snap_flags(input logic done, input logic waiting, input string what);
    logic [31:0] data;
    rd(16'h184, data);
    check(data[18:17] === {waiting, done}, $sformatf(
          "%s: SNAP_WAIT %b SNAP_DONE %b", what, data[18], data[17]));
  endtask

  task automatic arrive();
    @(negedge clk) tb_arrive = 1'b1;
    #0.1ns check(in_snap === 1'b1, "an arriving beat takes the armed snapshot");
    @(negedge clk) tb_arrive = 1'b0;
    #0.1ns check(mon_snap_arm === 1'b0, "only one beat takes the snapshot");
  endtask

  task automatic test_monitor_snapshot();
    logic [BNQ_TAPS_W-1:0] taps;
    logic [BNQ_NCO_W-1:0] theta;
    logic [BNQ_NCO_W-1:0] freq;
    logic [31:0] u;

    // The earlier CTRL test left a snapshot armed, and the datapath reset disarms it.
    wr(16'h004, 32'h2);
    wr(16'h004, 32'h0);
    check_snap_flags(1'b0, 1'b0, "disarmed by the datapath reset");

    // A beat in the cycle of the write does not take the mark, one in the next cycle does.
    fork
      wr(16'h004, 32'h8);
      begin
        wait (psel && penable && pready && paddr == 16'h004);
        #0.1ns check(mon_snap_arm === 1'b0, "not armed in the cycle of the write");
        @(posedge clk);
        #0.1ns check(mon_snap_arm === 1'b1, "armed in the cycle after the write");
      end
    join
    check_snap_flags(1'b0, 1'b1, "armed");
    wr(16'h004, 32'h8);
    check_snap_flags(1'b0, 1'b1, "a second SNAP while armed");
    arrive();

    taps = {45{$urandom()}};
    theta = 24'($urandom());
    freq = 24'($urandom());
    u = $urandom();
    mimo_taps_used = taps;
    pulse_field(mimo_snap);
    mimo_taps_used = ~taps;
    check_snap_flags(1'b0, 1'b1, "taps stored");
    cpr_snap_theta = theta;
    cpr_snap_freq  = freq;
    pulse_field(cpr_snap_nco);
    cpr_snap_theta = ~theta;
    cpr_snap_u = u;
    pulse_field(cpr_snap_unw);
    cpr_snap_u = ~u;
    check_snap_flags(1'b1, 1'b0, "every field stored");
    rd_check(16'h190, u, "SNAP_U");
    rd_check(16'h194, {8'd0, theta}, "SNAP_THETA");
    rd_check(16'h198, {8'd0, freq}, "SNAP_FREQ");
    for (int f = 0; f < 4; f++) begin
      for (int k = 0; k < 15; k++) begin
        logic [2*BNQ_TAP_W-1:0] pair = taps[(15*f+k)*2*BNQ_TAP_W+:2*BNQ_TAP_W];
        rd_check(16'h600 + 16'(4 * (16 * f + k)), {
                 4'd0, pair[BNQ_TAP_W+:BNQ_TAP_W], 4'd0, pair[0+:BNQ_TAP_W]}, $sformatf(
                 "tap snapshot %0d %0d", f, k));
      end
    end

    // A new SNAP clears SNAP_DONE and keeps the fields until they are stored again.
    wr(16'h004, 32'h8);
    check_snap_flags(1'b0, 1'b1, "new snapshot armed");
    rd_check(16'h190, u, "SNAP_U kept while armed");
    arrive();
    mimo_taps_used = ~taps;
    pulse_field(mimo_snap);
    wr(16'h004, 32'h2);
    check_snap_flags(1'b0, 1'b0, "datapath reset during a snapshot");
    rd_check(16'h194, {8'd0, theta}, "SNAP_THETA kept by the datapath reset");
    pulse_field(cpr_snap_nco);
    pulse_field(cpr_snap_unw);
    check_snap_flags(1'b0, 1'b0, "fields after the datapath reset are not taken");
    rd_check(16'h190, u, "SNAP_U not taken after the datapath reset");

    // A SNAP during the datapath reset waits for the first beat after it.
    wr(16'h004, 32'hA);
    check_snap_flags(1'b0, 1'b1, "armed during the datapath reset");
    wr(16'h004, 32'h0);
    arrive();
    pulse_field(mimo_snap);
    pulse_field(cpr_snap_nco);
    pulse_field(cpr_snap_unw);
    check_snap_flags(1'b1, 1'b0, "snapshot after the datapath reset");
    rd_check(16'h190, ~u, "SNAP_U of the snapshot after the datapath reset");

    // A SNAP in the write that starts the datapath reset arms after disarming.
    wr(16'h004, 32'h8);
    wr(16'h004, 32'hA);
    check_snap_flags(1'b0, 1'b1, "SNAP with the start of the datapath reset");
    wr(16'h004, 32'h0);
    wr(16'h004, 32'h2);
    wr(16'h004, 32'h0);
    check_snap_flags(1'b0, 1'b0, "disarmed again");
  endtask

  // TEST: APB DURING RESET
  task automatic test_reset_access();
    logic [31:0] data;
    logic err;
    int waits;
    @(negedge clk) rst_n = 1'b0;
    #0.2ns check(pready === 1'b0 && csr_dp_rst_n === 1'b0, "pready and datapath reset in reset");
    fork
      apb(1'b0, 16'h018, 32'd0, data, err, waits);
      begin
        repeat (5) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    check(data === 32'd128 && !err, "read across the reset release");
    check(waits >= 5, $sformatf("read waited %0d cycles across the reset", waits));
    rd_check(16'h00C, 32'h0, "STATUS after reset");
    rd_check(16'h010, 32'h0, "ERR after reset");
    rd_check(16'h100, 32'h0, "counters after reset");
    rd_check(16'h41C, 32'd1024, "tap XX 7 after reset");
    rd_check(16'h180, 32'h0, "MON_CTRL after reset");
    rd_check(16'h184, 32'h0, "MON_STATUS after reset");
    rd_check(16'h188, 32'h0, "MON_X after reset");
    rd_check(16'h190, 32'h0, "SNAP_U after reset");
    rd_check(16'h600, 32'h0, "tap snapshot after reset");
    check(csr_cfg0 === csr_cfg1 && csr_epoch === 1'b0, "sets after reset");

    // A set in the first access cycle after the reset drains as any other.
    @(negedge clk) rst_n = 1'b0;
    fork
      apb(1'b1, BNQ_REG_CTRL, 32'h2, data, err, waits);
      begin
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    check(!err && obs_set > tb_cycle - 4, "DP_RESET set across the reset release");
    ctrl_at(obs_set + 2, 32'h0);
    to_cycle(obs_set + 262);
    check(obs_rise == obs_set + 1, $sformatf(
          "set after reset: rose in cycle t+%0d, expected t+1", obs_rise - obs_set));
    check(obs_fall == obs_set + 259, $sformatf(
          "set after reset: fell in cycle t+%0d, expected t+259", obs_fall - obs_set));
  endtask

  // RESULT
  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    in_land = 0;
    tb_overrun = 0;
    in_short = 0;
    out_late = 0;
    out_epoch_done = 0;
    adapt_sing = 0;
    adapt_dd = 0;
    mlp_loaded = 0;
    mlp_bank = 0;
    in_beat = 0;
    out_beat = 0;
    cpr_valid = 0;
    cpr_tag = 0;
    cpr_slip = 0;
    beat_valid = 0;
    beat_data = '0;
    beat_epoch = 0;
    beat_estart = 0;
    tb_arrive = 0;
    mimo_snap = 0;
    mimo_taps_used = '0;
    cpr_snap_nco = 0;
    cpr_snap_theta = '0;
    cpr_snap_freq = '0;
    cpr_snap_unw = 0;
    cpr_snap_u = '0;
    hook_addr = 16'hFFFF;
    hook_overrun = 0;
    hook_sat = 0;
    foreach (sat[i]) sat[i] = 6'd0;
    checks = 0;
    errors = 0;
    rst_n  = 1'b0;
    build_table();
    repeat (4) @(posedge clk);
    #0.3ns rst_n = 1'b1;

    fork
      begin
        first_slot_done();
        test_reset_taps();
        test_register_table();
        test_unmapped();
        test_errors();
        test_ranges();
        test_budget();
        test_busy_and_taps();
        test_banks();
        test_dp_reset();
        test_dp_status();
        test_counters();
        test_monitor_estimate();
        test_monitor_snapshot();
        test_reset_access();
      end
      begin
        repeat (CycleLimit) @(posedge clk);
        fail($sformatf("watchdog after %0d cycles", CycleLimit));
      end
    join_any
    disable fork;

    $display("bnq_csr_tb: %0d checks, %0d errors, %0d cycles of STATUS.DP_RESET off the rule",
             checks, errors, status_mismatches);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

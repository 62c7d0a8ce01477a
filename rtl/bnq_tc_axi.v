// AXI4 slave of the test chip, in front of the playback and capture memories and the registers.
module bnq_tc_axi (
    clk,
    rst_n,
    rst_keep_n,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    tc_play_ce,
    tc_play_we,
    tc_play_addr,
    tc_play_wdata,
    tc_play_rdata,
    tc_capt_ce,
    tc_capt_we,
    tc_capt_addr,
    tc_capt_wdata,
    tc_capt_rdata,
    tc_play_busy,
    tc_capt_busy,
    tc_play_idle,
    tc_capt_idle,
    tc_reg_wr,
    tc_reg_rd,
    tc_reg_addr,
    tc_reg_wdata,
    tc_reg_wstrb,
    tc_reg_rdata
);

  `include "bnq_tc_defs.vh"

  localparam LANE_W = 2;
  localparam REG_ADDR_W = 8;
  localparam OFFSET_W = 16;

  input wire clk;
  input wire rst_n;  // synchronized, falls with the pin
  input wire rst_keep_n;

  // WRITE ADDRESS
  input wire [BNQ_AXI_ID_W-1:0] s_axi_awid;
  input wire [BNQ_AXI_ADDR_W-1:0] s_axi_awaddr;
  input wire [BNQ_AXI_LEN_W-1:0] s_axi_awlen;
  input wire [2:0] s_axi_awsize;
  input wire [1:0] s_axi_awburst;
  input wire s_axi_awvalid;
  output wire s_axi_awready;

  // WRITE DATA
  input wire [BNQ_AXI_DATA_W-1:0] s_axi_wdata;
  input wire [BNQ_AXI_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  input wire s_axi_wvalid;
  output wire s_axi_wready;

  // WRITE RESPONSE
  output wire [BNQ_AXI_ID_W-1:0] s_axi_bid;
  output wire [1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;

  // READ ADDRESS
  input wire [BNQ_AXI_ID_W-1:0] s_axi_arid;
  input wire [BNQ_AXI_ADDR_W-1:0] s_axi_araddr;
  input wire [BNQ_AXI_LEN_W-1:0] s_axi_arlen;
  input wire [2:0] s_axi_arsize;
  input wire [1:0] s_axi_arburst;
  input wire s_axi_arvalid;
  output wire s_axi_arready;

  // READ DATA
  output wire [BNQ_AXI_ID_W-1:0] s_axi_rid;
  output wire [BNQ_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire s_axi_rvalid;
  input wire s_axi_rready;

  // PLAYBACK MEMORY
  output wire tc_play_ce;
  output wire tc_play_we;
  output wire [BNQ_TC_WORD_ADDR_W-1:0] tc_play_addr;
  output wire [BNQ_TC_WORD_W-1:0] tc_play_wdata;
  input wire [BNQ_TC_WORD_W-1:0] tc_play_rdata;

  // CAPTURE MEMORY
  output wire tc_capt_ce;
  output wire tc_capt_we;
  output wire [BNQ_TC_WORD_ADDR_W-1:0] tc_capt_addr;
  output wire [BNQ_TC_WORD_W-1:0] tc_capt_wdata;
  input wire [BNQ_TC_WORD_W-1:0] tc_capt_rdata;

  // RUN HANDSHAKE
  input wire tc_play_busy;
  input wire tc_capt_busy;
  output wire tc_play_idle;
  output wire tc_capt_idle;

  // REGISTER PORT
  output wire tc_reg_wr;
  output wire tc_reg_rd;
  output wire [REG_ADDR_W-1:0] tc_reg_addr;
  output wire [BNQ_AXI_DATA_W-1:0] tc_reg_wdata;
  output wire [BNQ_AXI_STRB_W-1:0] tc_reg_wstrb;
  input wire [BNQ_AXI_DATA_W-1:0] tc_reg_rdata;

  // READY AFTER RESET
  // The whole slave drives the memory pins, so it is reset synchronously from rst_keep_n, and the
  // handshakes change only at clock edges. The ready and valid outputs are gated with rst_keep_n,
  // so no transfer is taken in the cycle before the reset acts. bvalid and rvalid must be low as
  // soon as reset is asserted, so they are also gated with rst_n, at the ports only. The slave's own
  // handshakes stay on flops, so no path to a memory pin passes that asynchronous gate.
  reg tc_axi_live_q;

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_axi_live_q <= 1'b0;
    end else begin
      tc_axi_live_q <= 1'b1;
    end
  end

  // WRITE BURSTS
  wire aw_beat_valid;
  wire aw_beat_take;
  wire [BNQ_AXI_ID_W-1:0] aw_beat_id;
  wire [BNQ_TC_WORD_ADDR_W-1:0] aw_beat_word;
  wire [LANE_W-1:0] aw_beat_lane;
  wire [BNQ_AXI_STRB_W-1:0] aw_beat_bytes;
  wire [1:0] aw_beat_resp;
  wire aw_beat_mem;
  wire aw_beat_capt;
  wire aw_beat_reg;
  wire aw_beat_last;
  wire aw_beat_open;
  wire aw_beat_close;
  wire aw_beat_need;
  wire aw_play_use;
  wire aw_capt_use;

  bnq_tc_axi_addr u_aw (
      .clk          (clk),
      .rst_keep_n   (rst_keep_n),
      .tc_axi_live  (tc_axi_live_q),
      .a_valid      (s_axi_awvalid),
      .a_ready      (s_axi_awready),
      .a_id         (s_axi_awid),
      .a_addr       (s_axi_awaddr),
      .a_len        (s_axi_awlen),
      .a_size       (s_axi_awsize),
      .a_burst      (s_axi_awburst),
      .tc_play_busy (tc_play_busy),
      .tc_capt_busy (tc_capt_busy),
      .beat_valid   (aw_beat_valid),
      .beat_take    (aw_beat_take),
      .beat_id      (aw_beat_id),
      .beat_word    (aw_beat_word),
      .beat_lane    (aw_beat_lane),
      .beat_bytes   (aw_beat_bytes),
      .beat_resp    (aw_beat_resp),
      .beat_mem     (aw_beat_mem),
      .beat_capt    (aw_beat_capt),
      .beat_reg     (aw_beat_reg),
      .beat_last    (aw_beat_last),
      .beat_open    (aw_beat_open),
      .beat_close   (aw_beat_close),
      .beat_need    (aw_beat_need),
      .addr_play_use(aw_play_use),
      .addr_capt_use(aw_capt_use)
  );

  // READ BURSTS
  wire ar_beat_valid;
  wire ar_beat_take;
  wire [BNQ_AXI_ID_W-1:0] ar_beat_id;
  wire [BNQ_TC_WORD_ADDR_W-1:0] ar_beat_word;
  wire [LANE_W-1:0] ar_beat_lane;
  wire [1:0] ar_beat_resp;
  wire ar_beat_mem;
  wire ar_beat_capt;
  wire ar_beat_reg;
  wire ar_beat_last;
  wire ar_play_use;
  wire ar_capt_use;

  // Read beats never merge, so the word run flags of the read side are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  bnq_tc_axi_addr u_ar (
      .clk          (clk),
      .rst_keep_n   (rst_keep_n),
      .tc_axi_live  (tc_axi_live_q),
      .a_valid      (s_axi_arvalid),
      .a_ready      (s_axi_arready),
      .a_id         (s_axi_arid),
      .a_addr       (s_axi_araddr),
      .a_len        (s_axi_arlen),
      .a_size       (s_axi_arsize),
      .a_burst      (s_axi_arburst),
      .tc_play_busy (tc_play_busy),
      .tc_capt_busy (tc_capt_busy),
      .beat_valid   (ar_beat_valid),
      .beat_take    (ar_beat_take),
      .beat_id      (ar_beat_id),
      .beat_word    (ar_beat_word),
      .beat_lane    (ar_beat_lane),
      .beat_bytes   (),
      .beat_resp    (ar_beat_resp),
      .beat_mem     (ar_beat_mem),
      .beat_capt    (ar_beat_capt),
      .beat_reg     (ar_beat_reg),
      .beat_last    (ar_beat_last),
      .beat_open    (),
      .beat_close   (),
      .beat_need    (),
      .addr_play_use(ar_play_use),
      .addr_capt_use(ar_capt_use)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WRITE SIDE
  wire wr_ce;
  wire wr_we;
  wire wr_capt;
  wire [BNQ_TC_WORD_ADDR_W-1:0] wr_addr;
  wire [BNQ_TC_WORD_W-1:0] wr_wdata;
  wire wr_reg_wr;
  wire wr_reg_hold;
  wire [REG_ADDR_W-1:0] wr_reg_addr;
  wire rd_probe;
  wire rd_probe_capt;
  wire [BNQ_TC_WORD_ADDR_W-1:0] rd_probe_word;
  wire rd_probe_hit;
  wire wr_play_use;
  wire wr_capt_use;
  wire wr_bvalid;

  bnq_tc_axi_wr u_wr (
      .clk          (clk),
      .rst_keep_n   (rst_keep_n),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (wr_bvalid),
      .s_axi_bready (s_axi_bready),
      .beat_valid   (aw_beat_valid),
      .beat_take    (aw_beat_take),
      .beat_id      (aw_beat_id),
      .beat_word    (aw_beat_word),
      .beat_lane    (aw_beat_lane),
      .beat_bytes   (aw_beat_bytes),
      .beat_resp    (aw_beat_resp),
      .beat_mem     (aw_beat_mem),
      .beat_capt    (aw_beat_capt),
      .beat_reg     (aw_beat_reg),
      .beat_last    (aw_beat_last),
      .beat_open    (aw_beat_open),
      .beat_close   (aw_beat_close),
      .beat_need    (aw_beat_need),
      .wr_ce        (wr_ce),
      .wr_we        (wr_we),
      .wr_capt      (wr_capt),
      .wr_addr      (wr_addr),
      .wr_wdata     (wr_wdata),
      .tc_play_rdata(tc_play_rdata),
      .tc_capt_rdata(tc_capt_rdata),
      .wr_reg_wr    (wr_reg_wr),
      .wr_reg_addr  (wr_reg_addr),
      .wr_reg_wdata (tc_reg_wdata),
      .wr_reg_wstrb (tc_reg_wstrb),
      .wr_reg_hold  (wr_reg_hold),
      .rd_probe     (rd_probe),
      .rd_probe_capt(rd_probe_capt),
      .rd_probe_word(rd_probe_word),
      .rd_probe_hit (rd_probe_hit),
      .wr_play_use  (wr_play_use),
      .wr_capt_use  (wr_capt_use)
  );

  // READ SIDE
  wire wr_play_port = wr_ce && !wr_capt;
  wire wr_capt_port = wr_ce && wr_capt;
  wire rd_ce;
  wire rd_capt;
  wire [BNQ_TC_WORD_ADDR_W-1:0] rd_addr;
  wire rd_reg_rd;
  wire [REG_ADDR_W-1:0] rd_reg_addr;
  wire rd_play_use;
  wire rd_capt_use;
  wire rd_rvalid;

  bnq_tc_axi_rd u_rd (
      .clk          (clk),
      .rst_keep_n   (rst_keep_n),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (rd_rvalid),
      .s_axi_rready (s_axi_rready),
      .beat_valid   (ar_beat_valid),
      .beat_take    (ar_beat_take),
      .beat_id      (ar_beat_id),
      .beat_word    (ar_beat_word),
      .beat_lane    (ar_beat_lane),
      .beat_resp    (ar_beat_resp),
      .beat_mem     (ar_beat_mem),
      .beat_capt    (ar_beat_capt),
      .beat_reg     (ar_beat_reg),
      .beat_last    (ar_beat_last),
      .wr_play_port (wr_play_port),
      .wr_capt_port (wr_capt_port),
      .rd_ce        (rd_ce),
      .rd_capt      (rd_capt),
      .rd_addr      (rd_addr),
      .tc_play_rdata(tc_play_rdata),
      .tc_capt_rdata(tc_capt_rdata),
      .wr_reg_hold  (wr_reg_hold),
      .rd_reg_rd    (rd_reg_rd),
      .rd_reg_addr  (rd_reg_addr),
      .tc_reg_rdata (tc_reg_rdata),
      .rd_probe     (rd_probe),
      .rd_probe_capt(rd_probe_capt),
      .rd_probe_word(rd_probe_word),
      .rd_probe_hit (rd_probe_hit),
      .rd_play_use  (rd_play_use),
      .rd_capt_use  (rd_capt_use)
  );

  // MEMORY PORTS
  wire rd_play_port = rd_ce && !rd_capt;
  wire rd_capt_port = rd_ce && rd_capt;

  assign tc_play_ce = wr_play_port || rd_play_port;
  assign tc_play_we = wr_play_port && wr_we;
  assign tc_play_addr = wr_play_port ? wr_addr : rd_addr;
  assign tc_play_wdata = wr_wdata;
  assign tc_capt_ce = wr_capt_port || rd_capt_port;
  assign tc_capt_we = wr_capt_port && wr_we;
  assign tc_capt_addr = wr_capt_port ? wr_addr : rd_addr;
  assign tc_capt_wdata = wr_wdata;

  // RESPONSE VALIDS
  assign s_axi_bvalid = rst_n && wr_bvalid;
  assign s_axi_rvalid = rst_n && rd_rvalid;

  // REGISTER PORT
  assign tc_reg_wr = wr_reg_wr;
  assign tc_reg_rd = rd_reg_rd;
  assign tc_reg_addr = wr_reg_wr ? wr_reg_addr : rd_reg_addr;

  // IDLE
  // An address handshake in this cycle counts as a user, so a run start decided now cannot overtake it.
  wire [3:0] tc_aw_region = s_axi_awaddr[BNQ_AXI_ADDR_W-1:OFFSET_W];
  wire [3:0] tc_ar_region = s_axi_araddr[BNQ_AXI_ADDR_W-1:OFFSET_W];
  wire tc_aw_take = s_axi_awvalid && s_axi_awready;
  wire tc_ar_take = s_axi_arvalid && s_axi_arready;

  assign tc_play_idle = !(aw_play_use || wr_play_use || ar_play_use || rd_play_use ||
      (tc_aw_take && (tc_aw_region == BNQ_TC_REGION_PLAY)) ||
      (tc_ar_take && (tc_ar_region == BNQ_TC_REGION_PLAY)));
  assign tc_capt_idle = !(aw_capt_use || wr_capt_use || ar_capt_use || rd_capt_use ||
      (tc_aw_take && (tc_aw_region == BNQ_TC_REGION_CAPT)) ||
      (tc_ar_take && (tc_ar_region == BNQ_TC_REGION_CAPT)));

endmodule

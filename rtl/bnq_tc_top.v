// Test-chip build: the engine with playback and capture memories behind an AXI4 slave.
module bnq_tc_top (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    mode_rate,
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
    s_axi_rready
);

  `include "bnq_defs.vh"
  `include "bnq_tc_defs.vh"

  localparam REG_ADDR_W = 8;
  localparam LEN_W = 12;
  localparam LOOPS_W = 8;
  localparam SKIP_W = 16;
  localparam SHIFT_W = 4;
  localparam ROT_W = 2;
  localparam APB_ADDR_W = 16;
  localparam APB_DATA_W = 32;

  input wire clk;
  input wire rst_n;

  // INPUT STREAM
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [BNQ_S_TDATA_W-1:0] s_axis_tdata;
  input wire [0:0] s_axis_tuser;
  input wire s_axis_tlast;

  // OUTPUT STREAM
  output wire m_axis_tvalid;
  output wire [BNQ_M_TDATA_W-1:0] m_axis_tdata;
  output wire [BNQ_M_TUSER_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [APB_DATA_W-1:0] pwdata;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // ENGINE RATE
  output wire [BNQ_RATE_W-1:0] mode_rate;

  // AXI WRITE ADDRESS
  input wire [BNQ_AXI_ID_W-1:0] s_axi_awid;
  input wire [BNQ_AXI_ADDR_W-1:0] s_axi_awaddr;
  input wire [BNQ_AXI_LEN_W-1:0] s_axi_awlen;
  input wire [2:0] s_axi_awsize;
  input wire [1:0] s_axi_awburst;
  input wire s_axi_awvalid;
  output wire s_axi_awready;

  // AXI WRITE DATA
  input wire [BNQ_AXI_DATA_W-1:0] s_axi_wdata;
  input wire [BNQ_AXI_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  input wire s_axi_wvalid;
  output wire s_axi_wready;

  // AXI WRITE RESPONSE
  output wire [BNQ_AXI_ID_W-1:0] s_axi_bid;
  output wire [1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;

  // AXI READ ADDRESS
  input wire [BNQ_AXI_ID_W-1:0] s_axi_arid;
  input wire [BNQ_AXI_ADDR_W-1:0] s_axi_araddr;
  input wire [BNQ_AXI_LEN_W-1:0] s_axi_arlen;
  input wire [2:0] s_axi_arsize;
  input wire [1:0] s_axi_arburst;
  input wire s_axi_arvalid;
  output wire s_axi_arready;

  // AXI READ DATA
  output wire [BNQ_AXI_ID_W-1:0] s_axi_rid;
  output wire [BNQ_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire s_axi_rvalid;
  input wire s_axi_rready;

  // RESET
  wire tc_rst_n;
  wire tc_keep_n;  // synchronous assertion, for the logic at the playback and capture memories

  // ENGINE INPUT
  wire engine_tvalid;
  wire engine_tready;
  wire [BNQ_S_TDATA_W-1:0] engine_tdata;
  wire engine_tuser;
  wire engine_tlast;

  // MEMORY PORTS
  wire tc_play_ce;
  wire tc_play_we;
  wire [BNQ_TC_WORD_ADDR_W-1:0] tc_play_addr;
  wire [BNQ_TC_WORD_W-1:0] tc_play_wdata;
  wire [BNQ_TC_WORD_W-1:0] tc_play_rdata;
  wire tc_capt_ce;
  wire tc_capt_we;
  wire [BNQ_TC_WORD_ADDR_W-1:0] tc_capt_addr;
  wire [BNQ_TC_WORD_W-1:0] tc_capt_wdata;
  wire [BNQ_TC_WORD_W-1:0] tc_capt_rdata;

  // REGISTER PORT
  wire tc_reg_wr;
  wire tc_reg_rd;
  wire [REG_ADDR_W-1:0] tc_reg_addr;
  wire [BNQ_AXI_DATA_W-1:0] tc_reg_wdata;
  wire [BNQ_AXI_STRB_W-1:0] tc_reg_wstrb;
  wire [BNQ_AXI_DATA_W-1:0] tc_reg_rdata;

  // RUN CONTROL
  wire tc_play_busy;
  wire tc_capt_busy;
  wire tc_play_idle;
  wire tc_capt_idle;
  wire tc_run_start;
  wire tc_run_abort;
  wire [LEN_W-1:0] tc_len;
  wire [LOOPS_W-1:0] tc_loops;
  wire [BNQ_RATE_W-1:0] tc_rate;  // mode_rate at the start
  wire tc_capture;
  wire tc_compare;
  wire [SKIP_W-1:0] tc_skip;
  wire [SHIFT_W-1:0] tc_slice_shift;
  wire [BNQ_FMT_W-1:0] tc_slice_fmt;

  // PLAYBACK AND CAPTURE
  wire tc_play_tvalid;
  wire [BNQ_S_TDATA_W-1:0] tc_play_tdata;
  wire tc_play_tuser;
  wire tc_play_tlast;
  wire tc_play_first;
  wire tc_play_last;
  wire tc_cap_done;
  wire tc_cap_full;
  wire [BNQ_TC_CNT_W-1:0] tc_err_x;
  wire [BNQ_TC_CNT_W-1:0] tc_err_y;
  wire [BNQ_TC_CNT_W-1:0] tc_count;
  wire [BNQ_TC_CNT_W-1:0] tc_capt;
  wire [ROT_W-1:0] tc_rot_x;
  wire [ROT_W-1:0] tc_rot_y;
  wire tc_swap;

  bnq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(tc_rst_n)
  );

  bnq_rst_sync_keep u_rst_sync_keep (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_keep_n(tc_keep_n)
  );

  // ENGINE
  // The playback memory feeds the engine for the whole run, and the input port reads not ready then.
  assign engine_tvalid = tc_play_busy ? tc_play_tvalid : s_axis_tvalid;
  assign engine_tdata = tc_play_busy ? tc_play_tdata : s_axis_tdata;
  assign engine_tuser = tc_play_busy ? tc_play_tuser : s_axis_tuser[0];
  assign engine_tlast = tc_play_busy ? tc_play_tlast : s_axis_tlast;
  assign s_axis_tready = engine_tready && !tc_play_busy;

  bnq_top u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(engine_tvalid),
      .s_axis_tready(engine_tready),
      .s_axis_tdata (engine_tdata),
      .s_axis_tuser (engine_tuser),
      .s_axis_tlast (engine_tlast),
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

  // AXI SLAVE
  bnq_tc_axi u_axi (
      .clk          (clk),
      .rst_n        (tc_rst_n),
      .rst_keep_n   (tc_keep_n),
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
      .tc_play_ce   (tc_play_ce),
      .tc_play_we   (tc_play_we),
      .tc_play_addr (tc_play_addr),
      .tc_play_wdata(tc_play_wdata),
      .tc_play_rdata(tc_play_rdata),
      .tc_capt_ce   (tc_capt_ce),
      .tc_capt_we   (tc_capt_we),
      .tc_capt_addr (tc_capt_addr),
      .tc_capt_wdata(tc_capt_wdata),
      .tc_capt_rdata(tc_capt_rdata),
      .tc_play_busy (tc_play_busy),
      .tc_capt_busy (tc_capt_busy),
      .tc_play_idle (tc_play_idle),
      .tc_capt_idle (tc_capt_idle),
      .tc_reg_wr    (tc_reg_wr),
      .tc_reg_rd    (tc_reg_rd),
      .tc_reg_addr  (tc_reg_addr),
      .tc_reg_wdata (tc_reg_wdata),
      .tc_reg_wstrb (tc_reg_wstrb),
      .tc_reg_rdata (tc_reg_rdata)
  );

  // REGISTERS AND RUN CONTROL
  bnq_tc_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (tc_rst_n),
      .rst_keep_n      (tc_keep_n),
      .tc_reg_wr       (tc_reg_wr),
      .tc_reg_rd       (tc_reg_rd),
      .tc_reg_addr     (tc_reg_addr),
      .tc_reg_wdata    (tc_reg_wdata),
      .tc_reg_wstrb    (tc_reg_wstrb),
      .tc_reg_rdata    (tc_reg_rdata),
      .tc_engine_tready(engine_tready),
      .tc_mode_rate    (mode_rate),
      .tc_play_idle    (tc_play_idle),
      .tc_capt_idle    (tc_capt_idle),
      .tc_play_busy    (tc_play_busy),
      .tc_capt_busy    (tc_capt_busy),
      .tc_run_start    (tc_run_start),
      .tc_run_abort    (tc_run_abort),
      .tc_len          (tc_len),
      .tc_loops        (tc_loops),
      .tc_rate         (tc_rate),
      .tc_capture      (tc_capture),
      .tc_compare      (tc_compare),
      .tc_skip         (tc_skip),
      .tc_slice_shift  (tc_slice_shift),
      .tc_slice_fmt    (tc_slice_fmt),
      .tc_cap_done     (tc_cap_done),
      .tc_cap_full     (tc_cap_full),
      .tc_err_x        (tc_err_x),
      .tc_err_y        (tc_err_y),
      .tc_count        (tc_count),
      .tc_capt         (tc_capt),
      .tc_rot_x        (tc_rot_x),
      .tc_rot_y        (tc_rot_y),
      .tc_swap         (tc_swap)
  );

  // PLAYBACK
  bnq_tc_play u_play (
      .clk           (clk),
      .rst_keep_n    (tc_keep_n),
      .tc_play_ce    (tc_play_ce),
      .tc_play_we    (tc_play_we),
      .tc_play_addr  (tc_play_addr),
      .tc_play_wdata (tc_play_wdata),
      .tc_play_rdata (tc_play_rdata),
      .tc_run_start  (tc_run_start),
      .tc_run_abort  (tc_run_abort),
      .tc_len        (tc_len),
      .tc_loops      (tc_loops),
      .tc_rate       (tc_rate),
      .tc_play_tvalid(tc_play_tvalid),
      .tc_play_tdata (tc_play_tdata),
      .tc_play_tuser (tc_play_tuser),
      .tc_play_tlast (tc_play_tlast),
      .tc_play_first (tc_play_first),
      .tc_play_last  (tc_play_last)
  );

  // CAPTURE AND COMPARE
  bnq_tc_cap u_cap (
      .clk           (clk),
      .rst_n         (tc_rst_n),
      .rst_keep_n    (tc_keep_n),
      .tc_capt_ce    (tc_capt_ce),
      .tc_capt_we    (tc_capt_we),
      .tc_capt_addr  (tc_capt_addr),
      .tc_capt_wdata (tc_capt_wdata),
      .tc_capt_rdata (tc_capt_rdata),
      .tc_run_start  (tc_run_start),
      .tc_run_abort  (tc_run_abort),
      .tc_len        (tc_len),
      .tc_capture    (tc_capture),
      .tc_compare    (tc_compare),
      .tc_skip       (tc_skip),
      .tc_slice_shift(tc_slice_shift),
      .tc_slice_fmt  (tc_slice_fmt),
      .tc_play_first (tc_play_first),
      .tc_play_last  (tc_play_last),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .tc_cap_done   (tc_cap_done),
      .tc_cap_full   (tc_cap_full),
      .tc_err_x      (tc_err_x),
      .tc_err_y      (tc_err_y),
      .tc_count      (tc_count),
      .tc_capt       (tc_capt),
      .tc_rot_x      (tc_rot_x),
      .tc_rot_y      (tc_rot_y),
      .tc_swap       (tc_swap)
  );

endmodule

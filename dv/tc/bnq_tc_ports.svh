// AXI SLAVE
logic [BNQ_AXI_ID_W-1:0] s_axi_awid;
logic [BNQ_AXI_ADDR_W-1:0] s_axi_awaddr;
logic [BNQ_AXI_LEN_W-1:0] s_axi_awlen;
logic [2:0] s_axi_awsize;
logic [1:0] s_axi_awburst;
logic s_axi_awvalid;
logic s_axi_awready;
logic [BNQ_AXI_DATA_W-1:0] s_axi_wdata;
logic [BNQ_AXI_STRB_W-1:0] s_axi_wstrb;
logic s_axi_wlast;
logic s_axi_wvalid;
logic s_axi_wready;
logic [BNQ_AXI_ID_W-1:0] s_axi_bid;
logic [1:0] s_axi_bresp;
logic s_axi_bvalid;
logic s_axi_bready;
logic [BNQ_AXI_ID_W-1:0] s_axi_arid;
logic [BNQ_AXI_ADDR_W-1:0] s_axi_araddr;
logic [BNQ_AXI_LEN_W-1:0] s_axi_arlen;
logic [2:0] s_axi_arsize;
logic [1:0] s_axi_arburst;
logic s_axi_arvalid;
logic s_axi_arready;
logic [BNQ_AXI_ID_W-1:0] s_axi_rid;
logic [BNQ_AXI_DATA_W-1:0] s_axi_rdata;
logic [1:0] s_axi_rresp;
logic s_axi_rlast;
logic s_axi_rvalid;
logic s_axi_rready;

// STREAM
logic s_axis_tvalid;
logic s_axis_tready;
logic [BNQ_S_TDATA_W-1:0] s_axis_tdata;
logic [0:0] s_axis_tuser;
logic s_axis_tlast;
logic m_axis_tvalid;
logic [BNQ_M_TDATA_W-1:0] m_axis_tdata;
logic [BNQ_M_TUSER_W-1:0] m_axis_tuser;
logic m_axis_tlast;
logic [BNQ_RATE_W-1:0] mode_rate;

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

// IDLE INPUTS
task automatic ports_idle();
  s_axis_tvalid = 1'b0;
  s_axis_tdata = '0;
  s_axis_tuser = '0;
  s_axis_tlast = 1'b0;
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = '0;
  pwdata = '0;
  s_axi_awid = '0;
  s_axi_awaddr = '0;
  s_axi_awlen = '0;
  s_axi_awsize = '0;
  s_axi_awburst = '0;
  s_axi_awvalid = 1'b0;
  s_axi_wdata = '0;
  s_axi_wstrb = '0;
  s_axi_wlast = 1'b0;
  s_axi_wvalid = 1'b0;
  s_axi_bready = 1'b0;
  s_axi_arid = '0;
  s_axi_araddr = '0;
  s_axi_arlen = '0;
  s_axi_arsize = '0;
  s_axi_arburst = '0;
  s_axi_arvalid = 1'b0;
  s_axi_rready = 1'b0;
endtask

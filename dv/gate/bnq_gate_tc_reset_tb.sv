// Reset of the test-chip build's netlist from an unknown start, with the control outputs checked.
module bnq_gate_tc_reset_tb;

  `include "bnq_defs.vh"
  `include "bnq_tc_defs.vh"

  localparam int ResetCycles = 8;
  localparam int RunCycles = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_axis_tvalid = 1'b0;
  logic [BNQ_S_TDATA_W-1:0] s_axis_tdata = '0;
  logic [0:0] s_axis_tuser = '0;
  logic s_axis_tlast = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [BNQ_AXI_ID_W-1:0] s_axi_awid = '0;
  logic [BNQ_AXI_ADDR_W-1:0] s_axi_awaddr = '0;
  logic [BNQ_AXI_LEN_W-1:0] s_axi_awlen = '0;
  logic [2:0] s_axi_awsize = '0;
  logic [1:0] s_axi_awburst = '0;
  logic s_axi_awvalid = 1'b0;
  logic [BNQ_AXI_DATA_W-1:0] s_axi_wdata = '0;
  logic [BNQ_AXI_STRB_W-1:0] s_axi_wstrb = '0;
  logic s_axi_wlast = 1'b0;
  logic s_axi_wvalid = 1'b0;
  logic s_axi_bready = 1'b0;
  logic [BNQ_AXI_ID_W-1:0] s_axi_arid = '0;
  logic [BNQ_AXI_ADDR_W-1:0] s_axi_araddr = '0;
  logic [BNQ_AXI_LEN_W-1:0] s_axi_arlen = '0;
  logic [2:0] s_axi_arsize = '0;
  logic [1:0] s_axi_arburst = '0;
  logic s_axi_arvalid = 1'b0;
  logic s_axi_rready = 1'b0;

  wire s_axis_tready;
  wire m_axis_tvalid;
  wire [BNQ_M_TDATA_W-1:0] m_axis_tdata;
  wire [BNQ_M_TUSER_W-1:0] m_axis_tuser;
  wire m_axis_tlast;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [BNQ_RATE_W-1:0] mode_rate;
  wire s_axi_awready;
  wire s_axi_wready;
  wire [BNQ_AXI_ID_W-1:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire [BNQ_AXI_ID_W-1:0] s_axi_rid;
  wire [BNQ_AXI_DATA_W-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;

  always #1.25 clk = ~clk;

  bnq_tc_top u_dut (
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
      .mode_rate    (mode_rate),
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
      .s_axi_rready (s_axi_rready)
  );

  // CONTROL OUTPUTS
  wire [9:0] control = {
    s_axis_tready,
    m_axis_tvalid,
    pready,
    pslverr,
    irq,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid
  };
  int unknown_cycles = 0;

  // Every cycle after the release is checked, so an output that becomes known only later fails too.
  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (RunCycles) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (unknown_cycles == 0) begin
          $display("unknown control output %b (s_axis_tready m_axis_tvalid pready pslverr irq %s) at %0t",
                   control, "awready wready bvalid arready rvalid", $time);
        end
        unknown_cycles++;
      end
    end
    if (unknown_cycles != 0) begin
      $error("bnq_gate_tc_reset_tb: control outputs unknown in %0d of %0d cycles after reset",
             unknown_cycles, RunCycles);
    end else begin
      $display("control outputs known in all %0d cycles after reset: %b", RunCycles, control);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

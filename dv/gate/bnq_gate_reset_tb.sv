// Reset of the stream build's netlist from an unknown start, with the control outputs checked.
module bnq_gate_reset_tb;

  `include "bnq_defs.vh"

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

  always #1.25 clk = ~clk;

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

  // CONTROL OUTPUTS
  wire [4:0] control = {s_axis_tready, m_axis_tvalid, pready, pslverr, irq};
  int unknown_cycles = 0;

  // Every cycle after the release is checked, so an output that becomes known only later fails too.
  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (RunCycles) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (unknown_cycles == 0) begin
          $display("unknown control output %b (s_axis_tready m_axis_tvalid pready pslverr irq) at %0t",
                   control, $time);
        end
        unknown_cycles++;
      end
    end
    if (unknown_cycles != 0) begin
      $error("bnq_gate_reset_tb: control outputs unknown in %0d of %0d cycles after reset",
             unknown_cycles, RunCycles);
    end else begin
      $display("control outputs known in all %0d cycles after reset: %b", RunCycles, control);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

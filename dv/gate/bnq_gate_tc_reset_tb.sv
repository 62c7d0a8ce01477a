// Reset of the test-chip build's netlist from an unknown start, with the control outputs checked.
module bnq_gate_tc_reset_tb;

  `include "bnq_defs.vh"
  `include "bnq_tc_defs.vh"

  localparam int ResetCycles = 8;
  localparam int RunCycles = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  `include "bnq_tc_ports.svh"

  initial ports_idle();

  always #1.25 clk = ~clk;

  `include "bnq_tc_dut.svh"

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

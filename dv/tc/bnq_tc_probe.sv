module bnq_tc_probe (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic [255:0] s_axis_tdata,
    input logic [0:0] s_axis_tuser,
    input logic s_axis_tlast
);

  timeunit 1ns; timeprecision 1ps;

  import "DPI-C" function void bnq_tc_probe_in(
    input longint cycle,
    input bit [255:0] tdata,
    input int sof,
    input int last
  );

  // The testbench clock has a period of 2 ns, so the falling edge at 2k ns is cycle k.
  always @(negedge clk)
    if (rst_n === 1'b1 && s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1)
      bnq_tc_probe_in(longint'($time) / 2, s_axis_tdata, int'(s_axis_tuser), int'(s_axis_tlast));

endmodule

module bnq_ram_1r1w_sva #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 640
) (
    input logic                     clk,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] waddr,
    input logic [        WIDTH-1:0] wdata,
    input logic                     re,
    input logic [$clog2(DEPTH)-1:0] raddr
);

  // CONTROLS KNOWN
  a_enables_known :
  assert property (@(posedge clk) !$isunknown({we, re}))
  else $error("bnq_ram_1r1w: we or re is unknown");

  a_waddr_known :
  assert property (@(posedge clk) we |-> !$isunknown(waddr))
  else $error("bnq_ram_1r1w: waddr is unknown during a write");

  a_raddr_known :
  assert property (@(posedge clk) re |-> !$isunknown(raddr))
  else $error("bnq_ram_1r1w: raddr is unknown during a read");

  // ADDRESS RANGE
  a_waddr_range :
  assert property (@(posedge clk) we |-> (waddr < DEPTH))
  else $error("bnq_ram_1r1w: waddr %0d is past depth %0d", waddr, DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) re |-> (raddr < DEPTH))
  else $error("bnq_ram_1r1w: raddr %0d is past depth %0d", raddr, DEPTH);

  // WRITE DATA KNOWN
  // Write data may be unknown: a delay line is written before its first valid
  // slot, so only the controls are checked.

endmodule

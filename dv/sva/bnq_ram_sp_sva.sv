module bnq_ram_sp_sva #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256
) (
    input logic                     clk,
    input logic                     ce,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wdata
);

  // CONTROLS KNOWN
  // The controls of the kept memories come from flops with a synchronous reset, which hold no
  // value before the first clock edge of the simulation, so that one edge is not checked.
  bit edge_seen;

  always @(posedge clk) edge_seen <= 1'b1;

  a_ce_known :
  assert property (@(posedge clk) edge_seen |-> !$isunknown(ce))
  else $error("bnq_ram_sp: ce is unknown");

  a_access_known :
  assert property (@(posedge clk) ce |-> !$isunknown({we, addr}))
  else $error("bnq_ram_sp: we or addr is unknown during an access");

  // ADDRESS RANGE
  a_addr_range :
  assert property (@(posedge clk) ce |-> (addr < DEPTH))
  else $error("bnq_ram_sp: addr %0d is past depth %0d", addr, DEPTH);

  // WRITE DATA KNOWN
  // Write data may be unknown: a read-modify-write merges lanes of a word that
  // were never written, so only the controls are checked.

endmodule

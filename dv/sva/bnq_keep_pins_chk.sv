module bnq_keep_pins_chk #(
    parameter int WIDTH = 1
) (
    input logic             clk,
    input logic [WIDTH-1:0] pins
);

  // LAST RISING EDGE
  realtime edge_time;
  bit      edge_seen;

  always @(posedge clk) begin
    edge_time = $realtime;
    edge_seen = 1'b1;
  end

  // PIN CHANGES
  // Changes before the first edge come from the reset at time zero and are not checked. Flops
  // update after the edge in the same time step, so a legal change has the edge's time exactly.
  always @(pins) begin
    if (edge_seen && $realtime != edge_time)
      $error("%m: a pin of a memory kept through rst_n changed at %0t, between clock edges",
             $realtime);
  end

endmodule

module bnq_adapt_queue_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       queue_push,
    input logic       queue_pop,
    input logic       queue_pop_q,
    input logic       queue_enter
);

  localparam int Depth = 128;

  // OCCUPANCY
  int waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting <= 0;
    else waiting <= waiting + int'(queue_push) - int'(queue_pop);
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({queue_enter, queue_pop_q}))
  else $error("bnq_adapt_queue: unknown control");

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waiting >= 0 && waiting <= Depth)
  else $error("bnq_adapt_queue: %0d slots waiting", waiting);

  a_pop_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> waiting > 0)
  else $error("bnq_adapt_queue: decision for a slot that is not waiting");

endmodule

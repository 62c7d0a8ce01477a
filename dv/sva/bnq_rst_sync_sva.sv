module bnq_rst_sync_sva (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  // ASSERTION FOLLOWS THE INPUT
  a_assert_async :
  assert property (@(posedge clk) !rst_n |-> !rst_sync_n)
  else $error("bnq_rst_sync: rst_sync_n is high while rst_n is low");

  // RELEASE AFTER TWO EDGES
  a_release_late :
  assert property (@(posedge clk) $rose(rst_sync_n) |-> $past(rst_n, 1) && $past(rst_n, 2))
  else $error("bnq_rst_sync: rst_sync_n rose less than two edges after rst_n");

  a_release_due :
  assert property (@(posedge clk) rst_n && $past(rst_n, 1) && $past(rst_n, 2) |-> rst_sync_n)
  else $error("bnq_rst_sync: rst_sync_n still low two edges after rst_n");

endmodule

// Reset synchronizer with synchronous assertion and release for the logic at kept memories.
module bnq_rst_sync_keep (
    input  wire clk,
    input  wire rst_n,
    output wire rst_keep_n
);

  // Only the first stage is cleared by rst_n, so the output changes only at a clock edge, and it
  // falls at the first or second edge after rst_n falls. The second stage has no reset on purpose.
  // It may go metastable when the first stage falls just ahead of an edge, and then settles within
  // the cycle, because its only loads are the reset tree and the memory pin gates.
  reg keep_first_q;
  reg keep_stage_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_first_q <= 1'b0;
    end else begin
      keep_first_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    keep_stage_q <= keep_first_q;
  end

  assign rst_keep_n = keep_stage_q;

endmodule

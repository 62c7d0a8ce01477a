// Reset synchronizer with synchronous assertion and release for the logic at kept memories.
module bnq_rst_sync_keep (
    input  wire clk,
    input  wire rst_n,
    output wire rst_keep_n
);

  // No asynchronous reset here, so the output changes only at a clock edge, and the first stage
  // may go metastable on an rst_n edge and settle before the second samples it.
  reg [1:0] keep_stage_q;

  always @(posedge clk) begin
    keep_stage_q <= {keep_stage_q[0], rst_n};
  end

  assign rst_keep_n = keep_stage_q[1];

endmodule

// Datapath reset that waits until the slots in flight have finished.
module bnq_rst_drain (
    clk,
    rst_n,
    csr_dp_rst_n,
    drain_hold,
    drain_dp_rst_n
);

  `include "bnq_defs.vh"

  localparam DRAIN_W = 9;
  localparam [DRAIN_W-1:0] DRAIN_LAST = BNQ_DP_DRAIN - 2;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_DRAIN = 2'd1;
  localparam [STATE_W-1:0] STATE_RESET = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire csr_dp_rst_n;  // low while CTRL.DP_RESET is in effect
  output wire drain_hold;  // no input taken and no output beat released
  output wire drain_dp_rst_n;

  // SEQUENCE
  // The datapath keeps running from the write that sets DP_RESET until every slot taken before it has
  // finished, and only then is reset. The reset lasts at least two cycles, so that the bound checkers
  // of the units see it through a sampling edge. After rst_n there is nothing to drain.
  reg [STATE_W-1:0] drain_state_q;
  reg [DRAIN_W-1:0] drain_count_q;
  reg drain_dp_rst_n_q;
  reg drain_armed_q;  // the request was off in the last cycle, so a new one drains first
  reg [STATE_W-1:0] drain_state_next;

  always @(*) begin
    drain_state_next = drain_state_q;
    case (drain_state_q)
      STATE_IDLE: begin
        if (!csr_dp_rst_n) drain_state_next = drain_armed_q ? STATE_DRAIN : STATE_RESET;
      end
      STATE_DRAIN: begin
        if (drain_count_q == DRAIN_LAST) drain_state_next = STATE_RESET;
      end
      default: begin
        if (csr_dp_rst_n && (drain_count_q != {DRAIN_W{1'b0}})) drain_state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state_q    <= STATE_IDLE;
      drain_count_q    <= {DRAIN_W{1'b0}};
      drain_dp_rst_n_q <= 1'b0;
      drain_armed_q    <= 1'b0;
    end else begin
      drain_armed_q    <= csr_dp_rst_n;
      drain_state_q    <= drain_state_next;
      drain_count_q    <= (drain_state_next != drain_state_q || drain_state_q == STATE_IDLE) ? {DRAIN_W{1'b0}}
          : drain_count_q + 1'b1;
      drain_dp_rst_n_q <= drain_state_next != STATE_RESET;
    end
  end

  assign drain_hold = !csr_dp_rst_n || (drain_state_q != STATE_IDLE);
  assign drain_dp_rst_n = drain_dp_rst_n_q;

endmodule

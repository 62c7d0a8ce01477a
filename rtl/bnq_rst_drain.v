// Datapath reset that waits until the slots in flight have finished.
module bnq_rst_drain (
    clk,
    rst_n,
    csr_dp_rst_n,
    csr_input_open_next,
    drain_hold,
    drain_dp_rst_n,
    drain_ready
);

  `include "bnq_defs.vh"

  localparam AGE_W = 9;
  localparam [AGE_W-1:0] AGE_DRAIN_LAST = BNQ_DP_DRAIN - 1;  // cycle t+256 for a set in cycle t
  localparam [AGE_W-1:0] AGE_RESET_LAST = BNQ_DP_DRAIN + 1;  // cycle t+258

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_DRAIN = 2'd1;
  localparam [STATE_W-1:0] STATE_RESET = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire csr_dp_rst_n;  // low while CTRL.DP_RESET is in effect
  input wire csr_input_open_next;  // ENABLE set and DP_RESET clear in the next cycle
  output wire drain_hold;  // no input taken and no output beat released
  output wire drain_dp_rst_n;
  output wire drain_ready;  // s_axis_tready of the engine

  // SEQUENCE
  // The datapath keeps running from the write that sets DP_RESET until every slot taken before it has
  // finished, and only then is reset. The reset lasts at least two cycles, so that the bound checkers
  // of the units see it through a sampling edge. After rst_n there is nothing to drain.
  reg [STATE_W-1:0] drain_state_q;
  reg [AGE_W-1:0] drain_age_q;  // cycles since the cycle after the last set, saturating
  reg drain_dp_rst_n_q;
  reg drain_armed_q;  // the request was off in the last cycle, so a new one drains first
  reg drain_reset_seen_q;  // the reset already held in the last cycle
  reg drain_ready_q;
  reg [STATE_W-1:0] drain_state_next;

  // A set that comes while an earlier one is still draining or resetting restarts the count, so the
  // input stays held until 259 cycles after the latest set, as for a set from idle.
  wire drain_set = drain_armed_q && !csr_dp_rst_n;
  wire drain_aged = drain_age_q == AGE_RESET_LAST;

  always @(*) begin
    drain_state_next = drain_state_q;
    case (drain_state_q)
      STATE_IDLE: begin
        if (drain_set) drain_state_next = STATE_DRAIN;
        else if (!csr_dp_rst_n) drain_state_next = STATE_RESET;
      end
      STATE_DRAIN: begin
        if (!drain_set && (drain_age_q == AGE_DRAIN_LAST)) drain_state_next = STATE_RESET;
      end
      default: begin
        if (csr_dp_rst_n && drain_reset_seen_q && drain_aged) drain_state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state_q      <= STATE_IDLE;
      drain_age_q        <= AGE_RESET_LAST;
      drain_dp_rst_n_q   <= 1'b0;
      drain_armed_q      <= 1'b0;
      drain_reset_seen_q <= 1'b0;
      drain_ready_q      <= 1'b0;
    end else begin
      drain_armed_q      <= csr_dp_rst_n;
      drain_state_q      <= drain_state_next;
      drain_reset_seen_q <= drain_state_q == STATE_RESET;
      drain_dp_rst_n_q   <= drain_state_next != STATE_RESET;
      drain_ready_q      <= (drain_state_next == STATE_IDLE) && csr_input_open_next;
      if (drain_set) begin
        drain_age_q <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      end else if (!drain_aged) begin
        drain_age_q <= drain_age_q + 1'b1;
      end
    end
  end

  assign drain_hold = !csr_dp_rst_n || (drain_state_q != STATE_IDLE);
  assign drain_dp_rst_n = drain_dp_rst_n_q;

  // INPUT READY
  // Ready is a flop on rst_n that takes the next values of ENABLE, DP_RESET and the drain state. It is
  // high in exactly the cycles where ENABLE and drain_dp_rst_n are high and drain_hold is low, so the
  // input never takes a beat while bnq_in is in reset.
  assign drain_ready = drain_ready_q;

endmodule

module bnq_rst_drain_formal (
    input logic clk,
    input logic rst_n,
    input logic csr_dp_rst_n,
    input logic csr_input_open_next,
    input logic drain_hold,
    input logic drain_dp_rst_n,
    input logic drain_ready,
    input logic [1:0] drain_state_q,
    input logic [8:0] drain_age_q,
    input logic       drain_reset_seen_q
);

  localparam logic [8:0] Drain = 9'd256;  // cycles the datapath runs on after CTRL.DP_RESET

  // RESET AT THE START
  // csr_dp_rst_n is a register of bnq_csr on the same reset, so it is low in the first cycle after it.
  logic live_q = 1'b0;
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    live_q  <= 1'b1;
    first_q <= !live_q;
  end

  // csr_input_open_next is high only when DP_RESET is clear after the write, so csr_dp_rst_n is high
  // in the cycle after it.
  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else open_q <= csr_input_open_next;
  end

  always_comb begin
    assume (rst_n == live_q);
    if (first_q) assume (!csr_dp_rst_n);
    if (open_q) assume (csr_dp_rst_n);
  end

  // DRAIN AFTER A REQUEST
  // A request counts from the first cycle in which csr_dp_rst_n is low after a cycle in which it was
  // high, and a later request restarts the count. A request that meets a running datapath drains it.
  logic request_q;
  logic running_q;  // the datapath ran when the latest request came
  logic [8:0] count_q;
  logic csr_q;
  logic hold_q;
  logic dp_q;

  wire request_start = csr_q && !csr_dp_rst_n;
  wire request_end = request_q && !dp_q && drain_dp_rst_n;
  wire [8:0] cycle = request_start ? 9'd0 : count_q;
  wire in_request = request_start || (request_q && !request_end);
  wire running = request_start ? drain_dp_rst_n : running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      running_q <= 1'b0;
      count_q   <= 9'd0;
      csr_q     <= 1'b0;
      hold_q    <= 1'b1;
      dp_q      <= 1'b0;
    end else begin
      csr_q  <= csr_dp_rst_n;
      hold_q <= drain_hold;
      dp_q   <= drain_dp_rst_n;
      if (request_start) begin
        request_q <= 1'b1;
        running_q <= drain_dp_rst_n;
        count_q   <= 9'd1;
      end else if (request_q) begin
        if (request_end) request_q <= 1'b0;
        if (count_q != 9'h1ff) count_q <= count_q + 9'd1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (live_q) begin
`ifdef DRAIN_TIME
      // The datapath runs for 256 cycles from the latest request, then is held in reset for at least two
      // cycles, and the input stays held until 259 cycles after that request.
      if (in_request && running && cycle < Drain) assert (drain_dp_rst_n && drain_hold);
      if (in_request && (cycle == Drain || cycle == Drain + 9'd1)) assert (!drain_dp_rst_n && drain_hold);
      if (in_request && cycle <= Drain + 9'd1) assert (drain_hold);
      // The proof is by induction, so it also proves where the sequence of the unit stands.
      if (in_request && cycle != 9'd0) assert (drain_age_q == ((cycle >= Drain + 9'd1) ? Drain + 9'd1 : cycle));
      if (in_request && running && cycle != 9'd0 && cycle < Drain) assert (drain_state_q == 2'd1);
      if (in_request && !running && cycle != 9'd0) assert (drain_state_q == 2'd2 && !drain_dp_rst_n);
      if (in_request && cycle >= Drain && !drain_dp_rst_n) assert (drain_state_q == 2'd2);
      if (in_request && cycle >= Drain + 9'd1 && !drain_dp_rst_n) assert (drain_reset_seen_q);
      if (in_request && cycle >= Drain && drain_dp_rst_n) assert (drain_state_q == 2'd0);
      if (request_q) assert (count_q != 9'd0);
      if (!in_request && !request_end) assert (drain_state_q != 2'd1);
      if (request_end) assert (count_q >= Drain + 9'd2);
      assert (drain_state_q != 2'd3);
`endif
`ifdef DRAIN_RULES
      // The rules that bnq_in and bnq_out take as given: no datapath reset outside a hold, and a hold that
      // ends only as the datapath reset ends.
      assert (drain_dp_rst_n || drain_hold);
      if (hold_q && !drain_hold) assert (drain_dp_rst_n && !dp_q);
      if (!csr_dp_rst_n) assert (drain_hold);
      // The ready flop is high in exactly the cycles where ENABLE and the datapath reset let the input
      // take a beat, so it never opens the input of a unit in reset.
      assert (drain_ready == (open_q && drain_dp_rst_n && !drain_hold));
      if (drain_ready) assert (drain_dp_rst_n && !drain_hold);
`endif
    end
  end

  // REACHABILITY
  // A request lasts until the datapath reset ends, so once one starts the proof meets every cycle count
  // above. The covers stop at the start, because the reset itself lies 256 cycles deep.
`ifdef DRAIN_REACH
  always_comb begin
    if (live_q) begin
      cover (in_request && cycle == 9'd8 && csr_dp_rst_n);
      cover (in_request && cycle == 9'd8 && !csr_dp_rst_n);
      cover (drain_ready);
    end
  end
`endif

endmodule

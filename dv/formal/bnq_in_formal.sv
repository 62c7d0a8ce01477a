module bnq_in_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tuser,
    input logic         drain_ready,
    input logic [180:0] csr_cfg0,
    input logic [180:0] csr_cfg1,
    input logic         csr_epoch,
    input logic [ 15:0] out_time,
    input logic         in_land,
    input logic         in_beat,
    input logic         in_overrun,
    input logic         in_stamp_valid,
    input logic [ 15:0] in_stamp,
    input logic         in_cut_valid_q,
    input logic         drain_hold,
    input logic         in_valid,
    input logic [  8:0] in_tag
);

  localparam int Ids = 16;
  localparam int Behind = 7;  // ids checked before a stamp
  localparam int StampLimit = 3;  // cycles between stamps while a beat waits

  localparam int TagPad = 0;
  localparam int TagEpoch = 1;
  localparam int TagBeat = 4;
  localparam int CutDelay = 3;  // cutter to the slot output

  // RESET AT THE START
  logic live_q = 1'b0;

  always_ff @(posedge clk) live_q <= 1'b1;

  // ENVIRONMENT
  // The arrival stamp is the arrival count, so a stamp names its beat. Both
  // settings sets hold still, and the epoch flips only at a landing. The
  // datapath reset comes from its drain: rst_n falls only while drain_hold is
  // high, and drain_hold falls only in the cycle in which rst_n rises. The
  // input is open only out of reset and out of the hold, as the ready flop of
  // the drain unit guarantees.
  logic [3:0] next_id_q;
  logic epoch_q = 1'b0;
  logic hold_q;
  logic rst_q;
  logic [180:0] cfg0_q;
  logic [180:0] cfg1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_id_q <= 4'd0;
    else if (in_beat) next_id_q <= next_id_q + 4'd1;
  end

  always_ff @(posedge clk) begin
    epoch_q <= epoch_q ^ in_land;
    hold_q  <= drain_hold;
    rst_q   <= rst_n;
    cfg0_q  <= csr_cfg0;
    cfg1_q  <= csr_cfg1;
  end

  always_comb begin
    if (!live_q) assume (!rst_n);
    assume (rst_n || drain_hold);
    assume (!drain_ready || (rst_n && !drain_hold));
    if (live_q && hold_q && !drain_hold) assume (rst_n && !rst_q);
    if (live_q) begin
      assume (out_time == {12'd0, next_id_q});
      assume (csr_epoch == epoch_q);
      assume (csr_cfg0 == cfg0_q);
      assume (csr_cfg1 == cfg1_q);
    end
  end

  // REFERENCE BUFFER
  // Beats kept and not yet stamped, by id. A full buffer always holds the
  // last kept beat in the waiting place, so a frame start that overruns
  // drops that beat. A hold cycle drops every beat not yet stamped.
  logic [Ids-1:0] open_q;
  logic [3:0] last_q;
  logic [2:0] stall_q;  // cycles without a stamp while a kept beat waits

  wire [3:0] stamp_id = in_stamp[3:0];
  wire keep = in_beat && (!in_overrun || s_axis_tuser);
  wire replace = in_beat && in_overrun && s_axis_tuser;

  logic [Ids-1:0] open_next;

  always_comb begin
    open_next = open_q;
    if (in_stamp_valid) open_next[stamp_id] = 1'b0;
    if (replace) open_next[last_q] = 1'b0;
    if (keep) open_next[next_id_q] = 1'b1;
    if (drain_hold) open_next = {Ids{1'b0}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= {Ids{1'b0}};
      last_q  <= 4'd0;
      stall_q <= 3'd0;
    end else begin
      open_q <= open_next;
      if (keep) last_q <= next_id_q;
      if (in_stamp_valid || open_q == {Ids{1'b0}} || drain_hold) stall_q <= 3'd0;
      else if (stall_q != 3'd7) stall_q <= stall_q + 3'd1;
    end
  end

  logic older;
  logic [2:0] open_count;

  always_comb begin
    older = 1'b0;
    for (int back = 1; back <= Behind; back++) begin
      older = older || open_q[4'(stamp_id-back)];
    end
    open_count = 3'd0;
    for (int id = 0; id < Ids; id++) open_count = open_count + 3'(open_q[id]);
  end

  // SLOTS OF A STAMPED BEAT
  // The first slot of a stamped beat leaves the cutter output three cycles
  // after its stamp, and the rest of its slots follow in the next cycles, in
  // a hold cycle as well.
  logic [CutDelay-1:0] stamp_pipe_q;
  logic [1:0] slots_left_q;

  wire [1:0] out_rate = in_tag[TagEpoch] ? csr_cfg1[1:0] : csr_cfg0[1:0];
  wire out_data = in_valid && !in_tag[TagPad];
  wire out_first = out_data && in_tag[TagBeat];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_pipe_q <= {CutDelay{1'b0}};
      slots_left_q <= 2'd0;
    end else begin
      stamp_pipe_q <= {stamp_pipe_q[CutDelay-2:0], in_stamp_valid};
      if (out_first) slots_left_q <= (out_rate == 2'd0) ? 2'd0 : (out_rate == 2'd1) ? 2'd1 : 2'd3;
      else if (slots_left_q != 2'd0) slots_left_q <= slots_left_q - 2'd1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (live_q && rst_n) begin
`ifdef IN_KEPT
      if (in_stamp_valid) assert (open_q[stamp_id] && in_stamp[15:4] == 12'd0);
`endif
`ifdef IN_ORDER
      if (in_stamp_valid) assert (!older);
`endif
`ifdef IN_TWO_BEATS
      assert (open_count + 3'(in_cut_valid_q && !in_stamp_valid) <= 3'd2);
`endif
`ifdef IN_PROGRESS
      assert (stall_q <= StampLimit);
`endif
`ifdef IN_DRAIN
      if (drain_hold) assert (!in_stamp_valid && !in_beat);
      assert (out_first == stamp_pipe_q[CutDelay-1]);
      if (slots_left_q != 2'd0) assert (out_data && !in_tag[TagBeat]);
`endif
    end
  end

  // REACHABILITY
`ifdef IN_REACH
  logic replaced_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) replaced_q <= 1'b0;
    else if (replace) replaced_q <= 1'b1;
  end

  always_comb begin
    if (live_q && rst_n) begin
      cover (replaced_q && in_stamp_valid && stamp_id == last_q);
      cover (in_beat && in_overrun && !s_axis_tuser);
      cover (stall_q == StampLimit);
      cover (drain_hold && slots_left_q != 2'd0);
      cover (hold_q && !drain_hold && open_q == {Ids{1'b0}} && in_beat);
    end
  end
`endif

endmodule

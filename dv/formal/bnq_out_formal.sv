module bnq_out_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [180:0] csr_cfg0,
    input logic [180:0] csr_cfg1,
    input logic         mlp_valid,
    input logic [  8:0] mlp_tag,
    input logic         in_stamp_valid,
    input logic [ 15:0] in_stamp,
    input logic         drain_hold,
    input logic [ 15:0] out_time,
    input logic         m_axis_tvalid,
    input logic         out_late,
    input logic         out_complete_s1,
    input logic [  7:0] out_write_ptr_q,
    input logic [  7:0] out_read_ptr_q,
    input logic         out_release,
    input logic [  7:0] out_stamp_write_ptr_q,
    input logic [  7:0] out_stamp_read_ptr_q,
    input logic [ 15:0] out_head_due,
    input logic         out_head_valid_q,
    input logic         out_valid_q,
    input logic         out_data_s1,
    input logic [  1:0] out_pos_q,
    input logic [  1:0] out_pos_s1,
    input logic [  1:0] out_last_pos_s1
);

  localparam int TagPad = 0;
  localparam int TagEpoch = 1;
  localparam int TagBeat = 4;
  localparam logic [15:0] Latency = 16'd128;
  localparam logic [15:0] StampAge = 16'd7;  // arrival to the cutter, at most
  localparam logic [7:0] Beats = 8'd128;  // beats from stamp to output, fewer than
  localparam logic [2:0] ReadyAge = 3'd2;  // cycles from the one after the last slot to the release

  // RESET AT THE START
  logic live_q = 1'b0;

  always_ff @(posedge clk) live_q <= 1'b1;

  // SLOTS OF ONE BEAT
  function automatic logic [2:0] beat_slots(input logic [1:0] rate);
    case (rate)
      2'd0: beat_slots = 3'd1;
      2'd1: beat_slots = 3'd2;
      default: beat_slots = 3'd4;
    endcase
  endfunction

  wire [1:0] rate0 = csr_cfg0[1:0];
  wire [1:0] rate1 = csr_cfg1[1:0];
  wire slot_epoch = mlp_tag[TagEpoch];
  wire data_slot = mlp_valid && !mlp_tag[TagPad];
  wire first_slot = data_slot && mlp_tag[TagBeat];
  wire [2:0] first_count = beat_slots(slot_epoch ? rate1 : rate0);

  // BEAT COUNTS
  // Counted from the reset: stamps, first slots, last slots and beats on m_axis. Beat n of each count
  // is the same beat, because bnq_in stamps beats and bnq_mlp passes their slots in arrival order.
  logic hold_q;
  logic rst_q;
  logic [1:0] rate0_q;
  logic [1:0] rate1_q;
  logic [3:0] since_q;  // cycles since the reset, saturating
  logic [15:0] last_stamp_q;
  logic stamped_q;
  logic [7:0] stamps_q;
  logic [7:0] firsts_q;
  logic [7:0] lasts_q;
  logic [7:0] leaves_q;
  logic open_q;
  logic open_epoch_q;
  logic [2:0] left_q;  // slots still to come in the open beat
  logic last_q;  // the last slot of a beat came in the cycle before
  logic [1:0] pos_q;  // place of the last data slot in its beat
  logic [2:0] count_q;  // slots of that beat
  logic held_q;  // a hold cycle since the reset

  wire last_slot = data_slot && (mlp_tag[TagBeat] ? first_count == 3'd1 : left_q == 3'd1);
  wire [15:0] stamp_age = out_time - in_stamp;

  always_ff @(posedge clk) begin
    hold_q  <= drain_hold;
    rst_q   <= rst_n;
    rate0_q <= rate0;
    rate1_q <= rate1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q      <= 4'd0;
      last_stamp_q <= 16'd0;
      stamped_q    <= 1'b0;
      stamps_q     <= 8'd0;
      firsts_q     <= 8'd0;
      lasts_q      <= 8'd0;
      leaves_q     <= 8'd0;
      open_q       <= 1'b0;
      open_epoch_q <= 1'b0;
      left_q       <= 3'd0;
      last_q       <= 1'b0;
      pos_q        <= 2'd0;
      count_q      <= 3'd1;
      held_q       <= 1'b0;
    end else begin
      if (drain_hold) held_q <= 1'b1;
      if (since_q != 4'hf) since_q <= since_q + 4'd1;
      if (in_stamp_valid) begin
        last_stamp_q <= in_stamp;
        stamped_q    <= 1'b1;
      end
      stamps_q <= stamps_q + 8'(in_stamp_valid);
      firsts_q <= firsts_q + 8'(first_slot);
      lasts_q  <= lasts_q + 8'(last_slot);
      leaves_q <= leaves_q + 8'(m_axis_tvalid);
      last_q   <= last_slot;
      if (first_slot) begin
        open_q       <= !last_slot;
        open_epoch_q <= slot_epoch;
        left_q       <= first_count - 3'd1;
        pos_q        <= 2'd0;
        count_q      <= first_count;
      end else if (data_slot) begin
        open_q <= !last_slot;
        left_q <= left_q - 3'd1;
        pos_q  <= pos_q + 2'd1;
      end
    end
  end

  // ENVIRONMENT
  // The datapath reset: rst_n falls only while drain_hold is high, and drain_hold falls only in the cycle
  // in which rst_n rises. Stamps come from bnq_in, the arrival time of beats that entered the cutter, in
  // arrival order and never in a hold cycle. Slots come from bnq_mlp, a beat's data slots one after another
  // in its epoch, the first with BEAT, and only for a beat already stamped. The set of a parity holds its
  // rate while a beat of that parity is open. The engine holds fewer than 128 beats from stamp to output,
  // as L = 128 at one beat per clock gives.
  always_comb begin
    if (!live_q) assume (!rst_n);
    assume (rst_n || drain_hold);
    if (live_q && hold_q && !drain_hold) assume (rst_n && !rst_q);
    assume (rate0 != 2'd3 && rate1 != 2'd3);
    if (live_q && open_q && !open_epoch_q) assume (rate0 == rate0_q);
    if (live_q && open_q && open_epoch_q) assume (rate1 == rate1_q);
    if (in_stamp_valid) begin
      assume (!drain_hold);
      assume (stamp_age <= StampAge && stamp_age <= 16'(since_q));
      assume (8'(stamps_q - leaves_q) < Beats);
      if (stamped_q) assume (16'(in_stamp - last_stamp_q - 16'd1) < 16'h8000);
    end
    if (first_slot) assume (!open_q && firsts_q != stamps_q);
    if (data_slot && !mlp_tag[TagBeat]) assume (open_q && slot_epoch == open_epoch_q);
  end

  // TRACKED BEAT
  // One stamped beat, chosen freely, is followed from its stamp to its release. Its number is the stamp
  // count when it is stamped, which is also its place in the stamp queue and in the release buffer.
  (* anyseq *) logic pick;

  logic tr_q;
  logic [15:0] tr_stamp_q;
  logic [7:0] tr_number_q;
  logic tr_started_q;
  logic tr_complete_q;
  logic [2:0] tr_age_q;  // cycles since the one after its last slot, saturating
  logic tr_released_q;

  wire tr_first = tr_q && first_slot && firsts_q == tr_number_q;
  wire tr_last = tr_q && last_slot && (tr_first || (tr_started_q && !tr_complete_q));
  wire tr_head = tr_q && !tr_released_q && out_stamp_read_ptr_q == tr_number_q;
  wire tr_release = tr_head && out_release;
  wire tr_leave = tr_q && tr_released_q && m_axis_tvalid;
  wire [15:0] tr_wait = out_time - tr_stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_q          <= 1'b0;
      tr_stamp_q    <= 16'd0;
      tr_number_q   <= 8'd0;
      tr_started_q  <= 1'b0;
      tr_complete_q <= 1'b0;
      tr_age_q      <= 3'd0;
      tr_released_q <= 1'b0;
    end else if (!tr_q) begin
      if (in_stamp_valid && pick) begin
        tr_q          <= 1'b1;
        tr_stamp_q    <= in_stamp;
        tr_number_q   <= stamps_q;
        tr_started_q  <= 1'b0;
        tr_complete_q <= 1'b0;
        tr_age_q      <= 3'd0;
        tr_released_q <= 1'b0;
      end
    end else begin
      if (tr_first) tr_started_q <= 1'b1;
      if (tr_last) tr_complete_q <= 1'b1;
      if (tr_complete_q && tr_age_q != 3'd7) tr_age_q <= tr_age_q + 3'd1;
      if (tr_release) tr_released_q <= 1'b1;
      if (tr_released_q) tr_q <= 1'b0;
    end
  end

  // STAMP QUEUE
  // The stamp queue is cut at its read port, so every entry reads as a free value except the tracked
  // beat's, which returns the release time written into it, as any array does. Every proof asserts that
  // no stamp overwrites a queued one, on which that rests.
  always_comb begin
    if (tr_head) assume (out_head_due == tr_stamp_q + Latency - 16'd1);
  end

  // INVARIANTS
  // The proofs are by induction, so every task also proves these relations between the counts above
  // and the queues.
  wire [7:0] queued = 8'(stamps_q - leaves_q);
  wire [7:0] released = out_stamp_read_ptr_q;

  always_comb begin
    if (live_q && rst_n) begin
      assert (queued <= Beats);
      assert (firsts_q == lasts_q + 8'(open_q));
      assert (8'(stamps_q - firsts_q) <= queued && 8'(lasts_q - leaves_q) <= queued);
      assert (8'(released - leaves_q) <= 8'(lasts_q - leaves_q));
      if (!held_q) assert (leaves_q == released - 8'(out_valid_q));
      assert (!out_valid_q || released != leaves_q);
      assert (out_write_ptr_q == lasts_q - 8'(last_q));
      assert (released == out_read_ptr_q - 8'(out_head_valid_q));
      assert (8'(out_read_ptr_q - released) <= 8'(out_write_ptr_q - released));
      assert (8'(out_write_ptr_q - released) <= queued);
      if (held_q) assert (drain_hold);
      if (open_q) assert (left_q == count_q - 3'd1 - 3'(pos_q) && left_q != 3'd0);
      else assert (3'(pos_q) == count_q - 3'd1);
      assert ((count_q == 3'd1 || count_q == 3'd2 || count_q == 3'd4) && 3'(pos_q) < count_q);
      if (open_q) assert (count_q == beat_slots(open_epoch_q ? rate1_q : rate0_q));
      if (!out_data_s1) assert (out_pos_q == pos_q);
      if (out_data_s1) assert (out_pos_s1 == pos_q && 3'(out_last_pos_s1) == count_q - 3'd1);
      if (tr_q && !tr_released_q) begin
        assert (8'(tr_number_q - released) < 8'(stamps_q - released));
        assert (tr_started_q == (8'(tr_number_q - released) < 8'(firsts_q - released)));
        assert (tr_complete_q == (8'(tr_number_q - released) < 8'(lasts_q - released)));
        if (!tr_complete_q) assert (tr_age_q == 3'd0);
        if (tr_complete_q && tr_age_q == 3'd0) assert (last_q && tr_number_q == lasts_q - 8'd1);
        if (tr_complete_q && tr_age_q != 3'd0) assert (8'(tr_number_q - released) < 8'(out_write_ptr_q - released));
      end
      if (tr_q && tr_released_q) assert (out_valid_q && tr_number_q == released - 8'd1);
    end
  end

  // PROPERTIES
  always_comb begin
    if (live_q && rst_n) begin
      assert (out_stamp_write_ptr_q == stamps_q);
      if (in_stamp_valid) assert (8'(out_stamp_write_ptr_q - out_stamp_read_ptr_q) < Beats || out_release);
`ifdef OUT_ASSEMBLE
      // A beat is written into the release buffer in the cycle after its last slot, and only then.
      assert (out_complete_s1 == last_q);
      assert (out_write_ptr_q == lasts_q - 8'(last_q));
`endif
`ifdef OUT_ONCE
      // Each beat is read from the release buffer and released with its own stamp, once, in order, and
      // never before it is complete or after a later beat has overwritten it.
      if (out_complete_s1) assert (8'(out_write_ptr_q - out_read_ptr_q) < Beats);
      if (out_release) assert (out_stamp_read_ptr_q == out_read_ptr_q - 8'd1);
      if (m_axis_tvalid) assert (leaves_q != lasts_q);
      if (tr_release) assert (tr_complete_q);
`endif
`ifdef OUT_TIME
      // Never before its release time, and late exactly when after it.
      if (tr_leave) assert (tr_wait >= Latency && out_late == (tr_wait != Latency));
`endif
`ifdef OUT_DUE
      // Released at its time if complete three cycles before and the beats ahead have left, else as soon
      // as that holds. Only lateness below 2^15 cycles is covered, because the stamps wrap.
      if (tr_head && tr_complete_q && tr_age_q >= ReadyAge && tr_wait >= Latency - 16'd1 &&
          16'(tr_wait - Latency + 16'd1) < 16'h8000)
        assert (out_release);
`endif
`ifdef OUT_HOLD
      if (drain_hold) assert (!m_axis_tvalid && !out_late);
`endif
    end
  end

  // REACHABILITY
  // A beat leaves at least 128 cycles after its stamp, deeper than these covers reach in the time of a
  // run, so the covers stop at the tracked beat's release conditions.
`ifdef OUT_REACH
  logic reset_seen_q = 1'b0;
  logic change_seen_q;
  logic [2:0] tr_count_q;

  always_ff @(posedge clk) if (live_q && !rst_n) reset_seen_q <= 1'b1;

  always_ff @(posedge clk) if (tr_first) tr_count_q <= first_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) change_seen_q <= 1'b0;
    else if (first_slot && open_epoch_q != slot_epoch && (slot_epoch ? rate1 : rate0) == 2'd2) change_seen_q <= 1'b1;
  end

  always_comb begin
    if (live_q && rst_n) begin
      cover (tr_complete_q && change_seen_q && tr_count_q == 3'd4);
      cover (tr_complete_q && reset_seen_q);
      cover (tr_complete_q && tr_age_q >= ReadyAge && out_stamp_read_ptr_q != tr_number_q);
      cover (tr_q && !tr_released_q && drain_hold);
    end
  end
`endif

endmodule

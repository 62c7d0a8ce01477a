module bnq_in_chk (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tuser,
    csr_land_ok,
    in_land,
    in_valid,
    in_tag,
    in_stamp_valid,
    in_beat,
    in_overrun,
    in_short,
    in_cut_valid_q,
    in_wait_valid_q,
    in_pad,
    in_pads_q,
    drain_hold
);

  `include "bnq_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic s_axis_tuser;
  input logic csr_land_ok;
  input logic in_land;
  input logic in_valid;
  input logic [BNQ_TAG_W-1:0] in_tag;
  input logic in_stamp_valid;
  input logic in_beat;
  input logic in_overrun;
  input logic in_short;
  input logic in_cut_valid_q;
  input logic in_wait_valid_q;
  input logic in_pad;
  input logic [5:0] in_pads_q;
  input logic drain_hold;  // the datapath reset drops beats on purpose, so the checks pause

  localparam int TagPad = 0;
  localparam int TagSof = 3;
  localparam int TagBeat = 4;
  localparam int TagLast = 5;
  localparam int TagEstart = 6;
  localparam int TagSstart = 7;
  localparam logic [5:0] Pads = 6'd40;

  // KNOWN CONTROLS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) !$isunknown(
      {s_axis_tready, in_valid, in_stamp_valid, in_beat, in_overrun, in_short, in_land}
  ))
  else $error("bnq_in: unknown control output");

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) in_valid |-> !$isunknown(in_tag))
  else $error("bnq_in: unknown tag on a valid slot");

  // BUFFER PLACES
  a_wait_behind_cutter :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) in_wait_valid_q |-> in_cut_valid_q)
  else $error("bnq_in: a beat waits while the cutter is empty");

  a_overrun_only_full :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold)
      in_overrun |-> in_beat && in_cut_valid_q && in_wait_valid_q)
  else $error("bnq_in: overrun without two occupied places");

  a_full_overruns :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) in_beat && in_wait_valid_q |-> in_overrun)
  else $error("bnq_in: a beat met two occupied places without an overrun");

  a_beat_is_transfer :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) in_beat == (s_axis_tvalid && s_axis_tready))
  else $error("bnq_in: in_beat differs from the input transfer");

  // LANDING
  a_land_cause :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold)
      in_land |-> in_beat && s_axis_tuser && csr_land_ok)
  else $error("bnq_in: landing without a frame-start beat and csr_land_ok");

  // ONE SLOT PER CLOCK
  // The cutter emits a slot in every cycle it holds a beat, and each beat starts with a BEAT slot.
  a_cut_emits :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold)
      in_cut_valid_q |-> ##3 in_valid && !in_tag[TagPad])
  else $error("bnq_in: a cutter cycle gave no data slot");

  a_stamp_is_beat :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold)
      in_stamp_valid |-> ##3 in_valid && in_tag[TagBeat])
  else $error("bnq_in: a stamp without a BEAT slot three cycles later");

  a_beat_has_stamp :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) in_valid && in_tag[TagBeat] |-> $past(
      in_stamp_valid, 3
  ))
  else $error("bnq_in: a BEAT slot without a stamp");

  // ARRIVAL TO FIRST SLOT
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold)
      in_beat && !in_cut_valid_q |-> ##4 in_valid && in_tag[TagBeat])
  else $error("bnq_in: first slot of a beat into an empty buffer not after 4 cycles");

  // PADS
  a_pad_tag :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold)
      in_valid && in_tag[TagPad] |->
      !in_tag[TagSof] && !in_tag[TagBeat] && !in_tag[TagLast] && !in_tag[TagEstart] && !in_tag[TagSstart])
  else $error("bnq_in: a pad slot carries beat flags");

  a_pad_count :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) in_pads_q <= Pads)
  else $error("bnq_in: more than %0d pads pending", Pads);

  a_pad_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold)
      in_valid && in_tag[TagLast] |-> !in_tag[TagPad])
  else $error("bnq_in: LAST on a pad slot");

  a_pad_idle_cutter :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) in_pad |-> !in_cut_valid_q)
  else $error("bnq_in: pad while the cutter holds a beat");

endmodule

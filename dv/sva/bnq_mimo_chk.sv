module bnq_mimo_chk (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    in_valid,
    mimo_take,
    mimo_take_tag,
    mimo_valid,
    mimo_tag,
    mimo_data,
    mimo_sat,
    mimo_pend_q
);

  `include "bnq_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [180:0] csr_cfg0;
  input logic [180:0] csr_cfg1;
  input logic in_valid;
  input logic mimo_take;
  input logic [BNQ_TAG_W-1:0] mimo_take_tag;
  input logic mimo_valid;
  input logic [BNQ_TAG_W-1:0] mimo_tag;
  input logic [191:0] mimo_data;
  input logic [5:0] mimo_sat;
  input logic [1:0] mimo_pend_q;

  localparam int TagPad = 0;
  localparam int TagEpoch = 1;
  localparam int CfgRate = 0;
  localparam int TakeToOutput = 6;
  localparam int MaxWaiting = 3;

  // KNOWN CONTROLS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, mimo_take, mimo_valid}
  ))
  else $error("bnq_mimo: unknown valid or take");

  a_take_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) mimo_take |-> !$isunknown(mimo_take_tag))
  else $error("bnq_mimo: unknown tag on a take");

  a_out_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) mimo_valid |-> !$isunknown(
      {mimo_tag, mimo_sat}
  ))
  else $error("bnq_mimo: unknown tag on an output slot");

  // ONE TAKE PER INPUT SLOT, IN ORDER
  // Slots that arrived and were not taken, counted here independently of the design.
  int waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting <= 0;
    else waiting <= waiting + int'(in_valid) - int'(mimo_take);
  end

  a_take_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) mimo_take |-> (waiting + int'(in_valid) > 0))
  else $error("bnq_mimo: take without a waiting slot");

  a_waiting_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waiting <= MaxWaiting)
  else $error("bnq_mimo: %0d slots wait for their look-ahead", waiting);

  a_pend_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(mimo_pend_q) == waiting)
  else $error("bnq_mimo: pending count %0d, %0d slots waiting", mimo_pend_q, waiting);

  // ONE OUTPUT PER TAKE, A FIXED DISTANCE LATER, TAG UNCHANGED
  a_output_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      mimo_take |-> ##TakeToOutput (mimo_valid && mimo_tag == $past(
      mimo_take_tag, TakeToOutput
  )))
  else $error("bnq_mimo: no output slot %0d cycles after a take", TakeToOutput);

  a_output_has_take :
  assert property (@(posedge clk) disable iff (!rst_n) mimo_valid |-> $past(
      mimo_take, TakeToOutput
  ))
  else $error("bnq_mimo: output slot without a take");

  // PADS AND UNUSED LANES ARE ZERO
  logic [1:0] out_rate;
  assign out_rate = mimo_tag[TagEpoch] ? csr_cfg1[CfgRate+:2] : csr_cfg0[CfgRate+:2];

  a_pad_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      mimo_valid && mimo_tag[TagPad] |-> (mimo_data == '0) && (mimo_sat == '0))
  else $error("bnq_mimo: pad with data or clipped values");

  a_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      mimo_valid && (out_rate == 2'd1) |-> mimo_data[191:96] == '0)
  else $error("bnq_mimo: lanes 2 and 3 not zero in mode 2");

  a_lanes_zero_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      mimo_valid && (out_rate == 2'd2) |-> mimo_data[191:48] == '0)
  else $error("bnq_mimo: lanes 1 to 3 not zero in mode 1");

  a_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mimo_sat <= 6'd16)
  else $error("bnq_mimo: %0d clipped values reported", mimo_sat);

  a_sat_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !mimo_valid |-> mimo_sat == '0)
  else $error("bnq_mimo: clipped values reported without an output slot");

endmodule

module bnq_cpr_chk (
    clk,
    rst_n,
    rate_cfg0,
    rate_cfg1,
    mimo_valid,
    mimo_tag,
    cpr_valid,
    cpr_tag,
    cpr_data,
    cpr_slip,
    cpr_fb_valid,
    cpr_fb_tag,
    cpr_fb_ref,
    cpr_sat_nco,
    cpr_sat_out,
    cpr_sat_loop,
    rel_fill_q,
    rel_go,
    rel_start,
    rel_pad,
    rel_in_ok,
    rel_id,
    last_key,
    fd_upd_valid,
    fd_upd_gen,
    nco_gen_q,
    nco_queue_valid_q,
    nco_apply,
    nco_block_start,
    nco_head_src,
    nco_blk_num
);

  `include "bnq_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [1:0] rate_cfg0;
  input logic [1:0] rate_cfg1;
  input logic mimo_valid;
  input logic [BNQ_TAG_W-1:0] mimo_tag;
  input logic cpr_valid;
  input logic [BNQ_TAG_W-1:0] cpr_tag;
  input logic [191:0] cpr_data;
  input logic [1:0] cpr_slip;
  input logic cpr_fb_valid;
  input logic [BNQ_TAG_W-1:0] cpr_fb_tag;
  input logic [47:0] cpr_fb_ref;
  input logic [5:0] cpr_sat_nco;
  input logic [5:0] cpr_sat_out;
  input logic [5:0] cpr_sat_loop;
  input logic [7:0] rel_fill_q;
  input logic rel_go;
  input logic rel_start;
  input logic rel_pad;
  input logic rel_in_ok;
  input logic [2:0] rel_id;
  input logic [3:0] last_key;  // pad flag and segment of the slot that entered last
  input logic fd_upd_valid;
  input logic fd_upd_gen;
  input logic nco_gen_q;
  input logic [1:0] nco_queue_valid_q;
  input logic nco_apply;
  input logic nco_block_start;
  input logic [1:0] nco_head_src;
  input logic [1:0] nco_blk_num;

  localparam int TagPad = 0;
  localparam int TagEpoch = 1;
  localparam logic [7:0] FillMax = 8'd96;  // history positions the window may hold with the leave read still intact
  localparam int Depth = 256;

  // KNOWN CONTROLS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({cpr_valid, cpr_fb_valid}))
  else $error("bnq_cpr: unknown valid");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_valid |-> !$isunknown(
      {cpr_tag, cpr_slip, cpr_data}
  ))
  else $error("bnq_cpr: unknown tag, slip or data on an output slot");

  a_fb_known :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_fb_valid |-> !$isunknown(
      {cpr_fb_tag, cpr_fb_ref}
  ))
  else $error("bnq_cpr: unknown feedback");

  a_sat_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cpr_sat_nco, cpr_sat_out, cpr_sat_loop}
  ))
  else $error("bnq_cpr: unknown clip count");

  // SLOT ORDER
  // Every input slot leaves once on the output and once on the feedback, in order and with its tag.
  logic [BNQ_TAG_W-1:0] tag_fifo[Depth];
  int unsigned wr_count;
  int unsigned out_count;
  int unsigned fb_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count  <= 0;
      out_count <= 0;
      fb_count  <= 0;
    end else begin
      if (mimo_valid) begin
        tag_fifo[wr_count%Depth] <= mimo_tag;
        wr_count <= wr_count + 1;
      end
      if (cpr_valid) out_count <= out_count + 1;
      if (cpr_fb_valid) fb_count <= fb_count + 1;
    end
  end

  a_out_has_input :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_valid |-> out_count < wr_count)
  else $error("bnq_cpr: output slot without an input slot");

  a_out_tag :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_valid |-> cpr_tag == tag_fifo[out_count%Depth])
  else $error("bnq_cpr: output tag out of order");

  a_fb_after_out :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_fb_valid |-> fb_count < out_count)
  else $error("bnq_cpr: feedback ahead of its output slot");

  a_fb_tag :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_fb_valid |-> cpr_fb_tag == tag_fifo[fb_count%Depth])
  else $error("bnq_cpr: feedback tag out of order");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count - fb_count < Depth)
  else $error("bnq_cpr: more slots in flight than the checker holds");

  // PADS AND UNUSED LANES
  a_pad_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpr_valid && cpr_tag[TagPad] |-> cpr_data == '0 && cpr_slip == 2'b00)
  else $error("bnq_cpr: a pad left with data or a slip");

  a_pad_fb_zero :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_fb_valid && cpr_fb_tag[TagPad] |-> cpr_fb_ref == '0)
  else $error("bnq_cpr: a pad fed back a reference");

  a_sat_out_data :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_sat_out != '0 |-> cpr_valid && !cpr_tag[TagPad])
  else $error("bnq_cpr: output clips without a data slot");

  logic [1:0] out_rate;
  assign out_rate = cpr_tag[TagEpoch] ? rate_cfg1 : rate_cfg0;

  a_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpr_valid && out_rate != 2'd0 |-> cpr_data[191:96] == '0 && (out_rate == 2'd1 || cpr_data[95:48] == '0))
  else $error("bnq_cpr: lane past the mode width is not zero");

  // WINDOW HISTORY
  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rel_fill_q <= FillMax)
  else $error("bnq_cpr: window history holds %0d positions", rel_fill_q);

  // Only the datapath reset ends a segment before its first window is complete. Its pads close it, and no
  // data slot may enter after them, because the window of such a segment is the sum held for its first slot.
  a_first_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_go && rel_start && !rel_pad && !rel_in_ok |-> last_key == {1'b1, rel_id})
  else $error("bnq_cpr: a segment is released before its first window is complete, and not after pads alone");

  // FREQUENCY LOOP
  a_update_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_upd_valid && fd_upd_gen == nco_gen_q |-> nco_queue_valid_q != 2'b11 || nco_apply)
  else $error("bnq_cpr: a loop update arrived with the update queue full");

  // The update of block b lands on block b+2, never later.
  a_update_on_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      nco_block_start && nco_queue_valid_q[0] |-> nco_head_src == nco_blk_num - 2'd2 || nco_head_src == nco_blk_num - 2'd1)
  else $error("bnq_cpr: a loop update missed its block");

endmodule

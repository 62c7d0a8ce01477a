module bnq_mlp_chk (
    clk,
    rst_n,
    cpr_valid,
    mlp_emit,
    mlp_emit_live,
    mlp_reload,
    mlp_window_count,
    mlp_rl_state_q,
    mlp_loaded_q,
    mlp_load_req,
    wmem_load_valid,
    wmem_load_busy,
    mlp_live_pipe,
    mlp_valid,
    mlp_tag,
    mlp_corr,
    mlp_nocorr,
    mlp_done,
    mlp_loaded,
    mlp_bank,
    mlp_sat_in,
    mlp_sat_hid,
    mlp_sat_out,
    mlp_shape_q,
    mlp_shape_next
);

  `include "bnq_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic cpr_valid;
  input logic mlp_emit;
  input logic mlp_emit_live;
  input logic mlp_reload;
  input logic [2:0] mlp_window_count;
  input logic [1:0] mlp_rl_state_q;
  input logic mlp_loaded_q;
  input logic mlp_load_req;
  input logic wmem_load_valid;
  input logic wmem_load_busy;
  input logic [40:0] mlp_live_pipe;
  input logic mlp_valid;
  input logic [BNQ_TAG_W-1:0] mlp_tag;
  input logic [191:0] mlp_corr;
  input logic mlp_nocorr;
  input logic mlp_done;
  input logic mlp_loaded;
  input logic mlp_bank;
  input logic [5:0] mlp_sat_in;
  input logic [BNQ_HID_CNT_W-1:0] mlp_sat_hid;
  input logic [BNQ_MLP_OUT_CNT_W-1:0] mlp_sat_out;
  input logic [BNQ_SHP_INSH-1:0] mlp_shape_q;
  input logic [BNQ_SHP_INSH-1:0] mlp_shape_next;  // the array decodes its layer settings from it

  localparam int Delay = 42;
  localparam int Depth = 5;
  localparam int StoreDepth = 64;
  localparam logic [1:0] RlIdle = 2'd0;
  localparam logic [1:0] RlRequest = 2'd2;
  localparam logic [1:0] RlStream = 2'd3;

  // KNOWN CONTROLS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mlp_valid, mlp_load_req, mlp_loaded, mlp_bank, mlp_emit, mlp_sat_hid, mlp_sat_out}
  ))
  else $error("bnq_mlp: unknown control output");

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_valid |-> !$isunknown(
      {mlp_tag, mlp_nocorr, mlp_done, mlp_sat_in}
  ))
  else $error("bnq_mlp: unknown tag or flag on a valid slot");

  // ONE OUTPUT SLOT PER INPUT SLOT
  int in_flight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= 0;
    else in_flight <= in_flight + int'(cpr_valid) - int'(mlp_valid);
  end

  a_no_extra_output :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_valid |-> (in_flight > 0) || cpr_valid)
  else $error("bnq_mlp: output slot without an input slot");

  a_store_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight < StoreDepth)
  else $error("bnq_mlp: more slots in flight than the linear-symbol store holds");

  // LOOK-AHEAD QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_window_count <= Depth)
  else $error("bnq_mlp: look-ahead queue over its depth");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_valid && (mlp_window_count == Depth) |-> mlp_emit)
  else $error("bnq_mlp: slot arrives at a full look-ahead queue");

  // FIXED DELAY
  a_fixed_delay :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_emit |-> ##Delay mlp_valid)
  else $error("bnq_mlp: slot did not leave %0d cycles after it was taken", Delay);

  a_no_stray_output :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_valid |-> $past(mlp_emit, Delay))
  else $error("bnq_mlp: output slot that was not taken %0d cycles earlier", Delay);

  // RELOAD
  a_reload_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_reload |-> mlp_rl_state_q == RlIdle)
  else $error("bnq_mlp: reload decided while another is in progress");

  a_request_free :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_load_req |-> $past(
      mlp_rl_state_q == RlRequest && !wmem_load_busy
  ))
  else $error("bnq_mlp: load requested outside the request state or while the streamer is busy");

  a_live_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_emit_live |-> mlp_loaded_q && (mlp_rl_state_q == RlIdle))
  else $error("bnq_mlp: slot with a correction taken before the network is loaded");

  a_load_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      wmem_load_valid && (mlp_rl_state_q == RlStream) |-> (mlp_live_pipe == '0) && !mlp_emit_live)
  else $error("bnq_mlp: weights written while a slot with a correction is in the array");

  // OUTPUT FLAGS
  a_nocorr_zero :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_valid && mlp_nocorr |-> (mlp_corr == '0) && (mlp_sat_in == '0))
  else $error("bnq_mlp: correction or input clips on a slot without correction");

  a_shape_next :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 mlp_shape_q == $past(mlp_shape_next))
  else $error("bnq_mlp: the shape register did not take the next shape given to the array");

  a_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_done |-> mlp_valid && !mlp_tag[0])
  else $error("bnq_mlp: done outside a data slot");

endmodule

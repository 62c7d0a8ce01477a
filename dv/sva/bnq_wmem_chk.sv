module bnq_wmem_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       dp_rst_n,
    input logic       csr_wm_req,
    input logic       wm_ack,
    input logic       mlp_load_req,
    input logic       wmem_load_valid,
    input logic [5:0] wmem_load_addr,
    input logic       wmem_load_busy,
    input logic [1:0] wmem_op_state_q,
    input logic       wmem_op_bank_q,
    input logic       wmem_op_issue,
    input logic       wmem_ld_read,
    input logic       wmem_ld_bank_q,
    input logic       wmem_ld_start
);

  localparam logic [1:0] OpIdle = 2'd0;
  localparam logic [1:0] OpData = 2'd2;
  localparam logic [5:0] LastWord = 6'd63;
  localparam int StartLimit = 3;

  // KNOWN CONTROLS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wm_ack, wmem_load_valid, wmem_load_busy, wmem_op_state_q}
  ))
  else $error("bnq_wmem: unknown control output");

  a_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) wmem_load_valid |-> !$isunknown(
      wmem_load_addr
  ))
  else $error("bnq_wmem: unknown load address");

  // REGISTER PORT HANDSHAKE
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) csr_wm_req |-> wmem_op_state_q == OpIdle)
  else $error("bnq_wmem: register request while another is in progress");

  a_ack_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) wm_ack |-> $past(wmem_op_state_q == OpData))
  else $error("bnq_wmem: answer without an access");

  a_data_then_ack :
  assert property (@(posedge clk) disable iff (!rst_n) wmem_op_state_q == OpData |=> wm_ack)
  else $error("bnq_wmem: access finished without an answer");

  // ONE USER PER BANK PORT
  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
      wmem_op_issue |-> !(wmem_ld_read && (wmem_ld_bank_q == wmem_op_bank_q)))
  else $error("bnq_wmem: register access and reload use one bank port together");

  a_write_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wmem_op_state_q == OpData) |-> !(wmem_ld_read && (wmem_ld_bank_q == wmem_op_bank_q)))
  else $error("bnq_wmem: reload reads a bank during its read-modify-write");

  // RELOAD STREAM
  // A datapath reset abandons the stream, so each check starts only in a cycle with it released.
  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_rst_n && wmem_load_valid && (wmem_load_addr != LastWord) && !mlp_load_req |=>
      wmem_load_valid && (wmem_load_addr == $past(
      wmem_load_addr
  ) + 6'd1))
  else $error("bnq_wmem: reload words not consecutive");

  a_stream_first :
  assert property (@(posedge clk) disable iff (!rst_n) wmem_load_valid && !$past(
      wmem_load_valid
  ) |-> wmem_load_addr == 6'd0)
  else $error("bnq_wmem: reload does not start at word 0");

  a_busy_cover :
  assert property (@(posedge clk) disable iff (!rst_n) wmem_load_valid |-> wmem_load_busy)
  else $error("bnq_wmem: load word outside the busy time");

  // A request starts streaming within a few cycles, a register write finishing first at most.
  int start_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_wait <= 0;
    else if (!dp_rst_n) start_wait <= 0;
    else if (mlp_load_req || (start_wait > 0 && !wmem_ld_start)) start_wait <= start_wait + 1;
    else start_wait <= 0;
  end

  a_start_soon :
  assert property (@(posedge clk) disable iff (!rst_n) start_wait <= StartLimit)
  else $error("bnq_wmem: reload request not started within %0d cycles", StartLimit);

endmodule

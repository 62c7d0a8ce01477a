module bnq_csr_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          psel,
    input logic          penable,
    input logic          pready,
    input logic          pslverr,
    input logic          irq,
    input logic [   9:0] csr_err_q,
    input logic [   9:0] csr_irq_en_q,
    input logic [ 180:0] csr_cfg0,
    input logic [ 180:0] csr_cfg1,
    input logic [1439:0] csr_taps0,
    input logic [1439:0] csr_taps1,
    input logic          csr_dp_rst_n,
    input logic          csr_epoch,
    input logic          csr_land_ok,
    input logic          csr_busy,
    input logic          csr_accept,
    input logic          csr_cnt_clear,
    input logic          csr_wm_req,
    input logic          wm_ack,
    input logic          in_land,
    input logic          drain_hold,
    input logic          csr_ctrl_dp_reset_q,
    input logic          csr_ctrl_dp_reset_next,
    input logic          csr_dp_status
);

  logic wm_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_outstanding <= 1'b0;
    end else if (csr_wm_req) begin
      wm_outstanding <= 1'b1;
    end else if (wm_ack) begin
      wm_outstanding <= 1'b0;
    end
  end

  // APB HANDSHAKE
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("bnq_csr: pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("bnq_csr: pslverr without pready");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pready, pslverr, irq, csr_epoch, csr_land_ok, csr_dp_rst_n, csr_wm_req}
  ))
  else $error("bnq_csr: X on a control output");

  // From a random start the flops see a reset that is low from time 0 only at
  // the first edge, so the check needs one earlier edge inside the reset.
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !csr_dp_rst_n)
  else $error("bnq_csr: pready or the datapath reset released during reset");

  // WEIGHT BANK REQUESTS
  a_wm_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_wm_req |=> !csr_wm_req)
  else $error("bnq_csr: csr_wm_req longer than one cycle");

  a_wm_req_single :
  assert property (@(posedge clk) disable iff (!rst_n) csr_wm_req |-> !wm_outstanding)
  else $error("bnq_csr: second bank request before the answer");

  a_wm_ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wm_ack |-> wm_outstanding)
  else $error("bnq_csr: wm_ack without a request");

  // EPOCHS
  a_land_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) in_land |-> csr_land_ok)
  else $error("bnq_csr: in_land while no landing is allowed");

  a_epoch_flip :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(csr_epoch) |-> $past(in_land))
  else $error("bnq_csr: csr_epoch changed without in_land");

  a_land_ok_busy :
  assert property (@(posedge clk) disable iff (!rst_n) csr_land_ok |-> csr_busy)
  else $error("bnq_csr: csr_land_ok without a pending commit");

  // A set changes only at acceptance, which needs BUSY low.
  a_cfg0_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      csr_cfg0
  ) |-> $past(
      !csr_busy
  ) && csr_epoch)
  else $error("bnq_csr: settings set 0 changed while in use");

  a_cfg1_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      csr_cfg1
  ) |-> $past(
      !csr_busy
  ) && !csr_epoch)
  else $error("bnq_csr: settings set 1 changed while in use");

  a_taps0_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      csr_taps0
  ) |-> $past(
      csr_accept
  ) && csr_epoch)
  else $error("bnq_csr: taps of settings set 0 changed without a commit for that set");

  a_taps1_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      csr_taps1
  ) |-> $past(
      csr_accept
  ) && !csr_epoch)
  else $error("bnq_csr: taps of settings set 1 changed without a commit for that set");

  // CONTROL OUTPUTS
  a_cnt_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cnt_clear |=> !csr_cnt_clear)
  else $error("bnq_csr: csr_cnt_clear longer than one cycle");

  // DATAPATH RESET STATUS
  // STATUS.DP_RESET is up exactly from the cycle after the setting write until the drain lets the
  // input go.
  a_dp_status_input_held :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dp_status |-> drain_hold)
  else $error("bnq_csr: STATUS.DP_RESET while the input is free");

  a_dp_status_after_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_ctrl_dp_reset_next && !csr_ctrl_dp_reset_q |=> csr_dp_status)
  else $error("bnq_csr: STATUS.DP_RESET low in the cycle after the write that sets DP_RESET");

  a_dp_status_with_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ctrl_dp_reset_q |-> csr_dp_status)
  else $error("bnq_csr: STATUS.DP_RESET low while CTRL.DP_RESET is set");

  a_dp_status_until_free :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dp_status |=> csr_dp_status || !drain_hold)
  else $error("bnq_csr: STATUS.DP_RESET fell while the input is still held");

  a_dp_status_rise_on_set :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      csr_dp_status
  ) |-> $past(
      csr_ctrl_dp_reset_next && !csr_ctrl_dp_reset_q
  ))
  else $error("bnq_csr: STATUS.DP_RESET rose without a write that sets DP_RESET");

  // Slots of the old parity can still run until STATUS.DP_RESET falls, so BUSY must not fall before.
  a_busy_kept_in_dp_reset :
  assert property (@(posedge clk) disable iff (!rst_n) csr_busy && csr_dp_status |=> csr_busy || !csr_dp_status)
  else $error("bnq_csr: STATUS.BUSY fell while STATUS.DP_RESET is still 1");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(csr_err_q & csr_irq_en_q))
  else $error("bnq_csr: irq does not follow ERR and IRQ_EN");

endmodule

module bnq_adapt_switch_chk (
    input logic clk,
    input logic rst_n,
    input logic switch_valid_s5,
    input logic switch_load_s5,
    input logic switch_dd_en_s5,
    input logic switch_eval_s5,
    input logic switch_dd_slot_s5,
    input logic switch_dd_mode
);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {switch_dd_mode, switch_dd_slot_s5}
  ))
  else $error("bnq_adapt_switch: unknown mode");

  // DD mode is left only at a restart and entered only at an evaluated block end.
  a_leave :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      switch_dd_mode
  ) |-> $past(
      switch_valid_s5 && switch_load_s5
  ))
  else $error("bnq_adapt_switch: DD mode left without a restart");

  a_enter :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      switch_dd_mode
  ) |-> $past(
      switch_eval_s5
  ))
  else $error("bnq_adapt_switch: DD mode entered away from a block end");

  // A slot takes the DD error only with DD.EN in its epoch.
  a_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) switch_dd_slot_s5 |-> switch_dd_en_s5)
  else $error("bnq_adapt_switch: DD error in an epoch without DD.EN");

endmodule

module bnq_tc_ctrl_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tc_play_busy,
    input logic        tc_capt_busy,
    input logic        tc_run_start,
    input logic        tc_run_abort,
    input logic [11:0] tc_len,
    input logic [ 7:0] tc_loops,
    input logic [ 1:0] tc_rate,
    input logic        tc_capture,
    input logic        tc_compare,
    input logic [15:0] tc_skip,
    input logic [ 3:0] tc_slice_shift,
    input logic [ 1:0] tc_slice_fmt
);

  // KNOWN CONTROLS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tc_play_busy, tc_capt_busy, tc_run_start, tc_run_abort}
  ))
  else $error("bnq_tc_ctrl: unknown control output");

  // RUN EVENTS
  a_start_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) tc_run_start |-> tc_play_busy)
  else $error("bnq_tc_ctrl: run start outside a run");

  a_abort_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) tc_run_abort |-> tc_play_busy)
  else $error("bnq_tc_ctrl: abort outside a run");

  a_capture_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tc_capt_busy |-> tc_play_busy)
  else $error("bnq_tc_ctrl: capture memory in use without a run");

  // SETTINGS OF A RUN
  a_settings_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_run_start |-> tc_len >= 16 && tc_len <= 2048 && tc_loops != 0 && tc_rate != 2'd3 &&
      !(tc_capture && tc_compare) &&
      (!tc_compare || (tc_slice_shift >= 1 && tc_slice_shift <= 8 && tc_slice_fmt != 2'd3)))
  else $error("bnq_tc_ctrl: run started with illegal settings");

  a_settings_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_play_busy && $past(tc_play_busy) |->
      $stable({tc_len, tc_loops, tc_rate, tc_capture, tc_compare, tc_skip, tc_slice_shift,
               tc_slice_fmt}))
  else $error("bnq_tc_ctrl: settings changed during a run");

endmodule

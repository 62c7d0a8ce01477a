module bnq_tc_ctrl_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tc_engine_tready,
    input logic [ 1:0] tc_mode_rate,
    input logic        tc_play_busy,
    input logic        tc_capt_busy,
    input logic        tc_run_start,
    input logic        tc_run_abort,
    input logic        tc_live,
    input logic        tc_abort_write,
    input logic        tc_aborted_q,
    input logic        tc_rate_change_q,
    input logic [11:0] tc_len,
    input logic [ 7:0] tc_loops,
    input logic [ 1:0] tc_rate,
    input logic        tc_capture,
    input logic        tc_compare,
    input logic [15:0] tc_skip,
    input logic [ 3:0] tc_slice_shift,
    input logic [ 1:0] tc_slice_fmt,
    input logic [31:0] tc_err_x,
    input logic [31:0] tc_err_y,
    input logic [31:0] tc_count,
    input logic [31:0] tc_capt,
    input logic [ 1:0] tc_rot_x,
    input logic [ 1:0] tc_rot_y,
    input logic        tc_swap,
    input logic [31:0] tc_status,
    input logic [31:0] tc_err_x_view,
    input logic [31:0] tc_err_y_view,
    input logic [31:0] tc_count_view,
    input logic [31:0] tc_capt_view
);

  // Cycles from an abort to the fall of RUNNING.
  localparam int AbortTail = 8;

  // KNOWN CONTROLS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tc_play_busy, tc_capt_busy, tc_run_start, tc_run_abort, tc_aborted_q, tc_rate_change_q}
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
  // The engine never shows rate 3, since a commit with MODE.RATE 3 is refused.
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

  // RATE OF A RUN
  // The run takes the rate that mode_rate shows in the cycle of the accepted start.
  a_rate_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && tc_play_busy && !$past(tc_play_busy) |-> tc_rate == $past(tc_mode_rate))
  else $error("bnq_tc_ctrl: run rate %0d, mode_rate was %0d at the start", tc_rate,
              $past(tc_mode_rate));

  // ABORT CAUSES
  // The abort is a one-cycle pulse in the cycle after its cause. A live run is aborted after the
  // first cycle in which mode_rate differs from its rate, a write with RUN clear or a low tready,
  // and an abort always has one of the three causes in the cycle before.
  a_rate_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_live && tc_mode_rate != tc_rate |=> tc_run_abort)
  else $error("bnq_tc_ctrl: mode_rate %0d differs from the run rate %0d without an abort",
              $past(tc_mode_rate), $past(tc_rate));

  a_write_or_ready_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_live && (tc_abort_write || !tc_engine_tready) |=> tc_run_abort)
  else $error("bnq_tc_ctrl: a write with RUN clear or a low tready without an abort");

  a_abort_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_run_abort |-> $past(rst_n) &&
      $past(tc_live && (tc_abort_write || !tc_engine_tready || tc_mode_rate != tc_rate)))
  else $error("bnq_tc_ctrl: abort without a cause in the cycle before");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tc_run_abort |-> !tc_live ##1 !tc_run_abort)
  else $error("bnq_tc_ctrl: abort longer than one cycle or in a live state");

  // ABORT TIMING AND STATUS
  // RUNNING falls 8 cycles after the abort, with ABORTED, and with RATE_CHANGE exactly when
  // mode_rate showed another rate in the cycle of the abort.
  a_abort_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_run_abort |=> (tc_play_busy && !tc_live) [* AbortTail - 1] ##1
      (!tc_play_busy && tc_aborted_q))
  else $error("bnq_tc_ctrl: RUNNING did not fall %0d cycles after an abort", AbortTail);

  a_rate_change_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_run_abort && tc_mode_rate != tc_rate |-> ##AbortTail tc_rate_change_q)
  else $error("bnq_tc_ctrl: RATE_CHANGE not set after an abort on a rate change");

  a_rate_change_not_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_run_abort && tc_mode_rate == tc_rate |-> ##AbortTail !tc_rate_change_q)
  else $error("bnq_tc_ctrl: RATE_CHANGE set after an abort with the rate unchanged");

  a_rate_change_with_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) tc_rate_change_q |-> tc_aborted_q)
  else $error("bnq_tc_ctrl: RATE_CHANGE without ABORTED");

  a_rate_change_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && tc_rate_change_q && !$past(tc_rate_change_q) |->
      !$past(tc_aborted_q) && $past(tc_play_busy) && !tc_play_busy)
  else $error("bnq_tc_ctrl: RATE_CHANGE rose other than with ABORTED at the end of a run");

  a_rate_change_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !tc_rate_change_q && $past(tc_rate_change_q) |->
      tc_play_busy && !$past(tc_play_busy))
  else $error("bnq_tc_ctrl: RATE_CHANGE cleared other than by an accepted start");

  // RESULTS AFTER A START
  // The lock fields and the counters read 0 from an accepted start until the results of the
  // capture unit have read 0 once. They move only on a lock or a counted beat, so a value after
  // that belongs to the new run.
  logic busy_q;
  logic results_fresh_q;  // the results read 0 since the accepted start

  wire started = tc_play_busy && !busy_q;
  wire results_zero = {tc_err_x, tc_err_y, tc_count, tc_capt, tc_rot_x, tc_rot_y, tc_swap} == '0;
  wire view_zero = {tc_err_x_view, tc_err_y_view, tc_count_view, tc_capt_view, tc_status[12:8]} ==
      '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= 1'b0;
      results_fresh_q <= 1'b0;
    end else begin
      busy_q          <= tc_play_busy;
      results_fresh_q <= (results_fresh_q && !started) || results_zero;
    end
  end

  a_start_results_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_play_busy && (started || !results_fresh_q) |-> view_zero)
  else $error("bnq_tc_ctrl: results of the run before read after a start (status 0x%08h)",
              tc_status);

  a_start_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_play_busy && !$past(tc_play_busy) |-> !tc_rate_change_q && !tc_aborted_q)
  else $error("bnq_tc_ctrl: an accepted start left ABORTED or RATE_CHANGE set");

endmodule

module bnq_tc_cap_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tc_capt_ce,
    input logic        tc_own_q,
    input logic        tc_write_s1,
    input logic        tc_clear,
    input logic        tc_run_start,
    input logic        tc_run_abort,
    input logic        tc_taken,
    input logic        tc_cap_done,
    input logic        tc_ref_pop,
    input logic        tc_ref_read_s2,
    input logic [ 2:0] tc_ref_held_q,
    input logic [11:0] tc_stored_q,
    input logic [31:0] tc_err_x,
    input logic [31:0] tc_err_y,
    input logic [31:0] tc_count,
    input logic [31:0] tc_capt
);

  localparam int FifoDepth = 4;
  localparam int Words = 2048;

  // KNOWN CONTROLS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tc_own_q, tc_write_s1, tc_cap_done, tc_ref_pop}
  ))
  else $error("bnq_tc_cap: unknown control");

  // MEMORY IN USE
  a_write_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) tc_write_s1 |-> tc_own_q)
  else $error("bnq_tc_cap: capture write while the run does not own the memory");

  a_port_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) tc_own_q |-> !tc_capt_ce)
  else $error("bnq_tc_cap: memory port driven while the run owns the memory");

  a_stored_range :
  assert property (@(posedge clk) disable iff (!rst_n) tc_stored_q <= Words)
  else $error("bnq_tc_cap: %0d words stored", tc_stored_q);

  // REFERENCE QUEUE
  // Every output beat finds its reference word already queued.
  int chk_queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_queued <= 0;
    end else if (tc_clear) begin
      chk_queued <= 0;
    end else begin
      chk_queued <= chk_queued + int'(tc_ref_read_s2) - int'(tc_ref_pop);
    end
  end

  a_reference_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tc_ref_pop |-> chk_queued > 0)
  else $error("bnq_tc_cap: output beat with no reference word queued");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_queued <= FifoDepth && tc_ref_held_q <= FifoDepth)
  else $error("bnq_tc_cap: reference queue overflow");

  // COUNTERS
  // Counters only grow between clears, so a saturated one stays at its maximum.
  a_counters_grow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$past(tc_clear) && $past(rst_n) |->
      tc_err_x >= $past(tc_err_x) && tc_err_y >= $past(tc_err_y) &&
      tc_count >= $past(tc_count) && tc_capt >= $past(tc_capt))
  else $error("bnq_tc_cap: a counter fell without a clear");

  // ABORT
  // Capture and compare take no output beat from the cycle of an abort on, until the next run
  // starts.
  bit chk_stopped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_stopped <= 1'b0;
    end else if (tc_run_abort) begin
      chk_stopped <= 1'b1;
    end else if (tc_run_start) begin
      chk_stopped <= 1'b0;
    end
  end

  a_no_beat_taken_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) tc_taken |-> !tc_run_abort && !chk_stopped)
  else $error("bnq_tc_cap: output beat taken in or after the cycle of an abort");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tc_cap_done |=> !tc_cap_done)
  else $error("bnq_tc_cap: done longer than one cycle");

endmodule

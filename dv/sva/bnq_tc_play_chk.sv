module bnq_tc_play_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       tc_run_start,
    input logic       tc_run_abort,
    input logic [1:0] tc_rate,
    input logic       tc_play_ce,
    input logic       tc_issuing_q,
    input logic       tc_play_tvalid,
    input logic       tc_play_first,
    input logic       tc_play_last
);

  // KNOWN CONTROLS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tc_play_tvalid, tc_play_first, tc_play_last, tc_issuing_q}
  ))
  else $error("bnq_tc_play: unknown control output");

  // PACING
  // Beats of one run are exactly 4/S cycles apart, across pass ends as well.
  int unsigned chk_gap;
  bit chk_played;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_gap <= 0;
      chk_played <= 1'b0;
    end else if (tc_run_start) begin
      chk_played <= 1'b0;
    end else if (tc_play_tvalid) begin
      chk_gap <= 1;
      chk_played <= 1'b1;
    end else if (chk_gap < 8) begin
      chk_gap <= chk_gap + 1;
    end
  end

  a_pacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tc_play_tvalid && chk_played |-> chk_gap == (1 << tc_rate))
  else
    $error("bnq_tc_play: beat %0d cycles after the previous in mode %0d", $sampled(chk_gap),
           tc_rate);

  // MEMORY IN USE
  a_port_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) tc_issuing_q |-> !tc_play_ce)
  else $error("bnq_tc_play: memory port driven while the run reads the memory");

  // RUN PULSES
  a_first_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) tc_play_first |-> tc_play_tvalid)
  else $error("bnq_tc_play: first pulse without a beat");

  a_last_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) tc_play_last |-> tc_play_tvalid)
  else $error("bnq_tc_play: last pulse without a beat");

  // ABORT
  // Playback stops at once: no beat in the cycle of the abort, and none after it until the next
  // run starts.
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

  a_no_beat_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) tc_run_abort |-> !tc_play_tvalid)
  else $error("bnq_tc_play: beat in the cycle of an abort");

  a_no_beat_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) chk_stopped |-> !tc_play_tvalid)
  else $error("bnq_tc_play: beat after an abort");

  a_no_read_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) tc_run_abort |=> !tc_issuing_q)
  else $error("bnq_tc_play: memory still read after an abort");

endmodule

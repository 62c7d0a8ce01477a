module bnq_adapt_chk (
    input logic          clk,
    input logic          rst_n,
    input logic [ 180:0] csr_cfg0,
    input logic [ 180:0] csr_cfg1,
    input logic          mimo_take,
    input logic [   7:0] mimo_take_tag,
    input logic [1439:0] adapt_taps,
    input logic          adapt_dd,
    input logic          adapt_sing,
    input logic [   5:0] adapt_sat_err,
    input logic [   5:0] adapt_sat_loop,
    input logic          adapt_take_data,
    input logic          adapt_take_estart,
    input logic          adapt_take_first,
    input logic          adapt_take_apply,
    input logic          adapt_fifo_re,
    input logic [   6:0] adapt_fifo_raddr,
    input logic [   6:0] adapt_wr_ptr_q,
    input logic [   7:0] adapt_loop_debt_q,
    input logic          adapt_out_data,
    input logic [   7:0] adapt_blocks_q,
    input logic          adapt_q_push,
    input logic [   2:0] adapt_out_blk_cfg,
    input logic          adapt_block_end,
    input logic          adapt_sing_busy,
    input logic          adapt_sing_done,
    input logic          adapt_sing_en_s10,
    input logic          adapt_hand_over,
    input logic          adapt_cur_reset
);

  localparam int TagEpoch = 1;
  localparam int CfgAdaptEn = 45;
  localparam int FifoDepth = 128;
  localparam int Reals = 120;

  // KNOWN OUTPUTS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {adapt_taps, adapt_dd, adapt_sing, adapt_sat_err, adapt_sat_loop}
  ))
  else $error("bnq_adapt: unknown output");

  // TAP TIMING
  // The taps change only at the edge that ends a take.
  a_taps_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(adapt_taps) |-> $past(mimo_take))
  else $error("bnq_adapt: taps changed after a cycle without a take");

  // REGRESSOR FIFO
  // A slot reads its own entry, which must not have been written over by 128 later takes.
  a_fifo_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_fifo_re |-> adapt_wr_ptr_q != adapt_fifo_raddr)
  else $error("bnq_adapt: regressor entry %0d overwritten before its read", adapt_fifo_raddr);

  // DD needs blocks of at least 128 slots to cover the decision delay.
  a_dd_block :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_q_push |-> adapt_out_blk_cfg >= 3'd2)
  else $error("bnq_adapt: DD.EN with blocks shorter than 128 slots");

  // UPDATE SCHEDULE
  // From the third block of an epoch with adaptation on, the update of the block before last must be
  // waiting at the block's first take. This holds only because a block outlasts the pipeline.
  int   blocks;
  logic take_en;

  assign take_en = mimo_take_tag[TagEpoch] ? csr_cfg1[CfgAdaptEn] : csr_cfg0[CfgAdaptEn];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) blocks <= 0;
    else if (adapt_take_estart) blocks <= 1;
    else if (adapt_take_data && adapt_take_first && blocks < 3) blocks <= blocks + 1;
  end

  a_update_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_take_data && adapt_take_first && !adapt_take_estart && take_en && blocks >= 2 |-> adapt_take_apply)
  else $error("bnq_adapt: no update waiting at the start of a block");

  a_apply_at_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_take_apply |-> adapt_take_data && adapt_take_first && !adapt_take_estart && blocks >= 2)
  else $error("bnq_adapt: update applied away from a block start");

  // COUNTS AND BOUNDS
  a_loop_debt :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_loop_debt_q <= 8'(Reals))
  else $error("bnq_adapt: loop clamp count backlog %0d", adapt_loop_debt_q);

  a_err_count :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_sat_err <= 6'd4)
  else $error("bnq_adapt: %0d clipped error values in one cycle", adapt_sat_err);

  // CMA TO RDE SWITCH
  // The block count moves only on a data slot, by one at a block end or back to zero at a restart.
  a_blocks_step :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      adapt_blocks_q
  ) |-> $past(
      adapt_out_data
  ) && (adapt_blocks_q == 8'($past(
      adapt_blocks_q
  ) + 1) || adapt_blocks_q == 8'd0))
  else
    $error("bnq_adapt: block count moved from %0d to %0d", $past(adapt_blocks_q), adapt_blocks_q);

  // SINGULARITY
  // One check per block end, finished before the next one, and one pulse per rebuild.
  a_sing_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_block_end && adapt_sing_en_s10 |-> !adapt_sing_busy || adapt_sing_done)
  else $error("bnq_adapt: singularity check started while one runs");

  a_sing_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_sing |=> !adapt_sing)
  else $error("bnq_adapt: singularity pulse longer than one cycle");

  a_sing_from_check :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_sing |-> adapt_sing_done)
  else $error("bnq_adapt: singularity pulse without a finished check");

  a_hand_over_idle :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_hand_over |-> !adapt_cur_reset)
  else $error("bnq_adapt: update handed over while the accumulators reload");

endmodule

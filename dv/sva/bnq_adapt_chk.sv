module bnq_adapt_chk (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    csr_taps0,
    csr_taps1,
    mimo_take,
    mimo_take_tag,
    adapt_taps,
    adapt_dd,
    adapt_sing,
    adapt_sat_err,
    adapt_sat_loop,
    adapt_take_data,
    adapt_take_estart,
    adapt_take_load,
    adapt_take_first,
    adapt_take_apply,
    adapt_fifo_re,
    adapt_fifo_raddr,
    adapt_wr_ptr_q,
    adapt_out_data,
    adapt_blocks_q,
    adapt_q_push,
    adapt_q_enter,
    adapt_direct,
    adapt_out_blk_cfg,
    adapt_block_end,
    adapt_sing_busy,
    adapt_sing_done,
    adapt_sing_en_s10,
    adapt_hand_over,
    adapt_cur_reset,
    adapt_grad_copies
);

  `include "bnq_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [180:0] csr_cfg0;
  input logic [180:0] csr_cfg1;
  input logic [1439:0] csr_taps0;
  input logic [1439:0] csr_taps1;
  input logic mimo_take;
  input logic [BNQ_TAG_W-1:0] mimo_take_tag;
  input logic [1439:0] adapt_taps;
  input logic adapt_dd;
  input logic adapt_sing;
  input logic [5:0] adapt_sat_err;
  input logic [BNQ_LOOP_CNT_W-1:0] adapt_sat_loop;
  input logic adapt_take_data;
  input logic adapt_take_estart;
  input logic adapt_take_load;
  input logic adapt_take_first;
  input logic adapt_take_apply;
  input logic adapt_fifo_re;
  input logic [6:0] adapt_fifo_raddr;
  input logic [6:0] adapt_wr_ptr_q;
  input logic adapt_out_data;
  input logic [7:0] adapt_blocks_q;
  input logic adapt_q_push;
  input logic adapt_q_enter;
  input logic adapt_direct;
  input logic [2:0] adapt_out_blk_cfg;
  input logic adapt_block_end;
  input logic adapt_sing_busy;
  input logic adapt_sing_done;
  input logic adapt_sing_en_s10;
  input logic adapt_hand_over;
  input logic adapt_cur_reset;
  input logic adapt_grad_copies;  // every group copy of the gradient flags equals stage 8

  localparam int TagEpoch = 1;
  localparam int CfgNtaps = 41;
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

  // TAP LOADS
  // A load takes the taps of the taken slot's own settings set, with the taps that EQ.NTAPS leaves
  // out at zero.
  function automatic logic [1439:0] set_taps_used(input logic [1439:0] taps, input logic [3:0] ntaps);
    logic [1439:0] used;
    for (int r = 0; r < Reals; r++) begin
      int k = (r / 2) % 15;
      int from_center = (k > 7) ? k - 7 : 7 - k;
      used[r*12+:12] = (2 * from_center + 1 <= ntaps) ? taps[r*12+:12] : 12'd0;
    end
    return used;
  endfunction

  logic [1439:0] load_taps;
  assign load_taps = mimo_take_tag[TagEpoch] ? set_taps_used(csr_taps1, csr_cfg1[CfgNtaps+:4])
                                             : set_taps_used(csr_taps0, csr_cfg0[CfgNtaps+:4]);

  a_load_from_set :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_take_load |=> adapt_taps == $past(load_taps))
  else $error("bnq_adapt: loaded taps differ from the taps of the slot's settings set");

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
  // An epoch without DD.EN after one with it leaves out its blocks before slot 128 (256 for 256-slot
  // blocks), so its count starts that many blocks lower.
  int   blocks;
  int   left_out;
  logic take_en;
  logic take_dd_en;
  logic take_seen;
  logic take_last_dd;
  logic [2:0] take_blk;

  assign take_en = mimo_take_tag[TagEpoch] ? csr_cfg1[CfgAdaptEn] : csr_cfg0[CfgAdaptEn];
  assign take_dd_en = mimo_take_tag[TagEpoch] ? csr_cfg1[BNQ_CFG_DD_EN] : csr_cfg0[BNQ_CFG_DD_EN];
  assign take_blk = mimo_take_tag[TagEpoch] ? csr_cfg1[BNQ_CFG_ADAPT_BLK+:3] : csr_cfg0[BNQ_CFG_ADAPT_BLK+:3];
  assign left_out = (take_seen && take_last_dd && !take_dd_en) ? (take_blk == 3'd3 ? 1 : 4 >> take_blk) : 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_seen <= 1'b0;
      take_last_dd <= 1'b0;
    end else if (adapt_take_data) begin
      take_seen <= 1'b1;
      take_last_dd <= take_dd_en;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) blocks <= 0;
    else if (adapt_take_estart) blocks <= 1 - left_out;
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

  // DECISION WAIT
  // A slot that needs no decision enters only when no slot waits for one or is entering, so the
  // error pipeline keeps slot order.
  int waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting <= 0;
    else waiting <= waiting + int'(adapt_q_push) - int'(adapt_q_enter);
  end

  a_direct_alone :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_direct |-> waiting == 0 && !adapt_q_enter)
  else $error("bnq_adapt: slot without DD entered while %0d slots wait for a decision", waiting);

  // COUNTS AND BOUNDS
  a_loop_count :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_sat_loop <= BNQ_LOOP_CNT_W'(Reals))
  else $error("bnq_adapt: %0d loop clamps in one cycle", adapt_sat_loop);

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

  a_grad_copies :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_grad_copies)
  else $error("bnq_adapt: a group copy of the gradient valid or first flag differs from stage 8");

  a_hand_over_idle :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_hand_over |-> !adapt_cur_reset)
  else $error("bnq_adapt: update handed over while the accumulators reload");

endmodule

// Tap adaptation of the MIMO equalizer: live taps, block gradients, DD switch and the update schedule.
module bnq_adapt #(
    parameter TAPS = 15  // taps built per filter, odd, centered on the middle tap
) (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    csr_taps0,
    csr_taps1,
    mimo_take,
    mimo_take_tag,
    mimo_regr,
    mimo_valid,
    mimo_tag,
    mimo_data,
    cpr_fb_valid,
    cpr_fb_tag,
    cpr_fb_ref,
    adapt_taps,
    adapt_dd,
    adapt_sing,
    adapt_sat_err,
    adapt_sat_loop
);

  `include "bnq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire [BNQ_TAPS_W-1:0] csr_taps0;
  input wire [BNQ_TAPS_W-1:0] csr_taps1;
  input wire mimo_take;
  input wire [BNQ_TAG_W-1:0] mimo_take_tag;
  input wire [BNQ_REGR_W-1:0] mimo_regr;
  input wire mimo_valid;
  input wire [BNQ_TAG_W-1:0] mimo_tag;
  input wire [BNQ_SYM_DATA_W-1:0] mimo_data;
  input wire cpr_fb_valid;
  input wire [BNQ_TAG_W-1:0] cpr_fb_tag;
  input wire [BNQ_FB_W-1:0] cpr_fb_ref;
  output wire [BNQ_TAPS_W-1:0] adapt_taps;
  output wire adapt_dd;
  output wire adapt_sing;
  output wire [BNQ_SAT_CNT_W-1:0] adapt_sat_err;
  output wire [BNQ_LOOP_CNT_W-1:0] adapt_sat_loop;

  // SIZES
  localparam ADAPT_REALS = BNQ_FILTERS * TAPS * 2;
  localparam ADAPT_FULL_REALS = BNQ_FILTERS * BNQ_NTAPS * 2;
  localparam ADAPT_CENTER = (TAPS - 1) / 2;
  localparam ADAPT_TAP_FIRST = BNQ_TAP_CENTER - ADAPT_CENTER;  // first tap built
  localparam ADAPT_TAPS_W = ADAPT_REALS * BNQ_TAP_W;
  localparam ADAPT_SAMPLE_W = BNQ_POLS * 2 * BNQ_AGC_W;  // regressor entry of one tap
  localparam ADAPT_REGR_W = TAPS * ADAPT_SAMPLE_W;
  localparam ADAPT_REGR_FIRST = ADAPT_TAP_FIRST * ADAPT_SAMPLE_W;
  localparam ADAPT_OFF_W = 14;  // slot offset in the epoch, wide enough for the block index mod 4
  localparam ADAPT_BLK_W = 3;
  localparam ADAPT_MU_W = 5;
  localparam ADAPT_G_W = 36;  // 256 slots of two products
  localparam ADAPT_FIFO_DEPTH = 128;  // deep enough for the decision-directed reference
  localparam ADAPT_FIFO_AW = 7;
  localparam ADAPT_GEN_W = 4;  // epochs told apart while their slots are in flight
  localparam ADAPT_BLK_MIN_LOG2 = 5;
  localparam ADAPT_ERR_STAGES = 6;
  localparam ADAPT_LAST_STAGE = 10;  // stage whose slot updates the accumulators
  localparam ADAPT_CMA_BLK_W = 4;
  localparam ADAPT_CMA_SCALE_LOG2 = 4;  // CMA_BLOCKS counts 16 blocks
  localparam ADAPT_BLOCKS_W = ADAPT_CMA_BLK_W + ADAPT_CMA_SCALE_LOG2;
  localparam [ADAPT_BLOCKS_W-1:0] ADAPT_BLOCKS_MAX = {ADAPT_BLOCKS_W{1'b1}};
  localparam ADAPT_Y_W = 2 * BNQ_POLS * BNQ_MIMO_W;  // lane 0 of both polarizations
  localparam ADAPT_DIST_W = 2 * (BNQ_MIMO_W + 1) + 1;  // |d - y|^2 of one polarization
  localparam ADAPT_SING_THR_W = 4;
  localparam [ADAPT_BLK_W-1:0] ADAPT_BLK_LONG = 3'd3;  // 256-slot blocks
  localparam [ADAPT_OFF_W-1:0] ADAPT_SKIP_SLOTS = 128;
  localparam [ADAPT_OFF_W-1:0] ADAPT_SKIP_LONG = 256;

  // Control word carried with every data slot through the error and gradient stages.
  localparam CTL_VALID = 0;
  localparam CTL_ESTART = 1;
  localparam CTL_FIRST = 2;
  localparam CTL_LAST = 3;
  localparam CTL_BLK = 4;  // 2 bits, block index mod 4
  localparam CTL_EPOCH = 6;
  localparam CTL_LOAD = 7;  // epoch start that restarts the adaptation
  localparam CTL_RDE = 8;
  localparam CTL_DD = 9;  // set from stage 6 on
  localparam CTL_IDX = 10;  // 7 bits, regressor FIFO entry
  localparam CTL_GEN = 17;  // 4 bits, epoch generation
  localparam CTL_W = 21;
  localparam ADAPT_Q_W = CTL_W + ADAPT_Y_W;
  localparam ADAPT_GRAD_GROUP_TAPS = 4;  // gradient taps behind one register of the gradient controls
  localparam ADAPT_GRAD_GROUPS = (BNQ_FILTERS * TAPS + ADAPT_GRAD_GROUP_TAPS - 1) / ADAPT_GRAD_GROUP_TAPS;

  // TAKE SIDE SETTINGS
  wire [            3:0] adapt_take_ntaps;
  wire [ADAPT_BLK_W-1:0] adapt_take_blk_cfg;
  wire                   adapt_take_restart;

  assign adapt_take_ntaps = mimo_take_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_NTAPS+:4]
                                                         : csr_cfg0[BNQ_CFG_NTAPS+:4];
  assign adapt_take_blk_cfg = mimo_take_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_ADAPT_BLK+:ADAPT_BLK_W]
                                                           : csr_cfg0[BNQ_CFG_ADAPT_BLK+:ADAPT_BLK_W];
  assign adapt_take_restart = mimo_take_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_RESTART]
                                                           : csr_cfg0[BNQ_CFG_RESTART];

  // TAKE SIDE SCHEDULE
  // The first data slot after a reset starts an epoch and loads the taps of its set whatever RESTART says.
  reg adapt_loaded_q;
  reg [ADAPT_OFF_W-1:0] adapt_take_off_q;
  reg [ADAPT_GEN_W-1:0] adapt_take_gen_q;
  wire adapt_take_data;
  wire adapt_take_estart;
  wire adapt_take_load;
  wire [ADAPT_OFF_W-1:0] adapt_take_off;
  wire [ADAPT_OFF_W-1:0] adapt_take_mask;
  wire adapt_take_first;
  wire [1:0] adapt_take_blk;
  wire adapt_take_apply;

  reg [BNQ_TACC_W-1:0] adapt_live_q[0:ADAPT_REALS-1];
  wire [ADAPT_REALS*BNQ_TACC_W-1:0] adapt_live;
  wire [ADAPT_REALS*BNQ_TACC_W-1:0] adapt_pend;
  reg adapt_pend_vld_q;
  reg [1:0] adapt_pend_blk_q;
  reg adapt_cur_new_q;
  reg [1:0] adapt_cur_blk_q;
  reg [ADAPT_GEN_W-1:0] adapt_cur_gen_q;

  assign adapt_take_data = mimo_take && !mimo_take_tag[BNQ_TAG_PAD];
  assign adapt_take_estart = adapt_take_data && (mimo_take_tag[BNQ_TAG_ESTART] || !adapt_loaded_q);
  assign adapt_take_load = adapt_take_data
      && ((mimo_take_tag[BNQ_TAG_ESTART] && adapt_take_restart) || !adapt_loaded_q);
  assign adapt_take_off = adapt_take_estart ? {ADAPT_OFF_W{1'b0}} : adapt_take_off_q;
  assign adapt_take_mask = ({{(ADAPT_OFF_W - 1) {1'b0}}, 1'b1} << (adapt_take_blk_cfg + ADAPT_BLK_MIN_LOG2))
      - {{(ADAPT_OFF_W - 1) {1'b0}}, 1'b1};
  assign adapt_take_first = (adapt_take_off & adapt_take_mask) == {ADAPT_OFF_W{1'b0}};
  assign adapt_take_blk = adapt_take_off[adapt_take_blk_cfg+ADAPT_BLK_MIN_LOG2+:2];
  assign adapt_take_apply = adapt_take_data && !adapt_take_estart && adapt_take_first
      && adapt_pend_vld_q && (adapt_take_blk == adapt_pend_blk_q + 2'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_loaded_q   <= 1'b0;
      adapt_take_off_q <= {ADAPT_OFF_W{1'b0}};
      adapt_take_gen_q <= {ADAPT_GEN_W{1'b0}};
    end else if (adapt_take_data) begin
      adapt_loaded_q   <= 1'b1;
      adapt_take_off_q <= adapt_take_off + {{(ADAPT_OFF_W - 1) {1'b0}}, 1'b1};
      if (adapt_take_estart) begin
        adapt_take_gen_q <= adapt_take_gen_q + {{(ADAPT_GEN_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // TAPS BUILT
  // A build of fewer taps keeps the middle taps of each filter. The taps left out read as zero, as
  // they do when EQ.NTAPS leaves them out.
  wire [ADAPT_TAPS_W-1:0] adapt_set_taps;  // taps of the taken slot's settings set
  wire [ADAPT_TAPS_W-1:0] adapt_cur_taps;
  wire [  BNQ_TAPS_W-1:0] adapt_sing_taps;
  wire [ADAPT_REGR_W-1:0] adapt_take_regr;

  genvar full_i;
  generate
    for (full_i = 0; full_i < ADAPT_FULL_REALS; full_i = full_i + 1) begin : g_full
      localparam ADAPT_FULL_K = (full_i / 2) % BNQ_NTAPS;
      localparam ADAPT_BUILT = (ADAPT_FULL_K >= ADAPT_TAP_FIRST) && (ADAPT_FULL_K < ADAPT_TAP_FIRST + TAPS);
      localparam ADAPT_REAL = ((full_i / (2 * BNQ_NTAPS)) * TAPS + ADAPT_FULL_K - ADAPT_TAP_FIRST) * 2 + full_i % 2;

      if (ADAPT_BUILT) begin : g_built
        assign adapt_set_taps[ADAPT_REAL*BNQ_TAP_W+:BNQ_TAP_W] = mimo_take_tag[BNQ_TAG_EPOCH]
            ? csr_taps1[full_i*BNQ_TAP_W+:BNQ_TAP_W] : csr_taps0[full_i*BNQ_TAP_W+:BNQ_TAP_W];
        assign adapt_taps[full_i*BNQ_TAP_W+:BNQ_TAP_W] = adapt_live_q[ADAPT_REAL][BNQ_TACC_W-1:BNQ_TACC_FRAC];
        assign adapt_sing_taps[full_i*BNQ_TAP_W+:BNQ_TAP_W] = adapt_cur_taps[ADAPT_REAL*BNQ_TAP_W+:BNQ_TAP_W];
      end else begin : g_left_out
        assign adapt_taps[full_i*BNQ_TAP_W+:BNQ_TAP_W] = {BNQ_TAP_W{1'b0}};
        assign adapt_sing_taps[full_i*BNQ_TAP_W+:BNQ_TAP_W] = {BNQ_TAP_W{1'b0}};
      end
    end
  endgenerate

  assign adapt_take_regr = mimo_regr[ADAPT_REGR_FIRST+:ADAPT_REGR_W];

  // LIVE TAPS
  // A load or an update changes the taps at the edge that ends the take, so the taken slot uses them.
  genvar real_i;
  generate
    for (real_i = 0; real_i < ADAPT_REALS; real_i = real_i + 1) begin : g_live
      localparam ADAPT_K = (real_i / 2) % TAPS;
      localparam ADAPT_DIST = (ADAPT_K > ADAPT_CENTER) ? ADAPT_K - ADAPT_CENTER : ADAPT_CENTER - ADAPT_K;
      wire adapt_used;

      assign adapt_used = (2 * ADAPT_DIST + 1) <= adapt_take_ntaps;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adapt_live_q[real_i] <= {BNQ_TACC_W{1'b0}};
        end else if (adapt_take_load) begin
          adapt_live_q[real_i] <= adapt_used
              ? {adapt_set_taps[real_i*BNQ_TAP_W+:BNQ_TAP_W], {BNQ_TACC_FRAC{1'b0}}} : {BNQ_TACC_W{1'b0}};
        end else if (adapt_take_apply) begin
          adapt_live_q[real_i] <= adapt_pend[real_i*BNQ_TACC_W+:BNQ_TACC_W];
        end
      end

      assign adapt_live[real_i*BNQ_TACC_W+:BNQ_TACC_W] = adapt_live_q[real_i];
    end
  endgenerate

  // REGRESSOR FIFO
  // Written at the take of every data slot. Each slot carries its entry, so a slot dropped at an epoch
  // change leaves no hole to skip.
  reg  [ADAPT_FIFO_AW-1:0] adapt_wr_ptr_q;
  wire                     adapt_fifo_re;
  wire [ADAPT_FIFO_AW-1:0] adapt_fifo_raddr;
  wire [ ADAPT_REGR_W-1:0] adapt_regr_s7;

  bnq_ram_1r1w #(
      .DEPTH(ADAPT_FIFO_DEPTH),
      .WIDTH(ADAPT_REGR_W)
  ) u_regr_fifo (
      .clk  (clk),
      .we   (adapt_take_data),
      .waddr(adapt_wr_ptr_q),
      .wdata(adapt_take_regr),
      .re   (adapt_fifo_re),
      .raddr(adapt_fifo_raddr),
      .rdata(adapt_regr_s7)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_wr_ptr_q <= {ADAPT_FIFO_AW{1'b0}};
    end else if (adapt_take_data) begin
      adapt_wr_ptr_q <= adapt_wr_ptr_q + {{(ADAPT_FIFO_AW - 1) {1'b0}}, 1'b1};
    end
  end

  // OUTPUT SIDE SCHEDULE
  wire [  ADAPT_BLK_W-1:0] adapt_out_blk_cfg;
  reg                      adapt_out_seen_q;
  reg  [  ADAPT_OFF_W-1:0] adapt_out_off_q;
  reg  [ADAPT_FIFO_AW-1:0] adapt_out_idx_q;
  reg  [  ADAPT_GEN_W-1:0] adapt_out_gen_q;
  wire                     adapt_out_slot;
  wire                     adapt_out_data;
  wire                     adapt_out_estart;
  wire [  ADAPT_OFF_W-1:0] adapt_out_off;
  wire [  ADAPT_OFF_W-1:0] adapt_out_mask;
  wire [  ADAPT_GEN_W-1:0] adapt_out_gen;
  wire [        CTL_W-1:0] adapt_ctl_out;
  wire                     adapt_out_en;
  wire                     adapt_out_restart;
  wire                     adapt_out_dd_en;
  wire                     adapt_out_rde;

  assign adapt_out_blk_cfg = mimo_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_ADAPT_BLK+:ADAPT_BLK_W]
                                                     : csr_cfg0[BNQ_CFG_ADAPT_BLK+:ADAPT_BLK_W];
  assign adapt_out_en = mimo_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_ADAPT_EN] : csr_cfg0[BNQ_CFG_ADAPT_EN];
  assign adapt_out_restart = mimo_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_RESTART] : csr_cfg0[BNQ_CFG_RESTART];
  assign adapt_out_dd_en = mimo_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_DD_EN] : csr_cfg0[BNQ_CFG_DD_EN];
  assign adapt_out_slot = mimo_valid && !mimo_tag[BNQ_TAG_PAD];
  assign adapt_out_estart = adapt_out_slot && (mimo_tag[BNQ_TAG_ESTART] || !adapt_out_seen_q);
  assign adapt_out_off = adapt_out_estart ? {ADAPT_OFF_W{1'b0}} : adapt_out_off_q;
  assign adapt_out_mask = ({{(ADAPT_OFF_W - 1) {1'b0}}, 1'b1} << (adapt_out_blk_cfg + ADAPT_BLK_MIN_LOG2))
      - {{(ADAPT_OFF_W - 1) {1'b0}}, 1'b1};
  assign adapt_out_gen = adapt_out_estart ? adapt_out_gen_q + {{(ADAPT_GEN_W - 1) {1'b0}}, 1'b1}
                                          : adapt_out_gen_q;

  // EPOCH AFTER DD
  // An epoch without DD.EN that follows one with it leaves out its blocks that start before slot 128,
  // so that the old epoch's last slots can wait for their decisions without a second error pipeline.
  // Its adaptation then starts at the first block left in, which takes the epoch start.
  // The skip ends there, because the slot offset wraps every 2^14 slots and would start it again.
  reg                      adapt_last_dd_q;
  reg                      adapt_skip_q;
  wire                     adapt_skip_epoch;
  wire [  ADAPT_OFF_W-1:0] adapt_skip_end;
  wire                     adapt_out_skip;
  wire                     adapt_out_resume;
  wire                     adapt_out_begin;

  assign adapt_skip_epoch = adapt_out_estart ? (adapt_out_seen_q && adapt_last_dd_q && !adapt_out_dd_en)
                                             : adapt_skip_q;
  assign adapt_skip_end = (adapt_out_blk_cfg == ADAPT_BLK_LONG) ? ADAPT_SKIP_LONG : ADAPT_SKIP_SLOTS;
  assign adapt_out_skip = adapt_out_slot && adapt_skip_epoch && (adapt_out_off < adapt_skip_end);
  assign adapt_out_resume = adapt_out_slot && adapt_skip_epoch && (adapt_out_off == adapt_skip_end);
  assign adapt_out_data = adapt_out_slot && !adapt_out_skip;
  assign adapt_out_begin = (adapt_out_estart && !adapt_skip_epoch) || adapt_out_resume;

  assign adapt_ctl_out[CTL_VALID] = adapt_out_data;
  assign adapt_ctl_out[CTL_ESTART] = adapt_out_begin;
  assign adapt_ctl_out[CTL_FIRST] = (adapt_out_off & adapt_out_mask) == {ADAPT_OFF_W{1'b0}};
  assign adapt_ctl_out[CTL_LAST] = (adapt_out_off & adapt_out_mask) == adapt_out_mask;
  assign adapt_ctl_out[CTL_BLK+:2] = adapt_out_off[adapt_out_blk_cfg+ADAPT_BLK_MIN_LOG2+:2];
  assign adapt_ctl_out[CTL_EPOCH] = mimo_tag[BNQ_TAG_EPOCH];
  assign adapt_ctl_out[CTL_LOAD] = adapt_out_begin && (adapt_out_restart || !adapt_out_seen_q);
  assign adapt_ctl_out[CTL_RDE] = adapt_out_rde;
  assign adapt_ctl_out[CTL_DD] = 1'b0;
  assign adapt_ctl_out[CTL_IDX+:ADAPT_FIFO_AW] = adapt_out_idx_q;
  assign adapt_ctl_out[CTL_GEN+:ADAPT_GEN_W] = adapt_out_gen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_out_seen_q <= 1'b0;
      adapt_out_off_q  <= {ADAPT_OFF_W{1'b0}};
      adapt_out_idx_q  <= {ADAPT_FIFO_AW{1'b0}};
      adapt_out_gen_q  <= {ADAPT_GEN_W{1'b0}};
      adapt_last_dd_q  <= 1'b0;
      adapt_skip_q     <= 1'b0;
    end else if (adapt_out_slot) begin
      adapt_out_seen_q <= 1'b1;
      adapt_out_off_q  <= adapt_out_off + {{(ADAPT_OFF_W - 1) {1'b0}}, 1'b1};
      adapt_out_idx_q  <= adapt_out_idx_q + {{(ADAPT_FIFO_AW - 1) {1'b0}}, 1'b1};
      adapt_out_gen_q  <= adapt_out_gen;
      adapt_last_dd_q  <= adapt_out_dd_en;
      adapt_skip_q     <= adapt_skip_epoch && !adapt_out_resume;
    end
  end

  // CMA TO RDE SWITCH
  // Blocks are counted as their last slot leaves the MIMO, ahead of the error pipeline, so the error of
  // a slot sees every block that ended before it. The count survives an epoch start without RESTART.
  wire [BNQ_FMT_W-1:0] adapt_out_fmt;
  wire [ADAPT_CMA_BLK_W-1:0] adapt_out_cma_blocks;
  wire [ADAPT_BLOCKS_W-1:0] adapt_out_blocks;
  reg [ADAPT_BLOCKS_W-1:0] adapt_blocks_q;

  assign adapt_out_fmt = mimo_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_FMT+:BNQ_FMT_W]
                                                 : csr_cfg0[BNQ_CFG_FMT+:BNQ_FMT_W];
  assign adapt_out_cma_blocks = mimo_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_CMA_BLOCKS+:ADAPT_CMA_BLK_W]
                                                        : csr_cfg0[BNQ_CFG_CMA_BLOCKS+:ADAPT_CMA_BLK_W];
  assign adapt_out_blocks = (adapt_out_begin && adapt_out_restart) ? {ADAPT_BLOCKS_W{1'b0}} : adapt_blocks_q;
  assign adapt_out_rde = (adapt_out_fmt != BNQ_FMT_QPSK)
      && (adapt_out_blocks >= {adapt_out_cma_blocks, {ADAPT_CMA_SCALE_LOG2{1'b0}}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_blocks_q <= {ADAPT_BLOCKS_W{1'b0}};
    end else if (adapt_out_data) begin
      if (adapt_ctl_out[CTL_LAST] && adapt_out_en && (adapt_out_blocks != ADAPT_BLOCKS_MAX)) begin
        adapt_blocks_q <= adapt_out_blocks + {{(ADAPT_BLOCKS_W - 1) {1'b0}}, 1'b1};
      end else begin
        adapt_blocks_q <= adapt_out_blocks;
      end
    end
  end

  // DECISION WAIT QUEUE
  // Slots of an epoch with DD.EN wait for their decision. An epoch without it enters at once.
  wire                 adapt_q_push;
  wire                 adapt_q_pop;
  wire                 adapt_fb_dd_en;
  wire                 adapt_direct;
  wire                 adapt_q_enter;
  wire [ADAPT_Q_W-1:0] adapt_q_rdata;
  wire [ BNQ_FB_W-1:0] adapt_q_ref;

  assign adapt_fb_dd_en = cpr_fb_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_DD_EN] : csr_cfg0[BNQ_CFG_DD_EN];
  assign adapt_q_push = adapt_out_data && adapt_out_dd_en;
  assign adapt_q_pop = cpr_fb_valid && !cpr_fb_tag[BNQ_TAG_PAD] && adapt_fb_dd_en;
  assign adapt_direct = adapt_out_data && !adapt_out_dd_en;

  bnq_adapt_queue #(
      .QUEUE_W(ADAPT_Q_W)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .queue_push  (adapt_q_push),
      .queue_wdata ({mimo_data[ADAPT_Y_W-1:0], adapt_ctl_out}),
      .queue_pop   (adapt_q_pop),
      .queue_ref   (cpr_fb_ref),
      .queue_enter (adapt_q_enter),
      .queue_rdata (adapt_q_rdata),
      .queue_ref_q (adapt_q_ref)
  );

  // ERROR PIPELINE ENTRY
  wire [    CTL_W-1:0] adapt_ctl_s0;
  wire [ADAPT_Y_W-1:0] adapt_y_s0;
  wire [ BNQ_FB_W-1:0] adapt_d_s0;

  assign adapt_ctl_s0 = adapt_direct ? adapt_ctl_out : adapt_q_enter ? adapt_q_rdata[CTL_W-1:0] : {CTL_W{1'b0}};
  assign adapt_y_s0 = adapt_direct ? mimo_data[ADAPT_Y_W-1:0] : adapt_q_rdata[ADAPT_Q_W-1:CTL_W];
  assign adapt_d_s0 = adapt_q_ref;

  // CONTROL PIPELINE
  // The DD flag of a slot joins its control word at stage 6, after the switch state has seen the slot.
  reg     [CTL_W-1:0] adapt_ctl_q      [1:ADAPT_LAST_STAGE];
  wire                adapt_dd_slot_s5;
  integer             stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= ADAPT_LAST_STAGE; stage = stage + 1) begin
        adapt_ctl_q[stage] <= {CTL_W{1'b0}};
      end
    end else begin
      adapt_ctl_q[1] <= adapt_ctl_s0;
      for (stage = 2; stage <= ADAPT_LAST_STAGE; stage = stage + 1) begin
        adapt_ctl_q[stage] <= adapt_ctl_q[stage-1];
      end
      adapt_ctl_q[6][CTL_DD] <= adapt_dd_slot_s5;
    end
  end

  assign adapt_fifo_re = adapt_ctl_q[ADAPT_ERR_STAGES][CTL_VALID];
  assign adapt_fifo_raddr = adapt_ctl_q[ADAPT_ERR_STAGES][CTL_IDX+:ADAPT_FIFO_AW];

  // ERRORS, LANE 0 OF EACH OUTPUT POLARIZATION
  wire [   BNQ_FMT_W-1:0] adapt_s0_fmt;
  wire [            23:0] adapt_s0_cma_r;
  wire [             3:0] adapt_s0_dec_shift;
  wire [ 2*BNQ_ERR_W-1:0] adapt_e_s6         [0:BNQ_POLS-1];
  wire [             1:0] adapt_clip_s6      [0:BNQ_POLS-1];
  wire [ADAPT_DIST_W-1:0] adapt_dist_s3      [0:BNQ_POLS-1];

  assign adapt_s0_fmt = adapt_ctl_s0[CTL_EPOCH] ? csr_cfg1[BNQ_CFG_FMT+:BNQ_FMT_W]
                                                : csr_cfg0[BNQ_CFG_FMT+:BNQ_FMT_W];
  assign adapt_s0_cma_r = adapt_ctl_s0[CTL_EPOCH] ? csr_cfg1[BNQ_CFG_CMA_R+:24] : csr_cfg0[BNQ_CFG_CMA_R+:24];
  assign adapt_s0_dec_shift = adapt_ctl_s0[CTL_EPOCH] ? csr_cfg1[BNQ_CFG_DEC_SHIFT+:4]
                                                      : csr_cfg0[BNQ_CFG_DEC_SHIFT+:4];

  genvar pol;
  generate
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin : g_err
      bnq_adapt_err u_err (
          .clk             (clk),
          .err_fmt_s0      (adapt_s0_fmt),
          .err_rde_s0      (adapt_ctl_s0[CTL_RDE]),
          .err_cma_r_s0    (adapt_s0_cma_r),
          .err_dec_shift_s0(adapt_s0_dec_shift),
          .err_y_s0        (adapt_y_s0[2*pol*BNQ_MIMO_W+:2*BNQ_MIMO_W]),
          .err_d_s0        (adapt_d_s0[2*pol*BNQ_SYM_W+:2*BNQ_SYM_W]),
          .err_dd_s6       (adapt_ctl_q[6][CTL_DD]),
          .err_dist_s3     (adapt_dist_s3[pol]),
          .err_e_s6        (adapt_e_s6[pol]),
          .err_clip_s6     (adapt_clip_s6[pol])
      );
    end
  endgenerate

  // SWITCH TO DD
  bnq_adapt_switch u_switch (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_cfg0         (csr_cfg0),
      .csr_cfg1         (csr_cfg1),
      .switch_valid_s3  (adapt_ctl_q[3][CTL_VALID]),
      .switch_first_s3  (adapt_ctl_q[3][CTL_FIRST]),
      .switch_dist0_s3  (adapt_dist_s3[0]),
      .switch_dist1_s3  (adapt_dist_s3[1]),
      .switch_epoch_s4  (adapt_ctl_q[4][CTL_EPOCH]),
      .switch_valid_s5  (adapt_ctl_q[5][CTL_VALID]),
      .switch_last_s5   (adapt_ctl_q[5][CTL_LAST]),
      .switch_load_s5   (adapt_ctl_q[5][CTL_LOAD]),
      .switch_epoch_s5  (adapt_ctl_q[5][CTL_EPOCH]),
      .switch_dd_slot_s5(adapt_dd_slot_s5),
      .switch_dd_mode   (adapt_dd)
  );

  // STAGE 7: ERROR REGISTER
  reg [2*BNQ_ERR_W-1:0] adapt_e_s7[0:BNQ_POLS-1];
  reg [BNQ_SAT_CNT_W-1:0] adapt_sat_err_q;
  wire [BNQ_SAT_CNT_W-1:0] adapt_clip_count;
  wire adapt_en_s6;

  assign adapt_clip_count = {{(BNQ_SAT_CNT_W - 1) {1'b0}}, adapt_clip_s6[0][0]}
      + {{(BNQ_SAT_CNT_W - 1) {1'b0}}, adapt_clip_s6[0][1]}
      + {{(BNQ_SAT_CNT_W - 1) {1'b0}}, adapt_clip_s6[1][0]}
      + {{(BNQ_SAT_CNT_W - 1) {1'b0}}, adapt_clip_s6[1][1]};
  assign adapt_en_s6 = adapt_ctl_q[6][CTL_EPOCH] ? csr_cfg1[BNQ_CFG_ADAPT_EN] : csr_cfg0[BNQ_CFG_ADAPT_EN];

  always @(posedge clk) begin
    adapt_e_s7[0] <= adapt_e_s6[0];
    adapt_e_s7[1] <= adapt_e_s6[1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_sat_err_q <= {BNQ_SAT_CNT_W{1'b0}};
    end else begin
      adapt_sat_err_q <= (adapt_ctl_q[ADAPT_ERR_STAGES][CTL_VALID] && adapt_en_s6)
          ? adapt_clip_count : {BNQ_SAT_CNT_W{1'b0}};
    end
  end

  assign adapt_sat_err = adapt_sat_err_q;

  // GRADIENT CONTROL GROUPS
  // The valid and first flags of stage 8 are registered from stage 7 once per group of gradient taps,
  // so that no register drives every gradient accumulator. The copies equal stage 8 of the control
  // word, and keep stops synthesis from merging them back into one register.
  wire [ADAPT_GRAD_GROUPS-1:0] adapt_grad_valid_s8;
  wire [ADAPT_GRAD_GROUPS-1:0] adapt_grad_first_s8;

  genvar grad_group;
  generate
    for (grad_group = 0; grad_group < ADAPT_GRAD_GROUPS; grad_group = grad_group + 1) begin : g_grad_group
      (* keep = "true" *) reg adapt_grad_valid_q;
      (* keep = "true" *) reg adapt_grad_first_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          adapt_grad_valid_q <= 1'b0;
          adapt_grad_first_q <= 1'b0;
        end else begin
          adapt_grad_valid_q <= adapt_ctl_q[7][CTL_VALID];
          adapt_grad_first_q <= adapt_ctl_q[7][CTL_FIRST];
        end
      end

      assign adapt_grad_valid_s8[grad_group] = adapt_grad_valid_q;
      assign adapt_grad_first_s8[grad_group] = adapt_grad_first_q;
    end
  endgenerate

  // STAGES 8 AND 9: BLOCK GRADIENTS
  wire [ADAPT_REALS*ADAPT_G_W-1:0] adapt_grad;

  bnq_adapt_grad #(
      .GRAD_W    (ADAPT_G_W),
      .TAPS      (TAPS),
      .GROUP_TAPS(ADAPT_GRAD_GROUP_TAPS)
  ) u_grad (
      .clk          (clk),
      .grad_valid_s8(adapt_grad_valid_s8),
      .grad_first_s8(adapt_grad_first_s8),
      .grad_e_s7    ({adapt_e_s7[1], adapt_e_s7[0]}),
      .grad_regr_s7 (adapt_regr_s7),
      .grad_sum     (adapt_grad)
  );

  // STAGE 10: BLOCK UPDATE STEP
  wire [      ADAPT_MU_W-1:0] adapt_mu_s9;
  wire                        adapt_en_s10;
  wire [                 3:0] adapt_ntaps_s10;
  wire                        adapt_sing_en_s10;
  wire [ADAPT_SING_THR_W-1:0] adapt_sing_thr_s10;

  assign adapt_mu_s9 = adapt_ctl_q[9][CTL_EPOCH]
      ? (adapt_ctl_q[9][CTL_DD] ? csr_cfg1[BNQ_CFG_MU_DD+:ADAPT_MU_W] : csr_cfg1[BNQ_CFG_MU_CMA+:ADAPT_MU_W])
      : (adapt_ctl_q[9][CTL_DD] ? csr_cfg0[BNQ_CFG_MU_DD+:ADAPT_MU_W] : csr_cfg0[BNQ_CFG_MU_CMA+:ADAPT_MU_W]);
  assign adapt_en_s10 = adapt_ctl_q[10][CTL_EPOCH] ? csr_cfg1[BNQ_CFG_ADAPT_EN] : csr_cfg0[BNQ_CFG_ADAPT_EN];
  assign adapt_ntaps_s10 = adapt_ctl_q[10][CTL_EPOCH] ? csr_cfg1[BNQ_CFG_NTAPS+:4]
                                                      : csr_cfg0[BNQ_CFG_NTAPS+:4];
  assign adapt_sing_en_s10 = adapt_ctl_q[10][CTL_EPOCH] ? csr_cfg1[BNQ_CFG_SING_EN] : csr_cfg0[BNQ_CFG_SING_EN];
  assign adapt_sing_thr_s10 = adapt_ctl_q[10][CTL_EPOCH] ? csr_cfg1[BNQ_CFG_SING_THR+:ADAPT_SING_THR_W]
                                                         : csr_cfg0[BNQ_CFG_SING_THR+:ADAPT_SING_THR_W];

  // STAGE 11: ACCUMULATORS
  // An epoch start reloads the accumulators from the live taps. While a singularity check still reads
  // them, the reload waits for its decision, which is safe because the next block end is at least 32
  // slots away.
  wire adapt_block_end;
  wire adapt_cur_reset;
  wire adapt_sing_busy;
  wire adapt_sing_done;
  wire adapt_sing_hit;
  wire adapt_sing_free;
  wire adapt_rebuild;
  reg  adapt_reset_wait_q;
  wire adapt_hand_over;

  assign adapt_block_end = adapt_ctl_q[10][CTL_VALID] && adapt_ctl_q[10][CTL_LAST] && adapt_en_s10;
  assign adapt_sing_free = !adapt_sing_busy || adapt_sing_done;
  assign adapt_cur_reset = ((adapt_ctl_q[10][CTL_VALID] && adapt_ctl_q[10][CTL_ESTART]) || adapt_reset_wait_q)
      && adapt_sing_free;
  assign adapt_rebuild = adapt_sing_done && adapt_sing_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_reset_wait_q <= 1'b0;
    end else begin
      if (adapt_cur_reset) begin
        adapt_reset_wait_q <= 1'b0;
      end else if (adapt_ctl_q[10][CTL_VALID] && adapt_ctl_q[10][CTL_ESTART]) begin
        adapt_reset_wait_q <= 1'b1;
      end
    end
  end

  bnq_adapt_tap #(
      .GRAD_W(ADAPT_G_W),
      .TAPS  (TAPS)
  ) u_tap (
      .clk          (clk),
      .rst_n        (rst_n),
      .tap_grad     (adapt_grad),
      .tap_mu_s9    (adapt_mu_s9),
      .tap_block_end(adapt_block_end),
      .tap_ntaps_s10(adapt_ntaps_s10),
      .tap_reload   (adapt_cur_reset),
      .tap_live     (adapt_live),
      .tap_rebuild  (adapt_rebuild),
      .tap_hand_over(adapt_hand_over),
      .tap_cur_taps (adapt_cur_taps),
      .tap_pend     (adapt_pend),
      .tap_sat_loop (adapt_sat_loop)
  );

  // SINGULARITY CHECK
  bnq_adapt_sing u_sing (
      .clk       (clk),
      .rst_n     (rst_n),
      .sing_start(adapt_block_end && adapt_sing_en_s10),
      .sing_thr  (adapt_sing_thr_s10),
      .sing_taps (adapt_sing_taps),
      .sing_busy (adapt_sing_busy),
      .sing_done (adapt_sing_done),
      .sing_hit  (adapt_sing_hit)
  );

  assign adapt_sing = adapt_rebuild;

  // UPDATE HAND-OVER
  // A finished update, rebuilt if the check says so, waits in the pending set until the first take of
  // the block after next. Updates of an epoch whose successor has already been taken are dropped.
  assign adapt_hand_over = adapt_cur_new_q && !adapt_pend_vld_q && adapt_sing_free && !adapt_cur_reset
      && (adapt_cur_gen_q == adapt_take_gen_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_cur_new_q  <= 1'b0;
      adapt_cur_blk_q  <= 2'd0;
      adapt_cur_gen_q  <= {ADAPT_GEN_W{1'b0}};
      adapt_pend_vld_q <= 1'b0;
      adapt_pend_blk_q <= 2'd0;
    end else begin
      if (adapt_cur_reset) begin
        adapt_cur_new_q <= 1'b0;
      end else if (adapt_block_end) begin
        adapt_cur_new_q <= 1'b1;
        adapt_cur_blk_q <= adapt_ctl_q[10][CTL_BLK+:2];
        adapt_cur_gen_q <= adapt_ctl_q[10][CTL_GEN+:ADAPT_GEN_W];
      end else if (adapt_hand_over) begin
        adapt_cur_new_q <= 1'b0;
      end

      if (adapt_take_estart || adapt_take_apply) begin
        adapt_pend_vld_q <= 1'b0;
      end else if (adapt_hand_over) begin
        adapt_pend_vld_q <= 1'b1;
        adapt_pend_blk_q <= adapt_cur_blk_q;
      end
    end
  end

endmodule

// Switch of the adaptation from blind errors to DD after a run of quiet blocks.
module bnq_adapt_switch (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    switch_valid_s3,
    switch_first_s3,
    switch_dist0_s3,
    switch_dist1_s3,
    switch_epoch_s4,
    switch_valid_s5,
    switch_last_s5,
    switch_load_s5,
    switch_epoch_s5,
    switch_dd_slot_s5,
    switch_dd_mode
);

  `include "bnq_defs.vh"

  localparam SWITCH_DIST_W = 2 * (BNQ_MIMO_W + 1) + 1;  // |d - y|^2 of one polarization
  localparam SWITCH_SUM_W = 36;  // 256 slots of two distances
  localparam SWITCH_THR_W = 16;
  localparam SWITCH_HOLD_W = 4;
  localparam SWITCH_RUN_W = 5;
  localparam SWITCH_BLK_W = 3;
  localparam SWITCH_BLK_MIN_LOG2 = 5;

  input wire clk;
  input wire rst_n;
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire switch_valid_s3;
  input wire switch_first_s3;  // first slot of a block
  input wire [SWITCH_DIST_W-1:0] switch_dist0_s3;
  input wire [SWITCH_DIST_W-1:0] switch_dist1_s3;
  input wire switch_epoch_s4;
  input wire switch_valid_s5;
  input wire switch_last_s5;  // last slot of a block
  input wire switch_load_s5;  // the slot restarts the adaptation
  input wire switch_epoch_s5;
  output wire switch_dd_slot_s5;  // the slot takes the DD error
  output wire switch_dd_mode;

  // STAGE 4: BLOCK SUM AND TEST
  // sum >> log2(B) < THR is the same test as sum < THR << log2(B).
  reg  [SWITCH_SUM_W-1:0] switch_sum_q;
  reg                     switch_below_s5;
  wire [SWITCH_THR_W-1:0] switch_thr_s4;
  wire [SWITCH_BLK_W-1:0] switch_blk_s4;
  wire [SWITCH_SUM_W-1:0] switch_limit_s4;

  always @(posedge clk) begin
    if (switch_valid_s3) begin
      switch_sum_q <= (switch_first_s3 ? {SWITCH_SUM_W{1'b0}} : switch_sum_q)
          + ({{(SWITCH_SUM_W - SWITCH_DIST_W) {1'b0}}, switch_dist0_s3}
          + {{(SWITCH_SUM_W - SWITCH_DIST_W) {1'b0}}, switch_dist1_s3});
    end
  end

  assign switch_thr_s4 = switch_epoch_s4 ? csr_cfg1[BNQ_CFG_DD_THR+:SWITCH_THR_W]
                                         : csr_cfg0[BNQ_CFG_DD_THR+:SWITCH_THR_W];
  assign switch_blk_s4 = switch_epoch_s4 ? csr_cfg1[BNQ_CFG_ADAPT_BLK+:SWITCH_BLK_W]
                                         : csr_cfg0[BNQ_CFG_ADAPT_BLK+:SWITCH_BLK_W];
  assign switch_limit_s4 = {{(SWITCH_SUM_W - SWITCH_THR_W) {1'b0}}, switch_thr_s4}
      << (switch_blk_s4 + SWITCH_BLK_MIN_LOG2);

  always @(posedge clk) begin
    switch_below_s5 <= switch_sum_q < switch_limit_s4;
  end

  // STAGE 5: SWITCH STATE
  // The state moves with the slot at stage 5, so the slot after a block end already sees the new mode.
  reg                      switch_mode_q;
  reg  [ SWITCH_RUN_W-1:0] switch_run_q;
  wire                     switch_dd_en_s5;
  wire                     switch_en_s5;
  wire [SWITCH_HOLD_W-1:0] switch_hold_s5;
  wire                     switch_mode_s5;
  wire [ SWITCH_RUN_W-1:0] switch_run_s5;
  wire                     switch_eval_s5;
  wire [ SWITCH_RUN_W-1:0] switch_run_next;

  assign switch_dd_en_s5 = switch_epoch_s5 ? csr_cfg1[BNQ_CFG_DD_EN] : csr_cfg0[BNQ_CFG_DD_EN];
  assign switch_en_s5 = switch_epoch_s5 ? csr_cfg1[BNQ_CFG_ADAPT_EN] : csr_cfg0[BNQ_CFG_ADAPT_EN];
  assign switch_hold_s5 = switch_epoch_s5 ? csr_cfg1[BNQ_CFG_DD_HOLD+:SWITCH_HOLD_W]
                                          : csr_cfg0[BNQ_CFG_DD_HOLD+:SWITCH_HOLD_W];
  assign switch_mode_s5 = switch_mode_q && !(switch_valid_s5 && switch_load_s5);
  assign switch_run_s5 = (switch_valid_s5 && switch_load_s5) ? {SWITCH_RUN_W{1'b0}} : switch_run_q;
  assign switch_dd_slot_s5 = switch_mode_s5 && switch_dd_en_s5;
  assign switch_eval_s5 = switch_valid_s5 && switch_last_s5 && switch_dd_en_s5 && switch_en_s5 && !switch_mode_s5;
  assign switch_run_next = !switch_below_s5 ? {SWITCH_RUN_W{1'b0}}
      : (switch_run_s5 == {SWITCH_RUN_W{1'b1}}) ? switch_run_s5
      : switch_run_s5 + {{(SWITCH_RUN_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_mode_q <= 1'b0;
      switch_run_q  <= {SWITCH_RUN_W{1'b0}};
    end else if (switch_eval_s5) begin
      switch_mode_q <= switch_run_next >= {1'b0, switch_hold_s5};
      switch_run_q  <= switch_run_next;
    end else begin
      switch_mode_q <= switch_mode_s5;
      switch_run_q  <= switch_run_s5;
    end
  end

  assign switch_dd_mode = switch_mode_q;

endmodule

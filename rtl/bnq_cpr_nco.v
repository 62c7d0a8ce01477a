// NCO phase and frequency state and per-lane derotation of the carrier recovery.
module bnq_cpr_nco (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    mimo_valid,
    mimo_tag,
    mimo_data,
    fd_upd_valid,
    fd_upd_gen,
    fd_upd_src,
    fd_upd_freq,
    fd_upd_step,
    nco_valid,
    nco_tag,
    nco_data,
    nco_theta_idx,
    nco_freq,
    nco_blk_first,
    nco_blk_last,
    nco_gen,
    nco_blk_num_out,
    nco_sat,
    nco_snap,
    nco_snap_theta,
    nco_snap_freq
);

  `include "bnq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire mimo_valid;
  input wire [BNQ_TAG_W-1:0] mimo_tag;
  input wire [BNQ_SYM_DATA_W-1:0] mimo_data;
  input wire fd_upd_valid;
  input wire fd_upd_gen;
  input wire [1:0] fd_upd_src;
  input wire [BNQ_NCO_W-1:0] fd_upd_freq;
  input wire [BNQ_NCO_W-1:0] fd_upd_step;
  output wire nco_valid;
  output wire [BNQ_TAG_W-1:0] nco_tag;
  output wire [BNQ_SYM_DATA_W-1:0] nco_data;
  output wire [BNQ_TRIG_IDX_W-1:0] nco_theta_idx;
  output wire [BNQ_NCO_W-1:0] nco_freq;
  output wire nco_blk_first;
  output wire nco_blk_last;
  output wire nco_gen;
  output wire [1:0] nco_blk_num_out;
  output wire [BNQ_SAT_CNT_W-1:0] nco_sat;
  output wire nco_snap;  // theta and F of the snapshot slot
  output wire [BNQ_NCO_W-1:0] nco_snap_theta;
  output wire [BNQ_NCO_W-1:0] nco_snap_freq;

  `include "bnq_trig.vh"

  localparam SYMS = BNQ_LANES * BNQ_POLS;
  localparam BLK_W = 13;
  localparam PROD_W = 2 * BNQ_SYM_W;
  localparam SUM_W = PROD_W + 1;

  // SETTINGS OF THE ARRIVING SLOT
  wire [ BNQ_CFG_W-1:0] nco_cfg;
  wire [BNQ_RATE_W-1:0] nco_rate;
  wire [           2:0] nco_fd_blk;
  wire [ BNQ_NCO_W-1:0] nco_f0;
  wire                  nco_restart_cfg;

  assign nco_cfg = mimo_tag[BNQ_TAG_EPOCH] ? csr_cfg1 : csr_cfg0;
  assign nco_rate = nco_cfg[BNQ_CFG_RATE+:BNQ_RATE_W];
  assign nco_fd_blk = nco_cfg[BNQ_CFG_FD_BLK+:3];
  assign nco_f0 = nco_cfg[BNQ_CFG_NCO_F0+:BNQ_NCO_W];
  assign nco_restart_cfg = nco_cfg[BNQ_CFG_RESTART];

  // LOOP STATE
  // Updates wait in a two-entry queue, because the update of block b can arrive before block b+1 has started
  // when the source pauses, and it must land on block b+2.
  localparam BLK_NUM_W = 2;  // block number modulo 4
  localparam UPD_W = BLK_NUM_W + 2 * BNQ_NCO_W;

  reg  [BNQ_NCO_W-1:0] nco_theta_q;  // theta of the next data slot before any step
  reg  [BNQ_NCO_W-1:0] nco_freq_q;
  reg  [    BLK_W-1:0] nco_blk_cnt_q;  // position of the next data slot in its block
  reg  [BLK_NUM_W-1:0] nco_blk_num_q;  // block number of the last data slot
  reg  [          1:0] nco_queue_valid_q;
  reg  [    UPD_W-1:0] nco_queue_q                                                   [0:1];
  reg                  nco_gen_q;
  reg                  nco_loaded_q;

  wire                 nco_data_slot;
  wire                 nco_estart;
  wire                 nco_reload;
  wire [    BLK_W-1:0] nco_blk_pos;
  wire [    BLK_W-1:0] nco_blk_end;
  wire                 nco_first;
  wire                 nco_last;
  wire [BLK_NUM_W-1:0] nco_blk_num;
  wire [BLK_NUM_W-1:0] nco_head_src;
  wire [BNQ_NCO_W-1:0] nco_head_freq;
  wire [BNQ_NCO_W-1:0] nco_head_step;
  wire                 nco_apply;
  wire [BNQ_NCO_W-1:0] nco_freq_now;
  wire [BNQ_NCO_W-1:0] nco_theta_base;
  wire [BNQ_NCO_W-1:0] nco_theta_now;
  reg  [BNQ_NCO_W-1:0] nco_advance;
  wire                 nco_upd_take;

  assign nco_data_slot = mimo_valid & ~mimo_tag[BNQ_TAG_PAD];
  assign nco_estart = nco_data_slot & mimo_tag[BNQ_TAG_ESTART];
  assign nco_reload = nco_estart & (nco_restart_cfg | ~nco_loaded_q);
  assign nco_blk_pos = nco_estart ? {BLK_W{1'b0}} : nco_blk_cnt_q;
  assign nco_blk_end = ({{(BLK_W - 1) {1'b0}}, 1'b1} << ({1'b0, nco_fd_blk} + 4'd5)) - 1'b1;
  assign nco_first = nco_blk_pos == {BLK_W{1'b0}};
  assign nco_last = nco_blk_pos == nco_blk_end;
  assign nco_blk_num = nco_estart ? {BLK_NUM_W{1'b0}} : nco_first ? nco_blk_num_q + 1'b1 : nco_blk_num_q;

  assign {nco_head_src, nco_head_freq, nco_head_step} = nco_queue_q[0];
  assign nco_apply = nco_data_slot & nco_first & ~nco_estart & nco_queue_valid_q[0] &
      (nco_head_src == nco_blk_num - 2'd2);

  assign nco_freq_now = nco_reload ? nco_f0 : nco_apply ? nco_head_freq : nco_freq_q;
  assign nco_theta_base = nco_reload ? {BNQ_NCO_W{1'b0}} : nco_theta_q;
  assign nco_theta_now = nco_theta_base + (nco_apply ? nco_head_step : {BNQ_NCO_W{1'b0}});

  always @* begin
    case (nco_rate)
      BNQ_RATE_4: nco_advance = nco_freq_now << 2;
      BNQ_RATE_2: nco_advance = nco_freq_now << 1;
      default: nco_advance = nco_freq_now;
    endcase
  end

  // An update computed under the epoch that is ending is dropped.
  assign nco_upd_take = fd_upd_valid & (fd_upd_gen == nco_gen_q) & ~nco_estart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_theta_q       <= {BNQ_NCO_W{1'b0}};
      nco_freq_q        <= {BNQ_NCO_W{1'b0}};
      nco_blk_cnt_q     <= {BLK_W{1'b0}};
      nco_blk_num_q     <= {BLK_NUM_W{1'b0}};
      nco_queue_valid_q <= 2'b00;
      nco_queue_q[0]    <= {UPD_W{1'b0}};
      nco_queue_q[1]    <= {UPD_W{1'b0}};
      nco_gen_q         <= 1'b0;
      nco_loaded_q      <= 1'b0;
    end else begin
      if (nco_data_slot) begin
        nco_theta_q   <= nco_theta_now + nco_advance;
        nco_freq_q    <= nco_freq_now;
        nco_blk_cnt_q <= nco_last ? {BLK_W{1'b0}} : nco_blk_pos + 1'b1;
        nco_blk_num_q <= nco_blk_num;
        nco_loaded_q  <= 1'b1;
      end
      if (nco_estart) begin
        nco_gen_q <= ~nco_gen_q;
      end

      // QUEUE
      if (nco_estart) begin
        nco_queue_valid_q <= 2'b00;
      end else if (nco_apply) begin
        nco_queue_valid_q[0] <= nco_queue_valid_q[1] | nco_upd_take;
        nco_queue_valid_q[1] <= nco_queue_valid_q[1] & nco_upd_take;
        nco_queue_q[0] <= nco_queue_valid_q[1] ? nco_queue_q[1] : {fd_upd_src, fd_upd_freq, fd_upd_step};
        nco_queue_q[1] <= {fd_upd_src, fd_upd_freq, fd_upd_step};
      end else if (nco_upd_take) begin
        if (nco_queue_valid_q[0]) begin
          nco_queue_valid_q[1] <= 1'b1;
          nco_queue_q[1] <= {fd_upd_src, fd_upd_freq, fd_upd_step};
        end else begin
          nco_queue_valid_q[0] <= 1'b1;
          nco_queue_q[0] <= {fd_upd_src, fd_upd_freq, fd_upd_step};
        end
      end
    end
  end

  // STAGE 1: SLOT PHASE
  reg                      s1_valid_q;
  reg [     BNQ_TAG_W-1:0] s1_tag_q;
  reg [BNQ_SYM_DATA_W-1:0] s1_data_q;
  reg [     BNQ_NCO_W-1:0] s1_theta_q;
  reg [     BNQ_NCO_W-1:0] s1_freq_q;
  reg                      s1_first_q;
  reg                      s1_last_q;
  reg [               2:0] s1_gen_q;  // block number and epoch generation

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_tag_q   <= {BNQ_TAG_W{1'b0}};
      s1_first_q <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_gen_q   <= 3'd0;
    end else begin
      s1_valid_q <= mimo_valid;
      s1_tag_q   <= mimo_tag;
      s1_first_q <= nco_data_slot & nco_first;
      s1_last_q  <= nco_data_slot & nco_last;
      s1_gen_q   <= {nco_blk_num, nco_estart ? ~nco_gen_q : nco_gen_q};
    end
  end

  // Pads carry zero data and leave the loop state alone.
  always @(posedge clk) begin
    s1_data_q  <= mimo_data;
    s1_theta_q <= nco_theta_now;
    s1_freq_q  <= nco_freq_now;
  end

  assign nco_snap = s1_valid_q & s1_tag_q[BNQ_TAG_SNAP];
  assign nco_snap_theta = s1_theta_q;
  assign nco_snap_freq = s1_freq_q;

  // STAGE 2: LANE PHASES
  reg                       s2_valid_q;
  reg  [     BNQ_TAG_W-1:0] s2_tag_q;
  reg  [BNQ_SYM_DATA_W-1:0] s2_data_q;
  reg  [BNQ_TRIG_IDX_W-1:0] s2_idx_q                                       [0:BNQ_LANES-1];
  reg  [     BNQ_NCO_W-1:0] s2_freq_q;
  reg                       s2_first_q;
  reg                       s2_last_q;
  reg  [               2:0] s2_gen_q;  // block number and epoch generation

  wire [     BNQ_NCO_W-1:0] s1_freq2;
  wire [     BNQ_NCO_W-1:0] s1_lane_phase                                  [0:BNQ_LANES-1];

  assign s1_freq2 = s1_freq_q << 1;
  assign s1_lane_phase[0] = s1_theta_q;
  assign s1_lane_phase[1] = s1_theta_q + s1_freq_q;
  assign s1_lane_phase[2] = s1_theta_q + s1_freq2;
  assign s1_lane_phase[3] = s1_theta_q + s1_freq_q + s1_freq2;

  integer lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_tag_q   <= {BNQ_TAG_W{1'b0}};
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_gen_q   <= 3'd0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_tag_q   <= s1_tag_q;
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
      s2_gen_q   <= s1_gen_q;
    end
  end

  always @(posedge clk) begin
    s2_data_q <= s1_data_q;
    s2_freq_q <= s1_freq_q;
    for (lane = 0; lane < BNQ_LANES; lane = lane + 1) begin
      s2_idx_q[lane] <= s1_lane_phase[lane][BNQ_NCO_W-1-:BNQ_TRIG_IDX_W];
    end
  end

  // STAGE 3: TABLE
  reg                      s3_valid_q;
  reg [     BNQ_TAG_W-1:0] s3_tag_q;
  reg [BNQ_SYM_DATA_W-1:0] s3_data_q;
  reg [  2*BNQ_TRIG_W-1:0] s3_trig_q                                      [0:BNQ_LANES-1];
  reg [BNQ_TRIG_IDX_W-1:0] s3_idx_q;
  reg [     BNQ_NCO_W-1:0] s3_freq_q;
  reg                      s3_first_q;
  reg                      s3_last_q;
  reg [               2:0] s3_gen_q;  // block number and epoch generation

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_tag_q   <= {BNQ_TAG_W{1'b0}};
      s3_first_q <= 1'b0;
      s3_last_q  <= 1'b0;
      s3_gen_q   <= 3'd0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_tag_q   <= s2_tag_q;
      s3_first_q <= s2_first_q;
      s3_last_q  <= s2_last_q;
      s3_gen_q   <= s2_gen_q;
    end
  end

  always @(posedge clk) begin
    s3_data_q <= s2_data_q;
    s3_idx_q  <= s2_idx_q[0];
    s3_freq_q <= s2_freq_q;
    for (lane = 0; lane < BNQ_LANES; lane = lane + 1) begin
      s3_trig_q[lane] <= bnq_trig(s2_idx_q[lane]);
    end
  end

  // STAGE 4: PRODUCTS
  reg                      s4_valid_q;
  reg [     BNQ_TAG_W-1:0] s4_tag_q;
  reg [BNQ_TRIG_IDX_W-1:0] s4_idx_q;
  reg [     BNQ_NCO_W-1:0] s4_freq_q;
  reg                      s4_first_q;
  reg                      s4_last_q;
  reg [               2:0] s4_gen_q;  // block number and epoch generation
  reg [        PROD_W-1:0] s4_re_cos_q                                    [0:SYMS-1];
  reg [        PROD_W-1:0] s4_im_sin_q                                    [0:SYMS-1];
  reg [        PROD_W-1:0] s4_im_cos_q                                    [0:SYMS-1];
  reg [        PROD_W-1:0] s4_re_sin_q                                    [0:SYMS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
      s4_tag_q   <= {BNQ_TAG_W{1'b0}};
      s4_first_q <= 1'b0;
      s4_last_q  <= 1'b0;
      s4_gen_q   <= 3'd0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s4_tag_q   <= s3_tag_q;
      s4_first_q <= s3_first_q;
      s4_last_q  <= s3_last_q;
      s4_gen_q   <= s3_gen_q;
    end
  end

  genvar sym;
  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_prod
      wire signed [ BNQ_SYM_W-1:0] y_re;
      wire signed [ BNQ_SYM_W-1:0] y_im;
      wire signed [BNQ_TRIG_W-1:0] cosine;
      wire signed [BNQ_TRIG_W-1:0] sine;

      assign y_re   = s3_data_q[(2*sym)*BNQ_SYM_W+:BNQ_SYM_W];
      assign y_im   = s3_data_q[(2*sym+1)*BNQ_SYM_W+:BNQ_SYM_W];
      assign cosine = s3_trig_q[sym/BNQ_POLS][0+:BNQ_TRIG_W];
      assign sine   = s3_trig_q[sym/BNQ_POLS][BNQ_TRIG_W+:BNQ_TRIG_W];

      always @(posedge clk) begin
        s4_re_cos_q[sym] <= y_re * cosine;
        s4_im_sin_q[sym] <= y_im * sine;
        s4_im_cos_q[sym] <= y_im * cosine;
        s4_re_sin_q[sym] <= y_re * sine;
      end
    end
  endgenerate

  always @(posedge clk) begin
    s4_idx_q  <= s3_idx_q;
    s4_freq_q <= s3_freq_q;
  end

  // STAGE 5: ROUND AND SATURATE
  reg                       s5_valid_q;
  reg  [     BNQ_TAG_W-1:0] s5_tag_q;
  reg  [BNQ_SYM_DATA_W-1:0] s5_data_q;
  reg  [BNQ_TRIG_IDX_W-1:0] s5_idx_q;
  reg  [     BNQ_NCO_W-1:0] s5_freq_q;
  reg                       s5_first_q;
  reg                       s5_last_q;
  reg  [               2:0] s5_gen_q;  // block number and epoch generation
  reg  [ BNQ_SAT_CNT_W-1:0] s5_sat_q;

  wire [BNQ_SYM_DATA_W-1:0] s4_z;
  wire [        2*SYMS-1:0] s4_clip;

  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_round
      bnq_cpr_requant #(
          .SUM_W(SUM_W)
      ) u_requant_re (
          .requant_sum  ($signed(s4_re_cos_q[sym]) + $signed(s4_im_sin_q[sym])),
          .requant_value(s4_z[(2*sym)*BNQ_SYM_W+:BNQ_SYM_W]),
          .requant_clip (s4_clip[2*sym])
      );

      bnq_cpr_requant #(
          .SUM_W(SUM_W)
      ) u_requant_im (
          .requant_sum  ($signed(s4_im_cos_q[sym]) - $signed(s4_re_sin_q[sym])),
          .requant_value(s4_z[(2*sym+1)*BNQ_SYM_W+:BNQ_SYM_W]),
          .requant_clip (s4_clip[2*sym+1])
      );
    end
  endgenerate

  reg [BNQ_SAT_CNT_W-1:0] s4_clip_cnt;
  integer bit_idx;

  always @* begin
    s4_clip_cnt = {BNQ_SAT_CNT_W{1'b0}};
    for (bit_idx = 0; bit_idx < 2 * SYMS; bit_idx = bit_idx + 1) begin
      s4_clip_cnt = s4_clip_cnt + {{(BNQ_SAT_CNT_W - 1) {1'b0}}, s4_clip[bit_idx]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
      s5_tag_q   <= {BNQ_TAG_W{1'b0}};
      s5_first_q <= 1'b0;
      s5_last_q  <= 1'b0;
      s5_gen_q   <= 3'd0;
      s5_sat_q   <= {BNQ_SAT_CNT_W{1'b0}};
    end else begin
      s5_valid_q <= s4_valid_q;
      s5_tag_q   <= s4_tag_q;
      s5_first_q <= s4_first_q;
      s5_last_q  <= s4_last_q;
      s5_gen_q   <= s4_gen_q;
      s5_sat_q   <= (s4_valid_q & ~s4_tag_q[BNQ_TAG_PAD]) ? s4_clip_cnt : {BNQ_SAT_CNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    s5_data_q <= s4_z;
    s5_idx_q  <= s4_idx_q;
    s5_freq_q <= s4_freq_q;
  end

  assign nco_valid = s5_valid_q;
  assign nco_tag = s5_tag_q;
  assign nco_data = s5_data_q;
  assign nco_theta_idx = s5_idx_q;
  assign nco_freq = s5_freq_q;
  assign nco_blk_first = s5_first_q;
  assign nco_blk_last = s5_last_q;
  assign nco_gen = s5_gen_q[0];
  assign nco_blk_num_out = s5_gen_q[2:1];
  assign nco_sat = s5_sat_q;

endmodule

// Sample history, window take and 2x2 butterfly of the MIMO equalizer.
module bnq_mimo #(
    parameter LANES = 4,  // symbol lanes built
    parameter TAPS  = 15  // taps built per filter in each lane
) (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    in_valid,
    in_tag,
    in_data,
    adapt_taps,
    mimo_take,
    mimo_take_tag,
    mimo_regr,
    mimo_valid,
    mimo_tag,
    mimo_data,
    mimo_sat,
    mimo_snap,
    mimo_taps_used
);

  `include "bnq_defs.vh"

  localparam MIMO_LANE_DATA_W = BNQ_POLS * 2 * BNQ_MIMO_W;
  localparam MIMO_DATA_W = LANES * MIMO_LANE_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire in_valid;
  input wire [BNQ_TAG_W-1:0] in_tag;
  input wire [BNQ_IN_DATA_W-1:0] in_data;
  input wire [BNQ_TAPS_W-1:0] adapt_taps;
  output wire mimo_take;
  output wire [BNQ_TAG_W-1:0] mimo_take_tag;
  output wire [BNQ_REGR_W-1:0] mimo_regr;
  output wire mimo_valid;
  output wire [BNQ_TAG_W-1:0] mimo_tag;
  output wire [MIMO_DATA_W-1:0] mimo_data;
  output wire [BNQ_SAT_CNT_W-1:0] mimo_sat;
  output wire mimo_snap;  // the slot in stage 1 takes the snapshot
  output wire [BNQ_TAPS_W-1:0] mimo_taps_used;

  // HISTORY AND WINDOW SIZES
  localparam MIMO_GROUP_W = BNQ_POLS * 2 * BNQ_AGC_W;  // one sample instant, both polarizations
  localparam MIMO_HIST = 7;  // held slots, newest first
  localparam MIMO_VIEW = MIMO_HIST + 1;  // arriving slot and history
  localparam MIMO_EXT = MIMO_VIEW + 3;  // view with three not-yet-arrived slots in front
  localparam MIMO_WIN = 2 * LANES + 2 * BNQ_TAP_CENTER - 1;  // samples a window spans in mode 4
  localparam MIMO_LANE_WIN = TAPS;  // samples one lane reads
  localparam MIMO_TAP_FIRST = BNQ_TAP_CENTER - TAPS / 2;  // first tap a lane builds
  localparam MIMO_LANE_SKIP = 2 * BNQ_TAP_CENTER - MIMO_TAP_FIRST - TAPS + 1;  // lane 0 window start
  localparam MIMO_LANE_WIN_W = MIMO_LANE_WIN * MIMO_GROUP_W;
  localparam MIMO_LANE_TAPS_W = BNQ_FILTERS * TAPS * 2 * BNQ_TAP_W;
  localparam MIMO_PEND_W = 2;
  localparam MIMO_DEPTH = 5;  // register stages from the take to the output register

  // ARRIVING SLOT AND HISTORY
  reg  [BNQ_IN_DATA_W-1:0] mimo_hist_data_q[0:MIMO_HIST-1];
  reg  [    BNQ_TAG_W-1:0] mimo_hist_tag_q [0:MIMO_HIST-1];
  reg  [    MIMO_HIST-1:0] mimo_hist_vld_q;
  reg  [  MIMO_PEND_W-1:0] mimo_pend_q;

  wire [BNQ_IN_DATA_W-1:0] mimo_view_data  [0:MIMO_VIEW-1];
  wire [    BNQ_TAG_W-1:0] mimo_view_tag   [0:MIMO_VIEW-1];
  wire [    MIMO_VIEW-1:0] mimo_view_vld;
  wire [              2:0] mimo_avail;
  wire [              1:0] mimo_ctr;

  genvar v;
  generate
    for (v = 0; v < MIMO_VIEW; v = v + 1) begin : g_view
      if (v == 0) begin : g_head
        assign mimo_view_data[v] = in_valid ? in_data : mimo_hist_data_q[0];
        assign mimo_view_tag[v]  = in_valid ? in_tag : mimo_hist_tag_q[0];
        assign mimo_view_vld[v]  = in_valid | mimo_hist_vld_q[0];
      end else if (v < MIMO_HIST) begin : g_mid
        assign mimo_view_data[v] = in_valid ? mimo_hist_data_q[v-1] : mimo_hist_data_q[v];
        assign mimo_view_tag[v]  = in_valid ? mimo_hist_tag_q[v-1] : mimo_hist_tag_q[v];
        assign mimo_view_vld[v]  = in_valid ? mimo_hist_vld_q[v-1] : mimo_hist_vld_q[v];
      end else begin : g_tail
        assign mimo_view_data[v] = mimo_hist_data_q[v-1];
        assign mimo_view_tag[v]  = mimo_hist_tag_q[v-1];
        assign mimo_view_vld[v]  = in_valid & mimo_hist_vld_q[v-1];
      end
    end
  endgenerate

  // Slots arrived and not yet taken, the arriving one included. The oldest is the centre.
  assign mimo_avail = {1'b0, mimo_pend_q} + {2'b00, in_valid};
  assign mimo_ctr   = mimo_avail[1:0] - 2'd1;

  // CENTRE SLOT
  reg     [ BNQ_TAG_W-1:0] mimo_ctr_tag;
  reg                      mimo_ctr_pad;
  reg                      mimo_ctr_seg;
  reg     [           3:0] mimo_ctr_ntaps;
  reg     [BNQ_RATE_W-1:0] mimo_ctr_rate;
  reg     [           1:0] mimo_ctr_ahead;
  reg     [ BNQ_NTAPS-1:0] mimo_ctr_tapmask;
  reg     [ BNQ_LANES-1:0] mimo_ctr_lanes;
  reg     [ MIMO_VIEW-1:0] mimo_keep;
  reg                      mimo_boundary;
  reg                      mimo_complete;
  integer                  idx;
  integer                  tap;

  always @* begin
    mimo_ctr_tag = mimo_view_tag[{1'b0, mimo_ctr}];
    mimo_ctr_pad = mimo_ctr_tag[BNQ_TAG_PAD];
    mimo_ctr_seg = mimo_ctr_tag[BNQ_TAG_SEG];
    mimo_ctr_rate = mimo_ctr_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_RATE+:BNQ_RATE_W]
                                                : csr_cfg0[BNQ_CFG_RATE+:BNQ_RATE_W];
    mimo_ctr_ntaps = mimo_ctr_tag[BNQ_TAG_EPOCH] ? csr_cfg1[BNQ_CFG_NTAPS+:4]
                                                 : csr_cfg0[BNQ_CFG_NTAPS+:4];

    case (mimo_ctr_rate)
      BNQ_RATE_4: begin
        mimo_ctr_ahead = 2'd1;
        mimo_ctr_lanes = 4'b1111;
      end
      BNQ_RATE_2: begin
        mimo_ctr_ahead = 2'd2;
        mimo_ctr_lanes = 4'b0011;
      end
      default: begin
        mimo_ctr_ahead = 2'd3;
        mimo_ctr_lanes = 4'b0001;
      end
    endcase

    for (tap = 0; tap < BNQ_NTAPS; tap = tap + 1) begin
      mimo_ctr_tapmask[tap] = (2 * (tap > BNQ_TAP_CENTER ? tap - BNQ_TAP_CENTER : BNQ_TAP_CENTER - tap) + 1)
          <= mimo_ctr_ntaps;
    end

    // Pads carry zero data, but they are masked too so that the window never depends on it.
    for (idx = 0; idx < MIMO_VIEW; idx = idx + 1) begin
      mimo_keep[idx] = mimo_view_vld[idx] && !mimo_view_tag[idx][BNQ_TAG_PAD]
          && (mimo_view_tag[idx][BNQ_TAG_SEG] == mimo_ctr_seg) && !mimo_ctr_pad;
    end

    // A newer pad or a slot of another segment masks the rest of the look-ahead.
    mimo_boundary = 1'b0;
    for (idx = 0; idx < 3; idx = idx + 1) begin
      if (idx < mimo_ctr) begin
        mimo_boundary = mimo_boundary | mimo_view_tag[idx][BNQ_TAG_PAD]
            | (mimo_view_tag[idx][BNQ_TAG_SEG] != mimo_ctr_seg);
      end
    end

    mimo_complete = (mimo_avail != 3'd0)
        && (mimo_ctr_pad || (mimo_ctr >= mimo_ctr_ahead) || mimo_boundary);
  end

  // HISTORY SHIFT AND PENDING COUNT
  wire [MIMO_PEND_W-1:0] mimo_pend_next;
  integer hist;

  // At most three slots wait, because a slot with three newer ones is always complete.
  assign mimo_pend_next = mimo_pend_q + {1'b0, in_valid} - {1'b0, mimo_complete};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mimo_hist_vld_q <= {MIMO_HIST{1'b0}};
      mimo_pend_q <= {MIMO_PEND_W{1'b0}};
      for (hist = 0; hist < MIMO_HIST; hist = hist + 1) begin
        mimo_hist_tag_q[hist] <= {BNQ_TAG_W{1'b0}};
      end
    end else begin
      if (in_valid) begin
        mimo_hist_vld_q <= {mimo_hist_vld_q[MIMO_HIST-2:0], 1'b1};
        for (hist = 0; hist < MIMO_HIST; hist = hist + 1) begin
          mimo_hist_tag_q[hist] <= mimo_view_tag[hist];
        end
      end
      mimo_pend_q <= mimo_pend_next;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      for (hist = 0; hist < MIMO_HIST; hist = hist + 1) begin
        mimo_hist_data_q[hist] <= mimo_view_data[hist];
      end
    end
  end

  // WINDOW SELECT
  // Window sample w of a centre slot j in mode S is sample 2Sj - 7 + w. The extended view puts
  // three empty slots ahead of the newest, so a look-ahead slot that has not arrived reads zero.
  wire [MIMO_GROUP_W-1:0] mimo_ext_group[0:MIMO_EXT*BNQ_SAMPLES-1];
  wire [MIMO_GROUP_W-1:0] mimo_win_group[0:MIMO_WIN-1];

  genvar e;
  genvar s;
  generate
    for (e = 0; e < MIMO_EXT; e = e + 1) begin : g_ext
      for (s = 0; s < BNQ_SAMPLES; s = s + 1) begin : g_sample
        if (e < 3) begin : g_ahead
          assign mimo_ext_group[e*BNQ_SAMPLES+s] = {MIMO_GROUP_W{1'b0}};
        end else begin : g_seen
          assign mimo_ext_group[e*BNQ_SAMPLES+s] = mimo_keep[e-3]
              ? mimo_view_data[e-3][s*MIMO_GROUP_W+:MIMO_GROUP_W] : {MIMO_GROUP_W{1'b0}};
        end
      end
    end
  endgenerate

  genvar w;
  genvar m;
  generate
    for (w = 0; w < MIMO_WIN; w = w + 1) begin : g_win
      wire [MIMO_GROUP_W-1:0] mimo_mode_group[0:2];

      for (m = 0; m < 3; m = m + 1) begin : g_mode
        // Slot offset (positive is newer) and sample within that slot, for 2S = 8, 4, 2.
        localparam MIMO_SPAN = 8 >> m;
        localparam MIMO_REL = w - BNQ_TAP_CENTER;
        localparam MIMO_AHEAD = (MIMO_REL >= 0) ? MIMO_REL / MIMO_SPAN
            : -((MIMO_SPAN - 1 - MIMO_REL) / MIMO_SPAN);
        localparam MIMO_WITHIN = MIMO_REL - MIMO_AHEAD * MIMO_SPAN;
        localparam MIMO_INRANGE = (w < MIMO_SPAN + 2 * BNQ_TAP_CENTER - 1);
        wire [MIMO_GROUP_W-1:0] mimo_by_ctr[0:3];
        genvar cc;

        for (cc = 0; cc < 4; cc = cc + 1) begin : g_ctr
          if (MIMO_INRANGE) begin : g_used
            assign mimo_by_ctr[cc] = mimo_ext_group[(cc-MIMO_AHEAD+3)*BNQ_SAMPLES+MIMO_WITHIN];
          end else begin : g_unused
            assign mimo_by_ctr[cc] = {MIMO_GROUP_W{1'b0}};
          end
        end

        assign mimo_mode_group[m] = mimo_by_ctr[mimo_ctr];
      end

      assign mimo_win_group[w] = (mimo_ctr_rate == BNQ_RATE_4) ? mimo_mode_group[0]
          : (mimo_ctr_rate == BNQ_RATE_2) ? mimo_mode_group[1] : mimo_mode_group[2];
    end
  endgenerate

  // TAKE
  genvar k;
  generate
    for (k = 0; k < BNQ_NTAPS; k = k + 1) begin : g_regr
      assign mimo_regr[k*MIMO_GROUP_W+:MIMO_GROUP_W] = mimo_win_group[2*BNQ_TAP_CENTER-k];
    end
  endgenerate

  assign mimo_take     = mimo_complete;
  assign mimo_take_tag = mimo_ctr_tag;

  // STAGE 1: WINDOW REGISTER
  reg  [MIMO_WIN*MIMO_GROUP_W-1:0] mimo_win_s1;
  reg  [            BNQ_NTAPS-1:0] mimo_tapmask_s1;
  reg                              mimo_vld_s1;
  reg  [            BNQ_TAG_W-1:0] mimo_tag_s1;
  reg  [            BNQ_LANES-1:0] mimo_lanes_s1;
  wire [MIMO_WIN*MIMO_GROUP_W-1:0] mimo_win_flat;

  generate
    for (w = 0; w < MIMO_WIN; w = w + 1) begin : g_flat
      assign mimo_win_flat[w*MIMO_GROUP_W+:MIMO_GROUP_W] = mimo_win_group[w];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mimo_vld_s1   <= 1'b0;
      mimo_tag_s1   <= {BNQ_TAG_W{1'b0}};
      mimo_lanes_s1 <= {BNQ_LANES{1'b0}};
    end else begin
      mimo_vld_s1 <= mimo_complete;
      if (mimo_complete) begin
        mimo_tag_s1   <= mimo_ctr_tag;
        mimo_lanes_s1 <= mimo_ctr_pad ? {BNQ_LANES{1'b0}} : mimo_ctr_lanes;
      end
    end
  end

  always @(posedge clk) begin
    if (mimo_complete) begin
      mimo_win_s1 <= mimo_win_flat;
      mimo_tapmask_s1 <= mimo_ctr_tapmask;
    end
  end

  // TAPS IN USE
  // The multiply of a slot reads adapt_taps in the cycle after its take.
  wire [BNQ_TAPS_W-1:0] mimo_taps_s1;

  genvar f;
  generate
    for (f = 0; f < BNQ_FILTERS; f = f + 1) begin : g_filter
      for (k = 0; k < BNQ_NTAPS; k = k + 1) begin : g_tap
        assign mimo_taps_s1[(BNQ_NTAPS*f+k)*2*BNQ_TAP_W+:2*BNQ_TAP_W] =
            mimo_tapmask_s1[k] ? adapt_taps[(BNQ_NTAPS*f+k)*2*BNQ_TAP_W+:2*BNQ_TAP_W]
                               : {(2 * BNQ_TAP_W) {1'b0}};
      end
    end
  endgenerate

  assign mimo_snap = mimo_vld_s1 && mimo_tag_s1[BNQ_TAG_SNAP];
  assign mimo_taps_used = mimo_taps_s1;

  // TAPS THE LANES BUILD
  wire [MIMO_LANE_TAPS_W-1:0] mimo_lane_taps_s1;

  generate
    for (f = 0; f < BNQ_FILTERS; f = f + 1) begin : g_lane_filter
      for (k = 0; k < TAPS; k = k + 1) begin : g_tap
        assign mimo_lane_taps_s1[(TAPS*f+k)*2*BNQ_TAP_W+:2*BNQ_TAP_W] =
            mimo_taps_s1[(BNQ_NTAPS*f+MIMO_TAP_FIRST+k)*2*BNQ_TAP_W+:2*BNQ_TAP_W];
      end
    end
  endgenerate

  // BUTTERFLY LANES
  wire [MIMO_DATA_W-1:0] mimo_lane_y_s5;
  wire [LANES*BNQ_POLS*2-1:0] mimo_lane_clip_s5;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam MIMO_LANE_BASE = (2 * lane + MIMO_LANE_SKIP) * MIMO_GROUP_W;

      bnq_mimo_lane #(
          .TAPS(TAPS)
      ) u_lane (
          .clk              (clk),
          .mimo_win_s1      (mimo_win_s1[MIMO_LANE_BASE+:MIMO_LANE_WIN_W]),
          .mimo_taps_s1     (mimo_lane_taps_s1),
          .mimo_lane_y_s5   (mimo_lane_y_s5[lane*MIMO_LANE_DATA_W+:MIMO_LANE_DATA_W]),
          .mimo_lane_clip_s5(mimo_lane_clip_s5[lane*BNQ_POLS*2+:BNQ_POLS*2])
      );
    end
  endgenerate

  // SLOT CONTROL PIPELINE
  reg [BNQ_TAG_W-1:0] mimo_tag_pipe_q[2:MIMO_DEPTH];
  reg [BNQ_LANES-1:0] mimo_lanes_pipe_q[2:MIMO_DEPTH];
  reg [MIMO_DEPTH:2] mimo_vld_pipe_q;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mimo_vld_pipe_q <= {(MIMO_DEPTH - 1) {1'b0}};
      for (stage = 2; stage <= MIMO_DEPTH; stage = stage + 1) begin
        mimo_tag_pipe_q[stage]   <= {BNQ_TAG_W{1'b0}};
        mimo_lanes_pipe_q[stage] <= {BNQ_LANES{1'b0}};
      end
    end else begin
      mimo_vld_pipe_q[2]   <= mimo_vld_s1;
      mimo_tag_pipe_q[2]   <= mimo_tag_s1;
      mimo_lanes_pipe_q[2] <= mimo_lanes_s1;
      for (stage = 3; stage <= MIMO_DEPTH; stage = stage + 1) begin
        mimo_vld_pipe_q[stage]   <= mimo_vld_pipe_q[stage-1];
        mimo_tag_pipe_q[stage]   <= mimo_tag_pipe_q[stage-1];
        mimo_lanes_pipe_q[stage] <= mimo_lanes_pipe_q[stage-1];
      end
    end
  end

  // STAGE 6: OUTPUT
  reg                         mimo_vld_s6;
  reg     [    BNQ_TAG_W-1:0] mimo_tag_s6;
  reg     [  MIMO_DATA_W-1:0] mimo_data_s6;
  reg     [BNQ_SAT_CNT_W-1:0] mimo_sat_s6;
  reg     [  MIMO_DATA_W-1:0] mimo_data_next;
  reg     [BNQ_SAT_CNT_W-1:0] mimo_sat_next;
  integer                     lane_i;
  integer                     comp;

  always @* begin
    mimo_data_next = {MIMO_DATA_W{1'b0}};
    mimo_sat_next  = {BNQ_SAT_CNT_W{1'b0}};
    for (lane_i = 0; lane_i < LANES; lane_i = lane_i + 1) begin
      if (mimo_lanes_pipe_q[MIMO_DEPTH][lane_i]) begin
        mimo_data_next[lane_i*MIMO_LANE_DATA_W+:MIMO_LANE_DATA_W] = mimo_lane_y_s5[lane_i*MIMO_LANE_DATA_W+:MIMO_LANE_DATA_W];
        for (comp = 0; comp < BNQ_POLS * 2; comp = comp + 1) begin
          mimo_sat_next = mimo_sat_next + {{(BNQ_SAT_CNT_W - 1) {1'b0}}, mimo_lane_clip_s5[lane_i*BNQ_POLS*2+comp]};
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mimo_vld_s6  <= 1'b0;
      mimo_tag_s6  <= {BNQ_TAG_W{1'b0}};
      mimo_data_s6 <= {MIMO_DATA_W{1'b0}};
      mimo_sat_s6  <= {BNQ_SAT_CNT_W{1'b0}};
    end else begin
      mimo_vld_s6  <= mimo_vld_pipe_q[MIMO_DEPTH];
      mimo_tag_s6  <= mimo_tag_pipe_q[MIMO_DEPTH];
      mimo_data_s6 <= mimo_data_next;
      mimo_sat_s6  <= mimo_vld_pipe_q[MIMO_DEPTH] ? mimo_sat_next : {BNQ_SAT_CNT_W{1'b0}};
    end
  end

  assign mimo_valid = mimo_vld_s6;
  assign mimo_tag   = mimo_tag_s6;
  assign mimo_data  = mimo_data_s6;
  assign mimo_sat   = mimo_sat_s6;

endmodule

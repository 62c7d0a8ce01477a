// Input buffer, slot cutter, stream and epoch tagging, and AGC of both polarizations.
module bnq_in (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
    csr_cfg0,
    csr_cfg1,
    drain_ready,
    csr_epoch,
    csr_land_ok,
    drain_hold,
    mon_snap_arm,
    out_time,
    in_land,
    in_fresh,
    in_snap,
    in_valid,
    in_tag,
    in_data,
    in_stamp_valid,
    in_stamp,
    in_beat,
    in_overrun,
    in_short,
    in_sat_agc,
    in_sat_loop
);

  `include "bnq_defs.vh"

  localparam IN_SAMPLE_W = BNQ_POLS * 2 * BNQ_IN_W;  // one input sample, both polarizations
  localparam IN_POL_W = BNQ_SAMPLES * 2 * BNQ_IN_W;  // one polarization of a slot
  localparam IN_AGC_W = BNQ_SAMPLES * 2 * BNQ_AGC_W;
  localparam IN_VALUES = BNQ_SAMPLES * 2;
  localparam IN_COUNT_W = 5;
  localparam IN_SLOT_W = 2;
  localparam IN_PAD_W = 6;
  localparam IN_SHIFT_W = 4;

  localparam [IN_COUNT_W-1:0] IN_SEGMENT_MIN = BNQ_MIN_STREAM;
  localparam [IN_PAD_W-1:0] IN_PADS = BNQ_PADS;

  input wire clk;
  input wire rst_n;

  // INPUT STREAM
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [BNQ_S_TDATA_W-1:0] s_axis_tdata;
  input wire [0:0] s_axis_tuser;
  input wire s_axis_tlast;

  // SETTINGS
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire drain_ready;  // input open, low in either reset and in the hold
  input wire csr_epoch;
  input wire csr_land_ok;
  input wire drain_hold;  // the datapath reset waits for the slots in flight
  input wire mon_snap_arm;
  input wire [BNQ_TIME_W-1:0] out_time;
  output wire in_land;
  output wire in_fresh;  // no beat kept since the reset, as seen by an arriving beat
  output wire in_snap;  // the arriving beat takes the snapshot mark

  // SLOTS
  output wire in_valid;
  output wire [BNQ_TAG_W-1:0] in_tag;
  output wire [BNQ_IN_DATA_W-1:0] in_data;

  // ARRIVAL STAMP
  output wire in_stamp_valid;
  output wire [BNQ_TIME_W-1:0] in_stamp;

  // EVENTS
  output wire in_beat;
  output wire in_overrun;
  output wire in_short;
  output reg [BNQ_SAT_CNT_W-1:0] in_sat_agc;
  output reg [BNQ_SAT_CNT_W-1:0] in_sat_loop;

  genvar lane;
  genvar pol;
  genvar comp;
  integer value;

  // ARRIVAL
  wire in_arrive = s_axis_tvalid && s_axis_tready;
  wire in_sof = s_axis_tuser[0];

  reg in_cut_valid_q;
  reg in_wait_valid_q;
  reg in_wait_land_q;

  // The waiting place can only be full while the cutter is busy, so it alone decides an overrun.
  wire in_full = in_wait_valid_q;
  wire in_replace = in_arrive && in_full && in_sof;
  wire in_drop = in_arrive && in_full && !in_sof;
  wire in_accept = in_arrive && !in_drop;

  assign s_axis_tready = drain_ready;
  assign in_beat = in_arrive;
  assign in_overrun = in_arrive && in_full;

  // STREAM STATE
  // A replaced beat must leave no trace, so the state before its arrival is kept and reused.
  reg in_stream_q;
  reg [IN_COUNT_W-1:0] in_count_q;
  reg in_seg_q;
  reg in_fresh_q;
  reg in_snap_stream_q;
  reg [IN_COUNT_W-1:0] in_snap_count_q;
  reg in_snap_seg_q;
  reg in_snap_fresh_q;

  wire in_base_stream = in_replace ? in_snap_stream_q : in_stream_q;
  wire [IN_COUNT_W-1:0] in_base_count = in_replace ? in_snap_count_q : in_count_q;
  wire in_base_seg = in_replace ? in_snap_seg_q : in_seg_q;
  wire in_base_fresh = in_replace ? in_snap_fresh_q : in_fresh_q;

  // LANDING AND SEGMENTS
  wire in_starts = !in_base_stream;
  wire in_inherit = in_replace && in_wait_land_q;
  wire in_counted = in_base_count >= IN_SEGMENT_MIN;
  wire in_land_own = in_accept && in_sof && csr_land_ok && !in_inherit && (in_starts || in_counted);
  wire in_mark = in_inherit || in_land_own;
  wire in_new_seg = in_starts || in_mark;
  wire [IN_COUNT_W-1:0] in_next_count = in_new_seg ? {{(IN_COUNT_W - 1) {1'b0}}, 1'b1} :
      in_counted ? IN_SEGMENT_MIN : in_base_count + 1'b1;
  wire in_honour = s_axis_tlast && (in_next_count >= IN_SEGMENT_MIN);

  assign in_land  = in_land_own;
  assign in_fresh = in_base_fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_stream_q      <= 1'b0;
      in_count_q       <= {IN_COUNT_W{1'b0}};
      in_seg_q         <= 1'b0;
      in_fresh_q       <= 1'b1;
      in_snap_stream_q <= 1'b0;
      in_snap_count_q  <= {IN_COUNT_W{1'b0}};
      in_snap_seg_q    <= 1'b0;
      in_snap_fresh_q  <= 1'b1;
    end else if (in_accept) begin
      in_stream_q      <= !in_honour;
      in_count_q       <= in_next_count;
      in_seg_q         <= in_base_seg ^ in_new_seg;
      in_fresh_q       <= 1'b0;
      in_snap_stream_q <= in_base_stream;
      in_snap_count_q  <= in_base_count;
      in_snap_seg_q    <= in_base_seg;
      in_snap_fresh_q  <= in_base_fresh;
    end
  end

  // BEAT RECORD
  localparam IN_REC_SOF = 0;
  localparam IN_REC_LAST = 1;
  localparam IN_REC_SHORT = 2;
  localparam IN_REC_EPOCH = 3;
  localparam IN_REC_SEG = 4;
  localparam IN_REC_ESTART = 5;
  localparam IN_REC_SSTART = 6;
  localparam IN_REC_SNAP = 7;
  localparam IN_REC_FLAGS = 8;

  wire [IN_REC_FLAGS-1:0] in_arrive_flags;
  assign in_arrive_flags[IN_REC_SOF] = in_sof;
  assign in_arrive_flags[IN_REC_LAST] = in_honour;
  assign in_arrive_flags[IN_REC_SHORT] = s_axis_tlast && !in_honour;
  assign in_arrive_flags[IN_REC_EPOCH] = csr_epoch ^ in_land_own;
  assign in_arrive_flags[IN_REC_SEG] = in_base_seg ^ in_new_seg;
  assign in_arrive_flags[IN_REC_ESTART] = in_mark || in_base_fresh;
  assign in_arrive_flags[IN_REC_SSTART] = in_starts;

  // BUFFER PLACES
  reg [BNQ_S_TDATA_W-1:0] in_cut_data_q;
  reg [IN_REC_FLAGS-1:0] in_cut_flags_q;
  reg [BNQ_TIME_W-1:0] in_cut_stamp_q;
  reg [IN_SLOT_W-1:0] in_cut_slot_q;
  reg [BNQ_S_TDATA_W-1:0] in_wait_data_q;
  reg [IN_REC_FLAGS-1:0] in_wait_flags_q;
  reg [BNQ_TIME_W-1:0] in_wait_stamp_q;

  // SNAPSHOT MARK
  // A replacing beat inherits the mark of the beat it replaces, like a landing.
  assign in_snap = in_accept && mon_snap_arm;
  assign in_arrive_flags[IN_REC_SNAP] = in_snap || (in_replace && in_wait_flags_q[IN_REC_SNAP]);

  wire [BNQ_CFG_W-1:0] in_cut_cfg = in_cut_flags_q[IN_REC_EPOCH] ? csr_cfg1 : csr_cfg0;
  wire [BNQ_RATE_W-1:0] in_cut_rate = in_cut_cfg[BNQ_CFG_RATE+:BNQ_RATE_W];
  reg [IN_SLOT_W-1:0] in_cut_last_slot;

  always @(*) begin
    case (in_cut_rate)
      BNQ_RATE_4: in_cut_last_slot = 2'd0;
      BNQ_RATE_2: in_cut_last_slot = 2'd1;
      default:    in_cut_last_slot = 2'd3;
    endcase
  end

  // A beat that would start its cutting after the write that sets DP_RESET is dropped with the waiting
  // one, so the datapath finishes exactly the beats that entered the cutter before the write.
  wire in_kill = drain_hold && in_cut_valid_q && (in_cut_slot_q == {IN_SLOT_W{1'b0}});
  wire in_cut_live = in_cut_valid_q && !in_kill;
  wire in_cut_first = in_cut_live && (in_cut_slot_q == {IN_SLOT_W{1'b0}});
  wire in_cut_done = in_cut_live && (in_cut_slot_q == in_cut_last_slot);
  wire in_cut_free = !in_cut_live || in_cut_done;
  wire in_take_wait = in_cut_free && in_wait_valid_q && !in_replace && !drain_hold;
  wire in_take_arrival = in_cut_free && in_accept && !in_take_wait;
  wire in_hold_arrival = !in_cut_free && in_accept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cut_valid_q  <= 1'b0;
      in_cut_slot_q   <= {IN_SLOT_W{1'b0}};
      in_wait_valid_q <= 1'b0;
      in_wait_land_q  <= 1'b0;
    end else begin
      if (in_cut_free) begin
        in_cut_valid_q <= in_take_wait || in_take_arrival;
        in_cut_slot_q  <= {IN_SLOT_W{1'b0}};
      end else begin
        in_cut_slot_q <= in_cut_slot_q + 1'b1;
      end

      if (drain_hold) begin
        in_wait_valid_q <= 1'b0;
        in_wait_land_q  <= 1'b0;
      end else if (in_hold_arrival) begin
        in_wait_valid_q <= 1'b1;
        in_wait_land_q  <= in_mark;
      end else if (in_cut_free) begin
        in_wait_valid_q <= 1'b0;
        in_wait_land_q  <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cut_flags_q  <= {IN_REC_FLAGS{1'b0}};
      in_wait_flags_q <= {IN_REC_FLAGS{1'b0}};
    end else begin
      if (in_take_wait) begin
        in_cut_flags_q <= in_wait_flags_q;
      end else if (in_take_arrival) begin
        in_cut_flags_q <= in_arrive_flags;
      end

      if (in_hold_arrival) begin
        in_wait_flags_q <= in_arrive_flags;
      end
    end
  end

  always @(posedge clk) begin
    if (in_take_wait) begin
      in_cut_data_q  <= in_wait_data_q;
      in_cut_stamp_q <= in_wait_stamp_q;
    end else if (in_take_arrival) begin
      in_cut_data_q  <= s_axis_tdata;
      in_cut_stamp_q <= out_time;
    end

    if (in_hold_arrival) begin
      in_wait_data_q  <= s_axis_tdata;
      in_wait_stamp_q <= out_time;
    end
  end

  assign in_stamp_valid = in_cut_first;
  assign in_stamp = in_cut_stamp_q;
  assign in_short = in_cut_first && in_cut_flags_q[IN_REC_SHORT];

  // DRAIN PADS
  // The datapath reset drains the windows as a tlast does, once the beat in the cutter is done.
  reg [IN_PAD_W-1:0] in_pads_q;
  reg in_pad_epoch_q;
  reg in_pad_seg_q;
  reg in_last_epoch_q;
  reg in_last_seg_q;
  reg in_drained_q;
  wire in_pad = !in_cut_live && (in_pads_q != {IN_PAD_W{1'b0}});
  wire in_drain_start = drain_hold && !in_drained_q && in_cut_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_last_epoch_q <= 1'b0;
      in_last_seg_q   <= 1'b0;
      in_drained_q    <= 1'b0;
    end else begin
      if (in_cut_live) begin
        in_last_epoch_q <= in_cut_flags_q[IN_REC_EPOCH];
        in_last_seg_q   <= in_cut_flags_q[IN_REC_SEG];
      end
      if (in_drain_start) begin
        in_drained_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pads_q      <= {IN_PAD_W{1'b0}};
      in_pad_epoch_q <= 1'b0;
      in_pad_seg_q   <= 1'b0;
    end else if (in_take_wait || in_take_arrival) begin
      in_pads_q <= {IN_PAD_W{1'b0}};
    end else if (in_cut_done && in_cut_flags_q[IN_REC_LAST]) begin
      in_pads_q      <= IN_PADS;
      in_pad_epoch_q <= in_cut_flags_q[IN_REC_EPOCH];
      in_pad_seg_q   <= in_cut_flags_q[IN_REC_SEG];
    end else if (in_drain_start) begin
      in_pads_q      <= IN_PADS;
      in_pad_epoch_q <= in_cut_live ? in_cut_flags_q[IN_REC_EPOCH] : in_last_epoch_q;
      in_pad_seg_q   <= in_cut_live ? in_cut_flags_q[IN_REC_SEG] : in_last_seg_q;
    end else if (in_pad) begin
      in_pads_q <= in_pads_q - 1'b1;
    end
  end

  // SLOT TAG
  reg [BNQ_TAG_W-1:0] in_cut_tag;

  always @(*) begin
    in_cut_tag = {BNQ_TAG_W{1'b0}};
    if (in_cut_live) begin
      in_cut_tag[BNQ_TAG_EPOCH]  = in_cut_flags_q[IN_REC_EPOCH];
      in_cut_tag[BNQ_TAG_SEG]    = in_cut_flags_q[IN_REC_SEG];
      in_cut_tag[BNQ_TAG_SOF]    = in_cut_first && in_cut_flags_q[IN_REC_SOF];
      in_cut_tag[BNQ_TAG_BEAT]   = in_cut_first;
      in_cut_tag[BNQ_TAG_LAST]   = in_cut_done && in_cut_flags_q[IN_REC_LAST];
      in_cut_tag[BNQ_TAG_ESTART] = in_cut_first && in_cut_flags_q[IN_REC_ESTART];
      in_cut_tag[BNQ_TAG_SSTART] = in_cut_first && in_cut_flags_q[IN_REC_SSTART];
      in_cut_tag[BNQ_TAG_SNAP]   = in_cut_first && in_cut_flags_q[IN_REC_SNAP];
    end else begin
      in_cut_tag[BNQ_TAG_PAD]   = 1'b1;
      in_cut_tag[BNQ_TAG_EPOCH] = in_pad_epoch_q;
      in_cut_tag[BNQ_TAG_SEG]   = in_pad_seg_q;
    end
  end

  // SLOT SAMPLES
  // Lane k of slot q takes sample 2Sq + k; lanes from 2S on are zero.
  wire [IN_SAMPLE_W-1:0] in_cut_sample [0:BNQ_SAMPLES-1];
  wire [IN_SAMPLE_W-1:0] in_slot_sample[0:BNQ_SAMPLES-1];

  generate
    for (lane = 0; lane < BNQ_SAMPLES; lane = lane + 1) begin : g_lane
      assign in_cut_sample[lane] = in_cut_data_q[lane*IN_SAMPLE_W+:IN_SAMPLE_W];

      if (lane < 2) begin : g_all_rates
        assign in_slot_sample[lane] = (in_cut_rate == BNQ_RATE_4) ? in_cut_sample[lane] :
            (in_cut_rate == BNQ_RATE_2) ? in_cut_sample[{in_cut_slot_q[0], 2'b00}+lane] :
            in_cut_sample[{in_cut_slot_q, 1'b0}+lane];
      end else if (lane < 4) begin : g_rate_2
        assign in_slot_sample[lane] = (in_cut_rate == BNQ_RATE_4) ? in_cut_sample[lane] :
            (in_cut_rate == BNQ_RATE_2) ? in_cut_sample[{in_cut_slot_q[0], 2'b00}+lane] :
            {IN_SAMPLE_W{1'b0}};
      end else begin : g_rate_4
        assign in_slot_sample[lane] = (in_cut_rate == BNQ_RATE_4) ? in_cut_sample[lane] :
            {IN_SAMPLE_W{1'b0}};
      end
    end
  endgenerate

  // CUTTER OUTPUT
  reg in_valid_s1;
  reg [BNQ_TAG_W-1:0] in_tag_s1;
  reg [IN_POL_W-1:0] in_x_s1[0:BNQ_POLS-1];
  reg [BNQ_RATE_W-1:0] in_rate_s1;
  reg in_restart_s1;
  reg in_agc_en_s1;
  reg [IN_SHIFT_W-1:0] in_agc_shift_s1;
  reg [BNQ_GAIN_W-1:0] in_agc_init_s1;
  reg [BNQ_GAIN_W-1:0] in_agc_target_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
      in_tag_s1   <= {BNQ_TAG_W{1'b0}};
    end else begin
      in_valid_s1 <= in_cut_live || in_pad;
      in_tag_s1   <= in_cut_tag;
    end
  end

  always @(posedge clk) begin
    for (value = 0; value < BNQ_SAMPLES; value = value + 1) begin
      if (in_cut_live) begin
        in_x_s1[0][value*2*BNQ_IN_W+:2*BNQ_IN_W] <= in_slot_sample[value][0+:2*BNQ_IN_W];
        in_x_s1[1][value*2*BNQ_IN_W+:2*BNQ_IN_W] <= in_slot_sample[value][2*BNQ_IN_W+:2*BNQ_IN_W];
      end else begin
        in_x_s1[0][value*2*BNQ_IN_W+:2*BNQ_IN_W] <= {(2 * BNQ_IN_W) {1'b0}};
        in_x_s1[1][value*2*BNQ_IN_W+:2*BNQ_IN_W] <= {(2 * BNQ_IN_W) {1'b0}};
      end
    end
    in_rate_s1       <= in_cut_rate;
    in_restart_s1    <= in_cut_cfg[BNQ_CFG_RESTART];
    in_agc_en_s1     <= in_cut_cfg[BNQ_CFG_AGC_EN];
    in_agc_shift_s1  <= in_cut_cfg[BNQ_CFG_AGC_SHIFT+:IN_SHIFT_W];
    in_agc_init_s1   <= in_cut_cfg[BNQ_CFG_AGC_INIT+:BNQ_GAIN_W];
    in_agc_target_s1 <= in_cut_cfg[BNQ_CFG_AGC_TARGET+:BNQ_GAIN_W];
  end

  // AGC
  wire [IN_AGC_W-1:0] in_y_s3[0:BNQ_POLS-1];
  wire [IN_VALUES-1:0] in_clip_s3[0:BNQ_POLS-1];
  wire [BNQ_POLS-1:0] in_clamp;
  wire in_data_s1 = !in_tag_s1[BNQ_TAG_PAD];

  generate
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin : g_pol
      bnq_agc u_agc (
          .clk           (clk),
          .rst_n         (rst_n),
          .agc_valid_s1  (in_valid_s1),
          .agc_data_s1   (in_data_s1),
          .agc_estart_s1 (in_tag_s1[BNQ_TAG_ESTART]),
          .agc_restart_s1(in_restart_s1),
          .agc_rate_s1   (in_rate_s1),
          .agc_en_s1     (in_agc_en_s1),
          .agc_shift_s1  (in_agc_shift_s1),
          .agc_init_s1   (in_agc_init_s1),
          .agc_target_s1 (in_agc_target_s1),
          .agc_x_s1      (in_x_s1[pol]),
          .agc_y_s3      (in_y_s3[pol]),
          .agc_clip_s3   (in_clip_s3[pol]),
          .agc_clamp     (in_clamp[pol])
      );
    end
  endgenerate

  // SLOT PIPELINE
  reg in_valid_s2;
  reg [BNQ_TAG_W-1:0] in_tag_s2;
  reg in_valid_s3;
  reg [BNQ_TAG_W-1:0] in_tag_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s2 <= 1'b0;
      in_tag_s2   <= {BNQ_TAG_W{1'b0}};
      in_valid_s3 <= 1'b0;
      in_tag_s3   <= {BNQ_TAG_W{1'b0}};
    end else begin
      in_valid_s2 <= in_valid_s1;
      in_tag_s2   <= in_tag_s1;
      in_valid_s3 <= in_valid_s2;
      in_tag_s3   <= in_tag_s2;
    end
  end

  assign in_valid = in_valid_s3;
  assign in_tag   = in_tag_s3;

  generate
    for (lane = 0; lane < BNQ_SAMPLES; lane = lane + 1) begin : g_data_lane
      for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin : g_data_pol
        for (comp = 0; comp < 2; comp = comp + 1) begin : g_data_comp
          assign in_data[((2*lane+pol)*2+comp)*BNQ_AGC_W+:BNQ_AGC_W] =
              in_y_s3[pol][(2*lane+comp)*BNQ_AGC_W+:BNQ_AGC_W];
        end
      end
    end
  endgenerate

  // SATURATION COUNTS
  reg [BNQ_SAT_CNT_W-1:0] in_clip_count;

  always @(*) begin
    in_clip_count = {BNQ_SAT_CNT_W{1'b0}};
    for (value = 0; value < IN_VALUES; value = value + 1) begin
      in_clip_count = in_clip_count + in_clip_s3[0][value] + in_clip_s3[1][value];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sat_agc  <= {BNQ_SAT_CNT_W{1'b0}};
      in_sat_loop <= {BNQ_SAT_CNT_W{1'b0}};
    end else begin
      in_sat_agc  <= (in_valid_s3 && !in_tag_s3[BNQ_TAG_PAD]) ? in_clip_count : {BNQ_SAT_CNT_W{1'b0}};
      in_sat_loop <= {{(BNQ_SAT_CNT_W - 1) {1'b0}}, in_clamp[0]} + {{(BNQ_SAT_CNT_W - 1) {1'b0}}, in_clamp[1]};
    end
  end

endmodule

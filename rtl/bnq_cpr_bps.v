// Blind phase search window, history and arg-min of the carrier recovery.
module bnq_cpr_bps #(
    parameter PHASES = 64,  // phases 0 to PHASES-1 are built
    parameter LANES  = 4    // lanes of a slot that reach the search
) (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    nco_valid,
    nco_tag,
    nco_data,
    nco_theta_idx,
    nco_loop,
    bps_valid,
    bps_tag,
    bps_data,
    bps_theta_idx,
    bps_loop,
    bps_phase
);

  `include "bnq_defs.vh"

  localparam PHASE_IDX_W = 6;
  localparam LOOP_W = BNQ_NCO_W + 5;  // frequency, block start and end, block number, generation

  input wire clk;
  input wire rst_n;
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire nco_valid;
  input wire [BNQ_TAG_W-1:0] nco_tag;
  input wire [BNQ_SYM_DATA_W-1:0] nco_data;
  input wire [BNQ_TRIG_IDX_W-1:0] nco_theta_idx;
  input wire [LOOP_W-1:0] nco_loop;
  output wire bps_valid;
  output wire [BNQ_TAG_W-1:0] bps_tag;
  output wire [BNQ_SYM_DATA_W-1:0] bps_data;
  output wire [BNQ_TRIG_IDX_W-1:0] bps_theta_idx;
  output wire [LOOP_W-1:0] bps_loop;
  output wire [BNQ_POLS*PHASE_IDX_W-1:0] bps_phase;

  localparam SYMS = LANES * BNQ_POLS;
  localparam POINTS = BNQ_POLS * PHASES;
  localparam METRIC_DELAY = 4;
  localparam SLOT_SUM_W = BNQ_DIST_W + 2;  // up to four symbols
  localparam WIN_W = 16;  // up to 64 symbols
  localparam ARGMIN_W = WIN_W + 1;  // excluded phases carry the top bit
  localparam GROUP_SIZE = 8;  // phases of one first-stage arg-min tree
  localparam GROUPS = 1 << $clog2((PHASES + GROUP_SIZE - 1) / GROUP_SIZE);
  localparam GROUP_NODES = GROUPS - 1;
  localparam TREE_PHASES = GROUPS * GROUP_SIZE;
  localparam HIST_DEPTH = 128;
  localparam POS_W = 7;
  localparam FILL_W = 8;
  localparam SEG_ID_W = 3;
  localparam AHEAD_W = 6;  // look-ahead N/(2S), 1 to 32 slots
  localparam OFFSET_W = 6;
  localparam DATA_W = LOOP_W + BNQ_TRIG_IDX_W + BNQ_TAG_W + BNQ_SYM_DATA_W;

  // Per-position control: epoch, segment start, pad, segment id and look-ahead.
  localparam CTL_AHEAD = 0;
  localparam CTL_ID = CTL_AHEAD + AHEAD_W;
  localparam CTL_PAD = CTL_ID + SEG_ID_W;
  localparam CTL_START = CTL_PAD + 1;
  localparam CTL_EPOCH = CTL_START + 1;
  localparam CTL_W = CTL_EPOCH + 1;

  // ARRIVING SLOT
  wire [ BNQ_CFG_W-1:0] arr_cfg;
  wire [BNQ_RATE_W-1:0] arr_rate;
  wire                  arr_data;
  wire                  arr_start;
  wire [   AHEAD_W-1:0] arr_ahead;
  wire [  SEG_ID_W-1:0] arr_id;
  reg  [  SEG_ID_W-1:0] arr_id_q;
  reg  [     POS_W-1:0] arr_pos_q;
  reg  [ BNQ_LANES-1:0] arr_lanes;

  assign arr_cfg = nco_tag[BNQ_TAG_EPOCH] ? csr_cfg1 : csr_cfg0;
  assign arr_rate = arr_cfg[BNQ_CFG_RATE+:BNQ_RATE_W];
  assign arr_data = nco_valid & ~nco_tag[BNQ_TAG_PAD];
  assign arr_start = arr_data & (nco_tag[BNQ_TAG_SSTART] | nco_tag[BNQ_TAG_ESTART]);
  assign arr_id = arr_start ? arr_id_q + 1'b1 : arr_id_q;

  // Pads need no window, so they leave as soon as the slots ahead of them have.
  assign arr_ahead = nco_tag[BNQ_TAG_PAD] ? {AHEAD_W{1'b0}} :
      ({{(AHEAD_W - 4) {1'b0}}, {1'b0, arr_cfg[BNQ_CFG_BPS_N+:3]} + 4'd1} << arr_rate);

  always @* begin
    case (arr_rate)
      BNQ_RATE_4: arr_lanes = 4'b1111;
      BNQ_RATE_2: arr_lanes = 4'b0011;
      default: arr_lanes = 4'b0001;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_id_q  <= {SEG_ID_W{1'b0}};
      arr_pos_q <= {POS_W{1'b0}};
    end else if (nco_valid) begin
      arr_id_q  <= arr_id;
      arr_pos_q <= arr_pos_q + 1'b1;
    end
  end

  // POSITION CONTROL
  reg [CTL_W-1:0] ctl_q[0:HIST_DEPTH-1];

  always @(posedge clk) begin
    if (nco_valid) begin
      ctl_q[arr_pos_q] <= {
        nco_tag[BNQ_TAG_EPOCH], arr_start, nco_tag[BNQ_TAG_PAD], arr_id, arr_ahead
      };
    end
  end

  // SLOT DATA
  wire [DATA_W-1:0] dat_rdata;
  wire              dat_re;
  wire [ POS_W-1:0] dat_raddr;

  bnq_ram_1r1w #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk  (clk),
      .we   (nco_valid),
      .waddr(arr_pos_q),
      .wdata({nco_loop, nco_theta_idx, nco_tag, nco_data}),
      .re   (dat_re),
      .raddr(dat_raddr),
      .rdata(dat_rdata)
  );

  // TEST-POINT DISTANCES
  wire [PHASES*BNQ_DIST_W-1:0] met_dist[0:SYMS-1];

  genvar sym;
  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_metric
      bnq_cpr_metric #(
          .PHASES(PHASES)
      ) u_metric (
          .clk      (clk),
          .sym_re   (nco_data[(2*sym)*BNQ_SYM_W+:BNQ_SYM_W]),
          .sym_im   (nco_data[(2*sym+1)*BNQ_SYM_W+:BNQ_SYM_W]),
          .dec_shift(arr_cfg[BNQ_CFG_DEC_SHIFT+:4]),
          .fmt      (arr_cfg[BNQ_CFG_FMT+:BNQ_FMT_W]),
          .sym_dist (met_dist[sym])
      );
    end
  endgenerate

  reg     [METRIC_DELAY-1:0] met_valid_q;
  reg     [METRIC_DELAY-1:0] met_data_q;
  reg     [METRIC_DELAY-1:0] met_start_q;
  reg     [    SEG_ID_W-1:0] met_id_q    [0:METRIC_DELAY-1];
  reg     [     AHEAD_W-1:0] met_ahead_q [0:METRIC_DELAY-1];
  reg     [   BNQ_LANES-1:0] met_lanes_q [0:METRIC_DELAY-1];
  integer                    stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      met_valid_q <= {METRIC_DELAY{1'b0}};
      met_data_q  <= {METRIC_DELAY{1'b0}};
      met_start_q <= {METRIC_DELAY{1'b0}};
    end else begin
      met_valid_q <= {met_valid_q[METRIC_DELAY-2:0], nco_valid};
      met_data_q  <= {met_data_q[METRIC_DELAY-2:0], arr_data};
      met_start_q <= {met_start_q[METRIC_DELAY-2:0], arr_start};
    end
  end

  always @(posedge clk) begin
    met_ahead_q[0] <= arr_ahead;
    met_lanes_q[0] <= arr_lanes;
    met_id_q[0]    <= arr_id;
    for (stage = 1; stage < METRIC_DELAY; stage = stage + 1) begin
      met_id_q[stage]    <= met_id_q[stage-1];
      met_ahead_q[stage] <= met_ahead_q[stage-1];
      met_lanes_q[stage] <= met_lanes_q[stage-1];
    end
  end

  // SLOT SUMS
  reg                  sum_valid_q;
  reg                  sum_data_q;
  reg                  sum_start_q;
  reg [   AHEAD_W-1:0] sum_ahead_q;
  reg [  SEG_ID_W-1:0] sum_id_q;
  reg [SLOT_SUM_W-1:0] sum_q       [0:POINTS-1];

  genvar point;
  generate
    for (point = 0; point < POINTS; point = point + 1) begin : g_slot_sum
      localparam POL = point / PHASES;
      localparam PHASE = point % PHASES;
      wire [SLOT_SUM_W-1:0] lane_dist[0:BNQ_LANES-1];
      genvar lane;
      for (lane = 0; lane < BNQ_LANES; lane = lane + 1) begin : g_lane
        if (lane < LANES) begin : g_built
          assign lane_dist[lane] = met_lanes_q[METRIC_DELAY-1][lane] ?
              {2'b00, met_dist[2*lane+POL][PHASE*BNQ_DIST_W+:BNQ_DIST_W]} : {SLOT_SUM_W{1'b0}};
        end else begin : g_unbuilt
          assign lane_dist[lane] = {SLOT_SUM_W{1'b0}};
        end
      end

      // Pads carry no slot sum.
      always @(posedge clk) begin
        sum_q[point] <= met_data_q[METRIC_DELAY-1] ?
            (lane_dist[0] + lane_dist[1]) + (lane_dist[2] + lane_dist[3]) : {SLOT_SUM_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      sum_data_q  <= 1'b0;
      sum_start_q <= 1'b0;
    end else begin
      sum_valid_q <= met_valid_q[METRIC_DELAY-1];
      sum_data_q  <= met_data_q[METRIC_DELAY-1];
      sum_start_q <= met_start_q[METRIC_DELAY-1];
    end
  end

  always @(posedge clk) begin
    sum_ahead_q <= met_ahead_q[METRIC_DELAY-1];
    sum_id_q    <= met_id_q[METRIC_DELAY-1];
  end

  // WINDOW ENTRY
  // The slot that completes the first window of a segment is stored with the sum of the slots before it, so
  // the first window of a segment is a single read.
  reg  [            WIN_W-1:0] pre_sum_q    [0:POINTS-1];
  reg  [          AHEAD_W-1:0] pre_cnt_q;
  reg  [            POS_W-1:0] ent_pos_q;
  reg  [     POINTS*WIN_W-1:0] ent_byp_q;
  wire [     POINTS*WIN_W-1:0] ent_word;
  wire [POINTS*SLOT_SUM_W-1:0] ent_sums;
  wire                         ent_collect;
  wire                         ent_complete;

  assign ent_collect  = sum_data_q & ~sum_start_q & (pre_cnt_q < sum_ahead_q);
  assign ent_complete = sum_data_q & ~sum_start_q & (pre_cnt_q == sum_ahead_q);

  generate
    for (point = 0; point < POINTS; point = point + 1) begin : g_entry
      wire [WIN_W-1:0] wide_sum;
      wire [WIN_W-1:0] with_pre;

      assign wide_sum = {{(WIN_W - SLOT_SUM_W) {1'b0}}, sum_q[point]};
      assign with_pre = pre_sum_q[point] + wide_sum;
      assign ent_word[point*WIN_W+:WIN_W] = ent_complete ? with_pre : wide_sum;
      assign ent_sums[point*SLOT_SUM_W+:SLOT_SUM_W] = sum_q[point];

      always @(posedge clk) begin
        if (sum_data_q & sum_start_q) begin
          pre_sum_q[point] <= wide_sum;
        end else if (ent_collect) begin
          pre_sum_q[point] <= with_pre;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_cnt_q <= {AHEAD_W{1'b0}};
      ent_pos_q <= {POS_W{1'b0}};
    end else begin
      if (sum_data_q & sum_start_q) begin
        pre_cnt_q <= {{(AHEAD_W - 1) {1'b0}}, 1'b1};
      end else if (ent_collect | ent_complete) begin
        pre_cnt_q <= pre_cnt_q + 1'b1;
      end
      if (sum_valid_q) begin
        ent_pos_q <= ent_pos_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sum_valid_q) begin
      ent_byp_q <= ent_word;
    end
  end

  // WINDOW RELEASE
  // A slot is released once the slot N/(2S) positions after it has entered, the entering one included, or once
  // a slot of a later segment or a pad has entered, which closes its segment.
  reg  [SEG_ID_W:0] last_key_q;
  wire [SEG_ID_W:0] last_key;

  assign last_key = sum_valid_q ? {~sum_data_q, sum_id_q} : last_key_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_key_q <= {(SEG_ID_W + 1) {1'b0}};
    end else begin
      last_key_q <= last_key;
    end
  end

  reg  [  FILL_W-1:0] rel_fill_q;
  reg  [   POS_W-1:0] rel_pos_q;
  reg  [OFFSET_W-1:0] rel_offset_q;
  wire [   CTL_W-1:0] rel_ctl;
  wire [   CTL_W-1:0] rel_ahead_ctl;
  wire [ AHEAD_W-1:0] rel_ahead;
  wire [   POS_W-1:0] rel_enter_pos;
  wire [   POS_W-1:0] rel_leave_pos;
  wire [  FILL_W-1:0] rel_avail;
  wire                rel_any;
  wire                rel_go;
  wire                rel_pad;
  wire                rel_start;
  wire [OFFSET_W-1:0] rel_offset;
  wire                rel_in_ok;
  wire                rel_out_ok;
  wire                rel_bypass;
  wire                rel_ahead_seen;
  wire                rel_closed;
  wire [SEG_ID_W-1:0] rel_id;
  wire                rel_short;

  assign rel_avail = rel_fill_q + {{(FILL_W - 1) {1'b0}}, sum_valid_q};
  assign rel_any = rel_avail != {FILL_W{1'b0}};
  assign rel_ctl = ctl_q[rel_pos_q];
  assign rel_ahead = rel_ctl[CTL_AHEAD+:AHEAD_W];
  assign rel_pad = rel_ctl[CTL_PAD];
  assign rel_start = rel_ctl[CTL_START];
  assign rel_ahead_seen = rel_avail > {{(FILL_W - AHEAD_W) {1'b0}}, rel_ahead};
  assign rel_id = rel_ctl[CTL_ID+:SEG_ID_W];
  assign rel_closed = last_key != {rel_pad, rel_id};
  assign rel_go = rel_any && (rel_ahead_seen || rel_closed);
  assign rel_enter_pos = rel_pos_q + {{(POS_W - AHEAD_W) {1'b0}}, rel_ahead};
  assign rel_leave_pos = rel_pos_q - {{(POS_W - AHEAD_W) {1'b0}}, rel_ahead};
  assign rel_ahead_ctl = ctl_q[rel_enter_pos];
  assign rel_offset = rel_start ? {OFFSET_W{1'b0}} :
      (&rel_offset_q) ? rel_offset_q : rel_offset_q + 1'b1;
  assign rel_in_ok = ~rel_pad & rel_ahead_seen & ~rel_ahead_ctl[CTL_PAD] &
      (rel_ahead_ctl[CTL_ID+:SEG_ID_W] == rel_id);
  assign rel_out_ok = ~rel_pad & ({{(OFFSET_W - AHEAD_W) {1'b0}}, rel_offset} >= rel_ahead);
  assign rel_bypass = sum_valid_q & (rel_fill_q == {{(FILL_W - AHEAD_W) {1'b0}}, rel_ahead});

  // The datapath reset can end a segment before its first window is complete. Every window of such a segment
  // spans all of it, and that sum is still in the first-window register, because only pads follow it.
  assign rel_short = rel_start & ~rel_pad & ~rel_in_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_fill_q   <= {FILL_W{1'b0}};
      rel_pos_q    <= {POS_W{1'b0}};
      rel_offset_q <= {OFFSET_W{1'b0}};
    end else begin
      rel_fill_q <= rel_avail - {{(FILL_W - 1) {1'b0}}, rel_go};
      if (rel_go) begin
        rel_pos_q <= rel_pos_q + 1'b1;
        if (!rel_pad) begin
          rel_offset_q <= rel_offset;
        end
      end
    end
  end

  // HISTORY
  wire [POINTS*WIN_W-1:0] hist_enter_rdata;
  wire [POINTS*SLOT_SUM_W-1:0] hist_leave_rdata;

  bnq_ram_1r1w #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(POINTS * WIN_W)
  ) u_enter_ram (
      .clk  (clk),
      .we   (sum_valid_q),
      .waddr(ent_pos_q),
      .wdata(ent_word),
      .re   (rel_go),
      .raddr(rel_enter_pos),
      .rdata(hist_enter_rdata)
  );

  bnq_ram_1r1w #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(POINTS * SLOT_SUM_W)
  ) u_leave_ram (
      .clk  (clk),
      .we   (sum_valid_q),
      .waddr(ent_pos_q),
      .wdata(ent_sums),
      .re   (rel_go),
      .raddr(rel_leave_pos),
      .rdata(hist_leave_rdata)
  );

  // WINDOW SUMS
  reg             win_step_q;
  reg             win_pad_q;
  reg             win_start_q;
  reg             win_in_ok_q;
  reg             win_short_q;
  reg             win_out_ok_q;
  reg             win_bypass_q;
  reg             win_epoch_q;
  reg [POS_W-1:0] win_pos_q;
  reg [WIN_W-1:0] win_sum_q    [0:POINTS-1];
  reg             sums_valid_q;
  reg             sums_epoch_q;
  reg [POS_W-1:0] sums_pos_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_step_q   <= 1'b0;
      win_pad_q    <= 1'b0;
      win_start_q  <= 1'b0;
      win_in_ok_q  <= 1'b0;
      win_short_q  <= 1'b0;
      win_out_ok_q <= 1'b0;
      win_bypass_q <= 1'b0;
      win_epoch_q  <= 1'b0;
      win_pos_q    <= {POS_W{1'b0}};
      sums_valid_q <= 1'b0;
      sums_epoch_q <= 1'b0;
      sums_pos_q   <= {POS_W{1'b0}};
    end else begin
      win_step_q   <= rel_go;
      sums_valid_q <= win_step_q;
      if (rel_go) begin
        win_pad_q    <= rel_pad;
        win_start_q  <= rel_start;
        win_in_ok_q  <= rel_in_ok;
        win_short_q  <= rel_short;
        win_out_ok_q <= rel_out_ok;
        win_bypass_q <= rel_bypass;
        win_epoch_q  <= rel_ctl[CTL_EPOCH];
        win_pos_q    <= rel_pos_q;
      end
      if (win_step_q) begin
        sums_epoch_q <= win_epoch_q;
        sums_pos_q   <= win_pos_q;
      end
    end
  end

  generate
    for (point = 0; point < POINTS; point = point + 1) begin : g_window
      wire [WIN_W-1:0] enter_value;
      wire [WIN_W-1:0] leave_value;
      wire [WIN_W-1:0] base_value;

      assign enter_value = win_short_q ? pre_sum_q[point] : !win_in_ok_q ? {WIN_W{1'b0}} :
          win_bypass_q ? ent_byp_q[point*WIN_W+:WIN_W] : hist_enter_rdata[point*WIN_W+:WIN_W];
      assign leave_value = win_out_ok_q ?
          {{(WIN_W - SLOT_SUM_W) {1'b0}}, hist_leave_rdata[point*SLOT_SUM_W+:SLOT_SUM_W]} : {WIN_W{1'b0}};
      assign base_value = win_start_q ? {WIN_W{1'b0}} : win_sum_q[point];

      always @(posedge clk) begin
        if (win_step_q & ~win_pad_q) begin
          win_sum_q[point] <= base_value + enter_value - leave_value;
        end
      end
    end
  endgenerate

  // ARG-MIN
  // Phases outside the active grid of P, and phases that are not built, carry the top bit, so they never win,
  // and a tie keeps the lower index.
  wire [  BNQ_CFG_W-1:0] sums_cfg;
  wire [            1:0] sums_p;
  wire [   ARGMIN_W-1:0] arg_value    [0:BNQ_POLS*TREE_PHASES-1];
  reg  [   ARGMIN_W-1:0] min1_value_q [     0:BNQ_POLS*GROUPS-1];
  reg  [PHASE_IDX_W-1:0] min1_index_q [     0:BNQ_POLS*GROUPS-1];
  reg                    min1_valid_q;
  reg  [      POS_W-1:0] min1_pos_q;

  assign sums_cfg = sums_epoch_q ? csr_cfg1 : csr_cfg0;
  assign sums_p   = sums_cfg[BNQ_CFG_BPS_P+:2];

  generate
    for (point = 0; point < BNQ_POLS * TREE_PHASES; point = point + 1) begin : g_arg_value
      localparam POL = point / TREE_PHASES;
      localparam PHASE = point % TREE_PHASES;
      if (PHASE < PHASES) begin : g_built
        assign arg_value[point] = {
          (sums_p == 2'd0 && PHASE % 4 != 0) || (sums_p == 2'd1 && PHASE % 2 != 0),
          win_sum_q[POL*PHASES+PHASE]
        };
      end else begin : g_unbuilt
        assign arg_value[point] = {ARGMIN_W{1'b1}};
      end
    end
  endgenerate

  genvar pol;
  genvar group;
  generate
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin : g_min1_pol
      for (group = 0; group < GROUPS; group = group + 1) begin : g_min1_group
        localparam [PHASE_IDX_W-1:0] BASE = group * GROUP_SIZE;
        reg [ARGMIN_W-1:0] value[0:14];
        reg [PHASE_IDX_W-1:0] index[0:14];
        integer leaf;
        integer node;

        always @* begin
          for (leaf = 0; leaf < 8; leaf = leaf + 1) begin
            index[leaf] = BASE + leaf[PHASE_IDX_W-1:0];
            value[leaf] = arg_value[pol*TREE_PHASES+group*GROUP_SIZE+leaf];
          end
          for (node = 0; node < 7; node = node + 1) begin
            if (value[2*node+1] < value[2*node]) begin
              value[8+node] = value[2*node+1];
              index[8+node] = index[2*node+1];
            end else begin
              value[8+node] = value[2*node];
              index[8+node] = index[2*node];
            end
          end
        end

        always @(posedge clk) begin
          min1_value_q[pol*GROUPS+group] <= value[14];
          min1_index_q[pol*GROUPS+group] <= index[14];
        end
      end
    end
  endgenerate

  reg [PHASE_IDX_W-1:0] min2_index_q [0:BNQ_POLS-1];
  reg                   min2_valid_q;

  generate
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin : g_min2_pol
      reg [ARGMIN_W-1:0] value[0:GROUPS+GROUP_NODES-1];
      reg [PHASE_IDX_W-1:0] index[0:GROUPS+GROUP_NODES-1];
      integer leaf;
      integer node;

      always @* begin
        for (leaf = 0; leaf < GROUPS; leaf = leaf + 1) begin
          value[leaf] = min1_value_q[pol*GROUPS+leaf];
          index[leaf] = min1_index_q[pol*GROUPS+leaf];
        end
        for (node = 0; node < GROUP_NODES; node = node + 1) begin
          if (value[2*node+1] < value[2*node]) begin
            value[GROUPS+node] = value[2*node+1];
            index[GROUPS+node] = index[2*node+1];
          end else begin
            value[GROUPS+node] = value[2*node];
            index[GROUPS+node] = index[2*node];
          end
        end
      end

      always @(posedge clk) begin
        min2_index_q[pol] <= index[GROUPS+GROUP_NODES-1];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min1_valid_q <= 1'b0;
      min1_pos_q   <= {POS_W{1'b0}};
      min2_valid_q <= 1'b0;
    end else begin
      min1_valid_q <= sums_valid_q;
      min2_valid_q <= min1_valid_q;
      if (sums_valid_q) begin
        min1_pos_q <= sums_pos_q;
      end
    end
  end

  // The slot data is read one cycle ahead of the arg-min result.
  assign dat_re = min1_valid_q;
  assign dat_raddr = min1_pos_q;

  assign bps_valid = min2_valid_q;
  assign bps_data = dat_rdata[0+:BNQ_SYM_DATA_W];
  assign bps_tag = dat_rdata[BNQ_SYM_DATA_W+:BNQ_TAG_W];
  assign bps_theta_idx = dat_rdata[BNQ_SYM_DATA_W+BNQ_TAG_W+:BNQ_TRIG_IDX_W];
  assign bps_loop = dat_rdata[BNQ_SYM_DATA_W+BNQ_TAG_W+BNQ_TRIG_IDX_W+:LOOP_W];
  assign bps_phase = {min2_index_q[1], min2_index_q[0]};

endmodule

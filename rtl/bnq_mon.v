// Monitor with the event and saturation counters, the SNR and EVM estimates and the slot snapshot.
module bnq_mon (
    clk,
    rst_n,
    dp_rst_n,
    csr_cfg0,
    csr_cfg1,
    csr_cnt_clear,
    csr_snap,
    csr_mon_addr,
    csr_mon_write,
    csr_mon_wdata,
    csr_tap_word,
    mon_rdata,
    mon_tap_rdata,
    in_beat,
    in_overrun,
    in_short,
    out_beat,
    out_late,
    cpr_valid,
    cpr_tag,
    cpr_slip,
    adapt_sing,
    in_sat_agc,
    mimo_sat,
    cpr_sat_nco,
    cpr_sat_out,
    adapt_sat_err,
    in_sat_loop,
    adapt_sat_loop,
    cpr_sat_loop,
    mlp_sat_in,
    mlp_sat_hid,
    mlp_sat_out,
    out_sat,
    m_axis_tvalid,
    m_axis_tdata,
    out_beat_epoch,
    out_beat_estart,
    mon_snap_arm,
    in_snap,
    mimo_snap,
    mimo_taps_used,
    cpr_snap_nco,
    cpr_snap_theta,
    cpr_snap_freq,
    cpr_snap_unw,
    cpr_snap_u,
    mon_sat_evt,
    mon_slip_evt
);

  `include "bnq_defs.vh"
  `include "bnq_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire dp_rst_n;  // low while CTRL.DP_RESET is in effect

  // SETTINGS AND REGISTER ACCESS
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire csr_cnt_clear;
  input wire csr_snap;  // cycle after a CTRL write with SNAP set
  input wire [7:0] csr_mon_addr;  // word index from CNT_OVERRUN
  input wire csr_mon_write;
  input wire [BNQ_MON_BLK_W-1:0] csr_mon_wdata;
  input wire [5:0] csr_tap_word;  // word index in the tap snapshot page
  output wire [31:0] mon_rdata;
  output wire [31:0] mon_tap_rdata;

  // EVENTS
  input wire in_beat;
  input wire in_overrun;
  input wire in_short;
  input wire out_beat;
  input wire out_late;
  input wire cpr_valid;
  input wire [BNQ_TAG_W-1:0] cpr_tag;
  input wire [1:0] cpr_slip;
  input wire adapt_sing;
  // CLIPPED VALUES PER CYCLE
  input wire [5:0] in_sat_agc;
  input wire [5:0] mimo_sat;
  input wire [5:0] cpr_sat_nco;
  input wire [5:0] cpr_sat_out;
  input wire [5:0] adapt_sat_err;
  input wire [5:0] in_sat_loop;
  input wire [BNQ_LOOP_CNT_W-1:0] adapt_sat_loop;
  input wire [5:0] cpr_sat_loop;
  input wire [5:0] mlp_sat_in;
  input wire [BNQ_HID_CNT_W-1:0] mlp_sat_hid;
  input wire [BNQ_MLP_OUT_CNT_W-1:0] mlp_sat_out;
  input wire [5:0] out_sat;

  // OUTPUT BEATS
  input wire m_axis_tvalid;
  input wire [BNQ_M_TDATA_W-1:0] m_axis_tdata;
  input wire out_beat_epoch;
  input wire out_beat_estart;

  // SNAPSHOT SLOT
  output wire mon_snap_arm;
  input wire in_snap;
  input wire mimo_snap;
  input wire [BNQ_TAPS_W-1:0] mimo_taps_used;
  input wire cpr_snap_nco;
  input wire [BNQ_NCO_W-1:0] cpr_snap_theta;
  input wire [BNQ_NCO_W-1:0] cpr_snap_freq;
  input wire cpr_snap_unw;
  input wire [BNQ_POLS*BNQ_PHASE_W-1:0] cpr_snap_u;

  // ERROR EVENTS
  output wire mon_sat_evt;
  output wire mon_slip_evt;

  localparam CNT_W = 32;
  localparam INC_W = BNQ_HID_CNT_W + 1;  // widest count, and three loop counts summed
  localparam EVENT_N = 8;
  localparam COUNTER_N = EVENT_N + BNQ_SP_N;

  // Counter index is the word index from CNT_OVERRUN.
  localparam IDX_OVERRUN = 0;
  localparam IDX_LATE = 1;
  localparam IDX_SLIP_X = 2;
  localparam IDX_SLIP_Y = 3;
  localparam IDX_SING = 4;
  localparam IDX_SHORT = 5;
  localparam IDX_BEATS_IN = 6;
  localparam IDX_BEATS_OUT = 7;
  localparam IDX_SAT = EVENT_N;

  // INCREMENTS
  wire mon_data_slot = cpr_valid && !cpr_tag[BNQ_TAG_PAD];
  wire mon_slip_x = mon_data_slot && cpr_slip[0];
  wire mon_slip_y = mon_data_slot && cpr_slip[1];

  wire [INC_W-1:0] mon_sat_loop = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, in_sat_loop} +
      {{(INC_W - BNQ_LOOP_CNT_W) {1'b0}}, adapt_sat_loop} + {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, cpr_sat_loop};

  wire [COUNTER_N*INC_W-1:0] mon_inc;
  assign mon_inc[IDX_OVERRUN*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, in_overrun};
  assign mon_inc[IDX_LATE*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, out_late};
  assign mon_inc[IDX_SLIP_X*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, mon_slip_x};
  assign mon_inc[IDX_SLIP_Y*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, mon_slip_y};
  assign mon_inc[IDX_SING*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, adapt_sing};
  assign mon_inc[IDX_SHORT*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, in_short};
  assign mon_inc[IDX_BEATS_IN*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, in_beat};
  assign mon_inc[IDX_BEATS_OUT*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, out_beat};
  assign mon_inc[(IDX_SAT+BNQ_SP_AGC)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, in_sat_agc};
  assign mon_inc[(IDX_SAT+BNQ_SP_MIMO)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, mimo_sat};
  assign mon_inc[(IDX_SAT+BNQ_SP_NCO)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, cpr_sat_nco};
  assign mon_inc[(IDX_SAT+BNQ_SP_CPR)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, cpr_sat_out};
  assign mon_inc[(IDX_SAT+BNQ_SP_ERR)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, adapt_sat_err};
  assign mon_inc[(IDX_SAT+BNQ_SP_LOOP)*INC_W+:INC_W] = mon_sat_loop;
  assign mon_inc[(IDX_SAT+BNQ_SP_MLP_IN)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, mlp_sat_in};
  assign mon_inc[(IDX_SAT+BNQ_SP_MLP_HID)*INC_W+:INC_W] = {{(INC_W - BNQ_HID_CNT_W) {1'b0}}, mlp_sat_hid};
  assign mon_inc[(IDX_SAT+BNQ_SP_MLP_OUT)*INC_W+:INC_W] = {{(INC_W - BNQ_MLP_OUT_CNT_W) {1'b0}}, mlp_sat_out};
  assign mon_inc[(IDX_SAT+BNQ_SP_OUT)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, out_sat};

  // SATURATING COUNTERS
  // csr_cnt_clear is high in the cycle after the CTRL write, so the counter restarts from 0 with the
  // increment of that cycle. Only the increment of the write cycle is lost, as the clear requires.
  wire [COUNTER_N*CNT_W-1:0] mon_count;
  genvar index;
  generate
    for (index = 0; index < COUNTER_N; index = index + 1) begin : g_counter
      reg [CNT_W-1:0] count_q;
      wire [INC_W-1:0] count_inc = mon_inc[index*INC_W+:INC_W];
      wire [CNT_W:0] count_sum = {1'b0, count_q} + {{(CNT_W + 1 - INC_W) {1'b0}}, count_inc};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {CNT_W{1'b0}};
        end else if (csr_cnt_clear) begin
          count_q <= {{(CNT_W - INC_W) {1'b0}}, count_inc};
        end else if (count_sum[CNT_W]) begin
          count_q <= {CNT_W{1'b1}};
        end else begin
          count_q <= count_sum[CNT_W-1:0];
        end
      end

      assign mon_count[index*CNT_W+:CNT_W] = count_q;
    end
  endgenerate

  // EVENTS TO THE ERROR REGISTER
  reg mon_sat_evt_q;
  reg mon_slip_evt_q;

  wire mon_sat_any = |{
    in_sat_agc,
    mimo_sat,
    cpr_sat_nco,
    cpr_sat_out,
    adapt_sat_err,
    in_sat_loop,
    adapt_sat_loop,
    cpr_sat_loop,
    mlp_sat_in,
    mlp_sat_hid,
    mlp_sat_out,
    out_sat
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_sat_evt_q  <= 1'b0;
      mon_slip_evt_q <= 1'b0;
    end else begin
      mon_sat_evt_q  <= mon_sat_any;
      mon_slip_evt_q <= mon_slip_x || mon_slip_y;
    end
  end

  assign mon_sat_evt  = mon_sat_evt_q;
  assign mon_slip_evt = mon_slip_evt_q;

  // COUNTER READ MUX
  // The table is padded to 32 words so that no index passes its end.
  localparam READ_N = 32;
  wire [READ_N*CNT_W-1:0] mon_read_table = {{((READ_N - COUNTER_N) * CNT_W) {1'b0}}, mon_count};
  wire mon_read_hit = csr_mon_addr < READ_N;
  wire [31:0] mon_cnt_rdata;

  assign mon_cnt_rdata = mon_read_hit ? mon_read_table[csr_mon_addr[4:0]*CNT_W+:CNT_W] : 32'd0;

  // ESTIMATES
  wire [31:0] est_rdata;

  bnq_mon_est u_est (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_cfg0       (csr_cfg0),
      .csr_cfg1       (csr_cfg1),
      .csr_mon_addr   (csr_mon_addr),
      .csr_mon_write  (csr_mon_write),
      .csr_mon_wdata  (csr_mon_wdata),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .out_beat_epoch (out_beat_epoch),
      .out_beat_estart(out_beat_estart),
      .est_rdata      (est_rdata)
  );

  // SNAPSHOT
  wire [31:0] snap_rdata;
  wire [31:0] snap_tap_rdata;

  bnq_mon_snap u_snap (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_rst_n      (dp_rst_n),
      .csr_snap      (csr_snap),
      .csr_mon_addr  (csr_mon_addr),
      .csr_tap_word  (csr_tap_word),
      .mon_snap_arm  (mon_snap_arm),
      .in_snap       (in_snap),
      .mimo_snap     (mimo_snap),
      .mimo_taps_used(mimo_taps_used),
      .cpr_snap_nco  (cpr_snap_nco),
      .cpr_snap_theta(cpr_snap_theta),
      .cpr_snap_freq (cpr_snap_freq),
      .cpr_snap_unw  (cpr_snap_unw),
      .cpr_snap_u    (cpr_snap_u),
      .snap_rdata    (snap_rdata),
      .snap_tap_rdata(snap_tap_rdata)
  );

  // READ DATA
  // Each part returns 0 for the words it does not hold.
  assign mon_rdata = mon_cnt_rdata | est_rdata | snap_rdata;
  assign mon_tap_rdata = snap_tap_rdata;

endmodule

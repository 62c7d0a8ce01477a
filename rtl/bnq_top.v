// Stream build of the Bryozoan-NNEQ equalizer engine.
module bnq_top (
    input  wire         clk,
    input  wire         rst_n,
    // INPUT STREAM
    input  wire         s_axis_tvalid,
    output wire         s_axis_tready,
    input  wire [255:0] s_axis_tdata,
    input  wire [  0:0] s_axis_tuser,
    input  wire         s_axis_tlast,
    // OUTPUT STREAM
    output wire         m_axis_tvalid,
    output wire [159:0] m_axis_tdata,
    output wire [  3:0] m_axis_tuser,
    output wire         m_axis_tlast,
    // APB
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 15:0] paddr,
    input  wire [ 31:0] pwdata,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr,
    output wire         irq,
    output wire [  1:0] mode_rate
);

  `include "bnq_defs.vh"
  `include "bnq_regs.vh"

  // RESETS
  wire rst_sync_n;
  wire rst_keep_n;  // synchronous assertion, for the logic at the bank memories
  wire dp_rst_n;
  wire drain_hold;
  wire drain_dp_rst_n;
  wire drain_ready;

  // SETTINGS
  wire [BNQ_CFG_W-1:0] csr_cfg0;
  wire [BNQ_CFG_W-1:0] csr_cfg1;
  wire [BNQ_SHP_W-1:0] csr_shape0;
  wire [BNQ_SHP_W-1:0] csr_shape1;
  wire [BNQ_TAPS_W-1:0] csr_taps0;
  wire [BNQ_TAPS_W-1:0] csr_taps1;
  wire csr_input_open_next;
  wire csr_epoch;
  wire csr_land_ok;
  wire csr_cnt_clear;
  wire csr_snap;

  // Rate of the epoch in force, for a source that paces itself by the mode
  assign mode_rate = csr_epoch ? csr_cfg1[BNQ_CFG_RATE+:BNQ_RATE_W] :
      csr_cfg0[BNQ_CFG_RATE+:BNQ_RATE_W];

  // REGISTER SIDE PORTS
  wire csr_wm_req;
  wire csr_wm_write;
  wire [11:0] csr_wm_addr;
  wire [31:0] csr_wm_wdata;
  wire wm_ack;
  wire [31:0] wm_rdata;
  wire [7:0] csr_mon_addr;
  wire csr_mon_write;
  wire [BNQ_MON_BLK_W-1:0] csr_mon_wdata;
  wire [5:0] csr_tap_word;
  wire [31:0] mon_rdata;
  wire [31:0] mon_tap_rdata;

  // INPUT
  wire in_land;
  wire in_fresh;
  wire in_snap;
  wire in_valid;
  wire [BNQ_TAG_W-1:0] in_tag;
  wire [BNQ_IN_DATA_W-1:0] in_data;
  wire in_stamp_valid;
  wire [BNQ_TIME_W-1:0] in_stamp;
  wire in_beat;
  wire in_overrun;
  wire in_short;
  wire [BNQ_SAT_CNT_W-1:0] in_sat_agc;
  wire [BNQ_SAT_CNT_W-1:0] in_sat_loop;

  // MIMO
  wire mimo_take;
  wire [BNQ_TAG_W-1:0] mimo_take_tag;
  wire [BNQ_REGR_W-1:0] mimo_regr;
  wire mimo_valid;
  wire [BNQ_TAG_W-1:0] mimo_tag;
  wire [BNQ_SYM_DATA_W-1:0] mimo_data;
  wire [BNQ_SAT_CNT_W-1:0] mimo_sat;
  wire mimo_snap;
  wire [BNQ_TAPS_W-1:0] mimo_taps_used;

  // ADAPTATION
  wire [BNQ_TAPS_W-1:0] adapt_taps;
  wire adapt_dd;
  wire adapt_sing;
  wire [BNQ_SAT_CNT_W-1:0] adapt_sat_err;
  wire [BNQ_LOOP_CNT_W-1:0] adapt_sat_loop;

  // CARRIER RECOVERY
  wire cpr_valid;
  wire [BNQ_TAG_W-1:0] cpr_tag;
  wire [BNQ_SYM_DATA_W-1:0] cpr_data;
  wire [1:0] cpr_slip;
  wire cpr_fb_valid;
  wire [BNQ_TAG_W-1:0] cpr_fb_tag;
  wire [BNQ_FB_W-1:0] cpr_fb_ref;
  wire [BNQ_SAT_CNT_W-1:0] cpr_sat_nco;
  wire [BNQ_SAT_CNT_W-1:0] cpr_sat_out;
  wire [BNQ_SAT_CNT_W-1:0] cpr_sat_loop;
  wire cpr_snap_nco;
  wire [BNQ_NCO_W-1:0] cpr_snap_theta;
  wire [BNQ_NCO_W-1:0] cpr_snap_freq;
  wire cpr_snap_unw;
  wire [BNQ_POLS*BNQ_PHASE_W-1:0] cpr_snap_u;

  // NETWORK AND WEIGHTS
  wire mlp_load_req;
  wire mlp_load_bank;
  wire wmem_load_valid;
  wire [BNQ_BANK_ADDR_W-1:0] wmem_load_addr;
  wire [BNQ_BANK_WORD_W-1:0] wmem_load_data;
  wire wmem_load_busy;
  wire mlp_valid;
  wire [BNQ_TAG_W-1:0] mlp_tag;
  wire [BNQ_SYM_DATA_W-1:0] mlp_lin;
  wire [BNQ_SYM_DATA_W-1:0] mlp_corr;
  wire [1:0] mlp_slip;
  wire mlp_nocorr;
  wire mlp_done;
  wire mlp_loaded;
  wire mlp_bank;
  wire [BNQ_SAT_CNT_W-1:0] mlp_sat_in;
  wire [BNQ_HID_CNT_W-1:0] mlp_sat_hid;
  wire [BNQ_MLP_OUT_CNT_W-1:0] mlp_sat_out;

  // OUTPUT
  wire [BNQ_TIME_W-1:0] out_time;
  wire out_beat;
  wire out_late;
  wire out_epoch_done;
  wire [BNQ_SAT_CNT_W-1:0] out_sat;
  wire out_beat_epoch;
  wire out_beat_estart;

  // MONITOR
  wire mon_sat_evt;
  wire mon_slip_evt;
  wire mon_snap_arm;

  bnq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  bnq_rst_sync_keep u_rst_sync_keep (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_keep_n(rst_keep_n)
  );

  bnq_csr u_csr (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .rst_keep_n         (rst_keep_n),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .csr_cfg0           (csr_cfg0),
      .csr_cfg1           (csr_cfg1),
      .csr_shape0         (csr_shape0),
      .csr_shape1         (csr_shape1),
      .csr_taps0          (csr_taps0),
      .csr_taps1          (csr_taps1),
      .csr_enable         (),
      .csr_input_open_next(csr_input_open_next),
      .csr_dp_rst_n       (dp_rst_n),
      .drain_hold         (drain_hold),
      .csr_epoch          (csr_epoch),
      .csr_land_ok        (csr_land_ok),
      .csr_cnt_clear      (csr_cnt_clear),
      .csr_snap           (csr_snap),
      .csr_wm_req         (csr_wm_req),
      .csr_wm_write       (csr_wm_write),
      .csr_wm_addr        (csr_wm_addr),
      .csr_wm_wdata       (csr_wm_wdata),
      .wm_ack             (wm_ack),
      .wm_rdata           (wm_rdata),
      .csr_mon_addr       (csr_mon_addr),
      .csr_mon_write      (csr_mon_write),
      .csr_mon_wdata      (csr_mon_wdata),
      .csr_tap_word       (csr_tap_word),
      .mon_rdata          (mon_rdata),
      .mon_tap_rdata      (mon_tap_rdata),
      .in_land            (in_land),
      .in_fresh           (in_fresh),
      .in_overrun         (in_overrun),
      .in_short           (in_short),
      .out_late           (out_late),
      .out_epoch_done     (out_epoch_done),
      .mon_slip_evt       (mon_slip_evt),
      .adapt_sing         (adapt_sing),
      .adapt_dd           (adapt_dd),
      .mon_sat_evt        (mon_sat_evt),
      .mlp_loaded         (mlp_loaded),
      .mlp_bank           (mlp_bank)
  );

  bnq_rst_drain u_rst_drain (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .csr_dp_rst_n       (dp_rst_n),
      .csr_input_open_next(csr_input_open_next),
      .drain_hold         (drain_hold),
      .drain_dp_rst_n     (drain_dp_rst_n),
      .drain_ready        (drain_ready)
  );

  bnq_in u_in (
      .clk           (clk),
      .rst_n         (drain_dp_rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .csr_cfg0      (csr_cfg0),
      .csr_cfg1      (csr_cfg1),
      .drain_ready   (drain_ready),
      .csr_epoch     (csr_epoch),
      .csr_land_ok   (csr_land_ok),
      .drain_hold    (drain_hold),
      .mon_snap_arm  (mon_snap_arm),
      .out_time      (out_time),
      .in_land       (in_land),
      .in_fresh      (in_fresh),
      .in_snap       (in_snap),
      .in_valid      (in_valid),
      .in_tag        (in_tag),
      .in_data       (in_data),
      .in_stamp_valid(in_stamp_valid),
      .in_stamp      (in_stamp),
      .in_beat       (in_beat),
      .in_overrun    (in_overrun),
      .in_short      (in_short),
      .in_sat_agc    (in_sat_agc),
      .in_sat_loop   (in_sat_loop)
  );

  bnq_mimo u_mimo (
      .clk           (clk),
      .rst_n         (drain_dp_rst_n),
      .csr_cfg0      (csr_cfg0),
      .csr_cfg1      (csr_cfg1),
      .in_valid      (in_valid),
      .in_tag        (in_tag),
      .in_data       (in_data),
      .adapt_taps    (adapt_taps),
      .mimo_take     (mimo_take),
      .mimo_take_tag (mimo_take_tag),
      .mimo_regr     (mimo_regr),
      .mimo_valid    (mimo_valid),
      .mimo_tag      (mimo_tag),
      .mimo_data     (mimo_data),
      .mimo_sat      (mimo_sat),
      .mimo_snap     (mimo_snap),
      .mimo_taps_used(mimo_taps_used)
  );

  bnq_adapt u_adapt (
      .clk           (clk),
      .rst_n         (drain_dp_rst_n),
      .csr_cfg0      (csr_cfg0),
      .csr_cfg1      (csr_cfg1),
      .csr_taps0     (csr_taps0),
      .csr_taps1     (csr_taps1),
      .mimo_take     (mimo_take),
      .mimo_take_tag (mimo_take_tag),
      .mimo_regr     (mimo_regr),
      .mimo_valid    (mimo_valid),
      .mimo_tag      (mimo_tag),
      .mimo_data     (mimo_data),
      .cpr_fb_valid  (cpr_fb_valid),
      .cpr_fb_tag    (cpr_fb_tag),
      .cpr_fb_ref    (cpr_fb_ref),
      .adapt_taps    (adapt_taps),
      .adapt_dd      (adapt_dd),
      .adapt_sing    (adapt_sing),
      .adapt_sat_err (adapt_sat_err),
      .adapt_sat_loop(adapt_sat_loop)
  );

  bnq_cpr u_cpr (
      .clk           (clk),
      .rst_n         (drain_dp_rst_n),
      .csr_cfg0      (csr_cfg0),
      .csr_cfg1      (csr_cfg1),
      .mimo_valid    (mimo_valid),
      .mimo_tag      (mimo_tag),
      .mimo_data     (mimo_data),
      .cpr_valid     (cpr_valid),
      .cpr_tag       (cpr_tag),
      .cpr_data      (cpr_data),
      .cpr_slip      (cpr_slip),
      .cpr_fb_valid  (cpr_fb_valid),
      .cpr_fb_tag    (cpr_fb_tag),
      .cpr_fb_ref    (cpr_fb_ref),
      .cpr_sat_nco   (cpr_sat_nco),
      .cpr_sat_out   (cpr_sat_out),
      .cpr_sat_loop  (cpr_sat_loop),
      .cpr_snap_nco  (cpr_snap_nco),
      .cpr_snap_theta(cpr_snap_theta),
      .cpr_snap_freq (cpr_snap_freq),
      .cpr_snap_unw  (cpr_snap_unw),
      .cpr_snap_u    (cpr_snap_u)
  );

  bnq_wmem u_wmem (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .rst_keep_n     (rst_keep_n),
      .dp_rst_n       (drain_dp_rst_n),
      .csr_wm_req     (csr_wm_req),
      .csr_wm_write   (csr_wm_write),
      .csr_wm_addr    (csr_wm_addr),
      .csr_wm_wdata   (csr_wm_wdata),
      .wm_ack         (wm_ack),
      .wm_rdata       (wm_rdata),
      .mlp_load_req   (mlp_load_req),
      .mlp_load_bank  (mlp_load_bank),
      .wmem_load_valid(wmem_load_valid),
      .wmem_load_addr (wmem_load_addr),
      .wmem_load_data (wmem_load_data),
      .wmem_load_busy (wmem_load_busy)
  );

  bnq_mlp u_mlp (
      .clk            (clk),
      .rst_n          (drain_dp_rst_n),
      .csr_cfg0       (csr_cfg0),
      .csr_cfg1       (csr_cfg1),
      .csr_shape0     (csr_shape0),
      .csr_shape1     (csr_shape1),
      .cpr_valid      (cpr_valid),
      .cpr_tag        (cpr_tag),
      .cpr_data       (cpr_data),
      .cpr_slip       (cpr_slip),
      .mlp_load_req   (mlp_load_req),
      .mlp_load_bank  (mlp_load_bank),
      .wmem_load_valid(wmem_load_valid),
      .wmem_load_addr (wmem_load_addr),
      .wmem_load_data (wmem_load_data),
      .wmem_load_busy (wmem_load_busy),
      .mlp_valid      (mlp_valid),
      .mlp_tag        (mlp_tag),
      .mlp_lin        (mlp_lin),
      .mlp_corr       (mlp_corr),
      .mlp_slip       (mlp_slip),
      .mlp_nocorr     (mlp_nocorr),
      .mlp_done       (mlp_done),
      .mlp_loaded     (mlp_loaded),
      .mlp_bank       (mlp_bank),
      .mlp_sat_in     (mlp_sat_in),
      .mlp_sat_hid    (mlp_sat_hid),
      .mlp_sat_out    (mlp_sat_out)
  );

  bnq_out u_out (
      .clk            (clk),
      .rst_n          (drain_dp_rst_n),
      .csr_cfg0       (csr_cfg0),
      .csr_cfg1       (csr_cfg1),
      .mlp_valid      (mlp_valid),
      .mlp_tag        (mlp_tag),
      .mlp_lin        (mlp_lin),
      .mlp_corr       (mlp_corr),
      .mlp_slip       (mlp_slip),
      .mlp_nocorr     (mlp_nocorr),
      .mlp_done       (mlp_done),
      .in_stamp_valid (in_stamp_valid),
      .in_stamp       (in_stamp),
      .drain_hold     (drain_hold),
      .out_time       (out_time),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .out_beat       (out_beat),
      .out_late       (out_late),
      .out_epoch_done (out_epoch_done),
      .out_sat        (out_sat),
      .out_beat_epoch (out_beat_epoch),
      .out_beat_estart(out_beat_estart)
  );

  bnq_mon u_mon (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .dp_rst_n       (dp_rst_n),
      .csr_cfg0       (csr_cfg0),
      .csr_cfg1       (csr_cfg1),
      .csr_cnt_clear  (csr_cnt_clear),
      .csr_snap       (csr_snap),
      .csr_mon_addr   (csr_mon_addr),
      .csr_mon_write  (csr_mon_write),
      .csr_mon_wdata  (csr_mon_wdata),
      .csr_tap_word   (csr_tap_word),
      .mon_rdata      (mon_rdata),
      .mon_tap_rdata  (mon_tap_rdata),
      .in_beat        (in_beat),
      .in_overrun     (in_overrun),
      .in_short       (in_short),
      .out_beat       (out_beat),
      .out_late       (out_late),
      .cpr_valid      (cpr_valid),
      .cpr_tag        (cpr_tag),
      .cpr_slip       (cpr_slip),
      .adapt_sing     (adapt_sing),
      .in_sat_agc     (in_sat_agc),
      .mimo_sat       (mimo_sat),
      .cpr_sat_nco    (cpr_sat_nco),
      .cpr_sat_out    (cpr_sat_out),
      .adapt_sat_err  (adapt_sat_err),
      .in_sat_loop    (in_sat_loop),
      .adapt_sat_loop (adapt_sat_loop),
      .cpr_sat_loop   (cpr_sat_loop),
      .mlp_sat_in     (mlp_sat_in),
      .mlp_sat_hid    (mlp_sat_hid),
      .mlp_sat_out    (mlp_sat_out),
      .out_sat        (out_sat),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .out_beat_epoch (out_beat_epoch),
      .out_beat_estart(out_beat_estart),
      .mon_snap_arm   (mon_snap_arm),
      .in_snap        (in_snap),
      .mimo_snap      (mimo_snap),
      .mimo_taps_used (mimo_taps_used),
      .cpr_snap_nco   (cpr_snap_nco),
      .cpr_snap_theta (cpr_snap_theta),
      .cpr_snap_freq  (cpr_snap_freq),
      .cpr_snap_unw   (cpr_snap_unw),
      .cpr_snap_u     (cpr_snap_u),
      .mon_sat_evt    (mon_sat_evt),
      .mon_slip_evt   (mon_slip_evt)
  );

endmodule

// Carrier recovery: NCO with frequency loop, blind phase search, unwrapping and decisions.
module bnq_cpr #(
    parameter PHASES = 64,  // test phases built in the phase search
    parameter LANES  = 4    // lanes of a slot that reach the phase search
) (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    mimo_valid,
    mimo_tag,
    mimo_data,
    cpr_valid,
    cpr_tag,
    cpr_data,
    cpr_slip,
    cpr_fb_valid,
    cpr_fb_tag,
    cpr_fb_ref,
    cpr_sat_nco,
    cpr_sat_out,
    cpr_sat_loop,
    cpr_snap_nco,
    cpr_snap_theta,
    cpr_snap_freq,
    cpr_snap_unw,
    cpr_snap_u
);

  `include "bnq_defs.vh"

  localparam PHASE_IDX_W = 6;
  localparam LOOP_W = BNQ_NCO_W + 5;

  input wire clk;
  input wire rst_n;
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire mimo_valid;
  input wire [BNQ_TAG_W-1:0] mimo_tag;
  input wire [BNQ_SYM_DATA_W-1:0] mimo_data;
  output wire cpr_valid;
  output wire [BNQ_TAG_W-1:0] cpr_tag;
  output wire [BNQ_SYM_DATA_W-1:0] cpr_data;
  output wire [1:0] cpr_slip;
  output wire cpr_fb_valid;
  output wire [BNQ_TAG_W-1:0] cpr_fb_tag;
  output wire [BNQ_FB_W-1:0] cpr_fb_ref;
  output wire [BNQ_SAT_CNT_W-1:0] cpr_sat_nco;
  output wire [BNQ_SAT_CNT_W-1:0] cpr_sat_out;
  output wire [BNQ_SAT_CNT_W-1:0] cpr_sat_loop;
  output wire cpr_snap_nco;
  output wire [BNQ_NCO_W-1:0] cpr_snap_theta;
  output wire [BNQ_NCO_W-1:0] cpr_snap_freq;
  output wire cpr_snap_unw;
  output wire [BNQ_POLS*BNQ_PHASE_W-1:0] cpr_snap_u;

  // NCO
  wire                            nco_valid;
  wire [           BNQ_TAG_W-1:0] nco_tag;
  wire [      BNQ_SYM_DATA_W-1:0] nco_data;
  wire [      BNQ_TRIG_IDX_W-1:0] nco_theta_idx;
  wire [           BNQ_NCO_W-1:0] nco_freq;
  wire                            nco_blk_first;
  wire                            nco_blk_last;
  wire                            nco_gen;
  wire [                     1:0] nco_blk_num;

  // FREQUENCY LOOP
  wire                            fd_upd_valid;
  wire                            fd_upd_gen;
  wire [                     1:0] fd_upd_src;
  wire [           BNQ_NCO_W-1:0] fd_upd_freq;
  wire [           BNQ_NCO_W-1:0] fd_upd_step;
  wire [              LOOP_W-1:0] nco_loop;
  wire                            quad_upd_valid;
  wire                            quad_upd_gen;
  wire [                     1:0] quad_upd_src;
  wire [           BNQ_NCO_W-1:0] quad_upd_freq;
  wire [           BNQ_NCO_W-1:0] quad_upd_step;
  wire [       BNQ_SAT_CNT_W-1:0] quad_sat_loop;
  wire                            dec_upd_valid;
  wire                            dec_upd_gen;
  wire [                     1:0] dec_upd_src;
  wire [           BNQ_NCO_W-1:0] dec_upd_freq;
  wire [           BNQ_NCO_W-1:0] dec_upd_step;
  wire [       BNQ_SAT_CNT_W-1:0] dec_sat_loop;

  // PHASE SEARCH
  wire                            bps_valid;
  wire [           BNQ_TAG_W-1:0] bps_tag;
  wire [      BNQ_SYM_DATA_W-1:0] bps_data;
  wire [      BNQ_TRIG_IDX_W-1:0] bps_theta_idx;
  wire [BNQ_POLS*PHASE_IDX_W-1:0] bps_phase;
  wire [              LOOP_W-1:0] bps_loop;

  // DECISION-AIDED DETECTOR SOURCE
  wire                            da_valid;
  wire [           BNQ_TAG_W-1:0] da_tag;
  wire [      BNQ_SYM_DATA_W-1:0] da_sym;
  wire [      BNQ_SYM_DATA_W-1:0] da_ref;
  wire [              LOOP_W-1:0] da_loop;

  bnq_cpr_nco u_nco (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_cfg0       (csr_cfg0),
      .csr_cfg1       (csr_cfg1),
      .mimo_valid     (mimo_valid),
      .mimo_tag       (mimo_tag),
      .mimo_data      (mimo_data),
      .fd_upd_valid   (fd_upd_valid),
      .fd_upd_gen     (fd_upd_gen),
      .fd_upd_src     (fd_upd_src),
      .fd_upd_freq    (fd_upd_freq),
      .fd_upd_step    (fd_upd_step),
      .nco_valid      (nco_valid),
      .nco_tag        (nco_tag),
      .nco_data       (nco_data),
      .nco_theta_idx  (nco_theta_idx),
      .nco_freq       (nco_freq),
      .nco_blk_first  (nco_blk_first),
      .nco_blk_last   (nco_blk_last),
      .nco_gen        (nco_gen),
      .nco_blk_num_out(nco_blk_num),
      .nco_sat        (cpr_sat_nco),
      .nco_snap       (cpr_snap_nco),
      .nco_snap_theta (cpr_snap_theta),
      .nco_snap_freq  (cpr_snap_freq)
  );

  // Per-slot loop context, kept with the slot for the decision-aided detector.
  assign nco_loop = {nco_blk_first, nco_blk_last, nco_blk_num, nco_gen, nco_freq};

  bnq_cpr_fd #(
      .DECISION_AIDED(0)
  ) u_fd_quad (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_cfg0     (csr_cfg0),
      .csr_cfg1     (csr_cfg1),
      .src_valid    (nco_valid),
      .src_tag      (nco_tag),
      .src_data     (nco_data),
      .src_ref      ({BNQ_SYM_DATA_W{1'b0}}),
      .src_freq     (nco_freq),
      .src_blk_first(nco_blk_first),
      .src_blk_last (nco_blk_last),
      .src_gen      (nco_gen),
      .src_blk_num  (nco_blk_num),
      .fd_upd_valid (quad_upd_valid),
      .fd_upd_gen   (quad_upd_gen),
      .fd_upd_src   (quad_upd_src),
      .fd_upd_freq  (quad_upd_freq),
      .fd_upd_step  (quad_upd_step),
      .fd_sat_loop  (quad_sat_loop)
  );

  bnq_cpr_fd #(
      .DECISION_AIDED(1)
  ) u_fd_dec (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_cfg0     (csr_cfg0),
      .csr_cfg1     (csr_cfg1),
      .src_valid    (da_valid),
      .src_tag      (da_tag),
      .src_data     (da_sym),
      .src_ref      (da_ref),
      .src_freq     (da_loop[0+:BNQ_NCO_W]),
      .src_blk_first(da_loop[BNQ_NCO_W+4]),
      .src_blk_last (da_loop[BNQ_NCO_W+3]),
      .src_gen      (da_loop[BNQ_NCO_W]),
      .src_blk_num  (da_loop[BNQ_NCO_W+1+:2]),
      .fd_upd_valid (dec_upd_valid),
      .fd_upd_gen   (dec_upd_gen),
      .fd_upd_src   (dec_upd_src),
      .fd_upd_freq  (dec_upd_freq),
      .fd_upd_step  (dec_upd_step),
      .fd_sat_loop  (dec_sat_loop)
  );

  // UPDATE SELECT
  // An epoch uses one detector. Two updates meet only at an epoch change, and then the decision-aided one
  // belongs to the earlier epoch because its detector runs behind the window, so it is dropped.
  assign fd_upd_valid = quad_upd_valid | dec_upd_valid;
  assign {fd_upd_gen, fd_upd_src, fd_upd_freq, fd_upd_step} = quad_upd_valid ?
      {quad_upd_gen, quad_upd_src, quad_upd_freq, quad_upd_step} :
      {dec_upd_gen, dec_upd_src, dec_upd_freq, dec_upd_step};
  assign cpr_sat_loop = quad_sat_loop + dec_sat_loop;

  bnq_cpr_bps #(
      .PHASES(PHASES),
      .LANES (LANES)
  ) u_bps (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_cfg0     (csr_cfg0),
      .csr_cfg1     (csr_cfg1),
      .nco_valid    (nco_valid),
      .nco_tag      (nco_tag),
      .nco_data     (nco_data),
      .nco_theta_idx(nco_theta_idx),
      .nco_loop     (nco_loop),
      .bps_valid    (bps_valid),
      .bps_tag      (bps_tag),
      .bps_data     (bps_data),
      .bps_theta_idx(bps_theta_idx),
      .bps_loop     (bps_loop),
      .bps_phase    (bps_phase)
  );

  bnq_cpr_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_cfg0     (csr_cfg0),
      .csr_cfg1     (csr_cfg1),
      .bps_valid    (bps_valid),
      .bps_tag      (bps_tag),
      .bps_data     (bps_data),
      .bps_theta_idx(bps_theta_idx),
      .bps_phase    (bps_phase),
      .bps_loop     (bps_loop),
      .cpr_valid    (cpr_valid),
      .cpr_tag      (cpr_tag),
      .cpr_data     (cpr_data),
      .cpr_slip     (cpr_slip),
      .cpr_fb_valid (cpr_fb_valid),
      .cpr_fb_tag   (cpr_fb_tag),
      .cpr_fb_ref   (cpr_fb_ref),
      .cpr_sat_out  (cpr_sat_out),
      .da_valid     (da_valid),
      .da_tag       (da_tag),
      .da_sym       (da_sym),
      .da_ref       (da_ref),
      .da_loop      (da_loop),
      .unw_snap     (cpr_snap_unw),
      .unw_snap_u   (cpr_snap_u)
  );

endmodule

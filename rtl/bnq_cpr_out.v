// Phase unwrapping, final rotation, decisions and decision feedback of the carrier recovery.
module bnq_cpr_out (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    bps_valid,
    bps_tag,
    bps_data,
    bps_theta_idx,
    bps_phase,
    bps_loop,
    cpr_valid,
    cpr_tag,
    cpr_data,
    cpr_slip,
    cpr_fb_valid,
    cpr_fb_tag,
    cpr_fb_ref,
    cpr_sat_out,
    da_valid,
    da_tag,
    da_sym,
    da_ref,
    da_loop,
    unw_snap,
    unw_snap_u
);

  `include "bnq_defs.vh"

  localparam PHASE_IDX_W = 6;
  localparam LOOP_W = BNQ_NCO_W + 5;

  input wire clk;
  input wire rst_n;
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;
  input wire bps_valid;
  input wire [BNQ_TAG_W-1:0] bps_tag;
  input wire [BNQ_SYM_DATA_W-1:0] bps_data;
  input wire [BNQ_TRIG_IDX_W-1:0] bps_theta_idx;
  input wire [BNQ_POLS*PHASE_IDX_W-1:0] bps_phase;
  input wire [LOOP_W-1:0] bps_loop;
  output wire cpr_valid;
  output wire [BNQ_TAG_W-1:0] cpr_tag;
  output wire [BNQ_SYM_DATA_W-1:0] cpr_data;
  output wire [BNQ_POLS-1:0] cpr_slip;
  output wire cpr_fb_valid;
  output wire [BNQ_TAG_W-1:0] cpr_fb_tag;
  output wire [BNQ_FB_W-1:0] cpr_fb_ref;
  output wire [BNQ_SAT_CNT_W-1:0] cpr_sat_out;
  output wire da_valid;
  output wire [BNQ_TAG_W-1:0] da_tag;
  output wire [BNQ_SYM_DATA_W-1:0] da_sym;
  output wire [BNQ_SYM_DATA_W-1:0] da_ref;
  output wire [LOOP_W-1:0] da_loop;
  output wire unw_snap;  // U left by the data slot before the snapshot slot
  output wire [BNQ_POLS*BNQ_PHASE_W-1:0] unw_snap_u;

  `include "bnq_trig.vh"

  localparam SYMS = BNQ_LANES * BNQ_POLS;
  localparam PROD_W = 2 * BNQ_SYM_W;
  localparam SUM_W = PROD_W + 1;
  localparam DELTA_W = 14;  // unwrap step, a quarter turn of PH16
  localparam [BNQ_PHASE_W-1:0] PHASE_OFFSET = 16'h2000;

  // Decision of one component, A (2 (u >>> (D+1)) + 1) clamped to the outer level.
  function [BNQ_SYM_W-1:0] slice;
    input [BNQ_SYM_W-1:0] value;
    input [3:0] dec_shift;
    input [BNQ_FMT_W-1:0] fmt;
    reg signed [BNQ_SYM_W:0] level;
    reg signed [BNQ_SYM_W:0] outer;
    begin
      level = ($signed({value[BNQ_SYM_W-1], value}) >>> (dec_shift + 4'd1)) * 2 + 1;
      case (fmt)
        BNQ_FMT_QAM16: outer = 13'sd3;
        BNQ_FMT_QAM64: outer = 13'sd7;
        default: outer = 13'sd1;
      endcase
      if (level > outer) begin
        level = outer;
      end else if (level < -outer) begin
        level = -outer;
      end
      slice = level[BNQ_SYM_W-1:0] << dec_shift;
    end
  endfunction

  // UNWRAPPING
  wire    [  BNQ_CFG_W-1:0] unw_cfg;
  wire                      unw_data;
  wire                      unw_restart;
  reg                       unw_loaded_q;
  reg     [BNQ_PHASE_W-1:0] unw_acc_q    [0:BNQ_POLS-1];
  reg     [BNQ_PHASE_W-1:0] unw_prev_q   [0:BNQ_POLS-1];
  reg     [BNQ_PHASE_W-1:0] unw_phase    [0:BNQ_POLS-1];
  reg     [BNQ_PHASE_W-1:0] unw_next     [0:BNQ_POLS-1];
  reg     [BNQ_PHASE_W-1:0] unw_diff     [0:BNQ_POLS-1];
  reg     [    DELTA_W-1:0] unw_delta    [0:BNQ_POLS-1];
  reg     [    DELTA_W-1:0] unw_mag      [0:BNQ_POLS-1];
  reg     [   BNQ_POLS-1:0] unw_slip;
  integer                   pol;

  assign unw_cfg = bps_tag[BNQ_TAG_EPOCH] ? csr_cfg1 : csr_cfg0;
  assign unw_data = bps_valid & ~bps_tag[BNQ_TAG_PAD];
  assign unw_restart = bps_tag[BNQ_TAG_SSTART] |
      (bps_tag[BNQ_TAG_ESTART] & (unw_cfg[BNQ_CFG_RESTART] | ~unw_loaded_q));

  always @* begin
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin
      unw_phase[pol] = {2'b00, bps_phase[pol*PHASE_IDX_W+:PHASE_IDX_W], 8'd0} - PHASE_OFFSET;
      unw_diff[pol] = unw_phase[pol] - unw_prev_q[pol];
      unw_delta[pol] = unw_diff[pol][DELTA_W-1:0];
      unw_mag[pol] = unw_delta[pol][DELTA_W-1] ? -unw_delta[pol] : unw_delta[pol];
      unw_next[pol]  = unw_restart ? unw_phase[pol] :
          unw_acc_q[pol] + {{(BNQ_PHASE_W - DELTA_W) {unw_delta[pol][DELTA_W-1]}}, unw_delta[pol]};
      unw_slip[pol]  = unw_data & ~unw_restart &
          ({{(BNQ_PHASE_W - DELTA_W) {1'b0}}, unw_mag[pol]} >= unw_cfg[BNQ_CFG_SLIP_THR+:BNQ_PHASE_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unw_loaded_q <= 1'b0;
      for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin
        unw_acc_q[pol]  <= {BNQ_PHASE_W{1'b0}};
        unw_prev_q[pol] <= {BNQ_PHASE_W{1'b0}};
      end
    end else if (unw_data) begin
      unw_loaded_q <= 1'b1;
      for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin
        unw_acc_q[pol]  <= unw_next[pol];
        unw_prev_q[pol] <= unw_phase[pol];
      end
    end
  end

  assign unw_snap = unw_data & bps_tag[BNQ_TAG_SNAP];
  assign unw_snap_u = {unw_acc_q[1], unw_acc_q[0]};

  reg                      o1_valid_q;
  reg [     BNQ_TAG_W-1:0] o1_tag_q;
  reg [      BNQ_POLS-1:0] o1_slip_q;
  reg [BNQ_SYM_DATA_W-1:0] o1_data_q;
  reg [BNQ_TRIG_IDX_W-1:0] o1_theta_q;
  reg [        LOOP_W-1:0] o1_loop_q;
  reg [BNQ_TRIG_IDX_W-1:0] o1_rot_q   [0:BNQ_POLS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o1_valid_q <= 1'b0;
      o1_tag_q   <= {BNQ_TAG_W{1'b0}};
      o1_slip_q  <= {BNQ_POLS{1'b0}};
    end else begin
      o1_valid_q <= bps_valid;
      o1_tag_q   <= bps_tag;
      o1_slip_q  <= unw_slip;
    end
  end

  // Pads keep the phase they find, which is harmless because their data is zero.
  always @(posedge clk) begin
    o1_data_q  <= bps_data;
    o1_loop_q  <= bps_loop;
    o1_theta_q <= bps_theta_idx;
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin
      o1_rot_q[pol] <= unw_next[pol][BNQ_PHASE_W-1-:BNQ_TRIG_IDX_W];
    end
  end

  // TABLES
  reg                      o2_valid_q;
  reg [     BNQ_TAG_W-1:0] o2_tag_q;
  reg [      BNQ_POLS-1:0] o2_slip_q;
  reg [BNQ_SYM_DATA_W-1:0] o2_data_q;
  reg [  2*BNQ_TRIG_W-1:0] o2_rot_trig_q [0:BNQ_POLS-1];
  reg [  2*BNQ_TRIG_W-1:0] o2_nco_trig_q;
  reg [        LOOP_W-1:0] o2_loop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o2_valid_q <= 1'b0;
      o2_tag_q   <= {BNQ_TAG_W{1'b0}};
      o2_slip_q  <= {BNQ_POLS{1'b0}};
    end else begin
      o2_valid_q <= o1_valid_q;
      o2_tag_q   <= o1_tag_q;
      o2_slip_q  <= o1_slip_q;
    end
  end

  always @(posedge clk) begin
    o2_data_q     <= o1_data_q;
    o2_loop_q     <= o1_loop_q;
    o2_nco_trig_q <= bnq_trig(o1_theta_q);
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin
      o2_rot_trig_q[pol] <= bnq_trig(o1_rot_q[pol]);
    end
  end

  // FINAL ROTATION
  reg                      o3_valid_q;
  reg [     BNQ_TAG_W-1:0] o3_tag_q;
  reg [      BNQ_POLS-1:0] o3_slip_q;
  reg [  2*BNQ_TRIG_W-1:0] o3_rot_trig_q [0:BNQ_POLS-1];
  reg [  2*BNQ_TRIG_W-1:0] o3_nco_trig_q;
  reg [        LOOP_W-1:0] o3_loop_q;
  reg [BNQ_SYM_DATA_W-1:0] o3_sym_q;
  reg [        PROD_W-1:0] o3_re_cos_q   [    0:SYMS-1];
  reg [        PROD_W-1:0] o3_im_sin_q   [    0:SYMS-1];
  reg [        PROD_W-1:0] o3_re_sin_q   [    0:SYMS-1];
  reg [        PROD_W-1:0] o3_im_cos_q   [    0:SYMS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o3_valid_q <= 1'b0;
      o3_tag_q   <= {BNQ_TAG_W{1'b0}};
      o3_slip_q  <= {BNQ_POLS{1'b0}};
    end else begin
      o3_valid_q <= o2_valid_q;
      o3_tag_q   <= o2_tag_q;
      o3_slip_q  <= o2_slip_q;
    end
  end

  always @(posedge clk) begin
    o3_nco_trig_q <= o2_nco_trig_q;
    o3_loop_q     <= o2_loop_q;
    o3_sym_q      <= o2_data_q;
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin
      o3_rot_trig_q[pol] <= o2_rot_trig_q[pol];
    end
  end

  genvar sym;
  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_rot_prod
      wire signed [ BNQ_SYM_W-1:0] z_re;
      wire signed [ BNQ_SYM_W-1:0] z_im;
      wire signed [BNQ_TRIG_W-1:0] cosine;
      wire signed [BNQ_TRIG_W-1:0] sine;

      assign z_re   = o2_data_q[(2*sym)*BNQ_SYM_W+:BNQ_SYM_W];
      assign z_im   = o2_data_q[(2*sym+1)*BNQ_SYM_W+:BNQ_SYM_W];
      assign cosine = o2_rot_trig_q[sym%BNQ_POLS][0+:BNQ_TRIG_W];
      assign sine   = o2_rot_trig_q[sym%BNQ_POLS][BNQ_TRIG_W+:BNQ_TRIG_W];

      always @(posedge clk) begin
        o3_re_cos_q[sym] <= z_re * cosine;
        o3_im_sin_q[sym] <= z_im * sine;
        o3_re_sin_q[sym] <= z_re * sine;
        o3_im_cos_q[sym] <= z_im * cosine;
      end
    end
  endgenerate

  // ROUND AND SATURATE
  reg                       o4_valid_q;
  reg  [     BNQ_TAG_W-1:0] o4_tag_q;
  reg  [      BNQ_POLS-1:0] o4_slip_q;
  reg  [BNQ_SYM_DATA_W-1:0] o4_data_q;
  reg  [ BNQ_SAT_CNT_W-1:0] o4_sat_q;
  reg  [  2*BNQ_TRIG_W-1:0] o4_rot_trig_q [0:BNQ_POLS-1];
  reg  [  2*BNQ_TRIG_W-1:0] o4_nco_trig_q;
  reg  [        LOOP_W-1:0] o4_loop_q;
  reg  [BNQ_SYM_DATA_W-1:0] o4_sym_q;
  wire [BNQ_SYM_DATA_W-1:0] o3_v;
  wire [        2*SYMS-1:0] o3_clip;

  generate
    for (sym = 0; sym < SYMS; sym = sym + 1) begin : g_round
      bnq_cpr_requant #(
          .SUM_W(SUM_W)
      ) u_requant_re (
          .requant_sum  ($signed(o3_re_cos_q[sym]) - $signed(o3_im_sin_q[sym])),
          .requant_value(o3_v[(2*sym)*BNQ_SYM_W+:BNQ_SYM_W]),
          .requant_clip (o3_clip[2*sym])
      );

      bnq_cpr_requant #(
          .SUM_W(SUM_W)
      ) u_requant_im (
          .requant_sum  ($signed(o3_re_sin_q[sym]) + $signed(o3_im_cos_q[sym])),
          .requant_value(o3_v[(2*sym+1)*BNQ_SYM_W+:BNQ_SYM_W]),
          .requant_clip (o3_clip[2*sym+1])
      );
    end
  endgenerate

  reg     [BNQ_SAT_CNT_W-1:0] o3_clip_cnt;
  integer                     bit_idx;

  always @* begin
    o3_clip_cnt = {BNQ_SAT_CNT_W{1'b0}};
    for (bit_idx = 0; bit_idx < 2 * SYMS; bit_idx = bit_idx + 1) begin
      o3_clip_cnt = o3_clip_cnt + {{(BNQ_SAT_CNT_W - 1) {1'b0}}, o3_clip[bit_idx]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o4_valid_q <= 1'b0;
      o4_tag_q   <= {BNQ_TAG_W{1'b0}};
      o4_slip_q  <= {BNQ_POLS{1'b0}};
      o4_sat_q   <= {BNQ_SAT_CNT_W{1'b0}};
    end else begin
      o4_valid_q <= o3_valid_q;
      o4_tag_q   <= o3_tag_q;
      o4_slip_q  <= o3_slip_q;
      o4_sat_q   <= (o3_valid_q & ~o3_tag_q[BNQ_TAG_PAD]) ? o3_clip_cnt : {BNQ_SAT_CNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    o4_data_q     <= o3_v;
    o4_nco_trig_q <= o3_nco_trig_q;
    o4_loop_q     <= o3_loop_q;
    o4_sym_q      <= o3_sym_q;
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin
      o4_rot_trig_q[pol] <= o3_rot_trig_q[pol];
    end
  end

  assign cpr_valid = o4_valid_q;
  assign cpr_tag = o4_tag_q;
  assign cpr_data = o4_data_q;
  assign cpr_slip = o4_slip_q;
  assign cpr_sat_out = o4_sat_q;

  // DECISIONS
  wire    [     BNQ_CFG_W-1:0] o4_cfg;
  reg                          f1_valid_q;
  reg     [     BNQ_TAG_W-1:0] f1_tag_q;
  reg     [     BNQ_SYM_W-1:0] f1_dec_q      [  0:2*SYMS-1];
  reg     [        LOOP_W-1:0] f1_loop_q;
  reg     [BNQ_SYM_DATA_W-1:0] f1_sym_q;
  reg     [  2*BNQ_TRIG_W-1:0] f1_rot_trig_q [0:BNQ_POLS-1];
  reg     [  2*BNQ_TRIG_W-1:0] f1_nco_trig_q;
  integer                      comp;

  assign o4_cfg = o4_tag_q[BNQ_TAG_EPOCH] ? csr_cfg1 : csr_cfg0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f1_tag_q   <= {BNQ_TAG_W{1'b0}};
    end else begin
      f1_valid_q <= o4_valid_q;
      f1_tag_q   <= o4_tag_q;
    end
  end

  // A pad feeds back a zero reference.
  always @(posedge clk) begin
    for (comp = 0; comp < 2 * SYMS; comp = comp + 1) begin
      f1_dec_q[comp] <= o4_tag_q[BNQ_TAG_PAD] ? {BNQ_SYM_W{1'b0}} : slice(
          o4_data_q[comp*BNQ_SYM_W+:BNQ_SYM_W],
          o4_cfg[BNQ_CFG_DEC_SHIFT+:4],
          o4_cfg[BNQ_CFG_FMT+:BNQ_FMT_W]
      );
    end
    f1_nco_trig_q <= o4_nco_trig_q;
    f1_loop_q     <= o4_loop_q;
    f1_sym_q      <= o4_sym_q;
    for (pol = 0; pol < BNQ_POLS; pol = pol + 1) begin
      f1_rot_trig_q[pol] <= o4_rot_trig_q[pol];
    end
  end

  // BACK TO THE BPS FRAME
  reg                    f2_valid_q;
  reg [   BNQ_TAG_W-1:0] f2_tag_q;
  reg [2*BNQ_TRIG_W-1:0] f2_nco_trig_q;
  reg [      PROD_W-1:0] f2_re_cos_q   [0:BNQ_POLS-1];
  reg [      PROD_W-1:0] f2_im_sin_q   [0:BNQ_POLS-1];
  reg [      PROD_W-1:0] f2_im_cos_q   [0:BNQ_POLS-1];
  reg [      PROD_W-1:0] f2_re_sin_q   [0:BNQ_POLS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
      f2_tag_q   <= {BNQ_TAG_W{1'b0}};
    end else begin
      f2_valid_q <= f1_valid_q;
      f2_tag_q   <= f1_tag_q;
    end
  end

  genvar fb_pol;
  generate
    for (fb_pol = 0; fb_pol < BNQ_POLS; fb_pol = fb_pol + 1) begin : g_derot
      wire signed [ BNQ_SYM_W-1:0] d_re;
      wire signed [ BNQ_SYM_W-1:0] d_im;
      wire signed [BNQ_TRIG_W-1:0] cosine;
      wire signed [BNQ_TRIG_W-1:0] sine;

      assign d_re   = f1_dec_q[2*fb_pol];
      assign d_im   = f1_dec_q[2*fb_pol+1];
      assign cosine = f1_rot_trig_q[fb_pol][0+:BNQ_TRIG_W];
      assign sine   = f1_rot_trig_q[fb_pol][BNQ_TRIG_W+:BNQ_TRIG_W];

      always @(posedge clk) begin
        f2_re_cos_q[fb_pol] <= d_re * cosine;
        f2_im_sin_q[fb_pol] <= d_im * sine;
        f2_im_cos_q[fb_pol] <= d_im * cosine;
        f2_re_sin_q[fb_pol] <= d_re * sine;
      end
    end
  endgenerate

  always @(posedge clk) begin
    f2_nco_trig_q <= f1_nco_trig_q;
  end

  reg                    f3_valid_q;
  reg [   BNQ_TAG_W-1:0] f3_tag_q;
  reg [2*BNQ_TRIG_W-1:0] f3_nco_trig_q;
  reg [   BNQ_SYM_W-1:0] f3_ref_q      [0:2*BNQ_POLS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f3_valid_q <= 1'b0;
      f3_tag_q   <= {BNQ_TAG_W{1'b0}};
    end else begin
      f3_valid_q <= f2_valid_q;
      f3_tag_q   <= f2_tag_q;
    end
  end

  // The decisions are bounded, so the references need no saturation.
  generate
    for (fb_pol = 0; fb_pol < BNQ_POLS; fb_pol = fb_pol + 1) begin : g_derot_sum
      wire [BNQ_SYM_W-1:0] ref_re;
      wire [BNQ_SYM_W-1:0] ref_im;

      bnq_cpr_round #(
          .SUM_W(SUM_W)
      ) u_round_re (
          .round_sum  ($signed(f2_re_cos_q[fb_pol]) + $signed(f2_im_sin_q[fb_pol])),
          .round_value(ref_re)
      );

      bnq_cpr_round #(
          .SUM_W(SUM_W)
      ) u_round_im (
          .round_sum  ($signed(f2_im_cos_q[fb_pol]) - $signed(f2_re_sin_q[fb_pol])),
          .round_value(ref_im)
      );

      always @(posedge clk) begin
        f3_ref_q[2*fb_pol]   <= ref_re;
        f3_ref_q[2*fb_pol+1] <= ref_im;
      end
    end
  endgenerate

  always @(posedge clk) begin
    f3_nco_trig_q <= f2_nco_trig_q;
  end

  // BACK TO THE MIMO FRAME
  reg                 f4_valid_q;
  reg [BNQ_TAG_W-1:0] f4_tag_q;
  reg [   PROD_W-1:0] f4_re_cos_q[0:BNQ_POLS-1];
  reg [   PROD_W-1:0] f4_im_sin_q[0:BNQ_POLS-1];
  reg [   PROD_W-1:0] f4_re_sin_q[0:BNQ_POLS-1];
  reg [   PROD_W-1:0] f4_im_cos_q[0:BNQ_POLS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f4_valid_q <= 1'b0;
      f4_tag_q   <= {BNQ_TAG_W{1'b0}};
    end else begin
      f4_valid_q <= f3_valid_q;
      f4_tag_q   <= f3_tag_q;
    end
  end

  generate
    for (fb_pol = 0; fb_pol < BNQ_POLS; fb_pol = fb_pol + 1) begin : g_rot
      wire signed [ BNQ_SYM_W-1:0] d_re;
      wire signed [ BNQ_SYM_W-1:0] d_im;
      wire signed [BNQ_TRIG_W-1:0] cosine;
      wire signed [BNQ_TRIG_W-1:0] sine;

      assign d_re   = f3_ref_q[2*fb_pol];
      assign d_im   = f3_ref_q[2*fb_pol+1];
      assign cosine = f3_nco_trig_q[0+:BNQ_TRIG_W];
      assign sine   = f3_nco_trig_q[BNQ_TRIG_W+:BNQ_TRIG_W];

      always @(posedge clk) begin
        f4_re_cos_q[fb_pol] <= d_re * cosine;
        f4_im_sin_q[fb_pol] <= d_im * sine;
        f4_re_sin_q[fb_pol] <= d_re * sine;
        f4_im_cos_q[fb_pol] <= d_im * cosine;
      end
    end
  endgenerate

  reg                 f5_valid_q;
  reg [BNQ_TAG_W-1:0] f5_tag_q;
  reg [ BNQ_FB_W-1:0] f5_ref_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f5_valid_q <= 1'b0;
      f5_tag_q   <= {BNQ_TAG_W{1'b0}};
    end else begin
      f5_valid_q <= f4_valid_q;
      f5_tag_q   <= f4_tag_q;
    end
  end

  generate
    for (fb_pol = 0; fb_pol < BNQ_POLS; fb_pol = fb_pol + 1) begin : g_rot_sum
      wire [BNQ_SYM_W-1:0] ref_re;
      wire [BNQ_SYM_W-1:0] ref_im;

      bnq_cpr_round #(
          .SUM_W(SUM_W)
      ) u_round_re (
          .round_sum  ($signed(f4_re_cos_q[fb_pol]) - $signed(f4_im_sin_q[fb_pol])),
          .round_value(ref_re)
      );

      bnq_cpr_round #(
          .SUM_W(SUM_W)
      ) u_round_im (
          .round_sum  ($signed(f4_re_sin_q[fb_pol]) + $signed(f4_im_cos_q[fb_pol])),
          .round_value(ref_im)
      );

      always @(posedge clk) begin
        f5_ref_q[(2*fb_pol)*BNQ_SYM_W+:BNQ_SYM_W]   <= ref_re;
        f5_ref_q[(2*fb_pol+1)*BNQ_SYM_W+:BNQ_SYM_W] <= ref_im;
      end
    end
  endgenerate

  // DECISION-AIDED DETECTOR SOURCE
  assign da_valid = f1_valid_q;
  assign da_tag   = f1_tag_q;
  assign da_sym   = f1_sym_q;
  assign da_loop  = f1_loop_q;

  genvar comp_idx;
  generate
    for (comp_idx = 0; comp_idx < 2 * SYMS; comp_idx = comp_idx + 1) begin : g_da_ref
      assign da_ref[comp_idx*BNQ_SYM_W+:BNQ_SYM_W] = f1_dec_q[comp_idx];
    end
  endgenerate

  assign cpr_fb_valid = f5_valid_q;
  assign cpr_fb_tag   = f5_tag_q;
  assign cpr_fb_ref   = f5_ref_q;

endmodule

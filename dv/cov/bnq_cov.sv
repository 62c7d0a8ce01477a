// Test plan cover points of the stream build, bound into bnq_top.
module bnq_cov (
    clk,
    rst_sync_n,
    dp_rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tuser,
    m_axis_tvalid,
    m_axis_tuser,
    m_axis_tlast,
    psel,
    penable,
    pwrite,
    paddr,
    prdata,
    pready,
    pslverr,
    csr_cfg0,
    csr_cfg1,
    csr_epoch,
    in_land,
    in_valid,
    in_tag,
    in_overrun,
    in_short,
    adapt_dd,
    adapt_sing,
    cpr_valid,
    cpr_tag,
    cpr_slip,
    mlp_load_req,
    mlp_load_bank,
    wmem_load_busy,
    mlp_valid,
    mlp_tag,
    mlp_nocorr,
    mlp_done,
    out_late,
    out_epoch_done,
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
);

  `include "bnq_defs.vh"

  input logic clk;
  input logic rst_sync_n;
  input logic dp_rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic s_axis_tuser;
  input logic m_axis_tvalid;
  input logic [3:0] m_axis_tuser;
  input logic m_axis_tlast;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [15:0] paddr;
  input logic [31:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic [180:0] csr_cfg0;
  input logic [180:0] csr_cfg1;
  input logic csr_epoch;
  input logic in_land;
  input logic in_valid;
  input logic [BNQ_TAG_W-1:0] in_tag;
  input logic in_overrun;
  input logic in_short;
  input logic adapt_dd;
  input logic adapt_sing;
  input logic cpr_valid;
  input logic [BNQ_TAG_W-1:0] cpr_tag;
  input logic [1:0] cpr_slip;
  input logic mlp_load_req;
  input logic mlp_load_bank;
  input logic wmem_load_busy;
  input logic mlp_valid;
  input logic [BNQ_TAG_W-1:0] mlp_tag;
  input logic mlp_nocorr;
  input logic mlp_done;
  input logic out_late;
  input logic out_epoch_done;
  input logic [5:0] in_sat_agc;
  input logic [5:0] mimo_sat;
  input logic [5:0] cpr_sat_nco;
  input logic [5:0] cpr_sat_out;
  input logic [5:0] adapt_sat_err;
  input logic [5:0] in_sat_loop;
  input logic [BNQ_LOOP_CNT_W-1:0] adapt_sat_loop;
  input logic [5:0] cpr_sat_loop;
  input logic [5:0] mlp_sat_in;
  input logic [BNQ_HID_CNT_W-1:0] mlp_sat_hid;
  input logic [BNQ_MLP_OUT_CNT_W-1:0] mlp_sat_out;
  input logic [5:0] out_sat;

  `include "bnq_regs.vh"

  // SETTINGS OF A SLOT
  function automatic logic [BNQ_CFG_W-1:0] slot_cfg(input logic [BNQ_TAG_W-1:0] tag);
    return tag[BNQ_TAG_EPOCH] ? csr_cfg1 : csr_cfg0;
  endfunction

  logic [BNQ_CFG_W-1:0] in_cfg;
  logic [BNQ_CFG_W-1:0] mlp_cfg;
  logic [BNQ_CFG_W-1:0] old_cfg;  // set in use when a landing is decided
  logic [BNQ_CFG_W-1:0] new_cfg;
  logic in_data_beat;
  logic mlp_data;
  logic accept;
  logic apb_read_done;

  assign in_cfg = slot_cfg(in_tag);
  assign mlp_cfg = slot_cfg(mlp_tag);
  assign old_cfg = csr_epoch ? csr_cfg1 : csr_cfg0;
  assign new_cfg = csr_epoch ? csr_cfg0 : csr_cfg1;
  assign in_data_beat = in_valid && !in_tag[BNQ_TAG_PAD] && in_tag[BNQ_TAG_BEAT];
  assign mlp_data = mlp_valid && !mlp_tag[BNQ_TAG_PAD];
  assign accept = s_axis_tvalid && s_axis_tready;
  assign apb_read_done = psel && penable && pready && !pwrite;

  // Reads of ERR show a refused commit because the testbench clears the
  // commit bits before each commit.
  logic err_read;
  assign err_read = apb_read_done && paddr[15:2] == BNQ_REG_ERR[15:2];

  // K WINDOW STATE
  // Set by a slot without correction in an epoch that enables the MLP.
  logic k_window_open;
  always_ff @(posedge clk or negedge rst_sync_n)
    if (!rst_sync_n) k_window_open <= 1'b0;
    else if (!dp_rst_n) k_window_open <= 1'b0;
    else if (mlp_data) k_window_open <= mlp_nocorr && mlp_cfg[BNQ_CFG_MLP_EN];

  // RATE MODES AND FORMATS
  c_rate_4 :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      in_data_beat && in_cfg[BNQ_CFG_RATE+:BNQ_RATE_W] == BNQ_RATE_4);
  c_rate_2 :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      in_data_beat && in_cfg[BNQ_CFG_RATE+:BNQ_RATE_W] == BNQ_RATE_2);
  c_rate_1 :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      in_data_beat && in_cfg[BNQ_CFG_RATE+:BNQ_RATE_W] == BNQ_RATE_1);
  c_fmt_qpsk :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      in_data_beat && in_cfg[BNQ_CFG_FMT+:BNQ_FMT_W] == BNQ_FMT_QPSK);
  c_fmt_qam16 :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      in_data_beat && in_cfg[BNQ_CFG_FMT+:BNQ_FMT_W] == BNQ_FMT_QAM16);
  c_fmt_qam64 :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      in_data_beat && in_cfg[BNQ_CFG_FMT+:BNQ_FMT_W] == BNQ_FMT_QAM64);

  // INPUT BUFFER AND STREAMS
  c_overrun :
  cover property (@(posedge clk) disable iff (!dp_rst_n) in_overrun && !s_axis_tuser);
  c_sof_replaces :
  cover property (@(posedge clk) disable iff (!dp_rst_n) in_overrun && s_axis_tuser);
  c_tlast_honoured :
  cover property (@(posedge clk) disable iff (!dp_rst_n) m_axis_tvalid && m_axis_tlast);
  c_tlast_ignored :
  cover property (@(posedge clk) disable iff (!dp_rst_n) in_short);
  c_drain_pad :
  cover property (@(posedge clk) disable iff (!dp_rst_n) in_valid && in_tag[BNQ_TAG_PAD]);
  c_late_release :
  cover property (@(posedge clk) disable iff (!dp_rst_n) out_late);

  // COMMITS AND EPOCHS
  c_landing :
  cover property (@(posedge clk) disable iff (!dp_rst_n) in_land);
  c_landing_rate_change :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      in_land && new_cfg[BNQ_CFG_RATE+:BNQ_RATE_W] != old_cfg[BNQ_CFG_RATE+:BNQ_RATE_W]);
  c_restart_slot :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      in_valid && in_tag[BNQ_TAG_ESTART] && in_cfg[BNQ_CFG_RESTART]);
  c_refused_range :
  cover property (@(posedge clk) disable iff (!rst_sync_n) err_read && prdata[BNQ_ERR_CMT_RANGE]);
  c_refused_budget :
  cover property (@(posedge clk) disable iff (!rst_sync_n) err_read && prdata[BNQ_ERR_CMT_BUDGET]);
  c_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_sync_n) err_read && prdata[BNQ_ERR_CMT_BUSY]);
  c_epoch_done :
  cover property (@(posedge clk) disable iff (!dp_rst_n) out_epoch_done);

  // WEIGHT BANKS AND THE K WINDOW
  c_load_bank0 :
  cover property (@(posedge clk) disable iff (!dp_rst_n) mlp_load_req && !mlp_load_bank);
  c_load_bank1 :
  cover property (@(posedge clk) disable iff (!dp_rst_n) mlp_load_req && mlp_load_bank);
  c_bank_swap :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      in_land && old_cfg[BNQ_CFG_MLP_EN] && new_cfg[BNQ_CFG_MLP_EN] &&
      old_cfg[BNQ_CFG_MLP_BANK] != new_cfg[BNQ_CFG_MLP_BANK]);
  c_k_window_slot :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      mlp_data && mlp_nocorr && mlp_cfg[BNQ_CFG_MLP_EN]);
  c_k_window_end :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      mlp_data && mlp_done && !mlp_tag[BNQ_TAG_ESTART]);
  c_dp_reset_in_load :
  cover property (@(posedge clk) disable iff (!rst_sync_n) !dp_rst_n && wmem_load_busy);
  c_dp_reset_in_k_window :
  cover property (@(posedge clk) disable iff (!rst_sync_n) !dp_rst_n && k_window_open);

  // ADAPTATION AND CARRIER RECOVERY
  c_dd_switch :
  cover property (@(posedge clk) disable iff (!dp_rst_n) adapt_dd && !$past(adapt_dd));
  c_singularity :
  cover property (@(posedge clk) disable iff (!dp_rst_n) adapt_sing);
  c_slip_x :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      cpr_valid && !cpr_tag[BNQ_TAG_PAD] && cpr_slip[0]);
  c_slip_y :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      cpr_valid && !cpr_tag[BNQ_TAG_PAD] && cpr_slip[1]);

  // OUTPUT FLAGS
  c_out_sof :
  cover property (@(posedge clk) disable iff (!dp_rst_n) m_axis_tvalid && m_axis_tuser[0]);
  c_out_sat :
  cover property (@(posedge clk) disable iff (!dp_rst_n) m_axis_tvalid && m_axis_tuser[1]);
  c_out_slip :
  cover property (@(posedge clk) disable iff (!dp_rst_n) m_axis_tvalid && m_axis_tuser[2]);
  c_out_nocorr :
  cover property (@(posedge clk) disable iff (!dp_rst_n) m_axis_tvalid && m_axis_tuser[3]);
  c_out_corrected :
  cover property (@(posedge clk) disable iff (!dp_rst_n) m_axis_tvalid && !m_axis_tuser[3]);

  // SATURATION POINTS
  c_sat_agc :
  cover property (@(posedge clk) disable iff (!dp_rst_n) in_sat_agc != 0);
  c_sat_mimo :
  cover property (@(posedge clk) disable iff (!dp_rst_n) mimo_sat != 0);
  c_sat_nco :
  cover property (@(posedge clk) disable iff (!dp_rst_n) cpr_sat_nco != 0);
  c_sat_cpr :
  cover property (@(posedge clk) disable iff (!dp_rst_n) cpr_sat_out != 0);
  c_sat_err :
  cover property (@(posedge clk) disable iff (!dp_rst_n) adapt_sat_err != 0);
  c_sat_loop :
  cover property (@(posedge clk) disable iff (!dp_rst_n)
      in_sat_loop != 0 || adapt_sat_loop != 0 || cpr_sat_loop != 0);
  c_sat_mlp_in :
  cover property (@(posedge clk) disable iff (!dp_rst_n) mlp_sat_in != 0);
  c_sat_mlp_hid :
  cover property (@(posedge clk) disable iff (!dp_rst_n) mlp_sat_hid != 0);
  c_sat_mlp_out :
  cover property (@(posedge clk) disable iff (!dp_rst_n) mlp_sat_out != 0);
  c_sat_out :
  cover property (@(posedge clk) disable iff (!dp_rst_n) out_sat != 0);

  // REGISTER PORT
  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) psel && penable && pready && pslverr);
  c_apb_wait :
  cover property (@(posedge clk) disable iff (!rst_sync_n) psel && penable && !pready);

endmodule

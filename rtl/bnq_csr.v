// APB register file with shadow settings, commit control and error reporting.
module bnq_csr (
    clk,
    rst_n,
    rst_keep_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    csr_cfg0,
    csr_cfg1,
    csr_shape0,
    csr_shape1,
    csr_taps0,
    csr_taps1,
    csr_enable,
    csr_input_open_next,
    csr_dp_rst_n,
    drain_hold,
    csr_epoch,
    csr_land_ok,
    csr_cnt_clear,
    csr_snap,
    csr_wm_req,
    csr_wm_write,
    csr_wm_addr,
    csr_wm_wdata,
    wm_ack,
    wm_rdata,
    csr_mon_addr,
    csr_mon_write,
    csr_mon_wdata,
    csr_tap_word,
    mon_rdata,
    mon_tap_rdata,
    in_land,
    in_fresh,
    in_overrun,
    in_short,
    out_late,
    out_epoch_done,
    mon_slip_evt,
    adapt_sing,
    adapt_dd,
    mon_sat_evt,
    mlp_loaded,
    mlp_bank
);

  `include "bnq_defs.vh"
  `include "bnq_regs.vh"

  localparam WORD_W = BNQ_APB_ADDR_W - 2;
  localparam [WORD_W-1:0] MON_BASE_WORD = BNQ_REG_CNT_OVERRUN[BNQ_APB_ADDR_W-1:2];

  input wire clk;
  input wire rst_n;
  input wire rst_keep_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [BNQ_APB_ADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // SETTINGS
  output wire [BNQ_CFG_W-1:0] csr_cfg0;
  output wire [BNQ_CFG_W-1:0] csr_cfg1;
  output wire [BNQ_SHP_W-1:0] csr_shape0;
  output wire [BNQ_SHP_W-1:0] csr_shape1;
  output wire [BNQ_TAPS_W-1:0] csr_taps0;
  output wire [BNQ_TAPS_W-1:0] csr_taps1;
  output wire csr_enable;
  output wire csr_input_open_next;  // ENABLE set and DP_RESET clear in the next cycle
  output wire csr_dp_rst_n;
  input wire drain_hold;
  output wire csr_epoch;
  output wire csr_land_ok;
  output wire csr_cnt_clear;
  output wire csr_snap;

  // WEIGHT BANKS
  output wire csr_wm_req;
  output wire csr_wm_write;
  output wire [11:0] csr_wm_addr;
  output wire [31:0] csr_wm_wdata;
  input wire wm_ack;
  input wire [31:0] wm_rdata;

  // MONITOR
  output wire [7:0] csr_mon_addr;
  output wire csr_mon_write;
  output wire [BNQ_MON_BLK_W-1:0] csr_mon_wdata;
  output wire [5:0] csr_tap_word;
  input wire [31:0] mon_rdata;
  input wire [31:0] mon_tap_rdata;

  // EVENTS AND STATUS
  input wire in_land;
  input wire in_fresh;
  input wire in_overrun;
  input wire in_short;
  input wire out_late;
  input wire out_epoch_done;
  input wire mon_slip_evt;
  input wire adapt_sing;
  input wire adapt_dd;
  input wire mon_sat_evt;
  input wire mlp_loaded;
  input wire mlp_bank;

  // ACCESS
  wire [WORD_W-1:0] csr_apb_word;
  wire csr_local_we;
  wire csr_tap_we;
  wire csr_commit_go;
  wire csr_apb_error;
  wire [31:0] csr_local_rdata;
  wire [31:0] csr_tap_rdata;

  // CONTROL
  wire csr_ctrl_dp_reset_q;
  wire csr_ctrl_dp_reset_next;
  wire [BNQ_ERR_BITS-1:0] csr_err_q;
  wire [BNQ_ERR_BITS-1:0] csr_irq_en_q;

  // EPOCHS
  wire csr_check_range_bad;
  wire csr_check_budget_bad;
  wire csr_accept;
  wire csr_pending;
  wire csr_busy;
  wire [1:0] csr_bank_lock;
  wire csr_dp_status;

  bnq_csr_apb u_apb (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_keep_n     (rst_keep_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .csr_busy       (csr_busy),
      .csr_bank_lock  (csr_bank_lock),
      .csr_local_rdata(csr_local_rdata),
      .csr_tap_rdata  (csr_tap_rdata),
      .mon_rdata      (mon_rdata),
      .mon_tap_rdata  (mon_tap_rdata),
      .csr_apb_word   (csr_apb_word),
      .csr_local_we   (csr_local_we),
      .csr_tap_we     (csr_tap_we),
      .csr_mon_write  (csr_mon_write),
      .csr_commit_go  (csr_commit_go),
      .csr_apb_error  (csr_apb_error),
      .csr_wm_req     (csr_wm_req),
      .csr_wm_write   (csr_wm_write),
      .csr_wm_addr    (csr_wm_addr),
      .csr_wm_wdata   (csr_wm_wdata),
      .wm_ack         (wm_ack),
      .wm_rdata       (wm_rdata)
  );

  bnq_csr_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pwdata                (pwdata),
      .csr_apb_word          (csr_apb_word),
      .csr_local_we          (csr_local_we),
      .csr_tap_we            (csr_tap_we),
      .csr_apb_error         (csr_apb_error),
      .csr_local_rdata       (csr_local_rdata),
      .csr_tap_rdata         (csr_tap_rdata),
      .csr_shape0            (csr_shape0),
      .csr_shape1            (csr_shape1),
      .csr_cfg0              (csr_cfg0),
      .csr_cfg1              (csr_cfg1),
      .csr_taps0             (csr_taps0),
      .csr_taps1             (csr_taps1),
      .csr_accept            (csr_accept),
      .csr_ctrl_enable_q     (csr_enable),
      .csr_ctrl_dp_reset_q   (csr_ctrl_dp_reset_q),
      .csr_ctrl_dp_reset_next(csr_ctrl_dp_reset_next),
      .csr_input_open_next   (csr_input_open_next),
      .csr_dp_rst_n_q        (csr_dp_rst_n),
      .csr_cnt_clear_q       (csr_cnt_clear),
      .csr_snap_q            (csr_snap),
      .csr_err_q             (csr_err_q),
      .csr_irq_en_q          (csr_irq_en_q),
      .csr_busy              (csr_busy),
      .csr_pending           (csr_pending),
      .csr_epoch             (csr_epoch),
      .csr_dp_status         (csr_dp_status),
      .csr_commit_go         (csr_commit_go),
      .csr_check_range_bad   (csr_check_range_bad),
      .csr_check_budget_bad  (csr_check_budget_bad),
      .in_overrun            (in_overrun),
      .in_short              (in_short),
      .out_late              (out_late),
      .mon_slip_evt          (mon_slip_evt),
      .adapt_sing            (adapt_sing),
      .adapt_dd              (adapt_dd),
      .mon_sat_evt           (mon_sat_evt),
      .mlp_loaded            (mlp_loaded),
      .mlp_bank              (mlp_bank)
  );

  bnq_csr_epoch u_epoch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_cfg0              (csr_cfg0),
      .csr_cfg1              (csr_cfg1),
      .csr_commit_go         (csr_commit_go),
      .csr_ctrl_dp_reset_q   (csr_ctrl_dp_reset_q),
      .csr_ctrl_dp_reset_next(csr_ctrl_dp_reset_next),
      .drain_hold            (drain_hold),
      .in_land               (in_land),
      .in_fresh              (in_fresh),
      .out_epoch_done        (out_epoch_done),
      .csr_check_range_bad   (csr_check_range_bad),
      .csr_check_budget_bad  (csr_check_budget_bad),
      .csr_accept            (csr_accept),
      .csr_epoch             (csr_epoch),
      .csr_pending           (csr_pending),
      .csr_busy              (csr_busy),
      .csr_land_ok           (csr_land_ok),
      .csr_bank_lock         (csr_bank_lock),
      .csr_dp_status         (csr_dp_status)
  );

  // OUTPUTS
  assign irq = |(csr_err_q & csr_irq_en_q);
  assign csr_mon_addr = csr_apb_word[7:0] - MON_BASE_WORD[7:0];
  assign csr_mon_wdata = pwdata[BNQ_MON_BLK_W-1:0];
  assign csr_tap_word = csr_apb_word[5:0];

endmodule

// Commit checks, pending and in-flight epoch changes, and bank locks of the register file.
module bnq_csr_epoch (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    csr_commit_go,
    csr_ctrl_dp_reset_q,
    csr_ctrl_dp_reset_next,
    drain_hold,
    in_land,
    in_fresh,
    out_epoch_done,
    csr_check_range_bad,
    csr_check_budget_bad,
    csr_accept,
    csr_epoch,
    csr_pending,
    csr_busy,
    csr_land_ok,
    csr_bank_lock,
    csr_dp_status
);

  `include "bnq_defs.vh"

  input wire clk;
  input wire rst_n;

  // SETTINGS SETS
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;

  // EVENTS
  input wire csr_commit_go;
  input wire csr_ctrl_dp_reset_q;
  input wire csr_ctrl_dp_reset_next;
  input wire drain_hold;  // the datapath reset or its drain holds the input
  input wire in_land;
  input wire in_fresh;
  input wire out_epoch_done;

  input wire csr_check_range_bad;
  input wire csr_check_budget_bad;

  // STATE
  output wire csr_accept;
  output wire csr_epoch;
  output wire csr_pending;
  output wire csr_busy;
  output wire csr_land_ok;
  output wire [1:0] csr_bank_lock;
  output wire csr_dp_status;

  // EPOCH STATE
  reg csr_epoch_q;
  reg csr_pending_q;
  reg csr_flight_q;  // epoch change or datapath-reset reload not yet out
  reg csr_flight_land_q;  // the flight is a landed epoch change
  reg csr_done_skip_q;  // the next epoch done belongs to the first slot after a reset

  wire [BNQ_CFG_W-1:0] csr_cfg_current = csr_epoch_q ? csr_cfg1 : csr_cfg0;
  wire [BNQ_CFG_W-1:0] csr_cfg_other = csr_epoch_q ? csr_cfg0 : csr_cfg1;
  wire csr_current_mlp_en = csr_cfg_current[BNQ_CFG_MLP_EN];

  // DATAPATH RESET STATUS
  // STATUS.DP_RESET rises with CTRL.DP_RESET and falls only when the drain lets the input go, which can
  // be up to 257 cycles after CTRL.DP_RESET is cleared. The input is also held after rst_n, so the flag
  // keeps that hold out of the status.
  reg csr_dp_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_dp_status_q <= 1'b0;
    end else begin
      csr_dp_status_q <= csr_ctrl_dp_reset_next || (csr_dp_status_q && drain_hold);
    end
  end

  assign csr_dp_status = csr_dp_status_q && drain_hold;

  // With the MLP off, a flight held through a datapath reset ends in the first cycle in which
  // STATUS.DP_RESET reads 0, because slots of the old parity still run in the drain until then. The
  // end is taken from drain_hold in that same cycle so that BUSY and STATUS.DP_RESET fall together.
  wire csr_drain_end = csr_dp_status_q && !drain_hold && !csr_current_mlp_en;

  assign csr_busy = csr_pending_q || (csr_flight_q && !csr_drain_end);
  assign csr_accept = csr_commit_go && !csr_busy && !csr_check_range_bad && !csr_check_budget_bad;

  // BANK LOCKS
  // While a change is pending or in flight, the banks of both sets stay locked.
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_lock
      localparam [0:0] BANK_ID = bank;
      assign csr_bank_lock[bank] =
          (csr_current_mlp_en && (csr_cfg_current[BNQ_CFG_MLP_BANK] == BANK_ID)) ||
          ((csr_pending_q || csr_flight_land_q) && csr_cfg_other[BNQ_CFG_MLP_EN] &&
          (csr_cfg_other[BNQ_CFG_MLP_BANK] == BANK_ID));
    end
  endgenerate

  // EPOCHS
  // A datapath reset ends the change in flight. The MLP then reloads under a
  // K window when the current set enables it, and BUSY covers that. Otherwise
  // BUSY keeps its value until the drain ends.
  wire csr_land = in_land && csr_land_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_epoch_q <= 1'b0;
      csr_pending_q <= 1'b0;
      csr_flight_q <= 1'b0;
      csr_flight_land_q <= 1'b0;
      csr_done_skip_q <= 1'b1;
    end else begin
      if (csr_land) begin
        csr_epoch_q <= !csr_epoch_q;
      end

      if (csr_accept) begin
        csr_pending_q <= 1'b1;
      end else if (csr_land) begin
        csr_pending_q <= 1'b0;
      end

      // BUSY holds while the datapath reset is on and is decided when it ends.
      if (csr_ctrl_dp_reset_q && !csr_ctrl_dp_reset_next) begin
        csr_flight_q <= csr_current_mlp_en || csr_flight_q;
        csr_flight_land_q <= 1'b0;
      end else if (csr_ctrl_dp_reset_q) begin
        csr_flight_q <= csr_flight_q;
      end else if (csr_land) begin
        csr_flight_q <= 1'b1;
        csr_flight_land_q <= 1'b1;
      end else if (csr_drain_end) begin
        csr_flight_q <= 1'b0;
      end else if (out_epoch_done && !csr_done_skip_q) begin
        csr_flight_q <= 1'b0;
        csr_flight_land_q <= 1'b0;
      end

      // The first data slot after a reset also reports done when the network does
      // not reload. That report ends no change, unless the first beat landed one.
      if (csr_ctrl_dp_reset_q && !csr_ctrl_dp_reset_next) begin
        csr_done_skip_q <= !csr_current_mlp_en;
      end else if (csr_land && in_fresh) begin
        csr_done_skip_q <= 1'b0;
      end else if (out_epoch_done) begin
        csr_done_skip_q <= 1'b0;
      end
    end
  end

  assign csr_epoch = csr_epoch_q;
  assign csr_pending = csr_pending_q;
  assign csr_land_ok = csr_pending_q && !csr_flight_q;

endmodule

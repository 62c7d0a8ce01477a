module bnq_csr_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         rst_keep_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 15:0] paddr,
    input logic [ 31:0] pwdata,
    input logic         pready,
    input logic [180:0] csr_cfg0,
    input logic [180:0] csr_cfg1,
    input logic         csr_dp_rst_n,
    input logic         csr_epoch,
    input logic         csr_land_ok,
    input logic         csr_wm_req,
    input logic         csr_wm_write,
    input logic [ 11:0] csr_wm_addr,
    input logic         wm_ack,
    input logic         in_land,
    input logic         in_fresh,
    input logic         out_epoch_done,
    input logic         csr_accept,
    input logic         csr_busy,
    input logic         csr_ctrl_dp_reset_q,
    input logic         drain_hold,
    input logic         csr_dp_status
);

  localparam int CfgMlpEn = 174;
  localparam int CfgMlpBank = 175;

  // RESET AT THE START
  logic live_q = 1'b0;

  always_ff @(posedge clk) live_q <= 1'b1;

  always_comb assume (rst_n == live_q);
  always_comb assume (rst_keep_n == live_q);

  // APB MASTER
  // A transfer keeps its select, address and data from the setup phase until pready.
  logic        transfer_q;
  logic        write_q;
  logic [15:0] addr_q;
  logic [31:0] wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transfer_q <= 1'b0;
      write_q    <= 1'b0;
      addr_q     <= 16'd0;
      wdata_q    <= 32'd0;
    end else begin
      transfer_q <= psel && !(penable && pready);
      write_q    <= pwrite;
      addr_q     <= paddr;
      wdata_q    <= pwdata;
    end
  end

  always_comb begin
    if (live_q) begin
      if (transfer_q) begin
        assume (psel && penable && pwrite == write_q && paddr == addr_q && pwdata == wdata_q);
      end else begin
        assume (!penable);
      end
    end
  end

  // BANK PORT AND DATAPATH
  // The bank port answers each request once. The input unit lands only when
  // allowed, the output unit reports done only for a change in flight, and
  // both are held while drain_hold is high, which it is while the datapath
  // reset is on.
  logic wm_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wm_open_q <= 1'b0;
    else if (csr_wm_req) wm_open_q <= 1'b1;
    else if (wm_ack) wm_open_q <= 1'b0;
  end

  // DATAPATH RESET STATUS
  // Up from the cycle after the setting write, and while DP_RESET is on, until
  // the first cycle with drain_hold low.
  logic dp_status_q;
  wire dp_status_now = (csr_ctrl_dp_reset_q || dp_status_q) && drain_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dp_status_q <= 1'b0;
    else dp_status_q <= dp_status_now;
  end

  // EPOCH CHANGES
  // The datapath reset holds the flight. In the first cycle out of it the
  // flight becomes the reload of the current set when that set enables the
  // MLP. Otherwise it is kept until the status falls.
  logic epoch_q;
  logic pending_q;  // accepted, not landed
  logic flight_q;  // landed or reloading, not done
  logic flight_land_q;  // the flight is a landed change
  logic change_ok_q;  // a landing was allowed in the cycle before
  logic dp_reset_q;
  logic write_open_q;  // bank write sent, not answered
  logic write_bank_q;

  wire flip = epoch_q != csr_epoch;
  wire [180:0] cfg_current = csr_epoch ? csr_cfg1 : csr_cfg0;
  wire [180:0] cfg_other = csr_epoch ? csr_cfg0 : csr_cfg1;
  wire dp_release = dp_reset_q && csr_dp_rst_n;
  logic drain_wait_q;  // a kept flight ends with the status
  wire drain_wait_now = dp_release ? !cfg_current[CfgMlpEn] : drain_wait_q;
  wire flight_kept = dp_release ? cfg_current[CfgMlpEn] || flight_q : flight_q;
  wire flight_now = flight_kept && !(drain_wait_now && !dp_status_now);
  wire flight_land_now = !dp_release && flight_land_q;
  // The first data slot after a reset reports done without a change unless
  // the network reloads or the first beat lands a change.
  logic skip_q;
  wire skip_now = dp_release ? !cfg_current[CfgMlpEn] : skip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q       <= 1'b0;
      pending_q     <= 1'b0;
      flight_q      <= 1'b0;
      flight_land_q <= 1'b0;
      drain_wait_q  <= 1'b0;
      skip_q        <= 1'b1;
      change_ok_q   <= 1'b0;
      dp_reset_q    <= 1'b0;
    end else begin
      epoch_q     <= csr_epoch;
      change_ok_q <= pending_q && !flight_now;
      dp_reset_q  <= !csr_dp_rst_n;
      drain_wait_q <= drain_wait_now && dp_status_now;
      if (csr_accept) pending_q <= 1'b1;
      else if (in_land) pending_q <= 1'b0;
      if (in_land) begin
        flight_q      <= 1'b1;
        flight_land_q <= 1'b1;
      end else if (out_epoch_done && !skip_now) begin
        flight_q      <= 1'b0;
        flight_land_q <= 1'b0;
      end else begin
        flight_q      <= flight_now;
        flight_land_q <= flight_land_now;
      end
      if ((in_land && in_fresh) || out_epoch_done) skip_q <= 1'b0;
      else skip_q <= skip_now;
    end
  end

  always_comb begin
    if (live_q) begin
      assume (!wm_ack || wm_open_q);
      assume (csr_dp_rst_n || drain_hold);
      assume (!in_land || (csr_land_ok && !drain_hold));
      assume (!out_epoch_done || ((flight_now || skip_now) && !drain_hold));
    end
  end

  // BANK LOCKS
  wire [1:0] lock;
  assign lock[0] = (cfg_current[CfgMlpEn] && !cfg_current[CfgMlpBank]) ||
      ((pending_q || flight_land_now) && cfg_other[CfgMlpEn] && !cfg_other[CfgMlpBank]);
  assign lock[1] = (cfg_current[CfgMlpEn] && cfg_current[CfgMlpBank]) ||
      ((pending_q || flight_land_now) && cfg_other[CfgMlpEn] && cfg_other[CfgMlpBank]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q <= 1'b0;
      write_bank_q <= 1'b0;
    end else if (csr_wm_req) begin
      write_open_q <= csr_wm_write;
      write_bank_q <= csr_wm_addr[11];
    end else if (wm_ack) begin
      write_open_q <= 1'b0;
    end
  end

  // PROPERTIES
  always_comb begin
    if (live_q && rst_n) begin
`ifdef CSR_ONE_LANDING
      if (flip) assert (change_ok_q);
`endif
`ifdef CSR_ACCEPT_IDLE
      if (csr_accept) assert (!pending_q && !flight_now);
`endif
`ifdef CSR_BUSY_SPAN
      assert (csr_busy == (pending_q || flight_now));
`endif
`ifdef CSR_LOCKED_BANK
      if (csr_wm_req && csr_wm_write) assert (!lock[csr_wm_addr[11]]);
      if (write_open_q) assert (!lock[write_bank_q]);
`endif
`ifdef CSR_DP_RESET
      if (csr_ctrl_dp_reset_q) assert (!csr_dp_rst_n);
      assert (csr_dp_status == dp_status_now);
`endif
    end
  end

  // REACHABILITY
`ifdef CSR_REACH
  logic landed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) landed_q <= 1'b0;
    else if (flip) landed_q <= 1'b1;
  end

  always_comb begin
    if (live_q && rst_n) begin
      cover (landed_q && csr_accept);
      cover (dp_release && flight_now && pending_q);
      cover (drain_wait_now && flight_kept && !dp_status_now && csr_accept);
      cover (write_open_q && wm_ack && cfg_current[CfgMlpEn]);
    end
  end
`endif

endmodule

module bnq_in_twin_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tuser,
    input logic        csr_epoch,
    input logic [15:0] out_time,
    input logic        in_land,
    input logic        in_beat,
    input logic        in_overrun,
    input logic        in_stamp_valid,
    input logic [15:0] in_stamp,
    input logic        in_cut_valid_q,
    input logic        drain_hold  // the proofs leave out the datapath reset, and so do their twins
);

  localparam int Places = 4;
  localparam int StampLimit = 3;

  // REFERENCE BUFFER
  // Arrival times of the beats kept and not yet stamped, oldest first. A frame
  // start that overruns drops the last kept beat.
  logic [15:0] kept_q[Places];
  logic [2:0] count_q;
  logic [2:0] stall_q;
  logic epoch_q;

  wire keep = in_beat && (!in_overrun || s_axis_tuser);
  wire replace = in_beat && in_overrun && s_axis_tuser;

  logic [15:0] kept_next[Places];
  logic [2:0] count_next;

  always_comb begin
    kept_next  = kept_q;
    count_next = count_q;
    if (in_stamp_valid && count_next != 3'd0) begin
      for (int place = 0; place < Places - 1; place++) kept_next[place] = kept_next[place+1];
      count_next = count_next - 3'd1;
    end
    if (replace && count_next != 3'd0) count_next = count_next - 3'd1;
    if (keep && count_next < 3'(Places)) begin
      kept_next[count_next[1:0]] = out_time;
      count_next = count_next + 3'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 3'd0;
      stall_q <= 3'd0;
      epoch_q <= csr_epoch;
      for (int place = 0; place < Places; place++) kept_q[place] <= 16'd0;
    end else begin
      kept_q  <= kept_next;
      count_q <= count_next;
      epoch_q <= csr_epoch;
      if (in_stamp_valid || count_q == 3'd0) stall_q <= 3'd0;
      else if (stall_q != 3'd7) stall_q <= stall_q + 3'd1;
    end
  end

  // ENVIRONMENT OF THE PROOF
  a_epoch_at_land :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) csr_epoch != epoch_q |-> $past(in_land))
  else $error("bnq_in twin: csr_epoch changed without a landing");

  // PROVED PROPERTIES
  a_kept :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) in_stamp_valid |-> count_q != 3'd0 &&
      (in_stamp == kept_q[0] || (count_q > 3'd1 && in_stamp == kept_q[1])))
  else $error("bnq_in twin: stamp of a beat that was dropped or already stamped");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) in_stamp_valid |-> in_stamp == kept_q[0])
  else $error("bnq_in twin: stamp out of arrival order");

  a_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold)
      count_q + 3'(in_cut_valid_q && !in_stamp_valid) <= 3'd2)
  else $error("bnq_in twin: more than two beats held");

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n || drain_hold) stall_q <= 3'(StampLimit))
  else $error("bnq_in twin: a kept beat waits too long for its stamp");

endmodule

module bnq_csr_twin_chk (
    input logic         clk,
    input logic         rst_n,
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
    input logic         csr_ctrl_dp_reset_q
);

  localparam int CfgMlpEn = 174;
  localparam int CfgMlpBank = 175;

  // EPOCH CHANGES
  logic epoch_q;
  logic pending_q;
  logic flight_q;
  logic flight_land_q;
  logic change_ok_q;
  logic dp_reset_q;
  logic wm_open_q;
  logic write_open_q;
  logic write_bank_q;

  wire [180:0] cfg_current = csr_epoch ? csr_cfg1 : csr_cfg0;
  wire [180:0] cfg_other = csr_epoch ? csr_cfg0 : csr_cfg1;
  wire dp_release = dp_reset_q && csr_dp_rst_n;
  wire flight_now = dp_release ? cfg_current[CfgMlpEn] : flight_q;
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
      skip_q        <= 1'b1;
      change_ok_q   <= 1'b0;
      dp_reset_q    <= 1'b0;
    end else begin
      epoch_q     <= csr_epoch;
      change_ok_q <= pending_q && !flight_now;
      dp_reset_q  <= !csr_dp_rst_n;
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

  // BANK LOCKS
  wire [1:0] lock;
  assign lock[0] = (cfg_current[CfgMlpEn] && !cfg_current[CfgMlpBank]) ||
      ((pending_q || flight_land_now) && cfg_other[CfgMlpEn] && !cfg_other[CfgMlpBank]);
  assign lock[1] = (cfg_current[CfgMlpEn] && cfg_current[CfgMlpBank]) ||
      ((pending_q || flight_land_now) && cfg_other[CfgMlpEn] && cfg_other[CfgMlpBank]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_open_q    <= 1'b0;
      write_open_q <= 1'b0;
      write_bank_q <= 1'b0;
    end else if (csr_wm_req) begin
      wm_open_q    <= 1'b1;
      write_open_q <= csr_wm_write;
      write_bank_q <= csr_wm_addr[11];
    end else if (wm_ack) begin
      wm_open_q    <= 1'b0;
      write_open_q <= 1'b0;
    end
  end

  // ENVIRONMENT OF THE PROOF
  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !(penable && pready) |=> psel && penable && $stable(
      {pwrite, paddr, pwdata}
  ))
  else $error("bnq_csr twin: APB transfer changed before pready");

  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && !(penable && pready)) |=> !penable)
  else $error("bnq_csr twin: APB access phase without a setup phase");

  a_wm_ack_open :
  assert property (@(posedge clk) disable iff (!rst_n) wm_ack |-> wm_open_q)
  else $error("bnq_csr twin: bank answer without a request");

  a_land_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) in_land |-> csr_land_ok && csr_dp_rst_n)
  else $error("bnq_csr twin: landing while not allowed or in the datapath reset");

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) out_epoch_done |-> (flight_now || skip_now) && csr_dp_rst_n)
  else $error("bnq_csr twin: epoch done with no change in flight");

  // PROVED PROPERTIES
  a_one_landing :
  assert property (@(posedge clk) disable iff (!rst_n) csr_epoch != epoch_q |-> change_ok_q)
  else $error("bnq_csr twin: landing without a pending commit or with a change in flight");

  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_accept |-> !pending_q && !flight_now)
  else $error("bnq_csr twin: commit accepted while another is pending or in flight");

  a_busy_span :
  assert property (@(posedge clk) disable iff (!rst_n) csr_busy == (pending_q || flight_now))
  else $error("bnq_csr twin: BUSY differs from the pending and in-flight changes");

  a_locked_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_wm_req && csr_wm_write |-> !lock[csr_wm_addr[11]])
  else $error("bnq_csr twin: bank write request to a locked bank");

  a_locked_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_open_q |-> !lock[write_bank_q])
  else $error("bnq_csr twin: bank locked while a write to it is outstanding");

  a_dp_reset :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ctrl_dp_reset_q |-> !csr_dp_rst_n)
  else $error("bnq_csr twin: datapath reset released while CTRL.DP_RESET is set");

endmodule

module bnq_wmem_twin_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        dp_rst_n,
    input logic        mlp_load_req,
    input logic        mlp_load_bank,
    input logic        wmem_load_valid,
    input logic [ 5:0] wmem_load_addr,
    input logic        wmem_load_busy,
    input logic [ 1:0] ram_ce,
    input logic [ 1:0] ram_we,
    input logic [11:0] ram_addr
);

  localparam int Words = 64;
  localparam int StartLimit = 2;

  // RELOAD TRACKING
  logic        open_q;
  logic        bank_q;
  logic [ 6:0] count_q;
  logic [ 1:0] delay_q;
  logic [ 1:0] prev_ce_q;
  logic [ 1:0] prev_we_q;
  logic [11:0] prev_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      bank_q  <= 1'b0;
      count_q <= 7'd0;
      delay_q <= 2'd0;
    end else if (!dp_rst_n) begin
      open_q  <= 1'b0;
      count_q <= 7'd0;
      delay_q <= 2'd0;
    end else if (mlp_load_req) begin
      open_q  <= 1'b1;
      bank_q  <= mlp_load_bank;
      count_q <= 7'd0;
      delay_q <= 2'd0;
    end else if (open_q) begin
      if (wmem_load_valid) begin
        count_q <= count_q + 7'd1;
        if (count_q == 7'(Words - 1)) open_q <= 1'b0;
      end else if (count_q == 7'd0 && delay_q != 2'd3) begin
        delay_q <= delay_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_ce_q   <= 2'd0;
      prev_we_q   <= 2'd0;
      prev_addr_q <= 12'd0;
    end else begin
      prev_ce_q   <= ram_ce;
      prev_we_q   <= ram_we;
      prev_addr_q <= ram_addr;
    end
  end

  wire [5:0] prev_bank_addr = bank_q ? prev_addr_q[11:6] : prev_addr_q[5:0];

  // ENVIRONMENT OF THE PROOF
  a_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_load_req |-> !wmem_load_busy)
  else $error("bnq_wmem twin: reload requested while one is busy");

  // PROVED PROPERTIES
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wmem_load_valid |-> open_q && wmem_load_addr == count_q[5:0])
  else $error("bnq_wmem twin: reload word out of order or outside a reload");

  a_gapless :
  assert property (@(posedge clk) disable iff (!rst_n) open_q && count_q != 7'd0 |-> wmem_load_valid)
  else $error("bnq_wmem twin: gap in a reload");

  a_start :
  assert property (@(posedge clk) disable iff (!rst_n) open_q && count_q == 7'd0 |-> delay_q <= 2'(StartLimit))
  else $error("bnq_wmem twin: first reload word late");

  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) wmem_load_valid && open_q |->
      prev_ce_q[bank_q] && !prev_we_q[bank_q] && prev_bank_addr == wmem_load_addr)
  else $error("bnq_wmem twin: reload read shared with a write or another word");

endmodule

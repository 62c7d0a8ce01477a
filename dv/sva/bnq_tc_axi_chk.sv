module bnq_tc_axi_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rst_keep_n,
    input logic [ 3:0] s_axi_awid,
    input logic [ 7:0] s_axi_awlen,
    input logic        s_axi_awvalid,
    input logic        s_axi_awready,
    input logic        s_axi_wlast,
    input logic        s_axi_wvalid,
    input logic        s_axi_wready,
    input logic [ 3:0] s_axi_bid,
    input logic [ 1:0] s_axi_bresp,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic [ 3:0] s_axi_arid,
    input logic [ 7:0] s_axi_arlen,
    input logic        s_axi_arvalid,
    input logic        s_axi_arready,
    input logic [ 3:0] s_axi_rid,
    input logic [63:0] s_axi_rdata,
    input logic [ 1:0] s_axi_rresp,
    input logic        s_axi_rlast,
    input logic        s_axi_rvalid,
    input logic        s_axi_rready,
    input logic        tc_play_ce,
    input logic        tc_capt_ce,
    input logic        tc_play_busy,
    input logic        tc_capt_busy,
    input logic        tc_play_idle,
    input logic        tc_capt_idle,
    input logic        tc_reg_wr,
    input logic        tc_reg_rd,
    input logic [ 7:0] tc_reg_addr
);

  typedef struct {
    logic [3:0] id;
    int beats;
  } burst_t;

  burst_t aw_queue[$];
  burst_t ar_queue[$];
  int w_beats;
  int r_beats;
  int w_done;  // write bursts whose data is complete and not yet answered
  int w_total;  // beats of the burst now taking data, 0 without one
  logic [3:0] b_id;
  int ar_bursts;
  logic [3:0] r_id;
  int r_total;
  logic play_owned;
  logic capt_owned;

  // BURST BOOKKEEPING
  // The queues stay out of the properties, which see only the plain copies below.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      ar_queue.delete();
      w_beats <= 0;
      r_beats <= 0;
      w_done <= 0;
      w_total <= 0;
      b_id <= 4'd0;
      ar_bursts <= 0;
      r_id <= 4'd0;
      r_total <= 0;
      play_owned <= 1'b0;
      capt_owned <= 1'b0;
    end else begin
      automatic int done = w_done;
      if (s_axi_awvalid && s_axi_awready) aw_queue.push_back('{s_axi_awid, int'(s_axi_awlen) + 1});
      if (s_axi_arvalid && s_axi_arready) ar_queue.push_back('{s_axi_arid, int'(s_axi_arlen) + 1});
      if (s_axi_wvalid && s_axi_wready && aw_queue.size() > done) begin
        if (w_beats + 1 == aw_queue[done].beats) begin
          done++;
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (s_axi_bvalid && s_axi_bready && aw_queue.size() > 0) begin
        void'(aw_queue.pop_front());
        done--;
      end
      if (s_axi_rvalid && s_axi_rready) begin
        if (s_axi_rlast) begin
          if (ar_queue.size() > 0) void'(ar_queue.pop_front());
          r_beats <= 0;
        end else begin
          r_beats <= r_beats + 1;
        end
      end
      w_done <= done;
      w_total <= (aw_queue.size() > done) ? aw_queue[done].beats : 0;
      b_id <= (aw_queue.size() > 0) ? aw_queue[0].id : 4'd0;
      ar_bursts <= ar_queue.size();
      r_id <= (ar_queue.size() > 0) ? ar_queue[0].id : 4'd0;
      r_total <= (ar_queue.size() > 0) ? ar_queue[0].beats : 0;
      play_owned <= tc_play_busy && (play_owned || tc_play_idle);
      capt_owned <= tc_capt_busy && (capt_owned || tc_capt_idle);
    end
  end

  // READY IN RESET
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_keep_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready)
  else $error("bnq_tc_axi: a ready signal is high in reset");

  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_bvalid && !s_axi_rvalid)
  else $error("bnq_tc_axi: bvalid or rvalid is high in reset");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid, tc_play_ce, tc_capt_ce,
       tc_play_idle, tc_capt_idle, tc_reg_wr, tc_reg_rd}
  ))
  else $error("bnq_tc_axi: X on a control output");

  // HANDSHAKE STABILITY
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=>
      s_axi_bvalid && $stable(s_axi_bid) && $stable(s_axi_bresp))
  else $error("bnq_tc_axi: B channel changed while waiting for bready");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(s_axi_rid) && $stable(s_axi_rdata) && $stable(s_axi_rresp) &&
      $stable(s_axi_rlast))
  else $error("bnq_tc_axi: R channel changed while waiting for rready");

  // WRITE RESPONSES
  a_b_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> w_done > 0)
  else $error("bnq_tc_axi: bvalid before the last write beat of the burst");

  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && w_done > 0 |->
      s_axi_bid == b_id)
  else $error("bnq_tc_axi: bid %h out of order", s_axi_bid);

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && s_axi_wready |->
      w_total > 0 && s_axi_wlast == (w_beats + 1 == w_total))
  else $error("bnq_tc_axi: write beat without a burst or with a wrong wlast");

  // READ DATA
  a_r_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> ar_bursts > 0)
  else $error("bnq_tc_axi: read data without an accepted burst");

  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && ar_bursts > 0 |->
      s_axi_rid == r_id)
  else $error("bnq_tc_axi: rid %h out of order", s_axi_rid);

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && ar_bursts > 0 |->
      s_axi_rlast == (r_beats + 1 == r_total))
  else $error("bnq_tc_axi: rlast on beat %0d of a burst of %0d", r_beats + 1, r_total);

  // MEMORIES IN USE BY A RUN
  a_play_owned :
  assert property (@(posedge clk) disable iff (!rst_n) play_owned |-> !tc_play_ce)
  else $error("bnq_tc_axi: playback memory accessed during a run");

  a_capt_owned :
  assert property (@(posedge clk) disable iff (!rst_n) capt_owned |-> !tc_capt_ce)
  else $error("bnq_tc_axi: capture memory accessed during a run");

  // REGISTER PORT
  a_reg_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(tc_reg_wr && tc_reg_rd))
  else $error("bnq_tc_axi: register read and write in one cycle");

  a_reg_mapped :
  assert property (@(posedge clk) disable iff (!rst_n) tc_reg_wr || tc_reg_rd |->
      tc_reg_addr < 8'h24 && tc_reg_addr[2:0] == 3'd0)
  else $error("bnq_tc_axi: register port used at offset %h", tc_reg_addr);

endmodule

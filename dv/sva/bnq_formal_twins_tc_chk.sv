module bnq_tc_axi_twin_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] s_axi_awid,
    input logic [7:0] s_axi_awlen,
    input logic       s_axi_awvalid,
    input logic       s_axi_awready,
    input logic       s_axi_wvalid,
    input logic       s_axi_wready,
    input logic [3:0] s_axi_bid,
    input logic       s_axi_bvalid,
    input logic       s_axi_bready,
    input logic [3:0] s_axi_arid,
    input logic [7:0] s_axi_arlen,
    input logic       s_axi_arvalid,
    input logic       s_axi_arready,
    input logic [3:0] s_axi_rid,
    input logic       s_axi_rlast,
    input logic       s_axi_rvalid,
    input logic       s_axi_rready,
    input logic       tc_play_ce,
    input logic       tc_capt_ce,
    input logic       tc_play_busy,
    input logic       tc_capt_busy,
    input logic       tc_play_idle,
    input logic       tc_capt_idle
);

  localparam int ReadLimit = 6;
  localparam int WriteLimit = 3;
  localparam int Bursts = 8;  // bursts the slave can hold, with room to spare

  wire aw_take = s_axi_awvalid && s_axi_awready;
  wire w_take = s_axi_wvalid && s_axi_wready;
  wire b_take = s_axi_bvalid && s_axi_bready;
  wire ar_take = s_axi_arvalid && s_axi_arready;
  wire r_take = s_axi_rvalid && s_axi_rready;

  // ACCEPTED BURSTS
  // Read and write bursts by their number since the reset, with the beats each still owes.
  logic [3:0] ar_id[Bursts];
  logic [7:0] ar_len[Bursts];
  logic [3:0] aw_id[Bursts];
  logic [7:0] aw_len[Bursts];
  logic [2:0] ar_head_q;
  logic [2:0] ar_tail_q;
  logic [7:0] r_count_q;  // beats given of the oldest read burst
  logic [2:0] aw_head_q;  // oldest burst not yet answered
  logic [2:0] aw_data_q;  // oldest burst still taking data
  logic [2:0] aw_tail_q;
  logic [7:0] w_count_q;  // beats taken of that burst
  logic [9:0] r_owed_q;
  logic [9:0] w_owed_q;
  logic play_owned_q;
  logic capt_owned_q;
  logic [3:0] r_stall_q;
  logic [3:0] w_stall_q;

  wire w_done_now = w_take && aw_data_q != aw_tail_q && w_count_q == aw_len[aw_data_q];
  wire writes_quiet = !s_axi_awvalid && !s_axi_wvalid && aw_head_q == aw_tail_q;
  wire r_waiting = r_owed_q != 10'd0 && s_axi_rready && writes_quiet && !r_take;
  wire w_waiting = w_owed_q != 10'd0 && s_axi_wvalid && s_axi_bready && !w_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_head_q    <= 3'd0;
      ar_tail_q    <= 3'd0;
      r_count_q    <= 8'd0;
      aw_head_q    <= 3'd0;
      aw_data_q    <= 3'd0;
      aw_tail_q    <= 3'd0;
      w_count_q    <= 8'd0;
      r_owed_q     <= 10'd0;
      w_owed_q     <= 10'd0;
      play_owned_q <= 1'b0;
      capt_owned_q <= 1'b0;
      r_stall_q    <= 4'd0;
      w_stall_q    <= 4'd0;
    end else begin
      if (ar_take) begin
        ar_id[ar_tail_q]  <= s_axi_arid;
        ar_len[ar_tail_q] <= s_axi_arlen;
        ar_tail_q         <= ar_tail_q + 3'd1;
      end
      if (r_take) begin
        if (r_count_q == ar_len[ar_head_q]) begin
          r_count_q <= 8'd0;
          ar_head_q <= ar_head_q + 3'd1;
        end else begin
          r_count_q <= r_count_q + 8'd1;
        end
      end
      if (aw_take) begin
        aw_id[aw_tail_q]  <= s_axi_awid;
        aw_len[aw_tail_q] <= s_axi_awlen;
        aw_tail_q         <= aw_tail_q + 3'd1;
      end
      if (w_done_now) begin
        w_count_q <= 8'd0;
        aw_data_q <= aw_data_q + 3'd1;
      end else if (w_take) begin
        w_count_q <= w_count_q + 8'd1;
      end
      if (b_take) aw_head_q <= aw_head_q + 3'd1;
      r_owed_q <= r_owed_q + (ar_take ? 10'(s_axi_arlen) + 10'd1 : 10'd0) - 10'(r_take);
      w_owed_q <= w_owed_q + (aw_take ? 10'(s_axi_awlen) + 10'd1 : 10'd0) - 10'(w_take);
      play_owned_q <= tc_play_busy && (play_owned_q || tc_play_idle);
      capt_owned_q <= tc_capt_busy && (capt_owned_q || tc_capt_idle);
      r_stall_q <= !r_waiting ? 4'd0 : (r_stall_q == 4'hf) ? r_stall_q : r_stall_q + 4'd1;
      w_stall_q <= !w_waiting ? 4'd0 : (w_stall_q == 4'hf) ? w_stall_q : w_stall_q + 4'd1;
    end
  end

  // PROVED PROPERTIES
  a_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> r_owed_q != 10'd0)
  else $error("bnq_tc_axi twin: read beat that no burst is owed");

  a_read_burst :
  assert property (@(posedge clk) disable iff (!rst_n) r_take && r_owed_q != 10'd0 |->
      s_axi_rid == ar_id[ar_head_q] && s_axi_rlast == (r_count_q == ar_len[ar_head_q]))
  else $error("bnq_tc_axi twin: read beat %0d with another ID or a wrong rlast", r_count_q);

  a_write_owed :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> w_owed_q != 10'd0)
  else $error("bnq_tc_axi twin: write beat that no burst is owed");

  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_take |-> aw_head_q != aw_data_q && s_axi_bid == aw_id[aw_head_q])
  else $error("bnq_tc_axi twin: write response before the last data beat or with another ID");

  a_play_owned :
  assert property (@(posedge clk) disable iff (!rst_n) play_owned_q |-> !tc_play_ce)
  else $error("bnq_tc_axi twin: playback memory accessed while a run owns it");

  a_capt_owned :
  assert property (@(posedge clk) disable iff (!rst_n) capt_owned_q |-> !tc_capt_ce)
  else $error("bnq_tc_axi twin: capture memory accessed while a run owns it");

  a_read_progress :
  assert property (@(posedge clk) disable iff (!rst_n) r_stall_q <= 4'(ReadLimit))
  else $error("bnq_tc_axi twin: owed read beat waits too long");

  a_write_progress :
  assert property (@(posedge clk) disable iff (!rst_n) w_stall_q <= 4'(WriteLimit))
  else $error("bnq_tc_axi twin: owed write beat waits too long");

endmodule

module bnq_tc_axi_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       rst_keep_n,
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
    input logic       tc_capt_idle,
    input logic       ar_pend_valid,
    input logic [3:0] ar_pend_id,
    input logic [7:0] ar_pend_len,
    input logic       ar_act_valid,
    input logic [3:0] ar_act_id,
    input logic [7:0] ar_act_left,
    input logic       ar_load,
    input logic       ar_beat_take,
    input logic       ar_beat_last,
    input logic       rd_r1_valid,
    input logic [4:0] rd_r1_beat,  // rlast and ID
    input logic       rd_r2_valid,
    input logic [4:0] rd_r2_beat,
    input logic [2:0] rd_queue_count,
    input logic [2:0] rd_occupied,
    input logic [1:0] rd_queue_wptr,
    input logic [1:0] rd_queue_rptr,
    input logic [4:0] rd_queue_beat[4],
    input logic       aw_pend_valid,
    input logic [3:0] aw_pend_id,
    input logic [7:0] aw_pend_len,
    input logic       aw_act_valid,
    input logic [3:0] aw_act_id,
    input logic [7:0] aw_act_left,
    input logic       aw_load,
    input logic       aw_beat_last,
    input logic       wr_w1_valid,
    input logic       wr_w1_last,
    input logic [3:0] wr_w1_id,
    input logic       wr_b_hold,
    input logic       wr_b_direct,
    input logic       wr_b_wake,
    input logic       wr_b_wait,
    input logic [3:0] wr_b_wait_id,
    input logic [1:0] wr_b_count,
    input logic       wr_b_wptr,
    input logic       wr_b_rptr,
    input logic [3:0] wr_b_id[2]
);

  localparam logic [3:0] ReadLimit = 4'd6;  // cycles an owed read beat waits with rready high and no writes
  localparam logic [3:0] WriteLimit = 4'd3;  // cycles an owed write beat waits with bready high

  // RESET AT THE START
  // The proofs start from the synchronous reset of the logic at the memories and keep both resets
  // released.
  logic live_q = 1'b0;

  always_ff @(posedge clk) live_q <= 1'b1;

  always_comb assume (rst_keep_n == live_q && rst_n == live_q);

  wire aw_take = s_axi_awvalid && s_axi_awready;
  wire w_take = s_axi_wvalid && s_axi_wready;
  wire b_take = s_axi_bvalid && s_axi_bready;
  wire ar_take = s_axi_arvalid && s_axi_arready;
  wire r_take = s_axi_rvalid && s_axi_rready;

  // OWED BEATS AND RESPONSES
  // Beats are counted over every accepted burst, so a beat belongs to the oldest burst that is owed one.
  logic [9:0] r_owed_q;  // read beats accepted and not yet given
  logic [9:0] w_owed_q;  // write beats accepted and not yet taken
  logic [2:0] w_bursts_q;  // write bursts accepted and not yet answered
  logic [2:0] b_ready_q;  // write bursts with all data taken and not yet answered
  logic [7:0] w_count_q;  // beats taken of the oldest burst still taking data
  logic [7:0] w_len_q[2];  // awlen of the bursts still taking data, oldest first
  logic [1:0] w_open_q;  // bursts still taking data

  wire w_done_now = w_take && w_open_q != 2'd0 && w_count_q == w_len_q[0];

  always_ff @(posedge clk or negedge rst_keep_n) begin
    if (!rst_keep_n) begin
      r_owed_q   <= 10'd0;
      w_owed_q   <= 10'd0;
      w_bursts_q <= 3'd0;
      b_ready_q  <= 3'd0;
      w_count_q  <= 8'd0;
      w_open_q   <= 2'd0;
      w_len_q[0] <= 8'd0;
      w_len_q[1] <= 8'd0;
    end else begin
      r_owed_q   <= r_owed_q + (ar_take ? 10'(s_axi_arlen) + 10'd1 : 10'd0) - 10'(r_take);
      w_owed_q   <= w_owed_q + (aw_take ? 10'(s_axi_awlen) + 10'd1 : 10'd0) - 10'(w_take);
      w_bursts_q <= w_bursts_q + 3'(aw_take) - 3'(b_take);
      b_ready_q  <= b_ready_q + 3'(w_done_now) - 3'(b_take);
      if (w_done_now) w_count_q <= 8'd0;
      else if (w_take) w_count_q <= w_count_q + 8'd1;
      w_open_q <= w_open_q + 2'(aw_take) - 2'(w_done_now);
      if (w_done_now) begin
        w_len_q[0] <= (w_open_q == 2'd2) ? w_len_q[1] : s_axi_awlen;
        w_len_q[1] <= s_axi_awlen;
      end else if (aw_take) begin
        if (w_open_q == 2'd0) w_len_q[0] <= s_axi_awlen;
        else w_len_q[1] <= s_axi_awlen;
      end
    end
  end

  // TRACKED READ BURST
  (* anyseq *) logic pick_read;
  logic rt_q;
  logic [3:0] rt_id_q;
  logic [7:0] rt_len_q;
  logic [7:0] rt_count_q;
  logic [9:0] rt_ahead_q;  // beats of earlier bursts still owed
  logic [1:0] rt_stage_q;  // waiting, active, or every beat issued

  wire rt_beat = rt_q && r_take && rt_ahead_q == 10'd0;

  always_ff @(posedge clk or negedge rst_keep_n) begin
    if (!rst_keep_n) begin
      rt_q       <= 1'b0;
      rt_id_q    <= 4'd0;
      rt_len_q   <= 8'd0;
      rt_count_q <= 8'd0;
      rt_ahead_q <= 10'd0;
      rt_stage_q <= 2'd0;
    end else if (!rt_q) begin
      if (ar_take && pick_read) begin
        rt_stage_q <= 2'd1;
        rt_q       <= 1'b1;
        rt_id_q    <= s_axi_arid;
        rt_len_q   <= s_axi_arlen;
        rt_count_q <= 8'd0;
        rt_ahead_q <= r_owed_q - 10'(r_take);
      end
    end else begin
      if (rt_stage_q == 2'd1 && ar_load) rt_stage_q <= 2'd2;
      if (rt_stage_q == 2'd2 && ar_beat_take && ar_beat_last) rt_stage_q <= 2'd3;
      if (r_take) begin
      if (rt_ahead_q != 10'd0) begin
        rt_ahead_q <= rt_ahead_q - 10'd1;
      end else begin
        rt_count_q <= rt_count_q + 8'd1;
        if (rt_count_q == rt_len_q) rt_q <= 1'b0;
      end
      end
    end
  end

  // READ SIDE INVARIANTS
  // Beats in flight, oldest first: the queue from its read place, then the second and the first read
  // stage. The tracked burst's beats follow the beats still owed to earlier bursts.
  wire [3:0] rd_pipe = 4'(rd_r1_valid) + 4'(rd_r2_valid) + 4'(rd_queue_count);
  wire [9:0] ar_pend_owed = ar_pend_valid ? 10'(ar_pend_len) + 10'd1 : 10'd0;
  wire [9:0] ar_act_owed = ar_act_valid ? 10'(ar_act_left) + 10'd1 : 10'd0;
  wire [9:0] rt_in_pipe = (rt_stage_q == 2'd2) ? 10'(rt_len_q) - 10'(ar_act_left) - 10'(rt_count_q) :
      (rt_stage_q == 2'd3) ? 10'(rt_len_q) + 10'd1 - 10'(rt_count_q) : 10'd0;
  logic [4:0] pipe_beat[6];
  logic [5:0] pipe_valid;

  always_comb begin
    for (int k = 0; k < 6; k++) begin
      pipe_beat[k]  = 5'd0;
      pipe_valid[k] = 1'b0;
    end
    for (int j = 0; j < 4; j++) begin
      if (3'(j) < rd_queue_count) begin
        pipe_beat[j]  = rd_queue_beat[2'(rd_queue_rptr+2'(j))];
        pipe_valid[j] = 1'b1;
      end
    end
    if (rd_r2_valid) begin
      pipe_beat[rd_queue_count]  = rd_r2_beat;
      pipe_valid[rd_queue_count] = 1'b1;
    end
    if (rd_r1_valid) begin
      pipe_beat[rd_queue_count+3'(rd_r2_valid)]  = rd_r1_beat;
      pipe_valid[rd_queue_count+3'(rd_r2_valid)] = 1'b1;
    end
  end

  always_comb begin
    if (live_q) begin
`ifdef AXI_READ_BURST
      assert (r_owed_q == ar_pend_owed + ar_act_owed + 10'(rd_pipe));
      assert (4'(rd_occupied) == rd_pipe && rd_occupied <= 3'd4 && rd_queue_count <= 3'd4 && rd_queue_wptr - rd_queue_rptr == rd_queue_count[1:0]);
      if (rt_q) begin
        assert (rt_stage_q != 2'd0 && rt_count_q <= rt_len_q);
        if (rt_stage_q == 2'd1)
          assert (ar_pend_valid && ar_pend_id == rt_id_q && ar_pend_len == rt_len_q && rt_count_q == 8'd0 &&
                  rt_ahead_q == ar_act_owed + 10'(rd_pipe));
        if (rt_stage_q == 2'd2)
          assert (ar_act_valid && ar_act_id == rt_id_q && ar_act_left <= rt_len_q &&
                  10'(rt_len_q) - 10'(ar_act_left) >= 10'(rt_count_q) && 10'(rd_pipe) == rt_ahead_q + rt_in_pipe);
        if (rt_stage_q != 2'd1) assert (rt_ahead_q <= 10'(rd_pipe) && rt_in_pipe <= 10'(rd_pipe) &&
                                        10'(rd_pipe) >= rt_ahead_q + rt_in_pipe);
        for (int k = 0; k < 6; k++) begin
          if (10'(k) >= rt_ahead_q && 10'(k) < rt_ahead_q + rt_in_pipe)
            assert (pipe_valid[k] && pipe_beat[k] == {10'(rt_count_q) + 10'(k) - rt_ahead_q == 10'(rt_len_q), rt_id_q});
        end
      end
`endif
    end
  end

  // TRACKED WRITE BURST
  (* anyseq *) logic pick_write;
  logic wt_q;
  logic [3:0] wt_id_q;
  logic [2:0] wt_ahead_q;  // responses owed to earlier bursts
  logic [9:0] wt_beats_q;  // beats still owed to this burst and the earlier ones
  logic wt_done_q;  // its last beat has been taken
  logic [2:0] wt_stage_q;  // waiting, active, last beat in the beat stage, response held, queued

  wire wt_answer = wt_q && b_take && wt_ahead_q == 3'd0;

  always_ff @(posedge clk or negedge rst_keep_n) begin
    if (!rst_keep_n) begin
      wt_q       <= 1'b0;
      wt_id_q    <= 4'd0;
      wt_ahead_q <= 3'd0;
      wt_beats_q <= 10'd0;
      wt_done_q  <= 1'b0;
      wt_stage_q <= 3'd0;
    end else if (!wt_q) begin
      if (aw_take && pick_write) begin
        wt_stage_q <= 3'd1;
        wt_q       <= 1'b1;
        wt_id_q    <= s_axi_awid;
        wt_ahead_q <= w_bursts_q - 3'(b_take);
        wt_beats_q <= w_owed_q + 10'(s_axi_awlen) + 10'd1 - 10'(w_take);
        wt_done_q  <= 1'b0;
      end
    end else begin
      if (wt_stage_q == 3'd1 && aw_load) wt_stage_q <= 3'd2;
      if (wt_stage_q == 3'd2 && w_take && aw_beat_last) wt_stage_q <= 3'd3;
      if (wt_stage_q == 3'd3 && wr_b_hold) wt_stage_q <= 3'd4;
      if (wt_stage_q == 3'd3 && wr_b_direct) wt_stage_q <= 3'd5;
      if (wt_stage_q == 3'd4 && wr_b_wake) wt_stage_q <= 3'd5;
      if (wt_answer) wt_q <= 1'b0;
      if (b_take && wt_ahead_q != 3'd0) wt_ahead_q <= wt_ahead_q - 3'd1;
      if (w_take && wt_beats_q != 10'd0) begin
        wt_beats_q <= wt_beats_q - 10'd1;
        if (wt_beats_q == 10'd1) wt_done_q <= 1'b1;
      end
    end
  end

  // WRITE SIDE INVARIANTS
  wire [9:0] aw_pend_owed = aw_pend_valid ? 10'(aw_pend_len) + 10'd1 : 10'd0;
  wire [9:0] aw_act_owed = aw_act_valid ? 10'(aw_act_left) + 10'd1 : 10'd0;
  wire w1_answer = wr_w1_valid && wr_w1_last;  // a last beat waits to queue its response
  wire wr_b_entry = wr_b_rptr ^ wt_ahead_q[0];

  always_comb begin
    if (live_q) begin
`ifdef AXI_WRITE_RESPONSE
      assert (w_owed_q == aw_pend_owed + aw_act_owed);
      assert (w_bursts_q == 3'(aw_pend_valid) + 3'(aw_act_valid) + 3'(w1_answer) + 3'(wr_b_wait) +
              3'(wr_b_count));
      assert (b_ready_q == 3'(w1_answer) + 3'(wr_b_wait) + 3'(wr_b_count));
      assert (3'(wr_b_count) + 3'(wr_b_wait) <= 3'd2 && (wr_b_wptr ^ wr_b_rptr) == wr_b_count[0]);
      assert (w_open_q == 2'(aw_pend_valid) + 2'(aw_act_valid));
      if (aw_act_valid) assert (w_len_q[0] >= aw_act_left && w_count_q == w_len_q[0] - aw_act_left);
      if (aw_act_valid && aw_pend_valid) assert (w_len_q[1] == aw_pend_len);
      if (!aw_act_valid) assert (w_count_q == 8'd0 && (!aw_pend_valid || w_len_q[0] == aw_pend_len));
      if (wt_q) begin
        assert (wt_stage_q >= 3'd1 && wt_stage_q <= 3'd5 && wt_done_q == (wt_stage_q >= 3'd3));
        if (wt_stage_q == 3'd1)
          assert (aw_pend_valid && aw_pend_id == wt_id_q && wt_beats_q == w_owed_q &&
                  wt_ahead_q == 3'(aw_act_valid) + 3'(w1_answer) + 3'(wr_b_wait) + 3'(wr_b_count));
        if (wt_stage_q == 3'd2)
          assert (aw_act_valid && aw_act_id == wt_id_q && wt_beats_q == aw_act_owed &&
                  wt_ahead_q == 3'(w1_answer) + 3'(wr_b_wait) + 3'(wr_b_count));
        if (wt_stage_q == 3'd3) assert (w1_answer && wr_w1_id == wt_id_q && wt_beats_q == 10'd0 &&
                                        wt_ahead_q == 3'(wr_b_wait) + 3'(wr_b_count));
        if (wt_stage_q == 3'd4) assert (wr_b_wait && wr_b_wait_id == wt_id_q && wt_beats_q == 10'd0 &&
                                        wt_ahead_q == 3'(wr_b_count));
        if (wt_stage_q == 3'd5) assert (wt_ahead_q < 3'(wr_b_count) && wr_b_id[wr_b_entry] == wt_id_q &&
                                        wt_beats_q == 10'd0);
      end
`endif
    end
  end

  // MEMORIES OWNED BY A RUN
  // A run owns a memory from the cycle after its controller saw it busy and idle together, until it is
  // no longer busy.
  logic play_owned_q;
  logic capt_owned_q;

  always_ff @(posedge clk or negedge rst_keep_n) begin
    if (!rst_keep_n) begin
      play_owned_q <= 1'b0;
      capt_owned_q <= 1'b0;
    end else begin
      play_owned_q <= tc_play_busy && (play_owned_q || tc_play_idle);
      capt_owned_q <= tc_capt_busy && (capt_owned_q || tc_capt_idle);
    end
  end

  // PROGRESS
  logic [3:0] r_stall_q;
  logic [3:0] w_stall_q;

  wire writes_quiet = !s_axi_awvalid && !s_axi_wvalid && w_bursts_q == 3'd0;
  wire r_waiting = r_owed_q != 10'd0 && s_axi_rready && writes_quiet && !r_take;
  wire w_waiting = w_owed_q != 10'd0 && s_axi_wvalid && s_axi_bready && !w_take;

  always_ff @(posedge clk or negedge rst_keep_n) begin
    if (!rst_keep_n) begin
      r_stall_q <= 4'd0;
      w_stall_q <= 4'd0;
    end else begin
      r_stall_q <= !r_waiting ? 4'd0 : (r_stall_q == 4'hf) ? r_stall_q : r_stall_q + 4'd1;
      w_stall_q <= !w_waiting ? 4'd0 : (w_stall_q == 4'hf) ? w_stall_q : w_stall_q + 4'd1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (live_q) begin
`ifdef AXI_READ_BURST
      if (r_take) assert (r_owed_q != 10'd0);
      if (rt_beat) assert (s_axi_rid == rt_id_q && s_axi_rlast == (rt_count_q == rt_len_q));
`endif
`ifdef AXI_WRITE_RESPONSE
      if (b_take) assert (b_ready_q != 3'd0);
      if (w_take) assert (w_owed_q != 10'd0);
      if (wt_answer) assert (wt_done_q && s_axi_bid == wt_id_q);
`endif
`ifdef AXI_OWNED
      if (play_owned_q) assert (!tc_play_ce);
      if (capt_owned_q) assert (!tc_capt_ce);
`endif
`ifdef AXI_READ_PROGRESS
      assert (r_stall_q <= ReadLimit);
`endif
`ifdef AXI_WRITE_PROGRESS
      assert (w_stall_q <= WriteLimit);
`endif
    end
  end

  // REACHABILITY
`ifdef AXI_REACH
  always_comb begin
    if (live_q) begin
      cover (rt_beat && s_axi_rlast && rt_len_q == 8'd3);
      cover (wt_answer && wt_ahead_q == 3'd0 && b_ready_q == 3'd2);
      cover (play_owned_q && s_axi_arvalid && s_axi_arready);
      cover (r_stall_q == 4'd4);
      cover (w_stall_q == WriteLimit);
    end
  end
`endif

endmodule

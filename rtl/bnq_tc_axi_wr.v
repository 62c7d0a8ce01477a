// Write side of the test-chip AXI slave: beat merging, read-modify-write and write responses.
module bnq_tc_axi_wr (
    clk,
    rst_keep_n,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    beat_valid,
    beat_take,
    beat_id,
    beat_word,
    beat_lane,
    beat_bytes,
    beat_resp,
    beat_mem,
    beat_capt,
    beat_reg,
    beat_last,
    beat_open,
    beat_close,
    beat_need,
    wr_ce,
    wr_we,
    wr_capt,
    wr_addr,
    wr_wdata,
    tc_play_rdata,
    tc_capt_rdata,
    wr_reg_wr,
    wr_reg_addr,
    wr_reg_wdata,
    wr_reg_wstrb,
    wr_reg_hold,
    rd_probe,
    rd_probe_capt,
    rd_probe_word,
    rd_probe_hit,
    wr_play_use,
    wr_capt_use
);

  `include "bnq_tc_defs.vh"

  localparam LANE_W = 2;
  localparam LANES = 4;
  localparam BYTES = BNQ_TC_WORD_W / 8;
  localparam REG_ADDR_W = 8;
  localparam B_DEPTH = 2;
  localparam [1:0] B_FULL = 2'd2;

  input wire clk;
  input wire rst_keep_n;

  // WRITE DATA AND RESPONSE CHANNELS
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [BNQ_AXI_DATA_W-1:0] s_axi_wdata;
  input wire [BNQ_AXI_STRB_W-1:0] s_axi_wstrb;
  output wire [BNQ_AXI_ID_W-1:0] s_axi_bid;
  output wire [1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;

  // CURRENT BEAT
  input wire beat_valid;
  output wire beat_take;
  input wire [BNQ_AXI_ID_W-1:0] beat_id;
  input wire [BNQ_TC_WORD_ADDR_W-1:0] beat_word;
  input wire [LANE_W-1:0] beat_lane;
  input wire [BNQ_AXI_STRB_W-1:0] beat_bytes;
  input wire [1:0] beat_resp;
  input wire beat_mem;
  input wire beat_capt;
  input wire beat_reg;
  input wire beat_last;
  input wire beat_open;
  input wire beat_close;
  input wire beat_need;

  // MEMORY REQUEST, always granted
  output wire wr_ce;
  output wire wr_we;
  output wire wr_capt;
  output wire [BNQ_TC_WORD_ADDR_W-1:0] wr_addr;
  output wire [BNQ_TC_WORD_W-1:0] wr_wdata;
  input wire [BNQ_TC_WORD_W-1:0] tc_play_rdata;
  input wire [BNQ_TC_WORD_W-1:0] tc_capt_rdata;

  // REGISTER WRITE
  output wire wr_reg_wr;
  output wire [REG_ADDR_W-1:0] wr_reg_addr;
  output wire [BNQ_AXI_DATA_W-1:0] wr_reg_wdata;
  output wire [BNQ_AXI_STRB_W-1:0] wr_reg_wstrb;
  output wire wr_reg_hold;

  // READ SIDE HAZARD
  input wire rd_probe;
  input wire rd_probe_capt;
  input wire [BNQ_TC_WORD_ADDR_W-1:0] rd_probe_word;
  output wire rd_probe_hit;

  // MEMORY USE
  output wire wr_play_use;
  output wire wr_capt_use;

  // BEAT STAGE
  reg tc_w1_valid_q;
  reg [BNQ_AXI_DATA_W-1:0] tc_w1_data_q;
  reg [BNQ_AXI_STRB_W-1:0] tc_w1_strb_q;
  reg [BNQ_AXI_ID_W-1:0] tc_w1_id_q;
  reg [BNQ_TC_WORD_ADDR_W-1:0] tc_w1_word_q;
  reg [LANE_W-1:0] tc_w1_lane_q;
  reg [1:0] tc_w1_resp_q;
  reg tc_w1_mem_q;
  reg tc_w1_capt_q;
  reg tc_w1_reg_q;
  reg tc_w1_last_q;
  reg tc_w1_open_q;
  reg tc_w1_close_q;
  reg tc_w1_need_q;

  // WORD BUFFER
  reg tc_buf_valid_q;
  reg tc_buf_capt_q;
  reg [BNQ_TC_WORD_ADDR_W-1:0] tc_buf_word_q;
  reg [BNQ_TC_WORD_W-1:0] tc_buf_data_q;
  reg [BYTES-1:0] tc_buf_mask_q;  // bytes that hold the current value
  reg tc_buf_dirty_q;  // merged beats not yet written
  reg tc_buf_closed_q;
  reg tc_buf_need_q;
  reg tc_buf_req_q;  // old word on its way
  reg [1:0] tc_buf_pipe_q;

  // RESPONSES
  reg [1:0] tc_resp_acc_q;
  reg tc_b_wait_q;  // memory burst response held until its last word is written
  reg [BNQ_AXI_ID_W-1:0] tc_b_wait_id_q;
  reg [1:0] tc_b_wait_resp_q;
  reg [BNQ_AXI_ID_W-1:0] tc_b_id_q[0:B_DEPTH-1];
  reg [1:0] tc_b_resp_q[0:B_DEPTH-1];
  reg tc_b_wptr_q;
  reg tc_b_rptr_q;
  reg [1:0] tc_b_count_q;

  // BUFFER STATE
  wire tc_buf_full = &tc_buf_mask_q;
  wire tc_buf_complete = tc_buf_full && !tc_buf_req_q;
  wire tc_buf_hit = tc_buf_valid_q && tc_buf_dirty_q && (tc_buf_capt_q == rd_probe_capt) &&
      (tc_buf_word_q == rd_probe_word);
  // A read waiting on the buffered word has it written early, so a master that holds back write
  // data until its read data has come cannot lock the slave.
  wire tc_flush = rd_probe && tc_buf_hit;
  wire tc_buf_write = tc_buf_valid_q && tc_buf_dirty_q && tc_buf_complete && (tc_buf_closed_q || tc_flush);
  wire tc_buf_release = tc_buf_write && tc_buf_closed_q;
  wire tc_buf_read = tc_buf_valid_q && !tc_buf_req_q && !tc_buf_full &&
      (tc_buf_need_q || tc_buf_closed_q || tc_flush);
  wire tc_arrive = tc_buf_pipe_q[1];

  // BEAT STAGE ADVANCE
  // A held response keeps its place in the B queue, so a later last beat goes no earlier than the
  // cycle in which the held one is queued, and responses leave in burst order.
  wire tc_b_full = (tc_b_count_q + {1'b0, tc_b_wait_q}) == B_FULL;
  wire tc_b_wake = tc_b_wait_q && tc_buf_release;
  wire tc_w1_go = tc_w1_valid_q && !(tc_w1_last_q && (tc_b_full || (tc_b_wait_q && !tc_b_wake))) &&
      !(tc_w1_mem_q && tc_w1_open_q && tc_buf_valid_q && !tc_buf_release);
  wire tc_merge = tc_w1_go && tc_w1_mem_q;
  wire tc_load = tc_merge && tc_w1_open_q;
  wire tc_open_read = tc_load && tc_w1_need_q && !tc_buf_valid_q;

  assign s_axi_wready = rst_keep_n && beat_valid && (!tc_w1_valid_q || tc_w1_go);
  assign beat_take = s_axi_wvalid && s_axi_wready;

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_w1_valid_q <= 1'b0;
    end else if (beat_take) begin
      tc_w1_valid_q <= 1'b1;
    end else if (tc_w1_go) begin
      tc_w1_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      tc_w1_data_q  <= s_axi_wdata;
      tc_w1_strb_q  <= s_axi_wstrb & beat_bytes;
      tc_w1_id_q    <= beat_id;
      tc_w1_word_q  <= beat_word;
      tc_w1_lane_q  <= beat_lane;
      tc_w1_resp_q  <= beat_resp;
      tc_w1_mem_q   <= beat_mem;
      tc_w1_capt_q  <= beat_capt;
      tc_w1_reg_q   <= beat_reg;
      tc_w1_last_q  <= beat_last;
      tc_w1_open_q  <= beat_open;
      tc_w1_close_q <= beat_close;
      tc_w1_need_q  <= beat_need;
    end
  end

  // BYTE MERGE
  reg [BYTES-1:0] tc_hit;
  reg [BNQ_TC_WORD_W-1:0] tc_buf_data_next;
  wire [BNQ_TC_WORD_W-1:0] tc_old_word = tc_buf_capt_q ? tc_capt_rdata : tc_play_rdata;
  integer lane;
  integer byte_index;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (byte_index = 0; byte_index < BNQ_AXI_STRB_W; byte_index = byte_index + 1) begin
        tc_hit[lane*BNQ_AXI_STRB_W+byte_index] = tc_merge && ({30'd0, tc_w1_lane_q} == lane) &&
            tc_w1_strb_q[byte_index];
      end
    end
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin
      if (tc_hit[byte_index]) begin
        tc_buf_data_next[byte_index*8+:8] = tc_w1_data_q[(byte_index%BNQ_AXI_STRB_W)*8+:8];
      end else if (tc_arrive && !tc_buf_mask_q[byte_index]) begin
        tc_buf_data_next[byte_index*8+:8] = tc_old_word[byte_index*8+:8];
      end else begin
        tc_buf_data_next[byte_index*8+:8] = tc_buf_data_q[byte_index*8+:8];
      end
    end
  end

  always @(posedge clk) begin
    tc_buf_data_q <= tc_buf_data_next;
    if (tc_load) begin
      tc_buf_capt_q <= tc_w1_capt_q;
      tc_buf_word_q <= tc_w1_word_q;
    end
  end

  // BUFFER CONTROL
  // A read of the old word blocks the write until it has arrived, so the old word never lands in a
  // later word's buffer.
  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_buf_valid_q  <= 1'b0;
      tc_buf_mask_q   <= {BYTES{1'b0}};
      tc_buf_dirty_q  <= 1'b0;
      tc_buf_closed_q <= 1'b0;
      tc_buf_need_q   <= 1'b0;
      tc_buf_req_q    <= 1'b0;
      tc_buf_pipe_q   <= 2'b00;
    end else begin
      tc_buf_pipe_q <= {tc_buf_pipe_q[0], tc_buf_read || tc_open_read};
      if (tc_buf_read || tc_open_read) begin
        tc_buf_req_q <= 1'b1;
      end else if (tc_arrive) begin
        tc_buf_req_q <= 1'b0;
      end
      if (tc_load) begin
        tc_buf_valid_q  <= 1'b1;
        tc_buf_mask_q   <= tc_hit;
        tc_buf_dirty_q  <= 1'b1;
        tc_buf_closed_q <= tc_w1_close_q;
        tc_buf_need_q   <= tc_w1_need_q;
      end else begin
        if (tc_buf_release) begin
          tc_buf_valid_q <= 1'b0;
        end
        tc_buf_mask_q   <= (tc_arrive ? {BYTES{1'b1}} : tc_buf_mask_q) | tc_hit;
        tc_buf_dirty_q  <= tc_merge || (tc_buf_dirty_q && !tc_buf_write);
        tc_buf_closed_q <= (tc_buf_closed_q || (tc_merge && tc_w1_close_q)) && !tc_buf_release;
      end
    end
  end

  assign wr_ce = tc_buf_write || tc_buf_read || tc_open_read;
  assign wr_we = tc_buf_write;
  assign wr_capt = tc_open_read ? tc_w1_capt_q : tc_buf_capt_q;
  assign wr_addr = tc_open_read ? tc_w1_word_q : tc_buf_word_q;
  assign wr_wdata = tc_buf_data_q;

  // REGISTER WRITE
  assign wr_reg_wr = tc_w1_go && tc_w1_reg_q;
  assign wr_reg_addr = {tc_w1_word_q[2:0], tc_w1_lane_q, 3'b000};
  assign wr_reg_wdata = tc_w1_data_q;
  assign wr_reg_wstrb = tc_w1_strb_q;
  assign wr_reg_hold = tc_w1_valid_q && tc_w1_reg_q;

  // WRITE RESPONSES
  // The response of a memory burst is queued in the cycle in which its last word is on the memory
  // pins, so a response that has been given cannot be lost with its write when rst_n falls.
  wire [1:0] tc_resp_worst = (tc_w1_resp_q > tc_resp_acc_q) ? tc_w1_resp_q : tc_resp_acc_q;
  wire tc_b_hold = tc_w1_go && tc_w1_last_q && tc_w1_mem_q;
  wire tc_b_direct = tc_w1_go && tc_w1_last_q && !tc_w1_mem_q;
  wire tc_b_direct_slot = tc_b_wptr_q ^ tc_b_wake;  // behind a response queued in the same cycle
  wire tc_b_pop = s_axi_bvalid && s_axi_bready;

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_resp_acc_q <= BNQ_AXI_OKAY;
      tc_b_wait_q   <= 1'b0;
      tc_b_wptr_q   <= 1'b0;
      tc_b_rptr_q   <= 1'b0;
      tc_b_count_q  <= 2'd0;
    end else begin
      if (tc_b_hold) begin
        tc_b_wait_q <= 1'b1;
      end else if (tc_b_wake) begin
        tc_b_wait_q <= 1'b0;
      end
      if (tc_w1_go) begin
        tc_resp_acc_q <= tc_w1_last_q ? BNQ_AXI_OKAY : tc_resp_worst;
      end
      tc_b_wptr_q <= tc_b_wptr_q ^ tc_b_wake ^ tc_b_direct;
      if (tc_b_pop) begin
        tc_b_rptr_q <= !tc_b_rptr_q;
      end
      tc_b_count_q <= tc_b_count_q + {1'b0, tc_b_wake} + {1'b0, tc_b_direct} - {1'b0, tc_b_pop};
    end
  end

  always @(posedge clk) begin
    if (tc_b_hold) begin
      tc_b_wait_id_q   <= tc_w1_id_q;
      tc_b_wait_resp_q <= tc_resp_worst;
    end
    if (tc_b_wake) begin
      tc_b_id_q[tc_b_wptr_q]   <= tc_b_wait_id_q;
      tc_b_resp_q[tc_b_wptr_q] <= tc_b_wait_resp_q;
    end
    if (tc_b_direct) begin
      tc_b_id_q[tc_b_direct_slot]   <= tc_w1_id_q;
      tc_b_resp_q[tc_b_direct_slot] <= tc_resp_worst;
    end
  end

  assign s_axi_bvalid = rst_keep_n && (tc_b_count_q != 2'd0);
  assign s_axi_bid = tc_b_id_q[tc_b_rptr_q];
  assign s_axi_bresp = tc_b_resp_q[tc_b_rptr_q];

  // HAZARD AND MEMORY USE
  assign rd_probe_hit = tc_buf_hit || (tc_w1_valid_q && tc_w1_mem_q && (tc_w1_capt_q == rd_probe_capt) &&
      (tc_w1_word_q == rd_probe_word));
  assign wr_play_use = (tc_w1_valid_q && tc_w1_mem_q && !tc_w1_capt_q) || (tc_buf_valid_q && !tc_buf_capt_q);
  assign wr_capt_use = (tc_w1_valid_q && tc_w1_mem_q && tc_w1_capt_q) || (tc_buf_valid_q && tc_buf_capt_q);

endmodule

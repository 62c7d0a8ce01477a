// Read side of the test-chip AXI slave: memory and register reads and the read data queue.
module bnq_tc_axi_rd (
    clk,
    rst_keep_n,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    beat_valid,
    beat_take,
    beat_id,
    beat_word,
    beat_lane,
    beat_resp,
    beat_mem,
    beat_capt,
    beat_reg,
    beat_last,
    wr_play_port,
    wr_capt_port,
    rd_ce,
    rd_capt,
    rd_addr,
    tc_play_rdata,
    tc_capt_rdata,
    wr_reg_hold,
    rd_reg_rd,
    rd_reg_addr,
    tc_reg_rdata,
    rd_probe,
    rd_probe_capt,
    rd_probe_word,
    rd_probe_hit,
    rd_play_use,
    rd_capt_use
);

  `include "bnq_tc_defs.vh"

  localparam LANE_W = 2;
  localparam REG_ADDR_W = 8;
  localparam DEPTH = 4;  // covers the two-cycle read latency at one beat per clock
  localparam PTR_W = 2;
  localparam OCC_W = 3;
  localparam [OCC_W-1:0] OCC_FULL = DEPTH;
  localparam ENTRY_W = BNQ_AXI_DATA_W + BNQ_AXI_ID_W + 3;

  input wire clk;
  input wire rst_keep_n;

  // READ DATA CHANNEL
  output wire [BNQ_AXI_ID_W-1:0] s_axi_rid;
  output wire [BNQ_AXI_DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire s_axi_rvalid;
  input wire s_axi_rready;

  // CURRENT BEAT
  input wire beat_valid;
  output wire beat_take;
  input wire [BNQ_AXI_ID_W-1:0] beat_id;
  input wire [BNQ_TC_WORD_ADDR_W-1:0] beat_word;
  input wire [LANE_W-1:0] beat_lane;
  input wire [1:0] beat_resp;
  input wire beat_mem;
  input wire beat_capt;
  input wire beat_reg;
  input wire beat_last;

  // MEMORY REQUEST, only where the write side leaves the memory free
  input wire wr_play_port;
  input wire wr_capt_port;
  output wire rd_ce;
  output wire rd_capt;
  output wire [BNQ_TC_WORD_ADDR_W-1:0] rd_addr;
  input wire [BNQ_TC_WORD_W-1:0] tc_play_rdata;
  input wire [BNQ_TC_WORD_W-1:0] tc_capt_rdata;

  // REGISTER READ
  input wire wr_reg_hold;  // a register write waits in the write side
  output wire rd_reg_rd;
  output wire [REG_ADDR_W-1:0] rd_reg_addr;
  input wire [BNQ_AXI_DATA_W-1:0] tc_reg_rdata;

  // WRITE SIDE HAZARD
  output wire rd_probe;
  output wire rd_probe_capt;
  output wire [BNQ_TC_WORD_ADDR_W-1:0] rd_probe_word;
  input wire rd_probe_hit;

  // MEMORY USE
  output wire rd_play_use;
  output wire rd_capt_use;

  // READ STAGES
  reg tc_r1_valid_q;
  reg tc_r1_mem_q;
  reg tc_r1_reg_q;
  reg tc_r1_capt_q;
  reg [LANE_W-1:0] tc_r1_lane_q;
  reg [BNQ_AXI_ID_W-1:0] tc_r1_id_q;
  reg [1:0] tc_r1_resp_q;
  reg tc_r1_last_q;

  reg tc_r2_valid_q;
  reg tc_r2_mem_q;
  reg tc_r2_reg_q;
  reg tc_r2_capt_q;
  reg [LANE_W-1:0] tc_r2_lane_q;
  reg [BNQ_AXI_ID_W-1:0] tc_r2_id_q;
  reg [1:0] tc_r2_resp_q;
  reg tc_r2_last_q;
  reg [BNQ_AXI_DATA_W-1:0] tc_r2_reg_data_q;

  // DATA QUEUE
  reg [ENTRY_W-1:0] tc_queue_q[0:DEPTH-1];
  reg [PTR_W-1:0] tc_queue_wptr_q;
  reg [PTR_W-1:0] tc_queue_rptr_q;
  reg [OCC_W-1:0] tc_queue_count_q;
  reg [OCC_W-1:0] tc_occupied_q;  // queued and in flight

  // ISSUE
  wire tc_credit = tc_occupied_q != OCC_FULL;
  wire tc_port_taken = beat_capt ? wr_capt_port : wr_play_port;
  wire tc_ready = beat_mem ? (!tc_port_taken && !rd_probe_hit) : beat_reg ? !wr_reg_hold : 1'b1;
  wire tc_issue = beat_valid && tc_credit && tc_ready;
  wire tc_pop = s_axi_rvalid && s_axi_rready;

  assign beat_take = tc_issue;
  assign rd_probe = beat_valid && beat_mem;
  assign rd_probe_capt = beat_capt;
  assign rd_probe_word = beat_word;
  assign rd_ce = tc_issue && beat_mem;
  assign rd_capt = beat_capt;
  assign rd_addr = beat_word;
  // A register beat is never a memory beat, so its read skips the memory port terms of tc_ready,
  // which the write side's buffer logic drives.
  assign rd_reg_rd = beat_valid && beat_reg && tc_credit && !wr_reg_hold;
  assign rd_reg_addr = {beat_word[2:0], beat_lane, 3'b000};

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_r1_valid_q <= 1'b0;
      tc_r2_valid_q <= 1'b0;
      tc_occupied_q <= {OCC_W{1'b0}};
    end else begin
      tc_r1_valid_q <= tc_issue;
      tc_r2_valid_q <= tc_r1_valid_q;
      tc_occupied_q <= tc_occupied_q + {{(OCC_W - 1) {1'b0}}, tc_issue} - {{(OCC_W - 1) {1'b0}}, tc_pop};
    end
  end

  always @(posedge clk) begin
    if (tc_issue) begin
      tc_r1_mem_q  <= beat_mem;
      tc_r1_reg_q  <= beat_reg;
      tc_r1_capt_q <= beat_capt;
      tc_r1_lane_q <= beat_lane;
      tc_r1_id_q   <= beat_id;
      tc_r1_resp_q <= beat_resp;
      tc_r1_last_q <= beat_last;
    end
    if (tc_r1_valid_q) begin
      tc_r2_mem_q      <= tc_r1_mem_q;
      tc_r2_reg_q      <= tc_r1_reg_q;
      tc_r2_capt_q     <= tc_r1_capt_q;
      tc_r2_lane_q     <= tc_r1_lane_q;
      tc_r2_id_q       <= tc_r1_id_q;
      tc_r2_resp_q     <= tc_r1_resp_q;
      tc_r2_last_q     <= tc_r1_last_q;
      tc_r2_reg_data_q <= tc_reg_rdata;
    end
  end

  // LANE SELECT
  wire [BNQ_TC_WORD_W-1:0] tc_r2_word = tc_r2_capt_q ? tc_capt_rdata : tc_play_rdata;
  wire [BNQ_AXI_DATA_W-1:0] tc_r2_lane = tc_r2_word[tc_r2_lane_q*BNQ_AXI_DATA_W+:BNQ_AXI_DATA_W];
  wire [BNQ_AXI_DATA_W-1:0] tc_r2_data = tc_r2_mem_q ? tc_r2_lane :
      tc_r2_reg_q ? tc_r2_reg_data_q : {BNQ_AXI_DATA_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_queue_wptr_q  <= {PTR_W{1'b0}};
      tc_queue_rptr_q  <= {PTR_W{1'b0}};
      tc_queue_count_q <= {OCC_W{1'b0}};
    end else begin
      if (tc_r2_valid_q) begin
        tc_queue_wptr_q <= tc_queue_wptr_q + 1'b1;
      end
      if (tc_pop) begin
        tc_queue_rptr_q <= tc_queue_rptr_q + 1'b1;
      end
      tc_queue_count_q <= tc_queue_count_q + {{(OCC_W - 1) {1'b0}}, tc_r2_valid_q} -
          {{(OCC_W - 1) {1'b0}}, tc_pop};
    end
  end

  always @(posedge clk) begin
    if (tc_r2_valid_q) begin
      tc_queue_q[tc_queue_wptr_q] <= {tc_r2_last_q, tc_r2_resp_q, tc_r2_id_q, tc_r2_data};
    end
  end

  wire [ENTRY_W-1:0] tc_head = tc_queue_q[tc_queue_rptr_q];

  assign s_axi_rvalid = rst_keep_n && (tc_queue_count_q != {OCC_W{1'b0}});
  assign s_axi_rdata = tc_head[BNQ_AXI_DATA_W-1:0];
  assign s_axi_rid = tc_head[BNQ_AXI_DATA_W+:BNQ_AXI_ID_W];
  assign s_axi_rresp = tc_head[BNQ_AXI_DATA_W+BNQ_AXI_ID_W+:2];
  assign s_axi_rlast = tc_head[ENTRY_W-1];

  // MEMORY USE
  assign rd_play_use = (tc_r1_valid_q && tc_r1_mem_q && !tc_r1_capt_q) ||
      (tc_r2_valid_q && tc_r2_mem_q && !tc_r2_capt_q);
  assign rd_capt_use = (tc_r1_valid_q && tc_r1_mem_q && tc_r1_capt_q) ||
      (tc_r2_valid_q && tc_r2_mem_q && tc_r2_capt_q);

endmodule

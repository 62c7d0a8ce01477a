// Burst queue and beat address generator of one AXI address channel.
module bnq_tc_axi_addr (
    clk,
    rst_keep_n,
    tc_axi_live,
    a_valid,
    a_ready,
    a_id,
    a_addr,
    a_len,
    a_size,
    a_burst,
    tc_play_busy,
    tc_capt_busy,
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
    addr_play_use,
    addr_capt_use
);

  `include "bnq_tc_defs.vh"

  localparam PAGE_W = 12;
  localparam OFFSET_W = 16;
  localparam WRAP_W = 7;  // 16 beats of 8 bytes
  localparam LANE_W = 2;
  localparam WORD_LOW = 5;  // 32-byte words
  localparam BYTE_W = 3;  // byte within a 64-bit lane
  localparam [OFFSET_W-1:0] REG_END = {8'd0, BNQ_TC_REG_END};

  input wire clk;
  input wire rst_keep_n;
  input wire tc_axi_live;

  // ADDRESS CHANNEL
  input wire a_valid;
  output wire a_ready;
  input wire [BNQ_AXI_ID_W-1:0] a_id;
  input wire [BNQ_AXI_ADDR_W-1:0] a_addr;
  input wire [BNQ_AXI_LEN_W-1:0] a_len;
  input wire [2:0] a_size;
  input wire [1:0] a_burst;

  // RUN STATE
  input wire tc_play_busy;
  input wire tc_capt_busy;

  // CURRENT BEAT
  output wire beat_valid;
  input wire beat_take;
  output wire [BNQ_AXI_ID_W-1:0] beat_id;
  output wire [BNQ_TC_WORD_ADDR_W-1:0] beat_word;
  output wire [LANE_W-1:0] beat_lane;
  output wire [BNQ_AXI_STRB_W-1:0] beat_bytes;  // byte lanes the beat owns
  output wire [1:0] beat_resp;
  output wire beat_mem;  // memory beat with OKAY
  output wire beat_capt;  // capture memory, else playback
  output wire beat_reg;  // register beat with OKAY
  output wire beat_last;
  output wire beat_open;  // first beat of a run of beats in one word
  output wire beat_close;  // last beat of that run
  output wire beat_need;  // the run does not cover the word by address

  // MEMORY USE
  output wire addr_play_use;
  output wire addr_capt_use;

  // PENDING BURST
  reg tc_pend_valid_q;
  reg [BNQ_AXI_ID_W-1:0] tc_pend_id_q;
  reg [BNQ_AXI_ADDR_W-1:0] tc_pend_addr_q;
  reg [BNQ_AXI_LEN_W-1:0] tc_pend_len_q;
  reg [2:0] tc_pend_size_q;
  reg [1:0] tc_pend_burst_q;
  reg tc_pend_busy_q;

  // ACTIVE BURST
  reg tc_act_valid_q;
  reg [BNQ_AXI_ID_W-1:0] tc_act_id_q;
  reg [BNQ_AXI_ADDR_W-1:0] tc_act_addr_q;
  reg [BNQ_AXI_LEN_W-1:0] tc_act_left_q;
  reg [1:0] tc_act_size_q;
  reg [1:0] tc_act_burst_q;
  reg [WRAP_W-1:0] tc_act_wrap_q;
  reg tc_act_fault_q;
  reg [1:0] tc_act_fault_resp_q;
  reg tc_act_open_q;

  // ACCEPTANCE
  wire tc_load = tc_pend_valid_q && (!tc_act_valid_q || (beat_take && beat_last));
  wire [3:0] tc_a_region = a_addr[BNQ_AXI_ADDR_W-1:OFFSET_W];
  wire tc_a_busy = ((tc_a_region == BNQ_TC_REGION_PLAY) && tc_play_busy) ||
      ((tc_a_region == BNQ_TC_REGION_CAPT) && tc_capt_busy);

  assign a_ready = rst_keep_n && tc_axi_live && (!tc_pend_valid_q || !tc_act_valid_q);

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_pend_valid_q <= 1'b0;
    end else if (a_valid && a_ready) begin
      tc_pend_valid_q <= 1'b1;
    end else if (tc_load) begin
      tc_pend_valid_q <= 1'b0;
    end
  end

  // The busy level is sampled here because the answer of the whole burst is fixed at acceptance.
  always @(posedge clk) begin
    if (a_valid && a_ready) begin
      tc_pend_id_q <= a_id;
      tc_pend_addr_q <= a_addr;
      tc_pend_len_q <= a_len;
      tc_pend_size_q <= a_size;
      tc_pend_burst_q <= a_burst;
      tc_pend_busy_q <= tc_a_busy;
    end
  end

  // BURST CHECKS
  wire [3:0] tc_pend_region = tc_pend_addr_q[BNQ_AXI_ADDR_W-1:OFFSET_W];
  wire tc_pend_memory = (tc_pend_region == BNQ_TC_REGION_PLAY) || (tc_pend_region == BNQ_TC_REGION_CAPT);
  wire tc_pend_register = (tc_pend_region == BNQ_TC_REGION_REGS) &&
      (tc_pend_addr_q[OFFSET_W-1:0] < REG_END);
  wire [PAGE_W:0] tc_pend_step = {{PAGE_W{1'b0}}, 1'b1} << tc_pend_size_q;
  wire [PAGE_W:0] tc_pend_aligned = {1'b0, tc_pend_addr_q[PAGE_W-1:0]} & ~(tc_pend_step - 1'b1);
  wire [PAGE_W:0] tc_pend_span = {{(PAGE_W + 1 - BNQ_AXI_LEN_W) {1'b0}}, tc_pend_len_q} << tc_pend_size_q[1:0];
  wire [PAGE_W:0] tc_pend_end = tc_pend_aligned + tc_pend_span;
  wire tc_pend_wrap_len = (tc_pend_len_q == 8'd1) || (tc_pend_len_q == 8'd3) ||
      (tc_pend_len_q == 8'd7) || (tc_pend_len_q == 8'd15);
  wire tc_pend_fault = tc_pend_busy_q || tc_pend_size_q[2] || (tc_pend_burst_q == 2'd3) ||
      ((tc_pend_burst_q == BNQ_AXI_WRAP) && !tc_pend_wrap_len) ||
      ((tc_pend_burst_q == BNQ_AXI_INCR) && tc_pend_end[PAGE_W]);
  wire [WRAP_W-1:0] tc_pend_wrap = ({3'd0, tc_pend_len_q[3:0]} << tc_pend_size_q[1:0]) |
      (tc_pend_step[WRAP_W-1:0] - 1'b1);

  // BEAT ADDRESS
  wire [3:0] tc_act_region = tc_act_addr_q[BNQ_AXI_ADDR_W-1:OFFSET_W];
  wire [PAGE_W-1:0] tc_act_page = tc_act_addr_q[PAGE_W-1:0];
  wire [PAGE_W-1:0] tc_act_step = {{(PAGE_W - 1) {1'b0}}, 1'b1} << tc_act_size_q;
  wire [PAGE_W-1:0] tc_act_incr = (tc_act_page & ~(tc_act_step - 1'b1)) + tc_act_step;
  wire [PAGE_W-1:0] tc_act_wrap_mask = {{(PAGE_W - WRAP_W) {1'b0}}, tc_act_wrap_q};
  reg [PAGE_W-1:0] tc_act_next;

  always @(*) begin
    case (tc_act_burst_q)
      BNQ_AXI_FIXED: tc_act_next = tc_act_page;
      BNQ_AXI_WRAP: tc_act_next = (tc_act_page & ~tc_act_wrap_mask) | (tc_act_incr & tc_act_wrap_mask);
      default: tc_act_next = tc_act_incr;
    endcase
  end

  wire tc_act_last = tc_act_left_q == {BNQ_AXI_LEN_W{1'b0}};
  wire tc_act_leave = tc_act_next[PAGE_W-1:WORD_LOW] != tc_act_page[PAGE_W-1:WORD_LOW];
  wire tc_act_cover = (tc_act_size_q == 2'd3) && (tc_act_burst_q != BNQ_AXI_FIXED) &&
      (tc_act_page[WORD_LOW-1:3] == 2'd0) && (tc_act_left_q >= 8'd3);

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_act_valid_q <= 1'b0;
    end else if (tc_load) begin
      tc_act_valid_q <= 1'b1;
    end else if (beat_take && beat_last) begin
      tc_act_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tc_load) begin
      tc_act_id_q <= tc_pend_id_q;
      tc_act_addr_q <= tc_pend_addr_q;
      tc_act_left_q <= tc_pend_len_q;
      tc_act_size_q <= tc_pend_size_q[1:0];
      tc_act_burst_q <= tc_pend_burst_q;
      tc_act_wrap_q <= tc_pend_wrap;
      tc_act_fault_q <= tc_pend_fault;
      tc_act_fault_resp_q <= (tc_pend_memory || tc_pend_register) ? BNQ_AXI_SLVERR : BNQ_AXI_DECERR;
      tc_act_open_q <= 1'b1;
    end else if (beat_take) begin
      tc_act_addr_q <= {tc_act_addr_q[BNQ_AXI_ADDR_W-1:PAGE_W], tc_act_next};
      tc_act_left_q <= tc_act_left_q - 1'b1;
      tc_act_open_q <= tc_act_leave;
    end
  end

  // BEAT DECODE
  wire tc_act_play = tc_act_region == BNQ_TC_REGION_PLAY;
  wire tc_act_capt = tc_act_region == BNQ_TC_REGION_CAPT;
  wire tc_act_register = (tc_act_region == BNQ_TC_REGION_REGS) &&
      (tc_act_addr_q[OFFSET_W-1:0] < REG_END);

  assign beat_valid = tc_act_valid_q;
  assign beat_id = tc_act_id_q;
  assign beat_word = tc_act_addr_q[OFFSET_W-1:WORD_LOW];
  assign beat_lane = tc_act_addr_q[WORD_LOW-1:3];

  // BYTE LANES
  // A narrow beat owns the bytes from its address to the end of its size-aligned container, so
  // strobes outside them are dropped.
  reg [BYTE_W-1:0] tc_act_span;  // container bytes after an aligned first byte

  always @(*) begin
    case (tc_act_size_q)
      2'd0: tc_act_span = 3'd0;
      2'd1: tc_act_span = 3'd1;
      2'd2: tc_act_span = 3'd3;
      default: tc_act_span = 3'd7;
    endcase
  end

  wire [BYTE_W-1:0] tc_act_first_byte = tc_act_addr_q[BYTE_W-1:0];
  wire [BYTE_W-1:0] tc_act_last_byte = tc_act_first_byte | tc_act_span;
  wire [BNQ_AXI_STRB_W-1:0] tc_act_from_first = {BNQ_AXI_STRB_W{1'b1}} << tc_act_first_byte;
  wire [BNQ_AXI_STRB_W-1:0] tc_act_to_last = {BNQ_AXI_STRB_W{1'b1}} >> ~tc_act_last_byte;  // 7 - last

  assign beat_bytes = tc_act_from_first & tc_act_to_last;

  assign beat_mem = !tc_act_fault_q && (tc_act_play || tc_act_capt);
  assign beat_capt = tc_act_capt;
  assign beat_reg = !tc_act_fault_q && tc_act_register;
  assign beat_resp = tc_act_fault_q ? tc_act_fault_resp_q :
      (beat_mem || beat_reg) ? BNQ_AXI_OKAY : BNQ_AXI_DECERR;
  assign beat_last = tc_act_last;
  assign beat_open = tc_act_open_q;
  assign beat_close = tc_act_last || tc_act_leave;
  assign beat_need = !tc_act_cover;

  // A burst counts as a user of its memory from acceptance unless it was refused for a run.
  assign addr_play_use = (tc_pend_valid_q && (tc_pend_region == BNQ_TC_REGION_PLAY) && !tc_pend_busy_q) ||
      (tc_act_valid_q && tc_act_play && !tc_act_fault_q);
  assign addr_capt_use = (tc_pend_valid_q && (tc_pend_region == BNQ_TC_REGION_CAPT) && !tc_pend_busy_q) ||
      (tc_act_valid_q && tc_act_capt && !tc_act_fault_q);

endmodule

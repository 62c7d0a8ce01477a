// Test-chip capture memory, capture writer and reference reader for the comparator.
module bnq_tc_cap (
    clk,
    rst_n,
    rst_keep_n,
    tc_capt_ce,
    tc_capt_we,
    tc_capt_addr,
    tc_capt_wdata,
    tc_capt_rdata,
    tc_run_start,
    tc_run_abort,
    tc_len,
    tc_capture,
    tc_compare,
    tc_skip,
    tc_slice_shift,
    tc_slice_fmt,
    tc_play_first,
    tc_play_last,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    tc_cap_done,
    tc_cap_full,
    tc_err_x,
    tc_err_y,
    tc_count,
    tc_capt,
    tc_rot_x,
    tc_rot_y,
    tc_swap
);

  `include "bnq_defs.vh"
  `include "bnq_tc_defs.vh"

  localparam LEN_W = 12;
  localparam SKIP_W = 16;
  localparam SHIFT_W = 4;
  localparam ROT_W = 2;
  localparam BANKS = 8;
  localparam BANK_DEPTH = 256;
  localparam BANK_ADDR_W = 8;
  localparam BANK_SEL_W = BNQ_TC_WORD_ADDR_W - BANK_ADDR_W;
  localparam STORED_W = BNQ_TC_WORD_ADDR_W + 1;  // 0 to 2,048
  localparam CAPT_W = BNQ_TC_CAPT_TLAST + 1;
  localparam WAIT_W = 8;
  localparam [WAIT_W-1:0] WAIT_START = BNQ_LATENCY - 1;
  localparam INDEX_W = 3;
  localparam REF_SYMBOLS = 8;  // bytes of the reference word
  localparam REF_W = REF_SYMBOLS * 2 * INDEX_W;
  localparam FIFO_DEPTH = 4;  // covers the read latency at one beat a clock
  localparam FIFO_PTR_W = 2;
  localparam FIFO_CNT_W = 3;
  localparam DONE_DELAY = 7;  // beat taken to counters final, less the register in the control unit
  localparam USER_SLIP = 2;

  input wire clk;
  input wire rst_n;
  input wire rst_keep_n;

  // MEMORY PORT
  input wire tc_capt_ce;
  input wire tc_capt_we;
  input wire [BNQ_TC_WORD_ADDR_W-1:0] tc_capt_addr;
  input wire [BNQ_TC_WORD_W-1:0] tc_capt_wdata;
  output reg [BNQ_TC_WORD_W-1:0] tc_capt_rdata;

  // RUN CONTROL
  input wire tc_run_start;
  input wire tc_run_abort;
  input wire [LEN_W-1:0] tc_len;
  input wire tc_capture;
  input wire tc_compare;
  input wire [SKIP_W-1:0] tc_skip;
  input wire [SHIFT_W-1:0] tc_slice_shift;
  input wire [BNQ_FMT_W-1:0] tc_slice_fmt;
  input wire tc_play_first;
  input wire tc_play_last;

  // ENGINE OUTPUT
  input wire m_axis_tvalid;
  input wire [BNQ_M_TDATA_W-1:0] m_axis_tdata;
  input wire [BNQ_M_TUSER_W-1:0] m_axis_tuser;
  input wire m_axis_tlast;

  // RESULTS
  output wire tc_cap_done;
  output reg tc_cap_full;
  output wire [BNQ_TC_CNT_W-1:0] tc_err_x;
  output wire [BNQ_TC_CNT_W-1:0] tc_err_y;
  output wire [BNQ_TC_CNT_W-1:0] tc_count;
  output wire [BNQ_TC_CNT_W-1:0] tc_capt;
  output wire [ROT_W-1:0] tc_rot_x;
  output wire [ROT_W-1:0] tc_rot_y;
  output wire tc_swap;

  genvar bank;
  genvar symbol;
  integer index;

  // RUN TRACKING
  reg tc_active_q;
  reg tc_own_q;
  reg tc_first_wait_q;
  reg tc_last_wait_q;
  reg [WAIT_W-1:0] tc_first_count_q;
  reg [WAIT_W-1:0] tc_last_count_q;
  reg tc_armed_q;
  reg tc_last_due_q;
  reg [DONE_DELAY-1:0] tc_done_q;
  reg tc_done_late_q;  // the last cycle in which an abort can follow the end

  wire tc_start = tc_run_start && !tc_run_abort;
  wire tc_taken = tc_armed_q && m_axis_tvalid && !tc_run_abort;
  // The run ends in the cycle its last output beat is due, so a beat lost in the engine cannot
  // hold it.
  wire tc_end = tc_last_due_q && !tc_run_abort;
  // An abort before the run reaches the memories still clears the results, as the start did. An
  // abort that follows the end of the run keeps them, because its beats were all taken.
  wire tc_ended = (|tc_done_q) || tc_done_late_q;
  wire tc_clear = tc_run_start || (tc_run_abort && !tc_active_q && !tc_ended);

  // Everything up to the memory pins is reset synchronously from rst_keep_n, so an rst_n fall
  // changes no pin between clock edges. Only the comparator stays on rst_n.
  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_active_q      <= 1'b0;
      tc_own_q         <= 1'b0;
      tc_first_wait_q  <= 1'b0;
      tc_last_wait_q   <= 1'b0;
      tc_first_count_q <= {WAIT_W{1'b0}};
      tc_last_count_q  <= {WAIT_W{1'b0}};
      tc_armed_q       <= 1'b0;
      tc_last_due_q    <= 1'b0;
      tc_done_q        <= {DONE_DELAY{1'b0}};
      tc_done_late_q   <= 1'b0;
    end else begin
      tc_done_q      <= {tc_done_q[DONE_DELAY-2:0], tc_end};
      tc_done_late_q <= tc_cap_done;
      if (tc_run_abort || tc_end) begin
        tc_active_q     <= 1'b0;
        tc_first_wait_q <= 1'b0;
        tc_last_wait_q  <= 1'b0;
        tc_armed_q      <= 1'b0;
        tc_last_due_q   <= 1'b0;
      end else if (tc_start) begin
        tc_active_q <= 1'b1;
      end else begin
        // OUTPUT OF THE FIRST AND LAST PLAYED BEATS
        if (tc_active_q && tc_play_first) begin
          tc_first_wait_q  <= 1'b1;
          tc_first_count_q <= WAIT_START;
        end else if (tc_first_wait_q) begin
          tc_first_count_q <= tc_first_count_q - 1'b1;
          if (tc_first_count_q == {{(WAIT_W - 1) {1'b0}}, 1'b1}) begin
            tc_first_wait_q <= 1'b0;
            tc_armed_q      <= 1'b1;
          end
        end
        if (tc_active_q && tc_play_last) begin
          tc_last_wait_q  <= 1'b1;
          tc_last_count_q <= WAIT_START;
        end else if (tc_last_wait_q) begin
          tc_last_count_q <= tc_last_count_q - 1'b1;
          if (tc_last_count_q == {{(WAIT_W - 1) {1'b0}}, 1'b1}) begin
            tc_last_wait_q <= 1'b0;
          end
        end
        tc_last_due_q <= tc_last_wait_q &&
            (tc_last_count_q == {{(WAIT_W - 1) {1'b0}}, 1'b1});
      end
      // The memories stay with the run until its last beat is stored.
      if (tc_start) begin
        tc_own_q <= tc_capture || tc_compare;
      end else if (tc_run_abort || tc_cap_done) begin
        tc_own_q <= 1'b0;
      end
    end
  end

  assign tc_cap_done = tc_done_q[DONE_DELAY-1];

  // BEAT WITHIN THE PASS
  reg [BNQ_TC_WORD_ADDR_W-1:0] tc_beat_q;

  wire [LEN_W-1:0] tc_len_last = tc_len - 1'b1;
  wire tc_pass_first = tc_beat_q == {BNQ_TC_WORD_ADDR_W{1'b0}};
  wire tc_pass_last = {1'b0, tc_beat_q} == tc_len_last;

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_beat_q <= {BNQ_TC_WORD_ADDR_W{1'b0}};
    end else if (tc_run_start) begin
      tc_beat_q <= {BNQ_TC_WORD_ADDR_W{1'b0}};
    end else if (tc_taken) begin
      tc_beat_q <= tc_pass_last ? {BNQ_TC_WORD_ADDR_W{1'b0}} : tc_beat_q + 1'b1;
    end
  end

  // CAPTURE WRITER
  // A store passes two stages before the pins. The engine's output falls between clock edges at
  // an rst_n fall, so a store caught then reaches the pins only after rst_keep_n has fallen.
  reg [STORED_W-1:0] tc_stored_q;
  reg tc_write_s1;
  reg tc_write_s2;
  reg [BNQ_TC_WORD_ADDR_W-1:0] tc_write_addr_s1;
  reg [BNQ_TC_WORD_ADDR_W-1:0] tc_write_addr_s2;
  reg [CAPT_W-1:0] tc_write_data_s1;
  reg [CAPT_W-1:0] tc_write_data_s2;

  wire tc_store = tc_taken && tc_capture && !tc_stored_q[STORED_W-1];

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_stored_q <= {STORED_W{1'b0}};
      tc_cap_full <= 1'b0;
      tc_write_s1 <= 1'b0;
      tc_write_s2 <= 1'b0;
    end else begin
      tc_write_s1 <= tc_store;
      tc_write_s2 <= tc_write_s1;
      if (tc_clear) begin
        tc_stored_q <= {STORED_W{1'b0}};
        tc_cap_full <= 1'b0;
      end else if (tc_store) begin
        tc_stored_q <= tc_stored_q + 1'b1;
      end else if (tc_taken && tc_capture) begin
        tc_cap_full <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tc_store) begin
      tc_write_addr_s1 <= tc_stored_q[BNQ_TC_WORD_ADDR_W-1:0];
      tc_write_data_s1 <= {m_axis_tlast, m_axis_tuser, m_axis_tdata};
    end
    if (tc_write_s1) begin
      tc_write_addr_s2 <= tc_write_addr_s1;
      tc_write_data_s2 <= tc_write_data_s1;
    end
  end

  assign tc_capt = {{(BNQ_TC_CNT_W - STORED_W) {1'b0}}, tc_stored_q};

  // REFERENCE READER
  // Reads run ahead of the output beats through a short queue, so the one-port memory keeps up
  // with one beat a clock across the pass wrap.
  reg [BNQ_TC_WORD_ADDR_W-1:0] tc_ref_addr_q;
  reg [FIFO_CNT_W-1:0] tc_ref_held_q;  // queued or in flight
  reg tc_ref_read_s1;
  reg tc_ref_read_s2;
  reg [REF_W-1:0] tc_ref_fifo_q[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] tc_ref_write_ptr_q;
  reg [FIFO_PTR_W-1:0] tc_ref_read_ptr_q;

  localparam [FIFO_CNT_W-1:0] FIFO_FULL = FIFO_DEPTH;

  wire tc_ref_pop = tc_taken && tc_compare;
  wire tc_ref_issue = tc_active_q && tc_own_q && tc_compare && !tc_run_abort &&
      (tc_ref_held_q != FIFO_FULL);
  wire tc_ref_wrap = {1'b0, tc_ref_addr_q} == tc_len_last;

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_ref_addr_q      <= {BNQ_TC_WORD_ADDR_W{1'b0}};
      tc_ref_held_q      <= {FIFO_CNT_W{1'b0}};
      tc_ref_read_s1     <= 1'b0;
      tc_ref_read_s2     <= 1'b0;
      tc_ref_write_ptr_q <= {FIFO_PTR_W{1'b0}};
      tc_ref_read_ptr_q  <= {FIFO_PTR_W{1'b0}};
    end else if (tc_run_start) begin
      tc_ref_addr_q      <= {BNQ_TC_WORD_ADDR_W{1'b0}};
      tc_ref_held_q      <= {FIFO_CNT_W{1'b0}};
      tc_ref_read_s1     <= 1'b0;
      tc_ref_read_s2     <= 1'b0;
      tc_ref_write_ptr_q <= {FIFO_PTR_W{1'b0}};
      tc_ref_read_ptr_q  <= {FIFO_PTR_W{1'b0}};
    end else begin
      tc_ref_read_s1 <= tc_ref_issue;
      tc_ref_read_s2 <= tc_ref_read_s1;
      tc_ref_held_q  <= tc_ref_held_q + {{(FIFO_CNT_W - 1) {1'b0}}, tc_ref_issue} -
          {{(FIFO_CNT_W - 1) {1'b0}}, tc_ref_pop};
      if (tc_ref_issue) begin
        tc_ref_addr_q <= tc_ref_wrap ? {BNQ_TC_WORD_ADDR_W{1'b0}} : tc_ref_addr_q + 1'b1;
      end
      if (tc_ref_read_s2) begin
        tc_ref_write_ptr_q <= tc_ref_write_ptr_q + 1'b1;
      end
      if (tc_ref_pop) begin
        tc_ref_read_ptr_q <= tc_ref_read_ptr_q + 1'b1;
      end
    end
  end

  // Only the two level indices of each reference byte are queued.
  wire [REF_W-1:0] tc_ref_levels;

  generate
    for (symbol = 0; symbol < REF_SYMBOLS; symbol = symbol + 1) begin : g_ref_symbol
      assign tc_ref_levels[symbol*2*INDEX_W+:2*INDEX_W] = tc_capt_rdata[symbol*8+:2*INDEX_W];
    end
  endgenerate

  always @(posedge clk) begin
    for (index = 0; index < FIFO_DEPTH; index = index + 1) begin
      if (tc_ref_read_s2 && (tc_ref_write_ptr_q == index[FIFO_PTR_W-1:0])) begin
        tc_ref_fifo_q[index] <= tc_ref_levels;
      end
    end
  end

  // MEMORY ACCESS
  // The last stores of an aborted run reach the pins after tc_own_q has fallen. The run keeps the
  // memory busy for its whole tail, so the port has no access in those cycles. ce and we are
  // gated with rst_keep_n, as an access that reaches the pins after it has fallen may carry state
  // caught from logic that rst_n cleared between edges.
  wire tc_ram_own = tc_own_q || tc_write_s2;
  wire tc_ram_ce = (tc_ram_own ? (tc_write_s2 || tc_ref_issue) : tc_capt_ce) && rst_keep_n;
  wire tc_ram_we = (tc_ram_own ? tc_write_s2 : tc_capt_we) && rst_keep_n;
  wire [BNQ_TC_WORD_ADDR_W-1:0] tc_ram_addr = !tc_ram_own ? tc_capt_addr :
      tc_write_s2 ? tc_write_addr_s2 : tc_ref_addr_q;
  wire [BNQ_TC_WORD_W-1:0] tc_ram_wdata = tc_ram_own ?
      {{(BNQ_TC_WORD_W - CAPT_W) {1'b0}}, tc_write_data_s2} : tc_capt_wdata;
  wire [BANK_SEL_W-1:0] tc_ram_bank = tc_ram_addr[BNQ_TC_WORD_ADDR_W-1:BANK_ADDR_W];
  wire [BNQ_TC_WORD_W-1:0] tc_bank_rdata[0:BANKS-1];

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_SEL_W-1:0] BANK_INDEX = bank;

      bnq_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(BNQ_TC_WORD_W)
      ) u_ram (
          .clk  (clk),
          .ce   (tc_ram_ce && (tc_ram_bank == BANK_INDEX)),
          .we   (tc_ram_we),
          .addr (tc_ram_addr[BANK_ADDR_W-1:0]),
          .wdata(tc_ram_wdata),
          .rdata(tc_bank_rdata[bank])
      );
    end
  endgenerate

  // READ REGISTER
  reg tc_read_s1;
  reg [BANK_SEL_W-1:0] tc_bank_s1;

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_read_s1 <= 1'b0;
      tc_bank_s1 <= {BANK_SEL_W{1'b0}};
    end else begin
      tc_read_s1 <= tc_ram_ce && !tc_ram_we;
      if (tc_ram_ce) begin
        tc_bank_s1 <= tc_ram_bank;
      end
    end
  end

  always @(posedge clk) begin
    if (tc_read_s1) begin
      tc_capt_rdata <= tc_bank_rdata[tc_bank_s1];
    end
  end

  // COMPARATOR
  bnq_tc_cmp u_cmp (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmp_clear     (tc_clear),
      .cmp_beat      (tc_ref_pop),
      .cmp_data      (m_axis_tdata),
      .cmp_slip      (m_axis_tuser[USER_SLIP]),
      .cmp_pass_first(tc_pass_first),
      .cmp_ref       (tc_ref_fifo_q[tc_ref_read_ptr_q]),
      .cmp_window    (tc_skip[SKIP_W-1:2]),
      .tc_slice_shift(tc_slice_shift),
      .tc_slice_fmt  (tc_slice_fmt),
      .tc_err_x      (tc_err_x),
      .tc_err_y      (tc_err_y),
      .tc_count      (tc_count),
      .tc_rot_x      (tc_rot_x),
      .tc_rot_y      (tc_rot_y),
      .tc_swap       (tc_swap)
  );

endmodule

// Test-chip registers and run control.
module bnq_tc_ctrl (
    clk,
    rst_n,
    rst_keep_n,
    tc_reg_wr,
    tc_reg_rd,
    tc_reg_addr,
    tc_reg_wdata,
    tc_reg_wstrb,
    tc_reg_rdata,
    tc_engine_tready,
    tc_mode_rate,
    tc_play_idle,
    tc_capt_idle,
    tc_play_busy,
    tc_capt_busy,
    tc_run_start,
    tc_run_abort,
    tc_len,
    tc_loops,
    tc_rate,
    tc_capture,
    tc_compare,
    tc_skip,
    tc_slice_shift,
    tc_slice_fmt,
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

  localparam REG_ADDR_W = 8;
  localparam LEN_W = 12;
  localparam LOOPS_W = 8;
  localparam SKIP_W = 16;
  localparam SHIFT_W = 4;
  localparam ROT_W = 2;
  localparam REG_W = 32;
  localparam DRAIN_W = 4;

  localparam [LEN_W-1:0] LEN_MIN = BNQ_TC_LEN_MIN;
  localparam [LEN_W-1:0] LEN_MAX = BNQ_TC_WORDS;
  localparam [SHIFT_W-1:0] SHIFT_MIN = 4'd1;
  localparam [SHIFT_W-1:0] SHIFT_MAX = 4'd8;
  localparam [BNQ_FMT_W-1:0] FMT_NONE = 2'd3;
  // Beats taken up to the cycle of the cause need this many cycles to be stored and counted.
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = 4'd8;

  // RUN STATES
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_WAIT = 2'd1;  // accepted, memories still finishing bursts
  localparam [1:0] STATE_RUN = 2'd2;
  localparam [1:0] STATE_DRAIN = 2'd3;  // aborted, beats taken still counting

  input wire clk;
  input wire rst_n;
  input wire rst_keep_n;

  // REGISTER PORT
  input wire tc_reg_wr;
  input wire tc_reg_rd;
  input wire [REG_ADDR_W-1:0] tc_reg_addr;
  input wire [BNQ_AXI_DATA_W-1:0] tc_reg_wdata;
  input wire [BNQ_AXI_STRB_W-1:0] tc_reg_wstrb;
  output reg [BNQ_AXI_DATA_W-1:0] tc_reg_rdata;

  // ENGINE AND MEMORIES
  input wire tc_engine_tready;
  input wire [BNQ_RATE_W-1:0] tc_mode_rate;  // MODE.RATE of the engine's epoch in force
  input wire tc_play_idle;
  input wire tc_capt_idle;
  output wire tc_play_busy;
  output wire tc_capt_busy;

  // RUN CONTROL
  output reg tc_run_start;
  output reg tc_run_abort;  // the cycle after the cause
  output reg [LEN_W-1:0] tc_len;
  output reg [LOOPS_W-1:0] tc_loops;
  output reg [BNQ_RATE_W-1:0] tc_rate;  // the run's rate, tc_mode_rate at the accepted start
  output reg tc_capture;
  output reg tc_compare;
  output reg [SKIP_W-1:0] tc_skip;
  output reg [SHIFT_W-1:0] tc_slice_shift;
  output reg [BNQ_FMT_W-1:0] tc_slice_fmt;

  // CAPTURE AND COMPARE RESULTS
  input wire tc_cap_done;
  input wire tc_cap_full;
  input wire [BNQ_TC_CNT_W-1:0] tc_err_x;
  input wire [BNQ_TC_CNT_W-1:0] tc_err_y;
  input wire [BNQ_TC_CNT_W-1:0] tc_count;
  input wire [BNQ_TC_CNT_W-1:0] tc_capt;
  input wire [ROT_W-1:0] tc_rot_x;
  input wire [ROT_W-1:0] tc_rot_y;
  input wire tc_swap;

  reg [1:0] tc_state_q;
  reg [DRAIN_W-1:0] tc_drain_q;
  reg tc_done_q;
  reg tc_aborted_q;
  reg tc_refused_q;
  reg tc_rate_abort_q;  // the abort draining now was a rate change
  reg tc_rate_change_q;

  wire tc_running = tc_state_q != STATE_IDLE;

  // WRITE DECODE
  wire [4:0] tc_word = tc_reg_addr[7:3];
  wire tc_write_word0 = tc_reg_wr && (tc_word == BNQ_TC_REG_CTRL[7:3]);
  wire tc_write_word1 = tc_reg_wr && (tc_word == BNQ_TC_REG_SKIP[7:3]);
  wire tc_write_word4 = tc_reg_wr && (tc_word == BNQ_TC_REG_SLICE[7:3]);

  wire [REG_W-1:0] tc_ctrl_now = {
    {(REG_W - BNQ_TC_CTRL_LOOPS - LOOPS_W) {1'b0}},
    tc_loops,
    {(BNQ_TC_CTRL_LOOPS - BNQ_TC_CTRL_COMPARE - 1) {1'b0}},
    tc_compare,
    tc_capture,
    1'b0
  };
  wire [REG_W-1:0] tc_len_now = {{(REG_W - LEN_W) {1'b0}}, tc_len};
  wire [REG_W-1:0] tc_skip_view = {{(REG_W - SKIP_W) {1'b0}}, tc_skip};

  // BYTE MERGE
  wire tc_ctrl_written = tc_write_word0 && tc_reg_wstrb[0];
  wire tc_run_bit = tc_reg_wdata[BNQ_TC_CTRL_RUN];
  wire tc_skip_written = tc_write_word1 && (|tc_reg_wstrb[1:0]);
  wire tc_slice_written = tc_write_word4 && tc_reg_wstrb[0];

  wire [LOOPS_W-1:0] tc_loops_new = (tc_write_word0 && tc_reg_wstrb[1]) ?
      tc_reg_wdata[BNQ_TC_CTRL_LOOPS+:LOOPS_W] : tc_loops;
  wire [LEN_W-1:0] tc_len_new = {
    (tc_write_word0 && tc_reg_wstrb[5]) ? tc_reg_wdata[43:40] : tc_len[11:8],
    (tc_write_word0 && tc_reg_wstrb[4]) ? tc_reg_wdata[39:32] : tc_len[7:0]
  };
  wire [SKIP_W-1:0] tc_skip_new = {
    tc_reg_wstrb[1] ? tc_reg_wdata[15:8] : tc_skip[15:8],
    tc_reg_wstrb[0] ? tc_reg_wdata[7:0] : tc_skip[7:0]
  };

  // START CHECKS
  wire tc_check_capture = tc_reg_wdata[BNQ_TC_CTRL_CAPTURE];
  wire tc_check_compare = tc_reg_wdata[BNQ_TC_CTRL_COMPARE];
  wire tc_slice_bad = (tc_slice_shift < SHIFT_MIN) || (tc_slice_shift > SHIFT_MAX) ||
      (tc_slice_fmt == FMT_NONE);

  wire tc_start_bad = (tc_len_new < LEN_MIN) || (tc_len_new > LEN_MAX) ||
      (tc_loops_new == {LOOPS_W{1'b0}}) || (tc_check_capture && tc_check_compare) ||
      (tc_check_compare && tc_slice_bad) || !tc_engine_tready;

  wire tc_start_write = tc_ctrl_written && tc_run_bit && !tc_running;
  wire tc_start = tc_start_write && !tc_start_bad;
  wire tc_refuse = tc_start_write && tc_start_bad;

  // ABORT
  // The run machine decides on the cause in its own cycle, and playback and capture act on the
  // registered abort one cycle later, which keeps the engine's tready and mode_rate out of its
  // tvalid within a cycle. A commit that changes the rate shows here in the cycle after the beat
  // that lands it.
  wire tc_abort_write = tc_ctrl_written && !tc_run_bit;
  wire tc_live = (tc_state_q == STATE_WAIT) || (tc_state_q == STATE_RUN);
  wire tc_rate_moved = tc_mode_rate != tc_rate;
  wire tc_abort_cause = tc_live && (tc_abort_write || !tc_engine_tready || tc_rate_moved);

  // SETTINGS REGISTERS
  // The settings and the run state reach the memory pins through playback and capture, so they
  // are reset synchronously from rst_keep_n. The read view below stays on rst_n.
  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_len         <= {LEN_W{1'b0}};
      tc_loops       <= {LOOPS_W{1'b0}};
      tc_rate        <= BNQ_RATE_4;
      tc_capture     <= 1'b0;
      tc_compare     <= 1'b0;
      tc_skip        <= {SKIP_W{1'b0}};
      tc_slice_shift <= {SHIFT_W{1'b0}};
      tc_slice_fmt   <= BNQ_FMT_QPSK;
    end else if (!tc_running) begin
      if (tc_start) begin
        tc_rate <= tc_mode_rate;
      end
      if (tc_ctrl_written) begin
        tc_capture <= tc_check_capture;
        tc_compare <= tc_check_compare;
      end
      tc_loops <= tc_loops_new;
      tc_len   <= tc_len_new;
      if (tc_skip_written) begin
        tc_skip <= tc_skip_new;
      end
      if (tc_slice_written) begin
        tc_slice_shift <= tc_reg_wdata[BNQ_TC_SLICE_SHIFT+:SHIFT_W];
        tc_slice_fmt   <= tc_reg_wdata[BNQ_TC_SLICE_FMT+:BNQ_FMT_W];
      end
    end
  end

  // RUN STATE
  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_state_q       <= STATE_IDLE;
      tc_drain_q       <= {DRAIN_W{1'b0}};
      tc_run_start     <= 1'b0;
      tc_run_abort     <= 1'b0;
      tc_done_q        <= 1'b0;
      tc_aborted_q     <= 1'b0;
      tc_refused_q     <= 1'b0;
      tc_rate_abort_q  <= 1'b0;
      tc_rate_change_q <= 1'b0;
    end else begin
      tc_run_start <= 1'b0;
      tc_run_abort <= tc_abort_cause;
      if (tc_refuse) begin
        tc_refused_q <= 1'b1;
      end
      case (tc_state_q)
        STATE_IDLE: begin
          if (tc_start) begin
            tc_state_q       <= STATE_WAIT;
            tc_done_q        <= 1'b0;
            tc_aborted_q     <= 1'b0;
            tc_refused_q     <= 1'b0;
            tc_rate_change_q <= 1'b0;
          end
        end
        STATE_WAIT: begin
          if (tc_abort_cause) begin
            tc_state_q <= STATE_DRAIN;
            tc_drain_q <= DRAIN_CYCLES;
          end else if (tc_play_idle && (tc_capt_idle || !tc_capt_busy)) begin
            tc_state_q   <= STATE_RUN;
            tc_run_start <= 1'b1;
          end
        end
        STATE_RUN: begin
          if (tc_abort_cause) begin
            tc_state_q <= STATE_DRAIN;
            tc_drain_q <= DRAIN_CYCLES;
          end else if (tc_cap_done) begin
            tc_state_q <= STATE_IDLE;
            tc_done_q  <= 1'b1;
          end
        end
        default: begin
          tc_drain_q <= tc_drain_q - 1'b1;
          if (tc_run_abort) begin
            tc_rate_abort_q <= tc_rate_moved;
          end
          if (tc_drain_q == {{(DRAIN_W - 1) {1'b0}}, 1'b1}) begin
            tc_state_q       <= STATE_IDLE;
            tc_aborted_q     <= 1'b1;
            tc_rate_change_q <= tc_rate_abort_q;
          end
        end
      endcase
    end
  end

  assign tc_play_busy = tc_running;
  assign tc_capt_busy = tc_running && (tc_capture || tc_compare);

  // READ VIEW
  // The results of the last run read as cleared from the accepted start through the cycle after
  // the wait state. Hold the mask that one cycle longer, because the capture unit clears them at
  // tc_run_start or at an abort in the wait state, and they read 0 only in the cycle after.
  reg tc_cleared_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_cleared_q <= 1'b0;
    end else begin
      tc_cleared_q <= tc_start || (tc_state_q == STATE_WAIT);
    end
  end

  wire tc_cleared = tc_cleared_q;
  wire [REG_W-1:0] tc_status;

  assign tc_status[BNQ_TC_STATUS_RUNNING] = tc_running;
  assign tc_status[BNQ_TC_STATUS_DONE] = tc_done_q;
  assign tc_status[BNQ_TC_STATUS_ABORTED] = tc_aborted_q;
  assign tc_status[BNQ_TC_STATUS_REFUSED] = tc_refused_q;
  assign tc_status[BNQ_TC_STATUS_FULL] = tc_cap_full && !tc_cleared;
  assign tc_status[BNQ_TC_STATUS_RATE_CHANGE] = tc_rate_change_q;
  assign tc_status[BNQ_TC_STATUS_ROT_X-1:BNQ_TC_STATUS_RATE_CHANGE+1] = 2'd0;
  assign tc_status[BNQ_TC_STATUS_ROT_X+:ROT_W] = tc_cleared ? {ROT_W{1'b0}} : tc_rot_x;
  assign tc_status[BNQ_TC_STATUS_ROT_Y+:ROT_W] = tc_cleared ? {ROT_W{1'b0}} : tc_rot_y;
  assign tc_status[BNQ_TC_STATUS_SWAP] = tc_swap && !tc_cleared;
  assign tc_status[REG_W-1:BNQ_TC_STATUS_SWAP+1] = {(REG_W - BNQ_TC_STATUS_SWAP - 1) {1'b0}};

  wire [REG_W-1:0] tc_ctrl_view = tc_ctrl_now | {{(REG_W - 1) {1'b0}}, tc_running};
  wire [REG_W-1:0] tc_slice_view = {
    {(REG_W - BNQ_TC_SLICE_FMT - BNQ_FMT_W) {1'b0}}, tc_slice_fmt, tc_slice_shift
  };
  wire [REG_W-1:0] tc_err_x_view = tc_cleared ? {REG_W{1'b0}} : tc_err_x;
  wire [REG_W-1:0] tc_err_y_view = tc_cleared ? {REG_W{1'b0}} : tc_err_y;
  wire [REG_W-1:0] tc_count_view = tc_cleared ? {REG_W{1'b0}} : tc_count;
  wire [REG_W-1:0] tc_capt_view = tc_cleared ? {REG_W{1'b0}} : tc_capt;

  reg [BNQ_AXI_DATA_W-1:0] tc_read_word;

  always @(*) begin
    case (tc_word)
      BNQ_TC_REG_CTRL[7:3]:  tc_read_word = {tc_len_now, tc_ctrl_view};
      BNQ_TC_REG_SKIP[7:3]:  tc_read_word = {tc_status, tc_skip_view};
      BNQ_TC_REG_ERR_X[7:3]: tc_read_word = {tc_err_y_view, tc_err_x_view};
      BNQ_TC_REG_COUNT[7:3]: tc_read_word = {tc_capt_view, tc_count_view};
      BNQ_TC_REG_SLICE[7:3]: tc_read_word = {{REG_W{1'b0}}, tc_slice_view};
      default:               tc_read_word = {BNQ_AXI_DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_reg_rdata <= {BNQ_AXI_DATA_W{1'b0}};
    end else if (tc_reg_rd) begin
      tc_reg_rdata <= tc_read_word;
    end
  end

endmodule

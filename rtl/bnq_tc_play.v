// Test-chip playback memory and playback sequencer.
module bnq_tc_play (
    clk,
    rst_keep_n,
    tc_play_ce,
    tc_play_we,
    tc_play_addr,
    tc_play_wdata,
    tc_play_rdata,
    tc_run_start,
    tc_run_abort,
    tc_len,
    tc_loops,
    tc_rate,
    tc_play_tvalid,
    tc_play_tdata,
    tc_play_tuser,
    tc_play_tlast,
    tc_play_first,
    tc_play_last
);

  `include "bnq_defs.vh"
  `include "bnq_tc_defs.vh"

  localparam LEN_W = 12;
  localparam LOOPS_W = 8;
  localparam PACE_W = 2;
  localparam BANKS = 8;
  localparam BANK_DEPTH = 256;
  localparam BANK_ADDR_W = 8;
  localparam BANK_SEL_W = BNQ_TC_WORD_ADDR_W - BANK_ADDR_W;

  input wire clk;
  input wire rst_keep_n;

  // MEMORY PORT
  input wire tc_play_ce;
  input wire tc_play_we;
  input wire [BNQ_TC_WORD_ADDR_W-1:0] tc_play_addr;
  input wire [BNQ_TC_WORD_W-1:0] tc_play_wdata;
  output reg [BNQ_TC_WORD_W-1:0] tc_play_rdata;

  // RUN CONTROL
  input wire tc_run_start;
  input wire tc_run_abort;
  input wire [LEN_W-1:0] tc_len;
  input wire [LOOPS_W-1:0] tc_loops;
  input wire [BNQ_RATE_W-1:0] tc_rate;  // the run's rate, held for the run

  // ENGINE INPUT
  output wire tc_play_tvalid;
  output wire [BNQ_S_TDATA_W-1:0] tc_play_tdata;
  output reg tc_play_tuser;
  output reg tc_play_tlast;
  output wire tc_play_first;
  output wire tc_play_last;

  genvar bank;

  // SEQUENCER
  reg tc_issuing_q;
  reg [BNQ_TC_WORD_ADDR_W-1:0] tc_beat_q;
  reg [LOOPS_W-1:0] tc_pass_q;
  reg [PACE_W-1:0] tc_pace_q;
  reg tc_run_first_q;
  reg [PACE_W-1:0] tc_pace_last;

  always @(*) begin
    case (tc_rate)
      BNQ_RATE_4: tc_pace_last = 2'd0;
      BNQ_RATE_2: tc_pace_last = 2'd1;
      default:    tc_pace_last = 2'd3;
    endcase
  end

  wire [LEN_W-1:0] tc_len_last = tc_len - 1'b1;
  wire [LOOPS_W-1:0] tc_loops_last = tc_loops - 1'b1;
  wire tc_issue = tc_issuing_q && (tc_pace_q == {PACE_W{1'b0}}) && !tc_run_abort;
  wire tc_pass_end = {1'b0, tc_beat_q} == tc_len_last;
  wire tc_run_end = tc_pass_end && (tc_pass_q == tc_loops_last);

  // The sequencer drives the memory pins, so it is reset synchronously from rst_keep_n to keep an
  // rst_n fall from changing them between clock edges. The same holds for every flop below.
  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_issuing_q   <= 1'b0;
      tc_beat_q      <= {BNQ_TC_WORD_ADDR_W{1'b0}};
      tc_pass_q      <= {LOOPS_W{1'b0}};
      tc_pace_q      <= {PACE_W{1'b0}};
      tc_run_first_q <= 1'b0;
    end else if (tc_run_abort) begin
      tc_issuing_q <= 1'b0;
    end else if (tc_run_start) begin
      tc_issuing_q   <= 1'b1;
      tc_beat_q      <= {BNQ_TC_WORD_ADDR_W{1'b0}};
      tc_pass_q      <= {LOOPS_W{1'b0}};
      tc_pace_q      <= {PACE_W{1'b0}};
      tc_run_first_q <= 1'b1;
    end else if (tc_issue) begin
      tc_pace_q      <= tc_pace_last;
      tc_run_first_q <= 1'b0;
      if (tc_run_end) begin
        tc_issuing_q <= 1'b0;
      end
      if (tc_pass_end) begin
        tc_beat_q <= {BNQ_TC_WORD_ADDR_W{1'b0}};
        tc_pass_q <= tc_pass_q + 1'b1;
      end else begin
        tc_beat_q <= tc_beat_q + 1'b1;
      end
    end else if (tc_issuing_q) begin
      tc_pace_q <= tc_pace_q - 1'b1;
    end
  end

  // MEMORY ACCESS
  // The sequencer owns the memory from the run start until its last read, and the port is
  // ignored then. An access that reaches the pins after rst_keep_n has fallen may carry state
  // caught from logic that rst_n cleared between edges, so ce and we are gated with it.
  wire tc_ram_ce = (tc_issuing_q ? tc_issue : tc_play_ce) && rst_keep_n;
  wire tc_ram_we = !tc_issuing_q && tc_play_we && rst_keep_n;
  wire [BNQ_TC_WORD_ADDR_W-1:0] tc_ram_addr = tc_issuing_q ? tc_beat_q : tc_play_addr;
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
          .wdata(tc_play_wdata),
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
      tc_play_rdata <= tc_bank_rdata[tc_bank_s1];
    end
  end

  // BEAT FLAGS
  // The abort takes the registered beat back in its own cycle, so no beat reaches the engine in
  // the cycle of an abort.
  reg tc_beat_s1;
  reg tc_play_tvalid_q;
  reg tc_sof_s1;
  reg tc_last_s1;
  reg tc_first_s1;
  reg tc_first_s2;

  always @(posedge clk) begin
    if (!rst_keep_n) begin
      tc_beat_s1       <= 1'b0;
      tc_sof_s1        <= 1'b0;
      tc_last_s1       <= 1'b0;
      tc_first_s1      <= 1'b0;
      tc_play_tvalid_q <= 1'b0;
      tc_play_tuser    <= 1'b0;
      tc_play_tlast    <= 1'b0;
      tc_first_s2      <= 1'b0;
    end else begin
      tc_beat_s1       <= tc_issue;
      tc_play_tvalid_q <= tc_beat_s1 && !tc_run_abort;
      if (tc_issue) begin
        tc_sof_s1   <= tc_beat_q == {BNQ_TC_WORD_ADDR_W{1'b0}};
        tc_last_s1  <= tc_run_end;
        tc_first_s1 <= tc_run_first_q;
      end
      if (tc_beat_s1) begin
        tc_play_tuser <= tc_sof_s1;
        tc_play_tlast <= tc_last_s1;
        tc_first_s2   <= tc_first_s1;
      end
    end
  end

  assign tc_play_tvalid = tc_play_tvalid_q && !tc_run_abort;

  assign tc_play_tdata  = tc_play_rdata;
  assign tc_play_first  = tc_play_tvalid && tc_first_s2;
  assign tc_play_last   = tc_play_tvalid && tc_play_tlast;

endmodule

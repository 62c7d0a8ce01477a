module bnq_mon_est_tb;

  timeunit 1ns; timeprecision 1ps;

  `include "bnq_defs.vh"
  `include "bnq_regs.vh"

  // REFERENCE
  import "DPI-C" function int unsigned bnq_mon_estimate(
    input longint unsigned energy,
    input int blk,
    input int u,
    input int fmt
  );

  localparam int ResultDelay = 7;  // last beat of a block to the registers
  localparam int MaxReports = 20;
  localparam int SetSettle = 16;  // settings write to the first beat that uses them
  localparam logic [7:0] WordCtrl = 8'((BNQ_REG_MON_CTRL - 16'h0100) >> 2);
  localparam logic [7:0] WordStatus = 8'((BNQ_REG_MON_STATUS - 16'h0100) >> 2);
  localparam logic [7:0] WordX = 8'((BNQ_REG_MON_X - 16'h0100) >> 2);
  localparam logic [7:0] WordY = 8'((BNQ_REG_MON_Y - 16'h0100) >> 2);

  logic clk;
  logic rst_n;
  logic [BNQ_CFG_W-1:0] csr_cfg0;
  logic [BNQ_CFG_W-1:0] csr_cfg1;
  logic [7:0] csr_mon_addr;
  logic csr_mon_write;
  logic [BNQ_MON_BLK_W-1:0] csr_mon_wdata;
  logic m_axis_tvalid;
  logic [BNQ_M_TDATA_W-1:0] m_axis_tdata;
  logic out_beat_epoch;
  logic out_beat_estart;
  logic [31:0] est_rdata;

  bnq_mon_est u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_cfg0       (csr_cfg0),
      .csr_cfg1       (csr_cfg1),
      .csr_mon_addr   (csr_mon_addr),
      .csr_mon_write  (csr_mon_write),
      .csr_mon_wdata  (csr_mon_wdata),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .out_beat_epoch (out_beat_epoch),
      .out_beat_estart(out_beat_estart),
      .est_rdata      (est_rdata)
  );

  bind bnq_mon_est bnq_mon_est_chk u_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .est_last_s0  (est_last_s0),
      .est_end_s6   (est_end_s6),
      .est_seq_q    (est_seq_q),
      .est_x_q      (est_x_q),
      .est_y_q      (est_y_q),
      .est_rdata    (est_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  int errors;
  int reports;
  int blocks_ended;
  int clamps_seen;

  task automatic step();
    @(posedge clk);
    #0.1;
  endtask

  task automatic fail(input string message);
    errors++;
    if (reports < MaxReports) $display("ERROR cycle %0d: %s", cycle, message);
    reports++;
  endtask

  // SETTINGS
  function automatic logic [BNQ_CFG_W-1:0] cfg_value(input int fmt, input int dec_shift, input int out_shift);
    logic [BNQ_CFG_W-1:0] c = '0;
    c[BNQ_CFG_FMT+:2] = 2'(fmt);
    c[BNQ_CFG_DEC_SHIFT+:4] = 4'(dec_shift);
    c[BNQ_CFG_OUT_SHIFT+:2] = 2'(out_shift);
    return c;
  endfunction

  function automatic int levels(input int fmt);
    return fmt == 2 ? 8 : fmt == 1 ? 4 : 2;
  endfunction

  // Slicing and error power as the interface specification, Quality estimates, states them.
  function automatic longint unsigned error_power(input int o, input int u, input int fmt);
    int m = levels(fmt) - 1;
    int level = 2 * (o >>> (u + 1)) + 1;
    int e;
    if (level > m) level = m;
    if (level < -m) level = -m;
    e = o - level * (1 << u);
    return longint'(e * e);
  endfunction

  task automatic mon_write(input int blk);
    csr_mon_addr = WordCtrl;
    csr_mon_write = 1'b1;
    csr_mon_wdata = BNQ_MON_BLK_W'(blk);
    step();
    csr_mon_write = 1'b0;
    csr_mon_addr = WordStatus;
  endtask

  // est_rdata follows the word index combinationally
  task automatic read_word(input logic [7:0] word, output logic [31:0] value);
    csr_mon_addr = word;
    #0.01;
    value = est_rdata;
  endtask

  // BLOCKS
  // Every component sits on a level of the largest unit that keeps the
  // outer levels in ten bits, except for errors[p] components of
  // polarization p, each one off by one.
  task automatic run_block(input int blk, input int epoch, input int fmt, input int dec_shift,
                           input int out_shift, input int errors_x, input int errors_y,
                           input bit expect_clamp);
    int u = dec_shift - out_shift;
    int beats = (1 << (10 + blk)) / 4;
    int m = levels(fmt) - 1;
    int top = 0;
    bit wrong[2][int];
    longint unsigned energy[2] = '{0, 0};
    logic [31:0] want[2];
    logic [31:0] status_before;
    logic [31:0] got;
    longint last_beat;

    // the outer levels that fit in ten bits
    for (int l = 1; l <= m; l += 2) if (l * (1 << u) <= 511) top = l;
    if (top == 0) begin
      fail($sformatf("no level fits at unit 2^%0d", u));
      return;
    end
    while (wrong[0].num() < errors_x) wrong[0][$urandom_range(0, 8 * beats - 1)] = 1'b1;
    while (wrong[1].num() < errors_y) wrong[1][$urandom_range(0, 8 * beats - 1)] = 1'b1;

    // A set changes only while no beat of its parity is in the unit, as at a commit.
    if (epoch == 0) csr_cfg0 = cfg_value(fmt, dec_shift, out_shift);
    else csr_cfg1 = cfg_value(fmt, dec_shift, out_shift);
    repeat (SetSettle) step();
    read_word(WordStatus, status_before);

    for (int b = 0; b < beats; b++) begin
      logic [BNQ_M_TDATA_W-1:0] data = '0;
      for (int i = 0; i < 4; i++)
      for (int p = 0; p < 2; p++)
      for (int c = 0; c < 2; c++) begin
        int o = (2 * $urandom_range(0, top) - top) * (1 << u);
        if (wrong[p].exists(8 * b + 2 * i + c)) o += o > 0 ? 1 : -1;
        data[40*i+10*(2*p+c)+:10] = 10'(o);
        energy[p] += error_power(o, u, fmt);
      end
      m_axis_tvalid = 1'b1;
      m_axis_tdata = data;
      out_beat_epoch = 1'(epoch);
      out_beat_estart = b == 0;
      last_beat = cycle;
      step();

      // no result before the block's last beat
      read_word(WordStatus, got);
      if (b < beats - 1 && got != status_before)
        fail($sformatf("MON_STATUS changed to 0x%h in the middle of a block", got));
      m_axis_tvalid = 1'b0;
      out_beat_estart = 1'b0;
      if (b % 7 == 3) step();
    end

    // the estimates the model's own function gives for these sums
    for (int p = 0; p < 2; p++) want[p] = bnq_mon_estimate(energy[p], blk, u, fmt);
    if (energy[0] != longint'(errors_x) || energy[1] != longint'(errors_y))
      fail($sformatf("the block's error powers are %0d and %0d, the test meant %0d and %0d", energy[0],
                     energy[1], errors_x, errors_y));
    if (expect_clamp && (energy[0] == 0 || want[0][31:16] != 0))
      fail($sformatf("the block does not reach the EVM clamp: E %0d gives MON_X 0x%h", energy[0], want[0]));

    while (cycle < last_beat + ResultDelay - 1) step();
    read_word(WordStatus, got);
    if (got[15:0] != status_before[15:0])
      fail($sformatf("SEQ %0d in cycle %0d, before the results are due", got[15:0], cycle));
    step();
    read_word(WordStatus, got);
    if (got[15:0] != 16'(status_before[15:0] + 1) || !got[BNQ_MON_STATUS_VALID])
      fail($sformatf("MON_STATUS 0x%h %0d cycles after the last beat, expected SEQ %0d and VALID", got,
                     ResultDelay, 16'(status_before[15:0] + 1)));
    read_word(WordX, got);
    if (got != want[0]) fail($sformatf("MON_X 0x%h for E %0d, expected 0x%h", got, energy[0], want[0]));
    read_word(WordY, got);
    if (got != want[1]) fail($sformatf("MON_Y 0x%h for E %0d, expected 0x%h", got, energy[1], want[1]));
    $display("block of %0d symbols, format %0d, u %0d: E %0d and %0d, MON_X 0x%h MON_Y 0x%h", 4 * beats, fmt,
             u, energy[0], energy[1], want[0], want[1]);
    if (want[0][31:16] == 0 && energy[0] != 0) clamps_seen++;
    if (want[1][31:16] == 0 && energy[1] != 0) clamps_seen++;
    blocks_ended++;
    repeat (4) step();
  endtask

  initial begin
    rst_n = 1'b0;
    csr_cfg0 = '0;
    csr_cfg1 = '0;
    csr_mon_addr = WordStatus;
    csr_mon_write = 1'b0;
    csr_mon_wdata = '0;
    m_axis_tvalid = 1'b0;
    m_axis_tdata = '0;
    out_beat_epoch = 1'b0;
    out_beat_estart = 1'b0;
    cycle = 0;
    repeat (4) step();
    rst_n = 1'b1;
    repeat (2) step();

    // 64QAM at u = 7 and 16QAM at u = 8: one error of 1 in 8,192 symbols gives R of 8,292 and 8,274, past 8,192
    mon_write(3);
    run_block(3, 0, BNQ_FMT_QAM64, 7, 0, 1, 0, 1'b1);
    run_block(3, 1, BNQ_FMT_QAM16, 8, 0, 1, 2, 1'b1);

    // the edge in 16,384 symbols: E of 2 clamps to 0, E of 3 does not
    mon_write(4);
    run_block(4, 0, BNQ_FMT_QAM64, 7, 0, 2, 3, 1'b1);

    // QPSK reaches the clamp only from 65,536 symbols, so a short block stays a plain estimate
    mon_write(0);
    run_block(0, 1, BNQ_FMT_QPSK, 8, 0, 1, 5, 1'b0);

    // 64QAM at u = 5 through OUTP.SHIFT 2
    run_block(0, 0, BNQ_FMT_QAM64, 7, 2, 0, 40, 1'b0);

    if (clamps_seen < 3) fail($sformatf("only %0d estimates at the clamp", clamps_seen));
    $display("monest_clamp: %0d blocks, %0d estimates clamped to EVM 0 with E above 0, %0d errors", blocks_ended,
             clamps_seen, errors);
    if (errors != 0) begin
      $error("TEST FAILED with %0d errors", errors);
      $finish(0);
    end
    $display("TEST PASSED");
    $finish(0);
  end

endmodule

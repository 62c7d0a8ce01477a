// APB transfer sequencing, address decode, read data and weight-bank requests of the register file.
module bnq_csr_apb (
    clk,
    rst_n,
    rst_keep_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    csr_busy,
    csr_bank_lock,
    csr_local_rdata,
    csr_tap_rdata,
    mon_rdata,
    mon_tap_rdata,
    csr_apb_word,
    csr_local_we,
    csr_tap_we,
    csr_mon_write,
    csr_commit_go,
    csr_apb_error,
    csr_wm_req,
    csr_wm_write,
    csr_wm_addr,
    csr_wm_wdata,
    wm_ack,
    wm_rdata
);

  `include "bnq_defs.vh"
  `include "bnq_regs.vh"

  localparam WORD_W = BNQ_APB_ADDR_W - 2;

  input wire clk;
  input wire rst_n;
  input wire rst_keep_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [BNQ_APB_ADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // LOCKS AND READ DATA
  input wire csr_busy;
  input wire [1:0] csr_bank_lock;
  input wire [31:0] csr_local_rdata;
  input wire [31:0] csr_tap_rdata;
  input wire [31:0] mon_rdata;  // counters, estimates and snapshot fields
  input wire [31:0] mon_tap_rdata;  // tap snapshot

  // WRITES
  output wire [WORD_W-1:0] csr_apb_word;
  output wire csr_local_we;
  output wire csr_tap_we;
  output wire csr_mon_write;
  output wire csr_commit_go;
  output wire csr_apb_error;

  // WEIGHT BANKS
  output wire csr_wm_req;
  output wire csr_wm_write;
  output wire [11:0] csr_wm_addr;
  output wire [31:0] csr_wm_wdata;
  input wire wm_ack;
  input wire [31:0] wm_rdata;

  // ACCESS KINDS
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_NONE = 3'd0;  // unmapped
  localparam [KIND_W-1:0] KIND_LOCAL = 3'd1;  // control, shadow and shape registers
  localparam [KIND_W-1:0] KIND_TAP = 3'd2;
  localparam [KIND_W-1:0] KIND_SNAP = 3'd3;  // tap snapshot
  localparam [KIND_W-1:0] KIND_MON = 3'd4;  // counters and monitor registers
  localparam [KIND_W-1:0] KIND_BANK = 3'd5;

  localparam [WORD_W-1:0] MON_BASE_WORD = BNQ_REG_CNT_OVERRUN[BNQ_APB_ADDR_W-1:2];
  localparam [1:0] COMMIT_LAST_STEP = 2'd2;  // check pipeline depth minus one
  localparam [WORD_W-1:0] WORD_SHAPE0_B0 = BNQ_REG_SHAPE0[15:2];
  localparam [WORD_W-1:0] WORD_SHAPE1_B0 = BNQ_REG_SHAPE1[15:2];
  localparam [WORD_W-1:0] WORD_SHAPE0_B1 = WORD_SHAPE0_B0 + BNQ_REG_SHAPE_STRIDE[15:2];
  localparam [WORD_W-1:0] WORD_SHAPE1_B1 = WORD_SHAPE1_B0 + BNQ_REG_SHAPE_STRIDE[15:2];
  localparam [WORD_W-1:0] WORD_SAT_END = BNQ_REG_CNT_SAT[15:2] + BNQ_SP_N[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_MON_FIRST = BNQ_REG_MON_CTRL[15:2];
  localparam [WORD_W-1:0] WORD_MON_LAST = BNQ_REG_SNAP_FREQ[15:2];

  // ADDRESS DECODE
  wire [WORD_W-1:0] csr_word = paddr[BNQ_APB_ADDR_W-1:2];
  wire [7:0] csr_page = paddr[15:8];
  wire [3:0] csr_page_tap = paddr[5:2];

  reg csr_local_hit;
  always @(*) begin
    case (paddr[15:2])
      BNQ_REG_ID[15:2], BNQ_REG_CTRL[15:2], BNQ_REG_COMMIT[15:2], BNQ_REG_STATUS[15:2],
      BNQ_REG_ERR[15:2], BNQ_REG_IRQ_EN[15:2], BNQ_REG_LATENCY[15:2], BNQ_REG_VERSION[15:2],
      BNQ_REG_MODE[15:2], BNQ_REG_AGC[15:2], BNQ_REG_AGC_TARGET[15:2], BNQ_REG_EQ[15:2],
      BNQ_REG_CMA_R[15:2], BNQ_REG_DD[15:2], BNQ_REG_SING[15:2], BNQ_REG_CPR[15:2],
      BNQ_REG_SLIP[15:2], BNQ_REG_NCO_F0[15:2], BNQ_REG_OUTP[15:2], WORD_SHAPE0_B0,
      WORD_SHAPE1_B0, WORD_SHAPE0_B1, WORD_SHAPE1_B1:
      csr_local_hit = 1'b1;
      default: csr_local_hit = 1'b0;
    endcase
  end

  wire csr_mon_hit = ((csr_word >= MON_BASE_WORD) && (csr_word < WORD_SAT_END)) ||
      ((csr_word >= WORD_MON_FIRST) && (csr_word <= WORD_MON_LAST));
  wire csr_tap_slot = csr_page_tap != 4'd15;
  wire csr_tap_hit = (csr_page == BNQ_REG_TAPS[15:8]) && csr_tap_slot;
  wire csr_snap_hit = (csr_page == BNQ_REG_TAP_SNAP[15:8]) && csr_tap_slot;
  wire csr_bank_hit = paddr[15:12] == BNQ_REG_BANK0[15:12];

  reg [KIND_W-1:0] csr_kind;
  always @(*) begin
    if (csr_local_hit) csr_kind = KIND_LOCAL;
    else if (csr_mon_hit) csr_kind = KIND_MON;
    else if (csr_tap_hit) csr_kind = KIND_TAP;
    else if (csr_snap_hit) csr_kind = KIND_SNAP;
    else if (csr_bank_hit) csr_kind = KIND_BANK;
    else csr_kind = KIND_NONE;
  end

  // TRANSFER STATE
  // The address is decoded in the setup phase, or in the first access cycle
  // when the setup phase fell inside the reset.
  reg csr_apb_valid_q;
  reg csr_apb_write_q;
  reg [KIND_W-1:0] csr_apb_kind_q;
  reg [WORD_W-1:0] csr_apb_word_q;
  reg [1:0] csr_apb_step_q;
  reg csr_apb_done_q;
  reg csr_apb_err_q;
  reg [31:0] csr_prdata_q;
  reg csr_wm_req_q;
  reg csr_wm_write_q;
  reg csr_wm_wait_q;
  reg [11:0] csr_wm_addr_q;
  reg [31:0] csr_wm_wdata_q;

  wire csr_capture = psel && !csr_apb_valid_q;
  wire csr_access = psel && penable && csr_apb_valid_q;
  wire csr_first = csr_access && (csr_apb_step_q == 2'd0) && !csr_apb_done_q;

  // Shape registers of bank b sit at 0x80 + 0x10 b, banks at 0x1000 + 0x800 b.
  wire csr_shape_access = (csr_apb_kind_q == KIND_LOCAL) && (csr_apb_word_q[WORD_W-1:5] == 'd1);
  wire csr_shape_bank = csr_apb_word_q[2];
  wire csr_bank_select = csr_apb_word_q[9];
  // Reads of either bank are always allowed.
  wire csr_shape_locked = csr_apb_write_q && csr_shape_access && csr_bank_lock[csr_shape_bank];
  wire csr_bank_locked = csr_apb_write_q && (csr_apb_kind_q == KIND_BANK) &&
      csr_bank_lock[csr_bank_select];

  // COMPLETION
  wire csr_is_commit = (csr_apb_kind_q == KIND_LOCAL) && (csr_apb_word_q == BNQ_REG_COMMIT[15:2]);
  wire csr_write_fast = csr_apb_write_q && !csr_is_commit &&
      ((csr_apb_kind_q != KIND_BANK) || csr_bank_locked);
  wire csr_fast_err = (csr_apb_kind_q == KIND_NONE) || csr_shape_locked || csr_bank_locked ||
      ((csr_apb_kind_q == KIND_TAP) && csr_busy);
  wire csr_ready = csr_access && (csr_write_fast || csr_apb_done_q);
  wire csr_error = csr_ready && (csr_write_fast ? csr_fast_err : csr_apb_err_q);
  wire csr_write_ok = csr_ready && csr_apb_write_q && !csr_error;

  // BANK REQUEST
  wire csr_bank_issue = csr_first && (csr_apb_kind_q == KIND_BANK) && !csr_bank_locked;
  wire csr_slow_first = csr_first && !csr_apb_write_q && (csr_apb_kind_q != KIND_BANK);
  wire csr_commit_step = csr_access && csr_is_commit && !csr_apb_done_q;

  // READ MUX
  reg [31:0] csr_rdata;
  always @(*) begin
    case (csr_apb_kind_q)
      KIND_LOCAL: csr_rdata = csr_local_rdata;
      KIND_TAP:   csr_rdata = csr_tap_rdata;
      KIND_SNAP:  csr_rdata = mon_tap_rdata;
      KIND_MON:   csr_rdata = mon_rdata;
      default:    csr_rdata = 32'd0;
    endcase
  end

  // APB SEQUENCING
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_apb_valid_q <= 1'b0;
      csr_apb_write_q <= 1'b0;
      csr_apb_kind_q <= KIND_NONE;
      csr_apb_word_q <= {WORD_W{1'b0}};
      csr_apb_step_q <= 2'd0;
      csr_apb_done_q <= 1'b0;
      csr_apb_err_q <= 1'b0;
      csr_prdata_q <= 32'd0;
      csr_wm_wait_q <= 1'b0;
    end else begin

      if (csr_capture) begin
        csr_apb_valid_q <= 1'b1;
        csr_apb_write_q <= pwrite;
        csr_apb_kind_q  <= csr_kind;
        csr_apb_word_q  <= csr_word;
      end else if (csr_ready || !psel) begin
        csr_apb_valid_q <= 1'b0;
      end

      if (csr_ready || !psel) begin
        csr_apb_step_q <= 2'd0;
        csr_apb_done_q <= 1'b0;
        csr_apb_err_q  <= 1'b0;
      end else if (csr_slow_first) begin
        csr_prdata_q   <= csr_rdata;
        csr_apb_err_q  <= csr_apb_kind_q == KIND_NONE;
        csr_apb_done_q <= 1'b1;
      end else if (csr_commit_step) begin
        csr_apb_step_q <= csr_apb_step_q + 2'd1;
        csr_apb_done_q <= csr_apb_step_q == COMMIT_LAST_STEP;
      end else if (csr_bank_issue) begin
        csr_apb_step_q <= 2'd1;
        csr_wm_wait_q  <= 1'b1;
      end else if (csr_wm_wait_q && wm_ack) begin
        csr_wm_wait_q  <= 1'b0;
        csr_apb_done_q <= 1'b1;
        if (!csr_wm_write_q) begin
          csr_prdata_q <= wm_rdata;
        end
      end
    end
  end

  // BANK REQUEST REGISTERS
  // These feed the bank access registers, so they are reset synchronously from rst_keep_n. A request
  // caught from the transfer state as it clears at an rst_n fall then reaches a bank write cycle
  // only after rst_keep_n has fallen.
  always @(posedge clk) begin
    if (!rst_keep_n) begin
      csr_wm_req_q   <= 1'b0;
      csr_wm_write_q <= 1'b0;
      csr_wm_addr_q  <= 12'd0;
      csr_wm_wdata_q <= 32'd0;
    end else begin
      csr_wm_req_q <= csr_bank_issue;
      if (csr_bank_issue) begin
        csr_wm_write_q <= csr_apb_write_q;
        csr_wm_addr_q  <= {csr_apb_word_q[9:0], 2'b00};
        csr_wm_wdata_q <= pwdata;
      end
    end
  end

  // OUTPUTS
  assign prdata = csr_prdata_q;
  assign pready = csr_ready;
  assign pslverr = csr_error;

  assign csr_apb_word = csr_apb_word_q;
  assign csr_local_we = csr_write_ok && (csr_apb_kind_q == KIND_LOCAL);
  assign csr_tap_we = csr_write_ok && (csr_apb_kind_q == KIND_TAP);
  assign csr_mon_write = csr_write_ok && (csr_apb_kind_q == KIND_MON);
  assign csr_commit_go = csr_local_we && csr_is_commit && pwdata[BNQ_COMMIT_GO];
  assign csr_apb_error = csr_error;

  assign csr_wm_req = csr_wm_req_q;
  assign csr_wm_write = csr_wm_write_q;
  assign csr_wm_addr = csr_wm_addr_q;
  assign csr_wm_wdata = csr_wm_wdata_q;

endmodule

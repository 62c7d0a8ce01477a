// Two weight banks with register-port read-modify-write and the reload streamer.
module bnq_wmem (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         rst_keep_n,
    input  wire         dp_rst_n,
    input  wire         csr_wm_req,
    input  wire         csr_wm_write,
    input  wire [ 11:0] csr_wm_addr,
    input  wire [ 31:0] csr_wm_wdata,
    output wire         wm_ack,
    output wire [ 31:0] wm_rdata,
    input  wire         mlp_load_req,
    input  wire         mlp_load_bank,
    output wire         wmem_load_valid,
    output wire [  5:0] wmem_load_addr,
    output wire [255:0] wmem_load_data,
    output wire         wmem_load_busy
);

  `include "bnq_defs.vh"

  localparam BANKS = 2;
  localparam LANE_W = 32;
  localparam LANES = BNQ_BANK_WORD_W / LANE_W;
  localparam integer LAST_INDEX = BNQ_BANK_WORDS - 1;
  localparam [BNQ_BANK_ADDR_W-1:0] LAST_WORD = LAST_INDEX[BNQ_BANK_ADDR_W-1:0];

  // REGISTER ACCESS STATES
  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_IDLE = 2'd0;
  localparam [OP_W-1:0] OP_READ = 2'd1;  // waiting for the bank port
  localparam [OP_W-1:0] OP_DATA = 2'd2;  // old word on the RAM output

  // RELOAD STREAMER
  reg wmem_ld_pending_q;
  reg wmem_ld_active_q;
  reg wmem_ld_bank_q;
  reg [BNQ_BANK_ADDR_W-1:0] wmem_ld_addr_q;
  reg wmem_ld_out_q;
  reg [BNQ_BANK_ADDR_W-1:0] wmem_ld_out_addr_q;

  reg [OP_W-1:0] wmem_op_state_q;
  reg wmem_op_write_q;
  reg wmem_op_bank_q;
  reg [BNQ_BANK_ADDR_W-1:0] wmem_op_word_q;
  reg [2:0] wmem_op_lane_q;
  reg [LANE_W-1:0] wmem_op_wdata_q;

  // The register port finishes a write it has begun before the streamer takes that bank.
  wire wmem_op_holds = (wmem_op_state_q == OP_DATA) && (wmem_op_bank_q == wmem_ld_bank_q);
  wire wmem_ld_start = wmem_ld_pending_q && !wmem_op_holds;
  wire wmem_ld_read = wmem_ld_active_q || wmem_ld_start;

  // The streamer drives the bank pins, so it is reset synchronously from rst_keep_n to avoid a
  // change of ce or addr between clock edges when rst_n falls.
  always @(posedge clk) begin
    if (!rst_keep_n) begin
      wmem_ld_pending_q <= 1'b0;
      wmem_ld_active_q <= 1'b0;
      wmem_ld_bank_q <= 1'b0;
      wmem_ld_addr_q <= {BNQ_BANK_ADDR_W{1'b0}};
      wmem_ld_out_q <= 1'b0;
      wmem_ld_out_addr_q <= {BNQ_BANK_ADDR_W{1'b0}};
    end else if (!dp_rst_n) begin
      wmem_ld_pending_q <= 1'b0;
      wmem_ld_active_q <= 1'b0;
      wmem_ld_addr_q <= {BNQ_BANK_ADDR_W{1'b0}};
      wmem_ld_out_q <= 1'b0;
    end else begin
      wmem_ld_out_q <= wmem_ld_read;
      wmem_ld_out_addr_q <= wmem_ld_addr_q;
      if (mlp_load_req) begin
        wmem_ld_pending_q <= 1'b1;
        wmem_ld_active_q <= 1'b0;
        wmem_ld_bank_q <= mlp_load_bank;
        wmem_ld_addr_q <= {BNQ_BANK_ADDR_W{1'b0}};
      end else if (wmem_ld_start) begin
        wmem_ld_pending_q <= 1'b0;
        wmem_ld_active_q <= 1'b1;
        wmem_ld_addr_q <= wmem_ld_addr_q + 1'b1;
      end else if (wmem_ld_active_q) begin
        wmem_ld_addr_q <= wmem_ld_addr_q + 1'b1;
        if (wmem_ld_addr_q == LAST_WORD) begin
          wmem_ld_active_q <= 1'b0;
        end
      end
    end
  end

  // REGISTER PORT
  wire wmem_op_bank_busy = wmem_ld_read && (wmem_ld_bank_q == wmem_op_bank_q);
  wire wmem_op_issue = (wmem_op_state_q == OP_READ) && !wmem_op_bank_busy;
  wire wmem_op_finish = wmem_op_state_q == OP_DATA;

  // The access registers drive ce, we, addr and the merged word, so they are reset synchronously
  // from rst_keep_n, so a read-modify-write under way at an rst_n fall writes its whole word or none.
  always @(posedge clk) begin
    if (!rst_keep_n) begin
      wmem_op_state_q <= OP_IDLE;
      wmem_op_write_q <= 1'b0;
      wmem_op_bank_q  <= 1'b0;
      wmem_op_word_q  <= {BNQ_BANK_ADDR_W{1'b0}};
      wmem_op_lane_q  <= 3'd0;
      wmem_op_wdata_q <= {LANE_W{1'b0}};
    end else begin
      case (wmem_op_state_q)
        OP_IDLE: begin
          if (csr_wm_req) begin
            wmem_op_state_q <= OP_READ;
            wmem_op_write_q <= csr_wm_write;
            wmem_op_bank_q  <= csr_wm_addr[11];
            wmem_op_word_q  <= csr_wm_addr[10:5];
            wmem_op_lane_q  <= csr_wm_addr[4:2];
            wmem_op_wdata_q <= csr_wm_wdata;
          end
        end
        OP_READ: begin
          if (wmem_op_issue) begin
            wmem_op_state_q <= OP_DATA;
          end
        end
        default: begin
          wmem_op_state_q <= OP_IDLE;
        end
      endcase
    end
  end

  // BANKS
  wire [BNQ_BANK_WORD_W*BANKS-1:0] wmem_rdata;
  wire [BNQ_BANK_WORD_W-1:0] wmem_op_word = wmem_rdata[wmem_op_bank_q*BNQ_BANK_WORD_W+:BNQ_BANK_WORD_W];
  reg [BNQ_BANK_WORD_W-1:0] wmem_merged;
  integer lane;

  always @(*) begin
    wmem_merged = wmem_op_word;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if ({29'd0, wmem_op_lane_q} == lane) begin
        wmem_merged[lane*LANE_W+:LANE_W] = wmem_op_wdata_q;
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire wmem_ld_here = wmem_ld_read && (wmem_ld_bank_q == bank);
      wire wmem_op_here = (wmem_op_bank_q == bank) && (wmem_op_issue || (wmem_op_finish && wmem_op_write_q));
      wire wmem_op_we = (wmem_op_bank_q == bank) && wmem_op_finish && wmem_op_write_q;
      // A request caught while the register side went into reset reaches its write cycle only
      // after rst_keep_n has fallen, so the pins are gated with it.
      wire wmem_ram_ce = (wmem_ld_here || wmem_op_here) && rst_keep_n;
      wire wmem_ram_we = wmem_op_we && rst_keep_n;

      bnq_ram_sp #(
          .DEPTH(BNQ_BANK_WORDS),
          .WIDTH(BNQ_BANK_WORD_W)
      ) u_ram (
          .clk  (clk),
          .ce   (wmem_ram_ce),
          .we   (wmem_ram_we),
          .addr (wmem_ld_here ? wmem_ld_addr_q : wmem_op_word_q),
          .wdata(wmem_merged),
          .rdata(wmem_rdata[bank*BNQ_BANK_WORD_W+:BNQ_BANK_WORD_W])
      );
    end
  endgenerate

  // ANSWERS
  reg              wmem_ack_q;
  reg [LANE_W-1:0] wmem_ack_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wmem_ack_q <= 1'b0;
      wmem_ack_data_q <= {LANE_W{1'b0}};
    end else begin
      wmem_ack_q <= wmem_op_finish;
      if (wmem_op_finish) begin
        wmem_ack_data_q <= wmem_op_write_q ? {LANE_W{1'b0}} :
            wmem_op_word[wmem_op_lane_q*LANE_W+:LANE_W];
      end
    end
  end

  assign wm_ack = wmem_ack_q;
  assign wm_rdata = wmem_ack_data_q;
  assign wmem_load_valid = wmem_ld_out_q;
  assign wmem_load_addr = wmem_ld_out_addr_q;
  assign wmem_load_data = wmem_rdata[wmem_ld_bank_q*BNQ_BANK_WORD_W+:BNQ_BANK_WORD_W];
  assign wmem_load_busy = wmem_ld_pending_q || wmem_ld_active_q || wmem_ld_out_q;

endmodule

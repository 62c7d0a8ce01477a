// Wait queue that holds DD slots of the adaptation until their decision returns.
module bnq_adapt_queue #(
    parameter QUEUE_W = 69
) (
    clk,
    rst_n,
    queue_push,
    queue_wdata,
    queue_pop,
    queue_ref,
    queue_enter,
    queue_rdata,
    queue_ref_q
);

  `include "bnq_defs.vh"

  localparam QUEUE_DEPTH = 128;  // covers the decision delay at one slot per clock
  localparam QUEUE_AW = 7;

  input wire clk;
  input wire rst_n;
  input wire queue_push;
  input wire [QUEUE_W-1:0] queue_wdata;
  input wire queue_pop;  // decision of the oldest waiting slot
  input wire [BNQ_FB_W-1:0] queue_ref;
  output wire queue_enter;
  output wire [QUEUE_W-1:0] queue_rdata;
  output reg [BNQ_FB_W-1:0] queue_ref_q;

  // POINTERS AND COUNTS
  // A slot whose decision came back enters the pipeline in the next cycle. Slots that need none never
  // meet a waiting one, because an epoch without DD after one with it leaves out its first slots.
  reg [QUEUE_AW-1:0] queue_wr_q;
  reg [QUEUE_AW-1:0] queue_rd_q;
  reg queue_pop_q;

  assign queue_enter = queue_pop_q;

  bnq_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUEUE_W)
  ) u_ram (
      .clk  (clk),
      .we   (queue_push),
      .waddr(queue_wr_q),
      .wdata(queue_wdata),
      .re   (queue_pop),
      .raddr(queue_rd_q),
      .rdata(queue_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q  <= {QUEUE_AW{1'b0}};
      queue_rd_q  <= {QUEUE_AW{1'b0}};
      queue_pop_q <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_wr_q <= queue_wr_q + {{(QUEUE_AW - 1) {1'b0}}, 1'b1};
      end
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + {{(QUEUE_AW - 1) {1'b0}}, 1'b1};
      end
      queue_pop_q <= queue_pop;
    end
  end

  always @(posedge clk) begin
    queue_ref_q <= queue_ref;
  end

endmodule

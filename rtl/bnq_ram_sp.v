// Single-port RAM with one cycle of read latency.
module bnq_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // A write cycle also reads, and rdata then shows the old word. rdata holds between accesses.

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam FLOP_BITS_MAX = 4096;

  // MACRO SHAPE
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : (DEPTH <= 256) ? 256 : 2048;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 128) ? 64 : (MACRO_DEPTH == 2048) ? 39 : 256;
  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam ROW_SLOTS = 1 << ROW_WIDTH;

  generate
    if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flop

      // FLOP ARRAY
      reg [WIDTH-1:0] ram_word_q  [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (ce && we) begin
          ram_word_q[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (ce) begin
          ram_rdata_q <= ram_word_q[addr];
        end
      end

      assign rdata = ram_rdata_q;

    end else begin : g_macro

      wire [MACRO_ADDR_WIDTH-1:0] ram_macro_addr;
      wire [       ROW_WIDTH-1:0] ram_row;
      wire [       PAD_WIDTH-1:0] ram_wdata_pad;
      wire [       PAD_WIDTH-1:0] ram_rdata_row  [0:ROW_SLOTS-1];
      wire [       PAD_WIDTH-1:0] ram_rdata_pad;

      // ADDRESS SPLIT
      if (ROWS > 1) begin : g_rows
        assign ram_macro_addr = addr[MACRO_ADDR_WIDTH-1:0];
        assign ram_row = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      end else if (ADDR_WIDTH < MACRO_ADDR_WIDTH) begin : g_narrow
        assign ram_macro_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
        assign ram_row = 1'b0;
      end else begin : g_exact
        assign ram_macro_addr = addr;
        assign ram_row = 1'b0;
      end

      // DATA PADDING
      if (PAD_WIDTH > WIDTH) begin : g_pad
        assign ram_wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign ram_wdata_pad = wdata;
      end

      // MACRO TILES
      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_WIDTH-1:0] ROW_INDEX = row;
        wire ram_row_ce;
        assign ram_row_ce = ce && (ram_row == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (MACRO_DEPTH == 64) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (ram_row_ce),
                .we_in  (we),
                .addr_in(ram_macro_addr),
                .wd_in  (ram_wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (ram_rdata_row[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 128) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (ram_row_ce),
                .we_in  (we),
                .addr_in(ram_macro_addr),
                .wd_in  (ram_wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (ram_rdata_row[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (ram_row_ce),
                .we_in  (we),
                .addr_in(ram_macro_addr),
                .wd_in  (ram_wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (ram_rdata_row[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (ram_row_ce),
                .we_in  (we),
                .addr_in(ram_macro_addr),
                .wd_in  (ram_wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (ram_rdata_row[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // UNUSED ROW SLOTS
      // Slots past the last row read as zero, so the row select never indexes past the array.
      for (row = ROWS; row < ROW_SLOTS; row = row + 1) begin : g_spare_row
        assign ram_rdata_row[row] = {PAD_WIDTH{1'b0}};
      end

      // READ ROW SELECT
      if (ROWS > 1) begin : g_row_select
        reg [ROW_WIDTH-1:0] ram_row_q;

        always @(posedge clk) begin
          if (ce) begin
            ram_row_q <= ram_row;
          end
        end

        assign ram_rdata_pad = ram_rdata_row[ram_row_q];
      end else begin : g_single_row
        assign ram_rdata_pad = ram_rdata_row[0];
      end

      assign rdata = ram_rdata_pad[WIDTH-1:0];

    end
  endgenerate

endmodule

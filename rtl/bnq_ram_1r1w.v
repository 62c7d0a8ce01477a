// Two-port RAM with one write port, one read port and one cycle of read latency.
module bnq_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 640
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata
);

  // A read of the address written in the same cycle returns the old word. rdata holds between reads.

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam FLOP_BITS_MAX = 4096;

  // MACRO SHAPE
  localparam MACRO_DEPTH = (DEPTH % 128 == 0) ? 128 : (DEPTH % 64 == 0) ? 64 : 32;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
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
        if (we) begin
          ram_word_q[waddr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (re) begin
          ram_rdata_q <= ram_word_q[raddr];
        end
      end

      assign rdata = ram_rdata_q;

    end else begin : g_macro

      wire [MACRO_ADDR_WIDTH-1:0] ram_macro_waddr;
      wire [MACRO_ADDR_WIDTH-1:0] ram_macro_raddr;
      wire [       ROW_WIDTH-1:0] ram_wrow;
      wire [       ROW_WIDTH-1:0] ram_rrow;
      wire [       PAD_WIDTH-1:0] ram_wdata_pad;
      wire [       PAD_WIDTH-1:0] ram_rdata_row   [0:ROW_SLOTS-1];
      wire [       PAD_WIDTH-1:0] ram_rdata_pad;
      wire [     MACRO_WIDTH-1:0] ram_wmask;

      assign ram_wmask = {MACRO_WIDTH{1'b1}};

      // ADDRESS SPLIT
      if (ROWS > 1) begin : g_rows
        assign ram_macro_waddr = waddr[MACRO_ADDR_WIDTH-1:0];
        assign ram_macro_raddr = raddr[MACRO_ADDR_WIDTH-1:0];
        assign ram_wrow = waddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
        assign ram_rrow = raddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      end else if (ADDR_WIDTH < MACRO_ADDR_WIDTH) begin : g_narrow
        assign ram_macro_waddr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, waddr};
        assign ram_macro_raddr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, raddr};
        assign ram_wrow = 1'b0;
        assign ram_rrow = 1'b0;
      end else begin : g_exact
        assign ram_macro_waddr = waddr;
        assign ram_macro_raddr = raddr;
        assign ram_wrow = 1'b0;
        assign ram_rrow = 1'b0;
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
        wire ram_row_we;
        wire ram_row_re;
        assign ram_row_we = we && (ram_wrow == ROW_INDEX);
        assign ram_row_re = re && (ram_rrow == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (MACRO_DEPTH == 128) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (ram_row_we),
                .waddr_in (ram_macro_waddr),
                .wdata_in (ram_wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (ram_wmask),
                .rclk     (clk),
                .ren_in   (ram_row_re),
                .raddr_in (ram_macro_raddr),
                .rdata_out(ram_rdata_row[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (ram_row_we),
                .waddr_in (ram_macro_waddr),
                .wdata_in (ram_wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (ram_wmask),
                .rclk     (clk),
                .ren_in   (ram_row_re),
                .raddr_in (ram_macro_raddr),
                .rdata_out(ram_rdata_row[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (ram_row_we),
                .waddr_in (ram_macro_waddr),
                .wdata_in (ram_wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (ram_wmask),
                .rclk     (clk),
                .ren_in   (ram_row_re),
                .raddr_in (ram_macro_raddr),
                .rdata_out(ram_rdata_row[row][column*MACRO_WIDTH+:MACRO_WIDTH])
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
        reg [ROW_WIDTH-1:0] ram_rrow_q;

        always @(posedge clk) begin
          if (re) begin
            ram_rrow_q <= ram_rrow;
          end
        end

        assign ram_rdata_pad = ram_rdata_row[ram_rrow_q];
      end else begin : g_single_row
        assign ram_rdata_pad = ram_rdata_row[0];
      end

      assign rdata = ram_rdata_pad[WIDTH-1:0];

    end
  endgenerate

endmodule

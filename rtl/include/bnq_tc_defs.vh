// Test-chip build: AXI address map, registers and widths.

// AXI PORT
localparam BNQ_AXI_ADDR_W = 20;
localparam BNQ_AXI_DATA_W = 64;
localparam BNQ_AXI_STRB_W = 8;
localparam BNQ_AXI_ID_W = 4;
localparam BNQ_AXI_LEN_W = 8;

localparam [1:0] BNQ_AXI_FIXED = 2'd0;
localparam [1:0] BNQ_AXI_INCR = 2'd1;
localparam [1:0] BNQ_AXI_WRAP = 2'd2;

localparam [1:0] BNQ_AXI_OKAY = 2'd0;
localparam [1:0] BNQ_AXI_SLVERR = 2'd2;
localparam [1:0] BNQ_AXI_DECERR = 2'd3;

// REGIONS, selected by address bits 19:16
localparam [3:0] BNQ_TC_REGION_PLAY = 4'h0;
localparam [3:0] BNQ_TC_REGION_CAPT = 4'h1;
localparam [3:0] BNQ_TC_REGION_REGS = 4'h2;

// MEMORIES, 2,048 words of 256 bits each, eight macros of 256 words
localparam BNQ_TC_WORDS = 2048;
localparam BNQ_TC_WORD_ADDR_W = 11;
localparam BNQ_TC_WORD_W = 256;

// REGISTERS, byte offset within the register region
localparam [7:0] BNQ_TC_REG_CTRL = 8'h00;
localparam [7:0] BNQ_TC_REG_LEN = 8'h04;
localparam [7:0] BNQ_TC_REG_SKIP = 8'h08;
localparam [7:0] BNQ_TC_REG_STATUS = 8'h0C;
localparam [7:0] BNQ_TC_REG_ERR_X = 8'h10;
localparam [7:0] BNQ_TC_REG_ERR_Y = 8'h14;
localparam [7:0] BNQ_TC_REG_COUNT = 8'h18;
localparam [7:0] BNQ_TC_REG_CAPT = 8'h1C;
localparam [7:0] BNQ_TC_REG_SLICE = 8'h20;
localparam [7:0] BNQ_TC_REG_END = 8'h24;

localparam BNQ_TC_CTRL_RUN = 0;
localparam BNQ_TC_CTRL_CAPTURE = 1;
localparam BNQ_TC_CTRL_COMPARE = 2;
localparam BNQ_TC_CTRL_LOOPS = 8;  // 8

localparam BNQ_TC_STATUS_RUNNING = 0;
localparam BNQ_TC_STATUS_DONE = 1;
localparam BNQ_TC_STATUS_ABORTED = 2;
localparam BNQ_TC_STATUS_REFUSED = 3;
localparam BNQ_TC_STATUS_FULL = 4;
localparam BNQ_TC_STATUS_RATE_CHANGE = 5;
localparam BNQ_TC_STATUS_ROT_X = 8;  // 2
localparam BNQ_TC_STATUS_ROT_Y = 10;  // 2
localparam BNQ_TC_STATUS_SWAP = 12;

localparam BNQ_TC_SLICE_SHIFT = 0;  // 4
localparam BNQ_TC_SLICE_FMT = 4;  // 2

localparam BNQ_TC_LEN_MIN = 16;
localparam BNQ_TC_CNT_W = 32;

// CAPTURE WORD
localparam BNQ_TC_CAPT_TUSER = 160;  // 4
localparam BNQ_TC_CAPT_TLAST = 164;

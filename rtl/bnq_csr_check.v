// Range and network-cost checks of the shadow settings for a commit.
module bnq_csr_check (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 1:0] check_rate,
    input  wire [ 1:0] check_fmt,
    input  wire [ 3:0] check_ntaps,
    input  wire [ 2:0] check_adapt_blk,
    input  wire        check_dd_en,
    input  wire [ 1:0] check_bps_p,
    input  wire [ 3:0] check_dec_shift,
    input  wire        check_fd_en,
    input  wire [ 2:0] check_fd_blk,
    input  wire        check_mlp_en,
    input  wire        check_mlp_bank,
    input  wire [23:0] check_geometry0,  // WIN to H3 of bank 0
    input  wire [23:0] check_geometry1,
    output wire        check_range_bad,
    output wire        check_budget_bad
);

  `include "bnq_defs.vh"

  localparam GROUP_W = 4;  // ceil(H/4) of a legal width, 1..8
  localparam PRODUCT_W = 2 * GROUP_W;
  localparam TILE_SUM_W = PRODUCT_W + 2;
  localparam [TILE_SUM_W-1:0] TILES_RATE_4 = 10'd24;  // 384 MACs
  localparam [TILE_SUM_W-1:0] TILES_RATE_2 = 10'd48;  // 768 MACs
  localparam [TILE_SUM_W-1:0] TILES_RATE_1 = 10'd96;  // 1,536 MACs
  localparam [3:0] DEC_MIN = 4'd5;
  localparam [3:0] DEC_MAX_QPSK = 4'd9;
  localparam [3:0] DEC_MAX_QAM16 = 4'd8;
  localparam [3:0] DEC_MAX_QAM64 = 4'd7;
  localparam [2:0] BLK_MIN_DD = 3'd2;  // 128 slots
  localparam [2:0] BLK_MIN_QAM_FD = 3'd2;  // 128 slots
  localparam [5:0] WIDTH_MIN = 6'd4;
  localparam [5:0] WIDTH_MAX = 6'd32;

  // SHAPE OF THE BANK TO BE ACTIVE
  wire [23:0] check_geometry = check_mlp_bank ? check_geometry1 : check_geometry0;
  wire [3:0] check_win = check_geometry[BNQ_SHP_WIN+:4];
  wire [1:0] check_layers = check_geometry[BNQ_SHP_NL+:2];
  wire [5:0] check_h1 = check_geometry[BNQ_SHP_H1+:6];
  wire [5:0] check_h2 = check_geometry[BNQ_SHP_H2+:6];
  wire [5:0] check_h3 = check_geometry[BNQ_SHP_H3+:6];

  wire check_win_ok = (check_win == 4'd3) || (check_win == 4'd5) || (check_win == 4'd7) ||
      (check_win == 4'd9);
  wire check_layers_ok = check_layers != 2'd0;
  wire check_h1_ok = (check_h1 >= WIDTH_MIN) && (check_h1 <= WIDTH_MAX);
  wire check_h2_ok = ((check_h2 >= WIDTH_MIN) && (check_h2 <= WIDTH_MAX)) || (check_layers < 2'd2);
  wire check_h3_ok = ((check_h3 >= WIDTH_MIN) && (check_h3 <= WIDTH_MAX)) || (check_layers < 2'd3);
  wire check_shape_ok = check_win_ok && check_layers_ok && check_h1_ok && check_h2_ok &&
      check_h3_ok;

  // FIELD RANGES
  reg [3:0] check_dec_max;
  always @(*) begin
    case (check_fmt)
      BNQ_FMT_QPSK:  check_dec_max = DEC_MAX_QPSK;
      BNQ_FMT_QAM16: check_dec_max = DEC_MAX_QAM16;
      default:       check_dec_max = DEC_MAX_QAM64;
    endcase
  end

  wire check_qam = check_fmt != BNQ_FMT_QPSK;
  wire check_range_bad_s0 = (check_rate > BNQ_RATE_1) || (check_fmt > BNQ_FMT_QAM64) ||
      !check_ntaps[0] || (check_ntaps < 4'd3) || (check_adapt_blk > 3'd3) ||
      (check_dd_en && (check_adapt_blk < BLK_MIN_DD)) || (check_bps_p > 2'd2) ||
      (check_dec_shift < DEC_MIN) || (check_dec_shift > check_dec_max) ||
      (check_qam && check_fd_en && (check_fd_blk < BLK_MIN_QAM_FD)) ||
      (check_mlp_en && !check_shape_ok);

  // The budget is only judged for a shape and mode in range, because the
  // cost of an illegal shape has no meaning.
  wire check_cost_on_s0 = check_mlp_en && check_shape_ok && (check_rate <= BNQ_RATE_1);

  // STAGE 1: TILE GROUPS PER LAYER
  reg check_range_bad_s1;
  reg check_cost_on_s1;
  reg [TILE_SUM_W-1:0] check_budget_s1;
  reg [GROUP_W-1:0] check_win_s1;
  reg [GROUP_W-1:0] check_g1_s1;
  reg [GROUP_W-1:0] check_g2_s1;
  reg [GROUP_W-1:0] check_g3_s1;
  reg [GROUP_W-1:0] check_glast_s1;

  // Widths past 32 wrap here, which only matters for a shape refused on range.
  wire [GROUP_W-1:0] check_g1 = check_h1[5:2] + {3'd0, |check_h1[1:0]};
  wire [GROUP_W-1:0] check_g2_any = check_h2[5:2] + {3'd0, |check_h2[1:0]};
  wire [GROUP_W-1:0] check_g3_any = check_h3[5:2] + {3'd0, |check_h3[1:0]};
  wire [GROUP_W-1:0] check_g2 = (check_layers >= 2'd2) ? check_g2_any : {GROUP_W{1'b0}};
  wire [GROUP_W-1:0] check_g3 = (check_layers == 2'd3) ? check_g3_any : {GROUP_W{1'b0}};
  wire [GROUP_W-1:0] check_glast = (check_layers == 2'd3) ? check_g3 :
      (check_layers == 2'd2) ? check_g2 : check_g1;

  reg [TILE_SUM_W-1:0] check_budget_s0;
  always @(*) begin
    case (check_rate)
      BNQ_RATE_4: check_budget_s0 = TILES_RATE_4;
      BNQ_RATE_2: check_budget_s0 = TILES_RATE_2;
      default:    check_budget_s0 = TILES_RATE_1;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_range_bad_s1 <= 1'b0;
      check_cost_on_s1 <= 1'b0;
      check_budget_s1 <= {TILE_SUM_W{1'b0}};
      check_win_s1 <= {GROUP_W{1'b0}};
      check_g1_s1 <= {GROUP_W{1'b0}};
      check_g2_s1 <= {GROUP_W{1'b0}};
      check_g3_s1 <= {GROUP_W{1'b0}};
      check_glast_s1 <= {GROUP_W{1'b0}};
    end else begin
      check_range_bad_s1 <= check_range_bad_s0;
      check_cost_on_s1 <= check_cost_on_s0;
      check_budget_s1 <= check_budget_s0;
      check_win_s1 <= check_win;
      check_g1_s1 <= check_g1;
      check_g2_s1 <= check_g2;
      check_g3_s1 <= check_g3;
      check_glast_s1 <= check_glast;
    end
  end

  // STAGE 2: TILES PER LAYER
  // Layer 1 has fan-in 4W, so its input chunks are exactly W.
  reg check_range_bad_s2;
  reg check_cost_on_s2;
  reg [TILE_SUM_W-1:0] check_budget_s2;
  reg [PRODUCT_W-1:0] check_tiles1_s2;
  reg [PRODUCT_W-1:0] check_tiles2_s2;
  reg [PRODUCT_W-1:0] check_tiles3_s2;
  reg [PRODUCT_W-1:0] check_tiles_out_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_range_bad_s2 <= 1'b0;
      check_cost_on_s2 <= 1'b0;
      check_budget_s2 <= {TILE_SUM_W{1'b0}};
      check_tiles1_s2 <= {PRODUCT_W{1'b0}};
      check_tiles2_s2 <= {PRODUCT_W{1'b0}};
      check_tiles3_s2 <= {PRODUCT_W{1'b0}};
      check_tiles_out_s2 <= {PRODUCT_W{1'b0}};
    end else begin
      check_range_bad_s2 <= check_range_bad_s1;
      check_cost_on_s2 <= check_cost_on_s1;
      check_budget_s2 <= check_budget_s1;
      check_tiles1_s2 <= check_win_s1 * check_g1_s1;
      check_tiles2_s2 <= check_g1_s1 * check_g2_s1;
      check_tiles3_s2 <= check_g2_s1 * check_g3_s1;
      check_tiles_out_s2 <= {{GROUP_W{1'b0}}, check_glast_s1};
    end
  end

  // STAGE 3: TOTAL AGAINST THE BUDGET
  reg check_range_bad_s3;
  reg check_budget_bad_s3;

  wire [TILE_SUM_W-1:0] check_tiles_s2 = {2'b00, check_tiles1_s2} + {2'b00, check_tiles2_s2} +
      {2'b00, check_tiles3_s2} + {2'b00, check_tiles_out_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_range_bad_s3  <= 1'b0;
      check_budget_bad_s3 <= 1'b0;
    end else begin
      check_range_bad_s3  <= check_range_bad_s2;
      check_budget_bad_s3 <= check_cost_on_s2 && (check_tiles_s2 > check_budget_s2);
    end
  end

  assign check_range_bad  = check_range_bad_s3;
  assign check_budget_bad = check_budget_bad_s3;

endmodule

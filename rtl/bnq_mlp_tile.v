// One 4x4 INT8 tile of the network array with its input select and partial-sum link.
module bnq_mlp_tile #(
    parameter TILE = 0
) (
    clk,
    rst_n,
    mlp_copy,
    mlp_bus,
    mlp_chain_in,
    mlp_chain_out,
    mlp_load_we,
    mlp_load_weights,
    mlp_load_position,
    mlp_load_chunk,
    mlp_load_start
);

  `include "bnq_defs.vh"
  `include "bnq_mlp_map.vh"

  localparam SUM_W = 21;
  localparam CHUNK_W = BNQ_TILE_IN * BNQ_INT8_W;
  localparam COPIES = 4;
  localparam POSITIONS = 4;
  localparam CHUNKS = 9;
  localparam COPY_W = 2;
  localparam POSITION_W = 2;
  localparam CHUNK_IDX_W = 4;
  localparam BUS_W = COPIES * POSITIONS * CHUNKS * CHUNK_W;
  localparam LINK_W = BNQ_TILE_OUT * SUM_W;  // partial sums of one tile
  localparam WEIGHTS_W = BNQ_TILE_IN * BNQ_TILE_OUT * BNQ_INT8_W;

  input wire clk;
  input wire rst_n;
  input wire [COPY_W-1:0] mlp_copy;
  input wire [BUS_W-1:0] mlp_bus;
  input wire [LINK_W-1:0] mlp_chain_in;
  output wire [LINK_W-1:0] mlp_chain_out;
  input wire mlp_load_we;
  input wire [WEIGHTS_W-1:0] mlp_load_weights;
  input wire [POSITION_W-1:0] mlp_load_position;
  input wire [CHUNK_IDX_W-1:0] mlp_load_chunk;
  input wire mlp_load_start;

  // LOADED STATE
  reg [  WEIGHTS_W-1:0] mlp_weight_q;
  reg [ POSITION_W-1:0] mlp_position_q;
  reg [CHUNK_IDX_W-1:0] mlp_chunk_q;
  reg                   mlp_start_q;

  // Every tile of a group registers the same copy number, and keep stops synthesis from merging
  // those registers into one that drives the input select of several tiles.
  (* keep = "true" *) reg [COPY_W-1:0] mlp_copy_q;

  always @(posedge clk) begin
    if (mlp_load_we) begin
      mlp_weight_q <= mlp_load_weights;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_copy_q <= {COPY_W{1'b0}};
    end else begin
      mlp_copy_q <= mlp_copy;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_position_q <= {POSITION_W{1'b0}};
      mlp_chunk_q <= {CHUNK_IDX_W{1'b0}};
      mlp_start_q <= 1'b1;
    end else if (mlp_load_we) begin
      mlp_position_q <= mlp_load_position;
      mlp_chunk_q <= mlp_load_chunk;
      mlp_start_q <= mlp_load_start;
    end
  end

  // INPUT SELECT
  // Only the chunks that some legal shape can route to this tile are wired.
  wire [COPIES*POSITIONS*CHUNKS*CHUNK_W-1:0] mlp_pick;

  genvar copy;
  genvar position;
  genvar chunk;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      for (position = 0; position < POSITIONS; position = position + 1) begin : g_position
        for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
          localparam SOURCE = (copy * POSITIONS + position) * CHUNKS + chunk;
          if (BNQ_MLP_SOURCE_OK[(TILE*COPIES*POSITIONS*CHUNKS)+SOURCE]) begin : g_wired
            wire mlp_hit = (mlp_copy_q == copy) && (mlp_position_q == position) && (mlp_chunk_q == chunk);
            assign mlp_pick[SOURCE*CHUNK_W+:CHUNK_W] = {CHUNK_W{mlp_hit}} & mlp_bus[SOURCE*CHUNK_W+:CHUNK_W];
          end else begin : g_open
            assign mlp_pick[SOURCE*CHUNK_W+:CHUNK_W] = {CHUNK_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  // OR of the picked chunks
  localparam SOURCES = COPIES * POSITIONS * CHUNKS;
  reg     [CHUNK_W-1:0] mlp_act;
  integer               source;

  always @(*) begin
    mlp_act = {CHUNK_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      mlp_act = mlp_act | mlp_pick[source*CHUNK_W+:CHUNK_W];
    end
  end

  // MULTIPLY AND ACCUMULATE
  // The four products and the incoming partial sum reduce in one tree, like one 16x16 multiply.
  reg [LINK_W-1:0] mlp_chain_q;

  genvar neuron;
  genvar lane;
  generate
    for (neuron = 0; neuron < BNQ_TILE_OUT; neuron = neuron + 1) begin : g_neuron
      wire [BNQ_TILE_IN*16-1:0] mlp_product;

      for (lane = 0; lane < BNQ_TILE_IN; lane = lane + 1) begin : g_product
        wire signed [7:0] mlp_weight = mlp_weight_q[(neuron*BNQ_TILE_IN+lane)*8+:8];
        wire signed [7:0] mlp_input = mlp_act[lane*8+:8];
        assign mlp_product[lane*16+:16] = mlp_weight * mlp_input;
      end

      wire [SUM_W-1:0] mlp_base = mlp_start_q ? {SUM_W{1'b0}} : mlp_chain_in[neuron*SUM_W+:SUM_W];

      always @(posedge clk) begin
        mlp_chain_q[neuron*SUM_W+:SUM_W] <= mlp_base +
            {{(SUM_W - 16) {mlp_product[15]}}, mlp_product[15:0]} +
            {{(SUM_W - 16) {mlp_product[31]}}, mlp_product[31:16]} +
            {{(SUM_W - 16) {mlp_product[47]}}, mlp_product[47:32]} +
            {{(SUM_W - 16) {mlp_product[63]}}, mlp_product[63:48]};
      end
    end
  endgenerate

  assign mlp_chain_out = mlp_chain_q;

endmodule

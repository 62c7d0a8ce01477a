// Network array of 96 tiles cut into one copy per symbol lane, with its buses, gathers and load mapping.
module bnq_mlp_array #(
    parameter TILES = 96  // tiles built, counted from tile 0
) (
    clk,
    rst_n,
    mlp_rate,
    mlp_rate_next,
    mlp_shape,
    mlp_shape_next,
    mlp_window,
    mlp_load_clear,
    mlp_load_valid,
    mlp_load_addr,
    mlp_load_data,
    mlp_count_en,
    mlp_result,
    mlp_clip_hid,
    mlp_clip_out
);

  `include "bnq_defs.vh"
  `include "bnq_mlp_map.vh"

  localparam SUM_W = 21;
  localparam LINK_W = BNQ_TILE_OUT * SUM_W;  // partial sums of one tile
  localparam CHUNK_W = BNQ_TILE_IN * BNQ_INT8_W;
  localparam COPIES = 4;
  localparam POSITIONS = 4;
  localparam CHUNKS = 9;
  localparam GROUPS = 8;
  localparam BUS_W = COPIES * POSITIONS * CHUNKS * CHUNK_W;
  localparam RESULT_W = BNQ_TILE_OUT * BNQ_CORR_W;
  localparam SHAPE_W = BNQ_SHP_INSH;  // shape fields up to the input shift
  localparam RUN_SHAPE_W = BNQ_SHP_SH1;  // shape fields of the load walker
  localparam WINDOW_W = COPIES * CHUNKS * CHUNK_W;
  localparam WEIGHTS_W = BNQ_TILE_IN * BNQ_TILE_OUT * BNQ_INT8_W;  // one tile, half a bank word
  localparam GROUP_TILES = 8;  // tiles behind one register of the tile controls
  localparam TILE_GROUPS = (TILES + GROUP_TILES - 1) / GROUP_TILES;

  input wire clk;
  input wire rst_n;
  input wire [BNQ_RATE_W-1:0] mlp_rate;
  input wire [BNQ_RATE_W-1:0] mlp_rate_next;  // rate of the next cycle
  input wire [RUN_SHAPE_W-1:0] mlp_shape;
  input wire [SHAPE_W-1:0] mlp_shape_next;  // shape of the next cycle
  input wire [WINDOW_W-1:0] mlp_window;
  input wire mlp_load_clear;
  input wire mlp_load_valid;
  input wire [BNQ_BANK_ADDR_W-1:0] mlp_load_addr;
  input wire [BNQ_BANK_WORD_W-1:0] mlp_load_data;
  input wire [POSITIONS-1:0] mlp_count_en;
  output wire [COPIES*RESULT_W-1:0] mlp_result;
  output wire [BNQ_HID_CNT_W-1:0] mlp_clip_hid;
  output wire [BNQ_MLP_OUT_CNT_W-1:0] mlp_clip_out;
  localparam BIAS_SLOTS = 4;
  localparam BIAS_PER_SLOT = 32;
  localparam TILE_WORDS = BNQ_BIAS_BASE;
  localparam MAP_TILES = BNQ_TILES;  // tile stride of the select maps

  function source_used;
    input integer want_copy;
    input integer want_position;
    input integer want_chunk;
    integer scan;
    begin
      source_used = 1'b0;
      for (scan = 0; scan < TILES; scan = scan + 1) begin
        if (BNQ_MLP_SOURCE_OK[((scan*COPIES+want_copy)*POSITIONS+want_position)*CHUNKS+want_chunk]) begin
          source_used = 1'b1;
        end
      end
    end
  endfunction

  function group_used;
    input integer want_copy;
    input integer want_position;
    input integer want_group;
    integer scan;
    begin
      group_used = 1'b0;
      for (scan = 0; scan < TILES; scan = scan + 1) begin
        if (BNQ_MLP_END_OK[((want_copy*POSITIONS+want_position)*GROUPS+want_group)*MAP_TILES+scan]) begin
          group_used = 1'b1;
        end
      end
    end
  endfunction

  // SHAPE FIELDS
  wire [3:0] mlp_win = mlp_shape[BNQ_SHP_WIN+:4];
  wire [1:0] mlp_layers = mlp_shape[BNQ_SHP_NL+:2];
  wire [5:0] mlp_width[0:2];

  assign mlp_width[0] = mlp_shape[BNQ_SHP_H1+:6];
  assign mlp_width[1] = mlp_shape[BNQ_SHP_H2+:6];
  assign mlp_width[2] = mlp_shape[BNQ_SHP_H3+:6];

  // fields of the next shape, for the layer settings
  wire [1:0] mlp_next_layers = mlp_shape_next[BNQ_SHP_NL+:2];
  wire [5:0] mlp_next_width[0:2];
  wire [4:0] mlp_next_hid_shift[0:2];
  wire [4:0] mlp_next_out_shift = mlp_shape_next[BNQ_SHP_SHO+:5];
  wire [2:0] mlp_next_htanh = mlp_shape_next[BNQ_SHP_ACT+:3];

  assign mlp_next_width[0] = mlp_shape_next[BNQ_SHP_H1+:6];
  assign mlp_next_width[1] = mlp_shape_next[BNQ_SHP_H2+:6];
  assign mlp_next_width[2] = mlp_shape_next[BNQ_SHP_H3+:6];
  assign mlp_next_hid_shift[0] = mlp_shape_next[BNQ_SHP_SH1+:5];
  assign mlp_next_hid_shift[1] = mlp_shape_next[BNQ_SHP_SH2+:5];
  assign mlp_next_hid_shift[2] = mlp_shape_next[BNQ_SHP_SH3+:5];

  // run length and group count per position
  wire [4*POSITIONS-1:0] mlp_runs;
  wire [4*POSITIONS-1:0] mlp_groups;

  assign mlp_runs[3:0] = mlp_win;

  genvar layer;
  generate
    for (layer = 1; layer < POSITIONS; layer = layer + 1) begin : g_runs
      assign mlp_runs[4*layer+:4] = mlp_width[layer-1][5:2] + {3'd0, |mlp_width[layer-1][1:0]};
    end
    for (layer = 0; layer < POSITIONS; layer = layer + 1) begin : g_groups
      if (layer < POSITIONS - 1) begin : g_hidden
        assign mlp_groups[4*layer+:4] = (layer < mlp_layers) ? mlp_runs[4*(layer+1)+:4] : 4'd1;
      end else begin : g_last
        assign mlp_groups[4*layer+:4] = 4'd1;
      end
    end
  endgenerate

  // LOAD WALKER
  // Bank tiles come in array order, two a word, so the walker steps twice per weight word.
  reg [2:0] mlp_walk_position_q;
  reg [2:0] mlp_walk_group_q;
  reg [3:0] mlp_walk_chunk_q;

  reg [2:0] mlp_step_position[0:2];
  reg [2:0] mlp_step_group[0:2];
  reg [3:0] mlp_step_chunk[0:2];
  reg [1:0] mlp_step_used;
  reg [1:0] mlp_step_end;
  integer step;

  always @(*) begin
    mlp_step_position[0] = mlp_walk_position_q;
    mlp_step_group[0] = mlp_walk_group_q;
    mlp_step_chunk[0] = mlp_walk_chunk_q;
    for (step = 0; step < 2; step = step + 1) begin
      mlp_step_used[step] = mlp_step_position[step] <= {1'b0, mlp_layers};
      mlp_step_end[step] = mlp_step_chunk[step] + 4'd1 == mlp_runs[4*mlp_step_position[step][1:0]+:4];
      mlp_step_position[step+1] = mlp_step_position[step];
      mlp_step_group[step+1] = mlp_step_group[step];
      mlp_step_chunk[step+1] = mlp_step_chunk[step] + 4'd1;
      if (!mlp_step_used[step]) begin
        mlp_step_chunk[step+1] = mlp_step_chunk[step];
      end else if (mlp_step_end[step]) begin
        mlp_step_chunk[step+1] = 4'd0;
        mlp_step_group[step+1] = mlp_step_group[step] + 3'd1;
        if ({1'b0, mlp_step_group[step]} + 4'd1 == mlp_groups[4*mlp_step_position[step][1:0]+:4]) begin
          mlp_step_group[step+1] = 3'd0;
          mlp_step_position[step+1] = mlp_step_position[step] + 3'd1;
        end
      end
    end
  end

  wire mlp_tile_word = mlp_load_valid && (mlp_load_addr < TILE_WORDS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_walk_position_q <= 3'd0;
      mlp_walk_group_q <= 3'd0;
      mlp_walk_chunk_q <= 4'd0;
    end else if (mlp_load_clear) begin
      mlp_walk_position_q <= 3'd0;
      mlp_walk_group_q <= 3'd0;
      mlp_walk_chunk_q <= 4'd0;
    end else if (mlp_tile_word) begin
      mlp_walk_position_q <= mlp_step_position[2];
      mlp_walk_group_q <= mlp_step_group[2];
      mlp_walk_chunk_q <= mlp_step_chunk[2];
    end
  end

  // BIASES
  // bias words 48 to 63 as loaded
  reg [BNQ_BANK_WORD_W-1:0] mlp_bias_q[0:BIAS_SLOTS*BIAS_PER_SLOT/8-1];
  wire mlp_bias_word = mlp_load_valid && (mlp_load_addr >= TILE_WORDS);

  always @(posedge clk) begin
    if (mlp_bias_word) begin
      mlp_bias_q[mlp_load_addr[3:0]] <= mlp_load_data;
    end
  end

  // TILE CONTROL GROUPS
  // Every tile control is registered once per group of tiles, so that no register reaches across the
  // whole array. The registers of the groups are equal, and they are kept apart to hold each one
  // near its own tiles. The copy number is decoded from the next rate, because the tile registers it
  // once more. Groups of 8 never straddle a copy, whose tiles start at multiples of 24.
  // A tile takes its weights a cycle after the word arrives. The reload still ends well inside the
  // K window (128 data slots, at least 128 cycles), so no slot that uses the array sees the change.
  wire [2*TILE_GROUPS-1:0] mlp_group_copy;
  wire [GROUP_TILES*TILE_GROUPS-1:0] mlp_group_we;
  wire [BNQ_BANK_WORD_W*TILE_GROUPS-1:0] mlp_group_data;
  wire [4*TILE_GROUPS-1:0] mlp_group_position;  // one field per half of the word
  wire [8*TILE_GROUPS-1:0] mlp_group_chunk;
  wire [TILES-1:0] mlp_tile_hit;

  genvar tile_group;
  generate
    for (tile_group = 0; tile_group < TILE_GROUPS; tile_group = tile_group + 1) begin : g_tile_group
      localparam integer FIRST_TILE = tile_group * GROUP_TILES;
      localparam integer COPY_RATE4 = FIRST_TILE / 24;
      localparam integer COPY_RATE2 = FIRST_TILE / 48;
      localparam integer GROUP_END = (FIRST_TILE + GROUP_TILES < TILES) ? FIRST_TILE + GROUP_TILES : TILES;

      (* keep = "true" *) reg [1:0] mlp_copy_q;
      (* keep = "true" *) reg [GROUP_TILES-1:0] mlp_we_q;
      (* keep = "true" *) reg [BNQ_BANK_WORD_W-1:0] mlp_data_q;
      (* keep = "true" *) reg [3:0] mlp_position_q;
      (* keep = "true" *) reg [7:0] mlp_chunk_q;
      reg [1:0] mlp_copy_next;
      wire [GROUP_TILES-1:0] mlp_we;

      always @(*) begin
        case (mlp_rate_next)
          BNQ_RATE_4: mlp_copy_next = COPY_RATE4[1:0];
          BNQ_RATE_2: mlp_copy_next = COPY_RATE2[1:0];
          default: mlp_copy_next = 2'd0;
        endcase
      end

      genvar member;
      for (member = 0; member < GROUP_TILES; member = member + 1) begin : g_member
        if (FIRST_TILE + member < GROUP_END) begin : g_built
          assign mlp_we[member] = mlp_tile_hit[FIRST_TILE+member];
        end else begin : g_unbuilt
          assign mlp_we[member] = 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mlp_copy_q <= 2'd0;
          mlp_we_q <= {GROUP_TILES{1'b0}};
          mlp_position_q <= 4'd0;
          mlp_chunk_q <= 8'd0;
        end else begin
          mlp_copy_q <= mlp_copy_next;
          mlp_we_q <= mlp_we;
          mlp_position_q <= {mlp_step_position[1][1:0], mlp_step_position[0][1:0]};
          mlp_chunk_q <= {mlp_step_chunk[1], mlp_step_chunk[0]};
        end
      end

      always @(posedge clk) begin
        mlp_data_q <= mlp_load_data;
      end

      assign mlp_group_copy[2*tile_group+:2] = mlp_copy_q;
      assign mlp_group_we[GROUP_TILES*tile_group+:GROUP_TILES] = mlp_we_q;
      assign mlp_group_data[BNQ_BANK_WORD_W*tile_group+:BNQ_BANK_WORD_W] = mlp_data_q;
      assign mlp_group_position[4*tile_group+:4] = mlp_position_q;
      assign mlp_group_chunk[8*tile_group+:8] = mlp_chunk_q;
    end
  endgenerate

  // TILES AND PARTIAL-SUM LINKS
  wire [           BUS_W-1:0] mlp_bus;
  wire [LINK_W*(TILES+1)-1:0] mlp_link;  // entry t feeds tile t, entry t + 1 is its output
  wire [    COPIES*TILES-1:0] mlp_tile_end;

  assign mlp_link[0+:LINK_W] = {LINK_W{1'b0}};

  genvar tile;
  generate
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
      localparam integer LOCAL_RATE4 = tile % 24;
      localparam integer LOCAL_RATE2 = tile % 48;
      localparam integer COPY_RATE4 = tile / 24;
      localparam integer COPY_RATE2 = tile / 48;
      localparam integer LOCAL_RATE1 = tile;
      localparam integer GROUP = tile / GROUP_TILES;
      localparam integer MEMBER = tile % GROUP_TILES;
      localparam integer SLOT = tile % 2;  // half of the bank word, the same at every rate

      reg [6:0] mlp_local;
      reg [1:0] mlp_copy;

      always @(*) begin
        case (mlp_rate)
          BNQ_RATE_4: begin
            mlp_local = LOCAL_RATE4[6:0];
            mlp_copy  = COPY_RATE4[1:0];
          end
          BNQ_RATE_2: begin
            mlp_local = LOCAL_RATE2[6:0];
            mlp_copy  = COPY_RATE2[1:0];
          end
          default: begin
            mlp_local = LOCAL_RATE1[6:0];
            mlp_copy  = 2'd0;
          end
        endcase
      end

      wire mlp_hit = mlp_tile_word && (mlp_local[6:1] == mlp_load_addr);
      wire mlp_slot = mlp_local[0];

      assign mlp_tile_hit[tile] = mlp_hit;

      // The tile takes its load fields from the group registers, a cycle after the word arrived.
      wire [1:0] mlp_load_position = mlp_group_position[4*GROUP+2*SLOT+:2];
      wire [3:0] mlp_load_chunk = mlp_group_chunk[8*GROUP+4*SLOT+:4];

      bnq_mlp_tile #(
          .TILE(tile)
      ) u_tile (
          .clk              (clk),
          .rst_n            (rst_n),
          .mlp_copy         (mlp_group_copy[2*GROUP+:2]),
          .mlp_bus          (mlp_bus),
          .mlp_chain_in     (mlp_link[tile*LINK_W+:LINK_W]),
          .mlp_chain_out    (mlp_link[(tile+1)*LINK_W+:LINK_W]),
          .mlp_load_we      (mlp_group_we[GROUP_TILES*GROUP+MEMBER]),
          .mlp_load_weights (mlp_group_data[BNQ_BANK_WORD_W*GROUP+WEIGHTS_W*SLOT+:WEIGHTS_W]),
          .mlp_load_position(mlp_load_position),
          .mlp_load_chunk   (mlp_load_chunk),
          .mlp_load_start   (mlp_load_chunk == 4'd0)
      );

      // run end marks per copy
      genvar mark;
      for (mark = 0; mark < COPIES; mark = mark + 1) begin : g_mark
        assign mlp_tile_end[mark*TILES+tile] = mlp_hit && (mlp_copy == mark) &&
            mlp_step_used[mlp_slot] && mlp_step_end[mlp_slot];
      end
    end
  endgenerate

  // LAYER SETTINGS
  // The settings are decoded from the shape of the next cycle, and each group registers them again in
  // front of its post unit, so that the post units see them in the same cycle as the shape. No
  // register then drives the settings of every copy.
  reg [POSITIONS-1:0] mlp_pos_output_q;
  reg [5*POSITIONS-1:0] mlp_pos_shift_q;
  reg [32*POSITIONS-1:0] mlp_pos_round_q;
  reg [POSITIONS-1:0] mlp_pos_tanh_q;
  reg [6*POSITIONS-1:0] mlp_pos_real_q;  // neurons of the layer that are not padding

  genvar setting;
  generate
    for (setting = 0; setting < POSITIONS; setting = setting + 1) begin : g_setting
      localparam [1:0] INDEX = setting;
      localparam HIDDEN = (setting < POSITIONS - 1) ? setting : 0;
      wire mlp_output = mlp_next_layers == INDEX;
      wire mlp_hidden = (setting < POSITIONS - 1) && (INDEX < mlp_next_layers);
      wire [4:0] mlp_shift = mlp_output ? mlp_next_out_shift : mlp_hidden ? mlp_next_hid_shift[HIDDEN] : 5'd0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mlp_pos_output_q[setting] <= 1'b0;
          mlp_pos_shift_q[5*setting+:5] <= 5'd0;
          mlp_pos_round_q[32*setting+:32] <= 32'd0;
          mlp_pos_tanh_q[setting] <= 1'b0;
          mlp_pos_real_q[6*setting+:6] <= 6'd0;
        end else begin
          mlp_pos_output_q[setting] <= mlp_output;
          mlp_pos_shift_q[5*setting+:5] <= mlp_shift;
          mlp_pos_round_q[32*setting+:32] <= (mlp_shift == 5'd0) ? 32'd0 : (32'd1 << (mlp_shift - 5'd1));
          mlp_pos_tanh_q[setting] <= mlp_hidden && mlp_next_htanh[HIDDEN];
          mlp_pos_real_q[6*setting+:6] <= mlp_output ? 6'd4 : mlp_hidden ? mlp_next_width[HIDDEN] : 6'd0;
        end
      end
    end
  endgenerate

  // GATHERS, REQUANTIZATION AND SKEWED LAYER BUSES
  wire [RESULT_W-1:0] mlp_corr[0:COPIES*POSITIONS-1];
  wire [COPIES*POSITIONS*GROUPS*BNQ_TILE_OUT-1:0] mlp_clip;

  genvar copy;
  genvar position;
  genvar group;
  genvar chunk;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      wire [CHUNK_W-1:0] mlp_layer_out[0:POSITIONS*GROUPS-1];

      for (position = 0; position < POSITIONS; position = position + 1) begin : g_position
        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          localparam [5:0] FIRST = 4 * group;
          if (group_used(copy, position, group)) begin : g_used
            // GROUP SETTINGS
            // The layer settings are registered again in each group, next to its post unit. The
            // copies are equal, and keep stops synthesis from merging them back into one register
            // that drives every copy.
            (* keep = "true" *) reg mlp_group_output_q;
            (* keep = "true" *) reg [4:0] mlp_group_shift_q;
            (* keep = "true" *) reg [31:0] mlp_group_round_q;
            (* keep = "true" *) reg mlp_group_tanh_q;
            (* keep = "true" *) reg [3:0] mlp_group_mask_q;
            wire [5:0] mlp_real = mlp_pos_real_q[6*position+:6];

            always @(posedge clk or negedge rst_n) begin
              if (!rst_n) begin
                mlp_group_output_q <= 1'b0;
                mlp_group_shift_q <= 5'd0;
                mlp_group_round_q <= 32'd0;
                mlp_group_tanh_q <= 1'b0;
                mlp_group_mask_q <= 4'd0;
              end else begin
                mlp_group_output_q <= mlp_pos_output_q[position];
                mlp_group_shift_q <= mlp_pos_shift_q[5*position+:5];
                mlp_group_round_q <= mlp_pos_round_q[32*position+:32];
                mlp_group_tanh_q <= mlp_pos_tanh_q[position];
                mlp_group_mask_q <= {
                  mlp_real > FIRST + 6'd3,
                  mlp_real > FIRST + 6'd2,
                  mlp_real > FIRST + 6'd1,
                  mlp_real > FIRST
                };
              end
            end

            // gather select, one flop per possible run end
            wire [TILES-1:0] mlp_select;

            genvar select;
            for (select = 0; select < TILES; select = select + 1) begin : g_select
              if (BNQ_MLP_END_OK[((copy*POSITIONS+position)*GROUPS+group)*MAP_TILES+select]) begin : g_flop
                reg mlp_select_q;
                always @(posedge clk or negedge rst_n) begin
                  if (!rst_n) begin
                    mlp_select_q <= 1'b0;
                  end else if (mlp_load_clear) begin
                    mlp_select_q <= 1'b0;
                  end else if (mlp_tile_end[copy*TILES+select] &&
                               (mlp_step_position[select%2] == position) &&
                               (mlp_step_group[select%2] == group)) begin
                    mlp_select_q <= 1'b1;
                  end
                end
                assign mlp_select[select] = mlp_select_q;
              end else begin : g_none
                assign mlp_select[select] = 1'b0;
              end
            end

            // OR of the selected tile links
            reg     [LINK_W-1:0] mlp_gather;
            integer              source;

            always @(*) begin
              mlp_gather = {LINK_W{1'b0}};
              for (source = 0; source < TILES; source = source + 1) begin
                mlp_gather = mlp_gather | ({LINK_W{mlp_select[source]}} & mlp_link[(source+1)*LINK_W+:LINK_W]);
              end
            end

            localparam HIDDEN_BIAS = BIAS_PER_SLOT * position + 4 * group;
            localparam OUTPUT_BIAS = BIAS_PER_SLOT * (BIAS_SLOTS - 1) + 4 * group;
            wire [95:0] mlp_hidden_bias;
            wire [95:0] mlp_output_bias;

            genvar neuron;
            for (neuron = 0; neuron < BNQ_TILE_OUT; neuron = neuron + 1) begin : g_bias
              localparam HIDDEN = HIDDEN_BIAS + neuron;
              localparam OUTPUT = OUTPUT_BIAS + neuron;
              assign mlp_hidden_bias[neuron*BNQ_BIAS_W+:BNQ_BIAS_W] = mlp_bias_q[HIDDEN/8][32*(HIDDEN%8)+:BNQ_BIAS_W];
              assign mlp_output_bias[neuron*BNQ_BIAS_W+:BNQ_BIAS_W] = mlp_bias_q[OUTPUT/8][32*(OUTPUT%8)+:BNQ_BIAS_W];
            end
            wire [95:0] mlp_bias = mlp_group_output_q ? mlp_output_bias : mlp_hidden_bias;
            wire [RESULT_W-1:0] mlp_group_corr;

            bnq_mlp_post u_post (
                .clk(clk),
                .mlp_gather(mlp_gather),
                .mlp_bias(mlp_bias),
                .mlp_shift(mlp_group_shift_q),
                .mlp_round(mlp_group_round_q),
                .mlp_output(mlp_group_output_q),
                .mlp_htanh(mlp_group_tanh_q),
                .mlp_mask(mlp_group_mask_q),
                .mlp_act(mlp_layer_out[position*GROUPS+group]),
                .mlp_corr(mlp_group_corr),
                .mlp_clip  (mlp_clip[((copy*POSITIONS+position)*GROUPS+group)*BNQ_TILE_OUT+:BNQ_TILE_OUT])
            );

            if (group == 0) begin : g_result
              assign mlp_corr[copy*POSITIONS+position] = mlp_group_corr;
            end
          end else begin : g_unused
            assign mlp_layer_out[position*GROUPS+group] = {CHUNK_W{1'b0}};
            assign mlp_clip[((copy*POSITIONS+position)*GROUPS+group)*BNQ_TILE_OUT+:BNQ_TILE_OUT] = 4'd0;
            if (group == 0) begin : g_result
              assign mlp_corr[copy*POSITIONS+position] = {RESULT_W{1'b0}};
            end
          end
        end

        // chunk r delayed r clocks
        for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
          localparam SOURCE = (copy * POSITIONS + position) * CHUNKS + chunk;
          if (!source_used(copy, position, chunk)) begin : g_open
            assign mlp_bus[SOURCE*CHUNK_W+:CHUNK_W] = {CHUNK_W{1'b0}};
          end else begin : g_wired
            wire [CHUNK_W-1:0] mlp_fresh;
            if (position == 0) begin : g_window
              assign mlp_fresh = mlp_window[(copy*CHUNKS+chunk)*CHUNK_W+:CHUNK_W];
            end else begin : g_layer
              assign mlp_fresh = mlp_layer_out[(position-1)*GROUPS+((chunk<GROUPS)?chunk : 0)];
            end

            if (chunk == 0) begin : g_direct
              assign mlp_bus[SOURCE*CHUNK_W+:CHUNK_W] = mlp_fresh;
            end else begin : g_skew
              reg [CHUNK_W-1:0] mlp_skew_q[0:chunk-1];
              integer depth;
              always @(posedge clk) begin
                mlp_skew_q[0] <= mlp_fresh;
                for (depth = 1; depth < chunk; depth = depth + 1) begin
                  mlp_skew_q[depth] <= mlp_skew_q[depth-1];
                end
              end
              assign mlp_bus[SOURCE*CHUNK_W+:CHUNK_W] = mlp_skew_q[chunk-1];
            end
          end
        end
      end

      // output layer result
      assign mlp_result[copy*RESULT_W+:RESULT_W] =
          (mlp_layers == 2'd1) ? mlp_corr[copy*POSITIONS+1] :
          (mlp_layers == 2'd2) ? mlp_corr[copy*POSITIONS+2] : mlp_corr[copy*POSITIONS+3];
    end
  endgenerate

  // SATURATION COUNTS
  // Each position is counted in its own tree, and the layer sums follow a cycle later.
  reg  [     COPIES-1:0] mlp_copy_on;
  reg  [POSITIONS-2:0] mlp_count_output_q;  // output position flags in step with the post units
  wire [POSITIONS*8-1:0] mlp_position_count;
  reg  [POSITIONS*8-1:0] mlp_position_count_q;
  reg  [            8:0] mlp_hid_count_q;
  reg  [            7:0] mlp_out_count_q;

  always @(*) begin
    case (mlp_rate)
      BNQ_RATE_4: mlp_copy_on = 4'b1111;
      BNQ_RATE_2: mlp_copy_on = 4'b0011;
      default: mlp_copy_on = 4'b0001;
    endcase
  end

  genvar counted;
  generate
    for (counted = 0; counted < POSITIONS; counted = counted + 1) begin : g_count
      localparam SPAN = GROUPS * BNQ_TILE_OUT;
      wire [COPIES*SPAN-1:0] mlp_counted;

      for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy_bits
        assign mlp_counted[copy*SPAN+:SPAN] = {SPAN{mlp_copy_on[copy] && mlp_count_en[counted]}} &
            mlp_clip[(copy*POSITIONS+counted)*SPAN+:SPAN];
      end

      bnq_mlp_count #(
          .LEVELS (7),
          .COUNT_W(8)
      ) u_count (
          .count_bits(mlp_counted),
          .count_sum (mlp_position_count[counted*8+:8])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_count_output_q <= {(POSITIONS - 1) {1'b0}};
      mlp_position_count_q <= {(POSITIONS * 8) {1'b0}};
      mlp_hid_count_q <= 9'd0;
      mlp_out_count_q <= 8'd0;
    end else begin
      mlp_count_output_q <= mlp_pos_output_q[POSITIONS-2:0];
      mlp_position_count_q <= mlp_position_count;
      mlp_hid_count_q <=
          ({9{!mlp_count_output_q[0]}} & {1'b0, mlp_position_count_q[7:0]}) +
          ({9{!mlp_count_output_q[1]}} & {1'b0, mlp_position_count_q[15:8]}) +
          ({9{!mlp_count_output_q[2]}} & {1'b0, mlp_position_count_q[23:16]});
      mlp_out_count_q <= mlp_count_output_q[1] ? mlp_position_count_q[15:8] :
          mlp_count_output_q[2] ? mlp_position_count_q[23:16] : mlp_position_count_q[31:24];
    end
  end

  assign mlp_clip_hid = mlp_hid_count_q;
  assign mlp_clip_out = mlp_out_count_q;

endmodule

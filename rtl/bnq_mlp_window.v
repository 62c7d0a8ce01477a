// Input quantization, look-ahead queue and symbol window of the network.
module bnq_mlp_window (
    clk,
    rst_n,
    mlp_in_rate,
    mlp_win_code,
    mlp_insh,
    cpr_valid,
    cpr_tag,
    cpr_data,
    mlp_qsat,
    mlp_emit,
    mlp_emit_tag,
    mlp_window
);

  `include "bnq_defs.vh"

  localparam DEPTH = 5;  // the slot being taken and up to four slots of look-ahead
  localparam HISTORY = 4;  // symbols kept from slots already taken
  localparam COPIES = 4;
  localparam CHUNKS = 9;
  localparam SYM_Q_W = 4 * BNQ_INT8_W;
  localparam SLOT_Q_W = BNQ_LANES * SYM_Q_W;
  localparam WIN_CODE_W = 2;
  localparam INSH_W = 4;
  localparam QSAT_W = BNQ_LANES * BNQ_POLS * 2;  // one flag per quantized component
  localparam WINDOW_W = COPIES * CHUNKS * SYM_Q_W;

  input wire clk;
  input wire rst_n;
  input wire [BNQ_RATE_W-1:0] mlp_in_rate;
  input wire [WIN_CODE_W-1:0] mlp_win_code;
  input wire [INSH_W-1:0] mlp_insh;
  input wire cpr_valid;
  input wire [BNQ_TAG_W-1:0] cpr_tag;
  input wire [BNQ_SYM_DATA_W-1:0] cpr_data;
  output wire [QSAT_W-1:0] mlp_qsat;
  output wire mlp_emit;
  output wire [BNQ_TAG_W-1:0] mlp_emit_tag;
  output wire [WINDOW_W-1:0] mlp_window;

  // INPUT QUANTIZATION
  // Symbols are quantized once on arrival, which is exact because a window never mixes two epochs.
  wire [SLOT_Q_W-1:0] mlp_quant;
  wire [        15:0] mlp_clip;
  wire [        15:0] mlp_half = (mlp_insh == 4'd0) ? 16'd0 : (16'd1 << (mlp_insh - 4'd1));

  genvar component;
  generate
    for (component = 0; component < 16; component = component + 1) begin : g_quant
      wire signed [15:0] mlp_raw = {
        {4{cpr_data[component*BNQ_SYM_W+BNQ_SYM_W-1]}}, cpr_data[component*BNQ_SYM_W+:BNQ_SYM_W]
      };
      wire signed [15:0] mlp_rounded = (mlp_raw + $signed(mlp_half)) >>> mlp_insh;
      wire mlp_high = mlp_rounded > 16'sd127;
      wire mlp_low = mlp_rounded < -16'sd128;
      assign mlp_quant[component*8+:8] = mlp_high ? 8'h7f : mlp_low ? 8'h80 : mlp_rounded[7:0];
      assign mlp_clip[component] = mlp_high || mlp_low;
    end
  endgenerate

  assign mlp_qsat = mlp_clip;

  // LOOK-AHEAD QUEUE
  reg [2:0] mlp_count_q;
  reg mlp_valid_q[0:DEPTH-1];
  reg [BNQ_TAG_W-1:0] mlp_tag_q[0:DEPTH-1];
  reg [1:0] mlp_rate_q[0:DEPTH-1];
  reg [SLOT_Q_W-1:0] mlp_q_q[0:DEPTH-1];

  wire [BNQ_TAG_W-1:0] mlp_head_tag = mlp_tag_q[0];
  wire [1:0] mlp_head_rate = mlp_rate_q[0];
  wire [         2:0] mlp_ahead = (mlp_head_rate == BNQ_RATE_4) ? 3'd1 :
      (mlp_head_rate == BNQ_RATE_2) ? 3'd2 : 3'd4;

  // A later slot outside the head's segment completes the head's window early.
  wire [DEPTH-1:1] mlp_other;

  genvar ahead;
  generate
    for (ahead = 1; ahead < DEPTH; ahead = ahead + 1) begin : g_other
      assign mlp_other[ahead] = mlp_valid_q[ahead] && (ahead <= mlp_ahead) &&
          (mlp_tag_q[ahead][BNQ_TAG_PAD] || (mlp_tag_q[ahead][BNQ_TAG_SEG] != mlp_head_tag[BNQ_TAG_SEG]));
    end
  endgenerate

  wire mlp_cut = |mlp_other;
  wire mlp_take = mlp_valid_q[0] && (mlp_head_tag[BNQ_TAG_PAD] || (mlp_count_q > mlp_ahead) || mlp_cut);
  wire [2:0] mlp_fill = mlp_count_q - {2'd0, mlp_take};
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mlp_count_q <= 3'd0;
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        mlp_valid_q[slot] <= 1'b0;
        mlp_tag_q[slot]   <= {BNQ_TAG_W{1'b0}};
        mlp_rate_q[slot]  <= 2'd0;
      end
    end else begin
      mlp_count_q <= mlp_fill + {2'd0, cpr_valid};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (cpr_valid && ({29'd0, mlp_fill} == slot)) begin
          mlp_valid_q[slot] <= 1'b1;
          mlp_tag_q[slot]   <= cpr_tag;
          mlp_rate_q[slot]  <= mlp_in_rate;
        end else if (mlp_take) begin
          mlp_valid_q[slot] <= (slot < DEPTH - 1) ? mlp_valid_q[(slot<DEPTH-1)?slot+1:slot] : 1'b0;
          mlp_tag_q[slot] <= mlp_tag_q[(slot<DEPTH-1)?slot+1 : slot];
          mlp_rate_q[slot] <= mlp_rate_q[(slot<DEPTH-1)?slot+1 : slot];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (cpr_valid && ({29'd0, mlp_fill} == slot)) begin
        mlp_q_q[slot] <= mlp_quant;
      end else if (mlp_take) begin
        mlp_q_q[slot] <= mlp_q_q[(slot<DEPTH-1)?slot+1 : slot];
      end
    end
  end

  assign mlp_emit = mlp_take;
  assign mlp_emit_tag = mlp_head_tag;

  // HISTORY OF TAKEN SYMBOLS
  // newest symbol first, shifted by S per taken slot
  reg     [SYM_Q_W-1:0] mlp_past_q                               [0:HISTORY-1];
  reg                   mlp_past_ok_q                            [0:HISTORY-1];
  reg                   mlp_past_seg_q                           [0:HISTORY-1];
  integer               past;

  wire                  mlp_head_ok = !mlp_head_tag[BNQ_TAG_PAD];
  wire                  mlp_head_seg = mlp_head_tag[BNQ_TAG_SEG];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (past = 0; past < HISTORY; past = past + 1) begin
        mlp_past_ok_q[past]  <= 1'b0;
        mlp_past_seg_q[past] <= 1'b0;
      end
    end else if (mlp_take) begin
      case (mlp_head_rate)
        BNQ_RATE_4: begin
          for (past = 0; past < HISTORY; past = past + 1) begin
            mlp_past_ok_q[past]  <= mlp_head_ok;
            mlp_past_seg_q[past] <= mlp_head_seg;
          end
        end
        BNQ_RATE_2: begin
          mlp_past_ok_q[0]  <= mlp_head_ok;
          mlp_past_ok_q[1]  <= mlp_head_ok;
          mlp_past_ok_q[2]  <= mlp_past_ok_q[0];
          mlp_past_ok_q[3]  <= mlp_past_ok_q[1];
          mlp_past_seg_q[0] <= mlp_head_seg;
          mlp_past_seg_q[1] <= mlp_head_seg;
          mlp_past_seg_q[2] <= mlp_past_seg_q[0];
          mlp_past_seg_q[3] <= mlp_past_seg_q[1];
        end
        default: begin
          mlp_past_ok_q[0]  <= mlp_head_ok;
          mlp_past_ok_q[1]  <= mlp_past_ok_q[0];
          mlp_past_ok_q[2]  <= mlp_past_ok_q[1];
          mlp_past_ok_q[3]  <= mlp_past_ok_q[2];
          mlp_past_seg_q[0] <= mlp_head_seg;
          mlp_past_seg_q[1] <= mlp_past_seg_q[0];
          mlp_past_seg_q[2] <= mlp_past_seg_q[1];
          mlp_past_seg_q[3] <= mlp_past_seg_q[2];
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (mlp_take) begin
      case (mlp_head_rate)
        BNQ_RATE_4: begin
          mlp_past_q[0] <= mlp_q_q[0][3*SYM_Q_W+:SYM_Q_W];
          mlp_past_q[1] <= mlp_q_q[0][2*SYM_Q_W+:SYM_Q_W];
          mlp_past_q[2] <= mlp_q_q[0][1*SYM_Q_W+:SYM_Q_W];
          mlp_past_q[3] <= mlp_q_q[0][0*SYM_Q_W+:SYM_Q_W];
        end
        BNQ_RATE_2: begin
          mlp_past_q[0] <= mlp_q_q[0][1*SYM_Q_W+:SYM_Q_W];
          mlp_past_q[1] <= mlp_q_q[0][0*SYM_Q_W+:SYM_Q_W];
          mlp_past_q[2] <= mlp_past_q[0];
          mlp_past_q[3] <= mlp_past_q[1];
        end
        default: begin
          mlp_past_q[0] <= mlp_q_q[0][0*SYM_Q_W+:SYM_Q_W];
          mlp_past_q[1] <= mlp_past_q[0];
          mlp_past_q[2] <= mlp_past_q[1];
          mlp_past_q[3] <= mlp_past_q[2];
        end
      endcase
    end
  end

  // WINDOW
  // Chunk r of copy k is symbol k + r - (W-1)/2 counted from the first symbol of the head slot.
  wire [1:0] mlp_rate_code = (mlp_head_rate == 2'd3) ? BNQ_RATE_1 : mlp_head_rate;
  wire [COPIES*CHUNKS*SYM_Q_W-1:0] mlp_pick;

  genvar copy;
  genvar chunk;
  genvar rate;
  genvar size;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
        // entry 4 rate + size, rate code 3 unused
        wire [16*SYM_Q_W-1:0] mlp_choice;

        assign mlp_choice[16*SYM_Q_W-1:12*SYM_Q_W] = {(4 * SYM_Q_W) {1'b0}};

        for (rate = 0; rate < 3; rate = rate + 1) begin : g_rate
          for (size = 0; size < 4; size = size + 1) begin : g_size
            localparam SYMBOLS = 4 >> rate;
            localparam WIDTH = 2 * size + 3;
            localparam DELTA = copy + chunk - (size + 1);
            localparam SLOT = (DELTA < 0) ? 0 : DELTA / SYMBOLS;
            localparam LANE = (DELTA < 0) ? 0 : DELTA % SYMBOLS;
            localparam PAST = (DELTA < 0) ? -DELTA - 1 : 0;
            if ((copy >= SYMBOLS) || (chunk >= WIDTH)) begin : g_none
              assign mlp_choice[(rate*4+size)*SYM_Q_W+:SYM_Q_W] = {SYM_Q_W{1'b0}};
            end else if (DELTA < 0) begin : g_past
              assign mlp_choice[(rate*4+size)*SYM_Q_W+:SYM_Q_W] =
                  (mlp_past_ok_q[PAST] && (mlp_past_seg_q[PAST] == mlp_head_seg)) ?
                  mlp_past_q[PAST] : {SYM_Q_W{1'b0}};
            end else if (SLOT == 0) begin : g_head
              assign mlp_choice[(rate*4+size)*SYM_Q_W+:SYM_Q_W] = mlp_q_q[0][LANE*SYM_Q_W+:SYM_Q_W];
            end else begin : g_ahead
              assign mlp_choice[(rate*4+size)*SYM_Q_W+:SYM_Q_W] =
                  (mlp_valid_q[SLOT] && !mlp_tag_q[SLOT][BNQ_TAG_PAD] &&
                   (mlp_tag_q[SLOT][BNQ_TAG_SEG] == mlp_head_seg)) ?
                  mlp_q_q[SLOT][LANE*SYM_Q_W+:SYM_Q_W] : {SYM_Q_W{1'b0}};
            end
          end
        end

        assign mlp_pick[(copy*CHUNKS+chunk)*SYM_Q_W+:SYM_Q_W] = mlp_choice[{mlp_rate_code, mlp_win_code}*SYM_Q_W+:SYM_Q_W];
      end
    end
  endgenerate

  reg [COPIES*CHUNKS*SYM_Q_W-1:0] mlp_window_s1;

  always @(posedge clk) begin
    mlp_window_s1 <= mlp_pick;
  end

  assign mlp_window = mlp_window_s1;

endmodule

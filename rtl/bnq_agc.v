// Automatic gain control of one polarization, with its block power loop.
module bnq_agc (
    clk,
    rst_n,
    agc_valid_s1,
    agc_data_s1,
    agc_estart_s1,
    agc_restart_s1,
    agc_rate_s1,
    agc_en_s1,
    agc_shift_s1,
    agc_init_s1,
    agc_target_s1,
    agc_x_s1,
    agc_y_s3,
    agc_clip_s3,
    agc_clamp
);

  `include "bnq_defs.vh"

  localparam AGC_VALUES = BNQ_SAMPLES * 2;  // I and Q of every sample
  localparam AGC_IN_DATA_W = AGC_VALUES * BNQ_IN_W;
  localparam AGC_OUT_DATA_W = AGC_VALUES * BNQ_AGC_W;
  localparam AGC_PROD_W = BNQ_IN_W + BNQ_GAIN_W + 1;
  localparam AGC_GAIN_FRAC = 8;
  localparam AGC_RND_W = AGC_PROD_W - AGC_GAIN_FRAC;
  localparam AGC_SQ_W = 2 * BNQ_AGC_W;  // I^2 + Q^2 of one sample
  localparam AGC_HALF_W = AGC_SQ_W + 2;  // four samples
  localparam AGC_POWER_W = 26;  // 64 samples
  localparam AGC_ERR_W = AGC_POWER_W - 6 + 1;
  localparam AGC_NEXT_W = AGC_ERR_W + 2;
  localparam AGC_CNT_W = 5;
  localparam AGC_SHIFT_W = 4;

  input wire clk;
  input wire rst_n;

  // SLOT FROM THE CUTTER
  input wire agc_valid_s1;
  input wire agc_data_s1;
  input wire agc_estart_s1;
  input wire agc_restart_s1;
  input wire [BNQ_RATE_W-1:0] agc_rate_s1;
  input wire agc_en_s1;
  input wire [AGC_SHIFT_W-1:0] agc_shift_s1;
  input wire [BNQ_GAIN_W-1:0] agc_init_s1;
  input wire [BNQ_GAIN_W-1:0] agc_target_s1;
  input wire [AGC_IN_DATA_W-1:0] agc_x_s1;  // sample k, component c at (2k + c) 8

  // SCALED SAMPLES
  output wire [AGC_OUT_DATA_W-1:0] agc_y_s3;  // sample k, component c at (2k + c) 10
  output wire [AGC_VALUES-1:0] agc_clip_s3;
  output wire agc_clamp;

  localparam [AGC_CNT_W-1:0] AGC_LAST_4 = 5'd7;  // 8 slots per block
  localparam [AGC_CNT_W-1:0] AGC_LAST_2 = 5'd15;
  localparam [AGC_CNT_W-1:0] AGC_LAST_1 = 5'd31;
  localparam signed [AGC_RND_W-1:0] AGC_Y_MAX = (1 <<< (BNQ_AGC_W - 1)) - 1;
  localparam signed [AGC_RND_W-1:0] AGC_Y_MIN = -(1 <<< (BNQ_AGC_W - 1));
  localparam [BNQ_GAIN_W-1:0] AGC_GAIN_MAX = {BNQ_GAIN_W{1'b1}};

  // GAIN STATE
  reg [BNQ_GAIN_W-1:0] agc_gain_q;
  reg [BNQ_GAIN_W-1:0] agc_pend_q;
  reg agc_loaded_q;
  reg [AGC_CNT_W-1:0] agc_count_q;

  wire agc_data_slot_s1 = agc_valid_s1 && agc_data_s1;
  wire agc_load_s1 = agc_data_slot_s1 && agc_estart_s1 && (agc_restart_s1 || !agc_loaded_q);
  wire agc_epoch_s1 = agc_data_slot_s1 && agc_estart_s1;

  // BLOCK POSITION
  reg [AGC_CNT_W-1:0] agc_block_last_s1;
  always @(*) begin
    case (agc_rate_s1)
      BNQ_RATE_4: agc_block_last_s1 = AGC_LAST_4;
      BNQ_RATE_2: agc_block_last_s1 = AGC_LAST_2;
      default:    agc_block_last_s1 = AGC_LAST_1;
    endcase
  end

  wire [AGC_CNT_W-1:0] agc_pos_s1 = agc_estart_s1 ? {AGC_CNT_W{1'b0}} : agc_count_q;
  wire agc_first_s1 = agc_data_slot_s1 && (agc_pos_s1 == {AGC_CNT_W{1'b0}});
  wire agc_end_s1 = agc_data_slot_s1 && (agc_pos_s1 == agc_block_last_s1);

  // Update of the block that ended last, written in the same cycle as the state below.
  wire agc_update_s7;
  wire [BNQ_GAIN_W-1:0] agc_update_gain_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_gain_q   <= {BNQ_GAIN_W{1'b0}};
      agc_pend_q   <= {BNQ_GAIN_W{1'b0}};
      agc_loaded_q <= 1'b0;
      agc_count_q  <= {AGC_CNT_W{1'b0}};
    end else begin
      if (agc_data_slot_s1) begin
        agc_count_q <= agc_end_s1 ? {AGC_CNT_W{1'b0}} : agc_pos_s1 + 1'b1;
      end

      if (agc_load_s1) begin
        agc_gain_q   <= agc_init_s1;
        agc_pend_q   <= agc_init_s1;
        agc_loaded_q <= 1'b1;
      end else if (agc_epoch_s1) begin
        agc_pend_q <= agc_gain_q;
      end else begin
        if (agc_end_s1) begin
          agc_gain_q <= agc_pend_q;
        end
        if (agc_update_s7) begin
          agc_pend_q <= agc_update_gain_s7;
        end
      end
    end
  end

  // BLOCK SETTINGS
  // Held from a block's last slot until its update is written, which is well before the next block ends.
  // The pending gain is taken there too, because an epoch start may overwrite it before the update.
  reg agc_block_en_q;
  reg [BNQ_GAIN_W-1:0] agc_block_pend_q;
  reg [3:0] agc_block_shift_q;
  reg [BNQ_GAIN_W-1:0] agc_block_target_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_block_en_q     <= 1'b0;
      agc_block_pend_q   <= {BNQ_GAIN_W{1'b0}};
      agc_block_shift_q  <= 4'd0;
      agc_block_target_q <= {BNQ_GAIN_W{1'b0}};
    end else if (agc_end_s1) begin
      agc_block_en_q     <= agc_en_s1;
      agc_block_pend_q   <= agc_pend_q;
      agc_block_shift_q  <= agc_shift_s1;
      agc_block_target_q <= agc_target_s1;
    end
  end

  // GAIN MULTIPLY
  genvar value;
  reg [AGC_OUT_DATA_W-1:0] agc_y_q;
  reg [AGC_VALUES-1:0] agc_clip_q;

  // Both gains are multiplied and the product is chosen in the next stage, which keeps the
  // load decision out of the multiplier path.
  reg agc_load_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_load_s2 <= 1'b0;
    end else begin
      agc_load_s2 <= agc_load_s1;
    end
  end

  generate
    for (value = 0; value < AGC_VALUES; value = value + 1) begin : g_value
      reg signed  [AGC_PROD_W-1:0] agc_prod_gain_s2;
      reg signed  [AGC_PROD_W-1:0] agc_prod_init_s2;
      wire signed [AGC_PROD_W-1:0] agc_prod_s2;
      wire signed [ AGC_RND_W-1:0] agc_scaled_s2;

      always @(posedge clk) begin
        agc_prod_gain_s2 <= $signed(
            agc_x_s1[value*BNQ_IN_W+:BNQ_IN_W]
        ) * $signed(
            {1'b0, agc_gain_q}
        );
        agc_prod_init_s2 <= $signed(
            agc_x_s1[value*BNQ_IN_W+:BNQ_IN_W]
        ) * $signed(
            {1'b0, agc_init_s1}
        );
      end

      assign agc_prod_s2 = agc_load_s2 ? agc_prod_init_s2 : agc_prod_gain_s2;

      // ROUND AND SATURATE
      assign agc_scaled_s2 = agc_prod_s2[AGC_PROD_W-1:AGC_GAIN_FRAC] +
          {{(AGC_RND_W - 1) {1'b0}}, agc_prod_s2[AGC_GAIN_FRAC-1]};

      always @(posedge clk) begin
        if (agc_scaled_s2 > AGC_Y_MAX) begin
          agc_y_q[value*BNQ_AGC_W+:BNQ_AGC_W] <= AGC_Y_MAX[BNQ_AGC_W-1:0];
          agc_clip_q[value] <= 1'b1;
        end else if (agc_scaled_s2 < AGC_Y_MIN) begin
          agc_y_q[value*BNQ_AGC_W+:BNQ_AGC_W] <= AGC_Y_MIN[BNQ_AGC_W-1:0];
          agc_clip_q[value] <= 1'b1;
        end else begin
          agc_y_q[value*BNQ_AGC_W+:BNQ_AGC_W] <= agc_scaled_s2[BNQ_AGC_W-1:0];
          agc_clip_q[value] <= 1'b0;
        end
      end
    end
  endgenerate

  assign agc_y_s3 = agc_y_q;
  assign agc_clip_s3 = agc_clip_q;

  // POWER PIPELINE FLAGS
  // An epoch start marks every block end still in flight as dropped. The update of a dropped block is
  // still computed, so that its clamp is counted, but it never reaches the pending gain.
  reg agc_data_s2;
  reg agc_first_s2;
  reg agc_end_s2;
  reg agc_data_s3;
  reg agc_first_s3;
  reg agc_end_s3;
  reg agc_data_s4;
  reg agc_first_s4;
  reg agc_end_s4;
  reg agc_data_s5;
  reg agc_first_s5;
  reg agc_end_s5;
  reg agc_end_s6;
  reg agc_end_s7;
  reg agc_dropped_s3;
  reg agc_dropped_s4;
  reg agc_dropped_s5;
  reg agc_dropped_s6;
  reg agc_dropped_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_data_s2    <= 1'b0;
      agc_first_s2   <= 1'b0;
      agc_end_s2     <= 1'b0;
      agc_data_s3    <= 1'b0;
      agc_first_s3   <= 1'b0;
      agc_end_s3     <= 1'b0;
      agc_data_s4    <= 1'b0;
      agc_first_s4   <= 1'b0;
      agc_end_s4     <= 1'b0;
      agc_data_s5    <= 1'b0;
      agc_first_s5   <= 1'b0;
      agc_end_s5     <= 1'b0;
      agc_end_s6     <= 1'b0;
      agc_end_s7     <= 1'b0;
      agc_dropped_s3 <= 1'b0;
      agc_dropped_s4 <= 1'b0;
      agc_dropped_s5 <= 1'b0;
      agc_dropped_s6 <= 1'b0;
      agc_dropped_s7 <= 1'b0;
    end else begin
      agc_data_s2    <= agc_data_slot_s1;
      agc_first_s2   <= agc_first_s1;
      agc_end_s2     <= agc_end_s1;
      agc_data_s3    <= agc_data_s2;
      agc_first_s3   <= agc_first_s2;
      agc_end_s3     <= agc_end_s2;
      agc_data_s4    <= agc_data_s3;
      agc_first_s4   <= agc_first_s3;
      agc_end_s4     <= agc_end_s3;
      agc_data_s5    <= agc_data_s4;
      agc_first_s5   <= agc_first_s4;
      agc_end_s5     <= agc_end_s4;
      agc_end_s6     <= agc_end_s5;
      agc_end_s7     <= agc_end_s6;
      agc_dropped_s3 <= agc_epoch_s1;
      agc_dropped_s4 <= agc_dropped_s3 || agc_epoch_s1;
      agc_dropped_s5 <= agc_dropped_s4 || agc_epoch_s1;
      agc_dropped_s6 <= agc_dropped_s5 || agc_epoch_s1;
      agc_dropped_s7 <= agc_dropped_s6 || agc_epoch_s1;
    end
  end

  // SAMPLE POWER
  reg [AGC_SQ_W-1:0] agc_square_s4[0:BNQ_SAMPLES-1];

  generate
    for (value = 0; value < BNQ_SAMPLES; value = value + 1) begin : g_sample
      wire signed [BNQ_AGC_W-1:0] agc_i_s3 = agc_y_q[(2*value)*BNQ_AGC_W+:BNQ_AGC_W];
      wire signed [BNQ_AGC_W-1:0] agc_q_s3 = agc_y_q[(2*value+1)*BNQ_AGC_W+:BNQ_AGC_W];
      wire signed [ AGC_SQ_W-1:0] agc_i_square_s3 = agc_i_s3 * agc_i_s3;
      wire signed [ AGC_SQ_W-1:0] agc_q_square_s3 = agc_q_s3 * agc_q_s3;

      always @(posedge clk) begin
        agc_square_s4[value] <= $unsigned(agc_i_square_s3) + $unsigned(agc_q_square_s3);
      end
    end
  endgenerate

  // SLOT POWER
  reg [AGC_HALF_W-1:0] agc_half_s5[0:1];
  wire [AGC_HALF_W-1:0] agc_square_wide_s4[0:BNQ_SAMPLES-1];

  generate
    for (value = 0; value < BNQ_SAMPLES; value = value + 1) begin : g_widen
      assign agc_square_wide_s4[value] = {{(AGC_HALF_W - AGC_SQ_W) {1'b0}}, agc_square_s4[value]};
    end
  endgenerate

  always @(posedge clk) begin
    agc_half_s5[0] <= (agc_square_wide_s4[0] + agc_square_wide_s4[1]) +
        (agc_square_wide_s4[2] + agc_square_wide_s4[3]);
    agc_half_s5[1] <= (agc_square_wide_s4[4] + agc_square_wide_s4[5]) +
        (agc_square_wide_s4[6] + agc_square_wide_s4[7]);
  end

  // BLOCK POWER
  reg [AGC_POWER_W-1:0] agc_power_s6;
  wire [AGC_POWER_W-1:0] agc_slot_power_s5 = {{(AGC_POWER_W - AGC_HALF_W) {1'b0}}, agc_half_s5[0]} +
      {{(AGC_POWER_W - AGC_HALF_W) {1'b0}}, agc_half_s5[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_power_s6 <= {AGC_POWER_W{1'b0}};
    end else if (agc_first_s5) begin
      agc_power_s6 <= agc_slot_power_s5;
    end else if (agc_data_s5) begin
      agc_power_s6 <= agc_power_s6 + agc_slot_power_s5;
    end
  end

  // ERROR
  reg signed [AGC_ERR_W-1:0] agc_step_s7;
  wire signed [AGC_ERR_W-1:0] agc_err_s6 = $signed(
      {{(AGC_ERR_W - BNQ_GAIN_W) {1'b0}}, agc_block_target_q}
  ) - $signed(
      {1'b0, agc_power_s6[AGC_POWER_W-1:6]}
  );

  always @(posedge clk) begin
    agc_step_s7 <= agc_err_s6 >>> agc_block_shift_q;
  end

  // PENDING GAIN
  wire signed [AGC_NEXT_W-1:0] agc_next_s7 = $signed(
      {{(AGC_NEXT_W - BNQ_GAIN_W) {1'b0}}, agc_block_pend_q}
  ) + {{(AGC_NEXT_W - AGC_ERR_W) {agc_step_s7[AGC_ERR_W-1]}}, agc_step_s7};
  wire agc_low_s7 = agc_next_s7 < 0;
  wire agc_high_s7 = agc_next_s7 > $signed({{(AGC_NEXT_W - BNQ_GAIN_W) {1'b0}}, AGC_GAIN_MAX});

  wire agc_computed_s7 = agc_end_s7 && agc_block_en_q;

  assign agc_update_s7 = agc_computed_s7 && !agc_dropped_s7;
  assign agc_update_gain_s7 = agc_low_s7 ? {BNQ_GAIN_W{1'b0}} :
      agc_high_s7 ? AGC_GAIN_MAX : agc_next_s7[BNQ_GAIN_W-1:0];
  assign agc_clamp = agc_computed_s7 && (agc_low_s7 || agc_high_s7);

endmodule

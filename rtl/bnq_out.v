// Output requantization, beat assembly and release at the fixed latency.
module bnq_out (
    clk,
    rst_n,
    csr_cfg0,
    csr_cfg1,
    mlp_valid,
    mlp_tag,
    mlp_lin,
    mlp_corr,
    mlp_slip,
    mlp_nocorr,
    mlp_done,
    in_stamp_valid,
    in_stamp,
    drain_hold,
    out_time,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    out_beat,
    out_late,
    out_epoch_done,
    out_sat,
    out_beat_epoch,
    out_beat_estart
);

  `include "bnq_defs.vh"

  localparam OUT_VALUES = BNQ_LANES * BNQ_POLS * 2;
  localparam OUT_SUM_W = BNQ_SYM_W + 2;  // v + c + rounding
  localparam OUT_SHIFT_W = 2;
  localparam OUT_SLOT_W = 2;
  localparam OUT_SYMBOL_W = BNQ_POLS * 2 * BNQ_OUT_W;
  localparam OUT_DEPTH = 128;  // beats between arrival stamp and release
  localparam OUT_ADDR_W = 7;
  localparam OUT_PTR_W = OUT_ADDR_W + 1;
  localparam OUT_WORD_W = BNQ_M_TDATA_W + BNQ_M_TUSER_W + 4;
  localparam OUT_TICK_W = BNQ_TIME_W - 2;  // age tick every 2^14 cycles

  // TUSER AND RELEASE WORD FIELDS
  localparam OUT_USER_SOF = 0;
  localparam OUT_USER_SAT = 1;
  localparam OUT_USER_SLIP = 2;
  localparam OUT_USER_NOCORR = 3;
  localparam OUT_WORD_USER = BNQ_M_TDATA_W;
  localparam OUT_WORD_LAST = BNQ_M_TDATA_W + BNQ_M_TUSER_W;
  localparam OUT_WORD_DONE = OUT_WORD_LAST + 1;
  localparam OUT_WORD_EPOCH = OUT_WORD_DONE + 1;
  localparam OUT_WORD_ESTART = OUT_WORD_EPOCH + 1;

  localparam signed [OUT_SUM_W-1:0] OUT_MAX = (1 <<< (BNQ_OUT_W - 1)) - 1;
  localparam signed [OUT_SUM_W-1:0] OUT_MIN = -(1 <<< (BNQ_OUT_W - 1));
  localparam [BNQ_TIME_W-1:0] OUT_DUE_OFFSET = BNQ_LATENCY - 1;  // decided one cycle ahead

  input wire clk;
  input wire rst_n;

  // SETTINGS
  input wire [BNQ_CFG_W-1:0] csr_cfg0;
  input wire [BNQ_CFG_W-1:0] csr_cfg1;

  // SLOTS
  input wire mlp_valid;
  input wire [BNQ_TAG_W-1:0] mlp_tag;
  input wire [BNQ_SYM_DATA_W-1:0] mlp_lin;
  input wire [BNQ_SYM_DATA_W-1:0] mlp_corr;
  input wire [1:0] mlp_slip;
  input wire mlp_nocorr;
  input wire mlp_done;

  // ARRIVAL STAMPS
  input wire in_stamp_valid;
  input wire [BNQ_TIME_W-1:0] in_stamp;
  input wire drain_hold;  // beats not yet released are lost to the datapath reset
  output wire [BNQ_TIME_W-1:0] out_time;

  // OUTPUT STREAM
  output wire m_axis_tvalid;
  output reg [BNQ_M_TDATA_W-1:0] m_axis_tdata;
  output reg [BNQ_M_TUSER_W-1:0] m_axis_tuser;
  output reg m_axis_tlast;

  // EVENTS
  output wire out_beat;
  output wire out_late;
  output wire out_epoch_done;
  output reg [BNQ_SAT_CNT_W-1:0] out_sat;

  // BEAT ON M_AXIS FOR THE MONITOR
  output reg out_beat_epoch;
  output reg out_beat_estart;  // first beat of an epoch or after either reset

  genvar value;
  integer index;

  // SLOT SETTINGS
  wire out_epoch = mlp_tag[BNQ_TAG_EPOCH];
  wire [OUT_SHIFT_W-1:0] out_shift = out_epoch ? csr_cfg1[BNQ_CFG_OUT_SHIFT+:OUT_SHIFT_W] :
      csr_cfg0[BNQ_CFG_OUT_SHIFT+:OUT_SHIFT_W];
  wire [BNQ_RATE_W-1:0] out_rate = out_epoch ? csr_cfg1[BNQ_CFG_RATE+:BNQ_RATE_W] :
      csr_cfg0[BNQ_CFG_RATE+:BNQ_RATE_W];
  wire out_data = mlp_valid && !mlp_tag[BNQ_TAG_PAD];
  reg [BNQ_LANES-1:0] out_lanes;
  reg [OUT_SUM_W-1:0] out_half;

  always @(*) begin
    case (out_rate)
      BNQ_RATE_4: out_lanes = 4'b1111;
      BNQ_RATE_2: out_lanes = 4'b0011;
      default:    out_lanes = 4'b0001;
    endcase
    case (out_shift)
      2'd0:    out_half = {OUT_SUM_W{1'b0}};
      2'd1:    out_half = {{(OUT_SUM_W - 1) {1'b0}}, 1'b1};
      2'd2:    out_half = {{(OUT_SUM_W - 2) {1'b0}}, 2'b10};
      default: out_half = {{(OUT_SUM_W - 3) {1'b0}}, 3'b100};
    endcase
  end

  // ADD AND REQUANTIZE
  reg [BNQ_M_TDATA_W-1:0] out_o_s1;
  reg [OUT_VALUES-1:0] out_clip_s1;

  generate
    for (value = 0; value < OUT_VALUES; value = value + 1) begin : g_value
      wire signed [OUT_SUM_W-1:0] out_lin = {
        {(OUT_SUM_W - BNQ_SYM_W) {mlp_lin[value*BNQ_SYM_W+BNQ_SYM_W-1]}},
        mlp_lin[value*BNQ_SYM_W+:BNQ_SYM_W]
      };
      wire signed [OUT_SUM_W-1:0] out_corr = {
        {(OUT_SUM_W - BNQ_CORR_W) {mlp_corr[value*BNQ_CORR_W+BNQ_CORR_W-1]}},
        mlp_corr[value*BNQ_CORR_W+:BNQ_CORR_W]
      };
      wire signed [OUT_SUM_W-1:0] out_sum = out_lin + out_corr + $signed(out_half);
      wire signed [OUT_SUM_W-1:0] out_scaled = out_sum >>> out_shift;
      wire out_high = out_scaled > OUT_MAX;
      wire out_low = out_scaled < OUT_MIN;

      always @(posedge clk) begin
        out_o_s1[value*BNQ_OUT_W+:BNQ_OUT_W] <= out_high ? OUT_MAX[BNQ_OUT_W-1:0] :
            out_low ? OUT_MIN[BNQ_OUT_W-1:0] : out_scaled[BNQ_OUT_W-1:0];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_clip_s1[value] <= 1'b0;
        end else begin
          out_clip_s1[value] <= out_data && out_lanes[value/4] && (out_high || out_low);
        end
      end
    end
  endgenerate

  // SLOT FLAGS
  reg out_data_s1;
  reg out_first_s1;
  reg out_sof_s1;
  reg out_last_s1;
  reg out_slip_s1;
  reg out_nocorr_s1;
  reg out_done_s1;
  reg out_epoch_s1;
  reg out_estart_s1;
  reg [BNQ_RATE_W-1:0] out_rate_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data_s1   <= 1'b0;
      out_first_s1  <= 1'b0;
      out_sof_s1    <= 1'b0;
      out_last_s1   <= 1'b0;
      out_slip_s1   <= 1'b0;
      out_nocorr_s1 <= 1'b0;
      out_done_s1   <= 1'b0;
      out_epoch_s1  <= 1'b0;
      out_estart_s1 <= 1'b0;
      out_rate_s1   <= BNQ_RATE_4;
    end else begin
      out_data_s1   <= out_data;
      out_first_s1  <= mlp_tag[BNQ_TAG_BEAT];
      out_sof_s1    <= mlp_tag[BNQ_TAG_SOF];
      out_last_s1   <= mlp_tag[BNQ_TAG_LAST];
      out_slip_s1   <= |mlp_slip;
      out_nocorr_s1 <= mlp_nocorr;
      out_done_s1   <= mlp_done;
      out_epoch_s1  <= out_epoch;
      out_estart_s1 <= mlp_tag[BNQ_TAG_ESTART];
      out_rate_s1   <= out_rate;
    end
  end

  // BEAT ASSEMBLY
  reg [OUT_SLOT_W-1:0] out_pos_q;
  reg [BNQ_M_TDATA_W-1:0] out_beat_data_q;
  reg out_beat_sof_q;
  reg out_beat_sat_q;
  reg out_beat_slip_q;
  reg out_beat_nocorr_q;
  reg out_beat_done_q;
  reg out_beat_estart_q;
  reg [OUT_SLOT_W-1:0] out_last_pos_s1;

  always @(*) begin
    case (out_rate_s1)
      BNQ_RATE_4: out_last_pos_s1 = 2'd0;
      BNQ_RATE_2: out_last_pos_s1 = 2'd1;
      default:    out_last_pos_s1 = 2'd3;
    endcase
  end

  wire [OUT_SLOT_W-1:0] out_pos_s1 = out_first_s1 ? {OUT_SLOT_W{1'b0}} : out_pos_q + 1'b1;
  wire out_complete_s1 = out_data_s1 && (out_pos_s1 == out_last_pos_s1);

  // Symbol m of the beat comes from lane m - S q of slot q.
  reg [BNQ_M_TDATA_W-1:0] out_merged_s1;

  always @(*) begin
    out_merged_s1 = out_first_s1 ? {BNQ_M_TDATA_W{1'b0}} : out_beat_data_q;
    case (out_rate_s1)
      BNQ_RATE_4: begin
        out_merged_s1 = out_o_s1;
      end
      BNQ_RATE_2: begin
        out_merged_s1[out_pos_s1[0]*2*OUT_SYMBOL_W+:2*OUT_SYMBOL_W] = out_o_s1[0+:2*OUT_SYMBOL_W];
      end
      default: begin
        out_merged_s1[out_pos_s1*OUT_SYMBOL_W+:OUT_SYMBOL_W] = out_o_s1[0+:OUT_SYMBOL_W];
      end
    endcase
  end

  wire out_sat_s1 = |out_clip_s1;
  wire out_sof_beat_s1 = out_first_s1 ? out_sof_s1 : out_beat_sof_q;
  wire out_sat_beat_s1 = out_sat_s1 || (!out_first_s1 && out_beat_sat_q);
  wire out_slip_beat_s1 = out_slip_s1 || (!out_first_s1 && out_beat_slip_q);
  wire out_nocorr_beat_s1 = out_nocorr_s1 || (!out_first_s1 && out_beat_nocorr_q);
  wire out_done_beat_s1 = out_done_s1 || (!out_first_s1 && out_beat_done_q);
  wire out_estart_beat_s1 = out_first_s1 ? out_estart_s1 : out_beat_estart_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pos_q         <= {OUT_SLOT_W{1'b0}};
      out_beat_sof_q    <= 1'b0;
      out_beat_sat_q    <= 1'b0;
      out_beat_slip_q   <= 1'b0;
      out_beat_nocorr_q <= 1'b0;
      out_beat_done_q   <= 1'b0;
      out_beat_estart_q <= 1'b0;
    end else if (out_data_s1) begin
      out_pos_q         <= out_pos_s1;
      out_beat_sof_q    <= out_sof_beat_s1;
      out_beat_sat_q    <= out_sat_beat_s1;
      out_beat_slip_q   <= out_slip_beat_s1;
      out_beat_nocorr_q <= out_nocorr_beat_s1;
      out_beat_done_q   <= out_done_beat_s1;
      out_beat_estart_q <= out_estart_beat_s1;
    end
  end

  always @(posedge clk) begin
    if (out_data_s1) begin
      out_beat_data_q <= out_merged_s1;
    end
  end

  // RELEASE BUFFER
  reg [OUT_PTR_W-1:0] out_write_ptr_q;
  reg [OUT_PTR_W-1:0] out_read_ptr_q;
  reg out_head_valid_q;
  wire [OUT_WORD_W-1:0] out_head_word;
  wire [BNQ_M_TUSER_W-1:0] out_user_s1;
  wire out_release;

  assign out_user_s1[OUT_USER_SOF] = out_sof_beat_s1;
  assign out_user_s1[OUT_USER_SAT] = out_sat_beat_s1;
  assign out_user_s1[OUT_USER_SLIP] = out_slip_beat_s1;
  assign out_user_s1[OUT_USER_NOCORR] = out_nocorr_beat_s1;

  wire out_stored = out_write_ptr_q != out_read_ptr_q;
  wire out_read = out_stored && (!out_head_valid_q || out_release);

  bnq_ram_1r1w #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_WORD_W)
  ) u_release_ram (
      .clk  (clk),
      .we   (out_complete_s1),
      .waddr(out_write_ptr_q[OUT_ADDR_W-1:0]),
      .wdata({out_estart_beat_s1, out_epoch_s1, out_done_beat_s1, out_last_s1, out_user_s1, out_merged_s1}),
      .re   (out_read),
      .raddr(out_read_ptr_q[OUT_ADDR_W-1:0]),
      .rdata(out_head_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_write_ptr_q  <= {OUT_PTR_W{1'b0}};
      out_read_ptr_q   <= {OUT_PTR_W{1'b0}};
      out_head_valid_q <= 1'b0;
    end else begin
      if (out_complete_s1) begin
        out_write_ptr_q <= out_write_ptr_q + 1'b1;
      end
      if (out_read) begin
        out_read_ptr_q   <= out_read_ptr_q + 1'b1;
        out_head_valid_q <= 1'b1;
      end else if (out_release) begin
        out_head_valid_q <= 1'b0;
      end
    end
  end

  // STAMP QUEUE
  // Each entry holds the cycle before the beat is due, so the output register is loaded in that cycle.
  reg [BNQ_TIME_W-1:0] out_due_q[0:OUT_DEPTH-1];
  reg [OUT_PTR_W-1:0] out_stamp_write_ptr_q;
  reg [OUT_PTR_W-1:0] out_stamp_read_ptr_q;
  reg [BNQ_TIME_W-1:0] out_time_q;

  always @(posedge clk) begin
    if (in_stamp_valid) begin
      out_due_q[out_stamp_write_ptr_q[OUT_ADDR_W-1:0]] <= in_stamp + OUT_DUE_OFFSET;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_stamp_write_ptr_q <= {OUT_PTR_W{1'b0}};
      out_stamp_read_ptr_q  <= {OUT_PTR_W{1'b0}};
      out_time_q            <= {BNQ_TIME_W{1'b0}};
    end else begin
      out_time_q <= out_time_q + 1'b1;
      if (in_stamp_valid) begin
        out_stamp_write_ptr_q <= out_stamp_write_ptr_q + 1'b1;
      end
      if (out_release) begin
        out_stamp_read_ptr_q <= out_stamp_read_ptr_q + 1'b1;
      end
    end
  end

  assign out_time = out_time_q;

  // STAMP AGE
  // An entry that has seen two ticks has been queued for at least 2^14 cycles and leaves as late at once,
  // because its wait can have wrapped while the source paused. With fewer ticks its wait is exact.
  reg [OUT_DEPTH-1:0] out_aged_once_q;
  reg [OUT_DEPTH-1:0] out_aged_twice_q;
  wire out_tick = out_time_q[OUT_TICK_W-1:0] == {OUT_TICK_W{1'b0}};
  wire [OUT_DEPTH-1:0] out_stamp_entry = {{(OUT_DEPTH - 1) {1'b0}}, in_stamp_valid} <<
      out_stamp_write_ptr_q[OUT_ADDR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_aged_once_q  <= {OUT_DEPTH{1'b0}};
      out_aged_twice_q <= {OUT_DEPTH{1'b0}};
    end else if (out_tick) begin
      out_aged_once_q  <= ~out_stamp_entry;
      out_aged_twice_q <= out_aged_once_q & ~out_stamp_entry;
    end else begin
      out_aged_once_q  <= out_aged_once_q & ~out_stamp_entry;
      out_aged_twice_q <= out_aged_twice_q & ~out_stamp_entry;
    end
  end

  // RELEASE TIME
  wire [BNQ_TIME_W-1:0] out_head_due = out_due_q[out_stamp_read_ptr_q[OUT_ADDR_W-1:0]];
  wire [BNQ_TIME_W-1:0] out_wait = out_time_q - out_head_due;
  wire out_overdue = out_aged_twice_q[out_stamp_read_ptr_q[OUT_ADDR_W-1:0]];
  wire out_reached = out_overdue || !out_wait[BNQ_TIME_W-1];
  wire out_behind = out_overdue || (out_reached && (out_wait != {BNQ_TIME_W{1'b0}}));
  wire out_stamped = out_stamp_write_ptr_q != out_stamp_read_ptr_q;

  assign out_release = out_head_valid_q && out_stamped && out_reached;

  // OUTPUT REGISTERS
  reg out_valid_q;
  reg out_beat_q;
  reg out_late_q;
  reg out_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q    <= 1'b0;
      m_axis_tuser   <= {BNQ_M_TUSER_W{1'b0}};
      m_axis_tlast   <= 1'b0;
      out_beat_epoch <= 1'b0;
      out_beat_estart <= 1'b0;
      out_beat_q     <= 1'b0;
      out_late_q     <= 1'b0;
      out_done_q     <= 1'b0;
    end else begin
      out_valid_q    <= out_release;
      out_beat_q     <= out_release;
      out_late_q     <= out_release && out_behind;
      out_done_q     <= out_release && out_head_word[OUT_WORD_DONE];
      if (out_release) begin
        m_axis_tuser <= out_head_word[OUT_WORD_USER+:BNQ_M_TUSER_W];
        m_axis_tlast <= out_head_word[OUT_WORD_LAST];
        out_beat_epoch <= out_head_word[OUT_WORD_EPOCH];
        out_beat_estart <= out_head_word[OUT_WORD_ESTART];
      end
    end
  end

  always @(posedge clk) begin
    if (out_release) begin
      m_axis_tdata <= out_head_word[0+:BNQ_M_TDATA_W];
    end
  end

  // The write that sets DP_RESET stops every release from the next cycle on.
  assign m_axis_tvalid  = out_valid_q && !drain_hold;
  assign out_beat       = out_beat_q && !drain_hold;
  assign out_late       = out_late_q && !drain_hold;
  assign out_epoch_done = out_done_q && !drain_hold;

  // SATURATION COUNT
  reg [BNQ_SAT_CNT_W-1:0] out_clip_count;

  always @(*) begin
    out_clip_count = {BNQ_SAT_CNT_W{1'b0}};
    for (index = 0; index < OUT_VALUES; index = index + 1) begin
      out_clip_count = out_clip_count + {{(BNQ_SAT_CNT_W - 1) {1'b0}}, out_clip_s1[index]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sat <= {BNQ_SAT_CNT_W{1'b0}};
    end else begin
      out_sat <= out_clip_count;
    end
  end

endmodule

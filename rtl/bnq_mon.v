// Event and saturation counters behind the register file.
module bnq_mon (
    clk,
    rst_n,
    csr_cnt_clear,
    csr_mon_addr,
    mon_rdata,
    in_beat,
    in_overrun,
    in_short,
    out_beat,
    out_late,
    cpr_valid,
    cpr_tag,
    cpr_slip,
    adapt_sing,
    in_sat_agc,
    mimo_sat,
    cpr_sat_nco,
    cpr_sat_out,
    adapt_sat_err,
    in_sat_loop,
    adapt_sat_loop,
    cpr_sat_loop,
    mlp_sat_in,
    mlp_sat_hid,
    mlp_sat_out,
    out_sat,
    mon_sat_evt,
    mon_slip_evt
);

  `include "bnq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire csr_cnt_clear;
  input wire [7:0] csr_mon_addr;
  output wire [31:0] mon_rdata;
  // EVENTS
  input wire in_beat;
  input wire in_overrun;
  input wire in_short;
  input wire out_beat;
  input wire out_late;
  input wire cpr_valid;
  input wire [BNQ_TAG_W-1:0] cpr_tag;
  input wire [1:0] cpr_slip;
  input wire adapt_sing;
  // CLIPPED VALUES PER CYCLE
  input wire [5:0] in_sat_agc;
  input wire [5:0] mimo_sat;
  input wire [5:0] cpr_sat_nco;
  input wire [5:0] cpr_sat_out;
  input wire [5:0] adapt_sat_err;
  input wire [5:0] in_sat_loop;
  input wire [BNQ_LOOP_CNT_W-1:0] adapt_sat_loop;
  input wire [5:0] cpr_sat_loop;
  input wire [5:0] mlp_sat_in;
  input wire [BNQ_HID_CNT_W-1:0] mlp_sat_hid;
  input wire [BNQ_MLP_OUT_CNT_W-1:0] mlp_sat_out;
  input wire [5:0] out_sat;
  output wire mon_sat_evt;
  output wire mon_slip_evt;

  localparam CNT_W = 32;
  localparam INC_W = BNQ_HID_CNT_W + 1;  // widest count, and three loop counts summed
  localparam EVENT_N = 8;
  localparam COUNTER_N = EVENT_N + BNQ_SP_N;

  // Counter index is the word index from CNT_OVERRUN.
  localparam IDX_OVERRUN = 0;
  localparam IDX_LATE = 1;
  localparam IDX_SLIP_X = 2;
  localparam IDX_SLIP_Y = 3;
  localparam IDX_SING = 4;
  localparam IDX_SHORT = 5;
  localparam IDX_BEATS_IN = 6;
  localparam IDX_BEATS_OUT = 7;
  localparam IDX_SAT = EVENT_N;

  // INCREMENTS
  wire mon_data_slot = cpr_valid && !cpr_tag[BNQ_TAG_PAD];
  wire mon_slip_x = mon_data_slot && cpr_slip[0];
  wire mon_slip_y = mon_data_slot && cpr_slip[1];

  wire [INC_W-1:0] mon_sat_loop = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, in_sat_loop} +
      {{(INC_W - BNQ_LOOP_CNT_W) {1'b0}}, adapt_sat_loop} + {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, cpr_sat_loop};

  wire [COUNTER_N*INC_W-1:0] mon_inc;
  assign mon_inc[IDX_OVERRUN*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, in_overrun};
  assign mon_inc[IDX_LATE*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, out_late};
  assign mon_inc[IDX_SLIP_X*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, mon_slip_x};
  assign mon_inc[IDX_SLIP_Y*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, mon_slip_y};
  assign mon_inc[IDX_SING*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, adapt_sing};
  assign mon_inc[IDX_SHORT*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, in_short};
  assign mon_inc[IDX_BEATS_IN*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, in_beat};
  assign mon_inc[IDX_BEATS_OUT*INC_W+:INC_W] = {{(INC_W - 1) {1'b0}}, out_beat};
  assign mon_inc[(IDX_SAT+BNQ_SP_AGC)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, in_sat_agc};
  assign mon_inc[(IDX_SAT+BNQ_SP_MIMO)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, mimo_sat};
  assign mon_inc[(IDX_SAT+BNQ_SP_NCO)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, cpr_sat_nco};
  assign mon_inc[(IDX_SAT+BNQ_SP_CPR)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, cpr_sat_out};
  assign mon_inc[(IDX_SAT+BNQ_SP_ERR)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, adapt_sat_err};
  assign mon_inc[(IDX_SAT+BNQ_SP_LOOP)*INC_W+:INC_W] = mon_sat_loop;
  assign mon_inc[(IDX_SAT+BNQ_SP_MLP_IN)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, mlp_sat_in};
  assign mon_inc[(IDX_SAT+BNQ_SP_MLP_HID)*INC_W+:INC_W] = {{(INC_W - BNQ_HID_CNT_W) {1'b0}}, mlp_sat_hid};
  assign mon_inc[(IDX_SAT+BNQ_SP_MLP_OUT)*INC_W+:INC_W] = {{(INC_W - BNQ_MLP_OUT_CNT_W) {1'b0}}, mlp_sat_out};
  assign mon_inc[(IDX_SAT+BNQ_SP_OUT)*INC_W+:INC_W] = {{(INC_W - BNQ_SAT_CNT_W) {1'b0}}, out_sat};

  // SATURATING COUNTERS
  // Clear takes priority, so an event in the clear cycle is not counted.
  wire [COUNTER_N*CNT_W-1:0] mon_count;
  genvar index;
  generate
    for (index = 0; index < COUNTER_N; index = index + 1) begin : g_counter
      reg [CNT_W-1:0] count_q;
      wire [CNT_W:0] count_sum = {1'b0, count_q} +
          {{(CNT_W + 1 - INC_W) {1'b0}}, mon_inc[index*INC_W+:INC_W]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {CNT_W{1'b0}};
        end else if (csr_cnt_clear) begin
          count_q <= {CNT_W{1'b0}};
        end else if (count_sum[CNT_W]) begin
          count_q <= {CNT_W{1'b1}};
        end else begin
          count_q <= count_sum[CNT_W-1:0];
        end
      end

      assign mon_count[index*CNT_W+:CNT_W] = count_q;
    end
  endgenerate

  // EVENTS TO THE ERROR REGISTER
  reg mon_sat_evt_q;
  reg mon_slip_evt_q;

  wire mon_sat_any = |{
    in_sat_agc,
    mimo_sat,
    cpr_sat_nco,
    cpr_sat_out,
    adapt_sat_err,
    in_sat_loop,
    adapt_sat_loop,
    cpr_sat_loop,
    mlp_sat_in,
    mlp_sat_hid,
    mlp_sat_out,
    out_sat
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_sat_evt_q  <= 1'b0;
      mon_slip_evt_q <= 1'b0;
    end else begin
      mon_sat_evt_q  <= mon_sat_any;
      mon_slip_evt_q <= mon_slip_x || mon_slip_y;
    end
  end

  assign mon_sat_evt  = mon_sat_evt_q;
  assign mon_slip_evt = mon_slip_evt_q;

  // READ MUX
  // The table is padded to 32 words so that no index passes its end.
  localparam READ_N = 32;
  wire [READ_N*CNT_W-1:0] mon_read_table = {{((READ_N - COUNTER_N) * CNT_W) {1'b0}}, mon_count};
  wire mon_read_hit = csr_mon_addr < READ_N;

  assign mon_rdata = mon_read_hit ? mon_read_table[csr_mon_addr[4:0]*CNT_W+:CNT_W] : 32'd0;

endmodule

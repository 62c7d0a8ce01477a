// Snapshot of the taps, unwrapped phases and NCO state met by one input slot.
module bnq_mon_snap (
    clk,
    rst_n,
    dp_rst_n,
    csr_snap,
    csr_mon_addr,
    csr_tap_word,
    mon_snap_arm,
    in_snap,
    mimo_snap,
    mimo_taps_used,
    cpr_snap_nco,
    cpr_snap_theta,
    cpr_snap_freq,
    cpr_snap_unw,
    cpr_snap_u,
    snap_rdata,
    snap_tap_rdata
);

  `include "bnq_defs.vh"
  `include "bnq_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire dp_rst_n;

  // REGISTER ACCESS
  input wire csr_snap;  // cycle after a CTRL write with SNAP set
  input wire [7:0] csr_mon_addr;
  input wire [5:0] csr_tap_word;  // 16 f + k
  output reg [31:0] snap_rdata;
  output wire [31:0] snap_tap_rdata;

  // SNAPSHOT SLOT
  output wire mon_snap_arm;
  input wire in_snap;  // an arriving beat took the mark
  input wire mimo_snap;
  input wire [BNQ_TAPS_W-1:0] mimo_taps_used;
  input wire cpr_snap_nco;
  input wire [BNQ_NCO_W-1:0] cpr_snap_theta;
  input wire [BNQ_NCO_W-1:0] cpr_snap_freq;
  input wire cpr_snap_unw;
  input wire [BNQ_POLS*BNQ_PHASE_W-1:0] cpr_snap_u;

  localparam FIELDS = 3;  // taps, NCO, unwrapped phases
  localparam [FIELDS-1:0] ALL_FIELDS = {FIELDS{1'b1}};

  // Register index is the word index from CNT_OVERRUN.
  localparam [15:0] OFFSET_STATUS = BNQ_REG_MON_STATUS - BNQ_REG_CNT_OVERRUN;
  localparam [15:0] OFFSET_U = BNQ_REG_SNAP_U - BNQ_REG_CNT_OVERRUN;
  localparam [15:0] OFFSET_THETA = BNQ_REG_SNAP_THETA - BNQ_REG_CNT_OVERRUN;
  localparam [15:0] OFFSET_FREQ = BNQ_REG_SNAP_FREQ - BNQ_REG_CNT_OVERRUN;
  localparam [7:0] IDX_STATUS = OFFSET_STATUS[9:2];
  localparam [7:0] IDX_U = OFFSET_U[9:2];
  localparam [7:0] IDX_THETA = OFFSET_THETA[9:2];
  localparam [7:0] IDX_FREQ = OFFSET_FREQ[9:2];

  // ARMING
  // A snapshot is armed until a beat takes the mark and busy until its last field is stored.
  // The datapath reset disarms it in the cycle it starts, and a SNAP of the same write arms anew.
  reg snap_armed_q;
  reg snap_busy_q;
  reg snap_done_q;
  reg snap_dp_q;
  reg [FIELDS-1:0] snap_got_q;

  wire snap_wait = snap_armed_q || snap_busy_q;
  wire snap_dp_start = snap_dp_q && !dp_rst_n;
  wire snap_start = csr_snap && (!snap_wait || snap_dp_start);
  wire [FIELDS-1:0] snap_store = {cpr_snap_unw, cpr_snap_nco, mimo_snap} & {FIELDS{snap_busy_q}};
  wire [FIELDS-1:0] snap_got_next = snap_got_q | snap_store;

  assign mon_snap_arm = snap_armed_q || snap_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_armed_q <= 1'b0;
      snap_busy_q  <= 1'b0;
      snap_done_q  <= 1'b0;
      snap_dp_q    <= 1'b0;
      snap_got_q   <= {FIELDS{1'b0}};
    end else begin
      snap_dp_q <= dp_rst_n;
      if (snap_start) begin
        snap_armed_q <= !in_snap;
        snap_busy_q  <= in_snap;
        snap_done_q  <= 1'b0;
        snap_got_q   <= {FIELDS{1'b0}};
      end else if (snap_dp_start) begin
        snap_armed_q <= 1'b0;
        snap_busy_q  <= 1'b0;
        snap_got_q   <= {FIELDS{1'b0}};
      end else begin
        if (snap_armed_q && in_snap) begin
          snap_armed_q <= 1'b0;
          snap_busy_q  <= 1'b1;
        end
        if (snap_busy_q && (snap_got_next == ALL_FIELDS)) begin
          snap_busy_q <= 1'b0;
          snap_done_q <= 1'b1;
          snap_got_q  <= {FIELDS{1'b0}};
        end else begin
          snap_got_q <= snap_got_next;
        end
      end
    end
  end

  // FIELDS
  reg [BNQ_TAPS_W-1:0] snap_taps_q;
  reg [BNQ_NCO_W-1:0] snap_theta_q;
  reg [BNQ_NCO_W-1:0] snap_freq_q;
  reg [BNQ_POLS*BNQ_PHASE_W-1:0] snap_u_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_taps_q  <= {BNQ_TAPS_W{1'b0}};
      snap_theta_q <= {BNQ_NCO_W{1'b0}};
      snap_freq_q  <= {BNQ_NCO_W{1'b0}};
      snap_u_q     <= {(BNQ_POLS * BNQ_PHASE_W) {1'b0}};
    end else begin
      if (snap_store[0]) begin
        snap_taps_q <= mimo_taps_used;
      end
      if (snap_store[1]) begin
        snap_theta_q <= cpr_snap_theta;
        snap_freq_q  <= cpr_snap_freq;
      end
      if (snap_store[2]) begin
        snap_u_q <= cpr_snap_u;
      end
    end
  end

  // READ
  localparam TAP_PAIR_W = 2 * BNQ_TAP_W;

  always @(*) begin
    case (csr_mon_addr)
      IDX_STATUS: begin
        snap_rdata = 32'd0;
        snap_rdata[BNQ_MON_STATUS_SNAP_DONE] = snap_done_q;
        snap_rdata[BNQ_MON_STATUS_SNAP_WAIT] = snap_wait;
      end
      IDX_U:     snap_rdata = snap_u_q;
      IDX_THETA: snap_rdata = {{(32 - BNQ_NCO_W) {1'b0}}, snap_theta_q};
      IDX_FREQ:  snap_rdata = {{(32 - BNQ_NCO_W) {1'b0}}, snap_freq_q};
      default:   snap_rdata = 32'd0;
    endcase
  end

  // Tap k of filter f sits at word 16 f + k of the page and at 15 f + k in the taps bus.
  wire snap_tap_hole = csr_tap_word[3:0] == 4'd15;
  wire [5:0] snap_tap_index = snap_tap_hole ? 6'd0 :
      {2'b00, csr_tap_word[3:0]} + 6'd15 * {4'd0, csr_tap_word[5:4]};
  wire [64*TAP_PAIR_W-1:0] snap_tap_table = {{((64 - 4 * BNQ_NTAPS) * TAP_PAIR_W) {1'b0}}, snap_taps_q};
  wire [TAP_PAIR_W-1:0] snap_tap = snap_tap_table[snap_tap_index*TAP_PAIR_W+:TAP_PAIR_W];

  assign snap_tap_rdata = snap_tap_hole ? 32'd0 : {
    {(16 - BNQ_TAP_W) {1'b0}}, snap_tap[BNQ_TAP_W+:BNQ_TAP_W], {(16 - BNQ_TAP_W) {1'b0}}, snap_tap[0+:BNQ_TAP_W]
  };

endmodule

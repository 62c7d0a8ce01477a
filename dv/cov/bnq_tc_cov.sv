// Test plan cover points of the test-chip AXI slave.
module bnq_tc_axi_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] s_axi_awburst,
    input logic       s_axi_awvalid,
    input logic       s_axi_awready,
    input logic [1:0] s_axi_bresp,
    input logic       s_axi_bvalid,
    input logic       s_axi_bready,
    input logic [1:0] s_axi_arburst,
    input logic       s_axi_arvalid,
    input logic       s_axi_arready,
    input logic [1:0] s_axi_rresp,
    input logic       s_axi_rvalid,
    input logic       s_axi_rready,
    input logic       tc_play_busy
);

  `include "bnq_tc_defs.vh"

  logic aw_accept;
  logic ar_accept;
  logic slverr;

  assign aw_accept = s_axi_awvalid && s_axi_awready;
  assign ar_accept = s_axi_arvalid && s_axi_arready;
  assign slverr = (s_axi_bvalid && s_axi_bready && s_axi_bresp == BNQ_AXI_SLVERR) ||
      (s_axi_rvalid && s_axi_rready && s_axi_rresp == BNQ_AXI_SLVERR);

  // BURST TYPES
  c_tc_write_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) aw_accept && s_axi_awburst == BNQ_AXI_FIXED);
  c_tc_write_incr :
  cover property (@(posedge clk) disable iff (!rst_n) aw_accept && s_axi_awburst == BNQ_AXI_INCR);
  c_tc_write_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) aw_accept && s_axi_awburst == BNQ_AXI_WRAP);
  c_tc_read_fixed :
  cover property (@(posedge clk) disable iff (!rst_n) ar_accept && s_axi_arburst == BNQ_AXI_FIXED);
  c_tc_read_incr :
  cover property (@(posedge clk) disable iff (!rst_n) ar_accept && s_axi_arburst == BNQ_AXI_INCR);
  c_tc_read_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) ar_accept && s_axi_arburst == BNQ_AXI_WRAP);

  // ERRORS DURING A RUN
  c_tc_slverr_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) slverr && tc_play_busy);

endmodule

// Test plan cover points of the test-chip run control.
module bnq_tc_ctrl_cov (
    input logic clk,
    input logic rst_n,
    input logic tc_refuse,
    input logic tc_run_abort,
    input logic tc_cap_full
);

  c_tc_refused :
  cover property (@(posedge clk) disable iff (!rst_n) tc_refuse);
  c_tc_abort :
  cover property (@(posedge clk) disable iff (!rst_n) tc_run_abort);
  c_tc_full :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(tc_cap_full));

endmodule

// Test plan cover points of the test-chip comparator locks.
module bnq_tc_cmp_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       cmp_clear,
    input logic       cmp_beat_s1,
    input logic       cmp_opens_s1,
    input logic       cmp_first_s1,
    input logic       cmp_closes_s6,
    input logic [1:0] tc_rot_x,
    input logic [1:0] tc_rot_y,
    input logic       tc_swap
);

  // LOCK EVENTS
  // The outputs hold the chosen lock in the cycle after the window's close reaches stage 6.
  logic lock_chosen;
  logic slip_window;  // the open window was started by a slip
  logic relock;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      lock_chosen <= 1'b0;
      slip_window <= 1'b0;
      relock <= 1'b0;
    end else begin
      lock_chosen <= cmp_closes_s6 && !cmp_clear;
      relock <= cmp_closes_s6 && !cmp_clear && slip_window;
      if (cmp_clear) slip_window <= 1'b0;
      else if (cmp_beat_s1 && cmp_opens_s1) slip_window <= !cmp_first_s1;
    end

  // ROTATIONS SEEN
  // A lock point counts once both polarizations have locked to its rotation under its
  // assignment, in one lock or in two.
  logic [3:0] seen_x[2];
  logic [3:0] seen_y[2];

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      seen_x <= '{default: '0};
      seen_y <= '{default: '0};
    end else if (lock_chosen) begin
      seen_x[tc_swap][tc_rot_x] <= 1'b1;
      seen_y[tc_swap][tc_rot_y] <= 1'b1;
    end

  function automatic logic lock_reaches(input logic swap, input logic [1:0] rotation);
    return lock_chosen && tc_swap == swap &&
        ((tc_rot_x == rotation && (tc_rot_y == rotation || seen_y[swap][rotation])) ||
         (tc_rot_y == rotation && seen_x[swap][rotation]));
  endfunction

  c_tc_lock_straight_0 :
  cover property (@(posedge clk) disable iff (!rst_n) lock_reaches(1'b0, 2'd0));
  c_tc_lock_straight_1 :
  cover property (@(posedge clk) disable iff (!rst_n) lock_reaches(1'b0, 2'd1));
  c_tc_lock_straight_2 :
  cover property (@(posedge clk) disable iff (!rst_n) lock_reaches(1'b0, 2'd2));
  c_tc_lock_straight_3 :
  cover property (@(posedge clk) disable iff (!rst_n) lock_reaches(1'b0, 2'd3));
  c_tc_lock_swapped_0 :
  cover property (@(posedge clk) disable iff (!rst_n) lock_reaches(1'b1, 2'd0));
  c_tc_lock_swapped_1 :
  cover property (@(posedge clk) disable iff (!rst_n) lock_reaches(1'b1, 2'd1));
  c_tc_lock_swapped_2 :
  cover property (@(posedge clk) disable iff (!rst_n) lock_reaches(1'b1, 2'd2));
  c_tc_lock_swapped_3 :
  cover property (@(posedge clk) disable iff (!rst_n) lock_reaches(1'b1, 2'd3));

  // RE-LOCK AFTER A SLIP
  c_tc_relock :
  cover property (@(posedge clk) disable iff (!rst_n) relock);

endmodule

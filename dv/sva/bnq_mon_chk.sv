module bnq_mon_chk (
    clk,
    rst_n,
    csr_cnt_clear,
    mon_inc,
    mon_count,
    mon_cnt_rdata,
    csr_mon_addr,
    cpr_valid,
    cpr_tag,
    cpr_slip,
    mon_sat_evt,
    mon_slip_evt
);

  `include "bnq_defs.vh"

  localparam INC_W = BNQ_HID_CNT_W + 1;
  localparam COUNTER_N = 8 + BNQ_SP_N;

  input logic clk;
  input logic rst_n;
  input logic csr_cnt_clear;
  input logic [COUNTER_N*INC_W-1:0] mon_inc;
  input logic [COUNTER_N*32-1:0] mon_count;
  input logic [31:0] mon_cnt_rdata;
  input logic [7:0] csr_mon_addr;
  input logic cpr_valid;
  input logic [BNQ_TAG_W-1:0] cpr_tag;
  input logic [1:0] cpr_slip;
  input logic mon_sat_evt;
  input logic mon_slip_evt;

  // READ DATA
  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      csr_mon_addr
  ) |-> !$isunknown(
      mon_cnt_rdata
  ))
  else $error("bnq_mon: X on the counter read data");

  // A counter only moves up, except on a clear.
  a_count_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      csr_mon_addr
  ) && !$past(
      csr_cnt_clear
  ) && $past(
      rst_n
  ) |-> mon_cnt_rdata >= $past(
      mon_cnt_rdata
  ))
  else $error("bnq_mon: counter at word %0d went down", csr_mon_addr);

  // CLEAR
  // The counters keep their old values in the cycle of csr_cnt_clear. No counter is read then,
  // because the register file still holds the word of the CTRL write.
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cnt_clear |-> mon_cnt_rdata == 32'd0)
  else $error("bnq_mon: counter at word %0d read in the clear cycle", csr_mon_addr);

  // The increment of the cycle in which the clear acts is the new count.
  for (genvar index = 0; index < COUNTER_N; index++) begin : g_clear
    a_clear_counts_increment :
    assert property (@(posedge clk) disable iff (!rst_n) csr_cnt_clear |=> mon_count[index*32+:32] ==
        32'($past(
        mon_inc[index*INC_W+:INC_W]
    )))
    else $error("bnq_mon: counter at word %0d lost the increment of the clear cycle", index);
  end

  // SLIP EVENTS
  a_slip_data_only :
  assert property (@(posedge clk) disable iff (!rst_n) mon_slip_evt |-> $past(
      cpr_valid && !cpr_tag[BNQ_TAG_PAD] && (cpr_slip != 2'b00)
  ))
  else $error("bnq_mon: slip event without a data slot with a slip flag");

  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({mon_sat_evt, mon_slip_evt}))
  else $error("bnq_mon: X on an event output");

endmodule

module bnq_mon_est_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        m_axis_tvalid,
    input logic        est_last_s0,
    input logic        est_end_s6,
    input logic [15:0] est_seq_q,
    input logic [31:0] est_x_q,
    input logic [31:0] est_y_q,
    input logic [31:0] est_rdata
);

  // BLOCK ENDS
  a_end_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) est_end_s6 |-> $past(
      m_axis_tvalid && est_last_s0, 6
  ))
  else $error("bnq_mon_est: block end without a last beat six cycles before");

  a_last_beat_ends :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && est_last_s0 |-> ##6 est_end_s6)
  else $error("bnq_mon_est: last beat of a block without a block end");

  // RESULTS CHANGE TOGETHER
  a_results_with_seq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && ($changed(
      est_x_q
  ) || $changed(
      est_y_q
  )) |-> $changed(
      est_seq_q
  ))
  else $error("bnq_mon_est: MON_X or MON_Y changed without SEQ");

  a_seq_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      est_seq_q
  ) |-> $past(
      est_end_s6
  ))
  else $error("bnq_mon_est: SEQ changed outside a block end");

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(est_rdata))
  else $error("bnq_mon_est: X on est_rdata");

endmodule

module bnq_mon_snap_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        mon_snap_arm,
    input logic        in_snap,
    input logic        snap_wait,
    input logic        snap_busy_q,
    input logic        snap_done_q,
    input logic [ 2:0] snap_store,
    input logic [ 2:0] snap_got_q,
    input logic [31:0] snap_u_q
);

  // FLAGS
  a_wait_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(snap_wait && snap_done_q))
  else $error("bnq_mon_snap: SNAP_WAIT and SNAP_DONE together");

  a_mark_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) in_snap |-> mon_snap_arm)
  else $error("bnq_mon_snap: a beat took the mark while no snapshot was armed");

  // FIELDS
  a_store_once :
  assert property (@(posedge clk) disable iff (!rst_n) (snap_store & snap_got_q) == 3'b000)
  else $error("bnq_mon_snap: a field stored twice in one snapshot");

  a_u_in_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      snap_u_q
  ) |-> $past(
      snap_busy_q
  ))
  else $error("bnq_mon_snap: SNAP_U changed outside a snapshot");

endmodule

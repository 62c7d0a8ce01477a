module bnq_mon_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        csr_cnt_clear,
    input logic [31:0] mon_rdata,
    input logic [ 7:0] csr_mon_addr,
    input logic        cpr_valid,
    input logic [ 7:0] cpr_tag,
    input logic [ 1:0] cpr_slip,
    input logic        mon_sat_evt,
    input logic        mon_slip_evt
);

  // READ DATA
  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      csr_mon_addr
  ) |-> !$isunknown(
      mon_rdata
  ))
  else $error("bnq_mon: X on mon_rdata");

  // A counter only moves up, except on a clear.
  a_count_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      csr_mon_addr
  ) && !$past(
      csr_cnt_clear
  ) && $past(
      rst_n
  ) |-> mon_rdata >= $past(
      mon_rdata
  ))
  else $error("bnq_mon: counter at word %0d went down", csr_mon_addr);

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cnt_clear |=> mon_rdata == 32'd0)
  else $error("bnq_mon: counter at word %0d not cleared", csr_mon_addr);

  // SLIP EVENTS
  a_slip_data_only :
  assert property (@(posedge clk) disable iff (!rst_n) mon_slip_evt |-> $past(
      cpr_valid && !cpr_tag[0] && (cpr_slip != 2'b00)
  ))
  else $error("bnq_mon: slip event without a data slot with a slip flag");

  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({mon_sat_evt, mon_slip_evt}))
  else $error("bnq_mon: X on an event output");

endmodule

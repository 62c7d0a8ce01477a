module bnq_out_chk (
    clk,
    rst_n,
    mlp_valid,
    mlp_tag,
    in_stamp_valid,
    in_stamp,
    out_time,
    m_axis_tvalid,
    out_beat,
    out_late,
    out_epoch_done,
    out_data_s1,
    out_first_s1,
    out_complete_s1,
    out_release,
    out_write_ptr_q,
    out_read_ptr_q,
    out_stamp_write_ptr_q,
    out_stamp_read_ptr_q
);

  `include "bnq_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic mlp_valid;
  input logic [BNQ_TAG_W-1:0] mlp_tag;
  input logic in_stamp_valid;
  input logic [15:0] in_stamp;
  input logic [15:0] out_time;
  input logic m_axis_tvalid;
  input logic out_beat;
  input logic out_late;
  input logic out_epoch_done;
  input logic out_data_s1;
  input logic out_first_s1;
  input logic out_complete_s1;
  input logic out_release;
  input logic [7:0] out_write_ptr_q;
  input logic [7:0] out_read_ptr_q;
  input logic [7:0] out_stamp_write_ptr_q;
  input logic [7:0] out_stamp_read_ptr_q;

  localparam logic [7:0] Depth = 8'd128;
  localparam int Latency = 128;

  // KNOWN CONTROLS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_axis_tvalid, out_beat, out_late, out_epoch_done}
  ))
  else $error("bnq_out: unknown control output");

  a_slot_known :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_valid |-> !$isunknown(mlp_tag))
  else $error("bnq_out: unknown tag on a valid slot");

  // EVENTS WITH THE BEAT
  a_beat_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) out_beat == m_axis_tvalid)
  else $error("bnq_out: out_beat differs from m_axis_tvalid");

  a_late_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_late |-> m_axis_tvalid)
  else $error("bnq_out: out_late without a beat");

  a_done_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_epoch_done |-> m_axis_tvalid)
  else $error("bnq_out: out_epoch_done without a beat");

  // QUEUE LIMITS
  a_stamp_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_stamp_valid |-> (8'(out_stamp_write_ptr_q - out_stamp_read_ptr_q) < Depth) || out_release)
  else $error("bnq_out: stamp queue overflow");

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_complete_s1 |-> 8'(out_write_ptr_q - out_read_ptr_q) < Depth)
  else $error("bnq_out: release buffer overflow");

  a_stamp_before_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_release |-> out_stamp_write_ptr_q != out_stamp_read_ptr_q)
  else $error("bnq_out: a beat released without a stamp");

  // BEAT ASSEMBLY
  logic out_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q <= 1'b0;
    end else if (out_data_s1) begin
      out_open_q <= !out_complete_s1;
    end
  end

  a_beat_starts_closed :
  assert property (@(posedge clk) disable iff (!rst_n) out_data_s1 && out_first_s1 |-> !out_open_q)
  else $error("bnq_out: a BEAT slot arrived before the previous beat was complete");

  a_slot_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n) out_data_s1 && !out_first_s1 |-> out_open_q)
  else $error("bnq_out: a data slot outside any beat");

  // RELEASE TIME
  // Stamps are queued here on their own so that every release is held against its own arrival. The
  // arrival is kept as a full cycle count, so a beat held across a long pause is still measured exactly.
  longint chk_cycle;
  longint chk_arrivals[$];
  longint chk_wait;
  logic chk_stamp_known;

  always_comb begin
    chk_stamp_known = chk_arrivals.size() != 0;
    chk_wait = chk_stamp_known ? chk_cycle - chk_arrivals[0] : 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cycle = 0;
      chk_arrivals.delete();
    end else begin
      if (m_axis_tvalid) begin
        if (!chk_stamp_known) begin
          $error("bnq_out: beat released with no stamp outstanding");
        end else begin
          if (out_late ? chk_wait <= Latency : chk_wait != Latency) begin
            $error("bnq_out: beat released %0d cycles after arrival, late flag %0b", chk_wait,
                   out_late);
          end
          void'(chk_arrivals.pop_front());
        end
      end
      if (in_stamp_valid) begin
        chk_arrivals.push_back(chk_cycle - longint'(16'(out_time - in_stamp)));
      end
      chk_cycle = chk_cycle + 1;
    end
  end

endmodule

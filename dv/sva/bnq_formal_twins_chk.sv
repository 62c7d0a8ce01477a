module bnq_in_twin_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tuser,
    input logic [180:0] csr_cfg0,
    input logic [180:0] csr_cfg1,
    input logic         csr_epoch,
    input logic [ 15:0] out_time,
    input logic         in_land,
    input logic         in_beat,
    input logic         in_overrun,
    input logic         in_stamp_valid,
    input logic [ 15:0] in_stamp,
    input logic         in_cut_valid_q,
    input logic         drain_hold,
    input logic         in_valid,
    input logic [  8:0] in_tag
);

  localparam int Places = 4;
  localparam int StampLimit = 3;
  localparam int TagPad = 0;
  localparam int TagEpoch = 1;
  localparam int TagBeat = 4;
  localparam int CutDelay = 3;

  // REFERENCE BUFFER
  // Arrival times of the beats kept and not yet stamped, oldest first. A frame
  // start that overruns drops the last kept beat, and a hold cycle drops them all.
  logic [15:0] kept_q[Places];
  logic [2:0] count_q;
  logic [2:0] stall_q;
  logic epoch_q;
  logic hold_q;
  logic rst_q;

  wire keep = in_beat && (!in_overrun || s_axis_tuser);
  wire replace = in_beat && in_overrun && s_axis_tuser;

  logic [15:0] kept_next[Places];
  logic [2:0] count_next;

  always_comb begin
    kept_next  = kept_q;
    count_next = count_q;
    if (in_stamp_valid && count_next != 3'd0) begin
      for (int place = 0; place < Places - 1; place++) kept_next[place] = kept_next[place+1];
      count_next = count_next - 3'd1;
    end
    if (replace && count_next != 3'd0) count_next = count_next - 3'd1;
    if (keep && count_next < 3'(Places)) begin
      kept_next[count_next[1:0]] = out_time;
      count_next = count_next + 3'd1;
    end
    if (drain_hold) count_next = 3'd0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 3'd0;
      stall_q <= 3'd0;
      epoch_q <= csr_epoch;
      for (int place = 0; place < Places; place++) kept_q[place] <= 16'd0;
    end else begin
      kept_q  <= kept_next;
      count_q <= count_next;
      epoch_q <= csr_epoch;
      if (in_stamp_valid || count_q == 3'd0 || drain_hold) stall_q <= 3'd0;
      else if (stall_q != 3'd7) stall_q <= stall_q + 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    hold_q <= drain_hold;
    rst_q  <= rst_n;
  end

  // SLOTS OF A STAMPED BEAT
  logic [CutDelay-1:0] stamp_pipe_q;
  logic [1:0] slots_left_q;

  wire [1:0] out_rate = in_tag[TagEpoch] ? csr_cfg1[1:0] : csr_cfg0[1:0];
  wire out_data = in_valid && !in_tag[TagPad];
  wire out_first = out_data && in_tag[TagBeat];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_pipe_q <= {CutDelay{1'b0}};
      slots_left_q <= 2'd0;
    end else begin
      stamp_pipe_q <= {stamp_pipe_q[CutDelay-2:0], in_stamp_valid};
      if (out_first) slots_left_q <= (out_rate == 2'd0) ? 2'd0 : (out_rate == 2'd1) ? 2'd1 : 2'd3;
      else if (slots_left_q != 2'd0) slots_left_q <= slots_left_q - 2'd1;
    end
  end

  // ENVIRONMENT OF THE PROOF
  a_epoch_at_land :
  assert property (@(posedge clk) disable iff (!rst_n) csr_epoch != epoch_q |-> $past(in_land))
  else $error("bnq_in twin: csr_epoch changed without a landing");

  a_reset_in_hold :
  assert property (@(posedge clk) !rst_n |-> drain_hold)
  else $error("bnq_in twin: datapath reset outside the drain hold");

  a_hold_until_reset :
  assert property (@(posedge clk) hold_q && !drain_hold |-> rst_n && !rst_q)
  else $error("bnq_in twin: drain hold ended without a datapath reset");

  // PROVED PROPERTIES
  a_kept :
  assert property (@(posedge clk) disable iff (!rst_n) in_stamp_valid |-> count_q != 3'd0 &&
      (in_stamp == kept_q[0] || (count_q > 3'd1 && in_stamp == kept_q[1])))
  else $error("bnq_in twin: stamp of a beat that was dropped or already stamped");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) in_stamp_valid |-> in_stamp == kept_q[0])
  else $error("bnq_in twin: stamp out of arrival order");

  a_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q + 3'(in_cut_valid_q && !in_stamp_valid) <= 3'd2)
  else $error("bnq_in twin: more than two beats held");

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) stall_q <= 3'(StampLimit))
  else $error("bnq_in twin: a kept beat waits too long for its stamp");

  a_drain_input :
  assert property (@(posedge clk) disable iff (!rst_n) drain_hold |-> !in_stamp_valid && !in_beat)
  else $error("bnq_in twin: beat taken or stamped in a drain hold cycle");

  a_drain_first_slot :
  assert property (@(posedge clk) disable iff (!rst_n) out_first == stamp_pipe_q[CutDelay-1])
  else $error("bnq_in twin: first slot of a beat without its stamp three cycles before");

  a_drain_slots :
  assert property (@(posedge clk) disable iff (!rst_n) slots_left_q != 2'd0 |-> out_data && !in_tag[TagBeat])
  else $error("bnq_in twin: stamped beat not finished slot after slot");

endmodule

module bnq_csr_twin_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 15:0] paddr,
    input logic [ 31:0] pwdata,
    input logic         pready,
    input logic [180:0] csr_cfg0,
    input logic [180:0] csr_cfg1,
    input logic         csr_dp_rst_n,
    input logic         csr_epoch,
    input logic         csr_land_ok,
    input logic         csr_wm_req,
    input logic         csr_wm_write,
    input logic [ 11:0] csr_wm_addr,
    input logic         wm_ack,
    input logic         in_land,
    input logic         in_fresh,
    input logic         out_epoch_done,
    input logic         csr_accept,
    input logic         csr_busy,
    input logic         csr_ctrl_dp_reset_q,
    input logic         drain_hold,
    input logic         csr_dp_status
);

  localparam int CfgMlpEn = 174;
  localparam int CfgMlpBank = 175;

  // DATAPATH RESET STATUS
  logic dp_status_q;
  wire dp_status_now = (csr_ctrl_dp_reset_q || dp_status_q) && drain_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dp_status_q <= 1'b0;
    else dp_status_q <= dp_status_now;
  end

  // EPOCH CHANGES
  logic epoch_q;
  logic pending_q;
  logic flight_q;
  logic flight_land_q;
  logic change_ok_q;
  logic dp_reset_q;
  logic wm_open_q;
  logic write_open_q;
  logic write_bank_q;

  wire [180:0] cfg_current = csr_epoch ? csr_cfg1 : csr_cfg0;
  wire [180:0] cfg_other = csr_epoch ? csr_cfg0 : csr_cfg1;
  wire dp_release = dp_reset_q && csr_dp_rst_n;
  // Without the MLP the flight is kept until the status falls.
  logic drain_wait_q;
  wire drain_wait_now = dp_release ? !cfg_current[CfgMlpEn] : drain_wait_q;
  wire flight_kept = dp_release ? cfg_current[CfgMlpEn] || flight_q : flight_q;
  wire flight_now = flight_kept && !(drain_wait_now && !dp_status_now);
  wire flight_land_now = !dp_release && flight_land_q;
  // The first data slot after a reset reports done without a change unless
  // the network reloads or the first beat lands a change.
  logic skip_q;
  wire skip_now = dp_release ? !cfg_current[CfgMlpEn] : skip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q       <= 1'b0;
      pending_q     <= 1'b0;
      flight_q      <= 1'b0;
      flight_land_q <= 1'b0;
      drain_wait_q  <= 1'b0;
      skip_q        <= 1'b1;
      change_ok_q   <= 1'b0;
      dp_reset_q    <= 1'b0;
    end else begin
      epoch_q     <= csr_epoch;
      change_ok_q <= pending_q && !flight_now;
      dp_reset_q  <= !csr_dp_rst_n;
      drain_wait_q <= drain_wait_now && dp_status_now;
      if (csr_accept) pending_q <= 1'b1;
      else if (in_land) pending_q <= 1'b0;
      if (in_land) begin
        flight_q      <= 1'b1;
        flight_land_q <= 1'b1;
      end else if (out_epoch_done && !skip_now) begin
        flight_q      <= 1'b0;
        flight_land_q <= 1'b0;
      end else begin
        flight_q      <= flight_now;
        flight_land_q <= flight_land_now;
      end
      if ((in_land && in_fresh) || out_epoch_done) skip_q <= 1'b0;
      else skip_q <= skip_now;
    end
  end

  // BANK LOCKS
  wire [1:0] lock;
  assign lock[0] = (cfg_current[CfgMlpEn] && !cfg_current[CfgMlpBank]) ||
      ((pending_q || flight_land_now) && cfg_other[CfgMlpEn] && !cfg_other[CfgMlpBank]);
  assign lock[1] = (cfg_current[CfgMlpEn] && cfg_current[CfgMlpBank]) ||
      ((pending_q || flight_land_now) && cfg_other[CfgMlpEn] && cfg_other[CfgMlpBank]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_open_q    <= 1'b0;
      write_open_q <= 1'b0;
      write_bank_q <= 1'b0;
    end else if (csr_wm_req) begin
      wm_open_q    <= 1'b1;
      write_open_q <= csr_wm_write;
      write_bank_q <= csr_wm_addr[11];
    end else if (wm_ack) begin
      wm_open_q    <= 1'b0;
      write_open_q <= 1'b0;
    end
  end

  // ENVIRONMENT OF THE PROOF
  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !(penable && pready) |=> psel && penable && $stable(
      {pwrite, paddr, pwdata}
  ))
  else $error("bnq_csr twin: APB transfer changed before pready");

  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && !(penable && pready)) |=> !penable)
  else $error("bnq_csr twin: APB access phase without a setup phase");

  a_wm_ack_open :
  assert property (@(posedge clk) disable iff (!rst_n) wm_ack |-> wm_open_q)
  else $error("bnq_csr twin: bank answer without a request");

  a_hold_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dp_rst_n || drain_hold)
  else $error("bnq_csr twin: input not held in the datapath reset");

  a_land_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) in_land |-> csr_land_ok && !drain_hold)
  else $error("bnq_csr twin: landing while not allowed or while the input is held");

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) out_epoch_done |-> (flight_now || skip_now) && !drain_hold)
  else $error("bnq_csr twin: epoch done with no change in flight or while the input is held");

  // PROVED PROPERTIES
  a_one_landing :
  assert property (@(posedge clk) disable iff (!rst_n) csr_epoch != epoch_q |-> change_ok_q)
  else $error("bnq_csr twin: landing without a pending commit or with a change in flight");

  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_accept |-> !pending_q && !flight_now)
  else $error("bnq_csr twin: commit accepted while another is pending or in flight");

  a_busy_span :
  assert property (@(posedge clk) disable iff (!rst_n) csr_busy == (pending_q || flight_now))
  else $error("bnq_csr twin: BUSY differs from the pending and in-flight changes");

  a_locked_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_wm_req && csr_wm_write |-> !lock[csr_wm_addr[11]])
  else $error("bnq_csr twin: bank write request to a locked bank");

  a_locked_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_open_q |-> !lock[write_bank_q])
  else $error("bnq_csr twin: bank locked while a write to it is outstanding");

  a_dp_reset :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ctrl_dp_reset_q |-> !csr_dp_rst_n)
  else $error("bnq_csr twin: datapath reset released while CTRL.DP_RESET is set");

  a_dp_status :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dp_status == dp_status_now)
  else $error("bnq_csr twin: STATUS.DP_RESET differs from the drain");

endmodule

module bnq_wmem_twin_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        dp_rst_n,
    input logic        mlp_load_req,
    input logic        mlp_load_bank,
    input logic        wmem_load_valid,
    input logic [ 5:0] wmem_load_addr,
    input logic        wmem_load_busy,
    input logic [ 1:0] ram_ce,
    input logic [ 1:0] ram_we,
    input logic [11:0] ram_addr
);

  localparam int Words = 64;
  localparam int StartLimit = 2;

  // RELOAD TRACKING
  logic        open_q;
  logic        bank_q;
  logic [ 6:0] count_q;
  logic [ 1:0] delay_q;
  logic [ 1:0] prev_ce_q;
  logic [ 1:0] prev_we_q;
  logic [11:0] prev_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      bank_q  <= 1'b0;
      count_q <= 7'd0;
      delay_q <= 2'd0;
    end else if (!dp_rst_n) begin
      open_q  <= 1'b0;
      count_q <= 7'd0;
      delay_q <= 2'd0;
    end else if (mlp_load_req) begin
      open_q  <= 1'b1;
      bank_q  <= mlp_load_bank;
      count_q <= 7'd0;
      delay_q <= 2'd0;
    end else if (open_q) begin
      if (wmem_load_valid) begin
        count_q <= count_q + 7'd1;
        if (count_q == 7'(Words - 1)) open_q <= 1'b0;
      end else if (count_q == 7'd0 && delay_q != 2'd3) begin
        delay_q <= delay_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_ce_q   <= 2'd0;
      prev_we_q   <= 2'd0;
      prev_addr_q <= 12'd0;
    end else begin
      prev_ce_q   <= ram_ce;
      prev_we_q   <= ram_we;
      prev_addr_q <= ram_addr;
    end
  end

  wire [5:0] prev_bank_addr = bank_q ? prev_addr_q[11:6] : prev_addr_q[5:0];

  // ENVIRONMENT OF THE PROOF
  a_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mlp_load_req |-> !wmem_load_busy)
  else $error("bnq_wmem twin: reload requested while one is busy");

  // PROVED PROPERTIES
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wmem_load_valid |-> open_q && wmem_load_addr == count_q[5:0])
  else $error("bnq_wmem twin: reload word out of order or outside a reload");

  a_gapless :
  assert property (@(posedge clk) disable iff (!rst_n) open_q && count_q != 7'd0 |-> wmem_load_valid)
  else $error("bnq_wmem twin: gap in a reload");

  a_start :
  assert property (@(posedge clk) disable iff (!rst_n) open_q && count_q == 7'd0 |-> delay_q <= 2'(StartLimit))
  else $error("bnq_wmem twin: first reload word late");

  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) wmem_load_valid && open_q |->
      prev_ce_q[bank_q] && !prev_we_q[bank_q] && prev_bank_addr == wmem_load_addr)
  else $error("bnq_wmem twin: reload read shared with a write or another word");

endmodule

module bnq_out_twin_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [180:0] csr_cfg0,
    input logic [180:0] csr_cfg1,
    input logic         mlp_valid,
    input logic [  8:0] mlp_tag,
    input logic         in_stamp_valid,
    input logic [ 15:0] in_stamp,
    input logic         drain_hold,
    input logic [ 15:0] out_time,
    input logic         m_axis_tvalid,
    input logic [168:0] m_axis_word,  // tlast, tuser and tdata
    input logic         out_late,
    input logic         out_complete_s1,
    input logic [168:0] out_word_s1,  // the same fields as written into the release buffer
    input logic         out_release,
    input logic [  7:0] out_stamp_write_ptr_q,
    input logic [  7:0] out_stamp_read_ptr_q
);

  localparam int TagPad = 0;
  localparam int TagEpoch = 1;
  localparam int TagBeat = 4;
  localparam logic [15:0] Latency = 16'd128;
  localparam logic [15:0] StampAge = 16'd7;
  localparam logic [7:0] InFlight = 8'd120;
  localparam int ReadyDelay = 4;  // last slot to the output register

  function automatic logic [2:0] beat_slots(input logic [1:0] rate);
    case (rate)
      2'd0: beat_slots = 3'd1;
      2'd1: beat_slots = 3'd2;
      default: beat_slots = 3'd4;
    endcase
  endfunction

  wire [1:0] rate0 = csr_cfg0[1:0];
  wire [1:0] rate1 = csr_cfg1[1:0];
  wire slot_epoch = mlp_tag[TagEpoch];
  wire data_slot = mlp_valid && !mlp_tag[TagPad];
  wire first_slot = data_slot && mlp_tag[TagBeat];
  wire [2:0] first_count = beat_slots(slot_epoch ? rate1 : rate0);

  // BEATS IN FLIGHT
  // Every beat by its number since the reset: arrival cycle, cycle of its last slot and the word it was
  // assembled into. Waits are counted in whole cycles, because a pause can outlast the 16-bit stamp.
  logic [31:0] arrive_of[256];
  logic [31:0] done_at[256];
  logic [168:0] word_of[256];
  logic [7:0] stamp_ptr_q;
  logic [7:0] start_ptr_q;
  logic [7:0] done_ptr_q;
  logic [7:0] word_ptr_q;
  logic [7:0] leave_ptr_q;
  logic [31:0] cycle_q;
  logic [3:0] since_q;
  logic [31:0] last_arrive_q;
  logic stamped_q;
  logic open_q;
  logic open_epoch_q;
  logic [2:0] left_q;
  logic hold_q;
  logic rst_q;
  logic [1:0] rate0_q;
  logic [1:0] rate1_q;

  wire last_slot = data_slot && (mlp_tag[TagBeat] ? first_count == 3'd1 : left_q == 3'd1);
  wire [15:0] stamp_age = out_time - in_stamp;
  wire head_done = leave_ptr_q != done_ptr_q;
  wire [31:0] arrive_cycle = cycle_q - 32'(stamp_age);
  wire [31:0] head_wait = cycle_q - arrive_of[leave_ptr_q];

  always_ff @(posedge clk) begin
    hold_q  <= drain_hold;
    rst_q   <= rst_n;
    rate0_q <= rate0;
    rate1_q <= rate1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_ptr_q  <= 8'd0;
      start_ptr_q  <= 8'd0;
      done_ptr_q   <= 8'd0;
      word_ptr_q   <= 8'd0;
      leave_ptr_q  <= 8'd0;
      cycle_q      <= 32'd0;
      since_q      <= 4'd0;
      last_arrive_q <= 32'd0;
      stamped_q    <= 1'b0;
      open_q       <= 1'b0;
      open_epoch_q <= 1'b0;
      left_q       <= 3'd0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      if (since_q != 4'hf) since_q <= since_q + 4'd1;
      if (in_stamp_valid) begin
        arrive_of[stamp_ptr_q] <= arrive_cycle;
        stamp_ptr_q <= stamp_ptr_q + 8'd1;
        last_arrive_q <= arrive_cycle;
        stamped_q <= 1'b1;
      end
      if (first_slot) start_ptr_q <= start_ptr_q + 8'd1;
      if (last_slot) begin
        done_at[done_ptr_q] <= cycle_q;
        done_ptr_q <= done_ptr_q + 8'd1;
      end
      if (out_complete_s1) begin
        word_of[word_ptr_q] <= out_word_s1;
        word_ptr_q <= word_ptr_q + 8'd1;
      end
      if (m_axis_tvalid) leave_ptr_q <= leave_ptr_q + 8'd1;
      if (first_slot) begin
        open_q       <= !last_slot;
        open_epoch_q <= slot_epoch;
        left_q       <= first_count - 3'd1;
      end else if (data_slot) begin
        open_q <= !last_slot;
        left_q <= left_q - 3'd1;
      end
    end
  end

  // ENVIRONMENT OF THE PROOF
  a_reset_in_hold :
  assert property (@(posedge clk) !rst_n |-> drain_hold)
  else $error("bnq_out twin: datapath reset outside the drain hold");

  a_hold_until_reset :
  assert property (@(posedge clk) hold_q && !drain_hold |-> rst_n && !rst_q)
  else $error("bnq_out twin: drain hold ended without a datapath reset");

  a_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_stamp_valid |-> !drain_hold && stamp_age <= StampAge && stamp_age <= 16'(since_q))
  else $error("bnq_out twin: stamp in a hold cycle or older than its arrival bound");

  a_stamp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_stamp_valid && stamped_q |-> arrive_cycle > last_arrive_q)
  else $error("bnq_out twin: stamps out of arrival order");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_stamp_valid |-> 8'(stamp_ptr_q - done_ptr_q) < InFlight)
  else $error("bnq_out twin: too many beats stamped and not complete");

  a_rate :
  assert property (@(posedge clk) disable iff (!rst_n) rate0 != 2'd3 && rate1 != 2'd3 &&
      (open_q && !open_epoch_q -> rate0 == rate0_q) && (open_q && open_epoch_q -> rate1 == rate1_q))
  else $error("bnq_out twin: illegal rate, or a rate changed under an open beat");

  a_first_slot :
  assert property (@(posedge clk) disable iff (!rst_n) first_slot |-> !open_q && start_ptr_q != stamp_ptr_q)
  else $error("bnq_out twin: first slot of a beat inside another beat or before its stamp");

  a_next_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_slot && !mlp_tag[TagBeat] |-> open_q && slot_epoch == open_epoch_q)
  else $error("bnq_out twin: data slot outside a beat or of another epoch");

  // PROVED PROPERTIES
  a_stamp_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_stamp_valid |-> 8'(out_stamp_write_ptr_q - out_stamp_read_ptr_q) < 8'd128 || out_release)
  else $error("bnq_out twin: stamp overwrites a queued one");

  a_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> head_done)
  else $error("bnq_out twin: beat left that is not complete");

  a_assembled :
  assert property (@(posedge clk) disable iff (!rst_n) last_slot |=> out_complete_s1)
  else $error("bnq_out twin: beat not assembled in the cycle after its last slot");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_word == word_of[leave_ptr_q])
  else $error("bnq_out twin: beat left out of order or with another word");

  a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> head_wait >= 32'(Latency) && out_late == (head_wait != 32'(Latency)))
  else $error("bnq_out twin: beat left %0d cycles after arrival, late flag %0b", head_wait, out_late);

  a_due :
  assert property (@(posedge clk) disable iff (!rst_n) head_done && !drain_hold &&
      cycle_q - done_at[leave_ptr_q] >= 32'(ReadyDelay) && head_wait >= 32'(Latency)
      |-> m_axis_tvalid)
  else $error("bnq_out twin: complete beat held past its release time");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) drain_hold |-> !m_axis_tvalid && !out_late)
  else $error("bnq_out twin: beat released in a drain hold cycle");

endmodule

module bnq_rst_drain_twin_chk (
    input logic clk,
    input logic rst_n,
    input logic csr_dp_rst_n,
    input logic drain_hold,
    input logic drain_dp_rst_n
);

  localparam logic [8:0] Drain = 9'd256;

  // DRAIN AFTER A REQUEST
  // A later request restarts the count, and a request that meets a running datapath drains it.
  logic request_q;
  logic running_q;
  logic [8:0] count_q;
  logic csr_q;
  logic hold_q;
  logic dp_q;

  wire request_start = csr_q && !csr_dp_rst_n;
  wire request_end = request_q && !dp_q && drain_dp_rst_n;
  wire [8:0] cycle = request_start ? 9'd0 : count_q;
  wire in_request = request_start || (request_q && !request_end);
  wire running = request_start ? drain_dp_rst_n : running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      running_q <= 1'b0;
      count_q   <= 9'd0;
      csr_q     <= 1'b0;
      hold_q    <= 1'b1;
      dp_q      <= 1'b0;
    end else begin
      csr_q  <= csr_dp_rst_n;
      hold_q <= drain_hold;
      dp_q   <= drain_dp_rst_n;
      if (request_start) begin
        request_q <= 1'b1;
        running_q <= drain_dp_rst_n;
        count_q   <= 9'd1;
      end else if (request_q) begin
        if (request_end) request_q <= 1'b0;
        if (count_q != 9'h1ff) count_q <= count_q + 9'd1;
      end
    end
  end

  // PROVED PROPERTIES
  a_drain_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_request && running && cycle < Drain |-> drain_dp_rst_n && drain_hold)
  else $error("bnq_rst_drain twin: datapath reset within 256 cycles of the request");

  a_drain_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_request && (cycle == Drain || cycle == Drain + 9'd1) |-> !drain_dp_rst_n && drain_hold)
  else $error("bnq_rst_drain twin: datapath reset not held in cycles 256 and 257 of the request");

  a_drain_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_request && cycle <= Drain + 9'd1 |-> drain_hold)
  else $error("bnq_rst_drain twin: input released within 258 cycles of the request");

  a_reset_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) drain_dp_rst_n || drain_hold)
  else $error("bnq_rst_drain twin: datapath reset outside the hold");

  a_hold_until_reset :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q && !drain_hold |-> drain_dp_rst_n && !dp_q)
  else $error("bnq_rst_drain twin: hold ended without the end of a datapath reset");

  a_hold_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_dp_rst_n |-> drain_hold)
  else $error("bnq_rst_drain twin: no hold while CTRL.DP_RESET is in effect");

endmodule

module bnq_tcunit_tb;

  `include "bnq_defs.vh"
  `include "bnq_tc_defs.vh"

  localparam int Latency = BNQ_LATENCY;
  localparam int MaxBeats = 8192;
  localparam int DoneDelay = 8;
  localparam longint CycleLimit = 3_000_000;

  logic clk;
  logic rst_n;
  longint cyc;
  int errors;
  int checks;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  bit stop_on_fail = $test$plusargs("STOP_ON_FAIL");

  task automatic fail(input string text);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cyc, text);
    if (stop_on_fail) $fatal(1, "stopped at the first failed check");
  endtask

  // DUT SIGNALS
  logic tc_reg_wr;
  logic tc_reg_rd;
  logic [7:0] tc_reg_addr;
  logic [63:0] tc_reg_wdata;
  logic [7:0] tc_reg_wstrb;
  logic [63:0] tc_reg_rdata;
  logic tc_engine_tready;
  logic [1:0] tc_mode_rate;
  logic tc_play_idle;
  logic tc_capt_idle;
  logic tc_play_busy;
  logic tc_capt_busy;
  logic tc_run_start;
  logic tc_run_abort;
  logic [11:0] tc_len;
  logic [7:0] tc_loops;
  logic [1:0] tc_rate;
  logic tc_capture;
  logic tc_compare;
  logic [15:0] tc_skip;
  logic [3:0] tc_slice_shift;
  logic [1:0] tc_slice_fmt;
  logic tc_cap_done;
  logic tc_cap_full;
  logic [31:0] tc_err_x;
  logic [31:0] tc_err_y;
  logic [31:0] tc_count;
  logic [31:0] tc_capt;
  logic [1:0] tc_rot_x;
  logic [1:0] tc_rot_y;
  logic tc_swap;
  logic tc_play_ce;
  logic tc_play_we;
  logic [10:0] tc_play_addr;
  logic [255:0] tc_play_wdata;
  logic [255:0] tc_play_rdata;
  logic tc_capt_ce;
  logic tc_capt_we;
  logic [10:0] tc_capt_addr;
  logic [255:0] tc_capt_wdata;
  logic [255:0] tc_capt_rdata;
  logic tc_play_tvalid;
  logic [255:0] tc_play_tdata;
  logic tc_play_tuser;
  logic tc_play_tlast;
  logic tc_play_first;
  logic tc_play_last;
  logic m_axis_tvalid;
  logic [159:0] m_axis_tdata;
  logic [3:0] m_axis_tuser;
  logic m_axis_tlast;

  // The units at the memories take their reset through the synchronizer, as in the test-chip top.
  logic rst_keep_n;

  bnq_rst_sync_keep u_rst_sync_keep (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_keep_n(rst_keep_n)
  );

  bnq_tc_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_keep_n      (rst_keep_n),
      .tc_reg_wr       (tc_reg_wr),
      .tc_reg_rd       (tc_reg_rd),
      .tc_reg_addr     (tc_reg_addr),
      .tc_reg_wdata    (tc_reg_wdata),
      .tc_reg_wstrb    (tc_reg_wstrb),
      .tc_reg_rdata    (tc_reg_rdata),
      .tc_engine_tready(tc_engine_tready),
      .tc_mode_rate    (tc_mode_rate),
      .tc_play_idle    (tc_play_idle),
      .tc_capt_idle    (tc_capt_idle),
      .tc_play_busy    (tc_play_busy),
      .tc_capt_busy    (tc_capt_busy),
      .tc_run_start    (tc_run_start),
      .tc_run_abort    (tc_run_abort),
      .tc_len          (tc_len),
      .tc_loops        (tc_loops),
      .tc_rate         (tc_rate),
      .tc_capture      (tc_capture),
      .tc_compare      (tc_compare),
      .tc_skip         (tc_skip),
      .tc_slice_shift  (tc_slice_shift),
      .tc_slice_fmt    (tc_slice_fmt),
      .tc_cap_done     (tc_cap_done),
      .tc_cap_full     (tc_cap_full),
      .tc_err_x        (tc_err_x),
      .tc_err_y        (tc_err_y),
      .tc_count        (tc_count),
      .tc_capt         (tc_capt),
      .tc_rot_x        (tc_rot_x),
      .tc_rot_y        (tc_rot_y),
      .tc_swap         (tc_swap)
  );

  bnq_tc_play u_play (
      .clk           (clk),
      .rst_keep_n    (rst_keep_n),
      .tc_play_ce    (tc_play_ce),
      .tc_play_we    (tc_play_we),
      .tc_play_addr  (tc_play_addr),
      .tc_play_wdata (tc_play_wdata),
      .tc_play_rdata (tc_play_rdata),
      .tc_run_start  (tc_run_start),
      .tc_run_abort  (tc_run_abort),
      .tc_len        (tc_len),
      .tc_loops      (tc_loops),
      .tc_rate       (tc_rate),
      .tc_play_tvalid(tc_play_tvalid),
      .tc_play_tdata (tc_play_tdata),
      .tc_play_tuser (tc_play_tuser),
      .tc_play_tlast (tc_play_tlast),
      .tc_play_first (tc_play_first),
      .tc_play_last  (tc_play_last)
  );

  bnq_tc_cap u_cap (
      .clk           (clk),
      .rst_n         (rst_n),
      .rst_keep_n    (rst_keep_n),
      .tc_capt_ce    (tc_capt_ce),
      .tc_capt_we    (tc_capt_we),
      .tc_capt_addr  (tc_capt_addr),
      .tc_capt_wdata (tc_capt_wdata),
      .tc_capt_rdata (tc_capt_rdata),
      .tc_run_start  (tc_run_start),
      .tc_run_abort  (tc_run_abort),
      .tc_len        (tc_len),
      .tc_capture    (tc_capture),
      .tc_compare    (tc_compare),
      .tc_skip       (tc_skip),
      .tc_slice_shift(tc_slice_shift),
      .tc_slice_fmt  (tc_slice_fmt),
      .tc_play_first (tc_play_first),
      .tc_play_last  (tc_play_last),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .tc_cap_done   (tc_cap_done),
      .tc_cap_full   (tc_cap_full),
      .tc_err_x      (tc_err_x),
      .tc_err_y      (tc_err_y),
      .tc_count      (tc_count),
      .tc_capt       (tc_capt),
      .tc_rot_x      (tc_rot_x),
      .tc_rot_y      (tc_rot_y),
      .tc_swap       (tc_swap)
  );

  // RUN SETTINGS
  int run_len;
  int run_loops;
  int run_rate;  // mode_rate driven before the start
  int start_rate;  // mode_rate in the cycle of the last start write, the run's pace
  int run_fmt;
  int run_shift;
  int run_skip;
  bit run_capture;
  bit run_compare;
  int run_beats;
  int run_levels;  // M

  // SCENARIO
  int err_pct[2];
  int random_pct;
  int clamp_pct;
  int slip_pct;  // slips that keep the transform
  bit seg_swap[MaxBeats];
  int seg_rot[MaxBeats][2];
  bit slip_at[MaxBeats];

  logic [255:0] play_word[BNQ_TC_WORDS];
  logic [63:0] ref_word[BNQ_TC_WORDS];

  // REFERENCE COMPARATOR
  // Written from the specification in levels, independent of the unit's index arithmetic.
  int ref_window;
  bit ref_in_window;
  int ref_taken;
  int ref_e[2][2][4];
  bit ref_swap;
  int ref_rot[2];
  longint ref_err[2];
  longint ref_count;
  longint ref_base[3];  // starting values of TC_ERR_X, TC_ERR_Y and TC_COUNT
  localparam longint CountMax = 64'hFFFF_FFFF;
  bit ref_closed[MaxBeats];
  bit ref_lock_swap[MaxBeats];
  int ref_lock_rot[MaxBeats][2];
  longint exp_err[MaxBeats][2];
  longint exp_count[MaxBeats];
  int rot_ties;
  int assign_ties;
  bit lock_seen[2][2][4];  // output polarization, swap, rotation
  int windows_closed;
  int windows_dropped;

  function automatic int slice_level(input int o);
    int v = o >>> (run_shift + 1);
    int l = 2 * v + 1;
    if (l > run_levels - 1) l = run_levels - 1;
    if (l < -(run_levels - 1)) l = -(run_levels - 1);
    return l;
  endfunction

  function automatic int ref_level(input logic [63:0] word, input int pol, input int symbol,
                                   input int component);
    int m = word[8*(4*pol+symbol)+3*component+:3];
    return 2 * m - (run_levels - 1);
  endfunction

  function automatic int out_value(input logic [159:0] data, input int pol, input int symbol,
                                   input int component);
    logic signed [9:0] o = data[40*symbol+20*pol+10*component+:10];
    return int'(o);
  endfunction

  function automatic void rotate(inout int li, inout int lq, input int turns);
    for (int t = 0; t < turns; t++) begin
      int ni;
      ni = -lq;
      lq = li;
      li = ni;
    end
  endfunction

  task automatic ref_reset();
    ref_window = run_skip / 4;
    ref_in_window = 0;
    ref_taken = 0;
    ref_swap = 0;
    ref_rot[0] = 0;
    ref_rot[1] = 0;
    ref_err[0] = ref_base[0];
    ref_err[1] = ref_base[1];
    ref_count = ref_base[2];
  endtask

  function automatic longint saturate(input longint value);
    return value > CountMax ? CountMax : value;
  endfunction

  task automatic ref_lock();
    int best[2][2];
    int best_rot[2][2];
    int straight;
    int swapped;
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        int ties = 0;
        best[q][p] = ref_e[q][p][0];
        best_rot[q][p] = 0;
        for (int r = 1; r < 4; r++) begin
          if (ref_e[q][p][r] < best[q][p]) begin
            best[q][p] = ref_e[q][p][r];
            best_rot[q][p] = r;
          end
        end
        for (int r = 0; r < 4; r++) ties += ref_e[q][p][r] == best[q][p];
        if (ties > 1) rot_ties++;
      end
    end
    straight = best[0][0] + best[1][1];
    swapped = best[0][1] + best[1][0];
    if (straight == swapped) assign_ties++;
    ref_swap = swapped < straight;
    ref_rot[0] = ref_swap ? best_rot[0][1] : best_rot[0][0];
    ref_rot[1] = ref_swap ? best_rot[1][0] : best_rot[1][1];
    lock_seen[0][ref_swap][ref_rot[0]] = 1;
    lock_seen[1][ref_swap][ref_rot[1]] = 1;
  endtask

  task automatic ref_step(input int k, input logic [159:0] data, input bit slip);
    int b = k % run_len;
    logic [63:0] word = ref_word[b];
    int miss[2][2][4];
    for (int q = 0; q < 2; q++) begin
      for (int p = 0; p < 2; p++) begin
        for (int r = 0; r < 4; r++) begin
          miss[q][p][r] = 0;
          for (int i = 0; i < 4; i++) begin
            int di = slice_level(out_value(data, q, i, 0));
            int dq = slice_level(out_value(data, q, i, 1));
            rotate(di, dq, r);
            if (di != ref_level(word, p, i, 0) || dq != ref_level(word, p, i, 1)) begin
              miss[q][p][r]++;
            end
          end
        end
      end
    end

    ref_closed[k] = 0;
    if (ref_window > 0 && (b == 0 || (!ref_in_window && slip))) begin
      ref_in_window = 1;
      ref_taken = 0;
      for (int q = 0; q < 2; q++)
      for (int p = 0; p < 2; p++) for (int r = 0; r < 4; r++) ref_e[q][p][r] = 0;
    end
    if (ref_in_window) begin
      for (int q = 0; q < 2; q++)
      for (int p = 0; p < 2; p++) for (int r = 0; r < 4; r++) ref_e[q][p][r] += miss[q][p][r];
      ref_taken++;
      if (ref_taken == ref_window) begin
        ref_lock();
        ref_in_window = 0;
        ref_closed[k] = 1;
        windows_closed++;
      end else if (b == run_len - 1) begin
        ref_in_window = 0;
        windows_dropped++;
      end
    end else begin
      ref_count = saturate(ref_count + 4);
      ref_err[0] = saturate(ref_err[0] + miss[0][ref_swap][ref_rot[0]]);
      ref_err[1] = saturate(ref_err[1] + miss[1][!ref_swap][ref_rot[1]]);
    end
    ref_lock_swap[k] = ref_swap;
    ref_lock_rot[k][0] = ref_rot[0];
    ref_lock_rot[k][1] = ref_rot[1];
    exp_err[k][0] = ref_err[0];
    exp_err[k][1] = ref_err[1];
    exp_count[k] = ref_count;
  endtask

  // OUTPUT BEAT GENERATOR
  function automatic int level_value(input int l);
    int unit = 1 << run_shift;
    int low = (l - 1) * unit;
    int high = (l + 1) * unit - 1;
    if (l >= run_levels - 1 && ($urandom % 100) < clamp_pct) high = 511;
    if (l <= -(run_levels - 1) && ($urandom % 100) < clamp_pct) low = -512;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int random_level();
    return 2 * int'($urandom % run_levels) - (run_levels - 1);
  endfunction

  function automatic logic [159:0] make_beat(input int k);
    logic [159:0] data;
    int b = k % run_len;
    for (int q = 0; q < 2; q++) begin
      int p = seg_swap[k] ? 1 - q : q;
      bit wild = ($urandom % 100) < random_pct;
      for (int i = 0; i < 4; i++) begin
        int li = ref_level(ref_word[b], p, i, 0);
        int lq = ref_level(ref_word[b], p, i, 1);
        rotate(li, lq, (4 - seg_rot[k][q]) % 4);
        if (wild || ($urandom % 100) < err_pct[q]) begin
          li = random_level();
          lq = random_level();
        end
        data[40*i+20*q+:10] = 10'(level_value(li));
        data[40*i+20*q+10+:10] = 10'(level_value(lq));
      end
    end
    return data;
  endfunction

  // ENGINE STAND-IN
  // Every accepted beat leaves exactly Latency cycles later, as the engine's output beat.
  typedef struct {
    longint due;
    int k;
    logic [159:0] data;
    logic [3:0] user;
    logic last;
  } out_t;

  out_t out_queue[$];
  int played;
  longint play_cycle[MaxBeats];
  longint out_cycle[MaxBeats];
  logic [159:0] out_data[MaxBeats];
  logic [3:0] out_user[MaxBeats];
  logic out_last[MaxBeats];
  int emitted;
  bit drop_last;  // the stand-in loses the run's last output beat

  always @(posedge clk) begin
    if (rst_n && tc_play_tvalid && tc_engine_tready) begin
      int k;
      int b;
      out_t beat;
      k = played;
      b = k % run_len;
      if (k >= run_beats) begin
        fail($sformatf("played beat %0d beyond the run of %0d", k, run_beats));
      end else begin
        play_cycle[k] = cyc;
        if (k > 0 && cyc - play_cycle[k-1] != longint'(1 << start_rate)) begin
          fail($sformatf("beat %0d paced at %0d cycles, mode %0d", k, cyc - play_cycle[k-1],
                         start_rate));
        end
        if (tc_play_tdata !== play_word[b]) fail($sformatf("beat %0d carries the wrong word", k));
        if (tc_play_tuser !== (b == 0)) begin
          fail($sformatf("beat %0d frame start %b", k, tc_play_tuser));
        end
        if (tc_play_tlast !== (k == run_beats - 1)) begin
          fail($sformatf("beat %0d tlast %b", k, tc_play_tlast));
        end
        if (tc_run_abort) fail($sformatf("beat %0d presented in the cycle of an abort", k));
        if (tc_play_first !== (k == 0)) begin
          fail($sformatf("beat %0d first pulse %b", k, tc_play_first));
        end
        if (tc_play_last !== (k == run_beats - 1)) begin
          fail($sformatf("beat %0d last pulse %b", k, tc_play_last));
        end
        checks++;
        beat.due = cyc + Latency;
        beat.k = k;
        beat.data = make_beat(k);
        beat.user = {1'($urandom), slip_at[k], 1'($urandom), 1'($urandom)};
        beat.last = k == run_beats - 1;
        ref_step(k, beat.data, slip_at[k]);
        out_queue.push_back(beat);
      end
      played++;
    end else if (rst_n && (tc_play_first || tc_play_last)) begin
      fail("play pulse without an accepted beat");
    end
  end

  always @(posedge clk) begin
    m_axis_tvalid <= 1'b0;
    if (out_queue.size() > 0 && out_queue[0].due == cyc + 1) begin
      out_t beat;
      beat = out_queue.pop_front();
      m_axis_tvalid <= !(drop_last && beat.last);
      m_axis_tdata  <= beat.data;
      m_axis_tuser  <= beat.user;
      m_axis_tlast  <= beat.last;
      out_cycle[beat.k] = cyc + 1;
      out_data[beat.k] = beat.data;
      out_user[beat.k] = beat.user;
      out_last[beat.k] = beat.last;
      emitted = beat.k + 1;
    end else if (played > 0 && cyc + 1 < play_cycle[0] + Latency && $urandom_range(7, 0) == 0) begin
      // A beat of an earlier stream still leaving; the run must neither store nor count it.
      m_axis_tvalid <= 1'b1;
      m_axis_tdata  <= {5{$urandom}};
      m_axis_tuser  <= 4'($urandom);
      m_axis_tlast  <= 1'b0;
    end
  end

  // COUNTER AND LOCK CHECKS
  // The counters hold every beat DoneDelay cycles after it leaves, and a lock is shown one cycle
  // earlier. Only beats that leave up to the cycle of an abort's cause are taken and checked.
  localparam longint Never = longint'(1) << 62;
  longint cause_cycle;
  int next_count_check;
  int next_lock_check;

  always @(posedge clk) begin
    while (next_count_check < emitted && out_cycle[next_count_check] + DoneDelay <= cyc) begin
      int k;
      k = next_count_check;
      if (out_cycle[k] <= cause_cycle && run_compare && out_cycle[k] + DoneDelay == cyc &&
          !(drop_last && k == run_beats - 1)) begin
        if (tc_err_x !== 32'(exp_err[k][0]) || tc_err_y !== 32'(exp_err[k][1]) ||
            tc_count !== 32'(exp_count[k])) begin
          fail($sformatf("after beat %0d: errors %0d %0d count %0d, expected %0d %0d %0d", k,
                         tc_err_x, tc_err_y, tc_count, exp_err[k][0], exp_err[k][1],
                         exp_count[k]));
        end
        checks++;
      end
      next_count_check++;
    end
    while (next_lock_check < emitted && out_cycle[next_lock_check] + DoneDelay - 1 <= cyc) begin
      int k;
      k = next_lock_check;
      if (out_cycle[k] <= cause_cycle && run_compare && ref_closed[k] &&
          out_cycle[k] + DoneDelay - 1 == cyc) begin
        if (tc_swap !== ref_lock_swap[k] || tc_rot_x !== 2'(ref_lock_rot[k][0]) ||
            tc_rot_y !== 2'(ref_lock_rot[k][1])) begin
          fail($sformatf("window closing at beat %0d: lock %b %0d %0d, expected %b %0d %0d", k,
                         tc_swap, tc_rot_x, tc_rot_y, ref_lock_swap[k], ref_lock_rot[k][0],
                         ref_lock_rot[k][1]));
        end
        checks++;
      end
      next_lock_check++;
    end
  end

  // RUN END AND ABORT WATCH
  // The run's rate is mode_rate in the cycle of the start write. The cause of an abort is a write
  // with RUN clear, tready low, or the first cycle in which mode_rate shows another rate, and the
  // abort takes effect in the next cycle. RATE_CHANGE is expected when mode_rate differs in the
  // cycle of the abort, whatever the cause.
  bit busy_seen;
  longint fall_cycle;
  longint start_cycle;
  bit abort_rate;

  always @(posedge clk) begin
    if (rst_n) begin
      if (busy_seen && !tc_play_busy && fall_cycle < 0) fall_cycle = cyc;
      busy_seen = tc_play_busy;
      if (!tc_play_busy && tc_reg_wr && tc_reg_addr == 8'h00 && tc_reg_wstrb[0] &&
          tc_reg_wdata[0]) begin
        start_rate  = int'(tc_mode_rate);
        start_cycle = cyc;
      end
      if (cause_cycle != Never && cyc == cause_cycle + 1) begin
        abort_rate = int'(tc_mode_rate) != start_rate;
      end
      if (tc_play_busy && cause_cycle == Never) begin
        if ((tc_reg_wr && tc_reg_addr == 8'h00 && tc_reg_wstrb[0] && !tc_reg_wdata[0]) ||
            !tc_engine_tready || int'(tc_mode_rate) != start_rate) begin
          cause_cycle = cyc;
        end
      end
    end
  end

  // PORT TASKS
  task automatic reg_write(input logic [7:0] addr, input logic [63:0] data, input logic [7:0] strb);
    @(negedge clk);
    tc_reg_wr = 1'b1;
    tc_reg_addr = addr;
    tc_reg_wdata = data;
    tc_reg_wstrb = strb;
    @(negedge clk);
    tc_reg_wr = 1'b0;
  endtask

  // A write in whose cycle mode_rate switches to rate.
  task automatic reg_write_rate(input logic [7:0] addr, input logic [63:0] data,
                                input logic [7:0] strb, input int rate);
    @(negedge clk);
    tc_reg_wr = 1'b1;
    tc_reg_addr = addr;
    tc_reg_wdata = data;
    tc_reg_wstrb = strb;
    tc_mode_rate = 2'(rate);
    @(negedge clk);
    tc_reg_wr = 1'b0;
  endtask

  task automatic reg_write32(input logic [7:0] addr, input logic [31:0] data);
    if (addr[2]) reg_write({addr[7:3], 3'd0}, {data, 32'd0}, 8'hF0);
    else reg_write(addr, {32'd0, data}, 8'h0F);
  endtask

  task automatic reg_read(input logic [7:0] addr, output logic [63:0] data);
    @(negedge clk);
    tc_reg_rd = 1'b1;
    tc_reg_addr = {addr[7:3], 3'd0};
    @(negedge clk);
    tc_reg_rd = 1'b0;
    data = tc_reg_rdata;
  endtask

  task automatic reg_read32(input logic [7:0] addr, output logic [31:0] data);
    logic [63:0] word;
    reg_read(addr, word);
    data = addr[2] ? word[63:32] : word[31:0];
  endtask

  task automatic load_play();
    for (int b = 0; b < run_len; b++) begin
      @(negedge clk);
      tc_play_ce = 1'b1;
      tc_play_we = 1'b1;
      tc_play_addr = 11'(b);
      tc_play_wdata = play_word[b];
    end
    @(negedge clk);
    tc_play_ce = 1'b0;
    tc_play_we = 1'b0;
  endtask

  task automatic load_ref();
    for (int b = 0; b < run_len; b++) begin
      @(negedge clk);
      tc_capt_ce = 1'b1;
      tc_capt_we = 1'b1;
      tc_capt_addr = 11'(b);
      tc_capt_wdata = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, ref_word[b]};
    end
    @(negedge clk);
    tc_capt_ce = 1'b0;
    tc_capt_we = 1'b0;
  endtask

  task automatic read_capt(input int word, output logic [255:0] data);
    @(negedge clk);
    tc_capt_ce = 1'b1;
    tc_capt_we = 1'b0;
    tc_capt_addr = 11'(word);
    @(negedge clk);
    tc_capt_ce = 1'b0;
    @(negedge clk);
    data = tc_capt_rdata;
  endtask

  // Back-to-back reads through both memory ports return their words exactly 2 cycles after the
  // read, one word a clock, across a macro boundary.
  task automatic check_read_latency();
    logic [255:0] seen[4];
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 4; i++) begin
        @(negedge clk);
        if (pass == 0) begin
          tc_play_ce = 1'b1;
          tc_play_addr = 11'(254 + i);
        end else begin
          tc_capt_ce = 1'b1;
          tc_capt_addr = 11'(254 + i);
        end
        if (i >= 2) seen[i-2] = pass == 0 ? tc_play_rdata : tc_capt_rdata;
      end
      @(negedge clk);
      tc_play_ce = 1'b0;
      tc_capt_ce = 1'b0;
      seen[2] = pass == 0 ? tc_play_rdata : tc_capt_rdata;
      @(negedge clk);
      seen[3] = pass == 0 ? tc_play_rdata : tc_capt_rdata;
      for (int i = 0; i < 4; i++) begin
        if (seen[i] !== {8{32'(pass * 1000 + 254 + i)}}) begin
          fail($sformatf("memory %0d word %0d read back %h", pass, 254 + i, seen[i][31:0]));
        end
      end
      checks++;
    end
  endtask

  task automatic load_latency_words();
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 4; i++) begin
        @(negedge clk);
        if (pass == 0) begin
          tc_play_ce = 1'b1;
          tc_play_we = 1'b1;
          tc_play_addr = 11'(254 + i);
          tc_play_wdata = {8{32'(254 + i)}};
        end else begin
          tc_capt_ce = 1'b1;
          tc_capt_we = 1'b1;
          tc_capt_addr = 11'(254 + i);
          tc_capt_wdata = {8{32'(1000 + 254 + i)}};
        end
      end
      @(negedge clk);
      tc_play_ce = 1'b0;
      tc_play_we = 1'b0;
      tc_capt_ce = 1'b0;
      tc_capt_we = 1'b0;
    end
  endtask

  // RUN SETUP
  task automatic setup(input int len, input int loops, input int rate, input int fmt,
                       input int skip, input bit capture, input bit compare);
    run_len = len;
    run_loops = loops;
    run_rate = rate;
    run_fmt = fmt;
    run_skip = skip;
    run_capture = capture;
    run_compare = compare;
    run_beats = len * loops;
    run_levels = (fmt == 0) ? 2 : (fmt == 1) ? 4 : 8;
    // The largest level must still fit the 10-bit output.
    run_shift = 1 + int'($urandom % ((fmt == 0) ? 8 : (fmt == 1) ? 7 : 6));
    err_pct = '{0, 0};
    random_pct = 0;
    clamp_pct = 20;
    slip_pct = 0;
    for (int k = 0; k < run_beats; k++) begin
      seg_swap[k] = 0;
      seg_rot[k] = '{0, 0};
      slip_at[k] = 0;
    end
    for (int b = 0; b < len; b++) begin
      play_word[b] = {8{$urandom}};
      ref_word[b] = {$urandom, $urandom};
      // Most reference indices stay below M, with bits 7:6 of each byte random.
      for (int s = 0; s < 8; s++) begin
        if (($urandom % 100) < 97) begin
          ref_word[b][8*s+:3] = 3'($urandom % run_levels);
          ref_word[b][8*s+3+:3] = 3'($urandom % run_levels);
        end
      end
    end
  endtask

  // Transform from beat k on: output polarization q shows reference polarization q (or 1-q
  // swapped) turned back by its rotation.
  task automatic transform_from(input int k, input bit swap, input int rot_x, input int rot_y);
    for (int j = k; j < run_beats; j++) begin
      seg_swap[j] = swap;
      seg_rot[j] = '{rot_x, rot_y};
    end
  endtask

  task automatic slip_with(input int k, input bit swap, input int rot_x, input int rot_y);
    slip_at[k] = 1;
    transform_from(k, swap, rot_x, rot_y);
  endtask

  // Starts a run at mode_rate run_rate. With start_rate_at 0 to 2, mode_rate switches to that
  // rate in the cycle of the start write itself, which the run must follow. Bits [5:4] of the
  // write, the former RATE field, carry junk and must be ignored.
  task automatic start_run(input bit hold_idle, input int start_rate_at = -1,
                           input int junk_rate = -1);
    logic [31:0] ctrl;
    int junk;
    played = 0;
    emitted = 0;
    next_count_check = 0;
    next_lock_check = 0;
    out_queue.delete();
    cause_cycle = Never;
    abort_rate = 0;
    fall_cycle = -1;
    tc_mode_rate = 2'(run_rate);
    for (int k = 0; k < run_beats; k++) begin
      if (($urandom % 1000) < slip_pct * 10) slip_at[k] = 1;
    end
    ref_reset();
    load_play();
    if (run_compare) load_ref();
    reg_write(8'h00, {32'(run_len), 32'd0}, 8'hF0);
    reg_write32(8'h08, 32'(run_skip));
    reg_write32(8'h20, 32'(run_shift) | (32'(run_fmt) << 4));
    if (hold_idle) begin
      tc_play_idle = 1'b0;
      tc_capt_idle = 1'b0;
    end
    junk = junk_rate >= 0 ? junk_rate : int'($urandom % 4);
    ctrl = 32'h1 | (32'(run_capture) << 1) | (32'(run_compare) << 2) | (32'(junk) << 4) |
        (32'(run_loops) << 8);
    if (start_rate_at >= 0) begin
      reg_write_rate(8'h00, {32'd0, ctrl}, 8'h0F, start_rate_at);
      run_rate = start_rate_at;
    end else begin
      reg_write32(8'h00, ctrl);
    end
    if (start_rate != run_rate) begin
      fail($sformatf("start at mode_rate %0d seen as %0d", run_rate, start_rate));
    end
  endtask

  task automatic wait_idle(input int limit);
    int waited = 0;
    while (tc_play_busy && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (tc_play_busy) fail("run did not end");
    repeat (4) @(negedge clk);
  endtask

  task automatic check_status(input bit done, input bit aborted, input bit refused,
                              input bit rate_change = 0);
    logic [31:0] status;
    reg_read32(8'h0C, status);
    if (status[0] || status[1] !== done || status[2] !== aborted || status[3] !== refused ||
        status[5] !== rate_change || status[7:6] !== 2'd0) begin
      fail($sformatf("status %h, expected done %b aborted %b refused %b rate change %b", status,
                     done, aborted, refused, rate_change));
    end
    checks++;
  endtask

  task automatic check_results(input int last_k, input bit compared);
    logic [31:0] value;
    logic [31:0] status;
    longint want_x = (compared && last_k >= 0) ? exp_err[last_k][0] : 0;
    longint want_y = (compared && last_k >= 0) ? exp_err[last_k][1] : 0;
    longint want_count = (compared && last_k >= 0) ? exp_count[last_k] : 0;
    reg_read32(8'h10, value);
    if (value !== 32'(want_x)) fail($sformatf("TC_ERR_X %0d, expected %0d", value, want_x));
    reg_read32(8'h14, value);
    if (value !== 32'(want_y)) fail($sformatf("TC_ERR_Y %0d, expected %0d", value, want_y));
    reg_read32(8'h18, value);
    if (value !== 32'(want_count)) fail($sformatf("TC_COUNT %0d, expected %0d", value, want_count));
    reg_read32(8'h0C, status);
    if (compared && last_k >= 0) begin
      if (status[12] !== ref_lock_swap[last_k] || status[9:8] !== 2'(ref_lock_rot[last_k][0]) ||
          status[11:10] !== 2'(ref_lock_rot[last_k][1])) begin
        fail($sformatf("lock in TC_STATUS %h, expected swap %b rotations %0d %0d", status,
                       ref_lock_swap[last_k], ref_lock_rot[last_k][0], ref_lock_rot[last_k][1]));
      end
    end else if (status[12:8] !== 5'd0) begin
      fail($sformatf("lock in TC_STATUS %h, expected clear", status));
    end
    checks += 4;
  endtask

  // Runs to completion and checks the end time, the status and the results.
  task automatic finish_run();
    wait_idle(run_beats * 4 + 4 * Latency);
    if (emitted != run_beats) begin
      fail($sformatf("%0d of %0d beats left the engine", emitted, run_beats));
    end
    if (fall_cycle != out_cycle[run_beats-1] + DoneDelay) begin
      fail($sformatf("RUNNING fell at %0d, last beat left at %0d", fall_cycle,
                     out_cycle[run_beats-1]));
    end
    check_status(1, 0, 0, 0);
    check_results(drop_last ? run_beats - 2 : run_beats - 1, run_compare);
  endtask

  // Waits out an abort and checks its timing, that no beat was played in or after its cycle, the
  // status and the results of the beats taken up to the cycle of its cause.
  task automatic finish_abort(input bit rate_change);
    int last_k;
    wait_idle(run_beats * 4 + 4 * Latency);
    if (cause_cycle == Never) fail("no abort seen");
    if (abort_rate !== rate_change) begin
      fail($sformatf("abort with rate change %b, the test meant %b", abort_rate, rate_change));
    end
    if (fall_cycle != cause_cycle + 1 + DoneDelay) begin
      fail($sformatf("RUNNING fell at %0d after an abort cause at %0d", fall_cycle, cause_cycle));
    end
    for (int k = 0; k < played; k++) begin
      if (play_cycle[k] > cause_cycle) begin
        fail($sformatf("beat %0d played in cycle %0d, abort cause in cycle %0d", k, play_cycle[k],
                       cause_cycle));
      end
    end
    repeat (2 * Latency) @(negedge clk);
    last_k = -1;
    for (int k = 0; k < emitted; k++) if (out_cycle[k] <= cause_cycle) last_k = k;
    check_status(0, 1, 0, rate_change);
    check_results(last_k, run_compare);
    out_queue.delete();
    checks += 2;
  endtask

  // SCENARIOS
  task automatic run_compare_case(input bit swap, input int rot_x, input int rot_y);
    setup(16 + int'($urandom % 100), 2 + int'($urandom % 2), int'($urandom % 3),
          int'($urandom % 3), 4 * (1 + int'($urandom % 12)), 0, 1);
    err_pct = '{int'($urandom % 4), int'($urandom % 4)};
    transform_from(0, swap, rot_x, rot_y);
    start_run(0);
    finish_run();
  endtask

  task automatic run_slips();
    int len = 64 + int'($urandom % 64);
    setup(len, 3, 0, int'($urandom % 3), 4 * (2 + int'($urandom % 6)), 0, 1);
    err_pct = '{2, 6};
    slip_pct = 1;
    transform_from(0, $urandom, $urandom % 4, $urandom % 4);
    // Slips in mid-pass, one near the end of a pass so that its window is cut, and a quadrant
    // change at a pass start.
    slip_with(len / 2, $urandom, $urandom % 4, $urandom % 4);
    slip_with(len + len / 3, $urandom, $urandom % 4, $urandom % 4);
    slip_with(2 * len - 2, $urandom, $urandom % 4, $urandom % 4);
    transform_from(2 * len, $urandom, $urandom % 4, $urandom % 4);
    slip_with(2 * len + 40, $urandom, $urandom % 4, $urandom % 4);
    start_run(0);
    finish_run();
  endtask

  task automatic run_ties(input int skip);
    setup(16 + int'($urandom % 32), 2, 0, int'($urandom % 2), skip, 0, 1);
    random_pct = 70;
    slip_pct = 15;
    start_run(0);
    finish_run();
  endtask

  task automatic run_same_pols();
    // Identical reference polarizations tie straight against swapped in every window.
    setup(32, 2, 0, int'($urandom % 3), 16, 0, 1);
    for (int b = 0; b < run_len; b++) ref_word[b][63:32] = ref_word[b][31:0];
    transform_from(0, 1, $urandom % 4, $urandom % 4);
    err_pct = '{10, 10};
    start_run(0);
    finish_run();
  endtask

  task automatic run_short_skip(input int skip);
    setup(20 + int'($urandom % 40), 2, int'($urandom % 3), int'($urandom % 3), skip, 0, 1);
    err_pct = '{5, 3};
    slip_pct = 10;
    transform_from(0, 0, 0, 0);
    slip_with(run_len + 3, 1, 2, 1);
    start_run(0);
    finish_run();
  endtask

  task automatic run_long_window();
    // A window longer than the pass is dropped every time, so nothing is counted.
    setup(16 + int'($urandom % 16), 3, 0, 1, 4 * (40 + int'($urandom % 100)), 0, 1);
    err_pct = '{10, 10};
    start_run(0);
    finish_run();
  endtask

  task automatic run_saturation();
    // The counters are preloaded near their maximum just after the start clears them, so that
    // they reach it during the run.
    setup(64, 3, 0, 2, 16, 0, 1);
    err_pct = '{20, 20};
    ref_base = '{CountMax - 40, CountMax - 2, CountMax - 400};
    start_run(0);
    while (played < 2) @(negedge clk);
    u_cap.u_cmp.tc_err_x = 32'(ref_base[0]);
    u_cap.u_cmp.tc_err_y = 32'(ref_base[1]);
    u_cap.u_cmp.tc_count = 32'(ref_base[2]);
    finish_run();
    if (exp_count[run_beats-1] != CountMax || exp_err[run_beats-1][0] != CountMax) begin
      fail("the saturation run did not reach the maximum");
    end
    ref_base = '{0, 0, 0};
  endtask

  task automatic run_lost_last();
    // The run ends when its last output beat is due, even if the engine lost it.
    setup(24, 2, 1, 2, 12, 0, 1);
    err_pct = '{5, 5};
    drop_last = 1;
    start_run(0);
    finish_run();
    drop_last = 0;
  endtask

  task automatic run_capture_full();
    logic [255:0] word;
    logic [31:0] value;
    logic [31:0] status;
    int stored;
    setup(1024, 3, 0, 0, 0, 1, 0);
    start_run(0);
    finish_run();
    stored = run_beats < BNQ_TC_WORDS ? run_beats : BNQ_TC_WORDS;
    reg_read32(8'h1C, value);
    if (value !== 32'(stored)) fail($sformatf("TC_CAPT %0d, expected %0d", value, stored));
    reg_read32(8'h0C, status);
    if (status[4] !== (run_beats > BNQ_TC_WORDS)) fail($sformatf("FULL in TC_STATUS %h", status));
    for (int k = 0; k < stored; k++) begin
      read_capt(k, word);
      if (word !== {91'd0, out_last[k], out_user[k], out_data[k]}) begin
        fail($sformatf("capture word %0d differs", k));
      end
    end
    checks += stored + 2;
  endtask

  task automatic run_abort(input bit by_tready, input int at_pct);
    int at_beat;
    setup(40 + int'($urandom % 40), 3, int'($urandom % 3), int'($urandom % 3), 24, 0, 1);
    err_pct = '{4, 4};
    at_beat = run_beats * at_pct / 100;
    start_run(0);
    while (played < at_beat && tc_play_busy) @(negedge clk);
    repeat (int'($urandom % 5)) @(negedge clk);
    if (by_tready) begin
      tc_engine_tready = 1'b0;
      repeat (3) @(negedge clk);
      tc_engine_tready = 1'b1;
    end else begin
      reg_write32(8'h00, 32'h0);
    end
    finish_abort(0);
  endtask

  task automatic run_abort_waiting();
    // An abort before the first memory read leaves the results cleared.
    setup(32, 2, 0, 1, 8, 0, 1);
    err_pct = '{30, 30};
    start_run(0);
    finish_run();
    setup(32, 2, 0, 1, 8, 0, 1);
    start_run(1);
    repeat (6) @(negedge clk);
    reg_write32(8'h00, 32'h0);
    wait_idle(100);
    tc_play_idle = 1'b1;
    tc_capt_idle = 1'b1;
    repeat (20) @(negedge clk);
    if (played != 0) fail("playback after an abort while waiting");
    if (fall_cycle != cause_cycle + 1 + DoneDelay) begin
      fail($sformatf("RUNNING fell at %0d after an abort cause at %0d", fall_cycle, cause_cycle));
    end
    check_status(0, 1, 0);
    check_results(-1, 1);
  endtask

  task automatic run_wait_for_idle();
    logic [31:0] value;
    // The previous run leaves counts behind, which must read as cleared while the start waits.
    setup(32, 2, 1, 0, 8, 0, 1);
    err_pct = '{30, 30};
    start_run(0);
    finish_run();
    setup(32, 2, 1, 0, 8, 0, 1);
    err_pct = '{30, 30};
    start_run(1);
    repeat (20) @(negedge clk);
    if (tc_play_tvalid || played != 0) fail("playback started before the memories were idle");
    reg_read32(8'h10, value);
    if (value !== 0) fail($sformatf("TC_ERR_X %0d while the start waits", value));
    tc_play_idle = 1'b1;
    repeat (10) @(negedge clk);
    if (played != 0) fail("playback started before the capture memory was idle");
    tc_capt_idle = 1'b1;
    finish_run();
    checks += 2;
  endtask

  // Bits [5:4] of the start write carry junk, which plays no part in the checks.
  task automatic refuse(input string what, input int len, input int loops, input int junk,
                        input bit capture, input bit compare, input int shift, input int fmt,
                        input bit tready);
    logic [31:0] status;
    logic [31:0] status_before;
    reg_read32(8'h0C, status_before);
    reg_write32(8'h20, 32'(shift) | (32'(fmt) << 4));
    reg_write32(8'h04, 32'(len));
    tc_engine_tready = tready;
    reg_write32(8'h00, 32'h1 | (32'(capture) << 1) | (32'(compare) << 2) | (32'(junk) << 4) |
                (32'(loops) << 8));
    tc_engine_tready = 1'b1;
    repeat (2) @(negedge clk);
    reg_read32(8'h0C, status);
    if (status[0] || status[3] !== 1'b1 || status[2:1] !== status_before[2:1] ||
        status[5] !== status_before[5]) begin
      fail($sformatf("start with %s: status %h before %h", what, status, status_before));
    end
    checks++;
  endtask

  task automatic run_refusals();
    logic [63:0] word;
    setup(16, 1, 0, 0, 0, 0, 1);
    refuse("TC_LEN 15", 15, 1, 0, 0, 0, 1, 0, 1);
    refuse("TC_LEN 2049", 2049, 1, 3, 0, 0, 1, 0, 1);
    refuse("LOOPS 0", 16, 0, 1, 0, 0, 1, 0, 1);
    refuse("CAPTURE and COMPARE", 16, 1, 2, 1, 1, 1, 0, 1);
    refuse("SHIFT 0", 16, 1, 0, 0, 1, 0, 0, 1);
    refuse("SHIFT 9", 16, 1, 3, 0, 1, 9, 0, 1);
    refuse("FMT 3", 16, 1, 0, 0, 1, 4, 3, 1);
    refuse("TREADY low", 16, 1, 3, 0, 0, 1, 0, 0);
    // Register read-back, with TC_LEN and TC_CTRL written in one word. Bits [7:3] of TC_CTRL, the
    // former RATE field included, read 0.
    reg_write(8'h00, {32'h0000_0ABC, 32'h0000_7FFE}, 8'hFF);
    reg_read(8'h00, word);
    if (word !== {32'h0000_0ABC, 32'h0000_7F06}) fail($sformatf("word 0x00 reads %h", word));
    reg_write(8'h08, 64'hFFFF_FFFF_FFFF_FFFF, 8'hFF);
    reg_read(8'h08, word);
    if (word[31:0] !== 32'h0000_FFFF) fail($sformatf("TC_SKIP reads %h", word[31:0]));
    reg_write(8'h20, 64'hFFFF_FFFF_FFFF_FFFF, 8'hFF);
    reg_read(8'h20, word);
    if (word !== 64'h0000_0000_0000_003F) fail($sformatf("word 0x20 reads %h", word));
    // A start that leaves out byte 0 does nothing, and the start checks see TC_LEN of the same
    // word.
    reg_write(8'h00, {32'd16, 32'h0000_0121}, 8'h02);
    reg_read(8'h00, word);
    if (word[0]) fail("a write without byte 0 started a run");
    // The run is held before its first memory read and then aborted.
    reg_write32(8'h20, 32'h0000_0001);
    tc_play_idle = 1'b0;
    reg_write(8'h00, {32'd20, 32'h0000_0101}, 8'hFF);
    reg_read(8'h00, word);
    if (!word[0] || word[43:32] !== 12'd20) begin
      fail($sformatf("start with TC_LEN 20 in the same word: %h", word));
    end
    reg_write32(8'h00, 32'h0);
    wait_idle(100);
    tc_play_idle = 1'b1;
    check_status(0, 1, 0);
    checks += 6;
  endtask

  // A start after an aborted compare run clears the lock and the counters. They must read 0 in
  // every cycle from the one after the start until the new run's first output beat leaves, before
  // which nothing can be counted or locked.
  task automatic run_restart_after_abort(input int first);
    logic [7:0] addr[3] = '{8'h08, 8'h10, 8'h18};
    logic [31:0] status;
    logic [63:0] word;
    longint stop_cycle;
    int reads = 0;
    setup(48 + int'($urandom % 32), 3, int'($urandom % 3), int'($urandom % 3), 16, 0, 1);
    err_pct = '{4, 4};
    transform_from(0, 1, 1 + int'($urandom % 3), 1 + int'($urandom % 3));
    start_run(0);
    while (emitted < run_len + 8) @(negedge clk);
    reg_write32(8'h00, 32'h0);
    finish_abort(0);
    reg_read32(8'h0C, status);
    if (status[12:8] === 5'd0) fail("the aborted run left no lock to clear");
    setup(48 + int'($urandom % 32), 2, run_rate, int'($urandom % 3), 16, 0, 1);
    err_pct = '{4, 4};
    start_run(0);
    stop_cycle = cyc + 4 * Latency;
    tc_reg_rd = 1'b1;
    tc_reg_addr = addr[first];
    for (int i = first + 1; tc_reg_rd; i++) begin
      @(negedge clk);
      word = tc_reg_rdata;
      if ((played > 0 && cyc >= play_cycle[0] + Latency) || cyc >= stop_cycle) begin
        tc_reg_rd = 1'b0;
      end else begin
        if (addr[(i-1)%3] == 8'h08 ? {word[44:40], word[36]} !== 6'd0 : word !== 64'd0) begin
          fail($sformatf("word 0x%h reads %h in the cycle %0d after the start", addr[(i-1)%3], word,
                         cyc - 1 - start_cycle));
        end
        reads++;
      end
      tc_reg_addr = addr[i%3];
    end
    tc_reg_rd = 1'b0;
    if (reads < 16) fail($sformatf("only %0d reads after the start", reads));
    finish_run();
    checks += reads;
  endtask

  // PACE AND RATE CHANGE
  int paced[3];  // runs finished at each rate
  int rate_aborts[7];  // aborts of run_rate_abort by kind

  function automatic int other_rate(input int rate);
    return (rate + 1 + int'($urandom % 2)) % 3;
  endfunction

  // The pace is that of mode_rate in the cycle of the start write, whatever mode_rate showed
  // before and whatever bits [5:4] of the write hold. The stand-in checks every gap, across the
  // pass ends as well.
  task automatic run_pace(input int rate, input bit switch_at_start);
    setup(16 + int'($urandom % 24), 2 + int'($urandom % 2),
          switch_at_start ? other_rate(rate) : rate, int'($urandom % 3), 4 * int'($urandom % 4), 0,
          1);
    err_pct = '{2, 2};
    start_run(0, switch_at_start ? rate : -1, 3 - rate);
    finish_run();
    if (start_rate == rate) paced[rate]++;
    checks++;
  endtask

  // A run at mode_rate R is aborted by a change of mode_rate. Kinds: 0 in mid-pass, 1 in the cycle
  // after the arrival of the first beat of a pass (a commit that lands there, pass 0 included), 2
  // after the last beat played and before the run ends, 3 while the start waits for the
  // memories, 4 in the cycle after the start write, 5 in the cycle of a write with RUN clear, 6
  // 0 to 7 cycles after a write with RUN clear, which sets RATE_CHANGE only when the change shows
  // in the cycle of the abort, the one after the write.
  task automatic run_rate_abort(input int kind);
    int len = 24 + int'($urandom % 40);
    int loops = 3;
    int rate = int'($urandom % 3);
    int target;
    int delay;
    bit rate_change = 1'b1;
    setup(len, loops, rate, int'($urandom % 3), 4 * (1 + int'($urandom % 4)), 0, 1);
    err_pct = '{3, 3};
    start_run(kind == 3);
    case (kind)
      0: begin
        target = 1 + int'($urandom % (run_beats - 2));
        while (played < target) @(negedge clk);
        repeat (int'($urandom % (1 << rate))) @(negedge clk);
        tc_mode_rate = 2'(other_rate(rate));
      end
      1: begin
        target = len * int'($urandom % loops);
        while (played < target + 1) @(negedge clk);
        tc_mode_rate = 2'(other_rate(rate));
      end
      2: begin
        while (played < run_beats) @(negedge clk);
        repeat (int'($urandom % (Latency - 1))) @(negedge clk);
        tc_mode_rate = 2'(other_rate(rate));
      end
      3: begin
        repeat (2 + int'($urandom % 6)) @(negedge clk);
        tc_mode_rate = 2'(other_rate(rate));
        repeat (2) @(negedge clk);
        tc_play_idle = 1'b1;
        tc_capt_idle = 1'b1;
      end
      4: begin
        tc_mode_rate = 2'(other_rate(rate));
      end
      5: begin
        target = int'($urandom % run_beats);
        while (played < target) @(negedge clk);
        reg_write_rate(8'h00, 64'h0, 8'h0F, other_rate(rate));
      end
      default: begin
        target = int'($urandom % run_beats);
        while (played < target) @(negedge clk);
        reg_write32(8'h00, 32'h0);
        delay = int'($urandom % 8);
        repeat (delay) @(negedge clk);
        tc_mode_rate = 2'(other_rate(rate));
        rate_change = delay == 0;
      end
    endcase
    finish_abort(rate_change);
    if ((kind == 3 || kind == 4) && played != 0) fail("playback after an abort before the first read");
    rate_aborts[kind]++;
  endtask

  // RATE_CHANGE stays through a refused start and through a change of mode_rate between runs,
  // clears at an accepted start, and stays clear after a run that ends normally.
  task automatic run_rate_change_status();
    logic [31:0] status;
    run_rate_abort(0);
    refuse("TC_LEN 15 after a rate change", 15, 1, 0, 0, 0, 1, 0, 1);
    tc_mode_rate = 2'(other_rate(int'(tc_mode_rate)));
    repeat (4) @(negedge clk);
    reg_read32(8'h0C, status);
    if (status[5:0] !== 6'b101100) fail($sformatf("status %h after a refused start", status));
    setup(32, 2, int'($urandom % 3), 0, 8, 0, 1);
    start_run(0);
    reg_read32(8'h0C, status);
    if (status[5:0] !== 6'b000001) fail($sformatf("status %h during a run", status));
    finish_run();
    tc_mode_rate = 2'(other_rate(run_rate));
    repeat (4) @(negedge clk);
    check_status(1, 0, 0, 0);
    checks += 2;
  endtask

  // rst_n clears RATE_CHANGE with every other register, and sets mode_rate to 0 as the engine
  // does.
  task automatic run_rate_change_reset();
    logic [31:0] status;
    logic [63:0] word;
    run_rate_abort(1);
    @(negedge clk);
    rst_n = 1'b0;
    tc_mode_rate = 2'd0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    reg_read32(8'h0C, status);
    if (status !== 32'd0) fail($sformatf("status %h after rst_n", status));
    reg_read(8'h00, word);
    if (word !== 64'd0) fail($sformatf("word 0x00 reads %h after rst_n", word));
    checks += 2;
  endtask

  // WATCHDOG
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "bnq_tcunit_tb: watchdog after %0d cycles", CycleLimit);
  end

  // SEQUENCE
  initial begin
    int cases;
    cyc = 0;
    rst_n = 1'b0;
    tc_reg_wr = 1'b0;
    tc_reg_rd = 1'b0;
    tc_reg_addr = 8'd0;
    tc_reg_wdata = 64'd0;
    tc_reg_wstrb = 8'd0;
    tc_engine_tready = 1'b1;
    tc_mode_rate = 2'd0;
    tc_play_idle = 1'b1;
    tc_capt_idle = 1'b1;
    tc_play_ce = 1'b0;
    tc_play_we = 1'b0;
    tc_play_addr = 11'd0;
    tc_play_wdata = 256'd0;
    tc_capt_ce = 1'b0;
    tc_capt_we = 1'b0;
    tc_capt_addr = 11'd0;
    tc_capt_wdata = 256'd0;
    m_axis_tvalid = 1'b0;
    run_len = 16;
    run_rate = 0;
    busy_seen = 0;
    drop_last = 0;
    ref_base = '{0, 0, 0};
    cause_cycle = Never;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    load_latency_words();
    check_read_latency();
    run_refusals();
    for (int swap = 0; swap < 2; swap++) begin
      for (int rot = 0; rot < 4; rot++) begin
        run_compare_case(swap, rot, $urandom % 4);
        run_compare_case(swap, $urandom % 4, rot);
      end
    end
    run_same_pols();
    for (int i = 0; i < 3; i++) run_slips();
    for (int skip = 4; skip < 12; skip++) run_ties(skip);
    for (int skip = 0; skip < 4; skip++) run_short_skip(skip);
    run_long_window();
    run_lost_last();
    run_saturation();
    run_capture_full();
    run_abort(0, 5);
    run_abort(0, 70);
    run_abort(1, 30);
    run_abort(1, 90);
    run_wait_for_idle();
    run_abort_waiting();
    // each word is read first in one of the three
    if ($test$plusargs("RESTART_AFTER_ABORT")) begin
      for (int first = 0; first < 3; first++) run_restart_after_abort(first);
    end
    for (int rate = 0; rate < 3; rate++) begin
      run_pace(rate, 0);
      run_pace(rate, 1);
    end
    for (int kind = 0; kind < 7; kind++) begin
      run_rate_abort(kind);
      run_rate_abort(kind);
    end
    run_rate_change_status();
    run_rate_change_reset();

    // COVERAGE OF THE SCENARIOS
    cases = 0;
    for (int q = 0; q < 2; q++)
    for (int s = 0; s < 2; s++) for (int r = 0; r < 4; r++) cases += lock_seen[q][s][r];
    if (cases != 16) begin
      fail($sformatf("only %0d of 16 lock cases per polarization were resolved", cases));
    end
    if (rot_ties == 0) fail("no rotation tie was resolved");
    if (assign_ties == 0) fail("no tie of straight against swapped was resolved");
    if (windows_dropped == 0) fail("no window was cut by the pass end");
    for (int rate = 0; rate < 3; rate++) begin
      if (paced[rate] < 2) fail($sformatf("only %0d runs paced at rate %0d", paced[rate], rate));
    end
    for (int kind = 0; kind < 7; kind++) begin
      if (rate_aborts[kind] == 0) fail($sformatf("no rate abort of kind %0d", kind));
    end

    $display("bnq_tcunit_tb: %0d checks, %0d errors, %0d windows closed, %0d dropped, ties %0d %0d",
             checks, errors, windows_closed, windows_dropped, rot_ties, assign_ties);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

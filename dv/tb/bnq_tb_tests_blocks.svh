// ADAPTATION BLOCK BOUNDARIES

// A test first builds a plan with one entry per input beat, then runs a
// driver that follows it and a control thread that serves the driver's
// requests. Positions are counted in beats from the slot where the
// adaptation counts its blocks from: the landing beat of the epoch, or the
// first beat after a datapath reset. Every block is a whole number of beats
// in every mode.
localparam int PlanSof = 1;
localparam int PlanLast = 2;
localparam int PlanSnap = 4;  // tap snapshot taken by this beat
localparam int PlanReset = 8;  // datapath reset held on this beat
localparam int PlanCommit = 16;  // commit of the next epoch requested after this beat
localparam int PlanLand = 32;  // this beat must land the pending epoch

localparam int RequestCommit = 0;
localparam int RequestSnap = 1;
localparam int RequestReset = 2;
localparam int RequestResetSnap = 3;

// Cycles that a snapshot keeps the control thread busy, from its write to
// its last read.
localparam int SnapSpacing = 600;

// PLAN
int plan_flags[$];
int plan_idle[$];  // idle cycles before the beat, or -1 for the source's own gap
int plan_epoch[$];  // epoch landed by the beat

settings_t plan_cfg[$];  // epoch 0 is committed before the traffic
bit plan_restart[$];
bit plan_taps[$];  // new shadow taps before the commit
int snap_epoch[$];  // epoch of each planned snapshot's beat
bit snap_in_dd[$];  // the snapshot's beat is two blocks into a DD epoch

int plan_slots;  // slots per beat
int plan_position;  // beats since the block count started
int plan_segment;  // beats of the current segment
bit plan_open;  // a stream is open
int plan_landings;
int plan_resets;
int plan_short;  // ignored tlast
int plan_snaps;
int plan_want_late;  // beats late by the source bound, or -1 to leave unchecked
real plan_time;  // cycles from the first beat, at least as few as the source takes
real plan_last_snap;  // plan_time of the last snapshot
real plan_cycles_per_beat;

function automatic int block_beats(input settings_t s);
  return (1 << (((s.eq >> 8) & 7) + 5)) / plan_slots;
endfunction

task automatic plan_start(input int mode);
  plan_flags.delete();
  plan_idle.delete();
  plan_epoch.delete();
  plan_cfg.delete();
  plan_restart.delete();
  plan_taps.delete();
  plan_slots = mode == BNQ_RATE_4 ? 1 : mode == BNQ_RATE_2 ? 2 : 4;

  // The plan's time must never run ahead of the source, or a snapshot finds
  // the control thread still reading the one before and the source stalls.
  // The source is paced at the mode rate, so the plan counts that rate.
  gap_kind = GapModeRate;
  plan_cycles_per_beat = real'(plan_slots);

  plan_position = 0;
  plan_segment = 0;
  plan_open = 1'b0;
  plan_landings = 0;
  plan_resets = 0;
  plan_short = 0;
  plan_snaps = 0;
  plan_want_late = -1;
  plan_time = 0.0;
  plan_last_snap = -1.0e6;
  snap_epoch.delete();
  snap_in_dd.delete();
endtask

task automatic plan_epoch_add(input settings_t s, input bit restart, input bit taps);
  plan_cfg.push_back(s);
  plan_restart.push_back(restart);
  plan_taps.push_back(taps);
endtask

// A landing needs a stream start or 16 beats of the segment before it, and a
// tlast is honoured only on a beat that brings the segment to 16 beats.
task automatic plan_beat(input int flags, input int idle_cycles);
  bit starts = !plan_open || (flags & PlanReset) != 0;
  if ((flags & PlanReset) != 0) begin
    plan_position = 0;
    plan_segment = 0;
    plan_resets++;
  end
  if ((flags & PlanLand) != 0) begin
    if (!starts && plan_segment < 16)
      fail($sformatf("plan: landing on beat %0d after %0d beats of its segment", plan_flags.size(),
                     plan_segment));
    plan_landings++;
    plan_position = 0;
    plan_segment = 0;
  end
  if (starts) plan_segment = 0;
  plan_time += idle_cycles >= 0 ? real'(idle_cycles + 1) : plan_cycles_per_beat;
  if ((flags & PlanReset) != 0) plan_time += real'(BNQ_DP_DRAIN + 100);
  if ((flags & PlanSnap) != 0) begin
    plan_last_snap = plan_time;
    plan_snaps++;
  end
  plan_flags.push_back(flags | (starts || (flags & PlanLand) != 0 ? PlanSof : 0));
  plan_idle.push_back(idle_cycles);
  plan_epoch.push_back(plan_landings - 1);
  plan_open = 1'b1;
  plan_position++;
  plan_segment++;
  if ((flags & PlanLast) != 0) begin
    if (plan_segment >= 16) plan_open = 1'b0;
    else plan_short++;
  end
endtask

task automatic plan_run(input int beats);
  for (int b = 0; b < beats; b++) plan_beat(0, -1);
endtask

// Plain beats until the next beat is at the given position.
task automatic plan_to(input int position);
  if (plan_position > position)
    fail($sformatf("plan: at beat %0d of the block count, %0d asked", plan_position, position));
  while (plan_position < position) plan_beat(0, -1);
endtask

// A snapshot is planned only where the last one has been read.
function automatic bit plan_snap_free();
  return plan_time + plan_cycles_per_beat - plan_last_snap >= SnapSpacing;
endfunction

// DRIVER AND CONTROL
int request_kind[$];
int requests_blocking;
int requests_acked;
int commits_done;
longint commit_cycle[$];
bit drive_done;
longint drive_stall;
int bound_late;  // beats whose h-th successor in the segment came later than B

int snap_addr[$];
bit snap_unread;
longint snap_due;
longint snap_limit;  // last cycle to poll for SNAP_DONE
bit snap_done_seen;
bit snap_dd;  // the snapshot's epoch is in DD by now
int snaps_read;
int dd_seen;
int resets_done;

// A snapshot or reset request returns once its CTRL write has completed.
task automatic request(input int kind, input bit wait_ack);
  int id = requests_blocking;
  longint from = cycle;
  request_kind.push_back(kind);
  if (wait_ack) begin
    requests_blocking++;
    while (requests_acked <= id) step();
    drive_stall += cycle - from;
  end
endtask

// SOURCE BOUND
// The driver counts the beats that its own arrivals make late by the source
// bound of the interface specification (Latency and release). Where no beat
// may be late, each of them fails as a fault of the testbench. A beat that
// waits for the cutter counts as arriving when its cutting starts, less one.
task automatic check_source_bound(input int b, ref longint arrived[$]);
  settings_t s = plan_cfg[plan_epoch[b]];
  int ahead = ((s.cpr >> 4) & 7) + 3;  // h = N/8 + 2
  int bound = 53 - (s.mode & 3);
  int last = arrived.size() - 1;
  if (last >= ahead && arrived[last] - arrived[last-ahead] > bound) begin
    bound_late++;
    if (!allow_late)
      fail($sformatf("source bound: beat %0d arrived %0d cycles after beat %0d, B is %0d", b,
                     arrived[last] - arrived[last-ahead], b - ahead, bound));
  end
  while (arrived.size() > ahead + 1) void'(arrived.pop_front());
endtask

task automatic plan_drive();
  /*verilator no_inline_task*/
  longint arrived[$];  // arrivals of the current segment's beats
  longint cut_start = 0;
  stream_busy = 1'b1;
  for (int b = 0; b < plan_flags.size(); b++) begin
    int flags = plan_flags[b];
    int gap = plan_idle[b] >= 0 ? plan_idle[b] : choose_gap();
    if (gap > 0) idle(gap);
    idle(0);
    if ((flags & PlanLand) != 0 && plan_epoch[b] > 0) begin
      longint from = cycle;
      while (commits_done < plan_epoch[b]) step();
      drive_stall += cycle - from;
      if (cycle > from) $display("cycle %0d: landing beat %0d waited %0d cycles for its commit",
                                 cycle, b, cycle - from);
    end
    if ((flags & PlanReset) != 0)
      request((flags & PlanSnap) != 0 ? RequestResetSnap : RequestReset, 1'b1);
    else if ((flags & PlanSnap) != 0) request(RequestSnap, 1'b1);
    send_beat((flags & PlanSof) != 0, (flags & PlanLast) != 0);
    if (b == 0 || (flags & PlanReset) != 0 || cut_start + plan_slots < last_accept + 1)
      cut_start = last_accept + 1;
    else cut_start += plan_slots;
    if ((flags & PlanSof) != 0) arrived.delete();
    arrived.push_back(cut_start - 1);
    check_source_bound(b, arrived);
    if ((flags & PlanLand) != 0 && plan_epoch[b] > 0 &&
        commit_cycle[plan_epoch[b]-1] >= last_accept)
      fail($sformatf("landing beat %0d arrived in cycle %0d, its commit completed in %0d", b,
                     last_accept, commit_cycle[plan_epoch[b]-1]));
    if ((flags & PlanCommit) != 0) request(RequestCommit, 1'b0);
  end
  idle(0);
  stream_busy = 1'b0;
  drive_done = 1'b1;
endtask

// Every tap inside NTAPS and one on each side of it, then the phase state.
task automatic snap_plan(input settings_t s, input bit dd_check);
  int half = (s.eq & 15) / 2 + 1;
  snap_addr.delete();
  snap_addr.push_back(BNQ_REG_MON_STATUS);
  for (int f = 0; f < 4; f++)
    for (int k = 7 - half; k <= 7 + half; k++)
      if (k >= 0 && k < BNQ_NTAPS) snap_addr.push_back(BNQ_REG_TAP_SNAP + 4 * (16 * f + k));
  snap_addr.push_back(BNQ_REG_SNAP_U);
  snap_addr.push_back(BNQ_REG_SNAP_THETA);
  snap_addr.push_back(BNQ_REG_SNAP_FREQ);
  snap_unread = 1'b1;
  snap_done_seen = 1'b0;
  snap_dd = dd_check;
endtask

// With allow_late the beats after a snapshot beat can come after a pause,
// so SNAP_DONE is polled. Otherwise it must be set L cycles after the beat.
task automatic snap_read_next();
  int value;
  int addr;
  if (!snap_done_seen) begin
    apb_peek(BNQ_REG_MON_STATUS, value);
    snap_done_seen = value[BNQ_MON_STATUS_SNAP_DONE] || !allow_late || cycle > snap_limit;
    if (!snap_done_seen) begin
      snap_due = cycle + 16;
      return;
    end
  end
  if (snap_addr.size() == 0) begin
    snap_unread = 1'b0;
    snaps_read++;
    return;
  end
  addr = snap_addr.pop_front();
  mon_read(addr, value);
  if (addr == BNQ_REG_MON_STATUS) begin
    if (!value[BNQ_MON_STATUS_SNAP_DONE]) fail("tap snapshot not taken");
    if (snap_dd) begin
      apb_peek(BNQ_REG_STATUS, value);
      if (!value[BNQ_STATUS_DD] || !apb_expected[BNQ_STATUS_DD])
        fail($sformatf("STATUS.DD %0d (model %0d) two blocks into a DD epoch",
                       value[BNQ_STATUS_DD], apb_expected[BNQ_STATUS_DD]));
      else dd_seen++;
    end
  end
endtask

task automatic snap_finish();
  while (snap_unread) begin
    while (cycle < snap_due) step();
    snap_read_next();
  end
endtask

// Random small values on a few shadow taps, inside and outside NTAPS.
task automatic write_random_taps();
  for (int i = 0; i < 8; i++) begin
    int f = $urandom_range(0, 3);
    int k = $urandom_range(0, BNQ_NTAPS - 1);
    int re = $urandom_range(0, 255) - 128;
    int im = $urandom_range(0, 255) - 128;
    if (k == 7) continue;
    apb_write_expect(BNQ_REG_TAPS + 4 * (16 * f + k), (re & 12'hFFF) | ((im & 12'hFFF) << 16), 1'b0);
  end
endtask

task automatic serve_commit();
  int value;
  int next = commits_done + 1;
  wait_not_busy(4000);
  apb_peek(BNQ_REG_STATUS, value);
  if (value[BNQ_STATUS_PENDING]) fail("the previous epoch has not landed on its planned beat");
  if (plan_taps[next]) write_random_taps();
  write_settings(plan_cfg[next]);
  commit(plan_restart[next], 0);
  commit_cycle.push_back(apb_cycle);
  commits_done++;
  $display("cycle %0d: epoch %0d committed, EQ 0x%h DD 0x%h%s", cycle, next, plan_cfg[next].eq,
           plan_cfg[next].dd, plan_restart[next] ? ", restart" : "");
endtask

task automatic serve_snap(input bit with_reset);
  int idle_max = apb_idle_max;
  int ctrl = (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_SNAP) |
      (with_reset ? 1 << BNQ_CTRL_DP_RESET : 0);
  int epoch = snap_epoch.pop_front();
  bit in_dd = snap_in_dd.pop_front();
  snap_finish();
  apb_idle_max = 0;
  apb_write(BNQ_REG_CTRL, ctrl);
  apb_idle_max = idle_max;
  requests_acked++;
  snap_plan(plan_cfg[epoch], in_dd);
  snap_due = cycle + BNQ_LATENCY + 12;
  snap_limit = snap_due + 8000;
endtask

// Counters once the finished slots are through, then the held beat.
task automatic serve_reset(input bit with_snap);
  int idle_max = apb_idle_max;
  longint start;
  if (with_snap) serve_snap(1'b1);
  else begin
    snap_finish();
    apb_idle_max = 0;
    apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
    apb_idle_max = idle_max;
    requests_acked++;
  end
  start = apb_cycle;
  $display("cycle %0d: DP_RESET set%s", start, with_snap ? " with SNAP" : "");
  while (cycle < start + BNQ_DP_DRAIN + 8) step();
  compare_counters();
  repeat ($urandom_range(0, 40)) step();
  release_stream(1 << BNQ_CTRL_ENABLE);
  if (with_snap) begin
    snap_due = cycle + BNQ_LATENCY + 12;
    snap_limit = snap_due + 8000;
  end
  resets_done++;
endtask

task automatic plan_control();
  /*verilator no_inline_task*/
  while (!drive_done || request_kind.size() > 0 || snap_unread) begin
    if (request_kind.size() > 0) begin
      case (request_kind.pop_front())
        RequestCommit: serve_commit();
        RequestSnap: serve_snap(1'b0);
        RequestReset: serve_reset(1'b0);
        default: serve_reset(1'b1);
      endcase
    end else if (snap_unread && cycle >= snap_due) snap_read_next();
    else step();
  end
endtask

// Marks the next planned beat as a snapshot of the current epoch.
task automatic plan_snap(input int flags, input int idle_cycles, input bit in_dd);
  snap_epoch.push_back(plan_landings - 1 + ((flags & PlanLand) != 0 ? 1 : 0));
  snap_in_dd.push_back(in_dd);
  plan_beat(flags | PlanSnap, idle_cycles);
endtask

// Beats whose output is due after a DP_RESET write never leave, at most
// L beats a reset.
task automatic run_plan(input bit want_clamps);
  int min_compared = plan_flags.size() - BNQ_LATENCY * plan_resets;
  request_kind.delete();
  commit_cycle.delete();
  requests_blocking = 0;
  requests_acked = 0;
  commits_done = 0;
  drive_done = 1'b0;
  drive_stall = 0;
  bound_late = 0;
  snap_unread = 1'b0;
  snaps_read = 0;
  dd_seen = 0;
  resets_done = 0;
  if (plan_landings != plan_cfg.size())
    fail($sformatf("plan: %0d landings for %0d epochs", plan_landings, plan_cfg.size()));
  $display("plan: %0d beats, %0d epochs, %0d snapshots, %0d datapath resets, %0d ignored tlast",
           plan_flags.size(), plan_cfg.size(), snap_epoch.size(), plan_resets, plan_short);
  if (plan_restart[0] && plan_taps[0]) write_random_taps();
  start_engine(plan_cfg[0]);
  fork
    plan_drive();
    plan_control();
  join
  check_quiescent();
  compare_counters();
  expect_counter(BNQ_REG_CNT_SHORT, "CNT_SHORT", plan_short > 0);
  if (want_clamps) expect_counter(BNQ_REG_CNT_SAT + 4 * BNQ_SP_LOOP, "CNT_SAT[LOOP]", 1'b1);
  $display("%0d snapshots read, %0d in DD, %0d monitor reads compared, %0d unsure",
           snaps_read, dd_seen, mon_compared, mon_unsure);
  $display("%0d cycles of source stall", drive_stall);
  if (plan_want_late >= 0) begin
    $display("%0d beats late by the source bound, %0d by the model", bound_late, late_seen);
    if (bound_late != plan_want_late)
      fail($sformatf("the source makes %0d beats late by the source bound, the plan %0d",
                     bound_late, plan_want_late));
    if (late_seen < bound_late)
      fail($sformatf("the model gives %0d late beats, the source bound %0d", late_seen,
                     bound_late));
  end
  if (commits_done != plan_cfg.size() - 1)
    fail($sformatf("%0d commits made for %0d epochs", commits_done, plan_cfg.size()));
  if (resets_done != plan_resets)
    fail($sformatf("%0d datapath resets made, %0d planned", resets_done, plan_resets));
  if (snaps_read != plan_snaps)
    fail($sformatf("%0d snapshots read, %0d planned", snaps_read, plan_snaps));
  if (mon_unsure != 0) fail($sformatf("%0d snapshot reads were not certain", mon_unsure));
  finish_test(min_compared);
endtask

function automatic settings_t adapt_settings(input settings_t s, input int ntaps, input bit adapt,
                                             input int adapt_blk, input int mu_cma, input int mu_dd,
                                             input bit dd);
  s.eq = ntaps | (int'(adapt) << 4) | (adapt_blk << 8) | (mu_cma << 16) | (mu_dd << 24);
  s.dd = int'(dd) | (1 << 4) | (16'hFFFF << 16);
  return s;
endfunction

// STEP SIZES AND BLOCK LENGTHS
// Each epoch lands exactly on the block grid of the epoch before, one beat
// after it or one beat before it. Snapshots are taken on the landing beat,
// on the first beat of the block where the first update is in use, and on
// the first beat of the last whole block, where the spacing allows. CMA
// epochs with MU_CMA 0 take the largest radius, so that their updates
// clamp whatever the channel.
typedef struct {
  int adapt_blk;
  int ntaps;
  bit adapt;
  int mu_cma;
  int mu_dd;
  bit dd;
  bit restart;
  bit sing;
} sweep_epoch_t;

task automatic test_blocks_sweep(input int mode);
  /*verilator no_inline_task*/
  settings_t base = default_settings(mode, 15);
  sweep_epoch_t epochs[$];
  int min_beats = mode == BNQ_RATE_4 ? 400 : mode == BNQ_RATE_2 ? 320 : 220;
  bit after_dd = 1'b0;
  epochs = '{
      '{0, 3, 1, 31, 31, 0, 1, 0},
      '{0, 15, 1, 0, 31, 0, 0, 1},
      '{1, 9, 1, 0, 0, 0, 1, 0},
      '{1, 3, 1, 31, 0, 0, 1, 1},
      '{2, 15, 1, 10, 0, 1, 1, 0},
      '{2, 9, 1, 0, 31, 0, 0, 0},
      '{3, 9, 1, 31, 31, 0, 1, 1},
      '{3, 15, 1, 31, 31, 1, 1, 0},
      '{3, 3, 1, 0, 0, 0, 0, 0},
      '{2, 9, 1, 12, 31, 1, 1, 1},
      '{3, 15, 1, 12, 0, 1, 0, 0},
      '{0, 7, 0, 0, 0, 0, 0, 0},
      '{1, 15, 1, 31, 12, 0, 1, 0}
  };
  base.sing = 14 << 4;
  plan_start(mode);
  foreach (epochs[e]) begin
    settings_t s = adapt_settings(base, epochs[e].ntaps, epochs[e].adapt, epochs[e].adapt_blk,
                                  epochs[e].mu_cma, epochs[e].mu_dd, epochs[e].dd);
    int beats = block_beats(s);
    int skip = after_dd && !epochs[e].dd ? (epochs[e].adapt_blk == 3 ? 256 : 128) / plan_slots : 0;
    int blocks = 4 + skip / beats;
    int offset = e % 3 == 0 ? 0 : e % 3 == 1 ? 1 : -1;
    int first_update = skip + 2 * beats;
    int block;
    s.sing = (14 << 4) | int'(epochs[e].sing);
    if (epochs[e].mu_cma == 0 && !epochs[e].dd) s.cma_r = 24'hFF_FFFF;
    while (blocks * beats < min_beats) blocks++;
    plan_epoch_add(s, epochs[e].restart, epochs[e].restart && e % 2 == 0);

    // landing, then the first block where an update is in use
    if (plan_snap_free() && real'(first_update) * plan_cycles_per_beat >= SnapSpacing)
      plan_snap(PlanLand, -1, 1'b0);
    else plan_beat(PlanLand, -1);
    plan_snap_block(first_update / beats, beats, e + 1 < epochs.size() ? PlanCommit : 0,
                    epochs[e].dd && epochs[e].adapt, block);
    while (blocks < block + 2 || real'((blocks - block) * beats) * plan_cycles_per_beat < 400.0)
      blocks++;

    // last whole block, then the beat before the next landing
    if (blocks - 1 > block &&
        plan_time + real'((blocks - 1 - block) * beats) * plan_cycles_per_beat - plan_last_snap >=
        SnapSpacing) begin
      plan_to((blocks - 1) * beats);
      plan_snap(0, -1, epochs[e].dd && epochs[e].adapt);
    end
    if (e + 1 < epochs.size()) begin
      int next_offset = (e + 1) % 3 == 0 ? 0 : (e + 1) % 3 == 1 ? 1 : -1;
      plan_to(blocks * beats + next_offset);
    end else begin
      plan_to(blocks * beats + 3);
      plan_beat(PlanLast, -1);
    end
    after_dd = epochs[e].dd;
    $display("epoch %0d: blocks of %0d beats, %0d blocks, %0d beats left out, landing %0d beats off the grid",
             e, beats, blocks, skip, offset);
  end
  run_plan(1'b1);
endtask

// STREAM ENDS AND PAUSES INSIDE A BLOCK
// Blocks run on across a stream end within one epoch, so a block is cut by
// a tlast, a new stream and pauses of the source, and snapshots are taken
// on the beats that follow. The second epoch is in DD and lands on a
// stream start. The third has no DD.EN, so its first 128 slots are left
// out, and a stream ends exactly where the first block left in starts.
function automatic int first_block_from(input int position, input int beats, input int offset);
  int block = 0;
  while (block * beats + offset < position) block++;
  return block;
endfunction

// Snapshot on the first beat of the first block from the given one that
// keeps the spacing of snapshots. Returns that block.
task automatic plan_snap_block(input int block, input int beats, input int flags, input bit in_dd,
                               output int taken);
  taken = first_block_from(plan_position, beats, 0);
  if (taken < block) taken = block;
  while (plan_time + real'(taken * beats - plan_position + 1) * plan_cycles_per_beat -
         plan_last_snap < SnapSpacing)
    taken++;
  plan_to(taken * beats);
  plan_snap(flags, -1, in_dd);
endtask

task automatic test_blocks_stream(input int mode);
  /*verilator no_inline_task*/
  settings_t base = default_settings(mode, 15);
  settings_t cma = adapt_settings(base, 15, 1'b1, 0, 6, 31, 1'b0);
  settings_t dd = adapt_settings(base, 9, 1'b1, 2, 10, 6, 1'b1);
  settings_t after = adapt_settings(base, 7, 1'b1, 1, 8, 31, 1'b0);
  int beats;
  int block;
  int skip;
  allow_late = 1'b1;
  plan_start(mode);
  plan_epoch_add(cma, 1'b1, 1'b1);
  plan_epoch_add(dd, 1'b1, 1'b1);
  plan_epoch_add(after, 1'b0, 1'b0);

  // stream end in the middle of a block, the next stream after a pause
  beats = block_beats(cma);
  plan_beat(PlanLand, -1);
  block = first_block_from(16, beats, beats / 2 - 1);
  if (block < 2) block = 2;
  plan_to(block * beats + beats / 2 - 1);
  plan_beat(PlanLast, -1);
  plan_snap(0, 300, 1'b0);

  // stream end on the last beat of a block, the next stream at once
  block = first_block_from(plan_position + 16, beats, 0);
  while (plan_time + real'(block * beats - plan_position + 1) * plan_cycles_per_beat -
         plan_last_snap < SnapSpacing)
    block++;
  plan_to(block * beats - 1);
  plan_beat(PlanLast, -1);
  plan_snap(0, 0, 1'b0);

  // tlast on the first beat of a block, an ignored tlast in the next stream
  block = first_block_from(plan_position + 16, beats, 0);
  plan_to(block * beats);
  plan_beat(PlanLast, -1);
  plan_beat(0, 100);
  plan_run(3);
  plan_beat(PlanLast, -1);

  // pauses before the last beat of a block and after its first beat
  block = first_block_from(plan_position + 1, beats, -1);
  plan_to(block * beats - 1);
  plan_beat(0, 400);
  plan_to(block * beats + 1);
  plan_beat(0, 400);
  plan_to((block + 1) * beats);
  if (plan_snap_free()) plan_snap(0, 500, 1'b0);
  else plan_beat(0, 500);
  plan_to((block + 1) * beats + beats / 2);
  plan_beat(PlanCommit, 2000);

  // the DD epoch lands on a stream start after a tlast in mid-block
  block = first_block_from(plan_position + 16, beats, beats / 2);
  plan_to(block * beats + beats / 2);
  plan_beat(PlanLast, -1);
  plan_beat(PlanLand, 200);
  beats = block_beats(dd);
  plan_to(beats / 2 - 1);
  plan_beat(PlanLast, -1);
  plan_beat(0, 500);
  plan_snap_block(2, beats, 0, 1'b1, block);
  plan_to((block + 1) * beats - 1);
  plan_beat(PlanCommit, 600);

  // no DD.EN: a stream ends on the last left-out beat
  plan_to((block + 2) * beats);
  plan_beat(PlanLand, -1);
  beats = block_beats(after);
  skip = 128 / plan_slots;
  plan_to(skip - 1);
  plan_beat(PlanLast, -1);
  plan_snap(0, 150, 1'b0);
  plan_to(skip + 2 * beats - 1);
  plan_beat(0, 400);
  plan_to(skip + 2 * beats);
  if (plan_snap_free()) plan_snap(0, -1, 1'b0);
  plan_to(skip + 4 * beats + beats / 2);
  plan_beat(PlanLast, -1);
  run_plan(1'b0);
endtask

// DATAPATH RESET INSIDE A BLOCK
// Each reset holds one beat, and the adaptation starts again from it. One
// reset falls while a commit waits for its frame start, which the held beat
// then carries, one in a DD epoch and one among the slots that an epoch
// after DD leaves out. With held set, two resets arm a snapshot in the
// write that sets DP_RESET, so it is taken on the held beat. Otherwise the
// snapshot is taken on the beat after it.
task automatic plan_reset_snap(input int flags, input bit held);
  if (held) plan_snap(flags | PlanReset, -1, 1'b0);
  else begin
    plan_beat(flags | PlanReset, -1);
    plan_snap(0, -1, 1'b0);
  end
endtask

task automatic test_blocks_reset(input int mode, input bit held);
  /*verilator no_inline_task*/
  settings_t base = default_settings(mode, 15);
  settings_t cma = adapt_settings(base, 15, 1'b1, 1, 5, 31, 1'b0);
  settings_t dd = adapt_settings(base, 3, 1'b1, 2, 10, 8, 1'b1);
  settings_t after = adapt_settings(base, 9, 1'b1, 3, 9, 0, 1'b0);
  int beats;
  int block;
  allow_late = 1'b1;
  plan_start(mode);
  plan_epoch_add(cma, 1'b1, 1'b1);
  plan_epoch_add(dd, 1'b1, 1'b1);
  plan_epoch_add(after, 1'b0, 1'b0);

  // mid-block, with a snapshot where the adaptation starts again
  beats = block_beats(cma);
  plan_beat(PlanLand, -1);
  plan_to(3 * beats + beats / 2);
  plan_reset_snap(0, held);
  plan_snap_block(2, beats, 0, 1'b0, block);

  // one beat into a block, then on the last beat of the first block
  plan_to((block + 1) * beats + 1);
  plan_beat(PlanReset, -1);
  plan_to(beats - 1);
  plan_beat(PlanReset, -1);

  // while the DD epoch waits for its frame start
  plan_to(3 * beats);
  plan_beat(PlanCommit, -1);
  plan_to(5 * beats + beats / 2);
  plan_reset_snap(PlanLand, held);
  beats = block_beats(dd);
  plan_snap_block(2, beats, 0, 1'b1, block);

  // mid-block in DD, which starts again from CMA
  plan_to(block * beats + beats / 2);
  plan_beat(PlanReset, -1);
  plan_snap_block(2, beats, PlanCommit, 1'b1, block);

  // among the left-out slots of the epoch after DD
  plan_to((block + 2) * beats);
  plan_beat(PlanLand, -1);
  beats = block_beats(after);
  plan_to(128 / plan_slots / 2);
  plan_beat(PlanReset, -1);
  plan_snap_block(2, beats, 0, 1'b0, block);
  plan_to(block * beats + beats / 2);
  plan_beat(PlanLast, -1);
  run_plan(1'b0);
endtask

// SNAPSHOT ARMED IN THE WRITE THAT SETS DP_RESET
// The shortest case of the held snapshot above, without a commit.
task automatic test_blocks_reset_snap_short();
  /*verilator no_inline_task*/
  settings_t s = adapt_settings(default_settings(BNQ_RATE_4, 15), 15, 1'b1, 0, 6, 31, 1'b0);
  plan_start(BNQ_RATE_4);
  plan_epoch_add(s, 1'b1, 1'b0);
  plan_beat(PlanLand, -1);
  plan_to(40);
  plan_snap(PlanReset, -1, 1'b0);
  plan_to(39);
  plan_beat(PlanLast, -1);
  run_plan(1'b0);
endtask

// LATE BEATS AROUND A COMMIT WITH RESTART
// Mode 4 at the mode rate with N = 32, so h is 6 and B is 53. The source
// pauses after the landing beat of an epoch with restart, then before its
// beat 128 with the next commit (with restart) requested after that beat,
// and then before the next landing beat. The two first pauses make 1 and 6
// beats late by the source bound. The beats before each landing have no
// bound, and the model's readiness rule alone decides whether they are late.
task automatic test_blocks_late_restart();
  /*verilator no_inline_task*/
  settings_t base = default_settings(BNQ_RATE_4, 15);
  settings_t first = adapt_settings(base, 15, 1'b1, 0, 6, 31, 1'b0);
  settings_t second = adapt_settings(base, 9, 1'b1, 1, 0, 0, 1'b0);
  settings_t third = adapt_settings(base, 3, 1'b1, 1, 31, 0, 1'b0);
  allow_late = 1'b1;
  plan_start(BNQ_RATE_4);
  plan_epoch_add(first, 1'b1, 1'b1);
  plan_epoch_add(second, 1'b1, 1'b0);
  plan_epoch_add(third, 1'b1, 1'b1);

  // pause right after the landing beat
  plan_beat(PlanLand, -1);
  plan_to(64);
  plan_beat(PlanCommit, -1);
  plan_to(400);
  plan_beat(PlanLand, -1);
  plan_beat(0, 100);

  // pause before beat 128, then the next commit
  plan_to(128);
  plan_beat(PlanCommit, 99);

  // pause before the next landing beat
  plan_to(300);
  plan_beat(PlanLand, 100);
  plan_to(100);
  plan_beat(PlanLast, -1);
  plan_want_late = 7;
  run_plan(1'b0);
endtask

task automatic run_blocks_test(output bit found);
  found = 1;
  case (test_name)
    "blocks_sweep_m4": test_blocks_sweep(BNQ_RATE_4);
    "blocks_sweep_m2": test_blocks_sweep(BNQ_RATE_2);
    "blocks_sweep_m1": test_blocks_sweep(BNQ_RATE_1);
    "blocks_stream_m4": test_blocks_stream(BNQ_RATE_4);
    "blocks_stream_m2": test_blocks_stream(BNQ_RATE_2);
    "blocks_stream_m1": test_blocks_stream(BNQ_RATE_1);
    "blocks_reset_m4": test_blocks_reset(BNQ_RATE_4, 1'b0);
    "blocks_reset_m2": test_blocks_reset(BNQ_RATE_2, 1'b0);
    "blocks_reset_m1": test_blocks_reset(BNQ_RATE_1, 1'b0);
    "blocks_reset_snap_m4": test_blocks_reset(BNQ_RATE_4, 1'b1);
    "blocks_reset_snap_m2": test_blocks_reset(BNQ_RATE_2, 1'b1);
    "blocks_reset_snap_m1": test_blocks_reset(BNQ_RATE_1, 1'b1);
    "blocks_reset_snap_short": test_blocks_reset_snap_short();
    "blocks_late_restart": test_blocks_late_restart();
    default: found = 0;
  endcase
endtask

// NETWORK SHAPE CHANGES

localparam int ShapeNew = 0;  // the other bank, with a new shape
localparam int ShapeSameBank = 1;  // the bank of the last network, rewritten while it is off
localparam int ShapeKeep = 2;  // bank and shape kept
localparam int ShapeOff = 3;  // network off

localparam int ShapeTouchWords = 8;  // bank lanes rewritten along with a new shape
localparam int ShapeStatusMask = (1 << BNQ_STATUS_BUSY) | (1 << BNQ_STATUS_PENDING) |
    (1 << BNQ_STATUS_EPOCH) | (1 << BNQ_STATUS_MLP_LOADED) | (1 << BNQ_STATUS_ACTIVE_BANK);

typedef struct {
  int kind;
  int mode;
  int shape0;
  int shape1;
  int outp_shift;
  bit sat;  // the model must count hidden and output clips by the next counter check
} shape_epoch_t;

shape_epoch_t shape_plan[$];
int shape_weight_max = 16;
int shape_bias_max = 512;
int shape_hold;  // frames between BUSY falling and the next change
bit shape_checkpoints;  // end the stream and compare every counter after each change
int shape_mark[$];  // corrected beats when BUSY fell after each landing

// Appends an epoch: kind, rate code, WIN, NL, H1 to H3, SH1 to SH3, SHO, ACT,
// INSH, OUTP.SHIFT and whether clips are expected.
task automatic shape_add(input int kind, input int mode, input int win, input int layers,
                         input int h1, input int h2, input int h3, input int sh1, input int sh2,
                         input int sh3, input int sho, input int act, input int insh,
                         input int outp_shift, input bit sat);
  shape_epoch_t e;
  e.kind = kind;
  e.mode = mode;
  e.shape0 = make_shape0(win, layers, h1, h2, h3);
  e.shape1 = make_shape1(sh1, sh2, sh3, sho, act, insh);
  e.outp_shift = outp_shift;
  e.sat = sat;
  shape_plan.push_back(e);
endtask

task automatic shape_add_off(input int mode);
  shape_add(ShapeOff, mode, 3, 1, 4, 4, 4, 0, 0, 0, 0, 0, 0, 2, 1'b0);
endtask

task automatic shape_add_keep(input int mode, input int outp_shift);
  shape_add(ShapeKeep, mode, 3, 1, 4, 4, 4, 0, 0, 0, 0, 0, 0, outp_shift, 1'b0);
endtask

// One bank lane drawn as load_bank draws it.
function automatic int shape_lane(input int word);
  int data;
  if (word >= BNQ_BIAS_BASE) begin
    int bias = $signed($urandom_range(0, 2 * shape_bias_max - 1)) - shape_bias_max;
    data = (bias & 32'h00FF_FFFF) | ($urandom & 32'hFF00_0000);
  end else begin
    for (int b = 0; b < 4; b++) begin
      int weight = $signed($urandom_range(0, 2 * shape_weight_max - 1)) - shape_weight_max;
      data[8*b+:8] = weight[7:0];
    end
  end
  return data;
endfunction

// New shape registers and a few new lanes in a bank that is not locked.
task automatic shape_write_bank(input int bank, input int shape0, input int shape1);
  write_shape(bank, shape0, shape1);
  for (int i = 0; i < ShapeTouchWords; i++) begin
    int index = $urandom_range(0, 511);
    apb_write_expect(BNQ_REG_BANK0 + 16'h0800 * bank + 4 * index, shape_lane(index / 8), 1'b0);
  end
endtask

// Counts of the hidden and output points, design against the model. With
// want set the model must have counted clips at both since the last call.
int shape_hid_seen;
int shape_out_seen;

task automatic shape_check_clips(input bit want, input string where);
  int value;
  int hid;
  int out;
  apb_read(BNQ_REG_CNT_SAT + 4 * BNQ_SP_MLP_HID, -1, value);
  hid = apb_expected;
  apb_read(BNQ_REG_CNT_SAT + 4 * BNQ_SP_MLP_OUT, -1, value);
  out = apb_expected;
  $display("%s: MLP_HID +%0d, MLP_OUT +%0d in the model", where, hid - shape_hid_seen,
           out - shape_out_seen);
  if (want && hid == shape_hid_seen)
    fail($sformatf("%s: the model counts no hidden clip, the plan expects some", where));
  if (want && out == shape_out_seen)
    fail($sformatf("%s: the model counts no output clip, the plan expects some", where));
  shape_hid_seen = hid;
  shape_out_seen = out;
endtask

// Prepares and commits epoch n of the plan.
int shape_bank;  // bank of the last network
bit shape_on;  // the epoch in force runs the network

task automatic shape_change(input int n, inout settings_t s);
  shape_epoch_t e = shape_plan[n];
  int bank = shape_bank;
  if (e.kind == ShapeNew) bank = 1 - shape_bank;
  $display("cycle %0d, %0d errors so far: epoch %0d, rate code %0d to %0d, %s, bank %0d",
           cycle, errors, n, src_mode, e.mode,
           e.kind == ShapeOff ? "off" : e.kind == ShapeKeep ? "kept" :
           e.kind == ShapeSameBank ? "same bank" : "new", bank);
  $display("  SHAPE0 0x%h, SHAPE1 0x%h, %0d MACs", e.shape0, e.shape1, 16 * shape_tiles(e.shape0));
  if (e.kind == ShapeNew || e.kind == ShapeSameBank) begin
    if (shape_on)
      apb_write_expect(BNQ_REG_SHAPE0 + BNQ_REG_SHAPE_STRIDE * shape_bank, e.shape0, 1'b1);
    shape_write_bank(bank, e.shape0, e.shape1);
  end

  s.mode = e.mode;
  s.outp = outp_value(e.outp_shift, e.kind != ShapeOff, bank);
  apb_write(BNQ_REG_MODE, s.mode);
  apb_write(BNQ_REG_OUTP, s.outp);
  wait_mid_frame();
  if (e.mode != src_mode) commit_mode(1'b0, e.mode, 0);
  else commit(1'b0, 0);
  shape_bank = bank;
  shape_on = e.kind != ShapeOff;
endtask

// Runs the plan under traffic. Epoch 0 lands on the first beat, and every
// later epoch lands mid-stream as soon as the change before it is over.
task automatic shape_run();
  /*verilator no_inline_task*/
  shape_epoch_t first = shape_plan[0];
  settings_t s = default_settings(first.mode, 7);
  int n = 1;
  int value;

  // kept and off epochs take the shape before them
  foreach (shape_plan[i]) begin
    int budget = budget_by_mode[shape_plan[i].mode];
    if (i > 0 && shape_plan[i].kind inside {ShapeKeep, ShapeOff}) begin
      shape_plan[i].shape0 = shape_plan[i-1].shape0;
      shape_plan[i].shape1 = shape_plan[i-1].shape1;
    end
    if (shape_plan[i].kind != ShapeOff && 16 * shape_tiles(shape_plan[i].shape0) > budget)
      fail($sformatf("plan: epoch %0d costs %0d MACs, over the budget of %0d", i,
                     16 * shape_tiles(shape_plan[i].shape0), budget));
  end
  load_bank(0, first.shape0, first.shape1, shape_weight_max, shape_bias_max, 1'b0, 1'b0);
  load_bank(1, first.shape0, first.shape1, shape_weight_max, shape_bias_max, 1'b0, 1'b0);
  s.outp = outp_value(first.outp_shift, first.kind != ShapeOff, 0);
  shape_bank = 0;
  shape_on = first.kind != ShapeOff;
  start_engine(s);

  while (n < shape_plan.size()) begin
    bit want_clips;
    want_clips = 1'b0;
    fork
      stream_frames(0);
      begin
        wait_frames(1);
        if (n == 1) begin
          wait_not_busy(1000);
          shape_mark.push_back(corrected);
        end
        do begin
          want_clips |= shape_plan[n].sat | shape_plan[n-1].sat;
          if (shape_hold > 0) wait_frames(shape_hold);
          shape_change(n, s);
          n++;
          wait_not_busy(1000);
          shape_mark.push_back(corrected);
          apb_read(BNQ_REG_STATUS, ShapeStatusMask, value);
        end while (!shape_checkpoints && n < shape_plan.size());
        wait_frames(shape_hold + 1);
        stream_stop = 1'b1;
      end
    join
    if (shape_checkpoints || n == shape_plan.size()) begin
      settle();
      compare_counters();
      shape_check_clips(want_clips & shape_checkpoints, $sformatf("after epoch %0d", n - 1));
    end
  end

  check_quiescent();
  shape_mark.push_back(corrected);
  for (int i = 0; i < shape_plan.size(); i++) begin
    int beats = shape_mark[i+1] - shape_mark[i];
    $display("epoch %0d: %0d corrected beats from BUSY falling to the next fall", i, beats);
    if (shape_plan[i].kind != ShapeOff && beats == 0)
      fail($sformatf("epoch %0d gave no corrected beat before the next change", i));
  end
  apb_read(BNQ_REG_CNT_OVERRUN, -1, value);
  if (value != 0)
    fail($sformatf("%0d beats overran with the source at or below the mode rate", value));
  finish_test(1000);
endtask

// FIXED PLANS
// Every mode has one-, two- and three-layer shapes, odd widths, zero shifts,
// hard-tanh on different layers, every window, the network off and its bank
// rewritten, an epoch that keeps the network, and two epochs that differ only
// in shifts and activations. Four epochs in a row clip at the hidden and
// output points, and the layer that is the output of one is hidden in the next.
task automatic shape_plan_m4();
  int m = BNQ_RATE_4;
  shape_plan.delete();
  shape_add(ShapeNew, m, 3, 1, 16, 4, 4, 5, 0, 0, 6, 0, 2, 2, 1'b0);
  shape_add(ShapeNew, m, 5, 2, 8, 8, 4, 4, 5, 0, 5, 2, 2, 2, 1'b0);
  shape_add(ShapeNew, m, 3, 3, 8, 8, 4, 5, 0, 3, 0, 5, 1, 2, 1'b0);
  shape_add_off(m);
  shape_add(ShapeSameBank, m, 9, 1, 5, 4, 4, 3, 0, 0, 4, 1, 3, 2, 1'b0);
  shape_add_keep(m, 1);
  shape_add(ShapeNew, m, 3, 1, 12, 4, 4, 2, 0, 0, 0, 0, 0, 2, 1'b1);
  shape_add(ShapeNew, m, 3, 2, 12, 6, 4, 2, 1, 0, 0, 0, 0, 2, 1'b1);
  shape_add(ShapeNew, m, 3, 1, 10, 4, 4, 1, 0, 0, 0, 1, 0, 2, 1'b1);
  shape_add(ShapeNew, m, 3, 3, 4, 7, 4, 0, 0, 0, 0, 3, 0, 2, 1'b1);
  shape_add(ShapeNew, m, 7, 2, 4, 4, 4, 6, 2, 0, 7, 1, 3, 2, 1'b0);
  shape_add_off(m);
  shape_add(ShapeNew, m, 5, 1, 16, 4, 4, 5, 0, 0, 5, 0, 2, 2, 1'b0);
  shape_add(ShapeNew, m, 5, 1, 16, 4, 4, 0, 0, 0, 0, 1, 0, 2, 1'b1);
  shape_add(ShapeNew, m, 3, 2, 16, 4, 4, 3, 0, 0, 2, 2, 1, 3, 1'b0);
endtask

task automatic shape_plan_m2();
  int m = BNQ_RATE_2;
  shape_plan.delete();
  shape_add(ShapeNew, m, 9, 2, 16, 8, 4, 5, 5, 0, 6, 0, 2, 2, 1'b0);
  shape_add(ShapeNew, m, 5, 1, 32, 4, 4, 6, 0, 0, 5, 1, 2, 2, 1'b0);
  shape_add(ShapeNew, m, 7, 3, 12, 12, 8, 5, 4, 0, 0, 6, 2, 2, 1'b0);
  shape_add_off(m);
  shape_add(ShapeSameBank, m, 3, 3, 9, 17, 5, 4, 0, 5, 3, 2, 1, 2, 1'b0);
  shape_add(ShapeNew, m, 3, 1, 20, 4, 4, 2, 0, 0, 0, 0, 0, 2, 1'b1);
  shape_add(ShapeNew, m, 3, 2, 20, 12, 4, 2, 2, 0, 0, 0, 0, 2, 1'b1);
  shape_add(ShapeNew, m, 5, 3, 8, 8, 8, 1, 1, 1, 0, 7, 0, 2, 1'b1);
  shape_add(ShapeNew, m, 9, 1, 8, 4, 4, 1, 0, 0, 0, 0, 0, 2, 1'b1);
  shape_add_keep(m, 3);
  shape_add(ShapeNew, m, 9, 3, 8, 8, 4, 6, 5, 4, 6, 4, 3, 2, 1'b0);
  shape_add_off(m);
  shape_add(ShapeNew, m, 5, 2, 4, 31, 4, 5, 0, 0, 4, 1, 2, 2, 1'b0);
  shape_add(ShapeNew, m, 5, 2, 4, 31, 4, 0, 2, 0, 0, 2, 0, 2, 1'b1);
endtask

task automatic shape_plan_m1();
  int m = BNQ_RATE_1;
  shape_plan.delete();
  shape_add(ShapeNew, m, 9, 1, 32, 4, 4, 6, 0, 0, 6, 0, 2, 2, 1'b0);
  shape_add(ShapeNew, m, 7, 3, 24, 16, 12, 5, 4, 4, 5, 2, 2, 2, 1'b0);
  shape_add(ShapeNew, m, 9, 3, 28, 12, 8, 6, 0, 3, 0, 5, 2, 2, 1'b0);
  shape_add(ShapeNew, m, 5, 2, 32, 20, 4, 5, 5, 0, 6, 3, 1, 2, 1'b0);
  shape_add(ShapeNew, m, 3, 2, 32, 32, 4, 5, 4, 0, 5, 1, 2, 2, 1'b0);
  shape_add_off(m);
  shape_add(ShapeSameBank, m, 3, 3, 32, 28, 4, 6, 5, 3, 5, 0, 2, 2, 1'b0);
  shape_add(ShapeNew, m, 3, 1, 24, 4, 4, 2, 0, 0, 0, 0, 0, 2, 1'b1);
  shape_add(ShapeNew, m, 3, 2, 24, 24, 4, 2, 2, 0, 0, 0, 0, 2, 1'b1);
  shape_add(ShapeNew, m, 3, 3, 16, 16, 16, 1, 1, 1, 0, 2, 0, 2, 1'b1);
  shape_add(ShapeNew, m, 9, 1, 13, 4, 4, 1, 0, 0, 0, 1, 0, 2, 1'b1);
  shape_add_keep(m, 0);
  shape_add(ShapeNew, m, 7, 2, 6, 6, 4, 3, 0, 0, 4, 3, 3, 2, 1'b0);
  shape_add(ShapeNew, m, 7, 2, 6, 6, 4, 0, 3, 0, 0, 0, 0, 2, 1'b1);
endtask

// Rate changes that land with a new shape, with the network off across a
// change, and with the shape kept across two.
task automatic shape_plan_modes();
  shape_plan.delete();
  shape_add(ShapeNew, BNQ_RATE_4, 3, 1, 16, 4, 4, 5, 0, 0, 6, 0, 2, 2, 1'b0);
  shape_add(ShapeNew, BNQ_RATE_2, 9, 2, 16, 8, 4, 5, 5, 0, 6, 2, 2, 2, 1'b0);
  shape_add(ShapeNew, BNQ_RATE_1, 9, 3, 28, 12, 8, 6, 0, 3, 0, 5, 2, 2, 1'b0);
  shape_add(ShapeNew, BNQ_RATE_4, 3, 2, 8, 8, 4, 2, 2, 0, 0, 0, 0, 2, 1'b1);
  shape_add(ShapeNew, BNQ_RATE_1, 9, 1, 32, 4, 4, 2, 0, 0, 0, 1, 0, 2, 1'b1);
  shape_add(ShapeNew, BNQ_RATE_2, 5, 1, 32, 4, 4, 6, 0, 0, 5, 0, 2, 2, 1'b0);
  shape_add_off(BNQ_RATE_4);
  shape_add(ShapeSameBank, BNQ_RATE_1, 7, 3, 24, 16, 12, 5, 4, 4, 5, 2, 2, 2, 1'b0);
  shape_add(ShapeNew, BNQ_RATE_2, 3, 3, 4, 4, 4, 0, 0, 0, 0, 7, 0, 2, 1'b1);
  shape_add_keep(BNQ_RATE_4, 2);
  shape_add_keep(BNQ_RATE_1, 1);
  shape_add(ShapeNew, BNQ_RATE_4, 7, 2, 4, 4, 4, 6, 2, 0, 7, 1, 3, 2, 1'b0);
  shape_add_off(BNQ_RATE_2);
  shape_add(ShapeNew, BNQ_RATE_4, 5, 1, 16, 4, 4, 5, 0, 0, 5, 0, 2, 2, 1'b0);
endtask

// RANDOM PLAN
function automatic int random_shape0(input int mode);
  int wins[4] = '{3, 5, 7, 9};
  int shape0;
  int layers;
  int w;
  do begin
    layers = $urandom_range(1, 3);
    w = $urandom_range(0, 3);
    shape0 = make_shape0(wins[w], layers, $urandom_range(4, 32),
                         layers >= 2 ? $urandom_range(4, 32) : 4,
                         layers >= 3 ? $urandom_range(4, 32) : 4);
  end while (16 * shape_tiles(shape0) > budget_by_mode[mode]);
  return shape0;
endfunction

// A shift of zero in one case of four, otherwise up to 7.
function automatic int random_shift();
  return $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 7);
endfunction

task automatic shape_plan_random(input int epochs);
  int mode;
  int last_shape0;
  int pick;
  bit was_off;
  shape_epoch_t e;
  shape_plan.delete();
  mode = $urandom_range(0, 2);
  for (int n = 0; n < epochs; n++) begin
    pick = $urandom_range(0, 11);
    was_off = n > 0 && shape_plan[n-1].kind == ShapeOff;
    if (n > 0 && $urandom_range(0, 1) == 0) mode = (mode + $urandom_range(1, 2)) % 3;
    e.mode = mode;
    if (n == 0) e.kind = ShapeNew;
    else if (was_off) e.kind = pick < 6 ? ShapeSameBank : pick < 8 ? ShapeKeep : ShapeNew;
    else e.kind = pick < 3 ? ShapeOff : pick < 5 ? ShapeKeep : ShapeNew;
    if (e.kind == ShapeKeep && 16 * shape_tiles(last_shape0) > budget_by_mode[mode])
      e.kind = ShapeNew;
    e.shape0 = e.kind == ShapeNew || e.kind == ShapeSameBank ? random_shape0(mode) : last_shape0;
    e.shape1 = make_shape1(random_shift(), random_shift(), random_shift(), random_shift(),
                           $urandom_range(0, 7), $urandom_range(0, 3));
    e.outp_shift = $urandom_range(0, 3);
    e.sat = 1'b0;
    last_shape0 = e.shape0;
    shape_plan.push_back(e);
  end
endtask

task automatic run_shape_test(output bit found);
  found = 1;
  shape_checkpoints = 1'b1;
  shape_hold = 0;
  gap_kind = GapModeRate;
  case (test_name)
    "shape_m4": shape_plan_m4();
    "shape_m2": begin
      frame_len = 32;
      shape_plan_m2();
    end
    "shape_m1": begin
      frame_len = 16;
      shape_plan_m1();
    end
    "shape_modes": shape_plan_modes();
    "shape_random": begin
      shape_checkpoints = 1'b0;
      shape_hold = $urandom_range(0, 1);
      gap_kind = GapRandom;
      shape_plan_random(14);
    end
    default: found = 0;
  endcase
  if (found) shape_run();
endtask

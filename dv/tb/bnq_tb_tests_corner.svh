// PARAMETER RANGE AND CORNER CASES

import "DPI-C" function void bnq_tb_source_jones(
  input chandle h,
  input real theta,
  input real phi,
  input real echo
);
import "DPI-C" function int bnq_tb_source_step(
  input chandle h,
  input longint symbol,
  input int mask,
  input real radians
);
import "DPI-C" function longint bnq_tb_source_symbols(input chandle h);

// OUTPUT RECORD
// Output beat n is the output of source beat n while no beat is dropped.
bit [159:0] corner_data[$];
int corner_user[$];
int corner_nocorr;  // output beats with NOCORR since the test cleared it

always @(negedge clk)
  if (cycle > 0 && rst_n === 1'b1 && m_axis_tvalid === 1'b1) begin
    corner_data.push_back(m_axis_tdata);
    corner_user.push_back(int'(m_axis_tuser));
    if (m_axis_tuser[3]) corner_nocorr++;
  end

function automatic int symbols_per_clock(input int mode);
  return mode == BNQ_RATE_4 ? 4 : mode == BNQ_RATE_2 ? 2 : 1;
endfunction

function automatic int mode_budget(input int mode);
  return 1536 / symbols_per_clock(mode);
endfunction

// component c (X I, X Q, Y I, Y Q) of symbol i
function automatic int out_component(input bit [159:0] data, input int i, input int c);
  bit [9:0] value = data[40*i+10*c+:10];
  return int'($signed(value));
endfunction

// Quadrant of a QPSK decision, counter-clockwise from the first.
function automatic int out_quadrant(input bit [159:0] data, input int i, input int pol);
  bit negative_i = out_component(data, i, 2 * pol) < 0;
  bit negative_q = out_component(data, i, 2 * pol + 1) < 0;
  return negative_i ? (negative_q ? 2 : 1) : (negative_q ? 3 : 0);
endfunction

// Smallest fraction of symbols whose X and Y decisions differ under any
// common quarter-turn rotation, over output beats first to last - 1.
function automatic real pol_match_error(input int first, input int last);
  int mismatch[4] = '{0, 0, 0, 0};
  int total = 0;
  int best;
  for (int b = first; b < last; b++)
    for (int i = 0; i < 4; i++) begin
      int x = out_quadrant(corner_data[b], i, 0);
      int y = out_quadrant(corner_data[b], i, 1);
      for (int r = 0; r < 4; r++) if (x != (y + r) % 4) mismatch[r]++;
      total++;
    end
  best = mismatch[0];
  for (int r = 1; r < 4; r++) if (mismatch[r] < best) best = mismatch[r];
  return total == 0 ? 0.0 : real'(best) / real'(total);
endfunction

function automatic settings_t with_bps(input settings_t s, input int points, input int window);
  s.cpr = (s.cpr & ~32'h73) | points | (window << 4);
  return s;
endfunction

// MLP SHAPES BY LAYER COUNT
localparam int CornerAtBudget = 0;  // widths multiples of 4, cost equals the budget
localparam int CornerCostOver = 1;  // smallest cost above the budget
localparam int CornerWeightOver = 2;  // smallest weight count above the budget
localparam int CornerLargest = 3;  // largest cost within the budget

// Searches the shapes of exactly the given layer count. Among equals the
// shape with the fewest weights wins. Returns 0 when none exists.
function automatic int find_layer_shape(input int kind, input int layers, input int budget);
  int best = 0;
  int best_cost = 0;
  int best_weights = 0;
  int wins[4] = '{3, 5, 7, 9};
  for (int w = 0; w < 4; w++)
  for (int h1 = 4; h1 <= 32; h1++)
  for (int h2 = 4; h2 <= (layers >= 2 ? 32 : 4); h2++)
  for (int h3 = 4; h3 <= (layers >= 3 ? 32 : 4); h3++) begin
    int shape0 = make_shape0(wins[w], layers, h1, h2, h3);
    int cost = 16 * shape_tiles(shape0);
    int weights = shape_weights(shape0);
    bit round = (h1 % 4 == 0) && (h2 % 4 == 0) && (h3 % 4 == 0);
    bit better;
    case (kind)
      CornerAtBudget: better = round && cost == budget && (best == 0 || weights < best_weights);
      CornerCostOver:
      better = cost > budget &&
          (best == 0 || cost < best_cost || (cost == best_cost && weights < best_weights));
      CornerWeightOver:
      better = weights > budget &&
          (best == 0 || weights < best_weights || (weights == best_weights && cost < best_cost));
      default:
      better = round && cost <= budget &&
          (best == 0 || cost > best_cost || (cost == best_cost && weights < best_weights));
    endcase
    if (better) begin
      best = shape0;
      best_cost = cost;
      best_weights = weights;
    end
  end
  return best;
endfunction

function automatic int largest_budget_shape(input int layers, input int budget);
  int shape0 = find_layer_shape(CornerAtBudget, layers, budget);
  if (shape0 == 0) begin
    shape0 = find_layer_shape(CornerLargest, layers, budget);
    $display("no %0d-layer shape costs exactly %0d MACs, using SHAPE0 0x%h at %0d MACs", layers,
             budget, shape0, 16 * shape_tiles(shape0));
  end
  return shape0;
endfunction

task automatic write_shape(input int bank, input int shape0, input int shape1);
  apb_write_expect(BNQ_REG_SHAPE0 + BNQ_REG_SHAPE_STRIDE * bank, shape0, 1'b0);
  apb_write_expect(BNQ_REG_SHAPE1 + BNQ_REG_SHAPE_STRIDE * bank, shape1, 1'b0);
endtask

// Source of one QPSK tributary per received polarization, without
// carrier offset or phase noise.
task automatic aligned_source(input real snr_db);
  if (source != null) bnq_tb_source_free(source);
  source = bnq_tb_source_new($urandom, SourceChannel, BNQ_FMT_QPSK, 64, snr_db, 0.0, 0.0);
  bnq_tb_source_jones(source, 0.0, 0.0, 1.0);
endtask

// BPS WINDOW RANGE
// Every window code lands at a frame start under traffic, with the phase
// count and the restart varied along.
task automatic test_corner_bps(input int mode);
  /*verilator no_inline_task*/
  settings_t s = with_bps(default_settings(mode, 7), 0, 0);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_frames(1);
      for (int step = 1; step < 10; step++) begin
        int window = step % 8;
        s = with_bps(s, step % 3, window);
        $display("cycle %0d, %0d errors so far: BPS_N code %0d (%0d symbols), BPS_P code %0d next",
                 cycle, errors, window, 8 * (window + 1), step % 3);
        apb_write(BNQ_REG_CPR, s.cpr);
        wait_mid_frame();
        commit(step % 2, 0);
        wait_not_busy(800);
        wait_frames(1);
      end
      stream_stop = 1'b1;
    end
  join

  // a short stream at each end of the range
  s = with_bps(s, 2, 7);
  apb_write(BNQ_REG_CPR, s.cpr);
  commit(1'b1, 0);
  send_stream(20, -1, 0);
  s = with_bps(s, 0, 0);
  apb_write(BNQ_REG_CPR, s.cpr);
  wait_not_busy(800);
  commit(1'b1, 0);
  send_stream(16, -1, 0);
  check_quiescent();
  finish_test(600);
endtask

// POLARIZATION SINGULARITY
function automatic int tap_part(input int word, input int part);
  bit [11:0] value = word[16*part+:12];
  return int'($signed(value));
endfunction

function automatic int clamp_tap(input int value);
  return value > 2047 ? 2047 : value;
endfunction

// The snapshot taps, read against the model, must show Y taps rebuilt as
// the orthogonal complement of the X taps.
task automatic check_complement();
  int value;
  int taps[4][BNQ_NTAPS];
  apb_read(BNQ_REG_MON_STATUS, 1 << BNQ_MON_STATUS_SNAP_DONE, value);
  if (!value[BNQ_MON_STATUS_SNAP_DONE]) fail("the tap snapshot was never taken");
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < BNQ_NTAPS; k++) apb_read(BNQ_REG_TAP_SNAP + 4 * (16 * f + k), -1, taps[f][k]);
  for (int k = 0; k < BNQ_NTAPS; k++) begin
    int xx = taps[0][BNQ_NTAPS-1-k];
    int xy = taps[1][BNQ_NTAPS-1-k];
    if (tap_part(taps[2][k], 0) != clamp_tap(-tap_part(xy, 0)) ||
        tap_part(taps[2][k], 1) != tap_part(xy, 1))
      fail($sformatf("snapshot YX tap %0d 0x%h, XY tap %0d 0x%h", k, taps[2][k], 14 - k, xy));
    if (tap_part(taps[3][k], 0) != tap_part(xx, 0) ||
        tap_part(taps[3][k], 1) != clamp_tap(-tap_part(xx, 1)))
      fail($sformatf("snapshot YY tap %0d 0x%h, XX tap %0d 0x%h", k, taps[3][k], 14 - k, xx));
  end
  $display("snapshot XX taps 6 to 8: 0x%h 0x%h 0x%h, XY: 0x%h 0x%h 0x%h", taps[0][6], taps[0][7],
           taps[0][8], taps[1][6], taps[1][7], taps[1][8]);
endtask

// Both outputs start on the X input, so both carry tributary X until the
// rebuilt Y taps are in use from the third adaptation block (slot 64). The
// BPS window of 32 symbols looks ahead 16 / S slots, which ends the
// identical outputs that much earlier.
// With a full-scale XY tap the rebuilt YX tap is the negated -2048, which
// clamps to 2047.
task automatic test_corner_sing(input int mode, input bit clamp);
  /*verilator no_inline_task*/
  settings_t s = default_settings(mode, 15);
  int same_beats = (64 - 16 / symbols_per_clock(mode)) * symbols_per_clock(mode) / 4;
  int value;
  real error;
  aligned_source(25.0);
  s.eq = 15 | (1 << 4) | (0 << 8) | (1 << 16) | (20 << 24);
  s.sing = 1 | (14 << 4);
  for (int f = 0; f < 4; f++)
    for (int k = 0; k < BNQ_NTAPS; k++)
      apb_write(BNQ_REG_TAPS + 4 * (16 * f + k), (k == 7 && (f == 0 || f == 2)) ? 1024 : 0);
  if (clamp) begin
    // a small step keeps the XY tap at -2048 through the first update
    s.eq = (s.eq & ~(32'h1F << 16)) | (13 << 16);
    apb_write(BNQ_REG_TAPS + 4 * (16 * 1 + 7), 32'h0000_0800);
    apb_write(BNQ_REG_TAPS + 4 * (16 * 3 + 7), 32'h0000_0800);
  end
  frame_len = 64;
  start_engine(s);
  fork
    stream_frames(8);
    begin
      // snapshot of the taps in use in the third block
      int idle_max = apb_idle_max;
      wait (beats_in >= 16 * symbols_per_clock(mode));
      apb_idle_max = 0;
      apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_SNAP));
      apb_idle_max = idle_max;
      if (beats_in >= 24 * symbols_per_clock(mode)) fail("snapshot armed too late");
    end
  join
  check_quiescent();

  expect_counter(BNQ_REG_CNT_SING, "CNT_SING", 1'b1);
  apb_read(BNQ_REG_ERR, -1, value);
  if (!value[BNQ_ERR_SING]) fail("ERR.SING not set after a singularity rebuild");
  check_complement();
  if (clamp) expect_counter(BNQ_REG_CNT_SAT + 4 * BNQ_SP_LOOP, "CNT_SAT LOOP", 1'b1);

  for (int b = 0; b < same_beats && b < corner_data.size(); b++)
    for (int i = 0; i < 4; i++)
      if (out_component(corner_data[b], i, 0) != out_component(corner_data[b], i, 2) ||
          out_component(corner_data[b], i, 1) != out_component(corner_data[b], i, 3)) begin
        fail($sformatf("output beat %0d symbol %0d: X and Y differ before the rebuild", b, i));
        break;
      end
  error = pol_match_error(corner_data.size() - 128, corner_data.size());
  $display("X against Y decisions after the rebuild: %0.3f differ at the best rotation", error);
  if (error < 0.5) fail("X and Y still carry one tributary after the rebuild");
  finish_test(500);
endtask

// PHASE STEPS AT AN EPOCH BOUNDARY
// Each step is placed at the first symbol of a landing beat, or at the last
// symbol before it. Windows never cross the boundary, so a step on the first
// symbol moves the estimate in one slot and raises the slip flag exactly on
// the landing beat when its size modulo pi/2 reaches SLIP.THR. A step on the
// last symbol moves part of it into the old segment, so only its polarization
// and its beats are checked.
typedef struct {
  real degrees;
  int mask;
  bit on_last;  // last symbol of the beat before the landing beat
} phase_step_t;

task automatic test_corner_slip(input int mode);
  /*verilator no_inline_task*/
  settings_t s = default_settings(mode, 7);
  phase_step_t steps[$];
  int landing[$];
  int slips_x[$];
  int slips_y[$];
  int threshold = 16'h1C00;
  int count_x;
  int count_y;
  int last_x = 0;
  int last_y = 0;

  steps = '{
      '{90.0, 1, 0},
      '{-90.0, 1, 1},
      '{90.0, 2, 1},
      '{-90.0, 2, 0},
      '{90.0, 3, 0},
      '{34.0, 1, 0},
      '{44.0, 1, 0},
      '{-34.0, 2, 0},
      '{-44.0, 2, 0},
      '{44.0, 2, 1},
      '{-44.0, 1, 1},
      '{34.0, 3, 1},
      '{134.0, 1, 0},
      '{-124.0, 2, 0},
      '{-134.0, 3, 0}
  };
  aligned_source(30.0);
  s.cpr = 2 | (1 << 4) | (7 << 8) | (0 << 12) | (0 << 16) | (16 << 20) | (31 << 25);
  s.slip = threshold;
  frame_len = 64;
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_frames(2);
      foreach (steps[n]) begin
        longint first_symbol;
        wait_not_busy(800);
        wait_frames(1);
        wait_mid_frame();
        apb_peek(BNQ_REG_CNT_SLIP_X, count_x);
        apb_peek(BNQ_REG_CNT_SLIP_Y, count_y);
        if (n > 0) begin
          slips_x.push_back(count_x - last_x);
          slips_y.push_back(count_y - last_y);
        end
        last_x = count_x;
        last_y = count_y;

        // the landing beat opens the next frame
        landing.push_back((frames_sent + 1) * frame_len);
        first_symbol = 4 * longint'(landing[n]) - (steps[n].on_last ? 1 : 0);
        if (bnq_tb_source_symbols(source) >= first_symbol - 8)
          fail($sformatf("step %0d scheduled too late", n));
        if (bnq_tb_source_step(source, first_symbol, steps[n].mask,
                               steps[n].degrees * 3.14159265358979 / 180.0) != 0)
          fail($sformatf("step %0d not taken by the source", n));
        commit(1'b0, 0);
      end
      wait_not_busy(800);
      wait_frames(2);
      apb_peek(BNQ_REG_CNT_SLIP_X, count_x);
      apb_peek(BNQ_REG_CNT_SLIP_Y, count_y);
      slips_x.push_back(count_x - last_x);
      slips_y.push_back(count_y - last_y);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  expect_counter(BNQ_REG_CNT_SLIP_X, "CNT_SLIP_X", 1'b1);
  expect_counter(BNQ_REG_CNT_SLIP_Y, "CNT_SLIP_Y", 1'b1);

  foreach (steps[n]) begin
    // step modulo pi/2 in [-pi/4, pi/4), in PH16
    real wrapped = steps[n].degrees - 90.0 * $floor((steps[n].degrees + 45.0) / 90.0);
    bit over = (wrapped < 0 ? -wrapped : wrapped) * 65536.0 / 360.0 >= threshold;
    int want_x = over && steps[n].mask[0];
    int want_y = over && steps[n].mask[1];
    int flagged = 0;
    for (int b = landing[n] - frame_len / 2; b < landing[n] + frame_len / 2; b++)
      if (b < corner_user.size() && corner_user[b][2]) begin
        flagged++;
        if (b != landing[n] && !(steps[n].on_last && b == landing[n] - 1))
          fail($sformatf("step %0d (%0.1f deg): SLIP on output beat %0d, landing beat %0d", n,
                         steps[n].degrees, b, landing[n]));
      end
    $display("step %0d: %0.1f deg on mask %0d%s, landing beat %0d: %0d flagged beats, slips X %0d Y %0d",
             n, steps[n].degrees, steps[n].mask, steps[n].on_last ? " before the boundary" : "",
             landing[n], flagged, slips_x[n], slips_y[n]);
    if (!steps[n].on_last || !over) begin
      if (slips_x[n] != want_x || slips_y[n] != want_y)
        fail($sformatf("step %0d (%0.1f deg): slips X %0d Y %0d, expected %0d %0d", n,
                       steps[n].degrees, slips_x[n], slips_y[n], want_x, want_y));
      if ((flagged != 0) != over || (over && !corner_user[landing[n]][2]))
        fail($sformatf("step %0d (%0.1f deg): %0d flagged beats, landing beat %0sflagged", n,
                       steps[n].degrees, flagged, corner_user[landing[n]][2] ? "" : "not "));
    end else if ((slips_x[n] != 0 && !steps[n].mask[0]) || (slips_y[n] != 0 && !steps[n].mask[1]))
      fail($sformatf("step %0d (%0.1f deg): slips X %0d Y %0d on the other polarization", n,
                     steps[n].degrees, slips_x[n], slips_y[n]));
  end
  finish_test(1000);
endtask

// MODE CHANGES WITH A BANK SWAP
typedef struct {
  int mode;
  int layers;
  int shift;  // cycles added to the legal spacing of the landing beat
} mode_change_t;

task automatic test_corner_modes();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_4, 7);
  mode_change_t changes[$];
  int active = 0;
  int compact = make_shape0(3, 1, 8, 4, 4);
  changes = '{
      '{BNQ_RATE_2, 2, 0},
      '{BNQ_RATE_1, 3, 0},
      '{BNQ_RATE_4, 1, 0},
      '{BNQ_RATE_1, 2, 0},
      '{BNQ_RATE_2, 3, 0},
      '{BNQ_RATE_4, 1, 0},
      '{BNQ_RATE_1, 0, 0},
      '{BNQ_RATE_4, 0, -1},
      '{BNQ_RATE_2, 0, 0},
      '{BNQ_RATE_4, 0, -1},
      '{BNQ_RATE_1, 0, 0},
      '{BNQ_RATE_2, 0, -1}
  };
  load_bank(0, largest_budget_shape(2, 384), small_shape1(0), 4, 64, 1'b0, 1'b0);
  load_bank(1, compact, small_shape1(1), 4, 64, 1'b0, 1'b0);
  s.outp = outp_value(2, 1'b1, 0);
  gap_kind = GapModeRate;
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_not_busy(800);
      wait_frames(1);
      foreach (changes[n]) begin
        int bank = 1 - active;
        int budget = mode_budget(changes[n].mode);
        int shape0 = changes[n].layers == 0 ? compact :
            largest_budget_shape(changes[n].layers, budget);
        int overrun_before;
        int overrun_after;
        int want_nocorr = 32 * symbols_per_clock(changes[n].mode);
        $display("rate code %0d to %0d, bank %0d, SHAPE0 0x%h at %0d MACs, spacing %0d", src_mode,
                 changes[n].mode, bank, shape0, 16 * shape_tiles(shape0), changes[n].shift);
        write_shape(bank, shape0, small_shape1(n % 2));
        s.mode = changes[n].mode;
        s.outp = outp_value(2, 1'b1, bank);
        apb_write(BNQ_REG_MODE, s.mode);
        apb_write(BNQ_REG_OUTP, s.outp);
        apb_peek(BNQ_REG_CNT_OVERRUN, overrun_before);
        wait_mid_frame();
        corner_nocorr = 0;
        commit_mode(1'b0, changes[n].mode, changes[n].shift);
        wait_not_busy(1000);
        wait_frames(1);
        apb_peek(BNQ_REG_CNT_OVERRUN, overrun_after);
        $display("  %0d beats without correction, %0d overruns", corner_nocorr,
                 overrun_after - overrun_before);
        if (corner_nocorr != want_nocorr)
          fail($sformatf("%0d output beats carried NOCORR after the change, the K window has %0d",
                         corner_nocorr, want_nocorr));
        if (changes[n].shift == 0 && overrun_after != overrun_before)
          fail("a beat overran at the legal spacing");
        if (changes[n].shift < 0 && changes[n].mode == BNQ_RATE_4 && overrun_after == overrun_before)
          fail("no overrun with the landing beat one clock early");
        active = bank;
      end
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  expect_counter(BNQ_REG_CNT_OVERRUN, "CNT_OVERRUN", 1'b1);
  if (corrected == 0) fail("no output beat carried an MLP correction");
  finish_test(1000);
endtask

// BUDGET BY LAYER COUNT, AND COMMITS REFUSED FOR RANGE
task automatic refuse_range(input int addr, input int bad, input int good, input int want_bits,
                            input string name);
  int value;
  $display("refused: %s", name);
  apb_write(addr, bad);
  commit(1'b0, want_bits);
  apb_peek(BNQ_REG_STATUS, value);
  if (value[BNQ_STATUS_PENDING]) fail($sformatf("%s: a refused commit left a change pending", name));
  apb_write(addr, good);
endtask

task automatic test_corner_budget();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_4, 7);
  int kinds[3] = '{CornerAtBudget, CornerCostOver, CornerWeightOver};
  string names[3] = '{"at budget", "cost over", "weights over"};
  int active = 0;
  int range_bit = 1 << BNQ_ERR_CMT_RANGE;
  int budget_bit = 1 << BNQ_ERR_CMT_BUDGET;
  load_bank(0, make_shape0(3, 1, 8, 4, 4), small_shape1(0), 4, 64, 1'b0, 1'b0);
  load_bank(1, make_shape0(3, 1, 8, 4, 4), small_shape1(1), 4, 64, 1'b0, 1'b0);
  s.outp = outp_value(2, 1'b1, 0);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_not_busy(800);
      wait_frames(1);
      for (int mode = BNQ_RATE_4; mode <= BNQ_RATE_1; mode++)
        for (int layers = 1; layers <= 3; layers++)
          for (int k = 0; k < 3; k++) begin
            int budget = mode_budget(mode);
            int bank = 1 - active;
            int shape0 = k == 0 ? largest_budget_shape(layers, budget) :
                find_layer_shape(kinds[k], layers, budget);
            if (shape0 == 0) begin
              $display("rate code %0d, %0d layers %s: no such shape exists", mode, layers, names[k]);
              continue;
            end
            $display("rate code %0d, %0d layers %s: SHAPE0 0x%h, %0d MACs, %0d weights", mode,
                     layers, names[k], shape0, 16 * shape_tiles(shape0), shape_weights(shape0));
            write_shape(bank, shape0, small_shape1(k));
            apb_write(BNQ_REG_MODE, mode);
            apb_write(BNQ_REG_OUTP, outp_value(2, 1'b1, bank));
            wait_mid_frame();
            if (k != 0) commit(1'b0, budget_bit);
            else if (mode != src_mode) commit_mode(1'b0, mode, 0);
            else commit(1'b0, 0);
            if (k == 0) begin
              wait_not_busy(1000);
              wait_frames(1);
              active = bank;
            end
          end

      // every settings field out of range in turn, with the MLP off so that
      // no budget applies
      s.mode = BNQ_RATE_1;
      s.outp = outp_value(2, 1'b0, active);
      apb_write(BNQ_REG_MODE, s.mode);
      apb_write(BNQ_REG_OUTP, s.outp);
      refuse_range(BNQ_REG_MODE, 3, s.mode, range_bit, "MODE.RATE 3");
      refuse_range(BNQ_REG_MODE, s.mode | (3 << 4), s.mode, range_bit, "MODE.FMT 3");
      refuse_range(BNQ_REG_EQ, (s.eq & ~32'hF) | 8, s.eq, range_bit, "EQ.NTAPS 8");
      refuse_range(BNQ_REG_EQ, (s.eq & ~32'hF) | 1, s.eq, range_bit, "EQ.NTAPS 1");
      refuse_range(BNQ_REG_EQ, s.eq | (4 << 8), s.eq, range_bit, "EQ.ADAPT_BLK 4");
      refuse_range(BNQ_REG_DD, 1 | (2 << 4) | (16'h4000 << 16), s.dd, range_bit,
                   "DD.EN with ADAPT_BLK 0");
      refuse_range(BNQ_REG_CPR, s.cpr | 3, s.cpr, range_bit, "CPR.BPS_P 3");
      refuse_range(BNQ_REG_CPR, (s.cpr & ~32'hF00) | (4 << 8), s.cpr, range_bit,
                   "CPR.DEC_SHIFT 4");
      refuse_range(BNQ_REG_CPR, (s.cpr & ~32'hF00) | (10 << 8), s.cpr, range_bit,
                   "CPR.DEC_SHIFT 10 for QPSK");
      apb_write(BNQ_REG_CPR, (s.cpr & ~32'hF00) | (6 << 8));
      refuse_range(BNQ_REG_MODE, s.mode | (BNQ_FMT_QAM16 << 4), s.mode, range_bit,
                   "16QAM with FD_EN and FD_BLK 0");
      apb_write(BNQ_REG_CPR, s.cpr);
      write_shape(1 - active, make_shape0(3, 1, 3, 4, 4), small_shape1(0));
      refuse_range(BNQ_REG_OUTP, outp_value(2, 1'b1, 1 - active), s.outp, range_bit,
                   "hidden width 3 in the bank to be active");

      // a range error and a budget error together
      write_shape(1 - active, find_layer_shape(CornerCostOver, 2, 1536), small_shape1(0));
      apb_write(BNQ_REG_OUTP, outp_value(2, 1'b1, 1 - active));
      refuse_range(BNQ_REG_CPR, s.cpr | 3, s.cpr, range_bit | budget_bit,
                   "CPR.BPS_P 3 and a network over budget");
      apb_write(BNQ_REG_OUTP, s.outp);

      // a legal commit still lands afterwards
      wait_mid_frame();
      commit(1'b0, 0);
      wait_not_busy(800);
      wait_frames(1);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  finish_test(1000);
endtask

// FULL-SCALE INPUT
task automatic test_corner_saturation(input int mode);
  /*verilator no_inline_task*/
  settings_t s = default_settings(mode, 15);
  int shape0 = make_shape0(3, 2, 8, 8, 4);
  string names[BNQ_SP_N] = '{
      "AGC",
      "MIMO",
      "NCO",
      "CPR",
      "ERR",
      "LOOP",
      "MLP_IN",
      "MLP_HID",
      "MLP_OUT",
      "OUT"
  };
  new_source(SourceFullScale, BNQ_FMT_QPSK, 127);
  s.agc = 0 | (8 << 4) | (4096 << 16);
  s.eq = 15 | (1 << 4) | (0 << 8) | (0 << 16) | (0 << 24);
  s.cpr = 1 | (3 << 4) | (7 << 8) | (1 << 12) | (0 << 16) | (0 << 20) | (0 << 25);
  s.nco_f0 = 24'h012345;
  s.outp = outp_value(0, 1'b1, 1);
  for (int f = 0; f < 4; f++)
    for (int k = 4; k <= 10; k++)
      apb_write(BNQ_REG_TAPS + 4 * (16 * f + k), (k % 2 == 0) ? 32'hF800_07FF : 32'h07FF_F800);
  load_bank(1, shape0, make_shape1(0, 0, 0, 0, 0, 0), 0, 64, 1'b1, 1'b0);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      wait_frames(4);
      load_bank(0, shape0, make_shape1(2, 2, 0, 1, 2, 0), 0, 0, 1'b1, 1'b1);
      apb_write(BNQ_REG_OUTP, outp_value(0, 1'b1, 0));
      wait_mid_frame();
      commit(1'b0, 0);
      wait_not_busy(800);
      wait_frames(2);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  for (int p = 0; p < BNQ_SP_N; p++)
    expect_counter(BNQ_REG_CNT_SAT + 4 * p, {"CNT_SAT ", names[p]}, 1'b1);
  finish_test(200);
endtask

// DATAPATH RESET DURING A WEIGHT LOAD AND DURING A K WINDOW
// The weight load is found through the bound coverage net, which only times
// the reset and is never checked.
task automatic test_corner_dp_reset();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_2, 7);
  int idle_max = apb_idle_max;
  int active = 1;
  longint start;
  load_bank(0, make_shape0(3, 1, 8, 4, 4), small_shape1(0), 8, 64, 1'b0, 1'b0);
  load_bank(1, make_shape0(5, 1, 8, 4, 4), small_shape1(1), 8, 64, 1'b0, 1'b0);
  s.outp = outp_value(2, 1'b1, 1);
  start_engine(s);
  fork
    stream_frames(0);
    begin
      for (int round = 0; round < 2; round++) begin
        // reset while the new bank is read into the array
        active = 1 - active;
        wait_not_busy(800);
        wait_frames(1);
        apb_write(BNQ_REG_OUTP, outp_value(2, 1'b1, active));
        wait_mid_frame();
        commit(1'b0, 0);
        start = cycle;
        wait (u_dut.wmem_load_busy === 1'b1 || cycle - start > 2000);
        if (u_dut.wmem_load_busy !== 1'b1) fail("no weight load after the bank swap");
        apb_idle_max = 0;
        apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
        apb_idle_max = idle_max;
        repeat (4) step();
        release_stream(1 << BNQ_CTRL_ENABLE);

        // reset once the K window of that reload reaches the output
        active = 1 - active;
        wait_not_busy(800);
        wait_frames(1);
        apb_write(BNQ_REG_OUTP, outp_value(2, 1'b1, active));
        wait_mid_frame();
        commit(1'b0, 0);
        wait_landed(400);
        corner_nocorr = 0;
        start = cycle;
        wait (corner_nocorr > 2 || cycle - start > 2000);
        if (corner_nocorr <= 2) fail("no K window at the output after the bank swap");
        dp_reset_pulse(4);
      end
      wait_not_busy(800);
      wait_frames(1);
      stream_stop = 1'b1;
    end
  join
  check_quiescent();
  if (corrected == 0) fail("no output beat carried an MLP correction");
  finish_test(500);
endtask

// FRAME START REPLACING THE FIRST BEAT OF A STREAM
// In mode 1 a beat occupies the cutter for four clocks. Three beats one
// clock apart fill the buffer, and a frame start on the third replaces the
// second.
task automatic replace_burst(input bit first_sof, input bit second_sof);
  send_beat(first_sof, 1'b0);
  send_beat(second_sof, 1'b0);
  send_beat(1'b1, 1'b0);
endtask

int replace_drops;

// Checks, once the engine is idle, that the last part dropped one beat.
task automatic expect_one_drop(input string part);
  int value;
  apb_read(BNQ_REG_CNT_OVERRUN, -1, value);
  if (value != replace_drops + 1)
    fail($sformatf("%s: CNT_OVERRUN went from %0d to %0d, expected one drop", part, replace_drops,
                   value));
  replace_drops = value;
endtask

task automatic test_corner_replace();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_1, 7);
  int value;
  longint start;
  start_engine(s);
  gap_kind = GapModeRate;
  replace_drops = 0;

  // first beats after the start
  replace_burst(1'b1, 1'b0);
  idle(3);
  send_stream(30, -1, 0);
  idle(600);
  expect_one_drop("start");

  // the first beat of a stream replaced right after the tlast beat, with a
  // commit accepted during the stream before and waiting for it
  start = beats_in;
  fork
    send_stream(24, -1, 0);
    begin
      wait (beats_in >= start + 4);
      apb_write(BNQ_REG_OUTP, outp_value(1, 1'b0, 0));
      commit(1'b0, 0);
    end
  join
  send_beat(1'b1, 1'b0);
  send_beat(1'b1, 1'b0);
  idle(3);
  send_stream(30, -1, 0);
  apb_peek(BNQ_REG_STATUS, value);
  if (value[BNQ_STATUS_PENDING]) fail("the commit did not land on the replacing beat");
  idle(600);
  expect_one_drop("after tlast");

  // the replaced first beat carried tlast
  send_stream(20, -1, 3);
  send_beat(1'b1, 1'b1);
  send_beat(1'b1, 1'b0);
  idle(3);
  send_stream(30, -1, 0);
  idle(600);
  expect_one_drop("replaced tlast");

  // first beats after the datapath reset
  apb_write(BNQ_REG_CTRL, (1 << BNQ_CTRL_ENABLE) | (1 << BNQ_CTRL_DP_RESET));
  repeat (4) step();
  apb_write(BNQ_REG_CTRL, 1 << BNQ_CTRL_ENABLE);
  replace_burst(1'b1, 1'b1);
  idle(3);
  send_stream(30, -1, 0);
  idle(600);
  expect_one_drop("datapath reset");

  // first beats after rst_n, which clears the counter
  reset_mid_traffic();
  write_settings(s);
  commit(1'b1, 0);
  enable();
  replace_drops = 0;
  replace_burst(1'b1, 1'b1);
  idle(3);
  send_stream(30, -1, 0);
  check_quiescent();
  expect_one_drop("rst_n");
  finish_test(200);
endtask

task automatic run_corner_test(output bit found);
  found = 1;
  case (test_name)
    "corner_bps_m4": test_corner_bps(BNQ_RATE_4);
    "corner_bps_m2": test_corner_bps(BNQ_RATE_2);
    "corner_bps_m1": test_corner_bps(BNQ_RATE_1);
    "corner_sing_m4": test_corner_sing(BNQ_RATE_4, 1'b0);
    "corner_sing_m1": test_corner_sing(BNQ_RATE_1, 1'b0);
    "corner_sing_clamp_m2": test_corner_sing(BNQ_RATE_2, 1'b1);
    "corner_slip_m4": test_corner_slip(BNQ_RATE_4);
    "corner_slip_m2": test_corner_slip(BNQ_RATE_2);
    "corner_slip_m1": test_corner_slip(BNQ_RATE_1);
    "corner_modes": test_corner_modes();
    "corner_budget": test_corner_budget();
    "corner_sat_m2": test_corner_saturation(BNQ_RATE_2);
    "corner_sat_m1": test_corner_saturation(BNQ_RATE_1);
    "corner_dp_reset": test_corner_dp_reset();
    "corner_replace": test_corner_replace();
    default: found = 0;
  endcase
endtask

// PAUSE IN MID-STREAM

// The source stops without tlast for longer than the 16-bit arrival stamps span, so the beats whose
// windows wait for the resumed input become late while the next beats arrive at one per clock.
localparam int PauseCycles = 40000;
localparam int PauseBeatsBefore = 64;
localparam int PauseBeatsAfter = 200;

task automatic test_pause();
  /*verilator no_inline_task*/
  settings_t s = default_settings(BNQ_RATE_4, 15);
  int total = PauseBeatsBefore + PauseBeatsAfter;
  int value;
  start_engine(s);
  allow_late = 1'b1;
  watchdog_cycles = PauseCycles + 20000;
  stream_busy = 1'b1;

  for (int b = 0; b < total; b++) begin
    if (b == PauseBeatsBefore) idle(PauseCycles);
    send_beat(b % frame_len == 0, b == total - 1);
  end
  idle(0);
  stream_busy = 1'b0;

  check_quiescent();

  // late beats and their count against the model
  apb_read(BNQ_REG_CNT_LATE, -1, value);
  if (apb_expected == 0) fail("CNT_LATE: the model counts no late beat after the pause");
  if (apb_expected != late_seen)
    fail($sformatf("the model counts %0d late beats, %0d left after their release cycle",
                   apb_expected, late_seen));
  apb_read(BNQ_REG_ERR, 1 << BNQ_ERR_LATE, value);
  if (beats_out != total) fail($sformatf("%0d beats in, %0d out", total, beats_out));
  finish_test(total);
endtask

task automatic run_pause_test(output bit found);
  found = 1;
  case (test_name)
    "pause": test_pause();
    default: found = 0;
  endcase
endtask

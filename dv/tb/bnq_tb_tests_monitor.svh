// MONITOR ESTIMATES AND SNAPSHOTS

task automatic run_monitor_test(output bit found);
  found = 1;
  case (test_name)
    default: found = 0;
  endcase
endtask

// COUNTERS AFTER RESETS AND EPOCH CHANGES

task automatic run_counter_test(output bit found);
  found = 1;
  case (test_name)
    default: found = 0;
  endcase
endtask

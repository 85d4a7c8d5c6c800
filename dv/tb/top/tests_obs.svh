// Top-level tests of AGC, time marks, overruns, interrupts and reset

  task automatic run_obs_test(input string name, output bit handled);
    handled = 1'b0;
  endtask

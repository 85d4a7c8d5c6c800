// Top-level tracking tests

  task automatic run_track_test(input string name, output bit handled);
    handled = 1'b0;
  endtask

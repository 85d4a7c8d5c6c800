// Top-level end-to-end acquisition tests

  task automatic run_e2e_test(input string name, output bit handled);
    handled = 1'b0;
  endtask

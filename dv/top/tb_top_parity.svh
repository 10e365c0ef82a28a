// Top-level tests of the parity member (parity)

  task automatic setup_parity(string name);
  endtask

  task automatic run_parity(string name, output bit handled);
    handled = 1'b0;
  endtask

// Top-level tests of the parity member (parity_rsz)

  task automatic setup_parity_rsz(string name);
  endtask

  task automatic run_parity_rsz(string name, output bit handled);
    handled = 1'b0;
  endtask

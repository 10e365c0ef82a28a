// Parameter ranges and per-path skew readout, included in tb_top

  task automatic setup_ranges(string name);
  endtask

  task automatic run_ranges(string name, output bit handled);
    handled = 1'b0;
  endtask

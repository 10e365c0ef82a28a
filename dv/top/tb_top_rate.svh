// Rate recovery measured at the top against the loop model, included in tb_top

  task automatic setup_rate(string name);
  endtask

  task automatic run_rate(string name, output bit handled);
    handled = 1'b0;
  endtask

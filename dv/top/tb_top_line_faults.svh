// Line faults: word slips, included in tb_top

  task automatic setup_line_faults(string name);
  endtask

  task automatic run_line_faults(string name, output bit handled);
    handled = 1'b0;
  endtask

// Short ramps, refused commits and the Cm control law checked frame by frame, included in tb_top

  task automatic setup_ramps(string name);
  endtask

  task automatic run_ramps(string name, output bit handled);
    handled = 1'b0;
  endtask

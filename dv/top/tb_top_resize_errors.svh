// Resize handshake error paths under traffic, included in tb_top

  task automatic setup_resize_errors(string name);
  endtask

  task automatic run_resize_errors(string name, output bit handled);
    handled = 1'b0;
  endtask

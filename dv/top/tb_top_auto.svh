// Top-level tests of the automatic shrink on path failure, included in tb_top

  `include "tb_top_auto_helpers.svh"

  bit auto_test;

  task automatic setup_auto(string name);
    auto_test = 0;
  endtask

  task automatic run_auto(string name, output bit handled);
    handled = auto_test;
  endtask

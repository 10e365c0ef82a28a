// Short ramps, refused commits and the Cm control law checked frame by frame, included in tb_top

  int unsigned ramps_refused;
  int unsigned ramps_done;

  task automatic setup_ramps(string name);
    case (name)
      "top_ramp_one_step", "top_ramp_refused", "top_ramp_refused_r1": if (slots > 40) slots = 40;
      default: ;
    endcase
  endtask

  task automatic commit_ramp(int side, int unsigned target_slots, int unsigned slope);
    reg_write(side, REG_TX_CONT, 32'(target_slots) | (32'(slope) << 16));
    reg_write(side, REG_TX_PATHS, 32'(paths) | (32'(members) << 8));
    reg_write(side, REG_CMD, 32'd1 << CMD_COMMIT);
    $display("cycle %0d: %s commits %0d slots at slope %0d", cycle, side_name(side), target_slots, slope);
    wait_cycles(side, 8);
  endtask

  // A commit that must be refused, leaving the slots in force alone. A
  // refusal for being busy comes at once, the others after the checks.
  task automatic expect_refused(int side, int unsigned target_slots, int unsigned slope, bit busy, string what);
    logic [31:0] status;
    logic [31:0] held_before;
    logic [31:0] held_after;
    int unsigned waited = 0;
    reg_read(side, REG_RSZ_SLOTS, held_before);
    commit_ramp(side, target_slots, slope);
    reg_read(side, REG_RSZ_STATUS, status);
    while (!busy && status[2:0] == 3'd1 && waited < 3 * frame_cycles) begin
      wait_cycles(side, 16);
      waited += 18;
      reg_read(side, REG_RSZ_STATUS, status);
    end
    reg_read(side, REG_RSZ_SLOTS, held_after);
    ramps_refused++;
    $display("cycle %0d: %s: %s: RSZ_STATUS %h", cycle, side_name(side), what, status);
    if (status[2:0] != 3'd3 || status[4] !== busy)
      fail($sformatf("%s: %s: RSZ_STATUS %h, refused with busy %0d expected", side_name(side), what, status, busy));
    if (!busy && held_after !== held_before)
      fail($sformatf("%s: %s: RSZ_SLOTS moved from %h to %h", side_name(side), what, held_before, held_after));
  endtask

  task automatic ramp_to(int side, int unsigned target_slots, int unsigned slope, string what);
    int unsigned frames = (256 * (target_slots > slots ? target_slots - slots : slots - target_slots) + slope - 1) /
        slope;
    commit_ramp(side, target_slots, slope);
    wait_resize(side, (frames + 60) * frame_cycles, target_slots, members, what);
    ramps_done++;
    slots = target_slots;
  endtask

  task automatic expect_resize_counts(int side);
    expect_counter(side, CNT_RSZ_DONE, ramps_done, "RSZ_DONE");
    expect_counter(side, CNT_RSZ_REFUSED, ramps_refused, "RSZ_REFUSED");
    expect_counter(side, CNT_RSZ_NACKED, 0, "RSZ_NACKED");
    expect_counter(side, CNT_RSZ_TIMEOUT, 0, "RSZ_TIMEOUT");
  endtask

  // Ramps of one step and less, down and up, at the fastest slope and at a
  // slope whose last step is short
  task automatic test_ramp_one_step();
    int unsigned start = slots;
    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    ramp_to(SIDE_A, start - 1, 256, "one step down");
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);
    ramp_to(SIDE_A, start, 256, "one step up");
    ramp_to(SIDE_A, start + 1, 96, "one slot in steps of 96 up");
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);
    ramp_to(SIDE_A, start, 96, "one slot in steps of 96 down");
    ramp_to(SIDE_A, start - 2, 200, "two slots in steps of 200 down");
    ramp_to(SIDE_A, start, 200, "two slots in steps of 200 up");
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    expect_resize_counts(SIDE_A);
    final_checks(1'b1);
    expect_no_marks("short ramps");
  endtask

  // Waits until the slots of `side` in force reach `level` (in 1/256 slot)
  // from the side the ramp comes from
  task automatic wait_level(int side, int unsigned level, bit up, int unsigned timeout_cycles);
    logic [31:0] data;
    int unsigned waited = 0;
    forever begin
      reg_read(side, REG_RSZ_SLOTS, data);
      if (up ? data[14:0] >= 15'(level) : data[14:0] <= 15'(level)) break;
      if (waited > timeout_cycles) begin
        fail($sformatf("%s: slots at %h, %0d/256 never reached", side_name(side), data, level));
        break;
      end
      wait_cycles(side, 64);
      waited += 66;
    end
  endtask

  // A commit refused at once, then an accepted ramp during which another
  // commit is refused for being busy. The refused target lies just ahead of
  // the ramp, so that a prediction that took it would stop there.
  task automatic test_ramp_refused();
    int unsigned low = slots - 8;
    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);

    expect_refused(SIDE_A, low, 300, 1'b0, "slope above 256");
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);

    commit_ramp(SIDE_A, low, 64);
    wait_level(SIDE_A, 256 * (slots - 3) + 64, 1'b0, 40 * frame_cycles);
    expect_refused(SIDE_A, slots - 4, 256, 1'b1, "a target inside the ramp down");
    wait_resize(SIDE_A, 60 * frame_cycles, low, members, "ramp down at slope 64");
    ramps_done++;
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);

    commit_ramp(SIDE_A, slots, 64);
    wait_level(SIDE_A, 256 * (low + 3) - 64, 1'b1, 40 * frame_cycles);
    expect_refused(SIDE_A, low + 4, 256, 1'b1, "a target inside the ramp up");
    wait_resize(SIDE_A, 60 * frame_cycles, slots, members, "ramp up at slope 64");
    ramps_done++;
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    expect_resize_counts(SIDE_A);
    final_checks(1'b1);
    expect_no_marks("refused commits");
  endtask

  task automatic run_ramps(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "top_ramp_one_step": test_ramp_one_step();
      "top_ramp_refused", "top_ramp_refused_r1": test_ramp_refused();
      default: handled = 1'b0;
    endcase
  endtask

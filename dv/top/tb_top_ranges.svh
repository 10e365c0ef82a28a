// Parameter ranges and per-path skew readout, included in tb_top

  int unsigned range_guard = 16;

  function automatic bit is_range_test(string name);
    return name.len() > 10 && name.substr(0, 9) == "top_range_";
  endfunction

  function automatic bit is_edge_test(string name);
    return name inside {"top_range_pnr_min_edge", "top_range_pnr_fixed_edge", "top_range_formal_min_edge",
                        "top_range_formal_fixed_edge"};
  endfunction

  // The guard must be in the shadow set before the bring-up commit, because
  // the 32-word buffer has no window at the reset guard of 16
  task automatic write_guard(int side);
    reg_write(side, REG_RX_DESKEW, 32'(range_guard) | (32'd16 << 8) | (32'd16 << 16));
  endtask

  task automatic setup_ranges(string name);
    if (!is_range_test(name)) return;

    // Window edge: the last path is DESKEW_WORDS - 2 guards later than the
    // first, in both directions, at r = 1
    if (is_edge_test(name)) begin
      int unsigned edge_words;
      if (DESKEW_WORDS <= 2 * 16) range_guard = DESKEW_WORDS / 8;
      edge_words = DESKEW_WORDS - 2 * range_guard;
      for (int p = 0; p < NUM_PATHS; p++) begin
        u_line_ab.delay_cycles[p] = 40 + edge_words * p / (NUM_PATHS > 1 ? NUM_PATHS - 1 : 1);
        u_line_ba.delay_cycles[NUM_PATHS-1-p] = 60 + edge_words * p / (NUM_PATHS > 1 ? NUM_PATHS - 1 : 1);
      end
      if (name inside {"top_range_pnr_fixed_edge", "top_range_formal_fixed_edge"}) begin
        deskew_fixed = 1'b1;
        ref_member[SIDE_B] = 0;
        ref_member[SIDE_A] = NUM_PATHS - 1;
        latency_words = DESKEW_WORDS - range_guard;
      end
      delays_changed();
      // the small build also needs the ramp and the packet delineation to finish
      if (up_timeout < 40000) up_timeout = 40000;
      fork
        begin
          wait (rst_n_a === 1'b1);
          write_guard(SIDE_A);
        end
        begin
          wait (rst_n_b === 1'b1);
          write_guard(SIDE_B);
        end
      join_none
    end

    // Skew readout: random delays well inside the window
    if (name.len() > 15 && name.substr(0, 14) == "top_range_skew_") begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        u_line_ab.delay_cycles[p] = 40 + $urandom_range(0, DESKEW_WORDS * 3 / 4);
        u_line_ba.delay_cycles[p] = 40 + $urandom_range(0, DESKEW_WORDS * 3 / 4);
      end
      delays_changed();
    end
  endtask

  // -----------------------------------------------------------------------
  // Checks
  // -----------------------------------------------------------------------

  task automatic expect_slverr(int side, bit write, logic [11:0] addr);
    if (side == SIDE_A) u_apb_a.expect_slverr(write, addr);
    else u_apb_b.expect_slverr(write, addr);
  endtask

  // SKEW of every path of `side` against the delays of the line into it, at
  // r = 1, where a cycle of delay is a word of skew. Paths in `down` are not
  // locked and read 0xFFFF, and the others are measured from the earliest
  // locked path.
  task automatic check_skew(int side, logic [7:0] down, string what);
    int unsigned delays[NUM_PATHS];
    int unsigned earliest = '1;
    logic [31:0] data;
    for (int p = 0; p < NUM_PATHS; p++) begin
      delays[p] = side == SIDE_B ? u_line_ab.delay_cycles[p] : u_line_ba.delay_cycles[p];
      if (!down[p] && delays[p] < earliest) earliest = delays[p];
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      int expected = down[p] ? 'hFFFF : int'(delays[p] - earliest);
      reg_read(side, path_reg(p, PATH_SKEW), data);
      $display("cycle %0d: %s: %s: SKEW of path %0d reads %0d, line skew %0d", cycle, side_name(side), what, p,
               data[15:0], expected);
      if (data[31:16] !== 16'h0) fail($sformatf("%s: SKEW of path %0d has %h in its reserved bits", side_name(side),
                                                p, data[31:16]));
      if (down[p] && data[15:0] !== 16'hFFFF)
        fail($sformatf("%s: %s: SKEW of unlocked path %0d reads %h", side_name(side), what, p, data[15:0]));
      if (!down[p] && (int'(data[15:0]) > expected + 1 || int'(data[15:0]) + 1 < expected))
        fail($sformatf("%s: %s: SKEW of path %0d reads %0d, the lines give %0d", side_name(side), what, p,
                       data[15:0], expected));
    end
  endtask

  // Fields and blocks of paths at or above NUM_PATHS
  task automatic check_unbuilt_paths(int side);
    logic [7:0] high = ~ALL_PATHS;
    logic [31:0] data;
    string name = side_name(side);

    reg_read(side, REG_RX_STATUS, data);
    if ((data[7:0] & high) != 0 || (data[15:8] & high) != 0 || (data[23:16] & high) != 0)
      fail($sformatf("%s: RX_STATUS %h has bits of unbuilt paths", name, data));
    if ((data[7:0] & ALL_PATHS) != paths || (data[15:8] & ALL_PATHS) != paths)
      fail($sformatf("%s: RX_STATUS %h, every built path must be locked and in the window", name, data));
    reg_read(side, REG_RX_JC, data);
    if ((data[23:16] & high) != 0) fail($sformatf("%s: RX_JC %h has members above NUM_PATHS", name, data));
    reg_read(side, REG_RSZ_STATUS, data);
    if ((data[15:8] & high) != 0) fail($sformatf("%s: RSZ_STATUS %h has members above NUM_PATHS", name, data));

    // sticky bits and their enables
    for (int group = 0; group < 2; group++) begin
      logic [11:0] status_addr = group == 0 ? REG_PATH_IRQ_STATUS0 : REG_PATH_IRQ_STATUS1;
      logic [11:0] enable_addr = group == 0 ? REG_PATH_IRQ_ENABLE0 : REG_PATH_IRQ_ENABLE1;
      logic [31:0] built = {4{ALL_PATHS}};
      reg_read(side, status_addr, data);
      if ((data & ~built) != 0) fail($sformatf("%s: PATH_IRQ_STATUS%0d %h has bits of unbuilt paths", name, group,
                                               data));
      reg_write(side, enable_addr, 32'hFFFF_FFFF);
      reg_read(side, enable_addr, data);
      if (data !== built) fail($sformatf("%s: PATH_IRQ_ENABLE%0d reads %h after all ones, %h expected", name, group,
                                         data, built));
      reg_write(side, enable_addr, 32'h0);
    end

    // shadow path fields, put back before any commit
    reg_write(side, REG_TX_PATHS, 32'hFFFF);
    reg_read(side, REG_TX_PATHS, data);
    if (data !== {16'h0, ALL_PATHS, ALL_PATHS})
      fail($sformatf("%s: TX_PATHS reads %h after all ones", name, data));
    reg_write(side, REG_TX_PATHS, 32'(paths) | (32'(members) << 8));
    reg_write(side, REG_RX_PATHS, 32'hFF | (32'(deskew_fixed) << 8) | (32'(ref_member[side]) << 16));
    reg_read(side, REG_RX_PATHS, data);
    if (data[7:0] !== ALL_PATHS) fail($sformatf("%s: RX_PATHS reads %h after all ones", name, data));
    reg_write(side, REG_RX_PATHS, 32'(paths) | (32'(deskew_fixed) << 8) | (32'(ref_member[side]) << 16));

    // path blocks: unbuilt ones are unmapped, reserved words of built ones read zero
    for (int p = 0; p < bl_pkg::MAX_PATHS; p++) begin
      if (p >= NUM_PATHS) begin
        for (int offset = 0; offset < 'h40; offset += 4) expect_slverr(side, 1'b0, path_reg(p, 12'(offset)));
        expect_slverr(side, 1'b1, path_reg(p, PATH_SKEW));
      end else begin
        for (int offset = 'h28; offset < 'h40; offset += 4) begin
          reg_read(side, path_reg(p, 12'(offset)), data);
          if (data !== 32'h0) fail($sformatf("%s: reserved word %h of path %0d reads %h", name, offset, p, data));
        end
      end
    end
  endtask

  // -----------------------------------------------------------------------
  // Tests
  // -----------------------------------------------------------------------

  // Both directions at the window edge: every word valid, no alarm, no loss
  task automatic test_window_edge();
    logic [31:0] data;
    traffic(1'b1);
    jc_watch = 1'b1;
    fork
      wait_slots(SIDE_A, 4 * FRAME_WORDS * slots + up_timeout);
      wait_slots(SIDE_B, 4 * FRAME_WORDS * slots + up_timeout);
    join
    run_packets(packets_per_phase, 200 * packets_per_phase + 100000);
    for (int side = 0; side < SIDES; side++) begin
      reg_read(side, REG_RX_STATUS, data);
      $display("cycle %0d: %s: RX_STATUS %h at the window edge, guard %0d, %s latency", cycle, side_name(side), data,
               range_guard, deskew_fixed ? "fixed" : "minimum");
      if (data[7:0] !== paths || data[15:8] !== paths || data[23:16] !== paths || !data[RX_STATUS_ALIGNED])
        fail($sformatf("%s: RX_STATUS %h at the window edge", side_name(side), data));
      reg_read(side, REG_PATH_IRQ_STATUS0, data);
      if (data[31:24] !== 8'h0) fail($sformatf("%s: PATH_IRQ_STATUS0 %h shows a path out of range", side_name(side),
                                               data));
      check_skew(side, 8'h0, "at the window edge");
    end
    final_checks(1'b1);
    expect_no_marks("window edge");
  endtask

  // The container at MAX_SLOTS, then one slot more is refused at commit and
  // changes nothing. By then the hold-off after the transmit reset is long
  // over, so the size alone is the reason.
  task automatic test_max_slots();
    logic [31:0] data;
    logic [31:0] now;
    int unsigned waited = 0;
    test_traffic_body();
    reg_write(SIDE_A, REG_TX_CONT, 32'(MAX_SLOTS + 1) | (32'd256 << 16));
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);

    // The check takes some 20 cycles, or until two frame starts when it
    // needs the frame period
    do begin
      wait_cycles(SIDE_A, 8);
      waited += 10;
      reg_read(SIDE_A, REG_RSZ_STATUS, data);
    end while (data[4] && waited < 3 * frame_cycles);
    reg_read(SIDE_A, REG_RSZ_SLOTS, now);
    $display("cycle %0d: A: RSZ_STATUS %h, RSZ_SLOTS %h %0d cycles after a commit of %0d slots", cycle, data, now,
             waited, MAX_SLOTS + 1);
    if (data[2:0] != 3'd3 || data[4]) fail($sformatf("A: RSZ_STATUS %h after %0d slots, refused expected", data,
                                                     MAX_SLOTS + 1));
    expect_counter(SIDE_A, CNT_RSZ_REFUSED, 1, "RSZ_REFUSED");
    reg_read(SIDE_A, REG_TX_CONT + ACTIVE_OFFSET, data);
    if (data[6:0] != 7'(MAX_SLOTS + 1)) fail($sformatf("A: active TX_CONT reads %h after the refusal", data));
    wait_tx_frames(4);
    reg_read(SIDE_A, REG_RSZ_SLOTS, data);
    if (data[14:0] !== 15'(slots << 8)) fail($sformatf("A: RSZ_SLOTS %h after the refusal, %0d slots expected", data,
                                                       slots));
    if (u_mon_ab.prev_jc.mask !== members) fail("A: the members on the line changed after the refusal");

    // Committing the size in force again is no request
    reg_write(SIDE_A, REG_TX_CONT, 32'(slots) | (32'd256 << 16));
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    wait_cycles(SIDE_A, 3 * frame_cycles);
    expect_counter(SIDE_A, CNT_RSZ_REFUSED, 1, "RSZ_REFUSED after the size in force");
    reg_read(SIDE_A, REG_RSZ_STATUS, data);
    if (data[2:0] != 3'd3 || data[4]) fail($sformatf("A: RSZ_STATUS %h after the size in force", data));
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
    expect_no_marks("MAX_SLOTS");
  endtask

  // Traffic through the bring-up ramp and at full size, without the final
  // checks
  task automatic test_traffic_body();
    traffic(1'b1);
    jc_watch = 1'b1;
    fork
      wait_slots(SIDE_A, 4 * FRAME_WORDS * slots + up_timeout);
      wait_slots(SIDE_B, 4 * FRAME_WORDS * slots + up_timeout);
    join
    run_packets(packets_per_phase, 200 * packets_per_phase + 100000);
  endtask

  // SKEW of every path on both sides, then with the earliest path of A to B
  // down, and again after it is back
  task automatic test_skew_readout();
    int unsigned lost_path = earliest_path(u_line_ab.delay_cycles);
    logic [7:0] down = 8'd1 << lost_path;
    logic [31:0] data;
    int unsigned waited = 0;
    test_traffic_body();
    for (int side = 0; side < SIDES; side++) begin
      check_skew(side, 8'h0, "all paths up");
      check_unbuilt_paths(side);
    end

    sb_ab.unprotect();
    sb_tx_ab.unprotect();
    u_line_ab.los[lost_path] = 1'b1;
    $display("cycle %0d: path %0d of A to B, the earliest, lost", cycle, lost_path);
    traffic(1'b1);
    do begin
      wait_cycles(SIDE_B, 64);
      waited += 64;
      reg_read(SIDE_B, REG_RX_STATUS, data);
    end while (data[lost_path] && waited < u_line_ab.max_delay() + 4 * frame_cycles);
    if (data[lost_path]) fail($sformatf("B: path %0d still locked %0d cycles after its loss", lost_path, waited));
    // every other path writes word 0 of a frame, and so its SKEW, in the next two frames
    wait_cycles(SIDE_B, 3 * frame_cycles);
    check_skew(SIDE_B, down, "earliest path down");

    u_line_ab.los[lost_path] = 1'b0;
    $display("cycle %0d: path %0d of A to B back", cycle, lost_path);
    recover("after the loss of the earliest path");
    wait_cycles(SIDE_B, 3 * frame_cycles);
    check_skew(SIDE_B, 8'h0, "earliest path back");
    check_unbuilt_paths(SIDE_B);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  task automatic run_ranges(string name, output bit handled);
    handled = 1'b1;
    if (is_edge_test(name)) test_window_edge();
    else if (name.len() > 20 && name.substr(0, 19) == "top_range_max_slots_") test_max_slots();
    else if (name.len() > 15 && name.substr(0, 14) == "top_range_skew_") test_skew_readout();
    else handled = 1'b0;
  endtask

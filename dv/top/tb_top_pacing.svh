// Top-level tests of the deskew's read pacing (pacing)

  // Settings of the pacing tests
  bit          pace_test;
  bit          pace_standby;        // the cut path is a standby
  bit          pace_lossy;          // no parity, and the cut path is a data member
  int unsigned pace_victim;
  int unsigned pace_cut = 2500;
  int unsigned pace_latency = 2300;
  bit          pace_pause;          // the latest member pauses instead
  int unsigned pace_pause_cycles = 1000;
  int unsigned pace_los_cycles = 1023;

  // Words at B's read pointer that were invalid while the cut path caught up,
  // by path
  bit              pace_watch;
  longint unsigned pace_invalid[NUM_PATHS];
  longint unsigned pace_rows;

  // Started by the test rather than as a process of its own, which would
  // move the random seeds of the other tests. The netlist of the gate-level
  // run keeps no deskew rows.
  task automatic pace_count_rows();
`ifndef BL_GATE_LEVEL
    forever begin
      @(posedge clk_b);
      if (pace_watch && u_dut_b.aligned_valid === 1'b1) begin
        pace_rows++;
        for (int p = 0; p < NUM_PATHS; p++) if (u_dut_b.aligned_path_valid[p] !== 1'b1) pace_invalid[p]++;
      end
    end
`endif
  endtask

  function automatic bit is_pace_test(string name);
    return name inside {"top_pace_jump_fixed", "top_pace_jump_fixed_noparity", "top_pace_jump_standby",
                        "top_pace_jump_two", "top_pace_jump_two_noparity", "top_pace_pause_hold"};
  endfunction

  // Fixed latency at B with every path of A to B within 420 cycles of the
  // others and long enough to lose 2,500 of them. The latest path is the one
  // whose delay is cut. Its margin of 1,914 words puts it above the window
  // once it has made up 2,300 words, and the other paths, with at least
  // 1,969 words, lose nothing to R running the guard ahead.
  task automatic setup_pacing(string name);
    int unsigned order[$];
    pace_test = is_pace_test(name);
    if (!pace_test) return;

    // Minimum latency, eight data members: R holds for the latest one
    if (name == "top_pace_pause_hold") begin
      pace_pause = 1'b1;
      pace_victim = latest_path(u_line_ab.delay_cycles);
      ref_member[SIDE_B] = earliest_path(u_line_ab.delay_cycles);
      delays_changed();
      if (up_timeout < 40000) up_timeout = 40000;
      $display("%s: path %0d of A to B to pause for %0d cycles, members %b, %0d slots", name, pace_victim,
               pace_pause_cycles, members, slots);
      return;
    end

    for (int p = 0; p < NUM_PATHS; p++) order.push_back(p);
    order.shuffle();
    for (int p = 0; p < NUM_PATHS; p++) u_line_ab.delay_cycles[p] = 2600 + 60 * order[p];
    pace_victim = latest_path(u_line_ab.delay_cycles);
    deskew_fixed = 1'b1;
    ref_member[SIDE_B] = earliest_path(u_line_ab.delay_cycles);
    ref_member[SIDE_A] = earliest_path(u_line_ba.delay_cycles);
    latency_words = pace_latency;
    case (name)
      "top_pace_jump_fixed", "top_pace_jump_two": begin
        do parity_path = $urandom_range(0, NUM_PATHS - 1);
        while (parity_path == int'(pace_victim));
        members = ALL_PATHS & ~(8'd1 << parity_path);
      end
      "top_pace_jump_standby": begin
        pace_standby = 1'b1;
        members = ALL_PATHS & ~(8'd1 << pace_victim);
      end
      default: pace_lossy = 1'b1;
    endcase
    delays_changed();
    if (up_timeout < 40000) up_timeout = 40000;
    $display("%s: path %0d of A to B to lose 2,500 cycles of delay, parity path %0d, members %b, %0d slots", name,
             pace_victim, parity_path, members, slots);
  endtask

  // RX_STATUS and OUT_OF_RANGE of B: the cut path locked and out of range,
  // every other path locked, inside the window and never alarmed
  task automatic pace_check_range(string what);
    logic [31:0] status;
    longint unsigned value;
    reg_read(SIDE_B, REG_RX_STATUS, status);
    $display("cycle %0d: %s: B RX_STATUS %h", cycle, what, status);
    for (int p = 0; p < NUM_PATHS; p++) begin
      read_counter(SIDE_B, path_reg(p, PATH_OUT_OF_RANGE), value);
      if (p == int'(pace_victim)) begin
        if (!status[p] || status[8+p] || value == 0)
          fail($sformatf("B: %s: path %0d not shown out of range (RX_STATUS %h, OUT_OF_RANGE %0d)", what, p, status,
                         value));
      end else begin
        if (!status[p] || !status[8+p] || !status[16+p] || value != 0)
          fail($sformatf("B: %s: path %0d left the window (RX_STATUS %h, OUT_OF_RANGE %0d)", what, p, status, value));
      end
    end
  endtask

  // The cut path delivers faster until it has made up its 2,500 cycles, one
  // word in 1 - r a cycle. It must go out of range alone, the latency of the
  // others must hold and, with parity or on a standby, nothing may be lost or
  // marked. Its old delay then comes back, it relocks and is valid again.
  task automatic test_pace_jump();
    int first;
    int latency;
    int unsigned catch_up = pace_cut * u_line_ab.rate_den / (u_line_ab.rate_den - u_line_ab.rate_num);
    longint unsigned marked_before;
    bl_tlm_par_counts seen;
    par_warm_up();
    measure_latency(4, first);
    $display("latency at B before the cut: %0d words", first);
    clear_counters();
    marked_before = u_egress_b.marked;
    if (pace_lossy) sb_ab.unprotect();
    traffic(1'b1);
    jc_watch = 1'b1;
    u_line_ab.delay_cycles[pace_victim] -= pace_cut;
    $display("cycle %0d: line delay of path %0d of A to B cut to %0d cycles, %0d cycles to catch up", cycle,
             pace_victim, u_line_ab.delay_cycles[pace_victim], catch_up);
    fork
      pace_count_rows();
    join_none
    pace_watch = 1'b1;
    wait_cycles(SIDE_A, catch_up + 4 * frame_cycles);
    pace_watch = 1'b0;

    // Caught up and out of range, and no other path lost a word at R
    pace_check_range("after the cut");
`ifndef BL_GATE_LEVEL
    $display("cycle %0d: %0d rows at B while the path caught up, invalid words by path %p", cycle, pace_rows,
             pace_invalid);
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (p == int'(pace_victim) ? pace_invalid[p] == 0 : pace_invalid[p] != 0)
        fail($sformatf("B: path %0d had %0d invalid words at R while path %0d caught up", p, pace_invalid[p],
                       pace_victim));
    end
`endif
    measure_latency(4, latency);
    $display("latency at B after the cut: %0d words", latency);
    if (latency < 0 || latency > first + 1 || first > latency + 1)
      fail($sformatf("B: latency %0d words after the cut, %0d before", latency, first));
    expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");
    read_par_counters(seen);
    $display("cycle %0d: B reads %s", cycle, seen.sprint());
    for (int p = 0; p < NUM_PATHS; p++) begin
      bit rebuilds = parity_path >= 0 && p == int'(pace_victim);
      if (rebuilds ? seen.rebuilt[p] == 0 : seen.rebuilt[p] != 0)
        fail($sformatf("B: REBUILT of path %0d reads %0d after the cut", p, seen.rebuilt[p]));
    end
    if (seen.unrec != 0 || seen.mismatch != 0) fail($sformatf("B: after the cut %s", seen.sprint()));
    if (!pace_lossy) par_expect_no_marks("cut line");

    // The old delay back: a pause of 2,500 cycles, a relock, valid again
    u_line_ab.delay_cycles[pace_victim] += pace_cut;
    $display("cycle %0d: line delay of path %0d of A to B back at %0d cycles", cycle, pace_victim,
             u_line_ab.delay_cycles[pace_victim]);
    wait_cycles(SIDE_A, pace_cut);
    wait_path_back(pace_victim, "old delay back");
    if (!pace_lossy) par_expect_no_marks("old delay back");
    recover("after the old delay came back");
    jc_watch = 1'b0;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    $display("%s", sb_ab.summary());
    if (pace_lossy && u_egress_b.marked == marked_before) fail("B: the cut path left no packet marked");
    if (!pace_lossy) par_expect_no_marks("after the cut");
    measure_latency(4, latency);
    if (latency < 0 || latency > first + 1 || first > latency + 1)
      fail($sformatf("B: latency %0d words at the end, %0d before the cut", latency, first));
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // The latest member of A to B pauses in mid-frame without losing a word,
  // shorter than the loss-of-signal watchdog. R holds for it as a late member
  // for the whole pause, which stretches that frame's period at the rate
  // recovery, and then at its provisional run until the member's next word 0
  // confirms it. No word is lost at R, so no packet may be lost or marked.
  task automatic test_pace_pause_hold();
    int latency_before;
    int latency_after;
    int unsigned waited = 0;
    longint unsigned marked_before;
    int unsigned lost_before;
    longint unsigned value;
    traffic(1'b1);
    wait_ramp_done();
    reg_write(SIDE_B, REG_RX_LOS, 32'(pace_los_cycles));
    reg_write(SIDE_B, REG_CMD, 32'd1 << CMD_COMMIT);
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    measure_latency(4, latency_before);
    $display("latency at B before the pause: %0d words", latency_before);
    clear_counters();
    marked_before = u_egress_b.marked;
    lost_before = sb_ab.lost;
    traffic(1'b1);
    jc_watch = 1'b1;

    u_line_ab.gap_words = 0;
    u_line_ab.gap_cycles = pace_pause_cycles;
    u_line_ab.gap_word = $urandom_range(100, 300);
    u_line_ab.gap_seq = 16'(u_mon_ab.tx_seq[pace_victim] + 2);
    u_line_ab.gap_path = pace_victim;
    $display("cycle %0d: path %0d of A to B to pause for %0d cycles at word %0d of frame %0d", cycle, pace_victim,
             pace_pause_cycles, u_line_ab.gap_word, u_line_ab.gap_seq);
    while (u_line_ab.gap_path >= 0) begin
      @(posedge clk_a);
      if (++waited > 8 * frame_cycles) begin
        fail("the line never made the pause");
        u_line_ab.gap_path = -1;
        break;
      end
    end
    wait_cycles(SIDE_A, u_line_ab.max_delay() + pace_pause_cycles + 4 * frame_cycles);

    // R held for the pause and the rest of its frame at most, and nothing
    // unlocked or realigned
    measure_latency(4, latency_after);
    $display("latency at B after the pause: %0d words", latency_after);
    if (latency_after < latency_before + int'(pace_pause_cycles) - 64)
      fail($sformatf("B: latency %0d words after a pause of %0d cycles, %0d before, so R did not hold",
                     latency_after, pace_pause_cycles, latency_before));
    if (latency_after > latency_before + int'(pace_pause_cycles) + FRAME_WORDS - int'(u_line_ab.gap_word) + 8)
      fail($sformatf("B: latency %0d words after a pause of %0d cycles at word %0d, %0d before", latency_after,
                     pace_pause_cycles, u_line_ab.gap_word, latency_before));
    for (int p = 0; p < NUM_PATHS; p++) expect_counter(SIDE_B, path_reg(p, PATH_LOS), 0, $sformatf("path %0d LOS", p));
    expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");
    read_counter(SIDE_B, CNT_DEMAP_OVF, value);
    $display("cycle %0d: B DEMAP_OVF %0d", cycle, value);
    if (value != 0) fail($sformatf("B: the demap FIFO overflowed %0d times after the pause", value));

    recover("after the pause");
    jc_watch = 1'b0;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    $display("%s", sb_ab.summary());
    if (u_egress_b.marked != marked_before || sb_ab.lost != lost_before)
      fail($sformatf("B: %0d packets left marked and %0d lost after a pause that lost no word",
                     u_egress_b.marked - marked_before, sb_ab.lost - lost_before));
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  task automatic run_pacing(string name, output bit handled);
    handled = pace_test;
    if (!pace_test) return;
    if (pace_pause) test_pace_pause_hold();
    else test_pace_jump();
  endtask

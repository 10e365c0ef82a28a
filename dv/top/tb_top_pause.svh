// Top-level tests of pauses on data members and of the relock after an outage (pause)

  // Settings of the pause tests
  bit              pause_test;
  int unsigned     pause_los_cycles = 1023;
  int unsigned     pause_guard = 16;
  int unsigned     pause_latency = 3600;
  int unsigned     pause_lengths[3] = '{1000, 500, 200};
  // Members of A to B that pause, latest first, and the next one in turn
  int unsigned     pause_order[$];
  int unsigned     pause_next;
  // Cycles that each path of A to B has paused so far
  longint unsigned pause_total[NUM_PATHS];
  int              pause_latency_start;

  function automatic bit is_pause_test(string name);
    return name inside {"top_pause_2p_min", "top_pause_2p_fixed", "top_pause_4p_min", "top_pause_4p_fixed",
                        "top_pause_8p_min", "top_pause_8p_fixed"};
  endfunction

  // The reference is the earliest path of each direction in both modes, so
  // that the latency is measured against a path that the pauses leave alone.
  //
  // At r = 1 a pause delays its path for good, so the members pause in turn.
  // With three or more paths the two earliest never pause. A path that all
  // the other writing paths fall behind would count as leading and stop
  // pacing, which is not what these tests are about. Two paths cannot lead,
  // so both pause there.
  task automatic setup_pause(string name);
    int unsigned anchors;
    pause_test = is_pause_test(name);
    if (!pause_test) return;
    deskew_fixed = name_has(name, "fixed");
    ref_member[SIDE_B] = earliest_path(u_line_ab.delay_cycles);
    ref_member[SIDE_A] = earliest_path(u_line_ba.delay_cycles);
    if (deskew_fixed) latency_words = pause_latency;

    // latest first, by insertion
    for (int p = 0; p < NUM_PATHS; p++) begin
      int at = 0;
      while (at < pause_order.size() && u_line_ab.delay_cycles[pause_order[at]] >= u_line_ab.delay_cycles[p]) at++;
      pause_order.insert(at, p);
    end
    anchors = NUM_PATHS > 2 ? 2 : 0;
    repeat (anchors) void'(pause_order.pop_back());
    foreach (pause_total[p]) pause_total[p] = 0;

    delays_changed();
    if (up_timeout < 40000) up_timeout = 40000;
    $display("%s: %s latency, reference path %0d, paths %p pause in turn, line delays %p", name,
             deskew_fixed ? "fixed" : "minimum", ref_member[SIDE_B], pause_order, u_line_ab.delay_cycles);
  endtask

  function automatic longint unsigned pause_least();
    longint unsigned least = pause_total[0];
    for (int p = 1; p < NUM_PATHS; p++) if (pause_total[p] < least) least = pause_total[p];
    return least;
  endfunction

  function automatic longint unsigned pause_most();
    longint unsigned most = 0;
    for (int p = 0; p < NUM_PATHS; p++) if (pause_total[p] > most) most = pause_total[p];
    return most;
  endfunction

  // Fixed latency at r = 1: R trails the most advanced estimate by L, which
  // is that of the paths that paused least, so a path that paused more has
  // lost the difference from its margin
  function automatic int pause_fixed_margin(int unsigned path);
    int unsigned reference = ref_member[SIDE_B];
    int skew = int'(u_line_ab.delay_cycles[path]) - int'(u_line_ab.delay_cycles[reference]);
    return int'(pause_latency) - skew - int'(pause_total[path] - pause_least());
  endfunction

  // The member next in turn goes quiet for `cycles` before a word between
  // 100 and 300 of a frame and loses nothing. Waits until the line has
  // started the pause.
  task automatic pause_member(int unsigned cycles, int unsigned frames_ahead);
    int unsigned path = pause_order[pause_next % pause_order.size()];
    int unsigned waited = 0;
    pause_next++;
    u_line_ab.gap_words = 0;
    u_line_ab.gap_cycles = cycles;
    u_line_ab.gap_word = $urandom_range(100, 300);
    u_line_ab.gap_seq = 16'(u_mon_ab.tx_seq[path] + frames_ahead);
    pause_total[path] += cycles;

    // R never holds in fixed latency, so a pause loses nothing only when the
    // member's margin after it is at least the distance to its next word 0
    // plus the guard (specification, "Short gaps"). The test plan must keep
    // to that.
    if (deskew_fixed) begin
      int margin = pause_fixed_margin(path);
      int needed = int'(FRAME_WORDS - u_line_ab.gap_word) + int'(pause_guard);
      if (margin < needed)
        fail($sformatf("test plan: path %0d would keep a margin of %0d words after its pause, %0d needed", path,
                       margin, needed));
    end

    u_line_ab.gap_path = path;
    $display("cycle %0d: path %0d of A to B to pause for %0d cycles at word %0d of frame %0d, %0d cycles in all", cycle,
             path, cycles, u_line_ab.gap_word, u_line_ab.gap_seq, pause_total[path]);
    while (u_line_ab.gap_path >= 0) begin
      @(posedge clk_a);
      if (++waited > (frames_ahead + 8) * frame_cycles) begin
        fail($sformatf("the line never made the pause on path %0d", path));
        u_line_ab.gap_path = -1;
        break;
      end
    end
  endtask

  // Fixed latency holds against the reference, less what the reference
  // paused beyond the paths that paused least
  task automatic pause_check_latency(int latency, string what);
    int expected = pause_latency_start;
    if (!deskew_fixed) return;
    expected -= int'(pause_total[ref_member[SIDE_B]] - pause_least());
    if (latency < expected - 1 || latency > expected + 1)
      fail($sformatf("B: latency %0d words %s, %0d expected", latency, what, expected));
  endtask

  // Every packet out, then B's counters: nothing marked, lost, overflowed,
  // underflowed, unlocked or realigned
  task automatic pause_check_clean(longint unsigned marked_before, string what);
    longint unsigned overflows;
    longint unsigned underflows;
    logic [31:0] status;
    reg_read(SIDE_B, REG_RX_STATUS, status);
    if (status[7:0] != paths || !status[RX_STATUS_ALIGNED])
      fail($sformatf("B: %s: RX_STATUS %h, every path locked and aligned expected", what, status));
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    read_counter(SIDE_B, CNT_DEMAP_OVF, overflows);
    read_counter(SIDE_B, CNT_DEMAP_UNF, underflows);
    $display("cycle %0d: B %s: DEMAP_OVF %0d DEMAP_UNF %0d, %0d packets marked", cycle, what, overflows, underflows,
             u_egress_b.marked - marked_before);
    $display("%s", sb_ab.summary());
    if (u_egress_b.marked != marked_before)
      fail($sformatf("B: %s: %0d packets left marked", what, u_egress_b.marked - marked_before));

    // The counters were cleared under traffic, so PKT_IN and PKT_OUT can
    // be one off the clients' counts and are left to the final checks
    expect_counter(SIDE_B, CNT_PKT_ERR, 0, "PKT_ERR");
    expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");
    for (int i = 0; i < CLEAN_COUNTERS; i++) expect_counter(SIDE_B, CLEAN_COUNTER_ADDR[i], 0, CLEAN_COUNTER_NAME[i]);
    for (int p = 0; p < NUM_PATHS; p++)
      for (int i = 0; i < CLEAN_PATH_COUNTERS; i++)
        expect_counter(SIDE_B, path_reg(p, CLEAN_PATH_COUNTER_OFFSET[i]), 0,
                       $sformatf("path %0d %s", p, CLEAN_PATH_COUNTER_NAME[i]));
  endtask

  // Pauses of 1,000, 500 and 200 cycles one at a time, the first on the
  // latest member, then a run of them back to back, a frame apart
  task automatic pause_phase();
    int latency;
    int unsigned repeats = 2 * pause_order.size();
    longint unsigned marked_before;
    traffic(1'b1);
    wait_ramp_done();
    reg_write(SIDE_B, REG_RX_LOS, 32'(pause_los_cycles));
    reg_write(SIDE_B, REG_CMD, 32'd1 << CMD_COMMIT);
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    measure_latency(4, pause_latency_start);
    $display("latency at B before the pauses: %0d words", pause_latency_start);
    clear_counters();
    marked_before = u_egress_b.marked;
    traffic(1'b1);
    jc_watch = 1'b1;

    // one at a time
    foreach (pause_lengths[i]) begin
      pause_member(pause_lengths[i], 2);
      wait_cycles(SIDE_A, u_line_ab.max_delay() + pause_most() + 4 * frame_cycles);
      measure_latency(4, latency);
      $display("latency at B after the pause of %0d cycles: %0d words", pause_lengths[i], latency);
      pause_check_latency(latency, $sformatf("after the pause of %0d cycles", pause_lengths[i]));
      // the latest member pauses first, and R must hold for it
      if (!deskew_fixed && i == 0 && latency < pause_latency_start + int'(pause_lengths[0]) - 64)
        fail($sformatf("B: latency %0d words after the latest member paused for %0d cycles, %0d before", latency,
                       pause_lengths[0], pause_latency_start));
    end

    // back to back
    for (int i = 0; i < int'(repeats); i++) pause_member(pause_lengths[2-i%3], 1);
    wait_cycles(SIDE_A, u_line_ab.max_delay() + pause_most() + 4 * frame_cycles);
    measure_latency(4, latency);
    $display("latency at B after %0d pauses back to back: %0d words, %0d before the pauses", repeats, latency,
             pause_latency_start);
    pause_check_latency(latency, "after the pauses back to back");
    jc_watch = 1'b0;
    pause_check_clean(marked_before, "after the pauses");
  endtask

  // Every path of A to B dark for longer than the watchdog. The packets
  // that the outage cut may be lost or marked. Every packet sent once B has
  // realigned must come out good.
  task automatic outage_phase();
    longint unsigned locked_at = 0;
    longint unsigned aligned_at = 0;
    longint unsigned overflows;
    longint unsigned underflows;
    longint unsigned realigns;
    longint unsigned marked_before;
    int unsigned waited = 0;
    int unsigned outage = u_line_ab.max_delay() + pause_most() + pause_los_cycles + 2 * frame_cycles;
    int latency;
    bit fell = 0;
    logic [31:0] status;
    clear_counters();
    sb_ab.unprotect();
    sb_tx_ab.unprotect();
    traffic(1'b1);
    for (int p = 0; p < NUM_PATHS; p++) u_line_ab.los[p] = 1'b1;
    $display("cycle %0d: every path of A to B dark for %0d cycles", cycle, outage);
    wait_cycles(SIDE_A, outage);
    reg_read(SIDE_B, REG_RX_STATUS, status);
    if (status[RX_STATUS_ALIGNED] || status[7:0] != 0) fail($sformatf("B: RX_STATUS %h at the end of the outage", status));
    for (int p = 0; p < NUM_PATHS; p++) u_line_ab.los[p] = 1'b0;

    // Status reads back to back, three cycles each
    while (aligned_at == 0) begin
      reg_read(SIDE_B, REG_RX_STATUS, status);
      waited += 3;
      if (!status[RX_STATUS_ALIGNED]) fell = 1;
      if (locked_at == 0 && status[7:0] == paths) locked_at = cycle;
      if (fell && status[RX_STATUS_ALIGNED]) aligned_at = cycle;
      if (waited > up_timeout) begin
        fail($sformatf("B: not aligned %0d cycles after the outage, RX_STATUS %h", waited, status));
        break;
      end
    end
    sb_ab.protect_new();
    sb_tx_ab.protect_new();
    marked_before = sb_ab.marked_protected;
    $display("cycle %0d: B aligned %0d cycles after the last lock, packets protected again", cycle,
             locked_at != 0 && locked_at <= aligned_at ? int'(aligned_at - locked_at) : -1);
    // In fixed latency R can only be placed once the reference holds L words
    // of the new run, which at a small skew takes longer than four frames
    if (!deskew_fixed && (locked_at == 0 || aligned_at < locked_at || aligned_at - locked_at > 4 * frame_cycles))
      fail($sformatf("B: aligned at cycle %0d, last path locked at cycle %0d, more than four frames apart", aligned_at,
                     locked_at));

    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    measure_latency(4, latency);
    $display("latency at B after the relock: %0d words, %0d before the pauses", latency, pause_latency_start);
    if (deskew_fixed && (latency < pause_latency_start - 1 || latency > pause_latency_start + 1))
      fail($sformatf("B: latency %0d words after the relock, %0d before the pauses", latency, pause_latency_start));
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();

    read_counter(SIDE_B, CNT_DEMAP_OVF, overflows);
    read_counter(SIDE_B, CNT_DEMAP_UNF, underflows);
    read_counter(SIDE_B, CNT_REALIGN, realigns);
    $display("cycle %0d: B after the relock: DEMAP_OVF %0d DEMAP_UNF %0d REALIGN %0d, %0d packets sent after it marked",
             cycle, overflows, underflows, realigns, sb_ab.marked_protected - marked_before);
    $display("%s", sb_ab.summary());
    if (overflows != 0) fail($sformatf("B: DEMAP_OVF reads %0d after the relock", overflows));
    if (sb_ab.marked_protected != marked_before)
      fail($sformatf("B: %0d packets sent after the relock left marked", sb_ab.marked_protected - marked_before));
    if (realigns == 0) fail("B: REALIGN reads 0 after an outage of every path");
    for (int p = 0; p < NUM_PATHS; p++) expect_counter(SIDE_B, path_reg(p, PATH_LOS), 1, $sformatf("path %0d LOS", p));
  endtask

  task automatic run_pause(string name, output bit handled);
    handled = pause_test;
    if (!pause_test) return;
    pause_phase();
    outage_phase();
    recover("after the relock");
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

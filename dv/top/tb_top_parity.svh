// Top-level tests of the parity member (parity)

  // Settings of the parity tests
  bit          par_test;
  bit          par_no_parity;       // the same test without a parity path
  int unsigned par_gap_words_max = 40;
  int unsigned par_jitter = 8;
  int unsigned par_guard = 16;
  int unsigned par_los_cycles = 256;
  int          par_latency_start = -1;

  function automatic bit is_par_test(string name);
    return name inside {"top_par_loss_8p_min", "top_par_loss_8p_fixed", "top_par_loss_4p_min", "top_par_loss_4p_fixed",
                        "top_par_loss_2p_min", "top_par_loss_2p_fixed", "top_par_dark_fixed",
                        "top_par_dark_fixed_noparity", "top_par_tx_stuck", "top_par_gap", "top_par_gap_noparity",
                        "top_par_pause", "top_par_jitter_long", "top_par_two_lost", "top_par_bit_errors",
                        "top_par_range_pnr", "top_par_range_formal"};
  endfunction

  function automatic bit name_has(string name, string part);
    for (int i = 0; i + part.len() <= name.len(); i++) if (name.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  // A dark pacing path holds R until its loss of signal, while the other
  // paths keep writing, so the 32-word buffer also needs a short watchdog
  task automatic par_write_guard(int side);
    reg_write(side, REG_RX_DESKEW, 32'(par_guard) | (32'd16 << 8) | (32'd16 << 16));
    reg_write(side, REG_RX_LOS, 32'(par_los_cycles));
  endtask

  task automatic setup_parity(string name);
    par_test = is_par_test(name);
    if (!par_test) return;
    par_no_parity = name_has(name, "noparity");
    void'($value$plusargs("slots_per_path=%d", slots_per_path));
    void'($value$plusargs("gap_words_max=%d", par_gap_words_max));
    void'($value$plusargs("jitter=%d", par_jitter));

    // Parity on a random path, the others data members
    if (!par_no_parity) begin
      parity_path = $urandom_range(0, NUM_PATHS - 1);
      members = ALL_PATHS & ~(8'd1 << parity_path);
    end

    // Fixed latency: the earliest path is the reference and the latest path
    // sits a little inside the window
    if (name_has(name, "fixed")) begin
      deskew_fixed = 1'b1;
      ref_member[SIDE_B] = earliest_path(u_line_ab.delay_cycles);
      ref_member[SIDE_A] = earliest_path(u_line_ba.delay_cycles);
      latency_words = skew_cycles + 256 < DESKEW_WORDS - 32 ? skew_cycles + 256 : DESKEW_WORDS - 32;
    end

    // The 32-word buffer of the formal build needs a guard of 4 before the
    // bring-up commit
    if (DESKEW_WORDS <= 2 * 16) begin
      par_guard = DESKEW_WORDS / 8;
      par_los_cycles = 12;
      fork
        begin
          wait (rst_n_a === 1'b1);
          par_write_guard(SIDE_A);
        end
        begin
          wait (rst_n_b === 1'b1);
          par_write_guard(SIDE_B);
        end
      join_none
    end

    if (name == "top_par_jitter_long") begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        u_line_ab.jitter_cycles[p] = par_jitter;
        u_line_ba.jitter_cycles[p] = par_jitter;
      end
    end
    delays_changed();
    if (up_timeout < 40000) up_timeout = 40000;
    $display("%s: parity path %0d, members %b, %0d slots, %s latency, skew %0d cycles", name, parity_path, members,
             slots, deskew_fixed ? "fixed" : "minimum", skew_cycles);
  endtask

  // -----------------------------------------------------------------------
  // Helpers
  // -----------------------------------------------------------------------

  // Rebuild counters of B
  task automatic read_par_counters(output bl_tlm_par_counts seen);
    longint unsigned value;
    seen = new();
    for (int p = 0; p < NUM_PATHS; p++) begin
      read_counter(SIDE_B, path_reg(p, PATH_REBUILT), value);
      seen.rebuilt[p] = value;
    end
    read_counter(SIDE_B, CNT_PAR_MISMATCH, seen.mismatch);
    read_counter(SIDE_B, CNT_PAR_UNREC, seen.unrec);
  endtask

  // Counters of path p at B, for the log
  task automatic show_path(int unsigned path, string what);
    longint unsigned value[5];
    logic [11:0] offset[5] = '{PATH_SKEW, PATH_ALIGN_ERR, PATH_ID_MISMATCH, PATH_OUT_OF_RANGE, PATH_LOS};
    foreach (offset[i]) read_counter(SIDE_B, path_reg(path, offset[i]), value[i]);
    $display("cycle %0d: %s: B path %0d (line delay %0d): SKEW %0d ALIGN_ERR %0d ID_MISMATCH %0d OUT_OF_RANGE %0d LOS %0d",
             cycle, what, path, u_line_ab.delay_cycles[path], value[0], value[1], value[2], value[3], value[4]);
  endtask

  // Polls B until path p is locked and valid at R again, with B aligned.
  // A path that does not come back ends the test, because every later
  // check would only repeat it.
  task automatic wait_path_back(int unsigned path, string what);
    logic [31:0] status;
    int unsigned waited = 0;
    longint unsigned unlocked_at = 0;
    longint unsigned locked_at = 0;
    forever begin
      reg_read(SIDE_B, REG_RX_STATUS, status);
      if (status[path] && status[16+path] && status[RX_STATUS_ALIGNED] && status[RX_STATUS_DECAP_LOCKED]) break;
      if (!status[path] && unlocked_at == 0) unlocked_at = cycle;
      if (status[path] && unlocked_at != 0 && locked_at == 0) begin
        locked_at = cycle;
        $display("cycle %0d: B: %s: path %0d locked again, RX_STATUS %h", cycle, what, path, status);
      end
      if (waited > up_timeout) begin
        longint unsigned out_of_range;
        int latency;
        fail($sformatf("B: %s: path %0d not back after %0d cycles, RX_STATUS %h", what, path, waited, status));
        for (int p = 0; p < NUM_PATHS; p++) show_path(p, what);
        // a locked path outside the window must at least be alarmed
        read_counter(SIDE_B, path_reg(path, PATH_OUT_OF_RANGE), out_of_range);
        if (status[path] && !status[8+path] && out_of_range == 0)
          fail($sformatf("B: %s: path %0d locked and outside the window, OUT_OF_RANGE reads 0", what, path));
        measure_latency(4, latency);
        $display("cycle %0d: latency at B %0d words, %0d at the start of the test", cycle, latency, par_latency_start);
        finish();
      end
      wait_cycles(SIDE_B, 64);
      waited += 66;
    end
  endtask

  // Path p of A to B goes dark from a random word of a frame for `words`
  // words, then comes back and relocks
  task automatic par_dark(int unsigned path, int unsigned words, string what);
    int unsigned waited = 0;
    u_line_ab.loss_seq = 16'(u_mon_ab.tx_seq[path] + 2);
    u_line_ab.loss_word = $urandom_range(0, FRAME_WORDS - 1);
    void'($value$plusargs("loss_word=%d", u_line_ab.loss_word));
    u_line_ab.loss_words = words;
    u_line_ab.loss_started = 0;
    u_line_ab.loss_path = path;
    $display("cycle %0d: %s: path %0d of A to B dark from word %0d of frame %0d for %0d words", cycle, what, path,
             u_line_ab.loss_word, u_line_ab.loss_seq, words);
    while (u_line_ab.loss_path >= 0) begin
      @(posedge clk_a);
      if (++waited > 8 * frame_cycles + words * 2) begin
        fail($sformatf("%s: the line never lost path %0d", what, path));
        u_line_ab.loss_path = -1;
        break;
      end
    end
    wait_cycles(SIDE_A, u_line_ab.max_delay() + 64);
    $display("cycle %0d: %s: path %0d of A to B back, %0d payload words lost", cycle, what, path,
             u_line_ab.loss_payload_lost);
    wait_path_back(path, what);
    wait_cycles(SIDE_B, 2 * frame_cycles);
  endtask

  // Counters of B after one dark path with parity: rebuilt rows on that path
  // only, at least every lost payload word and at most the outage and the
  // relock, and no realignment or error anywhere else
  task automatic par_check_one_dark(int unsigned path, int unsigned words, string what);
    bl_tlm_par_counts seen;
    logic [31:0] sticky;
    longint unsigned value;
    longint unsigned bound = longint'(words) + 6 * FRAME_WORDS;
    // A path that rides the outage out in lock has lost words, so it only
    // hunts after four failed word 0 checks, the first up to a frame after
    // the outage. The next word 0 can be a frame further and the lock comes
    // two frames after it, seven frames in all.
    if (words <= par_los_cycles) bound = longint'(words) + 7 * FRAME_WORDS;
    read_par_counters(seen);
    $display("cycle %0d: %s: B reads %s", cycle, what, seen.sprint());
    for (int p = 0; p < NUM_PATHS; p++) begin
      longint unsigned least = (p == int'(path) && p != parity_path) ? u_line_ab.loss_payload_lost : 0;
      longint unsigned most = (p == int'(path) && p != parity_path) ? bound : 0;
      if (seen.rebuilt[p] < least || seen.rebuilt[p] > most)
        fail($sformatf("B: %s: REBUILT of path %0d reads %0d, %0d to %0d expected", what, p, seen.rebuilt[p], least,
                       most));
    end
    if (seen.unrec != 0) fail($sformatf("B: %s: PAR_UNREC reads %0d", what, seen.unrec));
    if (seen.mismatch != 0) fail($sformatf("B: %s: PAR_MISMATCH reads %0d", what, seen.mismatch));
    reg_read(SIDE_B, REG_PATH_IRQ_STATUS2, sticky);
    if (sticky[7:0] !== (seen.rebuilt[path] != 0 ? 8'(1 << path) : 8'h00))
      fail($sformatf("B: %s: PATH_IRQ_STATUS2 %h after rows rebuilt on path %0d", what, sticky, path));
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS2, 32'hFF);
    expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");
    expect_counter(SIDE_B, CNT_PKT_ERR, 0, "PKT_ERR");
    expect_counter(SIDE_B, CNT_JC_LOST, 0, "JC_LOST");
    expect_counter(SIDE_B, CNT_HEC_ERR, 0, "HEC_ERR");
    read_counter(SIDE_B, path_reg(path, PATH_LOS), value);
    if (words > par_los_cycles && value != 1) fail($sformatf("B: %s: LOS of path %0d reads %0d, 1 expected", what, path, value));
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (p == int'(path)) continue;
      for (int i = 0; i < CLEAN_PATH_COUNTERS; i++)
        expect_counter(SIDE_B, path_reg(p, CLEAN_PATH_COUNTER_OFFSET[i]), 0,
                       $sformatf("path %0d %s", p, CLEAN_PATH_COUNTER_NAME[i]));
    end
  endtask

  task automatic par_expect_no_marks(string what);
    if (u_egress_b.marked != marked_at_clear[SIDE_B])
      fail($sformatf("B: %s: %0d packets left marked", what, u_egress_b.marked - marked_at_clear[SIDE_B]));
  endtask

  task automatic par_warm_up();
    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS2, 32'hFF);
  endtask

  // -----------------------------------------------------------------------
  // Tests
  // -----------------------------------------------------------------------

  // Every path of A to B dark in turn, data members, the parity path, the
  // reference and the pacing path among them, each from a random word of a
  // frame for three to five frames. Nothing may be lost or marked, and in
  // fixed-latency mode the latency stays put.
  task automatic test_par_loss_each();
    int unsigned order[$];
    int first = -1;
    par_warm_up();
    if (deskew_fixed) begin
      measure_latency(4, first);
      $display("latency at B before the outages: %0d words", first);
    end
    for (int p = 0; p < NUM_PATHS; p++) order.push_back(p);
    order.shuffle();
    foreach (order[i]) begin
      int unsigned path = order[i];
      int unsigned words = $urandom_range(3 * FRAME_WORDS, 5 * FRAME_WORDS);
      string what = $sformatf("outage %0d of path %0d%s%s%s", i, path, int'(path) == parity_path ? " (parity)" : "",
                              int'(path) == int'(ref_member[SIDE_B]) ? " (reference)" : "",
                              path == 0 && !deskew_fixed ? " (pacing)" : "");
      if (words < 300) words = 300;
      clear_counters();
      traffic(1'b1);
      jc_watch = 1'b1;
      par_dark(path, words, what);
      par_check_one_dark(path, words, what);
      par_expect_no_marks(what);
      if (deskew_fixed) begin
        int latency;
        measure_latency(4, latency);
        $display("%s: latency at B %0d words", what, latency);
        if (latency < 0 || latency > first + 1 || first > latency + 1)
          fail($sformatf("B: latency %0d words after %s, %0d before", latency, what, first));
      end
    end
    jc_watch = 1'b0;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    par_expect_no_marks("after the outages");
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // The latest data member dark in mid-frame and back within two frames, at
  // fixed latency. With parity nothing shows; without it the packets that
  // held its words leave marked and none with wrong bytes unmarked.
  task automatic test_par_dark();
    int unsigned victim = 0;
    int unsigned words = $urandom_range(FRAME_WORDS / 2 + 1, FRAME_WORDS + FRAME_WORDS / 2);
    int first;
    int latency;
    longint unsigned marked_before;
    for (int p = 0; p < NUM_PATHS; p++)
      if (p != parity_path && (victim == parity_path || u_line_ab.delay_cycles[p] > u_line_ab.delay_cycles[victim]))
        victim = p;
    par_warm_up();
    measure_latency(4, first);
    $display("latency at B before the outage: %0d words", first);
    clear_counters();
    marked_before = u_egress_b.marked;
    if (par_no_parity) sb_ab.unprotect();
    traffic(1'b1);
    jc_watch = 1'b1;
    par_dark(victim, words, "dark member");
    if (!par_no_parity) begin
      par_check_one_dark(victim, words, "dark member");
      par_expect_no_marks("dark member");
    end else begin
      recover("after the dark member");
      quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
      u_egress_b.drain();
      $display("%s", sb_ab.summary());
      if (u_egress_b.marked == marked_before) fail("B: the dark member left no packet marked");
      if (u_line_ab.loss_payload_lost == 0) fail("the line lost no payload word");
    end
    measure_latency(4, latency);
    $display("latency at B after the outage: %0d words", latency);
    if (latency < 0 || latency > first + 1 || first > latency + 1)
      fail($sformatf("B: latency %0d words after the outage, %0d before", latency, first));
    jc_watch = 1'b0;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // The line of one data member of A stops pulling. A drops the path as
  // stuck and B rebuilds its lanes, which is checked before the path is
  // enabled again and relocks.
  task automatic test_par_tx_stuck();
    int unsigned victim;
    int unsigned waited = 0;
    longint unsigned value;
    bl_tlm_par_counts seen;
    do victim = $urandom_range(0, NUM_PATHS - 1);
    while (int'(victim) == parity_path);
    par_warm_up();
    clear_counters();
    traffic(1'b1);
    jc_watch = 1'b1;
    // frames of A lack the stuck member from here on, so A's own container
    // cannot be rebuilt from the line
    sb_tx_ab.unprotect();
    u_mon_ab.allow_cut = 1'b1;
    u_line_ab.allow_stop = 1'b1;
    u_line_ab.hold_ready[victim] = 1'b1;
    $display("cycle %0d: the line of path %0d of A stops pulling", cycle, victim);
    do begin
      wait_cycles(SIDE_A, 256);
      waited += 256;
      read_counter(SIDE_A, path_reg(victim, PATH_TX_STUCK), value);
    end while (value == 0 && waited < 20 * frame_cycles);
    if (value != 1) fail($sformatf("A: TX_STUCK of path %0d reads %0d after %0d cycles", victim, value, waited));
    $display("cycle %0d: A dropped path %0d as stuck", cycle, victim);
    wait_cycles(SIDE_A, u_line_ab.max_delay() + 6 * frame_cycles);

    // while it is out
    read_par_counters(seen);
    $display("cycle %0d: B reads %s", cycle, seen.sprint());
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (p != int'(victim) && seen.rebuilt[p] != 0)
        fail($sformatf("B: REBUILT of path %0d reads %0d with path %0d stuck", p, seen.rebuilt[p], victim));
      if (p != int'(victim)) expect_counter(SIDE_A, path_reg(p, PATH_TX_STUCK), 0, $sformatf("path %0d TX_STUCK", p));
      expect_counter(SIDE_A, path_reg(p, PATH_TX_UNDERRUN), 0, $sformatf("path %0d TX_UNDERRUN", p));
    end
    if (seen.rebuilt[victim] < 6 * (FRAME_WORDS - 2))
      fail($sformatf("B: REBUILT of the stuck path %0d reads %0d", victim, seen.rebuilt[victim]));
    if (seen.unrec != 0 || seen.mismatch != 0) fail($sformatf("B: with path %0d stuck, %s", victim, seen.sprint()));
    expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");
    expect_counter(SIDE_B, CNT_PKT_ERR, 0, "PKT_ERR");
    par_expect_no_marks("stuck line");

    // back: the line pulls again and the enable is cleared and set
    u_line_ab.hold_ready[victim] = 1'b0;
    reg_write(SIDE_A, REG_TX_PATHS, 32'(paths & ~(8'd1 << victim)) | (32'(members) << 8) |
              (32'd1 << TX_PATHS_PAR_EN) | (32'(parity_path) << TX_PATHS_PAR_IDX));
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    wait_cycles(SIDE_A, 8);
    begin
      logic [31:0] active;
      logic [31:0] status;
      reg_read(SIDE_A, REG_TX_PATHS + ACTIVE_OFFSET, active);
      reg_read(SIDE_A, REG_RSZ_STATUS, status);
      $display("cycle %0d: A: active TX_PATHS %h, RSZ_STATUS %h with path %0d disabled", cycle, active, status, victim);
      if (active[7:0] !== (paths & ~(8'd1 << victim)) || status[2:0] == 3'd3)
        fail($sformatf("A: the commit that disables path %0d gave TX_PATHS %h, RSZ_STATUS %h", victim, active, status));
    end
    wait_cycles(SIDE_A, 2 * frame_cycles);
    reg_write(SIDE_A, REG_TX_PATHS, 32'(paths) | (32'(members) << 8) | (32'd1 << TX_PATHS_PAR_EN) |
              (32'(parity_path) << TX_PATHS_PAR_IDX));
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    $display("cycle %0d: path %0d of A enabled again, %0d words moved on it so far", cycle, victim,
             u_line_ab.words_moved[victim]);
    fork
      begin
        wait_cycles(SIDE_A, 10 * frame_cycles);
        $display("cycle %0d: %0d words moved on path %0d of A", cycle, u_line_ab.words_moved[victim], victim);
      end
    join_none
    wait_path_back(victim, "stuck line");
    wait_cycles(SIDE_B, 2 * frame_cycles);
    u_line_ab.allow_stop = 1'b0;
    u_mon_ab.allow_cut = 1'b0;
    par_expect_no_marks("stuck line");
    recover("after the stuck line");
    jc_watch = 1'b0;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    par_expect_no_marks("after the stuck line");
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // Short gaps in mid-frame on data members of A to B, k words lost each
  // with valid low for at least 8 cycles, or a pause that loses nothing
  task automatic test_par_gap(bit pause);
    localparam int unsigned GAPS = 4;
    longint unsigned dropped_before;
    longint unsigned marked_before;
    int unsigned gap_paths[$];
    bl_tlm_par_counts seen;
    longint unsigned least = 0;
    logic [NUM_PATHS-1:0] hit_paths = '0;
    int unsigned gaps_on[NUM_PATHS];
    int latency_before;
    int latency_after;
    foreach (gaps_on[p]) gaps_on[p] = 0;
    par_warm_up();
    measure_latency(4, latency_before);
    par_latency_start = latency_before;
    clear_counters();
    marked_before = u_egress_b.marked;
    if (par_no_parity) sb_ab.unprotect();
    traffic(1'b1);
    jc_watch = 1'b1;
    for (int i = 0; i < GAPS; i++) begin
      int unsigned path;
      int unsigned waited = 0;
      // The first gap is on the latest path, whose margin to R is the guard,
      // whatever the simulator's random choices; the others are on random
      // data members
      if (i == 0) path = latest_path(u_line_ab.delay_cycles);
      else begin
        do path = $urandom_range(0, NUM_PATHS - 1);
        while (int'(path) == parity_path);
      end
      dropped_before = u_line_ab.gap_dropped;
      u_line_ab.gap_words = pause ? 0 : $urandom_range(8, par_gap_words_max);
      u_line_ab.gap_cycles = pause ? $urandom_range(8, 200) : $urandom_range(8, u_line_ab.gap_words);
      u_line_ab.gap_word = $urandom_range(2, FRAME_WORDS - u_line_ab.gap_words - 2);
      u_line_ab.gap_seq = 16'(u_mon_ab.tx_seq[path] + 2);
      u_line_ab.gap_path = path;
      $display("cycle %0d: path %0d of A to B: %0d words dropped and %0d cycles quiet at word %0d of frame %0d", cycle,
               path, u_line_ab.gap_words, u_line_ab.gap_cycles, u_line_ab.gap_word, u_line_ab.gap_seq);
      while (u_line_ab.gap_path >= 0) begin
        @(posedge clk_a);
        if (++waited > 8 * frame_cycles) begin
          fail("the line never made the gap");
          u_line_ab.gap_path = -1;
          break;
        end
      end
      wait_cycles(SIDE_A, u_line_ab.max_delay() + 4 * frame_cycles);
      show_path(path, "after the gap");
      if (int'(path) != parity_path) least += u_line_ab.gap_dropped - dropped_before;
      hit_paths[path] = 1'b1;
      gaps_on[path]++;
      gap_paths.push_back(path);
    end
    foreach (gap_paths[i]) wait_path_back(gap_paths[i], "after the gaps");
    wait_cycles(SIDE_B, 2 * frame_cycles);
    measure_latency(4, latency_after);
    $display("latency at B %0d words before the gaps, %0d after", latency_before, latency_after);
    read_par_counters(seen);
    $display("cycle %0d: B reads %s, %0d words dropped", cycle, seen.sprint(), least);

    if (!par_no_parity) begin
      longint unsigned rebuilt = 0;
      for (int p = 0; p < NUM_PATHS; p++) begin
        rebuilt += seen.rebuilt[p];
        if (!hit_paths[p] && seen.rebuilt[p] != 0)
          fail($sformatf("B: REBUILT of path %0d reads %0d, it had no gap", p, seen.rebuilt[p]));
        // A gap that loses words costs at most the rest of its frame, the
        // four bad word 0 checks that send the path to hunt, and the three
        // candidates of the relock, so eight frames a gap
        if (seen.rebuilt[p] > longint'(gaps_on[p]) * 8 * FRAME_WORDS)
          fail($sformatf("B: REBUILT of path %0d reads %0d after %0d gaps on it", p, seen.rebuilt[p], gaps_on[p]));
      end
      if (rebuilt < least) fail($sformatf("B: %0d words rebuilt, %0d were lost", rebuilt, least));
      if (seen.unrec != 0 || seen.mismatch != 0) fail($sformatf("B: after the gaps %s", seen.sprint()));
      par_expect_no_marks("gaps");
    end else begin
      if (seen.rebuilt_total() != 0 || seen.unrec != 0 || seen.mismatch != 0)
        fail($sformatf("B: rebuild counters without parity: %s", seen.sprint()));
    end
    for (int p = 0; p < NUM_PATHS; p++) expect_counter(SIDE_B, path_reg(p, PATH_LOS), 0, $sformatf("path %0d LOS", p));
    expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");
    if (pause) begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        expect_counter(SIDE_B, path_reg(p, PATH_ALIGN_ERR), 0, $sformatf("path %0d ALIGN_ERR", p));
        expect_counter(SIDE_B, path_reg(p, PATH_ID_MISMATCH), 0, $sformatf("path %0d ID_MISMATCH", p));
      end
    end

    recover("after the gaps");
    jc_watch = 1'b0;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    $display("%s", sb_ab.summary());
    if (par_no_parity && u_egress_b.marked == marked_before) fail("B: the gaps left no packet marked");
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // Minimum latency with cadence jitter on every path and parity, over a
  // long run: the late-member hold absorbs the jitter, so no word is rebuilt
  // and no path leaves the window
  task automatic test_par_jitter_long();
    longint unsigned start_cycle;
    logic [31:0] sticky;
    traffic(1'b1);
    wait_ramp_done();
    clear_counters();
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS0, 32'hFFFF_FFFF);
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS2, 32'hFF);
    start_cycle = cycle;
    run_for(run_cycles);
    $display("cycle %0d: jitter run of %0d cycles ends", cycle, cycle - start_cycle);
    reg_read(SIDE_B, REG_PATH_IRQ_STATUS0, sticky);
    if (sticky[31:24] !== 8'h00) fail($sformatf("B: out-of-range alarm under jitter, PATH_IRQ_STATUS0 %h", sticky));
    reg_read(SIDE_B, REG_PATH_IRQ_STATUS2, sticky);
    if (sticky[7:0] !== 8'h00) fail($sformatf("B: words rebuilt under jitter, PATH_IRQ_STATUS2 %h", sticky));
    final_checks(1'b1);
  endtask

  // Packets that a delineation as the specification gives it finds in the
  // beats that B's decapsulator takes, and how many of them are marked.
  // Started by the test after its random draws, so that they stay as they were.
  // The netlist of the gate-level run keeps no demapper ports.
  bl_tlm_decap     par_delin;
  longint unsigned par_delin_out;
  longint unsigned par_delin_marked;

  task automatic par_follow_delin();
`ifndef BL_GATE_LEVEL
    par_delin = new();
    par_delin.restart(1'b0, 0);
    forever begin
      @(posedge clk_b);
      if (u_dut_b.beat_valid === 1'b1) begin
        for (int e = 0; e < BEAT_W / ENTITY_W; e++)
          par_delin.push_entity(u_dut_b.beat_data[ENTITY_W*e+:ENTITY_W], u_dut_b.beat_err[e]);
        par_delin.process();
        while (par_delin.out.size() > 0) begin
          bl_tlm_pkt pkt = par_delin.out.pop_front();
          par_delin_out++;
          if (pkt.err) par_delin_marked++;
        end
      end
    end
`endif
  endtask

  // Two data members of A to B dark at once: the rows where both are
  // missing cannot be rebuilt and their packets leave marked, and both paths
  // come back without a realignment. A header on an erased entity sends the
  // delineation to hunt, and the units up to the next lock are lost, so
  // how many packets are lost against those marked depends on where the
  // headers fall. B must lose and mark exactly the packets that the
  // specification's delineation does on the same beats.
  task automatic test_par_two_lost();
    int unsigned first_path;
    int unsigned second_path;
    bl_tlm_par_counts seen;
    longint unsigned marked_before;
    longint unsigned out_before;
    longint unsigned marked_at_loss;
    int unsigned waited = 0;
    int unsigned start_word = $urandom_range(2, FRAME_WORDS - 1);
    logic [31:0] sticky;
    do first_path = $urandom_range(0, NUM_PATHS - 1);
    while (int'(first_path) == parity_path);
    do second_path = $urandom_range(0, NUM_PATHS - 1);
    while (int'(second_path) == parity_path || second_path == first_path);
    out_before = u_egress_b.packets;
    marked_before = u_egress_b.marked;
    fork
      par_follow_delin();
    join_none
    par_warm_up();
    clear_counters();
    reg_write(SIDE_B, REG_IRQ_STATUS, 32'hFFFF_FFFF);
    marked_at_loss = u_egress_b.marked;
    sb_ab.unprotect();
    traffic(1'b1);
    jc_watch = 1'b1;
    // a random word of a frame of the first path
    while (u_mon_ab.tx_word[first_path] != start_word || waited < frame_cycles) begin
      @(posedge clk_a);
      waited++;
    end
    u_line_ab.los[first_path] = 1'b1;
    u_line_ab.los[second_path] = 1'b1;
    $display("cycle %0d: paths %0d and %0d of A to B dark", cycle, first_path, second_path);
    wait_cycles(SIDE_A, 3 * frame_cycles);
    u_line_ab.los[first_path] = 1'b0;
    u_line_ab.los[second_path] = 1'b0;
    $display("cycle %0d: paths %0d and %0d of A to B back", cycle, first_path, second_path);
    wait_cycles(SIDE_A, u_line_ab.max_delay());
    wait_path_back(first_path, "two paths dark");
    wait_path_back(second_path, "two paths dark");
    wait_cycles(SIDE_B, 2 * frame_cycles);
    read_par_counters(seen);
    $display("cycle %0d: B reads %s", cycle, seen.sprint());
    if (seen.unrec == 0) fail("B: two data members dark and PAR_UNREC reads 0");
    if (seen.mismatch != 0) fail($sformatf("B: PAR_MISMATCH reads %0d", seen.mismatch));
    for (int p = 0; p < NUM_PATHS; p++)
      if (p != int'(first_path) && p != int'(second_path) && seen.rebuilt[p] != 0)
        fail($sformatf("B: REBUILT of path %0d reads %0d", p, seen.rebuilt[p]));
    expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");
    reg_read(SIDE_B, REG_IRQ_STATUS, sticky);
    if (!sticky[IRQ_PAR_UNREC] || sticky[IRQ_PAR_MISMATCH] || sticky[IRQ_REALIGN])
      fail($sformatf("B: IRQ_STATUS %h, PAR_UNREC alone of the parity and realign bits expected", sticky));
    recover("after two paths dark");
    jc_watch = 1'b0;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    $display("%s", sb_ab.summary());
    if (u_egress_b.marked == marked_at_loss) fail("B: two paths dark and no packet left marked");
`ifndef BL_GATE_LEVEL
    $display("B: %0d packets out, %0d marked; the delineation of the specification gives %0d and %0d",
             u_egress_b.packets - out_before, u_egress_b.marked - marked_before, par_delin_out, par_delin_marked);
    if (u_egress_b.packets - out_before != par_delin_out || u_egress_b.marked - marked_before != par_delin_marked)
      fail($sformatf("B: %0d packets out and %0d marked, the specification's delineation gives %0d and %0d",
                     u_egress_b.packets - out_before, u_egress_b.marked - marked_before, par_delin_out,
                     par_delin_marked));
`endif
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // Overhead and payload bit errors on A to B with parity in force. The link
  // monitor runs the rebuild on the logged flips and predicts every counter.
  task automatic test_par_bit_errors();
    bl_tlm_par_counts seen;
    longint unsigned value;
    longint unsigned align_err = 0;
    longint unsigned jc_lost;
    par_warm_up();
    traffic(1'b0);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    hits_ab.clear();
    u_mon_ab.predicted.clear();
    sb_ab.unprotect();
    $display("cycle %0d: bit errors on A to B", cycle);
    u_line_ab.oh_hit_percent = 30;
    u_line_ab.pay_hit_percent = 60;
    run_packets(packets_per_phase, 200 * packets_per_phase + 100000);
    u_line_ab.oh_hit_percent = 0;
    u_line_ab.pay_hit_percent = 0;
    $display("cycle %0d: bit errors stop", cycle);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();

    read_par_counters(seen);
    $display("B reads     %s", seen.sprint());
    $display("model gives %s", u_mon_ab.predicted.sprint());
    if (seen.mismatch != u_mon_ab.predicted.mismatch)
      fail($sformatf("B: PAR_MISMATCH reads %0d, the model gives %0d", seen.mismatch, u_mon_ab.predicted.mismatch));
    if (seen.unrec != u_mon_ab.predicted.unrec)
      fail($sformatf("B: PAR_UNREC reads %0d, the model gives %0d", seen.unrec, u_mon_ab.predicted.unrec));
    for (int p = 0; p < NUM_PATHS; p++)
      if (seen.rebuilt[p] != u_mon_ab.predicted.rebuilt[p])
        fail($sformatf("B: REBUILT of path %0d reads %0d, the model gives %0d", p, seen.rebuilt[p],
                       u_mon_ab.predicted.rebuilt[p]));
    if (u_mon_ab.predicted.mismatch == 0 || u_mon_ab.predicted.rebuilt_total() == 0)
      fail("the bit errors gave no mismatch row or no rebuilt word");
    for (int p = 0; p < NUM_PATHS; p++) begin
      read_counter(SIDE_B, path_reg(p, PATH_ALIGN_ERR), value);
      align_err += value;
    end
    if (align_err != hits_ab.total(HIT_ID))
      fail($sformatf("B: ALIGN_ERR sums to %0d, %0d identifier hits were sent", align_err, hits_ab.total(HIT_ID)));
    read_counter(SIDE_B, CNT_JC_LOST, jc_lost);
    $display("%s", sb_ab.summary());
    if (u_mon_ab.predicted.unrec == 0 && jc_lost == 0 && sb_ab.marked != 0)
      fail($sformatf("B: %0d packets marked, though every erased word could be rebuilt", sb_ab.marked));

    recover("after the bit errors");
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // One dark data member in the small builds
  task automatic test_par_range();
    int unsigned victim;
    int unsigned words = FRAME_WORDS > 300 ? 2 * FRAME_WORDS : 400;
    do victim = $urandom_range(0, NUM_PATHS - 1);
    while (int'(victim) == parity_path);
    par_warm_up();
    clear_counters();
    traffic(1'b1);
    jc_watch = 1'b1;
    par_dark(victim, words, "dark member");
    par_check_one_dark(victim, words, "dark member");
    par_expect_no_marks("dark member");
    jc_watch = 1'b0;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  task automatic run_parity(string name, output bit handled);
    handled = par_test;
    if (!par_test) return;
    case (name)
      "top_par_dark_fixed", "top_par_dark_fixed_noparity": test_par_dark();
      "top_par_tx_stuck": test_par_tx_stuck();
      "top_par_gap", "top_par_gap_noparity": test_par_gap(1'b0);
      "top_par_pause": test_par_gap(1'b1);
      "top_par_jitter_long": test_par_jitter_long();
      "top_par_two_lost": test_par_two_lost();
      "top_par_bit_errors": test_par_bit_errors();
      "top_par_range_pnr", "top_par_range_formal": test_par_range();
      default: test_par_loss_each();
    endcase
  endtask

// First aligned frame after receive resets, and fixed latency across relocks (relock)

  bit          relock_test;
  bit          relock_formal;
  int unsigned relock_guard = 16;
  int unsigned relock_los_cycles = 256;
  int unsigned relock_resets = 10;
  int unsigned relock_rounds = 4;

  // The spec gives no figure for the pipeline from the reference's pins to
  // R, so the first alignment is only bounded by it, and every later one
  // must match the first to one word.
  localparam int unsigned RELOCK_PIPELINE_WORDS = 16;

  // Line delays at r = 1, the reference's 182 in both sets
  int unsigned relock_set_one[8] = '{121, 210, 182, 114, 216, 233, 101, 140};
  int unsigned relock_set_two[8] = '{232, 263, 182, 153, 241, 246, 150, 242};
  int unsigned relock_example[8] = '{140, 145, 116, 40, 107, 203, 4, 70};

  function automatic bit is_relock_test(string name);
    return name inside {"top_first_frame_cadence", "top_first_frame_cadence_11_12", "top_first_frame_cadence_1_1",
                        "top_first_frame_cadence_formal", "top_fixed_relock_sets", "top_fixed_relock_early",
                        "top_fixed_relock_late"};
  endfunction

  task automatic relock_write_deskew(int side);
    reg_write(side, REG_RX_DESKEW, 32'(relock_guard) | (32'd16 << 8) | (32'd16 << 16));
    reg_write(side, REG_RX_LOS, 32'(relock_los_cycles));
  endtask

  function automatic int unsigned relock_max_delay();
    return relock_formal ? 19 : 203;
  endfunction

  // New delays on A to B. The words in flight keep their old delay, so
  // below r = 1 a path whose delay fell delivers back to back until it has
  // caught up, which can last well into the next alignment.
  task automatic relock_new_delays(bit example);
    for (int p = 0; p < NUM_PATHS; p++)
      u_line_ab.delay_cycles[p] = example ? relock_example[p] : $urandom_range(3, relock_max_delay());
    delays_changed();
    if (up_timeout < 40000) up_timeout = 40000;
  endtask

  // -----------------------------------------------------------------------
  // Settings before the bring-up
  // -----------------------------------------------------------------------

  logic [7:0] relock_first_invalid[$];
  bit         relock_first_watched;

  task automatic setup_relock(string name);
    relock_test = is_relock_test(name);
    if (!relock_test) return;
    relock_formal = name_has(name, "formal");
    void'($value$plusargs("resets=%d", relock_resets));
    if (relock_formal) begin
      // a 32-word buffer takes a guard below 16
      relock_guard = 4;
      slots = 8;
    end

    if (name_has(name, "first_frame")) begin
      // Packets flow from the start, so the first alignment carries them
      relock_new_delays(1'b0);
      sb_ab.unprotect();
      sb_ba.unprotect();
      sb_tx_ab.unprotect();
      sb_tx_ba.unprotect();
      traffic(1'b1);
    end else begin
      for (int p = 0; p < NUM_PATHS; p++) u_line_ab.delay_cycles[p] = relock_set_one[p];
      deskew_fixed = 1'b1;
      ref_member[SIDE_B] = 2;
      latency_words = 716;
    end
    dsk_valid_members = members;

    // B to A gets the same lines and reference, so that A stays inside its
    // window too
    for (int p = 0; p < NUM_PATHS; p++) u_line_ba.delay_cycles[p] = u_line_ab.delay_cycles[p];
    ref_member[SIDE_A] = ref_member[SIDE_B];

    fork
      begin
        wait (rst_n_a === 1'b1);
        relock_write_deskew(SIDE_A);
      end
      begin
        wait (rst_n_b === 1'b1);
        relock_write_deskew(SIDE_B);
      end
    join_none
    if (name_has(name, "first_frame")) begin
      fork
        begin
          dsk_watch_frames(2, 40 * FRAME_WORDS + 4 * DESKEW_WORDS + 8000, relock_first_invalid);
          relock_first_watched = 1'b1;
        end
      join_none
    end

    delays_changed();
    if (up_timeout < 40000) up_timeout = 40000;
    $display("%s: %s latency, reference path %0d, guard %0d, los_cycles %0d, r = %0d/%0d, line delays %p", name,
             deskew_fixed ? "fixed" : "minimum", ref_member[SIDE_B], relock_guard, relock_los_cycles,
             u_line_ab.rate_num, u_line_ab.rate_den, u_line_ab.delay_cycles);
  endtask

  // -----------------------------------------------------------------------
  // First aligned frame
  // -----------------------------------------------------------------------

  // Receive resets of B, each into new line delays with the far end
  // sending packets all along. Every member must be valid at R from the
  // first aligned frame, and no packet may leave marked.
  task automatic test_first_frame_cadence();
    logic [7:0] status_invalid;
    longint unsigned pkt_err_before;
    longint unsigned pkt_err_after;
    longint unsigned realign_before;
    longint unsigned realign_aligned;
    longint unsigned realign_after;
    longint unsigned marked_before;
    longint unsigned marked[$];
    string bad_alignments[$];
    bit done;

    // alignment of the bring-up, watched since the reset
    wait (relock_first_watched);
    dsk_check_alignment(relock_first_invalid, 8'h00, "first alignment");
    if (relock_first_invalid.size() == 0 || relock_first_invalid[0] != 0)
      bad_alignments.push_back($sformatf("bring-up (delays %p)", u_line_ab.delay_cycles));
    wait_cycles(SIDE_B, 4 * frame_cycles);
    marked.push_back(u_egress_b.marked);
    if (u_egress_b.marked != 0) fail($sformatf("B: first alignment: %0d packets marked", u_egress_b.marked));
    recover("first alignment");
    run_for(4 * frame_cycles + 2000);

    for (int i = 0; i < int'(relock_resets); i++) begin
      logic [7:0] invalid[$];
      string what = $sformatf("receive reset %0d", i);
      int unsigned hold = $urandom_range(10, 200);
      wait_cycles(SIDE_B, $urandom_range(0, 4 * FRAME_WORDS));
      read_counter(SIDE_B, CNT_PKT_ERR, pkt_err_before);
      read_counter(SIDE_B, CNT_REALIGN, realign_before);
      marked_before = u_egress_b.marked;
      sb_ab.unprotect();
      sb_tx_ab.unprotect();

      write_ctrl(SIDE_B, 2'b10);
      relock_new_delays(i == 0 && !relock_formal);
      wait_cycles(SIDE_B, hold);
      write_ctrl(SIDE_B, 2'b00);
      $display("cycle %0d: %s of B released after %0d cycles, line delays %p", cycle, what, hold,
               u_line_ab.delay_cycles);

      done = 1'b0;
      fork
        begin
          dsk_watch_frames(2, up_timeout, invalid);
          done = 1'b1;
        end
        dsk_poll_path_valid(done, status_invalid);
      join
      dsk_check_alignment(invalid, status_invalid, what);
      if (invalid.size() == 0 || invalid[0] != 0 || status_invalid != 0)
        bad_alignments.push_back($sformatf("%s (delays %p, first frame invalid %b)", what, u_line_ab.delay_cycles,
                                           invalid.size() != 0 ? invalid[0] : 8'hFF));

      read_counter(SIDE_B, CNT_REALIGN, realign_aligned);
      wait_cycles(SIDE_B, 4 * frame_cycles);
      read_counter(SIDE_B, CNT_PKT_ERR, pkt_err_after);
      read_counter(SIDE_B, CNT_REALIGN, realign_after);
      marked.push_back(u_egress_b.marked - marked_before);
      if (pkt_err_after != pkt_err_before || u_egress_b.marked != marked_before)
        fail($sformatf("B: %s: PKT_ERR counted %0d, %0d packets marked", what, pkt_err_after - pkt_err_before,
                       u_egress_b.marked - marked_before));
      if (realign_aligned > realign_before + 1 || realign_after != realign_aligned)
        fail($sformatf("B: %s: REALIGN counted %0d up to the alignment and %0d in the four frames after it", what,
                       realign_aligned - realign_before, realign_after - realign_aligned));
      recover(what);
    end

    begin
      string counts = "";
      foreach (marked[i]) counts = {counts, $sformatf(" %0d", marked[i])};
      $display("packets marked by alignment, the bring-up first:%s", counts);
    end
    $display("alignments with a member invalid at R: %0d of %0d", bad_alignments.size(), relock_resets + 1);
    foreach (bad_alignments[i]) $display("  %s", bad_alignments[i]);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // -----------------------------------------------------------------------
  // Fixed latency across relocks
  // -----------------------------------------------------------------------

  // Latency against the reference's words at B's pins, bounded at the
  // first alignment and then held to it to one word
  int relock_first_latency;

  task automatic relock_first_measure();
    dsk_witness = ref_member[SIDE_B];
    fork
      dsk_track_witness();
    join_none
    dsk_warm_up();
    dsk_measure(4, relock_first_latency);
    $display("cycle %0d: latency at B at the first alignment: %0d words for L = %0d", cycle, relock_first_latency,
             latency_words);
    if (relock_first_latency < int'(latency_words) ||
        relock_first_latency > int'(latency_words + RELOCK_PIPELINE_WORDS))
      fail($sformatf("B: latency %0d words at the first alignment, L = %0d plus at most %0d expected",
                     relock_first_latency, latency_words, RELOCK_PIPELINE_WORDS));
  endtask

  task automatic relock_expect_latency(string what);
    int latency;
    longint unsigned realigns;
    dsk_measure(4, latency);
    read_counter(SIDE_B, CNT_REALIGN, realigns);
    $display("cycle %0d: latency at B %s: %0d words, %0d at the first alignment, REALIGN %0d", cycle, what, latency,
             relock_first_latency, realigns);
    if (latency < relock_first_latency - 1 || latency > relock_first_latency + 1)
      fail($sformatf("B: latency %0d words %s, %0d at the first alignment (R %0d words %s)", latency, what,
                     relock_first_latency, latency > relock_first_latency ? latency - relock_first_latency :
                     relock_first_latency - latency, latency > relock_first_latency ? "late" : "early"));
  endtask

  task automatic relock_disturb();
    sb_ab.unprotect();
    sb_tx_ab.unprotect();
    traffic(1'b1);
  endtask

  // Waits until A sends word `row` of a frame on the reference path
  task automatic relock_wait_row(int unsigned row);
    int unsigned ref_path = ref_member[SIDE_B];
    int unsigned waited = 0;
    do begin
      @(posedge clk_a);
      if (++waited > 2 * frame_cycles) begin
        fail($sformatf("A never sent word %0d of a frame on path %0d", row, ref_path));
        break;
      end
    end while (!u_line_ab.tracked[ref_path] || u_line_ab.word_index[ref_path] != row);
  endtask

  task automatic relock_wait_realign(longint unsigned start, string what);
    longint unsigned realigns = start;
    int unsigned waited = 0;
    while (realigns == start) begin
      read_counter(SIDE_B, CNT_REALIGN, realigns);
      waited += 3;
      if (waited > 8 * frame_cycles) begin
        fail($sformatf("B: %s: REALIGN still %0d %0d cycles after the command", what, realigns, waited));
        break;
      end
    end
  endtask

  // Realignment into the second set as its pauses run, then an outage at
  // row 64 or 128 back into the first set that paths 0 and 7 ride out
  task automatic test_fixed_relock_sets();
    longint unsigned los_before[8];
    longint unsigned value;
    relock_first_measure();

    for (int i = 0; i < int'(relock_rounds); i++) begin
      int unsigned row = i % 2 == 0 ? 64 : 128;
      string what;

      // realignment into the second set
      relock_disturb();
      read_counter(SIDE_B, CNT_REALIGN, value);
      for (int p = 0; p < NUM_PATHS; p++) u_line_ab.delay_cycles[p] = relock_set_two[p];
      reg_write(SIDE_B, REG_CMD, 32'd1 << CMD_REALIGN);
      what = $sformatf("after the realignment of round %0d", i);
      $display("cycle %0d: B realigns, line delays now %p", cycle, u_line_ab.delay_cycles);
      relock_wait_realign(value, what);
      recover(what);
      relock_expect_latency(what);

      // outage back into the first set
      relock_disturb();
      for (int p = 0; p < NUM_PATHS; p++) read_counter(SIDE_B, path_reg(p, PATH_LOS), los_before[p]);
      relock_wait_row(row);
      u_line_ab.dark = 1'b1;
      for (int p = 0; p < NUM_PATHS; p++) u_line_ab.delay_cycles[p] = relock_set_one[p];
      $display("cycle %0d: A to B dark for 356 cycles from row %0d, line delays now %p", cycle, row,
               u_line_ab.delay_cycles);
      wait_cycles(SIDE_A, 356);
      u_line_ab.dark = 1'b0;
      what = $sformatf("after the outage at row %0d of round %0d", row, i);
      recover(what);
      for (int p = 0; p < NUM_PATHS; p++)
        expect_counter(SIDE_B, path_reg(p, PATH_LOS), los_before[p] + ((p == 0 || p == 7) ? 0 : 1),
                       $sformatf("path %0d LOS %s", p, what));
      wait_cycles(SIDE_B, 4 * frame_cycles);
      relock_expect_latency(what);
    end

    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // The reference alone loses signal and comes back on a line whose delay
  // changed by `steps[i]` cycles, while the other paths keep pacing R. A
  // longer line finds R early, a shorter one finds it late.
  task automatic relock_ref_moves(const ref int steps[$]);
    int unsigned ref_path = ref_member[SIDE_B];
    longint unsigned los_before;
    relock_first_measure();

    foreach (steps[i]) begin
      string what = $sformatf("after the reference relocked %0d cycles %s", steps[i] < 0 ? -steps[i] : steps[i],
                              steps[i] < 0 ? "earlier" : "later");
      relock_disturb();
      read_counter(SIDE_B, path_reg(ref_path, PATH_LOS), los_before);
      u_line_ab.los[ref_path] = 1'b1;
      wait_cycles(SIDE_A, u_line_ab.delay_cycles[ref_path] + relock_los_cycles + 100);
      u_line_ab.delay_cycles[ref_path] = int'(u_line_ab.delay_cycles[ref_path]) + steps[i];
      u_line_ab.los[ref_path] = 1'b0;
      $display("cycle %0d: reference path %0d back, line delays now %p", cycle, ref_path, u_line_ab.delay_cycles);
      delays_changed();
      if (up_timeout < 40000) up_timeout = 40000;
      recover(what);
      expect_counter(SIDE_B, path_reg(ref_path, PATH_LOS), los_before + 1, $sformatf("path %0d LOS %s", ref_path,
                                                                                    what));
      wait_cycles(SIDE_B, 4 * frame_cycles);
      relock_expect_latency(what);
    end

    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  task automatic test_fixed_relock_early();
    int steps[$] = '{60, 40};
    relock_ref_moves(steps);
  endtask

  // Late by less than guard_words + 4 words
  task automatic test_fixed_relock_late();
    int steps[$] = '{-12, -12};
    relock_ref_moves(steps);
  endtask

  task automatic run_relock(string name, output bit handled);
    handled = relock_test;
    if (!relock_test) return;
    case (name)
      "top_fixed_relock_sets": test_fixed_relock_sets();
      "top_fixed_relock_early": test_fixed_relock_early();
      "top_fixed_relock_late": test_fixed_relock_late();
      default: test_first_frame_cadence();
    endcase
  endtask

// Top-level tests of the deskew window, holds, realignment and placement (deskew)

  // Settings of the deskew tests
  bit          dsk_test;
  bit          dsk_formal;
  int unsigned dsk_guard = 16;
  int unsigned dsk_los_cycles = 256;
  int unsigned dsk_frames_checked = 600;
  int unsigned dsk_resets = 9;

  // Line delays of the outage tests at r = 1, as two sets that the outages
  // switch between
  int unsigned dsk_keep_lock_before[8] = '{232, 263, 182, 153, 241, 246, 150, 242};
  int unsigned dsk_keep_lock_after[8] = '{121, 210, 182, 114, 216, 233, 101, 140};
  int unsigned dsk_set_one[8] = '{190, 88, 95, 239, 187, 163, 121, 166};
  int unsigned dsk_set_two[8] = '{126, 93, 91, 168, 215, 163, 153, 227};

  // Line delays of the forward jump tests, path 2 the latest
  int unsigned dsk_jump_delays[8] = '{106, 132, 148, 64, 48, 62, 128, 120};
  // and a set whose longest line trails the others by more than a placement
  int unsigned dsk_jump_spread[8] = '{115, 121, 199, 35, 61, 117, 14, 37};

  function automatic bit is_dsk_test(string name);
    return name inside {"top_dsk_ref_dark_fixed", "top_dsk_ref_dark_fixed_formal", "top_dsk_ref_gap_parity",
                        "top_dsk_ref_gap_parity_formal", "top_dsk_ref_pause_min", "top_dsk_ref_pause_min_formal",
                        "top_dsk_outage_keep_lock", "top_dsk_dark_early_relock_formal", "top_dsk_seq_back_jump",
                        "top_dsk_seq_preset_back", "top_dsk_seq_preset_back_formal", "top_dsk_fixed_lat_sets",
                        "top_dsk_first_frame_valid", "top_dsk_seq_jump_fwd", "top_dsk_seq_jump_fwd_fixed",
                        "top_dsk_seq_jump_fwd_formal", "top_dsk_seq_jump_fwd_spread"};
  endfunction

  task automatic dsk_write_deskew(int side);
    reg_write(side, REG_RX_DESKEW, 32'(dsk_guard) | (32'd16 << 8) | (32'd16 << 16));
    reg_write(side, REG_RX_LOS, 32'(dsk_los_cycles));
  endtask

  function automatic void dsk_set_delays(const ref int unsigned delays[8]);
    for (int p = 0; p < NUM_PATHS; p++) u_line_ab.delay_cycles[p] = delays[p];
  endfunction

  // -----------------------------------------------------------------------
  // Monitors at B, started by the tests
  // -----------------------------------------------------------------------

  // Latency at B against the words of path `dsk_witness` at B's receive pins,
  // taken as measure_latency takes it against the reference. A test whose
  // reference goes dark measures against a path with the same line delay.
  int unsigned     dsk_witness;
  bit              dsk_rx_tracked;
  logic [15:0]     dsk_rx_seq;
  int unsigned     dsk_rx_word;
  int              dsk_margin = -1;
  longint unsigned dsk_margin_rows;

  task automatic dsk_track_witness();
`ifndef BL_GATE_LEVEL
    forever begin
      logic [127:0] word;
      @(posedge clk_b);
      word = rx_data[SIDE_B][dsk_witness];
      if (rx_valid[SIDE_B][dsk_witness] === 1'b1) begin
        if ((!dsk_rx_tracked || dsk_rx_word + 1 >= FRAME_WORDS) && is_candidate(word)) begin
          dsk_rx_tracked = 1'b1;
          dsk_rx_seq = word[95:80];
          dsk_rx_word = 0;
        end else if (dsk_rx_tracked) begin
          dsk_rx_word++;
          if (dsk_rx_word >= FRAME_WORDS) dsk_rx_tracked = 1'b0;
        end
      end
      if (u_line_ab.los[dsk_witness] || u_line_ab.dark) dsk_rx_tracked = 1'b0;
      if (u_dut_b.aligned_valid === 1'b1 && u_dut_b.aligned_word == 0 && dsk_rx_tracked) begin
        dsk_margin = int'(16'(dsk_rx_seq - 16'(u_dut_b.aligned_seq))) * FRAME_WORDS + dsk_rx_word;
        dsk_margin_rows++;
      end
    end
`endif
  endtask

  task automatic dsk_measure(int unsigned frames, output int latency);
    longint unsigned start = dsk_margin_rows;
    int unsigned waited = 0;
    latency = -1;
    while (dsk_margin_rows < start + frames) begin
      longint unsigned seen = dsk_margin_rows;
      @(posedge clk_b);
      if (dsk_margin_rows != seen && (latency < 0 || dsk_margin < latency)) latency = dsk_margin;
      if (++waited > 4 * frames * frame_cycles + 4 * DESKEW_WORDS) begin
        fail($sformatf("B: no aligned frame to measure the latency against path %0d on", dsk_witness));
        break;
      end
    end
  endtask

  // Members of B whose word at R was invalid, by aligned frame. The first
  // frame is the one holding the first aligned row after the call; rows
  // before a word 0 count for that partial frame.
  logic [7:0] dsk_valid_members;

  task automatic dsk_watch_frames(int unsigned frames, int unsigned timeout_cycles, output logic [7:0] invalid[$]);
`ifndef BL_GATE_LEVEL
    logic [7:0] frame_invalid = '0;
    bit started = 1'b0;
    int unsigned waited = 0;
    invalid.delete();
    while (invalid.size() < frames) begin
      @(posedge clk_b);
      if (!started && ++waited > timeout_cycles) break;
      if (u_dut_b.aligned_valid !== 1'b1) continue;
      if (started && u_dut_b.aligned_word == 0) begin
        invalid.push_back(frame_invalid);
        frame_invalid = '0;
        if (invalid.size() >= frames) break;
      end
      started = 1'b1;
      frame_invalid |= dsk_valid_members & ~8'(u_dut_b.aligned_path_valid);
    end
`endif
  endtask

  // -----------------------------------------------------------------------
  // Settings before the bring-up
  // -----------------------------------------------------------------------

  logic [7:0] dsk_first_invalid[$];
  bit         dsk_first_watched;

  task automatic setup_deskew(string name);
    dsk_test = is_dsk_test(name);
    if (!dsk_test) return;
    dsk_formal = name_has(name, "formal");
    if (dsk_formal) begin
      // a 32-word buffer takes a guard below 16
      dsk_guard = 4;
      slots = 8;
    end

    case (name)
      "top_dsk_ref_dark_fixed", "top_dsk_ref_dark_fixed_formal": begin
        // Paths 0 and 1 only, at equal delays. Path 0 is the reference and a
        // standby, so losing it may cost nothing.
        paths = 8'b0000_0011;
        members = 8'b0000_0010;
        for (int p = 0; p < NUM_PATHS; p++) u_line_ab.delay_cycles[p] = 100;
        deskew_fixed = 1'b1;
        ref_member[SIDE_B] = 0;
        latency_words = DESKEW_WORDS - dsk_guard - (dsk_formal ? 4 : 100);
        if (!dsk_formal) slots = 10;
      end
      "top_dsk_ref_gap_parity", "top_dsk_ref_gap_parity_formal": begin
        // Parity on the last path, path 0 the reference and the latest member
        dsk_los_cycles = 1023;
        par_los_cycles = dsk_los_cycles;
        parity_path = NUM_PATHS - 1;
        members = ALL_PATHS & ~(8'd1 << parity_path);
        for (int p = 0; p < NUM_PATHS; p++) u_line_ab.delay_cycles[p] = 40;
        u_line_ab.delay_cycles[0] = 40 + (dsk_formal ? 6 : 3600);
        if (!dsk_formal) slots = 70;
      end
      "top_dsk_ref_pause_min", "top_dsk_ref_pause_min_formal": begin
        for (int p = 0; p < NUM_PATHS; p++) u_line_ab.delay_cycles[p] = 40;
        u_line_ab.delay_cycles[0] = 40 + (dsk_formal ? 1 : 200);
        if (dsk_formal) slots = 16;
      end
      "top_dsk_outage_keep_lock": begin
        dsk_set_delays(dsk_keep_lock_before);
        deskew_fixed = 1'b1;
        ref_member[SIDE_B] = 2;
        latency_words = 716;
      end
      "top_dsk_fixed_lat_sets": begin
        dsk_set_delays(dsk_set_one);
        deskew_fixed = 1'b1;
        ref_member[SIDE_B] = 5;
        latency_words = 622;
      end
      "top_dsk_dark_early_relock_formal": begin
        // Path 1 the earliest member, six words ahead of the reference
        dsk_guard = 7;
        slots = 16;
        u_line_ab.delay_cycles[0] = 46;
        u_line_ab.delay_cycles[1] = 40;
      end
      "top_dsk_seq_preset_back", "top_dsk_seq_preset_back_formal": begin
        if (!dsk_formal) slots = 24;
      end
      "top_dsk_seq_jump_fwd", "top_dsk_seq_jump_fwd_fixed": begin
        dsk_set_delays(dsk_jump_delays);
        if (name == "top_dsk_seq_jump_fwd_fixed") begin
          // The latest path as the reference, so every margin is 400 to 500
          // words
          deskew_fixed = 1'b1;
          ref_member[SIDE_B] = 2;
          latency_words = 400;
        end
      end
      "top_dsk_seq_jump_fwd_spread": dsk_set_delays(dsk_jump_spread);
      "top_dsk_seq_jump_fwd_formal": begin
        // Path 0 five words behind path 1
        u_line_ab.delay_cycles[0] = 45;
        u_line_ab.delay_cycles[1] = 40;
      end
      "top_dsk_first_frame_valid": begin
        // The clients send from the start, so the first alignment already
        // carries packets
        for (int p = 0; p < NUM_PATHS; p++) u_line_ab.delay_cycles[p] = 40 + $urandom_range(3, 203);
        sb_ab.unprotect();
        sb_ba.unprotect();
        sb_tx_ab.unprotect();
        sb_tx_ba.unprotect();
        traffic(1'b1);
      end
      default: ;
    endcase
    dsk_valid_members = members | (parity_path >= 0 ? 8'(1 << parity_path) : 8'h00);

    // B to A gets the same lines and reference, so that A stays inside its
    // window too
    for (int p = 0; p < NUM_PATHS; p++) u_line_ba.delay_cycles[p] = u_line_ab.delay_cycles[p];
    ref_member[SIDE_A] = ref_member[SIDE_B];

    fork
      begin
        wait (rst_n_a === 1'b1);
        dsk_write_deskew(SIDE_A);
      end
      begin
        wait (rst_n_b === 1'b1);
        dsk_write_deskew(SIDE_B);
      end
    join_none
    if (name == "top_dsk_first_frame_valid") begin
      fork
        begin
          dsk_watch_frames(2, 40 * FRAME_WORDS + 4 * DESKEW_WORDS + 8000, dsk_first_invalid);
          dsk_first_watched = 1'b1;
        end
      join_none
    end

    delays_changed();
    if (up_timeout < 40000) up_timeout = 40000;
    $display("%s: %s latency, reference path %0d, guard %0d, los_cycles %0d, paths %b, members %b, parity %0d, line delays %p",
             name, deskew_fixed ? "fixed" : "minimum", ref_member[SIDE_B], dsk_guard, dsk_los_cycles, paths, members,
             parity_path, u_line_ab.delay_cycles);
  endtask

  // -----------------------------------------------------------------------
  // Helpers
  // -----------------------------------------------------------------------

  task automatic dsk_warm_up();
    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    run_for(4 * frame_cycles + 2000);
  endtask

  task automatic dsk_show(string what);
    logic [31:0] status;
    longint unsigned realigns;
    reg_read(SIDE_B, REG_RX_STATUS, status);
    read_counter(SIDE_B, CNT_REALIGN, realigns);
    $display("cycle %0d: %s: B RX_STATUS %h, REALIGN %0d", cycle, what, status, realigns);
    for (int p = 0; p < NUM_PATHS; p++) if (paths[p]) show_path(p, what);
  endtask

  // Nothing marked or lost at B since the last counter clear
  task automatic dsk_expect_clean(int unsigned lost_before, string what);
    $display("%s", sb_ab.summary());
    if (u_egress_b.marked != marked_at_clear[SIDE_B] || sb_ab.lost != lost_before)
      fail($sformatf("B: %s: %0d packets marked and %0d lost", what, u_egress_b.marked - marked_at_clear[SIDE_B],
                     sb_ab.lost - lost_before));
    expect_counter(SIDE_B, CNT_PKT_ERR, 0, "PKT_ERR");
    expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");
  endtask

  // The usual clean phase at the end
  task automatic dsk_clean_end(string what);
    recover(what);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // -----------------------------------------------------------------------
  // Tests
  // -----------------------------------------------------------------------

  // The reference, a standby at the same line delay as the only member, goes
  // dark for good in fixed latency. The member must keep pacing R at the
  // same latency, and B must stay aligned with the member valid. We watch
  // for the watchdog, then for as long as R takes to cross the whole buffer.
  task automatic test_dsk_ref_dark_fixed();
    int first;
    int latency;
    longint unsigned watch_end;
    int unsigned lost_before;
    longint unsigned value;
    logic [31:0] status;
    logic [31:0] first_bad = '0;
    longint unsigned first_bad_at = 0;
    dsk_witness = 1;
    fork
      dsk_track_witness();
    join_none
    dsk_warm_up();
    dsk_measure(4, first);
    $display("latency at B against path 1 before the reference went dark: %0d words", first);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    lost_before = sb_ab.lost;
    traffic(1'b1);

    u_line_ab.los[0] = 1'b1;
    $display("cycle %0d: path 0 of A to B, the reference, dark for good", cycle);
    watch_end = cycle + u_line_ab.max_delay() + dsk_los_cycles + 2 * DESKEW_WORDS + 8 * frame_cycles;
    while (cycle < watch_end) begin
      reg_read(SIDE_B, REG_RX_STATUS, status);
      if ((!status[RX_STATUS_ALIGNED] || !status[1] || !status[9] || !status[17]) && first_bad_at == 0) begin
        first_bad = status;
        first_bad_at = cycle;
      end
    end
    dsk_show("reference dark");
    if (first_bad_at != 0)
      fail($sformatf("B: RX_STATUS %h at cycle %0d after the reference went dark, path 1 locked, in the window and valid with ALIGNED expected",
                     first_bad, first_bad_at));
    expect_counter(SIDE_B, path_reg(0, PATH_LOS), 1, "path 0 LOS");
    expect_counter(SIDE_B, path_reg(1, PATH_LOS), 0, "path 1 LOS");
    expect_counter(SIDE_B, path_reg(1, PATH_OUT_OF_RANGE), 0, "path 1 OUT_OF_RANGE");
    read_counter(SIDE_B, CNT_REALIGN, value);
    if (value != 0) fail($sformatf("B: REALIGN reads %0d after the reference went dark", value));
    dsk_measure(4, latency);
    $display("latency at B against path 1 with the reference dark: %0d words, %0d before", latency, first);
    if (latency < first - 1 || latency > first + 1)
      fail($sformatf("B: latency %0d words against path 1 with the reference dark, %0d before", latency, first));

    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    dsk_expect_clean(lost_before, "reference dark");
    if (sb_ab.good == 0) fail("no packet came through A to B");
  endtask

  // Parity in force, and the reference, the latest member, loses a run of
  // words and comes back before its watchdog. The rows are rebuilt, so
  // nothing may be lost, marked, unrecoverable or realigned.
  task automatic test_dsk_ref_gap_parity();
    int unsigned words = dsk_formal ? 24 : 664;
    int unsigned lost_before;
    par_warm_up();
    clear_counters();
    lost_before = sb_ab.lost;
    traffic(1'b1);
    jc_watch = 1'b1;
    par_dark(0, words, "reference gap");
    dsk_show("reference gap");
    par_check_one_dark(0, words, "reference gap");
    jc_watch = 1'b0;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    dsk_expect_clean(lost_before, "reference gap");
    dsk_clean_end("after the reference gap");
  endtask

  // Minimum latency without parity: the reference, the latest member, pauses
  // and then delivers every word. R must hold for it, so nothing may be
  // lost or marked.
  task automatic test_dsk_ref_pause_min();
    int unsigned lengths[$];
    int unsigned lost_before;
    int latency_before;
    int latency_after;
    if (dsk_formal) lengths = '{8};
    else lengths = '{175, 100, 8};
    dsk_warm_up();
    measure_latency(4, latency_before);
    clear_counters();
    lost_before = sb_ab.lost;
    traffic(1'b1);
    jc_watch = 1'b1;

    foreach (lengths[i]) begin
      int unsigned waited = 0;
      u_line_ab.gap_words = 0;
      u_line_ab.gap_cycles = lengths[i];
      // the formal build's window leaves room for one short pause late in a frame
      u_line_ab.gap_word = dsk_formal ? 10 : 200;
      u_line_ab.gap_seq = 16'(u_mon_ab.tx_seq[0] + 2);
      u_line_ab.gap_path = 0;
      $display("cycle %0d: path 0 of A to B, the reference, to pause for %0d cycles at word %0d of frame %0d", cycle,
               lengths[i], u_line_ab.gap_word, u_line_ab.gap_seq);
      while (u_line_ab.gap_path >= 0) begin
        @(posedge clk_a);
        if (++waited > 8 * frame_cycles) begin
          fail("the line never made the pause");
          u_line_ab.gap_path = -1;
          break;
        end
      end
      wait_cycles(SIDE_A, u_line_ab.max_delay() + lengths[i] + 4 * frame_cycles);
      measure_latency(4, latency_after);
      $display("latency at B after the pause of %0d cycles: %0d words, %0d before the pauses", lengths[i], latency_after,
               latency_before);
    end

    jc_watch = 1'b0;
    dsk_show("reference pauses");
    for (int p = 0; p < NUM_PATHS; p++) expect_counter(SIDE_B, path_reg(p, PATH_LOS), 0, $sformatf("path %0d LOS", p));
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    dsk_expect_clean(lost_before, "reference pauses");
    for (int i = 0; i < CLEAN_COUNTERS; i++) expect_counter(SIDE_B, CLEAN_COUNTER_ADDR[i], 0, CLEAN_COUNTER_NAME[i]);
    dsk_clean_end("after the pauses");
  endtask

  // Fixed latency: the far end sends nothing for 356 cycles while the line
  // delays fall, so paths 0 and 7 keep lock through gaps of 245 and 254
  // cycles and every other path, the reference among them, relocks. The
  // latency after the relock must be the one before it.
  task automatic test_dsk_outage_keep_lock();
    int first;
    int latency;
    longint unsigned value;
    dsk_warm_up();
    measure_latency(4, first);
    $display("latency at B before the outage: %0d words", first);
    clear_counters();
    sb_ab.unprotect();
    sb_tx_ab.unprotect();
    traffic(1'b1);

    u_line_ab.dark = 1'b1;
    dsk_set_delays(dsk_keep_lock_after);
    $display("cycle %0d: A to B dark for 356 cycles, line delays now %p", cycle, u_line_ab.delay_cycles);
    wait_cycles(SIDE_A, 356);
    u_line_ab.dark = 1'b0;
    recover("after the outage");
    dsk_show("after the outage");
    foreach (dsk_keep_lock_after[p]) begin
      longint unsigned expected = (p == 0 || p == 7) ? 0 : 1;
      expect_counter(SIDE_B, path_reg(p, PATH_LOS), expected, $sformatf("path %0d LOS", p));
    end
    measure_latency(4, latency);
    read_counter(SIDE_B, CNT_REALIGN, value);
    $display("latency at B after the outage: %0d words, %0d before, REALIGN %0d", latency, first, value);
    if (latency < first - 1 || latency > first + 1)
      fail($sformatf("B: latency %0d words after the outage, %0d before", latency, first));
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // Fixed latency: the line delays alternate between two sets with every
  // line dark for 510 cycles between them, so that every path relocks and
  // B realigns. The reference keeps its delay, and the latency must be the
  // same to one word after every alignment.
  task automatic test_dsk_fixed_lat_sets();
    localparam int unsigned OUTAGES = 4;
    int first;
    int latency[OUTAGES];
    dsk_warm_up();
    measure_latency(4, first);
    $display("latency at B in the first set: %0d words", first);
    for (int i = 0; i < OUTAGES; i++) begin
      sb_ab.unprotect();
      sb_tx_ab.unprotect();
      traffic(1'b1);
      u_line_ab.dark = 1'b1;
      if (i % 2 == 0) dsk_set_delays(dsk_set_two);
      else dsk_set_delays(dsk_set_one);
      $display("cycle %0d: A to B dark for 510 cycles, line delays now %p", cycle, u_line_ab.delay_cycles);
      wait_cycles(SIDE_A, 510);
      u_line_ab.dark = 1'b0;
      recover($sformatf("outage %0d", i));
      measure_latency(4, latency[i]);
      $display("latency at B after outage %0d, into the %s set: %0d words, %0d in the first set", i,
               i % 2 == 0 ? "second" : "first", latency[i], first);
      if (latency[i] < first - 1 || latency[i] > first + 1)
        fail($sformatf("B: latency %0d words after outage %0d, %0d at the first alignment", latency[i], i, first));
    end
    for (int p = 0; p < NUM_PATHS; p++)
      expect_counter(SIDE_B, path_reg(p, PATH_LOS), OUTAGES, $sformatf("path %0d LOS", p));
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // Minimum latency at the formal size: the earliest member goes dark for
  // 468 cycles, past its watchdog, and comes back at the same delay. It must
  // be valid at R again within four frames of its relock.
  task automatic test_dsk_dark_early_relock();
    longint unsigned locked_at = 0;
    longint unsigned valid_at = 0;
    longint unsigned range_before;
    longint unsigned range_after;
    int unsigned waited = 0;
    logic [31:0] status;
    dsk_warm_up();
    clear_counters();
    sb_ab.unprotect();
    sb_tx_ab.unprotect();
    traffic(1'b1);

    u_line_ab.los[1] = 1'b1;
    $display("cycle %0d: path 1 of A to B, the earliest member, dark for 468 cycles", cycle);
    wait_cycles(SIDE_A, 468);
    u_line_ab.los[1] = 1'b0;

    // Status reads back to back, three cycles each
    while (valid_at == 0) begin
      reg_read(SIDE_B, REG_RX_STATUS, status);
      waited += 3;
      if (locked_at == 0 && status[1]) locked_at = cycle;
      if (locked_at != 0 && status[9] && status[17] && status[RX_STATUS_ALIGNED]) valid_at = cycle;
      if (waited > 40 * frame_cycles + u_line_ab.max_delay() + dsk_los_cycles) break;
    end
    dsk_show("path 1 back");
    if (locked_at == 0) fail($sformatf("B: path 1 not locked again, RX_STATUS %h", status));
    else if (valid_at == 0 || valid_at - locked_at > 4 * frame_cycles)
      fail($sformatf("B: path 1 relocked at cycle %0d and %s, within four frames (%0d cycles) expected", locked_at,
                     valid_at == 0 ? $sformatf("was still not valid at R at cycle %0d, RX_STATUS %h", cycle, status) :
                     $sformatf("was valid at R at cycle %0d", valid_at), 4 * frame_cycles));
    else $display("cycle %0d: B: path 1 relocked at cycle %0d and valid at R %0d cycles later", cycle, locked_at,
                  valid_at - locked_at);

    // and it stays inside the window
    read_counter(SIDE_B, path_reg(1, PATH_OUT_OF_RANGE), range_before);
    wait_cycles(SIDE_B, 8 * frame_cycles);
    read_counter(SIDE_B, path_reg(1, PATH_OUT_OF_RANGE), range_after);
    if (range_after != range_before)
      fail($sformatf("B: OUT_OF_RANGE of path 1 counted %0d more in eight frames after its relock",
                     range_after - range_before));
    dsk_clean_end("after path 1 came back");
  endtask

  // Frames from the last number before the jump to the preset, as A sent
  // them, and frames that A sent after the one in progress at the load
  // before the preset came out. The second is zero when the load lands at
  // the end of that frame, and more on the formal build, whose frames are
  // shorter than A's transmit pipeline.
  logic [15:0] dsk_jump_size;
  logic [15:0] dsk_load_lag = '0;

  // A's transmit sequence jumps with no gap on any line, by a SEQ_LOAD off
  // the number in force. B must realign and carry traffic again.
  //
  // The bound: the jump leaves A within a frame, crosses the longest line,
  // reaches R after the latency (less than DESKEW_WORDS words), is seen
  // after two frames without a valid member, and the realignment completes
  // within the four frames of the relock target.
  //
  // With `ahead` set, the preset is that many frames past the frame that
  // the load lands after, taken from the frame that path 0 of A has just
  // started and the lag seen at the last jump.
  task automatic dsk_seq_jump(logic [15:0] preset, string what, input int unsigned ahead = 0);
    int unsigned bound = u_line_ab.max_delay() + DESKEW_WORDS + 7 * frame_cycles;
    longint unsigned start;
    longint unsigned realigns = 0;
    longint unsigned out_before;
    longint unsigned done_at = 0;
    logic [31:0] status;
    logic [15:0] last_old;
    logic [15:0] loaded_in;
    clear_counters();
    sb_ab.unprotect();
    sb_tx_ab.unprotect();
    traffic(1'b1);
    jc_watch = 1'b0;
    if (ahead != 0) begin
      start = cycle;
      while (u_mon_ab.tx_word[0] != 1 && cycle < start + 2 * frame_cycles) @(posedge clk_a);
      preset = 16'(u_mon_ab.tx_seq[0] + 16'(ahead) + dsk_load_lag);
    end
    last_old = u_mon_ab.tx_seq[0];
    loaded_in = last_old;
    $display("cycle %0d: %s: A's sequence at %0d, preset to %0d", cycle, what, u_mon_ab.tx_seq[0], preset);
    reg_write(SIDE_A, REG_TX_SEQ, 32'(preset));
    reg_write(SIDE_A, REG_CMD, (32'd1 << CMD_COMMIT) | (32'd1 << CMD_SEQ_LOAD));
    start = cycle;

    // The numbers come again, so the link monitor starts over with them.
    // It restarts in mid-frame, once every path has left the last frame of
    // the old count, or it would follow that frame and wait for its
    // successor for good.
    while (u_mon_ab.tx_seq[0] != preset && cycle < start + 4 * frame_cycles) begin
      last_old = u_mon_ab.tx_seq[0];
      @(posedge clk_a);
    end
    dsk_jump_size = 16'(preset - last_old);
    if (u_mon_ab.tx_seq[0] == preset) dsk_load_lag = 16'(last_old - loaded_in);
    wait_cycles(SIDE_A, FRAME_WORDS / 2);
    u_mon_ab.restart();

    while (cycle < start + bound) begin
      reg_read(SIDE_B, REG_RX_STATUS, status);
      read_counter(SIDE_B, CNT_REALIGN, realigns);
      if (realigns != 0 && status[RX_STATUS_ALIGNED] && status[23:16] == dsk_valid_members) begin
        done_at = cycle;
        break;
      end
    end
    dsk_show(what);
    if (done_at == 0)
      fail($sformatf("B: %s: REALIGN %0d and RX_STATUS %h %0d cycles after the jump, a realignment with every member valid expected",
                     what, realigns, status, bound));
    else $display("cycle %0d: B: %s: realigned, every member valid %0d cycles after the preset, bound %0d", cycle,
                  what, done_at - start, bound);
    out_before = u_egress_b.packets;
    recover(what);
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    if (u_egress_b.packets == out_before) fail($sformatf("B: %s: no packet came out after the jump", what));
  endtask

  // Every member valid at R in every frame after the recovery
  task automatic dsk_expect_frames_valid(int unsigned frames, string what);
    logic [7:0] invalid[$];
    int unsigned bad = 0;
    logic [7:0] seen = '0;
    dsk_watch_frames(frames, 4 * frame_cycles + DESKEW_WORDS, invalid);
    foreach (invalid[i]) begin
      if (invalid[i] != 0) bad++;
      seen |= invalid[i];
    end
    $display("cycle %0d: B: %s: %0d of %0d frames with a member invalid at R (paths %b)", cycle, what, bad,
             invalid.size(), seen);
    if (invalid.size() < frames || bad != 0)
      fail($sformatf("B: %s: %0d of %0d aligned frames had a member invalid at R (paths %b), %0d watched", what, bad,
                     frames, seen, invalid.size()));
  endtask

  task automatic test_dsk_seq_back_jump();
    dsk_warm_up();
    dsk_seq_jump(16'(u_mon_ab.tx_seq[0] - 16'd172), "jump back by 172 frames");
    dsk_expect_frames_valid(16, "after the jump");
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // The preset of the sequence wrap tests, 0xFFC4, loaded at about frame 100
  task automatic test_dsk_seq_preset_back();
    int unsigned waited = 0;
    traffic(1'b1);
    wait_ramp_done();
    while (u_mon_ab.tx_seq[0] < 16'd100) begin
      @(posedge clk_a);
      if (++waited > 200 * frame_cycles) break;
    end
    dsk_seq_jump(16'hFFC4, "preset 0xFFC4");
    dsk_expect_frames_valid(dsk_formal ? dsk_frames_checked : 32, "after the preset");
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // A's transmit sequence jumps forward by a few sizes in turn, so the short
  // lines deliver the new numbers first. Each jump must cost B exactly one
  // realignment, after which every member is valid at R and packets flow
  // again. In fixed latency the latency must also be the one before the
  // jumps, to a word.
  task automatic test_dsk_seq_jump_fwd();
    int unsigned jumps[$];
    int first;
    int latency;
    longint unsigned realigns;
    if (dsk_formal) jumps = '{1778, 2, 3, 37};
    else jumps = '{1778, 2, 9, 3000};
    dsk_warm_up();
    measure_latency(4, first);
    $display("latency at B against path %0d before the jumps: %0d words", ref_member[SIDE_B], first);

    foreach (jumps[i]) begin
      string what = $sformatf("jump forward by %0d frames", jumps[i]);
      dsk_seq_jump(16'h0000, what, jumps[i]);
      $display("cycle %0d: A: %s: the sequence number went up by %0d frames, the load landed %0d frames late", cycle,
               what, dsk_jump_size, dsk_load_lag);
      // The first jump measures the lag, so it can come out short
      if (dsk_jump_size != 16'(jumps[i]) && (i > 0 || dsk_jump_size != 16'(jumps[i]) - dsk_load_lag))
        fail($sformatf("A: %s: the sequence number went up by %0d frames", what, dsk_jump_size));
      dsk_expect_frames_valid(dsk_formal ? dsk_frames_checked : 16, {"after the ", what});
      read_counter(SIDE_B, CNT_REALIGN, realigns);
      measure_latency(4, latency);
      $display("cycle %0d: B: %s: REALIGN %0d, latency %0d words against path %0d, %0d before the jumps", cycle,
               what, realigns, latency, ref_member[SIDE_B], first);
      if (realigns != 1) fail($sformatf("B: %s: REALIGN reads %0d, 1 expected", what, realigns));
      if (deskew_fixed && (latency < first - 1 || latency > first + 1))
        fail($sformatf("B: %s: latency %0d words, %0d before the jumps", what, latency, first));
    end

    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // Every member of B must be valid at R from the first aligned frame on,
  // at the first alignment after the reset and after each receive reset,
  // and no packet may leave marked. Row validity is taken at R and the
  // register's PATH_VALID is read back to back meanwhile.
  task automatic dsk_check_alignment(const ref logic [7:0] invalid[$], input logic [7:0] status_invalid, input string what);
    logic [7:0] seen = '0;
    foreach (invalid[i]) seen |= invalid[i];
    $display("cycle %0d: B: %s: members invalid at R by frame %p, in PATH_VALID %b", cycle, what, invalid,
             status_invalid);
    if (invalid.size() == 0) fail($sformatf("B: %s: no aligned row", what));
    else if (invalid[0] != 0)
      fail($sformatf("B: %s: paths %b invalid at R in the first aligned frame", what, invalid[0]));
    else if (seen != 0) fail($sformatf("B: %s: paths %b invalid at R after the first aligned frame", what, seen));
    if (status_invalid != 0)
      fail($sformatf("B: %s: PATH_VALID lacked paths %b while ALIGNED was set", what, status_invalid));
  endtask

  task automatic dsk_poll_path_valid(ref bit done, output logic [7:0] status_invalid);
    logic [31:0] status;
    status_invalid = '0;
    while (!done) begin
      reg_read(SIDE_B, REG_RX_STATUS, status);
      if (status[RX_STATUS_ALIGNED]) status_invalid |= dsk_valid_members & ~status[23:16];
    end
  endtask

  task automatic test_dsk_first_frame_valid();
    logic [31:0] sticky;
    logic [7:0] status_invalid;
    longint unsigned pkt_err_before;
    longint unsigned pkt_err_after;
    longint unsigned marked_before;
    bit done;
    int unsigned bad_alignments = 0;

    // the alignment of the bring-up, watched since the reset
    wait (dsk_first_watched);
    dsk_check_alignment(dsk_first_invalid, 8'h00, "first alignment");
    if (dsk_first_invalid.size() == 0 || dsk_first_invalid[0] != 0) bad_alignments++;
    wait_cycles(SIDE_B, 4 * frame_cycles);
    reg_read(SIDE_B, REG_IRQ_STATUS, sticky);
    $display("cycle %0d: B: IRQ_STATUS %h, %0d packets marked since the reset", cycle, sticky, u_egress_b.marked);
    if (sticky[IRQ_PKT_ERR] || u_egress_b.marked != 0)
      fail($sformatf("B: first alignment: IRQ_STATUS %h, %0d packets marked", sticky, u_egress_b.marked));
    recover("first alignment");
    run_for(4 * frame_cycles + 2000);

    for (int i = 0; i < int'(dsk_resets); i++) begin
      logic [7:0] invalid[$];
      string what = $sformatf("receive reset %0d", i);
      wait_cycles(SIDE_B, $urandom_range(0, 4 * FRAME_WORDS));
      read_counter(SIDE_B, CNT_PKT_ERR, pkt_err_before);
      marked_before = u_egress_b.marked;
      sb_ab.unprotect();
      sb_tx_ab.unprotect();
      write_ctrl(SIDE_B, 2'b10);
      wait_cycles(SIDE_B, 200);
      write_ctrl(SIDE_B, 2'b00);
      $display("cycle %0d: %s of B released", cycle, what);
      done = 1'b0;
      fork
        begin
          dsk_watch_frames(2, up_timeout, invalid);
          done = 1'b1;
        end
        dsk_poll_path_valid(done, status_invalid);
      join
      dsk_check_alignment(invalid, status_invalid, what);
      if (invalid.size() == 0 || invalid[0] != 0 || status_invalid != 0) bad_alignments++;
      wait_cycles(SIDE_B, 4 * frame_cycles);
      read_counter(SIDE_B, CNT_PKT_ERR, pkt_err_after);
      if (pkt_err_after != pkt_err_before || u_egress_b.marked != marked_before)
        fail($sformatf("B: %s: PKT_ERR counted %0d, %0d packets marked", what, pkt_err_after - pkt_err_before,
                       u_egress_b.marked - marked_before));
      recover(what);
    end
    $display("alignments with a member invalid at R: %0d of %0d", bad_alignments, dsk_resets + 1);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  task automatic run_deskew(string name, output bit handled);
    handled = dsk_test;
    if (!dsk_test) return;
    case (name)
      "top_dsk_ref_dark_fixed", "top_dsk_ref_dark_fixed_formal": test_dsk_ref_dark_fixed();
      "top_dsk_ref_gap_parity", "top_dsk_ref_gap_parity_formal": test_dsk_ref_gap_parity();
      "top_dsk_ref_pause_min", "top_dsk_ref_pause_min_formal": test_dsk_ref_pause_min();
      "top_dsk_outage_keep_lock": test_dsk_outage_keep_lock();
      "top_dsk_fixed_lat_sets": test_dsk_fixed_lat_sets();
      "top_dsk_dark_early_relock_formal": test_dsk_dark_early_relock();
      "top_dsk_seq_back_jump": test_dsk_seq_back_jump();
      "top_dsk_seq_preset_back", "top_dsk_seq_preset_back_formal": test_dsk_seq_preset_back();
      "top_dsk_seq_jump_fwd", "top_dsk_seq_jump_fwd_fixed", "top_dsk_seq_jump_fwd_formal",
      "top_dsk_seq_jump_fwd_spread": test_dsk_seq_jump_fwd();
      default: test_dsk_first_frame_valid();
    endcase
  endtask

// Short resets of A under traffic and clients that take back beats, included in tb_top

  bit          pulse_test;
  int unsigned pulse_cycles = 1;
  int unsigned pulses_done;

  function automatic bit is_pulse_test(string name);
    return name inside {"top_rst_pulse_1", "top_rst_pulse_2", "top_rst_pulse_3", "top_rst_pulse_formal_1",
                        "top_rst_pulse_formal_2", "top_rst_pulse_formal_3", "top_srst_pulse",
                        "top_srst_pulse_formal", "top_client_withdraw"};
  endfunction

  task automatic setup_reset_pulse(string name);
    pulse_test = is_pulse_test(name);
    if (!pulse_test) return;
    void'($value$plusargs("pulse_cycles=%d", pulse_cycles));
    // the small build also needs the ramp and the packet delineation to finish
    if (up_timeout < 40000) up_timeout = 40000;
    u_client_a.withdraw_percent = 20;
    void'($value$plusargs("withdraw_percent=%d", u_client_a.withdraw_percent));
    u_client_b.withdraw_percent = u_client_a.withdraw_percent;
    if (u_client_a.bad_percent == 0) u_client_a.bad_percent = 5;
    if (u_client_b.bad_percent == 0) u_client_b.bad_percent = 5;

    // The 32-word buffer has no window at the reset guard of 16, so the
    // guard goes into the shadow set before every bring-up commit
    if (DESKEW_WORDS <= 2 * 16) begin
      range_guard = DESKEW_WORDS / 8;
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
  endtask

  // Phases of the container at which A is reset
  task automatic wait_mid_frame();
    wait_side_frames(SIDE_A, 1);
    wait_cycles(SIDE_A, $urandom_range(1, FRAME_WORDS - 2));
  endtask

  // Waits for an edge at which client A offers a beat that is not taken, so
  // that the reset can fall together with valid
  task automatic wait_beat_waiting(output bit found);
    int unsigned waited = 0;
    found = 1'b0;
    while (waited < 50 * frame_cycles) begin
      @(posedge clk_a);
      waited++;
      if (u_client_a.in_packet && ing_tvalid[SIDE_A] === 1'b1 && ing_tready[SIDE_A] !== 1'b1) begin
        found = 1'b1;
        return;
      end
    end
    fail("client A never waited on a beat mid-packet");
  endtask

  // Commits a smaller container on A at a slow slope. The commit needs the
  // handshake, so it waits out the hold-off of a transmit reset first.
  task automatic start_ramp_a();
    int unsigned target = slots > 4 ? slots - 4 : 1;
    wait_side_frames(SIDE_A, 2 * 16 + 16 + 8);
    commit_ramp(SIDE_A, target, 64);
  endtask

  task automatic wait_ramp_middle();
    int unsigned target = slots > 4 ? slots - 4 : 1;
    wait_mid_ramp(SIDE_A, slots, target);
  endtask

  // i_rst_n of A low for `low_cycles` edges, released exactly then. With
  // drop_valid, client A lowers its valid in the cycle that i_rst_n falls.
  task automatic pulse_rst_a(int unsigned low_cycles, bit drop_valid, string what);
    sb_ab.unprotect();
    sb_tx_ab.unprotect();
    sb_ba.unprotect();
    $display("cycle %0d: i_rst_n of A low for %0d cycles, %s", cycle, low_cycles, what);
    rst_n_a <= 1'b0;
    ctrl_a <= '0;
    if (drop_valid) u_client_a.o_tvalid <= 1'b0;
    traffic(1'b0);
    fork
      u_client_a.restart();
    join_none
    repeat (low_cycles) @(posedge clk_a);
    rst_n_a <= 1'b1;

    // The transmit reset follows i_rst_n by a cycle, and words move up to it,
    // so the monitors start over once valid has fallen
    @(posedge clk_a);
    u_mon_ab.restart();
    u_tod_ab.restart_tx();
    while (u_client_a.restart_req) @(posedge clk_a);
    pulses_done++;

    if (DESKEW_WORDS <= 2 * 16) write_guard(SIDE_A);
    // Traffic resumes once both directions are up and the backlog is out,
    // as in the longer reset tests
    configure(SIDE_A);
    recover($sformatf("after the pulse %s", what));
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);
    show_far_counters(what);
  endtask

  task automatic show_far_counters(string what);
    longint unsigned realigns;
    longint unsigned overflows;
    longint unsigned errored;
    read_counter(SIDE_B, CNT_REALIGN, realigns);
    read_counter(SIDE_B, CNT_DEMAP_OVF, overflows);
    read_counter(SIDE_B, CNT_PKT_ERR, errored);
    $display("cycle %0d: after the pulse %s: B counts %0d realignments, %0d demap FIFO overflows, %0d errored packets",
             cycle, what, realigns, overflows, errored);
  endtask

  // The shortest soft reset that the registers allow: two writes of CTRL
  // back to back, so the datapath is in reset for two cycles
  task automatic pulse_soft_a(bit tx, string what);
    if (tx) begin
      sb_ab.unprotect();
      sb_tx_ab.unprotect();
    end else begin
      sb_ba.unprotect();
    end
    $display("cycle %0d: %s reset of A pulsed, %s", cycle, tx ? "transmit" : "receive", what);
    write_ctrl(SIDE_A, tx ? 2'b01 : 2'b10);
    if (tx) begin
      traffic(1'b0);
      fork
        u_client_a.restart();
      join_none
    end
    write_ctrl(SIDE_A, 2'b00);
    if (tx) begin
      u_mon_ab.restart(1'b1);
      u_tod_ab.restart_tx();
    end
    while (u_client_a.restart_req) @(posedge clk_a);
    pulses_done++;

    if (tx) configure(SIDE_A);
    recover($sformatf("after the %s pulse %s", tx ? "transmit" : "receive", what));
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);
  endtask

  // One pulse of i_rst_n at each phase: mid-frame, mid-packet with valid
  // falling together with the reset, mid-ramp and in the handshake of a resize
  task automatic test_rst_pulse();
    bit found;
    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);

    wait_mid_frame();
    pulse_rst_a(pulse_cycles, 1'b0, "mid-frame");

    wait_beat_waiting(found);
    pulse_rst_a(pulse_cycles, found, "mid-packet");

    start_ramp_a();
    wait_ramp_middle();
    pulse_rst_a(pulse_cycles, 1'b0, "mid-ramp");

    start_ramp_a();
    wait_cycles(SIDE_A, $urandom_range(0, frame_cycles));
    pulse_rst_a(pulse_cycles, 1'b0, "in the resize handshake");

    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
    if (pulses_done != 4) fail($sformatf("%0d pulses of i_rst_n, 4 expected", pulses_done));
  endtask

  task automatic test_srst_pulse();
    bit found;
    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);

    wait_beat_waiting(found);
    pulse_soft_a(1'b1, "mid-packet");

    start_ramp_a();
    wait_ramp_middle();
    pulse_soft_a(1'b1, "mid-ramp");

    wait_mid_frame();
    pulse_soft_a(1'b0, "mid-frame");

    // The ramp needs no more messages, so it ends across a receive reset
    start_ramp_a();
    wait_ramp_middle();
    pulse_soft_a(1'b0, "mid-ramp");
    wait_resize(SIDE_A, 200 * frame_cycles, slots - 4, members, "ramp across the receive pulse");
    slots -= 4;

    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
    if (pulses_done != 4) fail($sformatf("%0d soft reset pulses, 4 expected", pulses_done));
  endtask

  // Both clients take back beats that wait, and send bad packets: every good
  // packet comes out whole and every bad one is dropped and counted
  task automatic test_client_withdraw();
    traffic(1'b1);
    wait_ramp_done();
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
    if (u_client_a.bad_accepted == 0 || u_client_b.bad_accepted == 0) fail("a client sent no bad packet");
    if (u_client_a.beats_withdrawn == 0 || u_client_b.beats_withdrawn == 0) fail("a client took back no beat");
    $display("beats taken back: %0d by A, %0d by B", u_client_a.beats_withdrawn, u_client_b.beats_withdrawn);
  endtask

  task automatic run_reset_pulse(string name, output bit handled);
    handled = pulse_test;
    if (!pulse_test) return;
    case (name)
      "top_srst_pulse", "top_srst_pulse_formal": test_srst_pulse();
      "top_client_withdraw": test_client_withdraw();
      default: test_rst_pulse();
    endcase
  endtask

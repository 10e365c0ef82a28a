// Top-level corner cases of payload, common pauses, alignment time, reset pulses and held numbers (corners)

  bit          cor_test;
  bit          cor_formal;
  int unsigned cor_guard = 16;
  int unsigned cor_los_cycles = 256;
  int unsigned cor_repeats = 10;
  int unsigned cor_frame;
  int unsigned cor_timeout = 48;
  int unsigned cor_holdoff = 8;
  int unsigned cor_races = 32;

  function automatic bit is_corner_test(string name);
    return name inside {"top_payload_word0_images", "top_payload_word0_images_formal", "top_common_pause_formal",
                        "top_align_time_restart_formal", "top_align_time_rx_srst_formal", "top_rst_pulse_counters",
                        "top_rst_pulse_counters_formal", "top_auto_held_timeout_formal"};
  endfunction

  task automatic cor_write_deskew(int side);
    reg_write(side, REG_RX_DESKEW, 32'(cor_guard) | (32'd16 << 8) | (32'd16 << 16));
    reg_write(side, REG_RX_LOS, 32'(cor_los_cycles));
  endtask

  function automatic void cor_random_delays(int unsigned low, int unsigned high);
    for (int p = 0; p < NUM_PATHS; p++) u_line_ab.delay_cycles[p] = $urandom_range(low, high);
  endfunction

  // Word 0 of every frame on path 0 at A's transmit pins, by frame
  longint unsigned cor_word0_cycle[int];
  bit              cor_tracked;
  int unsigned     cor_word;

  always @(posedge clk_a) begin
    logic [127:0] word;
    word = tx_data[SIDE_A][0];
    if (tx_valid[SIDE_A][0] === 1'b1 && tx_ready[SIDE_A][0] === 1'b1) begin
      if ((!cor_tracked || cor_word + 1 >= FRAME_WORDS) && is_candidate(word)) begin
        cor_tracked = 1'b1;
        cor_word = 0;
        cor_word0_cycle[int'(word[95:80])] = cycle;
      end else if (cor_tracked) begin
        cor_word++;
        if (cor_word >= FRAME_WORDS) cor_tracked = 1'b0;
      end
    end
  end

  // -----------------------------------------------------------------------
  // Settings before the bring-up
  // -----------------------------------------------------------------------

  task automatic setup_corners(string name);
    cor_test = is_corner_test(name);
    if (!cor_test) return;
    cor_formal = name_has(name, "formal");
    cor_frame = FRAME_WORDS * u_line_ab.rate_den / u_line_ab.rate_num;
    void'($value$plusargs("repeats=%d", cor_repeats));
    void'($value$plusargs("races=%d", cor_races));
    if (cor_formal) begin
      // a 32-word buffer takes a guard below 16
      cor_guard = 4;
      slots = 8;
    end

    case (name)
      "top_payload_word0_images", "top_payload_word0_images_formal": begin
        u_client_a.len_min = cor_formal ? 200 : 1000;
        u_client_a.len_max = cor_formal ? 2000 : 9216;
        if (cor_formal) slots = 20;
      end
      "top_common_pause_formal": begin
        cor_guard = 7;
        cor_los_cycles = 1023;
        cor_random_delays(3, 11);
        // the held words stay in the line at r = 1, so B's JC lags by up to
        // 3,000 cycles more than the sent JC history usually covers
        u_mon_ab.jc_history = 512;
      end
      "top_align_time_restart_formal", "top_align_time_rx_srst_formal": cor_random_delays(3, 11);
      "top_auto_held_timeout_formal": begin
        // The dark path must lose lock quickly, so that the report is due
        // within a few frames of the failure
        cor_los_cycles = 12;
        u_line_ab.delay_cycles[0] = 6;
        u_line_ab.delay_cycles[1] = 9;
      end
      default: ;
    endcase
    void'($value$plusargs("guard=%d", cor_guard));

    for (int p = 0; p < NUM_PATHS; p++) u_line_ba.delay_cycles[p] = u_line_ab.delay_cycles[p];
    if (name == "top_auto_held_timeout_formal") begin
      u_line_ba.delay_cycles[0] = 4;
      u_line_ba.delay_cycles[1] = 7;
    end
    fork
      begin
        wait (rst_n_a === 1'b1);
        cor_write_deskew(SIDE_A);
      end
      begin
        wait (rst_n_b === 1'b1);
        cor_write_deskew(SIDE_B);
      end
    join_none
    delays_changed();
    if (up_timeout < 40000) up_timeout = 40000;
    $display("%s: guard %0d, los_cycles %0d, %0d slots, line delays %p and %p", name, cor_guard, cor_los_cycles, slots,
             u_line_ab.delay_cycles, u_line_ba.delay_cycles);
  endtask

  // -----------------------------------------------------------------------
  // Shared steps
  // -----------------------------------------------------------------------

  task automatic cor_warm_up();
    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
  endtask

  // Nothing marked or lost at B since the last counter clear, and no
  // realignment
  task automatic cor_expect_clean(int unsigned lost_before, string what);
    int unsigned marked = u_egress_b.marked - marked_at_clear[SIDE_B];
    $display("%s", sb_ab.summary());
    if (marked != 0 || sb_ab.lost != lost_before)
      fail($sformatf("B: %s: %0d packets marked and %0d lost", what, marked, sb_ab.lost - lost_before));
    expect_counter(SIDE_B, CNT_PKT_ERR, 0, $sformatf("%s: PKT_ERR", what));
    expect_counter(SIDE_B, CNT_HEC_ERR, 0, $sformatf("%s: HEC_ERR", what));
    expect_counter(SIDE_B, CNT_REALIGN, 0, $sformatf("%s: REALIGN", what));
  endtask

  // -----------------------------------------------------------------------
  // Client payload of word 0 copies
  // -----------------------------------------------------------------------

  task automatic test_cor_payload();
    int unsigned lost_before;
    int unsigned packets = cor_formal ? 200 : 120;
    cor_warm_up();
    lost_before = sb_ab.lost;
    run_packets(packets, 400 * packets + 100000);
    final_checks(1'b1);
    cor_expect_clean(lost_before, "word 0 copies in the payload");
    if (sb_ab.good < packets) fail($sformatf("B: %0d packets of word 0 copies came out whole, %0d sent", sb_ab.good,
                                             packets));
  endtask

  // -----------------------------------------------------------------------
  // Every line of A to B pausing at once
  // -----------------------------------------------------------------------

  task automatic test_cor_common_pause();
    int unsigned lost_before;
    cor_warm_up();
    lost_before = sb_ab.lost;
    traffic(1'b1);
    jc_watch = 1'b1;
    for (int i = 0; i < 3; i++) begin
      int unsigned hold = $urandom_range(50, 990);
      wait_cycles(SIDE_A, $urandom_range(2 * cor_frame, 6 * cor_frame));
      u_line_ab.hold_all = 1'b1;
      $display("cycle %0d: every line of A to B holds its words for %0d cycles", cycle, hold);
      wait_cycles(SIDE_B, hold);
      u_line_ab.hold_all = 1'b0;
      wait_cycles(SIDE_B, 8 * cor_frame);
    end
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    for (int p = 0; p < NUM_PATHS; p++) expect_counter(SIDE_B, path_reg(p, PATH_LOS), 0, $sformatf("path %0d LOS", p));
    cor_expect_clean(lost_before, "common pauses");
    final_checks(1'b1);
  endtask

  // -----------------------------------------------------------------------
  // Alignment time after a far-end restart and after a receive reset
  // -----------------------------------------------------------------------

  // B's RX_STATUS, sampled every cycle at the value that a read returns,
  // from the first cycle with every path locked to the first with ALIGNED,
  // after both have been seen low. Reads over the bus take three cycles
  // each, too coarse for a limit of four 16-cycle frames.
  task automatic cor_time_alignment(string what, output int took);
    longint unsigned locked_at = 0;
    longint unsigned aligned_at = 0;
    bit fell = 1'b0;
    int unsigned waited = 0;
    took = -1;
`ifdef BL_GATE_LEVEL
    fail($sformatf("B: %s: the alignment time reads the RTL top's status, which a netlist does not keep", what));
    return;
`else
    while (aligned_at == 0) begin
      @(posedge clk_b);
      waited++;
      if (u_dut_b.rx_status.aligned !== 1'b1 && u_dut_b.rx_status.locked[NUM_PATHS-1:0] !== paths[NUM_PATHS-1:0])
        fell = 1'b1;
      if (fell && u_dut_b.rx_status.locked[NUM_PATHS-1:0] !== paths[NUM_PATHS-1:0]) locked_at = 0;
      else if (fell && locked_at == 0) locked_at = cycle;
      if (fell && u_dut_b.rx_status.aligned === 1'b1) aligned_at = cycle;
      if (waited > up_timeout) begin
        fail($sformatf("B: %s: not aligned after %0d cycles, RX_STATUS %h", what, waited, u_dut_b.rx_status));
        return;
      end
    end
    if (locked_at == 0) begin
      fail($sformatf("B: %s: ALIGNED rose at cycle %0d before every path read locked", what, aligned_at));
      return;
    end
    took = int'(aligned_at - locked_at);
`endif
  endtask

  task automatic test_cor_align_time(bit restart);
    int took[$];
    int worst = 0;
    string what;
    traffic(1'b1);
    wait_ramp_done();
    traffic(1'b0);
    while (u_client_a.busy || u_client_b.busy) @(posedge clk_a);
    sb_ab.unprotect();
    sb_tx_ab.unprotect();

    for (int i = 0; i < int'(cor_repeats); i++) begin
      int cycles;
      if (restart) begin
        int unsigned dark = cor_los_cycles + 232;
        what = $sformatf("far-end restart %0d", i);
        write_ctrl(SIDE_A, 2'b01);
        u_mon_ab.restart(1'b1);
        u_tod_ab.restart_tx();
        cor_random_delays(3, 11);
        wait_cycles(SIDE_A, dark - 3);
        write_ctrl(SIDE_A, 2'b00);
      end else begin
        int unsigned late = $urandom_range(0, NUM_PATHS - 1);
        int unsigned base = $urandom_range(3, 11);
        what = $sformatf("receive reset %0d", i);
        write_ctrl(SIDE_B, 2'b10);
        // B drops every word meanwhile, so the line can start over at its
        // new delays
        for (int p = 0; p < NUM_PATHS; p++) u_line_ab.delay_cycles[p] = base + (p == late ? 12 : 0);
        u_line_ab.flush();
        wait_cycles(SIDE_B, $urandom_range(2, 13));
        write_ctrl(SIDE_B, 2'b00);
      end
      $display("cycle %0d: %s, line delays %p", cycle, what, u_line_ab.delay_cycles);
      cor_time_alignment(what, cycles);
      took.push_back(cycles);
      if (cycles > worst) worst = cycles;
      $display("cycle %0d: B: %s: aligned %0d cycles after every path read locked", cycle, what, cycles);
      if (cycles > int'(4 * cor_frame))
        fail($sformatf("B: %s: aligned %0d cycles after every path read locked, within four frames (%0d) expected",
                       what, cycles, 4 * cor_frame));
      wait_cycles(SIDE_B, 4 * cor_frame);
    end
    $display("alignment after %s: %p cycles, worst %0d, four frames %0d", restart ? "far-end restarts" :
             "receive resets", took, worst, 4 * cor_frame);

    // B's delineation follows the old chain of idle units through the
    // restarts and fails one header check once the new container's first
    // data reaches it, about 2,500 cycles after A is configured. Unprotected
    // packets run until one of them has come out at B, so that this failure
    // falls before the counter clear.
    if (restart) begin
      int unsigned good_before = sb_ab.good;
      int unsigned waited = 0;
      configure(SIDE_A);
      wait_ramp_done();
      traffic(1'b1);
      while (sb_ab.good == good_before) begin
        @(posedge clk_a);
        if (++waited > up_timeout) begin
          fail("no packet of A's new container came out at B");
          break;
        end
      end
      traffic(1'b0);
    end
    recover(restart ? "after the far-end restarts" : "after the receive resets");
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // -----------------------------------------------------------------------
  // One-cycle i_rst_n pulse just after the last ingress beat
  // -----------------------------------------------------------------------

  localparam logic [11:0] STICKY_ADDR[4] = '{
      REG_IRQ_STATUS, REG_PATH_IRQ_STATUS0, REG_PATH_IRQ_STATUS1, REG_PATH_IRQ_STATUS2
  };

  // Every block and path counter and every sticky bit of A at its reset
  // value of zero
  task automatic cor_expect_reset_values(string what);
    logic [31:0] data;
    int unsigned wrong = 0;
    for (logic [11:0] addr = CNT_PKT_IN; addr <= 12'h280; addr += 12'd4) begin
      reg_read(SIDE_A, addr, data);
      if (data !== 32'd0) begin
        fail($sformatf("A: %s: counter at %h reads %0d after the reset", what, addr, data));
        wrong++;
      end
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      for (logic [11:0] offset = PATH_FRAMES_RX; offset <= PATH_REBUILT; offset += 12'd4) begin
        reg_read(SIDE_A, path_reg(p, offset), data);
        if (data !== 32'd0) begin
          fail($sformatf("A: %s: path %0d counter at offset %h reads %0d after the reset", what, p, offset, data));
          wrong++;
        end
      end
    end
    foreach (STICKY_ADDR[i]) begin
      reg_read(SIDE_A, STICKY_ADDR[i], data);
      if (data !== 32'd0) begin
        fail($sformatf("A: %s: sticky register at %h reads %h after the reset", what, STICKY_ADDR[i], data));
        wrong++;
      end
    end
    $display("cycle %0d: A: %s: %0d counters and sticky registers off their reset value", cycle, what, wrong);
  endtask

  task automatic cor_pulse_after_last_beat(int unsigned offset, int unsigned low_cycles);
    string what = $sformatf("pulse of %0d cycles %0d cycles after the last beat", low_cycles, offset);
    int unsigned taken;
    int unsigned waited = 0;

    // Client A stops at the end of the packet it is sending
    traffic(1'b1);
    while (!u_client_a.in_packet) begin
      @(posedge clk_a);
      if (++waited > 50 * cor_frame) begin
        fail("client A sends no packet");
        return;
      end
    end
    taken = u_client_a.good_accepted;
    traffic(1'b0);
    while (u_client_a.good_accepted == taken && u_client_a.busy) @(posedge clk_a);
    if (u_client_a.good_accepted == taken) begin
      fail($sformatf("%s: client A's last packet was not taken", what));
      return;
    end

    repeat (offset) @(posedge clk_a);
    sb_ab.unprotect();
    sb_tx_ab.unprotect();
    sb_ba.unprotect();
    $display("cycle %0d: i_rst_n of A low for %0d cycles, %0d cycles after the edge that took the last beat", cycle,
             low_cycles, offset);
    rst_n_a <= 1'b0;
    ctrl_a <= '0;
    fork
      u_client_a.restart();
    join_none
    repeat (low_cycles) @(posedge clk_a);
    rst_n_a <= 1'b1;
    @(posedge clk_a);
    u_mon_ab.restart();
    u_tod_ab.restart_tx();
    while (u_client_a.restart_req) @(posedge clk_a);

    cor_expect_reset_values(what);

    cor_write_deskew(SIDE_A);
    configure(SIDE_A);
    recover($sformatf("after the %s", what));
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    run_packets(packets_per_phase / 16, 200 * packets_per_phase + 100000);
  endtask

  task automatic test_cor_rst_pulse_counters();
    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);
    for (int unsigned offset = 0; offset <= 10; offset++) cor_pulse_after_last_beat(offset, 1);
    repeat (2) cor_pulse_after_last_beat($urandom_range(0, 10), 2);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // -----------------------------------------------------------------------
  // The timeout of a held number running out in the automatic check
  // -----------------------------------------------------------------------

  // Every number that A opened from message `from` on is sent in REQ in
  // at most resize_timeout frames, however often it was taken over, and
  // ABORT of it follows in the next frame. Gives the frame of the first ABORT of the
  // first number, or -1.
  function automatic int cor_check_numbers(int from, string what, output int unsigned first_count);
    int abort_seq = -1;
    first_count = 0;
    for (int i = from; i < sent_msgs[SIDE_A].size(); i++) begin
      msg_t req = sent_msgs[SIDE_A][i].req;
      int unsigned count = 0;
      int last;
      if (req.mtype != MSG_TYPE_REQ) continue;
      if (i > from && sent_msgs[SIDE_A][i-1].req.mtype == MSG_TYPE_REQ && sent_msgs[SIDE_A][i-1].req.txn == req.txn)
        continue;
      last = i;
      while (last < sent_msgs[SIDE_A].size() && sent_msgs[SIDE_A][last].req.mtype == MSG_TYPE_REQ &&
             sent_msgs[SIDE_A][last].req.txn == req.txn) begin
        count++;
        last++;
      end
      $display("%s: REQ of number %0d in %0d frames from frame %0d", what, req.txn, count, sent_msgs[SIDE_A][i].seq);
      if (count > cor_timeout)
        fail($sformatf("A: %s: REQ of number %0d in %0d frames from frame %0d, at most the timeout of %0d expected",
                       what, req.txn, count, sent_msgs[SIDE_A][i].seq, cor_timeout));
      if (count + 1 < cor_timeout)
        fail($sformatf("A: %s: REQ of number %0d in %0d frames only, with no answer", what, req.txn, count));
      if (last >= sent_msgs[SIDE_A].size()) begin
        fail($sformatf("A: %s: nothing follows REQ of number %0d", what, req.txn));
      end else if (sent_msgs[SIDE_A][last].req.mtype != MSG_TYPE_ABORT || sent_msgs[SIDE_A][last].req.txn != req.txn)
      begin
        fail($sformatf("A: %s: frame %0d after REQ of number %0d carries type %0d number %0d, not its ABORT", what,
                       sent_msgs[SIDE_A][last].seq, req.txn, sent_msgs[SIDE_A][last].req.mtype,
                       sent_msgs[SIDE_A][last].req.txn));
      end else if (abort_seq < 0) begin
        abort_seq = int'(sent_msgs[SIDE_A][last].seq);
        first_count = count;
      end
      i = last - 1;
    end
    return abort_seq;
  endfunction

  // Nothing open at A and both paths of A to B locked at B
  task automatic cor_wait_quiet(string what);
    logic [31:0] status;
    auto_status_reg_t auto_status;
    int unsigned waited = 0;
    int unsigned quiet = 0;
    // After a timeout the far end can still report the healed path for a
    // hold-off, and the decision then retries, so the quiet must last
    // longer than that
    forever begin
      reg_read(SIDE_A, REG_RSZ_STATUS, status);
      read_auto_status(SIDE_A, auto_status);
      if (!status[RSZ_STATUS_BUSY] && status[2:0] != RESULT_BUSY && !auto_status.due && !auto_status.open) begin
        if (quiet > (cor_holdoff + 4) * cor_frame) break;
      end else begin
        quiet = 0;
      end
      if (waited > 300 * cor_frame) begin
        fail($sformatf("A: %s: RSZ_STATUS %h and AUTO_STATUS %h, still busy", what, status, auto_status));
        return;
      end
      wait_cycles(SIDE_A, 16);
      waited += 22;
      quiet += 22;
    end
    wait_rx_locked(SIDE_B, paths, paths, what);
  endtask

  // Path 1 of A to B dark from word 5 of frame `seq`; the automatic
  // request is due at A once B has reported it for the hold-off. Heals the
  // path once it is due and gives the cycle, or 0.
  task automatic cor_fail_until_due(logic [15:0] seq, string what, output longint unsigned due_at);
    int unsigned dues = auto_due_count[SIDE_A];
    int unsigned waited = 0;
    due_at = 0;
    u_line_ab.fail_for_good(1, seq, 5);
    while (auto_due_count[SIDE_A] == dues) begin
      @(posedge clk_a);
      if (++waited > (cor_holdoff + 40) * cor_frame) begin
        fail($sformatf("A: %s: no automatic request due after path 1 failed at frame %0d", what, seq));
        heal_path(SIDE_A, 1);
        return;
      end
    end
    due_at = auto_due_cycle[SIDE_A];
    heal_path(SIDE_A, 1);
  endtask

  // Reads RSZ_STATUS back to back until RESULT shows TIMEOUT, and gives
  // the cycle of that read
  task automatic cor_wait_timeout_result(string what, output longint unsigned at);
    logic [31:0] status;
    int unsigned waited = 0;
    at = 0;
    forever begin
      reg_read(SIDE_A, REG_RSZ_STATUS, status);
      waited += 3;
      if (status[2:0] == RESULT_TIMEOUT) break;
      if (waited > (2 * cor_timeout + 40) * cor_frame) begin
        fail($sformatf("A: %s: RSZ_STATUS %h, no TIMEOUT", what, status));
        return;
      end
    end
    at = cycle;
  endtask

  task automatic test_cor_auto_held_timeout();
    int lambda;
    int unsigned offsets_in_check = 0;
    longint unsigned due_at;
    longint unsigned result_at;
    int start;
    int abort_seq;
    int unsigned count;
    logic [3:0] txn;
    logic [15:0] arg;
    logic [15:0] fail_seq;
    auto_status_reg_t auto_status;

    // Both ends at the timeout, the hold-off after the reset over, the
    // automatic shrink on at A and every answer of B lost on the line
    start_quiet();
    set_resize_timeout(cor_timeout);
    wait_until_seq(SIDE_A, 16'(2 * cor_timeout + 16 + 8));
    auto_set(SIDE_A, 1'b1, cor_holdoff, 256);
    auto_sync(SIDE_A);
    hurt_direction(SIDE_A);
    hurt_direction(SIDE_B);
    u_line_ba.msg_hit_req = 1'b0;
    u_line_ba.msg_hit_rsp = 1'b1;
    u_line_ba.msg_hit_frames = 60000;
    u_line_ba.msg_hit_seq = int'(16'(u_mon_ba.tx_seq[0] + 1));
    wait_side_frames(SIDE_B, 4);

    // Calibration: a failure with nothing open, for the time from the
    // failure frame at A's pins to the decision
    begin
      logic [15:0] seq = 16'(u_mon_ab.tx_seq[0] + 2);
      start = sent_msgs[SIDE_A].size();
      cor_fail_until_due(seq, "calibration", due_at);
      lambda = int'(due_at) - int'(tx_start_cycle(SIDE_A, seq));
      $display("cycle %0d: A: automatic request due %0d cycles after the start of the failure frame", cycle, lambda);
      cor_wait_timeout_result("calibration", result_at);
      cor_wait_quiet("after the calibration");
      wait_cycles(SIDE_A, 6 * cor_frame);
      void'(cor_check_numbers(start, "calibration", count));
    end

    for (int i = 0; i < int'(cor_races); i++) begin
      string what = $sformatf("race %0d", i);
      longint unsigned aim;
      longint unsigned f0_cycle;
      int f0;
      int steps;
      longint unsigned timeout_start;
      int unsigned waited = 0;

      // One cycle more on B to A every second race moves the reports
      // through every phase of A's frame
      if (i > 0 && i % 2 == 0) begin
        for (int p = 0; p < NUM_PATHS; p++) u_line_ba.delay_cycles[p]++;
        lambda++;
        wait_cycles(SIDE_A, 4 * cor_frame);
      end
      cor_wait_quiet(what);
      start = sent_msgs[SIDE_A].size();
      commit_target(SIDE_A, slots - 2, members);
      while (find_request(start, MSG_TYPE_REQ, txn, arg) < 0) begin
        wait_cycles(SIDE_A, 1);
        if (++waited > 8 * cor_frame) begin
          fail($sformatf("A: %s: no REQ after the commit", what));
          return;
        end
      end
      f0 = int'(sent_msgs[SIDE_A][find_request(start, MSG_TYPE_REQ, txn, arg)].seq);
      f0_cycle = tx_start_cycle(SIDE_A, 16'(f0));

      // The timeout falls at the start of frame f0 + 47 or f0 + 48. The
      // decision is aimed at 24 to 8 cycles before the first in even races,
      // and at 8 before to 8 after it in odd ones, in steps of a frame of A
      // and a cycle of the line from B.
      aim = f0_cycle + (cor_timeout - 1) * cor_frame - (i % 2 == 0 ? 24 : 8);
      steps = (int'(aim) - lambda - int'(f0_cycle) + int'(cor_frame) - 1) / int'(cor_frame);
      fail_seq = 16'(f0 + steps);
      cor_fail_until_due(fail_seq, what, due_at);
      if (due_at == 0) return;
      lambda = int'(due_at) - int'(tx_start_cycle(SIDE_A, fail_seq));

      // the pins show the last messages up to a few frames later
      cor_wait_timeout_result(what, result_at);
      cor_wait_quiet(what);
      wait_cycles(SIDE_A, 6 * cor_frame);
      timeout_start = tx_start_cycle(SIDE_A, 16'(f0 + cor_timeout - 1));
      $display("A: %s: REQ %0d from frame %0d, due %0d cycles from the start of frame %0d", what, txn, f0,
               int'(due_at) - int'(timeout_start), f0 + cor_timeout - 1);
      abort_seq = cor_check_numbers(start, what, count);
      if (abort_seq >= 0) begin
        longint unsigned abort_cycle = cor_word0_cycle[abort_seq];
        $display("A: %s: RESULT TIMEOUT read %0d cycles from word 0 of the first ABORT frame", what,
                 int'(result_at) - int'(abort_cycle));
        if (result_at > abort_cycle + cor_frame + 3)
          fail($sformatf("A: %s: RESULT read TIMEOUT at cycle %0d, %0d cycles after ABORT of number %0d left in frame %0d",
                         what, result_at, result_at - abort_cycle, txn, abort_seq));
      end
      read_auto_status(SIDE_A, auto_status);
      if (auto_status.outcome !== 3'(AUTO_TIMEOUT))
        fail($sformatf("A: %s: AUTO_STATUS %h, the automatic request did not end as a timeout", what, auto_status));
      if (auto_status.preempt == 2'(PREEMPT_ABORTED) && count > 0) offsets_in_check++;
    end
    $display("races in which the automatic request took over the number: %0d of %0d", offsets_in_check, cor_races);
    if (offsets_in_check == 0) fail("no automatic request took over a software request's number");
  endtask

  task automatic run_corners(string name, output bit handled);
    handled = cor_test;
    if (!cor_test) return;
    case (name)
      "top_payload_word0_images", "top_payload_word0_images_formal": test_cor_payload();
      "top_common_pause_formal": test_cor_common_pause();
      "top_align_time_restart_formal": test_cor_align_time(1'b1);
      "top_align_time_rx_srst_formal": test_cor_align_time(1'b0);
      "top_rst_pulse_counters", "top_rst_pulse_counters_formal": test_cor_rst_pulse_counters();
      default: test_cor_auto_held_timeout();
    endcase
  endtask

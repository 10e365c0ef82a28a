// Top-level tests of the automatic shrink on path failure, included in tb_top

  `include "tb_top_auto_helpers.svh"

  // Settings of the automatic shrink tests
  bit          auto_test;
  int unsigned auto_holdoff = 8;
  int unsigned auto_slope = 256;
  int unsigned auto_lead = 4;
  int unsigned auto_guard = 16;
  int unsigned auto_los_cycles = 256;
  // longer than the round trip of a message at 8 us of skew, some 16 frames
  int unsigned auto_timeout_frames = 40;
  logic [7:0]  auto_gone;         // paths of A to B out of the test's clean checks

  function automatic bit is_auto_test(string name);
    return name inside {"top_auto_parity_min", "top_auto_parity_fixed", "top_auto_noparity_min",
                        "top_auto_noparity_fixed", "top_auto_short_outage", "top_auto_dark_late_lock",
                        "top_auto_far_rx_reset", "top_auto_window_min", "top_auto_window_relock_min", "top_auto_half_slope",
                        "top_auto_rates_slip",
                        "top_auto_1p", "top_auto_2p", "top_auto_4p", "top_auto_pnr", "top_auto_formal"};
  endfunction

  // The 32-word buffer of the formal build needs a guard of 4 and a short
  // loss-of-signal watchdog before the bring-up commit
  task automatic auto_write_deskew(int side);
    reg_write(side, REG_RX_DESKEW, 32'(auto_guard) | (32'd16 << 8) | (32'd16 << 16));
    reg_write(side, REG_RX_LOS, 32'(auto_los_cycles));
  endtask

  task automatic setup_auto(string name);
    int unsigned rate;
    auto_test = is_auto_test(name);
    if (!auto_test) return;
    void'($value$plusargs("slots_per_path=%d", slots_per_path));
    void'($value$plusargs("holdoff=%d", auto_holdoff));
    void'($value$plusargs("auto_slope=%d", auto_slope));
    void'($value$plusargs("bring_up_slope=%d", bring_up_slope));
    // the reverse direction at a rate of its own
    if ($value$plusargs("rate_num_ba=%d", rate)) u_line_ba.rate_num = rate;
    if ($value$plusargs("rate_den_ba=%d", rate)) u_line_ba.rate_den = rate;

    if (name inside {"top_auto_parity_min", "top_auto_parity_fixed", "top_auto_short_outage", "top_auto_2p"}) begin
      parity_path = NUM_PATHS == 2 ? 1 : $urandom_range(0, NUM_PATHS - 1);
      members = ALL_PATHS & ~(8'd1 << parity_path);
    end
    if (name_has(name, "fixed")) begin
      deskew_fixed = 1'b1;
      ref_member[SIDE_B] = earliest_path(u_line_ab.delay_cycles);
      ref_member[SIDE_A] = earliest_path(u_line_ba.delay_cycles);
      latency_words = skew_cycles + 256 < DESKEW_WORDS - 32 ? skew_cycles + 256 : DESKEW_WORDS - 32;
    end

    // A-3: the latest path of A to B 100 words inside the edge of the window,
    // the others spread below it
    if (name inside {"top_auto_window_min", "top_auto_window_relock_min"}) begin
      for (int p = 0; p < NUM_PATHS; p++)
        u_line_ab.delay_cycles[p] = 40 + (DESKEW_WORDS - 2 * auto_guard - 100) * p / (NUM_PATHS - 1);
    end

    if (DESKEW_WORDS <= 2 * 16) begin
      auto_guard = DESKEW_WORDS / 8;
      auto_los_cycles = 12;
      fork
        begin
          wait (rst_n_a === 1'b1);
          auto_write_deskew(SIDE_A);
        end
        begin
          wait (rst_n_b === 1'b1);
          auto_write_deskew(SIDE_B);
        end
      join_none
    end
    delays_changed();
    if (up_timeout < 40000) up_timeout = 40000;
    $display("%s: parity path %0d, members %b, %0d slots, %s latency, skew %0d cycles, hold-off %0d, r %0d/%0d and %0d/%0d",
             name, parity_path, members, slots, deskew_fixed ? "fixed" : "minimum", skew_cycles, auto_holdoff,
             u_line_ab.rate_num, u_line_ab.rate_den, u_line_ba.rate_num, u_line_ba.rate_den);
  endtask

  // -----------------------------------------------------------------------
  // Helpers
  // -----------------------------------------------------------------------

  // Ramp over, then the automatic shrink on at both ends and the models in
  // step with what is in force
  task automatic auto_warm_up();
    traffic(1'b1);
    jc_watch = 1'b1;
    wait_ramp_done();
    reg_write(SIDE_A, REG_TX_RESIZE, 32'(auto_timeout_frames) | (32'(auto_lead) << 16));
    reg_write(SIDE_B, REG_TX_RESIZE, 32'(auto_timeout_frames) | (32'(auto_lead) << 16));
    fork
      auto_set(SIDE_A, 1'b1, auto_holdoff, auto_slope);
      auto_set(SIDE_B, 1'b1, auto_holdoff, auto_slope);
    join
    auto_sync(SIDE_A);
    auto_sync(SIDE_B);
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);

    // an automatic request waits for the end of the hold-off after the
    // transmit reset, twice the resize timeout and 16 frames
    while (cycle < longint'(2 * auto_timeout_frames + 16 + 2) * frame_cycles) @(posedge clk_a);
    clear_counters();
    reg_write(SIDE_A, REG_IRQ_STATUS, 32'hFFFF_FFFF);
    reg_write(SIDE_B, REG_IRQ_STATUS, 32'hFFFF_FFFF);
    for (int side = 0; side < SIDES; side++) auto_model[side].clear_results();
    check_auto_report(SIDE_A, 8'h00, "clean line");
    check_auto_report(SIDE_B, 8'h00, "clean line");
    if (auto_last_report[SIDE_A].rv !== 1'b1 || auto_last_report[SIDE_A].rdef !== 8'h00)
      fail($sformatf("A: the clean far end reports %h", auto_last_report[SIDE_A]));
    $display("cycle %0d: automatic shrink on, A: %s", cycle, auto_model[SIDE_A].sprint());
  endtask

  // The first REQ or PREQ that A sent in a frame that started at or after `from`
  function automatic int first_request_after(longint unsigned from, output longint unsigned at);
    at = 0;
    for (int i = 0; i < sent_msgs[SIDE_A].size(); i++) begin
      logic [3:0] mtype = sent_msgs[SIDE_A][i].req.mtype;
      int seq = int'(sent_msgs[SIDE_A][i].seq);
      if (!(mtype inside {MSG_TYPE_REQ, 4'd6}) || !u_mon_ab.start_cycle.exists(seq)) continue;
      if (u_mon_ab.start_cycle[seq] < from) continue;
      at = u_mon_ab.start_cycle[seq];
      return i;
    end
    return -1;
  endfunction

  // Path p of A to B lost for good; the automatic shrink must take it out
  // no earlier than the model's hold-off and within the specification's
  // bound, with the target that the model gives. Returns the reaction time
  // from the failure on the line to E.
  task automatic auto_remove(int unsigned p, bit hitless, string what, output longint unsigned reaction,
                             input bit kill = 1'b1);
    int index;
    int request;
    longint unsigned failed_at;
    longint unsigned left_at;
    longint unsigned request_at;
    longint unsigned failed_in_model;
    int unsigned due_before = auto_due_count[SIDE_A];
    int events_before = u_mon_ab.member_events.size();
    int unsigned slots_before = auto_model[SIDE_A].slots_q;
    auto_target_t t;
    real bound;
    real frame_a = auto_model[SIDE_A].frame_cycles;
    real frame_b = auto_model[SIDE_B].frame_cycles;
    real slower = frame_a > frame_b ? frame_a : frame_b;
    logic [31:0] status;
    logic [31:0] now;
    reaction = 0;
    for (int q = 0; q < NUM_PATHS; q++) auto_failed_cycle[SIDE_A][q] = 0;
    if (!hitless) sb_ab.unprotect();
    if (kill) begin
      fail_path(SIDE_A, p, what);
      failed_at = u_line_ab.dead_cycle[p];
    end else begin
      failed_at = cycle;
    end
    // some three times the bound
    wait_path_left(SIDE_A, p, 150 * frame_cycles + up_timeout, what, index, events_before);
    if (index < 0) begin
      auto_show(SIDE_A, what);
      auto_show(SIDE_B, what);
      return;
    end
    // E counts from A's own frame start of E
    left_at = tx_start_cycle(SIDE_A, u_mon_ab.member_events[index].seq);
    reaction = left_at - failed_at;

    // the target and the time the model gives
    if (auto_due_count[SIDE_A] == due_before) begin
      fail($sformatf("%s: path %0d left at cycle %0d, but the model made no target (%s)", what, p, left_at,
                     auto_model[SIDE_A].sprint()));
      return;
    end
    t = auto_due_target[SIDE_A];
    failed_in_model = auto_failed_cycle[SIDE_A][p];
    if (!(t.removed[p] || t.kind == AUTO_TARGET_PARITY && int'(p) == parity_path))
      fail($sformatf("%s: the model's target %p does not remove path %0d", what, t, p));
    if (u_mon_ab.member_events[index].new_mask !== t.members || u_mon_ab.member_events[index].new_par !== t.par)
      fail($sformatf("%s: the line went to members %b parity %h, the model's target is %b and %h", what,
                     u_mon_ab.member_events[index].new_mask, u_mon_ab.member_events[index].new_par, t.members,
                     t.par));

    // the request went out after a full hold-off and without delay
    request = first_request_after(failed_at, request_at);
    if (request < 0) begin
      fail($sformatf("%s: no REQ or PREQ of A after the failure", what));
    end else begin
      msg_t req = sent_msgs[SIDE_A][request].req;
      longint unsigned request_pins = request_at;
      // We time the request at A's own start of the frame that carries it,
      // as E is timed. The transmit FIFO behind that start belongs to D_ab,
      // and at 16-word frames it alone takes about two frames.
      request_at = tx_start_cycle(SIDE_A, sent_msgs[SIDE_A][request].seq);
      $display("cycle %0d: %s: path %0d failed on the line at cycle %0d, in the model at %0d, REQ or PREQ %h in the frame started at %0d (%0d at the pins)",
               cycle, what, p, failed_at, failed_in_model, req, request_at, request_pins);
      if (real'(request_at) + 2.0 * slower < real'(failed_in_model))
        fail($sformatf("%s: A asked at cycle %0d, before the model's hold-off ended at %0d", what, request_at,
                       failed_in_model));
      if (real'(request_at) > real'(failed_in_model) + 22.0 * real'(t.halvings + 1) + 3.0 * slower)
        fail($sformatf("%s: A asked at cycle %0d, the model's hold-off ended at %0d", what, request_at,
                       failed_in_model));
      if (t.kind == AUTO_TARGET_SHRINK && req.arg !== {8'(t.slots), t.members})
        fail($sformatf("%s: REQ %h, the model asks for %0d slots on %b", what, req, t.slots, t.members));
    end

    bound = auto_bound_from_line(SIDE_A, auto_holdoff, auto_lead, OPEN_NONE, t, slots_before);
    $display("cycle %0d: %s: path %0d left at frame %0d, %0d cycles after its failure on the line, bound %.0f (D_ab %.0f, D_ba %.0f)",
             cycle, what, p, u_mon_ab.member_events[index].seq, reaction, bound, auto_latency_max[SIDE_B],
             auto_latency_max[SIDE_A]);
    if (real'(reaction) > bound) fail($sformatf("%s: reaction time %0d cycles above the bound of %.0f", what, reaction,
                                                bound));

    // from E on nothing is lost; the hunt after an errored header may still
    // take the first packet that starts after E, so protection starts one
    // packet later
    if (!hitless) begin
      int unsigned accepted = u_client_a.good_accepted;
      while (u_client_a.good_accepted < accepted + 2) @(posedge clk_a);
      sb_ab.protect_new();
    end

    // what is in force and the status
    wait_cycles(SIDE_A, 3 * frame_cycles);
    reg_read(SIDE_A, REG_RSZ_STATUS, status);
    reg_read(SIDE_A, REG_RSZ_SLOTS, now);
    if (status[2:0] !== RESULT_DONE || status[RSZ_STATUS_BUSY] || !status[RSZ_STATUS_AUTO] ||
        status[15:8] !== t.members || status[23:16] !== t.par || now[14:0] !== 15'(t.slots << 8))
      fail($sformatf("%s: RSZ_STATUS %h RSZ_SLOTS %h, done by the automatic shrink with members %b parity %h at %0d slots expected",
                     what, status, now, t.members, t.par, t.slots));
    expect_auto_status(SIDE_A, bl_pkg::AUTO_DONE, bl_pkg::PREEMPT_NONE, what);
    expect_auto_counters(SIDE_A, what);
    expect_counter(SIDE_A, CNT_RSZ_DONE, auto_model[SIDE_A].done, $sformatf("%s: RSZ_DONE", what));
    if (auto_model[SIDE_A].open) fail($sformatf("%s: the model's request never completed", what));
    auto_gone[p] = 1'b1;
  endtask

  // No automatic action on A: nothing asked for, outcome none, counters zero
  task automatic expect_no_action(longint unsigned since, string what);
    longint unsigned at;
    auto_status_reg_t status;
    if (first_request_after(since, at) >= 0) fail($sformatf("%s: A sent a request at cycle %0d", what, at));
    if (auto_due_count[SIDE_A] != 0) fail($sformatf("%s: the model made a target: %p", what, auto_due_target[SIDE_A]));
    read_auto_status(SIDE_A, status);
    $display("cycle %0d: %s: A: AUTO_STATUS %h, model %s", cycle, what, status, auto_model[SIDE_A].sprint());
    if (status.outcome !== 3'(bl_pkg::AUTO_NONE) || status.due || status.open || status.removed != 0)
      fail($sformatf("%s: A: AUTO_STATUS %h after no action", what, status));
    expect_auto_counters(SIDE_A, what);
    expect_counter(SIDE_A, CNT_RSZ_DONE, 0, $sformatf("%s: RSZ_DONE", what));
  endtask

  // Largest count that the model reached on any path of A
  function automatic int unsigned model_peak(output int unsigned path);
    int unsigned best = 0;
    path = 0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (auto_model[SIDE_A].peak[p] > best) begin
        best = auto_model[SIDE_A].peak[p];
        path = p;
      end
    end
    return best;
  endfunction

  // final_checks without the receive counters at B of the paths in auto_gone
  task automatic auto_final();
    longint unsigned value;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_a.drain();
    u_egress_b.drain();
    for (int side = 0; side < SIDES; side++) begin
      int unsigned good = side == SIDE_A ? u_client_a.good_accepted : u_client_b.good_accepted;
      int unsigned bad = side == SIDE_A ? u_client_a.bad_accepted : u_client_b.bad_accepted;
      longint unsigned out = side == SIDE_A ? u_egress_a.packets : u_egress_b.packets;
      longint unsigned marked = side == SIDE_A ? u_egress_a.marked : u_egress_b.marked;
      expect_counter(side, CNT_PKT_IN, good - good_at_clear[side], "PKT_IN");
      expect_counter(side, CNT_PKT_DROP, bad - bad_at_clear[side], "PKT_DROP");
      expect_counter(side, CNT_PKT_OUT, out - out_at_clear[side], "PKT_OUT");
      expect_counter(side, CNT_PKT_ERR, marked - marked_at_clear[side], "PKT_ERR");
      for (int i = 0; i < CLEAN_COUNTERS; i++) expect_counter(side, CLEAN_COUNTER_ADDR[i], 0, CLEAN_COUNTER_NAME[i]);
      for (int p = 0; p < NUM_PATHS; p++) begin
        bit skip_rx = side == SIDE_B && auto_gone[p];
        read_counter(side, path_reg(p, PATH_FRAMES_TX), value);
        if (value == 0) fail($sformatf("%s: path %0d sent no frame", side_name(side), p));
        if (!skip_rx) begin
          read_counter(side, path_reg(p, PATH_FRAMES_RX), value);
          if (value == 0) fail($sformatf("%s: path %0d received no frame", side_name(side), p));
        end
        for (int i = 0; i < CLEAN_PATH_COUNTERS; i++) begin
          if (skip_rx && !(CLEAN_PATH_COUNTER_OFFSET[i] inside {PATH_TX_UNDERRUN, PATH_TX_STUCK})) continue;
          expect_counter(side, path_reg(p, CLEAN_PATH_COUNTER_OFFSET[i]), 0,
                         $sformatf("path %0d %s", p, CLEAN_PATH_COUNTER_NAME[i]));
        end
      end
    end
    if (sb_ab.good == 0 || sb_ba.good == 0) fail("no packet came through in one direction");
    if (u_mon_ab.frames_checked == 0 || u_mon_ba.frames_checked == 0) fail("no transmit frame was checked");
    if (u_mon_ab.frames_reported == 0 || u_mon_ba.frames_reported == 0) fail("no frame carried a valid report");
    if (jc_samples == 0) fail("RX_JC was never sampled while aligned");
    $display("%s", sb_ab.summary());
    $display("%s", sb_ba.summary());
    $display("%s", sb_tx_ab.summary());
    $display("%s", sb_tx_ba.summary());
    $display("model of A: %s", auto_model[SIDE_A].sprint());
    $display("model of B: %s", auto_model[SIDE_B].sprint());
  endtask

  // A clean phase after the last action, then the end checks. B's decision
  // never acted, and A's counters still agree with its model.
  task automatic auto_clean_end();
    jc_watch = 1'b0;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    for (int side = 0; side < SIDES; side++) begin
      auto_model[side].done = 0;
      auto_model[side].refused = 0;
      auto_model[side].nacked = 0;
      auto_model[side].timeouts = 0;
      auto_model[side].impossible = 0;
      auto_model[side].preempted = 0;
    end
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    check_auto_report(SIDE_A, 8'h00, "clean end");
    auto_final();
    expect_auto_counters(SIDE_A, "clean end");
    expect_auto_counters(SIDE_B, "clean end");
    if (auto_due_count[SIDE_B] != 0) fail("the model of B made a target on a clean direction");
  endtask

  // -----------------------------------------------------------------------
  // Tests
  // -----------------------------------------------------------------------

  // Seven data members and parity at 80 slots: a data member fails for
  // good, then a second, then the parity path. Every step is hitless and
  // the container ends at 68, then 57 slots, then without parity.
  task automatic test_auto_parity_chain();
    int unsigned order[$];
    int unsigned expected_slots[2] = '{68, 57};
    longint unsigned reaction;
    for (int p = 0; p < NUM_PATHS; p++) if (p != parity_path) order.push_back(p);
    order.shuffle();
    auto_warm_up();
    for (int step = 0; step < 3; step++) begin
      int unsigned path = step < 2 ? order[step] : parity_path;
      string what = step < 2 ? $sformatf("data member %0d lost", path) : $sformatf("parity path %0d lost", path);
      logic [31:0] now;
      auto_remove(path, 1'b1, what, reaction);
      reg_read(SIDE_A, REG_RSZ_SLOTS, now);
      if (now[14:0] !== 15'(expected_slots[step < 2 ? step : 1] << 8))
        fail($sformatf("%s: RSZ_SLOTS %h, %0d slots expected", what, now, expected_slots[step < 2 ? step : 1]));
      if (u_egress_b.marked != marked_at_clear[SIDE_B])
        fail($sformatf("%s: %0d packets left marked", what, u_egress_b.marked - marked_at_clear[SIDE_B]));
      expect_counter(SIDE_B, CNT_PAR_UNREC, 0, $sformatf("%s: PAR_UNREC", what));
      expect_counter(SIDE_B, CNT_REALIGN, 0, $sformatf("%s: REALIGN", what));
    end
    if (auto_model[SIDE_A].parity !== '0) fail("the parity is still in force in the model");
    auto_clean_end();
  endtask

  // Eight data members and no parity: the packets that touched the failed
  // member before E are lost or marked, none after, within the bound
  task automatic test_auto_noparity();
    int unsigned victim = $urandom_range(0, NUM_PATHS - 1);
    longint unsigned reaction;
    auto_warm_up();
    auto_remove(victim, 1'b0, $sformatf("member %0d lost", victim), reaction);
    $display("reaction time: %0d cycles (%.1f frames) from the failure on the line to E", reaction,
             real'(reaction) / auto_model[SIDE_A].frame_cycles);
    auto_clean_end();
  endtask

  // Outages shorter than the hold-off, with parity: no action, nothing
  // lost or marked
  task automatic test_auto_short_outage();
    int unsigned victims[$];
    int unsigned peak_path;
    int unsigned peak;
    longint unsigned since;
    for (int p = 0; p < NUM_PATHS; p++) if (p != parity_path) victims.push_back(p);
    victims.shuffle();
    victims = '{victims[0], parity_path, victims[1]};
    auto_warm_up();
    since = cycle;
    foreach (victims[i]) begin
      int unsigned words = $urandom_range(FRAME_WORDS / 2, FRAME_WORDS);
      par_dark(victims[i], words, $sformatf("outage %0d of path %0d", i, victims[i]));
      wait_cycles(SIDE_A, u_line_ba.max_delay() + 4 * frame_cycles);
    end
    peak = model_peak(peak_path);
    $display("cycle %0d: highest count in the model %0d on path %0d, hold-off %0d", cycle, peak, peak_path,
             auto_holdoff);
    if (peak >= auto_holdoff) fail($sformatf("the outages reached the hold-off in the model (%0d on path %0d)", peak,
                                             peak_path));
    if (peak < 2) fail("the outages showed in no report");
    if (u_egress_b.marked != marked_at_clear[SIDE_B])
      fail($sformatf("%0d packets left marked", u_egress_b.marked - marked_at_clear[SIDE_B]));
    expect_no_action(since, "outages shorter than the hold-off");
    auto_clean_end();
  endtask

  // A-1: the forward line dark for many frames, then every path back but
  // one, which locks after the alignment timeout. The aligned reports that
  // name it stay below the hold-off, so nothing is removed.
  task automatic test_auto_dark_late_lock();
    int unsigned late = $urandom_range(0, NUM_PATHS - 1);
    int unsigned peak_path;
    int unsigned peak;
    longint unsigned since;
    logic [31:0] status;
    int unsigned waited = 0;
    auto_warm_up();
    since = cycle;
    sb_ab.unprotect();
    darken(SIDE_A, 1'b1);
    $display("cycle %0d: A to B dark", cycle);
    wait_cycles(SIDE_A, 60 * frame_cycles);
    u_line_ab.los[late] = 1'b1;
    darken(SIDE_A, 1'b0);
    $display("cycle %0d: A to B back but path %0d", cycle, late);

    // B aligns without the late path after the alignment timeout
    do begin
      wait_cycles(SIDE_B, 64);
      waited += 64;
      reg_read(SIDE_B, REG_RX_STATUS, status);
    end while (!(status[RX_STATUS_ALIGNED] && status[7:0] == (paths & ~(8'd1 << late))) && waited < up_timeout);
    $display("cycle %0d: B: RX_STATUS %h", cycle, status);
    if (!status[RX_STATUS_ALIGNED] || status[7:0] != (paths & ~(8'd1 << late)))
      fail($sformatf("B never aligned on every path but the late path %0d: RX_STATUS %h", late, status));

    // a frame of aligned reports, then the late path comes back and relocks
    wait_cycles(SIDE_B, frame_cycles);
    u_line_ab.los[late] = 1'b0;
    $display("cycle %0d: path %0d of A to B back", cycle, late);
    recover("after the dark line");
    wait_cycles(SIDE_A, u_line_ba.max_delay() + 4 * frame_cycles);
    peak = model_peak(peak_path);
    $display("cycle %0d: highest count in the model %0d on path %0d, %0d reports set aside", cycle, peak, peak_path,
             auto_model[SIDE_A].set_asides);
    if (peak >= auto_holdoff) fail($sformatf("the late lock reached the hold-off in the model (%0d on path %0d)",
                                             peak, peak_path));
    if (auto_model[SIDE_A].peak[late] == 0) fail($sformatf("no aligned report named the late path %0d", late));
    expect_no_action(since, "dark line and a late lock");
    auto_clean_end();
  endtask

  // A-1: B's receiver reset while a path of A to B relocks after a slip
  task automatic test_auto_far_rx_reset();
    int unsigned victim = latest_path(u_line_ab.delay_cycles);
    int unsigned peak_path;
    int unsigned peak;
    longint unsigned since;
    auto_warm_up();
    since = cycle;
    sb_ab.unprotect();
    u_line_ab.slip_seq = int'(16'(u_mon_ab.tx_seq[victim] + 2));
    u_line_ab.slip_word = $urandom_range(2, FRAME_WORDS - 8);
    u_line_ab.slip_words = $urandom_range(1, 8);
    u_line_ab.slip_path = victim;
    $display("cycle %0d: path %0d of A to B slips %0d words at word %0d of frame %0d", cycle, victim,
             u_line_ab.slip_words, u_line_ab.slip_word, u_line_ab.slip_seq);
    wait_cycles(SIDE_A, u_line_ab.max_delay() + 5 * frame_cycles);
    u_line_ab.slip_path = -1;
    traffic(1'b1);
    write_ctrl(SIDE_B, 2'b10);
    auto_model[SIDE_B].reset();
    $display("cycle %0d: receive reset of B set while path %0d relocks", cycle, victim);
    wait_cycles(SIDE_B, 200);
    write_ctrl(SIDE_B, 2'b00);
    $display("cycle %0d: receive reset of B cleared", cycle);
    recover("after the receive reset of B");
    wait_cycles(SIDE_A, u_line_ba.max_delay() + 4 * frame_cycles);
    peak = model_peak(peak_path);
    $display("cycle %0d: highest count in the model %0d on path %0d", cycle, peak, peak_path);
    if (peak >= auto_holdoff) fail($sformatf("the slip reached the hold-off in the model (%0d on path %0d)", peak,
                                             peak_path));
    expect_no_action(since, "far receive reset in a relock");
    auto_clean_end();
  endtask

  // A-3: minimum latency, the latest member of A to B pushed one word past
  // what the window can hold. It is alarmed and removed automatically, and
  // the earliest member stays inside the window and a member. The push is
  // a pause of 101 cycles on the line, so the skew grows through the edge
  // of the window while R runs, or with `relock` a loss of signal, after
  // which the path locks again one word past the window.
  task automatic test_auto_window(bit relock);
    int unsigned late = latest_path(u_line_ab.delay_cycles);
    int unsigned early = earliest_path(u_line_ab.delay_cycles);
    longint unsigned reaction;
    longint unsigned value;
    logic [31:0] status;
    logic [31:0] skew;
    int unsigned excess = 1;
    int unsigned push;
    void'($value$plusargs("window_excess=%d", excess));
    auto_warm_up();
    sb_ab.unprotect();
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS0, 32'hFFFF_FFFF);

    // the push from the skew that B reads, so that the words of the paths'
    // transmit phases count too
    reg_read(SIDE_B, path_reg(late, PATH_SKEW), skew);
    push = DESKEW_WORDS - 2 * auto_guard + excess - skew[15:0];
    if (relock) begin
      u_line_ab.los[late] = 1'b1;
      wait_cycles(SIDE_A, 2 * frame_cycles);
      u_line_ab.delay_cycles[late] += push;
      u_line_ab.los[late] = 1'b0;
    end else begin
      u_line_ab.delay_cycles[late] += push;
    end
    $display("cycle %0d: path %0d of A to B pushed by %0d from a SKEW of %0d words, %0d past the window of %0d",
             cycle, late, push, skew[15:0], excess, DESKEW_WORDS - 2 * auto_guard);
    auto_remove(late, 1'b0, $sformatf("path %0d past the window", late), reaction, 1'b0);
    read_counter(SIDE_B, path_reg(late, PATH_OUT_OF_RANGE), value);
    if (value == 0) fail($sformatf("B: path %0d left the window and OUT_OF_RANGE reads 0", late));

    // the late path stays a standby outside the window, nothing else moves
    wait_cycles(SIDE_A, 3 * auto_holdoff * frame_cycles);
    show_path(late, "after the removal");
    show_path(early, "after the removal");
    reg_read(SIDE_B, REG_RX_STATUS, status);
    $display("cycle %0d: B: RX_STATUS %h", cycle, status);
    if (!status[early] || !status[8+early] || !status[16+early])
      fail($sformatf("B: the earliest path %0d is not locked, in the window and valid: RX_STATUS %h", early, status));
    expect_counter(SIDE_B, path_reg(early, PATH_OUT_OF_RANGE), 0, $sformatf("path %0d OUT_OF_RANGE", early));
    reg_read(SIDE_A, REG_RSZ_STATUS, status);
    if (!status[8+early] || status[15:8] !== (ALL_PATHS & ~(8'd1 << late)))
      fail($sformatf("A: RSZ_STATUS %h, members without path %0d expected", status, late));
    expect_counter(SIDE_A, CNT_AUTO_DONE, 1, "AUTO_DONE");
    auto_clean_end();
  endtask

  // A-5: at r = 0.7 one slot per frame fails the slope check, so the
  // automatic shrink ramps at half a slot per frame
  task automatic test_auto_half_slope();
    int unsigned victim = $urandom_range(0, NUM_PATHS - 1);
    longint unsigned reaction;
    logic [14:0] seen[$];
    bit halves = 0;
    auto_warm_up();
    fork
      auto_remove(victim, 1'b0, $sformatf("member %0d lost at r = 0.7", victim), reaction);
      begin
        logic [31:0] now;
        for (int i = 0; i < 400; i++) begin
          reg_read(SIDE_A, REG_RSZ_SLOTS, now);
          if (seen.size() == 0 || seen[$] != now[14:0]) seen.push_back(now[14:0]);
          if (u_line_ab.dead[victim] && auto_model[SIDE_A].done > 0) break;
          wait_cycles(SIDE_A, frame_cycles / 2);
        end
      end
    join
    foreach (seen[i]) begin
      if (seen[i][6:0] != 0) fail($sformatf("RSZ_SLOTS %h is not on the grid of half a slot", seen[i]));
      if (seen[i][7:0] == 8'h80) halves = 1;
    end
    $display("slots in force during the shrink: %p", seen);
    if (!halves) fail("the automatic ramp never showed half a slot");
    if (auto_due_target[SIDE_A].slope != 128 || auto_due_target[SIDE_A].halvings != 1)
      fail($sformatf("the model's slope at r = 0.7 is %0d", auto_due_target[SIDE_A].slope));
    auto_clean_end();
  endtask

  // A-6: forward r = 0.6, reverse r = 1, a word slip on a member that keeps
  // it invalid for fewer judged frames than the hold-off: the faster reports
  // repeat the RT, so nothing is removed
  task automatic test_auto_rates_slip();
    int unsigned victim = latest_path(u_line_ab.delay_cycles);
    int unsigned peak_path;
    int unsigned peak;
    longint unsigned since;
    auto_warm_up();
    since = cycle;
    sb_ab.unprotect();
    u_line_ab.slip_seq = int'(16'(u_mon_ab.tx_seq[victim] + 2));
    u_line_ab.slip_word = $urandom_range(2, FRAME_WORDS - 8);
    u_line_ab.slip_words = $urandom_range(1, 8);
    u_line_ab.slip_path = victim;
    $display("cycle %0d: path %0d of A to B slips %0d words at word %0d of frame %0d", cycle, victim,
             u_line_ab.slip_words, u_line_ab.slip_word, u_line_ab.slip_seq);
    wait_cycles(SIDE_A, u_line_ab.max_delay() + 12 * frame_cycles);
    u_line_ab.slip_path = -1;
    recover("after the slip");
    wait_cycles(SIDE_A, u_line_ba.max_delay() + 4 * frame_cycles);
    peak = model_peak(peak_path);
    $display("cycle %0d: highest count in the model %0d on path %0d, %0d reports handed on, %0d taken", cycle, peak,
             peak_path, auto_model[SIDE_A].reports, auto_model[SIDE_A].taken);
    if (peak >= auto_holdoff) fail($sformatf("the slip reached the hold-off in the model (%0d on path %0d)", peak,
                                             peak_path));
    if (auto_model[SIDE_A].peak[victim] < 3) fail($sformatf("the slip showed in %0d reports only",
                                                            auto_model[SIDE_A].peak[victim]));
    if (auto_model[SIDE_A].reports < auto_model[SIDE_A].taken * 3 / 2)
      fail("the reverse direction sent no more reports than frames were judged");
    expect_no_action(since, "slip at different rates");
    auto_clean_end();
  endtask

  // One path: the only member failed for good sets every data member in
  // each report, so nothing is ever done
  task automatic test_auto_one_path();
    longint unsigned since;
    logic [31:0] sticky;
    auto_warm_up();
    since = cycle;
    sb_ab.unprotect();
    fail_path(SIDE_A, 0, "the only path lost");
    wait_cycles(SIDE_A, u_line_ab.max_delay() + 4 * auto_holdoff * frame_cycles);
    expect_no_action(since, "the only path lost");
    reg_read(SIDE_A, REG_IRQ_STATUS, sticky);
    $display("cycle %0d: A: IRQ_STATUS %h, model %s", cycle, sticky, auto_model[SIDE_A].sprint());
    heal_path(SIDE_A, 0);
    recover("after the only path came back");
    auto_clean_end();
  endtask

  // Two paths, one data member and parity: the data member failed for good
  // is set aside in every report and never removed (hitless with parity);
  // back again, then the parity path failed for good is removed
  task automatic test_auto_two_paths();
    longint unsigned since;
    longint unsigned reaction;
    auto_status_reg_t status;
    logic [31:0] sticky;
    int unsigned data_path = parity_path == 0 ? 1 : 0;
    auto_warm_up();
    since = cycle;
    fail_path(SIDE_A, data_path, "the data member lost");
    wait_cycles(SIDE_A, u_line_ab.max_delay() + 3 * auto_holdoff * frame_cycles);
    read_auto_status(SIDE_A, status);
    reg_read(SIDE_A, REG_IRQ_STATUS, sticky);
    $display("cycle %0d: A: AUTO_STATUS %h IRQ_STATUS %h, model %s", cycle, status, sticky,
             auto_model[SIDE_A].sprint());
    if (auto_model[SIDE_A].set_asides < auto_holdoff) fail("the model set aside fewer reports than the hold-off");
    if (!status.set_aside || !sticky[IRQ_AUTO_ALL_FAILED])
      fail($sformatf("A: AUTO_STATUS %h IRQ_STATUS %h, the reports naming the only data member are not set aside",
                     status, sticky));
    expect_no_action(since, "the only data member lost");
    if (u_egress_b.marked != marked_at_clear[SIDE_B])
      fail($sformatf("%0d packets left marked with parity in force", u_egress_b.marked - marked_at_clear[SIDE_B]));
    heal_path(SIDE_A, data_path);
    wait_path_back(data_path, "the data member back");
    clear_counters();
    auto_remove(parity_path, 1'b1, "the parity path lost", reaction);
    read_auto_status(SIDE_A, status);
    if (!status.par_removed || status.removed != 0) fail($sformatf("A: AUTO_STATUS %h after the parity removal", status));
    auto_clean_end();
  endtask

  // One member lost for good in the 4-path, layout and formal builds
  task automatic test_auto_small();
    int unsigned victim = $urandom_range(0, NUM_PATHS - 1);
    longint unsigned reaction;
    auto_warm_up();
    auto_remove(victim, 1'b0, $sformatf("member %0d lost", victim), reaction);
    auto_clean_end();
  endtask

  task automatic run_auto(string name, output bit handled);
    handled = auto_test;
    if (!auto_test) return;
    case (name)
      "top_auto_parity_min", "top_auto_parity_fixed": test_auto_parity_chain();
      "top_auto_noparity_min", "top_auto_noparity_fixed": test_auto_noparity();
      "top_auto_short_outage": test_auto_short_outage();
      "top_auto_dark_late_lock": test_auto_dark_late_lock();
      "top_auto_far_rx_reset": test_auto_far_rx_reset();
      "top_auto_window_min": test_auto_window(1'b0);
      "top_auto_window_relock_min": test_auto_window(1'b1);
      "top_auto_half_slope": test_auto_half_slope();
      "top_auto_rates_slip": test_auto_rates_slip();
      "top_auto_1p": test_auto_one_path();
      "top_auto_2p": test_auto_two_paths();
      default: test_auto_small();
    endcase
  endtask

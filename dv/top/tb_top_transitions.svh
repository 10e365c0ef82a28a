// Top-level tests of path rejoins, restarts, sequence jumps in a resize and a commit at an automatic completion
// (transitions)

  bit          trans_test;
  int unsigned trans_rejoins = 35;
  int unsigned trans_zero_frames = 150;
  int unsigned trans_restart_slots;
  int unsigned trans_race_lead = 6;
  int unsigned trans_los_cycles = 256;

  // Sequence jumps in a resize: line delays of the loop by path, the jump,
  // the ramp and the frames checked after the realignment
  int unsigned jump_delays[8] = '{106, 132, 148, 64, 48, 62, 128, 120};
  int unsigned jump_delays_formal[2] = '{53, 46};
  int unsigned jump_frames = 1778;
  int unsigned jump_slope = 64;
  int unsigned jump_steps_before = 8;
  int unsigned jump_valid_frames = 16;

  function automatic bit is_trans_test(string name);
    return name inside {"top_tx_rejoin_repeat", "top_restart_zero_slots_cut", "top_restart_zero_slots_cut_formal",
                        "top_restart_pause_cut", "top_restart_bringup_rate", "top_restart_bringup_rate_formal",
                        "top_auto_commit_race", "top_restart_loop_cut", "top_restart_loop_bringup_rate",
                        "top_restart_loop_bringup_rate_formal", "top_loop_seq_jump_resize",
                        "top_loop_seq_jump_resize_formal"};
  endfunction

  task automatic setup_transitions(string name);
    trans_test = is_trans_test(name);
    if (!trans_test) return;
    void'($value$plusargs("rejoins=%d", trans_rejoins));
    void'($value$plusargs("zero_frames=%d", trans_zero_frames));
    trans_restart_slots = slots;
    case (name)
      "top_tx_rejoin_repeat": begin
        members = 8'h01;
        slots = 1;
        for (int side = 0; side < SIDES; side++) client_settings(side, 64, 1500, 8, 5);
      end
      "top_restart_loop_cut": loop_a();
      "top_loop_seq_jump_resize", "top_loop_seq_jump_resize_formal": begin
        loop_a();
        for (int p = 0; p < NUM_PATHS; p++) begin
          u_line_ba.delay_cycles[p] = DESKEW_WORDS <= 32 ? jump_delays_formal[p % 2] : jump_delays[p % 8];
          u_line_ab.delay_cycles[p] = u_line_ba.delay_cycles[p];
        end
        delays_changed();
      end
      "top_restart_bringup_rate", "top_restart_bringup_rate_formal", "top_restart_loop_bringup_rate",
      "top_restart_loop_bringup_rate_formal": begin
        if (name_has(name, "loop")) loop_a();
        // half the largest container that the build carries at the reset capacity
        trans_restart_slots = NUM_PATHS * 168 / 16 > MAX_SLOTS ? MAX_SLOTS / 2 : NUM_PATHS * 168 / 32;
      end
      default: ;
    endcase

    // The 32-word buffer of the formal build needs a guard of 4 and a short
    // loss-of-signal watchdog before the bring-up commit
    if (DESKEW_WORDS <= 2 * 16) begin
      trans_los_cycles = 12;
      fork
        begin
          wait (rst_n_a === 1'b1);
          trans_write_deskew(SIDE_A);
        end
        begin
          wait (rst_n_b === 1'b1);
          trans_write_deskew(SIDE_B);
        end
      join_none
    end
    if (up_timeout < 40000) up_timeout = 40000;
    $display("%s: members %b of paths %b, %0d slots, frame %0d cycles", name, members, paths, slots, frame_cycles);
  endtask

  task automatic trans_write_deskew(int side);
    reg_write(side, REG_RX_DESKEW, 32'(DESKEW_WORDS / 8) | (32'd16 << 8) | (32'd16 << 16));
    reg_write(side, REG_RX_LOS, 32'(trans_los_cycles));
  endtask

  // -----------------------------------------------------------------------
  // Frame positions at A's transmit pins
  // -----------------------------------------------------------------------

  // Position of each path in A's frame stream, {sequence, word}, taken from
  // the words that move. A path that was quiet takes a new frame start from
  // its first word.
  localparam int unsigned TRANS_POS_WRAP = 65536 * FRAME_WORDS;

  bit              trans_tracked[NUM_PATHS];
  int unsigned     trans_pos[NUM_PATHS];
  bit              trans_moved_last[NUM_PATHS];
  int              trans_spread;          // largest spread since the last clear
  longint unsigned trans_spread_cycle;
  logic [7:0]      trans_spread_paths;

  // Frames of A's path 0 since the last transmit restart: sequence number,
  // Cm and member mask of each, from its own JC copy
  logic [15:0]     trans_frame_seq[$];
  jc_t             trans_frame_jc[$];
  bit              trans_word0_seen;
  logic [127:0]    trans_word0;

  function automatic void trans_clear_spread();
    trans_spread = 0;
    trans_spread_cycle = 0;
    trans_spread_paths = '0;
  endfunction

  function automatic void trans_sample_tx();
    int lowest = 0;
    int highest = 0;
    logic [7:0] moving = '0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      logic [127:0] word = tx_data[SIDE_A][p];
      bit moved = tx_valid[SIDE_A][p] === 1'b1 && tx_ready[SIDE_A][p] === 1'b1;
      if (moved) begin
        int unsigned index = trans_pos[p] % FRAME_WORDS;
        if ((!trans_tracked[p] || !trans_moved_last[p] || index + 1 >= FRAME_WORDS) && is_candidate(word)) begin
          trans_tracked[p] = 1'b1;
          trans_pos[p] = int'(word[95:80]) * FRAME_WORDS;
        end else if (trans_tracked[p]) begin
          trans_pos[p] = (trans_pos[p] + 1) % TRANS_POS_WRAP;
        end
        if (trans_tracked[p]) moving[p] = 1'b1;

        // JC of each frame of path 0
        if (p == 0 && trans_tracked[p]) begin
          if (trans_pos[p] % FRAME_WORDS == 0) begin
            trans_word0 = word;
            trans_word0_seen = 1'b1;
          end else if (trans_pos[p] % FRAME_WORDS == 1 && trans_word0_seen) begin
            oh_info_t info = parse_overhead(trans_word0, word);
            trans_frame_seq.push_back(info.seq);
            trans_frame_jc.push_back(info.jc_rep);
            trans_word0_seen = 1'b0;
          end
        end
      end
      trans_moved_last[p] = moved;
    end

    // spread of the rows offered in this cycle, against path 0
    if (!moving[0]) return;
    for (int p = 1; p < NUM_PATHS; p++) begin
      int offset;
      if (!moving[p]) continue;
      offset = int'((trans_pos[p] + TRANS_POS_WRAP - trans_pos[0]) % TRANS_POS_WRAP);
      if (offset >= int'(TRANS_POS_WRAP / 2)) offset -= int'(TRANS_POS_WRAP);
      if (offset < lowest) lowest = offset;
      if (offset > highest) highest = offset;
    end
    if (highest - lowest > trans_spread) begin
      trans_spread = highest - lowest;
      trans_spread_cycle = cycle;
      trans_spread_paths = moving;
    end
  endfunction

  // Started by the test, so that the other tests keep their random seeds
  task automatic trans_watch_tx();
    forever begin
      @(posedge clk_a);
      trans_sample_tx();
    end
  endtask

  // -----------------------------------------------------------------------
  // Repeated rejoins of standby paths
  // -----------------------------------------------------------------------

  // Path 0 alone carries the container at one slot. The standby paths 1 to
  // 7 are disabled and enabled again in turn, each time with a commit, and
  // every rejoin must leave the rows in step with path 0.
  task automatic test_tx_rejoin_repeat();
    longint unsigned underruns[NUM_PATHS];
    longint unsigned stuck[NUM_PATHS];
    int worst = 0;
    int first_bad = -1;
    bit underran = 1'b0;
    bit dropped = 1'b0;
    fork
      trans_watch_tx();
    join_none
    traffic(1'b1);
    wait_ramp_done();
    clear_counters();
    trans_clear_spread();
    wait_tx_frames(2);
    if (trans_spread != 0)
      fail($sformatf("A: the rows on the pins are %0d words apart before any rejoin", trans_spread));

    for (int round = 0; round < int'(trans_rejoins); round++) begin
      int unsigned p = 1 + round % (NUM_PATHS - 1);
      reg_write(SIDE_A, REG_TX_PATHS, 32'(paths & ~(8'd1 << p)) | (32'(members) << 8));
      reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
      wait_tx_frames(3);
      trans_clear_spread();
      reg_write(SIDE_A, REG_TX_PATHS, 32'(paths) | (32'(members) << 8));
      reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
      wait_tx_frames(4);

      for (int q = 0; q < NUM_PATHS; q++) begin
        read_counter(SIDE_A, path_reg(q, PATH_TX_UNDERRUN), underruns[q]);
        read_counter(SIDE_A, path_reg(q, PATH_TX_STUCK), stuck[q]);
      end
      $display("%s", $sformatf({"cycle %0d: rejoin %0d of path %0d: rows up to %0d words apart on the pins ",
                                "(cycle %0d, paths %b), TX_UNDERRUN %p, TX_STUCK %p"}, cycle, round + 1, p,
                               trans_spread, trans_spread_cycle, trans_spread_paths, underruns, stuck));
      if (trans_spread > worst) worst = trans_spread;
      if (trans_spread > 1 && first_bad < 0) begin
        first_bad = round + 1;
        fail($sformatf({"A: after rejoin %0d (path %0d) the rows offered in one cycle are %0d words apart ",
                        "at cycle %0d, at most 1 expected"}, round + 1, p, trans_spread, trans_spread_cycle));
      end
      foreach (underruns[q]) begin
        if (underruns[q] != 0 && !underran) begin
          underran = 1'b1;
          fail($sformatf("A: TX_UNDERRUN of path %0d reads %0d after rejoin %0d", q, underruns[q], round + 1));
        end
        if (stuck[q] != 0 && !dropped) begin
          dropped = 1'b1;
          fail($sformatf("A: TX_STUCK of path %0d reads %0d after rejoin %0d, with every line pulling", q, stuck[q],
                         round + 1));
        end
      end
    end
    $display("after %0d rejoins: largest spread %0d words, first over one word at rejoin %0d", trans_rejoins, worst,
             first_bad);

    // B saw the standby paths stop, which a clean run must not show
    recover("after the rejoins");
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // -----------------------------------------------------------------------
  // Far-end transmit restarts
  // -----------------------------------------------------------------------

  // Frames that B's path 0 received since the last restart of A, with the
  // JC of each. A path quiet for eight cycles hunts for word 0 again.
  logic [15:0]     trans_rx_seq[$];
  jc_t             trans_rx_jc[$];
  bit              trans_rx_tracked;
  int unsigned     trans_rx_word;
  int unsigned     trans_rx_idle;
  logic [127:0]    trans_rx_word0;
  // Frames of the old container can still be in flight after a restart, so
  // the list starts at this frame, or at once for -1
  int              trans_rx_from = -1;

  task automatic trans_watch_rx();
    forever begin
      @(posedge clk_b);
      if (rx_valid[SIDE_B][0] !== 1'b1) begin
        if (++trans_rx_idle >= 8) trans_rx_tracked = 1'b0;
        continue;
      end
      trans_rx_idle = 0;
      if ((!trans_rx_tracked || trans_rx_word + 1 >= FRAME_WORDS) && is_candidate(rx_data[SIDE_B][0])) begin
        trans_rx_tracked = 1'b1;
        trans_rx_word = 0;
        trans_rx_word0 = rx_data[SIDE_B][0];
      end else if (trans_rx_tracked) begin
        trans_rx_word++;
        if (trans_rx_word == 1) begin
          oh_info_t info = parse_overhead(trans_rx_word0, rx_data[SIDE_B][0]);
          if (trans_rx_from >= 0 && info.seq == 16'(trans_rx_from)) trans_rx_from = -1;
          if (trans_rx_from < 0) begin
            trans_rx_seq.push_back(info.seq);
            trans_rx_jc.push_back(info.jc_rep);
          end
        end
        if (trans_rx_word >= FRAME_WORDS) trans_rx_tracked = 1'b0;
      end
    end
  endtask

  // Leading frames of a list that carry no member and a Cm of zero, and
  // whether a frame with members follows them
  function automatic int unsigned zero_run(const ref jc_t list[$], output bit ended);
    zero_run = 0;
    ended = 1'b0;
    foreach (list[i]) begin
      if (list[i].mask != '0 || list[i].cm != '0) begin
        ended = 1'b1;
        break;
      end
      zero_run++;
    end
  endfunction

  // Frame at which the members appear after a bring-up commit in the first
  // cycle after the transmit reset, measured at the first restart
  int trans_first_member_frame = -1;

  // A's transmitter restarts: its lines stop for `hold` cycles in the
  // transmit reset, then it sends zero-slot frames from sequence number 0
  // until the bring-up commit of `new_slots`, which is written when word 1
  // of frame `commit_frame` passes the pins (at once for 0). With `shown`
  // at zero or more, every line of A to B stays dark until `shown` frames
  // are left before the first frame with members, so that B receives
  // exactly that many zero-slot frames. Returns the zero-slot frames that
  // B received.
  task automatic restart_a(int unsigned hold, int unsigned commit_frame, int unsigned new_slots, int shown,
                           output int unsigned zero_frames, input int last_word = -1);
    int unsigned waited = 0;
    int unsigned sent_zero;
    bit ended = 1'b0;
    int light_after = -1;
    sb_ab.unprotect();
    sb_tx_ab.unprotect();
    if (shown >= 0 && trans_first_member_frame >= 0) begin
      light_after = trans_first_member_frame - shown - 1;
      u_line_ab.dark = 1'b1;
    end

    // At r = 1 the reset can be aimed at a word: the write that sets it,
    // issued at an edge, ends its access phase two edges later, and path 0
    // moves one more word before its valid falls
    if (last_word >= 0) begin
      do @(negedge clk_a);
      while (!trans_tracked[0] || trans_pos[0] % FRAME_WORDS != (last_word + 2 * FRAME_WORDS - 3) % FRAME_WORDS);
      @(posedge clk_a);
    end
    write_ctrl(SIDE_A, 2'b01);
    traffic(1'b0);
    u_client_a.restart();
    u_mon_ab.restart(1'b1);
    u_tod_ab.restart_tx();
    trans_frame_seq.delete();
    trans_frame_jc.delete();
    trans_rx_seq.delete();
    trans_rx_jc.delete();
    trans_rx_from = light_after + 1;
    wait_cycles(SIDE_A, hold);
    if (last_word >= 0) $display("cycle %0d: the transmit reset of A cut its frames after word %0d of path 0", cycle,
                                 trans_pos[0] % FRAME_WORDS);
    if (light_after < 0) u_line_ab.dark = 1'b0;
    write_ctrl(SIDE_A, 2'b00);
    sb_tx_ab.protect_new();
    reg_write(SIDE_A, REG_TX_CONT, 32'(new_slots) | (32'(bring_up_slope) << 16));

    // the commit goes out as word 1 of the chosen frame passes
    while (commit_frame > 0 && !(trans_frame_seq.size() > 0 && trans_frame_seq[$] >= 16'(commit_frame))) begin
      @(posedge clk_a);
      if (++waited > (commit_frame + 8) * frame_cycles) begin
        fail($sformatf("A: frame %0d never left after the transmit reset", commit_frame));
        break;
      end
    end
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    traffic(1'b1);

    // Light comes back once path 0 has sent the last word of the frame
    // before the first one shown. The other paths are a few words apart at
    // most, so some of them show the tail of that frame, which B discards.
    waited = 0;
    while (light_after >= 0 && u_line_ab.dark) begin
      @(posedge clk_a);
      if (trans_tracked[0] && trans_pos[0] / FRAME_WORDS == light_after &&
          trans_pos[0] % FRAME_WORDS == FRAME_WORDS - 1)
        u_line_ab.dark = 1'b0;
      if (++waited > (light_after + 16) * frame_cycles) begin
        fail($sformatf("A: frame %0d never left after the transmit reset", light_after));
        u_line_ab.dark = 1'b0;
      end
    end

    waited = 0;
    while (!ended) begin
      @(posedge clk_b);
      zero_frames = zero_run(trans_rx_jc, ended);
      if (++waited > (commit_frame + 20) * frame_cycles + u_line_ab.max_delay()) begin
        fail("B: no frame with members after the bring-up commit of A");
        break;
      end
    end
    sent_zero = zero_run(trans_frame_jc, ended);
    if (trans_frame_seq.size() == 0 || trans_frame_seq[0] != 16'd0)
      fail($sformatf("A: the first frame after the transmit reset is not frame 0 (%p)", trans_frame_seq));
    if (commit_frame == 0 && trans_first_member_frame < 0) trans_first_member_frame = int'(sent_zero);
    if (shown >= 0 && int'(zero_frames) != shown)
      fail($sformatf("test plan: B received %0d zero-slot frames, %0d planned", zero_frames, shown));
    $display("%s", $sformatf({"cycle %0d: A restarted after %0d cycles in reset and sent %0d zero-slot frames, ",
                              "B received %0d of them from frame %0d on"}, cycle, hold, sent_zero, zero_frames,
                             trans_rx_seq.size() > 0 ? int'(trans_rx_seq[0]) : -1));
  endtask

  // After a restart of A the packet that it cut at B must leave marked or
  // not at all. Packets stay unprotected through the round, so the only
  // scoreboard errors are packets that came out unmarked with other bytes
  // than were sent. The scoreboard keeps its first error only, so that is
  // cleared for the round and put back after it.
  task automatic restart_cut_round(int unsigned hold, int shown, string what, ref int unsigned wrong_total,
                                   ref int unsigned bad_rounds, input int last_word = -1);
    int unsigned zero_frames;
    int unsigned errors_before;
    int unsigned marked_before;
    int unsigned lost_before;
    int unsigned wrong;
    string first_before = sb_ab.first_error;
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);
    errors_before = sb_ab.errors;
    marked_before = sb_ab.marked;
    lost_before = sb_ab.lost;
    sb_ab.first_error = "";
    restart_a(hold, 0, slots, shown, zero_frames, last_word);
    recover(what);
    sb_ab.unprotect();
    run_packets(packets_per_phase / 8, 200 * packets_per_phase + 100000);
    wait_cycles(SIDE_B, u_egress_b.score_delay + 2 * frame_cycles);
    wrong = sb_ab.errors - errors_before;
    $display("cycle %0d: %s, %0d zero-slot frames at B: %0d packets unmarked with wrong bytes, %0d marked, %0d lost",
             cycle, what, zero_frames, wrong, sb_ab.marked - marked_before, sb_ab.lost - lost_before);
    if (wrong != 0) begin
      bad_rounds++;
      wrong_total += wrong;
      fail($sformatf("B: %s with %0d zero-slot frames: %0d packets left unmarked with wrong bytes (%s)", what,
                     zero_frames, wrong, sb_ab.first_error));
    end
    if (first_before != "") sb_ab.first_error = first_before;
  endtask

  // A first restart with the bring-up committed at once, which gives the
  // frame at which the members appear, then restarts that B sees with 0 to
  // 5 zero-slot frames, and 3 to 5 once more
  task automatic test_restart_zero_slots_cut();
    int unsigned wrong_total = 0;
    int unsigned bad_rounds = 0;
    int plan[$] = '{-1, 0, 1, 2, 3, 4, 5, 3, 4, 5};
    fork
      trans_watch_tx();
      trans_watch_rx();
    join_none
    traffic(1'b1);
    wait_ramp_done();
    clear_counters();
    foreach (plan[i])
      restart_cut_round(2 * trans_los_cycles + 100, plan[i], $sformatf("restart %0d of A", i + 1), wrong_total,
                        bad_rounds);
    $display("%0d of %0d restarts let %0d wrong packets through unmarked", bad_rounds, plan.size(), wrong_total);
    restart_final();
  endtask

  // Eight restarts after 1 to 200 cycles in reset, each committed at once.
  // A reset that cuts a frame leaves its rest invalid at B, which marks the
  // open packet, so the resets are aimed at the last word of a frame and
  // at words close to it.
  task automatic test_restart_pause_cut();
    int unsigned wrong_total = 0;
    int unsigned bad_rounds = 0;
    int unsigned holds[8] = '{1, 200, 37, 150, 90, 12, 180, 64};
    int last_words[8] = '{FRAME_WORDS - 1, FRAME_WORDS - 1, FRAME_WORDS - 2, 0, FRAME_WORDS - 1, 1, FRAME_WORDS - 3,
                          FRAME_WORDS - 1};
    fork
      trans_watch_tx();
      trans_watch_rx();
    join_none
    traffic(1'b1);
    wait_ramp_done();

    clear_counters();
    foreach (holds[i])
      restart_cut_round(holds[i], -1, $sformatf("pause of %0d cycles and restart %0d of A", holds[i], i + 1),
                        wrong_total, bad_rounds, last_words[i]);
    $display("%0d of 8 restarts let %0d wrong packets through unmarked", bad_rounds, wrong_total);
    restart_final();
  endtask

  task automatic restart_final();
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    recover("after the restarts");
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // With no packet in flight, the lines of A stop for four times the
  // loss-of-signal time, so B's demap FIFO is read down to its floor, then A
  // sends `trans_zero_frames` frames at zero slots and ramps at one slot per frame to half the largest
  // container. B's demap FIFO must not overflow, and every packet of the new
  // container must come out good.
  task automatic test_restart_bringup_rate();
    int unsigned zero_frames;
    longint unsigned overflows;
    longint unsigned underflows;
    int unsigned marked_before;
    int unsigned errors_before;
    int unsigned lost_before;
    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    fork
      trans_watch_tx();
      trans_watch_rx();
    join_none

    // no packet is open at B when the lines stop, so that nothing is cut
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    clear_counters();
    restart_a(4 * trans_los_cycles, trans_zero_frames, trans_restart_slots, -1, zero_frames);
    sb_ab.protect_new();
    marked_before = sb_ab.marked_protected;
    errors_before = sb_ab.errors;
    lost_before = sb_ab.lost;
    if (zero_frames < trans_zero_frames)
      fail($sformatf("A: %0d frames at zero slots, %0d planned", zero_frames, trans_zero_frames));
    slots = trans_restart_slots;
    wait_slots(SIDE_A, 4 * FRAME_WORDS * slots + up_timeout);
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    read_counter(SIDE_B, CNT_DEMAP_OVF, overflows);
    read_counter(SIDE_B, CNT_DEMAP_UNF, underflows);
    $display("%s", $sformatf({"cycle %0d: B after %0d zero-slot frames and the ramp to %0d slots: ",
                              "DEMAP_OVF %0d DEMAP_UNF %0d, %0d packets of the new container marked, %0d lost"},
                             cycle, zero_frames, trans_restart_slots, overflows, underflows,
                             sb_ab.marked_protected - marked_before, sb_ab.lost - lost_before));
    $display("%s", sb_ab.summary());
    if (overflows != 0)
      fail($sformatf("B: DEMAP_OVF reads %0d after %0d zero-slot frames and a ramp to %0d slots", overflows,
                     zero_frames, trans_restart_slots));
    if (sb_ab.marked_protected != marked_before)
      fail($sformatf("B: %0d packets of the new container left marked", sb_ab.marked_protected - marked_before));
    if (sb_ab.errors != errors_before)
      fail($sformatf("B: %0d packets of the new container lost or wrong", sb_ab.errors - errors_before));

    recover("after the bring-up");
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // -----------------------------------------------------------------------
  // Loopback of A
  // -----------------------------------------------------------------------

  // The line from B to A carries A's own words, so A's receiver sees A's
  // transmitter. B's words go nowhere and B's client stays off. Every
  // monitor of that line is turned to A's transmit pins as well, which
  // keeps them consistent as long as both lines pull every cycle (r = 1).
  bl_tlm_scoreboard sb_loop = new("packets A to A");
  bl_tlm_scoreboard sb_tx_loop = new("container of A, looped");

  task automatic loop_a();
    force u_line_ba.i_tx_valid = tx_valid[SIDE_A];
    force u_line_ba.i_tx_data = tx_data[SIDE_A];
    force u_line_ba.i_tx_rst = tx_rst_a;
    force u_mon_ba.i_tx_valid = tx_valid[SIDE_A];
    force u_mon_ba.i_tx_ready = tx_ready[SIDE_A];
    force u_mon_ba.i_tx_data = tx_data[SIDE_A];
    force u_tod_ba.i_tx_valid = tx_valid[SIDE_A];
    force u_tod_ba.i_tx_ready = tx_ready[SIDE_A];
    force u_tod_ba.i_tx_data = tx_data[SIDE_A];
    if (u_line_ab.rate_num != u_line_ab.rate_den)
      fail("test plan: the loopback needs both lines to pull in every cycle (r = 1)");
  endtask

  // Packets of A's client are scored at A's egress and in A's container on
  // both lines; B's egress is not scored
  task automatic loop_boards();
    u_client_a.boards.delete();
    u_client_a.boards.push_back(sb_loop);
    u_client_a.boards.push_back(sb_tx_ab);
    u_client_a.boards.push_back(sb_tx_loop);
    u_egress_a.board = sb_loop;
    u_egress_b.board = null;
    u_mon_ba.board = sb_tx_loop;
    u_client_b.enable = 1'b0;
  endtask

  task automatic loop_run(int unsigned packets);
    int unsigned target = u_client_a.good_accepted + packets;
    int unsigned waited = 0;
    u_client_a.enable = 1'b1;
    while (u_client_a.good_accepted < target) begin
      @(posedge clk_a);
      if (++waited > 200 * packets_per_phase + 100000) begin
        fail($sformatf("traffic stalled: A sent %0d of %0d", u_client_a.good_accepted, target));
        break;
      end
    end
  endtask

  // Client off, then every protected packet out and the egress quiet
  task automatic loop_quiesce();
    int unsigned quiet = 0;
    int unsigned waited = 0;
    u_client_a.enable = 1'b0;
    while (u_client_a.busy) @(posedge clk_a);
    while (quiet < 2 * (DESKEW_WORDS + 4 * FRAME_WORDS) + skew_cycles) begin
      @(posedge clk_a);
      if (protected_pending(sb_loop) || protected_pending(sb_tx_loop) || u_egress_a.in_flight()) quiet = 0;
      else if (sb_loop.expected.size() == 0) break;
      else quiet++;
      if (++waited > 4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000) begin
        fail($sformatf("%0d packets A to A never came out", sb_loop.expected.size()));
        break;
      end
    end
    u_egress_a.drain();
    sb_loop.write_off_pending();
    sb_tx_loop.write_off_pending();
    sb_tx_ab.write_off_pending();
  endtask

  // Transmit reset of A for `hold` cycles, with the bring-up of `new_slots`
  // committed in the first access after it, or as word 1 of frame
  // `commit_frame` passes A's pins
  task automatic loop_restart(int unsigned hold, int unsigned new_slots, int unsigned commit_frame = 0);
    int unsigned waited = 0;
    sb_loop.unprotect();
    sb_tx_ab.unprotect();
    sb_tx_loop.unprotect();
    write_ctrl(SIDE_A, 2'b01);
    u_client_a.enable = 1'b0;
    u_client_a.restart();
    u_mon_ab.restart(1'b1);
    u_mon_ba.restart(1'b1);
    u_tod_ab.restart_tx();
    u_tod_ba.restart_tx();
    wait_cycles(SIDE_A, hold);
    write_ctrl(SIDE_A, 2'b00);
    sb_tx_ab.protect_new();
    sb_tx_loop.protect_new();
    trans_frame_seq.delete();
    trans_frame_jc.delete();
    reg_write(SIDE_A, REG_TX_CONT, 32'(new_slots) | (32'(bring_up_slope) << 16));
    while (commit_frame > 0 && !(trans_frame_seq.size() > 0 && trans_frame_seq[$] >= 16'(commit_frame))) begin
      @(posedge clk_a);
      if (++waited > (commit_frame + 8) * frame_cycles) begin
        fail($sformatf("A: frame %0d never left after the transmit reset", commit_frame));
        break;
      end
    end
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    u_client_a.enable = 1'b1;
    $display("%s", $sformatf({"cycle %0d: A restarted in loopback after %0d cycles in the transmit reset, ",
                              "bring-up of %0d slots at frame %0d"}, cycle, hold, new_slots, commit_frame));
  endtask

  task automatic loop_up(string what);
    wait_link_up(SIDE_A, up_timeout, what);
    wait_cycles(SIDE_A, 3 * FRAME_WORDS);
  endtask

  // A's counters that a clean run keeps at zero
  task automatic loop_check_clean(string what);
    for (int i = 0; i < CLEAN_COUNTERS; i++)
      expect_counter(SIDE_A, CLEAN_COUNTER_ADDR[i], 0, {what, ": ", CLEAN_COUNTER_NAME[i]});
  endtask

  // Transmit resets of A in loopback, shorter and longer than the
  // loss-of-signal time, each with the bring-up committed at once: the
  // packet cut at A's egress leaves marked or not at all
  task automatic test_restart_loop_cut();
    int unsigned holds[8] = '{200, 612, 200, 612, 120, 400, 200, 900};
    int unsigned bad_rounds = 0;
    int unsigned wrong_total = 0;
    loop_boards();
    wait_ramp_done();
    clear_counters();
    foreach (holds[i]) begin
      int unsigned errors_before;
      int unsigned marked_before = sb_loop.marked;
      int unsigned wrong;
      string first_before = sb_loop.first_error;
      string what = $sformatf("transmit reset %0d of A in loopback, %0d cycles", i + 1, holds[i]);
      loop_run(packets_per_phase / 8);
      errors_before = sb_loop.errors;
      sb_loop.first_error = "";
      loop_restart(holds[i], slots);
      loop_up(what);
      loop_run(packets_per_phase / 8);
      wait_cycles(SIDE_A, u_egress_a.score_delay + 2 * frame_cycles);
      wrong = sb_loop.errors - errors_before;
      $display("cycle %0d: %s: %0d packets unmarked with wrong bytes, %0d marked", cycle, what, wrong,
               sb_loop.marked - marked_before);
      if (wrong != 0) begin
        bad_rounds++;
        wrong_total += wrong;
        fail($sformatf("A: %s: %0d packets left unmarked with wrong bytes (%s)", what, wrong, sb_loop.first_error));
      end
      if (first_before != "") sb_loop.first_error = first_before;
    end
    $display("%0d of %0d transmit resets let %0d wrong packets through unmarked", bad_rounds, $size(holds),
             wrong_total);
    loop_final();
  endtask

  // With nothing in flight, a transmit reset of A in loopback past the
  // loss-of-signal time, `trans_zero_frames` frames at zero slots and the
  // bring-up to half the largest container. A's demap FIFO must not
  // overflow, and every packet of the new container must come out good.
  task automatic test_restart_loop_bringup_rate();
    longint unsigned overflows;
    int unsigned marked_before;
    int unsigned errors_before;
    fork
      trans_watch_tx();
    join_none
    loop_boards();
    wait_ramp_done();
    loop_run(packets_per_phase / 4);
    loop_quiesce();
    clear_counters();
    loop_restart(4 * trans_los_cycles, trans_restart_slots, trans_zero_frames);
    sb_loop.protect_new();
    marked_before = sb_loop.marked_protected;
    errors_before = sb_loop.errors;
    loop_up("after the transmit reset");
    slots = trans_restart_slots;
    wait_slots(SIDE_A, 4 * FRAME_WORDS * slots + up_timeout);
    loop_run(packets_per_phase / 2);
    loop_quiesce();
    read_counter(SIDE_A, CNT_DEMAP_OVF, overflows);
    $display("%s", $sformatf({"cycle %0d: A after its transmit reset in loopback and the ramp to %0d slots: ",
                              "DEMAP_OVF %0d, %0d packets of the new container marked"}, cycle, trans_restart_slots,
                             overflows, sb_loop.marked_protected - marked_before));
    $display("%s", sb_loop.summary());
    if (overflows != 0)
      fail($sformatf("A: DEMAP_OVF reads %0d after a transmit reset in loopback and a ramp to %0d slots", overflows,
                     trans_restart_slots));
    if (sb_loop.marked_protected != marked_before)
      fail($sformatf("A: %0d packets of the new container left marked", sb_loop.marked_protected - marked_before));
    if (sb_loop.errors != errors_before)
      fail($sformatf("A: %0d packets of the new container lost or wrong", sb_loop.errors - errors_before));
    loop_final();
  endtask

  task automatic loop_final();
    loop_quiesce();
    loop_up("before the final traffic");
    sb_loop.protect_new();
    clear_counters();
    loop_run(packets_per_phase / 4);
    loop_quiesce();
    loop_check_clean("A in loopback, final traffic");
    expect_counter(SIDE_A, CNT_PKT_ERR, 0, "A in loopback, final traffic: PKT_ERR");
    if (sb_loop.good == 0) fail("no packet came through the loopback");
    $display("%s", sb_loop.summary());
    $display("%s", sb_tx_loop.summary());
    collect(sb_loop.name, sb_loop.errors, sb_loop.first_error);
    collect(sb_tx_loop.name, sb_tx_loop.errors, sb_tx_loop.first_error);
  endtask

  // -----------------------------------------------------------------------
  // Sequence jumps of A in loopback during a slot resize
  // -----------------------------------------------------------------------

  // Frame starts of A's transmitter at its GMP control, with the slots in
  // force from the cycle after each start
  bit              jump_record;
  logic [15:0]     jump_seq[$];
  int unsigned     jump_slots[$];
  longint unsigned jump_start[$];
  longint unsigned jump_irq_cycle;
  bit              jump_irq_armed;

  task automatic jump_watch_tx();
`ifndef BL_GATE_LEVEL
    int unsigned since_start = 0;
    forever begin
      @(posedge clk_a);
      since_start++;
      if (jump_record && u_dut_a.u_gmp_ctl.i_frame_start === 1'b1) begin
        jump_seq.push_back(u_dut_a.u_gmp_ctl.i_frame_seq);
        jump_start.push_back(cycle);
        since_start = 0;
      end else if (since_start == 2 && jump_slots.size() < jump_seq.size()) begin
        jump_slots.push_back(u_dut_a.u_gmp_ctl.i_slots_q);
      end
      if (jump_irq_armed && jump_irq_cycle == 0 && irq[SIDE_A] === 1'b1) jump_irq_cycle = cycle;
    end
`endif
  endtask

  task automatic jump_stop();
    jump_record = 1'b0;
    jump_irq_armed = 1'b0;
    reg_write(SIDE_A, REG_IRQ_ENABLE, 32'd0);
    reg_write(SIDE_A, REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  function automatic int jump_index(logic [15:0] seq);
    foreach (jump_seq[i]) if (jump_seq[i] == seq) return i;
    return -1;
  endfunction

  // Waits for the next frame start of A and a quarter of a frame into it
  task automatic jump_aim(string what);
    int unsigned count = jump_seq.size();
    int unsigned waited = 0;
    while (jump_seq.size() == count) begin
      @(posedge clk_a);
      if (++waited > 4 * frame_cycles) begin
        fail($sformatf("A: %s: no transmit frame start", what));
        return;
      end
    end
    wait_cycles(SIDE_A, FRAME_WORDS / 4);
  endtask

  // Every member's word at R over whole aligned frames of the new count, from
  // the first one that R reads
  task automatic jump_watch_valid(logic [15:0] preset, int unsigned timeout_cycles, output logic [7:0] invalid[$]);
`ifndef BL_GATE_LEVEL
    logic [7:0] frame_invalid = '0;
    bit open = 1'b0;
    int unsigned waited = 0;
    invalid.delete();
    while (invalid.size() < jump_valid_frames) begin
      @(posedge clk_a);
      if (++waited > timeout_cycles) break;
      if (u_dut_a.aligned_valid !== 1'b1) continue;
      if (u_dut_a.aligned_word == 0) begin
        if (open) invalid.push_back(frame_invalid);
        open = 16'(16'(u_dut_a.aligned_seq) - preset) < 16'h8000;
        frame_invalid = '0;
      end
      if (open) frame_invalid |= members & ~8'(u_dut_a.aligned_path_valid);
    end
`endif
  endtask

  // Slots in force after `step` steps of the ramp from `from` to `target`,
  // in 1/256 slot
  function automatic int unsigned jump_ramp(int unsigned from, int unsigned target, int unsigned step);
    int unsigned moved = step * jump_slope;
    if (target < from) return (from - target) * 256 > moved ? from * 256 - moved : target * 256;
    return (target - from) * 256 > moved ? from * 256 + moved : target * 256;
  endfunction

  // A slot resize from `slots` to `target`, and a sequence preset of A
  // 1,778 frames ahead while it is open: in the ramp after S, or before S.
  // The ramp steps at every frame start, so a jump in the ramp leaves it
  // alone, and a jump before S moves its start into the new count. A must
  // realign exactly once with every member valid at R in every frame of the
  // new count, the resize must end DONE at its last step, and packets must
  // flow again.
  task automatic jump_in_resize(int unsigned target, bit after_switch, string what);
    int unsigned from = slots;
    int unsigned steps = ((from > target ? from - target : target - from) * 256 + jump_slope - 1) / jump_slope;
    int unsigned bound = u_line_ba.max_delay() + DESKEW_WORDS + (8 + 2 * jump_valid_frames) * frame_cycles;
    int index_after = sent_msgs[SIDE_A].size();
    int first_step;
    int last_step;
    int jumped;
    logic [15:0] switch_seq;
    logic [15:0] last_seq;
    logic [15:0] preset;
    logic [31:0] status;
    logic [31:0] now;
    logic [7:0] invalid[$];
    logic [7:0] seen = '0;
    longint unsigned realigns = 0;
    longint unsigned start;
    longint unsigned aligned_at;
    int unsigned waited = 0;
    int unsigned bad_frames = 0;
    int unsigned good_before;
    int unsigned errors_before;
    int unsigned marked_before;
    bit found = 1'b0;

    // counters, traffic, the interrupt on DONE alone and the frame record
    clear_counters();
    loop_run(packets_per_phase / 16);
    reg_write(SIDE_A, REG_IRQ_ENABLE, IRQ_RSZ_DONE);
    reg_write(SIDE_A, REG_IRQ_STATUS, 32'hFFFF_FFFF);
    wait_cycles(SIDE_A, 2);
    if (irq[SIDE_A] !== 1'b0) fail($sformatf("A: %s: interrupt up with every sticky bit cleared", what));
    jump_irq_cycle = 0;
    jump_irq_armed = 1'b1;
    jump_seq.delete();
    jump_slots.delete();
    jump_start.delete();
    jump_record = 1'b1;

    reg_write(SIDE_A, REG_TX_CONT, 32'(target) | (32'(jump_slope) << 16));
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    $display("cycle %0d: %s: A commits %0d slots at slope %0d from %0d, %0d steps", cycle, what, target, jump_slope,
             from, steps);
    wait_cycles(SIDE_A, 8);
    reg_read(SIDE_A, REG_RSZ_STATUS, status);
    if (status[2:0] !== RESULT_BUSY || !status[RSZ_STATUS_BUSY]) begin
      fail($sformatf("A: %s: RSZ_STATUS %h after the commit, the request open expected", what, status));
      jump_stop();
      return;
    end

    // S from the first SWITCH of the new request on the line; the channel
    // repeats the last one until the REQ goes out
    while (!found) begin
      bit asked = 1'b0;
      logic [3:0] txn;
      for (int i = index_after; i < sent_msgs[SIDE_A].size(); i++) begin
        msg_t req = sent_msgs[SIDE_A][i].req;
        if (req.mtype == MSG_TYPE_REQ) begin
          asked = 1'b1;
          txn = req.txn;
        end else if (asked && req.mtype == MSG_TYPE_SWITCH && req.txn == txn) begin
          switch_seq = req.arg;
          found = 1'b1;
          break;
        end
      end
      if (found) break;
      wait_cycles(SIDE_A, 1);
      if (++waited > 40 * frame_cycles) begin
        fail($sformatf("A: %s: no SWITCH on the line", what));
        jump_stop();
        return;
      end
    end
    $display("cycle %0d: %s: SWITCH names S = %0d, A starts frame %0d", cycle, what, switch_seq, jump_seq[$]);

    if (after_switch) begin
      waited = 0;
      while (jump_index(16'(switch_seq + 16'(jump_steps_before - 1))) < 0) begin
        wait_cycles(SIDE_A, 1);
        if (++waited > (jump_steps_before + 24) * frame_cycles) begin
          fail($sformatf("A: %s: frame %0d never started", what, 16'(switch_seq + 16'(jump_steps_before - 1))));
          jump_stop();
          return;
        end
      end
    end
    jump_aim(what);

    // the jump, inside the frame that has just started
    sb_loop.unprotect();
    sb_tx_ab.unprotect();
    sb_tx_loop.unprotect();
    last_seq = jump_seq[$];
    preset = 16'(last_seq + 16'd1 + 16'(jump_frames));
    if (!after_switch && (16'(switch_seq - last_seq) < 16'd3 || 16'(switch_seq - last_seq) >= 16'h8000))
      fail($sformatf("test plan: %s: the preset lands in frame %0d, less than three frames before S = %0d", what,
                     last_seq, switch_seq));
    reg_write(SIDE_A, REG_TX_SEQ, 32'(preset));
    reg_write(SIDE_A, REG_CMD, (32'd1 << CMD_COMMIT) | (32'd1 << CMD_SEQ_LOAD));
    start = cycle;
    if (jump_seq[$] != last_seq)
      fail($sformatf("test plan: %s: frame %0d started before the preset was loaded in frame %0d", what, jump_seq[$],
                     last_seq));
    $display("cycle %0d: %s: A's sequence preset to %0d in frame %0d, S = %0d", cycle, what, preset, last_seq,
             switch_seq);

    // Both link monitors follow A's pins, and the numbers come again for
    // them. They restart once every path has left the last frame of the old
    // count.
    waited = 0;
    while (u_mon_ab.tx_seq[0] != preset && waited < 4 * frame_cycles) begin
      @(posedge clk_a);
      waited++;
    end
    wait_cycles(SIDE_A, FRAME_WORDS / 2);
    u_mon_ab.restart();
    u_mon_ba.restart();

    // the realignment and the frames after it
    fork
      jump_watch_valid(preset, bound, invalid);
      begin
        do begin
          reg_read(SIDE_A, REG_RX_STATUS, status);
          read_counter(SIDE_A, CNT_REALIGN, realigns);
        end while (!(realigns != 0 && status[RX_STATUS_ALIGNED] && status[23:16] == members) &&
                   cycle < start + bound);
        aligned_at = cycle;
      end
    join
    $display("cycle %0d: %s: A realigned %0d times, aligned with RX_STATUS %h %0d cycles after the preset", cycle,
             what, realigns, status, aligned_at - start);
    foreach (invalid[i]) begin
      if (invalid[i] != 0) bad_frames++;
      seen |= invalid[i];
    end
    if (invalid.size() < jump_valid_frames || bad_frames != 0)
      fail($sformatf("A: %s: %0d of %0d aligned frames of the new count had a member invalid at R (paths %b)",
                     what, bad_frames, invalid.size(), seen));
    loop_up(what);
    reg_read(SIDE_A, REG_RX_STATUS, status);
    expect_counter(SIDE_A, CNT_REALIGN, 1, $sformatf("%s: REALIGN", what));
    if (status[23:16] !== members)
      fail($sformatf("A: %s: RX_STATUS %h, members %b valid at R expected", what, status, members));

    // the resize and its steps by frame start
    wait_outcome(SIDE_A, 200 * frame_cycles, what, status);
    wait_tx_frames(2);
    reg_read(SIDE_A, REG_RSZ_SLOTS, now);
    if (status[2:0] !== RESULT_DONE || status[RSZ_STATUS_BUSY] || status[15:8] !== members ||
        now[14:0] !== 15'(target << 8))
      fail($sformatf("A: %s: RSZ_STATUS %h RSZ_SLOTS %h, DONE with members %b at %0d slots expected", what, status,
                     now, members, target));
    expect_counter(SIDE_A, CNT_RSZ_DONE, 1, $sformatf("%s: RSZ_DONE", what));
    expect_counter(SIDE_A, CNT_RSZ_REFUSED, 0, $sformatf("%s: RSZ_REFUSED", what));

    jump_stop();

    // Before S the first step is taken where it is found in the new count.
    // The interface document names the frame of the switch by the JC planned
    // for it, and a slot ramp changes no mask there, so that frame is not
    // checked.
    jumped = jump_index(preset);
    first_step = -1;
    if (after_switch) first_step = jump_index(switch_seq);
    else if (jumped >= 0)
      for (int i = jumped; i < jump_slots.size() && first_step < 0; i++)
        if (jump_slots[i] != from * 256) first_step = i;
    last_step = first_step + int'(steps) - 1;
    $display("cycle %0d: %s: frames from the commit %p, slots %p", cycle, what, jump_seq, jump_slots);
    if (jumped < 1 || jump_seq[jumped-1] != last_seq)
      fail($sformatf("A: %s: frame %0d is not the one after frame %0d, in which the preset was loaded", what,
                     preset, last_seq));
    else if (first_step < 0)
      fail($sformatf("A: %s: no ramp step in the %0d frames recorded", what, jump_slots.size()));
    else if (after_switch && jumped <= first_step + 1)
      fail($sformatf("test plan: %s: the preset did not come after S in the ramp", what));
    else if (last_step + 1 >= jump_slots.size())
      fail($sformatf("A: %s: %0d frames recorded, the ramp's last step at frame %0d", what, jump_slots.size(),
                     last_step));
    else begin
      for (int i = 0; i <= last_step + 1; i++) begin
        int unsigned expected = i < first_step ? from * 256 : jump_ramp(from, target, i - first_step + 1);
        if (jump_slots[i] != expected) begin
          fail($sformatf("A: %s: frame %0d (%0d after the commit) at %0d/256 slots, %0d/256 expected", what,
                         jump_seq[i], i, jump_slots[i], expected));
          break;
        end
      end
      if (jump_irq_cycle <= jump_start[last_step] || jump_irq_cycle > jump_start[last_step+1])
        fail($sformatf("A: %s: DONE interrupt at cycle %0d, in frame %0d of the last step (cycles %0d to %0d) expected",
                       what, jump_irq_cycle, jump_seq[last_step], jump_start[last_step], jump_start[last_step+1]));
      $display("%s", $sformatf({"cycle %0d: %s: first step in frame %0d (%0d after the preset), last in frame %0d, ",
                                "DONE interrupt %0d cycles into it"}, cycle, what, jump_seq[first_step],
                               first_step - jumped, jump_seq[last_step],
                               longint'(jump_irq_cycle) - longint'(jump_start[last_step])));
    end
    slots = target;

    // packets after the recovery
    sb_loop.protect_new();
    sb_tx_ab.protect_new();
    sb_tx_loop.protect_new();
    good_before = sb_loop.good;
    errors_before = sb_loop.errors;
    marked_before = sb_loop.marked_protected;
    loop_run(packets_per_phase / 8);
    loop_quiesce();
    $display("cycle %0d: %s: %0d packets good after the recovery", cycle, what, sb_loop.good - good_before);
    if (sb_loop.good == good_before) fail($sformatf("A: %s: no packet came through after the recovery", what));
    if (sb_loop.errors != errors_before || sb_loop.marked_protected != marked_before)
      fail($sformatf("A: %s: %0d packets lost or wrong and %0d marked after the recovery", what,
                     sb_loop.errors - errors_before, sb_loop.marked_protected - marked_before));
    expect_counter(SIDE_A, CNT_REALIGN, 1, $sformatf("%s: REALIGN after the traffic", what));
  endtask

  task automatic test_loop_seq_jump_resize();
    bit formal = DESKEW_WORDS <= 32;
    int unsigned high = slots;
    int unsigned low = formal ? slots / 2 : slots * 2 / 3;
    // The formal build's frames are 16 cycles, so its lines and its FIFOs
    // hold several of them: the loop's round trip needs a longer timeout,
    // and a longer lead leaves room for the preset before S.
    int unsigned lead = formal ? 15 : 8;
    int unsigned timeout = formal ? 64 : 16;
    if (formal) jump_slope = 32;
    fork
      jump_watch_tx();
    join_none
    loop_boards();
    wait_ramp_done();
    reg_write(SIDE_A, REG_TX_RESIZE, 32'(timeout) | (32'(lead) << 16));
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);

    // past the hold-off after the transmit reset, which counts from frame 0
    while (u_mon_ab.tx_seq[0] < 16'(2 * timeout + 18)) loop_run(1);
    loop_run(packets_per_phase / 8);
    jump_in_resize(low, 1'b1, "ramp down, jump after S");
    jump_in_resize(high, 1'b0, "ramp up, jump before S");
    loop_final();
  endtask

  // -----------------------------------------------------------------------
  // Commit against an automatic completion
  // -----------------------------------------------------------------------

  // Edges of clk_a as the sampler below sees them, each with the levels of
  // the cycle that it ends: the first edge after o_irq rose, and the last
  // edge that ended the access phase of a CMD write
  realtime trans_irq_at;
  realtime trans_cmd_at;
  bit      trans_irq_last;

  task automatic trans_watch_race();
    forever begin
      @(posedge clk_a);
      if (irq[SIDE_A] === 1'b1 && !trans_irq_last) trans_irq_at = $realtime;
      trans_irq_last = irq[SIDE_A] === 1'b1;
      if (psel[SIDE_A] && penable[SIDE_A] && pwrite[SIDE_A] && paddr[SIDE_A] == REG_CMD && pready[SIDE_A])
        trans_cmd_at = $realtime;
    end
  endtask

  // Fails member p of A to B for good and waits until the automatic shrink
  // has been asked for; gives the frame E at which it takes effect, found
  // from the JC of the frame before it
  task automatic race_wait_e(logic [7:0] kept, output realtime start_e);
    int unsigned waited = 0;
    bit found = 1'b0;
    logic [15:0] seq_e;
    start_e = 0;
    while (!found) begin
      @(posedge clk_a);
      for (int i = u_mon_ab.recent_jc.size() - 1; i >= 0 && i + 4 >= u_mon_ab.recent_jc.size(); i--) begin
        logic [15:0] before_e = u_mon_ab.recent_seq[i] - 16'd1;
        if (u_mon_ab.recent_jc[i].mask === kept && u_mon_ab.start_time.exists(int'(before_e))) begin
          seq_e = u_mon_ab.recent_seq[i];
          found = 1'b1;
        end
      end
      if (++waited > 100 * frame_cycles) begin
        fail("A: the JC of the shrunk membership never showed on the line");
        return;
      end
    end
    start_e = u_mon_ab.start_time[int'(16'(seq_e - 16'd1))] + FRAME_WORDS * period_a;
  endtask

  // The target in force, the configuration registers and the line all show
  // the shrunk membership, and no request left after the completion
  task automatic race_check(logic [7:0] kept, int index_after, string what);
    logic [31:0] status;
    logic [31:0] now;
    logic [31:0] data;
    int unsigned later = 0;
    wait_outcome(SIDE_A, 100 * frame_cycles, what, status);
    wait_side_frames(SIDE_A, 2 * trans_race_lead + 6);
    for (int i = index_after; i < sent_msgs[SIDE_A].size(); i++) begin
      msg_t req = sent_msgs[SIDE_A][i].req;
      if (req.mtype inside {MSG_TYPE_REQ, MSG_TYPE_PREQ} &&
          (i == index_after || sent_msgs[SIDE_A][i-1].req != req)) begin
        later++;
        if (later == 1)
          fail($sformatf("A: %s: request %0d (REQ %h) went out in frame %0d after the automatic completion", what,
                         req.txn, req.arg, sent_msgs[SIDE_A][i].seq));
      end
    end
    reg_read(SIDE_A, REG_RSZ_STATUS, status);
    reg_read(SIDE_A, REG_RSZ_SLOTS, now);
    if (status[15:8] !== kept || now[14:0] !== 15'(slots << 8))
      fail($sformatf("A: %s: RSZ_STATUS %h RSZ_SLOTS %h, members %b at %0d slots expected in force", what, status,
                     now, kept, slots));
    if (u_mon_ab.prev_jc.mask !== kept)
      fail($sformatf("A: %s: the frames on the line carry members %b, %b expected", what, u_mon_ab.prev_jc.mask,
                     kept));
    for (int i = 0; i < 2; i++) begin
      reg_read(SIDE_A, i == 0 ? REG_TX_PATHS : REG_TX_PATHS + ACTIVE_OFFSET, data);
      if (data[15:8] !== kept)
        fail($sformatf("A: %s: %s TX_PATHS %h, members %b expected", what, i == 0 ? "shadow" : "active", data, kept));
      reg_read(SIDE_A, i == 0 ? REG_TX_CONT : REG_TX_CONT + ACTIVE_OFFSET, data);
      if (data[6:0] !== 7'(slots))
        fail($sformatf("A: %s: %s TX_CONT %h, %0d slots expected", what, i == 0 ? "shadow" : "active", data, slots));
    end
    $display("cycle %0d: A: %s: RSZ_STATUS %h RSZ_SLOTS %h, line members %b, %0d requests after the completion",
             cycle, what, status, now, u_mon_ab.prev_jc.mask, later);
  endtask

  // Every path a member, the far end answering ACK, the automatic shrink
  // on with a hold-off of 1 and a switch lead of 6. A member fails until
  // the shrink is asked for, the shrink removes it without a ramp, and software commits its unchanged
  // shadow (every path) with the access phase of the CMD write from 5
  // cycles before to 5 after the cycle in which the completion is reported,
  // which is two cycles before o_irq rises for AUTO_DONE. The first shrink
  // has no commit and gives the time of that cycle from the start of E on
  // the pins.
  task automatic test_auto_commit_race();
    realtime period = period_a;
    realtime done_offset = 0;
    int unsigned failed_offsets = 0;
    string bad_list = "";
    fork
      trans_watch_race();
    join_none
    for (int side = 0; side < SIDES; side++) begin
      reg_write(side, REG_TX_RESIZE, 32'd16 | (32'(trans_race_lead) << 16));
      reg_write(side, REG_CMD, 32'd1 << CMD_COMMIT);
    end
    shrink_start(1, 256);
    reg_write(SIDE_A, REG_IRQ_ENABLE, 32'd1 << IRQ_AUTO_DONE);

    for (int offset = -6; offset <= 5; offset++) begin
      int unsigned p = pick_path('0);
      logic [7:0] kept = members & ~(8'd1 << p);
      string what = offset < -5 ? "shrink without a commit" : $sformatf("commit %0d cycles from the completion",
                                                                      offset);
      realtime start_e = $realtime;
      realtime call_at;
      logic [3:0] txn;
      logic [15:0] arg;
      int index_after;
      int measured;
      int unsigned errors_before = failures;
      logic [31:0] status;
      auto_status_reg_t auto_status;

      reg_write(SIDE_A, REG_IRQ_STATUS, 32'hFFFF_FFFF);
      hurt_direction(SIDE_A);
      trans_irq_at = 0;
      index_after = sent_msgs[SIDE_A].size();
      fail_paths(8'd1 << p, what);

      // The line comes back as soon as the shrink is asked for, so the path
      // is locked at B again when S comes and a request to add it would be
      // answered ACK
      while (find_request(index_after, MSG_TYPE_REQ, txn, arg) < 0 || arg !== {8'(slots), kept}) begin
        wait_cycles(SIDE_A, 1);
        if (find_request(index_after, MSG_TYPE_REQ, txn, arg) >= 0 && arg !== {8'(slots), kept}) begin
          fail($sformatf("A: %s: automatic REQ %h, %h expected", what, arg, {8'(slots), kept}));
          break;
        end
        if ($realtime > start_e + 60 * frame_cycles * period) begin
          fail($sformatf("A: %s: no automatic REQ on the line", what));
          break;
        end
      end
      heal_path(SIDE_A, p);
      race_wait_e(kept, start_e);
      if (start_e == 0) break;

      if (offset >= -5) begin
        // the access phase ends at the second edge after the call
        call_at = start_e + done_offset + (offset - 2) * period;
        if ($realtime > call_at - period / 2) fail($sformatf("A: %s: E was seen too late to place the commit", what));
        while ($realtime < call_at - period / 2) @(posedge clk_a);
        reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
      end
      while (trans_irq_at == 0) begin
        wait_cycles(SIDE_A, 1);
        if ($realtime > start_e + 20 * frame_cycles * period) begin
          fail($sformatf("A: %s: no interrupt for AUTO_DONE", what));
          break;
        end
      end
      index_after = sent_msgs[SIDE_A].size();

      if (offset < -5) begin
        // the completion is reported two cycles before the interrupt shows
        done_offset = trans_irq_at - 2 * period - start_e;
        $display("cycle %0d: the completion is reported %.1f cycles after the start of E on the pins", cycle,
                 done_offset / period);
      end else begin
        measured = $rtoi((trans_cmd_at - trans_irq_at) / period + 102.5) - 100;
        $display("cycle %0d: A: %s: the CMD write's access phase ended %0d edges from the completion", cycle, what,
                 measured);
        if (measured != offset)
          fail($sformatf("A: %s: the commit landed %0d cycles from the completion, %0d planned", what, measured,
                         offset));
      end

      race_check(kept, index_after, what);
      if (failures != errors_before) begin
        failed_offsets++;
        bad_list = {bad_list, $sformatf(" %0d", offset)};
      end

      // the path back as a member, by software
      read_auto_status(SIDE_A, auto_status);
      if (auto_status.due || auto_status.open) wait_auto_flag(1'b1, 1'b0, 100 * frame_cycles, what, auto_status);
      wait_outcome(SIDE_A, 100 * frame_cycles, what, status);
      heal_paths(8'd1 << p);
      reg_read(SIDE_A, REG_RSZ_STATUS, status);
      if (status[15:8] !== members) begin
        commit_target(SIDE_A, slots, members);
        wait_resize(SIDE_A, 100 * frame_cycles, slots, members, {what, ": path back"});
      end
      reg_write(SIDE_A, REG_TX_PATHS, 32'(paths) | (32'(members) << 8));
    end
    if (failed_offsets != 0) $display("commit offsets that failed:%s", bad_list);
    reg_write(SIDE_A, REG_IRQ_ENABLE, 32'd0);
    reg_write(SIDE_A, REG_IRQ_STATUS, 32'hFFFF_FFFF);
    final_phase("commits around an automatic completion");
  endtask

  task automatic run_transitions(string name, output bit handled);
    handled = trans_test;
    if (!trans_test) return;
    case (name)
      "top_tx_rejoin_repeat": test_tx_rejoin_repeat();
      "top_restart_zero_slots_cut", "top_restart_zero_slots_cut_formal": test_restart_zero_slots_cut();
      "top_restart_pause_cut": test_restart_pause_cut();
      "top_restart_bringup_rate", "top_restart_bringup_rate_formal": test_restart_bringup_rate();
      "top_auto_commit_race": test_auto_commit_race();
      "top_restart_loop_cut": test_restart_loop_cut();
      "top_restart_loop_bringup_rate", "top_restart_loop_bringup_rate_formal": test_restart_loop_bringup_rate();
      "top_loop_seq_jump_resize", "top_loop_seq_jump_resize_formal": test_loop_seq_jump_resize();
      default: handled = 1'b0;
    endcase
  endtask

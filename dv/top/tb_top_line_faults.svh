// Line faults: word slips, included in tb_top

  // Frames of A's transmit side that the slip check rebuilds, from a few
  // before the slip to well after the path is back
  localparam int unsigned SLIP_BEFORE = 3;
  localparam int unsigned SLIP_AFTER = 12;

  int          slip_path = -1;
  int          slip_words;
  int unsigned slip_seq;
  bit          slip_capture;
  bl_tb_frame  slip_frames[int];
  bit          slip_tracked[NUM_PATHS];
  int unsigned slip_word_index[NUM_PATHS];
  int unsigned slip_frame_seq[NUM_PATHS];
  longint unsigned slip_arrival[int];   // cycle word 0 of a frame reached B on the slipped path
  bl_tlm_pkt   slip_egress[$];
  longint unsigned slip_egress_seen;

  task automatic setup_line_faults(string name);
    if (name.len() < 9 || name.substr(0, 8) != "top_slip_") return;
    if (!$value$plusargs("slip_words=%d", slip_words)) slip_words = 1;
  endtask

  function automatic int unsigned slip_offset(int unsigned seq);
    return 16'(seq - (slip_seq - SLIP_BEFORE));
  endfunction

  // Words of A to B as they leave A, by frame and path
  always @(posedge clk_a) begin
    if (slip_capture) begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        automatic logic [127:0] word = tx_data[SIDE_A][p];
        if (tx_valid[SIDE_A][p] !== 1'b1 || tx_ready[SIDE_A][p] !== 1'b1) continue;
        if ((!slip_tracked[p] || slip_word_index[p] + 1 >= FRAME_WORDS) && is_candidate(word)) begin
          slip_tracked[p] = 1'b1;
          slip_word_index[p] = 0;
          slip_frame_seq[p] = word[95:80];
        end else if (slip_tracked[p]) begin
          slip_word_index[p]++;
          if (slip_word_index[p] >= FRAME_WORDS) slip_tracked[p] = 1'b0;
        end
        if (!slip_tracked[p] || slip_offset(slip_frame_seq[p]) > SLIP_BEFORE + SLIP_AFTER) continue;
        if (!slip_frames.exists(slip_frame_seq[p])) slip_frames[slip_frame_seq[p]] = new();
        if (slip_word_index[p] == 0) slip_frames[slip_frame_seq[p]].started[p] = 1'b1;
        if (slip_frames[slip_frame_seq[p]].started[p]) slip_frames[slip_frame_seq[p]].words[p].push_back(word);
        if (slip_word_index[p] == FRAME_WORDS - 1) slip_frames[slip_frame_seq[p]].complete[p] = 1'b1;
      end
    end
  end

  // Frame starts of the slipped path at B's pins, found by content because
  // the slipped path's counted positions are off
  always @(posedge clk_b) begin
    if (slip_capture && slip_path >= 0 && rx_valid[SIDE_B][slip_path] === 1'b1) begin
      automatic logic [127:0] word = rx_data[SIDE_B][slip_path];
      if (is_candidate(word) && word[74:72] == 3'(slip_path)) slip_arrival[int'(word[95:80])] = cycle;
    end
  end

  // Packets at B's egress, in order, each taken as its last beat is seen
  always @(negedge clk_b) begin
    if (slip_capture) begin
      while (slip_egress_seen < u_egress_b.packets) begin
        slip_egress.push_back(u_egress_b.waiting[u_egress_b.waiting.size()-(u_egress_b.packets-slip_egress_seen)]);
        slip_egress_seen++;
      end
    end else begin
      slip_egress_seen = u_egress_b.packets;
    end
  end

  // -----------------------------------------------------------------------
  // What the specification lets each packet do
  // -----------------------------------------------------------------------

  typedef struct {
    bl_tlm_pkt pkt;
    bit        may_mark;   // holds an entity of the slipped path while it may be invalid at R
    bit        must_mark;  // holds one while it is surely invalid
    bit        may_damage; // holds a word of the slipped frame from the slip on
  } slip_expect_t;

  // The container that A sent over the window, delineated twice: once with
  // the frames that may be invalid flagged, once with those that must be
  function automatic void rebuild_container(int unsigned lock_frame, int unsigned slip_at,
                                            output slip_expect_t expected[$]);
    bl_tlm_decap may = new();
    bl_tlm_decap must = new();
    // Frames n + 1 to n + 3 fail their row 0 check at R, and after a loss of
    // words frame n + 4 is never written. The frames of the new run before the
    // lock are invalid only when R reads them before it, which depends on the
    // latency, so they may be marked but need not be.
    int unsigned must_last = lock_frame == 7 ? 4 : 3;
    may.restart(1'b0);
    must.restart(1'b0);
    for (int unsigned i = 0; i <= SLIP_BEFORE + SLIP_AFTER; i++) begin
      int seq = 16'(slip_seq - SLIP_BEFORE + i);
      int unsigned after = 16'(seq - slip_seq);
      bl_tb_frame frame;
      oh_info_t info;
      int first = -1;
      int unsigned na;
      int unsigned payload;
      if (!slip_frames.exists(seq)) begin
        fail($sformatf("frame %0d of A was not captured", seq));
        return;
      end
      frame = slip_frames[seq];
      for (int p = 0; p < NUM_PATHS; p++) if (frame.complete[p] && first < 0) first = p;
      if (first < 0) begin
        fail($sformatf("frame %0d of A is not complete on any path", seq));
        return;
      end
      info = parse_overhead(frame.words[first][0], frame.words[first][1]);
      na = popcount(info.jc_rep.mask);
      payload = payload_entities(info.jc_rep.mask, FRAME_WORDS);
      for (int unsigned j = 1; j <= payload; j++) begin
        int unsigned row = (j - 1) / na;
        int path = path_of_rank(info.jc_rep.mask, (j - 1) % na);
        bit slipped = path == slip_path && i >= SLIP_BEFORE;
        bit damage = slipped && after == 0 && 2 + row >= slip_at;
        if (!is_data(j, info.jc_rep.cm, payload)) continue;
        if (!frame.complete[path]) begin
          fail($sformatf("frame %0d of A lacks member path %0d", seq, path));
          return;
        end
        may.push_entity(frame.words[path][2+row], slipped && after >= 1 && after <= lock_frame + 1, damage);
        must.push_entity(frame.words[path][2+row], slipped && after >= 1 && after <= must_last, damage);
      end
      may.process();
      must.process();
    end
    if (may.out.size() != must.out.size()) fail("the two delineations of the window differ");
    foreach (may.out[i])
      expected.push_back('{pkt: may.out[i], may_mark: may.out[i].err, must_mark: must.out[i].err,
                           may_damage: may.out[i].hit});
  endfunction

  // Egress of B against the rebuilt window. Unmarked packets that match
  // anchor the order; between two anchors, a marked packet stands for a
  // packet that may be marked, a damaged one for a packet with slipped words,
  // and the rest may only be lost where a header check could have failed.
  function automatic void check_window(const ref slip_expect_t expected[$], output int unsigned marked,
                                       output int unsigned damaged, output int unsigned lost);
    int next = -1;
    int unsigned pending_marked = 0;
    int unsigned pending_damaged = 0;
    marked = 0;
    damaged = 0;
    lost = 0;
    foreach (slip_egress[e]) begin
      int match = -1;
      if (!slip_egress[e].err) begin
        for (int i = next < 0 ? 0 : next; i < expected.size(); i++) begin
          if (expected[i].pkt.same_data(slip_egress[e])) begin
            match = i;
            break;
          end
        end
      end
      if (next < 0) begin
        if (match >= 0) next = match + 1;
        continue;
      end
      if (match < 0) begin
        if (slip_egress[e].err) pending_marked++;
        else pending_damaged++;
        continue;
      end

      // the packets skipped since the last anchor
      begin
        int unsigned may_mark = 0;
        int unsigned may_damage = 0;
        for (int i = next; i < match; i++) begin
          bit near_fault = 0;
          for (int back = 0; back <= 2 && i - back >= 0; back++)
            if (expected[i-back].may_mark || expected[i-back].may_damage) near_fault = 1;
          if (expected[i].may_mark) may_mark++;
          if (expected[i].may_damage) may_damage++;
          if (!near_fault)
            fail($sformatf("B: packet %0d of the window (%0d bytes) is missing, far from any slipped or errored entity",
                           i, expected[i].pkt.data.size()));
        end
        if (pending_marked > may_mark)
          fail($sformatf("B: %0d packets marked before packet %0d of the window, %0d may be", pending_marked, match,
                         may_mark));
        if (pending_damaged > may_damage)
          fail($sformatf("B: %0d packets unmarked and wrong before packet %0d of the window, %0d may be",
                         pending_damaged, match, may_damage));
        marked += pending_marked;
        damaged += pending_damaged;
        if (match - next > pending_marked + pending_damaged) lost += match - next - pending_marked - pending_damaged;
      end
      if (expected[match].must_mark)
        fail($sformatf("B: packet %0d of the window holds an entity of an invalid frame and left unmarked", match));
      pending_marked = 0;
      pending_damaged = 0;
      next = match + 1;
    end
    if (next < 0) fail("B: no packet of the window came out");
  endfunction

  // -----------------------------------------------------------------------
  // Test
  // -----------------------------------------------------------------------

  // Reads FRAMES_RX of paths p and q in one frame
  task automatic frames_rx_pair(int unsigned p, int unsigned q, output longint unsigned frames_p,
                                output longint unsigned frames_q);
    longint unsigned again;
    do begin
      read_counter(SIDE_B, path_reg(q, PATH_FRAMES_RX), frames_q);
      read_counter(SIDE_B, path_reg(p, PATH_FRAMES_RX), frames_p);
      read_counter(SIDE_B, path_reg(q, PATH_FRAMES_RX), again);
    end while (again != frames_q);
  endtask

  // One path of A to B drops or repeats words in the middle of a frame,
  // with no pause in valid
  task automatic test_word_slip();
    int unsigned lock_frame = slip_words > 0 ? 7 : 6;
    int unsigned slip_at = $urandom_range(2, FRAME_WORDS - 8);
    int unsigned other = 0;
    longint unsigned fell_at = 0;
    longint unsigned rose_at = 0;
    longint unsigned valid_at = 0;
    longint unsigned frames_p;
    longint unsigned frames_q;
    longint unsigned value;
    logic [31:0] status;
    longint unsigned start;
    int unsigned marked;
    int unsigned damaged;
    int unsigned lost;
    slip_expect_t expected[$];
    longint unsigned jc_lost_before = u_mon_ab.frames_jc_lost;

    // the latest path, whose margin to R is the guard, so that the read
    // pointer sees all three disagreeing frames
    slip_path = latest_path(u_line_ab.delay_cycles);
    if (NUM_PATHS > 1) other = slip_path == 0 ? 1 : 0;

    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 3, 200 * packets_per_phase + 100000);
    traffic(1'b0);
    wait_cycles(SIDE_A, 8000);
    clear_counters();
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS0, 32'hFFFF_FFFF);
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS1, 32'hFFFF_FFFF);
    reg_write(SIDE_B, REG_IRQ_STATUS, 32'hFFFF_FFFF);
    traffic(1'b1);
    jc_watch = 1'b1;
    wait_cycles(SIDE_A, 4 * frame_cycles);

    // slip in frame n, a few frames ahead
    slip_seq = 16'(u_mon_ab.tx_seq[slip_path] + SLIP_BEFORE + 1);
    sb_ab.unprotect();
    slip_capture = 1'b1;
    u_line_ab.slip_word = slip_at;
    u_line_ab.slip_words = slip_words;
    u_line_ab.slip_seq = slip_seq;
    u_line_ab.slip_path = slip_path;
    $display("cycle %0d: path %0d of A to B %s %0d word(s) at word %0d of frame %0d", cycle, slip_path,
             slip_words > 0 ? "drops" : "repeats", slip_words > 0 ? slip_words : -slip_words, slip_at, slip_seq);

    // LOCKED of the slipped path falls at the fourth failed check and rises
    // at the lock, both timed against the frames at B's pins
    start = cycle;
    while (rose_at == 0 && cycle < start + (lock_frame + 8) * frame_cycles + u_line_ab.max_delay()) begin
      reg_read(SIDE_B, REG_RX_STATUS, status);
      if (!status[slip_path] && fell_at == 0) fell_at = cycle;
      if (status[slip_path] && fell_at != 0 && rose_at == 0) rose_at = cycle;
    end
    while (valid_at == 0 && cycle < start + (lock_frame + 16) * frame_cycles + u_line_ab.max_delay()) begin
      reg_read(SIDE_B, REG_RX_STATUS, status);
      if (status[16+slip_path]) valid_at = cycle;
    end
    wait_tx_frames(SLIP_AFTER + 2);
    u_line_ab.slip_path = -1;
    $display("cycle %0d: %0d words slipped; LOCKED fell at %0d and rose at %0d, PATH_VALID back at %0d", cycle,
             u_line_ab.words_slipped, fell_at, rose_at, valid_at);
    for (int after = 1; after <= lock_frame + 1; after++)
      if (slip_arrival.exists(16'(slip_seq + after)))
        $display("  word 0 of frame n + %0d at B at cycle %0d", after, slip_arrival[16'(slip_seq + after)]);
    if (u_line_ab.words_slipped != longint'(slip_words > 0 ? slip_words : -slip_words))
      fail($sformatf("the line slipped %0d words, %0d asked for", u_line_ab.words_slipped, slip_words));
    if (fell_at == 0 || rose_at == 0) begin
      fail($sformatf("B: LOCKED of path %0d did not fall and rise again (fell at %0d, rose at %0d)", slip_path,
                     fell_at, rose_at));
    end else begin
      int unsigned fourth = 16'(slip_seq + 4);
      int unsigned fifth = 16'(slip_seq + 5);
      int unsigned locked = 16'(slip_seq + lock_frame);
      int unsigned after_lock = 16'(slip_seq + lock_frame + 1);
      if (!slip_arrival.exists(fourth) || !slip_arrival.exists(fifth) || !slip_arrival.exists(locked) ||
          !slip_arrival.exists(after_lock))
        fail("B: frames after the slip were not all seen at the pins");
      else begin
        if (fell_at + 16 < slip_arrival[fourth] || fell_at > slip_arrival[fifth])
          fail($sformatf("B: path %0d left lock at cycle %0d, at the check of frame n + 4 (word 0 at %0d) expected",
                         slip_path, fell_at, slip_arrival[fourth]));
        if (rose_at < slip_arrival[locked] || rose_at > slip_arrival[after_lock])
          fail($sformatf("B: path %0d locked at cycle %0d, at frame n + %0d (word 0 at %0d) expected", slip_path,
                         rose_at, lock_frame, slip_arrival[locked]));
      end
    end
    if (valid_at == 0) fail($sformatf("B: path %0d never valid again after the slip", slip_path));

    // what came out, once the window has left
    recover("after the slip");
    // the monitor's own vote of a lone path's frames fails with it
    if (NUM_PATHS == 1) u_mon_ab.frames_jc_lost = jc_lost_before;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    slip_capture = 1'b0;
    rebuild_container(lock_frame, slip_at, expected);
    check_window(expected, marked, damaged, lost);
    begin
      int unsigned may_mark = 0;
      int unsigned must_mark = 0;
      int unsigned may_damage = 0;
      foreach (expected[i]) begin
        may_mark += expected[i].may_mark;
        must_mark += expected[i].must_mark;
        may_damage += expected[i].may_damage;
      end
      $display("window of %0d packets: %0d hold slipped words, %0d must and %0d may be marked", expected.size(),
               may_damage, must_mark, may_mark);
      $display("at B: %0d marked, %0d damaged, %0d lost", marked, damaged, lost);
      if (must_mark == 0) fail("no packet of the window held an entity of the slipped path");
    end

    // counters of the slipped path and of the others
    expect_counter(SIDE_B, path_reg(slip_path, PATH_ALIGN_ERR), 4, "ALIGN_ERR of the slipped path");
    if (NUM_PATHS > 1) expect_counter(SIDE_B, path_reg(slip_path, PATH_ID_MISMATCH), 3,
                                      "ID_MISMATCH of the slipped path");
    expect_counter(SIDE_B, path_reg(slip_path, PATH_LOS), 0, "LOS of the slipped path");
    expect_counter(SIDE_B, path_reg(slip_path, PATH_JC_CRC_ERR), 0, "JC_CRC_ERR of the slipped path");
    expect_counter(SIDE_B, path_reg(slip_path, PATH_OUT_OF_RANGE), 0, "OUT_OF_RANGE of the slipped path");
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (p == slip_path) continue;
      for (int i = 0; i < CLEAN_PATH_COUNTERS; i++)
        expect_counter(SIDE_B, path_reg(p, CLEAN_PATH_COUNTER_OFFSET[i]), 0,
                       $sformatf("path %0d %s", p, CLEAN_PATH_COUNTER_NAME[i]));
    end
    if (NUM_PATHS > 1) begin
      frames_rx_pair(slip_path, other, frames_p, frames_q);
      $display("B: FRAMES_RX %0d on the slipped path, %0d on path %0d", frames_p, frames_q, other);
      if (frames_q - frames_p < lock_frame - 1 || frames_q - frames_p > lock_frame)
        fail($sformatf("B: the slipped path received %0d frames fewer than path %0d, %0d or %0d expected",
                       frames_q - frames_p, other, lock_frame - 1, lock_frame));
    end
    // A lone path leaves no member valid at R for two frames, so the deskew
    // realigns
    if (NUM_PATHS > 1) begin
      expect_counter(SIDE_B, CNT_JC_LOST, 0, "JC_LOST");
      expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");
    end else begin
      read_counter(SIDE_B, CNT_REALIGN, value);
      $display("B: REALIGN reads %0d", value);
      if (value == 0) fail("B: the lone path slipped and the deskew did not realign");
    end
    reg_read(SIDE_B, REG_PATH_IRQ_STATUS0, status);
    if (status[7:0] !== 8'(1 << slip_path) || (NUM_PATHS > 1 && status[15:8] !== 8'(1 << slip_path)) ||
        status[31:16] !== 16'h0)
      fail($sformatf("B: PATH_IRQ_STATUS0 %h, lock lost and identifier mismatch of path %0d alone expected", status,
                     slip_path));
    reg_read(SIDE_B, REG_PATH_IRQ_STATUS1, status);
    if (status !== 32'(1 << (24 + slip_path)))
      fail($sformatf("B: PATH_IRQ_STATUS1 %h, the alignment error of path %0d alone expected", status, slip_path));
    read_counter(SIDE_B, CNT_HEC_ERR, value);
    $display("B: HEC_ERR reads %0d", value);
    check_counters(SIDE_A, 1'b1);
    check_counters(SIDE_B, 1'b0);

    // and a clean run after it
    clear_counters();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
    if (u_egress_b.marked != marked_at_clear[SIDE_B]) fail("B: packets left marked after the path was back");
  endtask

  task automatic run_line_faults(string name, output bit handled);
    handled = 1'b1;
    if (name.len() >= 9 && name.substr(0, 8) == "top_slip_") test_word_slip();
    else handled = 1'b0;
  endtask

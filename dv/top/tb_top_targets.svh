// Target and corner-case tests of the top-level testbench, included in tb_top

  // -----------------------------------------------------------------------
  // Receive latency at B
  // -----------------------------------------------------------------------

  // The read pointer is taken from the rows that leave B's deskew, and the
  // reference path's write position from its words at B's receive pins. Their
  // difference in words at word 0 of each aligned row is the latency that the
  // fixed-latency mode holds, plus a pipeline constant.
  logic [15:0]     ref_rx_seq;
  int unsigned     ref_rx_word;
  bit              ref_rx_tracked;
  int              ref_margin = -1;
  longint unsigned ref_margin_rows;

  always @(posedge clk_b) begin
    logic [127:0] word;
    int unsigned ref_path;
    ref_path = ref_member[SIDE_B];
    word = rx_data[SIDE_B][ref_path];
    if (rx_valid[SIDE_B][ref_path] === 1'b1) begin
      if ((!ref_rx_tracked || ref_rx_word + 1 >= FRAME_WORDS) && is_candidate(word)) begin
        ref_rx_tracked = 1'b1;
        ref_rx_seq = word[95:80];
        ref_rx_word = 0;
      end else if (ref_rx_tracked) begin
        ref_rx_word++;
        if (ref_rx_word >= FRAME_WORDS) ref_rx_tracked = 1'b0;
      end
    end
    if (u_line_ab.los[ref_path]) ref_rx_tracked = 1'b0;
    if (u_dut_b.aligned_valid === 1'b1 && u_dut_b.aligned_word == 0 && ref_rx_tracked) begin
      ref_margin = int'(16'(ref_rx_seq - 16'(u_dut_b.aligned_seq))) * FRAME_WORDS + ref_rx_word;
      ref_margin_rows++;
    end
  end

  // Smallest latency over `frames` aligned frames of B
  task automatic measure_latency(int unsigned frames, output int latency);
    longint unsigned start = ref_margin_rows;
    int unsigned waited = 0;
    latency = -1;
    while (ref_margin_rows < start + frames) begin
      longint unsigned seen = ref_margin_rows;
      @(posedge clk_b);
      if (ref_margin_rows != seen && (latency < 0 || ref_margin < latency)) latency = ref_margin;
      if (++waited > 4 * frames * FRAME_WORDS + 4 * DESKEW_WORDS) begin
        fail("B: no aligned frame to measure the latency on");
        break;
      end
    end
  endtask

  // -----------------------------------------------------------------------
  // Helpers
  // -----------------------------------------------------------------------

  longint unsigned run_cycles = 300000;
  int unsigned     frame_cycles;

  function automatic int unsigned earliest_path(int unsigned delays[NUM_PATHS]);
    int unsigned best = 0;
    for (int p = 1; p < NUM_PATHS; p++) if (delays[p] < delays[best]) best = p;
    return best;
  endfunction

  function automatic int unsigned latest_path(int unsigned delays[NUM_PATHS]);
    int unsigned best = 0;
    for (int p = 1; p < NUM_PATHS; p++) if (delays[p] > delays[best]) best = p;
    return best;
  endfunction

  // Monitors and timeouts follow the delays the test set
  task automatic delays_changed();
    int unsigned worst = u_line_ab.max_delay() > u_line_ba.max_delay() ? u_line_ab.max_delay() :
        u_line_ba.max_delay();
    skew_cycles = worst;
    u_mon_ab.rx_hold_cycles = worst + 4 * FRAME_WORDS;
    u_mon_ba.rx_hold_cycles = worst + 4 * FRAME_WORDS;
    up_timeout = 40 * FRAME_WORDS + 4 * DESKEW_WORDS + 2 * worst;
  endtask

  task automatic commit_target(int side, int unsigned target_slots, logic [7:0] target_members);
    logic [31:0] status;
    reg_read(side, REG_RSZ_STATUS, status);
    $display("cycle %0d: %s: RSZ_STATUS %h before the commit", cycle, side_name(side), status);
    reg_write(side, REG_TX_CONT, 32'(target_slots) | (32'd256 << 16));
    reg_write(side, REG_TX_PATHS, 32'(paths) | (32'(target_members) << 8));
    reg_write(side, REG_CMD, 32'd1 << CMD_COMMIT);
    $display("cycle %0d: %s commits %0d slots, members %b", cycle, side_name(side), target_slots, target_members);
    // the status follows the commit pulse by a few cycles
    wait_cycles(side, 8);
  endtask

  // Waits until the open reconfiguration of `side` has ended and checks its
  // result and what is in force
  task automatic wait_resize(int side, int unsigned timeout_cycles, int unsigned target_slots,
                             logic [7:0] target_members, string what);
    logic [31:0] status;
    logic [31:0] now;
    int unsigned waited = 0;
    forever begin
      reg_read(side, REG_RSZ_STATUS, status);
      if (!status[4] && status[2:0] != 3'd1) break;
      if (waited > timeout_cycles) begin
        fail($sformatf("%s: %s still open after %0d cycles, RSZ_STATUS %h", side_name(side), what, waited, status));
        return;
      end
      wait_cycles(side, 64);
      waited += 66;
    end
    reg_read(side, REG_RSZ_SLOTS, now);
    $display("cycle %0d: %s: %s ended after %0d cycles, RSZ_STATUS %h, RSZ_SLOTS %h", cycle, side_name(side), what,
             waited, status, now);
    if (status[2:0] != 3'd2) fail($sformatf("%s: %s ended with result %0d, not done", side_name(side), what,
                                           status[2:0]));
    if (status[15:8] !== target_members)
      fail($sformatf("%s: after %s the members in force are %b, %b expected", side_name(side), what, status[15:8],
                     target_members));
    if (side == SIDE_A) begin
      wait_tx_frames(3);
      if (u_mon_ab.prev_jc.mask !== target_members)
        fail($sformatf("A: after %s the frames on the line carry members %b, %b expected", what,
                       u_mon_ab.prev_jc.mask, target_members));
    end
    if (now[14:0] !== 15'(target_slots << 8))
      fail($sformatf("%s: after %s RSZ_SLOTS reads %h, %0d slots expected", side_name(side), what, now,
                     target_slots));
  endtask

  task automatic wait_tx_frames(int unsigned frames);
    logic [15:0] start = u_mon_ab.tx_seq[0];
    int unsigned waited = 0;
    while (16'(u_mon_ab.tx_seq[0] - start) < 16'(frames)) begin
      @(posedge clk_a);
      if (++waited > (frames + 4) * frame_cycles) begin
        fail("A sends no frames");
        break;
      end
    end
  endtask

  // The bring-up ramp of both ends is over and no reconfiguration is open
  task automatic wait_ramp_done();
    logic [31:0] status;
    fork
      wait_slots(SIDE_A, 4 * FRAME_WORDS * slots + up_timeout);
      wait_slots(SIDE_B, 4 * FRAME_WORDS * slots + up_timeout);
    join
    do begin
      wait_cycles(SIDE_A, 64);
      reg_read(SIDE_A, REG_RSZ_STATUS, status);
    end while (status[4]);
  endtask

  task automatic run_for(longint unsigned cycles);
    traffic(1'b1);
    jc_watch = 1'b1;
    repeat (cycles) @(posedge clk_a);
    jc_watch = 1'b0;
  endtask

  task automatic expect_no_marks(string what);
    if (sb_ab.marked != 0 || sb_ba.marked != 0)
      fail($sformatf("%s: %0d and %0d packets left marked", what, sb_ab.marked, sb_ba.marked));
  endtask

  // Settings of each test before the bring-up
  task automatic setup_target(string name);
    frame_cycles = FRAME_WORDS * u_line_ab.rate_den / u_line_ab.rate_num + 1;
    void'($value$plusargs("run_cycles=%d", run_cycles));
    for (int side = 0; side < SIDES; side++) ref_member[side] = 0;
    case (name)
      "top_r2_1_clock_offset": begin
        for (int side = 0; side < SIDES; side++) begin
          client_settings(side, 64, 64, 0, 0);
        end
      end
      "top_remove_most_delayed", "top_relock20": begin
        deskew_fixed = 1'b1;
        ref_member[SIDE_B] = earliest_path(u_line_ab.delay_cycles);
        ref_member[SIDE_A] = earliest_path(u_line_ba.delay_cycles);
        latency_words = 2048;
        if (name == "top_remove_most_delayed" && slots > 60) slots = 60;
      end
      "top_skew_past_limit": begin
        // Path 0 earliest and the reference, the last path exactly at the
        // far edge of the window, the others in between
        deskew_fixed = 1'b1;
        latency_words = DESKEW_WORDS - 16;
        for (int p = 0; p < NUM_PATHS; p++) begin
          u_line_ab.delay_cycles[p] = 40 + 200 * p;
          u_line_ba.delay_cycles[p] = 60 + 50 * p;
        end
        u_line_ab.delay_cycles[NUM_PATHS-1] = 40 + DESKEW_WORDS - 2 * 16;
        delays_changed();
      end
      "top_seq_wrap_in_ramp": begin
        seq_preset = 16'hFFFF - 200;
        slots = slots / 2;
      end
      "top_resize_during_add": begin
        members = ALL_PATHS & ~(8'd1 << (NUM_PATHS - 1));
        if (slots > 60) slots = 60;
      end
      "top_long_8p_80s": begin
        delays_changed();
      end
      default: ;
    endcase
  endtask

  task automatic client_settings(int side, int unsigned len_min, int unsigned len_max, int unsigned gap_max,
                                       int unsigned beat_gap_percent);
    if (side == SIDE_A) begin
      u_client_a.len_min = len_min;
      u_client_a.len_max = len_max;
      u_client_a.gap_max = gap_max;
      u_client_a.beat_gap_percent = beat_gap_percent;
      u_client_a.back_to_back = gap_max == 0;
    end else begin
      u_client_b.len_min = len_min;
      u_client_b.len_max = len_max;
      u_client_b.gap_max = gap_max;
      u_client_b.beat_gap_percent = beat_gap_percent;
      u_client_b.back_to_back = gap_max == 0;
    end
  endtask

  // -----------------------------------------------------------------------
  // Tests
  // -----------------------------------------------------------------------

  // Highest egress queue fill and its worst case in the specification
  localparam logic [11:0] REG_EGR_FILL_MAX = 12'h04C;
  localparam int unsigned EGR_FILL_BOUND = 231;

  // 64-byte packets back to back into a receiver with a slower clock
  task automatic test_clock_offset();
    longint unsigned start_cycle;
    longint unsigned out_before;
    longint unsigned b_cycles = 0;
    traffic(1'b1);
    fork
      wait_slots(SIDE_A, 4 * FRAME_WORDS * slots + up_timeout);
      wait_slots(SIDE_B, 4 * FRAME_WORDS * slots + up_timeout);
    join
    rate_disturbance(1'b0);
    start_cycle = cycle;
    out_before = u_egress_b.packets;
    fork
      run_for(run_cycles);
      while (cycle < start_cycle + run_cycles) begin
        @(posedge clk_b);
        b_cycles++;
      end
    join
    $display("clock offset: %0d cycles of A, %0d of B, %0d packets out at B, %.4f packets per B cycle", run_cycles,
             b_cycles, u_egress_b.packets - out_before, real'(u_egress_b.packets - out_before) / real'(b_cycles));
    if (u_egress_b.packets - out_before < b_cycles * 9 / 10)
      fail("B's egress ran below 0.9 packets per cycle, so the packets were not back to back");
    // Highest egress queue fill against the worst case of the specification
    for (int side = 0; side < SIDES; side++) begin
      logic [31:0] highest;
      reg_read(side, REG_EGR_FILL_MAX, highest);
      $display("%s: egress queue filled to %0d beats at most, bound %0d", side_name(side), highest,
               EGR_FILL_BOUND);
      if (highest > EGR_FILL_BOUND)
        fail($sformatf("%s: egress queue filled to %0d beats, above the bound of %0d", side_name(side),
                       highest, EGR_FILL_BOUND));
    end
    rate_check();
    final_checks(1'b1);
    expect_no_marks("clock offset");
  endtask

  // The most delayed member of A to B is removed under traffic
  task automatic test_remove_most_delayed();
    int unsigned victim = latest_path(u_line_ab.delay_cycles);
    logic [7:0] target = ALL_PATHS & ~(8'd1 << victim);
    int latency_before;
    int latency_after;
    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    measure_latency(4, latency_before);
    traffic(1'b1);
    $display("cycle %0d: removing path %0d, delay %0d cycles, latency %0d words", cycle, victim,
             u_line_ab.delay_cycles[victim], latency_before);
    commit_target(SIDE_A, slots, target);
    wait_resize(SIDE_A, 200 * frame_cycles, slots, target, "removal of the most delayed path");
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    measure_latency(4, latency_after);
    $display("latency at B before the removal %0d words, after %0d words", latency_before, latency_after);
    if (latency_before < 0 || latency_after < 0 || latency_after > latency_before + 1 ||
        latency_before > latency_after + 1)
      fail($sformatf("B: latency %0d words before the removal, %0d after", latency_before, latency_after));
    expect_counter(SIDE_A, CNT_RSZ_DONE, 1, "RSZ_DONE");
    final_checks(1'b1);
    expect_no_marks("removal");
  endtask

  // One path one word past the far edge of the deskew window
  task automatic test_skew_past_limit();
    int unsigned late = NUM_PATHS - 1;
    logic [31:0] data;
    longint unsigned value;
    run_packets(packets_per_phase / 3, 200 * packets_per_phase + 100000);

    // at the edge: in the window, no alarm
    reg_read(SIDE_B, REG_RX_STATUS, data);
    if (data[15:8] !== paths) fail($sformatf("B: IN_WINDOW %b with the last path at the window edge", data[15:8]));
    reg_read(SIDE_B, path_reg(late, PATH_SKEW), data);
    $display("cycle %0d: path %0d at %0d words of skew, SKEW reads %0d", cycle, late, DESKEW_WORDS - 32, data[15:0]);
    if (data[15:0] > DESKEW_WORDS - 32 + 1 || data[15:0] + 1 < DESKEW_WORDS - 32)
      fail($sformatf("B: SKEW of path %0d reads %0d, %0d expected", late, data[15:0], DESKEW_WORDS - 32));
    for (int p = 0; p < NUM_PATHS; p++)
      expect_counter(SIDE_B, path_reg(p, PATH_OUT_OF_RANGE), 0, $sformatf("path %0d OUT_OF_RANGE at the edge", p));
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS0, 32'hFFFF_FFFF);

    // one word later
    sb_ab.unprotect();
    u_line_ab.delay_cycles[late]++;
    $display("cycle %0d: path %0d one word past the window", cycle, late);
    run_packets(packets_per_phase / 3, 200 * packets_per_phase + 100000);
    reg_read(SIDE_B, REG_RX_STATUS, data);
    if (data[late] !== 1'b1 || data[8+late] !== 1'b0 || data[16+late] !== 1'b0)
      fail($sformatf("B: RX_STATUS %h, path %0d must be locked, out of the window and invalid", data, late));
    if (!data[RX_STATUS_ALIGNED]) fail($sformatf("B: RX_STATUS %h is not aligned", data));
    reg_read(SIDE_B, REG_PATH_IRQ_STATUS0, data);
    if (data[24+late] !== 1'b1) fail($sformatf("B: PATH_IRQ_STATUS0 %h lacks OUT_OF_RANGE of path %0d", data, late));
    if ((data[31:24] & ~(8'd1 << late)) != 0)
      fail($sformatf("B: PATH_IRQ_STATUS0 %h shows another path out of range", data));
    for (int p = 0; p < NUM_PATHS; p++) begin
      read_counter(SIDE_B, path_reg(p, PATH_OUT_OF_RANGE), value);
      if (p == late && value == 0) fail($sformatf("B: OUT_OF_RANGE of path %0d did not count", p));
      if (p != late && value != 0) fail($sformatf("B: OUT_OF_RANGE of path %0d reads %0d", p, value));
      if (p == late) $display("OUT_OF_RANGE of path %0d reads %0d", p, value);
    end
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_a.drain();
    u_egress_b.drain();
    $display("%s", sb_ab.summary());
    $display("%s", sb_ba.summary());
    if (sb_ab.marked == 0) fail("B: no packet left marked with a member out of range");
    check_counters(SIDE_A, 1'b1);
  endtask

  // The sequence number wraps while the container grows
  task automatic test_seq_wrap_in_ramp();
    int unsigned target = slots * 2;
    logic [31:0] data;
    int unsigned waited = 0;
    traffic(1'b1);
    jc_watch = 1'b1;
    while (16'(16'h0000 - u_mon_ab.tx_seq[0]) > 16'd20) begin
      @(posedge clk_a);
      if (++waited > 300 * frame_cycles) begin
        fail($sformatf("A's sequence number is %h, 20 frames before the wrap never came", u_mon_ab.tx_seq[0]));
        break;
      end
    end
    commit_target(SIDE_A, target, members);
    while (u_mon_ab.tx_seq[0] != 16'h0000) @(posedge clk_a);
    reg_read(SIDE_A, REG_RSZ_SLOTS, data);
    $display("cycle %0d: sequence wrapped at %0d/256 slots", cycle, data[14:0]);
    if (data[14:0] <= 15'(slots << 8) || data[14:0] >= 15'(target << 8))
      fail($sformatf("A: the sequence wrapped at %0d/256 slots, outside the ramp", data[14:0]));
    wait_resize(SIDE_A, 200 * frame_cycles, target, members, "ramp over the wrap");
    slots = target;
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");
    final_checks(1'b1);
    expect_no_marks("sequence wrap");
  endtask

  // Both JC copies of one frame lost on every path
  task automatic test_jc_lost();
    int unsigned kill;
    longint unsigned lost_before = u_mon_ab.frames_jc_lost;
    longint unsigned marked_before;
    longint unsigned value;
    longint unsigned crc_errors = 0;
    logic [31:0] data;
    run_packets(packets_per_phase / 3, 200 * packets_per_phase + 100000);
    clear_counters();
    hits_ab.clear();
    reg_write(SIDE_B, REG_IRQ_STATUS, 32'hFFFF_FFFF);
    marked_before = u_egress_b.marked;
    sb_ab.unprotect();
    traffic(1'b1);
    kill = 32'(16'(u_mon_ab.tx_seq[0] + 3));
    u_line_ab.jc_kill_seq = kill;
    $display("cycle %0d: both JC copies of frame %0d hit on every path", cycle, kill);
    while (16'(u_mon_ab.tx_seq[0] - 16'(kill)) < 16'd2 || 16'(u_mon_ab.tx_seq[0] - 16'(kill)) > 16'h8000)
      @(posedge clk_a);
    u_line_ab.jc_kill_seq = -1;
    wait_tx_frames(8 + DESKEW_WORDS / FRAME_WORDS);
    if (hits_ab.total(HIT_JC_NEW) != NUM_PATHS || hits_ab.total(HIT_JC_REP) != NUM_PATHS)
      fail($sformatf("the line hit %0d new and %0d repeat copies, %0d each expected", hits_ab.total(HIT_JC_NEW),
                     hits_ab.total(HIT_JC_REP), NUM_PATHS));
    recover("after the lost JC");
    u_egress_b.drain();
    expect_counter(SIDE_B, CNT_JC_LOST, 1, "JC_LOST");
    expect_counter(SIDE_A, CNT_JC_LOST, 0, "JC_LOST");
    for (int p = 0; p < NUM_PATHS; p++) begin
      read_counter(SIDE_B, path_reg(p, PATH_JC_CRC_ERR), value);
      crc_errors += value;
    end
    if (crc_errors != 2 * NUM_PATHS) fail($sformatf("B: JC_CRC_ERR sums to %0d, %0d copies were hit", crc_errors,
                                                    2 * NUM_PATHS));
    reg_read(SIDE_B, REG_IRQ_STATUS, data);
    if (!data[IRQ_JC_LOST]) fail($sformatf("B: IRQ_STATUS %h lacks JC_LOST", data));
    if (u_mon_ab.frames_jc_lost - lost_before != 1)
      fail($sformatf("the monitor's own vote lost %0d frames, 1 expected", u_mon_ab.frames_jc_lost - lost_before));
    $display("lost JC: %0d packets marked at B, %s", u_egress_b.marked - marked_before, sb_ab.summary());
    if (u_egress_b.marked == marked_before) fail("B: no packet left marked for the lost JC");
    u_mon_ab.frames_jc_lost = lost_before;
    clear_counters();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // 80 to 8 slots, a member removed and added back, 8 to 80 slots, all at
  // one slot per frame under traffic
  task automatic test_resize_80_8_80();
    int unsigned victim = NUM_PATHS - 1;
    logic [7:0] fewer = ALL_PATHS & ~(8'd1 << victim);
    int unsigned ramp_timeout = (2 * MAX_SLOTS + 40) * frame_cycles;
    traffic(1'b1);
    fork
      wait_slots(SIDE_A, 4 * FRAME_WORDS * slots + up_timeout);
      wait_slots(SIDE_B, 4 * FRAME_WORDS * slots + up_timeout);
    join
    // Counters are cleared with both directions quiet, so that no packet is
    // counted on one side of the clear by the block and on the other by us
    rate_disturbance(1'b0);
    traffic(1'b0);
    wait_cycles(SIDE_A, 8000);
    clear_counters();
    traffic(1'b1);
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    rate_disturbance(1'b1);
    commit_target(SIDE_A, 8, ALL_PATHS);
    wait_resize(SIDE_A, ramp_timeout, 8, ALL_PATHS, "ramp down to 8 slots");
    commit_target(SIDE_A, 8, fewer);
    wait_resize(SIDE_A, ramp_timeout, 8, fewer, "path removal");
    run_packets(packets_per_phase / 8, 400 * packets_per_phase + 100000);
    commit_target(SIDE_A, 8, ALL_PATHS);
    wait_resize(SIDE_A, ramp_timeout, 8, ALL_PATHS, "path add");
    commit_target(SIDE_A, slots, ALL_PATHS);
    wait_resize(SIDE_A, ramp_timeout, slots, ALL_PATHS, "ramp up to 80 slots");
    rate_disturbance(1'b0);
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    rate_steady_run();
    rate_check();
    expect_counter(SIDE_A, CNT_RSZ_DONE, 4, "RSZ_DONE");
    expect_counter(SIDE_A, CNT_RSZ_REFUSED, 0, "RSZ_REFUSED");
    expect_counter(SIDE_A, CNT_RSZ_NACKED, 0, "RSZ_NACKED");
    expect_counter(SIDE_A, CNT_RSZ_TIMEOUT, 0, "RSZ_TIMEOUT");
    final_checks(1'b1);
    expect_no_marks("resize");
  endtask

  // A slot resize committed while a path add is open
  task automatic test_resize_during_add();
    logic [31:0] status;
    logic [31:0] data;
    traffic(1'b1);
    wait_ramp_done();
    run_packets(packets_per_phase / 3, 200 * packets_per_phase + 100000);
    reg_write(SIDE_A, REG_IRQ_STATUS, 32'hFFFF_FFFF);
    traffic(1'b1);
    commit_target(SIDE_A, slots, ALL_PATHS);
    reg_read(SIDE_A, REG_RSZ_STATUS, status);
    if (!status[4] || status[2:0] != 3'd1) fail($sformatf("A: RSZ_STATUS %h, the add is not open", status));
    commit_target(SIDE_A, slots + 4, ALL_PATHS);
    reg_read(SIDE_A, REG_RSZ_STATUS, status);
    $display("cycle %0d: RSZ_STATUS %h after the resize during the add", cycle, status);
    if (status[2:0] != 3'd3 || !status[4])
      fail($sformatf("A: RSZ_STATUS %h, refused and still busy expected", status));
    expect_counter(SIDE_A, CNT_RSZ_REFUSED, 1, "RSZ_REFUSED");
    reg_read(SIDE_A, REG_IRQ_STATUS, data);
    if (!data[14]) fail($sformatf("A: IRQ_STATUS %h lacks RSZ_REFUSED", data));
    wait_resize(SIDE_A, 200 * frame_cycles, slots, ALL_PATHS, "path add");
    expect_counter(SIDE_A, CNT_RSZ_DONE, 1, "RSZ_DONE");
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
    expect_no_marks("resize during an add");
  endtask

  // Twenty outages of every path of A to B in fixed-latency mode. Every
  // fifth one keeps the reference path down past the alignment timeout, so
  // that the read pointer is placed from a stored offset.
  task automatic test_relock20();
    localparam int unsigned RELOCKS = 20;
    int unsigned ref_path = ref_member[SIDE_B];
    int first;
    int latency[RELOCKS];
    int worst_align = 0;
    longint unsigned value;
    logic [31:0] status;
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    measure_latency(4, first);
    $display("latency at B before the outages: %0d words", first);
    for (int i = 0; i < RELOCKS; i++) begin
      bit ref_late = (i % 5) == 4;
      longint unsigned locked_at = 0;
      longint unsigned aligned_at = 0;
      bit fell = 0;
      int unsigned waited = 0;
      sb_ab.unprotect();
      sb_tx_ab.unprotect();
      traffic(1'b1);
      // long enough for the words in flight to arrive and the loss of signal
      // to be declared behind them
      for (int p = 0; p < NUM_PATHS; p++) u_line_ab.los[p] = 1'b1;
      repeat (u_line_ab.max_delay() + 3 * frame_cycles) begin
        @(posedge clk_a);
      end
      reg_read(SIDE_B, REG_RX_STATUS, status);
      if (status[RX_STATUS_ALIGNED] || status[7:0] != 0)
        fail($sformatf("B: RX_STATUS %h during outage %0d", status, i));
      for (int p = 0; p < NUM_PATHS; p++) if (!ref_late || p != ref_path) u_line_ab.los[p] = 1'b0;

      // Back-to-back status reads, three cycles each. A late reference
      // comes back after the alignment timeout and four more frames.
      while (aligned_at == 0 || u_line_ab.los[ref_path]) begin
        reg_read(SIDE_B, REG_RX_STATUS, status);
        waited += 3;
        if (u_line_ab.los[ref_path] && waited > (16 + 4) * FRAME_WORDS + u_line_ab.max_delay())
          u_line_ab.los[ref_path] = 1'b0;
        if (!status[RX_STATUS_ALIGNED]) fell = 1;
        if (locked_at == 0 && status[7:0] == paths) locked_at = cycle;
        if (fell && status[RX_STATUS_ALIGNED] && aligned_at == 0) aligned_at = cycle;
        if (waited > up_timeout) begin
          fail($sformatf("B: relock %0d not aligned after %0d cycles, RX_STATUS %h", i, waited, status));
          break;
        end
      end
      if (aligned_at != 0 && locked_at != 0 && locked_at <= aligned_at) begin
        int align_cycles = int'(aligned_at - locked_at);
        if (align_cycles > worst_align) worst_align = align_cycles;
        if (align_cycles > 4 * int'(frame_cycles))
          fail($sformatf("B: relock %0d aligned %0d cycles after the last lock, more than four frames", i,
                         align_cycles));
      end
      recover($sformatf("relock %0d", i));
      measure_latency(4, latency[i]);
      $display("relock %0d%s: aligned %0d cycles after the last lock, latency %0d words", i,
               ref_late ? " with the reference late" : "",
               locked_at != 0 && locked_at <= aligned_at ? int'(aligned_at - locked_at) : -1,
               latency[i]);
      if (latency[i] < 0 || latency[i] > first + 1 || first > latency[i] + 1)
        fail($sformatf("B: latency after relock %0d is %0d words, %0d before the outages", i, latency[i], first));
    end
    $display("relocks: worst alignment %0d cycles after the last lock (frame %0d cycles), latency %0d words at first",
             worst_align, frame_cycles, first);
    for (int p = 0; p < NUM_PATHS; p++)
      expect_counter(SIDE_B, path_reg(p, PATH_LOS), RELOCKS, $sformatf("path %0d LOS", p));
    read_counter(SIDE_B, CNT_REALIGN, value);
    $display("B: REALIGN reads %0d", value);
    if (value < RELOCKS) fail($sformatf("B: REALIGN reads %0d after %0d outages", value, RELOCKS));
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // Long run at 80 slots with the full skew, and Cm over 1,000 frames
  task automatic test_long();
    localparam int unsigned CM_FRAMES = 1000;
    real ideal = ideal_cm(real'(slots), real'(FRAME_WORDS) * real'(u_line_ab.rate_den) / real'(u_line_ab.rate_num));
    longint unsigned frames_start;
    longint unsigned cm_start;
    longint unsigned start_cycle = cycle;
    real mean;
    traffic(1'b1);
    jc_watch = 1'b1;
    fork
      wait_slots(SIDE_A, 4 * FRAME_WORDS * slots + up_timeout);
      wait_slots(SIDE_B, 4 * FRAME_WORDS * slots + up_timeout);
    join
    rate_disturbance(1'b0);
    frames_start = u_mon_ab.frames_checked;
    cm_start = u_mon_ab.cm_sum;
    while (u_mon_ab.frames_checked < frames_start + CM_FRAMES) @(posedge clk_a);
    mean = real'(u_mon_ab.cm_sum - cm_start) / real'(u_mon_ab.frames_checked - frames_start);
    $display("A to B at %0d slots: mean Cm %.3f over %0d frames, ideal %.3f", slots, mean,
             u_mon_ab.frames_checked - frames_start, ideal);
    if (mean > ideal + 1.0 || mean < ideal - 1.0)
      fail($sformatf("mean Cm %.3f over %0d frames, ideal %.3f", mean, CM_FRAMES, ideal));
    if (cycle < start_cycle + run_cycles) run_for(start_cycle + run_cycles - cycle);
    $display("cycle %0d: long run ends", cycle);
    rate_check();
    final_checks(1'b1);
  endtask

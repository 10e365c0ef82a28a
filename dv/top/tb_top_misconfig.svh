// Top-level tests of the automatic shrink under settings that give transaction numbers up quickly (misconfig)

  typedef enum int unsigned {
    MISCONFIG_TX_ENABLE,
    MISCONFIG_AUTO_SLOPE,
    MISCONFIG_CM_STEP,
    MISCONFIG_SLOTS_PER_PATH
  } misconfig_e;

  localparam int unsigned RSZ_STATUS_TXN_HELD = 7;
  localparam int unsigned MSG_REQ = 1;
  localparam int unsigned MSG_SWITCH = 2;
  localparam int unsigned MSG_ABORT = 3;
  localparam int unsigned MSG_PREQ = 6;

  // Settings of the misconfiguration tests
  bit              misconfig_test;
  misconfig_e      misconfig_kind;
  int unsigned     misconfig_failed = 0;    // data member of A that fails for good
  int unsigned     misconfig_other = 1;     // the other data member
  int unsigned     misconfig_parity = 2;
  int unsigned     misconfig_standby = 3;
  int unsigned     misconfig_timeout = 16;  // resize_timeout of the bring-up, in frames
  int unsigned     misconfig_give_ups = 20;

  // Request channel of A as it leaves on the parity path
  bit              misconfig_watch;
  logic [23:0]     misconfig_last_msg;
  int              misconfig_open = -1;     // number of the REQ or PREQ on the channel
  longint unsigned misconfig_opened;
  longint unsigned misconfig_given_up;
  longint unsigned misconfig_switches;
  int              misconfig_given_up_seq[16];

  function automatic bit is_misconfig_test(string name);
    return name inside {"top_misconfig_tx_enable", "top_misconfig_auto_slope", "top_misconfig_cm_step",
                        "top_misconfig_slots_per_path"};
  endfunction

  function automatic int unsigned misconfig_hold_frames();
    return 2 * misconfig_timeout + 16;
  endfunction

  // Two data members, the parity path and a standby on each side, so that
  // the failed member is rebuilt and the traffic stays whole
  task automatic setup_misconfig(string name);
    misconfig_test = is_misconfig_test(name);
    if (!misconfig_test) return;
    case (name)
      "top_misconfig_tx_enable": misconfig_kind = MISCONFIG_TX_ENABLE;
      "top_misconfig_auto_slope": misconfig_kind = MISCONFIG_AUTO_SLOPE;
      "top_misconfig_cm_step": misconfig_kind = MISCONFIG_CM_STEP;
      default: misconfig_kind = MISCONFIG_SLOTS_PER_PATH;
    endcase
    members = (8'd1 << misconfig_failed) | (8'd1 << misconfig_other);
    parity_path = misconfig_parity;

    // One member carries 10.5 slots. Above that a shrink to one member needs
    // a ramp, which the slope settings refuse. A software removal of the
    // member whose enable is clear must fit one member. At 15/16 slot per
    // path two members carry one slot and one member none.
    case (misconfig_kind)
      MISCONFIG_TX_ENABLE: slots = 10;
      MISCONFIG_SLOTS_PER_PATH: begin
        slots = 1;
        slots_per_path = 15;
        for (int side = 0; side < SIDES; side++) client_settings(side, 64, 256, 8, 5);
      end
      default: slots = 14;
    endcase
    if (misconfig_kind != MISCONFIG_SLOTS_PER_PATH)
      for (int side = 0; side < SIDES; side++) client_settings(side, 64, 1500, 8, 5);
    foreach (misconfig_given_up_seq[n]) misconfig_given_up_seq[n] = -1;
    if (up_timeout < 40000) up_timeout = 40000;
    $display("%s: members %b, parity path %0d, standby %0d, %0d slots, member %0d of A to fail", name, members,
             misconfig_parity, misconfig_standby, slots, misconfig_failed);
  endtask

  // Every change of the request channel. A REQ or PREQ that gives way to
  // anything but a SWITCH or a takeover under its own number was given up
  // without an answer. The ABORT need not reach the line, because a new
  // request can replace it before the next frame. The number must then stay
  // out of use for 2 x resize_timeout + 16 frame starts. We allow one frame
  // less, because the channel is seen in the frames and not at the give-up.
  task automatic misconfig_note_request(logic [23:0] message, logic [15:0] seq);
    int unsigned kind = message[23:20];
    int unsigned number = message[19:16];
    bit request = kind inside {MSG_REQ, MSG_PREQ};
    if (message == misconfig_last_msg) return;
    misconfig_last_msg = message;
    if (misconfig_given_up < 40) $display("cycle %0d: A sends %0d(%0d, %h) in frame %0d", cycle, kind, number,
                                          message[15:0], seq);
    if (misconfig_open >= 0 && kind != MSG_SWITCH && !(request && int'(number) == misconfig_open)) begin
      misconfig_given_up++;
      misconfig_given_up_seq[misconfig_open] = int'(seq);
    end
    if (kind == MSG_SWITCH) misconfig_switches++;
    if (request && int'(number) != misconfig_open) begin
      misconfig_opened++;
      if (misconfig_given_up_seq[number] >= 0 &&
          16'(seq - 16'(misconfig_given_up_seq[number])) < 16'(misconfig_hold_frames() - 1))
        fail($sformatf("A: number %0d opens a request in frame %0d, %0d frames after it was given up", number, seq,
                       16'(seq - 16'(misconfig_given_up_seq[number]))));
    end
    misconfig_open = request ? int'(number) : -1;
  endtask

  task automatic misconfig_watch_requests();
    int unsigned path = misconfig_parity;
    int unsigned word_index = 0;
    bit tracked = 0;
    logic [15:0] seq;
    forever begin
      @(posedge clk_a);
      if (!misconfig_watch || tx_valid[SIDE_A][path] !== 1'b1 || !tx_ready[SIDE_A][path]) continue;
      if ((!tracked || word_index + 1 >= FRAME_WORDS) && is_candidate(tx_data[SIDE_A][path])) begin
        tracked = 1;
        word_index = 0;
        seq = tx_data[SIDE_A][path][95:80];
      end else if (tracked) begin
        word_index++;
        if (word_index == 1) misconfig_note_request(tx_data[SIDE_A][path][79:56], seq);
      end
    end
  endtask

  function automatic logic [31:0] misconfig_paths_value(logic [7:0] enable, logic [7:0] data_members,
                                                        int unsigned parity);
    return 32'(enable) | (32'(data_members) << 8) | (32'd1 << TX_PATHS_PAR_EN) | (32'(parity) << TX_PATHS_PAR_IDX);
  endfunction

  function automatic logic [7:0] misconfig_enable();
    return misconfig_kind == MISCONFIG_TX_ENABLE ? paths & ~(8'd1 << misconfig_other) : paths;
  endfunction

  // A software commit that the setting lets through: the removal of the
  // member whose enable is clear, or else a move of the parity between its
  // path and the standby. Returns RSZ_STATUS a few cycles after the commit.
  task automatic misconfig_commit(output logic [31:0] status);
    logic [31:0] now;
    reg_read(SIDE_A, REG_RSZ_STATUS, now);
    if (misconfig_kind == MISCONFIG_TX_ENABLE)
      reg_write(SIDE_A, REG_TX_PATHS, misconfig_paths_value(misconfig_enable(), 8'd1 << misconfig_failed,
                                                            misconfig_parity));
    else
      reg_write(SIDE_A, REG_TX_PATHS, misconfig_paths_value(misconfig_enable(), members,
                                                            now[18:16] == 3'(misconfig_parity) ?
                                                            misconfig_standby : misconfig_parity));
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    wait_cycles(SIDE_A, 8);
    reg_read(SIDE_A, REG_RSZ_STATUS, status);
  endtask

  // The misconfiguration itself, on A after the bring-up, with the
  // automatic shrink on at a hold-off of one report
  task automatic misconfig_apply();
    logic [31:0] status;
    reg_write(SIDE_A, REG_TX_AUTO, tx_auto_value(1'b1, 1, misconfig_kind == MISCONFIG_AUTO_SLOPE ? 0 : 256));
    case (misconfig_kind)
      MISCONFIG_TX_ENABLE: reg_write(SIDE_A, REG_TX_PATHS, misconfig_paths_value(misconfig_enable(), members,
                                                                                 misconfig_parity));
      MISCONFIG_CM_STEP: reg_write(SIDE_A, REG_TX_CAPACITY, 32'd168 | (32'd8 << 16));
      default: ;
    endcase
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    wait_cycles(SIDE_A, 8);
    reg_read(SIDE_A, REG_RSZ_STATUS, status);
    $display("cycle %0d: A misconfigured, RSZ_STATUS %h", cycle, status);
    if (status[15:8] !== members || status[23:16] !== (8'h80 | 8'(misconfig_parity)))
      fail($sformatf("A: RSZ_STATUS %h after the misconfiguration, members %b and parity %0d in force expected",
                     status, members, misconfig_parity));

    // A target that keeps the member whose enable is clear is refused
    if (misconfig_kind == MISCONFIG_TX_ENABLE) begin
      reg_write(SIDE_A, REG_TX_PATHS, misconfig_paths_value(misconfig_enable(), members, misconfig_standby));
      reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
      wait_cycles(SIDE_A, 8);
      reg_read(SIDE_A, REG_RSZ_STATUS, status);
      $display("cycle %0d: A: parity move with path %0d not enabled, RSZ_STATUS %h", cycle, misconfig_other, status);
      if (status[2:0] != 3'd3 || status[4]) fail($sformatf("A: RSZ_STATUS %h, the commit should be refused", status));
      reg_write(SIDE_A, REG_TX_PATHS, misconfig_paths_value(misconfig_enable(), members, misconfig_parity));
    end
  endtask

  // Automatic outcome that the setting gives
  function automatic logic [2:0] misconfig_outcome();
    return misconfig_kind == MISCONFIG_SLOTS_PER_PATH ? 3'd5 : 3'd2;
  endfunction

  task automatic misconfig_check_auto(string what);
    auto_status_reg_t auto_status;
    longint unsigned value[AUTO_COUNTERS];
    reg_read(SIDE_A, REG_AUTO_STATUS, auto_status);
    foreach (value[i]) read_counter(SIDE_A, AUTO_COUNTER_ADDR[i], value[i]);
    $display("cycle %0d: A %s: AUTO_STATUS %h, %s %0d %s %0d %s %0d %s %0d %s %0d %s %0d", cycle, what, auto_status,
             AUTO_COUNTER_NAME[0], value[0], AUTO_COUNTER_NAME[1], value[1], AUTO_COUNTER_NAME[2], value[2],
             AUTO_COUNTER_NAME[3], value[3], AUTO_COUNTER_NAME[4], value[4], AUTO_COUNTER_NAME[5], value[5]);
    if (auto_status.outcome != misconfig_outcome())
      fail($sformatf("A: %s: AUTO_STATUS.OUTCOME %0d, %0d expected", what, auto_status.outcome, misconfig_outcome()));
    if (value[0] != 0 || value[2] != 0 || value[3] != 0)
      fail($sformatf("A: %s: AUTO_DONE %0d AUTO_NACKED %0d AUTO_TIMEOUT %0d, all 0 expected", what, value[0], value[2],
                     value[3]));
    if (misconfig_kind == MISCONFIG_SLOTS_PER_PATH ? value[4] == 0 || value[1] != 0 : value[1] == 0 || value[4] != 0)
      fail($sformatf("A: %s: AUTO_REFUSED %0d AUTO_IMPOSSIBLE %0d", what, value[1], value[4]));
  endtask

  // Software requests that the next report preempts in REQ or PREQ, each
  // number then given up with ABORT, until more than 16 have gone
  task automatic misconfig_give_numbers_up();
    logic [31:0] status;
    auto_status_reg_t auto_status;
    longint unsigned preempted;
    longint unsigned preempted_before;
    longint unsigned refused_held = 0;
    longint unsigned held_seen = 0;
    longint unsigned busy_refusals = 0;
    longint unsigned started = cycle;
    bit first = 1;
    while (misconfig_given_up < misconfig_give_ups || held_seen == 0) begin
      if (cycle - started > 3 * misconfig_hold_frames() * frame_cycles) begin
        fail($sformatf("A: %0d numbers given up and TXN_HELD seen %0d times after %0d cycles", misconfig_given_up,
                       held_seen, cycle - started));
        break;
      end
      reg_read(SIDE_A, REG_RSZ_STATUS, status);
      reg_read(SIDE_A, REG_AUTO_STATUS, auto_status);
      if (status[4] || auto_status.due) begin
        wait_cycles(SIDE_A, 16);
        continue;
      end

      // A held next number refuses the commit with BUSY low
      if (status[RSZ_STATUS_TXN_HELD]) begin
        held_seen++;
        misconfig_commit(status);
        if (status[2:0] == 3'd3 && !status[4]) refused_held++;
        else if (status[2:0] == 3'd1 && !status[RSZ_STATUS_AUTO])
          fail($sformatf("A: a commit opened a request while the next number was held, RSZ_STATUS %h", status));
        if (held_seen == 1) $display("cycle %0d: A: next number held after %0d given up, commit gives RSZ_STATUS %h",
                                     cycle, misconfig_given_up, status);
        wait_cycles(SIDE_A, frame_cycles);
        continue;
      end

      read_counter(SIDE_A, CNT_RSZ_PREEMPTED, preempted_before);
      misconfig_commit(status);
      if (status[2:0] != 3'd1 || status[RSZ_STATUS_AUTO]) begin
        // the decision can become due between the read and the commit
        busy_refusals++;
        wait_cycles(SIDE_A, 16);
        continue;
      end

      // preempted by the next report, and the automatic request ends as the setting says
      do begin
        wait_cycles(SIDE_A, 32);
        read_counter(SIDE_A, CNT_RSZ_PREEMPTED, preempted);
        reg_read(SIDE_A, REG_RSZ_STATUS, status);
      end while (preempted == preempted_before && status[4] && cycle - started <= 3 * misconfig_hold_frames() * frame_cycles);
      if (preempted == preempted_before) begin
        fail($sformatf("A: the software request was not preempted, RSZ_STATUS %h", status));
        break;
      end
      if (first) begin
        first = 0;
        wait_cycles(SIDE_A, 64);
        reg_read(SIDE_A, REG_AUTO_STATUS, auto_status);
        $display("cycle %0d: A: first software request preempted, AUTO_STATUS %h", cycle, auto_status);
        if (auto_status.outcome != misconfig_outcome() || auto_status.preempt != 2'd1 || !auto_status.preempt_sw)
          fail($sformatf("A: AUTO_STATUS %h after a software request was preempted, outcome %0d, preempt 1 expected",
                         auto_status, misconfig_outcome()));
      end
    end
    wait_cycles(SIDE_A, 2 * frame_cycles);
    read_counter(SIDE_A, CNT_RSZ_PREEMPTED, preempted);
    $display("cycle %0d: A: %0d requests opened, %0d given up, %0d SWITCHes, RSZ_PREEMPTED %0d, next number held %0d times, %0d commits refused for it, %0d for a due decision",
             cycle, misconfig_opened, misconfig_given_up, misconfig_switches, preempted, held_seen, refused_held,
             busy_refusals);
    if (misconfig_given_up <= 16) fail($sformatf("A: %0d numbers given up, more than 16 expected", misconfig_given_up));
    if (held_seen == 0 || refused_held == 0)
      fail($sformatf("A: TXN_HELD seen %0d times, %0d commits refused for it, after %0d numbers given up", held_seen,
                     refused_held, misconfig_given_up));
    if (misconfig_switches != 0) fail($sformatf("A: %0d SWITCH messages, every request was preempted", misconfig_switches));
    // A request can be preempted before any frame has carried it, so the
    // counter may run ahead of the line
    if (preempted < misconfig_given_up)
      fail($sformatf("A: RSZ_PREEMPTED %0d against %0d numbers given up on the line", preempted, misconfig_given_up));
  endtask

  // Both ends agree on the membership in force, and A to B lost and marked nothing
  task automatic misconfig_check_agree(string what);
    logic [31:0] status;
    logic [31:0] received;
    reg_read(SIDE_A, REG_RSZ_STATUS, status);
    wait_cycles(SIDE_B, u_line_ab.max_delay() + 4 * frame_cycles);
    reg_read(SIDE_B, REG_RX_JC, received);
    $display("cycle %0d: %s: A sends members %b parity %h, B receives members %b parity %h", cycle, what,
             status[15:8], status[23:16], received[23:16], received[31:24]);
    if (received[23:16] !== status[15:8] || received[31:24] !== status[23:16])
      fail($sformatf("%s: A has members %b parity %h in force, B receives %b and %h", what, status[15:8],
                     status[23:16], received[23:16], received[31:24]));
    par_expect_no_marks(what);
  endtask

  task automatic run_misconfig(string name, output bit handled);
    bl_tlm_par_counts seen;
    handled = misconfig_test;
    if (!misconfig_test) return;
    par_warm_up();
    misconfig_apply();
    fork
      misconfig_watch_requests();
    join_none
    misconfig_watch = 1'b1;
    run_packets(packets_per_phase / 4, 400 * packets_per_phase + 100000);

    // An automatic request waits out the hold-off after the transmit reset
    while (u_mon_ab.tx_seq[misconfig_parity] < misconfig_hold_frames() + 4) @(posedge clk_a);
    clear_counters();
    traffic(1'b1);
    jc_watch = 1'b1;

    // failed for good, and the decision refuses or drops its target
    u_line_ab.fail_for_good(misconfig_failed, 16'(u_mon_ab.tx_seq[misconfig_failed] + 2),
                            $urandom_range(0, FRAME_WORDS - 1));
    $display("cycle %0d: path %0d of A to B to fail for good from frame %0d", cycle, misconfig_failed,
             u_line_ab.dead_seq[misconfig_failed]);
    wait_cycles(SIDE_A, 2 * u_line_ab.max_delay() + 12 * frame_cycles);
    misconfig_check_auto("after the failure");
    misconfig_give_numbers_up();
    misconfig_check_auto("after the numbers given up");
    misconfig_check_agree("after the numbers given up");
    read_par_counters(seen);
    $display("cycle %0d: B reads %s", cycle, seen.sprint());
    if (seen.unrec != 0) fail($sformatf("B: PAR_UNREC reads %0d with one member failed", seen.unrec));
    expect_counter(SIDE_B, CNT_DEMAP_OVF, 0, "DEMAP_OVF");
    expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");

    // the line back, and the link whole again
    misconfig_watch = 1'b0;
    jc_watch = 1'b0;
    u_line_ab.revive(misconfig_failed);
    wait_path_back(misconfig_failed, "line back");
    recover("after the failed member came back");
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();
    par_expect_no_marks("after the failed member came back");
    clear_counters();
    run_packets(packets_per_phase / 4, 400 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

// Automatic shrink against open reconfigurations, commits, faulty reports and resets, included in tb_top

  import bl_pkg::auto_outcome_e;
  import bl_pkg::auto_preempt_e;
  import bl_pkg::AUTO_NONE;
  import bl_pkg::AUTO_DONE;
  import bl_pkg::AUTO_TIMEOUT;
  import bl_pkg::PREEMPT_NONE;
  import bl_pkg::PREEMPT_ABORTED;
  import bl_pkg::PREEMPT_STOPPED;

  localparam logic [31:0] IRQ_SHRINK_ALL = (32'd1 << IRQ_AUTO_DONE) | (32'd1 << IRQ_AUTO_FAIL) |
      (32'd1 << IRQ_AUTO_ALL_FAILED) | (32'd1 << IRQ_RSZ_PREEMPTED);
  localparam int unsigned SHRINK_LEAD = 4;
  localparam int unsigned SHRINK_TIMEOUT = 16;
  // Frames after a transmit reset in which a request waits (2 x timeout + 16)
  localparam int unsigned SHRINK_HOLD_OFF = 2 * SHRINK_TIMEOUT + 16;

  bit          shrink_test;
  int unsigned shrink_holdoff = 8;

  // The edges that end a cycle in which A's resize control reports a
  // completed automatic shrink to the register block
  realtime     shrink_done_at[$];

`ifndef BL_GATE_LEVEL
  always @(posedge clk_a)
    if (u_dut_a.u_csr_pm.i_auto_status.evt_done === 1'b1) shrink_done_at.push_back($realtime);
`endif

  task automatic setup_auto_cases(string name);
    shrink_test = name.len() > 11 && name.substr(0, 10) == "top_shrink_";
    if (!shrink_test) return;
    case (name)
      "top_shrink_data_parity", "top_shrink_all_dark": begin
        parity_path = NUM_PATHS - 1;
        members = ALL_PATHS & ~(8'd1 << parity_path);
        slots = 72;
      end
      "top_shrink_last_member": begin
        parity_path = 5;
        members = 8'h08;
        slots = 8;
      end
      "top_shrink_seq_wrap": seq_preset = 65535 - 200;
      default: ;
    endcase
    $display("%s: members %b, parity path %0d, %0d slots, frame %0d cycles", name, members, parity_path, slots,
             frame_cycles);
  endtask

  // -----------------------------------------------------------------------
  // Steps
  // -----------------------------------------------------------------------

  // Both bring-ups over, quiet counters, every sticky bit of a
  // reconfiguration on the interrupt, and the automatic shrink on at A
  task automatic shrink_start(int unsigned holdoff, int unsigned slope);
    start_quiet();
    shrink_holdoff = holdoff;
    auto_set(SIDE_A, 1'b1, holdoff, slope);
    auto_sync(SIDE_A);
    for (int side = 0; side < SIDES; side++) begin
      reg_write(side, REG_IRQ_STATUS, 32'hFFFF_FFFF);
      reg_write(side, REG_IRQ_ENABLE, IRQ_RSZ_ALL | IRQ_SHRINK_ALL);
      sent_msgs[side].delete();
    end
  endtask

  // Slots that n data members carry, by the active TX_CAPACITY
  function automatic int unsigned carried(int unsigned n);
    return auto_model[SIDE_A].slots_per_path * n / 16;
  endfunction

  function automatic int unsigned pick_path(logic [7:0] avoid);
    int unsigned p;
    do p = $urandom_range(1, NUM_PATHS - 1); while (avoid[p]);
    return p;
  endfunction

  // Paths of `lost` on A to B fail for good at one random word of the
  // frame after next, all at the same word
  task automatic fail_paths(logic [7:0] lost, string what);
    logic [15:0] seq = u_mon_ab.tx_seq[0] + 16'd2;
    int unsigned word = $urandom_range(0, FRAME_WORDS - 1);
    int unsigned waited = 0;
    for (int p = 0; p < NUM_PATHS; p++) if (lost[p]) u_line_ab.fail_for_good(p, seq, word);
    for (int p = 0; p < NUM_PATHS; p++) begin
      while (lost[p] && !u_line_ab.dead[p]) begin
        wait_cycles(SIDE_A, 1);
        if (++waited > 8 * frame_cycles) begin
          fail($sformatf("%s: the line never lost path %0d of A", what, p));
          return;
        end
      end
    end
    $display("cycle %0d: %s: paths %b of A to B lost for good from word %0d of frame %0d", cycle, what, lost, word,
             seq);
  endtask

  task automatic heal_paths(logic [7:0] lost);
    for (int p = 0; p < NUM_PATHS; p++) if (lost[p]) heal_path(SIDE_A, p);
    $display("cycle %0d: paths %b of A to B back", cycle, lost);
    wait_rx_locked(SIDE_B, paths, paths, "lines back");
  endtask

  // Polls AUTO_STATUS until DUE or OPEN reads `level`
  task automatic wait_auto_flag(bit open, bit level, int unsigned timeout_cycles, string what,
                                output auto_status_reg_t status);
    int unsigned waited = 0;
    forever begin
      read_auto_status(SIDE_A, status);
      if ((open ? status.open : status.due) === level) break;
      if (waited > timeout_cycles) begin
        fail($sformatf("A: %s: AUTO_STATUS %h, %s never %0d", what, status, open ? "OPEN" : "DUE", level));
        break;
      end
      wait_cycles(SIDE_A, 16);
      waited += 18;
    end
    $display("cycle %0d: A: %s: AUTO_STATUS %h", cycle, what, status);
  endtask

  // The path leaves A's membership on the line; packets sent from then on
  // must all arrive
  task automatic wait_removed(int unsigned p, string what, output int index);
    wait_path_left(SIDE_A, p, 300 * frame_cycles, what, index);
    if (index >= 0) begin
      $display("cycle %0d: %s: path %0d left at frame %0d (cycle %0d)", cycle, what, p,
               u_mon_ab.member_events[index].seq, u_mon_ab.member_events[index].cycle);
      sb_ab.protect_new();
    end
  endtask

  // -----------------------------------------------------------------------
  // Checks
  // -----------------------------------------------------------------------

  task automatic expect_auto_fields(auto_outcome_e outcome, auto_preempt_e preempt, bit preempt_sw,
                                    logic [7:0] removed, bit par_removed, int unsigned target_slots, bit set_aside,
                                    string what);
    auto_status_reg_t status;
    read_auto_status(SIDE_A, status);
    $display("cycle %0d: A: %s: AUTO_STATUS %h", cycle, what, status);
    if (status.outcome !== 3'(outcome) || status.preempt !== 2'(preempt) || status.preempt_sw !== preempt_sw ||
        status.removed !== removed || status.par_removed !== par_removed || status.slots !== 7'(target_slots) ||
        status.set_aside !== set_aside || status.due !== 1'b0 || status.open !== 1'b0)
      fail($sformatf({"A: %s: AUTO_STATUS %h, expected outcome %s, %s%s, removed %b%s, %0d slots, set aside %0d, ",
                      "neither due nor open"}, what, status, outcome.name(), preempt.name(),
                     preempt_sw ? " of software's" : "", removed, par_removed ? " and the parity" : "", target_slots,
                     set_aside));
  endtask

  task automatic expect_auto_counts(int unsigned done, int unsigned refused, int unsigned nacked,
                                    int unsigned timeouts, int unsigned impossible, int unsigned preempted,
                                    string what);
    int unsigned expected[AUTO_COUNTERS];
    expected = '{done, refused, nacked, timeouts, impossible, preempted};
    for (int i = 0; i < AUTO_COUNTERS; i++)
      expect_counter(SIDE_A, AUTO_COUNTER_ADDR[i], expected[i], $sformatf("%s: %s", what, AUTO_COUNTER_NAME[i]));
  endtask

  // The resize counters of A, which count the automatic results too
  task automatic expect_shrink_rsz(int unsigned sw_done, int unsigned auto_done, int unsigned refused,
                                   int unsigned sw_timeouts, int unsigned auto_timeouts, string what);
    expect_counter(SIDE_A, CNT_RSZ_DONE, sw_done + auto_done, {what, ": RSZ_DONE"});
    expect_counter(SIDE_A, CNT_RSZ_REFUSED, refused, {what, ": RSZ_REFUSED"});
    expect_counter(SIDE_A, CNT_RSZ_NACKED, 0, {what, ": RSZ_NACKED"});
    expect_counter(SIDE_A, CNT_RSZ_TIMEOUT, sw_timeouts + auto_timeouts,
                   {what, ": RSZ_TIMEOUT"});
  endtask

  // RSZ_STATUS with its AUTO bit, and the slots in force
  task automatic expect_in_force(logic [2:0] result, bit auto_bit, logic [7:0] members_now, logic [7:0] field,
                                 int unsigned slots_q, string what);
    logic [31:0] status;
    logic [31:0] data;
    reg_read(SIDE_A, REG_RSZ_STATUS, status);
    reg_read(SIDE_A, REG_RSZ_SLOTS, data);
    if (status[2:0] !== result || status[RSZ_STATUS_BUSY] !== 1'b0 || status[RSZ_STATUS_AUTO] !== auto_bit ||
        status[15:8] !== members_now || status[23:16] !== field)
      fail($sformatf("A: %s: RSZ_STATUS %h, result %0d, automatic %0d, members %b, parity %h expected, not busy",
                     what, status, result, auto_bit, members_now, field));
    if (data[14:0] !== 15'(slots_q))
      fail($sformatf("A: %s: RSZ_SLOTS %h, %0d/256 slots expected", what, data, slots_q));
  endtask

  // The sticky bits of the resize and the automatic shrink hold exactly
  // `expected`, and the interrupt follows them
  task automatic expect_shrink_irq(logic [31:0] expected, string what);
    logic [31:0] status;
    logic [31:0] mask = IRQ_RSZ_ALL | IRQ_SHRINK_ALL;
    reg_read(SIDE_A, REG_IRQ_STATUS, status);
    if ((status & mask) !== expected)
      fail($sformatf("A: %s: IRQ_STATUS %h, %h expected of the reconfiguration bits", what, status, expected));
    if (irq[SIDE_A] !== ((status & mask) != 0))
      fail($sformatf("A: %s: interrupt %b with IRQ_STATUS %h", what, irq[SIDE_A], status));
    reg_write(SIDE_A, REG_IRQ_STATUS, mask);
  endtask

  // Request-channel messages of A from `from` on: the index of the first
  // of `mtype`, and its number and argument
  function automatic int find_request(int from, logic [3:0] mtype, output logic [3:0] txn, output logic [15:0] arg);
    txn = '0;
    arg = '0;
    if (from < 0) return -1;
    for (int i = from; i < sent_msgs[SIDE_A].size(); i++) begin
      if (sent_msgs[SIDE_A][i].req.mtype == mtype) begin
        txn = sent_msgs[SIDE_A][i].req.txn;
        arg = sent_msgs[SIDE_A][i].req.arg;
        return i;
      end
    end
    return -1;
  endfunction

  // A's request with `arg` from `from` on, closed by SWITCH of its number;
  // returns the index of its first copy
  function automatic int expect_request(int from, logic [3:0] mtype, logic [15:0] arg, logic [3:0] closing,
                                        string what);
    logic [3:0] txn;
    logic [15:0] seen;
    logic [3:0] close_txn;
    logic [15:0] close_arg;
    int index = find_request(from, mtype, txn, seen);
    int closed;
    if (index < 0) begin
      fail($sformatf("A: %s: no request of type %0d on the line", what, mtype));
      return -1;
    end
    if (seen !== arg) fail($sformatf("A: %s: request %0d with argument %h, %h expected", what, txn, seen, arg));
    closed = find_request(index, closing, close_txn, close_arg);
    if (closed < 0 || close_txn !== txn)
      fail($sformatf("A: %s: request %0d is not closed by type %0d of the same number", what, txn, closing));
    return index;
  endfunction

  // The request at `first` is preempted before its answer and replaced by
  // one with `arg` under the same number: only copies of the first come
  // between, and never an ABORT
  function automatic int expect_replaced(int first, string what, logic [15:0] arg);
    msg_t old;
    if (first < 0) return -1;
    old = sent_msgs[SIDE_A][first].req;
    for (int i = first; i < sent_msgs[SIDE_A].size(); i++) begin
      msg_t now = sent_msgs[SIDE_A][i].req;
      if (now == old) continue;
      if (now.mtype != MSG_TYPE_REQ || now.txn != old.txn) begin
        fail($sformatf("A: %s: type %0d number %0d follows REQ %0d", what, now.mtype, now.txn, old.txn));
        return -1;
      end
      return expect_request(i, MSG_TYPE_REQ, arg, MSG_TYPE_SWITCH, what);
    end
    fail($sformatf("A: %s: nothing follows REQ %0d", what, old.txn));
    return -1;
  endfunction

  // Requests that A opened, each counted once however many frames carry it.
  // One that takes over a preempted request's number counts as well.
  function automatic int unsigned requests_sent();
    int unsigned count = 0;
    for (int i = 0; i < sent_msgs[SIDE_A].size(); i++) begin
      msg_t now = sent_msgs[SIDE_A][i].req;
      if (!(now.mtype inside {MSG_TYPE_REQ, MSG_TYPE_PREQ})) continue;
      if (i == 0 || sent_msgs[SIDE_A][i-1].req != now) count++;
    end
    return count;
  endfunction

  // First request of A from `from` on whose number differs from `txn`
  function automatic int other_request(int from, logic [3:0] txn);
    if (from < 0) return -1;
    for (int i = from; i < sent_msgs[SIDE_A].size(); i++)
      if (sent_msgs[SIDE_A][i].req.mtype inside {MSG_TYPE_REQ, MSG_TYPE_PREQ} && sent_msgs[SIDE_A][i].req.txn != txn)
        return i;
    return -1;
  endfunction

  // Time from the failure of path p on the line to its E, against the
  // specification's bound from the line
  function automatic void check_reaction(int unsigned p, int index, open_phase_e preempted, int unsigned target_slots,
                                         int unsigned slope, int unsigned slots_q_before, string what);
    auto_target_t t;
    real bound;
    longint unsigned span;
    if (index < 0) return;
    t.kind = AUTO_TARGET_SHRINK;
    t.slots = target_slots;
    t.slope = slope;
    t.halvings = 0;
    bound = auto_bound_from_line(SIDE_A, shrink_holdoff, SHRINK_LEAD, preempted, t, slots_q_before);
    span = u_mon_ab.member_events[index].cycle - u_line_ab.dead_cycle[p];
    $display("%s: path %0d left %0d cycles after its failure on the line, bound %.0f (D_ab %.0f, D_ba %.0f, R_f %0d)",
             what, p, span, bound, auto_latency_max[SIDE_B], auto_latency_max[SIDE_A],
             ramp_frames(slots_q_before, target_slots, slope));
    if (real'(span) > bound)
      fail($sformatf("%s: path %0d left %0d cycles after its failure, over the bound of %.0f", what, p, span, bound));
  endfunction

  // Nothing automatic happened at A since the counters were cleared
  task automatic expect_untouched(logic [7:0] members_now, logic [7:0] field, int unsigned slots_now, bit set_aside,
                                  string what);
    auto_status_reg_t status;
    read_auto_status(SIDE_A, status);
    $display("cycle %0d: A: %s: AUTO_STATUS %h, %s", cycle, what, status, auto_model[SIDE_A].sprint());
    if (status.outcome !== 3'(AUTO_NONE) || status.due !== 1'b0 || status.open !== 1'b0 ||
        status.set_aside !== set_aside)
      fail($sformatf("A: %s: AUTO_STATUS %h, no action and set aside %0d expected", what, status, set_aside));
    if (requests_sent() != 0) fail($sformatf("A: %s: %0d requests on the line", what, requests_sent()));
    expect_auto_counts(0, 0, 0, 0, 0, 0, what);
    expect_in_force(RESULT_DONE, 1'b0, members_now, field, slots_now << 8, what);
    if (auto_model[SIDE_A].failed() != 0)
      fail($sformatf("A: %s: the model has paths %b failed", what, auto_model[SIDE_A].failed()));
  endtask

  // Soft reset of one side with an APB access and a client packet in the
  // first cycle after it ends
  task automatic shrink_reset(int side, bit tx);
    traffic(1'b1);
    if (tx) begin
      hurt_direction(side);
      container_of(side).unprotect();
      tx_excused[side] = 1'b1;
    end else begin
      hurt_direction(other_side(side));
    end
    write_ctrl(side, tx ? 2'b01 : 2'b10);
    $display("cycle %0d: %s reset of %s set", cycle, tx ? "transmit" : "receive", side_name(side));
    traffic(1'b0);
    if (tx) restart_sender(side, 1'b1);
    wait_cycles(side, 200);
    if (side == SIDE_A) while (u_client_a.busy) @(posedge clk_a);
    else while (u_client_b.busy) @(posedge clk_b);
    if (tx) container_of(side).protect_new();
    write_ctrl(side, 2'b00);
    first_cycle_access(side, 0);
    $display("cycle %0d: %s reset of %s released", cycle, tx ? "transmit" : "receive", side_name(side));
    auto_model[side].reset();
    traffic(1'b1);
  endtask

  // -----------------------------------------------------------------------
  // Preemption
  // -----------------------------------------------------------------------

  // Software ramps 80 to 8 slots at `slope` and a member fails once the ramp
  // runs. The ramp stops at the first step after the preemption, and the
  // automatic request removes the member from the slots reached.
  task automatic test_shrink_preempt_ramp(int unsigned slope);
    int unsigned p = pick_path('0);
    logic [7:0] kept = members & ~(8'd1 << p);
    logic [31:0] data;
    logic [31:0] again;
    auto_status_reg_t status;
    int unsigned stop_q;
    int unsigned target;
    logic [3:0] txn;
    logic [15:0] arg;
    int first;
    int index;
    shrink_start(8, 256);
    commit_ramp(SIDE_A, 8, slope);
    do begin
      wait_cycles(SIDE_A, 32);
      reg_read(SIDE_A, REG_RSZ_SLOTS, data);
    end while (data[14:0] >= 15'(slots << 8));
    $display("cycle %0d: software ramp of A running at %0d/256 slots", cycle, data[14:0]);

    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p, "member lost in a software ramp");
    wait_auto_flag(1'b1, 1'b1, 60 * frame_cycles, "automatic request open", status);
    if (status.preempt !== 2'(PREEMPT_STOPPED) || status.preempt_sw !== 1'b1)
      fail($sformatf("A: AUTO_STATUS %h, the software ramp is not shown stopped", status));
    wait_cycles(SIDE_A, frame_cycles + frame_cycles / 2);
    reg_read(SIDE_A, REG_RSZ_SLOTS, data);
    wait_cycles(SIDE_A, frame_cycles / 2);
    reg_read(SIDE_A, REG_RSZ_SLOTS, again);
    stop_q = data[14:0];
    target = stop_q >> 8 < carried(popcount(kept)) ? stop_q >> 8 : carried(popcount(kept));
    $display("cycle %0d: the software ramp stopped at %0d/256 slots, target %0d slots", cycle, stop_q, target);
    if (again !== data) fail($sformatf("A: RSZ_SLOTS moved from %h to %h after the stop", data, again));
    if ((256 * slots - stop_q) % slope != 0 || stop_q >= 256 * slots || stop_q <= 256 * 8)
      fail($sformatf("A: the ramp stopped at %0d/256 slots, not a step of the software ramp", stop_q));

    wait_removed(p, "member lost in a software ramp", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "automatic shrink", data);
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after the automatic shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_STOPPED, 1'b1, 8'd1 << p, 1'b0, target, 1'b0, "after the automatic shrink");
    first = find_request(0, MSG_TYPE_REQ, txn, arg);
    if (first < 0 || arg !== {8'd8, members}) fail($sformatf("A: software REQ %h not on the line", arg));
    void'(expect_request(other_request(first, txn), MSG_TYPE_REQ, {8'(target), kept}, MSG_TYPE_SWITCH,
                         "automatic request"));
    if (count_msgs(SIDE_A, 1'b0, MSG_TYPE_ABORT) != 0) fail("A: a stopped ramp sent ABORT");
    expect_auto_counts(1, 0, 0, 0, 0, 1, "preempted software ramp");
    expect_shrink_rsz(0, 1, 0, 0, 0, "preempted software ramp");
    expect_shrink_irq((32'd1 << IRQ_AUTO_DONE) | (32'd1 << IRQ_RSZ_PREEMPTED) | IRQ_RSZ_DONE,
                      "preempted software ramp");
    check_reaction(p, index, OPEN_AFTER_ACK, target, 256, stop_q, "preempted software ramp");

    heal_paths(8'd1 << p);
    final_phase($sformatf("member lost in a software ramp at slope %0d", slope));
  endtask

  // A software request waits in REQ, since B's answers are lost, when a
  // member fails. The request is aborted and the automatic one removes the
  // member from the configuration in force.
  task automatic test_shrink_preempt_request();
    int unsigned p = pick_path('0);
    logic [7:0] kept = members & ~(8'd1 << p);
    int unsigned target = slots < carried(popcount(kept)) ? slots : carried(popcount(kept));
    auto_status_reg_t status;
    logic [31:0] data;
    logic [3:0] txn;
    logic [15:0] arg;
    int first;
    int index;
    shrink_start(8, 256);
    // a longer timeout lengthens the hold-off after the reset, which must be
    // over before the commit
    set_resize_timeout(2 * SHRINK_TIMEOUT);
    wait_until_seq(SIDE_A, 16'(4 * SHRINK_TIMEOUT + 17));
    u_line_ba.msg_hit_req = 1'b0;
    u_line_ba.msg_hit_rsp = 1'b1;
    u_line_ba.msg_hit_frames = 1000;
    u_line_ba.msg_hit_seq = int'(16'(u_mon_ba.tx_seq[0] + 1));
    commit_target(SIDE_A, slots - 8, members);
    expect_rsz_status(SIDE_A, RESULT_BUSY, 1'b1, members, "software request open");

    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p, "member lost in a software request");
    wait_auto_flag(1'b1, 1'b1, 60 * frame_cycles, "automatic request open", status);
    u_line_ba.msg_hit_seq = -1;
    if (status.preempt !== 2'(PREEMPT_ABORTED) || status.preempt_sw !== 1'b1)
      fail($sformatf("A: AUTO_STATUS %h, the software request is not shown aborted", status));

    wait_removed(p, "member lost in a software request", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "automatic shrink", data);
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after the automatic shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_ABORTED, 1'b1, 8'd1 << p, 1'b0, target, 1'b0, "after the automatic shrink");

    // REQ of software's target, then the automatic REQ
    first = find_request(0, MSG_TYPE_REQ, txn, arg);
    if (first < 0 || arg !== {8'(slots - 8), members}) fail($sformatf("A: software REQ %h not on the line", arg));
    void'(expect_replaced(first, "automatic request", {8'(target), kept}));
    expect_auto_counts(1, 0, 0, 0, 0, 1, "preempted software request");
    expect_shrink_rsz(0, 1, 0, 0, 0, "preempted software request");
    expect_shrink_irq((32'd1 << IRQ_AUTO_DONE) | (32'd1 << IRQ_RSZ_PREEMPTED) | IRQ_RSZ_DONE,
                      "preempted software request");
    check_reaction(p, index, OPEN_BEFORE_ACK, target, 256, slots << 8, "preempted software request");

    expect_far_idle(SIDE_B, "after the automatic shrink");
    set_resize_timeout(SHRINK_TIMEOUT);
    heal_paths(8'd1 << p);
    final_phase("member lost in a software request");
  endtask

  // Two members fail one frame apart. The second either joins the first's
  // report or preempts its request before the ACK, and one request
  // removes both.
  task automatic test_shrink_two_close();
    int unsigned p1 = pick_path('0);
    int unsigned p2 = pick_path(8'd1 << p1);
    logic [7:0] both = (8'd1 << p1) | (8'd1 << p2);
    logic [7:0] kept = members & ~both;
    int unsigned target = slots < carried(popcount(kept)) ? slots : carried(popcount(kept));
    logic [15:0] seq;
    int unsigned word = $urandom_range(0, FRAME_WORDS - 1);
    logic [31:0] data;
    logic [3:0] txn;
    logic [15:0] arg;
    int first;
    int index;
    int other;
    bit preempted;
    shrink_start(8, 256);
    hurt_direction(SIDE_A);
    seq = u_mon_ab.tx_seq[0] + 16'd2;
    u_line_ab.fail_for_good(p1, seq, word);
    u_line_ab.fail_for_good(p2, seq + 16'd1, word);
    $display("cycle %0d: paths %0d and %0d of A to B fail from word %0d of frames %0d and %0d", cycle, p1, p2, word,
             seq, seq + 16'd1);
    wait_removed(p1, "two members lost", index);
    other = u_mon_ab.path_left(p2);
    if (other != index) fail($sformatf("A: paths %0d and %0d left in different changes", p1, p2));
    wait_outcome(SIDE_A, 100 * frame_cycles, "automatic shrink", data);

    preempted = auto_model[SIDE_A].preempted != 0;
    $display("the model %s", preempted ? "preempts the first request with the second failure" :
             "takes both failures in one report");
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after the automatic shrink");
    expect_auto_fields(AUTO_DONE, preempted ? PREEMPT_ABORTED : PREEMPT_NONE, 1'b0, both, 1'b0, target, 1'b0,
                       "after the automatic shrink");
    first = find_request(0, MSG_TYPE_REQ, txn, arg);
    if (arg !== {8'(target), kept}) begin
      // a REQ without the second member is replaced by the one with both
      if (!preempted) fail($sformatf("A: REQ %h on the line before the one that removes both", arg));
      else void'(expect_replaced(first, "request removing both", {8'(target), kept}));
    end else begin
      void'(expect_request(first, MSG_TYPE_REQ, {8'(target), kept}, MSG_TYPE_SWITCH, "request removing both"));
    end
    expect_auto_counts(1, 0, 0, 0, 0, int'(preempted), "two members lost");
    expect_shrink_irq((32'd1 << IRQ_AUTO_DONE) | (preempted ? 32'd1 << IRQ_RSZ_PREEMPTED : 32'd0) |
                      IRQ_RSZ_DONE, "two members lost");
    expect_auto_counters(SIDE_A, "two members lost, against the model");
    expect_shrink_rsz(0, 1, 0, 0, 0, "two members lost");
    check_reaction(p2, index, OPEN_BEFORE_ACK, target, 256, slots << 8, "two members lost");

    heal_paths(both);
    final_phase("two members lost a frame apart");
  endtask

  // A second member fails while the automatic ramp of the first runs at a
  // quarter slot per frame. That ramp stops, and the restarted request
  // removes both from the slots it reached.
  task automatic test_shrink_preempt_auto();
    int unsigned p1 = pick_path('0);
    int unsigned p2 = pick_path(8'd1 << p1);
    logic [7:0] both = (8'd1 << p1) | (8'd1 << p2);
    logic [7:0] kept = members & ~both;
    logic [31:0] data;
    logic [31:0] again;
    auto_status_reg_t status;
    int unsigned stop_q;
    int unsigned target;
    logic [3:0] txn_seen;
    logic [15:0] arg_seen;
    int first;
    int index;
    shrink_start(8, 64);
    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p1, "first member lost");
    wait_auto_flag(1'b1, 1'b1, 60 * frame_cycles, "first automatic request open", status);
    do begin
      wait_cycles(SIDE_A, 32);
      reg_read(SIDE_A, REG_RSZ_SLOTS, data);
    end while (data[14:0] >= 15'(slots << 8));
    $display("cycle %0d: automatic ramp of A running at %0d/256 slots", cycle, data[14:0]);

    fail_paths(8'd1 << p2, "second member lost in the automatic ramp");
    do begin
      wait_cycles(SIDE_A, 32);
      read_auto_status(SIDE_A, status);
    end while (status.removed !== both && u_mon_ab.path_left(p1) < 0);
    $display("cycle %0d: A: AUTO_STATUS %h after the second failure", cycle, status);
    wait_cycles(SIDE_A, frame_cycles + frame_cycles / 2);
    reg_read(SIDE_A, REG_RSZ_SLOTS, data);
    wait_cycles(SIDE_A, frame_cycles / 2);
    reg_read(SIDE_A, REG_RSZ_SLOTS, again);
    stop_q = data[14:0];
    target = stop_q >> 8 < carried(popcount(kept)) ? stop_q >> 8 : carried(popcount(kept));
    $display("cycle %0d: the first automatic ramp stopped at %0d/256 slots, target %0d slots", cycle, stop_q, target);
    if (again !== data) fail($sformatf("A: RSZ_SLOTS moved from %h to %h after the stop", data, again));
    if ((256 * slots - stop_q) % 64 != 0 || stop_q >= 256 * slots || stop_q <= 256 * carried(popcount(kept) + 1))
      fail($sformatf("A: the first automatic ramp stopped at %0d/256 slots, not one of its steps", stop_q));

    wait_removed(p1, "two members lost apart", index);
    if (index >= 0 && u_mon_ab.path_left(p2) != index)
      fail($sformatf("A: paths %0d and %0d left in different changes", p1, p2));
    wait_outcome(SIDE_A, 100 * frame_cycles, "restarted automatic shrink", data);
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after the restarted shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_STOPPED, 1'b0, both, 1'b0, target, 1'b0, "after the restarted shrink");
    first = find_request(0, MSG_TYPE_REQ, txn_seen, arg_seen);
    if (first < 0 || arg_seen !== {8'(carried(popcount(members) - 1)), members & ~(8'd1 << p1)})
      fail($sformatf("A: first automatic REQ %h", arg_seen));
    void'(expect_request(other_request(first, txn_seen), MSG_TYPE_REQ, {8'(target), kept}, MSG_TYPE_SWITCH,
                         "restarted request"));
    if (count_msgs(SIDE_A, 1'b0, MSG_TYPE_ABORT) != 0) fail("A: a stopped automatic ramp sent ABORT");
    expect_auto_counts(1, 0, 0, 0, 0, 1, "automatic ramp preempted");
    expect_auto_counters(SIDE_A, "automatic ramp preempted, against the model");
    expect_shrink_rsz(0, 1, 0, 0, 0, "automatic ramp preempted");
    expect_shrink_irq((32'd1 << IRQ_AUTO_DONE) | (32'd1 << IRQ_RSZ_PREEMPTED) | IRQ_RSZ_DONE,
                      "automatic ramp preempted");
    check_reaction(p2, index, OPEN_AFTER_ACK, target, 64, stop_q, "automatic ramp preempted");

    heal_paths(both);
    final_phase("second member lost in an automatic ramp");
  endtask

  // -----------------------------------------------------------------------
  // Shadow update
  // -----------------------------------------------------------------------

  // An APB write landed on the edge at which the shrink to `kept_next`
  // updates the configuration. The JC new copy of frame E - 1 names E, and
  // the update comes `offset` after the start of E on the pins.
  task automatic land_on_update(logic [7:0] kept_next, realtime offset, logic [11:0] addr, logic [31:0] value,
                                string what);
    realtime period = period_a;
    realtime start_e;
    realtime landed;
    int unsigned done_seen = shrink_done_at.size();
    int unsigned wait_states;
    logic [15:0] seq_e;
    bit found = 1'b0;
    reg_write(SIDE_A, REG_CMD, 32'd0);
    wait_states = u_apb_a.last_wait_states;
    for (int waited = 0; waited < 100 * frame_cycles && !found; waited++) begin
      @(posedge clk_a);
      for (int i = u_mon_ab.recent_jc.size() - 1; i >= 0 && i + 4 >= u_mon_ab.recent_jc.size(); i--) begin
        logic [15:0] before_e = u_mon_ab.recent_seq[i] - 16'd1;
        if (u_mon_ab.recent_jc[i].mask === kept_next && u_mon_ab.start_time.exists(int'(before_e))) begin
          seq_e = u_mon_ab.recent_seq[i];
          found = 1'b1;
        end
      end
    end
    if (!found) begin
      fail($sformatf("A: %s: the JC of E never showed on the line", what));
      return;
    end
    start_e = u_mon_ab.start_time[int'(16'(seq_e - 16'd1))] + FRAME_WORDS * period;
    if (u_mon_ab.start_time.exists(int'(16'(seq_e - 16'd2))) &&
        start_e - u_mon_ab.start_time[int'(16'(seq_e - 16'd2))] != 2 * FRAME_WORDS * period)
      fail("A: frames are not FRAME_WORDS cycles apart on the pins, the update edge cannot be predicted");
    while ($realtime + (2 + wait_states) * period < start_e + offset - period / 2) @(posedge clk_a);
    reg_write(SIDE_A, addr, value);
    landed = $realtime;
    wait_cycles(SIDE_A, 4);
    if (shrink_done_at.size() != done_seen + 1) begin
      fail($sformatf("A: %s: %0d completions reported to the register block, 1 expected", what,
                     shrink_done_at.size() - done_seen));
      return;
    end
    $display("cycle %0d: %s of %h to 0x%03h at %.1f cycles from the update edge", cycle, what, value, addr,
             (landed - shrink_done_at[done_seen]) / period);
    if (landed - shrink_done_at[done_seen] > period / 2 || shrink_done_at[done_seen] - landed > period / 2)
      fail($sformatf("%s missed the update edge by %.1f cycles", what, (landed - shrink_done_at[done_seen]) / period));
  endtask

  // At r = 1 the frames are exactly FRAME_WORDS cycles apart. A first
  // shrink gives the offset of the completion from the start of E on the
  // pins. A software resize of the slots alone then keeps the removed path
  // out. For a second shrink an APB write of the TX_PATHS shadow is landed
  // on the edge of the update, which must win for the members and the
  // parity field and leave the enables as written, and for a third one a
  // commit.
  task automatic test_shrink_shadow();
    int unsigned p1 = pick_path('0);
    int unsigned p2 = pick_path(8'd1 << p1);
    logic [7:0] kept1 = members & ~(8'd1 << p1);
    logic [7:0] kept2 = kept1 & ~(8'd1 << p2);
    int unsigned target1 = slots < carried(7) ? slots : carried(7);
    int unsigned resized = target1 - 3;
    int unsigned target2 = resized < carried(6) ? resized : carried(6);
    logic [7:0] enabled = paths & ~(8'd1 << p1);
    logic [31:0] written = {8'h00, 8'h80 | 8'(p1), kept1, enabled};
    int unsigned p3 = pick_path((8'd1 << p1) | (8'd1 << p2));
    logic [7:0] kept3 = kept2 & ~(8'd1 << p3);
    int unsigned target3 = target2 < carried(5) ? target2 : carried(5);
    logic [31:0] data;
    int index;
    int unsigned done_seen;
    realtime offset;
    realtime period = period_a;
    int first;
    shrink_start(8, 256);
    hurt_direction(SIDE_A);

`ifdef BL_GATE_LEVEL
    fail("the shadow test needs the register block's ports");
`endif
    // first shrink, and the offset of its completion
    done_seen = shrink_done_at.size();
    fail_paths(8'd1 << p1, "first member lost");
    wait_removed(p1, "first member lost", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "first automatic shrink", data);
    if (shrink_done_at.size() != done_seen + 1 || index < 0) begin
      fail($sformatf("A: %0d completions reported to the register block, 1 expected",
                     shrink_done_at.size() - done_seen));
      return;
    end
    offset = shrink_done_at[done_seen] - u_mon_ab.member_events[index].at;
    $display("the completion comes %.1f cycles after the start of E on the pins", offset / period);
    for (int i = 0; i < 2; i++) begin
      reg_read(SIDE_A, i == 0 ? REG_TX_CONT : REG_TX_CONT + ACTIVE_OFFSET, data);
      if (data[6:0] !== 7'(target1) || data[24:16] !== 9'd256)
        fail($sformatf("A: %s TX_CONT %h after the shrink, %0d slots at slope 256 expected",
                       i != 0 ? "active" : "shadow", data, target1));
      reg_read(SIDE_A, i == 0 ? REG_TX_PATHS : REG_TX_PATHS + ACTIVE_OFFSET, data);
      if (data[23:0] !== {8'h00, kept1, paths})
        fail($sformatf("A: %s TX_PATHS %h after the shrink, members %b expected", i != 0 ? "active" : "shadow", data,
                       kept1));
    end
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p1, 1'b0, target1, 1'b0, "first shrink");

    // another register committed: no request; the slots alone: the path stays out
    reg_write(SIDE_A, REG_TX_SEQ, 32'h0000_1234);
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    wait_side_frames(SIDE_A, 3);
    if (requests_sent() != 1) fail($sformatf("A: %0d requests after a commit of TX_SEQ alone", requests_sent()));
    first = sent_msgs[SIDE_A].size();
    reg_read(SIDE_A, REG_TX_CONT, data);
    reg_write(SIDE_A, REG_TX_CONT, {data[31:7], 7'(resized)});
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    $display("cycle %0d: A commits %0d slots, TX_PATHS untouched", cycle, resized);
    wait_cycles(SIDE_A, 8);
    wait_resize(SIDE_A, 60 * frame_cycles, resized, kept1, "slot resize after the shrink");
    void'(expect_request(first, MSG_TYPE_REQ, {8'(resized), kept1}, MSG_TYPE_SWITCH, "slot resize after the shrink"));

    // second shrink, with a TX_PATHS write on the edge of its update
    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p2, "second member lost");
    land_on_update(kept2, offset, REG_TX_PATHS, written, "TX_PATHS write");
    reg_read(SIDE_A, REG_TX_PATHS, data);
    if (data[23:0] !== {8'h00, kept2, enabled})
      fail($sformatf("A: shadow TX_PATHS %h after a write at the update, enables %b as written and members %b expected",
                     data, enabled, kept2));
    reg_read(SIDE_A, REG_TX_PATHS + ACTIVE_OFFSET, data);
    if (data[23:0] !== {8'h00, kept2, paths})
      fail($sformatf("A: active TX_PATHS %h after a write at the update, members %b expected", data, kept2));
    reg_read(SIDE_A, REG_TX_CONT, data);
    if (data[6:0] !== 7'(target2)) fail($sformatf("A: shadow TX_CONT %h, %0d slots expected", data, target2));
    wait_removed(p2, "second member lost", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "second automatic shrink", data);
    expect_in_force(RESULT_DONE, 1'b1, kept2, 8'h00, target2 << 8, "after the second shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p2, 1'b0, target2, 1'b0, "second shrink");

    // a commit of the enables keeps the target, so it is no request
    reg_write(SIDE_A, REG_TX_PATHS, {16'h0000, kept2, paths});
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    wait_side_frames(SIDE_A, 3);
    if (requests_sent() != 3) fail($sformatf("A: %0d requests, 3 expected", requests_sent()));
    expect_in_force(RESULT_DONE, 1'b1, kept2, 8'h00, target2 << 8, "after a commit of the enables");

    // third shrink, with a commit on the edge of its update: the active set
    // takes the slope from the shadow and the target from the update, which
    // is the target in force, so the commit is no request
    reg_write(SIDE_A, REG_TX_CONT, 32'(target2) | (32'd128 << 16));
    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p3, "third member lost");
    land_on_update(kept3, offset, REG_CMD, 32'd1 << CMD_COMMIT, "commit");
    for (int i = 0; i < 2; i++) begin
      reg_read(SIDE_A, i == 0 ? REG_TX_CONT : REG_TX_CONT + ACTIVE_OFFSET, data);
      if (data[6:0] !== 7'(target3) || data[24:16] !== 9'd128)
        fail($sformatf("A: %s TX_CONT %h after a commit at the update, %0d slots at slope 128 expected",
                       i != 0 ? "active" : "shadow", data, target3));
      reg_read(SIDE_A, i == 0 ? REG_TX_PATHS : REG_TX_PATHS + ACTIVE_OFFSET, data);
      if (data[23:0] !== {8'h00, kept3, paths})
        fail($sformatf("A: %s TX_PATHS %h after a commit at the update, members %b expected",
                       i != 0 ? "active" : "shadow", data, kept3));
    end
    wait_removed(p3, "third member lost", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "third automatic shrink", data);
    wait_side_frames(SIDE_A, 4);
    if (requests_sent() != 4)
      fail($sformatf("A: %0d requests, 4 expected after a commit at the update", requests_sent()));
    expect_in_force(RESULT_DONE, 1'b1, kept3, 8'h00, target3 << 8, "after the third shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p3, 1'b0, target3, 1'b0, "third shrink");
    expect_auto_counts(3, 0, 0, 0, 0, 0, "shadow update");
    expect_shrink_rsz(1, 3, 0, 0, 0, "shadow update");

    heal_paths((8'd1 << p1) | (8'd1 << p2) | (8'd1 << p3));
    final_phase("shadow update");
  endtask

  // -----------------------------------------------------------------------
  // Software commits against the automatic request
  // -----------------------------------------------------------------------

  // Every request copy of A is lost, so the automatic request times out. A
  // software commit while it is due is refused busy, one between the
  // attempts goes through, and the retry after a fresh hold-off removes
  // the member.
  task automatic test_shrink_commit_due();
    int unsigned p = pick_path('0);
    logic [7:0] kept = members & ~(8'd1 << p);
    int unsigned resized = slots - 8;
    int unsigned target = resized < carried(popcount(kept)) ? resized : carried(popcount(kept));
    auto_status_reg_t status;
    logic [31:0] data;
    logic [3:0] txn;
    logic [15:0] arg;
    int first;
    int aborted;
    int retry;
    int index;
    shrink_start(40, 256);
    u_line_ab.msg_hit_req = 1'b1;
    u_line_ab.msg_hit_rsp = 1'b0;
    u_line_ab.msg_hit_frames = 1000;
    u_line_ab.msg_hit_seq = int'(16'(u_mon_ab.tx_seq[0] + 1));
    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p, "member lost with every request copy lost");
    wait_auto_flag(1'b0, 1'b1, 80 * frame_cycles, "automatic request due", status);

    commit_target(SIDE_A, resized, members);
    expect_rsz_status(SIDE_A, RESULT_REFUSED, 1'b1, members, "software commit while due");
    read_auto_status(SIDE_A, status);
    if (!status.due) fail($sformatf("A: AUTO_STATUS %h, the automatic request ended at a refused commit", status));

    wait_auto_outcome(SIDE_A, AUTO_TIMEOUT, 60 * frame_cycles, "automatic request with its copies lost");
    u_line_ab.msg_hit_seq = -1;
    expect_in_force(RESULT_TIMEOUT, 1'b1, members, 8'h00, slots << 8, "after the timeout");
    commit_target(SIDE_A, resized, members);
    expect_rsz_status(SIDE_A, RESULT_BUSY, 1'b1, members, "software commit between attempts");
    wait_resize(SIDE_A, 60 * frame_cycles, resized, members, "software resize between attempts");

    wait_removed(p, "automatic retry", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "automatic retry", data);
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after the retry");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p, 1'b0, target, 1'b0, "after the retry");

    // REQ of the automatic target until ABORT, software's REQ, then the
    // retry no earlier than a hold-off of frames after the ABORT
    first = find_request(0, MSG_TYPE_REQ, txn, arg);
    if (first < 0 || arg !== {8'(slots < carried(popcount(kept)) ? slots : carried(popcount(kept))), kept})
      fail($sformatf("A: first automatic REQ %h", arg));
    if (first < 0) first = 0;
    aborted = first_after(SIDE_A, first, MSG_TYPE_ABORT);
    if (aborted < 0 || sent_msgs[SIDE_A][aborted].req.txn !== txn) begin
      fail("A: the automatic request was not aborted on its timeout");
    end else begin
      first = expect_request(aborted, MSG_TYPE_REQ, {8'(resized), members}, MSG_TYPE_SWITCH,
                             "software request between attempts");
      retry = expect_request(other_request(first, sent_msgs[SIDE_A][first].req.txn), MSG_TYPE_REQ,
                             {8'(target), kept}, MSG_TYPE_SWITCH, "automatic retry");
      if (retry >= 0 && 16'(sent_msgs[SIDE_A][retry].seq - sent_msgs[SIDE_A][aborted].seq) + 2 < 16'(shrink_holdoff))
        fail($sformatf("A: the retry came %0d frames after the timeout, within the hold-off of %0d",
                       16'(sent_msgs[SIDE_A][retry].seq - sent_msgs[SIDE_A][aborted].seq), shrink_holdoff));
    end
    expect_auto_counts(1, 0, 0, 1, 0, 0, "commits around an automatic request");
    expect_shrink_rsz(1, 1, 1, 0, 1, "commits around an automatic request");
    expect_shrink_irq((32'd1 << IRQ_AUTO_DONE) | (32'd1 << IRQ_AUTO_FAIL) | IRQ_RSZ_DONE | IRQ_RSZ_REFUSED |
                      IRQ_RSZ_TIMEOUT, "commits around an automatic request");

    heal_paths(8'd1 << p);
    final_phase("software commits around an automatic request");
  endtask

  // -----------------------------------------------------------------------
  // Parity, and every data member failed
  // -----------------------------------------------------------------------

  // A data member and the parity path fail at the same word: the member
  // leaves at E, then the parity is removed by the next request
  task automatic test_shrink_data_parity();
    int unsigned p = pick_path(8'd1 << parity_path);
    logic [7:0] kept = members & ~(8'd1 << p);
    logic [7:0] field = {1'b1, 4'h0, 3'(parity_path)};
    int unsigned target = slots < carried(popcount(kept)) ? slots : carried(popcount(kept));
    logic [31:0] data;
    int index;
    int parity_index;
    int first;
    shrink_start(8, 256);
    hurt_direction(SIDE_A);
    fail_paths((8'd1 << p) | (8'd1 << parity_path), "data member and parity lost");
    wait_removed(p, "data member and parity lost", index);
    wait_path_left(SIDE_A, parity_path, 100 * frame_cycles, "parity removal", parity_index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "parity removal", data);
    if (index >= 0 && parity_index >= 0) begin
      if (parity_index <= index) fail("A: the parity left before the data member, or with it");
      if (u_mon_ab.member_events[index].new_par !== field || u_mon_ab.member_events[index].new_mask !== kept)
        fail("A: the member's removal changed the parity field");
      if (u_mon_ab.member_events[parity_index].new_par !== 8'h00 ||
          u_mon_ab.member_events[parity_index].new_mask !== kept)
        fail("A: the parity removal changed the members");
    end
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after both removals");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'h00, 1'b1, target, 1'b0, "after both removals");
    first = expect_request(0, MSG_TYPE_REQ, {8'(target), kept}, MSG_TYPE_SWITCH, "member removal");
    void'(expect_request(first + 1, MSG_TYPE_PREQ, {8'h00, kept}, MSG_TYPE_SWITCH, "parity removal"));
    expect_auto_counts(2, 0, 0, 0, 0, 0, "data member and parity lost");
    expect_auto_counters(SIDE_A, "data member and parity lost, against the model");
    expect_shrink_rsz(0, 2, 0, 0, 0, "data member and parity lost");
    expect_shrink_irq((32'd1 << IRQ_AUTO_DONE) | IRQ_RSZ_DONE, "data member and parity lost");
    check_reaction(p, index, OPEN_NONE, target, 256, slots << 8, "data member and parity lost");

    heal_paths((8'd1 << p) | (8'd1 << parity_path));
    final_phase("data member and parity lost at once");
  endtask

  // Every data member fails while the parity path lives, so the far end
  // stays aligned and reports them all: the reports are set aside. Then
  // the whole direction goes dark (no report is taken) and comes back.
  task automatic test_shrink_all_dark();
    logic [7:0] field = {1'b1, 4'h0, 3'(parity_path)};
    auto_report_reg_t report;
    shrink_start(8, 256);
    hurt_direction(SIDE_A);
    fail_paths(members, "every data member lost");
    wait_side_frames(SIDE_A, 3 * shrink_holdoff);
    expect_untouched(members, field, slots, 1'b1, "every data member lost");
    reg_read(SIDE_A, REG_AUTO_REPORT, report);
    if (report.rx_rdef !== members || report.rx_rv !== 1'b1)
      fail($sformatf("A: AUTO_REPORT %h, RDEF %b with RV expected", report, members));
    if (auto_model[SIDE_A].set_asides == 0) fail("the model set no report aside");
    expect_shrink_irq(32'd1 << IRQ_AUTO_ALL_FAILED, "every data member lost");

    darken(SIDE_A, 1'b1);
    $display("cycle %0d: A to B dark", cycle);
    wait_side_frames(SIDE_A, 3 * shrink_holdoff);
    expect_untouched(members, field, slots, 1'b1, "A to B dark");
    reg_read(SIDE_A, REG_AUTO_REPORT, report);
    if (report.rx_rv !== 1'b0) fail($sformatf("A: AUTO_REPORT %h with B's receiver dark", report));

    darken(SIDE_A, 1'b0);
    heal_paths(members);
    wait_side_frames(SIDE_A, 2 * shrink_holdoff);
    expect_untouched(members, field, slots, 1'b0, "A to B back");
    reg_read(SIDE_A, REG_AUTO_REPORT, report);
    if (report.rx_rdef !== 8'h00 || report.rx_rv !== 1'b1)
      fail($sformatf("A: AUTO_REPORT %h, an empty report with RV expected", report));
    final_phase("every data member lost");
  endtask

  // The one data member fails with parity in force. The parity rebuilds it,
  // and the reports, which name every data member, are set aside.
  task automatic test_shrink_last_member();
    int unsigned p = 3;
    logic [7:0] field = {1'b1, 4'h0, 3'(parity_path)};
    auto_report_reg_t report;
    longint unsigned rebuilt;
    shrink_start(8, 256);
    fail_paths(8'd1 << p, "last data member lost");
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    traffic(1'b1);
    wait_side_frames(SIDE_A, 3 * shrink_holdoff);
    expect_untouched(members, field, slots, 1'b1, "last data member lost");
    reg_read(SIDE_A, REG_AUTO_REPORT, report);
    if (report.rx_rdef !== 8'd1 << p || report.rx_rv !== 1'b1)
      fail($sformatf("A: AUTO_REPORT %h, RDEF %b with RV expected", report, 8'd1 << p));
    read_counter(SIDE_B, path_reg(p, PATH_REBUILT), rebuilt);
    if (rebuilt == 0) fail($sformatf("B: no word of path %0d was rebuilt", p));
    expect_shrink_irq(32'd1 << IRQ_AUTO_ALL_FAILED, "last data member lost");
    heal_paths(8'd1 << p);
    final_phase("last data member lost");
  endtask

  // -----------------------------------------------------------------------
  // Reports
  // -----------------------------------------------------------------------

  // A member fails while B to A is dark, so no report arrives and nothing
  // happens. Once the reports come back, the member leaves after a full
  // hold-off of them.
  task automatic test_shrink_reverse_dark();
    int unsigned p = pick_path('0);
    logic [7:0] kept = members & ~(8'd1 << p);
    int unsigned target = slots < carried(popcount(kept)) ? slots : carried(popcount(kept));
    longint unsigned light;
    logic [31:0] data;
    int index;
    shrink_start(8, 256);
    hurt_direction(SIDE_A);
    hurt_direction(SIDE_B);
    darken(SIDE_B, 1'b1);
    $display("cycle %0d: B to A dark", cycle);
    wait_side_frames(SIDE_A, 4);
    fail_paths(8'd1 << p, "member lost with B to A dark");
    wait_side_frames(SIDE_A, 3 * shrink_holdoff);
    expect_untouched(members, 8'h00, slots, 1'b0, "member lost with B to A dark");

    darken(SIDE_B, 1'b0);
    light = cycle;
    $display("cycle %0d: B to A back", cycle);
    wait_removed(p, "member lost with B to A dark", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "automatic shrink", data);
    if (index >= 0 && u_mon_ab.member_events[index].cycle < light + (shrink_holdoff - 1) * frame_cycles)
      fail($sformatf("A: the member left %0d cycles after the reports came back, within the hold-off",
                     u_mon_ab.member_events[index].cycle - light));
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after the automatic shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p, 1'b0, target, 1'b0, "after the automatic shrink");
    void'(expect_request(0, MSG_TYPE_REQ, {8'(target), kept}, MSG_TYPE_SWITCH, "automatic request"));
    expect_auto_counts(1, 0, 0, 0, 0, 0, "B to A dark");
    expect_auto_counters(SIDE_A, "B to A dark, against the model");
    expect_shrink_rsz(0, 1, 0, 0, 0, "B to A dark");
    expect_shrink_irq((32'd1 << IRQ_AUTO_DONE) | IRQ_RSZ_DONE, "B to A dark");
    heal_paths(8'd1 << p);
    wait_rx_locked(SIDE_A, paths, paths, "B to A back");
    final_phase("member lost with B to A dark");
  endtask

  // Path 0 of B to A is dark, so the report comes from a higher path, and
  // the member is removed within the bound
  task automatic test_shrink_reverse_one_dark();
    int unsigned p = pick_path('0);
    logic [7:0] kept = members & ~(8'd1 << p);
    int unsigned target = slots < carried(popcount(kept)) ? slots : carried(popcount(kept));
    auto_report_reg_t report;
    logic [31:0] data;
    int index;
    shrink_start(8, 256);
    hurt_direction(SIDE_B);
    fail_path(SIDE_B, 0, "path 0 of B to A lost");
    wait_side_frames(SIDE_A, 4);
    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p, "member lost with path 0 of B to A dark");
    wait_removed(p, "member lost with path 0 of B to A dark", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "automatic shrink", data);
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after the automatic shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p, 1'b0, target, 1'b0, "after the automatic shrink");
    expect_auto_counts(1, 0, 0, 0, 0, 0, "path 0 of B to A dark");
    expect_auto_counters(SIDE_A, "path 0 of B to A dark, against the model");
    expect_shrink_rsz(0, 1, 0, 0, 0, "path 0 of B to A dark");
    check_reaction(p, index, OPEN_NONE, target, 256, slots << 8, "path 0 of B to A dark");

    // each end's own report names the dark path that it receives
    reg_read(SIDE_A, REG_AUTO_REPORT, report);
    if (report.tx_rv !== 1'b1 || report.tx_rdef !== 8'h01 || report.rx_rdef !== 8'd1 << p || report.rx_rv !== 1'b1)
      fail($sformatf("A: AUTO_REPORT %h, own RDEF 01 and received RDEF %b expected, both with RV", report,
                     8'd1 << p));
    reg_read(SIDE_B, REG_AUTO_REPORT, report);
    if (report.tx_rv !== 1'b1 || report.tx_rdef !== 8'd1 << p || report.rx_rdef !== 8'h01 || report.rx_rv !== 1'b1)
      fail($sformatf("B: AUTO_REPORT %h, own RDEF %b and received RDEF 01 expected, both with RV", report,
                     8'd1 << p));
    heal_path(SIDE_B, 0);
    heal_paths(8'd1 << p);
    wait_rx_locked(SIDE_A, paths, paths, "path 0 of B to A back");
    final_phase("member lost with path 0 of B to A dark");
  endtask

  // With a hold-off of one report, reports that name a member under a bad
  // ID CRC must never be taken: on every path but the last for three
  // frames, then on every path of one frame. A true failure then acts at
  // once.
  task automatic test_shrink_bad_report();
    int unsigned p = pick_path('0);
    logic [7:0] kept = members & ~(8'd1 << p);
    int unsigned target = slots < carried(popcount(kept)) ? slots : carried(popcount(kept));
    logic [15:0] seq;
    longint unsigned value;
    longint unsigned align_err = 0;
    logic [31:0] data;
    auto_report_reg_t report;
    int index;
    shrink_start(1, 256);
    hurt_direction(SIDE_B);
    clear_counters();
    u_line_ba.oh0_hit_lsb = 64 + p;
    u_line_ba.oh0_hit_msb = 64 + p;
    for (int i = 0; i < 4; i++) begin
      seq = u_mon_ba.tx_seq[0] + 16'd2;
      corrupt_report(SIDE_B, seq, i < 3 ? ALL_PATHS >> 1 : ALL_PATHS);
      $display("cycle %0d: RDEF bit %0d of B's frame %0d flipped on paths %b", cycle, p, seq,
               i < 3 ? ALL_PATHS >> 1 : ALL_PATHS);
      wait_until_seq(SIDE_B, seq + 16'd1);
      if (i == 2) wait_side_frames(SIDE_B, 4);
    end
    u_line_ba.oh0_hit_seq = -1;
    wait_side_frames(SIDE_A, 8);
    expect_untouched(members, 8'h00, slots, 1'b0, "reports with a bad ID CRC");
    reg_read(SIDE_A, REG_AUTO_REPORT, report);
    if (report.rx_rdef !== 8'h00) fail($sformatf("A: AUTO_REPORT %h after the bad reports", report));
    for (int q = 0; q < NUM_PATHS; q++) begin
      read_counter(SIDE_A, path_reg(q, PATH_ALIGN_ERR), value);
      align_err += value;
    end
    if (u_line_ba.oh0_hits_done != 4 * NUM_PATHS - 3 || align_err != u_line_ba.oh0_hits_done)
      fail($sformatf("A: ALIGN_ERR sums to %0d, %0d words 0 were hit", align_err, u_line_ba.oh0_hits_done));

    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p, "member lost with a hold-off of one");
    wait_removed(p, "member lost with a hold-off of one", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "automatic shrink", data);
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after the automatic shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p, 1'b0, target, 1'b0, "after the automatic shrink");
    expect_auto_counts(1, 0, 0, 0, 0, 0, "reports with a bad ID CRC");
    expect_auto_counters(SIDE_A, "reports with a bad ID CRC, against the model");
    check_reaction(p, index, OPEN_NONE, target, 256, slots << 8, "member lost with a hold-off of one");
    heal_paths(8'd1 << p);
    final_phase("reports with a bad ID CRC");
  endtask

  // B to A goes dark once A's automatic REQ is on the line, so no ACK
  // comes back and the request times out. With the reports back, the retry
  // after a fresh hold-off removes the member.
  task automatic test_shrink_timeout_retry();
    int unsigned p = pick_path('0);
    logic [7:0] kept = members & ~(8'd1 << p);
    int unsigned target = slots < carried(popcount(kept)) ? slots : carried(popcount(kept));
    logic [31:0] data;
    logic [3:0] txn;
    logic [15:0] arg;
    longint unsigned light;
    int first;
    int aborted;
    int retry;
    int index;
    int unsigned waited = 0;
    shrink_start(8, 256);
    hurt_direction(SIDE_A);
    hurt_direction(SIDE_B);
    fail_paths(8'd1 << p, "member lost");
    while (first_msg(SIDE_A, 1'b0, MSG_TYPE_REQ) < 0) begin
      wait_cycles(SIDE_A, 1);
      if (++waited > 60 * frame_cycles) begin
        fail("A: no automatic REQ on the line");
        break;
      end
    end
    darken(SIDE_B, 1'b1);
    $display("cycle %0d: B to A dark after A's REQ", cycle);
    wait_auto_outcome(SIDE_A, AUTO_TIMEOUT, 60 * frame_cycles, "automatic request without an answer");
    expect_in_force(RESULT_TIMEOUT, 1'b1, members, 8'h00, slots << 8, "after the timeout");
    darken(SIDE_B, 1'b0);
    light = cycle;
    $display("cycle %0d: B to A back", cycle);

    wait_removed(p, "automatic retry", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "automatic retry", data);
    if (index >= 0 && u_mon_ab.member_events[index].cycle < light + (shrink_holdoff - 1) * frame_cycles)
      fail($sformatf("A: the retry removed the member %0d cycles after the reports came back, within the hold-off",
                     u_mon_ab.member_events[index].cycle - light));
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after the retry");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p, 1'b0, target, 1'b0, "after the retry");
    first = find_request(0, MSG_TYPE_REQ, txn, arg);
    aborted = first_after(SIDE_A, first, MSG_TYPE_ABORT);
    if (first < 0 || arg !== {8'(target), kept} || aborted < 0 || sent_msgs[SIDE_A][aborted].req.txn !== txn) begin
      fail($sformatf("A: the first automatic REQ %h was not aborted on its timeout", arg));
    end else begin
      retry = expect_request(aborted, MSG_TYPE_REQ, {8'(target), kept}, MSG_TYPE_SWITCH, "automatic retry");
      if (retry >= 0 && 16'(sent_msgs[SIDE_A][retry].seq - sent_msgs[SIDE_A][aborted].seq) + 2 < 16'(shrink_holdoff))
        fail($sformatf("A: the retry came %0d frames after the timeout", 16'(sent_msgs[SIDE_A][retry].seq -
                                                                              sent_msgs[SIDE_A][aborted].seq)));
    end
    expect_auto_counts(1, 0, 0, 1, 0, 0, "automatic request timed out");
    expect_shrink_rsz(0, 1, 0, 0, 1, "automatic request timed out");
    expect_shrink_irq((32'd1 << IRQ_AUTO_DONE) | (32'd1 << IRQ_AUTO_FAIL) | IRQ_RSZ_DONE | IRQ_RSZ_TIMEOUT,
                      "automatic request timed out");
    expect_far_idle(SIDE_B, "after the retry");
    heal_paths(8'd1 << p);
    wait_rx_locked(SIDE_A, paths, paths, "B to A back");
    final_phase("automatic request timed out");
  endtask

  // -----------------------------------------------------------------------
  // AUTO_EN cleared
  // -----------------------------------------------------------------------

  // A's transmit side restarts at 8 slots and a member fails in the
  // hold-off after the reset, so the automatic request is due but waits.
  // AUTO_EN cleared then starts nothing, and set again it acts after a
  // fresh hold-off.
  task automatic test_shrink_disable_due();
    int unsigned p = pick_path('0);
    logic [7:0] kept = members & ~(8'd1 << p);
    auto_status_reg_t status;
    logic [31:0] data;
    longint unsigned enabled_at;
    int index;
    shrink_start(4, 256);
    shrink_reset(SIDE_A, 1'b1);
    read_auto_status(SIDE_A, status);
    if (status !== '0) fail($sformatf("A: AUTO_STATUS %h after the transmit reset", status));
    sent_msgs[SIDE_A].delete();
    commit_target(SIDE_A, 8, members);
    expect_outcome(SIDE_A, RESULT_DONE, 8, members, "bring-up at 8 slots");
    recover("after the transmit reset of A");

    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p, "member lost in the hold-off");
    wait_auto_flag(1'b0, 1'b1, SHRINK_HOLD_OFF * frame_cycles, "automatic request due", status);
    if (status.open !== 1'b0 || u_mon_ab.tx_seq[0] + 2 >= SHRINK_HOLD_OFF)
      fail($sformatf("A: AUTO_STATUS %h at frame %0d, due and waiting for the hold-off expected", status,
                     u_mon_ab.tx_seq[0]));
    auto_set(SIDE_A, 1'b0, shrink_holdoff, 256);
    wait_cycles(SIDE_A, 16);
    read_auto_status(SIDE_A, status);
    if (status.due !== 1'b0 || status.open !== 1'b0)
      fail($sformatf("A: AUTO_STATUS %h with AUTO_EN cleared", status));
    wait_until_seq(SIDE_A, 16'(SHRINK_HOLD_OFF + 4 * shrink_holdoff));
    if (requests_sent() != 0) fail($sformatf("A: %0d requests with AUTO_EN cleared", requests_sent()));
    expect_in_force(RESULT_DONE, 1'b0, members, 8'h00, 8 << 8, "AUTO_EN cleared");

    auto_set(SIDE_A, 1'b1, shrink_holdoff, 256);
    enabled_at = cycle;
    wait_removed(p, "AUTO_EN set again", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "automatic shrink", data);
    if (index >= 0 && u_mon_ab.member_events[index].cycle < enabled_at + (shrink_holdoff - 1) * frame_cycles)
      fail("A: the member left within a hold-off of AUTO_EN set again");
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, 8 << 8, "after the automatic shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p, 1'b0, 8, 1'b0, "after the automatic shrink");
    void'(expect_request(0, MSG_TYPE_REQ, {8'd8, kept}, MSG_TYPE_SWITCH, "automatic request"));
    expect_auto_counts(1, 0, 0, 0, 0, 0, "AUTO_EN cleared while due");
    expect_shrink_rsz(0, 1, 0, 0, 0, "AUTO_EN cleared while due");
    heal_paths(8'd1 << p);
    final_phase("AUTO_EN cleared while due");
  endtask

  // AUTO_EN is cleared while the automatic request is open, by a commit
  // that keeps its target, and the request completes. A second member that
  // fails meanwhile stays until AUTO_EN is set again, and AUTO_EN cleared
  // once more while that one is open, by a commit that is refused.
  task automatic test_shrink_disable_open();
    int unsigned p1 = pick_path('0);
    int unsigned p2 = pick_path(8'd1 << p1);
    logic [7:0] kept1 = members & ~(8'd1 << p1);
    logic [7:0] kept2 = kept1 & ~(8'd1 << p2);
    int unsigned target1 = slots < carried(7) ? slots : carried(7);
    int unsigned target2 = target1 < carried(6) ? target1 : carried(6);
    auto_status_reg_t status;
    logic [31:0] data;
    int index;
    shrink_start(8, 64);
    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p1, "first member lost");
    wait_auto_flag(1'b1, 1'b1, 60 * frame_cycles, "automatic request open", status);
    reg_write(SIDE_A, REG_TX_CONT, 32'(status.slots) | (32'd256 << 16));
    reg_write(SIDE_A, REG_TX_PATHS, 32'(paths) | (32'(members & ~status.removed) << 8));
    auto_set(SIDE_A, 1'b0, shrink_holdoff, 64);
    wait_cycles(SIDE_A, 8);
    read_auto_status(SIDE_A, status);
    if (status.open !== 1'b1) fail($sformatf("A: AUTO_STATUS %h, the open request ended at AUTO_EN cleared", status));
    wait_removed(p1, "AUTO_EN cleared while open", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "automatic shrink", data);
    expect_in_force(RESULT_DONE, 1'b1, kept1, 8'h00, target1 << 8, "after the automatic shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p1, 1'b0, target1, 1'b0, "after the automatic shrink");

    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p2, "second member lost with AUTO_EN cleared");
    wait_side_frames(SIDE_A, 3 * shrink_holdoff);
    if (requests_sent() != 1) fail($sformatf("A: %0d requests, 1 expected with AUTO_EN cleared", requests_sent()));
    read_auto_status(SIDE_A, status);
    if (status.due !== 1'b0) fail($sformatf("A: AUTO_STATUS %h with AUTO_EN cleared", status));

    // set again, and cleared by a commit of the shadow as it stands: its
    // target is refused, AUTO_EN is cleared all the same, and the open
    // request completes
    auto_set(SIDE_A, 1'b1, shrink_holdoff, 256);
    wait_auto_flag(1'b1, 1'b1, 60 * frame_cycles, "second automatic request open", status);
    auto_set(SIDE_A, 1'b0, shrink_holdoff, 256);
    wait_cycles(SIDE_A, 8);
    expect_rsz_status(SIDE_A, RESULT_REFUSED, 1'b1, kept1, "AUTO_EN cleared with the shadow as it stood");
    reg_read(SIDE_A, REG_TX_AUTO + ACTIVE_OFFSET, data);
    if (data[0] !== 1'b0) fail($sformatf("A: active TX_AUTO %h after a refused commit that cleared AUTO_EN", data));
    wait_removed(p2, "AUTO_EN cleared at a refused commit", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "second automatic shrink", data);
    expect_in_force(RESULT_DONE, 1'b1, kept2, 8'h00, target2 << 8, "after the second shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p2, 1'b0, target2, 1'b0, "after the second shrink");
    expect_auto_counts(2, 0, 0, 0, 0, 0, "AUTO_EN cleared while open");
    expect_shrink_rsz(0, 2, 1, 0, 0, "AUTO_EN cleared while open");
    heal_paths((8'd1 << p1) | (8'd1 << p2));
    final_phase("AUTO_EN cleared while open");
  endtask

  // -----------------------------------------------------------------------
  // Resets in the middle of an automatic shrink
  // -----------------------------------------------------------------------

  // The automatic ramp runs at a quarter slot per frame when a soft reset
  // hits one side. A transmit reset of A drops the shrink, and the request
  // comes again once the hold-off after the reset is over. Any other reset
  // lets the ramp run to its end.
  task automatic test_shrink_reset(int side, bit tx);
    int unsigned p = pick_path('0);
    logic [7:0] kept = members & ~(8'd1 << p);
    int unsigned target = slots < carried(popcount(kept)) ? slots : carried(popcount(kept));
    auto_status_reg_t status;
    auto_report_reg_t report;
    logic [31:0] data;
    int index;
    bit requester_reset = side == SIDE_A && tx;
    shrink_start(8, 64);
    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p, "member lost");
    wait_auto_flag(1'b1, 1'b1, 60 * frame_cycles, "automatic request open", status);
    do begin
      wait_cycles(SIDE_A, 32);
      reg_read(SIDE_A, REG_RSZ_SLOTS, data);
    end while (data[14:0] >= 15'(slots << 8));
    $display("cycle %0d: automatic ramp at %0d/256 slots", cycle, data[14:0]);
    shrink_reset(side, tx);

    if (requester_reset) begin
      read_auto_status(SIDE_A, status);
      if (status !== '0) fail($sformatf("A: AUTO_STATUS %h after the transmit reset", status));
      expect_rsz_status(SIDE_A, RESULT_IDLE, 1'b0, 8'h00, "after the transmit reset");
      expect_slots_now(SIDE_A, 0, "after the transmit reset");
      sent_msgs[SIDE_A].delete();
      commit_target(SIDE_A, 8, members);
      expect_outcome(SIDE_A, RESULT_DONE, 8, members, "bring-up at 8 slots");
      wait_auto_flag(1'b0, 1'b1, SHRINK_HOLD_OFF * frame_cycles, "automatic request due", status);
      if (status.open !== 1'b0 || u_mon_ab.tx_seq[0] + 2 >= SHRINK_HOLD_OFF)
        fail($sformatf("A: AUTO_STATUS %h at frame %0d, due and waiting for the hold-off expected", status,
                       u_mon_ab.tx_seq[0]));
      target = 8;
    end else begin
      if (side == SIDE_A) begin
        read_auto_status(SIDE_A, status);
        reg_read(SIDE_A, REG_AUTO_REPORT, report);
        if (status.open !== 1'b1 || status.due !== 1'b1)
          fail($sformatf("A: AUTO_STATUS %h, the open request ended at the receive reset", status));
        if ({report.tx_rt, report.tx_rv, report.tx_rdef} !== '0)
          fail($sformatf("A: AUTO_REPORT %h, own report not cleared by the receive reset", report));
      end else if (tx) begin
        reg_write(SIDE_B, REG_CMD, 32'd1 << CMD_COMMIT);
      end
    end

    wait_removed(p, "automatic shrink across the reset", index);
    wait_outcome(SIDE_A, 200 * frame_cycles, "automatic shrink", data);
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after the automatic shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p, 1'b0, target, 1'b0, "after the automatic shrink");
    if (requester_reset) begin
      if (first_msg(SIDE_A, 1'b0, MSG_TYPE_REQ) >= 0 &&
          sent_msgs[SIDE_A][first_msg(SIDE_A, 1'b0, MSG_TYPE_REQ)].seq + 1 < SHRINK_HOLD_OFF)
        fail($sformatf("A: automatic REQ in frame %0d after the transmit reset, inside the hold-off",
                       sent_msgs[SIDE_A][first_msg(SIDE_A, 1'b0, MSG_TYPE_REQ)].seq));
      void'(expect_request(0, MSG_TYPE_REQ, {8'(target), kept}, MSG_TYPE_SWITCH, "request after the reset"));
    end
    if (side == SIDE_B && tx) expect_outcome(SIDE_B, RESULT_DONE, slots, members, "bring-up of B");
    expect_auto_counts(1, 0, 0, 0, 0, 0, "reset in an automatic shrink");
    expect_shrink_rsz(0, 1, 0, 0, 0, "reset in an automatic shrink");
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    heal_paths(8'd1 << p);
    recover("after the reset");
    for (int s = 0; s < SIDES; s++) expect_far_idle(s, "after the reset");
    final_phase($sformatf("%s reset of %s in an automatic shrink", tx ? "transmit" : "receive", side_name(side)));
  endtask

  // The sequence number wraps while the automatic ramp runs at an eighth
  // of a slot per frame
  task automatic test_shrink_seq_wrap();
    int unsigned p = pick_path('0);
    logic [7:0] kept = members & ~(8'd1 << p);
    int unsigned target = slots < carried(popcount(kept)) ? slots : carried(popcount(kept));
    auto_status_reg_t status;
    logic [31:0] data;
    int index;
    int unsigned waited = 0;
    traffic(1'b1);
    wait_ramp_done();
    shrink_holdoff = 8;
    auto_set(SIDE_A, 1'b1, shrink_holdoff, 32);
    auto_sync(SIDE_A);
    for (int side = 0; side < SIDES; side++) begin
      reg_write(side, REG_IRQ_STATUS, 32'hFFFF_FFFF);
      sent_msgs[side].delete();
    end
    if (16'(16'h0000 - u_mon_ab.tx_seq[0]) < 16'd40)
      fail($sformatf("A at frame %h after the bring-up, too close to the wrap", u_mon_ab.tx_seq[0]));
    while (16'(16'h0000 - u_mon_ab.tx_seq[0]) > 16'd40) begin
      @(posedge clk_a);
      if (++waited > 300 * frame_cycles) break;
    end
    hurt_direction(SIDE_A);
    fail_paths(8'd1 << p, "member lost before the wrap");
    while (u_mon_ab.tx_seq[0] != 16'h0000) @(posedge clk_a);
    reg_read(SIDE_A, REG_RSZ_SLOTS, data);
    read_auto_status(SIDE_A, status);
    $display("cycle %0d: sequence wrapped at %0d/256 slots, AUTO_STATUS %h", cycle, data[14:0], status);
    if (data[14:0] <= 15'(target << 8) || data[14:0] >= 15'(slots << 8) || !status.open)
      fail($sformatf("A: the sequence wrapped at %0d/256 slots, outside the automatic ramp", data[14:0]));
    wait_removed(p, "automatic ramp over the wrap", index);
    wait_outcome(SIDE_A, 100 * frame_cycles, "automatic shrink", data);
    expect_in_force(RESULT_DONE, 1'b1, kept, 8'h00, target << 8, "after the automatic shrink");
    expect_auto_fields(AUTO_DONE, PREEMPT_NONE, 1'b0, 8'd1 << p, 1'b0, target, 1'b0, "after the automatic shrink");
    expect_auto_counts(1, 0, 0, 0, 0, 0, "ramp over the wrap");
    expect_auto_counters(SIDE_A, "ramp over the wrap, against the model");
    expect_counter(SIDE_B, CNT_REALIGN, 0, "REALIGN");
    check_reaction(p, index, OPEN_NONE, target, 32, slots << 8, "automatic ramp over the wrap");
    heal_paths(8'd1 << p);
    final_phase("automatic ramp over the sequence wrap");
  endtask

  task automatic run_auto_cases(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "top_shrink_preempt_ramp_fast": test_shrink_preempt_ramp(256);
      "top_shrink_preempt_ramp_slow": test_shrink_preempt_ramp(64);
      "top_shrink_preempt_request": test_shrink_preempt_request();
      "top_shrink_two_close": test_shrink_two_close();
      "top_shrink_preempt_auto": test_shrink_preempt_auto();
      "top_shrink_shadow": test_shrink_shadow();
      "top_shrink_commit_due": test_shrink_commit_due();
      "top_shrink_data_parity": test_shrink_data_parity();
      "top_shrink_all_dark": test_shrink_all_dark();
      "top_shrink_last_member": test_shrink_last_member();
      "top_shrink_reverse_dark": test_shrink_reverse_dark();
      "top_shrink_reverse_one_dark": test_shrink_reverse_one_dark();
      "top_shrink_bad_report": test_shrink_bad_report();
      "top_shrink_timeout_retry": test_shrink_timeout_retry();
      "top_shrink_disable_due": test_shrink_disable_due();
      "top_shrink_disable_open": test_shrink_disable_open();
      "top_shrink_reset_tx_a": test_shrink_reset(SIDE_A, 1'b1);
      "top_shrink_reset_rx_a": test_shrink_reset(SIDE_A, 1'b0);
      "top_shrink_reset_tx_b": test_shrink_reset(SIDE_B, 1'b1);
      "top_shrink_reset_rx_b": test_shrink_reset(SIDE_B, 1'b0);
      "top_shrink_seq_wrap": test_shrink_seq_wrap();
      default: handled = 1'b0;
    endcase
  endtask

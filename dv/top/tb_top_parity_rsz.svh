// Parity member reconfigurations, refusals and NACKs under traffic, included in tb_top

  // Parity request and the answers to it, which echo its argument
  localparam logic [3:0] MSG_TYPE_PREQ = 4'd6;
  localparam logic [3:0] MSG_TYPE_PACK = 4'd12;
  localparam logic [3:0] MSG_TYPE_PNACK = 4'd13;
  localparam logic [3:0] MSG_TYPE_PNACK_LOCK = 4'd14;
  localparam logic [3:0] MSG_TYPE_PNACK_WINDOW = 4'd15;

  // Membership of A's direction as the test drives it, for the checks
  int unsigned prz_slots;
  logic [7:0]  prz_members;
  logic [7:0]  prz_parity;
  int unsigned prz_done;
  int unsigned prz_refused;
  int unsigned prz_nacked;
  int unsigned prz_timeout;

  // Counters cleared, and the resize outcomes counted again from zero
  task automatic clear_parity_counts();
    clear_counters();
    prz_done = 0;
    prz_refused = 0;
    prz_nacked = 0;
    prz_timeout = 0;
  endtask

  // {PV, reserved, PIDX} of a path, or no parity for a negative path
  function automatic logic [7:0] parity_field(int path);
    return path < 0 ? 8'h00 : {1'b1, 4'h0, 3'(path)};
  endfunction

  function automatic logic [7:0] parity_mask();
    return prz_parity[7] ? 8'd1 << prz_parity[2:0] : 8'h00;
  endfunction

  function automatic string parity_text(logic [7:0] field);
    return field[7] ? $sformatf("parity on path %0d", field[2:0]) : "no parity";
  endfunction

  // -----------------------------------------------------------------------
  // Commits and their outcome
  // -----------------------------------------------------------------------

  task automatic commit_membership(int side, int unsigned target_slots, logic [7:0] target_members,
                                   logic [7:0] field, logic [7:0] enabled);
    reg_write(side, REG_TX_CONT, 32'(target_slots) | (32'd256 << 16));
    reg_write(side, REG_TX_PATHS, 32'(enabled) | (32'(target_members) << 8) | (32'(field) << 16));
    reg_write(side, REG_CMD, 32'd1 << CMD_COMMIT);
    $display("cycle %0d: %s commits %0d slots, members %b, %s, paths %b", cycle, side_name(side), target_slots,
             target_members, parity_text(field), enabled);
    wait_cycles(side, 8);
  endtask

  task automatic expect_membership(int side, logic [2:0] result, bit busy, int unsigned slots_now,
                                   logic [7:0] members_now, logic [7:0] field, string what);
    logic [31:0] status;
    logic [31:0] data;
    reg_read(side, REG_RSZ_STATUS, status);
    reg_read(side, REG_RSZ_SLOTS, data);
    if (status[2:0] !== result || status[RSZ_STATUS_BUSY] !== busy || status[15:8] !== members_now ||
        status[23:16] !== field)
      fail($sformatf("%s: %s: RSZ_STATUS %h, result %0d busy %0d members %b parity %h expected", side_name(side),
                     what, status, result, busy, members_now, field));
    if (data[14:0] !== 15'(slots_now << 8))
      fail($sformatf("%s: %s: RSZ_SLOTS %h, %0d slots expected", side_name(side), what, data, slots_now));
  endtask

  // The frames on the line from `side` carry the members and parity field
  task automatic expect_line_parity(int side, logic [7:0] members_now, logic [7:0] field, string what);
    jc_t jc;
    wait_side_frames(side, 3);
    jc = side == SIDE_A ? u_mon_ab.prev_jc : u_mon_ba.prev_jc;
    if (jc[15:8] !== members_now || jc[7:0] !== field)
      fail($sformatf("%s: after %s the JC on the line has members %b parity %h, %b and %h expected", side_name(side),
                     what, jc[15:8], jc[7:0], members_now, field));
  endtask

  // The far end demaps with the members and parity field: RX_JC shows them
  // once the frames after S have passed its deskew
  task automatic expect_rx_parity(int side, logic [7:0] members_now, logic [7:0] field, string what);
    logic [31:0] data;
    int unsigned waited = 0;
    int unsigned limit = (DESKEW_WORDS / FRAME_WORDS + 16) * frame_cycles + skew_cycles;
    forever begin
      reg_read(side, REG_RX_JC, data);
      if (data[23:16] === members_now && data[31:24] === field) break;
      if (waited > limit) begin
        fail($sformatf("%s: %s: RX_JC %h, members %b and parity %h never shown", side_name(side), what, data,
                       members_now, field));
        return;
      end
      wait_cycles(side, 64);
      waited += 67;
    end
    wait_cycles(side, 2 * frame_cycles);
    reg_read(side, REG_RX_JC, data);
    if (data[23:16] !== members_now || data[31:24] !== field)
      fail($sformatf("%s: %s: RX_JC %h, members %b parity %h shown and then lost", side_name(side), what, data,
                     members_now, field));
  endtask

  // A commit of A refused at once, with nothing changed and nothing sent
  task automatic expect_parity_refused(int unsigned target_slots, logic [7:0] target_members, logic [7:0] field,
                                       logic [7:0] enabled, string what);
    logic [31:0] data;
    int unsigned requests;
    int unsigned waited = 0;
    sent_msgs[SIDE_A].delete();
    commit_membership(SIDE_A, target_slots, target_members, field, enabled);
    reg_read(SIDE_A, REG_RSZ_STATUS, data);
    while (data[2:0] == RESULT_BUSY && waited < 3 * frame_cycles) begin
      wait_cycles(SIDE_A, 16);
      waited += 19;
      reg_read(SIDE_A, REG_RSZ_STATUS, data);
    end
    prz_refused++;
    expect_membership(SIDE_A, RESULT_REFUSED, 1'b0, prz_slots, prz_members, prz_parity, what);
    expect_counter(SIDE_A, CNT_RSZ_REFUSED, prz_refused, {"RSZ_REFUSED after ", what});
    reg_read(SIDE_A, REG_TX_PATHS + ACTIVE_OFFSET, data);
    if (data[23:16] !== field || data[15:8] !== target_members)
      fail($sformatf("A: %s: active TX_PATHS %h does not hold the refused members %b and parity %h", what, data,
                     target_members, field));
    check_resize_irq(SIDE_A, IRQ_RSZ_REFUSED, what);
    wait_side_frames(SIDE_A, 2);
    requests = count_msgs(SIDE_A, 1'b0, MSG_TYPE_PREQ) + count_msgs(SIDE_A, 1'b0, MSG_TYPE_REQ);
    if (requests != 0) fail($sformatf("A: %s: %0d requests on the line after a refusal", what, requests));
    expect_line_parity(SIDE_A, prz_members, prz_parity, what);
  endtask

  // Index in the far end's response channel of its first answer to `txn`
  function automatic int first_answer(int side, logic [3:0] txn);
    for (int i = 0; i < sent_msgs[side].size(); i++)
      if (sent_msgs[side][i].rsp.txn == txn && sent_msgs[side][i].rsp.mtype[3]) return i;
    return -1;
  endfunction

  // The far end's answer to transaction `txn` of `side`: its type and the
  // request's argument, repeated unchanged in every copy
  function automatic void check_answer(int side, logic [3:0] txn, logic [3:0] answer, logic [15:0] arg,
                                       string what);
    int far = other_side(side);
    int index = first_answer(far, txn);
    if (index < 0) begin
      fail($sformatf("%s: %s: no answer to transaction %0d", side_name(far), what, txn));
      return;
    end
    for (int i = index; i < sent_msgs[far].size(); i++) begin
      msg_t rsp = sent_msgs[far][i].rsp;
      if (rsp.txn != txn || !rsp.mtype[3]) continue;
      if (rsp.mtype !== answer || rsp.arg !== arg) begin
        fail($sformatf("%s: %s: answer type %0d argument %h to transaction %0d in frame %0d, type %0d argument %h expected",
                       side_name(far), what, rsp.mtype, rsp.arg, txn, sent_msgs[far][i].seq, answer, arg));
        return;
      end
    end
  endfunction

  // First request-channel message of `mtype` from `index` on. The channel
  // repeats the last outcome until the next request, so an outcome is only
  // looked for after its request.
  function automatic int first_after(int side, int index, logic [3:0] mtype);
    if (index < 0) return -1;
    for (int i = index; i < sent_msgs[side].size(); i++) if (sent_msgs[side][i].req.mtype == mtype) return i;
    return -1;
  endfunction

  // A's own parity request on the line: a PREQ with the target, never a REQ,
  // the far end's answer, then SWITCH or ABORT of the same number
  function automatic void check_preq(logic [7:0] field, logic [7:0] mask_in_force, logic [3:0] answer,
                                     string what);
    int index = first_msg(SIDE_A, 1'b0, MSG_TYPE_PREQ);
    logic [3:0] txn;
    logic [3:0] closing = answer == MSG_TYPE_PACK ? MSG_TYPE_SWITCH : MSG_TYPE_ABORT;
    int closed;
    if (index < 0) begin
      fail($sformatf("A: %s: no PREQ on the line", what));
      return;
    end
    txn = sent_msgs[SIDE_A][index].req.txn;
    if (sent_msgs[SIDE_A][index].req.arg !== {field, mask_in_force})
      fail($sformatf("A: %s: PREQ argument %h, %h expected", what, sent_msgs[SIDE_A][index].req.arg,
                     {field, mask_in_force}));
    if (count_msgs(SIDE_A, 1'b0, MSG_TYPE_REQ) != 0) fail($sformatf("A: %s: a REQ for a parity change", what));
    check_answer(SIDE_A, txn, answer, {field, mask_in_force}, what);
    closed = first_after(SIDE_A, index, closing);
    if (closed < 0 || sent_msgs[SIDE_A][closed].req.txn !== txn)
      fail($sformatf("A: %s: the PREQ(%0d) is not followed by %s of the same number", what, txn,
                     closing == MSG_TYPE_SWITCH ? "SWITCH" : "ABORT"));
  endfunction

  // The JC copies sent for frame S - 1 carry the old parity field and those
  // for frame S the new one, where S is named by A's SWITCH
  function automatic void check_switch_frame(logic [7:0] old_field, logic [7:0] new_field, string what);
    int index = first_after(SIDE_A, first_msg(SIDE_A, 1'b0, MSG_TYPE_PREQ), MSG_TYPE_SWITCH);
    logic [15:0] switch_seq;
    int unsigned earlier = 0;
    int unsigned later = 0;
    if (index < 0) return;
    switch_seq = sent_msgs[SIDE_A][index].req.arg;
    for (int i = 0; i < u_mon_ab.recent_jc.size(); i++) begin
      logic [7:0] field = u_mon_ab.recent_jc[i][7:0];
      if (u_mon_ab.recent_seq[i] == 16'(switch_seq - 1)) begin
        earlier++;
        if (field !== old_field)
          fail($sformatf("A: %s: JC of frame %0d, before S, carries parity %h, %h expected", what,
                         u_mon_ab.recent_seq[i], field, old_field));
      end else if (u_mon_ab.recent_seq[i] == switch_seq) begin
        later++;
        if (field !== new_field)
          fail($sformatf("A: %s: JC of frame S = %0d carries parity %h, %h expected", what, switch_seq, field,
                         new_field));
      end
    end
    if (earlier == 0 || later == 0)
      fail($sformatf("A: %s: the JC copies of frames %0d and %0d around S were not seen", what, switch_seq - 1,
                     switch_seq));
  endfunction

  // A parity reconfiguration of A that must complete: status, line, far end
  // and the handshake on the line
  task automatic parity_change(logic [7:0] field, string what);
    logic [31:0] status;
    sent_msgs[SIDE_A].delete();
    sent_msgs[SIDE_B].delete();
    commit_membership(SIDE_A, prz_slots, prz_members, field, paths);
    wait_outcome(SIDE_A, 200 * frame_cycles, what, status);
    check_switch_frame(prz_parity, field, what);
    prz_done++;
    prz_parity = field;
    expect_membership(SIDE_A, RESULT_DONE, 1'b0, prz_slots, prz_members, prz_parity, what);
    expect_line_parity(SIDE_A, prz_members, prz_parity, what);
    expect_rx_parity(SIDE_B, prz_members, prz_parity, what);
    check_preq(field, prz_members, MSG_TYPE_PACK, what);
    expect_far_idle(SIDE_B, what);
    expect_rsz_counters(SIDE_A, prz_done, prz_refused, prz_nacked, prz_timeout);
    check_resize_irq(SIDE_A, IRQ_RSZ_DONE, what);
    expect_rows_repaired(what);
  endtask

  // Since the last counter clear no row of B had a parity mismatch or an
  // erasure beyond repair
  task automatic expect_rows_repaired(string what);
    expect_counter(SIDE_B, CNT_PAR_UNREC, 0, {"PAR_UNREC after ", what});
    expect_counter(SIDE_B, CNT_PAR_MISMATCH, 0, {"PAR_MISMATCH after ", what});
  endtask

  // A slot or member change of A with the parity field kept
  task automatic membership_change(int unsigned target_slots, logic [7:0] target_members, string what);
    commit_membership(SIDE_A, target_slots, target_members, prz_parity, paths);
    wait_resize(SIDE_A, (2 * MAX_SLOTS + 60) * frame_cycles, target_slots, target_members, what);
    prz_done++;
    prz_slots = target_slots;
    prz_members = target_members;
    expect_membership(SIDE_A, RESULT_DONE, 1'b0, prz_slots, prz_members, prz_parity, what);
    expect_line_parity(SIDE_A, prz_members, prz_parity, what);
    expect_rx_parity(SIDE_B, prz_members, prz_parity, what);
    expect_rsz_counters(SIDE_A, prz_done, prz_refused, prz_nacked, prz_timeout);
    check_resize_irq(SIDE_A, IRQ_RSZ_DONE, what);
    expect_rows_repaired(what);
  endtask

  // A parity request of A that the far end refuses with the answer given
  task automatic parity_nacked(logic [7:0] field, logic [3:0] answer, string what);
    logic [31:0] status;
    sent_msgs[SIDE_A].delete();
    sent_msgs[SIDE_B].delete();
    commit_membership(SIDE_A, prz_slots, prz_members, field, paths);
    wait_outcome(SIDE_A, 200 * frame_cycles, what, status);
    prz_nacked++;
    expect_membership(SIDE_A, RESULT_NACKED, 1'b0, prz_slots, prz_members, prz_parity, what);
    wait_side_frames(SIDE_A, 4);
    check_preq(field, prz_members, answer, what);
    if (count_msgs(SIDE_B, 1'b1, MSG_TYPE_PACK) != 0 || count_msgs(SIDE_B, 1'b1, MSG_TYPE_ACK) != 0)
      fail($sformatf("B: %s: an ACK was sent", what));
    expect_line_parity(SIDE_A, prz_members, prz_parity, what);
    expect_far_idle(SIDE_B, what);
    expect_rsz_counters(SIDE_A, prz_done, prz_refused, prz_nacked, prz_timeout);
    check_resize_irq(SIDE_A, IRQ_RSZ_NACKED, what);
  endtask

  // -----------------------------------------------------------------------
  // Paths of A to B lost while parity is in force
  // -----------------------------------------------------------------------

  task automatic wait_rx_locked(int side, logic [7:0] locked, logic [7:0] in_window, string what);
    logic [31:0] status;
    int unsigned waited = 0;
    forever begin
      reg_read(side, REG_RX_STATUS, status);
      if ((status[7:0] & locked) == locked && (status[15:8] & in_window) == in_window &&
          (status[7:0] & ~locked & paths) == 0)
        break;
      if (waited > up_timeout) begin
        fail($sformatf("%s: %s: RX_STATUS %h, locked %b in the window %b expected", side_name(side), what, status,
                       locked, in_window));
        break;
      end
      wait_cycles(side, 64);
      waited += 67;
    end
  endtask

  // Words of the paths in `lost` rebuilt at B, no other, and not a row
  // beyond repair
  task automatic expect_rebuilt(logic [7:0] lost, string what);
    longint unsigned value;
    logic [31:0] sticky;
    for (int p = 0; p < NUM_PATHS; p++) begin
      read_counter(SIDE_B, path_reg(p, PATH_REBUILT), value);
      $display("B: path %0d REBUILT %0d", p, value);
      if (lost[p] && value == 0) fail($sformatf("B: %s: no word of path %0d was rebuilt", what, p));
      if (!lost[p] && value != 0) fail($sformatf("B: %s: REBUILT of path %0d reads %0d", what, p, value));
    end
    reg_read(SIDE_B, REG_PATH_IRQ_STATUS2, sticky);
    if (sticky[7:0] !== lost) fail($sformatf("B: %s: PATH_IRQ_STATUS2 %h, REBUILT %b expected", what, sticky, lost));
    expect_counter(SIDE_B, CNT_PAR_UNREC, 0, {"PAR_UNREC after ", what});
    expect_counter(SIDE_B, CNT_PAR_MISMATCH, 0, {"PAR_MISMATCH after ", what});
    expect_counter(SIDE_B, CNT_PKT_ERR, 0, {"PKT_ERR after ", what});
    reg_read(SIDE_B, REG_IRQ_STATUS, sticky);
    if (sticky[IRQ_PAR_MISMATCH] || sticky[IRQ_PAR_UNREC])
      fail($sformatf("B: %s: IRQ_STATUS %h shows a parity mismatch or an unrecoverable row", what, sticky));
  endtask

  // The paths in `lost` of A to B go dark for `frames` frames and come back.
  // Nothing is lost or marked, since parity rebuilds one data member and
  // the others are standbys.
  task automatic lose_paths(logic [7:0] lost, logic [7:0] rebuilt, int unsigned frames, string what);
    int unsigned marked_before = sb_ab.marked;
    clear_parity_counts();
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS2, 32'hFFFF_FFFF);
    traffic(1'b1);
    for (int p = 0; p < NUM_PATHS; p++) if (lost[p]) u_line_ab.los[p] = 1'b1;
    $display("cycle %0d: paths %b of A to B lost (%s)", cycle, lost, what);
    wait_side_frames(SIDE_A, frames);
    for (int p = 0; p < NUM_PATHS; p++) u_line_ab.los[p] = 1'b0;
    $display("cycle %0d: paths %b of A to B back", cycle, lost);
    wait_rx_locked(SIDE_B, paths, paths, {"after ", what});
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    traffic(1'b1);
    expect_rebuilt(rebuilt, what);
    for (int p = 0; p < NUM_PATHS; p++)
      if (lost[p]) expect_counter(SIDE_B, path_reg(p, PATH_LOS), 1, $sformatf("path %0d LOS", p));
    if (sb_ab.marked != marked_before)
      fail($sformatf("%s: %0d packets of A to B left marked", what, sb_ab.marked - marked_before));
  endtask

  // -----------------------------------------------------------------------
  // Messages of the test's own on A's request channel
  // -----------------------------------------------------------------------

  // `message` in every copy of `frames` frames of A from the next but one on
  task automatic put_request(msg_t message, int unsigned frames);
    logic [15:0] first = 16'(u_mon_ab.tx_seq[0] + 2);
    u_line_ab.msg_put = message;
    u_line_ab.msg_put_frames = frames;
    u_line_ab.msg_put_seq = int'(first);
    wait_until_seq(SIDE_A, 16'(first + frames + 1));
    u_line_ab.msg_put_seq = -1;
  endtask

  // An injected request answered by B with the answer given and the
  // request's argument, then closed by an injected ABORT. A is idle, so it
  // ignores the answer.
  task automatic far_answer(logic [3:0] mtype, logic [3:0] txn, logic [15:0] arg, logic [3:0] answer,
                            string what);
    int unsigned waited = 0;
    msg_t message;
    sent_msgs[SIDE_B].delete();
    $display("cycle %0d: type %0d txn %0d argument %h on A's request channel (%s)", cycle, mtype, txn, arg, what);
    message.mtype = mtype;
    message.txn = txn;
    message.arg = arg;
    put_request(message, 4);
    while (first_answer(SIDE_B, txn) < 0) begin
      wait_cycles(SIDE_B, 16);
      waited += 16;
      if (waited > 40 * frame_cycles) break;
    end
    check_answer(SIDE_A, txn, answer, arg, what);
    message.mtype = MSG_TYPE_ABORT;
    message.arg = 16'h0000;
    put_request(message, 3);
    wait_side_frames(SIDE_A, DESKEW_WORDS / FRAME_WORDS + 4);
    expect_far_idle(SIDE_B, {"after the ABORT of ", what});
  endtask

  // -----------------------------------------------------------------------
  // Tests
  // -----------------------------------------------------------------------

  // Parity added to A's direction under traffic, a data member lost with it
  // in force, and parity removed again while its own path is lost
  task automatic test_parity_add_remove();
    int unsigned data_lost = 2;
    int unsigned parity_path_a = NUM_PATHS - 2;
    start_quiet();
    expect_membership(SIDE_A, RESULT_DONE, 1'b0, prz_slots, prz_members, 8'h00, "after the bring-up");

    parity_change(parity_field(parity_path_a), "parity add");
    lose_paths(8'd1 << data_lost, 8'd1 << data_lost, 6, "a data member lost with parity");

    // The far end does not judge a parity removal, so one whose parity path
    // it has lost must still go through
    u_line_ab.los[parity_path_a] = 1'b1;
    $display("cycle %0d: parity path %0d of A to B lost", cycle, parity_path_a);
    wait_rx_locked(SIDE_B, paths & ~(8'd1 << parity_path_a), 8'h00, "parity path lost");
    parity_change(8'h00, "parity removal with the parity path lost");
    u_line_ab.los[parity_path_a] = 1'b0;
    wait_rx_locked(SIDE_B, paths, paths, "old parity path back");
    expect_rx_parity(SIDE_A, members, 8'h00, "B's direction untouched");
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    final_phase("parity add and removal");
  endtask

  // Parity moved to another path in one request. The old parity path and a
  // data member are then lost at once, which only the new parity path can
  // repair.
  task automatic test_parity_move();
    int unsigned data_lost = 3;
    int unsigned old_path = NUM_PATHS - 2;
    int unsigned new_path = NUM_PATHS - 1;
    start_quiet();
    expect_membership(SIDE_A, RESULT_DONE, 1'b0, prz_slots, prz_members, prz_parity, "after the bring-up");
    expect_rx_parity(SIDE_B, prz_members, prz_parity, "after the bring-up");
    expect_rx_parity(SIDE_A, members, parity_field(parity_path), "B's direction after the bring-up");

    parity_change(parity_field(new_path), "parity move");
    lose_paths((8'd1 << data_lost) | (8'd1 << old_path), 8'd1 << data_lost, 6,
               "the old parity path and a data member lost");
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    final_phase("parity move");
  endtask

  // A slot resize committed while a parity add is open is refused, and the
  // same resize runs once the add is done
  task automatic test_parity_busy_resize();
    logic [7:0] field = parity_field(NUM_PATHS - 2);
    logic [31:0] status;
    logic [31:0] data;
    start_quiet();
    sent_msgs[SIDE_A].delete();
    sent_msgs[SIDE_B].delete();
    commit_membership(SIDE_A, prz_slots, prz_members, field, paths);
    expect_membership(SIDE_A, RESULT_BUSY, 1'b1, prz_slots, prz_members, 8'h00, "parity add open");

    commit_membership(SIDE_A, prz_slots + 4, prz_members, field, paths);
    prz_refused++;
    reg_read(SIDE_A, REG_RSZ_STATUS, status);
    $display("cycle %0d: RSZ_STATUS %h after the resize during the parity add", cycle, status);
    if (status[2:0] !== RESULT_REFUSED || status[RSZ_STATUS_BUSY] !== 1'b1)
      fail($sformatf("A: RSZ_STATUS %h, refused while busy expected", status));
    expect_counter(SIDE_A, CNT_RSZ_REFUSED, prz_refused, "RSZ_REFUSED during the parity add");
    reg_read(SIDE_A, REG_TX_CONT + ACTIVE_OFFSET, data);
    if (data[6:0] !== 7'(prz_slots + 4))
      fail($sformatf("A: active TX_CONT %h does not hold the refused %0d slots", data, prz_slots + 4));

    wait_outcome(SIDE_A, 200 * frame_cycles, "parity add with a refused resize", status);
    prz_done++;
    prz_parity = field;
    expect_membership(SIDE_A, RESULT_DONE, 1'b0, prz_slots, prz_members, prz_parity, "parity add after the refusal");
    expect_line_parity(SIDE_A, prz_members, prz_parity, "parity add after the refusal");
    expect_rx_parity(SIDE_B, prz_members, prz_parity, "parity add after the refusal");
    check_preq(field, prz_members, MSG_TYPE_PACK, "parity add after the refusal");
    expect_rsz_counters(SIDE_A, prz_done, prz_refused, prz_nacked, prz_timeout);
    check_resize_irq(SIDE_A, IRQ_RSZ_DONE | IRQ_RSZ_REFUSED, "parity add with a refused resize");

    membership_change(prz_slots + 4, prz_members, "resize after the parity add");
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    final_phase("resize refused during a parity add");
  endtask

  // A data member's line fails for good while parity is in force. Its lanes
  // are rebuilt while software ramps down to what the other members carry
  // and then removes it. The line comes back as a standby at the end.
  task automatic test_parity_remove_failed();
    int unsigned failed = 1;
    int unsigned fewer_slots = prz_slots - 10;
    logic [7:0] fewer = prz_members & ~(8'd1 << failed);
    int unsigned marked_before;
    start_quiet();
    marked_before = sb_ab.marked;
    clear_parity_counts();
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS2, 32'hFFFF_FFFF);
    u_line_ab.los[failed] = 1'b1;
    $display("cycle %0d: line of data member %0d of A to B fails", cycle, failed);
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    traffic(1'b1);

    membership_change(fewer_slots, prz_members, "ramp down with a failed member");
    membership_change(fewer_slots, fewer, "removal of the failed member");
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    traffic(1'b1);
    expect_rebuilt(8'd1 << failed, "a failed data member removed");
    expect_counter(SIDE_B, path_reg(failed, PATH_LOS), 1, $sformatf("path %0d LOS", failed));
    if (sb_ab.marked != marked_before)
      fail($sformatf("%0d packets of A to B left marked with a failed member", sb_ab.marked - marked_before));

    u_line_ab.los[failed] = 1'b0;
    $display("cycle %0d: line of path %0d back as a standby", cycle, failed);
    wait_rx_locked(SIDE_B, paths, paths, "after the line came back");
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    final_phase("failed data member removed with parity");
  endtask

  // Every refusal at commit of a parity field that a build with more than
  // one path can meet, then a good add, then refusals with parity in force
  task automatic test_parity_refusals();
    int unsigned spare = NUM_PATHS - 1;
    int unsigned member = 1;
    logic [7:0] without_spare = paths & ~(8'd1 << spare);
    start_quiet();

    expect_parity_refused(prz_slots, prz_members, parity_field(member), paths, "parity on a data member");
    expect_parity_refused(prz_slots, 8'h00, parity_field(spare), paths, "parity with no data member");
    expect_parity_refused(prz_slots - 2, prz_members, parity_field(spare), paths, "parity and slots at once");
    expect_parity_refused(prz_slots, prz_members | (8'd1 << (spare - 1)), parity_field(spare), paths,
                          "parity and members at once");
    expect_parity_refused(prz_slots, prz_members, parity_field(spare), without_spare, "parity on a disabled path");

    // the target in force again with the spare enabled is no request
    commit_membership(SIDE_A, prz_slots, prz_members, prz_parity, paths);
    expect_membership(SIDE_A, RESULT_REFUSED, 1'b0, prz_slots, prz_members, prz_parity, "commit of the target");
    expect_rsz_counters(SIDE_A, prz_done, prz_refused, prz_nacked, prz_timeout);
    wait_rx_locked(SIDE_B, paths, paths, "spare path enabled again");

    parity_change(parity_field(spare), "parity add after the refusals");
    expect_parity_refused(prz_slots, prz_members | (8'd1 << spare), prz_parity, paths,
                          "members holding the parity path");
    expect_parity_refused(prz_slots, prz_members & ~8'd1, 8'h00, paths, "parity removal with a member removal");
    expect_parity_refused(prz_slots + 2, prz_members, parity_field(spare - 1), paths, "parity move and slots");
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    final_phase("parity refusals");
  endtask

  // A build of fewer than eight paths: a parity path that is not built is
  // refused at commit, and a PREQ naming one is NACKed by the far end
  task automatic test_parity_unbuilt();
    logic [7:0] field;
    start_quiet();
    for (int p = NUM_PATHS; p < MAX_PATHS; p++)
      expect_parity_refused(prz_slots, prz_members, parity_field(p), paths, $sformatf("parity on unbuilt path %0d", p));

    field = parity_field(NUM_PATHS);
    far_answer(MSG_TYPE_PREQ, 4'd9, {field, prz_members}, MSG_TYPE_PNACK, "PREQ of an unbuilt path");
    far_answer(MSG_TYPE_PREQ, 4'd10, {parity_field(NUM_PATHS - 1), prz_members | (8'd1 << NUM_PATHS)}, MSG_TYPE_PNACK,
               "PREQ with an unbuilt path in the mask");
    far_answer(MSG_TYPE_PREQ, 4'd11, {parity_field(NUM_PATHS - 1), prz_members}, MSG_TYPE_PACK,
               "PREQ of a built standby");
    expect_rsz_counters(SIDE_A, prz_done, prz_refused, prz_nacked, prz_timeout);
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);

    parity_change(parity_field(NUM_PATHS - 1), "parity add on the last path");
    final_phase("unbuilt parity paths");
  endtask

  // One path: every parity field with PV set is refused, whichever index
  task automatic test_parity_one_path();
    start_quiet();
    for (int p = 0; p < MAX_PATHS; p++)
      expect_parity_refused(prz_slots, prz_members, parity_field(p), paths, $sformatf("parity on path %0d", p));
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    final_phase("parity in a one-path build");
  endtask

  // Bring-ups after a transmit reset with a bad parity field are refused and
  // leave the container at zero. A good one then takes slots, members and
  // parity at once, without a handshake.
  task automatic test_parity_bringup();
    int unsigned spare = NUM_PATHS - 1;
    logic [31:0] status;
    start_quiet();
    reset_side(SIDE_A, "tx");
    sent_msgs[SIDE_A].delete();
    prz_slots = 0;
    prz_members = 8'h00;
    prz_parity = 8'h00;
    expect_membership(SIDE_A, RESULT_IDLE, 1'b0, 0, 8'h00, 8'h00, "after the transmit reset");

    expect_parity_refused(slots, members, parity_field(0), paths, "bring-up with parity on a data member");
    expect_parity_refused(slots, members, parity_field(spare), paths & ~(8'd1 << spare),
                          "bring-up with parity on a disabled path");
    expect_parity_refused(slots, 8'h00, parity_field(spare), paths, "bring-up with parity and no member");

    commit_membership(SIDE_A, slots, members, parity_field(spare), paths);
    wait_outcome(SIDE_A, 200 * frame_cycles, "bring-up with parity", status);
    prz_slots = slots;
    prz_members = members;
    prz_parity = parity_field(spare);
    wait_slots(SIDE_A, 4 * FRAME_WORDS * slots + up_timeout);
    expect_membership(SIDE_A, RESULT_DONE, 1'b0, prz_slots, prz_members, prz_parity, "bring-up with parity");
    expect_line_parity(SIDE_A, prz_members, prz_parity, "bring-up with parity");
    expect_rx_parity(SIDE_B, prz_members, prz_parity, "bring-up with parity");
    if (count_msgs(SIDE_A, 1'b0, MSG_TYPE_NONE) != sent_msgs[SIDE_A].size())
      fail("A's request channel carried more than NONE since the transmit reset");
    expect_rsz_counters(SIDE_A, 0, prz_refused, 0, 0);
    check_resize_irq(SIDE_A, '0, "bring-up with parity");

    recover("after the bring-up with parity");
    lose_paths(8'd1 << 2, 8'd1 << 2, 6, "a data member lost after the bring-up");
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    final_phase("bring-up with a parity field");
  endtask

  // Requests on the line that the far end must refuse as malformed, with a
  // good one of each kind as control. Parity is in force both ways.
  task automatic test_parity_bad_requests();
    int unsigned spare = NUM_PATHS - 1;
    logic [7:0] field = parity_field(spare);
    start_quiet();
    expect_rx_parity(SIDE_B, prz_members, prz_parity, "after the bring-up");

    far_answer(MSG_TYPE_PREQ, 4'd9, {field | 8'h10, prz_members}, MSG_TYPE_PNACK, "PREQ with a reserved bit");
    far_answer(MSG_TYPE_PREQ, 4'd10, {8'h40, prz_members}, MSG_TYPE_PNACK,
               "PREQ without parity and with a reserved bit");
    far_answer(MSG_TYPE_PREQ, 4'd11, {parity_field(1), prz_members}, MSG_TYPE_PNACK,
               "PREQ with parity on a data member");
    far_answer(MSG_TYPE_PREQ, 4'd12, {field, 8'h00}, MSG_TYPE_PNACK, "PREQ with an empty mask");
    far_answer(MSG_TYPE_REQ, 4'd13, {8'(prz_slots), prz_members | parity_mask()}, MSG_TYPE_NACK,
               "REQ holding the parity path in force");
    far_answer(MSG_TYPE_PREQ, 4'd14, {field, prz_members}, MSG_TYPE_PACK, "PREQ of a standby");
    far_answer(MSG_TYPE_PREQ, 4'd15, {8'h00, prz_members}, MSG_TYPE_PACK, "PREQ of a removal");
    far_answer(MSG_TYPE_REQ, 4'd1, {8'(prz_slots), prz_members | (8'd1 << spare)}, MSG_TYPE_ACK,
               "REQ adding a standby");

    expect_membership(SIDE_A, RESULT_DONE, 1'b0, prz_slots, prz_members, prz_parity, "after the injected requests");
    expect_rsz_counters(SIDE_A, 0, 0, 0, 0);
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    check_resize_irq(SIDE_A, '0, "injected requests");
    check_resize_irq(SIDE_B, '0, "injected requests");
    final_phase("bad parity requests");
  endtask

  // An added parity path that the far end does not hunt, then one whose line
  // is lost: NACK NOT_LOCK both times, and the add once it is back
  task automatic test_parity_nack_lock();
    int unsigned added = NUM_PATHS - 2;
    logic [7:0] field = parity_field(added);
    start_quiet();

    set_rx_paths(SIDE_B, paths & ~(8'd1 << added));
    $display("cycle %0d: B stops hunting path %0d", cycle, added);
    wait_rx_locked(SIDE_B, paths & ~(8'd1 << added), 8'h00, "path not hunted");
    parity_nacked(field, MSG_TYPE_PNACK_LOCK, "parity add on a path not hunted");
    set_rx_paths(SIDE_B, paths);
    wait_rx_locked(SIDE_B, paths, paths, "path hunted again");

    u_line_ab.los[added] = 1'b1;
    $display("cycle %0d: path %0d of A to B lost", cycle, added);
    wait_rx_locked(SIDE_B, paths & ~(8'd1 << added), 8'h00, "path lost");
    parity_nacked(field, MSG_TYPE_PNACK_LOCK, "parity add on a path not locked");
    u_line_ab.los[added] = 1'b0;
    wait_rx_locked(SIDE_B, paths, paths, "path back");

    parity_change(field, "parity add once the path is back");
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    final_phase("parity add NACKed for lock");
  endtask

  // An added parity path locked behind B's fixed-latency window: NACK
  // WINDOW, and the add once its delay is back inside
  task automatic test_parity_nack_window();
    int unsigned added = NUM_PATHS - 2;
    logic [7:0] field = parity_field(added);
    logic [31:0] status;
    start_quiet();
    reg_read(SIDE_B, REG_RX_STATUS, status);
    $display("cycle %0d: B: RX_STATUS %h with path %0d behind the window", cycle, status, added);
    if (status[added] !== 1'b1 || status[8+added] !== 1'b0)
      fail($sformatf("B: RX_STATUS %h, path %0d must be locked and out of the window", status, added));

    parity_nacked(field, MSG_TYPE_PNACK_WINDOW, "parity add on a path out of the window");

    // The line goes dark while its delay shrinks, so that the path relocks
    // at the new delay instead of catching up in a burst
    u_line_ab.los[added] = 1'b1;
    wait_cycles(SIDE_A, u_line_ab.delay_cycles[added] + 2 * frame_cycles);
    wait_rx_locked(SIDE_B, paths & ~(8'd1 << added), paths & ~(8'd1 << added), "path dark");
    u_line_ab.delay_cycles[added] = u_line_ab.delay_cycles[0] + 100;
    u_line_ab.los[added] = 1'b0;
    $display("cycle %0d: path %0d of A to B back inside the window", cycle, added);
    wait_rx_locked(SIDE_B, paths, paths, "path in the window");
    parity_change(field, "parity add inside the window");
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    final_phase("parity add NACKed for the window");
  endtask

  // Every request copy of A lost until the parity add times out, then the
  // same add again
  task automatic test_parity_timeout();
    int unsigned added = NUM_PATHS - 2;
    logic [7:0] field = parity_field(added);
    int unsigned timeout_frames = 16;
    int unsigned requests;
    int index;
    int closed;
    logic [31:0] status;
    start_quiet();
    hits_ab.clear();
    wait_side_frames(SIDE_A, 1);
    sent_msgs[SIDE_A].delete();
    sent_msgs[SIDE_B].delete();
    u_line_ab.msg_hit_req = 1'b1;
    u_line_ab.msg_hit_rsp = 1'b0;
    u_line_ab.msg_hit_frames = timeout_frames + 8;
    u_line_ab.msg_hit_seq = int'(16'(u_mon_ab.tx_seq[0] + 1));
    commit_membership(SIDE_A, prz_slots, prz_members, field, paths);
    wait_outcome(SIDE_A, 200 * frame_cycles, "parity add with every request lost", status);
    prz_timeout++;
    expect_membership(SIDE_A, RESULT_TIMEOUT, 1'b0, prz_slots, prz_members, prz_parity, "parity add timed out");
    requests = count_msgs(SIDE_A, 1'b0, MSG_TYPE_PREQ);
    $display("A sent PREQ in %0d frames", requests);
    if (requests + 1 < timeout_frames || requests > timeout_frames)
      fail($sformatf("A sent PREQ in %0d frames before it timed out, timeout %0d frames", requests, timeout_frames));
    index = first_msg(SIDE_A, 1'b0, MSG_TYPE_PREQ);
    if (index >= 0 && first_answer(SIDE_B, sent_msgs[SIDE_A][index].req.txn) >= 0)
      fail("B answered a PREQ that it never received");
    wait_until_seq(SIDE_A, 16'(u_line_ab.msg_hit_seq + timeout_frames + 10));
    u_line_ab.msg_hit_seq = -1;
    closed = first_after(SIDE_A, index, MSG_TYPE_ABORT);
    if (index >= 0 && (closed < 0 || sent_msgs[SIDE_A][closed].req.txn !== sent_msgs[SIDE_A][index].req.txn))
      fail("A sent no ABORT of its PREQ after the timeout");
    expect_line_parity(SIDE_A, prz_members, prz_parity, "timeout");
    expect_rsz_counters(SIDE_A, prz_done, prz_refused, prz_nacked, prz_timeout);
    check_resize_irq(SIDE_A, IRQ_RSZ_TIMEOUT, "timeout");
    expect_far_idle(SIDE_B, "after the timeout");

    parity_change(field, "parity add after the timeout");
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    final_phase("parity add timed out");
  endtask

  // -----------------------------------------------------------------------
  // Hooks
  // -----------------------------------------------------------------------

  task automatic setup_parity_rsz(string name);
    if (name.len() < 8 || name.substr(0, 7) != "top_prz_") return;
    // Fewer data members than paths, so that standbys can become parity, at
    // a container that the data members carry at r = 0.92
    members = NUM_PATHS >= 8 ? 8'h3F : (NUM_PATHS >= 4 ? 8'h03 : ALL_PATHS);
    slots = NUM_PATHS >= 8 ? 40 : (NUM_PATHS >= 4 ? 20 : slots);
    case (name)
      "top_prz_move", "top_prz_bad_requests": parity_path = NUM_PATHS - 2;
      "top_prz_remove_failed": begin
        members = 8'h0F;
        parity_path = 4;
      end
      "top_prz_nack_window": begin
        // B in fixed latency behind path 0, the future parity path later
        // than the latency allows
        deskew_fixed = 1'b1;
        ref_member[SIDE_B] = 0;
        latency_words = 2048;
        for (int p = 0; p < NUM_PATHS; p++) begin
          u_line_ab.delay_cycles[p] = 40 + 120 * p;
          u_line_ba.delay_cycles[p] = 60 + 120 * p;
        end
        u_line_ab.delay_cycles[NUM_PATHS-2] = 40 + 2600;
        delays_changed();
      end
      default: ;
    endcase
    prz_slots = slots;
    prz_members = members;
    prz_parity = parity_field(parity_path);
  endtask

  task automatic run_parity_rsz(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "top_prz_add_remove": test_parity_add_remove();
      "top_prz_move": test_parity_move();
      "top_prz_busy_resize": test_parity_busy_resize();
      "top_prz_remove_failed": test_parity_remove_failed();
      "top_prz_refusals": test_parity_refusals();
      "top_prz_unbuilt_4p": test_parity_unbuilt();
      "top_prz_one_path": test_parity_one_path();
      "top_prz_bringup": test_parity_bringup();
      "top_prz_bad_requests": test_parity_bad_requests();
      "top_prz_nack_lock": test_parity_nack_lock();
      "top_prz_nack_window": test_parity_nack_window();
      "top_prz_timeout": test_parity_timeout();
      default: handled = 1'b0;
    endcase
  endtask

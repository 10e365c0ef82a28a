// Helpers of the automatic shrink tests, included in tb_top

  // -----------------------------------------------------------------------
  // Decision model of each transmit direction
  // -----------------------------------------------------------------------

  // auto_model[side] decides for the transmit direction of `side`. It is fed
  // with the report of every frame that leaves the deskew of `side`, as the
  // far end sent it and as the merge takes it: from the lowest-indexed path
  // whose word 0 passed the identifier check at the receive pins.
  bl_tlm_auto      auto_model[SIDES];
  bit              auto_feed = 1'b1;
  bit              auto_log_reports;
  bit              auto_have_seq[SIDES];
  logic [15:0]     auto_last_seq[SIDES];
  report_t         auto_last_report[SIDES];     // last report handed on with the flag high
  report_t         auto_prev_report[SIDES];     // the one before it
  longint unsigned auto_reports_low[SIDES];     // frames that left the deskew with no report
  realtime         auto_tx_start[SIDES][int];   // frame start inside each end (word 0 into the FIFOs), by frame
  real             auto_latency[SIDES];         // far transmit frame start to this merge, cycles of A
  real             auto_latency_max[SIDES];
  int unsigned     auto_events_seen[SIDES];
  // What the model did, for the test to compare
  int unsigned     auto_due_count[SIDES];
  longint unsigned auto_due_cycle[SIDES];
  auto_target_t    auto_due_target[SIDES];
  longint unsigned auto_done_cycle[SIDES];
  longint unsigned auto_failed_cycle[SIDES][NUM_PATHS];
  int              auto_open_txn[SIDES] = '{-1, -1};   // transaction of the model's open request, once sent
  logic [15:0]     auto_open_arg[SIDES];                // its argument, the last one asked under that number
  int unsigned     auto_msgs_seen[SIDES];
  longint unsigned auto_ended_cycle[SIDES];

  initial begin
    for (int side = 0; side < SIDES; side++) begin
      auto_model[side] = new(NUM_PATHS);
      auto_model[side].frame_cycles = real'(FRAME_WORDS);
    end
  end

  // A frame leaves the deskew of `side`: its report goes to the model
  function automatic void auto_row0(int side, logic valid, int unsigned word, logic [15:0] seq);
    report_t report;
    int path;
    bit flag;
    realtime sent;
    bl_tlm_auto model = auto_model[side];
    if (valid !== 1'b1 || word != 0) return;
    if (auto_have_seq[side] && seq == auto_last_seq[side]) return;
    auto_have_seq[side] = 1'b1;
    auto_last_seq[side] = seq;
    // D is counted from the far end's own frame start, where its striping
    // writes word 0 into the transmit FIFOs, and from the line where that
    // is not seen
    if (side == SIDE_A) begin
      flag = u_mon_ba.rx_report_of(seq, report, path);
      if (auto_tx_start[SIDE_B].exists(int'(seq))) sent = auto_tx_start[SIDE_B][int'(seq)];
      else if (u_mon_ba.start_time.exists(int'(seq))) sent = u_mon_ba.start_time[int'(seq)];
      else sent = -1.0;
    end else begin
      flag = u_mon_ab.rx_report_of(seq, report, path);
      if (auto_tx_start[SIDE_A].exists(int'(seq))) sent = auto_tx_start[SIDE_A][int'(seq)];
      else if (u_mon_ab.start_time.exists(int'(seq))) sent = u_mon_ab.start_time[int'(seq)];
      else sent = -1.0;
    end
    if (sent >= 0.0) begin
      auto_latency[side] = ($realtime - sent) / period_a;
      if (auto_latency[side] > auto_latency_max[side]) auto_latency_max[side] = auto_latency[side];
    end
    if (!flag) begin
      auto_reports_low[side]++;
    end else begin
      auto_prev_report[side] = auto_last_report[side];
      auto_last_report[side] = report;
    end
    if (!auto_feed) return;
    if (model.take(report, flag)) begin
      if (auto_log_reports)
        $display("cycle %0d: %s takes report %h of frame %0d from path %0d: %s", cycle, side_name(side), report, seq,
                 path, model.sprint());
      auto_decide(side);
    end
  endfunction

  function automatic void auto_decide(int side);
    bl_tlm_auto model = auto_model[side];
    auto_target_t t;
    logic [7:0] failed = model.failed();
    for (int p = 0; p < NUM_PATHS; p++)
      if (failed[p] && auto_failed_cycle[side][p] == 0) auto_failed_cycle[side][p] = cycle;
    if (model.open && model.newly_failed() != 0) begin
      $display("cycle %0d: model of %s: paths %b newly failed preempt the open request", cycle, side_name(side),
               model.newly_failed());
      t = model.preempt();
    end else begin
      t = model.decide();
    end
    if (t.kind == AUTO_TARGET_NONE) return;
    auto_open_txn[side] = -1;
    auto_due_count[side]++;
    auto_due_cycle[side] = cycle;
    auto_due_target[side] = t;
    $display("cycle %0d: model of %s: %s, members %b parity %h slots %0d slope %0d (%0d halvings), removes %b",
             cycle, side_name(side), t.kind.name(), t.members, t.par, t.slots, t.slope, t.halvings, t.removed);
  endfunction

  // The membership on the line of `side`'s transmit direction: the model
  // follows it, and an open request whose target shows there is complete
  function automatic void auto_follow_line(int side);
    bl_tlm_auto model = auto_model[side];
    forever begin
      logic [7:0] mask;
      par_t par;
      longint unsigned at;
      if (side == SIDE_A) begin
        if (auto_events_seen[side] >= u_mon_ab.member_events.size()) break;
        mask = u_mon_ab.member_events[auto_events_seen[side]].new_mask;
        par = u_mon_ab.member_events[auto_events_seen[side]].new_par;
        at = u_mon_ab.member_events[auto_events_seen[side]].cycle;
      end else begin
        if (auto_events_seen[side] >= u_mon_ba.member_events.size()) break;
        mask = u_mon_ba.member_events[auto_events_seen[side]].new_mask;
        par = u_mon_ba.member_events[auto_events_seen[side]].new_par;
        at = u_mon_ba.member_events[auto_events_seen[side]].cycle;
      end
      auto_events_seen[side]++;
      if (model.open && mask === model.open_target.members && par === model.open_target.par) begin
        model.completed();
        auto_done_cycle[side] = at;
        $display("cycle %0d: model of %s: request complete on the line at cycle %0d: %s", cycle, side_name(side), at,
                 model.sprint());
      end else begin
        model.members = mask;
        model.parity = par;
      end
    end
  endfunction

  // The request channel of `side`: the first REQ or PREQ after the model's
  // request became due carries its number, which a request preempted before
  // its answer hands on, and an ABORT of that number ends it. It was NACKed
  // when the far end answered NACK to the last argument asked under it, and
  // timed out otherwise.
  function automatic void auto_follow_messages(int side);
    bl_tlm_auto model = auto_model[side];
    int far = side == SIDE_A ? SIDE_B : SIDE_A;
    while (auto_msgs_seen[side] < sent_msgs[side].size()) begin
      msg_t req = sent_msgs[side][auto_msgs_seen[side]].req;
      auto_msgs_seen[side]++;
      if (!model.open) continue;
      if (req.mtype inside {MSG_TYPE_REQ, 4'd6} && (auto_open_txn[side] < 0 || int'(req.txn) == auto_open_txn[side]))
      begin
        auto_open_txn[side] = int'(req.txn);
        auto_open_arg[side] = req.arg;
      end else if (req.mtype == MSG_TYPE_ABORT && int'(req.txn) == auto_open_txn[side]) begin
        bit nacked = 0;
        for (int i = 0; i < sent_msgs[far].size(); i++) begin
          msg_t rsp = sent_msgs[far][i].rsp;
          if (rsp.mtype[3] && rsp.mtype[1:0] != 2'd0 && rsp.txn == req.txn && rsp.arg == auto_open_arg[side])
            nacked = 1;
        end
        model.ended(nacked ? bl_pkg::AUTO_NACKED : bl_pkg::AUTO_TIMEOUT);
        auto_open_txn[side] = -1;
        auto_ended_cycle[side] = cycle;
        $display("cycle %0d: model of %s: request %0d ended %s: %s", cycle, side_name(side), req.txn,
                 nacked ? "NACKED" : "TIMEOUT", model.sprint());
      end
    end
  endfunction

  function automatic void note_tx_start(int side, logic start, logic [15:0] seq);
    if (start !== 1'b1) return;
    auto_tx_start[side][int'(seq)] = $realtime;
    if (auto_tx_start[side].exists(int'(16'(seq - 16'd256)))) auto_tx_start[side].delete(int'(16'(seq - 16'd256)));
  endfunction

  // Cycle of A at which `side` started frame `seq` inside, or its start on
  // the line when that was not seen
  function automatic longint unsigned tx_start_cycle(int side, logic [15:0] seq);
    if (auto_tx_start[side].exists(int'(seq))) return longint'(auto_tx_start[side][int'(seq)] / period_a);
    return side == SIDE_A ? u_mon_ab.start_cycle[int'(seq)] : u_mon_ba.start_cycle[int'(seq)];
  endfunction

`ifndef BL_GATE_LEVEL
  always @(posedge clk_a) note_tx_start(SIDE_A, u_dut_a.u_gmp_ctl.i_frame_start, u_dut_a.u_gmp_ctl.i_frame_seq);
  always @(posedge clk_b) note_tx_start(SIDE_B, u_dut_b.u_gmp_ctl.i_frame_start, u_dut_b.u_gmp_ctl.i_frame_seq);
`endif

  always @(posedge clk_a) begin
    auto_row0(SIDE_A, u_dut_a.aligned_valid, u_dut_a.aligned_word, u_dut_a.aligned_seq);
    auto_follow_line(SIDE_A);
    auto_follow_messages(SIDE_A);
  end

  always @(posedge clk_b) begin
    auto_row0(SIDE_B, u_dut_b.aligned_valid, u_dut_b.aligned_word, u_dut_b.aligned_seq);
    auto_follow_line(SIDE_B);
    auto_follow_messages(SIDE_B);
  end

  // What the registers of `side` say, for the log of a failure
  task automatic auto_show(int side, string what);
    logic [31:0] data[4];
    longint unsigned value[AUTO_COUNTERS];
    reg_read(side, REG_AUTO_STATUS, data[0]);
    reg_read(side, REG_RSZ_STATUS, data[1]);
    reg_read(side, REG_RSZ_SLOTS, data[2]);
    reg_read(side, REG_AUTO_REPORT, data[3]);
    for (int i = 0; i < AUTO_COUNTERS; i++) read_counter(side, AUTO_COUNTER_ADDR[i], value[i]);
    $display("cycle %0d: %s: %s: AUTO_STATUS %h RSZ_STATUS %h RSZ_SLOTS %h AUTO_REPORT %h, counters %p", cycle,
             side_name(side), what, data[0], data[1], data[2], data[3], value);
    $display("model of %s: %s", side_name(side), auto_model[side].sprint());
    for (int i = sent_msgs[side].size() > 6 ? sent_msgs[side].size() - 6 : 0; i < sent_msgs[side].size(); i++)
      $display("  %s frame %0d: request %h response %h", side_name(side), sent_msgs[side][i].seq,
               sent_msgs[side][i].req, sent_msgs[side][i].rsp);
  endtask

  // -----------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------

  // TX_AUTO through the shadow and a commit, and the model with it
  task automatic auto_set(int side, bit enable, int unsigned holdoff, int unsigned slope);
    reg_write(side, REG_TX_AUTO, tx_auto_value(enable, holdoff, slope));
    reg_write(side, REG_CMD, 32'd1 << CMD_COMMIT);
    auto_model[side].enabled = enable;
    auto_model[side].holdoff = holdoff;
    auto_model[side].first_slope = slope;
    $display("cycle %0d: %s: TX_AUTO enable %0d hold-off %0d slope %0d", cycle, side_name(side), enable, holdoff,
             slope);
  endtask

  // The model's view of the container in force, from RSZ_STATUS and RSZ_SLOTS
  task automatic auto_sync(int side);
    logic [31:0] status;
    logic [31:0] now;
    logic [31:0] capacity;
    reg_read(side, REG_RSZ_STATUS, status);
    reg_read(side, REG_RSZ_SLOTS, now);
    reg_read(side, REG_TX_CAPACITY + ACTIVE_OFFSET, capacity);
    auto_model[side].members = status[15:8];
    auto_model[side].parity = status[23:16];
    auto_model[side].slots_q = now[14:0];
    auto_model[side].slots_per_path = capacity[7:0];
    auto_model[side].cm_step_max = capacity[27:16];
    auto_model[side].tx_enable = paths;
    auto_model[side].frame_cycles = side == SIDE_A ?
        real'(FRAME_WORDS) * real'(u_line_ab.rate_den) / real'(u_line_ab.rate_num) :
        real'(FRAME_WORDS) * real'(u_line_ba.rate_den) / real'(u_line_ba.rate_num);
  endtask

  task automatic read_auto_status(int side, output auto_status_reg_t status);
    logic [31:0] data;
    reg_read(side, REG_AUTO_STATUS, data);
    status = data;
  endtask

  // AUTO_STATUS against what the model's last request gives
  task automatic expect_auto_status(int side, bl_pkg::auto_outcome_e outcome, bl_pkg::auto_preempt_e preempt,
                                    string what);
    auto_status_reg_t status;
    auto_target_t t = auto_due_target[side];
    logic [7:0] removed = t.kind == AUTO_TARGET_SHRINK ? t.removed : 8'h00;
    read_auto_status(side, status);
    $display("cycle %0d: %s: %s: AUTO_STATUS %h", cycle, side_name(side), what, status);
    if (status.outcome !== 3'(outcome) || status.preempt !== 2'(preempt) || status.due !== 1'b0 ||
        status.open !== 1'b0)
      fail($sformatf("%s: %s: AUTO_STATUS %h, outcome %s and preemption %s expected, not due or open",
                     side_name(side), what, status, outcome.name(), preempt.name()));
    if (outcome == bl_pkg::AUTO_NONE) return;
    if (status.removed !== removed || status.par_removed !== (t.kind == AUTO_TARGET_PARITY) ||
        (t.kind == AUTO_TARGET_SHRINK && status.slots !== 7'(t.slots)))
      fail($sformatf("%s: %s: AUTO_STATUS %h, the model removes %b%s at %0d slots", side_name(side), what, status,
                     removed, t.kind == AUTO_TARGET_PARITY ? " and the parity" : "", t.slots));
  endtask

  // The automatic counters against the model's
  task automatic expect_auto_counters(int side, string what);
    longint unsigned expected[AUTO_COUNTERS];
    bl_tlm_auto model = auto_model[side];
    expected = '{model.done, model.refused, model.nacked, model.timeouts, model.impossible, model.preempted};
    for (int i = 0; i < AUTO_COUNTERS; i++)
      expect_counter(side, AUTO_COUNTER_ADDR[i], expected[i], $sformatf("%s: %s", what, AUTO_COUNTER_NAME[i]));
  endtask

  // AUTO_REPORT: the received half is one of the last two reports handed
  // on (the register follows the merge by a few cycles), and this end's own
  // report has RV set and the RDEF given
  task automatic check_auto_report(int side, logic [7:0] own_rdef, string what);
    logic [31:0] data;
    auto_report_reg_t view;
    reg_read(side, REG_AUTO_REPORT, data);
    view = data;
    if (auto_report_rx(view) !== auto_last_report[side] && auto_report_rx(view) !== auto_prev_report[side])
      fail($sformatf("%s: %s: AUTO_REPORT %h, the last reports handed on were %p and %p", side_name(side), what,
                     data, auto_last_report[side], auto_prev_report[side]));
    if (view.tx_rv !== 1'b1 || view.tx_rdef !== own_rdef)
      fail($sformatf("%s: %s: AUTO_REPORT %h, own report with RV and RDEF %h expected", side_name(side), what, data,
                     own_rdef));
    if (view.rsv10 !== '0 || view.rsv26 !== '0)
      fail($sformatf("%s: %s: AUTO_REPORT %h has reserved bits set", side_name(side), what, data));
  endtask

  // Polls AUTO_STATUS until the decision has nothing due and OUTCOME is set
  task automatic wait_auto_outcome(int side, bl_pkg::auto_outcome_e outcome, int unsigned timeout_cycles,
                                   string what);
    auto_status_reg_t status;
    int unsigned waited = 0;
    forever begin
      read_auto_status(side, status);
      if (status.outcome == 3'(outcome) && !status.due) break;
      if (waited > timeout_cycles) begin
        fail($sformatf("%s: %s: AUTO_STATUS %h after %0d cycles, outcome %s expected", side_name(side), what, status,
                       waited, outcome.name()));
        break;
      end
      wait_cycles(side, 128);
      waited += 130;
    end
  endtask

  // -----------------------------------------------------------------------
  // Line faults of the direction that `side` transmits
  // -----------------------------------------------------------------------

  // Path p lost for good from a random word of the frame after next
  task automatic fail_path(int side, int unsigned p, string what);
    int unsigned waited = 0;
    logic [15:0] seq = side == SIDE_A ? u_mon_ab.tx_seq[p] + 16'd2 : u_mon_ba.tx_seq[p] + 16'd2;
    int unsigned word = $urandom_range(0, FRAME_WORDS - 1);
    if (side == SIDE_A) u_line_ab.fail_for_good(p, seq, word);
    else u_line_ba.fail_for_good(p, seq, word);
    while (side == SIDE_A ? !u_line_ab.dead[p] : !u_line_ba.dead[p]) begin
      wait_cycles(side, 1);
      if (++waited > 8 * frame_cycles) begin
        fail($sformatf("%s: the line never lost path %0d of %s", what, p, side_name(side)));
        return;
      end
    end
    $display("cycle %0d: %s: path %0d of %s lost for good from word %0d of frame %0d", cycle, what, p,
             side_name(side), word, seq);
  endtask

  function automatic void heal_path(int side, int unsigned p);
    if (side == SIDE_A) u_line_ab.revive(p);
    else u_line_ba.revive(p);
  endfunction

  function automatic void darken(int side, bit on);
    if (side == SIDE_A) u_line_ab.dark = on;
    else u_line_ba.dark = on;
  endfunction

  // One bit of word 0 of frame `seq` flipped on the paths of `mask`, in the
  // report (RV, RT, the reserved bits, MEMBER and RDEF) unless told otherwise
  function automatic void corrupt_report(int side, logic [15:0] seq, logic [7:0] mask);
    if (side == SIDE_A) begin
      u_line_ab.oh0_hit_paths = NUM_PATHS'(mask);
      u_line_ab.oh0_hit_seq = int'(seq);
    end else begin
      u_line_ba.oh0_hit_paths = NUM_PATHS'(mask);
      u_line_ba.oh0_hit_seq = int'(seq);
    end
  endfunction

  // Waits until path p leaves the membership on the line of `side`, in a
  // change logged at or after index `from`, and gives the index of that E
  // (or S of a parity removal)
  task automatic wait_path_left(int side, int unsigned p, int unsigned timeout_cycles, string what,
                                output int index, input int from = 0);
    int unsigned waited = 0;
    forever begin
      index = side == SIDE_A ? u_mon_ab.path_left(p, from) : u_mon_ba.path_left(p, from);
      if (index >= 0) break;
      if (waited > timeout_cycles) begin
        fail($sformatf("%s: path %0d of %s still in the membership after %0d cycles", what, p, side_name(side),
                       waited));
        break;
      end
      wait_cycles(side, 16);
      waited += 16;
    end
  endtask

  // Reaction-time bound of the specification, counted from the failure on
  // the line (D_ab + T_a added), with the latencies measured so far
  function automatic real auto_bound_from_line(int side, int unsigned holdoff, int unsigned lead,
                                               open_phase_e preempted, auto_target_t t, int unsigned slots_q_before);
    real t_a = auto_model[side].frame_cycles;
    real t_b = auto_model[side == SIDE_A ? SIDE_B : SIDE_A].frame_cycles;
    real d_ab = auto_latency_max[side == SIDE_A ? SIDE_B : SIDE_A];
    real d_ba = auto_latency_max[side];
    int unsigned ramp = t.kind == AUTO_TARGET_SHRINK ? ramp_frames(slots_q_before, t.slots, t.slope) : 0;
    return reaction_bound(holdoff, lead, t_a, t_b, d_ab, d_ba, preempted, t.halvings, ramp) + d_ab + t_a;
  endfunction

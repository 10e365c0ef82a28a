// Resize and membership control of both directions. The requester takes a
// committed target, or one from the automatic shrink, checks it, asks the
// far end with REQ and, on ACK, names the switch frame S. From S the slots
// ramp at the slope, added paths join at S and removed paths leave at a
// second switch frame after the ramp. A change of the parity field alone
// goes the same way with PREQ, has no ramp and ends at S. A newly failed
// path preempts the open reconfiguration, and one preempted in REQ hands
// its transaction number to the automatic request that follows. The
// responder answers the far end's requests from this end's receive state.
module bl_resize
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 8,
    parameter int unsigned MAX_SLOTS = 80
) (
    input  logic                        i_clk,
    input  logic                        i_tx_rst_n,
    input  logic                        i_rx_rst_n,
    // The unit reads a few fields of the shared configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                        i_cfg,
    input  cmd_t                        i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_tx_frame_start,
    input  logic        [    SEQ_W-1:0] i_tx_frame_seq,
    input  logic                        i_rx_frame,
    input  msg_t                        i_rx_req_msg,
    input  logic                        i_rx_req_ok,
    input  msg_t                        i_rx_rsp_msg,
    input  logic                        i_rx_rsp_ok,
    input  logic        [NUM_PATHS-1:0] i_rx_locked,
    input  logic        [NUM_PATHS-1:0] i_rx_in_window,
    input  logic        [NUM_PATHS-1:0] i_rx_members,
    input  par_t                        i_rx_parity,
    input  report_t                     i_rx_report,
    input  logic                        i_rx_report_ok,
    output logic        [SLOTS_Q_W-1:0] o_slots_q,
    output logic signed [  SLOTS_Q_W:0] o_slot_step_q,
    output logic        [  SLOTS_W-1:0] o_slots_target,
    output logic        [MAX_PATHS-1:0] o_mask_old,
    output logic        [MAX_PATHS-1:0] o_mask_new,
    output par_t                        o_par_old,
    output par_t                        o_par_new,
    output logic        [    SEQ_W-1:0] o_switch_seq,
    output logic                        o_switch_armed,
    output msg_t                        o_req_msg,
    output msg_t                        o_rsp_msg,
    output rsz_status_t                 o_status,
    output auto_status_t                o_auto_status
);

  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);
  localparam int unsigned TF_W = 16;
  localparam int unsigned LEAD_MIN = 2;
  localparam int unsigned HOLD_W = 18;

  // Frames after a transmit reset in which no handshake starts: the far
  // end may still repeat an answer to a request from before the reset, with
  // the same transaction number, for up to a round trip plus its give-up
  // time. The give-up time is the timeout plus 16.
  localparam int unsigned HOLD_EXTRA = 16;

  typedef enum logic [2:0] {
    RQ_IDLE,
    RQ_CHECK,
    RQ_REQ,
    RQ_SWITCH,
    RQ_RAMP,
    RQ_REMOVE
  } rq_state_e;

  typedef enum logic [1:0] {
    LAST_NONE,
    LAST_SWITCH,
    LAST_ABORT
  } last_e;

  // ---------------------------------------------------------------------
  // Transmit frame period, frame count since reset, and the switch frame
  // that an arming in this cycle would name
  // ---------------------------------------------------------------------
  logic [  TF_W-1:0] tf_count_r;
  logic [  TF_W-1:0] tf_r;
  logic [       1:0] tf_seen_r;
  logic              tf_valid;
  logic [ SEQ_W-1:0] last_seq_r;
  logic              start_d_r;
  logic [HOLD_W-1:0] frames_r;
  logic [HOLD_W-1:0] hold_limit_r;
  logic              holding_r;
  logic [       3:0] lead_r;
  logic [       4:0] lead_next_r;
  logic [ SEQ_W-1:0] s_ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_tx_rst_n) begin
      tf_count_r   <= '0;
      tf_r         <= '1;
      tf_seen_r    <= '0;
      last_seq_r   <= '0;
      start_d_r    <= 1'b0;
      frames_r     <= '0;
      hold_limit_r <= '0;
      holding_r    <= 1'b1;
      lead_r       <= 4'(LEAD_MIN);
      lead_next_r  <= 5'(LEAD_MIN + 1);
      s_ahead_r    <= '0;
    end else begin
      hold_limit_r <= {1'b0, i_cfg.resize_timeout, 1'b0} + HOLD_W'(HOLD_EXTRA);
      holding_r <= frames_r < hold_limit_r;
      lead_r <= (i_cfg.switch_lead < 4'(LEAD_MIN)) ? 4'(LEAD_MIN) : i_cfg.switch_lead;
      lead_next_r <= 5'(lead_r) + 5'd1;
      s_ahead_r <= last_seq_r + SEQ_W'(lead_next_r);
      start_d_r <= i_tx_frame_start;

      if (i_tx_frame_start) begin
        tf_count_r <= TF_W'(1);
        if (tf_seen_r != 2'd0) tf_r <= tf_count_r;
        if (tf_seen_r != 2'd2) tf_seen_r <= tf_seen_r + 1'b1;
        last_seq_r <= i_tx_frame_seq;
        if (frames_r != '1) frames_r <= frames_r + 1'b1;
      end else if (tf_count_r != '1) begin
        tf_count_r <= tf_count_r + 1'b1;
      end
    end
  end

  assign tf_valid = tf_seen_r == 2'd2;

  // ---------------------------------------------------------------------
  // Requester state
  // ---------------------------------------------------------------------
  rq_state_e                   state_r;
  logic                        started_r;
  logic                        handshake_r;
  logic        [  SLOTS_W-1:0] cur_slots_r;
  logic        [SLOT_FRAC_W-1:0] cur_frac_r;
  logic        [MAX_PATHS-1:0] cur_mask_r;
  logic        [  SLOTS_W-1:0] tgt_slots_r;
  logic        [MAX_PATHS-1:0] tgt_mask_r;
  par_t                        tgt_par_r;
  logic                        parity_r;
  logic        [  SLOPE_W-1:0] slope_r;
  logic                        ramp_r;
  logic                        up_r;
  logic        [          3:0] txn_r;
  logic        [         15:0] req_arg_r;
  logic                        req_preq_r;
  logic                        takeover_r;
  last_e                       last_r;
  logic        [    SEQ_W-1:0] s_r;
  logic        [         15:0] timer_r;
  logic        [    SEQ_W-1:0] switch_seq_r;
  logic                        armed_r;
  logic                        arm_pend_r;
  logic        [MAX_PATHS-1:0] arm_mask_r;
  logic        [MAX_PATHS-1:0] mask_old_r;
  logic        [MAX_PATHS-1:0] mask_new_r;
  par_t                        arm_par_r;
  par_t                        par_old_r;
  par_t                        par_new_r;
  rsz_result_e                 result_r;
  logic                        result_pulse_r;

  // Automatic requests and preemption
  logic                        auto_r;
  logic                        kick_r;
  logic                        preempt_r;
  logic                        preempt_sw_r;
  logic                        pend_r;
  auto_preempt_e               pend_kind_r;
  logic                        pend_sw_r;

  // Slots in force, target and ramp
  logic        [SLOTS_Q_W-1:0] cur_q;
  logic        [SLOTS_Q_W-1:0] tgt_q;
  logic        [SLOTS_Q_W-1:0] slots_q;
  logic        [SLOTS_Q_W-1:0] ramp_after;
  logic                        ramp_last;
  logic                        ramp_stopping;
  logic        [  SLOTS_W-1:0] ramp_reach;

  // Commit and check
  logic        [  SLOTS_W-1:0] commit_slots;
  logic        [MAX_PATHS-1:0] commit_mask;
  par_t                        commit_par;
  logic        [  SLOTS_W-1:0] force_slots;
  logic        [MAX_PATHS-1:0] force_mask;
  par_t                        force_par;
  logic                        commit;
  logic                        commit_changes;
  logic                        commit_parity;
  logic                        commit_ramp;
  logic                        par_mixed;
  logic        [         15:0] req_arg;
  logic                        check_start;
  logic                        check_done;
  logic                        check_pass;
  logic                        check_slope_ok;
  logic                        check_busy;

  // Decision
  logic                        dec_due;
  logic                        dec_new_failed;
  logic                        dec_valid;
  logic        [MAX_PATHS-1:0] dec_mask;
  par_t                        dec_par;
  logic        [  SLOTS_W-1:0] dec_slots;
  logic                        dec_par_only;
  logic                        dec_impossible;
  logic                        dec_taken;
  logic                        dec_set_aside;
  logic        [MAX_PATHS-1:0] dec_failed;
  logic                        due;
  logic                        busy;
  logic                        auto_go;
  logic                        auto_send;
  logic                        restart_counts;

  // Far-end answers, frame events and the end of a reconfiguration
  logic                        rsp_take;
  logic                        answer_good;
  logic                        ack_good;
  logic                        nack_good;
  logic                        arm_now;
  logic                        at_switch;
  logic        [MAX_PATHS-1:0] mask_at_switch;
  logic        [MAX_PATHS-1:0] mask_after;
  logic                        preempt_now;
  logic                        abort_now;
  logic                        takeover_drop;
  logic                        held_expiring;
  logic                        held_timeout;
  logic                        ev_refuse;
  logic                        ev_halve;
  logic                        ev_nack;
  logic                        ev_timeout;
  logic                        ev_done;
  logic                        ev_stop;
  logic                        ev_remove;
  logic                        ev_ramp;

  assign cur_q = {cur_slots_r, cur_frac_r};
  assign tgt_q = {tgt_slots_r, SLOT_FRAC_W'(0)};

  always_comb begin
    commit_slots = i_cfg.slots;
    commit_mask  = i_cfg.tx_members;
    force_slots  = (state_r == RQ_IDLE) ? cur_slots_r : tgt_slots_r;
    force_mask   = (state_r == RQ_IDLE) ? cur_mask_r : tgt_mask_r;
    force_par    = (state_r == RQ_IDLE) ? par_old_r : tgt_par_r;
    commit       = i_cmd.commit;

    // A parity field without PV is taken as all zero, as the JC carries it
    commit_par   = '0;
    if (i_cfg.tx_parity.valid) begin
      commit_par.valid = 1'b1;
      commit_par.idx   = i_cfg.tx_parity.idx;
    end

    commit_changes = commit_slots != force_slots || commit_mask != force_mask ||
                     commit_par != force_par;

    // Parity and slots or members in one commit; the bring-up takes all three
    par_mixed = started_r && commit_par != par_old_r &&
                (commit_slots != cur_slots_r || commit_mask != cur_mask_r);

    // A change of the slots ramps, and so does any change but a parity one
    // while a stopped ramp has left a fraction in force
    commit_parity = started_r && commit_par != par_old_r;
    commit_ramp = commit_slots != cur_slots_r || (!commit_parity && cur_frac_r != '0);

    // An automatic request due or open makes software's commits busy, and
    // so does a number held for the automatic request after a preemption
    due = dec_due || (auto_r && state_r != RQ_IDLE);
    busy = state_r != RQ_IDLE || due || takeover_r;

    // The first commit with slots above zero starts the container
    if (!started_r) begin
      check_start = commit && state_r == RQ_IDLE && commit_slots != '0;
    end else begin
      check_start = commit && commit_changes && !busy && !holding_r;
    end

    // The decision's target, once the requester is free and out of the
    // hold-off. A software commit in the same cycle is refused first.
    auto_go = state_r == RQ_IDLE && started_r && !holding_r && dec_due &&
              dec_valid && !(commit && commit_changes);
    auto_send = auto_go && !dec_impossible;

    // An answer is ours only with the type bit, number and argument of the
    // request on the channel, so answers to a target that a takeover
    // replaced are never taken, NACKs included
    rsp_take = i_rx_frame && i_rx_rsp_ok;
    req_arg = parity_r ? {tgt_par_r, mask_old_r} : {1'b0, tgt_slots_r, tgt_mask_r};
    answer_good = rsp_take && i_rx_rsp_msg.mtype[MSG_ANSWER_BIT] &&
                  i_rx_rsp_msg.mtype[MSG_PREQ_BIT] == req_preq_r && i_rx_rsp_msg.txn == txn_r &&
                  i_rx_rsp_msg.arg == req_arg_r;
    ack_good = answer_good && i_rx_rsp_msg.mtype[1:0] == ANSWER_ACCEPT;
    nack_good = answer_good && i_rx_rsp_msg.mtype[1:0] != ANSWER_ACCEPT;

    // An arming waits until no frame has started for two cycles, so that
    // s_ahead_r counts from the frame that started last
    arm_now = arm_pend_r && !i_tx_frame_start && !start_d_r;

    at_switch = i_tx_frame_start && armed_r && seq_ge(i_tx_frame_seq, switch_seq_r);

    // Growth adds paths at S; a shrink keeps them until the ramp has ended
    mask_at_switch = ramp_r ? (cur_mask_r | tgt_mask_r) : tgt_mask_r;
    mask_after = (state_r == RQ_SWITCH) ? mask_new_r : mask_old_r;

    // A newly failed path preempts: before the ACK the request is aborted,
    // in the check once the check is done, and after the ACK the armed
    // frames complete and the ramp stops
    preempt_now = dec_new_failed && !preempt_r && state_r != RQ_IDLE;

    // A held number keeps the preempted request's timeout running, so that
    // no REQ phase of one number outlasts the far end's record. When it runs
    // out in the automatic check, the check ends and the request times out.
    held_expiring = takeover_r && (timer_r == '0 || (i_tx_frame_start && timer_r <= 16'd1));
    held_timeout = state_r == RQ_CHECK && held_expiring && check_done && !kick_r;

    abort_now = !arm_pend_r &&
        ((state_r == RQ_CHECK && (preempt_now || preempt_r) && check_done && !kick_r &&
          !held_timeout) ||
         (state_r == RQ_REQ && preempt_now && !ack_good));

    ev_refuse = 1'b0;
    ev_halve = 1'b0;
    ev_nack = 1'b0;
    ev_timeout = 1'b0;
    ev_done = 1'b0;
    ev_stop = 1'b0;
    ev_remove = 1'b0;
    ev_ramp = 1'b0;
    case (state_r)
      RQ_CHECK: begin
        if (held_timeout) begin
          ev_timeout = 1'b1;
        end else if (!abort_now && !arm_now && check_done && !(check_pass && check_slope_ok)) begin
          if (auto_r && check_pass && slope_r > SLOPE_W'(1)) ev_halve = 1'b1;
          else ev_refuse = 1'b1;
        end
      end
      RQ_REQ: begin
        if (!arm_pend_r && !ack_good && !abort_now) begin
          ev_nack = nack_good;
          ev_timeout = !nack_good && i_tx_frame_start && timer_r <= 16'd1;
        end
      end
      RQ_SWITCH, RQ_RAMP: begin
        // The step taken now is the last when it lands on the target or a
        // stop has made it so; then the removal frame E follows unless a
        // preemption drops it
        if (state_r == RQ_SWITCH ? at_switch : i_tx_frame_start) begin
          if (!ramp_r || ramp_last || ramp_stopping) begin
            if ((!ramp_r || ramp_last) && mask_after == tgt_mask_r) ev_done = 1'b1;
            else if (preempt_r) ev_stop = 1'b1;
            else ev_remove = 1'b1;
          end else begin
            ev_ramp = 1'b1;
          end
        end
      end
      RQ_REMOVE: ev_done = at_switch;
      default: ;
    endcase

    // A held number ends with ABORT when no automatic request takes it over:
    // the decision dropped it, its target is not sent, or its check refused it
    takeover_drop = takeover_r && ((state_r == RQ_IDLE && (!dec_due || (auto_go && dec_impossible))) ||
                                   ev_refuse || held_timeout);

    // Every count starts over when an automatic request fails, and when one
    // that follows a preemption starts
    restart_counts = (auto_r && (ev_refuse || ev_nack || ev_timeout)) || (auto_send && pend_r);
  end

  // Decision of the automatic shrink
  bl_resize_auto #(
      .NUM_PATHS(NUM_PATHS)
  ) u_auto (
      .i_clk           (i_clk),
      .i_tx_rst_n      (i_tx_rst_n),
      .i_rx_rst_n      (i_rx_rst_n),
      .i_auto_en       (i_cfg.auto_en),
      .i_holdoff       (i_cfg.auto_holdoff),
      .i_slots_per_path(i_cfg.slots_per_path),
      .i_rx_frame      (i_rx_frame),
      .i_rx_report     (i_rx_report),
      .i_rx_report_ok  (i_rx_report_ok),
      .i_members       (mask_old_r),
      .i_parity        (par_old_r),
      .i_slots         (cur_slots_r),
      .i_open          (auto_r && state_r != RQ_IDLE),
      .i_open_removed  (parity_r ? '0 : cur_mask_r & ~tgt_mask_r),
      .i_preempted     (preempt_now && auto_r),
      .i_take          (auto_go),
      .i_restart       (restart_counts),
      .o_due           (dec_due),
      .o_new_failed    (dec_new_failed),
      .o_valid         (dec_valid),
      .o_mask          (dec_mask),
      .o_parity        (dec_par),
      .o_slots         (dec_slots),
      .o_par_only      (dec_par_only),
      .o_impossible    (dec_impossible),
      .o_taken         (dec_taken),
      .o_set_aside     (dec_set_aside),
      .o_failed        (dec_failed)
  );

  // Commit checks
  bl_resize_check #(
      .NUM_PATHS(NUM_PATHS),
      .MAX_SLOTS(MAX_SLOTS),
      .TF_W     (TF_W)
  ) u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_tx_rst_n),
      .i_start         (check_start || kick_r),
      .i_slots         (check_start ? commit_slots : tgt_slots_r),
      .i_mask          (check_start ? commit_mask : tgt_mask_r),
      .i_par           (check_start ? commit_par : tgt_par_r),
      .i_par_mixed     (check_start && par_mixed),
      .i_enable        (i_cfg.tx_path_enable),
      .i_slots_per_path(i_cfg.slots_per_path),
      .i_slope         (check_start ? i_cfg.slope : slope_r),
      .i_cm_step_max   (i_cfg.cm_step_max),
      .i_ramp          (check_start ? commit_ramp : ramp_r),
      .i_tf            (tf_r),
      .i_tf_valid      (tf_valid),
      .o_busy          (check_busy),
      .o_done          (check_done),
      .o_pass          (check_pass),
      .o_slope_ok      (check_slope_ok)
  );

  // Requester
  always_ff @(posedge i_clk) begin
    if (!i_tx_rst_n) begin
      state_r        <= RQ_IDLE;
      started_r      <= 1'b0;
      handshake_r    <= 1'b0;
      cur_slots_r    <= '0;
      cur_frac_r     <= '0;
      cur_mask_r     <= '0;
      tgt_slots_r    <= '0;
      tgt_mask_r     <= '0;
      tgt_par_r      <= '0;
      parity_r       <= 1'b0;
      slope_r        <= '0;
      ramp_r         <= 1'b0;
      up_r           <= 1'b0;
      txn_r          <= '0;
      req_arg_r      <= '0;
      req_preq_r     <= 1'b0;
      takeover_r     <= 1'b0;
      last_r         <= LAST_NONE;
      s_r            <= '0;
      timer_r        <= '0;
      switch_seq_r   <= '0;
      armed_r        <= 1'b0;
      arm_pend_r     <= 1'b0;
      arm_mask_r     <= '0;
      mask_old_r     <= '0;
      mask_new_r     <= '0;
      arm_par_r      <= '0;
      par_old_r      <= '0;
      par_new_r      <= '0;
      result_r       <= RSZ_IDLE;
      result_pulse_r <= 1'b0;
      auto_r         <= 1'b0;
      kick_r         <= 1'b0;
      preempt_r      <= 1'b0;
      preempt_sw_r   <= 1'b0;
      pend_r         <= 1'b0;
      pend_kind_r    <= PREEMPT_NONE;
      pend_sw_r      <= 1'b0;
    end else begin
      result_pulse_r <= 1'b0;
      kick_r         <= 1'b0;

      // A changed target while busy, holding or due is refused, the open one runs on
      if (commit && commit_changes &&
          (busy || (started_r && holding_r))) begin
        result_r       <= RSZ_REFUSED;
        result_pulse_r <= 1'b1;
        if (state_r == RQ_IDLE) auto_r <= 1'b0;
      end

      // Arm the schedule: S counts from the frame that started last
      if (arm_now) begin
        switch_seq_r <= s_ahead_r;
        mask_new_r   <= arm_mask_r;
        par_new_r    <= arm_par_r;
        armed_r      <= 1'b1;
        arm_pend_r   <= 1'b0;
      end

      if (state_r == RQ_IDLE && !dec_due) pend_r <= 1'b0;
      if (preempt_now && !abort_now) begin
        preempt_r    <= 1'b1;
        preempt_sw_r <= !auto_r;
      end
      if (abort_now) preempt_sw_r <= !auto_r;

      if (takeover_r && i_tx_frame_start && timer_r != '0) timer_r <= timer_r - 1'b1;

      case (state_r)
        RQ_IDLE: begin
          if (check_start) begin
            tgt_slots_r <= commit_slots;
            tgt_mask_r  <= commit_mask;
            tgt_par_r   <= commit_par;
            parity_r    <= commit_parity;
            slope_r     <= i_cfg.slope;
            ramp_r      <= commit_ramp;
            up_r        <= {commit_slots, SLOT_FRAC_W'(0)} > cur_q;
            handshake_r <= started_r;
            result_r    <= RSZ_BUSY;
            auto_r      <= 1'b0;
            pend_r      <= 1'b0;
            state_r     <= RQ_CHECK;
          end else if (auto_go) begin
            pend_r <= 1'b0;
            if (!dec_impossible) begin
              tgt_slots_r <= dec_slots;
              tgt_mask_r  <= dec_mask;
              tgt_par_r   <= dec_par;
              parity_r    <= dec_par_only;
              slope_r     <= i_cfg.auto_slope;
              ramp_r      <= !dec_par_only && {dec_slots, SLOT_FRAC_W'(0)} != cur_q;
              up_r        <= {dec_slots, SLOT_FRAC_W'(0)} > cur_q;
              handshake_r <= 1'b1;
              result_r    <= RSZ_BUSY;
              auto_r      <= 1'b1;
              kick_r      <= 1'b1;
              state_r     <= RQ_CHECK;
            end
          end
        end

        // Bring-up goes from here to SWITCH: no far end to ask, the
        // container is empty. It ends in DONE without an event, since it
        // is the container's start and not a reconfiguration.
        RQ_CHECK: begin
          if (held_timeout) begin
            result_r       <= RSZ_TIMEOUT;
            result_pulse_r <= 1'b1;
            state_r        <= RQ_IDLE;
          end else if (abort_now) begin
            state_r <= RQ_IDLE;
          end else if (arm_now) begin
            state_r <= RQ_SWITCH;
          end else if (ev_halve) begin
            slope_r <= slope_r >> 1;
            kick_r  <= 1'b1;
          end else if (ev_refuse) begin
            result_r       <= RSZ_REFUSED;
            result_pulse_r <= 1'b1;
            state_r        <= RQ_IDLE;
          end else if (check_done) begin
            if (!handshake_r) begin
              started_r  <= 1'b1;
              arm_pend_r <= 1'b1;
              arm_mask_r <= tgt_mask_r;
              arm_par_r  <= tgt_par_r;
            end else begin
              // The number advances here only, unless taken over
              if (!takeover_r) txn_r <= txn_r + 1'b1;
              req_arg_r  <= req_arg;
              req_preq_r <= parity_r;
              takeover_r <= 1'b0;
              if (!takeover_r) timer_r <= i_cfg.resize_timeout;
              state_r    <= RQ_REQ;
            end
          end
        end

        // An ACK wins over a preemption and a timeout in the same cycle, and
        // stops all of them and other answers while the arming waits
        RQ_REQ: begin
          if (i_tx_frame_start) timer_r <= timer_r - 1'b1;
          if (arm_now) begin
            s_r     <= s_ahead_r;
            state_r <= RQ_SWITCH;
          end else if (!arm_pend_r) begin
            if (ack_good) begin
              arm_pend_r <= 1'b1;
              arm_mask_r <= mask_at_switch;
              arm_par_r  <= tgt_par_r;
            end else if (abort_now) begin
              // No ABORT: the channel repeats this request until the
              // automatic one takes its number over
              takeover_r <= 1'b1;
              state_r    <= RQ_IDLE;
            end else if (ev_nack || ev_timeout) begin
              last_r         <= LAST_ABORT;
              result_r       <= ev_nack ? RSZ_NACKED : RSZ_TIMEOUT;
              result_pulse_r <= 1'b1;
              state_r        <= RQ_IDLE;
            end
          end
        end

        // Waiting for S, the first ramp step kept ready; then the ramp
        RQ_SWITCH, RQ_RAMP: begin
          if (state_r == RQ_SWITCH && at_switch) begin
            mask_old_r <= mask_new_r;
            par_old_r  <= par_new_r;
            armed_r    <= 1'b0;
          end
          if (ev_ramp) state_r <= RQ_RAMP;
          if (ev_remove) begin
            arm_pend_r <= 1'b1;
            arm_mask_r <= tgt_mask_r;
            arm_par_r  <= tgt_par_r;
            state_r    <= RQ_REMOVE;
          end
        end

        // The removal frame E is armed first, then awaited
        RQ_REMOVE: begin
          if (at_switch) begin
            mask_old_r <= mask_new_r;
            par_old_r  <= par_new_r;
            armed_r    <= 1'b0;
          end
        end

        default: state_r <= RQ_IDLE;
      endcase

      // The end of a reconfiguration
      if (ev_done) begin
        cur_slots_r    <= tgt_slots_r;
        cur_mask_r     <= tgt_mask_r;
        result_r       <= RSZ_DONE;
        result_pulse_r <= handshake_r;
        state_r        <= RQ_IDLE;
        if (ramp_r) cur_frac_r <= '0;
        if (handshake_r) last_r <= LAST_SWITCH;
      end

      // A stopped ramp keeps the slots it reached and the members in force
      if (ev_stop) begin
        cur_slots_r    <= ramp_after[SLOTS_Q_W-1:SLOT_FRAC_W];
        cur_frac_r     <= ramp_after[SLOT_FRAC_W-1:0];
        cur_mask_r     <= mask_after;
        result_r       <= RSZ_PREEMPTED;
        result_pulse_r <= 1'b1;
        state_r        <= RQ_IDLE;
        if (handshake_r) last_r <= LAST_SWITCH;
      end

      if (abort_now) begin
        result_r       <= RSZ_PREEMPTED;
        result_pulse_r <= 1'b1;
      end

      if (takeover_drop) begin
        takeover_r <= 1'b0;
        last_r     <= LAST_ABORT;
      end

      // A preemption is reported by the automatic request that follows it
      if (abort_now || ev_stop || (ev_done && (preempt_r || preempt_now))) begin
        pend_r      <= 1'b1;
        pend_sw_r   <= (preempt_r && !abort_now) ? preempt_sw_r : !auto_r;
        pend_kind_r <= abort_now ? PREEMPT_ABORTED : ev_stop ? PREEMPT_STOPPED : PREEMPT_WAITED;
      end
      if (abort_now || ev_stop || ev_done || ev_refuse || ev_nack || ev_timeout) preempt_r <= 1'b0;
    end
  end

  // Slot ramp
  bl_resize_ramp u_ramp (
      .i_clk        (i_clk),
      .i_rst_n      (i_tx_rst_n),
      .i_frame_start(i_tx_frame_start),
      .i_target     (tgt_q),
      .i_up         (up_r),
      .i_slope      (slope_r),
      .i_show       (state_r == RQ_SWITCH && ramp_r),
      .i_switch     (state_r == RQ_SWITCH && ramp_r && at_switch),
      .i_run        (state_r == RQ_RAMP),
      .i_stop       (preempt_r),
      .o_slots_q    (slots_q),
      .o_step_q     (o_slot_step_q),
      .o_after      (ramp_after),
      .o_last       (ramp_last),
      .o_stopping   (ramp_stopping),
      .o_reach      (ramp_reach)
  );

  // ---------------------------------------------------------------------
  // Messages of the request channel
  // ---------------------------------------------------------------------
  always_comb begin
    o_req_msg = '0;
    if ((handshake_r && state_r == RQ_REQ) || takeover_r) begin
      o_req_msg.mtype = req_preq_r ? MSG_PREQ : MSG_REQ;
      o_req_msg.txn   = txn_r;
      o_req_msg.arg   = req_arg_r;
    end else if (handshake_r && (state_r == RQ_SWITCH || state_r == RQ_RAMP ||
                                 state_r == RQ_REMOVE)) begin
      o_req_msg.mtype = MSG_SWITCH;
      o_req_msg.txn   = txn_r;
      o_req_msg.arg   = s_r;
    end else if (last_r == LAST_SWITCH) begin
      o_req_msg.mtype = MSG_SWITCH;
      o_req_msg.txn   = txn_r;
      o_req_msg.arg   = s_r;
    end else if (last_r == LAST_ABORT) begin
      o_req_msg.mtype = MSG_ABORT;
      o_req_msg.txn   = txn_r;
    end
  end

  // ---------------------------------------------------------------------
  // Responder
  // ---------------------------------------------------------------------
  logic             far_open;
  logic             far_switch_known;
  logic [SEQ_W-1:0] far_switch_seq;

  bl_resize_rsp #(
      .NUM_PATHS(NUM_PATHS),
      .MAX_SLOTS(MAX_SLOTS)
  ) u_rsp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rx_rst_n),
      .i_timeout     (i_cfg.resize_timeout),
      .i_rx_frame    (i_rx_frame),
      .i_req_msg     (i_rx_req_msg),
      .i_req_ok      (i_rx_req_ok),
      .i_locked      (i_rx_locked),
      .i_in_window   (i_rx_in_window),
      .i_expected    (i_cfg.rx_path_enable[NUM_PATHS-1:0]),
      .i_members     (i_rx_members),
      .i_parity      (i_rx_parity),
      .o_rsp_msg     (o_rsp_msg),
      .o_open        (far_open),
      .o_switch_known(far_switch_known),
      .o_switch_seq  (far_switch_seq)
  );

  // ---------------------------------------------------------------------
  // Status of the automatic shrink
  // ---------------------------------------------------------------------
  bl_resize_status u_status (
      .i_clk          (i_clk),
      .i_rst_n        (i_tx_rst_n),
      .i_auto         (auto_r),
      .i_open         (state_r != RQ_IDLE),
      .i_due          (due),
      .i_done         (ev_done),
      .i_refused      (ev_refuse),
      .i_nacked       (ev_nack),
      .i_timeout      (ev_timeout),
      .i_preempted    (abort_now || ev_stop),
      .i_take         (auto_go),
      .i_members      (cur_mask_r),
      .i_target_mask  (dec_mask),
      .i_target_slots (dec_slots),
      .i_par_only     (dec_par_only),
      .i_impossible   (dec_impossible),
      .i_pend         (pend_r),
      .i_pend_kind    (pend_kind_r),
      .i_pend_sw      (pend_sw_r),
      .i_report_taken (dec_taken),
      .i_set_aside    (dec_set_aside),
      .i_rx_frame     (i_rx_frame),
      .i_rx_report    (i_rx_report),
      .i_rx_report_ok (i_rx_report_ok),
      .o_auto_status  (o_auto_status)
  );

  // ---------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------
  assign o_slots_q = slots_q;
  assign o_mask_old = mask_old_r;
  assign o_mask_new = armed_r ? mask_new_r : mask_old_r;
  assign o_par_old = par_old_r;
  assign o_par_new = armed_r ? par_new_r : par_old_r;
  assign o_switch_seq = switch_seq_r;
  assign o_switch_armed = armed_r;

  // A refused or aborted target never reaches the prediction, and a
  // stopping ramp shows where its last step lands
  always_comb begin
    o_slots_target = cur_slots_r;
    if (state_r == RQ_SWITCH || state_r == RQ_RAMP || state_r == RQ_REMOVE) begin
      o_slots_target = ramp_stopping ? ramp_reach : tgt_slots_r;
    end
  end

  always_comb begin
    o_status              = '0;
    o_status.result       = result_r;
    o_status.result_pulse = result_pulse_r;
    o_status.auto_req     = auto_r;
    o_status.busy         = busy;
    o_status.far_busy     = far_open;
    o_status.slots_now    = slots_q;
    o_status.tx_members   = mask_old_r;
    o_status.tx_parity    = par_old_r;
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  // Bit n is set n edges after it, for the checks that look back n edges.
  logic [2:0] reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_tx_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[1:0], 1'b1};
  end

  logic unused_far;
  assign unused_far = far_switch_known ^ ^far_switch_seq ^ ^dec_failed ^ check_busy;

  initial begin
    assert (NUM_PATHS == 1 || NUM_PATHS == 2 || NUM_PATHS == 4 || NUM_PATHS == 8)
    else $fatal(1, "bl_resize: NUM_PATHS must be 1, 2, 4 or 8");
    assert (MAX_SLOTS >= 1 && MAX_SLOTS <= 80)
    else $fatal(1, "bl_resize: MAX_SLOTS must be 1 to 80");
  end

  // Frame starts are at least a frame of 16 words apart
  property p_frame_spacing;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      i_tx_frame_start |=> !i_tx_frame_start [* 7];
  endproperty
  a_frame_spacing :
  assume property (p_frame_spacing);

  // One open reconfiguration: its target and number stay put until it ends,
  // and the slope of an automatic request only halves while it is checked
  logic open_now;
  logic asked_now;
  assign open_now  = state_r != RQ_IDLE;
  assign asked_now = open_now && state_r != RQ_CHECK;

  property p_target_held;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1]) open_now && $past(
        open_now
    ) |-> $stable(
        {tgt_slots_r, tgt_mask_r, tgt_par_r, parity_r, auto_r}
    );
  endproperty
  a_target_held :
  assert property (p_target_held);

  property p_slope_held;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1])
      open_now && $past(open_now) && !$stable(slope_r) |->
      auto_r && state_r == RQ_CHECK && slope_r == $past(slope_r) >> 1 && $past(slope_r) > 1;
  endproperty
  a_slope_held :
  assert property (p_slope_held);

  property p_txn_held;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1]) asked_now && $past(
        asked_now
    ) |-> $stable(
        txn_r
    );
  endproperty
  a_txn_held :
  assert property (p_txn_held);

  // The number advances only when a request is first sent, and not for a
  // request that takes a preempted one's number over
  property p_number_advance;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1])
      $past(i_tx_rst_n) && !$stable(txn_r) |->
      state_r == RQ_REQ && $past(state_r) == RQ_CHECK && !$past(takeover_r) &&
      txn_r == $past(txn_r) + 1'b1;
  endproperty
  a_number_advance :
  assert property (p_number_advance);

  // A number is held only after a preemption in REQ with no answer taken.
  // While it is held the channel repeats the preempted request unchanged,
  // never ABORT, and the hold ends in a request of the same number or in
  // ABORT of it.
  property p_takeover_start;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1])
      $past(i_tx_rst_n) && $rose(takeover_r) |->
      $past(state_r == RQ_REQ && abort_now && !ack_good && !arm_pend_r);
  endproperty
  a_takeover_start :
  assert property (p_takeover_start);

  property p_takeover_held;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1])
      $past(i_tx_rst_n) && takeover_r |->
      $stable(o_req_msg) && o_req_msg.mtype inside {MSG_REQ, MSG_PREQ} &&
      state_r inside {RQ_IDLE, RQ_CHECK} && !arm_pend_r && !armed_r && o_status.busy;
  endproperty
  a_takeover_held :
  assert property (p_takeover_held);

  property p_takeover_end;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1])
      $past(i_tx_rst_n) && $fell(takeover_r) |-> o_req_msg.txn == $past(o_req_msg.txn) &&
      (state_r == RQ_REQ ? o_req_msg.mtype inside {MSG_REQ, MSG_PREQ} :
                           o_req_msg.mtype == MSG_ABORT);
  endproperty
  a_takeover_end :
  assert property (p_takeover_end);

  // A held number's timeout never starts again, in the check or in the REQ
  // phase that takes the number over
  property p_held_timer;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1])
      $past(i_tx_rst_n) && $past(takeover_r) |-> timer_r <= $past(timer_r);
  endproperty
  a_held_timer :
  assert property (p_held_timer);

  // Only an answer of the request on the channel moves the requester
  property p_answer_ours;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      state_r == RQ_REQ && (ack_good || nack_good) |->
      i_rx_rsp_msg.txn == o_req_msg.txn && i_rx_rsp_msg.arg == o_req_msg.arg &&
      i_rx_rsp_msg.mtype[MSG_PREQ_BIT] == (o_req_msg.mtype == MSG_PREQ);
  endproperty
  a_answer_ours :
  assert property (p_answer_ours);

  // A request starts only while none is open and none is due, and a
  // software commit never starts one while an automatic one is due
  property p_one_start;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      check_start || auto_go |-> state_r == RQ_IDLE && !(check_start && auto_go) && !check_busy;
  endproperty
  a_one_start :
  assert property (p_one_start);

  property p_software_not_due;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      check_start && started_r |-> !due;
  endproperty
  a_software_not_due :
  assert property (p_software_not_due);

  // The ramp moves only in the cycle after a frame start
  property p_ramp_after_frame_start;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1]) !$stable(
        slots_q
    ) |-> $past(
        i_tx_frame_start
    );
  endproperty
  a_ramp_after_frame_start :
  assert property (p_ramp_after_frame_start);

  // The ramp never passes its target, and settles on the agreed slots
  property p_ramp_bounded;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      (state_r == RQ_SWITCH || state_r == RQ_RAMP) && ramp_r |->
      (up_r ? slots_q <= tgt_q : slots_q >= tgt_q);
  endproperty
  a_ramp_bounded :
  assert property (p_ramp_bounded);

  // Outside a ramp the slots are those in force, whose fraction is zero
  // except where a stopped ramp left one
  property p_idle_slots;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      state_r == RQ_IDLE || state_r == RQ_CHECK || state_r == RQ_REQ |-> slots_q == cur_q;
  endproperty
  a_idle_slots :
  assert property (p_idle_slots);

  property p_fraction_from_stop;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1])
      cur_frac_r != '0 && !$stable(cur_frac_r) |-> $past(ev_stop);
  endproperty
  a_fraction_from_stop :
  assert property (p_fraction_from_stop);

  // A step never exceeds the slope
  property p_step_bounded;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      o_slot_step_q != '0 |->
      o_slot_step_q <= $signed({1'b0, SLOTS_Q_W'(slope_r)}) &&
      -o_slot_step_q <= $signed({1'b0, SLOTS_Q_W'(slope_r)});
  endproperty
  a_step_bounded :
  assert property (p_step_bounded);

  // Armed at least the lead plus one ahead of the frame that last started
  property p_switch_lead;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[2]) $rose(
        armed_r
    ) || (armed_r && $changed(
        switch_seq_r
    )) |-> switch_seq_r - last_seq_r == SEQ_W'($past(
        lead_next_r, 2
    ));
  endproperty
  a_switch_lead :
  assert property (p_switch_lead);

  // An armed S or E always completes: a schedule is armed once it is
  // pending, and disarmed only by its own frame
  property p_armed_completes;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1])
      $fell(armed_r) |-> $past(at_switch);
  endproperty
  a_armed_completes :
  assert property (p_armed_completes);

  property p_pending_arms;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1])
      $fell(arm_pend_r) |-> armed_r && $past(arm_now);
  endproperty
  a_pending_arms :
  assert property (p_pending_arms);

  // The masks and the parity change only right after frame S has started
  property p_mask_at_switch;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1]) !$stable(
        {mask_old_r, par_old_r}
    ) |-> $past(
        at_switch
    );
  endproperty
  a_mask_at_switch :
  assert property (p_mask_at_switch);

  // An abort leaves the configuration in force alone
  property p_abort_keeps_config;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[1]) state_r == RQ_REQ && $past(
        state_r
    ) == RQ_REQ |-> $stable(
        {mask_old_r, par_old_r}
    ) && $stable(
        slots_q
    ) && !armed_r;
  endproperty
  a_abort_keeps_config :
  assert property (p_abort_keeps_config);

  property p_result_pulse;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      result_pulse_r |->
      result_r inside {RSZ_DONE, RSZ_REFUSED, RSZ_NACKED, RSZ_TIMEOUT, RSZ_PREEMPTED};
  endproperty
  a_result_pulse :
  assert property (p_result_pulse);

  // The members in force are always built paths
  property p_mask_built;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0]) (mask_old_r & ~BUILT) == '0;
  endproperty
  a_mask_built :
  assert property (p_mask_built);

  // A parity change moves no slots and no members
  property p_parity_alone;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      parity_r && state_r != RQ_IDLE && state_r != RQ_CHECK |->
      !ramp_r && tgt_slots_r == cur_slots_r && tgt_mask_r == cur_mask_r;
  endproperty
  a_parity_alone :
  assert property (p_parity_alone);

  // The parity path in force is a built path and never a data member
  logic [MAX_PATHS-1:0] par_path_old;
  assign par_path_old = par_onehot(par_old_r);

  property p_parity_apart;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      (par_path_old & (mask_old_r | ~BUILT)) == '0;
  endproperty
  a_parity_apart :
  assert property (p_parity_apart);

  // An automatic request keeps a data member, removes only members in
  // force, and asks for no more slots than those in force and than what
  // the remaining members carry
  property p_auto_keeps_member;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      auto_r && open_now |-> tgt_mask_r != '0 && (tgt_mask_r & ~cur_mask_r) == '0;
  endproperty
  a_auto_keeps_member :
  assert property (p_auto_keeps_member);

  property p_auto_slots;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      auto_send |-> {dec_slots, SLOT_FRAC_W'(0)} <= cur_q &&
      16 * int'(dec_slots) <= int'(i_cfg.slots_per_path) * int'(popcount8(dec_mask)) &&
      (dec_par_only ? dec_mask == cur_mask_r && dec_slots == cur_slots_r : dec_slots != '0);
  endproperty
  a_auto_slots :
  assert property (p_auto_slots);

  // A preemption ends the open reconfiguration: aborted before the ACK,
  // otherwise at its next armed frame or ramp step
  property p_preempt_ends;
    @(posedge i_clk) disable iff (!i_tx_rst_n || !reset_seen_r[0])
      preempt_r |-> state_r inside {RQ_REQ, RQ_CHECK, RQ_SWITCH, RQ_RAMP, RQ_REMOVE} &&
      (state_r == RQ_REQ -> arm_pend_r);
  endproperty
  a_preempt_ends :
  assert property (p_preempt_ends);
`endif

endmodule

// Requester of the resize control. It takes a committed target, or the
// automatic shrink's, checks it, asks the far end with REQ or PREQ and, on
// ACK, names the switch frame S, from which the slots ramp and added paths
// join. A newly failed path preempts the open reconfiguration, and one
// preempted in REQ hands its transaction number to the automatic request.
module bl_resize_req
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 8,
    parameter int unsigned MAX_SLOTS = 80,
    parameter int unsigned TF_W      = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // The requester reads a few fields of the shared configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                          i_cfg,
    input  cmd_t                          i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_tx_frame_start,
    input  logic          [    SEQ_W-1:0] i_tx_frame_seq,
    input  logic                          i_rx_frame,
    input  msg_t                          i_rx_rsp_msg,
    input  logic                          i_rx_rsp_ok,
    input  logic          [     TF_W-1:0] i_tf,
    input  logic                          i_tf_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [    SEQ_W-1:0] i_last_seq,
    input  logic          [          4:0] i_lead_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_start_d,
    input  logic                          i_holding,
    input  logic          [    SEQ_W-1:0] i_s_ahead,
    input  logic                          i_dec_due,
    input  logic                          i_dec_new_failed,
    input  logic                          i_dec_valid,
    input  logic          [MAX_PATHS-1:0] i_dec_mask,
    input  par_t                          i_dec_par,
    input  logic          [  SLOTS_W-1:0] i_dec_slots,
    input  logic                          i_dec_par_only,
    input  logic                          i_dec_impossible,
    output logic          [MAX_PATHS-1:0] o_cur_mask,
    output logic          [  SLOTS_W-1:0] o_cur_slots,
    output logic                          o_auto_open,
    output logic          [MAX_PATHS-1:0] o_open_removed,
    output logic                          o_auto_preempted,
    output logic                          o_auto_take,
    output logic                          o_restart,
    output logic                          o_auto,
    output logic                          o_open,
    output logic                          o_due,
    output logic                          o_done,
    output logic                          o_refused,
    output logic                          o_nacked,
    output logic                          o_timeout,
    output logic                          o_preempted,
    output logic                          o_pend,
    output auto_preempt_e                 o_pend_kind,
    output logic                          o_pend_sw,
    output logic          [SLOTS_Q_W-1:0] o_slots_q,
    output logic signed   [  SLOTS_Q_W:0] o_slot_step_q,
    output logic          [  SLOTS_W-1:0] o_slots_target,
    output logic          [MAX_PATHS-1:0] o_mask_old,
    output logic          [MAX_PATHS-1:0] o_mask_new,
    output par_t                          o_par_old,
    output par_t                          o_par_new,
    output logic          [    SEQ_W-1:0] o_switch_seq,
    output logic                          o_switch_armed,
    output msg_t                          o_req_msg,
    output rsz_result_e                   o_result,
    output logic                          o_result_pulse,
    output logic                          o_busy,
    output logic                          o_txn_held
);

  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);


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
  logic                        refuse_late_r;
  logic                        landing_r;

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
  logic                        due;
  logic                        busy;
  logic                        refuse_now;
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
  logic                        txn_end;
  logic                        next_held;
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
  logic                        ev_end;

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
    // so does a number held for the automatic request after a preemption.
    // A completed automatic request stays busy for one more cycle, because
    // the register block writes its target into both sets only at the end
    // of that cycle, and a commit taken there would copy the old shadow.
    due = i_dec_due || (auto_r && state_r != RQ_IDLE);
    busy = state_r != RQ_IDLE || due || takeover_r || landing_r;

    // The first commit with slots above zero starts the container
    if (!started_r) begin
      check_start = commit && state_r == RQ_IDLE && commit_slots != '0;
    end else begin
      check_start = commit && commit_changes && !busy && !i_holding && !next_held;
    end

    // The decision's target, once the requester is free and out of the
    // hold-off. A software commit in the same cycle, or one whose refusal
    // is still to be shown, is refused first.
    auto_go = state_r == RQ_IDLE && started_r && !i_holding && i_dec_due &&
              i_dec_valid && !(commit && commit_changes) && !refuse_late_r;
    auto_send = auto_go && !i_dec_impossible;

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
    // i_s_ahead counts from the frame that started last
    arm_now = arm_pend_r && !i_tx_frame_start && !i_start_d;

    at_switch = i_tx_frame_start && armed_r && seq_ge(i_tx_frame_seq, switch_seq_r);

    // Growth adds paths at S; a shrink keeps them until the ramp has ended
    mask_at_switch = ramp_r ? (cur_mask_r | tgt_mask_r) : tgt_mask_r;
    mask_after = (state_r == RQ_SWITCH) ? mask_new_r : mask_old_r;

    // A newly failed path preempts: before the ACK the request is aborted,
    // in the check once the check is done, and after the ACK the armed
    // frames complete and the ramp stops
    preempt_now = i_dec_new_failed && !preempt_r && state_r != RQ_IDLE;

    // A held number keeps the preempted request's timeout running, so that
    // no REQ phase of one number outlasts the far end's record. When it runs
    // out in the automatic check, the check is aborted at once and the
    // request times out, so the frame after it already carries ABORT. A
    // check started in this cycle is aborted in the next.
    held_expiring = takeover_r && (timer_r == '0 || (i_tx_frame_start && timer_r <= 16'd1));
    held_timeout = state_r == RQ_CHECK && held_expiring && !kick_r;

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
    takeover_drop = takeover_r && ((state_r == RQ_IDLE && (!i_dec_due || (auto_go && i_dec_impossible))) ||
                                   ev_refuse || held_timeout);

    // Every transaction that opened a number ends here, answered or not. The
    // bring-up opens none and is left out.
    txn_end = ev_nack || ev_timeout || takeover_drop || (handshake_r && (ev_done || ev_stop));

    // A commit refused as the open request ends is shown in the cycle after
    // that request's own result, so that neither is lost
    refuse_now = commit && commit_changes && (busy || (started_r && (i_holding || next_held)));
    ev_end = ev_done || ev_stop || abort_now || ev_refuse || ev_nack || ev_timeout;

    // Every count starts over when an automatic request fails, and when one
    // that follows a preemption starts
    restart_counts = (auto_r && (ev_refuse || ev_nack || ev_timeout)) || (auto_send && pend_r);
  end

  // Commit checks
  bl_resize_check #(
      .NUM_PATHS(NUM_PATHS),
      .MAX_SLOTS(MAX_SLOTS),
      .TF_W     (TF_W)
  ) u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (check_start || kick_r),
      .i_abort         (held_timeout),
      .i_slots         (check_start ? commit_slots : tgt_slots_r),
      .i_mask          (check_start ? commit_mask : tgt_mask_r),
      .i_par           (check_start ? commit_par : tgt_par_r),
      .i_par_mixed     (check_start && par_mixed),
      .i_enable        (i_cfg.tx_path_enable),
      .i_slots_per_path(i_cfg.slots_per_path),
      .i_slope         (check_start ? i_cfg.slope : slope_r),
      .i_cm_step_max   (i_cfg.cm_step_max),
      .i_ramp          (check_start ? commit_ramp : ramp_r),
      .i_tf            (i_tf),
      .i_tf_valid      (i_tf_valid),
      .o_busy          (check_busy),
      .o_done          (check_done),
      .o_pass          (check_pass),
      .o_slope_ok      (check_slope_ok)
  );

  // Requester
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
      refuse_late_r  <= 1'b0;
      landing_r      <= 1'b0;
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
      refuse_late_r  <= refuse_now && ev_end;
      landing_r      <= auto_r && ev_done;

      // A changed target while busy, holding, due or with the next number held
      // is refused, and the open one runs on
      if (refuse_now || refuse_late_r) begin
        result_r       <= RSZ_REFUSED;
        result_pulse_r <= 1'b1;
        if (state_r == RQ_IDLE) auto_r <= 1'b0;
      end

      // Arm the schedule: S counts from the frame that started last
      if (arm_now) begin
        switch_seq_r <= i_s_ahead;
        mask_new_r   <= arm_mask_r;
        par_new_r    <= arm_par_r;
        armed_r      <= 1'b1;
        arm_pend_r   <= 1'b0;
      end

      if (state_r == RQ_IDLE && !i_dec_due) pend_r <= 1'b0;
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
            if (!i_dec_impossible) begin
              tgt_slots_r <= i_dec_slots;
              tgt_mask_r  <= i_dec_mask;
              tgt_par_r   <= i_dec_par;
              parity_r    <= i_dec_par_only;
              slope_r     <= i_cfg.auto_slope;
              ramp_r      <= !i_dec_par_only && {i_dec_slots, SLOT_FRAC_W'(0)} != cur_q;
              up_r        <= {i_dec_slots, SLOT_FRAC_W'(0)} > cur_q;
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
            end else if (!takeover_r && next_held) begin
              // Check again until the next number is free
              kick_r <= 1'b1;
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
            s_r     <= i_s_ahead;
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

  // Holds of ended numbers
  bl_resize_hold u_hold (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame_start(i_tx_frame_start),
      .i_timeout    (i_cfg.resize_timeout),
      .i_txn_end    (txn_end),
      .i_end_txn    (txn_r),
      .i_next_txn   (txn_r + 4'd1),
      .o_next_held  (next_held)
  );

  // Slot ramp
  bl_resize_ramp u_ramp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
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
  // Outputs
  // ---------------------------------------------------------------------
  assign o_cur_mask = cur_mask_r;
  assign o_cur_slots = cur_slots_r;
  assign o_auto_open = auto_r && state_r != RQ_IDLE;
  assign o_open_removed = parity_r ? '0 : cur_mask_r & ~tgt_mask_r;
  assign o_auto_preempted = preempt_now && auto_r;
  assign o_auto_take = auto_go;
  assign o_restart = restart_counts;
  assign o_auto = auto_r;
  assign o_open = state_r != RQ_IDLE;
  assign o_due = due;
  assign o_done = ev_done;
  assign o_refused = ev_refuse;
  assign o_nacked = ev_nack;
  assign o_timeout = ev_timeout;
  assign o_preempted = abort_now || ev_stop;
  assign o_pend = pend_r;
  assign o_pend_kind = pend_kind_r;
  assign o_pend_sw = pend_sw_r;
  assign o_slots_q = slots_q;
  assign o_mask_old = mask_old_r;
  assign o_mask_new = armed_r ? mask_new_r : mask_old_r;
  assign o_par_old = par_old_r;
  assign o_par_new = armed_r ? par_new_r : par_old_r;
  assign o_switch_seq = switch_seq_r;
  assign o_switch_armed = armed_r;
  assign o_result = result_r;
  assign o_result_pulse = result_pulse_r;
  assign o_busy = busy;
  assign o_txn_held = next_held;

  // A refused or aborted target never reaches the prediction, and a
  // stopping ramp shows where its last step lands
  always_comb begin
    o_slots_target = cur_slots_r;
    if (state_r == RQ_SWITCH || state_r == RQ_RAMP || state_r == RQ_REMOVE) begin
      o_slots_target = ramp_stopping ? ramp_reach : tgt_slots_r;
    end
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  // Edges since the reset was last released, saturating. A disable iff reads the
  // value after this edge, so a check that looks back n edges waits while it is n or less.
  logic [1:0] since_reset_r;

  initial since_reset_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || !reset_seen_r) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end


  logic unused_check;
  assign unused_check = check_busy;

  initial begin
    assert (NUM_PATHS == 1 || NUM_PATHS == 2 || NUM_PATHS == 4 || NUM_PATHS == 8)
    else $fatal(1, "bl_resize_req: NUM_PATHS must be 1, 2, 4 or 8");
    assert (MAX_SLOTS >= 1 && MAX_SLOTS <= 80)
    else $fatal(1, "bl_resize_req: MAX_SLOTS must be 1 to 80");
  end


  // One open reconfiguration: its target and number stay put until it ends,
  // and the slope of an automatic request only halves while it is checked
  logic open_now;
  logic asked_now;
  assign open_now  = state_r != RQ_IDLE;
  assign asked_now = open_now && state_r != RQ_CHECK;

  property p_target_held;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) open_now && $past(
        open_now
    ) |-> $stable(
        {tgt_slots_r, tgt_mask_r, tgt_par_r, parity_r, auto_r}
    );
  endproperty
  a_target_held :
  assert property (p_target_held);

  property p_slope_held;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      open_now && $past(open_now) && !$stable(slope_r) |->
      auto_r && state_r == RQ_CHECK && slope_r == $past(slope_r) >> 1 && $past(slope_r) > 1;
  endproperty
  a_slope_held :
  assert property (p_slope_held);

  property p_txn_held;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) asked_now && $past(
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
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      $past(i_rst_n) && !$stable(txn_r) |->
      state_r == RQ_REQ && $past(state_r) == RQ_CHECK && !$past(takeover_r) &&
      txn_r == $past(txn_r) + 1'b1;
  endproperty
  a_number_advance :
  assert property (p_number_advance);

  // A number opened was free, and every number that ends goes to the hold
  property p_open_free;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      $past(i_rst_n) && !$stable(txn_r) |-> !$past(next_held);
  endproperty
  a_open_free :
  assert property (p_open_free);

  property p_end_held;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      result_pulse_r && result_r inside {RSZ_DONE, RSZ_NACKED, RSZ_TIMEOUT} |-> $past(txn_end);
  endproperty
  a_end_held :
  assert property (p_end_held);

  // A number is held only after a preemption in REQ with no answer taken.
  // While it is held the channel repeats the preempted request unchanged,
  // never ABORT, and the hold ends in a request of the same number or in
  // ABORT of it.
  property p_takeover_start;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      $past(i_rst_n) && $rose(takeover_r) |->
      $past(state_r == RQ_REQ && abort_now && !ack_good && !arm_pend_r);
  endproperty
  a_takeover_start :
  assert property (p_takeover_start);

  property p_takeover_held;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      $past(i_rst_n) && takeover_r |->
      $stable(o_req_msg) && o_req_msg.mtype inside {MSG_REQ, MSG_PREQ} &&
      state_r inside {RQ_IDLE, RQ_CHECK} && !arm_pend_r && !armed_r && busy;
  endproperty
  a_takeover_held :
  assert property (p_takeover_held);

  property p_takeover_end;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      $past(i_rst_n) && $fell(takeover_r) |-> o_req_msg.txn == $past(o_req_msg.txn) &&
      (state_r == RQ_REQ ? o_req_msg.mtype inside {MSG_REQ, MSG_PREQ} :
                           o_req_msg.mtype == MSG_ABORT);
  endproperty
  a_takeover_end :
  assert property (p_takeover_end);

  // A held number's timeout never starts again, in the check or in the REQ
  // phase that takes the number over
  property p_held_timer;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      $past(i_rst_n) && $past(takeover_r) |-> timer_r <= $past(timer_r);
  endproperty
  a_held_timer :
  assert property (p_held_timer);

  // A held number's timeout that runs out as a check starts ends that check in the next
  // cycle, and the aborted check leaves nothing behind
  property p_held_timeout_now;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      state_r == RQ_CHECK && held_expiring && kick_r |=> held_timeout;
  endproperty
  a_held_timeout_now :
  assert property (p_held_timeout_now);

  property p_held_timeout_ends_check;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      held_timeout |=> state_r == RQ_IDLE && !check_busy && !check_done;
  endproperty
  a_held_timeout_ends_check :
  assert property (p_held_timeout_ends_check);

  // Only an answer of the request on the channel moves the requester
  property p_answer_ours;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      state_r == RQ_REQ && (ack_good || nack_good) |->
      i_rx_rsp_msg.txn == o_req_msg.txn && i_rx_rsp_msg.arg == o_req_msg.arg &&
      i_rx_rsp_msg.mtype[MSG_PREQ_BIT] == (o_req_msg.mtype == MSG_PREQ);
  endproperty
  a_answer_ours :
  assert property (p_answer_ours);

  // A request starts only while none is open and none is due, and a
  // software commit never starts one while an automatic one is due
  property p_one_start;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      check_start || auto_go |-> state_r == RQ_IDLE && !(check_start && auto_go) && !check_busy;
  endproperty
  a_one_start :
  assert property (p_one_start);

  property p_software_not_due;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      check_start && started_r |-> !due;
  endproperty
  a_software_not_due :
  assert property (p_software_not_due);

  // No commit is taken in the cycle after an automatic request is done,
  // while the register block still holds the old target in both sets
  property p_landing_refuses;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      landing_r |-> !check_start && busy;
  endproperty
  a_landing_refuses :
  assert property (p_landing_refuses);

  // Every refused commit shows as a refusal, a cycle late when the open
  // request ends in the same cycle
  property p_refusal_shown;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      $past(i_rst_n) && ($past(refuse_now && !ev_end) || $past(refuse_late_r)) |->
      result_pulse_r && result_r == RSZ_REFUSED;
  endproperty
  a_refusal_shown :
  assert property (p_refusal_shown);

  // The ramp moves only in the cycle after a frame start
  property p_ramp_after_frame_start;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) !$stable(
        slots_q
    ) |-> $past(
        i_tx_frame_start
    );
  endproperty
  a_ramp_after_frame_start :
  assert property (p_ramp_after_frame_start);

  // The ramp never passes its target, and settles on the agreed slots
  property p_ramp_bounded;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (state_r == RQ_SWITCH || state_r == RQ_RAMP) && ramp_r |->
      (up_r ? slots_q <= tgt_q : slots_q >= tgt_q);
  endproperty
  a_ramp_bounded :
  assert property (p_ramp_bounded);

  // Outside a ramp the slots are those in force, whose fraction is zero
  // except where a stopped ramp left one
  property p_idle_slots;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      state_r == RQ_IDLE || state_r == RQ_CHECK || state_r == RQ_REQ |-> slots_q == cur_q;
  endproperty
  a_idle_slots :
  assert property (p_idle_slots);

  property p_fraction_from_stop;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      cur_frac_r != '0 && !$stable(cur_frac_r) |-> $past(ev_stop);
  endproperty
  a_fraction_from_stop :
  assert property (p_fraction_from_stop);

  // A step never exceeds the slope
  property p_step_bounded;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      o_slot_step_q != '0 |->
      o_slot_step_q <= $signed({1'b0, SLOTS_Q_W'(slope_r)}) &&
      -o_slot_step_q <= $signed({1'b0, SLOTS_Q_W'(slope_r)});
  endproperty
  a_step_bounded :
  assert property (p_step_bounded);

  // Armed at least the lead plus one ahead of the frame that last started
  property p_switch_lead;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd3) $rose(
        armed_r
    ) || (armed_r && $changed(
        switch_seq_r
    )) |-> switch_seq_r - i_last_seq == SEQ_W'($past(
        i_lead_next, 2
    ));
  endproperty
  a_switch_lead :
  assert property (p_switch_lead);

  // An armed S or E always completes: a schedule is armed once it is
  // pending, and disarmed only by its own frame
  property p_armed_completes;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      $fell(armed_r) |-> $past(at_switch);
  endproperty
  a_armed_completes :
  assert property (p_armed_completes);

  property p_pending_arms;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      $fell(arm_pend_r) |-> armed_r && $past(arm_now);
  endproperty
  a_pending_arms :
  assert property (p_pending_arms);

  // The masks and the parity change only right after frame S has started
  property p_mask_at_switch;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) !$stable(
        {mask_old_r, par_old_r}
    ) |-> $past(
        at_switch
    );
  endproperty
  a_mask_at_switch :
  assert property (p_mask_at_switch);

  // An abort leaves the configuration in force alone
  property p_abort_keeps_config;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) state_r == RQ_REQ && $past(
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
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      result_pulse_r |->
      result_r inside {RSZ_DONE, RSZ_REFUSED, RSZ_NACKED, RSZ_TIMEOUT, RSZ_PREEMPTED};
  endproperty
  a_result_pulse :
  assert property (p_result_pulse);

  // The members in force are always built paths
  property p_mask_built;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) (mask_old_r & ~BUILT) == '0;
  endproperty
  a_mask_built :
  assert property (p_mask_built);

  // A parity change moves no slots and no members
  property p_parity_alone;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      parity_r && state_r != RQ_IDLE && state_r != RQ_CHECK |->
      !ramp_r && tgt_slots_r == cur_slots_r && tgt_mask_r == cur_mask_r;
  endproperty
  a_parity_alone :
  assert property (p_parity_alone);

  // The parity path in force is a built path and never a data member
  logic [MAX_PATHS-1:0] par_path_old;
  assign par_path_old = par_onehot(par_old_r);

  property p_parity_apart;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (par_path_old & (mask_old_r | ~BUILT)) == '0;
  endproperty
  a_parity_apart :
  assert property (p_parity_apart);

  // An automatic request keeps a data member, removes only members in
  // force, and asks for no more slots than those in force and than what
  // the remaining members carry
  property p_auto_keeps_member;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      auto_r && open_now |-> tgt_mask_r != '0 && (tgt_mask_r & ~cur_mask_r) == '0;
  endproperty
  a_auto_keeps_member :
  assert property (p_auto_keeps_member);

  property p_auto_slots;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      auto_send |-> {i_dec_slots, SLOT_FRAC_W'(0)} <= cur_q &&
      16 * int'(i_dec_slots) <= int'(i_cfg.slots_per_path) * int'(popcount8(i_dec_mask)) &&
      (i_dec_par_only ? i_dec_mask == cur_mask_r && i_dec_slots == cur_slots_r : i_dec_slots != '0);
  endproperty
  a_auto_slots :
  assert property (p_auto_slots);

  // A preemption ends the open reconfiguration: aborted before the ACK,
  // otherwise at its next armed frame or ramp step
  property p_preempt_ends;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      preempt_r |-> state_r inside {RQ_REQ, RQ_CHECK, RQ_SWITCH, RQ_RAMP, RQ_REMOVE} &&
      (state_r == RQ_REQ -> arm_pend_r);
  endproperty
  a_preempt_ends :
  assert property (p_preempt_ends);
`endif

endmodule

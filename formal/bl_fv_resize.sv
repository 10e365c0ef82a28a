// Resize handshake harness: two bl_resize ends back to back through a lossy
// message channel, each end with its own frame ticker
module bl_fv_resize
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS   = 2,
    parameter int unsigned MAX_SLOTS   = 80,
    parameter int unsigned FRAME_MIN   = 16,
    parameter int unsigned FRAME_MAX   = 18,
    parameter int unsigned TIMEOUT     = 4,
    parameter int unsigned LEAD        = 2,
    parameter int unsigned SLOTS_LIMIT = 3,
    parameter int unsigned REQ_LOSSES  = LEAD
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic [1:0]                i_frame,
    input logic [1:0][    SEQ_W-1:0] i_seq_start,
    input logic [1:0]                i_commit,
    input logic [1:0][  SLOTS_W-1:0] i_slots,
    input logic [1:0][NUM_PATHS-1:0] i_members,
    input par_t [1:0]                i_parity,
    input logic [1:0][          1:0] i_slope_shift,
    input logic [1:0]                i_deliver,
    input logic [1:0]                i_req_lost,
    input logic [1:0]                i_rsp_lost,
    input logic [1:0][NUM_PATHS-1:0] i_locked,
    input logic [1:0][NUM_PATHS-1:0] i_in_window,
    input report_t [1:0]             i_report,
    input logic [1:0]                i_report_ok,
    input logic [1:0]                i_auto_en,
    input logic [1:0][          7:0] i_holdoff,
    input logic [1:0][          1:0] i_auto_shift
);

  localparam int unsigned GAP_W = 5;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned EPOCH_W = 4;
  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // The commit check answers 22 cycles after the commit, so it spans two
  // frame starts when frames are shorter than that. An automatic request
  // starts its check one cycle after it is taken.
  localparam int unsigned CHECK_CYCLES = 22;
  localparam int unsigned CHECK_FRAMES = (CHECK_CYCLES - 1) / FRAME_MIN + 1;
  localparam int unsigned CHECK_FRAMES_AUTO = CHECK_CYCLES / FRAME_MIN + 1;

  // State codes of the requester and of its check
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_CHECK = 3'd1;
  localparam logic [2:0] ST_REQ = 3'd2;
  localparam logic [2:0] ST_SWITCH = 3'd3;
  localparam logic [2:0] ST_RAMP = 3'd4;
  localparam logic [2:0] ST_REMOVE = 3'd5;
  localparam logic [2:0] CK_IDLE = 3'd0;
  localparam logic [2:0] CK_SETTLE = 3'd1;
  localparam logic [2:0] CK_WAIT = 3'd2;
  localparam logic [2:0] CK_MUL = 3'd3;
  localparam logic [2:0] CK_DECIDE = 3'd4;

  // Ends are indexed e = 0, 1. Direction d runs from the requester of end d
  // to the responder of end 1 - d and back.

  // Frame tickers
  logic [1:0]            frame_start;
  logic [1:0]            start_d_r;
  logic [1:0][SEQ_W-1:0] seq_r;
  logic [1:0][SEQ_W-1:0] frame_seq;
  logic [1:0][GAP_W-1:0] gap_r;

  assign frame_start = i_frame;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < 2; e++) begin
      if (!i_rst_n) begin
        seq_r[e]     <= i_seq_start[e];
        gap_r[e]     <= GAP_W'(FRAME_MIN);
        start_d_r[e] <= 1'b0;
      end else begin
        start_d_r[e] <= frame_start[e];
        if (frame_start[e]) begin
          seq_r[e] <= seq_r[e] + 1'b1;
          gap_r[e] <= GAP_W'(1);
        end else if (gap_r[e] != '1) begin
          gap_r[e] <= gap_r[e] + 1'b1;
        end
      end
    end
  end

  assign frame_seq = seq_r;

  // Configuration of both ends
  cfg_t [1:0] cfg;
  cmd_t [1:0] cmd;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      cfg[e]                = '0;
      cfg[e].slots          = i_slots[e];
      cfg[e].tx_members     = MAX_PATHS'(i_members[e]);
      cfg[e].tx_parity      = i_parity[e];
      cfg[e].slope          = SLOPE_W'(256 >> i_slope_shift[e]);
      cfg[e].tx_path_enable = BUILT;
      cfg[e].rx_path_enable = BUILT;
      cfg[e].slots_per_path = 8'd183;
      cfg[e].cm_step_max    = 12'd64;
      cfg[e].resize_timeout = 16'(TIMEOUT);
      cfg[e].switch_lead    = 4'(LEAD);
`ifdef FV_REPORTS_OFF
      cfg[e].auto_en        = 1'b0;
`else
      cfg[e].auto_en        = i_auto_en[e];
`endif
      cfg[e].auto_holdoff   = i_holdoff[e];
      cfg[e].auto_slope     = SLOPE_W'(256 >> i_auto_shift[e]);
      cmd[e]                = '0;
      cmd[e].commit         = i_commit[e];
    end
  end

  // Channel of each direction: the messages of one frame, taken in the
  // cycle after its start, delivered before the next one
  logic        [1:0]                pending_r;
  msg_t        [1:0]                flight_req_r;
  msg_t        [1:0]                flight_rsp_r;
  logic        [1:0]                deliver;
  logic        [1:0]                rx_frame;
  msg_t        [1:0]                rx_req_msg;
  msg_t        [1:0]                rx_rsp_msg;
  logic        [1:0]                rx_req_ok;
  logic        [1:0]                rx_rsp_ok;

  // Outputs of the ends
  msg_t        [1:0]                req_msg;
  msg_t        [1:0]                rsp_msg;
  logic        [1:0][SLOTS_Q_W-1:0] slots_q;
  logic        [1:0][MAX_PATHS-1:0] mask_old;
  par_t        [1:0]                par_old;
  logic        [1:0][    SEQ_W-1:0] switch_seq;
  logic        [1:0]                switch_armed;
  rsz_status_t [1:0]                status;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      deliver[d] = pending_r[d] && (i_deliver[d] || start_d_r[d]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < 2; d++) begin
      if (!i_rst_n) begin
        pending_r[d] <= 1'b0;
      end else if (start_d_r[d]) begin
        pending_r[d]    <= 1'b1;
        flight_req_r[d] <= req_msg[d];
        flight_rsp_r[d] <= rsp_msg[d];
      end else if (deliver[d]) begin
        pending_r[d] <= 1'b0;
      end
    end
  end

  // End e receives the frames of end 1 - e
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      rx_frame[e]   = deliver[1-e];
      rx_req_msg[e] = flight_req_r[1-e];
      rx_rsp_msg[e] = flight_rsp_r[1-e];
      rx_req_ok[e]  = !i_req_lost[1-e];
      rx_rsp_ok[e]  = !i_rsp_lost[1-e];
    end
  end

  // Design, both ends
  for (genvar e = 0; e < 2; e++) begin : g_end
    bl_resize #(
        .NUM_PATHS(NUM_PATHS),
        .MAX_SLOTS(MAX_SLOTS)
    ) u_resize (
        .i_clk           (i_clk),
        .i_tx_rst_n      (i_rst_n),
        .i_rx_rst_n      (i_rst_n),
        .i_cfg           (cfg[e]),
        .i_cmd           (cmd[e]),
        .i_tx_frame_start(frame_start[e]),
        .i_tx_frame_seq  (frame_seq[e]),
        .i_rx_frame      (rx_frame[e]),
        .i_rx_req_msg    (rx_req_msg[e]),
        .i_rx_req_ok     (rx_req_ok[e]),
        .i_rx_rsp_msg    (rx_rsp_msg[e]),
        .i_rx_rsp_ok     (rx_rsp_ok[e]),
        .i_rx_locked     (i_locked[e]),
        .i_rx_in_window  (i_in_window[e]),
        .i_rx_members    (mask_old[1-e][NUM_PATHS-1:0]),
        .i_rx_parity     (par_old[1-e]),
`ifdef FV_REPORTS_OFF
        .i_rx_report     ('0),
        .i_rx_report_ok  (1'b0),
`else
        .i_rx_report     (i_report[e]),
        .i_rx_report_ok  (i_report_ok[e]),
`endif
        .o_slots_q       (slots_q[e]),
        .o_slots_target  (),
        .o_slot_step_q   (),
        .o_mask_old      (mask_old[e]),
        .o_mask_new      (),
        .o_par_old       (par_old[e]),
        .o_par_new       (),
        .o_switch_seq    (switch_seq[e]),
        .o_switch_armed  (switch_armed[e]),
        .o_req_msg       (req_msg[e]),
        .o_rsp_msg       (rsp_msg[e]),
        .o_status        (status[e]),
        .o_auto_status   ()
    );
  end

  // Requester state and the decision's target, read inside each end
  logic          [1:0]                unit_open;
  logic          [1:0]                unit_req;
  logic          [1:0]                unit_takeover;
  logic          [1:0]                unit_auto;
  logic          [1:0]                unit_preempt;
  logic          [1:0]                unit_slope_ok;
  auto_preempt_e [1:0]                unit_pend_kind;
  logic          [1:0][  SLOTS_W-1:0] dec_slots;
  logic          [1:0][MAX_PATHS-1:0] dec_mask;
  par_t          [1:0]                dec_par;

  for (genvar e = 0; e < 2; e++) begin : g_tap
    assign unit_open[e]      = g_end[e].u_resize.u_req.state_r != ST_IDLE;
    assign unit_req[e]       = g_end[e].u_resize.u_req.state_r == ST_REQ;
    assign unit_takeover[e]  = g_end[e].u_resize.u_req.takeover_r;
    assign unit_auto[e]      = g_end[e].u_resize.u_req.auto_r;
    assign unit_preempt[e]   = g_end[e].u_resize.u_req.preempt_now;
    assign unit_slope_ok[e]  = g_end[e].u_resize.u_req.u_check.slope_ok_r;
    assign unit_pend_kind[e] = g_end[e].u_resize.u_req.pend_kind_r;
    assign dec_slots[e]      = g_end[e].u_resize.dec_slots;
    assign dec_mask[e]       = g_end[e].u_resize.dec_mask;
    assign dec_par[e]        = g_end[e].u_resize.dec_par;
  end

  // Responder records, read inside the far end
  logic [1:0]            far_open;
  logic [1:0]            far_switch_known;
  logic [1:0][SEQ_W-1:0] far_switch_seq;
  logic [1:0][      3:0] far_txn;
  logic [1:0][     15:0] far_arg;
  logic [1:0]            far_preq;

  assign far_open[0]         = g_end[0].u_resize.u_rsp.o_open;
  assign far_open[1]         = g_end[1].u_resize.u_rsp.o_open;
  assign far_switch_known[0] = g_end[0].u_resize.u_rsp.o_switch_known;
  assign far_switch_known[1] = g_end[1].u_resize.u_rsp.o_switch_known;
  assign far_switch_seq[0]   = g_end[0].u_resize.u_rsp.o_switch_seq;
  assign far_switch_seq[1]   = g_end[1].u_resize.u_rsp.o_switch_seq;
  assign far_txn[0]          = g_end[0].u_resize.u_rsp.txn_r;
  assign far_txn[1]          = g_end[1].u_resize.u_rsp.txn_r;
  assign far_arg[0]          = g_end[0].u_resize.u_rsp.arg_r;
  assign far_arg[1]          = g_end[1].u_resize.u_rsp.arg_r;
  assign far_preq[0]         = g_end[0].u_resize.u_rsp.preq_r;
  assign far_preq[1]         = g_end[1].u_resize.u_rsp.preq_r;

  // Reference of each direction. A transaction is one reconfiguration of
  // the requester, from a commit or from the automatic shrink, and every REQ
  // or PREQ opens a new epoch, as does a request that takes over the number
  // of a preempted one with another type or argument. Messages in the
  // channel and the far end's record carry the epoch they belong to, so
  // that a message of an older request can be told from one of the open
  // request even when the transaction numbers have wrapped.
  logic [1:0]                busy;
  logic [1:0]                open;
  logic [1:0]                open_r;
  logic [1:0]                opened;
  logic [1:0]                is_auto;
  logic [1:0]                preempting;
  logic [1:0]                preempted_r;
  logic [1:0][  COUNT_W-1:0] preempt_frames_r;
  logic [1:0]                asked;
  logic [1:0]                asked_r;
  msg_t [1:0]                req_msg_r;
  logic [1:0]                unit_req_r;
  logic [1:0]                entered_req;
  logic [1:0]                new_request;
  logic [1:0][          3:0] txn_r;
  logic [1:0][  SLOTS_W-1:0] commit_slots_r;
  logic [1:0][NUM_PATHS-1:0] commit_members_r;
  par_t [1:0]                commit_par_r;
  par_t [1:0]                old_par_r;
  par_t [1:0]                tgt_par_r;
  logic [1:0]                parity_req_r;
  msg_t [1:0]                req_expected;
  logic [1:0][          1:0] commit_shift_r;
  logic [1:0][  SLOTS_W-1:0] auto_slots_r;
  logic [1:0][MAX_PATHS-1:0] auto_mask_r;
  par_t [1:0]                auto_par_r;
  logic [1:0][          1:0] auto_shift_r;
  logic [1:0][          1:0] tgt_shift_r;
  logic [1:0][SLOTS_Q_W-1:0] old_q_r;
  logic [1:0][  COUNT_W-1:0] arm_frames_r;
  logic [1:0][MAX_PATHS-1:0] old_mask_r;
  logic [1:0][  SLOTS_W-1:0] tgt_slots_r;
  logic [1:0][MAX_PATHS-1:0] tgt_mask_r;
  logic [1:0][  COUNT_W-1:0] bound_r;
  logic [1:0][  COUNT_W-1:0] frames_open_r;
  logic [1:0]                handshake_r;
  logic [1:0]                named_r;
  logic [1:0]                s_passed_r;
  logic [1:0][    SEQ_W-1:0] named_seq_r;
  logic [1:0][  EPOCH_W-1:0] epoch_r;
  logic [1:0][  EPOCH_W-1:0] epoch_now;
  logic [1:0][  EPOCH_W-1:0] flight_req_epoch_r;
  logic [1:0][  EPOCH_W-1:0] flight_rsp_epoch_r;
  logic [1:0][  EPOCH_W-1:0] record_epoch_r;
  logic [1:0]                flight_at_s_r;
  logic [1:0]                s_arrived_r;
  logic [1:0][          1:0] req_lost_run_r;
  logic [1:0]                ended;
  logic [1:0]                aborted;
  logic [1:0]                switched;
  logic [1:0]                take_answer;
  logic [1:0]                far_takes_req;
  logic [1:0]                far_takes_switch;

  function automatic logic [SLOTS_W-1:0] slots_of(input logic [SLOTS_Q_W-1:0] slots);
    return slots[SLOTS_Q_W-1:SLOT_FRAC_W];
  endfunction

  // The parity field as the unit takes it: all zero without PV
  function automatic par_t par_norm(input par_t par);
    par_t result;
    result = '0;
    if (par.valid) begin
      result.valid = 1'b1;
      result.idx   = par.idx;
    end
    return result;
  endfunction

  // Ramp length in frames, ceil(256 x D / slope), with slope = 256 >> shift.
  // A stopped ramp can leave a fraction of a slot in force, so D is taken
  // in the unit's fixed point.
  function automatic logic [COUNT_W-1:0] ramp_frames(
      input logic [SLOTS_Q_W-1:0] from, input logic [SLOTS_W-1:0] to, input logic [1:0] shift);
    logic [SLOTS_Q_W-1:0] to_q;
    logic [SLOTS_Q_W-1:0] step;
    to_q = {to, SLOT_FRAC_W'(0)};
    step = (to_q > from) ? to_q - from : from - to_q;
    return COUNT_W'((32'(step) + (32'd255 >> shift)) >> (4'd8 - 4'(shift)));
  endfunction

  // A change of the slots ramps, and so does any change but one of the
  // parity alone while a fraction is in force
  function automatic logic needs_ramp(input logic [SLOTS_Q_W-1:0] from,
                                      input logic [SLOTS_W-1:0] to, input logic parity);
    return slots_of(from) != to || (!parity && from[SLOT_FRAC_W-1:0] != '0);
  endfunction

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      busy[d] = status[d].busy;
      open[d] = unit_open[d];
      opened[d] = open[d] && !open_r[d];
      is_auto[d] = unit_auto[d];
      preempting[d] = unit_preempt[d];
      asked[d] = req_msg[d].mtype inside {MSG_REQ, MSG_PREQ};
      new_request[d] = asked[d] && (!asked_r[d] || req_msg[d] != req_msg_r[d]);
      entered_req[d] = unit_req[d] && !unit_req_r[d];
      epoch_now[d] = epoch_r[d] + EPOCH_W'(new_request[d]);
      ended[d] = status[d].result_pulse && open_r[d] && !open[d];
      aborted[d] = ended[d] && (status[d].result inside {RSZ_NACKED, RSZ_TIMEOUT} ||
          (status[d].result == RSZ_PREEMPTED &&
           unit_pend_kind[d] == PREEMPT_ABORTED));
      switched[d] = frame_start[d] && switch_armed[d] && seq_ge(frame_seq[d], switch_seq[d]) &&
          !s_passed_r[d];

      // An answer, ACK or NACK, with the type bit, number and argument of the
      // request on end d's channel, as end d takes it from end 1 - d
      take_answer[d] = rx_frame[d] && rx_rsp_ok[d] && asked[d] &&
          rx_rsp_msg[d].mtype[MSG_ANSWER_BIT] &&
          rx_rsp_msg[d].mtype[MSG_PREQ_BIT] == (req_msg[d].mtype == MSG_PREQ) &&
          rx_rsp_msg[d].txn == req_msg[d].txn && rx_rsp_msg[d].arg == req_msg[d].arg;

      // Requests of end d that the responder of end 1 - d takes
      far_takes_req[d] = rx_frame[1-d] && rx_req_ok[1-d] &&
          rx_req_msg[1-d].mtype inside {MSG_REQ, MSG_PREQ} &&
          !(far_open[1-d] && far_txn[1-d] == rx_req_msg[1-d].txn &&
            far_arg[1-d] == rx_req_msg[1-d].arg &&
            far_preq[1-d] == (rx_req_msg[1-d].mtype == MSG_PREQ));
      far_takes_switch[d] = rx_frame[1-d] && rx_req_ok[1-d] &&
          rx_req_msg[1-d].mtype == MSG_SWITCH && far_open[1-d] &&
          far_txn[1-d] == rx_req_msg[1-d].txn;

      // The request of the open transaction: PREQ for a change of the
      // parity alone, with the members in force
      req_expected[d] = '0;
      req_expected[d].txn = txn_r[d];
      if (tgt_par_r[d] != old_par_r[d]) begin
        req_expected[d].mtype = MSG_PREQ;
        req_expected[d].arg   = {tgt_par_r[d], old_mask_r[d]};
      end else begin
        req_expected[d].mtype = MSG_REQ;
        req_expected[d].arg   = {1'b0, tgt_slots_r[d], tgt_mask_r[d]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < 2; d++) begin
      commit_slots_r[d]   <= i_slots[d];
      commit_members_r[d] <= i_members[d];
      commit_par_r[d]     <= par_norm(i_parity[d]);
      commit_shift_r[d]   <= i_slope_shift[d];
      auto_slots_r[d]     <= dec_slots[d];
      auto_mask_r[d]      <= dec_mask[d];
      auto_par_r[d]       <= dec_par[d];
      auto_shift_r[d]     <= i_auto_shift[d];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < 2; d++) begin
      if (!i_rst_n) begin
        open_r[d]             <= 1'b0;
        preempted_r[d]        <= 1'b0;
        preempt_frames_r[d]   <= '0;
        asked_r[d]            <= 1'b0;
        req_msg_r[d]          <= '0;
        unit_req_r[d]         <= 1'b0;
        frames_open_r[d]      <= '0;
        bound_r[d]            <= '0;
        named_r[d]            <= 1'b0;
        s_passed_r[d]         <= 1'b0;
        handshake_r[d]        <= 1'b0;
        epoch_r[d]            <= '0;
        flight_req_epoch_r[d] <= '0;
        flight_rsp_epoch_r[d] <= '0;
        record_epoch_r[d]     <= '0;
        flight_at_s_r[d]      <= 1'b0;
        s_arrived_r[d]        <= 1'b0;
        req_lost_run_r[d]     <= '0;
        parity_req_r[d]       <= 1'b0;
      end else begin
        open_r[d]  <= open[d];
        asked_r[d] <= asked[d];
        req_msg_r[d] <= req_msg[d];
        unit_req_r[d] <= unit_req[d];
        epoch_r[d] <= epoch_now[d];

        // Target taken, from the commit or from the decision: old and new
        // configuration, and the bound in frames
        if (opened[d]) begin
          old_q_r[d] <= slots_q[d];
          old_mask_r[d] <= mask_old[d];
          old_par_r[d] <= par_old[d];
          if (is_auto[d]) begin
            tgt_slots_r[d] <= auto_slots_r[d];
            tgt_mask_r[d] <= auto_mask_r[d];
            tgt_par_r[d] <= auto_par_r[d];
            tgt_shift_r[d] <= auto_shift_r[d];
            arm_frames_r[d] <= COUNT_W'(CHECK_FRAMES_AUTO + TIMEOUT);
            bound_r[d] <= COUNT_W'(TIMEOUT + 2 * LEAD + CHECK_FRAMES_AUTO + 1) +
                (needs_ramp(slots_q[d], auto_slots_r[d], auto_par_r[d] != par_old[d]) ?
                 ramp_frames(slots_q[d], auto_slots_r[d], auto_shift_r[d]) : '0);
          end else begin
            tgt_slots_r[d] <= commit_slots_r[d];
            tgt_mask_r[d] <= MAX_PATHS'(commit_members_r[d]);
            tgt_par_r[d] <= commit_par_r[d];
            tgt_shift_r[d] <= commit_shift_r[d];
            arm_frames_r[d] <= COUNT_W'(CHECK_FRAMES + TIMEOUT);
            bound_r[d] <= COUNT_W'(TIMEOUT + 2 * LEAD + CHECK_FRAMES + 1) +
                (needs_ramp(slots_q[d], commit_slots_r[d], commit_par_r[d] != par_old[d]) ?
                 ramp_frames(slots_q[d], commit_slots_r[d], commit_shift_r[d]) : '0);
          end
          named_r[d] <= 1'b0;
          s_passed_r[d] <= 1'b0;
          handshake_r[d] <= 1'b0;
        end

        // Frame starts from the cycle after the commit on, the one that
        // ends the request included. The count is cleared while idle, so
        // that a new request never sees the count of the one before.
        if (!open[d]) frames_open_r[d] <= '0;
        else if (frame_start[d]) frames_open_r[d] <= frames_open_r[d] + 1'b1;

        // Frame starts from the cycle after a preemption on
        if (!open[d]) begin
          preempted_r[d]      <= 1'b0;
          preempt_frames_r[d] <= '0;
        end else begin
          if (preempting[d]) preempted_r[d] <= 1'b1;
          if (preempted_r[d] && frame_start[d]) preempt_frames_r[d] <= preempt_frames_r[d] + 1'b1;
        end

        // A request that takes over a number with the same type and
        // argument is sent from the cycle it enters REQ
        if (new_request[d] || entered_req[d]) begin
          handshake_r[d]  <= 1'b1;
          txn_r[d]        <= req_msg[d].txn;
          parity_req_r[d] <= req_msg[d].mtype == MSG_PREQ;
        end

        // Switch frame named by this end
        if (!opened[d] && req_msg[d].mtype == MSG_SWITCH && handshake_r[d] && busy[d] &&
            !named_r[d]) begin
          named_r[d]     <= 1'b1;
          named_seq_r[d] <= req_msg[d].arg;
        end

        if (switched[d]) s_passed_r[d] <= 1'b1;

        // Epochs of the messages in flight and of the far record
        if (start_d_r[d]) begin
          flight_req_epoch_r[d] <= epoch_now[d];
          flight_at_s_r[d]      <= named_r[d] && (frame_seq[d] - 1'b1 == named_seq_r[d]);
        end
        if (start_d_r[1-d]) flight_rsp_epoch_r[d] <= record_epoch_r[d];
        if (far_takes_req[d]) record_epoch_r[d] <= flight_req_epoch_r[d];

        // Frame S has reached the far end
        s_arrived_r[d] <= deliver[d] && flight_at_s_r[d] && handshake_r[d];

        // Requests lost in a row
        if (deliver[d]) req_lost_run_r[d] <= i_req_lost[d] ? req_lost_run_r[d] + 1'b1 : '0;
      end
    end
  end

  // Invariants of the bound: the state of each requester, read inside the
  // unit, against the frames its request has had so far. The proof of the
  // bound is inductive with them, and simulation checks them on both ends.

  logic [1:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) live_r <= '0;
    else if (live_r != '1) live_r <= live_r + 1'b1;
  end

  logic [1:0] inv_frame;
  logic [1:0] inv_phase;
  logic [1:0] inv_check;
  logic [1:0] inv_record;
  logic [1:0] inv_budget;
  logic [1:0] inv_preempt;
  logic [1:0] inv_held;
  logic [1:0] is_handshake;

  for (genvar d = 0; d < 2; d++) begin : g_inv
    // Registers of the unit
    logic [          2:0] state;
    logic                 started;
    logic                 armed;
    logic                 arm_pend;
    logic                 ramp_on;
    logic                 up;
    logic [         15:0] timer;
    logic [  SLOPE_W-1:0] slope;
    logic [  SLOPE_W-1:0] step;
    logic [  SLOTS_W-1:0] cur_slots;
    logic [SLOT_FRAC_W-1:0] cur_frac;
    logic [  SLOTS_W-1:0] unit_tgt_slots;
    logic [MAX_PATHS-1:0] cur_mask;
    logic [MAX_PATHS-1:0] unit_tgt_mask;
    logic [SLOTS_Q_W-1:0] slots_now;
    logic [    SEQ_W-1:0] last_seq;
    logic [          1:0] tf_seen;
    logic [          2:0] check_state;
    logic                 check_done;
    logic                 auto;
    logic                 kick;
    logic                 preempt;
    logic                 stop;
    logic                 parity;

    // Derived
    logic [          4:0] elapsed;
    logic [    SEQ_W-1:0] ahead;
    logic                 ahead_ok;
    logic [SLOTS_Q_W-1:0] current_q;
    logic [SLOTS_Q_W-1:0] target_q;
    logic [SLOTS_Q_W-1:0] distance;
    logic [SLOTS_Q_W-1:0] step_full;
    logic [  COUNT_W-1:0] steps_left;
    logic [  COUNT_W-1:0] ramp;
    logic [MAX_PATHS-1:0] switch_mask;
    logic                 idle_slots;
    logic                 check_idle;
    logic                 slope_ok;
    logic                 request;
    logic                 preempted;
    int                   frames;
    int                   arm_frames;
    int                   pframes;

    assign state = g_end[d].u_resize.u_req.state_r;
    assign started = g_end[d].u_resize.u_req.started_r;
    assign armed = g_end[d].u_resize.u_req.armed_r;
    assign arm_pend = g_end[d].u_resize.u_req.arm_pend_r;
    assign ramp_on = g_end[d].u_resize.u_req.ramp_r;
    assign up = g_end[d].u_resize.u_req.up_r;
    assign timer = g_end[d].u_resize.u_req.timer_r;
    assign slope = g_end[d].u_resize.u_req.slope_r;
    assign step = g_end[d].u_resize.u_req.u_ramp.step_r;
    assign cur_slots = g_end[d].u_resize.u_req.cur_slots_r;
    assign cur_frac = g_end[d].u_resize.u_req.cur_frac_r;
    assign unit_tgt_slots = g_end[d].u_resize.u_req.tgt_slots_r;
    assign cur_mask = g_end[d].u_resize.u_req.cur_mask_r;
    assign unit_tgt_mask = g_end[d].u_resize.u_req.tgt_mask_r;
    assign slots_now = g_end[d].u_resize.u_req.u_ramp.slots_q_r;
    assign last_seq = g_end[d].u_resize.u_frame.last_seq_r;
    assign tf_seen = g_end[d].u_resize.u_frame.tf_seen_r;
    assign check_state = g_end[d].u_resize.u_req.u_check.state_r;
    assign check_done = g_end[d].u_resize.u_req.u_check.done_r;
    assign is_handshake[d] = g_end[d].u_resize.u_req.handshake_r;
    assign auto = g_end[d].u_resize.u_req.auto_r;
    assign kick = g_end[d].u_resize.u_req.kick_r;
    assign preempt = g_end[d].u_resize.u_req.preempt_r;
    assign stop = g_end[d].u_resize.u_req.u_ramp.stop_r;
    assign parity = g_end[d].u_resize.u_req.parity_r;

    assign current_q = {cur_slots, cur_frac};
    assign target_q = {unit_tgt_slots, SLOT_FRAC_W'(0)};
    assign distance = (target_q > slots_now) ? target_q - slots_now : slots_now - target_q;
    assign step_full = (distance < SLOTS_Q_W'(slope)) ? distance : SLOTS_Q_W'(slope);
    assign steps_left = COUNT_W'((32'(distance) + (32'd255 >> tgt_shift_r[d])) >>
                                 (4'd8 - 4'(tgt_shift_r[d])));
    assign ramp = needs_ramp(old_q_r[d], tgt_slots_r[d], tgt_par_r[d] != old_par_r[d]) ?
        ramp_frames(old_q_r[d], tgt_slots_r[d], tgt_shift_r[d]) : '0;
    assign switch_mask = ramp_on ? cur_mask | unit_tgt_mask : unit_tgt_mask;
    assign idle_slots = slots_now == current_q;
    assign check_idle = check_state == CK_IDLE && !check_done;
    assign slope_ok = slope inside {SLOPE_W'(64), SLOPE_W'(128), SLOPE_W'(256)};
    assign ahead = g_end[d].u_resize.u_req.switch_seq_r - last_seq;
    assign ahead_ok = ahead >= SEQ_W'(1) && ahead <= SEQ_W'(LEAD + 1);
    assign request = is_handshake[d] && open[d] && open_r[d];
    assign preempted = request && preempted_r[d];
    assign frames = int'(frames_open_r[d]);
    assign arm_frames = int'(arm_frames_r[d]);
    assign pframes = int'(preempt_frames_r[d]);

    // Cycles since the commit, from the progress of the check. The check of
    // an automatic request starts a cycle after the target is taken.
    always_comb begin
      case (check_state)
        CK_SETTLE: elapsed = 5'(g_end[d].u_resize.u_req.u_check.settle_r) + 5'd1;
        CK_WAIT:   elapsed = 5'd4;
        CK_MUL:    elapsed = 5'(g_end[d].u_resize.u_req.u_check.iter_r) + 5'd5;
        CK_DECIDE: elapsed = 5'd21;
        default:   elapsed = kick ? 5'd0 : 5'd22;
      endcase
      if (auto) elapsed = elapsed + 5'd1;
    end

    // Frame ticker, arming and bring-up
    always_comb begin
      inv_frame[d] = g_end[d].u_resize.u_frame.start_d_r == start_d_r[d] &&
          g_end[d].u_resize.u_frame.lead_r == 4'(LEAD) && g_end[d].u_resize.u_frame.lead_next_r == 5'(LEAD + 1) &&
          tf_seen != 2'd3 && 32'(cur_slots) <= SLOTS_LIMIT && 32'(unit_tgt_slots) <= SLOTS_LIMIT;
      if (tf_seen != '0 && last_seq != frame_seq[d] - 1'b1) inv_frame[d] = 1'b0;
      if (live_r == '1 && !start_d_r[d] &&
          g_end[d].u_resize.u_frame.s_ahead_r != last_seq + SEQ_W'(LEAD + 1)) begin
        inv_frame[d] = 1'b0;
      end
      if (started && tf_seen != 2'd2) inv_frame[d] = 1'b0;
      if (32'(g_end[d].u_resize.u_auto.slots_r) > SLOTS_LIMIT ||
          32'(g_end[d].u_resize.u_auto.tgt_slots_r) > SLOTS_LIMIT) begin
        inv_frame[d] = 1'b0;
      end
      if (!started && (is_handshake[d] || cur_slots != '0 || cur_mask != '0)) inv_frame[d] = 1'b0;
    end

    // Phase of the requester and of its check
    always_comb begin
      inv_phase[d] = slope_ok || state == ST_IDLE;

      // Automatic requests, preemption and stopped ramps: the check of an
      // automatic request is started in its first cycle, a preemption waits
      // for the end of the check or leaves the ACK taken, and a ramp stops
      // only when preempted
      if (auto && state != ST_IDLE && !is_handshake[d]) inv_phase[d] = 1'b0;
      if (kick && !(auto && state == ST_CHECK && check_idle)) inv_phase[d] = 1'b0;
      if (preempt && !(state inside {ST_SWITCH, ST_RAMP, ST_REMOVE} ||
                       (state == ST_REQ && arm_pend) ||
                       (state == ST_CHECK && is_handshake[d] && !kick && !check_idle))) begin
        inv_phase[d] = 1'b0;
      end
      if (stop && !(state == ST_IDLE || (preempt && ramp_on && state inside {ST_SWITCH, ST_RAMP}))) begin
        inv_phase[d] = 1'b0;
      end
      if (cur_frac != '0 && !started) inv_phase[d] = 1'b0;

      // Nothing is in force before the bring-up reaches S
      if ((!started || (state == ST_CHECK && !is_handshake[d])) &&
          (g_end[d].u_resize.u_req.mask_old_r != '0 || g_end[d].u_resize.u_req.par_old_r != '0)) begin
        inv_phase[d] = 1'b0;
      end
      case (state)
        ST_IDLE: begin
          if (armed || arm_pend || !idle_slots || !check_idle) inv_phase[d] = 1'b0;
        end
        ST_CHECK: begin
          if (armed || !idle_slots) inv_phase[d] = 1'b0;
          if (is_handshake[d] ? arm_pend || (check_idle && !kick) : !ramp_on) inv_phase[d] = 1'b0;
        end
        ST_REQ: begin
          if (!is_handshake[d] || armed || !idle_slots || !check_idle) inv_phase[d] = 1'b0;
          if (timer > 16'(TIMEOUT)) inv_phase[d] = 1'b0;
          if (timer == '0 && !(arm_pend && gap_r[d] <= GAP_W'(2))) inv_phase[d] = 1'b0;
        end
        ST_SWITCH: begin
          if (!armed || arm_pend || !ahead_ok || !idle_slots || !check_idle) inv_phase[d] = 1'b0;
        end
        ST_RAMP: begin
          if (armed || arm_pend || !ramp_on || !check_idle) inv_phase[d] = 1'b0;
          if (up ? slots_now <= current_q || slots_now >= target_q :
                   slots_now >= current_q || slots_now <= target_q) begin
            inv_phase[d] = 1'b0;
          end
          if (SLOTS_Q_W'(step) != step_full) inv_phase[d] = 1'b0;
        end
        ST_REMOVE: begin
          if (!is_handshake[d] || !ramp_on || slots_now != target_q || !check_idle) begin
            inv_phase[d] = 1'b0;
          end
          if (armed ? arm_pend || !ahead_ok : !arm_pend || gap_r[d] > GAP_W'(2)) begin
            inv_phase[d] = 1'b0;
          end
        end
        default: inv_phase[d] = 1'b0;
      endcase

      if (state != ST_IDLE) begin
        if (ramp_on != (unit_tgt_slots != cur_slots || (!parity && cur_frac != '0))) begin
          inv_phase[d] = 1'b0;
        end
        if (up != (target_q > current_q)) inv_phase[d] = 1'b0;
        if (!(state inside {ST_CHECK, ST_REQ}) && !started) inv_phase[d] = 1'b0;
        if (!is_handshake[d] && (cur_slots != '0 || cur_frac != '0 || cur_mask != '0)) begin
          inv_phase[d] = 1'b0;
        end
      end

      // The request on the channel: in REQ the target's own, and while the
      // number of a request preempted in REQ is held, that request unchanged
      if (state == ST_REQ &&
          (g_end[d].u_resize.u_req.req_preq_r != parity ||
           g_end[d].u_resize.u_req.req_arg_r != (parity ?
               {g_end[d].u_resize.u_req.tgt_par_r, g_end[d].u_resize.u_req.mask_old_r} :
               {1'b0, unit_tgt_slots, unit_tgt_mask}))) begin
        inv_phase[d] = 1'b0;
      end
      if (unit_takeover[d] && !(state inside {ST_IDLE, ST_CHECK} && is_handshake[d] && !arm_pend &&
                                asked_r[d] && req_msg_r[d] == req_msg[d])) begin
        inv_phase[d] = 1'b0;
      end
      // A held number keeps its REQ timeout, never above the setting
      if (unit_takeover[d] && timer > 16'(TIMEOUT)) inv_phase[d] = 1'b0;

      // Members at S: the union of old and new while a ramp runs
      if (state inside {ST_CHECK, ST_REQ} && arm_pend &&
          g_end[d].u_resize.u_req.arm_mask_r != switch_mask) begin
        inv_phase[d] = 1'b0;
      end
      if (state == ST_SWITCH && g_end[d].u_resize.u_req.mask_new_r != switch_mask) inv_phase[d] = 1'b0;
      if (state == ST_RAMP && g_end[d].u_resize.u_req.mask_old_r != switch_mask) inv_phase[d] = 1'b0;

      // The check itself
      case (check_state)
        CK_SETTLE: begin
          if (g_end[d].u_resize.u_req.u_check.settle_r == 2'd3) inv_phase[d] = 1'b0;
        end
        CK_WAIT: begin
          if (g_end[d].u_resize.u_req.u_check.iter_r != '0) inv_phase[d] = 1'b0;
        end
        CK_MUL: begin
          if (32'(g_end[d].u_resize.u_req.u_check.iter_r) > 15) inv_phase[d] = 1'b0;
        end
        CK_IDLE, CK_DECIDE: ;
        default: inv_phase[d] = 1'b0;
      endcase
      if (check_done && check_state != CK_IDLE) inv_phase[d] = 1'b0;
      if ((check_state inside {CK_MUL, CK_DECIDE} || check_done) && ramp_on && tf_seen != 2'd2) begin
        inv_phase[d] = 1'b0;
      end
    end

    // The check of a handshake spans at most CHECK_FRAMES frame starts
    always_comb begin
      inv_check[d] = 1'b1;
      if (is_handshake[d] && state == ST_CHECK && frames != 0) begin
        inv_check[d] = frames <= (auto ? CHECK_FRAMES_AUTO : CHECK_FRAMES) &&
            int'(gap_r[d]) + 1 + (frames - 1) * FRAME_MIN <= int'(elapsed);
      end
    end

    // The record of the harness is the request that the unit works on
    always_comb begin
      inv_record[d] = 1'b1;
      if (request) begin
        inv_record[d] = arm_frames == (auto ? CHECK_FRAMES_AUTO : CHECK_FRAMES) + TIMEOUT &&
            bound_r[d] == COUNT_W'(arm_frames + 2 * LEAD + 1) + ramp &&
            unit_tgt_slots == tgt_slots_r[d] && current_q == old_q_r[d] &&
            g_end[d].u_resize.u_req.tgt_par_r == tgt_par_r[d] &&
            parity == (tgt_par_r[d] != old_par_r[d]) &&
            slope == SLOPE_W'(256 >> tgt_shift_r[d]);
      end
    end

    // Before S the members and parity in force are those of the start, no
    // switch frame is named, and the request shows its own number
    always_comb begin
      inv_held[d] = 1'b1;
      if (request) begin
        if (g_end[d].u_resize.u_req.tgt_mask_r != tgt_mask_r[d]) inv_held[d] = 1'b0;
        if (state inside {ST_CHECK, ST_REQ}) begin
          if (g_end[d].u_resize.u_req.mask_old_r != old_mask_r[d] ||
              g_end[d].u_resize.u_req.par_old_r != old_par_r[d] || named_r[d]) begin
            inv_held[d] = 1'b0;
          end
        end
        if (state == ST_CHECK && handshake_r[d]) inv_held[d] = 1'b0;
        if (state == ST_REQ && asked_r[d] && !entered_req[d] &&
            !(handshake_r[d] && g_end[d].u_resize.u_req.txn_r == txn_r[d])) begin
          inv_held[d] = 1'b0;
        end
      end
    end

    // Frames spent plus the most that the phase can still take
    always_comb begin
      inv_budget[d] = 1'b1;
      if (request) begin
        case (state)
          ST_REQ: begin
            inv_budget[d] = frames + int'(timer) <= arm_frames;
          end
          ST_SWITCH: begin
            inv_budget[d] = frames + int'(ahead) <= arm_frames + LEAD + 1;
          end
          ST_RAMP: begin
            inv_budget[d] = frames + int'(steps_left) <= arm_frames + LEAD + int'(ramp);
          end
          ST_REMOVE: begin
            if (armed) inv_budget[d] = frames + int'(ahead) <= int'(bound_r[d]);
            else inv_budget[d] = frames <= arm_frames + LEAD + int'(ramp);
          end
          default: ;
        endcase
      end
    end

    // After a preemption: the frame starts since it plus the most that the
    // phase can still take. A step shown before the stop is still taken.
    always_comb begin
      inv_preempt[d] = 1'b1;
      if (preempt && request && !preempted) inv_preempt[d] = 1'b0;
      if (!preempted_r[d] && pframes != 0) inv_preempt[d] = 1'b0;
      if (request && pframes > frames) inv_preempt[d] = 1'b0;
      if (preempted) begin
        if (!preempt) inv_preempt[d] = 1'b0;
        case (state)
          // The check spans at most C frame starts, and C <= L + 1
          ST_CHECK: ;
          ST_REQ: begin
            if (pframes > 1 || (pframes == 1 && gap_r[d] > GAP_W'(2))) inv_preempt[d] = 1'b0;
          end
          // The first frame start in SWITCH sets the stop, and a stop that
          // comes only with S leaves one more step
          ST_SWITCH: begin
            if (ramp_on && !stop && pframes > 1) inv_preempt[d] = 1'b0;
            if (pframes + int'(ahead) + ((ramp_on && !stop && ahead == SEQ_W'(1)) ? 1 : 0) >
                LEAD + 2) begin
              inv_preempt[d] = 1'b0;
            end
          end
          ST_RAMP: begin
            if (stop ? pframes > LEAD + 1 : pframes != 0) inv_preempt[d] = 1'b0;
          end
          ST_REMOVE: begin
            if (armed ? pframes + int'(ahead) > LEAD + 2 :
                        pframes > 1 || (pframes == 1 && gap_r[d] > GAP_W'(2))) begin
              inv_preempt[d] = 1'b0;
            end
          end
          default: inv_preempt[d] = 1'b0;
        endcase
      end
    end
  end

  // Takeover of a held number. After a preemption in REQ with no answer
  // taken, the channel may send ABORT of that number only once it has been
  // given up: the decision cleared, the automatic target not sent, the
  // automatic check refused, or the kept timeout run out in the check. The
  // watch ends with the REQ or PREQ that takes the number over.
  logic [1:0] take_watch_r;
  logic [1:0] req_preempt_r;
  logic [1:0] take_watch;
  logic [1:0] give_up_cond;
  logic [1:0] given_up_r;
  logic [1:0] take_abort;

  for (genvar d = 0; d < 2; d++) begin : g_take
    logic [         2:0] state;
    logic                check_done;
    logic                check_pass;
    logic                slope_ok;
    logic [ SLOPE_W-1:0] slope;
    logic [        15:0] timer;
    logic                kick;
    logic                preempt;

    assign state      = g_end[d].u_resize.u_req.state_r;
    assign check_done = g_end[d].u_resize.u_req.u_check.done_r;
    assign check_pass = g_end[d].u_resize.u_req.u_check.pass_r;
    assign slope_ok   = g_end[d].u_resize.u_req.u_check.slope_ok_r;
    assign slope      = g_end[d].u_resize.u_req.slope_r;
    assign timer      = g_end[d].u_resize.u_req.timer_r;
    assign kick       = g_end[d].u_resize.u_req.kick_r;
    assign preempt    = g_end[d].u_resize.u_req.preempt_r;

    always_comb begin
      take_watch[d] = take_watch_r[d] || (req_preempt_r[d] && state == ST_IDLE);
      give_up_cond[d] = 1'b0;
      if (state == ST_IDLE) begin
        give_up_cond[d] = !g_end[d].u_resize.dec_due ||
            (g_end[d].u_resize.u_req.auto_go && g_end[d].u_resize.dec_impossible);
      end else if (state == ST_CHECK && !kick) begin
        give_up_cond[d] = timer == '0 || (frame_start[d] && timer <= 16'd1) ||
            (check_done && !(check_pass && slope_ok) && !(check_pass && slope > SLOPE_W'(1)) &&
             !preempt && !unit_preempt[d]);
      end
      take_abort[d] = take_watch[d] && req_msg[d].mtype == MSG_ABORT;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_preempt_r[d] <= 1'b0;
        take_watch_r[d]  <= 1'b0;
        given_up_r[d]    <= 1'b0;
      end else begin
        req_preempt_r[d] <= unit_req[d] && unit_preempt[d];
        take_watch_r[d]  <= take_watch[d] && state != ST_REQ && !take_abort[d];
        given_up_r[d]    <= take_watch[d] && state != ST_REQ && !take_abort[d] && give_up_cond[d];
      end
    end
  end

  // Environment and checks
`ifdef FORMAL
  logic fv_init_r = 1'b1;

  always_ff @(posedge i_clk) fv_init_r <= 1'b0;

  always_comb begin
    if (fv_init_r)
      assume (!i_rst_n);
      else assume (i_rst_n);

    // The next number is free. With a timeout of 4 a hold lasts 24 frames,
    // and 15 requests do not fit in that, since each takes a commit check
    // and an answer, a preemption and a second check, or a timeout. Without
    // this the induction starts in an automatic check that waits out a
    // hold. The hold has its own assertions and unit tests.
    assume (!g_end[0].u_resize.u_req.next_held);
    assume (!g_end[1].u_resize.u_req.next_held);

    // Every unit compares sequence numbers modulo 2^16, so one start, close
    // to the wrap, stands for all
    if (!i_rst_n) begin
      assume (i_seq_start[0] == 16'hfff8);
      assume (i_seq_start[1] == 16'h7ff0);
    end

    for (int e = 0; e < 2; e++) begin
      // Frames of FRAME_MIN to FRAME_MAX cycles
      if (gap_r[e] < GAP_W'(FRAME_MIN)) assume (!frame_start[e]);
      if (gap_r[e] >= GAP_W'(FRAME_MAX)) assume (frame_start[e]);

      // Small targets, so that the ramps stay short, and parity fields of
      // the form the registers give, on a built path
      assume (32'(i_slots[e]) <= SLOTS_LIMIT);
      assume (i_parity[e].rsv == '0 && 32'(i_parity[e].idx) < NUM_PATHS);
      assume (i_slope_shift[e] != 2'd3);
      assume (i_auto_shift[e] != 2'd3);

      // Every slope above passes the slope check at frames of at most 31
      // cycles, 25 x 256 x 31 < (cm_step_max - 8) x 9 x 2^13
      assume (unit_slope_ok[e]);

`ifdef FV_COVER_AUTO
      // End 1 only answers, on a channel that loses nothing, at the frame
      // starts, with every path locked
      if (e == 1) begin
        assume (!i_commit[e]);
        assume (!i_auto_en[e]);
      end
      assume (!i_deliver[e] && !i_req_lost[e] && !i_rsp_lost[e]);
      assume (i_locked[e] == '1 && i_in_window[e] == '1);
`endif

      // At most REQ_LOSSES request copies lost in a row
      if (deliver[e] && req_lost_run_r[e] >= 2'(REQ_LOSSES)) assume (!i_req_lost[e]);
    end
  end

  // Both ends are the same unit with the same settings, so the proof checks
  // direction 0 and lets end 1 request freely
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !fv_init_r) begin
`ifdef FV_CHECK_HELD
      // One request at a time: its number and target stay put. Outside REQ
      // the channel holds the request preempted there for the automatic
      // request, which keeps its number, and a request leaves the channel
      // only for SWITCH or ABORT of its own number.
      if (asked[0]) begin
        assert (busy[0]);
        if (unit_req[0]) begin
          assert (req_msg[0].mtype == req_expected[0].mtype);
          assert (req_msg[0].arg == req_expected[0].arg);
        end else begin
          assert (asked_r[0] && req_msg[0] == req_msg_r[0]);
        end
        if (asked_r[0]) assert (req_msg[0].txn == txn_r[0]);
      end
      if (asked_r[0] && !asked[0]) begin
        assert (req_msg[0].mtype inside {MSG_SWITCH, MSG_ABORT});
        assert (req_msg[0].txn == req_msg_r[0].txn);
      end
      if (aborted[0]) assert (!named_r[0]);
      assert (inv_held[0]);
      assert (inv_frame[0]);
      assert (inv_phase[0]);
      assert (inv_check[0]);
      assert (inv_record[0]);
      assert (inv_budget[0]);
      assert (inv_preempt[0]);
`endif

`ifdef FV_CHECK_TAKEOVER
      // A held number leaves the channel for ABORT only once given up
      if (take_abort[0]) assert (given_up_r[0]);
      if (given_up_r[0]) assert (take_abort[0]);
      if (take_watch[0] && !given_up_r[0]) assert (unit_takeover[0] || unit_req[0]);
      if (unit_takeover[0]) assert (take_watch[0]);
      if (unit_takeover[0] && g_take[0].state == ST_CHECK) begin
        assert (g_end[0].u_resize.u_req.auto_r && !g_end[0].u_resize.u_req.arm_pend_r);
      end
      if (g_take[0].check_done) assert (!g_take[0].kick);
      assert (inv_held[0]);
      assert (inv_frame[0]);
      assert (inv_phase[0]);
      assert (inv_check[0]);
      assert (inv_record[0]);
      assert (inv_budget[0]);
      assert (inv_preempt[0]);
`endif

`ifdef FV_CHECK_ANSWERS
      // Answers taken and switches believed belong to the same request
      if (take_answer[0]) assert (flight_rsp_epoch_r[0] == epoch_r[0]);
      if (far_takes_switch[0]) assert (flight_req_epoch_r[0] == record_epoch_r[0]);

      // An abort leaves the old size and members
      if (aborted[0]) begin
        assert (slots_q[0] == old_q_r[0]);
        assert (mask_old[0] == old_mask_r[0]);
        assert (par_old[0] == old_par_r[0]);
        assert (!switch_armed[0]);
      end
`endif

`ifdef FV_CHECK_FRAME
      // This end switches on the frame it named, and the far end knows
      // that frame by the time it arrives
      if (switched[0] && handshake_r[0]) assert (named_r[0] && frame_seq[0] == named_seq_r[0]);
      if (s_arrived_r[0]) assert (far_switch_known[1] && far_switch_seq[1] == named_seq_r[0]);
`endif

`ifdef FV_CHECK_BOUND
      // Every request ends by the frame start of its bound
      // and a preempted one by the (L + 2)-th frame start after the preemption
      if (open[0] && open_r[0] && is_handshake[0]) assert (frames_open_r[0] < bound_r[0]);
      if (open[0] && preempted_r[0] && is_handshake[0]) assert (32'(preempt_frames_r[0]) < LEAD + 2);
      assert (inv_frame[0]);
      assert (inv_phase[0]);
      assert (inv_check[0]);
      assert (inv_record[0]);
      assert (inv_budget[0]);
      assert (inv_preempt[0]);
`endif
    end
  end

  // Reach: every end of a handshake, and the end of a PREQ. A PREQ that the
  // far end takes needs members in force first, which is beyond the depth.
  // An automatic request and a preemption that aborts.
  always_comb begin
    if (i_rst_n && !fv_init_r) begin
`ifdef FV_COVER_AUTO
      cover (opened[0] && is_auto[0]);
      cover (aborted[0] && status[0].result == RSZ_PREEMPTED);
`else
      cover (ended[0] && handshake_r[0] && status[0].result == RSZ_DONE);
      cover (ended[0] && parity_req_r[0]);
      cover (ended[0] && status[0].result == RSZ_NACKED);
      cover (ended[0] && status[0].result == RSZ_TIMEOUT);
`endif
    end
  end
`else
  int unsigned sva_errors = 0;

  for (genvar d = 0; d < 2; d++) begin : g_check
    property p_request_bounded;
      @(posedge i_clk) disable iff (!i_rst_n) open[d] && open_r[d] |-> frames_open_r[d] < bound_r[d];
    endproperty
    a_request_bounded :
    assert property (p_request_bounded)
    else begin
      sva_errors++;
      $error("request_bounded failed on end %0d", d);
    end

    property p_preempt_bounded;
      @(posedge i_clk) disable iff (!i_rst_n) open[d] && preempted_r[d] && is_handshake[d] |->
        32'(preempt_frames_r[d]) < LEAD + 2;
    endproperty
    a_preempt_bounded :
    assert property (p_preempt_bounded)
    else begin
      sva_errors++;
      $error("preempt_bounded failed on end %0d", d);
    end

    property p_bound_invariants;
      @(posedge i_clk) disable iff (!i_rst_n)
        inv_frame[d] && inv_phase[d] && inv_check[d] && inv_record[d] && inv_budget[d] &&
        inv_preempt[d] && inv_held[d];
    endproperty
    a_bound_invariants :
    assert property (p_bound_invariants)
    else begin
      sva_errors++;
      $error(
          "bound_invariants failed on end %0d: frame %0b phase %0b check %0b record %0b budget %0b preempt %0b held %0b",
          d, inv_frame[d], inv_phase[d], inv_check[d], inv_record[d], inv_budget[d], inv_preempt[d],
          inv_held[d]);
    end

    property p_request_held;
      @(posedge i_clk) disable iff (!i_rst_n) asked[d] |->
        busy[d] && (unit_req[d] ? req_msg[d].mtype == req_expected[d].mtype &&
                                  req_msg[d].arg == req_expected[d].arg :
                                  asked_r[d] && req_msg[d] == req_msg_r[d]) &&
        (!asked_r[d] || req_msg[d].txn == txn_r[d]);
    endproperty
    a_request_held :
    assert property (p_request_held)
    else begin
      sva_errors++;
      $error("request_held failed on end %0d", d);
    end

    property p_request_closed;
      @(posedge i_clk) disable iff (!i_rst_n) asked_r[d] && !asked[d] |->
        req_msg[d].mtype inside {MSG_SWITCH, MSG_ABORT} && req_msg[d].txn == req_msg_r[d].txn;
    endproperty
    a_request_closed :
    assert property (p_request_closed)
    else begin
      sva_errors++;
      $error("request_closed failed on end %0d", d);
    end

    property p_answer_current;
      @(posedge i_clk) disable iff (!i_rst_n) take_answer[d] |-> flight_rsp_epoch_r[d] == epoch_r[d];
    endproperty
    a_answer_current :
    assert property (p_answer_current)
    else begin
      sva_errors++;
      $error("answer_current failed on end %0d", d);
    end

    property p_switch_current;
      @(posedge i_clk) disable iff (!i_rst_n)
        far_takes_switch[d] |-> flight_req_epoch_r[d] == record_epoch_r[d];
    endproperty
    a_switch_current :
    assert property (p_switch_current)
    else begin
      sva_errors++;
      $error("switch_current failed on end %0d", d);
    end

    property p_switch_on_named;
      @(posedge i_clk) disable iff (!i_rst_n) (switched[d] && handshake_r[d]) |->
        named_r[d] && (frame_seq[d] == named_seq_r[d]);
    endproperty
    a_switch_on_named :
    assert property (p_switch_on_named)
    else begin
      sva_errors++;
      $error("switch_on_named failed on end %0d", d);
    end

    property p_far_knows_switch;
      @(posedge i_clk) disable iff (!i_rst_n) s_arrived_r[d] |->
        far_switch_known[1-d] && (far_switch_seq[1-d] == named_seq_r[d]);
    endproperty
    a_far_knows_switch :
    assert property (p_far_knows_switch)
    else begin
      sva_errors++;
      $error("far_knows_switch failed on end %0d", d);
    end

    property p_abort_keeps_config;
      @(posedge i_clk) disable iff (!i_rst_n) aborted[d] |->
        !named_r[d] && (slots_q[d] == old_q_r[d]) &&
        (mask_old[d] == old_mask_r[d]) && (par_old[d] == old_par_r[d]) && !switch_armed[d];
    endproperty
    a_abort_keeps_config :
    assert property (p_abort_keeps_config)
    else begin
      sva_errors++;
      $error("abort_keeps_config failed on end %0d", d);
    end

    property p_takeover_given_up;
      @(posedge i_clk) disable iff (!i_rst_n) take_abort[d] |-> given_up_r[d];
    endproperty
    a_takeover_given_up :
    assert property (p_takeover_given_up)
    else begin
      sva_errors++;
      $error("takeover_given_up failed on end %0d", d);
    end

    property p_takeover_watched;
      @(posedge i_clk) disable iff (!i_rst_n)
        take_watch[d] && !given_up_r[d] |-> unit_takeover[d] || unit_req[d];
    endproperty
    a_takeover_watched :
    assert property (p_takeover_watched)
    else begin
      sva_errors++;
      $error("takeover_watched failed on end %0d", d);
    end

    property p_takeover_started;
      @(posedge i_clk) disable iff (!i_rst_n) unit_takeover[d] |-> take_watch[d];
    endproperty
    a_takeover_started :
    assert property (p_takeover_started)
    else begin
      sva_errors++;
      $error("takeover_started failed on end %0d", d);
    end
  end
`endif

endmodule

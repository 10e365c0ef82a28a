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
    input logic [1:0][          1:0] i_slope_shift,
    input logic [1:0]                i_deliver,
    input logic [1:0]                i_req_lost,
    input logic [1:0]                i_rsp_lost,
    input logic [1:0][NUM_PATHS-1:0] i_locked,
    input logic [1:0][NUM_PATHS-1:0] i_in_window
);

  localparam int unsigned GAP_W = 5;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned EPOCH_W = 4;
  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // The commit check answers 22 cycles after the commit, so it spans two
  // frame starts when frames are shorter than that
  localparam int unsigned CHECK_CYCLES = 22;
  localparam int unsigned CHECK_FRAMES = (CHECK_CYCLES - 1) / FRAME_MIN + 1;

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
      cfg[e].slope          = SLOPE_W'(256 >> i_slope_shift[e]);
      cfg[e].tx_path_enable = BUILT;
      cfg[e].rx_path_enable = BUILT;
      cfg[e].slots_per_path = 8'd183;
      cfg[e].cm_step_max    = 12'd64;
      cfg[e].resize_timeout = 16'(TIMEOUT);
      cfg[e].switch_lead    = 4'(LEAD);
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
        .o_slots_q       (slots_q[e]),
        .o_slots_target  (),
        .o_slot_step_q   (),
        .o_mask_old      (mask_old[e]),
        .o_mask_new      (),
        .o_switch_seq    (switch_seq[e]),
        .o_switch_armed  (switch_armed[e]),
        .o_req_msg       (req_msg[e]),
        .o_rsp_msg       (rsp_msg[e]),
        .o_status        (status[e])
    );
  end

  // Responder records, read inside the far end
  logic [1:0]            far_open;
  logic [1:0]            far_switch_known;
  logic [1:0][SEQ_W-1:0] far_switch_seq;
  logic [1:0][      3:0] far_txn;
  logic [1:0][     15:0] far_arg;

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

  // Reference of each direction. A transaction is one busy period of the
  // requester, and every REQ opens a new epoch. Messages in the channel and
  // the far end's record carry the epoch they belong to, so that a message
  // of an older request can be told from one of the open request even when
  // the transaction numbers have wrapped.
  logic [1:0]                busy;
  logic [1:0]                busy_r;
  logic [1:0]                opened;
  logic [1:0]                asked;
  logic [1:0]                asked_r;
  logic [1:0]                new_request;
  logic [1:0][          3:0] txn_r;
  logic [1:0][  SLOTS_W-1:0] commit_slots_r;
  logic [1:0][NUM_PATHS-1:0] commit_members_r;
  logic [1:0][          1:0] commit_shift_r;
  logic [1:0][  SLOTS_W-1:0] old_slots_r;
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

  // Ramp length in frames, ceil(256 x D / slope), with slope = 256 >> shift
  function automatic logic [COUNT_W-1:0] ramp_frames(
      input logic [SLOTS_W-1:0] from, input logic [SLOTS_W-1:0] to, input logic [1:0] shift);
    logic [SLOTS_W-1:0] step;
    step = (to > from) ? to - from : from - to;
    return COUNT_W'(32'(step) << shift);
  endfunction

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      busy[d] = status[d].busy;
      opened[d] = busy[d] && !busy_r[d];
      asked[d] = req_msg[d].mtype == MSG_REQ;
      new_request[d] = asked[d] && !asked_r[d];
      epoch_now[d] = epoch_r[d] + EPOCH_W'(new_request[d]);
      ended[d] = status[d].result_pulse && busy_r[d] && !busy[d];
      aborted[d] = ended[d] && status[d].result inside {RSZ_NACKED, RSZ_TIMEOUT};
      switched[d] = frame_start[d] && switch_armed[d] && seq_ge(frame_seq[d], switch_seq[d]) &&
          !s_passed_r[d];

      // An answer of the open number that end d takes from end 1 - d
      take_answer[d] = rx_frame[d] && rx_rsp_ok[d] && asked[d] &&
          rx_rsp_msg[d].txn == req_msg[d].txn &&
          ((rx_rsp_msg[d].mtype == MSG_ACK && rx_rsp_msg[d].arg == req_msg[d].arg) ||
           rx_rsp_msg[d].mtype == MSG_NACK);

      // Requests of end d that the responder of end 1 - d takes
      far_takes_req[d] = rx_frame[1-d] && rx_req_ok[1-d] && rx_req_msg[1-d].mtype == MSG_REQ &&
          !(far_open[1-d] && far_txn[1-d] == rx_req_msg[1-d].txn &&
            far_arg[1-d] == rx_req_msg[1-d].arg);
      far_takes_switch[d] = rx_frame[1-d] && rx_req_ok[1-d] &&
          rx_req_msg[1-d].mtype == MSG_SWITCH && far_open[1-d] &&
          far_txn[1-d] == rx_req_msg[1-d].txn;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < 2; d++) begin
      commit_slots_r[d]   <= i_slots[d];
      commit_members_r[d] <= i_members[d];
      commit_shift_r[d]   <= i_slope_shift[d];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < 2; d++) begin
      if (!i_rst_n) begin
        busy_r[d]             <= 1'b0;
        asked_r[d]            <= 1'b0;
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
      end else begin
        busy_r[d]  <= busy[d];
        asked_r[d] <= asked[d];
        epoch_r[d] <= epoch_now[d];

        // Commit taken: old and new configuration, and the bound in frames
        if (opened[d]) begin
          old_slots_r[d] <= slots_of(slots_q[d]);
          old_mask_r[d] <= mask_old[d];
          tgt_slots_r[d] <= commit_slots_r[d];
          tgt_mask_r[d] <= MAX_PATHS'(commit_members_r[d]);
          bound_r[d] <= COUNT_W'(TIMEOUT + 2 * LEAD + CHECK_FRAMES + 1) + ramp_frames(
              slots_of(slots_q[d]), commit_slots_r[d], commit_shift_r[d]
          );
          named_r[d] <= 1'b0;
          s_passed_r[d] <= 1'b0;
          handshake_r[d] <= 1'b0;
        end

        // Frame starts from the cycle after the commit on, the one that
        // ends the request included. The count is cleared while idle, so
        // that a new request never sees the count of the one before.
        if (!busy[d]) frames_open_r[d] <= '0;
        else if (frame_start[d]) frames_open_r[d] <= frames_open_r[d] + 1'b1;

        if (new_request[d]) begin
          handshake_r[d] <= 1'b1;
          txn_r[d]       <= req_msg[d].txn;
        end

        // Switch frame named by this end
        if (req_msg[d].mtype == MSG_SWITCH && handshake_r[d] && busy[d] && !named_r[d]) begin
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

  // Environment and checks
`ifdef FORMAL
  logic fv_init_r = 1'b1;

  always_ff @(posedge i_clk) fv_init_r <= 1'b0;

  always_comb begin
    if (fv_init_r)
      assume (!i_rst_n);
      else assume (i_rst_n);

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

      // Small targets, so that the ramps stay short
      assume (32'(i_slots[e]) <= SLOTS_LIMIT);
      assume (i_slope_shift[e] != 2'd3);

      // At most REQ_LOSSES request copies lost in a row
      if (deliver[e] && req_lost_run_r[e] >= 2'(REQ_LOSSES)) assume (!i_req_lost[e]);
    end
  end

  // Both ends are the same unit with the same settings, so the proof checks
  // direction 0 and lets end 1 request freely
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !fv_init_r) begin
`ifdef FV_CHECK_HELD
      // One request at a time: its number and target stay put
      if (asked[0]) begin
        assert (busy[0]);
        assert (req_msg[0].arg == {1'b0, tgt_slots_r[0], tgt_mask_r[0]});
        if (asked_r[0]) assert (req_msg[0].txn == txn_r[0]);
      end
      if (aborted[0]) assert (!named_r[0]);
`endif

`ifdef FV_CHECK_ANSWERS
      // Answers taken and switches believed belong to the same request
      if (take_answer[0]) assert (flight_rsp_epoch_r[0] == epoch_r[0]);
      if (far_takes_switch[0]) assert (flight_req_epoch_r[0] == record_epoch_r[0]);

      // An abort leaves the old size and members
      if (aborted[0]) begin
        assert (slots_q[0] == {old_slots_r[0], SLOT_FRAC_W'(0)});
        assert (mask_old[0] == old_mask_r[0]);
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
      if (busy[0] && busy_r[0]) assert (frames_open_r[0] < bound_r[0]);
`endif
    end
  end

  // Reach: every end of a handshake
  always_comb begin
    if (i_rst_n && !fv_init_r) begin
      cover (ended[0] && handshake_r[0] && status[0].result == RSZ_DONE);
      cover (ended[0] && status[0].result == RSZ_NACKED);
      cover (ended[0] && status[0].result == RSZ_TIMEOUT);
    end
  end
`else
  int unsigned sva_errors = 0;

  for (genvar d = 0; d < 2; d++) begin : g_check
    property p_request_bounded;
      @(posedge i_clk) disable iff (!i_rst_n) busy[d] && busy_r[d] |-> frames_open_r[d] < bound_r[d];
    endproperty
    a_request_bounded :
    assert property (p_request_bounded)
    else begin
      sva_errors++;
      $error("request_bounded failed on end %0d", d);
    end

    property p_request_held;
      @(posedge i_clk) disable iff (!i_rst_n) asked[d] |->
        busy[d] && (req_msg[d].arg == {1'b0, tgt_slots_r[d], tgt_mask_r[d]}) &&
        (!asked_r[d] || req_msg[d].txn == txn_r[d]);
    endproperty
    a_request_held :
    assert property (p_request_held)
    else begin
      sva_errors++;
      $error("request_held failed on end %0d", d);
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
        !named_r[d] && (slots_q[d] == {old_slots_r[d], SLOT_FRAC_W'(0)}) &&
        (mask_old[d] == old_mask_r[d]) && !switch_armed[d];
    endproperty
    a_abort_keeps_config :
    assert property (p_abort_keeps_config)
    else begin
      sva_errors++;
      $error("abort_keeps_config failed on end %0d", d);
    end
  end
`endif

endmodule

// Two resize controllers back to back through a lossy message channel
module tb_bl_resize;
  import bl_pkg::*;

  parameter int unsigned NUM_PATHS = 4;
  parameter int unsigned MAX_SLOTS = 80;

  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);
  localparam int unsigned LEAD_MIN = 2;
  localparam int unsigned GIVE_UP_EXTRA = 16;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------
  // The two ends
  // ---------------------------------------------------------------------
  logic                        tx_rst_n    [2];
  logic                        rx_rst_n    [2];
  cfg_t                        cfg         [2];
  cmd_t                        cmd         [2];
  logic                        frame_start [2];
  logic        [    SEQ_W-1:0] frame_seq   [2];
  logic                        rx_frame    [2];
  msg_t                        rx_req_msg  [2];
  logic                        rx_req_ok   [2];
  msg_t                        rx_rsp_msg  [2];
  logic                        rx_rsp_ok   [2];
  logic        [NUM_PATHS-1:0] locked      [2];
  logic        [NUM_PATHS-1:0] in_window   [2];
  logic        [NUM_PATHS-1:0] rx_members  [2];
  par_t                        rx_parity   [2];
  logic        [SLOTS_Q_W-1:0] slots_q     [2];
  logic signed [  SLOTS_Q_W:0] slot_step_q [2];
  logic        [  SLOTS_W-1:0] slots_target[2];
  logic        [MAX_PATHS-1:0] mask_old    [2];
  logic        [MAX_PATHS-1:0] mask_new    [2];
  par_t                        par_old     [2];
  par_t                        par_new     [2];
  logic        [    SEQ_W-1:0] switch_seq  [2];
  logic                        switch_armed[2];
  msg_t                        req_msg     [2];
  msg_t                        rsp_msg     [2];
  rsz_status_t                 status      [2];
  report_t                     rx_report   [2];
  logic                        rx_report_ok[2];
  auto_status_t                auto_status [2];

  // Each responder's view of the far end's switch frame
  logic                        far_known   [2];
  logic        [    SEQ_W-1:0] far_seq     [2];
  logic        [          3:0] far_txn     [2];
  logic        [         15:0] far_arg     [2];

  for (genvar e = 0; e < 2; e++) begin : g_end
    bl_resize #(
        .NUM_PATHS(NUM_PATHS),
        .MAX_SLOTS(MAX_SLOTS)
    ) u_dut (
        .i_clk           (clk),
        .i_tx_rst_n      (tx_rst_n[e]),
        .i_rx_rst_n      (rx_rst_n[e]),
        .i_cfg           (cfg[e]),
        .i_cmd           (cmd[e]),
        .i_tx_frame_start(frame_start[e]),
        .i_tx_frame_seq  (frame_seq[e]),
        .i_rx_frame      (rx_frame[e]),
        .i_rx_req_msg    (rx_req_msg[e]),
        .i_rx_req_ok     (rx_req_ok[e]),
        .i_rx_rsp_msg    (rx_rsp_msg[e]),
        .i_rx_rsp_ok     (rx_rsp_ok[e]),
        .i_rx_locked     (locked[e]),
        .i_rx_in_window  (in_window[e]),
        .i_rx_members    (rx_members[e]),
        .i_rx_parity     (rx_parity[e]),
        .i_rx_report     (rx_report[e]),
        .i_rx_report_ok  (rx_report_ok[e]),
        .o_slots_q       (slots_q[e]),
        .o_slot_step_q   (slot_step_q[e]),
        .o_slots_target  (slots_target[e]),
        .o_mask_old      (mask_old[e]),
        .o_mask_new      (mask_new[e]),
        .o_par_old       (par_old[e]),
        .o_par_new       (par_new[e]),
        .o_switch_seq    (switch_seq[e]),
        .o_switch_armed  (switch_armed[e]),
        .o_req_msg       (req_msg[e]),
        .o_rsp_msg       (rsp_msg[e]),
        .o_status        (status[e]),
        .o_auto_status   (auto_status[e])
    );

    assign far_known[e] = u_dut.u_rsp.o_switch_known;
    assign far_seq[e]   = u_dut.u_rsp.o_switch_seq;
    assign far_txn[e]   = u_dut.u_rsp.txn_r;
    assign far_arg[e]   = u_dut.u_rsp.arg_r;
  end

  // ---------------------------------------------------------------------
  // Test knobs and bookkeeping
  // ---------------------------------------------------------------------
  string test_name;
  string mode;
  int unsigned watchdog_cycles;
  int unsigned cycle;
  int unsigned period[2];  // transmit frame period in cycles
  int unsigned latency[2];  // cycles from a frame start of e to its arrival
  int unsigned loss_permille[2];  // whole frames from e lost
  int unsigned corrupt_permille[2];  // each message of a frame from e corrupted
  bit ticking[2];
  int unsigned tick_count[2];
  int unsigned frames[2];  // frame starts since the last transmit reset
  logic [SEQ_W-1:0] next_seq[2];
  logic [SEQ_W-1:0] seq_start[2];  // first sequence number after a transmit reset
  int drop_req_lo[2];  // request messages from e with these sequence
  int drop_req_hi[2];  // numbers are corrupted on delivery
  bit drop_rsp[2];  // every response message from e is corrupted
  int delivered_seq[2];  // sequence number of the last frame delivered from e
  bit forge_on[2];  // frames from e carry forge_msg on the request channel
  msg_t forge_msg[2];
  bit hold_rx[2];  // the receive members and parity of e are set by the test

  // Failure reports: rep_of[x] is what end x's receiver reports about the
  // paths it receives, sent in x's frames. dark[e] are the transmit paths of
  // e that the far end finds invalid at its read pointer. A report sums up
  // the frames of e judged since the one before: RT inverts when there was
  // one at least, and a path's bit is set when it was bad in all of them.
  report_t rep_of[2];
  logic [MAX_PATHS-1:0] dark[2];
  bit far_aligned[2];  // the far end's receiver of e's frames is aligned
  bit judging_paused[2];  // aligned, but no frame of e leaves the far end's deskew
  int unsigned span_judged[2];  // frames of e judged since the last report
  logic [MAX_PATHS-1:0] span_bad[2];
  int unsigned report_corrupt_permille[2];  // the report of a frame to e fails its check
  int unsigned judged[2];  // frames of e judged by the far end
  int dark_frames[2];  // judged frames left that see dark[e], or -1 for every one
  bit strict_agreement;
  bit model_commits;  // results are checked against the commit rules
  bit taken_model[2];
  int unsigned checks;

  typedef struct {
    int unsigned           due;
    logic [SEQ_W-1:0]      seq;
    logic [MSG_WIRE_W-1:0] req;
    logic [MSG_WIRE_W-1:0] rsp;
    logic [MAX_PATHS-1:0]  mask;
    par_t                  par;
    bit                    lost;
    report_t               report;
    bit                    report_bad;
  } flight_t;

  flight_t in_flight[2][$];

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  function automatic bit chance(input int unsigned permille);
    return ($urandom % 1000) < permille;
  endfunction

  // ---------------------------------------------------------------------
  // Frame tickers: frame starts at the programmed period, sequence numbers
  // from zero after each transmit reset
  // ---------------------------------------------------------------------
  for (genvar e = 0; e < 2; e++) begin : g_tick
    always @(posedge clk) begin
      frame_start[e] <= 1'b0;
      if (!tx_rst_n[e]) begin
        tick_count[e] <= 0;
        frames[e]     <= 0;
        next_seq[e]   <= seq_start[e];
      end else if (ticking[e]) begin
        if (tick_count[e] + 1 >= period[e]) begin
          tick_count[e]  <= 0;
          frame_start[e] <= 1'b1;
          frame_seq[e]   <= next_seq[e];
          next_seq[e]    <= next_seq[e] + 1'b1;
          frames[e]      <= frames[e] + 1;
        end else begin
          tick_count[e] <= tick_count[e] + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Channel: the messages of a frame are taken one cycle after its start,
  // as the striping does, and arrive after the latency, with the CRC check
  // of the far end's merge
  // ---------------------------------------------------------------------
  for (genvar e = 0; e < 2; e++) begin : g_channel
    localparam int F = 1 - e;

    logic             send_r;
    logic [SEQ_W-1:0] send_seq_r;

    always @(posedge clk) begin
      flight_t fl;
      send_r     <= frame_start[e] && tx_rst_n[e];
      send_seq_r <= frame_seq[e];
      // A lost frame never arrives, but it still counts as lost messages
      if (send_r && tx_rst_n[e]) begin
        fl.due  = cycle + latency[e];
        fl.seq  = send_seq_r;
        fl.lost = chance(loss_permille[e]);
        fl.req  = msg_encode(forge_on[e] ? forge_msg[e] : req_msg[e]);
        fl.rsp  = msg_encode(rsp_msg[e]);
        fl.mask = mask_old[e];
        fl.par  = par_old[e];
        if (!rx_rst_n[e]) begin
          rep_of[e]      = '0;
          span_judged[F] = 0;
          span_bad[F]    = BUILT;
        end else begin
          if (span_judged[F] != 0) begin
            rep_of[e].rt   = !rep_of[e].rt;
            rep_of[e].rdef = span_bad[F];
            span_judged[F] = 0;
            span_bad[F]    = BUILT;
          end
          rep_of[e].rv = far_aligned[F];
        end
        fl.report = rep_of[e];
        fl.report_bad = chance(report_corrupt_permille[F]);
        if (chance(corrupt_permille[e])) fl.req[$urandom%MSG_WIRE_W] ^= 1'b1;
        if (chance(corrupt_permille[e])) fl.rsp[$urandom%MSG_WIRE_W] ^= 1'b1;
        in_flight[e].push_back(fl);
      end

      rx_frame[F]     <= 1'b0;
      rx_req_ok[F]    <= 1'b0;
      rx_rsp_ok[F]    <= 1'b0;
      rx_report_ok[F] <= 1'b0;
      // The receive members and parity follow the JC of the frames that arrive
      if (!rx_rst_n[F] && !hold_rx[F]) begin
        rx_members[F] <= '0;
        rx_parity[F]  <= '0;
      end
      if (in_flight[e].size() > 0 && in_flight[e][0].due <= cycle) begin
        fl = in_flight[e].pop_front();
        delivered_seq[e] <= int'(fl.seq);
        if (int'(fl.seq) >= drop_req_lo[e] && int'(fl.seq) <= drop_req_hi[e]) fl.req[0] ^= 1'b1;
        if (drop_rsp[e]) fl.rsp[0] ^= 1'b1;
        // A receive side in reset takes nothing
        if (fl.lost) begin
          agreement_check(e, fl.seq, 1'b0, 1'b1);
        end else if (rx_rst_n[F]) begin
          rx_frame[F] <= 1'b1;
          if (!hold_rx[F]) begin
            rx_members[F] <= fl.mask[NUM_PATHS-1:0];
            rx_parity[F]  <= fl.par;
          end
          rx_req_msg[F] <= msg_t'(fl.req[MSG_WIRE_W-1:16]);
          rx_req_ok[F]  <= msg_crc_ok(fl.req);
          rx_rsp_msg[F] <= msg_t'(fl.rsp[MSG_WIRE_W-1:16]);
          rx_rsp_ok[F]  <= msg_crc_ok(fl.rsp);
          rx_report[F]  <= fl.report;
          rx_report_ok[F] <= !fl.report_bad;
          // The far end judges every frame of e that leaves its deskew
          if (far_aligned[e] && !judging_paused[e]) begin
            span_bad[e] = span_bad[e] & ((dark_frames[e] != 0) ? dark[e] & BUILT : '0);
            span_judged[e]++;
            judged[e]++;
            if (dark_frames[e] > 0) dark_frames[e]--;
          end
          agreement_check(e, fl.seq, msg_crc_ok(fl.req), 1'b0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Checks of one requester: switch lead, mask changes at S, the ramp at
  // its slope, the step announced to the justification control, results
  // ---------------------------------------------------------------------
  // What the testbench committed, per end
  logic        [  SLOTS_W-1:0] want_slots   [2];
  logic        [MAX_PATHS-1:0] want_mask    [2];
  par_t                        want_par     [2];
  logic        [  SLOPE_W-1:0] want_slope   [2];
  logic        [  SLOTS_W-1:0] agreed_slots [2];
  logic        [          7:0] agreed_frac  [2];  // left by a ramp stopped by a preemption
  logic        [MAX_PATHS-1:0] agreed_mask  [2];
  par_t                        agreed_par   [2];
  bit                          open         [2];
  bit                          handshake    [2];
  int unsigned                 open_frame   [2];
  int unsigned                 open_bound   [2];
  rsz_result_e                 last_result  [2];
  int unsigned                 results      [2];
  int unsigned                 outcome_count[2]                                             [ 8];

  // Switch frames named in SWITCH messages, per transaction, and aborts
  logic        [    SEQ_W-1:0] named_s      [2]                                             [16];
  bit                          named        [2]                                             [16];
  bit                          aborted      [2]                                             [16];
  int unsigned                 loss_run     [2];
  bit                          gap          [2];
  int                          switch_at    [2];  // sequence number of the last switch at S

  // Preemption of the open reconfiguration as the testbench expects it: the
  // cycle it was seen, and for a ramp the slots that its last step reaches
  bit                          pre_seen     [2];
  int unsigned                 pre_cycle    [2];
  bit                          stop_fixed   [2];
  int                          stop_end     [2];
  bit                          stop_up      [2];
  auto_preempt_e               last_pre_kind[2];  // how the last preempted one ended
  bit                          held         [2];  // a preempted request's number is held
  msg_t                        held_msg     [2];
  int unsigned                 takeovers    [2];  // held numbers taken over by a request
  int unsigned                 held_aborts  [2];  // held numbers given up with ABORT
  int unsigned                 hold_left    [2]                                             [16];
  int unsigned                 give_ups     [2];  // numbers given up without an answer
  int unsigned                 held_refusals[2];  // commits refused for a held number
  bit                          last_pre_sw  [2];
  bit                          auto_open_tb [2];  // the open reconfiguration is automatic

  function automatic int unsigned ramp_frames(input logic [SLOTS_W-1:0] from_slots,
                                              input logic [SLOTS_W-1:0] to_slots,
                                              input logic [SLOPE_W-1:0] slope);
    int unsigned delta;
    delta = (from_slots > to_slots) ? (from_slots - to_slots) : (to_slots - from_slots);
    if (delta == 0 || slope == 0) return 0;
    return (delta * 256 + slope - 1) / slope;
  endfunction

  // The same from slots in force that may hold a fraction
  function automatic int unsigned ramp_frames_q(input logic [SLOTS_Q_W-1:0] from_q,
                                                input logic [SLOTS_W-1:0] to_slots,
                                                input int unsigned slope);
    int unsigned delta;
    delta = (int'(from_q) > int'(to_slots) * 256) ? int'(from_q) - int'(to_slots) * 256 :
        int'(to_slots) * 256 - int'(from_q);
    if (delta == 0 || slope == 0) return 0;
    return (delta + slope - 1) / slope;
  endfunction

  function automatic int unsigned lead_of(input int unsigned e);
    return (cfg[e].switch_lead < LEAD_MIN) ? LEAD_MIN : cfg[e].switch_lead;
  endfunction

  for (genvar e = 0; e < 2; e++) begin : g_check
    logic        [SLOTS_Q_W-1:0] slots_prev;
    logic        [MAX_PATHS-1:0] mask_prev;
    par_t                        par_prev;
    logic                        armed_prev;
    logic        [    SEQ_W-1:0] s_prev;
    logic                        start_prev;
    logic        [    SEQ_W-1:0] seq_prev;
    int unsigned                 armed_starts;
    logic signed [  SLOTS_Q_W:0] step_told;
    bit                          step_known;
    msg_t                        req_prev;

    always @(posedge clk) begin
      if (!tx_rst_n[e]) begin
        armed_starts <= 0;
        step_known   <= 1'b0;
        slots_prev   <= '0;
        mask_prev    <= '0;
        par_prev     <= '0;
        armed_prev   <= 1'b0;
        start_prev   <= 1'b0;
        req_prev     <= '0;
        held[e]      <= 1'b0;
      end else begin
        start_prev <= frame_start[e];
        seq_prev   <= frame_seq[e];
        slots_prev <= slots_q[e];
        mask_prev  <= mask_old[e];
        par_prev   <= par_old[e];
        armed_prev <= switch_armed[e];
        s_prev     <= switch_seq[e];
        req_prev   <= req_msg[e];

        // Frame starts seen armed, from the arming to the switch frame
        if (switch_armed[e] && (!armed_prev || switch_seq[e] != s_prev))
          armed_starts <= frame_start[e] ? 1 : 0;
        else if (frame_start[e]) armed_starts <= armed_starts + 1;

        // The slots move only right after a frame start, by the told step
        if (slots_q[e] != slots_prev) begin
          if (!start_prev) fail($sformatf("end %0d: slots moved without a frame start", e));
          if (!step_known) fail($sformatf("end %0d: slots moved with no step told", e));
          if ($signed({1'b0, slots_q[e]}) - $signed({1'b0, slots_prev}) != step_told)
            fail($sformatf(
                 "end %0d: slots moved by %0d, the step told was %0d",
                 e,
                 $signed(
                     {1'b0, slots_q[e]}
                 ) - $signed(
                     {1'b0, slots_prev}
                 ),
                 step_told
                 ));
          checks <= checks + 1;
        end else if (start_prev && step_known && step_told != 0) begin
          fail($sformatf("end %0d: step %0d told but the slots stayed", e, step_told));
        end

        // The step of the ramp, read where the justification control reads
        // it, must be a ramp step toward the target. While S is armed it is
        // the first step, due at the frame start of S.
        if (start_prev) begin
          int shown;
          step_told <= (switch_armed[e] && frame_seq[e] + 1'b1 != switch_seq[e]) ? '0 :
              slot_step_q[e];
          step_known <= 1'b1;

          // Where a preemption stops the ramp, the target shown is where its
          // last step lands, rounded toward the ramp's target
          shown = int'(want_slots[e]);
          if (pre_seen[e] && cycle >= pre_cycle[e] + 2 &&
              (stop_fixed[e] || switch_armed[e] || slot_step_q[e] != 0)) begin
            int last;
            bit up;
            last = stop_fixed[e] ? stop_end[e] : int'(slots_q[e]) + int'(slot_step_q[e]);
            up = stop_fixed[e] ? stop_up[e] : want_slots[e] > slots_q[e][SLOTS_Q_W-1:SLOT_FRAC_W];
            shown = up ? (last + 255) / 256 : last / 256;
          end
          if (slot_step_q[e] != 0 && int'(slots_target[e]) != shown)
            fail($sformatf(
                 "end %0d: ramp toward %0d slots with the target %0d shown",
                 e,
                 shown,
                 slots_target[e]
                 ));
          if (slot_step_q[e] != 0) begin
            if (slot_step_q[e] > $signed(
                    {1'b0, 8'd0, want_slope[e]}
                ) || -slot_step_q[e] > $signed(
                    {1'b0, 8'd0, want_slope[e]}
                ))
              fail($sformatf(
                   "end %0d: step %0d above the slope %0d", e, slot_step_q[e], want_slope[e]));
            if ((slot_step_q[e] > 0) != (want_slots[e] > slots_q[e][SLOTS_Q_W-1:SLOT_FRAC_W]) &&
                !((slot_step_q[e] > 0) && slots_q[e] < {want_slots[e], 8'h00}))
              fail($sformatf("end %0d: step %0d away from the target", e, slot_step_q[e]));
            // Full steps except the last one, which lands on the target
            if (slot_step_q[e] != $signed(
                    {1'b0, 8'd0, want_slope[e]}
                ) && -slot_step_q[e] != $signed(
                    {1'b0, 8'd0, want_slope[e]}
                ) && $signed(
                    {1'b0, slots_q[e]}
                ) + slot_step_q[e] != $signed(
                    {1'b0, want_slots[e], 8'h00}
                ))
              fail($sformatf("end %0d: short step %0d not at the target", e, slot_step_q[e]));
          end
        end

        // Ordering: added paths are in before the ramp moves, removed paths
        // stay until it has ended
        if (open[e] && slots_q[e] != {agreed_slots[e], agreed_frac[e]} &&
            slots_q[e] != {want_slots[e], 8'h00} &&
            mask_old[e] != (agreed_mask[e] | want_mask[e]))
          fail($sformatf(
               "end %0d: members %h during the ramp, expected %h",
               e,
               mask_old[e],
               agreed_mask[e] | want_mask[e]
               ));
        if (open[e] && mask_old[e] != mask_prev && (mask_prev & ~mask_old[e]) != 0 &&
            slots_q[e] != {want_slots[e], 8'h00})
          fail($sformatf("end %0d: a path removed before the ramp ended", e));

        // The parity in force is what the status shows, and the armed one
        // is the target
        if (status[e].tx_parity != par_old[e] || status[e].tx_members != mask_old[e])
          fail($sformatf(
               "end %0d: status shows %h, %h in force", e, status[e].tx_members, status[e].tx_parity
               ));
        if (!switch_armed[e] && par_new[e] != par_old[e])
          fail($sformatf("end %0d: parity %h announced while nothing is armed", e, par_new[e]));
        if (switch_armed[e] && open[e] && par_new[e] != want_par[e])
          fail($sformatf("end %0d: parity %h armed, the target is %h", e, par_new[e], want_par[e]));

        // The member mask and the parity change only at the armed frame,
        // armed the lead ahead
        if (mask_old[e] != mask_prev || par_old[e] != par_prev) begin
          if (!start_prev || !armed_prev || seq_prev != s_prev)
            fail($sformatf("end %0d: members or parity changed outside the switch frame", e));
          if (armed_starts < lead_of(e) + 1)
            fail($sformatf("end %0d: switch armed only %0d frame starts ahead", e, armed_starts));
          if (handshake[e] && named[e][req_prev.txn] && s_prev == named_s[e][req_prev.txn])
            switch_at[e] <= int'(s_prev);
          checks <= checks + 1;
        end

        // Switch frames named and aborts sent, per transaction number
        if (req_msg[e].mtype == MSG_SWITCH && req_msg[e] != req_prev) begin
          if (aborted[e][req_msg[e].txn] && !named[e][req_msg[e].txn])
            fail($sformatf("end %0d: SWITCH after ABORT of transaction %0d", e, req_msg[e].txn));
          named_s[e][req_msg[e].txn] <= req_msg[e].arg;
          named[e][req_msg[e].txn]   <= 1'b1;
          loss_run[e]                <= 0;
          gap[e]                     <= 1'b0;
        end
        if (req_msg[e].mtype inside {MSG_REQ, MSG_PREQ} && req_msg[e] != req_prev) begin
          named[e][req_msg[e].txn]   <= 1'b0;
          aborted[e][req_msg[e].txn] <= 1'b0;
        end

        // A parity change alone asks with PREQ, every other change with REQ
        if (req_msg[e].mtype inside {MSG_REQ, MSG_PREQ} && req_msg[e] != req_prev) begin
          if (want_par[e] != agreed_par[e]) begin
            if (req_msg[e].mtype != MSG_PREQ || req_msg[e].arg != {want_par[e], agreed_mask[e]} ||
                want_slots[e] != agreed_slots[e] || want_mask[e] != agreed_mask[e])
              fail($sformatf(
                   "end %0d: %s %h asked for parity %h on members %h",
                   e,
                   req_msg[e].mtype.name(),
                   req_msg[e].arg,
                   want_par[e],
                   agreed_mask[e]
                   ));
          end else if (req_msg[e].mtype != MSG_REQ ||
                       req_msg[e].arg != {1'b0, want_slots[e], want_mask[e]}) begin
            fail($sformatf(
                 "end %0d: %s %h asked for %0d slots on %h",
                 e,
                 req_msg[e].mtype.name(),
                 req_msg[e].arg,
                 want_slots[e],
                 want_mask[e]
                 ));
          end
          checks <= checks + 1;
        end
        if (req_msg[e].mtype == MSG_ABORT && req_msg[e] != req_prev) begin
          if (named[e][req_msg[e].txn])
            fail($sformatf("end %0d: ABORT after SWITCH of transaction %0d", e, req_msg[e].txn));
          aborted[e][req_msg[e].txn] <= 1'b1;
        end

        // A request preempted before its answer keeps its number: the
        // channel repeats it, never ABORT, until a request of the same
        // number takes it over or an ABORT of that number gives it up
        if (status[e].result_pulse && status[e].result == RSZ_PREEMPTED &&
            req_prev.mtype inside {MSG_REQ, MSG_PREQ}) begin
          if (req_msg[e] != req_prev)
            fail($sformatf("end %0d: %s %0d right after the preemption of %s %0d", e,
                           req_msg[e].mtype.name(), req_msg[e].txn, req_prev.mtype.name(),
                           req_prev.txn));
          held[e]     <= 1'b1;
          held_msg[e] <= req_prev;
        end
        // A takeover for the same target repeats the held message, so its
        // SWITCH can follow the held one directly
        if (held[e] && req_msg[e] != held_msg[e]) begin
          if (req_msg[e].txn != held_msg[e].txn ||
              !(req_msg[e].mtype inside {MSG_REQ, MSG_PREQ, MSG_ABORT} ||
                (req_msg[e].mtype == MSG_SWITCH && auto_open_tb[e])))
            fail($sformatf("end %0d: %s %0d follows the held %s %0d", e, req_msg[e].mtype.name(),
                           req_msg[e].txn, held_msg[e].mtype.name(), held_msg[e].txn));
          if (req_msg[e].mtype == MSG_ABORT) held_aborts[e] <= held_aborts[e] + 1;
          else takeovers[e] <= takeovers[e] + 1;
          held[e] <= 1'b0;
          checks  <= checks + 1;
        end
      end
    end

    // Results: done lands on the target, the others keep the configuration
    always @(posedge clk) begin
      // A preemption seen before a frame start, with S armed or the ramp
      // running, makes the step shown after that frame start the last one
      if (tx_rst_n[e] && start_prev && pre_seen[e] && !stop_fixed[e] &&
          cycle >= pre_cycle[e] + 2 && (switch_armed[e] || slot_step_q[e] != 0 ||
                                        (status[e].result_pulse && status[e].result == RSZ_PREEMPTED))) begin
        stop_fixed[e] = 1'b1;
        stop_end[e]   = int'(slots_q[e]) + int'(slot_step_q[e]);
        stop_up[e]    = want_slots[e] > slots_q[e][SLOTS_Q_W-1:SLOT_FRAC_W];
      end

      if (tx_rst_n[e] && status[e].result_pulse) begin
        if (pre_seen[e]) begin
          last_pre_sw[e] = !auto_open_tb[e];
          if (status[e].result == RSZ_DONE) last_pre_kind[e] = PREEMPT_WAITED;
          else if (status[e].result == RSZ_PREEMPTED)
            last_pre_kind[e] = stop_fixed[e] ? PREEMPT_STOPPED : PREEMPT_ABORTED;
          else fail($sformatf("end %0d: result %s after a preemption", e, status[e].result.name()));
        end else if (status[e].result == RSZ_PREEMPTED) begin
          fail($sformatf("end %0d: preempted with no newly failed path", e));
        end
        results[e] <= results[e] + 1;
        last_result[e] <= status[e].result;
        outcome_count[e][status[e].result] <= outcome_count[e][status[e].result] + 1;
        if (status[e].result == RSZ_DONE) begin
          if (mask_old[e] != want_mask[e] || slots_q[e] != {want_slots[e], 8'h00} ||
              par_old[e] != want_par[e])
            fail($sformatf(
                 "end %0d: done with %h, %0d slots, parity %h; target %h, %0d, %h",
                 e,
                 mask_old[e],
                 slots_q[e] >> 8,
                 par_old[e],
                 want_mask[e],
                 want_slots[e],
                 want_par[e]
                 ));
          agreed_slots[e] <= want_slots[e];
          agreed_frac[e]  <= '0;
          agreed_mask[e]  <= want_mask[e];
          agreed_par[e]   <= want_par[e];
        end else if (status[e].result == RSZ_PREEMPTED && stop_fixed[e]) begin
          // A stopped ramp keeps the slots it reached and the members in force
          if (int'(slots_q[e]) != stop_end[e] || mask_old[e] != (agreed_mask[e] | want_mask[e]) ||
              par_old[e] != agreed_par[e])
            fail($sformatf(
                 "end %0d: the stopped ramp ended at %0d/256 on %h, expected %0d/256 on %h",
                 e,
                 slots_q[e],
                 mask_old[e],
                 stop_end[e],
                 agreed_mask[e] | want_mask[e]
                 ));
          agreed_slots[e] <= slots_q[e][SLOTS_Q_W-1:SLOT_FRAC_W];
          agreed_frac[e]  <= slots_q[e][SLOT_FRAC_W-1:0];
          agreed_mask[e]  <= mask_old[e];
        end else if (status[e].result != RSZ_REFUSED || !status[e].busy) begin
          if (mask_old[e] != agreed_mask[e] || slots_q[e] != {agreed_slots[e], agreed_frac[e]} ||
              par_old[e] != agreed_par[e])
            fail($sformatf(
                 "end %0d: result %s changed the configuration", e, status[e].result.name()));
        end
        if (model_commits && open[e] && !status[e].busy &&
            taken_model[e] != (status[e].result != RSZ_REFUSED))
          fail($sformatf(
               "end %0d: result %s, the commit rules say %s",
               e,
               status[e].result.name(),
               taken_model[e] ? "taken" : "refused"
               ));
        if (status[e].result != RSZ_REFUSED || !status[e].busy) begin
          if (open[e] && frames[e] - open_frame[e] > open_bound[e])
            fail($sformatf(
                 "end %0d: reconfiguration took %0d frames, bound %0d",
                 e,
                 frames[e] - open_frame[e],
                 open_bound[e]
                 ));
          open[e] <= 1'b0;
          pre_seen[e] = 1'b0;
          stop_fixed[e] = 1'b0;
          auto_open_tb[e] = 1'b0;
        end
        checks <= checks + 1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // The justification control's view: in the cycle after the frame start
  // of s it predicts the slots of frame s + 2 from the slots, the step, the
  // target and the schedule (GMP control unit note, "Slot prediction"). The
  // slots that frame s + 2 then has must be that prediction. A ramp stopped
  // on a fraction of a slot may miss it by up to a step, once.
  // ---------------------------------------------------------------------
  int unsigned predictions[2];
  int unsigned fraction_misses[2];
  int unsigned fraction_total;

  function automatic bit tb_next_held(input int e);
    logic [3:0] next;
    next = req_msg[e].txn + 1'b1;
    return hold_left[e][next] != 0;
  endfunction

  // Holds of numbers given up without an answer, as the specification
  // gives them: an ABORT that follows the number's REQ or PREQ with no NACK
  // taken starts 2 x resize_timeout + 16 frame starts, counted from the
  // cycle of the give-up, which is the cycle before the ABORT shows. The
  // status bit must show the hold of the next number in every cycle.
  for (genvar e = 0; e < 2; e++) begin : g_hold
    msg_t req_prev;

    always @(posedge clk) begin
      req_prev <= req_msg[e];
      if (!tx_rst_n[e]) begin
        for (int t = 0; t < 16; t++) hold_left[e][t] = 0;
      end else begin
        if (req_msg[e].mtype == MSG_ABORT && req_prev.mtype inside {MSG_REQ, MSG_PREQ} &&
            req_prev.txn == req_msg[e].txn &&
            !(status[e].result_pulse && status[e].result == RSZ_NACKED)) begin
          hold_left[e][req_msg[e].txn] = 2 * cfg[e].resize_timeout + GIVE_UP_EXTRA;
          give_ups[e] <= give_ups[e] + 1;
        end
        if (frame_start[e]) begin
          for (int t = 0; t < 16; t++) if (hold_left[e][t] != 0) hold_left[e][t]--;
        end
      end
    end

    always @(negedge clk) begin
      if (tx_rst_n[e] && status[e].txn_held != tb_next_held(e))
        fail($sformatf("end %0d: TXN_HELD %0b, number %0d has %0d frame starts of its hold left", e,
                       status[e].txn_held, 4'(req_msg[e].txn + 1'b1),
                       hold_left[e][4'(req_msg[e].txn + 1'b1)]));
      if (tx_rst_n[e] && status[e].result_pulse && status[e].result == RSZ_REFUSED &&
          !status[e].busy && !status[e].auto_req && status[e].txn_held)
        held_refusals[e] <= held_refusals[e] + 1;
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_predict
    logic start_prev;
    int   sigma[$];
    int   step[$];

    always @(posedge clk) begin
      start_prev <= frame_start[e];
      if (!tx_rst_n[e]) begin
        sigma.delete();
        step.delete();
      end else if (start_prev) begin
        int q;
        int d;
        int t;
        int a;
        int n;
        int predicted;
        q = int'(slots_q[e]);
        d = int'(slot_step_q[e]);
        t = 256 * int'(slots_target[e]);
        if (!switch_armed[e] || !(16'(frame_seq[e] + 1'b1 - switch_seq[e]) >= 16'h8000)) n = 2;
        else if (!(16'(frame_seq[e] + 2'd2 - switch_seq[e]) >= 16'h8000)) n = 1;
        else n = 0;
        a = q + n * d;
        predicted = a;
        if (n != 0 && d > 0 && q <= t && t < a) predicted = t;
        if (n != 0 && d < 0 && a < t && t <= q) predicted = t;

        // The prediction made two frame starts ago is for this frame
        if (sigma.size() == 2) begin
          int want;
          int miss;
          int told;
          want = sigma.pop_front();
          told = step.pop_front();
          miss = (q > want) ? q - want : want - q;
          if (miss != 0) begin
            if (stop_end[e] % 256 != 0 && miss <= ((told < 0) ? -told : told) &&
                fraction_misses[e] == 0) begin
              fraction_misses[e]++;
              fraction_total++;
            end else begin
              fail($sformatf("end %0d, frame %0d: %0d/256 slots, the justification control planned %0d/256",
                             e, frame_seq[e], q, want));
            end
          end
          predictions[e]++;
        end
        sigma.push_back(predicted);
        step.push_back(d);
      end
      if (!pre_seen[e] && !stop_fixed[e] && !open[e]) fraction_misses[e] = 0;
    end
  end

  // ---------------------------------------------------------------------
  // Agreement: when frame S of end e reaches the far end, the far end's
  // responder knows S, unless more than the lead of request messages in a
  // row were lost; and it never holds a switch of an aborted transaction
  // ---------------------------------------------------------------------
  task automatic agreement_check(input int e, input logic [SEQ_W-1:0] seq, input bit req_ok,
                                 input bit lost);
    int f;
    f = 1 - e;
    if (!req_ok) begin
      loss_run[e] = loss_run[e] + 1;
      if (loss_run[e] > lead_of(e)) gap[e] = 1'b1;
    end else begin
      loss_run[e] = 0;
    end
    if (lost && int'(seq) == switch_at[e]) begin
      switch_at[e] = -1;
    end else if (switch_at[e] >= 0 && int'(seq) == switch_at[e]) begin
      // The responder takes this frame's message in the next cycle
      fork
        begin
          @(posedge clk);
          @(posedge clk);
          if (strict_agreement && !gap[e] && rx_rst_n[f]) begin
            if (!far_known[f] || far_seq[f] != seq)
              fail($sformatf("end %0d does not know switch frame %0d of end %0d", f, seq, e));
            checks = checks + 1;
          end
        end
      join_none
      switch_at[e] = -1;
    end
  endtask

  for (genvar e = 0; e < 2; e++) begin : g_far
    localparam int F = 1 - e;
    logic known_prev;
    logic [SEQ_W-1:0] seq_prev;
    always @(posedge clk) begin
      known_prev <= far_known[F];
      seq_prev   <= far_seq[F];
      if (rx_rst_n[F] && far_known[F] && (!known_prev || far_seq[F] != seq_prev)) begin
        if (aborted[e][far_txn[F]])
          fail($sformatf(
               "end %0d believes a switch of aborted transaction %0d of end %0d", F, far_txn[F], e
               ));
        if (!named[e][far_txn[F]] || named_s[e][far_txn[F]] != far_seq[F])
          fail($sformatf(
               "end %0d believes switch frame %0d, end %0d named %0d",
               F,
               far_seq[F],
               e,
               named_s[e][far_txn[F]]
               ));
        checks <= checks + 1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Exact ramp: from the arming of S on, the slots, the step and the target
  // of every frame as the resize protocol note gives them
  // ---------------------------------------------------------------------
  bit                      traj_on    [2];
  int unsigned             traj_from  [2];
  int unsigned             traj_to    [2];
  int unsigned             traj_slope [2];
  bit                      traj_armed [2];
  logic        [SEQ_W-1:0] traj_s     [2];
  int unsigned             traj_frames[2];

  for (genvar e = 0; e < 2; e++) begin : g_traj
    logic start_prev;
    always @(posedge clk) begin
      int total;
      int sign;
      int j;
      int moved;
      int want_q;
      int want_step;
      int want_target;
      start_prev <= frame_start[e];
      if (tx_rst_n[e] && traj_on[e] && start_prev) begin
        total = (traj_to[e] > traj_from[e]) ? (traj_to[e] - traj_from[e]) * 256 :
            (traj_from[e] - traj_to[e]) * 256;
        sign = (traj_to[e] > traj_from[e]) ? 1 : -1;
        if (!traj_armed[e] && switch_armed[e]) begin
          traj_armed[e] = 1'b1;
          traj_s[e] = switch_seq[e];
        end
        if (!traj_armed[e]) begin
          want_q = int'(traj_from[e]) * 256;
          want_step = 0;
          want_target = int'(traj_from[e]);
        end else begin
          j = int'($signed(frame_seq[e] - traj_s[e]));
          moved = (j < 0) ? 0 : (j + 1) * int'(traj_slope[e]);
          if (moved > total) moved = total;
          want_q = int'(traj_from[e]) * 256 + sign * moved;
          want_step = sign * (((total - moved) < int'(traj_slope[e])) ? (total - moved) :
              int'(traj_slope[e]));
          want_target = int'(traj_to[e]);
          if (j >= 0 && moved == total) begin
            traj_frames[e] = j + 1;
            traj_on[e] = 1'b0;
          end
        end
        if (int'(slots_q[e]) != want_q || int'(slot_step_q[e]) != want_step ||
            int'(slots_target[e]) != want_target)
          fail($sformatf(
               "end %0d, frame %0d: slots %0d/256, step %0d, target %0d; expected %0d/256, %0d, %0d",
               e,
               frame_seq[e],
               slots_q[e],
               slot_step_q[e],
               slots_target[e],
               want_q,
               want_step,
               want_target
               ));
        checks <= checks + 1;
      end
    end
  end

  // Commits a ramp and checks it frame by frame until it has landed
  // A refuse_slots above zero is committed while S is armed and must be
  // refused without touching the ramp
  task automatic exact_ramp(input int e, input int unsigned slots, input int unsigned slope,
                            input int unsigned refuse_slots);
    int unsigned frames_needed;
    traj_from[e]  = agreed_slots[e];
    traj_to[e]    = slots;
    traj_slope[e] = slope;
    traj_armed[e] = 1'b0;
    traj_on[e]    = 1'b1;
    commit(e, slots, agreed_mask[e], slope);
    if (refuse_slots != 0) begin
      while (!switch_armed[e]) @(posedge clk);
      commit(e, refuse_slots, agreed_mask[e], 256);
      expect_result(e, RSZ_REFUSED, 2);
    end
    expect_result(e, RSZ_DONE, open_bound[e] + 2);
    wait_frames(e, 1);
    @(posedge clk);
    @(posedge clk);
    frames_needed = ramp_frames(SLOTS_W'(traj_from[e]), SLOTS_W'(slots), SLOPE_W'(slope));
    if (traj_on[e] || traj_frames[e] != frames_needed)
      fail($sformatf(
           "end %0d: ramp %0d to %0d slots took %0d frames from S, expected %0d",
           e,
           traj_from[e],
           slots,
           traj_frames[e],
           frames_needed
           ));
    $display("end %0d: %0d to %0d slots at slope %0d in %0d frames", e, traj_from[e], slots, slope,
             traj_frames[e]);
  endtask

  // ---------------------------------------------------------------------
  // Driving tasks
  // ---------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_frames(input int e, input int unsigned n);
    repeat (n) begin
      @(posedge clk);
      while (!frame_start[e]) @(posedge clk);
    end
  endtask

  // A commit of a new target; the bound is the timeout, two leads and the ramp
  task automatic commit(input int e, input int unsigned slots, input logic [MAX_PATHS-1:0] mask,
                        input int unsigned slope);
    par_t par;
    // Not in the cycle of a result, so that the result is judged by its own target
    @(negedge clk);
    while (status[e].result_pulse) @(negedge clk);
    cfg[e].slots      = SLOTS_W'(slots);
    cfg[e].tx_members = mask;
    cfg[e].slope      = SLOPE_W'(slope);
    cmd[e].commit     = 1'b1;
    par               = par_norm(cfg[e].tx_parity);
    if (!status[e].busy && (SLOTS_W'(slots) != agreed_slots[e] || mask != agreed_mask[e] ||
                            par != agreed_par[e])) begin
      want_slots[e] = SLOTS_W'(slots);
      want_mask[e] = mask;
      want_par[e] = par;
      taken_model[e] = commit_taken(e, slots, mask, cfg[e].tx_parity, slope);
      want_slope[e] = SLOPE_W'(slope);
      open[e] = 1'b1;
      handshake[e] = agreed_slots[e] != 0 || agreed_mask[e] != 0;
      open_frame[e] = frames[e];
      open_bound[e] = cfg[e].resize_timeout + 2 * lead_of(e) + 3 +
          ramp_frames_q({agreed_slots[e], agreed_frac[e]}, SLOTS_W'(slots), slope);
    end
    @(negedge clk);
    cmd[e].commit = 1'b0;
  endtask

  task automatic expect_result(input int e, input rsz_result_e want, input int unsigned max_frames);
    int unsigned seen;
    int unsigned start;
    seen  = results[e];
    start = frames[e];
    while (results[e] == seen) begin
      @(posedge clk);
      if (frames[e] - start > max_frames)
        fail($sformatf(
             "end %0d: no result within %0d frames, waiting for %s", e, max_frames, want.name()));
    end
    if (last_result[e] != want)
      fail($sformatf("end %0d: result %s, expected %s", e, last_result[e].name(), want.name()));
  endtask

  // First commit after the transmit reset: no handshake, and DONE shows in
  // the result without an event
  task automatic bring_up(input int e, input int unsigned slots, input logic [MAX_PATHS-1:0] mask,
                          input int unsigned slope);
    int unsigned start;
    int unsigned seen;
    par_t        par;
    seen = results[e];
    commit(e, slots, mask, slope);
    start = frames[e];
    while (!(status[e].result == RSZ_DONE && !status[e].busy)) begin
      @(posedge clk);
      if (frames[e] - start > 2 * lead_of(e) + 8 + ramp_frames(0, SLOTS_W'(slots), SLOPE_W'(slope)))
        fail($sformatf("end %0d: the bring-up did not end", e));
    end
    if (results[e] != seen) fail($sformatf("end %0d: the bring-up raised a result event", e));
    par = par_norm(cfg[e].tx_parity);
    if (mask_old[e] != mask || slots_q[e] != {SLOTS_W'(slots), 8'h00} || par_old[e] != par)
      fail($sformatf(
           "end %0d: bring-up ended at %h, %0d slots, parity %h",
           e,
           mask_old[e],
           slots_q[e] >> 8,
           par_old[e]
           ));
    agreed_slots[e] = SLOTS_W'(slots);
    agreed_mask[e]  = mask;
    agreed_par[e]   = par;
    open[e]         = 1'b0;
  endtask

  // Until requests are taken again after a transmit reset
  task automatic wait_hold(input int e);
    while (frames[e] < 2 * cfg[e].resize_timeout + GIVE_UP_EXTRA + 1) @(posedge clk);
  endtask

  task automatic reset_tx(input int e, input int unsigned cycles);
    @(negedge clk);
    tx_rst_n[e] = 1'b0;
    wait_cycles(cycles);
    @(negedge clk);
    tx_rst_n[e]     = 1'b1;
    agreed_slots[e] = '0;
    agreed_frac[e]  = '0;
    pre_seen[e]     = 1'b0;
    stop_fixed[e]   = 1'b0;
    auto_open_tb[e] = 1'b0;
    agreed_mask[e]  = '0;
    agreed_par[e]   = '0;
    open[e]         = 1'b0;
    switch_at[e]    = -1;
    for (int t = 0; t < 16; t++) begin
      named[e][t]   = 1'b0;
      aborted[e][t] = 1'b0;
    end
  endtask

  task automatic reset_rx(input int e, input int unsigned cycles);
    @(negedge clk);
    rx_rst_n[e] = 1'b0;
    wait_cycles(cycles);
    @(negedge clk);
    rx_rst_n[e] = 1'b1;
  endtask

  function automatic logic [MAX_PATHS-1:0] path(input int unsigned p);
    return MAX_PATHS'(1) << (p % NUM_PATHS);
  endfunction

  // Slots that a mask can carry at the default 10.5 slots per path
  function automatic int unsigned capacity(input logic [MAX_PATHS-1:0] mask);
    int unsigned slots;
    slots = popcount8(mask) * cfg[0].slots_per_path / 16;
    return (slots > MAX_SLOTS) ? MAX_SLOTS : slots;
  endfunction


  // ---------------------------------------------------------------------
  // Parity rules as the testbench reads them
  // ---------------------------------------------------------------------
  // The parity field as the JC carries it: all zero without PV
  function automatic par_t par_norm(input par_t par);
    par_t result;
    result = '0;
    if (par.valid) begin
      result.valid = 1'b1;
      result.idx   = par.idx;
    end
    return result;
  endfunction

  function automatic par_t parity(input int unsigned p);
    par_t result;
    result       = '0;
    result.valid = 1'b1;
    result.idx   = PATH_IDX_W'(p);
    return result;
  endfunction

  // A commit of end e that is taken, on the rules of the commit checks. The
  // slope check needs no model at the periods used with it.
  function automatic bit commit_taken(input int e, input int unsigned slots,
                                      input logic [MAX_PATHS-1:0] mask, input par_t par,
                                      input int unsigned slope);
    bit   ok;
    bit   started;
    par_t target;
    target = par_norm(par);
    started = agreed_slots[e] != 0 || agreed_mask[e] != 0;
    ok = slots <= MAX_SLOTS;
    if (slots > 0 && mask == 0) ok = 0;
    if ((mask & ~BUILT) != 0 || (mask & ~cfg[e].tx_path_enable) != 0) ok = 0;
    if (16 * slots > popcount8(mask) * cfg[e].slots_per_path) ok = 0;
    if (slots != agreed_slots[e] && (slope == 0 || slope > 256)) ok = 0;
    if (target.valid) begin
      if (target.idx >= NUM_PATHS) ok = 0;
      else if (!cfg[e].tx_path_enable[target.idx] || mask[target.idx]) ok = 0;
      if (mask == 0) ok = 0;
    end
    if (started && target != agreed_par[e] && (slots != agreed_slots[e] || mask != agreed_mask[e]))
      ok = 0;
    if (started && tb_next_held(e)) ok = 0;
    return ok;
  endfunction

  // The far end's answer to a REQ or PREQ, as its answer code
  function automatic answer_e judge(input msg_t m, input logic [NUM_PATHS-1:0] members,
                                        input par_t rx_par, input logic [MAX_PATHS-1:0] enable,
                                        input logic [NUM_PATHS-1:0] lock,
                                        input logic [NUM_PATHS-1:0] window);
    logic        [MAX_PATHS-1:0] mask;
    logic        [MAX_PATHS-1:0] judged;
    int unsigned                 high;
    int unsigned                 idx;
    mask   = m.arg[7:0];
    high   = m.arg[15:8];
    judged = '0;
    for (int p = NUM_PATHS; p < MAX_PATHS; p++) if (mask[p]) return ANSWER_BAD_REQ;
    if (m.mtype == MSG_REQ) begin
      if (high > MAX_SLOTS || (high != 0 && mask == 0)) return ANSWER_BAD_REQ;
      if (rx_par.valid && mask[rx_par.idx]) return ANSWER_BAD_REQ;
      for (int p = 0; p < NUM_PATHS; p++) judged[p] = mask[p] && !members[p];
    end else begin
      idx = high % 8;
      if ((high / 8) % 16 != 0) return ANSWER_BAD_REQ;
      if (high >= 128) begin
        if (idx >= NUM_PATHS || mask[idx] || mask == 0) return ANSWER_BAD_REQ;
        if (!(rx_par.valid && rx_par.idx == idx)) judged[idx] = 1'b1;
      end
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (judged[p] && (!enable[p] || !lock[p])) return ANSWER_NOT_LOCK;
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (judged[p] && !window[p]) return ANSWER_WINDOW;
    end
    return ANSWER_ACCEPT;
  endfunction

  function automatic bit is_ack(input msg_t m);
    return m.mtype[MSG_ANSWER_BIT] && m.mtype[1:0] == ANSWER_ACCEPT;
  endfunction

  function automatic bit is_nack(input msg_t m);
    return m.mtype[MSG_ANSWER_BIT] && m.mtype[1:0] != ANSWER_ACCEPT;
  endfunction

  // The first NACK of end 1 to end 0's open request: its answer code, once
  // its type bit, number and argument are found to echo the request
  task automatic far_nack(output answer_e answer);
    while (!is_nack(rsp_msg[1])) @(posedge clk);
    answer = answer_e'(rsp_msg[1].mtype[1:0]);
    if (rsp_msg[1].mtype[MSG_PREQ_BIT] != (req_msg[0].mtype == MSG_PREQ) ||
        rsp_msg[1].txn != req_msg[0].txn || rsp_msg[1].arg != req_msg[0].arg)
      fail($sformatf("%s %0d %h answers %s %0d %h", rsp_msg[1].mtype.name(), rsp_msg[1].txn,
                     rsp_msg[1].arg, req_msg[0].mtype.name(), req_msg[0].txn, req_msg[0].arg));
    checks = checks + 1;
  endtask

  // ---------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------
  // Growth, a path add with growth, then a shrink that removes two paths
  task automatic run_basic();
    logic [MAX_PATHS-1:0] two;
    logic [MAX_PATHS-1:0] three;
    int unsigned more;
    two   = path(0) | path(1);
    three = two | path(2);
    more  = (three == two) ? capacity(two) - 3 : capacity(three);
    bring_up(0, 4, two, 128);
    bring_up(1, 4, two, 128);
    wait_hold(0);
    commit(0, capacity(two), two, 64);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    commit(0, more, three, 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    commit(0, 3, path(0), 200);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    if (mask_old[0] != path(0)) fail("paths not removed after the shrink");
  endtask

  // Random targets from both ends over a lossy channel
  task automatic run_random(input int unsigned count);
    int unsigned done_count;
    done_count = 0;
    bring_up(0, 4, path(0), 256);
    bring_up(1, 4, path(0), 256);
    wait_hold(0);
    wait_hold(1);
    for (int n = 0; n < int'(count); n++) begin
      for (int e = 0; e < 2; e++) begin
        if (!status[e].busy) begin
          logic [MAX_PATHS-1:0] mask;
          int unsigned slots;
          mask = MAX_PATHS'($urandom) & BUILT;
          if (mask == 0) mask = path($urandom);
          slots = 1 + $urandom % capacity(mask);
          commit(e, slots, mask, 32 + $urandom % 225);
        end else if (chance(100)) begin
          commit(e, 1 + $urandom % 8, path($urandom), 128);
        end
      end
      for (int e = 0; e < 2; e++) begin
        locked[e]    = NUM_PATHS'($urandom) | NUM_PATHS'($urandom) | NUM_PATHS'($urandom);
        in_window[e] = locked[e] | NUM_PATHS'($urandom);
      end
      wait_frames(0, 4 + $urandom % 40);
      if (last_result[0] == RSZ_DONE) done_count++;
    end
    while (status[0].busy || status[1].busy) wait_frames(0, 1);
    for (int e = 0; e < 2; e++)
      $display(
          "end %0d: %0d done, %0d refused, %0d NACKed, %0d timed out",
          e,
          outcome_count[e][RSZ_DONE],
          outcome_count[e][RSZ_REFUSED],
          outcome_count[e][RSZ_NACKED],
          outcome_count[e][RSZ_TIMEOUT]
      );
    if (done_count == 0) fail("no reconfiguration completed in the random run");
  endtask


  // Bring-up: no message, the mask at the armed frame, the ramp from zero
  task automatic run_bringup();
    fork
      bring_up(0, 6, path(0) | path(1), 96);
      bring_up(1, 5, path(1), 256);
      begin
        repeat (1500) begin
          @(posedge clk);
          if (req_msg[0].mtype != MSG_NONE || req_msg[1].mtype != MSG_NONE)
            fail("a message was sent during the bring-up");
          if (status[0].far_busy || status[1].far_busy)
            fail("a responder opened during the bring-up");
        end
      end
    join
    // A commit before the hold-off is over is refused
    if (frames[0] + 2 > 2 * cfg[0].resize_timeout + GIVE_UP_EXTRA)
      fail("the bring-up outlasted the hold-off");
    commit(0, 8, path(0) | path(1), 96);
    expect_result(0, RSZ_REFUSED, 2);
    if (status[0].busy) fail("busy after a refusal in the hold-off");
    wait_hold(0);
    commit(0, 8, path(0) | path(1), 96);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
  endtask

  // No answer comes back: timeout and abort, and the far end closes on ABORT
  task automatic run_timeout();
    bring_up(0, 4, path(0), 256);
    bring_up(1, 4, path(0), 256);
    wait_hold(0);
    drop_rsp[1] = 1'b1;
    commit(0, 12, path(0) | path(1), 128);
    wait_frames(0, 6);
    if (!status[1].far_busy) fail("the far end did not open on the request");
    expect_result(0, RSZ_TIMEOUT, cfg[0].resize_timeout + 2);
    if (req_msg[0].mtype != MSG_ABORT) fail("no ABORT after the timeout");
    wait_frames(0, 8);
    if (status[1].far_busy) fail("the far end is still open after the ABORT");
    if (far_known[1]) fail("the far end believes a switch of an aborted request");
    drop_rsp[1] = 1'b0;
    commit(0, 12, path(0) | path(1), 128);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
  endtask

  // The far end refuses an added path that it has not locked or not in window
  task automatic run_nack(input bit window);
    int unsigned p;
    answer_e     answer;
    p = NUM_PATHS - 1;
    bring_up(0, 4, path(0), 256);
    bring_up(1, 4, path(0), 256);
    wait_hold(0);
    if (window) in_window[1][p] = 1'b0;
    else locked[1][p] = 1'b0;
    commit(0, 8, path(0) | path(p), 256);
    answer = ANSWER_ACCEPT;
    fork
      begin
        expect_result(0, RSZ_NACKED, cfg[0].resize_timeout + 2);
      end
      far_nack(answer);
    join
    if (answer != (window ? ANSWER_WINDOW : ANSWER_NOT_LOCK))
      fail($sformatf("NACK %s", answer.name()));
    if (status[1].far_busy) begin
      wait_frames(0, 8);
      if (status[1].far_busy) fail("the far end is still open after the NACK");
    end
    locked[1][p] = 1'b1;
    in_window[1][p] = 1'b1;
    commit(0, 8, path(0) | path(p), 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
  endtask

  // A slot resize requested during a path add is refused, the add runs on
  task automatic run_busy();
    logic [MAX_PATHS-1:0] two;
    two = path(0) | path(1);
    bring_up(0, 4, path(0), 256);
    bring_up(1, 4, path(0), 256);
    wait_hold(0);
    commit(0, 4, two, 256);
    wait_frames(0, 1);
    if (!status[0].busy) fail("not busy during the path add");
    commit(0, 9, two, 256);
    expect_result(0, RSZ_REFUSED, 2);
    if (!status[0].busy) fail("the refusal ended the path add");
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    if (mask_old[0] != two || slots_q[0] != 16'h0400) fail("the path add did not land");
    // The refused values stay in the active registers and a later commit asks for them
    commit(0, 9, two, 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
  endtask

  // Ramps checked frame by frame: a long one, single steps up and down, a
  // refusal at commit before an accepted ramp (48 + 80 = 128 slots, where
  // a sum in the first step's distance would wrap to zero), and a refusal
  // while armed before a ramp with a short last step
  task automatic run_ramp_exact();
    int unsigned high;
    int unsigned low;
    high = capacity(BUILT);
    low  = (high > 64) ? 128 - high : high / 2;
    bring_up(0, 4, BUILT, 256);
    bring_up(1, 4, BUILT, 256);
    wait_hold(0);
    exact_ramp(0, low, 256, 0);
    exact_ramp(0, low + 1, 256, 0);
    exact_ramp(0, low, 256, 0);
    commit(0, MAX_SLOTS + 1, BUILT, 256);
    expect_result(0, RSZ_REFUSED, 4);
    wait_frames(0, 3);
    if (slots_target[0] != SLOTS_W'(low) || slots_q[0] != {SLOTS_W'(low), 8'h00})
      fail($sformatf("the refused commit shows a target of %0d slots", slots_target[0]));
    exact_ramp(0, high, 256, 0);
    exact_ramp(0, high - 2, 96, 2);
    exact_ramp(0, 3, 200, 0);
  endtask

  // A request of end 0 that end 1 must refuse, with its reason
  task automatic expect_nack(input logic [MAX_PATHS-1:0] mask, input answer_e want);
    answer_e answer;
    answer = ANSWER_ACCEPT;
    commit(0, 8, mask, 256);
    fork
      expect_result(0, RSZ_NACKED, cfg[0].resize_timeout + 2);
      far_nack(answer);
    join
    if (answer != want) fail($sformatf("NACK %s, expected %s", answer.name(), want.name()));
    wait_frames(0, 8);
  endtask

  // The far end judges only the paths that a request adds
  task automatic run_judge_added();
    logic        [MAX_PATHS-1:0] two;
    int unsigned                 last;
    two  = path(0) | path(1);
    last = NUM_PATHS - 1;
    bring_up(0, 4, two, 256);
    bring_up(1, 4, two, 256);
    wait_hold(0);
    wait_frames(0, 6);
    if (rx_members[1] != NUM_PATHS'(two)) fail("the far end's receive members are not the mask");

    // A staying member out of lock and window does not stop a growth
    locked[1][1]    = 1'b0;
    in_window[1][1] = 1'b0;
    commit(0, 8, two | path(2), 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);

    // Nor the removal of that member
    commit(0, 6, path(0) | path(2), 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);

    // A locked path in its window that the far end does not hunt is refused
    cfg[1].rx_path_enable = BUILT & ~path(last);
    expect_nack(path(0) | path(2) | path(last), ANSWER_NOT_LOCK);
    cfg[1].rx_path_enable = BUILT;
    commit(0, 8, path(0) | path(2) | path(last), 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);

    // An added path out of lock or out of its window is still refused
    expect_nack(path(0) | path(1) | path(2) | path(last), ANSWER_NOT_LOCK);
    locked[1][1] = 1'b1;
    expect_nack(path(0) | path(1) | path(2) | path(last), ANSWER_WINDOW);
  endtask

  // A ramp across the sequence wrap
  task automatic run_seq_wrap();
    seq_start[0] = 16'hFFFF - 16'(2 * cfg[0].resize_timeout + GIVE_UP_EXTRA + 14);
    reset_tx(0, 3);
    bring_up(0, 2, path(0), 256);
    bring_up(1, 2, path(0), 256);
    wait_hold(0);
    commit(0, 10, path(0) | path(1), 64);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    if (!(frame_seq[0] < 16'h0100)) fail("the ramp did not cross the wrap");
    commit(0, 3, path(1), 100);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
  endtask

  // One slot per frame: refused at r = 0.6, taken at r = 0.8715, and the
  // limit itself, 25 x 256 x T_f <= (64 - 8) x 288 x 256, at T_f = 645 and 646
  task automatic run_dr8_slope();
    longint limit;
    limit = longint'(cfg[0].cm_step_max - 8) * 288 * 256;
    period[0] = 853;
    period[1] = 853;
    latency[0] = 1200;
    latency[1] = 1200;
    watchdog_cycles = 6_000_000;
    bring_up(0, 8, path(0) | path(1), 128);
    bring_up(1, 8, path(0) | path(1), 128);
    wait_hold(0);
    if (!(25 * 256 * 853 > limit)) fail("the test period would pass the slope check");
    commit(0, 16, path(0) | path(1), 256);
    expect_result(0, RSZ_REFUSED, 4);
    $display("r = 0.6: step %0.2f entities per frame, refused", 25.0 * 853 / 288);

    period[0] = 646;
    wait_frames(0, 3);
    if (!(25 * 256 * 646 > limit) || !(25 * 256 * 645 <= limit)) fail("the limit is not at 645");
    commit(0, 16, path(0) | path(1), 256);
    expect_result(0, RSZ_REFUSED, 4);
    period[0] = 645;
    wait_frames(0, 3);
    commit(0, 16, path(0) | path(1), 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);

    period[0] = 588;
    wait_frames(0, 3);
    if (!(25 * 256 * 588 <= limit)) fail("the test period would fail the slope check");
    commit(0, 20, path(0) | path(1), 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    $display("r = 0.8715: step %0.2f entities per frame, ramp done", 25.0 * 588 / 288);
  endtask

  // Each refusal at commit, and the capacity limit itself
  task automatic run_limits();
    logic [MAX_PATHS-1:0] two;
    two = path(0) | path(1);
    bring_up(0, 4, path(0), 256);
    bring_up(1, 4, path(0), 256);
    wait_hold(0);
    // 16 x slots against members x 168
    commit(0, popcount8(two) * 168 / 16 + 1, two, 256);
    expect_result(0, RSZ_REFUSED, 4);
    commit(0, 4, two, 0);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    commit(0, 5, two, 0);
    expect_result(0, RSZ_REFUSED, 4);
    commit(0, 5, two, 257);
    expect_result(0, RSZ_REFUSED, 4);
    commit(0, MAX_SLOTS + 1, two, 256);
    expect_result(0, RSZ_REFUSED, 4);
    commit(0, 5, '0, 256);
    expect_result(0, RSZ_REFUSED, 4);
    cfg[0].tx_path_enable = BUILT & ~path(NUM_PATHS - 1);
    commit(0, 5, two | path(NUM_PATHS - 1), 256);
    expect_result(0, RSZ_REFUSED, 4);
    cfg[0].tx_path_enable = BUILT;
    if (NUM_PATHS < MAX_PATHS) begin
      commit(0, 5, two | (MAX_PATHS'(1) << NUM_PATHS), 256);
      expect_result(0, RSZ_REFUSED, 4);
    end
    if (mask_old[0] != two || slots_q[0] != 16'h0400) fail("a refusal changed the configuration");
    commit(0, popcount8(two) * 168 / 16, two, 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
  endtask

  // Model case: the far end loses its record in a receive reset after its
  // ACK, answers a late REQ copy with NACK, and the requester keeps the ACK
  task automatic run_rsp_reset();
    int unsigned p;
    bit nack_seen;
    p = NUM_PATHS - 1;
    latency[0] = 5 * period[0];
    latency[1] = 5 * period[1];
    bring_up(0, 4, path(0), 256);
    bring_up(1, 4, path(0), 256);
    wait_hold(0);
    commit(0, 8, path(0) | path(p), 256);
    while (!switch_armed[0]) @(posedge clk);
    locked[1][p] = 1'b0;
    reset_rx(1, 2);
    nack_seen = 1'b0;
    fork
      expect_result(0, RSZ_DONE, open_bound[0] + 2);
      while (status[0].busy) begin
        @(posedge clk);
        if (rx_frame[0] && rx_rsp_ok[0] && is_nack(rx_rsp_msg[0])) nack_seen = 1'b1;
      end
    join
    if (!nack_seen) fail("no late NACK reached the requester");
    if (mask_old[0] != (path(0) | path(p))) fail("the path was not added");
    locked[1][p] = 1'b1;
  endtask

  // Model case: request copies lost from the far end's ACK until just before
  // S, longer than the timeout; the far end keeps its record and knows S
  // when frame S arrives
  task automatic run_loss_run();
    logic [SEQ_W-1:0] s;
    cfg[0].resize_timeout = 16'd10;
    cfg[0].switch_lead = 4'd8;
    latency[0] = 3 * period[0];
    latency[1] = 3 * period[1];
    bring_up(0, 4, path(0), 256);
    bring_up(1, 4, path(0), 256);
    wait_hold(0);
    commit(0, 9, path(0) | path(1), 256);
    while (!status[1].far_busy) @(posedge clk);
    drop_req_lo[0] = delivered_seq[0] + 1;
    drop_req_hi[0] = 32'hFFFF;
    while (!switch_armed[0]) @(posedge clk);
    s = switch_seq[0];
    drop_req_hi[0] = int'(s) - 2;
    if (int'(s) - 2 - drop_req_lo[0] < int'(cfg[0].resize_timeout))
      fail("the loss run is not longer than the timeout");
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    wait_frames(0, 6);
    if (!far_known[1] || far_seq[1] != s) fail("the far end does not know S");
    drop_req_lo[0] = -1;
    drop_req_hi[0] = -1;
  endtask

  // Model case: a transmit reset while the far end repeats its ACK. Requests
  // are refused during the hold-off; after it, the same transaction number
  // and target get a fresh answer (NACK), not the stale ACK.
  task automatic run_tx_reset_stale();
    int unsigned p;
    int unsigned stale;
    logic [MAX_PATHS-1:0] target;
    p = NUM_PATHS - 1;
    target = path(0) | path(p);
    bring_up(0, 4, path(0), 256);
    bring_up(1, 4, path(0), 256);
    wait_hold(0);
    drop_rsp[1] = 1'b1;
    commit(0, 8, target, 256);
    while (!(status[1].far_busy && is_ack(rsp_msg[1]))) @(posedge clk);
    wait_frames(0, 2);
    drop_req_lo[0] = 0;
    drop_req_hi[0] = 32'hFFFF;
    reset_tx(0, 3);
    drop_rsp[1] = 1'b0;
    locked[1][p] = 1'b0;
    stale = 0;
    fork
      begin
        bring_up(0, 4, path(0), 256);
        commit(0, 8, target, 256);
        expect_result(0, RSZ_REFUSED, 2);
        wait_hold(0);
        drop_req_lo[0] = -1;
        drop_req_hi[0] = -1;
        commit(0, 8, target, 256);
        expect_result(0, RSZ_NACKED, cfg[0].resize_timeout + 2);
      end
      while (status[0].result != RSZ_NACKED) begin
        @(posedge clk);
        if (rx_frame[0] && rx_rsp_ok[0] && is_ack(rx_rsp_msg[0]) && rx_rsp_msg[0].txn == 4'd1)
          stale++;
      end
    join
    if (stale == 0) fail("no stale ACK reached the requester after its reset");
    $display("%0d stale ACKs after the transmit reset were not taken", stale);
    locked[1][p] = 1'b1;
  endtask

  // Model case: answers that come after the timeout are not taken by the
  // next transaction for the same target, first a NACK, then an ACK
  task automatic run_stale_answer();
    int unsigned p;
    int unsigned late_nack;
    int unsigned late_ack;
    logic [MAX_PATHS-1:0] target;
    p = NUM_PATHS - 1;
    target = path(0) | path(p);
    bring_up(0, 4, path(0), 256);
    bring_up(1, 4, path(0), 256);
    wait_hold(0);
    latency[1] = (cfg[0].resize_timeout + 6) * period[1];
    late_nack  = 0;
    late_ack   = 0;
    fork
      begin
        locked[1][p] = 1'b0;
        commit(0, 8, target, 256);
        expect_result(0, RSZ_TIMEOUT, cfg[0].resize_timeout + 2);
        locked[1][p] = 1'b1;
        commit(0, 8, target, 256);
        expect_result(0, RSZ_TIMEOUT, cfg[0].resize_timeout + 2);
        locked[1][p] = 1'b0;
        commit(0, 8, target, 256);
        expect_result(0, RSZ_TIMEOUT, cfg[0].resize_timeout + 2);
      end
      forever begin
        @(posedge clk);
        if (status[0].busy && rx_frame[0] && rx_rsp_ok[0] && rx_rsp_msg[0].txn != req_msg[0].txn) begin
          if (is_nack(rx_rsp_msg[0]) && rx_rsp_msg[0].arg == {1'b0, 7'd8, target}) late_nack++;
          if (is_ack(rx_rsp_msg[0]) && rx_rsp_msg[0].arg == {1'b0, 7'd8, target})
            late_ack++;
        end
      end
    join_any
    disable fork;
    if (late_nack == 0 || late_ack == 0)
      fail($sformatf("late answers: %0d NACK, %0d ACK; both are needed", late_nack, late_ack));
    latency[1]   = 150;
    locked[1][p] = 1'b1;
    wait_frames(0, cfg[0].resize_timeout + 8);
    commit(0, 8, target, 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
  endtask

  // Model case: after the transaction numbers wrap with every request lost,
  // an ABORT meets the far end's record of an older SWITCH with the same
  // number, and is ignored
  task automatic run_wrap_record();
    logic [SEQ_W-1:0] s;
    logic [      3:0] txn;
    bring_up(0, 4, path(0), 256);
    bring_up(1, 4, path(0), 256);
    wait_hold(0);
    commit(0, 6, path(0), 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    wait_frames(0, 6);
    if (!far_known[1]) fail("the far end does not know the first switch");
    s = far_seq[1];
    txn = far_txn[1];
    drop_req_lo[0] = 0;
    drop_req_hi[0] = 32'hFFFF;
    for (int n = 0; n < 16; n++) begin
      commit(0, (n % 2 == 0) ? 7 : 8, path(0), 256);
      expect_result(0, RSZ_TIMEOUT, cfg[0].resize_timeout + 2);
    end
    if (req_msg[0].mtype != MSG_ABORT || req_msg[0].txn != txn)
      fail("the transaction number did not come round");
    // Request copies still in flight are lost too
    wait_frames(0, 4);
    drop_req_lo[0] = -1;
    drop_req_hi[0] = -1;
    wait_frames(0, 8);
    if (!far_known[1] || far_seq[1] != s || far_txn[1] != txn || status[1].far_busy)
      fail("the far end changed its record on an ABORT of a newer transaction");
    commit(0, 9, path(0), 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
  endtask

  // Both directions at once
  task automatic run_both();
    bring_up(0, 4, path(0), 256);
    bring_up(1, 6, path(0) | path(1), 256);
    wait_hold(0);
    wait_hold(1);
    for (int e = 0; e < 2; e++) begin
      loss_permille[e]    = 30;
      corrupt_permille[e] = 60;
    end
    fork
      commit(0, 14, path(0) | path(1), 128);
      commit(1, 3, path(1), 200);
    join
    fork
      expect_result(0, RSZ_DONE, open_bound[0] + 2);
      expect_result(1, RSZ_DONE, open_bound[1] + 2);
    join
  endtask

  // Resets in mid-reconfiguration, and a commit in the first cycle after one
  task automatic run_reset_mid();
    bring_up(0, 4, path(0), 256);
    bring_up(1, 4, path(0), 256);
    wait_hold(0);
    commit(0, 12, path(0) | path(1), 16);
    while (!(status[0].busy && slots_q[0] > 16'h0480)) @(posedge clk);
    @(negedge clk);
    tx_rst_n[0] = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (slots_q[0] != 0 || mask_old[0] != 0 || status[0].busy || switch_armed[0] ||
        status[0].result != RSZ_IDLE || req_msg[0].mtype != MSG_NONE)
      fail("the transmit reset left requester state behind");
    tx_rst_n[0]       = 1'b1;
    agreed_slots[0]   = '0;
    agreed_mask[0]    = '0;
    agreed_par[0]     = '0;
    open[0]           = 1'b0;
    switch_at[0]      = -1;
    // Commit in the first cycle out of reset
    cfg[0].slots      = SLOTS_W'(5);
    cfg[0].tx_members = path(0);
    cfg[0].slope      = SLOPE_W'(256);
    cmd[0].commit     = 1'b1;
    want_slots[0]     = 5;
    want_mask[0]      = path(0);
    want_par[0]       = '0;
    want_slope[0]     = 256;
    @(negedge clk);
    cmd[0].commit = 1'b0;
    if (!status[0].busy) fail("the commit in the first cycle after the reset was not seen");
    while (status[0].busy) begin
      @(posedge clk);
      if (frames[0] > 2 * lead_of(0) + 10) fail("the bring-up after the reset did not end");
    end
    if (status[0].result != RSZ_DONE || mask_old[0] != path(0) || slots_q[0] != 16'h0500)
      fail("the bring-up after the reset did not land");
    agreed_slots[0] = 5;
    agreed_mask[0]  = path(0);

    // Receive reset of the far end in the middle of a request
    wait_hold(0);
    commit(0, 9, path(0) | path(1), 256);
    while (!status[1].far_busy) @(posedge clk);
    @(negedge clk);
    rx_rst_n[1] = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (status[1].far_busy || rsp_msg[1].mtype != MSG_NONE)
      fail("the receive reset left responder state behind");
    rx_rst_n[1] = 1'b1;
    while (status[0].busy) @(posedge clk);
    // The result pulse is taken at this edge, so it is read after it
    @(negedge clk);
    if (!(last_result[0] inside {RSZ_DONE, RSZ_TIMEOUT}))
      fail($sformatf("result %s after the far reset", last_result[0].name()));
  endtask

  // ---------------------------------------------------------------------
  // Parity scenarios
  // ---------------------------------------------------------------------
  // Waits for the next result of end e and returns it
  task automatic next_result(input int e, input int unsigned max_frames,
                             output rsz_result_e result);
    int unsigned seen;
    int unsigned start;
    seen  = results[e];
    start = frames[e];
    while (results[e] == seen) begin
      @(posedge clk);
      if (frames[e] - start > max_frames)
        fail($sformatf("end %0d: no result within %0d frames", e, max_frames));
    end
    result = last_result[e];
  endtask

  // A target that the far end takes: committed again after a timeout, since
  // the channel may lose every copy of an answer
  task automatic commit_until_done(input int e, input int unsigned slots,
                                   input logic [MAX_PATHS-1:0] mask, input par_t par);
    rsz_result_e result;
    for (int attempt = 0; attempt < 6; attempt++) begin
      cfg[e].tx_parity = par;
      // The first three request copies of the attempt are lost
      drop_req_lo[e]   = int'(frame_seq[e]) + 1;
      drop_req_hi[e]   = int'(frame_seq[e]) + 3;
      commit(e, slots, mask, 256);
      next_result(e, open_bound[e] + 2, result);
      drop_req_lo[e] = -1;
      drop_req_hi[e] = -1;
      if (result == RSZ_DONE) return;
      if (result != RSZ_TIMEOUT) fail($sformatf("end %0d: result %s", e, result.name()));
      wait_frames(e, 2);
    end
    fail($sformatf("end %0d: six attempts timed out", e));
  endtask

  // The far end's receive parity follows the JC of the frames it receives
  task automatic expect_far_parity(input int e);
    wait_frames(e, lead_of(e) + 6);
    if (rx_parity[1-e] != par_old[e])
      fail($sformatf(
           "end %0d receives parity %h, end %0d sends %h", 1 - e, rx_parity[1-e], e, par_old[e]));
    checks = checks + 1;
  endtask

  // A parity add, a slot resize and a path add with parity in force, a move
  // and a removal of the parity, over a lossy channel
  task automatic run_parity();
    logic [MAX_PATHS-1:0] two;
    if (NUM_PATHS < 4) fail("the parity run needs four paths");
    two = path(0) | path(1);
    bring_up(0, 8, two, 256);
    bring_up(1, 8, two, 256);
    wait_hold(0);
    for (int e = 0; e < 2; e++) begin
      loss_permille[e]    = 100;
      corrupt_permille[e] = 100;
    end
    model_commits = 1'b1;

    commit_until_done(0, 8, two, parity(2));
    expect_far_parity(0);
    commit_until_done(0, 12, two, parity(2));
    expect_far_parity(0);
    commit_until_done(0, 12, two, parity(3));
    expect_far_parity(0);
    commit_until_done(0, 16, two | path(2), parity(3));
    expect_far_parity(0);
    commit_until_done(0, 16, two | path(2), '0);
    expect_far_parity(0);
    commit_until_done(0, 16, two | path(2), parity(3));
    commit_until_done(0, 8, two, parity(3));
    expect_far_parity(0);
    if (mask_old[0] != two || par_old[0] != parity(3)) fail("the last removal did not land");
  endtask

  // A slot resize committed while a parity add is open is refused, and the
  // add runs on
  task automatic run_parity_busy();
    logic [MAX_PATHS-1:0] two;
    two = path(0) | path(1);
    bring_up(0, 8, two, 256);
    bring_up(1, 8, two, 256);
    wait_hold(0);
    model_commits = 1'b1;
    cfg[0].tx_parity = parity(NUM_PATHS - 1);
    commit(0, 8, two, 256);
    wait_frames(0, 1);
    if (!status[0].busy || req_msg[0].mtype != MSG_PREQ) fail("no PREQ open");
    commit(0, 12, two, 256);
    expect_result(0, RSZ_REFUSED, 2);
    if (!status[0].busy) fail("the refusal ended the parity add");
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    if (par_old[0] != parity(NUM_PATHS - 1) || slots_q[0] != 16'h0800)
      fail("the parity add did not land");
    commit(0, 12, two, 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    if (par_old[0] != parity(NUM_PATHS - 1)) fail("the slot resize lost the parity");
  endtask

  // Commits one target and expects what the rules give for it
  task automatic commit_judged(input int e, input int unsigned slots,
                               input logic [MAX_PATHS-1:0] mask, input par_t par);
    bit taken;
    cfg[e].tx_parity = par;
    taken = commit_taken(e, slots, mask, par, 256);
    commit(e, slots, mask, 256);
    expect_result(e, taken ? RSZ_DONE : RSZ_REFUSED, open_bound[e] + 2);
    if (!taken && (mask_old[e] != agreed_mask[e] || par_old[e] != agreed_par[e]))
      fail("a refusal changed the configuration");
  endtask

  // Every parity refusal at commit, and the parity fields that are taken
  task automatic run_parity_limits();
    logic [MAX_PATHS-1:0] base;
    int unsigned taken;
    int unsigned last;
    last = NUM_PATHS - 1;
    base = (NUM_PATHS > 2) ? path(0) | path(1) : path(0);
    bring_up(0, 4, base, 256);
    bring_up(1, 4, base, 256);
    wait_hold(0);
    model_commits = 1'b1;

    // Each parity path with the slots and members in force, then back
    taken = 0;
    for (int p = 0; p < MAX_PATHS; p++) begin
      commit_judged(0, 4, base, parity(p));
      if (par_old[0] == parity(p)) begin
        taken++;
        commit_judged(0, 4, base, '0);
      end
    end
    if (taken != ((NUM_PATHS > 2) ? NUM_PATHS - 2 : NUM_PATHS - 1))
      fail($sformatf("%0d parity paths taken", taken));

    // A parity path that is not enabled, and one on a member
    cfg[0].tx_path_enable = BUILT & ~path(last);
    commit_judged(0, 4, base, parity(last));
    cfg[0].tx_path_enable = BUILT;
    commit_judged(0, 4, base, parity(0));

    // Parity with a slot or member change, or with no members at all
    commit_judged(0, 5, base, parity(last));
    if (NUM_PATHS > 2) commit_judged(0, 4, base | path(2), parity(last));
    commit_judged(0, 0, '0, parity(last));
    commit_judged(0, 5, base, '0);

    // A slot change and a member change with parity in force keep it
    if (NUM_PATHS > 2) begin
      commit_judged(0, 5, base, parity(last));
      commit_judged(0, 6, base, parity(last));
      commit_judged(0, 6, base | path(last), parity(last));
      commit_judged(0, 6, base | path(2), parity(last));
      if (par_old[0] != parity(last)) fail("parity lost on a change of slots or members");
    end
  endtask

  // Bring-up with parity: refused on a member, a disabled path or no
  // member, then taken with the slots and members, without a message
  task automatic run_parity_bringup();
    logic [MAX_PATHS-1:0] two;
    int unsigned last;
    last = NUM_PATHS - 1;
    two = path(0) | path(1);
    model_commits = 1'b1;
    commit_judged(0, 6, two, parity(0));
    cfg[0].tx_path_enable = BUILT & ~path(last);
    commit_judged(0, 6, two, parity(last));
    cfg[0].tx_path_enable = BUILT;
    commit_judged(0, 6, '0, parity(last));
    if (status[0].result != RSZ_REFUSED || mask_old[0] != '0 || par_old[0] != '0)
      fail("a refused bring-up started the container");
    if (NUM_PATHS < 4) return;

    fork
      begin
        cfg[0].tx_parity = parity(last);
        bring_up(0, 6, two, 96);
      end
      begin
        cfg[1].tx_parity = parity(2);
        bring_up(1, 5, path(0), 256);
      end
      begin
        repeat (1500) begin
          @(posedge clk);
          if (req_msg[0].mtype != MSG_NONE || req_msg[1].mtype != MSG_NONE)
            fail("a message was sent during the bring-up");
        end
      end
    join
    expect_far_parity(0);
    expect_far_parity(1);
    wait_hold(0);
    commit_judged(0, 6, two, parity(2));
    expect_far_parity(0);
  endtask

  // Requests of end 0 that end 1 answers, with the answer from the rules
  task automatic commit_answered(input logic [MAX_PATHS-1:0] mask, input par_t par);
    msg_t    m;
    answer_e want;
    answer_e answer;
    m = '0;
    if (par_norm(par) != agreed_par[0]) begin
      m.mtype = MSG_PREQ;
      m.arg   = {par_norm(par), agreed_mask[0]};
    end else begin
      m.mtype = MSG_REQ;
      m.arg   = {1'b0, agreed_slots[0], mask};
    end
    want = judge(m, rx_members[1], rx_parity[1], cfg[1].rx_path_enable, locked[1], in_window[1]);
    cfg[0].tx_parity = par;
    commit(0, agreed_slots[0], mask, 256);
    if (want == ANSWER_ACCEPT) begin
      expect_result(0, RSZ_DONE, open_bound[0] + 2);
      return;
    end
    answer = ANSWER_ACCEPT;
    fork
      expect_result(0, RSZ_NACKED, cfg[0].resize_timeout + 2);
      far_nack(answer);
    join
    if (answer != want) fail($sformatf("NACK %s, expected %s", answer.name(), want.name()));
    wait_frames(0, 8);
  endtask

  // A forged request from end 0, answered by end 1 as the rules give
  int unsigned forge_txn;
  int unsigned answers[4];

  task automatic forge_check(input msg_t m);
    answer_e     want;
    int unsigned start;
    want = judge(m, rx_members[1], rx_parity[1], cfg[1].rx_path_enable, locked[1], in_window[1]);
    @(negedge clk);
    forge_msg[0] = m;
    forge_on[0] = 1'b1;
    start = frames[0];
    while (!(status[1].far_busy && far_txn[1] == m.txn && far_arg[1] == m.arg)) begin
      @(posedge clk);
      if (frames[0] - start > 12) fail($sformatf("no answer to %s %h", m.mtype.name(), m.arg));
    end
    if (rsp_msg[1].mtype != msg_answer_type(m.mtype == MSG_PREQ, want) ||
        rsp_msg[1].txn != m.txn || rsp_msg[1].arg != m.arg)
      fail($sformatf(
           "%s %h on members %h, parity %h, locked %h, window %h: answer %s %h, expected %s",
           m.mtype.name(),
           m.arg,
           rx_members[1],
           rx_parity[1],
           locked[1],
           in_window[1],
           rsp_msg[1].mtype.name(),
           rsp_msg[1].arg,
           want.name()
           ));
    answers[want]++;
    checks = checks + 1;
  endtask

  function automatic msg_t forged(input msg_type_e kind, input logic [7:0] high,
                                  input logic [MAX_PATHS-1:0] mask);
    msg_t m;
    m.mtype   = kind;
    m.txn     = 4'(forge_txn);
    m.arg     = {high, mask};
    forge_txn = forge_txn + 1;
    return m;
  endfunction

  // Far-end answers to PREQ: NACKs for an added parity path that is not
  // hunted, not locked or out of window, ACK for a removal whatever its
  // path, then forged requests that our requester never sends
  task automatic run_parity_nack();
    logic [MAX_PATHS-1:0] two;
    int unsigned last;
    par_t bad_rsv;
    two  = path(0) | path(1);
    last = NUM_PATHS - 1;
    bring_up(0, 8, two, 256);
    bring_up(1, 8, two, 256);
    wait_hold(0);
    model_commits = 1'b1;

    locked[1][2]  = 1'b0;
    commit_answered(two, parity(2));
    locked[1][2] = 1'b1;
    cfg[1].rx_path_enable = BUILT & ~path(2);
    commit_answered(two, parity(2));
    cfg[1].rx_path_enable = BUILT;
    in_window[1][2] = 1'b0;
    commit_answered(two, parity(2));
    in_window[1][2] = 1'b1;
    commit_answered(two, parity(2));
    expect_far_parity(0);
    in_window[1][last] = 1'b0;
    commit_answered(two, parity(last));
    in_window[1][last] = 1'b1;
    locked[1][2] = 1'b0;
    in_window[1][2] = 1'b0;
    commit_answered(two, '0);
    if (par_old[0] != '0) fail("the parity removal did not land");
    locked[1]     = '1;
    in_window[1]  = '1;

    // Forged requests on a receive side that the test sets
    hold_rx[1]    = 1'b1;
    rx_members[1] = NUM_PATHS'(two);
    rx_parity[1]  = '0;
    forge_txn     = 1;
    bad_rsv       = parity(2);
    bad_rsv.rsv   = 4'b0100;
    forge_check(forged(MSG_PREQ, bad_rsv, two));
    forge_check(forged(MSG_PREQ, parity(2), two | 8'h80));
    forge_check(forged(MSG_PREQ, parity(NUM_PATHS % 8), two));
    forge_check(forged(MSG_PREQ, parity(1), two));
    forge_check(forged(MSG_PREQ, parity(2), '0));
    forge_check(forged(MSG_PREQ, '0, '0));
    locked[1][2] = 1'b0;
    forge_check(forged(MSG_PREQ, parity(2), two));
    rx_parity[1] = parity(2);
    forge_check(forged(MSG_PREQ, parity(2), two));
    forge_check(forged(MSG_PREQ, '0, two));
    forge_check(forged(MSG_REQ, 8'd8, two | path(2)));
    forge_check(forged(MSG_REQ, 8'd8, two | path(3)));
    locked[1][2] = 1'b1;
    if (answers[ANSWER_BAD_REQ] < 5) fail("the forged requests were not refused");

    // Random requests against random receive states
    for (int n = 0; n < 400; n++) begin
      logic [7:0] high;
      logic [MAX_PATHS-1:0] mask;
      msg_type_e kind;
      rx_members[1] = NUM_PATHS'($urandom);
      rx_parity[1] = chance(600) ? parity($urandom % NUM_PATHS) : '0;
      locked[1] = NUM_PATHS'($urandom) | NUM_PATHS'($urandom);
      in_window[1] = NUM_PATHS'($urandom) | NUM_PATHS'($urandom);
      cfg[1].rx_path_enable = BUILT & (MAX_PATHS'($urandom) | MAX_PATHS'($urandom));
      mask = MAX_PATHS'($urandom) & (chance(900) ? BUILT : '1);
      if (chance(100)) mask = '0;
      kind = chance(500) ? MSG_PREQ : MSG_REQ;
      if (kind == MSG_PREQ) begin
        high = chance(850) ? parity($urandom % (chance(900) ? NUM_PATHS : 8)) : '0;
        if (chance(80)) high[6:3] = 4'($urandom);
      end else begin
        high = 8'($urandom % (MAX_SLOTS + 3));
      end
      forge_check(forged(kind, high, mask));
    end
    $display("answers: %0d ACK, %0d NOT_LOCK, %0d WINDOW, %0d BAD_REQ", answers[ANSWER_ACCEPT],
             answers[ANSWER_NOT_LOCK], answers[ANSWER_WINDOW], answers[ANSWER_BAD_REQ]);
    if (answers[ANSWER_ACCEPT] == 0 || answers[ANSWER_NOT_LOCK] == 0 || answers[ANSWER_WINDOW] == 0)
      fail("the random requests missed an answer");
  endtask

  `include "resize_auto_scenarios.svh"

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------
  initial begin
    int unsigned count;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "resize";
    if (!$value$plusargs("mode=%s", mode)) mode = "basic";
    if (!$value$plusargs("count=%d", count)) count = 60;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400_000;
    strict_agreement = 1'b1;
    model_commits = 1'b0;
    for (int r = 0; r < 4; r++) answers[r] = 0;

    cycle  = 0;
    checks = 0;
    fraction_total = 0;
    for (int e = 0; e < 2; e++) begin
      tx_rst_n[e]           = 1'b0;
      rx_rst_n[e]           = 1'b0;
      cfg[e]                = '0;
      cfg[e].slope          = SLOPE_W'(256);
      cfg[e].tx_path_enable = BUILT;
      cfg[e].rx_path_enable = BUILT;
      cfg[e].slots_per_path = SLOTS_PER_PATH_W'(168);
      cfg[e].cm_step_max    = 12'd64;
      cfg[e].resize_timeout = 16'd12;
      cfg[e].switch_lead    = 4'd3;
      cmd[e]                = '0;
      period[e]             = (e == 0) ? 64 : 67;
      latency[e]            = 150;
      loss_permille[e]      = 0;
      corrupt_permille[e]   = 0;
      ticking[e]            = 1'b1;
      drop_req_lo[e]        = -1;
      drop_req_hi[e]        = -1;
      drop_rsp[e]           = 1'b0;
      seq_start[e]          = '0;
      delivered_seq[e]      = -1;
      locked[e]             = '1;
      in_window[e]          = '1;
      rx_members[e]         = '0;
      rx_parity[e]          = '0;
      forge_on[e]           = 1'b0;
      forge_msg[e]          = '0;
      hold_rx[e]            = 1'b0;
      rep_of[e]             = '0;
      rx_report[e]          = '0;
      rx_report_ok[e]       = 1'b0;
      dark[e]               = '0;
      far_aligned[e]        = 1'b1;
      judging_paused[e]     = 1'b0;
      span_judged[e]        = 0;
      span_bad[e]           = BUILT;
      report_corrupt_permille[e] = 0;
      judged[e]             = 0;
      predictions[e]        = 0;
      fraction_misses[e]    = 0;
      dark_frames[e]        = -1;
      model_on[e]           = 1'b0;
      traj_on[e]            = 1'b0;
      agreed_slots[e]       = '0;
      agreed_frac[e]        = '0;
      pre_seen[e]           = 1'b0;
      stop_fixed[e]         = 1'b0;
      last_pre_kind[e]      = PREEMPT_NONE;
      takeovers[e]          = 0;
      held_aborts[e]        = 0;
      give_ups[e]           = 0;
      held_refusals[e]      = 0;
      last_pre_sw[e]        = 1'b0;
      auto_open_tb[e]       = 1'b0;
      agreed_mask[e]        = '0;
      agreed_par[e]         = '0;
      want_par[e]           = '0;
      want_slope[e]         = '0;
      open[e]               = 1'b0;
      results[e]            = 0;
      for (int r = 0; r < 8; r++) outcome_count[e][r] = 0;
      loss_run[e]  = 0;
      gap[e]       = 1'b0;
      switch_at[e] = -1;
      for (int t = 0; t < 16; t++) begin
        named[e][t]   = 1'b0;
        aborted[e][t] = 1'b0;
      end
    end
    wait_cycles(4);
    @(negedge clk);
    for (int e = 0; e < 2; e++) begin
      tx_rst_n[e] = 1'b1;
      rx_rst_n[e] = 1'b1;
    end

    case (mode)
      "basic": run_basic();
      "bringup": run_bringup();
      "timeout": run_timeout();
      "nack_lock": run_nack(1'b0);
      "nack_window": run_nack(1'b1);
      "busy": run_busy();
      "limits": run_limits();
      "seq_wrap": run_seq_wrap();
      "dr8_slope": run_dr8_slope();
      "rsp_reset": run_rsp_reset();
      "loss_run": run_loss_run();
      "tx_reset_stale": run_tx_reset_stale();
      "stale_answer": run_stale_answer();
      "wrap_record": run_wrap_record();
      "both": run_both();
      "reset_mid": run_reset_mid();
      "ramp_exact": run_ramp_exact();
      "judge_added": run_judge_added();
      "parity": run_parity();
      "parity_busy": run_parity_busy();
      "parity_limits": run_parity_limits();
      "parity_bringup": run_parity_bringup();
      "parity_nack": run_parity_nack();
      "random": begin
        int unsigned loss;
        int unsigned corrupt;
        if (!$value$plusargs("loss=%d", loss)) loss = 50;
        if (!$value$plusargs("corrupt=%d", corrupt)) corrupt = 100;
        for (int e = 0; e < 2; e++) begin
          loss_permille[e]    = loss;
          corrupt_permille[e] = corrupt;
        end
        strict_agreement = 1'b1;
        run_random(count);
      end
      default: run_auto(mode);
    endcase

    wait_frames(0, 4);
    if (checks == 0) fail("nothing was checked");
    $display("%0d checks in %0d cycles, %0d and %0d slot predictions of the justification control met, %0d missed by a stop on a fraction",
             checks, cycle, predictions[0], predictions[1], fraction_total);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

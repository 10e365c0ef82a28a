// Time-of-day transfer at the top: the checker against the model and the true times, and the tests

  localparam longint TOD_LSB_PER_SEC = TOD_NS_PER_SEC * TOD_LSB_PER_NS;
  localparam longint TOD_REST_UNITS = 64'd9_000_000_000;
  localparam real    TOD_CYCLE_LSB = 65536.0 * 20.0 / 9.0;
  localparam int unsigned TOD_JOB_CYCLES = 256;

  // T-3 starts 2 ms inside the range of a measurement. Both ends run far
  // from time zero so that B's time stays valid when it steps 100,000 s back.
  localparam longint TOD_T3_BASE_SEC = 200_000;
  localparam longint TOD_T3_INSIDE = TOD_SEC_RANGE * TOD_LSB_PER_SEC - 2 * 1_000_000 * TOD_LSB_PER_NS;

  // The bring-up's resize timeout of 16 frames is less than twice the round
  // trip of a message over 64-word frames and a 2048-word deskew, so the
  // resize cases go back to the register's reset value.
  localparam int unsigned TOD_RESIZE_TIMEOUT = 256;

  // One completed far message as the checker expects it at this end
  typedef struct {
    logic [15:0]     s;             // the far end's time frame
    longint unsigned cycle;         // its frame 117 at this end's receive port
    longint unsigned deadline;
    tod_outcome_e    outcome;       // the model's
    bit              sure;
    bit              has_candidate; // a sample can be formed from what the ports showed
    tod_result_t     candidate;
    logic [15:0]     forward_seq;
    logic [2:0]      forward_path;  // MK, which must equal K for a sample
    longint unsigned stepped_at;    // first step of this end after the checks, or 0
    bit              seen;
  } tod_pending_t;

  bit              tod_test;
  bit              tod_live;                 // the checker follows the ports
  longint unsigned tod_cycle;
  bl_tlm_tod_tx    tod_tx[SIDES];
  bl_tlm_tod_rx    tod_rx[SIDES];
  tod_pending_t    tod_pending[SIDES][$];
  longint unsigned tod_expected[SIDES][TOD_OUTCOMES];
  longint unsigned tod_unsure[SIDES];
  longint unsigned tod_drops_expected[SIDES];
  longint unsigned tod_drops_unsure[SIDES];
  longint unsigned tod_port_samples[SIDES];
  longint unsigned tod_calm_from[SIDES];      // exchanges that end before this cycle are unsure
  longint unsigned tod_steps[SIDES][$];
  longint unsigned tod_sample_at[SIDES][$];
  tod_result_t     tod_seen[SIDES][$];
  logic [15:0]     tod_seen_seq[SIDES][$];
  bit              tod_have_forward[SIDES];
  logic [15:0]     tod_last_forward[SIDES];
  int              tod_asym[SIDES][MAX_PATHS];
  int              tod_ppb[SIDES];
  int unsigned     tod_path_pref = 0;
  bit              tod_accuracy = 1'b1;      // compare samples with the true times as well
  bit              tod_rx_up[SIDES];         // arrivals stamped while the receive side is locked
  longint unsigned tod_flags_checked[SIDES][2];  // far MS predicted clear and set, and compared
  longint unsigned tod_flags_open[SIDES];        // MS that a step near the window's ends leaves open
  longint unsigned tod_breaks[SIDES];
  longint unsigned tod_breaks_open[SIDES];

  // Figures
  longint          tod_offset_err_max[SIDES];
  longint          tod_delay_err_max[SIDES];
  real             tod_t4_err_max[SIDES];
  real             tod_t4_bound[SIDES];
  real             tod_span_min[SIDES];
  real             tod_span_max[SIDES];
  longint unsigned tod_accuracy_checked[SIDES];
  longint unsigned tod_register_reads;

  bl_tb_tod_source u_tod_src_a (
      .i_clk (clk_a),
      .o_tod (tod_a),
      .o_step(tod_step_a),
      .o_rest(tod_rest_a)
  );

  bl_tb_tod_source u_tod_src_b (
      .i_clk (clk_b),
      .o_tod (tod_b),
      .o_step(tod_step_b),
      .o_rest(tod_rest_b)
  );

  bl_tb_tod_mon #(
      .NAME       ("time A to B"),
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_tod_ab (
      .i_clk_tx  (clk_a),
      .i_tx_valid(tx_valid[SIDE_A]),
      .i_tx_ready(tx_ready[SIDE_A]),
      .i_tx_data (tx_data[SIDE_A]),
      .i_clk_rx  (clk_b),
      .i_rx_valid(rx_valid[SIDE_B]),
      .i_rx_data (rx_data[SIDE_B]),
      .i_tx_tod  (tod_a),
      .i_tx_rest (tod_rest_a),
      .i_rx_tod  (tod_b),
      .i_rx_rest (tod_rest_b)
  );

  bl_tb_tod_mon #(
      .NAME       ("time B to A"),
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_tod_ba (
      .i_clk_tx  (clk_b),
      .i_tx_valid(tx_valid[SIDE_B]),
      .i_tx_ready(tx_ready[SIDE_B]),
      .i_tx_data (tx_data[SIDE_B]),
      .i_clk_rx  (clk_a),
      .i_rx_valid(rx_valid[SIDE_A]),
      .i_rx_data (rx_data[SIDE_A]),
      .i_tx_tod  (tod_b),
      .i_tx_rest (tod_rest_b),
      .i_rx_tod  (tod_a),
      .i_rx_rest (tod_rest_a)
  );

  function automatic bit is_tod_test(string name);
    return name.len() > 8 && name.substr(0, 7) == "top_tod_";
  endfunction

  // -----------------------------------------------------------------------
  // Port records by side
  // -----------------------------------------------------------------------

  // Departure of `sender`'s time frame `seq` with TM
  // The simulator evaluates both arms of ?: and warns about the missing
  // entry of the other side, so these lookups use if and else.
  function automatic bit tod_departure(int sender, logic [15:0] seq, output tod_port_event_t event_out);
    if (sender == SIDE_A) begin
      if (!u_tod_ab.departures.exists(int'(seq))) return 0;
      event_out = u_tod_ab.departures[int'(seq)];
    end else begin
      if (!u_tod_ba.departures.exists(int'(seq))) return 0;
      event_out = u_tod_ba.departures[int'(seq)];
    end
    return 1;
  endfunction

  // Arrival of the far end's time frame `seq` at `receiver`'s port
  function automatic bit tod_arrival(int receiver, logic [15:0] seq, output tod_port_event_t event_out);
    if (receiver == SIDE_B) begin
      if (!u_tod_ab.arrivals.exists(int'(seq))) return 0;
      event_out = u_tod_ab.arrivals[int'(seq)];
    end else begin
      if (!u_tod_ba.arrivals.exists(int'(seq))) return 0;
      event_out = u_tod_ba.arrivals[int'(seq)];
    end
    return 1;
  endfunction

  function automatic bit tod_sent(int sender, logic [15:0] s, output tod_sent_msg_t msg);
    if (sender == SIDE_A) begin
      if (!u_tod_ab.sent.exists(int'(s))) return 0;
      msg = u_tod_ab.sent[int'(s)];
    end else begin
      if (!u_tod_ba.sent.exists(int'(s))) return 0;
      msg = u_tod_ba.sent[int'(s)];
    end
    return 1;
  endfunction

  // Exact difference of two times in LSB: a whole part and a part below one LSB
  function automatic void tod_difference(tod_t a, longint a_rest, tod_t b, longint b_rest, output longint whole,
                                         output real part);
    whole = (longint'(a.sec) - longint'(b.sec)) * TOD_LSB_PER_SEC + (longint'(a.ns) - longint'(b.ns)) * TOD_LSB_PER_NS +
        (longint'(a.frac) - longint'(b.frac));
    part = real'(a_rest - b_rest) / real'(TOD_REST_UNITS);
  endfunction

  function automatic real tod_true(tod_t a, longint a_rest, tod_t b, longint b_rest, longint reference);
    longint whole;
    real part;
    tod_difference(a, a_rest, b, b_rest, whole, part);
    return real'(whole - reference) + part;
  endfunction

  function automatic bit tod_calm(int side, longint unsigned from_cycle);
    return from_cycle >= tod_calm_from[side];
  endfunction

  // Exchanges of `side` in flight calm_until `frames` frames from now are not
  // judged. Exchanges already judged at the port but still in the receiver
  // are in flight as well. Drops are not excused here: those that show no
  // frame 117 at the port come from a jump of the far sequence, which
  // tod_far_break counts.
  function automatic void tod_disturb(int side, int unsigned frames = 0);
    longint unsigned calm_until = tod_cycle + longint'(frames) * frame_cycles;
    if (calm_until > tod_calm_from[side]) tod_calm_from[side] = calm_until;
    for (int i = 0; i < tod_pending[side].size(); i++) tod_pending[side][i].sure = 1'b0;
  endfunction

  // A step of the far end's time at an edge from `first` up to before `last`
  function automatic bit tod_far_stepped(int far, realtime first, realtime last);
    realtime steps[$] = far == SIDE_A ? u_tod_src_a.step_times : u_tod_src_b.step_times;
    foreach (steps[i]) if (steps[i] >= first && steps[i] < last) return 1;
    return 0;
  endfunction

  // Asymmetry of `side`'s path p from the line delays, in LSB of its own time
  function automatic int tod_true_asym(int side, int unsigned p);
    real rate = TOD_CYCLE_LSB * (1.0 + tod_ppb[side] * 1.0e-9);
    longint own = side == SIDE_A ? u_line_ab.delay_cycles[p] : u_line_ba.delay_cycles[p];
    longint far = side == SIDE_A ? u_line_ba.delay_cycles[p] : u_line_ab.delay_cycles[p];
    return int'($rtoi(real'(own - far) * rate + (own >= far ? 0.5 : -0.5)));
  endfunction

  // After a jump of the far sequence, the slower paths of `side`'s receive
  // direction bring old frames for up to the spread of their delays
  function automatic longint unsigned tod_straggle(int side);
    longint unsigned low = '1;
    longint unsigned high = 0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      longint unsigned delay = side == SIDE_B ? u_line_ab.delay_cycles[p] : u_line_ba.delay_cycles[p];
      if (delay < low) low = delay;
      if (delay > high) high = delay;
    end
    return high - low + 2 * frame_cycles;
  endfunction

  function automatic bit tod_load_window(int sender, logic [15:0] s, output realtime opens, output realtime closes);
    if (sender == SIDE_A) begin
      if (!u_tod_ab.load_until.exists(int'(s))) return 0;
      opens = u_tod_ab.load_from[int'(s)];
      closes = u_tod_ab.load_until[int'(s)];
    end else begin
      if (!u_tod_ba.load_until.exists(int'(s))) return 0;
      opens = u_tod_ba.load_from[int'(s)];
      closes = u_tod_ba.load_until[int'(s)];
    end
    return 1;
  endfunction

  // MS of the far end's message of time frame s, from the far end's own
  // steps: set by a step after t2 of the measurement it carries, up to the
  // edge that loaded the message. That edge is not at the pins, so a step
  // that lands within a few cycles of t2 or inside the load window leaves the
  // flag open (-1).
  function automatic int tod_far_step_flag(int side, logic [15:0] s, tod_message_t msg);
    int far = 1 - side;
    tod_port_event_t t2;
    realtime steps[$];
    realtime opens;
    realtime closes;
    realtime margin = 3 * PERIOD;
    int flag = 0;
    if (!msg.meas.valid) return 0;
    if (!tod_arrival(far, msg.meas.seq, t2) || !tod_load_window(far, s, opens, closes)) return -1;

    // A measurement is formed 117 frames after its t2. An arrival later than
    // that belongs to a newer frame of the same number, after a preset.
    if (t2.at + 100.0 * real'(frame_cycles) * PERIOD > closes) return -1;
    steps = far == SIDE_A ? u_tod_src_a.step_times : u_tod_src_b.step_times;
    foreach (steps[i]) begin
      if (steps[i] < t2.at - margin || steps[i] > closes + margin) continue;
      if (steps[i] > t2.at + margin && steps[i] < opens - margin) return 1;
      flag = -1;
    end
    return flag;
  endfunction

  // The far end's MS against its steps. The model then judges the message
  // with the predicted flag, so the outcome at this end does not rest on the
  // flag that the far end sent.
  function automatic tod_message_t tod_check_step_flag(int side, tod_rx_done_t done, tod_message_t msg);
    int predicted = tod_far_step_flag(side, done.seq, msg);
    if (predicted < 0) begin
      tod_flags_open[side]++;
      return msg;
    end
    tod_flags_checked[side][predicted]++;
    if (msg.meas.step != predicted[0])
      fail($sformatf("%s: message of time frame %0d has MS %0d for its measurement of frame %0d, the steps give %0d",
                     side_name(1 - side), done.seq, msg.meas.step, msg.meas.seq, predicted));
    msg.meas.step = predicted[0];
    return msg;
  endfunction

  // The far sequence jumped at the receive port of `side` after frame
  // brk.last. The receiver loses one message there at most: the one it was
  // collecting when the old frames stopped, or one whose frame 2 it took with
  // no path passed just before it realigned. The port does not show which
  // frame the read pointer reached before the realignment, so we count
  // exactly where that frame cannot change the count. Near frame 2 or frame
  // 117, and in fixed-latency mode where the read pointer trails further, one
  // drop stays open.
  //
  // The read pointer can stop well short of the lowest path's last old frame.
  // A path that resumes with the new frames paces it with its lost words
  // counted on, so a later path still writing old frames leads it and stops
  // pacing, and the deskew realigns once no pair has been due for two frame
  // periods. The old rows left unread then span up to the straggle of the
  // direction.
  function automatic void tod_far_break(int side, tod_rx_break_t brk);
    int unsigned lowest = brk.lowest[6:0];
    int unsigned last = brk.last[6:0];
    int unsigned unread = int'((tod_straggle(side) + frame_cycles - 1) / frame_cycles);
    int unsigned reached = lowest >= unread ? lowest - unread : 0;
    if (!tod_rx[side].enabled) return;
    tod_breaks[side]++;
    $display("cycle %0d: %s: far sequence jumps from frame %0d (lowest path at %0d) to %0d", cycle, side_name(side),
             brk.last, brk.lowest, brk.first);
    if (!deskew_fixed && brk.last[15:7] == brk.lowest[15:7]) begin
      if (reached >= 118 && last <= 126) return;
      if (reached >= 3 && last <= 116 && brk.frame2 && brk.unbroken) begin
        if (brk.opened) tod_drops_expected[side]++;
        return;
      end
    end
    tod_drops_unsure[side]++;
    tod_breaks_open[side]++;
  endfunction

  // -----------------------------------------------------------------------
  // Following the ports
  // -----------------------------------------------------------------------

  // What `side` does with the far message of time frame `s`, judged at its
  // frame 117 at the receive port
  function automatic void tod_judge(int side, tod_rx_done_t done);
    int far = 1 - side;
    tod_pending_t entry;
    tod_message_t msg = done.bits;
    tod_sent_msg_t sent;
    tod_port_event_t stamp;
    tod_port_event_t t1;
    bit have_sent = tod_sent(far, done.seq, sent);
    longint unsigned span = 3 * TOD_RECORDS * frame_cycles + 2 * (u_line_ab.max_delay() + u_line_ba.max_delay());
    bit sure = tod_calm(side, done.cycle > span ? done.cycle - span : 0);
    tod_result_t model_sample;

    if (!done.complete) begin
      if (have_sent && sent.bits[231]) begin
        if (sure) tod_drops_expected[side]++;
        else tod_drops_unsure[side]++;
      end
      return;
    end
    if (!msg.valid) return;
    if (tod_crc(msg) != msg.crc) begin
      if (sure) tod_drops_expected[side]++;
      else tod_drops_unsure[side]++;
      return;
    end
    if (!have_sent || sent.bits !== done.bits)
      if (sure) fail($sformatf("%s: message of time frame %0d changed on the line", side_name(side), done.seq));

    // what the far end sent, against its own ports
    if (msg.t1_valid) begin
      if (!tod_departure(far, done.seq, t1) || t1.path != int'(msg.path) || t1.stamp !== msg.t1)
        fail($sformatf("%s: message of time frame %0d names path %0d and t1 %s, the port showed %s", side_name(far),
                       done.seq, msg.path, tod_string(msg.t1),
                       tod_departure(far, done.seq, t1) ? $sformatf("path %0d t1 %s", t1.path, tod_string(t1.stamp)) :
                                                          "no departure"));
    end else if (tod_departure(far, done.seq, t1) && FRAME_WORDS >= 32 && sure) begin
      fail($sformatf("%s: message of time frame %0d has TV clear after TM left on path %0d", side_name(far), done.seq,
                     t1.path));
    end
    if (msg.meas.valid) begin
      tod_port_event_t forward_t1;
      tod_port_event_t forward_t2;
      bit ovr;
      longint m;
      if (!tod_departure(side, msg.meas.seq, forward_t1) || !tod_arrival(far, msg.meas.seq, forward_t2) ||
          forward_t1.path != int'(msg.meas.path)) begin
        if (sure)
          fail($sformatf("%s: message of time frame %0d measures frame %0d on path %0d, which no port showed",
                         side_name(far), done.seq, msg.meas.seq, msg.meas.path));
      end else begin
        m = tod_measure(forward_t2.stamp, forward_t1.stamp, ovr);
        if (m != longint'(msg.meas.m) || ovr != msg.meas.ovr)
          fail($sformatf("%s: measurement of frame %0d is %0d (out of range %0d), the stamps give %0d (%0d)",
                         side_name(far), msg.meas.seq, msg.meas.m, msg.meas.ovr, m, ovr));
      end
    end

    // the model's outcome, and the sample that the stamps give whatever it says
    entry = '{s: done.seq, cycle: done.cycle, deadline: done.cycle + 2 * (DESKEW_WORDS + 4 * FRAME_WORDS) +
              TOD_JOB_CYCLES + 64, outcome: TOD_GAVE_SAMPLE, sure: sure, has_candidate: 1'b0, candidate: '0,
              forward_seq: msg.meas.seq, forward_path: msg.meas.path, stepped_at: 0, seen: 1'b0};
    entry.outcome = tod_rx[side].complete(tod_check_step_flag(side, done, msg), done.seq, 1'b0, model_sample);
    if (msg.t1_valid && msg.meas.valid && tod_arrival(side, done.seq, stamp) && stamp.path == int'(msg.path)) begin
      bit ovr;
      longint m_reverse = tod_measure(stamp.stamp, msg.t1, ovr);
      longint offset;
      longint delay;
      tod_offset_delay(longint'(msg.meas.m), m_reverse, tod_asym[side][msg.path], offset, delay);
      entry.has_candidate = 1'b1;
      entry.candidate = '{offset: offset, delay: delay, time_ref: stamp.stamp, path: msg.path, seq: done.seq,
                          ovr: ovr || msg.meas.ovr, reused: 1'b0};
      if (entry.outcome == TOD_GAVE_SAMPLE && entry.candidate.offset != model_sample.offset)
        fail($sformatf("%s: the model's sample %s differs from the stamps' %s", side_name(side),
                       tod_result_string(model_sample), tod_result_string(entry.candidate)));
    end
    tod_pending[side].push_back(entry);
  endfunction

  // Offset and delay against the true times of the four stamps. The port
  // carries no sequence number, so the far time frame comes from the exchange.
  function automatic void tod_accuracy_of(int side, tod_result_t sample, logic [15:0] reverse_seq,
                                          logic [15:0] forward_seq);
    int far = 1 - side;
    tod_port_event_t t1;  // far end's departure of s
    tod_port_event_t t4;  // its arrival here
    tod_port_event_t f1;  // this end's departure of the forward frame
    tod_port_event_t f2;  // its arrival at the far end
    real theta_y;
    real theta_x;
    real d_forward;
    real d_reverse;
    real want_offset;
    real want_delay;
    real theta_t4;
    real d_late;
    real span;
    real bound;
    longint offset_err;
    longint delay_err;
    if (!tod_accuracy || sample.ovr) return;
    if (!tod_departure(far, reverse_seq, t1) || !tod_arrival(side, reverse_seq, t4) ||
        !tod_departure(side, forward_seq, f1) || !tod_arrival(far, forward_seq, f2)) begin
      fail($sformatf("%s: sample %s for far time frame %0d and forward frame %0d, which the ports did not show",
                     side_name(side), tod_result_string(sample), reverse_seq, forward_seq));
      return;
    end
    tod_accuracy_checked[side]++;
    // theta is the far time less the local time; the local time is the reference
    theta_y = tod_true(t1.near_time, t1.near_rest, t1.far_time, t1.far_rest, sample.offset);
    theta_x = tod_true(f2.near_time, f2.near_rest, f2.far_time, f2.far_rest, sample.offset);
    d_reverse = tod_true(t4.near_time, t4.near_rest, t1.far_time, t1.far_rest, 0);
    d_forward = tod_true(f2.far_time, f2.far_rest, f1.near_time, f1.near_rest, 0);
    want_offset = (theta_x + theta_y) / 2.0 + (d_forward - d_reverse - real'(tod_asym[side][sample.path])) / 2.0;
    want_delay = (d_forward + d_reverse) / 2.0 + (theta_x - theta_y) / 2.0;
    offset_err = $rtoi(want_offset >= 0 ? want_offset + 0.5 : want_offset - 0.5);
    // $rtoi gives a 32-bit integer, which a 1 ms delay overflows
    delay_err = longint'(sample.delay) - longint'($floor(want_delay + 0.5));
    if (offset_err < 0) offset_err = -offset_err;
    if (delay_err < 0) delay_err = -delay_err;
    if (offset_err > tod_offset_err_max[side]) tod_offset_err_max[side] = offset_err;
    if (delay_err > tod_delay_err_max[side]) tod_delay_err_max[side] = delay_err;
    // each stamp is floored to the LSB, the asymmetry rounded and each result halved
    if (offset_err > 2 || delay_err > 2)
      fail($sformatf("%s: sample %s is %0d LSB off in offset and %0d in delay from the true times", side_name(side),
                     tod_result_string(sample), offset_err, delay_err));

    // against theta at t4, within the specification's bound for the rate offset. The far end
    // flags only steps up to its message load, so a far step after t_y and before t4 can
    // reach us inside a good sample, and then theta is taken at t_y and the bound loses d_BA.
    span = tod_true(t1.far_time, t1.far_rest, f2.far_time, f2.far_rest, 0) / TOD_CYCLE_LSB;
    if (tod_far_stepped(far, t1.at, t4.at)) begin
      theta_t4 = theta_y;
      d_late = 0.0;
    end else begin
      theta_t4 = tod_true(t4.far_time, t4.far_rest, t4.near_time, t4.near_rest, sample.offset);
      d_late = d_reverse;
    end
    bound = (tod_ppb[far] - tod_ppb[side] >= 0 ? tod_ppb[far] - tod_ppb[side] : tod_ppb[side] - tod_ppb[far]) *
        1.0e-9 * (span / 2.0 + d_late / TOD_CYCLE_LSB) * TOD_CYCLE_LSB + TOD_CYCLE_LSB + 1.0 +
        real'(tod_asym[side][sample.path] - tod_true_asym(side, sample.path)) / 2.0;
    if (span < tod_span_min[side] || tod_span_min[side] == 0) tod_span_min[side] = span;
    if (span > tod_span_max[side]) tod_span_max[side] = span;
    if (theta_t4 < 0) theta_t4 = -theta_t4;
    if (theta_t4 > tod_t4_err_max[side]) tod_t4_err_max[side] = theta_t4;
    if (bound > tod_t4_bound[side]) tod_t4_bound[side] = bound;
    if (theta_t4 > bound)
      fail($sformatf("%s: offset %0d is %.0f LSB from theta at t4, the bound is %.0f (span %.0f cycles)",
                     side_name(side), sample.offset, theta_t4, bound, span));
  endfunction

  // A sample on the port of `side` in cycle `at`
  function automatic void tod_port_sample(int side, tod_result_t sample, longint unsigned at);
    int match = -1;
    for (int i = 0; i < tod_pending[side].size(); i++) begin
      if (!tod_pending[side][i].seen && tod_pending[side][i].has_candidate &&
          tod_pending[side][i].candidate.time_ref === sample.time_ref &&
          tod_pending[side][i].candidate.path === sample.path) begin
        match = i;
        break;
      end
    end
    tod_port_samples[side]++;
    if (match < 0) begin
      fail($sformatf("%s: sample %s on the port, which no completed exchange gives", side_name(side),
                     tod_result_string(sample)));
      return;
    end
    begin
      tod_pending_t entry = tod_pending[side][match];
      tod_result_t want = entry.candidate;
      want.reused = tod_have_forward[side] && tod_last_forward[side] == entry.forward_seq;
      want.seq = sample.seq;
      tod_pending[side][match].seen = 1'b1;
      if (sample !== want)
        fail($sformatf("%s: sample %s, %s expected", side_name(side), tod_result_string(sample),
                       tod_result_string(want)));
      if (entry.forward_path != entry.candidate.path)
        fail($sformatf("%s: sample for far time frame %0d, whose message has K %0d and MK %0d", side_name(side),
                       entry.s, entry.candidate.path, entry.forward_path));
      if (entry.sure && entry.outcome != TOD_GAVE_SAMPLE)
        fail($sformatf("%s: sample for far time frame %0d, the model gives %s", side_name(side), entry.s,
                       TOD_OUTCOME_NAME[entry.outcome]));
      if (entry.sure && entry.stepped_at != 0 && entry.stepped_at < at)
        fail($sformatf("%s: sample for far time frame %0d after a step in cycle %0d", side_name(side), entry.s,
                       entry.stepped_at));
      tod_have_forward[side] = 1'b1;
      tod_last_forward[side] = entry.forward_seq;
      tod_seen[side].push_back(sample);
      tod_seen_seq[side].push_back(entry.s);
      tod_sample_at[side].push_back(at);
      if (tod_seen[side].size() > 4) begin
        void'(tod_seen[side].pop_front());
        void'(tod_seen_seq[side].pop_front());
        void'(tod_sample_at[side].pop_front());
      end
      if (entry.sure) tod_accuracy_of(side, sample, entry.s, entry.forward_seq);
      if (entry.sure) tod_expected[side][TOD_GAVE_SAMPLE]++;
      else tod_unsure[side]++;
      $display("cycle %0d: %s: sample %s%s", at, side_name(side), tod_result_string(sample),
               entry.sure ? "" : " (disturbed exchange)");
    end
  endfunction

  // Exchanges past their deadline without a sample
  function automatic void tod_expire(int side, longint unsigned now);
    while (tod_pending[side].size() > 0 && tod_pending[side][0].deadline <= now) begin
      tod_pending_t entry = tod_pending[side].pop_front();
      tod_outcome_e outcome = entry.outcome;
      if (entry.seen) continue;
      if (outcome == TOD_GAVE_SAMPLE && entry.stepped_at != 0) outcome = TOD_STEP;
      if (!entry.sure) begin
        tod_unsure[side]++;
        continue;
      end
      if (outcome == TOD_GAVE_SAMPLE)
        fail($sformatf("%s: no sample for far time frame %0d, whose frame 117 arrived in cycle %0d", side_name(side),
                       entry.s, entry.cycle));
      tod_expected[side][outcome]++;
    end
  endfunction

  function automatic void tod_step_seen(int side, longint unsigned at);
    tod_tx[side].step();
    tod_rx[side].step();
    tod_steps[side].push_back(at);
    for (int i = 0; i < tod_pending[side].size(); i++)
      if (tod_pending[side][i].stepped_at == 0) tod_pending[side][i].stepped_at = at;
  endfunction

  // Port events of one cycle, in the order the block sees them: a step
  // comes before a stamp of the same cycle
  function automatic void tod_follow(longint unsigned upto);
    for (int side = 0; side < SIDES; side++) begin
      forever begin
        tod_port_event_t departure;
        bit have = side == SIDE_A ? u_tod_ab.departed.size() > 0 : u_tod_ba.departed.size() > 0;
        if (!have) break;
        departure = side == SIDE_A ? u_tod_ab.departed[0] : u_tod_ba.departed[0];
        if (departure.cycle > upto) break;
        if (side == SIDE_A) void'(u_tod_ab.departed.pop_front());
        else void'(u_tod_ba.departed.pop_front());
        if (departure.path < 0) begin
          tod_tx[side].time_frame(departure.seq, 1'b1, -1);
        end else if (tod_tx[side].own && tod_tx[side].frame_seq == departure.seq) begin
          tod_tx[side].path = departure.path;
          tod_tx[side].record[departure.seq[13:7]].path = 3'(departure.path);
          tod_tx[side].record[departure.seq[13:7]].marked = 1'b1;
          tod_tx[side].depart(departure.stamp);
        end
      end
      forever begin
        tod_port_event_t arrival;
        bit have = side == SIDE_A ? u_tod_ba.arrived.size() > 0 : u_tod_ab.arrived.size() > 0;
        if (!have) break;
        arrival = side == SIDE_A ? u_tod_ba.arrived[0] : u_tod_ab.arrived[0];
        if (arrival.cycle > upto) break;
        if (side == SIDE_A) void'(u_tod_ba.arrived.pop_front());
        else void'(u_tod_ab.arrived.pop_front());
        if (tod_rx_up[side]) tod_rx[side].arrival(arrival.seq, arrival.path, arrival.stamp);
      end
      forever begin
        tod_rx_break_t brk;
        bit have = side == SIDE_A ? u_tod_ba.breaks.size() > 0 : u_tod_ab.breaks.size() > 0;
        if (!have) break;
        brk = side == SIDE_A ? u_tod_ba.breaks[0] : u_tod_ab.breaks[0];
        if (brk.cycle + tod_straggle(side) > upto) break;
        if (side == SIDE_A) void'(u_tod_ba.breaks.pop_front());
        else void'(u_tod_ab.breaks.pop_front());
        tod_far_break(side, brk);
      end
      forever begin
        tod_rx_done_t done;
        bit have = side == SIDE_A ? u_tod_ba.done.size() > 0 : u_tod_ab.done.size() > 0;
        if (!have) break;
        done = side == SIDE_A ? u_tod_ba.done[0] : u_tod_ab.done[0];
        if (done.cycle > upto) break;
        if (side == SIDE_A) void'(u_tod_ba.done.pop_front());
        else void'(u_tod_ab.done.pop_front());
        if (!tod_rx_up[side] || !tod_rx[side].enabled) continue;
        if (done.frame == 0) begin
          if (tod_rx[side].meas.valid && tod_rx[side].age < 3) tod_rx[side].age++;
        end else begin
          tod_judge(side, done);
        end
      end
    end
  endfunction

  // The checker runs one edge behind the ports, so that every monitor has
  // logged the edge before it is read
  logic            tod_step_last[SIDES];
  logic            tod_valid_last[SIDES];
  tod_result_t     tod_sample_last[SIDES];

  always @(posedge clk_a) begin
    tod_cycle++;
    if (tod_live) begin
      for (int side = 0; side < SIDES; side++)
        if (tod_step_last[side] === 1'b1) tod_step_seen(side, tod_cycle - 1);
      tod_follow(tod_cycle - 1);
      for (int side = 0; side < SIDES; side++) begin
        if (tod_valid_last[side] === 1'b1) tod_port_sample(side, tod_sample_last[side], tod_cycle - 1);
        tod_expire(side, tod_cycle);
      end
    end
    tod_step_last[SIDE_A] = tod_step_a;
    tod_step_last[SIDE_B] = tod_step_b;
    tod_valid_last[SIDE_A] = tod_valid[SIDE_A];
    tod_valid_last[SIDE_B] = tod_valid[SIDE_B];
    tod_sample_last[SIDE_A] = '{offset: tod_offset[SIDE_A], delay: tod_delay[SIDE_A], time_ref: tod_time[SIDE_A],
                                path: tod_path[SIDE_A], seq: '0, ovr: tod_flags[SIDE_A][0],
                                reused: tod_flags[SIDE_A][1]};
    tod_sample_last[SIDE_B] = '{offset: tod_offset[SIDE_B], delay: tod_delay[SIDE_B], time_ref: tod_time[SIDE_B],
                                path: tod_path[SIDE_B], seq: '0, ovr: tod_flags[SIDE_B][0],
                                reused: tod_flags[SIDE_B][1]};
    if (checks_a && rx_rst_a && tod_valid[SIDE_A] !== 1'b0) fail("A: o_tod_valid while the receive side is in reset");
    if (checks_b && rx_rst_b && tod_valid[SIDE_B] !== 1'b0) fail("B: o_tod_valid while the receive side is in reset");
  end

  // -----------------------------------------------------------------------
  // Registers
  // -----------------------------------------------------------------------

  task automatic tod_configure(int side, bit enable);
    for (int p = 0; p < NUM_PATHS; p++) reg_write(side, REG_TOD_ASYM0 + 12'(4 * p), 32'(tod_asym[side][p]));
    reg_write(side, REG_TOD_CTRL, 32'(enable) | (32'(tod_path_pref) << 8));
    reg_write(side, REG_CMD, 32'd1 << CMD_COMMIT);
    tod_rx[side].asym = tod_asym[side];
    tod_rx[side].set_enable(enable);
    $display("cycle %0d: %s: TOD_CTRL enable %0d path %0d", cycle, side_name(side), enable, tod_path_pref);
  endtask

  // The eight sample words of one TOD_SAMPLE read must be one sample that
  // the port gave, the latest or one that landed during the read
  task automatic tod_read_sample(int side);
    logic [31:0] words[TOD_SAMPLE_WORDS];
    longint unsigned start = tod_cycle;
    int unsigned known = tod_seen[side].size();
    bit found = 0;
    for (int i = 0; i < TOD_SAMPLE_WORDS; i++) reg_read(side, REG_TOD_SAMPLE + 12'(4 * i), words[i]);
    tod_register_reads++;
    if (known == 0) begin
      if (words[0][8] !== 1'b0 && tod_port_samples[side] == 0)
        fail($sformatf("%s: TOD_SAMPLE %h is valid before any sample", side_name(side), words[0]));
      return;
    end
    for (int i = int'(tod_seen[side].size()) - 1; i >= 0 && i >= int'(known) - 1; i--) begin
      tod_result_t sample = tod_seen[side][i];
      logic [31:0] want[TOD_SAMPLE_WORDS];
      want[0] = {tod_seen_seq[side][i], 5'd0, sample.reused, sample.ovr, 1'b1, 5'd0, sample.path};
      want[1] = sample.offset[31:0];
      want[2] = sample.offset[63:32];
      want[3] = sample.delay[31:0];
      want[4] = sample.delay[63:32];
      want[5] = {sample.time_ref.frac, sample.time_ref.sec[47:32]};
      want[6] = sample.time_ref.sec[31:0];
      want[7] = sample.time_ref.ns;
      if (words == want && (i == int'(known) - 1 || tod_sample_at[side][i] >= start)) found = 1;
    end
    if (!found)
      fail($sformatf("%s: TOD_SAMPLE words %h %h %h %h %h %h %h %h are not the last sample %s", side_name(side),
                     words[0], words[1], words[2], words[3], words[4], words[5], words[6], words[7],
                     tod_result_string(tod_seen[side][known-1])));
  endtask

  // Every counter against the model: the sure exchanges exactly, the
  // disturbed ones and those still in flight on either side of it
  task automatic tod_check_counters(int side, string what);
    longint unsigned value;
    longint unsigned open = tod_pending[side].size() + tod_unsure[side];
    bit lead;
    string figures = "";
    for (int i = 0; i < TOD_OUTCOMES; i++) begin
      read_counter(side, tod_outcome_counter(i), value);
      figures = {figures, $sformatf(" %s %0d (%0d)", TOD_OUTCOME_NAME[i], value, tod_expected[side][i])};
      if (value < tod_expected[side][i] || value > tod_expected[side][i] + open)
        fail($sformatf("%s: %s: %s reads %0d, the model expects %0d with %0d exchanges open", side_name(side), what,
                       TOD_OUTCOME_NAME[i], value, tod_expected[side][i], open));
    end
    lead = side == SIDE_A ? u_tod_ba.frame2_missed() : u_tod_ab.frame2_missed();
    read_counter(side, CNT_TOD_MSG_DROP, value);
    lead |= side == SIDE_A ? u_tod_ba.frame2_missed() : u_tod_ab.frame2_missed();
    figures = {figures, $sformatf(" TOD_MSG_DROP %0d (%0d)", value, tod_drops_expected[side])};
    if (value < tod_drops_expected[side] || value > tod_drops_expected[side] + tod_drops_unsure[side] + lead)
      fail($sformatf("%s: %s: TOD_MSG_DROP reads %0d, %0d expected with %0d unsure and %0d frame 2 lost", side_name(side),
                     what, value, tod_drops_expected[side], tod_drops_unsure[side], lead));
    $display("cycle %0d: %s: %s: counters%s, port samples %0d", cycle, side_name(side), what, figures,
             tod_port_samples[side]);
  endtask

  // The receive side's sample registers and outputs read zero after its reset
  function automatic void tod_forget_samples(int side);
    tod_have_forward[side] = 1'b0;
    tod_seen[side].delete();
    tod_seen_seq[side].delete();
    tod_sample_at[side].delete();
  endfunction

  // Seconds and the part below one second are added apart, because a time
  // past 140,737 s does not fit a longint count of LSB
  function automatic tod_t tod_plus(tod_t value, longint lsb);
    longint sec = longint'(value.sec) + lsb / TOD_LSB_PER_SEC;
    longint part = longint'(value.ns) * TOD_LSB_PER_NS + longint'(value.frac) + lsb % TOD_LSB_PER_SEC;
    if (part < 0) begin
      part += TOD_LSB_PER_SEC;
      sec--;
    end else if (part >= TOD_LSB_PER_SEC) begin
      part -= TOD_LSB_PER_SEC;
      sec++;
    end
    return tod_make(sec, part / TOD_LSB_PER_NS, int'(part % TOD_LSB_PER_NS));
  endfunction

  function automatic void tod_forget_counts(int side);
    for (int i = 0; i < TOD_OUTCOMES; i++) tod_expected[side][i] = 0;
    tod_unsure[side] = 0;
    tod_drops_expected[side] = 0;
    tod_drops_unsure[side] = 0;
  endfunction

  // -----------------------------------------------------------------------
  // Setup and the common steps of the tests
  // -----------------------------------------------------------------------

  task automatic setup_tod(string name);
    tod_test = is_tod_test(name);
    if (!tod_test) return;
    for (int side = 0; side < SIDES; side++) begin
      tod_tx[side] = new();
      tod_rx[side] = new(tod_tx[side], NUM_PATHS);
      tod_rx_up[side] = 1'b1;
    end
    void'($value$plusargs("tod_ppb_b=%d", tod_ppb[SIDE_B]));
    u_tod_src_a.ppb = tod_ppb[SIDE_A];
    u_tod_src_b.ppb = tod_ppb[SIDE_B];
    u_tod_src_a.set(tod_make(1_000, 500_000_000));
    u_tod_src_b.set(tod_make(1_000, 500_000_000 + 1_500, 0));
    u_mon_ab.tod_bits_allowed = 1'b1;
    u_mon_ba.tod_bits_allowed = 1'b1;
  endtask

  // Offset of B's time from A's, set at time 0 before the first edge. Set
  // later, the time source's own update at an edge could overwrite it.
  function automatic void tod_set_offset(longint offset);
    u_tod_src_b.set(tod_plus(u_tod_src_a.o_tod, offset));
  endfunction

  // B's time set to A's plus `offset` at B's next edge, with the step pulse
  task automatic tod_step_b_to(longint offset);
    @(negedge clk_b);
    u_tod_src_b.step_to(tod_plus(tod_a, longint'($rtoi(TOD_CYCLE_LSB)) + offset));
    @(posedge clk_b);
    $display("cycle %0d: B's time steps to A's time plus %0d LSB", cycle, offset);
  endtask

  task automatic tod_start();
    int unsigned slower = u_line_ab.rate_den * u_line_ba.rate_num > u_line_ba.rate_den * u_line_ab.rate_num ?
        FRAME_WORDS * u_line_ab.rate_den / u_line_ab.rate_num : FRAME_WORDS * u_line_ba.rate_den / u_line_ba.rate_num;
    frame_cycles = slower + 1;
    for (int side = 0; side < SIDES; side++)
      for (int p = 0; p < NUM_PATHS; p++) tod_asym[side][p] = tod_true_asym(side, p);
    tod_live = 1'b1;
    fork
      tod_configure(SIDE_A, 1'b1);
      tod_configure(SIDE_B, 1'b1);
    join
  endtask

  // Runs calm_until `side` has given `samples` more samples on its port
  task automatic tod_wait_samples(int side, int unsigned samples, string what);
    longint unsigned target = tod_port_samples[side] + samples;
    longint unsigned waited = 0;
    longint unsigned limit = (longint'(samples) + 4) * TOD_RECORDS * frame_cycles +
        4 * (u_line_ab.max_delay() + u_line_ba.max_delay());
    while (tod_port_samples[side] < target) begin
      wait_cycles(side, 1024);
      waited += 1024;
      if (waited % (16 * 1024) == 0) tod_read_sample(side);
      if (waited > limit) begin
        fail($sformatf("%s: %s: %0d of %0d samples after %0d cycles", side_name(side), what,
                       tod_port_samples[side] + samples - target, samples, waited));
        break;
      end
    end
    tod_read_sample(side);
  endtask

  task automatic tod_wait_both(int unsigned samples, string what);
    fork
      tod_wait_samples(SIDE_A, samples, what);
      tod_wait_samples(SIDE_B, samples, what);
    join
  endtask

  // Runs until each side has given `samples` more samples that were judged
  // against the true times, not counting those of disturbed exchanges
  task automatic tod_wait_checked(int unsigned samples, string what);
    longint unsigned target[SIDES];
    for (int side = 0; side < SIDES; side++) target[side] = tod_accuracy_checked[side] + samples;
    for (int round = 0; round < int'(samples) + 6; round++) begin
      if (tod_accuracy_checked[SIDE_A] >= target[SIDE_A] && tod_accuracy_checked[SIDE_B] >= target[SIDE_B]) return;
      tod_wait_both(1, what);
    end
    for (int side = 0; side < SIDES; side++)
      if (tod_accuracy_checked[side] < target[side])
        fail($sformatf("%s: %s: %0d of %0d samples judged against the true times", side_name(side), what,
                       tod_accuracy_checked[side] + samples - target[side], samples));
  endtask

  task automatic tod_figures(string what);
    for (int side = 0; side < SIDES; side++)
      $display("%s: %s: %0d samples, %0d against the true times, offset within %0d LSB and delay within %0d LSB of them, %.0f LSB from theta at t4 (bound %.0f), span %.0f to %.0f cycles",
               what, side_name(side), tod_port_samples[side], tod_accuracy_checked[side], tod_offset_err_max[side],
               tod_delay_err_max[side], tod_t4_err_max[side], tod_t4_bound[side], tod_span_min[side],
               tod_span_max[side]);
    for (int side = 0; side < SIDES; side++)
      $display("%s: %s: far MS predicted clear %0d times and set %0d times, %0d left open; %0d jumps of the far sequence, %0d with one drop left open",
               what, side_name(side), tod_flags_checked[side][0], tod_flags_checked[side][1], tod_flags_open[side],
               tod_breaks[side], tod_breaks_open[side]);
  endtask

  task automatic tod_finish(string what);
    wait_cycles(SIDE_A, 2 * (DESKEW_WORDS + 4 * FRAME_WORDS) + TOD_JOB_CYCLES + 128);
    for (int side = 0; side < SIDES; side++) begin
      tod_expire(side, tod_cycle);
      tod_check_counters(side, what);
    end
    tod_figures(what);
    if (u_tod_ab.tm_frames_sent == 0 || u_tod_ba.tm_frames_sent == 0) fail("no time frame carried TM");
    collect(u_tod_ab.NAME, u_tod_ab.errors, u_tod_ab.first_error);
    collect(u_tod_ba.NAME, u_tod_ba.errors, u_tod_ba.first_error);
  endtask

  // -----------------------------------------------------------------------
  // Tests
  // -----------------------------------------------------------------------

  // Accuracy at equal rates, then with B's time 100 ppm fast or slow
  task automatic test_tod_accuracy(int ppb);
    tod_start();
    tod_wait_checked(1, "equal rates");
    tod_figures("equal rates");
    tod_check_counters(SIDE_A, "equal rates");
    tod_check_counters(SIDE_B, "equal rates");
    if (ppb != 0) begin
      u_tod_src_b.ppb = ppb;
      tod_ppb[SIDE_B] = ppb;
      for (int p = 0; p < NUM_PATHS; p++) tod_asym[SIDE_B][p] = tod_true_asym(SIDE_B, p);
      tod_configure(SIDE_B, 1'b1);

      // Only a sample formed before the new TOD_ASYM took effect is off, but
      // we set aside every exchange in flight and one multiframe more.
      tod_disturb(SIDE_A, TOD_RECORDS);
      tod_disturb(SIDE_B, TOD_RECORDS);
      for (int side = 0; side < SIDES; side++) begin
        tod_offset_err_max[side] = 0;
        tod_delay_err_max[side] = 0;
        tod_t4_err_max[side] = 0;
      end
      $display("cycle %0d: B's time runs at %0d ppb", cycle, ppb);
      tod_wait_checked(1, "rate offset");
    end
    tod_finish("accuracy");
  endtask

  // T-1: a line delay of 1 ms in both directions
  task automatic test_tod_long_line();
    tod_start();
    tod_wait_checked(1, "1 ms line");
    tod_finish("1 ms line");
  endtask

  // T-2: path k removed and added, failing in one direction and in both,
  // and paths with different delays; no sample may mix two paths
  task automatic test_tod_path_change();
    int unsigned k;
    set_resize_timeout(TOD_RESIZE_TIMEOUT);
    tod_start();
    tod_wait_both(1, "before the changes");
    k = tod_tx[SIDE_A].path < 0 ? 0 : tod_tx[SIDE_A].path;
    $display("cycle %0d: time path %0d", cycle, k);

    // removal and addition of path k under the handshake
    tod_disturb(SIDE_A, 3 * TOD_RECORDS);
    tod_disturb(SIDE_B, 3 * TOD_RECORDS);
    commit_target(SIDE_A, slots / 2, members & ~(8'd1 << k));
    wait_resize(SIDE_A, 400 * frame_cycles, slots / 2, members & ~(8'd1 << k), "removal of the time path");
    tod_wait_both(1, "time path out of the membership");
    commit_target(SIDE_A, slots, members);
    wait_resize(SIDE_A, 400 * frame_cycles, slots, members, "addition of the time path");

    // failure of k in one direction: both ends must move to the same path
    tod_disturb(SIDE_A, 4 * TOD_RECORDS);
    tod_disturb(SIDE_B, 4 * TOD_RECORDS);
    tod_rx_up[SIDE_B] = 1'b0;
    sb_ab.unprotect();
    u_line_ab.los[k] = 1'b1;
    $display("cycle %0d: path %0d of A to B lost", cycle, k);
    tod_rx[SIDE_B].path_lost(k);
    wait_cycles(SIDE_A, 4 * frame_cycles);
    tod_rx_up[SIDE_B] = 1'b1;
    tod_wait_both(1, "time path lost one way");
    if (tod_seen[SIDE_A][$].path == k || tod_seen[SIDE_B][$].path == k)
      fail($sformatf("a sample on path %0d after it failed", k));

    // and in both
    u_line_ba.los[k] = 1'b1;
    sb_ba.unprotect();
    tod_rx[SIDE_A].path_lost(k);
    tod_disturb(SIDE_A, 4 * TOD_RECORDS);
    tod_disturb(SIDE_B, 4 * TOD_RECORDS);
    tod_wait_both(1, "time path lost both ways");
    u_line_ab.los[k] = 1'b0;
    u_line_ba.los[k] = 1'b0;
    recover("time path back");
    tod_disturb(SIDE_A, 4 * TOD_RECORDS);
    tod_disturb(SIDE_B, 4 * TOD_RECORDS);
    tod_wait_both(1, "time path back");
    tod_finish("path changes");
  endtask

  // T-3: offsets at the edge of the range and past it, in both signs
  task automatic test_tod_saturation();
    tod_accuracy = 1'b1;
    tod_start();
    tod_wait_checked(2, "just inside the range");
    for (int side = 0; side < SIDES; side++) begin
      tod_result_t last = tod_seen[side][$];
      longint want = TOD_T3_INSIDE * (side == SIDE_A ? 1 : -1);
      longint off = last.offset - want;
      if (last.ovr || off > TOD_LSB_PER_NS || off < -TOD_LSB_PER_NS)
        fail($sformatf("%s: just inside the range the sample is %s, an offset of %0d LSB in range expected",
                       side_name(side), tod_result_string(last), want));
    end
    for (int sign = 1; sign >= -1; sign -= 2) begin
      longint theta = longint'(sign) * 100_000 * TOD_LSB_PER_SEC;
      tod_step_b_to(theta);
      tod_disturb(SIDE_A, 3 * TOD_RECORDS);
      tod_disturb(SIDE_B, 3 * TOD_RECORDS);
      tod_wait_both(2, sign > 0 ? "+100,000 s" : "-100,000 s");
      for (int side = 0; side < SIDES; side++) begin
        tod_result_t last = tod_seen[side][$];
        longint want_sign = side == SIDE_A ? sign : -sign;
        if (!last.ovr || (want_sign > 0 ? last.offset <= 0 : last.offset >= 0) ||
            (want_sign > 0 ? last.offset : -last.offset) < 70_000 * TOD_LSB_PER_SEC)
          fail($sformatf("%s: at %0d s the sample is %s, a saturated offset of sign %0d expected", side_name(side),
                         sign * 100_000, tod_result_string(last), want_sign));
      end
    end
    tod_finish("saturation");
  endtask

  // T-4: a transmit reset some 128 to 256 frames after a time frame, then a
  // cut of A to B during which A's sequence is preset back onto the numbers
  // that B stamped last, as a wrap would bring them back
  task automatic test_tod_stale();
    logic [15:0] back;
    tod_start();
    tod_wait_both(1, "before the transmit reset");
    back = tx_seq_of(SIDE_A);

    // up to 383 frames ahead, so we wait one multiframe at a time
    wait_until_seq(SIDE_A, {back[15:7] + 9'd1, 7'd0});
    wait_until_seq(SIDE_A, {back[15:7] + 9'd2, 7'd0});
    wait_until_seq(SIDE_A, {back[15:7] + 9'd2, 7'd0} + 16'($urandom_range(0, 127)));
    tod_disturb(SIDE_A, 5 * TOD_RECORDS);
    tod_disturb(SIDE_B, 5 * TOD_RECORDS);
    tx_soft_reset_a();
    tod_tx[SIDE_A].reset();
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    recover("after the transmit reset");
    tod_wait_both(1, "after the transmit reset");

    back = tx_seq_of(SIDE_A);
    back = {back[15:7], 7'd0} - 16'd128;
    tod_disturb(SIDE_A, 8 * TOD_RECORDS);
    tod_disturb(SIDE_B, 8 * TOD_RECORDS);
    sb_ab.unprotect();
    sb_ba.unprotect();
    darken(SIDE_A, 1'b1);
    tod_rx_up[SIDE_B] = 1'b0;
    tod_rx[SIDE_B].realign();
    $display("cycle %0d: A to B dark, A's sequence preset to %0d", cycle, back);
    wait_cycles(SIDE_A, 6 * frame_cycles);
    reg_write(SIDE_A, REG_TX_SEQ, 32'(back));
    reg_write(SIDE_A, REG_CMD, (32'd1 << CMD_COMMIT) | (32'd1 << CMD_SEQ_LOAD));

    // the numbers come again, so the link monitor starts over with them
    u_mon_ab.restart();
    tod_tx[SIDE_A].reset();
    wait_cycles(SIDE_A, 2 * frame_cycles);
    darken(SIDE_A, 1'b0);
    tod_rx_up[SIDE_B] = 1'b1;
    recover("after the cut");
    tod_wait_both(1, "after the cut");
    tod_finish("stale");
  endtask

  // Messages of B corrupted in the line (CRC) and lost (no path passes)
  task automatic test_tod_msg_errors();
    logic [15:0] hit;
    tod_start();
    tod_wait_both(1, "before the errors");
    hit = tx_seq_of(SIDE_B);
    hit = {hit[15:7] + 9'd1, 7'd40};
    u_line_ba.tod_flip_seq = int'(hit);
    $display("cycle %0d: TD of B's frame %0d flipped with a good ID CRC", cycle, hit);
    tod_wait_samples(SIDE_B, 2, "after the corrupted message");
    hit = tx_seq_of(SIDE_B);
    hit = {hit[15:7] + 9'd1, 7'd90};
    u_line_ba.oh0_hit_seq = int'(hit);
    u_line_ba.oh0_hit_paths = ALL_PATHS;
    $display("cycle %0d: word 0 of B's frame %0d hit on every path", cycle, hit);
    tod_wait_both(2, "after the lost message");
    tod_finish("message errors");
  endtask

  // TOD_EN cleared and set at each end in turn
  task automatic test_tod_enable();
    tod_start();
    tod_wait_both(1, "before the disable");
    for (int side = 0; side < SIDES; side++) begin
      longint unsigned held = tod_port_samples[side];
      tod_disturb(SIDE_A, 4 * TOD_RECORDS);
      tod_disturb(SIDE_B, 4 * TOD_RECORDS);
      tod_configure(side, 1'b0);

      // one sample may already be on its way to the port when the commit lands
      wait_cycles(side, 2 * TOD_RECORDS * frame_cycles);
      if (tod_port_samples[side] > held + 1)
        fail($sformatf("%s: %0d samples with its TOD_EN clear", side_name(side), tod_port_samples[side] - held));
      tod_configure(side, 1'b1);
      tod_wait_both(1, $sformatf("after TOD_EN of %s was set again", side_name(side)));
    end
    tod_finish("enable");
  endtask

  // A step of either time in each position of an exchange: before t1,
  // between t1 and t2, t2 and t3, t3 and t4, and between t4 and the sample
  task automatic test_tod_steps();
    tod_start();
    tod_wait_both(1, "before the steps");
    for (int position = 0; position < 5; position++) begin
      longint unsigned wait_for = longint'(position) * TOD_RECORDS * frame_cycles / 5 + $urandom_range(0, 999);
      wait_cycles(SIDE_A, wait_for);
      if (position % 2 == 0) tod_step_b_to(1_500 * TOD_LSB_PER_NS + longint'(position) * 1000);
      else begin
        u_tod_src_a.step_to(tod_plus(tod_a, 1_000 * TOD_LSB_PER_NS));
        @(posedge clk_a);
        $display("cycle %0d: A's time steps by 1 us", cycle);
      end
      tod_wait_both(1, $sformatf("after step %0d", position));
    end
    tod_finish("steps");
  endtask

  // Each reset in mid-exchange with a register access in its first cycle
  task automatic test_tod_resets();
    tod_start();
    tod_wait_both(1, "before the resets");
    tod_disturb(SIDE_A, 5 * TOD_RECORDS);
    tod_disturb(SIDE_B, 5 * TOD_RECORDS);
    rx_soft_reset_a();
    tod_rx[SIDE_A].reset();
    tod_forget_samples(SIDE_A);
    tod_read_sample(SIDE_A);
    recover("after the receive reset of A");
    tod_wait_both(1, "after the receive reset");

    tod_disturb(SIDE_A, 5 * TOD_RECORDS);
    tod_disturb(SIDE_B, 5 * TOD_RECORDS);
    tx_soft_reset_a();
    tod_tx[SIDE_A].reset();
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    recover("after the transmit reset of A");
    tod_wait_both(1, "after the transmit reset");

    tod_disturb(SIDE_A, 5 * TOD_RECORDS);
    tod_disturb(SIDE_B, 5 * TOD_RECORDS);
    hw_reset_a();
    tod_tx[SIDE_A].reset();
    tod_rx[SIDE_A].reset();
    tod_rx[SIDE_A].enabled = 1'b0;
    tod_forget_samples(SIDE_A);
    tod_forget_counts(SIDE_A);
    for (int i = 0; i < tod_pending[SIDE_A].size(); i++) tod_pending[SIDE_A][i].sure = 1'b0;
    configure(SIDE_A);
    tod_configure(SIDE_A, 1'b1);
    recover("after the reset of A");
    tod_wait_both(1, "after the reset of A");
    tod_finish("resets");
  endtask

  // A slot resize and an automatic shrink while exchanges run
  task automatic test_tod_resize();
    int unsigned victim;
    set_resize_timeout(TOD_RESIZE_TIMEOUT);
    tod_start();
    tod_wait_both(1, "before the resize");
    commit_target(SIDE_A, slots / 2, members);
    wait_resize(SIDE_A, 400 * frame_cycles, slots / 2, members, "slot resize");
    tod_wait_both(1, "after the slot resize");
    victim = (tod_tx[SIDE_A].path + 1) % NUM_PATHS;
    auto_set(SIDE_A, 1'b1, 8, 256);
    sb_ab.unprotect();
    tod_disturb(SIDE_A, 4 * TOD_RECORDS);
    tod_disturb(SIDE_B, 4 * TOD_RECORDS);
    fail_path(SIDE_A, victim, "automatic shrink");
    tod_wait_both(2, "after the automatic shrink");
    tod_finish("resize");
  endtask

  // Sequence wrap in the middle of the exchanges
  task automatic test_tod_seq_wrap();
    tod_start();
    tod_wait_both(3, "across the wrap");
    tod_finish("sequence wrap");
  endtask

  // With every path good at both ends and short lines, so that each end has
  // held a far report with RV set for long, the first time frame that each
  // transmitter starts after TOD_EN is set must carry TM. The transmitter
  // fixes a number up to 32 words before the port shows it, so we skip the
  // frame after the one on the port.
  task automatic tod_check_first_tm(int side);
    logic [15:0] next = tx_seq_of(side) + 16'd2;
    logic [15:0] first = next[6:0] == 7'd0 ? next : {next[15:7] + 9'd1, 7'd0};
    tod_port_event_t departure;
    wait_until_seq(side, first + 16'd4);
    if (!tod_departure(side, first, departure))
      fail($sformatf("%s: time frame %0d, the first after TOD_EN was set, carries no TM", side_name(side), first));
  endtask

  task automatic test_tod_basic();
    tod_start();
    fork
      tod_check_first_tm(SIDE_A);
      tod_check_first_tm(SIDE_B);
      tod_wait_both(3, "plain exchanges");
    join
    tod_finish("plain exchanges");
  endtask

  task automatic setup_tod_test(string name);
    setup_tod(name);
    if (!tod_test) return;
    case (name)
      "top_tod_acc_min", "top_tod_acc_fixed": begin
        set_skew();
        if (name == "top_tod_acc_fixed") begin
          deskew_fixed = 1'b1;
          ref_member[SIDE_B] = earliest_path(u_line_ab.delay_cycles);
          ref_member[SIDE_A] = earliest_path(u_line_ba.delay_cycles);
          latency_words = skew_cycles + 2 * FRAME_WORDS;
        end
        u_line_ab.rate_num = 1;
        u_line_ab.rate_den = 1;
        delays_changed();
      end
      "top_tod_t1_long_line": begin
        for (int p = 0; p < NUM_PATHS; p++) begin
          u_line_ab.delay_cycles[p] = 450_000 + 37 * p;
          u_line_ba.delay_cycles[p] = 450_000 + 91 + 11 * p;
        end
        delays_changed();
        up_timeout = 40 * FRAME_WORDS + 4 * DESKEW_WORDS + 3 * 450_000;
      end
      "top_tod_t2_path_change": begin
        for (int p = 0; p < NUM_PATHS; p++) begin
          u_line_ab.delay_cycles[p] = 200 + 300 * p;
          u_line_ba.delay_cycles[p] = 260 + 150 * p;
        end
        delays_changed();
      end
      "top_tod_t3_saturation": begin
        u_tod_src_a.set(tod_make(TOD_T3_BASE_SEC, 500_000_000));
        tod_set_offset(TOD_T3_INSIDE);
      end
      "top_tod_seq_wrap": seq_preset = 16'hFE00;
      default: ;
    endcase
    u_mon_ab.allow_cut = 1'b1;
    u_mon_ba.allow_cut = 1'b1;
  endtask

  task automatic run_tod(string name, output bit handled);
    handled = tod_test;
    if (!tod_test) return;
    case (name)
      "top_tod_acc_min": test_tod_accuracy(100_000);
      "top_tod_acc_fixed": test_tod_accuracy(-100_000);
      "top_tod_t1_long_line": test_tod_long_line();
      "top_tod_t2_path_change": test_tod_path_change();
      "top_tod_t3_saturation": test_tod_saturation();
      "top_tod_t4_stale": test_tod_stale();
      "top_tod_msg_errors": test_tod_msg_errors();
      "top_tod_enable": test_tod_enable();
      "top_tod_steps": test_tod_steps();
      "top_tod_resets": test_tod_resets();
      "top_tod_resize": test_tod_resize();
      "top_tod_seq_wrap": test_tod_seq_wrap();
      default: test_tod_basic();
    endcase
  endtask

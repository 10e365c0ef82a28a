// Two time-of-day units back to back over modelled lines, checked against the testbench's own
// record of every stamp and against the true offset and delay
module tb_tod;
  import bl_pkg::*;

  parameter int unsigned NUM_PATHS = 8;
  parameter int unsigned FRAME_CYCLES = 32;

  localparam int unsigned ENDS = 2;
  localparam int unsigned TX_LATENCY = 6;
  localparam int unsigned MERGE_LATENCY = 20;
  localparam longint CYCLE_LSB = 145_636;
  localparam int unsigned BIG_W = 128;

  typedef logic signed [BIG_W-1:0] big_t;

  localparam big_t LSB_PER_SEC = big_t'(TOD_NS_PER_SEC) * 65536;
  localparam big_t SAT = (big_t'(1) <<< (TOD_MEAS_W - 1)) - 1;

  logic                                    clk;
  logic                                    tx_rst_n     [ENDS];
  logic                                    rx_rst_n     [ENDS];

  // Ports of each end
  tod_t                                    tod          [ENDS];
  logic                                    tod_step     [ENDS];
  tod_cfg_t                                cfg          [ENDS];
  logic                                    preset_load  [ENDS];
  logic                                    turn         [ENDS];
  logic        [     SEQ_W-1:0]            turn_seq     [ENDS];
  logic        [ NUM_PATHS-1:0]            sending      [ENDS];
  report_t                                 own_report   [ENDS];
  logic                                    tm_valid     [ENDS];
  logic        [PATH_IDX_W-1:0]            tm_path      [ENDS];
  logic        [      TD_W-1:0]            td           [ENDS];
  logic                                    depart       [ENDS];
  logic        [ NUM_PATHS-1:0]            arrival      [ENDS];
  logic        [ NUM_PATHS-1:0][SEQ_W-1:0] arrival_seq  [ENDS];
  logic        [ NUM_PATHS-1:0]            locked       [ENDS];
  logic        [ NUM_PATHS-1:0]            id_mismatch  [ENDS];
  logic                                    aligned      [ENDS];
  logic                                    realign      [ENDS];
  logic                                    far_frame    [ENDS];
  logic        [     SEQ_W-1:0]            far_seq      [ENDS];
  logic        [      TD_W-1:0]            far_td       [ENDS];
  report_t                                 far_report   [ENDS];
  logic                                    far_report_ok[ENDS];
  logic                                    sample_valid [ENDS];
  tod_sample_t                             sample       [ENDS];
  tod_status_t                             status       [ENDS];
  tod_evt_t                                evt          [ENDS];

  for (genvar e = 0; e < ENDS; e++) begin : g_end
    bl_tod #(
        .NUM_PATHS(NUM_PATHS)
    ) u_tod (
        .i_clk            (clk),
        .i_tx_rst_n       (tx_rst_n[e]),
        .i_rx_rst_n       (rx_rst_n[e]),
        .i_tod            (tod[e]),
        .i_tod_step       (tod_step[e]),
        .i_cfg            (cfg[e]),
        .i_seq_preset_load(preset_load[e]),
        .i_turn           (turn[e]),
        .i_turn_seq       (turn_seq[e]),
        .i_sending        (sending[e]),
        .i_own_report     (own_report[e]),
        .o_tm_valid       (tm_valid[e]),
        .o_tm_path        (tm_path[e]),
        .o_td             (td[e]),
        .i_depart         (depart[e]),
        .i_arrival        (arrival[e]),
        .i_arrival_seq    (arrival_seq[e]),
        .i_locked         (locked[e]),
        .i_id_mismatch    (id_mismatch[e]),
        .i_aligned        (aligned[e]),
        .i_realign        (realign[e]),
        .i_far_frame      (far_frame[e]),
        .i_far_seq        (far_seq[e]),
        .i_far_td         (far_td[e]),
        .i_far_report     (far_report[e]),
        .i_far_report_ok  (far_report_ok[e]),
        .o_sample_valid   (sample_valid[e]),
        .o_sample         (sample[e]),
        .o_status         (status[e]),
        .o_evt            (evt[e])
    );
  end

  // Knobs
  string       test_name;
  string       scenario;
  int unsigned multiframes;
  big_t        offset_lsb;
  int unsigned delay_cycles[ENDS][NUM_PATHS];
  int unsigned errors;
  string       first_error;
  longint      cycle;

  // Line model: scheduled arrivals and merged frames of each receiving end
  typedef struct {
    longint                cycle;
    logic [SEQ_W-1:0]      seq;
    logic [PATH_IDX_W-1:0] path;
  } arrival_t;

  typedef struct {
    longint           cycle;
    logic [SEQ_W-1:0] seq;
    logic [TD_W-1:0]  td;
    logic             ok;
    report_t          report;
  } merged_t;

  arrival_t                    arrivals    [ENDS] [        $];
  merged_t                     merged      [ENDS] [        $];
  longint                      departs     [ENDS] [        $];

  // Record of every stamp, by the sequence number of the time frame
  longint                      depart_cycle[ENDS] [logic       [SEQ_W-1:0]];
  int unsigned                 depart_path [ENDS] [logic       [SEQ_W-1:0]];
  longint                      arrive_cycle[ENDS] [logic       [SEQ_W-1:0]];
  int unsigned                 arrive_path [ENDS] [logic       [SEQ_W-1:0]];

  // Messages as sent, decoded from each end's TD bits, by time frame
  logic        [TOD_MSG_W-1:0] msg_bits    [ENDS];
  int unsigned                 msg_count   [ENDS];
  tod_msg_t                    sent_msg    [ENDS] [logic       [SEQ_W-1:0]];
  longint                      load_cycle  [ENDS] [logic       [SEQ_W-1:0]];

  // Outcomes at each receiving end
  int unsigned                 samples     [ENDS];
  int unsigned                 exact       [ENDS];
  int unsigned                 saturated   [ENDS];
  int unsigned                 reason_count[ENDS] [TOD_EVT_W];

  // Faults that the scenarios plant
  logic        [    SEQ_W-1:0] seq_next    [ENDS];
  int unsigned                 frame_phase [ENDS];
  logic                        drop_arrival[ENDS];
  logic                        wrong_path  [ENDS];
  logic                        corrupt_td  [ENDS];
  logic                        gap_frame   [ENDS];
  longint                      step_at     [ENDS] [        $];

  // Far end's report as each end should hold it, time frames that must give no sample, and
  // a message that replaces the far end's own on the line
  logic        [MAX_PATHS-1:0] far_copy    [ENDS];
  logic        [    SEQ_W-1:0] last_time_frame[ENDS];
  bit                          no_sample   [ENDS] [logic       [SEQ_W-1:0]];
  logic                        forge       [ENDS];
  logic        [    SEQ_W-1:0] forge_mseq  [ENDS];
  logic                        forge_other_path[ENDS];
  logic                        forging     [ENDS];
  tod_msg_t                    forged      [ENDS];
  logic        [    SEQ_W-1:0] forged_seq  [ENDS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic error(input string text);
    errors++;
    if (first_error == "") first_error = text;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  // Time of each end: the same rate, with end 1 offset_lsb ahead of end 0
  function automatic big_t total_at(input int unsigned e, input longint at_cycle);
    big_t base;
    base = big_t'(200_000) * LSB_PER_SEC + big_t'(at_cycle) * CYCLE_LSB;
    if (e == 1) base += offset_lsb;
    return base;
  endfunction

  function automatic tod_t tod_of(input big_t total);
    tod_t value;
    value.sec  = TOD_SEC_W'(total / LSB_PER_SEC);
    value.ns   = TOD_NS_W'((total % LSB_PER_SEC) / 65536);
    value.frac = TOD_FRAC_W'(total % 65536);
    return value;
  endfunction

  // One-way measurement by the rule of the specification, from the two times
  function automatic big_t measure(input big_t later, input big_t earlier, output logic ovr);
    big_t delta_sec;
    tod_t t_later, t_earlier;
    t_later   = tod_of(later);
    t_earlier = tod_of(earlier);
    delta_sec = big_t'(t_later.sec) - big_t'(t_earlier.sec);
    ovr       = delta_sec > 65536 || delta_sec < -65536;
    if (delta_sec > 65536) return SAT;
    if (delta_sec < -65536) return -SAT;
    return later - earlier;
  endfunction

  function automatic big_t half(input big_t value);
    big_t quotient;
    quotient = value / 2;
    if (value < 0 && value % 2 != 0) quotient -= 1;
    return quotient;
  endfunction

  // k at a time frame: tod_path when it is good, else the lowest good path, else none
  task automatic check_time_path(input int unsigned e);
    logic [MAX_PATHS-1:0] good;
    logic                 expect_valid;
    int unsigned          expect_path;
    if (!tx_rst_n[e]) return;
    good = '0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      good[p] = sending[e][p] && own_report[e].rv && !own_report[e].rdef[p] && !far_copy[e][p];
    end
    expect_valid = cfg[e].tod_en && good != '0;
    expect_path  = cfg[e].tod_path;
    if (!good[cfg[e].tod_path]) begin
      for (int p = NUM_PATHS - 1; p >= 0; p--) if (good[p]) expect_path = p;
    end
    if (tm_valid[e] != expect_valid || (expect_valid && 32'(tm_path[e]) != expect_path))
      error($sformatf(
            "end %0d: time frame %h has TM %0b on path %0d, expected %0b on %0d",
            e,
            turn_seq[e],
            tm_valid[e],
            tm_path[e],
            expect_valid,
            expect_path
            ));
  endtask

  // A message as end e would send it for time frame s, but with a forward part that our own
  // record cannot match: MSEQ off a time frame, or MK on a path we did not mark
  function automatic tod_msg_t forge_message(input int unsigned e, input logic [SEQ_W-1:0] s);
    tod_msg_t    msg;
    int unsigned far;
    far = 1 - e;
    msg = '0;
    msg.valid = 1'b1;
    if (depart_cycle[e].exists(s)) begin
      msg.t1_valid = 1'b1;
      msg.path     = PATH_IDX_W'(depart_path[e][s]);
      msg.t1       = tod_of(total_at(e, depart_cycle[e][s]));
    end
    msg.meas.valid = 1'b1;
    msg.meas.seq   = forge_mseq[far];
    msg.meas.path  = PATH_IDX_W'(depart_path[far][forge_mseq[far] & ~SEQ_W'(TOD_MF_FRAMES - 1)]);
    if (forge_other_path[far]) msg.meas.path = PATH_IDX_W'((msg.meas.path + 1) % NUM_PATHS);
    msg.meas.m = TOD_MEAS_W'(6_652_166_144);
    msg.crc    = tod_msg_crc(msg);
    return msg;
  endfunction

  // Transmit side of end e at its turn: TM, TD, the departure, the line and the merge
  task automatic turn_of(input int unsigned e);
    int unsigned far;
    longint port;
    int unsigned delay_max;
    logic [TOD_MF_BITS-1:0] j;
    merged_t frame;
    far  = 1 - e;
    port = cycle + TX_LATENCY;
    j    = turn_seq[e][TOD_MF_BITS-1:0];

    if (j == '0) begin
      check_time_path(e);
      last_time_frame[e] = turn_seq[e];
    end

    if (tm_valid[e]) begin
      departs[e].push_back(port + TOD_TX_STAMP_DELAY);
      depart_cycle[e][turn_seq[e]] = port;
      depart_path[e][turn_seq[e]]  = tm_path[e];
      if (!drop_arrival[far]) begin
        arrivals[far].push_back(
            '{cycle: port + delay_cycles[e][tm_path[e]] + TOD_RX_STAMP_DELAY, seq: turn_seq[e],
            path: wrong_path[far] ? PATH_IDX_W'((tm_path[e] + 1) % NUM_PATHS) : tm_path[e]});
        arrive_cycle[far][turn_seq[e]] = port + delay_cycles[e][tm_path[e]];
        arrive_path[far][turn_seq[e]]  = tm_path[e];
      end
    end
    if (td[e] != '0 && !tod_msg_frame(j)) error($sformatf("end %0d: TD outside a message", e));

    // Message decoding from the TD bits of frames 2 to 117
    if (j == TOD_MF_BITS'(TOD_MSG_FIRST))
      load_cycle[e][{turn_seq[e][SEQ_W-1:TOD_MF_BITS], TOD_MF_BITS'(0)}] = cycle;
    if (tod_msg_frame(j)) begin
      msg_bits[e] = {msg_bits[e][TOD_MSG_W-TD_W-1:0], td[e]};
      if (j == TOD_MF_BITS'(TOD_MSG_LAST) && msg_bits[e][TOD_MSG_W-1]) begin
        sent_msg[e][{turn_seq[e][SEQ_W-1:TOD_MF_BITS], TOD_MF_BITS'(0)}] = tod_msg_t'(msg_bits[e]);
        msg_count[e]++;
      end
    end

    delay_max = 0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (delay_cycles[e][p] > delay_max) delay_max = delay_cycles[e][p];
    end
    frame.cycle  = port + delay_max + MERGE_LATENCY;
    frame.seq    = turn_seq[e];
    frame.td     = td[e];
    frame.ok     = !gap_frame[far];
    frame.report = own_report[e];
    if (corrupt_td[far] && tod_msg_frame(j) && j > 20) begin
      frame.td ^= 2'b01;
      corrupt_td[far] = 1'b0;
    end
    if (j == TOD_MF_BITS'(TOD_MSG_FIRST) && forge[far] && td[e][0]) begin
      forge[far]   = 1'b0;
      forging[far] = 1'b1;
      forged[far]  = forge_message(e, {turn_seq[e][SEQ_W-1:TOD_MF_BITS], TOD_MF_BITS'(0)});
      forged_seq[far] = {turn_seq[e][SEQ_W-1:TOD_MF_BITS], TOD_MF_BITS'(0)};
    end
    if (forging[far] && tod_msg_frame(j)) frame.td = tod_td(forged[far], j);
    if (j == TOD_MF_BITS'(TOD_MSG_LAST)) forging[far] = 1'b0;
    if (!frame.ok) frame.td = '0;
    merged[far].push_back(frame);
  endtask

  // Checks of every message sent, against the record of the stamps
  task automatic check_message(input int unsigned e, input logic [SEQ_W-1:0] s);
    tod_msg_t msg;
    int unsigned far;
    big_t expected;
    logic ovr;
    logic stepped;
    far = 1 - e;
    msg = sent_msg[e][s];
    if (msg.crc != tod_msg_crc(msg)) error($sformatf("end %0d: CRC of message %h", e, s));
    if (msg.t1_valid != depart_cycle[e].exists(s))
      error($sformatf("end %0d: TV of message %h is %0b", e, s, msg.t1_valid));
    if (msg.t1_valid) begin
      if (msg.t1 != tod_of(total_at(e, depart_cycle[e][s])))
        error($sformatf("end %0d: t1 of message %h", e, s));
      if (32'(msg.path) != depart_path[e][s]) error($sformatf("end %0d: K of message %h", e, s));
    end
    if (msg.meas.valid) begin
      if (!arrive_cycle[e].exists(msg.meas.seq) || !depart_cycle[far].exists(msg.meas.seq)) begin
        error($sformatf("end %0d: message %h measures unknown frame %h", e, s, msg.meas.seq));
      end else begin
        expected = measure(
            total_at(
                e, arrive_cycle[e][msg.meas.seq]
            ),
            total_at(
                far, depart_cycle[far][msg.meas.seq]
            ),
            ovr
        );
        if (big_t'(msg.meas.m) != expected || msg.meas.ovr != ovr)
          error($sformatf(
                "end %0d: M of message %h is %0d, expected %0d", e, s, msg.meas.m, expected));
        if (32'(msg.meas.path) != arrive_path[e][msg.meas.seq])
          error($sformatf("end %0d: MK of message %h", e, s));

        // MS: a step after the arrival stamp, up to and including the cycle of the load
        stepped = 1'b0;
        foreach (step_at[e][i]) begin
          if (step_at[e][i] > arrive_cycle[e][msg.meas.seq] && step_at[e][i] <= load_cycle[e][s])
            stepped = 1'b1;
        end
        if (msg.meas.step != stepped)
          error($sformatf("end %0d: MS of message %h is %0b", e, s, msg.meas.step));
      end
    end else if (msg.meas != '0) begin
      error($sformatf("end %0d: measurement part of message %h not zero", e, s));
    end
  endtask

  // Checks of every sample: the formulas on the recorded stamps, and the true offset
  task automatic check_sample(input int unsigned e);
    int unsigned far;
    logic [SEQ_W-1:0] s_far;
    logic [SEQ_W-1:0] s_fwd;
    tod_msg_t msg;
    big_t m_rev, m_fwd, expected_offset, expected_delay, asym;
    logic ovr_rev, ovr_fwd;
    far   = 1 - e;
    s_far = sample[e].seq;
    samples[e]++;
    if (no_sample[e].exists(s_far)) begin
      error($sformatf("end %0d: sample of frame %h, which must give none", e, s_far));
      return;
    end
    if (!sent_msg[far].exists(s_far)) begin
      error($sformatf("end %0d: sample of frame %h that no message named", e, s_far));
      return;
    end
    msg   = sent_msg[far][s_far];
    s_fwd = msg.meas.seq;
    if (!arrive_cycle[e].exists(
            s_far
        ) || !depart_cycle[far].exists(
            s_far
        ) || !arrive_cycle[far].exists(
            s_fwd
        ) || !depart_cycle[e].exists(
            s_fwd
        )) begin
      error($sformatf("end %0d: sample of frame %h without its four stamps", e, s_far));
      return;
    end
    // A step of this end's time after t1 and before the sample appears discards the sample
    foreach (step_at[e][i]) begin
      if (step_at[e][i] > depart_cycle[e][s_fwd] && step_at[e][i] < cycle)
        error($sformatf(
              "end %0d: sample of %h despite the step at cycle %0d, after t1 at %0d",
              e,
              s_far,
              step_at[e][i],
              depart_cycle[e][s_fwd]
              ));
    end

    m_rev = measure(total_at(e, arrive_cycle[e][s_far]), total_at(far, depart_cycle[far][s_far]),
                    ovr_rev);
    m_fwd = measure(total_at(far, arrive_cycle[far][s_fwd]), total_at(e, depart_cycle[e][s_fwd]),
                    ovr_fwd);
    asym = big_t'($signed(cfg[e].tod_asym[sample[e].path]));
    expected_offset = half(m_fwd - m_rev - asym);
    expected_delay = half(m_fwd + m_rev);
    if (big_t'(sample[e].offset) != expected_offset || big_t'(sample[e].delay) != expected_delay)
      error($sformatf(
            "end %0d: sample of %h: offset %0d delay %0d, expected %0d %0d",
            e,
            s_far,
            sample[e].offset,
            sample[e].delay,
            expected_offset,
            expected_delay
            ));
    if (sample[e].time_ref != tod_of(total_at(e, arrive_cycle[e][s_far])))
      error($sformatf("end %0d: time of the sample of %h", e, s_far));
    if (32'(sample[e].path) != arrive_path[e][s_far] || msg.path != sample[e].path)
      error($sformatf("end %0d: path of the sample of %h", e, s_far));
    if (sample[e].ovr != (ovr_rev || ovr_fwd))
      error($sformatf("end %0d: OVR of the sample of %h", e, s_far));
    if (arrive_path[far][s_fwd] != arrive_path[e][s_far] || depart_path[e][s_fwd] !=
        arrive_path[e][s_far])
      error($sformatf("end %0d: sample of %h pairs two paths", e, s_far));
    if (ovr_rev || ovr_fwd) saturated[e]++;

    // With equal rates, whole-cycle delays and the true asymmetry the offset is exact
    if (!ovr_rev && !ovr_fwd) begin
      big_t true_offset, true_delay, d_fwd, d_rev;
      d_fwd = big_t'(delay_cycles[e][sample[e].path]) * CYCLE_LSB;
      d_rev = big_t'(delay_cycles[far][sample[e].path]) * CYCLE_LSB;
      true_offset = (e == 0) ? offset_lsb : -offset_lsb;
      true_delay = half(d_fwd + d_rev);
      if (asym == d_fwd - d_rev) begin
        if (big_t'(sample[e].offset) != true_offset || big_t'(sample[e].delay) != true_delay)
          error($sformatf(
                "end %0d: sample of %h is offset %0d delay %0d, truly %0d %0d",
                e,
                s_far,
                sample[e].offset,
                sample[e].delay,
                true_offset,
                true_delay
                ));
        else exact[e]++;
      end
    end
  endtask

  // One cycle of both ends
  task automatic drive_cycle();
    @(negedge clk);
    cycle++;
    for (int e = 0; e < ENDS; e++) begin
      tod[e]       = tod_of(total_at(e, cycle));
      turn[e]      = 1'b0;
      depart[e]    = 1'b0;
      arrival[e]   = '0;
      far_frame[e] = 1'b0;
      if (frame_phase[e] == FRAME_CYCLES - 1) begin
        frame_phase[e] = 0;
        turn[e]        = 1'b1;
        turn_seq[e]    = seq_next[e];
        seq_next[e]    = seq_next[e] + 1'b1;
      end else begin
        frame_phase[e]++;
      end
      while (departs[e].size() != 0 && departs[e][0] <= cycle) begin
        depart[e] = departs[e][0] == cycle;
        void'(departs[e].pop_front());
      end
      while (arrivals[e].size() != 0 && arrivals[e][0].cycle <= cycle) begin
        if (arrivals[e][0].cycle == cycle && !arrival[e][arrivals[e][0].path]) begin
          arrival[e][arrivals[e][0].path]     = 1'b1;
          arrival_seq[e][arrivals[e][0].path] = arrivals[e][0].seq;
        end
        void'(arrivals[e].pop_front());
      end
      while (merged[e].size() != 0 && merged[e][0].cycle <= cycle) begin
        if (merged[e][0].cycle == cycle) begin
          far_frame[e]     = 1'b1;
          far_seq[e]       = merged[e][0].seq;
          far_td[e]        = merged[e][0].td;
          far_report[e]    = merged[e][0].report;
          far_report_ok[e] = merged[e][0].ok;
        end
        void'(merged[e].pop_front());
      end
    end
    #1;
    for (int e = 0; e < ENDS; e++) begin
      if (turn[e]) turn_of(e);
      if (!rx_rst_n[e]) far_copy[e] = '1;
      else if (far_frame[e] && far_report_ok[e] && far_report[e].rv) far_copy[e] = far_report[e].rdef;
      if (sample_valid[e]) check_sample(e);
      for (int r = 0; r < TOD_EVT_W; r++) begin
        if (evt[e][r]) reason_count[e][r]++;
      end
    end
    for (int e = 0; e < ENDS; e++) begin
      if (turn[e] && turn_seq[e][TOD_MF_BITS-1:0] == TOD_MF_BITS'(TOD_MSG_LAST) &&
          msg_bits[e][TOD_MSG_W-1]) begin
        check_message(e, {turn_seq[e][SEQ_W-1:TOD_MF_BITS], TOD_MF_BITS'(0)});
      end
    end
  endtask

  // One process drives the cycles and the scenario waits on it. Verilator inlines a task at
  // every call, so calling the whole cycle from each step of a scenario would compile it
  // dozens of times over.
  event cycle_done;
  bit   driving;

  task automatic step_cycle();
    @(cycle_done);
  endtask

  // A one-cycle step of end e's time, recorded by the cycle whose time it is applied with
  task automatic pulse_step(input int unsigned e);
    step_at[e].push_back(cycle);
    tod_step[e] = 1'b1;
    step_cycle();
    tod_step[e] = 1'b0;
  endtask

  task automatic run_multiframes(input int unsigned count);
    repeat (count * TOD_MF_FRAMES * FRAME_CYCLES) step_cycle();
  endtask

  function automatic int unsigned count_of(input int unsigned e, input string name);
    tod_evt_t one;
    int unsigned position;
    one = '0;
    case (name)
      "sample":       one.sample = 1'b1;
      "msg_drop":     one.msg_drop = 1'b1;
      "no_stamp":     one.no_stamp = 1'b1;
      "stamp_path":   one.stamp_path = 1'b1;
      "fwd_invalid":  one.fwd_invalid = 1'b1;
      "fwd_stale":    one.fwd_stale = 1'b1;
      "fwd_mismatch": one.fwd_mismatch = 1'b1;
      "path_diff":    one.path_diff = 1'b1;
      default:        one.step = 1'b1;
    endcase
    position = 0;
    for (int r = 0; r < TOD_EVT_W; r++) if (one[r]) position = r;
    return reason_count[e][position];
  endfunction

  function automatic void show_counts(input string label);
    for (int e = 0; e < ENDS; e++) begin
      $display(
          "%s end %0d: samples %0d (exact %0d, saturated %0d), drops %0d, no_stamp %0d, stamp_path %0d, fwd_invalid %0d, fwd_stale %0d, fwd_mismatch %0d, path_diff %0d, step %0d",
          label, e, count_of(e, "sample"), exact[e], saturated[e], count_of(e, "msg_drop"),
          count_of(e, "no_stamp"), count_of(e, "stamp_path"), count_of(e, "fwd_invalid"), count_of(
          e, "fwd_stale"), count_of(e, "fwd_mismatch"), count_of(e, "path_diff"), count_of(
          e, "step"));
    end
  endfunction

  // A message is dropped only when a gap, a sequence jump or a bad CRC cuts it
  task automatic expect_no_drops(input string label);
    for (int e = 0; e < ENDS; e++) begin
      if (count_of(e, "msg_drop") != 0)
        error($sformatf("%s: end %0d dropped %0d messages", label, e, count_of(e, "msg_drop")));
    end
  endtask

  // Expect a count to grow during a phase, and only the named reasons to appear in it
  task automatic phase(input string label, input int unsigned count, input string reason,
                       input int unsigned end_checked);
    int unsigned earlier_count, samples_earlier;
    earlier_count = count_of(end_checked, reason);
    run_multiframes(count);
    if (count_of(end_checked, reason) == earlier_count)
      error($sformatf("%s: no %s at end %0d", label, reason, end_checked));
    show_counts(label);
  endtask

  task automatic settle_and_expect_samples(input string label, input int unsigned count);
    int unsigned earlier_count[ENDS];
    for (int e = 0; e < ENDS; e++) earlier_count[e] = count_of(e, "sample");
    run_multiframes(count);
    for (int e = 0; e < ENDS; e++) begin
      if (count_of(e, "sample") < earlier_count[e] + count - 3)
        error($sformatf(
              "%s: end %0d gave %0d samples in %0d multiframes",
              label,
              e,
              count_of(
                  e, "sample"
              ) - earlier_count[e],
              count
              ));
    end
    show_counts(label);
  endtask


  // Run until end e is handed the far end's frame j of a multiframe with the flag high
  task automatic wait_far_frame(input int unsigned e, input int unsigned j,
                                output logic [SEQ_W-1:0] s);
    do step_cycle(); while (!(far_frame[e] && far_report_ok[e] &&
                              far_seq[e][TOD_MF_BITS-1:0] == TOD_MF_BITS'(j)));
    s = {far_seq[e][SEQ_W-1:TOD_MF_BITS], TOD_MF_BITS'(0)};
  endtask

  // Run until end e takes an arrival stamp
  task automatic wait_arrival(input int unsigned e, output logic [SEQ_W-1:0] s,
                              output int unsigned path);
    do step_cycle(); while (arrival[e] == '0);
    for (int p = NUM_PATHS - 1; p >= 0; p--) begin
      if (arrival[e][p]) begin
        path = p;
        s    = arrival_seq[e][p];
      end
    end
  endtask

  function automatic int unsigned outcomes_of(input int unsigned e);
    int unsigned total;
    total = 0;
    for (int r = 0; r < TOD_EVT_W; r++) total += reason_count[e][r];
    return total;
  endfunction

  // A job dropped by a receive-side event gives no sample, no reason and no dropped message
  task automatic expect_job_dropped(input string label);
    int unsigned earlier_count;
    earlier_count = outcomes_of(0);
    repeat (300) step_cycle();
    if (outcomes_of(0) != earlier_count) error($sformatf("%s: the dropped job gave an outcome", label));
    if (status[0].meas_valid) error($sformatf("%s: measurement kept", label));
  endtask

  // After a change of k, both ends settle on path k and give samples there again
  task automatic expect_time_path(input string label, input int unsigned count,
                                  input int unsigned path);
    int unsigned earlier_count[ENDS];
    run_multiframes(count);
    for (int e = 0; e < ENDS; e++) earlier_count[e] = count_of(e, "sample");
    run_multiframes(3);
    for (int e = 0; e < ENDS; e++) begin
      if (count_of(e, "sample") == earlier_count[e])
        error($sformatf("%s: end %0d gave no sample on path %0d", label, e, path));
      else if (32'(sample[e].path) != path)
        error($sformatf("%s: end %0d samples path %0d, expected %0d", label, e, sample[e].path, path));
      if (!status[e].tx_path_valid || 32'(status[e].tx_path) != path)
        error($sformatf("%s: end %0d sends TM on path %0d", label, e, status[e].tx_path));
    end
    show_counts(label);
  endtask

  initial begin
    int offset_ns;
    int unsigned path_pref;
    int unsigned drops;
    int unsigned earlier_count;
    int unsigned arrival_path;
    logic [SEQ_W-1:0] s;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tb_tod";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "clean";
    if (!$value$plusargs("multiframes=%d", multiframes)) multiframes = 8;
    if (!$value$plusargs("offset_ns=%d", offset_ns)) offset_ns = 1500;
    if (!$value$plusargs("path=%d", path_pref)) path_pref = 0;
    offset_lsb = big_t'(offset_ns) * 65536 + big_t'($urandom_range(65535));
    if (scenario == "saturation") offset_lsb = big_t'(70_000) * LSB_PER_SEC;
    if (scenario == "saturation_neg") offset_lsb = -big_t'(70_000) * LSB_PER_SEC;
    if (scenario == "range_edge") offset_lsb = big_t'(65_536) * LSB_PER_SEC;

    cycle = 0;
    for (int e = 0; e < ENDS; e++) begin
      tx_rst_n[e]      = 1'b0;
      rx_rst_n[e]      = 1'b0;
      tod_step[e]      = 1'b0;
      cfg[e]           = '0;
      cfg[e].tod_en    = 1'b1;
      cfg[e].tod_path  = PATH_IDX_W'(path_pref % NUM_PATHS);
      preset_load[e]   = 1'b0;
      turn[e]          = 1'b0;
      turn_seq[e]      = '0;
      seq_next[e]      = (e == 0) ? 16'h0F80 : 16'h7F00 + SEQ_W'($urandom_range(127));
      frame_phase[e]   = (e == 0) ? 0 : $urandom_range(FRAME_CYCLES - 1);
      sending[e]       = '1;
      own_report[e]    = '{rv: 1'b1, rt: 1'b0, rdef: '0};
      depart[e]        = 1'b0;
      arrival[e]       = '0;
      arrival_seq[e]   = '0;
      locked[e]        = '1;
      id_mismatch[e]   = '0;
      aligned[e]       = 1'b1;
      realign[e]       = 1'b0;
      far_frame[e]     = 1'b0;
      far_seq[e]       = '0;
      far_td[e]        = '0;
      far_report[e]    = '0;
      far_report_ok[e] = 1'b0;
      drop_arrival[e]  = 1'b0;
      wrong_path[e]    = 1'b0;
      corrupt_td[e]    = 1'b0;
      gap_frame[e]     = 1'b0;
      msg_bits[e]      = '0;
      far_copy[e]      = '1;
      forge[e]         = 1'b0;
      forging[e]       = 1'b0;
      forge_other_path[e] = 1'b0;
      // Whole-cycle delays that differ per path, up to 2,000 cycles (4.4 us)
      for (int p = 0; p < NUM_PATHS; p++) delay_cycles[e][p] = 40 + $urandom_range(1960);
    end
    // The true asymmetry of each path, in LSB
    for (int e = 0; e < ENDS; e++) begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        cfg[e].tod_asym[p] = TOD_ASYM_W'((big_t'(delay_cycles[e][p]) -
            big_t'(delay_cycles[1-e][p])) * CYCLE_LSB);
      end
    end
    driving = 1'b1;
    repeat (4) step_cycle();
    for (int e = 0; e < ENDS; e++) begin
      tx_rst_n[e] = 1'b1;
      rx_rst_n[e] = 1'b1;
    end

    // Warm-up: the first messages carry no measurement or find no stamp
    run_multiframes(3);
    show_counts("warm-up");
    settle_and_expect_samples("running", multiframes);
    expect_no_drops("clean lines");

    case (scenario)
      "clean", "saturation", "saturation_neg", "range_edge": ;

      "no_stamp": begin
        drop_arrival[0] = 1'b1;
        phase("arrival lost", 2, "no_stamp", 0);
        drop_arrival[0] = 1'b0;
      end

      "stamp_path": begin
        wrong_path[0] = 1'b1;
        phase("arrival on another path", 2, "stamp_path", 0);
        wrong_path[0] = 1'b0;
      end

      "path_diff": begin
        // End 1 moves to another time path while end 0 keeps its own
        cfg[1].tod_path = PATH_IDX_W'((path_pref + 1) % NUM_PATHS);
        phase("paths differ", 4, "path_diff", 0);
        cfg[1].tod_path = PATH_IDX_W'(path_pref % NUM_PATHS);
      end

      "step": begin
        run_multiframes(1);
        pulse_step(0);
        phase("step", 3, "step", 0);
      end

      "drop": begin
        corrupt_td[0] = 1'b1;
        phase("bad CRC", 2, "msg_drop", 0);
        drops = count_of(0, "msg_drop");
        gap_frame[0] = 1'b1;
        repeat (FRAME_CYCLES * 40) step_cycle();
        gap_frame[0] = 1'b0;
        run_multiframes(2);
        if (count_of(0, "msg_drop") == drops) error("gap: no msg_drop at end 0");
        show_counts("gap");

        // End 1 jumps from frame 40 to frame 2 of the next multiframe and no path passes that
        // frame 2, so end 0 loses the message in progress and the one it would have started
        drops = count_of(0, "msg_drop");
        do step_cycle(); while (!(turn[1] && turn_seq[1][TOD_MF_BITS-1:0] == TOD_MF_BITS'(40)));
        seq_next[1]  = {turn_seq[1][SEQ_W-1:TOD_MF_BITS] + 1'b1, TOD_MF_BITS'(TOD_MSG_FIRST)};
        gap_frame[0] = 1'b1;
        do step_cycle(); while (!turn[1]);
        gap_frame[0] = 1'b0;
        run_multiframes(2);
        drops = count_of(0, "msg_drop") - drops;
        if (drops != 2)
          error($sformatf("jump to a frame 2 without a path: %0d drops at end 0", drops));
        show_counts("jump");
      end

      "stale": begin
        // End 0's sequence jumps by 128 time frames, so end 1's forward part is too old
        seq_next[0] = seq_next[0] + 16'h4000;
        phase("sequence jump", 2, "fwd_stale", 0);
      end

      "mismatch": begin
        // A transmit reset of end 0 clears its record of time frames
        tx_rst_n[0] = 1'b0;
        step_cycle();
        tx_rst_n[0] = 1'b1;
        phase("transmit reset", 3, "fwd_mismatch", 0);
      end

      "disable": begin
        // Both ends off for two multiframes, then on again
        cfg[0].tod_en = 1'b0;
        cfg[1].tod_en = 1'b0;
        run_multiframes(2);
        if (status[0].meas_valid || status[1].meas_valid) error("measurement kept while off");
        cfg[0].tod_en = 1'b1;
        cfg[1].tod_en = 1'b1;
        phase("enabled again", 3, "fwd_invalid", 0);
      end

      "path_change": begin
        // End 0 finds k bad at its read pointer: end 0 moves at once, end 1 once the report
        // reaches it, both to the lowest good path
        own_report[0].rdef[path_pref] = 1'b1;
        expect_time_path("receive failure at end 0", 3, 0);
        own_report[0].rdef[path_pref] = 1'b0;
        expect_time_path("path good again", 3, path_pref);

        // End 0 stops sending on k, so end 1 unlocks it and marks it in its own report
        sending[0][path_pref]         = 1'b0;
        locked[1][path_pref]          = 1'b0;
        own_report[1].rdef[path_pref] = 1'b1;
        expect_time_path("path removed", 3, 0);
        sending[0][path_pref]         = 1'b1;
        locked[1][path_pref]          = 1'b1;
        own_report[1].rdef[path_pref] = 1'b0;
        expect_time_path("path added", 3, path_pref);

        // Software moves tod_path at both ends
        cfg[0].tod_path = PATH_IDX_W'((path_pref + 1) % NUM_PATHS);
        cfg[1].tod_path = PATH_IDX_W'((path_pref + 1) % NUM_PATHS);
        expect_time_path("tod_path changed", 3, (path_pref + 1) % NUM_PATHS);

        // No valid report at end 0: no k, so end 1 finds TV clear
        own_report[0].rv = 1'b0;
        phase("report invalid", 2, "no_stamp", 1);
        if (status[0].tx_path_valid) error("end 0 kept a time path with its report invalid");
        own_report[0].rv = 1'b1;
        expect_time_path("report valid again", 3, (path_pref + 1) % NUM_PATHS);
      end

      "rx_drops": begin
        // A stamp dropped by an unlock and by a disagreeing word 0 of its path
        wait_arrival(0, s, arrival_path);
        no_sample[0][s] = 1'b1;
        step_cycle();
        locked[0][arrival_path] = 1'b0;
        step_cycle();
        locked[0][arrival_path] = 1'b1;
        phase("path unlocked", 2, "no_stamp", 0);
        wait_arrival(0, s, arrival_path);
        no_sample[0][s] = 1'b1;
        step_cycle();
        id_mismatch[0][arrival_path] = 1'b1;
        step_cycle();
        id_mismatch[0][arrival_path] = 1'b0;
        phase("word 0 disagrees", 2, "no_stamp", 0);

        // A realignment and a fall of ALIGNED in the middle of a message drop it, the stamps
        // and the measurement, so end 1 next finds MV clear
        wait_far_frame(0, 60, s);
        no_sample[0][s] = 1'b1;
        drops = count_of(0, "msg_drop");
        realign[0] = 1'b1;
        step_cycle();
        realign[0] = 1'b0;
        run_multiframes(2);
        if (count_of(0, "msg_drop") == drops) error("realignment: no msg_drop at end 0");
        show_counts("realignment");
        wait_far_frame(0, 60, s);
        no_sample[0][s] = 1'b1;
        drops = count_of(0, "msg_drop");
        earlier_count = count_of(1, "fwd_invalid");
        aligned[0] = 1'b0;
        repeat (3) step_cycle();
        aligned[0] = 1'b1;
        run_multiframes(3);
        if (count_of(0, "msg_drop") == drops) error("ALIGNED fell: no msg_drop at end 0");
        if (count_of(1, "fwd_invalid") == earlier_count) error("ALIGNED fell: no fwd_invalid at end 1");
        show_counts("ALIGNED fell");

        // The same events while a job runs end it with no outcome at all
        wait_far_frame(0, TOD_MSG_LAST, s);
        no_sample[0][s] = 1'b1;
        step_cycle();
        realign[0] = 1'b1;
        step_cycle();
        realign[0] = 1'b0;
        expect_job_dropped("realignment in a job");
        run_multiframes(2);
        wait_far_frame(0, TOD_MSG_LAST, s);
        no_sample[0][s] = 1'b1;
        repeat (40) step_cycle();
        aligned[0] = 1'b0;
        step_cycle();
        aligned[0] = 1'b1;
        expect_job_dropped("ALIGNED fell in a job");
        run_multiframes(2);
        wait_far_frame(0, TOD_MSG_LAST, s);
        no_sample[0][s] = 1'b1;
        repeat (110) step_cycle();
        cfg[0].tod_en = 1'b0;
        step_cycle();
        cfg[0].tod_en = 1'b1;
        expect_job_dropped("tod_en cleared in a job");
        settle_and_expect_samples("after the drops", 4);

        // A receive reset clears the stamps, the measurement, the copy of the far end's
        // report and the last sample. With no valid report from end 1 to refill the copy
        // (once those already on the line have arrived), end 0 then has no good path.
        own_report[1].rv = 1'b0;
        repeat (TOD_MF_FRAMES / 2 * FRAME_CYCLES) step_cycle();
        rx_rst_n[0] = 1'b0;
        repeat (2) step_cycle();
        rx_rst_n[0] = 1'b1;
        step_cycle();
        if (status[0].sample_valid || status[0].meas_valid)
          error("receive reset kept the sample or the measurement");
        run_multiframes(1);
        if (status[0].tx_path_valid) error("end 0 kept k with no valid report from end 1");
        own_report[1].rv = 1'b1;
        phase("receive reset", 3, "fwd_invalid", 1);
      end

      "aged": begin
        // End 1 takes no stamp for four multiframes, so its measurement grows too old to send
        drop_arrival[1] = 1'b1;
        phase("measurement aged", 6, "fwd_invalid", 0);
        drop_arrival[1] = 1'b0;
        settle_and_expect_samples("stamps again", 4);

        // A gap over frame 2 of a multiframe: no message starts, and one drop is counted
        // because end 1 was sending messages
        do step_cycle(); while (!(turn[1] && turn_seq[1][TOD_MF_BITS-1:0] == TOD_MF_BITS'(1)));
        drops = count_of(0, "msg_drop");
        gap_frame[0] = 1'b1;
        repeat (3 * FRAME_CYCLES) step_cycle();
        gap_frame[0] = 1'b0;
        run_multiframes(1);
        if (count_of(0, "msg_drop") != drops + 1) error("gap over frame 2: not one msg_drop at end 0");
        settle_and_expect_samples("after the gap", 4);

        // End 1 alone switched off: its frames carry V clear, which end 0 does not count
        drops = count_of(0, "msg_drop");
        cfg[1].tod_en = 1'b0;
        run_multiframes(3);
        if (count_of(0, "msg_drop") != drops) error("a message with V clear counted as dropped");
        if (status[0].far_on) error("end 0 still sees messages from end 1");
        cfg[1].tod_en = 1'b1;
        show_counts("far end off");
      end

      "forged": begin
        // End 1's next message is replaced by one whose forward part names end 0's last time
        // frame on the wrong path, then by one whose MSEQ is not a time frame
        forge_mseq[0] = last_time_frame[0] - SEQ_W'(TOD_MF_FRAMES);
        forge_other_path[0] = 1'b1;
        forge[0] = 1'b1;
        earlier_count = count_of(0, "fwd_mismatch");
        do step_cycle(); while (forge[0]);
        no_sample[0][forged_seq[0]] = 1'b1;
        do wait_far_frame(0, TOD_MSG_LAST, s); while (s != forged_seq[0]);
        repeat (300) step_cycle();
        if (count_of(0, "fwd_mismatch") != earlier_count + 1)
          error("forward part on the wrong path: no fwd_mismatch at end 0");

        forge_mseq[0] = last_time_frame[0] - SEQ_W'(TOD_MF_FRAMES) + SEQ_W'(5);
        forge_other_path[0] = 1'b0;
        forge[0] = 1'b1;
        earlier_count = count_of(0, "fwd_mismatch");
        do step_cycle(); while (forge[0]);
        no_sample[0][forged_seq[0]] = 1'b1;
        do wait_far_frame(0, TOD_MSG_LAST, s); while (s != forged_seq[0]);
        repeat (300) step_cycle();
        if (count_of(0, "fwd_mismatch") != earlier_count + 1)
          error("MSEQ off a time frame: no fwd_mismatch at end 0");
        show_counts("forged");
      end

      "step_job": begin
        // Steps of end 0 while a job runs: during the conversion of m, which still stores m
        // with its step flag, and during the sample arithmetic, 104 cycles after the start
        wait_far_frame(0, TOD_MSG_LAST, s);
        no_sample[0][s] = 1'b1;
        earlier_count = count_of(0, "step");
        repeat (50) step_cycle();
        pulse_step(0);
        repeat (250) step_cycle();
        if (count_of(0, "step") != earlier_count + 1) error("step in the conversion: no step at end 0");
        if (!status[0].meas_valid) error("step in the conversion: no measurement stored");
        phase("far end sees MS", 2, "step", 1);
        settle_and_expect_samples("after the first step", 4);

        wait_far_frame(0, TOD_MSG_LAST, s);
        no_sample[0][s] = 1'b1;
        earlier_count = count_of(0, "step");
        repeat (4 + 104 + 5) step_cycle();
        pulse_step(0);
        repeat (150) step_cycle();
        if (count_of(0, "step") != earlier_count + 1) error("step in the sample: no step at end 0");
        show_counts("step in the sample");
      end

      "step_reset": begin
        // A step of end 0 in the cycle of a receive reset: the transmit half still marks the
        // time frames it has sent, so samples on their forward parts are steps
        do step_cycle(); while (!depart[0]);
        rx_rst_n[0] = 1'b0;
        pulse_step(0);
        rx_rst_n[0] = 1'b1;
        phase("step in a receive reset", 3, "step", 0);
        settle_and_expect_samples("after the receive reset", 4);

        // A step of end 0 just before a transmit reset, while end 0 holds the stamp that its
        // next measurement rests on: that measurement still leaves with MS. The reset falls
        // after frame 117 of end 0, so that it cuts no message.
        do begin
          wait_arrival(0, s, arrival_path);
          do step_cycle();
          while (!(turn[0] && turn_seq[0][TOD_MF_BITS-1:0] > TOD_MF_BITS'(TOD_MSG_LAST)) &&
                 !(far_frame[0] && far_seq[0] == s + SEQ_W'(TOD_MSG_LAST)));
        end while (!turn[0] || far_frame[0]);
        pulse_step(0);
        tx_rst_n[0] = 1'b0;
        step_cycle();
        tx_rst_n[0] = 1'b1;
        phase("step before a transmit reset", 3, "step", 1);
      end

      "preset": begin
        // A preset of end 0's sequence number in the middle of its message clears its record,
        // so the forward parts that end 1 sends about earlier time frames no longer match,
        // and end 1 drops the message that the jump cuts
        do step_cycle(); while (!(turn[0] && turn_seq[0][TOD_MF_BITS-1:0] == TOD_MF_BITS'(60)));
        drops = count_of(1, "msg_drop");
        preset_load[0] = 1'b1;
        step_cycle();
        preset_load[0] = 1'b0;
        seq_next[0] = seq_next[0] + 16'h0040;
        phase("sequence preset", 3, "fwd_mismatch", 0);
        if (count_of(1, "msg_drop") == drops) error("sequence preset: no msg_drop at end 1");
        settle_and_expect_samples("after the preset", 4);

        // A preset just before a message from end 1 completes: no time frame has started
        // since, so the forward part fails reason 5 whatever it names. The preset moves end
        // 0 past frame 117, because a message cut by a preset is not one the testbench can
        // decode.
        wait_far_frame(0, TOD_MSG_LAST - 1, s);
        preset_load[0] = 1'b1;
        step_cycle();
        preset_load[0] = 1'b0;
        if (seq_next[0][TOD_MF_BITS-1:0] <= TOD_MF_BITS'(TOD_MSG_LAST))
          seq_next[0] = {seq_next[0][SEQ_W-1:TOD_MF_BITS], TOD_MF_BITS'(120)};
        earlier_count = count_of(0, "fwd_mismatch");
        no_sample[0][s] = 1'b1;
        repeat (FRAME_CYCLES + 300) step_cycle();
        if (count_of(0, "fwd_mismatch") != earlier_count + 1)
          error("preset before a message: no fwd_mismatch at end 0");
        show_counts("preset before a message");
      end

      default: error($sformatf("unknown scenario %s", scenario));
    endcase

    if (scenario != "clean") settle_and_expect_samples("recovered", multiframes);
    if (scenario inside {"clean", "saturation", "saturation_neg", "range_edge", "no_stamp",
                         "stamp_path", "path_diff", "step", "step_job"})
      expect_no_drops("the end");

    for (int e = 0; e < ENDS; e++) begin
      if (msg_count[e] < multiframes)
        error($sformatf("end %0d sent %0d messages", e, msg_count[e]));
      if (scenario inside {"saturation", "saturation_neg"} && saturated[e] == 0)
        error($sformatf("end %0d: no saturated sample", e));
      if (!(scenario inside {"saturation", "saturation_neg", "range_edge"}) && exact[e] == 0)
        error($sformatf("end %0d: no sample compared with the true offset", e));
    end
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s: %s", test_name, first_error);
    $finish;
  end

  // Placed after the scenario's own process, so that the scenario keeps its random seed
  initial begin
    wait (driving);
    forever begin
      drive_cycle();
      ->cycle_done;
    end
  end

endmodule

// bl_stripe: member frames on every line against the reference model
module tb_stripe #(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
);
  import bl_pkg::*;

  localparam int unsigned ROWS = FRAME_WORDS - OH_WORDS;
  localparam logic [MAX_PATHS-1:0] PATH_MASK = MAX_PATHS'((1 << NUM_PATHS) - 1);
  localparam int unsigned RATE_DEN = 1000;
  localparam int unsigned TX_DEPTH_MAX = 64;

  logic                               clk;
  logic                               rst_n;
  cfg_t                               cfg;
  cmd_t                               cmd;
  jc_t                                jc_next;
  logic                               map_jc_load;
  jc_t                                map_jc;
  logic                               row_valid;
  logic                               row_ready;
  logic                               row_first;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] row_data;
  msg_t                               req_msg;
  msg_t                               rsp_msg;
  report_t                            report;
  logic                               frame_start;
  logic                               report_sample;
  logic [    SEQ_W-1:0]               frame_seq;
  logic [    SEQ_W-1:0]               turn_seq;
  logic [NUM_PATHS-1:0]               tod_sending;
  logic [     TD_W-1:0]               td;
  logic                               tm_valid;
  logic [ PATH_IDX_W-1:0]             tm_path;
  logic                               tod_depart;
  logic [NUM_PATHS-1:0]               tx_valid;
  logic [NUM_PATHS-1:0]               tx_ready;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] tx_data;
  logic [NUM_PATHS-1:0]               evt_frame_tx;
  logic [NUM_PATHS-1:0]               evt_underrun;
  logic [NUM_PATHS-1:0]               evt_stuck;

  bl_stripe #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_cmd         (cmd),
      .i_jc_next     (jc_next),
      .o_map_jc_load (map_jc_load),
      .o_map_jc      (map_jc),
      .i_row_valid   (row_valid),
      .o_row_ready   (row_ready),
      .i_row_first   (row_first),
      .i_row_data    (row_data),
      .i_req_msg     (req_msg),
      .i_rsp_msg     (rsp_msg),
      .i_report      (report),
      .o_frame_start (frame_start),
      .o_report_sample(report_sample),
      .o_frame_seq   (frame_seq),
      .o_turn_seq    (turn_seq),
      .o_tod_sending (tod_sending),
      .i_td          (td),
      .i_tm_valid    (tm_valid),
      .i_tm_path     (tm_path),
      .o_tod_depart  (tod_depart),
      .o_tx_valid    (tx_valid),
      .i_tx_ready    (tx_ready),
      .o_tx_data     (tx_data),
      .o_evt_frame_tx(evt_frame_tx),
      .o_evt_underrun(evt_underrun),
      .o_evt_stuck   (evt_stuck)
  );

  // Test knobs
  string                       test_name;
  string                       mode;
  int unsigned                 frames;
  int unsigned                 rate;
  int unsigned                 hold_percent;
  int unsigned                 event_frame;
  int unsigned                 event_path;
  int unsigned                 enable_back;
  int unsigned                 drain_path;
  int unsigned                 stall_cycles;
  logic        [    SEQ_W-1:0] switch_seq;
  logic        [    SEQ_W-1:0] preset_value;
  logic        [MAX_PATHS-1:0] enable_start;
  logic        [MAX_PATHS-1:0] mask_old;
  logic        [MAX_PATHS-1:0] mask_new;
  par_t                        par_field;
  int unsigned                 par_from;
  int unsigned                 par_until;
  int unsigned                 par_hold_percent;
  int unsigned                 watchdog_cycles;
  int unsigned                 report_pct;
  bit                          shared_cadence;
  int unsigned                 rejoin_off;
  int unsigned                 rejoin_on;

  // Frame records, indexed by frame number since reset
  jc_t                         jc_of               [        $];
  logic        [    SEQ_W-1:0] seq_of              [        $];
  msg_t                        req_of              [        $];
  msg_t                        rsp_of              [        $];
  report_t                     report_of           [        $];
  int                          frame_of_seq        [int];

  // Time bits sampled at each turn, indexed like the frames
  bit                          tod_random;
  logic        [     TD_W-1:0] td_of               [        $];
  bit                          tm_valid_of         [        $];
  logic        [PATH_IDX_W-1:0] tm_path_of         [        $];
  logic        [    SEQ_W-1:0] turn_seq_of         [        $];
  logic        [NUM_PATHS-1:0] sending_of          [        $];
  logic        [NUM_PATHS-1:0] began_of            [int];
  int unsigned                 tm_words;
  int unsigned                 td_words;
  int unsigned                 departures;
  bit                          depart_due;
  int unsigned                 depart_time;
  int unsigned                 tod_delayed;

  // Model state
  int unsigned                 cycle;
  int unsigned                 cycles_out_of_reset;
  int unsigned                 reset_cycles;
  bit                          reset_done;
  int unsigned                 frames_started;
  int unsigned                 jc_update_at;
  int unsigned                 revive_at;
  int unsigned                 map_loads;
  int unsigned                 map_frame;
  int unsigned                 map_row;
  logic        [    SEQ_W-1:0] seq_expected;
  bit                          hold_rows;
  int unsigned                 line_phase          [NUM_PATHS];
  bit                          line_dead           [NUM_PATHS];
  int                          rx_frame            [NUM_PATHS];
  int unsigned                 rx_word             [NUM_PATHS];
  bit                          rx_open             [NUM_PATHS];
  int unsigned                 rx_frames           [NUM_PATHS];
  int unsigned                 rx_words            [NUM_PATHS];
  int unsigned                 frame_events        [NUM_PATHS];
  int unsigned                 underruns           [NUM_PATHS];
  int unsigned                 stucks              [NUM_PATHS];
  int unsigned                 joins               [NUM_PATHS];
  int unsigned                 stuff_words;
  int unsigned                 lane_words;
  int unsigned                 parity_words        [NUM_PATHS];
  bit                          report_first;
  int unsigned                 report_words;
  int unsigned                 report_moved;

  // Join behind a draining path
  int unsigned                 stall_left;
  bit                          stall_done;
  bit                          join_released;
  bit                          join_base_taken;
  int                          join_lead;
  int                          drain_fill;
  int                          join_base_gap       [NUM_PATHS];
  int                          join_max_gap;

  // Paths disabled and enabled again in turn
  int unsigned                 rejoin_path;
  int unsigned                 rejoin_next;
  bit                          rejoin_due          [NUM_PATHS];
  int unsigned                 rejoins             [NUM_PATHS];
  int unsigned                 rejoins_total;
  int unsigned                 row_checks;

  initial clk = 1'b0;
  always #1111 clk = ~clk;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(watchdog_cycles)) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  // Registers may power up at random values, so the strobe is checked in reset only after
  // a clock edge with the reset asserted
  bit reset_edge_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_edge_seen <= 1'b1;
  end

  // Payload entity of lane k, row r of frame f, as the mapper model sends it
  function automatic logic [ENTITY_W-1:0] lane_entity(int unsigned f, int unsigned r,
                                                      int unsigned k);
    if (k >= bl_tlm_pkg::popcount(jc_of[f].mask)) return {16'hDEAD, 112'(k)};
    return {16'h5A5A, 32'(f), 16'(r), 16'(k), 48'h0123_4567_89AB};
  endfunction

  // Sequence number of frame f, before any preset
  function automatic logic [SEQ_W-1:0] plain_seq(int unsigned f);
    return SEQ_W'(f);
  endfunction

  // Parity field of frame f
  function automatic par_t scheduled_par(int unsigned f);
    if (f >= par_from && f < par_until) return par_field;
    return '0;
  endfunction

  // Path p carries the parity to the end of the run
  function automatic bit parity_held(int p);
    return par_field.valid && int'(par_field.idx) == p && par_until > frames + 8;
  endfunction

  // Path p carries the parity only for a while
  function automatic bit parity_removed(int p);
    return par_field.valid && int'(par_field.idx) == p && par_until <= frames + 8;
  endfunction

  function automatic jc_t make_jc(int unsigned f);
    jc_t value;
    int unsigned p;
    value = '0;
    case (mode)
      "switch": value.mask = bl_pkg::seq_ge(plain_seq(f), switch_seq) ? mask_new : mask_old;
      // Every path takes the parity for two frames, over random members
      "parity_sweep": begin
        value.par.valid = 1'b1;
        value.par.idx   = PATH_IDX_W'((f / 2) % NUM_PATHS);
        do begin
          value.mask = MAX_PATHS'($urandom) & PATH_MASK & ~par_onehot(value.par);
        end while (value.mask == '0);
      end
      default:  value.mask = mask_old;
    endcase
    if (mode != "parity_sweep") value.par = scheduled_par(f);
    p = bl_tlm_pkg::payload_entities(value.mask, FRAME_WORDS);
    value.cm = (f < 2) ? '0 : CM_W'($urandom_range(p));
    return value;
  endfunction

  function automatic msg_t make_msg();
    msg_t value;
    do value.mtype = msg_type_e'($urandom_range(15)); while (value.mtype inside {4'h4, 4'h5, 4'h7});
    value.txn   = 4'($urandom());
    value.arg   = 16'($urandom());
    return value;
  endfunction

  task automatic restart_model();
    jc_of.delete();
    seq_of.delete();
    req_of.delete();
    rsp_of.delete();
    report_of.delete();
    frame_of_seq.delete();
    td_of.delete();
    tm_valid_of.delete();
    tm_path_of.delete();
    turn_seq_of.delete();
    sending_of.delete();
    began_of.delete();
    depart_due = 0;
    for (int unsigned f = 0; f < frames + 8; f++) jc_of.push_back(make_jc(f));
    jc_of[1]        = jc_of[0];
    frames_started  = 0;
    jc_update_at    = 0;
    revive_at       = 0;
    map_loads       = 0;
    map_frame       = 0;
    map_row         = 0;
    seq_expected    = '0;
    hold_rows       = 0;
    stall_left      = 0;
    stall_done      = 0;
    join_released   = 0;
    join_base_taken = 0;
    join_max_gap    = 0;
    rejoin_path     = 1;
    rejoin_next     = event_frame;
    rejoins_total   = 0;
    row_checks      = 0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      rejoin_due[p] = 0;
      rejoins[p] = 0;
      rx_open[p] = 0;
      parity_words[p] = 0;
      rx_frames[p] = 0;
      rx_words[p] = 0;
      frame_events[p] = 0;
      line_dead[p] = 0;
      line_phase[p] = $urandom_range(RATE_DEN - 1);
    end
    jc_next = jc_of[0];
    req_msg = make_msg();
    rsp_msg = make_msg();
    report_first = 1;
  endtask

  // Path p carries the parity of frame f
  function automatic bit parity_of(int p, int f);
    return jc_of[f].par.valid && int'(jc_of[f].par.idx) == p;
  endfunction

  // Parity word of payload row r of frame f, from the lanes the mapper model drives
  function automatic logic [ENTITY_W-1:0] parity_entity(int unsigned f, int unsigned r);
    logic [ENTITY_W-1:0] sum;
    sum = '0;
    for (int unsigned k = 0; k < bl_tlm_pkg::popcount(jc_of[f].mask); k++) begin
      sum ^= lane_entity(f, r, k);
    end
    return sum;
  endfunction

  // TM of path p in frame f: the time path asked for at the turn, in a time frame only
  function automatic bit tm_expected(int p, int f);
    return tm_valid_of[f] && int'(tm_path_of[f]) == p && seq_of[f][6:0] == 7'd0;
  endfunction

  // Word 0 with the report and time bits that frame f sampled: RV and RT in bits 79 and 78,
  // TM in 77, TD in 76:75, RDEF in 71:64, and the ID CRC over 95:64 again
  function automatic logic [ENTITY_W-1:0] with_report(logic [ENTITY_W-1:0] word, int p, int f);
    word[79]    = report_of[f].rv;
    word[78]    = report_of[f].rt;
    word[77]    = tm_expected(p, f);
    word[76:75] = td_of[f];
    word[71:64] = report_of[f].rdef;
    word[63:48] = bl_tlm_pkg::crc16_field(64'(word[95:64]), 32);
    return word;
  endfunction

  // Word w of frame f on path p, from the reference model
  function automatic logic [ENTITY_W-1:0] expected_word(int p, int f, int unsigned w);
    bl_tlm_pkg::row_t    rows [$];
    bl_tlm_pkg::entity_t words[$];
    bl_tlm_pkg::row_t    row;
    if (w >= OH_WORDS && parity_of(p, f)) return parity_entity(f, w - OH_WORDS);
    // The frame is built with just the one row that word w needs
    if (w >= OH_WORDS) begin
      row = '0;
      for (int unsigned k = 0; k < NUM_PATHS; k++) row[k] = lane_entity(f, w - OH_WORDS, k);
      rows.push_back(row);
    end
    bl_tlm_pkg::build_member_frame(p, seq_of[f], jc_of[f+1], jc_of[f], req_of[f], rsp_of[f], rows,
                                   words);
    if (w == 0) return with_report(words[0], p, f);
    return words[(w<OH_WORDS)?w : OH_WORDS];
  endfunction

  // One word taken by line p
  task automatic check_word(int p);
    logic [ENTITY_W-1:0] want;
    bl_tlm_pkg::oh_info_t info;
    rx_words[p]++;
    // A path that stopped after a whole frame may come back on a later one
    if (rx_open[p] && rx_word[p] == 0 && mode == "withdraw_late" && p == int'(event_path)) begin
      info = bl_tlm_pkg::parse_overhead(tx_data[p], '0);
      if (info.fas_ok && info.id_ok && info.seq != seq_of[rx_frame[p]]) rx_open[p] = 0;
    end
    if (!rx_open[p]) begin
      info = bl_tlm_pkg::parse_overhead(tx_data[p], '0);
      if (!info.fas_ok || !info.id_ok)
        fail($sformatf("path %0d starts with %h, not a frame start", p, tx_data[p]));
      if (!frame_of_seq.exists(int'(info.seq)))
        fail($sformatf("path %0d starts on unknown sequence %0d", p, info.seq));
      rx_frame[p] = frame_of_seq[int'(info.seq)];
      rx_word[p]  = 0;
      rx_open[p]  = 1;
      joins[p]++;
    end
    want = expected_word(p, rx_frame[p], rx_word[p]);
    if (tx_data[p] !== want) begin
      fail($sformatf(
           "path %0d frame %0d word %0d: got %h, expected %h",
           p,
           rx_frame[p],
           rx_word[p],
           tx_data[p],
           want
           ));
    end
    if (rx_word[p] == 0 && report_of[rx_frame[p]] != '0) report_words++;
    if (rx_word[p] == 0) begin
      if (turn_seq_of[rx_frame[p]] !== seq_of[rx_frame[p]])
        fail($sformatf(
             "frame %0d: turn gave sequence %0d, the frame carries %0d",
             rx_frame[p],
             turn_seq_of[rx_frame[p]],
             seq_of[rx_frame[p]]
             ));
      if (!began_of.exists(rx_frame[p])) began_of[rx_frame[p]] = '0;
      began_of[rx_frame[p]][p] = 1'b1;
      if (td_of[rx_frame[p]] != '0) td_words++;
      // The line takes a word 0 with TM now, so the strobe must follow in the next cycle
      if (tx_data[p][77]) begin
        if (depart_due) fail($sformatf("path %0d: second word 0 with TM in one cycle", p));
        depart_due  = 1;
        depart_time = cycle;
        tm_words++;
      end
    end
    if (rx_word[p] >= OH_WORDS) begin
      if (parity_of(p, rx_frame[p])) parity_words[p]++;
      else if (want == STUFF_ENTITY) stuff_words++;
      else lane_words++;
    end
    rx_word[p]++;
    if (rx_word[p] == FRAME_WORDS) begin
      rx_word[p] = 0;
      rx_frame[p]++;
      rx_frames[p]++;
    end
  endtask

  // Next word of the stream for line p, counted from frame 0
  function automatic int line_position(int p);
    return int'(rx_frame[p]) * FRAME_WORDS + int'(rx_word[p]);
  endfunction

  // Words that line p still owes its cadence for held cycles
  function automatic int line_owed(int p);
    return int'(line_phase[p] / RATE_DEN);
  endfunction

  // Paths that run from reset to the end of the join test
  function automatic bit steady_line(int p);
    return enable_start[p] && p != int'(drain_path) && p != int'(event_path);
  endfunction

  // Every FIFO gets the same writes, so the joining FIFO holds as much as a
  // running one exactly when that line has taken every word before the
  // joining frame. Valid must rise in the cycle in which the slowest running
  // line gets there. We take the positions before this cycle's transfers
  // because the design has not seen them yet.
  task automatic check_join_release();
    bl_tlm_pkg::oh_info_t info;
    int join_start;
    int slowest;
    int written;
    if (join_released || !tx_valid[event_path]) return;

    info = bl_tlm_pkg::parse_overhead(tx_data[event_path], '0);
    if (!info.fas_ok || !info.id_ok || !frame_of_seq.exists(int'(info.seq)))
      fail($sformatf(
           "path %0d raises valid on %h, not a frame start", event_path, tx_data[event_path]));
    if (frame_of_seq[int'(info.seq)] != int'(event_frame) + 1)
      fail($sformatf(
           "path %0d joins at frame %0d, expected the next frame start %0d",
           event_path,
           frame_of_seq[int'(info.seq)],
           event_frame + 1
           ));
    join_start = (event_frame + 1) * FRAME_WORDS;

    slowest = -1;
    for (int p = 0; p < NUM_PATHS; p++)
      if (steady_line(p) && (slowest < 0 || line_position(p) < line_position(slowest))) slowest = p;
    join_lead = line_position(slowest) - join_start;
    if (join_lead < 0)
      fail($sformatf(
           "path %0d raises valid while path %0d still holds %0d words of earlier frames",
           event_path,
           slowest,
           -join_lead
           ));
    if (join_lead > 0)
      fail($sformatf(
           "path %0d raises valid only when path %0d is %0d words into frame %0d",
           event_path,
           slowest,
           join_lead,
           event_frame + 1
           ));

    // The case is only made if the draining FIFO was clearly the fullest
    drain_fill = int'(event_frame) * FRAME_WORDS - line_position(drain_path);
    written = int'(map_frame) * FRAME_WORDS + OH_WORDS + int'(map_row);
    if (drain_fill < written - join_start + 8)
      fail($sformatf(
           "test setup: draining path holds %0d words, joining path up to %0d",
           drain_fill,
           written - join_start
           ));
    join_released = 1;
  endtask

  // Once released, every ready of a running line and of the joining line is
  // a transfer. The gap between them, less the words each still owes for
  // held cycles, can then move only with the cadence phase, which is one
  // word either way of its value at the release.
  task automatic check_join_alignment();
    int joined;
    int gap;
    int drift;
    if (!join_released) return;

    joined = rx_open[event_path] ? line_position(event_path) : (event_frame + 1) * FRAME_WORDS;
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!steady_line(p)) continue;
      gap = line_position(p) - joined;
      if (!join_base_taken) begin
        join_base_gap[p] = gap + line_owed(p) - line_owed(event_path);
      end else begin
        drift = gap + line_owed(p) - line_owed(event_path) - join_base_gap[p];
        if (drift < -1 || drift > 1)
          fail($sformatf(
               "path %0d is %0d words from path %0d, %0d more than the cadences allow",
               event_path,
               gap,
               p,
               drift
               ));
      end
      if (gap > join_max_gap) join_max_gap = gap;
      if (-gap > join_max_gap) join_max_gap = -gap;
    end
    join_base_taken = 1;
  endtask

  // A path that raises valid again after a rejoin must hold exactly what the fullest running
  // FIFO holds. Every FIFO gets the same writes, so that is the case when the slowest running
  // line has taken every word before the joining frame and nothing of it, counted before
  // this cycle's transfers.
  task automatic check_rejoin_release(int p);
    bl_tlm_pkg::oh_info_t info;
    int join_start;
    int slowest;
    int lead;
    if (!rejoin_due[p] || !tx_valid[p]) return;

    info = bl_tlm_pkg::parse_overhead(tx_data[p], '0);
    if (!info.fas_ok || !info.id_ok || !frame_of_seq.exists(int'(info.seq)))
      fail($sformatf("path %0d raises valid on %h, not a frame start", p, tx_data[p]));
    join_start = frame_of_seq[int'(info.seq)] * FRAME_WORDS;

    slowest = -1;
    for (int q = 0; q < NUM_PATHS; q++) begin
      if (q == p || !cfg.tx_path_enable[q] || !rx_open[q] || rejoin_due[q]) continue;
      if (slowest < 0 || line_position(q) < line_position(slowest)) slowest = q;
    end
    if (slowest < 0) fail($sformatf("path %0d rejoins with no running path", p));
    lead = line_position(slowest) - join_start;
    if (lead != 0)
      fail($sformatf(
           "rejoin %0d of path %0d: its FIFO holds %0d words %s than that of path %0d",
           rejoins_total + 1,
           p,
           (lead < 0) ? -lead : lead,
           (lead < 0) ? "fewer" : "more",
           slowest
           ));
    rejoin_due[p] = 0;
    rejoins[p]++;
    rejoins_total++;
  endtask

  // Under one cadence every path that a line takes a word from in a cycle sends the same
  // word of the same frame as path 0
  task automatic check_same_row(int p, int taken);
    int reference;
    if (!shared_cadence || p == 0) return;
    reference = line_position(0) - 1;
    if (!(tx_ready[0] && tx_valid[0]))
      fail($sformatf("path %0d sends a word while path 0 does not", p));
    if (taken != reference)
      fail($sformatf(
           "path %0d sends frame %0d word %0d while path 0 sends frame %0d word %0d",
           p,
           taken / FRAME_WORDS,
           taken % FRAME_WORDS,
           reference / FRAME_WORDS,
           reference % FRAME_WORDS
           ));
    row_checks++;
  endtask

  // Standby paths 1 and up in turn: disabled at a frame start, enabled again some frames
  // later, once the path has stopped after a whole frame
  task automatic rejoin_step();
    int unsigned p;
    if (!frame_start || frames_started != rejoin_next) return;
    p = rejoin_path;
    if (cfg.tx_path_enable[p]) begin
      cfg.tx_path_enable[p] = 1'b0;
      rejoin_next = frames_started + rejoin_off;
    end else begin
      if (tx_valid[p] || rx_word[p] != 0)
        fail($sformatf(
             "path %0d still sends %0d frames after its disable, at word %0d",
             p,
             rejoin_off,
             rx_word[p]
             ));
      cfg.tx_path_enable[p] = 1'b1;
      rx_open[p] = 0;
      rejoin_due[p] = 1;
      rejoin_next = frames_started + rejoin_on;
      rejoin_path = (p + 1 == NUM_PATHS) ? 1 : p + 1;
    end
  endtask

  // Time bits and sending paths of the turn, in the cycle of the turn. The testbench plays
  // the time-of-day unit: its time is the cycle count, delayed by one cycle like the unit's.
  always @(posedge clk) begin
    tod_delayed <= cycle;
    if (rst_n && report_sample) begin
      td_of.push_back(td);
      tm_valid_of.push_back(tm_valid);
      tm_path_of.push_back(tm_path);
      turn_seq_of.push_back(turn_seq);
      sending_of.push_back(tod_sending);
    end
  end

  // JC hand-off to the mapper: the first frame's JC in the first cycle after
  // reset, then JC(s+1) with each frame start
  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_out_of_reset <= 0;
      if (map_jc_load) fail("mapper load during reset");
      if (row_ready) fail("row ready during reset");
    end else begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
      if (cycles_out_of_reset == 0 && !map_jc_load)
        fail("no mapper load in the first cycle after reset");
      if (map_jc_load) begin
        if (map_jc !== jc_of[map_loads])
          fail($sformatf("mapper load %0d: %h, expected %h", map_loads, map_jc, jc_of[map_loads]));
        if ((map_loads != 0) != frame_start)
          fail($sformatf("mapper load %0d out of step with the frame starts", map_loads));
        map_loads++;
      end else if (frame_start) begin
        fail("frame start without a mapper load");
      end
    end
  end

  // Falling edge: look at the outputs, account for the transfers of the
  // coming rising edge, then drive the next inputs
  always @(negedge clk) begin
    cmd = '0;

    if (reset_cycles > 0) begin
      rst_n = 1'b0;
      reset_cycles--;
      if (reset_cycles == 0) begin
        rst_n = 1'b1;
        restart_model();
      end
    end

    if (!rst_n) begin
      row_valid = 1'b0;
      tx_ready  = '0;
      if (tod_depart && reset_edge_seen) fail("departure strobe in reset");
    end else begin
      // Departure strobe one cycle after the handshake, stamped with the time of that cycle
      if (tod_depart !== depart_due)
        fail($sformatf("departure strobe %b, expected %b", tod_depart, depart_due));
      if (tod_depart) begin
        if (tod_delayed != depart_time)
          fail($sformatf("departure stamped at cycle %0d, the word left in cycle %0d",
                         tod_delayed, depart_time));
        departures++;
      end
      depart_due = 0;

      // Report of the receive side: a new value in report_pct % of the cycles. The first
      // frame takes the value of the first cycle out of reset.
      if ($urandom_range(99) < report_pct) report = report_t'($urandom);

      // Time bits of the time-of-day unit change in most cycles
      if (tod_random) begin
        td       = TD_W'($urandom);
        tm_valid = $urandom_range(9) != 0;
        tm_path  = PATH_IDX_W'($urandom_range(NUM_PATHS - 1));
      end
      if (report_first) begin
        report_of.push_back(report);
        report_first = 0;
      end

      // Frame start: record the frame, then move the gmp_ctl model on
      if (frame_start) begin
        if (frame_seq !== seq_expected)
          fail($sformatf(
               "frame %0d: sequence %0d, expected %0d", frames_started, frame_seq, seq_expected));
        if (jc_next !== jc_of[frames_started+1]) fail("JC schedule of the testbench out of step");
        req_msg = make_msg();
        rsp_msg = make_msg();
        seq_of.push_back(frame_seq);
        req_of.push_back(req_msg);
        rsp_of.push_back(rsp_msg);
        frame_of_seq[int'(frame_seq)] = frames_started;
        if (report !== report_of[frames_started]) report_moved++;
        frames_started++;
        seq_expected = seq_expected + 1'b1;
        jc_update_at = cycle + $urandom_range(FRAME_WORDS / 2 - 1, 1);
      end
      if (cycle == jc_update_at) jc_next = jc_of[frames_started+1];

      // Mapper model: a row every cycle unless held. The join test stalls
      // before the joining frame so that the running FIFOs drain well below
      // the draining one.
      if (mode == "join_drain" && !stall_done && map_frame == event_frame && map_row == ROWS - 1)
      begin
        stall_left = stall_cycles;
        stall_done = 1;
      end
      row_valid = !hold_rows && stall_left == 0;
      if (stall_left > 0) stall_left--;
      row_first = (map_row == 0);
      for (int unsigned k = 0; k < NUM_PATHS; k++) row_data[k] = lane_entity(map_frame, map_row, k);
      if (row_valid && row_ready) begin
        // The last row of a frame turns to the next one, whose sequence number and report
        // are fixed at this edge
        if (map_row == ROWS - 1) begin
          report_of.push_back(report);
          if (mode == "preset_turn" && map_frame == event_frame) begin
            cfg.seq_preset = preset_value;
            cmd.seq_preset_load = 1'b1;
            seq_expected = preset_value;
          end
        end
        map_row++;
        if (map_row == ROWS) begin
          map_row = 0;
          map_frame++;
        end
      end

      // Line cadences at one long-term rate: a held cycle only delays the
      // word, which the line makes up in its spare cycles. Under one cadence
      // every line follows line 0.
      for (int p = 0; p < NUM_PATHS; p++) begin
        int unsigned hold;
        if (shared_cadence && p != 0) begin
          tx_ready[p] = tx_ready[0];
          continue;
        end
        hold = (par_field.valid && int'(par_field.idx) == p) ? par_hold_percent : hold_percent;
        tx_ready[p] = 1'b0;
        if (!line_dead[p]) begin
          line_phase[p] += rate;
          if (line_phase[p] >= RATE_DEN && $urandom_range(99) >= hold) begin
            tx_ready[p] = 1'b1;
            line_phase[p] -= RATE_DEN;
          end
        end
      end

      if (mode == "join_drain") check_join_release();
      if (mode == "rejoin") for (int p = 1; p < NUM_PATHS; p++) check_rejoin_release(p);

      // Lines: transfers, events
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (tx_valid[p] && tx_ready[p]) begin
          check_word(p);
          check_same_row(p, line_position(p) - 1);
        end
        if (evt_frame_tx[p]) frame_events[p]++;
        if (evt_underrun[p]) begin
          underruns[p]++;
          rx_open[p] = 0;
        end
        if (evt_stuck[p]) begin
          stucks[p]++;
          rx_open[p] = 0;
          revive_at  = cycle + 50;
        end
      end

      if (mode == "join_drain") check_join_alignment();
      if (mode == "rejoin") rejoin_step();

      // Software takes the stuck path out, the line comes back, and the path
      // is enabled again
      if (mode == "stuck" && revive_at != 0) begin
        if (cycle == revive_at) cfg.tx_path_enable[event_path] = 1'b0;
        if (cycle == revive_at + 20) begin
          line_dead[event_path] = 0;
          cfg.tx_path_enable[event_path] = 1'b1;
        end
      end

      // The draining path's line stops with the joining path's enable and
      // comes back once the joining path has settled
      if (mode == "join_drain" && frame_start) begin
        if (frames_started == event_frame + 1) begin
          line_dead[drain_path] = 1;
          cfg.tx_path_enable[event_path] = 1'b1;
        end
        if (frames_started == event_frame + 6) line_dead[drain_path] = 0;
      end

      // A disable withdrawn within its frame, or only in the next one
      if ((mode == "withdraw" || mode == "withdraw_late") && enable_back != 0 &&
          cycle == enable_back)
        cfg.tx_path_enable[event_path] = 1'b1;

      scenario();
    end
  end

  // Sequence preset, path add, stuck line and starved rows at a frame start
  task automatic scenario();
    if (!frame_start || frames_started != event_frame) return;
    case (mode)
      "preset": begin
        cfg.seq_preset = preset_value;
        cmd.seq_preset_load = 1'b1;
        seq_expected = preset_value;
      end
      "join":       cfg.tx_path_enable[event_path] = 1'b1;
      "join_drain": cfg.tx_path_enable[drain_path] = 1'b0;
      "disable", "withdraw", "withdraw_late": begin
        cfg.tx_path_enable[event_path] = 1'b0;
        enable_back = cycle + ((mode == "withdraw") ? FRAME_WORDS / 4 : FRAME_WORDS + FRAME_WORDS / 4);
      end
      "stuck":      line_dead[event_path] = 1;
      "underrun":   hold_rows = 1;
      "reset":
      if (!reset_done) begin
        reset_done   = 1;
        reset_cycles = 3;
        rst_n        = 1'b0;
      end
      default:      ;
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "stripe";
    if (!$value$plusargs("mode=%s", mode)) mode = "plain";
    if (!$value$plusargs("frames=%d", frames)) frames = 12;
    if (!$value$plusargs("rate=%d", rate)) rate = 920;
    if (!$value$plusargs("hold=%d", hold_percent)) hold_percent = 4;
    if (!$value$plusargs("event_frame=%d", event_frame)) event_frame = 4;
    if (!$value$plusargs("event_path=%d", event_path)) event_path = NUM_PATHS - 1;
    enable_back = 0;
    if (!$value$plusargs("switch_seq=%d", switch_seq)) switch_seq = 6;
    if (!$value$plusargs("preset=%d", preset_value)) preset_value = 16'hFFFD;
    if (!$value$plusargs("enable=%h", enable_start)) enable_start = PATH_MASK;
    if (!$value$plusargs("mask_old=%h", mask_old)) mask_old = PATH_MASK;
    if (!$value$plusargs("mask_new=%h", mask_new)) mask_new = PATH_MASK;
    if (!$value$plusargs("par=%h", par_field)) par_field = '0;
    if (!$value$plusargs("par_from=%d", par_from)) par_from = 0;
    if (!$value$plusargs("par_until=%d", par_until)) par_until = '1;
    if (!$value$plusargs("par_hold=%d", par_hold_percent)) par_hold_percent = hold_percent;
    enable_start &= PATH_MASK;
    mask_old &= PATH_MASK;
    mask_new &= PATH_MASK;
    if (!$value$plusargs("drain_path=%d", drain_path)) drain_path = NUM_PATHS - 2;
    if (!$value$plusargs("stall=%d", stall_cycles)) stall_cycles = 20;
    if (!$value$plusargs("report_pct=%d", report_pct)) report_pct = 0;
    if (!$value$plusargs("rejoin_off=%d", rejoin_off)) rejoin_off = 3;
    if (!$value$plusargs("rejoin_on=%d", rejoin_on)) rejoin_on = 4;
    shared_cadence = $test$plusargs("shared_cadence");
    tod_random = $test$plusargs("tod");
    if (mode == "join" || mode == "join_drain") enable_start[event_path] = 1'b0;
    // A line that holds its ready must still be able to make up the words
    if (hold_percent > 0 && longint'(rate) * 100 >= longint'(100 - hold_percent) * RATE_DEN)
      fail($sformatf(
           "rate %0d with %0d %% holds leaves the line no room to catch up", rate, hold_percent));
    if (par_hold_percent > 0 && longint'(rate) * 100 >= longint'(100 - par_hold_percent) * RATE_DEN)
      fail($sformatf(
           "rate %0d with %0d %% holds leaves the parity line no room to catch up",
           rate,
           par_hold_percent
           ));
    watchdog_cycles = (frames + 6) * FRAME_WORDS * RATE_DEN / rate * 2 + 5000;

    cfg = '0;
    cfg.tx_path_enable = enable_start;
    cmd = '0;
    rst_n = 1'b0;
    row_valid = 1'b0;
    row_first = 1'b0;
    row_data = '0;
    tx_ready = '0;
    report = '0;
    report_words = 0;
    report_moved = 0;
    td = '0;
    tm_valid = 1'b0;
    tm_path = '0;
    tm_words = 0;
    td_words = 0;
    departures = 0;
    reset_done = 0;
    reset_cycles = 4;
    restart_model();
    wait (rst_n === 1'b1);
    if (mode == "reset") wait (reset_done && rst_n === 1'b1);

    if (mode == "underrun") begin
      wait (hold_rows);
      repeat (4 * TX_DEPTH_MAX) @(posedge clk);
    end else begin
      wait (frames_started >= frames + 2);
    end
    @(negedge clk);
    finish_checks();
  end

  // The paths named at a turn write that frame. A path that is dropped or reset after the
  // turn sends less, so those modes only check that no other path sends.
  task automatic check_sending();
    bit exact;
    exact = !(mode inside {"stuck", "underrun", "reset"});
    for (int f = 0; f + 3 < int'(frames_started); f++) begin
      logic [NUM_PATHS-1:0] began;
      began = began_of.exists(f) ? began_of[f] : '0;
      if ((began & ~sending_of[f]) != '0 || (exact && began != sending_of[f]))
        fail($sformatf(
             "frame %0d: paths %b named at the turn, paths %b sent its word 0",
             f,
             sending_of[f],
             began
             ));
    end
  endtask

  task automatic finish_checks();
    int unsigned sending;
    sending = 0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      bit dropped;
      dropped = (mode == "stuck" || mode == "disable") && p == int'(event_path);
      if (mode == "rejoin" && p != 0) dropped = 1;
      if (mode == "underrun") dropped = 1;
      if (cfg.tx_path_enable[p] && !dropped) begin
        sending++;
        if (rx_frames[p] < frames - event_frame - 2 && mode != "underrun")
          fail($sformatf("path %0d sent only %0d frames", p, rx_frames[p]));
        if (frame_events[p] < rx_frames[p] || frame_events[p] > rx_frames[p] + 1)
          fail($sformatf(
               "path %0d: %0d frame events for %0d frames", p, frame_events[p], rx_frames[p]));
      end
      if (mode != "underrun" && underruns[p] != 0) fail($sformatf("path %0d underran", p));
      if ((mode != "stuck" || p != int'(event_path)) && stucks[p] != 0)
        fail($sformatf("path %0d was dropped as stuck", p));
    end

    case (mode)
      "join":
      if (joins[event_path] != 1)
        fail($sformatf("added path %0d joined %0d times", event_path, joins[event_path]));
      "stuck": begin
        if (stucks[event_path] != 1)
          fail($sformatf("stuck path %0d alarmed %0d times", event_path, stucks[event_path]));
        // Every dropped path, a member or the parity path in force too, comes
        // back once its enable bit is cleared and set again
        if (joins[event_path] != 2)
          fail($sformatf("stuck path %0d joined %0d times", event_path, joins[event_path]));
        if (rx_frames[event_path] < 2)
          fail("stuck path sent no frame after it was enabled again");
      end
      "disable":
      if (mask_old[event_path] || parity_held(event_path)) begin
        // A member or parity path in force keeps sending whatever its enable bit
        if (rx_frames[event_path] < frames - 2)
          fail($sformatf("path %0d in force stopped after its enable was cleared", event_path));
      end else if (parity_removed(event_path)) begin
        // Disabled while it carried the parity: it sends the frame in which
        // the parity is gone, as a standby, and stops after it
        if (tx_valid[event_path]) fail("removed parity path still sends");
        if (rx_frames[event_path] != par_until + 1 || rx_word[event_path] != 0)
          fail($sformatf(
               "removed parity path stopped at frame %0d word %0d, expected after frame %0d",
               rx_frame[event_path],
               rx_word[event_path],
               par_until
               ));
      end else begin
        if (tx_valid[event_path]) fail("disabled path still sends");
        if (rx_word[event_path] != 0)
          fail($sformatf("disabled path stopped at word %0d", rx_word[event_path]));
        if (rx_frames[event_path] < event_frame) fail("disabled path stopped early");
      end
      // Withdrawn within the frame: the path never stops. Withdrawn after
      // the frame's last word: it stops there and joins again.
      "withdraw": begin
        if (joins[event_path] != 1)
          fail($sformatf(
               "path %0d joined %0d times after a disable withdrawn within its frame",
               event_path,
               joins[event_path]
               ));
        if (rx_frames[event_path] < frames - 2)
          fail($sformatf("path %0d sent only %0d frames", event_path, rx_frames[event_path]));
      end
      "withdraw_late": begin
        if (joins[event_path] != 2)
          fail($sformatf(
               "path %0d joined %0d times after a disable held past its frame",
               event_path,
               joins[event_path]
               ));
        if (rx_frames[event_path] >= frames)
          fail($sformatf("path %0d sent every frame although it stopped", event_path));
      end
      "join_drain": begin
        if (!join_released) fail($sformatf("path %0d never raised valid", event_path));
        if (joins[event_path] != 1)
          fail($sformatf("joining path %0d joined %0d times", event_path, joins[event_path]));
        if (tx_valid[drain_path]) fail("draining path still sends");
        if (rx_frames[drain_path] != event_frame || rx_word[drain_path] != 0)
          fail($sformatf(
               "draining path %0d stopped at frame %0d word %0d, expected after frame %0d",
               drain_path,
               rx_frame[drain_path],
               rx_word[drain_path],
               event_frame - 1
               ));
        $display(
            "join: slowest line %0d words in at release, draining FIFO %0d words, gap up to %0d",
            join_lead, drain_fill, join_max_gap);
      end
      "underrun": begin
        int unsigned total;
        total = 0;
        for (int p = 0; p < NUM_PATHS; p++) total += underruns[p];
        if (total == 0) fail("no underrun with the rows held back");
        if (tx_valid != '0) fail("a path still sends after its underrun");
      end
      "rejoin": begin
        for (int p = 1; p < NUM_PATHS; p++)
          if (joins[p] != rejoins[p] + 1)
            fail($sformatf("path %0d joined %0d times for %0d rejoins", p, joins[p], rejoins[p]));
        if (rejoins_total < (frames - event_frame) / (rejoin_off + rejoin_on) - 1)
          fail($sformatf("only %0d rejoins", rejoins_total));
        if (shared_cadence && row_checks == 0) fail("no row compared with path 0");
        $display("rejoin: %0d rejoins, %0d words compared with path 0", rejoins_total, row_checks);
      end
      "switch":
      if (stuff_words == 0 && mask_old != mask_new && (mask_old | mask_new) != enable_start)
        fail("no standby words seen");
      default: ;
    endcase
    if (mode != "underrun" && lane_words == 0) fail("no payload word checked");
    if (par_field.valid && par_from < frames && parity_words[par_field.idx] == 0)
      fail($sformatf("no parity word checked on path %0d", par_field.idx));
    if (mode == "parity_sweep")
      for (int p = 0; p < NUM_PATHS; p++)
        if (parity_words[p] == 0) fail($sformatf("path %0d never sent a parity word", p));
    // The report must have been non-zero in some word 0, and have moved between the turn
    // and the word 0 of some frame, or the sampling point was never tested
    if (report_pct > 0 && (report_words == 0 || report_moved == 0))
      fail($sformatf(
           "report not exercised: %0d word 0s with a report, %0d frames whose report moved",
           report_words,
           report_moved
           ));
    if (mode == "preset_turn" && !frame_of_seq.exists(int'(preset_value)))
      fail("no frame took the preset at the turn");
    check_sending();
    if (tod_random) begin
      int unsigned time_frames;
      time_frames = 0;
      for (int f = 0; f + 3 < int'(frames_started); f++) begin
        if (seq_of[f][6:0] == 7'd0 && tm_valid_of[f] && sending_of[f][tm_path_of[f]]) time_frames++;
      end
      if (tm_words < time_frames || td_words == 0)
        fail($sformatf(
             "time bits not exercised: %0d words with TM for %0d time frames, %0d with TD",
             tm_words,
             time_frames,
             td_words
             ));
      if (departures != tm_words)
        fail($sformatf("%0d departure strobes for %0d words with TM", departures, tm_words));
      $display("%0d words 0 with TM, %0d departure strobes, %0d words 0 with TD", tm_words,
               departures, td_words);
    end

    $display("%0d frames started, %0d payload words and %0d stuff words checked", frames_started,
             lane_words, stuff_words);
    $display("%0d word 0s with a non-zero report, %0d frames whose report moved after the turn",
             report_words, report_moved);
    for (int p = 0; p < NUM_PATHS; p++)
      $display(
          "path %0d: %0d frames, %0d words, %0d parity words, %0d frame events, %0d joins, %0d underruns, %0d stuck",
          p,
          rx_frames[p],
          rx_words[p],
          parity_words[p],
          frame_events[p],
          joins[p],
          underruns[p],
          stucks[p]
      );
    $display("TEST PASSED: %s", test_name);
    $finish;
  endtask

endmodule

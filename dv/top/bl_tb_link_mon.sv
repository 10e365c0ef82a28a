// Link monitor of one direction. The transmit side rebuilds the container from
// the member frames on the line with the reference model and checks every
// frame and every packet against the ingress. The receive side votes JC(n)
// from the words after the line model, with the vote rule of the
// specification, and compares it with the JC(n) that was sent. The Cm that the
// far end demaps with is internal, so the testbench also samples its RX_JC
// register and checks it, with the frame it names, against the JC copies sent
// lately.
module bl_tb_link_mon
  import bl_tlm_pkg::*;
  import bl_tb_pkg::*;
#(
    parameter string NAME = "link",
    parameter int unsigned NUM_PATHS = 8,
    parameter int unsigned FRAME_WORDS = 512,
    parameter int unsigned DESKEW_WORDS = 4096
) (
    input logic                        i_clk_tx,
    input logic [NUM_PATHS-1:0]        i_tx_valid,
    input logic [NUM_PATHS-1:0]        i_tx_ready,
    input logic [NUM_PATHS-1:0][127:0] i_tx_data,
    input logic                        i_clk_rx,
    input logic [NUM_PATHS-1:0]        i_rx_valid,
    input logic [NUM_PATHS-1:0][127:0] i_rx_data
);

  localparam int unsigned VOTE_LAG = DESKEW_WORDS / FRAME_WORDS + 2;
  localparam int unsigned REPORT_HISTORY = 256;
  localparam logic [7:0] BUILT = 8'((1 << NUM_PATHS) - 1);

  // A change of the member mask or the parity field on the line
  typedef struct {
    logic [15:0]     seq;
    longint unsigned cycle;   // transmit cycle of the frame's word 0 on its first path
    realtime         at;
    logic [7:0]      old_mask;
    logic [7:0]      new_mask;
    par_t            old_par;
    par_t            new_par;
    logic [15:0]     cm;      // Cm of the first frame with the new membership
    real             cm_mean; // over the frames before it, up to eight
  } member_event_t;

  // Settings, written by the test
  int unsigned      cm_step_max = 64;
  bit               allow_cut;        // a path may stop in mid-frame
  int unsigned      jc_history = 128; // JC copies kept for the checks of RX_JC, two per frame
  bit               payload_copies;   // the client sends copies of word 0, so a candidate in mid-frame is payload
  bit               tod_bits_allowed; // TM and TD may be set; the time-of-day monitor checks them
  int unsigned      rx_hold_cycles;   // receive words ignored this long after a restart
  bl_tlm_scoreboard board;            // the ingress packets, for the rebuilt container
  bl_tb_hit_log     hits;

  // Results
  longint unsigned  frames_checked;
  longint unsigned  data_entities;
  longint unsigned  cm_sum;
  longint unsigned  frames_voted;
  longint unsigned  frames_jc_lost;
  longint unsigned  frames_cut;
  longint unsigned  frames_parity;    // frames with a parity path, its words checked
  bl_tlm_par_counts predicted = new();  // rebuild counters that the bit errors logged in `hits` give
  member_event_t    member_events[$];
  logic [7:0]       line_mask;        // membership of the last frame that left, from its word 1
  par_t             line_par;
  bit               line_known;
  longint unsigned  tx_cycle;
  longint unsigned  frames_reported;  // frames whose word 0 carried RV
  report_t          last_sent_report;
  int unsigned      errors;
  string            first_error;

  // Transmit side
  bit               tx_tracked[NUM_PATHS];
  bit               tx_resync[NUM_PATHS];  // after a restart, until the first frame start
  bit               expect_seq_zero;
  int unsigned      tx_word[NUM_PATHS];
  logic [15:0]      tx_seq[NUM_PATHS];
  bl_tb_frame       tx_frames[int];
  bit               have_next;
  int               next_seq;
  bit               frames_due;       // a frame ended at the last edge
  bit               have_prev;
  jc_t              prev_jc;
  jc_t              prev_jc_new;
  bl_tlm_decap      decap;
  jc_t              sent_jc[int];
  jc_t              recent_jc[$];
  logic [15:0]      recent_seq[$];    // frame of each entry of recent_jc

  // Frame starts by sequence number, and the Cm of the last frames
  realtime          start_time[int];
  longint unsigned  start_cycle[int];
  logic [15:0]      recent_cm[$];

  // Receive side
  bl_tb_rx_overhead rx_reports[int];  // word 0 of each path, kept longer than for the vote
  bit               rx_tracked[NUM_PATHS];
  int unsigned      rx_word[NUM_PATHS];
  logic [127:0]     rx_word0[NUM_PATHS];
  bl_tb_rx_overhead rx_overhead[int];
  bit               rx_have_next;
  int               rx_next_seq;
  int unsigned      rx_hold;

  function automatic void note_error(string what);
    errors++;
    if (first_error == "") first_error = what;
    $error("%s: %s", NAME, what);
  endfunction

  // Forgets everything of the sender, as at its transmit reset. With the
  // paths still enabled, the first frame after the reset must be frame 0.
  function automatic void restart(bit paths_enabled = 1'b0);
    // The sender's words can still move for a cycle or two after the call,
    // so words before the first frame start are not an error
    for (int p = 0; p < NUM_PATHS; p++) begin
      tx_tracked[p] = 1'b0;
      tx_resync[p] = 1'b1;
      rx_tracked[p] = 1'b0;
    end
    expect_seq_zero = paths_enabled;
    tx_frames.delete();
    sent_jc.delete();
    rx_overhead.delete();
    have_next = 1'b0;
    have_prev = 1'b0;
    frames_due = 1'b0;
    rx_have_next = 1'b0;
    rx_hold = rx_hold_cycles;
    rx_reports.delete();
    start_time.delete();
    start_cycle.delete();
    recent_cm.delete();
    line_known = 1'b0;
    decap = new();
    decap.restart(1'b1);
  endfunction

  initial restart();

  // -----------------------------------------------------------------------
  // Transmit side
  // -----------------------------------------------------------------------

  function automatic bl_tb_frame frame_of(int seq);
    if (!tx_frames.exists(seq)) tx_frames[seq] = new();
    return tx_frames[seq];
  endfunction

  always @(posedge i_clk_tx) begin
    // Frames that ended at the last edge are checked at this one. The line
    // model flips a word and logs the hit in its own process on the edge the
    // word moves, and either process may run first, so a frame checked on the
    // edge of its last word could miss a hit on that word.
    tx_cycle++;
    if (frames_due) process_frames();
    frames_due = 1'b0;

    for (int p = 0; p < NUM_PATHS; p++) begin
      logic [127:0] word;
      bl_tb_frame frame;
      word = i_tx_data[p];
      if (i_tx_valid[p] !== 1'b1 || i_tx_ready[p] !== 1'b1) continue;
      if (tx_tracked[p] && tx_word[p] < FRAME_WORDS && !payload_copies) begin
        if (is_candidate(word) && !allow_cut && tx_word[p] > 1)
          note_error($sformatf("path %0d: frame %0d cut at word %0d by a new frame", p, tx_seq[p], tx_word[p]));
      end
      if (!tx_tracked[p] || tx_word[p] >= FRAME_WORDS || is_candidate(word) && tx_word[p] > 1 && !payload_copies)
      begin
        if (!is_candidate(word)) begin
          if (!tx_resync[p]) note_error($sformatf("path %0d: word %h is not the start of a frame", p, word));
          tx_tracked[p] = 1'b0;
          continue;
        end
        tx_resync[p] = 1'b0;
        if (expect_seq_zero && word[95:80] !== 16'h0000)
          note_error($sformatf("path %0d: first frame after the transmit reset has sequence number %0d, not 0", p,
                               word[95:80]));
        expect_seq_zero = 1'b0;
        if (tx_tracked[p] && tx_word[p] < FRAME_WORDS) frames_cut++;
        tx_tracked[p] = 1'b1;
        tx_word[p] = 0;
        tx_seq[p] = word[95:80];
        frame = frame_of(tx_seq[p]);
        if (frame.started == '0) note_start(tx_seq[p]);
        frame.started[p] = 1'b1;
        frame.words[p].delete();
        if (!have_next) begin
          have_next = 1'b1;
          next_seq = tx_seq[p];
        end
      end
      frame = frame_of(tx_seq[p]);
      frame.words[p].push_back(word);
      tx_word[p]++;

      // the receiver can demap a frame before this side has seen all of it,
      // so its JC copies count as sent as soon as word 1 leaves
      if (tx_word[p] == 2 && !frame.noted) begin
        oh_info_t info;
        info = parse_overhead(frame.words[p][0], word);
        frame.noted = 1'b1;
        note_sent(info.jc_rep, tx_seq[p]);
        note_sent(info.jc_new, tx_seq[p] + 16'd1);
        note_membership(tx_seq[p], info.jc_rep);
      end
      if (tx_word[p] == FRAME_WORDS) begin
        frame.complete[p] = 1'b1;
        frames_due = 1'b1;
      end
    end
  end

  function automatic void process_frames();
    while (have_next && tx_frames.exists(next_seq)) begin
      bl_tb_frame frame = tx_frames[next_seq];
      int first = -1;
      oh_info_t info;
      jc_t jc;
      int next = (next_seq + 1) % 65536;
      int later = (next_seq + 2) % 65536;
      bit late = tx_frames.exists(later) && tx_frames[later].complete != 0;
      // the paths differ in phase by a few words, so a frame is taken once
      // the frame after it has ended somewhere
      if (!tx_frames.exists(next) || tx_frames[next].complete == 0) return;
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (frame.complete[p]) begin
          first = p;
          break;
        end
      end
      if (first < 0) begin
        if (!late) return;
        if (!allow_cut) note_error($sformatf("frame %0d never completed on any path", next_seq));
        tx_frames.delete(next_seq);
        next_seq = (next_seq + 1) % 65536;
        have_prev = 1'b0;
        continue;
      end
      info = parse_overhead(frame.words[first][0], frame.words[first][1]);
      jc = info.jc_rep;
      if (((jc.mask | sending_parity(jc)) & ~frame.complete) != 0 || frame.started != frame.complete) begin
        if (!late) return;
        if (!allow_cut)
          note_error($sformatf("frame %0d: members %b, started %b, complete %b", next_seq, jc.mask, frame.started,
                               frame.complete));
        tx_frames.delete(next_seq);
        next_seq = (next_seq + 1) % 65536;
        have_prev = 1'b0;
        decap.locked = 1'b0;
        continue;
      end
      check_frame(16'(next_seq), frame);
      tx_frames.delete(next_seq);
      next_seq = (next_seq + 1) % 65536;
    end
  endfunction

  function automatic void note_start(logic [15:0] seq);
    start_time[int'(seq)] = $realtime;
    start_cycle[int'(seq)] = tx_cycle;
    if (start_time.exists(int'(16'(seq - 16'(REPORT_HISTORY))))) begin
      start_time.delete(int'(16'(seq - 16'(REPORT_HISTORY))));
      start_cycle.delete(int'(16'(seq - 16'(REPORT_HISTORY))));
    end
  endfunction

  // Membership of each frame as it leaves, from its JC(n); a change is
  // logged with the frame and the cycle of its start
  function automatic void note_membership(logic [15:0] seq, jc_t jc);
    if (line_known && (jc.mask !== line_mask || jc.par !== line_par)) begin
      member_event_t change;
      real sum = 0.0;
      foreach (recent_cm[i]) sum += real'(recent_cm[i]);
      change.seq = seq;
      change.cycle = start_cycle.exists(int'(seq)) ? start_cycle[int'(seq)] : tx_cycle;
      change.at = start_time.exists(int'(seq)) ? start_time[int'(seq)] : $realtime;
      change.old_mask = line_mask;
      change.new_mask = jc.mask;
      change.old_par = line_par;
      change.new_par = jc.par;
      change.cm = jc.cm;
      change.cm_mean = recent_cm.size() > 0 ? sum / real'(recent_cm.size()) : 0.0;
      member_events.push_back(change);
      $display("%s: frame %0d at cycle %0d: members %b parity %h -> members %b parity %h, Cm %0d (mean %.1f before)",
               NAME, seq, change.cycle, line_mask, line_par, jc.mask, jc.par, jc.cm, change.cm_mean);
    end
    line_known = 1'b1;
    line_mask = jc.mask;
    line_par = jc.par;
    recent_cm.push_back(jc.cm);
    if (recent_cm.size() > 8) void'(recent_cm.pop_front());
  endfunction

  // First change after event `from` that takes path p out of the members
  // and the parity; returns its index or -1
  function automatic int path_left(int unsigned p, int from = 0);
    for (int i = from; i < member_events.size(); i++) begin
      logic [7:0] was_in = member_events[i].old_mask | parity_bit(member_events[i].old_par);
      logic [7:0] now_in = member_events[i].new_mask | parity_bit(member_events[i].new_par);
      if (was_in[p] && !now_in[p]) return i;
    end
    return -1;
  endfunction

  function automatic logic [7:0] parity_bit(par_t par);
    return par.valid === 1'b1 ? 8'd1 << par.idx : 8'h00;
  endfunction

  function automatic logic [NUM_PATHS-1:0] sending_parity(jc_t jc);
    int parity = parity_path(jc);
    return parity >= 0 && parity < int'(NUM_PATHS) ? NUM_PATHS'(1) << parity : '0;
  endfunction

  // Parity field of JC bits 7:0
  function automatic void check_parity_field(logic [15:0] seq, jc_t jc);
    if (jc.par.rsv !== 4'h0) note_error($sformatf("frame %0d: JC reserved bits 6:3 are %b", seq, jc.par.rsv));
    if (jc.par.valid === 1'b1) begin
      if (int'(jc.par.idx) >= int'(NUM_PATHS))
        note_error($sformatf("frame %0d: parity path %0d does not exist", seq, jc.par.idx));
      if (jc.mask[jc.par.idx] !== 1'b0)
        note_error($sformatf("frame %0d: parity path %0d is also in the member mask %b", seq, jc.par.idx, jc.mask));
      if (jc.mask == '0) note_error($sformatf("frame %0d: parity path %0d with no data member", seq, jc.par.idx));
    end else if (jc.par !== '0) begin
      note_error($sformatf("frame %0d: parity field %h without PV", seq, jc.par));
    end
  endfunction

  // What the receiver's rebuild makes of the bit errors that the line put
  // into this frame. Parity is linear, so the rebuild of the flipped bits
  // alone gives the counters and, for a rebuilt lane, the bits it ends up
  // wrong by. An identifier hit makes the path invalid at R for the frame.
  // Returns, per payload row, the rank of a lane rebuilt wrong, or -1.
  function automatic void predict_rebuild(logic [15:0] seq, bl_tb_frame frame, jc_t jc, ref int damaged[$]);
    int parity = parity_path(jc);
    int unsigned na = popcount(jc.mask);
    bit parity_erased;
    damaged.delete();
    if (hits == null) return;
    parity_erased = parity >= 0 && hits.id_hit_in(seq, parity);
    for (int unsigned r = 0; r < FRAME_WORDS - 2; r++) begin
      row_t lanes = '0;
      lane_err_t erased = '0;
      int lane;
      for (int unsigned k = 0; k < na; k++) begin
        int path = path_of_rank(jc.mask, k);
        lanes[k] = hits.flip_of(seq, path, 2 + r);
        erased[k] = hits.id_hit_in(seq, path);
      end
      lane = rebuild_row(lanes, erased, na, parity >= 0, parity >= 0 ? hits.flip_of(seq, parity, 2 + r) : '0,
                         parity_erased, predicted);
      if (lane >= 0) predicted.rebuilt[path_of_rank(jc.mask, lane)]++;
      damaged.push_back(lane >= 0 && lanes[lane] != '0 ? lane : -1);
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!frame.complete[p]) continue;
      if (hits.id_hit.exists(bl_tb_hit_log::key(seq, p, 0))) hits.id_hit.delete(bl_tb_hit_log::key(seq, p, 0));
      for (int w = 2; w < FRAME_WORDS; w++)
        if (hits.flips.exists(bl_tb_hit_log::key(seq, p, w))) hits.flips.delete(bl_tb_hit_log::key(seq, p, w));
    end
  endfunction

  // Overhead of every sending path, the JC rules, the mask and the stuff,
  // then the data entities into the rebuilt container
  function automatic void check_frame(logic [15:0] seq, bl_tb_frame frame);
    oh_info_t info[NUM_PATHS];
    jc_t jc;
    jc_t jc_new;
    msg_t req;
    msg_t rsp;
    int unsigned na;
    int unsigned p_ent;
    int unsigned data_count = 0;
    bit found = 0;
    int parity;
    int damaged[$];

    report_t report;
    bit have_report = 0;

    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!frame.complete[p]) continue;
      info[p] = parse_overhead(frame.words[p][0], frame.words[p][1]);
      if (!info[p].fas_ok || !info[p].id_ok || info[p].seq !== seq || info[p].index !== 3'(p) ||
          (info[p].member_rsv !== 3'b000 && !tod_bits_allowed))
        note_error($sformatf("frame %0d path %0d: bad identifiers in word 0 %h", seq, p, frame.words[p][0]));
      // one report for every sending path, about built paths only
      if ((info[p].report.rdef & ~BUILT) != 8'h00)
        note_error($sformatf("frame %0d path %0d: report %h names a path that is not built", seq, p,
                             info[p].report));
      if (!have_report) begin
        report = info[p].report;
        have_report = 1;
      end else if (info[p].report !== report) begin
        note_error($sformatf("frame %0d path %0d: report %h, %h on a lower path", seq, p, info[p].report, report));
      end
      if (!info[p].jc_new_ok || !info[p].jc_rep_ok || !info[p].req_ok || !info[p].rsp_ok)
        note_error($sformatf("frame %0d path %0d: CRC of a JC copy or message is bad", seq, p));
      if (!found) begin
        jc = info[p].jc_rep;
        jc_new = info[p].jc_new;
        found = 1;
        req = info[p].req;
        rsp = info[p].rsp;
      end else if (info[p].jc_rep !== jc || info[p].jc_new !== jc_new || info[p].req !== req ||
                   info[p].rsp !== rsp) begin
        note_error($sformatf("frame %0d path %0d: JC copies or messages differ between paths", seq, p));
      end
    end

    if (have_prev && jc !== prev_jc_new)
      note_error($sformatf("frame %0d: repeat copy %h differs from the new copy %h of the frame before", seq, jc,
                           prev_jc_new));
    check_parity_field(seq, jc);
    check_parity_field(seq + 16'd1, jc_new);
    if (NUM_PATHS < MAX_PATHS && (jc.mask >> NUM_PATHS) != 0)
      note_error($sformatf("frame %0d: member mask %b names a path that does not exist", seq, jc.mask));
    na = popcount(jc.mask);
    p_ent = payload_entities(jc.mask, FRAME_WORDS);
    if (jc.cm > p_ent) note_error($sformatf("frame %0d: Cm %0d above P %0d", seq, jc.cm, p_ent));
    if (have_prev) begin
      int step = int'(jc.cm) - int'(prev_jc.cm);
      if (step > int'(cm_step_max) || -step > int'(cm_step_max))
        note_error($sformatf("frame %0d: Cm moved from %0d to %0d, more than %0d", seq, prev_jc.cm, jc.cm,
                             cm_step_max));
    end

    // parity words: XOR of the data lanes of their row, stuff included
    parity = parity_path(jc);
    if (parity >= 0 && parity < int'(NUM_PATHS)) begin
      if (!frame.complete[parity]) begin
        if (!allow_cut) note_error($sformatf("frame %0d: parity path %0d sent no whole frame", seq, parity));
      end else begin
        for (int unsigned r = 0; r < FRAME_WORDS - 2; r++) begin
          logic [127:0] sum = frame.words[parity][2+r];
          for (int unsigned k = 0; k < na; k++) sum ^= frame.words[path_of_rank(jc.mask, k)][2+r];
          if (sum !== '0) begin
            note_error($sformatf("frame %0d: parity word %0d on path %0d is not the XOR of the members, off by %h",
                                 seq, 2 + r, parity, sum));
            break;
          end
        end
        frames_parity++;
      end
    end
    predict_rebuild(seq, frame, jc, damaged);

    // payload in entity order
    for (int unsigned j = 1; j <= p_ent; j++) begin
      int unsigned row = (j - 1) / na;
      int unsigned lane = (j - 1) % na;
      int path = path_of_rank(jc.mask, lane);
      logic [127:0] word = frame.words[path][2+row];
      longint unsigned key = bl_tb_hit_log::key(seq, path, 2 + row);
      bit hit = 0;
      if (hits != null && hits.payload.exists(key)) begin
        hit = 1;
        hits.payload.delete(key);
      end
      if (row < damaged.size() && damaged[row] == int'(lane)) hit = 1;
      if (is_data(j, jc.cm, p_ent)) begin
        decap.push_entity(word, 1'b0, hit);
        data_count++;
      end else if (word !== STUFF && !hit) begin
        note_error($sformatf("frame %0d: stuff entity %0d on path %0d carries %h", seq, j, path, word));
      end
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!frame.complete[p] || jc.mask[p] || p == parity) continue;
      for (int w = 2; w < FRAME_WORDS; w++) begin
        if (frame.words[p][w] !== STUFF) begin
          note_error($sformatf("frame %0d: standby path %0d word %0d carries %h", seq, p, w, frame.words[p][w]));
          break;
        end
      end
    end
    if (data_count != jc.cm) note_error($sformatf("frame %0d: %0d data entities for Cm %0d", seq, data_count, jc.cm));

    if (have_report) begin
      last_sent_report = report;
      if (report.rv === 1'b1) frames_reported++;
    end
    frames_checked++;
    data_entities += data_count;
    cm_sum += jc.cm;
    sent_jc[int'(seq)] = jc;
    prev_jc = jc;
    prev_jc_new = jc_new;
    have_prev = 1'b1;

    decap.process();
    while (decap.out.size() > 0) begin
      bl_tlm_pkt pkt = decap.out.pop_front();
      bl_tlm_pkt sent;
      if (board == null) continue;
      sent = board.got(pkt);
      if (sent != null && pkt.hit) sent.hit = 1'b1;
    end
  endfunction

  function automatic void note_sent(jc_t jc, logic [15:0] seq);
    recent_jc.push_back(jc);
    recent_seq.push_back(seq);
    if (recent_jc.size() > jc_history) begin
      void'(recent_jc.pop_front());
      void'(recent_seq.pop_front());
    end
  endfunction

  function automatic string recent_list();
    string text = "";
    for (int i = recent_jc.size() > 8 ? recent_jc.size() - 8 : 0; i < recent_jc.size(); i++)
      text = {text, $sformatf(" %0d/%h/%h@%0d", recent_jc[i].cm, recent_jc[i].mask, recent_jc[i].par, recent_seq[i])};
    return {"last Cm/mask/parity@frame sent:", text};
  endfunction

  // A JC that the receiver may show: one of the last frames sent
  function automatic bit recently_sent(jc_t jc);
    foreach (recent_jc[i]) if (recent_jc[i] === jc) return 1;
    return 0;
  endfunction

  // The same, sent as JC(seq), the JC of that frame
  function automatic bit recently_sent_in(jc_t jc, logic [15:0] seq);
    foreach (recent_jc[i]) if (recent_jc[i] === jc && recent_seq[i] === seq) return 1;
    return 0;
  endfunction

  // -----------------------------------------------------------------------
  // Receive side
  // -----------------------------------------------------------------------

  always @(posedge i_clk_rx) begin
    if (rx_hold > 0) rx_hold--;
    for (int p = 0; p < NUM_PATHS; p++) begin
      logic [127:0] word;
      word = i_rx_data[p];
      if (rx_hold > 0) begin
        rx_tracked[p] = 1'b0;
        continue;
      end
      if (i_rx_valid[p] !== 1'b1) continue;
      if ((!rx_tracked[p] || rx_word[p] + 1 >= FRAME_WORDS) && is_candidate(word)) begin
        rx_tracked[p] = 1'b1;
        rx_word[p] = 0;
        rx_word0[p] = word;
      end else if (rx_tracked[p]) begin
        rx_word[p]++;
        if (rx_word[p] == 1) note_overhead(p, rx_word0[p], word);
        if (rx_word[p] >= FRAME_WORDS) rx_tracked[p] = 1'b0;
      end
    end
  end

  function automatic void note_overhead(int path, logic [127:0] word0, logic [127:0] word1);
    oh_info_t info = parse_overhead(word0, word1);
    int seq = int'(info.seq);
    if (!rx_overhead.exists(seq)) rx_overhead[seq] = new();
    rx_overhead[seq].info[path] = info;
    rx_overhead[seq].ok[path] = info.fas_ok && info.id_ok && info.index == 3'(path);
    if (!rx_reports.exists(seq)) begin
      rx_reports[seq] = new();
      if (rx_reports.exists(int'(16'(seq - REPORT_HISTORY)))) rx_reports.delete(int'(16'(seq - REPORT_HISTORY)));
    end
    rx_reports[seq].info[path] = info;
    rx_reports[seq].ok[path] = rx_overhead[seq].ok[path];
    if (!rx_have_next) begin
      rx_have_next = 1'b1;
      rx_next_seq = seq;
    end
    // vote every frame far enough behind the newest one
    while (rx_have_next && 16'(seq - rx_next_seq) >= 16'(VOTE_LAG) && 16'(seq - rx_next_seq) < 16'h8000) begin
      vote(rx_next_seq);
      rx_next_seq = (rx_next_seq + 1) % 65536;
    end
  endfunction

  // The report of frame `seq` as the far merge takes it, from the
  // lowest-indexed path whose word 0 passed the identifier check at the
  // receive pins; 0 when no path did
  function automatic bit rx_report_of(logic [15:0] seq, output report_t report, output int path);
    report = '0;
    path = -1;
    if (!rx_reports.exists(int'(seq))) return 0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (rx_reports[int'(seq)].ok[p] && rx_reports[int'(seq)].info[p].seq == seq) begin
        report = rx_reports[int'(seq)].info[p].report;
        path = p;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void vote(int seq);
    int prev_seq = (seq + 65535) % 65536;
    oh_info_t prev[MAX_PATHS];
    oh_info_t cur[MAX_PATHS];
    bit [MAX_PATHS-1:0] prev_ok = '0;
    bit [MAX_PATHS-1:0] cur_ok = '0;
    jc_t jc;
    int unsigned copies;
    for (int p = 0; p < MAX_PATHS; p++) begin
      prev[p] = '0;
      cur[p] = '0;
    end
    if (rx_overhead.exists(prev_seq)) begin
      prev = rx_overhead[prev_seq].info;
      prev_ok = rx_overhead[prev_seq].ok;
      rx_overhead.delete(prev_seq);
    end
    if (!rx_overhead.exists(seq)) return;
    cur = rx_overhead[seq].info;
    cur_ok = rx_overhead[seq].ok;
    frames_voted++;
    if (!vote_jc(prev, prev_ok, cur, cur_ok, jc, copies)) begin
      frames_jc_lost++;
    end else if (sent_jc.exists(seq)) begin
      if (sent_jc[seq] !== jc)
        note_error($sformatf("frame %0d: receiver votes JC %h, transmitter sent %h", seq, jc, sent_jc[seq]));
      sent_jc.delete(seq);
    end
  endfunction

endmodule

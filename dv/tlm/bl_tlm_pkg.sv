// Untimed reference model of Bolan-IMUX: encapsulation, GMP control and mapping, striping, their inverses and the time-of-day transfer
package bl_tlm_pkg;

  localparam int unsigned MAX_PATHS = bl_pkg::MAX_PATHS;
  localparam int unsigned ENTITY_BYTES = bl_pkg::ENTITY_BYTES;
  localparam int unsigned HDR_BYTES = 4;
  localparam int unsigned IDLE_MIN_FILL = 64;
  localparam int unsigned IDLE_MAX_FILL = 16380;
  localparam int unsigned PKT_MIN_BYTES = 64;
  localparam int unsigned PKT_MAX_BYTES = 9216;
  localparam logic [31:0] FAS = 32'hB5E3_1C4A;
  localparam logic [127:0] STUFF = '0;

  typedef logic [7:0] byte_t;
  typedef byte_t byte_q[$];
  typedef bit err_q[$];
  typedef logic [127:0] entity_t;
  typedef entity_t entity_q[$];
  typedef logic [MAX_PATHS-1:0][127:0] row_t;
  typedef row_t row_q[$];
  typedef bit [MAX_PATHS-1:0] lane_err_t;
  typedef lane_err_t lane_err_q[$];

  // JC bits 7:0 are the parity field {PV, four reserved zeros, PIDX}
  typedef bl_pkg::par_t par_t;

  typedef struct packed {
    logic [15:0] cm;
    logic [7:0]  mask;
    par_t        par;
  } jc_t;

  typedef struct packed {
    logic [3:0]  mtype;
    logic [3:0]  txn;
    logic [15:0] arg;
  } msg_t;

  // Failure report: RV, RT and one RDEF bit per path
  typedef bl_pkg::report_t report_t;

  // Overhead of one member frame after parsing. `member` is the whole MEMBER
  // byte, `index` its path bits and `report` the RV, RT and RDEF under the
  // same ID CRC.
  typedef struct packed {
    bit          fas_ok;
    bit          id_ok;
    logic [15:0] seq;
    logic [7:0]  member;
    logic [2:0]  index;
    logic [2:0]  member_rsv;
    bit          tm;
    logic [1:0]  td;
    report_t     report;
    bit          jc_new_ok;
    jc_t         jc_new;
    bit          jc_rep_ok;
    jc_t         jc_rep;
    bit          req_ok;
    msg_t        req;
    bit          rsp_ok;
    msg_t        rsp;
  } oh_info_t;

  // ---------------------------------------------------------------------
  // CRC-16-CCITT
  // ---------------------------------------------------------------------

  // Byte-wise, independent of the bit-serial functions in bl_pkg
  function automatic logic [15:0] crc16_byte(logic [15:0] crc, byte_t data);
    crc = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) begin
      if (crc[15]) crc = (crc << 1) ^ 16'h1021;
      else crc = crc << 1;
    end
    return crc;
  endfunction

  function automatic logic [15:0] crc16_bytes(byte_q data);
    logic [15:0] crc = 16'hFFFF;
    foreach (data[i]) crc = crc16_byte(crc, data[i]);
    return crc;
  endfunction

  // CRC of the top `width` bits of value, taken most significant byte first
  function automatic logic [15:0] crc16_field(logic [63:0] value, int unsigned width);
    logic [15:0] crc = 16'hFFFF;
    for (int b = int'(width / 8) - 1; b >= 0; b--) crc = crc16_byte(crc, value[8*b+:8]);
    return crc;
  endfunction

  function automatic logic [47:0] jc_wire(jc_t jc);
    return {jc, crc16_field(64'(jc), 32)};
  endfunction

  function automatic logic [39:0] msg_wire(msg_t msg);
    return {msg, crc16_field(64'(msg), 24)};
  endfunction

  function automatic logic [15:0] id_crc(logic [15:0] seq, logic [7:0] member);
    return crc16_field(64'({seq, member, 8'h00}), 32);
  endfunction

  // MEMBER byte: RV, RT, TM, TD and the path index
  function automatic logic [7:0] member_byte(int unsigned path, report_t report, bit tm = 0, logic [1:0] td = '0);
    return {report.rv, report.rt, tm, td, 3'(path)};
  endfunction

  // ID CRC over SEQ, MEMBER and RDEF
  function automatic logic [15:0] id_crc_report(logic [15:0] seq, int unsigned path, report_t report, bit tm = 0,
                                                logic [1:0] td = '0);
    return crc16_field(64'({seq, member_byte(path, report, tm, td), report.rdef}), 32);
  endfunction

  function automatic int unsigned popcount(logic [MAX_PATHS-1:0] mask);
    int unsigned count = 0;
    for (int i = 0; i < MAX_PATHS; i++) count += int'(mask[i] === 1'b1);
    return count;
  endfunction

  // Path index of rank `rank` in mask, or -1
  function automatic int path_of_rank(logic [MAX_PATHS-1:0] mask, int unsigned rank);
    int unsigned seen = 0;
    for (int p = 0; p < MAX_PATHS; p++) begin
      if (mask[p] === 1'b1) begin
        if (seen == rank) return p;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic par_t parity_field(bit valid, int unsigned path);
    par_t par = '0;
    par.valid = valid;
    if (valid) par.idx = 3'(path);
    return par;
  endfunction

  // Parity path of a frame, or -1 when the JC names none. A PIDX that is
  // also a data member cannot be a parity path, so it gives -1 as well.
  function automatic int parity_path(jc_t jc);
    if (jc.par.valid !== 1'b1 || $isunknown(jc.par.idx)) return -1;
    if (jc.mask[jc.par.idx] === 1'b1) return -1;
    return int'(jc.par.idx);
  endfunction

  // ---------------------------------------------------------------------
  // Packets and the container byte stream
  // ---------------------------------------------------------------------

  class bl_tlm_pkt;
    byte_t           data[$];
    bit              err;   // marked errored (tuser)
    bit              hit;   // damaged on purpose by a testbench, may come out changed
    longint unsigned id;
    longint unsigned start; // container offset of its header, where known
    longint unsigned cycle; // cycle in which a testbench saw it end, where known

    function string sprint();
      return $sformatf("packet %0d: %0d bytes%s", id, data.size(), err ? " errored" : "");
    endfunction

    function bit same_data(bl_tlm_pkt other);
      if (other.data.size() != data.size()) return 0;
      foreach (data[i]) if (data[i] !== other.data[i]) return 0;
      return 1;
    endfunction
  endclass

  function automatic int unsigned round4(int unsigned len);
    return (len + 3) & ~32'd3;
  endfunction

  function automatic logic [31:0] header(bit idle, int unsigned len);
    logic [15:0] field = {idle, 1'b0, 14'(len)};
    return {field, crc16_field(64'(field), 16)};
  endfunction

  // Container byte stream as the encapsulator writes it. The idle policy is
  // the caller's: put_idle() writes one idle unit, pad_idle_to() writes idle
  // units until the stream reaches a byte count.
  class bl_tlm_encap;
    byte_t stream[$];
    longint unsigned starts[$];  // header position of each packet
    int unsigned packets;
    int unsigned idle_units;

    function void put_word(logic [31:0] word);
      stream.push_back(word[31:24]);
      stream.push_back(word[23:16]);
      stream.push_back(word[15:8]);
      stream.push_back(word[7:0]);
    endfunction

    function void put_packet(bl_tlm_pkt pkt);
      starts.push_back(stream.size());
      put_word(header(1'b0, pkt.data.size()));
      foreach (pkt.data[i]) stream.push_back(pkt.data[i]);
      repeat (round4(pkt.data.size()) - pkt.data.size()) stream.push_back(8'h00);
      packets++;
    endfunction

    function void put_idle(int unsigned fill);
      if (fill < IDLE_MIN_FILL || fill > IDLE_MAX_FILL || fill % 4 != 0)
        $error("bl_tlm_encap: idle fill %0d is not allowed", fill);
      put_word(header(1'b1, fill));
      repeat (fill) stream.push_back(8'h00);
      idle_units++;
    endfunction

    // Ends exactly on target when target is at least 68 bytes away,
    // otherwise on the first position past it that idle units can reach
    function void pad_idle_to(longint unsigned target);
      while (stream.size() < target) begin
        longint unsigned gap = target - stream.size();
        longint unsigned fill;
        if (gap < HDR_BYTES + IDLE_MIN_FILL) begin
          fill = IDLE_MIN_FILL;
        end else begin
          fill = gap - HDR_BYTES;
          // leave room for one more whole idle unit after a full one
          if (fill > IDLE_MAX_FILL) begin
            fill = IDLE_MAX_FILL;
            if (gap - HDR_BYTES - fill < HDR_BYTES + IDLE_MIN_FILL)
              fill = gap - 2 * HDR_BYTES - IDLE_MIN_FILL;
          end
        end
        put_idle(round4(int'(fill)));
      end
    endfunction
  endclass

  // Delineation of a container byte stream with an error flag per byte.
  // A header is good when its check matches, its reserved bit is zero and its
  // length is legal. Hunt: a good header at a hunt position is a candidate, and
  // the header that its length points at confirms it. The receiver locks at the
  // first confirmation to arrive, whichever candidate it belongs to, and
  // delivers from the confirming header on. An older candidate whose next
  // header is still to come is not waited for. In lock, a header check failure
  // returns to hunt at the next hunt position. Only the header check is used to
  // judge a header, whatever the error flags say.
  // Bytes are pushed as they arrive and process() delivers what it can; a
  // second flag per byte (hit) marks bytes that a testbench knows it damaged.
  class bl_tlm_decap;
    bit              any_byte;  // hunt at every byte, not every fourth
    // Bytes that arrive together, counted from the restart position. Two
    // confirmations in one arrival go to the older candidate. Zero takes
    // every byte as its own arrival. process() must then be called only at
    // arrival boundaries.
    int unsigned     arrival_bytes;
    bit              locked;
    bl_tlm_pkt       out[$];
    int unsigned     hec_errors;
    int unsigned     idle_units;
    longint unsigned next_id;
    longint unsigned pos;       // container offset of the next header or oldest open candidate
    local longint unsigned base;  // container offset of held[0]
    local longint unsigned origin;
    local byte_t     held[$];
    local bit        held_err[$];
    local bit        held_hit[$];
    // hunt position to its next header, or 0 for a bad header
    local longint unsigned hunt_next[longint unsigned];

    function void restart(bit start_locked, longint unsigned start = 0);
      held.delete();
      held_err.delete();
      held_hit.delete();
      hunt_next.delete();
      base = start;
      origin = start;
      pos = start;
      locked = start_locked;
    endfunction

    function void push_byte(byte_t data, bit err, bit hit = 0);
      held.push_back(data);
      held_err.push_back(err);
      held_hit.push_back(hit);
    endfunction

    function void push_entity(entity_t word, bit err, bit hit = 0);
      for (int b = 0; b < ENTITY_BYTES; b++) push_byte(word[8*b+:8], err, hit);
    endfunction

    function longint unsigned held_end();
      return base + held.size();
    endfunction

    local function bit header_ok(longint unsigned at, output bit idle, output int unsigned len);
      logic [15:0] field;
      logic [15:0] hec;
      longint unsigned i = at - base;
      if (at < base || at + HDR_BYTES > held_end()) return 0;
      field = {held[i], held[i+1]};
      hec = {held[i+2], held[i+3]};
      idle = field[15];
      len = field[13:0];
      if ($isunknown({field, hec})) return 0;
      if (field[14] != 1'b0 || crc16_field(64'(field), 16) != hec) return 0;
      if (idle) return len >= IDLE_MIN_FILL && len % 4 == 0;
      return len >= PKT_MIN_BYTES && len <= PKT_MAX_BYTES;
    endfunction

    local function longint unsigned next_header(longint unsigned at, bit idle, int unsigned len);
      return at + HDR_BYTES + (idle ? longint'(len) : longint'(round4(len)));
    endfunction

    local function longint unsigned arrival(longint unsigned at);
      return arrival_bytes == 0 ? at : (at - origin) / arrival_bytes;
    endfunction

    // Next header of a held hunt position, 0 when the header there is bad
    local function longint unsigned candidate_next(longint unsigned at);
      bit idle;
      int unsigned len;
      if (!hunt_next.exists(at))
        hunt_next[at] = header_ok(at, idle, len) ? next_header(at, idle, len) : 0;
      return hunt_next[at];
    endfunction

    // Looks at every candidate from pos on. Locks at the confirmation that
    // arrived first and returns 1; otherwise moves pos to the oldest
    // candidate still waiting for its next header, or past the held bytes.
    local function bit hunt();
      longint unsigned step = any_byte ? 1 : 4;
      longint unsigned at;
      longint unsigned oldest_open = 0;
      bit open = 0;
      bit found = 0;
      longint unsigned lock_at = 0;
      longint unsigned lock_time = 0;
      for (at = pos; at + HDR_BYTES <= held_end(); at += step) begin
        longint unsigned nxt = candidate_next(at);
        bit idle;
        int unsigned len;
        if (nxt == 0) continue;
        if (nxt + HDR_BYTES > held_end()) begin
          if (!open) oldest_open = at;
          open = 1;
          continue;
        end
        if (!header_ok(nxt, idle, len)) continue;
        if (!found || arrival(nxt + HDR_BYTES - 1) < lock_time) begin
          found = 1;
          lock_at = nxt;
          lock_time = arrival(nxt + HDR_BYTES - 1);
        end
      end
      if (found) begin
        locked = 1;
        pos = lock_at;
        return 1;
      end
      pos = open ? oldest_open : at;
      return 0;
    endfunction

    // Delivers every packet that the held bytes complete
    function void process();
      bit idle;
      int unsigned len;
      longint unsigned step = any_byte ? 1 : 4;

      while (pos + HDR_BYTES <= held_end()) begin
        if (!locked) begin
          if (!hunt()) break;
        end else if (!header_ok(pos, idle, len)) begin
          hec_errors++;
          locked = 0;
          pos += step;
        end else if (idle) begin
          idle_units++;
          pos = next_header(pos, idle, len);
        end else begin
          bl_tlm_pkt pkt;
          if (pos + HDR_BYTES + len > held_end()) break;
          pkt = new();
          pkt.id = next_id++;
          pkt.start = pos;
          for (longint unsigned i = pos - base; i < pos - base + HDR_BYTES + len; i++) begin
            if (i >= pos - base + HDR_BYTES) pkt.data.push_back(held[i]);
            if (held_err[i]) pkt.err = 1;
            if (held_hit[i]) pkt.hit = 1;
          end
          out.push_back(pkt);
          pos = next_header(pos, idle, len);
        end
      end

      // drop what lies behind the next position
      while (base < pos && held.size() > 0) begin
        void'(held.pop_front());
        void'(held_err.pop_front());
        void'(held_hit.pop_front());
        if (hunt_next.exists(base)) hunt_next.delete(base);
        base++;
      end
    endfunction

    // Whole-stream form: delineates s from byte `start`, leaving out a packet
    // that the stream end cuts
    function void run(const ref byte_t s[$], const ref bit err[$], input longint unsigned start,
                      input bit start_locked);
      restart(start_locked, 0);
      foreach (s[i]) push_byte(s[i], i < err.size() ? err[i] : 1'b0);
      pos = start;
      process();
    endfunction
  endclass

  // Byte stream to entities, byte b of an entity in bits [8b+7:8b]
  function automatic void bytes_to_entities(const ref byte_t s[$], ref entity_t e[$]);
    if (s.size() % ENTITY_BYTES != 0)
      $error("bytes_to_entities: %0d bytes is not a whole number of entities", s.size());
    for (int unsigned i = 0; i + ENTITY_BYTES <= s.size(); i += ENTITY_BYTES) begin
      entity_t word;
      for (int b = 0; b < ENTITY_BYTES; b++) word[8*b+:8] = s[i+b];
      e.push_back(word);
    end
  endfunction

  function automatic void entities_to_bytes(const ref entity_t e[$], const ref bit e_err[$],
                                            ref byte_t s[$], ref bit s_err[$]);
    foreach (e[i]) begin
      for (int b = 0; b < ENTITY_BYTES; b++) begin
        s.push_back(e[i][8*b+:8]);
        s_err.push_back(i < e_err.size() ? e_err[i] : 1'b0);
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Sigma-delta justification
  // ---------------------------------------------------------------------

  function automatic int unsigned payload_entities(logic [MAX_PATHS-1:0] mask, int unsigned frame_words);
    return (frame_words - 2) * popcount(mask);
  endfunction

  // Entity j (1..P) carries data
  function automatic bit is_data(longint unsigned j, longint unsigned cm, longint unsigned p);
    if (p == 0) return 0;
    return (j * cm) % p < cm;
  endfunction

  // Maps one aggregate frame: FRAME_WORDS - 2 rows, lane k for the member of
  // rank k, lanes at and above the member count stuff. Returns the number of
  // data positions that found src empty (filled with stuff).
  function automatic int unsigned map_frame(ref entity_t src[$], input jc_t jc,
                                            input int unsigned frame_words, ref row_t rows[$]);
    int unsigned na = popcount(jc.mask);
    int unsigned p = payload_entities(jc.mask, frame_words);
    int unsigned underflow = 0;
    for (int unsigned r = 0; r < frame_words - 2; r++) begin
      row_t row = '0;
      for (int unsigned lane = 0; lane < na; lane++) begin
        if (is_data(r * na + lane + 1, jc.cm, p)) begin
          if (src.size() > 0) row[lane] = src.pop_front();
          else underflow++;
        end
      end
      rows.push_back(row);
    end
    return underflow;
  endfunction

  // Inverse of map_frame. A lane error marks its entity, and a lost JC marks
  // every entity of the frame.
  function automatic void demap_frame(const ref row_t rows[$], const ref lane_err_t row_err[$],
                                      input jc_t jc, input bit jc_lost, input int unsigned frame_words,
                                      ref entity_t dst[$], ref bit dst_err[$]);
    int unsigned na = popcount(jc.mask);
    int unsigned p = payload_entities(jc.mask, frame_words);
    foreach (rows[r]) begin
      for (int unsigned lane = 0; lane < na; lane++) begin
        if (is_data(r * na + lane + 1, jc.cm, p)) begin
          dst.push_back(rows[r][lane]);
          dst_err.push_back(jc_lost || (r < row_err.size() && row_err[r][lane]));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Member frames
  // ---------------------------------------------------------------------

  function automatic entity_t overhead0(logic [15:0] seq, int unsigned path, jc_t jc_new, report_t report = '0,
                                        bit tm = 0, logic [1:0] td = '0);
    return {FAS, seq, member_byte(path, report, tm, td), report.rdef, id_crc_report(seq, path, report, tm, td),
            jc_wire(jc_new)};
  endfunction

  function automatic entity_t overhead1(jc_t jc_rep, msg_t req, msg_t rsp);
    return {jc_wire(jc_rep), msg_wire(req), msg_wire(rsp)};
  endfunction

  // XOR of the first `lanes` lanes of a row, stuff included
  function automatic entity_t row_parity(row_t row, int unsigned lanes);
    entity_t word = '0;
    for (int unsigned lane = 0; lane < lanes && lane < MAX_PATHS; lane++) word ^= row[lane];
    return word;
  endfunction

  // Frame n of path `path`: overhead with JC(n+1) new and JC(n) repeat, then
  // the lane of its rank in jc_rep.mask, the row parity on the parity path,
  // or stuff on a standby path
  function automatic void build_member_frame(input int unsigned path, input logic [15:0] seq,
                                             input jc_t jc_new, input jc_t jc_rep,
                                             input msg_t req, input msg_t rsp,
                                             const ref row_t rows[$], ref entity_t words[$],
                                             input report_t report = '0);
    int lane = -1;
    bit parity = parity_path(jc_rep) == int'(path);
    int unsigned na = popcount(jc_rep.mask);
    words.delete();
    words.push_back(overhead0(seq, path, jc_new, report));
    words.push_back(overhead1(jc_rep, req, rsp));
    if (jc_rep.mask[path] === 1'b1) lane = popcount(jc_rep.mask & ((8'd1 << path) - 8'd1));
    foreach (rows[r]) words.push_back(lane >= 0 ? rows[r][lane] : (parity ? row_parity(rows[r], na) : STUFF));
  endfunction

  // Which paths send, frame by frame. The enable of a sending path counts
  // only in the cycle that writes the last word of a frame: clear there, the
  // path stops after that frame, and a disable withdrawn before it leaves no
  // gap. A stopped path joins again at a later frame start, which depends on
  // its FIFO and is given by the caller.
  class bl_tlm_stripe_paths;
    logic [MAX_PATHS-1:0] sending;
    logic [MAX_PATHS-1:0] stopping;

    function void word_written(int unsigned word, int unsigned frame_words, logic [MAX_PATHS-1:0] enable);
      if (word == frame_words - 1) stopping = sending & ~enable;
    endfunction

    // Paths that send the next frame
    function logic [MAX_PATHS-1:0] next_frame(logic [MAX_PATHS-1:0] joining);
      sending = (sending & ~stopping) | joining;
      stopping = '0;
      return sending;
    endfunction
  endclass

  function automatic oh_info_t parse_overhead(entity_t word0, entity_t word1);
    oh_info_t info;
    logic [47:0] jc_new_w = word0[47:0];
    logic [47:0] jc_rep_w = word1[127:80];
    logic [39:0] req_w = word1[79:40];
    logic [39:0] rsp_w = word1[39:0];
    info.fas_ok = word0[127:96] === FAS;
    info.seq = word0[95:80];
    info.member = word0[79:72];
    info.index = word0[74:72];
    info.member_rsv = word0[77:75];
    info.tm = word0[77];
    info.td = word0[76:75];
    info.report = '{rv: word0[79], rt: word0[78], rdef: word0[71:64]};
    info.id_ok = !$isunknown(word0[95:48]) && crc16_field(64'(word0[95:64]), 32) == word0[63:48];
    info.jc_new = jc_new_w[47:16];
    info.jc_new_ok = !$isunknown(jc_new_w) && crc16_field(64'(jc_new_w[47:16]), 32) == jc_new_w[15:0];
    info.jc_rep = jc_rep_w[47:16];
    info.jc_rep_ok = !$isunknown(jc_rep_w) && crc16_field(64'(jc_rep_w[47:16]), 32) == jc_rep_w[15:0];
    info.req = req_w[39:16];
    info.req_ok = !$isunknown(req_w) && crc16_field(64'(req_w[39:16]), 24) == req_w[15:0];
    info.rsp = rsp_w[39:16];
    info.rsp_ok = !$isunknown(rsp_w) && crc16_field(64'(rsp_w[39:16]), 24) == rsp_w[15:0];
    return info;
  endfunction

  // A word that starts a frame: alignment pattern and good identifier check
  function automatic bit is_candidate(entity_t word0);
    oh_info_t info = parse_overhead(word0, '0);
    return info.fas_ok && info.id_ok;
  endfunction

  // Vote of JC(n): new copies read in frame n-1 and repeat copies read in
  // frame n, from paths whose identifiers check out. Returns 0 when the frame
  // is JC lost (no good copy, or good copies that disagree).
  function automatic bit vote_jc(input oh_info_t prev[MAX_PATHS], input bit [MAX_PATHS-1:0] prev_ok,
                                 input oh_info_t cur[MAX_PATHS], input bit [MAX_PATHS-1:0] cur_ok,
                                 output jc_t jc, output int unsigned good_copies);
    bit found = 0;
    bit agree = 1;
    good_copies = 0;
    jc = '0;
    for (int p = 0; p < MAX_PATHS; p++) begin
      jc_t copy[2];
      bit good[2];
      copy[0] = prev[p].jc_new;
      good[0] = prev_ok[p] && prev[p].jc_new_ok;
      copy[1] = cur[p].jc_rep;
      good[1] = cur_ok[p] && cur[p].jc_rep_ok;
      for (int c = 0; c < 2; c++) begin
        if (!good[c]) continue;
        good_copies++;
        if (!found) jc = copy[c];
        else if (copy[c] !== jc) agree = 0;
        found = 1;
      end
    end
    return found && agree;
  endfunction

  // Merge of the member frames of one aggregate frame back into payload rows
  function automatic void merge_rows(input entity_q words[MAX_PATHS], input jc_t jc,
                                     input int unsigned frame_words, ref row_t rows[$]);
    int unsigned na = popcount(jc.mask);
    for (int unsigned r = 0; r < frame_words - 2; r++) begin
      row_t row = '0;
      for (int unsigned lane = 0; lane < na; lane++) begin
        int path = path_of_rank(jc.mask, lane);
        row[lane] = words[path][2+r];
      end
      rows.push_back(row);
    end
  endfunction

  // Rebuild counters of one receive direction
  class bl_tlm_par_counts;
    longint unsigned rebuilt[MAX_PATHS];
    longint unsigned mismatch;
    longint unsigned unrec;
    longint unsigned rows;  // payload rows with parity in force

    function void clear();
      foreach (rebuilt[p]) rebuilt[p] = 0;
      mismatch = 0;
      unrec = 0;
      rows = 0;
    endfunction

    function longint unsigned rebuilt_total();
      longint unsigned sum = 0;
      foreach (rebuilt[p]) sum += rebuilt[p];
      return sum;
    endfunction

    function string sprint();
      string text = "REBUILT";
      foreach (rebuilt[p]) text = {text, $sformatf(" %0d", rebuilt[p])};
      return $sformatf("%s, PAR_MISMATCH %0d, PAR_UNREC %0d%s", text, mismatch, unrec,
                       rows != 0 ? $sformatf(" over %0d rows", rows) : "");
    endfunction
  endclass

  // One payload row at the merge. `lanes` holds the data lanes in rank order
  // as read, `erased` the lanes whose path is invalid at R. With a valid
  // parity word and one erased lane that lane is rebuilt and its flag
  // cleared. Returns the rebuilt lane, or -1.
  function automatic int rebuild_row(ref row_t lanes, ref lane_err_t erased, input int unsigned na,
                                     input bit parity_in_force, input entity_t parity_word,
                                     input bit parity_erased, input bl_tlm_par_counts counts);
    int unsigned missing = 0;
    int lane_missing = -1;
    if (!parity_in_force) return -1;
    for (int unsigned lane = 0; lane < na; lane++) begin
      if (erased[lane]) begin
        missing++;
        lane_missing = lane;
      end
    end
    if (counts != null) counts.rows++;
    if (parity_erased) begin
      if (missing > 0 && counts != null) counts.unrec++;
      return -1;
    end
    if (missing == 0) begin
      if ((row_parity(lanes, na) ^ parity_word) != '0 && counts != null) counts.mismatch++;
      return -1;
    end
    if (missing > 1) begin
      if (counts != null) counts.unrec++;
      return -1;
    end
    lanes[lane_missing] = '0;
    lanes[lane_missing] = row_parity(lanes, na) ^ parity_word;
    erased[lane_missing] = 1'b0;
    return lane_missing;
  endfunction

  // Merge with the parity rebuild. `erased` gives, for each payload row, the
  // paths invalid at R (by path index). The payload rows and their lane
  // error flags come out in rank order, and the counters of the rebuild go
  // to `counts`.
  function automatic void merge_rebuild(input entity_q words[MAX_PATHS], input bit [MAX_PATHS-1:0] erased[$],
                                        input jc_t jc, input int unsigned frame_words, ref row_t rows[$],
                                        ref lane_err_t row_err[$], input bl_tlm_par_counts counts);
    int unsigned na = popcount(jc.mask);
    int parity = parity_path(jc);
    for (int unsigned r = 0; r < frame_words - 2; r++) begin
      row_t row = '0;
      lane_err_t err = '0;
      bit [MAX_PATHS-1:0] bad = r < erased.size() ? erased[r] : '0;
      int lane_rebuilt;
      for (int unsigned lane = 0; lane < na; lane++) begin
        int path = path_of_rank(jc.mask, lane);
        row[lane] = words[path][2+r];
        err[lane] = bad[path];
      end
      lane_rebuilt = rebuild_row(row, err, na, parity >= 0, parity >= 0 ? words[parity][2+r] : '0,
                                 parity >= 0 && bad[parity], counts);
      if (lane_rebuilt >= 0 && counts != null) counts.rebuilt[path_of_rank(jc.mask, lane_rebuilt)]++;
      rows.push_back(row);
      row_err.push_back(err);
    end
  endfunction

  // Ideal Cm for a slot count and a frame period in cycles (5 Gb/s is 25/288
  // entities per cycle at 450 MHz)
  function automatic real ideal_cm(real slots, real frame_cycles);
    return slots * 25.0 / 288.0 * frame_cycles;
  endfunction

  // ---------------------------------------------------------------------
  // GMP control law, one plan per frame start
  // ---------------------------------------------------------------------

  localparam longint GMP_K = 91022;  // 25/288 x 2^20, rounded
  localparam longint GMP_PERIOD_CAP = 23594;
  localparam longint GMP_FILL_BIAS16 = 16320;

  // What bl_gmp_ctl reads after the frame start of s, each in its own cycle
  typedef struct {
    longint unsigned    period;  // cycles since the previous frame start, or since the reset ended
    logic [15:0]        seq;
    logic [15:0]        fill;
    bit                 cont_valid;
    logic [19:0]        nco_phase;
    logic [14:0]        slots_q;
    logic signed [15:0] slot_step_q;
    logic [6:0]         slots_target;
    bit                 switch_armed;
    logic [15:0]        switch_seq;
    logic [7:0]         mask_old;
    logic [7:0]         mask_new;
    logic [11:0]        cm_step_max;
    // Two-state, so that a checker that does not sample the parity ports
    // expects no parity rather than an unknown one
    bit [7:0]           par_old;
    bit [7:0]           par_new;
  } gmp_ctl_in_t;

  function automatic longint floor_div(longint a, longint b);
    longint q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
    return q;
  endfunction

  // Sequence numbers: a is at or after b, modulo 2^16
  function automatic bit seq_reached(logic [15:0] a, logic [15:0] b);
    logic [15:0] diff = a - b;
    return diff < 16'h8000;
  endfunction

  // Cm(s+2) and the mask of JC(s+2) from the inputs of frame s, with the
  // period average and the previous result carried between frames
  class bl_tlm_gmp_ctl;
    int unsigned num_paths;
    int unsigned frame_words;
    longint      average;      // A, Q12.20
    int unsigned frame_starts;  // since the reset
    longint      cm_last;

    // Terms of the last plan, for messages
    longint      measured;
    longint      kt;
    int unsigned steps;
    longint      sigma;
    longint      product;
    longint      phase16;
    longint      fill16;
    longint      correction;
    longint      raw;
    longint      bounded;
    longint      payload;
    jc_t         jc;

    // Plans that took each branch of the law
    longint unsigned plans;
    longint unsigned with_steps[3];
    longint unsigned to_target;
    longint unsigned capped_period;
    longint unsigned below_bound;
    longint unsigned above_bound;
    longint unsigned to_payload;
    longint unsigned to_zero;

    function new(int unsigned num_paths, int unsigned frame_words);
      this.num_paths = num_paths;
      this.frame_words = frame_words;
      reset();
    endfunction

    function void reset();
      average = 0;
      frame_starts = 0;
      cm_last = 0;
    endfunction

    function logic [7:0] built();
      return 8'((1 << num_paths) - 1);
    endfunction

    // o_jc_next from the reset until the first plan is out
    function jc_t reset_jc(logic [7:0] mask_old, par_t par_old = '0);
      return '{cm: 16'd0, mask: mask_old & built(), par: par_old};
    endfunction

    function jc_t plan(gmp_ctl_in_t in);
      longint ramp_end;
      longint target;
      longint x7;
      longint low;
      longint high;
      logic [7:0] mask;
      par_t par;

      // frame period and its average; this frame uses A from before its update
      measured = GMP_K * longint'(in.period < GMP_PERIOD_CAP ? in.period : GMP_PERIOD_CAP);
      kt = average >>> 12;
      frame_starts++;
      if (frame_starts == 2) average = measured;
      else if (frame_starts > 2) average = average + floor_div(measured - average, 8);

      // slots of frame s+2
      if (!in.switch_armed || seq_reached(in.seq + 16'd1, in.switch_seq)) steps = 2;
      else if (seq_reached(in.seq + 16'd2, in.switch_seq)) steps = 1;
      else steps = 0;
      ramp_end = longint'(in.slots_q) + longint'(steps) * longint'(in.slot_step_q);
      target = 256 * longint'(in.slots_target);
      if (in.slot_step_q > 0 && longint'(in.slots_q) <= target && target < ramp_end) sigma = target;
      else if (in.slot_step_q < 0 && ramp_end < target && target <= longint'(in.slots_q)) sigma = target;
      else sigma = ramp_end;
      if (sigma < 0) sigma = 0;
      if (sigma > 32767) sigma = 32767;

      product = floor_div(sigma * kt, 4096);

      // fill with the beat in progress, in sixteenths
      x7 = 7 * longint'(in.nco_phase >> 9);
      phase16 = ((x7 + (x7 >>> 6)) >>> 6) % 128;
      fill16 = 16 * longint'(in.fill) + 128 * longint'(in.cont_valid) + phase16;
      correction = floor_div(fill16 - GMP_FILL_BIAS16, 8);

      raw = floor_div(product + correction, 16);
      low = cm_last - longint'(in.cm_step_max);
      high = cm_last + longint'(in.cm_step_max);
      bounded = raw < low ? low : (raw > high ? high : raw);

      mask = ((in.switch_armed && seq_reached(in.seq + 16'd2, in.switch_seq)) ? in.mask_new : in.mask_old) & built();
      par = (in.switch_armed && seq_reached(in.seq + 16'd2, in.switch_seq)) ? in.par_new : in.par_old;
      payload = longint'(payload_entities(mask, frame_words));
      cm_last = bounded > payload ? payload : (bounded < 0 ? 0 : bounded);
      jc = '{cm: 16'(cm_last), mask: mask, par: par};

      plans++;
      with_steps[steps]++;
      to_target += longint'(sigma == target && sigma != ramp_end);
      capped_period += longint'(frame_starts > 1 && in.period >= GMP_PERIOD_CAP);
      below_bound += longint'(raw < low);
      above_bound += longint'(raw > high);
      to_payload += longint'(bounded > payload);
      to_zero += longint'(bounded < 0);
      return jc;
    endfunction

    function string branches();
      return $sformatf("%0d plans: n = 0, 1, 2 in %0d, %0d, %0d, stopped at the target %0d, period capped %0d, step bound below %0d above %0d, held to P %0d, to 0 %0d",
                       plans, with_steps[0], with_steps[1], with_steps[2], to_target, capped_period, below_bound,
                       above_bound, to_payload, to_zero);
    endfunction

    function string terms();
      return $sformatf("M %0d kt %0d n %0d sigma %0d X %0d phase16 %0d W %0d E %0d R %0d B %0d P %0d", measured, kt,
                       steps, sigma, product, phase16, fill16, correction, raw, bounded, payload);
    endfunction
  endclass


  // ---------------------------------------------------------------------
  // Automatic shrink on path failure
  // ---------------------------------------------------------------------

  typedef enum int unsigned {
    AUTO_TARGET_NONE,
    AUTO_TARGET_SHRINK,      // failed data members out, slots cut to what the rest carry
    AUTO_TARGET_PARITY,      // parity removal
    AUTO_TARGET_IMPOSSIBLE,  // no data member left, or under one slot
    AUTO_TARGET_REFUSED      // a commit check other than the slope, or every slope down to 1
  } auto_kind_e;

  typedef struct {
    auto_kind_e  kind;
    logic [7:0]  members;
    par_t        par;
    int unsigned slots;
    int unsigned slope;
    int unsigned halvings;
    bit          ramp;
    logic [7:0]  removed;
  } auto_target_t;

  // Where the open reconfiguration stands when a newly failed path preempts it
  typedef enum int unsigned {
    OPEN_NONE,
    OPEN_IN_CHECK,    // in the commit check: aborted when the check ends
    OPEN_BEFORE_ACK,  // REQ or PREQ sent and no ACK taken
    OPEN_AFTER_ACK,   // S armed or named, or the ramp running
    OPEN_S_NO_RAMP,   // S armed or named of a change without a ramp, which completes
    OPEN_E_ARMED
  } open_phase_e;

  function automatic bl_pkg::auto_preempt_e preempt_action(open_phase_e phase);
    case (phase)
      OPEN_IN_CHECK, OPEN_BEFORE_ACK: return bl_pkg::PREEMPT_ABORTED;
      OPEN_AFTER_ACK: return bl_pkg::PREEMPT_STOPPED;
      OPEN_S_NO_RAMP, OPEN_E_ARMED: return bl_pkg::PREEMPT_WAITED;
      default: return bl_pkg::PREEMPT_NONE;
    endcase
  endfunction

  // Slope check at commit: s x 25/288 x T_f above cm_step_max - 8 entities
  // is refused, with s = slope / 256 slots per frame
  function automatic bit slope_ok(int unsigned slope, real frame_cycles, int unsigned cm_step_max);
    if (slope == 0 || slope > 256) return 0;
    return real'(slope) * 25.0 * frame_cycles <= (real'(cm_step_max) - 8.0) * 256.0 * 288.0;
  endfunction

  // First slope halved while the check refuses it; 0 when a slope of 1 is
  // refused too, or the first slope is 0
  function automatic int unsigned auto_slope_for(int unsigned first, real frame_cycles, int unsigned cm_step_max,
                                                 output int unsigned halvings);
    int unsigned slope = first;
    halvings = 0;
    if (slope == 0) return 0;
    while (!slope_ok(slope, frame_cycles, cm_step_max)) begin
      if (slope <= 1) return 0;
      slope = slope / 2;
      halvings++;
    end
    return slope;
  endfunction

  // Frames of a ramp from slots_q (8 fraction bits) down or up to a whole
  // slot count at `slope` per frame
  function automatic int unsigned ramp_frames(int unsigned slots_q, int unsigned target, int unsigned slope);
    int unsigned distance = slots_q > 256 * target ? slots_q - 256 * target : 256 * target - slots_q;
    if (distance == 0 || slope == 0) return 0;
    return (distance + slope - 1) / slope;
  endfunction

  // Reaction-time bound in cycles, from the far end's first invalid row 0
  // of the failed path to this end's frame start of E. K is 22 cycles for
  // each slope tried, and the hold-off term takes one report more than H.
  function automatic real reaction_bound(int unsigned holdoff, int unsigned lead, real t_a, real t_b, real d_ab,
                                         real d_ba, open_phase_e preempted, int unsigned halvings,
                                         int unsigned ramp);
    real h = real'(holdoff == 0 ? 1 : holdoff);
    real l = real'(lead < 2 ? 2 : lead);
    real slower = t_a > t_b ? t_a : t_b;
    real preempt = 0.0;
    real check = 22.0 * real'(halvings + 1);
    real bound;
    if (preempted == OPEN_IN_CHECK) preempt = 22.0;
    if (preempted == OPEN_E_ARMED || preempted == OPEN_S_NO_RAMP) preempt = (l + 1.0) * t_a;
    if (preempted == OPEN_AFTER_ACK) preempt = (l + 2.0) * t_a;
    bound = h * slower + t_b + d_ba;
    bound += preempt;
    bound += check + t_a + d_ab + t_b + d_ba;
    bound += (l + 1.0) * t_a;
    if (ramp > 0) bound += (real'(ramp) + l) * t_a;
    return bound;
  endfunction

  // The decision of one transmit direction, fed with the reports that its
  // merge hands on. The caller tells it what the requester does with a
  // target (completed, or ended otherwise) and keeps the membership in force.
  class bl_tlm_auto;
    int unsigned num_paths;

    // Configuration
    bit          enabled;
    int unsigned holdoff = 8;
    int unsigned first_slope = 256;
    int unsigned slots_per_path = 168;
    int unsigned cm_step_max = 64;
    logic [7:0]  tx_enable = 8'hFF;
    real         frame_cycles = 512.0;  // this end's transmit frame period

    // Membership in force
    logic [7:0]  members;
    par_t        parity;
    int unsigned slots_q;               // 8 fraction bits

    // Decision
    int unsigned count[MAX_PATHS];
    bit          have_rt;
    bit          last_rt;
    bit          set_aside;
    bit          open;
    auto_target_t open_target;

    // Results
    longint unsigned reports;   // handed on with the flag high
    longint unsigned taken;
    longint unsigned judged;
    longint unsigned set_asides;
    longint unsigned done;
    longint unsigned refused;
    longint unsigned nacked;
    longint unsigned timeouts;
    longint unsigned impossible;
    longint unsigned preempted;
    int unsigned     peak[MAX_PATHS];

    function new(int unsigned num_paths);
      this.num_paths = num_paths;
      reset();
    endfunction

    function logic [7:0] built();
      return 8'((1 << num_paths) - 1);
    endfunction

    function logic [7:0] membership();
      return (members | par_onehot(parity)) & built();
    endfunction

    static function logic [7:0] par_onehot(par_t par);
      return par.valid === 1'b1 ? 8'd1 << par.idx : 8'h00;
    endfunction

    function void restart();
      foreach (count[p]) count[p] = 0;
    endfunction

    // Transmit or receive reset: the decision and every count
    function void reset();
      restart();
      have_rt = 0;
      last_rt = 0;
      set_aside = 0;
      open = 0;
    endfunction

    function void clear_results();
      reports = 0;
      taken = 0;
      judged = 0;
      set_asides = 0;
      done = 0;
      refused = 0;
      nacked = 0;
      timeouts = 0;
      impossible = 0;
      preempted = 0;
      foreach (peak[p]) peak[p] = 0;
    endfunction

    // One report from the merge; returns 1 when it is taken. Nothing is
    // taken while auto_en is clear or no data member is in force, and the
    // first report after that is taken whatever its RT.
    function bit take(report_t report, bit flag);
      logic [7:0] data = members & built();
      logic [7:0] in_force = membership();
      if (flag) reports++;
      if (!enabled || data == 0) begin
        restart();
        have_rt = 0;
        return 0;
      end
      if (!flag || report.rv !== 1'b1) return 0;
      if (have_rt && report.rt === last_rt) return 0;
      have_rt = 1;
      last_rt = report.rt;
      taken++;
      if ((report.rdef & data) == data) begin
        set_aside = 1;
        set_asides++;
        return 1;
      end
      set_aside = 0;
      judged++;
      for (int p = 0; p < MAX_PATHS; p++) begin
        if (!in_force[p]) count[p] = 0;
        else if (report.rdef[p] === 1'b1) count[p] = count[p] < 255 ? count[p] + 1 : 255;
        else count[p] = 0;
        if (count[p] > peak[p]) peak[p] = count[p];
      end
      return 1;
    endfunction

    function logic [7:0] failed();
      logic [7:0] result = '0;
      int unsigned limit = holdoff == 0 ? 1 : holdoff;
      for (int p = 0; p < MAX_PATHS; p++) result[p] = count[p] >= limit;
      return result & membership();
    endfunction

    // Target for the failed paths now, with `also` removed as well (the data
    // members of a preempted automatic request)
    function auto_target_t target(logic [7:0] also = '0);
      auto_target_t t;
      logic [7:0] gone = (failed() | also) & members;
      int unsigned s_in = slots_q >> 8;
      t.kind = AUTO_TARGET_NONE;
      t.members = members;
      t.par = parity;
      t.slots = s_in;
      t.slope = 0;
      t.halvings = 0;
      t.ramp = 0;
      t.removed = '0;
      if (gone != 0) begin
        int unsigned remaining = popcount(members & ~gone);
        int unsigned cap = slots_per_path * remaining / 16;
        t.members = members & ~gone;
        t.removed = gone;
        t.slots = s_in < cap ? s_in : cap;
        if (remaining == 0 || t.slots < 1) begin
          t.kind = AUTO_TARGET_IMPOSSIBLE;
          return t;
        end
        t.kind = AUTO_TARGET_SHRINK;
        t.ramp = slots_q != 256 * t.slots;
        if (t.ramp) begin
          t.slope = auto_slope_for(first_slope, frame_cycles, cm_step_max, t.halvings);
          if (t.slope == 0) t.kind = AUTO_TARGET_REFUSED;
        end
        if ((t.members & ~tx_enable) != 0) t.kind = AUTO_TARGET_REFUSED;
        if (t.par.valid === 1'b1 && !tx_enable[t.par.idx]) t.kind = AUTO_TARGET_REFUSED;
      end else if ((failed() & par_onehot(parity)) != 0) begin
        t.kind = AUTO_TARGET_PARITY;
        t.par = '0;
      end
      return t;
    endfunction

    // Paths failed and outside the open automatic request. A failed parity
    // path never preempts a removal of data members, since it goes next.
    function logic [7:0] newly_failed();
      logic [7:0] part = '0;
      if (open) part = open_target.removed | par_onehot(parity);
      return failed() & ~part;
    endfunction

    // What the decision does after a report while no automatic request is
    // open: opens one, or counts an impossible or refused target and starts
    // every count over. Returns the target (kind NONE for no action).
    function auto_target_t decide();
      auto_target_t t = target();
      if (open) begin
        t.kind = AUTO_TARGET_NONE;
        return t;
      end
      case (t.kind)
        AUTO_TARGET_SHRINK, AUTO_TARGET_PARITY: begin
          open = 1;
          open_target = t;
        end
        AUTO_TARGET_IMPOSSIBLE: begin
          impossible++;
          restart();
        end
        AUTO_TARGET_REFUSED: begin
          refused++;
          restart();
        end
        default: ;
      endcase
      return t;
    endfunction

    // A newly failed path preempts the open automatic request: it ends as
    // RESTARTED and a new one removes the failed members and its own together
    function auto_target_t preempt();
      auto_target_t t;
      logic [7:0] carried = open ? open_target.removed : '0;
      preempted++;
      open = 0;
      t = target(carried);
      restart();
      if (t.kind == AUTO_TARGET_SHRINK || t.kind == AUTO_TARGET_PARITY) begin
        open = 1;
        open_target = t;
      end else if (t.kind == AUTO_TARGET_IMPOSSIBLE) begin
        impossible++;
      end else if (t.kind == AUTO_TARGET_REFUSED) begin
        refused++;
      end
      return t;
    endfunction

    // The open request completed: its target is in force
    function void completed();
      logic [7:0] in_force;
      if (!open) return;
      members = open_target.members;
      parity = open_target.par;
      slots_q = 256 * open_target.slots;
      done++;
      open = 0;
      in_force = membership();
      for (int p = 0; p < MAX_PATHS; p++) if (!in_force[p]) count[p] = 0;
    endfunction

    // The open request was NACKed or timed out: nothing changes and every
    // count starts over
    function void ended(bl_pkg::auto_outcome_e outcome);
      open = 0;
      if (outcome == bl_pkg::AUTO_NACKED) nacked++;
      if (outcome == bl_pkg::AUTO_TIMEOUT) timeouts++;
      if (outcome == bl_pkg::AUTO_REFUSED) refused++;
      restart();
    endfunction

    function string sprint();
      string text = $sformatf("members %b parity %h slots %0d.%02d, counts", members, parity, slots_q >> 8,
                              (slots_q & 255) * 100 / 256);
      for (int p = 0; p < int'(num_paths); p++) text = {text, $sformatf(" %0d", count[p])};
      return $sformatf("%s, %0d reports, %0d taken, %0d judged, %0d set aside%s", text, reports, taken, judged,
                       set_asides, open ? ", request open" : "");
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Time-of-day transfer
  // ---------------------------------------------------------------------

  typedef bl_pkg::tod_t tod_t;

  localparam longint TOD_NS_PER_SEC = 1_000_000_000;
  localparam longint TOD_LSB_PER_NS = 65536;
  localparam longint TOD_SEC_RANGE = 65536;
  localparam longint TOD_MEAS_SAT = (longint'(1) <<< 62) - 1;
  localparam int unsigned TOD_MSG_BITS = 232;
  localparam int unsigned TOD_MSG_FIRST_FRAME = 2;
  localparam int unsigned TOD_MSG_LAST_FRAME = 117;
  localparam int unsigned TOD_RECORDS = 128;
  localparam int unsigned TOD_STALE_DISTANCE = 16384;
  localparam int unsigned TOD_AGE_LIMIT = 2;

  // One-way measurement of a receive direction, as the message carries it
  typedef struct packed {
    bit                 valid;
    bit                 ovr;
    bit                 step;
    logic [2:0]         path;
    logic [15:0]        seq;
    logic signed [62:0] m;
  } tod_one_way_t;

  // Time message, bit 231 (V) first. The field order is the wire order.
  typedef struct packed {
    bit           valid;
    bit           t1_valid;
    logic [2:0]   path;
    tod_t         t1;
    tod_one_way_t meas;
    logic [29:0]  reserved;
    logic [15:0]  crc;
  } tod_message_t;

  typedef struct packed {
    logic signed [63:0] offset;
    logic signed [63:0] delay;
    tod_t               time_ref;
    logic [2:0]         path;
    logic [15:0]        seq;
    bit                 ovr;
    bit                 reused;
  } tod_result_t;

  // What a completed message gave, in the order in which the reasons apply
  typedef enum int unsigned {
    TOD_GAVE_SAMPLE,
    TOD_NO_STAMP,
    TOD_STAMP_PATH,
    TOD_FWD_INVALID,
    TOD_FWD_STALE,
    TOD_FWD_MISMATCH,
    TOD_PATH_DIFF,
    TOD_STEP
  } tod_outcome_e;

  localparam int unsigned TOD_OUTCOMES = 8;
  localparam string TOD_OUTCOME_NAME[TOD_OUTCOMES] = '{
      "TOD_SAMPLES", "TOD_NO_STAMP", "TOD_STAMP_PATH", "TOD_FWD_INVALID", "TOD_FWD_STALE", "TOD_FWD_MISMATCH",
      "TOD_PATH_DIFF", "TOD_STEP"
  };

  // What one frame handed over by the merge did to the message collection
  typedef enum int unsigned {
    TOD_FRAME_NONE,
    TOD_FRAME_COMPLETE,
    TOD_FRAME_DROP
  } tod_frame_e;

  function automatic tod_t tod_make(longint unsigned sec, longint unsigned ns, int unsigned frac = 0);
    tod_t t;
    t.sec = 48'(sec);
    t.ns = 32'(ns);
    t.frac = 16'(frac);
    return t;
  endfunction

  function automatic string tod_string(tod_t t);
    return $sformatf("%0d s %0d ns %0d", t.sec, t.ns, t.frac);
  endfunction

  // m = later - earlier in LSB, saturated at +-(2^62 - 1) once the seconds
  // differ by more than 2^16
  function automatic longint tod_measure(tod_t later, tod_t earlier, output bit ovr);
    longint delta_sec = longint'(later.sec) - longint'(earlier.sec);
    longint delta_ns = longint'(later.ns) - longint'(earlier.ns);
    longint delta_frac = longint'(later.frac) - longint'(earlier.frac);
    ovr = 1'b0;
    if (delta_sec > TOD_SEC_RANGE) begin
      ovr = 1'b1;
      return TOD_MEAS_SAT;
    end
    if (delta_sec < -TOD_SEC_RANGE) begin
      ovr = 1'b1;
      return -TOD_MEAS_SAT;
    end
    return (delta_sec * TOD_NS_PER_SEC + delta_ns) * TOD_LSB_PER_NS + delta_frac;
  endfunction

  // Offset and delay of a sample, each halved by an arithmetic shift on the
  // full width so that nothing wraps
  function automatic void tod_offset_delay(input longint m_ab, input longint m_ba, input int asym,
                                           output longint offset, output longint delay);
    logic signed [64:0] forward = m_ab;
    logic signed [64:0] reverse = m_ba;
    logic signed [64:0] skew = asym;
    logic signed [64:0] difference = forward - reverse - skew;
    logic signed [64:0] sum = forward + reverse;
    difference = difference >>> 1;
    sum = sum >>> 1;
    offset = difference[63:0];
    delay = sum[63:0];
  endfunction

  // CRC of bits 231:16, byte by byte
  function automatic logic [15:0] tod_crc(tod_message_t msg);
    logic [TOD_MSG_BITS-1:0] bits = msg;
    logic [15:0] crc = 16'hFFFF;
    for (int b = TOD_MSG_BITS / 8 - 1; b >= 2; b--) crc = crc16_byte(crc, bits[8*b+:8]);
    return crc;
  endfunction

  function automatic tod_message_t tod_seal(tod_message_t msg);
    msg.crc = tod_crc(msg);
    return msg;
  endfunction

  // TD of frame j of a multiframe: message bits 235 - 2j and 234 - 2j
  function automatic logic [1:0] tod_td(tod_message_t msg, int unsigned frame);
    logic [TOD_MSG_BITS-1:0] bits = msg;
    if (frame < TOD_MSG_FIRST_FRAME || frame > TOD_MSG_LAST_FRAME) return 2'b00;
    return {bits[235-2*frame], bits[234-2*frame]};
  endfunction

  function automatic string tod_message_string(tod_message_t msg);
    if (!msg.valid) return "no message";
    return $sformatf("TV %0d K %0d t1 %s, MV %0d MO %0d MS %0d MK %0d MSEQ %0d M %0d, CRC %h", msg.t1_valid,
                     msg.path, tod_string(msg.t1), msg.meas.valid, msg.meas.ovr, msg.meas.step, msg.meas.path,
                     msg.meas.seq, msg.meas.m, msg.crc);
  endfunction

  function automatic string tod_result_string(tod_result_t sample);
    return $sformatf("path %0d seq %0d offset %0d delay %0d time %s%s%s", sample.path, sample.seq, sample.offset,
                     sample.delay, tod_string(sample.time_ref), sample.ovr ? " out of range" : "",
                     sample.reused ? " reused" : "");
  endfunction

  // Time path of a multiframe: the preferred path while it is good, else the
  // lowest good one, else -1. Before the first valid report of the far end
  // every path counts as marked in it.
  function automatic int tod_choose_path(logic [7:0] sending, report_t own, bit far_valid, logic [7:0] far_rdef,
                                         int unsigned preferred, int unsigned num_paths);
    logic [7:0] good = '0;
    for (int p = 0; p < int'(num_paths) && p < MAX_PATHS; p++)
      good[p] = sending[p] === 1'b1 && own.rv === 1'b1 && own.rdef[p] !== 1'b1 && far_valid && far_rdef[p] !== 1'b1;
    if (preferred < MAX_PATHS && good[preferred]) return int'(preferred);
    for (int p = 0; p < MAX_PATHS; p++) if (good[p]) return p;
    return -1;
  endfunction

  typedef struct packed {
    bit          used;
    logic [15:0] seq;
    logic [2:0]  path;
    bit          marked;   // a time path was chosen
    bit          taken;    // its departure stamp was taken
    bit          stepped;  // the local time stepped after that stamp
  } tod_record_t;

  // Transmit half of one end: the time path, the departure stamp, the record
  // of the last 128 time frames and the message of each multiframe
  class bl_tlm_tod_tx;
    bit           own;        // this transmitter started the multiframe being sent
    bit           enabled;    // tod_en at its time frame
    logic [15:0]  frame_seq;  // its time frame s
    int           path;       // k, or -1
    bit           departed;
    tod_t         t1;
    bit           started;    // a time frame has started since the reset
    logic [15:0]  latest;
    tod_record_t  record[TOD_RECORDS];

    function new();
      reset();
    endfunction

    // Transmit reset and sequence preset
    function void reset();
      own = 0;
      enabled = 0;
      path = -1;
      departed = 0;
      t1 = '0;
      started = 0;
      latest = '0;
      foreach (record[i]) record[i] = '0;
    endfunction

    // The edge that fixes the sequence number of time frame `seq`, with the
    // path chosen there (-1 for none)
    function void time_frame(logic [15:0] seq, bit tod_en, int chosen);
      own = 1;
      enabled = tod_en;
      frame_seq = seq;
      path = tod_en ? chosen : -1;
      departed = 0;
      t1 = '0;
      started = 1;
      latest = seq;
      record[seq[13:7]] = '{used: 1'b1, seq: seq, path: 3'(path < 0 ? 0 : path), marked: path >= 0, taken: 1'b0,
                            stepped: 1'b0};
    endfunction

    // Word 0 of the time frame left on path k. A step in an earlier cycle is
    // before the stamp, so the entry starts unstepped.
    function void depart(tod_t stamp);
      if (!own || path < 0 || departed) return;
      departed = 1;
      t1 = stamp;
      record[frame_seq[13:7]].taken = 1'b1;
      record[frame_seq[13:7]].stepped = 1'b0;
    endfunction

    function void step();
      foreach (record[i]) if (record[i].used && record[i].taken) record[i].stepped = 1'b1;
    endfunction

    function bit has_record(logic [15:0] seq, output tod_record_t entry);
      entry = record[seq[13:7]];
      return started && entry.used && entry.seq == seq;
    endfunction

    // The message of the multiframe being sent, as loaded at frame s + 2 with
    // the measurement that the receive half holds then
    function tod_message_t message(tod_one_way_t meas, bit meas_sendable);
      tod_message_t msg = '0;
      if (!own || !enabled) return msg;
      msg.valid = 1'b1;
      if (path >= 0 && departed) begin
        msg.t1_valid = 1'b1;
        msg.path = 3'(path);
        msg.t1 = t1;
      end
      if (meas_sendable && meas.valid) msg.meas = meas;
      return tod_seal(msg);
    endfunction
  endclass

  typedef struct packed {
    bit          valid;
    logic [15:0] seq;
    logic [2:0]  path;
    tod_t        time_ref;
    bit          stepped;
    longint      order;
  } tod_stamp_t;

  // Receive half of one end: arrival stamps, message collection, the
  // one-way measurement with its age and the sample or reason of each
  // completed message. It reads the record of its own end's transmit half.
  class bl_tlm_tod_rx;
    bl_tlm_tod_tx tx;
    int unsigned  num_paths;

    // Configuration in force
    bit           enabled;
    int           asym[MAX_PATHS];

    tod_stamp_t   stamps[2];
    longint       stamp_order;

    // Collection
    bit           active;
    logic [15:0]  next_seq;
    logic [15:0]  msg_frame;  // time frame s of the message being collected
    logic [TOD_MSG_BITS-1:0] msg_bits;
    int unsigned  msg_count;
    bit           far_on;

    tod_one_way_t meas;
    int unsigned  age;

    bit           far_valid;
    logic [7:0]   far_rdef;

    bit           rx_path_valid;
    logic [2:0]   rx_path;
    bit           have_forward;
    logic [15:0]  last_forward;
    bit           sample_valid;
    tod_result_t  last_sample;

    // Counts since the last clear_counts()
    longint unsigned outcomes[TOD_OUTCOMES];
    longint unsigned drops;

    function new(bl_tlm_tod_tx tx, int unsigned num_paths);
      this.tx = tx;
      this.num_paths = num_paths;
      foreach (asym[p]) asym[p] = 0;
      reset();
      clear_counts();
    endfunction

    function void clear_counts();
      foreach (outcomes[i]) outcomes[i] = 0;
      drops = 0;
    endfunction

    function void drop_stamps();
      stamps[0] = '0;
      stamps[1] = '0;
    endfunction

    // Receive reset
    function void reset();
      drop_stamps();
      active = 0;
      far_on = 0;
      meas = '0;
      age = 0;
      far_valid = 0;
      far_rdef = '0;
      rx_path_valid = 0;
      rx_path = '0;
      have_forward = 0;
      sample_valid = 0;
      last_sample = '0;
    endfunction

    // tod_en as committed; clearing it drops the state at once, uncounted
    function void set_enable(bit tod_en);
      if (enabled && !tod_en) begin
        drop_stamps();
        active = 0;
        meas = '0;
      end
      enabled = tod_en;
    endfunction

    // A locked path took word 0 of a time frame with TM set; only the
    // lowest path of a cycle may call this
    function void arrival(logic [15:0] seq, int unsigned path, tod_t stamp);
      int slot;
      if (!enabled || seq[6:0] != 7'd0) return;
      if (!stamps[0].valid) slot = 0;
      else if (!stamps[1].valid) slot = 1;
      else slot = stamps[0].order < stamps[1].order ? 0 : 1;
      stamps[slot] = '{valid: 1'b1, seq: seq, path: 3'(path), time_ref: stamp, stepped: 1'b0, order: stamp_order++};
    endfunction

    // Path p unlocked or its word 0 disagreed in lock
    function void path_lost(int unsigned path);
      foreach (stamps[i]) if (stamps[i].valid && stamps[i].path == 3'(path)) stamps[i] = '0;
    endfunction

    // Realignment or the fall of ALIGNED
    function void realign();
      drop_stamps();
      meas = '0;
      if (active) begin
        active = 0;
        if (enabled) drops++;
      end
    endfunction

    function void step();
      foreach (stamps[i]) if (stamps[i].valid) stamps[i].stepped = 1'b1;
      if (meas.valid) meas.step = 1'b1;
    endfunction

    function bit meas_sendable();
      return meas.valid && age <= TOD_AGE_LIMIT;
    endfunction

    function tod_one_way_t meas_to_send();
      return meas_sendable() ? meas : '0;
    endfunction

    local function void drop();
      active = 0;
      drops++;
    endfunction

    // One frame handed over by the merge: its sequence number, TD, whether a
    // path passed, and the report it carried. A completed message is left in
    // `msg` and `msg_seq` (its time frame s).
    function tod_frame_e far_frame(logic [15:0] seq, logic [1:0] td, bit flag, report_t report,
                                   output tod_message_t msg, output logic [15:0] msg_seq);
      int unsigned frame = seq[6:0];
      tod_frame_e result = TOD_FRAME_NONE;
      msg = '0;
      msg_seq = '0;
      if (flag && report.rv === 1'b1) begin
        far_valid = 1;
        far_rdef = report.rdef;
      end
      if (!enabled) return TOD_FRAME_NONE;
      if (frame == 0 && meas.valid && age < 3) age++;

      if (active) begin
        if (!flag || seq != next_seq) begin
          drop();
          result = TOD_FRAME_DROP;
        end else begin
          msg_bits[TOD_MSG_BITS-1-2*msg_count-:2] = td;
          msg_count++;
          next_seq = seq + 16'd1;
          if (frame == TOD_MSG_LAST_FRAME) begin
            active = 0;
            msg = msg_bits;
            msg_seq = msg_frame;
            if (tod_crc(msg) == msg.crc) return TOD_FRAME_COMPLETE;
            drops++;
            return TOD_FRAME_DROP;
          end
        end
      end

      if (frame == TOD_MSG_FIRST_FRAME) begin
        if (flag && td[1]) begin
          active = 1;
          msg_bits = '0;
          msg_bits[TOD_MSG_BITS-1-:2] = td;
          msg_count = 1;
          next_seq = seq + 16'd1;
          msg_frame = {seq[15:7], 7'd0};
          far_on = 1;
        end else if (flag) begin
          far_on = 0;
        end else if (far_on) begin
          drops++;
          result = TOD_FRAME_DROP;
        end
      end
      return result;
    endfunction

    // The checks of a completed message from the far end. `stepped` tells
    // whether this end's time stepped while the job ran, up to the cycle
    // before the sample.
    function tod_outcome_e complete(tod_message_t msg, logic [15:0] s, bit stepped, output tod_result_t sample);
      int found = -1;
      tod_record_t entry;
      bit have_entry;
      longint m_ba;
      bit ovr;
      longint offset;
      longint delay;
      sample = '0;
      if (msg.t1_valid) begin
        rx_path_valid = 1;
        rx_path = msg.path;
      end
      foreach (stamps[i]) if (stamps[i].valid && stamps[i].seq == s) found = i;
      if (!msg.t1_valid || found < 0) return count(TOD_NO_STAMP);
      if (stamps[found].path != msg.path) return count(TOD_STAMP_PATH);

      m_ba = tod_measure(stamps[found].time_ref, msg.t1, ovr);
      meas = '{valid: 1'b1, ovr: ovr, step: stamps[found].stepped, path: msg.path, seq: s, m: 63'(m_ba)};
      age = 0;

      if (!msg.meas.valid) return count(TOD_FWD_INVALID);
      if (tx.started && 16'(tx.latest - msg.meas.seq) >= 16'(TOD_STALE_DISTANCE)) return count(TOD_FWD_STALE);
      have_entry = tx.has_record(msg.meas.seq, entry);
      if (msg.meas.seq[6:0] != 7'd0 || !have_entry || !entry.taken || entry.path != msg.meas.path)
        return count(TOD_FWD_MISMATCH);
      if (msg.meas.path != msg.path) return count(TOD_PATH_DIFF);
      if (entry.stepped || msg.meas.step || stepped) return count(TOD_STEP);

      tod_offset_delay(longint'(msg.meas.m), m_ba, asym[msg.path], offset, delay);
      sample.offset = offset;
      sample.delay = delay;
      sample.time_ref = stamps[found].time_ref;
      sample.path = msg.path;
      sample.seq = s;
      sample.ovr = msg.meas.ovr || ovr;
      sample.reused = have_forward && last_forward == msg.meas.seq;
      have_forward = 1;
      last_forward = msg.meas.seq;
      sample_valid = 1;
      last_sample = sample;
      return count(TOD_GAVE_SAMPLE);
    endfunction

    local function tod_outcome_e count(tod_outcome_e outcome);
      outcomes[outcome]++;
      return outcome;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // Packet scoreboard
  // ---------------------------------------------------------------------

  // Every good packet must come out once, in order and unchanged. A packet
  // marked errored matches nothing and is only counted. Packets skipped over
  // are lost, and a loss is an error for a packet whose id is at or above
  // protect_from, unless allow_loss is set. A packet that a testbench damaged
  // on purpose (hit) may come out unmarked with the same length and other data.
  class bl_tlm_scoreboard;
    localparam int unsigned HIT_WINDOW = 8;

    string           name;
    bit              allow_loss;
    bit              allow_loss_at_start;  // before the first good packet
    longint unsigned protect_from;
    bl_tlm_pkt       expected[$];
    int unsigned     sent;
    int unsigned     good;
    int unsigned     marked;
    int unsigned     damaged;
    int unsigned     lost;
    int unsigned     marked_open;
    int unsigned     marked_protected;
    int unsigned     errors;
    string           first_error;
    longint unsigned id_after_last;
    longint unsigned noticed_cycle;

    function new(string name);
      this.name = name;
    endfunction

    function void note_error(string what);
      errors++;
      if (first_error == "") first_error = what;
      $error("%s: %s", name, what);
    endfunction

    function void expect_pkt(bl_tlm_pkt pkt);
      expected.push_back(pkt);
      id_after_last = pkt.id + 1;
      sent++;
    endfunction

    local function int find(bl_tlm_pkt pkt);
      foreach (expected[i]) if (expected[i].same_data(pkt)) return i;
      return -1;
    endfunction

    local function string first_difference(bl_tlm_pkt want, bl_tlm_pkt seen);
      int unsigned differing = 0;
      int first = -1;
      for (int i = 0; i < want.data.size() && i < seen.data.size(); i++) begin
        if (want.data[i] !== seen.data[i]) begin
          if (first < 0) first = i;
          differing++;
        end
      end
      if (first < 0) return "";
      return $sformatf(", %0d bytes differ from byte %0d on", differing, first);
    endfunction

    // Takes expected[0..match]; a marked packet that no longer matches
    // stands for one of the packets skipped before the next match
    local function bl_tlm_pkt take(int unsigned match);
      int unsigned guarded = 0;
      int unsigned missing = (match > marked_open) ? match - marked_open : 0;
      bl_tlm_pkt found;
      for (int unsigned i = 0; i < match; i++) guarded += int'(expected[i].id >= protect_from);
      if (missing > 0 && guarded > marked_open && !allow_loss &&
          !(allow_loss_at_start && good == 0 && marked == 0 && damaged == 0))
        note_error($sformatf("%0d packet(s) missing from id %0d on (%0d bytes), noticed at cycle %0d", missing,
                             expected[0].id, expected[0].data.size(), noticed_cycle));
      lost += missing;
      marked_open = 0;
      repeat (match) void'(expected.pop_front());
      found = expected.pop_front();
      return found;
    endfunction

    // Scores one packet out; returns the expected packet it stands for, or null
    function bl_tlm_pkt got(bl_tlm_pkt pkt);
      int match = find(pkt);
      noticed_cycle = pkt.cycle;
      if (pkt.err) begin
        if (match >= 0) begin
          bl_tlm_pkt found = take(match);
          marked++;
          if (found.id >= protect_from) marked_protected++;
          return found;
        end
        // Too damaged to match: it stands for the packet next in line
        if (expected.size() > 0 && expected[0].id >= protect_from) marked_protected++;
        marked++;
        marked_open++;
        return null;
      end
      if (match < 0) begin
        for (int i = 0; i < expected.size() && i < HIT_WINDOW; i++) begin
          if (expected[i].hit && expected[i].data.size() == pkt.data.size()) begin
            bl_tlm_pkt found = take(i);
            damaged++;
            return found;
          end
        end
        note_error($sformatf("unexpected or corrupted packet of %0d bytes at cycle %0d, id %0d of %0d bytes expected next%s",
                             pkt.data.size(), pkt.cycle, expected.size() ? expected[0].id : -1,
                             expected.size() ? expected[0].data.size() : -1,
                             expected.size() ? first_difference(expected[0], pkt) : ""));
        return null;
      end
      begin
        bl_tlm_pkt found = take(match);
        good++;
        return found;
      end
    endfunction

    // Protects every packet expected from now on. Packets that are still
    // protected stay so, since a board that was never unprotected (the
    // container of the end that was not reset) can still hold a backlog.
    function void protect_new();
      if (id_after_last < protect_from) protect_from = id_after_last;
    endfunction

    // Lets every packet from now on be lost, until protect_new()
    function void unprotect();
      protect_from = '1;
    endfunction

    // Counts what is still expected as lost; an error for protected packets
    function void write_off_pending();
      foreach (expected[i]) begin
        if (expected[i].id >= protect_from && !allow_loss) begin
          note_error($sformatf("%0d packet(s) never came out, from id %0d on", expected.size() - i,
                               expected[i].id));
          break;
        end
      end
      lost += expected.size();
      expected.delete();
    endfunction

    function string summary();
      return $sformatf("%s: %0d sent, %0d good, %0d marked, %0d damaged, %0d lost, %0d pending, %0d errors",
                       name, sent, good, marked, damaged, lost, expected.size(), errors);
    endfunction
  endclass

endpackage

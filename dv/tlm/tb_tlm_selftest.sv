// Self-test of the reference model: packets through encap, map and stripe and back
module tb_tlm_selftest;
  import bl_tlm_pkg::*;

  parameter int unsigned NUM_PATHS = 8;
  parameter int unsigned FRAME_WORDS = 512;
  parameter int unsigned PACKETS = 60;

  localparam int unsigned WATCHDOG_CYCLES = 100000;

  string test_name = "tlm_selftest";
  bit clk;
  int unsigned cycle;
  int unsigned failures;
  string first_failure;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1);
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) return;
    failures++;
    if (first_failure == "") first_failure = what;
    $error("%s", what);
  endfunction

  // One transmitted link: packets, container, JC schedule and member frames
  bl_tlm_pkt       packets[$];
  byte_t           container[$];
  longint unsigned starts[$];
  entity_t         entities[$];
  jc_t             jc_sched[$];
  logic [7:0]      sending[$];
  msg_t            req_sched[$];
  msg_t            rsp_sched[$];
  report_t         report_sched[$];
  entity_q         frames[$][MAX_PATHS];
  logic [15:0]     seq_base;
  int              parity_at = -1;       // parity path of the frames built, or -1
  bit [MAX_PATHS-1:0] row_erase[longint]; // paths erased in one payload row, by {frame, row}

  function automatic bl_tlm_pkt random_packet(int unsigned id);
    bl_tlm_pkt pkt = new();
    int unsigned len;
    case ($urandom_range(3))
      0: len = $urandom_range(64, 80);
      1: len = $urandom_range(9100, 9216);
      default: len = $urandom_range(64, 9216);
    endcase
    repeat (len) pkt.data.push_back(8'($urandom));
    pkt.id = id;
    return pkt;
  endfunction

  function automatic logic [7:0] random_mask(bit allow_empty);
    logic [7:0] mask;
    do mask = 8'($urandom) & 8'((1 << NUM_PATHS) - 1);
    while (mask == 0 && !allow_empty);
    return mask;
  endfunction

  // Packets into the container, with idle units between some of them
  task automatic build_container();
    bl_tlm_encap encap = new();
    packets.delete();
    for (int unsigned i = 0; i < PACKETS; i++) begin
      packets.push_back(random_packet(i));
      if ($urandom_range(2) == 0) encap.put_idle(4 * $urandom_range(16, 200));
      encap.put_packet(packets[i]);
    end
    encap.pad_idle_to(((encap.stream.size() + 68 + 15) / 16) * 16);
    check(encap.stream.size() % 16 == 0, "container is not a whole number of entities");
    check(encap.packets == PACKETS, "encapsulator packet count");
    container = encap.stream;
    starts = encap.starts;
    entities.delete();
    bytes_to_entities(container, entities);
  endtask

  // JC schedule that uses up the container, then the frames of every sending path
  task automatic build_frames();
    entity_t src[$] = entities;
    int unsigned left = entities.size();
    jc_sched.delete();
    sending.delete();
    req_sched.delete();
    rsp_sched.delete();
    report_sched.delete();
    frames.delete();
    while (left > 0) begin
      jc_t jc;
      int unsigned p;
      do jc.mask = random_mask(0) & ~8'(parity_at >= 0 ? 1 << parity_at : 0);
      while (jc.mask == 0);
      jc.par = parity_field(parity_at >= 0, parity_at >= 0 ? parity_at : 0);
      p = payload_entities(jc.mask, FRAME_WORDS);
      jc.cm = 16'($urandom_range(p / 2, p));
      if (jc.cm > left) jc.cm = 16'(left);
      left -= jc.cm;
      jc_sched.push_back(jc);
    end
    jc_sched.push_back('{cm: 16'd0, mask: jc_sched[$].mask, par: jc_sched[$].par});

    foreach (jc_sched[n]) begin
      row_t rows[$];
      int unsigned count = 0;
      int unsigned under;
      entity_q words[MAX_PATHS];
      msg_t req;
      msg_t rsp;
      if (n == jc_sched.size() - 1) break;

      // exactly Cm data positions
      for (int unsigned j = 1; j <= payload_entities(jc_sched[n].mask, FRAME_WORDS); j++)
        count += is_data(j, jc_sched[n].cm, payload_entities(jc_sched[n].mask, FRAME_WORDS));
      check(count == jc_sched[n].cm, $sformatf("frame %0d: %0d data positions for Cm %0d", n, count,
                                               jc_sched[n].cm));
      under = map_frame(src, jc_sched[n], FRAME_WORDS, rows);
      check(under == 0, $sformatf("frame %0d: mapper underflow %0d", n, under));
      check(rows.size() == FRAME_WORDS - 2, "row count");

      sending.push_back(jc_sched[n].mask | random_mask(1) | 8'(parity_at >= 0 ? 1 << parity_at : 0));
      req = '{mtype: 4'($urandom), txn: 4'($urandom), arg: 16'($urandom)};
      rsp = '{mtype: 4'($urandom), txn: 4'($urandom), arg: 16'($urandom)};
      req_sched.push_back(req);
      rsp_sched.push_back(rsp);
      report_sched.push_back('{rv: 1'($urandom), rt: 1'($urandom), rdef: 8'($urandom) & 8'((1 << NUM_PATHS) - 1)});
      for (int p = 0; p < MAX_PATHS; p++) begin
        if (sending[n][p])
          build_member_frame(p, 16'(seq_base + n), jc_sched[n+1], jc_sched[n], req, rsp, rows, words[p],
                             report_sched[n]);
      end
      frames.push_back(words);
    end
    check(src.size() == 0, $sformatf("%0d entities left after the last frame", src.size()));
  endtask

  // Member frames back to a container with error flags. Path-level faults are
  // applied by the caller on the frames before this runs: lane_bad erases a
  // path for a whole frame, row_erase for single payload rows.
  task automatic receive(input bit [MAX_PATHS-1:0] lane_bad[$], ref entity_t rx_entities[$],
                         ref bit rx_err[$], output int unsigned lost_frames,
                         input bl_tlm_par_counts counts = null);
    oh_info_t prev[MAX_PATHS];
    bit [MAX_PATHS-1:0] prev_ok = '0;
    jc_t last_jc = '0;
    lost_frames = 0;
    foreach (frames[n]) begin
      oh_info_t cur[MAX_PATHS];
      bit [MAX_PATHS-1:0] cur_ok = '0;
      jc_t jc;
      int unsigned copies;
      bit jc_good;
      row_t rows[$];
      lane_err_t row_err[$];
      bit [MAX_PATHS-1:0] erased[$];
      for (int p = 0; p < MAX_PATHS; p++) begin
        cur[p] = '0;
        if (!sending[n][p]) continue;
        check(frames[n][p].size() == FRAME_WORDS, $sformatf("frame %0d path %0d: %0d words", n, p,
                                                            frames[n][p].size()));
        cur[p] = parse_overhead(frames[n][p][0], frames[n][p][1]);
        cur_ok[p] = cur[p].fas_ok && cur[p].id_ok && cur[p].seq == 16'(seq_base + n) && cur[p].index == p;
        check(cur[p].req_ok && cur[p].req == req_sched[n] && cur[p].rsp_ok && cur[p].rsp == rsp_sched[n],
              $sformatf("frame %0d path %0d: messages", n, p));
        check(cur[p].report === report_sched[n] && cur[p].member_rsv === 3'b000,
              $sformatf("frame %0d path %0d: report %h, %h sent", n, p, cur[p].report, report_sched[n]));
      end
      check(cur_ok == sending[n], $sformatf("frame %0d: identifiers %b, sending %b", n, cur_ok, sending[n]));

      jc_good = vote_jc(prev, prev_ok, cur, cur_ok, jc, copies);
      if (!jc_good) begin
        jc = last_jc;
        lost_frames++;
      end else begin
        check(jc == jc_sched[n], $sformatf("frame %0d: voted JC %h, sent %h", n, jc, jc_sched[n]));
      end

      for (int unsigned r = 0; r < FRAME_WORDS - 2; r++) begin
        longint unsigned key = longint'(n) * FRAME_WORDS + r;
        erased.push_back(lane_bad[n] | (row_erase.exists(key) ? row_erase[key] : '0));
      end
      merge_rebuild(frames[n], erased, jc, FRAME_WORDS, rows, row_err, counts);
      if (parity_path(jc) < 0) begin
        // without parity the plain merge must give the same rows
        row_t plain[$];
        merge_rows(frames[n], jc, FRAME_WORDS, plain);
        foreach (plain[r])
          if (plain[r] !== rows[r]) begin
            check(0, $sformatf("frame %0d row %0d: merge with and without the rebuild differ", n, r));
            break;
          end
      end
      demap_frame(rows, row_err, jc, !jc_good, FRAME_WORDS, rx_entities, rx_err);
      last_jc = jc;
      prev = cur;
      prev_ok = cur_ok;
    end
  endtask

  // CRC against the check value of CRC-16/CCITT-FALSE and against bl_pkg
  task automatic test_crc();
    string check_string = "123456789";
    byte_t digits[$];
    for (int i = 0; i < check_string.len(); i++) digits.push_back(check_string[i]);
    check(crc16_bytes(digits) == 16'h29B1, $sformatf("CRC check value %h", crc16_bytes(digits)));
    // worked examples of the specification
    check(id_crc(16'd0, 8'd3) == 16'hD193, "ID CRC of sequence 0 on path 3");
    check(header(1'b0, 64) == 32'h0040_55CB, "header of a 64-byte packet");
    check(header(1'b1, 64) == 32'h8040_4E53, "header of a minimum idle unit");
    begin
      int unsigned data_positions[$];
      for (int j = 1; j <= 12; j++) if (is_data(j, 5, 12)) data_positions.push_back(j);
      check(data_positions.size() == 5 && data_positions[0] == 3 && data_positions[1] == 5 &&
            data_positions[2] == 8 && data_positions[3] == 10 && data_positions[4] == 12,
            "data positions of Cm 5 in P 12");
    end
    begin
      entity_t src[$];
      row_t rows[$];
      jc_t jc = '{cm: 16'd5, mask: 8'h05, par: '0};
      for (int c = 0; c < 5; c++) src.push_back(entity_t'(c + 1));
      void'(map_frame(src, jc, 8, rows));
      check(rows.size() == 6 && rows[1][0] == 1 && rows[2][0] == 2 && rows[3][1] == 3 && rows[4][1] == 4 &&
            rows[5][1] == 5 && rows[0] == '0, "placement of the two-member example");
    end
    repeat (200) begin
      logic [31:0] value = $urandom;
      bl_pkg::hdr_len_t field = value[15:0];
      check(crc16_field(64'(value), 32) == bl_pkg::crc16_ccitt32(value), "CRC-32-bit field disagrees with bl_pkg");
      check(crc16_field(64'(value[23:0]), 24) == bl_pkg::crc16_ccitt24(value[23:0]),
            "CRC-24-bit field disagrees with bl_pkg");
      check(jc_wire(value) == bl_pkg::jc_encode(value), "JC wire disagrees with bl_pkg");
      check(id_crc(value[31:16], value[15:8]) == bl_pkg::id_crc(value[31:16], value[15:8]),
            "ID CRC disagrees with bl_pkg");
      field.rsv = 1'b0;
      check(header(field.idle, field.len) == bl_pkg::hdr_encode(field), "header disagrees with bl_pkg");
    end
  endtask

  // Word 0 with a report: the ID CRC covers it, a flipped report bit fails it
  task automatic test_report_word();
    report_t empty = '0;
    check(id_crc_report(16'd0, 3, empty) == 16'hD193, "ID CRC of sequence 0 on path 3 with an empty report");
    check(overhead0(16'd0, 3, '0) == overhead0(16'd0, 3, '0, empty), "the default report is empty");
    repeat (200) begin
      logic [15:0] seq = 16'($urandom);
      int unsigned path = $urandom_range(0, MAX_PATHS - 1);
      report_t report = '{rv: 1'($urandom), rt: 1'($urandom), rdef: 8'($urandom)};
      bl_pkg::member_t member = '{rv: report.rv, rt: report.rt, rsv: 3'b000, idx: 3'(path)};
      entity_t word = overhead0(seq, path, '0, report);
      oh_info_t info = parse_overhead(word, '0);
      int unsigned flip = $urandom_range(64, 79);
      check(id_crc_report(seq, path, report) == bl_pkg::oh0_id_crc(seq, member, report.rdef),
            "ID CRC with a report disagrees with bl_pkg");
      check(info.fas_ok && info.id_ok && info.seq == seq && info.index == path && info.report === report &&
            info.member_rsv == 3'b000, $sformatf("word 0 %h does not parse back", word));
      word[flip] = ~word[flip];
      check(!is_candidate(word), $sformatf("word 0 with bit %0d of the report flipped passes the ID CRC", flip));
    end
  endtask

  // The decision of the automatic shrink, case by case
  task automatic test_decision();
    bl_tlm_auto model = new(8);
    auto_target_t t;
    int unsigned halvings;
    real bound;
    report_t clear = '{rv: 1'b1, rt: 1'b0, rdef: 8'h00};
    report_t bad = '{rv: 1'b1, rt: 1'b0, rdef: 8'h04};

    // reaction-time example of the specification
    bound = reaction_bound(8, 4, 512.0, 512.0, 3900.0, 3900.0, OPEN_NONE, 0, ramp_frames(80 * 256, 73, 256));
    check(bound == 25546.0, $sformatf("reaction-time example gives %.0f cycles, 25,546 expected", bound));
    check(ramp_frames(80 * 256, 73, 256) == 7, "ramp of 80 to 73 slots at 256");
    check(ramp_frames(80 * 256, 68, 128) == 24, "ramp of 80 to 68 slots at 128");
    check(reaction_bound(8, 4, 512.0, 512.0, 3900.0, 3900.0, OPEN_E_ARMED, 0, 7) == 25546.0 + 5.0 * 512.0,
          "preemption term of an armed E");
    check(reaction_bound(8, 4, 512.0, 512.0, 3900.0, 3900.0, OPEN_AFTER_ACK, 1, 7) == 25546.0 + 6.0 * 512.0 + 22.0,
          "preemption term of a stopped ramp and one halving");
    check(reaction_bound(8, 4, 512.0, 512.0, 3900.0, 3900.0, OPEN_NONE, 8, 7) == 25546.0 + 8.0 * 22.0,
          "the longest check, nine slopes tried");
    check(reaction_bound(8, 1, 512.0, 512.0, 3900.0, 3900.0, OPEN_NONE, 0, 0) ==
          8.0 * 512 + 512 + 3900 + 22 + 512 + 3900 + 512 + 3900 + 3.0 * 512, "lead below 2 and no ramp");
    check(reaction_bound(8, 4, 853.0, 512.0, 3900.0, 3900.0, OPEN_NONE, 0, 0) ==
          8.0 * 853 + 512 + 3900 + 22 + 853 + 3900 + 512 + 3900 + 5.0 * 853, "the slower frame period in the hold-off");

    // slope check: one slot per frame at r = 0.8 and 0.7, half a slot at 0.7
    check(slope_ok(256, 640.0, 64), "one slot per frame refused at r = 0.8");
    check(!slope_ok(256, 512.0 / 0.7, 64), "one slot per frame accepted at r = 0.7");
    check(!slope_ok(256, 512.0 / 0.6, 64), "one slot per frame accepted at r = 0.6");
    check(auto_slope_for(256, 512.0 / 0.7, 64, halvings) == 128 && halvings == 1, "halving at r = 0.7");
    check(auto_slope_for(300, 512.0, 64, halvings) == 150 && halvings == 1, "a slope above 256 is halved");
    check(auto_slope_for(256, 1.0e6, 64, halvings) == 0, "a refused slope of 1 refuses the request");

    // 7 data members and parity on 7 at 80 slots, 183/16 slots a member
    model.enabled = 1;
    model.slots_per_path = 183;
    model.members = 8'h7F;
    model.parity = parity_field(1, 7);
    model.slots_q = 80 * 256;
    for (int i = 0; i < 7; i++) begin
      bad.rt = ~bad.rt;
      check(model.take(bad, 1), $sformatf("report %0d with a new RT not taken", i));
    end
    check(model.failed() == 8'h00 && model.count[2] == 7, "failed before the hold-off");
    check(!model.take(bad, 1), "a report with the same RT taken again");
    check(!model.take('{rv: 1'b0, rt: ~bad.rt, rdef: 8'h04}, 1), "a report without RV taken");
    check(!model.take('{rv: 1'b1, rt: ~bad.rt, rdef: 8'h04}, 0), "a report with the flag low taken");
    check(model.count[2] == 7, "reports not taken moved a count");
    bad.rt = ~bad.rt;
    void'(model.take(bad, 1));
    check(model.failed() == 8'h04, "path 2 not failed at the hold-off");
    t = model.decide();
    check(t.kind == AUTO_TARGET_SHRINK && t.members == 8'h7B && t.slots == 68 && t.par == parity_field(1, 7) &&
          t.slope == 256 && t.removed == 8'h04 && model.open, $sformatf("first target: %p", t));
    model.completed();
    check(model.members == 8'h7B && model.slots_q == 68 * 256 && model.count[2] == 0 && model.done == 1,
          "completion of the first shrink");

    // the second member: 57 slots
    bad.rdef = 8'h10;
    repeat (8) begin
      bad.rt = ~bad.rt;
      void'(model.take(bad, 1));
      t = model.decide();
    end
    check(t.kind == AUTO_TARGET_SHRINK && t.members == 8'h6B && t.slots == 57, $sformatf("second target: %p", t));
    model.completed();

    // the parity path: a parity removal with slots and members kept
    bad.rdef = 8'h80;
    repeat (8) begin
      bad.rt = ~bad.rt;
      void'(model.take(bad, 1));
      t = model.decide();
    end
    check(t.kind == AUTO_TARGET_PARITY && t.par == '0 && t.members == 8'h6B && t.slots == 57 && !t.ramp,
          $sformatf("parity target: %p", t));
    model.completed();
    check(model.parity == '0 && model.done == 3, "parity removal completed");

    // a clear bit starts a count over, frames without a report leave it
    bad.rdef = 8'h01;
    repeat (5) begin
      bad.rt = ~bad.rt;
      void'(model.take(bad, 1));
    end
    clear.rt = ~bad.rt;
    void'(model.take(clear, 1));
    check(model.count[0] == 0, "a clear bit left the count");
    bad.rt = ~clear.rt;
    void'(model.take(bad, 1));
    void'(model.take(bad, 0));
    check(model.count[0] == 1, "a frame without a report moved the count");

    // every data member set: set aside, no count moves
    bad.rt = ~bad.rt;
    bad.rdef = 8'h6B;
    check(model.take(bad, 1) && model.set_aside && model.set_asides == 1 && model.count[0] == 1,
          "a report with every data member set was not set aside");
    bad.rdef = 8'hEB;
    bad.rt = ~bad.rt;
    check(model.take(bad, 1) && model.set_aside, "every data member and a standby set");

    // the last data member can never go: one member left
    model.reset();
    model.members = 8'h01;
    model.parity = parity_field(1, 1);
    model.slots_q = 10 * 256;
    bad.rdef = 8'h01;
    repeat (20) begin
      bad.rt = ~bad.rt;
      void'(model.take(bad, 1));
      t = model.decide();
      check(t.kind == AUTO_TARGET_NONE, "a report on the last data member led to a target");
    end
    check(model.set_asides == 22, $sformatf("%0d set aside", model.set_asides));

    // impossible: a target under one slot
    model.reset();
    model.members = 8'h03;
    model.parity = '0;
    model.slots_per_path = 8;
    model.slots_q = 1 * 256;
    bad.rdef = 8'h02;
    repeat (8) begin
      bad.rt = ~bad.rt;
      void'(model.take(bad, 1));
    end
    t = model.decide();
    check(t.kind == AUTO_TARGET_IMPOSSIBLE && model.impossible == 1 && model.count[1] == 0 && !model.open,
          $sformatf("target under one slot: %p", t));

    // both failed: data members first, then the parity while its count stands
    model.reset();
    model.members = 8'h0F;
    model.parity = parity_field(1, 4);
    model.slots_per_path = 183;
    model.slots_q = 40 * 256;
    model.holdoff = 0;
    bad.rdef = 8'h12;
    bad.rt = ~bad.rt;
    void'(model.take(bad, 1));
    t = model.decide();
    check(model.failed() == 8'h12 && t.kind == AUTO_TARGET_SHRINK && t.members == 8'h0D && t.slots == 34 &&
          t.par == parity_field(1, 4), $sformatf("a hold-off of 0 acts as 1, data first: %p", t));
    model.completed();
    t = model.decide();
    check(t.kind == AUTO_TARGET_PARITY, $sformatf("parity removal after the data member: %p", t));
    model.ended(bl_pkg::AUTO_NACKED);
    check(model.nacked == 1 && model.count[4] == 0 && !model.open, "a NACK starts every count over");

    // preemption: the open request's member and the new one go together
    model.reset();
    model.members = 8'hFF;
    model.parity = '0;
    model.slots_per_path = 168;
    model.slots_q = 80 * 256;
    model.holdoff = 3;
    bad.rdef = 8'h01;
    repeat (3) begin
      bad.rt = ~bad.rt;
      void'(model.take(bad, 1));
    end
    t = model.decide();
    check(t.kind == AUTO_TARGET_SHRINK && t.slots == 73 && t.members == 8'hFE, $sformatf("before the preemption: %p", t));
    check(model.newly_failed() == 8'h00, "the open request's own member is newly failed");
    bad.rdef = 8'h41;
    repeat (3) begin
      bad.rt = ~bad.rt;
      void'(model.take(bad, 1));
    end
    check(model.newly_failed() == 8'h40, "a second failure is not newly failed");
    t = model.preempt();
    check(t.kind == AUTO_TARGET_SHRINK && t.members == 8'hBE && t.removed == 8'h41 && t.slots == 63 &&
          model.preempted == 1 && model.count[0] == 0 && model.count[6] == 0,
          $sformatf("preemption target: %p", t));
    bad.rdef = 8'hC1;
    model.parity = parity_field(1, 7);
    repeat (3) begin
      bad.rt = ~bad.rt;
      void'(model.take(bad, 1));
    end
    check((model.failed() & 8'h80) != 0 && model.newly_failed() == 8'h00, "a failed parity path preempts a data removal");
    model.parity = '0;
    check(preempt_action(OPEN_IN_CHECK) == bl_pkg::PREEMPT_ABORTED &&
          preempt_action(OPEN_S_NO_RAMP) == bl_pkg::PREEMPT_WAITED &&
          reaction_bound(8, 4, 512.0, 512.0, 3900.0, 3900.0, OPEN_IN_CHECK, 0, 7) == 25546.0 + 22.0 &&
          reaction_bound(8, 4, 512.0, 512.0, 3900.0, 3900.0, OPEN_S_NO_RAMP, 0, 7) == 25546.0 + 5.0 * 512.0,
          "preemption in the check and of a change without a ramp");
    check(preempt_action(OPEN_BEFORE_ACK) == bl_pkg::PREEMPT_ABORTED &&
          preempt_action(OPEN_AFTER_ACK) == bl_pkg::PREEMPT_STOPPED &&
          preempt_action(OPEN_E_ARMED) == bl_pkg::PREEMPT_WAITED && preempt_action(OPEN_NONE) == bl_pkg::PREEMPT_NONE,
          "preemption actions");

    // a stopped ramp leaves a fraction, the target takes the whole part
    model.reset();
    model.members = 8'hFF;
    model.slots_q = 75 * 256 + 128;
    model.holdoff = 1;
    bad.rdef = 8'h02;
    bad.rt = ~bad.rt;
    void'(model.take(bad, 1));
    t = model.decide();
    check(t.slots == 73 && t.ramp && t.members == 8'hFD, $sformatf("target after a stopped ramp: %p", t));
    model.ended(bl_pkg::AUTO_TIMEOUT);

    // r = 0.7 halves the slope once, a path disabled refuses the request
    model.reset();
    model.frame_cycles = 512.0 / 0.7;
    bad.rt = ~bad.rt;
    void'(model.take(bad, 1));
    t = model.decide();
    check(t.slope == 128 && t.halvings == 1, $sformatf("slope at r = 0.7: %p", t));
    model.ended(bl_pkg::AUTO_TIMEOUT);
    model.tx_enable = 8'hF7;
    bad.rt = ~bad.rt;
    void'(model.take(bad, 1));
    t = model.decide();
    check(t.kind == AUTO_TARGET_REFUSED && model.refused == 1 && model.timeouts == 2,
          $sformatf("target on a disabled path: %p", t));

    // auto_en clear: every count is zero and nothing is taken; once it is
    // set, the first report is taken whatever its RT
    model.reset();
    model.tx_enable = 8'hFF;
    bad.rt = ~bad.rt;
    check(model.take(bad, 1) && model.count[1] == 1, "a report not taken with auto_en set");
    model.enabled = 0;
    bad.rt = ~bad.rt;
    check(!model.take(bad, 1) && model.count[1] == 0, "a report taken with auto_en clear");
    model.enabled = 1;
    check(model.take(bad, 1) && model.count[1] == 1, "the first report after auto_en is set not taken");
    check(!model.take(bad, 1), "the same RT taken twice after auto_en is set");

    // no data member in force: nothing taken, nothing set aside
    model.reset();
    model.members = 8'h00;
    model.parity = '0;
    model.set_asides = 0;
    bad.rdef = 8'hFF;
    bad.rt = ~bad.rt;
    check(!model.take(bad, 1) && model.set_asides == 0, "a report taken with no data member in force");
    model.members = 8'h01;
    check(model.take(bad, 1) && model.set_asides == 1, "the first report after the bring-up not taken");
  endtask

  // Delineation of the received container against the sent packets
  task automatic check_decap(string name, const ref byte_t s[$], const ref bit s_err[$],
                             input longint unsigned start, input bit start_locked, input bit any_byte,
                             input bit allow_loss, output bl_tlm_scoreboard board);
    bl_tlm_decap decap = new();
    decap.any_byte = any_byte;
    decap.run(s, s_err, start, start_locked);
    board = new(name);
    board.allow_loss = allow_loss;
    board.allow_loss_at_start = !start_locked;
    foreach (packets[i]) board.expect_pkt(packets[i]);
    foreach (decap.out[i]) board.got(decap.out[i]);
    check(board.errors == 0, $sformatf("%s: %s", name, board.first_error));
    $display("%s, %0d header check failures", board.summary(), decap.hec_errors);
  endtask

  // Enables of one sending path through three frames: cleared and set again
  // within a frame, cleared only at the last word, and cleared across the end
  task automatic test_stripe_enable();
    bl_tlm_stripe_paths paths = new();
    logic [MAX_PATHS-1:0] enable = '1;
    logic [MAX_PATHS-1:0] next;
    int unsigned last = FRAME_WORDS - 1;
    paths.sending = 8'h08;
    paths.stopping = '0;
    for (int unsigned w = 0; w < FRAME_WORDS; w++) begin
      enable[3] = !(w >= FRAME_WORDS / 4 && w < FRAME_WORDS / 2);
      paths.word_written(w, FRAME_WORDS, enable);
    end
    next = paths.next_frame('0);
    check(next[3], "a disable withdrawn within the frame stopped the path");
    for (int unsigned w = 0; w < FRAME_WORDS; w++) begin
      enable[3] = w != last;
      paths.word_written(w, FRAME_WORDS, enable);
    end
    next = paths.next_frame('0);
    check(!next[3], "a disable at the last word did not stop the path");
    paths.sending = 8'h08;
    for (int unsigned w = FRAME_WORDS / 2; w < FRAME_WORDS; w++) paths.word_written(w, FRAME_WORDS, 8'h00);
    next = paths.next_frame('0);
    for (int unsigned w = 0; w < FRAME_WORDS / 4; w++) paths.word_written(w, FRAME_WORDS, 8'h08);
    check(!next[3] && !paths.next_frame('0)[3], "a disable withdrawn in the next frame did not stop the path");
    check(paths.next_frame(8'h08)[3], "a stopped path did not join when told");
  endtask

  // An older false candidate confirms far ahead, a younger true one confirms
  // first. The hunt must lock at the younger one's confirmation.
  task automatic test_first_confirmation();
    localparam int unsigned LENGTH = 200;
    localparam int unsigned FAKE_AT = 8;
    localparam int unsigned TARGET = 4;
    localparam int unsigned COUNT = 8;
    bl_tlm_encap encap = new();
    bl_tlm_pkt sent[$];
    bit no_err[$];
    logic [31:0] fake;

    for (int unsigned i = 0; i < COUNT; i++) begin
      bl_tlm_pkt pkt = new();
      pkt.id = i;
      for (int unsigned b = 0; b < LENGTH; b++) pkt.data.push_back(i == 0 ? 8'h00 : 8'($urandom));
      sent.push_back(pkt);
    end
    // headers at 0, 204, 408, ...: the fake idle unit at byte 8 ends where packet 4 starts
    fake = header(1'b1, TARGET * (LENGTH + HDR_BYTES) - FAKE_AT - HDR_BYTES);
    for (int b = 0; b < 4; b++) sent[0].data[FAKE_AT - HDR_BYTES + b] = fake[31-8*b-:8];
    foreach (sent[i]) encap.put_packet(sent[i]);
    encap.pad_idle_to(((encap.stream.size() + 68 + 127) / 128) * 128);
    check(encap.starts[TARGET] == TARGET * (LENGTH + HDR_BYTES), "first confirmation: stream layout");

    for (int grain = 0; grain < 2; grain++) begin
      bl_tlm_decap decap = new();
      decap.arrival_bytes = grain ? 128 : 0;
      if (grain) begin
        // beat by beat, as the delineation receives it
        decap.restart(1'b0, 0);
        decap.pos = HDR_BYTES;
        for (int unsigned b = 0; b < encap.stream.size(); b++) begin
          decap.push_byte(encap.stream[b], 1'b0);
          if (b % 128 == 127) decap.process();
        end
      end else begin
        decap.run(encap.stream, no_err, HDR_BYTES, 1'b0);
      end
      check(decap.out.size() == COUNT - 2 && decap.out[0].same_data(sent[2]),
            $sformatf("first confirmation (arrival %0d bytes): %0d packets out, the first at byte %0d, packet 2 at byte %0d expected",
                      decap.arrival_bytes, decap.out.size(), decap.out.size() ? decap.out[0].start : 0,
                      encap.starts[2]));
    end
  endtask


  // Received container against the sent one: entities and flags
  task automatic compare_entities(string what, const ref entity_t rx_entities[$], const ref bit rx_err[$],
                                  output int unsigned flagged, output int unsigned wrong);
    flagged = 0;
    wrong = 0;
    check(rx_entities.size() == entities.size(), $sformatf("%s: %0d entities back, %0d sent", what,
                                                           rx_entities.size(), entities.size()));
    foreach (entities[i]) begin
      if (i >= rx_entities.size()) break;
      if (rx_err[i]) flagged++;
      else if (rx_entities[i] !== entities[i]) wrong++;
    end
  endtask

  // Data member lanes and parity words of the frames as built: every payload
  // row of the parity path is the XOR of the member lanes
  task automatic check_parity_words();
    foreach (frames[n]) begin
      jc_t jc = jc_sched[n];
      int parity = parity_path(jc);
      check(parity == parity_at, $sformatf("frame %0d: parity path %0d, %0d expected", n, parity, parity_at));
      if (parity < 0) continue;
      for (int unsigned w = 2; w < FRAME_WORDS; w++) begin
        entity_t sum = frames[n][parity][w];
        for (int p = 0; p < MAX_PATHS; p++) if (jc.mask[p]) sum ^= frames[n][p][w];
        if (sum != '0) begin
          check(0, $sformatf("frame %0d word %0d: parity word does not cancel the members", n, w));
          return;
        end
      end
    end
  endtask

  // Parity member: one lane erased anywhere is rebuilt, two are not, and
  // bit errors show as mismatch rows
  task automatic test_parity();
    bit [MAX_PATHS-1:0] lane_bad[$];
    entity_t rx_entities[$];
    bit rx_err[$];
    byte_t rx_bytes[$];
    bit rx_byte_err[$];
    int unsigned lost_frames;
    int unsigned flagged;
    int unsigned wrong;
    bl_tlm_scoreboard board;
    bl_tlm_par_counts counts = new();
    longint unsigned expect_rebuilt[MAX_PATHS];
    longint unsigned expect_unrec;
    longint unsigned expect_mismatch;
    longint unsigned rows_total;
    int victim;
    int second;
    int start;
    int length;

    if (NUM_PATHS < 2) return;
    parity_at = $urandom_range(0, NUM_PATHS - 1);
    build_container();
    build_frames();
    check_parity_words();
    rows_total = longint'(frames.size()) * (FRAME_WORDS - 2);
    repeat (frames.size()) lane_bad.push_back('0);
    row_erase.delete();

    // clean
    receive(lane_bad, rx_entities, rx_err, lost_frames, counts);
    compare_entities("parity clean", rx_entities, rx_err, flagged, wrong);
    check(flagged == 0 && wrong == 0 && lost_frames == 0, "parity clean: entities flagged or wrong");
    check(counts.rows == rows_total && counts.rebuilt_total() == 0 && counts.mismatch == 0 && counts.unrec == 0,
          $sformatf("parity clean: %s, %0d rows", counts.sprint(), rows_total));

    // One path dark from a random row for a few frames, its words garbage.
    // Every payload row it is a data member in is rebuilt, none of the
    // others; rows where it is a standby or the parity count nothing.
    victim = $urandom_range(0, NUM_PATHS - 1);
    start = $urandom_range(0, (frames.size() - 1) * (FRAME_WORDS - 2));
    length = $urandom_range(FRAME_WORDS, 3 * FRAME_WORDS);
    foreach (expect_rebuilt[p]) expect_rebuilt[p] = 0;
    for (int i = start; i < start + length && i < rows_total; i++) begin
      int n = i / (FRAME_WORDS - 2);
      int r = i % (FRAME_WORDS - 2);
      row_erase[longint'(n) * FRAME_WORDS + r] = 8'(1 << victim);
      frames[n][victim][2+r] = {4{$urandom}};
      if (jc_sched[n].mask[victim]) expect_rebuilt[victim]++;
    end
    counts.clear();
    rx_entities.delete();
    rx_err.delete();
    receive(lane_bad, rx_entities, rx_err, lost_frames, counts);
    compare_entities("one path dark", rx_entities, rx_err, flagged, wrong);
    check(flagged == 0 && wrong == 0, $sformatf("one path dark: %0d entities flagged, %0d wrong", flagged, wrong));
    check(counts.rebuilt[victim] == expect_rebuilt[victim] && counts.rebuilt_total() == expect_rebuilt[victim] &&
          counts.mismatch == 0 && counts.unrec == 0,
          $sformatf("one path dark (path %0d, %0d rows expected rebuilt): %s", victim, expect_rebuilt[victim],
                    counts.sprint()));
    entities_to_bytes(rx_entities, rx_err, rx_bytes, rx_byte_err);
    check_decap("parity, one path dark", rx_bytes, rx_byte_err, 0, 1, 0, 0, board);
    check(board.good == PACKETS && board.marked == 0, "one path dark: a packet was lost or marked");

    // A second path dark over part of the same rows: those rows cannot be
    // rebuilt. Where either is the parity path the other is simply flagged.
    do second = $urandom_range(0, NUM_PATHS - 1);
    while (second == victim);
    expect_unrec = 0;
    foreach (expect_rebuilt[p]) expect_rebuilt[p] = 0;
    for (int i = start + length / 2; i < start + length + FRAME_WORDS && i < rows_total; i++) begin
      int n = i / (FRAME_WORDS - 2);
      int r = i % (FRAME_WORDS - 2);
      longint unsigned key = longint'(n) * FRAME_WORDS + r;
      row_erase[key] = (row_erase.exists(key) ? row_erase[key] : '0) | 8'(1 << second);
      frames[n][second][2+r] = {4{$urandom}};
    end
    foreach (row_erase[key]) begin
      int n = int'(key / FRAME_WORDS);
      bit [MAX_PATHS-1:0] members = jc_sched[n].mask & row_erase[key];
      if (popcount(members) == 0) continue;
      if (row_erase[key][parity_at] || popcount(members) > 1) expect_unrec++;
      else expect_rebuilt[path_of_rank(members, 0)]++;
    end
    counts.clear();
    rx_entities.delete();
    rx_err.delete();
    rx_bytes.delete();
    rx_byte_err.delete();
    receive(lane_bad, rx_entities, rx_err, lost_frames, counts);
    compare_entities("two paths dark", rx_entities, rx_err, flagged, wrong);
    check(wrong == 0, $sformatf("two paths dark: %0d entities wrong and not flagged", wrong));
    check(counts.unrec == expect_unrec && counts.mismatch == 0, $sformatf("two paths dark: %s, %0d unrecoverable expected",
                                                                          counts.sprint(), expect_unrec));
    foreach (expect_rebuilt[p])
      check(counts.rebuilt[p] == expect_rebuilt[p], $sformatf("two paths dark: path %0d rebuilt %0d, %0d expected", p,
                                                              counts.rebuilt[p], expect_rebuilt[p]));
    check(expect_unrec == 0 || flagged > 0, "two paths dark: rows lost to parity and nothing flagged");
    $display("parity on path %0d, paths %0d and %0d dark: %s, %0d entities flagged", parity_at, victim, second,
             counts.sprint(), flagged);
    entities_to_bytes(rx_entities, rx_err, rx_bytes, rx_byte_err);
    check_decap("parity, two paths dark", rx_bytes, rx_byte_err, 0, 1, 0, 1, board);

    // Bit errors in payload words of members and of the parity path, with
    // no lane erased. A row counts when its flips do not cancel.
    build_frames();
    row_erase.delete();
    begin
      logic [127:0] flips[longint];  // XOR of the flips of one row, by {frame, row}
      expect_mismatch = 0;
      repeat (3 * frames.size()) begin
        int n = $urandom_range(0, frames.size() - 1);
        int r = $urandom_range(0, FRAME_WORDS - 3);
        int path = $urandom_range(0, NUM_PATHS - 1);
        int bit_index = $urandom_range(0, 127);
        longint unsigned key = longint'(n) * FRAME_WORDS + r;
        if (!sending[n][path] || !(jc_sched[n].mask[path] || path == parity_at)) continue;
        frames[n][path][2+r][bit_index] ^= 1'b1;
        if (!flips.exists(key)) flips[key] = '0;
        flips[key][bit_index] ^= 1'b1;
        // now and then the same bit of another member in the same row, which
        // parity cannot see
        if ($urandom_range(3) == 0) begin
          int other = path_of_rank(jc_sched[n].mask, $urandom_range(0, popcount(jc_sched[n].mask) - 1));
          if (other != path) begin
            frames[n][other][2+r][bit_index] ^= 1'b1;
            flips[key][bit_index] ^= 1'b1;
          end
        end
      end
      foreach (flips[key]) expect_mismatch += longint'(flips[key] != '0);
    end
    counts.clear();
    rx_entities.delete();
    rx_err.delete();
    receive(lane_bad, rx_entities, rx_err, lost_frames, counts);
    check(counts.mismatch == expect_mismatch && counts.unrec == 0 && counts.rebuilt_total() == 0,
          $sformatf("bit errors: %s, %0d mismatch rows expected", counts.sprint(), expect_mismatch));
    check(expect_mismatch > 0, "bit errors: no row was hit");
    $display("parity bit errors: %s", counts.sprint());

    // The same frames with the parity dropped from the JC count nothing
    parity_at = -1;
    build_frames();
    check_parity_words();
    counts.clear();
    rx_entities.delete();
    rx_err.delete();
    receive(lane_bad, rx_entities, rx_err, lost_frames, counts);
    check(counts.rows == 0 && counts.mismatch == 0 && counts.unrec == 0 && counts.rebuilt_total() == 0,
          $sformatf("no parity: %s", counts.sprint()));
    row_erase.delete();
  endtask

  // ---------------------------------------------------------------------
  // Time-of-day transfer
  // ---------------------------------------------------------------------

  localparam longint TOD_LSB_PER_SEC = TOD_NS_PER_SEC * TOD_LSB_PER_NS;
  localparam longint TOD_CYCLE_LSB = 145636;

  function automatic tod_t tod_from_lsb(longint total);
    return tod_make(total / TOD_LSB_PER_SEC, (total % TOD_LSB_PER_SEC) / TOD_LSB_PER_NS, total % TOD_LSB_PER_NS);
  endfunction

  // Worked examples, saturation and the halving
  task automatic test_tod_arithmetic();
    bit ovr;
    longint m;
    longint offset;
    longint delay;
    tod_t t1 = tod_make(1000, 999_950_000);
    tod_t t2 = tod_make(1001, 51_504);

    m = tod_measure(t2, t1, ovr);
    check(m == 64'd6_652_166_144 && !ovr, $sformatf("m of the worked example is %0d", m));
    check(tod_measure(t1, t2, ovr) == -64'sd6_652_166_144 && !ovr, "m of the worked example backwards");
    tod_offset_delay(64'sd6_652_166_144, 98_500 * TOD_LSB_PER_NS, 262_144, offset, delay);
    check(offset == 98_304_000 && delay == 64'sd6_553_731_072,
          $sformatf("worked sample gives offset %0d and delay %0d", offset, delay));

    // fractions and a borrow through every field
    m = tod_measure(tod_make(7, 0, 0), tod_make(6, 999_999_999, 1), ovr);
    check(m == 65535 && !ovr, $sformatf("borrow through ns and fraction gives %0d", m));

    // seconds at and past the range
    m = tod_measure(tod_make(70_000, 999_999_999, 65535), tod_make(70_000 - 65_536, 0, 0), ovr);
    check(!ovr && m == (65_536 * TOD_NS_PER_SEC + 999_999_999) * TOD_LSB_PER_NS + 65535,
          $sformatf("largest m in range is %0d", m));
    check(m < TOD_MEAS_SAT, "largest m in range reaches the saturated value");
    m = tod_measure(tod_make(70_000 - 65_536, 0, 0), tod_make(70_000, 999_999_999, 65535), ovr);
    check(!ovr && m == -((65_536 * TOD_NS_PER_SEC + 999_999_999) * TOD_LSB_PER_NS + 65535), "most negative m");
    m = tod_measure(tod_make(70_001, 0), tod_make(70_001 - 65_537, 999_999_999, 65535), ovr);
    check(ovr && m == TOD_MEAS_SAT, $sformatf("seconds 65,537 apart give %0d, flag %0d", m, ovr));
    check(TOD_MEAS_SAT == 64'h3FFF_FFFF_FFFF_FFFF, "saturated value is not 2^62 - 1");
    m = tod_measure(tod_make(5, 0), tod_make(5 + 65_537, 0), ovr);
    check(ovr && m == -TOD_MEAS_SAT, "seconds 65,537 apart the other way");
    m = tod_measure(tod_make(48'hFFFF_FFFF_FFFF, 0), tod_make(0, 0), ovr);
    check(ovr && m == TOD_MEAS_SAT, "seconds 2^48 - 1 apart");

    // both measurements saturated with opposite signs: the offset keeps its sign
    tod_offset_delay(TOD_MEAS_SAT, -TOD_MEAS_SAT, 32'sh7FFF_FFFF, offset, delay);
    check(offset == TOD_MEAS_SAT - 64'sd1073741824 && delay == 0,
          $sformatf("saturated pair gives offset %0d delay %0d", offset, delay));
    tod_offset_delay(-TOD_MEAS_SAT, TOD_MEAS_SAT, -32'sd2147483648, offset, delay);
    check(offset == -TOD_MEAS_SAT + 64'sd1073741824 && delay == 0, "saturated pair of the other sign");
    tod_offset_delay(TOD_MEAS_SAT, TOD_MEAS_SAT, 0, offset, delay);
    check(offset == 0 && delay == TOD_MEAS_SAT, "two saturated forward measurements");

    // halving rounds toward minus infinity
    tod_offset_delay(3, 0, 0, offset, delay);
    check(offset == 1 && delay == 1, "halving of 3");
    tod_offset_delay(-3, 0, 0, offset, delay);
    check(offset == -2 && delay == -2, "halving of -3");
    tod_offset_delay(0, 0, 1, offset, delay);
    check(offset == -1, "halving of -1");
  endtask

  // Layout, TD and CRC, against hand-placed bits and bl_pkg
  task automatic test_tod_message();
    tod_message_t msg = '0;
    logic [231:0] bits;
    bl_pkg::tod_msg_t theirs;
    msg.valid = 1'b1;
    bits = msg;
    check(bits == 232'd1 << 231, "V is not bit 231");
    msg = '0;
    msg.t1.sec = 48'd1;
    bits = msg;
    check(bits == 232'd1 << 179, "seconds do not start at bit 179");
    msg = '0;
    msg.meas.seq = 16'h8001;
    bits = msg;
    check(bits == ((232'd1 << 124) | (232'd1 << 109)), "MSEQ is not at 124:109");
    msg = '0;
    msg.meas.m = 63'h4000_0000_0000_0001;
    bits = msg;
    check(bits == ((232'd1 << 108) | (232'd1 << 46)), "M is not at 108:46");
    msg = '0;
    msg.path = 3'd5;
    msg.meas.path = 3'd3;
    bits = msg;
    check(bits == ((232'd5 << 227) | (232'd3 << 125)), "K or MK misplaced");

    repeat (200) begin
      msg = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      msg.reserved = '0;
      msg = tod_seal(msg);
      theirs = msg;
      bits = msg;
      check(msg.crc == bl_pkg::tod_msg_crc(theirs), "message CRC disagrees with bl_pkg");
      for (int j = 0; j < 128; j++) begin
        logic [1:0] td = tod_td(msg, j);
        if (j < 2 || j > 117) check(td == 2'b00, $sformatf("TD of frame %0d is not zero", j));
        else check(td == bits[235-2*j-:2], $sformatf("TD of frame %0d", j));
        check(td == bl_pkg::tod_td(theirs, 7'(j)), $sformatf("TD of frame %0d disagrees with bl_pkg", j));
      end
    end
    msg = '0;
    check(tod_td(tod_seal(msg), 2) == 2'b00 && tod_td(tod_seal(msg), 117) == tod_crc(msg) >> 14 === 1'b0,
          "empty message");
    msg.valid = 1'b1;
    bits = msg;
    check(tod_td(msg, 2) == 2'b10 && tod_td(msg, 116) == bits[3:2] && tod_td(msg, 117) == bits[1:0],
          "TD of frames 2, 116 and 117");

    // TM and TD under the ID CRC of word 0
    repeat (100) begin
      logic [15:0] seq = 16'($urandom);
      int unsigned path = $urandom_range(0, MAX_PATHS - 1);
      report_t report = '{rv: 1'($urandom), rt: 1'($urandom), rdef: 8'($urandom)};
      bit tm = 1'($urandom);
      logic [1:0] td = 2'($urandom);
      entity_t word = overhead0(seq, path, '0, report, tm, td);
      oh_info_t info = parse_overhead(word, '0);
      bl_pkg::member_t member = '{rv: report.rv, rt: report.rt, rsv: {tm, td}, idx: 3'(path)};
      check(info.id_ok && info.tm == tm && info.td == td && info.index == path && word[77] == tm &&
            word[76:75] == td, "word 0 with TM and TD does not parse back");
      check(id_crc_report(seq, path, report, tm, td) == bl_pkg::oh0_id_crc(seq, member, report.rdef),
            "ID CRC with TM and TD disagrees with bl_pkg");
      word[$urandom_range(75, 77)] ^= 1'b1;
      check(!is_candidate(word), "a flipped TM or TD bit passes the ID CRC");
    end
  endtask

  task automatic test_tod_path_choice();
    report_t own = '{rv: 1'b1, rt: 1'b0, rdef: 8'h00};
    check(tod_choose_path(8'h0F, own, 1, 8'h00, 2, 4) == 2, "preferred good path not taken");
    check(tod_choose_path(8'h0F, own, 1, 8'h04, 2, 4) == 0, "preferred path marked by the far end");
    own.rdef = 8'h05;
    check(tod_choose_path(8'h0F, own, 1, 8'h00, 2, 4) == 1, "own report must mark paths 0 and 2");
    check(tod_choose_path(8'h0F, own, 1, 8'h02, 2, 4) == 3, "lowest good path");
    check(tod_choose_path(8'h07, own, 1, 8'h02, 2, 4) == -1, "no good path");
    own.rdef = 8'h00;
    check(tod_choose_path(8'h0F, own, 0, 8'h00, 2, 4) == -1, "earlier the far end's first report");
    own.rv = 1'b0;
    check(tod_choose_path(8'h0F, own, 1, 8'h00, 2, 4) == -1, "own report without RV");
    own.rv = 1'b1;
    check(tod_choose_path(8'hF0, own, 1, 8'h00, 5, 4) == -1, "paths that are not built");
    check(tod_choose_path(8'h30, own, 1, 8'h00, 0, 8) == 4, "standby or parity path 4");
  endtask

  // Hands the frames of one multiframe to `rx`; from frame `cut_at` on the
  // flag is low (kind 1) or the sequence jumps by one (kind 2)
  task automatic tod_feed(bl_tlm_tod_rx rx, tod_message_t msg, logic [15:0] s, int cut_at, int kind,
                          output int completed, output tod_message_t got, output logic [15:0] got_seq);
    logic [15:0] seq = s;
    completed = 0;
    for (int j = 0; j < 128; j++) begin
      tod_message_t out;
      logic [15:0] out_seq;
      bit flag = !(kind == 1 && j == cut_at);
      if (kind == 2 && j == cut_at) seq++;
      if (rx.far_frame(seq, tod_td(msg, j), flag, '{rv: 1'b1, rt: 1'(j), rdef: 8'h00}, out, out_seq) ==
          TOD_FRAME_COMPLETE) begin
        completed++;
        got = out;
        got_seq = out_seq;
      end
      seq++;
    end
  endtask

  task automatic test_tod_collect();
    bl_tlm_tod_tx tx = new();
    bl_tlm_tod_rx rx = new(tx, 4);
    tod_message_t msg = '0;
    tod_message_t got;
    logic [15:0] got_seq;
    int completed;
    rx.set_enable(1);
    msg.valid = 1'b1;
    msg.t1_valid = 1'b1;
    msg.path = 3'd1;
    msg.t1 = tod_make(12, 345, 6);
    msg = tod_seal(msg);

    tod_feed(rx, msg, 16'hFF80, -1, 0, completed, got, got_seq);
    check(completed == 1 && got == msg && got_seq == 16'hFF80 && rx.drops == 0, "clean message not completed");
    check(rx.far_on && rx.far_valid, "FAR_ON or the far report not taken");

    for (int i = 0; i < 3; i++) begin
      int at = i == 0 ? 2 : i == 1 ? 60 : 117;
      longint unsigned earlier = rx.drops;
      tod_feed(rx, msg, 16'h0000, at, 1, completed, got, got_seq);
      check(completed == 0 && rx.drops == earlier + 1,
            $sformatf("flag low at frame %0d: %0d completed, %0d dropped", at, completed, rx.drops - earlier));
      earlier = rx.drops;
      tod_feed(rx, msg, 16'h0080, at == 2 ? 3 : at, 2, completed, got, got_seq);
      check(completed == 0 && rx.drops == earlier + 1, $sformatf("sequence jump at frame %0d", at == 2 ? 3 : at));
    end

    // a jump over frame 2 starts nothing and is not counted here
    begin
      longint unsigned earlier = rx.drops;
      tod_feed(rx, msg, 16'h0100, 2, 2, completed, got, got_seq);
      check(completed == 0 && rx.drops == earlier, "sequence jump over frame 2");
    end

    // a jump from frame 40 to a frame 2 that no path passed loses the message in progress and the next
    begin
      longint unsigned earlier = rx.drops;
      tod_message_t out;
      logic [15:0] out_seq;
      for (int j = 0; j <= 40; j++)
        void'(rx.far_frame(16'h2000 + 16'(j), tod_td(msg, j), 1'b1, '{rv: 1'b1, rt: 1'b0, rdef: 8'h00}, out, out_seq));
      check(rx.far_frame(16'h2082, 2'b00, 1'b0, '{rv: 1'b1, rt: 1'b0, rdef: 8'h00}, out, out_seq) == TOD_FRAME_DROP &&
            rx.drops == earlier + 2, $sformatf("jump to a frame 2 without a path: %0d dropped", rx.drops - earlier));
    end

    begin
      tod_message_t bad = msg;
      longint unsigned earlier = rx.drops;
      bad.t1.ns ^= 32'h0000_0100;
      tod_feed(rx, bad, 16'h1000, -1, 0, completed, got, got_seq);
      check(completed == 0 && rx.drops == earlier + 1, "message with a bad CRC not dropped once");
    end

    // V clear is no message and ends the far end's run
    begin
      longint unsigned earlier = rx.drops;
      tod_message_t empty = '0;
      tod_feed(rx, empty, 16'h2000, -1, 0, completed, got, got_seq);
      check(completed == 0 && rx.drops == earlier && !rx.far_on, "V clear counted or completed");
      tod_feed(rx, msg, 16'h2080, 2, 1, completed, got, got_seq);
      check(rx.drops == earlier, "flag low at frame 2 after V clear counted as a drop");
      tod_feed(rx, msg, 16'h2100, -1, 0, completed, got, got_seq);
      check(completed == 1 && rx.far_on, "message after V clear");
    end

    // realignment in mid-message, and a disable that counts nothing
    begin
      longint unsigned earlier = rx.drops;
      tod_message_t out;
      logic [15:0] out_seq;
      for (int j = 0; j < 50; j++)
        void'(rx.far_frame(16'h3000 + 16'(j), tod_td(msg, j), 1, '0, out, out_seq));
      rx.realign();
      check(rx.drops == earlier + 1 && !rx.active, "realignment did not drop the message");
      for (int j = 0; j < 50; j++)
        void'(rx.far_frame(16'h3080 + 16'(j), tod_td(msg, j), 1, '0, out, out_seq));
      rx.set_enable(0);
      check(rx.drops == earlier + 1 && !rx.active, "disable counted or kept the message");
      tod_feed(rx, msg, 16'h3100, -1, 0, completed, got, got_seq);
      check(completed == 0 && rx.drops == earlier + 1, "message taken while disabled");
    end
  endtask

  // A state in which a completed message gives a sample: the record of
  // time frame `mseq`, an arrival stamp of s on path `path` and a message
  // that matches both
  task automatic tod_ready(bl_tlm_tod_tx tx, bl_tlm_tod_rx rx, logic [15:0] mseq, logic [15:0] s, int path,
                           output tod_message_t msg);
    tx.reset();
    rx.reset();
    rx.set_enable(1);
    tx.time_frame(mseq, 1, path);
    tx.depart(tod_make(100, 1_000));
    tx.time_frame(mseq + 16'd128, 1, path);
    tx.depart(tod_make(100, 291_000));
    rx.arrival(s, path, tod_make(100, 200_000));
    msg = '0;
    msg.valid = 1'b1;
    msg.t1_valid = 1'b1;
    msg.path = 3'(path);
    msg.t1 = tod_make(100, 100_000);
    msg.meas = '{valid: 1'b1, ovr: 1'b0, step: 1'b0, path: 3'(path), seq: mseq, m: 63'(100_500 * TOD_LSB_PER_NS)};
    msg = tod_seal(msg);
  endtask

  task automatic expect_outcome(bl_tlm_tod_rx rx, tod_message_t msg, logic [15:0] s, bit stepped,
                                tod_outcome_e want, string what);
    tod_result_t sample;
    longint unsigned earlier[TOD_OUTCOMES] = rx.outcomes;
    tod_outcome_e got = rx.complete(msg, s, stepped, sample);
    check(got == want, $sformatf("%s: %s, %s expected", what, TOD_OUTCOME_NAME[got], TOD_OUTCOME_NAME[want]));
    for (int i = 0; i < TOD_OUTCOMES; i++)
      check(rx.outcomes[i] == earlier[i] + (i == int'(want)), $sformatf("%s: count of %s", what, TOD_OUTCOME_NAME[i]));
  endtask

  task automatic test_tod_reasons();
    bl_tlm_tod_tx tx = new();
    bl_tlm_tod_rx rx = new(tx, 4);
    tod_message_t msg;
    tod_message_t base;
    tod_result_t sample;
    logic [15:0] s = 16'h4200;
    logic [15:0] mseq = 16'hC180;

    tod_ready(tx, rx, mseq, s, 2, base);
    rx.asym[2] = 4 * TOD_LSB_PER_NS;
    void'(rx.complete(base, s, 0, sample));
    check(rx.outcomes[TOD_GAVE_SAMPLE] == 1 && sample.offset == (100_500 - 100_000 - 4) / 2 * TOD_LSB_PER_NS &&
          sample.delay == (100_500 + 100_000) / 2 * TOD_LSB_PER_NS && sample.path == 2 && sample.seq == s &&
          sample.time_ref == tod_make(100, 200_000) && !sample.ovr && !sample.reused,
          $sformatf("ready state gives %s", tod_result_string(sample)));
    check(rx.meas.valid && rx.meas.seq == s && rx.meas.m == 100_000 * TOD_LSB_PER_NS && rx.meas.path == 2,
          "reverse measurement not stored");
    void'(rx.complete(base, s, 0, sample));
    check(sample.reused, "the same forward measurement again is not marked reused");

    // 1: TV clear, no stamp, or a stamp of another time frame
    tod_ready(tx, rx, mseq, s, 2, msg);
    msg.t1_valid = 1'b0;
    expect_outcome(rx, msg, s, 0, TOD_NO_STAMP, "TV clear");
    check(!rx.meas.valid, "a measurement formed without TV");
    tod_ready(tx, rx, mseq, s, 2, msg);
    expect_outcome(rx, msg, s + 16'd128, 0, TOD_NO_STAMP, "stamp of another time frame");
    tod_ready(tx, rx, mseq, s, 2, msg);
    rx.path_lost(2);
    expect_outcome(rx, msg, s, 0, TOD_NO_STAMP, "stamp dropped with its path");
    tod_ready(tx, rx, mseq, s, 2, msg);
    rx.arrival(s + 16'd128, 2, tod_make(1, 0));
    rx.arrival(s + 16'd256, 2, tod_make(2, 0));
    expect_outcome(rx, msg, s, 0, TOD_NO_STAMP, "a third stamp replaces the oldest");
    tod_ready(tx, rx, mseq, s, 2, msg);
    rx.path_lost(1);
    rx.arrival(s + 16'd128, 1, tod_make(1, 0));
    expect_outcome(rx, msg, s, 0, TOD_GAVE_SAMPLE, "stamp kept beside a newer one");

    // 2: stamp from another path; a higher path with TV clear is still 1
    tod_ready(tx, rx, mseq, s, 2, msg);
    msg.path = 3'd1;
    msg.meas.path = 3'd1;
    expect_outcome(rx, msg, s, 0, TOD_STAMP_PATH, "stamp on path 2, K 1");
    check(!rx.meas.valid, "a measurement formed from another path's stamp");
    msg.t1_valid = 1'b0;
    expect_outcome(rx, msg, s, 0, TOD_NO_STAMP, "reason 1 earlier reason 2");

    // 3: MV clear; the reverse measurement is stored all the same
    tod_ready(tx, rx, mseq, s, 2, msg);
    msg.meas = '0;
    expect_outcome(rx, msg, s, 0, TOD_FWD_INVALID, "MV clear");
    check(rx.meas.valid && rx.meas.seq == s, "reverse measurement not stored under reason 3");

    // 4: stale at 128 time frames, not at 127
    tod_ready(tx, rx, mseq, s, 2, msg);
    for (int i = 2; i <= 127; i++) tx.time_frame(mseq + 16'(128 * i), 1, 2);
    check(16'(tx.latest - mseq) == 16'd16256, "latest time frame");
    expect_outcome(rx, msg, s, 0, TOD_GAVE_SAMPLE, "127 time frames old");
    tx.time_frame(mseq + 16'(128 * 128), 1, 2);
    expect_outcome(rx, msg, s, 0, TOD_FWD_STALE, "128 time frames old");
    msg.meas.valid = 1'b0;
    expect_outcome(rx, msg, s, 0, TOD_FWD_INVALID, "reason 3 earlier reason 4");

    // 5: MSEQ not a time frame, not sent, not marked on MK, no departure, or earlier any time frame
    tod_ready(tx, rx, mseq, s, 2, msg);
    msg.meas.seq = mseq + 16'd1;
    expect_outcome(rx, msg, s, 0, TOD_FWD_MISMATCH, "MSEQ bits 6:0 not zero");
    tod_ready(tx, rx, mseq, s, 2, msg);
    msg.meas.seq = mseq - 16'd128;
    expect_outcome(rx, msg, s, 0, TOD_FWD_MISMATCH, "MSEQ never sent");
    tod_ready(tx, rx, mseq, s, 2, msg);
    msg.meas.path = 3'd3;
    expect_outcome(rx, msg, s, 0, TOD_FWD_MISMATCH, "MSEQ sent on another path");
    tod_ready(tx, rx, mseq, s, 2, msg);
    tx.time_frame(mseq + 16'd256, 1, 2);
    msg.meas.seq = mseq + 16'd256;
    expect_outcome(rx, msg, s, 0, TOD_FWD_MISMATCH, "MSEQ without a departure stamp");
    tod_ready(tx, rx, mseq, s, 2, msg);
    tx.time_frame(mseq + 16'd256, 0, 2);
    tx.depart(tod_make(1, 0));
    msg.meas.seq = mseq + 16'd256;
    expect_outcome(rx, msg, s, 0, TOD_FWD_MISMATCH, "MSEQ sent with the transfer off");
    tod_ready(tx, rx, mseq, s, 2, msg);
    tx.reset();
    expect_outcome(rx, msg, s, 0, TOD_FWD_MISMATCH, "no time frame since the transmit reset");
    tod_ready(tx, rx, mseq, s, 2, msg);
    tx.reset();
    tx.time_frame(mseq + 16'd256, 1, 2);
    expect_outcome(rx, msg, s, 0, TOD_FWD_MISMATCH, "record cleared by the transmit reset");
    tod_ready(tx, rx, mseq, s, 2, msg);
    for (int i = 2; i <= 128; i++) tx.time_frame(mseq + 16'(128 * i), 1, 2);
    msg.meas.seq = mseq + 16'(128 * 127 + 1);
    expect_outcome(rx, msg, s, 0, TOD_FWD_MISMATCH, "not stale but not a time frame");
    msg.meas.seq = mseq + 16'(128 * 128 + 1);
    expect_outcome(rx, msg, s, 0, TOD_FWD_STALE, "a frame after the latest counts as stale");

    // 6: the two measurements on different paths
    tod_ready(tx, rx, mseq, s, 1, msg);
    tx.time_frame(mseq + 16'd256, 1, 3);
    tx.depart(tod_make(1, 0));
    msg.meas.seq = mseq + 16'd256;
    msg.meas.path = 3'd3;
    expect_outcome(rx, msg, s, 0, TOD_PATH_DIFF, "MK 3, K 1");

    // 7: steps of this end after t1, the far end's MS, a step during the job
    tod_ready(tx, rx, mseq, s, 2, msg);
    tx.step();
    expect_outcome(rx, msg, s, 0, TOD_STEP, "step after t1");
    tod_ready(tx, rx, mseq, s, 2, msg);
    tx.time_frame(mseq + 16'd256, 1, 2);
    tx.step();
    tx.depart(tod_make(1, 0));
    msg.meas.seq = mseq + 16'd256;
    expect_outcome(rx, msg, s, 0, TOD_GAVE_SAMPLE, "step between the turn and t1");
    tod_ready(tx, rx, mseq, s, 2, msg);
    msg.meas.step = 1'b1;
    expect_outcome(rx, msg, s, 0, TOD_STEP, "MS set");
    tod_ready(tx, rx, mseq, s, 2, msg);
    expect_outcome(rx, msg, s, 1, TOD_STEP, "step during the job");
    tod_ready(tx, rx, mseq, s, 2, msg);
    msg.meas.step = 1'b1;
    msg.meas.path = 3'd1;
    expect_outcome(rx, msg, s, 0, TOD_FWD_MISMATCH, "reason 5 earlier reason 7");

    // the step flag of the reverse measurement: a step after its stamp
    tod_ready(tx, rx, mseq, s, 2, msg);
    rx.step();
    void'(rx.complete(msg, s, 0, sample));
    check(rx.meas.valid && rx.meas.step, "step after the arrival stamp not in MS");
    tod_ready(tx, rx, mseq, s, 2, msg);
    void'(rx.complete(msg, s, 0, sample));
    rx.step();
    check(rx.meas.step && tx.message(rx.meas_to_send(), rx.meas_sendable()).meas.step,
          "step earlier the load not in MS");

    // saturated measurements set the flag of the sample
    tod_ready(tx, rx, mseq, s, 2, msg);
    msg.meas.m = 63'(TOD_MEAS_SAT);
    msg.meas.ovr = 1'b1;
    void'(rx.complete(msg, s, 0, sample));
    check(sample.ovr && sample.offset > 0, "forward saturation not flagged in the sample");
  endtask

  // Measurement age: MV for two received multiframes, then clear
  task automatic test_tod_age();
    bl_tlm_tod_tx tx = new();
    bl_tlm_tod_rx rx = new(tx, 4);
    tod_message_t msg;
    tod_message_t out;
    tod_result_t sample;
    logic [15:0] out_seq;
    tod_ready(tx, rx, 16'h0080, 16'h1000, 0, msg);
    void'(rx.complete(msg, 16'h1000, 0, sample));
    for (int n = 118; n < 512; n++) begin
      void'(rx.far_frame(16'h1000 + 16'(n), 2'b00, 1, '0, out, out_seq));
      if (n < 384) check(rx.meas_sendable(), $sformatf("measurement not sendable at s + %0d", n));
      else check(!rx.meas_sendable(), $sformatf("measurement still sendable at s + %0d", n));
    end
    check(tx.message(rx.meas_to_send(), rx.meas_sendable()).meas == '0, "MV clear message carries a measurement");
    tod_ready(tx, rx, 16'h0080, 16'h1000, 0, msg);
    void'(rx.complete(msg, 16'h1000, 0, sample));
    rx.realign();
    check(!rx.meas_sendable(), "measurement kept through a realignment");
  endtask

  typedef struct {
    longint cycle;
    int     kind;  // 0 turn, 1 departure, 2 arrival, 3 hand-over
    int     side;
    int     n;
  } tod_event_t;

  // Two ends back to back at frame level. Frame n of an end leaves at
  // n * 512 + phase + 40 cycles, reaches the far port after the line
  // delay and is handed over by the far merge `latency` cycles later. Both
  // times advance by a whole number of LSB per cycle, so every stamp is exact.
  task automatic tod_exchange(longint theta, int unsigned d_ab, int unsigned d_ba, int unsigned frames,
                              int unsigned tod_path, output int unsigned samples[2], output int unsigned reasons[2]);
    localparam int unsigned PATHS = 4;
    tod_event_t events[$];
    bl_tlm_tod_tx tx[2];
    bl_tlm_tod_rx rx[2];
    logic [15:0] seq0[2] = '{16'hFE00, 16'h3A80};
    longint base[2];
    longint phase[2] = '{0, 211};
    int unsigned delay[2] = '{d_ab, d_ba};
    int unsigned latency = 700;
    logic [1:0] td[2][int];
    tod_message_t loaded[2];
    longint asym_ab = (longint'(d_ab) - longint'(d_ba)) * TOD_CYCLE_LSB;

    base[0] = 5_000 * TOD_LSB_PER_SEC + 123_456_789;
    base[1] = base[0] + theta;
    for (int side = 0; side < 2; side++) begin
      tx[side] = new();
      rx[side] = new(tx[side], PATHS);
      rx[side].set_enable(1);
      samples[side] = 0;
      reasons[side] = 0;
      for (int p = 0; p < PATHS; p++) rx[side].asym[p] = int'(side == 0 ? asym_ab : -asym_ab);
      for (int n = 0; n < int'(frames); n++) begin
        longint turn = longint'(n) * 512 + phase[side];
        events.push_back('{cycle: turn, kind: 0, side: side, n: n});
        events.push_back('{cycle: turn + 40, kind: 1, side: side, n: n});
        events.push_back('{cycle: turn + 40 + delay[side], kind: 2, side: side, n: n});
        events.push_back('{cycle: turn + 40 + delay[side] + latency, kind: 3, side: side, n: n});
      end
    end
    events.sort() with (item.cycle * 4 + item.kind);

    foreach (events[i]) begin
      int side = events[i].side;
      int far = 1 - side;
      logic [15:0] seq = seq0[side] + 16'(events[i].n);
      longint now = events[i].cycle;
      case (events[i].kind)
        0: begin
          if (seq[6:0] == 0)
            tx[side].time_frame(seq, 1, tod_choose_path(8'h0F, '{rv: 1'b1, rt: 1'b0, rdef: 8'h00},
                                                        rx[side].far_valid, rx[side].far_rdef, tod_path, PATHS));
          if (seq[6:0] == 2) loaded[side] = tx[side].message(rx[side].meas_to_send(), rx[side].meas_sendable());
          td[side][int'(seq)] = tx[side].own ? tod_td(loaded[side], seq[6:0]) : 2'b00;
        end
        1: if (seq[6:0] == 0) tx[side].depart(tod_from_lsb(base[side] + now * TOD_CYCLE_LSB));
        2: begin
          if (seq[6:0] == 0 && tx[side].path >= 0 && tx[side].frame_seq == seq)
            rx[far].arrival(seq, tx[side].path, tod_from_lsb(base[far] + now * TOD_CYCLE_LSB));
        end
        3: begin
          tod_message_t msg;
          logic [15:0] s;
          tod_result_t sample;
          if (rx[far].far_frame(seq, td[side][int'(seq)], 1, '{rv: 1'b1, rt: seq[0], rdef: 8'h00}, msg, s) ==
              TOD_FRAME_COMPLETE) begin
            if (rx[far].complete(msg, s, 0, sample) == TOD_GAVE_SAMPLE) begin
              longint want_offset = far == 0 ? theta : -theta;
              longint want_delay = (longint'(d_ab + d_ba) * TOD_CYCLE_LSB) >>> 1;
              samples[far]++;
              check(sample.offset == want_offset && sample.delay == want_delay && sample.path == 3'(tod_path) &&
                    !sample.ovr && !sample.reused,
                    $sformatf("%s: sample %s, offset %0d and delay %0d expected", far == 0 ? "A" : "B",
                              tod_result_string(sample), want_offset, want_delay));
            end else begin
              reasons[far]++;
            end
          end
        end
        default: ;
      endcase
    end
    for (int side = 0; side < 2; side++) begin
      check(rx[side].drops == 0, "messages dropped on a clean exchange");
      $display("tod exchange theta %0d LSB: side %0d, %0d samples, reasons %0d %0d %0d %0d %0d %0d %0d", theta, side,
               samples[side], rx[side].outcomes[1], rx[side].outcomes[2], rx[side].outcomes[3],
               rx[side].outcomes[4], rx[side].outcomes[5], rx[side].outcomes[6], rx[side].outcomes[7]);
    end
  endtask

  task automatic test_tod_exchange();
    int unsigned samples[2];
    int unsigned reasons[2];
    // 12 multiframes: the first message has no time path, the next ones no
    // measurement, and the rest give a sample at each end
    tod_exchange(1_500 * TOD_LSB_PER_NS + 7, 45_000, 45_050, 128 * 12, 2, samples, reasons);
    check(samples[0] >= 8 && samples[1] >= 8 && reasons[0] <= 3 && reasons[1] <= 3,
          $sformatf("exchange gave %0d and %0d samples, %0d and %0d reasons", samples[0], samples[1], reasons[0],
                    reasons[1]));
    tod_exchange(-3 * TOD_LSB_PER_SEC - 999, 300, 200, 128 * 8, 0, samples, reasons);
    check(samples[0] >= 4 && samples[1] >= 4, "exchange at a negative offset");
    // exactly 2^16 s apart stays in range
    tod_exchange(TOD_SEC_RANGE * TOD_LSB_PER_SEC - 10 * TOD_LSB_PER_SEC, 300, 300, 128 * 8, 1, samples, reasons);
    check(samples[0] >= 4 && samples[1] >= 4, "exchange just inside the range");
  endtask

  // T-3: an offset of 100,000 s saturates both measurements with the flag,
  // and the offset keeps its sign rather than wrapping to -40,737 s
  task automatic test_tod_saturation();
    bl_tlm_tod_tx tx = new();
    bl_tlm_tod_rx rx = new(tx, 4);
    tod_message_t msg;
    tod_result_t sample;
    bit ovr;
    longint theta = 100_000 * TOD_LSB_PER_SEC;
    longint a_time = 2_000 * TOD_LSB_PER_SEC;
    longint wrapped;
    longint m_ab = tod_measure(tod_from_lsb(a_time + theta + 100 * TOD_LSB_PER_NS), tod_from_lsb(a_time), ovr);
    check(ovr && m_ab == TOD_MEAS_SAT, "forward measurement at +100,000 s");
    tod_ready(tx, rx, 16'h0080, 16'h1000, 0, msg);
    msg.t1 = tod_from_lsb(a_time + theta + 300_000 * TOD_LSB_PER_NS);
    msg.meas.m = 63'(m_ab);
    msg.meas.ovr = 1'b1;
    rx.arrival(16'h1000, 0, tod_from_lsb(a_time + 300_100 * TOD_LSB_PER_NS));
    void'(rx.complete(msg, 16'h1000, 0, sample));
    wrapped = (longint'(200_000) * TOD_LSB_PER_SEC) >>> 1;
    check(sample.ovr && sample.offset == TOD_MEAS_SAT && sample.delay == 0 && rx.meas.ovr &&
          rx.meas.m == -TOD_MEAS_SAT, $sformatf("+100,000 s gives %s", tod_result_string(sample)));
    check(sample.offset > 0 && sample.offset / TOD_LSB_PER_SEC == 70_368,
          $sformatf("offset %0d s, not the positive limit", sample.offset / TOD_LSB_PER_SEC));
    check(wrapped < 0 && wrapped / TOD_LSB_PER_SEC == -40_737,
          $sformatf("the wrapped value this guards against is %0d s", wrapped / TOD_LSB_PER_SEC));
  endtask

  initial begin
    bit [MAX_PATHS-1:0] lane_bad[$];
    entity_t rx_entities[$];
    bit rx_err[$];
    byte_t rx_bytes[$];
    bit rx_byte_err[$];
    int unsigned lost_frames;
    bl_tlm_scoreboard board;
    int unsigned hit_frame;
    int unsigned hit_path;

    void'($value$plusargs("test=%s", test_name));
    seq_base = 16'hFFF0;
    @(posedge clk);
    test_crc();
    test_report_word();
    test_decision();
    test_first_confirmation();
    test_stripe_enable();
    test_tod_arithmetic();
    test_tod_message();
    test_tod_path_choice();
    test_tod_collect();
    test_tod_reasons();
    test_tod_age();
    test_tod_saturation();
    test_tod_exchange();

    // Clean round trip
    build_container();
    build_frames();
    @(posedge clk);
    repeat (frames.size()) lane_bad.push_back('0);
    receive(lane_bad, rx_entities, rx_err, lost_frames);
    check(lost_frames == 0, "clean link lost a JC");
    check(rx_entities.size() == entities.size(), $sformatf("%0d entities back, %0d sent", rx_entities.size(),
                                                           entities.size()));
    foreach (entities[i]) begin
      if (i >= rx_entities.size()) break;
      if (rx_entities[i] !== entities[i] || rx_err[i]) begin
        check(0, $sformatf("entity %0d differs", i));
        break;
      end
    end
    entities_to_bytes(rx_entities, rx_err, rx_bytes, rx_byte_err);
    check_decap("clean from byte 0", rx_bytes, rx_byte_err, 0, 1, 0, 0, board);
    check(board.good == PACKETS && board.marked == 0, "clean link did not deliver every packet");
    begin
      bl_tlm_decap stream = new();
      bl_tlm_scoreboard chunked = new("clean in chunks");
      stream.restart(1);
      foreach (packets[i]) chunked.expect_pkt(packets[i]);
      foreach (rx_entities[i]) begin
        stream.push_entity(rx_entities[i], rx_err[i]);
        if ($urandom_range(3) == 0) stream.process();
        while (stream.out.size() > 0) void'(chunked.got(stream.out.pop_front()));
      end
      stream.process();
      while (stream.out.size() > 0) void'(chunked.got(stream.out.pop_front()));
      check(chunked.good == PACKETS && chunked.errors == 0, chunked.summary());
    end
    check_decap("hunt from a word offset", rx_bytes, rx_byte_err, 4 * $urandom_range(1, 2000), 0, 0, 0, board);
    check(board.good > PACKETS / 2, "hunt from a word offset delivered too little");
    check_decap("hunt from a byte offset", rx_bytes, rx_byte_err, $urandom_range(1, 8000) | 1, 0, 1, 0, board);
    check(board.good > PACKETS / 2, "hunt from a byte offset delivered too little");
    @(posedge clk);

    // Errored lane: one path garbled for one frame
    hit_frame = $urandom_range(1, frames.size() - 2);
    hit_path = path_of_rank(jc_sched[hit_frame].mask, 0);
    for (int w = 2; w < FRAME_WORDS; w++) frames[hit_frame][hit_path][w] = {4{$urandom}};
    lane_bad[hit_frame][hit_path] = 1'b1;
    rx_entities.delete();
    rx_err.delete();
    rx_bytes.delete();
    rx_byte_err.delete();
    receive(lane_bad, rx_entities, rx_err, lost_frames);
    entities_to_bytes(rx_entities, rx_err, rx_bytes, rx_byte_err);
    check_decap("errored lane", rx_bytes, rx_byte_err, 0, 1, 0, 1, board);
    begin
      int unsigned touched;
      touched = 0;
      foreach (packets[i]) begin
        for (longint unsigned b = starts[i]; b < starts[i] + 4 + packets[i].data.size(); b++) begin
          if (rx_byte_err[b]) begin
            touched++;
            break;
          end
        end
      end
      check(touched == 0 || board.marked > 0, $sformatf("errored lane touched %0d packets, marked none", touched));
      check(board.good <= PACKETS - touched, "a packet with an errored entity came out good");
    end
    check(board.good + board.marked + board.lost == PACKETS, "errored lane packet count");
    @(posedge clk);

    // Both JC copies of one frame corrupted on every path
    build_frames();
    lane_bad.delete();
    repeat (frames.size()) lane_bad.push_back('0);
    hit_frame = $urandom_range(1, frames.size() - 2);
    for (int p = 0; p < MAX_PATHS; p++) begin
      if (sending[hit_frame-1][p]) frames[hit_frame-1][p][0][3] ^= 1'b1;
      if (sending[hit_frame][p]) frames[hit_frame][p][1][100] ^= 1'b1;
    end
    rx_entities.delete();
    rx_err.delete();
    rx_bytes.delete();
    rx_byte_err.delete();
    receive(lane_bad, rx_entities, rx_err, lost_frames);
    check(lost_frames == 1, $sformatf("%0d frames JC lost, 1 expected", lost_frames));
    entities_to_bytes(rx_entities, rx_err, rx_bytes, rx_byte_err);
    check_decap("JC lost", rx_bytes, rx_byte_err, 0, 1, 0, 1, board);
    check(board.marked + board.lost > 0, "JC lost frame touched no packet");
    @(posedge clk);

    test_parity();
    @(posedge clk);

    // Disagreeing good copies are a loss, one good copy is enough
    begin
      oh_info_t prev[MAX_PATHS];
      oh_info_t cur[MAX_PATHS];
      jc_t jc;
      jc_t other;
      int unsigned copies;
      jc = '{cm: 16'd100, mask: 8'h03, par: parity_field(1, 2)};
      other = '{cm: 16'd101, mask: 8'h03, par: parity_field(1, 2)};
      for (int p = 0; p < MAX_PATHS; p++) begin
        prev[p] = parse_overhead(overhead0(16'd7, p, jc), overhead1(jc, '0, '0));
        cur[p] = parse_overhead(overhead0(16'd8, p, other), overhead1(jc, '0, '0));
      end
      check(vote_jc(prev, 8'h03, cur, 8'h03, jc, copies) && copies == 4, "vote of four agreeing copies");
      cur[1] = parse_overhead(overhead0(16'd8, 1, other), overhead1(other, '0, '0));
      check(!vote_jc(prev, 8'h03, cur, 8'h03, jc, copies), "disagreeing copies must be a loss");
      check(vote_jc(prev, 8'h00, cur, 8'h01, jc, copies) && copies == 1 && jc.cm == 100,
            "a single good copy must be used");
      check(!vote_jc(prev, 8'h00, cur, 8'h00, jc, copies), "no copy must be a loss");
    end

    if (failures == 0) $display("TEST PASSED: %s", test_name);
    else begin
      $display("TEST FAILED: %s: %0d failures, first: %s", test_name, failures, first_failure);
      $fatal(1);
    end
    $finish;
  end

endmodule

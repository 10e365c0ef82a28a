// Delineation and egress of bl_decap against the reference model's delineation
module tb_decap;
  import bl_tlm_pkg::*;

  localparam int unsigned BEAT_W = bl_pkg::BEAT_W;
  localparam int unsigned BEAT_BYTES = bl_pkg::BEAT_BYTES;
  localparam int unsigned ENTITIES = bl_pkg::BEAT_ENTITIES;
  localparam int unsigned KEEP_W = bl_pkg::KEEP_W;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned DRAIN_CYCLES = 64;
  // Beats the egress queue holds: tail, RAM and head
  localparam int unsigned QUEUE_BEATS = 4 + 256 + 4;

  logic                clk;
  logic                rst_n;
  logic                beat_valid;
  logic [  BEAT_W-1:0] beat_data;
  logic [ENTITIES-1:0] beat_err;
  logic                egr_tvalid;
  logic [  BEAT_W-1:0] egr_tdata;
  logic [  KEEP_W-1:0] egr_tkeep;
  logic                egr_tlast;
  logic                egr_tuser;
  logic                locked;
  logic                evt_pkt_out;
  logic                evt_pkt_err;
  logic                evt_hec_err;
  logic                evt_overflow;
  logic [         8:0] queue_fill;

  bl_decap dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_beat_valid  (beat_valid),
      .i_beat_data   (beat_data),
      .i_beat_err    (beat_err),
      .o_egr_tvalid  (egr_tvalid),
      .o_egr_tdata   (egr_tdata),
      .o_egr_tkeep   (egr_tkeep),
      .o_egr_tlast   (egr_tlast),
      .o_egr_tuser   (egr_tuser),
      .o_locked      (locked),
      .o_evt_pkt_out (evt_pkt_out),
      .o_evt_pkt_err (evt_pkt_err),
      .o_evt_hec_err (evt_hec_err),
      .o_evt_overflow(evt_overflow),
      .o_queue_fill  (queue_fill)
  );

  initial clk = 1'b0;
  always #1111 clk = ~clk;

  string test_name;
  string scenario;
  int    cycle;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  task automatic check(input bit ok, input string reason);
    if (!ok) fail(reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(WATCHDOG_CYCLES)) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  // ---------------------------------------------------------------------
  // Container byte stream
  // ---------------------------------------------------------------------
  byte_t           stream    [$];
  bit              stream_err[$];
  bl_tlm_pkt       sent      [$];
  longint unsigned sent_start[$];
  longint unsigned next_id;
  int unsigned     max_unit;
  byte_t           idle_tail [$];

  function automatic bl_tlm_pkt new_packet(int unsigned size);
    bl_tlm_pkt pkt = new();
    logic [31:0] word;
    for (int unsigned i = 0; i < size; i++) begin
      if (i % 4 == 0) word = $urandom();
      pkt.data.push_back(word[8*(i%4)+:8]);
    end
    pkt.id = next_id++;
    return pkt;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned random_size(int unsigned kind);
    int unsigned pick = $urandom_range(99);
    if (kind == 0) begin
      // full range, both ends and the middle
      if (pick < 8) return bl_pkg::PKT_MIN_BYTES;
      if (pick < 14) return bl_pkg::PKT_MAX_BYTES;
      if (pick < 40) return $urandom_range(65, 200);
      if (pick < 70) return $urandom_range(201, 1600);
      return $urandom_range(1601, bl_pkg::PKT_MAX_BYTES - 1);
    end
    if (kind == 2) return $urandom_range(64, 128);
    if (pick < 30) return $urandom_range(64, 100);
    return $urandom_range(101, 1500);
  endfunction

  // Packets with idle units between some of them; kind 0 full range, 1 up to
  // 1,500 bytes, 2 up to 128 bytes
  function automatic void build_stream(int unsigned packets, int unsigned kind,
                                       int unsigned idle_percent, int unsigned idle_max);
    bl_tlm_encap encap = new();
    max_unit = 4 + idle_max;
    for (int unsigned n = 0; n < packets; n++) begin
      bl_tlm_pkt pkt;
      forever begin
        if (!chance(idle_percent)) break;
        encap.put_idle(4 * $urandom_range(16, idle_max / 4));
      end
      pkt = new_packet(random_size(kind));
      if (4 + round4(pkt.data.size()) > max_unit) max_unit = 4 + round4(pkt.data.size());
      encap.put_packet(pkt);
      sent.push_back(pkt);
      sent_start.push_back(encap.starts[encap.starts.size()-1]);
    end
    encap.pad_idle_to((encap.stream.size() + 2 * BEAT_BYTES) / BEAT_BYTES * BEAT_BYTES);
    stream = encap.stream;
    stream_err.delete();
    repeat (stream.size()) stream_err.push_back(1'b0);
  endfunction

  // Packets of one size, or of 64 to 400 bytes for size 0, with no idle
  function automatic void build_back_to_back(int unsigned packets, int unsigned size);
    bl_tlm_encap encap = new();
    for (int unsigned n = 0; n < packets; n++) begin
      bl_tlm_pkt pkt = new_packet(size != 0 ? size : $urandom_range(64, 400));
      encap.put_packet(pkt);
      sent.push_back(pkt);
      sent_start.push_back(encap.starts[encap.starts.size()-1]);
    end
    encap.pad_idle_to((encap.stream.size() + 2 * BEAT_BYTES) / BEAT_BYTES * BEAT_BYTES);
    stream = encap.stream;
    stream_err.delete();
    repeat (stream.size()) stream_err.push_back(1'b0);
  endfunction

  // ---------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------
  // Cadence: a beat when the accumulator passes the denominator, or at random
  typedef struct {
    int unsigned num;
    int unsigned den;
    int unsigned percent;
  } cadence_t;

  // The far end reads at most 1,023 packet beats in 1,024 cycles, so a beat
  // waits until the egress beats it completes fit in the credit. The credit
  // grows by 1,023/1,024 a cycle up to `credit_cap` beats.
  localparam int unsigned CREDIT_ONE = 1024;
  int unsigned credit;
  int unsigned credit_cap;
  bit          paced;
  int unsigned egress_cost[$];

  // Egress beats completed by each beat of stream[start, stop), from the
  // model's delineation of it: each egress beat counts where its last byte is
  function automatic void plan_egress(longint unsigned start, longint unsigned stop);
    bl_tlm_decap plan = new();
    byte_t part[$];
    bit part_err[$];
    egress_cost.delete();
    for (longint unsigned b = start; b < stop; b++) begin
      part.push_back(stream[b]);
      part_err.push_back(1'b0);
    end
    plan.run(part, part_err, 0, 1'b0);
    repeat ((stop - start) / BEAT_BYTES + 1) egress_cost.push_back(0);
    foreach (plan.out[i]) begin
      longint unsigned body = plan.out[i].start + 4;
      int unsigned length = plan.out[i].data.size();
      for (int unsigned done = BEAT_BYTES; done < length + BEAT_BYTES; done += BEAT_BYTES) begin
        longint unsigned last_byte = body + ((done < length) ? done : length) - 1;
        egress_cost[last_byte/BEAT_BYTES]++;
      end
    end
  endfunction

  longint unsigned feed_pos;
  longint unsigned feed_stop;
  int unsigned     cadence_acc;
  int unsigned     resets_left;
  int unsigned     reset_gap;
  int unsigned     reset_hold;
  bit              reset_beat;

  // With burst_max set, beats come in bursts at one per cycle, each burst of
  // burst_min to burst_max beats once the accumulator has saved up for it
  int unsigned     burst_min;
  int unsigned     burst_max;
  int unsigned     burst_left;
  int unsigned     burst_next;

  function automatic bit cadence_tick(cadence_t cad);
    if (cad.percent != 0) return $urandom_range(99) < cad.percent;
    cadence_acc += cad.num;
    if (burst_max != 0) begin
      if (burst_next == 0) burst_next = $urandom_range(burst_min, burst_max);
      if (burst_left == 0 && cadence_acc >= burst_next * cad.den) begin
        burst_left = burst_next;
        burst_next = $urandom_range(burst_min, burst_max);
      end
      if (burst_left == 0) return 1'b0;
      burst_left--;
      cadence_acc -= cad.den;
      return 1'b1;
    end
    if (cadence_acc >= cad.den) begin
      cadence_acc -= cad.den;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void beat_at(longint unsigned pos, output logic [BEAT_W-1:0] data,
                                  output logic [ENTITIES-1:0] err);
    for (int b = 0; b < int'(BEAT_BYTES); b++) data[8*b+:8] = stream[pos+b];
    err = '0;
    for (int b = 0; b < int'(BEAT_BYTES); b++) if (stream_err[pos+b]) err[b/16] = 1'b1;
  endfunction

  // Feeds stream[start, stop) a beat at a time, then lets the pipeline drain.
  // With resets set, the reset pulls low every reset_gap beats for reset_hold
  // cycles while beats keep coming, and a beat follows in its first cycle.
  task automatic feed(input longint unsigned start, input longint unsigned stop,
                      input cadence_t cad);
    int unsigned beats = 0;
    int unsigned hold = 0;
    feed_pos  = start;
    feed_stop = stop;
    if (paced) plan_egress(start, stop);
    credit = 0;
    while (feed_pos + BEAT_BYTES <= feed_stop) begin
      bit give;
      int unsigned cost;
      @(negedge clk);
      give = cadence_tick(cad);
      cost = paced ? CREDIT_ONE * egress_cost[(feed_pos-start)/BEAT_BYTES] : 0;
      credit += CREDIT_ONE - 1;
      if (credit > CREDIT_ONE * credit_cap) credit = CREDIT_ONE * credit_cap;
      if (credit < cost) give = 1'b0;
      if (hold > 0) begin
        hold--;
        rst_n <= 1'b0;
        if (hold == 0) reset_beat = 1'b1;
      end else begin
        rst_n <= 1'b1;
        if (reset_beat) give = 1'b1;
        reset_beat = 1'b0;
      end
      if (give) begin
        logic [  BEAT_W-1:0] data;
        logic [ENTITIES-1:0] err;
        beat_at(feed_pos, data, err);
        credit -= cost;
        beat_valid <= 1'b1;
        beat_data  <= data;
        beat_err   <= err;
        feed_pos += BEAT_BYTES;
        beats++;
        if (resets_left > 0 && beats % reset_gap == 0 && hold == 0) begin
          resets_left--;
          hold = reset_hold;
        end
      end else begin
        beat_valid <= 1'b0;
        beat_data  <= {(BEAT_W / 32) {$urandom()}};
        beat_err   <= ENTITIES'($urandom());
      end
    end
    // Idle units behind the data settle the candidates still open at its end
    for (int unsigned b = 0; b + BEAT_BYTES <= idle_tail.size(); b += BEAT_BYTES) begin
      logic [BEAT_W-1:0] data;
      @(negedge clk);
      rst_n <= 1'b1;
      for (int i = 0; i < int'(BEAT_BYTES); i++) data[8*i+:8] = idle_tail[b+i];
      beat_valid <= 1'b1;
      beat_data  <= data;
      beat_err   <= '0;
    end
    @(negedge clk);
    rst_n      <= 1'b1;
    beat_valid <= 1'b0;
    repeat (DRAIN_CYCLES) @(negedge clk);
  endtask

  task automatic reset_dut(input int unsigned length);
    @(negedge clk);
    rst_n      <= 1'b0;
    beat_valid <= 1'b0;
    repeat (length) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Model and egress monitor
  // ---------------------------------------------------------------------
  // The model sees exactly the beats that the design takes. Packets out are
  // compared in order with the model's, bytes and mark; in overflow runs they
  // go to a scoreboard of the packets sent instead.
  bl_tlm_decap      model;
  bl_tlm_pkt        expected        [$];
  bl_tlm_pkt        early           [$];
  bl_tlm_pkt        got             [$];
  bl_tlm_scoreboard board;
  bit               use_board;
  bit               model_fresh;
  byte_t            building        [$];
  int unsigned      hec_model;
  int unsigned      count_out;
  int unsigned      count_err;
  int unsigned      count_hec;
  int unsigned      count_overflow;
  int unsigned      count_beats_in;
  int unsigned      count_beats_out;
  int unsigned      count_cut;
  int unsigned      count_marked;

  function automatic void model_restart();
    if (model != null) hec_model += model.hec_errors;
    model = new();
    model.restart(1'b0, 0);
    expected.delete();
  endfunction

  // Packets are paired in order. The design can deliver a packet before the
  // model does: while the model waits for an older candidate whose next
  // header lies far ahead, the design has locked on the first confirmation.
  task automatic pair_up();
    while (expected.size() > 0 && early.size() > 0) begin
      bl_tlm_pkt want = expected.pop_front();
      bl_tlm_pkt pkt = early.pop_front();
      if (!want.same_data(pkt) || want.err != pkt.err) begin
        fail($sformatf(
             "cycle %0d: packet of %s out, the model has %s at byte %0d (%0d overflows)",
             cycle,
             pkt_text(
                 pkt
             ),
             pkt_text(
                 want
             ),
             want.start,
             count_overflow
             ));
      end
    end
  endtask

  function automatic string pkt_text(bl_tlm_pkt pkt);
    return $sformatf("%0d bytes%s", pkt.data.size(), pkt.err ? " marked" : "");
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (building.size() > 0) count_cut++;
      building.delete();
      if (early.size() > 0) begin
        fail($sformatf("cycle %0d: reset with %0d packets the model never had", cycle, early.size()
             ));
      end
      model_fresh = 1'b1;
    end else begin
      // Input taken
      if (beat_valid) begin
        if (model_fresh) model_restart();
        model_fresh = 1'b0;
        for (int e = 0; e < int'(ENTITIES); e++) begin
          model.push_entity(beat_data[128*e+:128], beat_err[e]);
        end
        model.process();
        while (model.out.size() > 0) expected.push_back(model.out.pop_front());
        count_beats_in++;
      end

      // Egress
      if (egr_tvalid) begin
        count_beats_out++;
        if (!egr_tlast && (egr_tkeep !== '1 || egr_tuser !== 1'b0)) begin
          fail(
              $sformatf(
              "cycle %0d: a beat before the last has tkeep %h tuser %b", cycle, egr_tkeep, egr_tuser
              ));
        end
        for (int b = 0; b < int'(KEEP_W); b++) begin
          if (egr_tkeep[b]) building.push_back(egr_tdata[8*b+:8]);
        end
        if (egr_tlast) begin
          bl_tlm_pkt pkt;
          pkt = new();
          pkt.data = building;
          pkt.err = egr_tuser;
          building.delete();
          got.push_back(pkt);
          if (pkt.err) count_marked++;
          if (use_board) void'(board.got(pkt));
          else early.push_back(pkt);
        end
      end
      if (!use_board) pair_up();

      count_out += int'(evt_pkt_out);
      count_err += int'(evt_pkt_err);
      count_hec += int'(evt_hec_err);
      count_overflow += int'(evt_overflow);
    end
  end

  // Queue fill, read from inside the design
  int unsigned fill_peak;
  int unsigned ram_rows_peak;
  int unsigned fill_last;
  bit          fill_known;

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned fill;
      fill = dut.u_queue.tail_count_r + dut.u_queue.head_count_r + 2 * dut.u_queue.ram_rows_r +
          2 * (dut.u_queue.read_pipe_r[0] + dut.u_queue.read_pipe_r[1]);
      if (fill > fill_peak) fill_peak = fill;
      if (dut.u_queue.ram_rows_r > ram_rows_peak) ram_rows_peak = dut.u_queue.ram_rows_r;
      if (fill_known && int'(queue_fill) != fill_last)
        fail($sformatf("queue fill output %0d, %0d beats held in the cycle before", queue_fill,
                       fill_last));
      fill_last  = fill;
      fill_known = 1'b1;
    end else begin
      fill_known = 1'b0;
    end
  end

  // Paths of the chain walk, read from inside the design
  int unsigned cover_relock;
  int unsigned cover_hunt_near;
  int unsigned cover_hunt_slot;
  int unsigned cover_fail_first;
  int unsigned cover_fail_second;
  int unsigned cover_survivor;

  always @(posedge clk) begin
    if (rst_n) begin
      cover_relock += int'(dut.u_delin.relock);
      cover_hunt_near += int'(dut.u_delin.hunt_near);
      cover_hunt_slot += int'(dut.u_delin.s2_valid && !dut.u_delin.locked_r && dut.u_delin.confirm);
      cover_fail_first += int'(dut.u_delin.fail0);
      cover_fail_second += int'(dut.u_delin.fail1);
      cover_survivor    += int'(dut.u_delin.walk_fail &&
                                ((dut.u_delin.slot_valid_r & ~dut.u_delin.slot_kill) != '0));
    end
  end

  function automatic string cover_text();
    return $sformatf(
        {
          "walk: %0d hunts ended by a slot, %0d inside a beat, %0d first and %0d second ",
          "headers failed, %0d relocks in the failing beat, %0d candidates kept past a failure"
        },
        cover_hunt_slot,
        cover_hunt_near,
        cover_fail_first,
        cover_fail_second,
        cover_relock,
        cover_survivor
    );
  endfunction

  // Everything the model delivered must have come out, with the events counted
  task automatic settle(input string what);
    if (!use_board && expected.size() != 0) begin
      fail($sformatf(
           "%s: %0d packets of the model never came out, first %s at stream byte %0d",
           what,
           expected.size(),
           pkt_text(
               expected[0]
           ),
           expected[0].start
           ));
    end
    check(count_overflow == 0, $sformatf("%s: %0d egress overflows", what, count_overflow));
    check(count_out == got.size(), $sformatf(
          "%s: %0d packet events for %0d packets", what, count_out, got.size()));
    check(count_err == count_marked, $sformatf(
          "%s: %0d errored-packet events for %0d marked packets", what, count_err, count_marked));
    check(locked === model.locked, $sformatf(
          "%s: locked %b, the model %b", what, locked, model.locked));
    check(count_hec == hec_model + model.hec_errors, $sformatf(
          "%s: %0d header check events, the model counts %0d",
          what,
          count_hec,
          hec_model + model.hec_errors
          ));
  endtask

  // Packets sent whose header lies in the fed window are looked up by position
  function automatic int sent_index(longint unsigned start);
    foreach (sent_start[i]) if (sent_start[i] == start) return i;
    return -1;
  endfunction

  // Every sent packet from the second whose header lies in [from, to) must
  // have come out unmarked, where the stream was fed from `from` on
  task automatic check_after_first(input string what, input longint unsigned from,
                                   input longint unsigned to, input int unsigned first_got);
    int unsigned seen = 0;
    int unsigned want = 0;
    int unsigned g = first_got;
    foreach (sent_start[i]) begin
      if (sent_start[i] < from || sent_start[i] + 4 + sent[i].data.size() > to) continue;
      seen++;
      if (seen == 1) continue;
      want++;
      while (g < got.size() && !got[g].same_data(sent[i])) g++;
      if (g >= got.size()) begin
        fail($sformatf(
             "%s: packet %0d (%0d bytes at byte %0d) did not come out",
             what,
             sent[i].id,
             sent[i].data.size(),
             sent_start[i]
             ));
      end
      if (got[g].err) fail($sformatf("%s: packet %0d came out marked", what, sent[i].id));
      g++;
    end
    check(want > 0, $sformatf("%s: no packet to check", what));
  endtask

  // ---------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------
  task automatic run_random();
    cadence_t cad = '{num: 0, den: 1, percent: 70};
    build_stream(400, 0, 30, 2000);
    feed(0, stream.size(), cad);
    settle("random");
    board = new("random");
    board.allow_loss_at_start = 1'b1;
    foreach (sent[i]) board.expect_pkt(sent[i]);
    foreach (got[i]) void'(board.got(got[i]));
    board.write_off_pending();
    check(board.errors == 0, board.first_error);
    check(board.good + 2 >= sent.size(), board.summary());
    $display("%s", board.summary());
  endtask

  // Back to back 64-byte packets, one packet per cycle less the far end's
  // read limit of 1,023 beats in 1,024 cycles: 17/32 of a beat per cycle
  task automatic run_back_to_back();
    cadence_t cad = '{num: 17 * 1023, den: 32 * 1024, percent: 0};
    int unsigned start_cycle;
    int unsigned beats_before;
    paced = 1'b0;
    build_back_to_back(60000, 64);
    start_cycle  = cycle;
    beats_before = count_beats_out;
    feed(0, stream.size(), cad);
    settle("back to back");
    check(count_overflow == 0, $sformatf("%0d egress overflows", count_overflow));
    check(got.size() + 2 >= sent.size(), $sformatf("%0d of %0d packets out", got.size(), sent.size()
          ));
    $display("%0d packets of 64 bytes out in %0d cycles, egress busy %0.4f of the cycles",
             got.size(), cycle - start_cycle,
             real'(count_beats_out - beats_before) / real'(cycle - start_cycle));
  endtask

  // Bursts of 64-byte packets at one beat per cycle, each about as long as
  // the queue can take, with gaps that let it drain
  task automatic run_burst();
    cadence_t cad = '{num: 9, den: 20, percent: 0};
    // A beat holds 32 / 17 packet ends, so the queue grows by 15 / 17 a beat
    int unsigned burst = (QUEUE_BEATS - 8) * 17 / 15;
    paced = 1'b0;
    burst_min = burst;
    burst_max = burst;
    build_back_to_back(3 * burst * BEAT_BYTES / 68, 64);
    feed(0, stream.size(), cad);
    repeat (2 * QUEUE_BEATS) @(negedge clk);
    settle("burst");
    check(got.size() + 2 >= sent.size(), $sformatf("%0d of %0d packets out", got.size(), sent.size()
          ));
    check(fill_peak + 16 >= QUEUE_BEATS, $sformatf(
          "queue filled to %0d beats of %0d only", fill_peak, QUEUE_BEATS));
    $display("bursts of %0d beats: %0d packets out of %0d, queue peak %0d beats, %0d RAM rows",
             burst, got.size(), sent.size(), fill_peak, ram_rows_peak);
  endtask

  // 64-byte packets at 1,022 egress beats in 1,024 cycles, as the far end's
  // packet RAM allows, delivered in bursts of 4 to 16 beats at one per cycle
  // as the demap FIFO and the rate recovery would. The stream goes in ten
  // parts of 20,000 packets to bound the testbench's memory, each ending in
  // idle fill at a beat boundary, so the chain runs on from part to part.
  task automatic run_rate();
    cadence_t cad = '{num: 17 * 1022, den: 32 * 1024, percent: 0};
    int unsigned start_cycle = cycle;
    int unsigned beats_before = count_beats_out;
    int unsigned total_sent = 0;
    int unsigned total_out = 0;
    paced = 1'b0;
    burst_min = 4;
    burst_max = 16;
    for (int part = 0; part < 10; part++) begin
      build_back_to_back(20_000, 64);
      feed(0, stream.size(), cad);
      settle($sformatf("rate, part %0d", part));
      total_sent += sent.size();
      total_out += got.size();
      sent.delete();
      sent_start.delete();
      got.delete();
      count_out    = 0;
      count_err    = 0;
      count_marked = 0;
    end
    check(count_hec == 0, $sformatf("%0d header check events", count_hec));
    check(total_out + 2 >= total_sent, $sformatf("%0d of %0d packets out", total_out, total_sent));
    check(cycle - start_cycle >= 200_000, $sformatf("ran %0d cycles only", cycle - start_cycle));
    $display("%0d packets of 64 bytes out in %0d cycles, egress busy %0.4f, queue peak %0d beats",
             total_out, cycle - start_cycle,
             real'(count_beats_out - beats_before) / real'(cycle - start_cycle), fill_peak);
  endtask

  // Short packets back to back at one beat per cycle need more egress beats
  // than cycles: the queue overflows, and every packet out is whole or marked
  task automatic run_overflow();
    cadence_t cad = '{num: 1, den: 1, percent: 0};
    use_board = 1'b1;
    paced = 1'b0;
    build_back_to_back(3000, 0);
    board = new("overflow");
    board.allow_loss = 1'b1;
    foreach (sent[i]) board.expect_pkt(sent[i]);
    feed(0, stream.size(), cad);
    check(count_overflow > 0, "no overflow at one beat per cycle");
    check(count_out == got.size(), $sformatf(
          "%0d packet events for %0d packets", count_out, got.size()));
    check(count_err == count_marked, $sformatf(
          "%0d errored-packet events for %0d marked packets", count_err, count_marked));
    check(count_marked > 0, "no packet marked");
    check(board.good > 0, "no packet whole");
    check(board.errors == 0, board.first_error);
    check(got.size() < sent.size(), "nothing lost");
    $display("%0d overflows, %0d packets out of %0d, %0d marked", count_overflow, got.size(),
             sent.size(), count_marked);
  endtask

  // Errored entities mark exactly the packets whose header or bytes they touch
  // With dense, one entity in 12 is errored in a stream of packets of up to 128
  // bytes, so that errors sit right before and right after many headers and
  // packet ends
  task automatic run_errors(input bit dense);
    cadence_t cad = '{num: 0, den: 1, percent: 80};
    int unsigned whole = 0;
    int unsigned one_in = dense ? 12 : 400;
    if (dense) build_stream(2000, 2, 20, 200);
    else build_stream(300, 0, 20, 600);
    for (int unsigned e = 0; e < stream.size() / 16; e++) begin
      if ($urandom_range(one_in - 1) == 0) for (int b = 0; b < 16; b++) stream_err[16*e+b] = 1'b1;
    end
    feed(0, stream.size(), cad);
    settle("errors");
    foreach (got[i]) begin
      bl_tlm_pkt pkt = got[i];
      int index = -1;
      bit touched = 1'b0;
      for (int s = 0; s < sent.size(); s++) if (sent[s].same_data(pkt)) index = s;
      check(index >= 0, $sformatf("packet %0d out matches nothing sent", i));
      begin
        longint unsigned from = sent_start[index];
        longint unsigned to = from + 4 + sent[index].data.size();
        for (longint unsigned b = from; b < to; b++) touched |= stream_err[b];
      end
      check(pkt.err == touched, $sformatf(
            "packet %0d marked %b, touched %b", sent[index].id, pkt.err, touched));
      whole += int'(!pkt.err);
    end
    check(count_marked > 5 && whole > 50, $sformatf("%0d marked, %0d whole", count_marked, whole));
    $display("%0d packets out, %0d marked", got.size(), count_marked);
  endtask

  // Corrupted headers in lock: back to hunt, the packet before leaves whole
  task automatic run_hec();
    cadence_t cad = '{num: 0, den: 1, percent: 75};
    int unsigned hits = 0;
    int unsigned hit_ids[$];
    build_stream(600, 1, 15, 200);
    for (int n = 20; n + 10 < sent.size(); n += $urandom_range(12, 30)) begin
      stream[sent_start[n]+2+$urandom_range(1)] ^= 8'(1 << $urandom_range(7));
      hit_ids.push_back(n);
      hits++;
    end
    feed(0, stream.size(), cad);
    settle("header errors");
    check(count_hec == hits, $sformatf(
          "%0d header check events for %0d corrupted headers", count_hec, hits));
    foreach (hit_ids[h]) begin
      bl_tlm_pkt earlier = sent[hit_ids[h]-1];
      bit found = 1'b0;
      foreach (got[i]) if (got[i].same_data(earlier) && !got[i].err) found = 1'b1;
      check(found, $sformatf(
            "packet %0d before a corrupted header did not come out whole", earlier.id));
    end
    $display("%0d corrupted headers, %0d packets out of %0d", hits, got.size(), sent.size());
  endtask

  // Entities dropped or repeated every few packets, as a demapper that took a
  // wrong Cm would, so that the chain breaks at every position of a beat
  task automatic run_slips();
    cadence_t cad = '{num: 0, den: 1, percent: 70};
    byte_t clean[$];
    int unsigned slips = 0;
    build_stream(3000, 1, 10, 100);
    clean = stream;
    stream.delete();
    stream_err.delete();
    for (int unsigned e = 0; e < clean.size() / 16; e++) begin
      int unsigned pick = $urandom_range(299);
      if (pick == 0 && e > 64) begin
        slips++;
        continue;
      end
      for (int b = 0; b < 16; b++) begin
        stream.push_back(clean[16*e+b]);
        stream_err.push_back(pick < 2 && e > 64);
      end
      if (pick == 1 && e > 64) begin
        slips++;
        for (int b = 0; b < 16; b++) begin
          stream.push_back(8'($urandom()));
          stream_err.push_back(1'b1);
        end
      end
    end
    feed(0, stream.size() / BEAT_BYTES * BEAT_BYTES, cad);
    settle("slips");
    $display("%0d slips, %0d packets out of %0d, %0d marked, %0d header check failures", slips,
             got.size(), sent.size(), count_marked, count_hec);
    $display("%s", cover_text());
    check(
        cover_relock > 0 && cover_hunt_near > 0 && cover_hunt_slot > 0 && cover_fail_first > 0 &&
          cover_fail_second > 0 && cover_survivor > 0,
        "a path of the walk was not reached");
  endtask

  // Resets in mid-traffic with a beat in the first cycle after each
  task automatic run_reset();
    cadence_t cad = '{num: 0, den: 1, percent: 85};
    build_stream(300, 1, 10, 200);
    resets_left = 6;
    reset_gap   = 97;
    reset_hold  = 2;
    feed(0, stream.size(), cad);
    settle("resets");
    check(resets_left == 0, "not every reset was applied");
    check(count_cut > 0, "no reset cut a packet");
    $display("%0d packets out, %0d cut by a reset", got.size(), count_cut);
  endtask

  // Sparse traffic entered at every word offset of a beat, then a frame
  // demapped with the previous JC
  task automatic run_phase();
    cadence_t cad = '{num: 0, den: 1, percent: 60};
    longint unsigned base;
    longint unsigned window = 24 * 1024;
    build_stream(700, 1, 60, 400);
    base = 16 * $urandom_range(100, 2000);
    // Each run starts 596 bytes further on, which is 21 words on in the beat
    for (int unsigned offset = 0; offset < BEAT_BYTES / 4; offset++) begin
      longint unsigned from = base + 596 * offset;
      int unsigned first_got = got.size();
      reset_dut(2);
      feed(from, from + window, cad);
      settle($sformatf("offset %0d", offset));
      check_after_first($sformatf("offset %0d", offset), from, feed_pos, first_got);
      $display("offset %0d: entered at byte %0d, %0d packets out", offset, from,
               got.size() - first_got);
    end
    run_lost_cm();
  endtask

  // Frames of 64 words on eight members; frame `lost` is demapped with the JC
  // of the frame before, so its entities are errored and the rest shifts
  task automatic run_lost_cm();
    localparam int unsigned FRAME_WORDS = 64;
    cadence_t cad = '{num: 0, den: 1, percent: 60};
    for (int unsigned trial = 0; trial < 4; trial++) begin
      entity_t src[$];
      entity_t rx[$];
      bit rx_err[$];
      jc_t jc[$];
      int unsigned cm;
      int unsigned lost;
      longint unsigned region_end;
      longint signed shift;
      longint unsigned tx_end_of_lost;
      int unsigned first_got;

      bytes_to_entities(stream, src);
      cm   = 440;
      lost = 6 + trial;
      for (int f = 0; src.size() > 600; f++) begin
        row_t rows[$];
        lane_err_t errs[$];
        jc_t this_jc;
        cm = (f == int'(lost)) ? cm + 9 - 6 * trial : cm + $urandom_range(6) - 3;
        if (cm > 480) cm = 480;
        this_jc = '{cm: 16'(cm), mask: 8'hFF, par: '0};
        jc.push_back(this_jc);
        void'(map_frame(src, this_jc, FRAME_WORDS, rows));
        demap_frame(rows, errs, (f == int'(lost)) ? jc[f-1] : this_jc, f == int'(lost), FRAME_WORDS,
                    rx, rx_err);
        if (f == int'(lost)) begin
          region_end = 16 * rx.size();
          tx_end_of_lost = 0;
          for (int g = 0; g <= f; g++) tx_end_of_lost += 16 * jc[g].cm;
        end
        if (f > int'(lost) + 12) break;
      end
      shift = longint'(region_end) - longint'(tx_end_of_lost);
      $display("lost Cm %0d: received bytes %0d to %0d come from the lost frame", trial,
               region_end - 16 * jc[lost-1].cm, region_end);

      // Received stream in place of the sent one for this run
      begin
        byte_t keep_stream[$] = stream;
        bit keep_err[$] = stream_err;
        longint unsigned keep_start[$] = sent_start;
        stream.delete();
        stream_err.delete();
        entities_to_bytes(rx, rx_err, stream, stream_err);
        foreach (sent_start[i]) begin
          if (sent_start[i] >= tx_end_of_lost) sent_start[i] = longint'(sent_start[i]) + shift;
          else sent_start[i] = 0;
        end
        first_got = got.size();
        reset_dut(2);
        feed(0, stream.size(), cad);
        settle($sformatf("lost Cm %0d", trial));
        // The unit that straddles the end of the frame can point anywhere up to
        // one unit further, so the count starts there
        check_after_first($sformatf("lost Cm %0d", trial), region_end + max_unit, feed_pos,
                          first_got);
        check(count_marked > 0, "lost-Cm frame marked no packet");
        stream = keep_stream;
        stream_err = keep_err;
        sent_start = keep_start;
      end
      $display("lost Cm %0d: frame %0d lost, %0d bytes moved, %0d packets out, %0d header failures",
               trial, lost, shift, got.size() - first_got, count_hec);
    end
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "decap";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    next_id           = 0;
    cover_relock      = 0;
    cover_hunt_near   = 0;
    cover_hunt_slot   = 0;
    cover_fail_first  = 0;
    cover_fail_second = 0;
    cover_survivor    = 0;
    resets_left       = 0;
    burst_min         = 0;
    burst_max         = 0;
    burst_left        = 0;
    burst_next        = 0;
    fill_peak         = 0;
    ram_rows_peak     = 0;
    reset_beat        = 1'b0;
    use_board         = 1'b0;
    paced             = 1'b1;
    if (!$value$plusargs("credit_cap=%d", credit_cap)) credit_cap = 4;
    // A beat completes up to three egress beats and must fit in the credit
    if (credit_cap < 3) fail("credit_cap must be at least 3");
    model_fresh = 1'b1;
    hec_model   = 0;
    rst_n      <= 1'b0;
    beat_valid <= 1'b0;
    beat_data  <= '0;
    beat_err   <= '0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;

    case (scenario)
      "random":       run_random();
      "back_to_back": run_back_to_back();
      "overflow":     run_overflow();
      "burst":        run_burst();
      "rate":         run_rate();
      "errors":       run_errors(1'b0);
      "errors_dense": run_errors(1'b1);
      "hec":          run_hec();
      "reset":        run_reset();
      "phase":        run_phase();
      "slips":        run_slips();
      default:        fail($sformatf("no scenario %s", scenario));
    endcase

    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

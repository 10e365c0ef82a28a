// Demapper against the reference mapper: random Cm, masks, lane errors, lost and cut frames
module tb_gmp_demap;
  import bl_pkg::*;
  import bl_tlm_pkg::row_t;
  import bl_tlm_pkg::row_q;
  import bl_tlm_pkg::lane_err_t;
  import bl_tlm_pkg::lane_err_q;
  import bl_tlm_pkg::entity_t;
  import bl_tlm_pkg::entity_q;

  parameter int unsigned NUM_PATHS = 8;
  parameter int unsigned FRAME_WORDS = 512;

  localparam int unsigned PAY_ROWS = FRAME_WORDS - 2;
  localparam int unsigned DEMAP_BEATS =
      (FRAME_WORDS >= 1024) ? 512 : (FRAME_WORDS >= 256) ? FRAME_WORDS / 2 : 128;
  localparam int unsigned POP_MIN_FILL = 72;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   pay_valid;
  logic                                   pay_first;
  logic [    NUM_PATHS-1:0][ENTITY_W-1:0] pay_data;
  logic [    NUM_PATHS-1:0]               pay_err;
  jc_t                                    pay_jc;
  logic                                   pay_jc_lost;
  logic                                   rd_en;
  logic                                   beat_valid;
  logic [       BEAT_W-1:0]               beat_data;
  logic [BEAT_ENTITIES-1:0]               beat_err;
  logic [             15:0]               fill;
  logic                                   frame;
  logic [         CM_W-1:0]               frame_cm;
  logic                                   frame_lost;
  logic                                   evt_overflow;
  logic                                   evt_underflow;

  bl_gmp_demap #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_pay_valid    (pay_valid),
      .i_pay_first    (pay_first),
      .i_pay_data     (pay_data),
      .i_pay_err      (pay_err),
      .i_pay_jc       (pay_jc),
      .i_pay_jc_lost  (pay_jc_lost),
      .i_rd_en        (rd_en),
      .o_beat_valid   (beat_valid),
      .o_beat_data    (beat_data),
      .o_beat_err     (beat_err),
      .o_fill         (fill),
      .o_frame        (frame),
      .o_frame_cm     (frame_cm),
      .o_frame_lost   (frame_lost),
      .o_evt_overflow (evt_overflow),
      .o_evt_underflow(evt_underflow)
  );

  // Test knobs
  string                      test_name;
  int unsigned                frames;
  int unsigned                pop_pct;
  int unsigned                gap_max;
  int unsigned                lost_pct;
  int unsigned                err_pct;
  int unsigned                cut_pct;
  string                      mode;

  // Scoreboard
  entity_t                    exp_ent           [$];
  bit                         exp_err           [$];
  logic            [CM_W-1:0] exp_frame_cm      [$];
  bit                         exp_frame_lost    [$];
  int unsigned                errors;
  string                      first_error;
  longint unsigned            beats_seen;
  longint unsigned            beats_total;
  longint unsigned            entities_expected;
  int unsigned                overflows;
  int unsigned                underflows;
  int unsigned                frames_seen;
  bit                         popping;
  bit                         expect_underflow;
  bit                         underflow_grace;
  longint unsigned            cycle;
  int unsigned                seq_ctr;
  bit                         gapless_start;
  bit                         gapless_frames;  // every frame right behind the last
  bit                         gaps_allowed;    // pairs may be missing from the stream
  int unsigned                gaps;
  longint unsigned            skipped;

  // Frames as the mapper last saw them
  bl_tlm_pkg::jc_t            jc_rx_prev;

  task automatic fail(input string what);
    errors++;
    if (first_error == "") first_error = what;
    $error("%s", what);
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    longint unsigned limit;
    limit = 64'd4_000_000;
    wait (cycle > limit);
    $display("TEST FAILED: %s: watchdog after %0d cycles", test_name, cycle);
    $fatal(1, "watchdog");
  end

  // Reader: pops only while the fill guarantees a whole beat, like the rate recovery
  always @(posedge clk) begin
    if (!rst_n) rd_en <= 1'b0;
    else if (expect_underflow) rd_en <= 1'b1;
    else rd_en <= popping && fill >= POP_MIN_FILL && ($urandom % 100) < pop_pct;
  end

  // Beat checker
  always @(posedge clk) begin
    if (rst_n && beat_valid) begin
      beats_seen++;
      beats_total++;
      for (int e = 0; e < BEAT_ENTITIES; e++) begin
        bit after_gap;
        after_gap = 1'b0;
        if (exp_ent.size() == 0) begin
          fail($sformatf("beat %0d entity %0d: nothing expected", beats_seen, e));
          break;
        end

        // Dropped pairs: the stream goes on further down, after whole pairs
        if (gaps_allowed && beat_data[ENTITY_W*e+:ENTITY_W] !== exp_ent[0]) begin
          int found;
          found = -1;
          foreach (exp_ent[i]) begin
            if (exp_ent[i] === beat_data[ENTITY_W*e+:ENTITY_W]) begin
              found = i;
              break;
            end
          end
          if (found > 0) begin
            if (found % (2 * BEAT_ENTITIES) != 0)
              fail($sformatf("beat %0d entity %0d: %0d entities missing, not whole pairs", beats_seen, e, found));
            gaps++;
            skipped += found;
            repeat (found) begin
              void'(exp_ent.pop_front());
              void'(exp_err.pop_front());
            end
            after_gap = 1'b1;
          end
        end

        if (after_gap) begin
          if (beat_data[ENTITY_W*e+:ENTITY_W] !== exp_ent[0] || beat_err[e] !== 1'b1)
            fail($sformatf("beat %0d entity %0d: got %h err %b after dropped pairs, expected %h marked", beats_seen,
                           e, beat_data[ENTITY_W*e+:ENTITY_W], beat_err[e], exp_ent[0]));
        end else if (beat_data[ENTITY_W*e+:ENTITY_W] !== exp_ent[0] || beat_err[e] !== exp_err[0])
          fail($sformatf(
               "beat %0d entity %0d: got %h err %b, expected %h err %b",
               beats_seen,
               e,
               beat_data[ENTITY_W*e+:ENTITY_W],
               beat_err[e],
               exp_ent[0],
               exp_err[0]
               ));
        void'(exp_ent.pop_front());
        void'(exp_err.pop_front());
      end
    end
    if (rst_n && evt_overflow) overflows++;
    if (rst_n && evt_underflow) begin
      underflows++;
      if (!underflow_grace) fail($sformatf("underflow at cycle %0d with fill %0d", cycle, fill));
    end
    if (rst_n && frame) begin
      frames_seen++;
      if (exp_frame_cm.size() == 0) begin
        fail("frame report with no frame expected");
      end else begin
        if (frame_cm !== exp_frame_cm[0] || frame_lost !== exp_frame_lost[0])
          fail($sformatf(
               "frame report %0d: Cm %0d lost %b, expected %0d %b",
               frames_seen,
               frame_cm,
               frame_lost,
               exp_frame_cm[0],
               exp_frame_lost[0]
               ));
        void'(exp_frame_cm.pop_front());
        void'(exp_frame_lost.pop_front());
      end
    end
  end

  function automatic bl_tlm_pkg::jc_t random_jc();
    bl_tlm_pkg::jc_t jc;
    int unsigned p;
    int unsigned pick;
    jc = '0;
    if ($urandom % 16 == 0) jc.mask = '0;
    else begin
      do jc.mask = 8'($urandom) & 8'((1 << NUM_PATHS) - 1); while (jc.mask == '0);
    end
    p = bl_tlm_pkg::payload_entities(jc.mask, FRAME_WORDS);
    pick = $urandom % 8;
    if (p == 0) jc.cm = '0;
    else if (pick == 0) jc.cm = '0;
    else if (pick == 1) jc.cm = 16'(p);
    else if (pick == 2) jc.cm = 16'(1);
    else if (pick == 3) jc.cm = 16'(p - 1);
    else jc.cm = 16'($urandom % (p + 1));
    return jc;
  endfunction

  // One frame: maps fresh container entities with the reference mapper and drives the
  // rows; the expectation is the container stream itself for a whole, received JC
  task automatic run_frame(input bl_tlm_pkg::jc_t jc_tx, input bit lost,
                           input int unsigned rows_sent);
    entity_t         src      [$];
    entity_t         used     [$];
    row_t            rows     [$];
    lane_err_t       errs     [$];
    row_t            sent_rows[$];
    lane_err_t       sent_errs[$];
    entity_t         dem      [$];
    bit              dem_err  [$];
    bl_tlm_pkg::jc_t jc_rx;
    int unsigned     p;
    int unsigned     cm_eff;
    int unsigned     under;

    for (int unsigned i = 0; i < jc_tx.cm; i++) begin
      entity_t ent;
      ent = {$urandom, $urandom, $urandom, 32'(seq_ctr)};
      seq_ctr++;
      src.push_back(ent);
    end
    used  = src;
    under = bl_tlm_pkg::map_frame(src, jc_tx, FRAME_WORDS, rows);
    if (under != 0 && jc_tx.cm <= bl_tlm_pkg::payload_entities(jc_tx.mask, FRAME_WORDS))
      fail("testbench: mapper ran short");
    for (int unsigned r = 0; r < PAY_ROWS; r++) begin
      lane_err_t e;
      e = '0;
      for (int k = 0; k < NUM_PATHS; k++) e[k] = ($urandom % 100) < err_pct;
      errs.push_back(e);
    end
    for (int unsigned r = 0; r < rows_sent; r++) begin
      sent_rows.push_back(rows[r]);
      sent_errs.push_back(errs[r]);
    end

    // Receive view
    jc_rx = lost ? jc_rx_prev : jc_tx;
    p = bl_tlm_pkg::payload_entities(jc_rx.mask, FRAME_WORDS);
    cm_eff = (jc_rx.cm > p) ? p : jc_rx.cm;
    bl_tlm_pkg::demap_frame(sent_rows, sent_errs, jc_rx, lost, FRAME_WORDS, dem, dem_err);
    if (!lost && rows_sent == PAY_ROWS && jc_tx.cm <= p) begin
      if (dem.size() != used.size()) fail("testbench: model demap count differs from Cm");
      foreach (dem[i]) begin
        exp_ent.push_back(used[i]);
        exp_err.push_back(dem_err[i]);
      end
    end else begin
      foreach (dem[i]) begin
        exp_ent.push_back(dem[i]);
        exp_err.push_back(dem_err[i]);
      end
    end
    entities_expected += dem.size();
    exp_frame_cm.push_back(16'(cm_eff));
    exp_frame_lost.push_back(lost);
    jc_rx_prev = jc_rx;

    // Drive
    for (int unsigned r = 0; r < rows_sent; r++) begin
      int unsigned gap;
      gap = (r == 0) ? 2 + ($urandom % (gap_max + 1)) : (($urandom % 4 == 0) ? $urandom % (gap_max + 1) : 0);
      if (r == 0 && gap_max == 0) gap = $urandom % 3;
      if (r == 0 && (gapless_start || gapless_frames)) gap = 0;
      gapless_start = 1'b0;
      repeat (gap) begin
        @(posedge clk);
        pay_valid <= 1'b0;
        pay_first <= 1'b0;
      end
      @(posedge clk);
      pay_valid <= 1'b1;
      pay_first <= (r == 0);
      for (int k = 0; k < NUM_PATHS; k++) begin
        pay_data[k] <= sent_rows[r][k];
        pay_err[k]  <= sent_errs[r][k];
      end
      if (r == 0) begin
        pay_jc_lost <= lost;
        pay_jc      <= lost ? jc_t'({$urandom}) : jc_t'(jc_tx);
      end
    end
    if (!gapless_frames) begin
      @(posedge clk);
      pay_valid <= 1'b0;
      pay_first <= 1'b0;
    end
  endtask

  task automatic drain(input int unsigned cycles);
    int unsigned quiet;
    quiet = 0;
    while (quiet < cycles) begin
      @(posedge clk);
      if (fill >= POP_MIN_FILL || beat_valid || rd_en) quiet = 0;
      else quiet++;
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic clear_expectations();
    exp_ent.delete();
    exp_err.delete();
    exp_frame_cm.delete();
    exp_frame_lost.delete();
    entities_expected = 0;
    beats_seen = 0;
    gaps = 0;
    skipped = 0;
    jc_rx_prev = '0;
  endtask

  task automatic run_traffic(input int unsigned count);
    for (int unsigned f = 0; f < count; f++) begin
      bl_tlm_pkg::jc_t jc;
      bit lost;
      int unsigned rows_sent;
      jc = random_jc();
      if ($urandom % 40 == 0 && jc.mask != 0) begin
        jc.cm = 16'(bl_tlm_pkg::payload_entities(jc.mask, FRAME_WORDS) + 1 + $urandom % 5);
      end
      lost = ($urandom % 100) < lost_pct;
      rows_sent = PAY_ROWS;
      if (($urandom % 100) < cut_pct) rows_sent = 1 + $urandom % PAY_ROWS;
      run_frame(jc, lost, rows_sent);
    end
    if (gapless_frames) begin
      @(posedge clk);
      pay_valid <= 1'b0;
      pay_first <= 1'b0;
    end
  endtask

  // Entities still held that no reader may take are the last partial beat and pair
  task automatic check_leftover();
    longint unsigned left;
    left = entities_expected - 8 * beats_seen - skipped;
    if (longint'(fill) != left)
      fail($sformatf("fill %0d after drain, %0d entities not yet read", fill, left));
    if (fill >= POP_MIN_FILL) fail($sformatf("fill %0d left after drain", fill));
  endtask

  initial begin
    if (!$value$plusargs("test_name=%s", test_name))
      if (!$value$plusargs("test=%s", test_name)) test_name = "gmp_demap";
    if (!$value$plusargs("frames=%d", frames)) frames = 40;
    if (!$value$plusargs("pop_pct=%d", pop_pct)) pop_pct = 100;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 2;
    if (!$value$plusargs("lost_pct=%d", lost_pct)) lost_pct = 10;
    if (!$value$plusargs("err_pct=%d", err_pct)) err_pct = 3;
    if (!$value$plusargs("cut_pct=%d", cut_pct)) cut_pct = 5;
    if (!$value$plusargs("mode=%s", mode)) mode = "normal";
    gapless_frames = $test$plusargs("gapless_frames");

    cycle = 0;
    errors = 0;
    popping = 1'b0;
    expect_underflow = 1'b0;
    underflow_grace = 1'b0;
    rst_n = 1'b0;
    pay_valid = 1'b0;
    pay_first = 1'b0;
    pay_data = '0;
    pay_err = '0;
    pay_jc = '0;
    pay_jc_lost = 1'b0;
    clear_expectations();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    gapless_start = 1'b1;

    if (mode == "normal") begin
      // Reader starts with the first frame and keeps pace from then on
      popping = 1'b1;
      run_traffic(frames);
      drain(40);
      check_leftover();
      if (beats_seen == 0) fail("no beat came out");

      // Reset in mid-traffic, then a fresh stream
      fork
        run_traffic(2);
        begin
          repeat (FRAME_WORDS / 2) @(posedge clk);
          do_reset();
        end
      join_any
      disable fork;
      pay_valid <= 1'b0;
      pay_first <= 1'b0;
      rst_n <= 1'b0;
      repeat (2) @(posedge clk);
      if (beat_valid !== 1'b0 || fill !== '0) fail("outputs not cleared by reset");
      clear_expectations();
      rst_n <= 1'b1;
      gapless_start = 1'b1;
      run_traffic(frames / 4 + 2);
      drain(40);
      check_leftover();
    end else if (mode == "overflow") begin
      // No reader: the FIFO fills, then every further pair is dropped and counted
      int unsigned held_beats;
      popping = 1'b0;
      while (entities_expected < 8 * DEMAP_BEATS + 40 * 8) begin
        bl_tlm_pkg::jc_t jc;
        jc = random_jc();
        if (jc.mask == '0) continue;
        jc.cm = 16'(bl_tlm_pkg::payload_entities(jc.mask, FRAME_WORDS));
        run_frame(jc, 1'b0, PAY_ROWS);
      end
      repeat (20) @(posedge clk);
      if (overflows == 0) fail("no overflow event with a full FIFO");
      if (fill > 8 * (DEMAP_BEATS + 6) + 7) fail($sformatf("fill %0d beyond the FIFO", fill));
      held_beats = fill / 8;
      if (held_beats < DEMAP_BEATS) fail("fill did not reach the FIFO size");
      // What was kept is the head of the stream, read until the FIFO runs empty
      popping = 1'b1;
      drain(40);
      underflow_grace  = 1'b1;
      expect_underflow = 1'b1;
      for (int i = 0; i < 200 && underflows == 0; i++) @(posedge clk);
      expect_underflow = 1'b0;
      repeat (4) @(posedge clk);
      underflow_grace = 1'b0;
      if (underflows == 0) fail("no underflow event for a read of an empty FIFO");
      if (beats_seen < DEMAP_BEATS) fail($sformatf("only %0d beats kept", beats_seen));
      exp_ent.delete();
      exp_err.delete();
    end else if (mode == "overflow_mark") begin
      // No reader until pairs are dropped, then the reader keeps pace while frames go
      // on: the stream misses whole pairs only, and the entity after them is marked
      gaps_allowed = 1'b1;
      popping = 1'b0;
      while (entities_expected < 8 * DEMAP_BEATS + 40 * 8) begin
        bl_tlm_pkg::jc_t jc;
        jc = random_jc();
        if (jc.mask == '0) continue;
        jc.cm = 16'(bl_tlm_pkg::payload_entities(jc.mask, FRAME_WORDS));
        run_frame(jc, 1'b0, PAY_ROWS);
      end
      repeat (20) @(posedge clk);
      if (overflows == 0) fail("no overflow event with a full FIFO");
      popping = 1'b1;
      run_traffic(frames);
      drain(40);
      check_leftover();
      if (gaps == 0) fail("no pair missing from the stream after the overflows");
      if (skipped != 2 * BEAT_ENTITIES * overflows)
        fail($sformatf("%0d entities missing from the stream, %0d overflows", skipped, overflows));
    end else begin
      fail($sformatf("unknown mode %s", mode));
    end

    if (exp_frame_cm.size() != 0) fail($sformatf("%0d frame reports missing", exp_frame_cm.size()));
    $display("%s: %0d frames, %0d beats, %0d overflows, %0d underflows, %0d gaps of %0d entities", test_name,
             frames_seen, beats_total, overflows, underflows, gaps, skipped);
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else begin
      $display("TEST FAILED: %s: %s", test_name, first_error);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule

// Unit test of the frame alignment of one path
module tb_rx_align;
  import bl_pkg::*;

  parameter int unsigned FRAME_WORDS = 64;
  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned PATH = 3;
  localparam int unsigned WATCHDOG = 400000;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                enable = 1'b0;
  logic [         9:0] los_cycles = 10'd200;
  logic                rx_valid = 1'b0;
  logic [ENTITY_W-1:0] rx_data = '0;
  logic                wr_valid;
  logic [ENTITY_W-1:0] wr_data;
  logic [   SEQ_W-1:0] wr_seq;
  logic [  WORD_W-1:0] wr_word;
  logic                wr_gap;
  logic                wr_confirm;
  logic                tod_arrival;
  logic                locked;
  logic                id_ok;
  logic                los;
  logic                evt_frame;
  logic                evt_align_err;
  logic                evt_id_mismatch;
  logic                evt_los;

  always #1 clk = ~clk;

  bl_rx_align #(
      .FRAME_WORDS(FRAME_WORDS)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_enable         (enable),
      .i_los_cycles     (los_cycles),
      .i_path_index     (PATH_IDX_W'(PATH)),
      .i_rx_valid       (rx_valid),
      .i_rx_data        (rx_data),
      .o_wr_valid       (wr_valid),
      .o_wr_data        (wr_data),
      .o_wr_seq         (wr_seq),
      .o_wr_word        (wr_word),
      .o_wr_gap         (wr_gap),
      .o_wr_confirm     (wr_confirm),
      .o_tod_arrival    (tod_arrival),
      .o_locked         (locked),
      .o_id_ok          (id_ok),
      .o_los            (los),
      .o_evt_frame      (evt_frame),
      .o_evt_align_err  (evt_align_err),
      .o_evt_id_mismatch(evt_id_mismatch),
      .o_evt_los        (evt_los)
  );

  // Line model: what was sent at each {seq, word}
  logic [ENTITY_W-1:0] sent[logic [SEQ_W+WORD_W-1:0]];
  string test_name;
  int errors = 0;
  int cycle = 0;
  int words_sent = 0;
  int gap_percent = 0;

  // Write monitor counters
  int locked_writes = 0;
  int true_writes = 0;
  int wrong_locked_writes = 0;
  int frames_evt = 0;
  int align_err_evt = 0;
  int mismatch_evt = 0;
  int los_evt = 0;
  int lock_rises = 0;
  int lock_falls = 0;
  int last_lock_cycle = -1;
  bit check_locked_data = 1'b1;
  int gap_writes = 0;
  int confirm_writes = 0;
  int gap_errors = 0;
  bit random_report = 1'b0;
  bit tm_on = 1'b0;

  // With random_report set, RV, RT, the reserved bits and RDEF take random values under the
  // ID CRC, as the far end's failure report would. Only the index bits of member are kept.
  function automatic logic [ENTITY_W-1:0] overhead(input logic [SEQ_W-1:0] seq,
                                                   input logic [7:0] member);
    logic [ENTITY_W-1:0] word;
    logic [7:0] rdef;
    rdef = 8'h00;
    if (random_report) begin
      member[7:3] = 5'($urandom);
      rdef = 8'($urandom);
    end
    if (tm_on) member[5] = 1'b1;
    word = '0;
    word[OH0_FAS_LSB+:32] = FAS_PATTERN;
    word[OH0_SEQ_LSB+:SEQ_W] = seq;
    word[OH0_MEMBER_LSB+:8] = member;
    word[OH0_RDEF_LSB+:8] = rdef;
    word[OH0_IDCRC_LSB+:16] = bl_tlm_pkg::crc16_field(64'({seq, member, rdef}), 32);
    word[15:0] = 16'h5A5A;
    return word;
  endfunction

  // A word 0 of this path as the testbench reads it: pattern, ID CRC and index bits
  function automatic bit own_overhead(input logic [ENTITY_W-1:0] word);
    return word[127:96] == 32'hB5E3_1C4A && word[74:72] == 3'(PATH) &&
        bl_tlm_pkg::crc16_field(64'(word[95:64]), 32) == word[63:48];
  endfunction

  function automatic logic [ENTITY_W-1:0] payload(input logic [SEQ_W-1:0] seq, input int word);
    return {
      32'hD00D_0000 | 32'(seq), 32'(word), 32'(seq) * 32'd2654435761, 32'(word) ^ 32'h1357_9BDF
    };
  endfunction

  // One word on the line, with an optional idle gap before it
  task automatic send(input logic [SEQ_W-1:0] seq, input int word, input logic [ENTITY_W-1:0] data);
    while (($urandom % 100) < gap_percent) begin
      rx_valid <= 1'b0;
      @(posedge clk);
    end
    rx_valid <= 1'b1;
    rx_data  <= data;
    sent[{seq, WORD_W'(word)}] = data;
    words_sent++;
    @(posedge clk);
  endtask

  task automatic quiet(input int cycles);
    rx_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // One frame; fake_at places a copy of an overhead word in the payload
  task automatic send_frame(input logic [SEQ_W-1:0] seq, input logic [7:0] member,
                            input bit bad_fas, input int fake_at, input logic [ENTITY_W-1:0] fake,
                            input int first = 0);
    logic [ENTITY_W-1:0] word0;
    word0 = overhead(seq, member);
    if (bad_fas) word0[OH0_FAS_LSB] = ~word0[OH0_FAS_LSB];
    for (int w = first; w < FRAME_WORDS; w++) begin
      if (w == 0) send(seq, w, word0);
      else if (w == fake_at) send(seq, w, fake);
      else send(seq, w, payload(seq, w));
    end
  endtask

  task automatic frames(input int count, inout logic [SEQ_W-1:0] seq);
    for (int f = 0; f < count; f++) begin
      send_frame(seq, 8'(PATH), 1'b0, -1, '0);
      seq++;
    end
  endtask

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  task automatic expect_true(input bit condition, input string reason);
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, reason);
    end
  endtask

  // Monitor
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) fail("watchdog");
    if (rst_n) begin
      if (wr_valid) begin
        if (sent.exists({wr_seq, wr_word}) && sent[{wr_seq, wr_word}] == wr_data) true_writes++;
        if (locked && id_ok) begin
          locked_writes++;
          if (check_locked_data && !(sent.exists(
                  {wr_seq, wr_word}
              ) && sent[{wr_seq, wr_word}] == wr_data)) begin
            wrong_locked_writes++;
            if (wrong_locked_writes < 5)
              $display(
                  "ERROR at cycle %0d: locked write {%0d,%0d} differs from what was sent",
                  cycle,
                  wr_seq,
                  wr_word
              );
          end
        end
      end
      if (evt_frame) frames_evt++;
      if (evt_align_err) align_err_evt++;
      if (evt_id_mismatch) mismatch_evt++;
      if (evt_los) los_evt++;
    end
  end

  // Pause flags. A word that follows eight or more idle cycles on the line is
  // written three cycles later, and carries the flag when the path was locked
  // before it. A confirmed word 0 must be a good overhead word of this path.
  int idle_run = 0;
  logic [2:0] line_gap_d = '0;
  logic locked_q = 1'b0;

  always @(posedge clk) begin
    line_gap_d <= {line_gap_d[1:0], rx_valid && idle_run >= 8};
    if (rx_valid) idle_run = 0;
    else idle_run++;
    if (rst_n) begin
      if (wr_gap) gap_writes++;
      if (wr_confirm) confirm_writes++;
      if (wr_gap !== (wr_valid && locked_q && line_gap_d[2])) begin
        gap_errors++;
        $display("ERROR at cycle %0d: pause flag %0b on write {%0d,%0d}", cycle, wr_gap, wr_seq,
                 wr_word);
      end
      if (wr_confirm && !(wr_valid && locked && wr_word == '0 && own_overhead(wr_data) &&
                          wr_data[95:80] == wr_seq)) begin
        gap_errors++;
        $display("ERROR at cycle %0d: word {%0d,%0d} confirmed", cycle, wr_seq, wr_word);
      end
    end
  end

  always @(posedge clk) begin
    locked_q <= locked;
    if (locked && !locked_q) begin
      lock_rises++;
      last_lock_cycle = cycle;
    end
    if (!locked && locked_q) lock_falls++;
  end

  // Arrival strobes. The testbench plays the time-of-day unit: its time counts cycles and is
  // delayed by TOD_RX_STAMP_DELAY registers, so the time taken with a strobe must be the time
  // at which that word 0 was at the port.
  int unsigned tod_time = 0;
  int unsigned tod_line[TOD_RX_STAMP_DELAY];
  int unsigned port_time[logic [SEQ_W-1:0]];
  logic [SEQ_W-1:0] stamped[$];
  int arrival_errors = 0;

  always @(posedge clk) begin
    tod_time <= tod_time + 1;
    tod_line[0] <= tod_time;
    for (int i = 1; i < int'(TOD_RX_STAMP_DELAY); i++) tod_line[i] <= tod_line[i-1];
    if (rx_valid && own_overhead(rx_data)) port_time[rx_data[95:80]] = tod_time;
    if (rst_n) begin
      if (tod_arrival !== (wr_confirm && wr_data[77] && wr_seq[6:0] == 7'd0)) begin
        arrival_errors++;
        $display("ERROR at cycle %0d: arrival strobe %b with confirm %b on {%0d,%0d}", cycle,
                 tod_arrival, wr_confirm, wr_seq, wr_word);
      end
      if (tod_arrival) begin
        stamped.push_back(wr_seq);
        if (!port_time.exists(wr_seq) || tod_line[TOD_RX_STAMP_DELAY-1] != port_time[wr_seq]) begin
          arrival_errors++;
          $display("ERROR at cycle %0d: arrival of %0d stamped at %0d, at the port at %0d", cycle,
                   wr_seq, tod_line[TOD_RX_STAMP_DELAY-1], port_time[wr_seq]);
        end
      end
    end
  end

  task automatic start_up();
    repeat (4) @(posedge clk);
    rst_n  <= 1'b1;
    enable <= 1'b1;
    @(posedge clk);
  endtask

  task automatic settle();
    quiet(8);
  endtask

  // Scenarios
  task automatic run_lock();
    logic [SEQ_W-1:0] seq = 16'hFFFE;
    int writes_before;
    gap_percent = 30;
    // Start in the middle of a frame, which must be skipped.
    send_frame(seq - 1, 8'(PATH), 1'b0, -1, '0, FRAME_WORDS / 3);
    frames(2, seq);
    settle();
    expect_true(!locked, "locked before the third frame");
    expect_true(true_writes == 2 * FRAME_WORDS, "provisional writes do not cover the two frames");
    writes_before = true_writes;
    frames(1, seq);
    settle();
    expect_true(locked && id_ok, "not locked after the third frame");
    frames(6, seq);
    settle();
    expect_true(true_writes == writes_before + 7 * FRAME_WORDS, "writes in lock are missing");
    expect_true(frames_evt == 7, $sformatf("%0d frame events for 7 frames", frames_evt));
    expect_true(lock_rises == 1 && lock_falls == 0, "lock changed more than once");
    expect_true(align_err_evt == 0 && mismatch_evt == 0, "errors counted on a clean line");
  endtask

  task automatic run_unlock();
    logic [SEQ_W-1:0] seq = 16'd100;
    gap_percent = 10;
    frames(4, seq);
    settle();
    expect_true(locked, "no lock");
    // Three bad frames are ridden through.
    for (int f = 0; f < 3; f++) begin
      send_frame(seq, 8'(PATH), 1'b1, -1, '0);
      seq++;
    end
    frames(2, seq);
    settle();
    expect_true(locked && id_ok && lock_falls == 0, "three bad frames lost the lock");
    expect_true(align_err_evt == 3, $sformatf("%0d alignment errors for 3", align_err_evt));
    // The fourth bad frame in a row unlocks.
    for (int f = 0; f < 4; f++) begin
      send_frame(seq, 8'(PATH), 1'b1, -1, '0);
      seq++;
    end
    settle();
    expect_true(!locked && lock_falls == 1, "four bad frames did not unlock");
    expect_true(align_err_evt == 7, $sformatf("%0d alignment errors for 7", align_err_evt));
    frames(3, seq);
    settle();
    expect_true(locked && lock_rises == 2, "no relock after three good frames");
  endtask

  // A payload word that copies an overhead word sits at the same row of every
  // frame, as the client data does under a constant member mask.
  task automatic run_payload_fas();
    logic [SEQ_W-1:0] seq = 16'd500;
    logic [ENTITY_W-1:0] fake;
    int fake_at;
    int lock_frame;
    check_locked_data = 1'b0;
    gap_percent = 5;
    fake_at = FRAME_WORDS / 2 + 3;

    // Pattern only, with a bad identifier CRC: never a candidate.
    fake = overhead(16'd7, 8'(PATH));
    fake[OH0_IDCRC_LSB] = ~fake[OH0_IDCRC_LSB];
    send_frame(seq, 8'(PATH), 1'b0, fake_at, fake, fake_at - 1);
    seq++;
    for (int f = 0; f < 4; f++) begin
      send_frame(seq, 8'(PATH), 1'b0, fake_at, fake);
      seq++;
    end
    settle();
    expect_true(locked && lock_rises == 1, "no lock beside FAS-only payload");
    expect_true(wrong_locked_writes == 0, "lock on FAS-only payload");

    // A good CRC but a constant sequence number: at most a provisional chain.
    fake = overhead(16'd7, 8'(PATH));
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    lock_rises = 0;
    lock_falls = 0;
    send_frame(seq, 8'(PATH), 1'b0, fake_at, fake, fake_at - 1);
    seq++;
    for (int f = 0; f < 5; f++) begin
      send_frame(seq, 8'(PATH), 1'b0, fake_at, fake);
      seq++;
    end
    settle();
    expect_true(locked && lock_rises == 1, "no lock beside a constant-sequence copy");
    check_locked_data   = 1'b1;
    wrong_locked_writes = 0;
    for (int f = 0; f < 3; f++) begin
      send_frame(seq, 8'(PATH), 1'b0, fake_at, fake);
      seq++;
    end
    settle();
    expect_true(wrong_locked_writes == 0, "false lock on a constant-sequence copy");

    // Consecutive sequence numbers in the copy: a false lock may form, but it
    // must not last once the copies stop counting.
    check_locked_data = 1'b0;
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    lock_rises = 0;
    lock_falls = 0;
    send_frame(seq, 8'(PATH), 1'b0, fake_at, overhead(16'h4000, 8'(PATH)), fake_at - 1);
    seq++;
    for (int f = 1; f < 6; f++) begin
      send_frame(seq, 8'(PATH), 1'b0, fake_at, overhead(16'h4000 + 16'(f), 8'(PATH)));
      seq++;
    end
    // The copies go on with a frozen sequence number; the real frame must win.
    for (int f = 0; f < 9; f++) begin
      send_frame(seq, 8'(PATH), 1'b0, fake_at, overhead(16'h4005, 8'(PATH)));
      seq++;
    end
    check_locked_data = 1'b1;
    wrong_locked_writes = 0;
    lock_frame = lock_rises;
    for (int f = 0; f < 6; f++) begin
      send_frame(seq, 8'(PATH), 1'b0, fake_at, overhead(16'h4005, 8'(PATH)));
      seq++;
    end
    settle();
    expect_true(locked && id_ok, "no lock on the real frame after the copies froze");
    expect_true(lock_rises == lock_frame, "lock still moving");
    expect_true(wrong_locked_writes == 0, "lock is not on the real frame start");
  endtask

  task automatic run_seq_jump();
    logic [SEQ_W-1:0] seq = 16'd30000;
    int writes_before;
    gap_percent = 10;
    frames(4, seq);
    settle();
    expect_true(locked && id_ok, "no lock");
    // The far end restarts its transmitter: the sequence jumps.
    seq = 16'd12;
    send_frame(seq, 8'(PATH), 1'b0, -1, '0, 0);
    quiet(4);
    expect_true(locked && !id_ok, "the first frame after the jump was not disabled");
    seq++;
    writes_before = true_writes;
    frames(3, seq);
    settle();
    expect_true(locked && id_ok && lock_falls == 0, "the new sequence was not accepted");
    expect_true(mismatch_evt == 1, $sformatf("%0d disagreeing frames for 1", mismatch_evt));
    expect_true(true_writes == writes_before + 3 * FRAME_WORDS,
                "frames after the jump not written");
  endtask

  task automatic run_member();
    logic [SEQ_W-1:0] seq = 16'd40;
    gap_percent = 0;
    // A path wired to the wrong line never locks.
    for (int f = 0; f < 6; f++) begin
      send_frame(seq, 8'(PATH + 2), 1'b0, -1, '0);
      seq++;
    end
    settle();
    expect_true(!locked && lock_rises == 0, "locked on another path's frames");
    expect_true(true_writes == 0, "wrote words of another path");
    // Locked, then the member index changes: disabled and counted, four unlock.
    frames(4, seq);
    settle();
    expect_true(locked && id_ok, "no lock");
    for (int f = 0; f < 3; f++) begin
      send_frame(seq, 8'(PATH + 1), 1'b0, -1, '0);
      seq++;
      quiet(3);
      expect_true(locked && !id_ok, "wrong member index not disabled");
    end
    frames(1, seq);
    quiet(4);
    expect_true(locked && id_ok, "path not enabled again after one good frame");
    for (int f = 0; f < 4; f++) begin
      send_frame(seq, 8'(PATH + 1), 1'b0, -1, '0);
      seq++;
    end
    settle();
    expect_true(!locked, "four disagreeing frames did not unlock");
    expect_true(mismatch_evt == 7, $sformatf("%0d disagreeing frames for 7", mismatch_evt));
  endtask

  task automatic run_los();
    logic [SEQ_W-1:0] seq = 16'd7;
    gap_percent = 0;
    los_cycles  = 10'd50;
    frames(4, seq);
    settle();
    expect_true(locked, "no lock");
    // A quiet gap one cycle short of the limit.
    send_frame(seq, 8'(PATH), 1'b0, -1, '0, 0);
    seq++;
    quiet(49);
    frames(1, seq);
    quiet(49);
    expect_true(locked && los_evt == 0, "loss of signal declared too early");
    expect_true(!los && locked, "loss of signal before the limit");
    @(posedge clk);
    @(negedge clk);
    expect_true(los && !locked, "no loss of signal at the limit");
    repeat (3) @(posedge clk);
    expect_true(los_evt == 1, "loss of signal not counted once");
    frames(3, seq);
    settle();
    expect_true(locked && !los, "no relock after the signal returned");
    // A disabled path writes nothing.
    enable <= 1'b0;
    settle();
    true_writes = 0;
    frames(3, seq);
    settle();
    expect_true(!locked && true_writes == 0, "disabled path wrote or locked");
  endtask

  task automatic run_slip();
    logic [SEQ_W-1:0] seq = 16'd100;
    logic [SEQ_W-1:0] restart = 16'd20000;
    gap_percent = 0;
    frames(4, seq);
    settle();
    expect_true(locked && id_ok, "no lock");
    check_locked_data   = 1'b1;
    wrong_locked_writes = 0;
    // Half a frame, a pause, then the far end restarts its transmitter
    send(seq, 0, overhead(seq, 8'(PATH)));
    for (int w = 1; w < FRAME_WORDS / 2; w++) send(seq, w, payload(seq, w));
    quiet(20);
    frames(8, restart);
    settle();
    expect_true(wrong_locked_writes == 0, "words after the restart passed as valid");
    expect_true(align_err_evt >= 1, "the slip was not counted");
    expect_true(locked && id_ok, "no lock on the restarted stream");
  endtask

  // Pauses in lock. A pause without loss is flagged and the next word 0
  // confirms. A pause that loses words is flagged, the early word 0 disables
  // the path, and nothing is confirmed until the path has locked again.
  task automatic run_gap();
    logic [SEQ_W-1:0] seq = 16'd900;
    int half;
    int gaps_before;
    int confirms_before;
    int rises_before;
    half = FRAME_WORDS / 2 + 1;
    gap_percent = 0;
    frames(4, seq);
    quiet(4);
    expect_true(locked && id_ok, "no lock");

    // Seven idle cycles are no pause
    gaps_before = gap_writes;
    confirms_before = confirm_writes;
    for (int w = 0; w < half; w++) send(seq, w, w == 0 ? overhead(seq, 8'(PATH)) : payload(seq, w));
    quiet(7);
    for (int w = half; w < FRAME_WORDS; w++) send(seq, w, payload(seq, w));
    seq++;
    frames(1, seq);
    quiet(4);
    expect_true(gap_writes == gaps_before, "seven idle cycles flagged as a pause");
    expect_true(confirm_writes == confirms_before + 2,
                $sformatf("%0d confirmed frames for 2", confirm_writes - confirms_before));

    // A pause of twelve cycles, no word lost
    gaps_before = gap_writes;
    confirms_before = confirm_writes;
    for (int w = 0; w < half; w++) send(seq, w, w == 0 ? overhead(seq, 8'(PATH)) : payload(seq, w));
    quiet(12);
    for (int w = half; w < FRAME_WORDS; w++) send(seq, w, payload(seq, w));
    seq++;
    frames(2, seq);
    quiet(4);
    expect_true(gap_writes == gaps_before + 1, "pause without loss not flagged once");
    expect_true(confirm_writes == confirms_before + 3,
                $sformatf("%0d confirmed frames for 3", confirm_writes - confirms_before));
    expect_true(locked && id_ok && align_err_evt == 0, "pause without loss disturbed the lock");

    // A pause of twelve cycles that loses five words
    gaps_before = gap_writes;
    confirms_before = confirm_writes;
    rises_before = lock_rises;
    for (int w = 0; w < half; w++) send(seq, w, w == 0 ? overhead(seq, 8'(PATH)) : payload(seq, w));
    quiet(12);
    check_locked_data = 1'b0;
    for (int w = half + 5; w < FRAME_WORDS; w++) send(seq, w, payload(seq, w));
    seq++;
    send(seq, 0, overhead(seq, 8'(PATH)));
    quiet(4);
    expect_true(locked && !id_ok, "the early word 0 after the loss did not disable the path");
    expect_true(gap_writes == gaps_before + 1, "pause with loss not flagged once");
    for (int w = 1; w < FRAME_WORDS; w++) send(seq, w, payload(seq, w));
    seq++;
    while (lock_rises == rises_before) begin
      send_frame(seq, 8'(PATH), 1'b0, -1, '0);
      seq++;
      if (seq > 16'd960) fail("no relock after the loss");
    end
    expect_true(confirm_writes == confirms_before + 1,
                "a frame after the pause was confirmed before the relock");
    check_locked_data = 1'b1;
    frames(2, seq);
    quiet(4);
    expect_true(locked && id_ok, "not locked after the loss");
    expect_true(confirm_writes == confirms_before + 3,
                $sformatf("%0d confirmed frames with the relock for 3",
                          confirm_writes - confirms_before));
  endtask

  // Word 0 carrying the far end's report: random RV, RT, reserved bits and RDEF in every
  // frame. Another index never locks, whatever the upper bits; our own index locks and stays
  // locked with every frame confirmed; a wrong index in lock disables the frame and counts.
  task automatic run_report();
    logic [SEQ_W-1:0] seq = 16'hFFF0;
    int confirms_before;
    int writes_before;
    int mismatch_before;
    random_report = 1'b1;
    gap_percent = 10;

    for (int f = 0; f < 6; f++) begin
      send_frame(seq, 8'(PATH ^ 1), 1'b0, -1, '0);
      seq++;
    end
    // The reserved bits hold our index, the index bits another one
    for (int f = 0; f < 4; f++) begin
      send_frame(seq, {2'b11, 3'(PATH), 3'(PATH + 2)}, 1'b0, -1, '0);
      seq++;
    end
    settle();
    expect_true(!locked && lock_rises == 0, "locked on another index under a report");
    expect_true(true_writes == 0, "wrote words of another index");

    frames(3, seq);
    settle();
    expect_true(locked && id_ok, "no lock at the third word 0 with reports");
    confirms_before = confirm_writes;
    writes_before = true_writes;
    frames(24, seq);
    settle();
    expect_true(locked && id_ok && lock_rises == 1 && lock_falls == 0,
                "lock lost under changing reports");
    expect_true(confirm_writes == confirms_before + 24,
                $sformatf("%0d confirmed frames for 24", confirm_writes - confirms_before));
    expect_true(true_writes == writes_before + 24 * FRAME_WORDS, "writes in lock are missing");
    expect_true(align_err_evt == 0 && mismatch_evt == 0, "errors counted under reports");

    // In lock, a wrong index is refused frame by frame and a good frame restores the path
    mismatch_before = mismatch_evt;
    for (int f = 0; f < 2; f++) begin
      send_frame(seq, {5'b10101, 3'(PATH + 1)}, 1'b0, -1, '0);
      seq++;
      quiet(3);
      expect_true(locked && !id_ok, "wrong index under a report not disabled");
    end
    frames(1, seq);
    quiet(4);
    expect_true(locked && id_ok, "path not enabled again after one good frame");
    expect_true(mismatch_evt == mismatch_before + 2,
                $sformatf("%0d disagreeing frames for 2", mismatch_evt - mismatch_before));
  endtask

  // Time frames with TM. Only a time frame confirmed in lock is stamped: not the frame that
  // completes the lock, nor one with TM clear, a wrong index, a bad pattern or a sequence jump.
  task automatic send_time_frame(inout logic [SEQ_W-1:0] seq, input bit tm, input int index,
                                 input bit bad_fas);
    tm_on = tm;
    send_frame(seq, 8'(index), bad_fas, -1, '0);
    tm_on = 1'b1;
    seq++;
  endtask

  task automatic run_tod();
    logic [SEQ_W-1:0] seq = 16'd126;
    logic [SEQ_W-1:0] expected[$] = '{16'd256, 16'd768, 16'd1152, 16'd0};
    gap_percent = 20;
    tm_on = 1'b1;
    frames(3, seq);
    settle();
    expect_true(locked && id_ok, "no lock at the time frame 128");
    frames(384 - 129, seq);
    send_time_frame(seq, 1'b0, PATH, 1'b0);
    frames(512 - 385, seq);
    send_time_frame(seq, 1'b1, PATH + 1, 1'b0);
    frames(640 - 513, seq);
    send_time_frame(seq, 1'b1, PATH, 1'b1);
    frames(769 - 641, seq);
    expect_true(locked && id_ok, "lock lost after single faults");
    seq = 16'd1024;
    send_time_frame(seq, 1'b1, PATH, 1'b0);
    frames(1153 - 1025, seq);
    // Through the wrap to the time frame 0
    seq = 16'hFFF0;
    frames(20, seq);
    settle();
    expect_true(locked && id_ok, "not locked at the end");
    expect_true(stamped.size() == expected.size(),
                $sformatf("%0d arrivals for %0d", stamped.size(), expected.size()));
    foreach (stamped[i]) begin
      if (i < expected.size())
        expect_true(stamped[i] == expected[i],
                    $sformatf("arrival %0d of frame %0d, expected %0d", i, stamped[i], expected[i]));
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rx_align_lock";
    if ($test$plusargs("report")) random_report = 1'b1;
    start_up();
    case (test_name)
      "rx_align_lock": run_lock();
      "rx_align_unlock": run_unlock();
      "rx_align_r2_3_payload_fas": run_payload_fas();
      "rx_align_seq_jump": run_seq_jump();
      "rx_align_member": run_member();
      "rx_align_slip": run_slip();
      "rx_align_los": run_los();
      "rx_align_gap": run_gap();
      "rx_align_report": run_report();
      "rx_align_tod": run_tod();
      default: fail("unknown test");
    endcase
    if (wrong_locked_writes != 0) errors++;
    errors += gap_errors;
    errors += arrival_errors;
    $display("%0d arrival strobes", stamped.size());
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

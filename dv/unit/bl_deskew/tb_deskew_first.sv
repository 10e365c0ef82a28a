// Unit test of the first aligned frame: every path valid at R from word 0 on
module tb_deskew_first;
  import bl_pkg::*;

  parameter int unsigned NUM_PATHS = 8;
  parameter int unsigned FRAME_WORDS = 512;
  parameter int unsigned DESKEW_WORDS = 4096;
  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned POS_W = SEQ_W + WORD_W;
  localparam int unsigned LINE_DEPTH = 4096;

  typedef logic [POS_W-1:0] pos_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  cmd_t cmd;
  logic [NUM_PATHS-1:0] rx_valid;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] rx_data;
  logic [NUM_PATHS-1:0] wr_valid;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] wr_data;
  logic [NUM_PATHS-1:0][SEQ_W-1:0] wr_seq;
  logic [NUM_PATHS-1:0][WORD_W-1:0] wr_word;
  logic [NUM_PATHS-1:0] wr_gap;
  logic [NUM_PATHS-1:0] wr_confirm;
  logic [NUM_PATHS-1:0] locked;
  logic [NUM_PATHS-1:0] id_ok;
  logic [NUM_PATHS-1:0] members;
  logic row_valid;
  logic [SEQ_W-1:0] row_seq;
  logic [WORD_W-1:0] row_word;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] row_data;
  logic [NUM_PATHS-1:0] row_path_valid;
  logic aligned;
  logic [NUM_PATHS-1:0] evt_oor;
  logic evt_realign;

  always #1 clk = ~clk;

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_align
    bl_rx_align #(
        .FRAME_WORDS(FRAME_WORDS)
    ) u_align (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_enable         (cfg.rx_path_enable[p]),
        .i_los_cycles     (cfg.los_cycles),
        .i_path_index     (PATH_IDX_W'(p)),
        .i_rx_valid       (rx_valid[p]),
        .i_rx_data        (rx_data[p]),
        .o_wr_valid       (wr_valid[p]),
        .o_wr_data        (wr_data[p]),
        .o_wr_seq         (wr_seq[p]),
        .o_wr_word        (wr_word[p]),
        .o_wr_gap         (wr_gap[p]),
        .o_wr_confirm     (wr_confirm[p]),
        .o_tod_arrival    (),
        .o_locked         (locked[p]),
        .o_id_ok          (id_ok[p]),
        .o_los            (),
        .o_evt_frame      (),
        .o_evt_align_err  (),
        .o_evt_id_mismatch(),
        .o_evt_los        ()
    );
  end

  bl_deskew #(
      .NUM_PATHS   (NUM_PATHS),
      .FRAME_WORDS (FRAME_WORDS),
      .DESKEW_WORDS(DESKEW_WORDS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_cmd           (cmd),
      .i_wr_valid      (wr_valid),
      .i_wr_data       (wr_data),
      .i_wr_seq        (wr_seq),
      .i_wr_word       (wr_word),
      .i_wr_gap        (wr_gap),
      .i_wr_confirm    (wr_confirm),
      .i_locked        (locked),
      .i_id_ok         (id_ok),
      .i_members       (members),
      .i_parity        ('0),
      .i_realign_req   (1'b0),
      .o_row_valid     (row_valid),
      .o_row_seq       (row_seq),
      .o_row_word      (row_word),
      .o_row_data      (row_data),
      .o_row_path_valid(row_path_valid),
      .o_aligned       (aligned),
      .o_skew          (),
      .o_in_window     (),
      .o_evt_oor       (evt_oor),
      .o_evt_realign   (evt_realign)
  );

  // Far end and lines. Every path sends rate_num words in rate_den cycles on a
  // cadence of its own phase, and every line has its own delay in cycles.
  string test_name;
  int now = 0;
  int errors = 0;
  int rate_num = 23;
  int rate_den = 25;
  int rate_acc[NUM_PATHS];
  pos_t tx_pos[NUM_PATHS];
  int delay[NUM_PATHS];
  longint line_time[NUM_PATHS][LINE_DEPTH];
  pos_t line_pos[NUM_PATHS][LINE_DEPTH];
  int line_head[NUM_PATHS];
  int line_tail[NUM_PATHS];

  function automatic logic [ENTITY_W-1:0] tx_data(input int path, input pos_t pos);
    logic [ SEQ_W-1:0] seq;
    logic [WORD_W-1:0] word;
    logic [ENTITY_W-1:0] data;
    seq  = pos[POS_W-1:WORD_W];
    word = pos[WORD_W-1:0];
    if (word == '0) begin
      data = '0;
      data[OH0_FAS_LSB+:32] = FAS_PATTERN;
      data[OH0_SEQ_LSB+:SEQ_W] = seq;
      data[OH0_MEMBER_LSB+:8] = 8'(path);
      data[OH0_IDCRC_LSB+:16] = crc16_ccitt32({seq, 8'(path), 8'h00});
    end else begin
      data = {8'(path), 24'h5AC3A5, seq, 16'(word), 32'(seq) * 32'd2654435761 ^ 32'(word),
              32'(path) * 32'h9E3779B9 ^ {16'(word), seq}};
    end
    return data;
  endfunction

  always @(posedge clk) begin
    now <= now + 1;
    for (int p = 0; p < NUM_PATHS; p++) begin
      rate_acc[p] = rate_acc[p] + rate_num;
      if (rate_acc[p] >= rate_den) begin
        rate_acc[p] = rate_acc[p] - rate_den;
        line_time[p][line_tail[p]%LINE_DEPTH] = now + delay[p];
        line_pos[p][line_tail[p]%LINE_DEPTH]  = tx_pos[p];
        line_tail[p]++;
        tx_pos[p]++;
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      rx_valid[p] <= 1'b0;
      if (line_tail[p] != line_head[p] && line_time[p][line_head[p]%LINE_DEPTH] <= now) begin
        rx_valid[p] <= 1'b1;
        rx_data[p]  <= tx_data(p, line_pos[p][line_head[p]%LINE_DEPTH]);
        line_head[p]++;
      end
    end
  end

  // Checks of the first two aligned frames after a reset: every path valid in
  // every row, with the word that was sent for it
  localparam int unsigned CHECK_FRAMES = 2;

  int checked_rows = 0;
  int bad_rows = 0;
  int bad_row0 = 0;
  int oor_events = 0;
  int realigns = 0;
  bit checking = 1'b0;
  pos_t first_row;

  task automatic error(input string text);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", now, text);
  endtask

  always @(posedge clk) begin
    if (evt_realign) realigns++;
    if (evt_oor != '0) oor_events++;
    if (rst_n && row_valid && checking) begin
      pos_t pos;
      pos_t since;
      pos = {row_seq, row_word};
      if (checked_rows == 0) begin
        first_row = pos;
        if (row_word != '0) error($sformatf("first row {%0d,%0d} is not word 0", row_seq, row_word));
      end
      since = pos - first_row;
      if (int'(since) >= CHECK_FRAMES * FRAME_WORDS) begin
        checking = 1'b0;
      end else begin
        bit row_bad;
        if (int'(since) != checked_rows)
          error($sformatf("row {%0d,%0d} does not follow the last row", row_seq, row_word));
        checked_rows++;
        row_bad = 1'b0;
        for (int p = 0; p < NUM_PATHS; p++) begin
          if (!row_path_valid[p]) begin
            row_bad = 1'b1;
            if (row_word == '0) bad_row0++;
            error($sformatf("path %0d invalid at {%0d,%0d}, row %0d of the aligned frames", p,
                            row_seq, row_word, since));
          end else if (row_data[p] !== tx_data(p, pos)) begin
            row_bad = 1'b1;
            error($sformatf("path %0d word at {%0d,%0d} differs from what was sent", p, row_seq,
                            row_word));
          end
        end
        if (row_bad) bad_rows++;
      end
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Receive reset with new line delays. The lines are emptied while the
  // receiver is in reset, as a receiver in reset drops every word anyway.
  // With keep_lines the words in flight keep their old delay instead, so a
  // line whose delay fell delivers one word per cycle until it has caught up,
  // and the receiver is held in reset for soft_min to soft_max cycles.
  bit keep_lines = 1'b0;
  int soft_min = 0;
  int soft_max = 0;

  task automatic restart_receive(input int min_delay, input int max_delay);
    int limit;
    rst_n <= 1'b0;
    cycles(2);
    for (int p = 0; p < NUM_PATHS; p++) begin
      delay[p] = min_delay + int'($urandom % (max_delay - min_delay + 1));
      if (!keep_lines) line_head[p] = line_tail[p];
    end
    if (soft_max > 0) cycles(soft_min + int'($urandom % (soft_max - soft_min + 1)));
    else cycles(int'($urandom % (FRAME_WORDS * 2)));
    checking = 1'b1;
    checked_rows = 0;
    rst_n <= 1'b1;
    limit = now + 40 * FRAME_WORDS * rate_den / rate_num;
    while (checking) begin
      @(posedge clk);
      if (now > limit) fail("no aligned frames within 40 frames of the reset");
    end
  endtask

  initial begin
    int trials;
    int min_delay;
    int max_delay;
    cfg = '0;
    cmd = '0;
    cfg.guard_words = 8'd16;
    cfg.slew_rows = 8'd16;
    cfg.align_timeout = 8'd16;
    cfg.los_cycles = 10'd64;
    if (DESKEW_WORDS <= 64) cfg.guard_words = 8'd4;
    cfg.rx_path_enable = '0;
    cfg.rx_path_enable[NUM_PATHS-1:0] = '1;
    members = '0;
    // One cadence phase for every line with +SAME_PHASE
    for (int p = 0; p < NUM_PATHS; p++) begin
      delay[p] = 10;
      rate_acc[p] = $test$plusargs("SAME_PHASE") ? 0 : int'($urandom % rate_den);
      tx_pos[p] = {16'd500, WORD_W'(0)};
      line_head[p] = 0;
      line_tail[p] = 0;
    end
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "deskew_first_frame";
    if (!$value$plusargs("TRIALS=%d", trials)) trials = 20;
    if (!$value$plusargs("MIN_DELAY=%d", min_delay)) min_delay = 3;
    if (!$value$plusargs("MAX_DELAY=%d", max_delay)) max_delay = 203;
    if ($test$plusargs("MEMBERS")) members = '1;
    keep_lines = $test$plusargs("KEEP_LINES");
    if ($value$plusargs("SOFT_RESET=%d", soft_max)) soft_min = 10;
    cycles(8);
    for (int t = 0; t < trials; t++) begin
      int errors_before;
      errors_before = errors;
      restart_receive(min_delay, max_delay);
      $display("alignment %0d: %0d rows checked from {%0d,0}, %0s", t, checked_rows,
               first_row[POS_W-1:WORD_W], (errors == errors_before) ? "all valid" : "invalid rows");
      if (checked_rows != CHECK_FRAMES * FRAME_WORDS)
        error($sformatf("alignment %0d: %0d rows checked", t, checked_rows));
    end
    if (oor_events != 0) error($sformatf("%0d out-of-range alarms", oor_events));
    if (realigns != 0) error($sformatf("%0d realignments", realigns));
    if (errors != 0)
      fail($sformatf("%0d errors, %0d rows with a path invalid or wrong, %0d of them word 0",
                     errors, bad_rows, bad_row0));
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

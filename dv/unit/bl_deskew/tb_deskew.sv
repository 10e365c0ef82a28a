// Unit test of the deskew behind the per-path alignment
module tb_deskew;
  import bl_pkg::*;

  parameter int unsigned NUM_PATHS = 4;
  parameter int unsigned FRAME_WORDS = 512;
  parameter int unsigned DESKEW_WORDS = 4096;
  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned POS_W = SEQ_W + WORD_W;
  localparam int unsigned RING = 16384;
  localparam int unsigned EPOCH_W = 4;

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
  logic [NUM_PATHS-1:0] los;
  logic [NUM_PATHS-1:0] evt_frame;
  logic [NUM_PATHS-1:0] evt_align_err;
  logic [NUM_PATHS-1:0] evt_id_mismatch;
  logic [NUM_PATHS-1:0] evt_los;
  logic [NUM_PATHS-1:0] members;
  par_t parity;
  logic realign_req;
  logic row_valid;
  logic [SEQ_W-1:0] row_seq;
  logic [WORD_W-1:0] row_word;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] row_data;
  logic [NUM_PATHS-1:0] row_path_valid;
  logic aligned;
  logic [NUM_PATHS-1:0][SKEW_W-1:0] skew;
  logic [NUM_PATHS-1:0] in_window;
  logic [NUM_PATHS-1:0] evt_oor;
  logic evt_realign;

  always #1 clk = ~clk;

  // Receive front end and the unit under test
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
        .o_los            (los[p]),
        .o_evt_frame      (evt_frame[p]),
        .o_evt_align_err  (evt_align_err[p]),
        .o_evt_id_mismatch(evt_id_mismatch[p]),
        .o_evt_los        (evt_los[p])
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
      .i_parity        (parity),
      .i_realign_req   (realign_req),
      .o_row_valid     (row_valid),
      .o_row_seq       (row_seq),
      .o_row_word      (row_word),
      .o_row_data      (row_data),
      .o_row_path_valid(row_path_valid),
      .o_aligned       (aligned),
      .o_skew          (skew),
      .o_in_window     (in_window),
      .o_evt_oor       (evt_oor),
      .o_evt_realign   (evt_realign)
  );

  // ---------------------------------------------------------------------
  // Transmit model and lines
  // ---------------------------------------------------------------------
  string test_name;
  int now = 0;
  int watchdog = 3000000;
  int errors = 0;
  bit tx_on = 1'b0;
  int rate_num = 1;
  int rate_den = 1;
  int rate_acc = 0;
  logic [SEQ_W-1:0] tx_seq = 16'd1000;
  int tx_word = 0;
  logic [EPOCH_W-1:0] tx_epoch = '0;
  logic [SEQ_W-1:0] restart_seq = '0;
  bit restart_pending = 1'b0;
  logic [EPOCH_W-1:0] seq_epoch[1<<SEQ_W];
  bit seq_sent[1<<SEQ_W];
  int tx_time[pos_t];
  int delay[NUM_PATHS];
  bit line_up[NUM_PATHS];
  longint ring[NUM_PATHS][RING];
  int ring_head[NUM_PATHS];
  int ring_tail[NUM_PATHS];

  function automatic logic [ENTITY_W-1:0] tx_data(input int path, input logic [SEQ_W-1:0] seq,
                                                  input int word, input logic [EPOCH_W-1:0] epoch);
    logic [ENTITY_W-1:0] data;
    if (word == 0) begin
      data = '0;
      data[OH0_FAS_LSB+:32] = FAS_PATTERN;
      data[OH0_SEQ_LSB+:SEQ_W] = seq;
      data[OH0_MEMBER_LSB+:8] = 8'(path);
      data[OH0_IDCRC_LSB+:16] = crc16_ccitt32({seq, 8'(path), 8'h00});
      data[31:0] = {28'h0, epoch};
    end else begin
      data = {
        8'(path),
        4'(epoch),
        4'h0,
        seq,
        16'(word),
        32'(seq) * 32'd2654435761 ^ 32'(word),
        32'(path) * 32'h9E3779B9 ^ {16'(word), seq}
      };
    end
    return data;
  endfunction

  function automatic int ring_count(input int path);
    return ring_tail[path] - ring_head[path];
  endfunction

  // One transmit word per cadence tick, copied onto every line that is up
  always @(posedge clk) begin
    now <= now + 1;
    if (now > watchdog) begin
      $display("TEST FAILED: %s: watchdog at cycle %0d", test_name, now);
      $fatal(1, "watchdog");
    end
    if (tx_on) begin
      rate_acc = rate_acc + rate_num;
      if (rate_acc >= rate_den) begin
        rate_acc = rate_acc - rate_den;
        if (tx_word == 0 && restart_pending) begin
          tx_seq = restart_seq;
          tx_epoch = tx_epoch + 1'b1;
          restart_pending = 1'b0;
        end
        seq_epoch[tx_seq] = tx_epoch;
        seq_sent[tx_seq] = 1'b1;
        tx_time[{tx_seq, WORD_W'(tx_word)}] = now;
        for (int p = 0; p < NUM_PATHS; p++) begin
          if (line_up[p]) begin
            ring[p][ring_tail[p]%RING] = {32'(now + delay[p]), tx_seq, 12'(tx_word), 4'(tx_epoch)};
            ring_tail[p]++;
          end
        end
        tx_word = tx_word + 1;
        if (tx_word == FRAME_WORDS) begin
          tx_word = 0;
          tx_seq  = tx_seq + 1'b1;
        end
      end
    end
  end

  // Pauses and slow lines. A pause is armed for one {seq, word} of a path: when
  // that word is next on the line, lose_words words are dropped and the line
  // stays quiet for pause_cycles. A path takes up to GAPS pauses. A slow line
  // delivers one word every other cycle at most.
  localparam int unsigned GAPS = 2;

  bit   pause_armed[NUM_PATHS][GAPS];
  pos_t pause_pos[NUM_PATHS][GAPS];
  int   pause_cycles[NUM_PATHS][GAPS];
  int   lose_words[NUM_PATHS][GAPS];
  int   quiet_until[NUM_PATHS];
  bit   slow_line[NUM_PATHS];
  int   confirm_time[NUM_PATHS][GAPS];
  bit   gap_set[NUM_PATHS][GAPS];
  bit   gap_lossy[NUM_PATHS][GAPS];
  pos_t gap_pos[NUM_PATHS][GAPS];
  pos_t gap_end[NUM_PATHS][GAPS];

  function automatic pos_t entry_pos(input longint entry);
    return {entry[31:16], WORD_W'(entry[15:4])};
  endfunction

  // A stall holds a path's words from one {seq, word} on for stall_cycles,
  // as a gap in the line's cadence or a line that holds its words does. No
  // word is lost, and the checks of short gaps below are not armed for it.
  bit   stall_armed[NUM_PATHS];
  pos_t stall_pos[NUM_PATHS];
  int   stall_cycles[NUM_PATHS];
  int   stall_time[NUM_PATHS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      rx_valid[p] <= 1'b0;
      for (int g = 0; g < GAPS; g++) begin
        if (pause_armed[p][g] && ring_count(p) > 0 && entry_pos(ring[p][ring_head[p]%RING]) ==
            pause_pos[p][g]) begin
          pause_armed[p][g] = 1'b0;
          ring_head[p] += lose_words[p][g];
          quiet_until[p] = now + pause_cycles[p][g];
        end
      end
      if (stall_armed[p] && ring_count(p) > 0 &&
          entry_pos(ring[p][ring_head[p]%RING]) == stall_pos[p]) begin
        stall_armed[p] = 1'b0;
        stall_time[p]  = now;
        if (quiet_until[p] < now + stall_cycles[p]) quiet_until[p] = now + stall_cycles[p];
      end
      if (now >= quiet_until[p] && !(slow_line[p] && now[0]) && ring_count(p) > 0 &&
          int'(ring[p][ring_head[p]%RING][63:32]) <= now) begin
        longint entry;
        entry = ring[p][ring_head[p]%RING];
        ring_head[p]++;
        rx_valid[p] <= 1'b1;
        rx_data[p]  <= tx_data(p, entry[31:16], int'(entry[15:4]), entry[3:0]);
        for (int g = 0; g < GAPS; g++) begin
          if (gap_set[p][g] && entry_pos(entry) == gap_end[p][g] && confirm_time[p][g] < 0)
            confirm_time[p][g] = now;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Short gaps. The words from a pause to the end of its frame are provisional.
  // Read before the next word 0 reached the line they must be invalid, and
  // read well after it valid. With words lost they stay invalid, and we check
  // the frames up to five after the pause. The two frames before the pause
  // stay valid wherever they are read.
  // ---------------------------------------------------------------------
  localparam int unsigned CONFIRM_SLACK = 16;

  int   gap_bad[NUM_PATHS];
  int   old_valid[NUM_PATHS];
  int   old_invalid[NUM_PATHS];
  int   early_invalid[NUM_PATHS];
  int   late_valid[NUM_PATHS];

  function automatic pos_t frame_of(input pos_t pos, input int frames_after);
    pos_t start;
    start = pos;
    start[WORD_W-1:0] = '0;
    return start + pos_t'(frames_after * FRAME_WORDS);
  endfunction

  task automatic arm_pause(input int path, input pos_t pos, input int length, input int lost);
    int g;
    g = 0;
    while (gap_set[path][g]) begin
      g++;
      if (g == GAPS) fail("too many pauses on one path");
    end
    pause_pos[path][g]    = pos;
    pause_cycles[path][g] = length;
    lose_words[path][g]   = lost;
    pause_armed[path][g]  = 1'b1;
    gap_set[path][g]      = 1'b1;
    gap_lossy[path][g]    = (lost != 0);
    gap_pos[path][g]      = pos;
    gap_end[path][g]      = frame_of(pos, (lost != 0) ? 5 : 1);
    confirm_time[path][g] = -1;
  endtask

  always @(posedge clk) begin
    if (rst_n && row_valid) begin
      pos_t row;
      pos_t from_gap;
      pos_t to_end;
      pos_t before_gap;
      row = {row_seq, row_word};
      for (int p = 0; p < NUM_PATHS; p++) begin
        int  region;
        bit  old;
        region = -1;
        old = 1'b0;
        for (int g = 0; g < GAPS; g++) begin
          if (gap_set[p][g]) begin
            from_gap   = row - gap_pos[p][g];
            to_end     = gap_end[p][g] - row;
            before_gap = gap_pos[p][g] - row;
            if (!from_gap[POS_W-1] && !to_end[POS_W-1] && to_end != '0) region = g;
            else if (!before_gap[POS_W-1] && before_gap != '0 &&
                     int'(before_gap) <= 2 * FRAME_WORDS)
              old = 1'b1;
          end
        end
        if (region >= 0) begin
          if (gap_lossy[p][region] || confirm_time[p][region] < 0 ||
              now < confirm_time[p][region]) begin
            if (row_path_valid[p]) gap_bad[p]++;
            else early_invalid[p]++;
          end else if (now > confirm_time[p][region] + CONFIRM_SLACK) begin
            if (!row_path_valid[p]) gap_bad[p]++;
            else late_valid[p]++;
          end
        end else if (old) begin
          if (row_path_valid[p]) old_valid[p]++;
          else old_invalid[p]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stand-in for the merge: realign after two frames with no member valid
  // ---------------------------------------------------------------------
  bit frame_had_member = 1'b0;
  int empty_frames = 0;
  bit merge_active = 1'b1;

  always @(posedge clk) begin
    realign_req <= 1'b0;
    if (evt_realign || !rst_n) begin
      empty_frames = 0;
      frame_had_member = 1'b1;
    end else if (row_valid && merge_active) begin
      if (row_word == '0) begin
        if (!frame_had_member) empty_frames++;
        else empty_frames = 0;
        frame_had_member = 1'b0;
        if (empty_frames >= 2) begin
          realign_req <= 1'b1;
          empty_frames = 0;
        end
      end
      if ((row_path_valid & (members | parity_mask())) != '0) frame_had_member = 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Row checks and measurements
  // ---------------------------------------------------------------------
  bit have_prev = 1'b0;
  pos_t prev_pos;
  bit after_realign = 1'b0;
  int rows = 0;
  int row_errors = 0;
  int valid_words[NUM_PATHS];
  int invalid_rows[NUM_PATHS];
  int oor_events[NUM_PATHS];
  int realigns = 0;
  int realign_cycle = 0;
  int unrec_rows = 0;
  int latency = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;
  bit track_latency = 1'b0;
  int last_lock_cycle = 0;
  int aligned_cycle = 0;
  int aligned_rises = 0;
  logic [NUM_PATHS-1:0] locked_q = '0;
  logic aligned_q = 1'b0;

  task automatic error(input string text);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", now, text);
  endtask

  always @(posedge clk) begin
    locked_q  <= locked;
    aligned_q <= aligned;
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (locked[p] && !locked_q[p]) last_lock_cycle = now;
      if (evt_oor[p]) oor_events[p]++;
    end
    if (aligned && !aligned_q) begin
      aligned_cycle = now;
      aligned_rises++;
    end
    if (evt_realign) begin
      realigns++;
      realign_cycle = now;
      after_realign = 1'b1;
    end
    if (rst_n && row_valid) begin
      pos_t pos;
      pos = {row_seq, row_word};
      rows++;
      if (have_prev && !after_realign && pos != prev_pos + 1'b1)
        error($sformatf("row {%0d,%0d} does not follow the last row", row_seq, row_word));
      if (after_realign && row_word != '0) error("first row after a realignment is not word 0");
      after_realign = 1'b0;
      have_prev = 1'b1;
      prev_pos = pos;
      if (parity.valid && $countones(~row_path_valid & (members | parity_mask())) > 1)
        unrec_rows++;
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (row_path_valid[p]) begin
          valid_words[p]++;
          if (!seq_sent[row_seq]) begin
            error($sformatf("path %0d valid at {%0d,%0d}, never sent", p, row_seq, row_word));
            row_errors++;
          end else if (row_data[p] !== tx_data(
                  p, row_seq, int'(row_word), seq_epoch[row_seq]
              )) begin
            error($sformatf(
                  "path %0d word at {%0d,%0d} differs from what was sent", p, row_seq, row_word));
            row_errors++;
          end
        end else begin
          invalid_rows[p]++;
        end
      end
      if (tx_time.exists(pos)) begin
        latency = now - tx_time[pos];
        if (track_latency) begin
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
      end
    end
  end

  // Word positions of the write streams, for the skew readout and margins,
  // and the cycle in which a path wrote the word its watch names
  pos_t word_pos[NUM_PATHS];
  int skew_checks = 0;
  pos_t watch_pos[NUM_PATHS];
  int watch_cycle[NUM_PATHS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!rst_n) word_pos[p] <= '0;
      else if (wr_valid[p]) word_pos[p] <= {wr_seq[p], wr_word[p]} + 1'b1;
      if (rst_n && wr_valid[p] && {wr_seq[p], wr_word[p]} == watch_pos[p]) watch_cycle[p] = now;
    end
  end

  // SKEW of path p is its position behind the most advanced locked path,
  // 0xFFFF when unlocked. Paths share one cadence, so a tolerance of two words
  // covers the sampling phase. A path takes its first value at word 0 of the
  // frame after its lock, so it is checked from two frames after the lock.
  int lock_cycle[NUM_PATHS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PATHS; p++) if (locked[p] && !locked_q[p]) lock_cycle[p] = now;
  end

  task automatic check_skew(input string when);
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (locked[p] && now - lock_cycle[p] < 2 * FRAME_WORDS * rate_den / rate_num) begin
        continue;
      end else if (!locked[p]) begin
        if (skew[p] !== 16'hFFFF)
          error($sformatf("%s: unlocked path %0d reads skew %0d", when, p, skew[p]));
      end else begin
        int behind;
        behind = 0;
        for (int q = 0; q < NUM_PATHS; q++) begin
          pos_t diff;
          diff = word_pos[q] - word_pos[p];
          if (locked[q] && !diff[POS_W-1] && int'(diff) > behind) behind = int'(diff);
        end
        if (behind > 16'hFFFE) behind = 16'hFFFE;
        if (int'(skew[p]) < behind - 2 || int'(skew[p]) > behind + 2)
          error($sformatf("%s: path %0d reads skew %0d, %0d words behind the earliest", when, p,
                          skew[p], behind));
      end
    end
    skew_checks++;
  endtask

  // First row after each realignment and every path's margin to it. The rows
  // and alarms are counted from the first of them on, and the rows also from
  // the last one.
  localparam int unsigned PLACED_KEPT = 4;

  bit   realign_open = 1'b0;
  int   placed_rows = 0;
  pos_t placed_row[PLACED_KEPT];
  int   placed_cycle[PLACED_KEPT];
  int   placed_margin[PLACED_KEPT][NUM_PATHS];
  int   rows_after_last = 0;
  int   rows_after_first = 0;
  int   invalid_after_first[NUM_PATHS];
  int   oor_after_first[NUM_PATHS];

  always @(posedge clk) begin
    if (evt_realign) realign_open = 1'b1;
    if (rst_n && row_valid && realign_open) begin
      realign_open = 1'b0;
      if (placed_rows == 0) begin
        rows_after_first = 0;
        for (int p = 0; p < NUM_PATHS; p++) begin
          invalid_after_first[p] = 0;
          oor_after_first[p] = 0;
        end
      end
      if (placed_rows < PLACED_KEPT) begin
        placed_row[placed_rows]   = {row_seq, row_word};
        placed_cycle[placed_rows] = now;
        for (int p = 0; p < NUM_PATHS; p++) begin
          pos_t diff;
          diff = word_pos[p] - {row_seq, row_word};
          placed_margin[placed_rows][p] = diff[POS_W-1] ? -int'(-diff) : int'(diff);
        end
      end
      placed_rows++;
      rows_after_last = 0;
    end
    if (rst_n && row_valid && placed_rows != 0) begin
      rows_after_first++;
      rows_after_last++;
      for (int p = 0; p < NUM_PATHS; p++) if (!row_path_valid[p]) invalid_after_first[p]++;
    end
    if (placed_rows != 0) for (int p = 0; p < NUM_PATHS; p++) if (evt_oor[p]) oor_after_first[p]++;
  end

  // Margin of a path to the row that leaves, in words
  function automatic int row_margin(input int path);
    pos_t diff;
    diff = word_pos[path] - {row_seq, row_word};
    return diff[POS_W-1] ? -int'(-diff) : int'(diff);
  endfunction

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------
  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  task automatic expect_true(input bit condition, input string reason);
    if (!condition) error(reason);
  endtask

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic frames(input real count);
    cycles(int'(count * FRAME_WORDS * rate_den / rate_num));
  endtask

  task automatic clear_counts();
    for (int p = 0; p < NUM_PATHS; p++) begin
      valid_words[p]  = 0;
      invalid_rows[p] = 0;
      oor_events[p]   = 0;
    end
    rows = 0;
    unrec_rows = 0;
  endtask

  task automatic wait_aligned(input int limit_frames);
    int start;
    start = now;
    while (!aligned) begin
      @(posedge clk);
      if (now - start > limit_frames * FRAME_WORDS * rate_den / rate_num)
        fail($sformatf("not aligned within %0d frames", limit_frames));
    end
    @(posedge clk);
  endtask

  // Every line down at once, long enough for loss of signal, then back
  task automatic outage(input logic [NUM_PATHS-1:0] paths, input logic [NUM_PATHS-1:0] restore);
    bit busy;
    for (int p = 0; p < NUM_PATHS; p++) if (paths[p]) line_up[p] = 1'b0;
    do begin
      busy = 1'b0;
      for (int p = 0; p < NUM_PATHS; p++) if (paths[p] && ring_count(p) > 0) busy = 1'b1;
      @(posedge clk);
    end while (busy);
    cycles(int'(cfg.los_cycles) + 16);
    for (int p = 0; p < NUM_PATHS; p++) if (paths[p] && restore[p]) line_up[p] = 1'b1;
  endtask

  task automatic line_down(input int path);
    line_up[path] = 1'b0;
  endtask

  // An outage always lasts past the loss-of-signal time, because the line
  // never drops words without losing the signal.
  task automatic line_restore(input int path, input int new_delay);
    while (ring_count(path) > 0) @(posedge clk);
    cycles(int'(cfg.los_cycles) + 16);
    delay[path]   = new_delay;
    line_up[path] = 1'b1;
  endtask

  task automatic realign_command();
    @(posedge clk);
    cmd.realign <= 1'b1;
    @(posedge clk);
    cmd.realign <= 1'b0;
  endtask

  task automatic reset_receive();
    rst_n <= 1'b0;
    cycles(2);
    rst_n <= 1'b1;
    have_prev = 1'b0;
  endtask

  function automatic logic [NUM_PATHS-1:0] parity_mask();
    logic [NUM_PATHS-1:0] mask;
    mask = '0;
    if (parity.valid) mask[parity.idx] = 1'b1;
    return mask;
  endfunction

  function automatic int guard_used();
    return (cfg.guard_words < 2) ? 2 : int'(cfg.guard_words);
  endfunction

  // Largest skew between paths that keeps every path in the window, the guard
  // on each side
  function automatic int skew_limit();
    return DESKEW_WORDS - 2 * guard_used();
  endfunction

  task automatic start(input logic [NUM_PATHS-1:0] enables);
    cfg.rx_path_enable = '0;
    cfg.rx_path_enable[NUM_PATHS-1:0] = enables;
    cycles(4);
    rst_n <= 1'b1;
    tx_on = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------
  `include "deskew_scenarios.svh"

  initial begin
    cfg = '0;
    cmd = '0;
    cfg.guard_words = 8'd16;
    cfg.slew_rows = 8'd16;
    cfg.align_timeout = 8'd16;
    cfg.los_cycles = 10'd64;
    if (DESKEW_WORDS <= 64) cfg.guard_words = 8'd4;
    members = '0;
    parity = '0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      delay[p] = 10;
      line_up[p] = 1'b1;
      ring_head[p] = 0;
      ring_tail[p] = 0;
      quiet_until[p] = 0;
      slow_line[p] = 1'b0;
      stall_armed[p] = 1'b0;
      watch_pos[p] = '1;
      watch_cycle[p] = -1;
      for (int g = 0; g < GAPS; g++) begin
        pause_armed[p][g] = 1'b0;
        gap_set[p][g] = 1'b0;
        confirm_time[p][g] = -1;
      end
      gap_bad[p] = 0;
      old_valid[p] = 0;
      old_invalid[p] = 0;
      early_invalid[p] = 0;
      late_valid[p] = 0;
      valid_words[p] = 0;
      invalid_rows[p] = 0;
      oor_events[p] = 0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "deskew_random";
    run_scenario(test_name);
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

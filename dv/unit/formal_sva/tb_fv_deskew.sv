// Deskew proof harness run as concurrent SVA, with random skews and cadences
module tb_fv_deskew #(
    parameter int unsigned NUM_PATHS    = 2,
    parameter int unsigned FRAME_WORDS  = 16,
    parameter int unsigned DESKEW_WORDS = 32,
    parameter int unsigned GUARD        = 2,
    parameter bit          FREE_GAPS    = 1'b0
);
  import bl_pkg::*;

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned POS_W = SEQ_W + WORD_W;
  localparam int signed SKEW_WINDOW = DESKEW_WORDS - 2 * GUARD;

  logic                            clk;
  logic                            rst_n;
  logic [NUM_PATHS-1:0][POS_W-1:0] start_pos;
  logic                            fixed;
  logic [          3:0]            lat_words;
  logic [NUM_PATHS-1:0]            wr_valid;
  logic [NUM_PATHS-1:0]            locked;
  logic [NUM_PATHS-1:0]            gap;
  logic [NUM_PATHS-1:0]            confirm;
  logic                            realign_req;

  bl_fv_deskew #(
      .NUM_PATHS   (NUM_PATHS),
      .FRAME_WORDS (FRAME_WORDS),
      .DESKEW_WORDS(DESKEW_WORDS),
      .GUARD       (GUARD),
      .FREE_GAPS   (FREE_GAPS)
  ) u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start_pos  (start_pos),
      .i_fixed      (fixed),
      .i_lat_words  (lat_words),
      .i_wr_valid   (wr_valid),
      .i_locked     (locked),
      .i_gap        (gap),
      .i_confirm    (confirm),
      .i_realign_req(realign_req)
  );

  string                            test_name;
  int unsigned                      run_cycles;
  int unsigned                      cycle;
  int unsigned                      rows_all_valid;
  int unsigned                      watchdog_cycles;
  int unsigned                      valid_percent;
  int                               skew;
  int                               skew_max;
  int unsigned                      realign_every;
  int unsigned                      gap_permille;
  int unsigned                      lock_cycle      [NUM_PATHS];
  string                            expect_mode;
  int unsigned                      rows_aligned;
  int unsigned                      rows_short;
  int unsigned                      flag_errors;
  int                               diff_min;
  int                               diff_max;
  logic        [2:0][NUM_PATHS-1:0] in_window_d;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) fail($sformatf("watchdog after %0d cycles", cycle));
    if (rst_n && u_harness.row_valid && (u_harness.row_path_valid == '1)) begin
      rows_all_valid <= rows_all_valid + 1;
    end
  end

  // Rows after alignment. A word's valid flag and o_in_window come from the
  // same window check at the read request, which shows on o_in_window two
  // cycles before the low word of the row leaves and three before the high.
  always @(posedge clk) begin
    logic [NUM_PATHS-1:0] flagged;
    in_window_d <= {in_window_d[1:0], u_harness.in_window};
    flagged = u_harness.second ? in_window_d[1] : in_window_d[2];
    if (rst_n && u_harness.row_valid && u_harness.aligned) begin
      rows_aligned <= rows_aligned + 1;
      if (u_harness.row_path_valid != '1) begin
        rows_short <= rows_short + 1;
        if (expect_mode == "all" && rows_short < 4) begin
          $display("row %0h at cycle %0d: path valid %b", u_harness.row_pos, cycle,
                   u_harness.row_path_valid);
        end
      end
      if (u_harness.row_path_valid != flagged) begin
        flag_errors <= flag_errors + 1;
        if (expect_mode == "flagged" && flag_errors < 4) begin
          $display("row %0h at cycle %0d: path valid %b, in window %b", u_harness.row_pos, cycle,
                   u_harness.row_path_valid, flagged);
        end
      end
    end
  end

  // Distance of the two writers as it moves with the cadence
  always @(posedge clk) begin
    if (rst_n && (locked == '1)) begin
      int diff;
      diff = int'($signed(POS_W'(u_harness.pos_r[0] - u_harness.pos_r[1])));
      if (diff < diff_min) diff_min <= diff;
      if (diff > diff_max) diff_max <= diff;
    end
  end

  // Pause flags at random, and three word 0s in four confirmed
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      gap[p]     <= rst_n && ($urandom_range(999) < gap_permille);
      confirm[p] <= rst_n && ($urandom_range(3) != 0);
    end
  end

  // Realignment requests from the merge, one every realign_every cycles
  always @(posedge clk) begin
    if (!rst_n) realign_req <= 1'b0;
    else realign_req <= (realign_every != 0) && (cycle % realign_every == realign_every - 1);
  end

  // Writers keep their skew inside the range: path 1 trails path 0 by the skew
  // drawn at reset, give or take the cadence jitter.
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= '0;
      locked   <= '0;
    end else begin
      logic [NUM_PATHS-1:0] want;
      int                   diff;
      for (int p = 0; p < NUM_PATHS; p++) begin
        want[p] = ($urandom_range(99) < valid_percent);
        if (cycle >= lock_cycle[p]) locked[p] <= 1'b1;
      end
      // The writes of this cycle land a cycle after those already issued
      diff = int'($signed(POS_W'(u_harness.pos_r[0] - u_harness.pos_r[1]))) + int'(wr_valid[0]) -
          int'(wr_valid[1]) + int'(want[0]) - int'(want[1]);
      if (diff > skew_max || diff - skew > 2) want[0] = 1'b0;
      if (diff < -skew_max || skew - diff > 2) want[1] = 1'b0;
      wr_valid <= want;
    end
  end

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "formal_sva_deskew";
    if (!$value$plusargs("expect=%s", expect_mode)) expect_mode = "some";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 95;
    if (!$value$plusargs("fixed=%d", fixed)) fixed = 1'b0;
    if (!$value$plusargs("realign_every=%d", realign_every)) realign_every = 0;
    if (!$value$plusargs("gaps=%d", gap_permille)) gap_permille = 0;
    if (!$value$plusargs("skew_max=%d", skew_max)) skew_max = SKEW_WINDOW - 6;
    if (!$value$plusargs("skew=%d", skew)) skew = $urandom_range(2 * skew_max) - skew_max;
    watchdog_cycles = run_cycles + 1000;
    cycle           = 0;
    rows_all_valid  = 0;
    rows_aligned    = 0;
    rows_short      = 0;
    flag_errors     = 0;
    diff_min        = 1 << 30;
    diff_max        = -(1 << 30);
    in_window_d     = '0;
    if (!$value$plusargs("lat_words=%d", lat_words)) lat_words = 4'($urandom_range(15));
    start_pos[0] = POS_W'($urandom);
    start_pos[1] = start_pos[0] - POS_W'(skew);
    for (int p = 0; p < NUM_PATHS; p++) lock_cycle[p] = $urandom_range(4 * FRAME_WORDS);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (cycle >= run_cycles);
    if (u_harness.sva_errors != 0) fail($sformatf("%0d assertion failures", u_harness.sva_errors));
    $display("skew %0d words, moving from %0d to %0d, guard %0d", skew, diff_min, diff_max, GUARD);
    $display(
        "%0d rows after alignment, %0d with a path invalid, %0d with a valid flag unlike o_in_window",
        rows_aligned, rows_short, flag_errors);
    if (expect_mode == "all") begin
      // Inside the accepted skew: every word of every row is valid
      if (rows_aligned < run_cycles / 4) fail($sformatf("only %0d rows", rows_aligned));
      if (rows_short != 0) fail($sformatf("%0d rows with a path invalid", rows_short));
    end else if (expect_mode == "flagged") begin
      // Past it: words may be invalid, but never without the window flag
      if (rows_aligned < run_cycles / 4) fail($sformatf("only %0d rows", rows_aligned));
      if (flag_errors != 0) fail($sformatf("%0d rows flagged unlike their words", flag_errors));
    end else if (rows_all_valid < run_cycles / 4) begin
      fail($sformatf("only %0d rows with every path valid at skew %0d", rows_all_valid, skew));
    end
    $display("skew %0d words, %0d rows with every path valid", skew, rows_all_valid);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

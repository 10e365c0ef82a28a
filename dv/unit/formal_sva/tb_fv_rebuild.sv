// Rebuild miter run as concurrent SVA, with random rows, JCs and erasures
module tb_fv_rebuild #(
    parameter int unsigned NUM_PATHS   = 4,
    parameter int unsigned FRAME_WORDS = 16
);
  import bl_pkg::*;

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned POS_W = SEQ_W + WORD_W;
  localparam int unsigned PAY_ROWS = FRAME_WORDS - OH_WORDS;

  logic                               clk;
  logic                               rst_n;
  logic                               row_valid;
  logic                               jump;
  logic [    POS_W-1:0]               jump_pos;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] data;
  jc_t                                jc;
  logic [NUM_PATHS-1:0]               erase;

  bl_fv_rebuild #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_harness (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_row_valid(row_valid),
      .i_jump     (jump),
      .i_jump_pos (jump_pos),
      .i_data     (data),
      .i_jc       (jc),
      .i_erase    (erase)
  );

  string       test_name;
  int unsigned run_cycles;
  int unsigned cycle;
  int unsigned valid_percent;
  int unsigned erase_percent;
  int unsigned parity_percent;
  int unsigned jump_per_mille;
  int unsigned min_rebuilt;
  bit          hold_jc;
  jc_t         held_jc;
  int unsigned rows_out;
  int unsigned rows_marked;
  int unsigned rebuilt_at     [NUM_PATHS];
  int unsigned rebuilt_total;
  string       by_index;
  int unsigned erased_rows;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  // Any legal JC: a non-empty mask, Cm within the payload, and with parity on a path
  // outside the mask
  function automatic jc_t random_jc();
    jc_t         value;
    int unsigned members;
    value = '0;
    if ($urandom_range(99) < parity_percent) begin
      value.par.valid = 1'b1;
      value.par.idx   = PATH_IDX_W'($urandom_range(NUM_PATHS - 1));
    end
    do begin
      value.mask = MAX_PATHS'($urandom_range((1 << NUM_PATHS) - 1));
      if (value.par.valid) value.mask[value.par.idx] = 1'b0;
    end while (value.mask == '0);
    members  = $countones(value.mask);
    value.cm = CM_W'($urandom_range(members * PAY_ROWS));
    return value;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stimulus on the falling edge, from the harness state of the last rising edge
  always @(negedge clk) begin
    logic        [ POS_W-1:0] pos;
    logic        [WORD_W-1:0] word;
    int unsigned              path;
    if (rst_n) begin
      row_valid = ($urandom_range(99) < valid_percent);
      jump      = ($urandom_range(999) < jump_per_mille);
      jump_pos  = POS_W'($urandom);
      for (int p = 0; p < NUM_PATHS; p++) data[p] = {$urandom, $urandom, $urandom, $urandom};
      jc = hold_jc ? held_jc : random_jc();
      pos = jump ? jump_pos : u_harness.pos_r;
      word = pos[WORD_W-1:0];

      erase = '0;
      if (row_valid && $urandom_range(99) < erase_percent) begin
        path = $urandom_range(NUM_PATHS - 1);
        if (word == WORD_W'(1)) begin
          erase[path] = 1'b1;
        end else if (word == '0) begin
          if (u_harness.jc_next_r.par.valid) erase[path] = 1'b1;
        end else if (u_harness.jc_cur_r.par.valid) begin
          erase = (u_harness.erased_row0_r != '0) ? u_harness.erased_row0_r : NUM_PATHS'(1 << path);
        end
      end
      if (row_valid && word >= WORD_W'(OH_WORDS) && erase != '0) erased_rows++;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > run_cycles + 1000) fail($sformatf("watchdog after %0d cycles", cycle));
    if (rst_n && u_harness.pay_valid[0]) begin
      rows_out <= rows_out + 1;
      if (u_harness.pay_err[0] != '0) rows_marked <= rows_marked + 1;
    end
    if (rst_n && u_harness.evt_rebuilt[1] != '0) begin
      rebuilt_total <= rebuilt_total + 1;
      rebuilt_at[u_harness.pay_jc[1].par.idx] <= rebuilt_at[u_harness.pay_jc[1].par.idx] + 1;
    end
  end

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "formal_sva_rebuild";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 50000;
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 90;
    if (!$value$plusargs("erase=%d", erase_percent)) erase_percent = 60;
    if (!$value$plusargs("parity=%d", parity_percent)) parity_percent = 85;
    if (!$value$plusargs("jump=%d", jump_per_mille)) jump_per_mille = 2;
    if (!$value$plusargs("min_rebuilt=%d", min_rebuilt)) min_rebuilt = 1000;
    if (!$value$plusargs("hold_jc=%d", hold_jc)) hold_jc = 1'b0;
    cycle         = 0;
    rows_out      = 0;
    rows_marked   = 0;
    rebuilt_total = 0;
    erased_rows   = 0;
    for (int p = 0; p < NUM_PATHS; p++) rebuilt_at[p] = 0;

    // A held JC has three data members and the parity on the fourth path
    held_jc           = '0;
    held_jc.par.valid = 1'b1;
    held_jc.par.idx   = PATH_IDX_W'($urandom_range(NUM_PATHS - 1));
    held_jc.mask      = MAX_PATHS'(((1 << NUM_PATHS) - 1) & ~(1 << held_jc.par.idx));
    held_jc.cm        = CM_W'($urandom_range((NUM_PATHS - 1) * PAY_ROWS));

    row_valid         = 1'b0;
    jump              = 1'b1;
    jump_pos          = POS_W'($urandom);
    data              = '0;
    jc                = hold_jc ? held_jc : random_jc();
    erase             = '0;
    rst_n             = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    wait (cycle >= run_cycles);
    if (u_harness.sva_errors != 0) fail($sformatf("%0d assertion failures", u_harness.sva_errors));
    $display("%0d payload rows merged, %0d with an error flag, %0d payload rows erased", rows_out,
             rows_marked, erased_rows);
    by_index = "";
    for (int p = 0; p < NUM_PATHS; p++) by_index = {by_index, $sformatf(" %0d", rebuilt_at[p])};
    $display("%0d words rebuilt, by parity index:%s", rebuilt_total, by_index);
    if (rows_out < run_cycles / 2) fail($sformatf("only %0d payload rows merged", rows_out));
    if (rebuilt_total < min_rebuilt) fail($sformatf("only %0d words rebuilt", rebuilt_total));
    if (!hold_jc) begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (rebuilt_at[p] == 0) fail($sformatf("no word rebuilt with the parity on path %0d", p));
      end
    end
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

// Mapper and mapper-to-demapper proof harnesses run as concurrent SVA
module tb_fv_map #(
    parameter int unsigned NUM_PATHS   = 2,
    parameter int unsigned FRAME_WORDS = 16,
    parameter bit          WITH_DEMAP  = 1'b0
);
  import bl_pkg::*;

  localparam int unsigned ROWS = FRAME_WORDS - OH_WORDS;

  logic                        clk;
  logic                        rst_n;
  logic                        cont_valid;
  logic                        jc_load;
  logic        [     CM_W-1:0] jc_cm;
  logic        [MAX_PATHS-1:0] jc_mask;
  logic                        row_ready;
  logic                        rd_en;
  logic        [          9:0] track;

  string                       test_name;
  int unsigned                 frames;
  int unsigned                 cycle;
  int unsigned                 frames_done;
  int unsigned                 checks;
  int unsigned                 env_errors;
  int unsigned                 watchdog_cycles;

  // Harness under test
  logic                        frame_done;
  logic                        check_event;
  logic        [          2:0] jc_unstarted;
  logic        [         15:0] gmp_fill;
  logic                        map_underflow;
  logic                        map_overflow;
  logic                        demap_overflow;
  int unsigned                 sva_errors;

  if (WITH_DEMAP) begin : g_demap
    bl_fv_map_demap #(
        .NUM_PATHS  (NUM_PATHS),
        .FRAME_WORDS(FRAME_WORDS)
    ) u_harness (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_cont_valid(cont_valid),
        .i_jc_load   (jc_load),
        .i_jc_cm     (jc_cm),
        .i_jc_mask   (jc_mask),
        .i_row_ready (row_ready),
        .i_rd_en     (rd_en),
        .i_track     (track)
    );

    assign frame_done     = u_harness.frame_done;
    assign check_event    = u_harness.beat_valid;
    assign jc_unstarted   = u_harness.jc_unstarted_r;
    assign gmp_fill       = u_harness.gmp_fill;
    assign map_underflow  = u_harness.evt_underflow;
    assign map_overflow   = u_harness.evt_overflow;
    assign demap_overflow = u_harness.demap_overflow;
    assign sva_errors     = u_harness.sva_errors;
  end else begin : g_map
    bl_fv_gmp_map #(
        .NUM_PATHS  (NUM_PATHS),
        .FRAME_WORDS(FRAME_WORDS)
    ) u_harness (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_cont_valid(cont_valid),
        .i_jc_load   (jc_load),
        .i_jc_cm     (jc_cm),
        .i_jc_mask   (jc_mask),
        .i_row_ready (row_ready),
        .i_track     (track)
    );

    assign frame_done     = u_harness.frame_done;
    assign check_event    = u_harness.row_take;
    assign jc_unstarted   = u_harness.jc_unstarted_r;
    assign gmp_fill       = u_harness.gmp_fill;
    assign map_underflow  = u_harness.evt_underflow;
    assign map_overflow   = u_harness.evt_overflow;
    assign demap_overflow = 1'b0;
    assign sva_errors     = u_harness.sva_errors;
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog and bookkeeping
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) fail($sformatf("watchdog after %0d cycles", cycle));
    if (rst_n) begin
      if (frame_done) frames_done <= frames_done + 1;
      if (check_event) checks <= checks + 1;
      if (map_underflow || map_overflow || demap_overflow) env_errors <= env_errors + 1;
    end
  end

  // Stimulus: the first JC carries Cm 0 so that the buffer fills behind it,
  // and the container stops short of overflowing the GMP buffer.
  int unsigned jc_number;

  function automatic jc_t pick_jc();
    jc_t         jc;
    int unsigned members;
    int unsigned p;
    int unsigned choice;
    jc      = '0;
    jc.mask = MAX_PATHS'($urandom_range((1 << NUM_PATHS) - 1));
    members = 0;
    for (int i = 0; i < NUM_PATHS; i++) members += jc.mask[i];
    p = ROWS * members;
    choice = $urandom_range(5);
    case (choice)
      0: jc.cm = '0;
      1: jc.cm = CM_W'(p);
      default: jc.cm = CM_W'($urandom_range(p));
    endcase
    if (jc_number == 0) jc.cm = '0;
    jc_number++;
    return jc;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cont_valid <= 1'b0;
      jc_load    <= 1'b0;
      row_ready  <= 1'b0;
      rd_en      <= 1'b0;
    end else begin
      cont_valid <= ($urandom_range(99) < 85) && (gmp_fill < 16'd400);
      row_ready  <= ($urandom_range(99) < 80);
      rd_en      <= ($urandom_range(99) < 50);
      jc_load    <= 1'b0;
      if (!jc_load && jc_unstarted < 3'd2 && $urandom_range(3) != 0) begin
        jc_t jc;
        jc = pick_jc();
        jc_cm   <= jc.cm;
        jc_mask <= jc.mask;
        jc_load <= 1'b1;
      end
    end
  end

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "formal_sva_map";
    if (!$value$plusargs("frames=%d", frames)) frames = 400;
    watchdog_cycles = frames * FRAME_WORDS * 8 + 1000;
    cycle           = 0;
    frames_done     = 0;
    checks          = 0;
    env_errors      = 0;
    jc_number       = 0;
    jc_cm           = '0;
    jc_mask         = '0;
    track           = 10'($urandom_range(255));
    rst_n           = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (frames_done >= frames);
    repeat (4 * FRAME_WORDS) @(posedge clk);

    if (sva_errors != 0) fail($sformatf("%0d assertion failures", sva_errors));
    if (env_errors != 0) fail($sformatf("%0d buffer overflow or underflow events", env_errors));
    if (checks < (WITH_DEMAP ? frames / 4 : frames))
      fail($sformatf("only %0d checked transfers", checks));
    $display("checked %0d transfers over %0d frames", checks, frames_done);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

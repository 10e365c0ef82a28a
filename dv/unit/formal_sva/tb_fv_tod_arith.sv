// Arithmetic harness run as concurrent SVA, with random jobs at the proof's widths
module tb_fv_tod_arith;
  import bl_pkg::*;

  localparam int unsigned SEC_W = 5;
  localparam int unsigned NS_W = 4;
  localparam int unsigned FRAC_W = 2;
  localparam int unsigned MEAS_W = 9;
  localparam int unsigned ASYM_W = 4;
  localparam int unsigned TIME_W = SEC_W + NS_W + FRAC_W;

  logic                     clk;
  logic                     rst_n;
  logic                     start_meas;
  logic                     start_sample;
  logic        [TIME_W-1:0] later;
  logic        [TIME_W-1:0] earlier;
  logic signed [MEAS_W-1:0] fwd;
  logic signed [MEAS_W-1:0] rev;
  logic signed [ASYM_W-1:0] asym;

  bl_fv_tod_arith u_harness (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start_meas  (start_meas),
      .i_start_sample(start_sample),
      .i_later       (later),
      .i_earlier     (earlier),
      .i_fwd         (fwd),
      .i_rev         (rev),
      .i_asym        (asym)
  );

  string       test_name;
  int unsigned run_cycles;
  int unsigned meas_done;
  int unsigned sample_done;
  int unsigned saturated;
  int unsigned resets;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Inputs change only while the unit is idle, as the proof assumes
  always @(negedge clk) begin
    start_meas   <= 1'b0;
    start_sample <= 1'b0;
    if (rst_n && !u_harness.busy && $urandom_range(3) == 0) begin
      later   <= TIME_W'($urandom);
      earlier <= TIME_W'($urandom);
      fwd     <= MEAS_W'($urandom);
      rev     <= MEAS_W'($urandom);
      asym    <= ASYM_W'($urandom);
      if ($urandom_range(1)) start_meas <= 1'b1;
      else start_sample <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_harness.done && u_harness.job_r) begin
      if (u_harness.job_sample_r) sample_done++;
      else meas_done++;
      if (!u_harness.job_sample_r && u_harness.ovr) saturated++;
    end
  end

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tb_fv_tod_arith";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 40000;
    rst_n        = 1'b0;
    start_meas   = 1'b0;
    start_sample = 1'b0;
    later        = '0;
    earlier      = '0;
    fwd          = '0;
    rev          = '0;
    asym         = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < run_cycles; cycle++) begin
      @(posedge clk);
      // An occasional reset lands in the middle of a job
      if ($urandom_range(4999) == 0) begin
        rst_n <= 1'b0;
        resets++;
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    $display("%s: %0d measurements (%0d saturated), %0d samples, %0d resets", test_name, meas_done,
             saturated, sample_done, resets);
    if (u_harness.sva_errors != 0)
      $display("TEST FAILED: %s: %0d assertion failures", test_name, u_harness.sva_errors);
    else if (meas_done < 200 || sample_done < 200 || saturated < 20)
      $display("TEST FAILED: %s: too few jobs checked", test_name);
    else $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

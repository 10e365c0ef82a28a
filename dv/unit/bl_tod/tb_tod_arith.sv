// Serial time-of-day arithmetic against the formulas on wide integers
module tb_tod_arith;
  import bl_pkg::*;

  parameter int unsigned SEC_W = TOD_SEC_W;
  parameter int unsigned NS_W = TOD_NS_W;
  parameter int unsigned FRAC_W = TOD_FRAC_W;
  parameter int unsigned NS_PER_SEC = TOD_NS_PER_SEC;
  parameter int unsigned SEC_RANGE_BITS = 16;
  parameter int unsigned MEAS_W = TOD_MEAS_W;
  parameter int unsigned ASYM_W = TOD_ASYM_W;
  parameter int unsigned DIGIT_W = 32;

  localparam int unsigned TIME_W = SEC_W + NS_W + FRAC_W;
  localparam int unsigned OFFSET_W = MEAS_W + 1;
  localparam int unsigned BIG_W = 160;

  typedef logic signed [BIG_W-1:0] big_t;

  logic                       clk;
  logic                       rst_n;
  logic                       start_meas;
  logic                       start_sample;
  logic        [  TIME_W-1:0] later;
  logic        [  TIME_W-1:0] earlier;
  logic signed [  MEAS_W-1:0] fwd;
  logic signed [  MEAS_W-1:0] rev;
  logic signed [  ASYM_W-1:0] asym;
  logic                       busy;
  logic                       done;
  logic signed [  MEAS_W-1:0] meas;
  logic                       ovr;
  logic signed [OFFSET_W-1:0] offset;
  logic signed [  MEAS_W-1:0] delay;

  bl_tod_arith #(
      .SEC_W         (SEC_W),
      .NS_W          (NS_W),
      .FRAC_W        (FRAC_W),
      .NS_PER_SEC    (NS_PER_SEC),
      .SEC_RANGE_BITS(SEC_RANGE_BITS),
      .MEAS_W        (MEAS_W),
      .ASYM_W        (ASYM_W),
      .DIGIT_W       (DIGIT_W)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start_meas  (start_meas),
      .i_start_sample(start_sample),
      .i_later       (later),
      .i_earlier     (earlier),
      .i_fwd         (fwd),
      .i_rev         (rev),
      .i_asym        (asym),
      .o_busy        (busy),
      .o_done        (done),
      .o_meas        (meas),
      .o_ovr         (ovr),
      .o_offset      (offset),
      .o_delay       (delay)
  );

  string       test_name;
  int unsigned jobs;
  int unsigned errors;
  int unsigned meas_jobs;
  int unsigned sample_jobs;
  int unsigned saturated_pos;
  int unsigned saturated_neg;
  int unsigned at_edge;
  int unsigned longest;
  string       first_error;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic error(input string text);
    errors++;
    if (first_error == "") first_error = text;
    $display("ERROR: %s", text);
  endtask

  // Expected values
  function automatic big_t sat_value();
    return (big_t'(1) <<< (MEAS_W - 1)) - 1;
  endfunction

  function automatic void expect_meas(input logic [TIME_W-1:0] t_later,
                                      input logic [TIME_W-1:0] t_earlier, output big_t m,
                                      output logic out_of_range);
    big_t ds, dns, df, range;
    ds = big_t'(t_later[TIME_W-1-:SEC_W]) - big_t'(t_earlier[TIME_W-1-:SEC_W]);
    dns = big_t'(t_later[FRAC_W+:NS_W]) - big_t'(t_earlier[FRAC_W+:NS_W]);
    df = big_t'(t_later[FRAC_W-1:0]) - big_t'(t_earlier[FRAC_W-1:0]);
    range = big_t'(1) <<< SEC_RANGE_BITS;
    out_of_range = ds > range || ds < -range;
    if (ds > range) m = sat_value();
    else if (ds < -range) m = -sat_value();
    else m = (ds * big_t'(NS_PER_SEC) + dns) * (big_t'(1) <<< FRAC_W) + df;
  endfunction

  // Halving rounds toward minus infinity
  function automatic big_t half(input big_t value);
    big_t quotient;
    quotient = value / 2;
    if (value < 0 && value % 2 != 0) quotient -= 1;
    return quotient;
  endfunction

  // Stimulus
  function automatic logic [TIME_W-1:0] make_time(input big_t sec, input big_t ns,
                                                  input big_t frac);
    logic [ SEC_W-1:0] s;
    logic [  NS_W-1:0] n;
    logic [FRAC_W-1:0] f;
    s = SEC_W'(sec);
    n = NS_W'(ns);
    f = FRAC_W'(frac);
    return {s, n, f};
  endfunction

  function automatic big_t random_below(input big_t limit);
    big_t value;
    value = big_t'({$urandom, $urandom, $urandom, $urandom});
    if (value < 0) value = -value;
    return value % limit;
  endfunction

  function automatic big_t sec_max();
    return (big_t'(1) <<< SEC_W) - 1;
  endfunction

  task automatic run_meas(input logic [TIME_W-1:0] t_later, input logic [TIME_W-1:0] t_earlier,
                          input string label);
    big_t m_expected;
    logic ovr_expected;
    int unsigned cycles;
    expect_meas(t_later, t_earlier, m_expected, ovr_expected);
    @(negedge clk);
    later      = t_later;
    earlier    = t_earlier;
    start_meas = 1'b1;
    @(negedge clk);
    start_meas = 1'b0;
    cycles     = 1;
    while (!done) begin
      @(negedge clk);
      cycles++;
      if (cycles > TOD_SAMPLE_LATENCY_MAX) begin
        error($sformatf("%s: measurement did not end", label));
        return;
      end
    end
    if (cycles > longest) longest = cycles;
    if (big_t'(meas) != m_expected || ovr != ovr_expected)
      error($sformatf(
            "%s: later %h earlier %h: m %0d ovr %0b, expected %0d ovr %0b",
            label,
            t_later,
            t_earlier,
            meas,
            ovr,
            m_expected,
            ovr_expected
            ));
    meas_jobs++;
    if (ovr_expected && m_expected > 0) saturated_pos++;
    if (ovr_expected && m_expected < 0) saturated_neg++;
    jobs++;
  endtask

  task automatic run_sample(input big_t m_fwd, input big_t m_rev, input big_t a,
                            input string label);
    big_t offset_expected, delay_expected;
    int unsigned cycles;
    offset_expected = half(m_fwd - m_rev - a);
    delay_expected  = half(m_fwd + m_rev);
    @(negedge clk);
    fwd          = MEAS_W'(m_fwd);
    rev          = MEAS_W'(m_rev);
    asym         = ASYM_W'(a);
    start_sample = 1'b1;
    @(negedge clk);
    start_sample = 1'b0;
    cycles       = 1;
    while (!done) begin
      @(negedge clk);
      cycles++;
      if (cycles > TOD_SAMPLE_LATENCY_MAX) begin
        error($sformatf("%s: sample did not end", label));
        return;
      end
    end
    if (cycles > longest) longest = cycles;
    if (big_t'(offset) != offset_expected || big_t'(delay) != delay_expected)
      error($sformatf(
            "%s: fwd %0d rev %0d asym %0d: offset %0d delay %0d, expected %0d %0d",
            label,
            m_fwd,
            m_rev,
            a,
            offset,
            delay,
            offset_expected,
            delay_expected
            ));
    sample_jobs++;
    jobs++;
  endtask

  // Random measurements: near each other, across the range edge and anywhere
  task automatic random_meas(input int unsigned count);
    big_t range, s1, s2, ns1, ns2, f1, f2;
    range = big_t'(1) <<< SEC_RANGE_BITS;
    for (int unsigned i = 0; i < count; i++) begin
      s1  = random_below(sec_max() + 1);
      ns1 = random_below(big_t'(NS_PER_SEC));
      ns2 = random_below(big_t'(NS_PER_SEC));
      f1  = random_below(big_t'(1) <<< FRAC_W);
      f2  = random_below(big_t'(1) <<< FRAC_W);
      unique case ($urandom_range(
          3
      ))
        0: s2 = s1 + random_below(3) - 1;
        1: s2 = s1 + ($urandom_range(1) ? range : -range) + random_below(3) - 1;
        2: s2 = s1 + random_below(2 * range + 1) - range;
        default: s2 = random_below(sec_max() + 1);
      endcase
      if (s2 < 0 || s2 > sec_max()) s2 = s1;
      if (s2 - s1 == range || s1 - s2 == range) at_edge++;
      run_meas(make_time(s2, ns2, f2), make_time(s1, ns1, f1), "random");
      if ($urandom_range(7) == 0) repeat ($urandom_range(5)) @(negedge clk);
    end
  endtask

  task automatic random_sample(input int unsigned count);
    big_t sat, m_fwd, m_rev, a, a_max;
    sat   = sat_value();
    a_max = big_t'(1) <<< (ASYM_W - 1);
    for (int unsigned i = 0; i < count; i++) begin
      unique case ($urandom_range(
          3
      ))
        0: begin
          m_fwd = ($urandom_range(1) ? sat : -sat);
          m_rev = ($urandom_range(1) ? sat : -sat);
        end
        1: begin
          m_fwd = random_below(big_t'(1) <<< (MEAS_W > 42 ? 40 : MEAS_W - 2));
          m_rev = random_below(big_t'(1) <<< (MEAS_W > 42 ? 40 : MEAS_W - 2));
        end
        default: begin
          m_fwd = random_below(2 * sat + 1) - sat;
          m_rev = random_below(2 * sat + 1) - sat;
        end
      endcase
      a = random_below(2 * a_max) - a_max;
      if ($urandom_range(7) == 0) a = ($urandom_range(1) ? a_max - 1 : -a_max);
      // The most negative number also fits the port and must not wrap
      if ($urandom_range(15) == 0) m_fwd = -(big_t'(1) <<< (MEAS_W - 1));
      run_sample(m_fwd, m_rev, a, "random");
    end
  endtask

  // Directed cases at the product's widths: the worked examples and the range edge
  task automatic directed();
    big_t range, sat, t, top;
    range = big_t'(1) <<< SEC_RANGE_BITS;
    sat   = sat_value();
    top   = sec_max();

    if (NS_PER_SEC == TOD_NS_PER_SEC && FRAC_W == 16) begin
      // t1 = 1,000 s 999,950,000 ns, arrival 1,001 s 51,504 ns: m = 101,504 ns
      run_meas(make_time(1001, 51_504, 0), make_time(1000, 999_950_000, 0), "example m");
      if (meas != 63'sd6_652_166_144) error("example m is not 6,652,166,144 LSB");
      // m_AB = 101,504 ns, m_BA = 98,500 ns, asymmetry 4 ns
      run_sample(64'sd6_652_166_144, 64'sd6_455_296_000, 64'sd262_144, "example sample");
      if (offset != 64'sd98_304_000 || delay != 63'sd6_553_731_072)
        error("example sample is not 98,304,000 and 6,553,731,072 LSB");
    end

    // Seconds differing by exactly the range, one more, and the same backwards
    for (int d = -2; d <= 2; d++) begin
      t = range + d;
      run_meas(make_time(t + 5, NS_PER_SEC - 1, (1 << FRAC_W) - 1), make_time(5, 0, 0), "edge +");
      run_meas(make_time(5, 0, 0), make_time(t + 5, NS_PER_SEC - 1, (1 << FRAC_W) - 1), "edge -");
      run_meas(make_time(t + 5, 0, 0), make_time(5, NS_PER_SEC - 1, (1 << FRAC_W) - 1),
               "edge + borrow");
      run_meas(make_time(5, NS_PER_SEC - 1, (1 << FRAC_W) - 1), make_time(t + 5, 0, 0),
               "edge - borrow");
    end

    // The ends of the seconds field
    run_meas(make_time(top, NS_PER_SEC - 1, 0), make_time(0, 0, 0), "far future");
    run_meas(make_time(0, 0, 0), make_time(top, NS_PER_SEC - 1, 0), "far past");
    run_meas(make_time(top, 0, 0), make_time(top, 0, 0), "equal");
    run_meas(make_time(0, 0, 1), make_time(0, 0, 0), "one LSB");
    run_meas(make_time(0, 0, 0), make_time(0, 0, 1), "minus one LSB");

    // Samples at the extremes
    run_sample(sat, -sat, 0, "sat opposite");
    run_sample(-sat, sat, 0, "sat opposite reverse");
    run_sample(sat, -sat, -(big_t'(1) <<< (ASYM_W - 1)), "sat with asym");
    run_sample(-sat, sat, (big_t'(1) <<< (ASYM_W - 1)) - 1, "sat with asym reverse");
    run_sample(sat, sat, 0, "sat both");
    run_sample(-sat, -sat, 0, "sat both negative");
    run_sample(-3, 0, 0, "round down");
    run_sample(3, 0, 0, "round down positive");
  endtask

  initial begin
    int unsigned count;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tb_tod_arith";
    if (!$value$plusargs("jobs=%d", count)) count = 500;
    start_meas   = 1'b0;
    start_sample = 1'b0;
    later        = '0;
    earlier      = '0;
    fwd          = '0;
    rev          = '0;
    asym         = '0;
    rst_n        = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    directed();
    random_meas(count);
    random_sample(count / 2);

    // A reset in the middle of a job leaves the unit idle
    @(negedge clk);
    later      = make_time(7, 3, 1);
    earlier    = make_time(6, 2, 0);
    start_meas = 1'b1;
    @(negedge clk);
    start_meas = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    if (busy || done) error("busy or done after a reset in mid-job");
    run_meas(make_time(7, 3, 1), make_time(6, 2, 0), "after reset");

    if (saturated_pos == 0 || saturated_neg == 0) error("saturation not reached both ways");
    if (at_edge == 0) error("no random measurement at exactly the range");
    $display("%s: %0d jobs (%0d measurements, %0d samples), %0d and %0d saturated, longest %0d",
             test_name, jobs, meas_jobs, sample_jobs, saturated_pos, saturated_neg, longest);
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s: %s", test_name, first_error);
    $finish;
  end

endmodule

// Time-of-day arithmetic at small widths against the formulas, for free times, measurements
// and asymmetries
module bl_fv_tod_arith
  import bl_pkg::*;
#(
    parameter  int unsigned SEC_W          = 5,
    parameter  int unsigned NS_W           = 4,
    parameter  int unsigned FRAC_W         = 2,
    parameter  int unsigned NS_PER_SEC     = 10,
    parameter  int unsigned SEC_RANGE_BITS = 2,
    parameter  int unsigned MEAS_W         = 9,
    parameter  int unsigned ASYM_W         = 4,
    parameter  int unsigned DIGIT_W        = 4,
    // Longest job in cycles from the start, at these widths
    parameter  int unsigned JOB_MAX        = 36,
    localparam int unsigned TIME_W         = SEC_W + NS_W + FRAC_W,
    localparam int unsigned OFFSET_W       = MEAS_W + 1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_start_meas,
    input logic                     i_start_sample,
    input logic        [TIME_W-1:0] i_later,
    input logic        [TIME_W-1:0] i_earlier,
    input logic signed [MEAS_W-1:0] i_fwd,
    input logic signed [MEAS_W-1:0] i_rev,
    input logic signed [ASYM_W-1:0] i_asym
);

  // Wide enough for every product and sum at the proof's widths
  localparam int unsigned EXP_W = 32;
  localparam logic signed [EXP_W-1:0] RANGE = EXP_W'(1) <<< SEC_RANGE_BITS;
  localparam logic signed [EXP_W-1:0] SAT = (EXP_W'(1) <<< (MEAS_W - 1)) - 1;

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
  ) u_arith (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start_meas  (i_start_meas),
      .i_start_sample(i_start_sample),
      .i_later       (i_later),
      .i_earlier     (i_earlier),
      .i_fwd         (i_fwd),
      .i_rev         (i_rev),
      .i_asym        (i_asym),
      .o_busy        (busy),
      .o_done        (done),
      .o_meas        (meas),
      .o_ovr         (ovr),
      .o_offset      (offset),
      .o_delay       (delay)
  );

  // Formulas
  logic signed [EXP_W-1:0] delta_sec;
  logic signed [EXP_W-1:0] delta_ns;
  logic signed [EXP_W-1:0] delta_frac;
  logic signed [EXP_W-1:0] spec_meas;
  logic                    spec_ovr;
  logic signed [EXP_W-1:0] spec_offset;
  logic signed [EXP_W-1:0] spec_delay;

  assign delta_sec = EXP_W'(i_later[TIME_W-1-:SEC_W]) - EXP_W'(i_earlier[TIME_W-1-:SEC_W]);
  assign delta_ns = EXP_W'(i_later[FRAC_W+:NS_W]) - EXP_W'(i_earlier[FRAC_W+:NS_W]);
  assign delta_frac = EXP_W'(i_later[FRAC_W-1:0]) - EXP_W'(i_earlier[FRAC_W-1:0]);
  assign spec_ovr = delta_sec > RANGE || delta_sec < -RANGE;
  assign spec_meas = delta_sec > RANGE ? SAT : delta_sec < -RANGE ? -SAT :
      (delta_sec * EXP_W'(NS_PER_SEC) + delta_ns) * (EXP_W'(1) <<< FRAC_W) + delta_frac;
  assign spec_offset = (EXP_W'(i_fwd) - EXP_W'(i_rev) - EXP_W'(i_asym)) >>> 1;
  assign spec_delay = (EXP_W'(i_fwd) + EXP_W'(i_rev)) >>> 1;

  // The job in flight and its expected results, from the inputs at its start
  logic                    job_r;
  logic                    job_sample_r;
  logic        [      7:0] job_cycles_r;
  logic signed [EXP_W-1:0] exp_meas_r;
  logic                    exp_ovr_r;
  logic signed [EXP_W-1:0] exp_offset_r;
  logic signed [EXP_W-1:0] exp_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r        <= 1'b0;
      job_sample_r <= 1'b0;
      job_cycles_r <= '0;
    end else if (i_start_meas || i_start_sample) begin
      job_r        <= 1'b1;
      job_sample_r <= i_start_sample;
      job_cycles_r <= 8'd1;
    end else if (done) begin
      job_r <= 1'b0;
    end else if (job_r && job_cycles_r != 8'hFF) begin
      job_cycles_r <= job_cycles_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_meas || i_start_sample) begin
      exp_meas_r   <= spec_meas;
      exp_ovr_r    <= spec_ovr;
      exp_offset_r <= spec_offset;
      exp_delay_r  <= spec_delay;
    end
  end

  // Checks
  logic chk_meas;
  logic chk_sample;
  logic chk_busy;
  logic chk_length;
  logic chk_counters;

  always_comb begin
    chk_meas = !(done && job_r && !job_sample_r) ||
        (EXP_W'(meas) == exp_meas_r && ovr == exp_ovr_r);
    chk_sample = !(done && job_r && job_sample_r) ||
        (EXP_W'(offset) == exp_offset_r && EXP_W'(delay) == exp_delay_r);
    chk_busy = busy == (job_r && !done) && !(done && !job_r);
    chk_length = 32'(job_cycles_r) <= JOB_MAX;
    // Digit and bit counters at rest outside their loops, which the induction needs
    chk_counters = (u_arith.running || u_arith.digit_r == '0) &&
        32'(u_arith.digit_r) < u_arith.WIDE_DIGITS && 32'(u_arith.bit_r) < u_arith.MUL_BITS;
  end

`ifdef FORMAL
  logic fv_init_r = 1'b1;

  always_ff @(posedge i_clk) fv_init_r <= 1'b0;

  // A job starts only while the unit is idle and its inputs hold until it is done
  logic [TIME_W-1:0] later_r;
  logic [TIME_W-1:0] earlier_r;
  logic [MEAS_W-1:0] fwd_r;
  logic [MEAS_W-1:0] rev_r;
  logic [ASYM_W-1:0] asym_r;

  always_ff @(posedge i_clk) begin
    later_r   <= i_later;
    earlier_r <= i_earlier;
    fwd_r     <= i_fwd;
    rev_r     <= i_rev;
    asym_r    <= i_asym;
  end

  always_comb begin
    if (fv_init_r) assume (!i_rst_n);
    if (i_start_meas || i_start_sample) begin
      assume (!busy);
      assume (!(i_start_meas && i_start_sample));
    end
    if (!fv_init_r && busy) begin
      assume (i_later == later_r);
      assume (i_earlier == earlier_r);
      assume (i_fwd == fwd_r);
      assume (i_rev == rev_r);
      assume (i_asym == asym_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!fv_init_r && i_rst_n) begin
`ifdef FV_CHECK_MEAS
      assert (chk_meas);
`endif
`ifdef FV_CHECK_SAMPLE
      assert (chk_sample);
`endif
      assert (chk_busy);
      assert (chk_length);
      assert (chk_counters);
    end
  end

  always_comb begin
    if (!fv_init_r && i_rst_n) begin
      cover (done && job_r && !job_sample_r && ovr && meas > 0);
      cover (done && job_r && !job_sample_r && ovr && meas < 0);
      cover (done && job_r && !job_sample_r && !ovr && meas < 0);
      cover (done && job_r && job_sample_r && offset < 0 && delay > 0);
    end
  end
`else
  int unsigned sva_errors = 0;

  property p_meas;
    @(posedge i_clk) disable iff (!i_rst_n) chk_meas;
  endproperty
  a_meas :
  assert property (p_meas)
  else begin
    sva_errors++;
    $error("meas failed: m %0d ovr %0b, expected %0d %0b", meas, ovr, exp_meas_r, exp_ovr_r);
  end

  property p_sample;
    @(posedge i_clk) disable iff (!i_rst_n) chk_sample;
  endproperty
  a_sample :
  assert property (p_sample)
  else begin
    sva_errors++;
    $error("sample failed: offset %0d delay %0d, expected %0d %0d", offset, delay, exp_offset_r,
           exp_delay_r);
  end

  property p_busy;
    @(posedge i_clk) disable iff (!i_rst_n) chk_busy;
  endproperty
  a_busy :
  assert property (p_busy)
  else begin
    sva_errors++;
    $error("busy failed");
  end

  property p_length;
    @(posedge i_clk) disable iff (!i_rst_n) chk_length;
  endproperty
  a_length :
  assert property (p_length)
  else begin
    sva_errors++;
    $error("length failed: %0d cycles", job_cycles_r);
  end

  property p_counters;
    @(posedge i_clk) disable iff (!i_rst_n) chk_counters;
  endproperty
  a_counters :
  assert property (p_counters)
  else begin
    sva_errors++;
    $error("counters failed");
  end
`endif

endmodule

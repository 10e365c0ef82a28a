// Serial arithmetic of the time-of-day transfer. A measurement job turns two times into
// m = later - earlier in LSB, saturated once the seconds differ by more than the range, and
// a sample job turns two measurements and the asymmetry into the offset and the delay. Both
// run on one DIGIT_W-bit adder with a carry flop, over an accumulator and an operand register
// that rotate by one digit per cycle, so every wide add takes WIDE_DIGITS cycles.
module bl_tod_arith
  import bl_pkg::*;
#(
    parameter  int unsigned SEC_W          = TOD_SEC_W,
    parameter  int unsigned NS_W           = TOD_NS_W,
    parameter  int unsigned FRAC_W         = TOD_FRAC_W,
    parameter  int unsigned NS_PER_SEC     = TOD_NS_PER_SEC,
    parameter  int unsigned SEC_RANGE_BITS = $clog2(TOD_SEC_RANGE),
    parameter  int unsigned MEAS_W         = TOD_MEAS_W,
    parameter  int unsigned ASYM_W         = TOD_ASYM_W,
    parameter  int unsigned DIGIT_W        = 32,
    localparam int unsigned TIME_W         = SEC_W + NS_W + FRAC_W,
    localparam int unsigned OFFSET_W       = MEAS_W + 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start_meas,
    input  logic                       i_start_sample,
    input  logic        [  TIME_W-1:0] i_later,
    input  logic        [  TIME_W-1:0] i_earlier,
    input  logic signed [  MEAS_W-1:0] i_fwd,
    input  logic signed [  MEAS_W-1:0] i_rev,
    input  logic signed [  ASYM_W-1:0] i_asym,
    output logic                       o_busy,
    output logic                       o_done,
    output logic signed [  MEAS_W-1:0] o_meas,
    output logic                       o_ovr,
    output logic signed [OFFSET_W-1:0] o_offset,
    output logic signed [  MEAS_W-1:0] o_delay
);

  // The accumulator holds every intermediate exactly: the offset's sum before its halving,
  // the seconds' difference and a sign-extended asymmetry
  localparam int unsigned WIDE_MIN = (OFFSET_W + 1 > SEC_W + 1) ?
      ((OFFSET_W + 1 > ASYM_W + 1) ? OFFSET_W + 1 : ASYM_W + 1) :
      ((SEC_W + 1 > ASYM_W + 1) ? SEC_W + 1 : ASYM_W + 1);
  localparam int unsigned WIDE_DIGITS = (WIDE_MIN + DIGIT_W - 1) / DIGIT_W;
  localparam int unsigned WIDE_W = WIDE_DIGITS * DIGIT_W;
  localparam int unsigned DIGIT_CNT_W = (WIDE_DIGITS > 1) ? $clog2(WIDE_DIGITS) : 1;
  localparam int unsigned MUL_BITS = $clog2(NS_PER_SEC + 1);
  localparam int unsigned MUL_CNT_W = (MUL_BITS > 1) ? $clog2(MUL_BITS) : 1;
  localparam logic [(1 << MUL_CNT_W)-1:0] MULTIPLIER = NS_PER_SEC[(1<<MUL_CNT_W)-1:0];
  localparam logic signed [WIDE_W-1:0] RANGE_TOP = WIDE_W'(1) << SEC_RANGE_BITS;
  localparam logic signed [WIDE_W-1:0] SAT_POS = WIDE_W'({1'b0, {(MEAS_W - 1) {1'b1}}});

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_RUN,
    ST_SEC,
    ST_RANGE,
    ST_MUL,
    ST_MUL_SHIFT,
    ST_NS_LATER,
    ST_NS_EARLIER,
    ST_FRAC_LATER,
    ST_FRAC_EARLIER,
    ST_MEAS_END,
    ST_DIFF,
    ST_ASYM,
    ST_SUM,
    ST_SAMPLE_END
  } state_e;

  state_e                        state_r;
  state_e                        ret_r;
  logic        [DIGIT_CNT_W-1:0] digit_r;
  logic        [  MUL_CNT_W-1:0] bit_r;
  logic                          sub_r;
  logic                          carry_r;
  logic                          ovr_r;
  logic        [     WIDE_W-1:0] acc_r;
  logic        [     WIDE_W-1:0] opd_r;
  logic signed [   OFFSET_W-1:0] offset_r;

  logic        [      SEC_W-1:0] later_sec;
  logic        [       NS_W-1:0] later_ns;
  logic        [     FRAC_W-1:0] later_frac;
  logic        [      SEC_W-1:0] earlier_sec;
  logic        [       NS_W-1:0] earlier_ns;
  logic        [     FRAC_W-1:0] earlier_frac;
  logic        [    DIGIT_W-1:0] operand;
  logic        [      DIGIT_W:0] digit_sum;
  logic                          running;
  logic                          last_digit;
  logic                          last_bit;
  logic                          in_range;

  assign {later_sec, later_ns, later_frac} = i_later;
  assign {earlier_sec, earlier_ns, earlier_frac} = i_earlier;

  // One digit per cycle
  assign operand = opd_r[DIGIT_W-1:0] ^ {DIGIT_W{sub_r}};
  assign digit_sum = {1'b0, acc_r[DIGIT_W-1:0]} + {1'b0, operand} + (DIGIT_W + 1)'(carry_r);
  assign running = state_r == ST_RUN;
  assign last_digit = digit_r == DIGIT_CNT_W'(WIDE_DIGITS - 1);
  assign last_bit = bit_r == MUL_CNT_W'(MUL_BITS - 1);

  // Seconds within -2^R to 2^R: the bits from R up are all sign bits, or exactly 2^R
  assign in_range   = (&acc_r[WIDE_W-1:SEC_RANGE_BITS]) || (~|acc_r[WIDE_W-1:SEC_RANGE_BITS]) ||
      acc_r == RANGE_TOP;

  // Sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      ret_r   <= ST_IDLE;
      digit_r <= '0;
      bit_r   <= '0;
      sub_r   <= 1'b0;
      carry_r <= 1'b0;
      ovr_r   <= 1'b0;
    end else begin
      case (state_r)
        // A new job may start in the cycle that ends the last one
        ST_IDLE, ST_MEAS_END, ST_SAMPLE_END: begin
          state_r <= ST_IDLE;
          if (i_start_meas) begin
            state_r <= ST_SEC;
            ovr_r   <= 1'b0;
          end else if (i_start_sample) begin
            state_r <= ST_DIFF;
          end
        end

        ST_RUN: begin
          carry_r <= digit_sum[DIGIT_W];
          digit_r <= digit_r + 1'b1;
          if (last_digit) begin
            digit_r <= '0;
            state_r <= ret_r;
          end
        end

        ST_RANGE: begin
          bit_r <= '0;
          if (in_range) begin
            state_r <= ST_MUL;
          end else begin
            ovr_r   <= 1'b1;
            state_r <= ST_MEAS_END;
          end
        end

        ST_MUL: begin
          if (MULTIPLIER[bit_r]) begin
            state_r <= ST_RUN;
            ret_r   <= ST_MUL_SHIFT;
            sub_r   <= 1'b0;
            carry_r <= 1'b0;
          end else begin
            bit_r <= bit_r + 1'b1;
            if (last_bit) state_r <= ST_NS_LATER;
          end
        end

        ST_MUL_SHIFT: begin
          bit_r   <= bit_r + 1'b1;
          state_r <= last_bit ? ST_NS_LATER : ST_MUL;
        end

        default: begin
          // Every other state loads the operands and starts one add or subtract
          state_r <= ST_RUN;
          case (state_r)
            ST_SEC:          ret_r <= ST_RANGE;
            ST_NS_LATER:     ret_r <= ST_NS_EARLIER;
            ST_NS_EARLIER:   ret_r <= ST_FRAC_LATER;
            ST_FRAC_LATER:   ret_r <= ST_FRAC_EARLIER;
            ST_FRAC_EARLIER: ret_r <= ST_MEAS_END;
            ST_DIFF:         ret_r <= ST_ASYM;
            ST_ASYM:         ret_r <= ST_SUM;
            default:         ret_r <= ST_SAMPLE_END;
          endcase
          sub_r   <= state_r != ST_NS_LATER && state_r != ST_FRAC_LATER && state_r != ST_SUM;
          carry_r <= state_r != ST_NS_LATER && state_r != ST_FRAC_LATER && state_r != ST_SUM;
        end
      endcase
    end
  end

  // Accumulator and operand
  always_ff @(posedge i_clk) begin
    if (running) begin
      acc_r <= {digit_sum[DIGIT_W-1:0], acc_r[WIDE_W-1:DIGIT_W]};
      opd_r <= {opd_r[DIGIT_W-1:0], opd_r[WIDE_W-1:DIGIT_W]};
    end else begin
      case (state_r)
        ST_SEC: begin
          acc_r <= WIDE_W'(later_sec);
          opd_r <= WIDE_W'(earlier_sec);
        end

        // The seconds' difference becomes the multiplicand, shifted left once per bit of
        // NS_PER_SEC, and the product builds up in the accumulator
        ST_RANGE: begin
          if (in_range) begin
            acc_r <= '0;
            opd_r <= acc_r;
          end else begin
            acc_r <= acc_r[WIDE_W-1] ? -SAT_POS : SAT_POS;
          end
        end

        ST_MUL: begin
          if (!MULTIPLIER[bit_r]) opd_r <= opd_r << 1;
        end

        ST_MUL_SHIFT: opd_r <= opd_r << 1;

        ST_NS_LATER:   opd_r <= WIDE_W'(later_ns);
        ST_NS_EARLIER: opd_r <= WIDE_W'(earlier_ns);

        ST_FRAC_LATER: begin
          acc_r <= acc_r << FRAC_W;
          opd_r <= WIDE_W'(later_frac);
        end

        ST_FRAC_EARLIER: opd_r <= WIDE_W'(earlier_frac);

        ST_DIFF, ST_SUM: begin
          acc_r <= WIDE_W'(i_fwd);
          opd_r <= WIDE_W'(i_rev);
        end

        ST_ASYM: opd_r <= WIDE_W'(i_asym);

        default: ;
      endcase
    end
  end

  // The offset is halved out of the accumulator before the sum reuses it
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SUM) offset_r <= acc_r[OFFSET_W:1];
  end

  // Results
  assign o_busy   = !(state_r inside {ST_IDLE, ST_MEAS_END, ST_SAMPLE_END});
  assign o_done   = state_r == ST_MEAS_END || state_r == ST_SAMPLE_END;
  assign o_meas   = acc_r[MEAS_W-1:0];
  assign o_ovr    = ovr_r;
  assign o_offset = offset_r;
  assign o_delay  = acc_r[MEAS_W:1];

  // Assertions
`ifndef SYNTHESIS
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  // Edges since the reset was last released, saturating. A disable iff reads the
  // value after this edge, so a check that looks back n edges waits while it is n or less.
  logic [1:0] since_reset_r;

  initial since_reset_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || !reset_seen_r) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (i_start_meas || i_start_sample) |-> !o_busy && !(i_start_meas && i_start_sample);
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

  property p_start_busy;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      (i_start_meas || i_start_sample) |=> o_busy && !o_done;
  endproperty
  a_start_busy :
  assert property (p_start_busy);

  property p_done_ends_job;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) o_done |-> !o_busy && $past(
        o_busy
    );
  endproperty
  a_done_ends_job :
  assert property (p_done_ends_job);

  // The inputs of a measurement are read in several steps, so they must hold still
  property p_times_stable;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) o_busy && !o_done && $past(
        o_busy
    ) |-> $stable(
        i_later
    ) && $stable(
        i_earlier
    ) && $stable(
        i_fwd
    ) && $stable(
        i_rev
    );
  endproperty
  a_times_stable :
  assert property (p_times_stable);

  property p_job_ends;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      (i_start_meas || i_start_sample) |-> ##[1:TOD_SAMPLE_LATENCY_MAX] o_done;
  endproperty
  a_job_ends :
  assert property (p_job_ends);
`endif

endmodule

// Time of day of one end: a counter that advances 20/9 ns scaled by 1 + ppb * 1e-9 per cycle
module bl_tb_tod_source
  import bl_tlm_pkg::*;
(
    input  logic         i_clk,
    output tod_t         o_tod,
    output logic         o_step,
    output longint       o_rest   // below one LSB, in 1 / TOD_REST_UNITS LSB
);

  // One cycle is 2^16 * 20 / 9 LSB. Keeping the rest in units of 1 / (9e9)
  // LSB makes every rate of a whole number of ppb exact.
  localparam longint TOD_REST_UNITS = 64'd9_000_000_000;
  localparam longint LSB_PER_SEC = TOD_NS_PER_SEC * TOD_LSB_PER_NS;

  int      ppb;
  longint  step_count;
  longint  cycles;
  bit      step_due;
  tod_t    step_value;
  realtime step_times[$];  // edges that set a stepped time

  // The testbench may call set() at time 0 before or after this block runs,
  // so we only clear the time when no start time has been set.
  bit      started;

  initial begin
    o_step = 1'b0;
    if (!started) begin
      o_tod  = '0;
      o_rest = 0;
    end
  end

  function automatic void advance(inout tod_t time_value, inout longint rest, input int rate_ppb);
    longint units = 64'd1_310_720 * (64'd1_000_000_000 + longint'(rate_ppb));
    longint whole;
    longint lsb;
    rest += units % TOD_REST_UNITS;
    whole = units / TOD_REST_UNITS + rest / TOD_REST_UNITS;
    rest = rest % TOD_REST_UNITS;
    lsb = longint'(time_value.ns) * TOD_LSB_PER_NS + longint'(time_value.frac) + whole;
    time_value.sec += 48'(lsb / LSB_PER_SEC);
    lsb = lsb % LSB_PER_SEC;
    time_value.ns = 32'(lsb / TOD_LSB_PER_NS);
    time_value.frac = 16'(lsb % TOD_LSB_PER_NS);
  endfunction

  // Starts the time at `value`, between clock edges only
  function automatic void set(tod_t value);
    started = 1'b1;
    o_tod = value;
    o_rest = 0;
  endfunction

  // The time set to `value` at the next edge, with the step pulse
  function automatic void step_to(tod_t value);
    step_due = 1'b1;
    step_value = value;
  endfunction

  always @(posedge i_clk) begin
    automatic tod_t next_tod = o_tod;
    automatic longint next_rest = o_rest;
    cycles++;
    if (step_due) begin
      step_due = 1'b0;
      step_count++;
      step_times.push_back($realtime);
      o_tod <= step_value;
      o_rest <= 0;
      o_step <= 1'b1;
    end else begin
      advance(next_tod, next_rest, ppb);
      o_tod <= next_tod;
      o_rest <= next_rest;
      o_step <= 1'b0;
    end
  end

endmodule

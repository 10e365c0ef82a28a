// Slot ramp of the requester. The slots in force move by one step at each
// frame start from S on, the step being the slope or the rest to the target,
// and every step is worked out and shown before the frame start that takes
// it. A stop makes the step shown at the next frame start the last one, so
// the ramp never ends short of what the justification control has planned.
module bl_resize_ramp
  import bl_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_frame_start,
    input  logic        [SLOTS_Q_W-1:0] i_target,
    input  logic                        i_up,
    input  logic        [  SLOPE_W-1:0] i_slope,
    input  logic                        i_show,
    input  logic                        i_switch,
    input  logic                        i_run,
    input  logic                        i_stop,
    output logic        [SLOTS_Q_W-1:0] o_slots_q,
    output logic signed [  SLOTS_Q_W:0] o_step_q,
    output logic        [SLOTS_Q_W-1:0] o_after,
    output logic                        o_last,
    output logic                        o_stopping,
    output logic        [  SLOTS_W-1:0] o_reach
);

  localparam int unsigned STEP_W = SLOPE_W;

  logic [SLOTS_Q_W-1:0] slots_q_r;
  logic [   STEP_W-1:0] step_r;
  logic [SLOTS_Q_W-1:0] rem_first_r;
  logic [   STEP_W-1:0] first_r;
  logic [SLOTS_Q_W-1:0] after_r;
  logic [SLOTS_Q_W-1:0] rem_after_r;
  logic [   STEP_W-1:0] following_r;
  logic [SLOTS_Q_W-1:0] reach_r;
  logic                 stop_r;
  logic                 take;

  // A step is taken at S and at every frame start of the ramp
  assign take = i_switch || (i_run && i_frame_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_q_r <= '0;
      step_r    <= '0;
      reach_r   <= '0;
      stop_r    <= 1'b0;
    end else begin
      if (take) begin
        slots_q_r <= after_r;
        step_r    <= stop_r ? '0 : following_r;
        reach_r   <= i_up ? after_r + SLOTS_Q_W'(following_r) : after_r - SLOTS_Q_W'(following_r);
      end else if (i_show) begin
        step_r  <= first_r;
        reach_r <= after_r;
      end

      // Fixed at a frame start, so that the justification control reads
      // the stop with the step it plans on
      if (!i_show && !i_run) stop_r <= 1'b0;
      else if (i_frame_start && i_stop) stop_r <= 1'b1;
    end
  end

  // Ramp steps worked out ahead, one operation per stage. Frame starts are
  // far enough apart for these to settle between them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_first_r <= '0;
      first_r     <= '0;
      after_r     <= '0;
      rem_after_r <= '0;
      following_r <= '0;
    end else begin
      rem_first_r <= i_up ? i_target - slots_q_r : slots_q_r - i_target;
      first_r     <= (rem_first_r < SLOTS_Q_W'(i_slope)) ? STEP_W'(rem_first_r) : i_slope;
      after_r     <= i_up ? slots_q_r + SLOTS_Q_W'(step_r) : slots_q_r - SLOTS_Q_W'(step_r);
      rem_after_r <= i_up ? i_target - after_r : after_r - i_target;
      following_r <= (rem_after_r < SLOTS_Q_W'(i_slope)) ? STEP_W'(rem_after_r) : i_slope;
    end
  end

  // The first step shows from the arming on, so that bl_gmp_ctl can plan
  // JC(S) with it in frame S - 2
  always_comb begin
    o_step_q = '0;
    if (i_run) begin
      o_step_q = i_up ? $signed({1'b0, SLOTS_Q_W'(step_r)}) : -$signed({1'b0, SLOTS_Q_W'(step_r)});
    end else if (i_show) begin
      o_step_q = i_up ? $signed({1'b0, SLOTS_Q_W'(first_r)}) : -$signed({1'b0, SLOTS_Q_W'(first_r)});
    end
  end

  // End of a stopped ramp, rounded to a whole slot in the ramp's direction
  always_comb begin
    o_reach = reach_r[SLOTS_Q_W-1:SLOT_FRAC_W];
    if (i_up && reach_r[SLOT_FRAC_W-1:0] != '0) o_reach = o_reach + 1'b1;
  end

  assign o_slots_q = slots_q_r;
  assign o_after = after_r;
  assign o_last = rem_after_r == '0;
  assign o_stopping = stop_r && (i_show || i_run);

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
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

  // The ramp moves only at a frame start, by the step it showed
  property p_moves_by_step;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      !$stable(slots_q_r) |-> $past(take) &&
      $signed({1'b0, slots_q_r}) == $signed({1'b0, $past(slots_q_r)}) + $past(o_step_q);
  endproperty
  a_moves_by_step :
  assert property (p_moves_by_step);

  // Once stopping, the step shown is the last one and the point it reaches
  // is the one shown as the end
  property p_stop_last;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      take && o_stopping |=> step_r == '0 && slots_q_r == $past(after_r);
  endproperty
  a_stop_last :
  assert property (p_stop_last);

  property p_reach_shown;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      i_run |-> $signed({1'b0, reach_r}) == $signed({1'b0, slots_q_r}) + o_step_q;
  endproperty
  a_reach_shown :
  assert property (p_reach_shown);
`endif

endmodule

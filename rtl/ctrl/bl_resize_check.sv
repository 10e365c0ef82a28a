// Commit checks of a reconfiguration request: limits, parity, capacity and slope.
// The two products (member count x slots per path, 25 x slope x T_f) are
// formed by shift and add over a few cycles, since a commit needs no speed.
// The slope verdict comes apart from the others, so that a caller can try
// again with a gentler slope.
module bl_resize_check
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 8,
    parameter int unsigned MAX_SLOTS = 80,
    parameter int unsigned TF_W      = 16
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    input  logic                        i_abort,
    input  logic [         SLOTS_W-1:0] i_slots,
    input  logic [       MAX_PATHS-1:0] i_mask,
    input  par_t                        i_par,
    input  logic                        i_par_mixed,
    input  logic [       MAX_PATHS-1:0] i_enable,
    input  logic [SLOTS_PER_PATH_W-1:0] i_slots_per_path,
    input  logic [         SLOPE_W-1:0] i_slope,
    input  logic [                11:0] i_cm_step_max,
    input  logic                        i_ramp,
    input  logic [            TF_W-1:0] i_tf,
    input  logic                        i_tf_valid,
    output logic                        o_busy,
    output logic                        o_done,
    output logic                        o_pass,
    output logic                        o_slope_ok
);

  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // Entities of Cm left to the fill correction
  localparam int unsigned FILL_MARGIN = 8;
  localparam int unsigned SLOPE_ONE = 1 << SLOT_FRAC_W;

  localparam int unsigned K_W = SLOPE_W + 5;
  localparam int unsigned PROD_W = K_W + TF_W;
  localparam int unsigned CAP_W = SLOTS_PER_PATH_W + 4;
  localparam int unsigned STEP9_W = 16;
  localparam int unsigned LIMIT_W = STEP9_W + 13;

  typedef enum logic [2:0] {
    CK_IDLE,
    CK_SETTLE,
    CK_WAIT,
    CK_MUL,
    CK_DECIDE
  } ck_state_e;

  ck_state_e                      state_r;
  logic                           plain_ok_r;
  logic      [               3:0] members_r;
  logic      [           K_W-1:0] k9_r;
  logic      [           K_W-1:0] k_r;
  logic      [       STEP9_W-1:0] step9_r;
  logic      [       STEP9_W-1:0] step_room_r;
  logic                           step_neg_r;
  logic      [        PROD_W-1:0] k_shift_r;
  logic      [          TF_W-1:0] tf_shift_r;
  logic      [        PROD_W-1:0] prod_r;
  logic      [         CAP_W-1:0] spp_shift_r;
  logic      [               3:0] count_shift_r;
  logic      [         CAP_W-1:0] cap_r;
  logic      [$clog2(TF_W+1)-1:0] iter_r;
  logic      [               1:0] settle_r;
  logic                           done_r;
  logic                           pass_r;
  logic                           slope_ok_r;
  logic      [       LIMIT_W-1:0] limit;
  logic                           capacity_ok;
  logic                           slope_ok;

  // Limits that need no arithmetic
  function automatic logic plain_ok(input logic [SLOTS_W-1:0] slots,
                                    input logic [MAX_PATHS-1:0] mask, input par_t par,
                                    input logic par_mixed, input logic [MAX_PATHS-1:0] enable);
    logic                 ok;
    logic [MAX_PATHS-1:0] par_path;
    par_path = par_onehot(par);
    ok = 32'(slots) <= MAX_SLOTS;
    if (slots != '0 && mask == '0) ok = 1'b0;
    if ((mask & ~BUILT) != '0 || (mask & ~enable) != '0) ok = 1'b0;

    // Parity path: built, enabled and not a data member, beside at least one
    if (par.valid && ((par_path & ~BUILT) != '0 || (par_path & ~enable) != '0)) ok = 1'b0;
    if (par.valid && ((par_path & mask) != '0 || mask == '0)) ok = 1'b0;
    if (par_mixed) ok = 1'b0;
    return ok;
  endfunction

  // Factors, worked out every cycle from inputs that the caller holds, so
  // that no adder is shared between the steps below
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      members_r   <= '0;
      k9_r        <= '0;
      k_r         <= '0;
      step9_r     <= '0;
      step_room_r <= '0;
      step_neg_r  <= 1'b0;
    end else begin
      members_r   <= popcount8(i_mask);
      k9_r        <= K_W'({i_slope, 3'b000}) + K_W'(i_slope);
      k_r         <= k9_r + K_W'({i_slope, 4'b0000});
      step9_r     <= STEP9_W'({i_cm_step_max, 3'b000}) + STEP9_W'(i_cm_step_max);
      step_room_r <= step9_r - STEP9_W'(9 * FILL_MARGIN);
      step_neg_r  <= i_cm_step_max < 12'(FILL_MARGIN);
    end
  end

  // Sequence: settle, wait for a frame period, shift and add, decide
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= CK_IDLE;
      plain_ok_r <= 1'b0;
      settle_r   <= '0;
      done_r     <= 1'b0;
      pass_r     <= 1'b0;
      slope_ok_r <= 1'b0;
    end else if (i_abort) begin
      state_r <= CK_IDLE;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        CK_IDLE: begin
          if (i_start) begin
            plain_ok_r <= plain_ok(i_slots, i_mask, i_par, i_par_mixed, i_enable);
            settle_r   <= '0;
            state_r    <= CK_SETTLE;
          end
        end

        CK_SETTLE: begin
          settle_r <= settle_r + 1'b1;
          if (settle_r == 2'd2) state_r <= CK_WAIT;
        end

        // The slope check needs a measured frame period
        CK_WAIT: begin
          if (!i_ramp || i_tf_valid) state_r <= CK_MUL;
        end

        CK_MUL: begin
          if (32'(iter_r) == TF_W - 1) state_r <= CK_DECIDE;
        end

        default: begin
          done_r  <= 1'b1;
          pass_r     <= plain_ok_r && capacity_ok;
          slope_ok_r <= !i_ramp || slope_ok;
          state_r <= CK_IDLE;
        end
      endcase
    end
  end

  // Products by shift and add, one bit per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_shift_r     <= '0;
      spp_shift_r   <= '0;
      count_shift_r <= '0;
      tf_shift_r    <= '0;
      prod_r        <= '0;
      cap_r         <= '0;
      iter_r        <= '0;
    end else begin
      case (state_r)
        CK_SETTLE: begin
          k_shift_r     <= PROD_W'(k_r);
          spp_shift_r   <= CAP_W'(i_slots_per_path);
          count_shift_r <= members_r;
          prod_r        <= '0;
          cap_r         <= '0;
          iter_r        <= '0;
        end
        CK_WAIT: tf_shift_r <= i_tf;
        CK_MUL: begin
          if (tf_shift_r[0]) prod_r <= prod_r + k_shift_r;
          if (count_shift_r[0]) cap_r <= cap_r + spp_shift_r;
          k_shift_r     <= {k_shift_r[PROD_W-2:0], 1'b0};
          tf_shift_r    <= tf_shift_r >> 1;
          spp_shift_r   <= {spp_shift_r[CAP_W-2:0], 1'b0};
          count_shift_r <= count_shift_r >> 1;
          iter_r        <= iter_r + 1'b1;
        end
        default: ;
      endcase
    end
  end

  // (cm_step_max - 8) x 288 x 256 = (cm_step_max - 8) x 9 x 2^13
  assign limit = {step_room_r, 13'b0};
  assign capacity_ok = (CAP_W + 1)'({i_slots, 4'b0000}) <= (CAP_W + 1)'(cap_r);
  assign slope_ok = i_slope != '0 && 32'(i_slope) <= SLOPE_ONE && !step_neg_r &&
      (PROD_W + 1)'(prod_r) <= (PROD_W + 1)'(limit);

  assign o_busy = state_r != CK_IDLE;
  assign o_done = done_r;
  assign o_pass = pass_r;
  assign o_slope_ok = slope_ok_r;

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

  // The caller holds the request steady while the check runs
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) i_start |-> state_r == CK_IDLE;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle);

  property p_inputs_stable;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) o_busy && $past(
        o_busy
    ) |-> $stable(
        i_slots
    ) && $stable(
        i_mask
    ) && $stable(
        i_slope
    );
  endproperty
  a_inputs_stable :
  assert property (p_inputs_stable);

  // An aborted check gives no verdict
  property p_abort_quiet;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      i_abort |-> !i_start ##1 !o_done && !o_busy;
  endproperty
  a_abort_quiet :
  assert property (p_abort_quiet);

  property p_done_once;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) o_done |=> !o_done;
  endproperty
  a_done_once :
  assert property (p_done_once);
`endif

endmodule

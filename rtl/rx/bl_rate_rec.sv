// Container rate recovery. A DDA adds the frame's Cm plus a correction every cycle against
// a modulus of 8 x T_f, the measured receive frame period, and pops one beat of the demap
// FIFO on each wrap, so the read rate is Cm / T_f entities per cycle without a divider.
// The correction is a proportional plus integral loop on the FIFO fill error, updated once
// per frame over a few sequential steps. Reading starts once the FIFO holds its target. A
// measured period may grow by at most an eighth per frame, so a held or dark frame does
// not slow the reads for the whole next frame.
module bl_rate_rec
  import bl_pkg::*;
#(
    parameter int unsigned FRAME_WORDS = 512
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  cfg_t            i_cfg,
    input  logic            i_frame,
    input  logic [CM_W-1:0] i_frame_cm,
    input  logic            i_frame_lost,
    input  logic [    15:0] i_fill,
    output logic            o_rd_en
);

  // Frame periods up to 2^18 cycles, a path rate down to 1/64 word per cycle for frames of
  // up to 4,096 words
  localparam int unsigned TF_W = 18;
  localparam logic [TF_W-1:0] TF_MAX = '1;
  localparam logic [TF_W-1:0] TF_MIN = TF_W'(FRAME_WORDS);
  localparam int unsigned DEMAP_BEATS = demap_fifo_beats(FRAME_WORDS);
  localparam int unsigned FILL_TARGET = 4 * DEMAP_BEATS;
  // Lowest fill at which a pop always finds a whole beat: a partial beat, an unpaired beat,
  // five beats still on their way to the read side and the pop already issued
  localparam int unsigned POP_MIN_FILL = 72;

  // Loop formats: error in whole entities, loop terms in Q16 entities per frame, DDA
  // increment in Q8 entities per frame
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned ERR_W = 13;
  localparam int unsigned TERM_W = ERR_W + FRAC_W;
  localparam int unsigned INT_W = 28;
  localparam int unsigned DELTA_W = 29;
  localparam int unsigned DDA_FRAC_W = 8;
  localparam int unsigned MOD_W = TF_W + 3 + DDA_FRAC_W;
  localparam int unsigned RATE_W = MOD_W + 1;
  localparam int unsigned ACC_W = MOD_W + 1;

  typedef enum logic {
    ST_FILL = 1'b0,
    ST_RUN  = 1'b1
  } state_e;

  typedef enum logic [2:0] {
    UPD_IDLE  = 3'd0,
    UPD_ERR   = 3'd1,
    UPD_TERMS = 3'd2,
    UPD_INT   = 3'd3,
    UPD_DELTA = 3'd4,
    UPD_RATE  = 3'd5,
    UPD_CLAMP = 3'd6
  } upd_e;

  // Saturates a sum to a narrower signed width
  function automatic logic signed [DELTA_W-1:0] sat_delta(input logic signed [DELTA_W:0] value);
    if (value[DELTA_W] != value[DELTA_W-1]) begin
      return value[DELTA_W] ? {1'b1, {(DELTA_W - 1) {1'b0}}} : {1'b0, {(DELTA_W - 1) {1'b1}}};
    end
    return value[DELTA_W-1:0];
  endfunction

  function automatic logic signed [INT_W-1:0] sat_int(input logic signed [TERM_W:0] value);
    logic signed [TERM_W:0] upper;
    logic signed [TERM_W:0] lower;
    upper = (TERM_W + 1)'(2 ** (INT_W - 1) - 1);
    lower = -(TERM_W + 1)'(2 ** (INT_W - 1));
    if (value > upper) return upper[INT_W-1:0];
    if (value < lower) return lower[INT_W-1:0];
    return value[INT_W-1:0];
  endfunction

  state_e                    state_r;
  upd_e                      upd_r;

  // Frame period
  logic        [   TF_W-1:0] period_r;
  logic                      seen_r;
  logic                      period_full;
  logic        [   TF_W-1:0] tf_r;
  logic        [     TF_W:0] tf_cap_r;
  logic                      measured_r;
  logic        [   TF_W-1:0] period_clamped;
  logic                      period_capped;
  logic                      period_ok;

  // Frame sample
  logic        [   CM_W-1:0] cm_r;
  logic                      lost_r;
  logic                      stretched_r;
  logic        [       15:0] fill_r;

  // Loop
  logic signed [  ERR_W-1:0] err_r;
  logic signed [ TERM_W-1:0] p_term_r;
  logic signed [ TERM_W-1:0] i_term_r;
  logic signed [  INT_W-1:0] integ_r;
  logic signed [DELTA_W-1:0] delta_r;
  logic signed [ RATE_W-1:0] rate_raw_r;
  logic                      starved_r;
  logic                      integ_hold;
  logic        [  MOD_W-1:0] modulus_nxt;
  logic signed [   TERM_W:0] integ_sum;
  logic signed [  DELTA_W:0] delta_sum;
  logic signed [       17:0] err_wide;
  logic                      update_go;

  // DDA
  logic        [  MOD_W-1:0] rate_q8_r;
  logic        [  MOD_W-1:0] modulus_r;
  logic signed [    ACC_W:0] step_over_r;
  logic        [  ACC_W-1:0] acc_r;
  logic        [  ACC_W-1:0] acc_sum;
  logic signed [  ACC_W+1:0] acc_over;
  logic                      fill_ok;
  logic                      wrap;

  // ---------------------------------------------------------------------
  // Frame period between frame reports
  // ---------------------------------------------------------------------
  assign period_full    = (period_r == TF_MAX);
  assign period_ok      = i_frame & seen_r & ~period_full;
  // A frame cut short by a realignment cannot be shorter than a whole frame at full line
  // rate, so the period is clamped to keep one odd frame harmless.
  assign period_clamped = (period_r < TF_MIN) ? TF_MIN : period_r;
  // A frame stretched by a hold of R or an outage would slow the next frame's reads far
  // below the line, so growth is capped at an eighth per frame. Shrinking is taken at once.
  assign period_capped  = measured_r && ((TF_W + 1)'(period_clamped) > tf_cap_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_r   <= '0;
      seen_r     <= 1'b0;
      tf_r       <= TF_MIN;
      measured_r <= 1'b0;
    end else begin
      if (i_frame) begin
        period_r <= TF_W'(1);
        seen_r   <= 1'b1;
        if (period_ok) begin
          tf_r       <= period_capped ? tf_cap_r[TF_W-1:0] : period_clamped;
          measured_r <= 1'b1;
        end
      end else if (!period_full) begin
        period_r <= period_r + 1'b1;
      end
      if (state_r == ST_RUN && period_full) seen_r <= 1'b0;
      if (period_full) measured_r <= 1'b0;
    end
  end

  // The cap trails T_f by a cycle, which is settled long before the next report.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tf_cap_r <= (TF_W + 1)'(TF_MIN) + (TF_W + 1)'(TF_MIN >> 3);
    else tf_cap_r <= (TF_W + 1)'(tf_r) + (TF_W + 1)'(tf_r >> 3);
  end

  // ---------------------------------------------------------------------
  // Start and stop
  // ---------------------------------------------------------------------
  // Without frames for the longest period the FIFO is drained for good, so we stop and
  // fill up to the target again before reading.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_FILL;
    end else begin
      case (state_r)
        ST_FILL: if (seen_r && !period_full && i_fill >= 16'(FILL_TARGET)) state_r <= ST_RUN;
        ST_RUN:  if (period_full) state_r <= ST_FILL;
        default: state_r <= ST_FILL;
      endcase
    end
  end

  // ---------------------------------------------------------------------
  // Loop update, one step per cycle after each frame report
  // ---------------------------------------------------------------------
  assign update_go = i_frame && state_r == ST_RUN && seen_r && !period_full;
  assign err_wide  = $signed({2'b00, fill_r}) - 18'(FILL_TARGET);
  assign integ_sum = (TERM_W + 1)'(integ_r) + (TERM_W + 1)'(i_term_r);
  assign delta_sum = (DELTA_W + 1)'(integ_r) + (DELTA_W + 1)'(p_term_r);

  // The integrator keeps its value over a frame without a container, and over a low fill
  // after a frame whose reads the zero clamp stopped, because neither error says anything
  // about the rate.
  assign integ_hold = lost_r || cm_r == '0 || (starved_r && err_r < 0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_r <= UPD_IDLE;
    end else begin
      case (upd_r)
        UPD_IDLE:  if (update_go) upd_r <= UPD_ERR;
        UPD_ERR:   upd_r <= UPD_TERMS;
        UPD_TERMS: upd_r <= UPD_INT;
        UPD_INT:   upd_r <= UPD_DELTA;
        UPD_DELTA: upd_r <= UPD_RATE;
        UPD_RATE:  upd_r <= UPD_CLAMP;
        default:   upd_r <= UPD_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cm_r        <= '0;
      lost_r      <= 1'b0;
      stretched_r <= 1'b0;
      fill_r      <= '0;
    end else if (i_frame) begin
      cm_r        <= i_frame_cm;
      lost_r      <= i_frame_lost;
      stretched_r <= period_ok && period_capped;
      fill_r      <= i_fill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r      <= '0;
      p_term_r   <= '0;
      i_term_r   <= '0;
      integ_r    <= '0;
      delta_r    <= '0;
      rate_raw_r <= '0;
    end else begin
      case (upd_r)
        UPD_ERR: begin
          if (err_wide > 18'sd4095) err_r <= ERR_W'(4095);
          else if (err_wide < -18'sd4096) err_r <= -ERR_W'(4096);
          else err_r <= err_wide[ERR_W-1:0];
        end
        UPD_TERMS: begin
          p_term_r <= TERM_W'(err_r) <<< (FRAC_W - 32'(i_cfg.rr_kp_shift));
          i_term_r <= TERM_W'(err_r) <<< (FRAC_W - 32'(i_cfg.rr_ki_shift));
        end
        // The fill lost to a stretched frame is data that never came, not a rate error, so
        // the integrator starts over rather than wind up across repeated outages.
        UPD_INT: begin
          if (stretched_r) integ_r <= '0;
          else if (!integ_hold) integ_r <= sat_int(integ_sum);
        end
        UPD_DELTA: delta_r <= sat_delta(delta_sum);
        UPD_RATE: begin
          rate_raw_r <= $signed(RATE_W'({cm_r, {DDA_FRAC_W{1'b0}}})) +
              RATE_W'(delta_r >>> (FRAC_W - DDA_FRAC_W));
        end
        default:   ;
      endcase
      if (state_r == ST_FILL) begin
        integ_r <= '0;
        delta_r <= '0;
      end
    end
  end

  // Rate of the last update clamped at zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == ST_FILL) starved_r <= 1'b0;
    else if (upd_r == UPD_CLAMP) starved_r <= rate_raw_r < 0;
  end

  // ---------------------------------------------------------------------
  // DDA: one pop per wrap of Cm + delta against 8 x T_f
  // ---------------------------------------------------------------------
  assign modulus_nxt = {tf_r, 3'b000, {DDA_FRAC_W{1'b0}}};

  // The increment stays below the modulus, so a wrap comes at most once per cycle, and
  // the parallel sum with the modulus taken off avoids a subtract after the add.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_q8_r   <= '0;
      modulus_r   <= modulus_nxt;
      step_over_r <= -(ACC_W + 1)'(modulus_nxt);
    end else if (state_r == ST_FILL) begin
      // Before reading starts the rate is the last frame's Cm alone
      rate_q8_r   <= MOD_W'({cm_r, {DDA_FRAC_W{1'b0}}});
      modulus_r   <= modulus_nxt;
      step_over_r <= (ACC_W + 1)'({cm_r, {DDA_FRAC_W{1'b0}}}) - (ACC_W + 1)'(modulus_nxt);
    end else if (upd_r == UPD_CLAMP) begin
      modulus_r <= modulus_nxt;
      if (rate_raw_r < 0) begin
        rate_q8_r   <= '0;
        step_over_r <= -(ACC_W + 1)'(modulus_nxt);
      end else if (rate_raw_r >= $signed({1'b0, modulus_nxt})) begin
        rate_q8_r   <= modulus_nxt - 1'b1;
        step_over_r <= -(ACC_W + 1)'(1);
      end else begin
        rate_q8_r   <= MOD_W'(rate_raw_r);
        step_over_r <= (ACC_W + 1)'(rate_raw_r) - (ACC_W + 1)'(modulus_nxt);
      end
    end
  end

  assign acc_sum  = acc_r + ACC_W'(rate_q8_r);
  assign acc_over = (ACC_W + 2)'(acc_r) + (ACC_W + 2)'(step_over_r);
  assign wrap     = ~acc_over[ACC_W+1];
  assign fill_ok  = i_fill >= 16'(POP_MIN_FILL);

  // A wrap with too little in the FIFO is held, phase and all, until the data is there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r   <= '0;
      o_rd_en <= 1'b0;
    end else if (state_r != ST_RUN) begin
      acc_r   <= '0;
      o_rd_en <= 1'b0;
    end else if (wrap) begin
      o_rd_en <= fill_ok;
      if (fill_ok) acc_r <= acc_over[ACC_W-1:0];
    end else begin
      o_rd_en <= 1'b0;
      acc_r   <= acc_sum;
    end
  end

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

  initial begin
    assert (FRAME_WORDS >= 16 && (FRAME_WORDS & (FRAME_WORDS - 1)) == 0)
    else $fatal(1, "bl_rate_rec: FRAME_WORDS must be a power of two of at least 16");
    assert (FRAME_WORDS <= 4096)
    else $fatal(1, "bl_rate_rec: FRAME_WORDS beyond the frame period counter");
  end

  property p_rate_below_modulus;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) rate_q8_r < modulus_r;
  endproperty
  a_rate_below_modulus :
  assert property (p_rate_below_modulus);

  property p_step_consistent;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) step_over_r == $signed(
        (ACC_W + 1)'(rate_q8_r) - (ACC_W + 1)'(modulus_r)
    );
  endproperty
  a_step_consistent :
  assert property (p_step_consistent);

  property p_pop_with_data;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) o_rd_en |-> $past(
        i_fill
    ) >= 16'(POP_MIN_FILL);
  endproperty
  a_pop_with_data :
  assert property (p_pop_with_data);

  property p_no_pop_while_filling;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) (state_r == ST_FILL) |=> !o_rd_en;
  endproperty
  a_no_pop_while_filling :
  assert property (p_no_pop_while_filling);

  property p_update_in_time;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) update_go |-> (upd_r == UPD_IDLE);
  endproperty
  a_update_in_time :
  assert property (p_update_in_time);

  property p_tf_range;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) tf_r >= TF_MIN;
  endproperty
  a_tf_range :
  assert property (p_tf_range);

  // T_f plus an eighth, recomputed here rather than taken from the cap register
  logic [TF_W:0] tf_grown;

  assign tf_grown = (TF_W + 1)'(tf_r) + (TF_W + 1)'(tf_r >> 3);

  property p_cap_settled;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) i_frame |-> tf_cap_r == tf_grown;
  endproperty
  a_cap_settled :
  assert property (p_cap_settled);

  property p_tf_growth;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) $past(
        measured_r
    ) |-> (TF_W + 1)'(tf_r) <= $past(
        tf_grown
    );
  endproperty
  a_tf_growth :
  assert property (p_tf_growth);

  property p_stretch_clears;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
        (upd_r == UPD_INT && stretched_r) |=> integ_r == '0;
  endproperty
  a_stretch_clears :
  assert property (p_stretch_clears);

  property p_integ_held;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
        (upd_r == UPD_INT && !stretched_r && integ_hold) |=> $stable(integ_r);
  endproperty
  a_integ_held :
  assert property (p_integ_held);

  // The starved flag follows the clamp of an update and a fill, nothing else
  property p_starved_at_clamp;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
        $changed(starved_r) |-> $past(upd_r == UPD_CLAMP || state_r == ST_FILL);
  endproperty
  a_starved_at_clamp :
  assert property (p_starved_at_clamp);

  property p_tf_restart;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) period_full |=> !measured_r;
  endproperty
  a_tf_restart :
  assert property (p_tf_restart);
`endif

endmodule

// Justification control. During frame s we plan JC(s+2): Cm is the container
// inflow expected over that frame, slots x 25/288 x T_f, plus one eighth of
// the GMP buffer fill error, limited to the step bound and to P of its frame.
// The slots of frame s+2 follow the ramp schedule of bl_resize up to its
// accepted target. The arithmetic runs as a seven-cycle sequence after each
// frame start, with the product done as three rows of radix-8 partial
// products.
module bl_gmp_ctl
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // The unit reads a few fields of the shared configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                        i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_frame_start,
    input  logic        [    SEQ_W-1:0] i_frame_seq,
    input  logic                        i_cont_valid,
    // Phase bits below a sixteenth of an entity are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [    NCO_W-1:0] i_nco_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [SLOTS_Q_W-1:0] i_slots_q,
    input  logic signed [  SLOTS_Q_W:0] i_slot_step_q,
    input  logic        [  SLOTS_W-1:0] i_slots_target,
    input  logic        [         15:0] i_gmp_fill,
    input  logic        [MAX_PATHS-1:0] i_mask_old,
    input  logic        [MAX_PATHS-1:0] i_mask_new,
    input  par_t                        i_par_old,
    input  par_t                        i_par_new,
    input  logic        [    SEQ_W-1:0] i_switch_seq,
    input  logic                        i_switch_armed,
    output jc_t                         o_jc_next
);

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam logic [MAX_PATHS-1:0] PATH_MASK = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // Fill target of the GMP buffer, half of its 2,048 entities
  localparam int unsigned FILL_TARGET = 1024;

  // Entities per slot per cycle, 25/288, with 20 fraction bits
  localparam int unsigned KT_W = 32;
  localparam logic [KT_W-1:0] KT_STEP = 32'd91022;

  // Fixed-point widths: kt Q12.8 for the product, slots Q7.8, product Q20.4,
  // fill in sixteenths of an entity
  localparam int unsigned KTQ_W = 20;
  localparam int unsigned MULT_W = KTQ_W + 3;
  localparam int unsigned PART_W = MULT_W + 3;
  localparam int unsigned PROD_W = 24;
  localparam int unsigned FILL16_W = 21;
  localparam int unsigned CORR_W = 22;
  localparam int unsigned RAW_W = 22;
  localparam int unsigned BOUND_W = 18;

  // Gain 1/8, with the rounding half of Cm folded in
  localparam int unsigned KP_SHIFT = 3;

  // JC(s+2) is out this many cycles after the frame start
  localparam int unsigned SEQUENCE_CYCLES = 7;
  localparam logic signed [CORR_W-1:0] CORR_OFFSET = CORR_W'(FILL_TARGET * 16 - 64);

  // ---------------------------------------------------------------------
  // Frame period in kt units: K x T_f, and its running average
  // ---------------------------------------------------------------------
  logic        [KT_W-1:0] kt_acc_r;
  logic        [KT_W-1:0] kt_meas_r;
  logic        [KT_W-1:0] kt_avg_r;
  logic signed [  KT_W:0] kt_diff_r;
  logic                   started_r;
  logic                   meas_ok_r;
  logic                   kt_init_r;
  logic        [     5:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kt_acc_r  <= '0;
      kt_meas_r <= '0;
      kt_avg_r  <= '0;
      kt_diff_r <= '0;
      started_r <= 1'b0;
      meas_ok_r <= 1'b0;
      kt_init_r <= 1'b0;
      step_r    <= '0;
    end else begin
      step_r <= {step_r[4:0], i_frame_start};

      // Stops at half range when frames stop, so a restart gives a long
      // period, not a short one. The top bit, not the carry, decides, which
      // keeps the adder alone in its stage.
      if (i_frame_start) kt_acc_r <= KT_STEP;
      else if (!kt_acc_r[KT_W-1]) kt_acc_r <= kt_acc_r + KT_STEP;

      if (i_frame_start) begin
        kt_meas_r <= kt_acc_r;
        meas_ok_r <= started_r;
        started_r <= 1'b1;
      end

      if (step_r[0]) kt_diff_r <= $signed({1'b0, kt_meas_r}) - $signed({1'b0, kt_avg_r});

      if (step_r[1] && meas_ok_r) begin
        kt_init_r <= 1'b1;
        if (kt_init_r) kt_avg_r <= KT_W'($signed({1'b0, kt_avg_r}) + (kt_diff_r >>> 3));
        else kt_avg_r <= kt_meas_r;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Slots two frames ahead: the steps that fall before frame s+2, stopped
  // at the target
  // ---------------------------------------------------------------------
  logic        [    SEQ_W-1:0] seq_next_r;
  logic        [    SEQ_W-1:0] seq_ahead_r;
  logic        [SLOTS_Q_W-1:0] sigma_r;
  logic signed [SLOTS_Q_W+2:0] sigma_now;
  logic signed [SLOTS_Q_W+2:0] sigma_step;
  logic signed [SLOTS_Q_W+2:0] sigma_target;
  logic signed [SLOTS_Q_W+2:0] sigma_one;
  logic signed [SLOTS_Q_W+2:0] sigma_two;
  logic signed [SLOTS_Q_W+2:0] rest_one;
  logic signed [SLOTS_Q_W+2:0] rest_two;
  logic                        steps_two;
  logic                        steps_one;
  logic signed [SLOTS_Q_W+2:0] sigma_pred;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_next_r  <= '0;
      seq_ahead_r <= '0;
    end else if (i_frame_start) begin
      seq_next_r  <= i_frame_seq + SEQ_W'(1);
      seq_ahead_r <= i_frame_seq + SEQ_W'(2);
    end
  end

  // One and two steps side by side, with the target checks on each, so that
  // the schedule compare only drives the final select
  always_comb begin
    sigma_now = $signed({3'b000, i_slots_q});
    sigma_step = $signed({{2{i_slot_step_q[SLOTS_Q_W]}}, i_slot_step_q});
    sigma_target = $signed({3'b000, i_slots_target, SLOT_FRAC_W'(0)});
    sigma_one = sigma_now + sigma_step;
    sigma_two = sigma_now + (sigma_step <<< 1);
    rest_one = sigma_target - sigma_one;
    rest_two = sigma_target - sigma_two;

    steps_two = !i_switch_armed || seq_ge(seq_next_r, i_switch_seq);
    steps_one = seq_ge(seq_ahead_r, i_switch_seq);

    if (steps_two) sigma_pred = sigma_two;
    else if (steps_one) sigma_pred = sigma_one;
    else sigma_pred = sigma_now;

    if (steps_two || steps_one) begin
      if ((i_slot_step_q > 0) && (sigma_target >= sigma_now) &&
          ((steps_two ? rest_two : rest_one) < 0))
        sigma_pred = sigma_target;
      if ((i_slot_step_q < 0) && (sigma_target <= sigma_now) &&
          ((steps_two ? rest_two : rest_one) > 0))
        sigma_pred = sigma_target;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sigma_r <= '0;
    end else if (step_r[0]) begin
      if (sigma_pred < 0) sigma_r <= '0;
      else if (sigma_pred > $signed({3'b000, {SLOTS_Q_W{1'b1}}})) sigma_r <= '1;
      else sigma_r <= SLOTS_Q_W'(sigma_pred);
    end
  end

  // ---------------------------------------------------------------------
  // Product slots x kt in three radix-8 rows
  // ---------------------------------------------------------------------
  logic [ KTQ_W-1:0] kt_q;
  logic [MULT_W-1:0] mult3_r;
  logic [MULT_W-1:0] mult5_r;
  logic [MULT_W-1:0] mult7_r;
  logic [PART_W-1:0] part_low_r;
  logic [PART_W-1:0] part_mid_r;
  logic [MULT_W-1:0] part_high_r;
  logic [  PART_W:0] part_sum_r;
  logic [PROD_W-1:0] product_r;

  assign kt_q = kt_avg_r[KT_W-1-:KTQ_W];

  function automatic logic [MULT_W-1:0] multiple(input logic [2:0] digit);
    case (digit)
      3'd0: return '0;
      3'd1: return MULT_W'(kt_q);
      3'd2: return MULT_W'({kt_q, 1'b0});
      3'd3: return mult3_r;
      3'd4: return MULT_W'({kt_q, 2'b00});
      3'd5: return mult5_r;
      3'd6: return {mult3_r[MULT_W-2:0], 1'b0};
      default: return mult7_r;
    endcase
  endfunction

  // The table is refreshed after this frame's product has read it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mult3_r <= '0;
      mult5_r <= '0;
      mult7_r <= '0;
    end else if (step_r[2]) begin
      mult3_r <= MULT_W'(kt_q) + MULT_W'({kt_q, 1'b0});
      mult5_r <= MULT_W'(kt_q) + MULT_W'({kt_q, 2'b00});
      mult7_r <= {kt_q, 3'b000} - MULT_W'(kt_q);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_low_r  <= '0;
      part_mid_r  <= '0;
      part_high_r <= '0;
      part_sum_r  <= '0;
      product_r   <= '0;
    end else begin
      if (step_r[1]) begin
        part_low_r  <= PART_W'(multiple(sigma_r[2:0])) + {multiple(sigma_r[5:3]), 3'b000};
        part_mid_r  <= PART_W'(multiple(sigma_r[8:6])) + {multiple(sigma_r[11:9]), 3'b000};
        part_high_r <= multiple(sigma_r[14:12]);
      end
      if (step_r[2]) part_sum_r <= (PART_W + 1)'(part_low_r >> 6) + (PART_W + 1)'(part_mid_r);
      if (step_r[3]) product_r <= PROD_W'(part_sum_r >> 6) + PROD_W'(part_high_r);
    end
  end

  // ---------------------------------------------------------------------
  // Fill error, with the NCO phase as the fraction of the next beat
  // ---------------------------------------------------------------------
  logic        [        15:0] fill_r;
  logic                       cont_r;
  logic        [  NCO_W-10:0] phase_top_r;
  logic        [        13:0] phase_x7_r;
  logic        [         6:0] phase16_r;
  logic        [FILL16_W-1:0] fill16_r;
  logic signed [  CORR_W-1:0] corr_r;

  // The phase counts 1/589,824 of a beat, so eight entities of it are
  // phase / 4,608 sixteenths of an entity; 7/64 x 65/64 stands for 1/9.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r      <= '0;
      cont_r      <= '0;
      phase_top_r <= '0;
      phase_x7_r  <= '0;
      phase16_r   <= '0;
      fill16_r    <= '0;
      corr_r      <= '0;
    end else begin
      if (i_frame_start) begin
        fill_r <= i_gmp_fill;
        cont_r <= i_cont_valid;
        phase_top_r <= i_nco_phase[NCO_W-1:9];
      end
      if (step_r[0]) phase_x7_r <= {phase_top_r, 3'b000} - 14'(phase_top_r);
      if (step_r[1]) phase16_r <= 7'((15'(phase_x7_r) + 15'(phase_x7_r >> 6)) >> 6);
      if (step_r[2]) fill16_r <= {1'b0, fill_r, 4'b0000} + FILL16_W'({cont_r, phase16_r});
      if (step_r[3]) corr_r <= ($signed({1'b0, fill16_r}) - CORR_OFFSET) >>> KP_SHIFT;
    end
  end

  // ---------------------------------------------------------------------
  // Member mask, parity field and P of frame s+2
  // ---------------------------------------------------------------------
  logic                 use_new_r;
  logic [MAX_PATHS-1:0] mask_r;
  par_t                 par_r;
  logic [          3:0] members_r;
  logic [     CM_W-1:0] p_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_new_r <= 1'b0;
      mask_r    <= '0;
      par_r     <= '0;
      members_r <= '0;
      p_r       <= '0;
    end else begin
      if (step_r[0]) use_new_r <= i_switch_armed & seq_ge(seq_ahead_r, i_switch_seq);
      if (step_r[1]) mask_r <= (use_new_r ? i_mask_new : i_mask_old) & PATH_MASK;
      if (step_r[1]) par_r <= use_new_r ? i_par_new : i_par_old;
      if (step_r[2]) members_r <= popcount8(mask_r);
      if (step_r[3]) p_r <= CM_W'((32'(members_r) << WORD_W) - (32'(members_r) << 1));
    end
  end

  // ---------------------------------------------------------------------
  // Cm: add the fill term, round, limit the step, then limit to P
  // ---------------------------------------------------------------------
  logic        [   CM_W-1:0] cm_last_r;
  logic signed [  RAW_W-1:0] raw_r;
  logic signed [BOUND_W-1:0] low_r;
  logic signed [BOUND_W-1:0] high_r;
  logic                      computed_r;
  jc_t                       jc_r;
  logic signed [  RAW_W-1:0] raw_sum;
  logic                      below_low;
  logic                      above_high;
  logic                      stepped_above_p;
  logic                      stepped_below_0;
  logic        [   CM_W-1:0] stepped;
  logic        [   CM_W-1:0] cm_new;

  assign raw_sum = RAW_W'(($signed({1'b0, product_r}) + (PROD_W + 1)'(corr_r)) >>> 4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_r  <= '0;
      low_r  <= '0;
      high_r <= '0;
    end else begin
      if (step_r[4]) raw_r <= raw_sum;
      if (step_r[3]) begin
        low_r  <= $signed({2'b00, cm_last_r}) - $signed(BOUND_W'(i_cfg.cm_step_max));
        high_r <= $signed({2'b00, cm_last_r}) + $signed(BOUND_W'(i_cfg.cm_step_max));
      end
    end
  end

  // All compares work on registered values in parallel
  always_comb begin
    below_low  = raw_r < RAW_W'(low_r);
    above_high = raw_r > RAW_W'(high_r);
    if (below_low) begin
      stepped         = CM_W'(low_r);
      stepped_above_p = low_r > $signed({2'b00, p_r});
      stepped_below_0 = low_r < 0;
    end else if (above_high) begin
      stepped         = CM_W'(high_r);
      stepped_above_p = high_r > $signed({2'b00, p_r});
      stepped_below_0 = 1'b0;
    end else begin
      stepped         = CM_W'(raw_r);
      stepped_above_p = raw_r > $signed(RAW_W'(p_r));
      stepped_below_0 = raw_r < 0;
    end
    if (stepped_above_p) cm_new = p_r;
    else if (stepped_below_0) cm_new = '0;
    else cm_new = stepped;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cm_last_r  <= '0;
      computed_r <= 1'b0;
      jc_r       <= '0;
    end else if (step_r[5]) begin
      cm_last_r  <= cm_new;
      computed_r <= 1'b1;
      jc_r.cm    <= cm_new;
      jc_r.mask  <= mask_r;
      jc_r.par   <= par_r;
    end
  end

  always_comb begin
    if (computed_r) begin
      o_jc_next = jc_r;
    end else begin
      o_jc_next      = '0;
      o_jc_next.mask = i_mask_old & PATH_MASK;
      o_jc_next.par  = i_par_old;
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
    else $fatal(1, "bl_gmp_ctl: FRAME_WORDS must be a power of two of at least 16");
    assert (SEQUENCE_CYCLES <= FRAME_WORDS / 2)
    else $fatal(1, "bl_gmp_ctl: the sequence does not fit half a frame");
  end

  // A frame lasts at least FRAME_WORDS cycles, so no computation is cut short
  property p_sequence_fits;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) i_frame_start |-> (step_r == '0);
  endproperty
  a_sequence_fits :
  assert property (p_sequence_fits);

  property p_cm_le_p;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      computed_r |-> (32'(o_jc_next.cm) <= (FRAME_WORDS - OH_WORDS) * 32'(popcount8(
        o_jc_next.mask
    )));
  endproperty
  a_cm_le_p :
  assert property (p_cm_le_p);

  property p_parity_apart;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      !(o_jc_next.par.valid && o_jc_next.mask[o_jc_next.par.idx]);
  endproperty
  a_parity_apart :
  assert property (p_parity_apart);

  // The step bound gives way only to Cm <= P. The bound is read at step 3,
  // two cycles before this check, so a change of cm_step_max in between is
  // not held against the plan.
  property p_cm_step;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd3)
      step_r[5] |-> ((32'(cm_new) <= 32'(cm_last_r) + 32'($past(i_cfg.cm_step_max, 2))) &&
                     (32'(cm_new) + 32'($past(i_cfg.cm_step_max, 2)) >= 32'(cm_last_r) || cm_new == p_r));
  endproperty
  a_cm_step :
  assert property (p_cm_step);
`endif

endmodule

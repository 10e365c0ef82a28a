// GMP control against its mutant copy, same inputs, outputs compared
module bl_mut_gmp_ctl
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input cfg_t                        i_cfg,
    input logic                        i_frame_start,
    input logic        [    SEQ_W-1:0] i_frame_seq,
    input logic                        i_cont_valid,
    input logic        [    NCO_W-1:0] i_nco_phase,
    input logic        [SLOTS_Q_W-1:0] i_slots_q,
    input logic signed [  SLOTS_Q_W:0] i_slot_step_q,
    input logic        [  SLOTS_W-1:0] i_slots_target,
    input logic        [         15:0] i_gmp_fill,
    input logic        [MAX_PATHS-1:0] i_mask_old,
    input logic        [MAX_PATHS-1:0] i_mask_new,
    input par_t                        i_par_old,
    input par_t                        i_par_new,
    input logic        [    SEQ_W-1:0] i_switch_seq,
    input logic                        i_switch_armed
);

  jc_t jc_original;
  jc_t jc_mutant;

  bl_gmp_ctl #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_original (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_frame_start (i_frame_start),
      .i_frame_seq   (i_frame_seq),
      .i_cont_valid  (i_cont_valid),
      .i_nco_phase   (i_nco_phase),
      .i_slots_q     (i_slots_q),
      .i_slot_step_q (i_slot_step_q),
      .i_slots_target(i_slots_target),
      .i_gmp_fill    (i_gmp_fill),
      .i_mask_old    (i_mask_old),
      .i_mask_new    (i_mask_new),
      .i_par_old     (i_par_old),
      .i_par_new     (i_par_new),
      .i_switch_seq  (i_switch_seq),
      .i_switch_armed(i_switch_armed),
      .o_jc_next     (jc_original)
  );

  bl_gmp_ctl_mutant #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_frame_start (i_frame_start),
      .i_frame_seq   (i_frame_seq),
      .i_cont_valid  (i_cont_valid),
      .i_nco_phase   (i_nco_phase),
      .i_slots_q     (i_slots_q),
      .i_slot_step_q (i_slot_step_q),
      .i_slots_target(i_slots_target),
      .i_gmp_fill    (i_gmp_fill),
      .i_mask_old    (i_mask_old),
      .i_mask_new    (i_mask_new),
      .i_par_old     (i_par_old),
      .i_par_new     (i_par_new),
      .i_switch_seq  (i_switch_seq),
      .i_switch_armed(i_switch_armed),
      .o_jc_next     (jc_mutant)
  );

`ifdef FORMAL
  logic       init_r = 1'b1;
  logic [4:0] step;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  assign step = u_original.step_r[4:0];

  `define SAME(name) (u_original.name == u_mutant.name)

  always_comb begin
    if (init_r) assume (!i_rst_n);

    if (!init_r) begin
      assert (jc_original == jc_mutant);

      // Registers with a reset
      assert (`SAME(step_r));
      assert (`SAME(started_r));
      assert (`SAME(meas_ok_r));
      assert (`SAME(kt_init_r));
      assert (`SAME(kt_avg_r));
      assert (`SAME(seq_next_r));
      assert (`SAME(seq_ahead_r));
      assert (`SAME(sigma_r));
      assert (`SAME(mult3_r));
      assert (`SAME(mult5_r));
      assert (`SAME(mult7_r));
      assert (`SAME(use_new_r));
      assert (`SAME(mask_r));
      assert (`SAME(par_r));
      assert (`SAME(members_r));
      assert (`SAME(p_r));
      assert (`SAME(raw_r));
      assert (`SAME(low_r));
      assert (`SAME(high_r));
      assert (`SAME(cm_last_r));
      assert (`SAME(computed_r));
      assert (`SAME(jc_r));

      // The period registers differ until the first measurement is dropped
      assert (!u_original.meas_ok_r || u_original.started_r);
      assert (!u_original.kt_init_r || u_original.meas_ok_r);
      if (u_original.started_r) assert (`SAME(kt_acc_r));
      if (u_original.meas_ok_r) assert (`SAME(kt_meas_r));
      if (u_original.kt_init_r) assert (`SAME(kt_diff_r));

      // Registers without a reset hold power-up values that differ between
      // the copies, so each is compared only in the steps that read it
      if (step[0]) assert (`SAME(phase_top_r));
      if (step[2:0] != '0) assert (`SAME(fill_r) && `SAME(cont_r));
      if (step[1]) assert (`SAME(phase_x7_r));
      if (step[2]) assert (`SAME(phase16_r));
      if (step[2]) assert (`SAME(part_low_r) && `SAME(part_mid_r));
      if (step[3:2] != '0) assert (`SAME(part_high_r));
      if (step[3]) assert (`SAME(part_sum_r) && `SAME(fill16_r));
      if (step[4]) assert (`SAME(product_r) && `SAME(corr_r));
    end
  end

  `undef SAME
`endif

endmodule

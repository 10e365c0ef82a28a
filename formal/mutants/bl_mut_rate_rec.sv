// Rate recovery against its mutant copy, same inputs, outputs compared
module bl_mut_rate_rec
  import bl_pkg::*;
#(
    parameter int unsigned FRAME_WORDS = 512
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input cfg_t            i_cfg,
    input logic            i_frame,
    input logic [CM_W-1:0] i_frame_cm,
    input logic            i_frame_lost,
    input logic [    15:0] i_fill
);

  logic rd_en_original;
  logic rd_en_mutant;

  bl_rate_rec #(
      .FRAME_WORDS(FRAME_WORDS)
  ) u_original (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_frame     (i_frame),
      .i_frame_cm  (i_frame_cm),
      .i_frame_lost(i_frame_lost),
      .i_fill      (i_fill),
      .o_rd_en     (rd_en_original)
  );

  bl_rate_rec_mutant #(
      .FRAME_WORDS(FRAME_WORDS)
  ) u_mutant (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_frame     (i_frame),
      .i_frame_cm  (i_frame_cm),
      .i_frame_lost(i_frame_lost),
      .i_fill      (i_fill),
      .o_rd_en     (rd_en_mutant)
  );

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  `define SAME(name) (u_original.name == u_mutant.name)

  always_comb begin
    if (init_r) assume (!i_rst_n);

    if (!init_r) begin
      assert (rd_en_original == rd_en_mutant);

      // Register correspondence
      assert (`SAME(state_r));
      assert (`SAME(upd_r));
      assert (`SAME(period_r));
      assert (`SAME(seen_r));
      assert (`SAME(tf_r));
      assert (`SAME(tf_cap_r));
      assert (`SAME(measured_r));
      assert (`SAME(cm_r));
      assert (`SAME(lost_r));
      assert (`SAME(stretched_r));
      assert (`SAME(fill_r));
      assert (`SAME(err_r));
      assert (`SAME(p_term_r));
      assert (`SAME(i_term_r));
      assert (`SAME(integ_r));
      assert (`SAME(delta_r));
      assert (`SAME(rate_raw_r));
      assert (`SAME(starved_r));
      assert (`SAME(rate_q8_r));
      assert (`SAME(acc_r));

      // The DDA pair takes its reset value from tf_r before tf_r is reset, so
      // it is only equal from the first filling cycle on, which comes before
      // any read
      if (u_original.state_r == 1'b1) begin
        assert (`SAME(modulus_r));
        assert (`SAME(step_over_r));
      end

      // The two clamps differ only at a zero modulus, which needs tf_r at 0
      assert (u_original.tf_r >= 18'(FRAME_WORDS));
      assert (u_original.tf_cap_r >= 19'(FRAME_WORDS));
    end
  end

  `undef SAME
`endif

endmodule

// Cover points of the justification control
module bl_gmp_ctl_cov (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_frame_start,
    input logic [bl_pkg::SEQ_W-1:0] i_frame_seq,
    input logic signed [bl_pkg::SLOTS_Q_W:0] i_slot_step_q,
    input logic [bl_pkg::SEQ_W-1:0] i_switch_seq,
    input logic                     i_switch_armed
);

  // Nothing counts before the first reset edge, when every register may hold a random
  // value, nor at the edge after it, where $rose and $fell still look at that state.
  logic [1:0] reset_seen_r;
  logic       counting;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = i_rst_n && reset_seen_r[1];

  gmp_ctl_member_switch: cover property (@(posedge i_clk) disable iff (!counting)
      i_frame_start && i_switch_armed && (i_frame_seq == i_switch_seq));

  // Sequence wrap while the slots ramp
  logic top_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) top_half_r <= 1'b0;
    else if (i_frame_start) top_half_r <= i_frame_seq[bl_pkg::SEQ_W-1];
  end

  gmp_ctl_seq_wrap_in_ramp: cover property (@(posedge i_clk) disable iff (!counting)
      i_frame_start && top_half_r && !i_frame_seq[bl_pkg::SEQ_W-1] && i_slot_step_q != '0);
endmodule

bind bl_gmp_ctl bl_gmp_ctl_cov u_gmp_ctl_cov (.*);

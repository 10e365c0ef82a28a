// Cover points of the justification control
module bl_gmp_ctl_cov (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_frame_start,
    input logic [bl_pkg::SEQ_W-1:0] i_frame_seq,
    input logic [bl_pkg::SEQ_W-1:0] i_switch_seq,
    input logic                     i_switch_armed
);
  gmp_ctl_member_switch: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_start && i_switch_armed && (i_frame_seq == i_switch_seq));
endmodule

bind bl_gmp_ctl bl_gmp_ctl_cov u_gmp_ctl_cov (.*);

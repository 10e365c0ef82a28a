// Cover points of the demapper
module bl_gmp_demap_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_frame,
    input logic o_frame_lost,
    input logic o_evt_overflow,
    input logic o_evt_underflow
);
  gmp_demap_frame_lost: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_frame && o_frame_lost);
  gmp_demap_overflow: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_overflow);
  gmp_demap_underflow: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_underflow);
endmodule

bind bl_gmp_demap bl_gmp_demap_cov u_gmp_demap_cov (.*);

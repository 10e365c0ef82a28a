// Cover points of the demapper
module bl_gmp_demap_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_frame,
    input logic o_frame_lost,
    input logic o_evt_overflow,
    input logic o_evt_underflow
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

  gmp_demap_frame_lost: cover property (@(posedge i_clk) disable iff (!counting) o_frame && o_frame_lost);
  gmp_demap_overflow: cover property (@(posedge i_clk) disable iff (!counting) o_evt_overflow);
  gmp_demap_underflow: cover property (@(posedge i_clk) disable iff (!counting) o_evt_underflow);
endmodule

bind bl_gmp_demap bl_gmp_demap_cov u_gmp_demap_cov (.*);

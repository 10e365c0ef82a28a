// Cover points of the commit checks
module bl_resize_check_cov (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_start,
    input logic [bl_pkg::SLOPE_W-1:0]  i_slope,
    input logic                        o_done,
    input logic                        o_pass,
    input logic                        o_slope_ok
);
  import bl_pkg::*;

  // Nothing counts before the first reset edge, when every register may hold a random
  // value, nor at the edge after it.
  logic [1:0] reset_seen_r;
  logic       counting;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = i_rst_n && reset_seen_r[1];

  // A check that refused only the slope, started again at once with half of it. Only the
  // automatic request retries that way.
  logic [SLOPE_W-1:0] slope_r;
  logic               slope_refused_r;

  always_ff @(posedge i_clk) begin
    if (i_start) slope_r <= i_slope;
    slope_refused_r <= o_done && o_pass && !o_slope_ok;
  end

  resize_slope_halved: cover property (@(posedge i_clk) disable iff (!counting)
      i_start && slope_refused_r && slope_r > SLOPE_W'(1) && i_slope == slope_r >> 1);
endmodule

bind bl_resize_check bl_resize_check_cov u_resize_check_cov (.*);

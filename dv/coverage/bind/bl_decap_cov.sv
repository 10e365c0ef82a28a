// Cover points of the packet delineation
module bl_decap_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_egr_tvalid,
    input logic o_egr_tlast,
    input logic o_egr_tuser,
    input logic o_locked,
    input logic o_evt_hec_err,
    input logic o_evt_overflow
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

  decap_lock: cover property (@(posedge i_clk) disable iff (!counting) $rose(o_locked));
  decap_rehunt: cover property (@(posedge i_clk) disable iff (!counting) $fell(o_locked));
  decap_hec_err: cover property (@(posedge i_clk) disable iff (!counting) o_evt_hec_err);
  decap_pkt_marked: cover property (@(posedge i_clk) disable iff (!counting)
      o_egr_tvalid && o_egr_tlast && o_egr_tuser);
  decap_overflow: cover property (@(posedge i_clk) disable iff (!counting) o_evt_overflow);
endmodule

bind bl_decap bl_decap_cov u_decap_cov (.*);

// Cover points of the ingress pacer and encapsulator
module bl_encap_pace_cov (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ing_tvalid,
    input logic o_ing_tready,
    input logic o_evt_pkt_drop
);
  encap_drop: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_pkt_drop);
  encap_backpressure: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ing_tvalid && !o_ing_tready);
endmodule

bind bl_encap_pace bl_encap_pace_cov u_encap_pace_cov (.*);

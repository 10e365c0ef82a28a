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
  decap_lock: cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_locked));
  decap_rehunt: cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(o_locked));
  decap_hec_err: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_hec_err);
  decap_pkt_marked: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_egr_tvalid && o_egr_tlast && o_egr_tuser);
  decap_overflow: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_overflow);
endmodule

bind bl_decap bl_decap_cov u_decap_cov (.*);

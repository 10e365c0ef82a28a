// Cover points of the merge
module bl_reasm_cov #(
    parameter int unsigned NUM_PATHS = 8
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 o_pay_first,
    input logic [    SEQ_W-1:0] o_pay_seq,
    input logic                 o_realign_req,
    input logic                 o_far_req_ok,
    input logic                 o_far_rsp_ok,
    input logic [NUM_PATHS-1:0] o_evt_jc_crc_err,
    input logic [NUM_PATHS-1:0] o_evt_id_bad,
    input logic                 o_evt_jc_lost
);
  import bl_pkg::SEQ_W;

  reasm_jc_lost: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_jc_lost);
  reasm_jc_crc_err: cover property (@(posedge i_clk) disable iff (!i_rst_n) |o_evt_jc_crc_err);
  reasm_id_bad: cover property (@(posedge i_clk) disable iff (!i_rst_n) |o_evt_id_bad);
  reasm_realign_req: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_realign_req);
  reasm_far_req: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_far_req_ok);
  reasm_far_rsp: cover property (@(posedge i_clk) disable iff (!i_rst_n) o_far_rsp_ok);

  // Sequence wrap: a frame numbered zero follows one of the top half
  logic top_half_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) top_half_r <= 1'b0;
    else if (o_pay_first) top_half_r <= o_pay_seq[SEQ_W-1];
  end
  reasm_seq_wrap: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pay_first && top_half_r && !o_pay_seq[SEQ_W-1]);
endmodule

bind bl_reasm bl_reasm_cov #(.NUM_PATHS(NUM_PATHS)) u_reasm_cov (.*);

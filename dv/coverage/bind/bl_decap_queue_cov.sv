// Cover points of the egress queue
module bl_decap_queue_cov (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [2:0] i_push_valid,
    input logic       o_egr_tvalid,
    input logic       o_evt_overflow
);
  // Beats in the queue and the egress register when full
  localparam int unsigned CAPACITY = 264;

  // Nothing counts before the first reset edge, when every register may hold a random
  // value.
  logic [1:0] reset_seen_r;
  logic       counting;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = i_rst_n && reset_seen_r[1];

  // Beats in, less beats out, is the fill as long as no overflow has dropped any beat since
  // the reset, so the count stops at the first overflow.
  logic [15:0] fill_r;
  logic        overflowed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r       <= '0;
      overflowed_r <= 1'b0;
    end else begin
      fill_r <= fill_r + 16'(i_push_valid[0]) + 16'(i_push_valid[1]) + 16'(i_push_valid[2])
          - 16'(o_egr_tvalid);
      if (o_evt_overflow) overflowed_r <= 1'b1;
    end
  end

  decap_queue_half: cover property (@(posedge i_clk) disable iff (!counting)
      !overflowed_r && 32'(fill_r) > CAPACITY / 2);
endmodule

bind bl_decap_queue bl_decap_queue_cov u_decap_queue_cov (.*);

// Cover points of the ingress pacer and encapsulator
module bl_encap_pace_cov (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_ing_tvalid,
    input logic                      o_ing_tready,
    input logic [bl_pkg::KEEP_W-1:0] i_ing_tkeep,
    input logic                      i_ing_tlast,
    input logic                      o_evt_pkt_drop
);
  import bl_pkg::*;

  localparam int unsigned MAX_BEATS = PKT_MAX_BYTES / BEAT_BYTES;

  // Nothing counts before the first reset edge, when every register may hold a random
  // value, nor at the edge after it, where $rose and $fell still look at that state.
  logic [1:0] reset_seen_r;
  logic       counting;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = i_rst_n && reset_seen_r[1];

  encap_drop: cover property (@(posedge i_clk) disable iff (!counting) o_evt_pkt_drop);
  encap_backpressure: cover property (@(posedge i_clk) disable iff (!counting)
      i_ing_tvalid && !o_ing_tready);

  // Class of each beat taken from the client, from the packet limits, for the drop that
  // follows it by one cycle
  logic          accept;
  logic [7:0]    beats_r;
  logic          contiguous;
  logic          short_r;
  logic          long_r;
  logic          holed_r;

  assign accept     = i_ing_tvalid && o_ing_tready;
  assign contiguous = i_ing_tkeep[0] && ((i_ing_tkeep & (i_ing_tkeep + 1'b1)) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_r <= '0;
      short_r <= 1'b0;
      long_r  <= 1'b0;
      holed_r <= 1'b0;
    end else begin
      short_r <= accept && i_ing_tlast && beats_r == '0 && !i_ing_tkeep[PKT_MIN_BYTES-1];
      long_r  <= accept && 32'(beats_r) >= MAX_BEATS;
      holed_r <= accept && (i_ing_tlast ? !contiguous : i_ing_tkeep != '1);
      if (accept) beats_r <= i_ing_tlast ? '0 : (beats_r == '1 ? beats_r : beats_r + 1'b1);
    end
  end

  encap_drop_short: cover property (@(posedge i_clk) disable iff (!counting)
      o_evt_pkt_drop && short_r);
  encap_drop_long: cover property (@(posedge i_clk) disable iff (!counting)
      o_evt_pkt_drop && long_r);
  encap_drop_holed: cover property (@(posedge i_clk) disable iff (!counting)
      o_evt_pkt_drop && holed_r);
endmodule

bind bl_encap_pace bl_encap_pace_cov u_encap_pace_cov (.*);

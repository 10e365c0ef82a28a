// Cover points of the frame alignment
module bl_rx_align_cov (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    o_locked,
    input logic                    o_evt_frame,
    input logic [bl_pkg::SEQ_W-1:0] o_wr_seq,
    input logic                    o_wr_gap,
    input logic                    o_wr_confirm,
    input logic                    o_evt_align_err,
    input logic                    o_evt_id_mismatch,
    input logic                    o_evt_los
);
  import bl_pkg::SEQ_W;

  // Nothing counts before the first reset edge, when every register may hold a random
  // value, nor at the edge after it, where $rose and $fell still look at that state.
  logic [1:0] reset_seen_r;
  logic       counting;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = i_rst_n && reset_seen_r[1];

  rx_align_lock: cover property (@(posedge i_clk) disable iff (!counting) $rose(o_locked));
  rx_align_unlock: cover property (@(posedge i_clk) disable iff (!counting) $fell(o_locked));
  rx_align_align_err: cover property (@(posedge i_clk) disable iff (!counting) o_evt_align_err);
  rx_align_id_mismatch: cover property (@(posedge i_clk) disable iff (!counting) o_evt_id_mismatch);
  rx_align_los: cover property (@(posedge i_clk) disable iff (!counting) o_evt_los);
  rx_align_pause: cover property (@(posedge i_clk) disable iff (!counting) o_wr_gap);
  rx_align_pause_confirmed: cover property (@(posedge i_clk) disable iff (!counting)
      o_wr_gap ##[1:$] o_wr_confirm);

  // Sequence wrap in lock
  logic top_half_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) top_half_r <= 1'b0;
    else if (o_evt_frame) top_half_r <= o_wr_seq[SEQ_W-1];
  end
  rx_align_seq_wrap: cover property (@(posedge i_clk) disable iff (!counting)
      o_locked && o_evt_frame && top_half_r && !o_wr_seq[SEQ_W-1]);
endmodule

bind bl_rx_align bl_rx_align_cov u_rx_align_cov (.*);

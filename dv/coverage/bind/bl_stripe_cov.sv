// Cover points of the striper
module bl_stripe_cov #(
    parameter int unsigned NUM_PATHS = 8
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input bl_pkg::jc_t              i_jc_next,
    input logic                     o_frame_start,
    input logic [bl_pkg::SEQ_W-1:0] o_frame_seq,
    input logic [    NUM_PATHS-1:0] o_tx_valid,
    input logic [    NUM_PATHS-1:0] i_tx_ready,
    input logic [    NUM_PATHS-1:0] o_evt_underrun,
    input logic [    NUM_PATHS-1:0] o_evt_stuck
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

  stripe_underrun: cover property (@(posedge i_clk) disable iff (!counting) |o_evt_underrun);
  stripe_stuck: cover property (@(posedge i_clk) disable iff (!counting) |o_evt_stuck);
  stripe_all_paths_move: cover property (@(posedge i_clk) disable iff (!counting)
      (o_tx_valid & i_tx_ready) == '1);

  // Sequence wrap
  logic top_half_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) top_half_r <= 1'b0;
    else if (o_frame_start) top_half_r <= o_frame_seq[SEQ_W-1];
  end
  stripe_seq_wrap: cover property (@(posedge i_clk) disable iff (!counting)
      o_frame_start && top_half_r && !o_frame_seq[SEQ_W-1]);

  // Frames sent over one, two and four members
  stripe_members_1: cover property (@(posedge i_clk) disable iff (!counting)
      o_frame_start && $countones(i_jc_next.mask) == 1);
  stripe_members_2: cover property (@(posedge i_clk) disable iff (!counting)
      o_frame_start && $countones(i_jc_next.mask) == 2);
  stripe_members_4: cover property (@(posedge i_clk) disable iff (!counting)
      o_frame_start && $countones(i_jc_next.mask) == 4);

  // Parity added and removed
  logic parity_taken_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) parity_taken_r <= 1'b0;
    else if (o_frame_start) parity_taken_r <= i_jc_next.par.valid;
  end
  stripe_parity_added: cover property (@(posedge i_clk) disable iff (!counting)
      o_frame_start && i_jc_next.par.valid && !parity_taken_r);
  stripe_parity_removed: cover property (@(posedge i_clk) disable iff (!counting)
      o_frame_start && !i_jc_next.par.valid && parity_taken_r);
endmodule

bind bl_stripe bl_stripe_cov #(.NUM_PATHS(NUM_PATHS)) u_stripe_cov (.*);

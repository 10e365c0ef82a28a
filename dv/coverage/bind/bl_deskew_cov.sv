// Cover points of the deskew
module bl_deskew_cov #(
    parameter int unsigned NUM_PATHS = 8
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input bl_pkg::cfg_t              i_cfg,
    input logic      [NUM_PATHS-1:0] i_locked,
    input logic      [NUM_PATHS-1:0] i_members,
    input bl_pkg::par_t              i_parity,
    input logic      [NUM_PATHS-1:0] i_wr_gap,
    input logic                      o_row_valid,
    input logic      [NUM_PATHS-1:0] o_row_path_valid,
    input logic                      o_aligned,
    input logic      [NUM_PATHS-1:0] o_evt_oor,
    input logic                      o_evt_realign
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

  logic [NUM_PATHS-1:0] members;
  assign members = i_members & i_locked;

  deskew_aligned_min: cover property (@(posedge i_clk) disable iff (!counting)
      $rose(o_aligned) && !i_cfg.deskew_fixed);
  deskew_aligned_fixed: cover property (@(posedge i_clk) disable iff (!counting)
      $rose(o_aligned) && i_cfg.deskew_fixed);
  deskew_out_of_range: cover property (@(posedge i_clk) disable iff (!counting) |o_evt_oor);
  deskew_realign: cover property (@(posedge i_clk) disable iff (!counting) o_evt_realign);
  deskew_realign_min: cover property (@(posedge i_clk) disable iff (!counting)
      o_evt_realign && !i_cfg.deskew_fixed);
  deskew_realign_fixed: cover property (@(posedge i_clk) disable iff (!counting)
      o_evt_realign && i_cfg.deskew_fixed);
  deskew_member_invalid: cover property (@(posedge i_clk) disable iff (!counting)
      o_aligned && o_row_valid && ((members & ~o_row_path_valid) != '0));
  deskew_pause: cover property (@(posedge i_clk) disable iff (!counting)
      o_aligned && ((i_wr_gap & i_locked) != '0));
  deskew_member_down: cover property (@(posedge i_clk) disable iff (!counting)
      o_aligned && ((i_members & i_cfg.rx_path_enable[NUM_PATHS-1:0] & ~i_locked) != '0));
  deskew_out_of_range_parity: cover property (@(posedge i_clk) disable iff (!counting)
      |o_evt_oor && i_parity.valid && !i_cfg.deskew_fixed);

  // Rows with the parity path valid
  logic parity_valid;
  always_comb begin
    parity_valid = 1'b0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (i_parity.valid && 32'(i_parity.idx) == p && o_row_path_valid[p]) parity_valid = 1'b1;
    end
  end
  deskew_parity_row: cover property (@(posedge i_clk) disable iff (!counting)
      o_aligned && o_row_valid && parity_valid);
endmodule

bind bl_deskew bl_deskew_cov #(.NUM_PATHS(NUM_PATHS)) u_deskew_cov (.*);

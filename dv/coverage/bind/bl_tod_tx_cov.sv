// Cover points of the choice of the time path k
module bl_tod_tx_cov #(
    parameter int unsigned NUM_PATHS = 8
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_tod_en,
    input logic            [bl_pkg::PATH_IDX_W-1:0] i_tod_path,
    input logic                                    i_turn,
    input logic            [     bl_pkg::SEQ_W-1:0] i_turn_seq,
    input logic            [         NUM_PATHS-1:0] i_sending,
    input bl_pkg::report_t                         i_own_report,
    input logic            [ bl_pkg::MAX_PATHS-1:0] i_far_rdef,
    input logic                                    o_tm_valid,
    input logic            [bl_pkg::PATH_IDX_W-1:0] o_tm_path,
    input logic            [bl_pkg::PATH_IDX_W-1:0] o_path,
    input logic                                    o_path_valid
);
  import bl_pkg::*;

  // Nothing counts before the first reset edge, nor at the edge after it. A later transmit
  // reset does not stop the count, so that the point of the reset itself can be seen.
  logic [1:0] reset_seen_r;
  logic       counting;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = reset_seen_r[1];

  // The masks of the choice, padded to eight paths
  logic [MAX_PATHS-1:0] sending_all;
  logic [MAX_PATHS-1:0] own_bad;

  always_comb begin
    sending_all                = '0;
    sending_all[NUM_PATHS-1:0] = i_sending;
    own_bad                    = i_own_report.rv ? i_own_report.rdef : '1;
  end

  // Turn of a time frame, and what the last one chose
  logic                  time_turn;
  logic [PATH_IDX_W-1:0] old_path;
  logic                  old_valid;
  logic                  old_en_r;
  logic [PATH_IDX_W-1:0] old_pref_r;
  logic                  moved;

  assign time_turn = i_rst_n && i_turn && i_turn_seq[TOD_MF_BITS-1:0] == '0;
  assign old_path  = o_path;
  assign old_valid = o_path_valid;
  assign moved     = old_valid && (!o_tm_valid || o_tm_path != old_path);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_en_r   <= 1'b0;
      old_pref_r <= '0;
    end else if (time_turn) begin
      old_en_r   <= i_tod_en;
      old_pref_r <= i_tod_path;
    end
  end

  // k leaves its path, by the first cause that applies
  tod_k_removed: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && i_tod_en && moved && !sending_all[old_path]);
  tod_k_rx_failed: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && i_tod_en && moved && sending_all[old_path] && i_own_report.rv &&
      i_own_report.rdef[old_path]);
  tod_k_own_report_invalid: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && i_tod_en && moved && sending_all[old_path] && !i_own_report.rv);
  tod_k_tx_failed: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && i_tod_en && moved && sending_all[old_path] && !own_bad[old_path] &&
      i_far_rdef[old_path] && i_far_rdef != '1);
  tod_k_far_report_unknown: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && i_tod_en && old_valid && i_far_rdef == '1);

  // k comes to a path: back to tod_path once it is good again, to tod_path after software
  // changed it, or to the lowest good path while tod_path is not good
  tod_k_added: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && old_valid && o_tm_valid && old_path != o_tm_path &&
      o_tm_path == i_tod_path && i_tod_path == old_pref_r);
  tod_k_config: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && old_valid && o_tm_valid && old_path != o_tm_path &&
      o_tm_path == i_tod_path && i_tod_path != old_pref_r);
  tod_k_fallback: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && o_tm_valid && o_tm_path != i_tod_path);
  tod_k_fallback_moved: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && old_valid && o_tm_valid && old_path != o_tm_path &&
      o_tm_path != i_tod_path);

  // No k at all, and k again after none
  tod_k_none: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && i_tod_en && old_en_r && !o_tm_valid);
  tod_k_regained: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && old_en_r && !old_valid && o_tm_valid);
  tod_k_disabled: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && old_valid && !i_tod_en);
  tod_k_enabled: cover property (@(posedge i_clk) disable iff (!counting)
      time_turn && !old_en_r && i_tod_en && o_tm_valid);

  // A transmit reset clears k
  logic k_held_r;

  always @(posedge i_clk) k_held_r <= old_valid;

  tod_k_tx_reset: cover property (@(posedge i_clk) disable iff (!counting) !i_rst_n && k_held_r);
endmodule

bind bl_tod_tx bl_tod_tx_cov #(.NUM_PATHS(NUM_PATHS)) u_tod_tx_cov (.*);

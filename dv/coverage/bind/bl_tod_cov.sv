// Cover points of the time-of-day transfer: the outcome of each message, and K as received
module bl_tod_cov (
    input logic                                        i_clk,
    input logic                                        i_tx_rst_n,
    input logic                                        i_rx_rst_n,
    input bl_pkg::tod_status_t                         o_status,
    input bl_pkg::tod_evt_t                            o_evt
);
  import bl_pkg::*;

  // Nothing counts before the first reset edge, nor at the edge after it
  logic [1:0] reset_seen_r;
  logic       counting;
  logic       running;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_tx_rst_n || !i_rx_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = reset_seen_r[1];
  assign running  = i_tx_rst_n && i_rx_rst_n;

  // Outcome of each completed message, one counter each
  tod_sample: cover property (@(posedge i_clk) disable iff (!counting) running && o_evt.sample);
  tod_msg_drop: cover property (@(posedge i_clk) disable iff (!counting)
      running && o_evt.msg_drop);
  tod_no_stamp: cover property (@(posedge i_clk) disable iff (!counting)
      running && o_evt.no_stamp);
  tod_stamp_path: cover property (@(posedge i_clk) disable iff (!counting)
      running && o_evt.stamp_path);
  tod_fwd_invalid: cover property (@(posedge i_clk) disable iff (!counting)
      running && o_evt.fwd_invalid);
  tod_fwd_stale: cover property (@(posedge i_clk) disable iff (!counting)
      running && o_evt.fwd_stale);
  tod_fwd_mismatch: cover property (@(posedge i_clk) disable iff (!counting)
      running && o_evt.fwd_mismatch);
  tod_path_diff: cover property (@(posedge i_clk) disable iff (!counting)
      running && o_evt.path_diff);
  tod_step: cover property (@(posedge i_clk) disable iff (!counting) running && o_evt.step);

  // The time path of the receive direction, K of the far end's messages
  tod_rx_k_changed: cover property (@(posedge i_clk) disable iff (!counting)
      running && o_status.rx_path_valid && $changed(o_status.rx_path));
endmodule

bind bl_tod bl_tod_cov u_tod_cov (.*);

// Cover points of the resize control
module bl_resize_cov (
    input logic                                i_clk,
    input logic                                i_tx_rst_n,
    input bl_pkg::cmd_t                        i_cmd,
    input logic         [bl_pkg::SLOTS_Q_W-1:0] o_slots_q,
    input logic         [bl_pkg::MAX_PATHS-1:0] o_mask_old,
    input bl_pkg::par_t                        o_par_old,
    input bl_pkg::msg_t                        o_req_msg,
    input bl_pkg::rsz_status_t                 o_status
);
  import bl_pkg::*;

  // Nothing counts before the first reset edge, when every register may hold a random
  // value, nor at the edge after it, where $past still looks at that state.
  logic [1:0] reset_seen_r;
  logic       counting;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_tx_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = i_tx_rst_n && reset_seen_r[1];

  // Outcomes
  logic result;
  assign result = o_status.result_pulse;

  resize_done: cover property (@(posedge i_clk) disable iff (!counting)
      result && o_status.result == RSZ_DONE);
  resize_nacked: cover property (@(posedge i_clk) disable iff (!counting)
      result && o_status.result == RSZ_NACKED);
  resize_timeout: cover property (@(posedge i_clk) disable iff (!counting)
      result && o_status.result == RSZ_TIMEOUT);

  // A commit while a reconfiguration is open is refused in the next cycle
  resize_refused_busy: cover property (@(posedge i_clk) disable iff (!counting)
      result && o_status.result == RSZ_REFUSED && $past(i_cmd.commit && o_status.busy));

  // Members in force gained or lost a path while the container runs. The bring-up from an
  // empty mask is not counted.
  logic [MAX_PATHS-1:0] mask_prev_r;

  always_ff @(posedge i_clk) mask_prev_r <= o_mask_old;

  resize_path_added: cover property (@(posedge i_clk) disable iff (!counting)
      mask_prev_r != '0 && (o_mask_old & ~mask_prev_r) != '0 && o_slots_q != '0);
  resize_path_removed: cover property (@(posedge i_clk) disable iff (!counting)
      o_mask_old != '0 && (mask_prev_r & ~o_mask_old) != '0 && o_slots_q != '0);

  // Parity in force added, removed or moved by a PREQ
  par_t par_prev_r;

  always_ff @(posedge i_clk) par_prev_r <= o_par_old;

  resize_preq_sent: cover property (@(posedge i_clk) disable iff (!counting)
      o_req_msg.mtype == MSG_PREQ);
  resize_parity_added: cover property (@(posedge i_clk) disable iff (!counting)
      !par_prev_r.valid && o_par_old.valid && o_slots_q != '0);
  resize_parity_removed: cover property (@(posedge i_clk) disable iff (!counting)
      par_prev_r.valid && !o_par_old.valid);
  resize_parity_moved: cover property (@(posedge i_clk) disable iff (!counting)
      par_prev_r.valid && o_par_old.valid && par_prev_r.idx != o_par_old.idx);
endmodule

bind bl_resize bl_resize_cov u_resize_cov (.*);

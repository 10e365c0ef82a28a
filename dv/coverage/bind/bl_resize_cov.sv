// Cover points of the resize control
module bl_resize_cov (
    input logic                                i_clk,
    input logic                                i_tx_rst_n,
    input bl_pkg::cmd_t                        i_cmd,
    input logic         [bl_pkg::SLOTS_Q_W-1:0] o_slots_q,
    input logic         [bl_pkg::MAX_PATHS-1:0] o_mask_old,
    input bl_pkg::par_t                        o_par_old,
    input bl_pkg::msg_t                        o_req_msg,
    input bl_pkg::rsz_status_t                 o_status,
    input bl_pkg::auto_status_t                o_auto_status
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

  // Automatic shrink outcomes
  auto_removal_done: cover property (@(posedge i_clk) disable iff (!counting)
      o_auto_status.evt_done && !o_auto_status.par_removed && o_auto_status.removed != '0);
  auto_parity_removal_done: cover property (@(posedge i_clk) disable iff (!counting)
      o_auto_status.evt_done && o_auto_status.par_removed);
  auto_impossible: cover property (@(posedge i_clk) disable iff (!counting)
      o_auto_status.evt_impossible);
  auto_refused: cover property (@(posedge i_clk) disable iff (!counting)
      o_auto_status.evt_refused);
  auto_nacked: cover property (@(posedge i_clk) disable iff (!counting)
      o_auto_status.evt_nacked);
  auto_timeout: cover property (@(posedge i_clk) disable iff (!counting)
      o_auto_status.evt_timeout);

  // An automatic request is taken when AUTO_STATUS opens or shows an impossible target, and
  // that is when PREEMPT shows what happened to the reconfiguration before it. A preemption
  // with REQ or PREQ on the channel in its last cycle was aborted after the request went out.
  logic open_prev_r;
  logic req_prev_r;
  logic after_req_r;
  logic timeout_seen_r;
  logic auto_take;

  assign auto_take = (o_auto_status.open && !open_prev_r) || o_auto_status.evt_impossible;

  always_ff @(posedge i_clk) begin
    open_prev_r <= o_auto_status.open;
    req_prev_r  <= o_req_msg.mtype inside {MSG_REQ, MSG_PREQ};
    if (!i_tx_rst_n) begin
      after_req_r    <= 1'b0;
      timeout_seen_r <= 1'b0;
    end else begin
      if (result && o_status.result == RSZ_PREEMPTED) after_req_r <= req_prev_r;
      if (o_auto_status.evt_timeout) timeout_seen_r <= 1'b1;
      else if (auto_take) timeout_seen_r <= 1'b0;
    end
  end

  auto_retry_after_timeout: cover property (@(posedge i_clk) disable iff (!counting)
      auto_take && timeout_seen_r);

  // Preemption of the open reconfiguration
  auto_preempt_aborted_check: cover property (@(posedge i_clk) disable iff (!counting)
      auto_take && o_auto_status.preempt == PREEMPT_ABORTED && !after_req_r);
  auto_preempt_aborted_req: cover property (@(posedge i_clk) disable iff (!counting)
      auto_take && o_auto_status.preempt == PREEMPT_ABORTED && after_req_r);
  auto_preempt_stopped: cover property (@(posedge i_clk) disable iff (!counting)
      auto_take && o_auto_status.preempt == PREEMPT_STOPPED);
  auto_preempt_waited: cover property (@(posedge i_clk) disable iff (!counting)
      auto_take && o_auto_status.preempt == PREEMPT_WAITED);
  auto_preempt_auto: cover property (@(posedge i_clk) disable iff (!counting)
      auto_take && o_auto_status.preempt != PREEMPT_NONE && !o_auto_status.preempt_sw);
  auto_result_preempted: cover property (@(posedge i_clk) disable iff (!counting)
      result && o_status.result == RSZ_PREEMPTED);

  // A preempted request's number taken over by the automatic one, seen on the
  // channel as a new target under the same number with no ABORT between
  auto_takeover: cover property (@(posedge i_clk) disable iff (!counting)
      $past(o_req_msg.mtype) inside {MSG_REQ, MSG_PREQ} && o_req_msg.mtype inside {MSG_REQ, MSG_PREQ} &&
      o_req_msg.txn == $past(o_req_msg.txn) &&
      (o_req_msg.arg != $past(o_req_msg.arg) || o_req_msg.mtype != $past(o_req_msg.mtype)));
endmodule

bind bl_resize bl_resize_cov u_resize_cov (.*);

// AUTO_STATUS of the automatic shrink: the last attempt, what it did to the
// reconfiguration it preempted, the last report taken and received, and
// one-cycle events for the counters and sticky bits
module bl_resize_status
  import bl_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_auto,
    input  logic                 i_open,
    input  logic                 i_due,
    input  logic                 i_done,
    input  logic                 i_refused,
    input  logic                 i_nacked,
    input  logic                 i_timeout,
    input  logic                 i_preempted,
    input  logic                 i_take,
    input  logic [MAX_PATHS-1:0] i_members,
    input  logic [MAX_PATHS-1:0] i_target_mask,
    input  logic [  SLOTS_W-1:0] i_target_slots,
    input  logic                 i_par_only,
    input  logic                 i_impossible,
    input  logic                 i_pend,
    input  auto_preempt_e        i_pend_kind,
    input  logic                 i_pend_sw,
    input  logic                 i_report_taken,
    input  logic                 i_set_aside,
    input  logic                 i_rx_frame,
    input  report_t              i_rx_report,
    input  logic                 i_rx_report_ok,
    output auto_status_t         o_auto_status
);

  auto_outcome_e                 outcome_r;
  auto_preempt_e                 preempt_r;
  logic                          preempt_sw_r;
  logic          [MAX_PATHS-1:0] removed_r;
  logic                          par_removed_r;
  logic          [  SLOTS_W-1:0] slots_r;
  logic                          set_aside_r;
  report_t                       rx_report_r;
  logic                          evt_done_r;
  logic                          evt_refused_r;
  logic                          evt_nacked_r;
  logic                          evt_timeout_r;
  logic                          evt_impossible_r;
  logic                          evt_set_aside_r;
  logic                          evt_preempted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outcome_r        <= AUTO_NONE;
      preempt_r        <= PREEMPT_NONE;
      preempt_sw_r     <= 1'b0;
      removed_r        <= '0;
      par_removed_r    <= 1'b0;
      slots_r          <= '0;
      set_aside_r      <= 1'b0;
      rx_report_r      <= '0;
      evt_done_r       <= 1'b0;
      evt_refused_r    <= 1'b0;
      evt_nacked_r     <= 1'b0;
      evt_timeout_r    <= 1'b0;
      evt_impossible_r <= 1'b0;
      evt_set_aside_r  <= 1'b0;
      evt_preempted_r  <= 1'b0;
    end else begin
      evt_done_r       <= i_auto && i_done;
      evt_refused_r    <= i_auto && i_refused;
      evt_nacked_r     <= i_auto && i_nacked;
      evt_timeout_r    <= i_auto && i_timeout;
      evt_impossible_r <= i_take && i_impossible;
      evt_set_aside_r  <= i_set_aside;
      evt_preempted_r  <= i_preempted;

      // Every attempt, an impossible one too, shows its target
      if (i_take) begin
        removed_r     <= i_par_only ? '0 : i_members & ~i_target_mask;
        par_removed_r <= i_par_only;
        slots_r       <= i_target_slots;
        preempt_r     <= i_pend ? i_pend_kind : PREEMPT_NONE;
        preempt_sw_r  <= i_pend && i_pend_sw;
        if (i_impossible) outcome_r <= AUTO_IMPOSSIBLE;
      end
      if (i_auto) begin
        if (i_done) outcome_r <= AUTO_DONE;
        if (i_refused) outcome_r <= AUTO_REFUSED;
        if (i_nacked) outcome_r <= AUTO_NACKED;
        if (i_timeout) outcome_r <= AUTO_TIMEOUT;
        if (i_preempted) outcome_r <= AUTO_RESTARTED;
      end
      if (i_report_taken) set_aside_r <= i_set_aside;
      if (i_rx_frame && i_rx_report_ok) rx_report_r <= i_rx_report;
    end
  end

  always_comb begin
    o_auto_status                = '0;
    o_auto_status.due            = i_due;
    o_auto_status.open           = i_auto && i_open;
    o_auto_status.set_aside      = set_aside_r;
    o_auto_status.outcome        = outcome_r;
    o_auto_status.preempt        = preempt_r;
    o_auto_status.preempt_sw     = preempt_sw_r;
    o_auto_status.removed        = removed_r;
    o_auto_status.par_removed    = par_removed_r;
    o_auto_status.slots          = slots_r;
    o_auto_status.rx_report      = rx_report_r;
    o_auto_status.evt_done       = evt_done_r;
    o_auto_status.evt_refused    = evt_refused_r;
    o_auto_status.evt_nacked     = evt_nacked_r;
    o_auto_status.evt_timeout    = evt_timeout_r;
    o_auto_status.evt_impossible = evt_impossible_r;
    o_auto_status.evt_set_aside  = evt_set_aside_r;
    o_auto_status.evt_preempted  = evt_preempted_r;
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  logic reset_seen_r;

  initial reset_seen_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  // At most one outcome event per cycle
  property p_one_event;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      $onehot0({evt_done_r, evt_refused_r, evt_nacked_r, evt_timeout_r, evt_impossible_r});
  endproperty
  a_one_event :
  assert property (p_one_event);
`endif

endmodule

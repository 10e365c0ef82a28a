// Decision of the automatic shrink. We take the far end's failure reports,
// count for every path of the membership in force the judged reports in a
// row that mark it failed, and call a path failed once its count reaches the
// hold-off. The target that removes the failed data members (or the failed
// parity path) is worked out over a few registered stages and shown with a
// valid flag once its inputs have been steady long enough.
module bl_resize_auto
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 8
) (
    input  logic                        i_clk,
    input  logic                        i_tx_rst_n,
    input  logic                        i_rx_rst_n,
    input  logic                        i_auto_en,
    input  logic [                 7:0] i_holdoff,
    input  logic [SLOTS_PER_PATH_W-1:0] i_slots_per_path,
    input  logic                        i_rx_frame,
    input  report_t                     i_rx_report,
    input  logic                        i_rx_report_ok,
    input  logic [       MAX_PATHS-1:0] i_members,
    input  par_t                        i_parity,
    input  logic [         SLOTS_W-1:0] i_slots,
    input  logic                        i_open,
    input  logic [       MAX_PATHS-1:0] i_open_removed,
    input  logic                        i_preempted,
    input  logic                        i_take,
    input  logic                        i_restart,
    output logic                        o_due,
    output logic                        o_new_failed,
    output logic                        o_valid,
    output logic [       MAX_PATHS-1:0] o_mask,
    output par_t                        o_parity,
    output logic [         SLOTS_W-1:0] o_slots,
    output logic                        o_par_only,
    output logic                        o_impossible,
    output logic                        o_taken,
    output logic                        o_set_aside,
    output logic [       MAX_PATHS-1:0] o_failed
);

  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned PROD_W = SLOTS_PER_PATH_W + 4;

  // Cycles of steady inputs after which the last target stage is current
  localparam int unsigned SETTLE = 3;

  logic rst;
  assign rst = !i_tx_rst_n || !i_rx_rst_n;

  // ---------------------------------------------------------------------
  // Report taking
  // ---------------------------------------------------------------------
  logic                 have_rt_r;
  logic                 last_rt_r;
  logic                 take_now;
  logic                 take_r;
  logic [MAX_PATHS-1:0] rdef_r;
  logic [MAX_PATHS-1:0] members;
  logic [MAX_PATHS-1:0] par_path;
  logic [MAX_PATHS-1:0] watched;
  logic                 all_set;
  logic                 judge;
  logic                 aside;

  assign members = i_members & BUILT;
  assign par_path = par_onehot(i_parity) & BUILT;
  assign watched = members | par_path;

  // Nothing is taken without auto_en or a data member, and the first report
  // after either returns is taken whatever its RT
  assign take_now = i_auto_en && members != '0 && i_rx_frame && i_rx_report_ok &&
      i_rx_report.rv && (!have_rt_r || i_rx_report.rt != last_rt_r);

  always_ff @(posedge i_clk) begin
    if (rst) begin
      have_rt_r <= 1'b0;
      last_rt_r <= 1'b0;
      take_r    <= 1'b0;
      rdef_r    <= '0;
    end else begin
      take_r <= take_now;
      if (!i_auto_en || members == '0) have_rt_r <= 1'b0;
      if (take_now) begin
        have_rt_r <= 1'b1;
        last_rt_r <= i_rx_report.rt;
        rdef_r    <= i_rx_report.rdef & BUILT;
      end
    end
  end

  // Every data member in force marked: a dark link or a far end that
  // realigns, not a failed path
  assign all_set = members != '0 && (rdef_r & members) == members;
  assign judge = take_r && !all_set;
  assign aside = take_r && all_set;

  // ---------------------------------------------------------------------
  // Counts and failed paths
  // ---------------------------------------------------------------------
  logic [  COUNT_W-1:0] holdoff_r;
  logic [  COUNT_W-1:0] count_r   [MAX_PATHS];
  logic [  COUNT_W-1:0] count_nxt [MAX_PATHS];
  logic [MAX_PATHS-1:0] failed_r;
  logic [MAX_PATHS-1:0] carry_r;
  logic                 restart;
  logic                 impossible_taken;

  assign impossible_taken = i_take && o_impossible;
  assign restart = i_restart || impossible_taken;

  always_comb begin
    for (int p = 0; p < MAX_PATHS; p++) begin
      count_nxt[p] = count_r[p];
      if (!i_auto_en || !watched[p]) begin
        count_nxt[p] = '0;
      end else if (restart) begin
        count_nxt[p] = (judge && rdef_r[p]) ? COUNT_W'(1) : '0;
      end else if (judge) begin
        if (!rdef_r[p]) count_nxt[p] = '0;
        else if (count_r[p] != '1) count_nxt[p] = count_r[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst) begin
      holdoff_r <= COUNT_W'(1);
      failed_r  <= '0;
      carry_r   <= '0;
      for (int p = 0; p < MAX_PATHS; p++) count_r[p] <= '0;
    end else begin
      holdoff_r <= (i_holdoff == '0) ? COUNT_W'(1) : i_holdoff;
      for (int p = 0; p < MAX_PATHS; p++) begin
        count_r[p]  <= count_nxt[p];
        failed_r[p] <= count_nxt[p] >= holdoff_r;
      end

      // Paths of a preempted automatic request join the next target
      if (!i_auto_en || i_take) carry_r <= '0;
      else if (i_preempted) carry_r <= carry_r | (i_open_removed & BUILT);
    end
  end

  logic [MAX_PATHS-1:0] failed;
  logic [MAX_PATHS-1:0] held_open;
  logic [MAX_PATHS-1:0] remove_now;
  logic                 par_failed;

  assign failed = i_auto_en ? failed_r & watched : '0;
  assign held_open = i_open ? (i_open_removed | par_path) : '0;
  assign remove_now = (failed | carry_r) & members;
  assign par_failed = (failed & par_path) != '0;

  assign o_due = i_auto_en && (remove_now != '0 || par_failed);
  assign o_new_failed = (failed & ~held_open) != '0;
  assign o_failed = failed;

  // ---------------------------------------------------------------------
  // Target: remaining data members, their count, the slots they carry
  // ---------------------------------------------------------------------
  logic [         MAX_PATHS-1:0] remove_r;
  logic [         MAX_PATHS-1:0] remain_r;
  par_t                          par_r;
  logic [           SLOTS_W-1:0] slots_r;
  logic [SLOTS_PER_PATH_W-1:0]   spp_r;
  logic [                   3:0] remain_n_r;
  logic [         MAX_PATHS-1:0] remain_2r;
  logic [         MAX_PATHS-1:0] remove_2r;
  logic [            PROD_W-1:0] carried_r;
  logic [                   3:0] remain_n_2r;
  logic [         MAX_PATHS-1:0] remain_3r;
  logic [         MAX_PATHS-1:0] remove_3r;
  logic [           SLOTS_W-1:0] tgt_slots_r;
  logic                          impossible_r;
  logic [         MAX_PATHS-1:0] tgt_mask_r;
  logic                          par_only_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      remove_r     <= '0;
      remain_r     <= '0;
      par_r        <= '0;
      slots_r      <= '0;
      spp_r        <= '0;
      remain_n_r   <= '0;
      remain_2r    <= '0;
      remove_2r    <= '0;
      carried_r    <= '0;
      remain_n_2r  <= '0;
      remain_3r    <= '0;
      remove_3r    <= '0;
      tgt_slots_r  <= '0;
      impossible_r <= 1'b0;
      tgt_mask_r   <= '0;
      par_only_r   <= 1'b0;
    end else begin
      remove_r   <= remove_now;
      remain_r   <= members & ~remove_now;
      par_r      <= i_parity;
      slots_r    <= i_slots;
      spp_r      <= i_slots_per_path;

      remain_n_r <= popcount8(remain_r);
      remain_2r  <= remain_r;
      remove_2r  <= remove_r;

      // slots_per_path x remaining, with at most eight remaining
      carried_r   <= (remain_n_r[0] ? PROD_W'(spp_r) : '0) +
                     (remain_n_r[1] ? PROD_W'({spp_r, 1'b0}) : '0) +
                     (remain_n_r[2] ? PROD_W'({spp_r, 2'b00}) : '0) +
                     (remain_n_r[3] ? PROD_W'({spp_r, 3'b000}) : '0);
      remain_n_2r <= remain_n_r;
      remain_3r   <= remain_2r;
      remove_3r   <= remove_2r;

      // Data members first; a parity removal keeps slots and members
      if (remove_3r != '0) begin
        tgt_mask_r   <= remain_3r;
        par_only_r   <= 1'b0;
        tgt_slots_r  <= (PROD_W'(slots_r) <= (carried_r >> 4)) ? slots_r : SLOTS_W'(carried_r >> 4);
        impossible_r <= remain_n_2r == '0 || (carried_r >> 4) == '0 || slots_r == '0;
      end else begin
        tgt_mask_r   <= remain_3r | remove_3r;
        par_only_r   <= 1'b1;
        tgt_slots_r  <= slots_r;
        impossible_r <= 1'b0;
      end
    end
  end

  // Steady inputs for SETTLE cycles make the last stage current
  logic [MAX_PATHS-1:0] remove_seen_r;
  logic                 par_fail_seen_r;
  logic [MAX_PATHS-1:0] members_seen_r;
  par_t                 par_seen_r;
  logic [  SLOTS_W-1:0] slots_seen_r;
  logic [SLOTS_PER_PATH_W-1:0] spp_seen_r;
  logic [          1:0] settle_r;
  logic                 steady;

  assign steady = remove_now == remove_seen_r && par_failed == par_fail_seen_r &&
      members == members_seen_r && i_parity == par_seen_r && i_slots == slots_seen_r &&
      i_slots_per_path == spp_seen_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      remove_seen_r   <= '0;
      par_fail_seen_r <= 1'b0;
      members_seen_r  <= '0;
      par_seen_r      <= '0;
      slots_seen_r    <= '0;
      spp_seen_r      <= '0;
      settle_r        <= '0;
    end else begin
      remove_seen_r   <= remove_now;
      par_fail_seen_r <= par_failed;
      members_seen_r  <= members;
      par_seen_r      <= i_parity;
      slots_seen_r    <= i_slots;
      spp_seen_r      <= i_slots_per_path;
      if (!steady) settle_r <= '0;
      else if (settle_r != 2'(SETTLE)) settle_r <= settle_r + 1'b1;
    end
  end

  assign o_valid = steady && settle_r == 2'(SETTLE);
  assign o_mask = tgt_mask_r;
  assign o_parity = par_only_r ? '0 : par_r;
  assign o_slots = tgt_slots_r;
  assign o_par_only = par_only_r;
  assign o_impossible = impossible_r;
  assign o_taken = take_r;
  assign o_set_aside = aside;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = 1'b0;

  always @(posedge i_clk) begin
    if (rst) reset_seen_r <= 1'b1;
  end

  // Edges since the reset was last released, saturating. A disable iff reads the
  // value after this edge, so a check that looks back n edges waits while it is n or less.
  logic [1:0] since_reset_r;

  initial since_reset_r = '0;

  always @(posedge i_clk) begin
    if (rst || !reset_seen_r) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  // Judged reports in a row with the path's bit set, counted apart from the
  // design: only a clear bit, leaving the membership, auto_en or a reset
  // start it over
  logic [COUNT_W-1:0] run_r[MAX_PATHS];

  always @(posedge i_clk) begin
    for (int p = 0; p < MAX_PATHS; p++) begin
      if (rst || !i_auto_en || !watched[p]) run_r[p] <= '0;
      else if (judge) run_r[p] <= !rdef_r[p] ? '0 : (run_r[p] == '1) ? run_r[p] : run_r[p] + 1'b1;
    end
  end

  // Paths the next target may remove on the word of a preempted request
  logic [MAX_PATHS-1:0] licensed;
  always_comb begin
    licensed = carry_r;
    for (int p = 0; p < MAX_PATHS; p++) begin
      if (run_r[p] >= holdoff_r) licensed[p] = 1'b1;
    end
  end

  // Reference target from the inputs of this cycle
  logic [MAX_PATHS-1:0] ref_remain;
  logic [          7:0] ref_slots;
  always_comb begin
    ref_remain = members & ~remove_now;
    ref_slots  = 8'((int'(i_slots_per_path) * int'(popcount8(ref_remain))) / 16);
    if (ref_slots > 8'(i_slots)) ref_slots = 8'(i_slots);
  end

  property p_target_current;
    @(posedge i_clk) disable iff (rst || !reset_seen_r)
      o_valid && o_due |-> (remove_now != '0 ?
        !o_par_only && o_mask == ref_remain && o_parity == i_parity &&
        (o_impossible ? ref_remain == '0 || ref_slots == '0 : 8'(o_slots) == ref_slots) :
        o_par_only && o_mask == members && o_parity == '0 && o_slots == i_slots && !o_impossible);
  endproperty
  a_target_current :
  assert property (p_target_current);

  // A sent target keeps a data member, every removed path earned its
  // removal, and the slots fit what remains
  property p_keeps_a_member;
    @(posedge i_clk) disable iff (rst || !reset_seen_r)
      i_take && !o_impossible |-> o_mask != '0 && (o_mask & ~members) == '0;
  endproperty
  a_keeps_a_member :
  assert property (p_keeps_a_member);

  property p_removal_earned;
    @(posedge i_clk) disable iff (rst || !reset_seen_r)
      i_take |-> ((members & ~o_mask) & ~licensed) == '0 &&
                 (!o_par_only || (par_path & ~licensed) == '0);
  endproperty
  a_removal_earned :
  assert property (p_removal_earned);

  property p_slots_carried;
    @(posedge i_clk) disable iff (rst || !reset_seen_r)
      i_take && !o_impossible |->
      16 * int'(o_slots) <= int'(i_slots_per_path) * int'(popcount8(o_mask)) &&
      o_slots <= i_slots && (o_par_only || o_slots != '0);
  endproperty
  a_slots_carried :
  assert property (p_slots_carried);

  property p_take_valid;
    @(posedge i_clk) disable iff (rst || !reset_seen_r) i_take |-> o_valid && o_due;
  endproperty
  a_take_valid :
  assert property (p_take_valid);

  // Counts exist only for the membership in force, and only with auto_en
  property p_counts_watched;
    @(posedge i_clk) disable iff (rst || since_reset_r < 2'd1)
      1'b1 |=> (failed_r & ~$past(watched)) == '0 && ($past(i_auto_en) || failed_r == '0);
  endproperty
  a_counts_watched :
  assert property (p_counts_watched);
`endif

endmodule

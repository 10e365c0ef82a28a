// Decision of the automatic shrink at four paths, driven by free reports and a small requester
module bl_fv_resize_auto
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS   = 4,
    parameter int unsigned HOLDOFF_MAX = 4
) (
    input logic                        i_clk,
    input logic                        i_tx_rst_n,
    input logic                        i_rx_rst_n,
    input logic                        i_auto_en,
    input logic [                 7:0] i_holdoff,
    input logic [SLOTS_PER_PATH_W-1:0] i_slots_per_path,
    input logic                        i_rx_frame,
    input report_t                     i_rx_report,
    input logic                        i_rx_report_ok,
    input logic [       NUM_PATHS-1:0] i_members,
    input par_t                        i_parity,
    input logic [         SLOTS_W-1:0] i_slots,
    input logic                        i_take,
    input logic                        i_end,
    input logic                        i_preempt,
    input logic                        i_restart
);

  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);
  localparam int unsigned RUN_W = $clog2(HOLDOFF_MAX + 1);
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  logic rst;
  assign rst = !i_tx_rst_n || !i_rx_rst_n;

  // Membership in force
  logic [MAX_PATHS-1:0] members;
  logic [MAX_PATHS-1:0] par_path;
  logic [MAX_PATHS-1:0] watched;

  assign members  = MAX_PATHS'(i_members);
  assign par_path = par_onehot(i_parity) & BUILT;
  assign watched  = members | par_path;

  // Requester: takes a target shown as due, keeps it open until a free
  // end, and may preempt it once on a newly failed path
  logic                 take;
  logic                 open_r;
  logic                 preempted;
  logic                 preempted_r;
  logic [MAX_PATHS-1:0] open_removed_r;

  logic                 due;
  logic                 new_failed;
  logic                 valid;
  logic [MAX_PATHS-1:0] tgt_mask;
  par_t                 tgt_parity;
  logic [  SLOTS_W-1:0] tgt_slots;
  logic                 par_only;
  logic                 impossible;
  logic                 taken;
  logic                 set_aside;
  logic [MAX_PATHS-1:0] failed;

  assign take = i_take && valid && due && !open_r;
  assign preempted = i_preempt && open_r && !preempted_r && new_failed;

  always_ff @(posedge i_clk) begin
    if (!i_tx_rst_n) begin
      open_r         <= 1'b0;
      preempted_r    <= 1'b0;
      open_removed_r <= '0;
    end else if (take && !impossible) begin
      open_r         <= 1'b1;
      preempted_r    <= 1'b0;
      open_removed_r <= par_only ? '0 : members & ~tgt_mask;
    end else if (open_r) begin
      if (preempted) preempted_r <= 1'b1;
      if (i_end) open_r <= 1'b0;
    end
  end

  bl_resize_auto #(
      .NUM_PATHS(NUM_PATHS)
  ) u_auto (
      .i_clk           (i_clk),
      .i_tx_rst_n      (i_tx_rst_n),
      .i_rx_rst_n      (i_rx_rst_n),
      .i_auto_en       (i_auto_en),
      .i_holdoff       (i_holdoff),
      .i_slots_per_path(i_slots_per_path),
      .i_rx_frame      (i_rx_frame),
      .i_rx_report     (i_rx_report),
      .i_rx_report_ok  (i_rx_report_ok),
      .i_members       (members),
      .i_parity        (i_parity),
      .i_slots         (i_slots),
      .i_open          (open_r),
      .i_open_removed  (open_removed_r),
      .i_preempted     (preempted),
      .i_take          (take),
      .i_restart       (i_restart),
      .o_due           (due),
      .o_new_failed    (new_failed),
      .o_valid         (valid),
      .o_mask          (tgt_mask),
      .o_parity        (tgt_parity),
      .o_slots         (tgt_slots),
      .o_par_only      (par_only),
      .o_impossible    (impossible),
      .o_taken         (taken),
      .o_set_aside     (set_aside),
      .o_failed        (failed)
  );

  // Reports as the specification takes them: flag high, RV set, auto_en
  // set, a data member in force, and RT new unless it is the first since a
  // reset, since auto_en was set or since a data member is in force again.
  // A report taken is judged in the next cycle against the membership then
  // in force.
  logic                 have_rt_r;
  logic                 last_rt_r;
  logic                 spec_take;
  logic                 spec_take_r;
  logic [MAX_PATHS-1:0] spec_rdef_r;
  logic                 spec_aside;

  assign spec_take = i_auto_en && i_rx_frame && i_rx_report_ok && i_rx_report.rv &&
      members != '0 && (!have_rt_r || i_rx_report.rt != last_rt_r);
  assign spec_aside = spec_take_r && members != '0 && (spec_rdef_r & members) == members;

  always_ff @(posedge i_clk) begin
    if (rst || !i_auto_en || members == '0) begin
      have_rt_r <= 1'b0;
      last_rt_r <= 1'b0;
    end else if (spec_take) begin
      have_rt_r <= 1'b1;
      last_rt_r <= i_rx_report.rt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst) begin
      spec_take_r <= 1'b0;
      spec_rdef_r <= '0;
    end else begin
      spec_take_r <= spec_take;
      if (spec_take) spec_rdef_r <= i_rx_report.rdef & BUILT;
    end
  end

  // Judged reports in a row that mark each path, from zero after a reset,
  // while auto_en is clear and while the path is outside the membership.
  // Unlike the unit's count, it never starts over on a failed or preempted
  // request. It runs on the reports that the unit judged, and the taken
  // check compares those with the specification's.
  logic [MAX_PATHS-1:0] rdef_seen_r;
  logic                 judged;
  logic [    RUN_W-1:0] run_r      [MAX_PATHS];

  assign judged = taken && !set_aside;

  always_ff @(posedge i_clk) begin
    if (i_rx_frame) rdef_seen_r <= i_rx_report.rdef & BUILT;
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < MAX_PATHS; p++) begin
      if (rst || !i_auto_en || !watched[p]) run_r[p] <= '0;
      else if (judged) begin
        if (!rdef_seen_r[p]) run_r[p] <= '0;
        else if (run_r[p] != RUN_MAX) run_r[p] <= run_r[p] + 1'b1;
      end
    end
  end

  // The hold-off reaches the failed paths two cycles after it is set
  logic [7:0] holdoff;
  logic [7:0] holdoff_r;
  logic [7:0] holdoff_2r;

  assign holdoff = (i_holdoff == '0) ? 8'd1 : i_holdoff;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      holdoff_r  <= 8'd1;
      holdoff_2r <= 8'd1;
    end else begin
      holdoff_r  <= holdoff;
      holdoff_2r <= holdoff_r;
    end
  end

  // Paths of a preempted automatic request stay licensed until the next
  // target is taken
  logic [MAX_PATHS-1:0] carried_r;

  always_ff @(posedge i_clk) begin
    if (rst || !i_auto_en || take) carried_r <= '0;
    else if (preempted) carried_r <= carried_r | open_removed_r;
  end

  // A path may leave when the last hold-off judged reports all marked it,
  // or when a preempted request was removing it
  logic [MAX_PATHS-1:0] licensed;
  logic [MAX_PATHS-1:0] earned;

  always_comb begin
    for (int p = 0; p < MAX_PATHS; p++) begin
      earned[p]   = 32'(run_r[p]) >= 32'(holdoff_2r);
      licensed[p] = earned[p] || carried_r[p];
    end
  end

  // Reference target from this cycle's inputs
  logic [MAX_PATHS-1:0] removed;
  logic [MAX_PATHS-1:0] remain;
  logic [          3:0] remain_n;
  logic [         11:0] carried;
  logic [  SLOTS_W-1:0] ref_slots;

  assign removed  = members & ~tgt_mask;
  assign remain   = tgt_mask;
  assign remain_n = popcount8(remain);
  assign carried  = 12'(i_slots_per_path) * 12'(remain_n);
  assign ref_slots = (12'(i_slots) <= carried >> 4) ? i_slots : SLOTS_W'(carried >> 4);

  // What the requester may take in this cycle
  logic shown;
  assign shown = valid && due;

  // Checks, each as one condition so that the proof and the simulation share them
  logic chk_keeps_member;
  logic chk_earned;
  logic chk_due_earned;
  logic chk_slots;
  logic chk_impossible;
  logic chk_held;
  logic chk_preempt_new;
  logic chk_taken;

  logic                 valid_r;
  logic [MAX_PATHS-1:0] tgt_mask_r;
  par_t                 tgt_parity_r;
  logic [  SLOTS_W-1:0] tgt_slots_r;
  logic                 par_only_r;
  logic                 impossible_r;

  always_ff @(posedge i_clk) begin
    if (rst) valid_r <= 1'b0;
    else valid_r <= valid;
    tgt_mask_r   <= tgt_mask;
    tgt_parity_r <= tgt_parity;
    tgt_slots_r  <= tgt_slots;
    par_only_r   <= par_only;
    impossible_r <= impossible;
  end

  always_comb begin
    // A target that can be sent keeps a data member and removes members only
    chk_keeps_member = !shown || impossible || (tgt_mask != '0 && (tgt_mask & ~members) == '0);

    // Every path it removes earned its removal
    chk_earned = !shown || (par_only ? (par_path != '0 && (par_path & ~licensed) == '0) :
                                       (removed != '0 && (removed & ~licensed) == '0));

    // DUE only with a failed member or parity path
    chk_due_earned = !due || (watched & licensed) != '0;

    // Slots: what the remaining members carry and no more than in force;
    // a parity removal keeps slots and members
    chk_slots = !shown || impossible ||
        (par_only ? tgt_mask == members && tgt_slots == i_slots && tgt_parity == '0 :
                    16 * int'(tgt_slots) <= int'(i_slots_per_path) * int'(remain_n) &&
                    tgt_slots <= i_slots && tgt_slots == ref_slots && tgt_slots != '0 &&
                    tgt_parity == i_parity);

    // Marked impossible exactly when no member or no slot would remain
    chk_impossible = !shown || impossible == (!par_only && (remain_n == '0 || ref_slots == '0));

    // One target at a time, held while it is shown
    chk_held = !(valid && valid_r) ||
        (tgt_mask == tgt_mask_r && tgt_parity == tgt_parity_r && tgt_slots == tgt_slots_r &&
         par_only == par_only_r && impossible == impossible_r);

    // An open automatic request is preempted only by a failure it does not hold
    chk_preempt_new = !(open_r && new_failed) ||
        (watched & earned & ~open_removed_r & ~par_path) != '0;

    // The unit takes and sets aside the reports that the specification does
    chk_taken = taken == spec_take_r && set_aside == spec_aside;
  end

`ifdef FORMAL
  logic fv_init_r = 1'b1;

  always_ff @(posedge i_clk) fv_init_r <= 1'b0;

  always_comb begin
    if (fv_init_r) begin
      assume (!i_tx_rst_n);
      assume (!i_rx_rst_n);
    end

    // The parity field in force as the requester holds it: all zero without
    // PV, on a built path that is not a data member, beside at least one
    if (i_parity.valid) begin
      assume (i_parity.rsv == '0);
      assume (32'(i_parity.idx) < NUM_PATHS);
      assume ((par_path & members) == '0);
      assume (members != '0);
    end else begin
      assume (i_parity == '0);
    end

    // Small hold-off, so that the runs of judged reports stay short
    assume (32'(i_holdoff) <= HOLDOFF_MAX);
  end

  always_ff @(posedge i_clk) begin
    if (!fv_init_r && !rst) begin
`ifdef FV_CHECK_DECISION
      assert (chk_keeps_member);
      assert (chk_earned);
      assert (chk_due_earned);
      assert (chk_slots);
      assert (chk_impossible);
      assert (chk_held);
      assert (chk_preempt_new);
`endif
`ifdef FV_CHECK_TAKEN
      assert (chk_taken);
`endif
    end
  end

  // Reach: a data removal, a parity removal, an impossible target, two
  // paths at once, and a target that carries the paths of a preempted one
  always_comb begin
    if (!fv_init_r && !rst) begin
      cover (take && !impossible && !par_only);
      cover (take && par_only);
      cover (take && impossible);
      cover (take && !impossible && popcount8(removed) == 4'd2);
      cover (take && !impossible && (carried_r & removed & ~earned) != '0);
    end
  end
`else
  int unsigned sva_errors = 0;

  property p_keeps_member;
    @(posedge i_clk) disable iff (rst) chk_keeps_member;
  endproperty
  a_keeps_member :
  assert property (p_keeps_member)
  else begin
    sva_errors++;
    $error("keeps_member failed: mask %0h members %0h", tgt_mask, members);
  end

  property p_earned;
    @(posedge i_clk) disable iff (rst) chk_earned;
  endproperty
  a_earned :
  assert property (p_earned)
  else begin
    sva_errors++;
    $error("earned failed: mask %0h members %0h licensed %0h", tgt_mask, members, licensed);
  end

  property p_due_earned;
    @(posedge i_clk) disable iff (rst) chk_due_earned;
  endproperty
  a_due_earned :
  assert property (p_due_earned)
  else begin
    sva_errors++;
    $error("due_earned failed: licensed %0h watched %0h", licensed, watched);
  end

  property p_slots;
    @(posedge i_clk) disable iff (rst) chk_slots;
  endproperty
  a_slots :
  assert property (p_slots)
  else begin
    sva_errors++;
    $error("slots failed: slots %0d in force %0d remaining %0d", tgt_slots, i_slots, remain_n);
  end

  property p_impossible;
    @(posedge i_clk) disable iff (rst) chk_impossible;
  endproperty
  a_impossible :
  assert property (p_impossible)
  else begin
    sva_errors++;
    $error("impossible failed");
  end

  property p_held;
    @(posedge i_clk) disable iff (rst) chk_held;
  endproperty
  a_held :
  assert property (p_held)
  else begin
    sva_errors++;
    $error("held failed");
  end

  property p_preempt_new;
    @(posedge i_clk) disable iff (rst) chk_preempt_new;
  endproperty
  a_preempt_new :
  assert property (p_preempt_new)
  else begin
    sva_errors++;
    $error("preempt_new failed");
  end

  property p_taken;
    @(posedge i_clk) disable iff (rst) chk_taken;
  endproperty
  a_taken :
  assert property (p_taken)
  else begin
    sva_errors++;
    $error("taken failed: unit %0b/%0b, specification %0b/%0b", taken, set_aside, spec_take_r,
           spec_aside);
  end
`endif

endmodule

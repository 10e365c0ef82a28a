  // ---------------------------------------------------------------------
  // Automatic shrink: the decision as the testbench reads the specification.
  // The model takes each report three cycles after its delivery and each
  // restart in the cycle after the unit shows it, so it holds the unit's
  // counts of one cycle before, and DUE is compared on that cycle.
  // ---------------------------------------------------------------------
  int unsigned          m_count       [2][MAX_PATHS];
  bit                   m_have_rt     [2];
  bit                   m_last_rt     [2];
  logic [MAX_PATHS-1:0] m_failed      [2];
  logic [MAX_PATHS-1:0] m_carry       [2];
  bit                   m_due         [2];
  bit                   m_pend        [2];
  bit                   m_last_aside  [2];
  report_t              m_rx_report   [2];
  int unsigned          m_taken       [2];
  int unsigned          m_aside       [2];
  int unsigned          m_set_reports [2][MAX_PATHS];  // judged reports with the bit set

  // Target the model forms, one step old when a request starts
  logic [MAX_PATHS-1:0] m_tgt_mask    [2];
  par_t                 m_tgt_par     [2];
  int unsigned          m_tgt_slots   [2];
  bit                   m_tgt_par_only[2];
  bit                   m_tgt_impossible[2];
  logic [MAX_PATHS-1:0] m_tgt_removed [2];

  // What the unit did, counted by the testbench
  int unsigned          auto_starts   [2];
  int unsigned          auto_outcomes [2][8];
  int unsigned          auto_preempts [2];
  auto_outcome_e        last_outcome  [2];
  bit                   model_on      [2];

  // Slope that the commit check takes at the testbench's frame period:
  // halved while 25 x slope x T_f > (cm_step_max - 8) x 288 x 256
  function automatic int unsigned slope_taken(input int e);
    int unsigned slope;
    longint      limit;
    slope = cfg[e].auto_slope;
    limit = (longint'(cfg[e].cm_step_max) - 8) * 288 * 256;
    while (slope > 1 && (slope > 256 || longint'(25) * slope * period[e] > limit)) slope = slope / 2;
    return slope;
  endfunction

  function automatic int unsigned halvings(input int e);
    int unsigned slope;
    int unsigned n;
    slope = cfg[e].auto_slope;
    n = 0;
    while (slope != slope_taken(e)) begin
      slope = slope / 2;
      n++;
    end
    return n;
  endfunction

  for (genvar e = 0; e < 2; e++) begin : g_auto_model
    logic                 frame_d1;
    logic                 frame_d2;
    report_t              report_d1;
    report_t              report_d2;
    logic                 ok_d1;
    logic                 ok_d2;
    logic                 en_d1;
    logic                 en_d2;
    logic [MAX_PATHS-1:0] members_d1;
    logic [MAX_PATHS-1:0] members_d2;
    logic [MAX_PATHS-1:0] watched_d1;
    logic                 open_d1;
    logic                 rst_d1;

    always @(posedge clk) begin
      logic [MAX_PATHS-1:0] members;
      logic [MAX_PATHS-1:0] par_path;
      logic [MAX_PATHS-1:0] watched;
      logic [MAX_PATHS-1:0] held;
      logic [MAX_PATHS-1:0] remove;
      logic [MAX_PATHS-1:0] remain;
      int unsigned          holdoff;
      int unsigned          carried;
      bit                   rst;
      bit                   restart;
      bit                   take;
      bit                   judge;
      bit                   opened;

      rst        = !tx_rst_n[e] || !rx_rst_n[e];
      frame_d1   <= rx_frame[e] && !rst;
      report_d1  <= rx_report[e];
      ok_d1      <= rx_report_ok[e];
      frame_d2   <= frame_d1;
      report_d2  <= report_d1;
      ok_d2      <= ok_d1;
      en_d1      <= cfg[e].auto_en;
      en_d2      <= en_d1;
      members_d1 <= mask_old[e] & BUILT;
      members_d2 <= members_d1;
      watched_d1 <= (mask_old[e] | par_onehot(par_old[e])) & BUILT;
      open_d1    <= auto_status[e].open;
      rst_d1     <= rst;

      members  = mask_old[e] & BUILT;
      par_path = par_onehot(par_old[e]) & BUILT;
      watched  = members | par_path;
      holdoff  = (cfg[e].auto_holdoff == 0) ? 1 : cfg[e].auto_holdoff;
      opened   = auto_status[e].open && !open_d1;

      // The report received and the set-aside flag, which only the
      // transmit reset clears
      if (!tx_rst_n[e]) begin
        m_rx_report[e]  = '0;
        m_last_aside[e] = 1'b0;
      end else if (model_on[e] && auto_status[e].rx_report != m_rx_report[e]) begin
        fail($sformatf("end %0d: AUTO_REPORT shows %h, received %h", e, auto_status[e].rx_report,
                       m_rx_report[e]));
      end
      if (tx_rst_n[e] && rx_frame[e] && rx_report_ok[e]) m_rx_report[e] = rx_report[e];

      // The model also starts over while a reset is applied, because in the
      // first cycle of a run rst_d1 and the unit's status have no value yet
      // (Verilator starts them at random)
      if (rst_d1 || rst) begin
        for (int p = 0; p < MAX_PATHS; p++) m_count[e][p] = 0;
        m_have_rt[e] = 1'b0;
        m_last_rt[e] = 1'b0;
        m_carry[e]   = '0;
        m_pend[e]    = 1'b0;
      end else begin
        // Restarts that the unit made two cycles ago, shown last cycle
        restart = auto_status[e].evt_refused || auto_status[e].evt_nacked ||
            auto_status[e].evt_timeout || auto_status[e].evt_impossible || (opened && m_pend[e]);

        // A request taken: it is the target the model formed, and it
        // reports the preemption before it
        if (opened || auto_status[e].evt_impossible) begin
          if (!m_due[e]) fail($sformatf("end %0d: an automatic request while none is due", e));
          if (auto_status[e].evt_impossible != m_tgt_impossible[e])
            fail($sformatf("end %0d: impossible %0b, the target %h, %0d slots says %0b", e,
                           auto_status[e].evt_impossible, m_tgt_mask[e], m_tgt_slots[e],
                           m_tgt_impossible[e]));
          if (auto_status[e].removed != m_tgt_removed[e] ||
              auto_status[e].par_removed != m_tgt_par_only[e] ||
              (!m_tgt_impossible[e] && int'(auto_status[e].slots) != m_tgt_slots[e]))
            fail($sformatf("end %0d: AUTO_STATUS removes %h, parity %0b, %0d slots; expected %h, %0b, %0d",
                           e, auto_status[e].removed, auto_status[e].par_removed,
                           auto_status[e].slots, m_tgt_removed[e], m_tgt_par_only[e],
                           m_tgt_slots[e]));
          if (auto_status[e].preempt != (m_pend[e] ? last_pre_kind[e] : PREEMPT_NONE) ||
              auto_status[e].preempt_sw != (m_pend[e] && last_pre_sw[e]))
            fail($sformatf("end %0d: PREEMPT %s, software %0b; expected %s, %0b", e,
                           auto_status[e].preempt.name(), auto_status[e].preempt_sw,
                           m_pend[e] ? last_pre_kind[e].name() : "PREEMPT_NONE",
                           m_pend[e] && last_pre_sw[e]));
          m_carry[e] = '0;
          m_pend[e]  = 1'b0;
          checks     = checks + 1;
        end
        if (opened) begin
          want_slots[e]   = SLOTS_W'(m_tgt_slots[e]);
          want_mask[e]    = m_tgt_mask[e];
          want_par[e]     = m_tgt_par[e];
          want_slope[e]   = SLOPE_W'(slope_taken(e));
          open[e]         = 1'b1;
          auto_open_tb[e] = 1'b1;
          handshake[e]    = 1'b1;
          open_frame[e]   = frames[e];
          open_bound[e]   = cfg[e].resize_timeout + 2 * lead_of(e) + 3 + halvings(e) +
              (m_tgt_par_only[e] ? 0 : ramp_frames_q(slots_q[e], SLOTS_W'(m_tgt_slots[e]),
                                                     slope_taken(e)));
          auto_starts[e]++;
        end
        if (auto_status[e].evt_done) auto_outcomes[e][AUTO_DONE]++;
        if (auto_status[e].evt_refused) auto_outcomes[e][AUTO_REFUSED]++;
        if (auto_status[e].evt_nacked) auto_outcomes[e][AUTO_NACKED]++;
        if (auto_status[e].evt_timeout) auto_outcomes[e][AUTO_TIMEOUT]++;
        if (auto_status[e].evt_impossible) auto_outcomes[e][AUTO_IMPOSSIBLE]++;
        if (auto_status[e].evt_preempted) auto_preempts[e]++;

        // The report delivered three cycles ago: taken with its flag, RV and
        // a new RT; set aside when it marks every data member in force
        take = en_d2 && members_d2 != 0 && frame_d2 && ok_d2 && report_d2.rv &&
            (!m_have_rt[e] || report_d2.rt != m_last_rt[e]);
        judge = 1'b0;
        if (take) begin
          m_have_rt[e] = 1'b1;
          m_last_rt[e] = report_d2.rt;
          m_taken[e]++;
          m_last_aside[e] = members_d1 != 0 && (report_d2.rdef & members_d1) == members_d1;
          if (m_last_aside[e]) m_aside[e]++;
          judge = !m_last_aside[e];
        end
        if (model_on[e] && auto_status[e].evt_set_aside != (take && m_last_aside[e]))
          fail($sformatf("end %0d: set-aside event %0b, expected %0b", e,
                         auto_status[e].evt_set_aside, take && m_last_aside[e]));
        if (model_on[e] && tx_rst_n[e] && auto_status[e].set_aside != m_last_aside[e])
          fail($sformatf("end %0d: SET_ASIDE %0b, expected %0b", e, auto_status[e].set_aside,
                         m_last_aside[e]));

        for (int p = 0; p < MAX_PATHS; p++) begin
          if (!en_d1 || !watched_d1[p]) begin
            m_count[e][p] = 0;
          end else begin
            if (restart) m_count[e][p] = 0;
            if (judge) begin
              if (report_d2.rdef[p]) begin
                if (m_count[e][p] < 255) m_count[e][p]++;
                m_set_reports[e][p]++;
              end else begin
                m_count[e][p] = 0;
              end
            end
          end
        end
        if (!en_d1) m_carry[e] = '0;
        if (!en_d2 || members_d2 == 0) m_have_rt[e] = 1'b0;
      end

      // Failed paths and DUE as of the unit's last cycle
      for (int p = 0; p < MAX_PATHS; p++) m_failed[e][p] = m_count[e][p] >= holdoff;
      m_failed[e] = cfg[e].auto_en ? m_failed[e] & watched : '0;
      remove = (m_failed[e] | m_carry[e]) & members;
      m_due[e] = cfg[e].auto_en && (remove != 0 || (m_failed[e] & par_path) != 0);

      if (model_on[e] && !rst && !rst_d1 && auto_status[e].due != (m_due[e] || auto_status[e].open))
        fail($sformatf("end %0d: DUE %0b, the model says %0b (failed %h, carry %h)", e,
                       auto_status[e].due, m_due[e], m_failed[e], m_carry[e]));
      if (!m_due[e] && !open[e]) m_pend[e] = 1'b0;

      // A path failed outside the open automatic request preempts the open
      // reconfiguration; an automatic one leaves its paths to the next
      held = auto_status[e].open ? (auto_status[e].removed | par_path) : '0;
      if (!rst && (m_failed[e] & ~held) != 0 && open[e] && !pre_seen[e] &&
          !status[e].result_pulse) begin
        pre_seen[e]  = 1'b1;
        pre_cycle[e] = cycle;
        m_pend[e]    = 1'b1;
        if (auto_status[e].open) m_carry[e] = m_carry[e] | auto_status[e].removed;
      end

      // The target: the failed data members out, the slots that the rest
      // carry; or the parity removed when only the parity path is failed
      if (remove != 0) begin
        remain = members & ~remove;
        carried = cfg[e].slots_per_path * popcount8(remain) / 16;
        m_tgt_mask[e] = remain;
        m_tgt_par[e] = par_old[e];
        m_tgt_slots[e] = (carried < slots_q[e] / 256) ? carried : slots_q[e] / 256;
        m_tgt_par_only[e] = 1'b0;
        m_tgt_impossible[e] = remain == 0 || m_tgt_slots[e] == 0;
        m_tgt_removed[e] = remove;
      end else begin
        m_tgt_mask[e] = members;
        m_tgt_par[e] = '0;
        m_tgt_slots[e] = slots_q[e] / 256;
        m_tgt_par_only[e] = 1'b1;
        m_tgt_impossible[e] = 1'b0;
        m_tgt_removed[e] = '0;
      end
      if (auto_status[e].evt_done) last_outcome[e] = AUTO_DONE;
      if (auto_status[e].evt_refused) last_outcome[e] = AUTO_REFUSED;
      if (auto_status[e].evt_nacked) last_outcome[e] = AUTO_NACKED;
      if (auto_status[e].evt_timeout) last_outcome[e] = AUTO_TIMEOUT;
      if (auto_status[e].evt_impossible) last_outcome[e] = AUTO_IMPOSSIBLE;
    end
  end

  // ---------------------------------------------------------------------
  // Scenarios of the automatic shrink. End 0 acts, end 1 reports.
  // ---------------------------------------------------------------------
  task automatic auto_config(input int e, input int unsigned holdoff, input int unsigned slope);
    cfg[e].auto_en      = 1'b1;
    cfg[e].auto_holdoff = 8'(holdoff);
    cfg[e].auto_slope   = SLOPE_W'(slope);
    model_on[e]         = 1'b1;
  endtask

  // Brings both ends up, end 0 with the given members and parity at the
  // slots they carry, and waits out the hold-off of end 0
  task automatic auto_bring_up(input logic [MAX_PATHS-1:0] mask, input par_t par,
                               input int unsigned slots);
    cfg[0].tx_parity = par;
    bring_up(0, slots, mask, 128);
    bring_up(1, 4, path(0), 128);
    wait_hold(0);
    wait_frames(0, 4);
  endtask

  // Reports taken by end 0 so far with path p's bit set
  function automatic int unsigned set_reports(input int unsigned p);
    return m_set_reports[0][p];
  endfunction

  // Waits until end 0's DUE rises, for at most the given frames
  task automatic wait_due(input int unsigned max_frames);
    int unsigned start;
    start = frames[0];
    while (!auto_status[0].due) begin
      @(posedge clk);
      if (frames[0] - start > max_frames) fail($sformatf("no automatic request within %0d frames",
                                                         max_frames));
    end
    // The model takes the report of this edge too
    @(negedge clk);
  endtask

  // Waits for the next automatic outcome of end 0 and checks it
  task automatic expect_outcome(input auto_outcome_e want, input int unsigned max_frames);
    int unsigned start;
    int unsigned seen;
    seen  = auto_outcomes[0][want];
    start = frames[0];
    forever begin
      @(posedge clk);
      if (auto_status[0].evt_done || auto_status[0].evt_refused || auto_status[0].evt_nacked ||
          auto_status[0].evt_timeout || auto_status[0].evt_impossible) break;
      if (frames[0] - start > max_frames)
        fail($sformatf("no automatic outcome within %0d frames, waiting for %s", max_frames,
                       want.name()));
    end
    @(negedge clk);
    if (auto_status[0].outcome != want)
      fail($sformatf("automatic outcome %s, expected %s", auto_status[0].outcome.name(), want.name()));
    checks = checks + 1;
  endtask

  // Frames that an automatic request may take once it is due
  function automatic int unsigned auto_bound(input int unsigned ramp);
    return cfg[0].resize_timeout + 2 * lead_of(0) + 6 + ramp;
  endfunction

  // No automatic request for the given frames
  task automatic expect_quiet(input int unsigned n);
    int unsigned start;
    start = auto_starts[0] + auto_outcomes[0][AUTO_IMPOSSIBLE];
    repeat (n) begin
      wait_frames(0, 1);
      if (auto_status[0].due || auto_starts[0] + auto_outcomes[0][AUTO_IMPOSSIBLE] != start)
        fail("an automatic request where none was due");
    end
  endtask

  // Commit of end 0 while an automatic request is due: refused with BUSY
  task automatic expect_refused_due(input int unsigned slots, input logic [MAX_PATHS-1:0] mask);
    @(negedge clk);
    while (status[0].result_pulse) @(negedge clk);
    if (!auto_status[0].due) fail("nothing due for the refusal");
    cfg[0].slots      = SLOTS_W'(slots);
    cfg[0].tx_members = mask;
    cmd[0].commit     = 1'b1;
    @(negedge clk);
    cmd[0].commit = 1'b0;
    if (!status[0].busy || status[0].result != RSZ_REFUSED || !status[0].result_pulse)
      fail("a commit while an automatic request is due was not refused busy");
    checks = checks + 1;
  endtask

  // Removal of a data member after the hold-off, an outage shorter than the
  // hold-off first. Four data members at the slots they carry.
  task automatic run_auto_holdoff();
    logic [MAX_PATHS-1:0] members;
    int unsigned          holdoff;
    int unsigned          earlier;
    int unsigned          p;
    holdoff = 8;
    members = BUILT;
    p       = NUM_PATHS - 2;
    auto_config(0, holdoff, 256);
    auto_bring_up(members, '0, capacity(members));

    // Seven frames judged with the bit set, then clear ones
    dark[0] = path(p);
    dark_frames[0] = holdoff - 1;
    expect_quiet(12);
    if (dark_frames[0] != 0) fail("the outage did not run its frames");
    if (set_reports(p) < holdoff - 2) fail("too few reports of the outage were taken");

    // For good: due on the report that brings the count to the hold-off
    earlier = set_reports(p);
    dark_frames[0] = -1;
    wait_due(3 * holdoff);
    if (set_reports(p) != earlier + holdoff)
      fail($sformatf("due after %0d reports, the hold-off is %0d", set_reports(p) - earlier,
                     holdoff));
    expect_outcome(AUTO_DONE, auto_bound(capacity(members) - capacity(members & ~path(p))));
    if (mask_old[0] != (members & ~path(p)) || slots_q[0] != {SLOTS_W'(capacity(members & ~path(p))), 8'h00})
      fail("the failed path was not removed");
    if (auto_outcomes[0][AUTO_DONE] != 1 || auto_starts[0] != 1) fail("more than one request");
    expect_quiet(12);
  endtask

  // Reports that mark every data member are set aside: no count moves
  task automatic run_auto_set_aside();
    logic [MAX_PATHS-1:0] members;
    int unsigned          p;
    int unsigned          aside;
    int unsigned          count;
    members = BUILT & ~path(NUM_PATHS - 1);
    p       = 1;
    auto_config(0, 8, 256);
    auto_bring_up(members, parity(NUM_PATHS - 1), capacity(members));

    dark[0] = path(p);
    while (m_count[0][p] < 3) @(posedge clk);
    // Every data member marked, the parity path not. The reports already
    // on their way count first.
    dark[0] = members;
    wait_frames(0, 5);
    count = m_count[0][p];
    aside = m_aside[0];
    if (aside == 0) fail("no report was set aside");
    while (m_aside[0] < aside + 6) @(posedge clk);
    if (auto_status[0].due || m_count[0][p] != count) fail("a set-aside report moved a count");
    if (!auto_status[0].set_aside) fail("SET_ASIDE is not shown");
    dark[0] = path(p);
    wait_due(12);
    if (set_reports(p) < 8) fail("due earlier the hold-off");
    expect_outcome(AUTO_DONE, auto_bound(capacity(members) - capacity(members & ~path(p))));
    if (auto_status[0].set_aside) fail("SET_ASIDE still shown after judged reports");
  endtask

  // Reports with RV clear are not taken, and neither are repeated RTs
  task automatic run_auto_rv_rt();
    logic [MAX_PATHS-1:0] members;
    int unsigned          p;
    int unsigned          taken;
    int unsigned          count;
    members = BUILT;
    p       = 0;
    auto_config(0, 8, 256);
    auto_bring_up(members, '0, capacity(members));

    dark[0] = path(p);
    while (m_count[0][p] < 3) @(posedge clk);
    // The far end's receiver not aligned: its RV clears, and the reports
    // hold the last RDEF and RT. Those already on their way count first.
    far_aligned[0] = 1'b0;
    wait_frames(0, 5);
    taken = m_taken[0];
    count = m_count[0][p];
    wait_frames(0, 12);
    if (m_taken[0] != taken || m_count[0][p] != count || auto_status[0].due)
      fail("a report with RV clear was taken");
    if (rx_report[0].rv || !rx_report[0].rdef[p]) fail("the reports do not hold the last RDEF");
    // The far end aligned again but judging no frame, so its reports
    // repeat the last RT
    judging_paused[0] = 1'b1;
    far_aligned[0] = 1'b1;
    wait_frames(0, 5);
    taken = m_taken[0];
    count = m_count[0][p];
    wait_frames(0, 12);
    if (m_taken[0] != taken || m_count[0][p] != count || auto_status[0].due)
      fail("a report with a repeated RT was taken");
    judging_paused[0] = 1'b0;
    wait_due(12);
    if (set_reports(p) < 8) fail("due earlier the hold-off");
    expect_outcome(AUTO_DONE, auto_bound(capacity(members) - capacity(members & ~path(p))));
  endtask

  // Parity path failed alone: PREQ to remove it, slots and members stay
  task automatic run_auto_parity_only();
    logic [MAX_PATHS-1:0] members;
    int unsigned          q;
    q       = NUM_PATHS - 1;
    members = BUILT & ~path(q);
    auto_config(0, 4, 256);
    auto_bring_up(members, parity(q), capacity(members));
    dark[0] = path(q);
    wait_due(12);
    expect_outcome(AUTO_DONE, auto_bound(0));
    if (par_old[0] != '0 || mask_old[0] != members || slots_q[0] != {SLOTS_W'(capacity(members)), 8'h00})
      fail("the parity removal changed more than the parity");
    if (!auto_status[0].par_removed || auto_status[0].removed != 0) fail("AUTO_STATUS of the parity removal");
  endtask

  // A data member and the parity path at once: the data member goes first,
  // then the parity removal follows while its count stands at the hold-off
  task automatic run_auto_data_parity();
    logic [MAX_PATHS-1:0] members;
    int unsigned          q;
    int unsigned          p;
    q       = NUM_PATHS - 1;
    p       = 1;
    members = BUILT & ~path(q);
    auto_config(0, 4, 256);
    auto_bring_up(members, parity(q), capacity(members));
    dark[0] = path(p) | path(q);
    wait_due(12);
    expect_outcome(AUTO_DONE, auto_bound(capacity(members) - capacity(members & ~path(p))));
    if (mask_old[0] != (members & ~path(p)) || par_old[0] != parity(q))
      fail("the data member did not go first");
    expect_outcome(AUTO_DONE, auto_bound(0));
    if (par_old[0] != '0) fail("the parity removal did not follow");
    if (auto_starts[0] != 2) fail("two requests expected");
  endtask

  // Targets under one slot are not sent, counted, and every count starts
  // over; with more slots per path the next attempt goes out
  task automatic run_auto_impossible();
    logic [MAX_PATHS-1:0] members;
    int unsigned          p;
    int unsigned          earlier;
    members = path(0) | path(1);
    p       = 1;
    cfg[0].slots_per_path = 8'd12;
    auto_config(0, 4, 256);
    auto_bring_up(members, '0, 1);
    dark[0] = path(p);
    expect_outcome(AUTO_IMPOSSIBLE, 16);
    earlier = set_reports(p);
    expect_outcome(AUTO_IMPOSSIBLE, 16);
    if (set_reports(p) - earlier != 4) fail("the counts did not start over after an impossible target");
    if (mask_old[0] != members || slots_q[0] != 16'h0100) fail("an impossible target changed the container");
    if (auto_status[0].slots != 0 || auto_status[0].removed != path(p)) fail("AUTO_STATUS of the impossible target");
    cfg[0].slots_per_path = 8'd16;
    expect_outcome(AUTO_DONE, auto_bound(2));
    if (mask_old[0] != path(0) || slots_q[0] != 16'h0100) fail("the removal did not land");
  endtask

  // At r = 0.7 (T_f = 731) one slot per frame is refused and half a slot
  // taken, so the automatic request ramps at 128
  task automatic run_auto_slope();
    logic [MAX_PATHS-1:0] members;
    int unsigned          p;
    longint               limit;
    members = BUILT;
    p       = 0;
    period[0] = 731;
    period[1] = 731;
    latency[0] = 1100;
    latency[1] = 1100;
    watchdog_cycles = 4_000_000;
    limit = longint'(cfg[0].cm_step_max - 8) * 288 * 256;
    if (!(25 * 256 * 731 > limit) || !(25 * 128 * 731 <= limit))
      fail("the period does not split the two slopes");
    auto_config(0, 4, 256);
    auto_bring_up(members, '0, capacity(members));
    dark[0] = path(p);
    wait_due(12);
    expect_outcome(AUTO_DONE, auto_bound(2 * (capacity(members) - capacity(members & ~path(p))) + 1));
    if (want_slope[0] != 128) fail("the testbench expected another slope");
  endtask

  // With no slope that the check takes, every halving is tried and the
  // request ends REFUSED; the counts start over and the retry comes after a
  // fresh hold-off
  task automatic run_auto_refused();
    logic [MAX_PATHS-1:0] members;
    int unsigned          p;
    int unsigned          earlier;
    members = BUILT;
    p       = 1;
    auto_config(0, 4, 256);
    auto_bring_up(members, '0, capacity(members));
    cfg[0].cm_step_max = 12'd8;
    if (halvings(0) != 8) fail("the testbench expected eight halvings");
    dark[0] = path(p);
    expect_outcome(AUTO_REFUSED, 16);
    if (last_result[0] != RSZ_REFUSED || !status[0].auto_req) fail("RSZ_STATUS of the refusal");
    earlier = set_reports(p);
    cfg[0].cm_step_max = 12'd64;
    expect_outcome(AUTO_DONE, auto_bound(capacity(members)));
    if (set_reports(p) - earlier < 4) fail("the retry came without a fresh hold-off");
  endtask

  // A failure during the bring-up ramp stops it; the automatic request then
  // waits for the hold-off after the transmit reset
  task automatic run_auto_bringup();
    logic [MAX_PATHS-1:0] members;
    members = BUILT;
    auto_config(0, 4, 256);
    bring_up(1, 4, path(0), 128);
    commit(0, capacity(members), members, 32);
    // Late enough that the slots reached carry a whole target
    while (slots_q[0] < 16'h0800) @(posedge clk);
    dark[0] = path(1);
    expect_result(0, RSZ_PREEMPTED, 60);
    if (last_pre_kind[0] != PREEMPT_STOPPED) fail("the bring-up ramp did not stop");
    if (!auto_status[0].due || auto_status[0].open) fail("the request did not wait for the hold-off");
    expect_outcome(AUTO_DONE, 2 * cfg[0].resize_timeout + GIVE_UP_EXTRA + auto_bound(capacity(members)));
    if (frames[0] < 2 * cfg[0].resize_timeout + GIVE_UP_EXTRA) fail("the request ran in the hold-off");
    if (auto_status[0].preempt != PREEMPT_STOPPED || !auto_status[0].preempt_sw)
      fail("PREEMPT of the request after the bring-up");
  endtask

  // Times a software commit so that the failure is taken during its check
  task automatic commit_before_failure(input int unsigned p, input int unsigned slots,
                                       input logic [MAX_PATHS-1:0] mask);
    dark[0] = path(p);
    // The report that brings the count to the hold-off arrives a few cycles
    // after the commit, so the check is still running
    forever begin
      @(posedge clk);
      if (m_count[0][p] + 1 == cfg[0].auto_holdoff && in_flight[1].size() > 0 &&
          in_flight[1][0].due == cycle + 6 && !in_flight[1][0].lost &&
          !in_flight[1][0].report_bad && in_flight[1][0].report.rv &&
          in_flight[1][0].report.rdef[p] && in_flight[1][0].report.rt != m_last_rt[0])
        break;
    end
    commit(0, slots, mask, 256);
  endtask

  // A software reconfiguration preempted in its check, in REQ, during its
  // ramp at slope 256 and 64, and with E armed
  task automatic run_auto_preempt(input string where);
    logic [MAX_PATHS-1:0] members;
    int unsigned          p;
    int unsigned          low;
    members = BUILT;
    p       = 1;
    low     = capacity(members) / 3;
    auto_config(0, 4, 256);
    auto_bring_up(members, '0, capacity(members));
    case (where)
      "check": begin
        msg_t earlier;
        earlier = req_msg[0];
        commit_before_failure(p, capacity(members) - 2, members);
        expect_result(0, RSZ_PREEMPTED, 4);
        if (last_pre_kind[0] != PREEMPT_ABORTED) fail("the check was not aborted");
        if (req_msg[0] != earlier) fail("a message went out for the request preempted in its check");
      end
      "req": begin
        msg_t        preempted;
        int unsigned start;
        // The held number keeps the software request's timeout, which must
        // cover the hold-off and the automatic request's round trip as well
        for (int e = 0; e < 2; e++) cfg[e].resize_timeout = 16'd40;
        drop_rsp[1] = 1'b1;
        commit(0, capacity(members) - 2, members, 256);
        wait_frames(0, 3);
        if (req_msg[0].mtype != MSG_REQ) fail("no REQ open");
        preempted = req_msg[0];
        dark[0] = path(p);
        expect_result(0, RSZ_PREEMPTED, 20);
        @(negedge clk);
        if (last_pre_kind[0] != PREEMPT_ABORTED) fail("the request was not ended before its answer");
        // The automatic request asks under the preempted request's number
        start = frames[0];
        while (req_msg[0] == preempted) begin
          @(negedge clk);
          if (frames[0] - start > 4) fail("the preempted REQ was held too long");
        end
        @(negedge clk);
        if (req_msg[0].mtype != MSG_REQ || req_msg[0].txn != preempted.txn ||
            takeovers[0] != 1 || held_aborts[0] != 0)
          fail($sformatf("%s %0d follows the preempted REQ %0d", req_msg[0].mtype.name(),
                         req_msg[0].txn, preempted.txn));
        drop_rsp[1] = 1'b0;
      end
      "ramp256", "ramp64": begin
        commit(0, low, members, (where == "ramp64") ? 64 : 256);
        while (!(slots_q[0] != {SLOTS_W'(capacity(members)), 8'h00})) @(posedge clk);
        wait_frames(0, 2);
        dark[0] = path(p);
        expect_result(0, RSZ_PREEMPTED, 40);
        if (last_pre_kind[0] != PREEMPT_STOPPED) fail("the ramp did not stop");
      end
      "removal": begin
        // The shrink removes the last path; its ramp ends, E is armed a long
        // lead ahead, and only then is the failure taken
        cfg[0].switch_lead = 4'd12;
        commit(0, low, members & ~path(NUM_PATHS - 1), 256);
        while (!(switch_armed[0] && slots_q[0] == {SLOTS_W'(low), 8'h00})) @(posedge clk);
        dark[0] = path(p);
        expect_result(0, RSZ_DONE, 20);
        if (last_pre_kind[0] != PREEMPT_WAITED) fail("E was not waited for");
      end
      default: fail("unknown preemption case");
    endcase
    expect_outcome(AUTO_DONE, auto_bound(capacity(members)));
    if (auto_preempts[0] != ((where == "removal") ? 0 : 1)) fail("RSZ_PREEMPTED miscounted");
    if ((mask_old[0] & path(p)) != 0) fail("the failed path is still a member");
  endtask

  // An automatic request preempted by a second failure during its slow ramp:
  // the next request removes both
  task automatic run_auto_second();
    logic [MAX_PATHS-1:0] members;
    members = BUILT;
    auto_config(0, 4, 32);
    auto_bring_up(members, '0, capacity(members));
    dark[0] = path(1);
    wait_due(12);
    while (!(auto_status[0].open && slot_step_q[0] != 0)) @(posedge clk);
    wait_frames(0, 3);
    dark[0] = path(1) | path(2);
    expect_result(0, RSZ_PREEMPTED, 40);
    wait_due(2);
    expect_outcome(AUTO_DONE, auto_bound(8 * capacity(members)));
    if (mask_old[0] != (members & ~(path(1) | path(2)))) fail("the two paths were not removed together");
    if (auto_status[0].preempt != PREEMPT_STOPPED || auto_status[0].preempt_sw)
      fail("PREEMPT of the restarted request");
  endtask

  // Software commits are refused while a request is due or open, and taken
  // between attempts after a timeout, which starts every count over
  task automatic run_auto_busy();
    logic [MAX_PATHS-1:0] members;
    int unsigned          p;
    int unsigned          earlier;
    members = BUILT;
    p       = 1;
    auto_config(0, 12, 256);
    auto_bring_up(members, '0, capacity(members));
    drop_rsp[1] = 1'b1;
    dark[0] = path(p);
    wait_due(30);
    expect_refused_due(capacity(members) - 1, members);
    expect_outcome(AUTO_TIMEOUT, auto_bound(0));
    earlier = set_reports(p);
    if (auto_status[0].due) fail("due after the timeout");
    drop_rsp[1] = 1'b0;
    commit(0, capacity(members) - 1, members, 256);
    expect_result(0, RSZ_DONE, open_bound[0] + 2);
    wait_due(30);
    if (set_reports(p) - earlier != 12) fail("no fresh hold-off after the timeout");
    expect_outcome(AUTO_DONE, auto_bound(capacity(members)));
  endtask

  // The far end refuses the shrink: NACKED, every count starts over, and the
  // retry after a fresh hold-off goes through
  task automatic run_auto_nack();
    logic [MAX_PATHS-1:0] members;
    int unsigned          p;
    int unsigned          earlier;
    members = BUILT;
    p       = 1;
    auto_config(0, 4, 256);
    auto_bring_up(members, '0, capacity(members));
    // A receive parity on a path that stays makes the far end answer BAD_REQ
    hold_rx[1] = 1'b1;
    rx_parity[1] = parity(0);
    dark[0] = path(p);
    expect_outcome(AUTO_NACKED, auto_bound(0));
    earlier = set_reports(p);
    hold_rx[1] = 1'b0;
    rx_parity[1] = '0;
    expect_outcome(AUTO_DONE, auto_bound(capacity(members)));
    if (set_reports(p) - earlier < 4) fail("the retry came without a fresh hold-off");
  endtask

  // auto_en cleared while a request is due (behind an armed E) and while
  // one is open: nothing new starts, the open one finishes
  task automatic run_auto_enable();
    logic [MAX_PATHS-1:0] members;
    int unsigned          low;
    members = BUILT;
    low     = capacity(members) / 3;
    auto_config(0, 4, 32);
    auto_bring_up(members, '0, capacity(members));
    cfg[0].switch_lead = 4'd12;
    commit(0, low, members & ~path(NUM_PATHS - 1), 256);
    while (!(switch_armed[0] && slots_q[0] == {SLOTS_W'(low), 8'h00})) @(posedge clk);
    dark[0] = path(1);
    while (!auto_status[0].due) @(posedge clk);
    @(negedge clk);
    cfg[0].auto_en = 1'b0;
    expect_result(0, RSZ_DONE, 20);
    expect_quiet(12);
    // Two paths, so that the member left carries fewer slots and ramps
    cfg[0].auto_en = 1'b1;
    dark[0] = path(0) | path(1);
    wait_due(12);
    while (!(auto_status[0].open && slot_step_q[0] != 0)) @(posedge clk);
    @(negedge clk);
    cfg[0].auto_en = 1'b0;
    expect_outcome(AUTO_DONE, auto_bound(8 * low));
    if ((mask_old[0] & (path(0) | path(1))) != 0) fail("the open request did not finish");
    expect_quiet(12);
  endtask

  // Transmit reset in the middle of an automatic ramp, then a receive reset
  // in the hold-off count and one while a request is open
  task automatic run_auto_resets();
    logic [MAX_PATHS-1:0] members;
    int unsigned          earlier;
    members = BUILT;
    auto_config(0, 4, 64);
    auto_bring_up(members, '0, capacity(members));
    // In the ramp, once the far end has taken S
    dark[0] = path(1);
    wait_due(12);
    while (!(auto_status[0].open && slots_q[0] != {SLOTS_W'(capacity(members)), 8'h00}))
      @(posedge clk);
    wait_frames(0, 2);
    fork
      reset_tx(0, 3);
      begin
        wait_cycles(2);
        @(negedge clk);
        if (auto_status[0] != '0) fail("the transmit reset left automatic status behind");
      end
    join
    dark[0] = '0;
    auto_bring_up(members, '0, capacity(members));

    // Receive reset of this end with the count one short
    dark[0] = path(2);
    while (m_count[0][2] < 3) @(posedge clk);
    reset_rx(0, 2);
    earlier = set_reports(2);
    wait_due(20);
    if (set_reports(2) - earlier != 4) fail("the receive reset did not start the count over");
    while (!auto_status[0].open) @(posedge clk);
    wait_frames(0, 2);
    reset_rx(0, 2);
    expect_outcome(AUTO_DONE, auto_bound(capacity(members)));
    if ((mask_old[0] & path(2)) != 0) fail("the open request did not run on");
  endtask

  // An automatic ramp across the sequence wrap
  task automatic run_auto_wrap();
    logic [MAX_PATHS-1:0] members;
    members = BUILT;
    seq_start[0] = 16'hFFFF - 16'(2 * cfg[0].resize_timeout + GIVE_UP_EXTRA + 24);
    reset_tx(0, 3);
    auto_config(0, 4, 64);
    auto_bring_up(members, '0, capacity(members));
    dark[0] = path(0);
    wait_due(12);
    expect_outcome(AUTO_DONE, auto_bound(4 * capacity(members)));
    if (!(frame_seq[0] < 16'h0100)) fail("the ramp did not cross the wrap");
  endtask

  // Any number of paths: with one path every report is set aside; with more,
  // data members fail one after the other down to one, then the parity
  task automatic run_auto_paths();
    logic [MAX_PATHS-1:0] members;
    par_t                 par;
    logic [MAX_PATHS-1:0] failed;
    par = (NUM_PATHS >= 4) ? parity(NUM_PATHS - 1) : '0;
    members = BUILT & ~par_onehot(par);
    report_corrupt_permille[0] = 100;
    auto_config(0, 3, 256);
    auto_bring_up(members, par, capacity(members));
    if (NUM_PATHS == 1) begin
      dark[0] = path(0);
      expect_quiet(30);
      // A corrupted report also hides the next one, whose RT then equals
      // that of the last report taken
      if (m_aside[0] < 12)
        fail($sformatf("only %0d reports of a single member were set aside", m_aside[0]));
      return;
    end
    failed = '0;
    for (int p = NUM_PATHS - 1; p > 0; p--) begin
      if (!members[p]) continue;
      failed |= path(p);
      dark[0] = failed;
      wait_due(12);
      expect_outcome(AUTO_DONE, auto_bound(capacity(BUILT)));
      if (mask_old[0] != (members & ~failed)) fail("a failed member is still in");
    end
    // The last data member is never removed: its reports are set aside
    dark[0] = failed | path(0) | par_onehot(par);
    if (par.valid) begin
      dark[0] = failed | par_onehot(par);
      wait_due(12);
      expect_outcome(AUTO_DONE, auto_bound(0));
      if (par_old[0] != '0) fail("the parity path was not removed");
      dark[0] = failed | path(0);
    end
    expect_quiet(20);
    if (mask_old[0] != path(0)) fail("the last data member left");
  endtask

  // ---------------------------------------------------------------------
  // Model cases 7 to 9 (dv/tests/cases/resize_model_cases.txt)
  // ---------------------------------------------------------------------
  // Waits until the testbench's model sees end 0's reconfiguration
  // preempted, for at most the given frames
  task automatic wait_preempt(input int unsigned max_frames, input string what);
    int unsigned start;
    start = frames[0];
    while (!pre_seen[0]) begin
      @(posedge clk);
      if (frames[0] - start > max_frames) fail($sformatf("no preemption %s", what));
    end
  endtask

  // Waits until end 0's request channel shows a REQ or PREQ other than `from`
  task automatic wait_request(input msg_t from, input int unsigned max_frames, input string what,
                              output msg_t seen);
    int unsigned start;
    start = frames[0];
    while (!(req_msg[0].mtype inside {MSG_REQ, MSG_PREQ} && req_msg[0] != from)) begin
      @(posedge clk);
      if (frames[0] - start > max_frames) fail($sformatf("no request %s", what));
    end
    seen = req_msg[0];
  endtask

  // Case 7: the parity path fails between the naming of S and S. S still
  // comes. A parity removal completes there, and a shrink keeps its members
  // and stops after the step taken at S; the automatic parity removal
  // follows the shrink.
  task automatic run_auto_named_s(input string what);
    logic [MAX_PATHS-1:0] members;
    logic [MAX_PATHS-1:0] kept;
    int unsigned          q;
    int unsigned          start;
    q       = NUM_PATHS - 1;
    members = BUILT & ~path(q);
    kept    = members & ~path(q - 1);
    auto_config(0, 1, 256);
    auto_bring_up(members, parity(q), capacity(members));
    cfg[0].switch_lead = 4'd12;
    if (what == "parity") begin
      cfg[0].tx_parity = '0;
      commit(0, capacity(members), members, 256);
    end else begin
      commit(0, capacity(kept), kept, 256);
    end
    start = frames[0];
    while (!switch_armed[0]) begin
      @(posedge clk);
      if (frames[0] - start > open_bound[0]) fail("S was not named");
    end
    dark[0] = path(q);
    wait_preempt(lead_of(0), "between the naming of S and S");
    if (!switch_armed[0] || slots_q[0] != {SLOTS_W'(capacity(members)), 8'h00})
      fail("the parity path failed outside the frames before S");
    if (what == "parity") begin
      expect_result(0, RSZ_DONE, lead_of(0) + 2);
      if (last_pre_kind[0] != PREEMPT_WAITED || par_old[0] != '0 || mask_old[0] != members)
        fail("the parity removal did not complete at S");
      expect_quiet(12);
    end else begin
      expect_result(0, RSZ_PREEMPTED, lead_of(0) + 2);
      if (last_pre_kind[0] != PREEMPT_STOPPED || mask_old[0] != members ||
          slots_q[0] != {SLOTS_W'(capacity(members) - 1), 8'h00} || par_old[0] != parity(q))
        fail("the shrink did not stop after its step at S");
      expect_outcome(AUTO_DONE, auto_bound(0));
      if (par_old[0] != '0 || mask_old[0] != members || !auto_status[0].par_removed ||
          auto_status[0].preempt != PREEMPT_STOPPED || !auto_status[0].preempt_sw)
        fail("the parity removal did not follow the stopped shrink");
    end
    if (takeovers[0] != 0 || held_aborts[0] != 0) fail("a number was held after the ACK");
  endtask

  // Case 9: the parity path fails while an automatic removal of a data
  // member is in REQ, SWITCH or RAMP. The removal runs on under its number,
  // and the parity removal follows under the next.
  task automatic run_auto_parity_waits(input string where);
    logic [MAX_PATHS-1:0] members;
    int unsigned          q;
    int unsigned          p;
    int unsigned          start;
    msg_t                 removal;
    msg_t                 parity_req;
    bit                   running;
    q       = NUM_PATHS - 1;
    p       = 1;
    members = BUILT & ~path(q);
    for (int e = 0; e < 2; e++) cfg[e].resize_timeout = 16'd30;
    cfg[0].switch_lead = 4'd12;
    auto_config(0, 1, (where == "ramp") ? 32 : 256);
    auto_bring_up(members, parity(q), capacity(members));
    if (where == "req") drop_rsp[1] = 1'b1;
    dark[0] = path(p);
    wait_request('0, 30, "removing the data member", removal);
    if (removal.mtype != MSG_REQ) fail("the data member is not removed with REQ");

    // The parity path fails in the phase named
    start = frames[0];
    case (where)
      "req": ;
      "switch": while (!switch_armed[0]) begin
        @(posedge clk);
        if (frames[0] - start > cfg[0].resize_timeout) fail("no switch frame named");
      end
      "ramp": while (!(status[0].busy && !switch_armed[0] &&
                       slots_q[0] != {SLOTS_W'(capacity(members)), 8'h00})) begin
        @(posedge clk);
        if (frames[0] - start > 60) fail("no ramp");
      end
      default: fail("unknown phase");
    endcase
    dark[0] = path(p) | path(q);
    start = frames[0];
    while (!m_failed[0][q]) begin
      @(posedge clk);
      if (frames[0] - start > 12) fail("the parity path did not fail");
    end
    case (where)
      "req": running = req_msg[0] == removal;
      "switch": running = switch_armed[0] && req_msg[0].mtype == MSG_SWITCH;
      default: running = slot_step_q[0] != 0 && slots_q[0] != {SLOTS_W'(capacity(members & ~path(p))), 8'h00};
    endcase
    if (!running) fail($sformatf("the parity path failed after the %s phase", where));
    $display("cycle %0d: the parity path failed in the %s phase of REQ %0d, %s %0d on the channel",
             cycle, where, removal.txn, req_msg[0].mtype.name(), req_msg[0].arg);
    drop_rsp[1] = 1'b0;

    // The removal ends under its own number, then the parity goes
    fork
      expect_outcome(AUTO_DONE, auto_bound(8 * capacity(members)));
      forever begin
        @(posedge clk);
        if (req_msg[0].txn != removal.txn || req_msg[0].mtype == MSG_ABORT)
          fail($sformatf("%s %0d during the removal %0d", req_msg[0].mtype.name(), req_msg[0].txn,
                         removal.txn));
      end
    join_any
    disable fork;
    if (mask_old[0] != (members & ~path(p)) || par_old[0] != parity(q) || auto_preempts[0] != 0)
      fail("the data removal did not run on");
    wait_request(removal, 30, "removing the parity", parity_req);
    if (parity_req.mtype != MSG_PREQ || parity_req.txn != removal.txn + 1'b1)
      fail($sformatf("%s %0d after the removal %0d", parity_req.mtype.name(), parity_req.txn,
                     removal.txn));
    expect_outcome(AUTO_DONE, auto_bound(0));
    if (par_old[0] != '0 || auto_starts[0] != 2 || auto_status[0].preempt != PREEMPT_NONE ||
        takeovers[0] != 0)
      fail("the parity removal did not follow as the next request");
  endtask

  // Case 8, the numbers: every request copy of end 0 is lost after the far
  // end has ACKed an automatic removal that timed out. In every round a
  // software commit is preempted in REQ, the automatic request takes its
  // number over and is preempted by a second path in turn, and it times
  // out. Each round uses one number, where aborting every preempted request
  // would use three, and the round that comes back to the ACKed number and
  // target finds the far end's answer long gone.
  task automatic run_takeover_wrap();
    logic [MAX_PATHS-1:0] members;
    logic [MAX_PATHS-1:0] kept;
    logic [MAX_PATHS-1:0] kept2;
    msg_t                 first;
    msg_t                 seen;
    msg_t                 taken;
    int unsigned          stale;
    int unsigned          start;
    int unsigned          timed_out_at;
    bit                   far_gone;
    if (NUM_PATHS < 8) fail("the wrap run needs eight paths");
    members = BUILT;
    kept    = members & ~path(7);
    kept2   = kept & ~path(6);
    for (int e = 0; e < 2; e++) begin
      cfg[e].resize_timeout = 16'd8;
      latency[e] = 60;
    end
    auto_config(0, 1, 256);
    auto_bring_up(members, '0, capacity(members));

    // The far end ACKs the first removal, and no answer reaches end 0
    drop_rsp[1] = 1'b1;
    dark[0] = path(7);
    wait_request('0, 20, "removing path 7", first);
    start = frames[0];
    while (!(is_ack(rsp_msg[1]) && rsp_msg[1].txn == first.txn && rsp_msg[1].arg == first.arg)) begin
      @(posedge clk);
      if (frames[0] - start > 8) fail("the far end did not ACK the removal");
    end
    expect_outcome(AUTO_TIMEOUT, auto_bound(0));
    timed_out_at = frames[0];
    dark[0] = '0;
    drop_req_lo[0] = 0;
    drop_req_hi[0] = 32'hFFFF;
    drop_rsp[1] = 1'b0;
    stale = 0;
    far_gone = 1'b0;

    fork
      begin
        for (int round = 1; round <= 16; round++) begin
          start = frames[0];
          while (status[0].busy || auto_status[0].due) begin
            @(posedge clk);
            if (frames[0] - start > 20) fail("end 0 stays busy between the rounds");
          end
          seen = req_msg[0];
          commit(0, capacity(members) - 1, members, 256);
          wait_request(seen, 4, "of the software commit", seen);
          if (seen.mtype != MSG_REQ || seen.txn != 4'(first.txn + round))
            fail($sformatf("round %0d: REQ %0d, number %0d expected", round, seen.txn,
                           4'(first.txn + round)));
          dark[0] = path(7);
          wait_request(seen, cfg[0].resize_timeout, "taking over the software commit", taken);
          if (taken.txn != seen.txn || taken.arg != first.arg)
            fail($sformatf("round %0d: REQ %0d %h takes over %0d, %h expected", round, taken.txn,
                           taken.arg, seen.txn, first.arg));
          // The number and target of the first removal are back
          if (taken.txn == first.txn) far_gone = !status[1].far_busy;
          dark[0] = path(7) | path(6);
          wait_request(taken, cfg[0].resize_timeout, "taking over the automatic request", seen);
          if (seen.txn != taken.txn || seen.arg != {1'b0, 7'(capacity(kept2)), kept2})
            fail($sformatf("round %0d: REQ %0d %h after the second failure", round, seen.txn,
                           seen.arg));
          dark[0] = '0;
          expect_outcome(AUTO_TIMEOUT, auto_bound(0));
          if (req_msg[0].mtype != MSG_ABORT || req_msg[0].txn != seen.txn)
            fail($sformatf("round %0d: no ABORT of number %0d after the timeout", round, seen.txn));
        end
      end
      forever begin
        @(posedge clk);
        if (rx_frame[0] && rx_rsp_ok[0] && is_ack(rx_rsp_msg[0]) && rx_rsp_msg[0].txn == first.txn &&
            rx_rsp_msg[0].arg == first.arg && status[0].busy)
          stale++;
      end
    join_any
    disable fork;
    $display("%0d stale ACK copies of number %0d met later requests; the number came back %0d frames after its timeout",
             stale, first.txn, frames[0] - timed_out_at);
    if (stale == 0) fail("no stale ACK reached end 0 while it asked again");
    if (!far_gone) fail("the far end still held the ACKed number when it came back");
    if (takeovers[0] != 32 || held_aborts[0] != 0)
      fail($sformatf("%0d numbers taken over and %0d given up, 32 and 0 expected", takeovers[0],
                     held_aborts[0]));
    if (outcome_count[0][RSZ_DONE] != 0 || outcome_count[0][RSZ_NACKED] != 0 ||
        auto_outcomes[0][AUTO_TIMEOUT] != 17)
      fail("an answer was taken while every request copy was lost");
    drop_req_lo[0] = -1;
    drop_req_hi[0] = -1;
  endtask

  // Case 8, the answers: the far end answers a growth NACK (the added path
  // not locked) and, after a receive reset, ACK. Both answers are still on
  // their way when a failure preempts the growth, and the automatic removal
  // takes its number over. Neither old answer is taken, the far end answers
  // the new target, and no ABORT comes between the two requests.
  task automatic run_takeover_stale();
    logic [MAX_PATHS-1:0] members;
    logic [MAX_PATHS-1:0] grown;
    int unsigned          a;
    int unsigned          p;
    int unsigned          start;
    int unsigned          old_nacks;
    int unsigned          old_acks;
    int unsigned          new_acks;
    msg_t                 growth;
    msg_t                 removal;
    a       = NUM_PATHS - 1;
    p       = 1;
    members = BUILT & ~path(a);
    grown   = members | path(a);
    // The removal keeps the growth's timeout, which must cover the NACK, the
    // far end's receive reset, its ACK and the removal's own round trip
    for (int e = 0; e < 2; e++) cfg[e].resize_timeout = 16'd60;
    latency[0] = 300;
    latency[1] = 600;
    auto_config(0, 1, 256);
    auto_bring_up(members, '0, capacity(members));
    locked[1][a] = 1'b0;

    // The failure reaches end 0 before the NACK does
    commit(0, capacity(members), grown, 256);
    dark[0] = path(p);
    wait_request('0, 4, "for the growth", growth);
    start = frames[0];
    while (!(is_nack(rsp_msg[1]) && rsp_msg[1].txn == growth.txn)) begin
      @(posedge clk);
      if (frames[0] - start > 12) fail("the far end did not NACK the growth");
    end
    if (rsp_msg[1].mtype != MSG_NACK_LOCK || rsp_msg[1].arg != growth.arg)
      fail($sformatf("%s %h answers the growth", rsp_msg[1].mtype.name(), rsp_msg[1].arg));
    wait_frames(1, 2);
    locked[1][a] = 1'b1;
    reset_rx(1, 2);
    start = frames[0];
    while (!(is_ack(rsp_msg[1]) && rsp_msg[1].txn == growth.txn && rsp_msg[1].arg == growth.arg))
    begin
      @(posedge clk);
      if (frames[0] - start > 12) fail("the far end did not ACK the growth after its receive reset");
    end

    old_nacks = 0;
    old_acks  = 0;
    new_acks  = 0;
    fork
      begin
        wait_request(growth, 20, "taking over the growth", removal);
        if (outcome_count[0][RSZ_PREEMPTED] != 1) fail("the growth was not preempted");
        if (removal.mtype != MSG_REQ || removal.txn != growth.txn ||
            removal.arg != {1'b0, 7'(capacity(members & ~path(p))), members & ~path(p)})
          fail($sformatf("%s %0d %h takes over REQ %0d %h", removal.mtype.name(), removal.txn,
                         removal.arg, growth.txn, growth.arg));
        expect_outcome(AUTO_DONE, auto_bound(capacity(members)));
      end
      forever begin
        @(posedge clk);
        if (req_msg[0] == removal && rx_frame[0] && rx_rsp_ok[0] && rx_rsp_msg[0].txn == growth.txn)
        begin
          if (rx_rsp_msg[0].arg == growth.arg && is_nack(rx_rsp_msg[0])) old_nacks++;
          if (rx_rsp_msg[0].arg == growth.arg && is_ack(rx_rsp_msg[0])) old_acks++;
          if (rx_rsp_msg[0].arg == removal.arg && is_ack(rx_rsp_msg[0])) new_acks++;
        end
      end
    join_any
    disable fork;
    $display("REQ %0d for the removal met %0d old NACK and %0d old ACK copies, then %0d new ACK copies",
             removal.txn, old_nacks, old_acks, new_acks);
    if (old_nacks == 0 || old_acks == 0 || new_acks == 0)
      fail("the old NACK, the old ACK and the new ACK must all reach the removal's REQ");
    if (takeovers[0] != 1 || held_aborts[0] != 0 || outcome_count[0][RSZ_NACKED] != 0)
      fail("the growth's number was not taken over");
    if (mask_old[0] != (members & ~path(p))) fail("the failed path was not removed");
    if (auto_status[0].preempt != PREEMPT_ABORTED || !auto_status[0].preempt_sw)
      fail("PREEMPT of the removal after the takeover");
  endtask

  // ---------------------------------------------------------------------
  // Model case 10 (dv/tests/cases/resize_model_cases.txt)
  // ---------------------------------------------------------------------
  // REQ phase of one number on end 0's channel: frame starts from its first
  // REQ or PREQ until SWITCH or ABORT of that number, a takeover included
  bit               phase_watch;
  bit               phase_open;
  logic [      3:0] phase_txn;
  int unsigned      phase_starts;
  int unsigned      phase_first;  // frames[0] at its first request
  int unsigned      phase_longest;
  int unsigned      phase_last;  // cycle of the last frame start counted

  always @(posedge clk) begin
    if (!tx_rst_n[0] || !phase_watch) begin
      phase_open = 1'b0;
    end else if (req_msg[0].mtype inside {MSG_REQ, MSG_PREQ}) begin
      if (!phase_open || req_msg[0].txn != phase_txn) begin
        phase_open   = 1'b1;
        phase_txn    = req_msg[0].txn;
        phase_starts = 0;
        phase_first  = frames[0];
      end
      if (frame_start[0]) begin
        phase_starts++;
        phase_last = cycle;
        if (phase_starts > phase_longest) phase_longest = phase_starts;
        if (phase_starts > cfg[0].resize_timeout)
          fail($sformatf("REQ phase of number %0d runs past %0d frame starts", phase_txn,
                         cfg[0].resize_timeout));
      end
    end else if (phase_open && req_msg[0].txn == phase_txn &&
                 req_msg[0].mtype inside {MSG_SWITCH, MSG_ABORT}) begin
      phase_open = 1'b0;
      checks     = checks + 1;
    end
  end

  // Cycle at which the report that brings path p of end 0 to its hold-off
  // is delivered, or -1 while that report is not on its way yet
  function automatic longint failure_due(input int unsigned p);
    int unsigned count;
    bit          have_rt;
    bit          last_rt;
    count   = m_count[0][p];
    have_rt = m_have_rt[0];
    last_rt = m_last_rt[0];
    for (int i = 0; i < in_flight[1].size(); i++) begin
      if (in_flight[1][i].lost || in_flight[1][i].report_bad || !in_flight[1][i].report.rv) continue;
      if (have_rt && in_flight[1][i].report.rt == last_rt) continue;
      have_rt = 1'b1;
      last_rt = in_flight[1][i].report.rt;
      if (in_flight[1][i].report.rdef[p]) count++;
      else count = 0;
      if (count >= cfg[0].auto_holdoff) return longint'(in_flight[1][i].due);
    end
    return -1;
  endfunction

  // Case 10: end 0 removes its parity path with PREQ(n). The far end takes
  // one copy and ACKs it, and every later request copy is lost, as is every
  // answer until the test lets them through. The parity path fails a few
  // frames later and the automatic parity removal takes n over with the
  // same PREQ. With "late" the answers pass two frame starts before the
  // kept timeout runs out: the ACK is taken, and the far end must still
  // know S. With "out" the failure comes late and the answers pass only as
  // the far end gives up, after the kept timeout: ABORT(n), an automatic
  // TIMEOUT, and the retry under n + 1 after a fresh hold-off.
  task automatic run_takeover_timer(input string how);
    logic [MAX_PATHS-1:0] members;
    int unsigned          q;
    int unsigned          timeout;
    int unsigned          start;
    int unsigned          release_at;
    int unsigned          timeouts;
    int unsigned          earlier;
    int unsigned          late_acks;
    int unsigned          first;
    msg_t                 preq;
    msg_t                 retry;
    logic [SEQ_W-1:0]     s;
    q       = NUM_PATHS - 1;
    members = BUILT & ~path(q);
    timeout = (how == "late") ? 24 : 40;
    for (int e = 0; e < 2; e++) cfg[e].resize_timeout = 16'(timeout);
    cfg[0].switch_lead = 4'd6;
    auto_config(0, 3, 256);
    auto_bring_up(members, parity(q), capacity(members));
    phase_watch   = 1'b1;
    phase_longest = 0;

    // One PREQ copy reaches the far end
    drop_rsp[1] = 1'b1;
    cfg[0].tx_parity = '0;
    commit(0, capacity(members), members, 256);
    wait_request('0, 4, "removing the parity", preq);
    if (preq.mtype != MSG_PREQ) fail("the parity removal does not ask with PREQ");
    start = frames[0];
    while (!status[1].far_busy) begin
      @(posedge clk);
      if (frames[0] - start > 8) fail("the far end did not take the PREQ");
    end
    drop_req_lo[0] = delivered_seq[0] + 1;
    drop_req_hi[0] = 32'hFFFF;
    if (!is_ack(rsp_msg[1]) || rsp_msg[1].txn != preq.txn || rsp_msg[1].arg != preq.arg)
      fail("the far end did not ACK the PREQ");

    // The parity path fails and the automatic request takes n over
    wait_frames(0, (how == "late") ? 2 : 22);
    dark[0] = path(q);
    expect_result(0, RSZ_PREEMPTED, 12);
    if (last_pre_kind[0] != PREEMPT_ABORTED) fail("the PREQ was not ended before its answer");
    start = frames[0];
    while (!auto_status[0].open) begin
      @(posedge clk);
      if (frames[0] - start > 4) fail("no automatic request after the preemption");
    end
    if (!auto_status[0].par_removed) fail("the automatic request does not remove the parity");
    if (req_msg[0] != preq || phase_txn != preq.txn)
      fail($sformatf("%s %0d after the preempted PREQ %0d", req_msg[0].mtype.name(),
                     req_msg[0].txn, preq.txn));
    first = phase_first;
    $display("PREQ %0d preempted %0d frames after its first copy", preq.txn, frames[0] - first);

    release_at = first + timeout - 2;
    timeouts   = auto_outcomes[0][AUTO_TIMEOUT];
    if (how == "late") begin
      // S is named late; the SWITCH copies pass again
      while (frames[0] < release_at) @(posedge clk);
      drop_rsp[1] = 1'b0;
      start = frames[0];
      while (req_msg[0].mtype != MSG_SWITCH) begin
        @(posedge clk);
        if (frames[0] - start > 3) fail("the late ACK was not taken");
      end
      drop_req_hi[0] = int'(frame_seq[0]);
      s = req_msg[0].arg;
      if (req_msg[0].txn != preq.txn) fail("SWITCH of another number");
      $display("ACK taken and S = %0d named %0d frames after the first PREQ copy", s,
               frames[0] - first);
      expect_outcome(AUTO_DONE, auto_bound(0));
      // The testbench's own check at frame S must have run
      wait_frames(0, 4);
      if (gap[0]) fail("SWITCH copies were lost, so the check at S was skipped");
      if (!far_known[1] || far_seq[1] != s) fail("the far end does not know S");
      if (par_old[0] != '0 || takeovers[0] != 1 || held_aborts[0] != 0)
        fail("the parity removal did not land under the taken-over number");
    end else begin
      // The answers pass from the moment the far end gives up its record,
      // so only its last ACK copies, still on their way, reach end 0. A
      // timeout started again at the takeover would still be running and
      // take them, as in the model's trace. Should S be named, its SWITCH
      // copies pass, so that the check at frame S is not skipped.
      fork
        begin
          while (status[1].far_busy) @(posedge clk);
          drop_rsp[1] = 1'b0;
          release_at = frames[0];
        end
        begin
          while (!(req_msg[0].mtype == MSG_SWITCH && req_msg[0].txn == preq.txn)) @(posedge clk);
          drop_req_hi[0] = int'(frame_seq[0]);
        end
      join_none
      start = frames[0];
      while (!(auto_status[0].evt_done || auto_status[0].evt_timeout || auto_status[0].evt_nacked))
      begin
        @(posedge clk);
        if (frames[0] - start > timeout + 4) fail("the kept timeout did not run out");
      end
      @(negedge clk);
      earlier = set_reports(q);
      // A late S first reaches the far end, so that its check there runs
      if (auto_status[0].outcome != AUTO_TIMEOUT) begin
        wait_frames(0, 8);
        fail($sformatf("automatic outcome %s, expected AUTO_TIMEOUT", auto_status[0].outcome.name()));
      end
      if (last_result[0] != RSZ_TIMEOUT || !status[0].auto_req)
        fail("RSZ_STATUS does not show an automatic timeout");
      if (auto_outcomes[0][AUTO_TIMEOUT] != timeouts + 1)
        fail("the automatic timeouts did not move by one");
      if (req_msg[0].mtype != MSG_ABORT || req_msg[0].txn != preq.txn)
        fail($sformatf("%s %0d after the timeout of number %0d", req_msg[0].mtype.name(),
                       req_msg[0].txn, preq.txn));
      if (phase_longest != timeout)
        fail($sformatf("the kept timeout ran %0d frame starts", phase_longest));

      // The retry under the next number after a fresh hold-off. Its copies
      // are still lost for a while, so it gets a longer timeout.
      cfg[0].resize_timeout = 16'd40;
      wait_request(req_msg[0], 30, "retrying the parity removal", retry);
      if (retry.mtype != MSG_PREQ || retry.txn != preq.txn + 1'b1 || retry.arg != preq.arg)
        fail($sformatf("%s %0d %h retries PREQ %0d %h", retry.mtype.name(), retry.txn, retry.arg,
                       preq.txn, preq.arg));
      if (set_reports(q) - earlier < cfg[0].auto_holdoff)
        fail("the retry came without a fresh hold-off");

      // The last answers of n meet the retry and are not taken
      start = frames[0];
      while (drop_rsp[1]) begin
        @(posedge clk);
        if (frames[0] - start > 2 * timeout) fail("the far end kept its record");
      end
      late_acks = 0;
      while (frames[0] < release_at + 4) begin
        @(posedge clk);
        if (rx_frame[0] && rx_rsp_ok[0] && is_ack(rx_rsp_msg[0]) && rx_rsp_msg[0].txn == preq.txn)
          late_acks++;
      end
      $display("the far end gave up %0d frames after the first PREQ copy; %0d ACK copies of number %0d arrived after that",
               release_at - first, late_acks, preq.txn);
      if (late_acks == 0) fail("no ACK copy of the far end's last ones reached end 0");
      if (named[0][preq.txn] || outcome_count[0][RSZ_DONE] != 0 || req_msg[0] != retry)
        fail("an answer of the timed-out number was taken");
      disable fork;
      drop_req_lo[0] = -1;
      drop_req_hi[0] = -1;
      expect_outcome(AUTO_DONE, auto_bound(0));
      if (par_old[0] != '0) fail("the retry did not remove the parity");
    end
    $display("longest REQ phase %0d frame starts, timeout %0d", phase_longest, timeout);
    phase_watch = 1'b0;
    drop_req_lo[0] = -1;
    drop_req_hi[0] = -1;
  endtask

  // Case 10 in the check: a software shrink in REQ gets no answer, and a
  // failure preempts it just before the last frame start of its timeout.
  // The automatic removal takes the number over, and its check halves the
  // slope three times, so the kept timeout runs out while it runs. The
  // check ends, ABORT(n) follows the held REQ(n) with no REQ of the new
  // target between, and the removal ends as an automatic timeout.
  task automatic run_takeover_timer_check();
    logic [MAX_PATHS-1:0] members;
    int unsigned          p;
    int unsigned          timeout;
    int unsigned          start;
    int unsigned          timeouts;
    int unsigned          last_start;
    int unsigned          ended;
    longint               due;
    msg_t                 shrink;
    msg_t                 retry;
    members = BUILT;
    p       = 1;
    timeout = 8;
    for (int e = 0; e < 2; e++) cfg[e].resize_timeout = 16'(timeout);
    auto_config(0, 1, 256);
    auto_bring_up(members, '0, capacity(members));
    cfg[0].cm_step_max = 12'd9;
    if (halvings(0) != 3) fail("the testbench expected three halvings");
    // The failure report is on its way for longer than the timeout
    latency[1] = (timeout + 4) * period[0];
    wait_frames(0, 12);
    phase_watch   = 1'b1;
    phase_longest = 0;

    drop_rsp[1] = 1'b1;
    dark[0] = path(p);
    start = frames[0];
    do begin
      @(posedge clk);
      due = failure_due(p);
      if (frames[0] - start > 12) fail("no failure report on its way");
    end while (due < 0);
    if (due - longint'(cycle) < longint'(timeout * period[0]))
      fail("the failure report is too close to time the commit");
    // The last frame start of the timeout comes 20 to 83 cycles after the
    // report, while the check runs
    while (!(frame_start[0] && longint'(cycle + timeout * period[0]) >= due + 20)) @(posedge clk);
    commit(0, capacity(members) - 1, members, 32);
    wait_request('0, 2, "for the shrink", shrink);
    if (shrink.mtype != MSG_REQ) fail("the shrink does not ask with REQ");

    expect_result(0, RSZ_PREEMPTED, timeout);
    if (last_pre_kind[0] != PREEMPT_ABORTED) fail("the shrink was not ended before its answer");
    timeouts = auto_outcomes[0][AUTO_TIMEOUT];
    last_start = 0;
    start = frames[0];
    while (!auto_status[0].evt_timeout) begin
      @(posedge clk);
      if (frame_start[0]) last_start = cycle;
      if (req_msg[0] != shrink && !(req_msg[0].mtype == MSG_ABORT && req_msg[0].txn == shrink.txn))
        fail($sformatf("%s %0d %h follows the held REQ %0d %h", req_msg[0].mtype.name(),
                       req_msg[0].txn, req_msg[0].arg, shrink.txn, shrink.arg));
      if (frames[0] - start > timeout) fail("the automatic request did not time out");
    end
    ended = cycle;
    @(negedge clk);
    $display("cycle %0d: REQ %0d preempted; cycle %0d: last frame start of its timeout; cycle %0d: automatic timeout",
             pre_cycle[0], shrink.txn, last_start, ended);
    if (!(pre_cycle[0] < last_start && last_start < ended))
      fail("the kept timeout did not run out in the automatic check");
    if (phase_longest != timeout) fail($sformatf("the kept timeout ran %0d frame starts", phase_longest));
    if (auto_status[0].outcome != AUTO_TIMEOUT || auto_outcomes[0][AUTO_TIMEOUT] != timeouts + 1)
      fail("AUTO_STATUS does not show one more timeout");
    wait_cycles(2);
    if (last_result[0] != RSZ_TIMEOUT || !status[0].auto_req)
      fail("RSZ_STATUS does not show an automatic timeout");
    if (req_msg[0].mtype != MSG_ABORT || req_msg[0].txn != shrink.txn || held_aborts[0] != 1 ||
        takeovers[0] != 0)
      fail("no ABORT of the held number after the timeout");

    // The removal again under the next number, at the halved slope. The
    // answers queue behind the slow reports, so the retry gets a longer
    // timeout.
    for (int e = 0; e < 2; e++) cfg[e].resize_timeout = 16'd24;
    drop_rsp[1] = 1'b0;
    latency[1]  = 150;
    wait_request(req_msg[0], 20, "retrying the removal", retry);
    if (retry.mtype != MSG_REQ || retry.txn != shrink.txn + 1'b1)
      fail($sformatf("%s %0d retries the removal after REQ %0d", retry.mtype.name(), retry.txn,
                     shrink.txn));
    expect_outcome(AUTO_DONE, auto_bound(8 * capacity(members)));
    if ((mask_old[0] & path(p)) != 0 || want_slope[0] != 32) fail("the retry did not remove the path");
    phase_watch = 1'b0;
  endtask

  // Case 10 with short frames, as on the formal build, where the check of 22 cycles spans
  // more than a frame. A software shrink in REQ gets no answer, and a failure report makes
  // the automatic removal due a few cycles before the last frame start of the REQ timeout,
  // so the removal takes the number over and the kept timeout runs out while its check
  // runs. The check must end right there: the automatic timeout and ABORT of the number
  // before the next frame takes its message, and no REQ phase above resize_timeout frame
  // starts. Each round adds a cycle to the report's latency, so the timeout meets every
  // cycle of the check over a frame's worth of rounds.
  task automatic run_takeover_timer_race();
    logic [MAX_PATHS-1:0] members;
    int unsigned          p;
    int unsigned          timeout;
    int unsigned          rounds;
    int unsigned          start;
    int unsigned          span;
    int unsigned          ended;
    int unsigned          in_check;
    longint               due;
    msg_t                 shrink;
    members = BUILT;
    p       = 1;
    timeout = 12;
    rounds  = 17;
    in_check = 0;
    period[0] = 16;
    period[1] = 17;
    for (int e = 0; e < 2; e++) cfg[e].resize_timeout = 16'(timeout);
    auto_config(0, 1, 256);
    auto_bring_up(members, '0, capacity(members));

    // The same shrink without a failure times out in REQ, which gives the cycles from
    // its commit at a frame start to the last frame start of its timeout
    phase_watch = 1'b1;
    drop_rsp[1] = 1'b1;
    while (!frame_start[0]) @(posedge clk);
    start = cycle;
    commit(0, capacity(members) - 1, members, 32);
    expect_result(0, RSZ_TIMEOUT, timeout + 4);
    span = phase_last - start;
    phase_watch = 1'b0;
    $display("cycle %0d: a shrink committed at a frame start times out at the frame start %0d cycles later",
             cycle, span);

    for (int round = 0; round < int'(rounds); round++) begin
      // Start over from a transmit reset once the reports are clean again
      dark[0] = '0;
      drop_rsp[1] = 1'b0;
      wait_cycles(latency[1] + 4 * period[1]);
      reset_rx(0, 2);
      reset_tx(0, 3);
      latency[1] = (timeout + 6) * period[0] + round;
      auto_bring_up(members, '0, capacity(members));
      phase_watch   = 1'b1;
      phase_longest = 0;

      drop_rsp[1] = 1'b1;
      dark[0] = path(p);
      start = frames[0];
      do begin
        @(posedge clk);
        due = failure_due(p);
        if (frames[0] - start > 12) fail("no failure report on its way");
      end while (due < 0);
      while (!(frame_start[0] && longint'(cycle + span) >= due + 4)) @(posedge clk);
      if (longint'(cycle + span) >= due + 4 + longint'(period[0]))
        fail("the failure report came too soon to time the commit");
      commit(0, capacity(members) - 1, members, 32);
      wait_request('0, 4, "for the shrink", shrink);
      if (shrink.mtype != MSG_REQ) fail("the shrink does not ask with REQ");
      expect_result(0, RSZ_PREEMPTED, timeout);
      if (last_pre_kind[0] != PREEMPT_ABORTED) fail("the shrink was not ended before its answer");

      start = frames[0];
      while (!auto_status[0].evt_timeout) begin
        @(posedge clk);
        if (req_msg[0] != shrink && !(req_msg[0].mtype == MSG_ABORT && req_msg[0].txn == shrink.txn))
          fail($sformatf("%s %0d %h follows the held REQ %0d %h", req_msg[0].mtype.name(),
                         req_msg[0].txn, req_msg[0].arg, shrink.txn, shrink.arg));
        if (frames[0] - start > timeout) fail("the automatic request did not time out");
      end
      ended = cycle;
      @(negedge clk);
      $display("round %0d: REQ %0d preempted at cycle %0d, last frame start of its timeout at %0d, automatic timeout at %0d",
               round, shrink.txn, pre_cycle[0], phase_last, ended);
      // A takeover that meets the frame start enters its check a few cycles after it, once
      // the decision's target is ready, and times out in the check's second cycle. The next
      // frame takes its message a cycle after its start, and that must be ABORT.
      if (ended + 1 >= phase_last + period[0])
        fail($sformatf("the automatic timeout came %0d cycles after the kept timeout ran out",
                       ended - phase_last));
      if (phase_last > pre_cycle[0] + 1 && phase_last < pre_cycle[0] + 22) in_check++;
      if (auto_status[0].outcome != AUTO_TIMEOUT) fail("AUTO_STATUS does not show a timeout");
      wait_cycles(2);
      if (req_msg[0].mtype != MSG_ABORT || req_msg[0].txn != shrink.txn)
        fail("no ABORT of the held number after the timeout");
      phase_watch = 1'b0;
      checks = checks + 1;
    end
    $display("%0d of %0d rounds ran the kept timeout out in the automatic check", in_check, rounds);
    if (in_check < rounds / 2) fail("too few rounds ran the kept timeout out in the check");
  endtask

  // Numbers given up quickly under a setting that refuses or drops the
  // automatic request. In each of 16 rounds a software commit is preempted
  // in REQ by a failure of one judged frame, and its held number is given up
  // with ABORT, so the numbers come round to the first one well inside its
  // hold of 2 x resize_timeout + 16 frame starts. That number must not open
  // a request before its hold ends, and opens the next one after it: a
  // software commit, or an automatic request that waits in its check.
  // With answered set, the first number is instead a shrink that completes
  // and whose later SWITCH copies are all lost, and the 15 numbers after it
  // are given up (model case 11). It is held from its DONE just the same.
  task automatic run_txn_hold(input string setting, input string reuse, input bit answered);
    logic [MAX_PATHS-1:0] members;
    logic [MAX_PATHS-1:0] target;
    int unsigned          slots;
    int unsigned          target_slots;
    int unsigned          p;
    int unsigned          q;
    int unsigned          limit;
    int unsigned          start;
    int unsigned          first_give_up;
    int unsigned          rounds_frames;
    logic [3:0]           first;
    int unsigned          rounds;
    msg_t                 seen;
    msg_t                 prior;
    if (NUM_PATHS < 4) fail("the hold run needs four paths");
    p = 1;
    q = NUM_PATHS - 1;
    for (int e = 0; e < 2; e++) cfg[e].resize_timeout = 16'd60;
    limit = 2 * cfg[0].resize_timeout + GIVE_UP_EXTRA;
    auto_config(0, 1, 256);

    // A commit that passes its own check under the setting
    members      = BUILT;
    slots        = capacity(members);
    target       = members;
    target_slots = slots - 1;
    case (setting)
      "enable": begin
        target       = members & ~path(q);
        target_slots = capacity(target);
      end
      "step_max": begin
        members      = BUILT & ~path(q);
        slots        = capacity(members);
        target       = BUILT;
        target_slots = slots;
      end
      "spp": target_slots = 0;
      "slope0", "auto_en", "rx_reset": ;
      default: fail($sformatf("unknown setting %s", setting));
    endcase
    auto_bring_up(members, '0, slots);
    case (setting)
      "enable": cfg[0].tx_path_enable[q] = 1'b0;
      "slope0": cfg[0].auto_slope = '0;
      "step_max": cfg[0].cm_step_max = 12'd8;
      "spp": cfg[0].slots_per_path = SLOTS_PER_PATH_W'(4);
      default: ;
    endcase
    // The answered number, its far end record left open
    rounds = 16;
    if (answered) begin
      if (setting != "slope0" || reuse != "software") fail("the answered run needs slope0 and software reuse");
      commit(0, target_slots - 1, target, 256);
      expect_result(0, RSZ_DONE, open_bound[0] + 2);
      if (req_msg[0].mtype != MSG_SWITCH) fail("no SWITCH after the answered shrink");
      first = req_msg[0].txn;
      first_give_up = frames[0];
      drop_req_lo[0] = 0;
      drop_req_hi[0] = 32'hFFFF;
      rounds = 15;
      $display("cycle %0d: number %0d answered and switched, its SWITCH copies lost", cycle, first);
    end

    drop_rsp[1] = 1'b1;
    dark_frames[0] = 0;
    dark[0] = path(p);

    if (!answered) begin
      first = 4'(req_msg[0].txn + 1'b1);
      first_give_up = 0;
    end
    start = frames[0];
    for (int round = 0; round < rounds; round++) begin
      while (status[0].busy || auto_status[0].due) @(negedge clk);
      if (status[0].txn_held) fail($sformatf("round %0d: the next number is held already", round));
      prior = req_msg[0];
      commit(0, target_slots, target, 256);
      wait_request(prior, 4, "of the software commit", seen);
      if (seen.txn != 4'(first + round + int'(answered)))
        fail($sformatf("round %0d: REQ %0d, number %0d expected", round, seen.txn,
                       4'(first + round + int'(answered))));

      $display("cycle %0d: round %0d, REQ %0d", cycle, round, seen.txn);

      // One bad report preempts it
      dark_frames[0] = 3;
      while (!(status[0].result_pulse && status[0].result == RSZ_PREEMPTED)) begin
        @(posedge clk);
        if (frames[0] - start > limit) fail("no preemption");
      end
      @(negedge clk);
      if (setting == "auto_en") cfg[0].auto_en = 1'b0;
      if (setting == "rx_reset") reset_rx(0, 2);
      while (req_msg[0] == seen) begin
        @(negedge clk);
        if (frames[0] - start > limit) fail("the held number was neither taken over nor given up");
      end
      if (req_msg[0].mtype != MSG_ABORT || req_msg[0].txn != seen.txn)
        fail($sformatf("round %0d: %s %0d follows the held REQ %0d", round, req_msg[0].mtype.name(),
                       req_msg[0].txn, seen.txn));
      if (round == 0 && !answered) first_give_up = frames[0];
      cfg[0].auto_en = 1'b1;
    end
    wait_cycles(2);
    rounds_frames = frames[0] - first_give_up;
    $display("%0d numbers ended in %0d frames, hold %0d frames", rounds + int'(answered), rounds_frames,
             limit);
    if (give_ups[0] != rounds || held_aborts[0] != rounds || takeovers[0] != 0)
      fail($sformatf("%0d numbers given up, %0d by ABORT of a held number, %0d taken over",
                     give_ups[0], held_aborts[0], takeovers[0]));
    while (auto_status[0].due || status[0].busy) @(negedge clk);
    if (!status[0].txn_held || 4'(req_msg[0].txn + 1'b1) != first)
      fail("the first number is not held when it comes round");

    // A software commit is refused at once
    prior = req_msg[0];
    commit(0, target_slots, target, 256);
    expect_result(0, RSZ_REFUSED, 2);
    @(negedge clk);
    if (status[0].busy || !status[0].txn_held || req_msg[0] != prior || held_refusals[0] != 1)
      fail($sformatf("the commit with the next number held was not refused at once: busy %0b, held %0b, %s %0d, %0d refusals",
                     status[0].busy, status[0].txn_held, req_msg[0].mtype.name(), req_msg[0].txn,
                     held_refusals[0]));

    case (reuse)
      "software": begin
        while (status[0].txn_held) @(negedge clk);
        prior = req_msg[0];
        commit(0, target_slots, target, 256);
        wait_request(prior, 4, "reusing the number", seen);
      end
      "auto": begin
        // Set right, a failure opens an automatic request, which waits in
        // its check with BUSY set and software refused
        case (setting)
          "enable": cfg[0].tx_path_enable[q] = 1'b1;
          "slope0": cfg[0].auto_slope = SLOPE_W'(256);
          "step_max": cfg[0].cm_step_max = 12'd64;
          "spp": cfg[0].slots_per_path = SLOTS_PER_PATH_W'(168);
          default: ;
        endcase
        dark_frames[0] = 3;
        while (!auto_status[0].open) @(negedge clk);
        if (!status[0].txn_held) fail("the hold ended prior the automatic request");
        wait_frames(0, 2);
        if (!status[0].busy || req_msg[0] != prior) fail("the automatic request did not wait");
        commit(0, target_slots, target, 256);
        @(negedge clk);
        if (last_result[0] != RSZ_REFUSED || !status[0].busy)
          fail("a commit during the wait was not refused busy");
        while (req_msg[0] == prior) begin
          @(negedge clk);
          if (!status[0].txn_held && frames[0] - first_give_up > limit + 2)
            fail("the automatic request did not follow the hold");
        end
        seen = req_msg[0];
        if (!status[0].auto_req) fail("the request after the hold is not the automatic one");
      end
      default: fail($sformatf("unknown reuse %s", reuse));
    endcase
    if (seen.txn != first) fail($sformatf("REQ %0d after the hold, number %0d expected", seen.txn, first));
    if (frames[0] - first_give_up < limit)
      fail($sformatf("number %0d came back %0d frames after its end, the hold is %0d", first,
                     frames[0] - first_give_up, limit));
    $display("number %0d came back %0d frames after its end", first, frames[0] - first_give_up);
    drop_rsp[1] = 1'b0;
    drop_req_lo[0] = -1;
    drop_req_hi[0] = -1;
    checks = checks + 1;
  endtask

  task automatic run_auto(input string which);
    case (which)
      "auto_holdoff": run_auto_holdoff();
      "auto_set_aside": run_auto_set_aside();
      "auto_rv_rt": run_auto_rv_rt();
      "auto_parity_only": run_auto_parity_only();
      "auto_data_parity": run_auto_data_parity();
      "auto_impossible": run_auto_impossible();
      "auto_slope": run_auto_slope();
      "auto_refused": run_auto_refused();
      "auto_bringup": run_auto_bringup();
      "auto_pre_check": run_auto_preempt("check");
      "auto_pre_req": run_auto_preempt("req");
      "auto_pre_ramp256": run_auto_preempt("ramp256");
      "auto_pre_ramp64": run_auto_preempt("ramp64");
      "auto_pre_removal": run_auto_preempt("removal");
      "auto_second": run_auto_second();
      "auto_busy": run_auto_busy();
      "auto_nack": run_auto_nack();
      "auto_enable": run_auto_enable();
      "auto_resets": run_auto_resets();
      "auto_wrap": run_auto_wrap();
      "auto_paths": run_auto_paths();
      "auto_named_s_parity": run_auto_named_s("parity");
      "auto_named_s_shrink": run_auto_named_s("shrink");
      "auto_parity_waits_req": run_auto_parity_waits("req");
      "auto_parity_waits_switch": run_auto_parity_waits("switch");
      "auto_parity_waits_ramp": run_auto_parity_waits("ramp");
      "takeover_wrap": run_takeover_wrap();
      "takeover_stale": run_takeover_stale();
      "takeover_timer_late": run_takeover_timer("late");
      "takeover_timer_out": run_takeover_timer("out");
      "takeover_timer_check": run_takeover_timer_check();
      "takeover_timer_race": run_takeover_timer_race();
      "txn_hold": begin
        string setting;
        string reuse;
        bit    answered;
        if (!$value$plusargs("setting=%s", setting)) setting = "slope0";
        if (!$value$plusargs("reuse=%s", reuse)) reuse = "software";
        answered = $test$plusargs("answered");
        run_txn_hold(setting, reuse, answered);
      end
      default: fail($sformatf("unknown mode %s", which));
    endcase
  endtask

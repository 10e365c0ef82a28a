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

      if (rst_d1) begin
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
      default: fail($sformatf("unknown mode %s", which));
    endcase
  endtask

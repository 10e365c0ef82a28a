// Resize handshake harness run as concurrent SVA, with random commits and losses
module tb_fv_resize #(
    parameter int unsigned NUM_PATHS = 2
);
  import bl_pkg::*;

  localparam int unsigned LEAD = 2;
  localparam int unsigned TIMEOUT = 4;
  localparam int unsigned SLOTS_LIMIT = 3;
  localparam int unsigned FRAME_MIN = 16;
  localparam int unsigned FRAME_MAX = 18;

  logic                      clk;
  logic                      rst_n;
  logic [1:0]                frame;
  logic [1:0][    SEQ_W-1:0] seq_start;
  logic [1:0]                commit;
  logic [1:0][  SLOTS_W-1:0] slots;
  logic [1:0][NUM_PATHS-1:0] members;
  par_t [1:0]                parity;
  logic [1:0][          1:0] slope_shift;
  logic [1:0]                deliver;
  logic [1:0]                req_lost;
  logic [1:0]                rsp_lost;
  logic [1:0][NUM_PATHS-1:0] locked;
  logic [1:0][NUM_PATHS-1:0] in_window;
  report_t [1:0]             report;
  logic [1:0]                report_ok;
  logic [1:0]                auto_en;
  logic [1:0][          7:0] holdoff;
  logic [1:0][          1:0] auto_shift;

  bl_fv_resize #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_MIN  (FRAME_MIN),
      .FRAME_MAX  (FRAME_MAX),
      .TIMEOUT    (TIMEOUT),
      .LEAD       (LEAD),
      .SLOTS_LIMIT(SLOTS_LIMIT)
  ) u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_frame      (frame),
      .i_seq_start  (seq_start),
      .i_commit     (commit),
      .i_slots      (slots),
      .i_members    (members),
      .i_parity     (parity),
      .i_slope_shift(slope_shift),
      .i_deliver    (deliver),
      .i_req_lost   (req_lost),
      .i_rsp_lost   (rsp_lost),
      .i_locked     (locked),
      .i_in_window  (in_window),
      .i_report     (report),
      .i_report_ok  (report_ok),
      .i_auto_en    (auto_en),
      .i_holdoff    (holdoff),
      .i_auto_shift (auto_shift)
  );

  string       test_name;
  int unsigned run_cycles;
  int unsigned cycle;
  int unsigned watchdog_cycles;
  int unsigned req_loss_percent;
  int unsigned rsp_loss_percent;
  int unsigned unlocked_percent;
  int unsigned commit_per_mille;
  int unsigned min_switches;
  int unsigned min_nacks;
  int unsigned min_timeouts;
  int unsigned min_at_bound;
  int unsigned min_parity_switches;
  bit          worst;
  int unsigned req_frames;
  int unsigned frame_len           [2];
  int unsigned frame_gap           [2];
  int unsigned switches;
  int unsigned parity_switches;
  int unsigned nacks;
  int unsigned timeouts;
  int unsigned refusals;
  int unsigned arrivals;
  int unsigned at_bound;
  int unsigned fail_changes;  // changes of the failed paths in 5,000 cycles
  int unsigned min_auto;
  int unsigned min_preempted;
  int unsigned auto_done;
  int unsigned preempt_aborts;
  int unsigned preempt_stops;
  int unsigned preempt_max;
  int unsigned takeovers;
  int unsigned given_up;
  int unsigned min_takeovers;
  logic [1:0][NUM_PATHS-1:0] bad;
  logic [1:0]                rt;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Outcomes seen, so that a run that never switches cannot pass
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) fail($sformatf("watchdog after %0d cycles", cycle));
    if (rst_n) begin
      for (int d = 0; d < 2; d++) begin
        if (u_harness.ended[d] && u_harness.handshake_r[d] &&
            u_harness.status[d].result == RSZ_DONE) begin
          switches <= switches + 1;
          if (u_harness.parity_req_r[d]) parity_switches <= parity_switches + 1;
        end
        if (u_harness.ended[d] && u_harness.status[d].result == RSZ_NACKED) nacks <= nacks + 1;
        if (u_harness.ended[d] && u_harness.status[d].result == RSZ_TIMEOUT) begin
          timeouts <= timeouts + 1;
        end
        if (u_harness.ended[d] && u_harness.status[d].result == RSZ_REFUSED) begin
          refusals <= refusals + 1;
        end
        if (u_harness.s_arrived_r[d]) arrivals <= arrivals + 1;
        if (u_harness.ended[d] && u_harness.frames_open_r[d] == u_harness.bound_r[d]) begin
          at_bound <= at_bound + 1;
        end
        if (u_harness.ended[d] && u_harness.is_auto[d] && u_harness.status[d].result == RSZ_DONE) begin
          auto_done <= auto_done + 1;
        end
        if (u_harness.ended[d] && u_harness.status[d].result == RSZ_PREEMPTED) begin
          if (u_harness.aborted[d]) preempt_aborts <= preempt_aborts + 1;
          else preempt_stops <= preempt_stops + 1;
        end
        if (u_harness.take_watch[d] && u_harness.unit_req[d]) takeovers <= takeovers + 1;
        if (u_harness.take_abort[d]) given_up <= given_up + 1;
        if (u_harness.preempted_r[d] && u_harness.preempt_frames_r[d] > preempt_max) begin
          preempt_max <= u_harness.preempt_frames_r[d];
        end
      end
    end
  end

  // Frame tickers of 16 to 18 cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      frame <= '0;
      for (int e = 0; e < 2; e++) begin
        frame_gap[e] = 0;
        frame_len[e] = worst ? FRAME_MIN : $urandom_range(FRAME_MAX, FRAME_MIN);
      end
    end else begin
      for (int e = 0; e < 2; e++) begin
        frame_gap[e]++;
        frame[e] <= 1'b0;
        if (frame_gap[e] >= frame_len[e]) begin
          frame[e] <= 1'b1;
          frame_gap[e] = 0;
          frame_len[e] = worst ? FRAME_MIN : $urandom_range(FRAME_MAX, FRAME_MIN);
        end
      end
    end
  end

  // Commits, channel and receive state
  always @(posedge clk) begin
    if (!rst_n) begin
      commit    <= '0;
      deliver   <= '0;
      req_lost  <= '0;
      rsp_lost  <= '0;
      locked    <= '1;
      in_window <= '1;
    end else begin
      for (int e = 0; e < 2; e++) begin
        commit[e] <= ($urandom_range(999) < commit_per_mille);
        slope_shift[e] <= 2'($urandom_range(2));

        // Now and then a new parity field with the slots and members in
        // force, otherwise the parity in force with a new size
        if ($urandom_range(99) < 15) begin
          parity[e]       <= '0;
          parity[e].valid <= 1'($urandom_range(1));
          parity[e].idx   <= PATH_IDX_W'($urandom_range(NUM_PATHS - 1));
          slots[e]        <= u_harness.slots_q[e][SLOTS_Q_W-1:SLOT_FRAC_W];
          members[e]      <= u_harness.mask_old[e][NUM_PATHS-1:0];
        end else begin
          parity[e]  <= u_harness.par_old[e];
          slots[e]   <= SLOTS_W'($urandom_range(SLOTS_LIMIT));
          members[e] <= NUM_PATHS'($urandom_range((1 << NUM_PATHS) - 1, 1));
        end
        deliver[e]  <= ($urandom_range(99) < 30);
        req_lost[e] <= ($urandom_range(99) < req_loss_percent);
        rsp_lost[e] <= ($urandom_range(99) < rsp_loss_percent);
        if ($urandom_range(63) == 0) begin
          for (int p = 0; p < NUM_PATHS; p++) begin
            locked[e][p]    <= ($urandom_range(99) >= unlocked_percent);
            in_window[e][p] <= ($urandom_range(99) >= unlocked_percent);
          end
        end
      end
    end
  end

  // Failure reports: each end's far end marks the failed paths of its
  // transmit direction, now and then a dark link, and RT repeats when no
  // frame was judged
  always @(posedge clk) begin
    if (!rst_n) begin
      report    <= '0;
      report_ok <= '0;
      bad       <= '0;
      rt        <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if ($urandom_range(4999) < fail_changes) begin
          bad[e] = '0;
          if ($urandom_range(3) != 0) bad[e][$urandom_range(NUM_PATHS - 1)] = 1'b1;
        end
        if ($urandom_range(99) < 85) rt[e] = !rt[e];
        report_ok[e]   <= $urandom_range(99) < 95;
        report[e].rv   <= $urandom_range(99) < 95;
        report[e].rt   <= rt[e];
        report[e].rdef <= '0;
        for (int p = 0; p < NUM_PATHS; p++) begin
          report[e].rdef[p] <= bad[e][p] ? $urandom_range(99) < 95 : $urandom_range(99) < 2;
        end
        if ($urandom_range(99) < 2) report[e].rdef <= MAX_PATHS'((1 << NUM_PATHS) - 1);
        if ($urandom_range(999) == 0) holdoff[e] <= 8'($urandom_range(4));
        auto_shift[e] <= 2'($urandom_range(2));
      end
    end
  end

  // The loss limit is applied to the delivery of this cycle
  always @(negedge clk) begin
    for (int e = 0; e < 2; e++) begin
      if (u_harness.req_lost_run_r[e] >= 2'(LEAD)) req_lost[e] = 1'b0;
    end
  end

  // Frame starts of end 0 in its REQ phase
  always @(posedge clk) begin
    if (!u_harness.asked[0]) req_frames <= 0;
    else if (u_harness.frame_start[0]) req_frames <= req_frames + 1;
  end

  // Worst case of end 0: a commit three cycles before a frame start, so
  // that the 22-cycle check spans two of them, then a grow to three slots
  // on both paths or a shrink to zero slots that removes a path, at the
  // slowest slope. End 1 only answers. Its frames reach end 0 on the frame
  // starts of end 0, and the ACK gets through only on the frame start that
  // would time the request out, where the ACK wins.
  always @(negedge clk) begin
    if (worst && rst_n) begin
      commit[0]      = !u_harness.busy[0] && u_harness.gap_r[0] == 5'(FRAME_MIN - 3);
      commit[1]      = 1'b0;
      slope_shift[0] = 2'd2;
      parity[0]      = u_harness.par_old[0];
      if (u_harness.slots_q[0] == '0) begin
        slots[0]   = SLOTS_W'(SLOTS_LIMIT);
        members[0] = '1;
      end else begin
        slots[0]   = '0;
        members[0] = NUM_PATHS'(1);
      end
      deliver     = {u_harness.frame_start[0], 1'b0};
      req_lost    = '0;
      rsp_lost[0] = 1'b0;
      rsp_lost[1] = !(u_harness.asked[0] && u_harness.frame_start[0] && req_frames == TIMEOUT - 1);
    end
  end

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "formal_sva_resize";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 200000;
    if (!$value$plusargs("req_loss=%d", req_loss_percent)) req_loss_percent = 20;
    if (!$value$plusargs("rsp_loss=%d", rsp_loss_percent)) rsp_loss_percent = 20;
    if (!$value$plusargs("unlocked=%d", unlocked_percent)) unlocked_percent = 10;
    if (!$value$plusargs("commit=%d", commit_per_mille)) commit_per_mille = 5;
    if (!$value$plusargs("min_switches=%d", min_switches)) min_switches = 20;
    if (!$value$plusargs("min_nacks=%d", min_nacks)) min_nacks = 0;
    if (!$value$plusargs("min_timeouts=%d", min_timeouts)) min_timeouts = 0;
    if (!$value$plusargs("min_at_bound=%d", min_at_bound)) min_at_bound = 0;
    worst           = $test$plusargs("worst");
    if (!$value$plusargs("fail=%d", fail_changes)) fail_changes = 0;
    if (!$value$plusargs("min_auto=%d", min_auto)) min_auto = 0;
    if (!$value$plusargs("min_preempted=%d", min_preempted)) min_preempted = 0;
    if (!$value$plusargs("min_takeovers=%d", min_takeovers)) min_takeovers = 0;
    takeovers       = 0;
    given_up        = 0;
    auto_en         = (fail_changes != 0) ? 2'b11 : 2'b00;
    holdoff         = {8'd2, 8'd3};
    auto_shift      = '0;
    auto_done       = 0;
    preempt_aborts  = 0;
    preempt_stops   = 0;
    preempt_max     = 0;
    watchdog_cycles = run_cycles + 1000;
    cycle           = 0;
    switches        = 0;
    parity_switches = 0;
    nacks           = 0;
    timeouts        = 0;
    refusals        = 0;
    arrivals        = 0;
    at_bound        = 0;
    commit          = '0;
    slots           = '0;
    members         = '0;
    parity          = '0;
    slope_shift     = '0;
    for (int e = 0; e < 2; e++) seq_start[e] = SEQ_W'($urandom);
    if (!$value$plusargs("min_parity_switches=%d", min_parity_switches))
      min_parity_switches = worst ? 0 : 5;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait (cycle >= run_cycles);
    if (u_harness.sva_errors != 0) fail($sformatf("%0d assertion failures", u_harness.sva_errors));
    $display("%0d switches, %0d NACKs, %0d timeouts, %0d refusals, %0d switch frames checked",
             switches, nacks, timeouts, refusals, arrivals);
    $display("%0d requests ended on the frame start of their bound", at_bound);
    $display("%0d parity changes switched", parity_switches);
    $display("%0d automatic requests done, %0d preempted before S and %0d after, at most %0d frame starts after a preemption",
             auto_done, preempt_aborts, preempt_stops, preempt_max);
    $display("%0d held numbers taken over and %0d given up with ABORT", takeovers, given_up);
    if (auto_done < min_auto) fail($sformatf("only %0d automatic requests done", auto_done));
    if (takeovers < min_takeovers || given_up < min_takeovers)
      fail($sformatf("only %0d takeovers and %0d held numbers given up", takeovers, given_up));
    if (preempt_aborts < min_preempted || preempt_stops < min_preempted) begin
      fail($sformatf("only %0d and %0d preemptions", preempt_aborts, preempt_stops));
    end
    if (switches < min_switches) fail($sformatf("only %0d switches", switches));
    if (arrivals < switches / 2) fail($sformatf("only %0d switch frames checked", arrivals));
    if (nacks < min_nacks) fail($sformatf("only %0d NACKs", nacks));
    if (timeouts < min_timeouts) fail($sformatf("only %0d timeouts", timeouts));
    if (at_bound < min_at_bound) fail($sformatf("only %0d requests reached their bound", at_bound));
    if (parity_switches < min_parity_switches)
      fail($sformatf("only %0d parity changes switched", parity_switches));
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

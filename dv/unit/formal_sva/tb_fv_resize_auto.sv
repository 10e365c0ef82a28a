// Decision harness of the automatic shrink run as concurrent SVA, with random reports
module tb_fv_resize_auto #(
    parameter int unsigned NUM_PATHS   = 4,
    parameter int unsigned HOLDOFF_MAX = 4
);
  import bl_pkg::*;

  logic                        clk;
  logic                        tx_rst_n;
  logic                        rx_rst_n;
  logic                        auto_en;
  logic [                 7:0] holdoff;
  logic [SLOTS_PER_PATH_W-1:0] slots_per_path;
  logic                        rx_frame;
  report_t                     rx_report;
  logic                        rx_report_ok;
  logic [       NUM_PATHS-1:0] members;
  par_t                        parity;
  logic [         SLOTS_W-1:0] slots;
  logic                        take;
  logic                        req_end;
  logic                        preempt;
  logic                        restart;

  bl_fv_resize_auto #(
      .NUM_PATHS  (NUM_PATHS),
      .HOLDOFF_MAX(HOLDOFF_MAX)
  ) u_harness (
      .i_clk           (clk),
      .i_tx_rst_n      (tx_rst_n),
      .i_rx_rst_n      (rx_rst_n),
      .i_auto_en       (auto_en),
      .i_holdoff       (holdoff),
      .i_slots_per_path(slots_per_path),
      .i_rx_frame      (rx_frame),
      .i_rx_report     (rx_report),
      .i_rx_report_ok  (rx_report_ok),
      .i_members       (members),
      .i_parity        (parity),
      .i_slots         (slots),
      .i_take          (take),
      .i_end           (req_end),
      .i_preempt       (preempt),
      .i_restart       (restart)
  );

  string       test_name;
  int unsigned run_cycles;
  int unsigned cycle;
  int unsigned toggle_per_mille;
  int unsigned empty_percent;
  int unsigned reset_every;
  int unsigned min_takes;
  int unsigned frame_gap;
  int unsigned frame_len;
  int unsigned data_takes;
  int unsigned parity_takes;
  int unsigned impossible_takes;
  int unsigned double_takes;
  int unsigned carried_takes;
  int unsigned preemptions;
  int unsigned set_asides;
  logic [NUM_PATHS-1:0] bad;
  logic                 rt;

  // Target of the open request, applied when it completes
  logic [NUM_PATHS-1:0] open_mask;
  par_t                 open_parity;
  logic [  SLOTS_W-1:0] open_slots;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // A random membership: data members, a parity path beside them now and
  // then, and slots that the members carry at the slots per path chosen
  task automatic new_config(input bit allow_empty);
    logic [NUM_PATHS-1:0] mask;
    par_t                 par;
    int unsigned          room;
    int unsigned          count;
    logic [SLOTS_PER_PATH_W-1:0] spp;
    spp  = ($urandom_range(3) == 0) ? 8'($urandom_range(255, 8)) : 8'd183;
    mask = NUM_PATHS'($urandom_range((1 << NUM_PATHS) - 1, 1));
    if (allow_empty && $urandom_range(99) < empty_percent) mask = '0;
    par = '0;
    if (mask != '0 && ~mask != '0 && $urandom_range(1)) begin
      do par.idx = PATH_IDX_W'($urandom_range(NUM_PATHS - 1)); while (mask[par.idx]);
      par.valid = 1'b1;
    end
    count = $countones(mask);
    room  = (int'(spp) * count) / 16;
    if (room > 80) room = 80;
    slots_per_path <= spp;
    members <= mask;
    parity  <= par;
    slots   <= SLOTS_W'($urandom_range(room));
  endtask

  // Failed paths now and then: the parity path, a data member, or two
  task automatic new_bad();
    bad = '0;
    case ($urandom_range(9))
      0, 1: ;
      2, 3, 4: bad[$urandom_range(NUM_PATHS - 1)] = 1'b1;
      5: if (parity.valid) bad[parity.idx] = 1'b1;
      default: begin
        int unsigned first;
        first = $urandom_range(NUM_PATHS - 1);
        bad[first] = 1'b1;
        bad[(first + $urandom_range(NUM_PATHS - 1, 1)) % NUM_PATHS] = 1'b1;
      end
    endcase
  endtask

  // Outcomes seen, so that a run that never removes a path cannot pass
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > run_cycles + 1000) fail($sformatf("watchdog after %0d cycles", cycle));
    if (tx_rst_n && rx_rst_n) begin
      if (u_harness.take) begin
        if (u_harness.impossible) impossible_takes <= impossible_takes + 1;
        else if (u_harness.par_only) parity_takes <= parity_takes + 1;
        else data_takes <= data_takes + 1;
        if (!u_harness.impossible && !u_harness.par_only &&
            $countones(u_harness.removed) >= 2) begin
          double_takes <= double_takes + 1;
        end
        if (!u_harness.impossible &&
            (u_harness.carried_r & u_harness.removed & ~u_harness.earned) != '0) begin
          carried_takes <= carried_takes + 1;
        end
      end
      if (u_harness.preempted) preemptions <= preemptions + 1;
      if (u_harness.set_aside) set_asides <= set_asides + 1;
    end
  end

  // Far end: a report in every frame of 12 to 40 cycles
  always @(posedge clk) begin
    if (!tx_rst_n) begin
      rx_frame     <= 1'b0;
      rx_report    <= '0;
      rx_report_ok <= 1'b0;
      frame_gap = 0;
      frame_len = 20;
      rt        = 1'b0;
      bad       = '0;
    end else begin
      frame_gap++;
      rx_frame <= 1'b0;
      if (frame_gap >= frame_len) begin
        frame_gap = 0;
        frame_len = $urandom_range(40, 12);
        if ($urandom_range(99) < 4) new_bad();

        // RT repeats when the far end judged no frame since its last report
        if ($urandom_range(99) < 85) rt = !rt;
        rx_frame       <= 1'b1;
        rx_report_ok   <= $urandom_range(99) < 95;
        rx_report.rv   <= $urandom_range(99) < 95;
        rx_report.rt   <= rt;
        rx_report.rdef <= '0;
        for (int p = 0; p < NUM_PATHS; p++) begin
          rx_report.rdef[p] <= bad[p] ? $urandom_range(99) < 95 : $urandom_range(99) < 3;
        end

        // A dark link sets every bit
        if ($urandom_range(99) < 3) rx_report.rdef <= MAX_PATHS'((1 << NUM_PATHS) - 1);
      end
    end
  end

  // Requester: takes what is shown, ends at random, applies the target of
  // most requests that end, and preempts on a new failure
  always @(posedge clk) begin
    if (!tx_rst_n) begin
      take    <= 1'b0;
      req_end <= 1'b0;
      preempt <= 1'b0;
      restart <= 1'b0;
    end else begin
      take    <= $urandom_range(99) < 30;
      req_end <= 1'b0;
      preempt <= $urandom_range(99) < 50;
      restart <= $urandom_range(999) == 0;
      if (u_harness.take && !u_harness.impossible) begin
        open_mask   <= u_harness.tgt_mask[NUM_PATHS-1:0];
        open_parity <= u_harness.tgt_parity;
        open_slots  <= u_harness.tgt_slots;
      end
      if (u_harness.open_r && $urandom_range(999) < 5) begin
        req_end <= 1'b1;
        if ($urandom_range(99) < 70) begin
          members <= open_mask;
          parity  <= open_parity;
          slots   <= open_slots;
        end else begin
          restart <= 1'b1;
        end
      end else if (!u_harness.open_r && $urandom_range(9999) < 5) begin
        new_config(1'b1);
      end
    end
  end

  // auto_en and the hold-off change together now and then
  always @(posedge clk) begin
    if (tx_rst_n && rx_rst_n && $urandom_range(999) < toggle_per_mille) begin
      auto_en <= $urandom_range(99) < 80;
      holdoff <= 8'($urandom_range(HOLDOFF_MAX));
    end
  end

  // Resets of either side now and then
  always @(posedge clk) begin
    if (cycle > 10 && reset_every != 0 && $urandom_range(reset_every - 1) == 0) begin
      if ($urandom_range(1)) tx_rst_n <= 1'b0;
      else rx_rst_n <= 1'b0;
    end else if (cycle > 10) begin
      tx_rst_n <= 1'b1;
      rx_rst_n <= 1'b1;
    end
  end

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "formal_sva_resize_auto";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 200000;
    if (!$value$plusargs("toggle=%d", toggle_per_mille)) toggle_per_mille = 0;
    if (!$value$plusargs("empty=%d", empty_percent)) empty_percent = 0;
    if (!$value$plusargs("reset_every=%d", reset_every)) reset_every = 0;
    if (!$value$plusargs("min_takes=%d", min_takes)) min_takes = 20;
    cycle            = 0;
    data_takes       = 0;
    parity_takes     = 0;
    impossible_takes = 0;
    double_takes     = 0;
    carried_takes    = 0;
    preemptions      = 0;
    set_asides       = 0;
    tx_rst_n         = 1'b0;
    rx_rst_n         = 1'b0;
    auto_en          = 1'b1;
    holdoff          = 8'($urandom_range(HOLDOFF_MAX));
    open_mask        = '0;
    open_parity      = '0;
    open_slots       = '0;
    new_config(1'b0);

    wait (cycle >= run_cycles);
    if (u_harness.sva_errors != 0) fail($sformatf("%0d assertion failures", u_harness.sva_errors));
    $display("%0d data removals (%0d of two paths or more, %0d with carried paths), %0d parity removals",
             data_takes, double_takes, carried_takes, parity_takes);
    $display("%0d impossible targets, %0d preemptions, %0d reports set aside", impossible_takes,
             preemptions, set_asides);
    if (data_takes < min_takes) fail($sformatf("only %0d data removals", data_takes));
    if (parity_takes < min_takes / 10) fail($sformatf("only %0d parity removals", parity_takes));
    if (impossible_takes < min_takes / 10) fail($sformatf("only %0d impossible targets", impossible_takes));
    if (double_takes < min_takes / 10) fail($sformatf("only %0d removals of two paths", double_takes));
    if (carried_takes < min_takes / 20) fail($sformatf("only %0d carried removals", carried_takes));
    if (preemptions < min_takes / 10) fail($sformatf("only %0d preemptions", preemptions));
    if (set_asides < min_takes / 10) fail($sformatf("only %0d reports set aside", set_asides));
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

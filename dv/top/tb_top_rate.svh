// Rate recovery measured at the top against the loop model, included in tb_top

  // Demap FIFO fill target, half the FIFO, as the rate recovery note gives it
  localparam int unsigned RATE_DEMAP_BEATS =
      FRAME_WORDS >= 1024 ? 512 : FRAME_WORDS >= 256 ? FRAME_WORDS / 2 : 128;
  localparam int unsigned RATE_TARGET = 4 * RATE_DEMAP_BEATS;
  localparam int unsigned RATE_STOP_CYCLES = (1 << 18) - 1;

  // Frames after the loop starts, and after the end of any disturbance,
  // before the fill is judged, as in the unit tests
  localparam int unsigned RATE_SETTLE_FRAMES = 150;
  localparam int unsigned RATE_STEADY_FRAMES = 60;

  bit              rate_record;
  string           rate_trace_path[SIDES];
  int              rate_trace_fd[SIDES];
  longint unsigned rate_reports[SIDES];
  longint unsigned rate_since_report[SIDES];
  longint unsigned rate_pops[SIDES];
  bit              rate_seen[SIDES];
  bit              rate_running[SIDES];
  longint unsigned rate_updates[SIDES];
  bit              rate_disturbed = 1'b1;
  longint unsigned rate_calm_frames[SIDES];
  longint unsigned rate_steady_frames[SIDES];
  int              rate_fill_low[SIDES];
  int              rate_fill_high[SIDES];

  // Exact trace: the loop's own update flag and rate register, read a fixed
  // delay after each report as the unit bench does, so that the model can
  // compare the rate of every updated frame
  localparam int unsigned RATE_TRACE_DELAY = 12;
  string           rate_exact_path[SIDES];
  int              rate_exact_fd[SIDES];
  string           rate_exact_line[SIDES];
  bit              rate_exact_pending[SIDES];
  bit              rate_exact_updated[SIDES];
  int unsigned     rate_exact_wait[SIDES];

  task automatic setup_rate(string name);
    if (name == "top_rate_clock_offset_neg") begin
      int ppm = 100;
      void'($value$plusargs("ppm_b_faster=%d", ppm));
      period_b = PERIOD * (1.0 - ppm * 1.0e-6);
      u_line_ba.tx_period = period_b;
      for (int side = 0; side < SIDES; side++) client_settings(side, 64, 64, 0, 0);
    end
    if (!(name inside {"top_long_8p_80s", "top_r2_1_clock_offset", "top_resize_80_8_80",
                       "top_rate_clock_offset_neg"}))
      return;
    rate_record = 1'b1;
    void'($system("mkdir -p build/rate_top"));
    for (int side = 0; side < SIDES; side++) begin
      rate_trace_path[side] = $sformatf("build/rate_top/%s_%s.csv", name, side_name(side));
      rate_trace_fd[side] = $fopen(rate_trace_path[side], "w");
      if (rate_trace_fd[side] == 0) fail($sformatf("cannot open %s", rate_trace_path[side]));
      else $fdisplay(rate_trace_fd[side], "frame,cm,lost,fill,period,pops,cycles,steady,updated,rate_q8,tf");
      rate_exact_path[side] = $sformatf("build/rate_top/%s_%s_exact.csv", name, side_name(side));
      rate_exact_fd[side] = $fopen(rate_exact_path[side], "w");
      if (rate_exact_fd[side] == 0) fail($sformatf("cannot open %s", rate_exact_path[side]));
      else $fdisplay(rate_exact_fd[side], "frame,cm,lost,fill,period,pops,cycles,steady,updated,rate_q8,tf");
      rate_fill_low[side] = 0;
      rate_fill_high[side] = 0;
    end
  endtask

  // One cycle of the rate recovery's ports of one side. Whether a report
  // updates the loop follows from the start rule: a report has been seen
  // and the fill has reached its target, and the loop runs from the next
  // report on. The rate itself is not at the ports, so this trace carries -1
  // and is judged from the pops; the exact trace beside it reads the rate
  // and T_f registers.
  function automatic void rate_sample(int side, logic rst_n, logic frame, logic [15:0] cm, logic lost,
                                      logic [15:0] fill, logic rd_en, logic upd_clamp, longint unsigned rate_q8,
                                      longint unsigned tf);
    bit steady;
    if (!rate_record || rate_trace_fd[side] == 0) return;
    if (rst_n === 1'b1 && rate_exact_pending[side]) begin
      if (upd_clamp === 1'b1) rate_exact_updated[side] = 1'b1;
      if (rate_exact_wait[side] == 0) begin
        $fdisplay(rate_exact_fd[side], "%s,%0d,%0d,%0d", rate_exact_line[side], rate_exact_updated[side], rate_q8,
                  tf);
        rate_exact_pending[side] = 1'b0;
      end else rate_exact_wait[side]--;
    end
    if (rst_n !== 1'b1) begin
      rate_exact_pending[side] = 1'b0;
      rate_seen[side] = 1'b0;
      rate_running[side] = 1'b0;
      rate_since_report[side] = 0;
      rate_pops[side] = 0;
      return;
    end
    rate_since_report[side]++;
    if (rd_en === 1'b1) rate_pops[side]++;
    if (rate_seen[side] && rate_since_report[side] >= RATE_STOP_CYCLES) begin
      rate_seen[side] = 1'b0;
      rate_running[side] = 1'b0;
    end

    if (frame === 1'b1) begin
      if ($isunknown({cm, lost, fill})) fail($sformatf("%s: rate recovery inputs unknown at a frame report",
                                                       side_name(side)));
      if (rate_running[side]) begin
        rate_updates[side]++;
        rate_calm_frames[side] = rate_disturbed ? 0 : rate_calm_frames[side] + 1;
      end
      steady = rate_running[side] && rate_updates[side] > RATE_SETTLE_FRAMES &&
          rate_calm_frames[side] > RATE_SETTLE_FRAMES;
      if (steady) begin
        int error = int'(fill) - int'(RATE_TARGET);
        rate_steady_frames[side]++;
        if (error < rate_fill_low[side]) rate_fill_low[side] = error;
        if (error > rate_fill_high[side]) rate_fill_high[side] = error;
      end
      $fdisplay(rate_trace_fd[side], "%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,-1,-1", rate_reports[side], cm, lost, fill,
                rate_seen[side] ? rate_since_report[side] : 0, rate_pops[side],
                rate_seen[side] ? rate_since_report[side] : 0, steady, rate_running[side]);
      if (rate_exact_pending[side]) fail($sformatf("%s: frame reports closer than the trace delay", side_name(side)));
      rate_exact_line[side] = $sformatf("%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d", rate_reports[side], cm, lost, fill,
                                        rate_seen[side] ? rate_since_report[side] : 0, rate_pops[side],
                                        rate_seen[side] ? rate_since_report[side] : 0, steady);
      rate_exact_pending[side] = 1'b1;
      rate_exact_updated[side] = 1'b0;
      rate_exact_wait[side] = RATE_TRACE_DELAY;
      rate_reports[side]++;
      rate_seen[side] = 1'b1;
      rate_since_report[side] = 0;
      rate_pops[side] = 0;
    end

    if (!rate_running[side] && rate_seen[side] && fill >= RATE_TARGET) begin
      rate_running[side] = 1'b1;
      rate_updates[side] = 0;
      rate_calm_frames[side] = 0;
    end
  endfunction

  always @(posedge clk_a)
    rate_sample(SIDE_A, u_dut_a.u_rate_rec.i_rst_n, u_dut_a.u_rate_rec.i_frame, 16'(u_dut_a.u_rate_rec.i_frame_cm),
                u_dut_a.u_rate_rec.i_frame_lost, u_dut_a.u_rate_rec.i_fill, u_dut_a.u_rate_rec.o_rd_en,
                u_dut_a.u_rate_rec.probe.clamped, longint'(u_dut_a.u_rate_rec.probe.rate),
                longint'(u_dut_a.u_rate_rec.probe.tf));

  always @(posedge clk_b)
    rate_sample(SIDE_B, u_dut_b.u_rate_rec.i_rst_n, u_dut_b.u_rate_rec.i_frame, 16'(u_dut_b.u_rate_rec.i_frame_cm),
                u_dut_b.u_rate_rec.i_frame_lost, u_dut_b.u_rate_rec.i_fill, u_dut_b.u_rate_rec.o_rd_en,
                u_dut_b.u_rate_rec.probe.clamped, longint'(u_dut_b.u_rate_rec.probe.rate),
                longint'(u_dut_b.u_rate_rec.probe.tf));

  // The test marks its own disturbances (ramps and membership changes); the
  // fill is judged again RATE_SETTLE_FRAMES frames after the last one ends
  function automatic void rate_disturbance(bit on);
    if (rate_record) $display("cycle %0d: rate recovery %s", cycle, on ? "disturbed" : "settling");
    rate_disturbed = on;
  endfunction

  // Traffic long enough after the last disturbance for the steady window
  task automatic rate_steady_run();
    if (!rate_record) return;
    run_for((RATE_SETTLE_FRAMES + RATE_STEADY_FRAMES + 10) * frame_cycles);
  endtask

  // Closes the traces and runs the loop model on each
  task automatic rate_check();
    logic [31:0] loop;
    if (!rate_record) begin
      fail("the rate check was called without a recording");
      return;
    end
    rate_record = 1'b0;
    for (int side = 0; side < SIDES; side++) begin
      string command;
      int status;
      if (rate_trace_fd[side] == 0) continue;
      $fclose(rate_trace_fd[side]);
      rate_trace_fd[side] = 0;
      reg_read(side, REG_RR_LOOP + ACTIVE_OFFSET, loop);
      $display("%s: %0d frame reports, %0d loop updates, %0d steady frames, steady fill error %0d to %0d",
               side_name(side), rate_reports[side], rate_updates[side], rate_steady_frames[side],
               rate_fill_low[side], rate_fill_high[side]);
      if (rate_steady_frames[side] < RATE_STEADY_FRAMES)
        fail($sformatf("%s: only %0d steady frames for the rate recovery", side_name(side), rate_steady_frames[side]));
      command = $sformatf({"python3 dv/unit/bl_rate_rec/rate_loop_model.py %s --rate-from-pops --kp-shift %0d",
                           " --ki-shift %0d --target %0d --frame-words %0d --min-steady %0d"},
                          rate_trace_path[side], loop[3:0], loop[11:8], RATE_TARGET, FRAME_WORDS,
                          RATE_STEADY_FRAMES);
      $display("%s: %s", side_name(side), command);
      status = $system(command);
      if (status != 0) fail($sformatf("%s: the loop model rejected the rate recovery (exit %0d)", side_name(side),
                                      status));
      $fclose(rate_exact_fd[side]);
      rate_exact_fd[side] = 0;
      command = $sformatf({"python3 dv/unit/bl_rate_rec/rate_loop_model.py %s --kp-shift %0d",
                           " --ki-shift %0d --target %0d --frame-words %0d --min-steady %0d"},
                          rate_exact_path[side], loop[3:0], loop[11:8], RATE_TARGET, FRAME_WORDS,
                          RATE_STEADY_FRAMES);
      $display("%s: %s", side_name(side), command);
      status = $system(command);
      if (status != 0) fail($sformatf("%s: the loop model differs from the rate register frame by frame (exit %0d)",
                                      side_name(side), status));
    end
  endtask

  // 64-byte packets back to back into a receiver whose clock is faster
  task automatic run_rate(string name, output bit handled);
    handled = 1'b1;
    if (name == "top_rate_clock_offset_neg") test_clock_offset();
    else handled = 1'b0;
  endtask

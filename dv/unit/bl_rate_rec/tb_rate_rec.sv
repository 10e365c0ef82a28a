// Rate recovery on a modelled demap FIFO, traced frame by frame for the NumPy loop model
module tb_rate_rec;
  import bl_pkg::*;

  parameter int unsigned FRAME_WORDS = 512;
  parameter int unsigned NUM_PATHS = 8;

  localparam int unsigned PAY_ROWS = FRAME_WORDS - 2;
  localparam int unsigned P = PAY_ROWS * NUM_PATHS;
  localparam int unsigned DEMAP_BEATS =
      (FRAME_WORDS >= 1024) ? 512 : (FRAME_WORDS >= 256) ? FRAME_WORDS / 2 : 128;
  localparam int unsigned TARGET = 4 * DEMAP_BEATS;
  localparam int unsigned CAPACITY = 8 * DEMAP_BEATS + 64;
  // Cycles from a row leaving the deskew to its entities in the FIFO and its frame report
  localparam int unsigned PIPE = 12;
  localparam int unsigned RING = 64;
  localparam int unsigned TRACE_DELAY = 12;

  logic            clk;
  logic            rst_n;
  cfg_t            cfg;
  logic            frame;
  logic [CM_W-1:0] frame_cm;
  logic            frame_lost;
  logic [    15:0] fill;
  logic            rd_en;

  bl_rate_rec #(
      .FRAME_WORDS(FRAME_WORDS)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_frame     (frame),
      .i_frame_cm  (frame_cm),
      .i_frame_lost(frame_lost),
      .i_fill      (fill),
      .o_rd_en     (rd_en)
  );

  // Knobs
  string           test_name;
  string           mode;
  string           python;
  string           trace_path;
  int unsigned     rate_num;
  int unsigned     rate_den;
  int unsigned     jitter;
  int unsigned     frames_warm;
  int unsigned     frames_steady;
  int unsigned     slots_milli;
  int unsigned     kp_shift;
  int unsigned     ki_shift;
  int unsigned     slew_rows;
  int unsigned     lost_every;
  int unsigned     settle;
  int unsigned     outage_cycles;
  int unsigned     hold_cycles;
  int unsigned     hold_every;
  int unsigned     hold_count;
  int unsigned     step_num;
  int unsigned     step_den;
  int unsigned     step_frames;
  int unsigned     zero_frames;
  int unsigned     gap_cycles;
  bit              zero_outage;
  int unsigned     outage_frame;
  int unsigned     outage_rate_num;
  int unsigned     outage_rate_den;
  int unsigned     ramp_milli;
  int unsigned     slope;

  // Line and frame model
  longint unsigned cycle;
  int unsigned     rate_acc;
  longint unsigned due             [   $];
  int unsigned     word;
  int unsigned     frame_count;
  int unsigned     rows_since_hold;
  bit              slewing;
  bit              line_on;
  real             cm_phase;
  real             slots_now;
  int unsigned     cm_tx;
  int unsigned     cm_rx;
  bit              lost_rx;
  int unsigned     push_ring       [RING];
  bit              report_ring     [RING];
  int unsigned     report_cm       [RING];
  bit              report_lost     [RING];

  // FIFO model
  longint          fill_model;
  int unsigned     errors;
  string           first_error;
  longint          wander_min;
  longint          wander_max;
  longint          ramp_err_max;
  longint unsigned pops_total;
  longint          zero_fill_peak;

  // Trace
  int              trace_fd;
  longint unsigned last_report;
  longint unsigned pops_since;
  int unsigned     reports;
  bit              pending;
  int unsigned     pending_wait;
  bit              pending_updated;
  string           pending_line;
  longint unsigned pending_period;

  // Periods the unit took below what it measured
  int unsigned     capped_run;
  int unsigned     capped_run_max;
  int unsigned     capped_total;

  task automatic fail(input string what);
    errors++;
    if (first_error == "") first_error = what;
    $error("%s", what);
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    wait (cycle > 64'd6_000_000);
    $display("TEST FAILED: %s: watchdog after %0d cycles", test_name, cycle);
    $fatal(1, "watchdog");
  end

  // Entities of payload row r carrying data for a given Cm, by the placement rule
  function automatic int unsigned row_data(input int unsigned r, input int unsigned cm);
    int unsigned count;
    count = 0;
    for (int unsigned k = 0; k < NUM_PATHS; k++) begin
      longint unsigned j;
      j = longint'(r) * NUM_PATHS + k + 1;
      if ((j * cm) % P < cm) count++;
    end
    return count;
  endfunction

  // Cm of the next frame from the slot count, with the fraction carried over
  function automatic int unsigned next_cm();
    real ideal;
    int unsigned cm;
    ideal = slots_now * 25.0 / 288.0 * real'(FRAME_WORDS) * real'(rate_den) / real'(rate_num);
    cm_phase = cm_phase + ideal;
    cm = int'($floor(cm_phase));
    cm_phase = cm_phase - real'(cm);
    if (cm > P) cm = P;
    return cm;
  endfunction

  // Frames of the ramp up after the zero-slot frames, at a slope in 1/256 slot per frame
  function automatic int unsigned zero_ramp_frames();
    return (ramp_milli * 256 + slope * 1000 - 1) / (slope * 1000);
  endfunction

  // Slot schedule: flat, down to 8 and back at one slot per frame, or a new container that
  // starts at zero slots and ramps up
  function automatic real slots_for(input int unsigned n);
    real top;
    top = real'(slots_milli) / 1000.0;
    if (mode == "zero" && n >= frames_warm) begin
      n = n - frames_warm;
      if (n < zero_frames) return 0.0;
      n = n - zero_frames + 1;
      if (n >= zero_ramp_frames()) return real'(ramp_milli) / 1000.0;
      return real'(n * slope) / 256.0;
    end
    if (mode != "ramp" || n < frames_warm) return top;
    n = n - frames_warm;
    if (n < int'(top) - 8) return top - real'(n);
    n = n - (int'(top) - 8);
    if (n < int'(top) - 8) return 8.0 + real'(n);
    return top;
  endfunction

  // First frame of the steady window: after the warm-up and after any disturbance has
  // settled
  function automatic int unsigned steady_start();
    int unsigned start;
    start = frames_warm;
    if (mode == "ramp") start = frames_warm + 2 * (slots_milli / 1000 - 8) + settle;
    if (mode == "slew") start = frames_warm + frames_warm / 2 + settle;
    if (mode == "outage") start = frames_warm + settle;
    if (mode == "hold") start = frames_warm + (hold_count - 1) * hold_every + settle;
    if (mode == "step") start = frames_warm + step_frames + settle;
    if (mode == "zero") start = frames_warm + zero_frames + zero_ramp_frames() + settle;
    return start;
  endfunction

  function automatic bit is_steady(input int unsigned n);
    return n >= steady_start() && n < steady_start() + frames_steady;
  endfunction

  function automatic int unsigned last_frame();
    return steady_start() + frames_steady + 2;
  endfunction

  // Line: rows due at rate_num / rate_den per cycle, each up to `jitter` cycles late, and
  // held now and then while the deskew slews
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && line_on) begin
      int unsigned slot;
      bit row;
      rate_acc += rate_num;
      if (rate_acc >= rate_den) begin
        rate_acc -= rate_den;
        due.push_back(cycle + $urandom % (jitter + 1));
      end
      row = 1'b0;
      if (due.size() > 0 && due[0] <= cycle) begin
        void'(due.pop_front());
        if (slewing && rows_since_hold >= slew_rows) rows_since_hold = 0;
        else begin
          row = 1'b1;
          rows_since_hold++;
        end
      end
      if (row) begin
        slot = (cycle + PIPE) % RING;
        if (word == 0) begin
          slots_now = slots_for(frame_count);
          cm_tx = next_cm();
          lost_rx = lost_every != 0 && frame_count > frames_warm / 2 &&
                    frame_count % lost_every == 0;
          // A lost frame is demapped with the previous Cm
          if (!lost_rx) cm_rx = cm_tx;
          slewing = (mode == "slew") && frame_count >= frames_warm &&
                    frame_count < frames_warm + frames_warm / 2;
        end
        if (word == 2) begin
          report_ring[slot] = 1'b1;
          report_cm[slot]   = cm_rx;
          report_lost[slot] = lost_rx;
        end
        if (word >= 2) push_ring[slot] += row_data(word - 2, cm_rx);
        word++;
        if (word == FRAME_WORDS) begin
          word = 0;
          frame_count++;
        end
      end
    end
  end

  // Demap FIFO model and frame reports
  always @(posedge clk) begin
    int unsigned slot;
    slot = cycle % RING;
    if (!rst_n) begin
      fill_model = 0;
      fill  <= '0;
      frame <= 1'b0;
      for (int i = 0; i < RING; i++) begin
        push_ring[i]   = 0;
        report_ring[i] = 1'b0;
      end
    end else begin
      fill_model += push_ring[slot];
      push_ring[slot] = 0;
      if (rd_en) begin
        pops_total++;
        pops_since++;
        if (fill_model < 8) fail($sformatf("pop of an empty FIFO at cycle %0d", cycle));
        fill_model -= 8;
      end
      if (fill_model > CAPACITY)
        fail($sformatf("FIFO overflow at cycle %0d: %0d", cycle, fill_model));
      if (mode == "zero" && frame_count >= frames_warm && fill_model > zero_fill_peak)
        zero_fill_peak = fill_model;
      fill       <= 16'(fill_model);
      frame      <= report_ring[slot];
      frame_cm   <= 16'(report_cm[slot]);
      frame_lost <= report_lost[slot];
      report_ring[slot] = 1'b0;
    end
  end

  // Trace: inputs as the DUT saw them at the report, the rate and T_f it set a few cycles
  // later
  always @(posedge clk) begin
    if (rst_n && pending) begin
      if (dut.probe.clamped) pending_updated = 1'b1;
      if (pending_wait == 0) begin
        $fdisplay(trace_fd, "%s,%0d,%0d,%0d", pending_line, pending_updated, dut.probe.rate,
                  dut.probe.tf);
        if (pending_period > 0 && longint'(dut.probe.tf) < pending_period) begin
          capped_total++;
          capped_run++;
          if (capped_run > capped_run_max) capped_run_max = capped_run;
        end else capped_run = 0;
        pending = 1'b0;
      end else pending_wait--;
    end
    if (rst_n && frame) begin
      bit steady;
      if (pending) fail("frame reports closer than the trace delay");
      steady = is_steady(reports);
      // pops and cycles belong to the interval that this report closes
      pending_line = $sformatf(
          "%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d",
          reports,
          frame_cm,
          frame_lost,
          fill,
          (reports == 0) ? 0 : cycle - last_report,
          pops_since,
          (reports == 0) ? 0 : cycle - last_report,
          steady
      );
      pending = 1'b1;
      pending_wait = TRACE_DELAY;
      pending_updated = 1'b0;
      // period as the unit may take it, or 0 where it takes none
      pending_period = cycle - last_report;
      if (pending_period < FRAME_WORDS) pending_period = FRAME_WORDS;
      if (reports == 0 || pending_period >= 2 ** 18 - 1) pending_period = 0;
      pops_since  = 0;
      last_report = cycle;
      reports++;
    end
  end

  // Fill excursions
  always @(posedge clk) begin
    if (rst_n && is_steady(reports) && reports > 0) begin
      if (fill_model - longint'(TARGET) < wander_min) wander_min = fill_model - longint'(TARGET);
      if (fill_model - longint'(TARGET) > wander_max) wander_max = fill_model - longint'(TARGET);
    end
    if (rst_n && mode == "ramp" && reports > frames_warm && !is_steady(reports)) begin
      longint e;
      e = fill_model - longint'(TARGET);
      if (e < 0) e = -e;
      if (e > ramp_err_max) ramp_err_max = e;
    end
  end

  initial begin
    int rc;
    string cmd;
    string line;
    if (!$value$plusargs("test_name=%s", test_name))
      if (!$value$plusargs("test=%s", test_name)) test_name = "rate_rec";
    if (!$value$plusargs("mode=%s", mode)) mode = "steady";
    if (!$value$plusargs("python=%s", python)) python = "python3";
    if (!$value$plusargs("rate_num=%d", rate_num)) rate_num = 92;
    if (!$value$plusargs("rate_den=%d", rate_den)) rate_den = 100;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 3;
    if (!$value$plusargs("frames_warm=%d", frames_warm)) frames_warm = 150;
    if (!$value$plusargs("frames_steady=%d", frames_steady)) frames_steady = 60;
    if (!$value$plusargs("slots_milli=%d", slots_milli)) slots_milli = 80000;
    if (!$value$plusargs("kp=%d", kp_shift)) kp_shift = 4;
    if (!$value$plusargs("ki=%d", ki_shift)) ki_shift = 8;
    if (!$value$plusargs("slew_rows=%d", slew_rows)) slew_rows = 16;
    if (!$value$plusargs("lost_every=%d", lost_every)) lost_every = 0;
    if (!$value$plusargs("settle=%d", settle)) settle = frames_warm;
    if (!$value$plusargs("outage_cycles=%d", outage_cycles)) outage_cycles = 270_000;
    if (!$value$plusargs("hold_cycles=%d", hold_cycles)) hold_cycles = 1000;
    if (!$value$plusargs("hold_every=%d", hold_every)) hold_every = 0;
    if (!$value$plusargs("hold_count=%d", hold_count)) hold_count = 1;
    if (!$value$plusargs("step_num=%d", step_num)) step_num = rate_num;
    if (!$value$plusargs("step_den=%d", step_den)) step_den = rate_den;
    if (!$value$plusargs("step_frames=%d", step_frames)) step_frames = 0;
    if (!$value$plusargs("zero_frames=%d", zero_frames)) zero_frames = 150;
    if (!$value$plusargs("gap_cycles=%d", gap_cycles)) gap_cycles = 20_000;
    zero_outage = $test$plusargs("zero_outage");
    if (!$value$plusargs("outage_frame=%d", outage_frame)) outage_frame = zero_frames / 2;
    if (!$value$plusargs("outage_rate_num=%d", outage_rate_num)) outage_rate_num = 0;
    if (!$value$plusargs("outage_rate_den=%d", outage_rate_den)) outage_rate_den = 1;
    if (!$value$plusargs("ramp_milli=%d", ramp_milli)) ramp_milli = slots_milli / 2;
    if (!$value$plusargs("slope=%d", slope)) slope = 256;
    trace_path = {"build/rate_rec/", test_name, ".csv"};

    cycle = 0;
    errors = 0;
    rate_acc = 0;
    due.delete();
    word = 0;
    frame_count = 0;
    rows_since_hold = 0;
    slewing = 1'b0;
    line_on = 1'b0;
    cm_phase = 0.0;
    cm_rx = 0;
    pops_total = 0;
    zero_fill_peak = 0;
    pops_since = 0;
    reports = 0;
    pending = 1'b0;
    wander_min = 0;
    wander_max = 0;
    ramp_err_max = 0;
    last_report = 0;
    capped_run = 0;
    capped_run_max = 0;
    capped_total = 0;

    cfg = '0;
    cfg.rr_kp_shift = 4'(kp_shift);
    cfg.rr_ki_shift = 4'(ki_shift);
    frame = 1'b0;
    frame_cm = '0;
    frame_lost = 1'b0;
    fill = '0;
    rst_n = 1'b0;

    rc = $system("mkdir -p build/rate_rec");
    if (rc != 0) fail("cannot make the trace folder");
    trace_fd = $fopen(trace_path, "w");
    if (trace_fd == 0) fail($sformatf("cannot open %s", trace_path));
    $fdisplay(trace_fd, "frame,cm,lost,fill,period,pops,cycles,steady,updated,rate_q8,tf");

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    line_on = 1'b1;

    // Outage: no rows at all for longer than the longest frame period, so reading stops,
    // then the line comes back and the FIFO is filled to its target again
    if (mode == "outage") begin
      wait (frame_count == frames_warm && word == 0);
      line_on = 1'b0;
      repeat (outage_cycles) @(posedge clk);
      if (rd_en !== 1'b0 || !dut.probe.filling) fail("reading did not stop in the outage");
      line_on = 1'b1;
    end

    // Holds: no rows for a while, then rows again at the line rate, the line having lost
    // nothing. The reads must run on through a hold shorter than the stop.
    if (mode == "hold") begin
      for (int unsigned k = 0; k < hold_count; k++) begin
        wait (frame_count == frames_warm + k * hold_every && word == (FRAME_WORDS / 4 + 37 * k) % FRAME_WORDS);
        line_on = 1'b0;
        repeat (hold_cycles) @(posedge clk);
        line_on = 1'b1;
        if (dut.probe.filling) fail($sformatf("reading stopped in hold %0d", k));
      end
    end

    // The line goes dark long enough for the reads to empty the FIFO to its floor, then a new
    // container arrives at zero slots for zero_frames frames and ramps up. The fill must
    // come back to its target without overflowing the FIFO.
    if (mode == "zero") begin
      wait (frame_count == frames_warm && word == 0);
      line_on = 1'b0;
      repeat (gap_cycles) @(posedge clk);
      if (fill_model >= longint'(TARGET) / 2)
        fail($sformatf("the gap left %0d entities in the FIFO", fill_model));
      line_on = 1'b1;
      if (dut.probe.filling) fail("reading stopped in the gap");

      // Optionally an outage while the rate is clamped at zero, so that the loop fills
      // the FIFO again from a starved state
      if (zero_outage) begin
        wait (frame_count == frames_warm + outage_frame && word == 0);
        line_on = 1'b0;
        repeat (outage_cycles) @(posedge clk);
        if (rd_en !== 1'b0 || !dut.probe.filling) fail("reading did not stop in the outage");
        if (outage_rate_num != 0) begin
          rate_num = outage_rate_num;
          rate_den = outage_rate_den;
        end
        line_on = 1'b1;
      end
    end

    // True step of the line rate, and back after step_frames frames unless that is 0
    if (mode == "step") begin
      int unsigned old_num;
      int unsigned old_den;
      real factor;
      int unsigned bound;
      old_num = rate_num;
      old_den = rate_den;
      factor  = (real'(old_num) * real'(step_den)) / (real'(old_den) * real'(step_num));
      bound   = int'($ceil($ln(factor) / $ln(9.0 / 8.0)));
      wait (frame_count == frames_warm && word == 0);
      rate_num = step_num;
      rate_den = step_den;
      if (step_frames != 0) begin
        wait (frame_count == frames_warm + step_frames && word == 0);
        rate_num = old_num;
        rate_den = old_den;
      end
      wait (reports > last_frame());
      $display("%s: period step by %.4f, %0d frames capped in a row at most, bound %0d frames",
               test_name, factor, capped_run_max, bound);
      if (factor > 1.0 && capped_run_max + 1 > bound)
        fail($sformatf(
             "T_f took %0d frames to reach the stepped period, bound %0d", capped_run_max + 1, bound
             ));
      if (factor > 9.0 / 8.0 && capped_run_max == 0) fail("the step was never capped");
    end

    wait (reports > last_frame());
    repeat (TRACE_DELAY + 4) @(posedge clk);
    $fclose(trace_fd);

    if (pops_total == 0) fail("no beat was read");
    if (wander_max - wander_min == 0) fail("no steady window was measured");
    $display("%s: %0d reports, %0d pops, steady fill from %0d to %0d, ramp error up to %0d",
             test_name, reports, pops_total, wander_min, wander_max, ramp_err_max);
    $display("%s: %0d periods capped, at most %0d in a row", test_name, capped_total,
             capped_run_max);
    if (mode == "zero")
      $display("%s: highest fill after the zero-slot frames %0d entities above the target of %0d, %0d fit",
               test_name, zero_fill_peak - longint'(TARGET), TARGET, CAPACITY - TARGET);
    if (mode == "hold" && capped_total < hold_count)
      fail($sformatf("%0d holds but only %0d periods capped", hold_count, capped_total));

    cmd = $sformatf(
        {
          "%s dv/unit/bl_rate_rec/rate_loop_model.py %s --kp-shift %0d --ki-shift %0d",
          " --target %0d --frame-words %0d"
        },
        python,
        trace_path,
        kp_shift,
        ki_shift,
        TARGET,
        FRAME_WORDS
    );
    rc = $system(cmd);
    if (rc != 0) fail($sformatf("the loop model rejected the trace (exit %0d)", rc));

    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else begin
      $display("TEST FAILED: %s: %s", test_name, first_error);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule

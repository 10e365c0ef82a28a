// bl_gmp_ctl driven through its ports, every JC compared with the model of the control law
module tb_gmp_ctl_law #(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
);
  import bl_pkg::*;

  localparam int unsigned RATE_DEN = 10000;
  localparam longint unsigned NCO_WRAP = longint'(NCO_MODULUS) << SLOT_FRAC_W;
  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);
  localparam int unsigned ROWS = FRAME_WORDS - OH_WORDS;

  // Named as the ports, so that the unit connects with .*
  logic                        i_clk;
  logic                        i_rst_n;
  cfg_t                        i_cfg;
  logic                        i_frame_start;
  logic        [    SEQ_W-1:0] i_frame_seq;
  logic                        i_cont_valid;
  logic        [    NCO_W-1:0] i_nco_phase;
  logic        [SLOTS_Q_W-1:0] i_slots_q;
  logic signed [  SLOTS_Q_W:0] i_slot_step_q;
  logic        [  SLOTS_W-1:0] i_slots_target;
  logic        [         15:0] i_gmp_fill;
  logic        [MAX_PATHS-1:0] i_mask_old;
  logic        [MAX_PATHS-1:0] i_mask_new;
  par_t                        i_par_old;
  par_t                        i_par_new;
  logic        [    SEQ_W-1:0] i_switch_seq;
  logic                        i_switch_armed;
  jc_t                         o_jc_next;

  bl_gmp_ctl #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) dut (.*);

  bl_tb_cm_check #(
      .NAME       ("JC"),
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cm_step_max (i_cfg.cm_step_max),
      .i_frame_start (i_frame_start),
      .i_frame_seq   (i_frame_seq),
      .i_cont_valid  (i_cont_valid),
      .i_nco_phase   (i_nco_phase),
      .i_slots_q     (i_slots_q),
      .i_slot_step_q (i_slot_step_q),
      .i_slots_target(i_slots_target),
      .i_gmp_fill    (i_gmp_fill),
      .i_mask_old    (i_mask_old),
      .i_mask_new    (i_mask_new),
      .i_switch_seq  (i_switch_seq),
      .i_switch_armed(i_switch_armed),
      .i_par_old     (i_par_old),
      .i_par_new     (i_par_new),
      .i_jc_next     (o_jc_next)
  );

  // Knobs
  string           test_name;
  string           mode;
  int unsigned     frames;
  int unsigned     rate;
  int unsigned     hold_percent;
  int unsigned     pause_percent;
  int unsigned     disturb_percent;
  int unsigned     resets;
  int unsigned     step_max;
  bit              scheduled;
  bit              step_max_changes;
  bit              step_now;
  longint unsigned watchdog_cycles;

  // Environment state
  longint unsigned cycle;
  int unsigned     frame;
  int unsigned     word;
  int unsigned     line_phase;
  int unsigned     pause_left;
  longint unsigned nco_acc;
  int              fill;
  int unsigned     consumed;
  jc_t             jc_taken[$];
  longint unsigned start_cycle;
  int unsigned     resets_done;
  longint unsigned next_reset;

  // Ramp and membership state, as bl_resize drives it
  int              slope;
  int              target_q;
  bit              ramping;
  bit              first_pending;
  bit              arm_pending;
  int unsigned     arm_cycle;
  logic [SEQ_W-1:0] arm_seq;
  logic [MAX_PATHS-1:0] arm_mask;
  par_t            arm_par;
  int              arm_target;
  int unsigned     settle_cycle;
  bit              switch_started;
  int unsigned     ramps_started;

  initial i_clk = 1'b0;
  always #1111 i_clk = ~i_clk;

  task automatic fail(string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  function automatic int next_step(int from_q);
    int rest = target_q - from_q;
    if (rest > 0) return rest < slope ? rest : slope;
    if (rest < 0) return -rest < slope ? rest : -slope;
    return 0;
  endfunction

  task automatic take_step();
    i_slots_q = SLOTS_Q_W'(int'(i_slots_q) + int'(i_slot_step_q));
    i_slot_step_q = (SLOTS_Q_W + 1)'(next_step(int'(i_slots_q)));
    ramping = i_slot_step_q != 0;
  endtask

  // A parity field that could be committed with `mask`: none, or a built
  // path outside the mask
  function automatic par_t random_par(logic [MAX_PATHS-1:0] mask);
    par_t par;
    par = '0;
    if ((BUILT & ~mask) == '0 || $urandom_range(0, 3) == 0) return par;
    do begin
      par.idx = PATH_IDX_W'($urandom_range(0, NUM_PATHS - 1));
    end while (mask[par.idx] || !BUILT[par.idx]);
    par.valid = 1'b1;
    return par;
  endfunction

  // A reconfiguration to `slots` on `mask` and `par` at the current slope.
  // With the schedule, S is named lead + 1 frames ahead and the first step
  // shows from the arming on; without it, the step shows in the cycle after
  // the next frame start and the mask and parity do not change.
  task automatic reconfigure(int unsigned slots, logic [MAX_PATHS-1:0] mask, par_t par,
                             int unsigned lead);
    target_q = int'(slots) << SLOT_FRAC_W;
    ramps_started++;
    if (scheduled) begin
      arm_pending = 1'b1;
      arm_cycle = $urandom_range(2, FRAME_WORDS / 4);
      arm_seq = SEQ_W'(i_frame_seq + lead + 1);
      arm_mask = mask;
      arm_par = par;
      arm_target = int'(slots);
    end else begin
      ramping = 1'b1;
      first_pending = 1'b1;
      i_slots_target = SLOTS_W'(slots);
      i_cfg.slots = SLOTS_W'(slots);
    end
  endtask

  // Scenario by mode, at every frame start: the next action once the last
  // one has settled for a few frames
  int unsigned action;
  int unsigned quiet_frames;

  task automatic scenario();
    logic [MAX_PATHS-1:0] mask;
    if (mode == "random" || frame < 3) return;
    if (ramping || arm_pending || i_switch_armed || first_pending) begin
      quiet_frames = 0;
      return;
    end
    if (++quiet_frames < 5) return;
    quiet_frames = 0;
    slope = 256;
    case (action++ % 8)
      0: reconfigure(action < 8 ? 10 * NUM_PATHS : $urandom_range(1, 10 * NUM_PATHS), BUILT, '0, 3);
      // one slot, a single step that is both the first and the last
      1: reconfigure(i_slots_target > 1 ? i_slots_target - 1 : i_slots_target + 1, BUILT, '0, 2);
      2: reconfigure(i_slots_target < 10 * NUM_PATHS ? i_slots_target + 1 : i_slots_target - 1, BUILT, '0, 4);
      3: begin
        // a few slots at a slope whose last step is short
        slope = $urandom_range(40, 255);
        reconfigure(i_slots_target > 4 ? i_slots_target - $urandom_range(1, 4) : i_slots_target + $urandom_range(1, 4),
                    BUILT, '0, $urandom_range(2, 5));
      end
      // members only, so that P of the new mask may be below Cm
      4: if (scheduled) begin
        do mask = MAX_PATHS'($urandom) & BUILT; while (mask == 0);
        reconfigure(i_slots_target, mask, random_par(mask), 3);
      end
      // the parity alone, added, moved or removed
      5: if (scheduled) reconfigure(i_slots_target, i_mask_old, random_par(i_mask_old), 3);
      // the full container onto one path, so that P of the new mask wins
      6: if (mode == "members" && scheduled) begin
        mask = MAX_PATHS'(1) << $urandom_range(0, NUM_PATHS - 1);
        reconfigure(10 * NUM_PATHS, mask, random_par(mask), 2);
      end
      7: if (scheduled) reconfigure(i_slots_target, BUILT, '0, 3);
      default: ;
    endcase
  endtask

  // Every input random: the fill, phase and beat flag in every cycle, the
  // slots in the cycle after a frame start, and the schedule, step, target
  // and masks at random cycles away from frame starts, as bl_resize drives them
  task automatic random_inputs();
    bit away = word >= 2 && word + 3 <= FRAME_WORDS;
    i_gmp_fill = 16'($urandom_range(0, 3) == 0 ? $urandom : $urandom_range(0, 2047));
    i_cont_valid = 1'($urandom);
    i_nco_phase = NCO_W'($urandom_range(0, int'(NCO_WRAP) - 1));
    if (cycle == start_cycle + 1) i_slots_q = SLOTS_Q_W'($urandom);
    if ((away && $urandom_range(0, FRAME_WORDS / 4) == 0) || cycle == start_cycle + 1) begin
      i_slot_step_q = (SLOTS_Q_W + 1)'($urandom_range(0, 3) == 0 ? $urandom : $urandom_range(0, 512) - 256);
      i_slots_target = SLOTS_W'($urandom);
      i_cfg.slots = i_slots_target;
    end
    if (away && $urandom_range(0, FRAME_WORDS / 4) == 0) begin
      i_switch_armed = 1'($urandom);
      i_switch_seq = SEQ_W'(i_frame_seq + $urandom_range(0, 8) - 4);
      if ($urandom_range(0, 7) == 0) i_switch_seq = SEQ_W'($urandom);
      i_mask_new = MAX_PATHS'($urandom);
      i_par_new = random_par(i_mask_new);
    end
    if (away && $urandom_range(0, FRAME_WORDS / 4) == 0) begin
      i_mask_old = MAX_PATHS'($urandom);
      i_par_old  = random_par(i_mask_old);
    end
    if (step_max_changes && away && $urandom_range(0, FRAME_WORDS / 2) == 0)
      i_cfg.cm_step_max = 12'($urandom_range(1, 128));
  endtask

  // One cycle of the environment at the falling edge
  always @(negedge i_clk) begin
    bit word_now;
    int unsigned due;
    if (i_rst_n === 1'b1 || i_rst_n === 1'b0) begin
      i_frame_start = 1'b0;
      i_cont_valid = 1'b0;
      if (mode == "random") random_inputs();

      // Ramp: steps land in the cycle after a frame start. An unscheduled
      // ramp shows its first step only then, or applies it at once with step_now.
      if (mode != "random" && cycle == start_cycle + 1 && frame > 0) begin
        if (first_pending) begin
          first_pending = 1'b0;
          i_slot_step_q = (SLOTS_Q_W + 1)'(next_step(int'(i_slots_q)));
          if (step_now) take_step();
        end else if (ramping || switch_started) begin
          take_step();
        end
        if (switch_started) begin
          switch_started = 1'b0;
          settle_cycle = $urandom_range(3, FRAME_WORDS / 4);
        end
      end

      // Schedule: armed and settled away from frame starts
      if (arm_pending && cycle == start_cycle + arm_cycle) begin
        arm_pending = 1'b0;
        i_switch_armed = 1'b1;
        i_switch_seq = arm_seq;
        i_mask_new = arm_mask;
        i_par_new = arm_par;
        i_slots_target = SLOTS_W'(arm_target);
        i_cfg.slots = SLOTS_W'(arm_target);
        i_slot_step_q = (SLOTS_Q_W + 1)'(next_step(int'(i_slots_q)));
      end
      if (i_switch_armed && !arm_pending && settle_cycle != 0 && cycle == start_cycle + settle_cycle) begin
        i_switch_armed = 1'b0;
        i_mask_old = i_mask_new;
        i_par_old = i_par_new;
        settle_cycle = 0;
      end

      // Container NCO; a beat shows in the fill one cycle after its wrap
      nco_acc += longint'(NCO_STEP_PER_SLOT) * i_slots_q;
      if (nco_acc >= NCO_WRAP) begin
        nco_acc -= NCO_WRAP;
        i_cont_valid = 1'b1;
      end
      if (mode != "random") i_nco_phase = NCO_W'(nco_acc);

      // Line cadence, with long pauses between some frames
      word_now = 1'b0;
      if (pause_left > 0) begin
        pause_left--;
      end else begin
        line_phase += rate;
        if (line_phase >= RATE_DEN && $urandom_range(99) >= hold_percent) begin
          line_phase -= RATE_DEN;
          word_now = 1'b1;
        end
      end
      if (word_now) begin
        if (word == 0) begin
          i_frame_start = 1'b1;
          start_cycle = cycle;
          jc_taken.push_back(o_jc_next);
          if (i_switch_armed && i_frame_seq + 1'b1 == i_switch_seq && mode != "random") switch_started = 1'b1;
          i_frame_seq = i_frame_seq + 1'b1;
          if (mode == "random" && $urandom_range(0, 15) == 0) i_frame_seq = SEQ_W'($urandom);
          if (disturb_percent > 0 && $urandom_range(99) < disturb_percent)
            fill += $urandom_range(0, 1200) - 600;
          scenario();
        end else if (word >= OH_WORDS && jc_taken.size() > 1) begin
          // Cm of this frame leaves evenly over its payload rows
          due = (jc_taken[jc_taken.size()-2].cm * (word - OH_WORDS + 1)) / ROWS;
          fill -= int'(due - consumed);
          consumed = due;
        end
        word++;
        if (word == FRAME_WORDS) begin
          word = 0;
          consumed = 0;
          frame++;
          if (pause_percent > 0 && $urandom_range(99) < pause_percent)
            pause_left = $urandom_range(FRAME_WORDS, 30000);
        end
      end
      if (mode != "random") begin
        if (i_cont_valid) fill += BEAT_ENTITIES;
        if (fill < 0) fill = 0;
        if (fill > 65535) fill = 65535;
        i_gmp_fill = 16'(fill);
      end

      // Resets at random points, the sequence included. A release needs a
      // rising edge behind it. Under random initialization the clock can fall
      // at time 0, and a release there left the unit and the checker unreset.
      if (resets_done < resets && cycle >= next_reset) begin
        resets_done++;
        next_reset = cycle + $urandom_range(FRAME_WORDS, 40 * FRAME_WORDS);
        i_rst_n = 1'b0;
      end else if (i_rst_n === 1'b0 && $urandom_range(0, 3) == 0 && cycle != 0) begin
        i_rst_n = 1'b1;
      end
    end
  end

  // Parity field of JC(s+2) by the switch rule of the mask: the schedule is
  // read in cycle 1, both fields in cycle 2, and the plan is out in cycle 7.
  // Until the first plan after a reset the output follows i_par_old.
  bit               par_seen_reset;
  bit               par_planning;
  bit               par_have_plan;
  int unsigned      par_since_start;
  logic [SEQ_W-1:0] par_seq;
  bit               par_armed;
  logic [SEQ_W-1:0] par_switch;
  par_t             par_sampled;
  par_t             par_expected;
  par_t             par_last_plan;
  longint unsigned  par_checked;
  longint unsigned  par_valid_plans;
  longint unsigned  par_changes;
  int unsigned      par_errors;
  string            par_first_error;

  function automatic bit seq_reached(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return diff < (1 << (SEQ_W - 1));
  endfunction

  always @(posedge i_clk) begin
    par_t want;
    if (i_rst_n !== 1'b1) begin
      par_seen_reset = par_seen_reset || i_rst_n === 1'b0;
      par_planning   = 1'b0;
      par_have_plan  = 1'b0;
    end else if (par_seen_reset) begin
      if (i_frame_start === 1'b1) begin
        par_planning = 1'b1;
        par_since_start = 0;
        par_seq = i_frame_seq;
      end else begin
        par_since_start++;
      end

      if (par_planning) begin
        case (par_since_start)
          1: begin
            par_armed  = i_switch_armed;
            par_switch = i_switch_seq;
          end
          2: par_sampled = (par_armed && seq_reached(par_seq + 2'd2, par_switch)) ? i_par_new : i_par_old;
          7: begin
            if (par_have_plan && par_sampled != par_expected) par_changes++;
            par_expected  = par_sampled;
            par_planning  = 1'b0;
            par_have_plan = 1'b1;
            par_checked++;
            par_valid_plans += longint'(par_sampled.valid);
          end
          default: ;
        endcase
      end

      want = par_have_plan ? par_expected : i_par_old;
      if (o_jc_next.par !== want) begin
        par_errors++;
        if (par_first_error == "" && !par_have_plan)
          par_first_error = $sformatf("cycle %0d, before the first plan: JC parity %h, expected %h", cycle,
                                      o_jc_next.par, want);
        else if (par_first_error == "")
          par_first_error = $sformatf("cycle %0d, %0d after frame %0d: JC parity %h, expected %h", cycle,
                                      par_since_start, par_seq, o_jc_next.par, want);
      end
    end
  end

  initial begin
    int unsigned seq_start;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "gmp_ctl_law";
    if (!$value$plusargs("mode=%s", mode)) mode = "ramps";
    if (!$value$plusargs("frames=%d", frames)) frames = 300;
    if (!$value$plusargs("rate=%d", rate)) rate = 9200;
    if (!$value$plusargs("hold=%d", hold_percent)) hold_percent = 2;
    if (!$value$plusargs("pause=%d", pause_percent)) pause_percent = 0;
    if (!$value$plusargs("disturb=%d", disturb_percent)) disturb_percent = 0;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("step_max=%d", step_max)) step_max = 64;
    step_max_changes = $test$plusargs("step_max_changes");
    if (!$value$plusargs("scheduled=%d", scheduled)) scheduled = 1'b1;
    if (!$value$plusargs("step_now=%d", step_now)) step_now = 1'b0;
    if (!$value$plusargs("seq=%d", seq_start)) seq_start = $urandom;
    if (hold_percent > 0 && longint'(rate) * 100 >= longint'(100 - hold_percent) * RATE_DEN)
      fail($sformatf("rate %0d with %0d %% holds leaves the line no room to catch up", rate, hold_percent));
    watchdog_cycles = longint'(frames + 4) * FRAME_WORDS * RATE_DEN / rate * 12 / 10 + 5000 +
        longint'(pause_percent) * frames * 300;

    i_cfg = '0;
    i_cfg.cm_step_max = 12'(step_max);
    i_rst_n = 1'b0;
    i_frame_start = 1'b0;
    i_frame_seq = SEQ_W'(seq_start);
    i_cont_valid = 1'b0;
    i_nco_phase = '0;
    i_slots_q = '0;
    i_slot_step_q = '0;
    i_slots_target = '0;
    i_gmp_fill = '0;
    i_mask_old = BUILT;
    i_mask_new = BUILT;
    i_par_old = '0;
    i_par_new = '0;
    i_switch_seq = '0;
    i_switch_armed = 1'b0;
    line_phase = $urandom_range(RATE_DEN - 1);
    fill = 1024;
    next_reset = $urandom_range(FRAME_WORDS, 20 * FRAME_WORDS);
    repeat (4) @(posedge i_clk);
    @(negedge i_clk);
    i_rst_n = 1'b1;

    wait (frame >= frames);
    @(negedge i_clk);

    $display("%0d JC checked, %0d wrong, %0d reconfigurations, %0d resets", u_check.frames_checked,
             u_check.frames_wrong, ramps_started, resets_done);
    $display("%s", u_check.model.branches());
    $display("%0d parity fields checked, %0d valid, %0d changes", par_checked, par_valid_plans, par_changes);
    if (u_check.errors != 0) fail($sformatf("%0d mismatches, first: %s", u_check.errors, u_check.first_error));
    if (par_errors != 0) fail($sformatf("%0d parity mismatches, first: %s", par_errors, par_first_error));
    if (par_checked + 10 < frames) fail($sformatf("only %0d parity fields checked", par_checked));
    if (NUM_PATHS > 1 && (mode == "members" || mode == "random") && par_changes == 0)
      fail("the parity field never changed");
    if (u_check.frames_checked + 10 < frames) fail($sformatf("only %0d JC checked", u_check.frames_checked));
    if (resets_done < resets) fail($sformatf("%0d of %0d resets done", resets_done, resets));
    if (mode != "random" && ramps_started == 0) fail("no reconfiguration ran");
    if (pause_percent > 0 && u_check.model.capped_period == 0) fail("no frame period reached the cap");
    if (mode == "ramps" && scheduled && (u_check.model.with_steps[0] == 0 || u_check.model.with_steps[1] == 0))
      fail("no plan saw the switch frame ahead");
    if (mode == "ramps" && u_check.model.to_target == 0) fail("no prediction stopped at the target");
    if (mode == "members" && u_check.model.to_payload == 0) fail("P never held Cm down");
    if (disturb_percent > 0 && u_check.model.below_bound + u_check.model.above_bound == 0)
      fail("the step bound never acted");
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

// bl_gmp_ctl in a closed loop with models of the container NCO, the slot
// ramp, the line cadence and the GMP buffer
module tb_gmp_ctl #(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
);
  import bl_pkg::*;

  localparam int unsigned ROWS = FRAME_WORDS - OH_WORDS;
  localparam logic [MAX_PATHS-1:0] PATH_MASK = MAX_PATHS'((1 << NUM_PATHS) - 1);
  localparam int unsigned RATE_DEN = 10000;
  localparam longint unsigned NCO_WRAP = longint'(NCO_MODULUS) << SLOT_FRAC_W;
  localparam int BUFFER_ENTITIES = 2048;
  localparam int FILL_MARGIN = 64;

  logic                        clk;
  logic                        rst_n;
  cfg_t                        cfg;
  logic                        frame_start;
  logic        [    SEQ_W-1:0] frame_seq;
  logic                        cont_valid;
  logic        [    NCO_W-1:0] nco_phase;
  logic        [SLOTS_Q_W-1:0] slots_q;
  logic signed [  SLOTS_Q_W:0] slot_step_q;
  logic        [  SLOTS_W-1:0] slots_target;
  logic        [         15:0] gmp_fill;
  logic        [MAX_PATHS-1:0] mask_old;
  logic        [MAX_PATHS-1:0] mask_new;
  par_t                        par_old;
  par_t                        par_new;
  logic        [    SEQ_W-1:0] switch_seq;
  logic                        switch_armed;
  jc_t                         jc_next;

  bl_gmp_ctl #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_frame_start (frame_start),
      .i_frame_seq   (frame_seq),
      .i_cont_valid  (cont_valid),
      .i_nco_phase   (nco_phase),
      .i_slots_q     (slots_q),
      .i_slot_step_q (slot_step_q),
      .i_slots_target(slots_target),
      .i_gmp_fill    (gmp_fill),
      .i_mask_old    (mask_old),
      .i_mask_new    (mask_new),
      .i_par_old     (par_old),
      .i_par_new     (par_new),
      .i_switch_seq  (switch_seq),
      .i_switch_armed(switch_armed),
      .o_jc_next     (jc_next)
  );

  // Test knobs
  string                           test_name;
  string                           mode;
  int unsigned                     frames;
  int unsigned                     rate;
  int unsigned                     hold_percent;
  int unsigned                     slope;
  int unsigned                     steady_slots;
  bit                              ramp_now;
  int unsigned                     average_from;
  int unsigned                     average_frames;
  int unsigned                     switch_frame;
  logic            [MAX_PATHS-1:0] switch_mask;
  par_t                            switch_par;
  int unsigned                     parity_frames;
  int unsigned                     watchdog_cycles;

  // Models
  int unsigned                     cycle;
  longint unsigned                 nco_acc;
  int unsigned                     line_phase;
  int unsigned                     word;
  int unsigned                     frame;
  int                              fill;
  int                              fill_min;
  int                              fill_max;
  bit                              fill_checked;
  bit                              ramp_pending;
  jc_t                             jc_of               [$];
  logic            [MAX_PATHS-1:0] mask_of             [$];
  int unsigned                     consumed;
  int unsigned                     start_cycle         [$];
  jc_t                             jc_mid;
  int unsigned                     frames_after_switch;
  real                             cm_sum;
  int unsigned                     cm_count;
  int unsigned                     max_step;

  initial clk = 1'b0;
  always #1111 clk = ~clk;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  function automatic int unsigned payload(logic [MAX_PATHS-1:0] mask);
    return bl_tlm_pkg::payload_entities(mask, FRAME_WORDS);
  endfunction

  // Member mask of frame n by the schedule
  function automatic logic [MAX_PATHS-1:0] scheduled_mask(int unsigned n);
    if (mode == "member" && n >= switch_frame) return switch_mask;
    if (mode == "parity") return PATH_MASK & ~par_onehot(switch_par);
    return PATH_MASK;
  endfunction

  // Parity field of frame n by the schedule: with the mask in the member
  // mode, and for parity_frames frames from the switch in the parity mode
  function automatic par_t scheduled_par(int unsigned n);
    if (mode == "member" && n >= switch_frame) return switch_par;
    if (mode == "parity" && n >= switch_frame && n < switch_frame + parity_frames)
      return switch_par;
    return '0;
  endfunction

  // Checks when a frame starts: JC(frame + 1) is taken as the stripe does
  task automatic take_jc();
    jc_t taken;
    int unsigned p;
    int step;
    taken = jc_next;
    if (frame > 0 && taken !== jc_mid)
      fail($sformatf("JC changed after half a frame: %h, then %h at the frame start", jc_mid, taken
           ));
    jc_of.push_back(taken);
    p = payload(taken.mask);
    if (frame >= 2 && taken.mask !== scheduled_mask(frame + 1))
      fail($sformatf(
           "JC(%0d) mask %h, schedule %h", frame + 1, taken.mask, scheduled_mask(frame + 1)));
    if (frame >= 2 && taken.par !== scheduled_par(frame + 1))
      fail($sformatf(
           "JC(%0d) parity %h, schedule %h", frame + 1, taken.par, scheduled_par(frame + 1)));
    if (taken.cm > p) fail($sformatf("JC(%0d): cm %0d above P %0d", frame + 1, taken.cm, p));
    step = int'(taken.cm) - int'(jc_of[frame].cm);
    if (step < 0) step = -step;
    if (step > int'(cfg.cm_step_max) && taken.cm != p)
      fail($sformatf(
           "JC(%0d): cm moves from %0d to %0d, bound %0d",
           frame + 1,
           jc_of[frame].cm,
           taken.cm,
           cfg.cm_step_max
           ));
    if (step > int'(max_step)) max_step = step;
  endtask

  // Ramp model: the step shows in the cycle after a frame start and is
  // applied at the following frame starts, or at once with ramp_now
  task automatic ramp_to(int unsigned target);
    slots_target = SLOTS_W'(target);
    cfg.slots = SLOTS_W'(target);
    ramp_pending = 1;
  endtask

  task automatic apply_step();
    int next;
    int target;
    next   = int'(slots_q) + int'(slot_step_q);
    target = int'(slots_target) << SLOT_FRAC_W;
    if ((slot_step_q > 0 && next >= target) || (slot_step_q < 0 && next <= target)) begin
      slots_q = SLOTS_Q_W'(target);
      slot_step_q = '0;
    end else begin
      slots_q = SLOTS_Q_W'(next);
    end
  endtask

  task automatic after_frame_start();
    if (slot_step_q != 0) apply_step();
    if (ramp_pending) begin
      ramp_pending = 0;
      if ((int'(slots_target) << SLOT_FRAC_W) > int'(slots_q))
        slot_step_q = (SLOTS_Q_W + 1)'(slope);
      else slot_step_q = -(SLOTS_Q_W + 1)'(slope);
      if (ramp_now) apply_step();
    end
  endtask

  // Schedule model for the "schedule" mode, as bl_resize drives it: the
  // first step shows from the arming, S is three frames ahead, and the
  // target only moves when a request is accepted
  int unsigned arm_target;
  int unsigned arm_slope;
  bit          arm_pending;

  function automatic int ramp_step(int unsigned target, int unsigned step_slope);
    int rest;
    rest = (int'(target) << SLOT_FRAC_W) - int'(slots_q);
    if (rest > int'(step_slope)) return int'(step_slope);
    if (rest < -int'(step_slope)) return -int'(step_slope);
    return rest;
  endfunction

  task automatic arm_schedule();
    arm_pending  = 0;
    slots_target = SLOTS_W'(arm_target);
    slope        = arm_slope;
    switch_seq   = SEQ_W'(frame + 3);
    switch_armed = 1'b1;
    slot_step_q  = (SLOTS_Q_W + 1)'(ramp_step(arm_target, arm_slope));
  endtask

  task automatic schedule_after_frame_start();
    if (switch_armed && frame_seq == switch_seq) switch_armed = 1'b0;
    if (!switch_armed && slot_step_q != 0) begin
      slots_q     = SLOTS_Q_W'(int'(slots_q) + int'(slot_step_q));
      slot_step_q = (SLOTS_Q_W + 1)'(ramp_step(slots_target, slope));
    end
  endtask

  task automatic request(int unsigned target, int unsigned step_slope);
    cfg.slots   = SLOTS_W'(target);
    arm_target  = target;
    arm_slope   = step_slope;
    arm_pending = 1;
  endtask

  // A refused commit only leaves its value in the configuration
  task automatic refuse(int unsigned target);
    cfg.slots = SLOTS_W'(target);
  endtask

  // Scenario at frame starts
  task automatic scenario();
    case (mode)
      "ramp": begin
        if (frame == 2) ramp_to(80);
        if (frame == 200) ramp_to(8);
        if (frame == 320) ramp_to(80);
        if (frame == 500) ramp_to(1);
      end
      "member": begin
        if (frame == 2) ramp_to(40);
        if (frame == switch_frame - 6) begin
          mask_new = switch_mask;
          par_new = switch_par;
          switch_seq = SEQ_W'(switch_frame);
          switch_armed = 1'b1;
        end
        if (frame == switch_frame) fill_checked = 0;
        if (frame == switch_frame + 1) begin
          mask_old = mask_new;
          par_old = par_new;
          switch_armed = 1'b0;
        end
      end
      // Parity added, then removed, with the members unchanged
      "parity": begin
        if (frame == 2) ramp_to(steady_slots);
        if (frame == switch_frame - 6 || frame == switch_frame + parity_frames - 6) begin
          par_new = par_old.valid ? '0 : switch_par;
          switch_seq = SEQ_W'((frame == switch_frame - 6) ? switch_frame : switch_frame + parity_frames);
          switch_armed = 1'b1;
        end
        if (frame == switch_frame + 1 || frame == switch_frame + parity_frames + 1) begin
          par_old = par_new;
          switch_armed = 1'b0;
        end
      end
      "schedule": begin
        if (frame == 2) request(40, 256);
        if (frame == 60) request(48, 256);
        if (frame == 62) refuse(20);
        if (frame == 90) refuse(80);
        if (frame == 100) request(44, 96);
        if (frame == 130) request(45, 256);
        if (frame == 150) request(44, 256);
        if (frame == 170) refuse(10);
        if (frame == 172) request(50, 200);
      end
      default: if (frame == 2) ramp_to(steady_slots);
    endcase
  endtask

  // Exact model of the control law, written from the unit note: it reads
  // the ports in the cycles given there and checks JC(s+2) in cycle 7
  localparam longint unsigned PERIOD_STEP = 91022;
  localparam longint unsigned PERIOD_STOP = 64'd1 << 31;

  longint unsigned                 law_acc;
  longint unsigned                 law_meas;
  longint unsigned                 law_avg;
  bit                              law_started;
  bit                              law_meas_ok;
  bit                              law_avg_init;
  longint                          law_cm_prev;
  int                              law_cycle;
  logic            [    SEQ_W-1:0] law_seq;
  int                              law_fill;
  bit                              law_cont;
  int                              law_phase;
  int                              law_slots;
  int                              law_step;
  int                              law_target;
  bit                              law_armed;
  logic            [    SEQ_W-1:0] law_switch;
  logic            [MAX_PATHS-1:0] law_mask;
  par_t                            law_par;
  jc_t                             law_jc;
  int                              law_checked;
  int                              law_sigma          [int];
  int                              prediction_checked;

  function automatic bit law_seq_ge(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return diff < (1 << (SEQ_W - 1));
  endfunction

  task automatic law_compute(int unsigned step_max);
    longint kt;
    longint sigma;
    longint ahead;
    longint target;
    int     steps;
    longint product;
    longint x7;
    longint phase16;
    longint fill16;
    longint corr;
    longint raw;
    longint low;
    longint high;
    longint bounded;
    longint p;

    // Period: the product takes the average from before this frame's update
    kt = longint'(law_avg >> 12);
    if (law_meas_ok) begin
      if (law_avg_init)
        law_avg = longint'(law_avg) + ((longint'(law_meas) - longint'(law_avg)) >>> 3);
      else law_avg = law_meas;
      law_avg_init = 1;
    end

    // Slots of frame s+2
    if (!law_armed || law_seq_ge(law_seq + 1, law_switch)) steps = 2;
    else if (law_seq_ge(law_seq + 2, law_switch)) steps = 1;
    else steps = 0;
    ahead  = law_slots + steps * law_step;
    target = longint'(law_target) << SLOT_FRAC_W;
    sigma  = ahead;
    if (law_step > 0 && law_slots <= target && target < ahead) sigma = target;
    if (law_step < 0 && ahead < target && target <= law_slots) sigma = target;
    if (sigma < 0) sigma = 0;
    if (sigma > 32767) sigma = 32767;
    law_sigma[int'(law_seq)] = int'(sigma);

    product                  = (sigma * kt) >>> 12;
    x7                       = 7 * (law_phase >> 9);
    phase16                  = ((x7 + (x7 >> 6)) >> 6) % 128;
    fill16                   = 16 * law_fill + 128 * law_cont + phase16;
    corr                     = (fill16 - 16320) >>> 3;
    raw                      = (product + corr) >>> 4;
    low                      = law_cm_prev - step_max;
    high                     = law_cm_prev + step_max;
    if (raw < low) bounded = low;
    else if (raw > high) bounded = high;
    else bounded = raw;
    p = longint'($countones(law_mask)) * (FRAME_WORDS - 2);
    if (bounded > p) bounded = p;
    else if (bounded < 0) bounded = 0;
    law_cm_prev = bounded;
    law_jc = '0;
    law_jc.cm = CM_W'(bounded);
    law_jc.mask = law_mask;
    law_jc.par = law_par;
  endtask

  always @(posedge clk) begin
    bit use_new;
    if (!rst_n) begin
      law_acc = 0;
      law_meas = 0;
      law_avg = 0;
      law_started = 0;
      law_meas_ok = 0;
      law_avg_init = 0;
      law_cm_prev = 0;
      law_cycle = -1;
    end else begin
      if (frame_start) begin
        law_meas = law_acc;
        law_acc = PERIOD_STEP;
        law_meas_ok = law_started;
        law_started = 1;
        law_cycle = 0;
        law_seq = frame_seq;
        law_fill = int'(gmp_fill);
        law_cont = cont_valid;
        law_phase = int'(nco_phase);
      end else begin
        if (law_acc < PERIOD_STOP) law_acc += PERIOD_STEP;
        if (law_cycle >= 0) law_cycle++;
      end
      case (law_cycle)
        1: begin
          law_slots  = int'(slots_q);
          law_step   = int'(slot_step_q);
          law_target = int'(slots_target);
          law_armed  = switch_armed;
          law_switch = switch_seq;
          if (law_sigma.exists(int'(frame_seq) - 2)) begin
            if (mode == "schedule" && law_sigma[int'(frame_seq)-2] != law_slots)
              fail($sformatf(
                   "frame %0d has %0d/256 slots, predicted %0d/256 two frames earlier",
                   frame_seq,
                   law_slots,
                   law_sigma[int'(frame_seq)-2]
                   ));
            if (mode == "schedule") prediction_checked++;
          end
        end
        2: begin
          use_new  = law_armed && law_seq_ge(law_seq + 2, law_switch);
          law_mask = (use_new ? mask_new : mask_old) & PATH_MASK;
          law_par  = use_new ? par_new : par_old;
        end
        4: law_compute(cfg.cm_step_max);
        7: begin
          if (jc_next !== law_jc)
            fail($sformatf(
                 "JC(%0d) is cm %0d mask %h parity %h, the control law gives cm %0d mask %h parity %h",
                 law_seq + 2,
                 jc_next.cm,
                 jc_next.mask,
                 jc_next.par,
                 law_jc.cm,
                 law_jc.mask,
                 law_jc.par
                 ));
          law_checked++;
          law_cycle = -1;
        end
        default: ;
      endcase
    end
  end

  // One cycle of every model at the falling edge
  always @(negedge clk) begin
    bit word_now;
    int unsigned cm;
    int unsigned due;
    if (rst_n) begin
      frame_start = 1'b0;
      cont_valid  = 1'b0;

      // Slot ramp takes effect in the cycle after a frame start
      if (start_cycle.size() != 0 && cycle == start_cycle[$] + 1) begin
        if (mode == "schedule") schedule_after_frame_start();
        else after_frame_start();
      end
      if (arm_pending && start_cycle.size() != 0 && cycle == start_cycle[$] + 4) arm_schedule();

      // Container NCO
      nco_acc += longint'(NCO_STEP_PER_SLOT) * slots_q;
      if (nco_acc >= NCO_WRAP) begin
        nco_acc -= NCO_WRAP;
        cont_valid = 1'b1;
        fill += BEAT_ENTITIES;
      end
      nco_phase = NCO_W'(nco_acc);

      // Line cadence: one word per ready; a held cycle is made up later
      line_phase += rate;
      word_now = 1'b0;
      if (line_phase >= RATE_DEN && $urandom_range(99) >= hold_percent) begin
        line_phase -= RATE_DEN;
        word_now = 1'b1;
      end
      if (word_now) begin
        if (word == 0) begin
          frame_start = 1'b1;
          frame_seq   = SEQ_W'(frame);
          start_cycle.push_back(cycle);
          take_jc();
        end else if (word >= OH_WORDS) begin
          // Cm(frame) leaves evenly over the payload rows
          cm  = jc_of[frame].cm;
          due = (cm * (word - OH_WORDS + 1)) / ROWS;
          fill -= int'(due - consumed);
          consumed = due;
        end
        word++;
        if (word == FRAME_WORDS) begin
          word = 0;
          consumed = 0;
          frame++;
          if (frame >= average_from && frame < average_from + average_frames) begin
            cm_sum += real'(jc_of[frame].cm);
            cm_count++;
          end
          scenario();
        end
      end
      if (start_cycle.size() != 0 && cycle == start_cycle[$] + FRAME_WORDS / 2) jc_mid = jc_next;

      if (fill_checked) begin
        if (fill < fill_min) fill_min = fill;
        if (fill > fill_max) fill_max = fill;
        if (fill < FILL_MARGIN || fill > BUFFER_ENTITIES - FILL_MARGIN)
          fail($sformatf("frame %0d: GMP fill %0d out of the buffer's range", frame, fill));
      end else if (mode != "member" && fill >= 1024) begin
        fill_checked = 1;
      end
      gmp_fill = (fill < 0) ? '0 : 16'(fill);
    end
  end

  initial begin
    real ideal;
    real mean;
    real period;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "gmp_ctl";
    if (!$value$plusargs("mode=%s", mode)) mode = "steady";
    if (!$value$plusargs("frames=%d", frames)) frames = 1400;
    if (!$value$plusargs("rate=%d", rate)) rate = 9200;
    if (!$value$plusargs("hold=%d", hold_percent)) hold_percent = 2;
    if (!$value$plusargs("slope=%d", slope)) slope = 256;
    if (!$value$plusargs("slots=%d", steady_slots)) steady_slots = 80;
    if (!$value$plusargs("ramp_now=%d", ramp_now)) ramp_now = 0;
    if (!$value$plusargs("average_from=%d", average_from)) average_from = 300;
    if (!$value$plusargs("average_frames=%d", average_frames)) average_frames = 1000;
    if (!$value$plusargs("switch_frame=%d", switch_frame)) switch_frame = 150;
    if (!$value$plusargs("switch_mask=%h", switch_mask)) switch_mask = MAX_PATHS'(3);
    if (!$value$plusargs("switch_par=%h", switch_par)) switch_par = '0;
    if (!$value$plusargs("parity_frames=%d", parity_frames)) parity_frames = 20;
    // A line that holds its ready must still be able to make up the words
    if (hold_percent > 0 && longint'(rate) * 100 >= longint'(100 - hold_percent) * RATE_DEN)
      fail($sformatf(
           "rate %0d with %0d %% holds leaves the line no room to catch up", rate, hold_percent));
    watchdog_cycles = int'(longint'(frames + 4) * FRAME_WORDS * RATE_DEN / rate * 11 / 10 + 5000);

    cfg = '0;
    cfg.cm_step_max = 12'd64;
    rst_n = 1'b0;
    frame_start = 1'b0;
    frame_seq = '0;
    cont_valid = 1'b0;
    nco_phase = '0;
    slots_q = '0;
    slot_step_q = '0;
    slots_target = '0;
    arm_pending = 0;
    law_checked = 0;
    prediction_checked = 0;
    gmp_fill = '0;
    mask_old = scheduled_mask(0);
    mask_new = mask_old;
    par_old = '0;
    par_new = '0;
    switch_seq = '0;
    switch_armed = 1'b0;
    nco_acc = 0;
    line_phase = $urandom_range(RATE_DEN - 1);
    fill = 0;
    fill_min = BUFFER_ENTITIES;
    fill_max = 0;
    max_step = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (jc_next.cm !== '0 || jc_next.mask !== mask_old || jc_next.par !== par_old)
      fail($sformatf("JC out of reset %h", jc_next));
    jc_of.push_back(jc_next);

    wait (frame >= frames);
    @(negedge clk);

    // Results
    period = real'(start_cycle[average_from + average_frames] - start_cycle[average_from]) / average_frames;
    if (mode == "steady") begin
      mean  = cm_sum / cm_count;
      ideal = bl_tlm_pkg::ideal_cm(real'(steady_slots), period);
      $display("Cm over %0d frames: mean %.3f, ideal %.3f at a frame period of %.3f cycles",
               cm_count, mean, ideal, period);
      if (mean > ideal + 1.0 || mean < ideal - 1.0)
        fail($sformatf("mean Cm %.3f, ideal %.3f", mean, ideal));
    end
    if (mode == "member" && jc_of[switch_frame].mask !== switch_mask)
      fail("no member change at the named frame");
    if (mode == "parity" && (jc_of[switch_frame].par !== switch_par ||
                             jc_of[switch_frame-1].par !== '0 ||
                             jc_of[switch_frame+parity_frames].par !== '0 ||
                             jc_of[switch_frame+parity_frames-1].par !== switch_par))
      fail("parity not added and removed at the named frames");
    if (mode != "member" && !fill_checked) fail("the GMP fill never reached its target");
    if (fill_checked) $display("GMP fill between %0d and %0d entities", fill_min, fill_max);
    $display("largest Cm step %0d", max_step);
    $display("%0d JC checked against the control law, %0d slot predictions", law_checked,
             prediction_checked);
    if (law_checked + 10 < frames) fail("too few JC checked against the control law");
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

// Transmit mapping chain: bl_gmp_ctl, bl_gmp_map and bl_stripe in a closed
// loop, with the container rebuilt from the lines by the reference model
module tb_tx_loop #(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
);
  import bl_pkg::*;

  localparam logic [MAX_PATHS-1:0] PATH_MASK = MAX_PATHS'((1 << NUM_PATHS) - 1);
  localparam int unsigned RATE_DEN = 10000;
  localparam longint unsigned NCO_WRAP = longint'(NCO_MODULUS) << SLOT_FRAC_W;

  logic                                      clk;
  logic                                      rst_n;
  cfg_t                                      cfg;
  cmd_t                                      cmd;
  logic                                      cont_valid;
  logic        [   BEAT_W-1:0]               cont_data;
  logic        [    NCO_W-1:0]               nco_phase;
  logic        [SLOTS_Q_W-1:0]               slots_q;
  logic signed [  SLOTS_Q_W:0]               slot_step_q;
  logic        [MAX_PATHS-1:0]               mask_old;
  par_t                                      par_field;
  jc_t                                       jc_next;
  logic                                      map_jc_load;
  jc_t                                       map_jc;
  logic                                      row_valid;
  logic                                      row_ready;
  logic                                      row_first;
  logic        [NUM_PATHS-1:0][ENTITY_W-1:0] row_data;
  logic        [         15:0]               gmp_fill;
  logic                                      frame_start;
  logic        [    SEQ_W-1:0]               frame_seq;
  msg_t                                      req_msg;
  msg_t                                      rsp_msg;
  logic        [NUM_PATHS-1:0]               tx_valid;
  logic        [NUM_PATHS-1:0]               tx_ready;
  logic        [NUM_PATHS-1:0][ENTITY_W-1:0] tx_data;
  logic                                      evt_overflow;
  logic                                      evt_underflow;
  logic        [NUM_PATHS-1:0]               evt_frame_tx;
  logic        [NUM_PATHS-1:0]               evt_underrun;
  logic        [NUM_PATHS-1:0]               evt_stuck;

  bl_gmp_ctl #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_gmp_ctl (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_frame_start (frame_start),
      .i_frame_seq   (frame_seq),
      .i_cont_valid  (cont_valid),
      .i_nco_phase   (nco_phase),
      .i_slots_q     (slots_q),
      .i_slot_step_q (slot_step_q),
      .i_slots_target(cfg.slots),
      .i_gmp_fill    (gmp_fill),
      .i_mask_old    (mask_old),
      .i_mask_new    (mask_old),
      .i_par_old     (par_field),
      .i_par_new     (par_field),
      .i_switch_seq  ('0),
      .i_switch_armed(1'b0),
      .o_jc_next     (jc_next)
  );

  bl_gmp_map #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_gmp_map (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cont_valid   (cont_valid),
      .i_cont_data    (cont_data),
      .i_jc_load      (map_jc_load),
      .i_jc           (map_jc),
      .o_row_valid    (row_valid),
      .i_row_ready    (row_ready),
      .o_row_first    (row_first),
      .o_row_data     (row_data),
      .o_gmp_fill     (gmp_fill),
      .o_evt_overflow (evt_overflow),
      .o_evt_underflow(evt_underflow)
  );

  bl_stripe #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_stripe (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (cfg),
      .i_cmd         (cmd),
      .i_jc_next     (jc_next),
      .o_map_jc_load (map_jc_load),
      .o_map_jc      (map_jc),
      .i_row_valid   (row_valid),
      .o_row_ready   (row_ready),
      .i_row_first   (row_first),
      .i_row_data    (row_data),
      .i_req_msg     (req_msg),
      .i_rsp_msg     (rsp_msg),
      .i_report      ('0),
      .o_frame_start (frame_start),
      .o_frame_seq   (frame_seq),
      .i_td          ('0),
      .i_tm_valid    (1'b0),
      .i_tm_path     ('0),
      .o_tx_valid    (tx_valid),
      .i_tx_ready    (tx_ready),
      .o_tx_data     (tx_data),
      .o_evt_frame_tx(evt_frame_tx),
      .o_evt_underrun(evt_underrun),
      .o_evt_stuck   (evt_stuck)
  );

  // Test knobs
  string                              test_name;
  int unsigned                        frames;
  int unsigned                        rate;
  int unsigned                        hold_percent;
  int unsigned                        slots_high;
  int unsigned                        slots_low;
  int unsigned                        watchdog_cycles;

  // Models and scoreboard
  int unsigned                        cycle;
  longint unsigned                    nco_acc;
  longint unsigned                    entity_index;
  logic                [ENTITY_W-1:0] expected        [        $];
  int unsigned                        line_phase      [NUM_PATHS];
  bl_tlm_pkg::entity_q                words           [MAX_PATHS];
  int unsigned                        frame_words     [NUM_PATHS];
  int unsigned                        frames_out;
  int unsigned                        frame_starts;
  int unsigned                        last_start;
  int unsigned                        slots_target;
  bit                                 ramp_pending;
  longint unsigned                    checked;
  longint unsigned                    parity_checked;
  int unsigned                        last_cm;
  int unsigned                        max_step;
  int unsigned                        min_fill;
  int unsigned                        max_fill;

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

  // A frame complete on every path: merge, demap, compare with the container
  task automatic check_frame();
    bl_tlm_pkg::oh_info_t  info;
    bl_tlm_pkg::row_t      rows    [        $];
    bl_tlm_pkg::lane_err_t row_err [        $];
    bl_tlm_pkg::entity_t   data    [        $];
    bit                    data_err[        $];
    bl_tlm_pkg::entity_q   frame   [MAX_PATHS];
    jc_t                   jc;
    int unsigned           step;
    for (int p = 0; p < NUM_PATHS; p++)
      repeat (FRAME_WORDS) frame[p].push_back(words[p].pop_front());
    info = bl_tlm_pkg::parse_overhead(frame[0][0], frame[0][1]);
    if (!info.fas_ok || !info.id_ok || !info.jc_rep_ok)
      fail($sformatf("frame %0d: bad overhead", frames_out));
    for (int p = 1; p < NUM_PATHS; p++) begin
      bl_tlm_pkg::oh_info_t other;
      other = bl_tlm_pkg::parse_overhead(frame[p][0], frame[p][1]);
      if (other.seq !== info.seq)
        fail(
            $sformatf(
            "frame %0d: path %0d on sequence %0d, path 0 on %0d", frames_out, p, other.seq, info.seq
            ));
    end
    jc = jc_t'(info.jc_rep);
    if (jc.par !== par_field)
      fail($sformatf("frame %0d: JC parity %h, driven %h", frames_out, jc.par, par_field));

    // The parity path carries the XOR of the member words of every row
    if (jc.par.valid) begin
      for (int w = OH_WORDS; w < FRAME_WORDS; w++) begin
        logic [ENTITY_W-1:0] sum;
        sum = '0;
        for (int p = 0; p < NUM_PATHS; p++) if (jc.mask[p]) sum ^= frame[p][w];
        if (frame[jc.par.idx][w] !== sum)
          fail($sformatf(
               "frame %0d word %0d: parity %h, members give %h",
               frames_out,
               w,
               frame[jc.par.idx][w],
               sum
               ));
        parity_checked++;
      end
    end

    step = (jc.cm > last_cm) ? jc.cm - last_cm : last_cm - jc.cm;
    if (step > cfg.cm_step_max)
      fail($sformatf("frame %0d: Cm moves from %0d to %0d", frames_out, last_cm, jc.cm));
    if (step > max_step) max_step = step;
    last_cm = jc.cm;
    bl_tlm_pkg::merge_rows(frame, info.jc_rep, FRAME_WORDS, rows);
    bl_tlm_pkg::demap_frame(rows, row_err, info.jc_rep, 1'b0, FRAME_WORDS, data, data_err);
    if (data.size() != jc.cm)
      fail($sformatf("frame %0d: %0d data entities, Cm %0d", frames_out, data.size(), jc.cm));
    foreach (data[i]) begin
      if (expected.size() == 0) fail($sformatf("frame %0d: more data than container", frames_out));
      if (data[i] !== expected[0])
        fail($sformatf("frame %0d entity %0d: %h, expected %h", frames_out, i, data[i], expected[0]
             ));
      void'(expected.pop_front());
      checked++;
    end
    frames_out++;
  endtask

  // Slot ramp: the step shows in the cycle after a frame start and applies
  // from the next frame start
  task automatic apply_ramp();
    int next;
    int target;
    target = int'(slots_target << SLOT_FRAC_W);
    if (ramp_pending) begin
      ramp_pending = 0;
      if (target > int'(slots_q)) slot_step_q = (SLOTS_Q_W + 1)'(256);
      else if (target < int'(slots_q)) slot_step_q = -(SLOTS_Q_W + 1)'(256);
      else slot_step_q = '0;
    end else if (slot_step_q != 0) begin
      next = int'(slots_q) + int'(slot_step_q);
      if ((slot_step_q > 0 && next >= target) || (slot_step_q < 0 && next <= target)) begin
        slots_q     = SLOTS_Q_W'(target);
        slot_step_q = '0;
      end else begin
        slots_q = SLOTS_Q_W'(next);
      end
    end
  endtask

  task automatic ramp_to(int unsigned target);
    slots_target = target;
    cfg.slots    = SLOTS_W'(target);
    ramp_pending = 1;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (evt_overflow || evt_underflow)
        fail($sformatf("GMP buffer event at cycle %0d, fill %0d", cycle, gmp_fill));
      if (evt_underrun != 0 || evt_stuck != 0)
        fail($sformatf("transmit path event at cycle %0d", cycle));
      if (frame_starts > 20) begin
        if (gmp_fill < min_fill) min_fill = gmp_fill;
        if (gmp_fill > max_fill) max_fill = gmp_fill;
      end

      // Ramp and scenario at frame starts
      if (frame_start) begin
        frame_starts++;
        last_start = cycle;
        if (frame_starts == 2) ramp_to(slots_high);
        if (frame_starts == frames / 3) ramp_to(slots_low);
        if (frame_starts == frames * 2 / 3) ramp_to(slots_high);
      end
      if (frame_starts > 0 && cycle == last_start + 1) apply_ramp();

      // Container of numbered entities
      cont_valid = 1'b0;
      nco_acc += longint'(NCO_STEP_PER_SLOT) * slots_q;
      if (nco_acc >= NCO_WRAP) begin
        nco_acc -= NCO_WRAP;
        cont_valid = 1'b1;
        for (int e = 0; e < BEAT_ENTITIES; e++) begin
          cont_data[e*ENTITY_W+:ENTITY_W] = {16'hC0DE, 48'(entity_index), 64'(entity_index * 7919)};
          expected.push_back(cont_data[e*ENTITY_W+:ENTITY_W]);
          entity_index++;
        end
      end
      nco_phase = NCO_W'(nco_acc);

      // Lines
      for (int p = 0; p < NUM_PATHS; p++) begin
        line_phase[p] += rate;
        tx_ready[p] = 1'b0;
        if (line_phase[p] >= RATE_DEN && $urandom_range(99) >= hold_percent) begin
          line_phase[p] -= RATE_DEN;
          tx_ready[p] = 1'b1;
        end
        if (tx_valid[p] && tx_ready[p]) begin
          if (frame_words[p] == 0 && !bl_tlm_pkg::is_candidate(tx_data[p]))
            fail($sformatf("path %0d: frame does not start with word 0", p));
          words[p].push_back(tx_data[p]);
          frame_words[p] = (frame_words[p] + 1) % FRAME_WORDS;
        end
      end
      begin
        bit complete;
        complete = 1;
        for (int p = 0; p < NUM_PATHS; p++) complete &= (words[p].size() >= FRAME_WORDS);
        if (complete) check_frame();
      end
    end
  end

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tx_loop";
    if (!$value$plusargs("frames=%d", frames)) frames = 270;
    if (!$value$plusargs("rate=%d", rate)) rate = 8715;
    if (!$value$plusargs("hold=%d", hold_percent)) hold_percent = 4;
    if (!$value$plusargs("high=%d", slots_high)) slots_high = 80;
    if (!$value$plusargs("low=%d", slots_low)) slots_low = 8;
    if (!$value$plusargs("par=%h", par_field)) par_field = '0;
    // A line that holds its ready must still be able to make up the words
    if (hold_percent > 0 && longint'(rate) * 100 >= longint'(100 - hold_percent) * RATE_DEN)
      fail($sformatf(
           "rate %0d with %0d %% holds leaves the line no room to catch up", rate, hold_percent));
    watchdog_cycles = int'(longint'(frames + 20) * FRAME_WORDS * RATE_DEN / rate * 12 / 10 + 5000);

    cfg = '0;
    cfg.tx_path_enable = PATH_MASK;
    cfg.cm_step_max = 12'd64;
    cmd = '0;
    req_msg = '0;
    rsp_msg = '0;
    mask_old = PATH_MASK & ~par_onehot(par_field);
    slots_q = '0;
    slot_step_q = '0;
    cont_valid = 1'b0;
    cont_data = '0;
    nco_phase = '0;
    tx_ready = '0;
    nco_acc = 0;
    min_fill = 65535;
    max_fill = 0;
    for (int p = 0; p < NUM_PATHS; p++) line_phase[p] = $urandom_range(RATE_DEN - 1);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    wait (frames_out >= frames);
    @(negedge clk);
    if (checked == 0) fail("no data checked");
    if (par_field.valid && parity_checked == 0) fail("no parity word checked");
    $display(
        "%0d frames, %0d container entities checked, fill %0d to %0d after start-up, largest Cm step %0d",
        frames_out, checked, min_fill, max_fill, max_step);
    $display("%0d parity words checked", parity_checked);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

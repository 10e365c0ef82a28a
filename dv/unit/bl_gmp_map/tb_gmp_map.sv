// bl_gmp_map against the sigma-delta rule of the reference model
module tb_gmp_map #(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
);
  import bl_pkg::*;

  localparam int unsigned ROWS = FRAME_WORDS - OH_WORDS;
  localparam int unsigned FULL_P = ROWS * NUM_PATHS;
  localparam logic [MAX_PATHS-1:0] PATH_MASK = MAX_PATHS'((1 << NUM_PATHS) - 1);
  localparam int unsigned FILL_CAPACITY = 2048 + 4 * 8 + 16 + 8;
  localparam int unsigned FILL_SLACK = 16 + 2 * NUM_PATHS;

  logic                               clk;
  logic                               rst_n;
  logic                               cont_valid;
  logic [   BEAT_W-1:0]               cont_data;
  logic                               jc_load;
  jc_t                                jc;
  logic                               row_valid;
  logic                               row_ready;
  logic                               row_first;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] row_data;
  logic [         15:0]               gmp_fill;
  logic                               evt_overflow;
  logic                               evt_underflow;

  bl_gmp_map #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cont_valid   (cont_valid),
      .i_cont_data    (cont_data),
      .i_jc_load      (jc_load),
      .i_jc           (jc),
      .o_row_valid    (row_valid),
      .i_row_ready    (row_ready),
      .o_row_first    (row_first),
      .o_row_data     (row_data),
      .o_gmp_fill     (gmp_fill),
      .o_evt_overflow (evt_overflow),
      .o_evt_underflow(evt_underflow)
  );

  // Test knobs
  string                          test_name;
  string                          mode;
  int unsigned                    frames;
  int unsigned                    ready_percent;
  int unsigned                    beat_percent;
  int unsigned                    fill_high;
  int unsigned                    fill_start;
  int unsigned                    change_frame;
  int unsigned                    reset_frame;
  int unsigned                    watchdog_cycles;

  // Stripe model and scoreboard state
  jc_t                            jc_of             [$];
  logic            [ENTITY_W-1:0] expected          [$];
  bit                             loaded;
  bit                             started;
  int unsigned                    word;
  int unsigned                    frame;
  int unsigned                    frame_data;
  longint unsigned                sent_entities;
  longint unsigned                taken_entities;
  longint unsigned                entity_index;
  longint unsigned                checked_entities;
  int unsigned                    frames_done;
  int unsigned                    overflows;
  int unsigned                    underflows;
  int unsigned                    cm_zero_frames;
  int unsigned                    cm_full_frames;
  int unsigned                    empty_mask_frames;
  int unsigned                    narrow_frames;
  int unsigned                    rows_taken;
  int unsigned                    row_stalls;
  int unsigned                    cycle;
  int unsigned                    reset_cycles;
  bit                             reset_done;

  initial clk = 1'b0;
  always #1111 clk = ~clk;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(watchdog_cycles)) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  function automatic int unsigned payload(jc_t value);
    return bl_tlm_pkg::payload_entities(value.mask, FRAME_WORDS);
  endfunction

  // JC of frame f
  function automatic jc_t make_jc(int unsigned f);
    jc_t value;
    int unsigned p;
    int unsigned pick;
    value = '0;
    case (mode)
      "full": begin
        value.mask = PATH_MASK;
        value.cm   = CM_W'(f < 1 ? 0 : FULL_P);
      end
      "pchange": begin
        value.mask = (f < change_frame) ? PATH_MASK : MAX_PATHS'((1 << ((NUM_PATHS + 1) / 2)) - 1);
        if (NUM_PATHS == 1 && f >= change_frame) value.mask = '0;
        p = payload(value);
        value.cm = CM_W'(f < 1 ? 0 : $urandom_range(p, p / 2));
      end
      "underflow", "overflow": begin
        value.mask = PATH_MASK;
        value.cm   = CM_W'(FULL_P - 1);
      end
      default: begin
        pick = $urandom_range(9);
        if (pick == 0) value.mask = '0;
        else if (pick < 4) value.mask = PATH_MASK;
        else value.mask = MAX_PATHS'($urandom()) & PATH_MASK;
        pick = $urandom_range(9);

        // Frames 2 to 4 hold the corners: Cm = P, no member, Cm = 0
        if (f == 2 || f == 4) value.mask = PATH_MASK;
        if (f == 3) value.mask = '0;
        p = payload(value);
        if (f == 2) pick = 1;
        if (f < 1 || f == 4 || pick == 0) value.cm = '0;
        else if (pick == 1) value.cm = CM_W'(p);
        else if (pick == 2) value.cm = CM_W'(p > 0 ? p - 1 : 0);
        else if (pick == 3) value.cm = CM_W'(p > 0 ? 1 : 0);
        else value.cm = CM_W'($urandom_range(p));
      end
    endcase
    return value;
  endfunction

  function automatic logic [ENTITY_W-1:0] new_entity();
    logic [ENTITY_W-1:0] value;
    value = {16'hA5A5, 48'(entity_index), 32'($urandom()), 32'($urandom())};
    entity_index++;
    return value;
  endfunction

  // One row taken by the stripe model: each lane against the rule
  task automatic check_row(input int unsigned row);
    jc_t         frame_jc;
    int unsigned na;
    int unsigned p;
    bit          is_data;
    frame_jc = jc_of[frame];
    na = bl_tlm_pkg::popcount(frame_jc.mask);
    p = payload(frame_jc);
    if (row_first !== (row == 0))
      fail($sformatf("frame %0d row %0d: row_first %b", frame, row, row_first));
    for (int unsigned k = 0; k < NUM_PATHS; k++) begin
      is_data = (k < na) && bl_tlm_pkg::is_data(longint'(row) * na + k + 1, frame_jc.cm, p);
      if (is_data) begin
        frame_data++;
        taken_entities++;
        if (mode == "underflow") continue;
        if (expected.size() == 0)
          fail($sformatf("frame %0d row %0d lane %0d: testbench has no entity", frame, row, k));
        if (row_data[k] !== expected[0]) begin
          fail($sformatf(
               "frame %0d row %0d lane %0d (cm %0d p %0d): got %h, expected %h",
               frame,
               row,
               k,
               frame_jc.cm,
               p,
               row_data[k],
               expected[0]
               ));
        end
        void'(expected.pop_front());
        checked_entities++;
      end else if (row_data[k] !== STUFF_ENTITY && mode != "underflow") begin
        fail($sformatf(
             "frame %0d row %0d lane %0d (cm %0d p %0d): stuff expected, got %h",
             frame,
             row,
             k,
             frame_jc.cm,
             p,
             row_data[k]
             ));
      end
    end
  endtask

  task automatic end_of_frame();
    jc_t frame_jc;
    frame_jc = jc_of[frame];
    if (frame_data != frame_jc.cm)
      fail($sformatf("frame %0d: %0d data positions, cm %0d", frame, frame_data, frame_jc.cm));
    if (frame_jc.cm == 0) cm_zero_frames++;
    if (frame_jc.cm != 0 && frame_jc.cm == payload(frame_jc)) cm_full_frames++;
    if (frame_jc.mask == '0) empty_mask_frames++;
    if (frame_jc.mask != PATH_MASK) narrow_frames++;
    frame_data = 0;
    frame++;
    frames_done++;
  endtask

  task automatic restart_model();
    jc_of.delete();
    expected.delete();
    for (int unsigned f = 0; f < frames + 4; f++) jc_of.push_back(make_jc(f));
    loaded = 0;
    started = 0;
    word = 0;
    frame = 0;
    frame_data = 0;
    sent_entities = 0;
    taken_entities = 0;
  endtask

  // Everything happens at the falling edge: look at the outputs, account for
  // the transfers of the coming rising edge, then drive the next inputs.
  always @(negedge clk) begin
    bit room;
    bit take_row;
    longint model_fill;
    jc_load    = 1'b0;
    row_ready  = 1'b0;
    cont_valid = 1'b0;

    // Reset, released so that the first cycle after it is driven below
    if (reset_cycles > 0) begin
      rst_n = 1'b0;
      reset_cycles--;
      if (reset_cycles == 0) begin
        rst_n = 1'b1;
        restart_model();
      end
    end

    if (rst_n) begin
      if (evt_overflow) overflows++;
      if (evt_underflow) underflows++;

      model_fill = longint'(sent_entities) - longint'(taken_entities);
      if (mode != "overflow" && mode != "underflow" && started && cycle > 8 &&
          (longint'(gmp_fill) > model_fill + FILL_SLACK || longint'(gmp_fill) + FILL_SLACK < model_fill))
        fail($sformatf("fill %0d, model %0d", gmp_fill, model_fill));
      if (gmp_fill > FILL_CAPACITY) fail($sformatf("fill %0d above the buffer", gmp_fill));

      // Container beats
      if (mode == "overflow") cont_valid = 1'b1;
      else if (mode == "underflow") cont_valid = (frame < 3) && ($urandom_range(99) < beat_percent);
      else cont_valid = (model_fill < fill_high) && ($urandom_range(99) < beat_percent);
      if (cont_valid) begin
        for (int e = 0; e < BEAT_ENTITIES; e++) begin
          cont_data[e*ENTITY_W+:ENTITY_W] = new_entity();
          if (mode != "overflow") expected.push_back(cont_data[e*ENTITY_W+:ENTITY_W]);
        end
        sent_entities += BEAT_ENTITIES;
      end

      // Stripe model
      room = ($urandom_range(99) < ready_percent);
      if (mode == "overflow") room = 1'b0;
      if (!started && model_fill >= fill_start) started = 1;
      if (!loaded) begin
        jc_load = 1'b1;
        jc      = jc_of[0];
        loaded  = 1;
      end else if (started && room && word < OH_WORDS) begin
        if (word == 0) begin
          jc_load = 1'b1;
          jc      = jc_of[frame+1];
        end
        word++;
      end else if (word >= OH_WORDS) begin
        row_ready = room;
        take_row  = row_valid && room;
        if (!row_valid && room && rows_taken > 0) row_stalls++;
        if (take_row) begin
          check_row(word - OH_WORDS);
          rows_taken++;
          word++;
          if (word == FRAME_WORDS) begin
            word = 0;
            end_of_frame();
          end
        end
      end

      // Reset in mid-traffic, once
      if (mode == "reset" && !reset_done && frame == reset_frame && word > FRAME_WORDS / 2) begin
        reset_done       = 1;
        reset_cycles     = 3;
        frames_done      = 0;
        checked_entities = 0;
        rst_n            = 1'b0;
        jc_load          = 1'b0;
        row_ready        = 1'b0;
      end
    end
  end

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "gmp_map";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("frames=%d", frames)) frames = 12;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 90;
    if (!$value$plusargs("beat=%d", beat_percent)) beat_percent = 100;
    if (!$value$plusargs("change_frame=%d", change_frame)) change_frame = 5;
    if (!$value$plusargs("reset_frame=%d", reset_frame)) reset_frame = 3;
    fill_high = 1200;
    fill_start = (mode == "underflow") ? 0 : 800;
    watchdog_cycles = (frames + 8) * FRAME_WORDS * 4 + 20000;
    if (mode == "reset") watchdog_cycles = watchdog_cycles * 2;

    reset_done   = 0;
    rst_n        = 1'b0;
    cont_valid   = 1'b0;
    cont_data    = '0;
    jc_load      = 1'b0;
    jc           = '0;
    row_ready    = 1'b0;
    reset_cycles = 4;
    wait (rst_n === 1'b1);

    if (mode == "overflow") begin
      repeat (2000) @(posedge clk);
      if (overflows == 0) fail("no overflow while the rows were not taken");
      if (gmp_fill < 2048) fail($sformatf("fill %0d when overflowing", gmp_fill));
      $display("%0d overflow pulses, fill %0d", overflows, gmp_fill);
      $display("TEST PASSED: %s", test_name);
      $finish;
    end

    if (mode == "reset") wait (reset_done && rst_n === 1'b1);

    wait (frames_done >= frames);
    @(negedge clk);

    // Results
    if (mode == "underflow") begin
      if (underflows == 0) fail("no underflow without container data");
      if (row_stalls != 0)
        fail($sformatf("%0d rows held back while the buffer was empty", row_stalls));
    end else begin
      if (overflows != 0 || underflows != 0)
        fail($sformatf("%0d overflows, %0d underflows", overflows, underflows));
      if (checked_entities == 0) fail("no data entity checked");
    end
    if (mode == "pchange" && (narrow_frames != frames_done - change_frame))
      fail($sformatf(
           "%0d of %0d frames after the change at frame %0d",
           narrow_frames,
           frames_done,
           change_frame
           ));
    if (mode == "random" && (cm_zero_frames == 0 || cm_full_frames == 0 || empty_mask_frames == 0))
      fail($sformatf(
           "corners missed: cm 0 %0d, cm P %0d, empty mask %0d",
           cm_zero_frames,
           cm_full_frames,
           empty_mask_frames
           ));
    $display(
        "%0d frames, %0d data entities checked, %0d row stalls, cm 0 in %0d, cm P in %0d, empty mask in %0d",
        frames_done, checked_entities, row_stalls, cm_zero_frames, cm_full_frames,
        empty_mask_frames);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

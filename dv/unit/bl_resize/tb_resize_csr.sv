// Register block and resize control of one end, against a far end's resize control
module tb_resize_csr;
  import bl_pkg::*;

  parameter int unsigned NUM_PATHS = 4;
  parameter int unsigned MAX_SLOTS = 80;

  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);
  localparam int unsigned NEAR_PERIOD = 64;
  localparam int unsigned FAR_PERIOD = 67;
  localparam int unsigned LATENCY = 150;
  localparam int unsigned TIMEOUT = 12;
  localparam int unsigned LEAD = 6;
  localparam int unsigned HOLD_FRAMES = 2 * TIMEOUT + 16;

  // Register addresses
  localparam logic [11:0] ADDR_CTRL = 12'h010;
  localparam logic [11:0] ADDR_CMD = 12'h014;
  localparam logic [11:0] ADDR_RSZ_STATUS = 12'h028;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] ADDR_TX_CONT = 12'h100;
  localparam logic [11:0] ADDR_TX_PATHS = 12'h104;
  localparam logic [11:0] ADDR_TX_RESIZE = 12'h10C;
  localparam logic [11:0] ADDR_RX_PATHS = 12'h114;
  localparam logic [11:0] ADDR_TX_AUTO = 12'h128;
  localparam logic [11:0] ACTIVE_OFFSET = 12'h080;
  localparam logic [11:0] ADDR_CNT_RSZ_DONE = 12'h230;
  localparam logic [11:0] ADDR_CNT_RSZ_REFUSED = 12'h234;
  localparam logic [11:0] ADDR_CNT_AUTO_DONE = 12'h248;
  localparam logic [11:0] ADDR_CNT_RSZ_PREEMPTED = 12'h25C;
  localparam int unsigned IRQ_AUTO_DONE = 19;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------
  // Near end: register block and resize control
  // ---------------------------------------------------------------------
  logic                        rst_n;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic        [         11:0] paddr;
  logic        [         31:0] pwdata;
  logic        [         31:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;
  cfg_t                        near_cfg;
  tod_cfg_t                    near_tod_cfg;
  cmd_t                        near_cmd;
  logic                        near_tx_rst_n;
  logic                        near_rx_rst_n;
  rsz_status_t                 near_status;
  auto_status_t                near_auto;

  logic                        near_start;
  logic        [    SEQ_W-1:0] near_seq;
  logic                        near_rx_frame;
  msg_t                        near_rx_req;
  msg_t                        near_rx_rsp;
  report_t                     near_rx_report;
  logic        [NUM_PATHS-1:0] near_rx_members;
  par_t                        near_rx_parity;
  logic        [SLOTS_Q_W-1:0] near_slots_q;
  logic signed [  SLOTS_Q_W:0] near_step_q;
  logic        [  SLOTS_W-1:0] near_slots_target;
  logic        [MAX_PATHS-1:0] near_mask_old;
  logic        [MAX_PATHS-1:0] near_mask_new;
  par_t                        near_par_old;
  par_t                        near_par_new;
  logic        [    SEQ_W-1:0] near_switch_seq;
  logic                        near_armed;
  msg_t                        near_req;
  msg_t                        near_rsp;

  bl_csr_pm #(
      .NUM_PATHS(NUM_PATHS),
      .MAX_SLOTS(MAX_SLOTS)
  ) u_csr (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (4'hF),
      .i_pprot      (3'b000),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .o_cfg        (near_cfg),
      .o_tod_cfg    (near_tod_cfg),
      .o_cmd        (near_cmd),
      .o_tx_rst_n   (near_tx_rst_n),
      .o_rx_rst_n   (near_rx_rst_n),
      .i_tx_evt     ('0),
      .i_rx_evt     ('0),
      .i_rx_status  ('0),
      .i_rx_jc_seq  ('0),
      .i_egr_fill   ('0),
      .i_rsz_status (near_status),
      .i_auto_status(near_auto),
      .i_tx_report  ('0),
      .i_skew       ('0),
      .i_tod_sample ('0),
      .i_tod_status ('0),
      .i_tod_evt    ('0)
  );

  bl_resize #(
      .NUM_PATHS(NUM_PATHS),
      .MAX_SLOTS(MAX_SLOTS)
  ) u_near (
      .i_clk           (clk),
      .i_tx_rst_n      (near_tx_rst_n),
      .i_rx_rst_n      (near_rx_rst_n),
      .i_cfg           (near_cfg),
      .i_cmd           (near_cmd),
      .i_tx_frame_start(near_start),
      .i_tx_frame_seq  (near_seq),
      .i_rx_frame      (near_rx_frame),
      .i_rx_req_msg    (near_rx_req),
      .i_rx_req_ok     (1'b1),
      .i_rx_rsp_msg    (near_rx_rsp),
      .i_rx_rsp_ok     (1'b1),
      .i_rx_locked     ('1),
      .i_rx_in_window  ('1),
      .i_rx_members    (near_rx_members),
      .i_rx_parity     (near_rx_parity),
      .i_rx_report     (near_rx_report),
      .i_rx_report_ok  (1'b1),
      .o_slots_q       (near_slots_q),
      .o_slot_step_q   (near_step_q),
      .o_slots_target  (near_slots_target),
      .o_mask_old      (near_mask_old),
      .o_mask_new      (near_mask_new),
      .o_par_old       (near_par_old),
      .o_par_new       (near_par_new),
      .o_switch_seq    (near_switch_seq),
      .o_switch_armed  (near_armed),
      .o_req_msg       (near_req),
      .o_rsp_msg       (near_rsp),
      .o_status        (near_status),
      .o_auto_status   (near_auto)
  );

  // ---------------------------------------------------------------------
  // Far end: its responder answers, its requester stays idle
  // ---------------------------------------------------------------------
  logic                        far_rst_n;
  cfg_t                        far_cfg;
  logic                        far_start;
  logic        [    SEQ_W-1:0] far_seq;
  logic                        far_rx_frame;
  msg_t                        far_rx_req;
  msg_t                        far_rx_rsp;
  logic        [NUM_PATHS-1:0] far_rx_members;
  par_t                        far_rx_parity;
  logic        [SLOTS_Q_W-1:0] far_slots_q;
  logic signed [  SLOTS_Q_W:0] far_step_q;
  logic        [  SLOTS_W-1:0] far_slots_target;
  logic        [MAX_PATHS-1:0] far_mask_old;
  logic        [MAX_PATHS-1:0] far_mask_new;
  par_t                        far_par_old;
  par_t                        far_par_new;
  logic        [    SEQ_W-1:0] far_switch_seq;
  logic                        far_armed;
  msg_t                        far_req;
  msg_t                        far_rsp;
  rsz_status_t                 far_status;
  auto_status_t                far_auto;

  bl_resize #(
      .NUM_PATHS(NUM_PATHS),
      .MAX_SLOTS(MAX_SLOTS)
  ) u_far (
      .i_clk           (clk),
      .i_tx_rst_n      (far_rst_n),
      .i_rx_rst_n      (far_rst_n),
      .i_cfg           (far_cfg),
      .i_cmd           ('0),
      .i_tx_frame_start(far_start),
      .i_tx_frame_seq  (far_seq),
      .i_rx_frame      (far_rx_frame),
      .i_rx_req_msg    (far_rx_req),
      .i_rx_req_ok     (1'b1),
      .i_rx_rsp_msg    (far_rx_rsp),
      .i_rx_rsp_ok     (1'b1),
      .i_rx_locked     ('1),
      .i_rx_in_window  ('1),
      .i_rx_members    (far_rx_members),
      .i_rx_parity     (far_rx_parity),
      .i_rx_report     ('0),
      .i_rx_report_ok  (1'b0),
      .o_slots_q       (far_slots_q),
      .o_slot_step_q   (far_step_q),
      .o_slots_target  (far_slots_target),
      .o_mask_old      (far_mask_old),
      .o_mask_new      (far_mask_new),
      .o_par_old       (far_par_old),
      .o_par_new       (far_par_new),
      .o_switch_seq    (far_switch_seq),
      .o_switch_armed  (far_armed),
      .o_req_msg       (far_req),
      .o_rsp_msg       (far_rsp),
      .o_status        (far_status),
      .o_auto_status   (far_auto)
  );

  // ---------------------------------------------------------------------
  // Test knobs and bookkeeping
  // ---------------------------------------------------------------------
  string                       test_name;
  string                       mode;
  string                       event_kind;  // commit, tx_reset, software, preempt_req or preempt_check
  int                          sweep_from;
  int                          sweep_to;
  int unsigned                 watchdog_cycles;
  int unsigned                 cycle;
  logic        [MAX_PATHS-1:0] far_bad;  // paths of the near end that the far end reports bad
  bit                          watch_on;
  int unsigned                 watch_from;
  logic        [MAX_PATHS-1:0] want_mask;
  par_t                        want_par;
  int unsigned                 refusals;
  int                          offset_now;
  int                          abort_after;  // cycles from the report of path 0 to the abort
  int                          due_after;  // cycles from the report of path 0 to DUE
  string                       offset_error;  // first error of the offset under way
  string                       errors[$];

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  // The errors of a sweep are collected, so that a run names every offset that fails
  function automatic void offset_fail(input string reason);
    if (offset_error == "") begin
      offset_error = $sformatf("offset %0d: %s", offset_now, reason);
      $display("%s", offset_error);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  // ---------------------------------------------------------------------
  // Frame tickers, sequence numbers from zero after each reset
  // ---------------------------------------------------------------------
  int unsigned near_tick;
  int unsigned far_tick;

  always @(posedge clk) begin
    near_start <= 1'b0;
    if (!near_tx_rst_n) begin
      near_tick <= 0;
      near_seq  <= '1;
    end else if (near_tick + 1 >= NEAR_PERIOD) begin
      near_tick  <= 0;
      near_start <= 1'b1;
      near_seq   <= near_seq + 1'b1;
    end else begin
      near_tick <= near_tick + 1;
    end
  end

  always @(posedge clk) begin
    far_start <= 1'b0;
    if (!far_rst_n) begin
      far_tick <= 0;
      far_seq  <= '1;
    end else if (far_tick + 1 >= FAR_PERIOD) begin
      far_tick  <= 0;
      far_start <= 1'b1;
      far_seq   <= far_seq + 1'b1;
    end else begin
      far_tick <= far_tick + 1;
    end
  end

  // ---------------------------------------------------------------------
  // Channel: the messages, members and report of a frame are taken one
  // cycle after its start and arrive after the latency, every one intact.
  // The far end's report sums up one judged frame, so RT inverts in each.
  // ---------------------------------------------------------------------
  typedef struct {
    int unsigned          due;
    msg_t                 req;
    msg_t                 rsp;
    logic [MAX_PATHS-1:0] mask;
    par_t                 par;
    report_t              report;
  } flight_t;

  flight_t to_far[$];
  flight_t to_near[$];
  logic    near_send;
  logic    far_send;
  logic    far_rt;

  always @(posedge clk) begin
    flight_t fl;
    near_send <= near_start && near_tx_rst_n;
    far_send  <= far_start && far_rst_n;
    if (!rst_n) begin
      to_far.delete();
      to_near.delete();
      far_rt = 1'b0;
    end else begin
      if (near_send) begin
        fl.due    = cycle + LATENCY;
        fl.req    = near_req;
        fl.rsp    = near_rsp;
        fl.mask   = near_mask_old;
        fl.par    = near_par_old;
        fl.report = '0;
        to_far.push_back(fl);
      end
      if (far_send) begin
        far_rt    = !far_rt;
        fl.due    = cycle + LATENCY;
        fl.req    = far_req;
        fl.rsp    = far_rsp;
        fl.mask   = far_mask_old;
        fl.par    = far_par_old;
        fl.report = '{rv: 1'b1, rt: far_rt, rdef: far_bad & BUILT};
        to_near.push_back(fl);
      end
    end

    far_rx_frame  <= 1'b0;
    near_rx_frame <= 1'b0;
    if (to_far.size() > 0 && to_far[0].due <= cycle) begin
      fl = to_far.pop_front();
      far_rx_frame   <= far_rst_n;
      far_rx_req     <= fl.req;
      far_rx_rsp     <= fl.rsp;
      far_rx_members <= fl.mask[NUM_PATHS-1:0];
      far_rx_parity  <= fl.par;
    end
    if (to_near.size() > 0 && to_near[0].due <= cycle) begin
      fl = to_near.pop_front();
      near_rx_frame   <= near_rx_rst_n;
      near_rx_req     <= fl.req;
      near_rx_rsp     <= fl.rsp;
      near_rx_members <= fl.mask[NUM_PATHS-1:0];
      near_rx_parity  <= fl.par;
      near_rx_report  <= fl.report;
    end
  end

  // ---------------------------------------------------------------------
  // Once the automatic target is in force, the members and parity in force
  // stay on it and no request leaves the near end. Refusals are counted
  // from the status pulse.
  // ---------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n && near_status.result_pulse && near_status.result == RSZ_REFUSED)
      refusals <= refusals + 1;
    if (watch_on && cycle >= watch_from) begin
      if (near_mask_old != want_mask || near_par_old != want_par)
        offset_fail($sformatf("cycle %0d: members %h, parity %h in force, expected %h, %h", cycle,
                              near_mask_old, near_par_old, want_mask, want_par));
      if (near_req.mtype inside {MSG_REQ, MSG_PREQ})
        offset_fail($sformatf("cycle %0d: a request (%s, argument %h) left after the automatic shrink",
                              cycle, near_req.mtype.name(), near_req.arg));
    end
  end

  // ---------------------------------------------------------------------
  // APB: each access takes a setup and an access phase, driven between
  // edges. A write can be placed so that its access phase falls in a given
  // cycle, counted as the value of `cycle` between the two edges.
  // ---------------------------------------------------------------------
  task automatic apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    @(negedge clk);
    apb_idle();
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    data = prdata;
    @(negedge clk);
    apb_idle();
  endtask

  // Setup phase in the cycle before access_cycle
  task automatic apb_write_at(input int unsigned access_cycle, input logic [11:0] addr,
                              input logic [31:0] data);
    @(negedge clk);
    if (cycle + 1 > access_cycle) fail($sformatf("write for cycle %0d placed too late", access_cycle));
    while (cycle + 1 < access_cycle) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    if (cycle != access_cycle) fail("access phase out of place");
    penable = 1'b1;
    @(negedge clk);
    apb_idle();
  endtask

  task automatic wait_near_frames(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      @(posedge clk);
      while (!near_start) @(posedge clk);
    end
  endtask

  function automatic logic [31:0] tx_paths(input logic [MAX_PATHS-1:0] members, input par_t par);
    return {8'h00, par.valid, 4'h0, par.idx, members, BUILT};
  endfunction

  // ---------------------------------------------------------------------
  // One run: bring-up, the removal of one path, automatic on the far end's
  // report or software's own, and one write with its access phase at offset
  // cycles from the cycle in which the completing frame starts. By default
  // the write commits the unchanged shadow.
  // ---------------------------------------------------------------------
  task automatic run_offset(input int offset);
    logic [MAX_PATHS-1:0] members;
    par_t                 par;
    int unsigned          slots;
    int unsigned          failed;
    logic [SEQ_W-1:0]     switch_seq;
    int unsigned          done_cycle;
    logic [31:0]          value;
    int unsigned          want_refusals;

    // Settings of the mode
    par     = '0;
    members = BUILT;
    slots   = 8;
    failed  = NUM_PATHS / 2;
    if (mode == "parity") begin
      members   = BUILT >> 1;
      par.valid = 1'b1;
      par.idx   = PATH_IDX_W'(NUM_PATHS - 1);
      failed    = NUM_PATHS - 1;
      want_mask = members;
      want_par  = '0;
    end else begin
      if (mode == "ramp") slots = (NUM_PATHS * 168) / 16;
      want_mask = members & ~(MAX_PATHS'(1) << failed);
      want_par  = '0;
    end

    // Reset both ends
    offset_now   = offset;
    offset_error = "";
    watch_on     = 1'b0;
    far_bad  = '0;
    refusals = 0;
    apb_idle();
    @(negedge clk);
    rst_n     = 1'b0;
    far_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n     = 1'b1;
    far_rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Configuration and bring-up
    apb_write(ADDR_TX_RESIZE, {12'h000, 4'(LEAD), 16'(TIMEOUT)});
    apb_write(ADDR_TX_AUTO, {7'h00, 9'd256, 8'd1, 7'h00, 1'b1});
    apb_write(ADDR_RX_PATHS, 32'(BUILT));
    apb_write(ADDR_IRQ_ENABLE, 32'(1) << IRQ_AUTO_DONE);
    apb_write(ADDR_TX_PATHS, tx_paths(members, par));
    apb_write(ADDR_TX_CONT, {7'h00, 9'd256, 9'h000, 7'(slots)});
    apb_write(ADDR_CMD, 32'h1);
    wait_near_frames(HOLD_FRAMES + 2);
    for (int unsigned frame = 0; near_slots_q != SLOTS_Q_W'(slots << 8) && frame < 2 * slots; frame++)
      wait_near_frames(1);
    if (near_mask_old != members || near_par_old != par || near_slots_q != SLOTS_Q_W'(slots << 8))
      fail($sformatf("bring-up ended at members %h, parity %h, %0d/256 slots", near_mask_old,
                     near_par_old, near_slots_q));

    if (event_kind inside {"preempt_req", "preempt_check"}) begin
      preempt_at(offset, members, failed, event_kind == "preempt_check");
      return;
    end

    // The far end finds one path bad, or software removes that path itself.
    // The removal frame is the one armed with the target.
    if (event_kind == "software") begin
      apb_write(ADDR_TX_PATHS, tx_paths(want_mask, want_par));
      apb_write(ADDR_CMD, 32'h1);
      apb_write(ADDR_TX_CONT, {7'h00, 9'd256, 9'h000, 7'(slots - 1)});
    end else begin
      far_bad = MAX_PATHS'(1) << failed;
    end
    while (!(near_armed && near_mask_new == want_mask && near_par_new == want_par)) begin
      @(negedge clk);
      if (near_status.result_pulse && near_status.result != RSZ_DONE)
        fail($sformatf("the removal ended in %s", near_status.result.name()));
    end
    switch_seq = near_switch_seq;
    @(negedge clk);
    while (!(near_start && near_seq == switch_seq - 1'b1)) @(negedge clk);
    done_cycle = cycle + NEAR_PERIOD;

    if (event_kind == "tx_reset") begin
      tx_reset_at(offset, done_cycle, members, par, slots);
      return;
    end
    if (event_kind == "software") begin
      software_commit_at(offset, done_cycle, slots);
      return;
    end

    // The commit, then the target must stay in force from the cycle after
    // the completing frame's start
    watch_from = done_cycle + 1;
    watch_on   = 1'b1;
    apb_write_at(done_cycle + offset, ADDR_CMD, 32'h1);
    while (cycle <= done_cycle + 4) @(negedge clk);
    if (!near_auto.evt_done && near_auto.outcome != AUTO_DONE)
      fail("the automatic shrink did not complete at its removal frame");
    wait_near_frames(4 * LEAD + (2 * LATENCY) / NEAR_PERIOD + 4);

    // Both register sets and the status hold the target in force
    for (int set = 0; set < 2; set++) begin
      apb_read(ADDR_TX_PATHS + (set != 0 ? ACTIVE_OFFSET : 12'h000), value);
      if (value[15:8] != want_mask[7:0] || value[23] != want_par.valid)
        offset_fail($sformatf("%s TX_PATHS reads %h, members %h and PAR_EN %0b expected",
                              set != 0 ? "active" : "shadow", value, want_mask, want_par.valid));
      apb_read(ADDR_TX_CONT + (set != 0 ? ACTIVE_OFFSET : 12'h000), value);
      if (value[6:0] != 7'(slots_after(slots, want_mask)))
        offset_fail($sformatf("%s TX_CONT reads %h, %0d slots expected",
                              set != 0 ? "active" : "shadow", value, slots_after(slots, want_mask)));
    end
    apb_read(ADDR_RSZ_STATUS, value);
    if (value[4] || value[15:8] != want_mask[7:0])
      offset_fail($sformatf("RSZ_STATUS reads %h", value));

    // A commit that meets the open request is refused, one after the update
    // is not a request
    want_refusals = (offset <= 0) ? 1 : 0;
    apb_read(ADDR_CNT_RSZ_REFUSED, value);
    if (value != want_refusals || refusals != want_refusals)
      offset_fail($sformatf("RSZ_REFUSED counts %0d, %0d pulses, %0d expected", value, refusals,
                            want_refusals));
    apb_read(ADDR_CNT_RSZ_DONE, value);
    if (value != 1) offset_fail($sformatf("RSZ_DONE counts %0d", value));
    apb_read(ADDR_CNT_AUTO_DONE, value);
    if (value != 1) offset_fail($sformatf("AUTO_DONE counts %0d", value));
    if (!irq) offset_fail("no interrupt for AUTO_DONE");
    watch_on = 1'b0;
    if (offset_error != "") errors.push_back(offset_error);
    else
      $display("offset %0d: %s, members %h, parity %h in force", offset,
               want_refusals != 0 ? "refused" : "no request", near_mask_old, near_par_old);
  endtask

  // A transmit soft reset whose write has its access phase at offset cycles
  // from the completing frame's start. The reset is low from the cycle after
  // the write. Low in that frame's cycle it drops the request, and later it
  // leaves the completed target to land in both sets.
  task automatic tx_reset_at(input int offset, input int unsigned done_cycle,
                             input logic [MAX_PATHS-1:0] members, input par_t par,
                             input int unsigned slots);
    bit          completed;
    logic [31:0] value;
    completed = offset >= 0;
    apb_write_at(done_cycle + offset, ADDR_CTRL, 32'h1);
    repeat (4) @(negedge clk);
    apb_write(ADDR_CTRL, 32'h0);
    wait_near_frames(4);
    if (near_mask_old != '0 || near_slots_q != '0)
      offset_fail($sformatf("members %h and %0d/256 slots in force after the reset", near_mask_old,
                            near_slots_q));
    for (int set = 0; set < 2; set++) begin
      apb_read(ADDR_TX_PATHS + (set != 0 ? ACTIVE_OFFSET : 12'h000), value);
      if (value[15:8] != (completed ? want_mask[7:0] : members[7:0]) ||
          value[23] != (completed ? want_par.valid : par.valid))
        offset_fail($sformatf("%s TX_PATHS reads %h after a reset that %s the shrink",
                              set != 0 ? "active" : "shadow", value,
                              completed ? "followed" : "dropped"));
      apb_read(ADDR_TX_CONT + (set != 0 ? ACTIVE_OFFSET : 12'h000), value);
      if (value[6:0] != 7'(completed ? slots_after(slots, want_mask) : slots))
        offset_fail($sformatf("%s TX_CONT reads %h", set != 0 ? "active" : "shadow", value));
    end
    apb_read(ADDR_CNT_RSZ_DONE, value);
    if (value != 32'(completed)) offset_fail($sformatf("RSZ_DONE counts %0d", value));
    apb_read(ADDR_CNT_AUTO_DONE, value);
    if (value != 32'(completed)) offset_fail($sformatf("AUTO_DONE counts %0d", value));
    if (offset_error != "") errors.push_back(offset_error);
    else
      $display("offset %0d: transmit reset, the shrink %s", offset,
               completed ? "completed and landed in both sets" : "dropped, both sets unchanged");
  endtask

  // After a removal of software's own, a commit of one slot less with its
  // access phase at offset cycles from the completing frame's start. The
  // requester sees it one cycle after the write: up to the completing cycle
  // it is refused, and later it opens a request that must complete.
  task automatic software_commit_at(input int offset, input int unsigned done_cycle,
                                    input int unsigned slots);
    bit          taken;
    logic [31:0] value;
    taken = offset >= 0;
    apb_write_at(done_cycle + offset, ADDR_CMD, 32'h1);
    wait_near_frames(4 * LEAD + (2 * LATENCY) / NEAR_PERIOD + 4);
    if (near_mask_old != want_mask || near_par_old != want_par ||
        near_slots_q != SLOTS_Q_W'((taken ? slots - 1 : slots) << 8))
      offset_fail($sformatf("members %h, parity %h and %0d/256 slots in force", near_mask_old,
                            near_par_old, near_slots_q));
    apb_read(ADDR_CNT_RSZ_REFUSED, value);
    if (value != 32'(!taken) || refusals != 32'(!taken))
      offset_fail($sformatf("RSZ_REFUSED counts %0d, %0d pulses, %0d expected", value, refusals,
                            !taken));
    apb_read(ADDR_CNT_RSZ_DONE, value);
    if (value != (taken ? 2 : 1))
      offset_fail($sformatf("RSZ_DONE counts %0d, %0d expected", value, taken ? 2 : 1));
    // The last result is REFUSED only for a commit seen in the completing
    // cycle, and DONE for one refused earlier
    apb_read(ADDR_RSZ_STATUS, value);
    if (value[2:0] != (offset == -1 ? RSZ_REFUSED : RSZ_DONE) || value[4])
      offset_fail($sformatf("RSZ_STATUS reads %h", value));
    if (offset_error != "") errors.push_back(offset_error);
    else
      $display("offset %0d: software commit %s", offset, taken ? "taken and done" : "refused");
  endtask

  // Software removes the failed path while the far end reports path 0 bad,
  // which preempts the request in REQ, or in its check when the commit is
  // placed just before DUE rises. Runs without the sweep's commit find the
  // cycles of DUE and of the abort, counted from the report, and later runs
  // place a commit of one slot less at offset cycles from the abort. Each is
  // refused, the one seen in the abort cycle one cycle after PREEMPTED, and
  // the automatic request that follows removes path 0 alone.
  task automatic preempt_at(input int offset, input logic [MAX_PATHS-1:0] members,
                            input int unsigned failed, input bit in_check);
    logic [MAX_PATHS-1:0] removed;
    int unsigned          report_cycle;
    logic [31:0]          value;
    removed = members & ~MAX_PATHS'(1);

    // DUE without a request open, for the placement in the check
    if (in_check && offset == sweep_from - 2) begin
      far_bad = MAX_PATHS'(1);
      report_cycle = cycle;
      while (!near_auto.due) @(negedge clk);
      due_after = cycle - report_cycle;
      $display("DUE rises %0d cycles after the report", due_after);
      return;
    end

    if (in_check) begin
      far_bad = MAX_PATHS'(1);
      report_cycle = cycle;
      apb_write(ADDR_TX_PATHS, tx_paths(members & ~(MAX_PATHS'(1) << failed), '0));
      apb_write_at(report_cycle + due_after - 12, ADDR_CMD, 32'h1);
    end else begin
      apb_write(ADDR_TX_PATHS, tx_paths(members & ~(MAX_PATHS'(1) << failed), '0));
      apb_write(ADDR_CMD, 32'h1);
      while (near_req.mtype != MSG_REQ) @(negedge clk);
      far_bad = MAX_PATHS'(1);
      report_cycle = cycle;
    end
    apb_write(ADDR_TX_CONT, {7'h00, 9'd256, 9'h000, 7'd7});

    if (offset == sweep_from - 1) begin
      while (!(near_status.result_pulse && near_status.result == RSZ_PREEMPTED)) begin
        @(negedge clk);
        if (near_status.result_pulse && near_status.result != RSZ_PREEMPTED)
          fail($sformatf("the software request ended in %s, not preempted",
                         near_status.result.name()));
      end
      abort_after = cycle - 1 - report_cycle;
      if (near_status.busy != 1'b1 || (in_check && near_req.mtype != MSG_NONE))
        fail("the request was not preempted where it should be");
      $display("the request is preempted %0d cycles after the report", abort_after);
      wait_near_frames(4 * LEAD + 8);
      return;
    end

    apb_write_at(report_cycle + abort_after + offset, ADDR_CMD, 32'h1);
    while (!(near_mask_old == removed && near_status.result == RSZ_DONE && !near_status.busy))
      wait_near_frames(1);
    wait_near_frames(2);
    for (int set = 0; set < 2; set++) begin
      apb_read(ADDR_TX_PATHS + (set != 0 ? ACTIVE_OFFSET : 12'h000), value);
      if (value[15:8] != removed[7:0])
        offset_fail($sformatf("%s TX_PATHS reads %h", set != 0 ? "active" : "shadow", value));
    end
    apb_read(ADDR_CNT_RSZ_REFUSED, value);
    if (value != 1 || refusals != 1)
      offset_fail($sformatf("RSZ_REFUSED counts %0d, %0d pulses, 1 expected", value, refusals));
    apb_read(ADDR_CNT_RSZ_PREEMPTED, value);
    if (value != 1) offset_fail($sformatf("RSZ_PREEMPTED counts %0d", value));
    apb_read(ADDR_CNT_AUTO_DONE, value);
    if (value != 1) offset_fail($sformatf("AUTO_DONE counts %0d", value));
    if (offset_error != "") errors.push_back(offset_error);
    else $display("offset %0d: commit refused, path 0 removed automatically", offset);
  endtask

  // Slots of the automatic target: those in force, or what the remaining
  // members carry at 168/16 slots each
  function automatic int unsigned slots_after(input int unsigned slots,
                                              input logic [MAX_PATHS-1:0] mask);
    int unsigned carried;
    carried = (168 * $countones(mask)) / 16;
    return (slots < carried) ? slots : carried;
  endfunction

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "resize_csr";
    if (!$value$plusargs("mode=%s", mode)) mode = "plain";
    if (!$value$plusargs("event=%s", event_kind)) event_kind = "commit";
    if (!$value$plusargs("from=%d", sweep_from)) sweep_from = -6;
    if (!$value$plusargs("to=%d", sweep_to)) sweep_to = 6;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;

    cycle = 0;
    rst_n = 1'b0;
    far_rst_n = 1'b0;
    far_bad = '0;
    watch_on = 1'b0;
    refusals = 0;
    near_rx_report = '0;
    near_rx_req = '0;
    near_rx_rsp = '0;
    near_rx_members = '0;
    near_rx_parity = '0;
    far_rx_req = '0;
    far_rx_rsp = '0;
    far_rx_members = '0;
    far_rx_parity = '0;
    far_cfg = '0;
    far_cfg.slope = SLOPE_W'(256);
    far_cfg.rx_path_enable = BUILT;
    far_cfg.slots_per_path = SLOTS_PER_PATH_W'(168);
    far_cfg.cm_step_max = 12'd64;
    far_cfg.resize_timeout = 16'(TIMEOUT);
    far_cfg.switch_lead = 4'(LEAD);
    apb_idle();

    if (event_kind == "preempt_check") run_offset(sweep_from - 2);
    if (event_kind inside {"preempt_req", "preempt_check"}) run_offset(sweep_from - 1);
    for (int offset = sweep_from; offset <= sweep_to; offset++) run_offset(offset);
    if (errors.size() != 0)
      fail($sformatf("%0d of %0d offsets failed, the first %s", errors.size(),
                     sweep_to - sweep_from + 1, errors[0]));

    $display("TEST PASSED: %s, writes at offsets %0d to %0d", test_name, sweep_from, sweep_to);
    $finish;
  end

endmodule

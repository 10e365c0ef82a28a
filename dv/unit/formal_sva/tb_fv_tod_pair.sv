// Stamp pairing harness run as concurrent SVA, with whole messages, stray stamps and drops
module tb_fv_tod_pair;
  import bl_pkg::*;

  localparam int unsigned NUM_PATHS = 2;

  logic                               clk;
  logic                               rst_n;
  logic                               tod_en;
  tod_t                               tod;
  logic                               step;
  logic                               step_now;
  logic    [NUM_PATHS-1:0]            arrival;
  logic    [NUM_PATHS-1:0][SEQ_W-1:0] arrival_seq;
  logic    [NUM_PATHS-1:0]            locked;
  logic    [NUM_PATHS-1:0]            id_mismatch;
  logic                               aligned;
  logic                               realign;
  logic                               far_frame;
  logic    [    SEQ_W-1:0]            far_seq;
  logic    [     TD_W-1:0]            far_td;
  report_t                            far_report;
  logic                               far_report_ok;
  logic                               busy;
  logic                               done;

  bl_fv_tod_pair u_harness (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tod_en        (tod_en),
      .i_tod           (tod),
      .i_step          (step),
      .i_step_now      (step_now),
      .i_arrival       (arrival),
      .i_arrival_seq   (arrival_seq),
      .i_locked        (locked),
      .i_id_mismatch   (id_mismatch),
      .i_aligned       (aligned),
      .i_realign       (realign),
      .i_far_frame     (far_frame),
      .i_far_seq       (far_seq),
      .i_far_td        (far_td),
      .i_far_report    (far_report),
      .i_far_report_ok (far_report_ok),
      .i_record_taken  (1'b1),
      .i_record_path   ('0),
      .i_record_stepped(1'b0),
      .i_latest_seq    (far_seq),
      .i_started       (1'b1),
      .i_busy          (busy),
      .i_done          (done),
      .i_meas          ('0),
      .i_ovr           (1'b0),
      .i_offset        ('0),
      .i_delay         ('0)
  );

  string                       test_name;
  int unsigned                 run_frames;
  int unsigned                 starts;
  int unsigned                 messages;
  int unsigned                 job_left;
  tod_msg_t                    msg;
  logic        [TOD_MSG_W-1:0] msg_bits;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // A small stand-in for the arithmetic
  always @(posedge clk) begin
    if (!rst_n) begin
      job_left <= 0;
    end else if (u_harness.start_meas || u_harness.u_rx.o_start_sample) begin
      job_left <= 6 + $urandom_range(20);
      if (u_harness.start_meas) starts <= starts + 1;
    end else if (job_left != 0) begin
      job_left <= job_left - 1;
    end
  end

  assign busy = job_left > 1;
  assign done = job_left == 1;

  task automatic idle_cycles(input int unsigned count);
    repeat (count) begin
      @(negedge clk);
      far_frame   = 1'b0;
      arrival     = '0;
      step        = $urandom_range(999) == 0;
      step_now    = $urandom_range(999) == 0;
      realign     = $urandom_range(49999) == 0;
      id_mismatch = ($urandom_range(9999) == 0) ? NUM_PATHS'($urandom) : '0;
      locked      = ($urandom_range(19999) == 0) ? NUM_PATHS'($urandom) : '1;
      tod         = '0;
      tod.ns      = $urandom;
      // Stray stamps of other frames now and then
      if ($urandom_range(4999) == 0) begin
        arrival[$urandom_range(NUM_PATHS-1)] = 1'b1;
        for (int p = 0; p < NUM_PATHS; p++) arrival_seq[p] = SEQ_W'($urandom);
        for (int p = NUM_PATHS - 1; p >= 0; p--) if (arrival[p]) tod.sec = 48'(arrival_seq[p]);
      end
    end
  endtask

  initial begin
    logic [SEQ_W-1:0] seq;
    logic [TOD_MF_BITS-1:0] j;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tb_fv_tod_pair";
    if (!$value$plusargs("frames=%d", run_frames)) run_frames = 30000;
    rst_n = 1'b0;
    tod_en = 1'b1;
    aligned = 1'b1;
    far_report = '{rv: 1'b1, rt: 1'b0, rdef: '0};
    far_report_ok = 1'b1;
    arrival_seq = '0;
    seq = 16'hFF00;
    idle_cycles(4);
    rst_n = 1'b1;
    for (int unsigned f = 0; f < run_frames; f++) begin
      j = seq[TOD_MF_BITS-1:0];
      // A new message at each multiframe, with the time frame's stamp on a random path
      if (j == 0) begin
        msg = tod_msg_t'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
        msg.valid = 1'b1;
        msg.t1_valid = $urandom_range(9) != 0;
        msg.path = PATH_IDX_W'($urandom_range(NUM_PATHS - 1));
        msg.crc = tod_msg_crc(msg);
        msg_bits = msg;
      end
      idle_cycles(7 + $urandom_range(4));
      @(negedge clk);
      far_frame = 1'b1;
      far_seq = seq;
      far_report_ok = $urandom_range(1999) != 0;
      far_td = (far_report_ok && tod_msg_frame(j)) ? tod_td(msg, j) : '0;
      if (j == 0 && $urandom_range(9) != 0) begin
        arrival[$urandom_range(NUM_PATHS-1)] = 1'b1;
        arrival_seq = {NUM_PATHS{seq}};
        tod.sec = 48'(seq);
      end
      if (j == TOD_MF_BITS'(TOD_MSG_LAST) && far_report_ok) messages++;
      // The far sequence jumps now and then
      seq = ($urandom_range(2999) == 0) ? SEQ_W'($urandom) : seq + 1'b1;
    end
    idle_cycles(100);
    $display("%s: %0d messages, %0d measurements started", test_name, messages, starts);
    if (u_harness.sva_errors != 0)
      $display("TEST FAILED: %s: %0d assertion failures", test_name, u_harness.sva_errors);
    else if (starts < 50) $display("TEST FAILED: %s: too few measurements started", test_name);
    else $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

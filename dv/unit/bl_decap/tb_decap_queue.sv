// Egress queue alone, against a plain list of the beats pushed
module tb_decap_queue;
  import bl_pkg::*;

  localparam int unsigned IN_BEATS = 3;
  localparam int unsigned QUEUE_BEATS = 264;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [7:0]        keep;
    logic              last;
    logic              user;
  } beat_t;

  logic                                   clk;
  logic                                   rst_n;
  logic        [IN_BEATS-1:0]             push_valid;
  logic        [IN_BEATS-1:0][BEAT_W-1:0] push_data;
  logic        [IN_BEATS-1:0][       7:0] push_keep;
  logic        [IN_BEATS-1:0]             push_last;
  logic        [IN_BEATS-1:0]             push_user;
  logic                                   damaged;
  logic                                   egr_tvalid;
  logic        [  BEAT_W-1:0]             egr_tdata;
  logic        [  KEEP_W-1:0]             egr_tkeep;
  logic                                   egr_tlast;
  logic                                   egr_tuser;
  logic                                   evt_pkt_out;
  logic                                   evt_pkt_err;
  logic                                   evt_overflow;
  logic        [         8:0]             fill;

  bl_decap_queue dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_push_valid  (push_valid),
      .i_push_data   (push_data),
      .i_push_keep   (push_keep),
      .i_push_last   (push_last),
      .i_push_user   (push_user),
      .o_damaged     (damaged),
      .o_egr_tvalid  (egr_tvalid),
      .o_egr_tdata   (egr_tdata),
      .o_egr_tkeep   (egr_tkeep),
      .o_egr_tlast   (egr_tlast),
      .o_egr_tuser   (egr_tuser),
      .o_evt_pkt_out (evt_pkt_out),
      .o_evt_pkt_err (evt_pkt_err),
      .o_evt_overflow(evt_overflow),
      .o_fill        (fill)
  );

  initial clk = 1'b0;
  always #1111 clk = ~clk;

  string       test_name;
  int          cycle;
  beat_t       expected[$];
  longint      beats_in;
  longint      beats_out;
  longint      pushed_total;
  longint      pushed_before;
  longint      popped_total;
  int unsigned fill_peak;
  int unsigned full_head_single;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(WATCHDOG_CYCLES)) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  // Every beat leaves once, in order, with its keep, last and mark
  always @(posedge clk) begin
    if (rst_n && egr_tvalid) begin
      beat_t want;
      logic [KEEP_W-1:0] keep_want;
      if (expected.size() == 0) fail("egress beat with none pushed");
      want = expected.pop_front();
      for (int b = 0; b < KEEP_W; b++) keep_want[b] = (b < int'(want.keep));
      if (egr_tdata !== want.data || egr_tkeep !== keep_want || egr_tlast !== want.last ||
          egr_tuser !== (want.last && want.user))
        fail($sformatf("egress beat %0d differs from the beat pushed", beats_out));
      beats_out++;
    end
    if (rst_n && evt_overflow) fail("overflow below the queue size");
  end

  // The fill output is the count of beats held in the cycle before
  always @(posedge clk) begin
    if (!rst_n) begin
      pushed_total   = 0;
      pushed_before  = 0;
      popped_total   = 0;
    end else begin
      // Pushes seen here enter at this edge, and a beat seen on the egress
      // left the head at the edge before.
      if (longint'(fill) != pushed_before - popped_total)
        fail($sformatf("fill %0d, %0d beats held", fill, pushed_before - popped_total));
      if (int'(fill) > fill_peak) fill_peak = fill;
      popped_total += longint'(egr_tvalid);
      pushed_before = pushed_total;
      for (int i = 0; i < IN_BEATS; i++) pushed_total += longint'(push_valid[i]);
      if (dut.head_count_r == 3'd4 && dut.tail_count_r == 3'd1 && dut.ram_rows_r == '0 &&
          dut.read_pipe_r == '0)
        full_head_single++;
    end
  end

  // Packets: full beats, then a last beat of 1 to 128 bytes
  int unsigned left_in_packet;

  function automatic beat_t next_beat();
    beat_t beat;
    if (left_in_packet == 0) left_in_packet = 1 + $urandom_range(0, 3);
    left_in_packet--;
    beat.data = {32{$urandom}};
    beat.last = (left_in_packet == 0);
    beat.keep = beat.last ? 8'($urandom_range(1, 128)) : 8'd128;
    beat.user = beat.last && ($urandom_range(0, 3) == 0);
    return beat;
  endfunction

  // One cycle of input. Two or more beats in a cycle need an open packet
  // in front, since a beat that ends a packet is followed only by a whole one.
  // Every input takes exactly one nonblocking write per cycle, whole, and an
  // idle cycle is a call with no beats. A second write to the same vector in
  // one time step, such as a clear before the next beats, was lost in the
  // build of Verilator 5.052, and the queue saw no beats after the first.
  task automatic push_cycle(input int unsigned count);
    logic [IN_BEATS-1:0]             valid;
    logic [IN_BEATS-1:0][BEAT_W-1:0] data;
    logic [IN_BEATS-1:0][       7:0] keep;
    logic [IN_BEATS-1:0]             last;
    logic [IN_BEATS-1:0]             user;
    valid = '0;
    data  = push_data;
    keep  = push_keep;
    last  = '0;
    user  = push_user;
    if (count >= 2 && left_in_packet <= 1) begin
      if (left_in_packet == 0) left_in_packet = 2 + $urandom_range(0, 2);
      else count = 1;
    end
    for (int i = 0; i < IN_BEATS; i++) begin
      if (i < int'(count)) begin
        beat_t beat;
        beat = next_beat();
        valid[i] = 1'b1;
        data[i]  = beat.data;
        keep[i]  = beat.keep;
        last[i]  = beat.last;
        user[i]  = beat.user;
        expected.push_back(beat);
        beats_in++;
      end
    end
    push_valid <= valid;
    push_data  <= data;
    push_keep  <= keep;
    push_last  <= last;
    push_user  <= user;
    @(posedge clk);
  endtask

  // Bursts that fill the head while the RAM is idle, then load that goes
  // through the RAM, each followed by a drain
  task automatic run_random(input int unsigned rounds);
    int tokens;
    tokens = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned heavy;
      heavy = $urandom_range(0, 2);
      repeat ($urandom_range(20, 200)) begin
        int unsigned count;
        case (heavy)
          0: count = ($urandom_range(0, 2) == 0) ? $urandom_range(2, 3) : 0;
          1: count = $urandom_range(0, 2);
          default: count = $urandom_range(1, 3);
        endcase
        // The extraction gives at most 32 / 17 beats per cycle over time
        tokens = tokens + 32;
        if (tokens > 3 * 17) tokens = 3 * 17;
        if (int'(count) * 17 > tokens) count = tokens / 17;
        if (expected.size() + count > QUEUE_BEATS - 8) count = 0;
        tokens = tokens - int'(count) * 17;
        push_cycle(count);
      end
      repeat ($urandom_range(0, 300)) push_cycle(0);
    end
    push_cycle(0);
    while (expected.size() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "decap_queue";
    cycle          = 0;
    rst_n          = 1'b0;
    push_valid     = '0;
    push_data      = '0;
    push_keep      = '0;
    push_last      = '0;
    push_user      = '0;
    left_in_packet = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_random(300);
    if (beats_out != beats_in) fail($sformatf("%0d beats out of %0d", beats_out, beats_in));
    if (full_head_single == 0) fail("the head was never full with one beat in the tail");
    $display("%0d beats through the queue, peak fill %0d beats, head full beside one tail beat %0d times",
             beats_out, fill_peak, full_head_single);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

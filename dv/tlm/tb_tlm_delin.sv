// bl_decap against the model's delineation on streams where an older false candidate confirms late
module tb_tlm_delin;
  import bl_pkg::BEAT_W;
  import bl_pkg::BEAT_BYTES;
  import bl_pkg::BEAT_ENTITIES;
  import bl_pkg::KEEP_W;
  import bl_tlm_pkg::*;

  parameter int unsigned TRIALS = 40;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;

  string test_name = "tlm_delin";
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic beat_valid = 1'b0;
  logic [BEAT_W-1:0] beat_data = '0;
  logic [BEAT_ENTITIES-1:0] beat_err = '0;
  logic egr_tvalid;
  logic [BEAT_W-1:0] egr_tdata;
  logic [KEEP_W-1:0] egr_tkeep;
  logic egr_tlast;
  logic egr_tuser;
  logic locked;
  logic evt_pkt_out;
  logic evt_pkt_err;
  logic evt_hec_err;
  logic evt_overflow;

  bl_decap dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_beat_valid  (beat_valid),
      .i_beat_data   (beat_data),
      .i_beat_err    (beat_err),
      .o_egr_tvalid  (egr_tvalid),
      .o_egr_tdata   (egr_tdata),
      .o_egr_tkeep   (egr_tkeep),
      .o_egr_tlast   (egr_tlast),
      .o_egr_tuser   (egr_tuser),
      .o_locked      (locked),
      .o_evt_pkt_out (evt_pkt_out),
      .o_evt_pkt_err (evt_pkt_err),
      .o_evt_hec_err (evt_hec_err),
      .o_evt_overflow(evt_overflow)
  );

  always #1111 clk = ~clk;

  int unsigned cycle;
  int unsigned failures;
  string first_failure;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1);
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) return;
    failures++;
    if (first_failure == "") first_failure = what;
    $error("%s", what);
  endfunction

  // Egress packets
  bl_tlm_pkt got[$];
  byte_t building[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      building.delete();
    end else if (egr_tvalid) begin
      for (int b = 0; b < int'(KEEP_W); b++) if (egr_tkeep[b]) building.push_back(egr_tdata[8*b+:8]);
      // A new object for every packet. An initializer on the declaration
      // runs once in a static block, and then every entry of got is the
      // same packet.
      if (egr_tlast) begin
        bl_tlm_pkt pkt;
        pkt = new();
        pkt.data = building;
        pkt.err = egr_tuser;
        building.delete();
        got.push_back(pkt);
      end
    end
  end

  // One stream: packet 0 starts one beat before the feed, so its header is
  // never seen. A false idle header inside its body points at the header of
  // packet `target`, and packet 1 confirms with packet 2 well before that.
  task automatic build_stream(output byte_t fed[$], output bl_tlm_pkt sent[$], output int unsigned target,
                              output longint unsigned fake_at);
    bl_tlm_encap encap = new();
    int unsigned first_length = 4 * $urandom_range(80, 500);
    int unsigned count = $urandom_range(8, 14);
    logic [31:0] fake;
    sent.delete();
    for (int unsigned i = 0; i < count; i++) begin
      bl_tlm_pkt pkt = new();
      int unsigned length = i == 0 ? first_length : $urandom_range(64, 400);
      pkt.id = i;
      for (int unsigned b = 0; b < length; b++) pkt.data.push_back(i == 0 ? 8'h00 : 8'($urandom));
      sent.push_back(pkt);
      encap.put_packet(pkt);
    end
    // a target whose header arrives in a later beat than that of packet 2
    do target = $urandom_range(3, count - 1);
    while ((encap.starts[target] + 3) / BEAT_BYTES <= (encap.starts[2] + 3) / BEAT_BYTES);
    fake_at = 4 * $urandom_range(BEAT_BYTES / 4, (HDR_BYTES + first_length) / 4 - 1);
    fake = header(1'b1, int'(encap.starts[target] - fake_at - HDR_BYTES));
    for (int b = 0; b < 4; b++) begin
      sent[0].data[fake_at-HDR_BYTES+b] = fake[31-8*b-:8];
      encap.stream[fake_at+b] = fake[31-8*b-:8];
    end
    encap.pad_idle_to(((encap.stream.size() + 2 * BEAT_BYTES + BEAT_BYTES - 1) / BEAT_BYTES) * BEAT_BYTES);
    fed.delete();
    for (int unsigned b = BEAT_BYTES; b < encap.stream.size(); b++) fed.push_back(encap.stream[b]);
  endtask

  task automatic trial(int unsigned number);
    byte_t fed[$];
    bl_tlm_pkt sent[$];
    int unsigned target;
    longint unsigned fake_at;
    bl_tlm_decap model = new();
    bl_tlm_decap stream_order = new();
    bit no_err[$];

    build_stream(fed, sent, target, fake_at);

    // model on the beats that the design takes, and a model of the byte
    // stream alone
    model.arrival_bytes = BEAT_BYTES;
    model.restart(1'b0, 0);
    stream_order.run(fed, no_err, 0, 1'b0);

    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    got.delete();
    // The beat is built in a local and driven whole. Nonblocking writes to
    // its bytes at the loop index never reached the design when it was built
    // with Verilator 5.052.
    for (int unsigned beat = 0; beat < fed.size() / BEAT_BYTES; beat++) begin
      logic [BEAT_W-1:0] data;
      @(posedge clk);
      for (int b = 0; b < int'(BEAT_BYTES); b++) begin
        data[8*b+:8] = fed[beat*BEAT_BYTES+b];
        model.push_byte(fed[beat*BEAT_BYTES+b], 1'b0);
      end
      model.process();
      beat_data  <= data;
      beat_valid <= 1'b1;
      @(posedge clk);
      beat_valid <= 1'b0;
    end
    repeat (200) @(posedge clk);

    check(model.out.size() > 0 && model.out[0].same_data(sent[2]),
          $sformatf("trial %0d: the model's first packet is not packet 2", number));
    check(stream_order.out.size() > 0 && stream_order.out[0].same_data(sent[2]),
          $sformatf("trial %0d: the byte-stream model's first packet is not packet 2", number));
    check(got.size() == model.out.size(), $sformatf("trial %0d: %0d packets out, the model has %0d (false header at %0d to packet %0d)",
                                                   number, got.size(), model.out.size(), fake_at, target));
    foreach (got[i]) begin
      if (i >= model.out.size()) break;
      check(got[i].same_data(model.out[i]) && !got[i].err,
            $sformatf("trial %0d: packet %0d out differs from the model's", number, i));
    end
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    repeat (2) @(posedge clk);
    for (int unsigned i = 0; i < TRIALS; i++) trial(i);
    if (failures == 0) $display("TEST PASSED: %s: %0d trials", test_name, TRIALS);
    else begin
      $display("TEST FAILED: %s: %0d failures, first: %s", test_name, failures, first_failure);
      $fatal(1);
    end
    $finish;
  end

endmodule

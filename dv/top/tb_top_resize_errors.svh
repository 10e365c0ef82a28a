// Resize handshake error paths under traffic, included in tb_top

  // Message types on the wire. An answer to a REQ echoes its argument, and
  // its type gives the answer.
  localparam logic [3:0] MSG_TYPE_NONE = 4'd0;
  localparam logic [3:0] MSG_TYPE_REQ = 4'd1;
  localparam logic [3:0] MSG_TYPE_SWITCH = 4'd2;
  localparam logic [3:0] MSG_TYPE_ABORT = 4'd3;
  localparam logic [3:0] MSG_TYPE_ACK = 4'd8;
  localparam logic [3:0] MSG_TYPE_NACK = 4'd9;
  localparam logic [3:0] MSG_TYPE_NACK_LOCK = 4'd10;
  localparam logic [3:0] MSG_TYPE_NACK_WINDOW = 4'd11;

  // RSZ_STATUS
  localparam logic [2:0] RESULT_IDLE = 3'd0;
  localparam logic [2:0] RESULT_BUSY = 3'd1;
  localparam logic [2:0] RESULT_DONE = 3'd2;
  localparam logic [2:0] RESULT_REFUSED = 3'd3;
  localparam logic [2:0] RESULT_NACKED = 3'd4;
  localparam logic [2:0] RESULT_TIMEOUT = 3'd5;
  localparam int unsigned RSZ_STATUS_BUSY = 4;
  localparam int unsigned RSZ_STATUS_FAR_BUSY = 5;

  // IRQ_STATUS groups
  localparam logic [31:0] IRQ_RSZ_DONE = 32'd1 << 13;
  localparam logic [31:0] IRQ_RSZ_REFUSED = 32'd1 << 14;
  localparam logic [31:0] IRQ_RSZ_NACKED = 32'd1 << 15;
  localparam logic [31:0] IRQ_RSZ_TIMEOUT = 32'd1 << 16;
  localparam logic [31:0] IRQ_RSZ_ALL = IRQ_RSZ_DONE | IRQ_RSZ_REFUSED | IRQ_RSZ_NACKED | IRQ_RSZ_TIMEOUT;
  localparam logic [31:0] IRQ_TX_FIFOS = 32'h0000_0006;       // GMP_OVF, GMP_UNF
  localparam logic [31:0] IRQ_RX_FIFOS = 32'h0000_0038;       // DEMAP_OVF, DEMAP_UNF, EGR_OVF
  localparam logic [31:0] PATH_IRQ_TX_UNDERRUN = 32'h0000_FF00;

  // -----------------------------------------------------------------------
  // Messages as each side sends them
  // -----------------------------------------------------------------------

  typedef struct {
    logic [15:0] seq;
    msg_t        req;
    msg_t        rsp;
  } sent_msg_t;

  sent_msg_t    sent_msgs[SIDES][$];
  bit           msg_tracked[SIDES];
  int unsigned  msg_word[SIDES];
  logic [127:0] msg_word0[SIDES];

  // Taken from path 0 at the transmit pins, so before the line can hit them.
  // Every test here keeps path 0 sending.
  function automatic void note_messages(int side, logic valid, logic ready, logic [127:0] word);
    oh_info_t info;
    if (valid !== 1'b1 || ready !== 1'b1) return;
    if ((!msg_tracked[side] || msg_word[side] + 1 >= FRAME_WORDS) && is_candidate(word)) begin
      msg_tracked[side] = 1'b1;
      msg_word[side] = 0;
      msg_word0[side] = word;
    end else if (msg_tracked[side]) begin
      msg_word[side]++;
      if (msg_word[side] == 1) begin
        info = parse_overhead(msg_word0[side], word);
        sent_msgs[side].push_back('{seq: info.seq, req: info.req, rsp: info.rsp});
      end
      if (msg_word[side] >= FRAME_WORDS) msg_tracked[side] = 1'b0;
    end
  endfunction

  always @(posedge clk_a) note_messages(SIDE_A, tx_valid[SIDE_A][0], tx_ready[SIDE_A][0], tx_data[SIDE_A][0]);
  always @(posedge clk_b) note_messages(SIDE_B, tx_valid[SIDE_B][0], tx_ready[SIDE_B][0], tx_data[SIDE_B][0]);

  function automatic msg_t channel(sent_msg_t entry, bit response);
    return response ? entry.rsp : entry.req;
  endfunction

  function automatic int first_msg(int side, bit response, logic [3:0] mtype);
    for (int i = 0; i < sent_msgs[side].size(); i++)
      if (channel(sent_msgs[side][i], response).mtype == mtype) return i;
    return -1;
  endfunction

  function automatic int unsigned count_msgs(int side, bit response, logic [3:0] mtype);
    int unsigned count = 0;
    for (int i = 0; i < sent_msgs[side].size(); i++)
      if (channel(sent_msgs[side][i], response).mtype == mtype) count++;
    return count;
  endfunction

  // Frames from `first` on, `frames` of them
  function automatic bit in_window(logic [15:0] seq, logic [15:0] first, int unsigned frames);
    return 16'(seq - first) < 16'(frames);
  endfunction

  function automatic int unsigned count_in_window(int side, bit response, logic [3:0] mtype, logic [15:0] first,
                                                  int unsigned frames);
    int unsigned count = 0;
    for (int i = 0; i < sent_msgs[side].size(); i++)
      if (channel(sent_msgs[side][i], response).mtype == mtype && in_window(sent_msgs[side][i].seq, first, frames))
        count++;
    return count;
  endfunction

  // -----------------------------------------------------------------------
  // Side-indexed handles
  // -----------------------------------------------------------------------

  function automatic int other_side(int side);
    return side == SIDE_A ? SIDE_B : SIDE_A;
  endfunction

  function automatic bl_tlm_scoreboard packets_from(int side);
    return side == SIDE_A ? sb_ab : sb_ba;
  endfunction

  function automatic bl_tlm_scoreboard container_of(int side);
    return side == SIDE_A ? sb_tx_ab : sb_tx_ba;
  endfunction

  function automatic logic [15:0] tx_seq_of(int side);
    return side == SIDE_A ? u_mon_ab.tx_seq[0] : u_mon_ba.tx_seq[0];
  endfunction

  task automatic wait_side_frames(int side, int unsigned frames);
    logic [15:0] start = tx_seq_of(side);
    int unsigned waited = 0;
    while (16'(tx_seq_of(side) - start) < 16'(frames)) begin
      wait_cycles(side, 1);
      if (++waited > (frames + 4) * frame_cycles) begin
        fail($sformatf("%s sends no frames", side_name(side)));
        break;
      end
    end
  endtask

  task automatic wait_until_seq(int side, logic [15:0] seq);
    int unsigned waited = 0;
    while (16'(seq - tx_seq_of(side)) < 16'h8000 && tx_seq_of(side) != seq) begin
      wait_cycles(side, 1);
      if (++waited > 200 * frame_cycles) begin
        fail($sformatf("%s never reached frame %0d", side_name(side), seq));
        break;
      end
    end
  endtask

  // -----------------------------------------------------------------------
  // Status, counters and sticky bits
  // -----------------------------------------------------------------------

  // Packets of each direction that may be lost, and the FIFO sticky bits that
  // a disturbance excuses until the next check
  bit          hurt[SIDES];
  bit          tx_excused[SIDES];
  bit          rx_excused[SIDES];
  int unsigned marks_at_start[SIDES];

  task automatic expect_rsz_status(int side, logic [2:0] result, bit busy, logic [7:0] tx_members, string what);
    logic [31:0] status;
    reg_read(side, REG_RSZ_STATUS, status);
    if (status[2:0] !== result || status[RSZ_STATUS_BUSY] !== busy || status[15:8] !== tx_members)
      fail($sformatf("%s: %s: RSZ_STATUS %h, result %0d busy %0d members %b expected", side_name(side), what,
                     status, result, busy, tx_members));
  endtask

  task automatic expect_slots_now(int side, int unsigned slots_now, string what);
    logic [31:0] data;
    reg_read(side, REG_RSZ_SLOTS, data);
    if (data[14:0] !== 15'(slots_now << 8))
      fail($sformatf("%s: %s: RSZ_SLOTS %h, %0d slots expected", side_name(side), what, data, slots_now));
  endtask

  task automatic expect_far_idle(int side, string what);
    logic [31:0] status;
    reg_read(side, REG_RSZ_STATUS, status);
    if (status[RSZ_STATUS_FAR_BUSY] !== 1'b0)
      fail($sformatf("%s: %s: RSZ_STATUS %h, FAR_BUSY still high", side_name(side), what, status));
  endtask

  task automatic expect_rsz_counters(int side, int unsigned done, int unsigned refused, int unsigned nacked,
                                     int unsigned timeout);
    expect_counter(side, CNT_RSZ_DONE, done, "RSZ_DONE");
    expect_counter(side, CNT_RSZ_REFUSED, refused, "RSZ_REFUSED");
    expect_counter(side, CNT_RSZ_NACKED, nacked, "RSZ_NACKED");
    expect_counter(side, CNT_RSZ_TIMEOUT, timeout, "RSZ_TIMEOUT");
  endtask

  // Sticky bits cleared and the four resize events enabled on the interrupt
  task automatic arm_irq(int side);
    reg_write(side, REG_IRQ_STATUS, 32'hFFFF_FFFF);
    reg_write(side, REG_PATH_IRQ_STATUS1, 32'hFFFF_FFFF);
    reg_write(side, REG_IRQ_ENABLE, IRQ_RSZ_ALL);
    wait_cycles(side, 1);
    if (irq[side] !== 1'b0) fail($sformatf("%s: interrupt up with every sticky bit cleared", side_name(side)));
  endtask

  // The resize sticky bits hold exactly `expected`, the interrupt follows
  // them, and it falls once they are cleared
  task automatic check_resize_irq(int side, logic [31:0] expected, string what);
    logic [31:0] status;
    reg_read(side, REG_IRQ_STATUS, status);
    if ((status & IRQ_RSZ_ALL) !== expected)
      fail($sformatf("%s: %s: IRQ_STATUS %h, resize events %h expected", side_name(side), what, status, expected));
    if (irq[side] !== ((status & IRQ_RSZ_ALL) != 0))
      fail($sformatf("%s: %s: interrupt %b with IRQ_STATUS %h", side_name(side), what, irq[side], status));
    reg_write(side, REG_IRQ_STATUS, IRQ_RSZ_ALL);
    wait_cycles(side, 1);
    if (irq[side] !== 1'b0) fail($sformatf("%s: %s: interrupt still up after the clear", side_name(side), what));
  endtask

  task automatic check_fifos(int side, bit tx_part, bit rx_part, string what);
    logic [31:0] status;
    reg_read(side, REG_IRQ_STATUS, status);
    if (tx_part && (status & IRQ_TX_FIFOS) != 0)
      fail($sformatf("%s: %s: IRQ_STATUS %h shows a GMP buffer overflow or underflow", side_name(side), what,
                     status));
    if (rx_part && (status & IRQ_RX_FIFOS) != 0)
      fail($sformatf("%s: %s: IRQ_STATUS %h shows a demap FIFO or egress queue overflow or underflow",
                     side_name(side), what, status));
    reg_read(side, REG_PATH_IRQ_STATUS1, status);
    if (tx_part && (status & PATH_IRQ_TX_UNDERRUN) != 0)
      fail($sformatf("%s: %s: PATH_IRQ_STATUS1 %h shows a transmit FIFO underrun", side_name(side), what, status));
  endtask

  // FIFO sticky bits since the last check, leaving out what a disturbance excused
  task automatic check_fifos_so_far(string what);
    for (int side = 0; side < SIDES; side++) begin
      check_fifos(side, !tx_excused[side], !rx_excused[side], what);
      reg_write(side, REG_IRQ_STATUS, IRQ_TX_FIFOS | IRQ_RX_FIFOS);
      reg_write(side, REG_PATH_IRQ_STATUS1, PATH_IRQ_TX_UNDERRUN);
      tx_excused[side] = 1'b0;
      rx_excused[side] = 1'b0;
    end
  endtask

  // Packets of `side` to the far egress may be lost from now on
  function automatic void hurt_direction(int side);
    packets_from(side).unprotect();
    hurt[side] = 1'b1;
    rx_excused[other_side(side)] = 1'b1;
  endfunction

  // -----------------------------------------------------------------------
  // Steps shared by the tests
  // -----------------------------------------------------------------------

  // Both bring-ups over, counters cleared with both directions quiet, and
  // the interrupt set up for the resize events
  task automatic start_quiet();
    traffic(1'b1);
    wait_ramp_done();
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    for (int side = 0; side < SIDES; side++) begin
      arm_irq(side);
      marks_at_start[side] = packets_from(side).marked;
    end
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    traffic(1'b1);
  endtask

  // Both ends must use the same timeout, and the commit keeps the target
  task automatic set_resize_timeout(int unsigned frames);
    for (int side = 0; side < SIDES; side++) begin
      reg_write(side, REG_TX_RESIZE, 32'(frames) | (32'd4 << 16));
      reg_write(side, REG_CMD, 32'd1 << CMD_COMMIT);
    end
  endtask

  // Receive paths of `side`, committed with the transmit target unchanged
  task automatic set_rx_paths(int side, logic [7:0] enabled);
    reg_write(side, REG_RX_PATHS, 32'(enabled) | (32'(deskew_fixed) << 8) | (32'(ref_member[side]) << 16));
    reg_write(side, REG_CMD, 32'd1 << CMD_COMMIT);
  endtask

  // Waits until no reconfiguration of `side` is open
  task automatic wait_outcome(int side, int unsigned timeout_cycles, string what, output logic [31:0] status);
    int unsigned waited = 0;
    forever begin
      reg_read(side, REG_RSZ_STATUS, status);
      if (!status[RSZ_STATUS_BUSY] && status[2:0] != RESULT_BUSY) break;
      if (waited > timeout_cycles) begin
        fail($sformatf("%s: %s still open after %0d cycles, RSZ_STATUS %h", side_name(side), what, waited, status));
        break;
      end
      wait_cycles(side, 64);
      waited += 66;
    end
    $display("cycle %0d: %s: %s ended, RSZ_STATUS %h", cycle, side_name(side), what, status);
  endtask

  // The outcome of `side` with the slots and members in force after it,
  // in the registers and in the JC on the line
  task automatic expect_outcome(int side, logic [2:0] result, int unsigned slots_now, logic [7:0] members_now,
                                string what);
    logic [31:0] status;
    wait_outcome(side, 200 * frame_cycles, what, status);
    expect_rsz_status(side, result, 1'b0, members_now, what);
    expect_slots_now(side, slots_now, what);
    expect_line_members(side, members_now, what);
  endtask

  task automatic expect_line_members(int side, logic [7:0] members_now, string what);
    jc_t jc;
    wait_side_frames(side, 3);
    jc = side == SIDE_A ? u_mon_ab.prev_jc : u_mon_ba.prev_jc;
    if (jc.mask !== members_now)
      fail($sformatf("%s: after %s the frames on the line carry members %b, %b expected", side_name(side), what,
                     jc.mask, members_now));
  endtask

  // Polls RSZ_SLOTS until the ramp from `from` to `to` slots is half done
  task automatic wait_mid_ramp(int side, int unsigned from, int unsigned to);
    logic [31:0] data;
    int unsigned half = (from + to) / 2;
    int unsigned waited = 0;
    forever begin
      reg_read(side, REG_RSZ_SLOTS, data);
      if (from > to ? data[14:0] <= 15'(half << 8) && data[14:0] > 15'(to << 8) :
          data[14:0] >= 15'(half << 8) && data[14:0] < 15'(to << 8))
        break;
      if (waited > 200 * frame_cycles) begin
        fail($sformatf("%s: RSZ_SLOTS %h, the ramp from %0d to %0d slots never reached its middle", side_name(side),
                       data, from, to));
        break;
      end
      wait_cycles(side, 16);
      waited += 18;
    end
    $display("cycle %0d: %s in mid-ramp at %0d/256 slots", cycle, side_name(side), data[14:0]);
  endtask

  // Clean traffic after every disturbance, with the FIFOs, the marks and
  // the counters checked
  task automatic final_phase(string what);
    int unsigned marks_before[SIDES];
    check_fifos_so_far(what);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    for (int side = 0; side < SIDES; side++) marks_before[side] = packets_from(side).marked;
    clear_counters();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
    for (int side = 0; side < SIDES; side++) begin
      check_fifos(side, 1'b1, 1'b1, {what, ", final traffic"});
      if (packets_from(side).marked != marks_before[side])
        fail($sformatf("%s: %0d packets from %s left marked in the final traffic", what,
                       packets_from(side).marked - marks_before[side], side_name(side)));
      if (!hurt[side] && packets_from(side).marked != marks_at_start[side])
        fail($sformatf("%s: %0d packets from %s left marked, none may be", what,
                       packets_from(side).marked - marks_at_start[side], side_name(side)));
    end
  endtask

  // -----------------------------------------------------------------------
  // Resets in mid-traffic
  // -----------------------------------------------------------------------

  task automatic restart_sender(int side, bit paths_enabled);
    if (side == SIDE_A) begin
      u_mon_ab.restart(paths_enabled);
      u_client_a.restart();
    end else begin
      u_mon_ba.restart(paths_enabled);
      u_client_b.restart();
    end
  endtask

  // kind is "hw" (i_rst_n), "tx" or "rx" (soft resets)
  task automatic reset_side(int side, string kind);
    bit tx = kind != "rx";
    bit rx = kind != "tx";
    traffic(1'b1);
    if (tx) begin
      hurt_direction(side);
      container_of(side).unprotect();
      tx_excused[side] = 1'b1;
    end
    if (rx) hurt_direction(other_side(side));
    $display("cycle %0d: %s reset of %s", cycle, kind, side_name(side));
    case (kind)
      "hw": begin
        if (side == SIDE_A) begin
          rst_n_a <= 1'b0;
          ctrl_a <= '0;
        end else begin
          rst_n_b <= 1'b0;
          ctrl_b <= '0;
        end
        traffic(1'b0);
        restart_sender(side, 1'b0);
        wait_cycles(side, 4);
        if (side == SIDE_A) rst_n_a <= 1'b1;
        else rst_n_b <= 1'b1;
        wait_cycles(side, 1);
      end
      "tx": begin
        write_ctrl(side, 2'b01);
        traffic(1'b0);
        restart_sender(side, 1'b1);
        wait_cycles(side, 200);
        write_ctrl(side, 2'b00);
      end
      default: begin
        write_ctrl(side, 2'b10);
        wait_cycles(side, 200);
        write_ctrl(side, 2'b00);
      end
    endcase
    $display("cycle %0d: reset of %s released", cycle, side_name(side));
    if (tx) container_of(side).protect_new();
    traffic(1'b1);
  endtask

  // -----------------------------------------------------------------------
  // Tests
  // -----------------------------------------------------------------------

  // Every message of one channel lost on every path for several frames, in
  // the REQ phase, while the far end sends ACK, or from before the first
  // SWITCH to past S. The messages repeat in every frame, so the handshake
  // goes on with the next good copy and the resize completes.
  task automatic test_lost_messages(string phase);
    int unsigned hit_frames = phase == "req" ? 8 : 12;
    int unsigned target = slots - 8;
    logic [7:0] target_members = members;
    logic [15:0] first;
    logic [15:0] switch_seq;
    logic [31:0] status;
    int index;
    int unsigned waited = 0;
    bl_tb_hit_log hits = phase == "ack" ? hits_ba : hits_ab;

    // a path removal as well, so that the far end must follow the JC at E
    // without having heard the SWITCH
    if (phase == "switch") target_members = members & ~(8'd1 << (NUM_PATHS - 1));

    start_quiet();
    set_resize_timeout(32);
    hits_ab.clear();
    hits_ba.clear();
    wait_side_frames(SIDE_A, 1);
    sent_msgs[SIDE_A].delete();
    sent_msgs[SIDE_B].delete();

    case (phase)
      "req": begin
        first = 16'(u_mon_ab.tx_seq[0] + 1);
        u_line_ab.msg_hit_req = 1'b1;
        u_line_ab.msg_hit_rsp = 1'b0;
        u_line_ab.msg_hit_frames = hit_frames;
        u_line_ab.msg_hit_seq = int'(first);
        commit_target(SIDE_A, target, target_members);
      end
      "ack": begin
        first = 16'(u_mon_ba.tx_seq[0] + 1);
        u_line_ba.msg_hit_req = 1'b0;
        u_line_ba.msg_hit_rsp = 1'b1;
        u_line_ba.msg_hit_frames = hit_frames;
        u_line_ba.msg_hit_seq = int'(first);
        commit_target(SIDE_A, target, target_members);
      end
      default: commit_target(SIDE_A, target, target_members);
    endcase

    // B holds a record from its first answer until the SWITCH
    while (first_msg(SIDE_B, 1'b1, MSG_TYPE_ACK) < 0) begin
      @(posedge clk_b);
      if (++waited > 60 * frame_cycles) begin
        fail("B never answered the request");
        break;
      end
    end
    reg_read(SIDE_B, REG_RSZ_STATUS, status);
    if (!status[RSZ_STATUS_FAR_BUSY]) fail($sformatf("B: RSZ_STATUS %h, FAR_BUSY low while it answers", status));

    if (phase == "switch") begin
      first = 16'(u_mon_ab.tx_seq[0] + 1);
      u_line_ab.msg_hit_req = 1'b1;
      u_line_ab.msg_hit_rsp = 1'b0;
      u_line_ab.msg_hit_frames = hit_frames;
      u_line_ab.msg_hit_seq = int'(first);
    end
    $display("cycle %0d: %s channel of %0d frames from %0d on lost on every path", cycle,
             phase == "ack" ? "response" : "request", hit_frames, first);

    // the far end closes its record on the first SWITCH that gets through,
    // long before it would give up
    if (phase == "switch") begin
      wait_until_seq(SIDE_A, 16'(first + hit_frames + 8));
      expect_far_idle(SIDE_B, "eight frames after the SWITCH copies got through");
    end

    wait_resize(SIDE_A, 200 * frame_cycles, target, target_members, {"resize with the ", phase, " messages lost"});
    u_line_ab.msg_hit_seq = -1;
    u_line_ba.msg_hit_seq = -1;

    // the loss hit what it was aimed at
    if (hits.total(HIT_MSG) != NUM_PATHS * hit_frames)
      fail($sformatf("the line hit %0d messages, %0d expected", hits.total(HIT_MSG), NUM_PATHS * hit_frames));
    case (phase)
      "req": begin
        index = first_msg(SIDE_A, 1'b0, MSG_TYPE_REQ);
        if (index < 0 || !in_window(sent_msgs[SIDE_A][index].seq, first, hit_frames))
          fail("the first REQ was not among the frames hit");
        if (count_in_window(SIDE_A, 1'b0, MSG_TYPE_REQ, first, hit_frames) < hit_frames - 1)
          fail($sformatf("only %0d REQ copies were hit", count_in_window(SIDE_A, 1'b0, MSG_TYPE_REQ, first,
                                                                           hit_frames)));
        if (count_msgs(SIDE_A, 1'b0, MSG_TYPE_REQ) <= count_in_window(SIDE_A, 1'b0, MSG_TYPE_REQ, first, hit_frames))
          fail("A sent no REQ after the frames hit");
      end
      "ack": begin
        index = first_msg(SIDE_B, 1'b1, MSG_TYPE_ACK);
        if (index < 0 || !in_window(sent_msgs[SIDE_B][index].seq, first, hit_frames))
          fail("the first ACK was not among the frames hit");
        if (count_in_window(SIDE_B, 1'b1, MSG_TYPE_ACK, first, hit_frames) < 3)
          fail($sformatf("only %0d ACK copies were hit", count_in_window(SIDE_B, 1'b1, MSG_TYPE_ACK, first,
                                                                           hit_frames)));
        if (count_msgs(SIDE_B, 1'b1, MSG_TYPE_ACK) <= count_in_window(SIDE_B, 1'b1, MSG_TYPE_ACK, first, hit_frames))
          fail("B sent no ACK after the frames hit");
      end
      default: begin
        index = first_msg(SIDE_A, 1'b0, MSG_TYPE_SWITCH);
        if (index < 0) begin
          fail("A sent no SWITCH");
        end else begin
          switch_seq = sent_msgs[SIDE_A][index].req.arg;
          $display("first SWITCH in frame %0d, S = %0d", sent_msgs[SIDE_A][index].seq, switch_seq);
          if (!in_window(sent_msgs[SIDE_A][index].seq, first, hit_frames) || !in_window(switch_seq, first, hit_frames))
            fail($sformatf("SWITCH from frame %0d with S = %0d, not inside the %0d frames hit from %0d",
                           sent_msgs[SIDE_A][index].seq, switch_seq, hit_frames, first));
        end
        if (count_msgs(SIDE_A, 1'b0, MSG_TYPE_SWITCH) <= count_in_window(SIDE_A, 1'b0, MSG_TYPE_SWITCH, first,
                                                                          hit_frames))
          fail("A sent no SWITCH after the frames hit");
      end
    endcase

    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);
    expect_rsz_counters(SIDE_A, 1, 0, 0, 0);
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    expect_far_idle(SIDE_A, "after the resize");
    expect_far_idle(SIDE_B, "after the resize");
    check_resize_irq(SIDE_A, IRQ_RSZ_DONE, "resize with lost messages");
    check_resize_irq(SIDE_B, '0, "far end of the resize");
    final_phase({"lost ", phase, " messages"});
  endtask

  // The far end hears nothing through the whole REQ phase, by its receive
  // soft reset or with all its receive paths disabled. A times out, aborts
  // and keeps the old size and members. A's container and all of B's
  // traffic must pass untouched, and A to B may lose packets only while B
  // cannot receive.
  task automatic test_silent_far_end(string how);
    int index;
    int unsigned requests;
    int unsigned timeout_frames = 16;
    logic [3:0] txn;

    start_quiet();
    hurt_direction(SIDE_A);
    if (how == "rx_reset") begin
      write_ctrl(SIDE_B, 2'b10);
    end else begin
      set_rx_paths(SIDE_B, 8'h00);
    end
    $display("cycle %0d: B stops receiving (%s)", cycle, how);
    wait_side_frames(SIDE_A, 2);
    sent_msgs[SIDE_A].delete();

    commit_target(SIDE_A, slots - 8, members);
    expect_outcome(SIDE_A, RESULT_TIMEOUT, slots, members, "request to a silent far end");

    // REQ in every frame until the timeout-th frame start, then ABORT with
    // the same number
    index = first_msg(SIDE_A, 1'b0, MSG_TYPE_REQ);
    requests = count_msgs(SIDE_A, 1'b0, MSG_TYPE_REQ);
    $display("A sent REQ in %0d frames", requests);
    if (requests + 1 < timeout_frames || requests > timeout_frames)
      fail($sformatf("A sent REQ in %0d frames before it timed out, timeout %0d frames", requests, timeout_frames));
    if (index >= 0) begin
      txn = sent_msgs[SIDE_A][index].req.txn;
      if (index + requests >= sent_msgs[SIDE_A].size() ||
          sent_msgs[SIDE_A][index+requests].req.mtype != MSG_TYPE_ABORT ||
          sent_msgs[SIDE_A][index+requests].req.txn != txn)
        fail($sformatf("A's request channel does not go from REQ(%0d) to ABORT(%0d)", txn, txn));
    end

    expect_rsz_counters(SIDE_A, 0, 0, 0, 1);
    check_resize_irq(SIDE_A, IRQ_RSZ_TIMEOUT, "timeout");
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);

    if (how == "rx_reset") begin
      write_ctrl(SIDE_B, 2'b00);
    end else begin
      set_rx_paths(SIDE_B, paths);
    end
    $display("cycle %0d: B receives again", cycle);
    recover("after the silent far end");
    expect_slots_now(SIDE_A, slots, "at the end");
    expect_rsz_status(SIDE_A, RESULT_TIMEOUT, 1'b0, members, "at the end");
    expect_far_idle(SIDE_B, "after the aborted request");
    expect_rsz_counters(SIDE_A, 0, 0, 0, 1);
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    check_resize_irq(SIDE_A, '0, "after the timeout");
    check_resize_irq(SIDE_B, '0, "far end of the timeout");
    final_phase({"silent far end, ", how});
  endtask

  // A path to be added that the far end has not locked, because its line
  // is lost or because the far end does not hunt it: NACK, nothing changes.
  // The path is a standby, so this costs no packet. Once it is back, the
  // same add goes through.
  task automatic test_nack_not_locked(string how);
    int unsigned added = NUM_PATHS - 1;
    logic [7:0] grown = members | (8'd1 << added);
    logic [31:0] status;
    int unsigned waited = 0;
    int index;
    int nack;
    logic [3:0] txn;

    start_quiet();
    if (how == "los") begin
      u_line_ab.los[added] = 1'b1;
      $display("cycle %0d: path %0d of A to B lost", cycle, added);
    end else begin
      set_rx_paths(SIDE_B, paths & ~(8'd1 << added));
      $display("cycle %0d: B stops hunting path %0d", cycle, added);
    end
    do begin
      wait_cycles(SIDE_B, 64);
      waited += 66;
      reg_read(SIDE_B, REG_RX_STATUS, status);
    end while (status[added] && waited < 20 * frame_cycles);
    if (status[added]) fail($sformatf("B: RX_STATUS %h, path %0d still locked", status, added));

    sent_msgs[SIDE_A].delete();
    sent_msgs[SIDE_B].delete();
    commit_target(SIDE_A, slots, grown);
    expect_outcome(SIDE_A, RESULT_NACKED, slots, members, "add of a path the far end has not locked");

    // NACK_LOCK of A's request with its argument, never an ACK or another
    // answer, then ABORT from A
    index = first_msg(SIDE_A, 1'b0, MSG_TYPE_REQ);
    nack = first_msg(SIDE_B, 1'b1, MSG_TYPE_NACK_LOCK);
    if (index < 0 || nack < 0) begin
      fail("no REQ from A or no NACK_LOCK from B on the line");
    end else begin
      txn = sent_msgs[SIDE_A][index].req.txn;
      if (sent_msgs[SIDE_A][index].req.arg !== {8'(slots), grown})
        fail($sformatf("REQ argument %h, %h expected", sent_msgs[SIDE_A][index].req.arg, {8'(slots), grown}));
      if (sent_msgs[SIDE_B][nack].rsp.txn !== txn || sent_msgs[SIDE_B][nack].rsp.arg !== {8'(slots), grown})
        fail($sformatf("B answered NACK_LOCK(%0d, %h), NACK_LOCK(%0d, %h) expected",
                       sent_msgs[SIDE_B][nack].rsp.txn, sent_msgs[SIDE_B][nack].rsp.arg, txn, {8'(slots), grown}));
      if (count_msgs(SIDE_B, 1'b1, MSG_TYPE_ACK) != 0 || count_msgs(SIDE_B, 1'b1, MSG_TYPE_NACK) != 0 ||
          count_msgs(SIDE_B, 1'b1, MSG_TYPE_NACK_WINDOW) != 0)
        fail("B sent an answer other than NACK_LOCK");
    end
    wait_side_frames(SIDE_A, 8);
    index = first_msg(SIDE_A, 1'b0, MSG_TYPE_ABORT);
    if (index < 0 || sent_msgs[SIDE_A][index].req.txn !== txn) fail("A sent no ABORT of the NACKed request");
    expect_far_idle(SIDE_B, "after the ABORT");
    expect_rsz_counters(SIDE_A, 0, 0, 1, 0);
    check_resize_irq(SIDE_A, IRQ_RSZ_NACKED, "NACK");

    // path back, locked and in the window, and the add again
    if (how == "los") u_line_ab.los[added] = 1'b0;
    else set_rx_paths(SIDE_B, paths);
    $display("cycle %0d: path %0d of A to B back", cycle, added);
    waited = 0;
    do begin
      wait_cycles(SIDE_B, 64);
      waited += 66;
      reg_read(SIDE_B, REG_RX_STATUS, status);
    end while (!(status[added] && status[8+added]) && waited < up_timeout);
    if (!(status[added] && status[8+added]))
      fail($sformatf("B: RX_STATUS %h, path %0d not back in lock and window", status, added));
    commit_target(SIDE_A, slots, grown);
    wait_resize(SIDE_A, 200 * frame_cycles, slots, grown, "add after the path came back");

    expect_rsz_counters(SIDE_A, 1, 0, 1, 0);
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    check_resize_irq(SIDE_A, IRQ_RSZ_DONE, "add after the NACK");
    check_resize_irq(SIDE_B, '0, "far end of the NACK");
    final_phase({"NACK for a path not locked, ", how});
  endtask

  // Commits while a shrink is open: one in the REQ phase, one in the ramp
  // with another slope, and one that keeps the open target, which is no
  // request. The shrink runs on at its own slope and completes.
  task automatic test_commit_busy();
    int unsigned target = slots / 2;
    logic [31:0] data;
    logic [31:0] slots_before;
    logic [15:0] seq_before;
    logic [15:0] seq_after;
    int step;

    start_quiet();
    commit_target(SIDE_A, target, members);
    expect_rsz_status(SIDE_A, RESULT_BUSY, 1'b1, members, "shrink open");

    commit_target(SIDE_A, target + 20, members);
    expect_rsz_status(SIDE_A, RESULT_REFUSED, 1'b1, members, "commit in the REQ phase");
    expect_counter(SIDE_A, CNT_RSZ_REFUSED, 1, "RSZ_REFUSED");
    reg_read(SIDE_A, REG_TX_CONT + ACTIVE_OFFSET, data);
    if (data[6:0] !== 7'(target + 20))
      fail($sformatf("A: active TX_CONT %h does not hold the refused %0d slots", data, target + 20));

    wait_mid_ramp(SIDE_A, slots, target);
    reg_write(SIDE_A, REG_TX_CONT, 32'(target + 10) | (32'd128 << 16));
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    $display("cycle %0d: A commits %0d slots at half a slot per frame in the ramp", cycle, target + 10);
    wait_cycles(SIDE_A, 8);
    expect_rsz_status(SIDE_A, RESULT_REFUSED, 1'b1, members, "commit in the ramp");
    expect_counter(SIDE_A, CNT_RSZ_REFUSED, 2, "RSZ_REFUSED");

    // one slot per frame still, within a step for the frame count taken at the pins
    reg_read(SIDE_A, REG_RSZ_SLOTS, slots_before);
    seq_before = u_mon_ab.tx_seq[0];
    wait_side_frames(SIDE_A, 8);
    reg_read(SIDE_A, REG_RSZ_SLOTS, data);
    seq_after = u_mon_ab.tx_seq[0];
    step = int'(slots_before[14:0]) - int'(data[14:0]) - 256 * int'(16'(seq_after - seq_before));
    if (step > 256 || step < -256)
      fail($sformatf("A: RSZ_SLOTS went from %h to %h over %0d frames, the slope changed", slots_before, data,
                     16'(seq_after - seq_before)));

    commit_target(SIDE_A, target, members);
    expect_counter(SIDE_A, CNT_RSZ_REFUSED, 2, "RSZ_REFUSED after a commit of the open target");
    reg_read(SIDE_A, REG_RSZ_STATUS, data);
    if (!data[RSZ_STATUS_BUSY]) fail($sformatf("A: RSZ_STATUS %h, the shrink is no longer open", data));

    wait_resize(SIDE_A, 200 * frame_cycles, target, members, "shrink with refused commits");
    expect_rsz_counters(SIDE_A, 1, 2, 0, 0);
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    check_resize_irq(SIDE_A, IRQ_RSZ_DONE | IRQ_RSZ_REFUSED, "refused commits");
    check_resize_irq(SIDE_B, '0, "far end of the refused commits");
    final_phase("commits while a shrink is open");
  endtask

  // Both ends resize at once, twice. The first round shrinks both, and A
  // also removes a path. The second grows A back onto it while B shrinks
  // again and removes the same path from its own direction.
  task automatic test_both_ends();
    logic [7:0] fewer = members & ~(8'd1 << (NUM_PATHS - 1));

    start_quiet();
    fork
      commit_target(SIDE_A, slots - 16, fewer);
      commit_target(SIDE_B, slots - 8, members);
    join
    fork
      expect_outcome(SIDE_A, RESULT_DONE, slots - 16, fewer, "first resize of A");
      expect_outcome(SIDE_B, RESULT_DONE, slots - 8, members, "first resize of B");
    join
    run_packets(packets_per_phase / 4, 200 * packets_per_phase + 100000);

    fork
      commit_target(SIDE_A, slots, members);
      commit_target(SIDE_B, slots - 16, fewer);
    join
    fork
      expect_outcome(SIDE_A, RESULT_DONE, slots, members, "second resize of A");
      expect_outcome(SIDE_B, RESULT_DONE, slots - 16, fewer, "second resize of B");
    join

    for (int side = 0; side < SIDES; side++) begin
      expect_rsz_counters(side, 2, 0, 0, 0);
      expect_far_idle(side, "after both resizes");
      check_resize_irq(side, IRQ_RSZ_DONE, "both ends");
    end
    final_phase("both ends at once");
  endtask

  // A reset of either end while A ramps down from `slots` to half of it.
  // What is promised for the resize state and the traffic:
  //  - A transmit or hardware reset of A drops the open reconfiguration:
  //    RESULT is IDLE, nothing is open, the container is at zero slots with
  //    no members, and the request channel sends NONE. The next commit is a
  //    bring-up, which ends in DONE without an event. A hardware reset also
  //    clears the counters. After a transmit reset, a commit that would
  //    open a request is refused with BUSY low for 2 x resize_timeout + 16
  //    frames, and goes through the handshake after that.
  //  - Every other reset leaves A's requester alone. The ramp needs no more
  //    messages, so it runs to its target and ends in DONE.
  //  - Packets through a reset datapath may be lost. Every other packet
  //    must pass, A's container included unless A's transmit side was reset.
  task automatic test_reset_mid_ramp(int side, string kind);
    int unsigned target = slots / 2;
    int unsigned hold_off = 2 * 16 + 16;
    bit requester_reset = side == SIDE_A && kind != "rx";

    start_quiet();
    commit_target(SIDE_A, target, members);
    wait_mid_ramp(SIDE_A, slots, target);
    reset_side(side, kind);
    sent_msgs[SIDE_A].delete();

    if (kind != "rx") begin
      expect_rsz_status(side, RESULT_IDLE, 1'b0, 8'h00, "after the reset");
      expect_slots_now(side, 0, "after the reset");
      if (kind == "hw") begin
        expect_rsz_counters(side, 0, 0, 0, 0);
        configure(side);
        arm_irq(side);
      end else if (side == SIDE_B) begin
        reg_write(SIDE_B, REG_CMD, 32'd1 << CMD_COMMIT);
      end
    end

    if (!requester_reset) begin
      wait_resize(SIDE_A, 200 * frame_cycles, target, members, "ramp across the reset");
      expect_rsz_counters(SIDE_A, 1, 0, 0, 0);
    end else if (kind == "tx") begin
      // bring-up small enough to end inside the hold-off
      commit_target(SIDE_A, 16, members);
      expect_outcome(SIDE_A, RESULT_DONE, 16, members, "bring-up after the reset");
      if (u_mon_ab.tx_seq[0] + 6 > hold_off)
        fail($sformatf("A at frame %0d after the reset, too late to commit inside the hold-off", u_mon_ab.tx_seq[0]));
      commit_target(SIDE_A, 24, members);
      expect_rsz_status(SIDE_A, RESULT_REFUSED, 1'b0, members, "commit in the hold-off");
      expect_slots_now(SIDE_A, 16, "after the commit in the hold-off");
      wait_until_seq(SIDE_A, 16'(hold_off + 8));
      if (first_msg(SIDE_A, 1'b0, MSG_TYPE_NONE) != 0 ||
          count_msgs(SIDE_A, 1'b0, MSG_TYPE_NONE) != sent_msgs[SIDE_A].size())
        fail("A's request channel carried more than NONE since the reset");
      commit_target(SIDE_A, slots, members);
      wait_resize(SIDE_A, 200 * frame_cycles, slots, members, "resize after the hold-off");
      expect_rsz_counters(SIDE_A, 1, 1, 0, 0);
    end else begin
      expect_outcome(SIDE_A, RESULT_DONE, slots, members, "bring-up after the reset");
      if (count_msgs(SIDE_A, 1'b0, MSG_TYPE_NONE) != sent_msgs[SIDE_A].size())
        fail("A's request channel carried more than NONE in the bring-up");
      expect_rsz_counters(SIDE_A, 0, 0, 0, 0);
    end

    if (side == SIDE_B && kind != "rx")
      expect_outcome(SIDE_B, RESULT_DONE, slots, members, "bring-up of B after the reset");

    recover($sformatf("after the %s reset of %s", kind, side_name(side)));
    for (int s = 0; s < SIDES; s++) expect_far_idle(s, "after the reset");
    expect_rsz_counters(SIDE_B, 0, 0, 0, 0);
    if (!requester_reset) check_resize_irq(SIDE_A, IRQ_RSZ_DONE, "ramp across the reset");
    else if (kind == "tx") check_resize_irq(SIDE_A, IRQ_RSZ_DONE | IRQ_RSZ_REFUSED, "after the hold-off");
    else check_resize_irq(SIDE_A, '0, "bring-up after the reset");
    check_resize_irq(SIDE_B, '0, "far end of the ramp");
    final_phase($sformatf("%s reset of %s in mid-ramp", kind, side_name(side)));
  endtask

  // -----------------------------------------------------------------------
  // Hooks
  // -----------------------------------------------------------------------

  task automatic setup_resize_errors(string name);
    case (name)
      "top_rsz_nack_not_locked", "top_rsz_nack_not_hunted": begin
        members = ALL_PATHS & ~(8'd1 << (NUM_PATHS - 1));
        if (slots > 60) slots = 60;
      end
      default: ;
    endcase
  endtask

  task automatic run_resize_errors(string name, output bit handled);
    string phase;
    int side;
    handled = 1'b1;
    side = SIDE_A;
    case (name)
      "top_rsz_lost_req", "top_rsz_lost_ack", "top_rsz_lost_switch": begin
        phase = name.substr(13, name.len() - 1);
        test_lost_messages(phase);
      end
      "top_rsz_timeout_rx_reset", "top_rsz_timeout_rx_off": begin
        phase = name.substr(16, name.len() - 1);
        test_silent_far_end(phase);
      end
      "top_rsz_nack_not_locked", "top_rsz_nack_not_hunted": begin
        phase = name == "top_rsz_nack_not_locked" ? "los" : "not_hunted";
        test_nack_not_locked(phase);
      end
      "top_rsz_commit_busy": test_commit_busy();
      "top_rsz_both_ends": test_both_ends();
      "top_rsz_reset_hw_a", "top_rsz_reset_tx_a", "top_rsz_reset_rx_a",
      "top_rsz_reset_hw_b", "top_rsz_reset_tx_b", "top_rsz_reset_rx_b": begin
        phase = name.substr(14, 15);
        if (name.getc(17) == "b") side = SIDE_B;
        test_reset_mid_ramp(side, phase);
      end
      default: handled = 1'b0;
    endcase
  endtask

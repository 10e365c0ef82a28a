// Unit testbench of bl_encap_pace: client model, NCO model and container decoder
module tb_bl_encap_pace;
  import bl_pkg::*;

  parameter int unsigned MAX_SLOTS = 80;

  localparam longint MODULUS_Q = longint'(NCO_MODULUS) << SLOT_FRAC_W;
  localparam int MAX_LEN = 9216;
  localparam int MIN_LEN = 64;
  localparam int GRACE_CYCLES = 32;
  localparam int READ_WINDOW = 1024;
  localparam int READ_WINDOW_ROWS = 511;
  localparam int READER_BEATS = 6;

  typedef enum int {
    GOOD,
    SHORT,
    LONG,
    HOLE_MID,
    HOLE_LAST,
    EMPTY_LAST
  } kind_e;

  typedef enum int {
    LEN_UNIFORM,
    LEN_MIXED,
    LEN_SMALL,
    LEN_JUMBO,
    LEN_SWEEP,
    LEN_BIMODAL,
    LEN_MIN,
    LEN_FIXED
  } len_mode_e;

  class packet;
    byte unsigned data   [];
    kind_e        kind;
    longint       t_done;
  endclass

  // DUT
  logic                 clk;
  logic                 rst_n;
  logic                 ing_tvalid;
  logic                 ing_tready;
  logic [   BEAT_W-1:0] ing_tdata;
  logic [   KEEP_W-1:0] ing_tkeep;
  logic                 ing_tlast;
  logic [SLOTS_Q_W-1:0] slots_q;
  logic                 cont_valid;
  logic [   BEAT_W-1:0] cont_data;
  logic [    NCO_W-1:0] nco_phase;
  logic                 evt_pkt_in;
  logic                 evt_pkt_drop;

  bl_encap_pace #(
      .MAX_SLOTS(MAX_SLOTS)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ing_tvalid  (ing_tvalid),
      .o_ing_tready  (ing_tready),
      .i_ing_tdata   (ing_tdata),
      .i_ing_tkeep   (ing_tkeep),
      .i_ing_tlast   (ing_tlast),
      .i_slots_q     (slots_q),
      .o_cont_valid  (cont_valid),
      .o_cont_data   (cont_data),
      .o_nco_phase   (nco_phase),
      .o_evt_pkt_in  (evt_pkt_in),
      .o_evt_pkt_drop(evt_pkt_drop)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Test settings
  string     test_name;
  string     test_label;
  int        num_pkts;
  int        slots_int;
  len_mode_e len_mode;
  int        bad_pct;
  int        beat_gap_pct;
  int        pkt_gap_max;
  int        sparse_gap_min;
  bit        ramp;
  int        resets;
  int        reset_cycles;    // cycles of each reset, random from 1 to 7 when 0
  int        withdraw_pct;    // chance of dropping valid for a cycle while a beat waits
  bit        check_dr1;
  bit        check_readlimit;
  bit        check_rates;
  longint    max_cycles;
  longint    run_cycles;

  // State shared between processes
  longint    cycle;
  packet     expected             [$];
  int        sweep_len;
  int        fixed_len;
  int        fails;
  string     first_fail;
  bit        sending_done;
  int        reset_epoch;
  longint    reset_end_cycle;
  bit        first_cycle_transfer;
  int        withdrawn;
  bit        reset_falls;     // set half a cycle before the edge that starts a reset
  bit        setup_done;
  bit        resets_done;

  // Counters
  int        good_sent;
  int        bad_sent;
  int        evt_in_count;
  int        evt_drop_count;
  int        pkts_out;
  longint    pkt_bytes_out;
  int        idle_units;
  int        idle_wait_total;
  int        idle_wait_after_big;
  longint    cont_beats;
  longint    min_hdr_gap;
  int        max_rows_window;
  int        max_pops_window;

  task automatic fail(input string msg);
    fails++;
    if (fails == 1) first_fail = msg;
    if (fails <= 10) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // Reference CRC-16-CCITT written out bit by bit
  function automatic logic [15:0] ref_crc16(input logic [15:0] value);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 15; i >= 0; i--) begin
      if (crc[15] ^ value[i]) crc = (crc << 1) ^ 16'h1021;
      else crc = crc << 1;
    end
    return crc;
  endfunction

  function automatic int pick_len();
    int r;
    case (len_mode)
      LEN_UNIFORM: return MIN_LEN + int'($urandom_range(MAX_LEN - MIN_LEN));
      LEN_SMALL:   return MIN_LEN + int'($urandom_range(400));
      LEN_JUMBO:   return MAX_LEN;
      LEN_MIN:     return MIN_LEN;
      LEN_FIXED:   return fixed_len;
      LEN_BIMODAL: return ($urandom_range(1) == 0) ? MIN_LEN : MAX_LEN;
      LEN_SWEEP: begin
        sweep_len = (sweep_len >= 900) ? MIN_LEN : sweep_len + 1;
        return sweep_len;
      end
      default: begin
        r = int'($urandom_range(99));
        if (r < 40) return MIN_LEN + int'($urandom_range(200));
        if (r < 60) return 124 + int'($urandom_range(8)) + 128 * int'($urandom_range(8));
        if (r < 85) return MIN_LEN + int'($urandom_range(2000));
        if (r < 95) return MIN_LEN + int'($urandom_range(MAX_LEN - MIN_LEN));
        return MAX_LEN - int'($urandom_range(3));
      end
    endcase
  endfunction

  function automatic packet make_packet();
    packet p;
    int    len;
    p = new();
    p.kind = GOOD;
    if (int'($urandom_range(99)) < bad_pct) p.kind = kind_e'(1 + $urandom_range(4));
    case (p.kind)
      SHORT:      len = 1 + int'($urandom_range(MIN_LEN - 2));
      LONG:       len = MAX_LEN + 1 + int'($urandom_range(400));
      HOLE_MID:   len = 129 + int'($urandom_range(3000));
      HOLE_LAST:  len = MIN_LEN + int'($urandom_range(1000));
      EMPTY_LAST: len = 128 * (1 + int'($urandom_range(10)));
      default:    len = pick_len();
    endcase
    p.data = new[len];
    for (int i = 0; i < len; i++) p.data[i] = 8'($urandom);
    return p;
  endfunction

  function automatic bit beat_gap();
    return int'($urandom_range(99)) < beat_gap_pct;
  endfunction

  // Client: one packet, beat by beat, holding each beat until it is taken
  task automatic send_packet(input packet p, output bit aborted);
    int                nbeats;
    int                len;
    int                hole_beat;
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    bit                last;
    int                epoch;
    len    = p.data.size();
    nbeats = (len + 127) / 128;
    if (p.kind == EMPTY_LAST) nbeats++;
    hole_beat = (p.kind == HOLE_MID) ? int'($urandom_range(nbeats - 2)) : nbeats - 1;
    epoch = reset_epoch;
    aborted = 1'b0;
    for (int b = 0; b < nbeats; b++) begin
      last = (b == nbeats - 1);
      for (int i = 0; i < 128; i++) begin
        data[8*i+:8] = (128 * b + i < len) ? p.data[128*b+i] : 8'($urandom);
        keep[i]      = (128 * b + i < len);
      end
      if (p.kind == HOLE_MID && b == hole_beat) keep[$urandom_range(127)] = 1'b0;
      if (p.kind == HOLE_LAST && last) begin
        if (keep[0] && $urandom_range(1) == 0) keep[0] = 1'b0;
        else keep[127] = 1'b1;
        if (&keep) keep[$urandom_range(126)] = 1'b0;
      end
      if (p.kind == EMPTY_LAST && last) keep = '0;
      while (beat_gap()) begin
        ing_tvalid <= 1'b0;
        @(posedge clk);
        if (reset_epoch != epoch) begin
          aborted = 1'b1;
          return;
        end
      end
      ing_tvalid <= 1'b1;
      ing_tdata  <= data;
      ing_tkeep  <= keep;
      ing_tlast  <= last;
      forever begin
        @(posedge clk);
        if (reset_epoch != epoch) begin
          aborted = 1'b1;
          return;
        end
        // A client that takes back beats drops valid in the cycle that the reset falls
        if (reset_falls && withdraw_pct > 0) begin
          ing_tvalid <= 1'b0;
          @(posedge clk);
          aborted = 1'b1;
          return;
        end
        if (ing_tvalid && ing_tready) break;

        // The interface lets a client take back a beat that is not taken yet
        if (!ing_tready && withdraw_pct > 0 && int'($urandom_range(99)) < withdraw_pct) begin
          withdrawn++;
          ing_tvalid <= 1'b0;
          ing_tdata  <= {32{$urandom}};
          ing_tlast  <= 1'($urandom);
          @(posedge clk);
          if (reset_epoch != epoch) begin
            aborted = 1'b1;
            return;
          end
          ing_tvalid <= 1'b1;
          ing_tdata  <= data;
          ing_tlast  <= last;
        end
      end
      if (cycle == reset_end_cycle && b == 0) first_cycle_transfer = 1'b1;
    end
    p.t_done = cycle;
  endtask

  // Client process
  initial begin : client
    packet p;
    bit    aborted;
    int    gap;
    ing_tvalid = 1'b0;
    ing_tdata  = '0;
    ing_tkeep  = '0;
    ing_tlast  = 1'b0;
    wait (rst_n === 1'b1);
    @(posedge clk);
    for (int n = 0; n < num_pkts; n++) begin
      p = make_packet();
      send_packet(p, aborted);
      if (aborted) begin
        // Present the next packet while in reset so that it is offered in the
        // first cycle after the reset ends.
        continue;
      end
      if (p.kind == GOOD) begin
        good_sent++;
        expected.push_back(p);
      end else begin
        bad_sent++;
      end
      gap = 0;
      if (sparse_gap_min > 0) gap = sparse_gap_min + int'($urandom_range(sparse_gap_min));
      else if (pkt_gap_max > 0) gap = int'($urandom_range(pkt_gap_max));
      if (gap > 0) ing_tvalid <= 1'b0;
      repeat (gap) @(posedge clk);
    end
    ing_tvalid <= 1'b0;
    sending_done = 1'b1;
  end

  // Clock count, reset and slot profile
  initial begin : control
    longint reset_at;
    cycle           = 0;
    rst_n           = 1'b0;
    reset_end_cycle = -1;
    wait (setup_done);
    slots_q = SLOTS_Q_W'(slots_int) << SLOT_FRAC_W;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (resets > 0) begin
      for (int r = 0; r < resets; r++) begin
        reset_at = 500 + longint'($urandom_range(1500));
        repeat (reset_at) @(posedge clk);

        // The flag is set and cleared between edges so that the client sees
        // it at the same edge in either order of the two processes
        if (withdraw_pct > 0) begin
          @(negedge clk);
          reset_falls = 1'b1;
          @(posedge clk);
        end
        rst_n <= 1'b0;
        reset_epoch++;
        if (withdraw_pct > 0) begin
          @(negedge clk);
          reset_falls = 1'b0;
        end
        repeat (reset_cycles > 0 ? reset_cycles + r : 1 + $urandom_range(6)) @(posedge clk);
        rst_n <= 1'b1;
        reset_end_cycle = cycle + 1;
      end
    end
    resets_done = 1'b1;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Slot ramp: steps of a fraction of a slot at a steady cadence, as the
  // resize ramp gives them at frame starts
  initial begin : slot_ramp
    int step_q;
    int target_q;
    int now_q;
    int targets  [4];
    wait (setup_done);
    if (ramp) begin
      targets = '{
          80 << SLOT_FRAC_W,
          8 << SLOT_FRAC_W,
          MAX_SLOTS << SLOT_FRAC_W,
          (23 << SLOT_FRAC_W) + 77
      };
      now_q = 0;
      wait (rst_n === 1'b1);
      foreach (targets[t]) begin
        target_q = targets[t] > (MAX_SLOTS << SLOT_FRAC_W) ? MAX_SLOTS << SLOT_FRAC_W : targets[t];
        step_q   = 1 + int'($urandom_range(300));
        while (now_q != target_q) begin
          repeat (200 + $urandom_range(400)) @(posedge clk);
          if (now_q < target_q) now_q = (now_q + step_q > target_q) ? target_q : now_q + step_q;
          else now_q = (now_q - step_q < target_q) ? target_q : now_q - step_q;
          slots_q <= SLOTS_Q_W'(now_q);
        end
      end
    end
  end

  // Reset checks and counter restart
  always @(posedge clk) begin
    if (!rst_n) begin
      if (ing_tready) fail("tready high while in reset");
      expected.delete();
      evt_in_count   <= 0;
      evt_drop_count <= 0;
      good_sent = 0;
      bad_sent  = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_pkt_in) evt_in_count <= evt_in_count + 1;
      if (evt_pkt_drop) evt_drop_count <= evt_drop_count + 1;
    end
  end

  // NCO model: phase(t) = phase(t-1) + 25 x slots(t-2), one beat per wrap.
  // The NCO may wait a few cycles after reset before it starts.
  logic   [SLOTS_Q_W-1:0] slots_d1;
  logic   [SLOTS_Q_W-1:0] slots_d2;
  longint                 model_phase;
  bit                     nco_started;
  longint                 since_reset;

  always @(posedge clk) begin
    longint next_phase;
    bit     wrap;
    slots_d2 <= slots_d1;
    slots_d1 <= slots_q;
    if (!rst_n) begin
      nco_started = 1'b0;
      model_phase = 0;
      since_reset = 0;
    end else begin
      since_reset++;
      if (!nco_started) begin
        if (nco_phase != '0 || cont_valid) nco_started = 1'b1;
        else if (since_reset > 24 && slots_d2 != '0) fail("NCO did not start after reset");
      end
      if (nco_started) begin
        next_phase = model_phase + 25 * longint'(slots_d2);
        wrap = (next_phase >= MODULUS_Q);
        if (wrap) next_phase -= MODULUS_Q;
        if (longint'(nco_phase) != next_phase)
          fail($sformatf("NCO phase %0d, expected %0d", nco_phase, next_phase));
        if (cont_valid != wrap)
          fail($sformatf("container valid %0b at a wrap of %0b", cont_valid, wrap));
        model_phase = longint'(nco_phase);
      end
    end
  end

  // Container decoder, written from the encapsulation rules
  typedef enum int {
    D_HDR,
    D_PKT,
    D_IDLE
  } dstate_e;

  dstate_e dstate;
  int      dleft;
  int      doffset;
  packet   dpkt;
  longint  dpos;
  longint  hdr_pos  [$];
  int      prev_len;

  task automatic decode_word(input logic [31:0] word, input longint now);
    logic [ 7:0] b         [4];
    logic [15:0] len_field;
    logic [15:0] hec;
    int          len;
    for (int i = 0; i < 4; i++) b[i] = word[8*i+:8];
    case (dstate)
      D_HDR: begin
        len_field = {b[0], b[1]};
        hec       = {b[2], b[3]};
        if (hec != ref_crc16(len_field)) begin
          fail($sformatf("header check wrong at byte %0d: %04h for %04h", dpos, hec, len_field));
          return;
        end
        if (len_field[14]) fail("reserved header bit set");
        len = int'(len_field[13:0]);
        if (hdr_pos.size() > 0) begin
          if (dpos - hdr_pos[$] < min_hdr_gap) min_hdr_gap = dpos - hdr_pos[$];
          if (dpos - hdr_pos[$] < 68) fail($sformatf("headers %0d bytes apart", dpos - hdr_pos[$]));
        end
        if (hdr_pos.size() > 1 && dpos - hdr_pos[$-1] < 128) fail("three headers within 128 bytes");
        hdr_pos.push_back(dpos);
        if (hdr_pos.size() > 4) void'(hdr_pos.pop_front());
        if (len_field[15]) begin
          if (len < 64 || len % 4 != 0) fail($sformatf("idle fill of %0d bytes", len));
          idle_units++;
          if (expected.size() > 0 && expected[0].t_done + GRACE_CYCLES <= now) begin
            idle_wait_total++;
            if (prev_len == MAX_LEN) idle_wait_after_big++;
          end
          dstate = D_IDLE;
          dleft  = len / 4;
          if (dleft == 0) dstate = D_HDR;
        end else begin
          if (len < MIN_LEN || len > MAX_LEN) fail($sformatf("packet length %0d", len));
          if (expected.size() == 0) begin
            fail($sformatf("packet of %0d bytes that was never sent", len));
            dstate = D_IDLE;
            dleft  = (len + 3) / 4;
          end else begin
            dpkt = expected.pop_front();
            if (dpkt.data.size() != len)
              fail($sformatf("packet length %0d, expected %0d", len, dpkt.data.size()));
            dstate  = D_PKT;
            doffset = 0;
            dleft   = len;
          end
          prev_len = len;
        end
      end
      D_PKT: begin
        for (int i = 0; i < 4; i++) begin
          if (doffset + i < dleft) begin
            if (b[i] != dpkt.data[doffset+i])
              fail($sformatf(
                   "packet byte %0d is %02h, expected %02h", doffset + i, b[i], dpkt.data[doffset+i]
                   ));
          end else if (b[i] != 8'h00) begin
            fail("padding byte not zero");
          end
        end
        doffset += 4;
        if (doffset >= dleft) begin
          pkts_out++;
          pkt_bytes_out += dleft;
          dstate = D_HDR;
        end
      end
      default: begin
        if (word != '0) fail("idle fill not zero");
        dleft--;
        if (dleft == 0) dstate = D_HDR;
      end
    endcase
    dpos += 4;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      dstate = D_HDR;
      dpos   = 0;
      hdr_pos.delete();
    end else if (cont_valid) begin
      cont_beats++;
      for (int w = 0; w < 32; w++) decode_word(cont_data[32*w+:32], cycle);
    end
  end

  // Packet RAM read rate over every window of 1,024 cycles
  bit row_read_hist  [READ_WINDOW];
  bit beat_pop_hist  [READ_WINDOW];
  int rows_in_window;
  int pops_in_window;
  int hist_idx;

  always @(posedge clk) begin
    bit row_read;
    bit beat_pop;
    if (check_readlimit && rst_n) begin
      row_read = dut.u_pkt_ram.u_ram.i_en && !dut.u_pkt_ram.u_ram.i_we;
      beat_pop = dut.beat_pop;
      rows_in_window += int'(row_read) - int'(row_read_hist[hist_idx]);
      pops_in_window += int'(beat_pop) - int'(beat_pop_hist[hist_idx]);
      row_read_hist[hist_idx] = row_read;
      beat_pop_hist[hist_idx] = beat_pop;
      hist_idx = (hist_idx + 1) % READ_WINDOW;
      if (rows_in_window > max_rows_window) max_rows_window = rows_in_window;
      if (pops_in_window > max_pops_window) max_pops_window = pops_in_window;
      if (rows_in_window > READ_WINDOW_ROWS)
        fail($sformatf("%0d row reads in 1,024 cycles", rows_in_window));
      if (pops_in_window > 2 * READ_WINDOW_ROWS + READER_BEATS)
        fail($sformatf("%0d stored beats in 1,024 cycles", pops_in_window));
    end
  end

  // Settings per test
  initial begin : setup
    if (!$value$plusargs("test=%s", test_name)) test_name = "encap_smoke";
    if (!$value$plusargs("name=%s", test_label)) test_label = test_name;
    num_pkts        = 200;
    slots_int       = 40;
    len_mode        = LEN_MIXED;
    bad_pct         = 0;
    beat_gap_pct    = 10;
    pkt_gap_max     = 8;
    sparse_gap_min  = 0;
    ramp            = 1'b0;
    resets          = 0;
    reset_cycles    = 0;
    withdraw_pct    = 0;
    check_dr1       = 1'b0;
    check_readlimit = 1'b0;
    max_cycles      = 400000;
    run_cycles      = 0;
    sweep_len       = MIN_LEN - 1;
    min_hdr_gap     = 1 << 30;
    case (test_name)
      "encap_random": begin
        num_pkts = 400;
        slots_int = 80;
        bad_pct = 10;
        max_cycles = 600000;
      end
      "encap_uniform": begin
        num_pkts = 150;
        slots_int = 61;
        len_mode = LEN_UNIFORM;
        bad_pct = 5;
        beat_gap_pct = 30;
        max_cycles = 600000;
      end
      "encap_slots1": begin
        num_pkts = 30;
        slots_int = 1;
        len_mode = LEN_SMALL;
        bad_pct = 20;
        max_cycles = 900000;
      end
      "encap_maxslots": begin
        num_pkts = 60;
        slots_int = MAX_SLOTS;
        len_mode = LEN_SMALL;
        bad_pct = 10;
        max_cycles = 900000;
      end
      "encap_ramp": begin
        num_pkts = 700;
        slots_int = 0;
        ramp = 1'b1;
        bad_pct = 5;
        beat_gap_pct = 0;
        pkt_gap_max = 0;
        max_cycles = 900000;
      end
      "encap_bad": begin
        num_pkts = 300;
        slots_int = 80;
        bad_pct = 50;
        beat_gap_pct = 5;
      end
      "encap_sweep": begin
        num_pkts = 900 - MIN_LEN + 1;
        slots_int = 80;
        len_mode = LEN_SWEEP;
        beat_gap_pct = 0;
        pkt_gap_max = 0;
      end
      "encap_reset": begin
        num_pkts = 1500;
        slots_int = 80;
        bad_pct = 10;
        resets = 3;
        beat_gap_pct = 0;
        pkt_gap_max = 2;
      end
      "encap_withdraw": begin
        num_pkts = 1500;
        slots_int = 8;
        bad_pct = 10;
        resets = 3;
        reset_cycles = 1;
        withdraw_pct = 30;
        beat_gap_pct = 0;
        pkt_gap_max = 2;
        max_cycles = 3000000;
      end
      "encap_dr1_80slots": begin
        num_pkts = 1 << 30;
        slots_int = 80;
        len_mode = LEN_JUMBO;
        beat_gap_pct = 0;
        pkt_gap_max = 0;
        check_dr1 = 1'b1;
        max_cycles = 900000;
      end
      "encap_dr2_idle": begin
        num_pkts = 120;
        slots_int = 80;
        len_mode = LEN_SMALL;
        sparse_gap_min = 300;
        beat_gap_pct = 20;
      end
      "encap_r2_1_readlimit": begin
        num_pkts = 1 << 30;
        slots_int = 80;
        len_mode = LEN_MIN;
        beat_gap_pct = 0;
        pkt_gap_max = 0;
        check_readlimit = 1'b1;
        run_cycles = 100000;
      end
      "encap_rate_sizes": begin
        num_pkts = 1 << 30;
        slots_int = 80;
        len_mode = LEN_FIXED;
        fixed_len = MIN_LEN;
        beat_gap_pct = 0;
        pkt_gap_max = 0;
        check_rates = 1'b1;
      end
      "encap_smoke": ;
      default: begin
        $display("TEST FAILED: %s: unknown test", test_name);
        $fatal(1);
      end
    endcase
    setup_done = 1'b1;
  end

  // Phases of the DR-1 test, measured on the container
  longint phase_start;
  int     phase_pkts0;
  longint phase_bytes0;
  longint phase_beats0;

  task automatic measure_start();
    phase_start  = cycle;
    phase_pkts0  = pkts_out;
    phase_bytes0 = pkt_bytes_out;
    phase_beats0 = cont_beats;
  endtask

  task automatic measure_report(input string label, output real pkts_per_cycle, output real fill);
    longint span;
    span = cycle - phase_start;
    pkts_per_cycle = real'(pkts_out - phase_pkts0) / real'(span);
    fill = real'(pkt_bytes_out - phase_bytes0 + 4 * (pkts_out - phase_pkts0)) /
        (128.0 * real'(cont_beats - phase_beats0));
    $display("%s: %0d cycles, %0d packets, %.4f packets per cycle, container %.2f%% packet units",
             label, span, pkts_out - phase_pkts0, pkts_per_cycle, 100.0 * fill);
  endtask

  // Packet rate for back-to-back packets of one length at 80 slots. The
  // expected rate is the lowest of the packet RAM read limit of 1,022 stored
  // beats per 1,024 cycles, the client's one beat per cycle and the
  // container's 111.1 bytes per cycle.
  int rate_lengths[] = '{
      64,
      100,
      104,
      108,
      124,
      128,
      129,
      200,
      216,
      220,
      256,
      300,
      330,
      440,
      444,
      552,
      556,
      660,
      700,
      772,
      776,
      900,
      1500,
      4000,
      9216
  };

  task automatic measure_rates();
    real rate;
    real fill;
    real expected;
    real container_rate;
    int  beats;
    int  padded;
    foreach (rate_lengths[i]) begin
      fixed_len = rate_lengths[i];
      wait (prev_len == fixed_len);
      repeat (300) @(posedge clk);
      measure_start();
      repeat (4000) @(posedge clk);
      beats          = (fixed_len + 127) / 128;
      padded         = 4 + 4 * ((fixed_len + 3) / 4);
      container_rate = 80.0 * 25.0 / 288.0 * 16.0 / real'(padded);
      expected       = 1022.0 / 1024.0 / real'(beats);
      if (container_rate < expected) expected = container_rate;
      measure_report($sformatf("%0d bytes (expected %.4f)", fixed_len, expected), rate, fill);
      if (rate < 0.99 * expected || rate > 1.01 * expected)
        fail($sformatf(
             "%0d-byte packets at %.4f per cycle, expected %.4f", fixed_len, rate, expected));
    end
  endtask

  // Main sequence
  initial begin : main
    real rate;
    real fill;
    fails = 0;
    wait (rst_n === 1'b1);
    if (check_rates) begin
      measure_rates();
      num_pkts = 0;
    end else if (check_dr1) begin
      // Phase A: 9,216-byte packets back to back
      wait (pkts_out >= 8);
      measure_start();
      idle_wait_total = 0;
      wait (pkts_out >= 160);
      measure_report("jumbo", rate, fill);
      if (idle_wait_total != 0)
        fail($sformatf("%0d idle units while a 9,216-byte packet waited", idle_wait_total));
      if (fill < 0.999) fail("container not full of packets with 9,216-byte packets waiting");
      // Phase B: 64-byte packets back to back, limited by the packet RAM reads
      len_mode = LEN_MIN;
      wait (pkts_out >= 200);
      measure_start();
      wait (pkts_out >= 20200);
      measure_report("small", rate, fill);
      if (rate < 0.99) fail($sformatf("64-byte packet rate %.4f per cycle", rate));
      // Phase C: 64 and 9,216 bytes mixed
      len_mode = LEN_BIMODAL;
      idle_wait_after_big = 0;
      measure_start();
      wait (pkts_out >= 21200);
      measure_report("mixed", rate, fill);
      if (idle_wait_after_big != 0)
        fail($sformatf(
             "%0d idle units after a 9,216-byte packet while the next one waited",
             idle_wait_after_big
             ));
      num_pkts = 0;
    end else if (run_cycles > 0) begin
      measure_start();
      repeat (run_cycles) @(posedge clk);
      measure_report("run", rate, fill);
      num_pkts = 0;
    end
    wait (sending_done && resets_done);
    // Drain
    fork
      begin
        wait (expected.size() == 0);
        repeat (200) @(posedge clk);
      end
      begin
        repeat (200000) @(posedge clk);
      end
    join_any
    disable fork;
    if (expected.size() != 0) fail($sformatf("%0d packets never came out", expected.size()));
    if (evt_in_count != good_sent)
      fail($sformatf("%0d packet-in events for %0d good packets", evt_in_count, good_sent));
    if (evt_drop_count != bad_sent)
      fail($sformatf("%0d drop events for %0d bad packets", evt_drop_count, bad_sent));
    if (resets > 0 && !first_cycle_transfer) fail("no transfer in the first cycle after reset");
    if (withdraw_pct > 0 && withdrawn == 0) fail("the client took back no beat");
    if (test_name == "encap_dr2_idle" && idle_units < 100) fail("too few idle units seen");
    if (check_readlimit && max_rows_window < READ_WINDOW_ROWS)
      fail($sformatf("read rate never reached its limit (%0d rows)", max_rows_window));
    $display("packets: %0d good, %0d bad, %0d out, %0d idle units, closest headers %0d bytes",
             good_sent, bad_sent, pkts_out, idle_units, min_hdr_gap);
    if (withdraw_pct > 0) $display("beats taken back: %0d", withdrawn);
    if (check_readlimit)
      $display(
          "most row reads in 1,024 cycles: %0d, most stored beats: %0d",
          max_rows_window,
          max_pops_window
      );
    if (fails == 0) begin
      $display("TEST PASSED: %s", test_label);
      $finish;
    end else begin
      $display("TEST FAILED: %s: %s", test_label, first_fail);
      $fatal(1);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("TEST FAILED: %s: watchdog after %0d cycles (%0d sent, %0d out, %0d beats)",
               test_label, cycle, good_sent, pkts_out, cont_beats);
      $fatal(1);
    end
  end


endmodule

// Two Bolan-IMUX instances back to back through line models, traffic both ways
module tb_top;
  import bl_pkg::BEAT_W;
  import bl_pkg::KEEP_W;
  import bl_pkg::ENTITY_W;
  import bl_tlm_pkg::*;
  import bl_tb_pkg::*;

  parameter int unsigned NUM_PATHS = 8;
  parameter int unsigned MAX_SLOTS = 80;
  parameter int unsigned FRAME_WORDS = 512;
  parameter int unsigned DESKEW_WORDS = 4096;

  localparam int unsigned SIDES = 2;
  localparam int unsigned SIDE_A = 0;
  localparam int unsigned SIDE_B = 1;
  localparam logic [7:0] ALL_PATHS = 8'((1 << NUM_PATHS) - 1);

  // -----------------------------------------------------------------------
  // Clocks and resets
  // -----------------------------------------------------------------------

  // 450 MHz in units of 1/1000 ps, so that a clock offset of a few ppm is
  // exact enough
  localparam realtime PERIOD = 2222222.0;

  realtime period_a = PERIOD;
  realtime period_b = PERIOD;
  logic clk_a = 1'b0;
  logic clk_b = 1'b0;
  logic rst_n_a = 1'b0;
  logic rst_n_b = 1'b0;

  always #(period_a / 2) clk_a = ~clk_a;
  always #(period_b / 2) clk_b = ~clk_b;

  // -----------------------------------------------------------------------
  // The two instances
  // -----------------------------------------------------------------------

  logic                               ing_tvalid[SIDES];
  logic                               ing_tready[SIDES];
  logic [BEAT_W-1:0]                  ing_tdata[SIDES];
  logic [KEEP_W-1:0]                  ing_tkeep[SIDES];
  logic                               ing_tlast[SIDES];
  logic                               egr_tvalid[SIDES];
  logic [BEAT_W-1:0]                  egr_tdata[SIDES];
  logic [KEEP_W-1:0]                  egr_tkeep[SIDES];
  logic                               egr_tlast[SIDES];
  logic                               egr_tuser[SIDES];
  logic [NUM_PATHS-1:0]               tx_valid[SIDES];
  logic [NUM_PATHS-1:0]               tx_ready[SIDES];
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] tx_data[SIDES];
  logic [NUM_PATHS-1:0]               rx_valid[SIDES];
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] rx_data[SIDES];
  logic                               psel[SIDES];
  logic                               penable[SIDES];
  logic                               pwrite[SIDES];
  logic [11:0]                        paddr[SIDES];
  logic [31:0]                        pwdata[SIDES];
  logic [3:0]                         pstrb[SIDES];
  logic [2:0]                         pprot[SIDES];
  logic [31:0]                        prdata[SIDES];
  logic                               pready[SIDES];
  logic                               pslverr[SIDES];
  logic                               irq[SIDES];
  tod_t                               tod_a;
  tod_t                               tod_b;
  logic                               tod_step_a;
  logic                               tod_step_b;
  longint                             tod_rest_a;
  longint                             tod_rest_b;
  logic                               tod_valid[SIDES];
  logic [63:0]                        tod_offset[SIDES];
  logic [63:0]                        tod_delay[SIDES];
  tod_t                               tod_time[SIDES];
  logic [2:0]                         tod_path[SIDES];
  logic [1:0]                         tod_flags[SIDES];

  bl_imux_top #(
      .NUM_PATHS   (NUM_PATHS),
      .MAX_SLOTS   (MAX_SLOTS),
      .FRAME_WORDS (FRAME_WORDS),
      .DESKEW_WORDS(DESKEW_WORDS)
  ) u_dut_a (
      .i_clk       (clk_a),
      .i_rst_n     (rst_n_a),
      .i_ing_tvalid(ing_tvalid[SIDE_A]),
      .o_ing_tready(ing_tready[SIDE_A]),
      .i_ing_tdata (ing_tdata[SIDE_A]),
      .i_ing_tkeep (ing_tkeep[SIDE_A]),
      .i_ing_tlast (ing_tlast[SIDE_A]),
      .o_egr_tvalid(egr_tvalid[SIDE_A]),
      .o_egr_tdata (egr_tdata[SIDE_A]),
      .o_egr_tkeep (egr_tkeep[SIDE_A]),
      .o_egr_tlast (egr_tlast[SIDE_A]),
      .o_egr_tuser (egr_tuser[SIDE_A]),
      .o_tx_valid  (tx_valid[SIDE_A]),
      .i_tx_ready  (tx_ready[SIDE_A]),
      .o_tx_data   (tx_data[SIDE_A]),
      .i_rx_valid  (rx_valid[SIDE_A]),
      .i_rx_data   (rx_data[SIDE_A]),
      .i_psel      (psel[SIDE_A]),
      .i_penable   (penable[SIDE_A]),
      .i_pwrite    (pwrite[SIDE_A]),
      .i_paddr     (paddr[SIDE_A]),
      .i_pwdata    (pwdata[SIDE_A]),
      .i_pstrb     (pstrb[SIDE_A]),
      .i_pprot     (pprot[SIDE_A]),
      .o_prdata    (prdata[SIDE_A]),
      .o_pready    (pready[SIDE_A]),
      .o_pslverr   (pslverr[SIDE_A]),
      .o_irq       (irq[SIDE_A]),
      .i_tod       (tod_a),
      .i_tod_step  (tod_step_a),
      .o_tod_valid (tod_valid[SIDE_A]),
      .o_tod_offset(tod_offset[SIDE_A]),
      .o_tod_delay (tod_delay[SIDE_A]),
      .o_tod_time  (tod_time[SIDE_A]),
      .o_tod_path  (tod_path[SIDE_A]),
      .o_tod_flags (tod_flags[SIDE_A])
  );

  bl_imux_top #(
      .NUM_PATHS   (NUM_PATHS),
      .MAX_SLOTS   (MAX_SLOTS),
      .FRAME_WORDS (FRAME_WORDS),
      .DESKEW_WORDS(DESKEW_WORDS)
  ) u_dut_b (
      .i_clk       (clk_b),
      .i_rst_n     (rst_n_b),
      .i_ing_tvalid(ing_tvalid[SIDE_B]),
      .o_ing_tready(ing_tready[SIDE_B]),
      .i_ing_tdata (ing_tdata[SIDE_B]),
      .i_ing_tkeep (ing_tkeep[SIDE_B]),
      .i_ing_tlast (ing_tlast[SIDE_B]),
      .o_egr_tvalid(egr_tvalid[SIDE_B]),
      .o_egr_tdata (egr_tdata[SIDE_B]),
      .o_egr_tkeep (egr_tkeep[SIDE_B]),
      .o_egr_tlast (egr_tlast[SIDE_B]),
      .o_egr_tuser (egr_tuser[SIDE_B]),
      .o_tx_valid  (tx_valid[SIDE_B]),
      .i_tx_ready  (tx_ready[SIDE_B]),
      .o_tx_data   (tx_data[SIDE_B]),
      .i_rx_valid  (rx_valid[SIDE_B]),
      .i_rx_data   (rx_data[SIDE_B]),
      .i_psel      (psel[SIDE_B]),
      .i_penable   (penable[SIDE_B]),
      .i_pwrite    (pwrite[SIDE_B]),
      .i_paddr     (paddr[SIDE_B]),
      .i_pwdata    (pwdata[SIDE_B]),
      .i_pstrb     (pstrb[SIDE_B]),
      .i_pprot     (pprot[SIDE_B]),
      .o_prdata    (prdata[SIDE_B]),
      .o_pready    (pready[SIDE_B]),
      .o_pslverr   (pslverr[SIDE_B]),
      .o_irq       (irq[SIDE_B]),
      .i_tod       (tod_b),
      .i_tod_step  (tod_step_b),
      .o_tod_valid (tod_valid[SIDE_B]),
      .o_tod_offset(tod_offset[SIDE_B]),
      .o_tod_delay (tod_delay[SIDE_B]),
      .o_tod_time  (tod_time[SIDE_B]),
      .o_tod_path  (tod_path[SIDE_B]),
      .o_tod_flags (tod_flags[SIDE_B])
  );

  // -----------------------------------------------------------------------
  // Register drivers, clients, egress monitors, lines and link monitors
  // -----------------------------------------------------------------------

  bl_tb_apb #(
      .NAME("apb A")
  ) u_apb_a (
      .i_clk    (clk_a),
      .o_psel   (psel[SIDE_A]),
      .o_penable(penable[SIDE_A]),
      .o_pwrite (pwrite[SIDE_A]),
      .o_paddr  (paddr[SIDE_A]),
      .o_pwdata (pwdata[SIDE_A]),
      .o_pstrb  (pstrb[SIDE_A]),
      .o_pprot  (pprot[SIDE_A]),
      .i_prdata (prdata[SIDE_A]),
      .i_pready (pready[SIDE_A]),
      .i_pslverr(pslverr[SIDE_A])
  );

  bl_tb_apb #(
      .NAME("apb B")
  ) u_apb_b (
      .i_clk    (clk_b),
      .o_psel   (psel[SIDE_B]),
      .o_penable(penable[SIDE_B]),
      .o_pwrite (pwrite[SIDE_B]),
      .o_paddr  (paddr[SIDE_B]),
      .o_pwdata (pwdata[SIDE_B]),
      .o_pstrb  (pstrb[SIDE_B]),
      .o_pprot  (pprot[SIDE_B]),
      .i_prdata (prdata[SIDE_B]),
      .i_pready (pready[SIDE_B]),
      .i_pslverr(pslverr[SIDE_B])
  );

  bl_tb_client #(
      .NAME("client A")
  ) u_client_a (
      .i_clk   (clk_a),
      .o_tvalid(ing_tvalid[SIDE_A]),
      .i_tready(ing_tready[SIDE_A]),
      .o_tdata (ing_tdata[SIDE_A]),
      .o_tkeep (ing_tkeep[SIDE_A]),
      .o_tlast (ing_tlast[SIDE_A])
  );

  bl_tb_client #(
      .NAME("client B")
  ) u_client_b (
      .i_clk   (clk_b),
      .o_tvalid(ing_tvalid[SIDE_B]),
      .i_tready(ing_tready[SIDE_B]),
      .o_tdata (ing_tdata[SIDE_B]),
      .o_tkeep (ing_tkeep[SIDE_B]),
      .o_tlast (ing_tlast[SIDE_B])
  );

  // Expected datapath resets, from i_rst_n and the CTRL bits the test wrote
  logic [1:0] ctrl_a = '0;
  logic [1:0] ctrl_b = '0;
  logic       rst_seen_a = 1'b1;
  logic       rst_seen_b = 1'b1;
  logic       tx_rst_a;
  logic       rx_rst_a;
  logic       tx_rst_b;
  logic       rx_rst_b;

  always @(posedge clk_a) rst_seen_a <= !rst_n_a;
  always @(posedge clk_b) rst_seen_b <= !rst_n_b;
  assign tx_rst_a = rst_seen_a || ctrl_a[CTRL_TX_SRST];
  assign rx_rst_a = rst_seen_a || ctrl_a[CTRL_RX_SRST];
  assign tx_rst_b = rst_seen_b || ctrl_b[CTRL_TX_SRST];
  assign rx_rst_b = rst_seen_b || ctrl_b[CTRL_RX_SRST];

  bl_tb_egress #(
      .NAME("egress A")
  ) u_egress_a (
      .i_clk   (clk_a),
      .i_flush (rx_rst_a),
      .i_tvalid(egr_tvalid[SIDE_A]),
      .i_tdata (egr_tdata[SIDE_A]),
      .i_tkeep (egr_tkeep[SIDE_A]),
      .i_tlast (egr_tlast[SIDE_A]),
      .i_tuser (egr_tuser[SIDE_A])
  );

  bl_tb_egress #(
      .NAME("egress B")
  ) u_egress_b (
      .i_clk   (clk_b),
      .i_flush (rx_rst_b),
      .i_tvalid(egr_tvalid[SIDE_B]),
      .i_tdata (egr_tdata[SIDE_B]),
      .i_tkeep (egr_tkeep[SIDE_B]),
      .i_tlast (egr_tlast[SIDE_B]),
      .i_tuser (egr_tuser[SIDE_B])
  );

  bl_tb_line #(
      .NAME       ("line A to B"),
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_line_ab (
      .i_clk_tx  (clk_a),
      .i_clk_rx  (clk_b),
      .i_tx_rst  (tx_rst_a),
      .i_tx_valid(tx_valid[SIDE_A]),
      .o_tx_ready(tx_ready[SIDE_A]),
      .i_tx_data (tx_data[SIDE_A]),
      .o_rx_valid(rx_valid[SIDE_B]),
      .o_rx_data (rx_data[SIDE_B])
  );

  bl_tb_line #(
      .NAME       ("line B to A"),
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_line_ba (
      .i_clk_tx  (clk_b),
      .i_clk_rx  (clk_a),
      .i_tx_rst  (tx_rst_b),
      .i_tx_valid(tx_valid[SIDE_B]),
      .o_tx_ready(tx_ready[SIDE_B]),
      .i_tx_data (tx_data[SIDE_B]),
      .o_rx_valid(rx_valid[SIDE_A]),
      .o_rx_data (rx_data[SIDE_A])
  );

  bl_tb_link_mon #(
      .NAME        ("link A to B"),
      .NUM_PATHS   (NUM_PATHS),
      .FRAME_WORDS (FRAME_WORDS),
      .DESKEW_WORDS(DESKEW_WORDS)
  ) u_mon_ab (
      .i_clk_tx  (clk_a),
      .i_tx_valid(tx_valid[SIDE_A]),
      .i_tx_ready(tx_ready[SIDE_A]),
      .i_tx_data (tx_data[SIDE_A]),
      .i_clk_rx  (clk_b),
      .i_rx_valid(rx_valid[SIDE_B]),
      .i_rx_data (rx_data[SIDE_B])
  );

  bl_tb_link_mon #(
      .NAME        ("link B to A"),
      .NUM_PATHS   (NUM_PATHS),
      .FRAME_WORDS (FRAME_WORDS),
      .DESKEW_WORDS(DESKEW_WORDS)
  ) u_mon_ba (
      .i_clk_tx  (clk_b),
      .i_tx_valid(tx_valid[SIDE_B]),
      .i_tx_ready(tx_ready[SIDE_B]),
      .i_tx_data (tx_data[SIDE_B]),
      .i_clk_rx  (clk_a),
      .i_rx_valid(rx_valid[SIDE_A]),
      .i_rx_data (rx_data[SIDE_A])
  );

  // The netlist of the gate-level run keeps no unit ports to check Cm at
`ifndef BL_GATE_LEVEL
  `BL_TB_CM_CHECK(u_cm_a, "Cm of A", u_dut_a.u_gmp_ctl)
  `BL_TB_CM_CHECK(u_cm_b, "Cm of B", u_dut_b.u_gmp_ctl)
`endif

  // Packets of A's client end at B's egress (ab) and in A's own transmit
  // container (tx_ab); likewise the other way
  bl_tlm_scoreboard sb_ab = new("packets A to B");
  bl_tlm_scoreboard sb_ba = new("packets B to A");
  bl_tlm_scoreboard sb_tx_ab = new("container of A");
  bl_tlm_scoreboard sb_tx_ba = new("container of B");
  bl_tb_hit_log hits_ab = new();
  bl_tb_hit_log hits_ba = new();

  initial begin
    u_client_a.boards.push_back(sb_ab);
    u_client_a.boards.push_back(sb_tx_ab);
    u_client_b.boards.push_back(sb_ba);
    u_client_b.boards.push_back(sb_tx_ba);
    u_egress_b.board = sb_ab;
    u_egress_a.board = sb_ba;
    u_mon_ab.board = sb_tx_ab;
    u_mon_ba.board = sb_tx_ba;
    u_mon_ab.hits = hits_ab;
    u_mon_ba.hits = hits_ba;
    u_line_ab.hits = hits_ab;
    u_line_ba.hits = hits_ba;
  end

  // -----------------------------------------------------------------------
  // Failures and the watchdog
  // -----------------------------------------------------------------------

  string test_name = "top";
  int unsigned failures;
  string first_failure;
  longint unsigned cycle;
  longint unsigned max_cycles = 400000;

  function automatic void fail(string what);
    failures++;
    if (first_failure == "") first_failure = what;
    $error("%0d: %s", cycle, what);
  endfunction

  always @(posedge clk_a) begin
    cycle++;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1);
    end
  end

  // Ports in front of a datapath in reset accept nothing. Nothing is defined
  // before the first clock edge with i_rst_n low, so the checks start after it.
  bit checks_a;
  bit checks_b;

  always @(posedge clk_a) checks_a <= checks_a || !rst_n_a;
  always @(posedge clk_b) checks_b <= checks_b || !rst_n_b;

  function automatic void check_reset_ports(string side, logic tx_rst, logic rx_rst, logic rst_seen,
                                            logic tready, logic [NUM_PATHS-1:0] tx_valid, logic egr_valid,
                                            logic pready, logic irq, logic tod_valid);
    if (tx_rst && tready !== 1'b0) fail({side, ": ingress ready while the transmit side is in reset"});
    if (tx_rst && tx_valid !== '0) fail({side, ": line valid while the transmit side is in reset"});
    if (rx_rst && egr_valid !== 1'b0) fail({side, ": egress valid while the receive side is in reset"});
    if (rst_seen && pready !== 1'b0) fail({side, ": pready in the cycle after a reset cycle"});
    if (!rst_seen && $isunknown({tready, tx_valid, egr_valid, irq, tod_valid}))
      fail({side, ": a control output is unknown"});
  endfunction

  always @(posedge clk_a) begin
    if (checks_a)
      check_reset_ports("A", tx_rst_a, rx_rst_a, rst_seen_a, ing_tready[SIDE_A], tx_valid[SIDE_A],
                        egr_tvalid[SIDE_A], pready[SIDE_A], irq[SIDE_A], tod_valid[SIDE_A]);
  end

  always @(posedge clk_b) begin
    if (checks_b)
      check_reset_ports("B", tx_rst_b, rx_rst_b, rst_seen_b, ing_tready[SIDE_B], tx_valid[SIDE_B],
                        egr_tvalid[SIDE_B], pready[SIDE_B], irq[SIDE_B], tod_valid[SIDE_B]);
  end

  // -----------------------------------------------------------------------
  // Register access by side
  // -----------------------------------------------------------------------

  task automatic reg_write(int side, logic [11:0] addr, logic [31:0] data);
    if (side == SIDE_A) u_apb_a.write(addr, data);
    else u_apb_b.write(addr, data);
  endtask

  task automatic reg_read(int side, logic [11:0] addr, output logic [31:0] data);
    if (side == SIDE_A) u_apb_a.read(addr, data);
    else u_apb_b.read(addr, data);
  endtask

  task automatic wait_cycles(int side, int unsigned cycles);
    if (side == SIDE_A) repeat (cycles) @(posedge clk_a);
    else repeat (cycles) @(posedge clk_b);
  endtask

  function automatic string side_name(int side);
    return side == SIDE_A ? "A" : "B";
  endfunction

  // CTRL write that keeps the expected reset state in step; the model
  // changes after the edge that ends the access, as the register does
  task automatic write_ctrl(int side, logic [1:0] value);
    reg_write(side, REG_CTRL, 32'(value));
    if (side == SIDE_A) ctrl_a <= value;
    else ctrl_b <= value;
  endtask

  // -----------------------------------------------------------------------
  // Bring-up
  // -----------------------------------------------------------------------

  int unsigned slots;
  logic [7:0]  paths;
  int unsigned packets_per_phase = 150;
  int unsigned skew_cycles = 1600;
  int unsigned up_timeout;

  task automatic check_identity(int side);
    logic [31:0] data;
    reg_read(side, REG_ID, data);
    if (data !== ID_VALUE) fail($sformatf("%s: ID reads %h", side_name(side), data));
    reg_read(side, REG_VERSION, data);
    if (data !== VERSION_VALUE) fail($sformatf("%s: VERSION reads %h", side_name(side), data));
    reg_read(side, REG_BUILD, data);
    if (data[3:0] !== 4'(NUM_PATHS) || data[14:8] !== 7'(MAX_SLOTS))
      fail($sformatf("%s: BUILD reads %h", side_name(side), data));
  endtask

  // Receive deskew mode and transmit sequence preset, set by the test
  logic [7:0]  members;
  bit          deskew_fixed;
  int unsigned ref_member[SIDES];
  int unsigned latency_words;
  int          seq_preset = -1;
  // Parity path of both directions at bring-up, or -1 for none
  int          parity_path = -1;
  // TX_CAPACITY slots_per_path in 1/16 slot when the test sets it, or -1
  int          slots_per_path = -1;
  // Slope of the bring-up ramp; one slot per frame is refused below r = 0.8
  int unsigned bring_up_slope = 256;

  // Paths on, container at `slots`, committed at once
  task automatic configure(int side);
    // A resize timeout of 16 frames keeps the hold-off after a transmit reset
    // (twice the timeout plus 16 frames) short enough for the resize tests
    reg_write(side, REG_TX_RESIZE, 32'd16 | (32'd4 << 16));
    reg_write(side, REG_TX_CONT, 32'(slots) | (32'(bring_up_slope) << 16));
    if (slots_per_path >= 0) reg_write(side, REG_TX_CAPACITY, 32'(slots_per_path) | (32'd64 << 16));
    reg_write(side, REG_TX_PATHS, 32'(paths) | (32'(members) << 8) |
              (parity_path >= 0 ? ((32'd1 << 23) | (32'(parity_path) << 16)) : 32'd0));
    reg_write(side, REG_RX_PATHS, 32'(paths) | (32'(deskew_fixed) << 8) | (32'(ref_member[side]) << 16));
    reg_write(side, REG_RX_LATENCY, 32'(latency_words % FRAME_WORDS) | (32'(latency_words / FRAME_WORDS) << 16));
    if (seq_preset >= 0) begin
      reg_write(side, REG_TX_SEQ, 32'(seq_preset));
      reg_write(side, REG_CMD, (32'd1 << CMD_COMMIT) | (32'd1 << CMD_SEQ_LOAD));
    end else begin
      reg_write(side, REG_CMD, 32'd1 << CMD_COMMIT);
    end
  endtask

  // Waits until the receive side of `side` is locked on every path, aligned
  // and in packet delineation
  task automatic wait_link_up(int side, int unsigned timeout_cycles, string what);
    logic [31:0] status;
    int unsigned waited = 0;
    forever begin
      reg_read(side, REG_RX_STATUS, status);
      if (status[7:0] == paths && status[RX_STATUS_ALIGNED] && status[RX_STATUS_DECAP_LOCKED]) break;
      if (waited > timeout_cycles) begin
        fail($sformatf("%s: %s: receive side not up after %0d cycles, RX_STATUS %h", side_name(side), what,
                       waited, status));
        break;
      end
      wait_cycles(side, 256);
      waited += 258;
    end
  endtask

  task automatic wait_slots(int side, int unsigned timeout_cycles);
    logic [31:0] data;
    int unsigned waited = 0;
    forever begin
      reg_read(side, REG_RSZ_SLOTS, data);
      if (data[14:0] == 15'(slots << 8)) break;
      if (waited > timeout_cycles) begin
        fail($sformatf("%s: slots at %h after %0d cycles, %0d expected", side_name(side), data, waited, slots));
        break;
      end
      wait_cycles(side, 512);
      waited += 514;
    end
  endtask

  // -----------------------------------------------------------------------
  // Traffic and counters
  // -----------------------------------------------------------------------

  // Client and egress counts at the last counter clear
  int unsigned     good_at_clear[SIDES];
  int unsigned     bad_at_clear[SIDES];
  longint unsigned out_at_clear[SIDES];
  longint unsigned marked_at_clear[SIDES];

  task automatic traffic(bit on);
    u_client_a.enable = on;
    u_client_b.enable = on;
  endtask

  function automatic bit protected_pending(bl_tlm_scoreboard board);
    foreach (board.expected[i]) if (board.expected[i].id >= board.protect_from) return 1;
    return 0;
  endfunction

  // Stops the clients and waits until every protected packet has come out
  // and the egress has been quiet for a while; packets that were allowed to
  // be lost and are still missing then are written off
  task automatic quiesce(int unsigned timeout_cycles);
    int unsigned waited = 0;
    int unsigned quiet = 0;
    traffic(1'b0);
    while (u_client_a.busy || u_client_b.busy) @(posedge clk_a);
    while (quiet < 2 * (DESKEW_WORDS + 4 * FRAME_WORDS) + skew_cycles) begin
      @(posedge clk_a);
      if (protected_pending(sb_ab) || protected_pending(sb_ba) || protected_pending(sb_tx_ab) ||
          protected_pending(sb_tx_ba) || u_egress_a.in_flight() || u_egress_b.in_flight())
        quiet = 0;
      else if (sb_ab.expected.size() == 0 && sb_ba.expected.size() == 0) break;
      else quiet++;
      if (++waited > timeout_cycles) begin
        fail($sformatf("%0d packets A to B and %0d B to A never came out", sb_ab.expected.size(),
                       sb_ba.expected.size()));
        break;
      end
    end
    sb_ab.write_off_pending();
    sb_ba.write_off_pending();
    sb_tx_ab.write_off_pending();
    sb_tx_ba.write_off_pending();
  endtask

  // The ingress counts a packet a few cycles after the client sees its last
  // beat taken, so the clients pause around the clear, and each side's counts
  // are taken as its own clear lands.
  task automatic clear_counters();
    bit enable_a = u_client_a.enable;
    bit enable_b = u_client_b.enable;
    traffic(1'b0);
    while (u_client_a.busy || u_client_b.busy) @(posedge clk_a);
    wait_cycles(SIDE_A, 64);
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_CNT_CLEAR);
    good_at_clear[SIDE_A] = u_client_a.good_accepted;
    bad_at_clear[SIDE_A] = u_client_a.bad_accepted;
    out_at_clear[SIDE_A] = u_egress_a.packets;
    marked_at_clear[SIDE_A] = u_egress_a.marked;
    reg_write(SIDE_B, REG_CMD, 32'd1 << CMD_CNT_CLEAR);
    good_at_clear[SIDE_B] = u_client_b.good_accepted;
    bad_at_clear[SIDE_B] = u_client_b.bad_accepted;
    out_at_clear[SIDE_B] = u_egress_b.packets;
    marked_at_clear[SIDE_B] = u_egress_b.marked;
    u_client_a.enable = enable_a;
    u_client_b.enable = enable_b;
  endtask

  task automatic expect_counter(int side, logic [11:0] addr, longint unsigned expected, string what);
    logic [31:0] data;
    reg_read(side, addr, data);
    if (longint'(data) != expected) fail($sformatf("%s: %s reads %0d, %0d expected", side_name(side), what, data,
                                                   expected));
  endtask

  task automatic read_counter(int side, logic [11:0] addr, output longint unsigned value);
    logic [31:0] data;
    reg_read(side, addr, data);
    value = data;
  endtask

  // Samples RX_JC and RX_JC_SEQ on both sides while traffic runs: the JC must
  // be the one that the far transmitter sent as JC of the frame named, in one
  // of its last frames
  bit jc_watch;
  longint unsigned jc_samples;

  task automatic watch_rx_jc(int side);
    localparam logic [11:0] RegRxJcSeq = 12'h048;
    logic [31:0] data;
    logic [31:0] seq_data;
    logic [31:0] status;
    jc_t jc;
    logic [15:0] seq;
    bit known;
    reg_read(side, REG_RX_STATUS, status);
    reg_read(side, REG_RX_JC, data);
    reg_read(side, RegRxJcSeq, seq_data);
    if (!status[RX_STATUS_ALIGNED]) return;
    jc = '{cm: data[15:0], mask: data[23:16], par: data[31:24]};
    seq = seq_data[15:0];
    if (seq_data[31:16] !== 16'h0000) fail($sformatf("%s: RX_JC_SEQ reads %h", side_name(side), seq_data));
    jc_samples++;
    known = (side == SIDE_B) ? u_mon_ab.recently_sent_in(jc, seq) : u_mon_ba.recently_sent_in(jc, seq);
    if (!known)
      fail($sformatf("%s: RX_JC reads Cm %0d members %b parity %h of frame %0d, not sent as that frame's JC (%s)",
                     side_name(side), jc.cm, jc.mask, jc.par, seq,
                     side == SIDE_B ? u_mon_ab.recent_list() : u_mon_ba.recent_list()));
  endtask

  initial begin
    forever begin
      @(posedge clk_a);
      if (!jc_watch) continue;
      wait_cycles(SIDE_A, 1500 + $urandom_range(0, 500));
      if (jc_watch) watch_rx_jc(SIDE_A);
    end
  end

  initial begin
    forever begin
      @(posedge clk_b);
      if (!jc_watch) continue;
      wait_cycles(SIDE_B, 1500 + $urandom_range(0, 500));
      if (jc_watch) watch_rx_jc(SIDE_B);
    end
  end

  // Runs traffic until each client has sent `packets` more good packets
  task automatic run_packets(int unsigned packets, int unsigned timeout_cycles);
    int unsigned target_a = u_client_a.good_accepted + packets;
    int unsigned target_b = u_client_b.good_accepted + packets;
    int unsigned waited = 0;
    traffic(1'b1);
    jc_watch = 1'b1;
    while (u_client_a.good_accepted < target_a || u_client_b.good_accepted < target_b) begin
      @(posedge clk_a);
      if (++waited > timeout_cycles) begin
        fail($sformatf("traffic stalled: A sent %0d of %0d, B sent %0d of %0d", u_client_a.good_accepted, target_a,
                       u_client_b.good_accepted, target_b));
        break;
      end
    end
    jc_watch = 1'b0;
  endtask

  // Counters of one side against the clients, the egress monitors and, in a
  // clean run, zero for every error
  task automatic check_counters(int side, bit clean);
    int unsigned good = side == SIDE_A ? u_client_a.good_accepted : u_client_b.good_accepted;
    int unsigned bad = side == SIDE_A ? u_client_a.bad_accepted : u_client_b.bad_accepted;
    longint unsigned out = side == SIDE_A ? u_egress_a.packets : u_egress_b.packets;
    longint unsigned marked = side == SIDE_A ? u_egress_a.marked : u_egress_b.marked;
    longint unsigned value;
    expect_counter(side, CNT_PKT_IN, good - good_at_clear[side], "PKT_IN");
    expect_counter(side, CNT_PKT_DROP, bad - bad_at_clear[side], "PKT_DROP");
    expect_counter(side, CNT_PKT_OUT, out - out_at_clear[side], "PKT_OUT");
    expect_counter(side, CNT_PKT_ERR, marked - marked_at_clear[side], "PKT_ERR");
    for (int i = 0; i < CLEAN_COUNTERS; i++) begin
      if (!clean && CLEAN_COUNTER_ADDR[i] inside {CNT_HEC_ERR, CNT_JC_LOST}) continue;
      expect_counter(side, CLEAN_COUNTER_ADDR[i], 0, CLEAN_COUNTER_NAME[i]);
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      read_counter(side, path_reg(p, PATH_FRAMES_TX), value);
      if (value == 0) fail($sformatf("%s: path %0d sent no frame", side_name(side), p));
      read_counter(side, path_reg(p, PATH_FRAMES_RX), value);
      if (value == 0) fail($sformatf("%s: path %0d received no frame", side_name(side), p));
      if (!clean) continue;
      for (int i = 0; i < CLEAN_PATH_COUNTERS; i++)
        expect_counter(side, path_reg(p, CLEAN_PATH_COUNTER_OFFSET[i]), 0,
                       $sformatf("path %0d %s", p, CLEAN_PATH_COUNTER_NAME[i]));
    end
  endtask

  // -----------------------------------------------------------------------
  // Resets in mid-traffic
  // -----------------------------------------------------------------------

  // The first cycle after the reset: an APB access starts and the client
  // offers a new packet, both from the edge that ends the last reset cycle.
  // The packet moves whenever the block takes it, and the traffic loop waits
  // for it.
  task automatic first_cycle_access(int side, int unsigned max_wait);
    logic [31:0] data;
    fork
      begin
        if (side == SIDE_A) u_client_a.send_one($urandom_range(64, 1500));
        else u_client_b.send_one($urandom_range(64, 1500));
      end
    join_none
    reg_read(side, REG_ID, data);
    if (data !== ID_VALUE) fail($sformatf("%s: first access after the reset read ID %h", side_name(side), data));
    if ((side == SIDE_A ? u_apb_a.last_wait_states : u_apb_b.last_wait_states) > max_wait)
      fail($sformatf("%s: first access after the reset took %0d wait states", side_name(side),
                     side == SIDE_A ? u_apb_a.last_wait_states : u_apb_b.last_wait_states));
  endtask

  // Clients keep sending up to the reset, and A's client then restarts
  task automatic hw_reset_a();
    traffic(1'b1);
    sb_ab.unprotect();
    sb_tx_ab.unprotect();
    sb_ba.unprotect();
    $display("cycle %0d: i_rst_n of A low", cycle);
    rst_n_a <= 1'b0;
    ctrl_a <= '0;
    u_mon_ab.restart();
    u_tod_ab.restart_tx();
    traffic(1'b0);
    u_client_a.restart();
    repeat (4) @(posedge clk_a);
    rst_n_a <= 1'b1;
    sb_tx_ab.protect_new();
    first_cycle_access(SIDE_A, 1);
  endtask

  task automatic tx_soft_reset_a();
    traffic(1'b1);
    sb_ab.unprotect();
    sb_tx_ab.unprotect();
    write_ctrl(SIDE_A, 2'b01);
    $display("cycle %0d: transmit reset of A set", cycle);
    traffic(1'b0);
    u_client_a.restart();
    u_mon_ab.restart(1'b1);
    u_tod_ab.restart_tx();
    wait_cycles(SIDE_A, 200);
    write_ctrl(SIDE_A, 2'b00);
    $display("cycle %0d: transmit reset of A cleared", cycle);
    sb_tx_ab.protect_new();
    first_cycle_access(SIDE_A, 0);
  endtask

  task automatic rx_soft_reset_a();
    sb_ba.unprotect();
    traffic(1'b1);
    write_ctrl(SIDE_A, 2'b10);
    $display("cycle %0d: receive reset of A set", cycle);
    wait_cycles(SIDE_A, 200);
    traffic(1'b0);
    while (u_client_a.busy) @(posedge clk_a);
    write_ctrl(SIDE_A, 2'b00);
    $display("cycle %0d: receive reset of A cleared", cycle);
    first_cycle_access(SIDE_A, 0);
  endtask

  // -----------------------------------------------------------------------
  // Test sequences
  // -----------------------------------------------------------------------


  // Fixed skew spread over the paths in a random order
  task automatic set_skew();
    int unsigned order[$];
    for (int p = 0; p < NUM_PATHS; p++) order.push_back(p);
    order.shuffle();
    for (int p = 0; p < NUM_PATHS; p++) begin
      int unsigned spread = NUM_PATHS > 1 ? skew_cycles * order[p] / (NUM_PATHS - 1) : 0;
      u_line_ab.delay_cycles[p] = 40 + spread;
      u_line_ba.delay_cycles[NUM_PATHS-1-p] = 60 + spread;
    end
    u_line_ab.tx_period = period_a;
    u_line_ba.tx_period = period_b;
    u_mon_ab.rx_hold_cycles = 40 + skew_cycles + 4 * FRAME_WORDS;
    u_mon_ba.rx_hold_cycles = 40 + skew_cycles + 4 * FRAME_WORDS;
  endtask

  task automatic bring_up();
    fork
      begin
        repeat (8) @(posedge clk_a);
        rst_n_a <= 1'b1;
      end
      begin
        repeat (8) @(posedge clk_b);
        rst_n_b <= 1'b1;
      end
    join
    fork
      begin
        @(posedge clk_a);
        check_identity(SIDE_A);
        configure(SIDE_A);
      end
      begin
        @(posedge clk_b);
        check_identity(SIDE_B);
        configure(SIDE_B);
      end
    join
    fork
      wait_link_up(SIDE_A, up_timeout, "bring-up");
      wait_link_up(SIDE_B, up_timeout, "bring-up");
    join
    clear_counters();
  endtask

  // Waits for both directions after a disturbance and two more frames, then
  // protects every packet sent from here on
  task automatic recover(string what);
    fork
      wait_link_up(SIDE_A, up_timeout, what);
      wait_link_up(SIDE_B, up_timeout, what);
    join
    wait_cycles(SIDE_A, 3 * FRAME_WORDS);
    sb_ab.protect_new();
    sb_ba.protect_new();
    sb_tx_ab.protect_new();
    sb_tx_ba.protect_new();
    $display("cycle %0d: %s: both directions up, losses are errors again", cycle, what);
  endtask

  task automatic final_checks(bit clean);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_a.drain();
    u_egress_b.drain();
    check_counters(SIDE_A, clean);
    check_counters(SIDE_B, clean);
    if (sb_ab.good == 0 || sb_ba.good == 0) fail("no packet came through in one direction");
    if (u_mon_ab.frames_checked == 0 || u_mon_ba.frames_checked == 0) fail("no transmit frame was checked");
    if (u_mon_ab.frames_voted == 0 || u_mon_ba.frames_voted == 0) fail("no receive frame was voted");
    if (jc_samples == 0) fail("RX_JC was never sampled while aligned");
    if (clean && (u_mon_ab.frames_jc_lost != 0 || u_mon_ba.frames_jc_lost != 0))
      fail("the receive vote lost a JC on a clean line");

    $display("%s", sb_ab.summary());
    $display("%s", sb_ba.summary());
    $display("%s", sb_tx_ab.summary());
    $display("%s", sb_tx_ba.summary());
    $display("frames checked %0d and %0d, voted %0d and %0d, mean Cm %0d and %0d, RX_JC samples %0d",
             u_mon_ab.frames_checked, u_mon_ba.frames_checked, u_mon_ab.frames_voted, u_mon_ba.frames_voted,
             u_mon_ab.frames_checked ? u_mon_ab.cm_sum / u_mon_ab.frames_checked : 0,
             u_mon_ba.frames_checked ? u_mon_ba.cm_sum / u_mon_ba.frames_checked : 0, jc_samples);
  endtask

  // Errors of every checker, folded into the test result
  function automatic void collect(string who, int unsigned errors, string first);
    if (errors == 0) return;
    failures += errors;
    if (first_failure == "") first_failure = $sformatf("%s: %s", who, first);
  endfunction

  task automatic finish();
    collect(sb_ab.name, sb_ab.errors, sb_ab.first_error);
    collect(sb_ba.name, sb_ba.errors, sb_ba.first_error);
    collect(sb_tx_ab.name, sb_tx_ab.errors, sb_tx_ab.first_error);
    collect(sb_tx_ba.name, sb_tx_ba.errors, sb_tx_ba.first_error);
    collect("apb A", u_apb_a.errors, u_apb_a.first_error);
    collect("apb B", u_apb_b.errors, u_apb_b.first_error);
    collect("client A", u_client_a.errors, u_client_a.first_error);
    collect("client B", u_client_b.errors, u_client_b.first_error);
    collect("egress A", u_egress_a.errors, u_egress_a.first_error);
    collect("egress B", u_egress_b.errors, u_egress_b.first_error);
    collect("line A to B", u_line_ab.errors, u_line_ab.first_error);
    collect("line B to A", u_line_ba.errors, u_line_ba.first_error);
    collect("link A to B", u_mon_ab.errors, u_mon_ab.first_error);
    collect("link B to A", u_mon_ba.errors, u_mon_ba.first_error);
`ifndef BL_GATE_LEVEL
    u_cm_a.close();
    u_cm_b.close();
    collect(u_cm_a.NAME, u_cm_a.errors, u_cm_a.first_error);
    collect(u_cm_b.NAME, u_cm_b.errors, u_cm_b.first_error);
`endif
    if (failures == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $display("TEST FAILED: %s: %0d failures, first at cycle of the log: %s", test_name, failures, first_failure);
      $fatal(1);
    end
    $finish;
  endtask

  // Traffic through the slot ramp, then at the full container size
  task automatic test_traffic(bit clean);
    longint unsigned frames_before;
    longint unsigned cm_before;
    real ideal = real'(slots) * 25.0 / 288.0 * real'(FRAME_WORDS) * real'(u_line_ab.rate_den) /
        real'(u_line_ab.rate_num);
    traffic(1'b1);
    jc_watch = 1'b1;
    fork
      wait_slots(SIDE_A, 4 * FRAME_WORDS * slots + up_timeout);
      wait_slots(SIDE_B, 4 * FRAME_WORDS * slots + up_timeout);
    join
    frames_before = u_mon_ab.frames_checked;
    cm_before = u_mon_ab.cm_sum;
    run_packets(packets_per_phase, 200 * packets_per_phase + 100000);
    if (u_mon_ab.frames_checked > frames_before)
      $display("A to B at %0d slots: mean Cm %.2f over %0d frames, ideal %.2f", slots,
               real'(u_mon_ab.cm_sum - cm_before) / real'(u_mon_ab.frames_checked - frames_before),
               u_mon_ab.frames_checked - frames_before, ideal);
    final_checks(clean);
  endtask

  task automatic test_hw_reset();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    hw_reset_a();
    configure(SIDE_A);
    recover("after the reset of A");
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  task automatic test_tx_soft_reset();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    tx_soft_reset_a();
    reg_write(SIDE_A, REG_CMD, 32'd1 << CMD_COMMIT);
    recover("after the transmit reset of A");
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  task automatic test_rx_soft_reset();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    rx_soft_reset_a();
    recover("after the receive reset of A");
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // Overhead and payload bit errors on A to B, then a clean phase
  task automatic test_bit_errors();
    longint unsigned value;
    longint unsigned align_err = 0;
    longint unsigned jc_crc_err = 0;
    hits_ab.clear();
    sb_ab.unprotect();
    $display("cycle %0d: bit errors on A to B", cycle);
    u_line_ab.oh_hit_percent = 20;
    u_line_ab.pay_hit_percent = 20;
    run_packets(packets_per_phase, 200 * packets_per_phase + 100000);
    $display("cycle %0d: bit errors stop", cycle);
    u_line_ab.oh_hit_percent = 0;
    u_line_ab.pay_hit_percent = 0;
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    u_egress_b.drain();

    for (int p = 0; p < NUM_PATHS; p++) begin
      read_counter(SIDE_B, path_reg(p, PATH_ALIGN_ERR), value);
      align_err += value;
      read_counter(SIDE_B, path_reg(p, PATH_JC_CRC_ERR), value);
      jc_crc_err += value;
    end
    if (align_err != hits_ab.total(HIT_ID))
      fail($sformatf("B: ALIGN_ERR sums to %0d, %0d identifier hits were sent", align_err, hits_ab.total(HIT_ID)));
    if (jc_crc_err != hits_ab.total(HIT_JC_NEW) + hits_ab.total(HIT_JC_REP))
      fail($sformatf("B: JC_CRC_ERR sums to %0d, %0d JC hits were sent", jc_crc_err,
                     hits_ab.total(HIT_JC_NEW) + hits_ab.total(HIT_JC_REP)));
    if (hits_ab.total(HIT_PAYLOAD) == 0 || hits_ab.total(HIT_ID) == 0) fail("the line put no payload or identifier hit");
    $display("hits: %0d payload, %0d identifier, %0d JC new, %0d JC repeat, %0d message",
             hits_ab.total(HIT_PAYLOAD), hits_ab.total(HIT_ID), hits_ab.total(HIT_JC_NEW),
             hits_ab.total(HIT_JC_REP), hits_ab.total(HIT_MSG));
    $display("%s", sb_ab.summary());

    recover("after the bit errors");
    clear_counters();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  // One member path of A to B lost for a while, then back
  task automatic test_path_loss();
    int unsigned lost_path = NUM_PATHS / 2;
    logic [31:0] sticky;
    run_packets(packets_per_phase / 3, 200 * packets_per_phase + 100000);
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS0, 32'hFFFF_FFFF);
    reg_write(SIDE_B, REG_PATH_IRQ_ENABLE0, 32'd1 << (PATH_IRQ_LOS + lost_path));
    if (irq[SIDE_B] !== 1'b0) fail("B: interrupt up before the path loss");
    sb_ab.unprotect();
    u_line_ab.los[lost_path] = 1'b1;
    $display("cycle %0d: path %0d of A to B lost", cycle, lost_path);
    traffic(1'b1);
    wait_cycles(SIDE_A, 4 * FRAME_WORDS);
    u_line_ab.los[lost_path] = 1'b0;
    $display("cycle %0d: path %0d of A to B back", cycle, lost_path);
    recover("after the path loss");
    reg_read(SIDE_B, REG_PATH_IRQ_STATUS0, sticky);
    if (!sticky[PATH_IRQ_LOCK_LOST+lost_path] || !sticky[PATH_IRQ_LOS+lost_path])
      fail($sformatf("B: PATH_IRQ_STATUS0 %h lacks lock lost and LOS of path %0d", sticky, lost_path));
    expect_counter(SIDE_B, path_reg(lost_path, PATH_LOS), 1, $sformatf("path %0d LOS", lost_path));
    if (irq[SIDE_B] !== 1'b1) fail("B: no interrupt for the enabled loss of signal");
    reg_write(SIDE_B, REG_PATH_IRQ_STATUS0, 32'd1 << (PATH_IRQ_LOS + lost_path));
    @(posedge clk_b);
    if (irq[SIDE_B] !== 1'b0) fail("B: interrupt still up after its sticky bit was cleared");
    reg_write(SIDE_B, REG_PATH_IRQ_ENABLE0, 32'd0);
    quiesce(4 * (DESKEW_WORDS + 8 * FRAME_WORDS) + 20000);
    clear_counters();
    run_packets(packets_per_phase / 2, 200 * packets_per_phase + 100000);
    final_checks(1'b1);
  endtask

  `include "tb_top_targets.svh"
  `include "tb_top_resize_errors.svh"
  `include "tb_top_ranges.svh"
  `include "tb_top_rate.svh"
  `include "tb_top_line_faults.svh"
  `include "tb_top_ramps.svh"
  `include "tb_top_parity.svh"
  `include "tb_top_parity_rsz.svh"
  `include "tb_top_auto.svh"
  `include "tb_top_auto_cases.svh"
  `include "tb_top_pacing.svh"
  `include "tb_top_pause.svh"
  `include "tb_top_misconfig.svh"
  `include "tb_top_tod.svh"
  `include "tb_top_deskew.svh"
  `include "tb_top_transitions.svh"
  `include "tb_top_reset_pulse.svh"
  `include "tb_top_relock.svh"
  `include "tb_top_corners.svh"

  // Test groups, each in a process of its own that takes its turn in this
  // order. Verilator builds every process as one function, and a single
  // process holding every group's sequences took its compiler some twenty
  // minutes.
  localparam int unsigned TEST_GROUPS = 18;
  event group_go[TEST_GROUPS];
  event groups_done;
  bit   group_found;

  initial begin
    bit handled;
    @(group_go[0]);
    run_resize_errors(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[1];
  end

  initial begin
    bit handled;
    @(group_go[1]);
    run_ranges(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[2];
  end

  initial begin
    bit handled;
    @(group_go[2]);
    run_rate(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[3];
  end

  initial begin
    bit handled;
    @(group_go[3]);
    run_line_faults(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[4];
  end

  initial begin
    bit handled;
    @(group_go[4]);
    run_ramps(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[5];
  end

  initial begin
    bit handled;
    @(group_go[5]);
    run_parity(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[6];
  end

  initial begin
    bit handled;
    @(group_go[6]);
    run_parity_rsz(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[7];
  end

  initial begin
    bit handled;
    @(group_go[7]);
    run_auto(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[8];
  end

  initial begin
    bit handled;
    @(group_go[8]);
    run_auto_cases(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[9];
  end

  initial begin
    bit handled;
    @(group_go[9]);
    run_pacing(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[10];
  end

  initial begin
    bit handled;
    @(group_go[10]);
    run_pause(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[11];
  end

  initial begin
    bit handled;
    @(group_go[11]);
    run_misconfig(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[12];
  end

  initial begin
    bit handled;
    @(group_go[12]);
    run_tod(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[13];
  end

  initial begin
    int unsigned ppm;
    int unsigned rate_num;
    int unsigned rate_den;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("packets=%d", packets_per_phase));
    void'($value$plusargs("skew=%d", skew_cycles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("bad_percent=%d", u_client_a.bad_percent)) u_client_b.bad_percent = u_client_a.bad_percent;
    if ($value$plusargs("ppm_b=%d", ppm)) period_b = PERIOD * (1.0 + ppm * 1.0e-6);
    slots = NUM_PATHS * 10 > MAX_SLOTS ? MAX_SLOTS : NUM_PATHS * 10;
    void'($value$plusargs("slots=%d", slots));
    paths = ALL_PATHS;
    members = ALL_PATHS;
    if ($value$plusargs("rate_num=%d", rate_num) && $value$plusargs("rate_den=%d", rate_den)) begin
      u_line_ab.rate_num = rate_num;
      u_line_ab.rate_den = rate_den;
      u_line_ba.rate_num = rate_num;
      u_line_ba.rate_den = rate_den;
    end
    if ($value$plusargs("len_max=%d", u_client_a.len_max)) u_client_b.len_max = u_client_a.len_max;
    if ($value$plusargs("gap_max=%d", u_client_a.gap_max)) u_client_b.gap_max = u_client_a.gap_max;
    if ($test$plusargs("word0_images")) begin
      u_client_a.word0_images = 1'b1;
      u_client_a.image_paths = NUM_PATHS;
      u_mon_ab.payload_copies = 1'b1;
      u_tod_ab.payload_copies = 1'b1;
    end
    up_timeout = 40 * FRAME_WORDS + 4 * DESKEW_WORDS + 2 * skew_cycles;
    set_skew();
    setup_target(test_name);
    setup_resize_errors(test_name);
    setup_ranges(test_name);
    setup_rate(test_name);
    setup_line_faults(test_name);
    setup_ramps(test_name);
    setup_parity(test_name);
    setup_parity_rsz(test_name);
    setup_auto(test_name);
    setup_auto_cases(test_name);
    setup_pacing(test_name);
    setup_pause(test_name);
    setup_misconfig(test_name);
    setup_tod_test(test_name);
    setup_deskew(test_name);
    setup_transitions(test_name);
    setup_reset_pulse(test_name);
    setup_relock(test_name);
    setup_corners(test_name);

    bring_up();
    case (test_name)
      "top_hw_reset_mid_traffic": test_hw_reset();
      "top_tx_soft_reset": test_tx_soft_reset();
      "top_rx_soft_reset": test_rx_soft_reset();
      "top_bit_errors": test_bit_errors();
      "top_path_loss_regain": test_path_loss();
      "top_r2_1_clock_offset": test_clock_offset();
      "top_remove_most_delayed": test_remove_most_delayed();
      "top_skew_past_limit": test_skew_past_limit();
      "top_seq_wrap_in_ramp": test_seq_wrap_in_ramp();
      "top_jc_lost": test_jc_lost();
      "top_resize_80_8_80": test_resize_80_8_80();
      "top_resize_during_add": test_resize_during_add();
      "top_relock20": test_relock20();
      "top_long_8p_80s": test_long();
      default: begin
        group_found = 1'b0;
        -> group_go[0];
        @(groups_done);
        if (!group_found) test_traffic(1'b1);
      end
    endcase
    finish();
  end

  // Placed after the main sequence so that the processes before it keep
  // their random seeds
  initial begin
    bit handled;
    @(group_go[13]);
    run_deskew(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[14];
  end

  initial begin
    bit handled;
    @(group_go[14]);
    run_transitions(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[15];
  end

  initial begin
    bit handled;
    @(group_go[15]);
    run_reset_pulse(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[16];
  end

  initial begin
    bit handled;
    @(group_go[16]);
    run_relock(test_name, handled);
    group_found = handled;
    if (handled) -> groups_done;
    else -> group_go[17];
  end

  initial begin
    bit handled;
    @(group_go[17]);
    run_corners(test_name, handled);
    group_found = handled;
    -> groups_done;
  end

endmodule

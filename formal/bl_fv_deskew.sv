// Deskew harness: bl_deskew fed by a free writer per path. Each path writes
// consecutive {seq, word} positions from a free start, at its own free cadence,
// and every word carries its path index and position. With FREE_GAPS the
// writers also flag pauses and confirmed word 0s freely, and with FV_SEQ_JUMPS
// they may go on at any sequence number after a frame. A word that leaves
// valid must be the word of that path at the read pointer, and rows leave in
// pointer order except across a realignment.
module bl_fv_deskew
  import bl_pkg::*;
#(
    parameter  int unsigned NUM_PATHS    = 2,
    parameter  int unsigned FRAME_WORDS  = 16,
    parameter  int unsigned DESKEW_WORDS = 32,
    parameter  int unsigned GUARD        = 2,
    parameter  bit          FREE_GAPS    = 1'b0,
    localparam int unsigned WORD_W       = $clog2(FRAME_WORDS),
    localparam int unsigned POS_W        = SEQ_W + WORD_W
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [NUM_PATHS-1:0][POS_W-1:0] i_start_pos,
    input logic                            i_fixed,
    input logic [          3:0]            i_lat_words,
    input logic [NUM_PATHS-1:0]            i_wr_valid,
    input logic [NUM_PATHS-1:0]            i_locked,
    input logic [NUM_PATHS-1:0]            i_gap,
    input logic [NUM_PATHS-1:0]            i_confirm,
    input logic                            i_realign_req
);

  localparam int unsigned TAG_W = 11;
  localparam int unsigned SKEW_MAX = DESKEW_WORDS - 2 * GUARD - 6;

  // Configuration, held from reset
  logic       fixed_r;
  logic [3:0] lat_words_r;
  cfg_t       cfg;
  cmd_t       cmd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fixed_r     <= i_fixed;
      lat_words_r <= i_lat_words;
    end
  end

  always_comb begin
    cfg                = '0;
    cfg.rx_path_enable = MAX_PATHS'((1 << NUM_PATHS) - 1);
    cfg.deskew_fixed   = fixed_r;
    cfg.lat_frames     = 8'd1;
    cfg.lat_words      = 12'(lat_words_r);
    cfg.ref_member     = '0;
    cfg.guard_words    = 8'(GUARD);
    cfg.align_timeout  = 8'd2;
    cfg.slew_rows      = 8'd4;
    cmd                = '0;
`ifdef FV_PLACE_AHEAD
    // Minimum latency only, tied off so that the fixed-latency logic drops out
    cfg.deskew_fixed   = 1'b0;
`endif
  end

  // Writers: consecutive positions, tagged words
  logic [NUM_PATHS-1:0][   POS_W-1:0] pos_r;
  logic [NUM_PATHS-1:0]               locked_r;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] wr_data;
  logic [NUM_PATHS-1:0][   SEQ_W-1:0] wr_seq;
  logic [NUM_PATHS-1:0][  WORD_W-1:0] wr_word;
  logic [NUM_PATHS-1:0]               wr_gap;
  logic [NUM_PATHS-1:0]               wr_confirm;

  logic [NUM_PATHS-1:0][   POS_W-1:0] next_pos;
  logic [NUM_PATHS-1:0][   POS_W-1:0] line_pos;
  logic [NUM_PATHS-1:0]               jump;
  logic [NUM_PATHS-1:0][   SEQ_W-1:0] shift_r;

`ifdef FV_SEQ_JUMPS
  // After the last word of a frame a writer may go on at any sequence number,
  // as after a preset at the far end, and each path takes its jumps on its
  // own. The shift adds up a path's jumps, so the line position without them
  // keeps the skew of the lines. The next numbers are left undriven here, and
  // the jump tasks cut them to free values.
  logic [NUM_PATHS-1:0][SEQ_W-1:0] jump_seq;
`endif

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      next_pos[p] = pos_r[p] + 1'b1;
      jump[p]     = 1'b0;
`ifdef FV_SEQ_JUMPS
      if (i_wr_valid[p] && (pos_r[p][WORD_W-1:0] == '1) &&
          (jump_seq[p] != next_pos[p][POS_W-1:WORD_W])) begin
        jump[p]     = 1'b1;
        next_pos[p] = {jump_seq[p], WORD_W'(0)};
      end
`endif
      line_pos[p] = pos_r[p] - {shift_r[p], WORD_W'(0)};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!i_rst_n) pos_r[p] <= i_start_pos[p];
      else if (i_wr_valid[p]) pos_r[p] <= next_pos[p];
    end
  end

`ifdef FV_SEQ_JUMPS
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!i_rst_n) shift_r[p] <= '0;
      else if (jump[p])
        shift_r[p] <= shift_r[p] + next_pos[p][POS_W-1:WORD_W] - pos_r[p][POS_W-1:WORD_W] - 1'b1;
    end
  end
`else
  assign shift_r = '0;
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) locked_r <= '0;
    else locked_r <= i_locked;
  end

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      wr_data[p]              = '0;
      wr_data[p][TAG_W-1:0]   = {1'(p), pos_r[p][TAG_W-2:0]};
      {wr_seq[p], wr_word[p]} = pos_r[p];
      // As from the aligner: pauses in lock, confirmations at word 0
      wr_gap[p]     = FREE_GAPS && i_gap[p] && i_locked[p];
      wr_confirm[p] = FREE_GAPS && i_confirm[p] && i_locked[p] && (wr_word[p] == '0);
    end
  end

  // Design
  logic                               row_valid;
  logic [    SEQ_W-1:0]               row_seq;
  logic [   WORD_W-1:0]               row_word;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] row_data;
  logic [NUM_PATHS-1:0]               row_path_valid;
  logic                               aligned;
  logic [NUM_PATHS-1:0][  SKEW_W-1:0] skew;
  logic [NUM_PATHS-1:0]               in_window;
  logic [NUM_PATHS-1:0]               evt_oor;
  logic                               evt_realign;

  bl_deskew #(
      .NUM_PATHS   (NUM_PATHS),
      .FRAME_WORDS (FRAME_WORDS),
      .DESKEW_WORDS(DESKEW_WORDS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_cmd           (cmd),
      .i_wr_valid      (i_wr_valid),
      .i_wr_data       (wr_data),
      .i_wr_seq        (wr_seq),
      .i_wr_word       (wr_word),
      .i_wr_gap        (wr_gap),
      .i_wr_confirm    (wr_confirm),
      .i_locked        (i_locked),
      .i_id_ok         (i_locked),
      .i_members       (cfg.rx_path_enable[NUM_PATHS-1:0]),
      .i_parity        ('0),
      .i_realign_req   (i_realign_req),
      .o_row_valid     (row_valid),
      .o_row_seq       (row_seq),
      .o_row_word      (row_word),
      .o_row_data      (row_data),
      .o_row_path_valid(row_path_valid),
      .o_aligned       (aligned),
      .o_skew          (skew),
      .o_in_window     (in_window),
      .o_evt_oor       (evt_oor),
      .o_evt_realign   (evt_realign)
  );

  // Expected words at the read pointer
  logic [    POS_W-1:0] row_pos;
  logic [    POS_W-1:0] last_pos_r;
  logic                 last_valid_r;
  logic                 realign_seen_r;
  logic [NUM_PATHS-1:0] lane_ok;
  logic                 in_order;
  logic [    POS_W-1:0] skew_words;

  assign row_pos    = {row_seq, row_word};
  assign in_order   = !last_valid_r || realign_seen_r || (row_pos == last_pos_r + 1'b1);
  assign skew_words = (line_pos[0] - line_pos[1]);

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      lane_ok[p] = !row_path_valid[p] || (row_data[p][TAG_W-1:0] == {1'(p), row_pos[TAG_W-2:0]});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r   <= 1'b0;
      realign_seen_r <= 1'b0;
    end else begin
      if (row_valid) begin
        last_valid_r <= 1'b1;
        last_pos_r   <= row_pos;
      end
      if (row_valid) realign_seen_r <= evt_realign;
      else if (evt_realign) realign_seen_r <= 1'b1;
    end
  end

  // Invariants. Every pair of a path's run goes through the write pipeline into
  // the RAM in order, so the RAM holds the last pairs of the run up to the
  // oldest pending write, and every read in flight is of a pair held there.
  // They make the row checks inductive and hold in every run from reset.
  localparam int unsigned PAIRS = DESKEW_WORDS / 2;
  localparam int unsigned ROW_AW = $clog2(PAIRS);
  localparam int unsigned COUNT_W = ROW_AW + 1;
  localparam int unsigned RUN_W = ROW_AW + 2;
  localparam int unsigned PATH_CHECKS = 16;
  localparam int unsigned CTL_CHECKS = 7;

  function automatic logic [TAG_W-1:0] tag_of(input int unsigned path, input logic [POS_W-1:0] pos);
    return {1'(path), pos[TAG_W-2:0]};
  endfunction

  logic [ NUM_PATHS-1:0][PATH_CHECKS-1:0] path_inv;
  logic [ NUM_PATHS-1:0][      PAIRS-1:0] ram_inv;
  logic [CTL_CHECKS-1:0]                  ctl_inv;

  // Control side
  logic                                   placed;
  logic [     POS_W-1:0]                  ptr;
  logic [           1:0]                  rq_valid;
  logic [           1:0]                  rq_live;
  logic [           1:0][      POS_W-1:0] rq_pos;
  logic [           1:0][  NUM_PATHS-1:0] rq_flags;
  logic                                   second;
  logic                                   read_quiet;

  assign placed     = u_dut.u_ctl.placed_r;
  assign ptr        = u_dut.u_ctl.ptr_r;
  assign rq_valid   = u_dut.u_ctl.rq_valid_r;
  assign rq_live    = u_dut.u_ctl.rq_live_r;
  assign rq_pos     = u_dut.u_ctl.rq_pos_r;
  assign rq_flags   = u_dut.u_ctl.rq_flags_r;
  assign second     = u_dut.u_ctl.second_r;
  assign read_quiet = (rq_valid == '0) && !second && !row_valid;

  always_comb begin
    ctl_inv = '1;
    ctl_inv[0] = !(placed || u_dut.u_ctl.had_placed_r) ||
        ((u_dut.u_ctl.ptr_lo_r == ptr + POS_W'(2)) &&
         (u_dut.u_ctl.ptr_hi_r == ptr + POS_W'(DESKEW_WORDS)));
    ctl_inv[1] = !ptr[0] && !(rq_valid[0] && rq_valid[1]);
    ctl_inv[2] = (u_dut.u_ctl.u_place.place_r == '0) || !placed;
    ctl_inv[3] = !last_valid_r || placed || realign_seen_r || evt_realign;
    ctl_inv[4] = !last_valid_r || realign_seen_r || !placed || !read_quiet ||
        (ptr == last_pos_r + 1'b1);
    ctl_inv[5] = (!rq_valid[0] || !rq_live[0] || (ptr == rq_pos[0] + POS_W'(2))) &&
        (!rq_valid[1] || !rq_live[1] || (ptr == rq_pos[1] + POS_W'(2)));
    // No row has left since the last placement while the first row is awaited,
    // so a late start that moves R by a frame skips nothing
    ctl_inv[6] = !u_dut.u_ctl.first_row_r || !last_valid_r || realign_seen_r;
  end

  // Each path
  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_inv
    logic               hold_valid;
    logic [  POS_W-1:0] hold_pos;
    logic [  TAG_W-1:0] hold_tag;
    logic [  POS_W-1:0] wp;
    logic [  POS_W-1:0] wp_d;
    logic [  POS_W-1:0] start;
    logic [  POS_W-1:0] start_d;
    logic [  RUN_W-1:0] run;
    logic               row_req;
    logic               row_req_d;
    logic [ ROW_AW-1:0] row_addr;
    logic [ ROW_AW-1:0] row_addr_d;
    logic [  TAG_W-1:0] row_tag_lo;
    logic [  TAG_W-1:0] row_tag_hi;
    logic               wr_pend;
    logic [ ROW_AW-1:0] wr_row;
    logic [  TAG_W-1:0] wr_tag_lo;
    logic [  TAG_W-1:0] wr_tag_hi;
    logic               slot_write;
    logic               rd_pend;
    logic [ ROW_AW-1:0] rd_row;
    logic               rd_issue;
    logic [  TAG_W-1:0] rd_tag_lo;
    logic [  TAG_W-1:0] rd_tag_hi;
    logic [  TAG_W-1:0] high_tag;
    logic [  POS_W-1:0] next;
    logic [        1:0] pending;
    logic [  POS_W-1:0] ram_end;
    logic [  POS_W-1:0] read_back;
    logic [COUNT_W-1:0] ram_pairs_r;
    logic [  POS_W-1:0] held_back;
    logic               ram_full;

    assign hold_valid = u_dut.g_path[p].u_path.hold_valid_r;
    assign hold_pos   = {u_dut.g_path[p].u_path.hold_pair_r, 1'b0};
    assign hold_tag   = u_dut.g_path[p].u_path.hold_data_r[TAG_W-1:0];
    assign wp         = u_dut.g_path[p].u_path.wp_r;
    assign wp_d       = u_dut.g_path[p].u_path.wp_d_r;
    assign start      = u_dut.g_path[p].u_path.start_r;
    assign start_d    = u_dut.g_path[p].u_path.start_d_r;
    assign run        = u_dut.g_path[p].u_path.run_r;
    assign row_req    = u_dut.g_path[p].u_path.row_req_r;
    assign row_req_d  = u_dut.g_path[p].u_path.row_req_d_r;
    assign row_addr   = u_dut.g_path[p].u_path.row_addr_r;
    assign row_addr_d = u_dut.g_path[p].u_path.row_addr_d_r;
    assign row_tag_lo = u_dut.g_path[p].u_path.row_data_r[TAG_W-1:0];
    assign row_tag_hi = u_dut.g_path[p].u_path.row_data_r[ENTITY_W+:TAG_W];
    assign wr_pend    = u_dut.g_path[p].u_path.u_buffer.wr_pend_r;
    assign wr_row     = u_dut.g_path[p].u_path.u_buffer.wr_row_r;
    assign wr_tag_lo  = u_dut.g_path[p].u_path.u_buffer.wr_data_r[TAG_W-1:0];
    assign wr_tag_hi  = u_dut.g_path[p].u_path.u_buffer.wr_data_r[ENTITY_W+:TAG_W];
    assign slot_write = u_dut.g_path[p].u_path.u_buffer.slot_write_r;
    assign rd_pend    = u_dut.g_path[p].u_path.u_buffer.rd_pend_r;
    assign rd_row     = u_dut.g_path[p].u_path.u_buffer.rd_row_r;
    assign rd_issue   = u_dut.g_path[p].u_path.u_buffer.rd_issue_r;
    assign rd_tag_lo  = u_dut.g_path[p].u_path.u_buffer.u_ram.u_flops.o_rdata[TAG_W-1:0];
    assign rd_tag_hi  = u_dut.g_path[p].u_path.u_buffer.u_ram.u_flops.o_rdata[ENTITY_W+:TAG_W];
    assign high_tag   = u_dut.g_path[p].u_path.high_r[TAG_W-1:0];
    assign next       = pos_r[p];
    assign pending    = 2'(row_req) + 2'(row_req_d) + 2'(wr_pend);
    assign ram_end    = wp - POS_W'({pending, 1'b0});
    assign read_back  = ram_end - rq_pos[0];
    assign held_back  = POS_W'({ram_pairs_r, 1'b0}) + POS_W'({pending, 1'b0});
    assign ram_full   = (ram_pairs_r == COUNT_W'(PAIRS));

    // Pairs in the RAM since the run began, up to a full buffer
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) ram_pairs_r <= '0;
      else if (u_dut.g_path[p].u_path.u_buffer.write_now && (ram_pairs_r != COUNT_W'(PAIRS)))
        ram_pairs_r <= ram_pairs_r + 1'b1;
    end

    always_comb begin
      path_inv[p] = '1;
      // Pairing and run
      path_inv[p][0] = (ram_pairs_r <= COUNT_W'(PAIRS)) && !run[0] &&
          (run <= RUN_W'(DESKEW_WORDS)) && (start == wp - POS_W'(run));
      path_inv[p][1] = !hold_valid ||
          (next[0] && (hold_pos == next - 1'b1) && (hold_tag == tag_of(p, hold_pos)));
      path_inv[p][2] = (run != '0) || ((pending == '0) && (ram_pairs_r == '0));
      path_inv[p][3] = (run == '0) || ((wp == {next[POS_W-1:1], 1'b0}) && (hold_valid == next[0]));
      // A pause starts a new run, so with pauses the RAM holds at least the run.
      // The run starts of this cycle and the one before, and the start of the
      // kept range, are then only known to be inside what the RAM holds.
      if (!FREE_GAPS) begin
        path_inv[p][4] = (run == RUN_W'(DESKEW_WORDS)) ?
            (ram_pairs_r + COUNT_W'(pending) >= COUNT_W'(PAIRS)) :
            (ram_pairs_r == COUNT_W'(run >> 1) - COUNT_W'(pending));
        path_inv[p][5] = row_req ? (u_dut.g_path[p].u_path.restarted_r ||
            ((wp_d == wp - POS_W'(2)) && ((start_d == start) || (start_d == start - POS_W'(2))))) :
            ((wp_d == wp) && (start_d == start));
      end else begin
        path_inv[p][4] = (run == RUN_W'(DESKEW_WORDS)) ?
            (ram_pairs_r + COUNT_W'(pending) >= COUNT_W'(PAIRS)) :
            (POS_W'(run) <= held_back);
        path_inv[p][5] = row_req ? (u_dut.g_path[p].u_path.restarted_r ||
            ((wp_d == wp - POS_W'(2)) && (ram_full || (wp - start_d <= held_back)))) :
            ((wp_d == wp) && (start_d == start));
      end
      // Write pipeline
      path_inv[p][6] = !(row_req && row_req_d) && (!(wr_pend && row_req_d) || slot_write);
      path_inv[p][7] = !row_req ||
          ((row_addr == wp[ROW_AW:1] - 1'b1) && (row_tag_lo == tag_of(p, wp - POS_W'(2))) &&
           (row_tag_hi == tag_of(p, wp - 1'b1)));
      path_inv[p][8] = !row_req_d ||
          ((row_addr_d == wp[ROW_AW:1] - 1'b1) && (row_tag_lo == tag_of(p, wp - POS_W'(2))) &&
           (row_tag_hi == tag_of(p, wp - 1'b1)));
      path_inv[p][9] = !wr_pend ||
          ((wr_row == ram_end[ROW_AW:1]) && (wr_tag_lo == tag_of(p, ram_end)) &&
           (wr_tag_hi == tag_of(p, ram_end + 1'b1)));
      // Read pipeline
      path_inv[p][10] = (u_dut.u_ctl.slot_r == slot_write) && (rd_pend == rq_valid[0]) &&
          (rd_issue == rq_valid[1]);
      path_inv[p][11] = !rq_valid[0] || (!slot_write && (rd_row == rq_pos[0][ROW_AW:1]));
      path_inv[p][12] = !(rq_valid[0] && rq_flags[0][p]) ||
          (!read_back[0] && (read_back != '0) && (read_back <= POS_W'({ram_pairs_r, 1'b0})));
      path_inv[p][13] = !(rq_valid[1] && rq_flags[1][p]) ||
          ((rd_tag_lo == tag_of(p, rq_pos[1])) && (rd_tag_hi == tag_of(p, rq_pos[1] + 1'b1)));
      path_inv[p][14] = !(second && row_path_valid[p]) || (high_tag == tag_of(p, row_pos + 1'b1));
      // Without pauses no run is provisional and none is kept
      path_inv[p][15] = FREE_GAPS ?
          ((!u_dut.g_path[p].u_path.follows_r || u_dut.g_path[p].u_path.prev_valid_r) &&
           (!u_dut.g_path[p].u_path.prev_valid_r || ((run != '0) && (ram_full ||
            ((wp - u_dut.g_path[p].u_path.prev_start_r <= held_back) &&
             (!u_dut.g_path[p].u_path.follows_r ||
              (wp - u_dut.g_path[p].u_path.prev_start_r >= POS_W'(run)))))))) :
          (!u_dut.g_path[p].u_path.prev_valid_r && !u_dut.g_path[p].u_path.provisional_r);
    end

    // RAM rows
    for (genvar r = 0; r < PAIRS; r++) begin : g_row
      logic [ROW_AW-1:0] back;
      logic [ POS_W-1:0] held_pos;
      logic [ TAG_W-1:0] held_tag;

      assign back          = ram_end[ROW_AW:1] - 1'b1 - ROW_AW'(r);
      assign held_pos      = ram_end - POS_W'(2) - POS_W'({back, 1'b0});
      assign held_tag      = u_dut.g_path[p].u_path.u_buffer.u_ram.u_flops.mem[r][TAG_W-1:0];
      assign ram_inv[p][r] = (COUNT_W'(back) >= ram_pairs_r) || (held_tag == tag_of(p, held_pos));
    end
  end

  // Environment and checks
`ifdef FORMAL
  logic       fv_init_r = 1'b1;
  logic [6:0] fv_cycle_r = '0;

  always_ff @(posedge i_clk) begin
    fv_init_r <= 1'b0;
    if (fv_cycle_r != '1) fv_cycle_r <= fv_cycle_r + 1'b1;
  end

  always_comb begin
    if (fv_init_r)
      assume (!i_rst_n);
      else assume (i_rst_n);

`ifndef FV_ANY_LOCK
    // Paths lock once and stay locked
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (locked_r[p]) assume (i_locked[p]);
    end
`endif

`ifndef FV_ANY_SKEW
    // Skew within the range of the buffer, either way round
    assume ((skew_words <= POS_W'(SKEW_MAX)) || (-skew_words <= POS_W'(SKEW_MAX)));
`endif

`ifndef FV_ANY_REALIGN
    assume (!i_realign_req);
`endif

`ifdef FV_QUICK_LOCK
    // Both paths locked from the first cycle in minimum-latency mode, path 0
    // starting in one fixed frame and path 1 at any skew from it
    if (!i_rst_n) begin
      assume (i_start_pos[0][POS_W-1:WORD_W] == SEQ_W'(16'h0100));
      assume (!i_fixed);
    end
    assume (i_locked == '1);
`endif

`ifdef FV_START_SKEW
    // One start, path 1 that many words behind path 0 (ahead if negative)
    if (!i_rst_n) begin
      assume (i_start_pos[0] == POS_W'('h01003));
      assume (i_start_pos[1] == POS_W'('h01003) - POS_W'(`FV_START_SKEW));
    end
`endif

`ifdef FV_START_EITHER
    // One start, path 1 that many words behind or ahead of path 0
    if (!i_rst_n) begin
      assume (i_start_pos[0] == POS_W'('h01003));
      assume ((i_start_pos[1] == POS_W'('h01003) - POS_W'(`FV_START_EITHER)) ||
              (i_start_pos[1] == POS_W'('h01003) + POS_W'(`FV_START_EITHER)));
    end
`endif

`ifdef FV_FREE_REALIGN
    // The realignment is cut to a free value, but only a placed R realigns
    assume (!u_dut.u_ctl.realign || u_dut.u_ctl.placed_r);
`endif

`ifdef FV_FREE_PLACE
    // The placement's result is cut to a free value, but R is always placed
    // at a frame start
    assume (u_dut.u_ctl.u_place.place_r_pos[WORD_W-1:0] == '0);
`endif

`ifdef FV_FULL_RATE
    assume (i_wr_valid == '1);
`elsif FV_FULL_RATE_CYCLES
    // Writers at full rate until the first rows are due, free after
    if (fv_cycle_r < 7'(`FV_FULL_RATE_CYCLES)) assume (i_wr_valid == '1);
`endif
  end

  // The placement check leaves the rows to the other tasks, which keeps the
  // RAM out of its proof
`ifndef FV_PLACE_AHEAD
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !fv_init_r && row_valid) begin
      for (int p = 0; p < NUM_PATHS; p++) assert (lane_ok[p]);
      assert (in_order);
    end
  end
`endif

`ifdef FV_INVARIANTS
  always_comb begin
    if (i_rst_n && !fv_init_r) begin
      for (int i = 0; i < CTL_CHECKS; i++) assert (ctl_inv[i]);
      for (int p = 0; p < NUM_PATHS; p++) begin
        for (int i = 0; i < PATH_CHECKS; i++) assert (path_inv[p][i]);
        assert (ram_inv[p] == '1);
      end
    end
  end
`endif


`ifdef FV_PLACE_AHEAD
  // Placement in minimum latency: R at or ahead of the anchor's write position
  // less the guard, as a signed difference
  logic [POS_W-1:0] place_slack;
  logic             place_check;

  assign place_slack = u_dut.u_ctl.u_place.place_r_pos -
      (u_dut.u_ctl.u_place.i_wr_pos[u_dut.u_ctl.u_place.anchor_r] - u_dut.u_ctl.u_place.i_guard);
  assign place_check = u_dut.u_ctl.u_place.o_place && !u_dut.u_ctl.u_place.i_fixed &&
      u_dut.u_ctl.u_place.i_locked[u_dut.u_ctl.u_place.anchor_r];

  always_comb begin
    if (i_rst_n && !fv_init_r && place_check) assert (!place_slack[POS_W-1]);
  end

`ifdef FV_SEQ_JUMPS
  // Placements with the paths on either side of a jump, and one after a
  // placement that a jump has voided
  logic split;
  logic in_place_r;
  logic placed_now_r;
  logic jump_in_place_r;
  logic retaken_r;

  assign split = (shift_r[0] != shift_r[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_place_r      <= 1'b0;
      placed_now_r    <= 1'b0;
      jump_in_place_r <= 1'b0;
      retaken_r       <= 1'b0;
    end else begin
      in_place_r   <= (u_dut.u_ctl.u_place.place_r != '0);
      placed_now_r <= u_dut.u_ctl.u_place.o_place;
      if (u_dut.u_ctl.u_place.place_r == '0) jump_in_place_r <= 1'b0;
      else if (jump != '0) jump_in_place_r <= 1'b1;
      if (in_place_r && !placed_now_r && (u_dut.u_ctl.u_place.place_r == '0) && jump_in_place_r)
        retaken_r <= 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n && !fv_init_r) begin
      cover (place_check && split);
      cover (place_check && retaken_r);
      cover (place_check && split && u_dut.u_ctl.had_placed_r);
      cover (place_check && retaken_r && u_dut.u_ctl.had_placed_r);
    end
  end
`endif
`endif

  // First aligned row, with path 1 behind and with path 1 ahead
  logic [POS_W-1:0] start_diff;
  logic             path1_late_r;

  assign start_diff = i_start_pos[0] - i_start_pos[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) path1_late_r <= !start_diff[POS_W-1];
  end

`ifndef FV_PLACE_AHEAD
  always_comb begin
    if (i_rst_n && !fv_init_r) begin
      cover (row_valid && (row_path_valid == '1) && path1_late_r);
      cover (row_valid && (row_path_valid == '1) && !path1_late_r);
    end
  end
`endif

`else
  int unsigned sva_errors = 0;

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_lane
    property p_valid_word_not_stale;
      @(posedge i_clk) disable iff (!i_rst_n) (row_valid && row_path_valid[p]) |->
        (row_data[p][TAG_W-1:0] == {1'(p), row_pos[TAG_W-2:0]});
    endproperty
    a_valid_word_not_stale :
    assert property (p_valid_word_not_stale)
    else begin
      sva_errors++;
      $error("valid_word_not_stale failed");
    end
  end

  property p_rows_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) row_valid |-> in_order;
  endproperty
  a_rows_in_order :
  assert property (p_rows_in_order)
  else begin
    sva_errors++;
    $error("rows_in_order failed");
  end

  // Invariants of the induction
  property p_control_invariants;
    @(posedge i_clk) disable iff (!i_rst_n) ctl_inv == '1;
  endproperty
  a_control_invariants :
  assert property (p_control_invariants)
  else begin
    sva_errors++;
    $error("control_invariants failed: %b", ctl_inv);
  end

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_path_checks
    property p_path_invariants;
      @(posedge i_clk) disable iff (!i_rst_n) path_inv[p] == '1;
    endproperty
    a_path_invariants :
    assert property (p_path_invariants)
    else begin
      sva_errors++;
      $error("path_invariants failed on path %0d: %b", p, path_inv[p]);
    end

    property p_ram_invariants;
      @(posedge i_clk) disable iff (!i_rst_n) ram_inv[p] == '1;
    endproperty
    a_ram_invariants :
    assert property (p_ram_invariants)
    else begin
      sva_errors++;
      $error("ram_invariants failed on path %0d: %b", p, ram_inv[p]);
    end
  end
`endif

endmodule

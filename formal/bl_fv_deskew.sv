// Deskew harness: bl_deskew fed by a free writer per path. Each path writes
// consecutive {seq, word} positions from a free start, at its own free cadence,
// and every word carries its path index and position. A word that leaves valid
// must be the word of that path at the read pointer, and rows leave in pointer
// order except across a realignment.
module bl_fv_deskew
  import bl_pkg::*;
#(
    parameter  int unsigned NUM_PATHS    = 2,
    parameter  int unsigned FRAME_WORDS  = 16,
    parameter  int unsigned DESKEW_WORDS = 32,
    parameter  int unsigned GUARD        = 2,
    localparam int unsigned WORD_W       = $clog2(FRAME_WORDS),
    localparam int unsigned POS_W        = SEQ_W + WORD_W
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [NUM_PATHS-1:0][POS_W-1:0] i_start_pos,
    input logic                            i_fixed,
    input logic [          3:0]            i_lat_words,
    input logic [NUM_PATHS-1:0]            i_wr_valid,
    input logic [NUM_PATHS-1:0]            i_locked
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
  end

  // Writers: consecutive positions, tagged words
  logic [NUM_PATHS-1:0][   POS_W-1:0] pos_r;
  logic [NUM_PATHS-1:0]               locked_r;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] wr_data;
  logic [NUM_PATHS-1:0][   SEQ_W-1:0] wr_seq;
  logic [NUM_PATHS-1:0][  WORD_W-1:0] wr_word;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!i_rst_n) pos_r[p] <= i_start_pos[p];
      else if (i_wr_valid[p]) pos_r[p] <= pos_r[p] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) locked_r <= '0;
    else locked_r <= i_locked;
  end

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      wr_data[p]              = '0;
      wr_data[p][TAG_W-1:0]   = {1'(p), pos_r[p][TAG_W-2:0]};
      {wr_seq[p], wr_word[p]} = pos_r[p];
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
      .i_locked        (i_locked),
      .i_id_ok         (i_locked),
      .i_members       (cfg.rx_path_enable[NUM_PATHS-1:0]),
      .i_realign_req   (1'b0),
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
  assign skew_words = (pos_r[0] - pos_r[1]);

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

    // Paths lock once and stay locked
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (locked_r[p]) assume (i_locked[p]);
    end

    // Skew within the range of the buffer, either way round
    assume ((skew_words <= POS_W'(SKEW_MAX)) || (-skew_words <= POS_W'(SKEW_MAX)));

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

`ifdef FV_FULL_RATE
    assume (i_wr_valid == '1);
`elsif FV_FULL_RATE_CYCLES
    // Writers at full rate until the first rows are due, free after
    if (fv_cycle_r < 7'(`FV_FULL_RATE_CYCLES)) assume (i_wr_valid == '1);
`endif
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !fv_init_r && row_valid) begin
      for (int p = 0; p < NUM_PATHS; p++) assert (lane_ok[p]);
      assert (in_order);
    end
  end

  // First aligned row, with path 1 behind and with path 1 ahead
  logic [POS_W-1:0] start_diff;
  logic             path1_late_r;

  assign start_diff = i_start_pos[0] - i_start_pos[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) path1_late_r <= !start_diff[POS_W-1];
  end

  always_comb begin
    if (i_rst_n && !fv_init_r) begin
      cover (row_valid && (row_path_valid == '1) && path1_late_r);
      cover (row_valid && (row_path_valid == '1) && !path1_late_r);
    end
  end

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
`endif

endmodule

// Differential delay removal. Each path writes its aligned words into its own
// buffer at {seq, word}, and one read pointer R reads the same address of every
// path, so the rows that leave hold the words that were sent together. A word
// is passed as valid only while its path's write position is inside the window
// around R, which holds at any buffer size, down to a single frame. The parity
// path in force counts as a member everywhere in the deskew.
module bl_deskew
  import bl_pkg::*;
#(
    parameter  int unsigned NUM_PATHS    = 8,
    parameter  int unsigned FRAME_WORDS  = 512,
    parameter  int unsigned DESKEW_WORDS = 4096,
    localparam int unsigned WORD_W       = $clog2(FRAME_WORDS)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  cfg_t                               i_cfg,
    input  cmd_t                               i_cmd,
    input  logic [NUM_PATHS-1:0]               i_wr_valid,
    input  logic [NUM_PATHS-1:0][ENTITY_W-1:0] i_wr_data,
    input  logic [NUM_PATHS-1:0][   SEQ_W-1:0] i_wr_seq,
    input  logic [NUM_PATHS-1:0][  WORD_W-1:0] i_wr_word,
    input  logic [NUM_PATHS-1:0]               i_wr_gap,
    input  logic [NUM_PATHS-1:0]               i_wr_confirm,
    input  logic [NUM_PATHS-1:0]               i_locked,
    input  logic [NUM_PATHS-1:0]               i_id_ok,
    input  logic [NUM_PATHS-1:0]               i_members,
    input  par_t                               i_parity,
    input  logic                               i_realign_req,
    output logic                               o_row_valid,
    output logic [    SEQ_W-1:0]               o_row_seq,
    output logic [   WORD_W-1:0]               o_row_word,
    output logic [NUM_PATHS-1:0][ENTITY_W-1:0] o_row_data,
    output logic [NUM_PATHS-1:0]               o_row_path_valid,
    output logic                               o_aligned,
    output logic [NUM_PATHS-1:0][  SKEW_W-1:0] o_skew,
    output logic [NUM_PATHS-1:0]               o_in_window,
    output logic [NUM_PATHS-1:0]               o_evt_oor,
    output logic                               o_evt_realign
);

  localparam int unsigned POS_W = SEQ_W + WORD_W;
  localparam int unsigned ROW_AW = $clog2(DESKEW_WORDS) - 1;

  logic [NUM_PATHS-1:0][POS_W-1:0] wr_pos;
  logic [NUM_PATHS-1:0][POS_W-1:0] word_pos;
  logic [NUM_PATHS-1:0][POS_W-1:0] run_start;
  logic [NUM_PATHS-1:0]            frame_tick;
  logic [NUM_PATHS-1:0]            path_valid;
  logic [NUM_PATHS-1:0]            path_valid_high;
  logic [NUM_PATHS-1:0]            parity_mask_r;
  logic                            parity_on_r;
  logic                            mask_empty_r;
  logic                            parity_on_nxt;
  logic [NUM_PATHS-1:0]            members;
  logic [NUM_PATHS-1:0]            late;
  logic [NUM_PATHS-1:0]            early;
  logic [NUM_PATHS-1:0]            spare;
  logic [NUM_PATHS-1:0]            provisional;
  logic [NUM_PATHS-1:0]            jumped;
  logic [NUM_PATHS-1:0]            relocated;
  logic [    POS_W-1:0]            guard;
  logic [NUM_PATHS-1:0]            rd_ret;
  logic [    POS_W-1:0]            ptr;
  logic [    POS_W-1:0]            ptr_lo;
  logic [    POS_W-1:0]            ptr_hi;
  logic [    POS_W-1:0]            ptr_spare;
  logic [    POS_W-1:0]            win_lo;
  logic [    POS_W-1:0]            win_hi;
  logic                            rd_req;
  logic [   ROW_AW-1:0]            rd_row;
  logic                            out_second;
  logic [NUM_PATHS-1:0][POS_W-1:0] margin;
  logic [    POS_W-1:0]            base;
  logic [    POS_W-1:0]            limit;
  logic [NUM_PATHS-1:0]            lock_set;
  logic [NUM_PATHS-1:0]            active;
  logic                            fit_members;
  logic [NUM_PATHS-1:0]            fit_standby;
  logic [    POS_W-1:0]            room_max;
  logic [    POS_W-1:0]            room_lim;
  logic [    POS_W-1:0]            pace_pos;

  // Members with the parity path. The parity mask is registered to keep its
  // decoder out of the read decision, so it takes effect a cycle after the mask.
  logic unused_parity;

  assign unused_parity = ^i_parity.rsv;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!i_rst_n) parity_mask_r[p] <= 1'b0;
      else parity_mask_r[p] <= i_parity.valid && (32'(i_parity.idx) == p);
    end
  end

  assign parity_on_nxt = i_parity.valid && (32'(i_parity.idx) < NUM_PATHS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) parity_on_r <= 1'b0;
    else parity_on_r <= parity_on_nxt;
  end

  // Until the merge has given a mask, every path counts as a member, so that
  // R holds for a late path in the first aligned frame as well. The flag is a
  // register for the same reason as the parity mask.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mask_empty_r <= 1'b1;
    else mask_empty_r <= (i_members == '0) && !parity_on_nxt;
  end

  assign members = i_members | parity_mask_r | {NUM_PATHS{mask_empty_r}};

  // Per-path buffers
  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_path
    bl_deskew_path #(
        .FRAME_WORDS (FRAME_WORDS),
        .DESKEW_WORDS(DESKEW_WORDS)
    ) u_path (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_enable     (i_cfg.rx_path_enable[p]),
        .i_wr_valid   (i_wr_valid[p]),
        .i_wr_data    (i_wr_data[p]),
        .i_wr_seq     (i_wr_seq[p]),
        .i_wr_word    (i_wr_word[p]),
        .i_wr_gap     (i_wr_gap[p]),
        .i_wr_confirm (i_wr_confirm[p]),
        .i_locked     (i_locked[p]),
        .i_id_ok      (i_id_ok[p]),
        .i_guard      (guard),
        .i_ptr        (ptr),
        .i_ptr_lo     (ptr_lo),
        .i_ptr_hi     (ptr_hi),
        .i_ptr_spare  (ptr_spare),
        .i_win_lo     (win_lo),
        .i_win_hi     (win_hi),
        .i_rd_req     (rd_req),
        .i_rd_row     (rd_row),
        .i_out_second (out_second),
        .o_rd_ret     (rd_ret[p]),
        .o_word       (o_row_data[p]),
        .o_wr_pos     (wr_pos[p]),
        .o_word_pos   (word_pos[p]),
        .o_run_start  (run_start[p]),
        .o_frame_tick (frame_tick[p]),
        .o_valid      (path_valid[p]),
        .o_valid_high (path_valid_high[p]),
        .o_late       (late[p]),
        .o_early      (early[p]),
        .o_spare      (spare[p]),
        .o_provisional(provisional[p]),
        .o_jumped     (jumped[p]),
        .o_relocated  (relocated[p])
    );
  end

  // Skew measurement
  bl_deskew_skew #(
      .NUM_PATHS(NUM_PATHS),
      .POS_W    (POS_W)
  ) u_skew (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_pos     (word_pos),
      .i_frame_tick (frame_tick),
      .i_base       (base),
      .i_limit      (limit),
      .i_locked     (lock_set),
      .i_members    (members),
      .i_active     (active),
      .i_pace_pos   (pace_pos),
      .i_room_lim   (room_lim),
      .o_margin     (margin),
      .o_skew       (o_skew),
      .o_fit_members(fit_members),
      .o_fit_standby(fit_standby),
      .o_room_max   (room_max)
  );

  // Read pointer and modes
  bl_deskew_ctl #(
      .NUM_PATHS   (NUM_PATHS),
      .FRAME_WORDS (FRAME_WORDS),
      .DESKEW_WORDS(DESKEW_WORDS)
  ) u_ctl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_cmd           (i_cmd),
      .i_locked        (i_locked),
      .i_id_ok         (i_id_ok),
      .i_members       (members),
      .i_parity_on     (parity_on_r),
      .i_realign_req   (i_realign_req),
      .i_wr_valid      (i_wr_valid),
      .i_wr_pos        (wr_pos),
      .i_word_pos      (word_pos),
      .i_run_start     (run_start),
      .i_valid         (path_valid),
      .i_valid_high    (path_valid_high),
      .i_late          (late),
      .i_early         (early),
      .i_spare         (spare),
      .i_provisional   (provisional),
      .i_jumped        (jumped),
      .i_relocated     (relocated),
      .i_wr_gap        (i_wr_gap),
      .i_wr_confirm    (i_wr_confirm),
      .i_rd_ret        (rd_ret[0]),
      .i_margin        (margin),
      .i_fit_members   (fit_members),
      .i_fit_standby   (fit_standby),
      .i_room_max      (room_max),
      .o_base          (base),
      .o_limit         (limit),
      .o_room_lim      (room_lim),
      .o_pace_pos      (pace_pos),
      .o_guard         (guard),
      .o_lock_set      (lock_set),
      .o_active        (active),
      .o_ptr           (ptr),
      .o_ptr_lo        (ptr_lo),
      .o_ptr_hi        (ptr_hi),
      .o_ptr_spare     (ptr_spare),
      .o_win_lo        (win_lo),
      .o_win_hi        (win_hi),
      .o_rd_req        (rd_req),
      .o_rd_row        (rd_row),
      .o_out_second    (out_second),
      .o_row_valid     (o_row_valid),
      .o_row_seq       (o_row_seq),
      .o_row_word      (o_row_word),
      .o_row_path_valid(o_row_path_valid),
      .o_aligned       (o_aligned),
      .o_in_window     (o_in_window),
      .o_evt_oor       (o_evt_oor),
      .o_evt_realign   (o_evt_realign)
  );

  // Assertions
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  initial begin
    assert (DESKEW_WORDS >= FRAME_WORDS && (DESKEW_WORDS & (DESKEW_WORDS - 1)) == 0)
    else $fatal(1, "bl_deskew: DESKEW_WORDS must be a power of two no smaller than FRAME_WORDS");
  end

  property p_paths_in_step;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) rd_ret == {NUM_PATHS{rd_ret[0]}};
  endproperty
  a_paths_in_step :
  assert property (p_paths_in_step);
`endif

endmodule

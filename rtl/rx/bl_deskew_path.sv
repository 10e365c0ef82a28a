// Write side and buffer of one deskew path. Words from the aligner are paired
// and written as one row at {seq, word} modulo DESKEW_WORDS, and the path keeps
// its write position Wp and the start of its current unbroken run of writes.
// A pause in lock ends the run and starts a provisional one, and we keep the
// range of the run before it. Every cycle the path compares all of this with
// the common read pointers, so the control knows for the next row whether each
// word of this path's pair is present, overwritten or outside the window.
module bl_deskew_path
  import bl_pkg::*;
#(
    parameter  int unsigned FRAME_WORDS  = 512,
    parameter  int unsigned DESKEW_WORDS = 4096,
    localparam int unsigned WORD_W       = $clog2(FRAME_WORDS),
    localparam int unsigned POS_W        = SEQ_W + WORD_W,
    localparam int unsigned ROW_AW       = $clog2(DESKEW_WORDS) - 1,
    localparam int unsigned RUN_W        = $clog2(DESKEW_WORDS) + 1
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_enable,
    // write stream from the aligner
    input  logic                i_wr_valid,
    input  logic [ENTITY_W-1:0] i_wr_data,
    input  logic [   SEQ_W-1:0] i_wr_seq,
    input  logic [  WORD_W-1:0] i_wr_word,
    input  logic                i_wr_gap,
    input  logic                i_wr_confirm,
    input  logic                i_locked,
    input  logic                i_id_ok,
    input  logic [   POS_W-1:0] i_guard,
    // read pointers: R, R + 2, R + DESKEW_WORDS, R + guard + spare
    input  logic [   POS_W-1:0] i_ptr,
    input  logic [   POS_W-1:0] i_ptr_lo,
    input  logic [   POS_W-1:0] i_ptr_hi,
    input  logic [   POS_W-1:0] i_ptr_spare,
    // window edges in word positions, for the positions of two cycles ago
    input  logic [   POS_W-1:0] i_win_lo,
    input  logic [   POS_W-1:0] i_win_hi,
    // row reads
    input  logic                i_rd_req,
    input  logic [  ROW_AW-1:0] i_rd_row,
    input  logic                i_out_second,
    output logic                o_rd_ret,
    output logic [ENTITY_W-1:0] o_word,
    // position and checks
    output logic [   POS_W-1:0] o_wr_pos,
    output logic [   POS_W-1:0] o_word_pos,
    output logic [   POS_W-1:0] o_run_start,
    output logic                o_frame_tick,
    output logic                o_valid,
    output logic                o_valid_high,
    output logic                o_late,
    output logic                o_early,
    output logic                o_spare,
    output logic                o_provisional,
    output logic                o_jumped,
    output logic                o_relocated
);

  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(DESKEW_WORDS);
  localparam int unsigned PERIOD_W = 16;
  localparam logic [PERIOD_W-1:0] PERIOD_MAX = '1;

  // Pair assembly
  logic                  hold_valid_r;
  logic [  ENTITY_W-1:0] hold_data_r;
  logic [     POS_W-2:0] hold_pair_r;
  logic                  hold_break_r;
  logic                  hold_locked_r;
  logic                  hold_gap_r;
  logic                  hold_confirm_r;
  logic [     POS_W-1:0] in_pos;
  logic                  in_break;
  logic                  pair_done;
  logic [     POS_W-1:0] pair_pos;
  logic [     POS_W-1:0] pair_end;
  logic                  pair_break;
  logic                  pair_locked;
  logic                  pair_joins;
  logic                  pair_first;
  logic                  pause_low;
  logic                  pause_high;
  logic                  pause_confirmed;
  logic [     POS_W-1:0] prev_behind;
  logic                  prev_long;
  logic [     POS_W-1:0] prev_floor;

  // Run state
  logic [     POS_W-1:0] wp_r;
  logic [     POS_W-1:0] start_r;
  logic [     RUN_W-1:0] run_r;
  logic                  confirmed_r;
  logic                  provisional_r;
  logic                  follows_r;

  // Range of the run that a pause ended, kept valid
  logic                  prev_valid_r;
  logic [     POS_W-1:0] prev_start_r;
  logic [     POS_W-1:0] prev_end_r;
  logic [     POS_W-1:0] prev_end_high_r;

  // Run state as the buffer holds it at the read
  logic [     POS_W-1:0] wp_d_r;
  logic [     POS_W-1:0] start_d_r;
  logic                  confirmed_d_r;
  logic                  provisional_d_r;
  logic                  restarted_r;

  // Buffer write, two cycles behind the run state
  logic [2*ENTITY_W-1:0] row_data_r;
  logic [    ROW_AW-1:0] row_addr_r;
  logic [    ROW_AW-1:0] row_addr_d_r;
  logic                  row_req_r;
  logic                  row_req_d_r;

  // Buffer read
  logic                  ram_rd_valid;
  logic [2*ENTITY_W-1:0] ram_rd_data;
  logic [  ENTITY_W-1:0] high_r;

  // Pointer checks
  logic [     POS_W-1:0] diff_lo;
  logic [     POS_W-1:0] diff_hi;
  logic [     POS_W-1:0] diff_run;
  logic [     POS_W-1:0] diff_run_d;
  logic [     POS_W-1:0] diff_spare;
  logic [     POS_W-1:0] diff_prev_start;
  logic [     POS_W-1:0] diff_prev_end;
  logic [     POS_W-1:0] diff_prev_end_high;
  logic                  window_ok;
  logic                  run_ok;
  logic                  prev_ok;
  logic [     POS_W-1:0] diff_win_lo;
  logic [     POS_W-1:0] diff_win_hi;
  logic [     POS_W-1:0] word_pos_d1_r;
  logic [     POS_W-1:0] word_pos_d2_r;

  // Own cadence against the previous frame
  logic                  frame_start;
  logic [  PERIOD_W-1:0] since_r;
  logic [  PERIOD_W-1:0] period_r;
  logic                  period_ok_r;
  logic                  framed_r;
  logic                  paused_r;
  logic                  in_step_r;
  logic                  armed_r;
  logic                  early_tick_r;
  logic [  PERIOD_W-1:0] due_r;
  logic [     POS_W-1:0] expect_r;
  logic [     POS_W-1:0] tick_end_r;
  logic                  checked_r;
  logic [     POS_W-1:0] ahead_r;
  logic [     POS_W-1:0] beyond_hi;
  logic [     POS_W-1:0] beyond_lo;
  logic                  frame_ok;
  logic [  PERIOD_W-1:0] period_nxt;
  logic                  period_ok_nxt;

  // Pair assembly
  assign in_pos   = {i_wr_seq, i_wr_word};
  assign in_break = i_locked & ~i_id_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else if (i_wr_valid) begin
      hold_valid_r <= ~in_pos[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_pair_r    <= '0;
      hold_break_r   <= 1'b0;
      hold_locked_r  <= 1'b0;
      hold_gap_r     <= 1'b0;
      hold_confirm_r <= 1'b0;
    end else if (i_wr_valid && !in_pos[0]) begin
      hold_pair_r    <= in_pos[POS_W-1:1];
      hold_break_r   <= in_break;
      hold_locked_r  <= i_locked;
      hold_gap_r     <= i_wr_gap;
      hold_confirm_r <= i_wr_confirm;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid && !in_pos[0]) hold_data_r <= i_wr_data;
  end

  assign pair_done   = i_wr_valid & in_pos[0] & hold_valid_r & (hold_pair_r == in_pos[POS_W-1:1]);
  assign pair_pos    = {in_pos[POS_W-1:1], 1'b0};
  assign pair_end    = {in_pos[POS_W-1:1] + 1'b1, 1'b0};
  assign pair_break  = in_break | hold_break_r;
  assign pair_locked = i_locked | hold_locked_r;
  assign pair_joins  = (pair_pos == wp_r);

  // Pause before the pair or between its words, and word 0 of a frame
  assign pair_first      = (in_pos[WORD_W-1:1] == '0);
  assign pause_low       = hold_gap_r;
  assign pause_high      = i_wr_gap & ~hold_gap_r;
  assign pause_confirmed = pause_low & pair_first & hold_confirm_r;
  assign prev_behind     = pair_pos - prev_end_r;
  assign prev_long       = (start_r - prev_start_r) >= POS_W'(DESKEW_WORDS);
  assign prev_floor      = pair_pos - POS_W'(DESKEW_WORDS);

  // Run state. A pair from a disabled frame ends the run, and any pair that
  // does not follow the last one starts a new run.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wp_r          <= '0;
      start_r       <= '0;
      run_r         <= '0;
      confirmed_r   <= 1'b0;
      provisional_r <= 1'b0;
      follows_r     <= 1'b0;
    end else if (pair_done) begin
      wp_r <= pair_end;
      if (pair_break) begin
        start_r       <= pair_end;
        run_r         <= '0;
        confirmed_r   <= 1'b0;
        provisional_r <= 1'b0;
        follows_r     <= 1'b0;
      end else if (!pair_joins || (provisional_r && !pair_locked)) begin
        start_r       <= pair_pos;
        run_r         <= RUN_W'(2);
        confirmed_r   <= pair_locked & ~provisional_r;
        provisional_r <= provisional_r & pair_locked;
        follows_r     <= 1'b0;
      end else if (pause_low || pause_high) begin
        // The words after a pause wait for the next word 0 of the path.
        start_r       <= pair_pos;
        run_r         <= RUN_W'(2);
        confirmed_r   <= pause_confirmed;
        provisional_r <= ~pause_confirmed;
        follows_r     <= confirmed_r;
      end else if (provisional_r && pair_first && !hold_confirm_r) begin
        // A word 0 that does not confirm leaves the words before it out for good.
        start_r   <= pair_pos;
        run_r     <= RUN_W'(2);
        follows_r <= 1'b0;
      end else begin
        // Once the run fills the buffer its start follows the overwrites.
        if (run_r != RUN_FULL) run_r <= run_r + RUN_W'(2);
        else start_r <= start_r + POS_W'(2);
        if (provisional_r) begin
          confirmed_r   <= pair_first;
          provisional_r <= ~pair_first;
        end else begin
          confirmed_r <= confirmed_r | pair_locked;
        end
      end
    end
  end

  // Kept range. A pause ends a confirmed run at the last word before it, and
  // a run that followed the kept range on from it extends that range. A break
  // of a confirmed run drops it, as it drops the run, and so does a new run
  // that starts inside or behind it. An extended range keeps at most the last
  // DESKEW_WORDS words, which are all the buffer can still hold, so that it
  // never spans half the position space, where the compares with R would wrap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r    <= 1'b0;
      prev_start_r    <= '0;
      prev_end_r      <= '0;
      prev_end_high_r <= '0;
    end else if (pair_done) begin
      if (pair_break) begin
        if (confirmed_r) prev_valid_r <= 1'b0;
      end else if (!pair_joins) begin
        if (prev_behind[POS_W-1]) prev_valid_r <= 1'b0;
      end else if ((pause_low || pause_high) && confirmed_r) begin
        prev_valid_r    <= 1'b1;
        if (!follows_r) prev_start_r <= start_r;
        else if (prev_long) prev_start_r <= prev_floor;
        prev_end_r      <= pause_low ? pair_pos : pair_end;
        prev_end_high_r <= pair_pos;
      end
    end
  end

  // The buffer write trails the run state by three or four cycles and a read
  // reaches the RAM one cycle after its request, so the RAM holds at the read
  // exactly the pairs of the run state one cycle before the check. We keep
  // that copy for the hard limits. A run that restarted in that cycle makes
  // its older words invalid at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wp_d_r          <= '0;
      start_d_r       <= '0;
      confirmed_d_r   <= 1'b0;
      provisional_d_r <= 1'b0;
      restarted_r     <= 1'b0;
    end else begin
      wp_d_r          <= wp_r;
      start_d_r       <= start_r;
      confirmed_d_r   <= confirmed_r;
      provisional_d_r <= provisional_r;
      restarted_r     <= pair_done & (pair_break | ~pair_joins);
    end
  end

  assign frame_start  = pair_done & (i_wr_word[WORD_W-1:1] == '0) & i_locked;
  assign o_frame_tick = frame_start;

  // Own cadence. At each word 0 pair in lock we predict, from the period of
  // the last frame in step, when the next one is due and where the path will
  // be. A path whose line delivers faster is more than the guard past that
  // position when the time comes (o_jumped). Only frames in step update the
  // period, so a line that keeps delivering faster shows it at every check,
  // and a frame with a pause neither updates it nor is checked.
  assign frame_ok = framed_r & ~paused_r & (since_r != PERIOD_MAX);

  always_comb begin
    period_nxt    = period_r;
    period_ok_nxt = period_ok_r;
    if (frame_ok && (in_step_r || !period_ok_r)) begin
      period_nxt    = since_r;
      period_ok_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable || !i_locked) begin
      since_r      <= '0;
      period_r     <= '0;
      period_ok_r  <= 1'b0;
      framed_r     <= 1'b0;
      paused_r     <= 1'b0;
      in_step_r    <= 1'b0;
      armed_r      <= 1'b0;
      early_tick_r <= 1'b0;
      due_r        <= '0;
      expect_r     <= '0;
      tick_end_r   <= '0;
      checked_r    <= 1'b0;
      ahead_r      <= '0;
      o_jumped     <= 1'b0;
    end else begin
      if (since_r != PERIOD_MAX) since_r <= since_r + 1'b1;
      checked_r <= 1'b0;

      // Word 0 pair: arm the next check unless this one is still pending
      if (frame_start) begin
        since_r    <= PERIOD_W'(1);
        framed_r   <= 1'b1;
        paused_r   <= 1'b0;
        in_step_r  <= 1'b0;
        tick_end_r <= pair_end;
        if (armed_r) begin
          early_tick_r <= 1'b1;
        end else begin
          period_r    <= period_nxt;
          period_ok_r <= period_ok_nxt;
          armed_r     <= period_ok_nxt;
          due_r       <= period_nxt - 1'b1;
          expect_r    <= pair_end + POS_W'(FRAME_WORDS);
        end
      end

      // Prediction due: how far past its expected position the path is
      if (armed_r) begin
        if (due_r != '0) begin
          due_r <= due_r - 1'b1;
        end else begin
          armed_r   <= 1'b0;
          checked_r <= 1'b1;
          ahead_r   <= o_word_pos - expect_r;
        end
      end

      // A word 0 pair that came before its check arms the next one from itself
      if (checked_r) begin
        o_jumped <= ~beyond_hi[POS_W-1];
        if (early_tick_r) begin
          early_tick_r <= 1'b0;
          armed_r      <= (period_r > since_r);
          due_r        <= period_r - since_r;
          expect_r     <= tick_end_r + POS_W'(FRAME_WORDS);
        end else begin
          in_step_r <= beyond_hi[POS_W-1] & ~beyond_lo[POS_W-1];
        end
      end

      // A pause leaves the frame out of the history
      if (i_wr_valid && i_wr_gap) begin
        paused_r     <= 1'b1;
        armed_r      <= 1'b0;
        early_tick_r <= 1'b0;
        o_jumped     <= 1'b0;
      end
    end
  end

  assign beyond_hi = ahead_r - i_guard - POS_W'(1);
  assign beyond_lo = ahead_r + i_guard;

  // Buffer write. The request goes out two cycles after the run state has
  // moved, so that a read judged on the old state is issued before the write
  // and a read judged on the new state after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_req_r   <= 1'b0;
      row_req_d_r <= 1'b0;
    end else begin
      row_req_r   <= pair_done;
      row_req_d_r <= row_req_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_addr_r   <= '0;
      row_addr_d_r <= '0;
    end else begin
      if (pair_done) row_addr_r <= pair_pos[ROW_AW:1];
      row_addr_d_r <= row_addr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_done) row_data_r <= {i_wr_data, hold_data_r};
  end

  bl_ram_2slot #(
      .WIDTH(ENTITY_W),
      .DEPTH(DESKEW_WORDS)
  ) u_buffer (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(row_req_d_r),
      .i_wr_row  (row_addr_d_r),
      .i_wr_data (row_data_r),
      .i_rd_valid(i_rd_req),
      .i_rd_row  (i_rd_row),
      .o_rd_valid(ram_rd_valid),
      .o_rd_data (ram_rd_data)
  );

  // Read data: the low word leaves first, the high word in the next row
  always_ff @(posedge i_clk) begin
    if (ram_rd_valid) begin
      o_word <= ram_rd_data[ENTITY_W-1:0];
      high_r <= ram_rd_data[2*ENTITY_W-1:ENTITY_W];
    end else if (i_out_second) begin
      o_word <= high_r;
    end
  end

  assign o_rd_ret = ram_rd_valid;

  // Pointer checks for the pair at R, all modulo 2^POS_W
  assign diff_lo    = wp_d_r - i_ptr_lo;
  assign diff_hi    = i_ptr_hi - wp_d_r;
  assign diff_run   = i_ptr - start_r;
  assign diff_run_d = i_ptr - start_d_r;
  assign diff_spare = wp_r - i_ptr_spare;
  assign diff_prev_start = i_ptr - prev_start_r;
  assign diff_prev_end = i_ptr - prev_end_r;
  assign diff_prev_end_high = i_ptr - prev_end_high_r;

  // Window check on the word position of the same cycle as the edges
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_pos_d1_r <= '0;
      word_pos_d2_r <= '0;
    end else begin
      word_pos_d1_r <= o_word_pos;
      word_pos_d2_r <= word_pos_d1_r;
    end
  end

  assign diff_win_lo = word_pos_d2_r - i_win_lo;
  assign diff_win_hi = i_win_hi - word_pos_d2_r;

  // The window decides range and validity. The hard limits say whether the
  // pair at R is really in the RAM when it is read. While R keeps pace they
  // hold wherever the window does, so they only gate validity, except that an
  // overwritten pair also alarms. A word at R is then valid in the confirmed
  // run or in the kept range, which can end between the two words of a pair.
  assign window_ok = i_enable & ~diff_lo[POS_W-1] & ~diff_hi[POS_W-1] & ~diff_win_lo[POS_W-1] &
                     ~diff_win_hi[POS_W-1];
  assign run_ok = confirmed_r & confirmed_d_r & ~diff_run_d[POS_W-1] &
                  ~(restarted_r & diff_run[POS_W-1]);
  assign prev_ok = prev_valid_r & ~diff_prev_start[POS_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid      <= 1'b0;
      o_valid_high <= 1'b0;
      o_late       <= 1'b0;
      o_early      <= 1'b0;
      o_spare      <= 1'b0;
    end else begin
      o_late       <= diff_win_lo[POS_W-1];
      o_early      <= diff_hi[POS_W-1] | diff_win_hi[POS_W-1];
      o_spare      <= ~diff_spare[POS_W-1];
      o_valid      <= window_ok & (run_ok | (prev_ok & diff_prev_end[POS_W-1]));
      o_valid_high <= window_ok & (run_ok | (prev_ok & diff_prev_end_high[POS_W-1]));
    end
  end

  // Pair at R in a provisional run. The flag stays up for the cycle after a
  // confirmation, because the valid flag waits for confirmed_d_r as well, and
  // the control would otherwise read the pair one cycle too early.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_provisional <= 1'b0;
    else o_provisional <= (provisional_r | provisional_d_r) & ~diff_run[POS_W-1];
  end

  // Word-exact write position for pacing and offsets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_word_pos <= '0;
    else if (i_wr_valid) o_word_pos <= in_pos + 1'b1;
  end

  assign o_wr_pos    = wp_r;
  assign o_run_start = start_r;

  // Write position moved to a pair that does not follow the last one, as at a
  // sequence jump; high in the cycle the new position shows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_relocated <= 1'b0;
    else o_relocated <= pair_done & ~pair_joins;
  end

  // Assertions
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  // Edges since the reset was last released, saturating. A disable iff reads the
  // value after this edge, so a check that looks back n edges waits while it is n or less.
  logic [1:0] since_reset_r;

  initial since_reset_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || !reset_seen_r) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  property p_pairs_spaced;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) pair_done |=> !pair_done;
  endproperty
  a_pairs_spaced :
  assert property (p_pairs_spaced);

  property p_position_even;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (wp_r[0] == 1'b0) && (start_r[0] == 1'b0);
  endproperty
  a_position_even :
  assert property (p_position_even);

  property p_run_bounded;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) run_r <= RUN_FULL;
  endproperty
  a_run_bounded :
  assert property (p_run_bounded);

  property p_provisional_unconfirmed;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) provisional_r |-> !confirmed_r;
  endproperty
  a_provisional_unconfirmed :
  assert property (p_provisional_unconfirmed);

  property p_provisional_invalid;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) o_provisional |-> !o_valid_high;
  endproperty
  a_provisional_invalid :
  assert property (p_provisional_invalid);

  property p_high_valid_covers_low;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) o_valid_high |-> o_valid;
  endproperty
  a_high_valid_covers_low :
  assert property (p_high_valid_covers_low);
`endif

endmodule

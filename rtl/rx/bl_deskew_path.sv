// Write side and buffer of one deskew path. Words from the aligner are paired
// and written as one row at {seq, word} modulo DESKEW_WORDS, and the path keeps
// its write position Wp and the start of its current unbroken run of writes.
// Every cycle it compares them with the common read pointers, so the control
// knows for the next row whether this path's pair is present, overwritten or
// outside the window.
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
    input  logic                i_locked,
    input  logic                i_id_ok,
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
    output logic                o_late,
    output logic                o_early,
    output logic                o_spare
);

  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(DESKEW_WORDS);

  // Pair assembly
  logic                  hold_valid_r;
  logic [  ENTITY_W-1:0] hold_data_r;
  logic [     POS_W-2:0] hold_pair_r;
  logic                  hold_break_r;
  logic                  hold_locked_r;
  logic [     POS_W-1:0] in_pos;
  logic                  in_break;
  logic                  pair_done;
  logic [     POS_W-1:0] pair_pos;
  logic [     POS_W-1:0] pair_end;
  logic                  pair_break;
  logic                  pair_locked;
  logic                  pair_joins;

  // Run state
  logic [     POS_W-1:0] wp_r;
  logic [     POS_W-1:0] start_r;
  logic [     RUN_W-1:0] run_r;
  logic                  confirmed_r;

  // Run state as the buffer holds it at the read
  logic [     POS_W-1:0] wp_d_r;
  logic [     POS_W-1:0] start_d_r;
  logic                  confirmed_d_r;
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
  logic [     POS_W-1:0] diff_win_lo;
  logic [     POS_W-1:0] diff_win_hi;
  logic [     POS_W-1:0] word_pos_d1_r;
  logic [     POS_W-1:0] word_pos_d2_r;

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
      hold_pair_r   <= '0;
      hold_break_r  <= 1'b0;
      hold_locked_r <= 1'b0;
    end else if (i_wr_valid && !in_pos[0]) begin
      hold_pair_r   <= in_pos[POS_W-1:1];
      hold_break_r  <= in_break;
      hold_locked_r <= i_locked;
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

  // Run state. A pair from a disabled frame ends the run, and any pair that
  // does not follow the last one starts a new run.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wp_r        <= '0;
      start_r     <= '0;
      run_r       <= '0;
      confirmed_r <= 1'b0;
    end else if (pair_done) begin
      wp_r <= pair_end;
      if (pair_break) begin
        start_r     <= pair_end;
        run_r       <= '0;
        confirmed_r <= 1'b0;
      end else if (!pair_joins) begin
        start_r     <= pair_pos;
        run_r       <= RUN_W'(2);
        confirmed_r <= pair_locked;
      end else begin
        // Once the run fills the buffer its start follows the overwrites.
        if (run_r != RUN_FULL) run_r <= run_r + RUN_W'(2);
        else start_r <= start_r + POS_W'(2);
        confirmed_r <= confirmed_r | pair_locked;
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
      wp_d_r        <= '0;
      start_d_r     <= '0;
      confirmed_d_r <= 1'b0;
      restarted_r   <= 1'b0;
    end else begin
      wp_d_r        <= wp_r;
      start_d_r     <= start_r;
      confirmed_d_r <= confirmed_r;
      restarted_r   <= pair_done & (pair_break | ~pair_joins);
    end
  end

  assign o_frame_tick = pair_done & (i_wr_word[WORD_W-1:1] == '0) & i_locked;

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
  // overwritten pair also alarms.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_late  <= 1'b0;
      o_early <= 1'b0;
      o_spare <= 1'b0;
    end else begin
      o_late <= diff_win_lo[POS_W-1];
      o_early <= diff_hi[POS_W-1] | diff_win_hi[POS_W-1];
      o_spare <= ~diff_spare[POS_W-1];
      o_valid <= i_enable & confirmed_r & confirmed_d_r & ~diff_lo[POS_W-1] & ~diff_hi[POS_W-1] &
                 ~diff_win_lo[POS_W-1] & ~diff_win_hi[POS_W-1] & ~diff_run_d[POS_W-1] &
                 ~(restarted_r & diff_run[POS_W-1]);
    end
  end

  // Word-exact write position for pacing and offsets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_word_pos <= '0;
    else if (i_wr_valid) o_word_pos <= in_pos + 1'b1;
  end

  assign o_wr_pos    = wp_r;
  assign o_run_start = start_r;

  // Assertions
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  property p_pairs_spaced;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) pair_done |=> !pair_done;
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
`endif

endmodule

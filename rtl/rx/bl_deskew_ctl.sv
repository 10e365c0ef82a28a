// Read pointer control of the deskew. It places the common read pointer R when
// the paths have locked, in minimum- or fixed-latency mode, and then reads one
// pair of rows whenever the pacing path has written two more words than the
// latency asks for. Slews stretch or shorten the latency one row at a time, a
// late member holds R outright, and a lost anchor or a command places R anew.
module bl_deskew_ctl
  import bl_pkg::*;
#(
    parameter  int unsigned NUM_PATHS    = 8,
    parameter  int unsigned FRAME_WORDS  = 512,
    parameter  int unsigned DESKEW_WORDS = 4096,
    localparam int unsigned WORD_W       = $clog2(FRAME_WORDS),
    localparam int unsigned POS_W        = SEQ_W + WORD_W,
    localparam int unsigned ROW_AW       = $clog2(DESKEW_WORDS) - 1,
    localparam int unsigned PATH_W       = (NUM_PATHS > 1) ? $clog2(NUM_PATHS) : 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  cfg_t                            i_cfg,
    input  cmd_t                            i_cmd,
    input  logic [NUM_PATHS-1:0]            i_locked,
    input  logic [NUM_PATHS-1:0]            i_id_ok,
    input  logic [NUM_PATHS-1:0]            i_members,
    input  logic                            i_realign_req,
    // path state
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_wr_pos,
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_word_pos,
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_run_start,
    input  logic [NUM_PATHS-1:0]            i_valid,
    input  logic [NUM_PATHS-1:0]            i_late,
    input  logic [NUM_PATHS-1:0]            i_early,
    input  logic [NUM_PATHS-1:0]            i_spare,
    input  logic                            i_rd_ret,
    // skew measurement
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_margin,
    input  logic                            i_fit_members,
    input  logic [NUM_PATHS-1:0]            i_fit_standby,
    output logic [    POS_W-1:0]            o_base,
    output logic [    POS_W-1:0]            o_limit,
    output logic [NUM_PATHS-1:0]            o_lock_set,
    output logic [NUM_PATHS-1:0]            o_active,
    // pointers and reads
    output logic [    POS_W-1:0]            o_ptr,
    output logic [    POS_W-1:0]            o_ptr_lo,
    output logic [    POS_W-1:0]            o_ptr_hi,
    output logic [    POS_W-1:0]            o_ptr_spare,
    output logic [    POS_W-1:0]            o_win_lo,
    output logic [    POS_W-1:0]            o_win_hi,
    output logic                            o_rd_req,
    output logic [   ROW_AW-1:0]            o_rd_row,
    output logic                            o_out_second,
    // aligned rows
    output logic                            o_row_valid,
    output logic [    SEQ_W-1:0]            o_row_seq,
    output logic [   WORD_W-1:0]            o_row_word,
    output logic [NUM_PATHS-1:0]            o_row_path_valid,
    // status and events
    output logic                            o_aligned,
    output logic [NUM_PATHS-1:0]            o_in_window,
    output logic [NUM_PATHS-1:0]            o_evt_oor,
    output logic                            o_evt_realign
);

  localparam int unsigned DESKEW_AW = $clog2(DESKEW_WORDS);
  localparam int unsigned GUARD_MIN = 2;
  localparam int unsigned SPARE_WORDS = 8;
  localparam int unsigned HOLD_CYCLES = 7;
  localparam int unsigned SETTLE_CYCLES = 15;
  localparam int unsigned TIMEOUT_W = 8 + WORD_W;
  // R is placed this many words past the computed target, rounded up to a
  // frame, because the target is taken from positions that are some twenty
  // cycles old by then and a pointer behind its target never catches up at
  // one word per cycle.
  localparam int unsigned PLACE_LEAD = 32;

  typedef logic [POS_W-1:0] pos_t;

  typedef enum logic [2:0] {
    PL_WAIT,
    PL_SCAN,
    PL_FIRST,
    PL_CALC,
    PL_PLACE
  } place_e;

  function automatic pos_t ceil_frame(input pos_t pos);
    pos_t up;
    up = pos + pos_t'(FRAME_WORDS - 1);
    up[WORD_W-1:0] = '0;
    return up;
  endfunction

  function automatic logic [PATH_W-1:0] lowest(input logic [NUM_PATHS-1:0] set);
    lowest = '0;
    for (int p = NUM_PATHS - 1; p >= 0; p--) begin
      if (set[p]) lowest = PATH_W'(p);
    end
  endfunction

  // Configuration in use
  pos_t                                  guard_r;
  pos_t                                  win_hi_r;
  pos_t                                  limit_r;
  pos_t                                  latency_r;
  logic                                  fixed_r;
  logic   [   PATH_W-1:0]                ref_r;
  logic   [   PATH_W-1:0]                ref_pick;
  logic   [NUM_PATHS-1:0]                fixed_ref_r;
  logic   [NUM_PATHS-1:0]                enable;
  logic   [NUM_PATHS-1:0]                locked;
  logic   [NUM_PATHS-1:0][          3:0] settle_r;
  logic   [NUM_PATHS-1:0]                settled;

  // Pointers
  logic                                  placed_r;
  logic                                  had_placed_r;
  logic                                  aligned_r;
  logic                                  first_row_r;
  pos_t                                  ptr_r;
  pos_t                                  ptr_lo_r;
  pos_t                                  ptr_hi_r;
  pos_t                                  ptr_spare_r;
  pos_t                                  target_r;
  pos_t                                  target_up_r;
  pos_t                                  target_down_r;
  logic                                  slot_r;
  logic   [          2:0]                hold_r;
  logic   [          8:0]                slew_count_r;

  // Offsets and pacing
  pos_t   [NUM_PATHS-1:0]                offset_r;
  logic   [NUM_PATHS-1:0]                has_offset_r;
  pos_t   [NUM_PATHS-1:0]                offset;
  logic   [NUM_PATHS-1:0]                has_offset;
  logic   [NUM_PATHS-1:0]                pace_set;
  logic                                  pace_any;
  logic   [   PATH_W-1:0]                pace;
  pos_t   [NUM_PATHS-1:0]                lead;
  pos_t   [NUM_PATHS-1:0]                lead_r;
  logic   [NUM_PATHS-1:0]                lead_ok_r;
  pos_t   [NUM_PATHS-1:0]                lead_d_r;
  logic   [NUM_PATHS-1:0]                lead_d_ok_r;
  pos_t   [NUM_PATHS-1:0]                owed;
  logic   [NUM_PATHS-1:0]                ahead_r;
  logic                                  due;

  // Window edges
  logic   [   PATH_W-1:0]                pace_r;
  pos_t                                  delay_now_r;
  pos_t                                  edge_lo_off_r;
  pos_t                                  edge_hi_off_r;
  pos_t                                  edge_lo_r;
  pos_t                                  edge_hi_r;

  // Judging
  logic   [NUM_PATHS-1:0]                judged;
  logic   [NUM_PATHS-1:0]                oor_r;
  logic   [NUM_PATHS-1:0]                oor_cond;
  logic   [NUM_PATHS-1:0]                good;
  logic                                  fast_hold;
  logic                                  slow_hold;
  logic                                  slew_down;
  logic                                  slew_ok;
  logic                                  decide;
  logic                                  do_read;
  logic                                  step_up;
  logic                                  step_down;
  logic                                  realign;

  // Offset measurement
  logic   [NUM_PATHS-1:0]                want_offset;
  logic                                  meas_valid_r;
  logic   [   PATH_W-1:0]                meas_path_r;
  pos_t                                  meas_lead_r;
  pos_t                                  meas_word_r;

  // Placement
  place_e                                place_r;
  logic   [   PATH_W-1:0]                anchor_r;
  pos_t                                  anchor_offset_r;
  logic   [NUM_PATHS-1:0]                considered_r;
  pos_t   [NUM_PATHS-1:0]                margin_snap_r;
  pos_t   [NUM_PATHS-1:0]                start_snap_r;
  pos_t                                  base_r;
  pos_t                                  base_snap_r;
  pos_t                                  base_d_r;
  logic                                  latest_valid_r;
  logic   [          4:0]                scan_r;
  logic                                  scan_ceil_valid_r;
  pos_t                                  scan_ceil_r;
  pos_t                                  latest_r;
  logic                                  first_valid_r;
  pos_t                                  first_r;
  logic   [          2:0]                calc_r;
  pos_t                                  anchor_pos_r;
  pos_t                                  latest_pos_r;
  pos_t                                  anchor_sum_r;
  pos_t                                  place_r_pos;
  pos_t                                  place_target_r;
  pos_t                                  anchor_margin_r;
  pos_t                                  fixed_target_r;
  pos_t                                  min_target_r;
  logic                                  place_fixed_r;
  pos_t                                  min_gap_r;
  pos_t                                  delay_r;
  pos_t                                  old_ceil_r;
  logic                                  place_ok_r;
  logic   [TIMEOUT_W-1:0]                timeout_r;
  logic                                  timeout_hit;
  logic                                  start_align;
  logic   [NUM_PATHS-1:0]                anchor_set;
  logic   [   PATH_W-1:0]                anchor_pick;

  // Read pipeline
  logic   [          1:0]                rq_valid_r;
  logic   [          1:0]                rq_live_r;
  pos_t   [          1:0]                rq_pos_r;
  logic   [          1:0][NUM_PATHS-1:0] rq_flags_r;
  logic   [          1:0][NUM_PATHS-1:0] rq_oor_r;
  logic                                  second_r;
  pos_t                                  out_pos_r;

  // Configuration in use
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_r     <= pos_t'(GUARD_MIN);
      win_hi_r    <= pos_t'(DESKEW_WORDS - GUARD_MIN);
      limit_r     <= '0;
      latency_r   <= '0;
      fixed_r     <= 1'b0;
      ref_r       <= '0;
      fixed_ref_r <= '0;
    end else begin
      guard_r   <= (i_cfg.guard_words < 8'(GUARD_MIN)) ? pos_t'(GUARD_MIN) : pos_t'(i_cfg.guard_words);
      win_hi_r <= pos_t'(DESKEW_WORDS) - guard_r;
      limit_r <= win_hi_r - guard_r - pos_t'(2);
      latency_r <= pos_t'({i_cfg.lat_frames, WORD_W'(0)}) + pos_t'(i_cfg.lat_words);
      fixed_r <= i_cfg.deskew_fixed;
      ref_r <= ref_pick;
      for (int p = 0; p < NUM_PATHS; p++) begin
        fixed_ref_r[p] <= i_cfg.deskew_fixed && (ref_pick == PATH_W'(p));
      end
    end
  end

  assign ref_pick = (32'(i_cfg.ref_member) < NUM_PATHS) ? i_cfg.ref_member[PATH_W-1:0] : '0;

  assign enable   = i_cfg.rx_path_enable[NUM_PATHS-1:0];

  // Fields of other units
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg, i_cmd.commit, i_cmd.seq_preset_load};
  assign locked = i_locked & enable;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!i_rst_n || !locked[p]) settle_r[p] <= '0;
      else if (settle_r[p] != 4'(SETTLE_CYCLES)) settle_r[p] <= settle_r[p] + 4'd1;
    end
  end

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_settled
    assign settled[p] = (settle_r[p] == 4'(SETTLE_CYCLES));
  end

  // Offsets in use; the reference of the fixed latency has offset zero
  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (fixed_ref_r[p]) begin
        offset[p]     = '0;
        has_offset[p] = 1'b1;
      end else begin
        offset[p]     = offset_r[p];
        has_offset[p] = has_offset_r[p];
      end
    end
  end

  // Pacing path: the reference, else the lowest locked path with an offset
  assign pace_set = locked & has_offset & ~oor_r;
  assign pace_any = |pace_set;
  assign pace     = pace_set[ref_r] ? ref_r : lowest(pace_set);

  // Read pacing. Every pacing path, corrected by its offset, gives the
  // reference's write position, and a pair is due as soon as any of them has
  // reached R + D, so a line that stops is not followed while its loss of
  // signal is still being timed. The estimates are taken from the word
  // positions that the window check sees in the same slot, which keeps R
  // within one word of the exact read position Rw and inside the pair that the
  // window is judged on.
  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_lead
    assign lead[p] = i_word_pos[p] + offset[p];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_r      <= '0;
      lead_ok_r   <= '0;
      lead_d_r    <= '0;
      lead_d_ok_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        lead_r[p]      <= lead[p];
        lead_ok_r[p]   <= pace_set[p];
        lead_d_r[p]    <= lead_r[p];
        lead_d_ok_r[p] <= lead_ok_r[p] & pace_set[p];
      end
    end
  end

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_owed
    assign owed[p] = lead_d_r[p] - target_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) ahead_r[p] <= 1'b0;
      else ahead_r[p] <= lead_d_ok_r[p] & ~owed[p][POS_W-1];
    end
  end

  assign due = |ahead_r;

  // Window edges. R moves by pairs and lags the pacing path by the pacing
  // pipeline, so its margins shift with rate and word phase. We judge every
  // path against the word-exact position the latency asks for instead: the
  // pacing path's latest word less the latency D = target - R. A path is late
  // when its word position is below win_lo and early when above win_hi, both
  // taken from word positions of the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pace_r        <= '0;
      delay_now_r   <= '0;
      edge_lo_off_r <= '0;
      edge_hi_off_r <= '0;
      edge_lo_r     <= '0;
      edge_hi_r     <= '0;
    end else begin
      pace_r        <= pace;
      delay_now_r   <= target_r - ptr_r;
      edge_lo_off_r <= guard_r - delay_now_r;
      edge_hi_off_r <= win_hi_r - delay_now_r;
      edge_lo_r     <= lead_r[pace_r] + edge_lo_off_r;
      edge_hi_r     <= lead_r[pace_r] + edge_hi_off_r;
    end
  end

  // Judging of locked paths against the window
  assign judged = {NUM_PATHS{placed_r}} & locked & settled;

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      // R waits ahead of every path after it is placed, so lateness only
      // counts once rows leave.
      oor_cond[p] = judged[p] & (i_early[p] |
                                 (i_late[p] & aligned_r &
                                  (fixed_r | (i_members[p] ? ~i_fit_members : ~i_fit_standby[p]))));
    end
  end

  assign good      = judged & ~oor_r;
  assign fast_hold = ~fixed_r & i_fit_members & |(judged & i_members & i_late);
  assign slow_hold = ~fixed_r & |(judged & ~i_members & i_late & i_fit_standby);
  assign slew_down = ~fixed_r & (|good) & ((good & ~i_spare) == '0);
  assign slew_ok   = (slew_count_r >= 9'(i_cfg.slew_rows));
  assign decide    = placed_r & slot_r & (hold_r == '0);
  assign do_read   = decide & due & ~fast_hold & ~(slow_hold & slew_ok);

  assign step_up   = decide & due;
  assign step_down = decide & ~due & slew_down & slew_ok;

  // Slot phase, the same as the buffer's alternate slots, so that a read
  // request in a cycle with slot_r high returns exactly two cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_r <= 1'b1;
    else slot_r <= ~slot_r;
  end

  // Realignment
  assign realign = placed_r & (i_cmd.realign | i_realign_req | ~pace_any);

  // Pointer update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r     <= 1'b0;
      had_placed_r <= 1'b0;
      hold_r       <= '0;
      slew_count_r <= '0;
      ptr_r        <= '0;
      ptr_lo_r     <= '0;
      ptr_hi_r     <= '0;
      ptr_spare_r  <= '0;
      target_r     <= '0;
    end else if (realign) begin
      placed_r     <= 1'b0;
      had_placed_r <= 1'b1;
    end else if (place_r == PL_PLACE && place_ok_r) begin
      placed_r     <= 1'b1;
      hold_r       <= 3'(HOLD_CYCLES);
      slew_count_r <= '0;
      ptr_r        <= place_r_pos;
      ptr_lo_r     <= place_r_pos + pos_t'(GUARD_MIN);
      ptr_hi_r     <= place_r_pos + pos_t'(DESKEW_WORDS);
      ptr_spare_r  <= place_r_pos + guard_r + pos_t'(SPARE_WORDS);
      target_r     <= place_r_pos + delay_r;
    end else begin
      if (hold_r != '0) hold_r <= hold_r - 3'd1;
      if (step_up) target_r <= target_up_r;
      else if (step_down) target_r <= target_down_r;
      if (do_read) begin
        ptr_r       <= ptr_r + pos_t'(2);
        ptr_lo_r    <= ptr_lo_r + pos_t'(2);
        ptr_hi_r    <= ptr_hi_r + pos_t'(2);
        ptr_spare_r <= ptr_spare_r + pos_t'(2);
        if (slew_count_r[8] == 1'b0) slew_count_r <= slew_count_r + 9'd2;
      end else if (step_down) begin
        slew_count_r <= '0;
      end
    end
  end

  // Target neighbours, so that the late step decision only picks a register.
  // They follow target_r a cycle behind, which is enough because a decision
  // never comes right after another decision, a placement or a realignment.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_up_r   <= pos_t'(2);
      target_down_r <= '1;
    end else begin
      target_up_r   <= target_r + pos_t'(2);
      target_down_r <= target_r - pos_t'(1);
    end
  end

  // Out-of-range state, judged at every decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !placed_r) oor_r <= '0;
    else if (decide) oor_r <= oor_cond;
  end

  // Offsets: measured against the pacing path, dropped on unlock or alarm
  assign want_offset = judged & ~has_offset & ~oor_r & i_id_ok & ~i_late & ~i_early;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_valid_r <= 1'b0;
    end else begin
      meas_valid_r <= pace_any & |want_offset;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_path_r <= '0;
      meas_lead_r <= '0;
      meas_word_r <= '0;
    end else begin
      meas_path_r <= lowest(want_offset);
      meas_lead_r <= lead[pace];
      meas_word_r <= i_word_pos[lowest(want_offset)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_offset_r <= '0;
    end else if (place_r == PL_PLACE && place_ok_r) begin
      has_offset_r           <= '0;
      has_offset_r[anchor_r] <= 1'b1;
    end else begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (!locked[p] || oor_r[p]) has_offset_r[p] <= 1'b0;
      end
      if (meas_valid_r && want_offset[meas_path_r]) has_offset_r[meas_path_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offset_r <= '0;
    else if (place_r == PL_PLACE && place_ok_r) offset_r[anchor_r] <= anchor_offset_r;
    else if (meas_valid_r) offset_r[meas_path_r] <= meas_lead_r - meas_word_r;
  end

  // Alignment start: every enabled path locked, or the timeout after the first
  // lock. Fixed latency also needs the reference or a path with an offset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || placed_r || (locked == '0)) timeout_r <= '0;
    else if (!timeout_hit) timeout_r <= timeout_r + 1'b1;
  end

  assign timeout_hit = (timeout_r >= {i_cfg.align_timeout, WORD_W'(0)});
  assign anchor_set = fixed_r ? (locked & has_offset) : locked;
  assign anchor_pick = anchor_set[ref_r] ? ref_r : lowest(anchor_set);
  assign start_align = (locked != '0) && ((locked & ~settled) == '0) &&
                       (((enable & ~locked) == '0) || timeout_hit) && (anchor_set != '0);

  // Base of the skew measurement: R once placed, else a locked path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) base_r <= '0;
    else base_r <= placed_r ? ptr_r : i_wr_pos[lowest(locked)];
  end

  // Placement
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || realign) begin
      place_r <= PL_WAIT;
      calc_r  <= '0;
    end else begin
      case (place_r)
        PL_WAIT:  if (!placed_r && start_align) place_r <= PL_SCAN;
        PL_SCAN:  if (32'(scan_r) == NUM_PATHS) place_r <= PL_FIRST;
        PL_FIRST: if (32'(scan_r) == NUM_PATHS + 3) place_r <= PL_CALC;
        PL_CALC: begin
          calc_r <= calc_r + 3'd1;
          if (calc_r == 3'd6) place_r <= PL_PLACE;
        end
        PL_PLACE: begin
          place_r <= PL_WAIT;
          calc_r  <= '0;
        end
        default:  place_r <= PL_WAIT;
      endcase
    end
  end

  // Snapshot of margins and run starts, then one path per cycle
  logic [   PATH_W-1:0] scan_index;
  logic                 scan_take;
  pos_t                 scan_margin;
  logic [          4:0] scan_next;
  logic [NUM_PATHS-1:0] consider_set;
  logic                 scan_take_r;
  pos_t                 scan_margin_r;
  pos_t                 latest_diff;
  pos_t                 first_diff;
  pos_t                 start_diff;
  pos_t                 common_diff;
  pos_t                 back_diff;
  pos_t                 gap_excess;
  logic                 first_take_r;
  pos_t                 first_gap_r;
  pos_t                 first_start_r;

  // The scan reads its path from copies loaded one cycle ahead, to keep the
  // path mux out of the compare with latest_r.
  assign scan_index   = scan_r[PATH_W-1:0];
  assign scan_take    = scan_take_r;
  assign scan_margin  = scan_margin_r;
  assign scan_next    = (place_r == PL_SCAN && 32'(scan_r) == NUM_PATHS) ? '0 : scan_r + 1'b1;
  assign consider_set = ((locked & i_members) != '0) ? (locked & i_members) : locked;
  assign latest_diff = scan_margin - latest_r;
  assign first_diff  = scan_ceil_r - first_r;
  assign start_diff  = place_r_pos - start_snap_r[anchor_r];
  assign common_diff = first_r - place_r_pos;
  assign back_diff   = place_r_pos - old_ceil_r;
  assign gap_excess  = limit_r - first_gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) base_d_r <= '0;
    else base_d_r <= base_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      anchor_r          <= '0;
      anchor_offset_r   <= '0;
      considered_r      <= '0;
      margin_snap_r     <= '0;
      start_snap_r      <= '0;
      base_snap_r       <= '0;
      old_ceil_r        <= '0;
      scan_r            <= '0;
      scan_take_r       <= 1'b0;
      scan_margin_r     <= '0;
      scan_ceil_valid_r <= 1'b0;
      scan_ceil_r       <= '0;
      first_take_r      <= 1'b0;
      first_gap_r       <= '0;
      first_start_r     <= '0;
      first_valid_r     <= 1'b0;
      first_r           <= '0;
      latest_valid_r    <= 1'b0;
      latest_r          <= '0;
    end else if (place_r == PL_WAIT) begin
      anchor_r          <= anchor_pick;
      anchor_offset_r   <= has_offset[anchor_pick] ? offset[anchor_pick] : '0;
      considered_r      <= consider_set;
      margin_snap_r     <= i_margin;
      start_snap_r      <= i_run_start;
      base_snap_r       <= base_d_r;
      old_ceil_r        <= ceil_frame(ptr_r);
      scan_r            <= '0;
      scan_take_r       <= consider_set[0];
      scan_margin_r     <= i_margin[0];
      scan_ceil_valid_r <= 1'b0;
      first_take_r      <= 1'b0;
      first_valid_r     <= 1'b0;
      latest_valid_r    <= 1'b0;
    end else if (place_r == PL_SCAN) begin
      scan_r        <= scan_next;
      scan_take_r   <= (32'(scan_next) < NUM_PATHS) && considered_r[scan_next[PATH_W-1:0]];
      scan_margin_r <= margin_snap_r[scan_next[PATH_W-1:0]];
      // Minimum latency is anchored on the latest path, which is the one
      // sure to be inside the window.
      if (scan_take && (!latest_valid_r || latest_diff[POS_W-1])) begin
        latest_valid_r <= 1'b1;
        latest_r       <= scan_margin;
        if (!fixed_r) begin
          anchor_r        <= scan_index;
          anchor_offset_r <= has_offset[scan_index] ? offset[scan_index] : '0;
        end
      end
    end else if (place_r == PL_FIRST) begin
      // First frame held by every path whose skew to the latest fits the
      // window; a path past the window cannot hold it and is alarmed later.
      scan_r            <= scan_next;
      scan_take_r       <= (32'(scan_next) < NUM_PATHS) && considered_r[scan_next[PATH_W-1:0]];
      scan_margin_r     <= margin_snap_r[scan_next[PATH_W-1:0]];
      first_take_r      <= scan_take;
      first_gap_r       <= scan_margin - latest_r;
      first_start_r     <= start_snap_r[scan_index];
      scan_ceil_valid_r <= first_take_r & ~gap_excess[POS_W-1];
      scan_ceil_r       <= ceil_frame(first_start_r);
      if (scan_ceil_valid_r && (!first_valid_r || !first_diff[POS_W-1])) begin
        first_valid_r <= 1'b1;
        first_r       <= scan_ceil_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      anchor_pos_r    <= '0;
      latest_pos_r    <= '0;
      anchor_sum_r    <= '0;
      place_target_r  <= '0;
      anchor_margin_r <= '0;
      fixed_target_r  <= '0;
      min_target_r    <= '0;
      place_fixed_r   <= 1'b0;
      min_gap_r       <= '0;
      delay_r         <= '0;
      place_r_pos     <= '0;
      place_ok_r      <= 1'b0;
    end else if (place_r == PL_FIRST) begin
      // anchor_r and the snapshot stand still from here to the placement
      anchor_margin_r <= margin_snap_r[anchor_r];
    end else if (place_r == PL_CALC) begin
      case (calc_r)
        3'd0: begin
          anchor_pos_r <= base_snap_r + anchor_margin_r;
          latest_pos_r <= base_snap_r + latest_r;
        end
        3'd1:    anchor_sum_r <= anchor_pos_r + anchor_offset_r;
        3'd2: begin
          fixed_target_r <= anchor_sum_r - latency_r;
          min_target_r   <= latest_pos_r - guard_r;
          place_fixed_r  <= fixed_r;
          min_gap_r      <= anchor_sum_r - latest_pos_r;
        end
        3'd3: begin
          place_target_r <= (place_fixed_r ? fixed_target_r : min_target_r) + pos_t'(PLACE_LEAD);
          delay_r        <= fixed_r ? latency_r : min_gap_r + guard_r;
        end
        3'd4:    place_r_pos <= ceil_frame(place_target_r);
        3'd5: begin
          // Fixed latency waits until the anchor holds the frame at R. Minimum
          // latency starts no earlier than the first frame every path holds.
          place_ok_r <= ~(fixed_r & start_diff[POS_W-1]);
          if (!fixed_r && first_valid_r && !common_diff[POS_W-1]) place_r_pos <= first_r;
        end
        3'd6: begin
          // R never moves back over rows already delivered.
          if (had_placed_r && back_diff[POS_W-1] && (&back_diff[POS_W-1:DESKEW_AW+1]))
            place_r_pos <= old_ceil_r;
        end
        default: ;
      endcase
    end
  end

  // Read requests and the row pipeline
  assign o_rd_req = do_read;
  assign o_rd_row = ptr_r[ROW_AW:1];

  // A realignment drops the rows still in flight, so the next row out is
  // word 0 of the new frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_valid_r  <= '0;
      rq_live_r   <= '0;
      second_r    <= 1'b0;
      o_row_valid <= 1'b0;
    end else begin
      rq_valid_r  <= {rq_valid_r[0], do_read};
      rq_live_r   <= realign ? 2'b00 : {rq_live_r[0], do_read};
      second_r    <= rq_valid_r[1] & rq_live_r[1] & ~realign;
      o_row_valid <= (rq_valid_r[1] & rq_live_r[1] | second_r) & ~realign;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_pos_r         <= '0;
      rq_flags_r       <= '0;
      rq_oor_r         <= '0;
      out_pos_r        <= '0;
      o_row_path_valid <= '0;
    end else begin
      rq_pos_r[0]   <= ptr_r;
      rq_flags_r[0] <= i_valid & enable & ~oor_r;
      rq_oor_r[0]   <= oor_r & locked;
      rq_pos_r[1]   <= rq_pos_r[0];
      rq_flags_r[1] <= rq_flags_r[0];
      rq_oor_r[1]   <= rq_oor_r[0];
      if (rq_valid_r[1]) begin
        out_pos_r        <= rq_pos_r[1];
        o_row_path_valid <= rq_flags_r[1];
      end else if (second_r) begin
        out_pos_r <= out_pos_r | pos_t'(1);
      end
    end
  end

  assign o_row_seq    = out_pos_r[POS_W-1:WORD_W];
  assign o_row_word   = out_pos_r[WORD_W-1:0];
  assign o_out_second = second_r;

  // Status and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || realign) begin
      aligned_r   <= 1'b0;
      first_row_r <= 1'b0;
    end else if (place_r == PL_PLACE && place_ok_r) begin
      first_row_r <= 1'b1;
    end else if (first_row_r && o_row_valid) begin
      aligned_r   <= 1'b1;
      first_row_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt_realign <= 1'b0;
      o_evt_oor     <= '0;
      o_in_window   <= '0;
    end else begin
      o_evt_realign <= realign;
      o_evt_oor     <= (rq_valid_r[1] && rq_pos_r[1][WORD_W-1:0] == '0) ? rq_oor_r[1] : '0;
      o_in_window   <= judged & i_id_ok & ~i_late & ~i_early & ~oor_r;
    end
  end

  assign o_aligned   = aligned_r;
  assign o_ptr       = ptr_r;
  assign o_ptr_lo    = ptr_lo_r;
  assign o_ptr_hi    = ptr_hi_r;
  assign o_ptr_spare = ptr_spare_r;
  assign o_win_lo    = edge_lo_r;
  assign o_win_hi    = edge_hi_r;
  assign o_base      = base_r;
  assign o_limit     = limit_r;
  assign o_lock_set  = locked;
  assign o_active    = good & i_members;

  // Assertions
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  // Bit n is set n edges after it, for the checks that look back n edges.
  logic [1:0] reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  property p_read_returns;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r[0]) rq_valid_r[1] == i_rd_ret;
  endproperty
  a_read_returns :
  assert property (p_read_returns);

  property p_reads_spaced;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r[0]) do_read |=> !do_read;
  endproperty
  a_reads_spaced :
  assert property (p_reads_spaced);

  property p_pointer_forward;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r[1]) placed_r && $past(
        placed_r
    ) |-> (ptr_r == $past(
        ptr_r
    )) || (ptr_r == $past(
        ptr_r
    ) + pos_t'(2));
  endproperty
  a_pointer_forward :
  assert property (p_pointer_forward);

  property p_pointer_even;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r[0]) ptr_r[0] == 1'b0;
  endproperty
  a_pointer_even :
  assert property (p_pointer_even);

  property p_placed_at_frame;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r[1]) $rose(
        placed_r
    ) |-> ptr_r[WORD_W-1:0] == '0;
  endproperty
  a_placed_at_frame :
  assert property (p_placed_at_frame);

  property p_rows_in_order;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r[0])
      second_r |-> o_row_valid && !rq_valid_r[1];
  endproperty
  a_rows_in_order :
  assert property (p_rows_in_order);

  property p_target_neighbours;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r[0])
      decide |-> target_up_r == target_r + pos_t'(2) && target_down_r == target_r - pos_t'(1);
  endproperty
  a_target_neighbours :
  assert property (p_target_neighbours);

  property p_scan_copy;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r[0])
      scan_take_r == ((32'(scan_r) < NUM_PATHS) && considered_r[scan_index]) &&
      (32'(scan_index) >= NUM_PATHS || scan_margin_r == margin_snap_r[scan_index]);
  endproperty
  a_scan_copy :
  assert property (p_scan_copy);
`endif

endmodule

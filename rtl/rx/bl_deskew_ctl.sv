// Read pointer control of the deskew. Once bl_deskew_place has placed the
// common read pointer R, it reads one pair of rows whenever the pacing path has
// written two more words than the latency asks for. Slews stretch or shorten
// the latency one row at a time, a late member holds R (for a limited number of
// rows while parity is in force), and a lost anchor or a command places R anew.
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
    input  logic                            i_parity_on,
    input  logic                            i_realign_req,
    // path state
    input  logic [NUM_PATHS-1:0]            i_wr_valid,
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_wr_pos,
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_word_pos,
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_run_start,
    input  logic [NUM_PATHS-1:0]            i_valid,
    input  logic [NUM_PATHS-1:0]            i_valid_high,
    input  logic [NUM_PATHS-1:0]            i_late,
    input  logic [NUM_PATHS-1:0]            i_early,
    input  logic [NUM_PATHS-1:0]            i_spare,
    input  logic [NUM_PATHS-1:0]            i_provisional,
    input  logic [NUM_PATHS-1:0]            i_jumped,
    input  logic [NUM_PATHS-1:0]            i_relocated,
    input  logic [NUM_PATHS-1:0]            i_wr_gap,
    input  logic [NUM_PATHS-1:0]            i_wr_confirm,
    input  logic                            i_rd_ret,
    // skew measurement
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_margin,
    input  logic                            i_fit_members,
    input  logic [NUM_PATHS-1:0]            i_fit_standby,
    input  logic [    POS_W-1:0]            i_room_max,
    output logic [    POS_W-1:0]            o_base,
    output logic [    POS_W-1:0]            o_limit,
    output logic [    POS_W-1:0]            o_room_lim,
    output logic [    POS_W-1:0]            o_pace_pos,
    output logic [    POS_W-1:0]            o_guard,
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

  localparam int unsigned GUARD_MIN = 2;
  localparam int unsigned SPARE_WORDS = 8;
  localparam int unsigned HOLD_CYCLES = 7;
  localparam int unsigned SETTLE_CYCLES = 15;
  localparam int unsigned QUIET_CYCLES = 8;
  localparam int unsigned FRESH_CYCLES = 16;
  localparam int unsigned LATE_WORDS = 3;
  localparam int unsigned EARLY_WORDS = 2;
  localparam int unsigned LEAD_WAIT = 3;
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned PHASE_BELOW = 4;
  localparam int unsigned SLACK_MAX = 2;
  localparam int unsigned STARVE_CYCLES = 2 * FRAME_WORDS;
  localparam int unsigned STARVE_W = $clog2(STARVE_CYCLES + 1);

  typedef logic [POS_W-1:0] pos_t;

  function automatic logic [PATH_W-1:0] lowest(input logic [NUM_PATHS-1:0] set);
    lowest = '0;
    for (int p = NUM_PATHS - 1; p >= 0; p--) begin
      if (set[p]) lowest = PATH_W'(p);
    end
  endfunction

  function automatic logic at_least_two(input logic [NUM_PATHS-1:0] set);
    return (set & (set - 1'b1)) != '0;
  endfunction

  // Configuration in use
  pos_t                                  guard_r;
  pos_t                                  win_hi_r;
  pos_t                                  limit_r;
  pos_t                                  room_lim_r;
  pos_t                                  latency_r;
  logic                                  fixed_r;
  logic   [          1:0]                slack_r;
  logic   [   PATH_W-1:0]                ref_r;
  logic   [   PATH_W-1:0]                ref_pick;
  logic   [NUM_PATHS-1:0]                fixed_ref_r;
  logic   [   PATH_W-1:0]                home_r;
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

  // Relocked reference
  logic                                  fresh_r;
  logic   [          4:0]                steady_r;
  logic                                  ref_writing;
  pos_t                                  ref_lead_r;
  pos_t                                  ref_ahead_r;
  logic                                  late_now_r;
  logic   [NUM_PATHS-1:0]                early_now_r;
  logic                                  late_all_r;
  logic   [NUM_PATHS-1:0]                early_all_r;
  logic                                  ref_late_r;
  logic   [NUM_PATHS-1:0]                ref_early_r;
  pos_t                                  late_diff;

  // Leading paths
  logic   [NUM_PATHS-1:0][          3:0] idle_r;
  logic   [NUM_PATHS-1:0]                quiet;
  pos_t   [NUM_PATHS-1:0]                lead_guard_r;
  logic   [NUM_PATHS-1:0][NUM_PATHS-1:0] beyond_r;
  logic   [NUM_PATHS-1:0]                writing_r;
  logic   [NUM_PATHS-1:0]                witness_r;
  logic   [NUM_PATHS-1:0]                moved_r;
  logic   [NUM_PATHS-1:0]                zero_ref;
  logic   [          1:0]                lead_wait_r;
  logic   [NUM_PATHS-1:0]                others_r;
  logic   [NUM_PATHS-1:0]                other_r;
  logic   [NUM_PATHS-1:0]                witness_jumped;
  logic   [NUM_PATHS-1:0]                leading;
  logic   [NUM_PATHS-1:0]                stopped_r;
  logic                                  ref_lost_r;

  // Window edges
  pos_t                                  ptr_d_r;
  pos_t                                  target_d_r;
  pos_t   [NUM_PATHS-1:0]                start_gap_r;
  pos_t   [NUM_PATHS-1:0]                phase_r;
  logic   [NUM_PATHS-1:0]                gap_ok_r;
  logic   [NUM_PATHS-1:0]                phase_ok_r;
  logic   [  PHASE_W-1:0]                phase;
  logic   [  PHASE_W-1:0]                phase_lo;
  logic   [NUM_PATHS-1:0]                measuring;
  logic   [NUM_PATHS-1:0][          1:0] slack_of_r;
  pos_t                                  base_lo_r;
  pos_t                                  base_hi_r;
  pos_t                                  base_pace_r;
  pos_t                                  edge_lo_r;
  pos_t                                  edge_hi_r;
  pos_t                                  pace_pos_r;
  logic   [ STARVE_W-1:0]                starve_r;
  logic                                  pace_writing;
  logic                                  late_start;

  // Judging
  logic   [NUM_PATHS-1:0]                judged;
  logic   [NUM_PATHS-1:0]                oor_r;
  logic   [NUM_PATHS-1:0]                oor_cond;
  logic   [NUM_PATHS-1:0]                good;
  logic                                  want_hold;
  logic                                  want_confirm;
  logic                                  fast_hold;
  pos_t                                  room_diff;
  pos_t                                  lag_r;
  logic                                  room_r;
  pos_t   [NUM_PATHS-1:0]                own_room_r;
  logic   [NUM_PATHS-1:0]                own_known_r;
  logic   [NUM_PATHS-1:0]                own_full_r;
  logic   [NUM_PATHS-1:0]                unsure_r;
  logic                                  hold_room;
  logic   [          1:0]                refused_r;
  logic                                  starved;
  logic                                  slow_hold;
  logic                                  slew_down;
  logic                                  member_down_r;
  logic                                  slew_ok;
  logic                                  decide;
  logic                                  do_read;
  logic                                  step_up;
  logic                                  step_down;
  logic                                  realign;

  // Capped hold
  logic   [NUM_PATHS-1:0]                late_member;
  logic   [NUM_PATHS-1:0][          7:0] hold_left_r;
  logic   [NUM_PATHS-1:0]                may_hold_r;
  logic   [NUM_PATHS-1:0]                confirm_r;
  logic   [NUM_PATHS-1:0]                overdue_r;
  logic                                  held;

  // Placement
  logic                                  place;
  pos_t                                  place_pos;
  pos_t                                  place_delay;
  logic   [   PATH_W-1:0]                anchor;
  pos_t                                  anchor_offset;
  pos_t                                  base;

  // Offset measurement
  logic   [NUM_PATHS-1:0]                want_offset;
  logic                                  meas_valid_r;
  logic   [   PATH_W-1:0]                meas_path_r;
  pos_t                                  meas_lead_r;
  pos_t                                  meas_word_r;

  // Read pipeline
  logic   [          1:0]                rq_valid_r;
  logic   [          1:0]                rq_live_r;
  pos_t   [          1:0]                rq_pos_r;
  logic   [          1:0][NUM_PATHS-1:0] rq_flags_r;
  logic   [          1:0][NUM_PATHS-1:0] rq_flags_high_r;
  logic   [NUM_PATHS-1:0]                flags_high_r;
  logic   [          1:0][NUM_PATHS-1:0] rq_oor_r;
  logic                                  second_r;
  pos_t                                  out_pos_r;

  // Configuration in use
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_r     <= pos_t'(GUARD_MIN);
      win_hi_r    <= pos_t'(DESKEW_WORDS - GUARD_MIN);
      limit_r     <= '0;
      room_lim_r  <= '0;
      latency_r   <= '0;
      fixed_r     <= 1'b0;
      slack_r     <= '0;
      ref_r       <= '0;
      fixed_ref_r <= '0;
    end else begin
      guard_r   <= (i_cfg.guard_words < 8'(GUARD_MIN)) ? pos_t'(GUARD_MIN) : pos_t'(i_cfg.guard_words);
      win_hi_r <= pos_t'(DESKEW_WORDS) - guard_r;
      limit_r <= win_hi_r - guard_r - pos_t'(2);
      room_lim_r <= win_hi_r - pos_t'(2);
      latency_r <= pos_t'({i_cfg.lat_frames, WORD_W'(0)}) + pos_t'(i_cfg.lat_words);
      fixed_r <= i_cfg.deskew_fixed;
      slack_r <= (guard_r < pos_t'(GUARD_MIN + SLACK_MAX)) ? 2'(guard_r - pos_t'(GUARD_MIN)) :
                                                             2'(SLACK_MAX);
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

  // Offsets in use. The reference of the fixed latency has offset zero until
  // it leads the other paths, and a measured one from then on until it
  // relocks.
  assign zero_ref = fixed_ref_r & ~{NUM_PATHS{ref_lost_r}};

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (zero_ref[p]) begin
        offset[p]     = '0;
        has_offset[p] = 1'b1;
      end else begin
        offset[p]     = offset_r[p];
        has_offset[p] = has_offset_r[p];
      end
    end
  end

  // Measuring path, for offsets and the late edge: the home path while it
  // writes, else the lowest writing path with an offset. Home is the
  // reference in fixed latency and the anchor of the last placement in
  // minimum latency, which is the latest path, so that the latest path is
  // judged against its own arrivals and not against another line's jitter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) home_r <= '0;
    else if (i_cfg.deskew_fixed) home_r <= ref_pick;
    else if (place) home_r <= anchor;
  end

  assign pace_set = locked & has_offset & ~oor_r;
  assign pace_any = |pace_set;
  assign pace     = (pace_set[home_r] && !quiet[home_r]) ? home_r :
                    ((pace_set & ~quiet) != '0) ? lowest(pace_set & ~quiet) : lowest(pace_set);

  always_comb begin
    measuring = '0;
    if (pace_set[home_r] && !quiet[home_r]) measuring[home_r] = 1'b1;
    else measuring = (pace_set & ~quiet) & ~((pace_set & ~quiet) - 1'b1);
  end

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

  // Leading paths. A line whose delay falls while it keeps lock delivers
  // faster until it has caught up, so its estimate runs ahead. A path more
  // than the guard ahead of every other writing pacing path stops pacing
  // until it has been out of range or unlocked. Against a single witness the
  // lead only counts when the path's own cadence check has seen it jump and
  // the witness's has not, since either of the two could have moved. A path
  // quiet for QUIET_CYCLES is no witness, so lines that go dark together
  // never stop the one left.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!i_rst_n || i_wr_valid[p]) idle_r[p] <= '0;
      else if (!quiet[p]) idle_r[p] <= idle_r[p] + 4'd1;
    end
  end

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_quiet
    assign quiet[p] = (idle_r[p] == 4'(QUIET_CYCLES));
  end

  // Paths that paused. In fixed latency a pause in lock can mean that the
  // line delay rose, and the path's estimate then lags by the pause until its
  // offset is taken again. Such a path is no witness, or else the other paths
  // pausing together would make the reference lead. We do not measure it
  // again at once, because below r = 1 the line can still be catching up.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!i_rst_n || place || !fixed_r || !has_offset[p]) moved_r[p] <= 1'b0;
      else if (i_wr_valid[p] && i_wr_gap[p] && !zero_ref[p]) moved_r[p] <= 1'b1;
    end
  end

  // The compare stage holds estimates of the old offsets for three cycles
  // after a placement, so no path leads in that time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lead_wait_r <= '0;
    else if (place) lead_wait_r <= 2'(LEAD_WAIT);
    else if (lead_wait_r != '0) lead_wait_r <= lead_wait_r - 2'd1;
  end

  // Estimate plus the guard, taken beside lead_d_r
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_guard_r <= '0;
      writing_r    <= '0;
      witness_r    <= '0;
      others_r     <= '0;
      other_r      <= '0;
    end else begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        lead_guard_r[p] <= lead_r[p] + guard_r + pos_t'(1);
        writing_r[p]    <= lead_d_ok_r[p] & ~quiet[p];
        witness_r[p]    <= lead_d_ok_r[p] & ~quiet[p] & ~moved_r[p];
        others_r[p]     <= at_least_two(lead_d_ok_r & ~quiet & ~moved_r & ~(NUM_PATHS'(1) << p));
        other_r[p]      <= (lead_d_ok_r & ~quiet & ~moved_r & ~(NUM_PATHS'(1) << p)) != '0;
      end
    end
  end

  // The one compare stage: every estimate against every other
  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_beyond
    for (genvar q = 0; q < NUM_PATHS; q++) begin : g_pair
      pos_t diff;

      assign diff = lead_d_r[p] - lead_guard_r[q];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) beyond_r[p][q] <= 1'b0;
        else beyond_r[p][q] <= (p != q) && !diff[POS_W-1];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      witness_jumped[p] = (witness_r & i_jumped & ~(NUM_PATHS'(1) << p)) != '0;
      leading[p] = placed_r & (lead_wait_r == '0) & pace_set[p] & writing_r[p] &
                   ~(fixed_ref_r[p] & fresh_r) &
                   (others_r[p] | (other_r[p] & i_jumped[p] & ~witness_jumped[p])) &
                   ((witness_r & ~beyond_r[p] & ~(NUM_PATHS'(1) << p)) == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!i_rst_n || realign || !locked[p] || oor_r[p]) stopped_r[p] <= 1'b0;
      else if (leading[p]) stopped_r[p] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || realign || (fixed_ref_r & ~locked) != '0) ref_lost_r <= 1'b0;
    else if ((leading & fixed_ref_r) != '0) ref_lost_r <= 1'b1;
  end

  // Relocked reference. A reference that relocks in fixed latency writes at
  // its true position, so it keeps its zero offset and cannot lead. Paths
  // that kept lock through the same outage count on as if no word was lost
  // and pace R late by the words lost, which R cannot make up at r = 1. The
  // check is armed by every placement and every relock of the reference, and
  // runs once the reference has written steadily for FRESH_CYCLES. If R + D
  // trails the reference by LATE_WORDS or more in every cycle of it, R is
  // placed anew. A pacing estimate EARLY_WORDS or more past the reference's
  // own in every cycle makes R early, and that path is only measured again,
  // so R waits for the reference and nothing is marked.
  assign ref_writing = (fixed_ref_r & locked & settled & ~quiet) != '0;
  assign late_diff   = ref_lead_r - target_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fresh_r <= 1'b0;
    else if (place && fixed_r) fresh_r <= 1'b1;
    else if (placed_r && (fixed_ref_r & ~locked) != '0) fresh_r <= 1'b1;
    else if (steady_r == 5'(FRESH_CYCLES)) fresh_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fresh_r || !aligned_r || !ref_writing) steady_r <= '0;
    else if (steady_r != 5'(FRESH_CYCLES)) steady_r <= steady_r + 5'd1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_lead_r  <= '0;
      ref_ahead_r <= '0;
      late_now_r  <= 1'b0;
      early_now_r <= '0;
    end else begin
      ref_lead_r  <= lead_r[ref_r] - pos_t'(LATE_WORDS);
      ref_ahead_r <= lead_r[ref_r] + pos_t'(EARLY_WORDS);
      late_now_r  <= ~late_diff[POS_W-1];
      for (int p = 0; p < NUM_PATHS; p++) begin
        pos_t early_diff;
        early_diff = lead_d_r[p] - ref_ahead_r;
        early_now_r[p] <= lead_d_ok_r[p] & ~fixed_ref_r[p] & ~early_diff[POS_W-1];
      end
    end
  end

  // Flags of the check window, from the fourth steady cycle on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || steady_r < 5'd4) begin
      late_all_r  <= 1'b1;
      early_all_r <= '1;
    end else if (steady_r != 5'(FRESH_CYCLES)) begin
      late_all_r  <= late_all_r & late_now_r;
      early_all_r <= early_all_r & early_now_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_late_r  <= 1'b0;
      ref_early_r <= '0;
    end else begin
      ref_late_r  <= fresh_r & (steady_r == 5'(FRESH_CYCLES)) & late_all_r;
      ref_early_r <= {NUM_PATHS{fresh_r & (steady_r == 5'(FRESH_CYCLES)) & ~late_all_r}} &
                     early_all_r;
    end
  end

  // Window edges. R moves by pairs and the paths write words, so we judge
  // against R plus its word phase: how far the most advanced pacing estimate
  // is past R + D, clamped to -4..+11 words. At r = 1 it is some five words,
  // because the estimates are compared three cycles after R and D are taken.
  // The phase comes from the word positions that the paths compare two
  // cycles later, and without a pacing path it is zero. A path's phase counts
  // only once its gap was taken with the offset in use, because a path that
  // has just been measured would otherwise give one phase from its old
  // offset, often from none, which put the late edge up to eleven words high.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_d_r     <= '0;
      target_d_r  <= '0;
      start_gap_r <= '0;
      gap_ok_r    <= '0;
      phase_r     <= '0;
      phase_ok_r  <= '0;
      slack_of_r  <= '0;
    end else begin
      ptr_d_r    <= ptr_r;
      target_d_r <= target_r;
      for (int p = 0; p < NUM_PATHS; p++) begin
        start_gap_r[p] <= target_r - offset[p] - pos_t'(PHASE_BELOW);
        gap_ok_r[p]    <= pace_set[p];
        phase_r[p]     <= i_word_pos[p] - start_gap_r[p];
        phase_ok_r[p]  <= gap_ok_r[p] & pace_set[p];
        slack_of_r[p]  <= ((measuring != '0) && !measuring[p]) ? slack_r : 2'd0;
      end
    end
  end

  // Late edge. Offsets are taken in one cycle, so under cadence jitter the
  // other estimates can run a word or two ahead of the measuring path's own.
  // We give them up to two words of slack (never more than guard - 2), so
  // the measuring path is not made late by another path's jitter and keeps
  // exactly L in fixed latency, while one that stops still falls late
  // within those two words.
  always_comb begin
    phase    = '0;
    phase_lo = '0;
    for (int k = 1; k < (1 << PHASE_W); k++) begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (phase_ok_r[p] && !phase_r[p][POS_W-1] &&
            (phase_r[p][POS_W-2:PHASE_W] != '0 || 32'(phase_r[p][PHASE_W-1:0]) >= k))
          phase = PHASE_W'(k);
        if (phase_ok_r[p] && !phase_r[p][POS_W-1] &&
            (phase_r[p][POS_W-2:PHASE_W] != '0 ||
             32'(phase_r[p][PHASE_W-1:0]) >= k + 32'(slack_of_r[p])))
          phase_lo = PHASE_W'(k);
      end
    end
    if (phase_ok_r == '0) begin
      phase    = PHASE_W'(PHASE_BELOW);
      phase_lo = PHASE_W'(PHASE_BELOW);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_lo_r   <= '0;
      base_hi_r   <= '0;
      base_pace_r <= '0;
      edge_lo_r   <= '0;
      edge_hi_r   <= '0;
      pace_pos_r  <= '0;
    end else begin
      base_lo_r   <= ptr_d_r + guard_r - pos_t'(PHASE_BELOW);
      base_hi_r   <= ptr_d_r + win_hi_r - pos_t'(PHASE_BELOW);
      base_pace_r <= target_d_r - pos_t'(PHASE_BELOW);
      edge_lo_r   <= base_lo_r + pos_t'(phase_lo);
      edge_hi_r   <= base_hi_r + pos_t'(phase);
      pace_pos_r  <= base_pace_r + pos_t'(phase);
    end
  end

  // No read due for two frame periods while aligned, as after a backward
  // jump of the far end's sequence numbers. Only cycles in which a pacing path
  // writes count, and the count clears while none does, so that a pause of
  // every line at once is not taken for such a jump.
  assign pace_writing = (pace_set & ~quiet) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || realign || !aligned_r || due || !pace_writing) starve_r <= '0;
    else if (starve_r != STARVE_W'(STARVE_CYCLES)) starve_r <= starve_r + 1'b1;
  end

  // Judging of locked paths against the window
  assign judged = {NUM_PATHS{placed_r}} & locked & settled;

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      // R waits ahead of every path after it is placed, so lateness only
      // counts once rows leave.
      oor_cond[p] = judged[p] & (i_early[p] | (i_late[p] & overdue_r[p]) |
                                 (i_late[p] & aligned_r &
                                  (fixed_r | (i_members[p] ? ~i_fit_members | starved : ~i_fit_standby[p]))));
    end
  end

  assign good        = judged & ~oor_r;
  assign late_member = judged & i_members & i_late;
  assign want_hold   = ~fixed_r & i_fit_members & |(late_member & may_hold_r);
  assign fast_hold   = (want_hold | want_confirm) & hold_room;
  assign slow_hold = ~fixed_r & |(judged & ~i_members & i_late & i_fit_standby);
  assign slew_down = ~fixed_r & ~member_down_r & (|good) & ((good & ~i_spare) == '0);
  assign slew_ok   = (slew_count_r >= 9'(i_cfg.slew_rows));
  assign decide    = placed_r & slot_r & (hold_r == '0);
  assign do_read   = decide & due & ~fast_hold & ~(slow_hold & slew_ok);

  assign step_up   = decide & due;
  assign step_down = decide & ~due & slew_down & slew_ok;
  assign held      = decide & due & fast_hold;

  // Provisional run at R. Without parity R waits for the member's next word 0
  // rather than read words that would leave errored, under the same window
  // condition as a late member. With parity they are rebuilt instead.
  assign want_confirm = ~fixed_r & ~i_parity_on & i_fit_members &
                        |(good & i_members & i_provisional);

  // Room for a member hold. A held slot adds two words to D and moves every
  // other path up by as much, so we hold only while the earliest active member
  // would still be inside after it, at x + D + 2 <= DESKEW_WORDS - guard, where
  // x is its lead on the pacing estimate. D is taken from the registers of the
  // cycle after the last decision, so it is exact, and only x is some seven
  // cycles old. D is kept in its own register (lag_r) rather than formed as
  // target_r - ptr_r here, because the two subtractions in a row made the
  // latest path of the default build.
  assign room_diff = i_room_max - lag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) room_r <= 1'b0;
    else room_r <= ~room_diff[POS_W-1];
  end

  // Room where a member comes back. A member that is late or has stopped
  // writing resumes at E - offset rather than at its last word, so we also
  // hold only while D + 2 - offset <= DESKEW_WORDS - guard. The bound
  // outlives an offset dropped by an alarm until the member unlocks, so a
  // hold for another member cannot push a dark one out either.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!i_rst_n || !placed_r || !locked[p]) begin
        own_room_r[p]  <= '0;
        own_known_r[p] <= 1'b0;
      end else if (has_offset[p]) begin
        own_room_r[p]  <= room_lim_r + offset[p];
        own_known_r[p] <= 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_own_room
    pos_t own_diff;

    assign own_diff = own_room_r[p] - lag_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        own_full_r[p] <= 1'b0;
        unsure_r[p]   <= 1'b0;
      end else begin
        own_full_r[p] <= own_diff[POS_W-1];
        unsure_r[p]   <= own_known_r[p] & i_members[p] & (quiet[p] | i_late[p]);
      end
    end
  end

  assign hold_room = room_r & ((own_full_r & unsure_r) == '0);

  // The late flag sees a hold five cycles after it, so a member is only put out
  // of range once the hold has been refused in three slots running.
  assign starved = (refused_r == 2'd3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !placed_r) refused_r <= '0;
    else if (decide) begin
      if (!want_hold || hold_room) refused_r <= '0;
      else if (!starved) refused_r <= refused_r + 2'd1;
    end
  end

  // With parity in force a late member holds R by at most guard_words words
  // each time it falls late, a held slot counting two. The allowance is
  // refilled whenever the member is not late, unlocked included, so a member
  // that locks while R runs starts with the whole allowance. Without parity it
  // is never used up, which keeps the parity flag out of the read decision.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!i_rst_n || !late_member[p] || !i_parity_on) begin
        hold_left_r[p] <= guard_r[7:0];
        may_hold_r[p]  <= 1'b1;
      end else if (held && may_hold_r[p]) begin
        hold_left_r[p] <= hold_left_r[p] - 8'd2;
        may_hold_r[p]  <= (hold_left_r[p] >= 8'd4);
      end
    end
  end

  // A member that has used up its allowance and is still late when a word 0
  // confirms its position is out of range. We wait for the confirmation because
  // a dead line writes nothing and a line that lost words writes at the wrong
  // positions until it relocks. Both are left to the aligner.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (!i_rst_n) begin
        confirm_r[p] <= 1'b0;
        overdue_r[p] <= 1'b0;
      end else begin
        confirm_r[p] <= i_wr_confirm[p];
        if (!late_member[p] || !i_parity_on) overdue_r[p] <= 1'b0;
        else if (confirm_r[p] && !may_hold_r[p]) overdue_r[p] <= 1'b1;
      end
    end
  end

  // A member that is down or overdue does not give its latency away, because
  // it would come back later still. The flag is registered to keep the member
  // mask out of the decision, so a slew step can follow an unlock by a cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) member_down_r <= 1'b0;
    else member_down_r <= |(i_members & enable & ~(locked & settled)) | (|overdue_r);
  end

  // Slot phase, the same as the buffer's alternate slots, so that a read
  // request in a cycle with slot_r high returns exactly two cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_r <= 1'b1;
    else slot_r <= ~slot_r;
  end

  // Realignment
  assign realign = placed_r & (i_cmd.realign | i_realign_req | ~pace_any | ref_late_r |
                               (starve_r == STARVE_W'(STARVE_CYCLES)));

  // In fixed latency a pair already due while R still waits after its
  // placement means R starts late. Before the first row leaves we move R and
  // the target a frame on, so R waits and the latency stays exact.
  assign late_start = fixed_r & first_row_r & ~(|rq_valid_r) & (hold_r != '0) &
                      (hold_r <= 3'(HOLD_CYCLES - 3)) & due;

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
      lag_r        <= '0;
    end else if (realign) begin
      placed_r     <= 1'b0;
      had_placed_r <= 1'b1;
    end else if (place) begin
      placed_r     <= 1'b1;
      hold_r       <= 3'(HOLD_CYCLES);
      slew_count_r <= '0;
      ptr_r        <= place_pos;
      ptr_lo_r     <= place_pos + pos_t'(GUARD_MIN);
      ptr_hi_r     <= place_pos + pos_t'(DESKEW_WORDS);
      ptr_spare_r  <= place_pos + guard_r + pos_t'(SPARE_WORDS);
      target_r     <= place_pos + place_delay;
      lag_r        <= place_delay;
    end else if (late_start) begin
      hold_r      <= 3'(HOLD_CYCLES);
      ptr_r       <= ptr_r + pos_t'(FRAME_WORDS);
      ptr_lo_r    <= ptr_lo_r + pos_t'(FRAME_WORDS);
      ptr_hi_r    <= ptr_hi_r + pos_t'(FRAME_WORDS);
      ptr_spare_r <= ptr_spare_r + pos_t'(FRAME_WORDS);
      target_r    <= target_r + pos_t'(FRAME_WORDS);
    end else begin
      if (hold_r != '0) hold_r <= hold_r - 3'd1;
      if (step_up) target_r <= target_up_r;
      else if (step_down) target_r <= target_down_r;

      // D = target_r - ptr_r: a read moves both by two, so only a held slot
      // and a slew step change it
      if (step_up && !do_read) lag_r <= lag_r + pos_t'(2);
      else if (step_down) lag_r <= lag_r - pos_t'(1);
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

  // Offsets: measured against the pacing path, dropped on unlock, alarm or lead.
  // Both paths must be writing, since a position taken in a pause is stale by
  // the pause.
  assign want_offset = judged & ~has_offset & ~oor_r & ~stopped_r & i_id_ok & ~i_late & ~i_early &
                       ~quiet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_valid_r <= 1'b0;
    end else begin
      meas_valid_r <= pace_any & ~quiet[pace] & |want_offset;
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
    end else if (place) begin
      has_offset_r           <= '0;
      has_offset_r[anchor] <= 1'b1;
    end else begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (!locked[p] || oor_r[p] || leading[p] || ref_early_r[p]) has_offset_r[p] <= 1'b0;
      end
      if (meas_valid_r && want_offset[meas_path_r]) has_offset_r[meas_path_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offset_r <= '0;
    else if (place) offset_r[anchor] <= anchor_offset;
    else if (meas_valid_r) offset_r[meas_path_r] <= meas_lead_r - meas_word_r;
  end

  // Placement
  bl_deskew_place #(
      .NUM_PATHS   (NUM_PATHS),
      .FRAME_WORDS (FRAME_WORDS),
      .DESKEW_WORDS(DESKEW_WORDS)
  ) u_place (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_align_timeout(i_cfg.align_timeout),
      .i_fixed        (fixed_r),
      .i_ref          (ref_r),
      .i_guard        (guard_r),
      .i_limit        (limit_r),
      .i_latency      (latency_r),
      .i_enable       (enable),
      .i_locked       (locked),
      .i_settled      (settled),
      .i_members      (i_members),
      .i_wr_pos       (i_wr_pos),
      .i_run_start    (i_run_start),
      .i_relocated    (i_relocated),
      .i_margin       (i_margin),
      .i_offset       (offset),
      .i_has_offset   (has_offset),
      .i_placed       (placed_r),
      .i_had_placed   (had_placed_r),
      .i_realign      (realign),
      .i_ptr          (ptr_r),
      .o_place        (place),
      .o_place_pos    (place_pos),
      .o_delay        (place_delay),
      .o_anchor       (anchor),
      .o_anchor_offset(anchor_offset),
      .o_base         (base)
  );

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
      rq_flags_high_r  <= '0;
      rq_oor_r         <= '0;
      flags_high_r     <= '0;
      out_pos_r        <= '0;
      o_row_path_valid <= '0;
    end else begin
      rq_pos_r[0]        <= ptr_r;
      rq_flags_r[0]      <= i_valid & enable & ~oor_r;
      rq_flags_high_r[0] <= i_valid_high;
      rq_oor_r[0]        <= oor_r & locked;
      rq_pos_r[1]        <= rq_pos_r[0];
      rq_flags_r[1]      <= rq_flags_r[0];
      rq_flags_high_r[1] <= rq_flags_high_r[0];
      rq_oor_r[1]        <= rq_oor_r[0];
      if (rq_valid_r[1]) begin
        out_pos_r        <= rq_pos_r[1];
        o_row_path_valid <= rq_flags_r[1];
        flags_high_r     <= rq_flags_high_r[1];
      end else if (second_r) begin
        // The high word of a pair can end a kept range, so it has its own flag.
        out_pos_r        <= out_pos_r | pos_t'(1);
        o_row_path_valid <= o_row_path_valid & flags_high_r;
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
    end else if (place) begin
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
  assign o_base      = base;
  assign o_limit     = limit_r;
  assign o_room_lim  = room_lim_r;
  assign o_pace_pos  = pace_pos_r;
  assign o_guard     = guard_r;
  assign o_lock_set  = locked;
  assign o_active    = good & i_members;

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

  property p_read_returns;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) rq_valid_r[1] == i_rd_ret;
  endproperty
  a_read_returns :
  assert property (p_read_returns);

  property p_reads_spaced;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) do_read |=> !do_read;
  endproperty
  a_reads_spaced :
  assert property (p_reads_spaced);

  property p_pointer_forward;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) placed_r && $past(
        placed_r
    ) && !$past(
        late_start
    ) |-> (ptr_r == $past(
        ptr_r
    )) || (ptr_r == $past(
        ptr_r
    ) + pos_t'(2));
  endproperty
  a_pointer_forward :
  assert property (p_pointer_forward);

  property p_pointer_even;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) ptr_r[0] == 1'b0;
  endproperty
  a_pointer_even :
  assert property (p_pointer_even);

  // A late start moves R by a frame, and only before any row was read
  property p_late_start_frame;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      $past(late_start) && !$past(realign) |->
        ptr_r == $past(ptr_r) + pos_t'(FRAME_WORDS) && !aligned_r && rq_valid_r == '0;
  endproperty
  a_late_start_frame :
  assert property (p_late_start_frame);

  property p_placed_at_frame;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) $rose(
        placed_r
    ) |-> ptr_r[WORD_W-1:0] == '0;
  endproperty
  a_placed_at_frame :
  assert property (p_placed_at_frame);

  property p_rows_in_order;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      second_r |-> o_row_valid && !rq_valid_r[1];
  endproperty
  a_rows_in_order :
  assert property (p_rows_in_order);

  property p_target_neighbours;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      decide |-> target_up_r == target_r + pos_t'(2) && target_down_r == target_r - pos_t'(1);
  endproperty
  a_target_neighbours :
  assert property (p_target_neighbours);

  property p_lag_exact;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) lag_r == target_r - ptr_r;
  endproperty
  a_lag_exact :
  assert property (p_lag_exact);

  // A pair that a member has in a provisional run is read only with parity
  // in force, in fixed latency or when the window refuses the hold.
  property p_provisional_held;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      do_read && (good & i_members & i_provisional) != '0 |->
        fixed_r || i_parity_on || !i_fit_members || !hold_room;
  endproperty
  a_provisional_held :
  assert property (p_provisional_held);

  // A reference under its relock check has its zero offset and cannot lead
  property p_fresh_zero_offset;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) fresh_r |-> !ref_lost_r;
  endproperty
  a_fresh_zero_offset :
  assert property (p_fresh_zero_offset);

  // The check acts only at the end of a full window, and an early R is
  // corrected without a realignment
  property p_check_window;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      ref_late_r || ref_early_r != '0 |-> $past(steady_r) == 5'(FRESH_CYCLES) && $past(fresh_r);
  endproperty
  a_check_window :
  assert property (p_check_window);

  property p_early_no_realign;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) ref_early_r != '0 |-> !ref_late_r;
  endproperty
  a_early_no_realign :
  assert property (p_early_no_realign);

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_early_dropped
    property p_early_dropped;
      @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
        ref_early_r[p] && !place |=> !has_offset_r[p];
    endproperty
    a_early_dropped :
    assert property (p_early_dropped);
  end

  // A path that paused is no witness, and nothing leads right after a placement
  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_moved_no_witness
    property p_moved_no_witness;
      @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) moved_r[p] |=> !witness_r[p];
    endproperty
    a_moved_no_witness :
    assert property (p_moved_no_witness);
  end

  property p_no_lead_after_place;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd3)
      $past(place) || $past(place, 2) || $past(place, 3) |-> leading == '0;
  endproperty
  a_no_lead_after_place :
  assert property (p_no_lead_after_place);

  // A path's phase counts only from the second cycle after its offset came
  // into use, when the gap it was taken from held that offset.
  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_phase_settled
    property p_phase_settled;
      @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd3)
        phase_ok_r[p] |-> $past(pace_set[p]) && $past(pace_set[p], 2);
    endproperty
    a_phase_settled :
    assert property (p_phase_settled);
  end

  // The no-pair count only grows in a cycle with a pacing path writing
  property p_starve_writing;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      starve_r != '0 && starve_r != $past(starve_r) |-> $past(pace_writing) && !$past(due);
  endproperty
  a_starve_writing :
  assert property (p_starve_writing);

  // A pacing path more than the guard ahead of every other writing pacing
  // path that has not paused, two of them at least, paces no more two cycles
  // later. The lead is worked out here from the estimates, apart from the
  // compare stage.
  logic [NUM_PATHS-1:0] lead_seen;

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      int witnesses;
      bit ahead_of_all;
      witnesses = 0;
      ahead_of_all = 1'b1;
      for (int q = 0; q < NUM_PATHS; q++) begin
        if (q != p && lead_d_ok_r[q] && !quiet[q] && !moved_r[q]) begin
          witnesses++;
          if (int'($signed(lead_d_r[p] - lead_d_r[q])) <= int'(guard_r)) ahead_of_all = 1'b0;
        end
      end
      lead_seen[p] = placed_r && lead_d_ok_r[p] && !quiet[p] && witnesses >= 2 && ahead_of_all &&
                     !(fixed_ref_r[p] && fresh_r);
    end
  end

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_leader_stops
    property p_leader_stops;
      @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd3)
        $past(lead_seen[p], 2) && $past(lead_wait_r) == '0 && !$past(realign, 2) && !$past(realign)
          |-> !pace_set[p];
    endproperty
    a_leader_stops :
    assert property (p_leader_stops);
  end

  // Against a single writing witness the same holds for a path whose cadence
  // check has seen it jump when the witness's has not. The jump flags are
  // taken a cycle after the estimates, as the compare stage takes them.
  logic [NUM_PATHS-1:0]                lead_one_seen;
  logic [NUM_PATHS-1:0][NUM_PATHS-1:0] witness_set;

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      int witnesses;
      bit ahead_of_all;
      witnesses = 0;
      ahead_of_all = 1'b1;
      witness_set[p] = '0;
      for (int q = 0; q < NUM_PATHS; q++) begin
        if (q != p && lead_d_ok_r[q] && !quiet[q] && !moved_r[q]) begin
          witnesses++;
          witness_set[p][q] = 1'b1;
          if (int'($signed(lead_d_r[p] - lead_d_r[q])) <= int'(guard_r)) ahead_of_all = 1'b0;
        end
      end
      lead_one_seen[p] = placed_r && lead_d_ok_r[p] && !quiet[p] && witnesses == 1 && ahead_of_all &&
                         !(fixed_ref_r[p] && fresh_r);
    end
  end

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_jumper_stops
    property p_jumper_stops;
      @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd3)
        $past(lead_one_seen[p], 2) && $past(i_jumped[p]) &&
          ($past(i_jumped) & $past(witness_set[p], 2)) == '0 && $past(lead_wait_r) == '0 &&
          !$past(realign, 2) && !$past(realign) |-> !pace_set[p];
    endproperty
    a_jumper_stops :
    assert property (p_jumper_stops);
  end

`endif

endmodule

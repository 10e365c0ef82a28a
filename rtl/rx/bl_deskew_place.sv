// Placement of the deskew read pointer. When the paths have locked we take one
// snapshot of every path's margin and run start, scan it one path per cycle for
// the latest path and the first frame that every path holds, and work out where
// R starts and the latency D that it keeps, in minimum- or fixed-latency mode.
// A path that jumps to a new write position meanwhile voids the snapshot, and
// we start over from a new one.
module bl_deskew_place
  import bl_pkg::*;
#(
    parameter  int unsigned NUM_PATHS    = 8,
    parameter  int unsigned FRAME_WORDS  = 512,
    parameter  int unsigned DESKEW_WORDS = 4096,
    localparam int unsigned WORD_W       = $clog2(FRAME_WORDS),
    localparam int unsigned POS_W        = SEQ_W + WORD_W,
    localparam int unsigned PATH_W       = (NUM_PATHS > 1) ? $clog2(NUM_PATHS) : 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // configuration in use
    input  logic [          7:0]            i_align_timeout,
    input  logic                            i_fixed,
    input  logic [   PATH_W-1:0]            i_ref,
    input  logic [    POS_W-1:0]            i_guard,
    input  logic [    POS_W-1:0]            i_limit,
    input  logic [    POS_W-1:0]            i_latency,
    // paths
    input  logic [NUM_PATHS-1:0]            i_enable,
    input  logic [NUM_PATHS-1:0]            i_locked,
    input  logic [NUM_PATHS-1:0]            i_settled,
    input  logic [NUM_PATHS-1:0]            i_members,
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_wr_pos,
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_run_start,
    input  logic [NUM_PATHS-1:0]            i_relocated,
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_margin,
    input  logic [NUM_PATHS-1:0][POS_W-1:0] i_offset,
    input  logic [NUM_PATHS-1:0]            i_has_offset,
    // read pointer
    input  logic                            i_placed,
    input  logic                            i_had_placed,
    input  logic                            i_realign,
    input  logic [    POS_W-1:0]            i_ptr,
    output logic                            o_place,
    output logic [    POS_W-1:0]            o_place_pos,
    output logic [    POS_W-1:0]            o_delay,
    output logic [   PATH_W-1:0]            o_anchor,
    output logic [    POS_W-1:0]            o_anchor_offset,
    output logic [    POS_W-1:0]            o_base
);

  localparam int unsigned DESKEW_AW = $clog2(DESKEW_WORDS);
  localparam int unsigned TIMEOUT_W = 8 + WORD_W;
  // R is placed this many words past the computed target, rounded up to a
  // frame, because the target is taken from positions that are 2 x NUM_PATHS
  // + 12 cycles old by then and a pointer behind its target never catches up
  // at one word per cycle. Ten words to spare give the late-member hold time
  // to see the new R before its first row, and the lead stops at 32 words,
  // since every word of it delays the first aligned frame.
  localparam int unsigned PLACE_LEAD = (2 * NUM_PATHS + 22 < 32) ? 2 * NUM_PATHS + 22 : 32;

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

  place_e                       place_r;
  logic   [   PATH_W-1:0]       anchor_r;
  pos_t                         anchor_offset_r;
  logic   [NUM_PATHS-1:0]       considered_r;
  pos_t   [NUM_PATHS-1:0]       margin_snap_r;
  pos_t   [NUM_PATHS-1:0]       start_snap_r;
  pos_t                         base_r;
  pos_t                         base_snap_r;
  pos_t                         base_d_r;
  logic                         latest_valid_r;
  logic   [          4:0]       scan_r;
  logic                         scan_ceil_valid_r;
  pos_t                         scan_ceil_r;
  pos_t                         latest_r;
  logic                         first_valid_r;
  pos_t                         first_r;
  logic   [          2:0]       calc_r;
  pos_t                         anchor_pos_r;
  pos_t                         latest_pos_r;
  pos_t                         anchor_sum_r;
  pos_t                         place_r_pos;
  pos_t                         place_target_r;
  pos_t                         anchor_margin_r;
  pos_t                         fixed_target_r;
  pos_t                         min_target_r;
  logic                         place_fixed_r;
  pos_t                         min_gap_r;
  pos_t                         delay_r;
  pos_t                         old_ceil_r;
  logic                         place_ok_r;
  logic   [TIMEOUT_W-1:0]       timeout_r;
  logic                         timeout_hit;
  logic                         start_align;
  logic   [NUM_PATHS-1:0]       anchor_set;
  logic   [   PATH_W-1:0]       anchor_pick;
  logic   [NUM_PATHS-1:0]       watched_r;
  logic   [NUM_PATHS-1:0]       relocated_r;
  logic                         snapshot_stale;

  // Alignment start: every enabled path locked, or the timeout after the first
  // lock. Fixed latency also needs the reference or a path with an offset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_placed || (i_locked == '0)) timeout_r <= '0;
    else if (!timeout_hit) timeout_r <= timeout_r + 1'b1;
  end

  assign timeout_hit = (timeout_r >= {i_align_timeout, WORD_W'(0)});
  assign anchor_set = i_fixed ? (i_locked & i_has_offset) : i_locked;
  assign anchor_pick = anchor_set[i_ref] ? i_ref : lowest(anchor_set);
  assign start_align = (i_locked != '0) && ((i_locked & ~i_settled) == '0) &&
                       (((i_enable & ~i_locked) == '0) || timeout_hit) && (anchor_set != '0);

  // Base of the skew measurement: R once placed, else a locked path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) base_r <= '0;
    else base_r <= i_placed ? i_ptr : i_wr_pos[lowest(i_locked)];
  end

  // Placement
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_realign || snapshot_stale) begin
      place_r <= PL_WAIT;
      calc_r  <= '0;
    end else begin
      case (place_r)
        PL_WAIT:  if (!i_placed && start_align) place_r <= PL_SCAN;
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
  assign consider_set = ((i_locked & i_members) != '0) ? (i_locked & i_members) : i_locked;
  assign latest_diff = scan_margin - latest_r;
  assign first_diff  = scan_ceil_r - first_r;
  assign start_diff  = place_r_pos - start_snap_r[anchor_r];
  assign common_diff = first_r - place_r_pos;
  assign back_diff   = place_r_pos - old_ceil_r;
  assign gap_excess  = i_limit - first_gap_r;

  // A path that the placement uses and that moves to a position not following
  // its last one, as when the far end's sequence numbers jump and the longest
  // line sees the jump last, would leave R behind every path. Such a move
  // between the snapshot and the placement drops the placement.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watched_r   <= '0;
      relocated_r <= '0;
    end else if (place_r == PL_WAIT) begin
      watched_r   <= consider_set | (NUM_PATHS'(1) << anchor_pick);
      relocated_r <= i_relocated;
    end else begin
      relocated_r <= relocated_r | i_relocated;
    end
  end

  assign snapshot_stale = (place_r != PL_WAIT) && (((relocated_r | i_relocated) & watched_r) != '0);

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
      anchor_offset_r   <= i_has_offset[anchor_pick] ? i_offset[anchor_pick] : '0;
      considered_r      <= consider_set;
      margin_snap_r     <= i_margin;
      start_snap_r      <= i_run_start;
      base_snap_r       <= base_d_r;
      old_ceil_r        <= ceil_frame(i_ptr);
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
        if (!i_fixed) begin
          anchor_r        <= scan_index;
          anchor_offset_r <= i_has_offset[scan_index] ? i_offset[scan_index] : '0;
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
          fixed_target_r <= anchor_sum_r - i_latency;
          min_target_r   <= latest_pos_r - i_guard;
          place_fixed_r  <= i_fixed;
          min_gap_r      <= anchor_sum_r - latest_pos_r;
        end
        3'd3: begin
          place_target_r <= (place_fixed_r ? fixed_target_r : min_target_r) + pos_t'(PLACE_LEAD);
          delay_r        <= i_fixed ? i_latency : min_gap_r + i_guard;
        end
        3'd4:    place_r_pos <= ceil_frame(place_target_r);
        3'd5: begin
          // Fixed latency waits until the anchor holds the frame at R. Minimum
          // latency starts no earlier than the first frame every path holds.
          place_ok_r <= ~(i_fixed & start_diff[POS_W-1]);
          if (!i_fixed && first_valid_r && !common_diff[POS_W-1]) place_r_pos <= first_r;
        end
        3'd6: begin
          // R never moves back over rows already delivered.
          if (i_had_placed && back_diff[POS_W-1] && (&back_diff[POS_W-1:DESKEW_AW+1]))
            place_r_pos <= old_ceil_r;
        end
        default: ;
      endcase
    end
  end

  assign o_place         = (place_r == PL_PLACE) && place_ok_r && !snapshot_stale;
  assign o_place_pos     = place_r_pos;
  assign o_delay         = delay_r;
  assign o_anchor        = anchor_r;
  assign o_anchor_offset = anchor_offset_r;
  assign o_base          = base_r;

  // Assertions
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  property p_scan_copy;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      scan_take_r == ((32'(scan_r) < NUM_PATHS) && considered_r[scan_index]) &&
      (32'(scan_index) >= NUM_PATHS || scan_margin_r == margin_snap_r[scan_index]);
  endproperty
  a_scan_copy :
  assert property (p_scan_copy);

  // The lead covers the age of the snapshot: in minimum latency R starts at
  // or ahead of the latest path's position less the guard
  pos_t place_slack;

  assign place_slack = place_r_pos - (i_wr_pos[anchor_r] - i_guard);

  property p_place_ahead;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      o_place && !i_fixed && i_locked[anchor_r] |-> !place_slack[POS_W-1];
  endproperty
  a_place_ahead :
  assert property (p_place_ahead);
`endif

endmodule

// Skew measurement of the deskew. Every write position is taken relative to a
// common base, and registered max and min trees find the earliest locked path,
// the earliest active member and the spread of the locked members. From these
// come the per-path skew readout and the checks that decide whether the read
// pointer may slew or hold for a late path.
module bl_deskew_skew
  import bl_pkg::*;
#(
    parameter  int unsigned NUM_PATHS = 8,
    parameter  int unsigned POS_W     = 25,
    localparam int unsigned LEAVES    = 8
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic [NUM_PATHS-1:0][ POS_W-1:0] i_wr_pos,
    input  logic [NUM_PATHS-1:0]             i_frame_tick,
    input  logic [    POS_W-1:0]             i_base,
    input  logic [    POS_W-1:0]             i_limit,
    input  logic [NUM_PATHS-1:0]             i_locked,
    input  logic [NUM_PATHS-1:0]             i_members,
    input  logic [NUM_PATHS-1:0]             i_active,
    input  logic [    POS_W-1:0]             i_pace_pos,
    input  logic [    POS_W-1:0]             i_room_lim,
    output logic [NUM_PATHS-1:0][ POS_W-1:0] o_margin,
    output logic [NUM_PATHS-1:0][SKEW_W-1:0] o_skew,
    output logic                             o_fit_members,
    output logic [NUM_PATHS-1:0]             o_fit_standby,
    output logic [    POS_W-1:0]             o_room_max
);

  localparam int unsigned DELAY = 3;
  localparam logic [SKEW_W-1:0] SKEW_UNLOCKED = '1;
  localparam logic [SKEW_W-1:0] SKEW_SAT = SKEW_UNLOCKED - 1'b1;
  localparam logic [POS_W-1:0] ROOM_ANY = {1'b0, {(POS_W - 1) {1'b1}}};

  typedef logic [POS_W-1:0] pos_t;

  // Reduction of two candidates; ties keep the first
  function automatic pos_t pick(input pos_t a, input logic a_ok, input pos_t b, input logic b_ok,
                                input logic want_max);
    pos_t diff;
    diff = a - b;
    if (!b_ok) return a;
    if (!a_ok) return b;
    if (want_max) return diff[POS_W-1] ? b : a;
    return diff[POS_W-1] ? a : b;
  endfunction

  // Margins to the base
  pos_t [LEAVES-1:0] margin_r;
  logic [LEAVES-1:0] locked_r;
  logic [LEAVES-1:0] member_r;
  logic [LEAVES-1:0] active_r;

  // Trees: 0 earliest locked, 1 earliest member, 2 latest member, 3 earliest active member
  localparam int unsigned TREES = 4;
  pos_t [ TREES-1:0][       3:0] level1_r;
  logic [ TREES-1:0][       3:0] level1_ok_r;
  pos_t [ TREES-1:0][       1:0] level2_r;
  logic [ TREES-1:0][       1:0] level2_ok_r;
  pos_t [ TREES-1:0]             level3_r;
  logic [ TREES-1:0]             level3_ok_r;
  logic [ TREES-1:0][LEAVES-1:0] leaf_ok;
  logic [ TREES-1:0]             tree_max;

  // Per-path margins delayed to meet the tree outputs
  pos_t [ DELAY-1:0][LEAVES-1:0] margin_d_r;
  logic [ DELAY-1:0][LEAVES-1:0] locked_d_r;

  // Final differences
  pos_t [LEAVES-1:0]             skew_diff_r;
  pos_t [LEAVES-1:0]             standby_diff_r;
  logic [LEAVES-1:0]             locked_f_r;
  logic                          active_any_r;
  pos_t                          spread_r;
  logic                          members_any_r;
  pos_t                          limit_r;
  pos_t [LEAVES-1:0]             skew_live_r;
  logic [LEAVES-1:0]             locked_live_r;

  // Earliest active member ahead of the read position
  pos_t [       1:0]             base_hold_r;
  pos_t                          pace_margin_r;
  pos_t                          pace_d_r;
  pos_t                          ahead_r;

  // Margins to the base
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      margin_r <= '0;
    end else begin
      for (int p = 0; p < LEAVES; p++) begin
        if (p < NUM_PATHS) margin_r[p] <= i_wr_pos[p] - i_base;
        else margin_r[p] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= '0;
      member_r <= '0;
      active_r <= '0;
    end else begin
      locked_r                <= '0;
      member_r                <= '0;
      active_r                <= '0;
      locked_r[NUM_PATHS-1:0] <= i_locked;
      member_r[NUM_PATHS-1:0] <= i_locked & i_members;
      active_r[NUM_PATHS-1:0] <= i_active;
    end
  end

  // Trees
  assign leaf_ok[0] = locked_r;
  assign leaf_ok[1] = member_r;
  assign leaf_ok[2] = member_r;
  assign leaf_ok[3] = active_r;
  assign tree_max   = 4'b1011;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level1_r    <= '0;
      level1_ok_r <= '0;
      level2_r    <= '0;
      level2_ok_r <= '0;
      level3_r    <= '0;
      level3_ok_r <= '0;
    end else begin
      for (int t = 0; t < TREES; t++) begin
        for (int i = 0; i < 4; i++) begin
          level1_r[t][i] <= pick(
              margin_r[2*i], leaf_ok[t][2*i], margin_r[2*i+1], leaf_ok[t][2*i+1], tree_max[t]
          );
          level1_ok_r[t][i] <= leaf_ok[t][2*i] | leaf_ok[t][2*i+1];
        end
        for (int i = 0; i < 2; i++) begin
          level2_r[t][i] <= pick(
              level1_r[t][2*i],
              level1_ok_r[t][2*i],
              level1_r[t][2*i+1],
              level1_ok_r[t][2*i+1],
              tree_max[t]
          );
          level2_ok_r[t][i] <= level1_ok_r[t][2*i] | level1_ok_r[t][2*i+1];
        end
        level3_r[t] <= pick(
            level2_r[t][0], level2_ok_r[t][0], level2_r[t][1], level2_ok_r[t][1], tree_max[t]
        );
        level3_ok_r[t] <= level2_ok_r[t][0] | level2_ok_r[t][1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      margin_d_r <= '0;
      locked_d_r <= '0;
    end else begin
      margin_d_r[0] <= margin_r;
      locked_d_r[0] <= locked_r;
      for (int d = 1; d < DELAY; d++) begin
        margin_d_r[d] <= margin_d_r[d-1];
        locked_d_r[d] <= locked_d_r[d-1];
      end
    end
  end

  // The read position plus D comes two cycles after the word positions it
  // belongs to, so it is taken against the base of that earlier cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_hold_r   <= '0;
      pace_margin_r <= '0;
      pace_d_r      <= '0;
    end else begin
      base_hold_r   <= {base_hold_r[0], i_base};
      pace_margin_r <= i_pace_pos - base_hold_r[1];
      pace_d_r      <= pace_margin_r;
    end
  end

  // Differences to the earliest paths
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r        <= '0;
      spread_r       <= '0;
      members_any_r  <= '0;
      active_any_r   <= '0;
      locked_f_r     <= '0;
      skew_diff_r    <= '0;
      standby_diff_r <= '0;
      ahead_r        <= '0;
    end else begin
      limit_r       <= i_limit;
      spread_r      <= level3_r[1] - level3_r[2];
      members_any_r <= level3_ok_r[1];
      active_any_r  <= level3_ok_r[3];
      ahead_r       <= level3_r[3] - pace_d_r;
      locked_f_r    <= locked_d_r[DELAY-1];
      for (int p = 0; p < LEAVES; p++) begin
        skew_diff_r[p]    <= level3_r[0] - margin_d_r[DELAY-1][p];
        standby_diff_r[p] <= level3_r[3] - margin_d_r[DELAY-1][p];
      end
    end
  end

  logic unused_tree;
  assign unused_tree = ^{level3_ok_r[0], level3_ok_r[2]};

  // Checks and readout
  pos_t              spread_excess;
  pos_t [LEAVES-1:0] standby_excess;

  assign spread_excess = limit_r - spread_r;
  for (genvar p = 0; p < LEAVES; p++) begin : g_excess
    assign standby_excess[p] = limit_r - standby_diff_r[p];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fit_members <= 1'b0;
      o_fit_standby <= '0;
      o_room_max    <= '0;
    end else begin
      o_fit_members <= ~members_any_r | ~spread_excess[POS_W-1];
      o_room_max    <= active_any_r ? i_room_lim - ahead_r : ROOM_ANY;
      for (int p = 0; p < NUM_PATHS; p++) begin
        o_fit_standby[p] <= ~active_any_r | ~standby_excess[p][POS_W-1];
      end
    end
  end

  // The lock flags move with the skews, so a readout never pairs a path's
  // lock with a tree built from an older lock set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_live_r <= '0;
      skew_live_r   <= '0;
    end else begin
      locked_live_r <= locked_f_r;
      for (int p = 0; p < LEAVES; p++) skew_live_r[p] <= skew_diff_r[p];
    end
  end

  // The readout is taken as each path writes word 0 of a frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_skew <= {NUM_PATHS{SKEW_UNLOCKED}};
    end else begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (!i_locked[p]) o_skew[p] <= SKEW_UNLOCKED;
        else if (i_frame_tick[p] && locked_live_r[p]) begin
          if (skew_live_r[p][POS_W-1] || (skew_live_r[p] > pos_t'(SKEW_SAT)))
            o_skew[p] <= skew_live_r[p][POS_W-1] ? '0 : SKEW_SAT;
          else o_skew[p] <= SKEW_W'(skew_live_r[p]);
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_margin
    assign o_margin[p] = margin_r[p];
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

  initial begin
    assert (NUM_PATHS <= LEAVES)
    else $fatal(1, "bl_deskew_skew: at most eight paths");
  end

  property p_unlocked_reads_ones;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) $past(
        !i_locked[0]
    ) |-> o_skew[0] == SKEW_UNLOCKED;
  endproperty
  a_unlocked_reads_ones :
  assert property (p_unlocked_reads_ones);
`endif

endmodule

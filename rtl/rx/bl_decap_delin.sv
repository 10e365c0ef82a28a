// Packet delineation of the container beats. We check a header at all 32 words of
// a beat and work out where each one points before the chain loop needs it. A
// tracker follows the candidates of the hunt, and in lock the walk follows the
// chain with two selects per beat. Each beat leaves with the byte ranges of its packets.
module bl_decap_delin
  import bl_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_beat_valid,
    input  logic [       BEAT_W-1:0] i_beat_data,
    input  logic [BEAT_ENTITIES-1:0] i_beat_err,
    // beat with its packet ranges
    output logic                     o_valid,
    output logic [       BEAT_W-1:0] o_data,
    output logic [BEAT_ENTITIES-1:0] o_err,
    output logic                     o_open_valid,
    output logic                     o_open_last,
    output logic [              7:0] o_open_end,
    output logic                     o_first_valid,
    output logic [              4:0] o_first_pos,
    output logic                     o_first_last,
    output logic [              7:0] o_first_end,
    output logic                     o_second_valid,
    output logic [              4:0] o_second_pos,
    // status and events
    output logic                     o_locked,
    output logic                     o_evt_hec_err
);

  localparam int unsigned POSITIONS = BEAT_BYTES / HDR_BYTES;
  localparam int unsigned POS_W = $clog2(POSITIONS);
  localparam int unsigned AHEAD_W = 7;
  localparam int unsigned REACH_W = 14;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [AHEAD_W-1:0] ahead_t;
  typedef logic [POSITIONS-1:0] flags_t;

  // What a header at one word position says about the next one. The next header
  // lies `ahead` beats after the next one at word `word`, or in this beat when
  // `in_beat`; `soon` marks the next beat.
  // `ends_here` marks a unit that ends in this beat, at byte `end_byte`.
  typedef struct packed {
    logic       good;
    logic       idle;
    logic       in_beat;
    logic       soon;
    logic       ends_here;
    pos_t       word;
    ahead_t     ahead;
    logic [1:0] pad;
    logic [7:0] end_byte;
  } hdr_info_t;

  typedef hdr_info_t [POSITIONS-1:0] hdr_row_t;

  function automatic pos_t first_set(input flags_t flags);
    pos_t index;
    index = '0;
    for (int p = POSITIONS - 1; p >= 0; p--) if (flags[p]) index = pos_t'(p);
    return index;
  endfunction

  function automatic pos_t last_set(input flags_t flags);
    pos_t index;
    index = '0;
    for (int p = 0; p < POSITIONS; p++) if (flags[p]) index = pos_t'(p);
    return index;
  endfunction

  // Header check and next position of word position p
  function automatic hdr_info_t check_header(input logic [31:0] word, input int unsigned p);
    hdr_len_t                field;
    logic      [       15:0] hec;
    logic                    legal;
    logic      [       11:0] words;
    logic      [REACH_W-1:0] reach;
    logic      [        5:0] next_word;
    hdr_info_t               info;

    field = hdr_len_t'({word[7:0], word[15:8]});
    hec   = {word[23:16], word[31:24]};

    if (field.idle) legal = (field.len[1:0] == 2'b00) && (field.len >= 14'(IDLE_MIN_FILL_BYTES));
    else legal = (field.len >= 14'(PKT_MIN_BYTES)) && (field.len <= 14'(PKT_MAX_BYTES));

    // Units in words behind the header, then the next position less one beat
    words = field.len[13:2];
    if (!field.idle && field.len[1:0] != 2'b00) words = words + 1'b1;
    reach = REACH_W'(words) + REACH_W'(p + 1) - REACH_W'(POSITIONS);

    info.good = !field.rsv && legal && (crc16_ccitt16(field) == hec);
    info.idle = field.idle;
    info.in_beat = reach[REACH_W-1];
    info.soon = !reach[REACH_W-1] && (reach[REACH_W-2:POS_W] == '0);
    info.ends_here = reach[REACH_W-1] || (reach == '0);
    info.word = reach[POS_W-1:0];
    info.ahead = reach[POS_W+:AHEAD_W];
    info.pad = field.idle ? 2'b00 : 2'(3'd4 - {1'b0, field.len[1:0]});

    // Bytes of the unit in this beat, valid when it ends here
    next_word = {reach[POS_W] ^ 1'b1, reach[POS_W-1:0]};
    info.end_byte = {next_word, 2'b00} - {6'b0, info.pad};
    return info;
  endfunction

  // ---------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------
  logic                     s0_valid;
  logic [       BEAT_W-1:0] s0_data;
  logic [BEAT_ENTITIES-1:0] s0_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s0_valid <= 1'b0;
    else s0_valid <= i_beat_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      s0_data <= i_beat_data;
      s0_err  <= i_beat_err;
    end
  end

  // ---------------------------------------------------------------------
  // Header checks at every position
  // ---------------------------------------------------------------------
  hdr_row_t                     s1_row_nxt;
  logic                         s1_valid;
  hdr_row_t                     s1_row;
  logic     [       BEAT_W-1:0] s1_data;
  logic     [BEAT_ENTITIES-1:0] s1_err;

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      s1_row_nxt[p] = check_header(s0_data[32*p+:32], p);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid <= 1'b0;
    else s1_valid <= s0_valid;
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid) begin
      s1_row  <= s1_row_nxt;
      s1_data <= s0_data;
      s1_err  <= s0_err;
    end
  end

  // ---------------------------------------------------------------------
  // Candidate tracker
  // ---------------------------------------------------------------------
  // A good header whose next header falls in this beat is confirmed here. One
  // whose next header lies in a later beat takes a slot until that beat.
  flags_t              s1_good;
  flags_t              near_ok;
  flags_t              far_cand;
  logic                near_any;
  pos_t                near_pos;
  pos_t                near_target;
  logic                far_any;
  pos_t                far_low;
  pos_t                far_high;

  logic   [ SLOTS-1:0] slot_valid_r;
  logic   [ SLOTS-1:0] slot_young_r;
  ahead_t [ SLOTS-1:0] slot_ahead_r;
  pos_t   [ SLOTS-1:0] slot_target_r;
  pos_t   [ SLOTS-1:0] slot_pos_r;
  logic   [ SLOTS-1:0] slot_hit;
  logic   [ SLOTS-1:0] slot_confirm;
  logic   [ SLOTS-1:0] slot_kill;
  logic   [ SLOTS-1:0] slot_free;
  logic                free_any;
  logic                free_two;
  logic   [SLOT_W-1:0] free_first;
  logic   [SLOT_W-1:0] free_second;
  logic                walk_fail;
  logic                fail0;
  logic                fail1;
  pos_t                hdr0_pos;
  pos_t                hdr1_pos;

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      s1_good[p]  = s1_row[p].good;
      far_cand[p] = s1_row[p].good && !s1_row[p].in_beat;
    end
    for (int p = 0; p < POSITIONS; p++) begin
      near_ok[p] = s1_row[p].good && s1_row[p].in_beat && s1_good[s1_row[p].word];
    end

    near_any    = |near_ok;
    near_pos    = first_set(near_ok);
    near_target = s1_row[near_pos].word;
    far_any     = |far_cand;
    far_low     = first_set(far_cand);
    far_high    = last_set(far_cand);
  end

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_hit[k] = slot_valid_r[k] && (slot_ahead_r[k] == '0);
      slot_confirm[k] = slot_hit[k] && s1_good[slot_target_r[k]];
      slot_free[k] = !slot_valid_r[k];
      // Only candidates of the failing beat that lie behind the failed header
      // stay, since the hunt resumes right after it.
      slot_kill[k]    = (fail0 && !(slot_young_r[k] && (slot_pos_r[k] > hdr0_pos))) ||
                        (fail1 && !(slot_young_r[k] && (slot_pos_r[k] > hdr1_pos)));
    end

    free_any    = |slot_free;
    free_first  = '0;
    free_second = '0;
    free_two    = 1'b0;
    for (int k = SLOTS - 1; k >= 0; k--) if (slot_free[k]) free_first = SLOT_W'(k);
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (slot_free[k] && SLOT_W'(k) != free_first) begin
        free_second = SLOT_W'(k);
        free_two    = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_young_r <= '0;
    end else begin
      slot_young_r <= '0;

      // Age and retire
      if (s1_valid) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (slot_hit[k]) slot_valid_r[k] <= 1'b0;
          else if (slot_valid_r[k]) slot_ahead_r[k] <= slot_ahead_r[k] - 1'b1;
        end
      end

      for (int k = 0; k < SLOTS; k++) begin
        if (slot_kill[k]) slot_valid_r[k] <= 1'b0;
      end

      // Lowest and highest new candidates take the free slots
      if (s1_valid && far_any && free_any) begin
        slot_valid_r[free_first]  <= 1'b1;
        slot_young_r[free_first]  <= 1'b1;
        slot_ahead_r[free_first]  <= s1_row[far_low].ahead;
        slot_target_r[free_first] <= s1_row[far_low].word;
        slot_pos_r[free_first]    <= far_low;
      end
      if (s1_valid && far_any && free_two && far_high != far_low) begin
        slot_valid_r[free_second]  <= 1'b1;
        slot_young_r[free_second]  <= 1'b1;
        slot_ahead_r[free_second]  <= s1_row[far_high].ahead;
        slot_target_r[free_second] <= s1_row[far_high].word;
        slot_pos_r[free_second]    <= far_high;
      end
    end
  end

  // Tracker to walk
  logic                         s2_valid;
  hdr_row_t                     s2_row;
  logic     [       BEAT_W-1:0] s2_data;
  logic     [BEAT_ENTITIES-1:0] s2_err;
  logic     [        SLOTS-1:0] s2_slot_confirm;
  logic     [        SLOTS-1:0] s2_slot_kill;
  pos_t     [        SLOTS-1:0] s2_slot_target;
  logic                         s2_near;
  pos_t                         s2_near_pos;
  pos_t                         s2_near_target;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid        <= 1'b0;
      s2_slot_confirm <= '0;
      s2_near         <= 1'b0;
    end else begin
      s2_valid        <= s1_valid;
      s2_slot_confirm <= s1_valid ? slot_confirm : '0;
      s2_near         <= s1_valid && near_any;
    end
  end

  // The kill of a failure in the beat ahead is applied one stage later, in
  // the walk, to keep it off the tracker's own path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_slot_kill <= '0;
    else s2_slot_kill <= slot_kill;
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid) begin
      s2_row         <= s1_row;
      s2_data        <= s1_data;
      s2_err         <= s1_err;
      s2_slot_target <= slot_target_r;
      s2_near_pos    <= near_pos;
      s2_near_target <= near_target;
    end
  end

  // ---------------------------------------------------------------------
  // Chain walk
  // ---------------------------------------------------------------------
  // The next header is at word word_r of the coming beat when here_r is set,
  // else ahead_r beats after it. The unit before it is a data packet when
  // open_data_r is set, and ends pad_r bytes short of it. The header table
  // already holds every flag that the next beat needs, so the loop is the two
  // selects and no compare of the position.
  logic                  locked_r;
  logic                  here_r;
  ahead_t                ahead_r;
  pos_t                  word_r;
  logic                  open_data_r;
  logic      [      1:0] pad_r;

  logic      [SLOTS-1:0] slot_live;
  logic                  confirm;
  pos_t                  confirm_target;
  logic                  hdr0;
  hdr_info_t             hdr0_info;
  logic                  hdr1;
  logic                  hdr1_good;
  logic                  hdr1_in_beat;
  logic                  hdr1_soon;
  logic                  hdr1_idle;
  ahead_t                hdr1_ahead;
  pos_t                  hdr1_word;
  logic      [      1:0] hdr1_pad;
  logic                  near_soon;
  logic                  near_idle;
  logic                  near_ends;
  ahead_t                near_ahead;
  pos_t                  near_word;
  logic      [      1:0] near_pad;
  logic      [      7:0] near_end_byte;
  logic                  hunt_near;
  logic                  relock;
  logic                  enter_near;

  always_comb begin
    // Lowest live slot that confirms in this beat
    slot_live      = s2_slot_confirm & ~s2_slot_kill;
    confirm        = |slot_live;
    confirm_target = '0;
    for (int k = SLOTS - 1; k >= 0; k--) if (slot_live[k]) confirm_target = s2_slot_target[k];

    // First header, then the one it points at in the same beat
    hdr0_pos      = locked_r ? word_r : confirm_target;
    hdr0          = s2_valid && (locked_r ? here_r : confirm);
    hdr0_info     = s2_row[hdr0_pos];

    hdr1_pos      = hdr0_info.word;
    hdr1          = hdr0 && hdr0_info.good && hdr0_info.in_beat;
    hdr1_good     = s2_row[hdr1_pos].good;
    hdr1_in_beat  = s2_row[hdr1_pos].in_beat;
    hdr1_soon     = s2_row[hdr1_pos].soon;
    hdr1_idle     = s2_row[hdr1_pos].idle;
    hdr1_ahead    = s2_row[hdr1_pos].ahead;
    hdr1_word     = s2_row[hdr1_pos].word;
    hdr1_pad      = s2_row[hdr1_pos].pad;

    fail0         = hdr0 && !hdr0_info.good;
    fail1         = hdr1 && !hdr1_good;
    walk_fail     = fail0 || fail1;

    // Hunt: a slot confirmation is the older candidate and goes first. A relock
    // in the failing beat needs a confirmed pair behind the failed header, which
    // the 17-word minimum unit only leaves room for behind the first header.
    near_soon     = s2_row[s2_near_target].soon;
    near_idle     = s2_row[s2_near_target].idle;
    near_ends     = s2_row[s2_near_target].ends_here;
    near_ahead    = s2_row[s2_near_target].ahead;
    near_word     = s2_row[s2_near_target].word;
    near_pad      = s2_row[s2_near_target].pad;
    near_end_byte = s2_row[s2_near_target].end_byte;
    hunt_near     = s2_valid && !locked_r && !confirm && s2_near;
    relock        = fail0 && s2_near && (s2_near_pos > hdr0_pos);
    enter_near    = hunt_near || relock;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r    <= 1'b0;
      here_r      <= 1'b0;
      ahead_r     <= '0;
      word_r      <= '0;
      open_data_r <= 1'b0;
      pad_r       <= '0;
    end else if (s2_valid) begin
      if (enter_near) begin
        locked_r    <= 1'b1;
        here_r      <= near_soon;
        ahead_r     <= near_ahead;
        word_r      <= near_word;
        open_data_r <= !near_idle;
        pad_r       <= near_pad;
      end else if (walk_fail) begin
        locked_r    <= 1'b0;
        open_data_r <= 1'b0;
      end else if (hdr1) begin
        locked_r    <= 1'b1;
        here_r      <= hdr1_soon;
        ahead_r     <= hdr1_ahead;
        word_r      <= hdr1_word;
        open_data_r <= !hdr1_idle;
        pad_r       <= hdr1_pad;
      end else if (hdr0) begin
        locked_r    <= 1'b1;
        here_r      <= hdr0_info.soon;
        ahead_r     <= hdr0_info.ahead;
        word_r      <= hdr0_info.word;
        open_data_r <= !hdr0_info.idle;
        pad_r       <= hdr0_info.pad;
      end else if (locked_r) begin
        here_r  <= (ahead_r == AHEAD_W'(1));
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Packet ranges of the beat
  // ---------------------------------------------------------------------
  logic       open_valid;
  logic       open_last;
  logic [7:0] open_end;
  logic       first_any;
  pos_t       first_pos;
  logic       first_idle;
  logic       first_last;
  logic [7:0] first_end;

  always_comb begin
    open_valid = locked_r && open_data_r && !(here_r && word_r == '0);
    open_last  = here_r || (ahead_r == AHEAD_W'(1) && word_r == '0);
    if (here_r) open_end = {1'b0, word_r, 2'b00} - {6'b0, pad_r};
    else if (open_last) open_end = 8'd128 - {6'b0, pad_r};
    else open_end = 8'd128;

    first_any  = enter_near || (hdr0 && !fail0);
    first_pos  = enter_near ? s2_near_target : hdr0_pos;
    first_idle = enter_near ? near_idle : hdr0_info.idle;
    first_last = enter_near ? near_ends : hdr0_info.ends_here;
    first_end  = enter_near ? near_end_byte : hdr0_info.end_byte;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid        <= 1'b0;
      o_open_valid   <= 1'b0;
      o_first_valid  <= 1'b0;
      o_second_valid <= 1'b0;
      o_evt_hec_err  <= 1'b0;
    end else begin
      o_valid        <= s2_valid;
      o_open_valid   <= s2_valid && open_valid;
      o_first_valid  <= first_any && !first_idle;
      o_second_valid <= hdr1 && !fail1 && !enter_near && !hdr1_idle;
      o_evt_hec_err  <= walk_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid) begin
      o_data       <= s2_data;
      o_err        <= s2_err;
      o_open_last  <= open_last;
      o_open_end   <= open_end;
      o_first_pos  <= first_pos;
      o_first_last <= first_last;
      o_first_end  <= first_end;
      o_second_pos <= hdr1_pos;
    end
  end

  assign o_locked = locked_r;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  // Headers are at least 17 words apart, so a beat holds at most two
  property p_two_headers;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) (hdr1 && !fail1) |-> !hdr1_in_beat;
  endproperty
  a_two_headers :
  assert property (p_two_headers);

  // A header confirmed inside the beat has its own next header in a later beat
  property p_near_entry;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) enter_near |-> !near_ends;
  endproperty
  a_near_entry :
  assert property (p_near_entry);

  // No confirmed pair fits behind a failed second header
  property p_no_pair_behind_second;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      fail1 |-> !(s2_near && (s2_near_pos > hdr1_pos));
  endproperty
  a_no_pair_behind_second :
  assert property (p_no_pair_behind_second);

  property p_locked_known;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) !$isunknown(
        locked_r
    );
  endproperty
  a_locked_known :
  assert property (p_locked_known);

  // A packet cannot end in a beat that also ends the packet before it
  property p_open_then_first;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (s2_valid && open_valid && first_any) |-> open_last;
  endproperty
  a_open_then_first :
  assert property (p_open_then_first);
`endif

endmodule

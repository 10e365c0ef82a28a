// Packet delineation of the container beats. We check a header at all 32 words of
// a beat and work out where each one points, and one stage later where the chain
// ends in the beat if its first header is at that word. A tracker follows the
// candidates of the hunt, and in lock the walk takes one select per beat. Each
// beat leaves with the byte ranges of its packets.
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

  // Shortest unit in words, header included
  localparam int unsigned UNIT_MIN_BYTES =
      (PKT_MIN_BYTES < IDLE_MIN_FILL_BYTES) ? PKT_MIN_BYTES : IDLE_MIN_FILL_BYTES;
  localparam int unsigned UNIT_MIN_WORDS = 1 + UNIT_MIN_BYTES / HDR_BYTES;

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

  // Where the chain ends in a beat whose first header is at one word. `second`
  // marks a second header in the same beat, `bad` a failure at either header,
  // and the rest is the state that the last header leaves for the next beat.
  typedef struct packed {
    logic       first_bad;
    logic       second;
    logic       second_in_beat;
    logic       second_idle;
    logic       bad;
    logic       soon;
    logic       idle;
    pos_t       word;
    ahead_t     ahead;
    logic [1:0] pad;
  } chain_info_t;

  typedef chain_info_t [POSITIONS-1:0] chain_row_t;

  // Second header of a pair confirmed inside the beat
  typedef struct packed {
    logic       soon;
    logic       idle;
    logic       ends_here;
    pos_t       word;
    ahead_t     ahead;
    logic [1:0] pad;
    logic [7:0] end_byte;
  } near_info_t;

  // Register state of the walk
  typedef struct packed {
    logic       locked;
    logic       here;
    ahead_t     ahead;
    pos_t       word;
    logic       open_data;
    logic [1:0] pad;
  } walk_state_t;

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
    if (!i_rst_n) s0_err <= '0;
    else if (i_beat_valid) s0_err <= i_beat_err;
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) s0_data <= i_beat_data;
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
    if (!i_rst_n) begin
      s1_row <= '0;
      s1_err <= '0;
    end else if (s0_valid) begin
      s1_row <= s1_row_nxt;
      s1_err <= s0_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid) s1_data <= s0_data;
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

  // Chain from every word
  // Only words at least UNIT_MIN_WORDS on are looked at for the second header,
  // because a good header never points closer. That cuts the selects from 1,024
  // entries to 120.
  hdr_row_t   second_row;
  flags_t     second_here;
  chain_row_t chain_row;
  near_info_t near_info;

  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      second_row[p] = '0;
      for (int q = p + UNIT_MIN_WORDS; q < POSITIONS; q++) begin
        second_row[p] = second_row[p] |
            ({$bits(hdr_info_t) {s1_row[p].word == pos_t'(q)}} & s1_row[q]);
      end
      second_here[p]              = s1_row[p].good && s1_row[p].in_beat;

      chain_row[p].first_bad      = !s1_row[p].good;
      chain_row[p].second         = second_here[p];
      chain_row[p].second_in_beat = second_row[p].in_beat;
      chain_row[p].second_idle    = second_row[p].idle;
      chain_row[p].bad            = !s1_row[p].good || (second_here[p] && !second_row[p].good);
      if (second_here[p]) begin
        chain_row[p].soon  = second_row[p].soon;
        chain_row[p].idle  = second_row[p].idle;
        chain_row[p].word  = second_row[p].word;
        chain_row[p].ahead = second_row[p].ahead;
        chain_row[p].pad   = second_row[p].pad;
      end else begin
        chain_row[p].soon  = s1_row[p].soon;
        chain_row[p].idle  = s1_row[p].idle;
        chain_row[p].word  = s1_row[p].word;
        chain_row[p].ahead = s1_row[p].ahead;
        chain_row[p].pad   = s1_row[p].pad;
      end
    end

    // Second header of the lowest confirmed pair, for the hunt's entry
    near_info.soon      = second_row[near_pos].soon;
    near_info.idle      = second_row[near_pos].idle;
    near_info.ends_here = second_row[near_pos].ends_here;
    near_info.word      = second_row[near_pos].word;
    near_info.ahead     = second_row[near_pos].ahead;
    near_info.pad       = second_row[near_pos].pad;
    near_info.end_byte  = second_row[near_pos].end_byte;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r  <= '0;
      slot_young_r  <= '0;
      slot_ahead_r  <= '0;
      slot_target_r <= '0;
      slot_pos_r    <= '0;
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
  logic                           s2_valid;
  hdr_row_t                       s2_row;
  chain_row_t                     s2_chain;
  logic       [       BEAT_W-1:0] s2_data;
  logic       [BEAT_ENTITIES-1:0] s2_err;
  logic       [        SLOTS-1:0] s2_slot_confirm;
  logic       [        SLOTS-1:0] s2_slot_kill;
  pos_t       [        SLOTS-1:0] s2_slot_target;
  logic                           s2_near;
  pos_t                           s2_near_pos;
  pos_t                           s2_near_target;
  near_info_t                     s2_near_info;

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
    if (!i_rst_n) begin
      s2_row         <= '0;
      s2_chain       <= '0;
      s2_err         <= '0;
      s2_slot_target <= '0;
      s2_near_pos    <= '0;
      s2_near_target <= '0;
      s2_near_info   <= '0;
    end else if (s1_valid) begin
      s2_row         <= s1_row;
      s2_chain       <= chain_row;
      s2_err         <= s1_err;
      s2_slot_target <= slot_target_r;
      s2_near_pos    <= near_pos;
      s2_near_target <= near_target;
      s2_near_info   <= near_info;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid) s2_data <= s1_data;
  end

  // ---------------------------------------------------------------------
  // Chain walk
  // ---------------------------------------------------------------------
  // The next header is at word word_r of the coming beat when here_r is set,
  // else ahead_r beats after it. The unit before it is a data packet when
  // open_data_r is set, and ends pad_r bytes short of it. The next state is
  // formed for a first header at every word from registers alone, so the loop
  // is one select by word_r and the choice of taking it.
  logic                        locked_r;
  logic                        here_r;
  ahead_t                      ahead_r;
  pos_t                        word_r;
  logic                        open_data_r;
  logic        [          1:0] pad_r;

  logic        [    SLOTS-1:0] slot_live;
  logic                        confirm;
  pos_t                        confirm_target;
  logic                        hdr0;
  logic                        hdr0_idle;
  logic                        hdr0_ends;
  logic        [          7:0] hdr0_end_byte;
  logic                        hdr0_first_bad;
  logic                        hdr0_second;
  logic                        hdr0_bad;
  logic                        hdr1_idle;
  logic                        hdr1_in_beat;
  logic                        hdr1;
  logic                        near_soon;
  logic                        near_idle;
  logic                        near_ends;
  ahead_t                      near_ahead;
  pos_t                        near_word;
  logic        [          1:0] near_pad;
  logic        [          7:0] near_end_byte;
  logic                        hunt_near;
  logic                        relock;
  logic                        enter_near;
  flags_t                      relock_at;
  walk_state_t                 walk_now;
  walk_state_t                 walk_near;
  walk_state_t                 walk_count;
  walk_state_t [POSITIONS-1:0] walk_next;
  walk_state_t                 lock_next;
  walk_state_t                 hunt_next;

  always_comb begin
    // Lowest live slot that confirms in this beat
    slot_live      = s2_slot_confirm & ~s2_slot_kill;
    confirm        = |slot_live;
    confirm_target = '0;
    for (int k = SLOTS - 1; k >= 0; k--) if (slot_live[k]) confirm_target = s2_slot_target[k];

    // First header and where its chain ends
    hdr0_pos       = locked_r ? word_r : confirm_target;
    hdr0           = s2_valid && (locked_r ? here_r : confirm);
    hdr0_first_bad = s2_chain[hdr0_pos].first_bad;
    hdr0_second    = s2_chain[hdr0_pos].second;
    hdr0_bad       = s2_chain[hdr0_pos].bad;
    hdr1_idle      = s2_chain[hdr0_pos].second_idle;
    hdr1_in_beat   = s2_chain[hdr0_pos].second_in_beat;
    hdr0_idle      = s2_row[hdr0_pos].idle;
    hdr0_ends      = s2_row[hdr0_pos].ends_here;
    hdr0_end_byte  = s2_row[hdr0_pos].end_byte;

    hdr1_pos       = s2_row[hdr0_pos].word;
    hdr1           = hdr0 && hdr0_second;

    fail0          = hdr0 && hdr0_first_bad;
    fail1          = hdr1 && hdr0_bad;
    walk_fail      = hdr0 && hdr0_bad;

    // Hunt: a slot confirmation is the older candidate and goes first. A relock
    // in the failing beat needs a confirmed pair behind the failed header, which
    // the 17-word minimum unit only leaves room for behind the first header.
    near_soon      = s2_near_info.soon;
    near_idle      = s2_near_info.idle;
    near_ends      = s2_near_info.ends_here;
    near_ahead     = s2_near_info.ahead;
    near_word      = s2_near_info.word;
    near_pad       = s2_near_info.pad;
    near_end_byte  = s2_near_info.end_byte;
    hunt_near      = s2_valid && !locked_r && !confirm && s2_near;
    relock         = fail0 && s2_near && (s2_near_pos > hdr0_pos);
    enter_near     = hunt_near || relock;
  end

  // Next state for a first header at every word
  // A failed header keeps the position fields as they are and only clears the
  // lock and the open packet, as the walk did before the table.
  always_comb begin
    walk_now   = '{locked_r, here_r, ahead_r, word_r, open_data_r, pad_r};
    walk_near  = '{1'b1, near_soon, near_ahead, near_word, !near_idle, near_pad};
    walk_count = '{locked_r, ahead_r == AHEAD_W'(1), ahead_r - 1'b1, word_r, open_data_r, pad_r};

    for (int p = 0; p < POSITIONS; p++) begin
      relock_at[p] = s2_chain[p].first_bad && s2_near && (s2_near_pos > pos_t'(p));
      if (relock_at[p]) begin
        walk_next[p] = walk_near;
      end else if (s2_chain[p].bad) begin
        walk_next[p]           = walk_now;
        walk_next[p].locked    = 1'b0;
        walk_next[p].open_data = 1'b0;
      end else begin
        walk_next[p] = '{
            1'b1,
            s2_chain[p].soon,
            s2_chain[p].ahead,
            s2_chain[p].word,
            !s2_chain[p].idle,
            s2_chain[p].pad
        };
      end
    end

    lock_next = walk_next[word_r];
    hunt_next = walk_next[confirm_target];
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
      if (hdr0 && locked_r) begin
        {locked_r, here_r, ahead_r, word_r, open_data_r, pad_r} <= lock_next;
      end else if (hdr0) begin
        {locked_r, here_r, ahead_r, word_r, open_data_r, pad_r} <= hunt_next;
      end else if (hunt_near) begin
        {locked_r, here_r, ahead_r, word_r, open_data_r, pad_r} <= walk_near;
      end else if (locked_r) begin
        {locked_r, here_r, ahead_r, word_r, open_data_r, pad_r} <= walk_count;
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
    first_idle = enter_near ? near_idle : hdr0_idle;
    first_last = enter_near ? near_ends : hdr0_ends;
    first_end  = enter_near ? near_end_byte : hdr0_end_byte;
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
    if (!i_rst_n) begin
      o_err        <= '0;
      o_open_last  <= 1'b0;
      o_open_end   <= '0;
      o_first_pos  <= '0;
      o_first_last <= 1'b0;
      o_first_end  <= '0;
      o_second_pos <= '0;
    end else if (s2_valid) begin
      o_err        <= s2_err;
      o_open_last  <= open_last;
      o_open_end   <= open_end;
      o_first_pos  <= first_pos;
      o_first_last <= first_last;
      o_first_end  <= first_end;
      o_second_pos <= hdr1_pos;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid) o_data <= s2_data;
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

  // The chain table only looks a shortest unit on for the second header
  property p_second_far_enough;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
        hdr1 |-> ({1'b0, hdr1_pos} >= {1'b0, hdr0_pos} + (POS_W + 1)'(UNIT_MIN_WORDS));
  endproperty
  a_second_far_enough :
  assert property (p_second_far_enough);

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

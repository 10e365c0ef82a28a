// Member-frame striper. It counts words and frames, builds the two overhead
// words of every path, and writes each payload row into the transmit FIFOs of
// all sending paths at once, lane k to the member of rank k and the XOR of the
// data lanes to the parity path. A path that is enabled joins at a frame start
// and only raises valid once its FIFO holds exactly what the fullest running
// FIFO holds. A path that stalls the others or underruns is dropped until
// software disables it.
module bl_stripe
  import bl_pkg::*;
  import bl_stripe_pkg::*;
#(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // The unit reads a few fields of the shared configuration and commands
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                   i_cfg,
    input  cmd_t                                   i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  jc_t                                    i_jc_next,
    output logic                                   o_map_jc_load,
    output jc_t                                    o_map_jc,
    input  logic                                   i_row_valid,
    output logic                                   o_row_ready,
    input  logic                                   i_row_first,
    input  logic    [ NUM_PATHS-1:0][ENTITY_W-1:0] i_row_data,
    input  msg_t                                   i_req_msg,
    input  msg_t                                   i_rsp_msg,
    input  report_t                                i_report,
    output logic                                   o_frame_start,
    output logic                                   o_report_sample,
    output logic    [     SEQ_W-1:0]               o_frame_seq,
    output logic    [     SEQ_W-1:0]               o_turn_seq,
    output logic    [ NUM_PATHS-1:0]               o_tod_sending,
    input  logic    [      TD_W-1:0]               i_td,
    input  logic                                   i_tm_valid,
    input  logic    [PATH_IDX_W-1:0]               i_tm_path,
    output logic                                   o_tod_depart,
    output logic    [ NUM_PATHS-1:0]               o_tx_valid,
    input  logic    [ NUM_PATHS-1:0]               i_tx_ready,
    output logic    [ NUM_PATHS-1:0][ENTITY_W-1:0] o_tx_data,
    output logic    [ NUM_PATHS-1:0]               o_evt_frame_tx,
    output logic    [ NUM_PATHS-1:0]               o_evt_underrun,
    output logic    [ NUM_PATHS-1:0]               o_evt_stuck
);

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned RANK_W = (NUM_PATHS > 1) ? $clog2(NUM_PATHS) : 1;

  // The FIFOs are as deep as a flop array may be. The line ready patterns may
  // drift apart by up to TX_DEPTH - TX_LOW_WATER words before a path counts as
  // stuck, and four words cover the cycles needed to drop it.
  localparam int unsigned TX_DEPTH = 32;
  localparam int unsigned TX_LOW_WATER = 4;
  localparam int unsigned COUNT_W = $clog2(TX_DEPTH + 1);

  // ---------------------------------------------------------------------
  // Word, frame and sequence counters
  // ---------------------------------------------------------------------
  logic              loaded_r;
  logic [WORD_W-1:0] word_r;
  logic [ SEQ_W-1:0] seq_r;
  logic [ SEQ_W-1:0] seq_inc_r;
  logic [ SEQ_W-1:0] seq_nxt;
  logic              preset_pending_r;
  logic [ SEQ_W-1:0] preset_seq_r;
  jc_t               jc_cur_r;
  jc_t               jc_next_r;
  logic              word_go;
  logic              frame_start;
  logic              frame_end;
  logic              room_all;
  logic              is_oh0;
  logic              is_oh1;
  logic              is_payload;

  assign is_oh0      = (word_r == '0);
  assign is_oh1      = (word_r == WORD_W'(1));
  assign is_payload  = ~is_oh0 & ~is_oh1;
  assign word_go     = loaded_r & room_all & (~is_payload | i_row_valid);
  assign frame_start = word_go & is_oh0;
  assign frame_end   = word_go & (word_r == WORD_W'(FRAME_WORDS - 1));
  assign o_row_ready = i_rst_n & loaded_r & room_all & is_payload;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r         <= 1'b0;
      word_r           <= '0;
      seq_r            <= '0;
      seq_inc_r        <= SEQ_W'(1);
      preset_pending_r <= 1'b0;
      preset_seq_r     <= '0;
      jc_cur_r         <= '0;
      jc_next_r        <= '0;
    end else begin
      if (!loaded_r) begin
        loaded_r  <= 1'b1;
        jc_next_r <= i_jc_next;
      end

      if (frame_start) begin
        jc_cur_r  <= jc_next_r;
        jc_next_r <= i_jc_next;
      end

      if (word_go) word_r <= frame_end ? '0 : word_r + 1'b1;

      // Preset lands on the next frame start
      if (i_cmd.seq_preset_load) begin
        preset_pending_r <= ~frame_end;
        preset_seq_r     <= i_cfg.seq_preset;
      end else if (frame_end) begin
        preset_pending_r <= 1'b0;
      end

      if (frame_end) begin
        seq_r     <= seq_nxt;
        seq_inc_r <= seq_nxt + 1'b1;
      end
    end
  end

  // The increment is kept in a register of its own, so that no adder sits in front of the
  // ID CRC that is registered at the frame turn.
  always_comb begin
    if (i_cmd.seq_preset_load) seq_nxt = i_cfg.seq_preset;
    else if (preset_pending_r) seq_nxt = preset_seq_r;
    else seq_nxt = seq_inc_r;
  end

  assign o_map_jc_load = i_rst_n & (~loaded_r | frame_start);
  assign o_map_jc      = i_jc_next;
  assign o_frame_start = i_rst_n & frame_start;
  assign o_frame_seq   = seq_r;

  // ---------------------------------------------------------------------
  // Failure report and time bits of word 0
  // ---------------------------------------------------------------------
  // The report and TD are taken at the edge that fixes the next frame's sequence number, and
  // the ID CRC of that number, the report and TD is registered with them. The CRC is linear,
  // so the word-0 cycle only adds a constant for each path's index and one for TM rather than
  // a 32-bit XOR tree per path.
  report_t                  report_r;
  logic    [      TD_W-1:0] td_r;
  logic                     tm_valid_r;
  logic    [PATH_IDX_W-1:0] tm_path_r;
  logic    [          15:0] id_crc_r;
  logic                     frame_turn;
  logic    [     SEQ_W-1:0] turn_seq;
  logic                     time_frame;

  function automatic logic [15:0] index_term(input logic [PATH_IDX_W-1:0] idx);
    member_t member;
    member = '0;
    member.idx = idx;
    return oh0_id_crc('0, member, '0) ^ oh0_id_crc('0, '0, '0);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic member_t word0_member(input report_t report, input logic tm,
                                           input logic [TD_W-1:0] td,
                                           input logic [PATH_IDX_W-1:0] idx);
    member_tod_t member;
    member = '{rv: report.rv, rt: report.rt, tm: tm, td: td, idx: idx};
    return member_t'(member);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [15:0] tm_term();
    member_tod_t member;
    member = '0;
    member.tm = 1'b1;
    return oh0_id_crc('0, member_t'(member), '0) ^ oh0_id_crc('0, '0, '0);
  endfunction

  assign frame_turn = ~loaded_r | frame_end;
  assign o_report_sample = i_rst_n & frame_turn;
  assign turn_seq = loaded_r ? seq_nxt : seq_r;
  assign o_turn_seq = turn_seq;

  // TM is only ever set in a time frame, whatever the time unit asks for
  assign time_frame = (turn_seq[TOD_MF_BITS-1:0] == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_r   <= '0;
      td_r       <= '0;
      tm_valid_r <= 1'b0;
      tm_path_r  <= '0;
      id_crc_r   <= oh0_id_crc('0, '0, '0);
    end else if (frame_turn) begin
      report_r   <= i_report;
      td_r       <= i_td;
      tm_valid_r <= i_tm_valid & time_frame;
      tm_path_r  <= i_tm_path;
      id_crc_r   <= oh0_id_crc(turn_seq, word0_member(i_report, 1'b0, i_td, '0), i_report.rdef);
    end
  end

  // ---------------------------------------------------------------------
  // Lane of each path in the current frame
  // ---------------------------------------------------------------------
  logic [NUM_PATHS-1:0]             member_r;
  logic [NUM_PATHS-1:0]             parity_r;
  logic [NUM_PATHS-1:0]             lane_used_r;
  logic [NUM_PATHS-1:0][RANK_W-1:0] rank_r;

  // The payload of a frame starts two writes after its JC is taken, so the
  // lane map can follow one cycle behind.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      member_r    <= '0;
      parity_r    <= '0;
      lane_used_r <= '0;
      rank_r      <= '0;
    end else begin
      logic [RANK_W:0] lanes;
      lanes = '0;
      for (int p = 0; p < NUM_PATHS; p++) begin
        logic [RANK_W-1:0] rank;
        rank = '0;
        for (int q = 0; q < p; q++) if (jc_cur_r.mask[q]) rank = rank + 1'b1;
        member_r[p] <= jc_cur_r.mask[p];
        parity_r[p] <= jc_cur_r.par.valid & (32'(jc_cur_r.par.idx) == p);
        rank_r[p]   <= rank;
        lanes = lanes + jc_cur_r.mask[p];
      end
      for (int k = 0; k < NUM_PATHS; k++) lane_used_r[k] <= (32'(lanes) > k);
    end
  end

  // Parity word of the row
  logic [ENTITY_W-1:0] parity_word;

  always_comb begin
    parity_word = '0;
    for (int k = 0; k < NUM_PATHS; k++) begin
      if (lane_used_r[k]) parity_word = parity_word ^ i_row_data[k];
    end
  end

  // ---------------------------------------------------------------------
  // Words of each path
  // ---------------------------------------------------------------------
  oh1_t                               oh1;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] word_data;

  always_comb begin
    oh1.jc_rep = jc_encode(jc_cur_r);
    oh1.req    = msg_encode(i_req_msg);
    oh1.rsp    = msg_encode(i_rsp_msg);
    for (int p = 0; p < NUM_PATHS; p++) begin
      oh0_t oh0;
      logic tm;
      tm         = tm_valid_r & (tm_path_r == PATH_IDX_W'(p));
      oh0.fas    = FAS_PATTERN;
      oh0.seq    = seq_r;
      oh0.member = word0_member(report_r, tm, td_r, PATH_IDX_W'(p));
      oh0.rdef   = report_r.rdef;
      oh0.id_crc = id_crc_r ^ index_term(PATH_IDX_W'(p)) ^ (tm ? tm_term() : 16'h0000);
      oh0.jc_new = jc_encode(i_jc_next);
      if (is_oh0) word_data[p] = oh0;
      else if (is_oh1) word_data[p] = oh1;
      else if (member_r[p]) word_data[p] = i_row_data[rank_r[p]];
      else if (parity_r[p]) word_data[p] = parity_word;
      else word_data[p] = STUFF_ENTITY;
    end
  end

  // ---------------------------------------------------------------------
  // Path states and transmit FIFOs
  // ---------------------------------------------------------------------
  path_state_e                              state_r     [NUM_PATHS];
  logic        [NUM_PATHS-1:0]              fifo_rst_n;
  logic        [NUM_PATHS-1:0]              fifo_push;
  logic        [NUM_PATHS-1:0]              fifo_pop;
  logic        [NUM_PATHS-1:0]              fifo_empty;
  logic        [NUM_PATHS-1:0]              fifo_full;
  logic        [NUM_PATHS-1:0][COUNT_W-1:0] fifo_count;
  logic        [NUM_PATHS-1:0]              writing;
  logic        [NUM_PATHS-1:0]              running;
  logic        [NUM_PATHS-1:0]              sending;
  logic        [NUM_PATHS-1:0]              live;
  logic        [NUM_PATHS-1:0]              low_water;
  logic        [NUM_PATHS-1:0]              underrun;
  logic        [NUM_PATHS-1:0]              stuck;
  logic        [NUM_PATHS-1:0][ WORD_W-1:0] sent_word_r;
  logic        [NUM_PATHS-1:0]              join_ready;
  logic        [NUM_PATHS-1:0]              enable;
  logic        [NUM_PATHS-1:0]              frame_begun;

  // A member or the parity path in force keeps sending whatever its enable bit
  assign enable = i_cfg.tx_path_enable[NUM_PATHS-1:0] | member_r | parity_r;

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      running[p] = (state_r[p] == PATH_RUN) | (state_r[p] == PATH_STOP);
      writing[p] = running[p] | (state_r[p] == PATH_FILL);
      sending[p] = running[p] | (state_r[p] == PATH_DRAIN);
      live[p] = writing[p] | sending[p] | (state_r[p] == PATH_WAIT);
      low_water[p] = running[p] & (fifo_count[p] <= COUNT_W'(TX_LOW_WATER));
      fifo_rst_n[p] = i_rst_n & live[p];
    end
  end

  // Writes wait until every path that takes them has room
  assign room_all = &(~writing | ~fifo_full);

  // Paths that write the frame whose sequence number the turn fixes, from the state each one
  // takes at the turn's edge. A parked path comes back on its own enable bit alone.
  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      o_tod_sending[p] = (enable[p] & ((state_r[p] == PATH_OFF) | (state_r[p] == PATH_WAIT) |
                                       (state_r[p] == PATH_FILL) |
                                       (running[p] & ~underrun[p] & ~stuck[p]))) |
                         ((state_r[p] == PATH_PARK) & i_cfg.tx_path_enable[p]);
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      fifo_push[p]   = word_go & (writing[p] | ((state_r[p] == PATH_WAIT) & is_oh0));
      o_tx_valid[p]  = i_rst_n & sending[p] & ~fifo_empty[p];
      fifo_pop[p]    = o_tx_valid[p] & i_tx_ready[p];
      underrun[p]    = running[p] & fifo_empty[p] & i_tx_ready[p];
      stuck[p]       = running[p] & fifo_full[p] & |(low_water & ~(NUM_PATHS'(1) << p));
      frame_begun[p] = fifo_pop[p] & (sent_word_r[p] == '0);
    end
  end

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_path
    bl_fifo_flop #(
        .WIDTH(ENTITY_W),
        .DEPTH(TX_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(fifo_rst_n[p]),
        .i_push (fifo_push[p]),
        .i_data (word_data[p]),
        .i_pop  (fifo_pop[p]),
        .o_data (o_tx_data[p]),
        .o_empty(fifo_empty[p]),
        .o_full (fifo_full[p]),
        .o_count(fifo_count[p])
    );

    // A path whose enable is low as the last word of a frame is written
    // stops after that frame and empties its FIFO. An enable set again
    // before then takes the path back to RUN, so a withdrawn disable leaves
    // no gap on the line. Underrun and stuck stop it at once.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[p] <= PATH_OFF;
      end else begin
        case (state_r[p])
          PATH_OFF: if (enable[p]) state_r[p] <= PATH_WAIT;
          PATH_WAIT:
          if (!enable[p]) state_r[p] <= PATH_OFF;
          else if (frame_start) state_r[p] <= PATH_FILL;
          PATH_FILL:
          if (!enable[p]) state_r[p] <= PATH_OFF;
          else if (join_ready[p]) state_r[p] <= PATH_RUN;
          PATH_RUN, PATH_STOP:
          if (underrun[p] || stuck[p]) state_r[p] <= PATH_DROP;
          else if (enable[p]) state_r[p] <= PATH_RUN;
          else state_r[p] <= frame_end ? PATH_DRAIN : PATH_STOP;
          PATH_DRAIN: if (fifo_empty[p]) state_r[p] <= PATH_OFF;

          // A dropped path waits for software to clear and set its own enable
          // bit. A member's enable is forced high, so the bit is read raw here.
          PATH_DROP: if (!i_cfg.tx_path_enable[p]) state_r[p] <= PATH_PARK;
          PATH_PARK: if (i_cfg.tx_path_enable[p]) state_r[p] <= PATH_WAIT;
        endcase
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !(writing[p] || sending[p])) sent_word_r[p] <= '0;
      else if (fifo_pop[p])
        sent_word_r[p] <= (sent_word_r[p] == WORD_W'(FRAME_WORDS - 1)) ? '0 : sent_word_r[p] + 1'b1;
    end
  end

  // A joining path gets the same writes as the running paths but pops only from the cycle
  // after its release. We release it when its fill reaches the fullest running fill less
  // that path's pop in this cycle, so that after the edge the two hold the same words and
  // pop the same row. With no path running it waits until its FIFO is full. The fullest
  // fill is taken over pairs and then as a tree, because a chain of eight compares missed
  // the clock in synthesis.
  localparam int unsigned PAIRS = (NUM_PATHS + 1) / 2;
  localparam int PAIR_LEVELS = (PAIRS > 1) ? $clog2(PAIRS) : 0;

  logic [PAIRS-1:0][COUNT_W-1:0] pair_fill;
  logic [  COUNT_W-1:0]          ref_fill;
  logic                          ref_held;
  logic [  COUNT_W-1:0]          join_fill;

  always_comb begin
    for (int g = 0; g < PAIRS; g++) begin
      logic [COUNT_W-1:0] fill;
      fill = '0;
      for (int p = 2 * g; p < 2 * g + 2 && p < NUM_PATHS; p++) begin
        if (running[p] && fifo_count[p] > fill) fill = fifo_count[p];
      end
      pair_fill[g] = fill;
    end
  end

  always_comb begin
    logic [PAIRS-1:0][COUNT_W-1:0] tree;
    tree = pair_fill;
    for (int level = 0; level < PAIR_LEVELS; level++) begin
      for (int i = 0; i < (PAIRS >> (level + 1)); i++) begin
        tree[i] = (tree[2*i] > tree[2*i+1]) ? tree[2*i] : tree[2*i+1];
      end
    end
    ref_fill = tree[0];
  end

  // Some fullest path keeps its head word
  always_comb begin
    ref_held = 1'b0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (running[p] && fifo_count[p] == ref_fill && !fifo_pop[p]) ref_held = 1'b1;
    end
  end

  assign join_fill = ref_held ? ref_fill : ref_fill - 1'b1;

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      join_ready[p] = (running == '0) ? fifo_full[p] : (fifo_count[p] >= join_fill);
    end
  end

  // ---------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------
  logic [NUM_PATHS-1:0] evt_frame_r;
  logic [NUM_PATHS-1:0] evt_underrun_r;
  logic [NUM_PATHS-1:0] evt_stuck_r;
  logic [NUM_PATHS-1:0] tm_begun;
  logic                 tod_depart_r;

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) tm_begun[p] = frame_begun[p] & o_tx_data[p][OH0_TM_BIT];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_frame_r    <= '0;
      evt_underrun_r <= '0;
      evt_stuck_r    <= '0;
      tod_depart_r   <= 1'b0;
    end else begin
      evt_frame_r    <= frame_begun;
      evt_underrun_r <= underrun;
      evt_stuck_r    <= stuck & ~underrun;
      tod_depart_r   <= |tm_begun;
    end
  end

  assign o_evt_frame_tx = evt_frame_r;
  assign o_evt_underrun = evt_underrun_r;
  assign o_evt_stuck    = evt_stuck_r;
  assign o_tod_depart   = tod_depart_r;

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

  // Edges since the reset was last released, saturating. A disable iff reads the
  // value after this edge, so a check that looks back n edges waits while it is n or less.
  logic [1:0] since_reset_r;

  initial since_reset_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || !reset_seen_r) since_reset_r <= '0;
    else if (since_reset_r != '1) since_reset_r <= since_reset_r + 1'b1;
  end

  initial begin
    assert (NUM_PATHS == 1 || NUM_PATHS == 2 || NUM_PATHS == 4 || NUM_PATHS == 8)
    else $fatal(1, "bl_stripe: NUM_PATHS must be 1, 2, 4 or 8");
    assert (FRAME_WORDS >= 16 && (FRAME_WORDS & (FRAME_WORDS - 1)) == 0)
    else $fatal(1, "bl_stripe: FRAME_WORDS must be a power of two of at least 16");
  end

  // Rows and frames stay in step with the mapper
  property p_row_first_in_step;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (i_row_valid && o_row_ready) |-> (i_row_first == (word_r == WORD_W'(OH_WORDS)));
  endproperty
  a_row_first_in_step :
  assert property (p_row_first_in_step);

  // The parity path is a built path and never a data member
  property p_parity_apart;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      jc_cur_r.par.valid |-> (32'(jc_cur_r.par.idx) < NUM_PATHS && !jc_cur_r.mask[jc_cur_r.par.idx]);
  endproperty
  a_parity_apart :
  assert property (p_parity_apart);

  property p_seq_inc;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) seq_inc_r == seq_r + 1'b1;
  endproperty
  a_seq_inc :
  assert property (p_seq_inc);

  // The report of word 0 is taken once per frame, at the turn that fixes its sequence number
  property p_report_at_turn;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) $past(
        i_rst_n
    ) && (report_r != $past(
        report_r
    )) |-> $past(
        frame_turn
    );
  endproperty
  a_report_at_turn :
  assert property (p_report_at_turn);

  property p_tm_in_time_frame;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (word_go && is_oh0 && tm_valid_r) |-> seq_r[TOD_MF_BITS-1:0] == '0;
  endproperty
  a_tm_in_time_frame :
  assert property (p_tm_in_time_frame);

  // At most one path hands a word 0 with TM to its line in a cycle
  property p_one_tm_departure;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) $onehot0(
        tm_begun
    );
  endproperty
  a_one_tm_departure :
  assert property (p_one_tm_departure);

  // Reference parity of the row, from the JC rather than the lane map
  logic [ENTITY_W-1:0] parity_ref;

  always_comb begin
    parity_ref = '0;
    for (int k = 0; k < NUM_PATHS; k++) begin
      if (k < $countones(jc_cur_r.mask)) parity_ref = parity_ref ^ i_row_data[k];
    end
  end

  // A member FIFO never runs dry in service. The underrun test builds with
  // BL_STRIPE_UNDERRUN_TEST to check the drop instead.
`ifndef BL_STRIPE_UNDERRUN_TEST
  property p_no_underrun;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) underrun == '0;
  endproperty
  a_no_underrun :
  assert property (p_no_underrun);
`endif

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_assert
    // A word offered to the line stays until taken, unless the path stops
    a_tx_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      (o_tx_valid[p] && !i_tx_ready[p] && !stuck[p]) |=>
        (o_tx_valid[p] && $stable(
        o_tx_data[p]
    )));

    // A joining path starts with word 0
    a_join_at_frame_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (state_r[p] == PATH_WAIT && fifo_push[p]) |-> is_oh0);

    // Word 0 carries the report and time bits of its frame under a full ID CRC of its own
    // fields, and TM only on the time path of a time frame
    a_word0_report :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (fifo_push[p] && is_oh0) |->
        (word_data[p][OH0_MEMBER_LSB+:8] == {report_r.rv, report_r.rt,
                                             tm_valid_r && tm_path_r == PATH_IDX_W'(p), td_r,
                                             PATH_IDX_W'(p)}) &&
        (word_data[p][OH0_RDEF_LSB+:MAX_PATHS] == report_r.rdef) &&
        (word_data[p][OH0_IDCRC_LSB+:16] == oh0_id_crc(
        seq_r, member_t'(word_data[p][OH0_MEMBER_LSB+:8]), word_data[p][OH0_RDEF_LSB+:MAX_PATHS]
    )));

    // The parity path writes the XOR of the row's data lanes
    a_parity_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (fifo_push[p] && is_payload && jc_cur_r.par.valid && 32'(jc_cur_r.par.idx) == p) |->
        (word_data[p] == parity_ref));
  end
`endif

endmodule

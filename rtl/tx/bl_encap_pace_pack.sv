// Encapsulation packer. Each step places at most one stored beat and, at a
// packet end, the next header into a 128-word assembly buffer at the running
// word pointer. A header waits until its packet's first beats are on their way
// from the RAM, and an idle unit goes in when nothing is stored, when the
// buffer runs short while a packet is awaited, or ahead of a header while the
// RAM reads set the pace. The first stage decides, advances the pointer and
// starts the rotation, the second ends it and writes the buffer, from which
// full beats move to a four-beat prefetch for the NCO.
module bl_encap_pace_pack
  import bl_pkg::*;
  import bl_encap_pace_pkg::*;
#(
    parameter int unsigned LOW_WORDS = 128,
    parameter int unsigned WAIT_WORDS = 160,
    localparam int unsigned BEAT_COUNT_W = 4,
    localparam int unsigned PREFETCH_BEATS = 4,
    localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_BEATS + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // stored beats
    input  logic                         i_beat_ready,
    input  logic  [          BEAT_W-1:0] i_beat_data,
    input  logic  [    BEAT_COUNT_W-1:0] i_beats_coming,
    input  logic                         i_streaming,
    output logic                         o_beat_pop,
    // descriptors
    input  logic                         i_desc_valid,
    input  desc_t                        i_desc,
    output logic                         o_desc_pop,
    // packed beats to the NCO
    input  logic                         i_cont_pop,
    output logic                         o_cont_ready,
    output logic  [          BEAT_W-1:0] o_cont_data,
    output logic  [PREFETCH_COUNT_W-1:0] o_cont_count
);

  localparam int unsigned ASSEMBLY_BEATS = 4;
  localparam int unsigned ASSEMBLY_WORDS = ASSEMBLY_BEATS * BEAT_WORDS;
  localparam int unsigned POS_W = $clog2(ASSEMBLY_WORDS);
  localparam int unsigned PTR_W = POS_W + 2;
  localparam int unsigned NWORDS_W = 7;
  localparam int unsigned STEP_MAX_WORDS = 64;
  localparam int unsigned LIMIT_W = POS_W + 1;
  localparam int unsigned SHORT_BEATS = 4;
  localparam logic [31:0] IDLE_HDR = hdr_word(IDLE_LEN_FIELD);

  // Decision stage
  logic                                              in_pkt_r;
  logic        [   PKT_BEATS_W-1:0]                  beats_left_r;
  logic        [    BYTE_IDX_W-1:0]                  last_m1_r;
  logic        [      NWORDS_W-1:0]                  last_words_r;
  logic        [      NWORDS_W-1:0]                  last_hdr_words_r;
  logic        [      NWORDS_W-1:0]                  last_idle_words_r;
  logic        [      NWORDS_W-1:0]                  last_both_words_r;
  logic        [       LIMIT_W-1:0]                  limit_data_r;
  logic        [       LIMIT_W-1:0]                  limit_hdr_r;
  logic        [       LIMIT_W-1:0]                  limit_idle_r;
  logic        [       LIMIT_W-1:0]                  limit_both_r;
  logic        [         PTR_W-1:0]                  place_ptr_r;
  logic        [         PTR_W-1:0]                  taken_ptr_r;
  logic        [         PTR_W-1:0]                  sent_ptr_r;
  logic        [         PTR_W-1:0]                  written_ptr_r;

  logic        [         PTR_W-1:0]                  ahead;
  logic        [       LIMIT_W-1:0]                  assembly_used;
  logic        [       LIMIT_W-1:0]                  room_limit;
  logic                                              room;
  logic                                              room_kept;
  logic        [       LIMIT_W-1:0]                  pad_limit;
  logic                                              pad_kept;
  logic                                              pad_freed;
  logic                                              pad;
  logic                                              room_freed;
  logic                                              low;
  logic                                              is_last;
  logic                                              next_after_last;
  logic                                              next_at_hdr;
  logic        [  BEAT_COUNT_W-1:0]                  next_need;
  logic                                              next_short;
  logic                                              may_wait;
  logic                                              last_bare;
  logic                                              hdr1_valid;
  logic                                              step_mid;
  logic                                              step_last;
  logic                                              step_hdr;
  logic                                              step_idle;
  logic                                              step;
  logic                                              load_next;
  logic                                              hdr1_is_pkt;
  logic                                              hdr2_valid;
  logic        [      NWORDS_W-1:0]                  data_words;
  logic        [      NWORDS_W-1:0]                  step_words;
  logic        [         PTR_W-1:0]                  place_ptr_nxt;
  logic        [         POS_W-1:0]                  hdr1_pos;
  logic        [         POS_W-1:0]                  hdr2_pos;
  logic        [      NWORDS_W-1:0]                  next_last_words;

  // Data into the shifter
  logic        [        BEAT_W-1:0]                  masked;
  beat_words_t                                       coarse;

  // Write stage
  logic                                              s1_valid_r;
  logic                                              s1_has_data_r;
  beat_words_t                                       s1_data_r;
  logic        [         POS_W-1:0]                  s1_start_r;
  logic        [         POS_W-1:0]                  s1_end_r;
  logic        [         POS_W-1:0]                  s1_data_end_r;
  logic        [         PTR_W-1:0]                  s1_end_ptr_r;
  logic                                              s1_hdr1_valid_r;
  logic        [   CONT_WORD_W-1:0]                  s1_hdr1_word_r;
  logic        [         POS_W-1:0]                  s1_hdr1_pos_r;
  logic                                              s1_hdr2_valid_r;
  logic        [   CONT_WORD_W-1:0]                  s1_pkt_hdr_r;
  logic        [         POS_W-1:0]                  s1_hdr2_pos_r;

  beat_words_t                                       fine;
  logic        [ASSEMBLY_WORDS-1:0]                  step_mask;
  logic        [ASSEMBLY_WORDS-1:0]                  data_mask;
  logic        [ASSEMBLY_WORDS-1:0]                  hdr1_hot;
  logic        [ASSEMBLY_WORDS-1:0]                  hdr2_hot;

  logic        [ASSEMBLY_WORDS-1:0][CONT_WORD_W-1:0] assembly_r;
  logic                                              move;
  logic        [        BEAT_W-1:0]                  move_data;
  logic                                              full_beat_ready;
  logic        [         PTR_W-1:0]                  written_ahead;
  logic                                              direct_pop;
  logic        [        BEAT_W-1:0]                  prefetch_data;
  logic                                              prefetch_empty;
  logic                                              prefetch_full;

  // Helpers
  function automatic beat_words_t rotate_words(input beat_words_t words, input int unsigned amount);
    beat_words_t rotated;
    for (int q = 0; q < BEAT_WORDS; q++) rotated[q] = words[(q+BEAT_WORDS-amount)%BEAT_WORDS];
    return rotated;
  endfunction

  function automatic logic [ASSEMBLY_WORDS-1:0] ring_range(input logic [POS_W-1:0] first,
                                                           input logic [POS_W-1:0] limit);
    logic [ASSEMBLY_WORDS-1:0] from_first;
    logic [ASSEMBLY_WORDS-1:0] below_limit;
    for (int a = 0; a < ASSEMBLY_WORDS; a++) begin
      from_first[a]  = (POS_W'(a) >= first);
      below_limit[a] = (POS_W'(a) < limit);
    end
    return (first <= limit) ? (from_first & below_limit) : (from_first | below_limit);
  endfunction

  // Occupancy of the assembly buffer and the prefetch
  assign ahead = written_ptr_r - sent_ptr_r;
  assign assembly_used = LIMIT_W'(place_ptr_r - taken_ptr_r);
  assign low = (32'(ahead) < LOW_WORDS);

  // Step choice. A packet header is placed once the beats that the packet
  // will need first have been asked for from the RAM. That is all of them for
  // a packet of up to four beats while the reader is close behind the writer,
  // since its rows may then come one beat at a time, and otherwise the first
  // two, as the reader then streams whole rows. Asked-for beats arrive within
  // two cycles, so a packet stalls the packer only briefly at its start. A
  // stored packet that is not ready yet is waited for while the buffer is
  // well filled, and an idle unit goes in its place otherwise.
  assign is_last = (beats_left_r == PKT_BEATS_W'(1));
  assign next_short = (i_desc.beats <= PKT_BEATS_W'(SHORT_BEATS));
  assign next_need       = (next_short && !i_streaming) ? BEAT_COUNT_W'(i_desc.beats) :
                           (i_desc.beats == PKT_BEATS_W'(1)) ? BEAT_COUNT_W'(1) : BEAT_COUNT_W'(2);
  assign next_after_last = i_desc_valid & (i_beats_coming > next_need);
  assign next_at_hdr = i_desc_valid & (i_beats_coming >= next_need);
  assign may_wait = i_desc_valid & (32'(ahead) >= WAIT_WORDS);

  // A step goes ahead only if all of its words fit in the assembly buffer.
  // The limits for a packet's last beat are set when the packet starts.
  always_comb begin
    if (!in_pkt_r && !next_at_hdr) room_limit = LIMIT_W'(ASSEMBLY_WORDS - IDLE_UNIT_WORDS);
    else if (!in_pkt_r) room_limit = LIMIT_W'(ASSEMBLY_WORDS - 1);
    else if (!is_last) room_limit = LIMIT_W'(ASSEMBLY_WORDS - BEAT_WORDS);
    else if (next_after_last) room_limit = limit_hdr_r;
    else if (may_wait) room_limit = limit_data_r;
    else room_limit = limit_idle_r;
  end

  assign pad_limit   = in_pkt_r ? limit_both_r : LIMIT_W'(ASSEMBLY_WORDS - IDLE_UNIT_WORDS - 1);

  // A beat that leaves the buffer in this cycle has been read by the time this
  // step is written, so its words count as free. The comparisons are made
  // ahead of the late move decision.
  assign room_kept   = ({1'b0, assembly_used} <= {1'b0, room_limit});
  assign room_freed  = ({1'b0, assembly_used} <= {1'b0, room_limit} + (LIMIT_W + 1)'(BEAT_WORDS));
  assign room        = (move || direct_pop) ? room_freed : room_kept;
  assign pad_kept    = ({1'b0, assembly_used} <= {1'b0, pad_limit});
  assign pad_freed   = ({1'b0, assembly_used} <= {1'b0, pad_limit} + (LIMIT_W + 1)'(BEAT_WORDS));

  // While the buffer runs low, an idle unit goes in ahead of the next packet
  // header if it fits, so that short packets read at the RAM limit keep the
  // NCO fed. It is left out rather than stall the step.
  assign pad         = low & ((move || direct_pop) ? pad_freed : pad_kept);

  assign step_mid    = in_pkt_r & i_beat_ready & ~is_last & room;
  assign step_last   = in_pkt_r & i_beat_ready & is_last & room;
  assign step_hdr    = ~in_pkt_r & next_at_hdr & room;
  assign step_idle   = ~in_pkt_r & ~next_at_hdr & ~may_wait & room;
  assign step        = step_mid | step_last | step_hdr | step_idle;

  assign load_next   = (step_last & next_after_last) | step_hdr;
  assign last_bare   = step_last & ~next_after_last & may_wait;
  assign hdr1_valid  = ~step_mid & ~last_bare;
  assign hdr1_is_pkt = load_next & ~pad;
  assign hdr2_valid  = load_next & pad;

  always_comb begin
    data_words = '0;
    step_words = '0;
    if (step_mid) begin
      data_words = NWORDS_W'(BEAT_WORDS);
      step_words = NWORDS_W'(BEAT_WORDS);
    end else if (step_last) begin
      data_words = last_words_r;
      if (next_after_last && pad) step_words = last_both_words_r;
      else if (next_after_last) step_words = last_hdr_words_r;
      else if (may_wait) step_words = last_words_r;
      else step_words = last_idle_words_r;
    end else if (step_hdr) begin
      step_words = pad ? NWORDS_W'(IDLE_UNIT_WORDS + 1) : NWORDS_W'(1);
    end else if (step_idle) begin
      step_words = NWORDS_W'(IDLE_UNIT_WORDS);
    end
  end

  assign place_ptr_nxt = place_ptr_r + PTR_W'(step_words);
  assign hdr1_pos = place_ptr_r[POS_W-1:0] + data_words;
  assign hdr2_pos = place_ptr_r[POS_W-1:0] + data_words + POS_W'(IDLE_UNIT_WORDS);

  assign o_beat_pop = step_mid | step_last;
  assign o_desc_pop = load_next;

  // Words in the last stored beat of the next packet
  assign next_last_words = NWORDS_W'(i_desc.last_m1[BYTE_IDX_W-1:2]) + NWORDS_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pkt_r     <= 1'b0;
      beats_left_r <= '0;
      place_ptr_r  <= '0;
    end else begin
      if (step) place_ptr_r <= place_ptr_nxt;
      if (load_next) begin
        in_pkt_r     <= 1'b1;
        beats_left_r <= i_desc.beats;
      end else if (step_last) begin
        in_pkt_r     <= 1'b0;
        beats_left_r <= '0;
      end else if (step_mid) begin
        beats_left_r <= beats_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_m1_r         <= '0;
      last_words_r      <= '0;
      last_hdr_words_r  <= '0;
      last_idle_words_r <= '0;
      last_both_words_r <= '0;
      limit_data_r      <= '0;
      limit_hdr_r       <= '0;
      limit_idle_r      <= '0;
      limit_both_r      <= '0;
    end else begin
      if (load_next) begin
        last_m1_r <= i_desc.last_m1;
        last_words_r <= next_last_words;
        last_hdr_words_r <= NWORDS_W'(i_desc.last_m1[BYTE_IDX_W-1:2]) + NWORDS_W'(2);
        last_idle_words_r <= NWORDS_W'(i_desc.last_m1[BYTE_IDX_W-1:2]) + NWORDS_W'(1 + IDLE_UNIT_WORDS);
        last_both_words_r <= NWORDS_W'(i_desc.last_m1[BYTE_IDX_W-1:2]) + NWORDS_W'(2 + IDLE_UNIT_WORDS);
        limit_data_r <= LIMIT_W'(ASSEMBLY_WORDS - 1) - LIMIT_W'(i_desc.last_m1[BYTE_IDX_W-1:2]);
        limit_hdr_r <= LIMIT_W'(ASSEMBLY_WORDS - 2) - LIMIT_W'(i_desc.last_m1[BYTE_IDX_W-1:2]);
        limit_idle_r      <= LIMIT_W'(ASSEMBLY_WORDS - 1 - IDLE_UNIT_WORDS) -
                             LIMIT_W'(i_desc.last_m1[BYTE_IDX_W-1:2]);
        limit_both_r      <= LIMIT_W'(ASSEMBLY_WORDS - 2 - IDLE_UNIT_WORDS) -
                             LIMIT_W'(i_desc.last_m1[BYTE_IDX_W-1:2]);
      end
    end
  end

  // Shifter, first half: clear the tail bytes of a last beat and rotate by
  // whole groups of eight words
  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      masked[8*b+:8] = (!is_last || BYTE_IDX_W'(b) <= last_m1_r) ? i_beat_data[8*b+:8] : 8'h00;
    end
  end

  assign coarse = rotate_words(masked, 8 * 32'(place_ptr_r[BEAT_WORD_IDX_W-1:3]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= step;
  end

  // The stage registers load every cycle and count only with the valid flag,
  // which keeps the late step decision off their enables.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_has_data_r   <= 1'b0;
      s1_start_r      <= '0;
      s1_end_r        <= '0;
      s1_data_end_r   <= '0;
      s1_end_ptr_r    <= '0;
      s1_hdr1_valid_r <= 1'b0;
      s1_hdr1_word_r  <= '0;
      s1_hdr1_pos_r   <= '0;
      s1_hdr2_valid_r <= 1'b0;
      s1_pkt_hdr_r    <= '0;
      s1_hdr2_pos_r   <= '0;
    end else begin
      s1_has_data_r   <= step_mid | step_last;
      s1_start_r      <= place_ptr_r[POS_W-1:0];
      s1_end_r        <= place_ptr_nxt[POS_W-1:0];
      s1_data_end_r   <= hdr1_pos;
      s1_end_ptr_r    <= place_ptr_nxt;
      s1_hdr1_valid_r <= hdr1_valid;
      s1_hdr1_word_r  <= hdr1_is_pkt ? i_desc.hdr : IDLE_HDR;
      s1_hdr1_pos_r   <= hdr1_pos;
      s1_hdr2_valid_r <= hdr2_valid;
      s1_pkt_hdr_r    <= i_desc.hdr;
      s1_hdr2_pos_r   <= hdr2_pos;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_data_r <= coarse;
  end

  // Shifter, second half: rotate by the remaining words and write. Every word
  // of a step is written, with data, a header or zero fill, so the buffer
  // needs no clearing. A second header is always the packet header that
  // follows an idle unit.
  assign fine      = rotate_words(s1_data_r, 32'(s1_start_r[2:0]));
  assign step_mask = ring_range(s1_start_r, s1_end_r);
  assign data_mask = s1_has_data_r ? ring_range(s1_start_r, s1_data_end_r) : '0;

  always_comb begin
    for (int a = 0; a < ASSEMBLY_WORDS; a++) begin
      hdr1_hot[a] = s1_hdr1_valid_r && (s1_hdr1_pos_r == POS_W'(a));
      hdr2_hot[a] = s1_hdr2_valid_r && (s1_hdr2_pos_r == POS_W'(a));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < ASSEMBLY_WORDS; a++) begin
      if (s1_valid_r && step_mask[a]) begin
        if (hdr1_hot[a]) assembly_r[a] <= s1_hdr1_word_r;
        else if (hdr2_hot[a]) assembly_r[a] <= s1_pkt_hdr_r;
        else if (data_mask[a]) assembly_r[a] <= fine[a%BEAT_WORDS];
        else assembly_r[a] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) written_ptr_r <= '0;
    else if (s1_valid_r) written_ptr_r <= s1_end_ptr_r;
  end

  // Move full beats to the prefetch. While the prefetch is empty the NCO takes
  // a full beat straight from the assembly buffer instead.
  assign written_ahead   = written_ptr_r - taken_ptr_r;
  assign full_beat_ready = (32'(written_ahead) >= BEAT_WORDS);
  assign direct_pop      = i_cont_pop & prefetch_empty;
  assign move            = full_beat_ready & ~prefetch_full & ~direct_pop;

  always_comb begin
    move_data = '0;
    for (int w = 0; w < BEAT_WORDS; w++) begin
      move_data[CONT_WORD_W*w+:CONT_WORD_W] = assembly_r[{
        taken_ptr_r[POS_W-1:BEAT_WORD_IDX_W], BEAT_WORD_IDX_W'(w)
      }];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_ptr_r <= '0;
      sent_ptr_r  <= '0;
    end else begin
      if (move || direct_pop) taken_ptr_r <= taken_ptr_r + PTR_W'(BEAT_WORDS);
      if (i_cont_pop) sent_ptr_r <= sent_ptr_r + PTR_W'(BEAT_WORDS);
    end
  end

  bl_fifo_flop #(
      .WIDTH(BEAT_W),
      .DEPTH(PREFETCH_BEATS)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (move),
      .i_data (move_data),
      .i_pop  (i_cont_pop & ~prefetch_empty),
      .o_data (prefetch_data),
      .o_empty(prefetch_empty),
      .o_full (prefetch_full),
      .o_count(o_cont_count)
  );

  assign o_cont_ready = ~prefetch_empty | full_beat_ready;
  assign o_cont_data  = prefetch_empty ? move_data : prefetch_data;

  // Assertions
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  logic [     31:0] words_placed_r;
  logic [     31:0] last_hdr_r;
  logic             hdr_seen_r;
  logic [     31:0] hdr1_abs;

  logic [PTR_W-1:0] placed_ahead;
  logic [PTR_W-1:0] in_flight;

  assign placed_ahead = place_ptr_nxt - taken_ptr_r;
  assign in_flight    = place_ptr_r - written_ptr_r;
  assign hdr1_abs     = words_placed_r + 32'(data_words);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_placed_r <= '0;
      last_hdr_r     <= '0;
      hdr_seen_r     <= 1'b0;
    end else if (step) begin
      words_placed_r <= words_placed_r + 32'(step_words);
      if (hdr1_valid) begin
        last_hdr_r <= hdr2_valid ? hdr1_abs + IDLE_UNIT_WORDS : hdr1_abs;
        hdr_seen_r <= 1'b1;
      end
    end
  end

  property p_header_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      step && hdr1_valid && hdr_seen_r |-> hdr1_abs - last_hdr_r >= MIN_UNIT_WORDS;
  endproperty
  a_header_spacing :
  assert property (p_header_spacing);

  property p_first_header_at_zero;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      step && !hdr_seen_r |-> !step_mid && data_words == '0 &&
      place_ptr_r == '0;
  endproperty
  a_first_header_at_zero :
  assert property (p_first_header_at_zero);

  property p_assembly_room;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      step |-> 32'(placed_ahead) <= ASSEMBLY_WORDS + ((move || direct_pop) ? BEAT_WORDS : 0);
  endproperty
  a_assembly_room :
  assert property (p_assembly_room);

  property p_step_size;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) 32'(step_words) <= STEP_MAX_WORDS;
  endproperty
  a_step_size :
  assert property (p_step_size);

  property p_prefetch_pop;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) i_cont_pop |-> o_cont_ready;
  endproperty
  a_prefetch_pop :
  assert property (p_prefetch_pop);

  property p_written_before_move;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      32'(written_ahead) <= ASSEMBLY_WORDS && 32'(in_flight) <= STEP_MAX_WORDS;
  endproperty
  a_written_before_move :
  assert property (p_written_before_move);
`endif

endmodule

// Packet extraction and realignment to byte 0 of the egress beats. Every beat of a
// packet is turned by the same word count, and an egress beat is the carried part
// of the previous beat merged with the current one. A beat can close one packet,
// hold a whole one and open a third, so three two-stage rotators work side by side.
module bl_decap_extract
  import bl_pkg::*;
#(
    localparam int unsigned OUT_BEATS = 3
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // beat with its packet ranges
    input  logic                                 i_valid,
    input  logic [       BEAT_W-1:0]             i_data,
    input  logic [BEAT_ENTITIES-1:0]             i_err,
    input  logic                                 i_open_valid,
    input  logic                                 i_open_last,
    input  logic [              7:0]             i_open_end,
    input  logic                                 i_first_valid,
    input  logic [              4:0]             i_first_pos,
    input  logic                                 i_first_last,
    input  logic [              7:0]             i_first_end,
    input  logic                                 i_second_valid,
    input  logic [              4:0]             i_second_pos,
    // egress beats in order: open packet, its rest, first packet
    output logic [    OUT_BEATS-1:0]             o_push_valid,
    output logic [    OUT_BEATS-1:0][BEAT_W-1:0] o_push_data,
    output logic [    OUT_BEATS-1:0][       7:0] o_push_keep,
    output logic [    OUT_BEATS-1:0]             o_push_last,
    output logic [    OUT_BEATS-1:0]             o_push_user,
    input  logic                                 i_damaged
);

  localparam int unsigned WORDS = BEAT_BYTES / 4;
  localparam int unsigned ROT_W = $clog2(WORDS);
  localparam int unsigned ROTATORS = 3;
  localparam int unsigned ROT_OPEN = 0;
  localparam int unsigned ROT_FIRST = 1;
  localparam int unsigned ROT_SECOND = 2;

  typedef logic [ROT_W-1:0] rot_t;
  typedef logic [WORDS-1:0][31:0] words_t;

  // Word j of the result is word (j + amount) mod WORDS of the beat
  function automatic words_t rotate(input words_t beat, input int unsigned amount);
    words_t result;
    for (int j = 0; j < WORDS; j++) result[j] = beat[(j+amount)%WORDS];
    return result;
  endfunction

  function automatic words_t rotate_low(input words_t beat, input logic [1:0] amount);
    case (amount)
      2'd0: return beat;
      2'd1: return rotate(beat, 1);
      2'd2: return rotate(beat, 2);
      default: return rotate(beat, 3);
    endcase
  endfunction

  function automatic words_t rotate_high(input words_t beat, input logic [2:0] amount);
    words_t result;
    result = beat;
    for (int step = 0; step < 8; step++) begin
      if (amount == 3'(step)) result = rotate(beat, 4 * step);
    end
    return result;
  endfunction

  // Entities touched by bytes [start, end) of a beat
  function automatic logic [BEAT_ENTITIES-1:0] touched(input logic [7:0] start,
                                                       input logic [7:0] stop);
    logic [BEAT_ENTITIES-1:0] mask;
    for (int k = 0; k < BEAT_ENTITIES; k++) begin
      mask[k] = (9'(16 * k) < {1'b0, stop}) && (9'(16 * k + 16) > {1'b0, start});
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------
  // Rotation amounts, errors, first rotation stage
  // ---------------------------------------------------------------------
  rot_t                open_rot_r;
  rot_t [ROTATORS-1:0] rot;
  logic [         7:0] first_start;
  logic [         7:0] first_stop;
  logic [         7:0] second_start;
  rot_t                open_fill;
  logic                open_err_seg;
  logic                first_err_seg;
  logic                second_err_seg;

  always_comb begin
    rot[ROT_OPEN]   = open_rot_r;
    open_fill       = rot_t'(0) - open_rot_r;
    rot[ROT_FIRST]  = i_first_pos + 1'b1;
    rot[ROT_SECOND] = i_second_pos + 1'b1;

    first_start     = {1'b0, i_first_pos, 2'b00};
    first_stop      = i_first_last ? i_first_end : 8'd128;
    second_start    = {1'b0, i_second_pos, 2'b00};
    open_err_seg    = |(i_err & touched(8'd0, i_open_end));
    first_err_seg   = |(i_err & touched(first_start, first_stop));
    second_err_seg  = |(i_err & touched(second_start, 8'd128));
  end

  // A packet that starts here sets the rotation of its later beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_rot_r <= '0;
    else if (i_valid && i_second_valid) open_rot_r <= rot[ROT_SECOND];
    else if (i_valid && i_first_valid) open_rot_r <= rot[ROT_FIRST];
  end

  logic                       a_valid;
  words_t [ROTATORS-1:0]      a_beat;
  logic   [ROTATORS-1:0][2:0] a_rot_high;
  logic   [   WORDS-1:0]      a_carry_words;
  logic   [         8:0]      a_open_bytes;
  logic                       a_open_valid;
  logic                       a_open_last;
  logic                       a_first_valid;
  logic                       a_first_last;
  logic   [         7:0]      a_first_keep;
  logic                       a_second_valid;
  logic                       a_open_err;
  logic                       a_first_err;
  logic                       a_second_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid        <= 1'b0;
      a_open_valid   <= 1'b0;
      a_first_valid  <= 1'b0;
      a_second_valid <= 1'b0;
    end else begin
      a_valid        <= i_valid;
      a_open_valid   <= i_valid && i_open_valid;
      a_first_valid  <= i_valid && i_first_valid;
      a_second_valid <= i_valid && i_second_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int r = 0; r < ROTATORS; r++) a_beat[r] <= rotate_low(words_t'(i_data), rot[r][1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_rot_high    <= '0;
      a_carry_words <= '0;
      a_open_bytes  <= '0;
      a_open_last   <= 1'b0;
      a_first_last  <= 1'b0;
      a_first_keep  <= '0;
      a_open_err    <= '0;
      a_first_err   <= '0;
      a_second_err  <= '0;
    end else if (i_valid) begin
      for (int r = 0; r < ROTATORS; r++) a_rot_high[r] <= rot[r][ROT_W-1:2];
      // The carried part of the open packet fills the words below open_fill
      for (int j = 0; j < WORDS; j++) a_carry_words[j] <= rot_t'(j) < open_fill;
      a_open_bytes <= {2'b00, open_fill, 2'b00} + {1'b0, i_open_end};
      a_open_last  <= i_open_last;
      a_first_last <= i_first_last;
      a_first_keep <= i_first_end - {rot[ROT_FIRST], 2'b00};
      a_open_err   <= open_err_seg;
      a_first_err  <= first_err_seg;
      a_second_err <= second_err_seg;
    end
  end

  // ---------------------------------------------------------------------
  // Second rotation stage and beat assembly
  // ---------------------------------------------------------------------
  words_t [ROTATORS-1:0] rotated;
  words_t                carry_r;
  logic                  carry_open_r;
  logic                  carry_err_r;
  words_t                merged;
  logic   [         8:0] open_bytes;
  logic                  open_full;
  logic                  open_rest;
  logic                  open_user;

  always_comb begin
    for (int r = 0; r < ROTATORS; r++) rotated[r] = rotate_high(a_beat[r], a_rot_high[r]);

    for (int j = 0; j < WORDS; j++) begin
      merged[j] = a_carry_words[j] ? carry_r[j] : rotated[ROT_OPEN][j];
    end

    open_bytes = a_open_bytes;
    open_full = open_bytes >= 9'd128;
    open_rest = a_open_last && (open_bytes > 9'd128);
    open_user = carry_err_r || a_open_err;

    // Open packet: the beat the carry completes, or its last beat
    o_push_valid[0] = a_valid && a_open_valid && (open_full || a_open_last);
    o_push_data[0] = BEAT_W'(merged);
    o_push_keep[0] = open_full ? 8'd128 : open_bytes[7:0];
    o_push_last[0] = a_open_last && !open_rest;
    o_push_user[0] = a_open_last && !open_rest && open_user;

    // Open packet: what is left of it after a full beat
    o_push_valid[1] = a_valid && a_open_valid && open_rest;
    o_push_data[1] = BEAT_W'(rotated[ROT_OPEN]);
    o_push_keep[1] = 8'(open_bytes - 9'd128);
    o_push_last[1] = 1'b1;
    o_push_user[1] = open_user;

    // A whole packet inside the beat
    o_push_valid[2] = a_valid && a_first_valid && a_first_last;
    o_push_data[2] = BEAT_W'(rotated[ROT_FIRST]);
    o_push_keep[2] = a_first_keep;
    o_push_last[2] = 1'b1;
    o_push_user[2] = a_first_err;
  end

  // The packet left open at the end of the beat keeps its rotated beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_open_r <= 1'b0;
      carry_err_r  <= 1'b0;
    end else if (a_valid) begin
      if (a_second_valid) begin
        carry_open_r <= 1'b1;
        carry_err_r  <= a_second_err;
      end else if (a_first_valid && !a_first_last) begin
        carry_open_r <= 1'b1;
        carry_err_r  <= a_first_err;
      end else if (a_open_valid && !a_open_last) begin
        carry_open_r <= 1'b1;
        carry_err_r  <= open_user || i_damaged;
      end else begin
        carry_open_r <= 1'b0;
        carry_err_r  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid) begin
      if (a_second_valid) carry_r <= rotated[ROT_SECOND];
      else if (a_first_valid && !a_first_last) carry_r <= rotated[ROT_FIRST];
      else if (a_open_valid && !a_open_last) carry_r <= rotated[ROT_OPEN];
    end
  end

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

  // The delineation and the carry agree on which packet is open
  property p_open_tracked;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      a_valid |-> (a_open_valid == carry_open_r);
  endproperty
  a_open_tracked :
  assert property (p_open_tracked);

  property p_first_after_open;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
        (a_valid && a_first_valid && a_open_valid) |-> a_open_last;
  endproperty
  a_first_after_open :
  assert property (p_first_after_open);

  property p_second_after_first;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
        (a_valid && a_second_valid && a_first_valid) |-> a_first_last;
  endproperty
  a_second_after_first :
  assert property (p_second_after_first);

  // A packet of at least 64 bytes never fits behind a header inside a beat
  property p_whole_packet_size;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
        o_push_valid[2] |-> (o_push_keep[2] >= 8'(PKT_MIN_BYTES) && o_push_keep[2] <= 8'd124);
  endproperty
  a_whole_packet_size :
  assert property (p_whole_packet_size);

  property p_keep_range;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
        o_push_valid[0] |-> (o_push_keep[0] != 8'd0 && o_push_keep[0] <= 8'd128);
  endproperty
  a_keep_range :
  assert property (p_keep_range);
`endif

endmodule

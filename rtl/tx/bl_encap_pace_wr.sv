// Ingress side of the packet RAM. Client beats are checked and packed two to a
// RAM row, a good packet is committed at tlast with a descriptor, and a bad one
// is dropped by moving the write pointer back to the last commit. A packet whose
// last beat fills only the low half of a row is written as a partial row so the
// reader need not wait for the next packet; the row is written again when its
// high half arrives.
module bl_encap_pace_wr
  import bl_pkg::*;
  import bl_encap_pace_pkg::*;
#(
    parameter int unsigned RAM_BEATS = 512,
    parameter int unsigned DESC_DEPTH = 32,
    localparam int unsigned BEAT_AW = $clog2(RAM_BEATS),
    localparam int unsigned PTR_W = BEAT_AW + 1,
    localparam int unsigned ROW_AW = BEAT_AW - 1,
    localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // client
    input  logic                     i_ing_tvalid,
    output logic                     o_ing_tready,
    input  logic  [      BEAT_W-1:0] i_ing_tdata,
    input  logic  [      KEEP_W-1:0] i_ing_tkeep,
    input  logic                     i_ing_tlast,
    // packet RAM write side
    output logic                     o_ram_wr_valid,
    output logic  [      ROW_AW-1:0] o_ram_wr_row,
    output logic  [    2*BEAT_W-1:0] o_ram_wr_data,
    // reader
    output logic  [       PTR_W-1:0] o_vis_ptr,
    input  logic  [       PTR_W-1:0] i_free_ptr,
    // descriptors
    output logic                     o_desc_push,
    output desc_t                    o_desc,
    input  logic  [DESC_COUNT_W-1:0] i_desc_count,
    // events
    output logic                     o_evt_pkt_in,
    output logic                     o_evt_pkt_drop
);

  localparam int unsigned ROOM_LIMIT = RAM_BEATS - 4;
  localparam int unsigned DESC_LIMIT = DESC_DEPTH - 4;

  logic                   ready_r;
  logic [      PTR_W-1:0] fill_beats;
  logic                   accept;

  logic                   in_valid_r;
  logic [     BEAT_W-1:0] in_data_r;
  logic [     KEEP_W-1:0] in_keep_r;
  logic                   in_last_r;

  logic [      PTR_W-1:0] wr_ptr_r;
  logic [      PTR_W-1:0] commit_ptr_r;
  logic [      PTR_W-1:0] vis_ptr_r;
  logic [PKT_BEATS_W-1:0] pkt_beats_r;
  logic                   drop_r;
  logic [     BEAT_W-1:0] pair_lo_r;
  logic [     BEAT_W-1:0] commit_lo_r;
  logic                   partial_pend_r;
  logic                   wrote_r;

  logic                   keep_full;
  logic                   keep_contig;
  logic [     KEEP_W-1:0] keep_edge;
  logic [ BYTE_IDX_W-1:0] last_m1;
  logic                   too_long;
  logic                   too_short;
  logic                   bad_beat;
  logic                   take_beat;
  logic                   commit_now;
  logic                   full_write;
  logic                   partial_write;
  logic                   commit_row_full;

  logic                   commit_valid_r;
  logic [PKT_BEATS_W-1:0] commit_beats_r;
  logic [ BYTE_IDX_W-1:0] commit_last_m1_r;
  logic [  PKT_LEN_W-1:0] commit_len;

  // Client handshake
  assign accept       = i_ing_tvalid & o_ing_tready;
  assign o_ing_tready = ready_r & i_rst_n;

  // Input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_valid_r <= 1'b0;
    else in_valid_r <= accept;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_keep_r <= '0;
      in_last_r <= 1'b0;
    end else if (accept) begin
      in_keep_r <= i_ing_tkeep;
      in_last_r <= i_ing_tlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) in_data_r <= i_ing_tdata;
  end

  // Beat checks
  assign keep_full   = &in_keep_r;
  assign keep_contig = in_keep_r[0] & ~|(in_keep_r[KEEP_W-1:1] & ~in_keep_r[KEEP_W-2:0]);
  assign keep_edge   = in_keep_r & ~{1'b0, in_keep_r[KEEP_W-1:1]};

  always_comb begin
    last_m1 = '0;
    for (int b = 0; b < KEEP_W; b++) begin
      if (keep_edge[b]) last_m1 = last_m1 | BYTE_IDX_W'(b);
    end
  end

  assign too_long  = (32'(pkt_beats_r) == PKT_MAX_BEATS);
  assign too_short = in_last_r & (pkt_beats_r == '0) & ~in_keep_r[PKT_MIN_BYTES-1];
  assign bad_beat  = too_long | too_short | (in_last_r ? ~keep_contig : ~keep_full);

  assign take_beat  = in_valid_r & ~drop_r & ~bad_beat;
  assign commit_now = take_beat & in_last_r;

  // Row writes: a full row when the high half arrives, a partial row for a
  // committed low half when the port has been idle for a cycle and no beat is
  // on its way. Writes are therefore never closer than every other cycle.
  assign full_write    = take_beat & wr_ptr_r[0];
  assign partial_write = partial_pend_r & ~in_valid_r & ~accept & ~wrote_r;
  assign commit_row_full = full_write & (wr_ptr_r == commit_ptr_r);

  assign o_ram_wr_valid = full_write | partial_write;
  assign o_ram_wr_row   = full_write ? wr_ptr_r[BEAT_AW-1:1] : commit_ptr_r[BEAT_AW-1:1];
  assign o_ram_wr_data  = full_write ? {in_data_r, pair_lo_r} : {in_data_r, commit_lo_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wrote_r <= 1'b0;
    else wrote_r <= o_ram_wr_valid;
  end

  // Pointers and packet state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      commit_ptr_r   <= '0;
      vis_ptr_r      <= '0;
      pkt_beats_r    <= '0;
      drop_r         <= 1'b0;
      partial_pend_r <= 1'b0;
    end else begin
      if (in_valid_r && drop_r) begin
        if (in_last_r) drop_r <= 1'b0;
      end else if (in_valid_r && bad_beat) begin
        wr_ptr_r    <= commit_ptr_r;
        pkt_beats_r <= '0;
        drop_r      <= ~in_last_r;
      end else if (take_beat) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
        if (in_last_r) begin
          commit_ptr_r <= wr_ptr_r + 1'b1;
          pkt_beats_r  <= '0;
        end else begin
          pkt_beats_r <= pkt_beats_r + 1'b1;
        end
      end

      // Visibility to the reader follows the RAM writes
      if (commit_now && wr_ptr_r[0]) begin
        vis_ptr_r      <= wr_ptr_r + 1'b1;
        partial_pend_r <= 1'b0;
      end else if (commit_now) begin
        partial_pend_r <= 1'b1;
      end else if (partial_write || commit_row_full) begin
        vis_ptr_r      <= commit_ptr_r;
        partial_pend_r <= 1'b0;
      end
    end
  end

  // Row assembly. The committed low half is kept apart so that a row can be
  // rebuilt after a dropped packet has overwritten the assembly register.
  always_ff @(posedge i_clk) begin
    if (take_beat && !wr_ptr_r[0]) pair_lo_r <= in_data_r;
    else if (in_valid_r && !drop_r && bad_beat) pair_lo_r <= commit_lo_r;
    if (commit_now && !wr_ptr_r[0]) commit_lo_r <= in_data_r;
  end

  // Commit stage: length, header check and descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) commit_valid_r <= 1'b0;
    else commit_valid_r <= commit_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_beats_r   <= '0;
      commit_last_m1_r <= '0;
    end else begin
      if (commit_now) begin
        commit_beats_r   <= pkt_beats_r + 1'b1;
        commit_last_m1_r <= last_m1;
      end
    end
  end

  assign commit_len     = {commit_beats_r - 1'b1, commit_last_m1_r} + 1'b1;

  assign o_desc_push    = commit_valid_r;
  assign o_desc.hdr     = hdr_word('{idle: 1'b0, rsv: 1'b0, len: commit_len});
  assign o_desc.beats   = commit_beats_r;
  assign o_desc.last_m1 = commit_last_m1_r;

  assign o_evt_pkt_in   = commit_valid_r;
  assign o_evt_pkt_drop = in_valid_r & ~drop_r & bad_beat;

  assign fill_beats     = wr_ptr_r - i_free_ptr;

  // Room for the beat after next: the write pointer can be two beats further
  // on by then, and a row is only written once both of its beats are free.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_r <= 1'b1;
    else ready_r <= (32'(fill_beats) <= ROOM_LIMIT) && (32'(i_desc_count) <= DESC_LIMIT);
  end

  assign o_vis_ptr = vis_ptr_r;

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

  logic [PTR_W-1:0] wr_hi_ptr;
  logic [PTR_W-1:0] write_reach;
  logic [PTR_W-1:0] hidden_beats;
  logic [PTR_W-1:0] open_beats;

  assign wr_hi_ptr    = full_write ? wr_ptr_r : {commit_ptr_r[PTR_W-1:1], 1'b1};
  assign write_reach  = wr_hi_ptr - i_free_ptr;
  assign hidden_beats = commit_ptr_r - vis_ptr_r;
  assign open_beats   = wr_ptr_r - commit_ptr_r;

  property p_ready_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_ing_tready;
  endproperty
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset);

  property p_ram_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) 32'(fill_beats) <= RAM_BEATS;
  endproperty
  a_ram_no_overflow :
  assert property (p_ram_no_overflow);


  property p_row_free_at_write;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      o_ram_wr_valid |-> 32'(write_reach) < RAM_BEATS;
  endproperty
  a_row_free_at_write :
  assert property (p_row_free_at_write);

  property p_write_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1)
      i_rst_n && o_ram_wr_valid |=> !o_ram_wr_valid;
  endproperty
  a_write_spacing :
  assert property (p_write_spacing);

  property p_pointer_order;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (partial_pend_r || vis_ptr_r == commit_ptr_r) &&
      (32'(hidden_beats) <= PKT_MAX_BEATS) &&
      (32'(open_beats) <= PKT_MAX_BEATS);
  endproperty
  a_pointer_order :
  assert property (p_pointer_order);

  property p_desc_room;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      o_desc_push |-> 32'(i_desc_count) < DESC_DEPTH;
  endproperty
  a_desc_room :
  assert property (p_desc_room);
`endif

endmodule

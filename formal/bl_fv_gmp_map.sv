// Mapper count and order harness. Every container entity carries a data marker,
// a flag that is set on one tracked entity only, and its index. Each frame's
// marked lanes are counted against its Cm, and the tracked entity must leave at
// its own place in the stream of data lanes. The proof uses the marker and the
// flag for a symbolic index, while simulation also compares the index of every
// entity and the lane against the sigma-delta rule.
module bl_fv_gmp_map
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS   = 2,
    parameter int unsigned FRAME_WORDS = 16,
    parameter int unsigned TAG_W       = 10
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_cont_valid,
    input logic                 i_jc_load,
    input logic [     CM_W-1:0] i_jc_cm,
    input logic [MAX_PATHS-1:0] i_jc_mask,
    input logic                 i_row_ready,
    input logic [    TAG_W-1:0] i_track
);

  localparam int unsigned ROWS = FRAME_WORDS - OH_WORDS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned REF_W = 12;
  localparam logic [MAX_PATHS-1:0] PATH_MASK = MAX_PATHS'((1 << NUM_PATHS) - 1);

  function automatic logic [REF_W-1:0] members_of(input logic [MAX_PATHS-1:0] mask);
    logic [REF_W-1:0] count;
    count = '0;
    for (int p = 0; p < NUM_PATHS; p++) count = count + REF_W'(mask[p]);
    return count;
  endfunction

  // Entity with index n: bit 0 data marker, bit 1 tracked flag, index above
  function automatic logic [ENTITY_W-1:0] entity_of(input logic [TAG_W-1:0] index,
                                                    input logic [TAG_W-1:0] track);
    return ENTITY_W'({index, index == track, 1'b1});
  endfunction

  // Tagged container beats
  logic [ TAG_W-1:0] track_r;
  logic [ TAG_W-1:0] in_tag_r;
  logic [BEAT_W-1:0] cont_data;

  always_comb begin
    for (int e = 0; e < BEAT_ENTITIES; e++) begin
      cont_data[e*ENTITY_W+:ENTITY_W] = entity_of(in_tag_r + TAG_W'(e), track_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_tag_r <= '0;
      track_r  <= i_track;
    end else if (i_cont_valid) begin
      in_tag_r <= in_tag_r + TAG_W'(BEAT_ENTITIES);
    end
  end

  // Design
  jc_t                                jc;
  logic                               row_valid;
  logic                               row_first;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] row_data;
  logic [         15:0]               gmp_fill;
  logic                               evt_overflow;
  logic                               evt_underflow;

  always_comb begin
    jc      = '0;
    jc.cm   = i_jc_cm;
    jc.mask = i_jc_mask;
  end

  bl_gmp_map #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cont_valid   (i_cont_valid),
      .i_cont_data    (cont_data),
      .i_jc_load      (i_jc_load),
      .i_jc           (jc),
      .o_row_valid    (row_valid),
      .i_row_ready    (i_row_ready),
      .o_row_first    (row_first),
      .o_row_data     (row_data),
      .o_gmp_fill     (gmp_fill),
      .o_evt_overflow (evt_overflow),
      .o_evt_underflow(evt_underflow)
  );

  // Our own copy of the JC queue
  jc_t              jc_queue_r     [4];
  logic [      2:0] jc_count_r;
  logic [      1:0] jc_rd_r;
  logic [      1:0] jc_wr_r;
  logic [      2:0] jc_unstarted_r;
  logic             row_take;
  logic             frame_done;
  logic [ROW_W-1:0] out_row_r;

  assign row_take   = row_valid & i_row_ready;
  assign frame_done = row_take & (out_row_r == ROW_W'(ROWS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jc_count_r     <= '0;
      jc_unstarted_r <= '0;
      jc_rd_r        <= '0;
      jc_wr_r        <= '0;
    end else begin
      jc_count_r     <= jc_count_r + 3'(i_jc_load) - 3'(frame_done);
      jc_unstarted_r <= jc_unstarted_r + 3'(i_jc_load) - 3'(row_take & row_first);
      if (i_jc_load) jc_wr_r <= jc_wr_r + 1'b1;
      if (frame_done) jc_rd_r <= jc_rd_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_jc_load) jc_queue_r[jc_wr_r] <= jc;
  end

  // Reference rule for the frame at the output
  logic [    TAG_W-1:0]               out_tag_r;
  logic [    REF_W-1:0]               frame_count_r;
  jc_t                                frame_jc;
  logic [    REF_W-1:0]               ref_cm;
  logic [    REF_W-1:0]               ref_na;
  logic [    REF_W-1:0]               ref_p;
  logic [NUM_PATHS-1:0]               ref_data;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] ref_entity;
  logic [    TAG_W-1:0]               next_tag;
  logic [    REF_W-1:0]               frame_rem_r;
  logic [    REF_W-1:0]               next_rem;

  assign frame_jc = jc_queue_r[jc_rd_r];
  assign ref_cm   = REF_W'(frame_jc.cm);
  assign ref_na   = members_of(frame_jc.mask);
  assign ref_p    = REF_W'(ROWS) * ref_na;

  // Running remainder (j x Cm) mod P, one entity at a time
  always_comb begin
    next_tag = out_tag_r;
    next_rem = frame_rem_r;
    for (int k = 0; k < NUM_PATHS; k++) begin
      ref_data[k]   = 1'b0;
      ref_entity[k] = STUFF_ENTITY;
      if (REF_W'(k) < ref_na) begin
        next_rem = next_rem + ref_cm;
        if (next_rem >= ref_p) next_rem = next_rem - ref_p;
        ref_data[k] = (next_rem < ref_cm);
      end
      if (ref_data[k]) begin
        ref_entity[k] = entity_of(next_tag, track_r);
        next_tag      = next_tag + 1'b1;
      end
    end
  end

  // Place of each data lane in the stream, from the lanes' own markers
  logic [TAG_W-1:0] lane_index   [NUM_PATHS];
  logic [REF_W-1:0] marked_count;

  always_comb begin
    marked_count = '0;
    for (int k = 0; k < NUM_PATHS; k++) begin
      lane_index[k] = out_tag_r + TAG_W'(marked_count);
      marked_count  = marked_count + REF_W'(row_data[k][0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_row_r     <= '0;
      out_tag_r     <= '0;
      frame_count_r <= '0;
      frame_rem_r   <= '0;
    end else if (row_take) begin
      out_row_r     <= (out_row_r == ROW_W'(ROWS - 1)) ? '0 : out_row_r + 1'b1;
      out_tag_r     <= out_tag_r + TAG_W'(marked_count);
      frame_count_r <= (out_row_r == ROW_W'(ROWS - 1)) ? '0 : frame_count_r + marked_count;
      frame_rem_r   <= (out_row_r == ROW_W'(ROWS - 1)) ? '0 : next_rem;
    end
  end

  // Environment and checks
`ifdef FORMAL
  logic fv_init_r = 1'b1;

  always_ff @(posedge i_clk) fv_init_r <= 1'b0;

  always_comb begin
    if (fv_init_r)
      assume (!i_rst_n);
      else assume (i_rst_n);

    if (i_jc_load) begin
      assume ((i_jc_mask & ~PATH_MASK) == '0);
      assume (32'(i_jc_cm) <= 32'(ROWS) * 32'(members_of(i_jc_mask)));
      assume (jc_unstarted_r < 3'd2);
    end
    assume (!evt_underflow);
    assume (!evt_overflow);

    // Keep fewer than 16 buffer rows unread, so that the proof's RAM of 16
    // rows stands for the full one
    if (gmp_fill >= 16'd64) assume (!i_cont_valid);
`ifdef FV_READY
    assume (i_row_ready);
`endif
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !fv_init_r && row_take) begin
      assert (jc_count_r != '0);
      assert (row_first == (out_row_r == '0));
      for (int k = 0; k < NUM_PATHS; k++) begin
        if (REF_W'(k) >= ref_na) assert (row_data[k][1:0] == 2'b00);
`ifndef FV_NO_ORDER
        if (row_data[k][0])
          assert (row_data[k][1] == (lane_index[k] == track_r));
          else assert (!row_data[k][1]);
`endif
      end
`ifndef FV_NO_COUNT
      if (out_row_r == ROW_W'(ROWS - 1)) assert (frame_count_r + marked_count == ref_cm);
`endif
    end
  end
`else
  int unsigned sva_errors = 0;

  property p_row_first_at_row0;
    @(posedge i_clk) disable iff (!i_rst_n) row_take |-> (jc_count_r != '0) && (row_first == (out_row_r == '0));
  endproperty
  a_row_first_at_row0 :
  assert property (p_row_first_at_row0)
  else begin
    sva_errors++;
    $error("row_first_at_row0 failed");
  end

  for (genvar k = 0; k < NUM_PATHS; k++) begin : g_lane
    property p_tracked_in_place;
      @(posedge i_clk) disable iff (!i_rst_n) (row_take && row_data[k][0]) |->
        (row_data[k][1] == (lane_index[k] == track_r));
    endproperty
    a_tracked_in_place :
    assert property (p_tracked_in_place)
    else begin
      sva_errors++;
      $error("tracked_in_place failed");
    end
  end

  property p_row_matches_rule;
    @(posedge i_clk) disable iff (!i_rst_n) row_take |-> (row_data == ref_entity);
  endproperty
  a_row_matches_rule :
  assert property (p_row_matches_rule)
  else begin
    sva_errors++;
    $error("row_matches_rule failed");
  end

  property p_frame_has_cm;
    @(posedge i_clk) disable iff (!i_rst_n) frame_done |-> (frame_count_r + marked_count == ref_cm);
  endproperty
  a_frame_has_cm :
  assert property (p_frame_has_cm)
  else begin
    sva_errors++;
    $error("frame_has_cm failed");
  end
`endif

endmodule

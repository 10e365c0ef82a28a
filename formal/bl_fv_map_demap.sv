// Mapper into demapper harness. Rows of bl_gmp_map go into bl_gmp_demap with the
// JC of their frame, and every container beat that leaves the demap FIFO must hold
// the next entities of the container stream with no error flag. The proof follows
// one tracked entity of a symbolic index, and simulation compares every index.
module bl_fv_map_demap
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
    input logic                 i_rd_en,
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

  logic [          1:0]               overhead_r;
  logic                               row_ready;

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
      .i_row_ready    (row_ready),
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
  jc_t              frame_jc;

  assign row_take   = row_valid & row_ready;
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

  assign frame_jc  = jc_queue_r[jc_rd_r];

  // Two overhead words between frames, as the striper writes them
  assign row_ready = i_row_ready & (overhead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) overhead_r <= 2'd2;
    else if (frame_done) overhead_r <= 2'd2;
    else if (overhead_r != '0) overhead_r <= overhead_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_row_r <= '0;
    else if (row_take) out_row_r <= (out_row_r == ROW_W'(ROWS - 1)) ? '0 : out_row_r + 1'b1;
  end

  // Rows into the demapper with the JC of their frame
  logic                     beat_valid;
  logic [       BEAT_W-1:0] beat_data;
  logic [BEAT_ENTITIES-1:0] beat_err;
  logic [             15:0] demap_fill;
  logic                     demap_frame;
  logic [         CM_W-1:0] demap_frame_cm;
  logic                     demap_frame_lost;
  logic                     demap_overflow;
  logic                     demap_underflow;

  bl_gmp_demap #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_demap (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pay_valid    (row_take),
      .i_pay_first    (row_take & row_first),
      .i_pay_data     (row_data),
      .i_pay_err      ('0),
      .i_pay_jc       (frame_jc),
      .i_pay_jc_lost  (1'b0),
      .i_rd_en        (i_rd_en),
      .o_beat_valid   (beat_valid),
      .o_beat_data    (beat_data),
      .o_beat_err     (beat_err),
      .o_fill         (demap_fill),
      .o_frame        (demap_frame),
      .o_frame_cm     (demap_frame_cm),
      .o_frame_lost   (demap_frame_lost),
      .o_evt_overflow (demap_overflow),
      .o_evt_underflow(demap_underflow)
  );

  // Expected container stream out
  logic [ TAG_W-1:0] out_tag_r;
  logic [  CM_W-1:0] sent_cm_r;
  logic [BEAT_W-1:0] ref_beat;
  logic              beat_tracked_ok;

  always_comb begin
    beat_tracked_ok = 1'b1;
    for (int e = 0; e < BEAT_ENTITIES; e++) begin
      ref_beat[e*ENTITY_W+:ENTITY_W] = entity_of(out_tag_r + TAG_W'(e), track_r);
      if (beat_data[e*ENTITY_W+:2] != ref_beat[e*ENTITY_W+:2]) beat_tracked_ok = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_tag_r <= '0;
    else if (beat_valid) out_tag_r <= out_tag_r + TAG_W'(BEAT_ENTITIES);
  end

  always_ff @(posedge i_clk) begin
    if (row_take && row_first) sent_cm_r <= frame_jc.cm;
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
    assume (!demap_overflow);

    // Keep fewer than 16 buffer rows unread, so that the proof's RAM of 16
    // rows stands for the full one
    if (gmp_fill >= 16'd64) assume (!i_cont_valid);
    if (demap_fill >= 16'd128) assume (i_rd_en);
`ifdef FV_READY
    assume (i_row_ready);
`endif
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !fv_init_r) begin
      if (row_take) assert (jc_count_r != '0);
      if (beat_valid) begin
        assert (beat_tracked_ok);
        assert (beat_err == '0);
      end
      if (demap_frame) begin
        assert (demap_frame_cm == sent_cm_r);
        assert (!demap_frame_lost);
      end
    end
  end
`else
  int unsigned sva_errors = 0;

  property p_beat_tracked;
    @(posedge i_clk) disable iff (!i_rst_n) beat_valid |-> beat_tracked_ok;
  endproperty
  a_beat_tracked :
  assert property (p_beat_tracked)
  else begin
    sva_errors++;
    $error("beat_tracked failed");
  end

  property p_beat_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) beat_valid |-> (beat_data == ref_beat) && (beat_err == '0);
  endproperty
  a_beat_in_order :
  assert property (p_beat_in_order)
  else begin
    sva_errors++;
    $error("beat_in_order failed");
  end

  property p_demap_uses_sent_cm;
    @(posedge i_clk) disable iff (!i_rst_n)
      (row_take && row_first) |=> demap_frame && (demap_frame_cm == sent_cm_r) && !demap_frame_lost;
  endproperty
  a_demap_uses_sent_cm :
  assert property (p_demap_uses_sent_cm)
  else begin
    sva_errors++;
    $error("demap_uses_sent_cm failed");
  end
`endif

endmodule

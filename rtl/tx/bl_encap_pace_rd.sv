// Read side of the packet RAM. Committed beats are fetched a row at a time into
// a two-row queue behind the current row and handed to the packer one beat per
// cycle. Row reads are offered every other cycle, and a read is refused when
// the last READ_WINDOW_OFFERS - 1 offers were all taken, so that no window of
// 1,024 cycles holds more than 511 row reads (1,022 stored beats).
module bl_encap_pace_rd
  import bl_pkg::*;
#(
    parameter int unsigned RAM_BEATS = 512,
    parameter int unsigned READ_WINDOW_OFFERS = 512,
    localparam int unsigned BEAT_AW = $clog2(RAM_BEATS),
    localparam int unsigned PTR_W = BEAT_AW + 1,
    localparam int unsigned ROW_AW = BEAT_AW - 1,
    localparam int unsigned BEAT_COUNT_W = 4
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // writer
    input  logic [       PTR_W-1:0] i_vis_ptr,
    output logic [       PTR_W-1:0] o_free_ptr,
    // packet RAM read side
    output logic                    o_ram_rd_valid,
    output logic [      ROW_AW-1:0] o_ram_rd_row,
    input  logic                    i_ram_rd_valid,
    input  logic [    2*BEAT_W-1:0] i_ram_rd_data,
    // packer
    output logic                    o_beat_ready,
    output logic [      BEAT_W-1:0] o_beat_data,
    input  logic                    i_beat_pop,
    output logic [BEAT_COUNT_W-1:0] o_beats_coming,
    output logic                    o_streaming
);

  localparam int unsigned ROW_QUEUE_DEPTH = 2;
  localparam int unsigned HIST_LEN = READ_WINDOW_OFFERS - 1;
  localparam int unsigned WINDOW_W = $clog2(READ_WINDOW_OFFERS);
  localparam int unsigned STREAM_BEATS = 8;

  logic                    offer_r;
  logic [    HIST_LEN-1:0] read_hist_r;
  logic [    WINDOW_W-1:0] window_reads_r;
  logic                    offer_open;
  logic [       PTR_W-1:0] rd_ptr_r;
  logic [       PTR_W-1:0] avail;
  logic                    take_lo;
  logic                    take_hi;
  logic                    request;
  logic [             1:0] inflight_r;
  logic [BEAT_COUNT_W-1:0] beats_coming_r;
  logic                    streaming_r;
  logic [             1:0] req_beats;

  logic [             1:0] tag_head;
  logic                    tag_empty;

  logic [    2*BEAT_W-1:0] row_head;
  logic [             1:0] half_head;
  logic                    row_empty;
  logic                    row_full;
  logic [             1:0] row_count;
  logic [             1:0] half_count;

  logic [    2*BEAT_W-1:0] cur_data_r;
  logic                    cur_lo_r;
  logic                    cur_hi_r;
  logic                    cur_last;
  logic                    cur_free;
  logic                    load;
  logic                    direct;

  // Read offers start in the first cycle after reset so that they fall just
  // before the read slots of the RAM wrapper, which gives a read latency of
  // two cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offer_r <= 1'b1;
    else offer_r <= ~offer_r;
  end

  // Read limit over a sliding window of offers. The limit only bites while
  // the reader wants every offer, that is when the RAM reads set the rate.
  assign offer_open = offer_r & (32'(window_reads_r) < HIST_LEN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_hist_r    <= '0;
      window_reads_r <= '0;
    end else if (offer_r) begin
      read_hist_r    <= {read_hist_r[HIST_LEN-2:0], request};
      window_reads_r <= window_reads_r + WINDOW_W'(request) - WINDOW_W'(read_hist_r[HIST_LEN-1]);
    end
  end

  // Row request
  assign avail = i_vis_ptr - rd_ptr_r;
  assign take_lo = ~rd_ptr_r[0];
  assign take_hi = rd_ptr_r[0] | (avail > PTR_W'(1));
  assign request = offer_open & (avail != '0) &
                   (32'(cur_lo_r | cur_hi_r) + 32'(row_count) + 32'(inflight_r) <= ROW_QUEUE_DEPTH);

  assign o_ram_rd_valid = request;
  assign o_ram_rd_row = rd_ptr_r[BEAT_AW-1:1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r   <= '0;
      inflight_r <= '0;
    end else begin
      if (request) rd_ptr_r <= rd_ptr_r + PTR_W'(take_lo) + PTR_W'(take_hi);
      case ({
        request, i_ram_rd_valid
      })
        2'b10:   inflight_r <= inflight_r + 1'b1;
        2'b01:   inflight_r <= inflight_r - 1'b1;
        default: inflight_r <= inflight_r;
      endcase
    end
  end

  assign o_free_ptr = rd_ptr_r;

  // Halves wanted from each outstanding read
  bl_fifo_flop #(
      .WIDTH(2),
      .DEPTH(ROW_QUEUE_DEPTH)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (request),
      .i_data ({take_hi, take_lo}),
      .i_pop  (i_ram_rd_valid),
      .o_data (tag_head),
      .o_empty(tag_empty),
      .o_full (),
      .o_count()
  );

  // Row queue
  bl_fifo_flop #(
      .WIDTH(2 * BEAT_W),
      .DEPTH(ROW_QUEUE_DEPTH)
  ) u_row_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_ram_rd_valid & ~direct),
      .i_data (i_ram_rd_data),
      .i_pop  (load),
      .o_data (row_head),
      .o_empty(row_empty),
      .o_full (row_full),
      .o_count(row_count)
  );

  bl_fifo_flop #(
      .WIDTH(2),
      .DEPTH(ROW_QUEUE_DEPTH)
  ) u_half_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_ram_rd_valid & ~direct),
      .i_data (tag_head),
      .i_pop  (load),
      .o_data (half_head),
      .o_empty(),
      .o_full (),
      .o_count(half_count)
  );

  // Current row, low half first. A row that arrives while the queue is empty
  // and the current row is used up goes straight into the current row.
  assign cur_last = cur_lo_r ^ cur_hi_r;
  assign cur_free = ~(cur_lo_r | cur_hi_r) | (i_beat_pop & cur_last);
  assign load     = ~row_empty & cur_free;
  assign direct   = i_ram_rd_valid & row_empty & cur_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_lo_r <= 1'b0;
      cur_hi_r <= 1'b0;
    end else if (load) begin
      cur_lo_r <= half_head[0];
      cur_hi_r <= half_head[1];
    end else if (direct) begin
      cur_lo_r <= tag_head[0];
      cur_hi_r <= tag_head[1];
    end else if (i_beat_pop) begin
      if (cur_lo_r) cur_lo_r <= 1'b0;
      else cur_hi_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) cur_data_r <= row_head;
    else if (direct) cur_data_r <= i_ram_rd_data;
  end

  assign o_beat_ready = cur_lo_r | cur_hi_r;
  assign o_beat_data = cur_lo_r ? cur_data_r[BEAT_W-1:0] : cur_data_r[2*BEAT_W-1:BEAT_W];

  // Beats held or on their way, for the packer's look-ahead. A read returns
  // two cycles after its request.
  assign req_beats = 2'(take_lo) + 2'(take_hi);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beats_coming_r <= '0;
    else
      beats_coming_r <= beats_coming_r + (request ? BEAT_COUNT_W'(req_beats) : '0) -
                        BEAT_COUNT_W'(i_beat_pop);
  end

  assign o_beats_coming = beats_coming_r;

  // With a backlog of whole rows ahead of the read pointer every read returns
  // two beats. Close behind the writer the rows come one beat at a time.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) streaming_r <= 1'b0;
    else streaming_r <= (32'(avail) >= STREAM_BEATS);
  end

  assign o_streaming = streaming_r;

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

  property p_read_visible_only;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) 32'(avail) <= RAM_BEATS;
  endproperty
  a_read_visible_only :
  assert property (p_read_visible_only);

  property p_request_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) i_rst_n && request |=> !request;
  endproperty
  a_request_spacing :
  assert property (p_request_spacing);

  property p_pop_when_ready;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) i_beat_pop |-> o_beat_ready;
  endproperty
  a_pop_when_ready :
  assert property (p_pop_when_ready);

  property p_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      i_ram_rd_valid |-> !tag_empty && !row_full;
  endproperty
  a_response_expected :
  assert property (p_response_expected);

  property p_queues_in_step;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) row_count == half_count;
  endproperty
  a_queues_in_step :
  assert property (p_queues_in_step);

  property p_beat_count;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (32'(beats_coming_r) <= 2 * (ROW_QUEUE_DEPTH + 1)) &&
      ((beats_coming_r == '0) == (!o_beat_ready && row_empty && inflight_r == '0));
  endproperty
  a_beat_count :
  assert property (p_beat_count);
`endif

endmodule

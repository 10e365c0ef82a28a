// Demap FIFO: container beats with their entity error flags, held in one-port RAM.
// Beats are paired on the write side and written as one row, so the RAM sees at most
// one write and one read every two cycles. The read side prefetches rows into two pair
// registers and serves a returning row straight to the output, which keeps one pop per
// cycle with a fixed latency of one cycle. A pair that finds the RAM full is dropped, and
// the first entity of the next pair written is flagged, so the packet that lost bytes
// leaves marked.
module bl_gmp_demap_fifo
  import bl_pkg::*;
#(
    parameter int unsigned DEPTH = 256
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_push,
    input  logic [       BEAT_W-1:0] i_push_data,
    input  logic [BEAT_ENTITIES-1:0] i_push_err,
    input  logic                     i_pop,
    output logic                     o_pop_ok,
    output logic                     o_drop,
    output logic                     o_beat_valid,
    output logic [       BEAT_W-1:0] o_beat_data,
    output logic [BEAT_ENTITIES-1:0] o_beat_err
);

  localparam int unsigned ROWS = DEPTH / 2;
  localparam int unsigned ROW_AW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PTR_W = ROW_AW + 1;
  localparam int unsigned ERR_W = BEAT_ENTITIES;

  // Write pair
  logic                wr_half_r;
  logic [  BEAT_W-1:0] wr_beat_r;
  logic [   ERR_W-1:0] wr_err_r;
  logic [   PTR_W-1:0] wr_ptr_r;
  logic                row_write;
  logic                row_full;
  logic                drop_mark_r;

  // Read side
  logic [   PTR_W-1:0] req_ptr_r;
  logic [   PTR_W-1:0] done_ptr_r;
  logic                req_last_r;
  logic [         2:0] held_r;
  logic                head_slot_r;
  logic                head_half_r;
  logic                tail_slot_r;
  logic [2*BEAT_W-1:0] pair_data_r   [2];
  logic [ 2*ERR_W-1:0] pair_err_r    [2];
  logic [   PTR_W-1:0] rows_stored;
  logic [   PTR_W-1:0] rows_unread;
  logic [   PTR_W-1:0] outstanding;
  logic                row_request;
  logic                ret_valid;
  logic                ret_err_valid;
  logic [2*BEAT_W-1:0] ret_data;
  logic [ 2*ERR_W-1:0] ret_err;
  logic                pop_ok;
  logic [  BEAT_W-1:0] pick_data;
  logic [   ERR_W-1:0] pick_err;

  // Write pairing
  assign rows_stored = wr_ptr_r - done_ptr_r;
  assign row_full    = (32'(rows_stored) == ROWS);
  assign row_write   = i_push & wr_half_r & ~row_full;
  assign o_drop      = i_push & wr_half_r & row_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_half_r <= 1'b0;
      wr_ptr_r  <= '0;
    end else begin
      if (i_push) wr_half_r <= ~wr_half_r;
      if (row_write) wr_ptr_r <= wr_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push && !wr_half_r) begin
      wr_beat_r <= i_push_data;
      wr_err_r  <= i_push_err;
    end
  end

  // Dropped pair
  // The decapsulator reads across the gap, so the entity after it carries the mark.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drop_mark_r <= 1'b0;
    else if (o_drop) drop_mark_r <= 1'b1;
    else if (row_write) drop_mark_r <= 1'b0;
  end

  // Storage
  bl_ram_2slot #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH)
  ) u_data_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(row_write),
      .i_wr_row  (wr_ptr_r[ROW_AW-1:0]),
      .i_wr_data ({i_push_data, wr_beat_r}),
      .i_rd_valid(row_request),
      .i_rd_row  (req_ptr_r[ROW_AW-1:0]),
      .o_rd_valid(ret_valid),
      .o_rd_data (ret_data)
  );

  // The flags ride in a narrow twin so that the wide RAM keeps a macro-friendly width
  bl_ram_2slot #(
      .WIDTH(ERR_W),
      .DEPTH(DEPTH)
  ) u_err_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(row_write),
      .i_wr_row  (wr_ptr_r[ROW_AW-1:0]),
      .i_wr_data ({i_push_err, wr_err_r | ERR_W'(drop_mark_r)}),
      .i_rd_valid(row_request),
      .i_rd_row  (req_ptr_r[ROW_AW-1:0]),
      .o_rd_valid(ret_err_valid),
      .o_rd_data (ret_err)
  );

  // Prefetch request
  // A row is asked for only when it fits in the pair registers together with every row
  // still on its way, counting the beat popped in this cycle as gone. A row leaves the
  // RAM count only when it returns, so a write can never overtake a pending read.
  assign rows_unread = wr_ptr_r - req_ptr_r;
  assign outstanding = req_ptr_r - done_ptr_r;
  assign pop_ok = i_pop & ((held_r != '0) | ret_valid);
  assign row_request = (rows_unread != '0) & ~req_last_r &
                       ((4'(held_r) + {outstanding[2:0], 1'b0}) <= 4'(2 + pop_ok));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_ptr_r   <= '0;
      done_ptr_r  <= '0;
      req_last_r  <= 1'b0;
      held_r      <= '0;
      head_slot_r <= 1'b0;
      head_half_r <= 1'b0;
      tail_slot_r <= 1'b0;
    end else begin
      req_last_r <= row_request;
      if (row_request) req_ptr_r <= req_ptr_r + 1'b1;
      if (ret_valid) begin
        done_ptr_r  <= done_ptr_r + 1'b1;
        tail_slot_r <= ~tail_slot_r;
      end
      held_r <= held_r + (ret_valid ? 3'd2 : 3'd0) - 3'(pop_ok);
      if (pop_ok) begin
        head_half_r <= ~head_half_r;
        if (head_half_r) head_slot_r <= ~head_slot_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_valid) begin
      pair_data_r[tail_slot_r] <= ret_data;
      pair_err_r[tail_slot_r]  <= ret_err;
    end
  end

  // Pop
  // With nothing held, the head is the low beat of the row returning in this cycle.
  always_comb begin
    if (held_r == '0) begin
      pick_data = ret_data[BEAT_W-1:0];
      pick_err  = ret_err[ERR_W-1:0];
    end else if (head_half_r) begin
      pick_data = pair_data_r[head_slot_r][2*BEAT_W-1:BEAT_W];
      pick_err  = pair_err_r[head_slot_r][2*ERR_W-1:ERR_W];
    end else begin
      pick_data = pair_data_r[head_slot_r][BEAT_W-1:0];
      pick_err  = pair_err_r[head_slot_r][ERR_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_beat_valid <= 1'b0;
    else o_beat_valid <= pop_ok;
  end

  always_ff @(posedge i_clk) begin
    if (pop_ok) begin
      o_beat_data <= pick_data;
      o_beat_err  <= pick_err;
    end
  end

  assign o_pop_ok = pop_ok;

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
    assert (DEPTH >= 8 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "bl_gmp_demap_fifo: DEPTH must be a power of two of at least 8");
  end

  property p_prefetch_fits;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (32'(held_r) + 2 * 32'(outstanding)) <= 4;
  endproperty
  a_prefetch_fits :
  assert property (p_prefetch_fits);

  property p_request_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) row_request |=> !row_request;
  endproperty
  a_request_spacing :
  assert property (p_request_spacing);

  property p_twins_in_step;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) ret_err_valid == ret_valid;
  endproperty
  a_twins_in_step :
  assert property (p_twins_in_step);

  property p_return_expected;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) ret_valid |-> (outstanding != '0);
  endproperty
  a_return_expected :
  assert property (p_return_expected);

  property p_return_in_time;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) row_request |-> ##[2:3] ret_valid;
  endproperty
  a_return_in_time :
  assert property (p_return_in_time);

  property p_rows_bounded;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) 32'(rows_stored) <= ROWS;
  endproperty
  a_rows_bounded :
  assert property (p_rows_bounded);

  property p_head_on_tail_when_empty;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (held_r == '0) |-> (head_slot_r == tail_slot_r && !head_half_r);
  endproperty
  a_head_on_tail_when_empty :
  assert property (p_head_on_tail_when_empty);
`endif

endmodule

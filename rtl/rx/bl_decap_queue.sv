// Egress queue of the delineation: takes up to three beats a cycle in order and
// sends one a cycle from its output register. On overflow the beats that find no
// room are dropped, and a packet whose last beat is among them still ends, on
// the beat it last wrote, marked errored.
module bl_decap_queue
  import bl_pkg::*;
#(
    localparam int unsigned IN_BEATS = 3
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic [IN_BEATS-1:0]             i_push_valid,
    input  logic [IN_BEATS-1:0][BEAT_W-1:0] i_push_data,
    input  logic [IN_BEATS-1:0][       7:0] i_push_keep,
    input  logic [IN_BEATS-1:0]             i_push_last,
    input  logic [IN_BEATS-1:0]             i_push_user,
    output logic                            o_damaged,
    // egress client
    output logic                            o_egr_tvalid,
    output logic [  BEAT_W-1:0]             o_egr_tdata,
    output logic [  KEEP_W-1:0]             o_egr_tkeep,
    output logic                            o_egr_tlast,
    output logic                            o_egr_tuser,
    // events
    output logic                            o_evt_pkt_out,
    output logic                            o_evt_pkt_err,
    output logic                            o_evt_overflow
);

  // Four beats keep the data array at 4,096 bits, the most that may sit in flops
  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  logic   [   DEPTH-1:0][BEAT_W-1:0] data_r;
  logic   [   DEPTH-1:0][       7:0] keep_r;
  logic   [   DEPTH-1:0]             last_r;
  logic   [   DEPTH-1:0]             user_r;
  ptr_t                              wr_ptr_r;
  ptr_t                              rd_ptr_r;
  count_t                            count_r;

  logic                              pop;
  count_t                            room;
  count_t [IN_BEATS-1:0]             order;
  logic   [IN_BEATS-1:0]             accept;
  logic   [IN_BEATS-1:0]             drop;
  count_t                            offered;
  count_t                            accepted;
  logic                              end_dropped;
  logic   [  BEAT_W-1:0]             end_data;
  logic   [         7:0]             end_keep;
  logic                              tail_open;
  ptr_t                              tail;
  logic                              rewrite;

  // ---------------------------------------------------------------------
  // Room, order and drops
  // ---------------------------------------------------------------------
  always_comb begin
    pop = (count_r != '0);
    room = count_t'(DEPTH) - count_r + count_t'(pop);

    // Beats are offered in order and the first `room` of them are taken
    offered = '0;
    accepted = '0;
    for (int i = 0; i < IN_BEATS; i++) begin
      order[i]  = offered;
      accept[i] = i_push_valid[i] && (order[i] < room);
      drop[i]   = i_push_valid[i] && !accept[i];
      offered   = offered + count_t'(i_push_valid[i]);
      accepted  = accepted + count_t'(accept[i]);
    end

    // The first last beat that was dropped
    end_dropped = 1'b0;
    end_data    = i_push_data[0];
    end_keep    = i_push_keep[0];
    for (int i = IN_BEATS - 1; i >= 0; i--) begin
      if (drop[i] && i_push_last[i]) begin
        end_dropped = 1'b1;
        end_data    = i_push_data[i];
        end_keep    = i_push_keep[i];
      end
    end

    // The latest beat written, this cycle or before
    tail      = wr_ptr_r + ptr_t'(accepted) - 1'b1;
    tail_open = 1'b0;
    if (accepted == '0) begin
      tail_open = !last_r[tail];
    end else begin
      for (int i = 0; i < IN_BEATS; i++) begin
        if (accept[i] && order[i] == accepted - 1'b1) tail_open = !i_push_last[i];
      end
    end

    // A dropped last beat takes the place of its packet's latest beat
    rewrite   = end_dropped && tail_open;
    o_damaged = |(drop & ~i_push_last);
  end

  // ---------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < IN_BEATS; i++) begin
      if (accept[i]) begin
        data_r[wr_ptr_r+ptr_t'(order[i])] <= i_push_data[i];
        keep_r[wr_ptr_r+ptr_t'(order[i])] <= i_push_keep[i];
        last_r[wr_ptr_r+ptr_t'(order[i])] <= i_push_last[i];
        user_r[wr_ptr_r+ptr_t'(order[i])] <= i_push_user[i];
      end
    end
    if (rewrite) begin
      data_r[tail] <= end_data;
      keep_r[tail] <= end_keep;
      last_r[tail] <= 1'b1;
      user_r[tail] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + ptr_t'(accepted);
      rd_ptr_r <= rd_ptr_r + ptr_t'(pop);
      count_r  <= count_r + accepted - count_t'(pop);
    end
  end

  // ---------------------------------------------------------------------
  // Egress register and events
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_egr_tvalid   <= 1'b0;
      o_egr_tkeep    <= '0;
      o_egr_tlast    <= 1'b0;
      o_egr_tuser    <= 1'b0;
      o_evt_pkt_out  <= 1'b0;
      o_evt_pkt_err  <= 1'b0;
      o_evt_overflow <= 1'b0;
    end else begin
      o_egr_tvalid   <= pop;
      o_egr_tlast    <= pop && last_r[rd_ptr_r];
      o_egr_tuser    <= pop && last_r[rd_ptr_r] && user_r[rd_ptr_r];
      o_evt_pkt_out  <= pop && last_r[rd_ptr_r];
      o_evt_pkt_err  <= pop && last_r[rd_ptr_r] && user_r[rd_ptr_r];
      o_evt_overflow <= |drop;
      if (pop) begin
        for (int b = 0; b < KEEP_W; b++) o_egr_tkeep[b] <= (9'(b) < {1'b0, keep_r[rd_ptr_r]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) o_egr_tdata <= data_r[rd_ptr_r];
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= count_t'(DEPTH);
  endproperty
  a_count_range :
  assert property (p_count_range);

  // The rest of a packet follows a full beat of the same packet
  property p_push_order;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_push_valid[1] |-> (i_push_valid[0] && !i_push_last[0]);
  endproperty
  a_push_order :
  assert property (p_push_order);

  property p_nonlast_full;
    @(posedge i_clk) disable iff (!i_rst_n)
        (o_egr_tvalid && !o_egr_tlast) |-> (&o_egr_tkeep && !o_egr_tuser);
  endproperty
  a_nonlast_full :
  assert property (p_nonlast_full);

  // tkeep is set from byte 0 up
  property p_keep_contiguous;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_egr_tvalid |-> (o_egr_tkeep[0] && ((o_egr_tkeep & (o_egr_tkeep + 1'b1)) == '0));
  endproperty
  a_keep_contiguous :
  assert property (p_keep_contiguous);

  property p_control_known;
    @(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {o_egr_tvalid, o_evt_pkt_out, o_evt_pkt_err, o_evt_overflow}
    );
  endproperty
  a_control_known :
  assert property (p_control_known);

  property p_beat_known;
    @(posedge i_clk) disable iff (!i_rst_n) o_egr_tvalid |-> !$isunknown(
        {o_egr_tkeep, o_egr_tlast, o_egr_tuser}
    );
  endproperty
  a_beat_known :
  assert property (p_beat_known);
`endif

endmodule

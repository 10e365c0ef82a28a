// Holds of the requester's transaction numbers. Every number is kept out of
// use for twice the timeout plus 16 transmit frame starts after its
// transaction ends, answered or not, the far end's give-up time and a round
// trip, by a down counter of its own. The requester only ever opens the next
// number, so one flag is read.
module bl_resize_hold (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_frame_start,
    input  logic [15:0] i_timeout,
    input  logic        i_txn_end,
    input  logic [ 3:0] i_end_txn,
    input  logic [ 3:0] i_next_txn,
    output logic        o_next_held
);

  localparam int unsigned NUM_TXN = 16;
  localparam int unsigned HOLD_W = 18;
  localparam int unsigned HOLD_EXTRA = 16;

  logic [NUM_TXN-1:0][HOLD_W-1:0] count_r;
  logic [NUM_TXN-1:0][HOLD_W-1:0] count_nxt;
  logic [NUM_TXN-1:0]             held_r;
  logic [ HOLD_W-1:0]             limit;

  assign limit = {1'b0, i_timeout, 1'b0} + HOLD_W'(HOLD_EXTRA);

  always_comb begin
    for (int i = 0; i < NUM_TXN; i++) begin
      count_nxt[i] = count_r[i];
      if (i_txn_end && i_end_txn == 4'(i)) begin
        count_nxt[i] = limit;
      end else if (i_frame_start && count_r[i] != '0) begin
        count_nxt[i] = count_r[i] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      held_r  <= '0;
    end else begin
      for (int i = 0; i < NUM_TXN; i++) begin
        count_r[i] <= count_nxt[i];
        held_r[i]  <= count_nxt[i] != '0;
      end
    end
  end

  assign o_next_held = held_r[i_next_txn];

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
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

  // A hold starts only at the end of a transaction, loaded with the full
  // limit, and runs down by one per frame start. The inputs are registered
  // here rather than read through $past, the same way the counters take them.
  logic [NUM_TXN-1:0][HOLD_W-1:0] count_prev_r;
  logic                           frame_start_prev_r;
  logic                           txn_end_prev_r;
  logic [        3:0]             end_txn_prev_r;
  logic [ HOLD_W-1:0]             limit_prev_r;
  logic                           rst_n_prev_r;

  always_ff @(posedge i_clk) begin
    rst_n_prev_r       <= i_rst_n;
    count_prev_r       <= count_r;
    frame_start_prev_r <= i_frame_start;
    txn_end_prev_r     <= i_txn_end;
    end_txn_prev_r     <= i_end_txn;
    limit_prev_r       <= limit;
  end

  for (genvar k = 0; k < NUM_TXN; k++) begin : g_check
    logic ended_prev;
    assign ended_prev = txn_end_prev_r && end_txn_prev_r == 4'(k);

    property p_hold_steps;
      @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
        rst_n_prev_r && !ended_prev |->
        count_r[k] == count_prev_r[k] - HOLD_W'(frame_start_prev_r && count_prev_r[k] != '0);
    endproperty
    a_hold_steps :
    assert property (p_hold_steps);

    property p_hold_full;
      @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
        rst_n_prev_r && ended_prev |-> count_r[k] == limit_prev_r && held_r[k];
    endproperty
    a_hold_full :
    assert property (p_hold_full);

    property p_hold_flag;
      @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) held_r[k] == (count_r[k] != '0);
    endproperty
    a_hold_flag :
    assert property (p_hold_flag);
  end

  property p_next_flag;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      o_next_held == (count_r[i_next_txn] != '0);
  endproperty
  a_next_flag :
  assert property (p_next_flag);
`endif

endmodule

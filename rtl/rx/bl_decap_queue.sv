// Egress queue of the delineation. Up to three beats a cycle enter a four-beat
// tail in order. While the RAM holds nothing the tail hands its beats straight
// to a four-beat head; otherwise it writes them in pairs to two RAM banks in
// alternate rows, and the head reads a row back every other cycle. The head
// sends one beat a cycle to the egress register. On overflow the beats that
// find no room in the tail are dropped, and a packet whose last beat is among
// them still ends, on the beat it last wrote, marked errored.
module bl_decap_queue
  import bl_pkg::*;
#(
    localparam int unsigned IN_BEATS = 3,
    localparam int unsigned FILL_W   = 9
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
    output logic                            o_evt_overflow,
    output logic [  FILL_W-1:0]             o_fill
);

  // Four beats keep each flop data array at 4,096 bits
  localparam int unsigned TAIL_BEATS = 4;
  localparam int unsigned HEAD_BEATS = 4;
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_ROWS = 64;
  localparam int unsigned RAM_ROWS = BANKS * BANK_ROWS;
  localparam int unsigned PTR_W = $clog2(TAIL_BEATS);
  localparam int unsigned COUNT_W = $clog2(TAIL_BEATS + 1);
  localparam int unsigned ROW_PTR_W = $clog2(RAM_ROWS);
  localparam int unsigned ROW_COUNT_W = $clog2(RAM_ROWS + 1);

  // A beat in the RAM is padded so that a row of two fills whole 256-bit
  // macro columns
  localparam int unsigned FIELDS_W = BEAT_W + 10;
  localparam int unsigned SLOT_W = (FIELDS_W + 127) / 128 * 128;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [COUNT_W:0] owed_t;
  typedef logic [ROW_PTR_W-1:0] row_ptr_t;
  typedef logic [ROW_COUNT_W-1:0] row_count_t;

  logic       [TAIL_BEATS-1:0][  BEAT_W-1:0] tail_data_r;
  logic       [TAIL_BEATS-1:0][         7:0] tail_keep_r;
  logic       [TAIL_BEATS-1:0]               tail_last_r;
  logic       [TAIL_BEATS-1:0]               tail_user_r;
  ptr_t                                      tail_wr_r;
  ptr_t                                      tail_rd_r;
  count_t                                    tail_count_r;

  logic       [HEAD_BEATS-1:0][  BEAT_W-1:0] head_data_r;
  logic       [HEAD_BEATS-1:0][         7:0] head_keep_r;
  logic       [HEAD_BEATS-1:0]               head_last_r;
  logic       [HEAD_BEATS-1:0]               head_user_r;
  ptr_t                                      head_wr_r;
  ptr_t                                      head_rd_r;
  count_t                                    head_count_r;

  row_ptr_t                                  ram_wr_row_r;
  row_ptr_t                                  ram_rd_row_r;
  row_count_t                                ram_rows_r;
  logic       [           1:0]               read_pipe_r;
  logic                                      read_phase_r;

  logic                                      pop;
  logic                                      ram_idle;
  count_t                                    head_room;
  owed_t                                     head_owed;
  logic                                      pass_two;
  logic                                      pass_one;
  count_t                                    passed;
  logic                                      ram_write;
  logic                                      ram_read;
  count_t                                    tail_out;
  logic       [     BANKS-1:0]               bank_rd_valid;
  logic       [     BANKS-1:0][2*SLOT_W-1:0] bank_rd_data;
  logic                                      land;
  logic       [  2*SLOT_W-1:0]               land_row;
  logic       [           1:0][FIELDS_W-1:0] land_beat;
  logic       [           1:0][FIELDS_W-1:0] out_beat;
  logic       [  2*SLOT_W-1:0]               wr_row_data;

  count_t                                    room;
  count_t     [  IN_BEATS-1:0]               order;
  logic       [  IN_BEATS-1:0]               accept;
  logic       [  IN_BEATS-1:0]               drop;
  count_t                                    offered;
  count_t                                    accepted;
  logic                                      end_dropped;
  logic       [    BEAT_W-1:0]               end_data;
  logic       [           7:0]               end_keep;
  logic                                      tail_open;
  ptr_t                                      tail;
  logic                                      rewrite;

  // ---------------------------------------------------------------------
  // Moves between tail, RAM and head
  // ---------------------------------------------------------------------
  always_comb begin
    pop = (head_count_r != '0);
    head_room = count_t'(HEAD_BEATS) - head_count_r + count_t'(pop);
    ram_idle = (ram_rows_r == '0) && (read_pipe_r == '0);

    // Straight to the head while nothing waits in the RAM
    pass_two = ram_idle && (tail_count_r >= count_t'(2)) && (head_room >= count_t'(2));
    pass_one = ram_idle && (tail_count_r == count_t'(1)) && (head_room != '0);
    passed = pass_two ? count_t'(2) : count_t'(pass_one);

    ram_write = !pass_two && (tail_count_r >= count_t'(2)) &&
        (ram_rows_r != row_count_t'(RAM_ROWS));
    tail_out = ram_write ? count_t'(2) : passed;

    // A row is asked for in the cycle before a read slot, so it lands two
    // cycles later, and only when the head can take it then
    head_owed = owed_t'(head_count_r) + 2 * (owed_t'(read_pipe_r[0]) + owed_t'(read_pipe_r[1])) -
        owed_t'(pop);
    ram_read = read_phase_r && (ram_rows_r != '0) && (head_owed <= owed_t'(HEAD_BEATS - 2));
  end

  // ---------------------------------------------------------------------
  // Room, order and drops
  // ---------------------------------------------------------------------
  always_comb begin
    room = count_t'(TAIL_BEATS) - tail_count_r + tail_out;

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

    // The latest beat written, this cycle or before. With nothing taken the
    // tail is full and none of it leaves, so that beat is still in the tail.
    tail      = tail_wr_r + ptr_t'(accepted) - 1'b1;
    tail_open = 1'b0;
    if (accepted == '0) begin
      tail_open = !tail_last_r[tail];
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
  // Tail
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < IN_BEATS; i++) begin
      if (accept[i]) begin
        tail_data_r[tail_wr_r+ptr_t'(order[i])] <= i_push_data[i];
        tail_keep_r[tail_wr_r+ptr_t'(order[i])] <= i_push_keep[i];
        tail_last_r[tail_wr_r+ptr_t'(order[i])] <= i_push_last[i];
        tail_user_r[tail_wr_r+ptr_t'(order[i])] <= i_push_user[i];
      end
    end
    if (rewrite) begin
      tail_data_r[tail] <= end_data;
      tail_keep_r[tail] <= end_keep;
      tail_last_r[tail] <= 1'b1;
      tail_user_r[tail] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_wr_r    <= '0;
      tail_rd_r    <= '0;
      tail_count_r <= '0;
    end else begin
      tail_wr_r    <= tail_wr_r + ptr_t'(accepted);
      tail_rd_r    <= tail_rd_r + ptr_t'(tail_out);
      tail_count_r <= tail_count_r + accepted - tail_out;
    end
  end

  // The two oldest beats of the tail
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      out_beat[i] = {
        tail_user_r[tail_rd_r+ptr_t'(i)],
        tail_last_r[tail_rd_r+ptr_t'(i)],
        tail_keep_r[tail_rd_r+ptr_t'(i)],
        tail_data_r[tail_rd_r+ptr_t'(i)]
      };
    end
    wr_row_data = {(SLOT_W - FIELDS_W)'(0), out_beat[1], (SLOT_W - FIELDS_W)'(0), out_beat[0]};
  end

  // ---------------------------------------------------------------------
  // RAM banks, rows alternating between them
  // ---------------------------------------------------------------------
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bl_ram_2slot #(
        .WIDTH(SLOT_W),
        .DEPTH(2 * BANK_ROWS)
    ) u_ram (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_wr_valid(ram_write && (ram_wr_row_r[0] == 1'(b))),
        .i_wr_row  (ram_wr_row_r[ROW_PTR_W-1:1]),
        .i_wr_data (wr_row_data),
        .i_rd_valid(ram_read && (ram_rd_row_r[0] == 1'(b))),
        .i_rd_row  (ram_rd_row_r[ROW_PTR_W-1:1]),
        .o_rd_valid(bank_rd_valid[b]),
        .o_rd_data (bank_rd_data[b])
    );
  end

  assign land     = |bank_rd_valid;
  assign land_row = bank_rd_valid[1] ? bank_rd_data[1] : bank_rd_data[0];

  always_comb begin
    for (int i = 0; i < 2; i++) land_beat[i] = land_row[i*SLOT_W+:FIELDS_W];
  end

  // Mirrors the slot phase of the banks, which leave reset in a write slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_wr_row_r <= '0;
      ram_rd_row_r <= '0;
      ram_rows_r   <= '0;
      read_pipe_r  <= '0;
      read_phase_r <= 1'b1;
    end else begin
      ram_wr_row_r <= ram_wr_row_r + row_ptr_t'(ram_write);
      ram_rd_row_r <= ram_rd_row_r + row_ptr_t'(ram_read);
      ram_rows_r   <= ram_rows_r + row_count_t'(ram_write) - row_count_t'(ram_read);
      read_pipe_r  <= {read_pipe_r[0], ram_read};
      read_phase_r <= ~read_phase_r;
    end
  end

  // ---------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (land) begin
      for (int i = 0; i < 2; i++) begin
        {
          head_user_r[head_wr_r+ptr_t'(i)],
          head_last_r[head_wr_r+ptr_t'(i)],
          head_keep_r[head_wr_r+ptr_t'(i)],
          head_data_r[head_wr_r+ptr_t'(i)]
        } <= land_beat[i];
      end
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (count_t'(i) < passed) begin
          {
            head_user_r[head_wr_r+ptr_t'(i)],
            head_last_r[head_wr_r+ptr_t'(i)],
            head_keep_r[head_wr_r+ptr_t'(i)],
            head_data_r[head_wr_r+ptr_t'(i)]
          } <= out_beat[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wr_r    <= '0;
      head_rd_r    <= '0;
      head_count_r <= '0;
    end else begin
      head_wr_r    <= head_wr_r + (land ? ptr_t'(2) : ptr_t'(passed));
      head_rd_r    <= head_rd_r + ptr_t'(pop);
      head_count_r <= head_count_r + (land ? count_t'(2) : passed) - count_t'(pop);
    end
  end

  // Beats held, for the high-water mark
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fill <= '0;
    end else begin
      o_fill <= FILL_W'(tail_count_r) + FILL_W'(head_count_r) + 2 * FILL_W'(ram_rows_r) +
          2 * (FILL_W'(read_pipe_r[0]) + FILL_W'(read_pipe_r[1]));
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
      o_egr_tlast    <= pop && head_last_r[head_rd_r];
      o_egr_tuser    <= pop && head_last_r[head_rd_r] && head_user_r[head_rd_r];
      o_evt_pkt_out  <= pop && head_last_r[head_rd_r];
      o_evt_pkt_err  <= pop && head_last_r[head_rd_r] && head_user_r[head_rd_r];
      o_evt_overflow <= |drop;
      if (pop) begin
        for (int b = 0; b < KEEP_W; b++) begin
          o_egr_tkeep[b] <= (9'(b) < {1'b0, head_keep_r[head_rd_r]});
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) o_egr_tdata <= head_data_r[head_rd_r];
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (TAIL_BEATS + 2 * RAM_ROWS + HEAD_BEATS < (1 << FILL_W))
    else $fatal(1, "bl_decap_queue: FILL_W too narrow for the queue");
  end

  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
        (tail_count_r <= count_t'(TAIL_BEATS)) && (head_count_r <= count_t'(HEAD_BEATS)) &&
        (ram_rows_r <= row_count_t'(RAM_ROWS));
  endproperty
  a_count_range :
  assert property (p_count_range);

  // Rows land from one bank at a time, exactly when the head made room
  property p_land_timing;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (land == read_pipe_r[1]) && !(&bank_rd_valid);
  endproperty
  a_land_timing :
  assert property (p_land_timing);

  property p_head_order;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      !(land && passed != '0) && !(pass_two && ram_write);
  endproperty
  a_head_order :
  assert property (p_head_order);

  // The rest of a packet follows a full beat of the same packet
  property p_push_order;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
        i_push_valid[1] |-> (i_push_valid[0] && !i_push_last[0]);
  endproperty
  a_push_order :
  assert property (p_push_order);

  property p_nonlast_full;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
        (o_egr_tvalid && !o_egr_tlast) |-> (&o_egr_tkeep && !o_egr_tuser);
  endproperty
  a_nonlast_full :
  assert property (p_nonlast_full);

  // tkeep is set from byte 0 up
  property p_keep_contiguous;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
        o_egr_tvalid |-> (o_egr_tkeep[0] && ((o_egr_tkeep & (o_egr_tkeep + 1'b1)) == '0));
  endproperty
  a_keep_contiguous :
  assert property (p_keep_contiguous);

  property p_control_known;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) !$isunknown(
        {o_egr_tvalid, o_evt_pkt_out, o_evt_pkt_err, o_evt_overflow}
    );
  endproperty
  a_control_known :
  assert property (p_control_known);

  property p_beat_known;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) o_egr_tvalid |-> !$isunknown(
        {o_egr_tkeep, o_egr_tlast, o_egr_tuser}
    );
  endproperty
  a_beat_known :
  assert property (p_beat_known);
`endif

endmodule

// Ingress pacing and encapsulation. Client packets are stored whole in a
// double-width packet RAM, read back at just under one beat per cycle, and
// packed behind length headers, with idle units between them, into 1,024-bit
// container beats. The container NCO adds 25 slots' worth per cycle against a
// modulus of 2,304 and takes one packed beat from the prefetch on every wrap.
module bl_encap_pace
  import bl_pkg::*;
  import bl_encap_pace_pkg::*;
#(
    parameter int unsigned MAX_SLOTS = 80,
    parameter int unsigned RAM_BEATS = 512,
    parameter int unsigned DESC_DEPTH = 32,
    parameter int unsigned READ_WINDOW_OFFERS = 512
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // ingress client
    input  logic                 i_ing_tvalid,
    output logic                 o_ing_tready,
    input  logic [   BEAT_W-1:0] i_ing_tdata,
    input  logic [   KEEP_W-1:0] i_ing_tkeep,
    input  logic                 i_ing_tlast,
    // slot count from the ramp
    input  logic [SLOTS_Q_W-1:0] i_slots_q,
    // container
    output logic                 o_cont_valid,
    output logic [   BEAT_W-1:0] o_cont_data,
    output logic [    NCO_W-1:0] o_nco_phase,
    // events
    output logic                 o_evt_pkt_in,
    output logic                 o_evt_pkt_drop
);

  localparam int unsigned BEAT_AW = $clog2(RAM_BEATS);
  localparam int unsigned PTR_W = BEAT_AW + 1;
  localparam int unsigned ROW_AW = BEAT_AW - 1;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned BEAT_COUNT_W = 4;
  localparam int unsigned PREFETCH_BEATS = 4;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_BEATS + 1);
  localparam logic [NCO_W:0] NCO_MOD = (NCO_W + 1)'(NCO_MODULUS) << SLOT_FRAC_W;
  localparam int unsigned SLOTS_Q_MAX = MAX_SLOTS << SLOT_FRAC_W;

  logic                         ram_wr_valid;
  logic  [          ROW_AW-1:0] ram_wr_row;
  logic  [        2*BEAT_W-1:0] ram_wr_data;
  logic                         ram_rd_req;
  logic  [          ROW_AW-1:0] ram_rd_row;
  logic                         ram_rd_valid;
  logic  [        2*BEAT_W-1:0] ram_rd_data;
  logic  [           PTR_W-1:0] vis_ptr;
  logic  [           PTR_W-1:0] free_ptr;

  logic                         desc_push;
  desc_t                        desc_in;
  logic                         desc_pop;
  desc_t                        desc_head;
  logic                         desc_empty;
  logic                         desc_full;
  logic  [    DESC_COUNT_W-1:0] desc_count;

  logic                         beat_ready;
  logic  [          BEAT_W-1:0] beat_data;
  logic  [    BEAT_COUNT_W-1:0] beats_coming;
  logic                         streaming;
  logic                         beat_pop;

  logic                         cont_ready;
  logic  [PREFETCH_COUNT_W-1:0] cont_count;

  logic  [           NCO_W-1:0] step_r;
  logic  [             NCO_W:0] step_wrap_r;
  logic  [           NCO_W-1:0] acc_r;
  logic                         wrap_r;
  logic                         run_r;
  logic  [             NCO_W:0] sum;
  logic  [             NCO_W:0] sum_wrap;
  logic  [             NCO_W:0] slots_x25;

  // Ingress and packet RAM
  bl_encap_pace_wr #(
      .RAM_BEATS (RAM_BEATS),
      .DESC_DEPTH(DESC_DEPTH)
  ) u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ing_tvalid  (i_ing_tvalid),
      .o_ing_tready  (o_ing_tready),
      .i_ing_tdata   (i_ing_tdata),
      .i_ing_tkeep   (i_ing_tkeep),
      .i_ing_tlast   (i_ing_tlast),
      .o_ram_wr_valid(ram_wr_valid),
      .o_ram_wr_row  (ram_wr_row),
      .o_ram_wr_data (ram_wr_data),
      .o_vis_ptr     (vis_ptr),
      .i_free_ptr    (free_ptr),
      .o_desc_push   (desc_push),
      .o_desc        (desc_in),
      .i_desc_count  (desc_count),
      .o_evt_pkt_in  (o_evt_pkt_in),
      .o_evt_pkt_drop(o_evt_pkt_drop)
  );

  bl_ram_2slot #(
      .WIDTH(BEAT_W),
      .DEPTH(RAM_BEATS)
  ) u_pkt_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(ram_wr_valid),
      .i_wr_row  (ram_wr_row),
      .i_wr_data (ram_wr_data),
      .i_rd_valid(ram_rd_req),
      .i_rd_row  (ram_rd_row),
      .o_rd_valid(ram_rd_valid),
      .o_rd_data (ram_rd_data)
  );

  bl_fifo_flop #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (desc_push),
      .i_data (desc_in),
      .i_pop  (desc_pop),
      .o_data (desc_head),
      .o_empty(desc_empty),
      .o_full (desc_full),
      .o_count(desc_count)
  );

  bl_encap_pace_rd #(
      .RAM_BEATS         (RAM_BEATS),
      .READ_WINDOW_OFFERS(READ_WINDOW_OFFERS)
  ) u_rd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_vis_ptr     (vis_ptr),
      .o_free_ptr    (free_ptr),
      .o_ram_rd_valid(ram_rd_req),
      .o_ram_rd_row  (ram_rd_row),
      .i_ram_rd_valid(ram_rd_valid),
      .i_ram_rd_data (ram_rd_data),
      .o_beat_ready  (beat_ready),
      .o_beat_data   (beat_data),
      .i_beat_pop    (beat_pop),
      .o_beats_coming(beats_coming),
      .o_streaming   (streaming)
  );

  // Packing
  bl_encap_pace_pack u_pack (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat_ready  (beat_ready),
      .i_beat_data   (beat_data),
      .i_beats_coming(beats_coming),
      .i_streaming   (streaming),
      .o_beat_pop    (beat_pop),
      .i_desc_valid  (~desc_empty),
      .i_desc        (desc_head),
      .o_desc_pop    (desc_pop),
      .i_cont_pop    (wrap_r),
      .o_cont_ready  (cont_ready),
      .o_cont_data   (o_cont_data),
      .o_cont_count  (cont_count)
  );

  // Container NCO. The step and the step less the modulus are registered
  // together, so each cycle is one add per candidate and a select.
  assign slots_x25 = ((NCO_W + 1)'(i_slots_q) << 4) + ((NCO_W + 1)'(i_slots_q) << 3) +
                     (NCO_W + 1)'(i_slots_q);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r      <= '0;
      step_wrap_r <= '0 - NCO_MOD;
    end else begin
      step_r      <= slots_x25[NCO_W-1:0];
      step_wrap_r <= slots_x25 - NCO_MOD;
    end
  end

  assign sum      = {1'b0, acc_r} + {1'b0, step_r};
  assign sum_wrap = {1'b0, acc_r} + step_wrap_r;

  // The NCO starts once the prefetch is full, a few cycles after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r  <= '0;
      wrap_r <= 1'b0;
      run_r  <= 1'b0;
    end else begin
      if (32'(cont_count) == PREFETCH_BEATS) run_r <= 1'b1;
      if (run_r && !sum_wrap[NCO_W]) begin
        acc_r  <= sum_wrap[NCO_W-1:0];
        wrap_r <= 1'b1;
      end else begin
        if (run_r) acc_r <= sum[NCO_W-1:0];
        wrap_r <= 1'b0;
      end
    end
  end

  assign o_cont_valid = wrap_r;
  assign o_nco_phase  = acc_r;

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

  property p_ready_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_ing_tready;
  endproperty
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset);

  property p_slots_in_range;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) 32'(i_slots_q) <= SLOTS_Q_MAX;
  endproperty
  a_slots_in_range :
  assert property (p_slots_in_range);

  property p_one_wrap_per_cycle;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) {1'b0, step_r} < NCO_MOD;
  endproperty
  a_one_wrap_per_cycle :
  assert property (p_one_wrap_per_cycle);

  logic           nco_check_r;
  logic [NCO_W:0] sum_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) nco_check_r <= 1'b0;
    else nco_check_r <= run_r;
    sum_d_r <= sum;
  end

  property p_nco_wraps;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      nco_check_r |-> (wrap_r == (sum_d_r >= NCO_MOD)) &&
                      ({1'b0, acc_r} == ((sum_d_r >= NCO_MOD) ? sum_d_r - NCO_MOD : sum_d_r));
  endproperty
  a_nco_wraps :
  assert property (p_nco_wraps);

  property p_prefetch_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) wrap_r |-> cont_ready;
  endproperty
  a_prefetch_no_underflow :
  assert property (p_prefetch_no_underflow);

  property p_desc_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) desc_push |-> !desc_full;
  endproperty
  a_desc_no_overflow :
  assert property (p_desc_no_overflow);

  property p_desc_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) desc_pop |-> !desc_empty;
  endproperty
  a_desc_no_underflow :
  assert property (p_desc_no_underflow);

  initial begin
    assert (MAX_SLOTS >= 1 && NCO_STEP_PER_SLOT * SLOTS_Q_MAX < (NCO_MODULUS << SLOT_FRAC_W))
    else $fatal(1, "bl_encap_pace: MAX_SLOTS out of range");
    assert (RAM_BEATS >= 2 * PKT_MAX_BEATS + 8 && (RAM_BEATS & (RAM_BEATS - 1)) == 0)
    else $fatal(1, "bl_encap_pace: RAM_BEATS must be a power of two holding two packets");
  end
`endif

endmodule

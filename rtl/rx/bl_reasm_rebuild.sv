// Parity rebuild of the merged payload rows. A merged row is registered with its erased
// lanes and the parity word, then one XOR tree over the parity word and the lanes that are
// not erased gives the missing lane when exactly one is erased, or the row's syndrome when
// none is. The erasure class is worked out from the physical paths before the register, so
// the lane select is a plain one-hot mux and the events need no rank-to-path lookup.
module bl_reasm_rebuild
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 8
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    input  logic                               i_first,
    input  logic [    SEQ_W-1:0]               i_seq,
    input  logic [NUM_PATHS-1:0][ENTITY_W-1:0] i_data,
    input  logic [NUM_PATHS-1:0]               i_erased,
    input  logic [NUM_PATHS-1:0]               i_erased_paths,
    input  logic [NUM_PATHS-1:0]               i_marked,
    input  logic                               i_par_on,
    input  logic                               i_par_ok,
    input  logic [ ENTITY_W-1:0]               i_par_word,
    input  jc_t                                i_jc,
    input  logic                               i_jc_lost,
    input  logic [    SEQ_W-1:0]               i_jc_seq,
    output logic                               o_pay_valid,
    output logic                               o_pay_first,
    output logic [    SEQ_W-1:0]               o_pay_seq,
    output logic [NUM_PATHS-1:0][ENTITY_W-1:0] o_pay_data,
    output logic [NUM_PATHS-1:0]               o_pay_err,
    output jc_t                                o_pay_jc,
    output logic                               o_pay_jc_lost,
    output logic [    SEQ_W-1:0]               o_pay_jc_seq,
    output logic [NUM_PATHS-1:0]               o_evt_rebuilt,
    output logic                               o_evt_par_mismatch,
    output logic                               o_evt_par_unrec
);

  typedef logic [NUM_PATHS-1:0][ENTITY_W-1:0] row_t;

  // Erasure class
  logic [NUM_PATHS-1:0] erased_below;
  logic                 erased_any;
  logic                 erased_many;
  logic                 rebuild;

  // Registered row
  logic                 d_valid_r;
  logic                 d_first_r;
  logic [    SEQ_W-1:0] d_seq_r;
  row_t                 d_data_r;
  logic [NUM_PATHS-1:0] d_erased_r;
  logic [NUM_PATHS-1:0] d_marked_r;
  logic [ ENTITY_W-1:0] d_par_word_r;
  logic                 d_rebuild_r;
  logic                 d_check_r;
  logic                 d_unrec_r;
  logic [NUM_PATHS-1:0] d_rebuilt_paths_r;
  jc_t                  d_jc_r;
  logic                 d_jc_lost_r;
  logic [    SEQ_W-1:0] d_jc_seq_r;

  // Rebuild
  logic [ ENTITY_W-1:0] syndrome;
  row_t                 out_data;
  logic [NUM_PATHS-1:0] out_err;

  // Two or more erased paths when any path sees an erased one below it. An OR scan is
  // used here because a population count would put a carry chain in front of the select.
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      erased_below[p] = seen;
      seen = seen | i_erased_paths[p];
    end
  end

  assign erased_any  = |i_erased_paths;
  assign erased_many = |(i_erased_paths & erased_below);
  assign rebuild     = i_par_on & i_par_ok & erased_any & ~erased_many;

  // ---------------------------------------------------------------------
  // Row register
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r         <= 1'b0;
      d_rebuild_r       <= 1'b0;
      d_check_r         <= 1'b0;
      d_unrec_r         <= 1'b0;
      d_rebuilt_paths_r <= '0;
    end else begin
      d_valid_r         <= i_valid;
      d_rebuild_r       <= i_valid & rebuild;
      d_check_r         <= i_valid & i_par_on & i_par_ok & ~erased_any;
      d_unrec_r         <= i_valid & i_par_on & (i_par_ok ? erased_many : erased_any);
      d_rebuilt_paths_r <= (i_valid & rebuild) ? i_erased_paths : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_first_r   <= 1'b0;
      d_seq_r     <= '0;
      d_erased_r  <= '0;
      d_marked_r  <= '0;
      d_jc_r      <= '0;
      d_jc_lost_r <= 1'b0;
      d_jc_seq_r  <= '0;
    end else if (i_valid) begin
      d_first_r  <= i_first;
      d_seq_r    <= i_seq;
      d_erased_r <= i_erased;
      d_marked_r <= i_marked;
      if (i_first) begin
        d_jc_r      <= i_jc;
        d_jc_lost_r <= i_jc_lost;
        d_jc_seq_r  <= i_jc_seq;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      d_data_r     <= i_data;
      d_par_word_r <= i_par_word;
    end
  end

  // ---------------------------------------------------------------------
  // XOR tree and lane select
  // ---------------------------------------------------------------------
  // Lanes at and above the member count hold the stuff entity, which is zero, so the
  // tree can take every lane.
  always_comb begin
    syndrome = d_par_word_r;
    for (int k = 0; k < NUM_PATHS; k++) begin
      if (!d_erased_r[k]) syndrome = syndrome ^ d_data_r[k];
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_PATHS; k++) begin
      out_data[k] = (d_rebuild_r && d_erased_r[k]) ? syndrome : d_data_r[k];
      out_err[k]  = (d_erased_r[k] & ~d_rebuild_r) | d_marked_r[k];
    end
  end

  // ---------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pay_valid        <= 1'b0;
      o_pay_first        <= 1'b0;
      o_pay_jc           <= '0;
      o_pay_jc_lost      <= 1'b0;
      o_pay_jc_seq       <= '0;
      o_evt_rebuilt      <= '0;
      o_evt_par_mismatch <= 1'b0;
      o_evt_par_unrec    <= 1'b0;
    end else begin
      o_pay_valid        <= d_valid_r;
      o_pay_first        <= d_valid_r & d_first_r;
      o_evt_rebuilt      <= d_rebuilt_paths_r;
      o_evt_par_mismatch <= d_check_r & (syndrome != '0);
      o_evt_par_unrec    <= d_unrec_r;
      if (d_valid_r && d_first_r) begin
        o_pay_jc      <= d_jc_r;
        o_pay_jc_lost <= d_jc_lost_r;
        o_pay_jc_seq  <= d_jc_seq_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pay_seq <= '0;
      o_pay_err <= '0;
    end else if (d_valid_r) begin
      o_pay_seq <= d_seq_r;
      o_pay_err <= out_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_valid_r) o_pay_data <= out_data;
  end

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
`ifndef SYNTHESIS
  logic                 reset_seen_r;
  logic [ ENTITY_W-1:0] chk_par_word_r;
  logic                 chk_rebuilt_r;
  logic [NUM_PATHS-1:0] chk_cleared_r;
  logic [ ENTITY_W-1:0] chk_row_xor;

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

  always_ff @(posedge i_clk) begin
    chk_par_word_r <= d_par_word_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_rebuilt_r <= 1'b0;
      chk_cleared_r <= '0;
    end else begin
      chk_rebuilt_r <= d_valid_r & d_rebuild_r;
      chk_cleared_r <= (d_valid_r && d_rebuild_r && d_marked_r == '0) ? d_erased_r : '0;
    end
  end

  always_comb begin
    chk_row_xor = chk_par_word_r;
    for (int k = 0; k < NUM_PATHS; k++) chk_row_xor = chk_row_xor ^ o_pay_data[k];
  end

  // A rebuilt row leaves with parity and every lane XORing to zero
  property p_rebuilt_fits_parity;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2)
      (o_evt_rebuilt != '0) |-> (chk_rebuilt_r && chk_row_xor == '0);
  endproperty
  a_rebuilt_fits_parity :
  assert property (p_rebuilt_fits_parity);

  property p_events_in_payload;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      ((o_evt_rebuilt != '0) || o_evt_par_mismatch || o_evt_par_unrec) |-> o_pay_valid;
  endproperty
  a_events_in_payload :
  assert property (p_events_in_payload);

  property p_one_rebuilt_lane;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) $onehot0(
        o_evt_rebuilt
    );
  endproperty
  a_one_rebuilt_lane :
  assert property (p_one_rebuilt_lane);

  property p_one_event_per_row;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) $onehot0(
        {(o_evt_rebuilt != '0), o_evt_par_mismatch, o_evt_par_unrec}
    );
  endproperty
  a_one_event_per_row :
  assert property (p_one_event_per_row);

  // The rebuilt lane leaves without an error flag unless its frame is marked
  property p_rebuilt_unflagged;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) (o_pay_err & chk_cleared_r) == '0;
  endproperty
  a_rebuilt_unflagged :
  assert property (p_rebuilt_unflagged);
`endif

endmodule

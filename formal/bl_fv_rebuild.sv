// Rebuild miter: one erased path per row must leave the merged rows of bl_reasm unchanged
module bl_fv_rebuild
  import bl_pkg::*;
#(
    parameter  int unsigned NUM_PATHS   = 4,
    parameter  int unsigned FRAME_WORDS = 16,
    localparam int unsigned WORD_W      = $clog2(FRAME_WORDS),
    localparam int unsigned POS_W       = SEQ_W + WORD_W
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_row_valid,
    input logic                               i_jump,
    input logic [    POS_W-1:0]               i_jump_pos,
    input logic [NUM_PATHS-1:0][ENTITY_W-1:0] i_data,
    input jc_t                                i_jc,
    input logic [NUM_PATHS-1:0]               i_erase
);

  localparam int unsigned PAY_ROWS = FRAME_WORDS - OH_WORDS;
  localparam logic [MAX_PATHS-1:0] BUILT_PATHS = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // Row position, with a free jump as a realignment would make
  logic [ POS_W-1:0] pos_r;
  logic [ POS_W-1:0] row_pos;
  logic [ SEQ_W-1:0] row_seq;
  logic [WORD_W-1:0] row_word;

  assign row_pos = i_jump ? i_jump_pos : pos_r;
  assign {row_seq, row_word} = row_pos;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pos_r <= i_jump_pos;
    else if (i_row_valid) pos_r <= row_pos + 1'b1;
  end

  // Frame JCs. Row 0 of a frame announces the JC of the next one, which is then in force
  // from the next row 0 on, and row 1 repeats the JC in force.
  jc_t  jc_next_r;
  jc_t  jc_cur_r;
  logic at_row0;
  logic at_row1;
  logic at_payload;

  assign at_row0 = i_row_valid && (row_word == '0);
  assign at_row1 = i_row_valid && (row_word == WORD_W'(1));
  assign at_payload = i_row_valid && (row_word >= WORD_W'(OH_WORDS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jc_next_r <= i_jc;
      jc_cur_r  <= i_jc;
    end else if (at_row0) begin
      jc_next_r <= i_jc;
      jc_cur_r  <= jc_next_r;
    end
  end

  // Rows
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] row_data;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] payload;
  logic [ ENTITY_W-1:0]               parity;

  always_comb begin
    payload = i_data;
`ifdef FV_DATA_BITS
    // Every bit of an entity takes the same select and XOR, so the proof can keep a few
    // bits of each payload word free and the rest zero
    for (int p = 0; p < NUM_PATHS; p++) payload[p][ENTITY_W-1:`FV_DATA_BITS] = '0;
`endif
    parity = '0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (jc_cur_r.mask[p]) parity = parity ^ payload[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      oh0_t oh0;
      oh1_t oh1;
      oh0        = '0;
      oh0.fas    = FAS_PATTERN;
      oh0.seq    = row_seq;
      oh0.member = 8'(p);
      oh0.id_crc = id_crc(row_seq, 8'(p));
      oh0.jc_new = jc_encode(i_jc);
      oh1        = oh1_t'(payload[p]);
      oh1.jc_rep = jc_encode(jc_cur_r);
      if (row_word == '0) row_data[p] = ENTITY_W'(oh0);
      else if (row_word == WORD_W'(1)) row_data[p] = ENTITY_W'(oh1);
      else if (jc_cur_r.par.valid && (jc_cur_r.par.idx == PATH_IDX_W'(p))) row_data[p] = parity;
      else row_data[p] = payload[p];
    end
  end

  // Erasures. A path erased in row 0 fails its identifier check, so it stays erased for
  // the rest of the frame and no other path can be erased in that frame's payload rows.
  logic [NUM_PATHS-1:0] erased_row0_r;
  logic [NUM_PATHS-1:0] erased_path_valid;

  assign erased_path_valid = ~i_erase;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) erased_row0_r <= '0;
    else if (at_row0) erased_row0_r <= i_erase;
  end

  // Stimulus rules: legal JCs only, and erasures only where parity can cover them
  function automatic logic jc_legal(input jc_t jc);
    logic [3:0] members;
    members = '0;
    for (int p = 0; p < NUM_PATHS; p++) members = members + 4'(jc.mask[p]);
    return ((jc.mask & ~BUILT_PATHS) == '0) && (jc.mask != '0) &&
        (32'(jc.cm) <= 32'(members) * PAY_ROWS) && (jc.par.rsv == '0) &&
        (jc.par.valid ? ((32'(jc.par.idx) < NUM_PATHS) && !jc.mask[jc.par.idx]) :
                        (jc.par.idx == '0));
  endfunction

  logic jc_ok;
  logic erase_ok;

  assign jc_ok = jc_legal(i_jc);
  assign erase_ok = !i_row_valid || (i_erase == '0) ||
      (((i_erase & (i_erase - 1'b1)) == '0) && (at_row1 ||
      (at_row0 && jc_next_r.par.valid) ||
      (at_payload && jc_cur_r.par.valid &&
       ((erased_row0_r == '0) || (i_erase == erased_row0_r)))));

  // Design
  logic                               pay_valid       [2];
  logic                               pay_first       [2];
  logic [    SEQ_W-1:0]               pay_seq         [2];
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] pay_data        [2];
  logic [NUM_PATHS-1:0]               pay_err         [2];
  jc_t                                pay_jc          [2];
  logic                               pay_jc_lost     [2];
  logic [NUM_PATHS-1:0]               evt_rebuilt     [2];
  logic                               evt_par_mismatch[2];
  logic                               evt_par_unrec   [2];

  for (genvar u = 0; u < 2; u++) begin : g_merge
    bl_reasm #(
        .NUM_PATHS  (NUM_PATHS),
        .FRAME_WORDS(FRAME_WORDS)
    ) u_reasm (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_row_valid       (i_row_valid),
        .i_row_seq         (row_seq),
        .i_row_word        (row_word),
        .i_row_data        (row_data),
        .i_row_path_valid  ((u == 0) ? '1 : erased_path_valid),
        .i_aligned         (1'b1),
        .o_pay_valid       (pay_valid[u]),
        .o_pay_first       (pay_first[u]),
        .o_pay_seq         (pay_seq[u]),
        .o_pay_data        (pay_data[u]),
        .o_pay_err         (pay_err[u]),
        .o_pay_jc          (pay_jc[u]),
        .o_pay_jc_lost     (pay_jc_lost[u]),
        .o_pay_jc_seq      (),
        .o_members         (),
        .o_parity          (),
        .o_realign_req     (),
        .o_far_frame       (),
        .o_far_seq         (),
        .o_far_td          (),
        .o_far_req_msg     (),
        .o_far_req_ok      (),
        .o_far_rsp_msg     (),
        .o_far_rsp_ok      (),
        .o_far_report      (),
        .o_far_report_ok   (),
        .o_own_report      (),
        .o_evt_jc_crc_err  (),
        .o_evt_id_bad      (),
        .o_evt_jc_lost     (),
        .o_evt_rebuilt     (evt_rebuilt[u]),
        .o_evt_par_mismatch(evt_par_mismatch[u]),
        .o_evt_par_unrec   (evt_par_unrec[u])
    );
  end

  logic same_control;
  logic same_row;
  logic no_par_event;

  assign same_control = (pay_valid[0] == pay_valid[1]) && (pay_first[0] == pay_first[1]);
  assign same_row = !pay_valid[0] || ((pay_data[0] == pay_data[1]) && (pay_err[0] == pay_err[1]));
  assign no_par_event = !evt_par_mismatch[0] && !evt_par_mismatch[1] &&
      !evt_par_unrec[0] && !evt_par_unrec[1] && (evt_rebuilt[0] == '0);

  // Environment and checks
`ifdef FORMAL
  logic fv_init_r = 1'b1;

  always_ff @(posedge i_clk) fv_init_r <= 1'b0;

  always_comb begin
    if (fv_init_r)
      assume (!i_rst_n);
      else assume (i_rst_n);
    assume (jc_ok);
    assume (erase_ok);

`ifdef FV_FULL_RATE
    // A row in every cycle from the first row 0 on, without a jump
    if (!i_rst_n)
      assume (i_jump_pos[WORD_W-1:0] == '0);
      else assume (i_row_valid && !i_jump);
`endif
  end

`ifdef FV_CUT_CHECKS
  // The identifier and JC copy checks are cut, and pass on every valid path as they do
  // on the rows that the harness sends
  for (genvar u = 0; u < 2; u++) begin : g_checks
    always_comb begin
      assume (g_merge[u].u_reasm.id_pass == g_merge[u].u_reasm.a_path_valid_r);
      assume (g_merge[u].u_reasm.new_crc_ok == '1);
      assume (g_merge[u].u_reasm.rep_crc_ok == '1);
    end
  end
`endif

  always_comb begin
    if (i_rst_n && !fv_init_r) begin
      assert (same_control);
      assert (same_row);
      assert (no_par_event);
    end
  end

  // A rebuilt lane at each parity index, and one in a merged frame whose parity path is
  // not the one of the frame before
  par_t out_par_r;
  logic moved_r;
  logic moved;

  assign moved = pay_first[1] ? (pay_jc[1].par.valid && out_par_r.valid &&
                                 (pay_jc[1].par.idx != out_par_r.idx)) : moved_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_par_r <= '0;
      moved_r   <= 1'b0;
    end else if (pay_first[1]) begin
      out_par_r <= pay_jc[1].par;
      moved_r   <= moved;
    end
  end

  always_comb begin
    if (i_rst_n && !fv_init_r) begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        cover ((evt_rebuilt[1] != '0) && (pay_jc[1].par.idx == PATH_IDX_W'(p)) &&
               (pay_jc[1].mask[NUM_PATHS-1:0] == ~NUM_PATHS'(1 << p)));
      end
      cover ((evt_rebuilt[1] != '0) && moved);
    end
  end

`else
  int unsigned sva_errors = 0;

  property p_stimulus_legal;
    @(posedge i_clk) disable iff (!i_rst_n) jc_ok && erase_ok;
  endproperty
  a_stimulus_legal :
  assert property (p_stimulus_legal)
  else begin
    sva_errors++;
    $error("stimulus_legal failed");
  end

  property p_same_control;
    @(posedge i_clk) disable iff (!i_rst_n)
      (pay_valid[0] == pay_valid[1]) && (pay_first[0] == pay_first[1]);
  endproperty
  a_same_control :
  assert property (p_same_control)
  else begin
    sva_errors++;
    $error("same_control failed");
  end

  property p_same_row;
    @(posedge i_clk) disable iff (!i_rst_n)
      pay_valid[0] |-> (pay_data[0] == pay_data[1]) && (pay_err[0] == pay_err[1]);
  endproperty
  a_same_row :
  assert property (p_same_row)
  else begin
    sva_errors++;
    $error("same_row failed: err %b and %b", pay_err[0], pay_err[1]);
  end

  property p_no_par_event;
    @(posedge i_clk) disable iff (!i_rst_n)
      !evt_par_mismatch[0] && !evt_par_mismatch[1] && !evt_par_unrec[0] && !evt_par_unrec[1] &&
      (evt_rebuilt[0] == '0);
  endproperty
  a_no_par_event :
  assert property (p_no_par_event)
  else begin
    sva_errors++;
    $error("no_par_event failed");
  end
`endif

endmodule

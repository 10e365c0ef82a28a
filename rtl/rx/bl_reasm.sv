// Merge of the aligned paths. Row 0 of every frame checks each path's identifiers against
// the read pointer and row 1 completes the vote of the frame's JC from every good copy,
// the new copies of the previous frame and this frame's repeat copies. The payload rows
// wait two cycles so that the vote and the lane order are ready when row 2 reaches the
// merge, where lane k takes the member of rank k with an error flag for a bad word. With a
// parity member in force, one more stage rebuilds a single erased lane from the parity word.
module bl_reasm
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_row_valid,
    input  logic    [              SEQ_W-1:0]               i_row_seq,
    input  logic    [$clog2(FRAME_WORDS)-1:0]               i_row_word,
    input  logic    [          NUM_PATHS-1:0][ENTITY_W-1:0] i_row_data,
    input  logic    [          NUM_PATHS-1:0]               i_row_path_valid,
    input  logic                                            i_aligned,
    input  logic                                            i_report_sample,
    output logic                                            o_pay_valid,
    output logic                                            o_pay_first,
    output logic    [              SEQ_W-1:0]               o_pay_seq,
    output logic    [          NUM_PATHS-1:0][ENTITY_W-1:0] o_pay_data,
    output logic    [          NUM_PATHS-1:0]               o_pay_err,
    output jc_t                                             o_pay_jc,
    output logic                                            o_pay_jc_lost,
    output logic    [              SEQ_W-1:0]               o_pay_jc_seq,
    output logic    [          NUM_PATHS-1:0]               o_members,
    output par_t                                            o_parity,
    output logic                                            o_realign_req,
    output logic                                            o_far_frame,
    output logic    [              SEQ_W-1:0]               o_far_seq,
    output logic    [               TD_W-1:0]               o_far_td,
    output msg_t                                            o_far_req_msg,
    output logic                                            o_far_req_ok,
    output msg_t                                            o_far_rsp_msg,
    output logic                                            o_far_rsp_ok,
    output report_t                                         o_far_report,
    output logic                                            o_far_report_ok,
    output report_t                                         o_own_report,
    output logic    [          NUM_PATHS-1:0]               o_evt_jc_crc_err,
    output logic    [          NUM_PATHS-1:0]               o_evt_id_bad,
    output logic                                            o_evt_jc_lost,
    output logic    [          NUM_PATHS-1:0]               o_evt_rebuilt,
    output logic                                            o_evt_par_mismatch,
    output logic                                            o_evt_par_unrec
);

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned PAY_ROWS = FRAME_WORDS - OH_WORDS;
  localparam int unsigned LANE_W = (NUM_PATHS > 1) ? $clog2(NUM_PATHS) : 1;
  localparam int unsigned NA_W = 4;
  localparam int unsigned COPIES = 2 * NUM_PATHS;
  localparam logic [MAX_PATHS-1:0] BUILT_PATHS = MAX_PATHS'((1 << NUM_PATHS) - 1);

  typedef logic [NUM_PATHS-1:0][ENTITY_W-1:0] row_t;

  function automatic logic [NA_W-1:0] count_ones(input logic [NUM_PATHS-1:0] bits);
    logic [NA_W-1:0] count;
    count = '0;
    for (int i = 0; i < NUM_PATHS; i++) count = count + NA_W'(bits[i]);
    return count;
  endfunction

  function automatic logic [CM_W-1:0] payload_of(input logic [NA_W-1:0] na);
    logic [CM_W-1:0] p;
    p = '0;
    for (int i = 1; i <= NUM_PATHS; i++) begin
      if (na == NA_W'(i)) p = CM_W'(i * PAY_ROWS);
    end
    return p;
  endfunction

  // Input row
  logic                 a_valid_r;
  logic [    SEQ_W-1:0] a_seq_r;
  logic [   WORD_W-1:0] a_word_r;
  row_t                 a_data_r;
  logic [NUM_PATHS-1:0] a_path_valid_r;

  // Frame tracking
  logic                 run_r;
  logic [    SEQ_W-1:0] frame_seq_r;
  logic [   WORD_W-1:0] word_next_r;
  logic                 in_frame;
  logic                 at_row0;
  logic                 at_row1;
  logic [    SEQ_W-1:0] ptr_seq_next_r;
  logic [   WORD_W-1:0] ptr_word_next_r;
  logic                 ptr_held_r;
  logic                 ptr_jump;
  logic                 cut_pending_r;
  logic                 cut_done;
  logic                 frame_mark_r;

  // Row 0: identifiers and the new copies
  oh0_t                 oh0             [NUM_PATHS];
  logic [NUM_PATHS-1:0] id_pass;
  logic [NUM_PATHS-1:0] new_crc_ok;
  logic [NUM_PATHS-1:0] id_ok_r;
  logic [NUM_PATHS-1:0] next_good_r;
  logic [     JC_W-1:0] next_jc_r       [NUM_PATHS];
  logic [    SEQ_W-1:0] next_seq_r;
  logic                 next_held_r;
  logic [NUM_PATHS-1:0] prev_good_r;
  logic [     JC_W-1:0] prev_jc_r       [NUM_PATHS];

  // Row 1: repeat copies and messages
  oh1_t                 oh1             [NUM_PATHS];
  logic [NUM_PATHS-1:0] rep_crc_ok;
  logic [NUM_PATHS-1:0] req_crc_ok;
  logic [NUM_PATHS-1:0] rsp_crc_ok;
  logic [NUM_PATHS-1:0] row1_ok;
  logic                 v0_valid_r;
  logic [    SEQ_W-1:0] v0_seq_r;
  logic [NUM_PATHS-1:0] rep_good_r;
  logic [     JC_W-1:0] rep_jc_r        [NUM_PATHS];
  logic [NUM_PATHS-1:0] req_good_r;
  logic [NUM_PATHS-1:0] rsp_good_r;
  msg_t                 req_msg_r       [NUM_PATHS];
  msg_t                 rsp_msg_r       [NUM_PATHS];

  // Vote
  logic [   COPIES-1:0] copy_good;
  logic [     JC_W-1:0] copy_jc         [   COPIES];
  logic [     JC_W-1:0] vote_ones;
  logic [     JC_W-1:0] vote_zeros;
  logic                 v1_valid_r;
  logic [    SEQ_W-1:0] v1_seq_r;
  jc_t                  v1_jc_r;
  logic                 v1_lost_r;
  jc_t                  voted_jc;
  logic [MAX_PATHS-1:0] voted_par_path;
  logic                 voted_par_bad;
  logic                 v1_par_bad_r;

  // Frame JC and lane order
  logic [NUM_PATHS-1:0] vote_mask;
  logic [     NA_W-1:0] vote_na;
  logic [     CM_W-1:0] vote_payload;
  logic [NUM_PATHS-1:0] vote_par_path;
  logic                 vote_usable;
  logic                 frame_lost;
  logic [   LANE_W-1:0] vote_sel        [NUM_PATHS];
  jc_t                  cur_jc_r;
  logic                 cur_lost_r;
  logic [    SEQ_W-1:0] cur_seq_r;
  logic [    SEQ_W-1:0] cur_jc_seq_r;
  logic [     NA_W-1:0] cur_na_r;
  logic [   LANE_W-1:0] lane_sel_r      [NUM_PATHS];
  logic [MAX_PATHS-1:0] cur_par_path;
  logic [NUM_PATHS-1:0] dead_scope;
  logic                 frame_dead;
  logic                 dead_once_r;

  // Payload delay
  logic                 b_valid_r;
  logic                 b_first_r;
  logic [    SEQ_W-1:0] b_seq_r;
  row_t                 b_data_r;
  logic [NUM_PATHS-1:0] b_ok_r;
  logic                 b_mark_r;
  logic                 c_mark_r;
  logic                 c_valid_r;
  logic                 c_first_r;
  logic [    SEQ_W-1:0] c_seq_r;
  row_t                 c_data_r;
  logic [NUM_PATHS-1:0] c_ok_r;
  row_t                 merge_data;
  logic [NUM_PATHS-1:0] merge_erased;
  logic [NUM_PATHS-1:0] merge_marked;
  logic [NUM_PATHS-1:0] erased_paths;
  logic                 par_ok;
  logic [ ENTITY_W-1:0] par_word;

  // ---------------------------------------------------------------------
  // Input register and frame tracking
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) a_valid_r <= 1'b0;
    else a_valid_r <= i_row_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_seq_r        <= '0;
      a_word_r       <= '0;
      a_path_valid_r <= '0;
    end else if (i_row_valid) begin
      a_seq_r        <= i_row_seq;
      a_word_r       <= i_row_word;
      a_path_valid_r <= i_row_path_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid) a_data_r <= i_row_data;
  end

  // A frame is followed from its row 0 for as long as the rows come without a gap in the
  // pointer. Rows of a frame entered part-way are dropped, because the demapper can only
  // count rows from the frame's first payload row.
  assign at_row0 = a_valid_r & (a_word_r == '0);
  assign in_frame = at_row0 |
                    (a_valid_r & run_r & (a_seq_r == frame_seq_r) & (a_word_r == word_next_r));
  assign at_row1 = in_frame & (a_word_r == WORD_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      frame_seq_r <= '0;
      word_next_r <= '0;
    end else if (a_valid_r) begin
      run_r       <= in_frame;
      word_next_r <= a_word_r + 1'b1;
      if (at_row0) frame_seq_r <= a_seq_r;
    end
  end

  // A realignment moves the read pointer, and the container after the jump does not
  // continue the one before it. We mark every entity of every frame from the jump on until
  // a marked frame that carries data has been merged, so the packet cut at the jump leaves
  // marked even when the far end restarts at zero slots or with Cm 0.
  assign ptr_jump = a_valid_r & ptr_held_r &
                    ((a_seq_r != ptr_seq_next_r) | (a_word_r != ptr_word_next_r));
  assign cut_done = c_valid_r & c_first_r & c_mark_r & (cur_na_r != '0) & (cur_jc_r.cm != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_held_r      <= 1'b0;
      ptr_seq_next_r  <= '0;
      ptr_word_next_r <= '0;
      frame_mark_r    <= 1'b0;
    end else if (a_valid_r) begin
      ptr_held_r <= 1'b1;
      if (32'(a_word_r) == FRAME_WORDS - 1) begin
        ptr_seq_next_r  <= a_seq_r + 1'b1;
        ptr_word_next_r <= '0;
      end else begin
        ptr_seq_next_r  <= a_seq_r;
        ptr_word_next_r <= a_word_r + 1'b1;
      end
      if (at_row0) frame_mark_r <= cut_pending_r | ptr_jump;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cut_pending_r <= 1'b0;
    else if (ptr_jump) cut_pending_r <= 1'b1;
    else if (cut_done) cut_pending_r <= 1'b0;
  end

  // ---------------------------------------------------------------------
  // Row 0: identifier check at the read pointer, new JC copies
  // ---------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      oh0[p] = oh0_t'(a_data_r[p]);
      id_pass[p] = a_path_valid_r[p] && (oh0[p].fas == FAS_PATTERN) &&
          (crc16_ccitt32({oh0[p].seq, oh0[p].member, oh0[p].rdef}) == oh0[p].id_crc) &&
          (oh0[p].seq == a_seq_r) && (oh0[p].member.idx == PATH_IDX_W'(p));
      new_crc_ok[p] = jc_crc_ok(oh0[p].jc_new);
    end
  end

  // The new copies of frame n-1 carry JC(n), so they are kept for one frame and used
  // only if the next row 0 is the frame they announced.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_ok_r     <= '0;
      next_good_r <= '0;
      next_seq_r  <= '0;
      next_held_r <= 1'b0;
      prev_good_r <= '0;
    end else if (at_row0) begin
      id_ok_r     <= id_pass;
      next_good_r <= id_pass & new_crc_ok;
      next_seq_r  <= a_seq_r + 1'b1;
      next_held_r <= 1'b1;
      prev_good_r <= (next_held_r && next_seq_r == a_seq_r) ? next_good_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        next_jc_r[p] <= '0;
        prev_jc_r[p] <= '0;
      end
    end else if (at_row0) begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        next_jc_r[p] <= oh0[p].jc_new[JC_WIRE_W-1:16];
        prev_jc_r[p] <= next_jc_r[p];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Row 1: repeat copies and far-end messages
  // ---------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      oh1[p]        = oh1_t'(a_data_r[p]);
      row1_ok[p]    = id_ok_r[p] & a_path_valid_r[p];
      rep_crc_ok[p] = jc_crc_ok(oh1[p].jc_rep);
      req_crc_ok[p] = msg_crc_ok(oh1[p].req);
      rsp_crc_ok[p] = msg_crc_ok(oh1[p].rsp);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v0_valid_r <= 1'b0;
      rep_good_r <= '0;
      req_good_r <= '0;
      rsp_good_r <= '0;
    end else begin
      v0_valid_r <= at_row1;
      if (at_row1) begin
        rep_good_r <= row1_ok & rep_crc_ok;
        req_good_r <= row1_ok & req_crc_ok;
        rsp_good_r <= row1_ok & rsp_crc_ok;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v0_seq_r <= '0;
      for (int p = 0; p < NUM_PATHS; p++) begin
        rep_jc_r[p]  <= '0;
        req_msg_r[p] <= '0;
        rsp_msg_r[p] <= '0;
      end
    end else if (at_row1) begin
      v0_seq_r <= a_seq_r;
      for (int p = 0; p < NUM_PATHS; p++) begin
        rep_jc_r[p]  <= oh1[p].jc_rep[JC_WIRE_W-1:16];
        req_msg_r[p] <= msg_t'(oh1[p].req[MSG_WIRE_W-1:16]);
        rsp_msg_r[p] <= msg_t'(oh1[p].rsp[MSG_WIRE_W-1:16]);
      end
    end
  end

  // Copy CRC errors, counted only on paths whose identifiers passed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_evt_id_bad     <= '0;
      o_evt_jc_crc_err <= '0;
    end else begin
      o_evt_id_bad <= at_row0 ? (a_path_valid_r & ~id_pass) : '0;
      o_evt_jc_crc_err <= at_row0 ? (id_pass & ~new_crc_ok) :
                          at_row1 ? (row1_ok & ~rep_crc_ok) : '0;
    end
  end

  // ---------------------------------------------------------------------
  // Vote: every good copy must carry the same JC
  // ---------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      copy_good[2*p]   = prev_good_r[p];
      copy_jc[2*p]     = prev_jc_r[p];
      copy_good[2*p+1] = rep_good_r[p];
      copy_jc[2*p+1]   = rep_jc_r[p];
    end
    vote_ones  = '0;
    vote_zeros = '0;
    for (int c = 0; c < COPIES; c++) begin
      if (copy_good[c]) begin
        vote_ones  = vote_ones | copy_jc[c];
        vote_zeros = vote_zeros | ~copy_jc[c];
      end
    end
  end

  // A parity path that this end lacks, that is also a data member, or that comes with an
  // empty mask makes the JC unusable. No far end sends one, and the rebuild could not use
  // it. The check is made here because the next stage is the longest of the unit.
  assign voted_jc = jc_t'(vote_ones);
  assign voted_par_path = par_onehot(voted_jc.par);
  assign voted_par_bad = ((voted_par_path & ~BUILT_PATHS) != '0) ||
                        ((voted_par_path & voted_jc.mask) != '0) ||
                        (voted_jc.par.valid && voted_jc.mask == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_valid_r   <= 1'b0;
      v1_seq_r     <= '0;
      v1_jc_r      <= '0;
      v1_lost_r    <= 1'b0;
      v1_par_bad_r <= 1'b0;
    end else begin
      v1_valid_r <= v0_valid_r;
      if (v0_valid_r) begin
        v1_seq_r     <= v0_seq_r;
        v1_jc_r      <= voted_jc;
        v1_lost_r    <= (copy_good == '0) || ((vote_ones & vote_zeros) != '0);
        v1_par_bad_r <= voted_par_bad;
      end
    end
  end

  // Far-end messages of the lowest-indexed good copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_far_frame   <= 1'b0;
      o_far_seq     <= '0;
      o_far_req_ok  <= 1'b0;
      o_far_rsp_ok  <= 1'b0;
      o_far_req_msg <= '0;
      o_far_rsp_msg <= '0;
    end else begin
      o_far_frame <= v0_valid_r;
      if (v0_valid_r) begin
        o_far_seq     <= v0_seq_r;
        o_far_req_ok  <= req_good_r != '0;
        o_far_rsp_ok  <= rsp_good_r != '0;
        o_far_req_msg <= '0;
        o_far_rsp_msg <= '0;
        for (int p = NUM_PATHS - 1; p >= 0; p--) begin
          if (req_good_r[p]) o_far_req_msg <= req_msg_r[p];
          if (rsp_good_r[p]) o_far_rsp_msg <= rsp_msg_r[p];
        end
      end
    end
  end

  // Failure reports: this end's own from the identifier checks, the far end's from row 0,
  // and the far end's TD beside its report
  report_t [NUM_PATHS-1:0]           row0_report;
  logic    [NUM_PATHS-1:0][TD_W-1:0] row0_td;

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      row0_report[p] = '{rv: oh0[p].member.rv, rt: oh0[p].member.rt, rdef: oh0[p].rdef};
      row0_td[p]     = oh0[p].member.rsv[TD_W-1:0];
    end
  end

  bl_reasm_report #(
      .NUM_PATHS(NUM_PATHS)
  ) u_report (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_aligned      (i_aligned),
      .i_sample       (i_report_sample),
      .i_row0         (at_row0),
      .i_id_pass      (id_pass),
      .i_row0_report  (row0_report),
      .i_row0_td      (row0_td),
      .i_far_frame    (v0_valid_r),
      .o_own_report   (o_own_report),
      .o_far_report   (o_far_report),
      .o_far_td       (o_far_td),
      .o_far_report_ok(o_far_report_ok)
  );

  // ---------------------------------------------------------------------
  // Frame JC, lane order and the realignment watch
  // ---------------------------------------------------------------------
  // A good JC that names a path this end does not have, or a Cm above P, cannot be
  // demapped; the frame is then treated as lost.
  assign vote_mask = v1_jc_r.mask[NUM_PATHS-1:0];
  assign vote_na = count_ones(vote_mask);
  assign vote_payload = payload_of(vote_na);
  assign vote_usable = ((v1_jc_r.mask & ~BUILT_PATHS) == '0) && (v1_jc_r.cm <= vote_payload);
  assign frame_lost = v1_lost_r | v1_par_bad_r | ~vote_usable;

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      vote_par_path[p] = v1_jc_r.par.valid && (32'(v1_jc_r.par.idx) == p);
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_PATHS; k++) begin
      vote_sel[k] = '0;
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (vote_mask[p] && count_ones(vote_mask & ((NUM_PATHS)'(1) << p) - 1'b1) == NA_W'(k))
          vote_sel[k] = LANE_W'(p);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_jc_r      <= '0;
      cur_lost_r    <= 1'b0;
      cur_seq_r     <= '0;
      cur_jc_seq_r  <= '0;
      cur_na_r      <= '0;
      o_evt_jc_lost <= 1'b0;
      for (int k = 0; k < NUM_PATHS; k++) lane_sel_r[k] <= '0;
    end else begin
      o_evt_jc_lost <= v1_valid_r & frame_lost;
      if (v1_valid_r) begin
        cur_lost_r <= frame_lost;
        cur_seq_r  <= v1_seq_r;
        if (!frame_lost) begin
          cur_jc_r     <= v1_jc_r;
          cur_jc_seq_r <= v1_seq_r;
          cur_na_r     <= vote_na;
          lane_sel_r   <= vote_sel;
        end
      end
    end
  end

  assign o_members = cur_jc_r.mask[NUM_PATHS-1:0];
  assign o_parity = cur_jc_r.par;
  assign cur_par_path = par_onehot(cur_jc_r.par);

  // The parity path keeps a frame alive like a member, because it can stand in for any
  // one of them. With an empty mask any path that passes counts, so that a far end that
  // has not yet committed a container does not set off a realignment every other frame.
  assign dead_scope = frame_lost ?
      ((cur_jc_r.mask[NUM_PATHS-1:0] == '0) ? '1 :
       (cur_jc_r.mask[NUM_PATHS-1:0] | cur_par_path[NUM_PATHS-1:0])) :
      ((vote_mask == '0) ? '1 : (vote_mask | vote_par_path));
  assign frame_dead = (id_ok_r & dead_scope) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_once_r   <= 1'b0;
      o_realign_req <= 1'b0;
    end else begin
      o_realign_req <= v1_valid_r & frame_dead & dead_once_r;
      if (v1_valid_r) dead_once_r <= frame_dead & ~dead_once_r;
    end
  end

  // ---------------------------------------------------------------------
  // Payload delay, merge and rebuild
  // ---------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      b_valid_r <= in_frame & (a_word_r >= WORD_W'(OH_WORDS));
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_first_r <= 1'b0;
      b_seq_r   <= '0;
      b_ok_r    <= '0;
      b_mark_r  <= 1'b0;
      c_mark_r  <= 1'b0;
      c_first_r <= 1'b0;
      c_seq_r   <= '0;
      c_ok_r    <= '0;
    end else begin
      b_first_r <= a_word_r == WORD_W'(OH_WORDS);
      b_seq_r   <= a_seq_r;
      b_ok_r    <= a_path_valid_r & id_ok_r;
      b_mark_r  <= at_row0 ? (cut_pending_r | ptr_jump) : frame_mark_r;
      c_mark_r  <= b_mark_r;
      c_first_r <= b_first_r;
      c_seq_r   <= b_seq_r;
      c_ok_r    <= b_ok_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_data_r <= a_data_r;
    c_data_r <= b_data_r;
  end

  always_comb begin
    for (int k = 0; k < NUM_PATHS; k++) begin
      if (NA_W'(k) < cur_na_r) begin
        merge_data[k]   = c_data_r[lane_sel_r[k]];
        merge_erased[k] = ~c_ok_r[lane_sel_r[k]];
        merge_marked[k] = c_mark_r;
      end else begin
        merge_data[k]   = STUFF_ENTITY;
        merge_erased[k] = 1'b0;
        merge_marked[k] = 1'b0;
      end
    end
  end

  // Parity word and erased members, by physical path
  always_comb begin
    par_word = '0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (cur_par_path[p]) par_word = c_data_r[p];
    end
  end

  assign par_ok = (c_ok_r & cur_par_path[NUM_PATHS-1:0]) != '0;
  assign erased_paths = cur_jc_r.mask[NUM_PATHS-1:0] & ~c_ok_r;

  bl_reasm_rebuild #(
      .NUM_PATHS(NUM_PATHS)
  ) u_rebuild (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (c_valid_r),
      .i_first           (c_first_r),
      .i_seq             (c_seq_r),
      .i_data            (merge_data),
      .i_erased          (merge_erased),
      .i_erased_paths    (erased_paths),
      .i_marked          (merge_marked),
      .i_par_on          (cur_jc_r.par.valid),
      .i_par_ok          (par_ok),
      .i_par_word        (par_word),
      .i_jc              (cur_jc_r),
      .i_jc_lost         (cur_lost_r),
      .i_jc_seq          (cur_jc_seq_r),
      .o_pay_valid       (o_pay_valid),
      .o_pay_first       (o_pay_first),
      .o_pay_seq         (o_pay_seq),
      .o_pay_data        (o_pay_data),
      .o_pay_err         (o_pay_err),
      .o_pay_jc          (o_pay_jc),
      .o_pay_jc_lost     (o_pay_jc_lost),
      .o_pay_jc_seq      (o_pay_jc_seq),
      .o_evt_rebuilt     (o_evt_rebuilt),
      .o_evt_par_mismatch(o_evt_par_mismatch),
      .o_evt_par_unrec   (o_evt_par_unrec)
  );

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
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
    assert (NUM_PATHS == 1 || NUM_PATHS == 2 || NUM_PATHS == 4 || NUM_PATHS == 8)
    else $fatal(1, "bl_reasm: NUM_PATHS must be 1, 2, 4 or 8");
    assert (FRAME_WORDS >= 16)
    else $fatal(1, "bl_reasm: FRAME_WORDS must be at least 16");
  end

  // The vote of a frame is in force when its first payload row is merged
  property p_vote_ready;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (c_valid_r && c_first_r) |-> (cur_seq_r == c_seq_r);
  endproperty
  a_vote_ready :
  assert property (p_vote_ready);

  property p_first_with_valid;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) o_pay_first |-> o_pay_valid;
  endproperty
  a_first_with_valid :
  assert property (p_first_with_valid);

  property p_jc_stable;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) !o_pay_first |=> $stable(
        o_pay_jc
    ) || o_pay_first;
  endproperty
  a_jc_stable :
  assert property (p_jc_stable);

  property p_one_vote_per_frame;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) v0_valid_r |=> !v0_valid_r;
  endproperty
  a_one_vote_per_frame :
  assert property (p_one_vote_per_frame);

  property p_usable_jc;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) 1'b1 |-> (cur_jc_r.cm <= payload_of(
        count_ones(cur_jc_r.mask[NUM_PATHS-1:0])
    ));
  endproperty
  a_usable_jc :
  assert property (p_usable_jc);

  // Payload rows of one frame never exceed the frame
  logic [WORD_W:0] chk_rows_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chk_rows_r <= '0;
    else if (o_pay_valid) chk_rows_r <= o_pay_first ? 1 : chk_rows_r + 1'b1;
  end

  property p_rows_bounded;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) 32'(chk_rows_r) <= PAY_ROWS;
  endproperty
  a_rows_bounded :
  assert property (p_rows_bounded);
`endif

endmodule

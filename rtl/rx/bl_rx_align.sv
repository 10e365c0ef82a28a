// Frame alignment of one receive path. The path hunts for a member-frame word 0
// on every word and locks after three good overhead words a frame apart with
// consecutive sequence numbers and its own member index. From the first such
// word on, every word leaves tagged with its {seq, word} position for the deskew
// buffer. In lock a frame whose identifiers disagree disables the path for that
// frame, and four bad or four disagreeing frames in a row send it back to hunt.
module bl_rx_align
  import bl_pkg::*;
#(
    parameter  int unsigned FRAME_WORDS = 512,
    localparam int unsigned WORD_W      = $clog2(FRAME_WORDS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_enable,
    input  logic [           9:0] i_los_cycles,
    input  logic [PATH_IDX_W-1:0] i_path_index,
    input  logic                  i_rx_valid,
    input  logic [  ENTITY_W-1:0] i_rx_data,
    output logic                  o_wr_valid,
    output logic [  ENTITY_W-1:0] o_wr_data,
    output logic [     SEQ_W-1:0] o_wr_seq,
    output logic [    WORD_W-1:0] o_wr_word,
    output logic                  o_wr_gap,
    output logic                  o_wr_confirm,
    output logic                  o_tod_arrival,
    output logic                  o_locked,
    output logic                  o_id_ok,
    output logic                  o_los,
    output logic                  o_evt_frame,
    output logic                  o_evt_align_err,
    output logic                  o_evt_id_mismatch,
    output logic                  o_evt_los
);

  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(FRAME_WORDS - 1);
  localparam logic [2:0] LOSS_COUNT = 3'd4;
  localparam logic [9:0] SLIP_GAP = 10'd8;

  typedef enum logic [1:0] {
    ST_HUNT,
    ST_PRESYNC,
    ST_LOCK
  } state_e;

  // Input register
  logic                  in_valid_r;
  logic   [ENTITY_W-1:0] in_data_r;

  // Overhead classification
  logic                  cls_valid_r;
  logic   [ENTITY_W-1:0] cls_data_r;
  logic                  cls_gap_r;
  logic                  cls_cand_r;
  logic                  cls_member_ok_r;
  logic   [   SEQ_W-1:0] cls_seq_r;
  logic                  fas_match;
  logic                  crc_match;
  logic                  member_match;

  // Frame state
  state_e                state_r;
  state_e                state_nxt;
  logic   [  WORD_W-1:0] word_r;
  logic   [  WORD_W-1:0] word_nxt;
  logic   [   SEQ_W-1:0] seq_r;
  logic   [   SEQ_W-1:0] seq_nxt;
  logic   [   SEQ_W-1:0] expect_r;
  logic   [   SEQ_W-1:0] expect_nxt;
  logic   [         1:0] hits_r;
  logic   [         1:0] hits_nxt;
  logic   [         2:0] bad_r;
  logic   [         2:0] bad_nxt;
  logic   [         2:0] disagree_r;
  logic   [         2:0] disagree_nxt;
  logic                  agree_r;
  logic                  agree_nxt;
  logic                  write_nxt;
  logic                  confirm_nxt;
  logic                  evt_frame_nxt;
  logic                  evt_align_err_nxt;
  logic                  evt_id_mismatch_nxt;
  logic                  frame_start;
  logic                  seq_in_order;
  logic                  time_mark;

  // Loss of signal
  logic   [         9:0] quiet_r;
  logic                  los_r;
  logic                  los_now;
  logic                  gap_seen_r;
  logic                  pause_r;
  logic                  in_gap_r;

  // Input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_valid_r <= 1'b0;
    else in_valid_r <= i_rx_valid & i_enable;
  end

  always_ff @(posedge i_clk) begin
    if (i_rx_valid) in_data_r <= i_rx_data;
  end

  // First word after a pause of SLIP_GAP cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      pause_r  <= 1'b0;
      in_gap_r <= 1'b0;
    end else if (i_rx_valid) begin
      pause_r  <= 1'b0;
      in_gap_r <= pause_r;
    end else if (quiet_r == SLIP_GAP - 10'd1) begin
      pause_r <= 1'b1;
    end
  end

  // Overhead classification
  assign fas_match = in_data_r[OH0_FAS_LSB+:32] == FAS_PATTERN;
  assign crc_match = crc16_ccitt32(in_data_r[OH0_RDEF_LSB+:32]) == in_data_r[OH0_IDCRC_LSB+:16];
  assign member_match = in_data_r[OH0_MEMBER_LSB+:PATH_IDX_W] == i_path_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cls_valid_r <= 1'b0;
    else cls_valid_r <= in_valid_r & i_enable;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cls_cand_r      <= 1'b0;
      cls_member_ok_r <= 1'b0;
      cls_seq_r       <= '0;
      cls_gap_r       <= 1'b0;
    end else if (in_valid_r) begin
      cls_cand_r      <= fas_match & crc_match;
      cls_member_ok_r <= member_match;
      cls_seq_r       <= in_data_r[OH0_SEQ_LSB+:SEQ_W];
      cls_gap_r       <= in_gap_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) cls_data_r <= in_data_r;
  end

  // Loss of signal watchdog
  assign los_now = (i_los_cycles != '0) && !i_rx_valid && (quiet_r == i_los_cycles - 10'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      quiet_r <= '0;
      los_r   <= 1'b0;
    end else if (i_rx_valid) begin
      quiet_r <= '0;
      los_r   <= 1'b0;
    end else if (!los_r) begin
      quiet_r <= quiet_r + 10'd1;
      los_r   <= los_now;
    end
  end

  // A pause of SLIP_GAP cycles within a frame arms the slip check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) gap_seen_r <= 1'b0;
    else if (cls_valid_r && frame_start) gap_seen_r <= 1'b0;
    else if (!i_rx_valid && quiet_r == SLIP_GAP - 10'd1) gap_seen_r <= 1'b1;
  end

  // Hunt, presync and lock
  assign frame_start  = (word_r == LAST_WORD);
  assign seq_in_order = (cls_seq_r == expect_r);

  always_comb begin
    state_nxt           = state_r;
    word_nxt            = word_r;
    seq_nxt             = seq_r;
    expect_nxt          = expect_r;
    hits_nxt            = hits_r;
    bad_nxt             = bad_r;
    disagree_nxt        = disagree_r;
    agree_nxt           = agree_r;
    write_nxt           = 1'b0;
    confirm_nxt         = 1'b0;
    evt_frame_nxt       = 1'b0;
    evt_align_err_nxt   = 1'b0;
    evt_id_mismatch_nxt = 1'b0;

    if (cls_valid_r) begin
      word_nxt = word_r + 1'b1;
      case (state_r)
        ST_HUNT: begin
          if (cls_cand_r && cls_member_ok_r) begin
            state_nxt  = ST_PRESYNC;
            word_nxt   = '0;
            seq_nxt    = cls_seq_r;
            expect_nxt = cls_seq_r + 1'b1;
            hits_nxt   = 2'd1;
            write_nxt  = 1'b1;
          end
        end

        ST_PRESYNC: begin
          write_nxt = 1'b1;
          if (frame_start) begin
            if (cls_cand_r && cls_member_ok_r && seq_in_order) begin
              seq_nxt    = cls_seq_r;
              expect_nxt = cls_seq_r + 1'b1;
              hits_nxt   = hits_r + 1'b1;
              if (hits_r == 2'd2) begin
                state_nxt     = ST_LOCK;
                bad_nxt       = '0;
                disagree_nxt  = '0;
                agree_nxt     = 1'b1;
                evt_frame_nxt = 1'b1;
              end
            end else begin
              // The hunt goes on from the next word.
              state_nxt = ST_HUNT;
              write_nxt = 1'b0;
            end
          end
        end

        ST_LOCK: begin
          write_nxt = 1'b1;
          if (frame_start) begin
            if (!cls_cand_r) begin
              // Bad frame: the flywheel keeps the expected sequence.
              evt_align_err_nxt = 1'b1;
              seq_nxt           = expect_r;
              expect_nxt        = expect_r + 1'b1;
              bad_nxt           = bad_r + 1'b1;
              if (bad_r == LOSS_COUNT - 3'd1) begin
                state_nxt = ST_HUNT;
                write_nxt = 1'b0;
              end
            end else if (cls_member_ok_r && seq_in_order) begin
              confirm_nxt   = 1'b1;
              evt_frame_nxt = 1'b1;
              seq_nxt       = cls_seq_r;
              expect_nxt    = cls_seq_r + 1'b1;
              bad_nxt       = '0;
              disagree_nxt  = '0;
              agree_nxt     = 1'b1;
            end else begin
              // Disagreeing frame: written at the flywheel position but
              // disabled, and the next frame is checked against this one.
              evt_frame_nxt       = 1'b1;
              evt_id_mismatch_nxt = 1'b1;
              seq_nxt             = expect_r;
              expect_nxt          = cls_seq_r + 1'b1;
              bad_nxt             = '0;
              disagree_nxt        = disagree_r + 1'b1;
              agree_nxt           = 1'b0;
              if (disagree_r == LOSS_COUNT - 3'd1) begin
                state_nxt = ST_HUNT;
                write_nxt = 1'b0;
              end
            end
          end else if (cls_cand_r && cls_member_ok_r && gap_seen_r) begin
            // A frame start off the flywheel after a pause means words were
            // lost, as when the far end restarts its transmitter mid-frame. The
            // rest of this frame must not pass as valid, so the path is disabled
            // until a frame agrees again. Without the pause a copy of an overhead
            // word in client payload would do the same, so the pause is required.
            evt_align_err_nxt = 1'b1;
            agree_nxt         = 1'b0;
          end
        end

        default: state_nxt = ST_HUNT;
      endcase
    end

    if (los_now) begin
      state_nxt = ST_HUNT;
      write_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      state_r    <= ST_HUNT;
      word_r     <= '0;
      seq_r      <= '0;
      expect_r   <= '0;
      hits_r     <= '0;
      bad_r      <= '0;
      disagree_r <= '0;
      agree_r    <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      word_r     <= word_nxt;
      seq_r      <= seq_nxt;
      expect_r   <= expect_nxt;
      hits_r     <= hits_nxt;
      bad_r      <= bad_nxt;
      disagree_r <= disagree_nxt;
      agree_r    <= agree_nxt;
    end
  end

  // Time frame with TM set. The strobe leaves with the confirm, TOD_RX_STAMP_DELAY cycles
  // after the word was at the port, and the time-of-day unit delays its time to match.
  assign time_mark = cls_data_r[OH0_TM_BIT] & (cls_seq_r[TOD_MF_BITS-1:0] == '0);

  // Write stream and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      o_wr_valid        <= 1'b0;
      o_wr_gap          <= 1'b0;
      o_wr_confirm      <= 1'b0;
      o_tod_arrival     <= 1'b0;
      o_locked          <= 1'b0;
      o_id_ok           <= 1'b0;
      o_los             <= 1'b0;
      o_evt_frame       <= 1'b0;
      o_evt_align_err   <= 1'b0;
      o_evt_id_mismatch <= 1'b0;
      o_evt_los         <= 1'b0;
    end else begin
      o_wr_valid        <= write_nxt;
      o_wr_gap          <= write_nxt && (state_r == ST_LOCK) && cls_gap_r;
      o_wr_confirm      <= write_nxt && confirm_nxt;
      o_tod_arrival     <= write_nxt && confirm_nxt && time_mark;
      o_locked          <= (state_nxt == ST_LOCK);
      o_id_ok           <= (state_nxt == ST_LOCK) && agree_nxt;
      o_los             <= los_r | los_now;
      o_evt_frame       <= evt_frame_nxt;
      o_evt_align_err   <= evt_align_err_nxt;
      o_evt_id_mismatch <= evt_id_mismatch_nxt;
      o_evt_los         <= los_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_seq  <= '0;
      o_wr_word <= '0;
    end else if (write_nxt) begin
      o_wr_seq  <= seq_nxt;
      o_wr_word <= word_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_nxt) o_wr_data <= cls_data_r;
  end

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

  logic              chk_prev_valid_r;
  logic [ SEQ_W-1:0] chk_prev_seq_r;
  logic [WORD_W-1:0] chk_prev_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_locked) begin
      chk_prev_valid_r <= 1'b0;
    end else if (o_wr_valid) begin
      chk_prev_valid_r <= 1'b1;
      chk_prev_seq_r   <= o_wr_seq;
      chk_prev_word_r  <= o_wr_word;
    end
  end

  property p_id_ok_needs_lock;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) o_id_ok |-> o_locked;
  endproperty
  a_id_ok_needs_lock :
  assert property (p_id_ok_needs_lock);

  // In lock the words of a frame follow one another without a gap.
  property p_words_in_order;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      o_wr_valid && o_locked && chk_prev_valid_r && (o_wr_word != '0)
      |-> (o_wr_word == chk_prev_word_r + 1'b1) && (o_wr_seq == chk_prev_seq_r);
  endproperty
  a_words_in_order :
  assert property (p_words_in_order);

  property p_disabled_quiet;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) !i_enable |=> !o_wr_valid && !o_locked;
  endproperty
  a_disabled_quiet :
  assert property (p_disabled_quiet);

  property p_los_unlocks;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) o_evt_los |-> !o_locked;
  endproperty
  a_los_unlocks :
  assert property (p_los_unlocks);

  property p_gap_in_lock;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (o_wr_gap || o_wr_confirm) |-> o_wr_valid && o_locked;
  endproperty
  a_gap_in_lock :
  assert property (p_gap_in_lock);

  property p_confirm_at_word0;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) o_wr_confirm |-> o_wr_word == '0;
  endproperty
  a_confirm_at_word0 :
  assert property (p_confirm_at_word0);

  property p_one_frame_verdict;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) !(o_evt_align_err && o_evt_frame);
  endproperty
  a_one_frame_verdict :
  assert property (p_one_frame_verdict);

  // Only the index bits of MEMBER are checked, so a confirmed word 0 may carry any report
  property p_confirm_is_ours;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      o_wr_confirm |-> (o_wr_data[OH0_FAS_LSB+:32] == FAS_PATTERN) &&
                       (o_wr_data[OH0_MEMBER_LSB+:PATH_IDX_W] == i_path_index) &&
                       (crc16_ccitt32(
        o_wr_data[OH0_RDEF_LSB+:32]
    ) == o_wr_data[OH0_IDCRC_LSB+:16]);
  endproperty
  a_confirm_is_ours :
  assert property (p_confirm_is_ours);

  property p_arrival_is_time_frame;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      o_tod_arrival |-> o_wr_confirm && o_wr_data[OH0_TM_BIT] &&
                        (o_wr_seq[TOD_MF_BITS-1:0] == '0);
  endproperty
  a_arrival_is_time_frame :
  assert property (p_arrival_is_time_frame);
`endif

endmodule

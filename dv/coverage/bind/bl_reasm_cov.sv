// Cover points of the merge
module bl_reasm_cov #(
    parameter int unsigned NUM_PATHS   = 8,
    parameter int unsigned FRAME_WORDS = 512
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_row_valid,
    input logic [$clog2(FRAME_WORDS)-1:0] i_row_word,
    input logic                 i_aligned,
    input logic                 i_report_sample,
    input logic                 o_pay_first,
    input logic [    SEQ_W-1:0] o_pay_seq,
    input logic                 o_realign_req,
    input logic                 o_far_req_ok,
    input logic                 o_far_rsp_ok,
    input logic                 o_far_frame,
    input logic                 o_far_report_ok,
    input bl_pkg::report_t      o_own_report,
    input logic [NUM_PATHS-1:0] o_evt_jc_crc_err,
    input logic [NUM_PATHS-1:0] o_evt_id_bad,
    input logic                 o_evt_jc_lost,
    input logic                 o_pay_jc_lost,
    input logic [NUM_PATHS-1:0] o_evt_rebuilt,
    input logic                 o_evt_par_mismatch,
    input logic                 o_evt_par_unrec
);
  import bl_pkg::SEQ_W;

  // Nothing counts before the first reset edge, when every register may hold a random
  // value, nor at the edge after it, where $rose and $fell still look at that state.
  logic [1:0] reset_seen_r;
  logic       counting;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = i_rst_n && reset_seen_r[1];

  reasm_jc_lost: cover property (@(posedge i_clk) disable iff (!counting) o_evt_jc_lost);
  reasm_jc_crc_err: cover property (@(posedge i_clk) disable iff (!counting) |o_evt_jc_crc_err);
  reasm_id_bad: cover property (@(posedge i_clk) disable iff (!counting) |o_evt_id_bad);
  reasm_realign_req: cover property (@(posedge i_clk) disable iff (!counting) o_realign_req);
  reasm_far_req: cover property (@(posedge i_clk) disable iff (!counting) o_far_req_ok);
  reasm_far_rsp: cover property (@(posedge i_clk) disable iff (!counting) o_far_rsp_ok);

  // Parity rebuild
  reasm_rebuilt: cover property (@(posedge i_clk) disable iff (!counting) |o_evt_rebuilt);
  reasm_rebuilt_top_path: cover property (@(posedge i_clk) disable iff (!counting)
      o_evt_rebuilt[NUM_PATHS-1]);
  reasm_par_mismatch: cover property (@(posedge i_clk) disable iff (!counting) o_evt_par_mismatch);
  reasm_par_unrec: cover property (@(posedge i_clk) disable iff (!counting) o_evt_par_unrec);
  reasm_rebuilt_jc_lost: cover property (@(posedge i_clk) disable iff (!counting)
      |o_evt_rebuilt && o_pay_jc_lost);

  // JC lost with copy CRC errors both in the frame before, where the new copies are read at
  // row 0, and in this frame, where the repeat copies are read at row 1. A frame here starts
  // at its row 0 on the input.
  logic crc_err_this_r;
  logic crc_err_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_err_this_r <= 1'b0;
      crc_err_prev_r <= 1'b0;
    end else if (i_row_valid && i_row_word == '0) begin
      crc_err_this_r <= |o_evt_jc_crc_err;
      crc_err_prev_r <= crc_err_this_r;
    end else if (|o_evt_jc_crc_err) begin
      crc_err_this_r <= 1'b1;
    end
  end

  reasm_jc_lost_both_copies: cover property (@(posedge i_clk) disable iff (!counting)
      o_evt_jc_lost && crc_err_this_r && crc_err_prev_r);

  // Sequence wrap: a frame numbered zero follows one of the top half
  logic top_half_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) top_half_r <= 1'b0;
    else if (o_pay_first) top_half_r <= o_pay_seq[SEQ_W-1];
  end
  reasm_seq_wrap: cover property (@(posedge i_clk) disable iff (!counting)
      o_pay_first && top_half_r && !o_pay_seq[SEQ_W-1]);

  // Failure reports. A row 0 is judged in the input register, one cycle after it is driven,
  // while the deskew is aligned. A judge in the sampling cycle opens the next span.
  logic       row0_r;
  logic       judge;
  logic [1:0] span_judged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) row0_r <= 1'b0;
    else row0_r <= i_row_valid && i_row_word == '0;
  end

  assign judge = row0_r && i_aligned;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) span_judged_r <= '0;
    else if (i_report_sample) span_judged_r <= {1'b0, judge};
    else if (judge && span_judged_r != 2'd2) span_judged_r <= span_judged_r + 1'b1;
  end

  reasm_report_span: cover property (@(posedge i_clk) disable iff (!counting)
      i_report_sample && span_judged_r == 2'd2);
  reasm_report_repeat: cover property (@(posedge i_clk) disable iff (!counting)
      i_report_sample && span_judged_r == '0 && o_own_report.rv);
  reasm_far_report_none: cover property (@(posedge i_clk) disable iff (!counting)
      o_far_frame && !o_far_report_ok);
endmodule

bind bl_reasm bl_reasm_cov #(
    .NUM_PATHS  (NUM_PATHS),
    .FRAME_WORDS(FRAME_WORDS)
) u_reasm_cov (.*);

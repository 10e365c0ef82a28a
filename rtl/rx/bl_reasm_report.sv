// Failure reports of the merge. Every row 0 that leaves the deskew while it is aligned
// judges the paths: a path is bad unless its word was valid and passed the identifier
// check. The report that the striping samples at its frame turn sums up the frames judged
// since the sample before: RT inverts and RDEF keeps the paths that were bad in every one of
// them, or, with none judged, the report repeats. The far end's report is kept from row 0
// of every path and handed on once per frame with the far-end messages, from the
// lowest-indexed path that passed, and the time channel TD with it.
module bl_reasm_report
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 8
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_aligned,
    input  logic                              i_sample,
    input  logic                              i_row0,
    input  logic    [NUM_PATHS-1:0]           i_id_pass,
    input  report_t [NUM_PATHS-1:0]           i_row0_report,
    input  logic    [NUM_PATHS-1:0][TD_W-1:0] i_row0_td,
    input  logic                              i_far_frame,
    output report_t                           o_own_report,
    output report_t                           o_far_report,
    output logic    [     TD_W-1:0]           o_far_td,
    output logic                              o_far_report_ok
);

  logic                              judge;
  logic    [MAX_PATHS-1:0]           failed;
  logic                              rv_r;
  logic                              rt_sent_r;
  logic    [MAX_PATHS-1:0]           rdef_sent_r;
  logic                              span_r;
  logic    [MAX_PATHS-1:0]           span_bad_r;
  logic    [NUM_PATHS-1:0]           pass_r;
  report_t [NUM_PATHS-1:0]           seen_r;
  logic    [NUM_PATHS-1:0][TD_W-1:0] td_seen_r;
  report_t                           first_good;
  logic    [     TD_W-1:0]           first_td;

  // This end's report
  assign judge = i_row0 & i_aligned;

  always_comb begin
    failed = '0;
    for (int p = 0; p < NUM_PATHS; p++) failed[p] = ~i_id_pass[p];
  end

  // RV rises with the first judged frame and falls with the alignment, so a report with RV
  // set always describes a frame judged since the deskew last aligned.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rv_r <= 1'b0;
    else rv_r <= i_aligned & (rv_r | i_row0);
  end

  // Span since the last sample. A judge in the sampling cycle opens the next span.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_sent_r   <= 1'b0;
      rdef_sent_r <= '0;
      span_r      <= 1'b0;
      span_bad_r  <= '0;
    end else begin
      if (i_sample) begin
        rt_sent_r   <= o_own_report.rt;
        rdef_sent_r <= o_own_report.rdef;
      end
      if (judge) begin
        span_r     <= 1'b1;
        span_bad_r <= (span_r && !i_sample) ? (span_bad_r & failed) : failed;
      end else if (i_sample) begin
        span_r <= 1'b0;
      end
    end
  end

  assign o_own_report = '{
          rv: rv_r,
          rt: span_r ? ~rt_sent_r : rt_sent_r,
          rdef: span_r ? span_bad_r : rdef_sent_r
      };

  // Far end's report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pass_r <= '0;
    else if (i_row0) pass_r <= i_id_pass;
  end

  always_ff @(posedge i_clk) begin
    if (i_row0) begin
      seen_r    <= i_row0_report;
      td_seen_r <= i_row0_td;
    end
  end

  always_comb begin
    first_good = '0;
    first_td   = '0;
    for (int p = NUM_PATHS - 1; p >= 0; p--) begin
      if (pass_r[p]) begin
        first_good = seen_r[p];
        first_td   = td_seen_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_far_report    <= '0;
      o_far_td        <= '0;
      o_far_report_ok <= 1'b0;
    end else if (i_far_frame) begin
      o_far_report    <= first_good;
      o_far_td        <= first_td;
      o_far_report_ok <= pass_r != '0;
    end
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

  // A judged frame always shows RT inverted from the last sample, and a sample without a
  // judge starts the next report from what was sampled
  property p_rt_after_judge;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) $past(
        i_rst_n
    ) && $past(
        judge
    ) |-> o_own_report.rt != rt_sent_r;
  endproperty
  a_rt_after_judge :
  assert property (p_rt_after_judge);

  property p_sample_repeats;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) $past(
        i_rst_n
    ) && $past(
        i_sample
    ) && !$past(
        judge
    ) |-> o_own_report.rt == $past(
        o_own_report.rt
    ) && o_own_report.rdef == $past(
        o_own_report.rdef
    );
  endproperty
  a_sample_repeats :
  assert property (p_sample_repeats);

  // Within a span a path's bit can only clear
  property p_span_only_clears;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) $past(
        i_rst_n
    ) && $past(
        span_r
    ) && !$past(
        i_sample
    ) |-> (o_own_report.rdef & ~$past(
        o_own_report.rdef
    )) == '0;
  endproperty
  a_span_only_clears :
  assert property (p_span_only_clears);

  property p_rdef_built_paths;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (o_own_report.rdef & ~MAX_PATHS'((1 << NUM_PATHS) - 1)) == '0;
  endproperty
  a_rdef_built_paths :
  assert property (p_rdef_built_paths);

  property p_rv_needs_aligned;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) $past(
        i_rst_n
    ) && o_own_report.rv |-> $past(
        i_aligned
    );
  endproperty
  a_rv_needs_aligned :
  assert property (p_rv_needs_aligned);

  property p_far_ok_needs_pass;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) $past(
        i_rst_n
    ) && $past(
        i_far_frame
    ) |-> (o_far_report_ok == ($past(
        pass_r
    ) != '0));
  endproperty
  a_far_ok_needs_pass :
  assert property (p_far_ok_needs_pass);

  property p_far_td_needs_pass;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) !o_far_report_ok |-> o_far_td == '0;
  endproperty
  a_far_td_needs_pass :
  assert property (p_far_td_needs_pass);
`endif

endmodule

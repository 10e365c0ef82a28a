// Receive half of the time-of-day transfer at two paths with free stamps, frames and drops: a
// measurement starts only from the arrival stamp of the completed message's own time frame
module bl_fv_tod_pair
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 2,
    // Fewest cycles between two merged frames
    parameter int unsigned FRAME_MIN = 8
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_tod_en,
    input tod_t                                      i_tod,
    input logic                                      i_step,
    input logic                                      i_step_now,
    input logic        [   NUM_PATHS-1:0]            i_arrival,
    input logic        [   NUM_PATHS-1:0][SEQ_W-1:0] i_arrival_seq,
    input logic        [   NUM_PATHS-1:0]            i_locked,
    input logic        [   NUM_PATHS-1:0]            i_id_mismatch,
    input logic                                      i_aligned,
    input logic                                      i_realign,
    input logic                                      i_far_frame,
    input logic        [       SEQ_W-1:0]            i_far_seq,
    input logic        [        TD_W-1:0]            i_far_td,
    input report_t                                   i_far_report,
    input logic                                      i_far_report_ok,
    input logic                                      i_record_taken,
    input logic        [  PATH_IDX_W-1:0]            i_record_path,
    input logic                                      i_record_stepped,
    input logic        [       SEQ_W-1:0]            i_latest_seq,
    input logic                                      i_started,
    input logic                                      i_busy,
    input logic                                      i_done,
    input logic signed [  TOD_MEAS_W-1:0]            i_meas,
    input logic                                      i_ovr,
    input logic signed [TOD_OFFSET_W-1:0]            i_offset,
    input logic signed [  TOD_MEAS_W-1:0]            i_delay
);

  localparam logic [2:0] JOB_IDLE = 3'd0;
  localparam logic [2:0] JOB_LAUNCH = 3'd4;

  logic start_meas;
  tod_t later;

  bl_tod_rx #(
      .NUM_PATHS(NUM_PATHS)
  ) u_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tod_en        (i_tod_en),
      .i_tod           (i_tod),
      .i_step          (i_step),
      .i_step_now      (i_step_now),
      .i_arrival       (i_arrival),
      .i_arrival_seq   (i_arrival_seq),
      .i_locked        (i_locked),
      .i_id_mismatch   (i_id_mismatch),
      .i_aligned       (i_aligned),
      .i_realign       (i_realign),
      .i_far_frame     (i_far_frame),
      .i_far_seq       (i_far_seq),
      .i_far_td        (i_far_td),
      .i_far_report    (i_far_report),
      .i_far_report_ok (i_far_report_ok),
      .o_far_rdef      (),
      .o_record_index  (),
      .i_record_taken  (i_record_taken),
      .i_record_path   (i_record_path),
      .i_record_stepped(i_record_stepped),
      .i_latest_seq    (i_latest_seq),
      .i_started       (i_started),
      .o_start_meas    (start_meas),
      .o_start_sample  (),
      .o_later         (later),
      .o_earlier       (),
      .o_fwd           (),
      .o_rev           (),
      .o_asym_path     (),
      .i_busy          (i_busy),
      .i_done          (i_done),
      .i_meas          (i_meas),
      .i_ovr           (i_ovr),
      .i_offset        (i_offset),
      .i_delay         (i_delay),
      .o_meas          (),
      .o_sample_valid  (),
      .o_sample        (),
      .o_path          (),
      .o_path_valid    (),
      .o_meas_valid    (),
      .o_far_on        (),
      .o_sample_seen   (),
      .o_evt           ()
  );

  // Each stamp carries its own frame: the low 16 bits of the seconds are the sequence number
  // of the arrival that takes it, so the time names the frame it was taken for
  logic [SEQ_W-1:0] arrival_seq;

  always_comb begin
    arrival_seq = '0;
    for (int p = NUM_PATHS - 1; p >= 0; p--) begin
      if (i_arrival[p]) arrival_seq = i_arrival_seq[p];
    end
  end

  // Time frame of the message that the last frame 117 would complete
  logic [SEQ_W-1:0] message_seq_r;
  logic [      3:0] since_frame_r;

  always_ff @(posedge i_clk) begin
    if (i_far_frame && i_far_seq[TOD_MF_BITS-1:0] == TOD_MF_BITS'(TOD_MSG_LAST)) begin
      message_seq_r <= {i_far_seq[SEQ_W-1:TOD_MF_BITS], TOD_MF_BITS'(0)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_far_frame) since_frame_r <= '0;
    else if (since_frame_r != '1) since_frame_r <= since_frame_r + 1'b1;
  end

  // Checks, with the invariants of the slots and of the four check cycles that the induction
  // needs: no frame comes between the completing one and the start
  logic chk_pair;
  logic chk_slots;
  logic chk_job;

  always_comb begin
    chk_pair = !start_meas || (later.sec[SEQ_W-1:0] == message_seq_r &&
        u_rx.stamp_r.seq == message_seq_r);
    chk_slots = 1'b1;
    for (int i = 0; i < TOD_STAMP_SLOTS; i++) begin
      if (u_rx.slot_r[i].valid && u_rx.slot_r[i].time_at.sec[SEQ_W-1:0] != u_rx.slot_r[i].seq)
        chk_slots = 1'b0;
    end
    chk_job = u_rx.job_r == JOB_IDLE || u_rx.job_r > JOB_LAUNCH ||
        (u_rx.job_seq_r == message_seq_r && 32'(since_frame_r) + 1 == 32'(u_rx.job_r) &&
         (u_rx.job_r == 3'd1 || !u_rx.found_r || (u_rx.stamp_r.seq == u_rx.job_seq_r &&
          u_rx.stamp_r.time_at.sec[SEQ_W-1:0] == u_rx.stamp_r.seq)));
  end

`ifdef FORMAL
  logic fv_init_r = 1'b1;

  always_ff @(posedge i_clk) fv_init_r <= 1'b0;

  always_comb begin
    if (fv_init_r) assume (!i_rst_n);
    if (i_arrival != '0) assume (i_tod.sec[SEQ_W-1:0] == arrival_seq);
    if (i_far_frame) assume (32'(since_frame_r) + 1 >= FRAME_MIN);
  end

  always_ff @(posedge i_clk) begin
    if (!fv_init_r && i_rst_n) begin
      assert (chk_pair);
      assert (chk_slots);
      assert (chk_job);
    end
  end

`else
  int unsigned sva_errors = 0;

  property p_pair;
    @(posedge i_clk) disable iff (!i_rst_n) chk_pair;
  endproperty
  a_pair :
  assert property (p_pair)
  else begin
    sva_errors++;
    $error("pair failed: stamp of %h for the message of %h", later.sec[SEQ_W-1:0], message_seq_r);
  end

  property p_slots;
    @(posedge i_clk) disable iff (!i_rst_n) chk_slots;
  endproperty
  a_slots :
  assert property (p_slots)
  else begin
    sva_errors++;
    $error("slots failed");
  end

  property p_job;
    @(posedge i_clk) disable iff (!i_rst_n) chk_job;
  endproperty
  a_job :
  assert property (p_job)
  else begin
    sva_errors++;
    $error("job failed");
  end
`endif

endmodule

// Cover points of the receive half of the time-of-day transfer: the cause behind each reason,
// and every drop of a stamp, a message, a job or the measurement
module bl_tod_rx_cov #(
    parameter int unsigned NUM_PATHS = 8,
    parameter int unsigned STAMP_W = 1 + bl_pkg::SEQ_W + bl_pkg::PATH_IDX_W + 1 + bl_pkg::TOD_W
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic                                       i_tod_en,
    input logic             [          NUM_PATHS-1:0] i_locked,
    input logic             [          NUM_PATHS-1:0] i_id_mismatch,
    input logic                                       i_aligned,
    input logic                                       i_realign,
    input logic                                       i_far_frame,
    input logic             [      bl_pkg::SEQ_W-1:0] i_far_seq,
    input logic             [       bl_pkg::TD_W-1:0] i_far_td,
    input logic                                       i_far_report_ok,
    input logic                                       i_started,
    input logic                                       i_step_now,
    input logic                                       i_done,
    input logic                                       aligned_r,
    input logic                                       drop_all,
    input logic             [bl_pkg::TOD_STAMP_SLOTS-1:0][STAMP_W-1:0] slot,
    input logic             [                    2:0] job_r,
    input logic                                       found_r,
    input logic                                       rec_taken_r,
    input logic             [ bl_pkg::PATH_IDX_W-1:0] rec_path_r,
    input logic                                       rec_stepped_r,
    input logic                                       stale_r,
    input logic                                       mismatch_r,
    input logic                                       step_now,
    input bl_pkg::tod_evt_t                           reason_r,
    input bl_pkg::tod_msg_t                           msg,
    input logic                                       collect_r,
    input logic                                       far_on_r,
    input logic             [      bl_pkg::SEQ_W-1:0] expect_r,
    input logic                                       msg_last,
    input logic                                       msg_good,
    input logic                                       gap_drop,
    input bl_pkg::tod_meas_t                          meas_r,
    input logic             [                    1:0] age_r
);
  import bl_pkg::*;

  // Steps of the job, as the receive half numbers them
  localparam logic [2:0] JOB_IDLE = 3'd0;
  localparam logic [2:0] JOB_REASON = 3'd3;
  localparam logic [2:0] JOB_LAUNCH = 3'd4;
  localparam logic [2:0] JOB_MEAS = 3'd5;
  localparam logic [2:0] JOB_SAMPLE = 3'd6;

  // Nothing counts before the first reset edge, nor at the edge after it
  logic [1:0] reset_seen_r;
  logic       counting;
  logic       running;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n || reset_seen_r[0]) reset_seen_r <= {reset_seen_r[0], 1'b1};
  end

  assign counting = reset_seen_r[1];
  assign running  = i_rst_n;

  // Reason 1: TV clear, or no stamp of s held
  tod_no_stamp_tv_clear: cover property (@(posedge i_clk) disable iff (!counting)
      running && !drop_all && job_r == JOB_LAUNCH && !msg.t1_valid);
  tod_no_stamp_not_held: cover property (@(posedge i_clk) disable iff (!counting)
      running && !drop_all && job_r == JOB_LAUNCH && msg.t1_valid && !found_r);

  // Reasons 3 to 7 as they are picked, one cover per cause of reasons 5 and 7
  logic picking;
  logic mismatch_first;
  logic step_first;

  assign picking = running && !drop_all && job_r == JOB_REASON;
  assign mismatch_first = picking && msg.meas.valid && !stale_r && mismatch_r;
  assign step_first = picking && msg.meas.valid && !stale_r && !mismatch_r &&
      msg.meas.path == msg.path;

  tod_fwd_mismatch_seq: cover property (@(posedge i_clk) disable iff (!counting)
      mismatch_first && msg.meas.seq[TOD_MF_BITS-1:0] != '0);
  tod_fwd_mismatch_not_started: cover property (@(posedge i_clk) disable iff (!counting)
      mismatch_first && msg.meas.seq[TOD_MF_BITS-1:0] == '0 && !i_started);
  tod_fwd_mismatch_not_taken: cover property (@(posedge i_clk) disable iff (!counting)
      mismatch_first && msg.meas.seq[TOD_MF_BITS-1:0] == '0 && i_started && !rec_taken_r);
  tod_fwd_mismatch_path: cover property (@(posedge i_clk) disable iff (!counting)
      mismatch_first && msg.meas.seq[TOD_MF_BITS-1:0] == '0 && i_started && rec_taken_r &&
      rec_path_r != msg.meas.path);
  tod_step_local: cover property (@(posedge i_clk) disable iff (!counting)
      step_first && rec_stepped_r);
  tod_step_far: cover property (@(posedge i_clk) disable iff (!counting)
      step_first && msg.meas.step);

  // A step that comes while the job runs, before or after the measurement is stored
  tod_step_in_meas: cover property (@(posedge i_clk) disable iff (!counting)
      running && !drop_all && job_r == JOB_MEAS && i_done && reason_r == '0 && step_now);
  tod_step_in_sample: cover property (@(posedge i_clk) disable iff (!counting)
      running && !drop_all && job_r == JOB_SAMPLE && i_done && step_now);

  // Messages dropped, and a far end that stops sending them
  logic frame_in;
  logic first_frame;

  assign frame_in = running && i_far_frame && i_tod_en;
  assign first_frame = i_far_seq[TOD_MF_BITS-1:0] == TOD_MF_BITS'(TOD_MSG_FIRST);

  tod_drop_crc: cover property (@(posedge i_clk) disable iff (!counting)
      running && msg_last && !msg_good);
  tod_drop_gap: cover property (@(posedge i_clk) disable iff (!counting)
      frame_in && collect_r && !i_far_report_ok);
  tod_drop_seq_jump: cover property (@(posedge i_clk) disable iff (!counting)
      frame_in && collect_r && i_far_report_ok && i_far_seq != expect_r);
  tod_drop_realign: cover property (@(posedge i_clk) disable iff (!counting)
      running && i_tod_en && collect_r && (i_realign || (aligned_r && !i_aligned)));
  tod_drop_first_frame_gap: cover property (@(posedge i_clk) disable iff (!counting)
      running && gap_drop);
  tod_msg_v_clear: cover property (@(posedge i_clk) disable iff (!counting)
      frame_in && first_frame && i_far_report_ok && !i_far_td[1] && far_on_r);

  // Stamps dropped while held. A stamp is {valid, seq, path, stepped, time}.
  logic [TOD_STAMP_SLOTS-1:0]                 slot_valid;
  logic [TOD_STAMP_SLOTS-1:0][PATH_IDX_W-1:0] slot_path;
  logic [TOD_STAMP_SLOTS-1:0]                 unlocked;
  logic [TOD_STAMP_SLOTS-1:0]                 disagreed;
  logic [      MAX_PATHS-1:0]                 locked_all;
  logic [      MAX_PATHS-1:0]                 mismatch_all;

  always_comb begin
    locked_all                  = '0;
    mismatch_all                = '0;
    locked_all[NUM_PATHS-1:0]   = i_locked;
    mismatch_all[NUM_PATHS-1:0] = i_id_mismatch;
    for (int i = 0; i < TOD_STAMP_SLOTS; i++) begin
      slot_valid[i] = slot[i][STAMP_W-1];
      slot_path[i]  = slot[i][TOD_W+1+:PATH_IDX_W];
      unlocked[i]   = slot_valid[i] && !locked_all[slot_path[i]];
      disagreed[i]  = slot_valid[i] && locked_all[slot_path[i]] && mismatch_all[slot_path[i]];
    end
  end

  tod_stamp_drop_unlock: cover property (@(posedge i_clk) disable iff (!counting)
      running && !drop_all && |unlocked);
  tod_stamp_drop_id_mismatch: cover property (@(posedge i_clk) disable iff (!counting)
      running && !drop_all && |disagreed);
  tod_stamp_drop_realign: cover property (@(posedge i_clk) disable iff (!counting)
      running && i_tod_en && i_realign && |slot_valid);
  tod_stamp_drop_aligned: cover property (@(posedge i_clk) disable iff (!counting)
      running && i_tod_en && aligned_r && !i_aligned && |slot_valid);
  tod_stamp_drop_disable: cover property (@(posedge i_clk) disable iff (!counting)
      running && !i_tod_en && |slot_valid);

  // Jobs ended with no event
  logic job_busy;

  assign job_busy = running && job_r != JOB_IDLE;

  tod_job_drop_realign: cover property (@(posedge i_clk) disable iff (!counting)
      job_busy && i_tod_en && i_realign);
  tod_job_drop_aligned: cover property (@(posedge i_clk) disable iff (!counting)
      job_busy && i_tod_en && aligned_r && !i_aligned);
  tod_job_drop_disable: cover property (@(posedge i_clk) disable iff (!counting)
      job_busy && !i_tod_en);

  // The measurement: dropped, aged past two multiframes, or cleared by a receive reset
  logic held_r;

  always @(posedge i_clk) held_r <= meas_r.valid || |slot_valid;

  tod_meas_drop: cover property (@(posedge i_clk) disable iff (!counting)
      running && meas_r.valid && drop_all);
  tod_meas_aged: cover property (@(posedge i_clk) disable iff (!counting)
      running && meas_r.valid && 32'(age_r) > TOD_MEAS_AGE_MAX);
  tod_rx_reset_drop: cover property (@(posedge i_clk) disable iff (!counting)
      !i_rst_n && held_r);
endmodule

bind bl_tod_rx bl_tod_rx_cov #(.NUM_PATHS(NUM_PATHS)) u_tod_rx_cov (
    .*,
    .slot(slot_r)
);

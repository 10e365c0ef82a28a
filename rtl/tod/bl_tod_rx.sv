// Receive half of the time-of-day transfer. We keep the arrival stamps of the last two time
// frames, collect the far end's message two bits per merged frame and check its CRC, and on
// each completed message run four cycles of checks that either name the reason for no sample
// or hand the stamps to the arithmetic. The measurement that comes back is stored for our own
// message, and the sample, when no reason stops it, is latched for the pins and the registers.
module bl_tod_rx
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 8
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_tod_en,
    input  tod_t                                         i_tod,
    input  logic                                         i_step,
    input  logic                                         i_step_now,
    input  logic        [      NUM_PATHS-1:0]            i_arrival,
    input  logic        [      NUM_PATHS-1:0][SEQ_W-1:0] i_arrival_seq,
    input  logic        [      NUM_PATHS-1:0]            i_locked,
    input  logic        [      NUM_PATHS-1:0]            i_id_mismatch,
    input  logic                                         i_aligned,
    input  logic                                         i_realign,
    input  logic                                         i_far_frame,
    input  logic        [          SEQ_W-1:0]            i_far_seq,
    input  logic        [           TD_W-1:0]            i_far_td,
    input  report_t                                      i_far_report,
    input  logic                                         i_far_report_ok,
    output logic        [      MAX_PATHS-1:0]            o_far_rdef,
    output logic        [TOD_RECORD_BITS-1:0]            o_record_index,
    input  logic                                         i_record_taken,
    input  logic        [     PATH_IDX_W-1:0]            i_record_path,
    input  logic                                         i_record_stepped,
    input  logic        [          SEQ_W-1:0]            i_latest_seq,
    input  logic                                         i_started,
    output logic                                         o_start_meas,
    output logic                                         o_start_sample,
    output tod_t                                         o_later,
    output tod_t                                         o_earlier,
    output logic signed [     TOD_MEAS_W-1:0]            o_fwd,
    output logic signed [     TOD_MEAS_W-1:0]            o_rev,
    output logic        [     PATH_IDX_W-1:0]            o_asym_path,
    input  logic                                         i_busy,
    input  logic                                         i_done,
    input  logic signed [     TOD_MEAS_W-1:0]            i_meas,
    input  logic                                         i_ovr,
    input  logic signed [   TOD_OFFSET_W-1:0]            i_offset,
    input  logic signed [     TOD_MEAS_W-1:0]            i_delay,
    output tod_meas_t                                    o_meas,
    output logic                                         o_sample_valid,
    output tod_sample_t                                  o_sample,
    output logic        [     PATH_IDX_W-1:0]            o_path,
    output logic                                         o_path_valid,
    output logic                                         o_meas_valid,
    output logic                                         o_far_on,
    output logic                                         o_sample_seen,
    output tod_evt_t                                     o_evt
);

  localparam int unsigned BODY_W = TOD_MSG_W - 16;
  localparam int unsigned AGE_W = 2;

  typedef struct packed {
    logic                  valid;
    logic [SEQ_W-1:0]      seq;
    logic [PATH_IDX_W-1:0] path;
    logic                  stepped;
    tod_t                  time_at;
  } stamp_t;

  // Job steps after a completed message
  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_MATCH,
    JOB_TESTS,
    JOB_REASON,
    JOB_LAUNCH,
    JOB_MEAS,
    JOB_SAMPLE
  } job_e;

  logic                              drop_all;
  logic                              aligned_r;

  // Arrival stamps
  stamp_t      [TOD_STAMP_SLOTS-1:0] slot_r;
  logic                              older_r;
  logic                              arrival_any;
  logic        [     PATH_IDX_W-1:0] arrival_path;
  logic        [          SEQ_W-1:0] arrival_seq;
  logic        [TOD_STAMP_SLOTS-1:0] slot_kept;
  logic        [      MAX_PATHS-1:0] locked_all;
  logic        [      MAX_PATHS-1:0] mismatch_all;
  logic                              write_slot;

  // Message collection
  logic        [    TOD_MF_BITS-1:0] far_frame_index;
  logic                              frame_in;
  logic                              msg_start;
  logic                              msg_next;
  logic                              msg_break;
  logic                              msg_last;
  logic                              msg_good;
  logic                              gap_drop;
  logic                              msg_lost;
  logic                              second_drop_r;
  logic        [               15:0] crc_next;
  logic                              collect_r;
  logic        [          SEQ_W-1:0] expect_r;
  logic        [         BODY_W-1:0] body_r;
  logic        [               15:0] crc_r;
  logic                              far_on_r;
  tod_msg_t                          msg;

  // Checks and the job
  job_e                              job_r;
  logic        [          SEQ_W-1:0] job_seq_r;
  logic                              found_r;
  stamp_t                            stamp_r;
  logic                              rec_taken_r;
  logic        [     PATH_IDX_W-1:0] rec_path_r;
  logic                              rec_stepped_r;
  logic                              stale_r;
  logic                              mismatch_r;
  logic                              path_diff_r;
  logic                              step_seen_r;
  logic                              meas_step_seen_r;
  tod_evt_t                          reasons;
  tod_evt_t                          reason_r;
  logic                              no_stamp;
  logic                              step_now;
  logic                              go_sample;
  logic                              stamp_path;
  logic        [          SEQ_W-1:0] fwd_age;
  logic        [TOD_STAMP_SLOTS-1:0] match;

  // Measurement, sample and status
  tod_meas_t                         meas_r;
  logic        [          AGE_W-1:0] age_r;
  logic                              used_valid_r;
  logic        [          SEQ_W-1:0] used_seq_r;
  tod_evt_t                          evt_r;
  logic                              sample_valid_r;
  logic                              sample_seen_r;
  tod_sample_t                       sample_r;
  logic        [     PATH_IDX_W-1:0] path_r;
  logic                              path_valid_r;
  logic        [      MAX_PATHS-1:0] far_rdef_r;

  // Drops of every stamp and of the message
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aligned_r <= 1'b0;
    else aligned_r <= i_aligned;
  end

  assign drop_all = !i_tod_en || i_realign || (aligned_r && !i_aligned);

  // Flags padded to eight paths, so that a stored path index selects within range in any build
  always_comb begin
    locked_all                  = '0;
    mismatch_all                = '0;
    locked_all[NUM_PATHS-1:0]   = i_locked;
    mismatch_all[NUM_PATHS-1:0] = i_id_mismatch;
  end

  // Arrival stamps. The lowest path wins, and a new stamp takes the slot of its own sequence
  // number, else a free slot, else the older one.
  always_comb begin
    arrival_any  = 1'b0;
    arrival_path = '0;
    arrival_seq  = '0;
    for (int p = NUM_PATHS - 1; p >= 0; p--) begin
      if (i_arrival[p]) begin
        arrival_any  = 1'b1;
        arrival_path = PATH_IDX_W'(p);
        arrival_seq  = i_arrival_seq[p];
      end
    end
    for (int i = 0; i < TOD_STAMP_SLOTS; i++) begin
      slot_kept[i] = slot_r[i].valid && locked_all[slot_r[i].path] && !mismatch_all[slot_r[i].path];
    end
    if (slot_kept[0] && slot_r[0].seq == arrival_seq) write_slot = 1'b0;
    else if (slot_kept[1] && slot_r[1].seq == arrival_seq) write_slot = 1'b1;
    else if (!slot_kept[0]) write_slot = 1'b0;
    else if (!slot_kept[1]) write_slot = 1'b1;
    else write_slot = older_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < TOD_STAMP_SLOTS; i++) begin
        slot_r[i].valid   <= 1'b0;
        slot_r[i].stepped <= 1'b0;
      end
      older_r <= 1'b0;
    end else if (drop_all) begin
      for (int i = 0; i < TOD_STAMP_SLOTS; i++) slot_r[i].valid <= 1'b0;
    end else begin
      for (int i = 0; i < TOD_STAMP_SLOTS; i++) begin
        slot_r[i].valid <= slot_kept[i];
        if (i_step) slot_r[i].stepped <= 1'b1;
      end
      // A step in the cycle of the stamp is before it
      if (arrival_any) begin
        slot_r[write_slot].valid   <= 1'b1;
        slot_r[write_slot].seq     <= arrival_seq;
        slot_r[write_slot].path    <= arrival_path;
        slot_r[write_slot].stepped <= 1'b0;
        slot_r[write_slot].time_at <= i_tod;
        older_r                    <= !write_slot;
      end
    end
  end

  // Copy of the far end's report, every path marked until the first valid one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) far_rdef_r <= '1;
    else if (i_far_frame && i_far_report_ok && i_far_report.rv) far_rdef_r <= i_far_report.rdef;
  end

  assign o_far_rdef = far_rdef_r;

  // Message collection, frame by frame
  assign far_frame_index = i_far_seq[TOD_MF_BITS-1:0];
  assign frame_in = i_far_frame && i_tod_en;
  assign msg_start = frame_in && far_frame_index == TOD_MF_BITS'(TOD_MSG_FIRST) &&
      i_far_report_ok && i_far_td[1];
  assign msg_next = frame_in && collect_r && i_far_report_ok && i_far_seq == expect_r;
  assign msg_break = (frame_in && collect_r && !msg_next) || (collect_r && drop_all && i_tod_en);
  assign msg_last = msg_next && far_frame_index == TOD_MF_BITS'(TOD_MSG_LAST);
  assign crc_next = crc16_step(crc16_step(crc_r, i_far_td[1]), i_far_td[0]);
  assign msg_good = msg_last && crc_next == '0;
  assign gap_drop = frame_in && far_frame_index == TOD_MF_BITS'(TOD_MSG_FIRST) &&
      !i_far_report_ok && far_on_r;
  assign msg_lost = i_tod_en && (msg_break || (msg_last && !msg_good));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_tod_en) begin
      collect_r <= 1'b0;
      far_on_r  <= 1'b0;
    end else begin
      if (msg_break || msg_last || i_realign || (aligned_r && !i_aligned)) collect_r <= 1'b0;
      if (msg_next) expect_r <= expect_r + 1'b1;
      if (msg_start && !i_realign) begin
        collect_r <= 1'b1;
        expect_r  <= i_far_seq + 1'b1;
      end
      if (frame_in && far_frame_index == TOD_MF_BITS'(TOD_MSG_FIRST) && i_far_report_ok) begin
        far_on_r <= i_far_td[1];
      end
    end
  end

  // The CRC runs over the whole message and its own field, which leaves zero when it matches
  always_ff @(posedge i_clk) begin
    if (msg_start) begin
      crc_r  <= crc16_step(crc16_step(16'hFFFF, i_far_td[1]), i_far_td[0]);
      body_r <= {{(BODY_W - TD_W) {1'b0}}, i_far_td};
    end else if (msg_next) begin
      crc_r <= crc_next;
      if (far_frame_index < TOD_MF_BITS'(TOD_MSG_FIRST + BODY_W / TD_W)) begin
        body_r <= {body_r[BODY_W-TD_W-1:0], i_far_td};
      end
    end
  end

  assign msg = tod_msg_t'({body_r, 16'h0000});

  // Checks, one step per cycle on registered values, then the arithmetic
  assign o_record_index = msg.meas.seq[TOD_MF_BITS+:TOD_RECORD_BITS];
  assign fwd_age = i_latest_seq - msg.meas.seq;

  always_comb begin
    for (int i = 0; i < TOD_STAMP_SLOTS; i++) begin
      match[i] = slot_r[i].valid && slot_r[i].seq == job_seq_r;
    end
  end

  assign no_stamp   = !msg.t1_valid || !found_r;
  assign step_now   = step_seen_r || i_step_now;
  assign go_sample  = reason_r == '0 && !step_now;
  assign stamp_path = stamp_r.path != msg.path;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= JOB_IDLE;
    end else if (drop_all) begin
      job_r <= JOB_IDLE;
    end else begin
      case (job_r)
        JOB_IDLE:   if (msg_good) job_r <= JOB_MATCH;
        JOB_MATCH:  job_r <= JOB_TESTS;
        JOB_TESTS:  job_r <= JOB_REASON;
        JOB_REASON: job_r <= JOB_LAUNCH;
        JOB_LAUNCH: job_r <= (no_stamp || stamp_path) ? JOB_IDLE : JOB_MEAS;
        JOB_MEAS:   if (i_done) job_r <= go_sample ? JOB_SAMPLE : JOB_IDLE;
        JOB_SAMPLE: if (i_done) job_r <= JOB_IDLE;
        default:    job_r <= JOB_IDLE;
      endcase
    end
  end

  always_comb begin
    reasons              = '0;
    reasons.fwd_invalid  = !msg.meas.valid;
    reasons.fwd_stale    = stale_r;
    reasons.fwd_mismatch = mismatch_r;
    reasons.path_diff    = path_diff_r;
    reasons.step         = rec_stepped_r || msg.meas.step || step_seen_r;
  end

  always_ff @(posedge i_clk) begin
    case (job_r)
      JOB_IDLE: begin
        if (msg_good) job_seq_r <= {i_far_seq[SEQ_W-1:TOD_MF_BITS], TOD_MF_BITS'(0)};
      end

      JOB_MATCH: begin
        found_r       <= match != '0;
        stamp_r       <= match[0] ? slot_r[0] : slot_r[1];
        rec_taken_r   <= i_record_taken;
        rec_path_r    <= i_record_path;
        rec_stepped_r <= i_record_stepped;
      end

      JOB_TESTS: begin
        stale_r <= i_started && fwd_age[SEQ_W-1:SEQ_W-2] != '0;
        mismatch_r  <= msg.meas.seq[TOD_MF_BITS-1:0] != '0 || !i_started || !rec_taken_r ||
            rec_path_r != msg.meas.path;
        path_diff_r <= msg.meas.path != msg.path;
      end

      // The first reason that applies, from 3 on
      JOB_REASON: begin
        reason_r <= '0;
        if (reasons.fwd_invalid) reason_r.fwd_invalid <= 1'b1;
        else if (reasons.fwd_stale) reason_r.fwd_stale <= 1'b1;
        else if (reasons.fwd_mismatch) reason_r.fwd_mismatch <= 1'b1;
        else if (reasons.path_diff) reason_r.path_diff <= 1'b1;
        else if (reasons.step) reason_r.step <= 1'b1;
      end

      default: ;
    endcase
  end

  // Any step from the completing frame on spoils the sample, and any step after the arrival
  // stamp goes into the stored measurement's flag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_seen_r      <= 1'b0;
      meas_step_seen_r <= 1'b0;
    end else begin
      if (job_r == JOB_IDLE) begin
        step_seen_r      <= i_step_now;
        meas_step_seen_r <= i_step_now;
      end else begin
        if (i_step_now) step_seen_r <= 1'b1;
        if (i_step_now || i_step) meas_step_seen_r <= 1'b1;
      end
    end
  end

  assign o_start_meas   = job_r == JOB_LAUNCH && !no_stamp && !stamp_path;
  assign o_start_sample = job_r == JOB_MEAS && i_done && go_sample;
  assign o_later        = stamp_r.time_at;
  assign o_earlier      = msg.t1;
  assign o_fwd          = msg.meas.m;
  assign o_rev          = meas_r.m;
  assign o_asym_path    = msg.path;

  // Stored measurement of our receive direction, and its age in far time frames
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop_all) begin
      meas_r.valid <= 1'b0;
      meas_r.step  <= 1'b0;
      age_r        <= '0;
    end else if (job_r == JOB_MEAS && i_done) begin
      meas_r.valid <= 1'b1;
      meas_r.ovr   <= i_ovr;
      meas_r.step  <= stamp_r.stepped || meas_step_seen_r || i_step_now;
      meas_r.path  <= msg.path;
      meas_r.seq   <= job_seq_r;
      meas_r.m     <= i_meas;
      age_r        <= '0;
    end else begin
      if (i_step_now) meas_r.step <= 1'b1;
      if (i_far_frame && i_far_seq[TOD_MF_BITS-1:0] == '0 && age_r != '1) age_r <= age_r + 1'b1;
    end
  end

  always_comb begin
    o_meas       = '0;
    o_meas_valid = meas_r.valid && 32'(age_r) <= TOD_MEAS_AGE_MAX;
    if (o_meas_valid) o_meas = meas_r;
  end

  // Events, sample and status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r          <= '0;
      second_drop_r  <= 1'b0;
      sample_valid_r <= 1'b0;
      sample_seen_r  <= 1'b0;
      sample_r       <= '0;
      used_valid_r   <= 1'b0;
      used_seq_r     <= '0;
      path_r         <= '0;
      path_valid_r   <= 1'b0;
    end else begin
      evt_r          <= '0;
      sample_valid_r <= 1'b0;
      // A jump to a frame 2 that no path passed loses the message in progress and the one that
      // frame 2 would have started. The counter takes one event per cycle, so the second drop
      // goes out in the next cycle, when no merged frame can come.
      evt_r.msg_drop <= msg_lost || gap_drop || second_drop_r;
      second_drop_r  <= msg_lost && gap_drop;
      if (!drop_all) begin
        if (msg_good && msg.t1_valid) begin
          path_r       <= msg.path;
          path_valid_r <= 1'b1;
        end
        if (job_r == JOB_LAUNCH) begin
          evt_r.no_stamp   <= no_stamp;
          evt_r.stamp_path <= !no_stamp && stamp_path;
        end
        if (job_r == JOB_MEAS && i_done && !go_sample) begin
          if (reason_r != '0) begin
            evt_r.fwd_invalid  <= reason_r.fwd_invalid;
            evt_r.fwd_stale    <= reason_r.fwd_stale;
            evt_r.fwd_mismatch <= reason_r.fwd_mismatch;
            evt_r.path_diff    <= reason_r.path_diff;
            evt_r.step         <= reason_r.step;
          end else begin
            evt_r.step <= 1'b1;
          end
        end
        if (job_r == JOB_SAMPLE && i_done) begin
          if (step_now) begin
            evt_r.step <= 1'b1;
          end else begin
            evt_r.sample      <= 1'b1;
            sample_valid_r    <= 1'b1;
            sample_seen_r     <= 1'b1;
            sample_r.offset   <= i_offset;
            sample_r.delay    <= TOD_DELAY_W'(i_delay);
            sample_r.time_ref <= stamp_r.time_at;
            sample_r.path     <= msg.path;
            sample_r.seq      <= job_seq_r;
            sample_r.ovr      <= meas_r.ovr || msg.meas.ovr;
            sample_r.reused   <= used_valid_r && used_seq_r == msg.meas.seq;
            used_valid_r      <= 1'b1;
            used_seq_r        <= msg.meas.seq;
          end
        end
      end
    end
  end

  // Fields that the checks do not read
  logic unused_bits;

  assign unused_bits = ^{i_far_report.rt, msg.valid, msg.rsv, msg.crc, stamp_r.valid,
      reasons.sample, reasons.msg_drop, reasons.no_stamp, reasons.stamp_path,
      fwd_age[SEQ_W-3:0]};

  assign o_evt = evt_r;
  assign o_sample_valid = sample_valid_r;
  assign o_sample = sample_r;
  assign o_path = path_r;
  assign o_path_valid = path_valid_r;
  assign o_far_on = far_on_r;
  assign o_sample_seen = sample_seen_r;

  // Assertions
`ifndef SYNTHESIS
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

  // A measurement is formed only from the stamp of the message's own time frame
  property p_stamp_of_time_frame;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      o_start_meas |-> found_r && stamp_r.seq == job_seq_r && stamp_r.path == msg.path;
  endproperty
  a_stamp_of_time_frame :
  assert property (p_stamp_of_time_frame);

  property p_arith_idle_at_start;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      o_start_meas || (msg_good && job_r == JOB_IDLE) |-> !i_busy;
  endproperty
  a_arith_idle_at_start :
  assert property (p_arith_idle_at_start);

  property p_message_while_idle;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) msg_good |-> job_r == JOB_IDLE;
  endproperty
  a_message_while_idle :
  assert property (p_message_while_idle);

  // Each completed message ends in exactly one sample or reason, unless a drop ends the job
  logic job_end;
  logic [7:0] outcomes;

  assign job_end = !drop_all && ((job_r == JOB_LAUNCH && (no_stamp || stamp_path)) ||
      (job_r inside {JOB_MEAS, JOB_SAMPLE} && i_done && !o_start_sample));
  assign outcomes = {
    evt_r.sample,
    evt_r.no_stamp,
    evt_r.stamp_path,
    evt_r.fwd_invalid,
    evt_r.fwd_stale,
    evt_r.fwd_mismatch,
    evt_r.path_diff,
    evt_r.step
  };

  property p_one_outcome;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) $past(
        i_rst_n
    ) |-> (outcomes != '0) == $past(
        job_end
    ) && $countones(
        outcomes
    ) <= 1;
  endproperty
  a_one_outcome :
  assert property (p_one_outcome);

  // The message of a job holds still until the job ends
  property p_message_held;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      job_r != JOB_IDLE |-> !msg_start && !msg_next;
  endproperty
  a_message_held :
  assert property (p_message_held);

  // Samples lie a whole message apart in merged frames. A far-end sequence jump can start the
  // next message right after one completes, so 116 frames rather than 128 is the floor.
  localparam int unsigned SAMPLE_FRAMES_MIN = TOD_MSG_LAST - TOD_MSG_FIRST + 1;

  int unsigned frames_since_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) frames_since_r <= SAMPLE_FRAMES_MIN;
    else if (sample_valid_r) frames_since_r <= 0;
    else if (i_far_frame && frames_since_r < SAMPLE_FRAMES_MIN)
      frames_since_r <= frames_since_r + 1;
  end

  property p_sample_apart;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      sample_valid_r |-> frames_since_r >= SAMPLE_FRAMES_MIN;
  endproperty
  a_sample_apart :
  assert property (p_sample_apart);

  // The drop held back a cycle never meets another
  property p_second_drop_alone;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) second_drop_r |-> !msg_lost && !gap_drop;
  endproperty
  a_second_drop_alone :
  assert property (p_second_drop_alone);

  property p_stamp_slots_differ;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      slot_r[0].valid && slot_r[1].valid |-> slot_r[0].seq != slot_r[1].seq;
  endproperty
  a_stamp_slots_differ :
  assert property (p_stamp_slots_differ);

  // The padded lock and mismatch flags are read only at built paths
  for (genvar i = 0; i < TOD_STAMP_SLOTS; i++) begin : g_slot_path
    a_slot_path_built :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      slot_r[i].valid |-> 32'(slot_r[i].path) < NUM_PATHS);
  end
`endif

endmodule

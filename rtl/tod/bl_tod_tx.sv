// Transmit half of the time-of-day transfer. At the turn of each time frame we pick the time
// path from the three masks and latch it for the multiframe, take the departure stamp when the
// striper flags word 0 on that path, and two frames later load the message, which then leaves
// two bits per frame with its CRC built serially behind it. A record of the last 128 time
// frames answers the receive side's checks of the forward part.
module bl_tod_tx
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 8
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_tod_en,
    input  logic      [     PATH_IDX_W-1:0] i_tod_path,
    input  logic                            i_seq_preset_load,
    input  logic                            i_turn,
    input  logic      [          SEQ_W-1:0] i_turn_seq,
    input  logic      [      NUM_PATHS-1:0] i_sending,
    input  report_t                         i_own_report,
    input  logic      [      MAX_PATHS-1:0] i_far_rdef,
    input  logic                            i_depart,
    input  tod_t                            i_tod,
    input  logic                            i_step,
    input  logic                            i_step_now,
    input  tod_meas_t                       i_meas,
    output logic                            o_tm_valid,
    output logic      [     PATH_IDX_W-1:0] o_tm_path,
    output logic      [           TD_W-1:0] o_td,
    input  logic      [TOD_RECORD_BITS-1:0] i_record_index,
    output logic                            o_record_taken,
    output logic      [     PATH_IDX_W-1:0] o_record_path,
    output logic                            o_record_stepped,
    output logic      [          SEQ_W-1:0] o_latest_seq,
    output logic                            o_started,
    output logic      [     PATH_IDX_W-1:0] o_path,
    output logic                            o_path_valid
);

  localparam int unsigned BODY_W = TOD_MSG_W - 16;
  localparam int unsigned BODY_LAST = TOD_MSG_FIRST + BODY_W / TD_W - 1;

  logic     [TOD_MF_BITS-1:0] frame;
  logic                       time_frame;
  logic                       in_order;
  logic                       sending_msg;
  logic     [  MAX_PATHS-1:0] good;
  logic     [ PATH_IDX_W-1:0] lowest_good;
  logic     [ PATH_IDX_W-1:0] pick;

  logic     [      SEQ_W-1:0] last_seq_r;
  logic                       have_seq_r;
  logic                       active_r;
  logic     [ PATH_IDX_W-1:0] path_r;
  logic                       path_valid_r;
  logic                       depart_valid_r;
  tod_t                       depart_time_r;
  logic     [     BODY_W-1:0] body_r;
  logic     [           15:0] crc_r;
  tod_msg_t                   msg;

  logic     [TOD_RECORDS-1:0] taken_r;
  logic     [TOD_RECORDS-1:0] stepped_r;
  logic     [ PATH_IDX_W-1:0] rec_path_r     [TOD_RECORDS];
  logic     [      SEQ_W-1:0] latest_r;
  logic                       started_r;

  assign frame = i_turn_seq[TOD_MF_BITS-1:0];
  assign time_frame = frame == '0;
  assign in_order = have_seq_r && i_turn_seq == last_seq_r + 1'b1;
  assign sending_msg = active_r && in_order && tod_msg_frame(frame);

  // Choice of the time path: sending, valid at our own read pointer and not marked by the far end
  always_comb begin
    good = '0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      good[p] = i_sending[p] && i_own_report.rv && !i_own_report.rdef[p] && !i_far_rdef[p];
    end
    lowest_good = '0;
    for (int p = NUM_PATHS - 1; p >= 0; p--) begin
      if (good[p]) lowest_good = PATH_IDX_W'(p);
    end
    pick = good[i_tod_path] ? i_tod_path : lowest_good;
  end

  assign o_tm_valid = i_tod_en && time_frame && good != '0;
  assign o_tm_path  = pick;

  // TD of the frame that the turn fixes
  always_comb begin
    o_td = '0;
    if (sending_msg) begin
      if (frame == TOD_MF_BITS'(TOD_MSG_FIRST)) o_td = {1'b1, depart_valid_r};
      else if (frame <= TOD_MF_BITS'(BODY_LAST)) o_td = body_r[BODY_W-1-:TD_W];
      else o_td = crc_r[15-:TD_W];
    end
  end

  // Message of the multiframe, loaded at the turn of its frame 2
  always_comb begin
    msg          = '0;
    msg.valid    = 1'b1;
    msg.t1_valid = depart_valid_r;
    if (depart_valid_r) begin
      msg.path = path_r;
      msg.t1   = depart_time_r;
    end
    if (i_meas.valid) begin
      msg.meas      = i_meas;
      msg.meas.step = i_meas.step || i_step_now;
    end
  end

  // Turns and the multiframe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_seq_r   <= '0;
      have_seq_r   <= 1'b0;
      active_r     <= 1'b0;
      path_r       <= '0;
      path_valid_r <= 1'b0;
    end else if (i_seq_preset_load) begin
      have_seq_r <= 1'b0;
      active_r   <= 1'b0;
    end else if (i_turn) begin
      last_seq_r <= i_turn_seq;
      have_seq_r <= 1'b1;
      if (time_frame) begin
        active_r     <= i_tod_en;
        path_r       <= o_tm_valid ? pick : '0;
        path_valid_r <= o_tm_valid;
      end else if (!in_order) begin
        active_r <= 1'b0;
      end
    end
  end

  // Departure stamp of the time frame in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depart_valid_r <= 1'b0;
    end else if (i_turn && time_frame) begin
      depart_valid_r <= 1'b0;
    end else if (i_depart && active_r && path_valid_r) begin
      depart_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_depart && active_r && path_valid_r && !depart_valid_r) depart_time_r <= i_tod;
  end

  // Message bits and CRC, two per frame
  always_ff @(posedge i_clk) begin
    if (i_turn && sending_msg) begin
      if (frame == TOD_MF_BITS'(TOD_MSG_FIRST)) begin
        body_r <= {msg[TOD_MSG_W-1-TD_W-:BODY_W-TD_W], {TD_W{1'b0}}};
        crc_r  <= crc16_step(crc16_step(16'hFFFF, 1'b1), depart_valid_r);
      end else if (frame <= TOD_MF_BITS'(BODY_LAST)) begin
        body_r <= body_r << TD_W;
        crc_r  <= crc16_step(crc16_step(crc_r, body_r[BODY_W-1]), body_r[BODY_W-2]);
      end else begin
        crc_r <= crc_r << TD_W;
      end
    end
  end

  // Record of the last 128 time frames
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_seq_preset_load) begin
      taken_r   <= '0;
      stepped_r <= '0;
      latest_r  <= '0;
      started_r <= 1'b0;
    end else begin
      // A step counts only against departures already taken, and a departure in the cycle
      // of the step belongs to the new time
      if (i_step) stepped_r <= stepped_r | taken_r;
      if (i_turn && time_frame) begin
        latest_r <= i_turn_seq;
        started_r <= 1'b1;
        taken_r[i_turn_seq[TOD_MF_BITS+:TOD_RECORD_BITS]] <= 1'b0;
        stepped_r[i_turn_seq[TOD_MF_BITS+:TOD_RECORD_BITS]] <= 1'b0;
      end else if (i_depart && active_r && path_valid_r) begin
        taken_r[latest_r[TOD_MF_BITS+:TOD_RECORD_BITS]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_turn && time_frame) rec_path_r[i_turn_seq[TOD_MF_BITS+:TOD_RECORD_BITS]] <= pick;
  end

  logic unused_report;

  assign unused_report    = i_own_report.rt;

  assign o_record_taken   = taken_r[i_record_index];
  assign o_record_path    = rec_path_r[i_record_index];
  assign o_record_stepped = stepped_r[i_record_index];
  assign o_latest_seq     = latest_r;
  assign o_started        = started_r;
  assign o_path           = path_r;
  assign o_path_valid     = path_valid_r;

  // Assertions
`ifndef SYNTHESIS
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  // The message as loaded, for the CRC that leaves in frames 110 to 117
  tod_msg_t loaded_r;

  always @(posedge i_clk) begin
    if (i_turn && sending_msg && frame == TOD_MF_BITS'(TOD_MSG_FIRST)) loaded_r <= msg;
  end

  property p_td_in_message_frames;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) i_turn && !tod_msg_frame(
        frame
    ) |-> o_td == '0;
  endproperty
  a_td_in_message_frames :
  assert property (p_td_in_message_frames);

  property p_tm_at_time_frames;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      o_tm_valid |-> time_frame && 32'(o_tm_path) < NUM_PATHS && good[o_tm_path];
  endproperty
  a_tm_at_time_frames :
  assert property (p_tm_at_time_frames);

  property p_crc_sent;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      i_turn && sending_msg && frame == TOD_MF_BITS'(BODY_LAST + 1) |->
      crc_r == tod_msg_crc(
        loaded_r
    );
  endproperty
  a_crc_sent :
  assert property (p_crc_sent);

  property p_one_departure;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      i_depart && active_r && path_valid_r |-> !depart_valid_r;
  endproperty
  a_one_departure :
  assert property (p_one_departure);
`endif

endmodule

// Packet delineation and egress of the receive container. The delineation finds
// the header chain and tells, for every container beat, which bytes belong to
// which packet. The extraction moves those bytes to byte 0 of the egress beats
// and marks the packets that hold an errored entity, and a RAM queue of 256 beats
// spreads the egress beats to one per cycle.
module bl_decap
  import bl_pkg::*;
#(
    localparam int unsigned EGR_FILL_W = 9
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_beat_valid,
    input  logic [       BEAT_W-1:0] i_beat_data,
    input  logic [BEAT_ENTITIES-1:0] i_beat_err,
    output logic                     o_egr_tvalid,
    output logic [       BEAT_W-1:0] o_egr_tdata,
    output logic [       KEEP_W-1:0] o_egr_tkeep,
    output logic                     o_egr_tlast,
    output logic                     o_egr_tuser,
    output logic                     o_locked,
    output logic                     o_evt_pkt_out,
    output logic                     o_evt_pkt_err,
    output logic                     o_evt_hec_err,
    output logic                     o_evt_overflow,
    output logic [   EGR_FILL_W-1:0] o_queue_fill
);

  localparam int unsigned PUSH_BEATS = 3;

  logic                                 desc_valid;
  logic [       BEAT_W-1:0]             desc_data;
  logic [BEAT_ENTITIES-1:0]             desc_err;
  logic                                 open_valid;
  logic                                 open_last;
  logic [              7:0]             open_end;
  logic                                 first_valid;
  logic [              4:0]             first_pos;
  logic                                 first_last;
  logic [              7:0]             first_end;
  logic                                 second_valid;
  logic [              4:0]             second_pos;
  logic [   PUSH_BEATS-1:0]             push_valid;
  logic [   PUSH_BEATS-1:0][BEAT_W-1:0] push_data;
  logic [   PUSH_BEATS-1:0][       7:0] push_keep;
  logic [   PUSH_BEATS-1:0]             push_last;
  logic [   PUSH_BEATS-1:0]             push_user;
  logic                                 damaged;

  // Header hunt and chain
  bl_decap_delin u_delin (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat_valid  (i_beat_valid),
      .i_beat_data   (i_beat_data),
      .i_beat_err    (i_beat_err),
      .o_valid       (desc_valid),
      .o_data        (desc_data),
      .o_err         (desc_err),
      .o_open_valid  (open_valid),
      .o_open_last   (open_last),
      .o_open_end    (open_end),
      .o_first_valid (first_valid),
      .o_first_pos   (first_pos),
      .o_first_last  (first_last),
      .o_first_end   (first_end),
      .o_second_valid(second_valid),
      .o_second_pos  (second_pos),
      .o_locked      (o_locked),
      .o_evt_hec_err (o_evt_hec_err)
  );

  // Realignment to byte 0
  bl_decap_extract u_extract (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (desc_valid),
      .i_data        (desc_data),
      .i_err         (desc_err),
      .i_open_valid  (open_valid),
      .i_open_last   (open_last),
      .i_open_end    (open_end),
      .i_first_valid (first_valid),
      .i_first_pos   (first_pos),
      .i_first_last  (first_last),
      .i_first_end   (first_end),
      .i_second_valid(second_valid),
      .i_second_pos  (second_pos),
      .o_push_valid  (push_valid),
      .o_push_data   (push_data),
      .o_push_keep   (push_keep),
      .o_push_last   (push_last),
      .o_push_user   (push_user),
      .i_damaged     (damaged)
  );

  // Egress queue
  bl_decap_queue u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (push_valid),
      .i_push_data   (push_data),
      .i_push_keep   (push_keep),
      .i_push_last   (push_last),
      .i_push_user   (push_user),
      .o_damaged     (damaged),
      .o_egr_tvalid  (o_egr_tvalid),
      .o_egr_tdata   (o_egr_tdata),
      .o_egr_tkeep   (o_egr_tkeep),
      .o_egr_tlast   (o_egr_tlast),
      .o_egr_tuser   (o_egr_tuser),
      .o_evt_pkt_out (o_evt_pkt_out),
      .o_evt_pkt_err (o_evt_pkt_err),
      .o_evt_overflow(o_evt_overflow),
      .o_fill        (o_queue_fill)
  );

endmodule

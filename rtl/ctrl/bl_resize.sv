// Resize and membership control of both directions. The requester changes
// this end's transmit container through the three-phase handshake, on
// software's commits and on the automatic shrink's decision, and the
// responder answers the far end's requests from this end's receive state.
module bl_resize
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 8,
    parameter int unsigned MAX_SLOTS = 80
) (
    input  logic                        i_clk,
    input  logic                        i_tx_rst_n,
    input  logic                        i_rx_rst_n,
    // The unit reads a few fields of the shared configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                        i_cfg,
    input  cmd_t                        i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_tx_frame_start,
    input  logic        [    SEQ_W-1:0] i_tx_frame_seq,
    input  logic                        i_rx_frame,
    input  msg_t                        i_rx_req_msg,
    input  logic                        i_rx_req_ok,
    input  msg_t                        i_rx_rsp_msg,
    input  logic                        i_rx_rsp_ok,
    input  logic        [NUM_PATHS-1:0] i_rx_locked,
    input  logic        [NUM_PATHS-1:0] i_rx_in_window,
    input  logic        [NUM_PATHS-1:0] i_rx_members,
    input  par_t                        i_rx_parity,
    input  report_t                     i_rx_report,
    input  logic                        i_rx_report_ok,
    output logic        [SLOTS_Q_W-1:0] o_slots_q,
    output logic signed [  SLOTS_Q_W:0] o_slot_step_q,
    output logic        [  SLOTS_W-1:0] o_slots_target,
    output logic        [MAX_PATHS-1:0] o_mask_old,
    output logic        [MAX_PATHS-1:0] o_mask_new,
    output par_t                        o_par_old,
    output par_t                        o_par_new,
    output logic        [    SEQ_W-1:0] o_switch_seq,
    output logic                        o_switch_armed,
    output msg_t                        o_req_msg,
    output msg_t                        o_rsp_msg,
    output rsz_status_t                 o_status,
    output auto_status_t                o_auto_status
);

  localparam int unsigned TF_W = 16;

  // Transmit frame timing
  logic [ TF_W-1:0] tf;
  logic             tf_valid;
  logic [SEQ_W-1:0] last_seq;
  logic             start_d;
  logic             holding;
  logic [      4:0] lead_next;
  logic [SEQ_W-1:0] s_ahead;

  bl_resize_frame #(
      .TF_W(TF_W)
  ) u_frame (
      .i_clk        (i_clk),
      .i_rst_n      (i_tx_rst_n),
      .i_frame_start(i_tx_frame_start),
      .i_frame_seq  (i_tx_frame_seq),
      .i_timeout    (i_cfg.resize_timeout),
      .i_switch_lead(i_cfg.switch_lead),
      .o_tf         (tf),
      .o_tf_valid   (tf_valid),
      .o_last_seq   (last_seq),
      .o_start_d    (start_d),
      .o_holding    (holding),
      .o_lead_next  (lead_next),
      .o_s_ahead    (s_ahead)
  );

  // Requester
  logic        [MAX_PATHS-1:0] cur_mask;
  logic        [  SLOTS_W-1:0] cur_slots;
  logic        [MAX_PATHS-1:0] mask_old;
  par_t                        par_old;
  logic        [SLOTS_Q_W-1:0] slots_q;
  logic                        auto_open;
  logic        [MAX_PATHS-1:0] open_removed;
  logic                        auto_preempted;
  logic                        auto_take;
  logic                        restart_counts;
  logic                        auto_req;
  logic                        open;
  logic                        due;
  logic                        ev_done;
  logic                        ev_refuse;
  logic                        ev_nack;
  logic                        ev_timeout;
  logic                        ev_preempted;
  logic                        pend;
  auto_preempt_e               pend_kind;
  logic                        pend_sw;
  rsz_result_e                 result;
  logic                        result_pulse;
  logic                        busy;
  logic                        txn_held;

  // Decision
  logic                        dec_due;
  logic                        dec_new_failed;
  logic                        dec_valid;
  logic        [MAX_PATHS-1:0] dec_mask;
  par_t                        dec_par;
  logic        [  SLOTS_W-1:0] dec_slots;
  logic                        dec_par_only;
  logic                        dec_impossible;
  logic                        dec_taken;
  logic                        dec_set_aside;
  logic        [MAX_PATHS-1:0] dec_failed;

  bl_resize_req #(
      .NUM_PATHS(NUM_PATHS),
      .MAX_SLOTS(MAX_SLOTS),
      .TF_W     (TF_W)
  ) u_req (
      .i_clk           (i_clk),
      .i_rst_n         (i_tx_rst_n),
      .i_cfg           (i_cfg),
      .i_cmd           (i_cmd),
      .i_tx_frame_start(i_tx_frame_start),
      .i_tx_frame_seq  (i_tx_frame_seq),
      .i_rx_frame      (i_rx_frame),
      .i_rx_rsp_msg    (i_rx_rsp_msg),
      .i_rx_rsp_ok     (i_rx_rsp_ok),
      .i_tf            (tf),
      .i_tf_valid      (tf_valid),
      .i_last_seq      (last_seq),
      .i_lead_next     (lead_next),
      .i_start_d       (start_d),
      .i_holding       (holding),
      .i_s_ahead       (s_ahead),
      .i_dec_due       (dec_due),
      .i_dec_new_failed(dec_new_failed),
      .i_dec_valid     (dec_valid),
      .i_dec_mask      (dec_mask),
      .i_dec_par       (dec_par),
      .i_dec_slots     (dec_slots),
      .i_dec_par_only  (dec_par_only),
      .i_dec_impossible(dec_impossible),
      .o_cur_mask      (cur_mask),
      .o_cur_slots     (cur_slots),
      .o_auto_open     (auto_open),
      .o_open_removed  (open_removed),
      .o_auto_preempted(auto_preempted),
      .o_auto_take     (auto_take),
      .o_restart       (restart_counts),
      .o_auto          (auto_req),
      .o_open          (open),
      .o_due           (due),
      .o_done          (ev_done),
      .o_refused       (ev_refuse),
      .o_nacked        (ev_nack),
      .o_timeout       (ev_timeout),
      .o_preempted     (ev_preempted),
      .o_pend          (pend),
      .o_pend_kind     (pend_kind),
      .o_pend_sw       (pend_sw),
      .o_slots_q       (slots_q),
      .o_slot_step_q   (o_slot_step_q),
      .o_slots_target  (o_slots_target),
      .o_mask_old      (mask_old),
      .o_mask_new      (o_mask_new),
      .o_par_old       (par_old),
      .o_par_new       (o_par_new),
      .o_switch_seq    (o_switch_seq),
      .o_switch_armed  (o_switch_armed),
      .o_req_msg       (o_req_msg),
      .o_result        (result),
      .o_result_pulse  (result_pulse),
      .o_busy          (busy),
      .o_txn_held      (txn_held)
  );

  // Decision of the automatic shrink
  bl_resize_auto #(
      .NUM_PATHS(NUM_PATHS)
  ) u_auto (
      .i_clk           (i_clk),
      .i_tx_rst_n      (i_tx_rst_n),
      .i_rx_rst_n      (i_rx_rst_n),
      .i_auto_en       (i_cfg.auto_en),
      .i_holdoff       (i_cfg.auto_holdoff),
      .i_slots_per_path(i_cfg.slots_per_path),
      .i_rx_frame      (i_rx_frame),
      .i_rx_report     (i_rx_report),
      .i_rx_report_ok  (i_rx_report_ok),
      .i_members       (mask_old),
      .i_parity        (par_old),
      .i_slots         (cur_slots),
      .i_open          (auto_open),
      .i_open_removed  (open_removed),
      .i_preempted     (auto_preempted),
      .i_take          (auto_take),
      .i_restart       (restart_counts),
      .o_due           (dec_due),
      .o_new_failed    (dec_new_failed),
      .o_valid         (dec_valid),
      .o_mask          (dec_mask),
      .o_parity        (dec_par),
      .o_slots         (dec_slots),
      .o_par_only      (dec_par_only),
      .o_impossible    (dec_impossible),
      .o_taken         (dec_taken),
      .o_set_aside     (dec_set_aside),
      .o_failed        (dec_failed)
  );

  // ---------------------------------------------------------------------
  // Responder
  // ---------------------------------------------------------------------
  logic             far_open;
  logic             far_switch_known;
  logic [SEQ_W-1:0] far_switch_seq;

  bl_resize_rsp #(
      .NUM_PATHS(NUM_PATHS),
      .MAX_SLOTS(MAX_SLOTS)
  ) u_rsp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rx_rst_n),
      .i_timeout     (i_cfg.resize_timeout),
      .i_rx_frame    (i_rx_frame),
      .i_req_msg     (i_rx_req_msg),
      .i_req_ok      (i_rx_req_ok),
      .i_locked      (i_rx_locked),
      .i_in_window   (i_rx_in_window),
      .i_expected    (i_cfg.rx_path_enable[NUM_PATHS-1:0]),
      .i_members     (i_rx_members),
      .i_parity      (i_rx_parity),
      .o_rsp_msg     (o_rsp_msg),
      .o_open        (far_open),
      .o_switch_known(far_switch_known),
      .o_switch_seq  (far_switch_seq)
  );

  // ---------------------------------------------------------------------
  // Status of the automatic shrink
  // ---------------------------------------------------------------------
  bl_resize_status u_status (
      .i_clk          (i_clk),
      .i_rst_n        (i_tx_rst_n),
      .i_auto         (auto_req),
      .i_open         (open),
      .i_due          (due),
      .i_done         (ev_done),
      .i_refused      (ev_refuse),
      .i_nacked       (ev_nack),
      .i_timeout      (ev_timeout),
      .i_preempted    (ev_preempted),
      .i_take         (auto_take),
      .i_members      (cur_mask),
      .i_target_mask  (dec_mask),
      .i_target_slots (dec_slots),
      .i_par_only     (dec_par_only),
      .i_impossible   (dec_impossible),
      .i_pend         (pend),
      .i_pend_kind    (pend_kind),
      .i_pend_sw      (pend_sw),
      .i_report_taken (dec_taken),
      .i_set_aside    (dec_set_aside),
      .i_rx_frame     (i_rx_frame),
      .i_rx_report    (i_rx_report),
      .i_rx_report_ok (i_rx_report_ok),
      .o_auto_status  (o_auto_status)
  );


  // ---------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------
  assign o_slots_q  = slots_q;
  assign o_mask_old = mask_old;
  assign o_par_old  = par_old;

  always_comb begin
    o_status              = '0;
    o_status.result       = result;
    o_status.result_pulse = result_pulse;
    o_status.auto_req     = auto_req;
    o_status.busy         = busy;
    o_status.far_busy     = far_open;
    o_status.txn_held     = txn_held;
    o_status.slots_now    = slots_q;
    o_status.tx_members   = mask_old;
    o_status.tx_parity    = par_old;
  end

`ifndef SYNTHESIS
  logic unused_far;
  assign unused_far = far_switch_known ^ ^far_switch_seq ^ ^dec_failed;
`endif

endmodule

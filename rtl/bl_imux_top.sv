// Bolan-IMUX: flexible-rate container mapper and multipath inverse multiplexer.
// The transmit half paces the ingress client into a slot container, maps it with
// Cm justification and stripes it over the member paths. The receive half aligns
// and deskews the paths, merges them, demaps the container at the recovered rate
// and rebuilds the packets. bl_tod stamps the time frames of both directions and
// gives out the time-of-day samples. bl_csr_pm owns the registers and both
// datapath resets.
module bl_imux_top
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS    = 8,
    parameter int unsigned MAX_SLOTS    = 80,
    parameter int unsigned FRAME_WORDS  = 512,
    parameter int unsigned DESKEW_WORDS = 4096
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // ingress client
    input  logic                                  i_ing_tvalid,
    output logic                                  o_ing_tready,
    input  logic [      BEAT_W-1:0]               i_ing_tdata,
    input  logic [      KEEP_W-1:0]               i_ing_tkeep,
    input  logic                                  i_ing_tlast,
    // egress client
    output logic                                  o_egr_tvalid,
    output logic [      BEAT_W-1:0]               o_egr_tdata,
    output logic [      KEEP_W-1:0]               o_egr_tkeep,
    output logic                                  o_egr_tlast,
    output logic                                  o_egr_tuser,
    // line transmit
    output logic [   NUM_PATHS-1:0]               o_tx_valid,
    input  logic [   NUM_PATHS-1:0]               i_tx_ready,
    output logic [   NUM_PATHS-1:0][ENTITY_W-1:0] o_tx_data,
    // line receive
    input  logic [   NUM_PATHS-1:0]               i_rx_valid,
    input  logic [   NUM_PATHS-1:0][ENTITY_W-1:0] i_rx_data,
    // APB4
    input  logic                                  i_psel,
    input  logic                                  i_penable,
    input  logic                                  i_pwrite,
    input  logic [            11:0]               i_paddr,
    input  logic [            31:0]               i_pwdata,
    input  logic [             3:0]               i_pstrb,
    input  logic [             2:0]               i_pprot,
    output logic [            31:0]               o_prdata,
    output logic                                  o_pready,
    output logic                                  o_pslverr,
    output logic                                  o_irq,
    // time of day
    input  logic [       TOD_W-1:0]               i_tod,
    input  logic                                  i_tod_step,
    output logic                                  o_tod_valid,
    output logic [TOD_OFFSET_W-1:0]               o_tod_offset,
    output logic [ TOD_DELAY_W-1:0]               o_tod_delay,
    output logic [       TOD_W-1:0]               o_tod_time,
    output logic [  PATH_IDX_W-1:0]               o_tod_path,
    output logic [             1:0]               o_tod_flags
);

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);

  // Control plane
  cfg_t                                           cfg;
  cmd_t                                           cmd;
  logic                                           tx_rst_n;
  logic                                           rx_rst_n;
  tx_evt_t                                        tx_evt;
  rx_evt_t                                        rx_evt;
  rx_status_t                                     rx_status;
  rsz_status_t                                    rsz_status;
  auto_status_t                                   auto_status;
  report_t                                        own_report;
  report_t                                        far_report;
  logic                                           far_report_ok;
  logic                                           report_sample;
  logic         [    MAX_PATHS-1:0][  SKEW_W-1:0] skew_words;

  // Time of day
  tod_cfg_t                                       tod_cfg;
  tod_sample_t                                    tod_sample;
  logic                                           tod_sample_valid;
  tod_status_t                                    tod_status;
  tod_evt_t                                       tod_evt;
  logic         [        SEQ_W-1:0]               turn_seq;
  logic         [    NUM_PATHS-1:0]               tod_sending;
  logic         [         TD_W-1:0]               tx_td;
  logic                                           tm_valid;
  logic         [   PATH_IDX_W-1:0]               tm_path;
  logic                                           tod_depart;
  logic         [    NUM_PATHS-1:0]               tod_arrival;
  logic         [        SEQ_W-1:0]               far_seq;
  logic         [         TD_W-1:0]               far_td;

  // Transmit datapath
  logic                                           cont_valid;
  logic         [       BEAT_W-1:0]               cont_data;
  logic         [        NCO_W-1:0]               nco_phase;
  logic         [    SLOTS_Q_W-1:0]               slots_q;
  logic signed  [      SLOTS_Q_W:0]               slot_step_q;
  logic         [      SLOTS_W-1:0]               slots_target;
  logic         [    MAX_PATHS-1:0]               mask_old;
  logic         [    MAX_PATHS-1:0]               mask_new;
  par_t                                           par_old;
  par_t                                           par_new;
  logic         [        SEQ_W-1:0]               switch_seq;
  logic                                           switch_armed;
  jc_t                                            jc_next;
  logic                                           map_jc_load;
  jc_t                                            map_jc;
  logic                                           row_valid;
  logic                                           row_ready;
  logic                                           row_first;
  logic         [    NUM_PATHS-1:0][ENTITY_W-1:0] row_data;
  logic         [             15:0]               gmp_fill;
  logic                                           tx_frame_start;
  logic         [        SEQ_W-1:0]               tx_frame_seq;
  msg_t                                           req_msg;
  msg_t                                           rsp_msg;
  logic                                           evt_pkt_in;
  logic                                           evt_pkt_drop;
  logic                                           evt_gmp_overflow;
  logic                                           evt_gmp_underflow;
  logic         [    NUM_PATHS-1:0]               evt_frame_tx;
  logic         [    NUM_PATHS-1:0]               evt_tx_underrun;
  logic         [    NUM_PATHS-1:0]               evt_tx_stuck;

  // Receive datapath
  logic         [    NUM_PATHS-1:0]               wr_valid;
  logic         [    NUM_PATHS-1:0][ENTITY_W-1:0] wr_data;
  logic         [    NUM_PATHS-1:0][   SEQ_W-1:0] wr_seq;
  logic         [    NUM_PATHS-1:0][  WORD_W-1:0] wr_word;
  logic         [    NUM_PATHS-1:0]               wr_gap;
  logic         [    NUM_PATHS-1:0]               wr_confirm;
  logic         [    NUM_PATHS-1:0]               path_locked;
  logic         [    NUM_PATHS-1:0]               path_id_ok;
  logic         [    NUM_PATHS-1:0]               evt_frame_rx;
  logic         [    NUM_PATHS-1:0]               evt_align_err;
  logic         [    NUM_PATHS-1:0]               evt_id_mismatch;
  logic         [    NUM_PATHS-1:0]               evt_los;
  logic                                           aligned_valid;
  logic         [        SEQ_W-1:0]               aligned_seq;
  logic         [       WORD_W-1:0]               aligned_word;
  logic         [    NUM_PATHS-1:0][ENTITY_W-1:0] aligned_data;
  logic         [    NUM_PATHS-1:0]               aligned_path_valid;
  logic         [    NUM_PATHS-1:0]               last_path_valid_r;
  logic                                           egr_tvalid;
  logic                                           deskew_aligned;
  logic         [    NUM_PATHS-1:0][  SKEW_W-1:0] path_skew;
  logic         [    NUM_PATHS-1:0]               path_in_window;
  logic         [    NUM_PATHS-1:0]               evt_out_of_range;
  logic                                           evt_realign;
  logic         [    NUM_PATHS-1:0]               rx_members;
  par_t                                           rx_parity;
  logic         [    NUM_PATHS-1:0]               evt_rebuilt;
  logic                                           evt_par_mismatch;
  logic                                           evt_par_unrec;
  logic                                           realign_req;
  logic                                           pay_valid;
  logic                                           pay_first;
  logic         [    NUM_PATHS-1:0][ENTITY_W-1:0] pay_data;
  logic         [    NUM_PATHS-1:0]               pay_err;
  jc_t                                            pay_jc;
  logic                                           pay_jc_lost;
  logic         [        SEQ_W-1:0]               pay_jc_seq;
  logic         [              8:0]               egr_fill;
  logic                                           far_frame;
  msg_t                                           far_req_msg;
  logic                                           far_req_ok;
  msg_t                                           far_rsp_msg;
  logic                                           far_rsp_ok;
  logic         [    NUM_PATHS-1:0]               evt_jc_crc_err;
  logic         [    NUM_PATHS-1:0]               evt_id_bad;
  logic                                           evt_jc_lost;
  logic                                           demap_rd_en;
  logic                                           beat_valid;
  logic         [       BEAT_W-1:0]               beat_data;
  logic         [BEAT_ENTITIES-1:0]               beat_err;
  logic         [             15:0]               demap_fill;
  logic                                           demap_frame;
  logic         [         CM_W-1:0]               demap_frame_cm;
  logic                                           demap_frame_lost;
  logic                                           evt_demap_overflow;
  logic                                           evt_demap_underflow;
  logic                                           decap_locked;
  logic                                           evt_pkt_out;
  logic                                           evt_pkt_err;
  logic                                           evt_hec_err;
  logic                                           evt_egress_overflow;

  // Registers, counters and resets
  bl_csr_pm #(
      .NUM_PATHS(NUM_PATHS),
      .MAX_SLOTS(MAX_SLOTS)
  ) u_csr_pm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq),
      .o_cfg        (cfg),
      .o_tod_cfg    (tod_cfg),
      .o_cmd        (cmd),
      .o_tx_rst_n   (tx_rst_n),
      .o_rx_rst_n   (rx_rst_n),
      .i_tx_evt     (tx_evt),
      .i_rx_evt     (rx_evt),
      .i_rx_status  (rx_status),
      .i_rx_jc_seq  (pay_jc_seq),
      .i_egr_fill   (egr_fill),
      .i_rsz_status (rsz_status),
      .i_auto_status(auto_status),
      .i_tx_report  (own_report),
      .i_skew       (skew_words),
      .i_tod_sample (tod_sample),
      .i_tod_status (tod_status),
      .i_tod_evt    (tod_evt)
  );

  // Transmit: pacing and encapsulation
  bl_encap_pace #(
      .MAX_SLOTS(MAX_SLOTS)
  ) u_encap_pace (
      .i_clk         (i_clk),
      .i_rst_n       (tx_rst_n),
      .i_ing_tvalid  (i_ing_tvalid),
      .o_ing_tready  (o_ing_tready),
      .i_ing_tdata   (i_ing_tdata),
      .i_ing_tkeep   (i_ing_tkeep),
      .i_ing_tlast   (i_ing_tlast),
      .i_slots_q     (slots_q),
      .o_cont_valid  (cont_valid),
      .o_cont_data   (cont_data),
      .o_nco_phase   (nco_phase),
      .o_evt_pkt_in  (evt_pkt_in),
      .o_evt_pkt_drop(evt_pkt_drop)
  );

  // Transmit: justification control
  bl_gmp_ctl #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_gmp_ctl (
      .i_clk         (i_clk),
      .i_rst_n       (tx_rst_n),
      .i_cfg         (cfg),
      .i_frame_start (tx_frame_start),
      .i_frame_seq   (tx_frame_seq),
      .i_cont_valid  (cont_valid),
      .i_nco_phase   (nco_phase),
      .i_slots_q     (slots_q),
      .i_slot_step_q (slot_step_q),
      .i_slots_target(slots_target),
      .i_gmp_fill    (gmp_fill),
      .i_mask_old    (mask_old),
      .i_mask_new    (mask_new),
      .i_par_old     (par_old),
      .i_par_new     (par_new),
      .i_switch_seq  (switch_seq),
      .i_switch_armed(switch_armed),
      .o_jc_next     (jc_next)
  );

  // Transmit: sigma-delta mapper
  bl_gmp_map #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_gmp_map (
      .i_clk          (i_clk),
      .i_rst_n        (tx_rst_n),
      .i_cont_valid   (cont_valid),
      .i_cont_data    (cont_data),
      .i_jc_load      (map_jc_load),
      .i_jc           (map_jc),
      .o_row_valid    (row_valid),
      .i_row_ready    (row_ready),
      .o_row_first    (row_first),
      .o_row_data     (row_data),
      .o_gmp_fill     (gmp_fill),
      .o_evt_overflow (evt_gmp_overflow),
      .o_evt_underflow(evt_gmp_underflow)
  );

  // Transmit: member frames and line ports
  bl_stripe #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_stripe (
      .i_clk          (i_clk),
      .i_rst_n        (tx_rst_n),
      .i_cfg          (cfg),
      .i_cmd          (cmd),
      .i_jc_next      (jc_next),
      .o_map_jc_load  (map_jc_load),
      .o_map_jc       (map_jc),
      .i_row_valid    (row_valid),
      .o_row_ready    (row_ready),
      .i_row_first    (row_first),
      .i_row_data     (row_data),
      .i_req_msg      (req_msg),
      .i_rsp_msg      (rsp_msg),
      .i_report       (own_report),
      .o_frame_start  (tx_frame_start),
      .o_report_sample(report_sample),
      .o_frame_seq    (tx_frame_seq),
      .o_turn_seq     (turn_seq),
      .o_tod_sending  (tod_sending),
      .i_td           (tx_td),
      .i_tm_valid     (tm_valid),
      .i_tm_path      (tm_path),
      .o_tod_depart   (tod_depart),
      .o_tx_valid     (o_tx_valid),
      .i_tx_ready     (i_tx_ready),
      .o_tx_data      (o_tx_data),
      .o_evt_frame_tx (evt_frame_tx),
      .o_evt_underrun (evt_tx_underrun),
      .o_evt_stuck    (evt_tx_stuck)
  );

  // Resize and membership handshake, both directions
  bl_resize #(
      .NUM_PATHS(NUM_PATHS),
      .MAX_SLOTS(MAX_SLOTS)
  ) u_resize (
      .i_clk           (i_clk),
      .i_tx_rst_n      (tx_rst_n),
      .i_rx_rst_n      (rx_rst_n),
      .i_cfg           (cfg),
      .i_cmd           (cmd),
      .i_tx_frame_start(tx_frame_start),
      .i_tx_frame_seq  (tx_frame_seq),
      .i_rx_frame      (far_frame),
      .i_rx_req_msg    (far_req_msg),
      .i_rx_req_ok     (far_req_ok),
      .i_rx_rsp_msg    (far_rsp_msg),
      .i_rx_rsp_ok     (far_rsp_ok),
      .i_rx_locked     (path_locked),
      .i_rx_in_window  (path_in_window),
      .i_rx_members    (rx_members),
      .i_rx_parity     (rx_parity),
      .i_rx_report     (far_report),
      .i_rx_report_ok  (far_report_ok),
      .o_slots_q       (slots_q),
      .o_slot_step_q   (slot_step_q),
      .o_slots_target  (slots_target),
      .o_mask_old      (mask_old),
      .o_mask_new      (mask_new),
      .o_par_old       (par_old),
      .o_par_new       (par_new),
      .o_switch_seq    (switch_seq),
      .o_switch_armed  (switch_armed),
      .o_req_msg       (req_msg),
      .o_rsp_msg       (rsp_msg),
      .o_status        (rsz_status),
      .o_auto_status   (auto_status)
  );

  // Receive: per-path alignment
  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_rx_align
    bl_rx_align #(
        .FRAME_WORDS(FRAME_WORDS)
    ) u_rx_align (
        .i_clk            (i_clk),
        .i_rst_n          (rx_rst_n),
        .i_enable         (cfg.rx_path_enable[p]),
        .i_los_cycles     (cfg.los_cycles),
        .i_path_index     (PATH_IDX_W'(p)),
        .i_rx_valid       (i_rx_valid[p]),
        .i_rx_data        (i_rx_data[p]),
        .o_wr_valid       (wr_valid[p]),
        .o_wr_data        (wr_data[p]),
        .o_wr_seq         (wr_seq[p]),
        .o_wr_word        (wr_word[p]),
        .o_wr_gap         (wr_gap[p]),
        .o_wr_confirm     (wr_confirm[p]),
        .o_tod_arrival    (tod_arrival[p]),
        .o_locked         (path_locked[p]),
        .o_id_ok          (path_id_ok[p]),
        .o_los            (),
        .o_evt_frame      (evt_frame_rx[p]),
        .o_evt_align_err  (evt_align_err[p]),
        .o_evt_id_mismatch(evt_id_mismatch[p]),
        .o_evt_los        (evt_los[p])
    );
  end

  // Receive: differential delay removal
  bl_deskew #(
      .NUM_PATHS   (NUM_PATHS),
      .FRAME_WORDS (FRAME_WORDS),
      .DESKEW_WORDS(DESKEW_WORDS)
  ) u_deskew (
      .i_clk           (i_clk),
      .i_rst_n         (rx_rst_n),
      .i_cfg           (cfg),
      .i_cmd           (cmd),
      .i_wr_valid      (wr_valid),
      .i_wr_data       (wr_data),
      .i_wr_seq        (wr_seq),
      .i_wr_word       (wr_word),
      .i_wr_gap        (wr_gap),
      .i_wr_confirm    (wr_confirm),
      .i_locked        (path_locked),
      .i_id_ok         (path_id_ok),
      .i_members       (rx_members),
      .i_parity        (rx_parity),
      .i_realign_req   (realign_req),
      .o_row_valid     (aligned_valid),
      .o_row_seq       (aligned_seq),
      .o_row_word      (aligned_word),
      .o_row_data      (aligned_data),
      .o_row_path_valid(aligned_path_valid),
      .o_aligned       (deskew_aligned),
      .o_skew          (path_skew),
      .o_in_window     (path_in_window),
      .o_evt_oor       (evt_out_of_range),
      .o_evt_realign   (evt_realign)
  );

  // Receive: merge, overhead and JC vote
  bl_reasm #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_reasm (
      .i_clk             (i_clk),
      .i_rst_n           (rx_rst_n),
      .i_row_valid       (aligned_valid),
      .i_row_seq         (aligned_seq),
      .i_row_word        (aligned_word),
      .i_row_data        (aligned_data),
      .i_row_path_valid  (aligned_path_valid),
      .i_aligned         (deskew_aligned),
      .i_report_sample   (report_sample),
      .o_pay_valid       (pay_valid),
      .o_pay_first       (pay_first),
      .o_pay_seq         (),
      .o_pay_data        (pay_data),
      .o_pay_err         (pay_err),
      .o_pay_jc          (pay_jc),
      .o_pay_jc_lost     (pay_jc_lost),
      .o_pay_jc_seq      (pay_jc_seq),
      .o_members         (rx_members),
      .o_parity          (rx_parity),
      .o_realign_req     (realign_req),
      .o_far_frame       (far_frame),
      .o_far_seq         (far_seq),
      .o_far_td          (far_td),
      .o_far_req_msg     (far_req_msg),
      .o_far_req_ok      (far_req_ok),
      .o_far_rsp_msg     (far_rsp_msg),
      .o_far_rsp_ok      (far_rsp_ok),
      .o_own_report      (own_report),
      .o_far_report      (far_report),
      .o_far_report_ok   (far_report_ok),
      .o_evt_jc_crc_err  (evt_jc_crc_err),
      .o_evt_id_bad      (evt_id_bad),
      .o_evt_jc_lost     (evt_jc_lost),
      .o_evt_rebuilt     (evt_rebuilt),
      .o_evt_par_mismatch(evt_par_mismatch),
      .o_evt_par_unrec   (evt_par_unrec)
  );

  // Receive: demapper and demap FIFO
  bl_gmp_demap #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) u_gmp_demap (
      .i_clk          (i_clk),
      .i_rst_n        (rx_rst_n),
      .i_pay_valid    (pay_valid),
      .i_pay_first    (pay_first),
      .i_pay_data     (pay_data),
      .i_pay_err      (pay_err),
      .i_pay_jc       (pay_jc),
      .i_pay_jc_lost  (pay_jc_lost),
      .i_rd_en        (demap_rd_en),
      .o_beat_valid   (beat_valid),
      .o_beat_data    (beat_data),
      .o_beat_err     (beat_err),
      .o_fill         (demap_fill),
      .o_frame        (demap_frame),
      .o_frame_cm     (demap_frame_cm),
      .o_frame_lost   (demap_frame_lost),
      .o_evt_overflow (evt_demap_overflow),
      .o_evt_underflow(evt_demap_underflow)
  );

  // Receive: container rate recovery
  bl_rate_rec #(
      .FRAME_WORDS(FRAME_WORDS)
  ) u_rate_rec (
      .i_clk       (i_clk),
      .i_rst_n     (rx_rst_n),
      .i_cfg       (cfg),
      .i_frame     (demap_frame),
      .i_frame_cm  (demap_frame_cm),
      .i_frame_lost(demap_frame_lost),
      .i_fill      (demap_fill),
      .o_rd_en     (demap_rd_en)
  );

  // Receive: packet delineation and egress
  bl_decap u_decap (
      .i_clk         (i_clk),
      .i_rst_n       (rx_rst_n),
      .i_beat_valid  (beat_valid),
      .i_beat_data   (beat_data),
      .i_beat_err    (beat_err),
      .o_egr_tvalid  (egr_tvalid),
      .o_egr_tdata   (o_egr_tdata),
      .o_egr_tkeep   (o_egr_tkeep),
      .o_egr_tlast   (o_egr_tlast),
      .o_egr_tuser   (o_egr_tuser),
      .o_locked      (decap_locked),
      .o_evt_pkt_out (evt_pkt_out),
      .o_evt_pkt_err (evt_pkt_err),
      .o_evt_hec_err (evt_hec_err),
      .o_evt_overflow(evt_egress_overflow),
      .o_queue_fill  (egr_fill)
  );

  // Time-of-day transfer
  bl_tod #(
      .NUM_PATHS(NUM_PATHS)
  ) u_tod (
      .i_clk            (i_clk),
      .i_tx_rst_n       (tx_rst_n),
      .i_rx_rst_n       (rx_rst_n),
      .i_tod            (tod_t'(i_tod)),
      .i_tod_step       (i_tod_step),
      .i_cfg            (tod_cfg),
      .i_seq_preset_load(cmd.seq_preset_load),
      .i_turn           (report_sample),
      .i_turn_seq       (turn_seq),
      .i_sending        (tod_sending),
      .i_own_report     (own_report),
      .o_tm_valid       (tm_valid),
      .o_tm_path        (tm_path),
      .o_td             (tx_td),
      .i_depart         (tod_depart),
      .i_arrival        (tod_arrival),
      .i_arrival_seq    (wr_seq),
      .i_locked         (path_locked),
      .i_id_mismatch    (evt_id_mismatch),
      .i_aligned        (deskew_aligned),
      .i_realign        (evt_realign),
      .i_far_frame      (far_frame),
      .i_far_seq        (far_seq),
      .i_far_td         (far_td),
      .i_far_report     (far_report),
      .i_far_report_ok  (far_report_ok),
      .o_sample_valid   (tod_sample_valid),
      .o_sample         (tod_sample),
      .o_status         (tod_status),
      .o_evt            (tod_evt)
  );

  assign o_tod_offset = tod_sample.offset;
  assign o_tod_delay  = tod_sample.delay;
  assign o_tod_time   = tod_sample.time_ref;
  assign o_tod_path   = tod_sample.path;
  assign o_tod_flags  = {tod_sample.reused, tod_sample.ovr};

  // The egress valid drops in the first cycle of a receive reset, before the
  // delineation's own output register has been cleared.
  assign o_egr_tvalid = egr_tvalid & rx_rst_n;

  // The sample valid likewise, since the receive reset reaches the time
  // unit's output register a cycle after the reset pin
  assign o_tod_valid  = tod_sample_valid & rx_rst_n;

  // Path validity of the last aligned row, for the status register
  always_ff @(posedge i_clk) begin
    if (!rx_rst_n) last_path_valid_r <= '0;
    else if (aligned_valid) last_path_valid_r <= aligned_path_valid;
  end

  // Event and status collection, padded to MAX_PATHS
  always_comb begin
    tx_evt                              = '0;
    tx_evt.pkt_in                       = evt_pkt_in;
    tx_evt.pkt_drop                     = evt_pkt_drop;
    tx_evt.gmp_overflow                 = evt_gmp_overflow;
    tx_evt.gmp_underflow                = evt_gmp_underflow;
    tx_evt.frame_tx[NUM_PATHS-1:0]      = evt_frame_tx;
    tx_evt.tx_underrun[NUM_PATHS-1:0]   = evt_tx_underrun;
    tx_evt.tx_stuck[NUM_PATHS-1:0]      = evt_tx_stuck;

    rx_evt                              = '0;
    rx_evt.frame_rx[NUM_PATHS-1:0]      = evt_frame_rx;
    rx_evt.align_err[NUM_PATHS-1:0]     = evt_align_err;
    rx_evt.id_mismatch[NUM_PATHS-1:0]   = evt_id_mismatch | evt_id_bad;
    rx_evt.jc_crc_err[NUM_PATHS-1:0]    = evt_jc_crc_err;
    rx_evt.los[NUM_PATHS-1:0]           = evt_los;
    rx_evt.out_of_range[NUM_PATHS-1:0]  = evt_out_of_range;
    rx_evt.realign                      = evt_realign;
    rx_evt.jc_lost                      = evt_jc_lost;
    rx_evt.demap_overflow               = evt_demap_overflow;
    rx_evt.demap_underflow              = evt_demap_underflow;
    rx_evt.pkt_out                      = evt_pkt_out;
    rx_evt.pkt_err                      = evt_pkt_err;
    rx_evt.hec_err                      = evt_hec_err;
    rx_evt.egress_overflow              = evt_egress_overflow;
    rx_evt.rebuilt[NUM_PATHS-1:0]       = evt_rebuilt;
    rx_evt.par_mismatch                 = evt_par_mismatch;
    rx_evt.par_unrec                    = evt_par_unrec;

    rx_status                           = '0;
    rx_status.locked[NUM_PATHS-1:0]     = path_locked;
    rx_status.path_valid[NUM_PATHS-1:0] = last_path_valid_r;
    rx_status.in_window[NUM_PATHS-1:0]  = path_in_window;
    rx_status.aligned                   = deskew_aligned;
    rx_status.decap_locked              = decap_locked;
    rx_status.rx_members[NUM_PATHS-1:0] = pay_jc.mask[NUM_PATHS-1:0];
    rx_status.rx_parity                 = pay_jc.par;
    rx_status.rx_cm                     = pay_jc.cm;

    skew_words                          = '0;
    for (int p = 0; p < NUM_PATHS; p++) skew_words[p] = path_skew[p];
  end

`ifndef SYNTHESIS
  // A departure strobe follows the line's handshake of a word 0 with TM by exactly the
  // delay that bl_tod applies to i_tod for the departure stamp
  logic [NUM_PATHS-1:0] tm_handshake;

  always_comb begin
    for (int p = 0; p < NUM_PATHS; p++) begin
      tm_handshake[p] = o_tx_valid[p] && i_tx_ready[p] &&
          (o_tx_data[p][OH0_FAS_LSB+:32] == FAS_PATTERN) && o_tx_data[p][OH0_TM_BIT];
    end
  end

  // The transmit reset is a register, random before the first reset. The counter
  // holds the edges since it was last released, saturating, as in the units.
  logic       tx_reset_seen_r;
  logic [3:0] since_tx_reset_r;

  initial tx_reset_seen_r = '0;
  initial since_tx_reset_r = '0;

  always @(posedge i_clk) begin
    if (!tx_rst_n) tx_reset_seen_r <= 1'b1;
    if (!tx_rst_n || !tx_reset_seen_r) since_tx_reset_r <= '0;
    else if (since_tx_reset_r != '1) since_tx_reset_r <= since_tx_reset_r + 1'b1;
  end

  initial begin
    assert (TOD_TX_STAMP_DELAY < 15)
    else $fatal(1, "TOD_TX_STAMP_DELAY beyond the look-back counter");
  end

  a_tod_depart_delay :
  assert property (@(posedge i_clk) disable iff (!tx_rst_n || since_tx_reset_r <= 4'(TOD_TX_STAMP_DELAY))
      tod_depart |-> $past(
      |tm_handshake, TOD_TX_STAMP_DELAY
  ));
`endif

  // Parameter checks
  initial begin
    assert (NUM_PATHS == 1 || NUM_PATHS == 2 || NUM_PATHS == 4 || NUM_PATHS == 8)
    else $fatal(1, "NUM_PATHS must be 1, 2, 4 or 8");
    assert (MAX_SLOTS >= 1 && MAX_SLOTS <= 80)
    else $fatal(1, "MAX_SLOTS must be 1 to 80");
    assert (FRAME_WORDS >= 16 && (FRAME_WORDS & (FRAME_WORDS - 1)) == 0)
    else $fatal(1, "FRAME_WORDS must be a power of two of at least 16");
    assert (DESKEW_WORDS >= FRAME_WORDS && (DESKEW_WORDS & (DESKEW_WORDS - 1)) == 0)
    else $fatal(1, "DESKEW_WORDS must be a power of two no smaller than FRAME_WORDS");
  end

endmodule

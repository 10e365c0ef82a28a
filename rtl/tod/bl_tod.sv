// Time-of-day transfer: the delay line that lines i_tod up with the stamp strobes, and the
// transmit half, the receive half and the arithmetic on their own resets.
module bl_tod
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 8
) (
    input  logic                                    i_clk,
    input  logic                                    i_tx_rst_n,
    input  logic                                    i_rx_rst_n,
    input  tod_t                                    i_tod,
    input  logic                                    i_tod_step,
    input  tod_cfg_t                                i_cfg,
    input  logic                                    i_seq_preset_load,
    input  logic                                    i_turn,
    input  logic        [     SEQ_W-1:0]            i_turn_seq,
    input  logic        [ NUM_PATHS-1:0]            i_sending,
    input  report_t                                 i_own_report,
    output logic                                    o_tm_valid,
    output logic        [PATH_IDX_W-1:0]            o_tm_path,
    output logic        [      TD_W-1:0]            o_td,
    input  logic                                    i_depart,
    input  logic        [ NUM_PATHS-1:0]            i_arrival,
    input  logic        [ NUM_PATHS-1:0][SEQ_W-1:0] i_arrival_seq,
    input  logic        [ NUM_PATHS-1:0]            i_locked,
    input  logic        [ NUM_PATHS-1:0]            i_id_mismatch,
    input  logic                                    i_aligned,
    input  logic                                    i_realign,
    input  logic                                    i_far_frame,
    input  logic        [     SEQ_W-1:0]            i_far_seq,
    input  logic        [      TD_W-1:0]            i_far_td,
    input  report_t                                 i_far_report,
    input  logic                                    i_far_report_ok,
    output logic                                    o_sample_valid,
    output tod_sample_t                             o_sample,
    output tod_status_t                             o_status,
    output tod_evt_t                                o_evt
);

  localparam int unsigned DELAY = (TOD_TX_STAMP_DELAY > TOD_RX_STAMP_DELAY) ?
      TOD_TX_STAMP_DELAY : TOD_RX_STAMP_DELAY;

  // Delay line of the time, one tap per stamp
  tod_t [DELAY:1] tod_r;

  always_ff @(posedge i_clk) begin
    tod_r <= {tod_r[DELAY-1:1], i_tod};
  end

  // The step is delayed on the reset of the half that reads it. A soft reset of one direction
  // must not lose a step that the other half has yet to see.
  logic [TOD_TX_STAMP_DELAY:1] step_tx_r;
  logic [TOD_RX_STAMP_DELAY:1] step_rx_r;

  always_ff @(posedge i_clk) begin
    if (!i_tx_rst_n) step_tx_r <= '0;
    else step_tx_r <= TOD_TX_STAMP_DELAY'({step_tx_r, i_tod_step});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rx_rst_n) step_rx_r <= '0;
    else step_rx_r <= TOD_RX_STAMP_DELAY'({step_rx_r, i_tod_step});
  end

  // Between the halves
  logic        [      MAX_PATHS-1:0] far_rdef;
  tod_meas_t                         meas;
  logic        [TOD_RECORD_BITS-1:0] record_index;
  logic                              record_taken;
  logic        [     PATH_IDX_W-1:0] record_path;
  logic                              record_stepped;
  logic        [          SEQ_W-1:0] latest_seq;
  logic                              started;
  logic                              start_meas;
  logic                              start_sample;
  tod_t                              later;
  tod_t                              earlier;
  logic signed [     TOD_MEAS_W-1:0] fwd;
  logic signed [     TOD_MEAS_W-1:0] rev;
  logic        [     PATH_IDX_W-1:0] asym_path;
  logic                              busy;
  logic                              done;
  logic signed [     TOD_MEAS_W-1:0] meas_m;
  logic                              meas_ovr;
  logic signed [   TOD_OFFSET_W-1:0] offset;
  logic signed [     TOD_MEAS_W-1:0] delay;

  bl_tod_tx #(
      .NUM_PATHS(NUM_PATHS)
  ) u_tx (
      .i_clk            (i_clk),
      .i_rst_n          (i_tx_rst_n),
      .i_tod_en         (i_cfg.tod_en),
      .i_tod_path       (i_cfg.tod_path),
      .i_seq_preset_load(i_seq_preset_load),
      .i_turn           (i_turn),
      .i_turn_seq       (i_turn_seq),
      .i_sending        (i_sending),
      .i_own_report     (i_own_report),
      .i_far_rdef       (far_rdef),
      .i_depart         (i_depart),
      .i_tod            (tod_r[TOD_TX_STAMP_DELAY]),
      .i_step           (step_tx_r[TOD_TX_STAMP_DELAY]),
      .i_step_now       (i_tod_step),
      .i_meas           (meas),
      .o_tm_valid       (o_tm_valid),
      .o_tm_path        (o_tm_path),
      .o_td             (o_td),
      .i_record_index   (record_index),
      .o_record_taken   (record_taken),
      .o_record_path    (record_path),
      .o_record_stepped (record_stepped),
      .o_latest_seq     (latest_seq),
      .o_started        (started),
      .o_path           (o_status.tx_path),
      .o_path_valid     (o_status.tx_path_valid)
  );

  bl_tod_rx #(
      .NUM_PATHS(NUM_PATHS)
  ) u_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rx_rst_n),
      .i_tod_en        (i_cfg.tod_en),
      .i_tod           (tod_r[TOD_RX_STAMP_DELAY]),
      .i_step          (step_rx_r[TOD_RX_STAMP_DELAY]),
      .i_step_now      (i_tod_step),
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
      .o_far_rdef      (far_rdef),
      .o_record_index  (record_index),
      .i_record_taken  (record_taken),
      .i_record_path   (record_path),
      .i_record_stepped(record_stepped),
      .i_latest_seq    (latest_seq),
      .i_started       (started),
      .o_start_meas    (start_meas),
      .o_start_sample  (start_sample),
      .o_later         (later),
      .o_earlier       (earlier),
      .o_fwd           (fwd),
      .o_rev           (rev),
      .o_asym_path     (asym_path),
      .i_busy          (busy),
      .i_done          (done),
      .i_meas          (meas_m),
      .i_ovr           (meas_ovr),
      .i_offset        (offset),
      .i_delay         (delay),
      .o_meas          (meas),
      .o_sample_valid  (o_sample_valid),
      .o_sample        (o_sample),
      .o_path          (o_status.rx_path),
      .o_path_valid    (o_status.rx_path_valid),
      .o_meas_valid    (o_status.meas_valid),
      .o_far_on        (o_status.far_on),
      .o_sample_seen   (o_status.sample_valid),
      .o_evt           (o_evt)
  );

  bl_tod_arith u_arith (
      .i_clk         (i_clk),
      .i_rst_n       (i_rx_rst_n),
      .i_start_meas  (start_meas),
      .i_start_sample(start_sample),
      .i_later       (later),
      .i_earlier     (earlier),
      .i_fwd         (fwd),
      .i_rev         (rev),
      .i_asym        (i_cfg.tod_asym[asym_path]),
      .o_busy        (busy),
      .o_done        (done),
      .o_meas        (meas_m),
      .o_ovr         (meas_ovr),
      .o_offset      (offset),
      .o_delay       (delay)
  );

endmodule

// Register block of Bolan-IMUX. The APB front end decodes each access and serves the read
// data from flops, and this module holds what it reads and writes. Software writes a shadow
// configuration that a commit copies to the active set at one edge, and a completed automatic
// shrink writes its target into both sets. The block also keeps the event counters, the sticky
// bits behind the level interrupt and the two datapath resets, made from the reset pin and the
// soft reset bits. The configuration sets sit in two submodules, one for the eleven older
// registers and one for time of day.
module bl_csr_pm
  import bl_pkg::*;
#(
    parameter  int unsigned NUM_PATHS  = 8,
    parameter  int unsigned MAX_SLOTS  = 80,
    localparam int unsigned EGR_FILL_W = 9
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    // APB4
    input  logic                                     i_psel,
    input  logic                                     i_penable,
    input  logic                                     i_pwrite,
    input  logic        [          11:0]             i_paddr,
    input  logic        [          31:0]             i_pwdata,
    input  logic        [           3:0]             i_pstrb,
    input  logic        [           2:0]             i_pprot,
    output logic        [          31:0]             o_prdata,
    output logic                                     o_pready,
    output logic                                     o_pslverr,
    output logic                                     o_irq,
    // configuration, commands and resets
    output cfg_t                                     o_cfg,
    output tod_cfg_t                                 o_tod_cfg,
    output cmd_t                                     o_cmd,
    output logic                                     o_tx_rst_n,
    output logic                                     o_rx_rst_n,
    // events and status
    input  tx_evt_t                                  i_tx_evt,
    input  rx_evt_t                                  i_rx_evt,
    input  rx_status_t                               i_rx_status,
    input  logic        [     SEQ_W-1:0]             i_rx_jc_seq,
    input  logic        [EGR_FILL_W-1:0]             i_egr_fill,
    input  rsz_status_t                              i_rsz_status,
    input  auto_status_t                             i_auto_status,
    input  report_t                                  i_tx_report,
    input  logic        [ MAX_PATHS-1:0][SKEW_W-1:0] i_skew,
    input  tod_sample_t                              i_tod_sample,
    input  tod_status_t                              i_tod_status,
    input  tod_evt_t                                 i_tod_evt
);

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam logic [MAX_PATHS-1:0] PATH_MASK = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // CTRL and CMD bits
  localparam int unsigned CTRL_TX_SRST = 0;
  localparam int unsigned CTRL_RX_SRST = 1;
  localparam int unsigned CTRL_W = 2;
  localparam int unsigned CMD_COMMIT = 0;
  localparam int unsigned CMD_SEQ_LOAD = 1;
  localparam int unsigned CMD_REALIGN = 2;
  localparam int unsigned CMD_CNT_CLEAR = 3;
  localparam int unsigned CMD_W = 4;

  // Configuration registers: 0 to 10 in bl_csr_pm_cfg, time of day 11 to 19 in bl_csr_pm_tod
  localparam int unsigned CFG_REGS = 20;
  localparam int unsigned CFG_INDEX_W = 5;

  // Block sticky bits
  localparam int unsigned IRQ_PKT_DROP = 0;
  localparam int unsigned IRQ_GMP_OVF = 1;
  localparam int unsigned IRQ_GMP_UNF = 2;
  localparam int unsigned IRQ_DEMAP_OVF = 3;
  localparam int unsigned IRQ_DEMAP_UNF = 4;
  localparam int unsigned IRQ_EGR_OVF = 5;
  localparam int unsigned IRQ_PKT_ERR = 6;
  localparam int unsigned IRQ_HEC_ERR = 7;
  localparam int unsigned IRQ_JC_LOST = 8;
  localparam int unsigned IRQ_REALIGN = 9;
  localparam int unsigned IRQ_ALIGN_LOST = 10;
  localparam int unsigned IRQ_ALIGN_DONE = 11;
  localparam int unsigned IRQ_DECAP_LOST = 12;
  localparam int unsigned IRQ_RSZ_DONE = 13;
  localparam int unsigned IRQ_RSZ_REFUSED = 14;
  localparam int unsigned IRQ_RSZ_NACKED = 15;
  localparam int unsigned IRQ_RSZ_TIMEOUT = 16;
  localparam int unsigned IRQ_PAR_MISMATCH = 17;
  localparam int unsigned IRQ_PAR_UNREC = 18;
  localparam int unsigned IRQ_AUTO_DONE = 19;
  localparam int unsigned IRQ_AUTO_FAIL = 20;
  localparam int unsigned IRQ_AUTO_ALL_FAILED = 21;
  localparam int unsigned IRQ_RSZ_PREEMPTED = 22;
  localparam int unsigned IRQ_TOD_SAMPLE = 23;
  localparam int unsigned IRQ_TOD_DROP = 24;
  localparam int unsigned IRQ_BITS = 25;

  // Per-path sticky groups of eight paths each, four causes in the first two and one in the last
  localparam int unsigned PATH_GROUPS = 3;
  localparam logic [PATH_GROUPS-1:0][DATA_W-1:0] PATH_IRQ_MASK = {
    DATA_W'(PATH_MASK), {4{PATH_MASK}}, {4{PATH_MASK}}
  };

  // Block counters, in address order
  localparam int unsigned CNT_PKT_IN = 0;
  localparam int unsigned CNT_PKT_OUT = 1;
  localparam int unsigned CNT_PKT_DROP = 2;
  localparam int unsigned CNT_PKT_ERR = 3;
  localparam int unsigned CNT_HEC_ERR = 4;
  localparam int unsigned CNT_JC_LOST = 5;
  localparam int unsigned CNT_GMP_OVF = 6;
  localparam int unsigned CNT_GMP_UNF = 7;
  localparam int unsigned CNT_DEMAP_OVF = 8;
  localparam int unsigned CNT_DEMAP_UNF = 9;
  localparam int unsigned CNT_EGR_OVF = 10;
  localparam int unsigned CNT_REALIGN = 11;
  localparam int unsigned CNT_RSZ_DONE = 12;
  localparam int unsigned CNT_RSZ_REFUSED = 13;
  localparam int unsigned CNT_RSZ_NACKED = 14;
  localparam int unsigned CNT_RSZ_TIMEOUT = 15;
  localparam int unsigned CNT_PAR_MISMATCH = 16;
  localparam int unsigned CNT_PAR_UNREC = 17;
  localparam int unsigned CNT_AUTO_DONE = 18;
  localparam int unsigned CNT_AUTO_REFUSED = 19;
  localparam int unsigned CNT_AUTO_NACKED = 20;
  localparam int unsigned CNT_AUTO_TIMEOUT = 21;
  localparam int unsigned CNT_AUTO_IMPOSSIBLE = 22;
  localparam int unsigned CNT_RSZ_PREEMPTED = 23;
  localparam int unsigned CNT_TOD_SAMPLES = 24;
  localparam int unsigned CNT_TOD_MSG_DROP = 25;
  localparam int unsigned CNT_TOD_NO_STAMP = 26;
  localparam int unsigned CNT_TOD_STAMP_PATH = 27;
  localparam int unsigned CNT_TOD_FWD_INVALID = 28;
  localparam int unsigned CNT_TOD_FWD_STALE = 29;
  localparam int unsigned CNT_TOD_FWD_MISMATCH = 30;
  localparam int unsigned CNT_TOD_PATH_DIFF = 31;
  localparam int unsigned CNT_TOD_STEP = 32;
  localparam int unsigned BLOCK_CNTS = 33;

  // Path block: skew at word 0, then the counters in address order
  localparam int unsigned PCNT_FRAMES_RX = 0;
  localparam int unsigned PCNT_FRAMES_TX = 1;
  localparam int unsigned PCNT_ALIGN_ERR = 2;
  localparam int unsigned PCNT_ID_MISMATCH = 3;
  localparam int unsigned PCNT_JC_CRC_ERR = 4;
  localparam int unsigned PCNT_LOS = 5;
  localparam int unsigned PCNT_OUT_OF_RANGE = 6;
  localparam int unsigned PCNT_TX_UNDERRUN = 7;
  localparam int unsigned PCNT_TX_STUCK = 8;
  localparam int unsigned PCNT_REBUILT = 9;
  localparam int unsigned PATH_CNTS = 10;

  // Front end
  logic                                             write_access;
  logic [     DATA_W-1:0]                           byte_mask;
  logic [CFG_INDEX_W-1:0]                           cfg_index;
  logic                                             sel_ctrl;
  logic                                             sel_cmd;
  logic                                             sel_shadow;
  logic                                             sel_irq_status;
  logic                                             sel_irq_enable;
  logic [PATH_GROUPS-1:0]                           sel_path_status;
  logic [PATH_GROUPS-1:0]                           sel_path_enable;

  // Registers
  logic [     CTRL_W-1:0]                           ctrl_r;
  logic [     CTRL_W-1:0]                           ctrl_nxt;
  logic [      CMD_W-1:0]                           cmd_bits;
  cmd_t                                             cmd_r;
  logic                                             cnt_clear;
  logic [     DATA_W-1:0]                           shadow_view;
  logic [     DATA_W-1:0]                           active_view;
  logic [     DATA_W-1:0]                           cfg_shadow_view;
  logic [     DATA_W-1:0]                           cfg_active_view;
  logic [     DATA_W-1:0]                           tod_shadow_view;
  logic [     DATA_W-1:0]                           tod_active_view;
  logic                                             tx_rst_n_r;
  logic                                             rx_rst_n_r;
  logic [ EGR_FILL_W-1:0]                           egr_fill_max_r;

  // Sticky bits and interrupt
  logic [   IRQ_BITS-1:0]                           irq_status_r;
  logic [   IRQ_BITS-1:0]                           irq_enable_r;
  logic [   IRQ_BITS-1:0]                           irq_set;
  logic [   IRQ_BITS-1:0]                           irq_clear;
  logic [   IRQ_BITS-1:0]                           irq_status_nxt;
  logic [PATH_GROUPS-1:0][   DATA_W-1:0]            path_status_r;
  logic [PATH_GROUPS-1:0][   DATA_W-1:0]            path_enable_r;
  logic [PATH_GROUPS-1:0][   DATA_W-1:0]            path_set;
  logic [PATH_GROUPS-1:0][   DATA_W-1:0]            path_clear;
  logic [PATH_GROUPS-1:0][   DATA_W-1:0]            path_status_nxt;
  logic [  MAX_PATHS-1:0]                           locked_r;
  logic                                             aligned_r;
  logic                                             decap_locked_r;
  logic [  MAX_PATHS-1:0]                           lock_lost;
  logic                                             rsz_done;
  logic                                             rsz_refused;
  logic                                             rsz_nacked;
  logic                                             rsz_timeout;
  logic                                             auto_fail;

  // Datapath inputs, dropped in the cycle after the reset pin
  logic                                             datapath_stale_r;
  tx_evt_t                                          tx_evt;
  rx_evt_t                                          rx_evt;
  tod_evt_t                                         tod_evt;
  logic [  MAX_PATHS-1:0]                           rx_locked;
  logic                                             rx_aligned;
  logic                                             rx_decap_locked;
  logic                                             rsz_result_pulse;
  logic                                             auto_done;
  logic                                             auto_refused;
  logic                                             auto_nacked;
  logic                                             auto_timeout;
  logic                                             auto_impossible;
  logic                                             auto_set_aside;
  logic                                             auto_preempted;
  logic [ EGR_FILL_W-1:0]                           egr_fill;

  // Counters
  logic [ BLOCK_CNTS-1:0]                           block_evt;
  logic [ BLOCK_CNTS-1:0][    CNT_W-1:0]            block_count;
  logic [  NUM_PATHS-1:0][PATH_CNTS-1:0]            path_evt;
  logic [  NUM_PATHS-1:0][PATH_CNTS-1:0][CNT_W-1:0] path_count;

  // Inputs without use
  logic                                             unused_inputs;
  assign unused_inputs = ^i_pprot;

  // APB front end
  assign shadow_view   = cfg_shadow_view | tod_shadow_view;
  assign active_view   = cfg_active_view | tod_active_view;

  bl_csr_pm_apb #(
      .NUM_PATHS  (NUM_PATHS),
      .MAX_SLOTS  (MAX_SLOTS),
      .CTRL_W     (CTRL_W),
      .CFG_REGS   (CFG_REGS),
      .CFG_INDEX_W(CFG_INDEX_W),
      .IRQ_BITS   (IRQ_BITS),
      .PATH_GROUPS(PATH_GROUPS),
      .BLOCK_CNTS (BLOCK_CNTS),
      .PATH_CNTS  (PATH_CNTS)
  ) u_apb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pstrb          (i_pstrb),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_write          (write_access),
      .o_byte_mask      (byte_mask),
      .o_cfg_index      (cfg_index),
      .o_sel_ctrl       (sel_ctrl),
      .o_sel_cmd        (sel_cmd),
      .o_sel_shadow     (sel_shadow),
      .o_sel_irq_status (sel_irq_status),
      .o_sel_irq_enable (sel_irq_enable),
      .o_sel_path_status(sel_path_status),
      .o_sel_path_enable(sel_path_enable),
      .i_ctrl           (ctrl_r),
      .i_shadow_value   (shadow_view),
      .i_active_value   (active_view),
      .i_irq_status     (irq_status_r),
      .i_irq_enable     (irq_enable_r),
      .i_path_status    (path_status_r),
      .i_path_enable    (path_enable_r),
      .i_block_count    (block_count),
      .i_path_count     (path_count),
      .i_egr_fill_max   (egr_fill_max_r),
      .i_rx_status      (i_rx_status),
      .i_rx_jc_seq      (i_rx_jc_seq),
      .i_rsz_status     (i_rsz_status),
      .i_auto_status    (i_auto_status),
      .i_tx_report      (i_tx_report),
      .i_skew           (i_skew),
      .i_tod_sample     (i_tod_sample),
      .i_tod_status     (i_tod_status)
  );

  // Datapath events after a short reset pulse
  // The datapaths leave reset one cycle after this block, so in the cycle after a cycle with
  // i_rst_n low they still show events and levels from before the pulse. We drop them there,
  // otherwise a one-cycle pulse could leave a counter at 1 or a sticky bit set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) datapath_stale_r <= 1'b1;
    else datapath_stale_r <= 1'b0;
  end

  assign tx_evt           = datapath_stale_r ? '0 : i_tx_evt;
  assign rx_evt           = datapath_stale_r ? '0 : i_rx_evt;
  assign tod_evt          = datapath_stale_r ? '0 : i_tod_evt;
  assign rx_locked        = datapath_stale_r ? '0 : i_rx_status.locked;
  assign rx_aligned       = i_rx_status.aligned && !datapath_stale_r;
  assign rx_decap_locked  = i_rx_status.decap_locked && !datapath_stale_r;
  assign rsz_result_pulse = i_rsz_status.result_pulse && !datapath_stale_r;
  assign auto_done        = i_auto_status.evt_done && !datapath_stale_r;
  assign auto_refused     = i_auto_status.evt_refused && !datapath_stale_r;
  assign auto_nacked      = i_auto_status.evt_nacked && !datapath_stale_r;
  assign auto_timeout     = i_auto_status.evt_timeout && !datapath_stale_r;
  assign auto_impossible  = i_auto_status.evt_impossible && !datapath_stale_r;
  assign auto_set_aside   = i_auto_status.evt_set_aside && !datapath_stale_r;
  assign auto_preempted   = i_auto_status.evt_preempted && !datapath_stale_r;
  assign egr_fill         = datapath_stale_r ? '0 : i_egr_fill;

  // Control and commands
  assign cmd_bits  = (write_access && sel_cmd && i_pstrb[0]) ? i_pwdata[CMD_W-1:0] : '0;
  assign cnt_clear = cmd_bits[CMD_CNT_CLEAR];

  // Egress queue high-water mark, cleared with the counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) egr_fill_max_r <= '0;
    else if (cnt_clear || egr_fill > egr_fill_max_r) egr_fill_max_r <= egr_fill;
  end

  always_comb begin
    ctrl_nxt = ctrl_r;
    if (write_access && sel_ctrl && i_pstrb[0]) ctrl_nxt = i_pwdata[CTRL_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '0;
      cmd_r  <= '0;
    end else begin
      ctrl_r                <= ctrl_nxt;
      cmd_r.commit          <= cmd_bits[CMD_COMMIT];
      cmd_r.seq_preset_load <= cmd_bits[CMD_SEQ_LOAD];
      cmd_r.realign         <= cmd_bits[CMD_REALIGN];
    end
  end

  // Datapath resets
  // Each follows the reset pin or its CTRL bit one cycle later, and a soft reset bit is
  // taken from its next value so the datapath enters reset in the cycle after the write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_rst_n_r <= 1'b0;
      rx_rst_n_r <= 1'b0;
    end else begin
      tx_rst_n_r <= !ctrl_nxt[CTRL_TX_SRST];
      rx_rst_n_r <= !ctrl_nxt[CTRL_RX_SRST];
    end
  end

  assign o_tx_rst_n   = tx_rst_n_r;
  assign o_rx_rst_n   = rx_rst_n_r;

  // Shadow and active configuration
  bl_csr_pm_cfg #(
      .NUM_PATHS  (NUM_PATHS),
      .CFG_INDEX_W(CFG_INDEX_W)
  ) u_cfg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (write_access),
      .i_sel_shadow  (sel_shadow),
      .i_index       (cfg_index),
      .i_byte_mask   (byte_mask),
      .i_wdata       (i_pwdata),
      .i_commit      (cmd_bits[CMD_COMMIT]),
      .i_auto_done   (auto_done),
      .i_auto_slots  (i_auto_status.slots),
      .i_auto_members(i_rsz_status.tx_members),
      .i_auto_parity (i_rsz_status.tx_parity),
      .o_shadow_value(cfg_shadow_view),
      .o_active_value(cfg_active_view),
      .o_cfg         (o_cfg)
  );

  assign o_cmd = cmd_r;

  // Time-of-day configuration
  bl_csr_pm_tod #(
      .NUM_PATHS  (NUM_PATHS),
      .CFG_INDEX_W(CFG_INDEX_W)
  ) u_tod (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (write_access && sel_shadow),
      .i_index       (cfg_index),
      .i_byte_mask   (byte_mask),
      .i_wdata       (i_pwdata),
      .i_commit      (cmd_bits[CMD_COMMIT]),
      .o_shadow_value(tod_shadow_view),
      .o_active_value(tod_active_view),
      .o_cfg         (o_tod_cfg)
  );

  // Sticky events
  assign lock_lost   = locked_r & ~rx_locked;
  assign rsz_done    = rsz_result_pulse && i_rsz_status.result == RSZ_DONE;
  assign rsz_refused = rsz_result_pulse && i_rsz_status.result == RSZ_REFUSED;
  assign rsz_nacked  = rsz_result_pulse && i_rsz_status.result == RSZ_NACKED;
  assign rsz_timeout = rsz_result_pulse && i_rsz_status.result == RSZ_TIMEOUT;
  assign auto_fail   = auto_refused || auto_nacked || auto_timeout || auto_impossible;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_PKT_DROP] = tx_evt.pkt_drop;
    irq_set[IRQ_GMP_OVF] = tx_evt.gmp_overflow;
    irq_set[IRQ_GMP_UNF] = tx_evt.gmp_underflow;
    irq_set[IRQ_DEMAP_OVF] = rx_evt.demap_overflow;
    irq_set[IRQ_DEMAP_UNF] = rx_evt.demap_underflow;
    irq_set[IRQ_EGR_OVF] = rx_evt.egress_overflow;
    irq_set[IRQ_PKT_ERR] = rx_evt.pkt_err;
    irq_set[IRQ_HEC_ERR] = rx_evt.hec_err;
    irq_set[IRQ_JC_LOST] = rx_evt.jc_lost;
    irq_set[IRQ_REALIGN] = rx_evt.realign;
    irq_set[IRQ_ALIGN_LOST] = aligned_r && !rx_aligned;
    irq_set[IRQ_ALIGN_DONE] = !aligned_r && rx_aligned;
    irq_set[IRQ_DECAP_LOST] = decap_locked_r && !rx_decap_locked;
    irq_set[IRQ_RSZ_DONE] = rsz_done;
    irq_set[IRQ_RSZ_REFUSED] = rsz_refused;
    irq_set[IRQ_RSZ_NACKED] = rsz_nacked;
    irq_set[IRQ_RSZ_TIMEOUT] = rsz_timeout;
    irq_set[IRQ_PAR_MISMATCH] = rx_evt.par_mismatch;
    irq_set[IRQ_PAR_UNREC] = rx_evt.par_unrec;
    irq_set[IRQ_AUTO_DONE] = auto_done;
    irq_set[IRQ_AUTO_FAIL] = auto_fail;
    irq_set[IRQ_AUTO_ALL_FAILED] = auto_set_aside;
    irq_set[IRQ_RSZ_PREEMPTED] = auto_preempted;
    irq_set[IRQ_TOD_SAMPLE] = tod_evt.sample;
    irq_set[IRQ_TOD_DROP] = tod_evt.msg_drop;

    path_set[0] = {rx_evt.out_of_range, rx_evt.los, rx_evt.id_mismatch, lock_lost};
    path_set[1] = {
      rx_evt.align_err, tx_evt.tx_stuck, tx_evt.tx_underrun, rx_evt.jc_crc_err
    };
    path_set[2] = DATA_W'(rx_evt.rebuilt);
    for (int g = 0; g < PATH_GROUPS; g++) path_set[g] = path_set[g] & PATH_IRQ_MASK[g];
  end

  // Write-1-to-clear
  // A bit cleared by software in the cycle of its event stays set, so no event is lost.
  always_comb begin
    irq_clear = '0;
    if (write_access && sel_irq_status) irq_clear = IRQ_BITS'(i_pwdata & byte_mask);
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

    for (int g = 0; g < PATH_GROUPS; g++) begin
      path_clear[g] = '0;
      if (write_access && sel_path_status[g]) path_clear[g] = i_pwdata & byte_mask;
      path_status_nxt[g] = (path_status_r[g] & ~path_clear[g]) | path_set[g];
    end
  end

  // Sticky bits and enables
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r       <= '0;
      aligned_r      <= 1'b0;
      decap_locked_r <= 1'b0;
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      path_status_r  <= '0;
      path_enable_r  <= '0;
    end else begin
      locked_r       <= rx_locked;
      aligned_r      <= rx_aligned;
      decap_locked_r <= rx_decap_locked;

      irq_status_r   <= irq_status_nxt;
      path_status_r  <= path_status_nxt;
      if (write_access && sel_irq_enable) begin
        irq_enable_r <= (irq_enable_r & ~IRQ_BITS'(byte_mask)) | IRQ_BITS'(i_pwdata & byte_mask);
      end

      for (int g = 0; g < PATH_GROUPS; g++) begin
        if (write_access && sel_path_enable[g]) begin
          path_enable_r[g] <= ((path_enable_r[g] & ~byte_mask) | (i_pwdata & byte_mask))
              & PATH_IRQ_MASK[g];
        end
      end
    end
  end

  // Level interrupt, gates only
  assign o_irq = |(irq_status_r & irq_enable_r) || |(path_status_r & path_enable_r);

  // Block counters
  always_comb begin
    block_evt                      = '0;
    block_evt[CNT_PKT_IN]           = tx_evt.pkt_in;
    block_evt[CNT_PKT_OUT]          = rx_evt.pkt_out;
    block_evt[CNT_PKT_DROP]         = tx_evt.pkt_drop;
    block_evt[CNT_PKT_ERR]          = rx_evt.pkt_err;
    block_evt[CNT_HEC_ERR]          = rx_evt.hec_err;
    block_evt[CNT_JC_LOST]          = rx_evt.jc_lost;
    block_evt[CNT_GMP_OVF]          = tx_evt.gmp_overflow;
    block_evt[CNT_GMP_UNF]          = tx_evt.gmp_underflow;
    block_evt[CNT_DEMAP_OVF]        = rx_evt.demap_overflow;
    block_evt[CNT_DEMAP_UNF]        = rx_evt.demap_underflow;
    block_evt[CNT_EGR_OVF]          = rx_evt.egress_overflow;
    block_evt[CNT_REALIGN]          = rx_evt.realign;
    block_evt[CNT_RSZ_DONE]         = rsz_done;
    block_evt[CNT_RSZ_REFUSED]      = rsz_refused;
    block_evt[CNT_RSZ_NACKED]       = rsz_nacked;
    block_evt[CNT_RSZ_TIMEOUT]      = rsz_timeout;
    block_evt[CNT_PAR_MISMATCH]     = rx_evt.par_mismatch;
    block_evt[CNT_PAR_UNREC]        = rx_evt.par_unrec;
    block_evt[CNT_AUTO_DONE]        = auto_done;
    block_evt[CNT_AUTO_REFUSED]     = auto_refused;
    block_evt[CNT_AUTO_NACKED]      = auto_nacked;
    block_evt[CNT_AUTO_TIMEOUT]     = auto_timeout;
    block_evt[CNT_AUTO_IMPOSSIBLE]  = auto_impossible;
    block_evt[CNT_RSZ_PREEMPTED]    = auto_preempted;
    block_evt[CNT_TOD_SAMPLES]      = tod_evt.sample;
    block_evt[CNT_TOD_MSG_DROP]     = tod_evt.msg_drop;
    block_evt[CNT_TOD_NO_STAMP]     = tod_evt.no_stamp;
    block_evt[CNT_TOD_STAMP_PATH]   = tod_evt.stamp_path;
    block_evt[CNT_TOD_FWD_INVALID]  = tod_evt.fwd_invalid;
    block_evt[CNT_TOD_FWD_STALE]    = tod_evt.fwd_stale;
    block_evt[CNT_TOD_FWD_MISMATCH] = tod_evt.fwd_mismatch;
    block_evt[CNT_TOD_PATH_DIFF]    = tod_evt.path_diff;
    block_evt[CNT_TOD_STEP]         = tod_evt.step;
  end

  for (genvar i = 0; i < BLOCK_CNTS; i++) begin : g_block_cnt
    bl_csr_pm_counter u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_event(block_evt[i]),
        .i_clear(cnt_clear),
        .o_count(block_count[i])
    );
  end

  // Path counters
  always_comb begin
    path_evt = '0;
    for (int p = 0; p < NUM_PATHS; p++) begin
      path_evt[p][PCNT_FRAMES_RX]    = rx_evt.frame_rx[p];
      path_evt[p][PCNT_FRAMES_TX]    = tx_evt.frame_tx[p];
      path_evt[p][PCNT_ALIGN_ERR]    = rx_evt.align_err[p];
      path_evt[p][PCNT_ID_MISMATCH]  = rx_evt.id_mismatch[p];
      path_evt[p][PCNT_JC_CRC_ERR]   = rx_evt.jc_crc_err[p];
      path_evt[p][PCNT_LOS]          = rx_evt.los[p];
      path_evt[p][PCNT_OUT_OF_RANGE] = rx_evt.out_of_range[p];
      path_evt[p][PCNT_TX_UNDERRUN]  = tx_evt.tx_underrun[p];
      path_evt[p][PCNT_TX_STUCK]     = tx_evt.tx_stuck[p];
      path_evt[p][PCNT_REBUILT]      = rx_evt.rebuilt[p];
    end
  end

  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_path
    for (genvar k = 0; k < PATH_CNTS; k++) begin : g_cnt
      bl_csr_pm_counter u_counter (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_event(path_evt[p][k]),
          .i_clear(cnt_clear),
          .o_count(path_count[p][k])
      );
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

  localparam int unsigned APB_REQUEST_W = APB_ADDR_W + 1 + DATA_W + 4;

  logic [APB_REQUEST_W-1:0] apb_request;
  logic [APB_REQUEST_W-1:0] apb_request_prev;

  // Request of the cycle before
  assign apb_request = {i_paddr, i_pwrite, i_pwdata, i_pstrb};

  always_ff @(posedge i_clk) begin
    apb_request_prev <= apb_request;
  end

  // After a setup phase or a wait state the access phase follows with the same request
  property p_access_follows;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) (i_psel && !(i_penable && o_pready))
        |=> i_psel && i_penable && apb_request == apb_request_prev;
  endproperty
  a_access_follows :
  assert property (p_access_follows);

  property p_commands_one_cycle;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd1) o_cmd != '0 |=> o_cmd == '0;
  endproperty
  a_commands_one_cycle :
  assert property (p_commands_one_cycle);

  property p_tx_reset_from_pin;
    @(posedge i_clk) !i_rst_n |=> !o_tx_rst_n && !o_rx_rst_n;
  endproperty
  a_tx_reset_from_pin :
  assert property (p_tx_reset_from_pin);

  property p_resets_follow_ctrl;
    @(posedge i_clk) i_rst_n |=> o_tx_rst_n == !ctrl_r[CTRL_TX_SRST]
        && o_rx_rst_n == !ctrl_r[CTRL_RX_SRST];
  endproperty
  a_resets_follow_ctrl :
  assert property (p_resets_follow_ctrl);

  // Nothing counts or sets a sticky bit in the cycle after the reset pin was low
  property p_quiet_after_reset_pin;
    @(posedge i_clk) disable iff (!reset_seen_r) !i_rst_n |=> block_evt == '0 && path_evt == '0
        && irq_set == '0 && path_set == '0 && !auto_done && egr_fill == '0;
  endproperty
  a_quiet_after_reset_pin :
  assert property (p_quiet_after_reset_pin);

  property p_event_sets_sticky;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) (irq_status_nxt & irq_set) == irq_set
        && (path_status_nxt & path_set) == path_set;
  endproperty
  a_event_sets_sticky :
  assert property (p_event_sets_sticky);

  property p_absent_paths_quiet;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      (path_status_r & ~PATH_IRQ_MASK) == '0
        && (o_cfg.tx_path_enable & ~PATH_MASK) == '0
        && (o_cfg.tx_members & ~PATH_MASK) == '0
        && (o_cfg.rx_path_enable & ~PATH_MASK) == '0;
  endproperty
  a_absent_paths_quiet :
  assert property (p_absent_paths_quiet);

  initial begin
    assert (NUM_PATHS == 1 || NUM_PATHS == 2 || NUM_PATHS == 4 || NUM_PATHS == 8)
    else $fatal(1, "NUM_PATHS must be 1, 2, 4 or 8");
    assert (MAX_SLOTS >= 1 && MAX_SLOTS <= 80)
    else $fatal(1, "MAX_SLOTS must be 1 to 80");
  end
`endif

endmodule

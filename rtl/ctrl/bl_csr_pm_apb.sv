// APB4 front end of the register block. It decodes the address in the setup phase, muxes
// the register and status values and registers the read data and the error, so the access
// phase is served from flops with no wait state. Writes leave as a strobe with the selected
// register, decoded again from the held address, and the register file takes them. Reads of
// RX_JC and TOD_SAMPLE copy the words that belong with them, so that later reads match.
module bl_csr_pm_apb
  import bl_pkg::*;
#(
    parameter  int unsigned NUM_PATHS   = 8,
    parameter  int unsigned MAX_SLOTS   = 80,
    parameter  int unsigned CTRL_W      = 2,
    parameter  int unsigned CFG_REGS    = 20,
    parameter  int unsigned CFG_INDEX_W = 5,
    parameter  int unsigned IRQ_BITS    = 25,
    parameter  int unsigned PATH_GROUPS = 3,
    parameter  int unsigned BLOCK_CNTS  = 33,
    parameter  int unsigned PATH_CNTS   = 10,
    localparam int unsigned EGR_FILL_W  = 9
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    // APB4
    input  logic                                                    i_psel,
    input  logic                                                    i_penable,
    input  logic                                                    i_pwrite,
    input  logic        [           11:0]                           i_paddr,
    input  logic        [            3:0]                           i_pstrb,
    output logic        [           31:0]                           o_prdata,
    output logic                                                    o_pready,
    output logic                                                    o_pslverr,
    // decoded write
    output logic                                                    o_write,
    output logic        [           31:0]                           o_byte_mask,
    output logic        [CFG_INDEX_W-1:0]                           o_cfg_index,
    output logic                                                    o_sel_ctrl,
    output logic                                                    o_sel_cmd,
    output logic                                                    o_sel_shadow,
    output logic                                                    o_sel_irq_status,
    output logic                                                    o_sel_irq_enable,
    output logic        [PATH_GROUPS-1:0]                           o_sel_path_status,
    output logic        [PATH_GROUPS-1:0]                           o_sel_path_enable,
    // register file
    input  logic        [     CTRL_W-1:0]                           i_ctrl,
    input  logic        [           31:0]                           i_shadow_value,
    input  logic        [           31:0]                           i_active_value,
    input  logic        [   IRQ_BITS-1:0]                           i_irq_status,
    input  logic        [   IRQ_BITS-1:0]                           i_irq_enable,
    input  logic        [PATH_GROUPS-1:0][         31:0]            i_path_status,
    input  logic        [PATH_GROUPS-1:0][         31:0]            i_path_enable,
    input  logic        [ BLOCK_CNTS-1:0][    CNT_W-1:0]            i_block_count,
    input  logic        [  NUM_PATHS-1:0][PATH_CNTS-1:0][CNT_W-1:0] i_path_count,
    input  logic        [ EGR_FILL_W-1:0]                           i_egr_fill_max,
    // status
    input  rx_status_t                                              i_rx_status,
    input  logic        [      SEQ_W-1:0]                           i_rx_jc_seq,
    input  rsz_status_t                                             i_rsz_status,
    input  auto_status_t                                            i_auto_status,
    input  report_t                                                 i_tx_report,
    input  logic        [  MAX_PATHS-1:0][   SKEW_W-1:0]            i_skew,
    input  tod_sample_t                                             i_tod_sample,
    input  tod_status_t                                             i_tod_status
);

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam logic [MAX_PATHS-1:0] PATH_MASK = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // Register addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_JC = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_RSZ_STATUS = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_RSZ_SLOTS = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_PATH_IRQ_STATUS0 = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_PATH_IRQ_ENABLE0 = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PATH_IRQ_STATUS1 = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_PATH_IRQ_ENABLE1 = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_JC_SEQ = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_EGR_FILL_MAX = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PATH_IRQ_STATUS2 = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_PATH_IRQ_ENABLE2 = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_AUTO_STATUS = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_AUTO_REPORT = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOD_SAMPLE = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOD_OFFSET_LO = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOD_OFFSET_HI = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOD_DELAY_LO = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOD_DELAY_HI = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOD_TIME_HI = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOD_TIME_SEC = 12'h078;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOD_TIME_NS = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOD_STATUS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHADOW = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE = 12'h180;
  localparam logic [APB_ADDR_W-1:0] ADDR_BLOCK_CNT = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_PATH = 12'h400;

  // Identification
  localparam logic [DATA_W-1:0] BLOCK_ID = 32'h424C_494D;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd3;

  // Status register fields
  localparam int unsigned BUILD_SLOTS_LSB = 8;
  localparam int unsigned IN_WINDOW_LSB = 8;
  localparam int unsigned PATH_VALID_LSB = 16;
  localparam int unsigned ALIGNED_BIT = 24;
  localparam int unsigned DECAP_LOCKED_BIT = 25;
  localparam int unsigned RX_MEMBERS_LSB = 16;
  localparam int unsigned RX_PARITY_LSB = 24;
  localparam int unsigned RSZ_BUSY_BIT = 4;
  localparam int unsigned RSZ_FAR_BUSY_BIT = 5;
  localparam int unsigned RSZ_AUTO_BIT = 6;
  localparam int unsigned RSZ_TXN_HELD_BIT = 7;
  localparam int unsigned RSZ_MEMBERS_LSB = 8;
  localparam int unsigned RSZ_PARITY_LSB = 16;
  localparam int unsigned AUTO_PAR_REMOVED_BIT = 8;
  localparam int unsigned AUTO_OUTCOME_LSB = 9;
  localparam int unsigned AUTO_PREEMPT_LSB = 12;
  localparam int unsigned AUTO_PREEMPT_SW_BIT = 14;
  localparam int unsigned AUTO_SET_ASIDE_BIT = 15;
  localparam int unsigned AUTO_SLOTS_LSB = 16;
  localparam int unsigned AUTO_DUE_BIT = 24;
  localparam int unsigned AUTO_OPEN_BIT = 25;
  localparam int unsigned REPORT_RV_BIT = 8;
  localparam int unsigned REPORT_RT_BIT = 9;
  localparam int unsigned REPORT_TX_LSB = 16;
  localparam int unsigned TOD_VALID_BIT = 8;
  localparam int unsigned TOD_OVR_BIT = 9;
  localparam int unsigned TOD_REUSED_BIT = 10;
  localparam int unsigned TOD_SEQ_LSB = 16;
  localparam int unsigned TOD_TX_VALID_BIT = 3;
  localparam int unsigned TOD_RX_PATH_LSB = 4;
  localparam int unsigned TOD_RX_VALID_BIT = 7;
  localparam int unsigned TOD_MEAS_VALID_BIT = 8;
  localparam int unsigned TOD_FAR_ON_BIT = 9;
  localparam int unsigned TOD_FRAC_LSB = 16;

  // Block counters and path blocks
  localparam int unsigned BLOCK_CNT_INDEX_W = 6;
  localparam int unsigned PATH_WORD_W = 4;
  localparam logic [SKEW_W-1:0] SKEW_UNLOCKED = '1;

  logic                                     pready_r;
  logic [           DATA_W-1:0]             prdata_r;
  logic                                     pslverr_r;
  logic [            SEQ_W-1:0]             rx_jc_seq_r;
  logic [     TOD_OFFSET_W-1:0]             tod_offset_r;
  logic [      TOD_DELAY_W-1:0]             tod_delay_r;
  tod_t                                     tod_time_r;
  logic                                     sel_tod_sample;
  logic                                     capture;
  logic                                     transfer;

  logic                                     mapped;
  logic                                     writable;
  logic [           DATA_W-1:0]             rd_value;
  logic                                     sel_rx_jc;
  logic [      CFG_INDEX_W-1:0]             cfg_index;
  logic [BLOCK_CNT_INDEX_W-1:0]             block_cnt_index;
  logic [       PATH_IDX_W-1:0]             path_index;
  logic [      PATH_WORD_W-1:0]             path_word;
  logic [        NUM_PATHS-1:0][SKEW_W-1:0] skew_value;

  // Inputs without use
  logic                                     unused_inputs;
  assign unused_inputs = ^{
    i_paddr[1:0],
    i_skew,
    i_rsz_status.result_pulse,
    i_auto_status.evt_done,
    i_auto_status.evt_refused,
    i_auto_status.evt_nacked,
    i_auto_status.evt_timeout,
    i_auto_status.evt_impossible,
    i_auto_status.evt_set_aside,
    i_auto_status.evt_preempted
  };

  // APB phases
  // An access phase that meets o_pready low, which only happens in the first cycle after the
  // reset, is decoded again so that its read data is ready when o_pready rises.
  assign capture = i_psel && (!i_penable || !pready_r);
  assign transfer = i_psel && i_penable && pready_r;
  assign o_write = transfer && i_pwrite;

  for (genvar b = 0; b < DATA_W / 8; b++) begin : g_byte_mask
    assign o_byte_mask[8*b+:8] = {8{i_pstrb[b]}};
  end

  // Skew view
  for (genvar p = 0; p < NUM_PATHS; p++) begin : g_skew
    assign skew_value[p] = i_rx_status.locked[p] ? i_skew[p] : SKEW_UNLOCKED;
  end

  // Address decode and read mux
  always_comb begin
    mapped            = 1'b0;
    writable          = 1'b0;
    rd_value          = '0;
    o_sel_ctrl        = 1'b0;
    o_sel_cmd         = 1'b0;
    o_sel_irq_status  = 1'b0;
    o_sel_irq_enable  = 1'b0;
    o_sel_path_status = '0;
    o_sel_path_enable = '0;
    o_sel_shadow      = 1'b0;
    sel_rx_jc         = 1'b0;
    sel_tod_sample    = 1'b0;
    cfg_index         = i_paddr[CFG_INDEX_W+1:2];
    block_cnt_index   = i_paddr[BLOCK_CNT_INDEX_W+1:2];
    path_index        = i_paddr[PATH_IDX_W+5:6];
    path_word         = i_paddr[PATH_WORD_W+1:2];

    if (i_paddr[APB_ADDR_W-1:8] == '0) begin
      mapped = 1'b1;
      case (i_paddr[7:2])
        ADDR_ID[7:2]: rd_value = BLOCK_ID;
        ADDR_VERSION[7:2]: rd_value[15:0] = {VERSION_MAJOR, VERSION_MINOR};
        ADDR_BUILD[7:2]: begin
          rd_value[3:0] = 4'(NUM_PATHS);
          rd_value[BUILD_SLOTS_LSB+:SLOTS_W] = SLOTS_W'(MAX_SLOTS);
        end
        ADDR_CTRL[7:2]: begin
          writable = 1'b1;
          o_sel_ctrl = 1'b1;
          rd_value[CTRL_W-1:0] = i_ctrl;
        end
        ADDR_CMD[7:2]: begin
          writable  = 1'b1;
          o_sel_cmd = 1'b1;
        end
        ADDR_RX_STATUS[7:2]: begin
          rd_value[MAX_PATHS-1:0] = i_rx_status.locked & PATH_MASK;
          rd_value[IN_WINDOW_LSB+:MAX_PATHS] = i_rx_status.in_window & PATH_MASK;
          rd_value[PATH_VALID_LSB+:MAX_PATHS] = i_rx_status.path_valid & PATH_MASK;
          rd_value[ALIGNED_BIT] = i_rx_status.aligned;
          rd_value[DECAP_LOCKED_BIT] = i_rx_status.decap_locked;
        end
        ADDR_RX_JC[7:2]: begin
          sel_rx_jc = 1'b1;
          rd_value[CM_W-1:0] = i_rx_status.rx_cm;
          rd_value[RX_MEMBERS_LSB+:MAX_PATHS] = i_rx_status.rx_members & PATH_MASK;
          rd_value[RX_PARITY_LSB+:PAR_W] = i_rx_status.rx_parity;
        end
        ADDR_RSZ_STATUS[7:2]: begin
          rd_value[$bits(rsz_result_e)-1:0] = i_rsz_status.result;
          rd_value[RSZ_BUSY_BIT] = i_rsz_status.busy;
          rd_value[RSZ_FAR_BUSY_BIT] = i_rsz_status.far_busy;
          rd_value[RSZ_AUTO_BIT] = i_rsz_status.auto_req;
          rd_value[RSZ_TXN_HELD_BIT] = i_rsz_status.txn_held;
          rd_value[RSZ_MEMBERS_LSB+:MAX_PATHS] = i_rsz_status.tx_members & PATH_MASK;
          rd_value[RSZ_PARITY_LSB+:PAR_W] = i_rsz_status.tx_parity;
        end
        ADDR_RSZ_SLOTS[7:2]: rd_value[SLOTS_Q_W-1:0] = i_rsz_status.slots_now;
        ADDR_IRQ_STATUS[7:2]: begin
          writable = 1'b1;
          o_sel_irq_status = 1'b1;
          rd_value[IRQ_BITS-1:0] = i_irq_status;
        end
        ADDR_IRQ_ENABLE[7:2]: begin
          writable = 1'b1;
          o_sel_irq_enable = 1'b1;
          rd_value[IRQ_BITS-1:0] = i_irq_enable;
        end
        ADDR_PATH_IRQ_STATUS0[7:2]: begin
          writable = 1'b1;
          o_sel_path_status[0] = 1'b1;
          rd_value = i_path_status[0];
        end
        ADDR_PATH_IRQ_ENABLE0[7:2]: begin
          writable = 1'b1;
          o_sel_path_enable[0] = 1'b1;
          rd_value = i_path_enable[0];
        end
        ADDR_PATH_IRQ_STATUS1[7:2]: begin
          writable = 1'b1;
          o_sel_path_status[1] = 1'b1;
          rd_value = i_path_status[1];
        end
        ADDR_PATH_IRQ_ENABLE1[7:2]: begin
          writable = 1'b1;
          o_sel_path_enable[1] = 1'b1;
          rd_value = i_path_enable[1];
        end
        ADDR_RX_JC_SEQ[7:2]: rd_value[SEQ_W-1:0] = rx_jc_seq_r;
        ADDR_EGR_FILL_MAX[7:2]: rd_value[EGR_FILL_W-1:0] = i_egr_fill_max;
        ADDR_PATH_IRQ_STATUS2[7:2]: begin
          writable = 1'b1;
          o_sel_path_status[2] = 1'b1;
          rd_value = i_path_status[2];
        end
        ADDR_PATH_IRQ_ENABLE2[7:2]: begin
          writable = 1'b1;
          o_sel_path_enable[2] = 1'b1;
          rd_value = i_path_enable[2];
        end
        ADDR_AUTO_STATUS[7:2]: begin
          rd_value[MAX_PATHS-1:0] = i_auto_status.removed & PATH_MASK;
          rd_value[AUTO_PAR_REMOVED_BIT] = i_auto_status.par_removed;
          rd_value[AUTO_OUTCOME_LSB+:$bits(auto_outcome_e)] = i_auto_status.outcome;
          rd_value[AUTO_PREEMPT_LSB+:$bits(auto_preempt_e)] = i_auto_status.preempt;
          rd_value[AUTO_PREEMPT_SW_BIT] = i_auto_status.preempt_sw;
          rd_value[AUTO_SET_ASIDE_BIT] = i_auto_status.set_aside;
          rd_value[AUTO_SLOTS_LSB+:SLOTS_W] = i_auto_status.slots;
          rd_value[AUTO_DUE_BIT] = i_auto_status.due;
          rd_value[AUTO_OPEN_BIT] = i_auto_status.open;
        end
        ADDR_AUTO_REPORT[7:2]: begin
          rd_value[MAX_PATHS-1:0] = i_auto_status.rx_report.rdef & PATH_MASK;
          rd_value[REPORT_RV_BIT] = i_auto_status.rx_report.rv;
          rd_value[REPORT_RT_BIT] = i_auto_status.rx_report.rt;
          rd_value[REPORT_TX_LSB+:MAX_PATHS] = i_tx_report.rdef & PATH_MASK;
          rd_value[REPORT_TX_LSB+REPORT_RV_BIT] = i_tx_report.rv;
          rd_value[REPORT_TX_LSB+REPORT_RT_BIT] = i_tx_report.rt;
        end
        ADDR_TOD_SAMPLE[7:2]: begin
          sel_tod_sample = 1'b1;
          rd_value[PATH_IDX_W-1:0] = i_tod_sample.path;
          rd_value[TOD_VALID_BIT] = i_tod_status.sample_valid;
          rd_value[TOD_OVR_BIT] = i_tod_sample.ovr;
          rd_value[TOD_REUSED_BIT] = i_tod_sample.reused;
          rd_value[TOD_SEQ_LSB+:SEQ_W] = i_tod_sample.seq;
        end
        ADDR_TOD_OFFSET_LO[7:2]: rd_value = tod_offset_r[31:0];
        ADDR_TOD_OFFSET_HI[7:2]: rd_value = tod_offset_r[63:32];
        ADDR_TOD_DELAY_LO[7:2]: rd_value = tod_delay_r[31:0];
        ADDR_TOD_DELAY_HI[7:2]: rd_value = tod_delay_r[63:32];
        ADDR_TOD_TIME_HI[7:2]: begin
          rd_value[TOD_SEC_W-33:0] = tod_time_r.sec[TOD_SEC_W-1:32];
          rd_value[TOD_FRAC_LSB+:TOD_FRAC_W] = tod_time_r.frac;
        end
        ADDR_TOD_TIME_SEC[7:2]: rd_value = tod_time_r.sec[31:0];
        ADDR_TOD_TIME_NS[7:2]: rd_value = tod_time_r.ns;
        ADDR_TOD_STATUS[7:2]: begin
          rd_value[PATH_IDX_W-1:0] = i_tod_status.tx_path;
          rd_value[TOD_TX_VALID_BIT] = i_tod_status.tx_path_valid;
          rd_value[TOD_RX_PATH_LSB+:PATH_IDX_W] = i_tod_status.rx_path;
          rd_value[TOD_RX_VALID_BIT] = i_tod_status.rx_path_valid;
          rd_value[TOD_MEAS_VALID_BIT] = i_tod_status.meas_valid;
          rd_value[TOD_FAR_ON_BIT] = i_tod_status.far_on;
        end
        default: mapped = 1'b0;
      endcase
    end else if (i_paddr[APB_ADDR_W-1:7] == ADDR_SHADOW[APB_ADDR_W-1:7]) begin
      if (32'(cfg_index) < CFG_REGS) begin
        mapped       = 1'b1;
        writable     = 1'b1;
        o_sel_shadow = 1'b1;
        rd_value     = i_shadow_value;
      end
    end else if (i_paddr[APB_ADDR_W-1:7] == ADDR_ACTIVE[APB_ADDR_W-1:7]) begin
      if (32'(cfg_index) < CFG_REGS) begin
        mapped   = 1'b1;
        rd_value = i_active_value;
      end
    end else if (i_paddr[APB_ADDR_W-1:8] == ADDR_BLOCK_CNT[APB_ADDR_W-1:8]) begin
      for (int i = 0; i < BLOCK_CNTS; i++) begin
        if (32'(block_cnt_index) == i) begin
          mapped   = 1'b1;
          rd_value = i_block_count[i];
        end
      end
    end else if (i_paddr[APB_ADDR_W-1:9] == ADDR_PATH[APB_ADDR_W-1:9]) begin
      // Reserved words of a present path block read zero without an error
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (32'(path_index) == p) begin
          mapped = 1'b1;
          if (path_word == '0) rd_value[SKEW_W-1:0] = skew_value[p];
          for (int k = 0; k < PATH_CNTS; k++) begin
            if (32'(path_word) == k + 1) rd_value = i_path_count[p][k];
          end
        end
      end
    end
  end

  assign o_cfg_index = cfg_index;

  // Read data and error, registered in the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r  <= 1'b1;
      prdata_r  <= (capture && !i_pwrite) ? rd_value : '0;
      pslverr_r <= capture && (!mapped || (i_pwrite && !writable));
    end
  end

  // A read of RX_JC keeps the sequence number that goes with its Cm, mask and parity, so
  // that RX_JC_SEQ read afterwards names the same frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rx_jc_seq_r <= '0;
    else if (capture && !i_pwrite && sel_rx_jc) rx_jc_seq_r <= i_rx_jc_seq;
  end

  // A read of TOD_SAMPLE keeps the other seven words of the same sample in the same way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_offset_r <= '0;
      tod_delay_r  <= '0;
      tod_time_r   <= '0;
    end else if (capture && !i_pwrite && sel_tod_sample) begin
      tod_offset_r <= i_tod_sample.offset;
      tod_delay_r  <= i_tod_sample.delay;
      tod_time_r   <= i_tod_sample.time_ref;
    end
  end

  assign o_pready  = pready_r;
  assign o_prdata  = prdata_r;
  assign o_pslverr = pslverr_r;

  // Assertions
`ifndef SYNTHESIS
  // Registers may start at random values, the reset input too where a register drives it,
  // so the checks wait for a clock edge with the reset asserted.
  logic reset_seen_r;

  initial reset_seen_r = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen_r <= 1'b1;
  end

  property p_pready_after_reset;
    @(posedge i_clk) !i_rst_n |=> !o_pready;
  endproperty
  a_pready_after_reset :
  assert property (p_pready_after_reset);

  property p_pready_otherwise;
    @(posedge i_clk) i_rst_n |=> o_pready;
  endproperty
  a_pready_otherwise :
  assert property (p_pready_otherwise);

  property p_quiet_outside_access;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      !(i_psel && i_penable) |-> o_prdata == '0 && !o_pslverr;
  endproperty
  a_quiet_outside_access :
  assert property (p_quiet_outside_access);

  property p_one_select;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) $onehot0(
        {
          o_sel_ctrl,
          o_sel_cmd,
          o_sel_shadow,
          o_sel_irq_status,
          o_sel_irq_enable,
          o_sel_path_status,
          o_sel_path_enable
        }
    );
  endproperty
  a_one_select :
  assert property (p_one_select);
`endif

endmodule

// Register block testbench with directed scenarios and a cycle model of the register map
module tb_csr_pm
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS     = 8,
    parameter int unsigned MAX_SLOTS     = 80,
    parameter int unsigned RANDOM_CYCLES = 60000
);

  localparam int unsigned WATCHDOG_CYCLES = RANDOM_CYCLES + 200000;
  localparam int unsigned CFG_REGS = 20;
  localparam int unsigned BLOCK_CNTS = 33;
  localparam int unsigned PATH_CNTS = 10;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned CNT_RSZ_DONE = 12;
  localparam int unsigned CNT_RSZ_TIMEOUT = 15;
  localparam int unsigned CNT_PAR_MISMATCH = 16;
  localparam int unsigned CNT_AUTO_DONE = 18;
  localparam int unsigned CNT_TOD_SAMPLES = 24;
  localparam int unsigned TOD_WORDS = 7;
  localparam int unsigned PCNT_LOS = 5;
  localparam int unsigned PCNT_REBUILT = 9;
  localparam logic [7:0] PATHS = 8'((1 << NUM_PATHS) - 1);
  localparam logic [31:0] PATHS4 = {4{PATHS}};
  localparam logic [31:0] PATHS1 = {24'h0, PATHS};
  localparam logic [31:0] BLOCK_IRQ_MASK = 32'h01FF_FFFF;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0103;

  // Register classes of the map
  typedef enum int {
    K_UNMAPPED,
    K_ID,
    K_VERSION,
    K_BUILD,
    K_CTRL,
    K_CMD,
    K_RX_STATUS,
    K_RX_JC,
    K_RX_JC_SEQ,
    K_EGR_FILL_MAX,
    K_RSZ_STATUS,
    K_RSZ_SLOTS,
    K_AUTO_STATUS,
    K_AUTO_REPORT,
    K_TOD_SAMPLE,
    K_TOD_WORD,
    K_TOD_STATUS,
    K_STICKY,
    K_ENABLE,
    K_SHADOW,
    K_ACTIVE,
    K_BLOCK_CNT,
    K_SKEW,
    K_PATH_CNT,
    K_RESERVED
  } kind_e;

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO
  } access_e;

  typedef struct {
    logic [11:0]     addr;
    string           name;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_entry_t;

  // DUT connections
  logic                                    clk;
  logic                                    rst_n;
  logic                                    psel;
  logic                                    penable;
  logic                                    pwrite;
  logic        [         11:0]             paddr;
  logic        [         31:0]             pwdata;
  logic        [          3:0]             pstrb;
  logic        [          2:0]             pprot;
  logic        [         31:0]             prdata;
  logic                                    pready;
  logic                                    pslverr;
  logic                                    irq;
  cfg_t                                    cfg;
  cmd_t                                    cmd;
  logic                                    tx_rst_n;
  logic                                    rx_rst_n;
  tx_evt_t                                 tx_evt;
  rx_evt_t                                 rx_evt;
  rx_status_t                              rx_status;
  rsz_status_t                             rsz_status;
  logic        [MAX_PATHS-1:0][SKEW_W-1:0] skew;
  tx_evt_t                                 directed_tx_evt;
  rx_evt_t                                 directed_rx_evt;
  rx_status_t                              directed_rx_status;
  rsz_status_t                             directed_rsz_status;
  logic        [MAX_PATHS-1:0][SKEW_W-1:0] directed_skew;
  tx_evt_t                                 random_tx_evt;
  rx_evt_t                                 random_rx_evt;
  rx_status_t                              random_rx_status;
  logic        [        SEQ_W-1:0]          random_rx_jc_seq;
  logic        [        SEQ_W-1:0]          directed_rx_jc_seq = '0;
  logic        [        SEQ_W-1:0]          rx_jc_seq;
  logic        [              8:0]          random_egr_fill;
  logic        [              8:0]          directed_egr_fill = '0;
  logic        [              8:0]          egr_fill;
  rsz_status_t                             random_rsz_status;
  logic        [MAX_PATHS-1:0][SKEW_W-1:0] random_skew;
  auto_status_t                            auto_status;
  tod_cfg_t                                tod_cfg;
  tod_sample_t                             tod_sample;
  tod_status_t                             tod_status;
  tod_evt_t                                tod_evt;
  tod_sample_t                             directed_tod_sample;
  tod_status_t                             directed_tod_status;
  tod_evt_t                                directed_tod_evt;
  tod_sample_t                             random_tod_sample;
  tod_status_t                             random_tod_status;
  tod_evt_t                                random_tod_evt;
  auto_status_t                            directed_auto_status;
  auto_status_t                            random_auto_status;
  report_t                                 tx_report;
  report_t                                 directed_tx_report;
  report_t                                 random_tx_report;

  bl_csr_pm #(
      .NUM_PATHS(NUM_PATHS),
      .MAX_SLOTS(MAX_SLOTS)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_prdata    (prdata),
      .o_pready    (pready),
      .o_pslverr   (pslverr),
      .o_irq       (irq),
      .o_cfg       (cfg),
      .o_tod_cfg   (tod_cfg),
      .o_cmd       (cmd),
      .o_tx_rst_n  (tx_rst_n),
      .o_rx_rst_n  (rx_rst_n),
      .i_tx_evt    (tx_evt),
      .i_rx_evt    (rx_evt),
      .i_rx_status (rx_status),
      .i_rx_jc_seq (rx_jc_seq),
      .i_egr_fill  (egr_fill),
      .i_rsz_status (rsz_status),
      .i_auto_status(auto_status),
      .i_tx_report  (tx_report),
      .i_skew       (skew),
      .i_tod_sample (tod_sample),
      .i_tod_status (tod_status),
      .i_tod_evt    (tod_evt)
  );

  logic              s_pready;
  logic       [31:0] s_prdata;
  logic              s_pslverr;
  logic              s_irq;
  cmd_t              s_cmd;
  cfg_t              s_cfg;
  tod_cfg_t          s_tod_cfg;
  logic              s_tx_rst_n;
  logic              s_rx_rst_n;

  string             test_name;
  string             scenario;
  int                cycle;
  reg_entry_t        reg_table  [$];

  initial clk = 1'b0;
  always #1111 clk = ~clk;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(WATCHDOG_CYCLES)) fail($sformatf("watchdog after %0d cycles", cycle));
  end

  // ---------------------------------------------------------------------------
  // Register map as the interface document gives it
  // ---------------------------------------------------------------------------

  function automatic kind_e decode(input logic [11:0] addr, output int index);
    int word;
    int offset;
    word  = int'(addr[11:2]) * 4;
    index = 0;
    case (word)
      'h000:   return K_ID;
      'h004:   return K_VERSION;
      'h008:   return K_BUILD;
      'h010:   return K_CTRL;
      'h014:   return K_CMD;
      'h020:   return K_RX_STATUS;
      'h024:   return K_RX_JC;
      'h028:   return K_RSZ_STATUS;
      'h02C:   return K_RSZ_SLOTS;
      'h030:   return K_STICKY;
      'h034:   return K_ENABLE;
      'h038: begin
        index = 1;
        return K_STICKY;
      end
      'h03C: begin
        index = 1;
        return K_ENABLE;
      end
      'h040: begin
        index = 2;
        return K_STICKY;
      end
      'h044: begin
        index = 2;
        return K_ENABLE;
      end
      'h048:   return K_RX_JC_SEQ;
      'h04C:   return K_EGR_FILL_MAX;
      'h050: begin
        index = 3;
        return K_STICKY;
      end
      'h054: begin
        index = 3;
        return K_ENABLE;
      end
      'h058:   return K_AUTO_STATUS;
      'h05C:   return K_AUTO_REPORT;
      'h060:   return K_TOD_SAMPLE;
      'h080:   return K_TOD_STATUS;
      default: ;
    endcase
    if (word >= 'h064 && word <= 'h07C) begin
      index = (word - 'h064) / 4;
      return K_TOD_WORD;
    end
    if (word >= 'h100 && word <= 'h14C) begin
      index = (word - 'h100) / 4;
      return K_SHADOW;
    end
    if (word >= 'h180 && word <= 'h1CC) begin
      index = (word - 'h180) / 4;
      return K_ACTIVE;
    end
    if (word >= 'h200 && word <= 'h280) begin
      index = (word - 'h200) / 4;
      return K_BLOCK_CNT;
    end
    if (word >= 'h400 && word < 'h400 + 'h40 * int'(NUM_PATHS)) begin
      offset = (word - 'h400) % 'h40;
      index  = (word - 'h400) / 'h40;
      if (offset == 0) return K_SKEW;
      if (offset <= 'h28) begin
        index = index * PATH_CNTS + offset / 4 - 1;
        return K_PATH_CNT;
      end
      return K_RESERVED;
    end
    return K_UNMAPPED;
  endfunction

  function automatic bit is_writable(input kind_e kind);
    return kind inside {K_CTRL, K_CMD, K_STICKY, K_ENABLE, K_SHADOW};
  endfunction

  // Field bits of the twenty configuration registers. TOD_ASYMp of an absent path has none.
  function automatic logic [31:0] cfg_mask(input int index);
    if (index >= 12) return (index - 12 < int'(NUM_PATHS)) ? '1 : '0;
    case (index)
      0: return 32'h01FF_007F;
      1: return 32'h0087_0000 | {16'h0, PATHS, PATHS};
      2: return 32'h0FFF_00FF;
      3: return 32'h000F_FFFF;
      4: return 32'h0000_FFFF;
      5: return 32'h0007_0100 | {24'h0, PATHS};
      6: return 32'h00FF_0FFF;
      7: return 32'h00FF_FFFF;
      8: return 32'h0000_03FF;
      9: return 32'h0000_0F0F;
      10: return 32'h01FF_FF01;
      11: return 32'h0000_0701;
      default: return '0;
    endcase
  endfunction

  function automatic logic [31:0] cfg_reset(input int index);
    case (index)
      0: return 32'(256) << 16;
      2: return 32'(168) | (32'(64) << 16);
      3: return 32'(256) | (32'(4) << 16);
      7: return 32'(16) | (32'(16) << 8) | (32'(16) << 16);
      8: return 32'(256);
      9: return 32'(4) | (32'(8) << 8);
      10: return (32'(8) << 8) | (32'(256) << 16);
      default: return '0;
    endcase
  endfunction

  function automatic cfg_t regs_to_cfg(input logic [31:0] regs[CFG_REGS]);
    cfg_t value;
    value.slots          = regs[0][6:0];
    value.slope          = regs[0][24:16];
    value.tx_path_enable = regs[1][7:0];
    value.tx_members     = regs[1][15:8];
    value.tx_parity      = '{valid: regs[1][23], rsv: 4'h0, idx: regs[1][18:16]};
    value.slots_per_path = regs[2][7:0];
    value.cm_step_max    = regs[2][27:16];
    value.resize_timeout = regs[3][15:0];
    value.switch_lead    = regs[3][19:16];
    value.seq_preset     = regs[4][15:0];
    value.auto_en        = regs[10][0];
    value.auto_holdoff   = regs[10][15:8];
    value.auto_slope     = regs[10][24:16];
    value.rx_path_enable = regs[5][7:0];
    value.deskew_fixed   = regs[5][8];
    value.ref_member     = regs[5][18:16];
    value.lat_words      = regs[6][11:0];
    value.lat_frames     = regs[6][23:16];
    value.guard_words    = regs[7][7:0];
    value.slew_rows      = regs[7][15:8];
    value.align_timeout  = regs[7][23:16];
    value.los_cycles     = regs[8][9:0];
    value.rr_kp_shift    = regs[9][3:0];
    value.rr_ki_shift    = regs[9][11:8];
    return value;
  endfunction

  function automatic tod_cfg_t regs_to_tod_cfg(input logic [31:0] regs[CFG_REGS]);
    tod_cfg_t value;
    value.tod_en   = regs[11][0];
    value.tod_path = regs[11][10:8];
    for (int p = 0; p < int'(MAX_PATHS); p++) value.tod_asym[p] = regs[12+p];
    return value;
  endfunction

  function automatic void add_reg(input logic [11:0] addr, input string name, input access_e access,
                                  input logic [31:0] reset, input logic [31:0] mask);
    reg_entry_t entry;
    entry.addr   = addr;
    entry.name   = name;
    entry.access = access;
    entry.reset  = reset;
    entry.mask   = mask;
    reg_table.push_back(entry);
  endfunction

  // Reset values assume every status input at zero, so no path is locked
  function automatic void build_table();
    string cfg_names[CFG_REGS] = '{
        "TX_CONT",
        "TX_PATHS",
        "TX_CAPACITY",
        "TX_RESIZE",
        "TX_SEQ",
        "RX_PATHS",
        "RX_LATENCY",
        "RX_DESKEW",
        "RX_LOS",
        "RR_LOOP",
        "TX_AUTO",
        "TOD_CTRL",
        "TOD_ASYM0",
        "TOD_ASYM1",
        "TOD_ASYM2",
        "TOD_ASYM3",
        "TOD_ASYM4",
        "TOD_ASYM5",
        "TOD_ASYM6",
        "TOD_ASYM7"
    };
    string tod_names[TOD_WORDS] = '{
        "TOD_OFFSET_LO",
        "TOD_OFFSET_HI",
        "TOD_DELAY_LO",
        "TOD_DELAY_HI",
        "TOD_TIME_HI",
        "TOD_TIME_SEC",
        "TOD_TIME_NS"
    };
    string path_names[PATH_CNTS] = '{
        "FRAMES_RX",
        "FRAMES_TX",
        "ALIGN_ERR",
        "ID_MISMATCH",
        "JC_CRC_ERR",
        "LOS",
        "OUT_OF_RANGE",
        "TX_UNDERRUN",
        "TX_STUCK",
        "REBUILT"
    };
    add_reg('h000, "ID", ACC_RO, 32'h424C_494D, '0);
    add_reg('h004, "VERSION", ACC_RO, VERSION_VALUE, '0);
    add_reg('h008, "BUILD", ACC_RO, 32'(NUM_PATHS) | (32'(MAX_SLOTS) << 8), '0);
    add_reg('h010, "CTRL", ACC_RW, '0, 32'h3);
    add_reg('h014, "CMD", ACC_WO, '0, 32'hF);
    add_reg('h020, "RX_STATUS", ACC_RO, '0, '0);
    add_reg('h024, "RX_JC", ACC_RO, '0, '0);
    add_reg('h028, "RSZ_STATUS", ACC_RO, '0, '0);
    add_reg('h02C, "RSZ_SLOTS", ACC_RO, '0, '0);
    add_reg('h030, "IRQ_STATUS", ACC_W1C, '0, BLOCK_IRQ_MASK);
    add_reg('h034, "IRQ_ENABLE", ACC_RW, '0, BLOCK_IRQ_MASK);
    add_reg('h038, "PATH_IRQ_STATUS0", ACC_W1C, '0, PATHS4);
    add_reg('h03C, "PATH_IRQ_ENABLE0", ACC_RW, '0, PATHS4);
    add_reg('h040, "PATH_IRQ_STATUS1", ACC_W1C, '0, PATHS4);
    add_reg('h044, "PATH_IRQ_ENABLE1", ACC_RW, '0, PATHS4);
    add_reg('h048, "RX_JC_SEQ", ACC_RO, '0, '0);
    add_reg('h04C, "EGR_FILL_MAX", ACC_RO, '0, '0);
    add_reg('h050, "PATH_IRQ_STATUS2", ACC_W1C, '0, PATHS1);
    add_reg('h054, "PATH_IRQ_ENABLE2", ACC_RW, '0, PATHS1);
    add_reg('h058, "AUTO_STATUS", ACC_RO, '0, '0);
    add_reg('h05C, "AUTO_REPORT", ACC_RO, '0, '0);
    add_reg('h060, "TOD_SAMPLE", ACC_RO, '0, '0);
    for (int i = 0; i < int'(TOD_WORDS); i++) add_reg(12'('h064 + 4 * i), tod_names[i], ACC_RO, '0, '0);
    add_reg('h080, "TOD_STATUS", ACC_RO, '0, '0);
    for (int i = 0; i < int'(CFG_REGS); i++) begin
      add_reg(12'('h100 + 4 * i), {"shadow ", cfg_names[i]}, ACC_RW, cfg_reset(i), cfg_mask(i));
      add_reg(12'('h180 + 4 * i), {"active ", cfg_names[i]}, ACC_RO, cfg_reset(i), '0);
    end
    for (int i = 0; i < int'(BLOCK_CNTS); i++) begin
      add_reg(12'('h200 + 4 * i), $sformatf("block counter %0d", i), ACC_RO, '0, '0);
    end
    for (int p = 0; p < int'(NUM_PATHS); p++) begin
      add_reg(12'('h400 + 'h40 * p), $sformatf("SKEW %0d", p), ACC_RO, 32'h0000_FFFF, '0);
      for (int k = 0; k < int'(PATH_CNTS); k++) begin
        add_reg(12'('h404 + 'h40 * p + 4 * k), $sformatf("%s %0d", path_names[k], p), ACC_RO, '0,
                '0);
      end
      for (int offset = 'h2C; offset <= 'h3C; offset += 4) begin
        add_reg(12'('h400 + 'h40 * p + offset), $sformatf("reserved %0d+%0h", p, offset), ACC_RO,
                '0, '0);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle model of the state after each edge and the outputs expected in the next cycle
  // ---------------------------------------------------------------------------

  bit          model_valid;
  logic [SEQ_W-1:0] m_jc_seq;  // sequence number kept by the last RX_JC read
  logic [31:0] m_tod_words[TOD_WORDS];  // sample words kept by the last TOD_SAMPLE read
  logic [8:0] m_egr_fill_max;  // highest queue fill since reset or counter clear
  logic [ 1:0] m_ctrl;
  logic [31:0] m_shadow           [           CFG_REGS];
  logic [31:0] m_active           [           CFG_REGS];
  logic [31:0] m_sticky           [             GROUPS];
  logic [31:0] m_enable           [             GROUPS];
  logic [31:0] m_block_cnt        [         BLOCK_CNTS];
  logic [31:0] m_path_cnt         [MAX_PATHS*PATH_CNTS];
  logic [ 7:0] m_locked_prev;
  logic        m_aligned_prev;
  logic        m_decap_prev;
  // The cycle after a cycle with the reset pin low, whose datapath events and levels are
  // dropped
  bit          m_after_pin;

  logic        e_pready;
  logic        e_pslverr;
  logic [31:0] e_prdata;
  logic        e_irq;
  cmd_t        e_cmd;
  cfg_t        e_cfg;
  tod_cfg_t    e_tod_cfg;
  logic        e_tx_rst_n;
  logic        e_rx_rst_n;

  int          n_compares;
  int          n_commits;
  int          n_clears;
  int          n_reads;
  int          n_writes;
  int          n_errors;
  int          n_waits;
  int          n_read_with_event;
  int          n_clear_with_event;
  int          n_w1c_with_event;
  int          n_auto_updates;
  int          n_auto_with_write;
  int          n_auto_with_commit;
  int          n_tod_reads;

  function automatic void model_reset();
    m_ctrl = '0;
    m_jc_seq = '0;
    foreach (m_tod_words[i]) m_tod_words[i] = '0;
    m_egr_fill_max = '0;
    for (int i = 0; i < int'(CFG_REGS); i++) begin
      m_shadow[i] = cfg_reset(i);
      m_active[i] = cfg_reset(i);
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      m_sticky[g] = '0;
      m_enable[g] = '0;
    end
    foreach (m_block_cnt[i]) m_block_cnt[i] = '0;
    foreach (m_path_cnt[i]) m_path_cnt[i] = '0;
    m_locked_prev  = '0;
    m_aligned_prev = 1'b0;
    m_decap_prev   = 1'b0;
  endfunction

  function automatic logic [31:0] group_mask(input int group);
    case (group)
      0: return BLOCK_IRQ_MASK;
      3: return PATHS1;
      default: return PATHS4;
    endcase
  endfunction

  function automatic logic [31:0] auto_status_value(input auto_status_t status);
    logic [31:0] value;
    value = '0;
    value[7:0] = status.removed & PATHS;
    value[8] = status.par_removed;
    value[11:9] = status.outcome;
    value[13:12] = status.preempt;
    value[14] = status.preempt_sw;
    value[15] = status.set_aside;
    value[22:16] = status.slots;
    value[24] = status.due;
    value[25] = status.open;
    return value;
  endfunction

  function automatic logic [31:0] auto_report_value(input report_t rx, input report_t tx);
    logic [31:0] value;
    value = '0;
    value[7:0] = rx.rdef & PATHS;
    value[8] = rx.rv;
    value[9] = rx.rt;
    value[23:16] = tx.rdef & PATHS;
    value[24] = tx.rv;
    value[25] = tx.rt;
    return value;
  endfunction

  // Register values after a completed automatic shrink: slots in TX_CONT, members and the
  // parity field in TX_PATHS
  function automatic logic [31:0] auto_updated(input logic [31:0] value, input int index);
    case (index)
      0: return (value & ~32'h0000_007F) | 32'(auto_status.slots);
      1:
      return (value & ~32'h0087_FF00) | (32'(rsz_status.tx_members & PATHS) << 8)
          | (32'(rsz_status.tx_parity.idx) << 16) | (32'(rsz_status.tx_parity.valid) << 23);
      default: return value;
    endcase
  endfunction

  // The seven words that a TOD_SAMPLE read latches, from the interface document's layout
  function automatic void tod_words_of(input tod_sample_t sample, output logic [31:0] words[TOD_WORDS]);
    words[0] = sample.offset[31:0];
    words[1] = sample.offset[63:32];
    words[2] = sample.delay[31:0];
    words[3] = sample.delay[63:32];
    words[4] = {sample.time_ref.frac, sample.time_ref.sec[47:32]};
    words[5] = sample.time_ref.sec[31:0];
    words[6] = sample.time_ref.ns;
  endfunction

  function automatic logic [31:0] model_value(input kind_e kind, input int index);
    logic [31:0] value;
    value = '0;
    case (kind)
      K_ID: value = 32'h424C_494D;
      K_VERSION: value = VERSION_VALUE;
      K_BUILD: value = 32'(NUM_PATHS) | (32'(MAX_SLOTS) << 8);
      K_CTRL: value = 32'(m_ctrl);
      K_RX_STATUS: begin
        value[7:0]   = rx_status.locked & PATHS;
        value[15:8]  = rx_status.in_window & PATHS;
        value[23:16] = rx_status.path_valid & PATHS;
        value[24]    = rx_status.aligned;
        value[25]    = rx_status.decap_locked;
      end
      K_RX_JC: begin
        value[15:0]  = rx_status.rx_cm;
        value[23:16] = rx_status.rx_members & PATHS;
        value[31:24] = rx_status.rx_parity;
      end
      K_RX_JC_SEQ: value[15:0] = m_jc_seq;
      K_EGR_FILL_MAX: value[8:0] = m_egr_fill_max;
      K_RSZ_STATUS: begin
        value[2:0]  = rsz_status.result;
        value[4]    = rsz_status.busy;
        value[5]    = rsz_status.far_busy;
        value[6]    = rsz_status.auto_req;
        value[15:8] = rsz_status.tx_members & PATHS;
        value[23:16] = rsz_status.tx_parity;
      end
      K_RSZ_SLOTS: value[14:0] = rsz_status.slots_now;
      K_AUTO_STATUS: value = auto_status_value(auto_status);
      K_AUTO_REPORT: value = auto_report_value(auto_status.rx_report, tx_report);
      K_TOD_SAMPLE:
      value = {tod_sample.seq, 5'h00, tod_sample.reused, tod_sample.ovr, tod_status.sample_valid,
               5'h00, tod_sample.path};
      K_TOD_WORD: value = m_tod_words[index];
      K_TOD_STATUS: begin
        value[2:0] = tod_status.tx_path;
        value[3]   = tod_status.tx_path_valid;
        value[6:4] = tod_status.rx_path;
        value[7]   = tod_status.rx_path_valid;
        value[8]   = tod_status.meas_valid;
        value[9]   = tod_status.far_on;
      end
      K_STICKY: value = m_sticky[index];
      K_ENABLE: value = m_enable[index];
      K_SHADOW: value = m_shadow[index];
      K_ACTIVE: value = m_active[index];
      K_BLOCK_CNT: value = m_block_cnt[index];
      K_PATH_CNT: value = m_path_cnt[index];
      K_SKEW: value[15:0] = rx_status.locked[index] ? skew[index] : 16'hFFFF;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Events of the cycle in counter order
  function automatic logic [BLOCK_CNTS-1:0] block_events();
    logic done;
    logic refused;
    logic nacked;
    logic timeout;
    if (m_after_pin) return '0;
    done    = rsz_status.result_pulse && rsz_status.result == RSZ_DONE;
    refused = rsz_status.result_pulse && rsz_status.result == RSZ_REFUSED;
    nacked  = rsz_status.result_pulse && rsz_status.result == RSZ_NACKED;
    timeout = rsz_status.result_pulse && rsz_status.result == RSZ_TIMEOUT;
    return {
      tod_evt.step,
      tod_evt.path_diff,
      tod_evt.fwd_mismatch,
      tod_evt.fwd_stale,
      tod_evt.fwd_invalid,
      tod_evt.stamp_path,
      tod_evt.no_stamp,
      tod_evt.msg_drop,
      tod_evt.sample,
      auto_status.evt_preempted,
      auto_status.evt_impossible,
      auto_status.evt_timeout,
      auto_status.evt_nacked,
      auto_status.evt_refused,
      auto_status.evt_done,
      rx_evt.par_unrec,
      rx_evt.par_mismatch,
      timeout,
      nacked,
      refused,
      done,
      rx_evt.realign,
      rx_evt.egress_overflow,
      rx_evt.demap_underflow,
      rx_evt.demap_overflow,
      tx_evt.gmp_underflow,
      tx_evt.gmp_overflow,
      rx_evt.jc_lost,
      rx_evt.hec_err,
      rx_evt.pkt_err,
      tx_evt.pkt_drop,
      rx_evt.pkt_out,
      tx_evt.pkt_in
    };
  endfunction

  function automatic logic [PATH_CNTS-1:0] path_events(input int p);
    if (m_after_pin) return '0;
    return {
      rx_evt.rebuilt[p],
      tx_evt.tx_stuck[p],
      tx_evt.tx_underrun[p],
      rx_evt.out_of_range[p],
      rx_evt.los[p],
      rx_evt.jc_crc_err[p],
      rx_evt.id_mismatch[p],
      rx_evt.align_err[p],
      tx_evt.frame_tx[p],
      rx_evt.frame_rx[p]
    };
  endfunction

  function automatic void sticky_events(output logic [31:0] set[GROUPS]);
    logic [BLOCK_CNTS-1:0] blocks;
    logic [7:0] lock_lost;
    if (m_after_pin) begin
      foreach (set[g]) set[g] = '0;
      return;
    end
    blocks = block_events();
    set[0] = '0;
    set[0][0] = tx_evt.pkt_drop;
    set[0][1] = tx_evt.gmp_overflow;
    set[0][2] = tx_evt.gmp_underflow;
    set[0][3] = rx_evt.demap_overflow;
    set[0][4] = rx_evt.demap_underflow;
    set[0][5] = rx_evt.egress_overflow;
    set[0][6] = rx_evt.pkt_err;
    set[0][7] = rx_evt.hec_err;
    set[0][8] = rx_evt.jc_lost;
    set[0][9] = rx_evt.realign;
    set[0][10] = m_aligned_prev && !rx_status.aligned;
    set[0][11] = !m_aligned_prev && rx_status.aligned;
    set[0][12] = m_decap_prev && !rx_status.decap_locked;
    set[0][16:13] = blocks[15:12];
    set[0][17] = rx_evt.par_mismatch;
    set[0][18] = rx_evt.par_unrec;
    set[0][19] = auto_status.evt_done;
    set[0][20] = auto_status.evt_refused || auto_status.evt_nacked || auto_status.evt_timeout
        || auto_status.evt_impossible;
    set[0][21] = auto_status.evt_set_aside;
    set[0][22] = auto_status.evt_preempted;
    set[0][23] = tod_evt.sample;
    set[0][24] = tod_evt.msg_drop;
    lock_lost = m_locked_prev & ~rx_status.locked;
    set[1] = {rx_evt.out_of_range, rx_evt.los, rx_evt.id_mismatch, lock_lost} & PATHS4;
    set[2] = {rx_evt.align_err, tx_evt.tx_stuck, tx_evt.tx_underrun, rx_evt.jc_crc_err} & PATHS4;
    set[3] = 32'(rx_evt.rebuilt) & PATHS1;
  endfunction

  function automatic void model_step();
    kind_e                  kind;
    int                     index;
    logic  [          31:0] value;
    logic  [          31:0] bytes;
    logic  [          31:0] set       [GROUPS];
    logic  [          31:0] clear     [GROUPS];
    logic  [BLOCK_CNTS-1:0] blocks;
    logic  [ PATH_CNTS-1:0] paths;
    bit                     capture;
    bit                     transfer;
    bit                     cnt_clear;
    bit                     mapped;
    bit                     any_event;
    logic  [           8:0] fill;

    if (!rst_n) begin
      model_reset();
      m_after_pin = 1'b1;
      model_valid = 1'b1;
      e_pready    = 1'b0;
      e_pslverr   = 1'b0;
      e_prdata    = '0;
      e_irq       = 1'b0;
      e_cmd       = '0;
      e_cfg       = regs_to_cfg(m_active);
      e_tod_cfg   = regs_to_tod_cfg(m_active);
      e_tx_rst_n  = 1'b0;
      e_rx_rst_n  = 1'b0;
      return;
    end

    // Setup phases are decoded from the state before this edge
    kind      = decode(paddr, index);
    mapped    = kind != K_UNMAPPED;
    value     = model_value(kind, index);
    capture   = psel && (!penable || !e_pready);
    transfer  = psel && penable && e_pready;
    bytes     = strobe_mask(pstrb);
    blocks    = block_events();
    any_event = |blocks;
    for (int p = 0; p < int'(NUM_PATHS); p++) any_event |= |path_events(p);

    e_prdata  = (capture && !pwrite) ? value : '0;
    e_pslverr = capture && (!mapped || (pwrite && !is_writable(kind)));
    e_cmd     = '0;
    cnt_clear = 1'b0;
    for (int g = 0; g < int'(GROUPS); g++) clear[g] = '0;
    if (capture && !pwrite && kind == K_RX_JC) m_jc_seq = rx_jc_seq;
    if (capture && !pwrite && kind == K_TOD_SAMPLE) begin
      tod_words_of(tod_sample, m_tod_words);
      n_tod_reads++;
    end
    if (capture && !pwrite && (kind == K_BLOCK_CNT || kind == K_PATH_CNT) && any_event) begin
      n_read_with_event++;
    end

    if (transfer && pwrite && is_writable(kind)) begin
      case (kind)
        K_CTRL: if (pstrb[0]) m_ctrl = pwdata[1:0];
        K_CMD:
        if (pstrb[0]) begin
          e_cmd.commit          = pwdata[0];
          e_cmd.seq_preset_load = pwdata[1];
          e_cmd.realign         = pwdata[2];
          cnt_clear             = pwdata[3];
        end
        K_STICKY: clear[index] = pwdata & bytes;
        K_ENABLE:
        m_enable[index] = ((m_enable[index] & ~bytes) | (pwdata & bytes)) & group_mask(index);
        K_SHADOW:
        m_shadow[index] = ((m_shadow[index] & ~bytes) | (pwdata & bytes)) & cfg_mask(index);
        default: ;
      endcase
    end

    // An event wins over the clear of the same cycle
    sticky_events(set);
    for (int g = 0; g < int'(GROUPS); g++) begin
      if ((clear[g] & set[g]) != '0) n_w1c_with_event++;
      m_sticky[g] = (m_sticky[g] & ~clear[g]) | set[g];
    end
    m_locked_prev  = m_after_pin ? '0 : rx_status.locked;
    m_aligned_prev = m_after_pin ? 1'b0 : rx_status.aligned;
    m_decap_prev   = m_after_pin ? 1'b0 : rx_status.decap_locked;

    // A counter clear keeps the event of its own cycle
    if (cnt_clear) begin
      n_clears++;
      if (any_event) n_clear_with_event++;
    end
    fill = m_after_pin ? '0 : egr_fill;
    if (cnt_clear || fill > m_egr_fill_max) m_egr_fill_max = fill;
    for (int i = 0; i < int'(BLOCK_CNTS); i++) begin
      if (cnt_clear) m_block_cnt[i] = 32'(blocks[i]);
      else if (blocks[i] && m_block_cnt[i] != '1) m_block_cnt[i]++;
    end
    for (int p = 0; p < int'(NUM_PATHS); p++) begin
      paths = path_events(p);
      for (int k = 0; k < int'(PATH_CNTS); k++) begin
        if (cnt_clear) m_path_cnt[p*PATH_CNTS+k] = 32'(paths[k]);
        else if (paths[k] && m_path_cnt[p*PATH_CNTS+k] != '1) m_path_cnt[p*PATH_CNTS+k]++;
      end
    end

    if (e_cmd.commit) begin
      n_commits++;
      m_active = m_shadow;
    end

    // The update of a completed automatic shrink comes last and wins over both
    if (auto_status.evt_done && !m_after_pin) begin
      n_auto_updates++;
      if (e_cmd.commit) n_auto_with_commit++;
      if (transfer && pwrite && kind == K_SHADOW && index <= 1 && pstrb != '0) begin
        n_auto_with_write++;
      end
      for (int i = 0; i <= 1; i++) begin
        m_shadow[i] = auto_updated(m_shadow[i], i);
        m_active[i] = auto_updated(m_active[i], i);
      end
    end

    e_pready = 1'b1;
    e_irq    = 1'b0;
    for (int g = 0; g < int'(GROUPS); g++) e_irq |= |(m_sticky[g] & m_enable[g]);
    e_cfg      = regs_to_cfg(m_active);
    e_tod_cfg  = regs_to_tod_cfg(m_active);
    e_tx_rst_n = !m_ctrl[0];
    e_rx_rst_n = !m_ctrl[1];
    m_after_pin = 1'b0;
  endfunction

  // Compare every output in every cycle, then move the model over the edge
  always @(posedge clk) begin
    s_pready   = pready;
    s_prdata   = prdata;
    s_pslverr  = pslverr;
    s_irq      = irq;
    s_cmd      = cmd;
    s_cfg      = cfg;
    s_tod_cfg  = tod_cfg;
    s_tx_rst_n = tx_rst_n;
    s_rx_rst_n = rx_rst_n;
    if (model_valid) begin
      if (pready !== e_pready)
        fail($sformatf("cycle %0d: o_pready %b, expected %b", cycle, pready, e_pready));
      if (pslverr !== e_pslverr) begin
        fail($sformatf(
             "cycle %0d: o_pslverr %b, expected %b (address %h)", cycle, pslverr, e_pslverr, paddr
             ));
      end
      if (prdata !== e_prdata) begin
        fail($sformatf(
             "cycle %0d: o_prdata %h, expected %h (address %h)", cycle, prdata, e_prdata, paddr));
      end
      if (irq !== e_irq) fail($sformatf("cycle %0d: o_irq %b, expected %b", cycle, irq, e_irq));
      if (cmd !== e_cmd) fail($sformatf("cycle %0d: o_cmd %b, expected %b", cycle, cmd, e_cmd));
      if (cfg !== e_cfg) fail($sformatf("cycle %0d: o_cfg %h, expected %h", cycle, cfg, e_cfg));
      if (tod_cfg !== e_tod_cfg)
        fail($sformatf("cycle %0d: o_tod_cfg %h, expected %h", cycle, tod_cfg, e_tod_cfg));
      if (tx_rst_n !== e_tx_rst_n || rx_rst_n !== e_rx_rst_n) begin
        fail($sformatf(
             "cycle %0d: resets tx %b rx %b, expected tx %b rx %b",
             cycle,
             tx_rst_n,
             rx_rst_n,
             e_tx_rst_n,
             e_rx_rst_n
             ));
      end
      n_compares++;
    end
    model_step();
  end

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------

  // Inputs change just after the edge, and outputs are taken as sampled at the edge
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic apb_setup(input bit write, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'($urandom);
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
  endtask

  // Called just after a clock edge, returns just after the edge that ends the transfer
  task automatic apb_finish(output logic [31:0] rdata, output bit err, output int waits);
    penable = 1'b1;
    waits   = 0;
    forever begin
      tick();
      if (s_pready === 1'b1) break;
      waits++;
      if (waits > 4) fail($sformatf("access to %h waits more than 4 cycles", paddr));
    end
    rdata = s_prdata;
    err   = s_pslverr;
    if (pwrite) n_writes++;
    else n_reads++;
    if (err) n_errors++;
    n_waits += waits;
    psel = 1'b0;
    penable = 1'b0;
    pwdata = 32'($urandom);
    paddr = 12'($urandom);
  endtask

  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                              output int waits);
    apb_setup(write, addr, data, strb);
    tick();
    apb_finish(rdata, err, waits);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit          err;
    int          waits;
    apb_transfer(1'b1, addr, data, strb, rdata, err, waits);
    if (err !== expect_err) begin
      fail($sformatf("write of %h to %h: pslverr %b, expected %b", data, addr, err, expect_err));
    end
    if (waits != 0) fail($sformatf("write to %h took %0d wait states", addr, waits));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    bit err;
    int waits;
    apb_transfer(1'b0, addr, '0, '0, data, err, waits);
    if (err !== expect_err) begin
      fail($sformatf("read of %h: pslverr %b, expected %b", addr, err, expect_err));
    end
    if (waits != 0) fail($sformatf("read of %h took %0d wait states", addr, waits));
  endtask

  task automatic check_reg(input logic [11:0] addr, input logic [31:0] expected, input string what,
                           input bit expect_err = 1'b0);
    logic [31:0] data;
    read_reg(addr, data, expect_err);
    if (data !== expected)
      fail($sformatf("%s at %h reads %h, expected %h", what, addr, data, expected));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic hw_reset(input int cycles);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b0;
    idle(cycles);
    rst_n = 1'b1;
    idle(1);
  endtask

  // ---------------------------------------------------------------------------
  // Event and status drivers
  // ---------------------------------------------------------------------------

  bit background;

  task automatic clear_events();
    directed_tx_evt = '0;
    directed_rx_evt = '0;
    directed_rsz_status.result_pulse = 1'b0;
    directed_auto_status.evt_done = 1'b0;
    directed_auto_status.evt_refused = 1'b0;
    directed_auto_status.evt_nacked = 1'b0;
    directed_auto_status.evt_timeout = 1'b0;
    directed_auto_status.evt_impossible = 1'b0;
    directed_auto_status.evt_set_aside = 1'b0;
    directed_auto_status.evt_preempted = 1'b0;
    directed_tod_evt = '0;
  endtask

  // Raise the event of block counter index for the coming cycle
  task automatic block_event(input int index);
    case (index)
      0: directed_tx_evt.pkt_in = 1'b1;
      1: directed_rx_evt.pkt_out = 1'b1;
      2: directed_tx_evt.pkt_drop = 1'b1;
      3: directed_rx_evt.pkt_err = 1'b1;
      4: directed_rx_evt.hec_err = 1'b1;
      5: directed_rx_evt.jc_lost = 1'b1;
      6: directed_tx_evt.gmp_overflow = 1'b1;
      7: directed_tx_evt.gmp_underflow = 1'b1;
      8: directed_rx_evt.demap_overflow = 1'b1;
      9: directed_rx_evt.demap_underflow = 1'b1;
      10: directed_rx_evt.egress_overflow = 1'b1;
      11: directed_rx_evt.realign = 1'b1;
      12, 13, 14, 15: begin
        directed_rsz_status.result_pulse = 1'b1;
        directed_rsz_status.result = rsz_result_e'(index - 12 + int'(RSZ_DONE));
      end
      16: directed_rx_evt.par_mismatch = 1'b1;
      17: directed_rx_evt.par_unrec = 1'b1;
      18: directed_auto_status.evt_done = 1'b1;
      19: directed_auto_status.evt_refused = 1'b1;
      20: directed_auto_status.evt_nacked = 1'b1;
      21: directed_auto_status.evt_timeout = 1'b1;
      22: directed_auto_status.evt_impossible = 1'b1;
      23: directed_auto_status.evt_preempted = 1'b1;
      24: directed_tod_evt.sample = 1'b1;
      25: directed_tod_evt.msg_drop = 1'b1;
      26: directed_tod_evt.no_stamp = 1'b1;
      27: directed_tod_evt.stamp_path = 1'b1;
      28: directed_tod_evt.fwd_invalid = 1'b1;
      29: directed_tod_evt.fwd_stale = 1'b1;
      30: directed_tod_evt.fwd_mismatch = 1'b1;
      31: directed_tod_evt.path_diff = 1'b1;
      32: directed_tod_evt.step = 1'b1;
      default: fail($sformatf("no block event %0d", index));
    endcase
  endtask

  task automatic path_event(input int p, input int index);
    case (index)
      0: directed_rx_evt.frame_rx[p] = 1'b1;
      1: directed_tx_evt.frame_tx[p] = 1'b1;
      2: directed_rx_evt.align_err[p] = 1'b1;
      3: directed_rx_evt.id_mismatch[p] = 1'b1;
      4: directed_rx_evt.jc_crc_err[p] = 1'b1;
      5: directed_rx_evt.los[p] = 1'b1;
      6: directed_rx_evt.out_of_range[p] = 1'b1;
      7: directed_tx_evt.tx_underrun[p] = 1'b1;
      8: directed_tx_evt.tx_stuck[p] = 1'b1;
      9: directed_rx_evt.rebuilt[p] = 1'b1;
      default: fail($sformatf("no path event %0d", index));
    endcase
  endtask

  // Random events and status levels in every cycle while background is set
  always @(posedge clk) begin
    if (background) begin
      logic        [95:0] bits;
      rx_status_t         status;
      rsz_status_t        rsz;
      auto_status_t       auto_value;
      report_t            report;
      bits = {$urandom, $urandom, $urandom} & {$urandom, $urandom, $urandom}
          & {$urandom, $urandom, $urandom};
      random_tx_evt <= tx_evt_t'(bits[$bits(tx_evt_t)-1:0]);
      bits = {$urandom, $urandom, $urandom} & {$urandom, $urandom, $urandom}
          & {$urandom, $urandom, $urandom};
      random_rx_evt <= rx_evt_t'(bits[$bits(rx_evt_t)-1:0]);
      status = random_rx_status;
      if ($urandom_range(15) == 0) status.locked = status.locked ^ (8'(1) << $urandom_range(7));
      if ($urandom_range(31) == 0) status.aligned = !status.aligned;
      if ($urandom_range(31) == 0) status.decap_locked = !status.decap_locked;
      if ($urandom_range(15) == 0) begin
        status.in_window  = 8'($urandom);
        status.path_valid = 8'($urandom);
        status.rx_members = 8'($urandom);
        status.rx_cm      = 16'($urandom);
        status.rx_parity  = par_t'($urandom);
        random_rx_jc_seq <= 16'($urandom);
      end
      // The queue fill moves by a few beats a cycle and only now and then far
      if ($urandom_range(63) == 0) random_egr_fill <= 9'($urandom_range(0, 264));
      else random_egr_fill <= 9'($urandom_range(0, 8)) + random_egr_fill / 2;
      random_rx_status <= status;
      rsz = random_rsz_status;
      rsz.result_pulse = $urandom_range(7) == 0;
      if (rsz.result_pulse) rsz.result = rsz_result_e'($urandom_range(6));
      if ($urandom_range(15) == 0) begin
        rsz.auto_req   = 1'($urandom);
        rsz.busy       = 1'($urandom);
        rsz.far_busy   = 1'($urandom);
        rsz.slots_now  = 15'($urandom);
        rsz.tx_members = 8'($urandom);
        rsz.tx_parity  = par_t'($urandom);
      end
      random_rsz_status <= rsz;

      // Automatic shrink: levels now and then, a completion in one cycle of eight
      auto_value = random_auto_status;
      if ($urandom_range(15) == 0) begin
        auto_value.due         = 1'($urandom);
        auto_value.open        = 1'($urandom);
        auto_value.set_aside   = 1'($urandom);
        auto_value.outcome     = auto_outcome_e'($urandom_range(7));
        auto_value.preempt     = auto_preempt_e'($urandom);
        auto_value.preempt_sw  = 1'($urandom);
        auto_value.removed     = 8'($urandom);
        auto_value.par_removed = 1'($urandom);
        auto_value.slots       = 7'($urandom);
      end
      if ($urandom_range(15) == 0) auto_value.rx_report = report_t'($urandom);
      auto_value.evt_done       = $urandom_range(7) == 0;
      auto_value.evt_refused    = $urandom_range(15) == 0;
      auto_value.evt_nacked     = $urandom_range(15) == 0;
      auto_value.evt_timeout    = $urandom_range(15) == 0;
      auto_value.evt_impossible = $urandom_range(15) == 0;
      auto_value.evt_set_aside  = $urandom_range(15) == 0;
      auto_value.evt_preempted  = $urandom_range(15) == 0;
      random_auto_status <= auto_value;
      report = random_tx_report;
      if ($urandom_range(15) == 0) report = report_t'($urandom);
      random_tx_report <= report;
      if ($urandom_range(7) == 0) random_skew[$urandom_range(MAX_PATHS-1)] <= 16'($urandom);

      // Time of day: a new sample now and then, events one at a time as the unit gives them
      if ($urandom_range(7) == 0)
        random_tod_sample <= tod_sample_t'({$urandom, $urandom, $urandom, $urandom, $urandom,
                                            $urandom, $urandom, $urandom, $urandom});
      if ($urandom_range(15) == 0) random_tod_status <= tod_status_t'($urandom);
      random_tod_evt <= ($urandom_range(3) == 0) ? tod_evt_t'(1 << $urandom_range(TOD_EVT_W - 1)) :
          '0;
    end
  end

  // Inputs of the DUT: the directed values, or the random ones while background is set
  always_comb begin
    tx_evt     = background ? random_tx_evt : directed_tx_evt;
    rx_evt     = background ? random_rx_evt : directed_rx_evt;
    rx_status  = background ? random_rx_status : directed_rx_status;
    rx_jc_seq  = background ? random_rx_jc_seq : directed_rx_jc_seq;
    egr_fill   = background ? random_egr_fill : directed_egr_fill;
    rsz_status = background ? random_rsz_status : directed_rsz_status;
    skew       = background ? random_skew : directed_skew;
    auto_status = background ? random_auto_status : directed_auto_status;
    tx_report  = background ? random_tx_report : directed_tx_report;
    tod_sample = background ? random_tod_sample : directed_tod_sample;
    tod_status = background ? random_tod_status : directed_tod_status;
    tod_evt    = background ? random_tod_evt : directed_tod_evt;
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  function automatic logic [11:0] random_unmapped();
    logic [11:0] addr;
    int          index;
    do addr = 12'($urandom); while (decode(addr, index) != K_UNMAPPED);
    return addr;
  endfunction

  task automatic scenario_reset_values();
    logic [11:0] unmapped[$] = '{
        'h00C,
        'h018,
        'h01C,
        'h084,
        'h0FC,
        'h150,
        'h17C,
        'h1D0,
        'h1FC,
        'h284,
        'h2FC,
        'h300,
        'h3FC,
        'h600,
        'hFFC
    };
    int index;
    hw_reset(3);
    foreach (reg_table[i]) check_reg(reg_table[i].addr, reg_table[i].reset, reg_table[i].name);
    check_reg('h001, 32'h424C_494D, "ID with address bits 1:0 set");
    check_reg('h003, 32'h424C_494D, "ID with address bits 1:0 set");
    for (int p = int'(NUM_PATHS); p < int'(MAX_PATHS); p++)
      unmapped.push_back(12'('h400 + 'h40 * p));
    repeat (40) unmapped.push_back(random_unmapped());
    foreach (unmapped[i]) begin
      if (decode(unmapped[i], index) != K_UNMAPPED) fail($sformatf("%h is mapped", unmapped[i]));
      check_reg(unmapped[i], '0, "unmapped address", 1'b1);
      write_reg(unmapped[i], 32'($urandom), 4'hF, 1'b1);
    end
    foreach (reg_table[i]) check_reg(reg_table[i].addr, reg_table[i].reset, reg_table[i].name);
  endtask

  // RX_JC_SEQ names the frame of the Cm and mask that the last RX_JC read returned,
  // however often the JC changed in between
  task automatic scenario_rx_jc();
    logic [31:0] jc_value;
    hw_reset(2);
    check_reg('h048, '0, "RX_JC_SEQ before any RX_JC read");
    for (int i = 0; i < 8; i++) begin
      directed_rx_status.rx_cm = 16'($urandom);
      directed_rx_status.rx_members = 8'($urandom);
      directed_rx_jc_seq = 16'($urandom);
      directed_rx_status.rx_parity = (i % 2 == 0) ? par_t'($urandom) : '0;
      jc_value = {
        directed_rx_status.rx_parity, directed_rx_status.rx_members & PATHS, directed_rx_status.rx_cm
      };
      idle(1 + i % 3);
      check_reg('h024, jc_value, "RX_JC");
      check_reg('h048, 32'(directed_rx_jc_seq), "RX_JC_SEQ after its RX_JC read");
      directed_rx_status.rx_cm = directed_rx_status.rx_cm + 16'd1;
      directed_rx_jc_seq = directed_rx_jc_seq + 16'd1;
      idle(1);
      check_reg('h048, 32'(directed_rx_jc_seq - 16'd1), "RX_JC_SEQ after a new JC without a read");
      write_reg('h048, '1, 4'hF, 1'b1);
    end
  endtask

  // EGR_FILL_MAX keeps the highest fill and restarts from the fill of the
  // clearing cycle
  task automatic scenario_egr_fill();
    hw_reset(2);
    check_reg('h04C, '0, "EGR_FILL_MAX after reset");
    directed_egr_fill = 9'd17;
    idle(1);
    directed_egr_fill = 9'd5;
    idle(3);
    check_reg('h04C, 32'd17, "EGR_FILL_MAX after a peak of 17");
    directed_egr_fill = 9'd264;
    idle(1);
    directed_egr_fill = 9'd3;
    idle(2);
    check_reg('h04C, 32'd264, "EGR_FILL_MAX after a peak of 264");
    directed_egr_fill = 9'd9;
    write_reg('h014, 32'h8, 4'h1);
    idle(2);
    check_reg('h04C, 32'd9, "EGR_FILL_MAX after a counter clear");
    write_reg('h04C, '1, 4'hF, 1'b1);
    write_reg('h010, 32'h3, 4'h1);
    idle(3);
    write_reg('h010, 32'h0, 4'h1);
    idle(8);
    check_reg('h04C, 32'd9, "EGR_FILL_MAX after the soft resets");
  endtask

  task automatic scenario_access();
    logic [31:0] data;
    logic [31:0] old_value;
    logic [ 3:0] strb;
    hw_reset(2);
    foreach (reg_table[i]) begin
      case (reg_table[i].access)
        ACC_RW: begin
          write_reg(reg_table[i].addr, '1);
          check_reg(reg_table[i].addr, reg_table[i].mask, {reg_table[i].name, " after writing ones"
                    });
          write_reg(reg_table[i].addr, '0);
          check_reg(reg_table[i].addr, '0, {reg_table[i].name, " after writing zeros"});
          repeat (4) begin
            data = 32'($urandom);
            strb = 4'($urandom);
            read_reg(reg_table[i].addr, old_value);
            write_reg(reg_table[i].addr, data, strb);
            check_reg(reg_table[i].addr, ((old_value & ~strobe_mask(strb)) | (data & strobe_mask(
                      strb))) & reg_table[i].mask, {reg_table[i].name, " after a strobed write"});
          end
          write_reg(reg_table[i].addr, reg_table[i].reset);
        end
        ACC_RO: begin
          read_reg(reg_table[i].addr, old_value);
          write_reg(reg_table[i].addr, 32'($urandom), 4'hF, 1'b1);
          write_reg(reg_table[i].addr, '1, 4'hF, 1'b1);
          check_reg(reg_table[i].addr, old_value, {reg_table[i].name, " after a refused write"});
        end
        ACC_W1C: begin
          write_reg(reg_table[i].addr, '1);
          check_reg(reg_table[i].addr, '0, {reg_table[i].name, " with no events"});
        end
        ACC_WO: begin
          write_reg(reg_table[i].addr, 32'hF, 4'h0);
          check_reg(reg_table[i].addr, '0, reg_table[i].name);
          write_reg(reg_table[i].addr, 32'hFFFF_FFF0);
          check_reg(reg_table[i].addr, '0, reg_table[i].name);
        end
        default: fail("unknown access type");
      endcase
    end
    if (n_commits != 0) fail("a CMD write without bits 3:0 issued a commit");
  endtask

  task automatic scenario_commit();
    logic [31:0] values  [CFG_REGS];
    logic [31:0] data;
    cfg_t        old_cfg;
    cfg_t        new_cfg;
    tod_cfg_t    old_tod_cfg;
    tod_cfg_t    new_tod_cfg;
    bit          err;
    int          waits;
    hw_reset(2);
    for (int i = 0; i < int'(CFG_REGS); i++) values[i] = cfg_reset(i);
    if (s_cfg !== regs_to_cfg(values)) fail("o_cfg out of reset differs from the register map");
    if (s_tod_cfg !== regs_to_tod_cfg(values))
      fail("o_tod_cfg out of reset differs from the register map");

    repeat (6) begin
      old_cfg = s_cfg;
      old_tod_cfg = s_tod_cfg;
      for (int i = 0; i < int'(CFG_REGS); i++) begin
        data = 32'($urandom);
        write_reg(12'('h100 + 4 * i), data);
        values[i] = data & cfg_mask(i);
        if (s_cfg !== old_cfg || s_tod_cfg !== old_tod_cfg) fail("o_cfg moved on a shadow write");
        check_reg(12'('h100 + 4 * i), values[i], "shadow after its write");
        read_reg(12'('h180 + 4 * i), data);
        if (data !== regs_to_cfg_reg(old_cfg, old_tod_cfg, i))
          fail("active register moved before the commit");
      end
      new_cfg = regs_to_cfg(values);
      new_tod_cfg = regs_to_tod_cfg(values);

      // The active set and the pulse appear together, one cycle after the access
      apb_setup(1'b1, 'h014, 32'h1, 4'h1);
      tick();
      penable = 1'b1;
      tick();
      if (s_pready !== 1'b1) fail("commit write waited");
      if (s_cmd.commit !== 1'b0 || s_cfg !== old_cfg) fail("commit acted before its access ended");
      psel = 1'b0;
      penable = 1'b0;
      tick();
      if (s_cmd.commit !== 1'b1) fail("no commit pulse in the cycle after the write");
      if (s_cfg !== new_cfg || s_tod_cfg !== new_tod_cfg)
        fail("o_cfg is not the whole shadow set in the commit cycle");
      tick();
      if (s_cmd.commit !== 1'b0) fail("commit pulse longer than one cycle");
      if (s_cfg !== new_cfg || s_tod_cfg !== new_tod_cfg) fail("o_cfg moved after the commit");
      for (int i = 0; i < int'(CFG_REGS); i++) begin
        check_reg(12'('h180 + 4 * i), values[i], "active after the commit");
      end
    end

    // Commands together, alone and without their strobe
    values[0] = 32'($urandom) & cfg_mask(0);
    write_reg('h100, values[0]);
    apb_transfer(1'b1, 'h014, 32'h7, 4'h1, data, err, waits);
    tick();
    if (s_cmd !== cmd_t'(3'b111)) fail($sformatf("CMD 0x7 gave o_cmd %b", s_cmd));
    if (s_cfg !== regs_to_cfg(values)) fail("SEQ_LOAD and REALIGN came without the new values");
    write_reg('h014, 32'h2);
    write_reg('h014, 32'h4);
    write_reg('h014, 32'h8);
    write_reg('h014, 32'hF, 4'hE);
    write_reg('h014, 32'h1);
    write_reg('h014, 32'h0);
    if (n_commits != 8) fail($sformatf("%0d commits seen, 8 written", n_commits));
  endtask

  function automatic logic [31:0] regs_to_cfg_reg(input cfg_t value, input tod_cfg_t tod,
                                                  input int index);
    if (index >= 12) return tod.tod_asym[index-12];
    case (index)
      0: return 32'(value.slots) | (32'(value.slope) << 16);
      1:
      return 32'(value.tx_path_enable) | (32'(value.tx_members) << 8) |
          (32'(value.tx_parity.idx) << 16) | (32'(value.tx_parity.valid) << 23);
      2: return 32'(value.slots_per_path) | (32'(value.cm_step_max) << 16);
      3: return 32'(value.resize_timeout) | (32'(value.switch_lead) << 16);
      4: return 32'(value.seq_preset);
      5:
      return 32'(value.rx_path_enable) | (32'(value.deskew_fixed) << 8) |
          (32'(value.ref_member) << 16);
      6: return 32'(value.lat_words) | (32'(value.lat_frames) << 16);
      7:
      return 32'(value.guard_words) | (32'(value.slew_rows) << 8) |
          (32'(value.align_timeout) << 16);
      8: return 32'(value.los_cycles);
      9: return 32'(value.rr_kp_shift) | (32'(value.rr_ki_shift) << 8);
      10:
      return 32'(value.auto_en) | (32'(value.auto_holdoff) << 8) | (32'(value.auto_slope) << 16);
      11: return 32'(tod.tod_en) | (32'(tod.tod_path) << 8);
      default: return '0;
    endcase
  endfunction

  task automatic pulse_events(input int count, input bit is_path, input int p, input int index);
    repeat (count) begin
      if (is_path) path_event(p, index);
      else block_event(index);
      tick();
      clear_events();
      idle($urandom_range(0, 2));
    end
  endtask

  task automatic scenario_counters();
    int          expected_block[         BLOCK_CNTS];
    int          expected_path [MAX_PATHS*PATH_CNTS];
    int          count;
    logic [31:0] data;
    bit          err;
    int          waits;
    hw_reset(2);

    // Each counter counts its own event
    for (int i = 0; i < int'(BLOCK_CNTS); i++) begin
      expected_block[i] = $urandom_range(1, 12);
      pulse_events(expected_block[i], 1'b0, 0, i);
    end
    for (int p = 0; p < int'(NUM_PATHS); p++) begin
      for (int k = 0; k < int'(PATH_CNTS); k++) begin
        expected_path[p*PATH_CNTS+k] = $urandom_range(1, 6);
        pulse_events(expected_path[p*PATH_CNTS+k], 1'b1, p, k);
      end
    end
    idle(2);
    for (int i = 0; i < int'(BLOCK_CNTS); i++) begin
      check_reg(12'('h200 + 4 * i), expected_block[i], $sformatf("block counter %0d", i));
    end
    for (int p = 0; p < int'(NUM_PATHS); p++) begin
      for (int k = 0; k < int'(PATH_CNTS); k++) begin
        check_reg(12'('h404 + 'h40 * p + 4 * k), expected_path[p*PATH_CNTS+k], $sformatf(
                  "path %0d counter %0d", p, k));
      end
    end

    // Event in the cycle before the setup is in the read
    count = expected_block[0];
    block_event(0);
    tick();
    clear_events();
    apb_transfer(1'b0, 'h200, '0, '0, data, err, waits);
    count++;
    if (data !== count) fail("an event just before the setup cycle is missing from the read");

    // Event in the setup cycle shows in the next read
    apb_setup(1'b0, 'h200, '0, '0);
    block_event(0);
    tick();
    clear_events();
    apb_finish(data, err, waits);
    if (data !== count) fail("an event in the setup cycle changed the read");
    count++;
    check_reg('h200, count, "counter after an event in the setup cycle");

    // Event in the access phase shows in the next read
    apb_setup(1'b0, 'h200, '0, '0);
    tick();
    block_event(0);
    apb_finish(data, err, waits);
    clear_events();
    if (data !== count) fail("an event in the access phase changed the read");
    count++;
    check_reg('h200, count, "counter after an event in the access phase");

    // Soft resets leave the counters alone
    write_reg('h010, 32'h3);
    idle(3);
    write_reg('h010, 32'h0);
    check_reg('h200, count, "counter after the soft resets");

    // Clear with an event in its access phase reads 1
    apb_setup(1'b1, 'h014, 32'h8, 4'h1);
    tick();
    block_event(0);
    path_event(NUM_PATHS - 1, 8);
    apb_finish(data, err, waits);
    clear_events();
    check_reg('h200, 1, "counter cleared in the cycle of its event");
    check_reg('h204, 0, "counter cleared without an event");
    check_reg(12'('h424 + 'h40 * (NUM_PATHS - 1)), 1, "path counter cleared in its event cycle");

    // Clear with an event in its setup cycle reads 0
    apb_setup(1'b1, 'h014, 32'h8, 4'h1);
    block_event(1);
    tick();
    clear_events();
    apb_finish(data, err, waits);
    check_reg('h204, 0, "counter cleared the cycle after its event");

    // Clear with an event in the next cycle reads 1
    apb_transfer(1'b1, 'h014, 32'h8, 4'h1, data, err, waits);
    block_event(2);
    tick();
    clear_events();
    check_reg('h208, 1, "event in the cycle after the clear");
    if (n_clears != 3) fail($sformatf("%0d clears seen, 3 written", n_clears));
  endtask

  // o_irq as sampled at the last edge
  task automatic expect_irq(input logic level, input string what);
    if (s_irq !== level) fail($sformatf("o_irq %b, expected %b %s", s_irq, level, what));
  endtask

  task automatic scenario_sticky_irq();
    // Block counter that shares the event of each of the sticky bits 0 to 9
    int          STICKY_COUNTER[10] = '{2, 6, 7, 8, 9, 10, 3, 4, 5, 11};
    logic [31:0] data;
    bit          err;
    int          waits;
    hw_reset(2);
    write_reg('h034, '1);

    // Each block event sets its bit and raises o_irq in the next cycle
    for (int b = 0; b < 25; b++) begin
      case (b)
        10: begin
          directed_rx_status.aligned = 1'b1;
          tick();
          tick();
          write_reg('h030, 32'(1) << 11);
          directed_rx_status.aligned = 1'b0;
        end
        11: directed_rx_status.aligned = 1'b1;
        12: begin
          directed_rx_status.decap_locked = 1'b1;
          tick();
          directed_rx_status.decap_locked = 1'b0;
        end
        13, 14, 15, 16: block_event(CNT_RSZ_DONE + b - 13);
        17, 18: block_event(CNT_PAR_MISMATCH + b - 17);
        19: block_event(CNT_AUTO_DONE);
        20: block_event(CNT_AUTO_DONE + 1 + $urandom_range(3));
        21: directed_auto_status.evt_set_aside = 1'b1;
        22: block_event(CNT_AUTO_DONE + 5);
        23, 24: block_event(CNT_TOD_SAMPLES + b - 23);
        default: block_event(STICKY_COUNTER[b]);
      endcase
      tick();
      expect_irq(1'b0, $sformatf("in the cycle of block event %0d", b));
      clear_events();
      tick();
      expect_irq(1'b1, $sformatf("after block event %0d", b));
      check_reg('h030, 32'(1) << b, $sformatf("IRQ_STATUS after event %0d", b));
      apb_setup(1'b1, 'h030, 32'(1) << b, 4'hF);
      tick();
      apb_finish(data, err, waits);
      expect_irq(1'b1, "in the cycle of the clearing write");
      tick();
      expect_irq(1'b0, "after the clearing write");
    end
    directed_rx_status.aligned = 1'b0;
    idle(2);
    write_reg('h030, '1);

    // Resize results that are not final set nothing
    for (int r = 0; r <= 1; r++) begin
      directed_rsz_status.result_pulse = 1'b1;
      directed_rsz_status.result = rsz_result_e'(r);
      tick();
      clear_events();
    end
    idle(1);
    check_reg('h030, '0, "IRQ_STATUS after idle and busy results");

    // The event of a clearing cycle keeps its bit, and strobes limit the clear
    block_event(STICKY_COUNTER[0]);
    block_event(STICKY_COUNTER[1]);
    tick();
    clear_events();
    apb_setup(1'b1, 'h030, '1, 4'hF);
    tick();
    block_event(STICKY_COUNTER[0]);
    apb_finish(data, err, waits);
    clear_events();
    check_reg('h030, 32'h1, "IRQ_STATUS cleared in the cycle of an event");
    expect_irq(1'b1, "with a bit that survived its clear");
    block_event(CNT_RSZ_DONE);
    tick();
    clear_events();
    idle(1);
    write_reg('h030, '1, 4'h1);
    check_reg('h030, 32'h0000_2000, "IRQ_STATUS after a clear of byte 0 only");
    write_reg('h030, '1, 4'hD);
    check_reg('h030, 32'h0000_2000, "IRQ_STATUS after a clear with byte 1 masked");

    // Enables gate the interrupt
    write_reg('h034, '0);
    tick();
    expect_irq(1'b0, "with every enable off");
    write_reg('h034, 32'h0000_2000);
    expect_irq(1'b0, "in the cycle of the enabling write");
    tick();
    expect_irq(1'b1, "after the enabling write");
    write_reg('h030, '1);
    tick();
    expect_irq(1'b0, "after the last pending bit was cleared");

    // Per-path causes, including paths that are absent
    write_reg('h03C, '1);
    write_reg('h044, '1);
    write_reg('h054, '1);
    check_reg('h03C, PATHS4, "PATH_IRQ_ENABLE0");
    check_reg('h054, PATHS1, "PATH_IRQ_ENABLE2");
    for (int p = 0; p < int'(MAX_PATHS); p++) begin
      directed_rx_status.locked[p] = 1'b1;
      tick();
      directed_rx_status.locked[p] = 1'b0;
      directed_rx_evt.id_mismatch[p] = 1'b1;
      directed_rx_evt.los[p] = 1'b1;
      directed_rx_evt.out_of_range[p] = 1'b1;
      directed_rx_evt.jc_crc_err[p] = 1'b1;
      directed_tx_evt.tx_underrun[p] = 1'b1;
      directed_tx_evt.tx_stuck[p] = 1'b1;
      directed_rx_evt.align_err[p] = 1'b1;
      directed_rx_evt.rebuilt[p] = 1'b1;
      tick();
      clear_events();
      tick();
      expect_irq(p < int'(NUM_PATHS), $sformatf("after the events of path %0d", p));
      data = (p < int'(NUM_PATHS)) ? {4{8'(1) << p}} : '0;
      check_reg('h038, data, $sformatf("PATH_IRQ_STATUS0 for path %0d", p));
      check_reg('h040, data, $sformatf("PATH_IRQ_STATUS1 for path %0d", p));
      check_reg('h050, data & 32'hFF, $sformatf("PATH_IRQ_STATUS2 for path %0d", p));
      write_reg('h038, '1);
      write_reg('h040, '1);
      idle(1);
      expect_irq(p < int'(NUM_PATHS), $sformatf("with only REBUILT of path %0d pending", p));
      write_reg('h050, '1);
      idle(1);
      expect_irq(1'b0, $sformatf("after clearing path %0d", p));
    end

    // REBUILT alone, gated by its own enable and kept by an event in its clearing cycle
    write_reg('h03C, '0);
    write_reg('h044, '0);
    write_reg('h054, '0);
    directed_rx_evt.rebuilt = '1;
    tick();
    clear_events();
    tick();
    expect_irq(1'b0, "with REBUILT pending and its enables off");
    check_reg('h050, PATHS1, "PATH_IRQ_STATUS2 after REBUILT on every path");
    write_reg('h054, 32'h1);
    tick();
    expect_irq(1'b1, "with REBUILT of path 0 enabled");
    apb_setup(1'b1, 'h050, '1, 4'h1);
    tick();
    directed_rx_evt.rebuilt[0] = 1'b1;
    apb_finish(data, err, waits);
    clear_events();
    check_reg('h050, 32'h1, "PATH_IRQ_STATUS2 cleared in the cycle of a REBUILT event");
    write_reg('h050, '1, 4'hE);
    check_reg('h050, 32'h1, "PATH_IRQ_STATUS2 after a clear with byte 0 masked");
    write_reg('h050, 32'h1);
    tick();
    expect_irq(1'b0, "after REBUILT of path 0 was cleared");
    if (n_w1c_with_event == 0) fail("no clear met its event");
  endtask

  // Parity member fields, counters and holes, with values built from the field positions
  // of the register map
  task automatic scenario_parity();
    logic [31:0] expected;
    logic [31:0] data;
    int          events;
    int          last_path;
    hw_reset(2);
    last_path = int'(NUM_PATHS) - 1;
    check_reg('h004, (32'd1 << 8) | 32'd3, "VERSION");

    // PAR_EN and PAR_IDX through the shadow, the commit and the active copy
    expected = 32'(PATHS) | (32'(PATHS & 8'h0F) << 8) | (32'(last_path) << 16) | (32'd1 << 23);
    write_reg('h104, expected | 32'h0078_0000);
    check_reg('h104, expected, "shadow TX_PATHS with the reserved bits 22:19 written");
    check_reg('h184, '0, "active TX_PATHS before the commit");
    write_reg('h014, 32'h1);
    tick();
    if (s_cfg.tx_parity !== par_t'({1'b1, 4'h0, 3'(last_path)})) begin
      fail($sformatf("o_cfg.tx_parity %h after the commit", s_cfg.tx_parity));
    end
    check_reg('h184, expected, "active TX_PATHS after the commit");
    write_reg('h184, '1, 4'hF, 1'b1);
    write_reg('h104, 32'h0007_0000, 4'h4);
    expected = (expected & ~32'h0087_0000) | 32'h0007_0000;
    check_reg('h104, expected, "shadow TX_PATHS with PAR_IDX 7 and PAR_EN clear");
    write_reg('h014, 32'h1);
    tick();
    if (s_cfg.tx_parity !== par_t'({1'b0, 4'h0, 3'd7})) begin
      fail($sformatf("o_cfg.tx_parity %h with PAR_IDX of a path that may be absent",
                     s_cfg.tx_parity));
    end

    // Parity fields of the receive JC and of the resize status
    directed_rx_status.rx_parity = par_t'({1'b1, 4'h0, 3'd5});
    directed_rx_status.rx_members = 8'h0F;
    directed_rx_status.rx_cm = 16'd3865;
    directed_rsz_status.tx_parity = par_t'({1'b1, 4'h0, 3'd2});
    directed_rsz_status.tx_members = 8'h03;
    idle(1);
    check_reg('h024, (32'h85 << 24) | (32'(8'h0F & PATHS) << 16) | 32'd3865, "RX_JC");
    check_reg('h028, (32'h82 << 16) | (32'(8'h03 & PATHS) << 8), "RSZ_STATUS");
    directed_rx_status.rx_parity = '0;
    directed_rsz_status.tx_parity = '0;
    idle(1);
    check_reg('h024, (32'(8'h0F & PATHS) << 16) | 32'd3865, "RX_JC without parity");
    check_reg('h028, 32'(8'h03 & PATHS) << 8, "RSZ_STATUS without parity");

    // New counters at 0x240, 0x244 and path offset 0x28
    events = $urandom_range(2, 9);
    pulse_events(events, 1'b0, 0, CNT_PAR_MISMATCH);
    pulse_events(events + 1, 1'b0, 0, CNT_PAR_MISMATCH + 1);
    for (int p = 0; p < int'(NUM_PATHS); p++) pulse_events(p + 1, 1'b1, p, PCNT_REBUILT);
    idle(2);
    check_reg('h240, 32'(events), "PAR_MISMATCH counter");
    check_reg('h244, 32'(events + 1), "PAR_UNREC counter");
    for (int p = 0; p < int'(NUM_PATHS); p++) begin
      check_reg(12'('h428 + 'h40 * p), 32'(p + 1), $sformatf("REBUILT counter of path %0d", p));
      check_reg(12'('h42C + 'h40 * p), '0, $sformatf("reserved word 0x2C of path %0d", p));
      write_reg(12'('h428 + 'h40 * p), '1, 4'hF, 1'b1);
    end
    check_reg('h030, (32'd1 << 17) | (32'd1 << 18), "IRQ_STATUS after the parity events");
    check_reg('h050, PATHS1, "PATH_IRQ_STATUS2 after the REBUILT events");
    write_reg('h240, '1, 4'hF, 1'b1);
    write_reg('h014, 32'h8);
    check_reg('h240, '0, "PAR_MISMATCH after a counter clear");
    check_reg('h244, '0, "PAR_UNREC after a counter clear");
    check_reg(12'('h428 + 'h40 * last_path), '0, "REBUILT after a counter clear");

    // Holes after the last registers
    check_reg('h084, '0, "hole after TOD_STATUS", 1'b1);
    write_reg('h084, '1, 4'hF, 1'b1);
    check_reg('h284, '0, "hole after the block counters", 1'b1);
    write_reg('h284, '1, 4'hF, 1'b1);
    read_reg('h244, data);
    if (data !== '0) fail("PAR_UNREC moved on the refused writes");
  endtask

  // Pulse the automatic shrink's event e (done, refused, NACKed, timed out, impossible, set aside,
  // preempted) for one cycle
  task automatic auto_event(input int e);
    case (e)
      0: directed_auto_status.evt_done = 1'b1;
      1: directed_auto_status.evt_refused = 1'b1;
      2: directed_auto_status.evt_nacked = 1'b1;
      3: directed_auto_status.evt_timeout = 1'b1;
      4: directed_auto_status.evt_impossible = 1'b1;
      5: directed_auto_status.evt_set_aside = 1'b1;
      6: directed_auto_status.evt_preempted = 1'b1;
      default: fail($sformatf("no automatic event %0d", e));
    endcase
    tick();
    clear_events();
  endtask

  // Completion of an automatic shrink with the given target, in the access phase of a write
  // when write is set
  task automatic auto_done_with(input logic [6:0] slots, input logic [7:0] members,
                                input par_t parity, input bit write, input logic [11:0] addr = '0,
                                input logic [31:0] data = '0, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit          err;
    int          waits;
    directed_auto_status.slots    = slots;
    directed_rsz_status.tx_members = members;
    directed_rsz_status.tx_parity = parity;
    if (write) begin
      apb_setup(1'b1, addr, data, strb);
      tick();
      directed_auto_status.evt_done = 1'b1;
      apb_finish(rdata, err, waits);
      if (err || waits != 0) fail($sformatf("write to %h beside a completed shrink", addr));
    end else begin
      directed_auto_status.evt_done = 1'b1;
      tick();
    end
    clear_events();
  endtask

  // Register values after the update, from the field positions of the register map
  function automatic logic [31:0] cont_after(input logic [31:0] value, input logic [6:0] slots);
    return {value[31:7], slots};
  endfunction

  function automatic logic [31:0] paths_after(input logic [31:0] value, input logic [7:0] members,
                                              input par_t parity);
    logic [31:0] result;
    result        = value;
    result[15:8]  = members & PATHS;
    result[18:16] = parity.idx;
    result[23]    = parity.valid;
    return result;
  endfunction

  task automatic check_cfg_target(input logic [6:0] slots, input logic [7:0] members,
                                  input par_t parity, input string what);
    if (s_cfg.slots !== slots || s_cfg.tx_members !== (members & PATHS)
        || s_cfg.tx_parity !== par_t'({parity.valid, 4'h0, parity.idx})) begin
      fail($sformatf("o_cfg slots %0d members %h parity %h %s", s_cfg.slots, s_cfg.tx_members,
                     s_cfg.tx_parity, what));
    end
  endtask

  // Automatic shrink: TX_AUTO, the status views, the sticky bits and counters, and the update of
  // both configuration sets by a completed shrink, alone and beside a shadow write or a commit
  task automatic scenario_auto();
    logic [31:0] expected;
    logic [31:0] data;
    logic [31:0] cont;
    logic [31:0] paths;
    logic [31:0] capacity;
    logic [31:0] active_cont;
    logic [31:0] active_paths;
    logic [31:0] shadow_paths;
    par_t        parity;
    int          last_path;
    int          events    [7];
    int          sticky_bit[7] = '{19, 20, 20, 20, 20, 21, 22};
    bit          err;
    int          waits;
    hw_reset(2);
    last_path = int'(NUM_PATHS) - 1;

    // TX_AUTO from reset through the shadow and a commit
    check_reg('h128, 32'h0100_0800, "shadow TX_AUTO after reset");
    check_reg('h1A8, 32'h0100_0800, "active TX_AUTO after reset");
    if (s_cfg.auto_en !== 1'b0 || s_cfg.auto_holdoff !== 8'd8 || s_cfg.auto_slope !== 9'd256) begin
      fail("o_cfg automatic fields after reset");
    end
    write_reg('h128, '1);
    check_reg('h128, 32'h01FF_FF01, "shadow TX_AUTO after writing ones");
    check_reg('h1A8, 32'h0100_0800, "active TX_AUTO before the commit");
    write_reg('h014, 32'h1);
    tick();
    if (s_cfg.auto_en !== 1'b1 || s_cfg.auto_holdoff !== 8'hFF || s_cfg.auto_slope !== 9'h1FF) begin
      fail("o_cfg automatic fields after committing ones");
    end
    check_reg('h1A8, 32'h01FF_FF01, "active TX_AUTO after the commit");
    write_reg('h128, 32'h0000_0000, 4'h2);
    write_reg('h128, 32'h0040_0000, 4'h4);
    check_reg('h128, 32'h0140_0001, "shadow TX_AUTO after strobed writes of bytes 1 and 2");
    write_reg('h128, 32'h0000_0000, 4'h8);
    check_reg('h128, 32'h0040_0001, "shadow TX_AUTO after a strobed write of byte 3");
    write_reg('h1A8, '0, 4'hF, 1'b1);
    write_reg('h014, 32'h1);
    tick();
    if (s_cfg.auto_en !== 1'b1 || s_cfg.auto_holdoff !== 8'd0 || s_cfg.auto_slope !== 9'd64) begin
      fail("o_cfg automatic fields after the second commit");
    end

    // Status views of random inputs, with fields of absent paths reading zero
    repeat (16) begin
      directed_auto_status.due         = 1'($urandom);
      directed_auto_status.open        = 1'($urandom);
      directed_auto_status.set_aside   = 1'($urandom);
      directed_auto_status.outcome     = auto_outcome_e'($urandom_range(6));
      directed_auto_status.preempt     = auto_preempt_e'($urandom);
      directed_auto_status.preempt_sw  = 1'($urandom);
      directed_auto_status.removed     = 8'($urandom);
      directed_auto_status.par_removed = 1'($urandom);
      directed_auto_status.slots       = 7'($urandom);
      directed_auto_status.rx_report   = report_t'($urandom);
      directed_tx_report               = report_t'($urandom);
      idle(1);
      expected = 32'(directed_auto_status.removed & PATHS)
          | (32'(directed_auto_status.par_removed) << 8)
          | (32'(directed_auto_status.outcome) << 9) | (32'(directed_auto_status.preempt) << 12)
          | (32'(directed_auto_status.preempt_sw) << 14)
          | (32'(directed_auto_status.set_aside) << 15) | (32'(directed_auto_status.slots) << 16)
          | (32'(directed_auto_status.due) << 24) | (32'(directed_auto_status.open) << 25);
      check_reg('h058, expected, "AUTO_STATUS");
      expected = 32'(directed_auto_status.rx_report.rdef & PATHS)
          | (32'(directed_auto_status.rx_report.rv) << 8)
          | (32'(directed_auto_status.rx_report.rt) << 9)
          | (32'(directed_tx_report.rdef & PATHS) << 16) | (32'(directed_tx_report.rv) << 24)
          | (32'(directed_tx_report.rt) << 25);
      check_reg('h05C, expected, "AUTO_REPORT");
      write_reg(12'($urandom_range(1) ? 'h058 : 'h05C), '1, 4'hF, 1'b1);
    end
    directed_auto_status = '0;
    directed_tx_report   = '0;
    idle(1);
    check_reg('h058, '0, "AUTO_STATUS with its inputs at zero");
    check_reg('h05C, '0, "AUTO_REPORT with its inputs at zero");

    // The AUTO bit and RESULT 6 of RSZ_STATUS. A PREEMPTED result pulse alone sets nothing,
    // because the preemption is counted from its own event.
    directed_rsz_status.auto_req = 1'b1;
    directed_rsz_status.busy     = 1'b1;
    directed_rsz_status.result   = RSZ_PREEMPTED;
    idle(1);
    check_reg('h028, 32'h0000_0056, "RSZ_STATUS of a preempted automatic request");
    directed_rsz_status.busy = 1'b0;
    directed_rsz_status.result_pulse = 1'b1;
    tick();
    clear_events();
    directed_rsz_status.auto_req = 1'b0;
    idle(1);
    check_reg('h028, 32'h0000_0006, "RSZ_STATUS of a preempted request of software");
    check_reg('h030, '0, "IRQ_STATUS after a PREEMPTED result pulse");
    for (int i = 12; i < int'(BLOCK_CNTS); i++) begin
      check_reg(12'('h200 + 4 * i), '0, $sformatf("block counter %0d after the result pulse", i));
    end

    // Each event counts in its counter and sets its sticky bit, and the report set aside
    // counts nowhere
    write_reg('h034, 32'h0078_0000);
    for (int e = 0; e < 7; e++) begin
      events[e] = $urandom_range(1, 7);
      repeat (events[e]) begin
        auto_event(e);
        idle($urandom_range(0, 2));
      end
      idle(1);
      expect_irq(1'b1, $sformatf("after automatic event %0d", e));
      check_reg('h030, 32'(1) << sticky_bit[e], $sformatf("IRQ_STATUS after automatic event %0d", e));
      write_reg('h034, 32'h0078_0000 & ~(32'(1) << sticky_bit[e]));
      tick();
      expect_irq(1'b0, $sformatf("with the enable of automatic event %0d off", e));
      write_reg('h034, 32'h0078_0000);
      write_reg('h030, 32'(1) << sticky_bit[e]);
      tick();
      expect_irq(1'b0, $sformatf("after clearing automatic event %0d", e));
    end
    check_reg('h248, 32'(events[0]), "AUTO_DONE counter");
    check_reg('h24C, 32'(events[1]), "AUTO_REFUSED counter");
    check_reg('h250, 32'(events[2]), "AUTO_NACKED counter");
    check_reg('h254, 32'(events[3]), "AUTO_TIMEOUT counter");
    check_reg('h258, 32'(events[4]), "AUTO_IMPOSSIBLE counter");
    check_reg('h25C, 32'(events[6]), "RSZ_PREEMPTED counter");
    for (int i = 0; i < int'(CNT_AUTO_DONE); i++) begin
      check_reg(12'('h200 + 4 * i), '0, $sformatf("block counter %0d after the automatic events",
                                                  i));
    end
    write_reg('h25C, '1, 4'hF, 1'b1);

    // A clear keeps the event of its own cycle
    apb_setup(1'b1, 'h014, 32'h8, 4'h1);
    tick();
    directed_auto_status.evt_preempted = 1'b1;
    apb_finish(data, err, waits);
    clear_events();
    for (int i = 0; i < 5; i++) check_reg(12'('h248 + 4 * i), '0, "counter after a clear");
    check_reg('h25C, 32'd1, "RSZ_PREEMPTED after a clear in the cycle of its event");
    write_reg('h030, '1);

    // Configuration in force: 80 slots, every path but the last a member, parity on the last
    cont = 32'h0100_0050;
    paths = 32'(PATHS) | (32'(PATHS & ~(8'd1 << last_path)) << 8) | (32'(last_path) << 16)
        | (32'd1 << 23);
    write_reg('h100, cont);
    write_reg('h104, paths);
    write_reg('h014, 32'h1);
    idle(2);
    paths = paths & cfg_mask(1);

    // A completed shrink alone rewrites both sets without a commit pulse
    parity = par_t'({1'b1, 4'h0, 3'(last_path)});
    auto_done_with(7'd68, 8'hF6, parity, 1'b0);
    if (s_cmd !== '0) fail("command pulse in the cycle of a completed shrink");
    tick();
    if (s_cmd !== '0) fail("command pulse after a completed shrink");
    check_cfg_target(7'd68, 8'hF6, parity, "after a completed shrink");
    check_reg('h100, cont_after(cont, 7'd68), "shadow TX_CONT after a completed shrink");
    check_reg('h180, cont_after(cont, 7'd68), "active TX_CONT after a completed shrink");
    check_reg('h104, paths_after(paths, 8'hF6, parity), "shadow TX_PATHS after a completed shrink");
    check_reg('h184, paths_after(paths, 8'hF6, parity), "active TX_PATHS after a completed shrink");
    check_reg('h108, cfg_reset(2), "shadow TX_CAPACITY after a completed shrink");
    check_reg('h128, 32'h0040_0001, "shadow TX_AUTO after a completed shrink");

    // A parity removal clears PAR_EN and PAR_IDX
    auto_done_with(7'd68, 8'hF6, '0, 1'b0);
    shadow_paths = paths_after(paths, 8'hF6, '0);
    check_reg('h104, shadow_paths, "shadow TX_PATHS after a parity removal");
    check_reg('h184, shadow_paths, "active TX_PATHS after a parity removal");

    // An update in the setup cycle of a read shows in the next read
    apb_setup(1'b0, 'h100, '0, '0);
    directed_auto_status.slots = 7'd40;
    directed_auto_status.evt_done = 1'b1;
    tick();
    clear_events();
    apb_finish(data, err, waits);
    if (data !== cont_after(cont, 7'd68)) fail("a read saw an update of its setup cycle");
    check_reg('h100, cont_after(cont, 7'd40), "shadow TX_CONT read after the update");

    // Shadow write of TX_CONT at the same edge: the write keeps the slope, the update the slots
    active_cont = cont_after(cont, 7'd40);
    auto_done_with(7'd30, 8'hF6, '0, 1'b1, 'h100, 32'h0080_0020);
    check_reg('h100, 32'h0080_001E, "shadow TX_CONT written beside a completed shrink");
    check_reg('h180, cont_after(active_cont, 7'd30), "active TX_CONT beside a shadow write");

    // Shadow write of TX_PATHS at the same edge: the write keeps the enables only
    data = 32'h0082_FF0F | 32'hFF00_0000;
    auto_done_with(7'd30, 8'h3C, par_t'({1'b1, 4'hF, 3'd1}), 1'b1, 'h104, data);
    parity = par_t'({1'b1, 4'h0, 3'd1});
    shadow_paths = paths_after(data & cfg_mask(1), 8'h3C, parity);
    active_paths = paths_after(paths, 8'h3C, parity);
    check_reg('h104, shadow_paths, "shadow TX_PATHS written beside a completed shrink");
    check_reg('h184, active_paths, "active TX_PATHS beside a shadow write");
    tick();
    check_cfg_target(7'd30, 8'h3C, parity, "after an update beside a shadow write");

    // The same with only the member byte strobed
    auto_done_with(7'd30, 8'h1C, parity, 1'b1, 'h104, 32'h0000_FF00, 4'h2);
    shadow_paths = paths_after(shadow_paths, 8'h1C, parity);
    check_reg('h104, shadow_paths, "shadow TX_PATHS after a member write beside the update");

    // Commit at the same edge: other fields from the shadow, the target from the update
    capacity = 32'h0020_0090;
    write_reg('h100, 32'h0040_000A);
    write_reg('h104, 32'h0000_FFFF);
    write_reg('h108, capacity);
    parity = '0;
    auto_done_with(7'd50, 8'h3C, parity, 1'b1, 'h014, 32'h1, 4'h1);
    tick();
    if (s_cmd.commit !== 1'b1) fail("no commit pulse after a commit beside a completed shrink");
    check_cfg_target(7'd50, 8'h3C, parity, "in the commit cycle beside the update");
    if (s_cfg.slope !== 9'd64 || s_cfg.slots_per_path !== 8'h90 || s_cfg.cm_step_max !== 12'h20
        || s_cfg.tx_path_enable !== PATHS) begin
      fail("a commit beside the update lost other fields of the shadow");
    end
    check_reg('h100, 32'h0040_0032, "shadow TX_CONT after a commit beside the update");
    check_reg('h180, 32'h0040_0032, "active TX_CONT after a commit beside the update");
    check_reg('h104, paths_after(32'h0000_FFFF & cfg_mask(1), 8'h3C, parity),
              "shadow TX_PATHS after a commit beside the update");
    check_reg('h184, paths_after(32'h0000_FFFF & cfg_mask(1), 8'h3C, parity),
              "active TX_PATHS after a commit beside the update");
    check_reg('h188, capacity, "active TX_CAPACITY after a commit beside the update");

    // A later commit of another field keeps the removed paths out
    write_reg('h10C, 32'h0005_0080);
    write_reg('h014, 32'h1);
    tick();
    check_cfg_target(7'd50, 8'h3C, parity, "after a later commit of TX_RESIZE");
    if (s_cfg.resize_timeout !== 16'h0080 || s_cfg.switch_lead !== 4'd5) fail("TX_RESIZE commit");
    if (n_auto_updates != events[0] + 7) begin
      fail($sformatf("%0d automatic updates seen, %0d made", n_auto_updates, events[0] + 7));
    end
    if (n_auto_with_write != 3 || n_auto_with_commit != 1) begin
      fail($sformatf("%0d updates beside a shadow write and %0d beside a commit",
                     n_auto_with_write, n_auto_with_commit));
    end
  endtask

  task automatic scenario_soft_reset();
    logic [31:0] data;
    bit          err;
    int          waits;
    hw_reset(2);
    write_reg('h100, 32'h0100_0020);
    write_reg('h034, '1);
    pulse_events(3, 1'b0, 0, 0);
    pulse_events(1, 1'b0, 0, 2);

    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      logic [1:0] bits;
      bits = (bit_index == 2) ? 2'b11 : 2'(1 << bit_index);

      // Enter the soft reset in the cycle after the write
      apb_setup(1'b1, 'h010, 32'(bits), 4'h1);
      tick();
      apb_finish(data, err, waits);
      if (s_tx_rst_n !== 1'b1 || s_rx_rst_n !== 1'b1) fail("soft reset before its write ended");
      tick();
      if (s_tx_rst_n !== !bits[0] || s_rx_rst_n !== !bits[1])
        fail("soft reset missing after its write");

      // The register block keeps working, with no wait state
      check_reg('h010, 32'(bits), "CTRL in soft reset");
      check_reg('h200, 32'(3 + bit_index), "counter in soft reset");
      check_reg('h030, 32'h1, "IRQ_STATUS in soft reset");
      write_reg('h014, 32'h7);
      tick();
      if (s_cmd !== cmd_t'(3'b111)) fail("commands not issued during a soft reset");
      pulse_events(1, 1'b0, 0, 0);
      idle($urandom_range(0, 5));
      write_reg('h010, 32'h3, 4'h0);
      check_reg('h010, 32'(bits), "CTRL after a write without strobes");

      // Leave it and access in the first cycle after
      apb_setup(1'b1, 'h010, 32'h0, 4'h1);
      tick();
      apb_finish(data, err, waits);
      if (s_tx_rst_n !== !bits[0] || s_rx_rst_n !== !bits[1]) fail("soft reset ended early");
      apb_setup(1'b0, 'h200, '0, '0);
      tick();
      if (s_tx_rst_n !== 1'b1 || s_rx_rst_n !== 1'b1)
        fail("soft reset did not end after its write");
      apb_finish(data, err, waits);
      if (waits != 0 || err || data !== 32'(4 + bit_index)) begin
        fail("access in the first cycle after the soft reset");
      end
      check_reg('h180, 32'h0100_0020, "active set after a soft reset");
    end
    idle(2);
    if (n_waits != 0) fail("soft resets caused wait states");
  endtask

  task automatic scenario_hw_reset();
    logic [31:0] data;
    bit          err;
    int          waits;
    for (int length = 1; length <= 4; length += 3) begin
      hw_reset(2);
      write_reg('h100, 32'h0100_0030);
      write_reg('h014, 32'h1);
      write_reg('h034, '1);
      write_reg('h010, 32'h3);
      pulse_events(2, 1'b0, 0, 3);
      pulse_events(2, 1'b1, 0, 0);
      if (s_irq !== 1'b1 || s_tx_rst_n !== 1'b0) fail("set-up before the reset failed");

      // Reset in an idle cycle
      rst_n = 1'b0;
      tick();
      repeat (length - 1) tick();
      rst_n = 1'b1;
      tick();
      if (s_pready !== 1'b0 || s_tx_rst_n !== 1'b0 || s_rx_rst_n !== 1'b0 || s_irq !== 1'b0) begin
        fail("outputs in the cycle after the reset");
      end
      if (s_cfg !== regs_to_cfg_reset()) fail("o_cfg after the reset");
      tick();
      if (s_pready !== 1'b1 || s_tx_rst_n !== 1'b1 || s_rx_rst_n !== 1'b1)
        fail("reset did not end");
      foreach (reg_table[i]) check_reg(reg_table[i].addr, reg_table[i].reset, reg_table[i].name);
    end

    // A reset in the setup cycle gives one wait state, then the read completes
    write_reg('h108, 32'h0000_0101);
    apb_setup(1'b0, 'h108, '0, '0);
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    apb_finish(data, err, waits);
    if (waits != 1 || err || data !== cfg_reset(2)) fail("read across a reset in its setup cycle");

    // The same for a write
    apb_setup(1'b1, 'h108, 32'h0055_0011, 4'hF);
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    apb_finish(data, err, waits);
    if (waits != 1 || err) fail("write across a reset in its setup cycle");
    check_reg('h108, 32'h0055_0011, "write completed after a wait state");

    // A reset in the access phase ends the transfer and loses the write
    apb_setup(1'b1, 'h108, 32'h0000_0022, 4'hF);
    tick();
    rst_n = 1'b0;
    apb_finish(data, err, waits);
    rst_n = 1'b1;
    if (waits != 0) fail("a reset in the access phase added a wait state");
    apb_setup(1'b0, 'h108, '0, '0);
    tick();
    apb_finish(data, err, waits);
    if (waits != 0 || data !== cfg_reset(2)) fail("read in the first cycle after the reset");

    // Access phase in the first cycle after the reset
    write_reg('h034, 32'h5);
    apb_setup(1'b0, 'h000, '0, '0);
    rst_n = 1'b0;
    tick();
    rst_n   = 1'b1;
    penable = 1'b1;
    tick();
    if (s_pready !== 1'b0) fail("o_pready high in the first cycle after the reset");
    apb_finish(data, err, waits);
    if (waits != 0 || data !== 32'h424C_494D)
      fail("access phase in the first cycle after the reset");
    check_reg('h034, '0, "IRQ_ENABLE after the reset");
  endtask

  // One cycle with the reset pin low. The caller's inputs then fall in the cycle right after
  // it, in which the datapaths still show what they held before the pulse.
  task automatic pin_pulse();
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
  endtask

  task automatic check_no_sticky(input string what);
    check_reg('h030, '0, {"IRQ_STATUS ", what});
    check_reg('h038, '0, {"PATH_IRQ_STATUS0 ", what});
    check_reg('h040, '0, {"PATH_IRQ_STATUS1 ", what});
    check_reg('h050, '0, {"PATH_IRQ_STATUS2 ", what});
  endtask

  task automatic check_no_counts(input string what);
    for (int i = 0; i < int'(BLOCK_CNTS); i++)
      check_reg(12'('h200 + 4 * i), '0, $sformatf("block counter %0d %s", i, what));
    for (int p = 0; p < int'(NUM_PATHS); p++) begin
      for (int k = 0; k < int'(PATH_CNTS); k++) begin
        check_reg(12'('h404 + 'h40 * p + 4 * k), '0, $sformatf("path %0d counter %0d %s", p, k,
                                                                  what));
      end
    end
  endtask

  // Events and levels of the datapaths in the cycle after a one-cycle reset pulse count
  // nowhere, while those of the next cycle count as usual
  task automatic scenario_reset_pulse();
    par_t parity;
    hw_reset(2);

    // Each event alone, with counts and sticky bits from before the pulse
    for (int i = 0; i < int'(BLOCK_CNTS); i++) begin
      pulse_events(2, 1'b0, 0, i);
      pin_pulse();
      block_event(i);
      tick();
      clear_events();
      idle(2);
      check_reg(12'('h200 + 4 * i), '0, $sformatf("block counter %0d after the pulse", i));
      check_no_sticky($sformatf("after block event %0d in the pulse's next cycle", i));
    end
    for (int p = 0; p < int'(NUM_PATHS); p++) begin
      for (int k = 0; k < int'(PATH_CNTS); k++) begin
        pulse_events(1, 1'b1, p, k);
        pin_pulse();
        path_event(p, k);
        tick();
        clear_events();
        idle(2);
        check_reg(12'('h404 + 'h40 * p + 4 * k), '0, $sformatf(
                  "path %0d counter %0d after the pulse", p, k));
        check_no_sticky($sformatf("after path %0d event %0d in the pulse's next cycle", p, k));
      end
    end

    // Every event at once, with the levels and the queue fill still up, and a completed
    // shrink, whose target must not reach either configuration set
    directed_rx_status.locked = PATHS;
    directed_rx_status.aligned = 1'b1;
    directed_rx_status.decap_locked = 1'b1;
    directed_egr_fill = 9'd200;
    idle(3);
    parity = '{valid: 1'b1, rsv: 4'h0, idx: 3'(NUM_PATHS - 1)};
    pin_pulse();
    for (int i = 0; i < int'(BLOCK_CNTS); i++) if (i < 12 || i > 15) block_event(i);
    block_event(CNT_RSZ_TIMEOUT);
    directed_auto_status.evt_set_aside = 1'b1;
    for (int p = 0; p < int'(NUM_PATHS); p++)
      for (int k = 0; k < int'(PATH_CNTS); k++) path_event(p, k);
    directed_auto_status.slots = 7'd5;
    directed_rsz_status.tx_members = 8'h01;
    directed_rsz_status.tx_parity = parity;
    tick();
    clear_events();
    directed_rx_status = '0;
    directed_egr_fill = '0;
    directed_auto_status = '0;
    directed_rsz_status = '0;
    idle(2);
    check_no_counts("after every event in the pulse's next cycle");
    check_no_sticky("after every event in the pulse's next cycle");
    foreach (reg_table[i]) check_reg(reg_table[i].addr, reg_table[i].reset, reg_table[i].name);

    // The datapaths take their reset at the end of that cycle, and the events of the next one
    // count
    pin_pulse();
    tick();
    block_event(0);
    block_event(3);
    path_event(NUM_PATHS - 1, PCNT_LOS);
    tick();
    clear_events();
    idle(2);
    check_reg('h200, 32'd1, "PKT_IN two cycles after the pulse");
    check_reg('h20C, 32'd1, "PKT_ERR two cycles after the pulse");
    check_reg(12'('h404 + 'h40 * (NUM_PATHS - 1) + 4 * PCNT_LOS), 32'd1,
              "LOS two cycles after the pulse");
    check_reg('h030, 32'(1) << 6, "IRQ_STATUS two cycles after the pulse");
    check_reg('h038, 32'(1) << (16 + NUM_PATHS - 1), "PATH_IRQ_STATUS0 two cycles after the pulse");
  endtask

  // Time-of-day registers: the coherent read of the sample, the status fields, the events with
  // their sticky bits and counters, and the configuration through the commit. Values are built
  // from the field positions of the interface document.
  task automatic scenario_tod();
    tod_sample_t first;
    tod_sample_t second;
    logic [63:0] offset;
    logic [63:0] delay;
    logic [31:0] data;
    logic [31:0] expected;
    bit          err;
    int          waits;
    int          last_path;
    hw_reset(2);
    last_path = int'(NUM_PATHS) - 1;
    check_reg('h060, '0, "TOD_SAMPLE after reset");
    for (int i = 0; i < int'(TOD_WORDS); i++) check_reg(12'('h064 + 4 * i), '0, "sample word after reset");

    // The example of the interface document: sequence 0x1280, path 2, an offset of 1,500 ns
    // and a delay of 100,002 ns in 2^-16 ns, then a second sample lands between the reads
    offset = 64'd98_304_000;
    delay = 64'd6_553_731_072;
    first = '0;
    first.seq = 16'h1280;
    first.path = 3'd2;
    first.offset = offset;
    first.delay = delay;
    first.time_ref.sec = 48'h1234_0000_0065;
    first.time_ref.ns = 32'd999_950_000;
    first.time_ref.frac = 16'hBEEF;
    directed_tod_sample = first;
    directed_tod_status.sample_valid = 1'b1;
    idle(1);
    check_reg('h060, 32'h1280_0102, "TOD_SAMPLE of the example");
    second = first;
    second.seq = 16'h1300;
    second.path = 3'd5;
    second.ovr = 1'b1;
    second.reused = 1'b1;
    second.offset = -offset;
    second.delay = delay + 64'd1;
    second.time_ref.sec = 48'h0000_0000_0066;
    directed_tod_sample = second;
    idle(1);
    check_reg('h064, 32'h05DC_0000, "TOD_OFFSET_LO of the example");
    check_reg('h068, 32'h0000_0000, "TOD_OFFSET_HI of the example");
    check_reg('h06C, delay[31:0], "TOD_DELAY_LO of the example");
    check_reg('h070, delay[63:32], "TOD_DELAY_HI of the example");
    check_reg('h074, 32'hBEEF_1234, "TOD_TIME_HI of the example");
    check_reg('h078, 32'h0000_0065, "TOD_TIME_SEC of the example");
    check_reg('h07C, 32'd999_950_000, "TOD_TIME_NS of the example");

    // The next read takes the second sample, whose offset is negative
    check_reg('h060, 32'h1300_0705, "TOD_SAMPLE of the second sample");
    check_reg('h064, 32'hFA24_0000, "TOD_OFFSET_LO of the second sample");
    check_reg('h068, 32'hFFFF_FFFF, "TOD_OFFSET_HI of the second sample");
    check_reg('h078, 32'h0000_0066, "TOD_TIME_SEC of the second sample");
    check_reg('h074, 32'hBEEF_0000, "TOD_TIME_HI of the second sample");

    // A sample that lands in the setup cycle of the read shows from the next read on
    apb_setup(1'b0, 'h060, '0, '0);
    directed_tod_sample = first;
    tick();
    directed_tod_sample = second;
    apb_finish(data, err, waits);
    if (data !== 32'h1280_0102) fail($sformatf("TOD_SAMPLE %h across a new sample", data));
    check_reg('h068, 32'h0000_0000, "TOD_OFFSET_HI latched with the sample read");
    check_reg('h060, 32'h1300_0705, "TOD_SAMPLE on the next read");
    check_reg('h068, 32'hFFFF_FFFF, "TOD_OFFSET_HI after the next read");
    write_reg('h060, '1, 4'hF, 1'b1);
    write_reg('h064, '1, 4'hF, 1'b1);

    // The receive reset zeroes the live sample in the unit, the latch keeps its words
    directed_tod_sample = '0;
    directed_tod_status.sample_valid = 1'b0;
    idle(1);
    check_reg('h068, 32'hFFFF_FFFF, "TOD_OFFSET_HI after the sample went to zero");
    write_reg('h010, 32'h2);
    idle(2);
    write_reg('h010, 32'h0);
    check_reg('h064, 32'hFA24_0000, "TOD_OFFSET_LO after a receive soft reset");
    check_reg('h060, '0, "TOD_SAMPLE with no sample");
    check_reg('h064, '0, "TOD_OFFSET_LO latched with no sample");

    // Status fields
    directed_tod_status = '{tx_path: 3'd6, tx_path_valid: 1'b1, rx_path: 3'd3, rx_path_valid: 1'b0,
                            meas_valid: 1'b1, far_on: 1'b0, sample_valid: 1'b0};
    idle(1);
    check_reg('h080, 32'h0000_013E, "TOD_STATUS with TX_PATH 6, RX_PATH 3, MEAS_VALID");
    directed_tod_status = '{tx_path: 3'd0, tx_path_valid: 1'b0, rx_path: 3'd7, rx_path_valid: 1'b1,
                            meas_valid: 1'b0, far_on: 1'b1, sample_valid: 1'b0};
    idle(1);
    check_reg('h080, 32'h0000_02F0, "TOD_STATUS with RX_PATH 7, FAR_ON");
    write_reg('h080, '1, 4'hF, 1'b1);
    directed_tod_status = '0;

    // Events: a sample and a dropped message set sticky bits 23 and 24, the seven reasons
    // only count
    write_reg('h034, 32'h0080_0000);
    for (int i = 0; i < 9; i++) pulse_events(i + 1, 1'b0, 0, CNT_TOD_SAMPLES + i);
    idle(1);
    for (int i = 0; i < 9; i++)
      check_reg(12'('h260 + 4 * i), 32'(i + 1), $sformatf("time-of-day counter %0d", i));
    check_reg('h030, 32'h0180_0000, "IRQ_STATUS after the time-of-day events");
    expect_irq(1'b1, "with TOD_SAMPLE pending and enabled");
    write_reg('h030, 32'h0080_0000);
    idle(1);
    expect_irq(1'b0, "with only TOD_DROP pending, not enabled");
    check_reg('h030, 32'h0100_0000, "IRQ_STATUS after clearing TOD_SAMPLE");
    write_reg('h014, 32'h8);
    check_reg('h280, '0, "TOD_STEP after a counter clear");

    // Configuration through shadow and commit; tod_path is kept as written
    write_reg('h12C, 32'hFFFF_FFFF);
    check_reg('h12C, 32'h0000_0701, "shadow TOD_CTRL after writing ones");
    for (int p = 0; p < int'(MAX_PATHS); p++) begin
      expected = (p < int'(NUM_PATHS)) ? 32'hA5A5_0000 | 32'(p) : '0;
      write_reg(12'('h130 + 4 * p), 32'hA5A5_0000 | 32'(p));
      check_reg(12'('h130 + 4 * p), expected, $sformatf("shadow TOD_ASYM%0d", p));
    end
    check_reg('h1AC, '0, "active TOD_CTRL before the commit");
    if (s_tod_cfg !== '0) fail("o_tod_cfg moved before the commit");
    write_reg('h014, 32'h1);
    tick();
    if (s_tod_cfg.tod_en !== 1'b1 || s_tod_cfg.tod_path !== 3'd7)
      fail($sformatf("o_tod_cfg %h after the commit", s_tod_cfg));
    if (s_tod_cfg.tod_asym[last_path] !== (32'hA5A5_0000 | 32'(last_path)))
      fail("tod_asym of the last path after the commit");
    check_reg('h1AC, 32'h0000_0701, "active TOD_CTRL after the commit");
    check_reg(12'('h1B0 + 4 * last_path), 32'hA5A5_0000 | 32'(last_path),
              "active TOD_ASYM of the last path");
    write_reg('h1AC, '1, 4'hF, 1'b1);
    write_reg('h12C, 32'h0000_0200, 4'h2);
    check_reg('h12C, 32'h0000_0201, "shadow TOD_CTRL after a write of byte 1");
  endtask

  function automatic cfg_t regs_to_cfg_reset();
    logic [31:0] values[CFG_REGS];
    for (int i = 0; i < int'(CFG_REGS); i++) values[i] = cfg_reset(i);
    return regs_to_cfg(values);
  endfunction

  task automatic scenario_random();
    logic [31:0] data;
    bit          err;
    int          waits;
    int          pick;
    logic [11:0] addr;
    logic [31:0] wdata;
    hw_reset(2);
    background = 1'b1;
    write_reg('h034, '1);
    write_reg('h03C, '1);
    write_reg('h044, '1);
    write_reg('h054, '1);
    while (cycle < int'(RANDOM_CYCLES)) begin
      pick = $urandom_range(99);
      if (pick < 50) addr = reg_table[$urandom_range(reg_table.size()-1)].addr;
      else if (pick < 55) addr = 12'('h100 + 4 * ($urandom_range(2) == 2 ? 10 : $urandom_range(1)));
      else if (pick < 65) addr = random_unmapped();
      else if (pick < 80) addr = 'h014;
      else if (pick < 85) addr = 'h010;
      else if (pick < 95) addr = 12'($urandom_range('h030, 'h083));
      else addr = 12'($urandom);
      addr[1:0] = 2'($urandom);
      wdata = 32'($urandom);
      if (addr[11:2] == 10'h005) wdata[3] = $urandom_range(3) == 0;
      if (addr[11:2] == 10'h004 && $urandom_range(1) == 0) wdata[1:0] = 2'b00;
      if ($urandom_range(49) == 0) begin
        // Hardware reset, sometimes on the setup cycle of an access
        if ($urandom_range(1) == 0) begin
          apb_setup(1'($urandom), addr, wdata, 4'($urandom));
          rst_n = 1'b0;
          tick();
          rst_n = 1'b1;
          apb_finish(data, err, waits);
        end else begin
          hw_reset($urandom_range(1, 3));
        end
        write_reg('h034, '1);
      end else begin
        apb_transfer(1'($urandom), addr, wdata, 4'($urandom), data, err, waits);
        if ($urandom_range(1) == 0) idle($urandom_range(0, 3));
      end
    end
    background = 1'b0;
    clear_events();
    idle(2);
    $display("reads %0d, writes %0d, errors %0d, commits %0d, clears %0d, wait states %0d",
             n_reads, n_writes, n_errors, n_commits, n_clears, n_waits);
    $display("reads that met an event %0d, clears that met one %0d, W1C that met one %0d",
             n_read_with_event, n_clear_with_event, n_w1c_with_event);
    $display("automatic updates %0d, with a shadow write %0d, with a commit %0d", n_auto_updates,
             n_auto_with_write, n_auto_with_commit);
    if (n_errors == 0 || n_commits == 0 || n_clears == 0 || n_waits == 0
        || n_read_with_event == 0 || n_clear_with_event == 0 || n_w1c_with_event == 0
        || n_auto_with_write == 0 || n_auto_with_commit == 0 || n_tod_reads == 0) begin
      fail("the random run missed a case");
    end
  endtask

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "csr_pm";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    build_table();
    cycle               = 0;
    model_valid         = 1'b0;
    background          = 1'b0;
    rst_n               = 1'b0;
    psel                = 1'b0;
    penable             = 1'b0;
    pwrite              = 1'b0;
    paddr               = '0;
    pwdata              = '0;
    pstrb               = '0;
    pprot               = '0;
    directed_tx_evt     = '0;
    directed_rx_evt     = '0;
    directed_rx_status  = '0;
    directed_rx_jc_seq  = '0;
    directed_egr_fill   = '0;
    directed_rsz_status = '0;
    directed_skew       = '0;
    directed_auto_status = '0;
    directed_tx_report  = '0;
    directed_tod_sample = '0;
    directed_tod_status = '0;
    directed_tod_evt    = '0;
    for (int p = 0; p < int'(MAX_PATHS); p++) directed_skew[p] = 16'(p * 37 + 5);
    random_tx_evt = '0;
    random_rx_evt = '0;
    random_rx_status = '0;
    random_rx_jc_seq = '0;
    random_egr_fill = '0;
    random_rsz_status = '0;
    random_skew = '0;
    random_auto_status = '0;
    random_tx_report = '0;
    random_tod_sample = '0;
    random_tod_status = '0;
    random_tod_evt = '0;
    n_tod_reads = 0;
    tick();

    case (scenario)
      "reset_values": scenario_reset_values();
      "access": scenario_access();
      "rx_jc": scenario_rx_jc();
      "egr_fill": scenario_egr_fill();
      "commit": scenario_commit();
      "counters": scenario_counters();
      "sticky_irq": scenario_sticky_irq();
      "soft_reset": scenario_soft_reset();
      "parity": scenario_parity();
      "auto": scenario_auto();
      "tod": scenario_tod();
      "hw_reset": scenario_hw_reset();
      "reset_pulse": scenario_reset_pulse();
      "random": scenario_random();
      default: fail($sformatf("no scenario '%s'", scenario));
    endcase
    idle(4);

    // Results
    if (n_compares < 40) fail($sformatf("only %0d cycles compared", n_compares));
    $display("%0d cycles compared against the model", n_compares);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule

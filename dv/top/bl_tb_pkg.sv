// Register map and shared records of the top-level testbench
package bl_tb_pkg;

  // Registers
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_BUILD = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_CMD = 12'h014;
  localparam logic [11:0] REG_RX_STATUS = 12'h020;
  localparam logic [11:0] REG_RX_JC = 12'h024;
  localparam logic [11:0] REG_RSZ_STATUS = 12'h028;
  localparam logic [11:0] REG_RSZ_SLOTS = 12'h02C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] REG_PATH_IRQ_STATUS0 = 12'h038;
  localparam logic [11:0] REG_PATH_IRQ_ENABLE0 = 12'h03C;
  localparam logic [11:0] REG_PATH_IRQ_STATUS1 = 12'h040;
  localparam logic [11:0] REG_PATH_IRQ_ENABLE1 = 12'h044;
  localparam logic [11:0] REG_RX_JC_SEQ = 12'h048;
  localparam logic [11:0] REG_PATH_IRQ_STATUS2 = 12'h050;
  localparam logic [11:0] REG_PATH_IRQ_ENABLE2 = 12'h054;
  localparam logic [11:0] REG_AUTO_STATUS = 12'h058;
  localparam logic [11:0] REG_AUTO_REPORT = 12'h05C;

  localparam logic [11:0] REG_TX_CONT = 12'h100;
  localparam logic [11:0] REG_TX_PATHS = 12'h104;
  localparam logic [11:0] REG_TX_CAPACITY = 12'h108;
  localparam logic [11:0] REG_TX_RESIZE = 12'h10C;
  localparam logic [11:0] REG_TX_SEQ = 12'h110;
  localparam logic [11:0] REG_RX_PATHS = 12'h114;
  localparam logic [11:0] REG_RX_LATENCY = 12'h118;
  localparam logic [11:0] REG_RX_DESKEW = 12'h11C;
  localparam logic [11:0] REG_RX_LOS = 12'h120;
  localparam logic [11:0] REG_RR_LOOP = 12'h124;
  localparam logic [11:0] REG_TX_AUTO = 12'h128;
  localparam logic [11:0] ACTIVE_OFFSET = 12'h080;

  localparam logic [11:0] CNT_PKT_IN = 12'h200;
  localparam logic [11:0] CNT_PKT_OUT = 12'h204;
  localparam logic [11:0] CNT_PKT_DROP = 12'h208;
  localparam logic [11:0] CNT_PKT_ERR = 12'h20C;
  localparam logic [11:0] CNT_HEC_ERR = 12'h210;
  localparam logic [11:0] CNT_JC_LOST = 12'h214;
  localparam logic [11:0] CNT_GMP_OVF = 12'h218;
  localparam logic [11:0] CNT_GMP_UNF = 12'h21C;
  localparam logic [11:0] CNT_DEMAP_OVF = 12'h220;
  localparam logic [11:0] CNT_DEMAP_UNF = 12'h224;
  localparam logic [11:0] CNT_EGR_OVF = 12'h228;
  localparam logic [11:0] CNT_REALIGN = 12'h22C;
  localparam logic [11:0] CNT_RSZ_DONE = 12'h230;
  localparam logic [11:0] CNT_RSZ_REFUSED = 12'h234;
  localparam logic [11:0] CNT_RSZ_NACKED = 12'h238;
  localparam logic [11:0] CNT_RSZ_TIMEOUT = 12'h23C;
  localparam logic [11:0] CNT_PAR_MISMATCH = 12'h240;
  localparam logic [11:0] CNT_PAR_UNREC = 12'h244;
  localparam logic [11:0] CNT_AUTO_DONE = 12'h248;
  localparam logic [11:0] CNT_AUTO_REFUSED = 12'h24C;
  localparam logic [11:0] CNT_AUTO_NACKED = 12'h250;
  localparam logic [11:0] CNT_AUTO_TIMEOUT = 12'h254;
  localparam logic [11:0] CNT_AUTO_IMPOSSIBLE = 12'h258;
  localparam logic [11:0] CNT_RSZ_PREEMPTED = 12'h25C;

  localparam logic [11:0] PATH_BASE = 12'h400;
  localparam logic [11:0] PATH_STRIDE = 12'h040;
  localparam logic [11:0] PATH_SKEW = 12'h00;
  localparam logic [11:0] PATH_FRAMES_RX = 12'h04;
  localparam logic [11:0] PATH_FRAMES_TX = 12'h08;
  localparam logic [11:0] PATH_ALIGN_ERR = 12'h0C;
  localparam logic [11:0] PATH_ID_MISMATCH = 12'h10;
  localparam logic [11:0] PATH_JC_CRC_ERR = 12'h14;
  localparam logic [11:0] PATH_LOS = 12'h18;
  localparam logic [11:0] PATH_OUT_OF_RANGE = 12'h1C;
  localparam logic [11:0] PATH_TX_UNDERRUN = 12'h20;
  localparam logic [11:0] PATH_TX_STUCK = 12'h24;
  localparam logic [11:0] PATH_REBUILT = 12'h28;

  localparam logic [31:0] ID_VALUE = 32'h424C_494D;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0103;

  // Fields
  localparam int unsigned CTRL_TX_SRST = 0;
  localparam int unsigned CTRL_RX_SRST = 1;
  localparam int unsigned CMD_COMMIT = 0;
  localparam int unsigned CMD_SEQ_LOAD = 1;
  localparam int unsigned CMD_REALIGN = 2;
  localparam int unsigned CMD_CNT_CLEAR = 3;
  localparam int unsigned RX_STATUS_ALIGNED = 24;
  localparam int unsigned RX_STATUS_DECAP_LOCKED = 25;

  localparam int unsigned IRQ_PKT_ERR = 6;
  localparam int unsigned IRQ_HEC_ERR = 7;
  localparam int unsigned IRQ_JC_LOST = 8;
  localparam int unsigned IRQ_ALIGN_LOST = 10;
  localparam int unsigned IRQ_REALIGN = 9;
  localparam int unsigned IRQ_PAR_MISMATCH = 17;
  localparam int unsigned IRQ_PAR_UNREC = 18;
  localparam int unsigned IRQ_AUTO_DONE = 19;
  localparam int unsigned IRQ_AUTO_FAIL = 20;
  localparam int unsigned IRQ_AUTO_ALL_FAILED = 21;
  localparam int unsigned IRQ_RSZ_PREEMPTED = 22;
  localparam int unsigned RSZ_STATUS_AUTO = 6;
  localparam logic [2:0] RESULT_PREEMPTED = 3'd6;
  localparam int unsigned TX_PATHS_PAR_IDX = 16;
  localparam int unsigned TX_PATHS_PAR_EN = 23;
  localparam int unsigned PATH_IRQ_LOCK_LOST = 0;
  localparam int unsigned PATH_IRQ_LOS = 16;

  // TX_AUTO
  function automatic logic [31:0] tx_auto_value(bit enable, int unsigned holdoff, int unsigned slope);
    return 32'(enable) | (32'(holdoff & 8'hFF) << 8) | (32'(slope & 9'h1FF) << 16);
  endfunction

  // AUTO_STATUS, field by field
  typedef struct packed {
    logic [5:0] rsv31;
    logic       open;
    logic       due;
    logic       rsv23;
    logic [6:0] slots;
    logic       set_aside;
    logic       preempt_sw;
    logic [1:0] preempt;
    logic [2:0] outcome;
    logic       par_removed;
    logic [7:0] removed;
  } auto_status_reg_t;

  // AUTO_REPORT: the report received in 9:0, this end's own in 25:16, each
  // with RDEF in the low byte, then RV, then RT
  typedef struct packed {
    logic [5:0] rsv26;
    logic       tx_rt;
    logic       tx_rv;
    logic [7:0] tx_rdef;
    logic [5:0] rsv10;
    logic       rx_rt;
    logic       rx_rv;
    logic [7:0] rx_rdef;
  } auto_report_reg_t;

  function automatic bl_pkg::report_t auto_report_rx(auto_report_reg_t view);
    return '{rv: view.rx_rv, rt: view.rx_rt, rdef: view.rx_rdef};
  endfunction

  function automatic bl_pkg::report_t auto_report_tx(auto_report_reg_t view);
    return '{rv: view.tx_rv, rt: view.tx_rt, rdef: view.tx_rdef};
  endfunction

  // Automatic counters in address order
  localparam int unsigned AUTO_COUNTERS = 6;
  localparam logic [11:0] AUTO_COUNTER_ADDR[AUTO_COUNTERS] = '{
      CNT_AUTO_DONE, CNT_AUTO_REFUSED, CNT_AUTO_NACKED, CNT_AUTO_TIMEOUT, CNT_AUTO_IMPOSSIBLE, CNT_RSZ_PREEMPTED
  };
  localparam string AUTO_COUNTER_NAME[AUTO_COUNTERS] = '{
      "AUTO_DONE", "AUTO_REFUSED", "AUTO_NACKED", "AUTO_TIMEOUT", "AUTO_IMPOSSIBLE", "RSZ_PREEMPTED"
  };

  function automatic logic [11:0] path_reg(int unsigned path, logic [11:0] offset);
    return PATH_BASE + PATH_STRIDE * 12'(path) + offset;
  endfunction

  // Block counters checked at the end of every test, with the events that must
  // not happen in a clean run
  localparam int unsigned CLEAN_COUNTERS = 9;
  localparam logic [11:0] CLEAN_COUNTER_ADDR[CLEAN_COUNTERS] = '{
      CNT_HEC_ERR, CNT_JC_LOST, CNT_GMP_OVF, CNT_GMP_UNF, CNT_DEMAP_OVF, CNT_DEMAP_UNF, CNT_EGR_OVF,
      CNT_PAR_MISMATCH, CNT_PAR_UNREC
  };
  localparam string CLEAN_COUNTER_NAME[CLEAN_COUNTERS] = '{
      "HEC_ERR", "JC_LOST", "GMP_OVF", "GMP_UNF", "DEMAP_OVF", "DEMAP_UNF", "EGR_OVF", "PAR_MISMATCH", "PAR_UNREC"
  };
  localparam int unsigned CLEAN_PATH_COUNTERS = 8;
  localparam logic [11:0] CLEAN_PATH_COUNTER_OFFSET[CLEAN_PATH_COUNTERS] = '{
      PATH_ALIGN_ERR, PATH_ID_MISMATCH, PATH_JC_CRC_ERR, PATH_LOS, PATH_OUT_OF_RANGE, PATH_TX_UNDERRUN,
      PATH_TX_STUCK, PATH_REBUILT
  };
  localparam string CLEAN_PATH_COUNTER_NAME[CLEAN_PATH_COUNTERS] = '{
      "ALIGN_ERR", "ID_MISMATCH", "JC_CRC_ERR", "LOS", "OUT_OF_RANGE", "TX_UNDERRUN", "TX_STUCK", "REBUILT"
  };

  // Bit errors that a line model put on purpose, by overhead field
  typedef enum int unsigned {
    HIT_PAYLOAD,
    HIT_ID,      // alignment pattern, sequence, member or identifier CRC of word 0
    HIT_JC_NEW,
    HIT_JC_REP,
    HIT_MSG
  } hit_field_e;

  // Record of the bit errors of one direction, shared by its line model and
  // its link monitor
  class bl_tb_hit_log;
    // payload words hit, keyed by {seq, path, word}
    bit          payload[longint unsigned];
    // bits flipped in a payload word, and frames whose word 0 was hit, by the same key
    logic [127:0] flips[longint unsigned];
    bit          id_hit[longint unsigned];
    int unsigned count[bl_pkg::MAX_PATHS][5];

    static function longint unsigned key(logic [15:0] seq, int unsigned path, int unsigned word);
      return {32'(seq), 8'(path), 24'(word)};
    endfunction

    function void add(hit_field_e field, logic [15:0] seq, int unsigned path, int unsigned word);
      count[path][field]++;
      if (field == HIT_PAYLOAD) payload[key(seq, path, word)] = 1'b1;
      if (field == HIT_ID) id_hit[key(seq, path, 0)] = 1'b1;
    endfunction

    // One bit flipped in a payload word, on top of add()
    function void add_flip(logic [15:0] seq, int unsigned path, int unsigned word, int unsigned bit_index);
      longint unsigned at = key(seq, path, word);
      if (!flips.exists(at)) flips[at] = '0;
      flips[at][bit_index] ^= 1'b1;
    endfunction

    function logic [127:0] flip_of(logic [15:0] seq, int unsigned path, int unsigned word);
      longint unsigned at = key(seq, path, word);
      return flips.exists(at) ? flips[at] : '0;
    endfunction

    function bit id_hit_in(logic [15:0] seq, int unsigned path);
      return id_hit.exists(key(seq, path, 0));
    endfunction

    function int unsigned total(hit_field_e field);
      int unsigned sum = 0;
      for (int p = 0; p < bl_pkg::MAX_PATHS; p++) sum += count[p][field];
      return sum;
    endfunction

    function void clear();
      payload.delete();
      flips.delete();
      id_hit.delete();
      foreach (count[p, f]) count[p][f] = 0;
    endfunction
  endclass

  // Words of one frame sequence number as the paths deliver them
  class bl_tb_frame;
    bl_tlm_pkg::entity_q          words[bl_pkg::MAX_PATHS];
    logic [bl_pkg::MAX_PATHS-1:0] started = '0;
    logic [bl_pkg::MAX_PATHS-1:0] complete = '0;
    bit                           noted;
  endclass

  // Overhead of one frame sequence number as received on each path
  class bl_tb_rx_overhead;
    bl_tlm_pkg::oh_info_t         info[bl_pkg::MAX_PATHS];
    bit [bl_pkg::MAX_PATHS-1:0]   ok;
  endclass

  // Time of day
  localparam logic [11:0] REG_TOD_SAMPLE = 12'h060;
  localparam logic [11:0] REG_TOD_OFFSET_LO = 12'h064;
  localparam logic [11:0] REG_TOD_STATUS = 12'h080;
  localparam logic [11:0] REG_TOD_CTRL = 12'h12C;
  localparam logic [11:0] REG_TOD_ASYM0 = 12'h130;
  localparam logic [11:0] CNT_TOD_SAMPLES = 12'h260;
  localparam logic [11:0] CNT_TOD_MSG_DROP = 12'h264;
  localparam logic [11:0] CNT_TOD_NO_STAMP = 12'h268;
  localparam int unsigned TOD_SAMPLE_WORDS = 8;
  localparam int unsigned IRQ_TOD_SAMPLE = 23;
  localparam int unsigned IRQ_TOD_DROP = 24;

  // Counter of each outcome of a completed message, in the model's order
  function automatic logic [11:0] tod_outcome_counter(int unsigned outcome);
    return outcome == 0 ? CNT_TOD_SAMPLES : CNT_TOD_NO_STAMP + 12'(4 * (outcome - 1));
  endfunction

  // A word 0 of a time frame at a line port, with the time of the end at
  // that port (near) and of the other end (far) at the same edge, exactly
  typedef struct {
    logic [15:0]     seq;
    int              path;
    bl_pkg::tod_t    stamp;
    bl_pkg::tod_t    near_time;
    longint          near_rest;
    bl_pkg::tod_t    far_time;
    longint          far_rest;
    longint unsigned cycle;
    realtime         at;
  } tod_port_event_t;

  // A time message as TD carried it past a port
  typedef struct {
    logic [231:0]    bits;
    int unsigned     frames;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    logic [15:0]     next_seq;
  } tod_sent_msg_t;

  // Frame 0 or 117 of a multiframe at the receive port; frame 117 comes with
  // the message that the frames before it carried
  typedef struct {
    logic [15:0]     seq;
    int unsigned     frame;
    longint unsigned cycle;
    bit              complete;
    logic [231:0]    bits;
  } tod_rx_done_t;

  // The far sequence jumped at the receive port: the last frame before the
  // jump and what the port showed of its multiframe's message
  typedef struct {
    logic [15:0]     last;
    logic [15:0]     lowest;   // the last old frame of the path that stopped first
    logic [15:0]     first;
    bit              opened;   // frame 2 of the multiframe of `last` came, V set
    bit              unbroken; // every frame from its frame 2 to `last` came
    bit              frame2;   // its frame 2 came at all
    longint unsigned cycle;
  } tod_rx_break_t;

endpackage

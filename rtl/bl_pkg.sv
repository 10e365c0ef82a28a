// Shared types, field layouts and CRC functions of Bolan-IMUX
package bl_pkg;

  // Fixed geometry
  localparam int unsigned MAX_PATHS = 8;
  localparam int unsigned PATH_IDX_W = 3;
  localparam int unsigned ENTITY_W = 128;
  localparam int unsigned ENTITY_BYTES = 16;
  localparam int unsigned BEAT_ENTITIES = 8;
  localparam int unsigned BEAT_W = ENTITY_W * BEAT_ENTITIES;
  localparam int unsigned BEAT_BYTES = ENTITY_BYTES * BEAT_ENTITIES;
  localparam int unsigned KEEP_W = BEAT_BYTES;
  localparam int unsigned OH_WORDS = 2;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned CM_W = 16;
  localparam int unsigned SKEW_W = 16;
  localparam int unsigned CNT_W = 32;

  // Container NCO: one slot is 25/288 entities per cycle, so the beat
  // accumulator adds 25 x slots against a modulus of 2,304. Slots carry
  // SLOT_FRAC_W fraction bits so that the ramp can move in small steps.
  localparam int unsigned SLOTS_W = 7;
  localparam int unsigned SLOT_FRAC_W = 8;
  localparam int unsigned SLOTS_Q_W = SLOTS_W + SLOT_FRAC_W;
  localparam int unsigned NCO_STEP_PER_SLOT = 25;
  localparam int unsigned NCO_MODULUS = 2304;
  localparam int unsigned NCO_W = 12 + SLOT_FRAC_W;
  localparam int unsigned SLOPE_W = 9;
  localparam int unsigned SLOTS_PER_PATH_W = 8;

  // Packet limits
  localparam int unsigned PKT_MIN_BYTES = 64;
  localparam int unsigned PKT_MAX_BYTES = 9216;
  localparam int unsigned PKT_LEN_W = 14;
  localparam int unsigned IDLE_MIN_FILL_BYTES = 64;
  localparam int unsigned HDR_BYTES = 4;

  // Stuff entity and frame alignment pattern
  localparam logic [ENTITY_W-1:0] STUFF_ENTITY = '0;
  localparam logic [31:0] FAS_PATTERN = 32'hB5E3_1C4A;

  // ---------------------------------------------------------------------
  // Encapsulation header, four bytes on the container byte stream
  // byte 0 = length[15:8], byte 1 = length[7:0], byte 2 = hec[15:8],
  // byte 3 = hec[7:0]. The hec covers the 16-bit length field.
  // ---------------------------------------------------------------------
  localparam int unsigned HDR_IDLE_BIT = 15;

  typedef struct packed {
    logic        idle;
    logic        rsv;
    logic [13:0] len;
  } hdr_len_t;

  // ---------------------------------------------------------------------
  // Parity field: valid flag and path index, zero when no parity is in force
  // ---------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic [3:0]            rsv;
    logic [PATH_IDX_W-1:0] idx;
  } par_t;

  localparam int unsigned PAR_W = $bits(par_t);

  // ---------------------------------------------------------------------
  // Justification control word: 32 bits, then a 16-bit CRC on the wire
  // ---------------------------------------------------------------------
  typedef struct packed {
    logic [CM_W-1:0]      cm;
    logic [MAX_PATHS-1:0] mask;
    par_t                 par;
  } jc_t;

  localparam int unsigned JC_W = $bits(jc_t);
  localparam int unsigned JC_WIRE_W = JC_W + 16;

  // ---------------------------------------------------------------------
  // Resize and membership messages: 24 bits, then a 16-bit CRC
  // ---------------------------------------------------------------------
  // An answer has bit 3 set, bit 2 for an answer to a PREQ and the answer
  // code in bits 1:0. Codes 4, 5 and 7 are not sent.
  typedef enum logic [3:0] {
    MSG_NONE         = 4'h0,
    MSG_REQ          = 4'h1,
    MSG_SWITCH       = 4'h2,
    MSG_ABORT        = 4'h3,
    MSG_PREQ         = 4'h6,
    MSG_ACK          = 4'h8,
    MSG_NACK         = 4'h9,
    MSG_NACK_LOCK    = 4'hA,
    MSG_NACK_WINDOW  = 4'hB,
    MSG_PACK         = 4'hC,
    MSG_PNACK        = 4'hD,
    MSG_PNACK_LOCK   = 4'hE,
    MSG_PNACK_WINDOW = 4'hF
  } msg_type_e;

  typedef struct packed {
    msg_type_e   mtype;
    logic [3:0]  txn;
    logic [15:0] arg;
  } msg_t;

  localparam int unsigned MSG_W = $bits(msg_t);
  localparam int unsigned MSG_WIRE_W = MSG_W + 16;

  // REQ argument: target slots and target member mask
  typedef struct packed {
    logic [7:0]           slots;
    logic [MAX_PATHS-1:0] mask;
  } req_arg_t;

  // PREQ argument: target parity field and the member mask in force
  typedef struct packed {
    par_t                 par;
    logic [MAX_PATHS-1:0] mask;
  } preq_arg_t;

  // Answer code of an ACK or NACK, bits 1:0 of its type
  typedef enum logic [1:0] {
    ANSWER_ACCEPT   = 2'd0,
    ANSWER_BAD_REQ  = 2'd1,
    ANSWER_NOT_LOCK = 2'd2,
    ANSWER_WINDOW   = 2'd3
  } answer_e;

  localparam int unsigned MSG_ANSWER_BIT = 3;
  localparam int unsigned MSG_PREQ_BIT = 2;

  // ---------------------------------------------------------------------
  // Member frame overhead. Word 0 and word 1 of every member frame.
  //   word 0: [127:96] FAS, [95:80] SEQ, [79:72] MEMBER, [71:64] RDEF,
  //           [63:48] ID CRC over [95:64], [47:0] JC(n+1) new copy
  //   word 1: [127:80] JC(n) repeat copy, [79:40] request channel,
  //           [39:0] response channel
  // MEMBER holds the path index in its low bits and the report's RV and RT
  // flags in its top two bits. RDEF is the failure report, one bit per path.
  // ---------------------------------------------------------------------
  localparam int unsigned OH0_FAS_LSB = 96;
  localparam int unsigned OH0_SEQ_LSB = 80;
  localparam int unsigned OH0_MEMBER_LSB = 72;
  localparam int unsigned OH0_RDEF_LSB = 64;
  localparam int unsigned OH0_IDCRC_LSB = 48;
  localparam int unsigned OH0_JCNEW_LSB = 0;
  localparam int unsigned OH1_JCREP_LSB = 80;
  localparam int unsigned OH1_REQ_LSB = 40;
  localparam int unsigned OH1_RSP_LSB = 0;

  // MEMBER byte: report flags, three reserved zero bits, path index
  typedef struct packed {
    logic                  rv;
    logic                  rt;
    logic [2:0]            rsv;
    logic [PATH_IDX_W-1:0] idx;
  } member_t;

  typedef struct packed {
    logic [31:0]          fas;
    logic [SEQ_W-1:0]     seq;
    member_t              member;
    logic [MAX_PATHS-1:0] rdef;
    logic [15:0]          id_crc;
    logic [JC_WIRE_W-1:0] jc_new;
  } oh0_t;

  // ---------------------------------------------------------------------
  // Failure report of a receive direction, sent in word 0 of every frame of
  // the other direction: RV while the receiver is aligned, RT toggling with
  // every frame that leaves the deskew, and bit p of RDEF set when path p's
  // row 0 was not valid at the read pointer in that frame
  // ---------------------------------------------------------------------
  typedef struct packed {
    logic                 rv;
    logic                 rt;
    logic [MAX_PATHS-1:0] rdef;
  } report_t;

  localparam int unsigned REPORT_W = $bits(report_t);

  typedef struct packed {
    logic [JC_WIRE_W-1:0]  jc_rep;
    logic [MSG_WIRE_W-1:0] req;
    logic [MSG_WIRE_W-1:0] rsp;
  } oh1_t;

  // ---------------------------------------------------------------------
  // Active configuration from the register block
  // ---------------------------------------------------------------------
  typedef struct packed {
    // transmit container and resize
    logic [SLOTS_W-1:0]          slots;
    logic [SLOPE_W-1:0]          slope;
    logic [MAX_PATHS-1:0]        tx_path_enable;
    logic [MAX_PATHS-1:0]        tx_members;
    par_t                        tx_parity;
    logic [SLOTS_PER_PATH_W-1:0] slots_per_path;
    logic [11:0]                 cm_step_max;
    logic [15:0]                 resize_timeout;
    logic [3:0]                  switch_lead;
    logic [SEQ_W-1:0]            seq_preset;
    // automatic shrink on path failure
    logic                        auto_en;
    logic [7:0]                  auto_holdoff;
    logic [SLOPE_W-1:0]          auto_slope;
    // receive alignment and deskew
    logic [MAX_PATHS-1:0]        rx_path_enable;
    logic                        deskew_fixed;
    logic [7:0]                  lat_frames;
    logic [11:0]                 lat_words;
    logic [PATH_IDX_W-1:0]       ref_member;
    logic [7:0]                  guard_words;
    logic [7:0]                  align_timeout;
    logic [7:0]                  slew_rows;
    logic [9:0]                  los_cycles;
    // rate recovery loop
    logic [3:0]                  rr_kp_shift;
    logic [3:0]                  rr_ki_shift;
  } cfg_t;

  // One-cycle strobes from the register block
  typedef struct packed {
    logic commit;
    logic seq_preset_load;
    logic realign;
  } cmd_t;

  // ---------------------------------------------------------------------
  // Event pulses and status towards the register block
  // ---------------------------------------------------------------------
  typedef struct packed {
    logic pkt_in;
    logic pkt_drop;
    logic gmp_overflow;
    logic gmp_underflow;
    logic [MAX_PATHS-1:0] frame_tx;
    logic [MAX_PATHS-1:0] tx_underrun;
    logic [MAX_PATHS-1:0] tx_stuck;
  } tx_evt_t;

  typedef struct packed {
    logic [MAX_PATHS-1:0] frame_rx;
    logic [MAX_PATHS-1:0] align_err;
    logic [MAX_PATHS-1:0] id_mismatch;
    logic [MAX_PATHS-1:0] jc_crc_err;
    logic [MAX_PATHS-1:0] los;
    logic [MAX_PATHS-1:0] out_of_range;
    logic                 realign;
    logic                 jc_lost;
    logic                 demap_overflow;
    logic                 demap_underflow;
    logic                 pkt_out;
    logic                 pkt_err;
    logic                 hec_err;
    logic                 egress_overflow;
    logic [MAX_PATHS-1:0] rebuilt;
    logic                 par_mismatch;
    logic                 par_unrec;
  } rx_evt_t;

  typedef struct packed {
    logic [MAX_PATHS-1:0] locked;
    logic [MAX_PATHS-1:0] path_valid;
    logic [MAX_PATHS-1:0] in_window;
    logic                 aligned;
    logic                 decap_locked;
    logic [MAX_PATHS-1:0] rx_members;
    par_t                 rx_parity;
    logic [CM_W-1:0]      rx_cm;
  } rx_status_t;

  typedef enum logic [2:0] {
    RSZ_IDLE    = 3'd0,
    RSZ_BUSY    = 3'd1,
    RSZ_DONE    = 3'd2,
    RSZ_REFUSED = 3'd3,
    RSZ_NACKED  = 3'd4,
    RSZ_TIMEOUT = 3'd5,
    RSZ_PREEMPTED = 3'd6
  } rsz_result_e;

  typedef struct packed {
    rsz_result_e          result;
    logic                 result_pulse;
    logic                 auto_req;
    logic                 busy;
    logic                 far_busy;
    logic                 txn_held;
    logic [SLOTS_Q_W-1:0] slots_now;
    logic [MAX_PATHS-1:0] tx_members;
    par_t                 tx_parity;
  } rsz_status_t;

  // ---------------------------------------------------------------------
  // Automatic shrink on path failure, from the resize control to the
  // register block
  // ---------------------------------------------------------------------
  typedef enum logic [2:0] {
    AUTO_NONE       = 3'd0,
    AUTO_DONE       = 3'd1,
    AUTO_REFUSED    = 3'd2,
    AUTO_NACKED     = 3'd3,
    AUTO_TIMEOUT    = 3'd4,
    AUTO_IMPOSSIBLE = 3'd5,
    AUTO_RESTARTED  = 3'd6
  } auto_outcome_e;

  typedef enum logic [1:0] {
    PREEMPT_NONE    = 2'd0,
    PREEMPT_ABORTED = 2'd1,
    PREEMPT_STOPPED = 2'd2,
    PREEMPT_WAITED  = 2'd3
  } auto_preempt_e;

  typedef struct packed {
    // levels of AUTO_STATUS
    logic                 due;
    logic                 open;
    logic                 set_aside;
    auto_outcome_e        outcome;
    auto_preempt_e        preempt;
    logic                 preempt_sw;
    logic [MAX_PATHS-1:0] removed;
    logic                 par_removed;
    logic [SLOTS_W-1:0]   slots;
    // last report received with its flag high
    report_t              rx_report;
    // one-cycle events; with evt_done the target is in force
    logic                 evt_done;
    logic                 evt_refused;
    logic                 evt_nacked;
    logic                 evt_timeout;
    logic                 evt_impossible;
    logic                 evt_set_aside;
    logic                 evt_preempted;
  } auto_status_t;

  // ---------------------------------------------------------------------
  // Time-of-day transfer
  // ---------------------------------------------------------------------
  localparam int unsigned TOD_SEC_W = 48;
  localparam int unsigned TOD_NS_W = 32;
  localparam int unsigned TOD_FRAC_W = 16;
  localparam int unsigned TOD_NS_PER_SEC = 1_000_000_000;

  // Local time as on i_tod: seconds, nanoseconds 0 to 999,999,999 and
  // 2^-16 ns (one LSB)
  typedef struct packed {
    logic [TOD_SEC_W-1:0]  sec;
    logic [TOD_NS_W-1:0]   ns;
    logic [TOD_FRAC_W-1:0] frac;
  } tod_t;

  localparam int unsigned TOD_W = $bits(tod_t);

  // Time frames have SEQ bits 6:0 zero. The message rides in TD of the
  // frames 2 to 117 of each multiframe, two bits per frame.
  localparam int unsigned TOD_MF_BITS = 7;
  localparam int unsigned TOD_MF_FRAMES = 1 << TOD_MF_BITS;
  localparam int unsigned TOD_MSG_FIRST = 2;
  localparam int unsigned TOD_MSG_LAST = 117;
  localparam int unsigned TD_W = 2;
  localparam int unsigned TOD_MSG_W = (TOD_MSG_LAST - TOD_MSG_FIRST + 1) * TD_W;

  // TM and TD are bits 5:3 of the MEMBER byte, the three bits that member_t
  // calls rsv
  localparam int unsigned OH0_TM_BIT = 77;
  localparam int unsigned OH0_TD_LSB = 75;

  typedef struct packed {
    logic                  rv;
    logic                  rt;
    logic                  tm;
    logic [TD_W-1:0]       td;
    logic [PATH_IDX_W-1:0] idx;
  } member_tod_t;

  // One-way measurement and sample arithmetic, all in LSB. A measurement
  // saturates at +-(2^62 - 1) once the seconds differ by more than 2^16.
  localparam int unsigned TOD_MEAS_W = 63;
  localparam logic signed [TOD_MEAS_W-1:0] TOD_MEAS_SAT = {1'b0, {(TOD_MEAS_W - 1) {1'b1}}};
  localparam int unsigned TOD_SEC_RANGE = 65536;
  localparam int unsigned TOD_ASYM_W = 32;
  localparam int unsigned TOD_OFFSET_W = 64;
  localparam int unsigned TOD_DELAY_W = 64;

  // Measurement age in far-end time frames, arrival stamps, time frame record
  localparam int unsigned TOD_MEAS_AGE_MAX = 2;
  localparam int unsigned TOD_STAMP_SLOTS = 2;
  localparam int unsigned TOD_RECORD_BITS = 7;
  localparam int unsigned TOD_RECORDS = 1 << TOD_RECORD_BITS;
  localparam int unsigned TOD_SAMPLE_LATENCY_MAX = 256;

  // Cycles from a port to the strobe of its stamp, by which i_tod is delayed
  localparam int unsigned TOD_TX_STAMP_DELAY = 1;
  localparam int unsigned TOD_RX_STAMP_DELAY = 3;

  // Measurement part of a time message
  typedef struct packed {
    logic                         valid;
    logic                         ovr;
    logic                         step;
    logic [PATH_IDX_W-1:0]        path;
    logic [SEQ_W-1:0]             seq;
    logic signed [TOD_MEAS_W-1:0] m;
  } tod_meas_t;

  // Time message, bit 231 first on the line, CRC over everything above it
  typedef struct packed {
    logic                  valid;
    logic                  t1_valid;
    logic [PATH_IDX_W-1:0] path;
    tod_t                  t1;
    tod_meas_t             meas;
    logic [29:0]           rsv;
    logic [15:0]           crc;
  } tod_msg_t;

  // Configuration, beside cfg_t so that today's users of cfg_t are untouched
  typedef struct packed {
    logic                                 tod_en;
    logic [PATH_IDX_W-1:0]                tod_path;
    logic [MAX_PATHS-1:0][TOD_ASYM_W-1:0] tod_asym;
  } tod_cfg_t;

  typedef struct packed {
    logic signed [TOD_OFFSET_W-1:0] offset;
    logic signed [TOD_DELAY_W-1:0]  delay;
    tod_t                           time_ref;
    logic [PATH_IDX_W-1:0]          path;
    logic [SEQ_W-1:0]               seq;
    logic                           ovr;
    logic                           reused;
  } tod_sample_t;

  // Levels of TOD_STATUS and the TOD_SAMPLE valid bit
  typedef struct packed {
    logic [PATH_IDX_W-1:0] tx_path;
    logic                  tx_path_valid;
    logic [PATH_IDX_W-1:0] rx_path;
    logic                  rx_path_valid;
    logic                  meas_valid;
    logic                  far_on;
    logic                  sample_valid;
  } tod_status_t;

  // One-cycle events: a sample, a dropped message, or the reason why a
  // completed message gave none
  typedef struct packed {
    logic sample;
    logic msg_drop;
    logic no_stamp;
    logic stamp_path;
    logic fwd_invalid;
    logic fwd_stale;
    logic fwd_mismatch;
    logic path_diff;
    logic step;
  } tod_evt_t;

  localparam int unsigned TOD_EVT_W = $bits(tod_evt_t);

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------

  // CRC-16-CCITT, polynomial 0x1021, initial value 0xFFFF, MSB first,
  // no reflection and no final XOR
  function automatic logic [15:0] crc16_step(input logic [15:0] crc, input logic bit_in);
    logic feedback;
    feedback   = crc[15] ^ bit_in;
    crc16_step = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
  endfunction

  function automatic logic [15:0] crc16_ccitt16(input logic [15:0] data);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 15; i >= 0; i--) crc = crc16_step(crc, data[i]);
    return crc;
  endfunction

  function automatic logic [15:0] crc16_ccitt24(input logic [23:0] data);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 23; i >= 0; i--) crc = crc16_step(crc, data[i]);
    return crc;
  endfunction

  function automatic logic [15:0] crc16_ccitt32(input logic [31:0] data);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 31; i >= 0; i--) crc = crc16_step(crc, data[i]);
    return crc;
  endfunction

  function automatic logic [JC_WIRE_W-1:0] jc_encode(input jc_t jc);
    return {jc, crc16_ccitt32(jc)};
  endfunction

  function automatic logic jc_crc_ok(input logic [JC_WIRE_W-1:0] wire_jc);
    return crc16_ccitt32(wire_jc[JC_WIRE_W-1:16]) == wire_jc[15:0];
  endfunction

  function automatic logic [MSG_WIRE_W-1:0] msg_encode(input msg_t msg);
    return {msg, crc16_ccitt24(msg)};
  endfunction

  function automatic logic msg_crc_ok(input logic [MSG_WIRE_W-1:0] wire_msg);
    return crc16_ccitt24(wire_msg[MSG_WIRE_W-1:16]) == wire_msg[15:0];
  endfunction

  // ID CRC of word 0 over SEQ, MEMBER and RDEF
  function automatic logic [15:0] oh0_id_crc(input logic [SEQ_W-1:0] seq, input member_t member,
                                             input logic [MAX_PATHS-1:0] rdef);
    return crc16_ccitt32({seq, member, rdef});
  endfunction

  // The same with no report: RV, RT and RDEF zero
  function automatic logic [15:0] id_crc(input logic [SEQ_W-1:0] seq, input logic [7:0] member);
    return crc16_ccitt32({seq, member, 8'h00});
  endfunction

  function automatic logic [31:0] hdr_encode(input hdr_len_t len_field);
    return {len_field, crc16_ccitt16(len_field)};
  endfunction

  // Sequence comparison modulo 2^16: a is at or after b
  function automatic logic seq_ge(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return ~diff[SEQ_W-1];
  endfunction

  // Demap FIFO depth in beats: half a frame of eight members, from 64 to 256
  // rows, so that both the beat RAM and its flag twin tile onto macro shapes
  // or stay in flops. The demapper and the rate recovery both size from it.
  function automatic int unsigned demap_fifo_beats(input int unsigned frame_words);
    if (frame_words >= 1024) return 512;
    if (frame_words >= 256) return frame_words / 2;
    return 128;
  endfunction

  // Type of an answer to a REQ, or to a PREQ, with its answer code
  function automatic msg_type_e msg_answer_type(input logic preq, input answer_e answer);
    return msg_type_e'({1'b1, preq, answer});
  endfunction

  // Path of a parity field as a one-hot mask, empty when no parity is in force
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MAX_PATHS-1:0] par_onehot(input par_t par);
    logic [MAX_PATHS-1:0] onehot;
    onehot = '0;
    if (par.valid) onehot[par.idx] = 1'b1;
    return onehot;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [3:0] popcount8(input logic [MAX_PATHS-1:0] mask);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < MAX_PATHS; i++) count = count + 4'(mask[i]);
    return count;
  endfunction

  // Frame j of a multiframe (SEQ bits 6:0) carries message bits 235 - 2j
  // and 234 - 2j in TD
  function automatic logic tod_msg_frame(input logic [TOD_MF_BITS-1:0] frame);
    return frame >= TOD_MF_BITS'(TOD_MSG_FIRST) && frame <= TOD_MF_BITS'(TOD_MSG_LAST);
  endfunction

  function automatic logic [TD_W-1:0] tod_td(input tod_msg_t msg,
                                             input logic [TOD_MF_BITS-1:0] frame);
    logic        [TOD_MSG_W-1:0] bits;
    int unsigned                 position;
    bits     = msg;
    position = TOD_MSG_W - 1 - TD_W * (32'(frame) - TOD_MSG_FIRST);
    if (!tod_msg_frame(frame)) return '0;
    return bits[position-:TD_W];
  endfunction

  // CRC of a time message over bits 231:16
  function automatic logic [15:0] tod_msg_crc(input tod_msg_t msg);
    logic [TOD_MSG_W-1:0] bits;
    logic [         15:0] crc;
    bits = msg;
    crc  = 16'hFFFF;
    for (int i = TOD_MSG_W - 1; i >= 16; i--) crc = crc16_step(crc, bits[i]);
    return crc;
  endfunction

endpackage

// Merge against a model of aligned member frames: identifiers, JC vote, lanes, parity
// rebuild and realignment
module tb_reasm;
  import bl_pkg::*;
  import bl_tlm_pkg::row_t;
  import bl_tlm_pkg::entity_t;
  import bl_tlm_pkg::entity_q;
  import bl_tlm_pkg::oh_info_t;

  parameter int unsigned NUM_PATHS = 8;
  parameter int unsigned FRAME_WORDS = 64;

  localparam int unsigned WORD_W = $clog2(FRAME_WORDS);
  localparam int unsigned PAY_ROWS = FRAME_WORDS - 2;
  localparam int unsigned MP = bl_tlm_pkg::MAX_PATHS;

  logic                               clk;
  logic                               rst_n;
  logic                               row_valid;
  logic [    SEQ_W-1:0]               row_seq;
  logic [   WORD_W-1:0]               row_word;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] row_data;
  logic [NUM_PATHS-1:0]               row_path_valid;
  logic                               aligned;
  logic                               pay_valid;
  logic                               pay_first;
  logic [    SEQ_W-1:0]               pay_seq;
  logic [NUM_PATHS-1:0][ENTITY_W-1:0] pay_data;
  logic [NUM_PATHS-1:0]               pay_err;
  jc_t                                pay_jc;
  logic                               pay_jc_lost;
  logic [    SEQ_W-1:0]               pay_jc_seq;
  logic [NUM_PATHS-1:0]               members;
  par_t                               parity;
  logic                               realign_req;
  logic                               far_frame;
  logic [SEQ_W-1:0]                   far_seq;
  logic [TD_W-1:0]                    far_td;
  msg_t                               far_req_msg;
  logic                               far_req_ok;
  msg_t                               far_rsp_msg;
  logic                               far_rsp_ok;
  report_t                            far_report;
  logic                               far_report_ok;
  report_t                            own_report;
  logic [NUM_PATHS-1:0]               evt_jc_crc_err;
  logic [NUM_PATHS-1:0]               evt_id_bad;
  logic                               evt_jc_lost;
  logic [NUM_PATHS-1:0]               evt_rebuilt;
  logic                               evt_par_mismatch;
  logic                               evt_par_unrec;

  bl_reasm #(
      .NUM_PATHS  (NUM_PATHS),
      .FRAME_WORDS(FRAME_WORDS)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_row_valid       (row_valid),
      .i_row_seq         (row_seq),
      .i_row_word        (row_word),
      .i_row_data        (row_data),
      .i_row_path_valid  (row_path_valid),
      .i_aligned         (aligned),
      .i_report_sample   (report_sample),
      .o_pay_valid       (pay_valid),
      .o_pay_first       (pay_first),
      .o_pay_seq         (pay_seq),
      .o_pay_data        (pay_data),
      .o_pay_err         (pay_err),
      .o_pay_jc          (pay_jc),
      .o_pay_jc_lost     (pay_jc_lost),
      .o_pay_jc_seq      (pay_jc_seq),
      .o_members         (members),
      .o_parity          (parity),
      .o_realign_req     (realign_req),
      .o_far_frame       (far_frame),
      .o_far_seq         (far_seq),
      .o_far_td          (far_td),
      .o_far_req_msg     (far_req_msg),
      .o_far_req_ok      (far_req_ok),
      .o_far_rsp_msg     (far_rsp_msg),
      .o_far_rsp_ok      (far_rsp_ok),
      .o_far_report      (far_report),
      .o_far_report_ok   (far_report_ok),
      .o_own_report      (own_report),
      .o_evt_jc_crc_err  (evt_jc_crc_err),
      .o_evt_id_bad      (evt_id_bad),
      .o_evt_jc_lost     (evt_jc_lost),
      .o_evt_rebuilt     (evt_rebuilt),
      .o_evt_par_mismatch(evt_par_mismatch),
      .o_evt_par_unrec   (evt_par_unrec)
  );

  typedef struct {
    logic [SEQ_W-1:0]                   seq;
    bit                                 first;
    logic [NUM_PATHS-1:0][ENTITY_W-1:0] data;
    logic [NUM_PATHS-1:0]               err;
    jc_t                                jc;
    logic [SEQ_W-1:0]                   jc_seq;
    bit                                 lost;
    logic [NUM_PATHS-1:0]               rebuilt;
    bit                                 mismatch;
    bit                                 unrec;
  } pay_exp_t;

  typedef struct {
    bit      req_ok;
    msg_t    req;
    bit      rsp_ok;
    msg_t    rsp;
    bit      report_ok;
    report_t report;
    logic [SEQ_W-1:0] seq;
    logic [TD_W-1:0]  td;
  } far_exp_t;

  // Per-frame faults
  typedef struct {
    bit [NUM_PATHS-1:0] row0_invalid;
    bit [NUM_PATHS-1:0] row1_invalid;
    bit [NUM_PATHS-1:0] fas_bad;
    bit [NUM_PATHS-1:0] idcrc_bad;
    bit [NUM_PATHS-1:0] seq_bad;
    bit [NUM_PATHS-1:0] member_bad;
    bit [NUM_PATHS-1:0] new_bad;
    bit [NUM_PATHS-1:0] rep_bad;
    bit [NUM_PATHS-1:0] rep_other;
    bit [NUM_PATHS-1:0] msg_bad;
    bit [NUM_PATHS-1:0] msg_other;
    int unsigned        word_invalid_pct;
    bit [NUM_PATHS-1:0] payload_dead;      // every payload word invalid
    bit [NUM_PATHS-1:0] payload_flip;      // one bit flipped in every payload word
    int unsigned        flip_pct;          // payload words with a flipped bit
    int unsigned        cut_after;         // rows sent, FRAME_WORDS for the whole frame
    bit [NUM_PATHS-1:0] report_bad;        // a report bit flipped under the old ID CRC
    int                 aligned_flip_at;   // word at which the deskew's aligned flag turns
    bit [NUM_PATHS-1:0] slip_paths;        // a word 0 of the path's own at row slip_row
    int unsigned        slip_row;          // and other words after it
    bit [NUM_PATHS-1:0] word0_copies;      // client data holding the member's own word 0
  } fault_t;

  string                       test_name;
  int unsigned                 frames;
  int unsigned                 fault_pct;
  int unsigned                 gap_pct;
  int unsigned                 errors;
  string                       first_error;
  longint unsigned             cycle;

  pay_exp_t                    exp_pay                                                [        $];
  far_exp_t                    exp_far                                                [        $];
  int unsigned                 exp_id_bad                                             [NUM_PATHS];
  int unsigned                 exp_crc_err                                            [NUM_PATHS];
  int unsigned                 got_id_bad                                             [NUM_PATHS];
  int unsigned                 got_crc_err                                            [NUM_PATHS];
  int unsigned                 exp_lost;
  int unsigned                 got_lost;
  int unsigned                 exp_realign;
  int unsigned                 got_realign;
  int unsigned                 rows_checked;
  int unsigned                 frames_lost_seen;
  bit                          parity_mode;
  int unsigned                 got_rebuilt;
  int unsigned                 got_mismatch;
  int unsigned                 got_unrec;
  int unsigned                 exact_rebuilds;
  int unsigned                 lost_parity_rows;

  // Failure reports: this end's own, modelled from the rows driven, and the far end's
  bit              [NUM_PATHS-1:0] row_pass;  // identifier check of the row driven, as predicted
  bit                          own_row0_a;  // row 0 in the unit's input register
  bit              [NUM_PATHS-1:0] own_pass_a;
  report_t                     exp_own;
  bit                          exp_rt_sent;
  bit              [MAX_PATHS-1:0] exp_rdef_sent;
  bit                          exp_span;
  bit              [MAX_PATHS-1:0] exp_span_bad;
  int unsigned                 own_multi_spans;   // samples whose span held two frames or more
  int unsigned                 own_repeats;       // samples with no frame judged since the last
  int unsigned                 span_frames;
  int unsigned                 own_checked;
  int unsigned                 own_judged;
  int unsigned                 own_rdef_set;
  int unsigned                 own_rv_falls;
  int unsigned                 far_reports;
  int unsigned                 far_report_none;
  int unsigned                 far_report_later_path;
  int unsigned                 far_report_bad_skipped;
  int unsigned                 far_td_set;

  // Receiver model state
  jc_t                         jc_used;  // JC in force, previous frame's on a loss
  logic            [SEQ_W-1:0] jc_used_seq;  // frame that carried it
  oh_info_t                    prev_info                                              [       MP];
  bit              [   MP-1:0] prev_ok;
  bit                          prev_held;
  // Read pointer continuity: every frame from a jump on is marked errored up to and
  // including the first one that carries data
  bit                          ptr_held;
  bit                          cut_pending;
  int unsigned                 late_marks;  // data frames marked after a jump, not the first
  int unsigned                 slipped_rows;  // payload rows with a slipped lane
  int unsigned                 word0_rows;  // payload rows with a copy of a word 0
  bit                          random_copies;
  bit                          last_complete;
  logic            [SEQ_W-1:0] last_sent_seq;
  logic            [SEQ_W-1:0] prev_seq;
  bit                          dead_once;

  // Transmitter model state
  logic            [SEQ_W-1:0] tx_seq;
  bit                          hold_empty;
  bit                          hold_members;  // mask and parity kept, Cm still random
  bl_tlm_pkg::jc_t             jc_now;
  bl_tlm_pkg::jc_t             jc_next;
  bl_tlm_pkg::jc_t             jc_plan                                                [        $];

  task automatic fail(input string what);
    errors++;
    if (first_error == "") first_error = what;
    $error("%s", what);
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle > 64'd3_000_000);
    $display("TEST FAILED: %s: watchdog after %0d cycles", test_name, cycle);
    $fatal(1, "watchdog");
  end

  // Output checker
  always @(posedge clk) begin
    if (rst_n) begin
      if (pay_valid) begin
        if (exp_pay.size() == 0) fail("payload row with none expected");
        else begin
          pay_exp_t e;
          e = exp_pay.pop_front();
          rows_checked++;
          if (pay_first !== e.first || pay_seq !== e.seq)
            fail($sformatf(
                 "row %0d: first %b seq %0d, expected %b %0d",
                 rows_checked,
                 pay_first,
                 pay_seq,
                 e.first,
                 e.seq
                 ));
          for (int k = 0; k < NUM_PATHS; k++) begin
            if (pay_data[k] !== e.data[k] || pay_err[k] !== e.err[k])
              fail($sformatf(
                   "frame %0d row %0d lane %0d: %h err %b, expected %h err %b",
                   e.seq,
                   rows_checked,
                   k,
                   pay_data[k],
                   pay_err[k],
                   e.data[k],
                   e.err[k]
                   ));
          end
          if (pay_first) begin
            if (pay_jc !== e.jc || pay_jc_lost !== e.lost)
              fail($sformatf(
                   "frame %0d: JC %h lost %b, expected %h %b",
                   e.seq,
                   pay_jc,
                   pay_jc_lost,
                   e.jc,
                   e.lost
                   ));
            if (pay_jc_seq !== e.jc_seq)
              fail($sformatf(
                   "frame %0d: JC from frame %0d, expected %0d", e.seq, pay_jc_seq, e.jc_seq));
            if (members !== e.jc.mask[NUM_PATHS-1:0])
              fail($sformatf(
                   "frame %0d: members %b, expected %b", e.seq, members, e.jc.mask[NUM_PATHS-1:0]));
            if (parity !== e.jc.par)
              fail($sformatf("frame %0d: parity %h, expected %h", e.seq, parity, e.jc.par));
            if (pay_jc_lost) frames_lost_seen++;
          end
          if (evt_rebuilt !== e.rebuilt || evt_par_mismatch !== e.mismatch ||
              evt_par_unrec !== e.unrec)
            fail($sformatf(
                 "frame %0d row %0d: rebuilt %b mismatch %b unrecoverable %b, expected %b %b %b",
                 e.seq,
                 rows_checked,
                 evt_rebuilt,
                 evt_par_mismatch,
                 evt_par_unrec,
                 e.rebuilt,
                 e.mismatch,
                 e.unrec
                 ));
          got_rebuilt += $countones(evt_rebuilt);
          got_mismatch += evt_par_mismatch;
          got_unrec += evt_par_unrec;
        end
      end else begin
        if (pay_first) fail("first without valid");
        if (evt_rebuilt !== '0 || evt_par_mismatch !== 1'b0 || evt_par_unrec !== 1'b0)
          fail($sformatf(
               "parity event outside a payload row: rebuilt %b mismatch %b unrecoverable %b",
               evt_rebuilt,
               evt_par_mismatch,
               evt_par_unrec
               ));
      end
      if (far_frame) begin
        if (exp_far.size() == 0) fail("far-end frame with none expected");
        else begin
          far_exp_t f;
          f = exp_far.pop_front();
          if (far_req_ok !== f.req_ok || (f.req_ok && far_req_msg !== f.req))
            fail($sformatf(
                 "request channel %b %h, expected %b %h", far_req_ok, far_req_msg, f.req_ok, f.req
                 ));
          if (far_rsp_ok !== f.rsp_ok || (f.rsp_ok && far_rsp_msg !== f.rsp))
            fail($sformatf(
                 "response channel %b %h, expected %b %h", far_rsp_ok, far_rsp_msg, f.rsp_ok, f.rsp
                 ));
          // With no path passed the report reads zero, so that its RV is clear
          if (far_report_ok !== f.report_ok || far_report !== f.report)
            fail($sformatf(
                 "far report %b %h, expected %b %h",
                 far_report_ok,
                 far_report,
                 f.report_ok,
                 f.report
                 ));
          // TD comes from the same path as the report, with the frame's sequence number
          if (far_seq !== f.seq || far_td !== f.td)
            fail($sformatf(
                 "far frame %h TD %b, expected frame %h TD %b", far_seq, far_td, f.seq, f.td));
          far_reports++;
          if (!f.report_ok) far_report_none++;
          if (far_td != '0) far_td_set++;
        end
      end
      for (int p = 0; p < NUM_PATHS; p++) begin
        got_id_bad[p] += evt_id_bad[p];
        got_crc_err[p] += evt_jc_crc_err[p];
      end
      got_lost += evt_jc_lost;
      got_realign += realign_req;
    end
  end

  // Report sample strobe of the striping: one pulse every sample_period cycles, with up to
  // a quarter of jitter either way, so spans of none, one or several judged frames occur
  logic        report_sample;
  int unsigned sample_period;
  int unsigned sample_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      report_sample <= 1'b0;
      sample_wait = sample_period;
    end else if (sample_wait == 0) begin
      report_sample <= 1'b1;
      sample_wait = sample_period * 3 / 4 + $urandom % (sample_period / 2 + 1);
    end else begin
      report_sample <= 1'b0;
      sample_wait--;
    end
  end

  // This end's report. The unit judges row 0 in its input register, one cycle after the row
  // is driven, if the deskew is aligned in that cycle. A report sums up the frames judged
  // since the last sample: RT inverted and the paths bad in every one of them, or the
  // sampled report again when none was judged. RV is set from the first judged row 0 until
  // aligned falls.
  always @(posedge clk) begin
    bit                 judge;
    bit [MAX_PATHS-1:0] bad;
    if (!rst_n) begin
      exp_own       = '0;
      exp_rt_sent   = 1'b0;
      exp_rdef_sent = '0;
      exp_span      = 1'b0;
      exp_span_bad  = '0;
      span_frames   = 0;
      own_row0_a    = 1'b0;
      own_pass_a    = '0;
    end else begin
      exp_own.rt   = exp_span ? ~exp_rt_sent : exp_rt_sent;
      exp_own.rdef = exp_span ? exp_span_bad : exp_rdef_sent;
      own_checked++;
      if (own_report !== exp_own)
        fail($sformatf("own report %h, expected %h", own_report, exp_own));
      if (exp_own.rv && !aligned) own_rv_falls++;
      judge = own_row0_a && aligned;
      bad   = '0;
      for (int p = 0; p < NUM_PATHS; p++) bad[p] = !own_pass_a[p];
      if (report_sample) begin
        exp_rt_sent   = exp_own.rt;
        exp_rdef_sent = exp_own.rdef;
        if (!exp_span) own_repeats++;
        if (span_frames > 1) own_multi_spans++;
      end
      if (judge) begin
        exp_span_bad = (exp_span && !report_sample) ? (exp_span_bad & bad) : bad;
        span_frames  = (exp_span && !report_sample) ? span_frames + 1 : 1;
        exp_span     = 1'b1;
        own_judged++;
        if (bad != '0) own_rdef_set++;
      end else if (report_sample) begin
        exp_span    = 1'b0;
        span_frames = 0;
      end
      exp_own.rv = aligned && (exp_own.rv || own_row0_a);
      own_row0_a = row_valid && row_word == '0;
      own_pass_a = row_pass;
    end
  end

  // Parity field on a random path outside the mask, or none
  function automatic logic [7:0] random_par(input logic [7:0] mask);
    logic [7:0] free;
    par_t par;
    free = ~mask & 8'((1 << NUM_PATHS) - 1);
    par  = '0;
    if (mask == '0 || free == '0 || $urandom % 4 == 0) return par;
    do par.idx = PATH_IDX_W'($urandom % NUM_PATHS); while (!free[par.idx]);
    par.valid = 1'b1;
    return par;
  endfunction

  function automatic bl_tlm_pkg::jc_t random_jc(input bl_tlm_pkg::jc_t from);
    bl_tlm_pkg::jc_t jc;
    int unsigned p;
    jc = from;
    if (hold_empty) return '0;
    if (jc_plan.size() != 0) return jc_plan.pop_front();
    if (hold_members) begin
      p = bl_tlm_pkg::payload_entities(jc.mask, FRAME_WORDS);
      jc.cm = (p == 0) ? '0 : 16'($urandom % (p + 1));
      return jc;
    end
    if ($urandom % 8 == 0) begin
      do
      jc.mask = 8'($urandom) & 8'((1 << NUM_PATHS) - 1);
      while (jc.mask == '0 && $urandom % 4 != 0);
      if (parity_mode) jc.par = random_par(jc.mask);
    end else if (parity_mode && $urandom % 8 == 0) begin
      jc.par = random_par(jc.mask);
    end
    // a good copy whose parity path is also a data member
    if (parity_mode && jc.mask != '0 && $urandom % 60 == 0) begin
      par_t par;
      par.valid = 1'b1;
      par.rsv = '0;
      par.idx = PATH_IDX_W'(bl_tlm_pkg::path_of_rank(jc.mask, 0));
      jc.par = par;
    end
    p = bl_tlm_pkg::payload_entities(jc.mask, FRAME_WORDS);
    jc.cm = (p == 0) ? '0 : 16'($urandom % (p + 1));
    if ($urandom % 50 == 0) jc.cm = 16'(p + 1);  // a good copy that cannot be demapped
    return jc;
  endfunction

  function automatic msg_t random_msg();
    msg_t m;
    do m.mtype = msg_type_e'($urandom % 16); while (m.mtype inside {4'h4, 4'h5, 4'h7});
    m.txn   = 4'($urandom);
    m.arg   = 16'($urandom);
    return m;
  endfunction

  function automatic entity_t flip(input entity_t word, input int unsigned lsb,
                                   input int unsigned width);
    return word ^ (entity_t'(1) << (lsb + $urandom % width));
  endfunction

  function automatic fault_t no_faults();
    fault_t f;
    f = '{default: '0};
    f.cut_after = FRAME_WORDS;
    f.aligned_flip_at = -1;
    return f;
  endfunction

  function automatic bit [NUM_PATHS-1:0] pick(input int unsigned pct);
    bit [NUM_PATHS-1:0] b;
    for (int p = 0; p < NUM_PATHS; p++) b[p] = ($urandom % 1000) < pct * 10;
    return b;
  endfunction

  function automatic fault_t random_faults(input int unsigned pct);
    fault_t f;
    f = no_faults();
    f.row0_invalid = pick(pct / 2);
    f.row1_invalid = pick(pct / 2);
    f.fas_bad = pick(pct / 3);
    f.idcrc_bad = pick(pct / 3);
    f.seq_bad = pick(pct / 3);
    f.member_bad = pick(pct / 3);
    f.new_bad = pick(pct);
    f.rep_bad = pick(pct);
    f.rep_other = pick(pct / 4);
    f.msg_bad = pick(pct);
    f.msg_other = pick(pct / 2);
    f.word_invalid_pct = pct / 4;
    f.report_bad = pick(pct / 3);
    if ($urandom % 10 == 0) f.aligned_flip_at = $urandom % FRAME_WORDS;
    if (parity_mode) f.flip_pct = pct / 4;
    if (random_copies) f.word0_copies = pick(50);
    return f;
  endfunction

  // Builds, drives and predicts one frame of every path
  task automatic drive_frame(input fault_t f);
    entity_t                         src         [          $];
    row_t                            rows        [          $];
    entity_q                         words       [         MP];
    msg_t                            req;
    msg_t                            rsp;
    oh_info_t                        info        [         MP];
    bit              [       MP-1:0] id_ok;
    bit              [       MP-1:0] cur_ok;
    bit              [NUM_PATHS-1:0] word_ok     [FRAME_WORDS];
    bit              [NUM_PATHS-1:0] flipped     [FRAME_WORDS];
    par_t                            tx_par;
    bl_tlm_pkg::jc_t                 voted;
    int unsigned                     good_copies;
    bit                              lost;
    bit                              jump_mark;
    bit              [NUM_PATHS-1:0] scope;
    bl_tlm_pkg::jc_t                 jc_other;
    far_exp_t                        far;

    // Transmit side
    jc_next = random_jc(jc_now);
    for (int unsigned i = 0; i < jc_now.cm; i++)
      src.push_back({$urandom, $urandom, $urandom, $urandom});
    void'(bl_tlm_pkg::map_frame(src, jc_now, FRAME_WORDS, rows));
    req = random_msg();
    rsp = random_msg();
    for (int p = 0; p < NUM_PATHS; p++)
      bl_tlm_pkg::build_member_frame(p, tx_seq, jc_next, jc_now, req, rsp, rows, words[p]);

    // The parity path of the frame's own JC carries the XOR of the row's lanes. The model
    // sends stuff on every path outside the mask, so the parity word is filled in here.
    tx_par = jc_now.par;
    if (tx_par.valid && 32'(tx_par.idx) < NUM_PATHS && !jc_now.mask[tx_par.idx]) begin
      foreach (rows[r]) begin
        entity_t x;
        x = '0;
        for (int k = 0; k < MP; k++) x = x ^ rows[r][k];
        words[tx_par.idx][r+2] = x;
      end
    end

    // Every path carries its own random report and reserved bits, so the far report shows
    // which path it was taken from. Only the index bits of MEMBER are checked.
    for (int p = 0; p < NUM_PATHS; p++) begin
      entity_t w0;
      w0 = words[p][0];
      w0[79:75] = 5'($urandom);
      w0[71:64] = 8'($urandom);
      w0[63:48] = bl_tlm_pkg::crc16_field(64'(w0[95:64]), 32);
      words[p][0] = w0;
    end

    // Client data that copies the word 0 of its own member, in one row out of three, with
    // the parity word kept true to the rows
    foreach (rows[r]) begin
      bit copied;
      copied = 1'b0;
      if (r % 3 == 1) begin
        for (int k = 0; k < bl_tlm_pkg::popcount(jc_now.mask); k++) begin
          int p;
          p = bl_tlm_pkg::path_of_rank(jc_now.mask, k);
          if (p < NUM_PATHS && f.word0_copies[p]) begin
            rows[r][k] = words[p][0];
            words[p][r+2] = words[p][0];
            copied = 1'b1;
          end
        end
      end
      if (copied && tx_par.valid && 32'(tx_par.idx) < NUM_PATHS && !jc_now.mask[tx_par.idx]) begin
        entity_t x;
        x = '0;
        for (int k = 0; k < MP; k++) x = x ^ rows[r][k];
        words[tx_par.idx][r+2] = x;
      end
    end

    // Faults on the line
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (f.report_bad[p]) begin
        entity_t w0;
        w0 = words[p][0];
        case ($urandom % 3)
          0: w0[79] = ~w0[79];
          1: w0[78] = ~w0[78];
          default: w0 = flip(w0, 64, 8);
        endcase
        words[p][0] = w0;
      end
      if (f.fas_bad[p]) words[p][0] = flip(words[p][0], 96, 32);
      if (f.idcrc_bad[p]) words[p][0] = flip(words[p][0], 48, 16);
      if (f.seq_bad[p])
        words[p][0] = bl_tlm_pkg::overhead0(
            tx_seq + 16'd7, p, jc_next
        ) & ~entity_t'(48'hFFFF_FFFF_FFFF) | (words[p][0] & entity_t'(48'hFFFF_FFFF_FFFF));
      if (f.member_bad[p])
        words[p][0] = bl_tlm_pkg::overhead0(
            tx_seq, (p + 1) % MP, jc_next
        ) & ~entity_t'(48'hFFFF_FFFF_FFFF) | (words[p][0] & entity_t'(48'hFFFF_FFFF_FFFF));
      if (f.new_bad[p]) words[p][0] = flip(words[p][0], 0, 48);
      if (f.rep_bad[p]) words[p][1] = flip(words[p][1], 80, 48);
      if (f.rep_other[p]) begin
        jc_other = jc_now;
        jc_other.cm = jc_other.cm ^ 16'h0001;
        words[p][1][127:80] = bl_tlm_pkg::jc_wire(jc_other);
      end
      if (f.msg_other[p]) begin
        words[p][1][79:40] = bl_tlm_pkg::msg_wire(random_msg());
        words[p][1][39:0]  = bl_tlm_pkg::msg_wire(random_msg());
      end
      if (f.msg_bad[p]) begin
        words[p][1] = flip(words[p][1], 40, 40);
        words[p][1] = flip(words[p][1], 0, 40);
      end
    end
    for (int w = 0; w < FRAME_WORDS; w++) begin
      for (int p = 0; p < NUM_PATHS; p++) begin
        word_ok[w][p] = ($urandom % 100) >= f.word_invalid_pct;
        if (w == 0 && f.row0_invalid[p]) word_ok[w][p] = 1'b0;
        if (w == 1 && f.row1_invalid[p]) word_ok[w][p] = 1'b0;
        if (w >= 2 && f.payload_dead[p]) word_ok[w][p] = 1'b0;
        flipped[w][p] = w >= 2 && (f.payload_flip[p] || (f.flip_pct != 0 && ($urandom % 100) < f.flip_pct));
        if (flipped[w][p]) words[p][w] = flip(words[p][w], 0, ENTITY_W);
      end
    end

    // A slip: the path restarts at row slip_row with a word 0 of a new stream. The merge
    // cannot tell that word from client data, so the words pass as received.
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (f.slip_paths[p] && f.slip_row >= 2) begin
        words[p][f.slip_row] = bl_tlm_pkg::overhead0(16'd0, p, jc_now);
        for (int w = f.slip_row + 1; w < FRAME_WORDS; w++)
          words[p][w] = {$urandom, $urandom, $urandom, $urandom};
      end
    end

    // Receiver prediction
    for (int p = 0; p < MP; p++) begin
      info[p]   = '0;
      id_ok[p]  = 1'b0;
      cur_ok[p] = 1'b0;
    end
    for (int p = 0; p < NUM_PATHS; p++) begin
      info[p] = bl_tlm_pkg::parse_overhead(words[p][0], words[p][1]);
      id_ok[p] = word_ok[0][p] && info[p].fas_ok && info[p].id_ok && info[p].seq == tx_seq &&
                 info[p].member[2:0] == 3'(p);
      cur_ok[p] = id_ok[p] && word_ok[1][p];
      if (word_ok[0][p] && !id_ok[p]) exp_id_bad[p]++;
      if (id_ok[p] && !info[p].jc_new_ok) exp_crc_err[p]++;
      if (f.cut_after > 1 && cur_ok[p] && !info[p].jc_rep_ok) exp_crc_err[p]++;
    end
    if (!(prev_held && prev_seq + 16'd1 == tx_seq)) prev_ok = '0;

    if (f.cut_after > 1) begin
      lost = !bl_tlm_pkg::vote_jc(prev_info, prev_ok, info, cur_ok, voted, good_copies);
      if (!lost && ((voted.mask >> NUM_PATHS) != 0 || voted.cm > bl_tlm_pkg::payload_entities(
              voted.mask, FRAME_WORDS
          )))
        lost = 1'b1;
      if (!lost && voted.par.valid && (32'(voted.par.idx) >= NUM_PATHS ||
                                    voted.mask[voted.par.idx] || voted.mask == '0))
        lost = 1'b1;
      if (!lost) begin
        jc_used     = jc_t'(voted);
        jc_used_seq = tx_seq;
      end
      if (lost) exp_lost++;

      // Far-end messages, and the far end's report from row 0 of the first path that passed
      far = '{default: '0};
      far.seq = tx_seq;
      for (int p = NUM_PATHS - 1; p >= 0; p--) begin
        if (id_ok[p]) begin
          far.report_ok = 1'b1;
          far.report = '{rv: words[p][0][79], rt: words[p][0][78], rdef: words[p][0][71:64]};
          far.td = words[p][0][76:75];
        end
      end
      if (far.report_ok && !id_ok[0]) far_report_later_path++;
      for (int p = 0; p < NUM_PATHS; p++) begin
        if (f.report_bad[p] && word_ok[0][p] && !id_ok[p]) far_report_bad_skipped++;
      end
      for (int p = NUM_PATHS - 1; p >= 0; p--) begin
        if (cur_ok[p] && info[p].req_ok) begin
          far.req_ok = 1'b1;
          far.req = msg_t'(info[p].req);
        end
        if (cur_ok[p] && info[p].rsp_ok) begin
          far.rsp_ok = 1'b1;
          far.rsp = msg_t'(info[p].rsp);
        end
      end
      exp_far.push_back(far);

      // Realignment watch
      scope = jc_used.mask[NUM_PATHS-1:0];
      if (scope == '0) scope = '1;
      else if (jc_used.par.valid) scope[jc_used.par.idx] = 1'b1;
      if ((id_ok[NUM_PATHS-1:0] & scope) == '0) begin
        if (dead_once) begin
          exp_realign++;
          dead_once = 1'b0;
        end else dead_once = 1'b1;
      end else dead_once = 1'b0;

      // Payload rows
      jump_mark = ptr_held && !(last_complete && tx_seq == last_sent_seq + 16'd1);
      if (cut_pending && !jump_mark && f.cut_after > 2 && jc_used.cm != 0) late_marks++;
      jump_mark = jump_mark || cut_pending;
      cut_pending = jump_mark &&
          !(f.cut_after > 2 && bl_tlm_pkg::popcount(jc_used.mask) != 0 && jc_used.cm != 0);
      for (int unsigned r = 0; r < PAY_ROWS && r + 2 < f.cut_after; r++) begin
        pay_exp_t    e;
        int unsigned na;
        int          erased_lane;
        int unsigned erased_count;
        bit          par_ok;
        bit          row_flipped;
        entity_t     syndrome;
        e.seq = tx_seq;
        e.first = (r == 0);
        e.jc = jc_used;
        e.jc_seq = jc_used_seq;
        e.lost = lost;
        e.rebuilt = '0;
        e.mismatch = 1'b0;
        e.unrec = 1'b0;
        na = bl_tlm_pkg::popcount(jc_used.mask);
        erased_lane = -1;
        erased_count = 0;
        row_flipped = 1'b0;
        for (int k = 0; k < NUM_PATHS; k++) begin
          if (k < na) begin
            int p;
            p = bl_tlm_pkg::path_of_rank(jc_used.mask, k);
            e.data[k] = words[p][r+2];
            e.err[k] = !(word_ok[r+2][p] && id_ok[p]);
            if (e.err[k]) begin
              erased_lane = k;
              erased_count++;
            end
            row_flipped |= flipped[r+2][p];
          end else begin
            e.data[k] = '0;
            e.err[k]  = 1'b0;
          end
        end

        // Parity rebuild, from the received words of the parity path and the other lanes
        if (jc_used.par.valid) begin
          par_ok = word_ok[r+2][jc_used.par.idx] && id_ok[jc_used.par.idx];
          row_flipped |= flipped[r+2][jc_used.par.idx];
          syndrome = words[jc_used.par.idx][r+2];
          for (int k = 0; k < na; k++) if (!e.err[k]) syndrome = syndrome ^ e.data[k];
          if (lost) lost_parity_rows++;
          if (par_ok && erased_count == 0) begin
            e.mismatch = syndrome != '0;
          end else if (par_ok && erased_count == 1) begin
            e.data[erased_lane] = syndrome;
            e.err[erased_lane] = 1'b0;
            e.rebuilt[bl_tlm_pkg::path_of_rank(jc_used.mask, erased_lane)] = 1'b1;
            // With the sender's own lane order and no flipped bit, the rebuilt word must be
            // the word that was sent
            if (!row_flipped && jc_used.mask == jc_now.mask && jc_used.par == jc_now.par) begin
              exact_rebuilds++;
              if (syndrome !== rows[r][erased_lane])
                fail($sformatf(
                     "model: frame %0d row %0d lane %0d rebuilt %h, sent %h",
                     tx_seq,
                     r,
                     erased_lane,
                     syndrome,
                     rows[r][erased_lane]
                     ));
            end
          end else if (erased_count != 0) begin
            e.unrec = 1'b1;
          end
        end
        for (int p = 0; p < NUM_PATHS; p++) begin
          if (f.slip_paths[p] && f.slip_row >= 2 && r + 2 >= f.slip_row) begin
            slipped_rows++;
            break;
          end
        end
        if (r % 3 == 1 && (f.word0_copies & jc_now.mask[NUM_PATHS-1:0]) != '0) word0_rows++;
        for (int k = 0; k < na; k++) e.err[k] = e.err[k] || jump_mark;
        exp_pay.push_back(e);
      end
    end
    prev_info = info;
    prev_ok   = '0;
    for (int p = 0; p < NUM_PATHS; p++) prev_ok[p] = id_ok[p] && info[p].jc_new_ok;
    prev_held = 1'b1;
    prev_seq  = tx_seq;

    // Drive
    for (int w = 0; w < FRAME_WORDS && w < f.cut_after; w++) begin
      while (($urandom % 100) < gap_pct) begin
        @(posedge clk);
        row_valid <= 1'b0;
      end
      @(posedge clk);
      if (w == f.aligned_flip_at) aligned <= ~aligned;
      row_valid <= 1'b1;
      row_seq   <= tx_seq;
      row_word  <= WORD_W'(w);
      row_pass  <= (w == 0) ? id_ok[NUM_PATHS-1:0] : '0;
      for (int p = 0; p < NUM_PATHS; p++) begin
        row_data[p] <= words[p][w];
        row_path_valid[p] <= word_ok[w][p];
      end
    end
    @(posedge clk);
    row_valid <= 1'b0;
    ptr_held      = f.cut_after > 0;
    last_complete = f.cut_after >= FRAME_WORDS;
    last_sent_seq = tx_seq;

    tx_seq        = tx_seq + 1'b1;
    jc_now        = jc_next;
  endtask

  // One process drives every frame. Verilator copies a task into each of its
  // call sites, and the fifty calls of the frame task made the test sequence
  // a function of a million lines that took GCC over 15 minutes.
  fault_t frame_fault;
  event   frame_go;
  event   frame_done;

  initial begin
    forever begin
      @(frame_go);
      drive_frame(frame_fault);
      -> frame_done;
    end
  end

  task automatic send_frame(input fault_t f);
    frame_fault = f;
    -> frame_go;
    @(frame_done);
  endtask

  // JC with the given mask and parity path, or no parity when parity_path is negative
  function automatic bl_tlm_pkg::jc_t make_jc(input logic [7:0] mask, input int parity_path);
    bl_tlm_pkg::jc_t jc;
    par_t par;
    int unsigned p;
    par = '0;
    if (parity_path >= 0) begin
      par.valid = 1'b1;
      par.idx   = PATH_IDX_W'(parity_path);
    end
    jc.mask = mask;
    jc.par = par;
    p = bl_tlm_pkg::payload_entities(mask, FRAME_WORDS);
    jc.cm = 16'($urandom % (p + 1));
    return jc;
  endfunction

  // Sends the frame that announces jc, so that jc is in force from the frame after it
  task automatic announce(input bl_tlm_pkg::jc_t jc, input fault_t f);
    jc_plan.push_back(jc);
    send_frame(f);
  endtask

  // Every erasure case of the rebuild with the parity on path q
  task automatic parity_cases(input int q);
    logic [7:0] mask;
    logic [7:0] data;
    int first;
    int last;
    int unsigned na;
    fault_t f;

    // Every other path is a data member, or a random subset of them
    data = 8'((1 << NUM_PATHS) - 1) & ~(8'd1 << q);
    mask = data;
    if ($urandom % 2 == 0) begin
      do mask = data & 8'($urandom); while (mask == '0);
    end
    na = bl_tlm_pkg::popcount(mask);
    first = bl_tlm_pkg::path_of_rank(mask, 0);
    last = bl_tlm_pkg::path_of_rank(mask, na - 1);
    announce(make_jc(mask, q), no_faults());

    // Clean rows pass, one lost lane in every row is rebuilt, whether its words or its
    // identifiers fail
    send_frame(no_faults());
    f = no_faults();
    f.payload_dead[first] = 1'b1;
    send_frame(f);
    f = no_faults();
    f.payload_dead[last] = 1'b1;
    send_frame(f);
    f = no_faults();
    f.row0_invalid[last] = 1'b1;
    send_frame(f);
    f = no_faults();
    f.member_bad[first] = 1'b1;
    send_frame(f);

    // Two lost lanes cannot be rebuilt
    if (na >= 2) begin
      f = no_faults();
      f.payload_dead[first] = 1'b1;
      f.payload_dead[last] = 1'b1;
      send_frame(f);
    end

    // No parity word: one lost lane is unrecoverable, none is no event
    f = no_faults();
    f.payload_dead[q] = 1'b1;
    f.payload_dead[first] = 1'b1;
    send_frame(f);
    f = no_faults();
    f.row0_invalid[q] = 1'b1;
    send_frame(f);

    // A bit error makes every row a mismatch, on a data lane and on the parity word
    f = no_faults();
    f.payload_flip[last] = 1'b1;
    send_frame(f);
    f = no_faults();
    f.payload_flip[q] = 1'b1;
    send_frame(f);

    // Every data member fails its identifiers for two frames. The parity path alone keeps
    // the frames alive, so no realignment is asked for.
    f = no_faults();
    f.row0_invalid = mask[NUM_PATHS-1:0];
    repeat (2) send_frame(f);

    // Scattered losses, some rows with one and some with two
    f = no_faults();
    f.word_invalid_pct = 100 / (na + 1);
    send_frame(f);

    // A data member slips in mid-frame. Its words pass as received, so every row from there
    // on is a mismatch.
    f = no_faults();
    f.slip_paths[last] = 1'b1;
    f.slip_row = 2 + PAY_ROWS / 2;
    send_frame(f);
  endtask

  // The parity field changes only at a frame boundary, and a JC-lost frame keeps the
  // parity of the frame before it
  task automatic parity_changes(input int q);
    logic [7:0] mask;
    int first;
    fault_t f;
    fault_t dead;
    bl_tlm_pkg::jc_t jc;

    mask = 8'((1 << NUM_PATHS) - 1) & ~(8'd1 << q);
    first = bl_tlm_pkg::path_of_rank(mask, 0);
    dead = no_faults();
    dead.payload_dead[first] = 1'b1;

    announce(make_jc(mask, q), no_faults());
    announce(make_jc(mask, -1), dead);  // still rebuilt
    send_frame(dead);  // flagged, no event
    announce(make_jc(mask, q), dead);  // flagged
    send_frame(dead);  // rebuilt again

    // Lost frame with the same parity: rebuilt exactly with the previous JC
    jc = make_jc(mask, q);
    f = no_faults();
    f.new_bad = '1;
    announce(jc, f);
    f = dead;
    f.rep_bad = '1;
    send_frame(f);
    send_frame(dead);

    // Lost frame whose own JC drops the parity: the previous parity still rebuilds, from
    // a path that now sends stuff
    jc = make_jc(mask, -1);
    f = no_faults();
    f.new_bad = '1;
    announce(jc, f);
    f = dead;
    f.rep_bad = '1;
    send_frame(f);
    send_frame(dead);  // no parity in force
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      row_valid <= 1'b0;
    end
  endtask

  task automatic reset_model();
    jc_used = '0;
    jc_used_seq = '0;
    prev_held = 1'b0;
    prev_ok = '0;
    dead_once = 1'b0;
    cut_pending = 1'b0;
    exp_pay.delete();
    exp_far.delete();
  endtask

  task automatic check_counts(input string when);
    for (int p = 0; p < NUM_PATHS; p++) begin
      if (got_id_bad[p] != exp_id_bad[p])
        fail($sformatf(
             "%s: path %0d identifier failures %0d, expected %0d",
             when,
             p,
             got_id_bad[p],
             exp_id_bad[p]
             ));
      if (got_crc_err[p] != exp_crc_err[p])
        fail($sformatf(
             "%s: path %0d JC CRC errors %0d, expected %0d", when, p, got_crc_err[p], exp_crc_err[p]
             ));
    end
    if (got_lost != exp_lost)
      fail($sformatf("%s: %0d JC lost, expected %0d", when, got_lost, exp_lost));
    if (got_realign != exp_realign)
      fail($sformatf("%s: %0d realign requests, expected %0d", when, got_realign, exp_realign));
    if (exp_pay.size() != 0) fail($sformatf("%s: %0d payload rows missing", when, exp_pay.size()));
    if (exp_far.size() != 0)
      fail($sformatf("%s: %0d far-end frames missing", when, exp_far.size()));
  endtask

  initial begin
    fault_t f;
    bl_tlm_pkg::jc_t jc_keep;
    if (!$value$plusargs("test_name=%s", test_name))
      if (!$value$plusargs("test=%s", test_name)) test_name = "reasm";
    if (!$value$plusargs("frames=%d", frames)) frames = 40;
    if (!$value$plusargs("fault_pct=%d", fault_pct)) fault_pct = 6;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("sample_period=%d", sample_period)) sample_period = FRAME_WORDS * 3 / 2;
    parity_mode = $test$plusargs("parity") && NUM_PATHS > 1;
    random_copies = $test$plusargs("word0_copies");

    cycle = 0;
    errors = 0;
    hold_empty = 1'b0;
    hold_members = 1'b0;
    rst_n = 1'b0;
    row_valid = 1'b0;
    row_seq = '0;
    row_word = '0;
    row_data = '0;
    row_path_valid = '0;
    row_pass = '0;
    aligned = 1'b1;
    tx_seq = 16'($urandom);
    jc_now = '0;
    jc_now.mask = 8'((1 << NUM_PATHS) - 1);
    jc_now = random_jc(jc_now);
    reset_model();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Clean frames, the first row in the first cycle after reset
    begin
      int unsigned saved_gap;
      saved_gap = gap_pct;
      gap_pct   = 0;
      repeat (4) send_frame(no_faults());
      gap_pct = saved_gap;
    end

    // Random faults
    repeat (frames) send_frame(random_faults(fault_pct));

    // Parity on every path in turn, then changes of the parity field
    if (parity_mode) begin
      hold_members = 1'b1;
      for (int q = 0; q < NUM_PATHS; q++) parity_cases(q);
      parity_changes(NUM_PATHS - 1);
      parity_changes(0);
      hold_members = 1'b0;
      repeat (frames / 2) send_frame(random_faults(fault_pct));
    end

    // Both copies corrupted on every path
    f = no_faults();
    f.rep_bad = '1;
    send_frame(f);  // repeat copies of this frame lost, new copies of the last frame still good
    f = no_faults();
    f.new_bad = '1;
    send_frame(f);
    f = no_faults();
    f.rep_bad = '1;
    send_frame(f);  // both copies of this frame lost
    send_frame(no_faults());

    // A far end with no container yet: an empty mask with healthy paths is no reason to
    // realign, and with every path failing it is
    hold_empty = 1'b1;
    repeat (6) send_frame(no_faults());
    f = no_faults();
    f.new_bad = '1;
    f.rep_bad = '1;
    repeat (3) send_frame(f);
    f = no_faults();
    f.row0_invalid = '1;
    repeat (2) send_frame(f);
    hold_empty = 1'b0;
    repeat (2) send_frame(no_faults());

    // Failure reports: a corrupted report on the first path is taken from the next one, on
    // every path it is taken from none. The deskew then loses its alignment for three frames,
    // in which nothing is judged, and regains it in the middle of a frame.
    aligned <= 1'b1;
    f = no_faults();
    f.report_bad[0] = 1'b1;
    send_frame(f);
    f.report_bad = '1;
    send_frame(f);
    f = no_faults();
    f.row0_invalid[NUM_PATHS-1] = 1'b1;
    f.aligned_flip_at = FRAME_WORDS / 2;
    send_frame(f);
    f = no_faults();
    f.row0_invalid[0] = 1'b1;
    repeat (2) send_frame(f);
    f.aligned_flip_at = 1;
    send_frame(f);
    send_frame(no_faults());

    // Good copies that disagree
    f = no_faults();
    f.rep_other[0] = 1'b1;
    send_frame(f);
    send_frame(no_faults());

    // A member word invalid throughout a frame
    f = no_faults();
    f.word_invalid_pct = 30;
    send_frame(f);

    // A word 0 of the path's own inside the payload: one path slips, then every path at
    // once, as when the far end restarts after a pause too short for the aligner. The words
    // are delivered as received.
    f = no_faults();
    f.slip_paths[NUM_PATHS-1] = 1'b1;
    f.slip_row = 2 + PAY_ROWS / 2;
    send_frame(f);
    f.slip_paths = '1;
    f.slip_row = 2 + PAY_ROWS / 3;
    send_frame(f);
    send_frame(no_faults());

    // Client data copying the word 0 of its own member, sequence number included, on one
    // path and then on every path, is never flagged. Every path is a member for them.
    announce(make_jc(8'((1 << NUM_PATHS) - 1), -1), no_faults());
    f = no_faults();
    f.word0_copies[0] = 1'b1;
    send_frame(f);
    f.word0_copies = '1;
    repeat (2) send_frame(f);
    send_frame(no_faults());

    // No member valid for two, three and four frames
    for (int dead = 2; dead <= 4; dead++) begin
      repeat (dead) begin
        f = no_faults();
        f.row0_invalid = '1;
        send_frame(f);
      end
      send_frame(no_faults());
    end
    f = no_faults();
    f.seq_bad = '1;
    send_frame(f);
    send_frame(f);
    send_frame(no_faults());

    // The pointer jumps: a frame cut after row 1 and one cut inside its payload
    f = no_faults();
    f.cut_after = 2;
    send_frame(f);
    send_frame(no_faults());
    f.cut_after = 2 + PAY_ROWS / 2;
    send_frame(f);
    // frames that never arrive, so the held new copies announce a JC the next frame lacks
    repeat (5) begin
      tx_seq = tx_seq + 1'b1;
      jc_now = random_jc(jc_now);
    end
    jc_now.cm = jc_now.cm ^ 16'h0001;
    repeat (2) send_frame(no_faults());

    // A far-end restart cuts a frame, and the new container starts at zero slots with an
    // empty mask for three frames. The first frame with data after them must be marked.
    f = no_faults();
    f.cut_after = 2 + PAY_ROWS / 3;
    send_frame(f);
    tx_seq = tx_seq + 16'd1000;
    jc_now = '0;
    hold_empty = 1'b1;
    repeat (2) send_frame(no_faults());
    hold_empty = 1'b0;
    jc_keep = make_jc(8'((1 << NUM_PATHS) - 1), -1);
    jc_keep.cm = 16'(1 + $urandom % bl_tlm_pkg::payload_entities(jc_keep.mask, FRAME_WORDS));
    announce(jc_keep, no_faults());
    repeat (2) send_frame(no_faults());

    // The same with the mask kept and Cm zero, after a jump inside the payload
    f.cut_after = 2 + PAY_ROWS / 2;
    send_frame(f);
    tx_seq = tx_seq + 16'd77;
    jc_now = jc_keep;
    jc_now.cm = '0;
    jc_plan.push_back(jc_now);
    announce(jc_keep, no_faults());
    repeat (2) send_frame(no_faults());

    idle(10);
    check_counts("after traffic");
    if (late_marks < 2) fail("a data frame after a stretch without data was not marked");
    if (slipped_rows == 0) fail("no payload row had a slipped lane");
    if (word0_rows == 0) fail("no payload row carried a copy of a word 0");

    // Reset in mid-frame, then clean traffic again
    fork
      send_frame(no_faults());
      begin
        repeat (FRAME_WORDS / 2) @(posedge clk);
        rst_n <= 1'b0;
      end
    join
    idle(4);
    if (pay_valid !== 1'b0 || far_frame !== 1'b0 || members !== '0)
      fail("outputs not cleared by reset");
    reset_model();
    for (int p = 0; p < NUM_PATHS; p++) begin
      got_id_bad[p]  = 0;
      got_crc_err[p] = 0;
      exp_id_bad[p]  = 0;
      exp_crc_err[p] = 0;
    end
    got_lost = 0;
    exp_lost = 0;
    got_realign = 0;
    exp_realign = 0;
    rst_n <= 1'b1;
    repeat (6) send_frame(random_faults(fault_pct));
    idle(10);
    check_counts("after reset");

    if (frames_lost_seen == 0) fail("no JC-lost frame was seen");
    if (own_judged == 0 || own_rdef_set == 0 || own_rv_falls == 0)
      fail("own report: a case was never seen");
    if ($test$plusargs("expect_repeats") && own_repeats == 0)
      fail("own report: no sample without a judged frame");
    if ($test$plusargs("expect_spans") && own_multi_spans == 0)
      fail("own report: no sample spanning several judged frames");
    if (far_report_none == 0 || far_report_bad_skipped == 0 || far_td_set == 0 ||
        (NUM_PATHS > 1 && far_report_later_path == 0))
      fail("far report: a case was never seen");
    if (parity_mode) begin
      if (got_rebuilt == 0 || got_mismatch == 0 || got_unrec == 0)
        fail("a parity event kind was never seen");
      if (exact_rebuilds == 0) fail("no rebuilt word was compared with the word sent");
      if (lost_parity_rows == 0) fail("no JC-lost frame had parity in force");
    end
    $display("%s: %0d payload rows, %0d lost frames, %0d rows with a copy of a word 0", test_name,
             rows_checked, frames_lost_seen, word0_rows);
    $display(
        "%s: own report checked in %0d cycles, %0d frames judged (%0d with RDEF set), RV fell %0d times, %0d samples repeated, %0d spanned several frames",
        test_name, own_checked, own_judged, own_rdef_set, own_rv_falls, own_repeats, own_multi_spans);
    $display(
        "%s: %0d far reports, %0d with none passed, %0d from a path above 0, %0d corrupted reports skipped, %0d with TD set",
        test_name, far_reports, far_report_none, far_report_later_path, far_report_bad_skipped,
        far_td_set);
    if (parity_mode)
      $display(
          "%s: %0d rebuilt words (%0d compared with the word sent), %0d mismatch rows, %0d unrecoverable rows",
          test_name,
          got_rebuilt,
          exact_rebuilds,
          got_mismatch,
          got_unrec
      );
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else begin
      $display("TEST FAILED: %s: %s", test_name, first_error);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule

// Responder of the resize handshake: answers the far end's requests for its
// transmit direction. A REQ or PREQ is judged once, on the paths it adds to
// our receive members or as our receive parity, and the answer is repeated
// every frame until the request channel shows the outcome, a newer request,
// or nothing for too long. Every answer echoes the request's argument, and
// its type carries the request type and the answer code.
module bl_resize_rsp
  import bl_pkg::*;
#(
    parameter int unsigned NUM_PATHS = 8,
    parameter int unsigned MAX_SLOTS = 80
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [         15:0] i_timeout,
    input  logic                 i_rx_frame,
    input  msg_t                 i_req_msg,
    input  logic                 i_req_ok,
    input  logic [NUM_PATHS-1:0] i_locked,
    input  logic [NUM_PATHS-1:0] i_in_window,
    input  logic [NUM_PATHS-1:0] i_expected,
    input  logic [NUM_PATHS-1:0] i_members,
    input  par_t                 i_parity,
    output msg_t                 o_rsp_msg,
    output logic                 o_open,
    output logic                 o_switch_known,
    output logic [    SEQ_W-1:0] o_switch_seq
);

  localparam logic [MAX_PATHS-1:0] BUILT = MAX_PATHS'((1 << NUM_PATHS) - 1);

  // Frames beyond the far end's own timeout before we give up. It covers the
  // far end's switch lead, so a record is never dropped while SWITCH copies
  // can still come before S.
  localparam int unsigned GIVE_UP_EXTRA = 16;
  localparam int unsigned TIMER_W = 17;

  typedef enum logic [1:0] {
    OUT_UNKNOWN,
    OUT_SWITCH,
    OUT_ABORT
  } outcome_e;

  logic                         open_r;
  logic                         have_r;
  logic         [          3:0] txn_r;
  logic         [         15:0] arg_r;
  logic                         preq_r;
  answer_e                      answer_r;
  outcome_e                     outcome_r;
  logic         [    SEQ_W-1:0] s_r;
  logic         [  TIMER_W-1:0] timer_r;

  req_arg_t                     req_arg;
  preq_arg_t                    preq_arg;
  logic         [MAX_PATHS-1:0] locked_all;
  logic         [MAX_PATHS-1:0] window_all;
  logic         [MAX_PATHS-1:0] rx_par_path;
  logic         [MAX_PATHS-1:0] par_path;
  logic         [NUM_PATHS-1:0] par_added;
  logic                         is_preq;
  logic                         req_bad;
  logic                         req_not_locked;
  logic                         req_not_in_window;
  logic                         preq_bad;
  logic                         preq_not_locked;
  logic                         preq_not_in_window;
  logic                         bad;
  logic                         not_locked;
  logic                         not_in_window;
  logic                         take;
  logic                         same_open;
  logic                         news;

  always_comb begin
    locked_all = '0;
    window_all = '0;
    // Only added paths are judged, so members pass both checks
    locked_all[NUM_PATHS-1:0] = (i_locked & i_expected) | i_members;
    window_all[NUM_PATHS-1:0] = i_in_window | i_members;

    rx_par_path = par_onehot(i_parity);

    // REQ: the target may not take our receive parity path as a data member
    req_arg = req_arg_t'(i_req_msg.arg);
    req_bad = 32'(req_arg.slots) > MAX_SLOTS || (req_arg.mask & ~BUILT) != '0 ||
              (req_arg.slots != '0 && req_arg.mask == '0) || (req_arg.mask & rx_par_path) != '0;
    req_not_locked = (req_arg.mask & ~locked_all) != '0;
    req_not_in_window = (req_arg.mask & ~window_all) != '0;

    // PREQ: a new parity path is judged like an added data path, a removal
    // is not judged at all
    preq_arg = preq_arg_t'(i_req_msg.arg);
    par_path = par_onehot(preq_arg.par);
    preq_bad = preq_arg.par.rsv != '0 || (preq_arg.mask & ~BUILT) != '0 ||
               (par_path & ~BUILT) != '0 || (par_path & preq_arg.mask) != '0 ||
               (preq_arg.par.valid && preq_arg.mask == '0);
    par_added = (par_path == rx_par_path) ? '0 : par_path[NUM_PATHS-1:0];
    preq_not_locked = (par_added & ~(i_locked & i_expected)) != '0;
    preq_not_in_window = (par_added & ~i_in_window) != '0;

    is_preq = i_req_msg.mtype == MSG_PREQ;
    bad = is_preq ? preq_bad : req_bad;
    not_locked = is_preq ? preq_not_locked : req_not_locked;
    not_in_window = is_preq ? preq_not_in_window : req_not_in_window;

    take = i_rx_frame && i_req_ok;
    same_open = open_r && i_req_msg.txn == txn_r && i_req_msg.arg == arg_r && is_preq == preq_r;
    news = take && (i_req_msg.mtype == MSG_REQ || is_preq);
  end

  // Record of the far end's transaction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= 1'b0;
      have_r    <= 1'b0;
      txn_r     <= '0;
      arg_r     <= '0;
      preq_r    <= 1'b0;
      answer_r  <= ANSWER_BAD_REQ;
      outcome_r <= OUT_UNKNOWN;
      s_r       <= '0;
      timer_r   <= '0;
    end else begin
      // Give up after the timeout plus the lead without news. A message
      // taken in the same frame overrides this below.
      if (news) begin
        timer_r <= TIMER_W'(i_timeout) + TIMER_W'(GIVE_UP_EXTRA);
      end else if (open_r && i_rx_frame) begin
        if (timer_r <= TIMER_W'(1)) begin
          open_r <= 1'b0;
          have_r <= 1'b0;
        end
        timer_r <= timer_r - 1'b1;
      end

      if (take) begin
        case (i_req_msg.mtype)
          // The far end's transmitter has restarted
          MSG_NONE: begin
            if (open_r) begin
              open_r <= 1'b0;
              have_r <= 1'b0;
            end
          end

          // A request of the open number with another type or argument is new
          MSG_REQ, MSG_PREQ: begin
            if (!same_open) begin
              open_r    <= 1'b1;
              have_r    <= 1'b1;
              txn_r     <= i_req_msg.txn;
              arg_r     <= i_req_msg.arg;
              preq_r    <= is_preq;
              outcome_r <= OUT_UNKNOWN;
              if (bad) answer_r <= ANSWER_BAD_REQ;
              else if (not_locked) answer_r <= ANSWER_NOT_LOCK;
              else if (not_in_window) answer_r <= ANSWER_WINDOW;
              else answer_r <= ANSWER_ACCEPT;
            end
          end

          MSG_SWITCH: begin
            if (open_r && i_req_msg.txn == txn_r) begin
              open_r    <= 1'b0;
              have_r    <= 1'b1;
              outcome_r <= OUT_SWITCH;
              s_r       <= i_req_msg.arg;
            end
          end

          MSG_ABORT: begin
            if (open_r) begin
              open_r <= 1'b0;
              have_r <= i_req_msg.txn == txn_r;
              outcome_r <= OUT_ABORT;
            end
          end

          // Answers on the request channel belong to no transaction
          default: ;
        endcase
      end

    end
  end

  // Answer repeated while the record is open
  always_comb begin
    o_rsp_msg = '0;
    if (open_r) begin
      o_rsp_msg.mtype = msg_answer_type(preq_r, answer_r);
      o_rsp_msg.txn   = txn_r;
      o_rsp_msg.arg   = arg_r;
    end
  end

  assign o_open = open_r;
  assign o_switch_known = have_r && !open_r && outcome_r == OUT_SWITCH;
  assign o_switch_seq = s_r;

  // ---------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------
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

  property p_open_has_record;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r)
      open_r |-> have_r && outcome_r == OUT_UNKNOWN;
  endproperty
  a_open_has_record :
  assert property (p_open_has_record);

  // The answer to one transaction never changes while it is open
  property p_answer_stable;
    @(posedge i_clk) disable iff (!i_rst_n || since_reset_r < 2'd2) open_r && $past(
        open_r
    ) && $stable(
        txn_r
    ) && $stable(
        arg_r
    ) |-> $stable(
        answer_r
    );
  endproperty
  a_answer_stable :
  assert property (p_answer_stable);

  // An answer carries the request's type bit, number and argument
  property p_answer_echoes;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) open_r |->
      o_rsp_msg.mtype[MSG_ANSWER_BIT] && o_rsp_msg.mtype[MSG_PREQ_BIT] == preq_r &&
      o_rsp_msg.txn == txn_r && o_rsp_msg.arg == arg_r;
  endproperty
  a_answer_echoes :
  assert property (p_answer_echoes);

  property p_timer_running;
    @(posedge i_clk) disable iff (!i_rst_n || !reset_seen_r) open_r |-> timer_r != '0;
  endproperty
  a_timer_running :
  assert property (p_timer_running);
`endif

endmodule

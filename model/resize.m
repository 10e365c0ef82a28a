-- Resize and membership handshake of Bolan-IMUX between two ends.
--
-- Each end is a requester for its own transmit direction and a responder
-- for the far end's requests. One frame carries one request-channel and one
-- response-channel message, and a frame in flight can lose either message
-- (a corrupted copy fails its CRC and is dropped). Every frame also carries
-- the members and parity of the next frame, as the JC does, and the far end
-- follows them. Time is counted in transmit frames. Both directions run the
-- same protocol over the same frames, but the invariants watch direction 0
-- (requester 0, responder 1) only, so that the ghost variables exist once.
-- The ends are symmetric, so this loses nothing. Only the paths of end 0
-- fail, and end 0 then shrinks its container by itself. Variables named g_*
-- and fields named ghost_* only feed the invariants.
--
-- Sequence and transaction numbers are only ever compared with each other
-- within one direction, so the model counts them from the requester's own.
-- The open transaction is always number 0, and a request under a new number
-- shifts every transaction number of that direction down by one. While S or
-- E is named, the frame last started is sequence number 0 and each frame
-- start shifts the direction's sequence numbers down by one. This merges
-- states that differ only by a rotation of the numbers and loses no
-- behaviour.

const
  NUM_PATHS   : 2;   -- paths per direction, the last one the parity path
  AUTO        : 1;   -- 0 leaves out path failures and the automatic shrink
  SEQ_MOD     : 4;   -- transmit sequence numbers, more than LEAD + 1
  TXN_MOD     : 4;   -- transaction numbers
  LEAD        : 2;   -- SWITCH_LEAD in frames
  TIMEOUT     : 4;   -- requester frames in the REQ phase before it aborts, above the round trip
  RSP_TIMEOUT : TIMEOUT + LEAD + 1;  -- received frames without news before the responder gives up
  SKEW        : 1;   -- frames one end may run ahead of the other
  END1_TXNS   : 2;   -- transactions end 1 may start (0 leaves direction 1 idle)
  END0_TXNS   : 0;   -- software commits end 0 may make (0 for no limit)
  TX_RESET    : 1;   -- 0 leaves out the transmit reset of end 0
  RX_RESET    : 1;   -- 0 leaves out the receive reset of end 1
  PAR_PATH    : NUM_PATHS - 1;
  SLOTS_PER_PATH : (NUM_PATHS = 2 ? 2 : 1);
  MAX_SLOTS   : 3;
  RAMP_MAX    : MAX_SLOTS - 1;  -- longest ramp in frames
  SW_CFGS     : 5;   -- configurations that software commits
  AUTO_HOLDOFF : 1;  -- reports received before a path can fail after the counts start over
  HOLD        : TIMEOUT + RSP_TIMEOUT;  -- frames after a transmit reset without handshakes
  BOUND       : TIMEOUT + 2 * LEAD + RAMP_MAX;
  AUTO_BOUND  : BOUND + 1;  -- an automatic request also waits for its commit check
  FAIL_BOUND  : LEAD + 1 + AUTO_BOUND;  -- an armed frame of the preempted request first
  TAKEOVER    : 1;   -- 0 for the rule before: ABORT on a preemption in REQ, and a new number
  KEEP_TIMER  : 1;   -- 0 starts the REQ timeout again at a takeover
  ECHO_CHECK  : 1;   -- 0 takes an answer on its type and number alone
  BOUNDS      : 1;   -- 0 leaves out the frame counts of the two bound checks
  REFUSALS    : 0;   -- 1 lets the automatic commit check refuse its target
  NUM_HOLD    : TIMEOUT + RSP_TIMEOUT;  -- frames a number given up without an answer stays out of use
  HOLD_ALL    : 0;   -- 1 holds every number when its transaction ends, answered or not

type
  end_t   : 0..1;
  seq_t   : 0..SEQ_MOD - 1;
  txn_t   : 0..TXN_MOD - 1;
  gen_t   : 0..2;    -- ghost: 0 the current transaction of requester 0, 1 the one before, 2 older
  path_t  : 0..NUM_PATHS - 1;
  sw_t    : 0..SW_CFGS - 1;
  mask_t  : array [path_t] of boolean;

  -- Data members, their slots, and parity on PAR_PATH
  cfg_t : record
    slots : 1..MAX_SLOTS;
    mask  : mask_t;
    par   : boolean;
  end;

  -- What the JC of a frame announces for the next frame
  jc_t : record
    mask : mask_t;
    par  : boolean;
  end;

  kind_t  : enum { M_NONE, M_REQ, M_PREQ, M_SWITCH, M_ABORT, M_ACK, M_NACK };

  -- Argument of a REQ (slots and mask) or a PREQ (parity, 1 or 0, and the
  -- mask in force), echoed by both answers
  arg_t : record
    high : 0..MAX_SLOTS;
    mask : mask_t;
  end;

  msg_t : record
    kind        : kind_t;
    txn         : txn_t;
    high        : 0..MAX_SLOTS;  -- argument of REQ, PREQ and both answers
    mask        : mask_t;
    preq        : boolean;   -- answers: the request was a PREQ
    s           : seq_t;     -- SWITCH argument
    ghost_gen   : gen_t;     -- direction 0 only
    ghost_target : cfg_t;    -- direction 0: target of the REQ or PREQ, or the one judged
  end;

  frame_t : record
    req           : msg_t;
    rsp           : msg_t;
    cfg           : cfg_t;     -- configuration the frame is sent with
    jc            : jc_t;
    ghost_restart : boolean;   -- first frame after a transmit reset of end 0
    ghost_mark    : boolean;   -- frame S of the watched transaction (from end 0)
    ghost_seq     : seq_t;
  end;

  rq_phase_t : enum { RQ_IDLE, RQ_CHECK, RQ_REQ, RQ_SWITCH, RQ_RAMP, RQ_REMOVE };

  -- Events of the automatic shrink that every run with failures must reach
  event_t : enum { EV_PREEMPT_CHECK, EV_PREEMPT_REQ, EV_PREEMPT_SWITCH,
                   EV_PREEMPT_RAMP, EV_PREEMPT_REMOVE, EV_PREEMPT_AUTO,
                   EV_AUTO_DONE, EV_AUTO_TIMEOUT, EV_AUTO_PARITY, EV_NOT_SENT,
                   EV_TWO_DATA, EV_PARITY_NEXT, EV_STALE_ANSWER, EV_CHECK_TIMEOUT };
  last_t     : enum { L_NONE, L_SWITCH, L_ABORT };

  requester_t : record
    phase   : rq_phase_t;
    cur     : cfg_t;      -- configuration agreed last
    now     : cfg_t;      -- configuration in force
    target  : cfg_t;      -- in CHECK, that of a preempted request whose number is kept
    s       : seq_t;      -- switch frame, kept for the idle repeat
    e       : seq_t;      -- frame that removes paths after a ramp
    timer   : 0..TIMEOUT;
    ramp    : 0..RAMP_MAX;
    last    : last_t;     -- what the request channel repeats when idle
    hold    : 0..HOLD;    -- frames left before a handshake may start
    auto    : boolean;    -- the open request is automatic
    stop    : boolean;    -- preempted before S: S still comes, the ramp does not
    checked : boolean;    -- a frame has started during the automatic commit check
    keep    : boolean;    -- the check holds the number of a preempted request
    failed  : mask_t;     -- paths in force whose hold-off has passed
    reports : 0..AUTO_HOLDOFF;  -- reports taken since the counts started over
    held    : array [txn_t] of 0..NUM_HOLD;  -- frames left in the hold of each number
  end;

  outcome_t : enum { O_UNKNOWN, O_SWITCH, O_ABORT };

  responder_t : record
    open    : boolean;
    have    : boolean;   -- a record of the last transaction is kept
    txn     : txn_t;
    arg     : arg_t;
    preq    : boolean;
    ack     : boolean;
    outcome : outcome_t;
    s       : seq_t;
    timer   : 0..RSP_TIMEOUT;
  end;

var
  rq   : array [end_t] of requester_t;
  rs   : array [end_t] of responder_t;   -- rs[f] answers rq[1 - f]
  rx   : array [end_t] of jc_t;          -- rx[f]: members and parity that end f receives
  wire : array [end_t] of frame_t;       -- wire[e]: the frame of end e in flight
  sent : array [end_t] of boolean;       -- a frame of end e is in flight

  -- ghost state of direction 0
  g_epoch     : 0..1;         -- transmit resets of end 0
  g_restart   : boolean;      -- the next frame of end 0 is the first after its reset
  g_age       : 0..AUTO_BOUND; -- frames since the open request of requester 0 started
  g_fail_age  : 0..FAIL_BOUND; -- frames since the last failure joined, while one is in force
  g_rs_gen    : gen_t;        -- transaction answered by responder 1
  g_rs_target : cfg_t;        -- target of requester 0 that responder 1 judged
  g_took      : boolean;      -- the open request of end 0 took over a preempted one's number
  g_took_txn  : txn_t;        -- that number
  g_rs_resets : 0..1;         -- receive resets of end 1
  g_rsreset   : boolean;      -- receive reset of end 1 since the last commit at end 0
  g_watch     : boolean;      -- the switch frame of the current transaction is watched
  g_lossrun   : 0..LEAD + 1;  -- request-channel copies lost in a row while watched
  g_ahead     : -SKEW..SKEW;  -- frames sent by end 0 less frames sent by end 1
  g_end1_txns : 0..END1_TXNS; -- transactions started by end 1
  g_end0_txns : 0..END0_TXNS; -- software commits made by end 0

-- Configuration table
function make_cfg(slots : 1..MAX_SLOTS; m0 : boolean; m1 : boolean; m2 : boolean;
                  par : boolean) : cfg_t;
var c : cfg_t;
begin
  c.slots := slots;
  for p : path_t do
    c.mask[p] := (p = 0 ? m0 : (p = 1 ? m1 : m2));
  endfor;
  c.par := par;
  return c;
end;

-- Two paths at two slots each: 0 = 1 slot on path 0, 1 = 3 slots on paths
-- 0 and 1, 2 = 2 slots on path 1, 3 = 1 slot on path 0 with parity on path
-- 1, 4 = 2 slots on path 0 with parity on path 1.
-- Three paths at one slot each: 0 = 2 slots on paths 0 and 1 with parity
-- on path 2, 1 = the same without parity, 2 = 1 slot on paths 0 and 1 with
-- parity, 3 = 1 slot on path 0 with parity, 4 = 3 slots on all three paths.
function sw_cfg(i : sw_t) : cfg_t;
begin
  if NUM_PATHS = 2 then
    switch i
    case 0: return make_cfg(1, true, false, false, false);
    case 1: return make_cfg(3, true, true, false, false);
    case 2: return make_cfg(2, false, true, false, false);
    case 3: return make_cfg(1, true, false, false, true);
    else    return make_cfg(2, true, false, false, true);
    endswitch;
  else
    switch i
    case 0: return make_cfg(2, true, true, false, true);
    case 1: return make_cfg(2, true, true, false, false);
    case 2: return make_cfg(1, true, true, false, true);
    case 3: return make_cfg(1, true, false, false, true);
    else    return make_cfg(3, true, true, true, false);
    endswitch;
  endif;
end;

function data_count(m : mask_t) : 0..NUM_PATHS;
var n : 0..NUM_PATHS;
begin
  n := 0;
  for p : path_t do
    if m[p] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function in_force(c : cfg_t; p : path_t) : boolean;
begin
  return c.mask[p] | (c.par & p = PAR_PATH);
end;

-- The commit checks refuse a parity change together with a change of the
-- slots or members, so those pairs are never committed
function commit_legal(a : cfg_t; b : cfg_t) : boolean;
begin
  return a != b &
         (a.par = b.par | (a.slots = b.slots & a.mask = b.mask));
end;

function ramp_frames(a : cfg_t; b : cfg_t) : 0..RAMP_MAX;
begin
  if a.slots > b.slots then
    return a.slots - b.slots;
  else
    return b.slots - a.slots;
  endif;
end;

function removes_path(a : cfg_t; b : cfg_t) : boolean;
begin
  return exists p : path_t do a.mask[p] & !b.mask[p] end;
end;

function seq_down(a : seq_t; n : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - n) % SEQ_MOD;
end;

function txn_down(a : txn_t; n : txn_t) : txn_t;
begin
  return (a + TXN_MOD - n) % TXN_MOD;
end;

-- Frames of end e start: the sequence numbers of direction e move down
procedure shift_seq(e : end_t; n : seq_t);
begin
  if !isundefined(rq[e].s) then
    rq[e].s := seq_down(rq[e].s, n);
  endif;
  if !isundefined(rq[e].e) then
    rq[e].e := seq_down(rq[e].e, n);
  endif;
  if !isundefined(rs[1 - e].s) then
    rs[1 - e].s := seq_down(rs[1 - e].s, n);
  endif;
  if sent[e] & !isundefined(wire[e].req.s) then
    wire[e].req.s := seq_down(wire[e].req.s, n);
  endif;
  if sent[e] & !isundefined(wire[e].ghost_seq) then
    wire[e].ghost_seq := seq_down(wire[e].ghost_seq, n);
  endif;
end;

-- Outside SWITCH and REMOVE no sequence number of direction e is compared
-- with the frame last started: S of an earlier transaction is only ever
-- compared with copies of itself. So there the numbers are turned to put
-- the first one defined at 0, which merges the states that differ only in
-- where the frames have got to since.
procedure settle_seq(e : end_t);
var n : seq_t;
begin
  n := 0;
  if !isundefined(rq[e].s) then
    n := rq[e].s;
  elsif !isundefined(rs[1 - e].s) then
    n := rs[1 - e].s;
  elsif sent[e] & !isundefined(wire[e].req.s) then
    n := wire[e].req.s;
  endif;
  shift_seq(e, n);
end;

-- Requester e takes new numbers: the transaction numbers of direction e
-- move down
procedure shift_txn(e : end_t; n : txn_t);
var held : array [txn_t] of 0..NUM_HOLD;
begin
  held := rq[e].held;
  for t : txn_t do
    rq[e].held[t] := held[(t + n) % TXN_MOD];
  endfor;
  if !isundefined(rs[1 - e].txn) then
    rs[1 - e].txn := txn_down(rs[1 - e].txn, n);
  endif;
  if sent[e] & !isundefined(wire[e].req.txn) then
    wire[e].req.txn := txn_down(wire[e].req.txn, n);
  endif;
  if sent[1 - e] & !isundefined(wire[1 - e].rsp.txn) then
    wire[1 - e].rsp.txn := txn_down(wire[1 - e].rsp.txn, n);
  endif;
  if e = 0 & !isundefined(g_took_txn) then
    g_took_txn := txn_down(g_took_txn, n);
  endif;
end;

-- No reset has touched direction 0 (direction 1 is never reset)
function no_resets(e : end_t) : boolean;
begin
  return e = 1 | (g_epoch = 0 & g_rs_resets = 0);
end;

function older(g : gen_t) : gen_t;
begin
  return (g = 0 ? 1 : 2);
end;

-- Two ghost generations can name the same transaction (two older ones
-- cannot be told apart)
function same_gen(a : gen_t; b : gen_t) : boolean;
begin
  return a = b;
end;

-- Two ghost generations surely name the same transaction
function surely_same(a : gen_t; b : gen_t) : boolean;
begin
  return a = b & a < 2;
end;

-- Requester 0 starts a transaction, or is reset: every message and record
-- of direction 0 now belongs to an older one
procedure age_direction0();
begin
  if sent[0] then
    if wire[0].req.kind != M_NONE then
      wire[0].req.ghost_gen := older(wire[0].req.ghost_gen);
    endif;
    wire[0].ghost_mark := false;
    undefine wire[0].ghost_seq;
  endif;
  if sent[1] & wire[1].rsp.kind != M_NONE then
    wire[1].rsp.ghost_gen := older(wire[1].rsp.ghost_gen);
  endif;
  if !isundefined(g_rs_gen) then
    g_rs_gen := older(g_rs_gen);
  endif;
  g_watch := false;
  g_lossrun := 0;
end;

-- The open request changes the parity alone
function rq_preq(e : end_t) : boolean;
begin
  return rq[e].cur.par != rq[e].target.par;
end;

-- Argument of the open request: slots and mask, or parity and the mask
-- in force
function req_arg(e : end_t) : arg_t;
var a : arg_t;
begin
  a.mask := rq[e].target.mask;
  if rq_preq(e) then
    a.high := (rq[e].target.par ? 1 : 0);
  else
    a.high := rq[e].target.slots;
  endif;
  return a;
end;

function msg_arg(m : msg_t) : arg_t;
var a : arg_t;
begin
  a.high := m.high;
  a.mask := m.mask;
  return a;
end;

-- An answer is taken only when the request type, the number and the echo
-- all match the open request
function answers(e : end_t; m : msg_t) : boolean;
begin
  return m.txn = 0 & m.preq = rq_preq(e) & (ECHO_CHECK = 0 | msg_arg(m) = req_arg(e));
end;

-- Messages as sent. The open transaction is always number 0.
function req_msg(e : end_t) : msg_t;
var m : msg_t;
var a : arg_t;
begin
  undefine m;
  if rq[e].phase = RQ_REQ | (rq[e].phase = RQ_CHECK & rq[e].keep) then
    m.kind := (rq_preq(e) ? M_PREQ : M_REQ);
    m.txn := 0;
    a := req_arg(e);
    m.high := a.high;
    m.mask := a.mask;
    if e = 0 then
      m.ghost_target := rq[e].target;
    endif;
  elsif rq[e].phase = RQ_SWITCH | rq[e].phase = RQ_RAMP | rq[e].phase = RQ_REMOVE then
    m.kind := M_SWITCH;
    m.txn := 0;
    m.s := rq[e].s;
  else
    switch rq[e].last
    case L_NONE:
      m.kind := M_NONE;
    case L_SWITCH:
      m.kind := M_SWITCH;
      m.txn := 0;
      m.s := rq[e].s;
    else
      m.kind := M_ABORT;
      m.txn := 0;
    endswitch;
  endif;
  if e = 0 & m.kind != M_NONE then
    m.ghost_gen := 0;
  endif;
  return m;
end;

function rsp_msg(f : end_t) : msg_t;
var m : msg_t;
begin
  undefine m;
  if rs[f].open then
    m.kind := (rs[f].ack ? M_ACK : M_NACK);
    m.txn := rs[f].txn;
    m.high := rs[f].arg.high;
    m.mask := rs[f].arg.mask;
    m.preq := rs[f].preq;
    if f = 1 then
      m.ghost_gen := g_rs_gen;
      m.ghost_target := g_rs_target;
    endif;
  else
    m.kind := M_NONE;
  endif;
  return m;
end;

-- Members and parity at the next frame start, as the JC announces them
function planned_jc(e : end_t) : jc_t;
var j : jc_t;
begin
  j.mask := rq[e].now.mask;
  j.par := rq[e].now.par;
  if rq[e].phase = RQ_SWITCH & rq[e].s = 1 then
    for p : path_t do
      if ramp_frames(rq[e].cur, rq[e].target) = 0 then
        j.mask[p] := rq[e].target.mask[p];
      else
        j.mask[p] := rq[e].now.mask[p] | rq[e].target.mask[p];
      endif;
    endfor;
    j.par := rq[e].target.par;
  elsif rq[e].phase = RQ_REMOVE & rq[e].e = 1 then
    j.mask := rq[e].target.mask;
  endif;
  return j;
end;

-- Events are covered once per statement, so each has one
procedure seen(v : event_t);
begin
  switch v
  case EV_PREEMPT_CHECK:  cover "failure during the automatic check" true;
  case EV_PREEMPT_REQ:    cover "failure takes over the number of a request before S" true;
  case EV_PREEMPT_SWITCH: cover "failure after S was named, before S" true;
  case EV_PREEMPT_RAMP:   cover "failure stops a ramp" true;
  case EV_PREEMPT_REMOVE: cover "failure waits for an armed removal" true;
  case EV_PREEMPT_AUTO:   cover "failure preempts an automatic request" true;
  case EV_AUTO_DONE:      cover "automatic request done" true;
  case EV_AUTO_TIMEOUT:   cover "automatic request timed out" true;
  case EV_AUTO_PARITY:    cover "automatic parity removal" true;
  case EV_NOT_SENT:       cover "target without a data member not sent" true;
  case EV_TWO_DATA:       cover "two data members removed together" true;
  case EV_PARITY_NEXT:    cover "parity removal after the data members" true;
  case EV_STALE_ANSWER:   cover "answer to a preempted target ignored" true;
  case EV_CHECK_TIMEOUT:  cover "kept number timed out during the check" true;
  endswitch;
end;

-- Decision of the automatic shrink
function wants(e : end_t) : boolean;
begin
  return exists p : path_t do rq[e].failed[p] end;
end;

function failed_data(e : end_t) : boolean;
begin
  return exists p : path_t do rq[e].now.mask[p] & rq[e].failed[p] end;
end;

-- A target keeps at least one data member, else it is not sent. Failed
-- data members go before a failed parity path.
function auto_sendable(e : end_t) : boolean;
begin
  if failed_data(e) then
    return exists p : path_t do rq[e].now.mask[p] & !rq[e].failed[p] end;
  else
    return rq[e].now.par & rq[e].failed[PAR_PATH];
  endif;
end;

function auto_target(e : end_t) : cfg_t;
var t : cfg_t;
begin
  t := rq[e].now;
  if failed_data(e) then
    for p : path_t do
      if rq[e].failed[p] then
        t.mask[p] := false;
      endif;
    endfor;
    if SLOTS_PER_PATH * data_count(t.mask) < t.slots then
      t.slots := SLOTS_PER_PATH * data_count(t.mask);
    endif;
  else
    t.par := false;
  endif;
  return t;
end;

procedure restart_counts(e : end_t);
begin
  for p : path_t do
    rq[e].failed[p] := false;
  endfor;
  rq[e].reports := 0;
  if e = 0 then
    undefine g_fail_age;
  endif;
end;

-- The open number is given up without an answer and held out of use. Runs
-- without refusals leave the holds out: a hold only delays requests, so
-- those runs check a superset of what the RTL does.
procedure give_up(e : end_t);
begin
  if REFUSALS = 1 then
    rq[e].held[0] := NUM_HOLD;
  endif;
end;

-- The next number, the only one a request opens, is free
function next_free(e : end_t) : boolean;
begin
  return rq[e].held[1 % TXN_MOD] = 0;
end;

-- A path that has left the configuration in force is no longer acted on
procedure forget_left(e : end_t);
begin
  for p : path_t do
    if !in_force(rq[e].now, p) then
      rq[e].failed[p] := false;
    endif;
  endfor;
  if e = 0 & !wants(e) then
    undefine g_fail_age;
  endif;
end;

-- The automatic request starts as soon as the requester is free
procedure auto_start(e : end_t);
begin
  if rq[e].phase = RQ_IDLE & rq[e].hold = 0 & wants(e) then
    rq[e].phase := RQ_CHECK;
    rq[e].auto := true;
    rq[e].checked := false;
    rq[e].keep := false;
    if e = 0 then
      g_age := 0;
    endif;
  endif;
end;

-- Requester helpers
procedure rq_step_slots(e : end_t);
begin
  if rq[e].now.slots < rq[e].target.slots then
    rq[e].now.slots := rq[e].now.slots + 1;
  elsif rq[e].now.slots > rq[e].target.slots then
    rq[e].now.slots := rq[e].now.slots - 1;
  endif;
end;

-- A request that takes over a preempted one's number keeps it and its
-- timeout, and otherwise the next number is taken
procedure open_request(e : end_t; t : cfg_t);
var keep : boolean;
begin
  keep := rq[e].phase = RQ_CHECK & rq[e].keep;
  rq[e].phase := RQ_REQ;
  rq[e].target := t;
  if !keep | KEEP_TIMER = 0 then
    rq[e].timer := 0;
  endif;
  undefine rq[e].s;
  undefine rq[e].checked;
  undefine rq[e].keep;
  -- a receive reset since the first REQ of a kept number still counts
  if !keep then
    shift_txn(e, 1);
    if e = 0 then
      age_direction0();
      g_rsreset := false;
    endif;
  endif;
  if e = 1 then
    g_end1_txns := g_end1_txns + 1;
  endif;
end;

-- The open reconfiguration ends with the configuration in force agreed. An
-- abort must find it unchanged.
procedure rq_finish(e : end_t; how : last_t);
begin
  if how = L_SWITCH then
    rq[e].cur := rq[e].now;
  endif;
  assert rq[e].now = rq[e].cur "transaction ends off the agreed configuration";
  rq[e].phase := RQ_IDLE;
  rq[e].last := how;
  if HOLD_ALL = 1 then
    give_up(e);
  endif;
  undefine rq[e].target;
  undefine rq[e].e;
  undefine rq[e].timer;
  undefine rq[e].ramp;
  undefine rq[e].auto;
  undefine rq[e].checked;
  undefine rq[e].keep;
  undefine rq[e].stop;
  if how = L_ABORT then
    undefine rq[e].s;
  endif;
  if e = 0 then
    undefine g_age;
    g_took := false;
    undefine g_took_txn;
  endif;
end;

-- A request ends by its own outcome. A NACK or timeout of an automatic one
-- starts every count over, and a failed parity path that waited for the
-- data members is asked for next.
procedure rq_close(e : end_t; how : last_t);
var was_auto : boolean;
begin
  was_auto := rq[e].auto;
  if how = L_SWITCH then
    assert rq[e].now = rq[e].target "change ends off its target";
  endif;
  rq_finish(e, how);
  if was_auto & how = L_ABORT then
    seen(EV_AUTO_TIMEOUT);
    restart_counts(e);
  elsif was_auto then
    seen(EV_AUTO_DONE);
    if rq[e].now.par & rq[e].failed[PAR_PATH] then
      seen(EV_PARITY_NEXT);
    endif;
    if e = 0 & wants(e) then
      g_fail_age := 0;
    endif;
  endif;
  auto_start(e);
end;

-- A newly failed path preempts the open reconfiguration
procedure preempt(e : end_t);
begin
  if rq[e].phase != RQ_IDLE & rq[e].phase != RQ_CHECK & rq[e].auto then
    seen(EV_PREEMPT_AUTO);
  endif;
  switch rq[e].phase
  case RQ_IDLE:
    auto_start(e);
  case RQ_CHECK:
    -- the target is taken when the check ends, with every failed path
    seen(EV_PREEMPT_CHECK);
  case RQ_REQ:
    seen(EV_PREEMPT_REQ);
    if TAKEOVER = 1 then
      -- no ABORT: the automatic request keeps the number, and the request
      -- channel repeats the preempted REQ or PREQ while the check runs
      rq[e].phase := RQ_CHECK;
      rq[e].auto := true;
      rq[e].checked := false;
      rq[e].keep := true;
      if KEEP_TIMER = 0 then
        undefine rq[e].timer;
      endif;
      undefine rq[e].last;
      if e = 0 then
        g_age := 0;
        g_took := true;
        g_took_txn := 0;
      endif;
    else
      rq_finish(e, L_ABORT);
      auto_start(e);
    endif;
  case RQ_SWITCH:
    -- JC(S) may already carry the members and parity of S
    seen(EV_PREEMPT_SWITCH);
    rq[e].stop := true;
  case RQ_RAMP:
    seen(EV_PREEMPT_RAMP);
    rq_finish(e, L_SWITCH);
    auto_start(e);
  case RQ_REMOVE:
    -- the armed removal completes first
    seen(EV_PREEMPT_REMOVE);
  endswitch;
end;

-- After the ramp: remove paths at a frame armed LEAD frames ahead, or finish
procedure rq_after_ramp(e : end_t);
begin
  if rq[e].now.mask != rq[e].target.mask then
    rq[e].e := LEAD + 1;
    rq[e].phase := RQ_REMOVE;
  else
    rq_close(e, L_SWITCH);
  endif;
end;

-- Requester at one transmit frame start; returns true when this frame is S
function rq_frame(e : end_t) : boolean;
var at_s : boolean;
var free : boolean;
begin
  at_s := false;
  free := rq[e].hold = 0 & next_free(e);
  for t : txn_t do
    if rq[e].held[t] > 0 then
      rq[e].held[t] := rq[e].held[t] - 1;
    endif;
  endfor;
  cover "automatic request waits for a held number"
    REFUSALS = 0 | (rq[0].phase = RQ_CHECK & !rq[0].keep & !next_free(0));
  if rq[e].phase = RQ_SWITCH | rq[e].phase = RQ_REMOVE then
    shift_seq(e, 1);
  else
    settle_seq(e);
  endif;
  if rq[e].hold > 0 then
    rq[e].hold := rq[e].hold - 1;
  endif;
  if BOUNDS = 1 & e = 0 & rq[e].phase != RQ_IDLE then
    assert g_age < (rq[e].auto ? AUTO_BOUND : BOUND) "transaction exceeds its bound";
    g_age := g_age + 1;
  endif;
  if BOUNDS = 1 & e = 0 & wants(e) & free then
    assert g_fail_age < FAIL_BOUND "failed path stays beyond its bound";
    g_fail_age := g_fail_age + 1;
  endif;
  switch rq[e].phase
  case RQ_CHECK:
    -- The timeout of a kept number runs on through the check, since the
    -- far end's give-up time covers one REQ phase per number. Ending the
    -- check on it sends ABORT, as a timeout in REQ would.
    rq[e].checked := true;
    if rq[e].keep & KEEP_TIMER = 1 then
      rq[e].timer := rq[e].timer + 1;
      if rq[e].timer = TIMEOUT then
        seen(EV_CHECK_TIMEOUT);
        give_up(e);
        rq_close(e, L_ABORT);
      endif;
    endif;
  case RQ_REQ:
    rq[e].timer := rq[e].timer + 1;
    if rq[e].timer = TIMEOUT then
      give_up(e);
      rq_close(e, L_ABORT);
    endif;
  case RQ_SWITCH:
    if rq[e].s = 0 then
      at_s := true;
      rq[e].ramp := ramp_frames(rq[e].cur, rq[e].target);
      -- added paths join at S; removed paths stay until the ramp has ended,
      -- unless there is no ramp
      for p : path_t do
        if rq[e].ramp = 0 then
          rq[e].now.mask[p] := rq[e].target.mask[p];
        elsif rq[e].target.mask[p] then
          rq[e].now.mask[p] := true;
        endif;
      endfor;
      rq[e].now.par := rq[e].target.par;
      forget_left(e);
      if rq[e].stop & rq[e].ramp > 0 then
        -- preempted: no step, and the paths to be removed stay
        rq_finish(e, L_SWITCH);
      else
        undefine rq[e].stop;
        if rq[e].ramp > 0 then
          rq_step_slots(e);
          rq[e].ramp := rq[e].ramp - 1;
        endif;
        if rq[e].ramp > 0 then
          rq[e].phase := RQ_RAMP;
        else
          rq_after_ramp(e);
        endif;
      endif;
    endif;
  case RQ_RAMP:
    rq_step_slots(e);
    rq[e].ramp := rq[e].ramp - 1;
    if rq[e].ramp = 0 then
      rq_after_ramp(e);
    endif;
  case RQ_REMOVE:
    if rq[e].e = 0 then
      rq[e].now.mask := rq[e].target.mask;
      forget_left(e);
      rq_close(e, L_SWITCH);
    endif;
  else
  endswitch;
  auto_start(e);
  return at_s;
end;

-- Requester takes one response-channel message
procedure rq_take(e : end_t; m : msg_t);
begin
  switch m.kind
  case M_NONE:
    -- the responder has not seen the request yet, or has finished
  case M_ACK, M_NACK:
    if rq[e].phase = RQ_REQ then
      if answers(e, m) then
        if e = 0 then
          assert m.ghost_gen = 0 "answer taken from another transaction";
          assert m.ghost_target = rq[e].target "answer taken that was judged for another target";
        endif;
        if m.kind = M_ACK then
          if e = 0 then
            g_watch := !g_rsreset;
            g_lossrun := 0;
          endif;
          rq[e].s := LEAD + 1;
          undefine rq[e].timer;
          rq[e].stop := false;
          rq[e].phase := RQ_SWITCH;
        else
          rq_close(e, L_ABORT);
        endif;
      elsif e = 0 & g_took & m.txn = 0 then
        -- the far end still answers the preempted target
        seen(EV_STALE_ANSWER);
      endif;
      -- else an answer to an earlier transaction: ignored
    elsif rq[e].phase != RQ_IDLE & rq[e].phase != RQ_CHECK then
      if m.kind = M_ACK then
        assert m.txn = 0 "ACK of another transaction after the switch was named";
      elsif m.txn = 0 then
        -- the first answer decides; a different later one comes only from a
        -- responder that lost its record in a receive reset
        assert !no_resets(e) "NACK after the switch was named";
      endif;
    endif;
    -- idle or checking: a late or repeated answer, ignored
  else
    error "request-channel message on the response channel";
  endswitch;
end;

-- Responder helpers
procedure rs_drop(f : end_t);
begin
  rs[f].open := false;
  rs[f].have := false;
  undefine rs[f].txn;
  undefine rs[f].arg;
  undefine rs[f].preq;
  undefine rs[f].ack;
  undefine rs[f].outcome;
  undefine rs[f].s;
  undefine rs[f].timer;
  if f = 1 then
    undefine g_rs_gen;
    undefine g_rs_target;
  endif;
end;

procedure rs_close(f : end_t; o : outcome_t);
begin
  rs[f].open := false;
  rs[f].outcome := o;
  undefine rs[f].timer;
  undefine rs[f].arg;
  undefine rs[f].preq;
  undefine rs[f].ack;
  if f = 1 then
    undefine g_rs_target;
  endif;
end;

-- Only the paths that a request adds to the members and parity received are
-- judged, and whether they are locked and in the window is a free choice, so
-- path state needs no variables of its own. A request that adds nothing is
-- answered ACK. A REQ is judged on its mask and a PREQ on its parity alone.
procedure rs_new(f : end_t; m : msg_t; ready : boolean);
var adds : boolean;
begin
  if m.kind = M_PREQ then
    assert !(m.high = 1 & m.mask[PAR_PATH])
      "parity request with the parity path as a data member";
    adds := m.high = 1 & !rx[f].par;
  else
    assert !(rx[f].par & m.mask[PAR_PATH])
      "request with the parity path as a data member";
    adds := exists p : path_t do m.mask[p] & !rx[f].mask[p] end;
  endif;
  rs[f].open := true;
  rs[f].have := true;
  rs[f].txn := m.txn;
  rs[f].arg := msg_arg(m);
  rs[f].preq := m.kind = M_PREQ;
  rs[f].ack := ready | !adds;
  rs[f].outcome := O_UNKNOWN;
  undefine rs[f].s;
  rs[f].timer := 0;
  if f = 1 then
    g_rs_gen := m.ghost_gen;
    g_rs_target := m.ghost_target;
  endif;
end;

-- Responder takes one request-channel message, or notes a lost one
procedure rs_take(f : end_t; got : boolean; m : msg_t; ready : boolean);
var news : boolean;
begin
  news := false;
  if got then
    switch m.kind
    case M_NONE:
      -- the far end's transmitter restarted
      if rs[f].open then
        rs_drop(f);
      endif;
    case M_REQ, M_PREQ:
      news := true;
      if !(rs[f].open & m.txn = rs[f].txn & msg_arg(m) = rs[f].arg &
           rs[f].preq = (m.kind = M_PREQ)) then
        rs_new(f, m, ready);
      endif;
    case M_SWITCH:
      if rs[f].open then
        assert m.txn = rs[f].txn "SWITCH of a transaction not answered";
        assert rs[f].ack | !no_resets(1 - f) "SWITCH after a NACK";
        if f = 1 then
          assert same_gen(m.ghost_gen, g_rs_gen) "SWITCH taken for another transaction";
        endif;
        rs[f].s := m.s;
        rs_close(f, O_SWITCH);
      elsif rs[f].have & m.txn = rs[f].txn then
        -- the idle repeat of a known outcome, or, once the transaction
        -- numbers have wrapped, a newer transaction that is ignored
        if f = 1 then
          assert !no_resets(1 - f) | !surely_same(m.ghost_gen, g_rs_gen) |
                 (rs[f].outcome = O_SWITCH & rs[f].s = m.s)
            "SWITCH disagrees with the outcome on record";
        endif;
      endif;
    case M_ABORT:
      if rs[f].open then
        if m.txn = rs[f].txn then
          if f = 1 then
            assert same_gen(m.ghost_gen, g_rs_gen) "ABORT taken for another transaction";
          endif;
          rs_close(f, O_ABORT);
        else
          -- a later transaction whose requests were all lost
          rs_drop(f);
        endif;
      elsif rs[f].have & m.txn = rs[f].txn then
        if f = 1 then
          assert !no_resets(1 - f) | !surely_same(m.ghost_gen, g_rs_gen) |
                 rs[f].outcome = O_ABORT
            "ABORT disagrees with the outcome on record";
        endif;
      endif;
    else
      error "response-channel message on the request channel";
    endswitch;
  endif;

  -- give up after RSP_TIMEOUT received frames without news
  if rs[f].open then
    if news then
      rs[f].timer := 0;
    else
      rs[f].timer := rs[f].timer + 1;
    endif;
    if rs[f].timer = RSP_TIMEOUT then
      rs_drop(f);
    endif;
  endif;
end;

procedure rq_reset(e : end_t);
begin
  rq[e].phase := RQ_IDLE;
  rq[e].cur := sw_cfg(0);
  rq[e].now := sw_cfg(0);
  rq[e].last := L_NONE;
  for p : path_t do
    rq[e].failed[p] := false;
  endfor;
  rq[e].reports := 0;
  for t : txn_t do
    rq[e].held[t] := 0;
  endfor;
  undefine rq[e].target;
  undefine rq[e].s;
  undefine rq[e].e;
  undefine rq[e].timer;
  undefine rq[e].ramp;
  undefine rq[e].auto;
  undefine rq[e].checked;
  undefine rq[e].keep;
  undefine rq[e].stop;
end;

startstate
begin
  undefine rq;
  undefine rs;
  undefine wire;
  for e : end_t do
    rq_reset(e);
    rq[e].hold := 0;
    rs[e].open := false;
    rs[e].have := false;
    rx[e].mask := rq[e].now.mask;
    rx[e].par := rq[e].now.par;
    sent[e] := false;
  endfor;
  g_epoch := 0;
  g_restart := false;
  undefine g_age;
  undefine g_fail_age;
  undefine g_rs_gen;
  undefine g_rs_target;
  g_took := false;
  undefine g_took_txn;
  g_rs_resets := 0;
  g_rsreset := false;
  g_watch := false;
  g_lossrun := 0;
  g_ahead := 0;
  g_end1_txns := 0;
  g_end0_txns := 0;

  -- Runs without failures reach no event. Two paths never have a second
  -- path that can fail while the first one's request is open. Without the
  -- takeover no answer is to a preempted target, and without it or its
  -- kept timeout no check times out.
  for v : event_t do
    if AUTO = 0 |
       (NUM_PATHS = 2 & (v = EV_PREEMPT_CHECK | v = EV_PREEMPT_AUTO |
                         v = EV_TWO_DATA | v = EV_PARITY_NEXT)) |
       ((TAKEOVER = 0 | KEEP_TIMER = 0) & v = EV_CHECK_TIMEOUT) |
       (TAKEOVER = 0 & v = EV_STALE_ANSWER) then
      seen(v);
    endif;
  endfor;
end;

-- Software commits a new target at end e, unless the decision has a
-- request to send
ruleset e : end_t; i : sw_t do
  rule "commit"
    rq[e].phase = RQ_IDLE & rq[e].hold = 0 & !wants(e) & next_free(e) &
    commit_legal(rq[e].cur, sw_cfg(i)) &
    (e = 0 | g_end1_txns < END1_TXNS) &
    (e = 1 | END0_TXNS = 0 | g_end0_txns < END0_TXNS)
  ==>
  begin
    rq[e].auto := false;
    open_request(e, sw_cfg(i));
    if e = 0 then
      g_age := 0;
      if END0_TXNS > 0 then
        g_end0_txns := g_end0_txns + 1;
      endif;
    endif;
  end;
end;

-- The automatic commit check ends, at most one frame start after it began.
-- With REFUSALS it may refuse the target, as under a misconfiguration. A
-- check that passes while the next number is held runs again.
ruleset e : end_t; refuse : boolean do
  rule "automatic check"
    rq[e].phase = RQ_CHECK & (!refuse | REFUSALS = 1)
  ==>
  var t : cfg_t;
  begin
    if refuse | !auto_sendable(e) then
      if !refuse then
        seen(EV_NOT_SENT);
      endif;
      -- the target is refused or, with the last data member failed, not
      -- sent, and a number kept from a preempted request is given up
      if rq[e].keep then
        give_up(e);
        rq_finish(e, L_ABORT);
      else
        rq[e].phase := RQ_IDLE;
        undefine rq[e].auto;
        undefine rq[e].checked;
        undefine rq[e].keep;
        if e = 0 then
          undefine g_age;
        endif;
      endif;
      restart_counts(e);
    elsif !rq[e].keep & !next_free(e) then
      rq[e].checked := false;
      if e = 0 then
        g_age := 0;
      endif;
    else
      t := auto_target(e);
      assert data_count(t.mask) > 0 "automatic target without a data member";
      if t.par != rq[e].now.par then
        seen(EV_AUTO_PARITY);
      endif;
      if data_count(rq[e].now.mask) - data_count(t.mask) = 2 then
        seen(EV_TWO_DATA);
      endif;
      open_request(e, t);
    endif;
  end;
end;

-- The hold-off of path p of end 0 passes, at the earliest AUTO_HOLDOFF
-- received frames after the counts started over. A report in which every
-- data member in force is set is not taken, so the last healthy data member
-- never fails this way. A parity path that fails while an automatic request
-- removes data members waits for it, since it could not join that target.
ruleset p : path_t do
  rule "path fails"
    AUTO = 1 & !rq[0].failed[p] & in_force(rq[0].now, p) &
    rq[0].reports = AUTO_HOLDOFF &
    (!rq[0].now.mask[p] |
     exists q : path_t do q != p & rq[0].now.mask[q] & !rq[0].failed[q] end)
  ==>
  begin
    rq[0].failed[p] := true;
    if rq[0].phase = RQ_IDLE | rq[0].phase = RQ_CHECK | !rq[0].auto |
       rq[0].now.mask[p] | rq[0].target.mask = rq[0].cur.mask then
      g_fail_age := 0;
      preempt(0);
    endif;
  end;
end;

-- End e starts a transmit frame
ruleset e : end_t do
  rule "transmit frame"
    !sent[e] &
    (e = 0 ? g_ahead < SKEW : g_ahead > -SKEW) &
    !(rq[e].phase = RQ_CHECK & rq[e].checked)
  ==>
  var fr : frame_t;
  var at_s : boolean;
  begin
    undefine fr;
    g_ahead := g_ahead + (e = 0 ? 1 : -1);
    at_s := rq_frame(e);
    fr.req := req_msg(e);
    fr.rsp := rsp_msg(e);
    fr.cfg := rq[e].now;
    fr.jc := planned_jc(e);
    fr.ghost_restart := e = 0 & g_restart;
    if e = 0 then
      g_restart := false;
    endif;
    fr.ghost_mark := e = 0 & at_s & g_watch;
    if fr.ghost_mark then
      fr.ghost_seq := 0;
    endif;
    wire[e] := fr;
    sent[e] := true;
  end;
end;

-- End f receives the oldest frame from end 1 - f. Either message may be
-- lost, and a new request is found ready or not.
ruleset f : end_t; req_ok : boolean; rsp_ok : boolean; ready : boolean do
  rule "receive frame"
    sent[1 - f]
  ==>
  var fr : frame_t;
  begin
    fr := wire[1 - f];
    undefine wire[1 - f];
    sent[1 - f] := false;

    -- Agreement: the frame is sent with the members and parity that the
    -- previous frame announced, and the slots fit the members received
    if !fr.ghost_restart then
      assert fr.cfg.mask = rx[f].mask & fr.cfg.par = rx[f].par
        "ends disagree on the members or parity in force";
      assert fr.cfg.slots <= SLOTS_PER_PATH * data_count(rx[f].mask)
        "slots beyond the members received";
    endif;

    if f = 1 & g_watch then
      if req_ok then
        g_lossrun := 0;
      else
        g_lossrun := g_lossrun + 1;
        if g_lossrun = LEAD + 1 then
          g_watch := false;
          g_lossrun := 0;
        endif;
      endif;
    endif;

    rs_take(f, req_ok, fr.req, ready);
    if rsp_ok then
      rq_take(f, fr.rsp);
    endif;
    if AUTO = 1 & f = 0 & rq[f].reports < AUTO_HOLDOFF then
      rq[f].reports := rq[f].reports + 1;
    endif;
    rx[f] := fr.jc;

    -- Agreement: unless LEAD + 1 request-channel copies in a row were lost
    -- or end 1 had a receive reset, responder 1 knows S when frame S arrives
    if f = 1 & fr.ghost_mark & g_watch then
      assert rs[f].have & rs[f].outcome = O_SWITCH & rs[f].s = fr.ghost_seq
        "responder does not know the switch frame";
    endif;
  end;
end;

-- Transmit reset of end 0: the requester and the decision restart, and
-- handshakes are held off. The transaction numbers start again, so those
-- of direction 0 still in flight or on record at end 1 take any place
-- relative to the new ones.
ruleset txn_jump : txn_t do
  rule "transmit reset"
    TX_RESET = 1 & g_epoch = 0
  ==>
  begin
    g_epoch := 1;
    g_restart := true;
    age_direction0();
    rq_reset(0);
    shift_txn(0, txn_jump);
    rq[0].hold := HOLD;
    undefine g_age;
    undefine g_fail_age;
    g_took := false;
    undefine g_took_txn;
  end;
end;

-- Receive reset of end 1: the responder forgets its record
rule "receive reset"
  RX_RESET = 1 & g_rs_resets = 0
==>
begin
  g_rs_resets := 1;
  rs_drop(1);
  g_rsreset := true;
  g_watch := false;
  g_lossrun := 0;
end;

invariant "number kept across a takeover"
  !g_took | g_took_txn = 0;

invariant "requester fields"
  forall e : end_t do
    rq[e].phase = RQ_IDLE | rq[e].phase = RQ_CHECK | !isundefined(rq[e].target.slots)
  end;

invariant "responder open implies a record"
  forall f : end_t do
    !rs[f].open | (rs[f].have & rs[f].outcome = O_UNKNOWN)
  end;

invariant "removal armed only for a shrink"
  forall e : end_t do
    rq[e].phase != RQ_REMOVE | removes_path(rq[e].cur, rq[e].target)
  end;

-- The members in force always carry the slots in force
invariant "capacity during a change"
  forall e : end_t do
    rq[e].now.slots <= SLOTS_PER_PATH * data_count(rq[e].now.mask)
  end;

invariant "abort leaves the old configuration"
  forall e : end_t do
    (rq[e].phase != RQ_IDLE & rq[e].phase != RQ_CHECK & rq[e].phase != RQ_REQ) |
    rq[e].now = rq[e].cur
  end;

invariant "parity path never a data member"
  forall e : end_t do
    !rq[e].now.par | !rq[e].now.mask[PAR_PATH]
  end;

invariant "parity change moves neither slots nor members"
  forall e : end_t do
    rq[e].phase = RQ_IDLE | rq[e].phase = RQ_CHECK | !rq_preq(e) |
    (rq[e].phase != RQ_RAMP & rq[e].phase != RQ_REMOVE &
     rq[e].now.mask = rq[e].cur.mask & rq[e].now.slots = rq[e].cur.slots)
  end;

invariant "automatic request only removes and keeps a data member"
  forall e : end_t do
    rq[e].phase = RQ_IDLE | rq[e].phase = RQ_CHECK | !rq[e].auto |
    (rq[e].target != rq[e].cur & data_count(rq[e].target.mask) > 0 &
     rq[e].target.slots <= rq[e].cur.slots &
     (!rq[e].target.par | rq[e].cur.par) &
     forall p : path_t do !rq[e].target.mask[p] | rq[e].cur.mask[p] end)
  end;

invariant "failed paths are in force"
  forall e : end_t do
    forall p : path_t do !rq[e].failed[p] | in_force(rq[e].now, p) end
  end;

invariant "failure preempts software"
  forall e : end_t do
    !wants(e) | rq[e].phase = RQ_REMOVE | (rq[e].phase = RQ_SWITCH & rq[e].stop) |
    (rq[e].phase = RQ_IDLE & rq[e].hold > 0) |
    (rq[e].phase != RQ_IDLE & rq[e].auto)
  end;

-- Resize and membership handshake of Bolan-IMUX between two ends.
--
-- Each end is a requester for its own transmit direction and a responder
-- for the far end's requests. One frame carries one request-channel and one
-- response-channel message, and a frame in flight can lose either message
-- (a corrupted copy fails its CRC and is dropped). Time is counted in
-- transmit frames. Both directions run the same protocol over the same
-- frames, but the invariants watch direction 0 (requester 0, responder 1)
-- only, so that the ghost variables exist once. The ends are symmetric, so
-- this loses nothing. Variables named g_* and fields named ghost_* only feed
-- the invariants.

const
  SEQ_MOD     : 4;   -- transmit sequence numbers, more than LEAD + 1
  TXN_MOD     : 4;   -- transaction numbers
  LEAD        : 2;   -- SWITCH_LEAD in frames
  TIMEOUT     : 4;   -- requester frames in the REQ phase before it aborts, above the round trip
  RSP_TIMEOUT : TIMEOUT + LEAD + 1;  -- received frames without news before the responder gives up
  PIPE_DEPTH  : 1;   -- frames in flight per direction
  RAMP_MAX    : 2;   -- longest ramp in frames between the configurations below
  SKEW        : 1;   -- frames one end may run ahead of the other
  END1_TXNS   : 2;   -- transactions end 1 may start (0 leaves direction 1 idle)
  TX_RESET    : 1;   -- 0 leaves out the transmit reset of end 0
  RX_RESET    : 1;   -- 0 leaves out the receive reset of end 1
  HOLD        : TIMEOUT + RSP_TIMEOUT;  -- frames after a transmit reset without handshakes
  BOUND       : TIMEOUT + 2 * LEAD + RAMP_MAX;

type
  end_t   : 0..1;
  seq_t   : 0..SEQ_MOD - 1;
  txn_t   : 0..TXN_MOD - 1;
  gen_t   : 0..2;    -- ghost: 0 the current transaction of requester 0, 1 the one before, 2 older
  path_t  : 0..1;

  -- Five configurations at a slope of one slot per frame:
  -- 0 = 1 slot on path 0, 1 = 3 slots on paths 0 and 1, 2 = 2 slots on path 1,
  -- 3 = 1 slot on path 0 with parity on path 1, 4 = 2 slots on path 0 with
  -- parity on path 1
  cfg_t   : 0..4;

  kind_t  : enum { M_NONE, M_REQ, M_PREQ, M_SWITCH, M_ABORT, M_ACK, M_NACK };

  msg_t : record
    kind        : kind_t;
    txn         : txn_t;
    target      : cfg_t;     -- REQ or PREQ target, echoed by ACK
    preq        : boolean;   -- ACK: the echo is that of a PREQ
    s           : seq_t;     -- SWITCH argument
    ghost_gen   : gen_t;     -- direction 0 only
  end;

  frame_t : record
    req        : msg_t;
    rsp        : msg_t;
    ghost_mark : boolean;    -- frame S of the watched transaction (from end 0)
    ghost_seq  : seq_t;
  end;

  pipe_t : record
    count : 0..PIPE_DEPTH;
    slot  : array [0..PIPE_DEPTH - 1] of frame_t;
  end;

  rq_phase_t : enum { RQ_IDLE, RQ_REQ, RQ_SWITCH, RQ_RAMP, RQ_REMOVE };
  last_t     : enum { L_NONE, L_SWITCH, L_ABORT };

  requester_t : record
    phase  : rq_phase_t;
    seq    : seq_t;      -- sequence number of the last frame started
    cur    : cfg_t;      -- configuration agreed last
    mask   : array [path_t] of boolean;  -- transmit members in force
    par    : boolean;    -- parity on path 1 in force
    slots  : 1..3;       -- container slots in force
    txn    : txn_t;      -- current or last transaction
    target : cfg_t;
    s      : seq_t;      -- switch frame, kept for the idle repeat
    e      : seq_t;      -- frame that removes paths after a ramp
    timer  : 0..TIMEOUT;
    ramp   : 0..RAMP_MAX;
    last   : last_t;     -- what the request channel repeats when idle
    hold   : 0..HOLD;    -- frames left before a handshake may start
  end;

  outcome_t : enum { O_UNKNOWN, O_SWITCH, O_ABORT };

  responder_t : record
    open    : boolean;
    have    : boolean;   -- a record of the last transaction is kept
    txn     : txn_t;
    target  : cfg_t;
    preq    : boolean;
    ack     : boolean;
    outcome : outcome_t;
    s       : seq_t;
    timer   : 0..RSP_TIMEOUT;
  end;

var
  rq   : array [end_t] of requester_t;
  rs   : array [end_t] of responder_t;   -- rs[f] answers rq[1 - f]
  pipe : array [end_t] of pipe_t;        -- pipe[e] carries the frames of end e

  -- ghost state of direction 0
  g_epoch     : 0..1;         -- transmit resets of end 0
  g_age       : 0..BOUND;     -- frames since the transaction of requester 0 was committed
  g_rs_gen    : gen_t;        -- transaction answered by responder 1
  g_rs_resets : 0..1;         -- receive resets of end 1
  g_rsreset   : boolean;      -- receive reset of end 1 since the last commit at end 0
  g_watch     : boolean;      -- the switch frame of the current transaction is watched
  g_lossrun   : 0..LEAD + 1;  -- request-channel copies lost in a row while watched
  g_ahead     : -SKEW..SKEW;  -- frames sent by end 0 less frames sent by end 1
  g_end1_txns : 0..END1_TXNS; -- transactions started by end 1

-- Configuration table
function has_path(c : cfg_t; p : path_t) : boolean;
begin
  switch c
  case 1: return true;
  case 2: return p = 1;
  else    return p = 0;
  endswitch;
end;

function slots_of(c : cfg_t) : 1..3;
begin
  switch c
  case 0, 3: return 1;
  case 1:    return 3;
  else       return 2;
  endswitch;
end;

function has_parity(c : cfg_t) : boolean;
begin
  return c >= 3;
end;

-- The commit checks refuse a parity change together with a change of the
-- slots or members, so those pairs are never committed
function commit_legal(a : cfg_t; b : cfg_t) : boolean;
begin
  return a != b &
         (has_parity(a) = has_parity(b) |
          (slots_of(a) = slots_of(b) &
           forall p : path_t do has_path(a, p) = has_path(b, p) end));
end;

function ramp_frames(a : cfg_t; b : cfg_t) : 0..RAMP_MAX;
begin
  if slots_of(a) > slots_of(b) then
    return slots_of(a) - slots_of(b);
  else
    return slots_of(b) - slots_of(a);
  endif;
end;

function removes_path(a : cfg_t; b : cfg_t) : boolean;
begin
  return exists p : path_t do has_path(a, p) & !has_path(b, p) end;
end;

function seq_add(a : seq_t; n : 0..SEQ_MOD) : seq_t;
begin
  return (a + n) % SEQ_MOD;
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
  for i : 0..PIPE_DEPTH - 1 do
    if i < pipe[0].count then
      if pipe[0].slot[i].req.kind != M_NONE then
        pipe[0].slot[i].req.ghost_gen := older(pipe[0].slot[i].req.ghost_gen);
      endif;
      pipe[0].slot[i].ghost_mark := false;
      undefine pipe[0].slot[i].ghost_seq;
    endif;
    if i < pipe[1].count then
      if pipe[1].slot[i].rsp.kind != M_NONE then
        pipe[1].slot[i].rsp.ghost_gen := older(pipe[1].slot[i].rsp.ghost_gen);
      endif;
    endif;
  endfor;
  if !isundefined(g_rs_gen) then
    g_rs_gen := older(g_rs_gen);
  endif;
  g_watch := false;
  g_lossrun := 0;
end;

-- The open request changes the parity alone
function rq_preq(e : end_t) : boolean;
begin
  return has_parity(rq[e].cur) != has_parity(rq[e].target);
end;

-- Messages as sent
function req_msg(e : end_t) : msg_t;
var m : msg_t;
begin
  undefine m;
  switch rq[e].phase
  case RQ_REQ:
    m.kind := (rq_preq(e) ? M_PREQ : M_REQ);
    m.txn := rq[e].txn;
    m.target := rq[e].target;
  case RQ_SWITCH, RQ_RAMP, RQ_REMOVE:
    m.kind := M_SWITCH;
    m.txn := rq[e].txn;
    m.s := rq[e].s;
  else
    switch rq[e].last
    case L_NONE:
      m.kind := M_NONE;
    case L_SWITCH:
      m.kind := M_SWITCH;
      m.txn := rq[e].txn;
      m.s := rq[e].s;
    else
      m.kind := M_ABORT;
      m.txn := rq[e].txn;
    endswitch;
  endswitch;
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
    m.txn := rs[f].txn;
    if rs[f].ack then
      m.kind := M_ACK;
      m.target := rs[f].target;
      m.preq := rs[f].preq;
    else
      m.kind := M_NACK;
    endif;
    if f = 1 then
      m.ghost_gen := g_rs_gen;
    endif;
  else
    m.kind := M_NONE;
  endif;
  return m;
end;

-- Requester helpers
function mask_is(e : end_t; c : cfg_t) : boolean;
begin
  return forall p : path_t do rq[e].mask[p] = has_path(c, p) end;
end;

procedure rq_step_slots(e : end_t);
begin
  if rq[e].slots < slots_of(rq[e].target) then
    rq[e].slots := rq[e].slots + 1;
  elsif rq[e].slots > slots_of(rq[e].target) then
    rq[e].slots := rq[e].slots - 1;
  endif;
end;

procedure rq_finish(e : end_t; how : last_t);
begin
  if how = L_SWITCH then
    rq[e].cur := rq[e].target;
  endif;
  assert mask_is(e, rq[e].cur) & rq[e].slots = slots_of(rq[e].cur) &
         rq[e].par = has_parity(rq[e].cur)
    "transaction ends off the agreed configuration";
  rq[e].phase := RQ_IDLE;
  rq[e].last := how;
  undefine rq[e].target;
  undefine rq[e].e;
  undefine rq[e].timer;
  undefine rq[e].ramp;
  if how = L_ABORT then
    undefine rq[e].s;
  endif;
  if e = 0 then
    undefine g_age;
  endif;
end;

-- After the ramp: remove paths at a frame armed LEAD frames ahead, or finish
procedure rq_after_ramp(e : end_t);
begin
  if !mask_is(e, rq[e].target) then
    rq[e].e := seq_add(rq[e].seq, LEAD + 1);
    rq[e].phase := RQ_REMOVE;
  else
    rq_finish(e, L_SWITCH);
  endif;
end;

-- Requester at one transmit frame start; returns true when this frame is S
function rq_frame(e : end_t) : boolean;
var at_s : boolean;
begin
  at_s := false;
  rq[e].seq := seq_add(rq[e].seq, 1);
  if rq[e].hold > 0 then
    rq[e].hold := rq[e].hold - 1;
  endif;
  if e = 0 & rq[e].phase != RQ_IDLE then
    assert g_age < BOUND "transaction exceeds its bound";
    g_age := g_age + 1;
  endif;
  switch rq[e].phase
  case RQ_REQ:
    rq[e].timer := rq[e].timer + 1;
    if rq[e].timer = TIMEOUT then
      rq_finish(e, L_ABORT);
    endif;
  case RQ_SWITCH:
    if rq[e].seq = rq[e].s then
      at_s := true;
      rq[e].ramp := ramp_frames(rq[e].cur, rq[e].target);
      -- added paths join at S; removed paths stay until the ramp has ended,
      -- unless there is no ramp
      for p : path_t do
        if rq[e].ramp = 0 then
          rq[e].mask[p] := has_path(rq[e].target, p);
        elsif has_path(rq[e].target, p) then
          rq[e].mask[p] := true;
        endif;
      endfor;
      rq[e].par := has_parity(rq[e].target);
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
  case RQ_RAMP:
    rq_step_slots(e);
    rq[e].ramp := rq[e].ramp - 1;
    if rq[e].ramp = 0 then
      rq_after_ramp(e);
    endif;
  case RQ_REMOVE:
    if rq[e].seq = rq[e].e then
      for p : path_t do
        rq[e].mask[p] := has_path(rq[e].target, p);
      endfor;
      rq_finish(e, L_SWITCH);
    endif;
  else
  endswitch;
  return at_s;
end;

-- Requester takes one response-channel message
procedure rq_take(e : end_t; m : msg_t);
begin
  switch m.kind
  case M_NONE:
    -- the responder has not seen the request yet, or has finished
  case M_ACK:
    if rq[e].phase = RQ_REQ then
      if m.txn = rq[e].txn & m.target = rq[e].target & m.preq = rq_preq(e) then
        if e = 0 then
          assert m.ghost_gen = 0 "ACK taken from another transaction";
          g_watch := !g_rsreset;
          g_lossrun := 0;
        endif;
        rq[e].s := seq_add(rq[e].seq, LEAD + 1);
        undefine rq[e].timer;
        rq[e].phase := RQ_SWITCH;
      endif;
      -- else an answer to an earlier transaction: ignored
    elsif rq[e].phase != RQ_IDLE then
      assert m.txn = rq[e].txn "ACK of another transaction after the switch was named";
    endif;
    -- idle: a late or repeated answer, ignored
  case M_NACK:
    if rq[e].phase = RQ_REQ then
      if m.txn = rq[e].txn then
        rq_finish(e, L_ABORT);
      endif;
    elsif rq[e].phase != RQ_IDLE & m.txn = rq[e].txn then
      -- the first answer decides; a different later one comes only from a
      -- responder that lost its record in a receive reset
      assert !no_resets(e) "NACK after the switch was named";
    endif;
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
  undefine rs[f].target;
  undefine rs[f].preq;
  undefine rs[f].ack;
  undefine rs[f].outcome;
  undefine rs[f].s;
  undefine rs[f].timer;
  if f = 1 then
    undefine g_rs_gen;
  endif;
end;

procedure rs_close(f : end_t; o : outcome_t);
begin
  rs[f].open := false;
  rs[f].outcome := o;
  undefine rs[f].timer;
  undefine rs[f].target;
  undefine rs[f].preq;
  undefine rs[f].ack;
end;

-- The paths of the target are locked and in the window, or not: the choice
-- is free, so path state needs no variables of its own. A parity removal is
-- not judged.
procedure rs_new(f : end_t; m : msg_t; ready : boolean);
begin
  rs[f].open := true;
  rs[f].have := true;
  rs[f].txn := m.txn;
  rs[f].target := m.target;
  rs[f].preq := m.kind = M_PREQ;
  rs[f].ack := ready | (m.kind = M_PREQ & !has_parity(m.target));
  rs[f].outcome := O_UNKNOWN;
  undefine rs[f].s;
  rs[f].timer := 0;
  if f = 1 then
    g_rs_gen := m.ghost_gen;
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
      if !(rs[f].open & m.txn = rs[f].txn & m.target = rs[f].target &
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

startstate
begin
  undefine rq;
  undefine rs;
  undefine pipe;
  for e : end_t do
    rq[e].phase := RQ_IDLE;
    rq[e].seq := 0;
    rq[e].cur := 0;
    rq[e].mask[0] := true;
    rq[e].mask[1] := false;
    rq[e].par := false;
    rq[e].slots := 1;
    rq[e].txn := 0;
    rq[e].last := L_NONE;
    rq[e].hold := 0;
    rs[e].open := false;
    rs[e].have := false;
    pipe[e].count := 0;
  endfor;
  g_epoch := 0;
  undefine g_age;
  undefine g_rs_gen;
  g_rs_resets := 0;
  g_rsreset := false;
  g_watch := false;
  g_lossrun := 0;
  g_ahead := 0;
  g_end1_txns := 0;
end;

-- Software commits a new target at end e
ruleset e : end_t; c : cfg_t do
  rule "commit"
    rq[e].phase = RQ_IDLE & rq[e].hold = 0 & commit_legal(rq[e].cur, c) &
    (e = 0 | g_end1_txns < END1_TXNS)
  ==>
  begin
    rq[e].phase := RQ_REQ;
    rq[e].txn := (rq[e].txn + 1) % TXN_MOD;
    rq[e].target := c;
    rq[e].timer := 0;
    undefine rq[e].s;
    if e = 0 then
      age_direction0();
      g_age := 0;
      g_rsreset := false;
    else
      g_end1_txns := g_end1_txns + 1;
    endif;
  end;
end;

-- End e starts a transmit frame
ruleset e : end_t do
  rule "transmit frame"
    pipe[e].count < PIPE_DEPTH &
    (e = 0 ? g_ahead < SKEW : g_ahead > -SKEW)
  ==>
  var fr : frame_t;
  var at_s : boolean;
  begin
    undefine fr;
    g_ahead := g_ahead + (e = 0 ? 1 : -1);
    at_s := rq_frame(e);
    fr.req := req_msg(e);
    fr.rsp := rsp_msg(e);
    fr.ghost_mark := e = 0 & at_s & g_watch;
    if fr.ghost_mark then
      fr.ghost_seq := rq[e].seq;
    endif;
    pipe[e].slot[pipe[e].count] := fr;
    pipe[e].count := pipe[e].count + 1;
  end;
end;

-- End f receives the oldest frame from end 1 - f. Either message may be
-- lost, and a new request is found ready or not.
ruleset f : end_t; req_ok : boolean; rsp_ok : boolean; ready : boolean do
  rule "receive frame"
    pipe[1 - f].count > 0
  ==>
  var fr : frame_t;
  begin
    fr := pipe[1 - f].slot[0];
    for i : 0..PIPE_DEPTH - 1 do
      if i < PIPE_DEPTH - 1 then
        pipe[1 - f].slot[i] := pipe[1 - f].slot[i + 1];
      endif;
    endfor;
    undefine pipe[1 - f].slot[PIPE_DEPTH - 1];
    pipe[1 - f].count := pipe[1 - f].count - 1;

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

    -- Agreement: unless LEAD + 1 request-channel copies in a row were lost
    -- or end 1 had a receive reset, responder 1 knows S when frame S arrives
    if f = 1 & fr.ghost_mark & g_watch then
      assert rs[f].have & rs[f].outcome = O_SWITCH & rs[f].s = fr.ghost_seq
        "responder does not know the switch frame";
    endif;
  end;
end;

-- Transmit reset of end 0: the requester restarts and holds off handshakes
rule "transmit reset"
  TX_RESET = 1 & g_epoch = 0
==>
begin
  g_epoch := 1;
  age_direction0();
  rq[0].phase := RQ_IDLE;
  rq[0].seq := 0;
  rq[0].cur := 0;
  rq[0].mask[0] := true;
  rq[0].mask[1] := false;
  rq[0].par := false;
  rq[0].slots := 1;
  rq[0].txn := 0;
  rq[0].last := L_NONE;
  rq[0].hold := HOLD;
  undefine rq[0].target;
  undefine rq[0].s;
  undefine rq[0].e;
  undefine rq[0].timer;
  undefine rq[0].ramp;
  undefine g_age;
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

invariant "requester fields"
  forall e : end_t do
    rq[e].phase = RQ_IDLE | !isundefined(rq[e].target)
  end;

invariant "responder open implies a record"
  forall f : end_t do
    !rs[f].open | (rs[f].have & rs[f].outcome = O_UNKNOWN)
  end;

invariant "removal armed only for a shrink"
  forall e : end_t do
    rq[e].phase != RQ_REMOVE | removes_path(rq[e].cur, rq[e].target)
  end;

-- Two slots per path: the members in force always carry the slots in force
invariant "capacity during a change"
  forall e : end_t do
    rq[e].slots <= 2 * ((rq[e].mask[0] ? 1 : 0) + (rq[e].mask[1] ? 1 : 0))
  end;

invariant "abort leaves the old configuration"
  forall e : end_t do
    (rq[e].phase != RQ_IDLE & rq[e].phase != RQ_REQ) |
    (mask_is(e, rq[e].cur) & rq[e].slots = slots_of(rq[e].cur) &
     rq[e].par = has_parity(rq[e].cur))
  end;

invariant "parity path never a data member"
  forall e : end_t do
    !rq[e].par | !rq[e].mask[1]
  end;

invariant "parity change moves neither slots nor members"
  forall e : end_t do
    rq[e].phase = RQ_IDLE | !rq_preq(e) |
    (rq[e].phase != RQ_RAMP & rq[e].phase != RQ_REMOVE &
     mask_is(e, rq[e].cur) & rq[e].slots = slots_of(rq[e].cur))
  end;

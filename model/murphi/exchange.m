-- Scrubwren exchange protocol, message level, responder role

const
  NSESS: 2;            -- sessions
  NSLOT: 1;            -- matcher slots
  NTOK: 4;             -- 2-bit tokens, 0 never issued
  NFT: 2;              -- frame-table entries
  NTAG: 2;             -- frame tags, one per entry
  NGEN: 2;             -- generations
  RETRY_LIMIT: 1;
  OUTQ: 4;             -- matcher outcome queue

  -- Protocol choices under test
  TIMEOUT_IN_RETRY: false;   -- may the sweep time out a retry-wait slot
  OUTCOME_FIRST: true;       -- the scheduler takes every waiting outcome before a host action

type
  sess_t: scalarset(NSESS);
  slot_t: scalarset(NSLOT);
  tok_t: 0..NTOK-1;
  ft_t: 0..NFT-1;
  tag_t: 0..NTAG-1;
  gen_t: 0..NGEN-1;
  retry_t: 0..RETRY_LIMIT;
  credit_t: 0..NSLOT;
  outn_t: 0..OUTQ;

  stamp_t: record
    s: sess_t;
    tok: tok_t;
    rx: boolean;
  end;

  sched_state_t: enum { S_IDLE, S_WAIT, S_FLIGHT };
  sched_t: record
    st: sched_state_t;
    gen: gen_t;
    tok: tok_t;
    retry: boolean;
    retries: retry_t;
    aborting: boolean;
  end;

  mac_t: record
    busy: boolean;
    tok: tok_t;
    sent: boolean;
    txtag: tag_t;
    acked: boolean;
    txd_done: boolean;
    rx_started: boolean;
    rxtag: tag_t;
    rx_done: boolean;
  end;

  meas_t: enum { M_PENDING, M_DONE, M_DROP };
  ftab_t: record
    valid: boolean;
    tag: tag_t;
    owner: stamp_t;       -- ghost: the frame this entry was taken for
    meas: meas_t;
    claimed: boolean;
    slot: slot_t;
  end;

  slot_state_t: enum { X_FREE, X_LIVE, X_RETRY };
  xslot_t: record
    st: slot_state_t;
    s: sess_t;
    gen: gen_t;
    tok: tok_t;
    retries: retry_t;
    tx_seen: boolean;
    tx_ok: boolean;
    t1: stamp_t;
    rx_seen: boolean;
    rx_end: boolean;
    rx_ok: boolean;
    t4: stamp_t;
  end;

  out_kind_t: enum { O_NEXT, O_RETRY };
  out_t: record
    s: sess_t;
    gen: gen_t;
    tok: tok_t;
    kind: out_kind_t;
    fu_valid: boolean;
    t1: stamp_t;
    t4: stamp_t;
  end;

  rec_status_t: enum { R_COMPLETE, R_FAILED, R_TIMEOUT, R_INVALID, R_ABORTED };

var
  sched: array [sess_t] of sched_t;
  credits: credit_t;
  mac: array [sess_t] of mac_t;
  next_tag: tag_t;
  ftab: array [ft_t] of ftab_t;
  xs: array [slot_t] of xslot_t;
  abort_req: array [sess_t] of boolean;
  outq: array [0..OUTQ-1] of out_t;
  outn: outn_t;
  owed: array [sess_t] of 0..1;    -- ghost: opened exchanges without a record

-- Token after t, skipping 0
function next_tok(t: tok_t): tok_t;
begin
  if t = NTOK-1 then return 1; else return t + 1; endif;
end;

function next_gen(g: gen_t): gen_t;
begin
  if g = NGEN-1 then return 0; else return g + 1; endif;
end;

procedure push_out(k: slot_t; kind: out_kind_t; fu: boolean);
begin
  assert outn < OUTQ "outcome queue overflow";
  outq[outn].s := xs[k].s;
  outq[outn].gen := xs[k].gen;
  outq[outn].tok := xs[k].tok;
  outq[outn].kind := kind;
  outq[outn].fu_valid := fu;
  if fu then
    outq[outn].t1 := xs[k].t1;
    outq[outn].t4 := xs[k].t4;
  else
    undefine outq[outn].t1;
    undefine outq[outn].t4;
  endif;
  outn := outn + 1;
end;

-- Drop every frame-table claim of a slot
procedure release_claims(k: slot_t);
begin
  for e: ft_t do
    if ftab[e].valid & ftab[e].claimed & ftab[e].slot = k then
      ftab[e].claimed := false;
      undefine ftab[e].slot;
    endif;
  endfor;
end;

-- End a slot with its one record and give its credit back
procedure end_slot(k: slot_t; status: rec_status_t);
var s: sess_t;
begin
  s := xs[k].s;
  assert owed[s] = 1 "record for an exchange that was not issued or already recorded";
  if status = R_COMPLETE then
    assert xs[k].t1.s = s & xs[k].t1.tok = xs[k].tok & !xs[k].t1.rx "t1 of another frame";
    assert xs[k].t4.s = s & xs[k].t4.tok = xs[k].tok & xs[k].t4.rx "t4 of another frame";
  endif;
  owed[s] := 0;
  release_claims(k);
  undefine xs[k];
  xs[k].st := X_FREE;
  assert credits < NSLOT "credit returned twice";
  credits := credits + 1;
end;

-- Finish a slot when both joins are settled
procedure try_finish(k: slot_t);
var ok: boolean;
begin
  if xs[k].tx_seen & xs[k].rx_end then
    ok := xs[k].tx_ok & xs[k].rx_ok;
    push_out(k, O_NEXT, ok);
    if ok then end_slot(k, R_COMPLETE); else end_slot(k, R_INVALID); endif;
  endif;
end;

function live_slot(s: sess_t; t: tok_t): boolean;
begin
  for k: slot_t do
    if xs[k].st = X_LIVE & xs[k].s = s & xs[k].tok = t then return true; endif;
  endfor;
  return false;
end;

function find_slot(s: sess_t): slot_t;
begin
  for k: slot_t do
    if xs[k].st != X_FREE & xs[k].s = s then return k; endif;
  endfor;
  error "no slot for the session";
end;

function session_has_slot(s: sess_t): boolean;
begin
  for k: slot_t do
    if xs[k].st != X_FREE & xs[k].s = s then return true; endif;
  endfor;
  return false;
end;

function live_count(): credit_t;
var n: credit_t;
begin
  n := 0;
  for k: slot_t do
    if xs[k].st != X_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

-- A tag still named by an undelivered MAC event
function tag_in_use(tag: tag_t): boolean;
begin
  for s: sess_t do
    if mac[s].busy & mac[s].sent & !mac[s].txd_done & mac[s].txtag = tag then return true; endif;
    if mac[s].busy & mac[s].rx_started & !mac[s].rx_done & mac[s].rxtag = tag then return true; endif;
  endfor;
  return false;
end;

function out_has(s: sess_t): boolean;
begin
  for i: 0..OUTQ-1 do
    if i < outn & outq[i].s = s then return true; endif;
  endfor;
  return false;
end;

startstate
begin
  for s: sess_t do
    undefine sched[s];
    sched[s].st := S_IDLE;
    sched[s].gen := 0;
    sched[s].tok := 0;
    sched[s].retry := false;
    sched[s].retries := RETRY_LIMIT;
    sched[s].aborting := false;
    undefine mac[s];
    mac[s].busy := false;
    abort_req[s] := false;
    owed[s] := 0;
  endfor;
  credits := NSLOT;
  next_tag := 0;
  for e: ft_t do
    undefine ftab[e];
    ftab[e].valid := false;
  endfor;
  for k: slot_t do
    undefine xs[k];
    xs[k].st := X_FREE;
  endfor;
  undefine outq;
  outn := 0;
end;

-- Host start or re-create after an abort or delete
ruleset s: sess_t do
  rule "host start"
    sched[s].st = S_IDLE & !sched[s].aborting
  ==>
  begin
    sched[s].st := S_WAIT;
    sched[s].retry := false;
    sched[s].retries := RETRY_LIMIT;
  end;
endruleset;

-- Host abort or delete of a live session
ruleset s: sess_t do
  rule "host abort"
    sched[s].st != S_IDLE & !sched[s].aborting & (!OUTCOME_FIRST | outn = 0)
  ==>
  begin
    sched[s].gen := next_gen(sched[s].gen);
    sched[s].st := S_IDLE;
    sched[s].retry := false;
    sched[s].retries := RETRY_LIMIT;
    sched[s].aborting := true;
    abort_req[s] := true;
  end;
endruleset;

-- Send request taken by the MAC, exchange opened at the matcher
ruleset s: sess_t; k: slot_t do
  rule "issue"
    sched[s].st = S_WAIT & !sched[s].aborting & !mac[s].busy
    & (sched[s].retry | (credits > 0 & xs[k].st = X_FREE))
    & (!sched[s].retry | (xs[k].st != X_FREE & xs[k].s = s))
  ==>
  var t: tok_t;
  begin
    t := next_tok(sched[s].tok);
    if sched[s].retry then
      assert xs[k].st = X_RETRY "retry open without a retry-wait slot";
      xs[k].tok := t;
      xs[k].retries := sched[s].retries;
      xs[k].st := X_LIVE;
    else
      assert owed[s] = 0 "second exchange of a session in flight";
      assert !session_has_slot(s) "session already owns a slot";
      credits := credits - 1;
      owed[s] := 1;
      xs[k].st := X_LIVE;
      xs[k].s := s;
      xs[k].gen := sched[s].gen;
      xs[k].tok := t;
      xs[k].retries := sched[s].retries;
    endif;
    xs[k].tx_seen := false;
    xs[k].tx_ok := false;
    undefine xs[k].t1;
    xs[k].rx_seen := false;
    xs[k].rx_end := false;
    xs[k].rx_ok := false;
    undefine xs[k].t4;
    undefine mac[s];
    mac[s].busy := true;
    mac[s].tok := t;
    mac[s].sent := false;
    mac[s].txd_done := false;
    mac[s].rx_started := false;
    mac[s].rx_done := false;
    sched[s].tok := t;
    sched[s].st := S_FLIGHT;
    sched[s].retry := false;
  end;
endruleset;

-- PHY TX start: the frame's ToD goes into the frame table
ruleset s: sess_t; a: boolean do
  rule "phy tx"
    mac[s].busy & !mac[s].sent & !tag_in_use(next_tag)
  ==>
  var e: ft_t;
  begin
    e := next_tag % NFT;
    undefine ftab[e];
    ftab[e].valid := true;
    ftab[e].tag := next_tag;
    ftab[e].owner.s := s;
    ftab[e].owner.tok := mac[s].tok;
    ftab[e].owner.rx := false;
    ftab[e].meas := M_DONE;
    ftab[e].claimed := false;
    mac[s].txtag := next_tag;
    next_tag := (next_tag + 1) % NTAG;
    mac[s].sent := true;
    mac[s].acked := a;
  end;
endruleset;

-- PHY RX start of the peer's acknowledgment
ruleset s: sess_t do
  rule "phy rx"
    mac[s].busy & mac[s].sent & mac[s].acked & !mac[s].rx_started & !tag_in_use(next_tag)
  ==>
  var e: ft_t;
  begin
    e := next_tag % NFT;
    undefine ftab[e];
    ftab[e].valid := true;
    ftab[e].tag := next_tag;
    ftab[e].owner.s := s;
    ftab[e].owner.tok := mac[s].tok;
    ftab[e].owner.rx := true;
    ftab[e].meas := M_PENDING;
    ftab[e].claimed := false;
    mac[s].rxtag := next_tag;
    next_tag := (next_tag + 1) % NTAG;
    mac[s].rx_started := true;
  end;
endruleset;

-- Measurement result or drop for a pending entry
ruleset e: ft_t; ok: boolean do
  rule "phy toa"
    ftab[e].valid & ftab[e].meas = M_PENDING
  ==>
  var k: slot_t;
  begin
    if ok then ftab[e].meas := M_DONE; else ftab[e].meas := M_DROP; endif;
    if ftab[e].claimed then
      k := ftab[e].slot;
      assert xs[k].st = X_LIVE & xs[k].rx_seen & !xs[k].rx_end "claim by a slot not waiting";
      xs[k].rx_end := true;
      xs[k].rx_ok := ok;
      if ok then xs[k].t4 := ftab[e].owner; endif;
      undefine ftab[e];
      ftab[e].valid := false;
      try_finish(k);
    endif;
  end;
endruleset;

-- MAC TX-done for the session's frame
ruleset s: sess_t do
  rule "mac txdone"
    mac[s].busy & mac[s].sent & !mac[s].txd_done
  ==>
  var k: slot_t;
  var e: ft_t;
  var t: tok_t;
  var tag: tag_t;
  var acked: boolean;
  begin
    t := mac[s].tok;
    tag := mac[s].txtag;
    acked := mac[s].acked;
    mac[s].txd_done := true;
    if !acked | mac[s].rx_done then
      undefine mac[s];
      mac[s].busy := false;
    endif;
    if live_slot(s, t) then
      k := find_slot(s);
      if !acked then
        if xs[k].retries > 0 then
          xs[k].retries := xs[k].retries - 1;
          xs[k].st := X_RETRY;
          release_claims(k);
          push_out(k, O_RETRY, false);
        else
          push_out(k, O_NEXT, false);
          end_slot(k, R_FAILED);
        endif;
      elsif !xs[k].tx_seen then
        xs[k].tx_seen := true;
        e := tag % NFT;
        if ftab[e].valid & ftab[e].tag = tag & !ftab[e].owner.rx then
          xs[k].tx_ok := true;
          xs[k].t1 := ftab[e].owner;
          undefine ftab[e];
          ftab[e].valid := false;
        else
          xs[k].tx_ok := false;
        endif;
        try_finish(k);
      endif;
    endif;
  end;
endruleset;

-- MAC RX event, kind response
ruleset s: sess_t do
  rule "mac rx response"
    mac[s].busy & mac[s].rx_started & !mac[s].rx_done
  ==>
  var k: slot_t;
  var e: ft_t;
  var t: tok_t;
  var tag: tag_t;
  begin
    t := mac[s].tok;
    tag := mac[s].rxtag;
    mac[s].rx_done := true;
    if mac[s].txd_done then
      undefine mac[s];
      mac[s].busy := false;
    endif;
    if live_slot(s, t) then
      k := find_slot(s);
      if !xs[k].rx_seen then
        xs[k].rx_seen := true;
        e := tag % NFT;
        if ftab[e].valid & ftab[e].tag = tag & ftab[e].owner.rx then
          if ftab[e].meas = M_PENDING then
            ftab[e].claimed := true;
            ftab[e].slot := k;
          else
            xs[k].rx_end := true;
            xs[k].rx_ok := ftab[e].meas = M_DONE;
            if xs[k].rx_ok then xs[k].t4 := ftab[e].owner; endif;
            undefine ftab[e];
            ftab[e].valid := false;
          endif;
        else
          xs[k].rx_end := true;
          xs[k].rx_ok := false;
        endif;
        try_finish(k);
      endif;
    endif;
  end;
endruleset;

-- Sweep timeout of a slot whose pieces stopped arriving
ruleset k: slot_t do
  rule "matcher timeout"
    xs[k].st = X_LIVE | (TIMEOUT_IN_RETRY & xs[k].st = X_RETRY)
  ==>
  begin
    push_out(k, O_NEXT, false);
    end_slot(k, R_TIMEOUT);
  end;
endruleset;

-- Matcher ends every slot of an aborted session
ruleset s: sess_t do
  rule "matcher abort"
    abort_req[s]
  ==>
  begin
    for k: slot_t do
      if xs[k].st != X_FREE & xs[k].s = s then
        end_slot(k, R_ABORTED);
      endif;
    endfor;
    abort_req[s] := false;
    sched[s].aborting := false;
  end;
endruleset;

-- Scheduler takes the oldest outcome
rule "sched outcome"
  outn > 0
==>
var o: out_t;
var s: sess_t;
begin
  o := outq[0];
  for i: 0..OUTQ-2 do
    if i + 1 < outn then outq[i] := outq[i + 1]; endif;
  endfor;
  undefine outq[outn - 1];
  outn := outn - 1;
  s := o.s;
  if o.gen = sched[s].gen then
    assert sched[s].st = S_FLIGHT "outcome for a session with no exchange in flight";
    assert o.tok = sched[s].tok "outcome names another exchange";
    if o.kind = O_RETRY then
      assert sched[s].retries > 0 "retry beyond the limit";
      sched[s].retries := sched[s].retries - 1;
      sched[s].retry := true;
    else
      sched[s].retries := RETRY_LIMIT;
      if o.fu_valid then
        assert o.t1.s = s & o.t1.tok = o.tok & !o.t1.rx "follow-up t1 of another frame";
        assert o.t4.s = s & o.t4.tok = o.tok & o.t4.rx "follow-up t4 of another frame";
      endif;
    endif;
    sched[s].st := S_WAIT;
  endif;
end;

-- Ownership: one slot per session and conserved credits
invariant "one slot per session"
  forall k1: slot_t do forall k2: slot_t do
    (k1 != k2 & xs[k1].st != X_FREE & xs[k2].st != X_FREE) -> xs[k1].s != xs[k2].s
  end end;

invariant "credits conserved"
  credits + live_count() = NSLOT;

invariant "a slot is owed a record"
  forall k: slot_t do xs[k].st != X_FREE -> owed[xs[k].s] = 1 end;

invariant "flight means a slot or an outcome"
  forall s: sess_t do
    (sched[s].st = S_FLIGHT & !sched[s].aborting) -> (session_has_slot(s) | out_has(s))
  end;

-- Every issued exchange can still reach its record
liveness "records drain"
  forall s: sess_t do owed[s] = 0 end;

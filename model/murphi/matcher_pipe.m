-- Scrubwren matcher pipeline passes, cycle by cycle, one initiator burst in its two slots

const
  NFRAMES: 3;            -- peer frames in the burst, and its exchange limit
  ACK_FIRST: false;      -- our acknowledgment may be reported before its frame
  EARLY_CLOSE: true;     -- the scheduler may close the live burst at any time
  TIMEOUTS: true;        -- a report timeout may run out
  WAIT_TIMEOUTS: true;   -- the exchange timeout of an exchange whose follow-up came first may run out
  WAIT_TIMEOUT_ANYTIME: false; -- it may run out while no frame waits for its lane, too
  ANY_WAIT_TIMEOUT: false; -- the exchange timeout of any exchange that waits for its joins may run out

  -- Rules of the pipeline under test
  EARLY_ISSUE: false;    -- the next pass may issue in the act cycle of the pass before
  ONE_CANDIDATE: false;  -- a report pass reads only the older report-awaiting slot
  LANE_RECHECK: false;   -- a waiting frame's lane pass checks again that the burst is open
  CLOSE_WAITS_FRAME: false; -- a close waits while a peer frame waits for its lane
  END_WAITS_FRAME: true; -- a closed burst does not end while a peer frame waits for its lane
  FRAME_ORDER: true;     -- check that a frame taken before the close opens its exchange
  DROP_FOLLOWED: false;  -- a drop pass ends the older exchange even when its follow-up has arrived
  LANE_BY_TABLE: false;  -- the lane pass takes the lane no open exchange uses, the primary when none is
  TXD_WHILE_WAIT: true;  -- TX-done events go on while a frame waits for its lane

type
  slot_t: 0..1;          -- the burst's primary (0) and secondary (1)
  fid_t: 0..NFRAMES;     -- peer frame number and token, 0 for the burst request
  ofs_t: 0..5;
  claim_t: enum { CL_NONE, CL_REQ, CL_OUT, CL_CANCEL };
  xstate_t: enum { XS_FREE, XS_WAIT, XS_REPORT, XS_END };
  status_t: enum { ST_COMPLETE, ST_NO_REPORT, ST_TIMEOUT };
  pass_t: enum { P_OPEN1, P_OPEN2, P_REQ_ACK, P_REPORT, P_DROP, P_LANE, P_CLOSE,
                 P_SWEEP, P_RETIRE, P_CHECK, P_RECORD, P_OUTCOME };
  evk_t: enum { E_FRAME, E_REPORT, E_ACK };

  -- Session row, in the session RAM
  word_t: record
    xv: boolean;
    rv0: boolean;
    rslot0: slot_t;
    rv1: boolean;
    rslot1: slot_t;
    bv: boolean;
  end;

  -- Slot row and burst rows, in the slot store
  row_t: record
    xs: xstate_t;
    fid: fid_t;
    status: status_t;
  end;

  b0_t: record
    count: 0..NFRAMES;
    newest: fid_t;
  end;

  b1_t: record
    ack: fid_t;          -- token of the kept acknowledgment
  end;

  -- Flags in flops
  flag_t: record
    busy: boolean;
    active: boolean;
    ended: boolean;
    request: boolean;
    finish: boolean;
    txd_seen: boolean;
    report_seen: boolean;
    local_done: boolean;
    chk: boolean;
    due: boolean;
    rec_pend: boolean;
    acc_pend: boolean;
    out_pend: boolean;
    averaged: boolean;
    txc: claim_t;
    rxc: claim_t;
    txj: boolean;
    rxj: boolean;
  end;

  ev_t: record
    kind: evk_t;
    fid: fid_t;
    fu: fid_t;           -- follow-up carried, 0 for none
  end;

var
  -- Design state
  tbl: word_t;
  row: array [slot_t] of row_t;
  b0: b0_t;
  b1: b1_t;
  fl: array [slot_t] of flag_t;
  used: boolean;
  live: boolean;
  closed: boolean;
  ackv: boolean;
  wb0_v: boolean;        -- burst row 0 write of the last act, landing at the end of this cycle
  wb0: b0_t;
  wb1_n: 0..2;           -- burst row 1 write of the last act, landing after this many cycles
  wb1: b1_t;

  -- Pass in flight and its reads
  pv: boolean;
  pk: pass_t;
  pofs: ofs_t;
  pslot: slot_t;
  pev: ev_t;
  rw: word_t;
  rr: array [slot_t] of row_t;
  rrv: array [slot_t] of boolean;
  rb0: b0_t;
  rb1: b1_t;
  last_sweep: boolean;
  last_retire: boolean;  -- the last pass that acted was a retirement
  nv: boolean;           -- the next pass of the same command
  nk: pass_t;
  nev: ev_t;
  fr_v: boolean;         -- a peer frame waiting for its lane
  fr: ev_t;
  favor_rx: boolean;
  head_v: boolean;
  open_busy: boolean;
  close_busy: boolean;

  -- Join request port, emitter and outcome register
  cand_v: boolean;
  cand_slot: slot_t;
  cand_tx: boolean;
  reqv: boolean;
  reqslot: slot_t;
  reqtx: boolean;
  reqcancel: boolean;
  xlock: boolean;
  xslot: slot_t;
  xfid: fid_t;
  xavg: boolean;
  xsent: boolean;
  rnext: 0..2;
  olock: boolean;
  oslot: slot_t;
  ofid: fid_t;
  ofinish: boolean;
  accq: array [0..1] of slot_t;
  accn: 0..2;
  acc_pop: boolean;
  fq: array [0..1] of slot_t;
  fqn: 0..2;
  fseen: array [slot_t] of boolean;
  fbit: array [slot_t] of boolean;

  -- Inputs
  open_in: boolean;
  close_in: boolean;
  txd_in: record v: boolean; req: boolean; fid: fid_t; end;
  rx_in: record v: boolean; kind: evk_t; fid: fid_t; fu: fid_t; end;
  rsp_in: record v: boolean; slot: slot_t; tx: boolean; fid: fid_t; end;
  accept_in: boolean;
  host_ready: boolean;
  floor_in: record v: boolean; flag: boolean; fid: fid_t; end;

  -- Environment and ghosts
  g_b0: b0_t;            -- burst rows as last decided, for the stale-read check
  g_b1: b1_t;
  ft: array [slot_t] of array [boolean] of record claimed: boolean; fid: fid_t; end;
  sent: fid_t;
  acked: array [fid_t] of boolean;
  reported: array [fid_t] of boolean;
  taken: array [fid_t] of boolean;     -- frame taken by the matcher while the burst was open
  opened: array [fid_t] of boolean;    -- frame that opened its exchange
  rep_taken: array [fid_t] of boolean; -- report of the exchange taken by the matcher
  recs: array [fid_t] of 0..1;
  avgs: array [fid_t] of 0..1;
  locals: array [fid_t] of 0..1;
  unaccepted: 0..2;
  aq: array [0..1] of fid_t;
  aqn: 0..2;
  flags: array [fid_t] of boolean;
  burst_end: boolean;
  credits_back: boolean;
  phase_env: enum { E_IDLE, E_OPENED, E_LIVE, E_CLOSED, E_DONE };

function act_ofs(k: pass_t): ofs_t;
begin
  switch k
  case P_OPEN1, P_OPEN2, P_REQ_ACK, P_DROP: return 2;
  case P_REPORT: return 5;
  case P_LANE: return 4;
  else return 3;
  endswitch;
end;

-- Passes named by a slot read the slot row first and the session row a cycle later
function slot_first(k: pass_t): boolean;
begin
  return k = P_SWEEP | k = P_RETIRE | k = P_CHECK | k = P_RECORD | k = P_OUTCOME;
end;

function xst(k: slot_t): xstate_t;
begin
  if fl[k].busy & fl[k].active then return row[k].xs; endif;
  return XS_FREE;
end;

function live_lane(r: row_t): boolean;
begin
  return r.xs = XS_WAIT | r.xs = XS_REPORT;
end;

function same_row(a: row_t; b: row_t): boolean;
begin
  if a.xs != b.xs then return false; endif;
  if a.xs = XS_FREE then return true; endif;
  if a.fid != b.fid then return false; endif;
  if a.xs = XS_END then return a.status = b.status; endif;
  return true;
end;

function same_word(a: word_t; b: word_t): boolean;
begin
  if a.xv != b.xv | a.rv0 != b.rv0 | a.rv1 != b.rv1 | a.bv != b.bv then return false; endif;
  if a.rv0 then if a.rslot0 != b.rslot0 then return false; endif; endif;
  if a.rv1 then if a.rslot1 != b.rslot1 then return false; endif; endif;
  return true;
end;

procedure clear_flags(var f: flag_t);
begin
  f.busy := false;
  f.active := false;
  f.ended := false;
  f.request := false;
  f.finish := false;
  f.txd_seen := false;
  f.report_seen := false;
  f.local_done := false;
  f.chk := false;
  f.due := false;
  f.rec_pend := false;
  f.acc_pend := false;
  f.out_pend := false;
  f.averaged := false;
  f.txc := CL_NONE;
  f.rxc := CL_NONE;
  f.txj := false;
  f.rxj := false;
end;

procedure clear_row(var r: row_t);
begin
  r.xs := XS_FREE;
  undefine r.fid;
  undefine r.status;
end;

function cancel_claim(c: claim_t): claim_t;
begin
  if c = CL_REQ then return CL_NONE; endif;
  if c = CL_OUT then return CL_CANCEL; endif;
  return c;
end;

procedure clear_word(var w: word_t);
begin
  w.xv := false;
  w.rv0 := false; undefine w.rslot0;
  w.rv1 := false; undefine w.rslot1;
  w.bv := false;
end;

procedure drop_ref(var w: word_t; k: slot_t);
begin
  if w.rv0 then
    if w.rslot0 = k then
      w.rv0 := w.rv1;
      if w.rv1 then w.rslot0 := w.rslot1; else undefine w.rslot0; endif;
      w.rv1 := false;
      undefine w.rslot1;
      return;
    endif;
  endif;
  if w.rv1 then
    if w.rslot1 = k then w.rv1 := false; undefine w.rslot1; endif;
  endif;
end;

-- The lane that no open exchange of the word uses, the primary when none is open
function free_lane(w: word_t): slot_t;
begin
  if w.rv0 then return 1 - w.rslot0; endif;
  return 0;
end;

-- A lane qualifies when it holds no open exchange and its exchange-present flag is clear
function lane_ok(w: word_t; k: slot_t): boolean;
begin
  if fl[k].active then return false; endif;
  if w.rv0 then if w.rslot0 = k then return false; endif; endif;
  if w.rv1 then if w.rslot1 = k then return false; endif; endif;
  return true;
end;

function any_lane_ok(w: word_t): boolean;
begin
  return lane_ok(w, 0) | lane_ok(w, 1);
end;

-- Lane of the lane pass
function pick_lane(w: word_t): slot_t;
begin
  if LANE_BY_TABLE then return free_lane(w); endif;
  if lane_ok(w, 0) then return 0; endif;
  return 1;
end;

-- The lane pass may issue
function lane_ready(w: word_t): boolean;
begin
  if LANE_BY_TABLE then return !fl[free_lane(w)].active; endif;
  return any_lane_ok(w);
end;

-- End an exchange in stage 2: record pending, claims cancelled, reference dropped
procedure end_slot(k: slot_t; st: status_t; f: fid_t; var w: word_t);
begin
  if st = ST_NO_REPORT then
    assert !rep_taken[f] | fl[k].report_seen "report taken but never matched to its exchange";
    assert !fl[k].report_seen "exchange with its follow-up ended NO_REPORT";
  endif;
  row[k].xs := XS_END;
  row[k].fid := f;
  row[k].status := st;
  fl[k].ended := true;
  fl[k].rec_pend := true;
  fl[k].txc := cancel_claim(fl[k].txc);
  fl[k].rxc := cancel_claim(fl[k].rxc);
  fl[k].due := false;
  drop_ref(w, k);
end;

-- Stage 2 of one pass, from its reads and the flags as they stand
procedure act(var next_v: boolean; var next_k: pass_t; var wait_lane: boolean);
var
  w: word_t;
  k: slot_t;
  lane: slot_t;
  hit: boolean;
  accept: boolean;
  nb0: b0_t;
  nb1: b1_t;
  wr0: boolean;
  wr1: boolean;
  partner: slot_t;
begin
  next_v := false;
  undefine next_k;
  wait_lane := false;
  wr0 := false;
  wr1 := false;
  nb0 := g_b0;
  nb1 := g_b1;

  -- Every row a pass read must hold the last decided value
  assert same_word(rw, tbl) "stale session row read";
  for i: slot_t do
    if rrv[i] then assert same_row(rr[i], row[i]) "stale slot row read"; endif;
  endfor;
  if pk = P_REPORT | pk = P_LANE | pk = P_CLOSE | slot_first(pk) then
    assert rb0.count = g_b0.count & rb0.newest = g_b0.newest "stale burst row 0 read";
  endif;
  if pk = P_REPORT | pk = P_LANE | slot_first(pk) then
    if ackv then assert rb1.ack = g_b1.ack "stale burst row 1 read"; endif;
  endif;

  w := rw;
  switch pk
  case P_OPEN1:
    assert !w.xv & !w.bv "second burst of one session";
    row[0].xs := XS_WAIT;
    row[0].fid := 0;
    undefine row[0].status;
    fl[0].active := true;
    fl[0].request := true;
    used := true;
    live := false;
    closed := false;
    ackv := false;
    nb0.count := 0;
    nb0.newest := 0;
    wr0 := true;
    nb1.ack := 0;
    wr1 := true;
    fl[0].busy := true;
    fl[1].busy := true;
    w.xv := true;
    w.bv := true;
    next_v := true;
    next_k := P_OPEN2;
  case P_OPEN2:
    clear_row(row[1]);
  case P_REQ_ACK:
    if w.xv & rrv[0] then
      if rr[0].xs = XS_WAIT & rr[0].fid = 0 & fl[0].busy & fl[0].active & !fl[0].txd_seen then
        fl[0].txd_seen := true;
        clear_row(row[0]);
        fl[0].active := false;
        fl[0].request := false;
        live := true;
        w.xv := false;
        fl[0].chk := true;
      endif;
    endif;
  case P_REPORT:
    -- Both candidates, acting on the one whose token matches
    hit := false;
    lane := 0;
    for i: slot_t do
      if rrv[i] & !hit then
        if pev.kind = E_ACK then
          if rr[i].xs = XS_WAIT & rr[i].fid = pev.fid & !fl[i].txd_seen then hit := true; lane := i; endif;
        elsif pev.fu != 0 then
          if live_lane(rr[i]) & rr[i].fid = pev.fu & !fl[i].report_seen then hit := true; lane := i; endif;
        endif;
      endif;
    endfor;
    if hit & rw.rv0 & rw.rv1 then
      if lane = rw.rslot1 then
        if pev.kind = E_ACK then
          cover "an acknowledgment joins the newer of two exchanges" true;
        else
          cover "a follow-up completes the newer of two exchanges" true;
        endif;
      endif;
    endif;
    if pev.kind = E_ACK then
      if hit then
        fl[lane].txd_seen := true;
        fl[lane].txc := CL_REQ;
        fl[lane].due := false;
      elsif w.bv & live & (!closed | END_WAITS_FRAME & fr_v) &
            (rb0.count = 0 | pev.fid > rb0.newest) then
        -- an acknowledgment that overtook its frame waits in the burst
        ackv := true;
        nb1.ack := pev.fid;
        wr1 := true;
      endif;
    else
      if hit then
        fl[lane].report_seen := true;
        if rr[lane].xs = XS_REPORT then
          end_slot(lane, ST_COMPLETE, rr[lane].fid, w);
        else
          cover "a follow-up arrives before its exchange's joins" true;
          fl[lane].due := false;
        endif;
      endif;
      if pev.kind = E_FRAME then
        accept := w.bv & live & !closed & rb0.count < NFRAMES &
                  !(rb0.count != 0 & pev.fid = rb0.newest);
        if accept then
          taken[pev.fid] := true;
          next_v := true;
          next_k := P_LANE;
          if w.rv0 & w.rv1 then
            if DROP_FOLLOWED | !fl[w.rslot0].report_seen then next_k := P_DROP; endif;
          endif;
        endif;
      endif;
    endif;
  case P_DROP:
    cover "a drop pass ends the older exchange" w.rv0;
    if w.rv0 & rrv[0] then
      k := w.rslot0;
      end_slot(k, ST_NO_REPORT, row[k].fid, w);
      if !fl[k].local_done then fl[k].out_pend := true; endif;
    endif;
    next_v := true;
    next_k := P_LANE;
  case P_LANE:
    lane := pslot;
    accept := w.bv & live;
    if LANE_RECHECK then accept := accept & !closed; endif;
    if accept then
      assert !fl[0].finish "exchange opened in a finished burst";
      assert rrv[lane] & (rr[lane].xs = XS_FREE) "frame takes a lane with an exchange";
      assert lane = 0 | !lane_ok(w, 0) "frame passes over a free primary";
      cover "a frame takes the secondary while the primary holds an ended exchange"
        lane = 1 & !w.rv0 & fl[0].active & fl[0].ended;
      row[lane].xs := XS_WAIT;
      row[lane].fid := pev.fid;
      undefine row[lane].status;
      fl[lane].active := true;
      fl[lane].ended := false;
      fl[lane].txd_seen := false;
      fl[lane].report_seen := false;
      fl[lane].local_done := false;
      fl[lane].due := false;
      fl[lane].txj := false;
      fl[lane].rxj := false;
      fl[lane].rxc := CL_REQ;
      fl[lane].txc := CL_NONE;
      if ackv then
        if rb1.ack = pev.fid then
          fl[lane].txd_seen := true;
          fl[lane].txc := CL_REQ;
        endif;
        if rb1.ack <= pev.fid then ackv := false; endif;
      endif;
      if w.rv0 then w.rv1 := true; w.rslot1 := lane; else w.rv0 := true; w.rslot0 := lane; endif;
      opened[pev.fid] := true;
      nb0.count := rb0.count + 1;
      nb0.newest := pev.fid;
      wr0 := true;
    endif;
  case P_CLOSE:
    cover "the close is taken while a frame waits for its lane" fr_v;
    if w.bv & fl[0].busy then
      closed := true;
      fl[0].chk := true;
    endif;
  case P_CHECK:
    k := pslot;
    partner := 1 - k;
    if fl[k].busy & rrv[k] then
      if rr[k].xs = XS_WAIT & fl[k].active & fl[k].txj & fl[k].rxj &
         fl[k].txc = CL_NONE & fl[k].rxc = CL_NONE then
        if fl[k].report_seen then
          cover "an exchange with its follow-up ends COMPLETE while a frame waits" fr_v;
          end_slot(k, ST_COMPLETE, rr[k].fid, w);
          if !fl[k].local_done then fl[k].out_pend := true; endif;
        else
          row[k].xs := XS_REPORT;
          fl[k].local_done := true;
          fl[k].out_pend := true;
          fl[k].due := false;
        endif;
      elsif k = 0 & closed & !fl[0].finish & !fl[0].active & !fl[1].active &
            !(END_WAITS_FRAME & fr_v) then
        row[0].xs := XS_END;
        row[0].fid := 0;
        row[0].status := ST_COMPLETE;
        fl[0].active := true;
        fl[0].ended := true;
        fl[0].finish := true;
        fl[0].out_pend := true;
        w.bv := false;
      endif;
    endif;
  case P_SWEEP:
    k := pslot;
    if fl[k].busy & rrv[k] & fl[k].due then
      if rr[k].xs = XS_REPORT & fl[k].active then
        cover "a sweep check ends an exchange NO_REPORT" true;
        end_slot(k, ST_NO_REPORT, rr[k].fid, w);
      elsif rr[k].xs = XS_WAIT & fl[k].active & !fl[k].request then
        cover "an exchange with its follow-up ends TIMEOUT while a frame waits" fr_v & fl[k].report_seen;
        end_slot(k, ST_TIMEOUT, rr[k].fid, w);
        if !fl[k].local_done then fl[k].out_pend := true; endif;
      endif;
      fl[k].due := false;
    endif;
  case P_RETIRE:
    k := pslot;
    cover "both lanes retire in consecutive passes" last_retire & !fl[k].finish;
    assert fl[k].busy & fl[k].ended & !fl[k].rec_pend & !fl[k].acc_pend & !fl[k].out_pend
      "retirement of a slot still in use";
    if fl[k].finish then
      assert !credits_back "credits returned twice";
      credits_back := true;
      clear_flags(fl[0]);
      clear_flags(fl[1]);
      clear_row(row[0]);
      clear_row(row[1]);
      used := false;
      live := false;
      closed := false;
      ackv := false;
    else
      clear_row(row[k]);
      fl[k].active := false;
      fl[k].ended := false;
      fl[k].averaged := false;
      fl[k].txj := false;
      fl[k].rxj := false;
      fl[0].chk := true;
    endif;
  case P_RECORD:
    k := pslot;
    assert !xlock "record pass while the emitter is busy";
    xlock := true;
    xslot := k;
    xfid := rr[k].fid;
    xavg := !fl[k].averaged;
    xsent := false;
    rnext := 0;
  case P_OUTCOME:
    k := pslot;
    olock := true;
    oslot := k;
    ofinish := fl[k].finish;
    if fl[k].finish then ofid := 0; else ofid := rr[k].fid; endif;
  endswitch;

  -- The slot row and the session row land now, burst rows 0 and 1 one and two cycles later
  tbl := w;
  if wr0 then
    g_b0 := nb0;
    wb0_v := true;
    wb0 := nb0;
  endif;
  if wr1 then
    g_b1 := nb1;
    wb1_n := 2;
    wb1 := nb1;
  endif;

  -- A frame that finds no lane waits in the frame register
  if next_v then
    if next_k = P_LANE then
      wait_lane := !lane_ready(w);
      if wait_lane then
        assert !any_lane_ok(w) "frame waits while a lane qualifies";
        cover "a frame waits behind an older exchange with its follow-up"
          w.rv0 & w.rv1 & fl[w.rslot0].report_seen;
        cover "a frame waits while both lanes hold ended exchanges"
          !w.rv0 & fl[0].ended & fl[1].ended;
      endif;
    endif;
  endif;
end;

-- Reads of a pass at its offset, from the rows as they stood before this edge
procedure pass_reads(p_tbl: word_t; p_row: array [slot_t] of row_t; p_b0: b0_t; p_b1: b1_t);
var lane: slot_t;
begin
  if slot_first(pk) then
    if pofs = 0 then rr[pslot] := p_row[pslot]; rrv[pslot] := true; endif;
    if pofs = 1 then rw := p_tbl; rb0 := p_b0; endif;
    if pofs = 2 then rb1 := p_b1; endif;
    return;
  endif;
  if pofs = 0 then rw := p_tbl; endif;
  switch pk
  case P_REQ_ACK:
    if pofs = 1 & rw.xv then rr[0] := p_row[0]; rrv[0] := true; endif;
  case P_REPORT:
    if pofs = 1 & rw.rv0 then rr[rw.rslot0] := p_row[rw.rslot0]; rrv[rw.rslot0] := true; endif;
    if pofs = 2 & rw.rv1 & !ONE_CANDIDATE then
      rr[rw.rslot1] := p_row[rw.rslot1];
      rrv[rw.rslot1] := true;
    endif;
    if pofs = 3 then rb0 := p_b0; endif;
    if pofs = 4 then rb1 := p_b1; endif;
  case P_DROP:
    if pofs = 1 & rw.rv0 then rr[rw.rslot0] := p_row[rw.rslot0]; rrv[rw.rslot0] := true; endif;
  case P_LANE:
    if pofs = 1 then
      lane := pick_lane(rw);
      pslot := lane;
      rr[lane] := p_row[lane];
      rrv[lane] := true;
    endif;
    if pofs = 2 then rb0 := p_b0; endif;
    if pofs = 3 then rb1 := p_b1; endif;
  case P_CLOSE:
    if pofs = 1 then rr[0] := p_row[0]; rrv[0] := true; endif;
    if pofs = 2 then rb0 := p_b0; endif;
  else
  endswitch;
end;

procedure end_pass();
begin
  pv := false;
  undefine pk;
  pofs := 0;
  undefine pslot;
  undefine pev;
  clear_word(rw);
  for i: slot_t do rrv[i] := false; undefine rr[i]; endfor;
  undefine rb0;
  undefine rb1;
end;

-- One clock edge
procedure cycle();
var
  p_fl: array [slot_t] of flag_t;
  p_row: array [slot_t] of row_t;
  p_tbl: word_t;
  p_b0: b0_t;
  p_b1: b1_t;
  p_xlock: boolean;
  p_olock: boolean;
  p_fseen: array [slot_t] of boolean;
  p_fbit: array [slot_t] of boolean;
  acted: boolean;
  next_v: boolean;
  next_k: pass_t;
  wait_lane: boolean;
  sev: ev_t;
  can_issue: boolean;
  issue: boolean;
  ik: pass_t;
  islot: slot_t;
  iev: ev_t;
  found: boolean;
  take_rx: boolean;
  take_txd: boolean;
  take_lane: boolean;
  k: slot_t;
  f: fid_t;
  pickv: boolean;
  tx_hit: boolean;
  rx_hit: boolean;
  tx_join: boolean;
  rx_join: boolean;
  sent_tx: boolean;
  sent_rx: boolean;
  locked_tx: boolean;
  locked_rx: boolean;
  any_open: boolean;
  cand_new: slot_t;
  tx_open: array [slot_t] of boolean;
  rx_open: array [slot_t] of boolean;
begin
  p_fl := fl;
  p_row := row;
  p_tbl := tbl;
  p_b0 := b0;
  p_b1 := b1;
  p_xlock := xlock;
  p_olock := olock;
  p_fseen := fseen;
  p_fbit := fbit;
  acted := false;
  next_v := false;
  wait_lane := false;

  -- Pass in flight: its reads, then stage 2 at its act offset
  if pv then
    pofs := pofs + 1;
    pass_reads(p_tbl, p_row, p_b0, p_b1);
  endif;

  -- Burst row writes of earlier acts land at the end of this cycle
  if wb0_v then
    b0 := wb0;
    wb0_v := false;
  endif;
  if wb1_n = 1 then b1 := wb1; endif;
  if wb1_n != 0 then wb1_n := wb1_n - 1; endif;

  if pv then
    if pofs = act_ofs(pk) then
      act(next_v, next_k, wait_lane);
      last_retire := pk = P_RETIRE;
      acted := true;
      sev := pev;
      if pk = P_OPEN2 then
        open_busy := false;
        head_v := false;
      endif;
      if pk = P_CLOSE then
        close_busy := false;
        close_in := false;
      endif;
      end_pass();
      if next_v & wait_lane then
        fr_v := true;
        fr := sev;
      elsif next_v then
        nv := true;
        nk := next_k;
        nev := sev;
      endif;
    endif;
  endif;

  -- Join request port: the candidate registered a cycle ago is taken if its claim still waits
  pickv := false;
  if !reqv & cand_v then
    k := cand_slot;
    if cand_tx then
      pickv := p_fl[k].txc = CL_REQ | p_fl[k].txc = CL_CANCEL;
    else
      pickv := p_fl[k].rxc = CL_REQ | p_fl[k].rxc = CL_CANCEL;
    endif;
  endif;
  if pickv then
    k := cand_slot;
    if cand_tx & p_fl[k].txc = CL_REQ then fl[k].txc := CL_OUT; endif;
    if !cand_tx & p_fl[k].rxc = CL_REQ then fl[k].rxc := CL_OUT; endif;
  endif;
  if reqv then
    k := reqslot;
    if reqcancel then
      ft[k][reqtx].claimed := false;
      undefine ft[k][reqtx].fid;
      if reqtx then fl[k].txc := CL_NONE; else fl[k].rxc := CL_NONE; endif;
    else
      assert !ft[k][reqtx].claimed "claim ahead of the cancel of the last one";
      ft[k][reqtx].claimed := true;
      ft[k][reqtx].fid := p_row[k].fid;
    endif;
  endif;

  -- Join answers
  if rsp_in.v then
    k := rsp_in.slot;
    locked_tx := (reqv & reqtx & reqslot = k) | (pickv & cand_tx & cand_slot = k);
    locked_rx := (reqv & !reqtx & reqslot = k) | (pickv & !cand_tx & cand_slot = k);
    sent_tx := !(reqv & reqtx & reqslot = k & !reqcancel);
    sent_rx := !(reqv & !reqtx & reqslot = k & !reqcancel);
    tx_hit := rsp_in.tx & sent_tx & (p_fl[k].txc = CL_OUT | p_fl[k].txc = CL_CANCEL);
    rx_hit := !rsp_in.tx & sent_rx & (p_fl[k].rxc = CL_OUT | p_fl[k].rxc = CL_CANCEL);
    tx_join := tx_hit & p_fl[k].txc = CL_OUT & !p_fl[k].ended;
    rx_join := !tx_hit & rx_hit & p_fl[k].rxc = CL_OUT & !p_fl[k].ended;
    if tx_hit then
      if p_fl[k].txc = CL_OUT | !locked_tx then fl[k].txc := CL_NONE; endif;
    elsif rx_hit then
      if p_fl[k].rxc = CL_OUT | !locked_rx then fl[k].rxc := CL_NONE; endif;
    endif;
    if tx_join then
      assert rsp_in.fid = p_row[k].fid "t3 of another exchange";
      fl[k].txj := true;
      fl[k].chk := true;
    endif;
    if rx_join then
      assert rsp_in.fid = p_row[k].fid "t2 of another exchange";
      fl[k].rxj := true;
      fl[k].chk := true;
    endif;
  endif;
  if rsp_in.v then
    rsp_in.v := false; undefine rsp_in.slot; undefine rsp_in.tx; undefine rsp_in.fid;
  endif;

  -- Floor answer for the oldest averaged slot
  if floor_in.v then
    assert fqn > 0 "floor answer with no transfer waiting";
    k := fq[0];
    assert p_fl[k].busy & p_fl[k].averaged & p_row[k].fid = floor_in.fid "floor answer kept with another exchange";
    assert !p_fseen[k] "second floor answer for one slot";
    fseen[k] := true;
    fbit[k] := floor_in.flag;
    if fqn = 2 then fq[0] := fq[1]; else undefine fq[0]; endif;
    undefine fq[1];
    fqn := fqn - 1;
    floor_in.v := false;
    undefine floor_in.flag;
    undefine floor_in.fid;
  endif;

  -- Emitter: reads the data words, then presents the averaging transfer or the record
  if xlock & rnext = 2 & !xsent then
    k := xslot;
    f := xfid;
    if xavg then
      assert avgs[f] = 0 "second averaging transfer";
      assert recs[f] = 0 "averaging after the record";
      avgs[f] := 1;
      fl[k].averaged := true;
      fq[fqn] := k;
      fqn := fqn + 1;
      aq[aqn] := f;
      aqn := aqn + 1;
      xsent := true;
    elsif host_ready then
      assert recs[f] = 0 "second record for one exchange";
      assert avgs[f] = 1 "record before its averaging transfer";
      assert p_fseen[k] "record before its floor answer";
      assert p_fbit[k] = flags[f] "record with another exchange's floor flag";
      recs[f] := 1;
      fl[k].rec_pend := false;
      fl[k].acc_pend := true;
      fseen[k] := false;
      undefine fbit[k];
      accq[accn] := k;
      accn := accn + 1;
      unaccepted := unaccepted + 1;
      xsent := true;
    endif;
  elsif xlock & xsent then
    xlock := false;
    xsent := false;
    undefine xslot;
    undefine xfid;
    undefine xavg;
    rnext := 0;
  elsif xlock then
    rnext := rnext + 1;
  endif;

  -- The host's acceptance reaches the oldest record a cycle after its pulse
  if acc_pop then
    k := accq[0];
    fl[k].acc_pend := false;
    if accn = 2 then accq[0] := accq[1]; else undefine accq[0]; endif;
    undefine accq[1];
    accn := accn - 1;
    acc_pop := false;
  endif;
  if accept_in then
    acc_pop := true;
    accept_in := false;
  endif;

  -- Outcome register, always taken
  if p_olock then
    k := oslot;
    assert p_fl[k].busy & p_fl[k].out_pend "outcome of a slot with none to give";
    if ofinish then
      assert !burst_end "second burst end";
      for g: fid_t do
        assert g = 0 | !(opened[g] | FRAME_ORDER & taken[g]) | (recs[g] = 1 & avgs[g] = 1)
          "burst end before an exchange ended";
      endfor;
      if FRAME_ORDER | !LANE_RECHECK then
        assert !fr_v "burst end while a frame waits for its lane";
      endif;
      assert unaccepted = 0 & !accept_in & !acc_pop "burst end before a record was accepted";
      burst_end := true;
    else
      assert locals[ofid] = 0 "second local outcome";
      locals[ofid] := 1;
    endif;
    fl[k].out_pend := false;
    olock := false;
    undefine oslot;
    undefine ofid;
    undefine ofinish;
  endif;

  -- Stage 0: the next pass of a command first, then the commands in their order
  can_issue := !pv & (!acted | EARLY_ISSUE);
  issue := false;
  ik := P_CHECK;
  islot := 0;
  undefine iev;
  if can_issue then
    if nv then
      issue := true;
      ik := nk;
      iev := nev;
      nv := false;
      undefine nk;
      undefine nev;
    else
      found := false;
      if !last_sweep then
        for i: slot_t do
          if !found & fl[i].busy & fl[i].due then found := true; islot := i; ik := P_SWEEP; endif;
        endfor;
      endif;
      if !found & head_v & !open_busy then
        found := true; ik := P_OPEN1; open_busy := true;
      endif;
      if !found & close_in & !close_busy & !head_v & !open_in & !(CLOSE_WAITS_FRAME & fr_v) then
        found := true; ik := P_CLOSE; close_busy := true;
      endif;
      for i: slot_t do
        if !found & fl[i].busy & fl[i].ended & !fl[i].rec_pend & !fl[i].acc_pend &
           !fl[i].out_pend & fl[i].txc = CL_NONE & fl[i].rxc = CL_NONE &
           !(xlock & xslot = i) & !(olock & oslot = i) then
          found := true; islot := i; ik := P_RETIRE;
        endif;
      endfor;
      for i: slot_t do
        if !found & fl[i].chk then found := true; islot := i; ik := P_CHECK; endif;
      endfor;
      if !xlock then
        for i: slot_t do
          if !found & fl[i].busy & fl[i].ended & fl[i].rec_pend & (!fl[i].averaged | fseen[i]) then
            found := true; islot := i; ik := P_RECORD;
          endif;
        endfor;
      endif;
      if !olock then
        for i: slot_t do
          if !found & fl[i].busy & fl[i].out_pend then found := true; islot := i; ik := P_OUTCOME; endif;
        endfor;
      endif;
      if found then
        issue := true;
        if ik = P_CHECK then fl[islot].chk := false; endif;
      else
        -- The waiting frame's lane pass takes the place of an RX event
        take_lane := fr_v & lane_ready(tbl);
        take_rx := (take_lane | !fr_v & rx_in.v) & (!txd_in.v | favor_rx | fr_v & !TXD_WHILE_WAIT);
        take_txd := txd_in.v & !take_rx & (!fr_v | TXD_WHILE_WAIT);
        if fr_v & any_lane_ok(tbl) then
          assert take_rx | take_txd "frame waits while a lane qualifies";
        endif;
        if take_rx & fr_v then
          cover "a waiting frame takes its lane" true;
          cover "a waiting frame takes the secondary" pick_lane(tbl) = 1;
          issue := true; ik := P_LANE; iev := fr;
          fr_v := false;
          undefine fr;
          favor_rx := false;
        elsif take_rx then
          issue := true; ik := P_REPORT;
          iev.kind := rx_in.kind; iev.fid := rx_in.fid; iev.fu := rx_in.fu;
          if rx_in.fu != 0 then rep_taken[rx_in.fu] := true; endif;
          rx_in.v := false; undefine rx_in.kind; undefine rx_in.fid; undefine rx_in.fu;
          favor_rx := false;
        elsif take_txd then
          issue := true;
          if txd_in.req then ik := P_REQ_ACK; else ik := P_REPORT; endif;
          iev.kind := E_ACK; iev.fid := txd_in.fid; iev.fu := 0;
          txd_in.v := false; undefine txd_in.req; undefine txd_in.fid;
          favor_rx := true;
        endif;
      endif;
    endif;
  endif;
  if issue then
    last_sweep := ik = P_SWEEP;
    pv := true;
    pk := ik;
    pofs := 0;
    pslot := islot;
    pev := iev;
    pass_reads(p_tbl, p_row, p_b0, p_b1);
  endif;

  -- Join request port: lock the taken candidate, register the next one
  if reqv then
    reqv := false;
    undefine reqslot; undefine reqtx; undefine reqcancel;
  elsif pickv then
    reqv := true;
    reqslot := cand_slot;
    reqtx := cand_tx;
    if cand_tx then reqcancel := p_fl[cand_slot].txc = CL_CANCEL;
    else reqcancel := p_fl[cand_slot].rxc = CL_CANCEL; endif;
  endif;
  any_open := false;
  cand_new := 0;
  for i: slot_t do
    tx_open[i] := p_fl[i].txc = CL_REQ | p_fl[i].txc = CL_CANCEL;
    rx_open[i] := p_fl[i].rxc = CL_REQ | p_fl[i].rxc = CL_CANCEL;
    if !any_open & (tx_open[i] | rx_open[i]) then any_open := true; cand_new := i; endif;
  endfor;
  cand_v := any_open;
  if any_open then
    cand_slot := cand_new;
    cand_tx := tx_open[cand_new];
  else
    undefine cand_slot;
    undefine cand_tx;
  endif;

  -- Open head
  if open_in then
    head_v := true;
    open_in := false;
  endif;
end;

rule "clock"
  true
==>
begin
  cycle();
end;

-- The host holds a presented record as long as it likes, and accepts records in order
rule "host holds the record"
  host_ready & xlock & rnext = 2 & !xsent & !xavg
==>
begin
  host_ready := false;
end;

rule "host ready"
  !host_ready
==>
begin
  host_ready := true;
end;

rule "host accepts"
  unaccepted > 0 & !accept_in & !acc_pop
==>
begin
  unaccepted := unaccepted - 1;
  accept_in := true;
end;

-- The scheduler opens the burst, the MAC acknowledges the request
rule "open burst"
  phase_env = E_IDLE & !open_in
==>
begin
  open_in := true;
  phase_env := E_OPENED;
end;

rule "request acknowledged"
  phase_env = E_OPENED & !open_in & !head_v & !txd_in.v
==>
begin
  txd_in.v := true;
  txd_in.req := true;
  txd_in.fid := 0;
  phase_env := E_LIVE;
end;

-- The peer sends its next frame, with or without the last follow-up
ruleset withfu: boolean do
  rule "peer frame"
    (phase_env = E_LIVE & live | phase_env = E_CLOSED) & sent < NFRAMES & !rx_in.v
  ==>
  begin
    sent := sent + 1;
    rx_in.v := true;
    rx_in.kind := E_FRAME;
    rx_in.fid := sent;
    if withfu & sent > 1 then
      rx_in.fu := sent - 1;
      reported[sent - 1] := true;
    else
      rx_in.fu := 0;
    endif;
  end;
end;

-- Our acknowledgment of a frame, reported in either order with the frame
ruleset f: 1..NFRAMES do
  rule "acknowledgment sent"
    (phase_env = E_LIVE | phase_env = E_CLOSED) & (f <= sent | (ACK_FIRST & f = sent + 1)) &
    !acked[f] & !txd_in.v & forall g: fid_t do (g = 0 | g >= f | acked[g]) endforall
  ==>
  begin
    acked[f] := true;
    txd_in.v := true;
    txd_in.req := false;
    txd_in.fid := f;
  end;
end;

-- The scheduler closes the burst by its duration, or once every frame has its local outcome
rule "close"
  phase_env = E_LIVE & live & !close_in &
  (EARLY_CLOSE | sent = NFRAMES & forall f: fid_t do f = 0 | locals[f] = 1 | recs[f] = 1 endforall)
==>
begin
  close_in := true;
  phase_env := E_CLOSED;
end;

-- The report of the newest frame comes after the close, or never
rule "last report"
  phase_env = E_CLOSED & !close_in & !rx_in.v & sent > 0 & !reported[sent]
==>
begin
  rx_in.v := true;
  rx_in.kind := E_REPORT;
  rx_in.fid := 0;
  rx_in.fu := sent;
  reported[sent] := true;
end;

-- The report timeout of a waiting exchange runs out
ruleset k: slot_t do
  rule "report timeout"
    TIMEOUTS & fl[k].busy & fl[k].active & row[k].xs = XS_REPORT & !fl[k].due
  ==>
  begin
    fl[k].due := true;
  end;
end;

-- The exchange timeout of an exchange that waits for its joins runs out
ruleset k: slot_t do
  rule "exchange timeout"
    TIMEOUTS & WAIT_TIMEOUTS & fl[k].busy & fl[k].active & row[k].xs = XS_WAIT &
    !fl[k].request & (fl[k].report_seen | ANY_WAIT_TIMEOUT) & (fr_v | WAIT_TIMEOUT_ANYTIME) &
    !fl[k].due
  ==>
  begin
    fl[k].due := true;
  end;
end;

-- The frame table answers a claim
ruleset k: slot_t; t: boolean do
  rule "answer"
    ft[k][t].claimed & !rsp_in.v
  ==>
  begin
    rsp_in.v := true;
    rsp_in.slot := k;
    rsp_in.tx := t;
    rsp_in.fid := ft[k][t].fid;
    ft[k][t].claimed := false;
    undefine ft[k][t].fid;
  end;
end;

-- The averaging unit answers its transfers in order, after any delay
ruleset flag: boolean do
  rule "floor answer"
    aqn > 0 & !floor_in.v
  ==>
  begin
    floor_in.v := true;
    floor_in.flag := flag;
    floor_in.fid := aq[0];
    flags[aq[0]] := flag;
    if aqn = 2 then aq[0] := aq[1]; else undefine aq[0]; endif;
    undefine aq[1];
    aqn := aqn - 1;
  end;
end;

rule "finished"
  burst_end & credits_back & phase_env != E_DONE
==>
begin
  for f: fid_t do
    if f != 0 & (opened[f] | FRAME_ORDER & taken[f]) then
      assert recs[f] = 1 & avgs[f] = 1 & locals[f] = 1 "frame without its record, average or outcome";
    endif;
  endfor;
  phase_env := E_DONE;
end;

rule "restart"
  phase_env = E_DONE & !rx_in.v & !txd_in.v & !pv & !nv & !fr_v & !xlock & !olock & !reqv &
  !head_v & !open_busy & !rsp_in.v & unaccepted = 0 & !accept_in & !acc_pop & aqn = 0 &
  fqn = 0 & !floor_in.v & wb1_n = 0 & !wb0_v
==>
begin
  phase_env := E_IDLE;
  sent := 0;
  burst_end := false;
  credits_back := false;
  clear_word(tbl);
  cand_v := false; undefine cand_slot; undefine cand_tx;
  last_sweep := false;
  last_retire := false;
  favor_rx := false;
  for f: fid_t do
    acked[f] := (f = 0);
    reported[f] := (f = 0);
    taken[f] := false;
    opened[f] := false;
    rep_taken[f] := false;
    recs[f] := 0;
    avgs[f] := 0;
    locals[f] := 0;
    flags[f] := false;
  endfor;
end;

startstate
begin
  clear_word(tbl);
  for i: slot_t do
    clear_row(row[i]);
    clear_flags(fl[i]);
    for t: boolean do
      ft[i][t].claimed := false;
      undefine ft[i][t].fid;
    endfor;
    fseen[i] := false;
    undefine fbit[i];
  endfor;
  b0.count := 0; b0.newest := 0;
  b1.ack := 0;
  g_b0 := b0;
  g_b1 := b1;
  used := false; live := false; closed := false; ackv := false;
  wb0_v := false; undefine wb0;
  wb1_n := 0; undefine wb1;
  pv := false; undefine pk; pofs := 0; undefine pslot; undefine pev;
  clear_word(rw);
  for i: slot_t do rrv[i] := false; undefine rr[i]; endfor;
  undefine rb0; undefine rb1;
  last_sweep := false;
  last_retire := false;
  nv := false; undefine nk; undefine nev;
  fr_v := false; undefine fr;
  favor_rx := false;
  head_v := false; open_busy := false; close_busy := false;
  cand_v := false; undefine cand_slot; undefine cand_tx;
  reqv := false; undefine reqslot; undefine reqtx; undefine reqcancel;
  xlock := false; undefine xslot; undefine xfid; undefine xavg; xsent := false; rnext := 0;
  olock := false; undefine oslot; undefine ofid; undefine ofinish;
  undefine accq; accn := 0; acc_pop := false;
  undefine fq; fqn := 0;
  open_in := false; close_in := false;
  txd_in.v := false; undefine txd_in.req; undefine txd_in.fid;
  rx_in.v := false; undefine rx_in.kind; undefine rx_in.fid; undefine rx_in.fu;
  rsp_in.v := false; undefine rsp_in.slot; undefine rsp_in.tx; undefine rsp_in.fid;
  accept_in := false;
  host_ready := false;
  floor_in.v := false; undefine floor_in.flag; undefine floor_in.fid;
  sent := 0;
  unaccepted := 0;
  undefine aq; aqn := 0;
  for f: fid_t do
    acked[f] := (f = 0);
    reported[f] := (f = 0);
    taken[f] := false;
    opened[f] := false;
    rep_taken[f] := false;
    recs[f] := 0;
    avgs[f] := 0;
    locals[f] := 0;
    flags[f] := false;
  endfor;
  burst_end := false;
  credits_back := false;
  phase_env := E_IDLE;
end;

-- The session row names only open exchanges of the burst, each once
invariant "session row names open lanes"
  (tbl.rv0 -> (xst(tbl.rslot0) = XS_WAIT | xst(tbl.rslot0) = XS_REPORT)) &
  (tbl.rv1 -> (xst(tbl.rslot1) = XS_WAIT | xst(tbl.rslot1) = XS_REPORT)) &
  ((tbl.rv0 & tbl.rv1) -> tbl.rslot0 != tbl.rslot1);

-- Only one pass is in stages 1 and 2
invariant "one pass in flight"
  pv -> pofs <= act_ofs(pk);

-- An exchange whose follow-up has arrived never ends NO_REPORT
invariant "followed exchange never ends NO_REPORT"
  forall k: slot_t do
    (fl[k].busy & fl[k].active & row[k].xs = XS_END & row[k].status = ST_NO_REPORT) ->
      !fl[k].report_seen
  endforall;

-- Scrubwren matcher pipeline, cycle by cycle, responder role

const
  NSESS: 2;            -- sessions
  NSLOT: 2;            -- exchange slots
  QDEPTH: 2;           -- open queue entries, one per slot
  NTOK: 3;             -- tokens 1 and 2, 0 never issued
  NEXCH: 1;            -- exchanges per session in a round
  ABORT_STEPS: 4;      -- stage-2 steps of an abort: exchange, two lanes, burst

  -- Rules of the pipeline under test
  BYPASS: true;        -- stage 2 forwards the table word it writes to stage 1
  CHECK_SET_WINS: true; -- a join answer's check set wins over the check taken that cycle
  JOIN_RESTART_WINS: true; -- a stage-2 restart of the joins wins over an answer's set
  NOACK_RESPONSE: true; -- the peer may respond to a frame that the MAC reports unacknowledged
  LATE_ANSWERS: false; -- the frame table may answer a claim after taking its cancel
  TIMEOUTS: true;      -- a waiting exchange may time out

  -- At most one disturbance a round: an abort, a timeout or a late answer

type
  sess_t: scalarset(NSESS);
  slot_t: 0..NSLOT-1;
  tok_t: 0..NTOK-1;
  xid_t: 0..NEXCH-1;
  att_t: 0..1;
  step_t: 0..ABORT_STEPS-1;
  credit_t: 0..NSLOT;
  qcount_t: 0..QDEPTH;
  read_t: 0..4;

  claim_t: enum { CL_NONE, CL_REQ, CL_OUT, CL_CANCEL };
  xstate_t: enum { XS_FREE, XS_WAIT, XS_RETRY, XS_END };
  status_t: enum { ST_COMPLETE, ST_FAILED, ST_TIMEOUT, ST_ABORTED };
  cmdk_t: enum { C_OPEN, C_ABORT, C_EVAL, C_RX, C_TXD };

  -- Ghost name of one attempt of one exchange
  owner_t: record
    s: sess_t;
    x: xid_t;
    a: att_t;
  end;

  word_t: record
    xv: boolean;
    xslot: slot_t;
  end;

  open_t: record
    s: sess_t;
    gen: boolean;
    tok: tok_t;
    retry: boolean;
    can_retry: boolean;
    gx: xid_t;
    ga: att_t;
  end;

  slot_rec_t: record
    -- slot word, written by stage 2 alone
    s: sess_t;
    gen: boolean;
    xid: xid_t;
    att: att_t;
    tok: tok_t;
    xs: xstate_t;
    can_retry: boolean;
    txd_seen: boolean;
    rx_seen: boolean;
    status: status_t;
    -- flags, each with its own set and clear
    busy: boolean;
    active: boolean;
    ev: boolean;
    expired: boolean;
    rec_pend: boolean;
    out_pend: boolean;
    txc: claim_t;
    rxc: claim_t;
    rx_held: boolean;
    tx_early: boolean;
    rx_early: boolean;
    txj: boolean;
    rxj: boolean;
    -- data words: which attempt wrote t1 (word 0) and t4 (word 1)
    d0v: boolean;
    d0: owner_t;
    d1v: boolean;
    d1: owner_t;
  end;

  cmd_t: record
    kind: cmdk_t;
    s: sess_t;
    slot: slot_t;
    tok: tok_t;
    ack: boolean;
    go: owner_t;          -- ghost: attempt the MAC event belongs to
  end;

  design_t: record
    tbl: array [sess_t] of word_t;
    sl: array [slot_t] of slot_rec_t;
    -- open queue and its head
    q: array [0..QDEPTH-1] of open_t;
    qn: qcount_t;
    loading: boolean;
    ld: open_t;
    head_v: boolean;
    head: open_t;
    open_busy: boolean;
    -- pipeline
    rdata: word_t;
    r1v: boolean;
    r1fresh: boolean;
    r1cmd: cmd_t;
    r1word: word_t;
    r2v: boolean;
    r2step: step_t;
    r2cmd: cmd_t;
    r2word: word_t;
    r2first: slot_t;
    r2free: boolean;
    favor_rx: boolean;
    abort_busy: boolean;
    -- join request port
    cand_v: boolean;
    cand_slot: slot_t;
    cand_tx: boolean;
    reqv: boolean;
    reqslot: slot_t;
    reqtx: boolean;
    reqcancel: boolean;
    -- slot data port
    rsp_second: boolean;
    wq: boolean;
    wqslot: slot_t;
    words_full: boolean;
    words_slot: slot_t;
    -- record and outcome ports
    xlock: boolean;
    xslot: slot_t;
    xsent: boolean;
    rnext: read_t;
    st0v: boolean;
    st0: owner_t;
    st1v: boolean;
    st1: owner_t;
    olock: boolean;
    oslot: slot_t;
  end;

  ev_in_t: record
    v: boolean;
    s: sess_t;
    tok: tok_t;
    ack: boolean;
    go: owner_t;
  end;

  sched_state_t: enum { SC_IDLE, SC_FLIGHT, SC_RETRY, SC_STOP };
  sched_t: record
    st: sched_state_t;
    gen: boolean;
    xid: 0..NEXCH;
    tok: tok_t;
  end;

  mac_t: record
    active: boolean;
    tok: tok_t;
    ack: boolean;
    go: owner_t;
    txd_sent: boolean;
    rx_sent: boolean;
  end;

  ft_t: record
    claimed: boolean;
    late: boolean;
    go: owner_t;
  end;

var
  d: design_t;

  -- Inputs: the open pulse is taken by the next cycle, the others are held until ready
  open_in: record v: boolean; o: open_t; end;
  txd_in: ev_in_t;
  rx_in: ev_in_t;
  abort_in: record v: boolean; s: sess_t; end;
  rsp_in: record v: boolean; slot: slot_t; tx: boolean; go: owner_t; end;
  mark_in: record v: boolean; slot: slot_t; end;

  -- Environment
  ft: array [slot_t] of array [boolean] of ft_t;
  sch: array [sess_t] of sched_t;
  mac: array [sess_t] of mac_t;
  credits: credit_t;
  disturbed: boolean;

  -- Ghosts
  opened: array [sess_t] of array [xid_t] of boolean;
  recs: array [sess_t] of array [xid_t] of 0..1;

function next_tok(t: tok_t): tok_t;
begin
  if t = NTOK-1 then return 1; else return t + 1; endif;
end;

function same(a: owner_t; b: owner_t): boolean;
begin
  return a.s = b.s & a.x = b.x & a.a = b.a;
end;

function owner_of(r: slot_rec_t): owner_t;
var o: owner_t;
begin
  o.s := r.s;
  o.x := r.xid;
  o.a := r.att;
  return o;
end;

-- State as the ports read it: a slot is free until stage 2 writes its exchange
function xst(r: slot_rec_t): xstate_t;
begin
  if r.busy & r.active then return r.xs; endif;
  return XS_FREE;
end;

function cancel_claim(c: claim_t): claim_t;
begin
  if c = CL_REQ then return CL_NONE; endif;
  if c = CL_OUT then return CL_CANCEL; endif;
  return c;
end;

function stamps(r: slot_rec_t): boolean;
begin
  return xst(r) = XS_END & r.status = ST_COMPLETE;
end;

-- End an RX cancel, letting a claim held behind it go next
procedure release_rx(var r: slot_rec_t);
begin
  if r.rx_held then
    r.rxc := CL_REQ;
    r.rx_held := false;
  else
    r.rxc := CL_NONE;
  endif;
end;

procedure clear_word(var w: word_t);
begin
  w.xv := false;
  undefine w.xslot;
end;

procedure free_slot(var r: slot_rec_t);
begin
  undefine r;
  r.busy := false;
  r.active := false;
  r.ev := false;
  r.expired := false;
  r.rec_pend := false;
  r.out_pend := false;
  r.txc := CL_NONE;
  r.rxc := CL_NONE;
  r.rx_held := false;
  r.tx_early := false;
  r.rx_early := false;
  r.txj := false;
  r.rxj := false;
  r.d0v := false;
  r.d1v := false;
end;

procedure mac_idle(var m: mac_t);
begin
  undefine m;
  m.active := false;
end;

-- Stage-2 claim change of the slot it writes
function claim_after(ask: boolean; cancel: boolean; own: claim_t): claim_t;
begin
  if ask then return CL_REQ; endif;
  if cancel then return cancel_claim(own); endif;
  return own;
end;

-- One clock edge of the matcher; late_ok lets a cancelled claim still be answered
procedure cycle(late_ok: boolean);
var
  p: design_t;
  w: word_t;
  w1: word_t;
  c: cmd_t;
  sc: cmd_t;
  v: slot_rec_t;
  can_issue: boolean;
  open_queued: boolean;
  internal: boolean;
  anyev: boolean;
  evk: slot_t;
  take_open: boolean;
  take_abort: boolean;
  take_eval: boolean;
  take_rx: boolean;
  take_txd: boolean;
  issue: boolean;
  head_free: boolean;
  head_direct: boolean;
  queue_we: boolean;
  queue_re: boolean;
  open_done: boolean;
  abort_done: boolean;
  stall: boolean;
  s2_write: boolean;
  tgt: slot_t;
  tx_ask: boolean;
  tx_cancel: boolean;
  rx_ask: boolean;
  rx_cancel: boolean;
  refresh: boolean;
  restart_joins: boolean;
  x: slot_t;
  k: slot_t;
  seq_hold: boolean;
  hold: boolean;
  tx_hit: boolean;
  rx_hit: boolean;
  tx_join: boolean;
  rx_join: boolean;
  rx_first: boolean;
  take: boolean;
  sent_tx: boolean;
  sent_rx: boolean;
  locked_tx: boolean;
  locked_rx: boolean;
  req_ready: boolean;
  req_done: boolean;
  pickv: boolean;
  we: boolean;
  weslot: slot_t;
  retv: boolean;
  rets: slot_t;
  choose: boolean;
  reuse: boolean;
  release: boolean;
  mark: boolean;
  firstv: boolean;
  first: slot_t;
  found: boolean;
  open_slot: slot_t;
  tx_open: array [slot_t] of boolean;
  rx_open: array [slot_t] of boolean;
  any_open: boolean;
  cand_new: slot_t;
  jk: slot_t;
begin
  p := d;
  open_done := false;
  abort_done := false;
  stall := false;
  s2_write := false;
  tgt := 0;
  tx_ask := false; tx_cancel := false; rx_ask := false; rx_cancel := false;
  refresh := false;
  restart_joins := false;
  we := false;
  weslot := 0;

  -- Open queue head
  open_queued := (p.head_v & !p.open_busy) | p.loading | p.qn != 0;

  -- Stage 0: one command, lowest check first, the MAC ports in turn
  can_issue := !p.r2v;
  anyev := false;
  evk := 0;
  for i: slot_t do
    if p.sl[i].ev & !anyev then anyev := true; evk := i; endif;
  endfor;
  internal := open_queued | (abort_in.v & !p.abort_busy);
  take_open := can_issue & p.head_v & !p.open_busy;
  take_abort := can_issue & !open_queued & !open_in.v & abort_in.v & !p.abort_busy;
  take_eval := can_issue & !internal & anyev;
  take_rx := rx_in.v & can_issue & !internal & !anyev & (!txd_in.v | p.favor_rx);
  take_txd := txd_in.v & can_issue & !internal & !anyev & (!rx_in.v | !p.favor_rx);
  issue := take_open | take_abort | take_eval | take_rx | take_txd;
  undefine c;
  if take_open then
    c.kind := C_OPEN;
    c.s := p.head.s;
  elsif take_abort then
    c.kind := C_ABORT;
    c.s := abort_in.s;
  elsif take_eval then
    c.kind := C_EVAL;
    c.s := p.sl[evk].s;
    c.slot := evk;
  elsif take_rx then
    c.kind := C_RX;
    c.s := rx_in.s;
    c.tok := rx_in.tok;
    c.go := rx_in.go;
  elsif take_txd then
    c.kind := C_TXD;
    c.s := txd_in.s;
    c.tok := txd_in.tok;
    c.ack := txd_in.ack;
    c.go := txd_in.go;
  endif;
  if take_eval then
    d.sl[evk].ev := false;
  endif;

  -- Join request port: the candidate registered a cycle ago is taken if its claim still waits
  pickv := false;
  if !p.reqv & p.cand_v then
    k := p.cand_slot;
    if p.cand_tx then
      pickv := p.sl[k].txc = CL_REQ | p.sl[k].txc = CL_CANCEL;
    else
      pickv := p.sl[k].rxc = CL_REQ | p.sl[k].rxc = CL_CANCEL;
    endif;
  endif;
  if pickv then
    k := p.cand_slot;
    if p.cand_tx & p.sl[k].txc = CL_REQ then d.sl[k].txc := CL_OUT; endif;
    if !p.cand_tx & p.sl[k].rxc = CL_REQ then d.sl[k].rxc := CL_OUT; endif;
  endif;

  -- The frame table takes the presented request unless a late answer of that claim waits
  req_ready := true;
  if p.reqv then
    req_ready := !ft[p.reqslot][p.reqtx].late;
  endif;
  req_done := p.reqv & req_ready;
  if req_done then
    k := p.reqslot;
    if p.reqcancel then
      if ft[k][p.reqtx].claimed then
        ft[k][p.reqtx].claimed := false;
        if LATE_ANSWERS & !disturbed & late_ok then
          ft[k][p.reqtx].late := true;
          disturbed := true;
        else
          undefine ft[k][p.reqtx].go;
        endif;
      endif;
      if p.reqtx then d.sl[k].txc := CL_NONE; else release_rx(d.sl[k]); endif;
    else
      assert !ft[k][p.reqtx].claimed & !ft[k][p.reqtx].late "claim ahead of the cancel of the last one";
      ft[k][p.reqtx].claimed := true;
      ft[k][p.reqtx].go := owner_of(p.sl[k]);
    endif;
  endif;

  -- Join answer, held in the stage-2 cycle of a responder open and for an RX join's first word
  seq_hold := false;
  if p.r2v then
    if p.r2cmd.kind = C_OPEN then seq_hold := !p.head.retry; endif;
  endif;
  hold := seq_hold;
  tx_hit := false; rx_hit := false; tx_join := false; rx_join := false;
  locked_tx := false; locked_rx := false;
  jk := 0;
  if rsp_in.v then
    k := rsp_in.slot;
    jk := k;
    locked_tx := (p.reqv & p.reqtx & p.reqslot = k) | (pickv & p.cand_tx & p.cand_slot = k);
    locked_rx := (p.reqv & !p.reqtx & p.reqslot = k) | (pickv & !p.cand_tx & p.cand_slot = k);
    sent_tx := !(p.reqv & p.reqtx & p.reqslot = k & !p.reqcancel) & !p.sl[k].tx_early;
    sent_rx := !(p.reqv & !p.reqtx & p.reqslot = k & !p.reqcancel) & !p.sl[k].rx_early;
    tx_hit := rsp_in.tx & sent_tx & (p.sl[k].txc = CL_OUT | p.sl[k].txc = CL_CANCEL);
    rx_hit := !rsp_in.tx & sent_rx & (p.sl[k].rxc = CL_OUT | p.sl[k].rxc = CL_CANCEL);
    tx_join := tx_hit & p.sl[k].txc = CL_OUT & xst(p.sl[k]) != XS_END;
    rx_join := !tx_hit & rx_hit & p.sl[k].rxc = CL_OUT & xst(p.sl[k]) != XS_END;
  endif;
  rx_first := rsp_in.v & rx_join & !p.rsp_second & !hold;
  take := rsp_in.v & !hold & !rx_first;
  if rx_first then
    d.rsp_second := true;
    assert same(rsp_in.go, owner_of(p.sl[rsp_in.slot])) "t4 of another attempt";
    we := true;
    weslot := rsp_in.slot;
    d.sl[rsp_in.slot].d1v := true;
    d.sl[rsp_in.slot].d1 := rsp_in.go;
  elsif take then
    d.rsp_second := false;
    k := rsp_in.slot;
    if tx_hit then
      if p.sl[k].txc = CL_OUT | !locked_tx then d.sl[k].txc := CL_NONE; endif;
    elsif rx_hit then
      if p.sl[k].rxc = CL_OUT then
        d.sl[k].rxc := CL_NONE;
      elsif !locked_rx then
        release_rx(d.sl[k]);
      endif;
    endif;
    if tx_join then
      assert same(rsp_in.go, owner_of(p.sl[k])) "t1 of another attempt";
      d.sl[k].txj := true;
      d.sl[k].ev := true;
      we := true;
      weslot := k;
      d.sl[k].d0v := true;
      d.sl[k].d0 := rsp_in.go;
    endif;
    if rx_join then
      assert same(rsp_in.go, owner_of(p.sl[k])) "t4 of another attempt";
      d.sl[k].rxj := true;
      d.sl[k].ev := true;
      we := true;
      weslot := k;
    endif;
  endif;
  if take then
    for i: slot_t do
      d.sl[i].tx_early := false;
      d.sl[i].rx_early := false;
    endfor;
  endif;
  if req_done & !p.reqcancel then
    if p.reqtx then
      d.sl[p.reqslot].tx_early := rsp_in.v & !take;
    else
      d.sl[p.reqslot].rx_early := rsp_in.v & !take;
    endif;
  endif;
  if !CHECK_SET_WINS & take_eval & (tx_join | rx_join) & take & jk = evk then
    d.sl[evk].ev := false;
  endif;
  if take then
    rsp_in.v := false;
    undefine rsp_in.slot;
    undefine rsp_in.tx;
    undefine rsp_in.go;
  endif;

  -- Record and outcome ports, always ready
  if p.xlock & p.rnext = 4 & !p.xsent then
    k := p.xslot;
    v := p.sl[k];
    assert recs[v.s][v.xid] = 0 "second record for one exchange";
    recs[v.s][v.xid] := 1;
    if v.txj then
      assert p.st0v & same(p.st0, owner_of(v)) "record t1 from another attempt";
    endif;
    if v.rxj then
      assert p.st1v & same(p.st1, owner_of(v)) "record t4 from another attempt";
    endif;
    d.sl[k].rec_pend := false;
  endif;
  if p.olock then
    k := p.oslot;
    v := p.sl[k];
    assert v.busy & v.out_pend "outcome of a slot with none to give";
    if stamps(v) then
      assert p.xlock & p.rnext = 4 & p.xslot = k "outcome stamps not staged";
      assert p.st0v & same(p.st0, owner_of(v)) & p.st1v & same(p.st1, owner_of(v))
        "outcome stamps from another attempt";
    endif;
    if sch[v.s].st != SC_STOP & sch[v.s].gen = v.gen then
      assert sch[v.s].st = SC_FLIGHT & sch[v.s].xid = v.xid "outcome for an exchange not in flight";
      if xst(v) = XS_RETRY then
        sch[v.s].st := SC_RETRY;
      else
        sch[v.s].st := SC_IDLE;
        sch[v.s].xid := sch[v.s].xid + 1;
      endif;
    endif;
    d.sl[k].out_pend := false;
  endif;

  -- Stage 2: decide against the registered slots, write one slot word and the table word
  if p.r2v then
    w := p.r2word;
    sc := p.r2cmd;
    switch sc.kind
    case C_OPEN:
      open_done := true;
      if !p.head.retry then
        assert p.r2free "open with no free slot";
        tgt := p.r2first;
        s2_write := true;
        assert !w.xv "second exchange of one session in flight";
        d.sl[tgt].s := p.head.s;
        d.sl[tgt].gen := p.head.gen;
        d.sl[tgt].xid := p.head.gx;
        d.sl[tgt].att := p.head.ga;
        d.sl[tgt].tok := p.head.tok;
        d.sl[tgt].xs := XS_WAIT;
        d.sl[tgt].active := true;
        d.sl[tgt].busy := true;
        d.sl[tgt].can_retry := p.head.can_retry;
        d.sl[tgt].txd_seen := false;
        d.sl[tgt].rx_seen := false;
        undefine d.sl[tgt].status;
        restart_joins := true;
        refresh := true;
        w.xv := true;
        w.xslot := tgt;
      else
        assert w.xv "retry without its slot";
        tgt := w.xslot;
        assert xst(p.sl[tgt]) = XS_RETRY "retry of a slot not waiting for it";
        s2_write := true;
        d.sl[tgt].xs := XS_WAIT;
        d.sl[tgt].tok := p.head.tok;
        d.sl[tgt].att := p.head.ga;
        d.sl[tgt].can_retry := p.head.can_retry;
        d.sl[tgt].txd_seen := false;
        d.sl[tgt].rx_seen := false;
        restart_joins := true;
        refresh := true;
      endif;
    case C_TXD:
      if w.xv then
        x := w.xslot;
        tgt := x;
        s2_write := true;
        v := p.sl[x];
        if xst(v) = XS_WAIT & v.tok = sc.tok & !v.txd_seen then
          assert same(sc.go, owner_of(v)) "TX-done credited to another attempt";
          refresh := true;
          if sc.ack then
            d.sl[x].txd_seen := true;
            tx_ask := true;
          else
            d.sl[x].rx_seen := false;
            rx_cancel := true;
            if JOIN_RESTART_WINS | !(take & rx_join & jk = x) then d.sl[x].rxj := false; endif;
            if v.can_retry then
              d.sl[x].xs := XS_RETRY;
              d.sl[x].out_pend := true;
            else
              d.sl[x].xs := XS_END;
              d.sl[x].status := ST_FAILED;
              d.sl[x].rec_pend := true;
              d.sl[x].out_pend := true;
              tx_cancel := true;
              w.xv := false;
              undefine w.xslot;
            endif;
          endif;
        endif;
      endif;
    case C_RX:
      if w.xv then
        x := w.xslot;
        tgt := x;
        s2_write := true;
        v := p.sl[x];
        if xst(v) = XS_WAIT & v.tok = sc.tok & !v.rx_seen then
          assert same(sc.go, owner_of(v)) "response credited to another attempt";
          d.sl[x].rx_seen := true;
          rx_ask := true;
          refresh := true;
        endif;
      endif;
    case C_EVAL:
      k := sc.slot;
      tgt := k;
      s2_write := true;
      v := p.sl[k];
      if v.busy then
        if v.s = sc.s then
          if xst(v) = XS_WAIT & v.expired then
            d.sl[k].xs := XS_END;
            d.sl[k].status := ST_TIMEOUT;
            d.sl[k].rec_pend := true;
            d.sl[k].out_pend := true;
            tx_cancel := true;
            rx_cancel := true;
            if w.xv then
              if w.xslot = k then w.xv := false; undefine w.xslot; endif;
            endif;
          elsif xst(v) = XS_WAIT & v.txj & v.rxj & v.txc = CL_NONE & v.rxc = CL_NONE then
            d.sl[k].xs := XS_END;
            d.sl[k].status := ST_COMPLETE;
            d.sl[k].rec_pend := true;
            d.sl[k].out_pend := true;
            tx_cancel := true;
            rx_cancel := true;
            if w.xv then
              if w.xslot = k then w.xv := false; undefine w.xslot; endif;
            endif;
          endif;
        endif;
      endif;
    case C_ABORT:
      -- One slot a step: the exchange first, then the lanes and the burst, which
      -- responder sessions do not have
      if p.r2step = 0 then
        if w.xv then
          x := w.xslot;
          tgt := x;
          s2_write := true;
          v := p.sl[x];
          if xst(v) != XS_END & xst(v) != XS_FREE then
            d.sl[x].xs := XS_END;
            d.sl[x].status := ST_ABORTED;
            d.sl[x].rec_pend := true;
            tx_cancel := true;
            rx_cancel := true;
          endif;
        endif;
        w.xv := false;
        undefine w.xslot;
      endif;
      if p.r2step = ABORT_STEPS-1 then
        abort_done := true;
      else
        stall := true;
      endif;
    endswitch;
    d.tbl[sc.s] := w;
  endif;

  -- Apply the stage-2 step to the claims and join flags of its slot
  if s2_write then
    k := tgt;
    d.sl[k].txc := claim_after(tx_ask, tx_cancel, d.sl[k].txc);
    if rx_ask & d.sl[k].rxc = CL_CANCEL then
      -- the new claim waits behind the cancel of the last one
      d.sl[k].rx_held := true;
    elsif rx_ask | rx_cancel then
      d.sl[k].rxc := claim_after(rx_ask, rx_cancel, d.sl[k].rxc);
      d.sl[k].rx_held := false;
    endif;
    if restart_joins then
      if JOIN_RESTART_WINS | !(take & (tx_join | rx_join) & jk = k) then
        d.sl[k].txj := false;
        d.sl[k].rxj := false;
      endif;
    endif;
    if refresh then
      d.sl[k].expired := false;
    endif;
  endif;

  -- Seal the table word that stage 2 wrote; the burst_seq write of an open goes first
  if seq_hold & p.r2free then
    we := true;
    weslot := p.r2first;
  endif;

  -- Timeout mark from the sweep, dropped if the slot was stamped this cycle
  mark := false;
  if mark_in.v then
    k := mark_in.slot;
    mark := p.sl[k].busy & !p.sl[k].expired & xst(p.sl[k]) = XS_WAIT & !(refresh & s2_write & tgt = k);
    if mark then
      d.sl[k].expired := true;
      d.sl[k].ev := true;
    endif;
    mark_in.v := false;
    undefine mark_in.slot;
  endif;

  -- Retire one finished slot
  retv := false;
  rets := 0;
  for i: slot_t do
    if !retv & p.sl[i].busy & xst(p.sl[i]) = XS_END & !p.sl[i].rec_pend & !p.sl[i].out_pend &
       p.sl[i].txc = CL_NONE & p.sl[i].rxc = CL_NONE then
      retv := true;
      rets := i;
    endif;
  endfor;
  if retv then
    free_slot(d.sl[rets]);
    assert credits < NSLOT "credit returned twice";
    credits := credits + 1;
  endif;

  -- Record transfers: choose, read four words, present, release
  release := p.xlock & p.xsent & !(p.sl[p.xslot].out_pend & stamps(p.sl[p.xslot]));
  choose := false;
  first := 0;
  firstv := false;
  for i: slot_t do
    if !firstv & p.sl[i].busy & xst(p.sl[i]) = XS_END & p.sl[i].rec_pend then
      firstv := true; first := i;
    endif;
  endfor;
  if !p.xlock & !p.wq & firstv then choose := true; endif;
  reuse := false;
  if p.words_full then reuse := p.words_slot = first; endif;
  if p.xlock then
    if release then
      d.xlock := false;
      d.xsent := false;
      undefine d.xslot;
      d.rnext := 0;
    elsif p.rnext = 4 & !p.xsent then
      d.xsent := true;
    endif;
    if p.rnext < 4 then
      d.rnext := p.rnext + 1;
      if p.rnext = 1 then
        d.st1v := p.sl[p.xslot].d1v;
        if p.sl[p.xslot].d1v then d.st1 := p.sl[p.xslot].d1; else undefine d.st1; endif;
      endif;
      if p.rnext = 3 then d.words_full := true; endif;
    endif;
  elsif choose then
    d.xlock := true;
    d.xslot := first;
    if reuse then
      d.rnext := 4;
    else
      d.rnext := 1;
      d.words_full := false;
      d.words_slot := first;
      d.st0v := p.sl[first].d0v;
      if p.sl[first].d0v then d.st0 := p.sl[first].d0; else undefine d.st0; endif;
    endif;
  endif;
  if !(p.xlock & p.rnext = 3) & !(choose & !reuse) & p.wq & p.words_full then
    if p.wqslot = p.words_slot then d.words_full := false; endif;
  endif;
  d.wq := we;
  if we then d.wqslot := weslot; else undefine d.wqslot; endif;

  -- Outcome port, lowest slot first; a COMPLETE outcome waits for its staged words
  if p.olock then
    d.olock := false;
    undefine d.oslot;
  else
    found := false;
    for i: slot_t do
      if !found & p.sl[i].busy & p.sl[i].out_pend then
        if !stamps(p.sl[i]) | (p.xlock & p.rnext = 4 & p.xslot = i) then
          found := true;
          d.olock := true;
          d.oslot := i;
        endif;
      endif;
    endfor;
  endif;

  -- Join request port: lock the taken candidate, register the next one
  if p.reqv then
    if req_done then
      d.reqv := false;
      undefine d.reqslot; undefine d.reqtx; undefine d.reqcancel;
    endif;
  elsif pickv then
    d.reqv := true;
    d.reqslot := p.cand_slot;
    d.reqtx := p.cand_tx;
    if p.cand_tx then
      d.reqcancel := p.sl[p.cand_slot].txc = CL_CANCEL;
    else
      d.reqcancel := p.sl[p.cand_slot].rxc = CL_CANCEL;
    endif;
  endif;
  any_open := false;
  cand_new := 0;
  for i: slot_t do
    tx_open[i] := p.sl[i].txc = CL_REQ | p.sl[i].txc = CL_CANCEL;
    rx_open[i] := p.sl[i].rxc = CL_REQ | p.sl[i].rxc = CL_CANCEL;
    if p.reqv & p.reqslot = i then
      if p.reqtx then tx_open[i] := false; else rx_open[i] := false; endif;
    endif;
    if !any_open & (tx_open[i] | rx_open[i]) then any_open := true; cand_new := i; endif;
  endfor;
  d.cand_v := any_open;
  if any_open then
    d.cand_slot := cand_new;
    d.cand_tx := tx_open[cand_new];
  else
    undefine d.cand_slot;
    undefine d.cand_tx;
  endif;

  -- Open queue: push every open, load the head when it frees
  head_free := !p.head_v | open_done;
  head_direct := open_in.v & head_free & !p.loading & p.qn = 0;
  queue_we := open_in.v & !head_direct;
  queue_re := head_free & !p.loading & p.qn != 0;
  if p.loading then
    d.head_v := true;
    d.head := p.ld;
  elsif head_direct then
    d.head_v := true;
    d.head := open_in.o;
  elsif open_done then
    d.head_v := false;
    undefine d.head;
  endif;
  d.loading := queue_re;
  if queue_re then
    d.ld := p.q[0];
    for i: 0..QDEPTH-2 do
      d.q[i] := p.q[i+1];
    endfor;
    undefine d.q[QDEPTH-1];
    d.qn := p.qn - 1;
  else
    undefine d.ld;
  endif;
  if queue_we then
    assert d.qn < QDEPTH "open queue overflow";
    d.q[d.qn] := open_in.o;
    d.qn := d.qn + 1;
  endif;
  if open_in.v then
    open_in.v := false;
    undefine open_in.o;
  endif;
  if take_open then
    d.open_busy := true;
  elsif open_done then
    d.open_busy := false;
  endif;

  -- Stage 1 word, with the stage-2 bypass
  undefine w1;
  if p.r1v then
    if p.r1fresh then w1 := p.rdata; else w1 := p.r1word; endif;
    if BYPASS & p.r2v & p.r2cmd.s = p.r1cmd.s then
      w1 := d.tbl[p.r2cmd.s];
    endif;
  endif;

  -- Advance the pipeline, or hold stages 1 and 2 while stage 2 takes another step
  if p.r2v & stall then
    d.r2step := p.r2step + 1;
    d.r2word := d.tbl[p.r2cmd.s];
    if p.r1v then
      d.r1word := w1;
      d.r1fresh := false;
    endif;
  else
    d.r2v := p.r1v;
    d.r2step := 0;
    if p.r1v then
      d.r2cmd := p.r1cmd;
      d.r2word := w1;
      -- allocation as the free slots stand when the command leaves stage 1
      firstv := false;
      for i: slot_t do
        if !firstv & !p.sl[i].busy then firstv := true; first := i; endif;
      endfor;
      d.r2free := firstv;
      if firstv then d.r2first := first; else undefine d.r2first; endif;
    else
      undefine d.r2cmd;
      undefine d.r2word;
      d.r2free := false;
      undefine d.r2first;
    endif;
    d.r1v := issue;
    d.r1fresh := issue;
    if issue then
      d.r1cmd := c;
      undefine d.r1word;
      d.rdata := p.tbl[c.s];
    else
      undefine d.r1cmd;
      undefine d.r1word;
      undefine d.rdata;
    endif;
  endif;
  if d.r2v then
    if d.r2cmd.kind != C_OPEN | d.r2step != 0 then
      d.r2free := false;
      undefine d.r2first;
    endif;
  endif;

  -- Inputs taken this cycle
  if take_rx then
    rx_in.v := false;
    undefine rx_in.s; undefine rx_in.tok; undefine rx_in.ack; undefine rx_in.go;
  endif;
  if take_txd then
    txd_in.v := false;
    undefine txd_in.s; undefine txd_in.tok; undefine txd_in.ack; undefine txd_in.go;
  endif;
  if take_rx then d.favor_rx := false; elsif take_txd then d.favor_rx := true; endif;
  if take_abort then d.abort_busy := true; endif;
  if abort_done then
    d.abort_busy := false;
    abort_in.v := false;
    undefine abort_in.s;
  endif;
end;

-- The frame table takes the cancel of a claim it holds in this cycle
function cancel_due(): boolean;
begin
  if d.reqv then
    if d.reqcancel then
      return ft[d.reqslot][d.reqtx].claimed & !ft[d.reqslot][d.reqtx].late;
    endif;
  endif;
  return false;
end;

function busy_slots(): 0..NSLOT;
var n: 0..NSLOT;
begin
  n := 0;
  for i: slot_t do
    if d.sl[i].busy then n := n + 1; endif;
  endfor;
  return n;
end;

-- New opens given, queued, loading or at the head
function new_opens(): 0..QDEPTH+3;
var n: 0..QDEPTH+3;
begin
  n := 0;
  if open_in.v then
    if !open_in.o.retry then n := n + 1; endif;
  endif;
  for i: 0..QDEPTH-1 do
    if i < d.qn then
      if !d.q[i].retry then n := n + 1; endif;
    endif;
  endfor;
  if d.loading then
    if !d.ld.retry then n := n + 1; endif;
  endif;
  if d.head_v then
    if !d.head.retry then n := n + 1; endif;
  endif;
  return n;
end;

-- A cycle of the matcher
ruleset late: boolean do
  rule "clock"
    late -> (LATE_ANSWERS & !disturbed & cancel_due())
  ==>
  begin
    cycle(late);
  end;
end;

-- The scheduler opens the next exchange of a session
ruleset s: sess_t; r: boolean; a: boolean do
  rule "open"
    sch[s].st = SC_IDLE & sch[s].xid < NEXCH & credits > 0 & !open_in.v &
    !mac[s].active & (sch[s].xid = 0 | (!r & a))
  ==>
  begin
    credits := credits - 1;
    sch[s].tok := next_tok(sch[s].tok);
    sch[s].st := SC_FLIGHT;
    opened[s][sch[s].xid] := true;
    open_in.v := true;
    open_in.o.s := s;
    open_in.o.gen := sch[s].gen;
    open_in.o.tok := sch[s].tok;
    open_in.o.retry := false;
    open_in.o.can_retry := r;
    open_in.o.gx := sch[s].xid;
    open_in.o.ga := 0;
    mac[s].active := true;
    mac[s].tok := sch[s].tok;
    mac[s].ack := a;
    mac[s].go.s := s;
    mac[s].go.x := sch[s].xid;
    mac[s].go.a := 0;
    mac[s].txd_sent := false;
    mac[s].rx_sent := false;
  end;
end;

-- The scheduler re-sends after a missing acknowledgment
ruleset s: sess_t do
  rule "retry"
    sch[s].st = SC_RETRY & !open_in.v & !mac[s].active
  ==>
  begin
    sch[s].tok := next_tok(sch[s].tok);
    sch[s].st := SC_FLIGHT;
    open_in.v := true;
    open_in.o.s := s;
    open_in.o.gen := sch[s].gen;
    open_in.o.tok := sch[s].tok;
    open_in.o.retry := true;
    open_in.o.can_retry := false;
    open_in.o.gx := sch[s].xid;
    open_in.o.ga := 1;
    mac[s].active := true;
    mac[s].tok := sch[s].tok;
    mac[s].ack := true;
    mac[s].go.s := s;
    mac[s].go.x := sch[s].xid;
    mac[s].go.a := 1;
    mac[s].txd_sent := false;
    mac[s].rx_sent := false;
  end;
end;

-- The MAC reports on a frame it has taken, never in the cycle of its open
ruleset s: sess_t do
  rule "tx done"
    mac[s].active & !mac[s].txd_sent & !txd_in.v & !(open_in.v & open_in.o.s = s)
  ==>
  begin
    txd_in.v := true;
    txd_in.s := s;
    txd_in.tok := mac[s].tok;
    txd_in.ack := mac[s].ack;
    txd_in.go := mac[s].go;
    mac[s].txd_sent := true;
    if !mac[s].ack | mac[s].rx_sent then mac_idle(mac[s]); endif;
  end;

  rule "response"
    mac[s].active & (mac[s].ack | NOACK_RESPONSE) & !mac[s].rx_sent & !rx_in.v &
    !(open_in.v & open_in.o.s = s)
  ==>
  begin
    rx_in.v := true;
    rx_in.s := s;
    rx_in.tok := mac[s].tok;
    rx_in.ack := true;
    rx_in.go := mac[s].go;
    mac[s].rx_sent := true;
    if mac[s].txd_sent then mac_idle(mac[s]); endif;
  end;

  rule "abort"
    !disturbed & (sch[s].st = SC_FLIGHT | sch[s].st = SC_RETRY) & !abort_in.v
  ==>
  begin
    disturbed := true;
    sch[s].st := SC_STOP;
    sch[s].gen := !sch[s].gen;
    abort_in.v := true;
    abort_in.s := s;
  end;
end;

-- The frame table answers a claim, or the late answer of a cancelled one, in any order
ruleset k: slot_t; t: boolean do
  rule "answer"
    (ft[k][t].claimed | ft[k][t].late) & !rsp_in.v
  ==>
  begin
    rsp_in.v := true;
    rsp_in.slot := k;
    rsp_in.tx := t;
    rsp_in.go := ft[k][t].go;
    ft[k][t].claimed := false;
    ft[k][t].late := false;
    undefine ft[k][t].go;
  end;

  rule "cancel withdraws the answer"
    ft[k][t].late
  ==>
  begin
    ft[k][t].late := false;
    undefine ft[k][t].go;
  end;
end;

-- The sweep marks a waiting exchange expired
ruleset k: slot_t do
  rule "timeout"
    TIMEOUTS & !disturbed & !mark_in.v & d.sl[k].busy & xst(d.sl[k]) = XS_WAIT & !d.sl[k].expired
  ==>
  begin
    disturbed := true;
    mark_in.v := true;
    mark_in.slot := k;
  end;
end;

-- Start the next round once every exchange has ended and the matcher has drained
rule "restart"
  forall s: sess_t do (sch[s].st = SC_STOP | (sch[s].st = SC_IDLE & sch[s].xid = NEXCH)) &
    !mac[s].active endforall &
  forall i: slot_t do !d.sl[i].busy endforall &
  forall i: slot_t do forall t: boolean do !ft[i][t].claimed & !ft[i][t].late endforall endforall &
  !d.r1v & !d.r2v & !d.head_v & !d.loading & d.qn = 0 & !open_in.v & !txd_in.v & !rx_in.v &
  !abort_in.v & !rsp_in.v & !mark_in.v & !d.reqv & !d.xlock & !d.olock
==>
begin
  for s: sess_t do
    for x: xid_t do
      assert !opened[s][x] | recs[s][x] = 1 "exchange ended without a record";
    endfor;
  endfor;
  assert credits = NSLOT "credits not all back";
  disturbed := false;
  for s: sess_t do
    sch[s].st := SC_IDLE;
    sch[s].gen := false;
    sch[s].xid := 0;
    sch[s].tok := 0;
    for x: xid_t do
      opened[s][x] := false;
      recs[s][x] := 0;
    endfor;
  endfor;
  d.words_full := false;
  undefine d.words_slot;
  d.st0v := false;
  undefine d.st0;
  d.st1v := false;
  undefine d.st1;
  d.cand_v := false;
  undefine d.cand_slot;
  undefine d.cand_tx;
  d.rsp_second := false;
  d.favor_rx := false;
end;

startstate
begin
  undefine d;
  for s: sess_t do
    clear_word(d.tbl[s]);
    sch[s].st := SC_IDLE;
    sch[s].gen := false;
    sch[s].xid := 0;
    sch[s].tok := 0;
    mac_idle(mac[s]);
    for x: xid_t do
      opened[s][x] := false;
      recs[s][x] := 0;
    endfor;
  endfor;
  for i: slot_t do
    free_slot(d.sl[i]);
    for t: boolean do
      undefine ft[i][t];
      ft[i][t].claimed := false;
      ft[i][t].late := false;
    endfor;
  endfor;
  d.qn := 0;
  d.loading := false;
  d.head_v := false;
  d.open_busy := false;
  d.r1v := false;
  d.r1fresh := false;
  d.r2v := false;
  d.r2step := 0;
  d.r2free := false;
  d.favor_rx := false;
  d.abort_busy := false;
  d.cand_v := false;
  d.reqv := false;
  d.rsp_second := false;
  d.wq := false;
  d.words_full := false;
  d.xlock := false;
  d.xsent := false;
  d.rnext := 0;
  d.st0v := false;
  d.st1v := false;
  d.olock := false;
  undefine open_in;
  open_in.v := false;
  undefine txd_in;
  txd_in.v := false;
  undefine rx_in;
  rx_in.v := false;
  undefine abort_in;
  abort_in.v := false;
  undefine rsp_in;
  rsp_in.v := false;
  undefine mark_in;
  mark_in.v := false;
  credits := NSLOT;
  disturbed := false;
end;

-- Every slot in use, and every new open not yet applied, was counted out of the credits
invariant "credits match the slots and queued opens"
  credits + new_opens() + busy_slots() = NSLOT;

-- A table word names only a live slot of its own session
invariant "table names own slot"
  forall s: sess_t do
    d.tbl[s].xv -> (d.sl[d.tbl[s].xslot].busy & d.sl[d.tbl[s].xslot].s = s &
                    xst(d.sl[d.tbl[s].xslot]) != XS_END & xst(d.sl[d.tbl[s].xslot]) != XS_FREE)
  endforall;


-- Scrubwren matcher session-table pipeline, cycle by cycle, responder role

const
  NSESS: 2;            -- sessions
  NSLOT: 3;            -- exchange slots
  NTOK: 4;             -- 2-bit tokens, 0 never issued
  NEXCH: 2;            -- exchanges per session, later ones acknowledged at once
  ABORT_STEPS: 4;      -- stage-2 cycles of an abort: exchange, two lanes, burst

  -- Rules of the pipeline under test
  BYPASS: true;        -- stage 2 forwards its word to stage 1
  DUPLICATES: false;   -- the MAC may repeat a response
  CHECK_SET_WINS: true; -- a join answer's check set wins over the check taken that cycle

type
  sess_t: scalarset(NSESS);
  slot_t: 0..NSLOT-1;
  tok_t: 0..NTOK-1;
  xid_t: 0..NEXCH-1;
  step_t: 0..ABORT_STEPS-1;
  credit_t: 0..NSLOT;

  claim_t: enum { CL_NONE, CL_REQ, CL_OUT, CL_CANCEL };
  xstate_t: enum { XS_WAIT, XS_RETRY, XS_END };
  status_t: enum { ST_COMPLETE, ST_FAILED, ST_ABORTED };
  cmdk_t: enum { C_OPEN, C_ABORT, C_EVAL, C_RX, C_TXD };

  -- Session table word
  word_t: record
    xv: boolean;
    xslot: slot_t;
  end;

  slot_rec_t: record
    busy: boolean;
    opening: boolean;     -- open waiting for the table
    s: sess_t;
    xid: xid_t;           -- ghost: exchange the slot was opened for
    tok: tok_t;
    xs: xstate_t;
    retries: 0..1;
    txd_seen: boolean;
    rx_seen: boolean;
    txc: claim_t;
    rxc: claim_t;
    rxheld: boolean;      -- RX claim held behind the RX cancel
    txj: boolean;
    rxj: boolean;
    status: status_t;
    rec_pend: boolean;
    out_pend: boolean;
    out_retry: boolean;
    ev: boolean;          -- slot check queued
  end;

  cmd_t: record
    kind: cmdk_t;
    s: sess_t;
    slot: slot_t;
    retry: boolean;
    retries: 0..1;
    tok: tok_t;
    ack: boolean;
    gx: xid_t;            -- ghost: exchange the MAC event belongs to
  end;

  design_t: record
    tbl: array [sess_t] of word_t;
    rdata: word_t;
    sl: array [slot_t] of slot_rec_t;
    r1v: boolean;
    r1fresh: boolean;
    r1cmd: cmd_t;
    r1word: word_t;
    r2v: boolean;
    r2step: step_t;
    r2cmd: cmd_t;
    r2word: word_t;
    favor_rx: boolean;
    abort_busy: boolean;
    reqv: boolean;
    reqslot: slot_t;
    reqtx: boolean;
    reqcancel: boolean;
    recv: boolean;
    recslot: slot_t;
    recsent: boolean;     -- record taken, stamps kept for the outcome
    rsp_second: boolean;  -- an RX answer has written its first word
    wrote: boolean;       -- the data words were written a cycle ago
    outv: boolean;
    outslot: slot_t;
  end;

  ev_in_t: record
    v: boolean;
    s: sess_t;
    tok: tok_t;
    ack: boolean;
    gx: xid_t;
  end;

  sched_state_t: enum { SC_IDLE, SC_FLIGHT, SC_RETRY, SC_STOP };
  sched_t: record
    st: sched_state_t;
    xid: 0..NEXCH;
    tok: tok_t;
  end;

  mac_t: record
    active: boolean;
    tok: tok_t;
    ack: boolean;
    gx: xid_t;
    txd_sent: boolean;
    rx_sent: boolean;
    dup_sent: boolean;
  end;

  ft_t: record
    claimed: boolean;
    gs: sess_t;
    gx: xid_t;
  end;

var
  d: design_t;

  -- Inputs, each consumed by the cycle that takes it
  open_in: record v: boolean; s: sess_t; tok: tok_t; retry: boolean; retries: 0..1; gx: xid_t; end;
  txd_in: ev_in_t;
  rx_in: ev_in_t;
  abort_in: record v: boolean; s: sess_t; end;
  rsp_in: record v: boolean; slot: slot_t; tx: boolean; gs: sess_t; gx: xid_t; end;

  -- Environment
  ft: array [slot_t] of array [boolean] of ft_t;
  sch: array [sess_t] of sched_t;
  mac: array [sess_t] of mac_t;
  credits: credit_t;
  aborted_once: boolean;

  -- Ghosts
  opened: array [sess_t] of array [xid_t] of boolean;
  recs: array [sess_t] of array [xid_t] of 0..1;

function next_tok(t: tok_t): tok_t;
begin
  if t = NTOK-1 then return 1; else return t + 1; endif;
end;

-- Claim state after the slot must drop it
function cancel_claim(c: claim_t; picked: boolean): claim_t;
begin
  if c = CL_REQ then
    if picked then return CL_CANCEL; else return CL_NONE; endif;
  elsif c = CL_OUT then
    return CL_CANCEL;
  endif;
  return c;
end;

-- End the RX cancel, letting a claim held behind it go next
procedure release_rx(var r: slot_rec_t);
begin
  if r.rxheld then
    r.rxc := CL_REQ;
    r.rxheld := false;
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
  r.opening := false;
  r.ev := false;
  r.txc := CL_NONE;
  r.rxc := CL_NONE;
  r.rxheld := false;
  r.rec_pend := false;
  r.out_pend := false;
end;

procedure mac_idle(var m: mac_t);
begin
  undefine m;
  m.active := false;
end;

procedure empty_cmd(var c: cmd_t);
begin
  undefine c;
end;

-- One clock edge of the matcher
procedure cycle();
var
  p: design_t;
  w: word_t;
  w1: word_t;
  c: cmd_t;
  sc: cmd_t;
  can_issue: boolean;
  internal: boolean;
  anyev: boolean;
  take_open: boolean;
  take_abort: boolean;
  take_eval: boolean;
  take_rx: boolean;
  take_txd: boolean;
  issue: boolean;
  evk: slot_t;
  pickv: boolean;
  picks: slot_t;
  pickt: boolean;
  locked: boolean;
  x: slot_t;
  xok: boolean;
  k: slot_t;
  found: boolean;
  retv: boolean;
  rets: slot_t;
  give: boolean;
  alloc: slot_t;
  allocv: boolean;
  abort_done: boolean;
  stall: boolean;
  openv: boolean;
  openk: slot_t;
  rtv: boolean;
  rtk: slot_t;
  rxfirst: boolean;
  seqhold: boolean;
  stamps: boolean;
begin
  p := d;
  abort_done := false;
  stall := false;
  d.wrote := false;

  -- Stage 0 choice, one port for the table
  can_issue := !p.r2v;
  anyev := false;
  evk := 0;
  for i: slot_t do
    if p.sl[i].ev & !anyev then anyev := true; evk := i; endif;
  endfor;
  openv := false;
  openk := 0;
  for i: slot_t do
    if p.sl[i].opening & !openv then openv := true; openk := i; endif;
  endfor;
  take_open := can_issue & openv;
  internal := openv | (abort_in.v & !p.abort_busy);
  take_abort := can_issue & !openv & !open_in.v & abort_in.v & !p.abort_busy;
  take_eval := can_issue & !internal & anyev;
  take_rx := rx_in.v & can_issue & !internal & !anyev & (!txd_in.v | p.favor_rx);
  take_txd := txd_in.v & can_issue & !internal & !anyev & (!rx_in.v | !p.favor_rx);
  issue := take_open | take_abort | take_eval | take_rx | take_txd;
  empty_cmd(c);
  empty_cmd(sc);
  if take_open then
    c.kind := C_OPEN;
    c.s := p.sl[openk].s;
    c.slot := openk;
    c.retry := false;
    c.gx := p.sl[openk].xid;
    d.sl[openk].opening := false;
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
    c.gx := rx_in.gx;
  elsif take_txd then
    c.kind := C_TXD;
    c.s := txd_in.s;
    c.tok := txd_in.tok;
    c.ack := txd_in.ack;
    c.gx := txd_in.gx;
  endif;

  -- Join request port: pick when free, sent the next cycle
  pickv := false;
  picks := 0;
  pickt := false;
  if !p.reqv then
    for i: slot_t do
      if !pickv & (p.sl[i].txc = CL_REQ | p.sl[i].txc = CL_CANCEL) then
        pickv := true; picks := i; pickt := true;
      elsif !pickv & (p.sl[i].rxc = CL_REQ | p.sl[i].rxc = CL_CANCEL) then
        pickv := true; picks := i; pickt := false;
      endif;
    endfor;
  endif;
  if pickv then
    if pickt & p.sl[picks].txc = CL_REQ then d.sl[picks].txc := CL_OUT; endif;
    if !pickt & p.sl[picks].rxc = CL_REQ then d.sl[picks].rxc := CL_OUT; endif;
  endif;

  -- The frame table takes the presented request
  if p.reqv then
    if p.reqcancel then
      ft[p.reqslot][p.reqtx].claimed := false;
      undefine ft[p.reqslot][p.reqtx].gs;
      undefine ft[p.reqslot][p.reqtx].gx;
      if p.reqtx then d.sl[p.reqslot].txc := CL_NONE; else release_rx(d.sl[p.reqslot]); endif;
    else
      assert !ft[p.reqslot][p.reqtx].claimed "claim ahead of the cancel of the last one";
      ft[p.reqslot][p.reqtx].claimed := true;
      ft[p.reqslot][p.reqtx].gs := p.sl[p.reqslot].s;
      ft[p.reqslot][p.reqtx].gx := p.sl[p.reqslot].xid;
    endif;
  endif;

  -- Slot check handed to the pipeline
  if take_eval then
    d.sl[evk].ev := false;
  endif;

  -- A responder open writes its burst_seq word first and holds the join answer
  seqhold := open_in.v & !open_in.retry;
  if seqhold then
    d.wrote := true;
  endif;

  -- Join answer; an RX answer that joins is held one cycle to write its second word
  rxfirst := false;
  if rsp_in.v & !seqhold then
    k := rsp_in.slot;
    rxfirst := !rsp_in.tx & p.sl[k].busy & p.sl[k].rxc = CL_OUT & p.sl[k].xs != XS_END &
      !p.rsp_second;
  endif;
  if rxfirst then
    d.rsp_second := true;
    d.wrote := true;
  elsif rsp_in.v & !seqhold then
    d.rsp_second := false;
    k := rsp_in.slot;
    locked := (p.reqv & p.reqslot = k & p.reqtx = rsp_in.tx) | (pickv & picks = k & pickt = rsp_in.tx);
    if rsp_in.tx & p.sl[k].busy & (p.sl[k].txc = CL_OUT | p.sl[k].txc = CL_CANCEL) then
      if p.sl[k].txc = CL_OUT | !locked then d.sl[k].txc := CL_NONE; endif;
      if p.sl[k].txc = CL_OUT & p.sl[k].xs != XS_END then
        assert rsp_in.gs = p.sl[k].s & rsp_in.gx = p.sl[k].xid "t1 of another exchange";
        d.wrote := true;
        d.sl[k].txj := true;
        d.sl[k].ev := CHECK_SET_WINS | !(take_eval & evk = k);
      endif;
    elsif !rsp_in.tx & p.sl[k].busy & (p.sl[k].rxc = CL_OUT | p.sl[k].rxc = CL_CANCEL) then
      if p.sl[k].rxc = CL_OUT then
        d.sl[k].rxc := CL_NONE;
      elsif !locked then
        release_rx(d.sl[k]);
      endif;
      if p.sl[k].rxc = CL_OUT & p.sl[k].xs != XS_END then
        assert rsp_in.gs = p.sl[k].s & rsp_in.gx = p.sl[k].xid "t4 of another exchange";
        d.wrote := true;
        d.sl[k].rxj := true;
        d.sl[k].ev := CHECK_SET_WINS | !(take_eval & evk = k);
      endif;
    endif;
    rsp_in.v := false;
    undefine rsp_in.slot;
    undefine rsp_in.tx;
    undefine rsp_in.gs;
    undefine rsp_in.gx;
  endif;

  -- Record and outcome ports, always ready
  if p.recv & !p.recsent then
    k := p.recslot;
    assert recs[p.sl[k].s][p.sl[k].xid] = 0 "second record for one exchange";
    recs[p.sl[k].s][p.sl[k].xid] := 1;
    d.sl[k].rec_pend := false;
  endif;
  if p.outv then
    k := p.outslot;
    if sch[p.sl[k].s].st != SC_STOP then
      assert sch[p.sl[k].s].st = SC_FLIGHT & sch[p.sl[k].s].xid = p.sl[k].xid
        "outcome for an exchange not in flight";
      if p.sl[k].out_retry then
        sch[p.sl[k].s].st := SC_RETRY;
      else
        sch[p.sl[k].s].st := SC_IDLE;
        sch[p.sl[k].s].xid := sch[p.sl[k].s].xid + 1;
      endif;
    endif;
    d.sl[k].out_pend := false;
  endif;

  -- Stage 2: decide against the registered slots and write the word back
  if p.r2v then
    w := p.r2word;
    sc := p.r2cmd;
    if w.xv then
      x := w.xslot;
      xok := p.sl[x].busy & p.sl[x].s = sc.s;
    else
      x := 0;
      xok := false;
    endif;
    switch sc.kind
    case C_OPEN:
      assert !w.xv "second exchange of one session in flight";
      w.xv := true;
      w.xslot := sc.slot;
    case C_TXD:
      if xok & p.sl[x].xs = XS_WAIT & p.sl[x].tok = sc.tok & !p.sl[x].txd_seen then
        assert sc.gx = p.sl[x].xid "TX-done credited to another exchange";
        if sc.ack then
          d.sl[x].txd_seen := true;
          d.sl[x].txc := CL_REQ;
        else
          d.sl[x].rx_seen := false;
          d.sl[x].rxj := false;
          d.sl[x].rxc := cancel_claim(d.sl[x].rxc, pickv & picks = x & !pickt);
          d.sl[x].rxheld := false;
          if p.sl[x].retries > 0 then
            d.sl[x].xs := XS_RETRY;
            d.sl[x].out_pend := true;
            d.sl[x].out_retry := true;
          else
            d.sl[x].xs := XS_END;
            d.sl[x].status := ST_FAILED;
            d.sl[x].rec_pend := true;
            d.sl[x].txc := cancel_claim(d.sl[x].txc, pickv & picks = x & pickt);
            d.sl[x].out_pend := true;
            d.sl[x].out_retry := false;
            w.xv := false;
            undefine w.xslot;
          endif;
        endif;
      endif;
    case C_RX:
      if xok & p.sl[x].xs = XS_WAIT & p.sl[x].tok = sc.tok & !p.sl[x].rx_seen then
        assert sc.gx = p.sl[x].xid "response credited to another exchange";
        d.sl[x].rx_seen := true;
        if d.sl[x].rxc = CL_CANCEL then
          d.sl[x].rxheld := true;
        else
          d.sl[x].rxc := CL_REQ;
        endif;
      endif;
    case C_EVAL:
      k := sc.slot;
      if p.sl[k].busy & p.sl[k].s = sc.s & p.sl[k].xs = XS_WAIT & p.sl[k].txj & p.sl[k].rxj &
         p.sl[k].txc = CL_NONE & p.sl[k].rxc = CL_NONE then
        d.sl[k].xs := XS_END;
        d.sl[k].status := ST_COMPLETE;
        d.sl[k].rec_pend := true;
        d.sl[k].out_pend := true;
        d.sl[k].out_retry := false;
        if w.xv & w.xslot = k then
          w.xv := false;
          undefine w.xslot;
        endif;
      endif;
    case C_ABORT:
      -- One slot a step: the exchange first, then the lanes and the burst, which
      -- responder sessions do not have
      if p.r2step = 0 then
        if xok & p.sl[x].xs != XS_END then
          d.sl[x].xs := XS_END;
          d.sl[x].status := ST_ABORTED;
          d.sl[x].rec_pend := true;
          d.sl[x].txc := cancel_claim(d.sl[x].txc, pickv & picks = x & pickt);
          d.sl[x].rxc := cancel_claim(d.sl[x].rxc, pickv & picks = x & !pickt);
          d.sl[x].rxheld := false;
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

  -- Retire one finished slot
  retv := false;
  rets := 0;
  for i: slot_t do
    if !retv & p.sl[i].busy & p.sl[i].xs = XS_END & !p.sl[i].rec_pend & !p.sl[i].out_pend &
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

  -- Lock the next record and outcome. The record's data words stay staged until a
  -- COMPLETE outcome, which carries t1 and t4 from them, has left too.
  if p.recv then
    k := p.recslot;
    stamps := p.sl[k].out_pend & p.sl[k].xs = XS_END & p.sl[k].status = ST_COMPLETE;
    if !p.recsent then
      d.recsent := true;
    elsif !stamps then
      d.recv := false;
      d.recsent := false;
      undefine d.recslot;
    endif;
  elsif !p.wrote then
    for i: slot_t do
      if !d.recv & p.sl[i].busy & p.sl[i].xs = XS_END & p.sl[i].rec_pend then
        d.recv := true;
        d.recslot := i;
      endif;
    endfor;
  endif;
  if p.outv then
    d.outv := false;
    undefine d.outslot;
  else
    for i: slot_t do
      if !d.outv & p.sl[i].busy & p.sl[i].out_pend then
        stamps := p.sl[i].xs = XS_END & p.sl[i].status = ST_COMPLETE;
        if !stamps | (p.recv & p.recslot = i) then
          d.outv := true;
          d.outslot := i;
        endif;
      endif;
    endfor;
  endif;
  if p.reqv then
    d.reqv := false;
    undefine d.reqslot;
    undefine d.reqtx;
    undefine d.reqcancel;
  elsif pickv then
    d.reqv := true;
    d.reqslot := picks;
    d.reqtx := pickt;
    if pickt then
      d.reqcancel := p.sl[picks].txc = CL_CANCEL;
    else
      d.reqcancel := p.sl[picks].rxc = CL_CANCEL;
    endif;
  endif;

  -- Open pulse: allocate a slot now and mark it for the table, or re-target the
  -- session's slot that waits for this retry
  if open_in.v then
    if open_in.retry then
      rtv := false;
      rtk := 0;
      for i: slot_t do
        if !rtv & p.sl[i].busy & p.sl[i].s = open_in.s & p.sl[i].xs = XS_RETRY then
          rtv := true; rtk := i;
        endif;
      endfor;
      assert rtv "retry without its slot";
      d.sl[rtk].xs := XS_WAIT;
      d.sl[rtk].tok := open_in.tok;
      d.sl[rtk].retries := open_in.retries;
      d.sl[rtk].txd_seen := false;
      d.sl[rtk].rx_seen := false;
      d.sl[rtk].txj := false;
      d.sl[rtk].rxj := false;
    else
      allocv := false;
      alloc := 0;
      for i: slot_t do
        if !allocv & !p.sl[i].busy then allocv := true; alloc := i; endif;
      endfor;
      assert allocv "open with no free slot";
      d.sl[alloc].busy := true;
      d.sl[alloc].opening := true;
      d.sl[alloc].s := open_in.s;
      d.sl[alloc].xid := open_in.gx;
      d.sl[alloc].tok := open_in.tok;
      d.sl[alloc].xs := XS_WAIT;
      d.sl[alloc].retries := open_in.retries;
      d.sl[alloc].txd_seen := false;
      d.sl[alloc].rx_seen := false;
      d.sl[alloc].txj := false;
      d.sl[alloc].rxj := false;
      d.sl[alloc].out_retry := false;
    endif;
    open_in.v := false;
    undefine open_in.s;
    undefine open_in.tok;
    undefine open_in.retry;
    undefine open_in.retries;
    undefine open_in.gx;
  endif;

  -- Stage 1 word, with the stage 2 bypass
  undefine w1;
  if p.r1v then
    if p.r1fresh then w1 := p.rdata; else w1 := p.r1word; endif;
    if BYPASS & p.r2v & p.r2cmd.s = p.r1cmd.s then
      w1 := d.tbl[p.r2cmd.s];
    endif;
  endif;

  -- Advance the pipeline, or hold stages 1 and 2 while stage 2 takes another step
  if stall then
    d.r2step := p.r2step + 1;
    d.r2word := w;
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
    else
      empty_cmd(d.r2cmd);
      undefine d.r2word;
    endif;
    d.r1v := issue;
    d.r1fresh := issue;
    if issue then
      d.r1cmd := c;
      undefine d.r1word;
      d.rdata := p.tbl[c.s];
    else
      empty_cmd(d.r1cmd);
      undefine d.r1word;
      undefine d.rdata;
    endif;
  endif;

  -- Inputs taken this cycle
  if take_rx then
    rx_in.v := false;
    undefine rx_in.s; undefine rx_in.tok; undefine rx_in.ack; undefine rx_in.gx;
  endif;
  if take_txd then
    txd_in.v := false;
    undefine txd_in.s; undefine txd_in.tok; undefine txd_in.ack; undefine txd_in.gx;
  endif;
  if take_rx then d.favor_rx := false; elsif take_txd then d.favor_rx := true; endif;
  if take_abort then d.abort_busy := true; endif;
  if abort_done then
    d.abort_busy := false;
    abort_in.v := false;
    undefine abort_in.s;
  endif;
end;

-- A cycle of the matcher
rule "clock"
  true
==>
begin
  cycle();
end;

-- The scheduler opens the next exchange of a session
ruleset s: sess_t; r: 0..1; a: boolean do
  rule "open"
    sch[s].st = SC_IDLE & sch[s].xid < NEXCH & credits > 0 & !open_in.v &
    !mac[s].active & (sch[s].xid = 0 | (r = 0 & a))
  ==>
  begin
    credits := credits - 1;
    sch[s].tok := next_tok(sch[s].tok);
    sch[s].st := SC_FLIGHT;
    opened[s][sch[s].xid] := true;
    open_in.v := true;
    open_in.s := s;
    open_in.tok := sch[s].tok;
    open_in.retry := false;
    open_in.retries := r;
    open_in.gx := sch[s].xid;
    mac[s].active := true;
    mac[s].tok := sch[s].tok;
    mac[s].ack := a;
    mac[s].gx := sch[s].xid;
    mac[s].txd_sent := false;
    mac[s].rx_sent := false;
    mac[s].dup_sent := false;
  end;
end;

-- The scheduler re-sends after a missing acknowledgment
ruleset s: sess_t; a: boolean do
  rule "retry"
    sch[s].st = SC_RETRY & !open_in.v & !mac[s].active
  ==>
  begin
    sch[s].tok := next_tok(sch[s].tok);
    sch[s].st := SC_FLIGHT;
    open_in.v := true;
    open_in.s := s;
    open_in.tok := sch[s].tok;
    open_in.retry := true;
    open_in.retries := 0;
    open_in.gx := sch[s].xid;
    mac[s].active := true;
    mac[s].tok := sch[s].tok;
    mac[s].ack := a;
    mac[s].gx := sch[s].xid;
    mac[s].txd_sent := false;
    mac[s].rx_sent := false;
    mac[s].dup_sent := false;
  end;
end;

-- The MAC reports on a frame it has taken
ruleset s: sess_t do
  rule "tx done"
    mac[s].active & !mac[s].txd_sent & !txd_in.v & !(open_in.v & open_in.s = s)
  ==>
  begin
    txd_in.v := true;
    txd_in.s := s;
    txd_in.tok := mac[s].tok;
    txd_in.ack := mac[s].ack;
    txd_in.gx := mac[s].gx;
    mac[s].txd_sent := true;
    if !mac[s].ack | (mac[s].rx_sent & !DUPLICATES) then mac_idle(mac[s]); endif;
  end;

  rule "response"
    mac[s].active & mac[s].ack & !mac[s].rx_sent & !rx_in.v & !(open_in.v & open_in.s = s)
  ==>
  begin
    rx_in.v := true;
    rx_in.s := s;
    rx_in.tok := mac[s].tok;
    rx_in.ack := true;
    rx_in.gx := mac[s].gx;
    mac[s].rx_sent := true;
    if mac[s].txd_sent & !DUPLICATES then mac_idle(mac[s]); endif;
  end;

  rule "duplicate response"
    DUPLICATES & mac[s].active & mac[s].rx_sent & mac[s].txd_sent & !mac[s].dup_sent & !rx_in.v
  ==>
  begin
    rx_in.v := true;
    rx_in.s := s;
    rx_in.tok := mac[s].tok;
    rx_in.ack := true;
    rx_in.gx := mac[s].gx;
    mac[s].dup_sent := true;
    mac_idle(mac[s]);
  end;

  rule "abort"
    !aborted_once & sch[s].st = SC_FLIGHT & !abort_in.v
  ==>
  begin
    aborted_once := true;
    sch[s].st := SC_STOP;
    abort_in.v := true;
    abort_in.s := s;
  end;
end;

-- The frame table answers a claim, in any order
ruleset k: slot_t; t: boolean do
  rule "answer"
    ft[k][t].claimed & !rsp_in.v
  ==>
  begin
    rsp_in.v := true;
    rsp_in.slot := k;
    rsp_in.tx := t;
    rsp_in.gs := ft[k][t].gs;
    rsp_in.gx := ft[k][t].gx;
    ft[k][t].claimed := false;
    undefine ft[k][t].gs;
    undefine ft[k][t].gx;
  end;
end;

-- Start again once everything has ended
rule "restart"
  forall s: sess_t do (sch[s].st = SC_STOP | (sch[s].st = SC_IDLE & sch[s].xid = NEXCH)) &
    !mac[s].active endforall &
  forall i: slot_t do !d.sl[i].busy endforall &
  !d.r1v & !d.r2v & !open_in.v & !txd_in.v & !rx_in.v & !abort_in.v & !rsp_in.v &
  !d.reqv & !d.recv & !d.outv
==>
begin
  for s: sess_t do
    for x: xid_t do
      assert !opened[s][x] | recs[s][x] = 1 "exchange ended without a record";
    endfor;
  endfor;
  aborted_once := false;
  for s: sess_t do
    sch[s].st := SC_IDLE;
    sch[s].xid := 0;
    sch[s].tok := 0;
    clear_word(d.tbl[s]);
    for x: xid_t do
      opened[s][x] := false;
      recs[s][x] := 0;
    endfor;
  endfor;
  d.favor_rx := false;
end;

startstate
begin
  for s: sess_t do
    clear_word(d.tbl[s]);
    sch[s].st := SC_IDLE;
    sch[s].xid := 0;
    sch[s].tok := 0;
    mac_idle(mac[s]);
    for x: xid_t do
      opened[s][x] := false;
      recs[s][x] := 0;
    endfor;
  endfor;
  undefine d.rdata;
  for i: slot_t do
    free_slot(d.sl[i]);
    for t: boolean do
      undefine ft[i][t];
      ft[i][t].claimed := false;
    endfor;
  endfor;
  d.r1v := false;
  d.r1fresh := false;
  empty_cmd(d.r1cmd);
  undefine d.r1word;
  d.r2v := false;
  d.r2step := 0;
  empty_cmd(d.r2cmd);
  undefine d.r2word;
  d.favor_rx := false;
  d.abort_busy := false;
  d.reqv := false;
  undefine d.reqslot;
  undefine d.reqtx;
  undefine d.reqcancel;
  d.recv := false;
  undefine d.recslot;
  d.recsent := false;
  d.rsp_second := false;
  d.wrote := false;
  d.outv := false;
  undefine d.outslot;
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
  credits := NSLOT;
  aborted_once := false;
end;

-- Every slot in use was counted out of the credits
invariant "credits match the slots in use"
  credits + (open_in.v & !open_in.retry ? 1 : 0) +
    (d.sl[0].busy ? 1 : 0) + (d.sl[1].busy ? 1 : 0) + (d.sl[2].busy ? 1 : 0) = NSLOT;

-- A table word names only a slot of its own session
invariant "table names own slot"
  forall s: sess_t do
    d.tbl[s].xv -> (d.sl[d.tbl[s].xslot].busy & d.sl[d.tbl[s].xslot].s = s &
                    d.sl[d.tbl[s].xslot].xs != XS_END)
  endforall;

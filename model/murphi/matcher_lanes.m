-- Scrubwren matcher pipeline, initiator burst lanes and the lane stall

const
  NFRAMES: 3;          -- peer frames in the burst
  BYPASS: true;        -- stage 2 forwards its word to stage 1

type
  slot_t: 0..1;        -- the burst's primary (0) and secondary (1)
  fid_t: 0..NFRAMES;   -- peer frame number, 0 for none
  claim_t: enum { CL_NONE, CL_REQ, CL_OUT, CL_CANCEL };
  xstate_t: enum { XS_FREE, XS_WAIT, XS_REPORT, XS_END };
  status_t: enum { ST_COMPLETE, ST_NO_REPORT };
  cmdk_t: enum { C_OPEN, C_CLOSE, C_EVAL, C_FRAME, C_REPORT, C_REQ_ACK, C_ACK };
  step_t: enum { P_FOLLOW, P_DROP, P_OPEN };

  word_t: record
    xv: boolean;
    rv0: boolean;
    rslot0: slot_t;
    rv1: boolean;
    rslot1: slot_t;
    bv: boolean;
  end;

  slot_rec_t: record
    xs: xstate_t;
    fid: fid_t;           -- exchange, named by its peer frame
    request: boolean;
    txd_seen: boolean;
    txc: claim_t;
    rxc: claim_t;
    txj: boolean;
    rxj: boolean;
    report: boolean;
    local_done: boolean;
    expired: boolean;
    status: status_t;
    rec_pend: boolean;
    acc_pend: boolean;
    avg_pend: boolean;
    out_pend: boolean;
    finish: boolean;
    ev: boolean;
  end;

  cmd_t: record
    kind: cmdk_t;
    fid: fid_t;
    fu: fid_t;            -- follow-up for this frame, 0 for none
  end;

var
  tbl: word_t;
  rdata: word_t;
  sl: array [slot_t] of slot_rec_t;
  busy: boolean;        -- the burst holds both slots
  live: boolean;
  closed: boolean;
  count: 0..NFRAMES;
  newest: fid_t;
  oqv: boolean;
  r1v: boolean;
  r1fresh: boolean;
  r1cmd: cmd_t;
  r1word: word_t;
  r2v: boolean;
  r2step: step_t;
  r2cmd: cmd_t;
  r2word: word_t;
  reqv: boolean;
  reqslot: slot_t;
  reqtx: boolean;
  reqcancel: boolean;
  xferv: boolean;
  xferslot: slot_t;
  xferavg: boolean;
  outv: boolean;
  outslot: slot_t;
  fu_busy: boolean;     -- follow-up stamps held from issue until written
  fu_state: 0..2;       -- follow-up words still to write
  rsp_second: boolean;  -- an RX answer has written its first word
  wrote: boolean;       -- the data words were written a cycle ago

  -- Inputs
  open_in: boolean;
  close_in: boolean;
  close_busy: boolean;
  txd_in: record v: boolean; req: boolean; fid: fid_t; end;
  rx_in: record v: boolean; kind: cmdk_t; fid: fid_t; fu: fid_t; end;
  rsp_in: record v: boolean; slot: slot_t; tx: boolean; fid: fid_t; end;
  host_ready: boolean;

  -- Environment and ghosts
  ft: array [slot_t] of array [boolean] of record claimed: boolean; fid: fid_t; end;
  sent: fid_t;                      -- frames the peer has sent
  acked: array [fid_t] of boolean;  -- our acknowledgment reported
  reported: array [fid_t] of boolean;
  recs: array [fid_t] of 0..1;
  avgs: array [fid_t] of 0..1;
  locals: array [fid_t] of 0..1;
  burst_end: boolean;
  credits_back: boolean;
  phase_env: enum { E_IDLE, E_OPENED, E_LIVE, E_CLOSED, E_DONE };

procedure clear_slot(var r: slot_rec_t);
begin
  undefine r;
  r.xs := XS_FREE;
  r.txc := CL_NONE;
  r.rxc := CL_NONE;
  r.rec_pend := false;
  r.acc_pend := false;
  r.avg_pend := false;
  r.out_pend := false;
  r.finish := false;
  r.ev := false;
  r.request := false;
end;

function cancel_claim(c: claim_t; picked: boolean): claim_t;
begin
  if c = CL_REQ then
    if picked then return CL_CANCEL; else return CL_NONE; endif;
  elsif c = CL_OUT then
    return CL_CANCEL;
  endif;
  return c;
end;

procedure drop_ref(var w: word_t; k: slot_t);
begin
  if w.rv0 & w.rslot0 = k then
    w.rv0 := w.rv1;
    if w.rv1 then w.rslot0 := w.rslot1; else undefine w.rslot0; endif;
    w.rv1 := false;
    undefine w.rslot1;
  elsif w.rv1 & w.rslot1 = k then
    w.rv1 := false;
    undefine w.rslot1;
  endif;
end;

-- One clock edge
procedure cycle();
var
  w: word_t;
  w1: word_t;
  c: cmd_t;
  sc: cmd_t;
  can_issue: boolean;
  anyev: boolean;
  evk: slot_t;
  issue: boolean;
  take_open: boolean;
  take_close: boolean;
  take_eval: boolean;
  take_rx: boolean;
  take_txd: boolean;
  pickv: boolean;
  picks: slot_t;
  pickt: boolean;
  locked: boolean;
  stall: boolean;
  k: slot_t;
  lane: slot_t;
  hit: boolean;
  p_sl: array [slot_t] of slot_rec_t;
  p_reqv: boolean;
  p_reqslot: slot_t;
  p_reqtx: boolean;
  p_reqcancel: boolean;
  p_xferv: boolean;
  p_xferslot: slot_t;
  p_xferavg: boolean;
  p_outv: boolean;
  p_outslot: slot_t;
  retv: boolean;
  rets: slot_t;
  close_done: boolean;
  w_written: word_t;
  next_step: step_t;
  rx_blocked: boolean;
  rxfirst: boolean;
  p_fu_state: 0..2;
  p_wrote: boolean;
begin
  p_sl := sl;
  p_reqv := reqv;
  undefine p_reqslot; undefine p_reqtx; undefine p_reqcancel;
  if reqv then p_reqslot := reqslot; p_reqtx := reqtx; p_reqcancel := reqcancel; endif;
  p_xferv := xferv;
  undefine p_xferslot; undefine p_xferavg;
  if xferv then p_xferslot := xferslot; p_xferavg := xferavg; endif;
  p_outv := outv;
  undefine p_outslot;
  if outv then p_outslot := outslot; endif;
  close_done := false;
  stall := false;
  next_step := P_FOLLOW;
  undefine w_written;
  p_fu_state := fu_state;
  p_wrote := wrote;
  wrote := false;

  -- Stage 0 choice
  can_issue := !r2v;
  anyev := false;
  evk := 0;
  for i: slot_t do
    if p_sl[i].ev & !anyev then anyev := true; evk := i; endif;
  endfor;
  take_open := can_issue & oqv;
  take_close := can_issue & !oqv & !open_in & close_in & !close_busy;
  take_eval := can_issue & !oqv & !(close_in & !close_busy) & anyev;
  rx_blocked := rx_in.v & fu_busy & rx_in.fu != 0;
  take_rx := can_issue & !oqv & !(close_in & !close_busy) & !anyev & rx_in.v & !rx_blocked;
  take_txd := can_issue & !oqv & !(close_in & !close_busy) & !anyev & (!rx_in.v | rx_blocked) &
    txd_in.v;
  issue := take_open | take_close | take_eval | take_rx | take_txd;
  undefine c;
  if take_open then
    c.kind := C_OPEN; c.fid := 0; c.fu := 0;
  elsif take_close then
    c.kind := C_CLOSE; c.fid := 0; c.fu := 0;
  elsif take_eval then
    c.kind := C_EVAL; c.fid := evk; c.fu := 0;
  elsif take_rx then
    c.kind := rx_in.kind; c.fid := rx_in.fid; c.fu := rx_in.fu;
  elsif take_txd then
    if txd_in.req then c.kind := C_REQ_ACK; else c.kind := C_ACK; endif;
    c.fid := txd_in.fid; c.fu := 0;
  endif;
  if take_eval then sl[evk].ev := false; endif;

  -- Join request port
  pickv := false;
  picks := 0;
  pickt := false;
  if !p_reqv then
    for i: slot_t do
      if !pickv & (p_sl[i].txc = CL_REQ | p_sl[i].txc = CL_CANCEL) then
        pickv := true; picks := i; pickt := true;
      elsif !pickv & (p_sl[i].rxc = CL_REQ | p_sl[i].rxc = CL_CANCEL) then
        pickv := true; picks := i; pickt := false;
      endif;
    endfor;
  endif;
  if pickv then
    if pickt & p_sl[picks].txc = CL_REQ then sl[picks].txc := CL_OUT; endif;
    if !pickt & p_sl[picks].rxc = CL_REQ then sl[picks].rxc := CL_OUT; endif;
  endif;
  if p_reqv then
    if p_reqcancel then
      ft[p_reqslot][p_reqtx].claimed := false;
      undefine ft[p_reqslot][p_reqtx].fid;
      if p_reqtx then sl[p_reqslot].txc := CL_NONE; else sl[p_reqslot].rxc := CL_NONE; endif;
    else
      ft[p_reqslot][p_reqtx].claimed := true;
      ft[p_reqslot][p_reqtx].fid := p_sl[p_reqslot].fid;
    endif;
  endif;

  -- Join answer, held while follow-up words are written, and an RX answer that joins
  -- held one cycle to write its second word
  rxfirst := false;
  if rsp_in.v & p_fu_state = 0 then
    k := rsp_in.slot;
    rxfirst := !rsp_in.tx & p_sl[k].rxc = CL_OUT & p_sl[k].xs != XS_END & !rsp_second;
  endif;
  if rxfirst then
    rsp_second := true;
    wrote := true;
  elsif rsp_in.v & p_fu_state = 0 then
    rsp_second := false;
    k := rsp_in.slot;
    locked := (p_reqv & p_reqslot = k & p_reqtx = rsp_in.tx) | (pickv & picks = k & pickt = rsp_in.tx);
    if rsp_in.tx & (p_sl[k].txc = CL_OUT | p_sl[k].txc = CL_CANCEL) then
      if p_sl[k].txc = CL_OUT | !locked then sl[k].txc := CL_NONE; endif;
      if p_sl[k].txc = CL_OUT & p_sl[k].xs != XS_END then
        assert rsp_in.fid = p_sl[k].fid "t3 of another exchange";
        wrote := true;
        sl[k].txj := true;
        sl[k].ev := true;
      endif;
    elsif !rsp_in.tx & (p_sl[k].rxc = CL_OUT | p_sl[k].rxc = CL_CANCEL) then
      if p_sl[k].rxc = CL_OUT | !locked then sl[k].rxc := CL_NONE; endif;
      if p_sl[k].rxc = CL_OUT & p_sl[k].xs != XS_END then
        assert rsp_in.fid = p_sl[k].fid "t2 of another exchange";
        wrote := true;
        sl[k].rxj := true;
        sl[k].ev := true;
      endif;
    endif;
    rsp_in.v := false;
    undefine rsp_in.slot; undefine rsp_in.tx; undefine rsp_in.fid;
  endif;

  -- Record, acceptance and averaging share one port; the host takes a record when ready
  if p_xferv then
    k := p_xferslot;
    if p_xferavg then
      assert avgs[p_sl[k].fid] = 0 "second averaging transfer";
      assert recs[p_sl[k].fid] = 1 "averaging before the record";
      avgs[p_sl[k].fid] := 1;
      sl[k].avg_pend := false;
      xferv := false;
    elsif host_ready then
      assert recs[p_sl[k].fid] = 0 "second record for one exchange";
      recs[p_sl[k].fid] := 1;
      sl[k].rec_pend := false;
      sl[k].acc_pend := true;
      xferv := false;
    endif;
  endif;
  -- The host accepts a record as it takes it
  for i: slot_t do
    if p_sl[i].acc_pend then
      sl[i].acc_pend := false;
      sl[i].avg_pend := true;
    endif;
  endfor;
  if p_outv then
    k := p_outslot;
    if p_sl[k].finish then
      assert !burst_end "second burst end";
      for f: fid_t do
        assert f = 0 | f > count | (recs[f] = 1 & avgs[f] = 1) "burst end before an exchange ended";
      endfor;
      burst_end := true;
    else
      assert locals[p_sl[k].fid] = 0 "second local outcome";
      locals[p_sl[k].fid] := 1;
    endif;
    sl[k].out_pend := false;
    outv := false;
  endif;

  -- Stage 2
  if r2v then
    w := r2word;
    sc := r2cmd;
    switch sc.kind
    case C_OPEN:
      w.xv := true;
      w.bv := true;
    case C_CLOSE:
      close_done := true;
      if w.bv then
        closed := true;
        sl[0].ev := true;
      endif;
    case C_REQ_ACK:
      if w.xv & p_sl[0].xs = XS_WAIT & p_sl[0].request then
        sl[0].xs := XS_FREE;
        sl[0].request := false;
        live := true;
        w.xv := false;
        sl[0].ev := true;
      endif;
    case C_ACK:
      hit := false;
      if w.rv0 & p_sl[w.rslot0].xs = XS_WAIT & p_sl[w.rslot0].fid = sc.fid & !p_sl[w.rslot0].txd_seen then
        hit := true; lane := w.rslot0;
      elsif w.rv1 & p_sl[w.rslot1].xs = XS_WAIT & p_sl[w.rslot1].fid = sc.fid &
            !p_sl[w.rslot1].txd_seen then
        hit := true; lane := w.rslot1;
      endif;
      if hit then
        sl[lane].txd_seen := true;
        sl[lane].txc := CL_REQ;
      endif;
    case C_EVAL:
      k := sc.fid;
      if !busy then
        -- a check for a slot that has since been freed does nothing
      elsif p_sl[k].xs = XS_WAIT & p_sl[k].expired then
        sl[k].xs := XS_END;
        sl[k].status := ST_NO_REPORT;
        sl[k].rec_pend := true;
        sl[k].txc := cancel_claim(sl[k].txc, pickv & picks = k & pickt);
        sl[k].rxc := cancel_claim(sl[k].rxc, pickv & picks = k & !pickt);
        if !p_sl[k].local_done then sl[k].out_pend := true; endif;
        drop_ref(w, k);
      elsif p_sl[k].xs = XS_REPORT & p_sl[k].expired then
        sl[k].xs := XS_END;
        sl[k].status := ST_NO_REPORT;
        sl[k].rec_pend := true;
        drop_ref(w, k);
      elsif p_sl[k].xs = XS_WAIT & p_sl[k].txj & p_sl[k].rxj &
            p_sl[k].txc = CL_NONE & p_sl[k].rxc = CL_NONE then
        sl[k].out_pend := true;
        if p_sl[k].report then
          sl[k].xs := XS_END;
          sl[k].status := ST_COMPLETE;
          sl[k].rec_pend := true;
          drop_ref(w, k);
        else
          sl[k].xs := XS_REPORT;
          sl[k].local_done := true;
          sl[k].expired := false;
        endif;
      elsif k = 0 & closed & !p_sl[0].finish & p_sl[0].xs = XS_FREE & p_sl[1].xs = XS_FREE then
        sl[0].xs := XS_END;
        sl[0].finish := true;
        sl[0].out_pend := true;
        w.bv := false;
      endif;
    else
      if sc.fu != 0 & r2step = P_FOLLOW then
        -- Follow-up first, once, and a frame takes its next step in the next cycle
        hit := false;
        if w.rv0 & (p_sl[w.rslot0].xs = XS_WAIT | p_sl[w.rslot0].xs = XS_REPORT) &
           p_sl[w.rslot0].fid = sc.fu & !p_sl[w.rslot0].report then
          hit := true; lane := w.rslot0;
        elsif w.rv1 & (p_sl[w.rslot1].xs = XS_WAIT | p_sl[w.rslot1].xs = XS_REPORT) &
              p_sl[w.rslot1].fid = sc.fu & !p_sl[w.rslot1].report then
          hit := true; lane := w.rslot1;
        endif;
        if hit then
          sl[lane].report := true;
          fu_state := 1;
          if p_sl[lane].xs = XS_REPORT then
            sl[lane].xs := XS_END;
            sl[lane].status := ST_COMPLETE;
            sl[lane].rec_pend := true;
            drop_ref(w, lane);
          endif;
        else
          fu_busy := false;
        endif;
        if sc.kind = C_FRAME then
          stall := true;
          next_step := P_DROP;
        endif;
      elsif sc.kind = C_FRAME & w.bv & live & !closed & count < NFRAMES then
        if w.rv0 & w.rv1 & r2step != P_OPEN then
          -- The older open exchange ends in a step of its own
          k := w.rslot0;
          sl[k].xs := XS_END;
          sl[k].status := ST_NO_REPORT;
          sl[k].rec_pend := true;
          sl[k].txc := cancel_claim(sl[k].txc, pickv & picks = k & pickt);
          sl[k].rxc := cancel_claim(sl[k].rxc, pickv & picks = k & !pickt);
          if !p_sl[k].local_done then sl[k].out_pend := true; endif;
          drop_ref(w, k);
          stall := true;
          next_step := P_OPEN;
        else
          if w.rv0 & w.rslot0 = 0 then
            lane := 1;
          elsif w.rv0 then
            lane := 0;
          elsif p_sl[0].xs = XS_FREE then
            lane := 0;
          else
            lane := 1;
          endif;
          if p_sl[lane].xs != XS_FREE then
            stall := true;
            next_step := P_OPEN;
          else
            sl[lane].xs := XS_WAIT;
            sl[lane].fid := sc.fid;
            sl[lane].request := false;
            sl[lane].txd_seen := false;
            sl[lane].txc := CL_NONE;
            sl[lane].rxc := CL_REQ;
            sl[lane].txj := false;
            sl[lane].rxj := false;
            sl[lane].report := false;
            sl[lane].local_done := false;
            sl[lane].expired := false;
            if w.rv0 then
              w.rv1 := true; w.rslot1 := lane;
            else
              w.rv0 := true; w.rslot0 := lane;
            endif;
            count := count + 1;
            newest := sc.fid;
          endif;
        endif;
      endif;
    endswitch;
    tbl := w;
    w_written := w;
  endif;

  -- Write the follow-up words, one a cycle
  if p_fu_state = 1 then
    fu_state := 2;
    wrote := true;
  elsif p_fu_state = 2 then
    fu_state := 0;
    fu_busy := false;
    wrote := true;
  endif;

  -- Retire one finished slot
  retv := false;
  rets := 0;
  for i: slot_t do
    if !retv & p_sl[i].xs = XS_END & !p_sl[i].rec_pend & !p_sl[i].acc_pend & !p_sl[i].avg_pend &
       !p_sl[i].out_pend & p_sl[i].txc = CL_NONE & p_sl[i].rxc = CL_NONE then
      retv := true; rets := i;
    endif;
  endfor;
  if retv then
    if p_sl[rets].finish then
      assert !credits_back "credits returned twice";
      credits_back := true;
      busy := false;
      clear_slot(sl[0]);
      clear_slot(sl[1]);
    else
      clear_slot(sl[rets]);
      sl[0].ev := true;
    endif;
  endif;

  -- Lock the next transfers, never while the data words are being written
  if !p_xferv & p_fu_state = 0 & !p_wrote then
    for i: slot_t do
      if !xferv & p_sl[i].avg_pend then
        xferv := true; xferslot := i; xferavg := true;
      endif;
    endfor;
    for i: slot_t do
      if !xferv & p_sl[i].xs = XS_END & p_sl[i].rec_pend then
        xferv := true; xferslot := i; xferavg := false;
      endif;
    endfor;
  endif;
  if !xferv then undefine xferslot; undefine xferavg; endif;
  if !p_outv then
    for i: slot_t do
      if !outv & p_sl[i].out_pend then outv := true; outslot := i; endif;
    endfor;
  endif;
  if !outv then undefine outslot; endif;
  if p_reqv then
    reqv := false;
    undefine reqslot; undefine reqtx; undefine reqcancel;
  elsif pickv then
    reqv := true;
    reqslot := picks;
    reqtx := pickt;
    if pickt then reqcancel := p_sl[picks].txc = CL_CANCEL;
    else reqcancel := p_sl[picks].rxc = CL_CANCEL; endif;
  endif;

  -- Open pulse
  if take_open then oqv := false; endif;
  if open_in then
    busy := true;
    sl[0].xs := XS_WAIT;
    sl[0].request := true;
    sl[0].fid := 0;
    oqv := true;
    open_in := false;
  endif;

  -- Stage 1 word with the bypass, and the pipeline
  undefine w1;
  if r1v then
    if r1fresh then w1 := rdata; else w1 := r1word; endif;
    if BYPASS & r2v then w1 := w_written; endif;
  endif;
  if r2v & stall then
    r2step := next_step;
    r2word := w_written;
    if r1v then r1word := w1; r1fresh := false; endif;
  else
    r2v := r1v;
    r2step := P_FOLLOW;
    if r1v then r2cmd := r1cmd; r2word := w1; else undefine r2cmd; undefine r2word; endif;
    r1v := issue;
    r1fresh := issue;
    undefine r1word;
    if issue then r1cmd := c; rdata := tbl; else undefine r1cmd; undefine rdata; endif;
  endif;

  -- Inputs taken
  if take_rx & rx_in.fu != 0 then fu_busy := true; endif;
  if take_rx then
    rx_in.v := false; undefine rx_in.kind; undefine rx_in.fid; undefine rx_in.fu;
  endif;
  if take_txd then
    txd_in.v := false; undefine txd_in.req; undefine txd_in.fid;
  endif;
  if take_close then close_busy := true; endif;
  if close_done then close_busy := false; close_in := false; endif;
end;

rule "clock"
  true
==>
begin
  cycle();
end;

-- The host takes or holds records
rule "host toggles ready"
  true
==>
begin
  host_ready := !host_ready;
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
  phase_env = E_OPENED & !open_in & !oqv & !txd_in.v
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
    phase_env = E_LIVE & sent < NFRAMES & !rx_in.v & !txd_in.v & !oqv
  ==>
  begin
    sent := sent + 1;
    rx_in.v := true;
    rx_in.kind := C_FRAME;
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
    f <= sent & !acked[f] & !txd_in.v
  ==>
  begin
    acked[f] := true;
    txd_in.v := true;
    txd_in.req := false;
    txd_in.fid := f;
  end;
end;

-- The scheduler closes the burst once every frame has its local outcome
rule "close"
  phase_env = E_LIVE & sent = NFRAMES & !close_in &
  forall f: fid_t do f = 0 | locals[f] = 1 | recs[f] = 1 endforall
==>
begin
  close_in := true;
  phase_env := E_CLOSED;
end;

-- The last report arrives after the close, or never
rule "last report"
  phase_env = E_CLOSED & !close_in & !rx_in.v & !reported[NFRAMES]
==>
begin
  rx_in.v := true;
  rx_in.kind := C_REPORT;
  rx_in.fid := 0;
  rx_in.fu := NFRAMES;
  reported[NFRAMES] := true;
end;

-- The report timeout of a waiting exchange runs out
ruleset k: slot_t do
  rule "report timeout"
    sl[k].xs = XS_REPORT & !sl[k].expired
  ==>
  begin
    sl[k].expired := true;
    sl[k].ev := true;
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

rule "finished"
  burst_end & credits_back & phase_env != E_DONE
==>
begin
  for f: fid_t do
    if f != 0 then
      assert recs[f] = 1 & avgs[f] = 1 & locals[f] = 1 "frame without its record, average or outcome";
    endif;
  endfor;
  phase_env := E_DONE;
end;

rule "restart"
  phase_env = E_DONE
==>
begin
  phase_env := E_IDLE;
  sent := 0;
  count := 0;
  live := false;
  closed := false;
  burst_end := false;
  credits_back := false;
  undefine newest;
  for f: fid_t do
    acked[f] := (f = 0);
    reported[f] := (f = 0);
    recs[f] := 0;
    avgs[f] := 0;
    locals[f] := 0;
  endfor;
end;

startstate
begin
  tbl.xv := false; tbl.rv0 := false; tbl.rv1 := false; tbl.bv := false;
  undefine tbl.rslot0; undefine tbl.rslot1;
  undefine rdata;
  for i: slot_t do
    clear_slot(sl[i]);
    for t: boolean do
      ft[i][t].claimed := false;
      undefine ft[i][t].fid;
    endfor;
  endfor;
  busy := false; live := false; closed := false; count := 0; undefine newest;
  oqv := false;
  r1v := false; r1fresh := false; undefine r1cmd; undefine r1word;
  r2v := false; r2step := P_FOLLOW; undefine r2cmd; undefine r2word;
  fu_busy := false; fu_state := 0; rsp_second := false; wrote := false;
  reqv := false; undefine reqslot; undefine reqtx; undefine reqcancel;
  xferv := false; undefine xferslot; undefine xferavg;
  outv := false; undefine outslot;
  open_in := false; close_in := false; close_busy := false;
  txd_in.v := false; undefine txd_in.req; undefine txd_in.fid;
  rx_in.v := false; undefine rx_in.kind; undefine rx_in.fid; undefine rx_in.fu;
  rsp_in.v := false; undefine rsp_in.slot; undefine rsp_in.tx; undefine rsp_in.fid;
  host_ready := false;
  sent := 0;
  for f: fid_t do
    acked[f] := (f = 0);
    reported[f] := (f = 0);
    recs[f] := 0;
    avgs[f] := 0;
    locals[f] := 0;
  endfor;
  burst_end := false;
  credits_back := false;
  phase_env := E_IDLE;
end;

-- The table names only open exchanges of the burst
invariant "table names open lanes"
  (tbl.rv0 -> (sl[tbl.rslot0].xs = XS_WAIT | sl[tbl.rslot0].xs = XS_REPORT)) &
  (tbl.rv1 -> (sl[tbl.rslot1].xs = XS_WAIT | sl[tbl.rslot1].xs = XS_REPORT)) &
  ((tbl.rv0 & tbl.rv1) -> tbl.rslot0 != tbl.rslot1);

-- Scrubwren matcher pipeline, one initiator burst in its two lanes

const
  NFRAMES: 3;          -- peer frames in the burst, and its exchange limit
  BYPASS: true;        -- stage 2 forwards the table word it writes to stage 1
  LANE_STALL: true;    -- a frame repeats its lane step until the lane is free
  ACK_FIRST: true;     -- our acknowledgment may be reported before its frame
  EXCHANGE_ORDER: false; -- check that transfers and records leave in exchange order
  TRANSFER_ORDER: false; -- check that records leave in the order of their transfers

type
  slot_t: 0..1;        -- the burst's primary (0) and secondary (1)
  fid_t: 0..NFRAMES;   -- peer frame number and token, 0 for the burst request
  phase_t: 0..2;
  claim_t: enum { CL_NONE, CL_REQ, CL_OUT, CL_CANCEL };
  xstate_t: enum { XS_FREE, XS_WAIT, XS_REPORT, XS_END };
  status_t: enum { ST_COMPLETE, ST_NO_REPORT };
  cmdk_t: enum { C_OPEN, C_CLOSE, C_EVAL, C_FRAME, C_REPORT, C_REQ_ACK, C_ACK };

  word_t: record
    xv: boolean;
    xslot: slot_t;
    rv0: boolean;
    rslot0: slot_t;
    rv1: boolean;
    rslot1: slot_t;
    bv: boolean;
  end;

  burst_t: record
    used: boolean;
    live: boolean;
    closed: boolean;
    count: 0..NFRAMES;
    newest: fid_t;
    ack_v: boolean;
    ack_fid: fid_t;
  end;

  slot_rec_t: record
    -- slot word, written by stage 2 alone
    xs: xstate_t;
    primary: boolean;
    request: boolean;
    finish: boolean;
    fid: fid_t;
    txd_seen: boolean;
    report_seen: boolean;
    local_done: boolean;
    status: status_t;
    -- flags, each with its own set and clear
    busy: boolean;
    active: boolean;
    ev: boolean;
    expired: boolean;
    rec_pend: boolean;
    acc_pend: boolean;
    avg_pend: boolean;
    out_pend: boolean;
    txc: claim_t;
    rxc: claim_t;
    tx_early: boolean;
    rx_early: boolean;
    txj: boolean;
    rxj: boolean;
  end;

  cmd_t: record
    kind: cmdk_t;
    slot: slot_t;
    fid: fid_t;
    fu: fid_t;            -- follow-up for this frame, 0 for none
  end;

var
  tbl: word_t;
  burst: burst_t;
  sl: array [slot_t] of slot_rec_t;
  head_v: boolean;
  open_busy: boolean;
  rdata: word_t;
  r1v: boolean;
  r1fresh: boolean;
  r1cmd: cmd_t;
  r1word: word_t;
  r2v: boolean;
  r2phase: phase_t;
  r2cmd: cmd_t;
  r2word: word_t;
  favor_rx: boolean;
  close_busy: boolean;
  cand_v: boolean;
  cand_slot: slot_t;
  cand_tx: boolean;
  reqv: boolean;
  reqslot: slot_t;
  reqtx: boolean;
  reqcancel: boolean;
  fu_busy: boolean;
  fu_state: 0..2;
  rsp_second: boolean;
  wq: boolean;
  xlock: boolean;
  xslot: slot_t;
  xavg: boolean;
  xsent: boolean;
  rnext: 0..4;
  olock: boolean;
  oslot: slot_t;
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
  rx_in: record v: boolean; kind: cmdk_t; fid: fid_t; fu: fid_t; end;
  rsp_in: record v: boolean; slot: slot_t; tx: boolean; fid: fid_t; end;
  mark_in: record v: boolean; slot: slot_t; end;
  accept_in: boolean;
  host_ready: boolean;
  floor_in: record v: boolean; flag: boolean; fid: fid_t; end;

  -- Environment and ghosts
  ft: array [slot_t] of array [boolean] of record claimed: boolean; fid: fid_t; end;
  sent: fid_t;                      -- frames the peer has sent
  acked: array [fid_t] of boolean;  -- our acknowledgment reported
  reported: array [fid_t] of boolean;
  recs: array [fid_t] of 0..1;
  avgs: array [fid_t] of 0..1;
  locals: array [fid_t] of 0..1;
  unaccepted: 0..2;
  aq: array [0..1] of fid_t;        -- transfers the averaging unit has not answered
  aqn: 0..2;
  flags: array [fid_t] of boolean;  -- floor flag answered for each exchange
  tq: array [0..1] of fid_t;        -- exchanges averaged and not yet recorded, in transfer order
  tqn: 0..2;
  burst_end: boolean;
  credits_back: boolean;
  phase_env: enum { E_IDLE, E_OPENED, E_LIVE, E_CLOSED, E_DONE };

function xst(r: slot_rec_t): xstate_t;
begin
  if r.busy & r.active then return r.xs; endif;
  return XS_FREE;
end;

procedure clear_slot(var r: slot_rec_t);
begin
  undefine r;
  r.busy := false;
  r.active := false;
  r.ev := false;
  r.expired := false;
  r.rec_pend := false;
  r.acc_pend := false;
  r.avg_pend := false;
  r.out_pend := false;
  r.txc := CL_NONE;
  r.rxc := CL_NONE;
  r.tx_early := false;
  r.rx_early := false;
  r.txj := false;
  r.rxj := false;
end;

-- A lane that retires keeps its burst, its other fields wait for the next frame
procedure clear_lane(var r: slot_rec_t);
var primary: boolean;
    ev: boolean;
begin
  primary := r.primary;
  ev := r.ev;
  clear_slot(r);
  r.busy := true;
  r.primary := primary;
  r.finish := false;
  r.ev := ev;
end;

function cancel_claim(c: claim_t): claim_t;
begin
  if c = CL_REQ then return CL_NONE; endif;
  if c = CL_OUT then return CL_CANCEL; endif;
  return c;
end;

procedure clear_word(var w: word_t);
begin
  w.xv := false; undefine w.xslot;
  w.rv0 := false; undefine w.rslot0;
  w.rv1 := false; undefine w.rslot1;
  w.bv := false;
end;

procedure drop_lane(var w: word_t; first: boolean);
begin
  if first then
    w.rv0 := w.rv1;
    if w.rv1 then w.rslot0 := w.rslot1; else undefine w.rslot0; endif;
  endif;
  w.rv1 := false;
  undefine w.rslot1;
end;

procedure drop_ref(var w: word_t; k: slot_t);
begin
  if w.rv0 then
    if w.rslot0 = k then drop_lane(w, true); return; endif;
  endif;
  if w.rv1 then
    if w.rslot1 = k then drop_lane(w, false); endif;
  endif;
end;

-- One clock edge
procedure cycle();
var
  p_sl: array [slot_t] of slot_rec_t;
  p_burst: burst_t;
  w: word_t;
  w1: word_t;
  c: cmd_t;
  sc: cmd_t;
  can_issue: boolean;
  internal: boolean;
  anyev: boolean;
  evk: slot_t;
  issue: boolean;
  take_open: boolean;
  take_close: boolean;
  take_eval: boolean;
  take_rx: boolean;
  take_txd: boolean;
  rx_blocked: boolean;
  pickv: boolean;
  k: slot_t;
  lane: slot_t;
  hit: boolean;
  hit0: boolean;
  stall: boolean;
  next_phase: phase_t;
  open_done: boolean;
  close_done: boolean;
  s2_write: boolean;
  tgt: slot_t;
  tx_ask: boolean;
  tx_cancel: boolean;
  tx_clear: boolean;
  rx_ask: boolean;
  rx_cancel: boolean;
  restart: boolean;
  eval_set: boolean;
  fu_hit: boolean;
  follow_step: boolean;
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
  we: boolean;
  retv: boolean;
  rets: slot_t;
  choose: boolean;
  found: boolean;
  keep_owner: boolean;
  lane_free: boolean;
  accept: boolean;
  partner: slot_t;
  tx_open: array [slot_t] of boolean;
  rx_open: array [slot_t] of boolean;
  any_open: boolean;
  cand_new: slot_t;
  jk: slot_t;
  p_fu_state: 0..2;
  p_rsp_second: boolean;
  p_xlock: boolean;
  p_fseen: array [slot_t] of boolean;
  p_fbit: array [slot_t] of boolean;
  f: fid_t;
begin
  p_xlock := xlock;
  p_fseen := fseen;
  p_fbit := fbit;
  p_sl := sl;
  p_burst := burst;
  p_fu_state := fu_state;
  p_rsp_second := rsp_second;
  open_done := false;
  close_done := false;
  stall := false;
  next_phase := 0;
  s2_write := false;
  tgt := 0;
  tx_ask := false; tx_cancel := false; tx_clear := false; rx_ask := false; rx_cancel := false;
  restart := false;
  eval_set := false;
  fu_hit := false;
  follow_step := false;
  we := false;

  -- Stage 0
  can_issue := !r2v;
  anyev := false;
  evk := 0;
  for i: slot_t do
    if p_sl[i].ev & !anyev then anyev := true; evk := i; endif;
  endfor;
  internal := (head_v & !open_busy) | (close_in & !close_busy);
  take_open := can_issue & head_v & !open_busy;
  take_close := can_issue & !(head_v & !open_busy) & !open_in & close_in & !close_busy;
  take_eval := can_issue & !internal & anyev;
  rx_blocked := false;
  if rx_in.v then rx_blocked := fu_busy & rx_in.fu != 0; endif;
  take_rx := rx_in.v & can_issue & !internal & !anyev & !rx_blocked & (!txd_in.v | favor_rx);
  take_txd := txd_in.v & can_issue & !internal & !anyev & (!rx_in.v | rx_blocked | !favor_rx);
  issue := take_open | take_close | take_eval | take_rx | take_txd;
  undefine c;
  if take_open then
    c.kind := C_OPEN;
  elsif take_close then
    c.kind := C_CLOSE;
  elsif take_eval then
    c.kind := C_EVAL; c.slot := evk;
  elsif take_rx then
    c.kind := rx_in.kind; c.fid := rx_in.fid; c.fu := rx_in.fu;
  elsif take_txd then
    if txd_in.req then c.kind := C_REQ_ACK; else c.kind := C_ACK; endif;
    c.fid := txd_in.fid;
  endif;
  if take_eval then sl[evk].ev := false; endif;

  -- Join request port
  pickv := false;
  if !reqv & cand_v then
    k := cand_slot;
    if cand_tx then
      pickv := p_sl[k].txc = CL_REQ | p_sl[k].txc = CL_CANCEL;
    else
      pickv := p_sl[k].rxc = CL_REQ | p_sl[k].rxc = CL_CANCEL;
    endif;
  endif;
  if pickv then
    k := cand_slot;
    if cand_tx & p_sl[k].txc = CL_REQ then sl[k].txc := CL_OUT; endif;
    if !cand_tx & p_sl[k].rxc = CL_REQ then sl[k].rxc := CL_OUT; endif;
  endif;
  if reqv then
    k := reqslot;
    if reqcancel then
      ft[k][reqtx].claimed := false;
      undefine ft[k][reqtx].fid;
      if reqtx then sl[k].txc := CL_NONE; else sl[k].rxc := CL_NONE; endif;
    else
      assert !ft[k][reqtx].claimed "claim ahead of the cancel of the last one";
      ft[k][reqtx].claimed := true;
      ft[k][reqtx].fid := p_sl[k].fid;
    endif;
  endif;

  -- Join answers, held while follow-up words are written and for an RX join's first word
  hold := p_fu_state != 0;
  tx_hit := false; rx_hit := false; tx_join := false; rx_join := false;
  locked_tx := false; locked_rx := false;
  jk := 0;
  if rsp_in.v then
    k := rsp_in.slot;
    jk := k;
    locked_tx := (reqv & reqtx & reqslot = k) | (pickv & cand_tx & cand_slot = k);
    locked_rx := (reqv & !reqtx & reqslot = k) | (pickv & !cand_tx & cand_slot = k);
    sent_tx := !(reqv & reqtx & reqslot = k & !reqcancel) & !p_sl[k].tx_early;
    sent_rx := !(reqv & !reqtx & reqslot = k & !reqcancel) & !p_sl[k].rx_early;
    tx_hit := rsp_in.tx & sent_tx & (p_sl[k].txc = CL_OUT | p_sl[k].txc = CL_CANCEL);
    rx_hit := !rsp_in.tx & sent_rx & (p_sl[k].rxc = CL_OUT | p_sl[k].rxc = CL_CANCEL);
    tx_join := tx_hit & p_sl[k].txc = CL_OUT & xst(p_sl[k]) != XS_END;
    rx_join := !tx_hit & rx_hit & p_sl[k].rxc = CL_OUT & xst(p_sl[k]) != XS_END;
  endif;
  rx_first := rsp_in.v & rx_join & !p_rsp_second & !hold;
  take := rsp_in.v & !hold & !rx_first;
  if rx_first then
    rsp_second := true;
    we := true;
  elsif take then
    rsp_second := false;
    k := rsp_in.slot;
    if tx_hit then
      if p_sl[k].txc = CL_OUT | !locked_tx then sl[k].txc := CL_NONE; endif;
    elsif rx_hit then
      if p_sl[k].rxc = CL_OUT | !locked_rx then sl[k].rxc := CL_NONE; endif;
    endif;
    if tx_join then
      assert rsp_in.fid = p_sl[k].fid "t3 of another exchange";
      sl[k].txj := true;
      sl[k].ev := true;
      we := true;
    endif;
    if rx_join then
      assert rsp_in.fid = p_sl[k].fid "t2 of another exchange";
      sl[k].rxj := true;
      sl[k].ev := true;
      we := true;
    endif;
  endif;
  if take then
    for i: slot_t do sl[i].tx_early := false; sl[i].rx_early := false; endfor;
  endif;
  if reqv & !reqcancel then
    if reqtx then sl[reqslot].tx_early := rsp_in.v & !take;
    else sl[reqslot].rx_early := rsp_in.v & !take; endif;
  endif;
  if take then
    rsp_in.v := false; undefine rsp_in.slot; undefine rsp_in.tx; undefine rsp_in.fid;
  endif;

  -- Take the floor answer for the oldest averaged slot
  if floor_in.v then
    assert fqn > 0 "floor answer with no transfer waiting";
    k := fq[0];
    assert p_sl[k].busy & p_sl[k].avg_pend & p_sl[k].fid = floor_in.fid "floor answer kept with another exchange";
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

  -- Averaging goes first, and the record waits for its floor answer and the host
  if xlock & rnext = 4 & !xsent then
    k := xslot;
    f := p_sl[k].fid;
    if xavg then
      assert avgs[f] = 0 "second averaging transfer";
      assert recs[f] = 0 "averaging after the record";
      if EXCHANGE_ORDER then
        for g: fid_t do
          assert g <= f | avgs[g] = 0 "averaging transfers out of exchange order";
        endfor;
      endif;
      avgs[f] := 1;
      sl[k].avg_pend := true;
      fq[fqn] := k;
      fqn := fqn + 1;
      aq[aqn] := f;
      aqn := aqn + 1;
      tq[tqn] := f;
      tqn := tqn + 1;
      xsent := true;
    elsif host_ready then
      assert recs[f] = 0 "second record for one exchange";
      assert avgs[f] = 1 "record before its averaging transfer";
      assert p_fseen[k] "record before its floor answer";
      assert p_fbit[k] = flags[f] "record with another exchange's floor flag";
      if EXCHANGE_ORDER then
        for g: fid_t do
          assert g <= f | recs[g] = 0 "records out of exchange order";
        endfor;
      endif;
      if TRANSFER_ORDER then
        assert tq[0] = f "records out of transfer order";
      endif;
      if tqn = 1 then
        undefine tq[0];
      elsif tq[0] = f then
        tq[0] := tq[1];
      endif;
      undefine tq[1];
      tqn := tqn - 1;
      recs[f] := 1;
      sl[k].rec_pend := false;
      sl[k].avg_pend := false;
      sl[k].acc_pend := true;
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
    undefine xavg;
    rnext := 0;
  elsif xlock then
    rnext := rnext + 1;
  endif;

  -- The host's acceptance reaches the oldest record a cycle after its pulse
  if acc_pop then
    k := accq[0];
    sl[k].acc_pend := false;
    if accn = 2 then accq[0] := accq[1]; else undefine accq[0]; endif;
    undefine accq[1];
    accn := accn - 1;
    acc_pop := false;
  endif;
  if accept_in then
    acc_pop := true;
    accept_in := false;
  endif;

  -- Outcomes, always taken
  if olock then
    k := oslot;
    assert p_sl[k].busy & p_sl[k].out_pend "outcome of a slot with none to give";
    if p_sl[k].finish then
      assert !burst_end "second burst end";
      for f: fid_t do
        assert f = 0 | f > p_burst.count | (recs[f] = 1 & avgs[f] = 1) "burst end before an exchange ended";
      endfor;
      assert unaccepted = 0 & !accept_in & !acc_pop "burst end before a record was accepted";
      burst_end := true;
    else
      assert locals[p_sl[k].fid] = 0 "second local outcome";
      locals[p_sl[k].fid] := 1;
    endif;
    sl[k].out_pend := false;
  endif;

  -- Stage 2
  if r2v then
    w := r2word;
    sc := r2cmd;
    switch sc.kind
    case C_OPEN:
      s2_write := true;
      if r2phase = 0 then
        -- the primary and the burst entry first, then the secondary
        tgt := 0;
        sl[0].xs := XS_WAIT;
        sl[0].active := true;
        sl[0].primary := true;
        sl[0].request := true;
        sl[0].finish := false;
        sl[0].fid := 0;
        sl[0].txd_seen := false;
        sl[0].report_seen := false;
        sl[0].local_done := false;
        restart := true;
        burst.used := true;
        burst.live := false;
        burst.closed := false;
        burst.count := 0;
        burst.newest := 0;
        burst.ack_v := false;
        undefine burst.ack_fid;
        stall := true;
        next_phase := 1;
      else
        tgt := 1;
        sl[1].xs := XS_FREE;
        sl[1].active := false;
        sl[1].primary := false;
        sl[1].request := false;
        sl[1].finish := false;
        sl[0].busy := true;
        sl[1].busy := true;
        assert !w.xv "second exchange of one session in flight";
        w.xv := true; w.xslot := 0;
        w.bv := true;
        open_done := true;
      endif;
    case C_CLOSE:
      close_done := true;
      if w.bv & p_sl[0].busy & p_sl[0].primary then
        s2_write := true;
        tgt := 0;
        burst.closed := true;
        eval_set := true;
      endif;
    case C_REQ_ACK:
      if w.xv then
        k := w.xslot;
        if xst(p_sl[k]) = XS_WAIT & p_sl[k].fid = 0 & !p_sl[k].txd_seen then
          s2_write := true;
          tgt := k;
          restart := true;
          sl[k].txd_seen := true;
          sl[k].xs := XS_FREE;
          sl[k].active := false;
          sl[k].request := false;
          burst.live := true;
          w.xv := false;
          undefine w.xslot;
          eval_set := true;
        endif;
      endif;
    case C_ACK:
      hit := false;
      if w.rv0 then
        k := w.rslot0;
        if xst(p_sl[k]) = XS_WAIT & p_sl[k].fid = sc.fid & !p_sl[k].txd_seen then hit := true; lane := k; endif;
      endif;
      if !hit & w.rv1 then
        k := w.rslot1;
        if xst(p_sl[k]) = XS_WAIT & p_sl[k].fid = sc.fid & !p_sl[k].txd_seen then hit := true; lane := k; endif;
      endif;
      if hit then
        s2_write := true;
        tgt := lane;
        restart := true;
        sl[lane].txd_seen := true;
        tx_ask := true;
      elsif w.bv & p_burst.live & !p_burst.closed & (p_burst.count = 0 | sc.fid > p_burst.newest) then
        -- an acknowledgment that overtook its frame waits in the burst
        burst.ack_v := true;
        burst.ack_fid := sc.fid;
      endif;
    case C_EVAL:
      k := sc.slot;
      tgt := k;
      s2_write := true;
      partner := 1 - k;
      if p_sl[k].busy then
        if xst(p_sl[k]) = XS_REPORT & p_sl[k].expired then
          sl[k].xs := XS_END;
          sl[k].status := ST_NO_REPORT;
          sl[k].rec_pend := true;
          tx_cancel := true; rx_cancel := true;
          drop_ref(w, k);
        elsif xst(p_sl[k]) = XS_WAIT & p_sl[k].txj & p_sl[k].rxj &
              p_sl[k].txc = CL_NONE & p_sl[k].rxc = CL_NONE then
          if p_sl[k].report_seen then
            sl[k].xs := XS_END;
            sl[k].status := ST_COMPLETE;
            sl[k].rec_pend := true;
            tx_cancel := true; rx_cancel := true;
            if !p_sl[k].local_done then sl[k].out_pend := true; endif;
            drop_ref(w, k);
          else
            sl[k].xs := XS_REPORT;
            sl[k].local_done := true;
            sl[k].out_pend := true;
            restart := true;
          endif;
        elsif p_sl[k].primary & p_burst.closed & !p_sl[k].finish & xst(p_sl[k]) = XS_FREE &
              xst(p_sl[partner]) = XS_FREE then
          sl[k].xs := XS_END;
          sl[k].active := true;
          sl[k].finish := true;
          sl[k].out_pend := true;
          w.bv := false;
        endif;
      endif;
    else
      -- Peer frames and reports: the follow-up first, once
      if sc.fu != 0 & r2phase = 0 then
        follow_step := true;
        hit := false;
        hit0 := false;
        if w.rv0 then
          k := w.rslot0;
          if (xst(p_sl[k]) = XS_WAIT | xst(p_sl[k]) = XS_REPORT) & p_sl[k].fid = sc.fu &
             !p_sl[k].report_seen then
            hit := true; hit0 := true; lane := k;
          endif;
        endif;
        if !hit & w.rv1 then
          k := w.rslot1;
          if (xst(p_sl[k]) = XS_WAIT | xst(p_sl[k]) = XS_REPORT) & p_sl[k].fid = sc.fu &
             !p_sl[k].report_seen then
            hit := true; lane := k;
          endif;
        endif;
        if hit then
          s2_write := true;
          tgt := lane;
          fu_hit := true;
          sl[lane].report_seen := true;
          if xst(p_sl[lane]) = XS_REPORT then
            sl[lane].xs := XS_END;
            sl[lane].status := ST_COMPLETE;
            sl[lane].rec_pend := true;
            tx_cancel := true; rx_cancel := true;
            drop_lane(w, hit0);
          endif;
        endif;
        if sc.kind = C_FRAME then
          stall := true;
          next_phase := 1;
        endif;
      elsif sc.kind = C_FRAME then
        accept := w.bv & p_burst.live & !p_burst.closed & p_burst.count < NFRAMES;
        if !accept then
          -- counted as no_burst
        elsif (p_burst.count != 0 & sc.fid = p_burst.newest) then
          -- counted as duplicate
        elsif w.rv0 & w.rv1 & r2phase != 2 then
          -- the older open exchange ends in a step of its own
          k := w.rslot0;
          s2_write := true;
          tgt := k;
          sl[k].xs := XS_END;
          sl[k].status := ST_NO_REPORT;
          sl[k].rec_pend := true;
          tx_cancel := true; rx_cancel := true;
          if !p_sl[k].local_done then sl[k].out_pend := true; endif;
          drop_lane(w, true);
          stall := true;
          next_phase := 2;
        else
          if w.rv0 then keep_owner := w.rslot0 != 0; else keep_owner := xst(p_sl[0]) = XS_FREE; endif;
          if keep_owner then lane := 0; else lane := 1; endif;
          lane_free := xst(p_sl[lane]) = XS_FREE;
          if !lane_free & LANE_STALL then
            stall := true;
            next_phase := 2;
          else
            assert lane_free | xst(p_sl[lane]) = XS_END "frame takes a lane with an open exchange";
            s2_write := true;
            tgt := lane;
            restart := true;
            sl[lane].xs := XS_WAIT;
            sl[lane].active := true;
            sl[lane].request := false;
            sl[lane].fid := sc.fid;
            sl[lane].txd_seen := false;
            sl[lane].report_seen := false;
            sl[lane].local_done := false;
            undefine sl[lane].status;
            tx_clear := true;
            rx_ask := true;
            if p_burst.ack_v then
              if p_burst.ack_fid = sc.fid then
                sl[lane].txd_seen := true;
                tx_ask := true;
              endif;
            endif;
            if w.rv0 then
              w.rv1 := true; w.rslot1 := lane;
            else
              w.rv0 := true; w.rslot0 := lane;
            endif;
            burst.ack_v := false;
            undefine burst.ack_fid;
            burst.count := p_burst.count + 1;
            burst.newest := sc.fid;
          endif;
        endif;
      endif;
    endswitch;
    tbl := w;
  endif;

  -- Apply the stage-2 step to the claims, joins and stamp of its slot
  if s2_write then
    k := tgt;
    if tx_ask then
      sl[k].txc := CL_REQ;
    elsif tx_clear then
      sl[k].txc := CL_NONE;
    elsif tx_cancel then
      sl[k].txc := cancel_claim(sl[k].txc);
    endif;
    if rx_ask then
      sl[k].rxc := CL_REQ;
    elsif rx_cancel then
      sl[k].rxc := cancel_claim(sl[k].rxc);
    endif;
    if restart then
      sl[k].expired := false;
    endif;
    if (sc.kind = C_OPEN & r2phase = 0) | (sc.kind = C_FRAME & rx_ask) then
      sl[k].txj := false;
      sl[k].rxj := false;
    endif;
    if eval_set then sl[k].ev := true; endif;
  endif;

  -- Write the follow-up words, one a cycle after the follow-up step
  if follow_step then
    if fu_hit then fu_state := 1; else fu_busy := false; endif;
  elsif p_fu_state = 1 then
    fu_state := 2;
    we := true;
  elsif p_fu_state = 2 then
    fu_state := 0;
    fu_busy := false;
    we := true;
  endif;

  -- Report timeout mark, dropped if the slot was stamped this cycle
  if mark_in.v then
    k := mark_in.slot;
    if p_sl[k].busy & !p_sl[k].expired & xst(p_sl[k]) = XS_REPORT & !(s2_write & restart & tgt = k) then
      sl[k].expired := true;
      sl[k].ev := true;
    endif;
    mark_in.v := false;
    undefine mark_in.slot;
  endif;

  -- Retire one finished slot
  retv := false;
  rets := 0;
  for i: slot_t do
    if !retv & p_sl[i].busy & xst(p_sl[i]) = XS_END & !p_sl[i].rec_pend & !p_sl[i].acc_pend &
       !p_sl[i].avg_pend & !p_sl[i].out_pend & p_sl[i].txc = CL_NONE & p_sl[i].rxc = CL_NONE then
      retv := true; rets := i;
    endif;
  endfor;
  if retv then
    if p_sl[rets].finish then
      assert !credits_back "credits returned twice";
      credits_back := true;
      clear_slot(sl[0]);
      clear_slot(sl[1]);
      burst.used := false;
    else
      clear_lane(sl[rets]);
      sl[0].ev := true;
    endif;
  endif;

  -- Choose the next transfer, averaging first, never around a data write
  if !p_xlock & p_fu_state = 0 & !wq then
    choose := false;
    for i: slot_t do
      if !choose & p_sl[i].busy & xst(p_sl[i]) = XS_END & p_sl[i].rec_pend & !p_sl[i].request &
         !p_sl[i].finish & !p_sl[i].avg_pend then
        choose := true; xlock := true; xslot := i; xavg := true; rnext := 1;
      endif;
    endfor;
    for i: slot_t do
      if !choose & p_sl[i].busy & xst(p_sl[i]) = XS_END & p_sl[i].rec_pend &
         (p_sl[i].request | p_sl[i].finish | p_fseen[i]) then
        choose := true; xlock := true; xslot := i; xavg := false; rnext := 1;
      endif;
    endfor;
  endif;
  wq := we;

  -- Outcome port
  if olock then
    olock := false;
    undefine oslot;
  else
    found := false;
    for i: slot_t do
      if !found & p_sl[i].busy & p_sl[i].out_pend then
        found := true; olock := true; oslot := i;
      endif;
    endfor;
  endif;

  -- Join request port: lock the taken candidate, register the next one
  if reqv then
    reqv := false;
    undefine reqslot; undefine reqtx; undefine reqcancel;
  elsif pickv then
    reqv := true;
    reqslot := cand_slot;
    reqtx := cand_tx;
    if cand_tx then reqcancel := p_sl[cand_slot].txc = CL_CANCEL;
    else reqcancel := p_sl[cand_slot].rxc = CL_CANCEL; endif;
  endif;
  any_open := false;
  cand_new := 0;
  for i: slot_t do
    tx_open[i] := p_sl[i].txc = CL_REQ | p_sl[i].txc = CL_CANCEL;
    rx_open[i] := p_sl[i].rxc = CL_REQ | p_sl[i].rxc = CL_CANCEL;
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
  elsif open_done then
    head_v := false;
  endif;
  if take_open then open_busy := true; elsif open_done then open_busy := false; endif;

  -- Stage 1 word with the bypass, and the pipeline
  undefine w1;
  if r1v then
    if r1fresh then w1 := rdata; else w1 := r1word; endif;
    if BYPASS & r2v then w1 := tbl; endif;
  endif;
  if r2v & stall then
    r2phase := next_phase;
    r2word := tbl;
    if r1v then r1word := w1; r1fresh := false; endif;
  else
    r2v := r1v;
    r2phase := 0;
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
  if take_rx then favor_rx := false; elsif take_txd then favor_rx := true; endif;
  if take_close then close_busy := true; endif;
  if close_done then close_busy := false; close_in := false; endif;
end;

rule "clock"
  true
==>
begin
  cycle();
end;

-- The host holds a presented record as long as it likes, and accepts records in order
rule "host holds the record"
  host_ready & xlock & rnext = 4 & !xsent & !xavg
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
  phase_env = E_OPENED & !open_in & !txd_in.v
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
    phase_env = E_LIVE & burst.live & sent < NFRAMES & !rx_in.v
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
    phase_env = E_LIVE & (f <= sent | (ACK_FIRST & f = sent + 1)) & !acked[f] & !txd_in.v &
    forall g: fid_t do (g = 0 | g >= f | acked[g]) endforall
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
    xst(sl[k]) = XS_REPORT & !sl[k].expired & !mark_in.v
  ==>
  begin
    mark_in.v := true;
    mark_in.slot := k;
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
    if f != 0 then
      assert recs[f] = 1 & avgs[f] = 1 & locals[f] = 1 "frame without its record, average or outcome";
    endif;
  endfor;
  assert aqn = 0 & fqn = 0 & !floor_in.v "floor answer left after the burst";
  phase_env := E_DONE;
end;

rule "restart"
  phase_env = E_DONE & !rx_in.v & !txd_in.v & !r1v & !r2v & !xlock & !olock & !reqv &
  !head_v & !open_busy & !rsp_in.v & !mark_in.v & fu_state = 0 &
  unaccepted = 0 & !accept_in & !acc_pop & aqn = 0 & fqn = 0 & !floor_in.v
==>
begin
  phase_env := E_IDLE;
  sent := 0;
  burst_end := false;
  credits_back := false;
  clear_word(tbl);
  undefine burst;
  burst.used := false;
  burst.live := false;
  cand_v := false; undefine cand_slot; undefine cand_tx;
  for f: fid_t do
    acked[f] := (f = 0);
    reported[f] := (f = 0);
    recs[f] := 0;
    avgs[f] := 0;
    locals[f] := 0;
    flags[f] := false;
  endfor;
end;

startstate
begin
  clear_word(tbl);
  undefine burst;
  burst.used := false;
  burst.live := false;
  undefine rdata;
  for i: slot_t do
    clear_slot(sl[i]);
    for t: boolean do
      ft[i][t].claimed := false;
      undefine ft[i][t].fid;
    endfor;
  endfor;
  head_v := false; open_busy := false;
  r1v := false; r1fresh := false; undefine r1cmd; undefine r1word;
  r2v := false; r2phase := 0; undefine r2cmd; undefine r2word;
  favor_rx := false; close_busy := false;
  cand_v := false; undefine cand_slot; undefine cand_tx;
  reqv := false; undefine reqslot; undefine reqtx; undefine reqcancel;
  fu_busy := false; fu_state := 0; rsp_second := false; wq := false;
  xlock := false; undefine xslot; undefine xavg; xsent := false; rnext := 0;
  olock := false; undefine oslot;
  undefine accq; accn := 0; acc_pop := false;
  undefine fq; fqn := 0;
  for i: slot_t do fseen[i] := false; undefine fbit[i]; endfor;
  open_in := false; close_in := false;
  txd_in.v := false; undefine txd_in.req; undefine txd_in.fid;
  rx_in.v := false; undefine rx_in.kind; undefine rx_in.fid; undefine rx_in.fu;
  rsp_in.v := false; undefine rsp_in.slot; undefine rsp_in.tx; undefine rsp_in.fid;
  mark_in.v := false; undefine mark_in.slot;
  accept_in := false;
  host_ready := false;
  floor_in.v := false; undefine floor_in.flag; undefine floor_in.fid;
  sent := 0;
  unaccepted := 0;
  undefine aq; aqn := 0;
  undefine tq; tqn := 0;
  for f: fid_t do
    acked[f] := (f = 0);
    reported[f] := (f = 0);
    recs[f] := 0;
    avgs[f] := 0;
    locals[f] := 0;
    flags[f] := false;
  endfor;
  burst_end := false;
  credits_back := false;
  phase_env := E_IDLE;
end;

-- The table names only open exchanges of the burst
invariant "table names open lanes"
  (tbl.rv0 -> (xst(sl[tbl.rslot0]) = XS_WAIT | xst(sl[tbl.rslot0]) = XS_REPORT)) &
  (tbl.rv1 -> (xst(sl[tbl.rslot1]) = XS_WAIT | xst(sl[tbl.rslot1]) = XS_REPORT)) &
  ((tbl.rv0 & tbl.rv1) -> tbl.rslot0 != tbl.rslot1);

-- Pipeline model of one cache engine: grant, S1 to S5 and the release engine, one rule per clock
-- Host responses, client requests and drains of the data write queue arrive between clocks.

const
  NCLIENT: 2;
  NLINE: 2;
  NWAY: 2;
  NPID: 2;
  NRETRY: 2;
  NTAG: 2;
  NDWQ: 2;
  REQ_BUDGET: 4;
  DBE_BUDGET: 1;
  HOLD_LIMIT: 6;

  -- fixes under test, each one switched off by the fault runs
  FIX_S3_COMPARE: true;
  FIX_RETRY_S4: true;
  FIX_REPLAY_OLDER: true;
  FIX_WAKE_OWN_ENTRY: true;
  FIX_DBE_HOLDS_S3: true;
  FIX_RETRY_LEAVES_AT_S4: true;

type
  Client: 0..NCLIENT-1;
  Line: 0..NLINE-1;
  Pid: 0..NPID-1;
  Tag: 0..NTAG-1;
  Way: 0..NWAY-1;
  Val: 0..1;
  Op: enum { RD, WR };
  WayState: enum { W_INV, W_CLEAN, W_DIRTY, W_PEND };
  Kind: enum { K_HIT, K_MERGE, K_MISS, K_RETRY, K_WBREAD, K_PARK, K_REPLAY_HELD };
  HeadState: enum { H_PARKED, H_WAITWB, H_FETCH, H_READY, H_WALK };

  Req: record
    op: Op;
    c: Client;
    tag: Tag;
    line: Line;
    val: Val;
  end;

  Stage: record
    valid: boolean;
    r: Req;
    replay: boolean;
    woken: boolean;
    pid: Pid;
    tagRd: array[Way] of Line;
    way: Way;
    s1Cam: boolean;
    s1Wb: boolean;
    s1Retry: boolean;
    kind: Kind;
    tagWr: boolean;
    newTag: Line;
    data: Val;
    dataWr: boolean;
    victim: boolean;
  end;

  DwqEntry: record
    way: Way;
    val: Val;
  end;

  Entry: record
    used: boolean;
    way: Way;
    r: Req;
    next: Pid;
    cam: boolean;
    line: Line;
    tail: Pid;
    hs: HeadState;
    data: Val;
  end;

  WbRec: record
    busy: boolean;
    line: Line;
    val: Val;
    dataValid: boolean;
    applied: boolean;
  end;

  Outstanding: record
    busy: boolean;
    op: Op;
    expVal: Val;
  end;

var
  tick: boolean;
  -- one set: tags in RAM, states in flops
  wayState: array[Way] of WayState;
  tagRam: array[Way] of Line;
  dataArr: array[Way] of Val;
  dwq: array[0..NDWQ-1] of DwqEntry;
  ndwq: 0..NDWQ;

  s1: Stage; s2: Stage; s3: Stage; s4: Stage; s5: Stage;
  mshr: array[Pid] of Entry;
  arFlight: array[Pid] of boolean;
  retry: array[0..NRETRY-1] of Req;
  nretry: 0..NRETRY;
  replayInFlight: boolean;
  wb: WbRec;
  waitq: array[0..NPID-1] of Pid;
  nwait: 0..NPID;
  wakeEv: boolean;
  wakeInFlight: boolean;
  dbeHold: boolean;
  dbeLine: Line;
  heldRun: 0..HOLD_LIMIT;

  engBusy: boolean;
  engPid: Pid;
  engPos: Pid;
  engVal: Val;
  engDirty: boolean;

  mem: array[Line] of Val;
  lane: array[Client] of Req;
  laneFull: array[Client] of boolean;
  out: array[Client] of array[Tag] of Outstanding;
  gVal: array[Line] of Val;
  budget: 0..REQ_BUDGET;
  dbeBudget: 0..DBE_BUDGET;

-------------------------------------------------------------------------------
-- helpers

function PidFree(p: Pid): boolean;
begin
  return !mshr[p].used;
end;

function AnyPidFree(): boolean;
begin
  for p: Pid do
    if !mshr[p].used then return true; endif;
  endfor;
  return false;
end;

function PickPid(): Pid;
begin
  for p: Pid do
    if !mshr[p].used then return p; endif;
  endfor;
  return 0;
end;

function CamMatch(l: Line; self: Pid; selfValid: boolean): boolean;
begin
  for p: Pid do
    if mshr[p].used & mshr[p].cam & mshr[p].line = l then
      if !(selfValid & p = self & FIX_WAKE_OWN_ENTRY) then return true; endif;
    endif;
  endfor;
  return false;
end;

function RetryMatch(l: Line; replay: boolean): boolean;
begin
  for i: 0..NRETRY-1 do
    if i < nretry & retry[i].line = l then
      -- entry 0 is the replaying head, so a replay sees no older entry
      if !replay | (!FIX_REPLAY_OLDER & i > 0) then return true; endif;
    endif;
  endfor;
  return false;
end;

function WbMatch(l: Line): boolean;
begin
  return wb.busy & wb.line = l;
end;

procedure Empty(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

function InPipe(): 0..5;
var n: 0..5;
begin
  n := 0;
  if s1.valid then n := n + 1; endif;
  if s2.valid then n := n + 1; endif;
  if s3.valid then n := n + 1; endif;
  if FIX_RETRY_S4 & s4.valid then n := n + 1; endif;
  return n;
end;

procedure Respond(r: Req; v: Val);
begin
  assert out[r.c][r.tag].busy "response for a tag with no request";
  if r.op = RD then
    assert v = out[r.c][r.tag].expVal "read does not return the latest write";
  endif;
  undefine out[r.c][r.tag];
  out[r.c][r.tag].busy := false;
end;

procedure PushRetry(r: Req);
begin
  assert nretry < NRETRY "retry queue overflow";
  retry[nretry] := r;
  nretry := nretry + 1;
end;

procedure PopRetry();
begin
  for i: 0..NRETRY-1 do
    if i + 1 < nretry then retry[i] := retry[i + 1]; endif;
  endfor;
  nretry := nretry - 1;
  undefine retry[nretry];
end;

procedure FreePid(p: Pid);
begin
  undefine mshr[p];
  mshr[p].used := false;
end;

-------------------------------------------------------------------------------
-- S3: one outcome per request

procedure ResolveS3(vw: Way);
var r: Req; l: Line; tagNow: array[Way] of Line; hit: boolean; hw: Way; cam: boolean;
    wbm: boolean; rq: boolean; p: Pid; t: Pid; evict: boolean;
begin
  r := s3.r;
  l := r.line;

  -- tags written by the two requests ahead, else the S1 read
  hit := false;
  for w: Way do
    if s4.valid & s4.tagWr & s4.way = w then
      tagNow[w] := s4.newTag;
    elsif s5.valid & s5.tagWr & s5.way = w then
      tagNow[w] := s5.newTag;
    elsif isundefined(s3.tagRd[w]) then
      undefine tagNow[w];
    else
      tagNow[w] := s3.tagRd[w];
    endif;
    if (wayState[w] = W_CLEAN | wayState[w] = W_DIRTY) & !isundefined(tagNow[w])
       & tagNow[w] = l then
      hit := true;
      hw := w;
    endif;
  endfor;
  -- the victim is any way that is not pending
  evict := wayState[vw] != W_PEND;

  if FIX_S3_COMPARE then
    cam := CamMatch(l, s3.pid, s3.woken);
    wbm := WbMatch(l);
    rq := RetryMatch(l, s3.replay);
  else
    cam := s3.s1Cam;
    wbm := s3.s1Wb;
    rq := s3.s1Retry;
  endif;
  s3.tagWr := false;
  s3.dataWr := false;
  s3.victim := false;

  if s3.woken & !FIX_WAKE_OWN_ENTRY & cam then
    -- woken head appended to its own chain
    mshr[mshr[s3.pid].tail].next := s3.pid;
    mshr[s3.pid].tail := s3.pid;
    s3.kind := K_MERGE;
    wakeInFlight := false;
    return;
  endif;

  -- a double-bit error at S4 this cycle holds a request to its line in S3
  if FIX_DBE_HOLDS_S3 & dbeHold & !isundefined(dbeLine) & dbeLine = l & !s3.woken then
    rq := true;
  endif;

  if !s3.woken & rq then
    s3.kind := (s3.replay ? K_REPLAY_HELD : K_RETRY);
  elsif !s3.woken & cam then
    if !AnyPidFree() then
      s3.kind := (s3.replay ? K_REPLAY_HELD : K_RETRY);
    else
      p := PickPid();
      for h: Pid do
        if mshr[h].used & mshr[h].cam & mshr[h].line = l then
          undefine mshr[p];
          mshr[p].used := true;
          mshr[p].cam := false;
          mshr[p].r := r;
          t := mshr[h].tail;
          mshr[t].next := p;
          mshr[h].tail := p;
        endif;
      endfor;
      s3.kind := K_MERGE;
    endif;
  elsif !s3.woken & hit then
    s3.kind := K_HIT;
    s3.way := hw;
    if isundefined(dataArr[hw]) then undefine s3.data; else s3.data := dataArr[hw]; endif;
    if r.op = WR then
      wayState[hw] := W_DIRTY;
      s3.dataWr := true;
    endif;
  elsif !s3.woken & wbm & r.op = RD then
    -- the slot's data is read at S3, so a B response in the next cycle may free it
    s3.kind := K_WBREAD;
    s3.data := wb.val;
  else
    -- miss
    if !s3.woken & !AnyPidFree() then
      s3.kind := (s3.replay ? K_REPLAY_HELD : K_RETRY);
    elsif !evict then
      s3.kind := K_PARK;
      if s3.woken then
        p := s3.pid;
      else
        p := PickPid();
        undefine mshr[p];
        mshr[p].used := true;
        mshr[p].r := r;
        mshr[p].cam := true;
        mshr[p].line := l;
        mshr[p].tail := p;
      endif;
      mshr[p].hs := H_PARKED;
      waitq[nwait] := p;
      nwait := nwait + 1;
      wakeInFlight := false;
    elsif wayState[vw] = W_DIRTY & wb.busy then
      if s3.woken then
        -- no slot for the victim: back to the wait queue
        s3.kind := K_PARK;
        waitq[nwait] := s3.pid;
        nwait := nwait + 1;
        wakeInFlight := false;
      else
        s3.kind := (s3.replay ? K_REPLAY_HELD : K_RETRY);
      endif;
    else
      s3.kind := K_MISS;
      s3.way := vw;
      if wayState[vw] = W_DIRTY then
        -- slot claimed now, victim data follows from S4
        wb.busy := true;
        wb.line := tagNow[vw];
        wb.dataValid := false;
        wb.applied := false;
        undefine wb.val;
        s3.victim := true;
        if isundefined(dataArr[vw]) then undefine s3.data; else s3.data := dataArr[vw]; endif;
      endif;
      if s3.woken then
        p := s3.pid;
        wakeInFlight := false;
      else
        p := PickPid();
        undefine mshr[p];
        mshr[p].used := true;
        mshr[p].r := r;
        mshr[p].cam := true;
        mshr[p].line := l;
        mshr[p].tail := p;
      endif;
      mshr[p].hs := H_WAITWB;
      mshr[p].way := vw;
      wayState[vw] := W_PEND;
      s3.tagWr := true;
      s3.newTag := l;
      tagRam[vw] := l;
    endif;
  endif;

  -- a resolved replay leaves the queue once S4 has checked its data
  if s3.replay & s3.kind != K_REPLAY_HELD & !FIX_RETRY_LEAVES_AT_S4 then
    PopRetry();
  endif;
  if s3.replay & (s3.kind = K_REPLAY_HELD | !FIX_RETRY_LEAVES_AT_S4) then
    replayInFlight := false;
  endif;

  -- every held replay needs another request to take the PID it saw free, and
  -- the request budget bounds those, so a longer run of holds is a livelock
  if s3.replay then
    if s3.kind = K_REPLAY_HELD then
      assert heldRun + 1 < HOLD_LIMIT "retry head replays without progress";
      heldRun := heldRun + 1;
    else
      heldRun := 0;
    endif;
  endif;
  if s3.kind = K_RETRY then PushRetry(r); endif;
end;

-------------------------------------------------------------------------------
-- one clock

procedure Forward(var s: Stage);
var found: boolean;
begin
  -- S5 is one request ahead, the queue holds older writes
  if s5.valid & s5.dataWr & s5.way = s.way then
    s.data := s5.data;
  else
    found := false;
    for i: 0..NDWQ-1 do
      if i < ndwq & dwq[i].way = s.way then s.data := dwq[i].val; endif;
    endfor;
  endif;
end;

procedure PushDwq(w: Way; v: Val);
begin
  assert ndwq < NDWQ "data write queue overflow";
  dwq[ndwq].way := w;
  dwq[ndwq].val := v;
  ndwq := ndwq + 1;
end;

function DwqClaims(): 0..8;
var n: 0..8;
begin
  -- queued writes, writes that may still push, and a pending install
  n := ndwq;
  if s1.valid & s1.r.op = WR then n := n + 1; endif;
  if s2.valid & s2.r.op = WR then n := n + 1; endif;
  if s3.valid & s3.r.op = WR then n := n + 1; endif;
  if s4.valid & s4.dataWr then n := n + 1; endif;
  if s5.valid & s5.dataWr then n := n + 1; endif;
  if engBusy | exists h: Pid do mshr[h].used & mshr[h].cam & mshr[h].hs = H_READY endexists then
    n := n + 1;
  endif;
  return n;
end;

procedure Clock(grantC: Client; grantValid: boolean; dbe: boolean; vw: Way);
var g: Stage; r: Req; bankRead: boolean; rw: Way; nxt: Pid; last: boolean;
begin
  -- S5: response and data write queue
  if s5.valid then
    if s5.kind = K_HIT | s5.kind = K_WBREAD then Respond(s5.r, s5.data); endif;
    if s5.dataWr then PushDwq(s5.way, s5.data); endif;
  endif;

  -- S4: data out with forwarding, merge, victim to the slot
  if s4.valid then
    if s4.kind = K_HIT | s4.victim then Forward(s4); endif;
    if s4.victim then
      wb.val := s4.data;
      wb.dataValid := true;
    endif;
    if s4.kind = K_HIT & s4.r.op = WR then s4.data := s4.r.val; endif;
    if dbe & s4.kind = K_HIT & s4.r.op = RD & wayState[s4.way] = W_CLEAN then
      -- double-bit error on a clean line: found now, its effects land after S3
      dbeHold := true;
      dbeLine := s4.r.line;
    endif;
  endif;

  if s4.valid & s4.replay & FIX_RETRY_LEAVES_AT_S4 & s4.kind != K_REPLAY_HELD then
    if !dbeHold then PopRetry(); endif;
    replayInFlight := false;
  endif;

  -- S3
  bankRead := false;
  if s3.valid then
    ResolveS3(vw);
    if s3.kind = K_HIT | s3.victim then bankRead := true; rw := s3.way; endif;
  endif;
  -- S3 compared the retry queue and way states as they stood, so the
  -- double-bit error is applied only now: drop the line and replay the read
  if dbeHold then
    dbeBudget := dbeBudget - 1;
    -- a way that S3 took as a victim in this cycle already drops the bad copy
    if wayState[s4.way] = W_CLEAN then
      wayState[s4.way] := W_INV;
      wakeEv := true;
    endif;
    if !(s4.replay & FIX_RETRY_LEAVES_AT_S4) then PushRetry(s4.r); endif;
    s4.kind := K_RETRY;
  endif;
  dbeHold := false;
  undefine dbeLine;

  -- shift
  s5 := s4;
  s4 := s3;
  s3 := s2;
  s2 := s1;

  -- grant into S1: wake-up, then replay, then a client
  undefine g;
  g.valid := false;
  if DwqClaims() < NDWQ then
    if wakeEv & nwait > 0 & !wakeInFlight then
      g.valid := true;
      g.woken := true;
      g.replay := false;
      g.pid := waitq[0];
      g.r := mshr[waitq[0]].r;
      for i: 0..NPID-1 do
        if i + 1 < nwait then waitq[i] := waitq[i + 1]; endif;
      endfor;
      nwait := nwait - 1;
      undefine waitq[nwait];
      wakeEv := false;
      wakeInFlight := true;
    elsif nretry > 0 & !replayInFlight & AnyPidFree() & !wb.busy then
      g.valid := true;
      g.replay := true;
      g.woken := false;
      g.r := retry[0];
      replayInFlight := true;
    elsif grantValid & laneFull[grantC] & NRETRY - nretry >= InPipe() + 1 then
      g.valid := true;
      g.replay := false;
      g.woken := false;
      g.r := lane[grantC];
      if g.r.op = RD then
        out[g.r.c][g.r.tag].expVal := gVal[g.r.line];
      else
        gVal[g.r.line] := g.r.val;
      endif;
      undefine lane[grantC];
      laneFull[grantC] := false;
    endif;
  endif;
  if wakeEv & nwait = 0 then wakeEv := false; endif;

  -- S1: tag RAM read, and the early compares of the faulty variant
  if g.valid then
    g.tagWr := false;
    g.dataWr := false;
    g.victim := false;
    for w: Way do
      if isundefined(tagRam[w]) then undefine g.tagRd[w]; else g.tagRd[w] := tagRam[w]; endif;
    endfor;
    g.s1Cam := CamMatch(g.r.line, g.pid, g.woken);
    g.s1Wb := WbMatch(g.r.line);
    g.s1Retry := RetryMatch(g.r.line, g.replay);
    s1 := g;
  else
    Empty(s1);
  endif;

  -- release engine: one entry a cycle, install and CAM clear at the tail
  if engBusy then
    last := (engPos = mshr[engPid].tail);
    if !(last & ndwq = NDWQ) then
      r := mshr[engPos].r;
      if r.op = RD then
        Respond(r, engVal);
      else
        engVal := r.val;
        engDirty := true;
        Respond(r, 0);
      endif;
      if last then
        PushDwq(mshr[engPid].way, engVal);
        wayState[mshr[engPid].way] := (engDirty ? W_DIRTY : W_CLEAN);
        if engPos != engPid then FreePid(engPos); endif;
        FreePid(engPid);
        engBusy := false;
        undefine engPid;
        undefine engPos;
        undefine engVal;
        undefine engDirty;
        wakeEv := true;
      else
        nxt := mshr[engPos].next;
        if engPos != engPid then FreePid(engPos); endif;
        engPos := nxt;
      endif;
    endif;
  else
    for h: Pid do
      if !engBusy & mshr[h].used & mshr[h].cam & mshr[h].hs = H_READY then
        engBusy := true;
        engPid := h;
        engPos := h;
        engVal := mshr[h].data;
        engDirty := false;
        mshr[h].hs := H_WALK;
      endif;
    endfor;
  endif;

  -- a write drains into a bank that the pipeline does not read this cycle
  if ndwq > 0 & !(bankRead & dwq[0].way = rw) then
    dataArr[dwq[0].way] := dwq[0].val;
    for i: 0..NDWQ-1 do
      if i + 1 < ndwq then dwq[i] := dwq[i + 1]; endif;
    endfor;
    ndwq := ndwq - 1;
    undefine dwq[ndwq];
  endif;

  -- fetch once the slot no longer holds the line
  for h: Pid do
    if mshr[h].used & mshr[h].cam & mshr[h].hs = H_WAITWB & !WbMatch(mshr[h].line) then
      mshr[h].hs := H_FETCH;
      arFlight[h] := true;
    endif;
  endfor;
end;

-------------------------------------------------------------------------------

startstate
begin
  tick := false;
  for w: Way do
    wayState[w] := W_INV;
    undefine tagRam[w];
    undefine dataArr[w];
  endfor;
  for i: 0..NDWQ-1 do undefine dwq[i]; endfor;
  ndwq := 0;
  Empty(s1); Empty(s2); Empty(s3); Empty(s4); Empty(s5);
  for p: Pid do FreePid(p); arFlight[p] := false; endfor;
  for i: 0..NRETRY-1 do undefine retry[i]; endfor;
  nretry := 0;
  replayInFlight := false;
  undefine wb;
  wb.busy := false;
  for i: 0..NPID-1 do undefine waitq[i]; endfor;
  nwait := 0;
  wakeEv := false;
  wakeInFlight := false;
  dbeHold := false;
  undefine dbeLine;
  heldRun := 0;
  engBusy := false;
  undefine engPid; undefine engPos; undefine engVal; undefine engDirty;
  for l: Line do mem[l] := 0; gVal[l] := 0; endfor;
  for c: Client do
    undefine lane[c];
    laneFull[c] := false;
    for t: Tag do undefine out[c][t]; out[c][t].busy := false; endfor;
  endfor;
  budget := REQ_BUDGET;
  dbeBudget := DBE_BUDGET;
end;

function Busy(): boolean;
begin
  if s1.valid | s2.valid | s3.valid | s4.valid | s5.valid then return true; endif;
  if nretry > 0 | nwait > 0 | engBusy | wb.busy | ndwq > 0 then return true; endif;
  for p: Pid do
    if mshr[p].used then return true; endif;
  endfor;
  for c: Client do
    if laneFull[c] then return true; endif;
    for t: Tag do
      if out[c][t].busy then return true; endif;
    endfor;
  endfor;
  return false;
end;

ruleset c: Client; gv: boolean; dbe: boolean; vw: Way do
  rule "clock"
    Busy() & (gv -> laneFull[c]) & (!gv -> c = 0)
    & (dbe -> (dbeBudget > 0 & s4.valid & s4.kind = K_HIT & s4.r.op = RD
               & wayState[s4.way] = W_CLEAN))
    & (wayState[vw] = W_PEND -> forall w: Way do wayState[w] = W_PEND endforall)
  ==> begin
    Clock(c, gv, dbe, vw);
  end;
endruleset;

ruleset c: Client; op: Op; l: Line; v: Val do
  rule "client offers a request"
    budget > 0 & !laneFull[c] & (op = RD -> v = 0)
    & exists t: Tag do !out[c][t].busy endexists
  ==> var t: Tag;
  begin
    budget := budget - 1;
    for u: Tag do
      if !out[c][u].busy then t := u; endif;
    endfor;
    out[c][t].busy := true;
    out[c][t].op := op;
    lane[c].op := op;
    lane[c].c := c;
    lane[c].tag := t;
    lane[c].line := l;
    if op = WR then lane[c].val := v; endif;
    laneFull[c] := true;
  end;
endruleset;

ruleset p: Pid do
  rule "R returns"
    arFlight[p]
  ==> begin
    assert mshr[p].used & mshr[p].hs = H_FETCH "R for a PID that is not fetching";
    arFlight[p] := false;
    mshr[p].data := mem[mshr[p].line];
    mshr[p].hs := H_READY;
  end;
endruleset;

rule "host applies the write-back"
  wb.busy & wb.dataValid & !wb.applied
==> begin
  mem[wb.line] := wb.val;
  wb.applied := true;
end;

rule "B returns"
  wb.busy & wb.applied
==> begin
  undefine wb;
  wb.busy := false;
  wakeEv := true;
end;

-- the finished model toggles a bit, so it is not taken for a deadlock
rule "idle when all work is done"
  !Busy() & budget = 0
==> begin tick := !tick; end;

invariant "at most one host read in flight per line"
  forall a: Pid do forall b: Pid do
    (a != b & arFlight[a] & arFlight[b]) -> mshr[a].line != mshr[b].line
  endforall endforall;

invariant "a fetch never overtakes the line's write-back"
  forall p: Pid do arFlight[p] -> !WbMatch(mshr[p].line) endforall;

invariant "dirty data is never lost"
  !Busy() -> forall l: Line do
    (exists w: Way do (wayState[w] = W_CLEAN | wayState[w] = W_DIRTY) & tagRam[w] = l
       & dataArr[w] = gVal[l] endexists)
    | (!(exists w: Way do (wayState[w] = W_CLEAN | wayState[w] = W_DIRTY) & tagRam[w] = l
         endexists) & mem[l] = gVal[l])
  endforall;


cover "read of a victim one cycle behind its eviction"
  NPID < 2 | (s4.valid & s4.victim & s3.valid & s3.r.line = wb.line);
cover "two requests to one line in the retry queue"
  NRETRY < 2 | (nretry = 2 & retry[0].line = retry[1].line);
cover "retry queue full with the pipeline busy"
  nretry = NRETRY & s4.valid;
cover "tag forwarded from S4"
  NPID < 2 | (s3.valid & s4.valid & s4.tagWr);

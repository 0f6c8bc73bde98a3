-- Pipeline model of one cache engine: grant, S1 to S5 and the release engine, one rule per clock
-- Host responses and client requests arrive between clocks.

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
  -- line 0 clean in way 0 at reset, so that a hit needs no request to fill its line
  WARM: false;

  -- fixes under test, each one switched off by the fault runs
  FIX_S3_COMPARE: true;
  FIX_RETRY_S5: true;
  FIX_REPLAY_OLDER: true;
  FIX_WAKE_OWN_ENTRY: true;
  FIX_REPLAY_RESOLVES_AT_S5: true;
  FIX_REFETCH_BEHIND: true;
  FIX_LATE_PUSH_SLOT: true;
  FIX_DROP_USABLE: true;
  FIX_YOUNG_WAY: true;
  FIX_YOUNG_VICTIM: true;
  FIX_PICK_SEES_INSTALL: true;
  FIX_PROBE_AFTER_EDGE: true;
  FIX_DRAIN_HOLD: true;

type
  Client: 0..NCLIENT-1;
  -- line NLINE is never requested and sits in the set at reset, so misses evict
  Line: 0..NLINE;
  ClientLine: 0..NLINE-1;
  Pid: 0..NPID-1;
  Tag: 0..NTAG-1;
  Way: 0..NWAY-1;
  Val: 0..1;
  Op: enum { RD, WR };
  WayState: enum { W_INV, W_CLEAN, W_DIRTY, W_PEND };
  Kind: enum { K_HIT, K_MERGE, K_MISS, K_RETRY, K_WBREAD, K_PARK, K_REPLAY_HELD };
  HeadState: enum { H_PARKED, H_WAITWB, H_FETCH, H_READY, H_WALK };
  Resolve: enum { R_NONE, R_LEAVE, R_KEEP };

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
    s1Cam: boolean;
    s1Wb: boolean;
    s1Retry: boolean;
    pick: array[Way] of boolean;
    hold: array[Way] of boolean;
    kind: Kind;
    way: Way;
    tagWr: boolean;
    newTag: Line;
    dataWr: boolean;
    victim: boolean;
    fromBank: boolean;
    fromQueue: boolean;
    cand: boolean;
    data: Val;
    err: boolean;
  end;

  DwqEntry: record
    way: Way;
    val: Val;
    fresh: 0..2;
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
  -- one set: tags in RAM, states in flops, one bank per way
  wayState: array[Way] of WayState;
  tagRam: array[Way] of Line;
  dataArr: array[Way] of Val;
  bankBad: array[Way] of boolean;
  dwq: array[0..NDWQ-1] of DwqEntry;
  ndwq: 0..NDWQ;
  drainNext: boolean;

  s1: Stage; s2: Stage; s3: Stage; s4: Stage; s5: Stage;
  mshr: array[Pid] of Entry;
  arFlight: array[Pid] of boolean;
  retry: array[0..NRETRY-1] of Req;
  retryWait: array[0..NRETRY-1] of 0..3;
  nretry: 0..NRETRY;
  replayInFlight: boolean;
  resolve: Resolve;
  wb: WbRec;
  waitq: array[0..NPID-1] of Pid;
  nwait: 0..NPID;
  wakeEv: boolean;
  wakeInFlight: boolean;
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

-- the head is left out while it is leaving, or while its replay may still refetch at S4 or S5
function HeadOut(): boolean;
begin
  return resolve = R_LEAVE
         | (FIX_REPLAY_RESOLVES_AT_S5
            & ((s4.valid & s4.replay & s4.cand) | (s5.valid & s5.replay & s5.cand)));
end;

function RetryMatch(l: Line; replay: boolean): boolean;
begin
  for i: 0..NRETRY-1 do
    if i < nretry & retry[i].line = l then
      -- entry 0 is the replaying head, so a replay sees no older entry
      if replay then
        if !FIX_REPLAY_OLDER & i > 0 then return true; endif;
      elsif !(i = 0 & HeadOut()) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function WbMatch(l: Line): boolean;
begin
  return wb.busy & wb.line = l;
end;

function Usable(s: WayState): boolean;
begin
  return s = W_CLEAN | s = W_DIRTY;
end;

-- a hit on a candidate's way while the candidate is at S4 or S5
function Young(w: Way): boolean;
begin
  return (s4.valid & s4.kind = K_HIT & s4.cand & s4.way = w)
         | (s5.valid & s5.kind = K_HIT & s5.cand & s5.way = w);
end;

procedure Empty(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

-- requests in S1 to S5 that may still push into the retry queue
function InPipe(): 0..5;
var n: 0..5;
begin
  n := 0;
  if s1.valid & !s1.replay & !s1.woken then n := n + 1; endif;
  if s2.valid & !s2.replay & !s2.woken then n := n + 1; endif;
  if s3.valid & !s3.replay & !s3.woken then n := n + 1; endif;
  if s4.valid & !s4.replay & !s4.woken then n := n + 1; endif;
  if FIX_RETRY_S5 & s5.valid & !s5.replay & !s5.woken then n := n + 1; endif;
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

-- pushes at S3 count for the lookup and the slot check at once, and may replay
-- once their payload has been written from S5
procedure InsertRetry(r: Req; at: 0..NRETRY; wait: 0..3);
begin
  assert nretry < NRETRY "retry queue overflow";
  for i: 0..NRETRY-1 do
    if NRETRY - 1 - i > at & NRETRY - 1 - i <= nretry then
      retry[NRETRY - 1 - i] := retry[NRETRY - 2 - i];
      retryWait[NRETRY - 1 - i] := retryWait[NRETRY - 2 - i];
    endif;
  endfor;
  retry[at] := r;
  retryWait[at] := wait;
  nretry := nretry + 1;
end;

procedure PopRetry();
begin
  for i: 0..NRETRY-1 do
    if i + 1 < nretry then
      retry[i] := retry[i + 1];
      retryWait[i] := retryWait[i + 1];
    endif;
  endfor;
  nretry := nretry - 1;
  undefine retry[nretry];
  undefine retryWait[nretry];
end;

procedure FreePid(p: Pid);
begin
  undefine mshr[p];
  mshr[p].used := false;
end;

-------------------------------------------------------------------------------
-- S3: one outcome per request

-- tags written by the two requests ahead, else the S1 read
function TagHit(l: Line; var hw: Way): boolean;
var t: Line; found: boolean;
begin
  found := false;
  for w: Way do
    if s4.valid & s4.tagWr & s4.way = w then
      t := s4.newTag;
    elsif s5.valid & s5.tagWr & s5.way = w then
      t := s5.newTag;
    elsif isundefined(s3.tagRd[w]) then
      undefine t;
    else
      t := s3.tagRd[w];
    endif;
    if Usable(wayState[w]) & !isundefined(t) then
      if t = l then
        found := true;
        hw := w;
      endif;
    endif;
  endfor;
  return found;
end;

function S3Cam(): boolean;
begin
  if FIX_S3_COMPARE then return CamMatch(s3.r.line, s3.pid, s3.woken); endif;
  return s3.s1Cam;
end;

function S3Retry(): boolean;
begin
  if FIX_S3_COMPARE then return RetryMatch(s3.r.line, s3.replay); endif;
  return s3.s1Retry;
end;

-- the request ahead names the same way, so S4 takes its line from S5
function FromS5(w: Way): boolean;
begin
  return s4.valid & s4.kind = K_HIT & s4.way = w;
end;

-- S3 will hit a clean way and S4 will take the line from the bank, where the
-- double-bit error is placed
function CleanBankHit(): boolean;
var hw: Way;
begin
  if !s3.valid | s3.woken | S3Retry() | S3Cam() then return false; endif;
  if !TagHit(s3.r.line, hw) then return false; endif;
  return wayState[hw] = W_CLEAN & s3.pick[hw] & !s3.hold[hw] & !FromS5(hw);
end;

procedure ReadLine(w: Way; queued: boolean);
begin
  s3.way := w;
  s3.fromBank := s3.pick[w];
  s3.fromQueue := s3.hold[w] | queued;
  s3.err := false;
  if s3.fromBank then
    if isundefined(dataArr[w]) then undefine s3.data; else s3.data := dataArr[w]; endif;
    s3.err := bankBad[w];
  endif;
end;

procedure ResolveS3(vw: Way; dbe: boolean; queuedWay: Way; queued: boolean; var res: Resolve);
var r: Req; l: Line; hit: boolean; hw: Way; cam: boolean; wbm: boolean; rq: boolean;
    p: Pid; t: Pid; evict: boolean; young: boolean;
begin
  r := s3.r;
  l := r.line;
  hit := TagHit(l, hw);
  cam := S3Cam();
  wbm := (FIX_S3_COMPARE ? WbMatch(l) : s3.s1Wb);
  rq := S3Retry();
  -- the victim is the lowest invalid way, else any way that is not pending
  evict := wayState[vw] != W_PEND;
  -- a candidate's way is no victim while the candidate may still refetch:
  -- dirty, its write-back would carry the error; clean, a later miss would
  -- install the line ahead of the candidate's replay
  young := (FIX_YOUNG_WAY & wayState[vw] = W_DIRTY & Young(vw))
           | (FIX_YOUNG_VICTIM & wayState[vw] = W_CLEAN & Young(vw));
  s3.tagWr := false;
  s3.dataWr := false;
  s3.victim := false;
  s3.fromBank := false;
  s3.fromQueue := false;
  s3.cand := false;
  s3.err := false;

  if s3.woken & !FIX_WAKE_OWN_ENTRY & cam then
    -- woken head appended to its own chain
    mshr[mshr[s3.pid].tail].next := s3.pid;
    mshr[s3.pid].tail := s3.pid;
    s3.kind := K_MERGE;
    wakeInFlight := false;
    return;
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
    -- refetch candidates: a clean way's bank, the line of a candidate at S4,
    -- or the bank of a way whose hit at S5 is a candidate
    s3.cand := (wayState[hw] = W_CLEAN & s3.pick[hw])
               | (FIX_REFETCH_BEHIND & s4.valid & s4.kind = K_HIT & s4.cand & s4.way = hw)
               | (FIX_REFETCH_BEHIND & s5.valid & s5.kind = K_HIT & s5.cand & s5.way = hw
                  & s3.pick[hw]);
    if dbe then
      bankBad[hw] := true;
      dbeBudget := dbeBudget - 1;
    endif;
    ReadLine(hw, queued & queuedWay = hw);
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
    elsif (wayState[vw] = W_DIRTY & wb.busy) | young then
      -- a way that a candidate at S4 or S5 may drop is not taken yet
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
        wb.line := tagRam[vw];
        wb.dataValid := false;
        wb.applied := false;
        undefine wb.val;
        s3.victim := true;
        ReadLine(vw, queued & queuedWay = vw);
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

  -- a replay that may refetch resolves from S5, any other at S3
  if s3.replay & !(s3.cand & FIX_REPLAY_RESOLVES_AT_S5) then
    res := (s3.kind = K_REPLAY_HELD ? R_KEEP : R_LEAVE);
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
  if s3.kind = K_RETRY then InsertRetry(r, nretry, 3); endif;
end;

-------------------------------------------------------------------------------
-- S2: bank reads and write queue holds for the next cycle

-- S2 sees the registered way states, the S4 tag register and the queue as it
-- will be after the edge, and leaves out the request at S3
procedure PickS2(var q: Stage; st: array[Way] of WayState; ahead: Stage; sameSet: boolean;
                 skip: 0..2; inst: boolean; instWay: Way; instDirty: boolean);
var view: array[Way] of WayState; t: Line; match: array[Way] of boolean;
    hitSure: boolean; freeSure: boolean; inQueue: array[Way] of boolean; want: boolean;
begin
  for w: Way do
    view[w] := st[w];
    if FIX_PICK_SEES_INSTALL & inst & instWay = w then
      view[w] := (instDirty ? W_DIRTY : W_CLEAN);
    endif;
    if ahead.valid & ahead.tagWr & ahead.way = w then
      t := ahead.newTag;
    elsif isundefined(q.tagRd[w]) then
      undefine t;
    else
      t := q.tagRd[w];
    endif;
    match[w] := false;
    if Usable(view[w]) & !isundefined(t) then match[w] := (t = q.r.line); endif;
    -- entries queued in this cycle are left out of a probe made before the edge
    inQueue[w] := false;
    for i: 0..NDWQ-1 do
      if i < ndwq & dwq[i].way = w & i + skip < ndwq then inQueue[w] := true; endif;
    endfor;
  endfor;

  -- a hit or a free way is certain only with S3 in another set and no check
  -- in flight that can drop the hit's way
  hitSure := false;
  freeSure := false;
  if !sameSet then
    for w: Way do
      if match[w] & !(ahead.valid & ahead.kind = K_HIT & ahead.way = w) then hitSure := true; endif;
      if view[w] = W_INV then freeSure := true; endif;
    endfor;
  endif;

  for w: Way do
    want := match[w] | (!hitSure & !freeSure & view[w] = W_DIRTY);
    -- a write at S4 that is not a candidate is certain to be queued at S5,
    -- and one that is may still be dropped there, so its bank is read too
    q.hold[w] := want & inQueue[w];
    q.pick[w] := want & !inQueue[w]
                 & !(ahead.valid & ahead.dataWr & ahead.way = w & !ahead.cand);
  endfor;
end;

-------------------------------------------------------------------------------
-- one clock

-- S4: S5 holds the newest line, then the write queue, then the bank
procedure Forward(var s: Stage);
var found: boolean;
begin
  if s5.valid & s5.kind = K_HIT & s5.way = s.way then
    s.data := s5.data;
    s.err := s5.err;
  elsif s.fromQueue then
    found := false;
    for i: 0..NDWQ-1 do
      if i < ndwq & dwq[i].way = s.way then s.data := dwq[i].val; found := true; endif;
    endfor;
    if found then
      s.err := false;
    else
      assert s.fromBank "write queue line drained before its read-back";
    endif;
  else
    assert s.fromBank "line not at hand at S4";
  endif;
end;

procedure PushDwq(w: Way; v: Val; fresh: 0..2);
begin
  assert ndwq < NDWQ "data write queue overflow";
  dwq[ndwq].way := w;
  dwq[ndwq].val := v;
  dwq[ndwq].fresh := fresh;
  ndwq := ndwq + 1;
end;

-- queued writes and writes that may still push
function DwqWrites(): 0..7;
var n: 0..7;
begin
  n := ndwq;
  if s1.valid & s1.r.op = WR then n := n + 1; endif;
  if s2.valid & s2.r.op = WR then n := n + 1; endif;
  if s3.valid & s3.r.op = WR then n := n + 1; endif;
  if s4.valid & s4.dataWr then n := n + 1; endif;
  if s5.valid & s5.dataWr then n := n + 1; endif;
  return n;
end;

function DwqClaims(): 0..8;
begin
  if engBusy | exists h: Pid do mshr[h].used & mshr[h].cam & mshr[h].hs = H_READY endexists then
    return DwqWrites() + 1;
  endif;
  return DwqWrites();
end;

procedure Clock(grantC: Client; grantValid: boolean; dbe: boolean; vw: Way);
var g: Stage; r: Req; nxt: Pid; last: boolean;
    before: array[Way] of WayState; ahead: Stage; sameSet: boolean; res: Resolve;
    refetch: boolean; queued: boolean; queuedWay: Way; at: 0..NRETRY;
    inst: boolean; instWay: Way; instDirty: boolean; pushed: 0..2;
    slotsOk: boolean; roomOk: boolean;
begin
  -- the grant checks see the registered counts of this cycle
  slotsOk := NRETRY - nretry >= InPipe() + 1;
  roomOk := DwqClaims() < NDWQ;
  before := wayState;
  ahead := s4;
  sameSet := s3.valid;
  res := R_NONE;
  for i: 0..NRETRY-1 do
    if i < nretry & retryWait[i] > 0 then retryWait[i] := retryWait[i] - 1; endif;
  endfor;
  for i: 0..NDWQ-1 do
    if i < ndwq & dwq[i].fresh > 0 then dwq[i].fresh := dwq[i].fresh - 1; endif;
  endfor;
  pushed := 0;

  -- S5: data-error decisions, response and data write queue
  refetch := false;
  queued := false;
  if s5.valid then
    assert !s5.err | s5.cand "double-bit error outside a refetch";
    if s5.cand & s5.err then
      refetch := true;
    else
      if s5.kind = K_HIT | s5.kind = K_WBREAD then Respond(s5.r, s5.data); endif;
      if s5.dataWr then
        PushDwq(s5.way, s5.data, 1);
        pushed := pushed + 1;
        queued := true;
        queuedWay := s5.way;
      endif;
    endif;
    if s5.replay & s5.cand & FIX_REPLAY_RESOLVES_AT_S5 then
      res := (refetch ? R_KEEP : R_LEAVE);
    endif;
  endif;

  -- S4: line out with forwarding, merge, victim to the slot
  if s4.valid then
    if s4.kind = K_HIT | s4.victim then Forward(s4); endif;
    if s4.victim then
      wb.val := s4.data;
      wb.dataValid := true;
    endif;
    if s4.kind = K_HIT & s4.r.op = WR then s4.data := s4.r.val; endif;
  endif;

  -- S3
  if s3.valid then
    for w: Way do
      assert !(s3.pick[w] & drainNext & dwq[0].way = w) "bank read and drain in one cycle";
    endfor;
    if queued then
      ResolveS3(vw, dbe, queuedWay, true, res);
    else
      ResolveS3(vw, dbe, 0, false, res);
    endif;
  endif;

  -- S5 again: the drop is written before the S3 state write, which wins on its way,
  -- and a way that a miss has taken since is left alone
  if refetch then
    if (Usable(wayState[s5.way]) | !FIX_DROP_USABLE)
       & !(s3.valid & (s3.dataWr | s3.tagWr) & s3.way = s5.way) then
      wayState[s5.way] := W_INV;
      wakeEv := true;
    endif;
    if !s5.replay | !FIX_REPLAY_RESOLVES_AT_S5 then
      -- ahead of the S3 pushes of this cycle and the one before
      at := nretry;
      if FIX_LATE_PUSH_SLOT then
        if s3.valid & s3.kind = K_RETRY then at := at - 1; endif;
        if s4.valid & s4.kind = K_RETRY then at := at - 1; endif;
      endif;
      InsertRetry(s5.r, at, 2);
    endif;
  endif;

  -- shift
  s5 := s4;
  undefine s5.fromBank;
  undefine s5.fromQueue;
  s4 := s3;
  if s4.valid then
    undefine s4.tagRd;
    undefine s4.s1Cam;
    undefine s4.s1Wb;
    undefine s4.s1Retry;
    undefine s4.pick;
    undefine s4.hold;
  endif;
  s3 := s2;
  s2 := s1;

  -- grant into S1: wake-up, then replay, then a client
  undefine g;
  g.valid := false;
  if roomOk then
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
    elsif nretry > 0 & retryWait[0] = 0 & !replayInFlight & AnyPidFree() & !wb.busy then
      g.valid := true;
      g.replay := true;
      g.woken := false;
      g.r := retry[0];
      replayInFlight := true;
    elsif grantValid & laneFull[grantC] & slotsOk then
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
  inst := false;
  if engBusy then
    last := (engPos = mshr[engPid].tail);
    -- an install needs room beyond the writes already granted
    if !(last & DwqWrites() >= NDWQ) then
      r := mshr[engPos].r;
      if r.op = RD then
        Respond(r, engVal);
      else
        engVal := r.val;
        engDirty := true;
        Respond(r, 0);
      endif;
      if last then
        PushDwq(mshr[engPid].way, engVal, 2);
        pushed := pushed + 1;
        inst := true;
        instWay := mshr[engPid].way;
        instDirty := engDirty;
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

  -- retry queue: the resolve of the cycle before takes effect
  if resolve = R_LEAVE then PopRetry(); endif;
  if resolve != R_NONE then replayInFlight := false; endif;
  resolve := res;

  -- drain chosen in the cycle before
  if drainNext then
    dataArr[dwq[0].way] := dwq[0].val;
    bankBad[dwq[0].way] := false;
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

  -- S2 picks the banks that S3 reads next cycle, and the queue holds what it may take
  if s3.valid then
    if !FIX_PROBE_AFTER_EDGE then
      PickS2(s3, before, ahead, sameSet, pushed, inst, instWay, instDirty);
    elsif !FIX_PICK_SEES_INSTALL & inst then
      PickS2(s3, before, ahead, sameSet, 1, inst, instWay, instDirty);
    elsif inst then
      PickS2(s3, before, ahead, sameSet, 0, inst, instWay, instDirty);
    else
      PickS2(s3, before, ahead, sameSet, 0, false, 0, false);
    endif;
  endif;

  -- the oldest line read from the queue this cycle drains next cycle unless
  -- S2 holds it or picked its bank
  drainNext := false;
  if ndwq > 0 then
    if dwq[0].fresh = 0 then
      drainNext := !(s3.valid & (s3.pick[dwq[0].way] | (FIX_DRAIN_HOLD & s3.hold[dwq[0].way])));
    endif;
  endif;
end;

-------------------------------------------------------------------------------

startstate
begin
  tick := false;
  for w: Way do
    wayState[w] := W_INV;
    undefine tagRam[w];
    undefine dataArr[w];
    bankBad[w] := false;
  endfor;
  if WARM then
    wayState[0] := W_CLEAN;
    tagRam[0] := 0;
    dataArr[0] := 0;
    wayState[1] := W_CLEAN;
    tagRam[1] := NLINE;
  else
    wayState[0] := W_CLEAN;
    tagRam[0] := NLINE;
  endif;
  for i: 0..NDWQ-1 do undefine dwq[i]; endfor;
  ndwq := 0;
  drainNext := false;
  Empty(s1); Empty(s2); Empty(s3); Empty(s4); Empty(s5);
  for p: Pid do FreePid(p); arFlight[p] := false; endfor;
  for i: 0..NRETRY-1 do undefine retry[i]; undefine retryWait[i]; endfor;
  nretry := 0;
  replayInFlight := false;
  resolve := R_NONE;
  undefine wb;
  wb.busy := false;
  for i: 0..NPID-1 do undefine waitq[i]; endfor;
  nwait := 0;
  wakeEv := false;
  wakeInFlight := false;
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

function VictimAllowed(vw: Way): boolean;
begin
  for w: Way do
    if wayState[w] = W_INV then return w = vw; endif;
  endfor;
  return wayState[vw] != W_PEND | forall w: Way do wayState[w] = W_PEND endforall;
end;

ruleset c: Client; gv: boolean; dbe: boolean; vw: Way do
  rule "clock"
    Busy() & (gv -> laneFull[c]) & (!gv -> c = 0)
    & (dbe -> (dbeBudget > 0 & CleanBankHit()))
    & VictimAllowed(vw)
  ==> begin
    Clock(c, gv, dbe, vw);
  end;
endruleset;

ruleset c: Client; op: Op; l: ClientLine; v: Val do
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
  !Busy() -> forall l: ClientLine do
    (exists w: Way do Usable(wayState[w]) & tagRam[w] = l & dataArr[w] = gVal[l] endexists)
    | (!(exists w: Way do Usable(wayState[w]) & tagRam[w] = l endexists) & mem[l] = gVal[l])
  endforall;

invariant "no cached line keeps a double-bit error"
  !Busy() -> forall w: Way do Usable(wayState[w]) -> !bankBad[w] endforall;

cover "read of a victim one cycle behind its eviction"
  NPID < 2 | (s4.valid & s4.victim & s3.valid & s3.r.line = wb.line);
cover "two requests to one line in the retry queue"
  NRETRY < 2 | (nretry = 2 & retry[0].line = retry[1].line);
cover "retry queue full with the pipeline busy"
  nretry = NRETRY & s4.valid;
cover "tag forwarded from S4"
  NPID < 2 | (s3.valid & s4.valid & s4.tagWr);
cover "refetch at S5 with a candidate behind it at S4"
  NRETRY < 2 | (s5.valid & s5.err & s4.valid & s4.cand & s4.kind = K_HIT & s4.way = s5.way);
cover "push from S5 ahead of an S3 push"
  NRETRY < 2 | (s5.valid & s5.err & !s5.replay & s4.valid & s4.kind = K_RETRY);
cover "replay refetched from S5"
  s5.valid & s5.replay & s5.err;
cover "a held line kept from draining"
  s3.valid & ndwq > 0 & !drainNext & dwq[0].fresh = 0 & s3.hold[dwq[0].way]
  & !s3.pick[dwq[0].way];
cover "hit taken from the write queue without a bank read"
  s4.valid & s4.kind = K_HIT & s4.fromQueue & !s4.fromBank;
cover "dirty victim read picked at S2"
  s4.valid & s4.victim & s4.fromBank;

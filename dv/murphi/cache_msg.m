-- Message model of one cache engine: requests, chains, locks, write-backs and AXI
-- Each rule is one message or one table step resolved atomically, as at S3.

const
  NCLIENT: 2;
  NLINE: 2;
  NWAY: 2;
  NPID: 3;
  NWB: 2;
  NRETRY: 1;
  NTAG: 2;
  NDRV: 2;
  NDEFER: 4;
  PID_RESERVE: 1;
  UNLOCK_STAGE: 1;

  -- workload bounds
  REQ_BUDGET: 3;
  DRV_BUDGET: 1;
  RERR_BUDGET: 1;
  BERR_BUDGET: 1;
  FOREIGN_BUDGET: 1;
  DIE_BUDGET: 1;
  DBE_BUDGET: 1;
  PREFETCH: true;
  -- the maintenance engine runs one command at a time, as the RTL does
  SERIAL_MAINT: false;

  -- fixes under test, each one switched off by the fault runs
  FIX_LOCK_FIRST: true;
  FIX_NEW_CHAIN_WAITS: true;
  FIX_PEND_UNTIL_CLOSE: true;
  FIX_REPLAY_OLDER: true;
  FIX_WAKE_OWN_ENTRY: true;
  FIX_HEAD_PID: true;
  FIX_WB_NOT_EVICTABLE: true;
  FIX_OWNER_WALK: true;
  FIX_MAINT_EXEMPT: true;
  FIX_WB_READ_SEES_OLD_CHAIN: true;
  FIX_POISON_WAITERS_AT_B: true;
  FIX_OWN_LEAVES_FIRST: true;
  FIX_ANSWER_WAITS_OWN: true;
  FIX_UNLOCK_WAITS_OWN: true;
  FIX_OWNER_JOINS: true;
  FIX_UNLOCK_HOLDS_PORT: true;
  FIX_POISON_FIRST: true;
  FIX_POISON_PASSES_LOCK: true;
  FIX_B_SPARES_LOCK_WAITERS: true;
  FIX_LOCK_WAITERS_POISONED: true;
  FIX_INV_WAITS_B: true;
  FIX_DBE_CLEAN_REFETCH: true;
  FIX_DBE_DIRTY_POISONS: true;
  FIX_DBE_LOCK_REFUSED: true;
  FIX_POISON_LINE_KEPT: true;
  FIX_MAINT_SKIPS_POISONED: true;
  FIX_POISON_MARKS_WAITERS: true;
  FIX_ECC_DROP_MARKS_WAITERS: true;

type
  Client: scalarset(NCLIENT);
  Line: scalarset(NLINE);
  Way: scalarset(NWAY);
  Pid: scalarset(NPID);
  Slot: scalarset(NWB);
  Tag: 0..NTAG-1;
  DrvTag: 0..NDRV-1;
  Val: 0..1;

  Op: enum { RD, WR, RL, WU, PF, INV, FUL, WBALL };
  Status: enum { OK, HOSTERR, POISON, NOTHELD };
  WayState: enum { W_INV, W_CLEAN, W_DIRTY, W_PEND, W_LOCKED, W_OTHER, W_WBQ, W_POISON };
  HeadState: enum { H_PARKED, H_WAITWB, H_FETCH, H_READY, H_WALK, H_LOCKQ, H_STAGE };
  Mode: enum { M_DATA, M_ERR, M_POISON, M_POISON_KEEP };
  WbState: enum { WB_FREE, WB_BUSY, WB_POISON };

  Req: record
    op: Op;
    drv: boolean;
    c: Client;
    tag: Tag;
    dtag: DrvTag;
    line: Line;
    val: Val;
  end;

  Entry: record
    used: boolean;
    pend: boolean;
    r: Req;
    next: Pid;
    -- chain anchor fields
    head: boolean;
    cam: boolean;
    line: Line;
    way: Way;
    first: Pid;
    tail: Pid;
    hs: HeadState;
    mode: Mode;
    data: Val;
    udirty: boolean;
    inv: boolean;
    invCmd: DrvTag;
    poison: boolean;
    rank: 0..NPID;
  end;

  WayRec: record
    st: WayState;
    line: Line;
    val: Val;
    owner: Client;
    ldirty: boolean;
    invCmd: DrvTag;
  end;

  WbRec: record
    st: WbState;
    line: Line;
    val: Val;
    applied: boolean;
    cmd: DrvTag;
    byWball: boolean;
  end;

  Engine: record
    busy: boolean;
    pid: Pid;
    pos: Pid;
    val: Val;
    dirty: boolean;
    mode: Mode;
    owner: Client;
    keptFirst: Pid;
    keptTail: Pid;
    lockPid: Pid;
    lockVal: Val;
  end;

  Outstanding: record
    busy: boolean;
    op: Op;
    line: Line;
    done: boolean;
    expVal: Val;
    expNotHeld: boolean;
    expPoison: boolean;
  end;

  Resp: record
    valid: boolean;
    st: Status;
    val: Val;
  end;

  ClientRec: record
    out: array[Tag] of Outstanding;
    resp: array[Tag] of Resp;
    lane: Req;
    laneFull: boolean;
    laneAfterUnlock: boolean;
    ulane: Req;
    ulaneFull: boolean;
    holds: boolean;
    lockLine: Line;
    lockPend: boolean;
    unlockSent: boolean;
    dead: boolean;
  end;

  DrvCmd: record
    busy: boolean;
    op: Op;
    line: Line;
  end;

  Deferred: record
    r: Req;
  end;

var
  tick: boolean;
  way: array[Way] of WayRec;
  mshr: array[Pid] of Entry;
  eng: Engine;
  retry: array[0..NRETRY-1] of Req;
  retryOwn: array[0..NRETRY-1] of boolean;
  retryPoison: array[0..NRETRY-1] of boolean;
  retrySlot: array[0..NRETRY-1] of boolean;
  slotWait: boolean;
  nretry: 0..NRETRY;
  lateValid: boolean;
  latePid: Pid;
  lateVal: Val;
  wb: array[Slot] of WbRec;
  mem: array[Line] of Val;
  arFlight: array[Pid] of boolean;
  waitq: array[0..NPID-1] of Pid;
  nwait: 0..NPID;
  wakeEv: boolean;
  lockOf: array[Client] of Line;
  cl: array[Client] of ClientRec;

  drvLane: Req;
  drvLaneFull: boolean;
  drvAgain: Req;
  drvAgainFull: boolean;
  drv: array[DrvTag] of DrvCmd;
  wbaActive: boolean;
  wbaCmd: DrvTag;
  wbaVisited: array[Way] of boolean;

  -- reference order: what the specification says each request sees
  gVal: array[Line] of Val;
  gLock: array[Line] of Client;
  gDefer: array[Line] of array[0..NDEFER-1] of Req;
  gNDefer: array[Line] of 0..NDEFER;
  gErr: array[Line] of boolean;

  budget: 0..REQ_BUDGET;
  drvBudget: 0..DRV_BUDGET;
  rerrBudget: 0..RERR_BUDGET;
  berrBudget: 0..BERR_BUDGET;
  foreignBudget: 0..FOREIGN_BUDGET;
  dieBudget: 0..DIE_BUDGET;
  dbeBudget: 0..DBE_BUDGET;
  dbeArmed: boolean;
  dbeRetried: boolean;

-------------------------------------------------------------------------------
-- helpers

function FreePids(): 0..NPID;
var n: 0..NPID;
begin
  n := 0;
  for p: Pid do
    if !mshr[p].used then n := n + 1; endif;
  endfor;
  return n;
end;

function PidFree(p: Pid): boolean;
begin
  return !mshr[p].used;
end;

function SlotsFree(): boolean;
begin
  for s: Slot do
    if wb[s].st = WB_FREE then return true; endif;
  endfor;
  return false;
end;

function AllSlotsPoisoned(): boolean;
begin
  for s: Slot do
    if wb[s].st != WB_POISON then return false; endif;
  endfor;
  return true;
end;

function WbInFlight(l: Line): boolean;
begin
  for s: Slot do
    if wb[s].st = WB_BUSY & wb[s].line = l then return true; endif;
  endfor;
  return false;
end;

function Evictable(w: Way): boolean;
begin
  if way[w].st = W_INV | way[w].st = W_OTHER then return true; endif;
  if way[w].st = W_POISON then return !FIX_POISON_LINE_KEPT; endif;
  if way[w].st = W_CLEAN | way[w].st = W_DIRTY then
    return !(FIX_WB_NOT_EVICTABLE & WbInFlight(way[w].line));
  endif;
  return false;
end;

function AnyEvictable(): boolean;
begin
  for w: Way do
    if Evictable(w) then return true; endif;
  endfor;
  return false;
end;

function OwnerLocked(r: Req): boolean;
begin
  if r.drv then return false; endif;
  if isundefined(lockOf[r.c]) then return false; endif;
  if lockOf[r.c] != r.line then return false; endif;
  for w: Way do
    if way[w].st = W_LOCKED & way[w].line = r.line & way[w].owner = r.c then
      return true;
    endif;
  endfor;
  return false;
end;

function PoisonSlotFor(l: Line): boolean;
begin
  for s: Slot do
    if wb[s].st = WB_POISON & wb[s].line = l then return true; endif;
  endfor;
  return false;
end;

-- a failed write-back, or a double-bit error in a dirty line
function LinePoisoned(l: Line): boolean;
begin
  if PoisonSlotFor(l) then return true; endif;
  for w: Way do
    if way[w].st = W_POISON & way[w].line = l then return true; endif;
  endfor;
  return false;
end;

-- maintenance requests that may not wait behind a lock or for a retry slot
function MaintUrgent(r: Req): boolean;
begin
  return r.drv & (r.op = FUL | (r.op = INV & PoisonSlotFor(r.line)));
end;

-- owner entries: requests of a client to the line its read-lock names, sent
-- to the retry queue before the lock is held
function OwnWait(c: Client): boolean;
begin
  for i: 0..NRETRY-1 do
    if i < nretry & retryOwn[i] & retry[i].c = c then return true; endif;
  endfor;
  return false;
end;

function OwnReady(i: 0..NRETRY-1): boolean;
begin
  return i < nretry & retryOwn[i] & OwnerLocked(retry[i]);
end;

-- the lock-table record is set at the read-lock's first S3
function RecordNames(c: Client; l: Line): boolean;
begin
  if !isundefined(lockOf[c]) & lockOf[c] = l then return true; endif;
  for p: Pid do
    if mshr[p].used & mshr[p].pend & !mshr[p].r.drv & mshr[p].r.op = RL
       & mshr[p].r.c = c & mshr[p].r.line = l then return true; endif;
  endfor;
  for i: 0..NRETRY-1 do
    if i < nretry & !retry[i].drv & retry[i].op = RL & retry[i].c = c & retry[i].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

function StageCount(): 0..NPID;
var n: 0..NPID;
begin
  n := 0;
  for p: Pid do
    if mshr[p].cam & mshr[p].hs = H_STAGE then n := n + 1; endif;
  endfor;
  return n;
end;

function UnlockGrantable(c: Client): boolean;
begin
  if StageCount() >= UNLOCK_STAGE then return false; endif;
  if FIX_UNLOCK_WAITS_OWN & OwnWait(c) then return false; endif;
  return true;
end;

function ExemptFromRetryCheck(r: Req; unlockLane: boolean): boolean;
begin
  if unlockLane then return true; endif;
  if OwnerLocked(r) & !OwnWait(r.c) then return true; endif;
  -- maintenance never enters the retry queue
  if r.drv & !MaintUrgent(r) then return true; endif;
  if FIX_MAINT_EXEMPT & MaintUrgent(r) then return true; endif;
  return false;
end;

function RetryMatch(l: Line; replay: boolean): boolean;
begin
  -- the head is entry 0, and a replay only looks at older entries
  for i: 0..NRETRY-1 do
    if i < nretry & retry[i].line = l then
      if !replay then return true; endif;
      if !FIX_REPLAY_OLDER then return true; endif;
    endif;
  endfor;
  return false;
end;

function CamOpen(l: Line): boolean;
begin
  for p: Pid do
    if mshr[p].cam & mshr[p].line = l & !mshr[p].inv then return true; endif;
  endfor;
  return false;
end;

function InvChainOpen(l: Line): boolean;
begin
  for p: Pid do
    if mshr[p].cam & mshr[p].line = l & mshr[p].inv then return true; endif;
  endfor;
  for w: Way do
    if way[w].st = W_WBQ & way[w].line = l then return true; endif;
  endfor;
  return false;
end;

function CamFind(l: Line; self: Pid; selfValid: boolean): boolean;
begin
  for p: Pid do
    if mshr[p].cam & mshr[p].line = l & !mshr[p].inv then
      if !(selfValid & p = self & FIX_WAKE_OWN_ENTRY) then return true; endif;
    endif;
  endfor;
  return false;
end;

-------------------------------------------------------------------------------
-- reference order

procedure GApply(r: Req);
var l: Line;
begin
  l := r.line;
  if r.drv then
    -- an invalidate that drops a poisoned line acts when it frees the slot
    if r.op = FUL then
      undefine gLock[l];
    endif;
  else
    switch r.op
    case RD:
      if isundefined(gVal[l]) then
        undefine cl[r.c].out[r.tag].expVal;
      else
        cl[r.c].out[r.tag].expVal := gVal[l];
      endif;
      cl[r.c].out[r.tag].done := true;
    case RL:
      if isundefined(gVal[l]) then
        undefine cl[r.c].out[r.tag].expVal;
      else
        cl[r.c].out[r.tag].expVal := gVal[l];
      endif;
      cl[r.c].out[r.tag].done := true;
      gLock[l] := r.c;
    case WR:
      gVal[l] := r.val;
      cl[r.c].out[r.tag].done := true;
    case WU:
      cl[r.c].out[r.tag].done := true;
      if !isundefined(gLock[l]) & gLock[l] = r.c then
        gVal[l] := r.val;
        undefine gLock[l];
        cl[r.c].out[r.tag].expNotHeld := false;
      else
        cl[r.c].out[r.tag].expNotHeld := true;
      endif;
    case PF:
    endswitch;
  endif;
end;

-- after an unlock, deferred requests take effect in grant order; once one of
-- them takes the lock, the new owner's requests go on and the rest wait again
procedure GDrain(l: Line);
var n: 0..NDEFER;
    keep: array[0..NDEFER-1] of Req;
    nk: 0..NDEFER;
begin
  n := gNDefer[l];
  nk := 0;
  for i: 0..NDEFER-1 do undefine keep[i]; endfor;
  for i: 0..NDEFER-1 do
    if i < n then
      if isundefined(gLock[l]) | (!gDefer[l][i].drv & gLock[l] = gDefer[l][i].c) then
        GApply(gDefer[l][i]);
      else
        keep[nk] := gDefer[l][i];
        nk := nk + 1;
      endif;
    endif;
  endfor;
  for i: 0..NDEFER-1 do
    if i < nk then gDefer[l][i] := keep[i]; else undefine gDefer[l][i]; endif;
  endfor;
  gNDefer[l] := nk;
end;

-- a write stores the opposite of the latest value in grant order, so any
-- lost or overtaken write is seen by a later read
function NewValue(l: Line): Val;
begin
  if isundefined(gVal[l]) then return 1; endif;
  return 1 - gVal[l];
end;

procedure GGrant(r: Req);
var l: Line;
begin
  l := r.line;
  if r.op = WBALL then return; endif;
  if !r.drv & !isundefined(gLock[l]) & gLock[l] != r.c & r.op != WU & r.op != PF
     & LinePoisoned(l) then
    -- answered ST_POISONED at t+5 instead of waiting behind the lock
    cl[r.c].out[r.tag].done := true;
  elsif !r.drv & !isundefined(gLock[l]) & gLock[l] != r.c & r.op != WU then
    assert gNDefer[l] < NDEFER "reference deferral list overflow";
    gDefer[l][gNDefer[l]] := r;
    gNDefer[l] := gNDefer[l] + 1;
  else
    GApply(r);
    if (r.op = WU | r.op = FUL) & isundefined(gLock[l]) then GDrain(l); endif;
  endif;
end;

-- requests of the line in the retry queue are answered ST_POISONED at their
-- replay, ahead of any lock, so the reference takes them as done now
procedure GRetryPoisoned(l: Line);
var keep: array[0..NDEFER-1] of Req; nk: 0..NDEFER; queued: boolean;
begin
  for i: 0..NRETRY-1 do
    if i < nretry & !retry[i].drv & retry[i].op != PF & retry[i].line = l
       & !OwnerLocked(retry[i]) then
      cl[retry[i].c].out[retry[i].tag].expPoison := true;
    endif;
  endfor;
  nk := 0;
  for i: 0..NDEFER-1 do undefine keep[i]; endfor;
  for i: 0..NDEFER-1 do
    if i < gNDefer[l] then
      queued := false;
      for j: 0..NRETRY-1 do
        if j < nretry & !retry[j].drv & retry[j].c = gDefer[l][i].c
           & retry[j].tag = gDefer[l][i].tag then queued := true; endif;
      endfor;
      if queued then
        cl[gDefer[l][i].c].out[gDefer[l][i].tag].done := true;
      else
        keep[nk] := gDefer[l][i];
        nk := nk + 1;
      endif;
    endif;
  endfor;
  for i: 0..NDEFER-1 do
    if i < nk then gDefer[l][i] := keep[i]; else undefine gDefer[l][i]; endif;
  endfor;
  gNDefer[l] := nk;
end;

-------------------------------------------------------------------------------
-- responses

-- the client takes every response as soon as it is sent, and checks it
-- against the reference order then
procedure TakeResponse(c: Client; t: Tag);
var o: Outstanding; rs: Resp;
begin
  o := cl[c].out[t];
  rs := cl[c].resp[t];
  assert o.busy "response with no request";
  assert o.done "response ahead of its turn behind a lock";
  if o.expPoison then
    assert rs.st = POISON "request that waited while its line was lost not poisoned";
  endif;
  if rs.st = OK then
    if (o.op = RD | o.op = RL) & !isundefined(o.expVal) then
      assert rs.val = o.expVal "read does not return the latest write";
    endif;
    if o.op = WU then assert !o.expNotHeld "unlock accepted from a non-owner"; endif;
  elsif rs.st = NOTHELD then
    assert o.op = WU & o.expNotHeld "unexpected not-held status";
  else
    assert gErr[o.line] "error status with no host or ECC error";
  endif;
  if o.op = RL then
    cl[c].lockPend := false;
    if rs.st = OK then cl[c].holds := true; cl[c].lockLine := o.line; endif;
  endif;
  if o.op = WU then
    cl[c].holds := false;
    undefine cl[c].lockLine;
    cl[c].unlockSent := false;
  endif;
  undefine cl[c].out[t];
  cl[c].out[t].busy := false;
  undefine cl[c].resp[t];
  cl[c].resp[t].valid := false;
end;

procedure Respond(r: Req; st: Status; v: Val);
begin
  if r.drv then
    assert drv[r.dtag].busy "driver response for no command";
    undefine drv[r.dtag];
    drv[r.dtag].busy := false;
    return;
  endif;
  if r.op = PF then return; endif;
  assert cl[r.c].out[r.tag].busy "response for a tag with no request";
  assert !cl[r.c].resp[r.tag].valid "second response for one request";
  cl[r.c].resp[r.tag].valid := true;
  cl[r.c].resp[r.tag].st := st;
  if st = OK & (r.op = RD | r.op = RL) then
    cl[r.c].resp[r.tag].val := v;
  endif;
  if st = HOSTERR | st = POISON then
    if r.op = WR then
      -- the failed write never happened, so reads ordered after it are not checked
      undefine gVal[r.line];
      for c: Client do
        for t: Tag do
          if cl[c].out[t].busy & cl[c].out[t].line = r.line then
            undefine cl[c].out[t].expVal;
          endif;
        endfor;
      endfor;
    endif;
    if r.op = RL then
      for i: 0..NRETRY-1 do
        if i < nretry & !retry[i].drv & retry[i].c = r.c then retryOwn[i] := false; endif;
      endfor;
    endif;
    -- a read-lock that failed never held the lock
    if r.op = RL & !isundefined(gLock[r.line]) & gLock[r.line] = r.c then
      undefine gLock[r.line];
      GDrain(r.line);
    endif;
  endif;
  TakeResponse(r.c, r.tag);
end;

-------------------------------------------------------------------------------
-- table steps

procedure FreePid(p: Pid);
begin
  undefine mshr[p];
  mshr[p].used := false;
  mshr[p].cam := false;
  mshr[p].head := false;
  mshr[p].pend := false;
  mshr[p].inv := false;
end;

procedure NewEntry(p: Pid; r: Req);
begin
  assert PidFree(p) "allocated a busy PID";
  FreePid(p);
  mshr[p].used := true;
  mshr[p].pend := true;
  mshr[p].r := r;
end;

procedure NewHead(p: Pid; r: Req; l: Line);
var rank: 0..NPID;
begin
  -- a chain opened behind hidden chains of its line fetches after all of them
  rank := 0;
  for q: Pid do
    if mshr[q].cam & mshr[q].line = l & mshr[q].rank >= rank then rank := mshr[q].rank + 1; endif;
  endfor;
  NewEntry(p, r);
  mshr[p].rank := rank;
  mshr[p].head := true;
  mshr[p].cam := true;
  mshr[p].line := l;
  mshr[p].first := p;
  mshr[p].tail := p;
  mshr[p].mode := M_DATA;
  mshr[p].udirty := false;
  mshr[p].poison := false;
end;

procedure Append(h: Pid; p: Pid; r: Req);
var t: Pid;
begin
  NewEntry(p, r);
  t := mshr[h].tail;
  assert mshr[t].used "append to a free tail";
  mshr[t].next := p;
  mshr[h].tail := p;
end;

procedure WriteBack(s: Slot; l: Line; v: Val);
begin
  assert wb[s].st = WB_FREE "write-back into a busy slot";
  wb[s].st := WB_BUSY;
  wb[s].line := l;
  wb[s].val := v;
  wb[s].applied := false;
  wb[s].byWball := false;
  undefine wb[s].cmd;
end;

procedure Evict(w: Way; s: Slot);
begin
  if way[w].st = W_DIRTY then
    WriteBack(s, way[w].line, way[w].val);
  endif;
  undefine way[w];
  way[w].st := W_INV;
end;

-- a write-unlock or forced unlock: release the line and any chain behind it
procedure Unlock(w: Way; hasVal: boolean; v: Val);
var l: Line; o: Client; found: boolean;
begin
  l := way[w].line;
  o := way[w].owner;
  undefine lockOf[o];
  for i: 0..NRETRY-1 do
    if i < nretry & !retry[i].drv & retry[i].c = o then retryOwn[i] := false; endif;
  endfor;
  if hasVal then way[w].val := v; way[w].ldirty := true; endif;
  found := false;
  for h: Pid do
    if mshr[h].cam & mshr[h].line = l & mshr[h].hs = H_LOCKQ then
      found := true;
      -- the unlock lane's merged line passes the unlock stage on its way to the line RAM
      if hasVal then
        assert StageCount() < UNLOCK_STAGE "unlock stage overflow";
        mshr[h].hs := H_STAGE;
      else
        mshr[h].hs := H_READY;
      endif;
      -- only the owner reaches the cached copy of a line whose write-back failed
      if FIX_LOCK_WAITERS_POISONED & PoisonSlotFor(l) then
        mshr[h].mode := M_POISON_KEEP;
      else
        mshr[h].mode := M_DATA;
      endif;
      mshr[h].data := way[w].val;
      mshr[h].udirty := way[w].ldirty;
      if FIX_PEND_UNTIL_CLOSE then
        way[w].st := W_PEND;
      else
        way[w].st := (way[w].ldirty ? W_DIRTY : W_CLEAN);
        wakeEv := true;
      endif;
    endif;
  endfor;
  if !found then
    way[w].st := (way[w].ldirty ? W_DIRTY : W_CLEAN);
    wakeEv := true;
  endif;
  undefine way[w].owner;
  undefine way[w].ldirty;
end;

procedure ApplyOwner(r: Req; w: Way);
begin
  switch r.op
  case RD:
    Respond(r, OK, way[w].val);
  case WR:
    way[w].val := r.val;
    way[w].ldirty := true;
    Respond(r, OK, 0);
  case WU:
    Unlock(w, true, r.val);
    Respond(r, OK, 0);
  case RL:
    Respond(r, NOTHELD, 0);
  case PF:
  endswitch;
end;

function WayOf(l: Line; st: WayState): boolean;
begin
  for w: Way do
    if way[w].st = st & way[w].line = l then return true; endif;
  endfor;
  return false;
end;

procedure MarkRetry(l: Line);
begin
  for i: 0..NRETRY-1 do
    if i < nretry & !retry[i].drv & retry[i].line = l then retryPoison[i] := true; endif;
  endfor;
end;

-- driver invalidate and forced unlock at S3
procedure ResolveMaint(r: Req; s: Slot; var toRetry: boolean);
var l: Line; done: boolean; freed: boolean;
begin
  l := r.line;
  done := true;
  if r.op = FUL then
    for w: Way do
      if way[w].st = W_LOCKED & way[w].line = l then Unlock(w, false, 0); endif;
    endfor;
  else
    freed := false;
    for t: Slot do
      if wb[t].st = WB_POISON & wb[t].line = l then
        undefine wb[t];
        wb[t].st := WB_FREE;
        freed := true;
        wakeEv := true;
        -- requests of the line still queued were granted before this invalidate
        if FIX_POISON_MARKS_WAITERS then MarkRetry(l); endif;
      endif;
    endfor;
    for w: Way do
      if way[w].st = W_POISON & way[w].line = l then
        undefine way[w];
        way[w].st := W_INV;
        freed := true;
        wakeEv := true;
        if FIX_ECC_DROP_MARKS_WAITERS then MarkRetry(l); endif;
      endif;
    endfor;
    -- the host copy is current again
    if freed then undefine gVal[l]; endif;
    if !freed & CamOpen(l) then
      -- mark the open chain: its waiters are served, the line is not installed
      for h: Pid do
        if mshr[h].cam & mshr[h].line = l & !mshr[h].inv then
          assert mshr[h].hs != H_LOCKQ "invalidate of a locked line";
          mshr[h].inv := true;
          mshr[h].invCmd := r.dtag;
          done := false;
        endif;
      endfor;
    else
      -- with every slot poisoned a dirty line is left cached and dirty, and
      -- the command completes with HOST_ERR
      for w: Way do
        if (way[w].st = W_CLEAN | way[w].st = W_DIRTY) & way[w].line = l
           & !(way[w].st = W_DIRTY & !freed & FIX_MAINT_SKIPS_POISONED & AllSlotsPoisoned()) then
          if way[w].st = W_DIRTY & !freed then
            if wb[s].st != WB_FREE | (FIX_INV_WAITS_B & WbInFlight(l)) then
              slotWait := wb[s].st != WB_FREE;
              toRetry := true;
              return;
            endif;
            WriteBack(s, l, way[w].val);
            wb[s].cmd := r.dtag;
            done := false;
          endif;
          undefine way[w];
          way[w].st := W_INV;
          wakeEv := true;
        endif;
      endfor;
    endif;
  endif;
  if done then Respond(r, OK, 0); endif;
end;

-- one request at S3; p, s and w are a free PID, a free slot and a victim if any
procedure Resolve(r: Req; replay: boolean; self: Pid; selfValid: boolean;
                  p: Pid; s: Slot; w: Way; var toRetry: boolean);
var l: Line; hit: boolean; lw: Way;
begin
  toRetry := false;
  l := r.line;

  -- 0. forced unlock and poisoned-slot invalidate
  if FIX_MAINT_EXEMPT & MaintUrgent(r) then
    ResolveMaint(r, s, toRetry);
    return;
  endif;

  -- 1. lock owner, and write-unlock from a non-owner
  if FIX_LOCK_FIRST then
    if OwnerLocked(r) then
      -- a new owner request joins the client's older entries in the retry queue
      if FIX_OWNER_JOINS & !replay & r.op != WU & OwnWait(r.c) then
        toRetry := true;
        return;
      endif;
      for v: Way do
        if way[v].st = W_LOCKED & way[v].line = l then ApplyOwner(r, v); endif;
      endfor;
      return;
    endif;
    if !r.drv & r.op = WU then
      Respond(r, NOTHELD, 0);
      return;
    endif;
  endif;

  -- poisoned write-back slot, ahead of the retry-queue and CAM matches
  if FIX_POISON_FIRST & !selfValid & !r.drv & LinePoisoned(l)
     & (FIX_POISON_PASSES_LOCK | !WayOf(l, W_LOCKED)) then
    if r.op != PF then Respond(r, POISON, 0); endif;
    return;
  endif;

  -- 2. older request to the line in the retry queue
  if !selfValid & !r.drv & RetryMatch(l, replay) then
    if r.op = PF then return; endif;
    toRetry := true;
    return;
  endif;

  -- 3. open chain: merge
  if CamFind(l, self, selfValid) then
    if r.op = PF then return; endif;
    if r.drv & r.op = INV then
      ResolveMaint(r, s, toRetry);
      return;
    endif;
    if selfValid then
      -- woken head appended to its own chain, so it leaves the wait queue for good
      mshr[mshr[self].tail].next := self;
      mshr[self].tail := self;
      return;
    endif;
    if !PidFree(p) then toRetry := true; return; endif;
    for h: Pid do
      if mshr[h].cam & mshr[h].line = l & !mshr[h].inv then Append(h, p, r); endif;
    endfor;
    return;
  endif;

  if !FIX_LOCK_FIRST then
    if OwnerLocked(r) then
      for v: Way do
        if way[v].st = W_LOCKED & way[v].line = l then ApplyOwner(r, v); endif;
      endfor;
      return;
    endif;
    if !r.drv & r.op = WU then
      Respond(r, NOTHELD, 0);
      return;
    endif;
  endif;

  if r.drv then
    ResolveMaint(r, s, toRetry);
    return;
  endif;

  -- 4. tag hit
  hit := false;
  for v: Way do
    if (way[v].st = W_CLEAN | way[v].st = W_DIRTY | way[v].st = W_LOCKED) & way[v].line = l then
      hit := true;
      lw := v;
    endif;
  endfor;
  if hit then
    if way[lw].st = W_LOCKED then
      -- behind another client's lock
      if r.op = PF then return; endif;
      if !PidFree(p) then toRetry := true; return; endif;
      assert !selfValid "woken head hits a locked line";
      NewHead(p, r, l);
      mshr[p].way := lw;
      mshr[p].hs := H_LOCKQ;
      return;
    endif;
    if dbeArmed & !selfValid & r.op != PF then
      -- double-bit data error found by this hit
      dbeArmed := false;
      if way[lw].st = W_DIRTY & FIX_DBE_DIRTY_POISONS then
        gErr[l] := true;
        if r.op = RL & !FIX_DBE_LOCK_REFUSED then
          lockOf[r.c] := l;
          way[lw].ldirty := true;
          way[lw].st := W_LOCKED;
          way[lw].owner := r.c;
        else
          way[lw].st := W_POISON;
          GRetryPoisoned(l);
        endif;
        Respond(r, POISON, 0);
        return;
      endif;
      undefine way[lw];
      way[lw].st := W_INV;
      wakeEv := true;
      if FIX_DBE_CLEAN_REFETCH then
        dbeRetried := true;
        toRetry := true;
      else
        Respond(r, POISON, 0);
      endif;
      return;
    endif;
    switch r.op
    case RD:
      Respond(r, OK, way[lw].val);
    case WR:
      way[lw].val := r.val;
      way[lw].st := W_DIRTY;
      Respond(r, OK, 0);
    case RL:
      lockOf[r.c] := l;
      way[lw].ldirty := (way[lw].st = W_DIRTY);
      way[lw].st := W_LOCKED;
      way[lw].owner := r.c;
      Respond(r, OK, way[lw].val);
    case PF:
    endswitch;
    return;
  endif;

  -- 5. write-back buffer
  if LinePoisoned(l) & !selfValid then
    Respond(r, POISON, 0);
    return;
  endif;
  -- an invalidated chain still open for the line holds newer data than the
  -- slot, and a write-back caused by an invalidate never serves reads
  for t: Slot do
    if wb[t].st = WB_BUSY & wb[t].line = l & r.op = RD & !selfValid
       & isundefined(wb[t].cmd)
       & (!FIX_WB_READ_SEES_OLD_CHAIN | !InvChainOpen(l)) then
      Respond(r, OK, wb[t].val);
      return;
    endif;
  endfor;

  -- 6. miss
  if !selfValid then
    if r.op = PF & FreePids() <= PID_RESERVE then return; endif;
    if !PidFree(p) then
      if r.op = PF then return; endif;
      toRetry := true;
      return;
    endif;
  endif;
  if !Evictable(w) then
    -- no victim in the set: park with a PID
    if selfValid then
      mshr[self].hs := H_PARKED;
      waitq[nwait] := self;
      nwait := nwait + 1;
    else
      if r.op = PF then return; endif;
      NewHead(p, r, l);
      mshr[p].hs := H_PARKED;
      waitq[nwait] := p;
      nwait := nwait + 1;
    endif;
    return;
  endif;
  if way[w].st = W_DIRTY & wb[s].st != WB_FREE then
    if selfValid then
      mshr[self].hs := H_PARKED;
      waitq[nwait] := self;
      nwait := nwait + 1;
      return;
    endif;
    if r.op = PF then return; endif;
    slotWait := true;
    toRetry := true;
    return;
  endif;
  Evict(w, s);
  if !selfValid then
    NewHead(p, r, l);
    way[w].st := W_PEND;
    way[w].line := l;
    mshr[p].way := w;
    mshr[p].hs := H_WAITWB;
  else
    way[w].st := W_PEND;
    way[w].line := l;
    mshr[self].way := w;
    mshr[self].hs := H_WAITWB;
  endif;
end;

-------------------------------------------------------------------------------
-- start

startstate
begin
  tick := false;
  for w: Way do undefine way[w]; way[w].st := W_INV; endfor;
  for p: Pid do FreePid(p); arFlight[p] := false; endfor;
  undefine eng;
  eng.busy := false;
  for i: 0..NRETRY-1 do undefine retry[i]; retryOwn[i] := false; retryPoison[i] := false;
    retrySlot[i] := false;
  endfor;
  slotWait := false;
  nretry := 0;
  lateValid := false;
  undefine latePid;
  undefine lateVal;
  for s: Slot do undefine wb[s]; wb[s].st := WB_FREE; endfor;
  for l: Line do
    mem[l] := 0;
    gVal[l] := 0;
    undefine gLock[l];
    for i: 0..NDEFER-1 do undefine gDefer[l][i]; endfor;
    gNDefer[l] := 0;
    gErr[l] := false;
  endfor;
  for i: 0..NPID-1 do undefine waitq[i]; endfor;
  nwait := 0;
  wakeEv := false;
  for c: Client do
    undefine lockOf[c];
    undefine cl[c];
    for t: Tag do
      cl[c].out[t].busy := false;
      cl[c].resp[t].valid := false;
    endfor;
    cl[c].laneFull := false;
    cl[c].laneAfterUnlock := false;
    cl[c].ulaneFull := false;
    cl[c].holds := false;
    cl[c].lockPend := false;
    cl[c].unlockSent := false;
    cl[c].dead := false;
  endfor;
  undefine drvLane;
  drvLaneFull := false;
  undefine drvAgain;
  drvAgainFull := false;
  for k: DrvTag do undefine drv[k]; drv[k].busy := false; endfor;
  wbaActive := false;
  undefine wbaCmd;
  for w: Way do wbaVisited[w] := false; endfor;
  budget := REQ_BUDGET;
  drvBudget := DRV_BUDGET;
  rerrBudget := RERR_BUDGET;
  berrBudget := BERR_BUDGET;
  foreignBudget := FOREIGN_BUDGET;
  dieBudget := DIE_BUDGET;
  dbeBudget := DBE_BUDGET;
  dbeArmed := false;
  dbeRetried := false;
end;

-- a command other than the one waiting in the lane has not completed
function CmdRunning(): boolean;
begin
  for k: DrvTag do
    if drv[k].busy & !(drvLaneFull & drvLane.dtag = k) then return true; endif;
  endfor;
  return false;
end;

function DrvFree(): boolean;
begin
  for k: DrvTag do
    if !drv[k].busy then return true; endif;
  endfor;
  return false;
end;

function PickDrv(): DrvTag;
begin
  for k: DrvTag do
    if !drv[k].busy then return k; endif;
  endfor;
  return 0;
end;

function LockActivity(l: Line): boolean;
begin
  if !isundefined(gLock[l]) then return true; endif;
  for c: Client do
    for t: Tag do
      if cl[c].out[t].busy & cl[c].out[t].op = RL & cl[c].out[t].line = l then return true; endif;
    endfor;
  endfor;
  for w: Way do
    if way[w].st = W_LOCKED & way[w].line = l then return true; endif;
  endfor;
  return false;
end;

-- a lock held, or a read-lock in a chain or walk
function LockTaken(l: Line): boolean;
begin
  if WayOf(l, W_LOCKED) then return true; endif;
  for p: Pid do
    if mshr[p].used & mshr[p].pend & !mshr[p].r.drv & mshr[p].r.op = RL & mshr[p].r.line = l then
      return true;
    endif;
  endfor;
  return false;
end;

function DrvPending(op: Op; l: Line): boolean;
begin
  for k: DrvTag do
    if drv[k].busy & drv[k].op = op & drv[k].line = l then return true; endif;
  endfor;
  if drvLaneFull & drvLane.op = op & drvLane.line = l then return true; endif;
  return false;
end;

-------------------------------------------------------------------------------
-- clients

function FreeTag(c: Client): boolean;
begin
  for t: Tag do
    if !cl[c].out[t].busy then return true; endif;
  endfor;
  return false;
end;

function PickTag(c: Client): Tag;
begin
  for t: Tag do
    if !cl[c].out[t].busy then return t; endif;
  endfor;
  return 0;
end;

procedure Issue(c: Client; op: Op; l: Line; v: Val; unlockLane: boolean);
var r: Req; t: Tag;
begin
  undefine r;
  r.op := op;
  r.drv := false;
  r.c := c;
  r.line := l;
  if op = WR | op = WU then r.val := v; endif;
  if op != PF then
    t := PickTag(c);
    r.tag := t;
    cl[c].out[t].busy := true;
    cl[c].out[t].op := op;
    cl[c].out[t].line := l;
    cl[c].out[t].done := false;
    undefine cl[c].out[t].expVal;
    cl[c].out[t].expNotHeld := false;
    cl[c].out[t].expPoison := false;
  endif;
  if unlockLane then
    cl[c].ulane := r;
    cl[c].ulaneFull := true;
  else
    cl[c].lane := r;
    cl[c].laneFull := true;
    cl[c].laneAfterUnlock := cl[c].ulaneFull;
  endif;
end;

ruleset c: Client; l: Line; v: Val do
  rule "client read"
    budget > 0 & !cl[c].dead & !cl[c].laneFull & FreeTag(c) & v = 0
  ==> begin budget := budget - 1; Issue(c, RD, l, v, false); end;

  -- the value is chosen at the grant (see NewValue)
  rule "client write"
    budget > 0 & !cl[c].dead & !cl[c].laneFull & FreeTag(c) & v = 1
  ==> begin budget := budget - 1; Issue(c, WR, l, v, false); end;

  rule "client prefetch"
    PREFETCH & budget > 0 & !cl[c].dead & !cl[c].laneFull & v = 0
  ==> begin budget := budget - 1; Issue(c, PF, l, v, false); end;

  rule "client read-lock"
    budget > 0 & !cl[c].dead & !cl[c].laneFull & FreeTag(c) & v = 0
    & !cl[c].holds & !cl[c].lockPend & !DrvPending(INV, l)
  ==> begin budget := budget - 1; cl[c].lockPend := true; Issue(c, RL, l, v, false); end;

  rule "client write-unlock"
    !cl[c].dead & !cl[c].ulaneFull & FreeTag(c) & cl[c].holds & cl[c].lockLine = l
    & !cl[c].unlockSent & v = 1
  ==> begin cl[c].unlockSent := true; Issue(c, WU, l, v, true); end;
endruleset;

ruleset c: Client do
  rule "client abandons its lock"
    dieBudget > 0 & !cl[c].dead & cl[c].holds & !cl[c].unlockSent
  ==> begin dieBudget := dieBudget - 1; cl[c].dead := true; end;
endruleset;


-------------------------------------------------------------------------------
-- driver

procedure DrvIssue(op: Op; l: Line);
var r: Req; k: DrvTag;
begin
  undefine r;
  k := PickDrv();
  r.op := op;
  r.drv := true;
  r.dtag := k;
  if op != WBALL then r.line := l; endif;
  drv[k].busy := true;
  drv[k].op := op;
  if op != WBALL then drv[k].line := l; endif;
  drvLane := r;
  drvLaneFull := true;
end;

ruleset l: Line do
  -- the driver keeps invalidates away from lines whose QP can still lock them
  rule "driver invalidate"
    drvBudget > 0 & !drvLaneFull & DrvFree() & !LockActivity(l)
  ==> begin drvBudget := drvBudget - 1; DrvIssue(INV, l); end;

  -- it may do so while a read-lock of the line waits in the retry queue,
  -- since the invalidate then only frees the slot
  rule "driver frees poisoned slot"
    LinePoisoned(l) & !drvLaneFull & DrvFree() & !DrvPending(INV, l) & !LockTaken(l)
  ==> begin DrvIssue(INV, l); end;

  rule "driver forces unlock of an abandoned lock"
    !drvLaneFull & DrvFree() & !DrvPending(FUL, l)
    & exists c: Client do cl[c].dead & cl[c].holds & cl[c].lockLine = l
      & !isundefined(lockOf[c]) endexists
  ==> begin DrvIssue(FUL, l); end;
endruleset;

rule "driver write-back-all"
  drvBudget > 0 & !drvLaneFull & DrvFree() & !wbaActive
==> var l: Line;
begin
  undefine l;
  drvBudget := drvBudget - 1;
  DrvIssue(WBALL, l);
end;

-------------------------------------------------------------------------------
-- grant and S3

procedure PushRetry(r: Req);
begin
  assert nretry < NRETRY "retry queue overflow";
  assert !r.drv "maintenance request in the retry queue";
  retry[nretry] := r;
  retryOwn[nretry] := !r.drv & (r.op = RD | r.op = WR) & RecordNames(r.c, r.line);
  retryPoison[nretry] := false;
  retrySlot[nretry] := slotWait;
  slotWait := false;
  nretry := nretry + 1;
end;

procedure PopRetry(i: 0..NRETRY-1);
begin
  for j: 0..NRETRY-1 do
    if j >= i & j + 1 < nretry then
      retry[j] := retry[j + 1];
      retryOwn[j] := retryOwn[j + 1];
      retryPoison[j] := retryPoison[j + 1];
      retrySlot[j] := retrySlot[j + 1];
    endif;
  endfor;
  nretry := nretry - 1;
  undefine retry[nretry];
  retryOwn[nretry] := false;
  retryPoison[nretry] := false;
  retrySlot[nretry] := false;
end;

-- the interface answers a request to a poisoned line at t+5
function AnsweredAtS3(r: Req): boolean;
begin
  return !r.drv & r.op != PF & LinePoisoned(r.line) & !OwnerLocked(r);
end;

procedure CheckAnswered(r: Req; due: boolean);
begin
  if due then
    assert !cl[r.c].out[r.tag].busy "request to a poisoned line not answered at S3";
  endif;
end;

ruleset c: Client; p: Pid; s: Slot; w: Way do
  rule "grant client request"
    cl[c].laneFull
    & !(FIX_UNLOCK_HOLDS_PORT & cl[c].ulaneFull)
    & (nretry < NRETRY | ExemptFromRetryCheck(cl[c].lane, false))
    & (PidFree(p) | FreePids() = 0)
    & (wb[s].st = WB_FREE | !SlotsFree())
    & (Evictable(w) | !AnyEvictable())
  ==> var r: Req; back: boolean; due: boolean;
  begin
    assert !(cl[c].laneAfterUnlock & cl[c].ulaneFull) "request passes its client's earlier unlock";
    r := cl[c].lane;
    undefine cl[c].lane;
    cl[c].laneFull := false;
    cl[c].laneAfterUnlock := false;
    if r.op = WR then r.val := NewValue(r.line); endif;
    due := AnsweredAtS3(r);
    GGrant(r);
    Resolve(r, false, p, false, p, s, w, back);
    if back then PushRetry(r); endif;
    CheckAnswered(r, due);
  end;

  rule "grant client unlock lane"
    cl[c].ulaneFull & UnlockGrantable(c)
    & (PidFree(p) | FreePids() = 0)
    & (wb[s].st = WB_FREE | !SlotsFree())
    & (Evictable(w) | !AnyEvictable())
  ==> var r: Req; back: boolean;
  begin
    r := cl[c].ulane;
    undefine cl[c].ulane;
    cl[c].ulaneFull := false;
    r.val := NewValue(r.line);
    GGrant(r);
    Resolve(r, false, p, false, p, s, w, back);
    if back then PushRetry(r); endif;
  end;
endruleset;

ruleset p: Pid; s: Slot; w: Way do
  rule "grant driver request"
    drvLaneFull & drvLane.op != WBALL & !(SERIAL_MAINT & CmdRunning())
    & (nretry < NRETRY | ExemptFromRetryCheck(drvLane, false))
    & (PidFree(p) | FreePids() = 0)
    & (wb[s].st = WB_FREE | !SlotsFree())
    & (Evictable(w) | !AnyEvictable())
  ==> var r: Req; back: boolean;
  begin
    r := drvLane;
    undefine drvLane;
    drvLaneFull := false;
    GGrant(r);
    Resolve(r, false, p, false, p, s, w, back);
    slotWait := false;
    if back then
      drvAgain := r;
      drvAgainFull := true;
    endif;
  end;

  -- a line that cannot be finished yet is answered "again" and offered once more
  rule "maintenance line offered again"
    drvAgainFull
    & (PidFree(p) | FreePids() = 0)
    & (wb[s].st = WB_FREE | !SlotsFree())
    & (Evictable(w) | !AnyEvictable())
  ==> var r: Req; back: boolean;
  begin
    r := drvAgain;
    Resolve(r, false, p, false, p, s, w, back);
    slotWait := false;
    if !back then
      undefine drvAgain;
      drvAgainFull := false;
    endif;
  end;

  -- the head waits for a free slot only if S3 sent it back for want of one,
  -- so poisoned slots do not stop the requests that need none
  rule "replay retry head"
    nretry > 0 & FreePids() > 0 & PidFree(p)
    & (wb[s].st = WB_FREE | (!retrySlot[0] & !SlotsFree()))
    & (Evictable(w) | !AnyEvictable())
    & !(FIX_OWN_LEAVES_FIRST & OwnReady(0))
  ==> var r: Req; back: boolean; due: boolean;
  begin
    r := retry[0];
    if retryPoison[0] & !OwnerLocked(r) then
      Respond(r, POISON, 0);
      PopRetry(0);
    else
      due := AnsweredAtS3(r);
      Resolve(r, true, p, false, p, s, w, back);
      if back then
        retrySlot[0] := slotWait;
        slotWait := false;
      else
        PopRetry(0);
      endif;
      CheckAnswered(r, due);
    endif;
  end;

  rule "wake parked head"
    wakeEv & nwait > 0 & (Evictable(w) | !AnyEvictable())
    & (wb[s].st = WB_FREE | !SlotsFree())
  ==> var h: Pid; back: boolean;
  begin
    wakeEv := false;
    h := waitq[0];
    for i: 0..NPID-1 do
      if i + 1 < nwait then waitq[i] := waitq[i + 1]; endif;
    endfor;
    nwait := nwait - 1;
    undefine waitq[nwait];
    Resolve(mshr[h].r, false, h, true, p, s, w, back);
    assert !back "woken head sent to the retry queue";
  end;
endruleset;

-- the oldest owner entry of a held lock leaves from anywhere, with no PID
ruleset i: 0..NRETRY-1 do
  rule "owner entry leaves the retry queue"
    FIX_OWN_LEAVES_FIRST & OwnReady(i)
    & forall j: 0..NRETRY-1 do j < i -> !OwnReady(j) endforall
  ==> var r: Req; back: boolean; p: Pid; s: Slot; w: Way;
  begin
    r := retry[i];
    -- no PID, slot or victim is used at the owner step
    for q: Pid do p := q; endfor;
    for t: Slot do s := t; endfor;
    for v: Way do w := v; endfor;
    Resolve(r, true, p, false, p, s, w, back);
    assert !back "owner entry sent back to the retry queue";
    PopRetry(i);
  end;
endruleset;

rule "late read-lock answer"
  lateValid & !OwnWait(mshr[latePid].r.c)
==> begin
  mshr[latePid].pend := false;
  Respond(mshr[latePid].r, OK, lateVal);
  if !mshr[latePid].cam then FreePid(latePid); endif;
  lateValid := false;
  undefine latePid;
  undefine lateVal;
end;

ruleset h: Pid do
  rule "unlock stage writes the line RAM"
    mshr[h].cam & mshr[h].hs = H_STAGE
  ==> begin
    mshr[h].hs := H_READY;
  end;
endruleset;

rule "wake event with nobody parked"
  wakeEv & nwait = 0
==> begin wakeEv := false; end;

-- write-back-all: one way per step, the line stays cached clean
rule "grant write-back-all"
  drvLaneFull & drvLane.op = WBALL & !wbaActive & !(SERIAL_MAINT & CmdRunning())
==> begin
  wbaActive := true;
  wbaCmd := drvLane.dtag;
  for w: Way do wbaVisited[w] := false; endfor;
  undefine drvLane;
  drvLaneFull := false;
end;

-- a locked line is written back as it stands and stays locked, and a line
-- whose write-back failed while it stayed cached is lost and skipped
function WbaNeeds(w: Way): boolean;
begin
  return (way[w].st = W_DIRTY | (way[w].st = W_LOCKED & way[w].ldirty))
         & !PoisonSlotFor(way[w].line);
end;

ruleset w: Way; s: Slot do
  rule "write-back-all visits a way"
    wbaActive & !wbaVisited[w]
    & (!WbaNeeds(w) | (FIX_MAINT_SKIPS_POISONED & AllSlotsPoisoned()) | (wb[s].st = WB_FREE
       & !(FIX_WB_NOT_EVICTABLE & WbInFlight(way[w].line))))
  ==> begin
    wbaVisited[w] := true;
    if WbaNeeds(w) & !AllSlotsPoisoned() then
      WriteBack(s, way[w].line, way[w].val);
      wb[s].byWball := true;
      if way[w].st = W_DIRTY then
        way[w].st := W_CLEAN;
      else
        way[w].ldirty := false;
      endif;
    endif;
  end;
endruleset;

rule "write-back-all completes"
  wbaActive & (forall w: Way do wbaVisited[w] endforall)
  & (forall s: Slot do !(wb[s].st = WB_BUSY & wb[s].byWball) endforall)
==> var r: Req;
begin
  undefine r;
  r.drv := true;
  r.dtag := wbaCmd;
  r.op := WBALL;
  Respond(r, OK, 0);
  wbaActive := false;
  undefine wbaCmd;
  for w: Way do wbaVisited[w] := false; endfor;
end;

-- double-bit data error: the next hit on a clean or dirty way finds it
rule "double-bit error waits for the next hit"
  dbeBudget > 0 & !dbeArmed
  & exists w: Way do way[w].st = W_CLEAN | way[w].st = W_DIRTY endexists
==> begin
  dbeBudget := dbeBudget - 1;
  dbeArmed := true;
end;

ruleset w: Way do
  rule "scrubber finds a double-bit error"
    dbeBudget > 0 & !dbeArmed & (way[w].st = W_CLEAN | way[w].st = W_DIRTY)
  ==> begin
    dbeBudget := dbeBudget - 1;
    if way[w].st = W_DIRTY & FIX_DBE_DIRTY_POISONS then
      gErr[way[w].line] := true;
      way[w].st := W_POISON;
      GRetryPoisoned(way[w].line);
    else
      undefine way[w];
      way[w].st := W_INV;
      wakeEv := true;
    endif;
  end;
endruleset;

-- a miss to a line outside the model takes an evictable way
ruleset w: Way; s: Slot do
  rule "foreign miss evicts a way"
    foreignBudget > 0 & Evictable(w) & way[w].st != W_OTHER
    & (way[w].st != W_DIRTY | wb[s].st = WB_FREE)
  ==> begin
    foreignBudget := foreignBudget - 1;
    Evict(w, s);
    way[w].st := W_OTHER;
  end;
endruleset;

-------------------------------------------------------------------------------
-- fetch, host and write-back buffer

function OldChainOpen(h: Pid; l: Line): boolean;
begin
  for q: Pid do
    if q != h & mshr[q].cam & mshr[q].line = l & mshr[q].inv & mshr[q].rank < mshr[h].rank then
      return true;
    endif;
  endfor;
  return WayOf(l, W_WBQ);
end;

ruleset h: Pid do
  -- level check each cycle on the slot that holds the line
  rule "chain issues its fetch"
    mshr[h].cam & mshr[h].hs = H_WAITWB & !PoisonSlotFor(mshr[h].line)
    & !mshr[h].poison & !WbInFlight(mshr[h].line)
    & !(FIX_NEW_CHAIN_WAITS & OldChainOpen(h, mshr[h].line))
  ==> begin
    assert !WbInFlight(mshr[h].line) "fetch passes the line's write-back";
    mshr[h].hs := H_FETCH;
    arFlight[h] := true;
  end;

  rule "chain meets a poisoned slot"
    mshr[h].cam & mshr[h].hs = H_WAITWB & (PoisonSlotFor(mshr[h].line) | mshr[h].poison)
  ==> begin
    mshr[h].hs := H_READY;
    mshr[h].mode := M_POISON;
  end;

  rule "R okay"
    arFlight[h]
  ==> begin
    assert mshr[h].used | mshr[h].cam "R for a free PID";
    assert mshr[h].hs = H_FETCH "R for a PID that is not fetching";
    arFlight[h] := false;
    mshr[h].data := mem[mshr[h].line];
    mshr[h].hs := H_READY;
  end;

  rule "R SLVERR"
    arFlight[h] & rerrBudget > 0
  ==> begin
    assert mshr[h].hs = H_FETCH "R for a PID that is not fetching";
    rerrBudget := rerrBudget - 1;
    gErr[mshr[h].line] := true;
    arFlight[h] := false;
    mshr[h].hs := H_READY;
    mshr[h].mode := M_ERR;
  end;

  rule "release engine starts a chain"
    !eng.busy & mshr[h].cam & mshr[h].hs = H_READY
  ==> begin
    undefine eng;
    eng.busy := true;
    eng.pid := h;
    eng.pos := mshr[h].first;
    if mshr[h].mode = M_DATA | mshr[h].mode = M_POISON_KEEP then eng.val := mshr[h].data; endif;
    eng.dirty := mshr[h].udirty;
    eng.mode := mshr[h].mode;
    mshr[h].hs := H_WALK;
  end;
endruleset;

-- the invalidate's completion goes to the driver, not to the chain's requester
procedure DrvDone(k: DrvTag);
var r: Req;
begin
  undefine r;
  r.drv := true;
  r.dtag := k;
  r.op := INV;
  Respond(r, OK, 0);
end;

procedure Close();
var h: Pid; w: Way; l: Line; s: Slot; hasSlot: boolean;
begin
  h := eng.pid;
  w := mshr[h].way;
  l := mshr[h].line;
  assert mshr[h].cam "chain closes with no CAM entry";
  if !isundefined(eng.lockPid) then
    if FIX_ANSWER_WAITS_OWN & OwnWait(eng.owner) then
      -- the answer waits until the owner's entries have left the retry queue
      assert !lateValid "second held read-lock answer";
      lateValid := true;
      latePid := eng.lockPid;
      lateVal := eng.lockVal;
    else
      mshr[eng.lockPid].pend := false;
      Respond(mshr[eng.lockPid].r, OK, eng.lockVal);
      if eng.lockPid != h then FreePid(eng.lockPid); endif;
    endif;
  endif;
  assert way[w].line = l & (way[w].st = W_PEND
         | (!FIX_PEND_UNTIL_CLOSE & (way[w].st = W_DIRTY | way[w].st = W_CLEAN)))
         "install finds its way taken by another line";
  if !isundefined(eng.keptFirst) then
    -- other clients stay linked behind the new lock
    way[w].st := W_LOCKED;
    way[w].val := eng.val;
    way[w].owner := eng.owner;
    way[w].ldirty := eng.dirty;
    mshr[h].hs := H_LOCKQ;
    mshr[h].first := eng.keptFirst;
    mshr[h].tail := eng.keptTail;
  else
    if !isundefined(eng.owner) then
      way[w].st := W_LOCKED;
      way[w].val := eng.val;
      way[w].owner := eng.owner;
      way[w].ldirty := eng.dirty;
    elsif eng.mode = M_ERR | eng.mode = M_POISON then
      undefine way[w];
      way[w].st := W_INV;
      if mshr[h].inv then DrvDone(mshr[h].invCmd); endif;
    elsif mshr[h].inv then
      if eng.dirty then
        -- written back instead of installed
        way[w].st := W_WBQ;
        way[w].val := eng.val;
        way[w].invCmd := mshr[h].invCmd;
      else
        undefine way[w];
        way[w].st := W_INV;
        DrvDone(mshr[h].invCmd);
      endif;
    else
      way[w].st := (eng.dirty ? W_DIRTY : W_CLEAN);
      way[w].val := eng.val;
    endif;
    mshr[h].cam := false;
    if !mshr[h].pend then FreePid(h); endif;
  endif;
  wakeEv := true;
  undefine eng;
  eng.busy := false;
end;

-- a held read-lock answer keeps the working line, so the walk takes no other lock
rule "release engine serves one entry"
  eng.busy & !(lateValid & !mshr[eng.pos].r.drv & mshr[eng.pos].r.op = RL)
==> var h: Pid; e: Pid; r: Req; last: boolean; nxt: Pid; keep: boolean; isHead: boolean;
begin
  h := eng.pid;
  e := eng.pos;
  assert !isundefined(e) "walk fell off its chain";
  assert mshr[e].used & mshr[e].pend "walk reached an entry with no request";
  r := mshr[e].r;
  last := (e = mshr[h].tail);
  if !last then
    assert !isundefined(mshr[e].next) "walk fell off its chain";
    nxt := mshr[e].next;
  endif;
  isHead := (e = h);

  keep := false;
  if eng.mode = M_DATA & !isundefined(eng.owner) then
    keep := r.drv | r.c != eng.owner | !FIX_OWNER_WALK;
  endif;

  if keep then
    if isundefined(eng.keptFirst) then
      eng.keptFirst := e;
    else
      mshr[eng.keptTail].next := e;
    endif;
    eng.keptTail := e;
    undefine mshr[e].next;
  else
    mshr[e].pend := false;
    if eng.mode = M_ERR then
      Respond(r, HOSTERR, 0);
    elsif eng.mode = M_POISON | eng.mode = M_POISON_KEEP then
      Respond(r, POISON, 0);
    elsif r.drv then
      Respond(r, OK, 0);
    else
      switch r.op
      case RD:
        Respond(r, OK, eng.val);
      case WR:
        eng.val := r.val;
        eng.dirty := true;
        Respond(r, OK, 0);
      case RL:
        if isundefined(eng.owner) then
          -- the lock response waits for the close, so no owner request races the walk
          eng.owner := r.c;
          lockOf[r.c] := r.line;
          eng.lockPid := e;
          eng.lockVal := eng.val;
          mshr[e].pend := true;
        else
          Respond(r, NOTHELD, 0);
        endif;
      case WU:
        Respond(r, NOTHELD, 0);
      case PF:
      endswitch;
    endif;
    if mshr[e].pend then
      -- read-lock held until the close
    elsif !isHead then
      FreePid(e);
    elsif !FIX_HEAD_PID then
      -- head PID returned with its response, chain still open
      mshr[e].used := false;
    endif;
  endif;

  if last then
    Close();
  else
    eng.pos := nxt;
  endif;
end;

ruleset w: Way; s: Slot do
  rule "invalidated line moves to a slot"
    way[w].st = W_WBQ & wb[s].st = WB_FREE
  ==> begin
    WriteBack(s, way[w].line, way[w].val);
    wb[s].cmd := way[w].invCmd;
    undefine way[w];
    way[w].st := W_INV;
    wakeEv := true;
  end;
endruleset;

-- With every slot poisoned the invalidate leaves the line cached and dirty and
-- completes. The requests granted after it wait in the retry queue in the RTL
-- and then hit the line, so here the chain they opened takes it as its fill.
ruleset w: Way do
  rule "invalidated line kept with every slot poisoned"
    FIX_MAINT_SKIPS_POISONED & way[w].st = W_WBQ & AllSlotsPoisoned()
  ==> var taken: boolean;
  begin
    DrvDone(way[w].invCmd);
    undefine way[w].invCmd;
    taken := false;
    for h: Pid do
      if mshr[h].cam & mshr[h].line = way[w].line & !mshr[h].inv
         & (mshr[h].hs = H_WAITWB | mshr[h].hs = H_PARKED) then
        if mshr[h].hs = H_WAITWB then
          undefine way[mshr[h].way];
          way[mshr[h].way].st := W_INV;
        else
          for i: 0..NPID-1 do
            if i < nwait & waitq[i] = h then
              for j: 0..NPID-1 do
                if j >= i & j + 1 < nwait then waitq[j] := waitq[j + 1]; endif;
              endfor;
              nwait := nwait - 1;
              undefine waitq[nwait];
            endif;
          endfor;
        endif;
        mshr[h].way := w;
        mshr[h].data := way[w].val;
        mshr[h].udirty := true;
        mshr[h].hs := H_READY;
        taken := true;
      endif;
    endfor;
    if taken then
      way[w].st := W_PEND;
    else
      way[w].st := W_DIRTY;
    endif;
    wakeEv := true;
  end;
endruleset;

-- answers every request waiting behind a lock at once (a fault, never on)
procedure PoisonLockChain(h: Pid);
var e: Pid; nxt: Pid; last: boolean;
begin
  e := mshr[h].first;
  last := false;
  for i: 0..NPID-1 do
    if !last then
      last := (e = mshr[h].tail);
      if !last then nxt := mshr[e].next; endif;
      mshr[e].pend := false;
      Respond(mshr[e].r, POISON, 0);
      if e != h then FreePid(e); endif;
      if !last then e := nxt; endif;
    endif;
  endfor;
  mshr[h].cam := false;
  if !mshr[h].pend then FreePid(h); endif;
end;

ruleset s: Slot do
  rule "host applies a write"
    wb[s].st = WB_BUSY & !wb[s].applied
  ==> begin
    mem[wb[s].line] := wb[s].val;
    wb[s].applied := true;
  end;

  rule "B okay"
    wb[s].st = WB_BUSY & wb[s].applied
  ==> begin
    if !isundefined(wb[s].cmd) then DrvDone(wb[s].cmd); endif;
    undefine wb[s];
    wb[s].st := WB_FREE;
    wakeEv := true;
  end;

  rule "B SLVERR"
    wb[s].st = WB_BUSY & !wb[s].applied & berrBudget > 0
  ==> begin
    berrBudget := berrBudget - 1;
    if !isundefined(wb[s].cmd) then DrvDone(wb[s].cmd); endif;
    gErr[wb[s].line] := true;
    -- requests waiting behind a lock must be answered ST_POISONED when it is released
    for i: 0..NDEFER-1 do
      if i < gNDefer[wb[s].line] & !gDefer[wb[s].line][i].drv then
        cl[gDefer[wb[s].line][i].c].out[gDefer[wb[s].line][i].tag].expPoison := true;
      endif;
    endfor;
    GRetryPoisoned(wb[s].line);
    -- chains waiting on the slot are answered now, before an invalidate can free it
    if FIX_POISON_WAITERS_AT_B then
      for h: Pid do
        if mshr[h].cam & (mshr[h].hs = H_WAITWB | mshr[h].hs = H_PARKED)
           & mshr[h].line = wb[s].line then
          mshr[h].poison := true;
        endif;
      endfor;
    endif;
    if !FIX_B_SPARES_LOCK_WAITERS then
      for h: Pid do
        if mshr[h].cam & mshr[h].hs = H_LOCKQ & mshr[h].line = wb[s].line then
          PoisonLockChain(h);
        endif;
      endfor;
    endif;
    wb[s].st := WB_POISON;
    undefine wb[s].cmd;
    wb[s].byWball := false;
    wb[s].applied := false;
    wakeEv := true;
  end;
endruleset;

-------------------------------------------------------------------------------
-- end of work

function Quiescent(): boolean;
begin
  if eng.busy | nretry > 0 | nwait > 0 | drvLaneFull | drvAgainFull | wbaActive | lateValid then
    return false;
  endif;
  for p: Pid do
    if mshr[p].used | mshr[p].cam then return false; endif;
  endfor;
  for s: Slot do
    if wb[s].st != WB_FREE then return false; endif;
  endfor;
  for w: Way do
    if way[w].st = W_LOCKED | way[w].st = W_WBQ | way[w].st = W_PEND | way[w].st = W_POISON then
      return false;
    endif;
  endfor;
  for k: DrvTag do
    if drv[k].busy then return false; endif;
  endfor;
  for c: Client do
    if cl[c].laneFull | cl[c].ulaneFull then return false; endif;
    for t: Tag do
      if cl[c].out[t].busy then return false; endif;
    endfor;
  endfor;
  return true;
end;

-- the finished model toggles a bit, so it is not taken for a deadlock
rule "idle when all work is done"
  Quiescent() & budget = 0 & drvBudget = 0
==> begin tick := !tick; end;

-------------------------------------------------------------------------------
-- properties

invariant "a line sits in at most one live way"
  forall a: Way do forall b: Way do
    (a != b & way[a].st != W_INV & way[a].st != W_OTHER & way[b].st != W_INV
     & way[b].st != W_OTHER & way[a].st != W_WBQ & way[b].st != W_WBQ)
    -> (way[a].line != way[b].line
        | (way[a].st = W_PEND & way[b].st = W_PEND))
  endforall endforall;

invariant "lock table matches the ways"
  forall c: Client do
    !isundefined(lockOf[c]) ->
      ((exists w: Way do way[w].st = W_LOCKED & way[w].owner = c & way[w].line = lockOf[c]
        endexists)
       | (eng.busy & !isundefined(eng.owner) & eng.owner = c))
  endforall;

invariant "a locked way has its lock-table entry"
  forall w: Way do
    way[w].st = W_LOCKED -> (!isundefined(lockOf[way[w].owner])
                             & lockOf[way[w].owner] = way[w].line)
  endforall;

invariant "a lock held in the cache is held in the reference order"
  forall w: Way do
    way[w].st = W_LOCKED -> (!isundefined(gLock[way[w].line])
                             & gLock[way[w].line] = way[w].owner)
  endforall;

invariant "at most one host read in flight per line"
  forall a: Pid do forall b: Pid do
    (a != b & arFlight[a] & arFlight[b]) -> mshr[a].line != mshr[b].line
  endforall endforall;

invariant "a fetch never overtakes the line's write-back"
  forall p: Pid do
    arFlight[p] -> !WbInFlight(mshr[p].line)
  endforall;

-- AXI does not order writes with different IDs
invariant "at most one write-back in flight per line"
  forall a: Slot do forall b: Slot do
    (a != b & wb[a].st = WB_BUSY & wb[b].st = WB_BUSY) -> wb[a].line != wb[b].line
  endforall endforall;

invariant "a clean line equals host memory"
  forall w: Way do
    way[w].st = W_CLEAN ->
      (way[w].val = mem[way[w].line]
       | exists s: Slot do wb[s].st != WB_FREE & wb[s].line = way[w].line endexists)
  endforall;

invariant "dirty data is never lost"
  Quiescent() ->
    forall l: Line do
      (!isundefined(gVal[l]) & !gErr[l]) ->
        ((exists w: Way do (way[w].st = W_CLEAN | way[w].st = W_DIRTY) & way[w].line = l
                           & way[w].val = gVal[l] endexists)
         | (!(exists w: Way do (way[w].st = W_CLEAN | way[w].st = W_DIRTY) & way[w].line = l
                             endexists) & mem[l] = gVal[l]))
    endforall;


-- reachability of the reviewed cases
cover "unlock meets waiters behind its lock"
  exists h: Pid do mshr[h].cam & mshr[h].hs = H_LOCKQ endexists
  & exists c: Client do cl[c].ulaneFull endexists;
cover "invalidated chain with a write and a newer chain for the line"
  NPID = 1 | exists a: Pid do exists b: Pid do
    a != b & mshr[a].cam & mshr[a].inv & mshr[b].cam & !mshr[b].inv
    & mshr[a].line = mshr[b].line
  endexists endexists;
cover "unlock walk in progress with a miss waiting for a victim"
  eng.busy & eng.mode = M_DATA & exists c: Client do cl[c].laneFull endexists
  & (exists w: Way do way[w].st = W_PEND endexists);
cover "woken head finds its own CAM entry"
  REQ_BUDGET < 3 | wakeEv & nwait > 0;
cover "head PID answered while its chain walks on"
  NPID = 1 | eng.busy & !mshr[eng.pid].pend & eng.pos != eng.pid;
cover "write-back of a line still cached and dirty again"
  FOREIGN_BUDGET = 0 | (exists s: Slot do exists w: Way do
    wb[s].st = WB_BUSY & wb[s].byWball & way[w].st = W_DIRTY & way[w].line = wb[s].line
  endexists endexists);
cover "owner's write chained behind its own read-lock"
  NPID = 1 | eng.busy & !isundefined(eng.owner)
  & exists p: Pid do mshr[p].used & mshr[p].pend & !mshr[p].r.drv & mshr[p].r.c = eng.owner
    & mshr[p].r.op = WR endexists;
cover "forced unlock meets waiters behind the lock"
  DIE_BUDGET = 0 | (drvLaneFull & drvLane.op = FUL
    & exists h: Pid do mshr[h].cam & mshr[h].hs = H_LOCKQ & mshr[h].line = drvLane.line endexists);
cover "unlock releases waiters of a poisoned line"
  BERR_BUDGET = 0 | (eng.busy & eng.mode = M_POISON_KEEP);
cover "poisoned slot"
  BERR_BUDGET = 0 | (exists s: Slot do wb[s].st = WB_POISON endexists);
cover "fill error with a waiter"
  RERR_BUDGET = 0 | (eng.busy & eng.mode = M_ERR & eng.pos != eng.pid);
cover "owner entry waits while its lock is held"
  NRETRY = 1 | (exists i: 0..NRETRY-1 do OwnReady(i) & i > 0 endexists)
  | (exists i: 0..NRETRY-1 do OwnReady(i) endexists & lateValid);
cover "owner request joins its entries in the retry queue"
  NRETRY = 1 | (exists i: 0..NRETRY-1 do exists j: 0..NRETRY-1 do
    i < j & j < nretry & retryOwn[i] & retryOwn[j] & retry[i].c = retry[j].c
    & OwnerLocked(retry[i]) endexists endexists);
cover "unlock waits in the unlock stage"
  exists h: Pid do mshr[h].cam & mshr[h].hs = H_STAGE endexists;
cover "request to a poisoned line while its chain is open"
  BERR_BUDGET = 0 | (exists c: Client do cl[c].laneFull & PoisonSlotFor(cl[c].lane.line)
    & CamOpen(cl[c].lane.line) endexists);
cover "request to a poisoned line while another client holds its lock"
  BERR_BUDGET = 0 | (exists c: Client do cl[c].laneFull & PoisonSlotFor(cl[c].lane.line)
    & exists w: Way do way[w].st = W_LOCKED & way[w].line = cl[c].lane.line
      & way[w].owner != c endexists endexists);
cover "write-back-all writes back a locked line"
  exists s: Slot do wb[s].st = WB_BUSY & wb[s].byWball & WayOf(wb[s].line, W_LOCKED) endexists;
cover "invalidate waits for the line's write-back"
  DRV_BUDGET < 2 | (drvAgainFull & drvAgain.op = INV & WbInFlight(drvAgain.line));
cover "double-bit error on a clean line sends its request for a refetch"
  DBE_BUDGET = 0 | (dbeRetried & nretry > 0);
cover "line poisoned by a double-bit error"
  DBE_BUDGET = 0 | (exists w: Way do way[w].st = W_POISON endexists);
cover "maintenance meets a dirty line with every slot poisoned"
  !SERIAL_MAINT | NWB > 1 | BERR_BUDGET = 0 | (AllSlotsPoisoned() & exists w: Way do
    way[w].st = W_DIRTY & !PoisonSlotFor(way[w].line)
    & ((wbaActive & !wbaVisited[w])
       | (drvLaneFull & drvLane.op = INV & drvLane.line = way[w].line & !CmdRunning()))
  endexists);
cover "invalidated dirty line meets every slot poisoned"
  !SERIAL_MAINT | NWB > 1 | BERR_BUDGET = 0 | (AllSlotsPoisoned() & exists w: Way do way[w].st = W_WBQ endexists);
cover "request marked in the retry queue outlives its poisoned slot"
  !SERIAL_MAINT | BERR_BUDGET = 0 | (exists i: 0..NRETRY-1 do
    i < nretry & retryPoison[i] & !LinePoisoned(retry[i].line) endexists);
cover "request marked in the retry queue outlives its poisoned way"
  !SERIAL_MAINT | DBE_BUDGET = 0 | (exists i: 0..NRETRY-1 do
    i < nretry & retryPoison[i] & !LinePoisoned(retry[i].line) endexists);

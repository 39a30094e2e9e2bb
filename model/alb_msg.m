-- Alberta-PTW message model

-- Sizes
const
  S2     : false; -- walks read line 3, the second-stage leaf of the page, after the leaf
  NLINE  : S2 ? 4 : 3; -- line 0 root table, line 1 next table, line 2 leaf table
  LEAF   : 2;
  NWALK  : 2;
  NENTRY : 2;   -- walk-cache entry 0 from line 0, entry 1 from line 1 (parent 0)
  NREQ   : 2;   -- pending-buffer entries and requests the client makes
  LBCAP  : 2;   -- line-buffer slots
  NID    : 2;   -- read and AtomicCompare IDs
  NSNOOP : 2;   -- snoop lines held between AC and CR
  NWRITE : 2;   -- writes by the other agent
  NINVAL : 1;   -- INVAL and SYNC pairs from software
  STALL_LO : 0; -- client stall choices at reset, 0 returns credits, 1 never
  STALL_HI : 1;
  A_LO   : 0;   -- leaf A bit choices at reset, 0 clear, 1 set
  A_HI   : 1;
  WRITE_HI : 0; -- request kinds, 0 reads only, 1 reads and writes
  HOLD_READS   : true;   -- memory master holds reads to a held line
  AMO_INVAL    : true;   -- AtomicCompare invalidates or poisons its line
  AMO_AT_ISSUE : true;   -- ... when issued, not at its response
  AMO_CLOSE    : true;   -- AtomicCompare issue closes other walks that consumed its line to joins
  CLOSE_RESTART : true;  -- a walk named by an AtomicCompare restarts at the leaf once it reads again
  STALE_DROP   : true;   -- a response after its walk replayed neither commits nor replays it
  TRACK_AT_CREATE : true; -- SYNC tracks an AtomicCompare from its creation, not its issue
  AMO_ISSUE_WAIT : true;  -- an AtomicCompare can wait after its creation with an ID free
  WC_CASCADE   : true;   -- replacement and invalidation take linked children
  INVAL_DONE   : true;   -- INVAL turns done entries back into requests
  SYNC_WAIT_AMO : true;  -- SYNC waits for AtomicCompares existing at the INVAL
  SYNC_NO_DRAIN : true;  -- SYNC does not wait for unsent responses
  PATH_CHECK   : true;   -- a walk-cache hit needs every ancestor valid
  WC_REPLACE   : true;   -- walk-cache entries may be replaced by other fills
  CR_IN_ORDER  : true;   -- snoops applied and answered in AC order

type
  Line    : 0..NLINE-1;
  Walk    : 0..NWALK-1;
  Entry   : 0..NENTRY-1;
  Req     : 0..NREQ-1;
  Snoop   : 0..NSNOOP-1;
  Ver     : 0..1;
  Result  : 0..(S2 ? 63 : 31); -- versions of the lines on the walk's path, and the leaf's A and D
  IdCount : 0..NID;
  Count   : 0..7;
  ValSet  : array [Result] of boolean;

  LineState : enum { LB_INVALID, LB_VALID, LB_FILLING, LB_POISONED };
  LineRec : record
    state   : LineState;
    issued  : boolean;   -- fill read is on AXI
    sampled : boolean;   -- memory has read the line for this fill
    ver     : Ver;
    a       : boolean;   -- A and D bits of the leaf PTE
    d       : boolean;
  end;

  EntryRec : record
    valid : boolean;
    ver   : array [Line] of Ver;   -- path versions, lines 0..entry
  end;

  WalkState : enum { W_IDLE, W_LOOKUP, W_STEP, W_CHECK, W_AMO_NEED, W_AMO_WAIT };
  WalkRec : record
    state : WalkState;
    next  : Line;                    -- line read by the next step
    ver   : array [Line] of Ver;     -- versions consumed or taken from the cache
    used  : array [Entry] of boolean; -- walk-cache entries used or filled, pinned
    cons  : array [Line] of boolean; -- record of consumed lines
    a     : boolean;                 -- leaf A and D as consumed
    d     : boolean;
    closed : boolean;                -- closed to joins by another walk's AtomicCompare
    named : boolean;                 -- named by that AtomicCompare and not restarted since
  end;

  -- An AtomicCompare waits for an ID after its creation
  AmoState : enum { A_IDLE, A_CREATED, A_ISSUED, A_PERFORMED };
  AmoRec : record
    state     : AmoState;
    ok        : boolean;
    orphan    : boolean;  -- its walk replayed or restarted since its creation
    tracked   : boolean;  -- a SYNC waits for it
    beforeInval : boolean; -- it existed when the INVAL was applied
    ver       : Ver;      -- compare value of the leaf's version, A and D
    a         : boolean;
    d         : boolean;
    setD      : boolean;  -- a write is attached
    path      : Result;   -- result it was made for, kept only for a stale commit
  end;

  ReqState : enum { R_FREE, R_QUEUED, R_WALKING, R_DONE };
  ReqRec : record
    state  : ReqState;
    write  : boolean;
    walk   : Walk;
    result : Result;
    seen   : ValSet;   -- memory results since acceptance
    seenInval : ValSet; -- memory results since the INVAL was issued
  end;

  SnoopStage : enum { S_FREE, S_ACCEPTED, S_CASCADE, S_RESPOND };
  SnoopRec : record
    stage : SnoopStage;
    line  : Line;
  end;

  CmdState : enum { C_IDLE, C_INVAL_ISSUED, C_SHOOTDOWN, C_SYNC_WAIT, C_DONE };
  ShootState : enum { SD_NONE, SD_QUEUED, SD_TAKEN, SD_ACKED };

  TlbRec : record
    valid  : boolean;
    result : Result;
    fresh  : boolean;   -- result was memory at some instant after the INVAL
    beforeShootdown : boolean;
  end;

var
  memVer   : array [Line] of Ver;
  memA     : boolean;
  memD     : boolean;
  lb       : array [Line] of LineRec;
  wc       : array [Entry] of EntryRec;
  walks    : array [Walk] of WalkRec;
  amo      : array [Walk] of AmoRec;
  pend     : array [Req] of ReqRec;
  snoops   : array [Snoop] of SnoopRec;
  snoopHead : Snoop;
  snoopCount : 0..NSNOOP;
  idFree   : IdCount;
  writesLeft : 0..NWRITE;
  reqsLeft : 0..NREQ;
  answered : 0..NREQ;
  cmd      : CmdState;
  shoot    : ShootState;
  invalIssued : boolean;
  credit   : 0..1;       -- response credits held by the block
  slotFree : 0..1;       -- client buffer slots freed and not yet returned
  stall    : boolean;    -- client never returns a credit
  rspBuf   : TlbRec;     -- client response buffer, one slot
  tlb      : TlbRec;

-- Helpers
function memResult() : Result;
var r : Result;
begin
  r := 0;
  for l : Line do r := r * 2 + memVer[l]; endfor;
  return r * 4 + (memA ? 2 : 0) + (memD ? 1 : 0);
end;

function walkResult(w : Walk) : Result;
var r : Result;
begin
  r := 0;
  for l : Line do r := r * 2 + walks[w].ver[l]; endfor;
  return r * 4 + (walks[w].a ? 2 : 0) + (walks[w].d ? 1 : 0);
end;

function amoOut(w : Walk) : boolean;
begin
  return amo[w].state = A_ISSUED | amo[w].state = A_PERFORMED;
end;

function writeAttached(w : Walk) : boolean;
begin
  return exists q : Req do pend[q].state = R_WALKING & pend[q].walk = w & pend[q].write endexists;
end;

function joinable(w : Walk) : boolean;
begin
  return (walks[w].state = W_LOOKUP | walks[w].state = W_STEP & !walks[w].cons[LEAF]
          | walks[w].state = W_CHECK)
         & !walks[w].closed;
end;

function lbCount() : Count;
var n : Count;
begin
  n := 0;
  for l : Line do
    if lb[l].state != LB_INVALID then n := n + 1; endif;
  endfor;
  return n;
end;

function idsHeld() : Count;
var n : Count;
begin
  n := 0;
  for l : Line do
    if lb[l].state = LB_FILLING | lb[l].state = LB_POISONED then n := n + 1; endif;
  endfor;
  for w : Walk do
    if amoOut(w) then n := n + 1; endif;
  endfor;
  return n;
end;

function liveRequests() : Count;
var n : Count;
begin
  n := 0;
  for q : Req do
    if pend[q].state != R_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function held(l : Line) : boolean;
begin
  if HOLD_READS then
    for s : Snoop do
      if snoops[s].stage != S_FREE & snoops[s].line = l then return true; endif;
    endfor;
  endif;
  if l = LEAF then
    for w : Walk do
      if amoOut(w) then return true; endif;
    endfor;
  endif;
  return false;
end;

function pinned(e : Entry) : boolean;
begin
  return exists w : Walk do walks[w].state != W_IDLE & walks[w].used[e] endexists;
end;

function snoopBusy() : boolean;
begin
  return exists s : Snoop do snoops[s].stage != S_FREE endexists;
end;

-- Record the current memory result in every open window. A result with the
-- leaf's A clear is left out, because no response carries A clear, and the
-- smaller sets keep the state count down.
procedure noteMemory();
var r : Result;
begin
  r := memResult();
  for q : Req do
    if pend[q].state != R_FREE & memA then
      pend[q].seen[r] := true;
      pend[q].seenInval[r] := true;
    endif;
  endfor;
end;

procedure clearWalkRecord(w : Walk);
begin
  for e : Entry do walks[w].used[e] := false; endfor;
  for l : Line do
    walks[w].cons[l] := false;
    undefine walks[w].ver[l];
  endfor;
  undefine walks[w].a;
  undefine walks[w].d;
  undefine walks[w].next;
  walks[w].named := false;
end;

-- Replay a walk from its walk-cache lookup
procedure restartWalk(w : Walk);
begin
  if amo[w].state != A_IDLE then amo[w].orphan := true; endif;
  clearWalkRecord(w);
  walks[w].state := W_LOOKUP;
end;

-- Replay a walk from the step that reads line l, freeing later records
procedure replayFrom(w : Walk; l : Line);
begin
  walks[w].named := false;
  if amo[w].state != A_IDLE then amo[w].orphan := true; endif;
  for k : Line do
    if k >= l then
      walks[w].cons[k] := false;
      undefine walks[w].ver[k];
    endif;
  endfor;
  undefine walks[w].a;
  undefine walks[w].d;
  -- drop entries filled from the replayed lines
  for e : Entry do
    if e >= l then walks[w].used[e] := false; endif;
  endfor;
  walks[w].next := l;
  walks[w].state := W_STEP;
end;

procedure invalidateEntry(e : Entry);
begin
  wc[e].valid := false;
  for l : Line do undefine wc[e].ver[l]; endfor;
  for w : Walk do
    if walks[w].state != W_IDLE & walks[w].used[e] & !walks[w].cons[e] then
      restartWalk(w);
    endif;
  endfor;
end;

procedure allocateLine(l : Line);
begin
  lb[l].state := LB_FILLING;
  lb[l].issued := false;
  lb[l].sampled := false;
  idFree := idFree - 1;
end;

procedure freeWalk(w : Walk);
begin
  clearWalkRecord(w);
  walks[w].state := W_IDLE;
  undefine walks[w].closed;
end;

procedure commitWalk(w : Walk; r : Result);
begin
  if !exists q : Req do pend[q].state = R_WALKING & pend[q].walk = w endexists then
    error "walk committed with no request attached";
  endif;
  for q : Req do
    if pend[q].state = R_WALKING & pend[q].walk = w then
      pend[q].state := R_DONE;
      pend[q].result := r;
      undefine pend[q].walk;
    endif;
  endfor;
  freeWalk(w);
end;

-- Invalidate a valid copy of a line, poison an issued fill
procedure dropLine(l : Line);
begin
  switch lb[l].state
  case LB_VALID:
    lb[l].state := LB_INVALID;
    undefine lb[l].ver;
    undefine lb[l].a;
    undefine lb[l].d;
  case LB_FILLING:
    if lb[l].issued then lb[l].state := LB_POISONED; endif;
  else
  endswitch;
end;

-- Read the second-stage leaf of the page, or commit
procedure leafDone(w : Walk);
begin
  if S2 then
    walks[w].next := LEAF + 1;
    walks[w].state := W_STEP;
  else
    commitWalk(w, walkResult(w));
  endif;
end;

procedure checkLeaf(w : Walk);
begin
  if walks[w].a & (walks[w].d | !writeAttached(w)) then
    leafDone(w);
  else
    walks[w].state := W_AMO_NEED;
  endif;
end;

-- In its issue cycle the AtomicCompare drops its line and closes every walk
-- that consumed the line to joins. Such a walk goes on with its values and
-- restarts at the leaf if it reads again. A walk that waits for its own live
-- AtomicCompare stays open, because its response decides it.
procedure issueAmo(w : Walk);
begin
  amo[w].state := A_ISSUED;
  idFree := idFree - 1;
  if AMO_AT_ISSUE then
    if AMO_INVAL then dropLine(LEAF); endif;
    for v : Walk do
      if walks[v].state != W_IDLE & walks[v].cons[LEAF]
         & !(amo[v].state != A_IDLE & !amo[v].orphan) then
        if AMO_CLOSE then walks[v].closed := true; endif;
        if CLOSE_RESTART then walks[v].named := true; endif;
      endif;
    endfor;
  endif;
end;

-- Software and the other agent

ruleset l : Line do
  rule "agent snoops a line it will write"
    writesLeft > 0 & snoopCount < NSNOOP
  ==>
  var s : Snoop;
  begin
    s := (snoopHead + snoopCount) % NSNOOP;
    snoops[s].stage := S_ACCEPTED;
    snoops[s].line := l;
    snoopCount := snoopCount + 1;
    writesLeft := writesLeft - 1;
  end;
endruleset;

rule "software issues INVAL and SYNC"
  NINVAL > 0 & cmd = C_IDLE
==>
begin
  cmd := C_INVAL_ISSUED;
  invalIssued := true;
  for q : Req do
    if pend[q].state != R_FREE then
      for r : Result do pend[q].seenInval[r] := false; endfor;
      if memA then pend[q].seenInval[memResult()] := true; endif;
    endif;
  endfor;
end;

-- Snoop unit

ruleset s : Snoop do
  rule "snoop applied to every holder"
    snoops[s].stage = S_ACCEPTED
    & (s = snoopHead | snoops[snoopHead].stage != S_ACCEPTED | !CR_IN_ORDER)
  ==>
  var l : Line;
  begin
    l := snoops[s].line;
    switch lb[l].state
    case LB_VALID:
      lb[l].state := LB_INVALID;
      undefine lb[l].ver;
      undefine lb[l].a;
      undefine lb[l].d;
      lb[l].issued := false;
      lb[l].sampled := false;
    case LB_FILLING:
      if lb[l].issued then lb[l].state := LB_POISONED; endif;
    else
    endswitch;
    for w : Walk do
      if walks[w].state != W_IDLE & walks[w].cons[l] then
        replayFrom(w, l);
      endif;
    endfor;
    snoops[s].stage := S_RESPOND;
    if l < NENTRY then
      if wc[l].valid then
        invalidateEntry(l);
        if WC_CASCADE & l + 1 < NENTRY then
          if wc[l + 1].valid then snoops[s].stage := S_CASCADE; endif;
        endif;
      endif;
    endif;
  end;

  rule "snoop cascade one depth"
    snoops[s].stage = S_CASCADE
  ==>
  begin
    if wc[snoops[s].line + 1].valid then
      invalidateEntry(snoops[s].line + 1);
    endif;
    snoops[s].stage := S_RESPOND;
  end;

  -- CR handshake. The other agent's write completes here, so any read issued
  -- after it returns the new value.
  rule "CR handshake, agent write completes"
    snoops[s].stage = S_RESPOND & (s = snoopHead | !CR_IN_ORDER)
  ==>
  var l : Line;
  begin
    l := snoops[s].line;
    memVer[l] := 1 - memVer[l];
    if l = LEAF then
      memA := false;
      memD := false;
    endif;
    noteMemory();
    snoops[s].stage := S_FREE;
    undefine snoops[s].line;
    snoopCount := snoopCount - 1;
    if snoopCount = 0 then
      snoopHead := 0;
    else
      snoopHead := (s + 1) % NSNOOP;
    endif;
  end;
endruleset;

-- Line buffer and memory master

ruleset l : Line do
  rule "fill read issued"
    lb[l].state = LB_FILLING & !lb[l].issued & !held(l)
  ==>
  begin
    lb[l].issued := true;
  end;

  rule "memory reads the line"
    (lb[l].state = LB_FILLING | lb[l].state = LB_POISONED)
    & lb[l].issued & !lb[l].sampled
  ==>
  begin
    lb[l].sampled := true;
    lb[l].ver := memVer[l];
    lb[l].a := (l = LEAF) & memA;
    lb[l].d := (l = LEAF) & memD;
  end;

  rule "fill returns"
    lb[l].sampled
  ==>
  begin
    if lb[l].state != LB_FILLING & lb[l].state != LB_POISONED then
      error "fill data for a line that is not filling";
    endif;
    if lb[l].state = LB_FILLING then
      lb[l].state := LB_VALID;
    else
      -- reissue on the same slot and ID for the walks still waiting
      lb[l].state := LB_FILLING;
      undefine lb[l].ver;
      undefine lb[l].a;
      undefine lb[l].d;
    endif;
    lb[l].issued := false;
    lb[l].sampled := false;
    if lb[l].state = LB_VALID then
      idFree := idFree + 1;
    endif;
  end;

endruleset;

-- Walk cache replacement

ruleset e : Entry do
  rule "walk-cache entry replaced"
    WC_REPLACE & wc[e].valid & !pinned(e)
  ==>
  begin
    invalidateEntry(e);
    if WC_CASCADE then
      for c : Entry do
        if c > e & wc[c].valid then invalidateEntry(c); endif;
      endfor;
    endif;
  end;
endruleset;

-- Client requests and dispatch

ruleset q : Req do
  ruleset kind : 0..WRITE_HI do
    rule "client request accepted"
      reqsLeft > 0 & pend[q].state = R_FREE
    ==>
    begin
      pend[q].write := kind = 1;
      pend[q].state := R_QUEUED;
      for r : Result do
        pend[q].seen[r] := false;
        pend[q].seenInval[r] := false;
      endfor;
      if memA then
        pend[q].seen[memResult()] := true;
        pend[q].seenInval[memResult()] := true;
      endif;
      reqsLeft := reqsLeft - 1;
    end;
  endruleset;

  ruleset w : Walk do
    rule "dispatch joins a walk before its leaf check"
      pend[q].state = R_QUEUED & joinable(w)
    ==>
    begin
      pend[q].state := R_WALKING;
      pend[q].walk := w;
    end;

    rule "dispatch starts a walk"
      pend[q].state = R_QUEUED & walks[w].state = W_IDLE
      & !exists v : Walk do joinable(v) endexists
    ==>
    begin
      pend[q].state := R_WALKING;
      pend[q].walk := w;
      walks[w].state := W_LOOKUP;
      walks[w].closed := false;
    end;
  endruleset;

  rule "response sent against a credit"
    pend[q].state = R_DONE & credit > 0
  ==>
  var r : Result;
  begin
    r := pend[q].result;
    if r % 4 < 2 then
      error "response with the leaf's A clear";
    endif;
    if !pend[q].seen[r] then
      error "response differs from memory at every instant of its window";
    endif;
    if (shoot = SD_TAKEN | shoot = SD_ACKED) & !pend[q].seenInval[r] then
      error "response after shootdown built from state before the INVAL";
    endif;
    if rspBuf.valid then error "response into a full client slot"; endif;
    rspBuf.valid := true;
    rspBuf.result := r;
    rspBuf.fresh := !invalIssued | pend[q].seenInval[r];
    rspBuf.beforeShootdown := false;
    credit := credit - 1;
    pend[q].state := R_FREE;
    undefine pend[q].result;
    undefine pend[q].walk;
    undefine pend[q].seen;
    undefine pend[q].seenInval;
    undefine pend[q].write;
    answered := answered + 1;
  end;
endruleset;

-- Walks

ruleset w : Walk do
  rule "walk-cache lookup, start at the deepest hit"
    walks[w].state = W_LOOKUP
  ==>
  begin
    -- count a hit only with its whole path valid, because a cascade may
    -- still be on its way to the child
    if wc[1].valid & (wc[0].valid | !PATH_CHECK) then
      walks[w].ver[0] := wc[1].ver[0];
      walks[w].ver[1] := wc[1].ver[1];
      walks[w].used[0] := true;
      walks[w].used[1] := true;
      walks[w].next := 2;
    elsif wc[0].valid then
      walks[w].ver[0] := wc[0].ver[0];
      walks[w].used[0] := true;
      walks[w].next := 1;
    else
      walks[w].next := 0;
    endif;
    walks[w].state := W_STEP;
  end;

  rule "step consumes a valid line"
    walks[w].state = W_STEP & lb[walks[w].next].state = LB_VALID
  ==>
  var l : Line;
  begin
    l := walks[w].next;
    walks[w].ver[l] := lb[l].ver;
    walks[w].cons[l] := true;
    if l > LEAF then
      -- a walk named by an AtomicCompare has read after it, so it restarts
      if walks[w].named then
        replayFrom(w, LEAF);
      else
        commitWalk(w, walkResult(w));
      endif;
    elsif l < NENTRY then
      -- fill the walk cache, dropped when the parent is gone
      if l = 0 | wc[l - 1].valid then
        wc[l].valid := true;
        for k : Line do
          if k <= l then wc[l].ver[k] := walks[w].ver[k];
          else undefine wc[l].ver[k]; endif;
        endfor;
        walks[w].used[l] := true;
      endif;
      walks[w].next := l + 1;
    else
      -- the PTE waits for its check, and requests can still join. With reads
      -- only a join changes nothing, so the check is made at once.
      walks[w].a := lb[l].a;
      walks[w].d := lb[l].d;
      walks[w].state := W_CHECK;
      if WRITE_HI = 0 then checkLeaf(w); endif;
    endif;
  end;

  rule "leaf checked"
    walks[w].state = W_CHECK
  ==>
  begin
    checkLeaf(w);
  end;

  rule "step misses and allocates a free slot"
    walks[w].state = W_STEP & lb[walks[w].next].state = LB_INVALID
    & lbCount() < LBCAP & idFree > 0
  ==>
  begin
    allocateLine(walks[w].next);
  end;

  -- With every slot filling or poisoned the miss answers RETRY, which is
  -- this rule staying disabled until a slot turns valid.
  ruleset v : Line do
    rule "step misses and replaces a valid line"
      walks[w].state = W_STEP & lb[walks[w].next].state = LB_INVALID
      & lbCount() = LBCAP & idFree > 0 & lb[v].state = LB_VALID
    ==>
    begin
      lb[v].state := LB_INVALID;
      undefine lb[v].ver;
      undefine lb[v].a;
      undefine lb[v].d;
      allocateLine(walks[w].next);
    end;
  endruleset;

  -- One AtomicCompare per walk, so a walk that replayed waits for the old one
  -- to answer. It is created by the walk and issued later, when it has an ID.
  -- Without AMO_ISSUE_WAIT it is issued at once when an ID is free.
  rule "AtomicCompare created"
    walks[w].state = W_AMO_NEED & amo[w].state = A_IDLE
  ==>
  begin
    amo[w].state := A_CREATED;
    amo[w].orphan := false;
    amo[w].tracked := false;
    amo[w].beforeInval := false;
    amo[w].ver := walks[w].ver[LEAF];
    amo[w].a := walks[w].a;
    amo[w].d := walks[w].d;
    amo[w].setD := writeAttached(w);
    if !STALE_DROP then
      amo[w].path := (walkResult(w) / 4) * 4 + 2 + ((walks[w].d | amo[w].setD) ? 1 : 0);
    endif;
    walks[w].state := W_AMO_WAIT;
    if !AMO_ISSUE_WAIT & idFree > 0 then issueAmo(w); endif;
  end;

  rule "AtomicCompare issued"
    amo[w].state = A_CREATED & idFree > 0
  ==>
  begin
    issueAmo(w);
  end;

  rule "memory performs the AtomicCompare"
    amo[w].state = A_ISSUED
  ==>
  begin
    amo[w].state := A_PERFORMED;
    amo[w].ok := memVer[LEAF] = amo[w].ver & memA = amo[w].a & memD = amo[w].d;
    if amo[w].ok then
      memA := true;
      if amo[w].setD then memD := true; endif;
      noteMemory();
    endif;
  end;

  rule "AtomicCompare response"
    amo[w].state = A_PERFORMED
  ==>
  begin
    if AMO_INVAL & !AMO_AT_ISSUE then dropLine(LEAF); endif;
    idFree := idFree + 1;
    if !amo[w].orphan & walks[w].state != W_AMO_WAIT then
      error "AtomicCompare response to a walk that is not waiting for it";
    endif;
    if !amo[w].orphan then
      if amo[w].ok then
        walks[w].a := true;
        walks[w].d := amo[w].d | amo[w].setD;
        leafDone(w);
      else
        replayFrom(w, LEAF);
      endif;
    elsif !STALE_DROP & amo[w].ok & walks[w].state != W_IDLE
          & exists q : Req do pend[q].state = R_WALKING & pend[q].walk = w endexists then
      commitWalk(w, amo[w].path);
    endif;
    amo[w].state := A_IDLE;
    undefine amo[w].ok;
    undefine amo[w].orphan;
    undefine amo[w].tracked;
    undefine amo[w].beforeInval;
    undefine amo[w].ver;
    undefine amo[w].path;
    undefine amo[w].a;
    undefine amo[w].d;
    undefine amo[w].setD;
  end;
endruleset;

-- Command processor

rule "INVAL applied to every holder"
  cmd = C_INVAL_ISSUED
==>
begin
  for e : Entry do
    if wc[e].valid then invalidateEntry(e); endif;
  endfor;
  for w : Walk do
    if walks[w].state != W_IDLE then restartWalk(w); endif;
    if amo[w].state != A_IDLE then
      amo[w].beforeInval := true;
      if TRACK_AT_CREATE | amo[w].state != A_CREATED then amo[w].tracked := true; endif;
    endif;
  endfor;
  if INVAL_DONE then
    for q : Req do
      if pend[q].state = R_DONE then
        pend[q].state := R_QUEUED;
        undefine pend[q].result;
      endif;
    endfor;
  endif;
  shoot := SD_QUEUED;
  cmd := C_SHOOTDOWN;
end;

rule "SYNC completes"
  cmd = C_SHOOTDOWN & shoot = SD_ACKED
  & (SYNC_WAIT_AMO -> forall w : Walk do amo[w].state = A_IDLE | !amo[w].tracked endforall)
  & (SYNC_NO_DRAIN | forall q : Req do pend[q].state != R_DONE endforall)
==>
begin
  cmd := C_DONE;
end;

-- Client

rule "client takes the shootdown"
  shoot = SD_QUEUED
==>
begin
  shoot := SD_TAKEN;
  if rspBuf.valid then rspBuf.beforeShootdown := true; endif;
  if tlb.valid then tlb.beforeShootdown := true; endif;
end;

rule "client applies a response"
  rspBuf.valid
==>
begin
  tlb := rspBuf;
  undefine rspBuf;
  rspBuf.valid := false;
  slotFree := 1;
end;

rule "client returns a credit"
  slotFree = 1 & !stall
==>
begin
  slotFree := 0;
  credit := 1;
end;

rule "client drops its scope and acks"
  shoot = SD_TAKEN & !(rspBuf.valid & rspBuf.beforeShootdown)
==>
begin
  if tlb.valid & tlb.beforeShootdown then
    undefine tlb;
    tlb.valid := false;
  endif;
  shoot := SD_ACKED;
end;

-- Quiescence, so that a finished run is not a deadlock
rule "quiescent"
  reqsLeft = 0 & writesLeft = 0 & (cmd = C_DONE | NINVAL = 0) & !snoopBusy()
  & forall w : Walk do walks[w].state = W_IDLE & amo[w].state = A_IDLE endforall
  & forall l : Line do lb[l].state = LB_INVALID | lb[l].state = LB_VALID endforall
  & forall q : Req do
      pend[q].state = R_FREE | pend[q].state = R_DONE & credit = 0 & stall
    endforall
  & !rspBuf.valid & (slotFree = 0 | stall)
==>
begin
end;

-- Start

ruleset stalled : STALL_LO..STALL_HI do
  ruleset memLeafA : A_LO..A_HI do
    startstate "reset"
    begin
      for l : Line do
        memVer[l] := 0;
        lb[l].state := LB_INVALID;
        lb[l].issued := false;
        lb[l].sampled := false;
        undefine lb[l].ver;
        undefine lb[l].a;
        undefine lb[l].d;
      endfor;
      memA := memLeafA = 1;
      memD := false;
      for e : Entry do
        wc[e].valid := false;
        undefine wc[e].ver;
      endfor;
      for w : Walk do
        walks[w].state := W_IDLE;
        clearWalkRecord(w);
        undefine walks[w].closed;
        amo[w].state := A_IDLE;
        undefine amo[w].ok;
        undefine amo[w].orphan;
        undefine amo[w].tracked;
        undefine amo[w].beforeInval;
        undefine amo[w].ver;
        undefine amo[w].path;
        undefine amo[w].a;
        undefine amo[w].d;
        undefine amo[w].setD;
      endfor;
      for q : Req do
        pend[q].state := R_FREE;
        undefine pend[q].walk;
        undefine pend[q].result;
        undefine pend[q].seen;
        undefine pend[q].seenInval;
        undefine pend[q].write;
      endfor;
      for s : Snoop do
        snoops[s].stage := S_FREE;
        undefine snoops[s].line;
      endfor;
      snoopHead := 0;
      snoopCount := 0;
      idFree := NID;
      writesLeft := NWRITE;
      reqsLeft := NREQ;
      answered := 0;
      cmd := C_IDLE;
      shoot := SD_NONE;
      invalIssued := false;
      stall := stalled = 1;
      credit := 1;
      slotFree := 0;
      undefine rspBuf;
      rspBuf.valid := false;
      undefine tlb;
      tlb.valid := false;
    end;
  endruleset;
endruleset;

-- Properties

invariant "read and AtomicCompare IDs are neither lost nor owned twice"
  idFree + idsHeld() = NID;

invariant "line buffer within its slots"
  lbCount() <= LBCAP;

invariant "every accepted request is held once or answered"
  answered + liveRequests() = NREQ - reqsLeft;

invariant "walking requests belong to a busy walk"
  forall q : Req do
    pend[q].state = R_WALKING -> walks[pend[q].walk].state != W_IDLE
  endforall;

invariant "a valid line equals memory"
  forall l : Line do
    lb[l].state = LB_VALID
    -> lb[l].ver = memVer[l]
       & (l = LEAF -> (lb[l].a = memA & lb[l].d = memD
                       | !AMO_AT_ISSUE & exists w : Walk do amoOut(w) endexists))
  endforall;

invariant "a valid walk-cache entry equals memory along its path"
  forall e : Entry do
    wc[e].valid -> forall k : Line do k <= e -> wc[e].ver[k] = memVer[k] endforall
  endforall;

invariant "a walk going on after an AtomicCompare holds the leaf"
  forall w : Walk do
    walks[w].named -> walks[w].state != W_IDLE & walks[w].cons[LEAF]
  endforall;

invariant "walk-cache child has its parent"
  wc[1].valid -> wc[0].valid
  | exists s : Snoop do snoops[s].stage = S_CASCADE endexists;

invariant "no AtomicCompare from before the INVAL outlives the SYNC"
  cmd = C_DONE -> forall w : Walk do amo[w].state = A_IDLE | !amo[w].beforeInval endforall;

invariant "after SYNC the client holds nothing from before the INVAL"
  cmd = C_DONE -> (tlb.valid -> tlb.fresh) & (rspBuf.valid -> rspBuf.fresh);

liveness "SYNC completes"
  cmd = C_IDLE | cmd = C_DONE;

liveness "every request is answered"
  stall | reqsLeft = 0 & answered = NREQ;

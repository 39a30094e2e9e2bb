-- Alberta-PTW pipeline model

-- Sizes and design choices
const
  S2     : false; -- walks read line 3, the second-stage leaf of the page, after the leaf
  NLINE  : S2 ? 4 : 3; -- line 0 root table, line 1 next table, line 2 leaf table
  LEAF   : 2;
  NENTRY : 2;     -- walk-cache entry e from line e, entry 1 linked below entry 0
  NWRITE : 3;     -- writes by the other agent
  NREQ   : 3;     -- requests the client makes
  NPEND  : 1;     -- pending-buffer entries, a later one joins the walk of an earlier one
  NINVAL : 2;
  NAMO   : 0;     -- AtomicCompares to the leaf by another walk
  NSNOOP : 1;     -- snoops held from AC to CR
  CRIT_BEAT : false; -- the beat with the PTE can arrive ahead of the last beat
  APPLY_CURRENT : true;  -- snoop apply compares holders as they are in the apply cycle
  DROP_STEP     : true;  -- snoop apply drops step-pipeline registers of its line
  DROP_FILL     : true;  -- snoop apply drops a walk-cache fill from its line
  CASCADE_LIVE  : true;  -- cascade takes children valid in the cascade cycle
  FILL_PARENT_AT_WRITE : true; -- fill checks its parent in the write cycle
  WAKE_ON_INVALID : true; -- a waiting walk also wakes when its line is invalidated
  INVAL_RESULT  : true;  -- INVAL drops the result path and turns done entries back
  AMO_INV_AT_ISSUE : true; -- an AtomicCompare invalidates its line when issued, not at its response
  RETRY_AMO_HIT : true;  -- a hit on the line of an AtomicCompare in flight is answered RETRY
  RESTART_COUNT : true;  -- a walk match made before a restart at or before its point is dropped
  AMO_CLOSE     : true;  -- an AtomicCompare's issue closes the walk that consumed its line to joins
  CLOSE_RESTART : true;  -- a walk named by an AtomicCompare restarts at the leaf once it reads again
  CLOSE_REPLAY  : true;  -- a named walk that waits for another read replays from the leaf at once
  CLOSE_DELAY   : 3;     -- cycles from the issue until the close reaches the join check
  JOIN_DELAY    : 5;     -- cycles from a request's acceptance until it reaches the join check
  WINDOW_CHECK  : NAMO > 0 | NPEND > 1;   -- check each response against memory's window
  CLIENT_MAX    : NPEND > 1 ? 3 : 1;
  CHECK_MAX     : NPEND > 1 ? 1 : 0;

type
  Line   : 0..NLINE-1;
  Entry  : 0..NENTRY-1;
  Ver    : 0..1;
  Result : 0..(S2 ? 15 : 7);
  Image  : 0..(S2 ? 31 : 15);  -- line versions and the leaf's D bit
  Epoch  : 0..NINVAL;
  LineOpt : 0..NLINE;   -- NLINE is none
  Point  : 0..NLINE+1;  -- restart point: 0 the lookup, l+1 the step of line l, NLINE+1 none
  Slot   : 0..NSNOOP-1; -- snoop slot 0 is the oldest
  Pend   : 0..NPEND-1;
  Close  : 0..CLOSE_DELAY; -- 0 open, else cycles since the issue that closes the walk

  LineState : enum { LB_INVALID, LB_VALID, LB_FILLING, LB_POISONED };
  LineRec : record
    state  : LineState;
    ver    : Ver;        -- data RAM, kept when the line is invalidated
    d      : boolean;    -- leaf D bit in the data RAM (line 2 only)
    issued : boolean;
    pte    : boolean;    -- the beat with the PTE is written
    readVer : Ver;       -- memory as the read first found it
    readD  : boolean;
  end;

  EntryRec : record
    valid : boolean;
    ver   : array [Line] of Ver;
  end;

  WalkState : enum { W_IDLE, W_LOOKUP, W_ISSUE, W_WAIT, W_INFLIGHT, W_RETRY, W_CHECK };

  -- A walk named by an AtomicCompare and going on with its values, until a restart
  Redo : enum { RD_NONE, RD_HELD, RD_READ };
  WalkRec : record
    state : WalkState;
    next  : Line;
    ver   : array [Line] of Ver;
    d     : boolean;
    cons  : array [Line] of boolean;
    used  : array [Entry] of boolean;
    epoch : Epoch;
    restart : Point;    -- lowest restart point of this cycle, read by matches made in it
    close : Close;
    redo  : Redo;       -- RD_READ once it has looked anything up since it was named
  end;

  StepReg : record
    valid : boolean;
    line  : Line;
    ver   : Ver;
    d     : boolean;
  end;

  FillReg : record
    valid : boolean;
    entry : Entry;
    ver   : array [Line] of Ver;
  end;

  ResultReg : record
    valid  : boolean;
    result : Image;
    epoch  : Epoch;
    dest   : array [Pend] of boolean;  -- requests attached at the commit
  end;

  ReqState : enum { R_FREE, R_QUEUED, R_WALKING, R_DONE };
  ReqRec : record
    state  : ReqState;
    result : Image;
    epoch  : Epoch;
    age    : 0..JOIN_DELAY;               -- cycles since acceptance, while queued
    seen   : array [Image] of boolean;    -- memory's results since acceptance
  end;

  -- AtomicCompare of another walk on the leaf, from its issue to its response
  AmoState : enum { A_IDLE, A_ISSUED, A_PERFORMED };
  AmoRec : record
    state : AmoState;
    ver   : Ver;         -- leaf version that its compare value holds
    inv   : boolean;     -- line invalidation registered, applied next cycle
  end;

  SnoopStage : enum { S_IDLE, S_MATCH, S_APPLY, S_CASCADE, S_RESPOND };
  SnoopRec : record
    stage : SnoopStage;
    line  : Line;
    hitLine  : boolean;               -- registered matches of the match cycle
    hitWalk  : boolean;
    hitEntry : array [Entry] of boolean;
    hitStep  : boolean;
    hitFill  : boolean;
    cascade  : array [Entry] of boolean;  -- children to take next cycle
  end;

  State : record
    mem    : array [Line] of Ver;
    memD   : boolean;
    lb     : array [Line] of LineRec;
    wc     : array [Entry] of EntryRec;
    walk   : WalkRec;
    p1     : StepReg;      -- tag looked up, data read next cycle
    p2     : StepReg;      -- PTE read, at the step next cycle
    fill   : FillReg;
    r1     : ResultReg;    -- final step to pending buffer
    pend   : array [Pend] of ReqRec;
    snoop  : array [Slot] of SnoopRec;
    amo    : AmoRec;
    epoch  : Epoch;
    writesLeft : 0..NWRITE;
    reqsLeft   : 0..NREQ;
    invalsLeft : 0..NINVAL;
    amosLeft   : 0..NAMO;
    answered   : 0..NREQ;
  end;

var
  s : State;

function memResult(t : State) : Result;
var r : Result;
begin
  r := 0;
  for l : Line do r := r * 2 + t.mem[l]; endfor;
  return r;
end;

function walkResult(w : WalkRec) : Result;
var r : Result;
begin
  r := 0;
  for l : Line do r := r * 2 + w.ver[l]; endfor;
  return r;
end;

function memImage(t : State) : Image;
begin
  return memResult(t) * 2 + (t.memD ? 1 : 0);
end;

-- Note memory's result in this cycle, D included, for the window of every request held
procedure noteImage(var t : State);
begin
  if WINDOW_CHECK then
    for i : Pend do
      if t.pend[i].state != R_FREE then t.pend[i].seen[memImage(t)] := true; endif;
    endfor;
  endif;
end;

function walkClosed(t : State) : boolean;
begin
  return t.walk.close = CLOSE_DELAY & CLOSE_DELAY > 0;
end;

-- A walk reading line 3 has checked its leaf and takes no joins
function walkChecked(t : State) : boolean;
begin
  return t.walk.state != W_LOOKUP & t.walk.state != W_IDLE & t.walk.next > LEAF;
end;

function held(t : State) : 0..NPEND;
var c : 0..NPEND;
begin
  c := 0;
  for i : Pend do
    if t.pend[i].state != R_FREE then c := c + 1; endif;
  endfor;
  return c;
end;

-- Apply an invalidation to a line: drop a valid copy, poison an issued fill
procedure invalidateLine(var t : State; l : Line);
begin
  switch t.lb[l].state
  case LB_VALID:
    t.lb[l].state := LB_INVALID;
  case LB_FILLING:
    if t.lb[l].issued then t.lb[l].state := LB_POISONED; endif;
  else
  endswitch;
end;

procedure clearWalk(var w : WalkRec);
begin
  for l : Line do
    w.cons[l] := false;
    undefine w.ver[l];
  endfor;
  undefine w.d;
  for e : Entry do w.used[e] := false; endfor;
  undefine w.next;
  w.close := 0;
  w.redo := RD_NONE;
end;

procedure dropStep(var t : State);
begin
  t.p1.valid := false;
  undefine t.p1.line;
  undefine t.p1.ver;
  undefine t.p1.d;
  t.p2.valid := false;
  undefine t.p2.line;
  undefine t.p2.ver;
  undefine t.p2.d;
end;

-- Replay the walk from the step that reads line l. Restarts of one cycle merge
-- into the lowest point. Without the restart count the table pointers of the
-- levels above the point stay in their registers, where a late match finds them.
-- A walk named by an AtomicCompare goes back at least to the leaf.
procedure replayFrom(var t : State; line : Line);
var l : Line;
begin
  l := line;
  if t.walk.redo != RD_NONE & l > LEAF then l := LEAF; endif;
  if t.walk.restart <= l + 1 then return; endif;
  t.walk.restart := l + 1;
  for k : Line do
    if k >= l then
      t.walk.cons[k] := false;
      if RESTART_COUNT then undefine t.walk.ver[k]; endif;
    endif;
  endfor;
  if RESTART_COUNT & l <= LEAF then undefine t.walk.d; endif;
  dropStep(t);
  t.walk.next := l;
  t.walk.state := W_ISSUE;
  t.walk.redo := RD_NONE;
end;

procedure restartWalk(var t : State);
begin
  t.walk.restart := 0;
  for l : Line do
    t.walk.cons[l] := false;
    if RESTART_COUNT then undefine t.walk.ver[l]; endif;
  endfor;
  if RESTART_COUNT then undefine t.walk.d; endif;
  for e : Entry do t.walk.used[e] := false; endfor;
  undefine t.walk.next;
  dropStep(t);
  t.walk.state := W_LOOKUP;
  t.walk.redo := RD_NONE;
end;

procedure clearSnoop(var r : SnoopRec);
begin
  r.stage := S_IDLE;
  undefine r.line;
  undefine r.hitLine;
  undefine r.hitWalk;
  undefine r.hitStep;
  undefine r.hitFill;
  undefine r.hitEntry;
  undefine r.cascade;
end;

procedure killEntry(var t : State; e : Entry);
begin
  t.wc[e].valid := false;
  undefine t.wc[e].ver;
  if t.walk.state != W_IDLE & t.walk.used[e] then
    restartWalk(t);
  endif;
end;

-- One cycle of the snoop in slot i. Slot 0 is the oldest and the only one to respond.
procedure snoopCycle(o : State; var n : State; i : Slot; crReady : boolean);
var l : Line;
var hitWalk : boolean;
begin
  switch o.snoop[i].stage
  case S_MATCH:
    l := o.snoop[i].line;
    n.snoop[i].hitLine := o.lb[l].state != LB_INVALID;
    n.snoop[i].hitWalk := o.walk.state != W_IDLE & o.walk.cons[l];
    n.snoop[i].hitStep := o.p1.valid & o.p1.line = l | o.p2.valid & o.p2.line = l;
    n.snoop[i].hitFill := o.fill.valid & o.fill.entry = l;
    for e : Entry do n.snoop[i].hitEntry[e] := o.wc[e].valid & e = l; endfor;
    n.snoop[i].stage := S_APPLY;
  case S_APPLY:
    l := o.snoop[i].line;
    -- the record match was made in the match cycle, so drop it if the walk
    -- restarted at or before the line's point since
    hitWalk := o.snoop[i].hitWalk & n.walk.state != W_IDLE
               & (!RESTART_COUNT | o.walk.restart > l + 1);
    if APPLY_CURRENT then
      -- compare again on the holders as they are now, and on lines recorded since the match
      hitWalk := hitWalk | n.walk.state != W_IDLE & n.walk.cons[l] & !o.snoop[i].hitWalk;
      n.snoop[i].hitLine := o.lb[l].state != LB_INVALID | n.lb[l].state != LB_INVALID;
      n.snoop[i].hitStep := n.p1.valid & n.p1.line = l | n.p2.valid & n.p2.line = l;
      n.snoop[i].hitFill := n.fill.valid & n.fill.entry = l;
      for e : Entry do n.snoop[i].hitEntry[e] := (o.wc[e].valid | n.wc[e].valid) & e = l; endfor;
    endif;
    if n.snoop[i].hitLine then
      switch n.lb[l].state
      case LB_VALID:
        n.lb[l].state := LB_INVALID;
      case LB_FILLING:
        if n.lb[l].issued then n.lb[l].state := LB_POISONED; endif;
      else
      endswitch;
    endif;
    if hitWalk then replayFrom(n, l); endif;
    if DROP_STEP & n.snoop[i].hitStep & n.walk.state = W_INFLIGHT then
      replayFrom(n, l);
    endif;
    if DROP_FILL & n.snoop[i].hitFill then
      n.fill.valid := false;
      undefine n.fill.entry;
      undefine n.fill.ver;
    endif;
    for e : Entry do
      n.snoop[i].cascade[e] := false;
    endfor;
    for e : Entry do
      if n.snoop[i].hitEntry[e] then
        killEntry(n, e);
        for c : Entry do
          if c > e & (CASCADE_LIVE | o.wc[c].valid) then n.snoop[i].cascade[c] := true; endif;
        endfor;
      endif;
    endfor;
    undefine n.snoop[i].hitLine;
    undefine n.snoop[i].hitWalk;
    undefine n.snoop[i].hitStep;
    undefine n.snoop[i].hitFill;
    undefine n.snoop[i].hitEntry;
    n.snoop[i].stage := S_CASCADE;
  case S_CASCADE:
    for c : Entry do
      if o.snoop[i].cascade[c] & (n.wc[c].valid | o.wc[c].valid) then killEntry(n, c); endif;
    endfor;
    undefine n.snoop[i].cascade;
    n.snoop[i].stage := S_RESPOND;
  case S_RESPOND:
    if i = 0 & crReady then
      -- the other agent's write completes with the CR handshake
      n.mem[o.snoop[i].line] := 1 - o.mem[o.snoop[i].line];
      clearSnoop(n.snoop[i]);
    endif;
  else
  endswitch;
end;

-- Commit the walk: its result goes down the result path to every attached request.
-- A walk named by an AtomicCompare that has read since restarts at the leaf instead.
procedure commitWalk(o : State; var n : State);
begin
  if n.walk.redo = RD_READ then
    replayFrom(n, LEAF);
    return;
  endif;
  if walkResult(n.walk) != memResult(o) then
    error "walk committed a PTE that differs from memory";
  endif;
  n.r1.valid := true;
  n.r1.result := walkResult(n.walk) * 2 + (n.walk.d ? 1 : 0);
  n.r1.epoch := o.walk.epoch;
  for i : Pend do n.r1.dest[i] := o.pend[i].state = R_WALKING; endfor;
  clearWalk(n.walk);
  n.walk.state := W_IDLE;
  n.walk.restart := 0;
end;

-- Check the leaf, then read the second-stage leaf of the page or commit
procedure checkLeaf(o : State; var n : State);
begin
  if S2 then
    n.walk.next := LEAF + 1;
    n.walk.state := W_ISSUE;
  else
    commitWalk(o, n);
  endif;
end;

-- One clock cycle of the whole block. Every register is computed from the
-- state at the start of the cycle (o) into the next state (n).
procedure cycle(ac : LineOpt; ret : LineOpt; early : boolean; late : boolean; crReady : boolean;
                inval : boolean; request : boolean; credit : boolean; check : boolean;
                amoIssue : boolean; amoPerform : boolean; amoResp : boolean);
var o : State;
var n : State;
var l : Line;
var hit : boolean;
var bver : Ver;
var bd : boolean;
var placed : boolean;
var dispatched : boolean;
begin
  o := s;
  n := s;
  n.walk.restart := NLINE + 1;
  if o.walk.close > 0 & o.walk.close < CLOSE_DELAY then n.walk.close := o.walk.close + 1; endif;

  -- memory master: issue reads to lines not held by a snoop or an AtomicCompare
  for k : Line do
    if o.lb[k].state = LB_FILLING & !o.lb[k].issued
       & !(exists i : Slot do o.snoop[i].stage != S_IDLE & o.snoop[i].line = k endexists)
       & !(k = LEAF & o.amo.state != A_IDLE) then
      n.lb[k].issued := true;
      n.lb[k].pte := false;
      n.lb[k].readVer := o.mem[k];
      if k = LEAF then n.lb[k].readD := o.memD; endif;
    endif;
  endfor;

  -- read data: the beat with the PTE ahead of the last, or the last beat, each with memory as
  -- first read or as now. A beat with the PTE ahead of the last goes straight to a walk
  -- waiting for it, and the last beat wakes the walk to look the line up again.
  if ret != NLINE then
    l := ret;
    if late then
      bver := o.mem[l];
      bd := (l = LEAF) & o.memD;
    else
      bver := o.lb[l].readVer;
      bd := (l = LEAF) & o.lb[l].readD;
    endif;
    if o.lb[l].issued & (o.lb[l].state = LB_FILLING | o.lb[l].state = LB_POISONED) then
      if o.lb[l].state = LB_FILLING & !o.lb[l].pte then
        n.lb[l].pte := true;
        n.lb[l].ver := bver;
        if l = LEAF then n.lb[l].d := bd; endif;
        if early & o.walk.state = W_WAIT & o.walk.next = l then
          n.p2.valid := true;
          n.p2.line := l;
          n.p2.ver := bver;
          if l = LEAF then n.p2.d := bd; endif;
          n.walk.state := W_INFLIGHT;
        endif;
      endif;
      if !early then
        if o.lb[l].state = LB_FILLING then
          n.lb[l].state := LB_VALID;
        else
          n.lb[l].state := LB_FILLING;
        endif;
        n.lb[l].issued := false;
        n.lb[l].pte := false;
        undefine n.lb[l].readVer;
        undefine n.lb[l].readD;
      endif;
    endif;
  endif;

  -- walk-cache fill written, parent checked now or when the fill was made
  if o.fill.valid then
    if o.fill.entry = 0 | !FILL_PARENT_AT_WRITE | o.wc[0].valid then
      n.wc[o.fill.entry].valid := true;
      n.wc[o.fill.entry].ver := o.fill.ver;
    endif;
    n.fill.valid := false;
    undefine n.fill.entry;
    undefine n.fill.ver;
  endif;

  -- step pipeline: p2 to the walk, p1 to p2
  if o.p2.valid then
    l := o.p2.line;
    n.walk.ver[l] := o.p2.ver;
    if l = LEAF then n.walk.d := o.p2.d; endif;
    n.walk.cons[l] := true;
    n.p2.valid := false;
    undefine n.p2.line;
    undefine n.p2.ver;
    undefine n.p2.d;
    if l < NENTRY then
      if l = 0 | FILL_PARENT_AT_WRITE | o.wc[0].valid then
        n.fill.valid := true;
        n.fill.entry := l;
        for k : Line do
          if k <= l then n.fill.ver[k] := n.walk.ver[k]; else undefine n.fill.ver[k]; endif;
        endfor;
      endif;
      n.walk.next := l + 1;
      n.walk.state := W_ISSUE;
    elsif l = LEAF & NPEND > 1 then
      -- the leaf waits for its check, and requests can still join
      n.walk.state := W_CHECK;
    elsif l = LEAF then
      checkLeaf(o, n);
    else
      commitWalk(o, n);
    endif;
  endif;
  if o.p1.valid then
    n.p2.valid := true;
    n.p2.line := o.p1.line;
    n.p2.ver := o.lb[o.p1.line].ver;
    if o.p1.line = LEAF then n.p2.d := o.lb[o.p1.line].d; endif;
    n.p1.valid := false;
    undefine n.p1.line;
  endif;

  -- walk control, noting a lookup by a named walk
  if (o.walk.state = W_LOOKUP | o.walk.state = W_ISSUE) & n.walk.redo = RD_HELD then
    n.walk.redo := RD_READ;
  endif;
  switch o.walk.state
  case W_LOOKUP:
    -- a hit counts only with its whole path valid
    if o.wc[1].valid & o.wc[0].valid then
      n.walk.ver[0] := o.wc[1].ver[0];
      n.walk.ver[1] := o.wc[1].ver[1];
      n.walk.used[0] := true;
      n.walk.used[1] := true;
      n.walk.next := 2;
    elsif o.wc[0].valid then
      n.walk.ver[0] := o.wc[0].ver[0];
      n.walk.used[0] := true;
      n.walk.next := 1;
    else
      n.walk.next := 0;
    endif;
    n.walk.state := W_ISSUE;
  case W_ISSUE:
    l := o.walk.next;
    if (o.lb[l].state = LB_VALID | o.lb[l].state = LB_FILLING & o.lb[l].pte)
       & RETRY_AMO_HIT & l = LEAF & (o.amo.state != A_IDLE | o.amo.inv) then
      -- a hit on the line of an AtomicCompare in flight waits for its response, and the
      -- invalidation that the line buffer matches in the same cycle
      n.walk.state := W_RETRY;
    else
      switch o.lb[l].state
      case LB_VALID:
        n.p1.valid := true;
        n.p1.line := l;
        n.walk.state := W_INFLIGHT;
      case LB_INVALID:
        n.lb[l].state := LB_FILLING;
        n.lb[l].issued := false;
        n.lb[l].pte := false;
        n.walk.state := W_WAIT;
      case LB_FILLING:
        if o.lb[l].pte then
          n.p1.valid := true;
          n.p1.line := l;
          n.walk.state := W_INFLIGHT;
        else
          n.walk.state := W_WAIT;
        endif;
      else
        n.walk.state := W_WAIT;
      endswitch;
    endif;
  case W_RETRY:
    if o.amo.state = A_IDLE & !o.amo.inv then n.walk.state := W_ISSUE; endif;
  case W_CHECK:
    if check then checkLeaf(o, n); endif;
  case W_WAIT:
    -- wake on a valid line, and also on an invalidated one so that the walk
    -- misses again instead of waiting for a fill that will never come
    if n.walk.state = W_WAIT
       & (o.lb[o.walk.next].state = LB_VALID
          | WAKE_ON_INVALID & o.lb[o.walk.next].state = LB_INVALID) then
      n.walk.state := W_ISSUE;
    endif;
  else
  endswitch;

  -- result path: pending buffer written for every attached request
  if o.r1.valid then
    for i : Pend do
      if o.r1.dest[i] then
        if o.pend[i].state != R_WALKING then
          error "result for a request that is not attached to the walk";
        endif;
        n.pend[i].state := R_DONE;
        n.pend[i].result := o.r1.result;
        n.pend[i].epoch := o.r1.epoch;
      endif;
    endfor;
    n.r1.valid := false;
    undefine n.r1.result;
    undefine n.r1.epoch;
    undefine n.r1.dest;
  endif;

  -- respond from the first done entry against a credit
  placed := false;
  for i : Pend do
    if !placed & o.pend[i].state = R_DONE & credit then
      placed := true;
      if o.pend[i].epoch != o.epoch then
        error "response built before an INVAL sent after it was applied";
      endif;
      if WINDOW_CHECK & !o.pend[i].seen[o.pend[i].result] then
        error "response differs from memory at every instant since the request was accepted";
      endif;
      if o.answered = NREQ then error "more responses than requests"; endif;
      n.answered := o.answered + 1;
      n.pend[i].state := R_FREE;
      undefine n.pend[i].result;
      undefine n.pend[i].epoch;
      undefine n.pend[i].seen;
    endif;
  endfor;

  -- dispatch one request, which starts the walk or joins it before its check
  dispatched := false;
  for i : Pend do
    if o.pend[i].state = R_QUEUED & NPEND > 1 & o.pend[i].age < JOIN_DELAY then
      n.pend[i].age := o.pend[i].age + 1;
    endif;
    if !dispatched & o.pend[i].state = R_QUEUED & (NPEND = 1 | o.pend[i].age = JOIN_DELAY) then
      if o.walk.state = W_IDLE & !o.r1.valid then
        dispatched := true;
        n.pend[i].state := R_WALKING;
        undefine n.pend[i].age;
        n.walk.state := W_LOOKUP;
        n.walk.epoch := o.epoch;
      elsif NPEND > 1 & o.walk.state != W_IDLE & !(o.walk.state = W_CHECK & check)
            & !walkChecked(o) & !walkClosed(o) then
        dispatched := true;
        n.pend[i].state := R_WALKING;
        undefine n.pend[i].age;
      endif;
    endif;
  endfor;

  -- accept a request into the first free entry
  placed := false;
  for i : Pend do
    if !placed & request & o.pend[i].state = R_FREE & o.reqsLeft > 0 then
      placed := true;
      n.pend[i].state := R_QUEUED;
      n.reqsLeft := o.reqsLeft - 1;
      if NPEND > 1 then n.pend[i].age := 1; endif;
      if WINDOW_CHECK then
        for k : Image do n.pend[i].seen[k] := false; endfor;
      endif;
    endif;
  endfor;

  -- snoop pipeline, oldest first, then the AC handshake into the first free slot
  for i : Slot do
    snoopCycle(o, n, i, crReady);
  endfor;
  for i : Slot do
    if i > 0 then
      if n.snoop[i - 1].stage = S_IDLE & n.snoop[i].stage != S_IDLE then
        n.snoop[i - 1] := n.snoop[i];
        clearSnoop(n.snoop[i]);
      endif;
    endif;
  endfor;
  if ac != NLINE & o.writesLeft > 0 & exists i : Slot do o.snoop[i].stage = S_IDLE endexists then
    placed := false;
    for i : Slot do
      if !placed & n.snoop[i].stage = S_IDLE then
        n.snoop[i].stage := S_MATCH;
        n.snoop[i].line := ac;
        placed := true;
      endif;
    endfor;
    n.writesLeft := o.writesLeft - 1;
  endif;

  -- AtomicCompare of another walk on the leaf: issue, performed by memory in a later cycle,
  -- response after that. Its line invalidation is registered and applied a cycle later.
  if o.amo.inv then
    invalidateLine(n, LEAF);
    -- drop the leaf's PTE on its way to the walk, which looks the line up again
    if n.walk.state = W_INFLIGHT
       & (n.p1.valid & n.p1.line = LEAF | n.p2.valid & n.p2.line = LEAF) then
      replayFrom(n, LEAF);
    endif;
    -- close a walk that holds the leaf to joins. The close reaches the join check
    -- CLOSE_DELAY cycles after the issue, this being the first.
    if AMO_CLOSE & n.walk.state != W_IDLE & n.walk.cons[LEAF] & n.walk.close = 0 then
      n.walk.close := CLOSE_DELAY < 2 ? CLOSE_DELAY : 2;
    endif;
    -- let it go on with its values, or replay it from the leaf if it waits for a read or
    -- restarted in this cycle
    if CLOSE_RESTART & n.walk.state != W_IDLE & n.walk.cons[LEAF] then
      if CLOSE_REPLAY
         & (n.walk.restart <= NLINE
            | n.walk.state = W_WAIT | n.walk.state = W_INFLIGHT | n.walk.state = W_RETRY) then
        replayFrom(n, LEAF);
      elsif n.walk.redo = RD_NONE then
        n.walk.redo := RD_HELD;
      endif;
    endif;
    n.amo.inv := false;
  endif;
  if amoIssue & o.amo.state = A_IDLE & o.amosLeft > 0 then
    n.amo.state := A_ISSUED;
    n.amo.ver := o.mem[LEAF];
    n.amosLeft := o.amosLeft - 1;
    if AMO_INV_AT_ISSUE then n.amo.inv := true; endif;
  endif;
  if amoPerform & o.amo.state = A_ISSUED then
    if o.mem[LEAF] = o.amo.ver then n.memD := true; endif;
    n.amo.state := A_PERFORMED;
  endif;
  if amoResp & o.amo.state = A_PERFORMED then
    n.amo.state := A_IDLE;
    undefine n.amo.ver;
    if !AMO_INV_AT_ISSUE then n.amo.inv := true; endif;
  endif;

  -- INVAL applied in one cycle, after everything above
  if inval & o.invalsLeft > 0 then
    n.invalsLeft := o.invalsLeft - 1;
    n.epoch := o.epoch + 1;
    for e : Entry do
      n.wc[e].valid := false;
      undefine n.wc[e].ver;
    endfor;
    n.fill.valid := false;
    undefine n.fill.entry;
    undefine n.fill.ver;
    if n.walk.state != W_IDLE then
      restartWalk(n);
      n.walk.epoch := n.epoch;
    endif;
    if INVAL_RESULT then
      if n.r1.valid then
        for i : Pend do
          if n.r1.dest[i] then
            n.pend[i].state := R_QUEUED;
            if NPEND > 1 then n.pend[i].age := JOIN_DELAY; endif;
          endif;
        endfor;
        n.r1.valid := false;
        undefine n.r1.result;
        undefine n.r1.epoch;
        undefine n.r1.dest;
      endif;
      for i : Pend do
        if n.pend[i].state = R_DONE then
          n.pend[i].state := R_QUEUED;
          if NPEND > 1 then n.pend[i].age := JOIN_DELAY; endif;
          undefine n.pend[i].result;
          undefine n.pend[i].epoch;
        endif;
      endfor;
    endif;
  endif;

  noteImage(n);
  s := n;
end;

-- Inputs that exclude each other share a parameter: the client makes a
-- request or returns a credit, and the AtomicCompare takes its next step
ruleset ac : LineOpt do
ruleset ret : LineOpt do
ruleset early : boolean do
ruleset late : boolean do
ruleset crReady : boolean do
ruleset inval : boolean do
ruleset client : 0..CLIENT_MAX do
ruleset pick : 0..CHECK_MAX do
ruleset amoStep : boolean do
  rule "clock"
    -- keep only inputs that can matter this cycle
    (ac = NLINE | s.writesLeft > 0 & exists i : Slot do s.snoop[i].stage = S_IDLE endexists)
    & (ret = NLINE | s.lb[ret].issued)
    & (!early | CRIT_BEAT & ret != NLINE & s.lb[ret].state = LB_FILLING & !s.lb[ret].pte)
    & (!late | ret != NLINE)
    & (!crReady | s.snoop[0].stage = S_RESPOND)
    & (!inval | s.invalsLeft > 0)
    & (NPEND > 1
       | client = 0 | s.pend[0].state = R_FREE & s.reqsLeft > 0 | s.pend[0].state = R_DONE)
    & (NPEND = 1
       | (client % 2 = 0 | s.reqsLeft > 0 & exists i : Pend do s.pend[i].state = R_FREE endexists)
         & (client < 2 | exists i : Pend do s.pend[i].state = R_DONE endexists))
    & (pick = 0 | s.walk.state = W_CHECK)
    & (!amoStep | s.amo.state = A_IDLE & s.amosLeft > 0 & !s.memD
                | s.amo.state = A_ISSUED | s.amo.state = A_PERFORMED)
  ==>
  begin
    cycle(ac, ret, early, late, crReady, inval,
          NPEND > 1 ? client % 2 = 1 : client = 1 & s.pend[0].state = R_FREE,
          NPEND > 1 ? client >= 2 : client = 1 & s.pend[0].state = R_DONE,
          pick = 1,
          amoStep & s.amo.state = A_IDLE, amoStep & s.amo.state = A_ISSUED,
          amoStep & s.amo.state = A_PERFORMED);
  end;
endruleset; endruleset; endruleset; endruleset; endruleset; endruleset; endruleset;
endruleset; endruleset;

startstate "reset"
begin
  for l : Line do
    s.mem[l] := 0;
    s.lb[l].state := LB_INVALID;
    s.lb[l].ver := 0;
    s.lb[l].d := false;
    s.lb[l].issued := false;
    s.lb[l].pte := false;
    undefine s.lb[l].readVer;
    undefine s.lb[l].readD;
  endfor;
  s.memD := false;
  s.amo.state := A_IDLE;
  undefine s.amo.ver;
  s.amo.inv := false;
  s.amosLeft := NAMO;
  for e : Entry do
    s.wc[e].valid := false;
    undefine s.wc[e].ver;
  endfor;
  s.walk.state := W_IDLE;
  clearWalk(s.walk);
  s.walk.epoch := 0;
  s.walk.restart := NLINE + 1;
  s.p1.valid := false;
  s.p2.valid := false;
  s.fill.valid := false;
  s.r1.valid := false;
  for i : Pend do s.pend[i].state := R_FREE; endfor;
  s.answered := 0;
  for i : Slot do clearSnoop(s.snoop[i]); endfor;
  s.epoch := 0;
  s.writesLeft := NWRITE;
  s.reqsLeft := NREQ;
  s.invalsLeft := NINVAL;
end;

-- Properties

invariant "no stale line survives a CR"
  forall l : Line do s.lb[l].state = LB_VALID -> s.lb[l].ver = s.mem[l] endforall;

invariant "no stale walk-cache entry survives a CR"
  forall e : Entry do
    s.wc[e].valid -> forall k : Line do k <= e -> s.wc[e].ver[k] = s.mem[k] endforall
  endforall;

invariant "no stale walk-cache fill survives a CR"
  s.fill.valid -> forall k : Line do k <= s.fill.entry -> s.fill.ver[k] = s.mem[k] endforall;

invariant "no stale PTE in the step pipeline survives a CR"
  s.p2.valid & s.walk.state = W_INFLIGHT -> s.p2.ver = s.mem[s.p2.line];

invariant "no consumed PTE of a walk differs from memory"
  forall l : Line do s.walk.cons[l] -> s.walk.ver[l] = s.mem[l] endforall;

invariant "no walk reads a table that memory no longer points to"
  s.walk.state != W_IDLE & s.walk.state != W_LOOKUP
  -> forall k : Line do
       k < s.walk.next -> !isundefined(s.walk.ver[k]) & s.walk.ver[k] = s.mem[k]
     endforall;

invariant "no copy of the leaf older than an AtomicCompare's response"
  s.amo.state = A_IDLE & !s.amo.inv & s.lb[LEAF].state = LB_VALID -> s.lb[LEAF].d = s.memD;

invariant "a walk going on after an AtomicCompare holds the leaf"
  s.walk.redo != RD_NONE -> s.walk.state != W_IDLE & s.walk.cons[LEAF];

invariant "walk-cache child has its parent outside a cascade"
  s.wc[1].valid -> s.wc[0].valid | exists i : Slot do s.snoop[i].stage = S_CASCADE endexists;

invariant "every accepted request is held exactly once or answered"
  NREQ - s.reqsLeft = s.answered + held(s);

liveness "every request is answered"
  forall i : Pend do s.pend[i].state = R_FREE endforall;

liveness "every snoop gets its CR"
  forall i : Slot do s.snoop[i].stage = S_IDLE endforall;

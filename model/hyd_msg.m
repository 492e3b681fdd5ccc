-- Hydroid slice protocol: requester port, one slice and memory, by message

const
  LINES: 2;
  WORDS: 2;
  SLOTS: 2;
  MSHRS: 2;
  WB_ENTRIES: 2;
  TRACKER_ENTRIES: 1;
  DIRTY_CAP: 1;
  PARTIAL_WORD: 0;
  FILL_ERRORS: 1;
  MAINTENANCE: 1;
  CHECK_DRAIN: 0;
  IDS: 2;
  MERGES: 1;
  OTHER_BANK: 1;

  -- design rules, 1 as specified
  FLUSH_HOLDS_WRITES: 1;
  WALKER_CLAIMS_ENTRIES: 1;
  COPY_FULL_ONLY: 1;
  INV_MARKS_ALL: 1;
  TRACKER_HOLDS_FILL: 1;
  COPY_PENDING_BIT: 1;
  COPY_YOUNGEST: 1;
  FULL_WRITE_WAITS_FILL: 1;
  READS_BLOCK_WRITES: 1;
  QUEUE_KEEPS_ORDER: 1;
  HEAD_EXEMPT: 1;
  HEAD_ROTATES: 1;
  RESERVE_FREED_MSHR: 1;
  RESERVATION_PASSES_ON: 1;
  PARK_SAME_ID: 1;
  HEAD_SEES_FREE: 1;

type
  Line: scalarset(LINES);
  Word: 0..WORDS-1;
  SlotId: scalarset(SLOTS);
  Position: 0..SLOTS-1;
  MshrId: scalarset(MSHRS);
  WbPos: 0..WB_ENTRIES-1;
  TrackPos: 0..TRACKER_ENTRIES-1;
  -- true where the word holds the last write in slice order
  Words: array [Word] of boolean;
  Mask: array [Word] of boolean;

  ReadId: 0..IDS-1;

  Kind: enum { READ, WRITE };
  -- PARKED at the port, QUEUED in the request buffer, HELD in the wait
  -- queue, WAITING placed and waiting for its data
  SlotState: enum { IDLE, PARKED, QUEUED, HELD, WAITING };
  Wait: enum { NO_WAIT, WAIT_MSHR, WAIT_ANY };
  Request: record
    state: SlotState;
    kind: Kind;
    id: ReadId;
    line: Line;
    mask: Mask;
    overtaken: Mask;
    wait: Wait;
    waitOn: MshrId;
    parkedOn: SlotId;
  end;

  -- M_OTHER is held by the other bank of the slice
  MshrState: enum { M_FREE, M_OTHER, M_FILL, M_COPY, M_READY };
  Mark: enum { NO_MARK, MARK_CLEAN, MARK_INV };
  Mshr: record
    state: MshrState;
    line: Line;
    arSent: boolean;
    failed: boolean;
    source: WbPos;
    written: Mask;
    data: Words;
    readers: array [SlotId] of boolean;
    merged: 0..MERGES;
    mark: Mark;
  end;

  Fill: record
    valid: boolean;
    data: Words;
    failed: boolean;
  end;

  WbEntry: record
    line: Line;
    data: Words;
    written: Mask;
    copying: boolean;
    sent: boolean;
  end;

  Track: record
    line: Line;
    data: Words;
    written: Mask;
  end;

  Way: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    data: Words;
  end;

  -- where a request goes after its lookup
  Outcome: enum { ACCEPTED, STAYS, TO_QUEUE, BACK_OF_QUEUE };

  OpKind: enum { OP_NONE, OP_CLEAN_INV, OP_FLUSH_ALL, OP_POWER_FAIL };
  OpPhase: enum { P_IDLE, P_WALK, P_RETIRE, P_WAIT_B, P_HOLD };

var
  request: array [SlotId] of Request;
  queue: array [Position] of SlotId;
  queued: 0..SLOTS;
  waitq: array [Position] of SlotId;
  held: 0..SLOTS;
  -- live requests, oldest first
  age: array [Position] of SlotId;
  live: 0..SLOTS;

  way: Way;
  mshr: array [MshrId] of Mshr;
  fill: array [MshrId] of Fill;
  reserved: array [MshrId] of boolean;
  reservedFor: array [MshrId] of SlotId;

  -- write-back buffer and write tracker, oldest first
  wb: array [WbPos] of WbEntry;
  wbCount: 0..WB_ENTRIES;
  track: array [TrackPos] of Track;
  trackCount: 0..TRACKER_ENTRIES;

  memory: array [Line] of Words;

  op: OpKind;
  phase: OpPhase;
  powerFailed: boolean;
  quiet: boolean;
  walkerTurn: boolean;
  waitWrites: 0..WB_ENTRIES+TRACKER_ENTRIES;

-- helpers

function FullMask(m: Mask): boolean;
begin
  return forall w: Word do m[w] endforall;
end;

function AnyMask(m: Mask): boolean;
begin
  return exists w: Word do m[w] endexists;
end;

function AllWords(): Mask;
var m: Mask;
begin
  for w: Word do m[w] := true; endfor;
  return m;
end;

function NoWords(): Mask;
var m: Mask;
begin
  for w: Word do m[w] := false; endfor;
  return m;
end;

function DirtyCount(): 0..1;
begin
  if way.valid & way.dirty then return 1; endif;
  return 0;
end;

function WriteThrough(): boolean;
begin
  return powerFailed |
         ((op = OP_FLUSH_ALL | op = OP_POWER_FAIL) & phase != P_IDLE);
end;

function Active(m: MshrId): boolean;
begin
  return mshr[m].state != M_FREE & mshr[m].state != M_OTHER;
end;

function HasReaders(m: MshrId): boolean;
begin
  return exists s: SlotId do mshr[m].readers[s] endexists;
end;

function MatchesMshr(l: Line): boolean;
begin
  return exists m: MshrId do Active(m) & mshr[m].line = l endexists;
end;

function FreeFor(m: MshrId; s: SlotId): boolean;
begin
  if mshr[m].state != M_FREE then return false; endif;
  return !reserved[m] | reservedFor[m] = s;
end;

function AnyFreeFor(s: SlotId): boolean;
begin
  return exists m: MshrId do FreeFor(m, s) endexists;
end;

function Holds(s: SlotId): boolean;
begin
  return exists m: MshrId do reserved[m] & reservedFor[m] = s endexists;
end;

-- MERGES 0 leaves merges unlimited
function Full(m: MshrId): boolean;
begin
  return MERGES > 0 & mshr[m].merged = MERGES;
end;

procedure CountMerge(m: MshrId);
begin
  if MERGES > 0 then mshr[m].merged := mshr[m].merged + 1; endif;
end;

-- age order of live requests

function AgeOf(s: SlotId): Position;
var r: Position;
begin
  for p: Position do
    if p < live then
      if age[p] = s then r := p; endif;
    endif;
  endfor;
  return r;
end;

function Older(a: SlotId; b: SlotId): boolean;
begin
  return AgeOf(a) < AgeOf(b);
end;

procedure AgeRemove(s: SlotId);
var p: Position;
begin
  p := AgeOf(s);
  for i: Position do
    if i >= p & i + 1 < live then age[i] := age[i + 1]; endif;
  endfor;
  live := live - 1;
  undefine age[live];
end;

-- MSHR reservation

-- Waiters for any MSHR: the wait queue's head and writes that found none
function Waiter(s: SlotId): boolean;
begin
  if Holds(s) then return false; endif;
  if request[s].state = HELD then
    return waitq[0] = s & request[s].wait = WAIT_ANY;
  endif;
  return request[s].state = QUEUED & request[s].kind = WRITE & request[s].wait = WAIT_ANY;
end;

-- A freed MSHR goes to the oldest waiter.
procedure Reserve(m: MshrId);
var found: boolean;
begin
  reserved[m] := false;
  undefine reservedFor[m];
  if RESERVE_FREED_MSHR = 1 then
    found := false;
    for p: Position do
      if !found & p < live then
        if Waiter(age[p]) then
          reserved[m] := true;
          reservedFor[m] := age[p];
          found := true;
        endif;
      endif;
    endfor;
  endif;
end;

-- A waiter that hits, merges or finds its line's MSHR full does not take
-- its reservation, which passes to the next oldest waiter.
procedure PassOn(s: SlotId);
begin
  request[s].wait := NO_WAIT;
  undefine request[s].waitOn;
  for m: MshrId do
    if reserved[m] & RESERVATION_PASSES_ON = 1 then
      if reservedFor[m] = s then Reserve(m); endif;
    endif;
  endfor;
end;

-- wait queue

procedure Hold(s: SlotId; w: Wait);
begin
  request[s].state := HELD;
  request[s].wait := w;
  if w != WAIT_MSHR then undefine request[s].waitOn; endif;
  waitq[held] := s;
  held := held + 1;
end;

procedure PopHead();
begin
  for i: Position do
    if i + 1 < held then waitq[i] := waitq[i + 1]; endif;
  endfor;
  held := held - 1;
  undefine waitq[held];
end;

function QueueWaitsForAny(): boolean;
begin
  return exists p: Position do
    p < held & request[waitq[p]].wait = WAIT_ANY
  endexists;
end;

function HeadBlocked(): boolean;
var s: SlotId;
begin
  if held = 0 then return false; endif;
  s := waitq[0];
  if request[s].wait != WAIT_MSHR then return false; endif;
  return Active(request[s].waitOn) & mshr[request[s].waitOn].line = request[s].line &
         Full(request[s].waitOn);
end;

-- write-back buffer

function WalkerWants(): boolean;
begin
  return phase = P_WALK & way.valid & way.dirty;
end;

-- Entries for anyone but the walker. While the walker waits, a power-fail
-- flush leaves it every freed entry and a software one every second.
function OthersMayTake(n: 1..2): boolean;
begin
  if WB_ENTRIES - wbCount < n then return false; endif;
  if WALKER_CLAIMS_ENTRIES = 1 & WalkerWants() then
    if op = OP_POWER_FAIL | walkerTurn then return false; endif;
  endif;
  return true;
end;

procedure WbPush(l: Line; d: Words; written: Mask; byWalker: boolean);
begin
  assert wbCount < WB_ENTRIES "write-back buffer overflow";
  if WALKER_CLAIMS_ENTRIES = 1 & phase = P_WALK then
    if byWalker then
      walkerTurn := false;
    elsif WalkerWants() then
      walkerTurn := true;
    endif;
  endif;
  wb[wbCount].line := l;
  wb[wbCount].data := d;
  wb[wbCount].written := written;
  wb[wbCount].copying := false;
  wb[wbCount].sent := false;
  wbCount := wbCount + 1;
end;

procedure WbRemove(p: WbPos);
begin
  for i: WbPos do
    if i >= p & i + 1 < wbCount then wb[i] := wb[i + 1]; endif;
  endfor;
  wbCount := wbCount - 1;
  undefine wb[wbCount];
  for m: MshrId do
    if mshr[m].state = M_COPY then
      if mshr[m].source > p then mshr[m].source := mshr[m].source - 1; endif;
    endif;
  endfor;
end;

function InWriteBack(l: Line): boolean;
begin
  return exists i: WbPos do i < wbCount & wb[i].line = l endexists;
end;

-- youngest matching entry, or the oldest with that rule off
function MatchEntry(l: Line): WbPos;
var found: boolean;
    r: WbPos;
begin
  found := false;
  for i: WbPos do
    if i < wbCount then
      if wb[i].line = l & (COPY_YOUNGEST = 1 | !found) then
        r := i;
        found := true;
      endif;
    endif;
  endfor;
  return r;
end;

function InTracker(l: Line): boolean;
begin
  return exists i: TrackPos do i < trackCount & track[i].line = l endexists;
end;

function FillMayIssue(l: Line): boolean;
begin
  if COPY_FULL_ONLY = 1 & InWriteBack(l) then return false; endif;
  if TRACKER_HOLDS_FILL = 1 & InTracker(l) then return false; endif;
  return true;
end;

-- requester side

procedure Respond(s: SlotId; d: Words; failed: boolean);
begin
  if request[s].state != WAITING | request[s].kind != READ then
    error "read data for a request not waiting";
  endif;
  if !failed then
    for w: Word do
      if request[s].overtaken[w] then
        assert !d[w] "read returned a write ordered after it";
      else
        assert d[w] "read did not return the last write";
      endif;
    endfor;
  endif;
  AgeRemove(s);
  undefine request[s];
  request[s].state := IDLE;

  -- the first beat releases a read parked behind this one
  for r: SlotId do
    if request[r].state = PARKED then
      if request[r].parkedOn = s then
        undefine request[r].parkedOn;
        request[r].state := QUEUED;
        queue[queued] := r;
        queued := queued + 1;
      endif;
    endif;
  endfor;
end;

-- Every write is taken to carry a value never seen before, so a new write
-- leaves every other copy of its words stale.
procedure Overwrite(l: Line; w: Word);
begin
  memory[l][w] := false;
  if way.valid then
    if way.line = l then way.data[w] := false; endif;
  endif;
  for m: MshrId do
    if Active(m) then
      if mshr[m].line = l then
        mshr[m].data[w] := false;
        if fill[m].valid then fill[m].data[w] := false; endif;
      endif;
    endif;
  endfor;
  for i: WbPos do
    if i < wbCount then
      if wb[i].line = l then wb[i].data[w] := false; endif;
    endif;
  endfor;
  for i: TrackPos do
    if i < trackCount then
      if track[i].line = l then track[i].data[w] := false; endif;
    endif;
  endfor;
  for r: SlotId do
    if request[r].state = WAITING then
      if request[r].line = l then request[r].overtaken[w] := true; endif;
    endif;
  endfor;
end;

-- slice order: a read is placed, a write makes its words the newest
procedure Serialize(s: SlotId);
begin
  if request[s].kind = READ then
    for r: SlotId do
      if r != s & (request[r].state = PARKED | request[r].state = QUEUED |
                   request[r].state = HELD) then
        if request[r].kind = READ & request[r].id = request[s].id &
           request[r].line = request[s].line then
          assert !Older(r, s) "read placed before an older read of its ID and line";
        endif;
      endif;
    endfor;
    request[s].overtaken := NoWords();
    request[s].state := WAITING;
  else
    for w: Word do
      if request[s].mask[w] then Overwrite(request[s].line, w); endif;
    endfor;
  endif;
  quiet := false;
end;

procedure Retire(s: SlotId);
begin
  AgeRemove(s);
  undefine request[s];
  request[s].state := IDLE;
end;

procedure MergeWrite(s: SlotId; var d: Words);
begin
  for w: Word do
    if request[s].mask[w] then d[w] := true; endif;
  endfor;
end;

function MemoryCurrent(): boolean;
begin
  return forall l: Line do forall w: Word do memory[l][w] endforall endforall;
end;

procedure Dequeue(p: Position);
begin
  for i: Position do
    if i >= p & i + 1 < queued then queue[i] := queue[i + 1]; endif;
  endfor;
  queued := queued - 1;
  undefine queue[queued];
end;

function OlderSameLine(p: Position): boolean;
begin
  return exists q: Position do
    q < p & request[queue[q]].line = request[queue[p]].line
  endexists;
end;

procedure Issue(s: SlotId; k: Kind; i: ReadId; l: Line; m: Mask);
var parked: boolean;
begin
  request[s].kind := k;
  request[s].id := i;
  request[s].line := l;
  request[s].mask := m;
  request[s].wait := NO_WAIT;

  -- The port parks a read behind the youngest outstanding read of its ID
  -- and line.
  parked := false;
  if k = READ & PARK_SAME_ID = 1 then
    for p: Position do
      if p < live then
        if request[age[p]].kind = READ & request[age[p]].id = i &
           request[age[p]].line = l then
          parked := true;
          request[s].parkedOn := age[p];
        endif;
      endif;
    endfor;
  endif;

  age[live] := s;
  live := live + 1;
  if parked then
    request[s].state := PARKED;
  else
    request[s].state := QUEUED;
    queue[queued] := s;
    queued := queued + 1;
  endif;
end;

-- traffic stops once a power-fail flush is done
function Powered(): boolean;
begin
  return !powerFailed | phase != P_IDLE;
end;

function HoldWrites(): boolean;
begin
  return FLUSH_HOLDS_WRITES = 1 & phase = P_HOLD;
end;

function Drained(): boolean;
begin
  return queued = 0 & held = 0 & phase = P_IDLE & wbCount = 0 & trackCount = 0 &
         (forall s: SlotId do request[s].state = IDLE endforall) &
         (forall m: MshrId do mshr[m].state = M_FREE endforall);
end;

-- reset

startstate "reset"
begin
  for s: SlotId do
    undefine request[s];
    request[s].state := IDLE;
  endfor;
  undefine queue;
  queued := 0;
  undefine waitq;
  held := 0;
  undefine age;
  live := 0;
  undefine way;
  way.valid := false;
  for m: MshrId do
    undefine mshr[m];
    mshr[m].state := M_FREE;
    undefine fill[m];
    fill[m].valid := false;
    reserved[m] := false;
    undefine reservedFor[m];
  endfor;
  undefine wb;
  wbCount := 0;
  undefine track;
  trackCount := 0;
  for l: Line do
    for w: Word do
      memory[l][w] := true;
    endfor;
  endfor;
  op := OP_NONE;
  phase := P_IDLE;
  powerFailed := false;
  quiet := false;
  walkerTurn := false;
  waitWrites := 0;
end;

-- requester

ruleset s: SlotId; l: Line do
  ruleset i: ReadId do
    rule "issue read"
      request[s].state = IDLE & Powered()
    ==>
    begin
      Issue(s, READ, i, l, AllWords());
    end;
  end;

  rule "issue full-line write"
    request[s].state = IDLE & Powered()
  ==>
  begin
    Issue(s, WRITE, 0, l, AllWords());
  end;

  rule "issue partial write"
    request[s].state = IDLE & Powered()
  ==>
  var m: Mask;
  begin
    m := NoWords();
    m[PARTIAL_WORD] := true;
    Issue(s, WRITE, 0, l, m);
  end;
end;

-- slice lookup, the point of serialization

procedure Allocate(s: SlotId; m: MshrId);
var l: Line;
    e: WbPos;
begin
  l := request[s].line;
  assert !fill[m].valid "MSHR reused while its fill is in flight";
  reserved[m] := false;
  undefine reservedFor[m];
  undefine mshr[m];
  mshr[m].line := l;
  mshr[m].arSent := false;
  mshr[m].failed := false;
  mshr[m].written := NoWords();
  mshr[m].merged := 0;
  mshr[m].mark := NO_MARK;
  for r: SlotId do mshr[m].readers[r] := false; endfor;

  if request[s].kind = WRITE & FullMask(request[s].mask) then
    mshr[m].state := M_READY;
  elsif InWriteBack(l) then
    e := MatchEntry(l);
    if FullMask(wb[e].written) | COPY_FULL_ONLY = 0 then
      mshr[m].state := M_COPY;
      mshr[m].source := e;
      wb[e].copying := true;
    else
      mshr[m].state := M_FILL;
    endif;
  else
    mshr[m].state := M_FILL;
  endif;

  Serialize(s);
  if request[s].kind = READ then
    mshr[m].readers[s] := true;
  else
    MergeWrite(s, mshr[m].data);
    mshr[m].written := request[s].mask;
    Retire(s);
  endif;
end;

-- A reservation is taken in preference to any other free MSHR.
function PickFree(s: SlotId): MshrId;
var r: MshrId;
    found: boolean;
begin
  found := false;
  for m: MshrId do
    if !found & FreeFor(m, s) then
      r := m;
      found := true;
    endif;
  endfor;
  for m: MshrId do
    if reserved[m] then
      if reservedFor[m] = s then r := m; endif;
    endif;
  endfor;
  return r;
end;

procedure Lookup(s: SlotId; head: boolean; var result: Outcome);
var l: Line;
    kind: Kind;
    holder: boolean;
begin
  l := request[s].line;
  kind := request[s].kind;
  holder := Holds(s);
  result := STAYS;

  if kind = WRITE & HoldWrites() then
    -- held until flush_done

  elsif way.valid & way.line = l then
    if kind = READ then
      PassOn(s);
      Serialize(s);
      Respond(s, way.data, false);
      result := ACCEPTED;
    elsif way.dirty then
      PassOn(s);
      Serialize(s);
      MergeWrite(s, way.data);
      Retire(s);
      result := ACCEPTED;
    elsif WriteThrough() | DirtyCount() >= DIRTY_CAP then
      if OthersMayTake(1) then
        PassOn(s);
        Serialize(s);
        MergeWrite(s, way.data);
        WbPush(l, way.data, AllWords(), false);
        Retire(s);
        result := ACCEPTED;
      endif;
    else
      PassOn(s);
      Serialize(s);
      MergeWrite(s, way.data);
      way.dirty := true;
      Retire(s);
      result := ACCEPTED;
    endif;

  elsif MatchesMshr(l) then
    for m: MshrId do
      if Active(m) & mshr[m].line = l then
        if kind = READ then
          if Full(m) then
            PassOn(s);
            request[s].wait := WAIT_MSHR;
            request[s].waitOn := m;
            result := TO_QUEUE;
          else
            PassOn(s);
            mshr[m].readers[s] := true;
            CountMerge(m);
            Serialize(s);
            result := ACCEPTED;
          endif;
        elsif !Full(m) & (READS_BLOCK_WRITES = 0 | !HasReaders(m)) then
          PassOn(s);
          Serialize(s);
          MergeWrite(s, mshr[m].data);
          for w: Word do
            if request[s].mask[w] then mshr[m].written[w] := true; endif;
          endfor;
          CountMerge(m);
          if FULL_WRITE_WAITS_FILL = 0 & FullMask(mshr[m].written) then
            mshr[m].state := M_READY;
          endif;
          Retire(s);
          result := ACCEPTED;
        else
          -- stays, and looks up again until that MSHR lets it in
          PassOn(s);
        endif;
      endif;
    endfor;

  elsif kind = READ & !head & QUEUE_KEEPS_ORDER = 1 & held > 0 then
    request[s].wait := WAIT_ANY;
    undefine request[s].waitOn;
    result := TO_QUEUE;

  elsif kind = READ & head & HEAD_EXEMPT = 0 then
    -- the head treated as a new read behind a busy queue
    assert !holder "a waiter with a reservation missed and did not take it";
    request[s].wait := WAIT_ANY;
    undefine request[s].waitOn;
    result := BACK_OF_QUEUE;

  elsif AnyFreeFor(s) then
    if kind = READ & !head then
      assert !QueueWaitsForAny() "a read took an MSHR ahead of a read in the wait queue";
    endif;
    Allocate(s, PickFree(s));
    result := ACCEPTED;

  else
    assert !holder "a waiter with a reservation missed and did not take it";
    request[s].wait := WAIT_ANY;
    undefine request[s].waitOn;
    if kind = READ then result := TO_QUEUE; endif;
  endif;
end;

-- A request that waits for any MSHR looks up again once one is free for
-- it, reserved for it or free of reservations. A read that entered the
-- queue behind others while MSHRs were free gets no reservation, because
-- nothing frees after it, so the head must see free MSHRs as well.
function MayLookUp(s: SlotId): boolean;
var m: MshrId;
begin
  switch request[s].wait
  case WAIT_ANY:
    if HEAD_SEES_FREE = 0 & RESERVE_FREED_MSHR = 1 then return Holds(s); endif;
    return AnyFreeFor(s);
  case WAIT_MSHR:
    m := request[s].waitOn;
    if !Active(m) then return true; endif;
    if mshr[m].line != request[s].line then return true; endif;
    if Full(m) then return false; endif;
    return request[s].kind = READ | READS_BLOCK_WRITES = 0 | !HasReaders(m);
  else
    return true;
  endswitch;
end;

ruleset p: Position do
  rule "lookup"
    p < queued & !OlderSameLine(p)
  ==>
  var s: SlotId;
      result: Outcome;
  begin
    s := queue[p];
    if MayLookUp(s) then
      Lookup(s, false, result);
      if result = ACCEPTED then
        Dequeue(p);
      elsif result = TO_QUEUE then
        Dequeue(p);
        Hold(s, request[s].wait);
      endif;
    endif;
  end;
end;

rule "wait queue head looks up"
  held > 0 & MayLookUp(waitq[0])
==>
var s: SlotId;
    result: Outcome;
begin
  s := waitq[0];
  Lookup(s, true, result);
  if result = ACCEPTED then
    PopHead();
  elsif result = BACK_OF_QUEUE then
    PopHead();
    Hold(s, WAIT_ANY);
  endif;
end;

-- A head whose line's MSHR is full goes behind the other waiting reads.
rule "blocked head goes to the tail"
  HEAD_ROTATES = 1 & held > 1 & HeadBlocked()
==>
var s: SlotId;
begin
  s := waitq[0];
  PopHead();
  Hold(s, WAIT_MSHR);
end;

-- the other bank of the slice takes and frees MSHRs
function OtherCount(): 0..MSHRS;
var n: 0..MSHRS;
begin
  n := 0;
  for m: MshrId do
    if mshr[m].state = M_OTHER then n := n + 1; endif;
  endfor;
  return n;
end;

ruleset m: MshrId do
  rule "other bank takes an MSHR"
    mshr[m].state = M_FREE & !reserved[m] & OtherCount() < OTHER_BANK
  ==>
  begin
    mshr[m].state := M_OTHER;
  end;

  rule "other bank frees an MSHR"
    mshr[m].state = M_OTHER
  ==>
  begin
    mshr[m].state := M_FREE;
    Reserve(m);
  end;
end;

-- fills

ruleset m: MshrId do
  -- memory reads the line when it takes the AR
  ruleset bad: boolean do
    rule "fill AR"
      mshr[m].state = M_FILL & !mshr[m].arSent & FillMayIssue(mshr[m].line) &
      (!bad | FILL_ERRORS = 1)
    ==>
    begin
      assert !fill[m].valid "ARID reused while its beats are in flight";
      fill[m].valid := true;
      fill[m].failed := bad;
      for w: Word do
        -- a failed beat carries wrong data
        fill[m].data[w] := !bad & memory[mshr[m].line][w];
      endfor;
      mshr[m].arSent := true;
    end;
  end;

  rule "fill beats"
    fill[m].valid
  ==>
  begin
    if mshr[m].state != M_FILL then
      error "fill beats for an MSHR not filling";
    endif;
    if !mshr[m].arSent then
      error "fill beats not requested";
    endif;
    for w: Word do
      if !mshr[m].written[w] then mshr[m].data[w] := fill[m].data[w]; endif;
    endfor;
    mshr[m].failed := fill[m].failed;
    mshr[m].state := M_READY;
    undefine fill[m];
    fill[m].valid := false;
  end;

  rule "copy from write-back entry"
    mshr[m].state = M_COPY
  ==>
  var e: WbPos;
  begin
    e := mshr[m].source;
    if e >= wbCount then
      error "copy source freed before the copy";
    endif;
    if wb[e].line != mshr[m].line then
      error "copy source reused for another line";
    endif;
    for w: Word do
      if !mshr[m].written[w] then mshr[m].data[w] := wb[e].data[w]; endif;
    endfor;
    mshr[m].state := M_READY;
    undefine mshr[m].source;
    wb[e].copying := false;
    if wb[e].sent then WbRemove(e); endif;
  end;

  rule "fill pass"
    mshr[m].state = M_READY
  ==>
  var l: Line;
      written: boolean;
      victim: boolean;
      through: boolean;
      need: 0..2;
      go: boolean;
  begin
    l := mshr[m].line;
    written := AnyMask(mshr[m].written);
    go := false;

    if mshr[m].failed then
      -- SLVERR to the reads, written bytes go out with their mask
      if !written | OthersMayTake(1) then
        for s: SlotId do
          if mshr[m].readers[s] then Respond(s, mshr[m].data, true); endif;
        endfor;
        if written then WbPush(l, mshr[m].data, mshr[m].written, false); endif;
        go := true;
      endif;

    elsif mshr[m].mark = MARK_INV then
      if !written | OthersMayTake(1) then
        for s: SlotId do
          if mshr[m].readers[s] then Respond(s, mshr[m].data, false); endif;
        endfor;
        if written then WbPush(l, mshr[m].data, AllWords(), false); endif;
        go := true;
      endif;

    else
      assert !(way.valid & way.line = l) "line cached twice";
      victim := way.valid & way.dirty;
      through := written &
                 (WriteThrough() | mshr[m].mark = MARK_CLEAN | DirtyCount() >= DIRTY_CAP);
      need := 0;
      if victim then need := need + 1; endif;
      if through then need := need + 1; endif;
      if need = 0 | OthersMayTake(need) then
        if victim then WbPush(way.line, way.data, AllWords(), false); endif;
        way.valid := true;
        way.line := l;
        way.dirty := written & !through;
        way.data := mshr[m].data;
        if through then WbPush(l, mshr[m].data, AllWords(), false); endif;
        for s: SlotId do
          if mshr[m].readers[s] then Respond(s, mshr[m].data, false); endif;
        endfor;
        go := true;
      endif;
    endif;

    if go then
      undefine mshr[m];
      mshr[m].state := M_FREE;
      Reserve(m);
    endif;
  end;
end;

-- write-back path

rule "send write-back"
  trackCount < TRACKER_ENTRIES &
  exists i: WbPos do i < wbCount & !wb[i].sent endexists
==>
var e: WbPos;
    found: boolean;
begin
  found := false;
  for i: WbPos do
    if !found & i < wbCount then
      if !wb[i].sent then
        e := i;
        found := true;
      endif;
    endif;
  endfor;
  track[trackCount].line := wb[e].line;
  track[trackCount].data := wb[e].data;
  track[trackCount].written := wb[e].written;
  trackCount := trackCount + 1;
  wb[e].sent := true;
  if !wb[e].copying | COPY_PENDING_BIT = 0 then WbRemove(e); endif;
end;

-- memory takes the oldest write and answers B
rule "memory writes"
  trackCount > 0
==>
begin
  for w: Word do
    if track[0].written[w] then memory[track[0].line][w] := track[0].data[w]; endif;
  endfor;
  for i: TrackPos do
    if i + 1 < trackCount then track[i] := track[i + 1]; endif;
  endfor;
  trackCount := trackCount - 1;
  undefine track[trackCount];
  if waitWrites > 0 then waitWrites := waitWrites - 1; endif;
end;

-- maintenance

ruleset k: OpKind do
  rule "operation starts"
    MAINTENANCE = 1 & k != OP_NONE & phase = P_IDLE & !powerFailed
  ==>
  begin
    op := k;
    phase := P_WALK;
    quiet := true;
    walkerTurn := false;
    if k = OP_POWER_FAIL then powerFailed := true; endif;
    for m: MshrId do
      if Active(m) then
        if k = OP_CLEAN_INV & INV_MARKS_ALL = 1 then
          mshr[m].mark := MARK_INV;
        elsif AnyMask(mshr[m].written) then
          mshr[m].mark := MARK_CLEAN;
        endif;
      endif;
    endfor;
  end;
end;

rule "walker visits the set"
  phase = P_WALK
==>
var go: boolean;
begin
  go := true;
  if way.valid & way.dirty then
    if wbCount < WB_ENTRIES then
      WbPush(way.line, way.data, AllWords(), true);
      way.dirty := false;
    else
      go := false;
    endif;
  endif;
  if go then
    if op = OP_CLEAN_INV & way.valid then
      undefine way;
      way.valid := false;
    endif;
    if op != OP_CLEAN_INV & FLUSH_HOLDS_WRITES = 1 then
      phase := P_HOLD;
    else
      phase := P_RETIRE;
    endif;
  endif;
end;

-- the B of the last write-back queued by now ends the wait
rule "marked MSHRs retired"
  phase = P_RETIRE &
  forall m: MshrId do !Active(m) | mshr[m].mark = NO_MARK endforall
==>
begin
  waitWrites := trackCount;
  for i: WbPos do
    if i < wbCount then
      if !wb[i].sent then waitWrites := waitWrites + 1; endif;
    endif;
  endfor;
  phase := P_WAIT_B;
end;

rule "operation done"
  (phase = P_WAIT_B & waitWrites = 0) |
  (phase = P_HOLD & wbCount = 0 & trackCount = 0 &
   forall m: MshrId do !Active(m) | !AnyMask(mshr[m].written) endforall)
==>
begin
  if op = OP_CLEAN_INV then
    if quiet then
      assert !way.valid "line left valid after CLEAN_INV";
      assert MemoryCurrent() "memory differs after CLEAN_INV";
    endif;
  else
    assert MemoryCurrent() "memory differs from the flat model at flush_done";
    assert !(way.valid & way.dirty) "dirty line left at flush_done";
  endif;
  op := OP_NONE;
  phase := P_IDLE;
  quiet := false;
  walkerTurn := false;
end;

-- After the flush the supply goes. Reset invalidates the cache and memory
-- keeps what the flush left.
rule "power returns"
  powerFailed & Drained()
==>
begin
  undefine way;
  way.valid := false;
  powerFailed := false;
  op := OP_NONE;
end;

-- properties

invariant "dirty count within the cap"
  DirtyCount() <= DIRTY_CAP;

invariant "one MSHR per line"
  forall a: MshrId do forall b: MshrId do
    a = b | !Active(a) | !Active(b) | mshr[a].line != mshr[b].line
  endforall endforall;

invariant "line never both cached and in an MSHR"
  forall m: MshrId do
    !Active(m) | !way.valid | way.line != mshr[m].line
  endforall;

invariant "wait queue matches held reads"
  forall s: SlotId do
    (request[s].state = HELD) =
      (exists p: Position do p < held & waitq[p] = s endexists)
  endforall &
  forall p: Position do forall q: Position do
    p = q | p >= held | q >= held | waitq[p] != waitq[q]
  endforall endforall;

invariant "every live request has one age"
  forall s: SlotId do
    (request[s].state != IDLE) =
      (exists p: Position do p < live & age[p] = s endexists)
  endforall &
  forall p: Position do forall q: Position do
    p = q | p >= live | q >= live | age[p] != age[q]
  endforall endforall;

invariant "a placed read belongs to exactly one MSHR"
  forall s: SlotId do
    request[s].state != WAITING |
    (exists m: MshrId do Active(m) & mshr[m].readers[s] endexists &
     forall a: MshrId do forall b: MshrId do
       a = b | !Active(a) | !Active(b) | !mshr[a].readers[s] | !mshr[b].readers[s]
     endforall endforall)
  endforall;

invariant "a reservation is held by a waiting request"
  forall m: MshrId do
    !reserved[m] |
    (mshr[m].state = M_FREE & request[reservedFor[m]].wait = WAIT_ANY &
     (request[reservedFor[m]].state = QUEUED | request[reservedFor[m]].state = HELD))
  endforall;

invariant "one reservation per waiter"
  forall a: MshrId do forall b: MshrId do
    a = b | !reserved[a] | !reserved[b] | reservedFor[a] != reservedFor[b]
  endforall endforall;

invariant "request buffer matches requests"
  forall s: SlotId do
    (request[s].state = QUEUED) =
      (exists p: Position do p < queued & queue[p] = s endexists)
  endforall;

-- Every state can drain. This is costly to prove, so the run checks it on
-- a smaller configuration.
liveness "everything drains"
  CHECK_DRAIN = 0 | Drained();

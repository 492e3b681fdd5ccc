-- Hydroid slice bank pipeline, cycle by cycle

const
  PORTS: 2;
  ENTRIES: 2;
  SETS: 2;
  LINES: 3;
  WORDS: 1;
  MSHRS: 2;
  WB_ENTRIES: 2;
  TRACKER_ENTRIES: 1;
  DIRTY_CAP: 1;
  WRITE_PORT: 1;
  WRITE_PORT_READS: 1;
  -- 2 puts the two sets in different sub-banks, 1 in the same one
  SUB_BANKS: 2;
  BURST: 3;
  QUEUE: 3;
  MERGES: 0;
  CHECK_DRAIN: 0;

  -- design rules, 1 as specified
  WALKER_WAITS_FOR_PIPE: 1;
  FLUSH_HOLDS_WRITES: 1;
  WALKER_CLAIMS_ENTRIES: 1;
  COUNT_AT_DECISION: 1;
  FILLS_NOT_HELD: 1;
  RESERVE_AT_ISSUE: 1;
  TRACKER_HOLDS_FILL: 1;
  SET_BUSY: 1;
  QUEUE_KEEPS_ORDER: 1;
  HEAD_EXEMPT: 1;
  HEAD_ROTATES: 1;
  RESERVE_FREED_MSHR: 1;
  RESERVATION_PASSES_ON: 1;
  HEAD_SEES_FREE: 1;
  PARK_SAME_ID: 1;
  SAME_LINE_ACROSS_KINDS: 1;
  RESERVE_TWO_ACCESSES: 1;

type
  Line: 0..LINES-1;
  Set: 0..SETS-1;
  SetRef: 0..SETS;
  Word: 0..WORDS-1;
  Port: 0..PORTS-1;
  SubBank: 0..SUB_BANKS-1;
  Slot: scalarset(ENTRIES);
  MshrId: scalarset(MSHRS);
  WbPos: 0..WB_ENTRIES-1;
  TrackPos: 0..TRACKER_ENTRIES-1;
  Stage: 1..4;
  QPos: 0..QUEUE-1;
  Older: 0..ENTRIES+QUEUE;
  Need: 0..2;
  -- true where the word holds the last write in slice order
  Words: array [Word] of boolean;
  Mask: array [Word] of boolean;

  Kind: enum { READ, WRITE };
  Wait: enum { NO_WAIT, WAIT_MSHR, WAIT_ANY };
  Entry: record
    valid: boolean;
    young: boolean;
    kind: Kind;
    partial: boolean;
    line: Line;
    mask: Mask;
    issued: boolean;
    wait: Wait;
    waitOn: MshrId;
    woken: boolean;
    parked: boolean;
    older: Older;
  end;

  -- a read in the bank's wait queue
  Held: record
    port: Port;
    line: Line;
    wait: Wait;
    waitOn: MshrId;
    older: Older;
    issued: boolean;
  end;

  Holder: enum { NOBODY, HEAD, WRITER };
  Reservation: record
    holder: Holder;
    slot: Slot;
  end;

  MshrState: enum { M_FREE, M_FILL, M_COPY, M_READY, M_PASS, M_INSTALLED };
  Mshr: record
    state: MshrState;
    line: Line;
    arSent: boolean;
    source: WbPos;
    written: Mask;
    data: Words;
    readers: 0..PORTS*ENTRIES+QUEUE;
    idReaders: 0..PORTS*ENTRIES+QUEUE;
    merged: 0..MERGES;
  end;

  Fill: record
    valid: boolean;
    data: Words;
  end;

  WbEntry: record
    line: Line;
    data: Words;
    copying: boolean;
    sent: boolean;
  end;

  Track: record
    line: Line;
    data: Words;
  end;

  Way: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    data: Words;
  end;

  OpType: enum { O_NONE, O_REQ, O_FILL, O_WALK };
  StateWrite: enum { NO_STATE, MAKE_DIRTY, MAKE_CLEAN, INSTALL };
  Op: record
    op: OpType;
    set: Set;
    last: Stage;
    need: Need;
    port: Port;
    slot: Slot;
    head: boolean;
    woken: boolean;
    line: Line;
    mshr: MshrId;
    state: StateWrite;
    dirty: boolean;
    dataAt: 0..3;
    useS2: boolean;
    useS3: boolean;
    mask: Mask;
    count: -1..1;
    check: boolean;
  end;

  Phase: enum { P_IDLE, P_START, P_WALK, P_HOLD };

var
  rb: array [Port] of array [Slot] of Entry;
  pipe: array [Stage] of Op;
  waitq: array [QPos] of Held;
  held: 0..QUEUE;
  resv: array [MshrId] of Reservation;
  -- cycles a blocked head has held reads behind it
  stuck: 0..3;
  pick: boolean;
  queueWritten: boolean;

  way: array [Set] of Way;
  dirtyCount: 0..SETS;
  mshr: array [MshrId] of Mshr;
  fill: array [MshrId] of Fill;

  -- write-back buffer and write tracker, oldest first
  wb: array [WbPos] of WbEntry;
  wbCount: 0..WB_ENTRIES;
  track: array [TrackPos] of Track;
  trackCount: 0..TRACKER_ENTRIES;

  memory: array [Line] of Words;

  phase: Phase;
  powerFail: boolean;
  startWait: 0..2;
  walkFrom: SetRef;
  walkerTurn: boolean;
  arrivals: 0..BURST;

-- helpers

function SetOf(l: Line): Set;
begin
  if l = LINES - 1 then return 1; endif;
  return 0;
end;

function SubBankOf(s: Set): SubBank;
begin
  if SUB_BANKS = 1 then return 0; endif;
  return s;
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

function AnyMask(m: Mask): boolean;
begin
  return exists w: Word do m[w] endexists;
end;

function FullMask(m: Mask): boolean;
begin
  return forall w: Word do m[w] endforall;
end;

function Current(d: Words): boolean;
begin
  return forall w: Word do d[w] endforall;
end;

function DirtyWays(): 0..SETS;
var n: 0..SETS;
begin
  n := 0;
  for s: Set do
    if way[s].valid then
      if way[s].dirty then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function WriteThrough(): boolean;
begin
  return powerFail | phase != P_IDLE;
end;

function Active(m: MshrId): boolean;
begin
  return mshr[m].state != M_FREE;
end;

-- an MSHR stops matching once its tag is written
function Matching(m: MshrId; l: Line): boolean;
begin
  return Active(m) & mshr[m].state != M_INSTALLED & mshr[m].line = l;
end;

function Busy(s: Set): boolean;
begin
  return SET_BUSY = 1 & exists k: Stage do
    pipe[k].op != O_NONE & pipe[k].set = s & pipe[k].last >= k
  endexists;
end;

function Full(m: MshrId): boolean;
begin
  return mshr[m].merged = MERGES;
end;

-- wait queue

function HeadBlocked(): boolean;
begin
  if held = 0 then return false; endif;
  if waitq[0].wait != WAIT_MSHR then return false; endif;
  return Matching(waitq[0].waitOn, waitq[0].line) & Full(waitq[0].waitOn);
end;

-- a read behind the head that is not itself blocked
function FollowerMayGo(): boolean;
begin
  return exists q: QPos do
    q > 0 & q < held &
    !(waitq[q].wait = WAIT_MSHR & Matching(waitq[q].waitOn, waitq[q].line) &
      Full(waitq[q].waitOn))
  endexists;
end;

procedure Enqueue(p: Port; l: Line; w: Wait; older: Older);
begin
  assert held < QUEUE "wait queue overflow";
  waitq[held].port := p;
  waitq[held].line := l;
  waitq[held].wait := w;
  waitq[held].older := older;
  waitq[held].issued := false;
  held := held + 1;
  queueWritten := true;
end;

procedure PopHead();
begin
  for q: QPos do
    if q + 1 < held then waitq[q] := waitq[q + 1]; endif;
  endfor;
  held := held - 1;
  undefine waitq[held];
end;

-- MSHR reservations

function FreeForHead(m: MshrId): boolean;
begin
  if mshr[m].state != M_FREE then return false; endif;
  return resv[m].holder != WRITER;
end;

function FreeForWriter(m: MshrId; i: Slot): boolean;
begin
  if mshr[m].state != M_FREE then return false; endif;
  if resv[m].holder = NOBODY then return true; endif;
  return resv[m].holder = WRITER & resv[m].slot = i;
end;

function FreeForAnyone(m: MshrId): boolean;
begin
  return mshr[m].state = M_FREE & resv[m].holder = NOBODY;
end;

function HeadHolds(): boolean;
begin
  return exists m: MshrId do resv[m].holder = HEAD endexists;
end;

function WriterHolds(i: Slot): boolean;
begin
  return exists m: MshrId do resv[m].holder = WRITER & resv[m].slot = i endexists;
end;

-- A freed MSHR goes to one waiter, the queue head waiting for any MSHR or
-- the oldest write waiting for any. Their ages are not modelled, so pick
-- chooses when both wait.
procedure Reserve(m: MshrId);
var writer: boolean;
    w: Slot;
    head: boolean;
begin
  undefine resv[m];
  resv[m].holder := NOBODY;
  if RESERVE_FREED_MSHR = 0 | mshr[m].state != M_FREE then return; endif;
  head := held > 0 & !HeadHolds();
  if head then head := waitq[0].wait = WAIT_ANY; endif;
  writer := false;
  for i: Slot do
    if rb[WRITE_PORT][i].valid then
      if rb[WRITE_PORT][i].wait = WAIT_ANY & !WriterHolds(i) &
         (!writer | !rb[WRITE_PORT][i].young) then
        w := i;
        writer := true;
      endif;
    endif;
  endfor;
  if head & (pick | !writer) then
    resv[m].holder := HEAD;
  elsif writer then
    resv[m].holder := WRITER;
    resv[m].slot := w;
    rb[WRITE_PORT][w].wait := NO_WAIT;
    rb[WRITE_PORT][w].woken := true;
  endif;
end;

-- A waiter that hits, merges or finds its line's MSHR full leaves its
-- reservation to the next waiter.
procedure PassOnHead();
begin
  for m: MshrId do
    if resv[m].holder = HEAD then Reserve(m); endif;
  endfor;
end;

procedure PassOnWriter(i: Slot);
begin
  for m: MshrId do
    if resv[m].holder = WRITER then
      if resv[m].slot = i then Reserve(m); endif;
    endif;
  endfor;
end;

-- port side

-- Every read of port 0 has the same ID, so a read is parked while any
-- read of its line is outstanding. Reads of the write port each have an ID
-- of their own and are never parked.
function Outstanding(l: Line): boolean;
begin
  return (exists i: Slot do rb[0][i].valid & rb[0][i].line = l endexists) |
         (exists q: QPos do
            q < held & waitq[q].port = 0 & waitq[q].line = l endexists) |
         (exists m: MshrId do
            Active(m) & mshr[m].line = l & mshr[m].idReaders > 0 endexists) |
         (exists k: Stage do
            k <= 2 & pipe[k].op = O_REQ & pipe[k].check & pipe[k].port = 0 &
            pipe[k].line = l endexists);
end;

function OlderReads(l: Line): Older;
var n: Older;
begin
  n := 0;
  for i: Slot do
    if rb[0][i].valid then
      if rb[0][i].line = l then n := n + 1; endif;
    endif;
  endfor;
  for q: QPos do
    if q < held then
      if waitq[q].port = 0 & waitq[q].line = l then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- the first beat of a read releases the oldest read parked behind it
procedure Release(l: Line);
var found: boolean;
    r: Slot;
begin
  found := false;
  for i: Slot do
    if rb[0][i].valid then
      if rb[0][i].parked & rb[0][i].line = l then
        if !found | rb[0][i].older < rb[0][r].older then
          r := i;
          found := true;
        endif;
      endif;
    endif;
  endfor;
  if found then rb[0][r].parked := false; endif;
end;

-- a read takes its place in slice order
procedure PlaceRead(p: Port; l: Line; older: Older);
begin
  if p != 0 then return; endif;
  assert older = 0 "read placed before an older read of its ID and line";
  for i: Slot do
    if rb[0][i].valid then
      if rb[0][i].line = l & rb[0][i].older > 0 then
        rb[0][i].older := rb[0][i].older - 1;
      endif;
    endif;
  endfor;
  for q: QPos do
    if q < held then
      if waitq[q].port = 0 & waitq[q].line = l & waitq[q].older > 0 then
        waitq[q].older := waitq[q].older - 1;
      endif;
    endif;
  endfor;
end;

-- write-back buffer

function Reserved(): 0..2;
begin
  if pipe[1].op = O_NONE then return 0; endif;
  return pipe[1].need;
end;

function EntriesFree(): 0..WB_ENTRIES;
var n: 0..WB_ENTRIES+2;
begin
  n := WB_ENTRIES - wbCount;
  if RESERVE_AT_ISSUE = 1 then
    if n < Reserved() then return 0; endif;
    n := n - Reserved();
  endif;
  return n;
end;

procedure WbPush(l: Line; d: Words);
begin
  assert wbCount < WB_ENTRIES "write-back buffer overflow";
  wb[wbCount].line := l;
  wb[wbCount].data := d;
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

function YoungestEntry(l: Line): WbPos;
var r: WbPos;
begin
  for i: WbPos do
    if i < wbCount then
      if wb[i].line = l then r := i; endif;
    endif;
  endfor;
  return r;
end;

function InTracker(l: Line): boolean;
begin
  return exists i: TrackPos do i < trackCount & track[i].line = l endexists;
end;

-- data freshness

procedure Overwrite(l: Line; w: Word);
begin
  memory[l][w] := false;
  if way[SetOf(l)].valid then
    if way[SetOf(l)].line = l then way[SetOf(l)].data[w] := false; endif;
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
end;

procedure Serialize(l: Line; m: Mask);
begin
  for w: Word do
    if m[w] then Overwrite(l, w); endif;
  endfor;
end;

procedure Merge(var d: Words; m: Mask);
begin
  for w: Word do
    if m[w] then d[w] := true; endif;
  endfor;
end;

-- maintenance

function NextDirtySet(): SetRef;
begin
  for s: Set do
    if s >= walkFrom then
      if way[s].valid then
        if way[s].dirty then return s; endif;
      endif;
    endif;
  endfor;
  return SETS;
end;

function WalkerWants(): boolean;
begin
  return phase = P_WALK & startWait = 0 & NextDirtySet() != SETS;
end;

-- Entries for anyone but the walker. While the walker has a set to clean,
-- a power-fail flush leaves it every freed entry and a software one every
-- second.
function OthersMayTake(n: Need): boolean;
begin
  if n = 0 then return true; endif;
  if EntriesFree() < n then return false; endif;
  if WALKER_CLAIMS_ENTRIES = 1 & WalkerWants() then
    if powerFail | walkerTurn then return false; endif;
  endif;
  return true;
end;

function HoldWrites(): boolean;
begin
  return FLUSH_HOLDS_WRITES = 1 & phase = P_HOLD;
end;

function Powered(): boolean;
begin
  return !powerFail | phase != P_IDLE;
end;

-- issue

-- A request waits for an older one of its own kind, port and line. A read
-- also waits for an older write of its port to the line, while a write may
-- pass an older read.
function OlderSameLine(p: Port; i: Slot): boolean;
begin
  return exists j: Slot do
    j != i & rb[p][i].young & rb[p][j].valid & rb[p][j].line = rb[p][i].line &
    (rb[p][j].kind = rb[p][i].kind |
     (rb[p][i].kind = READ & SAME_LINE_ACROSS_KINDS = 1))
  endexists;
end;

function RequestNeed(p: Port; i: Slot): Need;
begin
  if rb[p][i].kind = WRITE then return 1; endif;
  return 0;
end;

-- One-port RAMs are reserved per sub-bank at issue, by operation type.
-- The tag RAM is read in S0 and written by a fill pass in S2. The data
-- array is used in S2, and a fill pass or a write that is not a full line
-- also writes it in S3. Until S1 an operation's useS2 and useS3 hold what it
-- reserved, and from S1 on what it does.
function RamsFree(s: Set; useS2: boolean): boolean;
begin
  if pipe[2].op = O_FILL & SubBankOf(pipe[2].set) = SubBankOf(s) then
    return false;
  endif;
  return !(useS2 & pipe[1].op != O_NONE & pipe[1].useS3 &
           SubBankOf(pipe[1].set) = SubBankOf(s));
end;

function FillNeed(m: MshrId): Need;
begin
  if AnyMask(mshr[m].written) then return 2; endif;
  return 1;
end;

function WaitedOnBy(l: Line): boolean;
begin
  return exists p: Port do exists i: Slot do
    rb[p][i].valid & rb[p][i].line = l & rb[p][i].wait != NO_WAIT
  endexists endexists;
end;

function FillMayIssue(m: MshrId): boolean;
begin
  return mshr[m].state = M_READY &
         RamsFree(SetOf(mshr[m].line), RESERVE_TWO_ACCESSES = 1) &
         !Busy(SetOf(mshr[m].line)) &
         OthersMayTake(FillNeed(m)) &
         (FILLS_NOT_HELD = 1 | !WaitedOnBy(mshr[m].line));
end;

-- fill passes go first
function FillWaits(): boolean;
begin
  return exists m: MshrId do FillMayIssue(m) endexists;
end;

function RequestMayIssue(p: Port; i: Slot): boolean;
begin
  return rb[p][i].valid & RamsFree(SetOf(rb[p][i].line), true) & !FillWaits() &
         !rb[p][i].issued & rb[p][i].wait = NO_WAIT & !rb[p][i].parked &
         !Busy(SetOf(rb[p][i].line)) & !OlderSameLine(p, i) &
         !(rb[p][i].kind = WRITE & HoldWrites()) &
         OthersMayTake(RequestNeed(p, i));
end;

function WalkerMayIssue(): boolean;
begin
  return WalkerWants() & RamsFree(NextDirtySet(), true) & !Busy(NextDirtySet()) &
         EntriesFree() >= 1;
end;

-- The head waiting for any MSHR looks up once one is free for it. A read
-- that entered the queue behind others while MSHRs were free gets no
-- reservation, so the head must see free MSHRs as well as reservations.
function HeadMayIssue(): boolean;
begin
  if held = 0 then return false; endif;
  if waitq[0].issued | Busy(SetOf(waitq[0].line)) | FillWaits() |
     !RamsFree(SetOf(waitq[0].line), true) then
    return false;
  endif;
  switch waitq[0].wait
  case WAIT_ANY:
    if HEAD_SEES_FREE = 0 & RESERVE_FREED_MSHR = 1 then return HeadHolds(); endif;
    return exists m: MshrId do FreeForHead(m) endexists;
  case WAIT_MSHR:
    return !HeadBlocked();
  else
    return true;
  endswitch;
end;

function AnyMayIssue(): boolean;
begin
  return WalkerMayIssue() | HeadMayIssue() |
         (exists m: MshrId do FillMayIssue(m) endexists) |
         (exists p: Port do exists i: Slot do RequestMayIssue(p, i) endexists endexists);
end;

procedure Wake(m: MshrId);
begin
  for p: Port do
    for i: Slot do
      if rb[p][i].valid then
        if rb[p][i].wait = WAIT_ANY & RESERVE_FREED_MSHR = 0 then
          rb[p][i].wait := NO_WAIT;
          rb[p][i].woken := true;
        endif;
        if rb[p][i].wait = WAIT_MSHR then
          if rb[p][i].waitOn = m then
            rb[p][i].wait := NO_WAIT;
            undefine rb[p][i].waitOn;
          endif;
        endif;
      endif;
    endfor;
  endfor;
end;

procedure Accept(p: Port; i: Slot);
begin
  for j: Slot do
    if j != i & rb[p][j].valid then rb[p][j].young := false; endif;
  endfor;
  undefine rb[p][i];
  rb[p][i].valid := false;
end;

procedure Stay(p: Port; i: Slot; w: Wait);
begin
  rb[p][i].issued := false;
  rb[p][i].wait := w;
  rb[p][i].woken := false;
end;

procedure CountDirty(var o: Op; delta: -1..1);
begin
  if COUNT_AT_DECISION = 1 then
    dirtyCount := dirtyCount + delta;
  else
    o.count := delta;
  endif;
end;

-- S1 resolves every operation once

procedure NewMshr(m: MshrId; l: Line; ready: boolean);
begin
  assert !fill[m].valid "MSHR reused while its fill is in flight";
  undefine resv[m];
  resv[m].holder := NOBODY;
  undefine mshr[m];
  mshr[m].line := l;
  mshr[m].arSent := false;
  mshr[m].readers := 0;
  mshr[m].idReaders := 0;
  mshr[m].merged := 0;
  mshr[m].written := NoWords();
  if ready then
    mshr[m].state := M_READY;
  elsif InWriteBack(l) then
    mshr[m].state := M_COPY;
    mshr[m].source := YoungestEntry(l);
    wb[mshr[m].source].copying := true;
  else
    mshr[m].state := M_FILL;
  endif;
end;

procedure DecideWrite(var o: Op);
var p: Port;
    i: Slot;
    l: Line;
    s: Set;
    done: boolean;
    holder: boolean;
    r: MshrId;
begin
  p := o.port;
  i := o.slot;
  l := rb[p][i].line;
  s := o.set;
  o.last := 1;
  holder := WriterHolds(i);

  if way[s].valid & way[s].line = l then
    Serialize(l, rb[p][i].mask);
    o.mask := rb[p][i].mask;
    o.useS2 := true;
    o.useS3 := rb[p][i].partial;
    if rb[p][i].partial then o.dataAt := 3; else o.dataAt := 2; endif;
    o.last := o.dataAt;
    if !way[s].dirty then
      if WriteThrough() | dirtyCount >= DIRTY_CAP then
        -- merged line written through, the way stays clean
        WbPush(l, way[s].data);
        Merge(wb[wbCount - 1].data, rb[p][i].mask);
      else
        o.state := MAKE_DIRTY;
        CountDirty(o, 1);
      endif;
    endif;
    Accept(p, i);
    PassOnWriter(i);
    return;
  endif;

  done := false;
  for m: MshrId do
    if !done & Matching(m, l) then
      done := true;
      if mshr[m].readers > 0 | Full(m) then
        Stay(p, i, WAIT_MSHR);
        rb[p][i].waitOn := m;
      else
        Serialize(l, rb[p][i].mask);
        Merge(mshr[m].data, rb[p][i].mask);
        for w: Word do
          if rb[p][i].mask[w] then mshr[m].written[w] := true; endif;
        endfor;
        mshr[m].merged := mshr[m].merged + 1;
        Accept(p, i);
      endif;
      PassOnWriter(i);
    endif;
  endfor;
  if done then return; endif;

  for m: MshrId do
    if FreeForWriter(m, i) & (!done | resv[m].holder = WRITER) then
      r := m;
      done := true;
    endif;
  endfor;
  if done then
    NewMshr(r, l, !rb[p][i].partial);
    Serialize(l, rb[p][i].mask);
    mshr[r].written := rb[p][i].mask;
    Merge(mshr[r].data, rb[p][i].mask);
    Accept(p, i);
    return;
  endif;

  assert !o.woken "a waiter woken for a freed MSHR found none";
  assert !holder "a waiter with a reservation missed and did not take it";
  Stay(p, i, WAIT_ANY);
end;

-- A read from a request buffer or the wait queue's head
procedure DecideRead(var o: Op);
var l: Line;
    s: Set;
    p: Port;
    older: Older;
    holder: boolean;
    done: boolean;
    r: MshrId;
begin
  s := o.set;
  p := o.port;
  o.last := 1;
  if o.head then
    l := waitq[0].line;
    older := waitq[0].older;
    holder := HeadHolds();
  else
    l := rb[o.port][o.slot].line;
    older := rb[o.port][o.slot].older;
    holder := false;
  endif;

  -- hit
  if way[s].valid & way[s].line = l then
    o.last := 2;
    o.check := true;
    o.useS2 := true;
    o.line := l;
    PlaceRead(p, l, older);
    if o.head then
      PopHead();
      PassOnHead();
    else
      Accept(o.port, o.slot);
    endif;
    return;
  endif;

  -- MSHR of the line: merge, or wait while it is full
  done := false;
  for m: MshrId do
    if !done & Matching(m, l) then
      done := true;
      r := m;
    endif;
  endfor;
  if done then
    if !Full(r) then
      mshr[r].readers := mshr[r].readers + 1;
      if p = 0 then mshr[r].idReaders := mshr[r].idReaders + 1; endif;
      mshr[r].merged := mshr[r].merged + 1;
      PlaceRead(p, l, older);
      if o.head then
        PopHead();
        PassOnHead();
      else
        Accept(o.port, o.slot);
      endif;
    elsif o.head then
      waitq[0].wait := WAIT_MSHR;
      waitq[0].waitOn := r;
      waitq[0].issued := false;
      PassOnHead();
    else
      Enqueue(p, l, WAIT_MSHR, older);
      waitq[held - 1].waitOn := r;
      Accept(o.port, o.slot);
    endif;
    return;
  endif;

  -- miss
  if !o.head & QUEUE_KEEPS_ORDER = 1 & held > 0 then
    Enqueue(p, l, WAIT_ANY, older);
    Accept(o.port, o.slot);
    return;
  endif;
  if o.head & HEAD_EXEMPT = 0 then
    -- the head taken for a new read behind a busy queue
    assert !holder "a waiter with a reservation missed and did not take it";
    PopHead();
    Enqueue(p, l, WAIT_ANY, older);
    return;
  endif;

  for m: MshrId do
    if o.head then
      if FreeForHead(m) & (!done | resv[m].holder = HEAD) then
        r := m;
        done := true;
      endif;
    elsif !done & FreeForAnyone(m) then
      r := m;
      done := true;
    endif;
  endfor;
  if done then
    if !o.head then
      assert held = 0 "a read took an MSHR ahead of a read in the wait queue";
    endif;
    NewMshr(r, l, false);
    mshr[r].readers := 1;
    if p = 0 then mshr[r].idReaders := 1; endif;
    PlaceRead(p, l, older);
    if o.head then PopHead(); else Accept(o.port, o.slot); endif;
    return;
  endif;

  assert !o.woken "a waiter woken for a freed MSHR found none";
  assert !holder "a waiter with a reservation missed and did not take it";
  if o.head then
    waitq[0].wait := WAIT_ANY;
    undefine waitq[0].waitOn;
    waitq[0].issued := false;
  else
    Enqueue(p, l, WAIT_ANY, older);
    Accept(o.port, o.slot);
  endif;
end;

procedure DecideFill(var o: Op);
var m: MshrId;
    s: Set;
    written: boolean;
    through: boolean;
begin
  m := o.mshr;
  s := o.set;
  written := AnyMask(mshr[m].written);
  if mshr[m].readers > 0 then
    assert Current(mshr[m].data) "merged read did not get the last write";
  endif;
  assert !(way[s].valid & way[s].line = mshr[m].line) "line cached twice";

  through := written & (WriteThrough() | dirtyCount >= DIRTY_CAP);
  if way[s].valid then
    if way[s].dirty then
      WbPush(way[s].line, way[s].data);
      CountDirty(o, -1);
      o.useS2 := true;
    endif;
  endif;
  o.useS3 := true;
  if through then WbPush(mshr[m].line, mshr[m].data); endif;
  o.dirty := written & !through;
  if o.dirty then
    if COUNT_AT_DECISION = 1 then
      dirtyCount := dirtyCount + 1;
    else
      o.count := o.count + 1;
    endif;
  endif;
  o.state := INSTALL;
  o.dataAt := 3;
  o.last := 3;
end;

procedure DecideWalk(var o: Op);
var s: Set;
begin
  s := o.set;
  o.last := 2;
  if way[s].valid then
    if way[s].dirty then
      WbPush(way[s].line, way[s].data);
      o.useS2 := true;
      o.state := MAKE_CLEAN;
      CountDirty(o, -1);
    endif;
  endif;
end;

-- S2 and S3 state, tag and data writes

procedure StateWrites(var o: Op);
var s: Set;
begin
  s := o.set;
  if o.check then
    assert way[s].valid & Current(way[s].data) "read hit did not get the last write";
    if o.port = 0 then Release(o.line); endif;
  endif;
  switch o.state
  case MAKE_DIRTY:
    way[s].dirty := true;
  case MAKE_CLEAN:
    way[s].dirty := false;
  case INSTALL:
    undefine way[s];
    way[s].valid := true;
    way[s].line := mshr[o.mshr].line;
    way[s].dirty := o.dirty;
    mshr[o.mshr].state := M_INSTALLED;
  else
  endswitch;
  if COUNT_AT_DECISION = 0 then
    dirtyCount := dirtyCount + o.count;
  endif;
end;

procedure DataWrites(var o: Op);
var s: Set;
begin
  s := o.set;
  if o.op = O_FILL then
    way[s].data := mshr[o.mshr].data;
  else
    Merge(way[s].data, o.mask);
  endif;
end;

-- S0 operation, built from the state before the clock

function Issued(t: OpType; s: Set; n: Need): Op;
var o: Op;
begin
  undefine o;
  o.op := t;
  o.set := s;
  o.need := n;
  o.last := 3;
  o.state := NO_STATE;
  o.dataAt := 0;
  o.useS2 := true;
  o.useS3 := false;
  o.count := 0;
  o.check := false;
  o.dirty := false;
  o.head := false;
  o.woken := false;
  return o;
end;

procedure IssueRequest(p: Port; i: Slot; var o: Op);
begin
  o := Issued(O_REQ, SetOf(rb[p][i].line), RequestNeed(p, i));
  o.port := p;
  o.slot := i;
  o.woken := rb[p][i].woken;
  o.useS3 := rb[p][i].partial & RESERVE_TWO_ACCESSES = 1;
  rb[p][i].issued := true;
  if WALKER_CLAIMS_ENTRIES = 1 & o.need > 0 & WalkerWants() then
    walkerTurn := true;
  endif;
end;

procedure IssueHead(var o: Op);
begin
  o := Issued(O_REQ, SetOf(waitq[0].line), 0);
  o.port := waitq[0].port;
  o.head := true;
  o.woken := RESERVE_FREED_MSHR = 1 & HeadHolds();
  waitq[0].issued := true;
end;

procedure IssueFill(m: MshrId; var o: Op);
begin
  o := Issued(O_FILL, SetOf(mshr[m].line), FillNeed(m));
  o.mshr := m;
  o.useS2 := RESERVE_TWO_ACCESSES = 1;
  o.useS3 := true;
  mshr[m].state := M_PASS;
  if WALKER_CLAIMS_ENTRIES = 1 & WalkerWants() then walkerTurn := true; endif;
end;

procedure IssueWalk(var o: Op);
begin
  o := Issued(O_WALK, NextDirtySet(), 1);
  walkFrom := o.set + 1;
  walkerTurn := false;
end;

procedure Trim(var o: Op; k: Stage);
begin
  undefine o.slot;
  o.head := false;
  o.woken := false;
  if !o.check | k > 2 then undefine o.port; endif;
  if k > 2 then
    undefine o.line;
    o.check := false;
    o.state := NO_STATE;
    o.dirty := false;
    o.count := 0;
    o.useS2 := false;
  endif;
  if k > 3 then
    undefine o.mask;
    o.dataAt := 0;
    o.useS3 := false;
  endif;
end;

-- one clock

procedure Cycle(issue: Op);
var o: Op;
    head: Held;
    found: boolean;
    e: WbPos;
    walkEnds: boolean;
    tags: 0..2;
    data: 0..2;
begin
  -- the walker's find-first sees the dirty bits as they were at the edge
  walkEnds := phase = P_WALK & NextDirtySet() = SETS;
  queueWritten := false;

  -- S1 decides
  o := pipe[1];
  if o.op != O_NONE then
    o.useS2 := false;
    o.useS3 := false;
  endif;
  switch o.op
  case O_REQ:
    if o.head then
      DecideRead(o);
    elsif rb[o.port][o.slot].kind = READ then
      DecideRead(o);
    else
      DecideWrite(o);
    endif;
  case O_FILL: DecideFill(o);
  case O_WALK: DecideWalk(o);
  else
  endswitch;
  if o.op != O_NONE then o.need := 0; endif;
  pipe[1] := o;

  -- one access per sub-bank and clock to the tag RAM and the data array
  for b: SubBank do
    tags := 0;
    data := 0;
    if issue.op != O_NONE & SubBankOf(issue.set) = b then tags := tags + 1; endif;
    if pipe[2].op = O_FILL & SubBankOf(pipe[2].set) = b then tags := tags + 1; endif;
    if pipe[2].op != O_NONE & SubBankOf(pipe[2].set) = b then
      if pipe[2].useS2 then data := data + 1; endif;
    endif;
    if pipe[3].op != O_NONE & SubBankOf(pipe[3].set) = b then
      if pipe[3].useS3 then data := data + 1; endif;
    endif;
    assert tags <= 1 "tag RAM accessed twice in one clock";
    assert data <= 1 "data array accessed twice in one clock";
  endfor;

  -- S2 state and full-word data, S3 read-merge-write data
  for k: Stage do
    if pipe[k].op != O_NONE then
      if k = 2 then StateWrites(pipe[k]); endif;
      if pipe[k].dataAt = k then DataWrites(pipe[k]); endif;
    endif;
  endfor;

  -- S4 fill pass answers its reads and frees the MSHR. This comes after
  -- S1 so that a request told to wait in this cycle is woken too.
  if pipe[4].op = O_FILL then
    if mshr[pipe[4].mshr].idReaders > 0 then Release(mshr[pipe[4].mshr].line); endif;
    undefine mshr[pipe[4].mshr];
    mshr[pipe[4].mshr].state := M_FREE;
    Wake(pipe[4].mshr);
    Reserve(pipe[4].mshr);
  endif;

  -- A blocked head goes to the tail, in a cycle when S1 does not write the
  -- queue.
  if HEAD_ROTATES = 1 & held > 1 & HeadBlocked() & !waitq[0].issued & !queueWritten then
    head := waitq[0];
    PopHead();
    waitq[held] := head;
    held := held + 1;
  endif;
  if HeadBlocked() & !waitq[0].issued & FollowerMayGo() then
    if stuck < 3 then stuck := stuck + 1; endif;
  else
    stuck := 0;
  endif;

  -- memory port drains one write-back and sends fill ARs
  if trackCount < TRACKER_ENTRIES then
    found := false;
    for j: WbPos do
      if !found & j < wbCount then
        if !wb[j].sent then
          e := j;
          found := true;
        endif;
      endif;
    endfor;
    if found then
      track[trackCount].line := wb[e].line;
      track[trackCount].data := wb[e].data;
      trackCount := trackCount + 1;
      wb[e].sent := true;
      if !wb[e].copying then WbRemove(e); endif;
    endif;
  endif;
  for n: MshrId do
    if mshr[n].state = M_FILL & !mshr[n].arSent & !InWriteBack(mshr[n].line) &
       (TRACKER_HOLDS_FILL = 0 | !InTracker(mshr[n].line)) then
      assert !fill[n].valid "ARID reused while its beats are in flight";
      mshr[n].arSent := true;
      fill[n].valid := true;
      fill[n].data := memory[mshr[n].line];
    endif;
  endfor;

  -- maintenance
  if phase = P_START then
    startWait := startWait - 1;
    if startWait = 0 then phase := P_WALK; endif;
  elsif walkEnds then
    phase := P_HOLD;
    undefine walkFrom;
    walkerTurn := false;
  elsif phase = P_HOLD & wbCount = 0 & trackCount = 0 & pipe[1].op = O_NONE &
        forall n: MshrId do !Active(n) | !AnyMask(mshr[n].written) endforall then
    assert forall l: Line do Current(memory[l]) endforall
      "memory differs from the flat model at flush_done";
    assert DirtyWays() = 0 "dirty line left at flush_done";
    phase := P_IDLE;
  endif;

  -- advance, dropping finished operations and the fields no later stage reads
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  pipe[2] := pipe[1];
  for k: Stage do
    if pipe[k].op != O_NONE & k > pipe[k].last & !(pipe[k].op = O_FILL) then
      undefine pipe[k];
      pipe[k].op := O_NONE;
    endif;
    if pipe[k].op != O_NONE & k > 1 then Trim(pipe[k], k); endif;
  endfor;

  pipe[1] := issue;
  pick := false;
  queueWritten := false;
end;

function Drained(): boolean;
begin
  return wbCount = 0 & trackCount = 0 & held = 0 &
         (forall k: Stage do pipe[k].op = O_NONE endforall) &
         (forall m: MshrId do !Active(m) endforall) &
         (forall p: Port do forall i: Slot do !rb[p][i].valid endforall endforall);
end;

-- reset

startstate "reset"
begin
  for p: Port do
    for i: Slot do
      undefine rb[p][i];
      rb[p][i].valid := false;
    endfor;
  endfor;
  for k: Stage do
    undefine pipe[k];
    pipe[k].op := O_NONE;
  endfor;
  for s: Set do
    undefine way[s];
    way[s].valid := false;
  endfor;
  dirtyCount := 0;
  for m: MshrId do
    undefine mshr[m];
    mshr[m].state := M_FREE;
    undefine fill[m];
    fill[m].valid := false;
    undefine resv[m];
    resv[m].holder := NOBODY;
  endfor;
  undefine waitq;
  held := 0;
  stuck := 0;
  pick := false;
  queueWritten := false;
  undefine wb;
  wbCount := 0;
  undefine track;
  trackCount := 0;
  for l: Line do
    for w: Word do memory[l][w] := true; endfor;
  endfor;
  phase := P_IDLE;
  powerFail := false;
  startWait := 0;
  undefine walkFrom;
  walkerTurn := false;
  arrivals := 0;
end;

-- clock, one rule per issue choice

ruleset choice: boolean do
  ruleset p: Port; i: Slot do
    rule "cycle, issue request"
      RequestMayIssue(p, i)
    ==>
    var o: Op;
    begin
      pick := choice;
      IssueRequest(p, i, o);
      Cycle(o);
    end;
  end;

  rule "cycle, issue queue head"
    HeadMayIssue()
  ==>
  var o: Op;
  begin
    pick := choice;
    IssueHead(o);
    Cycle(o);
  end;

  ruleset m: MshrId do
    rule "cycle, issue fill pass"
      FillMayIssue(m)
    ==>
    var o: Op;
    begin
      pick := choice;
      IssueFill(m, o);
      Cycle(o);
    end;
  end;

  rule "cycle, issue walker"
    WalkerMayIssue()
  ==>
  var o: Op;
  begin
    pick := choice;
    IssueWalk(o);
    Cycle(o);
  end;

  rule "cycle, nothing to issue"
    !AnyMayIssue()
  ==>
  var o: Op;
  begin
    pick := choice;
    undefine o;
    o.op := O_NONE;
    Cycle(o);
  end;
end;

-- requesters

-- Port 0 sends reads of one ID. Port 1 sends writes, and reads that each
-- have an ID of their own, and its two entries stand for its read and
-- write buffers together. A read of port 1 arrives only while a write of
-- its port is in the other entry, the one case in which it can be held
-- where a read of port 0 would not be.
ruleset p: Port; i: Slot; l: Line do
  ruleset full: boolean do
    rule "write arrives"
      p = WRITE_PORT & !rb[p][i].valid & Powered() & arrivals < BURST
    ==>
    begin
      arrivals := arrivals + 1;
      rb[p][i].valid := true;
      rb[p][i].young := exists j: Slot do j != i & rb[p][j].valid endexists;
      rb[p][i].kind := WRITE;
      rb[p][i].line := l;
      rb[p][i].partial := !full;
      rb[p][i].mask := AllWords();
      rb[p][i].issued := false;
      rb[p][i].wait := NO_WAIT;
      rb[p][i].woken := false;
      rb[p][i].parked := false;
      rb[p][i].older := 0;
    end;
  end;

  rule "read arrives"
    !rb[p][i].valid & Powered() & arrivals < BURST &
    (p != WRITE_PORT |
     (WRITE_PORT_READS = 1 &
      exists j: Slot do rb[p][j].valid & rb[p][j].kind = WRITE endexists))
  ==>
  var parked: boolean;
      older: Older;
  begin
    parked := false;
    older := 0;
    if p = 0 then
      parked := PARK_SAME_ID = 1 & Outstanding(l);
      older := OlderReads(l);
    endif;
    arrivals := arrivals + 1;
    rb[p][i].valid := true;
    rb[p][i].young := exists j: Slot do j != i & rb[p][j].valid endexists;
    rb[p][i].kind := READ;
    rb[p][i].partial := false;
    rb[p][i].line := l;
    rb[p][i].mask := AllWords();
    rb[p][i].issued := false;
    rb[p][i].wait := NO_WAIT;
    rb[p][i].woken := false;
    rb[p][i].parked := parked;
    rb[p][i].older := older;
  end;
end;

-- Traffic comes in bursts of up to BURST requests. The next burst may
-- start once the bank has drained.
rule "next burst"
  arrivals = BURST & Drained()
==>
begin
  arrivals := 0;
end;

-- memory

ruleset m: MshrId do
  rule "fill beats arrive"
    fill[m].valid
  ==>
  begin
    if mshr[m].state != M_FILL | !mshr[m].arSent then
      error "fill beats for an MSHR not filling";
    endif;
    for w: Word do
      if !mshr[m].written[w] then mshr[m].data[w] := fill[m].data[w]; endif;
    endfor;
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
end;

rule "memory writes"
  trackCount > 0
==>
begin
  memory[track[0].line] := track[0].data;
  for i: TrackPos do
    if i + 1 < trackCount then track[i] := track[i + 1]; endif;
  endfor;
  trackCount := trackCount - 1;
  undefine track[trackCount];
end;

-- maintenance

ruleset pf: boolean do
  rule "FLUSH_ALL starts"
    phase = P_IDLE & !powerFail
  ==>
  begin
    -- write-through first, then wait out the decisions already taken
    powerFail := pf;
    walkFrom := 0;
    walkerTurn := false;
    startWait := 0;
    if WALKER_WAITS_FOR_PIPE = 1 then
      if pipe[2].op != O_NONE then startWait := 1; endif;
      if pipe[1].op != O_NONE then startWait := 2; endif;
    endif;
    if startWait > 0 then phase := P_START; else phase := P_WALK; endif;
  end;
end;

rule "power returns"
  powerFail & phase = P_IDLE & Drained()
==>
begin
  for s: Set do
    undefine way[s];
    way[s].valid := false;
  endfor;
  dirtyCount := 0;
  powerFail := false;
end;

-- properties

invariant "dirty lines within the cap"
  DirtyWays() <= DIRTY_CAP;

invariant "dirty count matches the ways when the pipe is empty"
  !(forall k: Stage do pipe[k].op = O_NONE endforall) | dirtyCount = DirtyWays();

invariant "line never both cached and in a matching MSHR"
  forall m: MshrId do
    !Active(m) | mshr[m].state = M_INSTALLED |
    !way[SetOf(mshr[m].line)].valid | way[SetOf(mshr[m].line)].line != mshr[m].line
  endforall;

invariant "one matching MSHR per line"
  forall a: MshrId do forall b: MshrId do
    a = b | !Active(a) | !Active(b) |
    mshr[a].state = M_INSTALLED | mshr[b].state = M_INSTALLED |
    mshr[a].line != mshr[b].line
  endforall endforall;

invariant "a blocked head holds no read back for three cycles"
  stuck < 3;

invariant "a reservation is held by a waiting request"
  forall m: MshrId do
    resv[m].holder = NOBODY |
    (mshr[m].state = M_FREE &
     (resv[m].holder != HEAD | (held > 0 & waitq[0].wait = WAIT_ANY)) &
     (resv[m].holder != WRITER |
      (rb[WRITE_PORT][resv[m].slot].valid & rb[WRITE_PORT][resv[m].slot].woken)))
  endforall;

invariant "one reservation per waiter"
  forall a: MshrId do forall b: MshrId do
    a = b | resv[a].holder = NOBODY | resv[a].holder != resv[b].holder |
    (resv[a].holder = WRITER & resv[a].slot != resv[b].slot)
  endforall endforall;

-- Every request is accepted while memory answers. This is costly to prove,
-- so the run checks it with shorter bursts.
liveness "request buffers drain"
  CHECK_DRAIN = 0 |
  (held = 0 & forall p: Port do forall i: Slot do !rb[p][i].valid endforall endforall);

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

  Kind: enum { READ, WRITE };
  SlotState: enum { IDLE, QUEUED, WAITING };
  Request: record
    state: SlotState;
    kind: Kind;
    line: Line;
    mask: Mask;
    overtaken: Mask;
  end;

  MshrState: enum { M_FREE, M_FILL, M_COPY, M_READY };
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

  OpKind: enum { OP_NONE, OP_CLEAN_INV, OP_FLUSH_ALL, OP_POWER_FAIL };
  OpPhase: enum { P_IDLE, P_WALK, P_RETIRE, P_WAIT_B, P_HOLD };

var
  request: array [SlotId] of Request;
  queue: array [Position] of SlotId;
  queued: 0..SLOTS;

  way: Way;
  mshr: array [MshrId] of Mshr;
  fill: array [MshrId] of Fill;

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
  return mshr[m].state != M_FREE;
end;

function HasReaders(m: MshrId): boolean;
begin
  return exists s: SlotId do mshr[m].readers[s] endexists;
end;

function MatchesMshr(l: Line): boolean;
begin
  return exists m: MshrId do Active(m) & mshr[m].line = l endexists;
end;

function AnyFreeMshr(): boolean;
begin
  return exists m: MshrId do !Active(m) endexists;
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
  undefine request[s];
  request[s].state := IDLE;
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
    if mshr[m].state != M_FREE then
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

procedure Issue(s: SlotId; k: Kind; l: Line; m: Mask);
begin
  request[s].state := QUEUED;
  request[s].kind := k;
  request[s].line := l;
  request[s].mask := m;
  queue[queued] := s;
  queued := queued + 1;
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
  return queued = 0 & phase = P_IDLE & wbCount = 0 & trackCount = 0 &
         (forall s: SlotId do request[s].state = IDLE endforall) &
         (forall m: MshrId do !Active(m) endforall);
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
  undefine way;
  way.valid := false;
  for m: MshrId do
    undefine mshr[m];
    mshr[m].state := M_FREE;
    undefine fill[m];
    fill[m].valid := false;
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
  rule "issue read"
    request[s].state = IDLE & Powered()
  ==>
  begin
    Issue(s, READ, l, AllWords());
  end;

  rule "issue full-line write"
    request[s].state = IDLE & Powered()
  ==>
  begin
    Issue(s, WRITE, l, AllWords());
  end;

  rule "issue partial write"
    request[s].state = IDLE & Powered()
  ==>
  var m: Mask;
  begin
    m := NoWords();
    m[PARTIAL_WORD] := true;
    Issue(s, WRITE, l, m);
  end;
end;

-- slice lookup, the point of serialization

ruleset p: Position do
  rule "lookup"
    p < queued & !OlderSameLine(p)
  ==>
  var s: SlotId;
      l: Line;
      e: WbPos;
      done: boolean;
  begin
    s := queue[p];
    l := request[s].line;
    done := false;

    if request[s].kind = WRITE & HoldWrites() then
      -- held until flush_done

    elsif way.valid & way.line = l then
      if request[s].kind = READ then
        Serialize(s);
        Respond(s, way.data, false);
        done := true;
      elsif way.dirty then
        Serialize(s);
        MergeWrite(s, way.data);
        Retire(s);
        done := true;
      elsif WriteThrough() | DirtyCount() >= DIRTY_CAP then
        if OthersMayTake(1) then
          Serialize(s);
          MergeWrite(s, way.data);
          WbPush(l, way.data, AllWords(), false);
          Retire(s);
          done := true;
        endif;
      else
        Serialize(s);
        MergeWrite(s, way.data);
        way.dirty := true;
        Retire(s);
        done := true;
      endif;

    elsif MatchesMshr(l) then
      for m: MshrId do
        if Active(m) & mshr[m].line = l then
          if request[s].kind = READ then
            mshr[m].readers[s] := true;
            Serialize(s);
            done := true;
          elsif READS_BLOCK_WRITES = 0 | !HasReaders(m) then
            Serialize(s);
            MergeWrite(s, mshr[m].data);
            for w: Word do
              if request[s].mask[w] then mshr[m].written[w] := true; endif;
            endfor;
            if FULL_WRITE_WAITS_FILL = 0 & FullMask(mshr[m].written) then
              mshr[m].state := M_READY;
            endif;
            Retire(s);
            done := true;
          endif;
        endif;
      endfor;

    elsif AnyFreeMshr() then
      for m: MshrId do
        if !done & !Active(m) then
          assert !fill[m].valid "MSHR reused while its fill is in flight";
          undefine mshr[m];
          mshr[m].line := l;
          mshr[m].arSent := false;
          mshr[m].failed := false;
          mshr[m].written := NoWords();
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
          done := true;
        endif;
      endfor;
    endif;

    if done then Dequeue(p); endif;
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

invariant "request buffer matches requests"
  forall s: SlotId do
    (request[s].state = QUEUED) =
      (exists p: Position do p < queued & queue[p] = s endexists)
  endforall;

-- Every state can drain. This is costly to prove, so the run checks it on
-- a smaller configuration.
liveness "everything drains"
  CHECK_DRAIN = 0 | Drained();

-- SIZES
const
  PORT_COUNT: 2;
  ID_COUNT: 2;               -- IDs a port
  REQUEST_LIMIT: 3;          -- outstanding requests of both ports together
  ENGINE_REQUEST_LIMIT: 2;   -- the same while the engine is attached
  LINE_DEFERRED_LIMIT: 1;    -- the same while a line holds a deferred use
  LINE_COUNT: 4;             -- every line maps to the one set
  ENGINE_LINE_COUNT: 3;      -- lines in use while the engine is attached
  WAY_COUNT: 2;
  MSHR_COUNT: 2;
  TARGET_COUNT: 2;
  WB_ENTRY_COUNT: 2;
  WB_SLOT_COUNT: 1;
  FILL_ENTRY_COUNT: 1;
  RETRY_COUNT: 2;
  PREFETCH_MSHR_LIMIT: 1;
  ENGINE_CAP: 2;             -- prefetches the engine keeps in flight

type
  Port: scalarset(PORT_COUNT);
  Id: scalarset(ID_COUNT);
  Line: scalarset(LINE_COUNT);
  Way: scalarset(WAY_COUNT);
  Mshr: scalarset(MSHR_COUNT);
  WbEntry: scalarset(WB_ENTRY_COUNT);
  -- Data is kept relative to the line's latest write, 0 being the latest value and 1 the
  -- other one. Two values are enough to tell a lost or stale write, and a write-back of
  -- a new value flips every copy of the line, so no two states differ by naming alone.
  Value: 0..1;
  TargetIndex: 0..TARGET_COUNT - 1;
  TargetCount: 0..TARGET_COUNT;
  RetryIndex: 0..RETRY_COUNT - 1;
  RetryCount: 0..RETRY_COUNT;

  Op: enum { READ, WRITEBACK };
  Level: enum { FILL_L2, FILL_LLC };
  Blocker: enum { BLOCK_NONE, BLOCK_MSHR, BLOCK_WB_ENTRY, BLOCK_NO_MSHR, BLOCK_NO_WB_ENTRY };
  WbPhase: enum { WB_SLOT, WB_SENT };
  FlushState: enum { FLUSH_IDLE, FLUSH_DRAIN, FLUSH_WALK, FLUSH_ACKS };
  UseKind: enum { LATE_MERGE, FIRST_USE, EVICTED_UNUSED };
  LineUse: enum { USE_NONE, USE_MARKED, USE_DEFERRED_FIRST, USE_DEFERRED_LATE };
  -- The use of a line's prefetch that the engine has still to hear of
  Unreported: enum { OWED_NONE, OWED_UNUSED, OWED_FIRST_USE, OWED_LATE_MERGE };

  Request: record
    busy: boolean;
    op: Op;
    line: Line;
    data: Value;                        -- write-back data
    allowed: array[Value] of boolean;   -- values a read may return
  end;

  Target: record
    port: Port;
    id: Id;
  end;

  MshrState: record
    valid: boolean;
    line: Line;
    prefetch: boolean;                  -- prefetch kind and mark, cleared by a late merge
    deferred: boolean;                  -- holds a deferred late merge
    owes: boolean;                      -- owes a fill done
    discard: boolean;                   -- owed one from before an engine reset
    filling: boolean;                   -- its fill waits for a write-back entry
    count: TargetCount;
    target: array[TargetIndex] of Target;
  end;

  WayState: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    use: LineUse;
    data: Value;
  end;

  WbState: record
    valid: boolean;
    line: Line;
    phase: WbPhase;
    data: Value;                        -- only while the data slot is held
  end;

  RetryEntry: record
    port: Port;
    id: Id;
    blocker: Blocker;
    mshr: Mshr;
    entry: WbEntry;
  end;

  PrefetchRequest: record
    valid: boolean;
    line: Line;
    level: Level;
  end;

  ReadRequest: record
    valid: boolean;
    line: Line;
    prefetch: boolean;
  end;

  ReadData: record
    valid: boolean;
    buffered: boolean;                  -- taken into the fill buffer
    line: Line;
    failed: boolean;
    data: Value;
  end;

  MemoryWrite: record
    valid: boolean;
    line: Line;
    data: Value;
  end;

var
  -- SETUP
  -- The L2 runs either with the engine on three lines, or alone on four lines, which a
  -- dirty victim needs to find every write-back entry or data slot taken.
  withEngine: boolean;
  usable: array[Line] of boolean;

  -- UPSTREAM AND ENGINE
  request: array[Port] of array[Id] of Request;
  inFlight: array[Line] of boolean;

  -- BANK
  way: array[Way] of WayState;
  mshr: array[Mshr] of MshrState;
  wb: array[WbEntry] of WbState;
  retry: array[RetryIndex] of RetryEntry;
  retryCount: RetryCount;
  prefetchQueue: PrefetchRequest;
  flush: FlushState;
  walked: array[Way] of boolean;

  -- MEMORY CHANNELS AND MEMORY
  readRequest: array[Mshr] of ReadRequest;
  hint: boolean;                     -- the hint register holds a hint
  readData: array[Mshr] of ReadData;
  memoryWrite: array[WbEntry] of MemoryWrite;   -- taken by the memory, not yet acked
  memory: array[Line] of Value;

  -- REFERENCE
  useLeft: array[Line] of Unreported;

-- LOOKUPS
function InCache(x: Line): boolean;
begin
  return exists w: Way do way[w].valid & way[w].line = x endexists;
end;

function InMshr(x: Line): boolean;
begin
  return exists m: Mshr do mshr[m].valid & mshr[m].line = x endexists;
end;

function InWbEntry(x: Line): boolean;
begin
  return exists e: WbEntry do wb[e].valid & wb[e].line = x endexists;
end;

function InRetry(x: Line): boolean;
begin
  return exists k: RetryIndex do
    k < retryCount & request[retry[k].port][retry[k].id].line = x
  endexists;
end;

-- A read of the line can make a use or send a deferred one
function UseOpen(x: Line): boolean;
begin
  return (exists m: Mshr do mshr[m].valid & mshr[m].line = x & mshr[m].prefetch endexists)
       | (exists w: Way do way[w].valid & way[w].line = x & way[w].use != USE_NONE endexists);
end;

-- The line or its MSHR holds a deferred use
function Deferred(x: Line): boolean;
begin
  return (exists m: Mshr do mshr[m].valid & mshr[m].line = x & mshr[m].deferred endexists)
       | (exists w: Way do
            way[w].valid & way[w].line = x
            & (way[w].use = USE_DEFERRED_FIRST | way[w].use = USE_DEFERRED_LATE)
          endexists);
end;

-- A read without an event entry is tried only where the line has a use to make or to
-- send, because elsewhere it does what a read with one does. One line at a time holds a
-- deferred use, to bound the state space.
function NoEntryTried(x: Line): boolean;
begin
  return UseOpen(x) & forall y: Line do y = x | !Deferred(y) endforall;
end;

function MshrFree(): boolean;
begin
  return exists m: Mshr do !mshr[m].valid endexists;
end;

function PrefetchMshrs(): 0..MSHR_COUNT;
var count: 0..MSHR_COUNT;
begin
  count := 0;
  for m: Mshr do
    if mshr[m].valid & mshr[m].prefetch then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function SlotsHeld(): 0..WB_ENTRY_COUNT;
var slots: 0..WB_ENTRY_COUNT;
begin
  slots := 0;
  for e: WbEntry do
    if wb[e].valid & wb[e].phase = WB_SLOT then
      slots := slots + 1;
    endif;
  endfor;
  return slots;
end;

function WbFree(): boolean;
begin
  return SlotsHeld() < WB_SLOT_COUNT & exists e: WbEntry do !wb[e].valid endexists;
end;

-- An invalid way is taken first, and among valid ways any may be the victim, which
-- covers every replacement order.
function VictimAllowed(w: Way): boolean;
begin
  return !way[w].valid | forall v: Way do way[v].valid endforall;
end;

function VictimWaits(w: Way): boolean;
begin
  return way[w].valid & way[w].dirty & !WbFree();
end;

function Eligible(k: RetryIndex): boolean;
begin
  if k >= retryCount then
    return false;
  endif;
  switch retry[k].blocker
  case BLOCK_NONE:
    return true;
  case BLOCK_MSHR:
    return !mshr[retry[k].mshr].valid
         | mshr[retry[k].mshr].line != request[retry[k].port][retry[k].id].line;
  case BLOCK_WB_ENTRY:
    return !wb[retry[k].entry].valid
         | wb[retry[k].entry].line != request[retry[k].port][retry[k].id].line;
  case BLOCK_NO_MSHR:
    return MshrFree();
  case BLOCK_NO_WB_ENTRY:
    return WbFree();
  endswitch;
  return false;
end;

function AnyEligible(): boolean;
begin
  return exists k: RetryIndex do Eligible(k) endexists;
end;

function OldestEligible(k: RetryIndex): boolean;
begin
  return Eligible(k) & forall j: RetryIndex do j >= k | !Eligible(j) endforall;
end;

function OwnWriteback(p: Port; x: Line): boolean;
begin
  return exists j: Id do
    request[p][j].busy & request[p][j].op = WRITEBACK & request[p][j].line = x
  endexists;
end;

function OwnRead(p: Port; x: Line): boolean;
begin
  return exists j: Id do
    request[p][j].busy & request[p][j].op = READ & request[p][j].line = x
  endexists;
end;

function InFlightCount(): 0..LINE_COUNT;
var count: 0..LINE_COUNT;
begin
  count := 0;
  for x: Line do
    if inFlight[x] then count := count + 1; endif;
  endfor;
  return count;
end;

function Outstanding(): 0..PORT_COUNT * ID_COUNT;
var count: 0..PORT_COUNT * ID_COUNT;
begin
  count := 0;
  for p: Port do
    for i: Id do
      if request[p][i].busy then count := count + 1; endif;
    endfor;
  endfor;
  return count;
end;

function Buffered(): 0..MSHR_COUNT;
var count: 0..MSHR_COUNT;
begin
  count := 0;
  for m: Mshr do
    if readData[m].valid & readData[m].buffered then count := count + 1; endif;
  endfor;
  return count;
end;

function Draining(): boolean;
begin
  return exists m: Mshr do mshr[m].valid & mshr[m].discard endexists;
end;

-- The L1 takes fewer requests with the engine attached, and fewer still while a line
-- holds a deferred use, to bound the state space. An MSHR that holds a deferred late
-- merge still lets a later read merge.
function RequestCap(): 1..REQUEST_LIMIT;
begin
  if exists w: Way do
       way[w].valid & (way[w].use = USE_DEFERRED_FIRST | way[w].use = USE_DEFERRED_LATE)
     endexists
  then
    return LINE_DEFERRED_LIMIT;
  elsif withEngine then
    return ENGINE_REQUEST_LIMIT;
  endif;
  return REQUEST_LIMIT;
end;

function Intake(): boolean;
begin
  return flush = FLUSH_IDLE & retryCount < RETRY_COUNT & !AnyEligible()
       & Outstanding() < RequestCap();
end;

-- RESPONSES AND EVENTS
procedure Respond(p: Port; i: Id; op: Op; failed: boolean; data: Value);
begin
  alias r: request[p][i] do
    if !r.busy then
      error "response for an ID with nothing outstanding";
    endif;
    if r.op != op then
      error "response of the wrong kind";
    endif;
    if op = READ & !failed & !r.allowed[data] then
      error "read returned data that the order rules do not allow";
    endif;
    undefine r;
    r.busy := false;
  end;
end;

procedure FillDone(x: Line);
begin
  if !inFlight[x] then
    error "fill done for a line with no prefetch taken";
  endif;
  inFlight[x] := false;
end;

-- A read makes the first use of the line's prefetch
procedure UseMade(x: Line; kind: UseKind);
begin
  if useLeft[x] != OWED_UNUSED then
    error "use made of a prefetch that has none left";
  endif;
  if kind = LATE_MERGE then
    useLeft[x] := OWED_LATE_MERGE;
  else
    useLeft[x] := OWED_FIRST_USE;
  endif;
end;

-- Late merge, first use or evicted unused
procedure UseEvent(x: Line; kind: UseKind);
begin
  switch useLeft[x]
  case OWED_NONE:
    error "second use event for one prefetch";
  case OWED_UNUSED:
    if kind != EVICTED_UNUSED then
      error "use event for a prefetch with no use yet";
    endif;
  case OWED_FIRST_USE:
    if kind != FIRST_USE then
      error "use event of another kind than the use made";
    endif;
  case OWED_LATE_MERGE:
    if kind != LATE_MERGE then
      error "use event of another kind than the use made";
    endif;
  endswitch;
  useLeft[x] := OWED_NONE;
end;

-- A deferred use goes out with its own kind
procedure SendDeferred(x: Line; use: LineUse);
begin
  if use = USE_DEFERRED_FIRST then
    UseEvent(x, FIRST_USE);
  else
    UseEvent(x, LATE_MERGE);
  endif;
end;

-- A write-back of a new value takes effect. Every copy of the line is renamed, and every
-- read of the line still out may return the new value as well as the ones it allowed.
procedure Commit(x: Line; v: Value);
var keep: boolean;
begin
  if v = 0 then
    return;
  endif;
  memory[x] := 1 - memory[x];
  for w: Way do
    if way[w].valid & way[w].line = x then way[w].data := 1 - way[w].data; endif;
  endfor;
  for e: WbEntry do
    if wb[e].valid & wb[e].line = x & wb[e].phase = WB_SLOT then
      wb[e].data := 1 - wb[e].data;
    endif;
    if memoryWrite[e].valid & memoryWrite[e].line = x then
      memoryWrite[e].data := 1 - memoryWrite[e].data;
    endif;
  endfor;
  for m: Mshr do
    if readData[m].valid & readData[m].line = x & !readData[m].failed then
      readData[m].data := 1 - readData[m].data;
    endif;
  endfor;
  for p: Port do
    for i: Id do
      if request[p][i].busy & request[p][i].line = x then
        if request[p][i].op = WRITEBACK then
          request[p][i].data := 1 - request[p][i].data;
        else
          keep := request[p][i].allowed[0];
          request[p][i].allowed[0] := true;
          request[p][i].allowed[1] := keep;
        endif;
      endif;
    endfor;
  endfor;
end;

-- RETRY QUEUE
procedure Enqueue(p: Port; i: Id; fromRetry: boolean; slot: RetryIndex; blocker: Blocker);
var k: RetryIndex;
begin
  if fromRetry then
    k := slot;
  else
    if retryCount = RETRY_COUNT then
      error "retry queue overflow";
    endif;
    k := retryCount;
    retryCount := retryCount + 1;
  endif;
  undefine retry[k];
  retry[k].port := p;
  retry[k].id := i;
  retry[k].blocker := blocker;
end;

procedure EnqueueOnMshr(p: Port; i: Id; fromRetry: boolean; slot: RetryIndex; blocker: Blocker;
                        m: Mshr);
var k: RetryIndex;
begin
  Enqueue(p, i, fromRetry, slot, blocker);
  if fromRetry then k := slot; else k := retryCount - 1; endif;
  retry[k].mshr := m;
end;

procedure EnqueueOnEntry(p: Port; i: Id; fromRetry: boolean; slot: RetryIndex; e: WbEntry);
var k: RetryIndex;
begin
  Enqueue(p, i, fromRetry, slot, BLOCK_WB_ENTRY);
  if fromRetry then k := slot; else k := retryCount - 1; endif;
  retry[k].entry := e;
end;

procedure Dequeue(slot: RetryIndex);
begin
  for k: RetryIndex do
    if k >= slot & k + 1 < retryCount then
      retry[k] := retry[k + 1];
    endif;
  endfor;
  retryCount := retryCount - 1;
  undefine retry[retryCount];
end;

procedure Finished(fromRetry: boolean; slot: RetryIndex);
begin
  if fromRetry then
    Dequeue(slot);
  endif;
end;

-- BANK ACTIONS
procedure SendRead(m: Mshr; x: Line; prefetch: boolean);
begin
  if InWbEntry(x) then
    error "read and write of one line outstanding together";
  endif;
  if readRequest[m].valid | readData[m].valid then
    error "two memory reads with one ID";
  endif;
  readRequest[m].valid := true;
  readRequest[m].line := x;
  readRequest[m].prefetch := prefetch;
end;

-- A dirty victim takes a write-back entry, so WbFree() must hold.
procedure Evict(w: Way);
var done: boolean;
begin
  if way[w].valid then
    switch way[w].use
    case USE_MARKED:
      UseEvent(way[w].line, EVICTED_UNUSED);
    case USE_DEFERRED_FIRST:
      cover "deferred first use sent by an eviction" true;
      SendDeferred(way[w].line, way[w].use);
    case USE_DEFERRED_LATE:
      cover "deferred late merge sent by an eviction" true;
      SendDeferred(way[w].line, way[w].use);
    endswitch;
    if way[w].dirty then
      done := false;
      for e: WbEntry do
        if !done & !wb[e].valid then
          wb[e].valid := true;
          wb[e].line := way[w].line;
          wb[e].phase := WB_SLOT;
          wb[e].data := way[w].data;
          done := true;
        endif;
      endfor;
      if !done then
        error "dirty victim without a write-back entry";
      endif;
    endif;
  endif;
  undefine way[w];
  way[w].valid := false;
end;

procedure Read(p: Port; i: Id; fromRetry: boolean; slot: RetryIndex; entry: boolean);
var x: Line;
    done: boolean;
begin
  x := request[p][i].line;

  -- Line held until the write ack
  for e: WbEntry do
    if wb[e].valid & wb[e].line = x then
      EnqueueOnEntry(p, i, fromRetry, slot, e);
      return;
    endif;
  endfor;

  -- Merge or retry on the MSHR
  for m: Mshr do
    if mshr[m].valid & mshr[m].line = x then
      if !mshr[m].filling & mshr[m].count < TARGET_COUNT then
        mshr[m].target[mshr[m].count].port := p;
        mshr[m].target[mshr[m].count].id := i;
        mshr[m].count := mshr[m].count + 1;
        if mshr[m].prefetch then
          UseMade(x, LATE_MERGE);
          mshr[m].prefetch := false;
          if entry then
            UseEvent(x, LATE_MERGE);
          else
            mshr[m].deferred := true;
          endif;
        endif;
        Finished(fromRetry, slot);
      else
        EnqueueOnMshr(p, i, fromRetry, slot, BLOCK_MSHR, m);
      endif;
      return;
    endif;
  endfor;

  -- Hit
  for w: Way do
    if way[w].valid & way[w].line = x then
      switch way[w].use
      case USE_MARKED:
        UseMade(x, FIRST_USE);
        if entry then
          UseEvent(x, FIRST_USE);
          way[w].use := USE_NONE;
        else
          way[w].use := USE_DEFERRED_FIRST;
        endif;
      case USE_DEFERRED_FIRST:
        if entry then
          cover "deferred first use sent by a later hit" true;
          SendDeferred(x, way[w].use);
          way[w].use := USE_NONE;
        endif;
      case USE_DEFERRED_LATE:
        if entry then
          cover "deferred late merge sent by a later hit" true;
          SendDeferred(x, way[w].use);
          way[w].use := USE_NONE;
        endif;
      endswitch;
      Respond(p, i, READ, false, way[w].data);
      Finished(fromRetry, slot);
      return;
    endif;
  endfor;

  -- Miss
  done := false;
  for m: Mshr do
    if !done & !mshr[m].valid then
      undefine mshr[m];
      mshr[m].valid := true;
      mshr[m].line := x;
      mshr[m].prefetch := false;
      mshr[m].deferred := false;
      mshr[m].owes := false;
      mshr[m].discard := false;
      mshr[m].filling := false;
      mshr[m].count := 1;
      mshr[m].target[0].port := p;
      mshr[m].target[0].id := i;
      SendRead(m, x, false);
      done := true;
    endif;
  endfor;
  if done then
    Finished(fromRetry, slot);
  else
    Enqueue(p, i, fromRetry, slot, BLOCK_NO_MSHR);
  endif;
end;

-- Lookup shared by a new write-back and its re-issue
procedure WritebackLookup(p: Port; i: Id; fromRetry: boolean; slot: RetryIndex;
                          var handled: boolean);
var x: Line;
    v: Value;
begin
  x := request[p][i].line;
  v := request[p][i].data;
  handled := true;

  -- Wait for the ack or the fill
  for e: WbEntry do
    if wb[e].valid & wb[e].line = x then
      EnqueueOnEntry(p, i, fromRetry, slot, e);
      return;
    endif;
  endfor;
  for m: Mshr do
    if mshr[m].valid & mshr[m].line = x then
      EnqueueOnMshr(p, i, fromRetry, slot, BLOCK_MSHR, m);
      return;
    endif;
  endfor;

  -- Hit
  for w: Way do
    if way[w].valid & way[w].line = x then
      way[w].data := v;
      way[w].dirty := true;
      Commit(x, v);
      Respond(p, i, WRITEBACK, false, 0);
      Finished(fromRetry, slot);
      return;
    endif;
  endfor;

  handled := false;
end;

procedure Writeback(p: Port; i: Id);
var handled: boolean;
begin
  WritebackLookup(p, i, false, 0, handled);
  if !handled then
    Enqueue(p, i, false, 0, BLOCK_NONE);
  endif;
end;

procedure Install(p: Port; i: Id; slot: RetryIndex; victim: Way);
var handled: boolean;
    x: Line;
    v: Value;
begin
  WritebackLookup(p, i, true, slot, handled);
  if handled then
    return;
  endif;
  if VictimWaits(victim) then
    Enqueue(p, i, true, slot, BLOCK_NO_WB_ENTRY);
    return;
  endif;
  x := request[p][i].line;
  v := request[p][i].data;
  Evict(victim);
  way[victim].valid := true;
  way[victim].line := x;
  way[victim].dirty := true;
  way[victim].use := USE_NONE;
  way[victim].data := v;
  Commit(x, v);
  Respond(p, i, WRITEBACK, false, 0);
  Dequeue(slot);
end;

procedure Prefetch();
var x: Line;
    done: boolean;
begin
  x := prefetchQueue.line;
  if InCache(x) | InMshr(x) | InWbEntry(x) then
    FillDone(x);
  elsif prefetchQueue.level = FILL_LLC then
    hint := true;
    FillDone(x);
  elsif InRetry(x) | PrefetchMshrs() >= PREFETCH_MSHR_LIMIT | !MshrFree() then
    FillDone(x);
  else
    done := false;
    for m: Mshr do
      if !done & !mshr[m].valid then
        undefine mshr[m];
        mshr[m].valid := true;
        mshr[m].line := x;
        mshr[m].prefetch := true;
        mshr[m].deferred := false;
        mshr[m].owes := true;
        mshr[m].discard := false;
        mshr[m].filling := false;
        mshr[m].count := 0;
        SendRead(m, x, true);
        done := true;
      endif;
    endfor;
    if useLeft[x] != OWED_NONE then
      error "use of an earlier prefetch of the line still unreported";
    endif;
    useLeft[x] := OWED_UNUSED;
  endif;
  undefine prefetchQueue;
  prefetchQueue.valid := false;
end;

-- START
ruleset engine: boolean do
startstate "reset"
var lines: 0..LINE_COUNT;
begin
  withEngine := engine;
  lines := 0;
  for x: Line do
    usable[x] := !engine | lines < ENGINE_LINE_COUNT;
    if usable[x] then lines := lines + 1; endif;
  endfor;
  for p: Port do
    for i: Id do
      undefine request[p][i];
      request[p][i].busy := false;
    endfor;
  endfor;
  for x: Line do
    inFlight[x] := false;
    memory[x] := 0;
    useLeft[x] := OWED_NONE;
  endfor;
  for w: Way do
    undefine way[w];
    way[w].valid := false;
  endfor;
  for m: Mshr do
    undefine mshr[m];
    mshr[m].valid := false;
    undefine readRequest[m];
    readRequest[m].valid := false;
    undefine readData[m];
    readData[m].valid := false;
  endfor;
  for e: WbEntry do
    undefine wb[e];
    wb[e].valid := false;
    undefine memoryWrite[e];
    memoryWrite[e].valid := false;
  endfor;
  undefine retry;
  retryCount := 0;
  undefine prefetchQueue;
  prefetchQueue.valid := false;
  hint := false;
  flush := FLUSH_IDLE;
  undefine walked;
end;
end;

-- UPSTREAM PORTS
-- Whether a read holds an event entry is the environment's choice, because the model has
-- no event FIFO.
ruleset p: Port; i: Id; x: Line; entry: boolean do
  rule "read"
    (entry | NoEntryTried(x))
    & usable[x] & !request[p][i].busy & Intake() & !OwnWriteback(p, x)
  ==>
  begin
    request[p][i].busy := true;
    request[p][i].op := READ;
    request[p][i].line := x;
    request[p][i].allowed[0] := true;
    request[p][i].allowed[1] := false;
    Read(p, i, false, 0, entry);
  end;
end;

-- A write-back always carries a new value, because rewriting the latest one shows nothing.
ruleset p: Port; i: Id; x: Line do
  rule "write-back"
    usable[x] & !request[p][i].busy & Intake() & !OwnWriteback(p, x) & !OwnRead(p, x)
  ==>
  begin
    request[p][i].busy := true;
    request[p][i].op := WRITEBACK;
    request[p][i].line := x;
    request[p][i].data := 1;
    Writeback(p, i);
  end;
end;

-- PREFETCH PORT
ruleset x: Line; l: Level do
  rule "prefetch taken"
    withEngine & usable[x] & !inFlight[x] & !prefetchQueue.valid & flush = FLUSH_IDLE
    & !Draining()
    & InFlightCount() < ENGINE_CAP
  ==>
  begin
    inFlight[x] := true;
    prefetchQueue.valid := true;
    prefetchQueue.line := x;
    prefetchQueue.level := l;
  end;
end;

rule "prefetch issue"
  prefetchQueue.valid & !AnyEligible()
==>
begin
  Prefetch();
end;

-- The engine forgets its prefetches. Queued ones are removed and owed fill dones are
-- discarded, and the port waits until the MSHRs that owed one have filled.
rule "engine reset"
  withEngine
==>
begin
  for x: Line do
    inFlight[x] := false;
  endfor;
  undefine prefetchQueue;
  prefetchQueue.valid := false;
  for m: Mshr do
    if mshr[m].valid & mshr[m].owes then
      mshr[m].owes := false;
      mshr[m].discard := true;
    endif;
  endfor;
end;

rule "prefetch aged out"
  prefetchQueue.valid
==>
begin
  FillDone(prefetchQueue.line);
  undefine prefetchQueue;
  prefetchQueue.valid := false;
end;

-- RETRY ISSUE
ruleset k: RetryIndex; entry: boolean do
  rule "retry read"
    OldestEligible(k) & request[retry[k].port][retry[k].id].op = READ
    & (entry | NoEntryTried(request[retry[k].port][retry[k].id].line))
  ==>
  var p: Port;
      i: Id;
  begin
    p := retry[k].port;
    i := retry[k].id;
    Read(p, i, true, k, entry);
  end;
end;

ruleset k: RetryIndex; w: Way do
  rule "retry write-back"
    OldestEligible(k) & request[retry[k].port][retry[k].id].op = WRITEBACK & VictimAllowed(w)
  ==>
  var p: Port;
      i: Id;
  begin
    p := retry[k].port;
    i := retry[k].id;
    Install(p, i, k, w);
  end;
end;

-- FILLS
ruleset m: Mshr do
  rule "read data taken"
    readData[m].valid & !readData[m].buffered & Buffered() < FILL_ENTRY_COUNT
  ==>
  begin
    if !mshr[m].valid | mshr[m].line != readData[m].line then
      error "read data for an MSHR that is not waiting for it";
    endif;
    readData[m].buffered := true;
  end;
end;

-- A fill whose dirty victim finds no write-back entry waits in the fill buffer, and its
-- MSHR stops taking targets.
ruleset m: Mshr; w: Way do
  rule "fill"
    readData[m].valid & readData[m].buffered & !readData[m].failed & VictimAllowed(w)
    & (!mshr[m].filling | WbFree())
  ==>
  var x: Line;
  begin
    x := readData[m].line;
    if VictimWaits(w) then
      mshr[m].filling := true;
      return;
    endif;
    Evict(w);
    way[w].valid := true;
    way[w].line := x;
    way[w].dirty := false;
    if mshr[m].prefetch then
      way[w].use := USE_MARKED;
    elsif mshr[m].deferred then
      way[w].use := USE_DEFERRED_LATE;
    else
      way[w].use := USE_NONE;
    endif;
    way[w].data := readData[m].data;
    for t: TargetIndex do
      if t < mshr[m].count then
        Respond(mshr[m].target[t].port, mshr[m].target[t].id, READ, false, readData[m].data);
      endif;
    endfor;
    if mshr[m].owes then
      FillDone(x);
    endif;
    undefine mshr[m];
    mshr[m].valid := false;
    undefine readData[m];
    readData[m].valid := false;
  end;
end;

ruleset m: Mshr do
  rule "fill with error"
    readData[m].valid & readData[m].buffered & readData[m].failed
  ==>
  var x: Line;
  begin
    x := readData[m].line;
    for t: TargetIndex do
      if t < mshr[m].count then
        Respond(mshr[m].target[t].port, mshr[m].target[t].id, READ, true, 0);
      endif;
    endfor;
    if mshr[m].owes then
      FillDone(x);
    endif;
    if mshr[m].deferred then
      cover "deferred late merge sent after an error fill" true;
      UseEvent(x, LATE_MERGE);
    endif;

    -- A prefetch whose fill fails never reports a use.
    if mshr[m].prefetch then
      useLeft[x] := OWED_NONE;
    endif;
    undefine mshr[m];
    mshr[m].valid := false;
    undefine readData[m];
    readData[m].valid := false;
  end;
end;

-- FLUSH
rule "flush command"
  flush = FLUSH_IDLE
==>
begin
  if prefetchQueue.valid then
    FillDone(prefetchQueue.line);
    undefine prefetchQueue;
    prefetchQueue.valid := false;
  endif;
  flush := FLUSH_DRAIN;
end;

rule "flush walk starts"
  flush = FLUSH_DRAIN & retryCount = 0 & !exists m: Mshr do mshr[m].valid endexists
==>
begin
  flush := FLUSH_WALK;
  for w: Way do
    walked[w] := false;
  endfor;
end;

-- Each way is visited once, in any order.
ruleset w: Way do
  rule "flush walk"
    flush = FLUSH_WALK & !walked[w] & WbFree()
  ==>
  begin
    Evict(w);
    walked[w] := true;
    if forall v: Way do walked[v] endforall then
      flush := FLUSH_ACKS;
      undefine walked;
    endif;
  end;
end;

rule "flush done"
  flush = FLUSH_ACKS & !exists e: WbEntry do wb[e].valid endexists
==>
begin
  if exists w: Way do way[w].valid endexists then
    error "valid line after a flush";
  endif;
  for x: Line do
    if memory[x] != 0 then
      error "memory image differs after a flush";
    endif;
    if useLeft[x] != OWED_NONE then
      error "use left unreported after a flush";
    endif;
  endfor;
  flush := FLUSH_IDLE;
end;

-- MEMORY
ruleset m: Mshr; fail: boolean do
  rule "memory read"
    readRequest[m].valid
  ==>
  var x: Line;
  begin
    x := readRequest[m].line;
    if exists e: WbEntry do memoryWrite[e].valid & memoryWrite[e].line = x endexists then
      error "memory read of a line with a write outstanding";
    endif;
    readData[m].valid := true;
    readData[m].buffered := false;
    readData[m].line := x;
    readData[m].failed := fail;
    if !fail then
      readData[m].data := memory[x];
    endif;
    undefine readRequest[m];
    readRequest[m].valid := false;
  end;
end;

rule "memory hint"
  hint
==>
begin
  hint := false;
end;

ruleset e: WbEntry do
  rule "memory takes write"
    wb[e].valid & wb[e].phase = WB_SLOT
  ==>
  begin
    if memoryWrite[e].valid then
      error "two memory writes with one ID";
    endif;
    if exists f: WbEntry do memoryWrite[f].valid & memoryWrite[f].line = wb[e].line endexists
    then
      error "two memory writes of one line outstanding";
    endif;
    memoryWrite[e].valid := true;
    memoryWrite[e].line := wb[e].line;
    memoryWrite[e].data := wb[e].data;
    wb[e].phase := WB_SENT;
    undefine wb[e].data;
  end;

  -- Write acks are always taken, so the entry frees when the memory sends the ack.
  rule "memory write ack"
    memoryWrite[e].valid
  ==>
  begin
    memory[memoryWrite[e].line] := memoryWrite[e].data;
    undefine memoryWrite[e];
    memoryWrite[e].valid := false;
    if !wb[e].valid | wb[e].phase != WB_SENT then
      error "write ack for an entry that is not waiting for it";
    endif;
    undefine wb[e];
    wb[e].valid := false;
  end;
end;

-- INVARIANTS
function Places(x: Line): 0..WAY_COUNT + MSHR_COUNT + WB_ENTRY_COUNT;
var count: 0..WAY_COUNT + MSHR_COUNT + WB_ENTRY_COUNT;
begin
  count := 0;
  for w: Way do
    if way[w].valid & way[w].line = x then count := count + 1; endif;
  endfor;
  for m: Mshr do
    if mshr[m].valid & mshr[m].line = x then count := count + 1; endif;
  endfor;
  for e: WbEntry do
    if wb[e].valid & wb[e].line = x then count := count + 1; endif;
  endfor;
  return count;
end;

-- The latest write of the line is in the cache, a write-back entry, a write the memory
-- holds, or the memory.
function Kept(x: Line): boolean;
begin
  for w: Way do
    if way[w].valid & way[w].line = x then
      return way[w].data = 0 & (way[w].dirty | memory[x] = 0);
    endif;
  endfor;
  for e: WbEntry do
    if wb[e].valid & wb[e].line = x then
      if wb[e].phase = WB_SLOT then
        return wb[e].data = 0;
      elsif memoryWrite[e].valid then
        return memoryWrite[e].data = 0;
      else
        return memory[x] = 0;
      endif;
    endif;
  endfor;
  return memory[x] = 0;
end;

function Holders(p: Port; i: Id): 0..MSHR_COUNT * TARGET_COUNT + RETRY_COUNT;
var count: 0..MSHR_COUNT * TARGET_COUNT + RETRY_COUNT;
begin
  count := 0;
  for m: Mshr do
    for t: TargetIndex do
      if mshr[m].valid & t < mshr[m].count then
        if mshr[m].target[t].port = p & mshr[m].target[t].id = i then
          count := count + 1;
        endif;
      endif;
    endfor;
  endfor;
  for k: RetryIndex do
    if k < retryCount then
      if retry[k].port = p & retry[k].id = i then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

function Debtors(x: Line): 0..MSHR_COUNT + 1;
var count: 0..MSHR_COUNT + 1;
begin
  count := 0;
  if prefetchQueue.valid & prefetchQueue.line = x then count := count + 1; endif;
  for m: Mshr do
    if mshr[m].valid & mshr[m].owes & mshr[m].line = x then count := count + 1; endif;
  endfor;
  return count;
end;

-- The use that the bank holds for the line, as its mark or a deferred use
function Held(x: Line): Unreported;
begin
  for m: Mshr do
    if mshr[m].valid & mshr[m].line = x then
      if mshr[m].prefetch then
        return OWED_UNUSED;
      elsif mshr[m].deferred then
        return OWED_LATE_MERGE;
      endif;
    endif;
  endfor;
  for w: Way do
    if way[w].valid & way[w].line = x then
      switch way[w].use
      case USE_MARKED:
        return OWED_UNUSED;
      case USE_DEFERRED_FIRST:
        return OWED_FIRST_USE;
      case USE_DEFERRED_LATE:
        return OWED_LATE_MERGE;
      endswitch;
    endif;
  endfor;
  return OWED_NONE;
end;

function Quiet(): boolean;
begin
  return flush = FLUSH_IDLE & retryCount = 0 & !prefetchQueue.valid & !hint
       & (forall p: Port do forall i: Id do !request[p][i].busy endforall endforall)
       & (forall x: Line do !inFlight[x] endforall)
       & (forall m: Mshr do !mshr[m].valid endforall)
       & (forall e: WbEntry do !wb[e].valid endforall);
end;

invariant "each line in at most one way or entry"
  forall x: Line do Places(x) <= 1 endforall;

invariant "no dirty data lost"
  forall x: Line do Kept(x) endforall;

invariant "each outstanding request held exactly once"
  forall p: Port do forall i: Id do
    Holders(p, i) = (request[p][i].busy ? 1 : 0)
  endforall endforall;

invariant "MSHR targets are reads of the MSHR line"
  forall m: Mshr do forall t: TargetIndex do
    !(mshr[m].valid & t < mshr[m].count)
    | (request[mshr[m].target[t].port][mshr[m].target[t].id].busy
       & request[mshr[m].target[t].port][mshr[m].target[t].id].op = READ
       & request[mshr[m].target[t].port][mshr[m].target[t].id].line = mshr[m].line)
  endforall endforall;

invariant "each prefetch taken owed exactly once"
  forall x: Line do Debtors(x) = (inFlight[x] ? 1 : 0) endforall;

invariant "data slots within their count"
  SlotsHeld() <= WB_SLOT_COUNT;

invariant "prefetch MSHRs within the limit"
  PrefetchMshrs() <= PREFETCH_MSHR_LIMIT;

invariant "mark or deferred use live exactly while the use is unreported"
  forall x: Line do Held(x) = useLeft[x] endforall;

invariant "an MSHR never holds a mark and a deferred late merge together"
  forall m: Mshr do !(mshr[m].valid & mshr[m].prefetch & mshr[m].deferred) endforall;

invariant "memory read and write of one line never outstanding together"
  forall x: Line do
    !(InWbEntry(x)
      & exists m: Mshr do
          (readRequest[m].valid & readRequest[m].line = x)
          | (readData[m].valid & !readData[m].buffered & readData[m].line = x)
        endexists)
  endforall;

liveness "everything outstanding finishes"
  Quiet();

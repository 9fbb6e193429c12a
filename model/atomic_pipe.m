-- Atomic unit pipeline and cache

const
  LINES: 2;
  HOST_LINES: 3;
  WORDS: 4;
  WORDS_PER_LINE: 2;
  VALUES: 2;
  SLOTS: 3;
  ATOMICS: 3;
  INPUT_DEPTH: 2;
  FILLS: 1;
  ERRORS: 0;
  STORES: 1;
  DROPS: false;
  CHECK_PROGRESS: true;
  STORE_WORD: 1;
  WRITES: 1;
  WRITE_LINES: 1;
  BUCKETS: 2;
  BUCKET_MAX: 1;
  CAS_COMPARE: 0;
  CAS_SWAP: 1;

  -- False gives the interlock without the wait for fills, which grants
  -- while a fill of the locked line is still in flight.
  GRANT_WAITS_FOR_FILLS: true;

  -- False issues a fill while tickets of its bucket are outstanding.
  FILL_WAITS_FOR_BUCKET: true;

  -- False decides that a block holds no line from valid lines alone, so a
  -- ticket is granted while a fill of the block is in flight.
  TICKET_SEES_FILLS: true;

  -- False drops a granted burst without returning its ticket or lock.
  DROP_RETURNS_GRANT: true;

  -- False takes a ticket in a full bucket instead of holding the writer.
  OVERFLOW_HOLDS_WRITER: true;

  -- False leaves the bucket of a waiting fill open to new tickets.
  FILL_CLOSES_BUCKET: true;

  -- False holds a fill for a lock that is only requested, while the lock
  -- waits for the filling line.
  FILL_WAITS_ONLY_FOR_GRANTED: true;

  -- False marks only lines that hold data at an invalidation request, not
  -- lines whose fill has been issued.
  MARK_FILLS_IN_FLIGHT: true;

  -- False invalidates a marked line once its operations have left the
  -- pipeline, without waiting for their write-throughs.
  MARK_WAITS_FOR_WRITES: true;

  -- False lets new operations issue on a marked line.
  MARKED_LINE_HOLDS_OPS: true;

  -- False leaves the marks alone at a request made while one is pending.
  REQUEST_WHILE_PENDING_MARKS: true;

type
  Line: 0..LINES-1;
  HostLine: 0..HOST_LINES-1;
  Word: 0..WORDS-1;
  Offset: 0..WORDS_PER_LINE-1;
  Value: 0..VALUES-1;
  Slot: scalarset(SLOTS);
  SlotCount: 0..SLOTS;
  SlotIndex: 0..SLOTS-1;
  InputIndex: 0..INPUT_DEPTH-1;
  InputCount: 0..INPUT_DEPTH;
  Sequence: 0..ATOMICS;
  Burst: 0..WRITES-1;
  BurstCount: 0..WRITES;
  Bucket: 0..BUCKETS-1;
  BucketCount: 0..BUCKET_MAX+WRITES;

  OpKind: enum { OP_ADD, OP_CAS };

  OpPhase: enum {
    OP_FREE,
    OP_INPUT,
    OP_WAITING,
    OP_EXECUTE1,
    OP_EXECUTE2,
    OP_WRITEBACK,
    OP_WRITE_THROUGH
  };

  LineState: enum { LINE_INVALID, LINE_FILLING, LINE_VALID };
  FillState: enum { FILL_WAITING, FILL_ISSUED, FILL_SERVED };
  -- A burst is requested, then decided as a lock that waits or a ticket,
  -- then granted, written and returned
  BurstPhase: enum {
    BURST_IDLE,
    BURST_REQUESTED,
    BURST_LOCK_WAIT,
    BURST_LOCKED,
    BURST_TICKET,
    BURST_WRITTEN,
    BURST_DONE
  };

  WriteBurst: record
    phase: BurstPhase;
    line: HostLine;
    ticket: boolean;
    dropped: boolean;
  end;
  -- Software stops atomics on its word, stores, writes the invalidate
  -- register and waits for it to read done before atomics on the word resume
  SoftwareState: enum { SW_RUNNING, SW_STORED, SW_WAITING };

  Operation: record
    phase: OpPhase;
    kind: OpKind;
    word: Word;
    line: Line;
    operand: Value;
    result: Value;
    failed: boolean;
    -- ghost: position among arrivals to its host line
    sequence: Sequence;
  end;

  Stage: record
    busy: boolean;
    slot: Slot;
  end;

  CacheLine: record
    state: LineState;
    tag: HostLine;
    data: array[Offset] of Value;
    fill: FillState;
    draining: boolean;
    marked: boolean;
    opCount: SlotCount;
    writeCount: SlotCount;
  end;

var
  op: array[Slot] of Operation;
  inputQueue: array[InputIndex] of Slot;
  inputCount: InputCount;
  waitQueue: array[HostLine] of array[SlotIndex] of Slot;
  waitCount: array[HostLine] of SlotCount;
  execute1: Stage;
  execute2: Stage;
  writeback: Stage;
  cache: array[Line] of CacheLine;
  leastRecent: Line;
  writeQueue: array[SlotIndex] of Slot;
  writeQueueCount: SlotCount;

  -- Host memory and its other writers
  memory: array[Word] of Value;
  burst: array[Burst] of WriteBurst;
  writesLeft: BurstCount;
  bucketCount: array[Bucket] of BucketCount;
  softwareState: SoftwareState;
  storesLeft: 0..STORES;
  arrivalsLeft: 0..ATOMICS;
  errorsLeft: 0..ERRORS;

  -- Ghost serial order per word and per host line
  serial: array[Word] of Value;
  alternative: array[Word] of Value;
  lastWriter: array[Word] of Slot;
  arrived: array[HostLine] of Sequence;
  executed: array[HostLine] of Sequence;

  -- Ghost: write-throughs of operations issued before the last invalidation
  -- request that have not been answered
  dueWrites: SlotCount;

-- Address helpers

function HostLineOf(w: Word): HostLine;
begin
  if w < WORDS_PER_LINE then
    return 0;
  else
    return w - WORDS_PER_LINE + 1;
  end;
end;

function OffsetOf(w: Word): Offset;
begin
  if w < WORDS_PER_LINE then
    return w;
  else
    return 0;
  end;
end;

function WordAt(h: HostLine; o: Offset): Word;
begin
  if h = 0 then
    return o;
  else
    return WORDS_PER_LINE + h - 1;
  end;
end;

function WordExists(h: HostLine; o: Offset): boolean;
begin
  return h = 0 | o = 0;
end;

function Apply(k: OpKind; operand: Value): Value;
begin
  if k = OP_ADD then
    return (operand + 1) % VALUES;
  elsif operand = CAS_COMPARE then
    return CAS_SWAP;
  else
    return operand;
  end;
end;

-- Cache lookups

function Present(h: HostLine): boolean;
begin
  for l: Line do
    if cache[l].state != LINE_INVALID then
      if cache[l].tag = h then
        return true;
      end;
    end;
  end;
  return false;
end;

function LineOf(h: HostLine): Line;
begin
  for l: Line do
    if cache[l].state != LINE_INVALID then
      if cache[l].tag = h then
        return l;
      end;
    end;
  end;
  error "no line holds this host line";
end;

function FillsOutstanding(): SlotCount;
var
  n: SlotCount;
begin
  n := 0;
  for l: Line do
    if cache[l].state = LINE_FILLING then
      n := n + 1;
    end;
  end;
  return n;
end;

function BucketOf(h: HostLine): Bucket;
begin
  if h = HOST_LINES - 1 then
    return 1;
  else
    return 0;
  end;
end;

function LockCovers(h: HostLine): boolean;
begin
  for b: Burst do
    if (burst[b].phase = BURST_LOCK_WAIT | burst[b].phase = BURST_LOCKED
        | (burst[b].phase = BURST_WRITTEN & !burst[b].ticket))
       & burst[b].line = h then
      return true;
    end;
  end;
  return false;
end;

function LockGranted(h: HostLine): boolean;
begin
  for b: Burst do
    if (burst[b].phase = BURST_LOCKED
        | (burst[b].phase = BURST_WRITTEN & !burst[b].ticket))
       & burst[b].line = h then
      return true;
    end;
  end;
  return false;
end;

function HoldsGrant(b: Burst): boolean;
begin
  return burst[b].phase = BURST_LOCKED
       | burst[b].phase = BURST_TICKET
       | burst[b].phase = BURST_WRITTEN;
end;

function TicketsHeld(k: Bucket): BucketCount;
var
  n: BucketCount;
begin
  n := 0;
  for b: Burst do
    if HoldsGrant(b) & burst[b].ticket & BucketOf(burst[b].line) = k then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Every fill allocated and not yet issued closes its bucket
function BucketClosed(k: Bucket): boolean;
begin
  for l: Line do
    if cache[l].state = LINE_FILLING then
      if cache[l].fill = FILL_WAITING & BucketOf(cache[l].tag) = k then
        return true;
      end;
    end;
  end;
  return false;
end;

-- The oldest request that has not been granted, if any
function HeadBurst(): BurstCount;
begin
  for b: Burst do
    if burst[b].phase = BURST_REQUESTED | burst[b].phase = BURST_LOCK_WAIT then
      return b;
    end;
  end;
  return WRITES;
end;

-- New operations to a held host line wait as they would behind a fill
function Held(h: HostLine): boolean;
begin
  if LockCovers(h) then
    return true;
  end;
  if Present(h) then
    return cache[LineOf(h)].state = LINE_FILLING
         | cache[LineOf(h)].draining
         | (MARKED_LINE_HOLDS_OPS & cache[LineOf(h)].marked);
  end;
  return false;
end;

function Pending(): boolean;
begin
  return exists l: Line do cache[l].marked end;
end;

-- Every write-through and fill that the last request has to wait for is done
function InvalidationDue(): boolean;
begin
  return dueWrites = 0
       & forall l: Line do !(cache[l].marked & cache[l].state = LINE_FILLING) end;
end;

function Evictable(l: Line): boolean;
begin
  return cache[l].state = LINE_VALID
       & !cache[l].draining
       & cache[l].opCount = 0
       & cache[l].writeCount = 0;
end;

function LineIdle(l: Line): boolean;
begin
  return cache[l].opCount = 0 & cache[l].writeCount = 0;
end;

function Quiescent(): boolean;
begin
  for s: Slot do
    if op[s].phase != OP_FREE then
      return false;
    end;
  end;
  return arrivalsLeft = 0
       & (WRITE_LINES = 0
          | (writesLeft = 0 & forall b: Burst do burst[b].phase = BURST_DONE end))
       & softwareState = SW_RUNNING;
end;

-- Queues

procedure PushWait(h: HostLine; s: Slot);
begin
  waitQueue[h][waitCount[h]] := s;
  waitCount[h] := waitCount[h] + 1;
  op[s].phase := OP_WAITING;
end;

procedure PopWait(h: HostLine);
begin
  for i: SlotIndex do
    if i + 1 < waitCount[h] then
      waitQueue[h][i] := waitQueue[h][i + 1];
    end;
  end;
  waitCount[h] := waitCount[h] - 1;
  undefine waitQueue[h][waitCount[h]];
end;

procedure PopInput();
begin
  for i: InputIndex do
    if i + 1 < inputCount then
      inputQueue[i] := inputQueue[i + 1];
    end;
  end;
  inputCount := inputCount - 1;
  undefine inputQueue[inputCount];
end;

procedure PopWriteQueue();
begin
  for i: SlotIndex do
    if i + 1 < writeQueueCount then
      writeQueue[i] := writeQueue[i + 1];
    end;
  end;
  writeQueueCount := writeQueueCount - 1;
  undefine writeQueue[writeQueueCount];
end;

procedure Touch(l: Line);
begin
  for other: Line do
    if other != l then
      leastRecent := other;
    end;
  end;
end;

procedure Invalidate(l: Line);
begin
  if cache[l].state = LINE_FILLING then
    if cache[l].fill != FILL_WAITING then
      error "line invalidated while its fill is in flight";
    end;
  end;
  undefine cache[l];
  cache[l].state := LINE_INVALID;
  cache[l].draining := false;
  cache[l].marked := false;
  cache[l].opCount := 0;
  cache[l].writeCount := 0;
end;

-- Ghost serial order

procedure Serialize(s: Slot);
var
  w: Word;
  h: HostLine;
begin
  w := op[s].word;
  h := HostLineOf(w);

  -- Check the fetched value and the per-line order
  if op[s].operand != serial[w] then
    if isundefined(alternative[w]) then
      error "fetched value fits no serial order";
    elsif op[s].operand != alternative[w] then
      error "fetched value fits no serial order";
    end;
  end;
  if op[s].sequence != executed[h] then
    error "operations to one host line execute out of arrival order";
  end;
  executed[h] := executed[h] + 1;

  serial[w] := op[s].result;
  undefine alternative[w];
  lastWriter[w] := s;
end;

-- One clock cycle of the atomic unit

-- Choose the operation that enters lookup this cycle, replays first
procedure Lookup();
var
  found: boolean;
  fromInput: boolean;
  s: Slot;
  h: HostLine;
  l: Line;
  victim: Line;
  haveVictim: boolean;
begin
  found := false;
  fromInput := false;
  for candidate: HostLine do
    if !found & waitCount[candidate] > 0 & !Held(candidate) then
      found := true;
      h := candidate;
      s := waitQueue[candidate][0];
    end;
  end;
  if !found & inputCount > 0 then
    found := true;
    fromInput := true;
    s := inputQueue[0];
    h := HostLineOf(op[s].word);
  end;
  if !found then
    return;
  end;

  -- Held line, or older operations still waiting on it
  if Held(h) | (fromInput & waitCount[h] > 0) then
    if fromInput then
      PopInput();
      PushWait(h, s);
    end;
    return;
  end;

  if Present(h) then
    -- Hit: one bubble behind a dependent operation
    l := LineOf(h);
    if execute2.busy then
      if op[execute2.slot].word = op[s].word then
        return;
      end;
    end;
    if fromInput then
      PopInput();
    else
      PopWait(h);
    end;
    op[s].phase := OP_EXECUTE1;
    op[s].line := l;
    cache[l].opCount := cache[l].opCount + 1;
    Touch(l);
    execute1.busy := true;
    execute1.slot := s;
  else
    -- Miss: allocate a free line or the least recent evictable one
    if FillsOutstanding() >= FILLS then
      return;
    end;
    haveVictim := false;
    for candidate: Line do
      if cache[candidate].state = LINE_INVALID & !haveVictim then
        victim := candidate;
        haveVictim := true;
      end;
    end;
    if !haveVictim then
      if Evictable(leastRecent) then
        victim := leastRecent;
        haveVictim := true;
      else
        for candidate: Line do
          if Evictable(candidate) & !haveVictim then
            victim := candidate;
            haveVictim := true;
          end;
        end;
      end;
    end;
    if !haveVictim then
      return;
    end;

    Invalidate(victim);
    cache[victim].state := LINE_FILLING;
    cache[victim].tag := h;
    cache[victim].fill := FILL_WAITING;
    Touch(victim);
    if fromInput then
      PopInput();
      PushWait(h, s);
    end;
  end;
end;

procedure Cycle();
var
  s: Slot;
  l: Line;
  w: Word;
  b: Burst;
  h: HostLine;
  k: Bucket;
  due: boolean;
begin
  -- Read operand, forwarded from writeback on the same word
  if execute1.busy then
    s := execute1.slot;
    l := op[s].line;
    w := op[s].word;
    if cache[l].state != LINE_VALID | cache[l].tag != HostLineOf(w) then
      error "operand read from a line that is not valid";
    end;
    op[s].operand := cache[l].data[OffsetOf(w)];
    if writeback.busy then
      if op[writeback.slot].word = w then
        op[s].operand := op[writeback.slot].result;
      end;
    end;
  end;

  -- Compute
  if execute2.busy then
    s := execute2.slot;
    op[s].result := Apply(op[s].kind, op[s].operand);
    Serialize(s);
  end;

  -- Write the cache and issue the write-through
  if writeback.busy then
    s := writeback.slot;
    l := op[s].line;
    cache[l].data[OffsetOf(op[s].word)] := op[s].result;
    cache[l].opCount := cache[l].opCount - 1;
    cache[l].writeCount := cache[l].writeCount + 1;
    writeQueue[writeQueueCount] := s;
    writeQueueCount := writeQueueCount + 1;
    op[s].phase := OP_WRITE_THROUGH;
  end;

  -- Advance the pipeline
  writeback := execute2;
  if writeback.busy then
    op[writeback.slot].phase := OP_WRITEBACK;
  end;
  execute2 := execute1;
  if execute2.busy then
    op[execute2.slot].phase := OP_EXECUTE2;
  end;
  undefine execute1;
  execute1.busy := false;

  -- Decide or grant the oldest request. A block with no line, fill or work
  -- in an open bucket with room takes a ticket, any other block a lock.
  if HeadBurst() < WRITES then
    b := HeadBurst();
    h := burst[b].line;
    k := BucketOf(h);
    if burst[b].phase = BURST_REQUESTED then
      if (TICKET_SEES_FILLS & !Present(h))
         | (!TICKET_SEES_FILLS & !(Present(h) & cache[LineOf(h)].state = LINE_VALID)) then
        if FILL_CLOSES_BUCKET & BucketClosed(k) then
          burst[b].phase := BURST_LOCK_WAIT;
        elsif bucketCount[k] < BUCKET_MAX | !OVERFLOW_HOLDS_WRITER then
          bucketCount[k] := bucketCount[k] + 1;
          burst[b].ticket := true;
          burst[b].phase := BURST_TICKET;
        end;
      else
        burst[b].phase := BURST_LOCK_WAIT;
      end;
    end;

    -- Grant a lock once the line is quiet and not filling, and invalidate it
    if burst[b].phase = BURST_LOCK_WAIT then
      if Present(h) then
        l := LineOf(h);
        if cache[l].state = LINE_VALID & LineIdle(l) then
          Invalidate(l);
          burst[b].phase := BURST_LOCKED;
        elsif cache[l].state = LINE_FILLING & LineIdle(l) & !GRANT_WAITS_FOR_FILLS then
          burst[b].phase := BURST_LOCKED;
        end;
      else
        burst[b].phase := BURST_LOCKED;
      end;
    end;
  end;

  -- Invalidate a line after an error or an invalidation request once its
  -- work has drained and its fill has returned
  due := Pending() & InvalidationDue();
  for d: Line do
    if cache[d].draining & LineIdle(d) then
      Invalidate(d);
    elsif cache[d].marked & cache[d].state = LINE_VALID
          & (LineIdle(d) | (!MARK_WAITS_FOR_WRITES & cache[d].opCount = 0)) then
      Invalidate(d);
    end;
  end;
  if due & Pending() then
    error "invalidation outlasts the write-throughs and fills it waits for";
  end;

  -- Issue fills unless a granted lock covers their line or their bucket
  -- holds tickets
  for f: Line do
    if cache[f].state = LINE_FILLING then
      if cache[f].fill = FILL_WAITING then
        k := BucketOf(cache[f].tag);
        if !(FILL_WAITS_FOR_BUCKET & bucketCount[k] != 0)
           & !(FILL_WAITS_ONLY_FOR_GRANTED & LockGranted(cache[f].tag))
           & !(!FILL_WAITS_ONLY_FOR_GRANTED & LockCovers(cache[f].tag)) then
          cache[f].fill := FILL_ISSUED;
        end;
      end;
    end;
  end;

  Lookup();
end;

procedure Reset();
begin
  undefine op;
  for s: Slot do
    op[s].phase := OP_FREE;
  end;
  undefine inputQueue;
  inputCount := 0;
  undefine waitQueue;
  for h: HostLine do
    waitCount[h] := 0;
    arrived[h] := 0;
    executed[h] := 0;
  end;
  undefine execute1;
  undefine execute2;
  undefine writeback;
  execute1.busy := false;
  execute2.busy := false;
  writeback.busy := false;
  undefine cache;
  for l: Line do
    cache[l].state := LINE_INVALID;
    cache[l].draining := false;
    cache[l].marked := false;
    cache[l].opCount := 0;
    cache[l].writeCount := 0;
  end;
  leastRecent := 0;
  undefine writeQueue;
  writeQueueCount := 0;
  for w: Word do
    memory[w] := 0;
    serial[w] := 0;
  end;
  undefine alternative;
  undefine lastWriter;
  undefine burst;
  for b: Burst do
    burst[b].phase := BURST_IDLE;
    burst[b].ticket := false;
    burst[b].dropped := false;
  end;
  writesLeft := WRITES;
  for k: Bucket do
    bucketCount[k] := 0;
  end;
  softwareState := SW_RUNNING;
  storesLeft := STORES;
  dueWrites := 0;
  arrivalsLeft := ATOMICS;
  errorsLeft := ERRORS;
end;

startstate "reset"
begin
  Reset();
end;

rule "clock"
  true
==>
begin
  Cycle();
end;

-- Atomics arrive from any initiator, in any mix

ruleset s: Slot; w: Word; k: OpKind do
  rule "atomic arrives"
    arrivalsLeft > 0
    & op[s].phase = OP_FREE
    & inputCount < INPUT_DEPTH
    & !(w = STORE_WORD & softwareState != SW_RUNNING)
  ==>
  var
    h: HostLine;
  begin
    h := HostLineOf(w);
    op[s].phase := OP_INPUT;
    op[s].kind := k;
    op[s].word := w;
    op[s].failed := false;
    op[s].sequence := arrived[h];
    arrived[h] := arrived[h] + 1;
    inputQueue[inputCount] := s;
    inputCount := inputCount + 1;
    arrivalsLeft := arrivalsLeft - 1;
  end;
end;

-- Host memory

-- A fill read is served at any time, so it can pass pending writes
ruleset l: Line do
  rule "fill read is served"
    cache[l].state = LINE_FILLING & cache[l].fill = FILL_ISSUED
  ==>
  begin
    for o: Offset do
      if WordExists(cache[l].tag, o) then
        cache[l].data[o] := memory[WordAt(cache[l].tag, o)];
      end;
    end;
    cache[l].fill := FILL_SERVED;
  end;

  rule "fill data returns"
    cache[l].state = LINE_FILLING & cache[l].fill = FILL_SERVED
  ==>
  begin
    cache[l].state := LINE_VALID;
    undefine cache[l].fill;
  end;

  -- The oldest waiter fails, and the others refill
  rule "fill returns an error"
    cache[l].state = LINE_FILLING & cache[l].fill = FILL_SERVED & errorsLeft > 0
  ==>
  var
    h: HostLine;
    s: Slot;
  begin
    if !LineIdle(l) then
      error "fill error on a line with work outstanding";
    end;
    errorsLeft := errorsLeft - 1;
    h := cache[l].tag;
    s := waitQueue[h][0];
    PopWait(h);
    if op[s].sequence != executed[h] then
      error "operations to one host line complete out of arrival order";
    end;
    executed[h] := executed[h] + 1;
    undefine op[s];
    op[s].phase := OP_FREE;
    cache[l].fill := FILL_WAITING;
    Invalidate(l);
  end;
end;

ruleset injectError: boolean do
  rule "write-through completes in order"
    writeQueueCount > 0
    & (!injectError | errorsLeft > 0)
  ==>
  var
    s: Slot;
    w: Word;
    l: Line;
  begin
    s := writeQueue[0];
    PopWriteQueue();
    w := op[s].word;
    l := op[s].line;
    cache[l].writeCount := cache[l].writeCount - 1;
    if dueWrites > 0 then
      dueWrites := dueWrites - 1;
    end;

    if injectError then
      -- The update may be lost if nothing later on the word carried it
      errorsLeft := errorsLeft - 1;
      op[s].failed := true;
      cache[l].draining := true;
      if !isundefined(lastWriter[w]) then
        if lastWriter[w] = s then
          alternative[w] := op[s].operand;
        end;
      end;
    else
      memory[w] := op[s].result;
    end;

    -- Release the response
    if !isundefined(lastWriter[w]) then
      if lastWriter[w] = s then
        undefine lastWriter[w];
      end;
    end;
    undefine op[s];
    op[s].phase := OP_FREE;
  end;
end;

-- Writers and the coherence interlock. Bursts are requested in order, to
-- any host line, and write it whole.

ruleset b: Burst; h: HostLine do
  rule "writer requests a burst"
    h < WRITE_LINES
    & burst[b].phase = BURST_IDLE
    & writesLeft = WRITES - b
  ==>
  begin
    burst[b].phase := BURST_REQUESTED;
    burst[b].line := h;
    burst[b].ticket := false;
    burst[b].dropped := false;
    writesLeft := writesLeft - 1;
  end;
end;

-- A fill read must not be served, or returned, under a granted write
procedure CheckNoFillUnder(h: HostLine);
begin
  if Present(h) then
    if cache[LineOf(h)].state = LINE_FILLING & cache[LineOf(h)].fill != FILL_WAITING then
      error "fill returns data older than a granted write";
    end;
  end;
end;

ruleset b: Burst; v: Value do
  rule "burst data lands"
    (burst[b].phase = BURST_LOCKED | burst[b].phase = BURST_TICKET)
    & !burst[b].dropped
  ==>
  var
    h: HostLine;
  begin
    h := burst[b].line;
    CheckNoFillUnder(h);
    for o: Offset do
      if WordExists(h, o) then
        memory[WordAt(h, o)] := v;
        serial[WordAt(h, o)] := v;
        undefine alternative[WordAt(h, o)];
        undefine lastWriter[WordAt(h, o)];
      end;
    end;
    burst[b].phase := BURST_WRITTEN;
  end;
end;

procedure ReturnGrant(b: Burst);
var
  k: Bucket;
begin
  if !HoldsGrant(b) then
    error "grant returned twice";
  end;
  if burst[b].ticket then
    k := BucketOf(burst[b].line);
    if bucketCount[k] = 0 then
      error "grant returned twice";
    end;
    bucketCount[k] := bucketCount[k] - 1;
  end;
  burst[b].phase := BURST_DONE;
end;

ruleset b: Burst do
  rule "write response returns the grant"
    burst[b].phase = BURST_WRITTEN
  ==>
  begin
    ReturnGrant(b);
  end;

  -- A request cannot be withdrawn, so a burst dropped before its grant is
  -- returned as soon as it is granted
  rule "writer drops a burst"
    DROPS
    & (burst[b].phase = BURST_REQUESTED | burst[b].phase = BURST_LOCK_WAIT
     | burst[b].phase = BURST_LOCKED | burst[b].phase = BURST_TICKET)
    & !burst[b].dropped
  ==>
  begin
    burst[b].dropped := true;
  end;

  rule "dropped burst returns its grant"
    (burst[b].phase = BURST_LOCKED | burst[b].phase = BURST_TICKET)
    & burst[b].dropped
  ==>
  begin
    if DROP_RETURNS_GRANT then
      ReturnGrant(b);
    else
      burst[b].phase := BURST_DONE;
    end;
  end;
end;

-- Software store and invalidation

-- A second store may come while the first invalidation is pending
ruleset v: Value do
  rule "processor stores to a word atomics have left"
    storesLeft > 0
    & (softwareState = SW_RUNNING | softwareState = SW_WAITING)
    & forall s: Slot do op[s].phase = OP_FREE | op[s].word != STORE_WORD end
  ==>
  begin
    storesLeft := storesLeft - 1;
    memory[STORE_WORD] := v;
    serial[STORE_WORD] := v;
    undefine alternative[STORE_WORD];
    undefine lastWriter[STORE_WORD];
    softwareState := SW_STORED;
  end;
end;

-- Mark every line that holds data or whose fill is in flight. The bound runs
-- from this request, over the write-throughs of the operations issued so far.
rule "software writes the invalidate register"
  softwareState = SW_STORED
==>
begin
  if REQUEST_WHILE_PENDING_MARKS | !Pending() then
    for l: Line do
      if cache[l].state = LINE_VALID
         | (MARK_FILLS_IN_FLIGHT & cache[l].state = LINE_FILLING
            & cache[l].fill != FILL_WAITING) then
        cache[l].marked := true;
      end;
    end;
  end;
  dueWrites := writeQueueCount
             + (execute1.busy ? 1 : 0)
             + (execute2.busy ? 1 : 0)
             + (writeback.busy ? 1 : 0);
  softwareState := SW_WAITING;
end;

rule "software reads the invalidation done"
  softwareState = SW_WAITING & !Pending()
==>
begin
  softwareState := SW_RUNNING;
end;

rule "all work done"
  Quiescent()
==>
begin
  for w: Word do
    if memory[w] != serial[w] then
      if isundefined(alternative[w]) then
        error "host memory does not end with the last serial value";
      elsif memory[w] != alternative[w] then
        error "host memory does not end with the last serial value";
      end;
    end;
  end;
  Reset();
end;

-- Ownership

invariant "at most one line per host line"
  forall a: Line do
    forall b: Line do
      (a != b & cache[a].state != LINE_INVALID & cache[b].state != LINE_INVALID)
        -> cache[a].tag != cache[b].tag
    end
  end;

invariant "no valid line inside a granted interlock"
  forall b: Burst do
    (burst[b].phase = BURST_LOCKED | burst[b].phase = BURST_TICKET)
      -> forall l: Line do
           !(cache[l].state = LINE_VALID & cache[l].tag = burst[b].line)
         end
  end;

-- A granted lock or ticket excludes fills, operations and write-throughs
-- of its host line until its data has landed
invariant "granted write owns its host line"
  forall b: Burst do
    (burst[b].phase = BURST_LOCKED | burst[b].phase = BURST_TICKET)
      -> forall l: Line do
           (cache[l].state != LINE_INVALID & cache[l].tag = burst[b].line)
             -> (LineIdle(l)
                 & !(cache[l].state = LINE_FILLING & cache[l].fill != FILL_WAITING))
         end
  end;

invariant "bucket count equals the tickets held"
  forall k: Bucket do
    bucketCount[k] = TicketsHeld(k)
  end;

invariant "no fill reads a host line under an outstanding write-through"
  forall l: Line do
    (cache[l].state = LINE_FILLING & cache[l].fill != FILL_WAITING)
      -> forall i: SlotIndex do
           i < writeQueueCount -> HostLineOf(op[writeQueue[i]].word) != cache[l].tag
         end
  end;

invariant "only allocated lines are marked, never one whose fill waits to issue"
  forall l: Line do
    cache[l].marked
      -> (cache[l].state = LINE_VALID
          | (cache[l].state = LINE_FILLING & cache[l].fill != FILL_WAITING))
  end;

invariant "bucket count within its limit"
  forall k: Bucket do
    bucketCount[k] <= BUCKET_MAX
  end;

-- Counts

invariant "operation count matches the pipeline"
  forall l: Line do
    cache[l].opCount =
      (execute1.busy & op[execute1.slot].line = l ? 1 : 0)
      + (execute2.busy & op[execute2.slot].line = l ? 1 : 0)
      + (writeback.busy & op[writeback.slot].line = l ? 1 : 0)
  end;

-- Progress

liveness "all work can drain"
  !CHECK_PROGRESS | Quiescent();

-- Posts, answers, trigger slots, counts and records

const
  QUEUES: 2;
  NODES: 2;
  OPS: 3;
  COMMANDS: 4;
  TRIGGER_SLOTS: 1;
  MAX_THRESHOLD: 1;
  FAILURES: 0;

  -- Places in front of the counter unit, and posts open from their decision
  -- to the decision of their answer. Three open posts never hold a post.
  COUNTER_PATH: 2;
  OPEN_POSTS: 3;

  -- False gives the earlier rule, in which a post that finds no free
  -- trigger slot waits at the head of its queue.
  POST_FAILS_WITHOUT_SLOT: true;

  -- False lets a fence or quiet take effect while an earlier post of its
  -- queue is still unanswered.
  WAIT_FOR_ANSWERS: true;

  -- False answers a post released at once as soon as the counter unit
  -- releases it, and sends the release through the path of list releases.
  RELEASE_ANSWERS_POST: true;

  -- False decides a list release of a queue whose fence has switched counts
  -- against the table alone.
  SWITCHED_FENCE_HOLDS_RELEASES: true;

  -- False stops list releases while a counter command waits in the decision
  -- stage's input register for room in front of the counter unit.
  RELEASES_PASS_HELD_INPUT: true;

  -- True keeps a counter's release run going until the ordering unit has
  -- taken its last release, as a run longer than the front end's release
  -- buffer does.
  RUN_ENDS_AT_TAKE: false;

  -- Records that may follow their retirements, and completions in the
  -- decision stage's completion FIFO
  RECORDS: 3;
  OWN_COMPLETIONS: 2;

  -- False sends a drained quiet or fence to the reports as soon as it is
  -- offered to the merge, ahead of the records still owed for operations
  -- that retired before it.
  DONE_COUNTS_RECORDS_AHEAD: true;

  -- False lets a quiet or fence that completes at once in the decision stage
  -- leave the completion FIFO ahead of the records still owed for operations
  -- that retired before its decision.
  AT_ONCE_COUNTS_RECORDS_AHEAD: true;

type
  Queue: scalarset(QUEUES);
  Node: scalarset(NODES);
  OpId: scalarset(OPS);
  CmdId: scalarset(COMMANDS);
  Count: 0..OPS;
  Budget: 0..COMMANDS;
  Select: 0..1;
  Threshold: 0..MAX_THRESHOLD;
  RingPos: 0..(COMMANDS - 1);
  RingCount: 0..COMMANDS;
  PathPos: 0..(COUNTER_PATH - 1);
  PathCount: 0..COUNTER_PATH;
  AnswerPos: 0..(OPS - 1);
  AnswerCount: 0..OPS;
  SlotCount: 0..TRIGGER_SLOTS;
  RecordPos: 0..(RECORDS - 1);
  RecordCount: 0..RECORDS;
  OwnPos: 0..(OWN_COMPLETIONS - 1);
  OwnCount: 0..OWN_COMPLETIONS;

  OpKind: enum { OP_PUT, OP_TRIGGERED };

  -- Where an operation is, from command to retirement
  Phase: enum {
    PH_IDLE,
    PH_RING,
    -- post on its way to the counter unit or waiting at its input
    PH_POSTED,
    PH_STORED,
    -- release at once in the answer buffer
    PH_ANSWERED,
    -- release on the path of list releases
    PH_RELEASED,
    PH_PARKED,
    PH_ISSUED,
    PH_ACTIVE
  };

  CmdKind: enum { CMD_OP, CMD_POST, CMD_ADD, CMD_FENCE, CMD_QUIET };
  CmdPhase: enum { CMD_FREE, CMD_RING, CMD_DONE };

  -- What the head of a queue waits for
  WaitKind: enum {
    WAIT_NONE,
    -- blocked put behind a fenced entry
    WAIT_ENTRY,
    -- parked put
    WAIT_PARKED,
    -- blocked fence or quiet with a post of its queue unanswered
    WAIT_ANSWERS,
    -- blocked post without a trigger slot, earlier rule only
    WAIT_SLOT,
    -- blocked whole-queue wait, switched or not
    WAIT_WHOLE_BLOCKED,
    -- parked whole-queue wait
    WAIT_WHOLE_PARKED
  };

  CounterMsgKind: enum { CTR_POST, CTR_ADD };
  PacketKind: enum { PKT_NONE, PKT_REQUEST, PKT_ACK };

  Operation: record
    phase: Phase;
    kind: OpKind;
    queue: Queue;
    node: Node;
    -- a put whose success adds one to the counter
    counts: boolean;
    threshold: Threshold;
    -- the outstanding count it joined
    select: Select;
    tracked: boolean;
    -- parked for a drain of its queue's other count, not for its entry
    drain: boolean;
    -- entry operations ahead of it, or 1 until the count it waits on for a
    -- drain first reads zero
    ahead: Count;
    waitSelect: Select;
    -- released from a counter's list after being stored
    late: boolean;
    -- ghost state for the checks
    settled: boolean;
    preFence: boolean;
    after: array[OpId] of boolean;
  end;

  Command: record
    phase: CmdPhase;
    kind: CmdKind;
    queue: Queue;
    p: OpId;
  end;

  CounterMsg: record
    kind: CounterMsgKind;
    p: OpId;
  end;

  QueueState: record
    -- untaken commands in ring order, the head at the decision stage
    ring: array[RingPos] of CmdId;
    length: RingCount;
    wait: WaitKind;
    waitSwitched: boolean;
    waitSelect: Select;
    -- destination table of one entry
    entryNode: Node;
    entryCount: Count;
    entryFenced: boolean;
    -- a fence acted while an operation waited on the entry
    entryRefenced: boolean;
    overflow: boolean;
    -- two outstanding counts and the select of the current one
    count: array[Select] of Count;
    current: Select;
    fenceSwitched: boolean;
    headDone: boolean;
    postsUnanswered: Count;
    -- ghost: the whole-queue wait that switched and has not completed
    switchOpen: boolean;
    switchQuiet: boolean;
    needs: array[OpId] of boolean;
    -- ghost: records of the operations it waited for that are still ahead
    switchRecords: RecordCount;
    -- ghost: records of the queue not yet taken by the merge
    unreported: RecordCount;
  end;

  Packet: record
    kind: PacketKind;
    node: Node;
  end;

  -- Completion record of a retired operation, on its way to the merge
  RecordEntry: record
    queue: Queue;
    -- a successful put that adds one to the counter
    counts: boolean;
    -- ghost: records of the same queue ahead of it
    ahead: RecordCount;
  end;

  -- Completion of a quiet or fence in the decision stage's completion FIFO
  OwnCompletion: record
    queue: Queue;
    -- records that must pass first, noted when it enters the FIFO
    wait: RecordCount;
    -- ghost: records that it waited for still ahead of it
    before: RecordCount;
  end;

var
  budget: Budget;
  cmd: array[CmdId] of Command;
  op: array[OpId] of Operation;
  queue: array[Queue] of QueueState;
  -- a counter command of this queue waits in the decision stage's input
  -- register for room on the counter command path
  inputHeld: boolean;
  inputQueue: Queue;
  -- counter commands and posts in decision order
  path: array[PathPos] of CounterMsg;
  pathLength: PathCount;
  -- releases at once, in the order the counter unit answered them
  answers: array[AnswerPos] of OpId;
  answersLength: AnswerCount;
  -- the counter's success count, held at the highest threshold
  counterValue: Threshold;
  -- trigger slot credits of the ordering unit
  credits: SlotCount;
  -- trigger slots of the counter unit that are free or being recycled
  slotsFree: SlotCount;
  slotsRecycling: SlotCount;
  net: array[OpId] of Packet;
  transportFailed: array[Node] of boolean;
  notice: array[Node] of boolean;
  failedMap: array[Node] of boolean;
  failures: 0..FAILURES;
  sweepActive: boolean;
  sweepNode: Node;
  sweepPending: array[OpId] of boolean;
  -- records in retirement order, the head at the merge
  records: array[RecordPos] of RecordEntry;
  recordCount: RecordCount;
  -- the decision stage's completion FIFO
  own: array[OwnPos] of OwnCompletion;
  ownLength: OwnCount;
  -- a drained quiet or fence offered to the merge, and the records that
  -- must pass before it
  doneValid: boolean;
  doneQueue: Queue;
  doneAhead: RecordCount;

-- Helpers

function IsLive(p: OpId): boolean;
begin
  return op[p].phase != PH_IDLE;
end;

-- Counted in an outstanding count of its queue
function IsCounted(p: OpId): boolean;
begin
  return op[p].phase = PH_PARKED | op[p].phase = PH_ISSUED | op[p].phase = PH_ACTIVE;
end;

-- Ordered in its queue: counted, or a post that may yet be answered with a
-- release that takes its place
function IsOrdered(p: OpId): boolean;
begin
  return IsCounted(p) | op[p].phase = PH_POSTED | op[p].phase = PH_ANSWERED
       | (op[p].phase = PH_RELEASED & !op[p].late);
end;

function EntryBlocks(q: Queue; n: Node): boolean;
begin
  return queue[q].entryCount > 0 & queue[q].entryNode = n & queue[q].entryFenced;
end;

function EntryHasWaiter(q: Queue): boolean;
begin
  for p: OpId do
    if op[p].phase = PH_PARKED then
      if op[p].queue = q & op[p].tracked then
        return true;
      end;
    end;
  end;
  return false;
end;

function SweepBusy(): boolean;
begin
  for p: OpId do
    if sweepPending[p] then
      return true;
    end;
  end;
  return false;
end;

-- A release run of the counter is in progress
function RunActive(): boolean;
begin
  for p: OpId do
    if op[p].phase = PH_STORED then
      if op[p].threshold <= counterValue then
        return true;
      end;
    end;
    if RUN_ENDS_AT_TAKE & op[p].phase = PH_RELEASED then
      return true;
    end;
  end;
  return false;
end;

-- Ghost ordering bookkeeping

-- Record which earlier writes this operation must land behind
procedure CaptureAfter(p: OpId);
begin
  for i: OpId do
    op[p].after[i] := false;
    if i != p & IsLive(i) then
      if op[i].queue = op[p].queue & op[i].node = op[p].node
       & op[i].preFence & !op[i].settled then
        op[p].after[i] := true;
      end;
    end;
  end;
end;

procedure ForgetPredecessor(p: OpId);
begin
  for i: OpId do
    if IsLive(i) then
      op[i].after[p] := false;
    end;
  end;
end;

procedure ForgetForWaits(p: OpId);
begin
  for q: Queue do
    if queue[q].switchOpen then
      queue[q].needs[p] := false;
    end;
  end;
end;

procedure Settle(p: OpId);
begin
  op[p].settled := true;
  ForgetPredecessor(p);
end;

-- Everything of the queue ordered so far is now before its fence
procedure MarkPreFence(q: Queue);
begin
  for p: OpId do
    if IsLive(p) then
      if op[p].queue = q & IsOrdered(p) then
        op[p].preFence := true;
      end;
    end;
  end;
end;

procedure CaptureNeeds(q: Queue);
begin
  for p: OpId do
    queue[q].needs[p] := false;
    if IsLive(p) then
      if op[p].queue = q & IsOrdered(p) then
        queue[q].needs[p] := true;
      end;
    end;
  end;
end;

procedure CheckQuiet(q: Queue);
begin
  for p: OpId do
    if queue[q].needs[p] then
      error "quiet completes before an earlier operation of its queue";
    end;
  end;
end;

procedure CloseSwitch(q: Queue);
begin
  if queue[q].switchQuiet then
    CheckQuiet(q);
  end;
  queue[q].switchOpen := false;
  undefine queue[q].switchQuiet;
  undefine queue[q].needs;
  undefine queue[q].switchRecords;
end;

-- Records up to the last one of the queue
function RecordsThroughLast(q: Queue): RecordCount;
var
  c: RecordCount;
begin
  c := 0;
  for i: RecordPos do
    if i < recordCount then
      if records[i].queue = q then
        c := i + 1;
      end;
    end;
  end;
  return c;
end;

procedure CheckRecordsBefore(before: RecordCount);
begin
  if before != 0 then
    error "a quiet or fence is reported before the record of an operation it waited for";
  end;
end;

-- Fabric

procedure Send(k: PacketKind; p: OpId; n: Node);
begin
  if net[p].kind != PKT_NONE then
    error "second packet in flight for one tag";
  end;
  net[p].kind := k;
  net[p].node := n;
end;

procedure Drop(p: OpId);
begin
  undefine net[p];
  net[p].kind := PKT_NONE;
end;

-- Commands

procedure Finish(c: CmdId);
var
  q: Queue;
begin
  if cmd[c].phase != CMD_RING then
    error "command takes effect twice";
  end;
  q := cmd[c].queue;
  if queue[q].length = 0 | queue[q].ring[0] != c then
    error "a command is taken out of ring order";
  end;
  for i: RingPos do
    if i + 1 < queue[q].length then
      queue[q].ring[i] := queue[q].ring[i + 1];
    end;
  end;
  undefine queue[q].ring[queue[q].length - 1];
  queue[q].length := queue[q].length - 1;
  undefine cmd[c];
  cmd[c].phase := CMD_DONE;
end;

procedure SendToCounter(k: CounterMsgKind);
begin
  if pathLength = COUNTER_PATH then
    error "counter command path overflows";
  end;
  path[pathLength].kind := k;
  pathLength := pathLength + 1;
end;

-- Ordering unit

procedure JoinCount(p: OpId);
var
  q: Queue;
begin
  q := op[p].queue;
  op[p].select := queue[q].current;
  queue[q].count[queue[q].current] := queue[q].count[queue[q].current] + 1;
end;

-- Take the destination's entry or a free one, or mark the table overflowed
procedure TakeEntry(p: OpId);
var
  q: Queue;
  n: Node;
begin
  q := op[p].queue;
  n := op[p].node;
  if queue[q].entryCount > 0 & queue[q].entryNode = n then
    op[p].tracked := true;
    queue[q].entryCount := queue[q].entryCount + 1;
  elsif queue[q].entryCount = 0 then
    queue[q].entryNode := n;
    queue[q].entryCount := 1;
    queue[q].entryFenced := false;
    queue[q].entryRefenced := false;
    op[p].tracked := true;
  else
    queue[q].overflow := true;
    op[p].tracked := false;
  end;
end;

-- Count an operation in the table, and issue it or park it behind its
-- fenced entry
procedure EnterTable(p: OpId);
var
  q: Queue;
begin
  q := op[p].queue;
  op[p].drain := false;
  if EntryBlocks(q, op[p].node) then
    op[p].ahead := queue[q].entryCount;
    op[p].phase := PH_PARKED;
  else
    op[p].phase := PH_ISSUED;
  end;
  TakeEntry(p);
end;

procedure ApplyFence(q: Queue);
begin
  if queue[q].entryCount > 0 then
    queue[q].entryFenced := true;
    if EntryHasWaiter(q) then
      queue[q].entryRefenced := true;
    end;
  end;
  MarkPreFence(q);
end;

-- Retire one operation through the completion merge
procedure Retire(p: OpId; success: boolean);
var
  q: Queue;
begin
  if !(op[p].phase = PH_ISSUED | op[p].phase = PH_ACTIVE) then
    error "operation completes from a state that cannot complete";
  end;
  if net[p].kind != PKT_NONE then
    error "operation completes while its packet is still in the fabric";
  end;
  if success & !op[p].settled then
    error "operation completes before its write landed";
  end;

  -- Lower the counts it joined
  q := op[p].queue;
  if op[p].tracked then
    queue[q].entryCount := queue[q].entryCount - 1;
    for i: OpId do
      if op[i].phase = PH_PARKED then
        if op[i].queue = q & op[i].tracked & !op[i].drain then
          if op[i].ahead = 0 then
            error "retirement of an entry finds a parked operation with nothing ahead";
          end;
          op[i].ahead := op[i].ahead - 1;
        end;
      end;
    end;
    if queue[q].entryCount = 0 then
      queue[q].entryFenced := false;
      queue[q].entryRefenced := false;
      undefine queue[q].entryNode;
    end;
  end;
  queue[q].count[op[p].select] := queue[q].count[op[p].select] - 1;

  -- A release parked for the drain stops counting at zero, because its
  -- select becomes current again at the next switch
  if queue[q].count[op[p].select] = 0 then
    for i: OpId do
      if op[i].phase = PH_PARKED then
        if op[i].queue = q & op[i].drain & op[i].ahead > 0 then
          if op[i].waitSelect = op[p].select then
            op[i].ahead := 0;
            undefine op[i].waitSelect;
          end;
        end;
      end;
    end;
  end;

  -- Queue the record behind the records of earlier retirements
  if recordCount = RECORDS then
    error "a retirement finds no room for its record";
  end;
  records[recordCount].queue := q;
  records[recordCount].counts := success & op[p].counts;
  records[recordCount].ahead := queue[q].unreported;
  recordCount := recordCount + 1;
  queue[q].unreported := queue[q].unreported + 1;
  if queue[q].switchOpen then
    if queue[q].needs[p] then
      queue[q].switchRecords := recordCount;
    end;
  end;

  -- Free the tag
  if !op[p].settled then
    ForgetPredecessor(p);
  end;
  ForgetForWaits(p);
  undefine op[p];
  op[p].phase := PH_IDLE;
end;

-- A quiet or fence that completes at once enters the completion FIFO
procedure CompleteAtOnce(q: Queue; before: RecordCount);
begin
  if ownLength = OWN_COMPLETIONS | doneValid then
    error "the decision stage completes while its completion FIFO cannot take it";
  end;
  own[ownLength].queue := q;
  own[ownLength].wait := AT_ONCE_COUNTS_RECORDS_AHEAD ? recordCount : 0;
  own[ownLength].before := before;
  ownLength := ownLength + 1;
end;

-- A post that never issues gives back its tag
procedure Discard(p: OpId);
begin
  ForgetPredecessor(p);
  ForgetForWaits(p);
  undefine op[p];
  op[p].phase := PH_IDLE;
end;

function Quiescent(): boolean;
begin
  for p: OpId do
    if IsLive(p) & !(op[p].phase = PH_STORED & op[p].threshold > counterValue) then
      return false;
    end;
  end;
  for q: Queue do
    if queue[q].length != 0 | queue[q].wait != WAIT_NONE then
      return false;
    end;
  end;
  for n: Node do
    if notice[n] then
      return false;
    end;
  end;
  return budget = 0 & !sweepActive & pathLength = 0 & answersLength = 0
       & !inputHeld & recordCount = 0 & ownLength = 0 & !doneValid;
end;

startstate "reset"
begin
  undefine cmd;
  for c: CmdId do
    cmd[c].phase := CMD_FREE;
  end;
  undefine op;
  for p: OpId do
    op[p].phase := PH_IDLE;
  end;
  undefine queue;
  for q: Queue do
    queue[q].length := 0;
    queue[q].wait := WAIT_NONE;
    queue[q].entryCount := 0;
    queue[q].entryFenced := false;
    queue[q].entryRefenced := false;
    queue[q].overflow := false;
    queue[q].count[0] := 0;
    queue[q].count[1] := 0;
    queue[q].current := 0;
    queue[q].fenceSwitched := false;
    queue[q].headDone := false;
    queue[q].postsUnanswered := 0;
    queue[q].switchOpen := false;
    queue[q].unreported := 0;
  end;
  undefine records;
  recordCount := 0;
  undefine own;
  ownLength := 0;
  doneValid := false;
  undefine doneQueue;
  undefine doneAhead;
  undefine path;
  pathLength := 0;
  undefine answers;
  answersLength := 0;
  counterValue := 0;
  credits := TRIGGER_SLOTS;
  slotsFree := TRIGGER_SLOTS;
  slotsRecycling := 0;
  undefine net;
  for p: OpId do
    net[p].kind := PKT_NONE;
    sweepPending[p] := false;
  end;
  for n: Node do
    transportFailed[n] := false;
    notice[n] := false;
    failedMap[n] := false;
  end;
  budget := COMMANDS;
  inputHeld := false;
  undefine inputQueue;
  failures := 0;
  sweepActive := false;
  undefine sweepNode;
end;

-- Software writes commands

procedure Append(q: Queue; c: CmdId; k: CmdKind);
begin
  cmd[c].phase := CMD_RING;
  cmd[c].kind := k;
  cmd[c].queue := q;
  queue[q].ring[queue[q].length] := c;
  queue[q].length := queue[q].length + 1;
  budget := budget - 1;
end;

procedure NewOperation(p: OpId; q: Queue; n: Node; k: OpKind);
begin
  op[p].phase := PH_RING;
  op[p].kind := k;
  op[p].queue := q;
  op[p].node := n;
  op[p].settled := false;
  op[p].preFence := false;
  for i: OpId do
    op[p].after[i] := false;
  end;
end;

ruleset q: Queue; c: CmdId; n: Node; p: OpId; counts: boolean do
  rule "software writes a put"
    budget > 0 & cmd[c].phase = CMD_FREE & op[p].phase = PH_IDLE
  ==>
  begin
    Append(q, c, CMD_OP);
    cmd[c].p := p;
    NewOperation(p, q, n, OP_PUT);
    op[p].counts := counts;
  end;
end;

ruleset q: Queue; c: CmdId; n: Node; p: OpId; t: Threshold do
  rule "software writes a triggered put"
    budget > 0 & cmd[c].phase = CMD_FREE & op[p].phase = PH_IDLE
  ==>
  begin
    Append(q, c, CMD_POST);
    cmd[c].p := p;
    NewOperation(p, q, n, OP_TRIGGERED);
    op[p].counts := false;
    op[p].threshold := t;
  end;
end;

ruleset q: Queue; c: CmdId; k: CmdKind do
  rule "software writes a command without a tag"
    budget > 0 & cmd[c].phase = CMD_FREE
    & (k = CMD_FENCE | k = CMD_QUIET | k = CMD_ADD)
  ==>
  begin
    Append(q, c, k);
  end;
end;

-- Ordering unit: decision stage

function OpenPosts(): Count;
var
  c: Count;
begin
  c := 0;
  for p: OpId do
    if op[p].phase = PH_POSTED | op[p].phase = PH_ANSWERED then
      c := c + 1;
    end;
  end;
  return c;
end;

-- A counter command needs room in front of the counter unit, and a post
-- also needs room in the answer buffer
function InputWaits(k: CmdKind): boolean;
begin
  return ((k = CMD_ADD | k = CMD_POST) & pathLength = COUNTER_PATH)
       | (k = CMD_POST & OpenPosts() >= OPEN_POSTS);
end;

function CanDecide(q: Queue): boolean;
var
  k: CmdKind;
begin
  if queue[q].length = 0 | queue[q].wait != WAIT_NONE then
    return false;
  end;
  if inputHeld & inputQueue != q then
    return false;
  end;
  k := cmd[queue[q].ring[0]].kind;

  -- A quiet or fence may complete, which needs room in the completion FIFO
  -- and no drained quiet or fence offered to the merge
  if (k = CMD_FENCE | k = CMD_QUIET)
   & (doneValid | ownLength = OWN_COMPLETIONS) then
    return false;
  end;

  return !InputWaits(k);
end;

-- A quiet, or a fence on an overflowed table
procedure DecideWholeWait(q: Queue; c: CmdId; quiet: boolean; done: boolean;
                          slotFree: boolean);
var
  old: Select;
begin
  old := 1 - queue[q].current;
  if done then
    -- its wait ended while it was blocked
    if !queue[q].switchOpen then
      error "a whole-queue wait completes on a switch it did not make";
    end;
    CompleteAtOnce(q, queue[q].switchRecords);
    CloseSwitch(q);
    Finish(c);
  elsif queue[q].count[old] != 0 then
    -- an earlier wait has not ended
    queue[q].wait := WAIT_WHOLE_BLOCKED;
    queue[q].waitSwitched := false;
    queue[q].waitSelect := old;
  elsif queue[q].count[queue[q].current] = 0 then
    if quiet then
      CaptureNeeds(q);
      CheckQuiet(q);
      undefine queue[q].needs;
    else
      ApplyFence(q);
      queue[q].overflow := false;
    end;
    CompleteAtOnce(q, RecordsThroughLast(q));
    Finish(c);
  else
    -- switch counts and wait for the old one
    if queue[q].switchOpen then
      error "a queue switches while its last switch is still open";
    end;
    CaptureNeeds(q);
    queue[q].switchOpen := true;
    queue[q].switchQuiet := quiet;
    queue[q].switchRecords := RecordsThroughLast(q);
    if quiet then
      queue[q].fenceSwitched := false;
    else
      ApplyFence(q);
      queue[q].overflow := false;
      queue[q].fenceSwitched := true;
    end;
    queue[q].waitSelect := queue[q].current;
    queue[q].current := old;
    if slotFree then
      queue[q].wait := WAIT_WHOLE_PARKED;
      Finish(c);
    else
      queue[q].wait := WAIT_WHOLE_BLOCKED;
      queue[q].waitSwitched := true;
    end;
  end;
end;

ruleset q: Queue; slotFree: boolean do
  rule "decision stage takes the head of a queue"
    CanDecide(q)
  ==>
  var
    c: CmdId;
    p: OpId;
    done: boolean;
  begin
    c := queue[q].ring[0];
    if inputHeld then
      inputHeld := false;
      undefine inputQueue;
    end;
    done := queue[q].headDone;
    queue[q].headDone := false;
    switch cmd[c].kind
    case CMD_OP:
      p := cmd[c].p;
      if op[p].phase != PH_RING then
        error "operation takes effect twice";
      end;
      if !EntryBlocks(q, op[p].node) | slotFree then
        CaptureAfter(p);
        JoinCount(p);
        EnterTable(p);
        if op[p].phase = PH_PARKED then
          queue[q].wait := WAIT_PARKED;
        end;
        Finish(c);
      else
        queue[q].wait := WAIT_ENTRY;
      end;

    case CMD_POST:
      p := cmd[c].p;
      if op[p].phase != PH_RING then
        error "post takes effect twice";
      end;
      if credits > 0 then
        credits := credits - 1;
        op[p].phase := PH_POSTED;
        CaptureAfter(p);
        queue[q].postsUnanswered := queue[q].postsUnanswered + 1;
        path[pathLength].p := p;
        SendToCounter(CTR_POST);
        Finish(c);
      elsif POST_FAILS_WITHOUT_SLOT then
        -- completes at once as failed, and the queue goes on
        Discard(p);
        Finish(c);
      else
        queue[q].wait := WAIT_SLOT;
      end;

    case CMD_ADD:
      SendToCounter(CTR_ADD);
      Finish(c);

    case CMD_FENCE:
      if queue[q].postsUnanswered > 0 & WAIT_FOR_ANSWERS then
        queue[q].wait := WAIT_ANSWERS;
      elsif done then
        -- every fence tests it, because a fence that switched has cleared
        -- the overflow mark, and it applies nothing
        CompleteAtOnce(q, queue[q].switchRecords);
        CloseSwitch(q);
        Finish(c);
      elsif !queue[q].overflow then
        ApplyFence(q);
        Finish(c);
      else
        DecideWholeWait(q, c, false, done, slotFree);
      end;

    case CMD_QUIET:
      if queue[q].postsUnanswered > 0 & WAIT_FOR_ANSWERS then
        queue[q].wait := WAIT_ANSWERS;
      else
        DecideWholeWait(q, c, true, done, slotFree);
      end;
    end;
  end;
end;

-- The front end's pick is a counter command that finds no room
ruleset q: Queue do
  rule "decision stage input register holds a counter command"
    !inputHeld & queue[q].length > 0 & queue[q].wait = WAIT_NONE
    & InputWaits(cmd[queue[q].ring[0]].kind)
  ==>
  begin
    inputHeld := true;
    inputQueue := q;
  end;
end;

-- A wait of the head ends, and the queue is resumed
function WaitOver(q: Queue): boolean;
begin
  switch queue[q].wait
  case WAIT_ENTRY:
    return !EntryBlocks(q, op[cmd[queue[q].ring[0]].p].node);
  case WAIT_PARKED:
    for p: OpId do
      if op[p].phase = PH_PARKED & op[p].queue = q & op[p].kind = OP_PUT then
        return false;
      end;
    end;
    return true;
  case WAIT_ANSWERS:
    return queue[q].postsUnanswered = 0;
  case WAIT_SLOT:
    return credits > 0;
  case WAIT_WHOLE_BLOCKED:
    return queue[q].count[queue[q].waitSelect] = 0;
  else
    -- a parked quiet or fence ends at the merge
    return false;
  end;
end;

ruleset q: Queue do
  rule "wait of a queue ends"
    queue[q].wait != WAIT_NONE & WaitOver(q)
  ==>
  begin
    if queue[q].wait = WAIT_WHOLE_BLOCKED & queue[q].waitSwitched then
      queue[q].headDone := true;
    end;
    queue[q].wait := WAIT_NONE;
    undefine queue[q].waitSwitched;
    undefine queue[q].waitSelect;
  end;
end;

-- Parked operations leave for the tracker
ruleset p: OpId do
  rule "parked operation leaves its slot"
    op[p].phase = PH_PARKED
    & op[p].ahead = 0
  ==>
  var
    q: Queue;
  begin
    q := op[p].queue;
    op[p].phase := PH_ISSUED;
    if op[p].drain then
      -- clears no fenced bit
    elsif op[p].tracked & !EntryHasWaiter(q) then
      if queue[q].entryRefenced then
        queue[q].entryRefenced := false;
      else
        queue[q].entryFenced := false;
      end;
    end;
    undefine op[p].ahead;
    op[p].drain := false;
  end;
end;

-- A release at once takes its post's place

rule "decision stage takes a release at once"
  answersLength > 0
==>
var
  p: OpId;
  q: Queue;
begin
  p := answers[0];
  if op[p].phase != PH_ANSWERED then
    error "answer for an operation that is not posted";
  end;
  q := op[p].queue;
  if queue[q].postsUnanswered = 0 then
    error "answer for a queue with no post unanswered";
  end;
  queue[q].postsUnanswered := queue[q].postsUnanswered - 1;
  JoinCount(p);
  EnterTable(p);
  for i: AnswerPos do
    if i + 1 < answersLength then
      answers[i] := answers[i + 1];
    end;
  end;
  undefine answers[answersLength - 1];
  answersLength := answersLength - 1;
end;

-- A list release is ordered where the decision stage takes it
ruleset p: OpId do
  rule "decision stage takes a list release"
    op[p].phase = PH_RELEASED & (!inputHeld | RELEASES_PASS_HELD_INPUT)
  ==>
  var
    q: Queue;
    old: Select;
  begin
    q := op[p].queue;
    old := 1 - queue[q].current;
    if credits = TRIGGER_SLOTS then
      error "a list release returns a trigger slot credit that was not taken";
    end;
    credits := credits + 1;
    if op[p].late then
      CaptureAfter(p);
    end;
    JoinCount(p);
    if SWITCHED_FENCE_HOLDS_RELEASES & queue[q].fenceSwitched
     & queue[q].count[old] != 0 then
      -- waits for the operations before the fence
      TakeEntry(p);
      op[p].phase := PH_PARKED;
      op[p].drain := true;
      op[p].waitSelect := old;
      op[p].ahead := 1;
    else
      EnterTable(p);
    end;
  end;
end;

-- Counter unit

ruleset p: OpId do
  rule "counter unit takes a post"
    pathLength > 0 & path[0].kind = CTR_POST & path[0].p = p & !RunActive()
    & (slotsFree > 0 | slotsRecycling = 0)
  ==>
  var
    q: Queue;
  begin
    q := op[p].queue;
    if op[p].phase != PH_POSTED then
      error "post reaches the counter unit twice";
    end;
    if slotsFree = 0 then
      error "a post reaches the counter unit without a trigger slot";
    end;
    slotsFree := slotsFree - 1;
    if op[p].threshold <= counterValue then
      -- released at once, and its slot is recycled
      slotsRecycling := slotsRecycling + 1;
      if RELEASE_ANSWERS_POST then
        if credits = TRIGGER_SLOTS then
          error "an answer returns a trigger slot credit that was not taken";
        end;
        credits := credits + 1;
        op[p].phase := PH_ANSWERED;
        answers[answersLength] := p;
        answersLength := answersLength + 1;
      else
        queue[q].postsUnanswered := queue[q].postsUnanswered - 1;
        op[p].phase := PH_RELEASED;
        op[p].late := false;
      end;
    else
      -- stored, answered on the stored lane, and ordered at its release
      queue[q].postsUnanswered := queue[q].postsUnanswered - 1;
      op[p].phase := PH_STORED;
      op[p].preFence := false;
      ForgetPredecessor(p);
      ForgetForWaits(p);
    end;
    for i: PathPos do
      if i + 1 < pathLength then
        path[i] := path[i + 1];
      end;
    end;
    undefine path[pathLength - 1];
    pathLength := pathLength - 1;
  end;
end;

rule "counter unit takes an add"
  pathLength > 0 & path[0].kind = CTR_ADD
==>
begin
  if counterValue < MAX_THRESHOLD then
    counterValue := counterValue + 1;
  end;
  for i: PathPos do
    if i + 1 < pathLength then
      path[i] := path[i + 1];
    end;
  end;
  undefine path[pathLength - 1];
  pathLength := pathLength - 1;
end;

ruleset p: OpId do
  rule "counter unit releases a stored post"
    op[p].phase = PH_STORED & op[p].threshold <= counterValue
  ==>
  begin
    slotsRecycling := slotsRecycling + 1;
    op[p].phase := PH_RELEASED;
    op[p].late := true;
  end;
end;

rule "counter unit recycles a slot"
  slotsRecycling > 0
==>
begin
  slotsRecycling := slotsRecycling - 1;
  slotsFree := slotsFree + 1;
end;

-- Tracker and initiator

ruleset p: OpId do
  rule "tracker records operation"
    op[p].phase = PH_ISSUED & (!failedMap[op[p].node] | recordCount < RECORDS)
  ==>
  var
    n: Node;
  begin
    n := op[p].node;
    if failedMap[n] then
      Settle(p);
      Retire(p, false);
    else
      op[p].phase := PH_ACTIVE;
      if transportFailed[n] then
        Settle(p);
      else
        Send(PKT_REQUEST, p, n);
      end;
    end;
  end;

  rule "fabric delivers request and the data lands"
    net[p].kind = PKT_REQUEST
  ==>
  var
    n: Node;
  begin
    if op[p].phase != PH_ACTIVE then
      error "request delivered for an operation not in flight";
    end;
    for i: OpId do
      if op[p].after[i] then
        error "post-fence write lands before a pre-fence write to that destination";
      end;
    end;
    Settle(p);
    n := net[p].node;
    Drop(p);
    Send(PKT_ACK, p, n);
  end;

  -- The response stage takes an acknowledgement only while it can retire
  rule "fabric delivers acknowledgement"
    net[p].kind = PKT_ACK & recordCount < RECORDS
  ==>
  begin
    Drop(p);
    if op[p].phase != PH_ACTIVE then
      error "acknowledgement the tracker does not expect";
    end;
    Retire(p, true);
  end;
end;

-- Destination failure

ruleset n: Node do
  rule "transport fails a node"
    failures < FAILURES & !transportFailed[n]
  ==>
  begin
    failures := failures + 1;
    transportFailed[n] := true;
    notice[n] := true;
    for p: OpId do
      if net[p].kind != PKT_NONE then
        if net[p].node = n then
          if net[p].kind = PKT_REQUEST then
            Settle(p);
          end;
          Drop(p);
        end;
      end;
    end;
  end;

  rule "tracker accepts failure notice"
    notice[n] & !sweepActive
  ==>
  begin
    notice[n] := false;
    failedMap[n] := true;
    sweepActive := true;
    sweepNode := n;
    for p: OpId do
      sweepPending[p] := true;
    end;
  end;
end;

ruleset p: OpId do
  rule "sweep visits one entry"
    sweepActive & sweepPending[p] & recordCount < RECORDS
  ==>
  begin
    sweepPending[p] := false;
    if IsLive(p) then
      if op[p].node = sweepNode & op[p].phase = PH_ACTIVE then
        Retire(p, false);
      end;
    end;
    if !SweepBusy() then
      sweepActive := false;
      undefine sweepNode;
    end;
  end;
end;

-- Completion merge

function DoneGoesFirst(): boolean;
begin
  return doneValid & doneAhead = 0;
end;

-- The counter unit takes the record's update with it
rule "merge takes a record"
  recordCount > 0 & !DoneGoesFirst()
==>
var
  q: Queue;
begin
  q := records[0].queue;
  if records[0].ahead != 0 then
    error "a record passes an earlier record of its queue";
  end;
  if queue[q].unreported = 0 then
    error "a record is taken for a queue with no retirement owed a record";
  end;
  queue[q].unreported := queue[q].unreported - 1;
  if records[0].counts & counterValue < MAX_THRESHOLD then
    counterValue := counterValue + 1;
  end;

  -- Shift the records and the counts that wait for them
  for i: RecordPos do
    if i + 1 < recordCount then
      records[i] := records[i + 1];
      if records[i].queue = q then
        records[i].ahead := records[i].ahead - 1;
      end;
    end;
  end;
  undefine records[recordCount - 1];
  recordCount := recordCount - 1;
  if doneValid then
    doneAhead := doneAhead - 1;
  end;
  for i: OwnPos do
    if i < ownLength then
      if own[i].wait > 0 then
        own[i].wait := own[i].wait - 1;
      end;
      if own[i].before > 0 then
        own[i].before := own[i].before - 1;
      end;
    end;
  end;
  for r: Queue do
    if queue[r].switchOpen then
      if queue[r].switchRecords > 0 then
        queue[r].switchRecords := queue[r].switchRecords - 1;
      end;
    end;
  end;
end;

-- Ahead of or behind records, as the tracker's records reach the merge
rule "merge takes a completion of the decision stage"
  ownLength > 0 & own[0].wait = 0
==>
begin
  CheckRecordsBefore(own[0].before);
  for i: OwnPos do
    if i + 1 < ownLength then
      own[i] := own[i + 1];
    end;
  end;
  undefine own[ownLength - 1];
  ownLength := ownLength - 1;
end;

-- A drained quiet or fence notes the records owed when it is first offered
ruleset q: Queue do
  rule "drained quiet or fence is offered to the merge"
    queue[q].wait = WAIT_WHOLE_PARKED
    & queue[q].count[queue[q].waitSelect] = 0 & !doneValid
  ==>
  begin
    doneValid := true;
    doneQueue := q;
    doneAhead := DONE_COUNTS_RECORDS_AHEAD ? recordCount : 0;
  end;
end;

rule "merge takes a drained quiet or fence"
  DoneGoesFirst() & ownLength = 0
==>
var
  q: Queue;
begin
  q := doneQueue;
  CheckRecordsBefore(queue[q].switchRecords);
  CloseSwitch(q);
  queue[q].wait := WAIT_NONE;
  undefine queue[q].waitSwitched;
  undefine queue[q].waitSelect;
  doneValid := false;
  undefine doneQueue;
  undefine doneAhead;
end;

rule "all work done"
  Quiescent()
==>
begin
end;

-- Count consistency

function CountOf(q: Queue; s: Select): Count;
var
  c: Count;
begin
  c := 0;
  for p: OpId do
    if IsLive(p) then
      if op[p].queue = q & IsCounted(p) then
        if op[p].select = s then
          c := c + 1;
        end;
      end;
    end;
  end;
  return c;
end;

function TrackedCount(q: Queue): Count;
var
  c: Count;
begin
  c := 0;
  for p: OpId do
    if IsLive(p) then
      if op[p].queue = q & IsCounted(p) then
        if op[p].tracked then
          c := c + 1;
        end;
      end;
    end;
  end;
  return c;
end;

function UnansweredOf(q: Queue): Count;
var
  c: Count;
begin
  c := 0;
  for p: OpId do
    if op[p].phase = PH_POSTED | op[p].phase = PH_ANSWERED then
      if op[p].queue = q then
        c := c + 1;
      end;
    end;
  end;
  return c;
end;

-- Credits out: posts not yet answered by their release, stored posts and
-- list releases not yet taken
function CreditsOut(): Count;
var
  c: Count;
begin
  c := 0;
  for p: OpId do
    if op[p].phase = PH_POSTED | op[p].phase = PH_STORED | op[p].phase = PH_RELEASED then
      c := c + 1;
    end;
  end;
  return c;
end;

function StoredCount(): Count;
var
  c: Count;
begin
  c := 0;
  for p: OpId do
    if op[p].phase = PH_STORED then
      c := c + 1;
    end;
  end;
  return c;
end;

invariant "outstanding counts match their operations"
  forall q: Queue do
    queue[q].count[0] = CountOf(q, 0) & queue[q].count[1] = CountOf(q, 1)
  end;

invariant "table count matches tracked operations"
  forall q: Queue do
    queue[q].entryCount = TrackedCount(q)
  end;

invariant "unanswered count matches posts"
  forall q: Queue do
    queue[q].postsUnanswered = UnansweredOf(q)
  end;

invariant "trigger slot credits match the slots in use"
  credits + CreditsOut() = TRIGGER_SLOTS
  & slotsFree + slotsRecycling + StoredCount() = TRIGGER_SLOTS;

invariant "a whole-queue wait waits only for operations taken before it"
  forall q: Queue do
    queue[q].switchOpen ->
      forall p: OpId do
        (IsLive(p) & IsCounted(p))
          -> ((op[p].queue = q & op[p].select != queue[q].current)
              -> queue[q].needs[p])
      end
  end;

invariant "a count not waited for is empty"
  forall q: Queue do
    !queue[q].switchOpen -> queue[q].count[1 - queue[q].current] = 0
  end;

function RecordsOf(q: Queue): RecordCount;
var
  c: RecordCount;
begin
  c := 0;
  for i: RecordPos do
    if i < recordCount then
      if records[i].queue = q then
        c := c + 1;
      end;
    end;
  end;
  return c;
end;

invariant "every retirement is owed exactly one record"
  forall q: Queue do
    queue[q].unreported = RecordsOf(q)
  end;

invariant "the merge waits only for records that are owed"
  (doneValid -> (doneAhead <= recordCount
                 & queue[doneQueue].wait = WAIT_WHOLE_PARKED))
  & forall i: OwnPos do
      i < ownLength -> own[i].wait <= recordCount
    end;

-- Released lists, walks and the disable sweep

const
  QUEUES: 2;
  -- Tags. A triggered operation keeps its tag as its trigger slot number.
  OPS: 3;
  TRIGGER_SLOTS: 2;
  MAX_THRESHOLD: 1;
  RING_SIZE: 4;

  -- Shared room of the post path
  POST_ROOM: 1;
  COUNTER_PATH: 1;
  RELEASE_PATH: 2;
  KEPT_SLOTS: 1;

  -- Commands that software writes at most, to any queue
  PUTS: 1;
  POSTS: 2;
  ADDS: 1;
  FENCES: 1;
  QUIETS: 1;
  DISABLES: 0;

  -- Prove that every state can still reach the end of all work
  CHECK_PROGRESS: true;

  -- False closes the open post of a release at once when it reaches the
  -- decision stage, parked or not.
  AT_ONCE_OPEN_UNTIL_LEAVES: true;

  -- False releases the head of the walked counter during the walk.
  WALK_HOLDS_RELEASES: true;

  -- False starts a walk while the counter's head is due.
  DUE_CHAIN_BEFORE_WALK: true;

  -- False starts the disable sweep while a post of the queue is unanswered.
  SWEEP_WAITS_FOR_ANSWERS: true;

  -- False lets the sweep unlink a slot of a counter that is being walked.
  SWEEP_WAITS_FOR_WALK: true;

  -- False takes a release of a disabled queue at the decision stage as any
  -- other.
  RELEASES_CANCELLED_AT_DECISION: true;

  -- False gives the rule as written, in which the disabled report waits for
  -- the sweep, the releases in flight, the open posts and both counts, but
  -- not for a list release parked in a kept slot.
  REPORT_WAITS_FOR_PARKED: true;

  -- False gives the rule as written, in which a post is released at once,
  -- appended or prepended whatever the walker holds for its counter.
  WALKER_KEEPS_POSTING_ORDER: true;

type
  Queue: scalarset(QUEUES);
  OpId: scalarset(OPS);
  Threshold: 0..MAX_THRESHOLD;
  Select: 0..1;
  Count: 0..OPS;
  RingPos: 0..(RING_SIZE - 1);
  RingCount: 0..RING_SIZE;
  ListPos: 0..(OPS - 1);
  ListCount: 0..OPS;
  PathPos: 0..(COUNTER_PATH - 1);
  PathCount: 0..COUNTER_PATH;
  StreamPos: 0..(RELEASE_PATH - 1);
  StreamCount: 0..RELEASE_PATH;
  SlotCount: 0..TRIGGER_SLOTS;
  RoomCount: 0..POST_ROOM;
  KeptCount: 0..KEPT_SLOTS;

  OpKind: enum { OP_PUT, OP_TRIGGERED };

  -- Where an operation is, from its command to its completion
  Phase: enum {
    PH_IDLE,
    PH_RING,
    -- post on the counter command path
    PH_POSTED,
    -- post waiting in the walker or being walked
    PH_WALKER,
    -- in the counter's list
    PH_LISTED,
    -- in its queue's released list
    PH_RELEASED,
    -- on the release stream to the decision stage
    PH_STREAM,
    -- in a kept parking slot
    PH_PARKED,
    -- issued, write not yet landed
    PH_ISSUED
  };

  CmdKind: enum { CMD_PUT, CMD_POST, CMD_ADD, CMD_FENCE, CMD_QUIET };
  CounterMsgKind: enum { CTR_POST, CTR_ADD };

  Operation: record
    phase: Phase;
    kind: OpKind;
    queue: Queue;
    threshold: Threshold;
    -- released at once, so it keeps its post's place
    atOnce: boolean;
    -- the outstanding count it joined, or for a post the one current at
    -- its decision
    select: Select;
    -- ghost state for the checks
    preFence: boolean;
    after: array[OpId] of boolean;
    behind: array[OpId] of boolean;
    heldByWalk: boolean;
  end;

  Command: record
    kind: CmdKind;
    p: OpId;
  end;

  CounterMsg: record
    kind: CounterMsgKind;
    p: OpId;
  end;

  QueueState: record
    ring: array[RingPos] of Command;
    length: RingCount;
    -- destination table of one entry for the one node, counted by the two
    -- outstanding counts together
    fenced: boolean;
    count: array[Select] of Count;
    current: Select;
    quietWaiting: boolean;
    openPosts: Count;
    unanswered: Count;
    -- the queue can take a release now
    ready: boolean;
    released: array[ListPos] of OpId;
    releasedLength: ListCount;
    parked: boolean;
    disabling: boolean;
    sweepDone: boolean;
    reported: boolean;
    -- ghost: what a waiting quiet must see completed
    needs: array[OpId] of boolean;
  end;

var
  putsLeft: 0..PUTS;
  postsLeft: 0..POSTS;
  addsLeft: 0..ADDS;
  fencesLeft: 0..FENCES;
  quietsLeft: 0..QUIETS;
  disablesLeft: 0..DISABLES;
  -- software has written its commands and the decision stage has begun
  started: boolean;

  op: array[OpId] of Operation;
  queue: array[Queue] of QueueState;

  -- Ordering unit
  credits: SlotCount;
  postRoom: RoomCount;
  keptFree: KeptCount;

  -- Counter unit and the paths around it
  path: array[PathPos] of CounterMsg;
  pathLength: PathCount;
  counterValue: Threshold;
  list: array[ListPos] of OpId;
  listLength: ListCount;
  walker: array[ListPos] of OpId;
  walkerLength: ListCount;
  walking: boolean;
  walkCur: OpId;
  walkLinking: boolean;
  walkNextValid: boolean;
  walkNext: OpId;
  stream: array[StreamPos] of OpId;
  streamLength: StreamCount;

  -- Disable sweep of the trigger slots
  sweepActive: boolean;
  sweepQueue: Queue;
  sweepPending: array[OpId] of boolean;

-- Helpers

function IsLive(p: OpId): boolean;
begin
  return op[p].phase != PH_IDLE;
end;

-- A release at once that has not left the ordering unit
function IsAtOnce(p: OpId): boolean;
begin
  return (op[p].phase = PH_RELEASED | op[p].phase = PH_STREAM
          | op[p].phase = PH_PARKED)
       & op[p].atOnce;
end;

function IsOpen(p: OpId): boolean;
begin
  return op[p].phase = PH_POSTED | op[p].phase = PH_WALKER
       | (IsAtOnce(p)
          & (op[p].phase != PH_PARKED | AT_ONCE_OPEN_UNTIL_LEAVES));
end;

-- Holds its place in its queue's order
function IsOrdered(p: OpId): boolean;
begin
  return op[p].phase = PH_ISSUED | op[p].phase = PH_POSTED
       | op[p].phase = PH_WALKER | IsAtOnce(p);
end;

function HoldsSlot(p: OpId): boolean;
begin
  return op[p].phase = PH_POSTED | op[p].phase = PH_WALKER
       | op[p].phase = PH_LISTED | op[p].phase = PH_RELEASED
       | op[p].phase = PH_STREAM;
end;

function EntryCount(q: Queue): Count;
begin
  return queue[q].count[0] + queue[q].count[1];
end;

function EntryBlocks(q: Queue): boolean;
begin
  return queue[q].fenced & EntryCount(q) > 0;
end;

function HeadDue(): boolean;
begin
  return listLength > 0 & op[list[0]].threshold <= counterValue;
end;

function InCounterUnit(p: OpId): boolean;
begin
  return op[p].phase = PH_LISTED | op[p].phase = PH_WALKER;
end;

-- Ghost bookkeeping

procedure CaptureAfter(p: OpId);
begin
  for i: OpId do
    op[p].after[i] := false;
    if i != p & IsLive(i) then
      if op[i].queue = op[p].queue & op[i].preFence then
        op[p].after[i] := true;
      end;
    end;
  end;
end;

procedure ForgetPredecessor(p: OpId);
begin
  for i: OpId do
    if i != p & IsOrdered(i) then
      op[i].after[p] := false;
    end;
  end;
end;

procedure ForgetForWaits(p: OpId);
begin
  for q: Queue do
    if queue[q].quietWaiting then
      queue[q].needs[p] := false;
    end;
  end;
end;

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

-- An operation drops out of its queue's order while it is stored
procedure Unorder(p: OpId);
begin
  op[p].preFence := false;
  undefine op[p].after;
  ForgetPredecessor(p);
  ForgetForWaits(p);
end;

-- A post leaves the counter unit's waiting places
procedure LeaveCounterUnit(p: OpId);
begin
  for i: OpId do
    if InCounterUnit(i) then
      op[i].behind[p] := false;
    end;
  end;
end;

-- Equal thresholds leave the counter unit in posting order
procedure CheckPostingOrder(p: OpId);
begin
  for i: OpId do
    if op[p].behind[i] then
      if InCounterUnit(i) then
        error "equal thresholds released out of posting order";
      end;
    end;
  end;
  undefine op[p].behind;
  undefine op[p].heldByWalk;
end;

procedure Complete(p: OpId);
begin
  if !IsLive(p) then
    error "operation completes twice";
  end;
  ForgetPredecessor(p);
  ForgetForWaits(p);
  undefine op[p];
  op[p].phase := PH_IDLE;
end;

-- Lists held in arrays, head first

procedure RingPop(q: Queue);
begin
  for i: RingPos do
    if i + 1 < queue[q].length then
      queue[q].ring[i] := queue[q].ring[i + 1];
    end;
  end;
  undefine queue[q].ring[queue[q].length - 1];
  queue[q].length := queue[q].length - 1;
end;

procedure PathPop();
begin
  for i: PathPos do
    if i + 1 < pathLength then
      path[i] := path[i + 1];
    end;
  end;
  undefine path[pathLength - 1];
  pathLength := pathLength - 1;
end;

procedure StreamPop();
begin
  for i: StreamPos do
    if i + 1 < streamLength then
      stream[i] := stream[i + 1];
    end;
  end;
  undefine stream[streamLength - 1];
  streamLength := streamLength - 1;
end;

procedure WalkerPop();
begin
  for i: ListPos do
    if i + 1 < walkerLength then
      walker[i] := walker[i + 1];
    end;
  end;
  undefine walker[walkerLength - 1];
  walkerLength := walkerLength - 1;
end;

-- Position of p in the counter's list, or listLength if it is not there
function ListFind(p: OpId): ListCount;
begin
  for i: ListPos do
    if i < listLength then
      if list[i] = p then
        return i;
      end;
    end;
  end;
  return listLength;
end;

procedure ListInsert(pos: ListCount; p: OpId);
begin
  if listLength = OPS then
    error "counter list overflows";
  end;
  for j: ListPos do
    -- move from the tail down so that nothing is overwritten
    if OPS - 1 - j > pos & OPS - 1 - j <= listLength then
      list[OPS - 1 - j] := list[OPS - 2 - j];
    end;
  end;
  list[pos] := p;
  listLength := listLength + 1;
end;

procedure ListRemove(pos: ListCount);
begin
  for i: ListPos do
    if i >= pos & i + 1 < listLength then
      list[i] := list[i + 1];
    end;
  end;
  undefine list[listLength - 1];
  listLength := listLength - 1;
end;

procedure ReleasedAppend(q: Queue; p: OpId);
begin
  queue[q].released[queue[q].releasedLength] := p;
  queue[q].releasedLength := queue[q].releasedLength + 1;
  op[p].phase := PH_RELEASED;
end;

procedure ReleasedPrepend(q: Queue; p: OpId);
begin
  for j: ListPos do
    if OPS - 1 - j >= 1 & OPS - 1 - j <= queue[q].releasedLength then
      queue[q].released[OPS - 1 - j] := queue[q].released[OPS - 2 - j];
    end;
  end;
  queue[q].released[0] := p;
  queue[q].releasedLength := queue[q].releasedLength + 1;
  op[p].phase := PH_RELEASED;
end;

procedure ReleasedRemove(q: Queue; p: OpId);
var
  found: boolean;
begin
  found := false;
  for i: ListPos do
    if i < queue[q].releasedLength then
      if queue[q].released[i] = p then
        found := true;
      end;
      if found & i + 1 < queue[q].releasedLength then
        queue[q].released[i] := queue[q].released[i + 1];
      end;
    end;
  end;
  if !found then
    error "released slot is not in its queue's list";
  end;
  undefine queue[q].released[queue[q].releasedLength - 1];
  queue[q].releasedLength := queue[q].releasedLength - 1;
end;

-- Ordering unit

procedure JoinCount(p: OpId; s: Select);
var
  q: Queue;
begin
  q := op[p].queue;
  op[p].select := s;
  queue[q].count[s] := queue[q].count[s] + 1;
  op[p].phase := PH_ISSUED;
end;

-- A release leaves the ordering unit and takes its place
procedure Leave(p: OpId);
var
  q: Queue;
begin
  q := op[p].queue;
  if op[p].atOnce then
    if AT_ONCE_OPEN_UNTIL_LEAVES then
      queue[q].openPosts := queue[q].openPosts - 1;
    end;
    JoinCount(p, op[p].select);
  else
    CaptureAfter(p);
    JoinCount(p, queue[q].current);
  end;
end;

procedure ReturnSlot();
begin
  if credits = TRIGGER_SLOTS then
    error "a trigger slot comes back that was not taken";
  end;
  credits := credits + 1;
end;

procedure Cancel(p: OpId);
var
  q: Queue;
begin
  q := op[p].queue;
  if IsOpen(p) then
    queue[q].openPosts := queue[q].openPosts - 1;
  end;
  Complete(p);
end;

-- Counter unit answers

procedure AnswerLinked(p: OpId);
var
  q: Queue;
begin
  q := op[p].queue;
  postRoom := postRoom + 1;
  queue[q].unanswered := queue[q].unanswered - 1;
  queue[q].openPosts := queue[q].openPosts - 1;
  op[p].phase := PH_LISTED;
  op[p].atOnce := false;
  undefine op[p].select;
  Unorder(p);
end;

procedure AnswerAtOnce(p: OpId);
var
  q: Queue;
begin
  q := op[p].queue;
  postRoom := postRoom + 1;
  queue[q].unanswered := queue[q].unanswered - 1;
  op[p].atOnce := true;
  CheckPostingOrder(p);
  ReleasedAppend(q, p);
end;

-- Link p into the counter's list, or hand it to the walker
procedure Link(p: OpId; fromWalker: boolean);
var
  t: Threshold;
begin
  t := op[p].threshold;
  if listLength = 0 | t < op[list[0]].threshold then
    ListInsert(0, p);
  elsif t >= op[list[listLength - 1]].threshold then
    ListInsert(listLength, p);
  elsif fromWalker then
    error "a walk starts on a post that needs none";
  else
    op[p].phase := PH_WALKER;
    walker[walkerLength] := p;
    walkerLength := walkerLength + 1;
  end;
  if op[p].phase != PH_WALKER | fromWalker then
    AnswerLinked(p);
  end;
end;

function Quiescent(): boolean;
begin
  for p: OpId do
    if IsLive(p) then
      if !(op[p].phase = PH_LISTED & op[p].threshold > counterValue) then
        return false;
      end;
    end;
  end;
  for q: Queue do
    if queue[q].length != 0 | queue[q].quietWaiting
     | queue[q].releasedLength != 0 then
      return false;
    end;
    if queue[q].disabling & !queue[q].reported then
      return false;
    end;
  end;
  return pathLength = 0 & walkerLength = 0 & streamLength = 0 & !sweepActive;
end;

startstate "reset"
begin
  putsLeft := PUTS;
  postsLeft := POSTS;
  addsLeft := ADDS;
  fencesLeft := FENCES;
  quietsLeft := QUIETS;
  disablesLeft := DISABLES;
  started := false;
  undefine op;
  for p: OpId do
    op[p].phase := PH_IDLE;
    sweepPending[p] := false;
  end;
  undefine queue;
  for q: Queue do
    queue[q].length := 0;
    queue[q].fenced := false;
    queue[q].count[0] := 0;
    queue[q].count[1] := 0;
    queue[q].current := 0;
    queue[q].quietWaiting := false;
    queue[q].openPosts := 0;
    queue[q].unanswered := 0;
    queue[q].ready := true;
    queue[q].releasedLength := 0;
    queue[q].parked := false;
    queue[q].disabling := false;
    queue[q].sweepDone := false;
    queue[q].reported := false;
  end;
  credits := TRIGGER_SLOTS;
  postRoom := POST_ROOM;
  keptFree := KEPT_SLOTS;
  undefine path;
  pathLength := 0;
  counterValue := 0;
  undefine list;
  listLength := 0;
  undefine walker;
  walkerLength := 0;
  walking := false;
  undefine walkCur;
  walkLinking := false;
  undefine walkNextValid;
  undefine walkNext;
  undefine stream;
  streamLength := 0;
  sweepActive := false;
  undefine sweepQueue;
end;

-- Software writes commands and disables a queue

procedure Append(q: Queue; k: CmdKind);
begin
  queue[q].ring[queue[q].length].kind := k;
  queue[q].length := queue[q].length + 1;
end;

procedure NewOperation(q: Queue; p: OpId; k: OpKind);
begin
  queue[q].ring[queue[q].length - 1].p := p;
  op[p].phase := PH_RING;
  op[p].kind := k;
  op[p].queue := q;
  op[p].preFence := false;
end;

-- Every command is written before the first decision, which loses no
-- order, because a decision can come any time after its command is written.
function CanWrite(q: Queue): boolean;
begin
  return !started & queue[q].length < RING_SIZE & !queue[q].disabling;
end;

ruleset q: Queue; p: OpId do
  rule "software writes a put"
    putsLeft > 0 & CanWrite(q) & !IsLive(p)
  ==>
  begin
    putsLeft := putsLeft - 1;
    Append(q, CMD_PUT);
    NewOperation(q, p, OP_PUT);
  end;
end;

ruleset q: Queue; p: OpId; t: Threshold do
  rule "software writes a triggered put"
    postsLeft > 0 & CanWrite(q) & !IsLive(p)
  ==>
  begin
    postsLeft := postsLeft - 1;
    Append(q, CMD_POST);
    NewOperation(q, p, OP_TRIGGERED);
    op[p].threshold := t;
  end;
end;

ruleset q: Queue do
  rule "software writes a counter add"
    addsLeft > 0 & CanWrite(q)
  ==>
  begin
    addsLeft := addsLeft - 1;
    Append(q, CMD_ADD);
  end;

  rule "software writes a fence"
    fencesLeft > 0 & CanWrite(q)
  ==>
  begin
    fencesLeft := fencesLeft - 1;
    Append(q, CMD_FENCE);
  end;

  rule "software writes a quiet"
    quietsLeft > 0 & CanWrite(q)
  ==>
  begin
    quietsLeft := quietsLeft - 1;
    Append(q, CMD_QUIET);
  end;

  rule "software disables a queue"
    disablesLeft > 0 & !queue[q].disabling
  ==>
  begin
    disablesLeft := disablesLeft - 1;
    queue[q].disabling := true;
    queue[q].ready := true;
  end;
end;

-- Decision stage: ring commands

function CanDecide(q: Queue): boolean;
begin
  if queue[q].length = 0 | queue[q].quietWaiting | queue[q].disabling then
    return false;
  end;
  switch queue[q].ring[0].kind
  case CMD_PUT:
    return !EntryBlocks(q);
  case CMD_POST:
    -- refused without post room, and decided again when room returns
    return credits = 0 | (postRoom > 0 & pathLength < COUNTER_PATH);
  case CMD_ADD:
    return pathLength < COUNTER_PATH;
  case CMD_FENCE:
    return queue[q].openPosts = 0;
  case CMD_QUIET:
    return queue[q].openPosts = 0;
  end;
  return false;
end;

ruleset q: Queue do
  rule "decision stage takes the head of a queue"
    CanDecide(q)
  ==>
  var
    k: CmdKind;
    p: OpId;
  begin
    started := true;
    k := queue[q].ring[0].kind;
    if k = CMD_PUT | k = CMD_POST then
      p := queue[q].ring[0].p;
    end;
    RingPop(q);
    switch k
    case CMD_PUT:
      CaptureAfter(p);
      JoinCount(p, queue[q].current);

    case CMD_POST:
      if credits = 0 then
        -- completes at once as failed, and the queue goes on
        Complete(p);
      else
        credits := credits - 1;
        postRoom := postRoom - 1;
        queue[q].openPosts := queue[q].openPosts + 1;
        queue[q].unanswered := queue[q].unanswered + 1;
        op[p].phase := PH_POSTED;
        op[p].select := queue[q].current;
        CaptureAfter(p);
        path[pathLength].kind := CTR_POST;
        path[pathLength].p := p;
        pathLength := pathLength + 1;
      end;

    case CMD_ADD:
      path[pathLength].kind := CTR_ADD;
      pathLength := pathLength + 1;

    case CMD_FENCE:
      if EntryCount(q) > 0 then
        queue[q].fenced := true;
      end;
      MarkPreFence(q);

    case CMD_QUIET:
      if queue[q].count[1 - queue[q].current] != 0 then
        error "a quiet switches to a count that has not drained";
      end;
      CaptureNeeds(q);
      if queue[q].count[queue[q].current] = 0 then
        CheckQuiet(q);
        undefine queue[q].needs;
      else
        queue[q].current := 1 - queue[q].current;
        queue[q].quietWaiting := true;
      end;
    end;
  end;

  rule "waiting quiet completes"
    queue[q].quietWaiting & queue[q].count[1 - queue[q].current] = 0
  ==>
  begin
    CheckQuiet(q);
    undefine queue[q].needs;
    queue[q].quietWaiting := false;
  end;

  rule "decision stage cancels the head of a disabled queue"
    queue[q].disabling & queue[q].length > 0
  ==>
  var
    k: CmdKind;
    p: OpId;
  begin
    k := queue[q].ring[0].kind;
    if k = CMD_PUT | k = CMD_POST then
      p := queue[q].ring[0].p;
      Complete(p);
    end;
    RingPop(q);
  end;

  rule "wait of a released list ends"
    !queue[q].ready & (!EntryBlocks(q) | queue[q].disabling)
  ==>
  begin
    queue[q].ready := true;
  end;
end;

-- Decision stage: releases

rule "decision stage takes a release"
  streamLength > 0
==>
var
  p: OpId;
  q: Queue;
begin
  p := stream[0];
  StreamPop();
  q := op[p].queue;
  if op[p].phase != PH_STREAM then
    error "release stream holds a slot that is not on it";
  end;

  -- Cancel, park, hand back or take it
  if queue[q].disabling & RELEASES_CANCELLED_AT_DECISION then
    ReturnSlot();
    Cancel(p);
  elsif EntryBlocks(q) then
    if !queue[q].parked & keptFree > 0 then
      ReturnSlot();
      keptFree := keptFree - 1;
      queue[q].parked := true;
      op[p].phase := PH_PARKED;
      if op[p].atOnce & !AT_ONCE_OPEN_UNTIL_LEAVES then
        queue[q].openPosts := queue[q].openPosts - 1;
      end;
    else
      -- handed back to the head of its list until the wait ends
      ReleasedPrepend(q, p);
      queue[q].ready := false;
    end;
  else
    if queue[q].disabling then
      error "a release of a disabled queue issues";
    end;
    ReturnSlot();
    if op[p].atOnce & !AT_ONCE_OPEN_UNTIL_LEAVES then
      queue[q].openPosts := queue[q].openPosts - 1;
    end;
    Leave(p);
  end;
end;

ruleset p: OpId do
  rule "parked release leaves its kept slot"
    op[p].phase = PH_PARKED & !EntryBlocks(op[p].queue)
  ==>
  var
    q: Queue;
  begin
    q := op[p].queue;
    keptFree := keptFree + 1;
    queue[q].parked := false;
    Leave(p);
  end;
end;

-- Counter unit

rule "counter unit takes an add"
  pathLength > 0 & path[0].kind = CTR_ADD
==>
begin
  PathPop();
  if counterValue < MAX_THRESHOLD then
    counterValue := counterValue + 1;
  end;
end;

rule "counter unit takes a post"
  pathLength > 0 & path[0].kind = CTR_POST
==>
var
  p: OpId;
begin
  p := path[0].p;
  PathPop();
  if op[p].phase != PH_POSTED then
    error "post reaches the counter unit twice";
  end;

  -- Note the earlier posts of the same threshold still to be released
  for i: OpId do
    op[p].behind[i] := false;
    if i != p & InCounterUnit(i) then
      if op[i].threshold = op[p].threshold then
        op[p].behind[i] := true;
      end;
    end;
  end;
  op[p].heldByWalk := false;

  -- Queue it behind the walker's posts, release it at once, or link it
  if WALKER_KEEPS_POSTING_ORDER & walkerLength > 0 then
    op[p].phase := PH_WALKER;
    walker[walkerLength] := p;
    walkerLength := walkerLength + 1;
  elsif op[p].threshold <= counterValue & !HeadDue() then
    AnswerAtOnce(p);
  else
    Link(p, false);
  end;
end;

rule "counter unit releases its due head"
  HeadDue() & (!walking | !WALK_HOLDS_RELEASES)
==>
var
  p: OpId;
begin
  p := list[0];
  ListRemove(0);
  LeaveCounterUnit(p);
  CheckPostingOrder(p);
  op[p].atOnce := false;
  ReleasedAppend(op[p].queue, p);
end;

ruleset q: Queue do
  rule "counter unit sends a release"
    queue[q].releasedLength > 0 & queue[q].ready & streamLength < RELEASE_PATH
  ==>
  var
    p: OpId;
  begin
    p := queue[q].released[0];
    ReleasedRemove(q, p);
    op[p].phase := PH_STREAM;
    stream[streamLength] := p;
    streamLength := streamLength + 1;
  end;
end;

-- Walker

rule "walker starts a walk"
  walkerLength > 0 & !walking & (!DUE_CHAIN_BEFORE_WALK | !HeadDue())
==>
var
  p: OpId;
  t: Threshold;
begin
  p := walker[0];
  t := op[p].threshold;
  if listLength = 0 | t < op[list[0]].threshold
   | t >= op[list[listLength - 1]].threshold then
    -- the list changed while it waited, and it needs no walk now
    WalkerPop();
    Link(p, true);
  else
    for i: OpId do
      if op[i].phase = PH_LISTED then
        if op[i].heldByWalk then
          error "a due release waits for a second walk";
        end;
      end;
    end;
    walking := true;
    walkCur := list[0];
    walkLinking := false;
  end;
end;

rule "walk step"
  walking & !walkLinking
==>
var
  pos: ListCount;
  p: OpId;
begin
  p := walker[0];
  pos := ListFind(walkCur);
  if pos = listLength then
    error "a walk reads a slot that is not in its counter's list";
  end;
  if pos + 1 < listLength & op[list[pos + 1]].threshold <= op[p].threshold then
    walkCur := list[pos + 1];
  else
    walkLinking := true;
    walkNextValid := pos + 1 < listLength;
    if pos + 1 < listLength then
      walkNext := list[pos + 1];
    end;
  end;
end;

rule "walk writes its links"
  walking & walkLinking
==>
var
  pos: ListCount;
  p: OpId;
begin
  p := walker[0];

  -- Check that the links it read still stand
  pos := ListFind(walkCur);
  if pos = listLength then
    error "a walk links after a slot that is not in its counter's list";
  end;
  if walkNextValid != (pos + 1 < listLength) then
    error "a walk writes a stale next link";
  end;
  if walkNextValid then
    if list[pos + 1] != walkNext then
      error "a walk writes a stale next link";
    end;
  end;
  WalkerPop();
  ListInsert(pos + 1, p);
  AnswerLinked(p);
  walking := false;
  undefine walkCur;
  walkLinking := false;
  undefine walkNextValid;
  undefine walkNext;

  -- Mark the releases due now as held by this walk
  for i: OpId do
    if op[i].phase = PH_LISTED then
      if op[i].threshold <= counterValue then
        op[i].heldByWalk := true;
      end;
    end;
  end;
end;

-- Disable sweep

ruleset q: Queue do
  rule "sweep starts"
    queue[q].disabling & !queue[q].sweepDone & !sweepActive
    & (queue[q].unanswered = 0 | !SWEEP_WAITS_FOR_ANSWERS)
  ==>
  begin
    sweepActive := true;
    sweepQueue := q;
    for p: OpId do
      sweepPending[p] := true;
    end;
  end;
end;

function SweepHolds(p: OpId): boolean;
begin
  return SWEEP_WAITS_FOR_WALK & walking & op[p].phase = PH_LISTED;
end;

ruleset p: OpId do
  rule "sweep reads a trigger slot"
    sweepActive & sweepPending[p] & !SweepHolds(p)
  ==>
  var
    q: Queue;
    more: boolean;
  begin
    q := sweepQueue;
    sweepPending[p] := false;
    if IsLive(p) then
      if op[p].queue = q & op[p].phase = PH_LISTED then
        -- unlinked through its previous link
        ListRemove(ListFind(p));
        LeaveCounterUnit(p);
        ReturnSlot();
        Cancel(p);
      elsif op[p].queue = q & op[p].phase = PH_RELEASED then
        ReleasedRemove(q, p);
        ReturnSlot();
        Cancel(p);
      end;
    end;
    more := false;
    for i: OpId do
      if sweepPending[i] then
        more := true;
      end;
    end;
    if !more then
      sweepActive := false;
      undefine sweepQueue;
      queue[q].sweepDone := true;
    end;
  end;
end;

function StreamHolds(q: Queue): boolean;
begin
  for i: StreamPos do
    if i < streamLength then
      if op[stream[i]].queue = q then
        return true;
      end;
    end;
  end;
  return false;
end;

ruleset q: Queue do
  rule "queue reports disabled"
    queue[q].disabling & queue[q].sweepDone & !queue[q].reported
    & queue[q].length = 0 & !queue[q].quietWaiting
    & queue[q].openPosts = 0 & EntryCount(q) = 0 & !StreamHolds(q)
    & (!queue[q].parked | !REPORT_WAITS_FOR_PARKED)
  ==>
  begin
    for p: OpId do
      if IsLive(p) then
        if op[p].queue = q then
          error "an operation of a disabled queue outlives its disabled report";
        end;
      end;
    end;
    queue[q].reported := true;
  end;
end;

-- Write lands and is acknowledged

ruleset p: OpId do
  rule "write lands and is acknowledged"
    op[p].phase = PH_ISSUED
  ==>
  var
    q: Queue;
  begin
    for i: OpId do
      if op[p].after[i] then
        error "post-fence write lands before a pre-fence write to that destination";
      end;
    end;
    q := op[p].queue;
    queue[q].count[op[p].select] := queue[q].count[op[p].select] - 1;
    if EntryCount(q) = 0 then
      queue[q].fenced := false;
    end;
    Complete(p);
  end;
end;

rule "all work done"
  Quiescent()
==>
begin
end;

-- Ownership and counts

function Places(p: OpId): 0..6;
var
  n: 0..6;
begin
  n := 0;
  for i: PathPos do
    if i < pathLength then
      if path[i].kind = CTR_POST then
        if path[i].p = p then
          n := n + 1;
        end;
      end;
    end;
  end;
  for i: ListPos do
    if i < walkerLength then
      if walker[i] = p then
        n := n + 1;
      end;
    end;
    if i < listLength then
      if list[i] = p then
        n := n + 1;
      end;
    end;
  end;
  for q: Queue do
    for i: ListPos do
      if i < queue[q].releasedLength then
        if queue[q].released[i] = p then
          n := n + 1;
        end;
      end;
    end;
  end;
  for i: StreamPos do
    if i < streamLength then
      if stream[i] = p then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function PlaceMatches(p: OpId): boolean;
var
  q: Queue;
begin
  switch op[p].phase
  case PH_POSTED:
    for i: PathPos do
      if i < pathLength then
        if path[i].kind = CTR_POST then
          if path[i].p = p then
            return true;
          end;
        end;
      end;
    end;
    return false;
  case PH_WALKER:
    for i: ListPos do
      if i < walkerLength then
        if walker[i] = p then
          return true;
        end;
      end;
    end;
    return false;
  case PH_LISTED:
    return ListFind(p) < listLength;
  case PH_RELEASED:
    q := op[p].queue;
    for i: ListPos do
      if i < queue[q].releasedLength then
        if queue[q].released[i] = p then
          return true;
        end;
      end;
    end;
    return false;
  case PH_STREAM:
    for i: StreamPos do
      if i < streamLength then
        if stream[i] = p then
          return true;
        end;
      end;
    end;
    return false;
  else
    return true;
  end;
end;

function SlotsHeld(): Count;
var
  n: Count;
begin
  n := 0;
  for p: OpId do
    if HoldsSlot(p) then
      n := n + 1;
    end;
  end;
  return n;
end;

function CountOf(q: Queue; s: Select): Count;
var
  n: Count;
begin
  n := 0;
  for p: OpId do
    if op[p].phase = PH_ISSUED then
      if op[p].queue = q & op[p].select = s then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function OpenOf(q: Queue): Count;
var
  n: Count;
begin
  n := 0;
  for p: OpId do
    if IsLive(p) then
      if op[p].queue = q & IsOpen(p) then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function UnansweredOf(q: Queue): Count;
var
  n: Count;
begin
  n := 0;
  for p: OpId do
    if op[p].phase = PH_POSTED | op[p].phase = PH_WALKER then
      if op[p].queue = q then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function ParkedOf(q: Queue): Count;
var
  n: Count;
begin
  n := 0;
  for p: OpId do
    if op[p].phase = PH_PARKED then
      if op[p].queue = q then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function TotalUnanswered(): Count;
var
  n: Count;
begin
  n := 0;
  for q: Queue do
    n := n + UnansweredOf(q);
  end;
  return n;
end;

function TotalParked(): Count;
var
  n: Count;
begin
  n := 0;
  for q: Queue do
    n := n + ParkedOf(q);
  end;
  return n;
end;

function ListOrdered(): boolean;
begin
  for i: ListPos do
    if i + 1 < listLength then
      if op[list[i]].threshold > op[list[i + 1]].threshold then
        return false;
      end;
    end;
  end;
  return true;
end;

invariant "every trigger slot is in exactly the one place its state names"
  forall p: OpId do
    (HoldsSlot(p) -> (Places(p) = 1 & PlaceMatches(p)))
    & (!HoldsSlot(p) -> Places(p) = 0)
  end;

invariant "trigger slot credits match the slots held"
  credits + SlotsHeld() = TRIGGER_SLOTS;

invariant "post room matches the posts not yet answered"
  postRoom + TotalUnanswered() = POST_ROOM;

invariant "kept parking slots hold at most one release of each queue"
  keptFree + TotalParked() = KEPT_SLOTS
  & forall q: Queue do
      ParkedOf(q) <= 1 & (queue[q].parked = (ParkedOf(q) = 1))
    end;

invariant "outstanding counts match their operations"
  forall q: Queue do
    queue[q].count[0] = CountOf(q, 0) & queue[q].count[1] = CountOf(q, 1)
  end;

invariant "open and unanswered posts match their operations"
  forall q: Queue do
    queue[q].openPosts = OpenOf(q) & queue[q].unanswered = UnansweredOf(q)
  end;

invariant "counter list is ordered by threshold"
  ListOrdered();

invariant "a count not waited for is empty"
  forall q: Queue do
    !queue[q].quietWaiting -> queue[q].count[1 - queue[q].current] = 0
  end;

liveness "all work can finish"
  !CHECK_PROGRESS | Quiescent();

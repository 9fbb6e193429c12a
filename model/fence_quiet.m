-- Fence, quiet and failure protocol

const
  QUEUES: 2;
  NODES: 2;
  OPS: 3;
  COMMANDS: 4;
  FAILURES: 1;

  -- False gives the fence rule without the wait for released operations,
  -- which lets a triggered put released before a fence pass it on its way
  -- to the ordering unit.
  FENCE_WAITS_FOR_RELEASED: true;

type
  Queue: scalarset(QUEUES);
  Node: scalarset(NODES);
  OpId: scalarset(OPS);
  Count: 0..OPS;
  Budget: 0..COMMANDS;
  Potential: 0..(COMMANDS * 10 + OPS * 9 + QUEUES + FAILURES * (OPS + 2) + NODES * (OPS + 1) + OPS);

  OpKind: enum { OP_PUT, OP_FETCH, OP_TRIGGERED };

  -- Where an operation is, from command to retirement
  Phase: enum {
    PH_IDLE,
    PH_HEAD,
    PH_POSTED,
    PH_STORED,
    PH_RELEASED,
    PH_PARKED,
    PH_ISSUED,
    PH_ACTIVE,
    PH_RESULT_WRITE
  };

  HeadKind: enum { HEAD_NONE, HEAD_OP, HEAD_FENCE, HEAD_QUIET };
  PacketKind: enum { PKT_NONE, PKT_REQUEST, PKT_ACK };
  TargetPhase: enum { TGT_IDLE, TGT_LANDED };

  Operation: record
    phase: Phase;
    kind: OpKind;
    queue: Queue;
    node: Node;
    tracked: boolean;
    failed: boolean;
    -- ghost state for the checks
    settled: boolean;
    preFence: boolean;
    after: array[OpId] of boolean;
  end;

  QueueState: record
    headKind: HeadKind;
    headOp: OpId;
    entryNode: Node;
    entryCount: Count;
    entryFenced: boolean;
    overflow: boolean;
    total: Count;
    postsPending: Count;
    -- ghost: operations the quiet at the head must outlast
    quietNeeds: array[OpId] of boolean;
  end;

  -- The fabric holds at most one packet per tag, so it is kept by tag
  Packet: record
    kind: PacketKind;
    node: Node;
  end;

  TargetSlot: record
    phase: TargetPhase;
    node: Node;
  end;

var
  budget: Budget;
  op: array[OpId] of Operation;
  queue: array[Queue] of QueueState;
  net: array[OpId] of Packet;
  target: array[OpId] of TargetSlot;
  transportFailed: array[Node] of boolean;
  notice: array[Node] of boolean;
  failedMap: array[Node] of boolean;
  failures: 0..FAILURES;
  sweepActive: boolean;
  sweepNode: Node;
  sweepPending: array[OpId] of boolean;
  localWrite: array[OpId] of boolean;
  potential: Potential;

-- Helpers

function IsLive(p: OpId): boolean;
begin
  return op[p].phase != PH_IDLE;
end;

function HasReleasedUnissued(q: Queue; parkedOnly: boolean): boolean;
begin
  for p: OpId do
    if op[p].phase = PH_PARKED & op[p].queue = q then
      return true;
    end;
    if !parkedOnly & op[p].phase = PH_RELEASED & op[p].queue = q then
      return true;
    end;
  end;
  return false;
end;

function EntryBlocks(q: Queue; n: Node): boolean;
begin
  return queue[q].entryCount > 0
       & queue[q].entryNode = n
       & queue[q].entryFenced;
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

-- Ghost ordering bookkeeping

-- Record which earlier writes this operation must land behind
procedure CaptureAfter(p: OpId);
begin
  for i: OpId do
    op[p].after[i] := false;
    if i != p & IsLive(i) then
      if op[i].queue = op[p].queue
       & op[i].node = op[p].node
       & op[i].preFence
       & !op[i].settled then
        op[p].after[i] := true;
      end;
    end;
  end;
end;

-- Forget an operation as a predecessor once its write is settled
procedure ForgetPredecessor(p: OpId);
begin
  for i: OpId do
    if IsLive(i) then
      op[i].after[p] := false;
    end;
  end;
end;

procedure ForgetForQuiets(p: OpId);
begin
  for q: Queue do
    if queue[q].headKind = HEAD_QUIET then
      queue[q].quietNeeds[p] := false;
    end;
  end;
end;

-- The write has landed or will never land
procedure Settle(p: OpId);
begin
  op[p].settled := true;
  ForgetPredecessor(p);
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

-- Ordering unit

-- Count an operation in its queue's destination table or mark overflow
procedure EnterTable(p: OpId);
var
  q: Queue;
  n: Node;
begin
  q := op[p].queue;
  n := op[p].node;
  if queue[q].entryCount > 0 & queue[q].entryNode = n then
    queue[q].entryCount := queue[q].entryCount + 1;
    op[p].tracked := true;
  elsif queue[q].entryCount = 0 then
    queue[q].entryNode := n;
    queue[q].entryCount := 1;
    queue[q].entryFenced := false;
    op[p].tracked := true;
  else
    queue[q].overflow := true;
    op[p].tracked := false;
  end;
  op[p].phase := PH_ISSUED;
end;

-- Retire one operation through the completion merge
procedure Retire(p: OpId; success: boolean);
var
  q: Queue;
begin
  if !(op[p].phase = PH_ISSUED | op[p].phase = PH_ACTIVE | op[p].phase = PH_RESULT_WRITE) then
    error "operation completes from a state that cannot complete";
  end;
  if net[p].kind != PKT_NONE | target[p].phase != TGT_IDLE then
    error "operation completes while its packet is still in the fabric";
  end;
  if localWrite[p] then
    error "operation completes while its local result write is in flight";
  end;
  if success & !op[p].settled then
    error "operation completes before its write landed";
  end;

  -- Update counts
  q := op[p].queue;
  if op[p].tracked then
    queue[q].entryCount := queue[q].entryCount - 1;
    if queue[q].entryCount = 0 then
      queue[q].entryFenced := false;
      undefine queue[q].entryNode;
    end;
  end;
  queue[q].total := queue[q].total - 1;

  -- Free the tag
  if !op[p].settled then
    ForgetPredecessor(p);
  end;
  ForgetForQuiets(p);
  undefine op[p];
  op[p].phase := PH_IDLE;
end;

function Quiescent(): boolean;
begin
  for p: OpId do
    if IsLive(p) then
      return false;
    end;
  end;
  for q: Queue do
    if queue[q].headKind != HEAD_NONE then
      return false;
    end;
  end;
  for n: Node do
    if notice[n] then
      return false;
    end;
  end;
  return budget = 0 & !sweepActive;
end;

-- Progress measure

-- Steps an operation may still take before it retires
function Remaining(p: OpId): 0..9;
begin
  switch op[p].phase
  case PH_IDLE:
    return 0;
  case PH_RESULT_WRITE:
    return 1;
  case PH_ACTIVE:
    if net[p].kind = PKT_REQUEST then
      return 4;
    elsif target[p].phase = TGT_LANDED then
      return 3;
    elsif net[p].kind = PKT_ACK then
      return 2;
    else
      return 1;
    end;
  case PH_ISSUED:
    return 5;
  case PH_HEAD, PH_PARKED:
    return 6;
  case PH_RELEASED:
    return 7;
  case PH_STORED:
    return 8;
  case PH_POSTED:
    return 9;
  end;
end;

-- Every step but the final idle one must lower this, so no run can cycle
function PotentialOf(): Potential;
var
  total: Potential;
begin
  total := budget * 10 + (FAILURES - failures) * (OPS + 2);
  for p: OpId do
    total := total + Remaining(p);
    if sweepPending[p] then
      total := total + 1;
    end;
  end;
  for q: Queue do
    if queue[q].headKind = HEAD_FENCE | queue[q].headKind = HEAD_QUIET then
      total := total + 1;
    end;
  end;
  for n: Node do
    if notice[n] then
      total := total + OPS + 1;
    end;
  end;
  return total;
end;

procedure Step();
var
  next: Potential;
begin
  next := PotentialOf();
  if next >= potential then
    error "a step makes no progress";
  end;
  potential := next;
end;

startstate "reset"
begin
  undefine op;
  for p: OpId do
    op[p].phase := PH_IDLE;
  end;
  undefine queue;
  for q: Queue do
    queue[q].headKind := HEAD_NONE;
    queue[q].entryCount := 0;
    queue[q].entryFenced := false;
    queue[q].overflow := false;
    queue[q].total := 0;
    queue[q].postsPending := 0;
  end;
  undefine net;
  undefine target;
  for p: OpId do
    net[p].kind := PKT_NONE;
    target[p].phase := TGT_IDLE;
    sweepPending[p] := false;
    localWrite[p] := false;
  end;
  for n: Node do
    transportFailed[n] := false;
    notice[n] := false;
    failedMap[n] := false;
  end;
  budget := COMMANDS;
  failures := 0;
  sweepActive := false;
  undefine sweepNode;
  potential := PotentialOf();
end;

-- Software writes commands

ruleset q: Queue; n: Node; p: OpId; fetching: boolean do
  rule "put or atomic reaches the queue head"
    queue[q].headKind = HEAD_NONE
    & budget > 0
    & op[p].phase = PH_IDLE
  ==>
  begin
    op[p].phase := PH_HEAD;
    op[p].kind := (fetching ? OP_FETCH : OP_PUT);
    op[p].queue := q;
    op[p].node := n;
    op[p].settled := false;
    op[p].preFence := false;
    CaptureAfter(p);
    queue[q].headKind := HEAD_OP;
    queue[q].headOp := p;
    budget := budget - 1;
    Step();
  end;
end;

-- A post never waits, because posts go to the counter unit on credit
ruleset q: Queue; n: Node; p: OpId do
  rule "triggered put is posted"
    queue[q].headKind = HEAD_NONE
    & budget > 0
    & op[p].phase = PH_IDLE
  ==>
  begin
    op[p].phase := PH_POSTED;
    op[p].kind := OP_TRIGGERED;
    op[p].queue := q;
    op[p].node := n;
    op[p].settled := false;
    op[p].preFence := false;
    CaptureAfter(p);
    queue[q].postsPending := queue[q].postsPending + 1;
    budget := budget - 1;
    Step();
  end;
end;

ruleset q: Queue do
  rule "fence reaches the queue head"
    queue[q].headKind = HEAD_NONE
    & budget > 0
  ==>
  begin
    queue[q].headKind := HEAD_FENCE;
    budget := budget - 1;
    Step();
  end;

  rule "quiet reaches the queue head"
    queue[q].headKind = HEAD_NONE
    & budget > 0
  ==>
  begin
    queue[q].headKind := HEAD_QUIET;
    budget := budget - 1;

    -- Note every earlier operation, and posts not yet seen by the counter unit
    for p: OpId do
      queue[q].quietNeeds[p] := false;
      if IsLive(p) then
        if op[p].queue = q & op[p].phase != PH_STORED then
          queue[q].quietNeeds[p] := true;
        end;
      end;
    end;
    Step();
  end;
end;

-- Ordering unit

ruleset q: Queue do
  rule "put or atomic passes ordering"
    queue[q].headKind = HEAD_OP
    & !EntryBlocks(q, op[queue[q].headOp].node)
  ==>
  begin
    EnterTable(queue[q].headOp);
    queue[q].total := queue[q].total + 1;
    queue[q].headKind := HEAD_NONE;
    undefine queue[q].headOp;
    Step();
  end;

  rule "fence executes"
    queue[q].headKind = HEAD_FENCE
    & queue[q].postsPending = 0
    & !HasReleasedUnissued(q, !FENCE_WAITS_FOR_RELEASED)
    & (!queue[q].overflow | queue[q].total = 0)
  ==>
  begin
    queue[q].overflow := false;
    if queue[q].entryCount > 0 then
      queue[q].entryFenced := true;
    end;

    -- Everything of this queue ordered so far is now pre-fence
    for p: OpId do
      if IsLive(p) then
        if op[p].queue = q & op[p].phase != PH_STORED then
          op[p].preFence := true;
        end;
      end;
    end;
    queue[q].headKind := HEAD_NONE;
    Step();
  end;

  rule "quiet completes"
    queue[q].headKind = HEAD_QUIET
    & queue[q].postsPending = 0
    & queue[q].total = 0
  ==>
  begin
    for p: OpId do
      if queue[q].quietNeeds[p] then
        error "quiet completes before an earlier operation of its queue";
      end;
    end;
    undefine queue[q].quietNeeds;
    queue[q].headKind := HEAD_NONE;
    Step();
  end;
end;

-- Counter unit

ruleset p: OpId; thresholdPassed: boolean do
  rule "counter unit takes a post"
    op[p].phase = PH_POSTED
  ==>
  var
    q: Queue;
  begin
    q := op[p].queue;
    queue[q].postsPending := queue[q].postsPending - 1;
    if thresholdPassed then
      op[p].phase := PH_RELEASED;
      queue[q].total := queue[q].total + 1;
    else
      -- A stored post is ordered at its release, not at its post
      op[p].phase := PH_STORED;
      op[p].preFence := false;
      ForgetPredecessor(p);
      ForgetForQuiets(p);
    end;
    Step();
  end;
end;

ruleset p: OpId do
  rule "counter update releases a stored operation"
    op[p].phase = PH_STORED
  ==>
  begin
    op[p].phase := PH_RELEASED;
    queue[op[p].queue].total := queue[op[p].queue].total + 1;
    CaptureAfter(p);
    Step();
  end;

  rule "released operation enters ordering"
    op[p].phase = PH_RELEASED
  ==>
  begin
    if EntryBlocks(op[p].queue, op[p].node) then
      op[p].phase := PH_PARKED;
    else
      EnterTable(p);
    end;
    Step();
  end;

  rule "parked operation leaves its slot"
    op[p].phase = PH_PARKED
    & !EntryBlocks(op[p].queue, op[p].node)
  ==>
  begin
    EnterTable(p);
    Step();
  end;
end;

-- Tracker and initiator

ruleset p: OpId do
  rule "tracker records operation"
    op[p].phase = PH_ISSUED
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
      op[p].failed := false;
      if transportFailed[n] then
        Settle(p);
      else
        Send(PKT_REQUEST, p, n);
      end;
    end;
    Step();
  end;

  rule "fetched value lands locally"
    localWrite[p]
  ==>
  begin
    localWrite[p] := false;
    if op[p].phase != PH_RESULT_WRITE then
      error "local result write lands after its operation completed";
    end;
    Retire(p, !op[p].failed);
    Step();
  end;

  rule "fabric delivers request and the data lands"
    net[p].kind = PKT_REQUEST
  ==>
  begin
    if target[p].phase != TGT_IDLE then
      error "request for a tag the target is still serving";
    end;
    if op[p].phase != PH_ACTIVE then
      error "request delivered for an operation not in flight";
    end;
    for i: OpId do
      if op[p].after[i] then
        error "post-fence write lands before a pre-fence write to that destination";
      end;
    end;
    Settle(p);
    target[p].phase := TGT_LANDED;
    target[p].node := net[p].node;
    Drop(p);
    Step();
  end;

  rule "fabric delivers acknowledgement"
    net[p].kind = PKT_ACK
  ==>
  begin
    Drop(p);
    if op[p].phase != PH_ACTIVE then
      error "acknowledgement the tracker does not expect";
    end;
    if !op[p].settled then
      error "acknowledgement before the write landed";
    end;
    if op[p].kind = OP_FETCH then
      op[p].phase := PH_RESULT_WRITE;
      localWrite[p] := true;
    else
      Retire(p, true);
    end;
    Step();
  end;
end;

-- Target

ruleset p: OpId do
  rule "target sends acknowledgement"
    target[p].phase = TGT_LANDED
  ==>
  begin
    Send(PKT_ACK, p, target[p].node);
    undefine target[p];
    target[p].phase := TGT_IDLE;
    Step();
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

    -- Drop packets to and from the node, and its pending writes
    for p: OpId do
      if net[p].kind != PKT_NONE then
        if net[p].node = n then
          if net[p].kind = PKT_REQUEST then
            Settle(p);
          end;
          Drop(p);
        end;
      end;
      if target[p].phase != TGT_IDLE then
        if target[p].node = n then
          undefine target[p];
          target[p].phase := TGT_IDLE;
        end;
      end;
    end;
    Step();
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
    Step();
  end;
end;

-- The sweep reads entries one at a time, in any order here
ruleset p: OpId do
  rule "sweep visits one entry"
    sweepActive & sweepPending[p]
  ==>
  begin
    sweepPending[p] := false;
    if IsLive(p) then
      if op[p].node = sweepNode then
        if op[p].phase = PH_ACTIVE then
          Retire(p, false);
        elsif op[p].phase = PH_RESULT_WRITE then
          op[p].failed := true;
        end;
      end;
    end;
    if !SweepBusy() then
      sweepActive := false;
      undefine sweepNode;
    end;
    Step();
  end;
end;

rule "all work done"
  Quiescent()
==>
begin
end;

-- Count consistency

function TrackedCount(q: Queue): Count;
var
  c: Count;
begin
  c := 0;
  for p: OpId do
    if IsLive(p) then
      if op[p].queue = q
       & (op[p].phase = PH_ISSUED | op[p].phase = PH_ACTIVE | op[p].phase = PH_RESULT_WRITE)
       & op[p].tracked then
        c := c + 1;
      end;
    end;
  end;
  return c;
end;

function CountedTotal(q: Queue): Count;
var
  c: Count;
begin
  c := 0;
  for p: OpId do
    if IsLive(p) then
      if op[p].queue = q
       & op[p].phase != PH_HEAD
       & op[p].phase != PH_POSTED
       & op[p].phase != PH_STORED then
        c := c + 1;
      end;
    end;
  end;
  return c;
end;

invariant "table count matches tracked operations"
  forall q: Queue do
    queue[q].entryCount = TrackedCount(q)
  end;

invariant "queue total matches counted operations"
  forall q: Queue do
    queue[q].total = CountedTotal(q)
  end;

invariant "fenced bit only on a busy entry"
  forall q: Queue do
    queue[q].entryFenced -> queue[q].entryCount > 0
  end;

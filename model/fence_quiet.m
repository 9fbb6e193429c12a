-- Fence, quiet, failure and replay protocol

const
  QUEUES: 2;
  NODES: 2;
  OPS: 3;
  COMMANDS: 3;
  FAILURES: 1;
  DISABLES: 1;
  RING_LEN: 2;
  PIPE_LEN: 1;
  EPOCHS: 2;

  -- False gives the fence rule without the wait for released operations,
  -- which lets a triggered put released before a fence pass it on its way
  -- to the ordering unit.
  FENCE_WAITS_FOR_RELEASED: true;

  -- False lets a counter command or post leave the front end as soon as it
  -- is read, before the operations ahead of it in its queue are taken.
  COUNTER_WAITS_FOR_TAKEN: true;

  -- False lets the decision stage take an operation whose epoch is stale.
  STALE_EPOCH_DROPPED: true;

  -- False drops released operations of a queue with its stale operations.
  RELEASES_KEPT: true;

  -- False lets the data of a fetch read that was in flight when its queue
  -- gave back its commands land in the buffer.
  STALE_FETCH_DROPPED: true;

  -- False gives the consumer index that counts commands whose data has
  -- arrived, so software may rewrite a slot that was given back.
  CONSUMER_COUNTS_TAKEN: true;

type
  Queue: scalarset(QUEUES);
  Node: scalarset(NODES);
  OpId: scalarset(OPS);
  CmdId: scalarset(COMMANDS);
  Count: 0..OPS;
  Budget: 0..COMMANDS;
  Epoch: 0..(EPOCHS - 1);
  RingCount: 0..RING_LEN;
  RingPos: 0..(RING_LEN - 1);
  PipeCount: 0..PIPE_LEN;
  PipePos: 0..(PIPE_LEN - 1);

  OpKind: enum { OP_PUT, OP_TRIGGERED };

  -- Where an operation is, from command to retirement
  Phase: enum {
    PH_IDLE,
    PH_RING,
    PH_POSTED,
    PH_STORED,
    PH_RELEASED,
    PH_PARKED,
    PH_ISSUED,
    PH_ACTIVE
  };

  CmdKind: enum { CMD_OP, CMD_FENCE, CMD_QUIET, CMD_ADD, CMD_POST, CMD_BAD };
  CmdPhase: enum { CMD_FREE, CMD_RING, CMD_DONE };

  -- What a waiting ring command of a queue waits for
  WaitKind: enum { WAIT_NONE, WAIT_ENTRY, WAIT_FENCE, WAIT_QUIET };

  PacketKind: enum { PKT_NONE, PKT_REQUEST, PKT_ACK };

  Operation: record
    phase: Phase;
    kind: OpKind;
    queue: Queue;
    node: Node;
    tracked: boolean;
    -- released from a counter's list after its post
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
    -- ghost: a counter command has changed its counter
    applied: boolean;
    -- ghost: the command's data has arrived in the front end at least once
    landed: boolean;
  end;

  -- A command read from the front end's buffer, on its way to the decision
  -- stage, with the epoch its queue had when it was read
  InFlight: record
    c: CmdId;
    epoch: Epoch;
  end;

  QueueState: record
    -- host ring from the consumer index on, that is the untaken commands
    ring: array[RingPos] of CmdId;
    length: RingCount;
    -- front end buffer, the oldest fetched commands of the ring
    buf: array[RingPos] of CmdId;
    fetched: RingCount;
    -- one fetch read of the queue in flight
    readIn: boolean;
    readStale: boolean;
    readCmd: CmdId;
    read: RingCount;
    feEpoch: Epoch;
    paused: boolean;
    disabled: boolean;
    pipe: array[PipePos] of InFlight;
    inFlight: PipeCount;
    -- reports from the ordering unit to the front end, in order
    rewindReport: boolean;
    resumeReport: boolean;
    -- ordering unit
    epoch: Epoch;
    wait: WaitKind;
    waitNode: Node;
    parked: boolean;
    entryNode: Node;
    entryCount: Count;
    entryFenced: boolean;
    overflow: boolean;
    total: Count;
    postsPending: Count;
    -- ghost: operations the quiet in progress must outlast
    quietNeeds: array[OpId] of boolean;
  end;

  -- The fabric holds at most one packet per tag, so it is kept by tag
  Packet: record
    kind: PacketKind;
    node: Node;
  end;

var
  budget: Budget;
  disables: 0..DISABLES;
  cmd: array[CmdId] of Command;
  op: array[OpId] of Operation;
  queue: array[Queue] of QueueState;
  net: array[OpId] of Packet;
  transportFailed: array[Node] of boolean;
  notice: array[Node] of boolean;
  failedMap: array[Node] of boolean;
  failures: 0..FAILURES;
  sweepActive: boolean;
  sweepNode: Node;
  sweepPending: array[OpId] of boolean;
  -- ghost: triggered operations posted and not yet completed
  triggeredOpen: 0..OPS;

-- Helpers

function IsLive(p: OpId): boolean;
begin
  return op[p].phase != PH_IDLE;
end;

-- Released operations of the queue that have not yet been counted in its table
function HasReleasedUnissued(q: Queue; parkedOnly: boolean): boolean;
begin
  for p: OpId do
    if op[p].phase = PH_PARKED & op[p].queue = q & op[p].kind = OP_TRIGGERED then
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

-- The model counts a parked release in no table entry, so a later fence
-- waits for it as it waits on an overflowed queue
function FenceMustWait(q: Queue): boolean;
begin
  return (queue[q].overflow & queue[q].total > 0) | HasReleasedUnissued(q, true);
end;

function WaitOver(q: Queue): boolean;
begin
  switch queue[q].wait
  case WAIT_ENTRY:
    return !EntryBlocks(q, queue[q].waitNode);
  case WAIT_FENCE:
    return !FenceMustWait(q);
  case WAIT_QUIET:
    return queue[q].total = 0;
  else
    return false;
  end;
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
    if queue[q].wait = WAIT_QUIET then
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

-- Front end

-- Take the oldest command of the queue out of the buffer
procedure RemoveOldest(q: Queue);
begin
  if queue[q].fetched = 0 then
    error "a command is taken that is not in the buffer";
  end;
  for i: RingPos do
    if i + 1 < queue[q].length then
      queue[q].ring[i] := queue[q].ring[i + 1];
    end;
    if i + 1 < queue[q].fetched then
      queue[q].buf[i] := queue[q].buf[i + 1];
    end;
  end;
  undefine queue[q].ring[queue[q].length - 1];
  undefine queue[q].buf[queue[q].fetched - 1];
  queue[q].length := queue[q].length - 1;
  queue[q].fetched := queue[q].fetched - 1;
  if queue[q].read > 0 then
    queue[q].read := queue[q].read - 1;
  end;
end;

procedure PopPipe(q: Queue);
begin
  for i: PipePos do
    if i + 1 < queue[q].inFlight then
      queue[q].pipe[i] := queue[q].pipe[i + 1];
    end;
  end;
  undefine queue[q].pipe[queue[q].inFlight - 1];
  queue[q].inFlight := queue[q].inFlight - 1;
end;

procedure Finish(c: CmdId);
begin
  if cmd[c].phase != CMD_RING then
    error "command takes effect twice";
  end;
  undefine cmd[c];
  cmd[c].phase := CMD_DONE;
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
  if !(op[p].phase = PH_ISSUED | op[p].phase = PH_ACTIVE) then
    error "operation completes from a state that cannot complete";
  end;
  if net[p].kind != PKT_NONE then
    error "operation completes while its packet is still in the fabric";
  end;
  if success & !op[p].settled then
    error "operation completes before its write landed";
  end;

  -- Update counts
  q := op[p].queue;
  if op[p].kind = OP_TRIGGERED then
    triggeredOpen := triggeredOpen - 1;
  end;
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

-- Give back the tag of a ring operation that never issued
procedure Discard(p: OpId);
begin
  ForgetPredecessor(p);
  ForgetForQuiets(p);
  undefine op[p];
  op[p].phase := PH_IDLE;
end;

-- Everything of this queue ordered so far is now before its fence
procedure MarkPreFence(q: Queue);
begin
  for p: OpId do
    if IsLive(p) then
      if op[p].queue = q & op[p].phase != PH_STORED & op[p].phase != PH_RING
       & !(op[p].phase = PH_RELEASED & op[p].late) then
        op[p].preFence := true;
      end;
    end;
  end;
end;

-- Note every counted operation of the queue for its quiet
procedure CaptureQuiet(q: Queue);
begin
  for p: OpId do
    queue[q].quietNeeds[p] := false;
    if IsLive(p) then
      if op[p].queue = q & op[p].phase != PH_STORED & op[p].phase != PH_RING
       & op[p].phase != PH_POSTED & !(op[p].phase = PH_RELEASED & op[p].late) then
        queue[q].quietNeeds[p] := true;
      end;
    end;
  end;
end;

procedure CheckQuiet(q: Queue);
begin
  for p: OpId do
    if queue[q].quietNeeds[p] then
      error "quiet completes before an earlier operation of its queue";
    end;
  end;
  undefine queue[q].quietNeeds;
end;

-- A waiting ring command stops its queue and makes every later command of
-- the queue in flight stale
procedure Block(q: Queue; kind: WaitKind; inSlot: boolean);
begin
  if queue[q].wait != WAIT_NONE then
    error "a queue blocks while it already waits";
  end;
  queue[q].wait := kind;
  queue[q].parked := inSlot;
  queue[q].epoch := (queue[q].epoch + 1) % EPOCHS;
  queue[q].rewindReport := true;
end;

function Quiescent(): boolean;
begin
  -- Commands that a disabled queue gave back are never read again
  for p: OpId do
    if IsLive(p) & !(op[p].phase = PH_RING & queue[op[p].queue].disabled) then
      return false;
    end;
  end;
  for q: Queue do
    if (queue[q].length != 0 & !queue[q].disabled) | queue[q].fetched != 0
     | queue[q].readIn | queue[q].inFlight != 0 | queue[q].wait != WAIT_NONE
     | queue[q].rewindReport | queue[q].resumeReport | queue[q].paused then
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
    queue[q].fetched := 0;
    queue[q].readIn := false;
    queue[q].readStale := false;
    queue[q].read := 0;
    queue[q].feEpoch := 0;
    queue[q].paused := false;
    queue[q].disabled := false;
    queue[q].inFlight := 0;
    queue[q].rewindReport := false;
    queue[q].resumeReport := false;
    queue[q].epoch := 0;
    queue[q].wait := WAIT_NONE;
    queue[q].parked := false;
    queue[q].entryCount := 0;
    queue[q].entryFenced := false;
    queue[q].overflow := false;
    queue[q].total := 0;
    queue[q].postsPending := 0;
  end;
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
  triggeredOpen := 0;
  disables := 0;
  failures := 0;
  sweepActive := false;
  undefine sweepNode;
end;

-- Software writes commands into a ring

procedure Append(q: Queue; c: CmdId; k: CmdKind);
begin
  cmd[c].phase := CMD_RING;
  cmd[c].kind := k;
  cmd[c].queue := q;
  cmd[c].applied := false;
  cmd[c].landed := false;
  queue[q].ring[queue[q].length] := c;
  queue[q].length := queue[q].length + 1;
  budget := budget - 1;
end;

ruleset q: Queue; c: CmdId; n: Node; p: OpId do
  rule "software writes a put or atomic"
    budget > 0 & !queue[q].disabled & queue[q].length < RING_LEN
    & cmd[c].phase = CMD_FREE & op[p].phase = PH_IDLE
  ==>
  begin
    Append(q, c, CMD_OP);
    cmd[c].p := p;
    op[p].phase := PH_RING;
    op[p].kind := OP_PUT;
    op[p].queue := q;
    op[p].node := n;
    op[p].settled := false;
    op[p].preFence := false;
    for i: OpId do
      op[p].after[i] := false;
    end;
  end;
end;

ruleset q: Queue; c: CmdId; n: Node; p: OpId do
  rule "software writes a triggered put"
    budget > 0 & !queue[q].disabled & queue[q].length < RING_LEN
    & cmd[c].phase = CMD_FREE & op[p].phase = PH_IDLE
  ==>
  begin
    Append(q, c, CMD_POST);
    cmd[c].p := p;
    op[p].phase := PH_RING;
    op[p].kind := OP_TRIGGERED;
    op[p].queue := q;
    op[p].node := n;
    op[p].settled := false;
    op[p].preFence := false;
    for i: OpId do
      op[p].after[i] := false;
    end;
  end;
end;

ruleset q: Queue; c: CmdId; k: CmdKind do
  rule "software writes a command without a tag"
    budget > 0 & !queue[q].disabled & queue[q].length < RING_LEN
    & cmd[c].phase = CMD_FREE
    & (k = CMD_FENCE | k = CMD_QUIET | k = CMD_ADD | k = CMD_BAD)
  ==>
  begin
    Append(q, c, k);
  end;
end;

-- With the consumer index counting arrived commands, software may rewrite a
-- slot whose command was fetched and then given back
ruleset q: Queue; i: RingPos do
  rule "software rewrites a slot behind the consumer index"
    !CONSUMER_COUNTS_TAKEN & budget > 0 & i < queue[q].length
    & i >= queue[q].fetched & cmd[queue[q].ring[i]].landed
  ==>
  begin
    error "CONSUMER passed a command not taken";
  end;
end;

ruleset q: Queue do
  rule "software disables a queue"
    disables < DISABLES & !queue[q].disabled
  ==>
  begin
    disables := disables + 1;
    queue[q].disabled := true;
  end;
end;

-- Front end

-- Whether the front end may send the next command of a queue
function CanRead(q: Queue): boolean;
var
  k: CmdKind;
begin
  if queue[q].read >= queue[q].fetched | queue[q].inFlight >= PIPE_LEN then
    return false;
  end;

  -- A disabled queue is read again to cancel what it holds
  if queue[q].disabled then
    return true;
  end;
  if queue[q].paused then
    return false;
  end;
  k := cmd[queue[q].buf[queue[q].read]].kind;
  if k = CMD_ADD | k = CMD_POST then
    return queue[q].read = 0 | !COUNTER_WAITS_FOR_TAKEN;
  end;
  if k = CMD_FENCE | k = CMD_QUIET then
    return queue[q].postsPending = 0 & !HasReleasedUnissued(q, !FENCE_WAITS_FOR_RELEASED);
  end;
  return true;
end;

procedure SendCommand(q: Queue; c: CmdId);
begin
  queue[q].pipe[queue[q].inFlight].c := c;
  queue[q].pipe[queue[q].inFlight].epoch := queue[q].feEpoch;
  queue[q].inFlight := queue[q].inFlight + 1;
  queue[q].read := queue[q].read + 1;
end;

ruleset q: Queue do
  rule "front end reads a command"
    CanRead(q)
  ==>
  var
    c: CmdId;
    k: CmdKind;
    p: OpId;
  begin
    c := queue[q].buf[queue[q].read];
    k := cmd[c].kind;
    if (k = CMD_ADD | k = CMD_POST) & !queue[q].disabled then
      -- A counter command or post takes effect as it leaves
      if k = CMD_POST then
        p := cmd[c].p;
        if op[p].phase != PH_RING then
          error "post takes effect twice";
        end;
        op[p].phase := PH_POSTED;
        CaptureAfter(p);
        queue[q].postsPending := queue[q].postsPending + 1;
        triggeredOpen := triggeredOpen + 1;
      else
        if cmd[c].applied then
          error "counter command takes effect twice";
        end;
        cmd[c].applied := true;
      end;
      if queue[q].read = 0 then
        Finish(c);
        RemoveOldest(q);
      else
        -- It stays in the buffer until the decision stage takes a marker
        SendCommand(q, c);
      end;
    else
      SendCommand(q, c);
    end;
  end;

  rule "front end fetches a command"
    !queue[q].readIn & !queue[q].paused & !queue[q].disabled
    & queue[q].fetched < queue[q].length
  ==>
  begin
    queue[q].readIn := true;
    queue[q].readStale := false;
    queue[q].readCmd := queue[q].ring[queue[q].fetched];
  end;

  rule "fetch data lands"
    queue[q].readIn
  ==>
  var
    c: CmdId;
  begin
    c := queue[q].readCmd;
    queue[q].readIn := false;
    undefine queue[q].readCmd;
    if queue[q].readStale & STALE_FETCH_DROPPED then
      queue[q].readStale := false;
    else
      queue[q].readStale := false;
      if queue[q].fetched = RING_LEN then
        error "front end buffer holds the oldest untaken commands";
      end;
      queue[q].buf[queue[q].fetched] := c;
      queue[q].fetched := queue[q].fetched + 1;
      if cmd[c].phase = CMD_RING then
        cmd[c].landed := true;
      end;
    end;
  end;
end;

-- The rewind gives back every buffered command but the head, which is kept
-- only while the budget of kept heads allows
ruleset q: Queue; keep: boolean do
  rule "front end rewinds a queue"
    queue[q].rewindReport
  ==>
  begin
    queue[q].rewindReport := false;
    queue[q].feEpoch := (queue[q].feEpoch + 1) % EPOCHS;
    queue[q].read := 0;
    queue[q].paused := true;
    for i: RingPos do
      if i >= (keep ? 1 : 0) & i < queue[q].fetched then
        undefine queue[q].buf[i];
      end;
    end;
    if !keep | queue[q].fetched = 0 then
      queue[q].fetched := 0;
    else
      queue[q].fetched := 1;
    end;
    if queue[q].readIn then
      queue[q].readStale := true;
    end;
  end;
end;

ruleset q: Queue do
  rule "front end resumes a queue"
    queue[q].resumeReport & !queue[q].rewindReport
  ==>
  begin
    queue[q].resumeReport := false;
    queue[q].paused := false;
  end;
end;

-- Ordering unit: decision stage

ruleset q: Queue; slotFree: boolean do
  rule "decision stage takes a ring command"
    queue[q].inFlight > 0
  ==>
  var
    c: CmdId;
    p: OpId;
    k: CmdKind;
    cancel: boolean;
    taken: boolean;
  begin
    c := queue[q].pipe[0].c;
    k := cmd[c].kind;
    if queue[q].pipe[0].epoch != queue[q].epoch & STALE_EPOCH_DROPPED then
      PopPipe(q);
    else
      if queue[q].length = 0 | queue[q].ring[0] != c then
        error "a command is taken out of ring order";
      end;
      cancel := queue[q].disabled;
      taken := true;
      if cancel | k = CMD_BAD then
        -- completes at once as failed
        if k = CMD_OP | k = CMD_POST then
          if op[cmd[c].p].phase != PH_RING then
            error "command takes effect twice";
          end;
          Discard(cmd[c].p);
        end;
      elsif k = CMD_ADD | k = CMD_POST then
        -- the marker of a counter command that already left
      elsif k = CMD_OP then
        p := cmd[c].p;
        if op[p].phase != PH_RING then
          error "operation takes effect twice";
        end;
        if !EntryBlocks(q, op[p].node) then
          CaptureAfter(p);
          EnterTable(p);
          queue[q].total := queue[q].total + 1;
        elsif slotFree then
          CaptureAfter(p);
          op[p].phase := PH_PARKED;
          queue[q].total := queue[q].total + 1;
          Block(q, WAIT_ENTRY, true);
          queue[q].waitNode := op[p].node;
        else
          taken := false;
          Block(q, WAIT_ENTRY, false);
          queue[q].waitNode := op[p].node;
        end;
      elsif k = CMD_FENCE then
        if !FenceMustWait(q) then
          queue[q].overflow := false;
          if queue[q].entryCount > 0 then
            queue[q].entryFenced := true;
          end;
          MarkPreFence(q);
        elsif slotFree then
          -- waits in a slot for the whole count, then takes effect
          Block(q, WAIT_FENCE, true);
        else
          taken := false;
          Block(q, WAIT_FENCE, false);
        end;
      else
        if queue[q].total = 0 then
          CaptureQuiet(q);
          CheckQuiet(q);
        else
          CaptureQuiet(q);
          if !slotFree then
            taken := false;
          end;
          Block(q, WAIT_QUIET, slotFree);
        end;
      end;
      PopPipe(q);
      if taken then
        Finish(c);
        RemoveOldest(q);
      end;
    end;
  end;
end;

-- A waiting command leaves its slot, or a blocked queue is told to go on
ruleset q: Queue do
  rule "wait of a queue ends"
    queue[q].wait != WAIT_NONE & WaitOver(q)
  ==>
  var
    p: OpId;
  begin
    if queue[q].parked then
      switch queue[q].wait
      case WAIT_ENTRY:
        for i: OpId do
          if op[i].phase = PH_PARKED & op[i].queue = q & op[i].kind != OP_TRIGGERED then
            EnterTable(i);
          end;
        end;
      case WAIT_FENCE:
        queue[q].overflow := false;
        if queue[q].entryCount > 0 then
          queue[q].entryFenced := true;
        end;
        MarkPreFence(q);
      case WAIT_QUIET:
        CheckQuiet(q);
      end;
    elsif queue[q].wait = WAIT_QUIET then
      undefine queue[q].quietNeeds;
    end;
    queue[q].wait := WAIT_NONE;
    undefine queue[q].waitNode;
    queue[q].parked := false;
    queue[q].resumeReport := true;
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
      op[p].late := false;
      queue[q].total := queue[q].total + 1;
    else
      -- A stored post is ordered at its release, not at its post
      op[p].phase := PH_STORED;
      op[p].preFence := false;
      ForgetPredecessor(p);
      ForgetForQuiets(p);
    end;
  end;
end;

ruleset p: OpId do
  -- One released from a list is ordered when the ordering unit takes it
  rule "counter update releases a stored operation"
    op[p].phase = PH_STORED
  ==>
  begin
    op[p].phase := PH_RELEASED;
    op[p].late := true;
  end;

  -- A released operation that must wait takes a slot kept for releases
  rule "released operation enters ordering"
    op[p].phase = PH_RELEASED
  ==>
  begin
    if op[p].late then
      queue[op[p].queue].total := queue[op[p].queue].total + 1;
      CaptureAfter(p);
    end;
    if EntryBlocks(op[p].queue, op[p].node) then
      op[p].phase := PH_PARKED;
    else
      EnterTable(p);
    end;
  end;

  rule "parked release leaves its slot"
    op[p].phase = PH_PARKED & op[p].kind = OP_TRIGGERED
    & !EntryBlocks(op[p].queue, op[p].node)
  ==>
  begin
    EnterTable(p);
  end;
end;

-- Without the fix, a block also drops the queue's released operations that
-- are on their way into the ordering unit
ruleset p: OpId do
  rule "block drops a released operation"
    !RELEASES_KEPT & op[p].phase = PH_RELEASED & queue[op[p].queue].rewindReport
  ==>
  begin
    Discard(p);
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

    -- Drop packets to and from the node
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
        end;
      end;
    end;
    if !SweepBusy() then
      sweepActive := false;
      undefine sweepNode;
    end;
  end;
end;

rule "all work done"
  Quiescent()
==>
begin
  if triggeredOpen != 0 then
    error "a posted triggered operation never completes";
  end;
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
       & (op[p].phase = PH_ISSUED | op[p].phase = PH_ACTIVE)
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
       & op[p].phase != PH_RING
       & op[p].phase != PH_POSTED
       & op[p].phase != PH_STORED
       & !(op[p].phase = PH_RELEASED & op[p].late) then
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

invariant "front end buffer holds the oldest untaken commands"
  forall q: Queue do
    queue[q].fetched <= queue[q].length
    & forall i: RingPos do
        i < queue[q].fetched -> queue[q].buf[i] = queue[q].ring[i]
      end
  end;

invariant "a waiting queue is paused or about to be"
  forall q: Queue do
    (queue[q].wait != WAIT_NONE & !queue[q].disabled)
      -> (queue[q].paused | queue[q].rewindReport)
  end;

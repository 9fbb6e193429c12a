Protocol models
===============

Four Murphi models check the parts of the engine whose correctness rests on
a protocol rather than on a datapath. The first is the fence, quiet and
failure protocol of the ordering unit and the tracker, written as messages
between units. The second takes the triggered posts, their answers, the
trigger slots and the two outstanding counts of each queue out of the first,
so that they fit the time limit, and adds the completion records that follow
the retirements. The third checks the post and release path
as its last revision builds it, with released lists per queue, the walker
and the disable sweep. The fourth is the atomic unit's pipeline and cache,
written cycle by cycle. All run in rumur at the smallest sizes at
which requests collide, and what they found belongs in the Tahiti-RMA
interface specification.

Fence, quiet and failure model
------------------------------

The model (``model/fence_quiet.m``) holds two queues, two destination nodes
and three tags shared by both queues. Software writes three commands in all,
chosen freely among put, triggered put, fence, quiet, counter add and a
malformed command, to either queue and either node, and it may disable one
queue at any time. An atomic behaves as a put here.

Each queue has a host ring, a front end part and an ordering unit part. The
ring holds the commands that software has written and the ordering unit has
not taken, up to two, so its start is the consumer index and software writes
only into a slot that the consumer index has passed. The front end fetches
the ring one command at a time, with at most one read in flight per queue,
and keeps the commands whose data has landed in ring order in its buffer,
with a read pointer and the queue's replay epoch. It sends the
next unread command into a one-place pipe to the ordering unit, stamped with
its epoch, unless the queue waits. A fence or quiet is sent only when no post
of its queue is unanswered and no released operation of its queue is on its
way to the ordering unit. A counter add or a post takes effect as it leaves
the front end, and leaves only when every earlier command of its queue has
been taken. These are the post rules of the earlier design. Posts and
counter commands now take effect in the decision stage, and the post and
count model checks that path without the front end. A disabled queue is read
again while it waits, and its commands are cancelled.

The decision stage takes the head of a queue's pipe. A command with a stale
epoch is dropped. Otherwise a malformed or cancelled command completes at
once, a fence executes and a quiet completes when nothing holds them, and a
put to a fenced entry, a quiet with a whole count above zero, or a fence on an
overflowed queue must wait. Whether a ring parking slot is free is chosen
freely at each decision. With a slot, the command is taken and parked. Without
one, the queue is blocked and the command is not taken. Either way the
queue's epoch is bumped and a rewind is reported, and once what the queue
waits for has cleared, the parked command leaves its slot and the queue is
reported free to go on. The front end applies the reports in order: a rewind
bumps its epoch, moves the read pointer back to the oldest untaken command
and stops the queue, and a resume lets it go on. With the rewind the front
end gives back every buffered command but the oldest, which it may keep or
give back too (chosen freely, as the slots in use decide in the engine), and
marks a read in flight stale. Data of a stale read is dropped when it lands.
A stopped or disabled queue fetches nothing, so given-back commands are read
again from the ring once the queue goes on, and those of a disabled queue
never are. The model reads a disabled queue again at once, also while it is
blocked, where the front end waits for a blocked queue's resume first, and it
has no queue error or disabled events, so their wait for the whole count is
checked only in simulation. Each queue has a one-entry
destination table, a whole count, an overflow mark and a count of posts that
the counter unit has not answered. A put is counted in the table entry, or
issues untracked and marks the queue overflowed when the entry holds another
node.

The counter unit answers a post either by releasing it at once (its threshold
has passed) or by storing it, and it releases a stored post at any later time.
A released operation enters the ordering unit through its own input, never
carries an epoch and is never dropped, and parks in a slot kept for releases
when its entry is fenced, without holding its queue. One released at its post
counts in its queue's whole count from its post. One released from a list
counts, and is ordered, from the moment the ordering unit takes it. The model
counts a parked release in no table entry, so a fence of its queue waits for
it as a fence on an overflowed queue does. The ordering unit instead counts a
parked operation in its entry when it parks, so that a later fence sets the
entry's fenced bit and later operations to the node wait for it. Both make a
later operation wait for the parked one, but the model does not check the
ordering unit's way, and the model clears a fenced bit in the step of the
retirement, not two cycles after a release.

The tracker records an issued operation, or completes it at once as failed
when its node is in the failed map. The fabric is a multiset of requests and
acknowledgements, at most one per tag, delivered in any order. A request's
data lands at the target when it is delivered, and the target's
acknowledgement is sent in the same step.

The transport can fail one node. From then on it drops every packet to and
from that node. The tracker accepts the failure notice when no sweep is
running, sets the failed map, and sweeps every entry, in any order. A swept
put completes as failed at once.

The model checks the following.

.. list-table::
   :header-rows: 1

   * - Check
     - How it is made
   * - Fence order
     - When a write lands, no write to the same node that was ordered before
       a fence of the same queue, and that this write follows, is still
       unlanded. Ring operations are ordered when the decision stage takes
       them, and triggered operations when they are released at their post or
       taken by the ordering unit.
   * - Exactly once
     - Every completion comes from a live tag with no packet in flight. A
       second completion finds the tag free and is an error. A command that
       takes effect a second time, a counter add applied twice, a post made
       twice and a command taken out of ring order are errors. A posted
       triggered operation that never completes is an error at the end.
   * - Quiet
     - A quiet completes only after every operation ordered before it has
       completed, including a post answered by release.
   * - Unexpected messages
     - A request or acknowledgement that the receiving state does not expect
       is an error.
   * - Counts
     - The table count and the whole count equal the number of live
       operations that they stand for. A queue that waits and is not disabled
       is stopped at the front end or about to be.
   * - Give-back and refetch
     - The front end buffer always holds the oldest untaken commands of the
       ring in ring order, so a command given back and fetched again takes
       effect exactly once, and stale fetch data never enters the buffer.
       The consumer index passes only taken commands, because a command
       leaves the ring only when it is taken. Commands that a disabled queue
       gave back are the only ones allowed to stay unfinished at the end.
   * - Progress
     - Rumur's deadlock check shows that every state in which work remains
       has a step, and the liveness property shows that from every state a
       state with every command, operation and quiet completed can be
       reached.

Post and count model
--------------------

The model (``model/post_order.m``) holds two queues, two destination nodes,
three tags, one counter and one trigger slot. Software writes four commands
in all, chosen freely among put, triggered put, counter add, fence and quiet,
to either queue and either node. A put may also add one to the counter when
it completes, and a triggered put has a threshold of 0 or 1. The counter
stays at 1 once it gets there, which is the highest threshold. Each queue has
a one-entry destination table, an overflow mark, two outstanding counts with
a select bit, and a count of unanswered posts.

The model has no front end. The decision stage takes the head of each ring
directly, and a head that must wait either parks (it is taken and its queue
stops behind it) or blocks (it is not taken and is decided again when its
wait ends). Which of the two happens is chosen freely at each decision, as a
free parking slot would decide. Replay, give-back and epochs are left to the
fence model.

The decision stage handles the heads as follows.

.. list-table::
   :header-rows: 1

   * - Head
     - Decision
   * - put
     - Joins the current count and takes its entry, a free entry, or none
       (the table is then overflowed). It issues, or it waits for its fenced
       entry, counted in the entry with the number of entry operations ahead
       of it.
   * - triggered put with a credit
     - Takes a trigger slot credit, counts as unanswered, and goes on the
       counter command path.
   * - triggered put without a credit
     - Completes at once as failed, and the queue goes on.
   * - counter add
     - Goes on the counter command path.
   * - fence or quiet with a post of its queue unanswered
     - Blocks.
   * - fence or quiet whose switched wait ended while it was blocked
     - Completes at once and applies nothing. Every fence tests this,
       because a fence that switched has cleared the overflow mark.
   * - fence on a table that is not overflowed
     - Sets the fenced bit of a busy entry.
   * - quiet, or fence on an overflowed table
     - Blocks if the count that is not selected is not zero. Completes at
       once if the current count is zero, and a fence then clears the
       overflow mark. Otherwise it switches counts and waits for the old
       count to drain, and a fence also sets its fenced bit, clears the
       overflow mark and marks its queue as switched by a fence.

The counter command path holds two commands in decision order. A counter
command that finds it full, or a post that finds every answer place taken,
may wait at the decision stage's input, and no other ring command is decided
meanwhile, but list releases and answers still are. The counter unit takes
an add at once. It takes a post only when the counter has no release run in
progress and one of its slots is free. A post whose threshold has passed is
answered with its release, which waits in the answer buffer and then takes
the post's place in the decision stage, where it joins the current count and
checks its entry as a put does. Its credit comes back when the answer
arrives. Any other post is stored and answered on the stored lane in the
same step. An add or a completion that brings the counter to a stored post's
threshold starts a release run, which sends each due post on the path of
list releases and ends when the last one has left. A slot that the counter
unit frees is recycled before it can be used again.

The decision stage takes a list release at any time, returns its credit, and
orders it there. The release joins the current count, and it parks for the
drain of the old count when its queue was switched by a fence and that count
is not zero. Such a release takes an entry as a put does, and leaves once
the old count has first read zero, even if later operations join that count
again after the next switch.

The tracker and the fabric are those of the fence model, and so is the node
failure, which every run leaves off (see Results). An operation retires in
the step in which the tracker takes its acknowledgement. The retirement
lowers the count that the operation joined and the entry-ahead count of
every operation waiting on the entry, and puts the operation's completion
record at the tail of the records that the merge has not taken. At most
three records are owed, and while three are, the tracker takes no
acknowledgement and the sweep retires nothing. The merge takes the head
record at any time, and the counter unit counts a successful put when its
record is taken.

A quiet, or a fence that waits for the whole count, reports its completion
through the merge as follows.

.. list-table::
   :header-rows: 1

   * - Completion
     - Report
   * - at once in the decision stage (its count is zero, or its switched
       wait ended while it was blocked)
     - Enters the decision stage's completion FIFO of two and notes the
       records owed at that moment. It leaves the FIFO, in any order with
       later records, once that many records have been taken.
   * - parked, once its old count has drained
     - Is offered to the merge, one at a time, and notes the records owed
       when it is first offered. Records pass until that many have been
       taken. It then goes ahead of later records, once the completion FIFO
       is empty, and its queue waits until it has gone.

The decision stage decides no quiet or fence while the FIFO is full or a
drained one is offered. The ordering unit holds every entry of its completion
FIFO by the same noted count (microarchitecture notes, Retirement).

The model checks the following.

.. list-table::
   :header-rows: 1

   * - Check
     - How it is made
   * - Fence order
     - When a write lands, no write to the same node that was ordered before
       a fence of the same queue, and that this write follows, is still
       unlanded. A ring operation is ordered where the decision stage takes
       it, a release at once at its post, and a list release where the
       decision stage takes it. A fence is ordered where it sets its fenced
       bits.
   * - Quiet
     - A quiet completes only after every operation ordered before it has
       completed, a post's release at once included. It is reported only
       after the records of those operations, and so is a fence that waits
       for the whole count.
   * - Records
     - Every retirement is owed exactly one record until the merge takes
       it, and the records of a queue are taken in the order in which their
       operations retired. A completion waits only for records that are
       owed, and at the end none is.
   * - Waits
     - Every operation in the count that a quiet or fence drains was ordered
       before it, so later operations never delay it. The count that is not
       selected is empty whenever no such wait is open.
   * - Exactly once
     - A command, post or answer that takes effect twice is an error, as is a
       completion from a state that cannot complete. At the end only stored
       posts whose threshold was never reached may be left.
   * - Unexpected messages
     - An answer for an operation that is not posted, a credit returned that
       was not taken and a post that reaches the counter unit without a free
       or recycling slot are errors.
   * - Counts
     - Both outstanding counts, the table count and the unanswered count
       equal the operations they stand for. The credits and the counter
       unit's slots add up to the trigger slots.
   * - Deadlock
     - Rumur's stuck check finds every state in which work remains and no
       rule can fire.
   * - Progress
     - In the progress run, every state can reach a state with all work done
       (rumur's liveness).

The model runs in three settings, all from the same file. The standard run
is the one described above. The progress run has three commands and adds the
liveness proof, which does not finish within the time limit with four
commands. The stall run has one node, two trigger slots, one place on the
counter command path, and release runs that end only when the decision stage
has taken their last release, as a run longer than the release buffers would
if the counter unit's runs depended on the ordering unit.

The shared limit of open posts, the answer buffer, the one release stream
and the release runs of this model are those of the release revision. The
released list and sweep model checks the rules that replace them.

Released list and sweep model
-----------------------------

The model (``model/post_release.m``) checks the post and release path as the
revision of that path builds it: released lists per queue, the hand-back of
a release that must wait, where a release takes its place, open posts
counted per queue, the walker beside the update pipeline, and the disable
sweep. It holds two queues, one destination node, one counter, two trigger
slots, one kept parking slot, post room for one post, one place on the
counter command path and two on the release stream. A triggered operation
keeps its tag as its trigger slot. Software writes up to a set number of
commands of each kind to either queue, whose ring holds four, before the
first decision, and it may disable a queue at any time. Writing every
command first loses no order of events, because the decision stage may take
a command at any time after it is written.

Each queue has a destination table of one entry, whose count is the sum of
its two outstanding counts, with a fenced bit. It also has a count of open
posts, a count of unanswered posts, its ready bit (the level that tells the
counter unit that the queue can take a release now) and a mark for a release
of the queue in a kept parking slot. The decision stage takes the head of a
ring as follows.

.. list-table::
   :header-rows: 1

   * - Head
     - Decision
   * - put
     - Waits while its entry is fenced and busy. Otherwise it joins the
       current count and issues.
   * - triggered put, no trigger slot free
     - Completes at once as failed, and the queue goes on.
   * - triggered put, trigger slot free
     - Is refused while the post room or the counter command path is full,
       and its queue waits while other queues go on. Otherwise it takes a
       slot and post room, opens a post, and goes to the counter unit with
       the current count select.
   * - counter add
     - Waits for room on the counter command path.
   * - fence
     - Waits until its queue has no open post, then sets the fenced bit of
       a busy entry.
   * - quiet
     - Waits until its queue has no open post. It completes at once when
       the current count is zero. Otherwise it switches counts and holds
       its queue until the old count has drained.
   * - any command of a disabled queue
     - Completes as cancelled.

The decision stage takes the head of the release stream at any time.

.. list-table::
   :header-rows: 1

   * - Release
     - Decision
   * - of a disabled queue
     - Completes as cancelled, and its trigger slot is freed.
   * - whose entry is fenced and busy
     - Parks if its queue holds no parked release and a kept slot is free,
       and its trigger slot is freed. Otherwise it is handed back to the
       head of its queue's released list, and the queue's ready bit is
       cleared until the entry no longer blocks.
   * - any other
     - Its trigger slot is freed and it leaves the ordering unit. A list
       release joins the current count and takes its place in its queue's
       order there. A release at once joins the count select of its post
       and closes its open post.

A parked release leaves in the same way once its entry no longer blocks.

Posts and adds reach the counter unit in decision order. An add raises the
count at once, whatever the walker does. A post of a counter that has posts
in the walker goes to the walker behind them. Otherwise a post whose
threshold has passed, while the head of the list is not due, is answered at
once and appended to its queue's released list. Any other post is linked as
the only node, appended at or above the tail's threshold or prepended below
the head's, and answered, or else it goes to the walker. The walker walks
one post at a time, and it starts a walk only while the head is not due. A
post that waited in the walker is placed again when its walk starts, because
the list may have changed. A walk step reads the threshold of the next node
and moves on when that is at or below the post's threshold. Otherwise the
walk keeps the next link it read and writes its links in a later step, which
answers the post. While a walk runs, the counter's due heads wait. At any
other time the counter releases a due head to the tail of its queue's
released list, one per step. The counter unit sends the head of the released
list of any queue whose ready bit is set, while the release stream has room,
which stands for every order that the round-robin pick can give.

A disable cancels the queue's commands and sets its ready bit, so that its
released list drains. The sweep starts once no post of the queue is
unanswered. It reads every trigger slot once, in any order, and waits at a
slot in the counter's list while a walk runs. A slot of the queue in the
counter's list is unlinked, one in the queue's released list is taken off,
and each completes as cancelled and is freed. The queue reports disabled
once the sweep has ended and the queue has no command left, no open post,
nothing in either count, no release on the release stream and no release
in a kept slot.

Operations issue to the node, and a write lands and is acknowledged in one
step, at any time. The model checks the following.

.. list-table::
   :header-rows: 1

   * - Check
     - How it is made
   * - Ownership
     - Every trigger slot is in exactly the one place that its state names
       (the counter command path, the walker, the counter's list, its own
       queue's released list or the release stream). Credits and held
       slots add up to the trigger slots, post room and unanswered posts to
       the post room, and the kept slots hold at most one release of each
       queue. A walk that reads a slot that has left the list, links after
       one, or writes a next link that has changed since it read it is an
       error.
   * - Fence order
     - As in the post and count model. A list release is ordered where it
       leaves the ordering unit, and a release at once at its post.
   * - Quiet
     - A quiet completes only after every operation ordered before it,
       releases at once included.
   * - Posting order
     - A release from the counter's list, or at once, finds no earlier post
       of the same threshold still in the list or the walker.
   * - Due releases
     - A walk never starts while a release that was due when the last walk
       wrote its links is still in the list, so a due release waits for at
       most one walk.
   * - Disable
     - No release of a disabled queue issues from the release stream, and
       nothing of the queue is left anywhere when it reports disabled.
   * - Exactly once
     - An operation that completes twice is an error. At the end only list
       nodes whose threshold was not reached may be left.
   * - Counts
     - Both outstanding counts and the open and unanswered post counts equal
       the operations they stand for. The list is ordered by threshold. The
       count that no quiet waits for is empty.
   * - Deadlock
     - Rumur's stuck check finds every state in which work remains and no
       rule can fire.
   * - Progress
     - In every run but the walk run, every state can reach a state with all
       work done (rumur's liveness).

The model runs in four settings from the same file, because one run with
every feature did not finish within five minutes. The release run has
thresholds 0 and 1, one put, two triggered puts, one counter add, one fence
and one quiet. The disable run has the same commands without the quiet, and
one disable. The walk run has three trigger slots, thresholds up to 2, three
triggered puts, two counter adds and one disable, so that a walk can meet
the sweep, a due head and a second post. The chain run is the walk run on
one queue with four tags, a ring of six commands, four triggered puts, post
room for two and no disable, so that a post can wait in the walker while a
later post of the same threshold arrives.

Atomic pipeline model
---------------------

The model (``model/atomic_pipe.m``) has a cache of two lines with
least-recently-used replacement, three host lines and four words. Words 0 and
1 share host line 0, and words 2 and 3 lie alone on host lines 1 and 2, so a
third line forces an eviction. Values are kept modulo 2. Three atomics arrive
per run, each a fetch-add of one or a compare-swap of 0 for 1, on any word, in
any order, as atomics from several initiators would.

Every rule of the model is one clock cycle of the unit, and host memory, the
writer and software act between cycles, so every latency is possible. In
one cycle, the operation in stage 1 reads its word from the cache, or from the
writeback register when that holds the same word. The operation in stage 2
computes. The writeback register writes the cache line, moves the line's
operation count to its write-through count, and queues the write-through. The
lookup then takes one operation, replays first, and sends a hit to stage 1
unless the operation now in stage 2 is on the same word. A miss allocates a
free line, or the least recent line that has no operation or write-through
outstanding, and waits for its fill. A later operation to a line that is
being filled joins that line's wait list, and operations to other lines go
on.

Write-throughs complete in issue order, and an atomic's response is released
with its write-through's response. A fill read is served at any time between
its issue and its return, so it can pass pending write-throughs and other
writes. One fill is outstanding at a time.

A writer requests bursts in order, each to a whole host line. The oldest
request is decided in the clock step, ahead of the lookup. A host line with
no cache line (valid or filling) in an open bucket with room takes a write
ticket, which adds one to its bucket and is granted at once. Any other host
line, or one whose bucket a waiting fill has closed, takes a lock. From then
on new operations to the line wait, and the lock is granted once the line has
no operation or write-through outstanding and is not being filled, and the
line is invalidated. Host lines 0 and 1 share bucket 0 and host line 2 has
bucket 1. A bucket holds at most one ticket, and a request that would
overflow it waits. A granted
burst writes its line at any later time and then returns its grant. The
writer may drop a burst at any time before it writes. A request cannot be
withdrawn, so a dropped burst returns its grant as soon as it is granted. A
fill that has not been issued waits while a granted lock covers its line or
its bucket is not zero, and every fill that has not been issued closes its
bucket.

The model runs in three settings, each under five minutes. The standard run
has one burst per run, to host line 0, three atomics, one software store and
invalidation, and the progress proof. The ticket run has two bursts to host
lines 0 and 1, which collide in one bucket, two atomics and one host error,
with drops, but without the software store or the progress proof. The
invalidation run has three atomics, two software stores and one host error,
with the progress proof but without bursts. The ticket and invalidation runs
are generated from the same file by ``make model``. A run with the store,
the burst and the host error together took more than five minutes, so each
run leaves out one of them.

Host memory fails one write-through or one fill per run, where errors are
on. After a write-through error, the line is held, its operations and
write-throughs finish, and then it is invalidated and later operations
refill it. After a fill error, the oldest operation waiting on the line
fails and the others refill it.

Software stores to word 1 after the atomics on that word have finished, and
then writes the invalidate register. No atomic arrives on that word until
software has seen the invalidation done. In the invalidation run software
may store again and write the register a second time while the first
invalidation is pending. Each write marks every line that is valid or whose
fill has been issued. A marked line is held as a filling line is, so new
operations to it join its wait list, and operations to other lines go on.
In the clock step a marked line that is valid and has no operation or
write-through outstanding is invalidated, and its waiting operations then
refill it. The invalidation is pending while any line is marked. A ghost
count takes the write-throughs outstanding or in the pipeline at the last
write, and each write-through answered after it counts it down, so once the
count is zero and no marked line is filling, every write-through and fill
that the invalidation waits for is done. The model then checks that no line
is marked at the end of the next clock step.

The model checks the following.

.. list-table::
   :header-rows: 1

   * - Check
     - How it is made
   * - Data
     - A ghost value per word follows the operations in the order in which
       they compute. Every fetched value must equal it, and when the model
       is idle, host memory must hold it. After a write-through error on the
       last update of a word, the value before that update is also accepted.
   * - Order
     - Operations to one host line compute in arrival order.
   * - Ownership
     - At most one line holds a host line. While a burst holds a lock or a
       ticket and has not written, no valid line holds its host line, and no
       line of it has a fill in flight or an operation or write-through
       outstanding. A burst whose data lands while a fill of its line is in
       flight is an error (a fill would return data older than a granted
       write). No fill that has been issued covers a host line with a
       write-through outstanding.
   * - Grants
     - Each bucket's count equals the tickets held in it and never passes its
       limit. A grant returned twice, or by a burst that holds none, is an
       error. A run ends only with every burst done and every count zero.
   * - Counts
     - A line's operation count equals the operations in its pipeline stages,
       and no count goes below zero.
   * - Invalidation
     - Only valid lines and lines whose fill has been issued are marked. Once
       the write-throughs and fills that the last write of the invalidate
       register waits for are done, the invalidation ends in the next clock
       step, so operations that arrive later cannot extend it.
   * - Deadlock
     - Rumur's stuttering check finds every state in which nothing but idle
       clocks can happen before the work is done.
   * - Progress
     - From every state, a state with all work done is reachable (rumur's
       liveness). Because the model is finite, every run in which host memory
       keeps answering and every enabled step is eventually taken finishes its
       work.

Running the models
------------------

You run every model and setting from the repository root::

   make model

The target generates each verifier with rumur, compiles it with
``cc -O2 -mcx16``, and runs it with a limit of fifteen minutes. It fails if a
model reports an error or a deadlock, or does not finish in time. Verifiers,
logs and traces are written to ``build/model/``, or to ``model/`` in the
folder that ``BUILD`` names. The target runs outside CI.
A verifier uses every core unless you limit its threads, for example with
``make model MODEL_THREADS=2`` on a shared machine. One run of a model is
``make model-run-post_order``, for example.

Each model holds a switch for the fix it led to. To see the counterexample
again, run::

   make model-counterexamples

This builds each model once for every fix with that fix switched off, runs it
on one thread so that the trace is a shortest one, with a limit of fifteen
minutes, checks that the expected property fails, and prints the rules of the
trace. A single one runs as ``make
model-counterexample-fence_quiet-STALE_EPOCH_DROPPED``, for example.

Rumur's verifiers use every core by default. On a shared machine you can
give them fewer, for example with ``MODEL_RUMUR_FLAGS="--pack-state off
--set-capacity 2147483648 --threads 2"`` on the make command line.

Results
-------

The table gives the runs of ``make model`` used for this page. They ran on an
8-core machine shared with other jobs, whose load average stayed between 10
and 20 for the first atomic pipeline runs and near 42 for the fence model,
so the times are upper bounds. The two atomic pipeline runs in the table were
made later, with a load average of about 45. They were run again with the
invalidation marks on two threads, at a load average between 40 and 45, and those
figures are in the table. With the store, the burst and the host error all
in the standard run, that run took 366 seconds (3,619,303 states), so the
host error moved to the ticket run and to a new invalidation run. A later run
of the fence model at a load average near 11 took 61 seconds. The fence
model row is the model with give-back and refetch, run from its verifier
built by ``make model`` at a load average near 55. It took 635 seconds, more
than the former limit of five minutes, so the limit is now fifteen minutes.
The three post and count rows were measured by ``make model``, through its
run targets for that model with ``MODEL_THREADS=2``, at a load average
between 8 and 16. The three runs took 5 minutes 37 seconds in all, with
generation and compilation. The four released list and sweep rows were
measured by ``make model`` through their run targets with
``MODEL_THREADS=1``, on one core each, at a load average near 40, and took
224 seconds in all.
With the released list and sweep model added, and its output moved under
the build folder, a whole ``make model`` with ``MODEL_THREADS=2`` at a load
average between 30 and 55 passed every run in 21 minutes, with the state
counts of the table for every model but the post and count model, whose
rows were measured again since.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Seconds
     - Result
   * - Fence, quiet and failure
     - 4,502,247
     - 23,902,270
     - 635
     - no error
   * - Post and count, standard run
     - 2,336,098
     - 11,120,683
     - 202
     - no error
   * - Post and count, progress run
     - 85,493
     - 344,994
     - 12
     - no error, liveness proved
   * - Post and count, stall run
     - 669,409
     - 3,209,403
     - 65
     - no error
   * - Released list and sweep, release run
     - 168,271
     - 430,821
     - 28
     - no error, liveness proved
   * - Released list and sweep, disable run
     - 465,169
     - 1,856,535
     - 96
     - no error, liveness proved
   * - Released list and sweep, walk run
     - 947,486
     - 3,760,056
     - 94
     - no error
   * - Released list and sweep, chain run
     - 66,211
     - 161,853
     - 6
     - no error, liveness proved
   * - Atomic pipeline, standard run
     - 1,822,231
     - 5,836,616
     - 183
     - no error, liveness proved
   * - Atomic pipeline, ticket run
     - 1,240,130
     - 4,000,811
     - 96
     - no error
   * - Atomic pipeline, invalidation run
     - 942,564
     - 3,304,537
     - 88
     - no error, liveness proved

With each of its switches off in turn, the post and count model failed on
one thread through ``make model-counterexamples``, two at a time, at a load
average between 1 and 19, after 20,377 states and 1 second
(``WAIT_FOR_ANSWERS``), 64,857 states and 6 seconds
(``RELEASE_ANSWERS_POST``), 324,729 states and 41 seconds
(``POST_FAILS_WITHOUT_SLOT``), 1,926,270 states and 292 seconds
(``SWITCHED_FENCE_HOLDS_RELEASES``), 383,623 states and 49 seconds
(``DONE_COUNTS_RECORDS_AHEAD``), 265,182 states and 29 seconds
(``AT_ONCE_COUNTS_RECORDS_AHEAD``), and, in the stall run, 402,237 states
and 60 seconds (``RELEASES_PASS_HELD_INPUT``).

Both switches of the completion records end in a quiet that is reported
ahead of the record of a put of its queue. Each trace starts with a put and
a quiet written to one queue, and the decision stage takes the put, which
issues. With ``DONE_COUNTS_RECORDS_AHEAD`` off, the quiet switches counts
and parks, the put lands and retires, and the drained quiet is offered to
the merge and taken while the put's record is still owed. With
``AT_ONCE_COUNTS_RECORDS_AHEAD`` off, the put lands and retires first, and
the quiet finds both counts at zero, completes at once, and leaves the
completion FIFO while the put's record is still owed. The ordering unit
holds every entry of its completion FIFO by a count of the records owed at
its decision (microarchitecture notes, Retirement), which is the rule of the
second switch.

To show that the record checks can fail, the standard run was also run once
on one thread, outside ``make model``, with an error placed in each. A merge
that may take any record failed "a record passes an earlier record of its
queue" after 641,395 states and 75 seconds, and a tracker that drops the
third owed record failed "every retirement is owed exactly one record" after
1,472,316 states and 187 seconds.

With each of its switches off in turn, the released list and sweep model
failed on one thread through ``make model-counterexamples``, at a load
average between 30 and 55, after 98,808 states and 10 seconds
(``AT_ONCE_OPEN_UNTIL_LEAVES``), 449,257 states and 100 seconds
(``REPORT_WAITS_FOR_PARKED``), 489,193 states and 76 seconds
(``WALK_HOLDS_RELEASES``), 115,163 states and 7 seconds
(``SWEEP_WAITS_FOR_ANSWERS``), 427,517 states and 73 seconds
(``SWEEP_WAITS_FOR_WALK``), 9,807 states and 1 second
(``RELEASES_CANCELLED_AT_DECISION``), 42,826 states and 5 seconds
(``WALKER_KEEPS_POSTING_ORDER``) and 57,038 states and 10 seconds
(``DUE_CHAIN_BEFORE_WALK``).

To show that the released list and sweep runs reach the cases they are
meant for, each of the following was also run once, outside ``make model``,
with an error placed on it, and each error was reached: a hand-back and a
parked release leaving its slot, a post refused for post room and a quiet
that switches counts (release run), a release parked while its queue is
disabled (disable run), the sweep waiting for a walk and a post placed again
when its walk starts (walk run), and a post that finds no trigger slot
(chain run).

The post and count model was also run once with one queue and five
commands, enough for a quiet or fence behind a fence's drain and a
release parked for it. It was generated from the model with those two
constants changed and the same generator and compiler options, outside
``make model``, because it takes too much of the limit. It explored
4,691,291 states and fired 22,021,250 rules in 487 seconds on two threads,
at a load average that rose from 10 to 45, with no error.

The post and count model also holds a node failure, which no run of
``make model`` turns on. With three commands and one failure, whose sweep
also waits while three records are owed, it explored 1,108,944 states and
fired 6,019,534 rules in 84 seconds on two threads with no error, without
the liveness proof.

The fence model before the replay was added (no front end, four commands,
fetching atomics and a separate target step) was also run once with two node
failures, so that a second notice arrives during a sweep. It explored
4,972,444 states and fired 28,717,810 rules with no error. The model with the
replay was run twice in larger sizes, with two places in the pipe and three
in the buffer, and with four commands and a two-command buffer. Neither
finished within fifteen minutes, and neither had reported an error when it
was stopped.

With each replay switch off in turn, the fence model failed on one thread
after 431 seconds (``COUNTER_WAITS_FOR_TAKEN``), 23 seconds
(``STALE_EPOCH_DROPPED``), 48 seconds (``RELEASES_KEPT``) and 151 seconds
(``FENCE_WAITS_FOR_RELEASED``), at a load average near 42. The second ran
through its make target. The others ran with the same generator and compiler
options outside it. The two give-back switches were run through their make
targets at a load average near 40 and failed after 252 seconds and 1,500,745
states (``STALE_FETCH_DROPPED``) and 169 seconds and 837,922 states
(``CONSUMER_COUNTS_TAKEN``).

Each rule that the models depend on was also removed in turn, and the model
then failed as shown. The first eight rows were found with the fence model
before the replay was added, and were not run again since. The next three
are the replay's switches, run with the model as it is now. The atomic
pipeline rows were made before write tickets were added and have not been run
again, except for the switches of the counterexamples below and the last four
rows, which are those switches for the invalidation marks, run with the model
as it is now.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Model reports
   * - Fence waits for unanswered posts
     - post-fence write lands first
   * - Fenced bit set on a busy entry
     - post-fence write lands first
   * - Fence on an overflowed queue waits for a whole count of zero
     - post-fence write lands first
   * - Parked or released operation checks the fenced bit
     - post-fence write lands first
   * - Quiet waits for unanswered posts
     - quiet completes too early
   * - Released operation counts in the whole count from its release
     - quiet completes too early
   * - Sweep waits for an in-flight result write
     - completion with a local write in flight
   * - Tracker checks the failed map at allocation
     - deadlock
   * - Counter command or post leaves only once earlier commands are taken
     - command takes effect twice
   * - Decision stage drops commands with a stale epoch
     - command taken out of ring order
   * - Released operations are never dropped
     - whole count no longer matches its operations
   * - Stage 1 forwards from the writeback register
     - fetched value fits no serial order
   * - One bubble between operations on one word
     - fetched value fits no serial order
   * - Eviction only without write-throughs outstanding
     - write-through count goes below zero
   * - Line held after a write-through error until drained
     - operation count no longer matches the pipeline
   * - Line invalidated after the drain
     - deadlock
   * - A line whose fill has been issued is marked
       (``MARK_FILLS_IN_FLIGHT``)
     - fetched value fits no serial order
   * - A marked line waits for its write-throughs as well as its operations
       (``MARK_WAITS_FOR_WRITES``)
     - write-through count goes below zero
   * - New operations to a marked line wait (``MARKED_LINE_HOLDS_OPS``)
     - invalidation outlasts the write-throughs and fills it waits for
   * - A write while an invalidation is pending marks lines
       (``REQUEST_WHILE_PENDING_MARKS``, invalidation run)
     - fetched value fits no serial order
   * - Interlock grant waits for operations and write-throughs
     - operation count no longer matches the pipeline
   * - Fill waits while the interlock is held
     - valid line inside a granted interlock
   * - Operations wait behind a fill
     - operand read from a line that is not valid

Removing the rule that a pending interlock request holds new operations makes
no model fail. That rule prevents starvation under endless atomics, which a
run with three atomics cannot show, so it is left to the atomic-unit test with
sustained fetch-adds and a put to the same line.

Counterexamples
---------------

Thirteen rules as first written failed. Twelve have a switch in the model
that ``make model-counterexamples`` turns off, and each counterexample has a
test.
The replay and ticket ones were found with the models in the form they have
now. The post and count model adds five switches. Four give back rules of
the earlier design that the design review found wrong, and the model
reproduces each of its cases. The fifth is a rule of the design notes for
the trigger slot credits that failed as written. The invalidation marks
were written into the atomic pipeline model with the unit, and no run of
it failed. Their four rules have switches as well, and the table gives the
counterexample of each rule switched off, with its test.

The released list and sweep model adds eight switches. Two are rules of the
revision of the post and release path that failed as written, and the first
two rows of its part of the table give their counterexamples and the fixes
now in the model. The top-level tests of these two rows are not written
yet. The other six remove rules of that revision, and four of them
reproduce the design review's cases.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Fix
     - Test: stimulus and expected outcome
   * - A queue posts a triggered put T to node B on a counter that has passed
       its threshold, so the counter unit releases T at once and answers the
       post. A fence then finds no unanswered post and no parked operation,
       because T is still on its way to the ordering unit, and sets no fenced
       bit. A put P to node B follows, issues and lands before T.
     - A fence also waits until every operation of its queue that the counter
       unit has released has left the ordering unit (a per-queue count of
       released, unissued operations is zero). This replaces the wait for
       parked operations. The interface specification (section Fence and
       quiet) says that a later fence waits for a released operation, and it
       must say that the wait lasts until the operation leaves the ordering
       unit.
     - Ordering-unit test: post T to node B on a passed counter, then fence,
       then put P to node B, with the release input held off for 50 cycles.
       Expected: P leaves only after T, and at the target B's memory receives
       T's write before P's.
   * - An atomic misses on line 0 and its fill read is served with the old
       data. The put writer then asks for the interlock on line 0. The line
       has no operation or write-through outstanding, so the unit grants.
       Because the filling line is not yet valid it is not invalidated, the
       fill returns, and a valid line with data older than the put exists
       inside the granted interlock.
     - The grant also waits until no fill of an overlapping line is in
       flight, and that line is then invalidated with the others.
     - Atomic-unit test: a fetch-add to a word of line L misses, host memory
       returns the fill after 200 cycles, and a put to line L asks for the
       interlock during that time. Expected: the grant comes only after the
       fill returns, and the first fetch-add to the word after the put
       returns the put's value (``trm_atomic_pipe_lock_during_fill_*``).
       With write tickets the model now reports it as a fill in flight under
       a granted write.
   * - An atomic misses on host line 0 and its line is allocated. A burst to
       line 0 takes a ticket in the same cycle, and the fill issues in the
       next one while the burst has not written.
     - A fill issues only when its bucket is zero
       (``FILL_WAITS_FOR_BUCKET``).
     - Atomic-unit test (``trm_atomic_pipe_ticket_fill_full``): the tracker
       takes a ticket on an uncached block, and a fetch-add to it then
       misses. Expected: the grant is a ticket, no fill is issued while it is
       held, and the fetch-add returns the put's value.
   * - An atomic misses on host line 0 and its fill is issued. A burst to
       line 0 finds no valid line and takes a ticket, and the fill returns
       data older than the burst.
     - A ticket needs a host line with no cache line at all, filling lines
       included (``TICKET_SEES_FILLS``).
     - Interlock test (``trm_atomic_lock_race*``): every ticket is checked
       against the allocated lines the unit saw, and the pipeline test of
       the first counterexample checks that a request during a fill is a
       lock granted after it.
   * - A burst takes a ticket and is dropped, and the ticket is never
       returned. The bucket stays at one, and every later fill of a line in
       the bucket waits for ever.
     - A dropped burst returns its grant, at once if it holds one, else as
       soon as it is granted (``DROP_RETURNS_GRANT``).
     - Tracker tests with the failure sweep dropping bursts that wait for
       the write channel or for their grant (``trk_sweep_local_small``,
       ``trk_sweep_lock_delay_small``). Expected: every grant is returned
       once and none is left at the end. Both writers also check that the
       grants they hold equal their bursts waiting, in flight and returning.
   * - An atomic misses on host line 0, and a burst to line 0 then finds the
       filling line and waits for a lock. The lock waits for the fill, and
       the fill waits for the requested lock, so neither moves (rumur's
       deadlock check). Granting the lock over a fill that has not issued
       instead, as the first version did, lets a stream of locks on the line
       hold the fill without bound, which a bounded run cannot show.
     - A fill waits only for granted locks, and a lock waits while its line
       is filling (``FILL_WAITS_ONLY_FOR_GRANTED``).
     - Atomic-unit test (``trm_atomic_pipe_same_block_stream_full``): a put
       every 150 cycles to the block of an atomic that misses, each written
       in 400. Expected: the fill issues within one write latency of the
       miss, and the puts go on after it.
   * - Two bursts to host lines 0 and 1 take tickets in one bucket and the
       count passes its limit.
     - A request that would overflow its bucket waits
       (``OVERFLOW_HOLDS_WRITER``).
     - Interlock test (``trm_atomic_lock_race*``): both writers ask for
       tickets on one block and keep them. Expected: the grants stop with
       the bucket at its limit, no lock is given instead, and the writers go
       on once tickets return.
   * - Queue Q holds put X, quiet S and triggered put T. X issues, S must wait
       with no slot free and blocks Q, and T is read before the rewind reaches
       the front end, so it is posted. Q is then disabled and read again, and
       T is cancelled although it was posted (with a counter add in place of
       T, the add is applied twice once Q goes on).
     - A counter command or post leaves the front end only when every earlier
       command of its queue has been taken (switch
       ``COUNTER_WAITS_FOR_TAKEN``).
     - Front-end unit test ``test_block_replay`` in ``trm_frontend_small`` and
       ``trm_frontend_full``: a put blocks its queue three times with a
       malformed command, an inline put, a counter add and a post behind it.
       Expected: the add and the post leave once each and only after the put
       is taken, and the commands behind the put are sent stale and again.
       Every counter command of the random traffic is checked the same way.
   * - Queue Q blocks on a quiet while the command behind it is already on
       its way to the ordering unit, and the decision stage takes that
       command, out of ring order and before the replayed quiet.
     - Every ring command carries its queue's replay epoch, and the decision
       stage drops a command whose epoch is stale (switch
       ``STALE_EPOCH_DROPPED``).
     - Ordering-unit tests ``ord_random_small`` and the other random rows:
       the testbench rewinds its queues on every report and checks that each
       taken report names the oldest command it sent and that nothing is
       issued that it did not see taken.
   * - Queue Q holds put X, quiet S and triggered put T. S parks and stops
       Q, T is posted before the rewind reaches the front end and is released
       at once, and it is dropped with Q's stale commands, so Q's whole count
       no longer matches its operations.
     - Released operations come through their own input, carry no epoch and
       are never dropped (switch ``RELEASES_KEPT``).
     - Ordering-unit test ``ord_released_small``: releases on their own
       stream beside blocked and rewound queues. Expected: every release is
       issued or completed before the run drains.
   * - Queue Q holds triggered put T stored in a list, fence F and put P to
       T's node. F leaves the front end, T is released, F executes before T
       reaches the ordering unit and sets no fenced bit for it, and P lands
       before T, although T was released before F executed.
     - A triggered operation released from a list is ordered when the
       ordering unit takes it, not when the counter unit releases it. No
       switch: the rule is the model's definition of order.
     - None beyond the specification (section Fence and quiet), because the
       ordering unit already behaves so.
   * - Queue Q holds put X, quiet S and put Y. X and S have landed, and a
       read of Y is in flight when X blocks for want of a parking slot. Q
       gives back X and S, and Y's data then lands first in the buffer, where
       X belongs.
     - The front end counts each queue's reads in flight at a give-back and
       drops the data of that many reads of the queue (switch
       ``STALE_FETCH_DROPPED``).
     - Front-end unit tests ``trm_frontend_small`` and ``_full``: random
       blocks and parks with host reads in flight, and a put blocked three
       times while reads take 60 to 120 cycles. Expected: every command
       leaves exactly once and in ring order, and the run reports the stale
       beats dropped (it fails if none were).
   * - Queue Q holds put X and quiet S. Both land, and the consumer index
       passes them. S blocks, Q gives back S, and software, which may reuse
       any slot the consumer index has passed, writes a new command over S
       before Q reads S again, so S never takes effect.
     - The consumer index counts commands taken, not commands landed
       (switch ``CONSUMER_COUNTS_TAKEN``).
     - Front-end unit tests: software writes the ring only into slots behind
       the consumer index, and the blocked put's test reads ``CONSUMER``
       while the put waits and then wraps the ring over the passed slots.
       Expected: ``CONSUMER`` stays at the put while it waits, and every
       command that leaves matches the ring contents at its fetch.
   * - Queue 0 posts A with threshold 1, which takes the only trigger slot
       and is stored. Queue 1 posts B, which finds no slot and waits, with a
       put and the counter add that would release A behind it, so nothing
       ever frees the slot.
     - A post that finds no credit completes at once as failed, and its
       queue goes on (switch ``POST_FAILS_WITHOUT_SLOT``).
     - Top-level tests ``trigger_slots_full`` and ``trigger_slots_exhaust``
       (full size). Expected: every post past the last slot fails once, and
       the adds behind them release the stored posts.
   * - Queue Q posts P, whose threshold has passed, and then quiet W. W is
       decided before the counter unit answers P, finds both counts zero
       and completes, and P's operation lands after it.
     - A fence or quiet takes effect only once every earlier post of its
       queue is answered (switch ``WAIT_FOR_ANSWERS``).
     - Top-level tests ``post_answer_quiet`` and ``post_answer_fence``: a
       post past its threshold then a quiet, and a post, a fence and a put to
       the post's node, with the release path backed up by other queues'
       releases. Expected: the quiet completes after the
       post's operation, and the put lands after it.
   * - Queue Q posts P, whose threshold has passed, and then quiet W. The
       counter unit releases P at once and answers the post, W finds no post
       unanswered and nothing counted and completes, and P's release, still
       on the path of list releases, is counted only after W.
     - The answer to a post released at once is its release, which the
       decision stage takes in the post's place, and the post stays
       unanswered until then (switch ``RELEASE_ANSWERS_POST``).
     - The tests of the case above.
   * - Queue Q holds put A to node 1, whose completion adds to the counter,
       put B to node 0, which overflows the table, post P to node 0 with
       threshold 1, which is stored, and fence F, which switches counts and
       clears the overflow mark. A completes and releases P, whose release
       finds the entry free, issues and lands at node 0 before B.
     - A list release of a queue whose fence switched counts, decided while
       the old count is not zero, parks until that count is zero (switch
       ``SWITCHED_FENCE_HOLDS_RELEASES``).
     - Top-level test ``switched_fence_release_order``: the case above with
       B slow at node 0. Expected: P's write lands at node 0 only after B's.
   * - Queue 0 posts A with threshold 1, which is stored, and adds one, so
       A is due and a release run starts. Queue 1 posts C, which waits at
       the counter unit's input for the run and fills the counter command
       path, and then post D, which waits in the decision stage's input
       register. The decision stage takes no list release while D waits, so
       A's release is never taken, the run never ends, and every queue stops.
     - The decision stage takes list releases and answers while a counter
       command or post waits at its input (switch
       ``RELEASES_PASS_HELD_INPUT``, stall run). The microarchitecture notes
       now let a counter command or post into the decision stage only with
       room kept for it, so releases and answers always pass one that waits.
     - Top-level test ``release_run_counter_path_full``: a release run of
       more posts on one counter than the release buffers hold, while other
       queues' posts to that counter and counter adds fill the counter command
       path. Expected: no hang, and every post released once.
   * - Atomic A to word 0 misses and its fill is served with the old word
       1. Software stores word 1 and writes the invalidate register, which
       marks only valid lines. The fill then returns, the invalidation is
       done at once, and an atomic to word 1 fetches the old value.
     - A line whose fill has been issued is marked too, and its fill data is
       never used (``MARK_FILLS_IN_FLIGHT``).
     - Atomic-unit tests ``trm_atomic_pipe_invalidate_fill_small`` and
       ``_full``: a fill is served 10 cycles after its request and returned
       300 cycles later, and a word of its line is stored and the register
       written in between. Expected: the register reads pending until the
       fill has returned, the line is filled a second time after that, a
       fetch-add to the stored word returns the stored value, and an atomic
       to an uncached line gets its fill while the marked fill is out.
   * - Atomic A to word 0 issues on its valid line, and software stores word
       1 and writes the register. The line is invalidated once A has left
       the pipeline, before A's write-through is answered.
     - A marked line is invalidated only once its write-throughs have been
       answered (``MARK_WAITS_FOR_WRITES``). The model reports the line's
       write-through count going below zero. In the unit the refill would
       read host memory before the write-through has landed.
     - Atomic-unit test ``trm_atomic_pipe_invalidate_stream_full``: a
       fetch-add to one word every 2 cycles with 400-cycle write responses,
       and the register written with 192 or more write-throughs open. Expected:
       the line's next fill is requested with none of its write-throughs
       open, every fetched value fits one serial order, and host memory ends
       with the last one.
   * - Atomic A to word 0 issues on its valid line. Software writes the
       register, and atomic B to word 0 then issues on the marked line. A's
       write-through is answered, but the line still waits for B's.
     - New operations to a marked line wait (``MARKED_LINE_HOLDS_OPS``).
       With an atomic arriving on the line every cycle, the invalidation
       would never end.
     - Atomic-unit tests ``trm_atomic_pipe_invalidate_stream_full`` and
       ``_small``: the same stream goes on through the invalidation.
       Expected: every read of ``INVALIDATE`` from the bound of the interface
       specification on reads done, and the stream's fetch-adds go on after
       it.
   * - Atomic A to word 2 keeps host line 1 busy. Software stores word 1 and
       writes the register, which marks host line 1. Atomic B to word 0 then
       fills host line 0, software stores word 1 again and writes the
       register while the first invalidation is pending, and that write marks
       nothing. Once host line 1 is invalidated the invalidation is done, and
       an atomic to word 1 fetches the first stored value from host line 0.
     - A write while an invalidation is pending marks the lines valid then
       (``REQUEST_WHILE_PENDING_MARKS``).
     - Atomic-unit test ``trm_atomic_pipe_invalidate_twice_full``: during the
       fetch-add stream, a fetch-add to another line fills it after the first
       write, a word of that line is stored, and the register is written again
       while it reads pending. Expected: the invalidation ends only after that
       line's write-through has been answered and within the bound from the
       second write, and a fetch-add to the stored word returns the stored
       value.
   * - Queue Q issues put A to node N and posts T to N on counter X with
       threshold 1, which is linked. A fence F sets N's fenced bit, an add
       brings X to 1, and T is released and parks in a kept slot. Q is
       disabled, the sweep finds nothing of Q, A is acknowledged, and Q
       reports disabled while T still sits in its kept slot, so T's write
       leaves after the report.
     - The disabled report also waits until no release of the queue is in
       a kept parking slot (``REPORT_WAITS_FOR_PARKED``, disable run). A
       release in a kept slot has been taken, so it leaves as a parked ring
       command does, and only the report waits for it.
     - Top-level test: queue 0 rings put A to node 1, whose target holds
       the acknowledgement for 500 cycles, a triggered put T to node 1 on
       counter 5 with threshold 1, a fence and an add of 1 to counter 5.
       Once T has parked, software disables queue 0. Expected: T completes
       exactly once, and no request or completion of queue 0 follows its
       disabled event. The rule as written lets T's request and completion
       come after the event.
   * - Counter X holds A (threshold 1) and B (threshold 2) at 0. Post P2
       with threshold 1 needs a walk and waits in the walker. An add
       brings X to 1, and A, the due head, is released, because no walk of
       X is in progress. Post P3 with threshold 1 then finds X at 1 and
       nothing due in the list, is released at once, and leaves before
       P2, which was posted first with the same threshold.
     - A post whose counter has posts in the walker goes to the walker
       behind them, and a post is placed again when its walk starts
       (``WALKER_KEEPS_POSTING_ORDER``, chain run).
     - Top-level test: counter 5 holds A (threshold 1) and B (threshold 2)
       of queue 0 at 0, and the walker is kept busy by a walk of a long
       list on counter 6. Queue 1 posts P2 to node 2, adds 1 to counter 5
       and posts P3 to node 3, both with threshold 1 on counter 5, with no
       fence on either node. Expected: the releases of counter 5 leave in
       the order A, P2, P3, and P2's request leaves before P3's. The rule
       as written lets P3 leave first.
   * - Queue Q issues put A and fence F0, posts P to A's node past its
       threshold, and writes quiet W. P's release parks behind F0 and
       closes its open post, so W switches counts with only A in the old
       one and completes before P leaves the engine (design review case
       23).
     - A release at once stays open until it leaves the ordering unit
       (``AT_ONCE_OPEN_UNTIL_LEAVES``, release run).
     - Top-level tests of the review's case: a post past its threshold to a
       fenced destination, then a quiet, and then a fence and a put to the
       same node, with one kept slot free. Expected: the quiet completes
       after P's completion, and the put lands after P.
   * - Counter X holds A (threshold 1) and C (threshold 2), and post P with
       threshold 1 walks from A. An add brings X to 1 and A is released
       during the walk, so the walk reads a slot that has left the list.
     - The walked counter's releases wait until the walk has written its
       links (``WALK_HOLDS_RELEASES``, walk run).
     - Counter-unit test: an add that makes the head due during a walk
       that starts at the head.
   * - A walk ends with a due head in the list. The head is released, but
       the next post starts a walk before the due node behind it leaves,
       so that release waits for a second walk (design review case 26).
     - The chain of due heads runs to its end before another walk of the
       counter starts (``DUE_CHAIN_BEFORE_WALK``, chain run).
     - The review's full-size test of one update crossing 100 thresholds
       while another queue posts into the middle of the list.
   * - Q posts T and is disabled while T is still on the counter command
       path. The sweep finds nothing, Q reports disabled, and T is linked
       afterwards (design review case 25).
     - The sweep starts only once every post of the queue is answered
       (``SWEEP_WAITS_FOR_ANSWERS``, walk run).
     - The review's test of a disable while a post of the queue walks a
       long list, and ``disable_sweep_posts``.
   * - Q1's post P walks from Q0's slot A. Q0 is disabled, and the sweep
       unlinks A under the walk, which then reads a freed slot (design
       review case 25).
     - A slot of a counter with a walk in progress is unlinked only after
       the walk has written its links (``SWEEP_WAITS_FOR_WALK``, walk
       run).
     - The review's test of a disable while another queue's post walks
       the list that holds the queue's slots.
   * - A release of Q is on the release stream when Q is disabled, and the
       decision stage issues it.
     - A release of a disabled queue that reaches the decision stage
       completes as cancelled (``RELEASES_CANCELLED_AT_DECISION``, walk
       run).
     - ``disable_sweep_posts`` with releases in flight at the disable.

Decisions
---------

The models needed the following rules. Each must be stated in the interface
specification, or in the microarchitecture where it is internal.

#. A triggered operation released at its post is ordered at the post, and
   every later fence and quiet of its queue covers it. One stored and
   released later is ordered when the ordering unit takes it, after every
   fence and quiet of its queue that executed before then.
#. A quiet covers every operation of its queue that was ordered before the
   decision stage took the quiet, and every post the counter unit has not yet
   answered. A post answered by storing drops out.
#. A ring command takes effect only where the decision stage takes it. The
   fence model found this rule with counter commands and posts that took
   effect as they left the front end, and left only once every earlier
   command of their queue had been taken. They now take effect in the
   decision stage as well.
#. A queue whose command must wait stops at the front end, parked or
   blocked, and every later command of it already on its way is dropped by
   its stale epoch. Released operations never carry an epoch.
#. A disabled queue is read again while it waits, and its untaken commands
   complete as cancelled. A command parked before the disable completes
   normally.
#. When a fenced entry's count reaches zero, the waiting queue head and any
   parked operation to that node are released with no order between them,
   because all of them follow the same fence.
#. A released operation whose table entry holds another node issues
   untracked and marks its queue overflowed, as a queued one does.
#. An operation whose node fails may already have written its data at the
   target. It still completes as failed, because its acknowledgement is
   dropped.
#. A post takes a trigger slot credit in the decision stage. One that finds
   no credit completes at once as failed and its queue goes on, so no queue
   ever waits for a slot.
#. A fence or quiet takes effect only once every earlier post of its queue
   is answered. A post released at once is answered with its release, which
   the decision stage takes in the post's place, so it joins the count that
   was current at the post and every later fence and quiet covers it.
#. A list release is ordered where the decision stage takes it. When its
   queue was last switched by a fence whose old count has not drained, it
   parks until that count first reads zero, and a release that takes no
   entry marks the table overflowed.
#. A quiet, or a fence on an overflowed table, switches its queue to the
   other outstanding count and waits for the old one. A second such wait
   blocks until the first has drained, and operations taken after a switch
   never join the count it waits for. A fence or quiet whose switched wait
   ended while it was blocked completes at once when it is decided again,
   and every fence tests for this.
#. While a counter command or post waits in the decision stage's input
   register, the decision stage still takes list releases and answers.
#. A list release parked in a kept slot is counted in no outstanding count
   and in no table entry, because it takes its place only when it leaves.
   It leaves once its entry is not fenced, which happens when the entry's
   count reaches zero.
#. A queue's ready bit is set again in a step after its wait ends, because
   it is a registered level, and releases already on the release stream
   may reach the decision stage while it is clear. Each one that must
   still wait is handed back again.
#. A post that must walk its counter's list goes to the walker when its
   counter already has posts there, even if it could be appended, prepended
   or released at once, and the walker places each post again when its
   walk starts. Otherwise a later post of the same threshold can be
   released first.
#. With one counter, the adds, appends, prepends and releases at once of
   the walked counter go on during its walk, and only its due heads wait.
#. A disable sets the queue's ready bit, so that releases of its released
   list drain to the decision stage, which cancels them. Its ring commands
   complete as cancelled, counter adds included, which are not applied.
#. The disabled report waits for the sweep, for the releases of the queue
   on the release stream, for its open posts, for both outstanding counts
   and for a release of the queue in a kept parking slot.
#. The sweep reads the trigger slots in any order, which covers the order
   of their index in the unit, and it waits at a slot in the list of a
   counter that is being walked.
#. Stage 1 reads its operand from the cache or, for the same word, from the
   writeback register. An operation to the word that stage 1 holds waits one
   cycle, so dependent operations issue every two cycles.
#. Lookup takes one operation a cycle. A replay from a line that is no longer
   held goes before new arrivals, lowest host line first. A new arrival to a
   line with waiting operations joins them.
#. A line is held while it is being filled, while it drains after an error,
   while an interlock request or grant covers it, and while a software
   invalidation is pending. A new operation to a held line joins that line's
   wait list.
#. A miss that finds the fill limit reached, or no line without an operation
   or write-through outstanding, stalls the lookup. The victim is a free
   line, else the least recent line if it can be evicted, else any line that
   can.
#. The interlock covers whole cache lines. A fill of a covered line that has
   not been issued waits until the release and then reads the new data.
#. After a write-through error the erroring atomic fails. Its update remains
   in host memory if a later operation on the word read it before the line
   was invalidated, because that operation's write-through carries it.
   Otherwise host memory keeps the value from before it. Software must
   accept either.
#. After a fill error the oldest operation waiting on the line fails, and the
   others refill the line.
#. A burst to a block with no cache line (valid or filling) takes a write
   ticket, one count in its bucket, unless the bucket is closed or full. A
   closed bucket gives a lock, a full one holds the writer. Grants are given
   in request order per writer.
#. The decision for a ticket is made in the same step as the lookup, before
   it. A fill looks at its bucket at least one cycle after its line was
   allocated, so it sees a ticket decided in the cycle of the allocation.
#. A fill issues only when no granted lock covers its block and its bucket
   is zero. A lock waits while a line of its block is filling, whether the
   fill has issued or not. Every fill that has not issued closes its bucket,
   and new requests that hash to it take locks. Each fill then waits for at
   most the tickets out at its allocation, and the fills behind it see their
   buckets drain at the same time.
#. Every grant is returned exactly once, at the write response or, for a
   dropped burst, as soon as it is granted. A request is never withdrawn.
#. A write of the invalidate register marks every line that is valid or
   whose fill has been issued, also while an invalidation is pending. A
   marked line is held as a filling line is, and it is invalidated once it
   is valid and has no operation or write-through outstanding. The register
   reads done once no line is marked. Software stops atomics on the words it
   stores to and waits for their responses, stores, writes the register,
   waits for done, and then resumes atomics on those words.

What the models leave out
-------------------------

.. list-table::
   :header-rows: 1

   * - Left out
     - Reason
   * - Gets, fetching atomics, put-with-signal and multi-segment puts
     - Gets are never held by a fence and count in the whole count as puts
       do. A fetching atomic's result write only delays its retirement, and
       the sweep's wait for it was checked by this model before the replay was
       added and is covered by the top-level failure tests. Segments and
       signals add steps that change no count.
   * - More than three commands, a buffer of more than two commands and a
       pipe of more than one
     - With more the run does not finish within the limit (see Results).
       Three commands reach every counterexample, because a quiet behind a
       put blocks its queue as a put behind a fence does.
   * - A target step between the landing of a write and its acknowledgement
     - The order in which writes land is what the checks look at, and an
       acknowledgement sent later only adds interleavings of the same order.
   * - The number of parking slots
     - Whether a ring slot is free is chosen freely at each decision, which
       covers every number. A slot is always free for a release, which the
       ordering unit makes true by taking a release only with a slot
       reserved.
   * - Livelock of a replayed queue
     - The model shows that no state with work left is stuck, not that a
       queue cannot be blocked and replayed without end. A queue is blocked
       again only when a release refences or refills what it waits for, and
       the unit testbenches' progress watchdogs cover the rest.
   * - A second node failure in the standard run
     - It was run once before the replay was added (see Results) and takes
       too long for the limit.
   * - Tag allocation of triggered operations at the ordering unit
     - A triggered put holds one of the three tags from its post in the
       model. This only lowers the number of other operations in flight.
   * - Counter thresholds and list order
     - The counter unit may release any stored post at any time, which covers
       every threshold.
   * - Tag generations and the stray-response check
     - The transport drops every packet from a failed node, so no stale
       acknowledgement can arrive. Any acknowledgement the tracker does not
       expect is an error in the model.
   * - Software changes to the failed map
     - They retire operations through the same completion path as a failure.
   * - The wait of a cancelled quiet and of a blocked queue being disabled
     - In the model a cancelled quiet completes at once and a disabled queue is
       read again while it is blocked. The ordering unit holds a cancelled
       quiet for its queue's whole count, and the front end reads a blocked
       queue again only after its resume, which are stricter orders.
   * - The front end, give-back, replay epochs and queue events in the post
       and count model
     - They do not depend on the kind of command, and the fence model checks
       them. The replay of posts and counter commands decided in the
       ordering unit, and queue error and disabled events that wait for
       answers, are checked by neither model.
   * - Counter sets, walks, list order, several counters and the trigger
       slot sweep of a disable, in the post and count model
     - One counter that stays at its highest threshold, and a release run
       that sends due posts in any order, give every order of answers and
       releases that one counter can give. The released list and sweep
       model checks walks, list order and the sweep.
   * - The number of parking slots and answer places in the post and count
       model
     - A release always finds a slot, and a ring head parks or blocks by a
       free choice. Three open posts never fill the answer buffer, so the
       wait for a free answer place is reached only in the stall run,
       through the counter command path.
   * - Gets, which a fence's drain does not hold
     - They count as puts do, and only puts are ordered.
   * - Cycle timing of the ordering unit in the post and count model
     - A fenced bit clears in the step that releases the parked operation,
       not two cycles later, and a registered count is read in the step it
       reaches zero. Each later read only adds waits.
   * - The cycle in which a record reaches the merge, and the merge's
       priority between tracker records and the completion FIFO, in the
       post and count model
     - The merge takes records and FIFO entries in any order, which covers
       every priority and every delay of a record up to the bound of
       three.
   * - Reports of other commands that complete at once, and the counter and
       event outputs of the merge, in the post and count model
     - Only a quiet's report must follow the reports of earlier operations
       (Tahiti-RMA interface specification, Fence and quiet). A fence that
       sets its fenced bits at once waits for nothing, so its report keeps
       no order. The outputs pass on what the merge has taken in its order,
       and a successful put counts at the counter unit when the merge takes
       its record.
   * - Completion records in the fence model
     - It retires and reports an operation in one step. The post and count
       model checks the records against the two counts, the parked and
       blocked waits and the completion FIFO that the ordering unit has.
   * - A node failure in the post and count model, and the liveness proof
       in its standard run
     - With four commands the liveness proof settled about 300 of its 1.36
       million states a second, so it would have taken more than an hour,
       and it was stopped. The progress run proves liveness with three
       commands. A node failure was run once with three commands (see
       Results), and the fence model checks the failure sweep with the
       replay.
   * - The front end, give-back, epochs, parking of ring commands, several
       nodes, table overflow, counter sets and node failure in the released
       list and sweep model
     - A ring head that must wait blocks its queue, which the fence model
       and the post and count model check with parking and give-back. With
       one node every operation is counted in the one table entry, so fences
       never switch counts.
   * - Several counters, the threshold port share and the walk time in the
       released list and sweep model
     - The model has one counter, so the walker never interleaves walks.
       The chain run lets a post wait in the walker for any time, which
       stands for a walker busy on other counters. The longest walk time
       and the port share are cycle counts, which the counter-unit tests
       check.
   * - Round-robin fairness of the release pick and starvation of a queue
       in the released list and sweep model
     - The pick is a free choice, so every order is reached, but a bounded
       run cannot show starvation. The due release check bounds the wait
       of a due head in walks, not in cycles.
   * - The liveness proof in the walk run of the released list and sweep
       model
     - With it the walk run took 262 seconds on one core at a load average
       near 40, too close to the limit. The stuck check still finds every
       state in which work remains and nothing can move.
   * - All commands, the disable and walks in one run of the released list
       and sweep model
     - Two puts, two triggered puts, a counter add, a fence, a quiet and a
       disable in one run passed 2.69 million states in five minutes and
       had not finished, so the features are split over four runs (see
       Results).
   * - Floating-point, 32-bit and other integer atomics
     - Every atomic is a read-modify-write of one word on the same stages and
       forwarding path. Fetch-add and compare-swap stand for them.
   * - 64 lines, 8 fills and 64-bit values
     - Two lines, one fill and values modulo 2 are the smallest sizes at which
       lines collide and a lost or stale update changes a value.
   * - A second writer, 32 locks and 128 grants per writer, 256 buckets of
       8 bits
     - Every writer uses the same interlock, and two bursts in two colliding
       host lines with a bucket of one ticket are the smallest sizes at
       which tickets collide and overflow.
   * - Starvation of an interlock request, and of a fill behind a stream of
       tickets
     - A bounded run cannot show it (see Results). Closing the bucket
       (``FILL_CLOSES_BUCKET``) fails no property when switched off. The
       atomic-unit tests ``trm_atomic_pipe_collision_*`` stream puts to one
       block, or to eight blocks at once, and check that a fill on another
       block of the same bucket waits at most one write latency.
   * - Software store and invalidation, and the progress proof, in the
       ticket run
     - The standard run covers both, with one burst.
   * - Partial writes of a host line by a burst
     - A burst writes its whole host line, which covers every word that a
       cached line can hold.
   * - The cycle in which the invalidate register is written
     - The unit registers the marks, so an operation in the decide stage in
       the cycle of the write still issues on a line that the write marks.
       In the model the marks take effect between clock steps. That
       operation is counted in its line's work like any other, and the
       bound of the interface specification allows for its pipeline.
   * - The invalidation bound in cycles, and streams of atomics
     - The model checks the bound as an order of events, with three atomics.
       The atomic-unit tests ``trm_atomic_pipe_invalidate_*`` check it in
       cycles under a stream of fetch-adds.
   * - The size of the wait storage
     - Each host line's wait list in the model holds every operation. The
       unit's 16 entries are shared, and a full storage holds new arrivals
       at the input (see the known issues).
   * - Bursts in the invalidation run, and the host error in the standard
       run
     - With the store, the burst and the error in one run, it took more
       than five minutes (see Results). The standard run has the store and
       the burst, the ticket run the burst and the error, and the
       invalidation run the stores and the error.

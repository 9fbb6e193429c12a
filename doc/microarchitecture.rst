Tahiti-RMA microarchitecture
============================

The engine is built as eleven units around one clock. The control unit runs on
the free clock and gates the other ten. Units talk through valid/ready streams
whose payloads are packed structs of ``trm_pkg``. A transfer happens in a cycle
in which both valid and ready are high. A valid, once raised, stays high with
stable data until the transfer, and no ready depends on a valid of the same
stream in a way that forms a loop.

::

   AXI4-Lite --> ctrl --(register bus, clock enables)--> every unit

   host rings -> frontend -op-> ordering -issue-> tracker -work-> initiator -> request TX
                  ^   |           ^   |            |   ^               |
          release |   | ctr_cmd   |   | completions|   | response RX   | source reads
                  |   v           |   v            v   |               v
                 counter <------ ordering ---> event    |          host port <-> AXI4
                                                        |               ^
   request RX -> target frontend -treq/beat-> target memory -> response TX
                                                   |  ^
                                       areq/arsp   v  | lock
                                                 atomic

Unit streams
------------

.. list-table::
   :header-rows: 1

   * - Stream
     - From, to
     - Payload
     - Contract
   * - register bus
     - control unit, any unit
     - ``trm_reg_req_t``, ``trm_reg_rsp_t``
     - One request in the whole block at a time. The unit answers every
       accepted request with exactly one ``reg_rsp_valid`` cycle, at any
       latency. The answer to a write carries zero read data. The write data
       of a read request is ignored.
   * - ``op``
     - front end, ordering unit
     - ``trm_op_t``
     - Ring commands, counter commands and posts included, per queue in
       ring order, each with its queue's replay epoch, and queue-level events.
       A command may appear more than once when its queue is rewound. A
       status other than ``ST_OK`` means complete at once as failed.
       ``event_type`` other than ``EV_COMPLETION`` is a queue-level event.
   * - ``rel``
     - front end, ordering unit
     - ``trm_op_t``
     - Released triggered commands (``released`` set), each with its trigger
       slot and the ``rel_info`` fields of its release. The ordering unit
       takes one whenever the decision stage moves, because a release that
       must wait and cannot park is handed back, never held here.
   * - ``report``
     - ordering unit, front end
     - ``trm_ord_report_t``
     - One per ring command that the decision stage did not drop, in the
       cycle after its decision: whether it was taken, and whether the later
       commands of its queue are stale (rewind). Also one for each queue
       error or disabled event. No ready. The front end registers it, and the resumes,
       before it applies them.
   * - ``resume``
     - ordering unit, front end
     - four queue numbers, each with a valid
     - Queues that may go on: a ring command left its parking slot by release
       or completion, a blocked queue's count reached zero, or a queue that
       waits for its open posts, for post room or for its disable sweep may
       try again (way 3). No ready.
   * - ``prefetch``
     - ordering unit, initiator
     - ``trm_issue_t``
     - Read-ahead notice of each parked put that reads source data, held
       until taken or until the put leaves its slot, so its valid may fall
       without a transfer. The ordering unit never waits on it.
   * - ``tag``
     - tracker, ordering unit
     - ``trm_tag_t``
     - Free tags with their current generation, one per cycle. The ordering
       unit takes one for every put, inline put, put with signal, get and
       atomic.
   * - ``issue``
     - ordering unit, tracker
     - ``trm_issue_t``
     - Operation with its tag, destination slot, whether the slot counts
       it and the outstanding count of its queue that it joined
       (``count_select``).
   * - ``work``
     - tracker, initiator
     - ``trm_work_t``
     - Operation to build into packets. Operations to failed destinations
       never appear here. The last segment of a put-with-signal is held by
       the tracker and handed back on this stream once every earlier segment
       is acknowledged, as a one-segment put-with-signal with bit 0 of the
       command's reserved flags set.
   * - ``notice``
     - ordering unit, initiator
     - ``trm_issue_t``
     - One offer per put with source data that parks to wait for a fence,
       never for one held behind a quiet. A hint: the initiator takes it only
       while it has a free read-ahead slot, and the offer may be withdrawn
       without a transfer, at the latest in the cycle the put leaves its
       parking slot. Other operations may be offered and are ignored.
   * - ``drop``
     - tracker, initiator
     - ``trm_tag_t``
     - The tag and generation of every put that ends in the tracker's issue
       stage without work (failed destination, or handed over with a status
       other than ``ST_OK``). The initiator takes one in every enabled cycle.
   * - ``retire``
     - tracker, ordering unit
     - ``trm_retire_t``
     - Ports ``cpl_retire`` at the tracker and ``trk_retire`` at the ordering
       unit. One per issued operation, when it completes, with the
       ``count_select`` it was issued with, from a two-entry buffer. It is
       sent whether or not the completion output has room, and never after
       the operation's record on ``cpl``. The ordering unit takes one in every
       enabled cycle, and takes a record only in such a cycle.
   * - ``cpl`` (tracker)
     - tracker, ordering unit
     - ``trm_cpl_t``
     - The completion record of every operation that ``retire`` has retired,
       in the same order. The ordering unit uses it only for reports.
   * - ``ctr_cpl``, ``evt_cpl``
     - ordering unit, counter and event units
     - ``trm_cpl_t``
     - The merged completions in the order the merge takes them. Only completions with the
       counter enable bit go to the counter unit, and never that of a counter
       add or set (a cancelled one). Only failures, completions that ask for
       an event and queue-level events go to the event unit.
       Each output holds three completions, one in its output register, so
       a completion arriving while a gated counter or event unit wakes is
       never held in the tracker.
   * - ``ctr_cmd``
     - ordering unit, counter unit
     - ``trm_ctr_cmd_t``
     - Counter adds, counter sets and posts, in the order the decision stage
       took them. Every post carries a trigger slot credit, a post-room
       credit and the ``count_select`` current at its decision. The counter
       unit takes up to ``PostRoom`` (8) posts without holding an add or set
       behind them.
   * - ``post_answer``
     - counter unit, ordering unit
     - ``trm_post_answer_t``
     - Exactly one per post, at most one a cycle, no ready. ``at_once`` clear:
       the post is linked into its counter's list. ``at_once`` set: it was
       appended to its queue's released list.
   * - ``release``
     - counter unit, front end
     - ``trm_release_t``
     - The head of the released list of a queue whose ``rel_open`` bit is set.
   * - ``rel_open``
     - ordering unit, counter unit
     - one registered bit per queue
     - The queue can take a release now. Releases already in flight may still
       arrive after the bit falls.
   * - ``slot_return``
     - ordering unit, counter unit
     - ``trm_slot_return_t``
     - Exactly one per release that reached the decision stage, at most one a
       cycle, no ready. ``handback`` set puts the slot back at the head of its
       queue's released list, and clear frees it.
   * - ``sweep``
     - ordering unit, counter unit
     - queue number
     - Valid and ready. Starts the disable sweep of a queue.
   * - ``sweep_done``
     - counter unit, ordering unit
     - queue number
     - No ready. The sweep of that queue has ended and every release of the
       queue that the counter unit sent has come back on ``slot_return``.
   * - ``slot``
     - target memory engine, target front end
     - response slot number
     - Free response slots. One is taken before each request header is
       consumed.
   * - ``treq``
     - target front end, target memory engine
     - ``trm_treq_t``
     - Every request header, with its slot and check result.
   * - ``beat``
     - target front end, target memory engine
     - ``trm_beat_t``
     - Payload beats of puts that passed their checks, in packet order,
       with the keep and beat count that the header gives. The first beat
       that breaks them and every later beat of its packet are sent with the
       malformed flag, a packet that ends early is padded with malformed
       beats, and the extra beats of a packet that runs on are dropped. The
       poison flag is the beat's ``tuser``. Payload of a failed request is
       discarded.
   * - ``areq``, ``arsp``
     - target memory engine, atomic unit
     - ``trm_areq_t``, ``trm_arsp_t``
     - Atomics and signals in arrival order, results by slot.
   * - lock request, grant, release
     - target memory engine or tracker, atomic unit
     - ``trm_lock_req_t``, grant number
     - One request per 256-byte burst. Grants return in request order with a
       grant number, which stands for a write ticket or a lock, and the
       writer returns each grant by number exactly once: after the burst's
       write response, or as soon as it is granted if the burst was dropped.
       A request is never withdrawn. Request, grant and return are each a
       valid/ready stream, held until taken. Up to 128 grants per writer, of
       which up to 32 are locks.
   * - read client
     - any reader, host memory port
     - ``trm_rd_req_t``, ``trm_rd_data_t``
     - Whole beats in one 256-byte block. Data returns in request order per
       client, with RRESP on every beat.
   * - write client
     - any writer, host memory port
     - ``trm_wr_req_t``, ``trm_wr_data_t``, ``trm_wr_rsp_t``
     - A request is presented only when all its beats can follow back to
       back. One response per burst, with the client's tag. The atomic
       unit's write-throughs use one AXI ID and complete in issue order. The
       tracker's tag is the burst's grant number, under which it keeps the
       burst's entry and generation until the write response.

Coherence interlock
-------------------

Each writer's requests enter a two-entry queue and are decided one at a time,
oldest first. The oldest request is held in registers and compared with the
tag of every allocated cache line. A block with no allocated line (so no
cached data, no fill in flight and no operation or write-through outstanding)
takes a write ticket: the count of its bucket goes up by one and the grant is
offered in the next cycle. Any other block takes one of the writer's 32 locks,
which from then on holds new operations of the block, and is granted once no
line of the block is busy. A line is busy while an operation is in the
pipeline, a write-through is outstanding, or it is allocated and its fill has
not returned, whether the fill has issued or not. The valid lines of the
block are invalidated as the lock is granted.

The bucket of a block is an 8-bit count, one of 256, indexed by the XOR of the
block number's 8-bit groups. Both writers are held, and get no lock either,
in the cycle after any bucket holds 252 tickets or more, so that a ticket from
each writer in that cycle and the one before cannot overflow the count. The
hold is taken from a register over all buckets because selecting the count of
the head's bucket lay on the path from the take to the counts.

Fills leave the allocation queue through a register that holds the oldest
fill not yet issued. It issues once no granted lock covers its block and its
bucket is zero. A lock on the block that is only requested does not hold the
fill, because that lock waits for the fill to return. The fill therefore
waits only for locks granted no later than the cycle its line was allocated. Every fill
between allocation and issue closes its bucket: a request whose block hashes
to the bucket of such a fill takes a lock on its own block instead of a
ticket. The buckets of all waiting fills drain at once, so each fill waits
for at most the tickets out at its allocation, about one write latency, even
behind streams of puts to other blocks of the same buckets. A line is
allocated at least one cycle before its fill reaches the register, so a
ticket decided in the cycle of the allocation is already counted when the
fill looks at its bucket.

Grant numbers are handed out from a counter of numbers not yet used since
reset and then from a list of returned ones, 128 per writer, and a table keeps
for each number whether it is a ticket and its bucket or lock. A return reads
the table entry into a register in the cycle it is taken and frees the
number, and the count is lowered or the lock freed from that register one
cycle later, so a number given out again in that cycle cannot change which
bucket or lock is returned. The atomic unit is not idle while any grant is
held, any count is non-zero or any return is on its way.

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Every active lock has exactly one owner: the oldest request, a held
       grant or a return on its way
     - ``trm_atomic_lock_writer``
   * - The bucket counts add up to the tickets held plus those being returned
     - ``trm_atomic_lock``
   * - A fill issues only with its bucket zero and no granted lock on its
       block
     - ``trm_atomic_lines``
   * - The bucket counts equal the tickets held, and the bucket of every
       waiting fill is closed (proved with 4 buckets, ``make formal``)
     - ``trm_atomic_tickets``
   * - Grants held by a writer equal its bursts waiting for a grant, in
       flight and being returned
     - ``trm_target_memory_put``, ``trm_tracker_write``

Atomic cache storage
--------------------

The line data of the atomic cache is held in eight 64 x 64 two-port
register-file macros, one per 8-byte word of the line, behind the two-port RAM
wrapper. An operation reads one bank in its issue cycle, a fill writes all
eight, and a result writes its own bank. A read of a word that the writeback
stage writes in the same cycle returns the old data, so the operand is taken
from the result or writeback register instead, as with flops. Without the
macro define the wrapper builds the same banks from flops.

Software invalidation
---------------------

A write of 1 to ``INVALIDATE`` marks lines, and each marked line is
invalidated on its own once it has drained. In the cycle the write is
accepted, every allocated line is marked except those whose fill has not
issued, of which there can be several, waiting behind their buckets or a lock.
Their fills go to the host after the register write, so they read the store
that software made before it. A line that holds data, or whose fill is in
flight, may hold bytes older than the store and is marked.

Each line keeps a work count of the operations issued on it whose
write-through has not been answered. The count is raised one cycle after the
issue, which a register notes in between, and lowered one cycle after the
write response, so a line whose count is zero and which has no issue noted has
no operation in the pipeline and no write-through outstanding. A line with
work is busy for the interlock and is never a victim.

A marked line is held exactly as a line being filled is held. An operation
that decides on it, new or replayed, joins the wait list of its host line
behind the operations that already wait there, and operations to other lines
go on. The wait storage holds 16 operations (8 in the reduced configuration),
and the lookup takes an arrival only with an entry free for it, so a stream to
a marked line fills the storage in 16 arrivals and then holds every arrival at
the input until the line is invalidated, about one write latency. The last
operation that can issue on a marked line is the one in the decide stage in
the cycle of the write, because the mark is registered and the decide stage
reads it in the next cycle. A marked line is invalidated in the cycle in which
its work count is zero, no issue is noted and its fill, if any, has returned,
so only after every write-through of it has been answered. Its waiting
operations then replay in order, and the first of them misses and allocates a
line, whose fill reads host memory after every write-through of the marked
line has been answered. The fill data of a marked line is written into the
line storage but never used.

The invalidation is pending while any line is marked, and bit 0 of
``INVALIDATE`` reads the OR of the marks. A write while the invalidation is
pending marks the lines allocated at that moment in the same way, which
covers lines filled since the first write, and lines marked before stay
marked. Operations that arrive after a write never add to the work of a
marked line, so the invalidation ends within one write-through latency of the
last write plus the pipeline, however many atomics keep arriving. The bound
is given in the interface specification (section Atomic unit).

The marks are one flop per line beside the drain bits that a write-through
error sets, and a line is held while either bit is set. Only the marks count
as pending, so an error during an invalidation does not lengthen it. A mark
is cleared whenever its line is no longer allocated, also when an interlock
grant invalidates an idle marked line, when a fill of the line fails, or when
the line is taken as a victim.

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Only allocated lines are marked, and never a line whose fill waits to
       issue
     - ``trm_atomic_lines``
   * - No operation issues on a marked line
     - ``trm_atomic_lines``

Ordering rules inside the block
-------------------------------

The protocol model of the fence, quiet and failure rules fixed two internal
rules. A fence or quiet takes effect only when every earlier post of its queue
has been answered, and a post released at once is answered with its release,
which the decision stage orders in the post's place (see Triggered posts). The
atomic
unit's interlock grant waits until no operation, write-through or fill of a
covered line is outstanding, and invalidates a line whose fill was in flight
once the fill returns. The model of the atomic pipeline fixed four more: a
write ticket is given only to a block with no allocated line, filling lines
included, a fill issues only with its bucket zero, a dropped burst returns
its grant, and a fill waits only for granted locks while a lock waits for a
filling line. The same model checks the invalidation marks, and each of
four rules is needed there: a line whose fill has been issued is marked, a
marked line waits for its write-throughs as well as its operations, new
operations to a marked line wait, and a write while an invalidation is
pending marks lines too.


Command fetch
-------------

Each read of a queue's ring fetches up to four commands and never crosses a
256-byte block of the host address. A queue has up to four reads in flight,
and the front end up to 64 over all queues. A queue's cap is 16 commands,
each counted from the read that fetches it until the ordering unit reports it
taken.

A queue with a read in flight asks for the next one only while its cap has
room for the rest of the current block. A read cut short by the cap would
leave the next read off the block boundary, so that one would be short too,
and with short reads the four reads per queue no longer cover the host read
latency at the inline-put rate. A queue with no read in flight fetches what
fits. A queue that waits behind a fence, a quiet or a block asks for no read
at all (see Give-back and refetch). A queue in the error state asks for
reads only while it refetches the commands before its failed one.

Blocked-queue replay
--------------------

A ring command takes effect in exactly one place, the decision stage of the
ordering unit. The front end keeps every command in its buffer until that
stage reports it taken, and only then frees the slot. Counter commands and
posts are ring commands like any other.

Each queue has a two-bit replay epoch, kept in both units, and every ring
command carries the epoch that its queue had when the front end read it. When
a ring command must wait, the decision stage bumps the queue's epoch and
reports a rewind. From then on the decision stage drops every command of the
queue whose epoch is stale, without a report. The front end bumps its own
copy of the epoch, moves the queue's read pointer back to its oldest untaken
command and stops offering the queue. Commands of the queue that are in its
own stage B when the rewind arrives are dropped there. Two bits are enough,
because commands of one queue stay in order from the buffer to the decision
stage, so every stale command has left before a command with the new epoch
can block the queue again.

A ring command that must wait is handled as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Decision stage
     - Report
     - Queue goes on when
   * - A ring parking slot is free
     - parks the command with its tag, counts it in its entry and the queue
     - taken, rewind
     - the released command is taken by the tracker (``resume`` way 0), or a
       quiet or fence completes (way 1)
   * - No ring parking slot is free
     - does not take the command, records what the queue waits for
     - not taken, rewind
     - that count reaches zero (``resume`` way 2)
   * - Queue error or disabled event with operations in flight
     - records a wait for one of the queue's two counts
     - not taken, rewind
     - that count reaches zero, and the front end sends the event again
   * - Fence, quiet, queue error or disabled event with an open post of its
       queue, or a disabled event before its sweep is done
     - does not take the command, records an answer wait
     - not taken, rewind
     - the wait ends (``resume`` way 3)
   * - Post with no post-room credit or post place, or with 4 unanswered
       posts of its queue
     - does not take the command, records a room wait
     - not taken, rewind
     - a credit is kept for the queue (``resume`` way 3)

A parked operation, ring command or release, is counted in its entry and in
its queue when it parks, as an issued one is. It waits on its own count, the
entry's count at the decision, which is lowered by each retirement of that
entry and never includes itself, so the entry's count need not reach zero for
it to leave. A later fence of the queue sets the entry's fenced bit because
the count is not zero, and every later operation to that node waits for the
parked one to complete.

A blocked queue waits for its entry's count (a put or atomic behind a fence)
or for one of its two outstanding counts (a whole-queue wait, see Outstanding
counts). The ordering unit keeps one such wait per queue in flops: a flag, the
kind, the entry or count select, whether the block switched counts, and an
11-bit count. The count is armed with the count that the decision saw, which
already leaves out the retirement in completion stage 1 of that cycle. From
the next cycle it is lowered in stage 1 by each retirement of the entry
(entry kind) or of the queue with the same select (count kind), and raised by
an operation that joins the waited count, which no operation taken after the
switch does. An operation only waits on a busy entry or a nonzero count, so
the count is never armed at zero.
At zero the unit reports the queue on ``resume``. The resume is registered, so
it always arrives after the report of the block. A new block of the queue
replaces its wait: this happens only for the disabled event of a queue that
was blocked before its commands were cancelled, and the event's wait for a
whole-queue count covers the old one. A stale resume that arrives after such a
replacement makes the front end send the event again, and it blocks again.

A released ring command lets its queue go on only once the tracker has taken
it from the release register, and the release register waits behind an
earlier command of the same queue in the issue register. Later commands of
the queue therefore reach the tracker after it, and every queue issues in
ring order.

Parking slots are split. The lowest 12 of the 16 (three of four in the reduced
configuration) are for ring commands, and the other four (one) are kept for
released operations, which never use a ring slot (see Releases).

A queue that waits, parked or blocked, gives back its command slots and
fetches nothing until it goes on, as described below. Other queues go on at
one command per cycle.

Neither ``report`` nor ``resume`` has a ready, so the front end must be awake
whenever one can arrive. It is not idle while it holds a command that the
ordering unit has not taken, while a queue is parked or blocked, and while a
queue's error or disabled event has not been reported, and the ordering unit is not
idle while a report or resume is pending or a queue is blocked.

A queue being disabled is read again while it waits in a parking slot, so
that its kept head completes as cancelled. A blocked queue that is disabled
gives back its kept head instead (see Give-back and refetch), and waits for
its resume before its event is sent, because the decision stage still holds
its wait.
A cancelled quiet waits for its queue's earlier operations as a quiet does.
Its disabled event goes through the decision stage, which blocks the queue
until the earlier operations have completed, and the front end then sends
the event again. The front end sets the queue's state to
disabled only when the event is reported taken. A queue error event after a
fetch error takes the same path ahead of the disabled event, so it is
written only after every completion of the commands before the failed one,
and ``STATUS`` bit 8 stays set until it is taken. The
ordering unit never cancels a parked operation. Every one leaves its slot for
the tracker when its wait ends, also after its queue was disabled, so a
read-ahead put is never cancelled in the ordering unit.

The event unit writes events in the order it takes them, but two host writes
to different addresses are ordered only by the first one's write response.
A queue error or disabled event therefore leaves the event unit only when
every earlier event write has been answered.

Give-back and refetch
---------------------

A command is taken when the decision stage takes it (it issues, parks,
completes as cancelled or malformed, completes at once, or leaves for the
counter unit). The consumer index of
a queue counts taken commands. It is raised each time the front end frees a
slot of the queue, so software may rewrite a ring slot only once its command
has taken effect, and the front end can read any untaken command from the
ring again.

Every rewind report starts the same give-back, one cycle later, whatever the
decision stage waits for: a fenced destination, a quiet, an overflowed
table, answers about earlier posts, or a queue event. The front end does not
look at the cause. In the give-back cycle the queue's untaken commands are
returned except its head, the oldest one, if the queue may keep it. The
queue's fetch index moves back to the consumer index, or one past it when the
head is kept, and the queue asks for no read while it waits. When its resume
arrives, a kept head is offered at once and fetching starts again from the
fetch index, so every command but the head waits about one host read.

Kept heads come from a shared allowance of a quarter of the command slots
(64, or 16 in the reduced configuration). A queue keeps at most one command,
its head, and holds at most one unit of the allowance. The front end keeps a
flag per queue and a count of the flags that are set.

.. list-table::
   :header-rows: 1

   * - Event
     - Flag and count
   * - give-back of an active queue that holds a command, with its flag set
     - keeps its head, flag and count unchanged
   * - give-back of an active queue that holds a command, flag clear, count
       below the allowance
     - keeps its head, sets the flag, count up by one
   * - any other give-back (allowance used, nothing held, queue in the error
       state or draining)
     - keeps nothing, clears the flag, count down by one if it was set
   * - the kept head is taken (its taken report)
     - clears the flag one cycle later, count down by one
   * - the queue is disabled while it is blocked with its flag set
     - a give-back that keeps nothing, as above
   * - fewer than four slots are free and an active queue waits with its
       flag set
     - a give-back that keeps nothing, as above, for one such queue chosen
       round robin
   * - the queue is disabled while it is parked with its flag set
     - none, because the kept head is read again at once and cancelled,
       which returns the unit when it is taken

Because the allowance is taken first come, a queue that starts to wait once
it is used up keeps nothing, even if the waits that took it are long. Every
other command slot serves queues that move, apart from the slots of stale
reads, which are free again within one host read latency.

The flag is cleared one cycle after the take, from a registered copy of the
freed queue, to keep the count off the per-queue updates of command stage B.
A give-back in that cycle already treats the flag as clear. The keep decision
reads only registers (the give-back queue, the flags, the count and the queue
state), so it adds no logic to stage B or to the fetch pipeline's read size.

Three quarters of the buffer is not always enough for the queues that move.
With 400-cycle host reads, 16 queues that stream inline puts at their full
rate need about 14 commands each in flight, more than the 192 slots that a
full allowance leaves. The front end therefore takes kept heads back while
fewer slots are free than one read needs (four): each cycle with no give-back
pending, it chooses one active waiting queue with its flag set, round robin,
and gives its head back. A queue whose head was taken back reads it again
after its resume, as if it had kept nothing, and may keep a head again at its
next wait. A draining queue is left out, because its parked head is read
again to be cancelled. A give-back started this way or by a disable can
follow the queue's resume by one cycle, so a fetch grant of the queue in that
cycle is dropped, and the queue asks again.

A register write to a queue's ``CONTROL`` waits while a give-back or a rewind
is pending, so the give-back that a disable may start cannot meet another
one, and a give-back that is pending cannot keep the head of a queue that the
write disables. While such a write waits, the front end picks no new command
and takes back no kept head. At most ten commands are then between the pick
and the ordering unit's decision, each causes at most one rewind, and each
rewind keeps the write waiting for two cycles, so the write is taken within
24 cycles of its first try, not counting the cycles in which the fetch
pipeline holds the queue. An assertion in the front end checks this bound. A blocked queue gives back its kept head at the disable, because
the head could only be cancelled after the resume, which can be a long time
away. A disabled queue therefore holds no command while it is blocked, and
its given-back commands are never read again and get no completion.

A queue in the error state also gives back every command at a wait, and reads
them again after its resume, up to the command whose read failed. A fetch
error leaves the buffer holding exactly the untaken commands before the
failed one, because reads land in order and every later beat of the queue is
dropped. At its give-back the queue's refetch count is raised by the number of
commands returned, and the queue stops dropping beats. Each beat that lands
for it lowers the count, and when the count reaches zero the queue drops
beats again and fetches no more. Reads past the failed command that were sent
with the refetch land and are dropped, and a read error on them is ignored. A
read error on a refetched command is a new fetch error at that index, which
ends the refetch there, so the error event still names the first command that
did not take effect. The queue error event waits until the refetch has ended
and nothing of the queue is held. ``PRODUCER`` is not changed by any of this,
because the refetch count, not the producer index, bounds the refetch.

A parked queue may hold nothing after its give-back, so its error or
disabled event waits for its resume, as a blocked queue's does. A parked
quiet or fence on an overflowed table waits for the old one of its queue's
two outstanding counts, which nothing taken after it raises. A read also ends
at the ring end, so a refetch near it reads no command from outside the ring.

The returned slots form a list of their own, linked through the same
next-slot table as the queue lists, so a give-back of any length is a single
splice in one cycle. Appends take a slot never used since reset first, then
one freed by a taken command, then a returned one.

.. list-table::
   :header-rows: 1

   * - Race
     - Outcome
   * - fetch read in flight at the give-back
     - The front end counts each queue's reads in flight and marks all of them
       stale at the give-back. Reads of one queue land in order, so the next
       reads of the queue to land are the stale ones. Their beats are dropped,
       a read error on them is ignored, and their slots are returned. A count
       cannot wrap the way a generation number would when a queue waits and
       goes on several times with reads still in flight.
   * - read in the fetch pipeline, not yet sent
     - cancelled, and the queue asks again after its resume
   * - beat landing in the cycle of the give-back
     - dropped with the stale reads, and not counted in the refetch
   * - command of the queue in stage B or C
     - dropped by the epoch, in stage B or in the decision stage, as before
   * - queue disabled while it waits
     - A blocked queue's kept head is given back by the write, and a parked
       queue's kept head is read again and cancelled. The given-back
       commands are never read again, because a draining queue fetches
       nothing. They get no completion, and the consumer index stops at the
       first of them.
   * - queue disabled, or its kept head taken back, in the cycle its resume
       arrives
     - The resume takes effect through a register, so the queue is not
       offered in the cycle of the pick, and it is not offered in the cycle
       of the give-back either. Nothing of it is on its way, although the
       give-back bumps no epoch, and a fetch grant of the queue in the
       give-back cycle is dropped.
   * - quiet that waits
     - A parked quiet is taken, so everything after it is given back and read
       again only after the quiet completes. A blocked quiet is the head and
       is kept or read again.
   * - destination failure
     - The queue resumes once its operations to the node have completed with
       ``DEST_FAILED`` and fetches again as after any wait.
   * - fetch error on a refetch of an active queue
     - The queue enters the error state as on a first fetch. The error
       event's ring index is the consumer index, which is the failed command.
   * - fetch error before the wait
     - The queue is in the error state, keeps nothing at the give-back and
       refetches up to the failed command (see above).
   * - queue disabled during a refetch
     - The refetch count goes on for the reads in flight, so their commands
       before the failed one are cancelled and the rest is dropped. Nothing
       more is read, and both queue events carry the consumer index where it
       stopped.
   * - second wait during a refetch
     - The commands returned are added to the refetch count, and the stale
       reads in flight, which never lowered it, are dropped.
   * - kept head taken in the cycle before the give-back (a parked head)
     - The flag is treated as clear, so the queue keeps its new head only if
       the allowance has room, counting the unit that is being returned.
   * - taken report of a parked command
     - The report frees the command's slot and raises the consumer index in
       its own cycle, and the give-back follows a cycle later, so the fetch
       index starts after the parked command.
   * - read committed before the give-back and waiting for the host port
     - Counted in flight from its commit, so it is stale as well.
   * - partly landed stale read
     - Its landed beats are in the queue's list and are returned with it.
       Each later beat is dropped and returns only its own reservation.
   * - counter command or post on its way to the decision stage
     - Dropped there by the epoch like any ring command, and read again.
   * - read error on stale data
     - Not reported on ``err_o``, and the queue goes on, because the command
       is read again.
   * - caps of a queue
     - Stale reads count in the four reads and the cap of 16 commands until
       they land, so a queue that resumes at once can wait for them.
   * - disable and enable again
     - A queue reads disabled only once it holds nothing, and stale reads
       count as held until they land, so none is in flight at the next
       enable. The epochs in both units are kept through the enable, and the
       flag and the refetch count are clear.

Outstanding counts
------------------

The ordering unit counts, for every queue, the operations that it has counted
and the tracker has not yet completed. Each queue has two such whole-queue
counts and a select bit that names the current one. An operation that the
decision stage counts (it issues, or parks to wait for its entry or for a
drain) joins the current count, and the select goes with it to the tracker in
``count_select`` of ``trm_issue_t``. The tracker keeps the bit in the
operation's entry and returns it in ``count_select`` of the retirement
(``trm_retire_t``), so the retirement lowers the count that the operation
joined, whenever it completes.
The 16 destination entry counts of a queue are kept once and cover both
whole-queue counts.

The counts are held as issued and retired numbers modulo 2^11, in the same
arrays as before. The issued numbers sit beside the destination nodes in one
1R1W array, which the decision stage reads and writes when it counts an
operation. The retired numbers are written in completion stage 1 into two
copies of a 1R1W array, one read by the decision stage and one by the
retirement. A number set now holds two totals, one per select, so each of the
three array words grows by 11 bits. In the 128 x 64 register-file shape that
the RAM wrapper picks for them, the issued array grows from 14 to 16 macros
and each retired copy from 6 to 8, six macros more in the full configuration
(counted from the wrapper's shape choice, not from a synthesis run). The
decision stage takes the retirement in stage 1 off the total that the
retirement's select names. The unit still takes one issue and one retirement
per cycle.

Three flags per queue are kept in flops and read with the decision stage's
registered queue number, as the replay epochs are.

.. list-table::
   :header-rows: 1

   * - Flag
     - Set
     - Cleared
   * - ``select``
     - flips when a whole-queue wait switches counts
     - flips back at the next switch
   * - ``fence_switched``
     - when a fence switches counts
     - when a quiet or queue event switches counts
   * - ``head_done``
     - when a blocked wait that switched counts reaches zero, with a second
       bit that says whether a queue event or a quiet or fence blocked
     - by the next ring command or queue event of the queue that the
       decision stage does not drop

A whole-queue wait is a quiet (also a cancelled one), a fence on an
overflowed table, or a queue error or disabled event. One that still waits
for the answers to earlier posts of its queue waits for them first (see
Triggered posts) and does not switch. Otherwise the decision stage handles
it by the first of these rules that applies.

#. ``head_done`` is set by a command of the same kind, a queue event for an
   event and a quiet or fence for those. Its wait ended before it was read
   again, so it completes at once, or an event is taken. A queue event never
   uses a quiet's flag, because a disable can give back a blocked quiet that
   is then never read again, and the disabled event must still wait for
   everything taken before it. This rule is tested for every fence, because a fence that switched cleared the overflow mark and comes
   back looking like a fence on a table that has room. It applies nothing
   here: a second clear of the overflow mark would drop the mark that
   untracked releases taken since the switch have set.
#. The old count, the one not selected, is not zero, so an earlier wait has
   not ended (a cancelled quiet read again during a disable, for example).
   The queue blocks on the old count without switching, and the command is
   decided again after its resume.
#. The current count is zero. It completes at once, or an event is taken. A
   fence applies its fenced bits (none are busy) and clears the overflow
   mark, as every fence that takes effect does.
#. It switches. The select flips at the end of the cycle, and the command
   waits for the old count, now the one not selected, to reach zero. A quiet
   or fence parks in a ring slot when one is free and blocks its queue
   otherwise, and an event always blocks. A fence applies its fenced bits and
   clears the overflow mark when it switches, also when it blocks.

Everything that the decision stage counts after the switch joins the new
count, so the count that a parked or blocked wait holds only falls, and a
stream of releases cannot delay it. Only two counts are ever needed, because
a queue switches only while its old count is zero. Parking slots and the
blocked wait compare the retirement's select with the one they wait on, and
raise their count only for an operation that joins it.

A fence that switches must also order later releases of its queue against
destinations that the table never tracked. A released put, inline put, put
with signal or atomic from a counter's list, decided while its queue's
``fence_switched`` is set and the old count is not zero, therefore waits for
the old count to reach zero. It parks uncounted in a kept slot, or is handed
back (see Releases), and is decided again once the old count is zero.
Released gets are not held, nor is a release at once, which its post placed
ahead of the fence. The queue's ring is stopped while its fence waits, so no
ring command meets this case.

Every parking slot, ring or release, stores the ``count_select`` that its
operation joined when it parked, and the release register sends that one to
the tracker, also when the queue has switched meanwhile. An operation parked
behind a fenced entry before a quiet's switch therefore retires from the count
that the quiet waits for.

A parked quiet or fence whose count reaches zero is drained from the next
cycle. It is offered to the completion merge once the records of the
operations that retired before it have passed (see Retirement), and the merge
takes it when the decision stage's completion FIFO, which may hold an earlier
completion of its queue, is empty. Later tracker records wait while it is
offered, so they never hold it. The retirement meets the slot's select only
in that drained test. A release parked for a drain becomes a candidate for
the release register from its registered count alone, which keeps the path
from the retirement input to the release register as short as the 6-cycle
fence latency needs.

Fence release path
------------------

A parked operation whose fence clears is released by the ordering unit in the
cycle after the retirement that clears it. Changes to a queue's fenced bits
made by the decision stage are written a cycle late and forwarded to the next
decision, to keep the table read off the 4,096 bits. A fence on an
overflowed table marks no destination that the table never tracked, so the
released operations of its queue wait for its old count instead (see
Outstanding counts). No release waits at the input for a fence. The fenced
bit of its entry is
cleared two cycles after the release, from registers only, to keep the slot
contents and the release off the 4,096 fenced bits. A decision in between sees
the entry still fenced and waits behind the released operation. The clear is
cancelled when a fence of the queue executes in the release cycle or the
next, and a fence in the cycle of the clear sets the bit again after it,
because the released operation is counted in the entry. It is also skipped
while another operation waits on the entry or a later fence covered the
released one. An entry whose bit is never cleared this way (nothing was
parked on it) keeps its bit until its count is zero and a new destination
takes the entry, which clears it. No operation waits on an entry whose count
is zero, because only a busy entry can match. The tracker records it in its issue
stage, where the failed-node map is read, and offers the work one cycle later.
An initiator whose request output is between packets, with no built packet
waiting for it, takes an inline put, an atomic or a put whose first packet was
read ahead straight into its output register, so the header leaves six cycles
after the acknowledgement. An inline put or atomic takes this path even while
the initiator is still cutting an earlier operation into segments, because the
two are different operations. A packet already in progress on the request
channel is never interrupted, so a released operation that finds one waits
for its last beat. The tracker records the operation one cycle before the
header is built, not in the same cycle, because the failed-node check needs
that cycle.

Retirement
----------

The tracker tells the ordering unit of every completing operation twice:
first on ``retire``, which names only the queue, the destination entry and
the count that the operation joined, and then on ``cpl`` with the whole
record. The ordering unit lowers its outstanding counts and the counts that its
parking slots, blocked waits and release waits hold on ``retire``, which it
takes in every enabled cycle. A fence or quiet therefore sees an operation complete at the
same latency whatever the counter and event outputs of the merge hold. The
records go through the merge and keep the order in which the operations
retired, so the reports of one queue come in completion order.

The tracker's response stage decides in one cycle whether an operation
completes, and the retirement enters a two-entry retirement buffer at the
end of that cycle, also when the record then waits for room in the two-entry
completion buffer. A flag keeps a stage that stays held from retiring the
same operation twice. A response is accepted only when the response stage
moves, so an acknowledgement never waits between the port and its
retirement, which is offered 2 cycles after its header is taken. That is
also when the record is offered if the completion buffer is empty. Sweep
steps pass the response stage like responses. An operation whose
destination had already failed at issue has no entry and does not pass the
stage, and it retires as its record enters the completion buffer.

The retirement buffer is full only while the completion buffer is full as
well, because the ordering unit takes a record only in a cycle in which it
takes retirements, and a record never enters the completion buffer before
its retirement is loaded. The completion buffer's registered ready therefore
holds the response stage and the failed destinations for both, and the
ordering unit's clock enable does not reach the stall. The tracker is not
idle while the retirement buffer holds a retirement.

A decision held in the stage must not change. The failed-node map therefore
starts no sweep until the last step of the one before has left the stage,
because a sweep step is decided against the failed node.

The ordering unit counts the retirements whose record has not yet arrived,
which is the pending count. It is at most three (the response stage and the
completion buffer), and a record is never taken while it is zero unless the
record's retirement is taken in the same cycle. The merge asserts both rules.
The unit is not idle while the pending count is above zero.

A completion that the ordering unit builds itself is reported after the
records of the operations that retired before it. Two kinds of register hold
such a completion back. Each is loaded with the pending count, which covers
the retirements taken before the cycle of the load, and falls by one with
each record taken while it is above zero. Records arrive in retirement order,
so the records that pass first are exactly those of the operations that
retired before the load.

.. list-table::
   :header-rows: 1

   * - Register
     - Loaded
     - Holds back
   * - records left, one per parking slot (2 bits)
     - in the first cycle in which the slot holds a drained quiet or fence
     - the slot's offer to the merge
   * - records left, one per entry of the decision stage's completion FIFO
       (2 bits, 2 entries)
     - when the decision stage completes an operation, less a record taken
       in that cycle
     - the entry's turn in the merge

A drained quiet or fence goes ahead of every later record once its register
is zero. The decision stage adds no completion of its own while one is
offered, so the FIFO cannot refill ahead of it. Each slot has a register of its own, so a quiet or fence that drains
later never makes an earlier one wait for later records. A quiet or queue event that the
decision stage completes at once, because its count was already zero or its
blocked wait ended before it was read again, goes through the FIFO, and its
entry waits in the same way. Records still pass an offered quiet or fence
while the FIFO's head waits for them, because the quiet or fence waits for
that head. The offer to the merge and the record ready are decided from these
registers and the pending count, all flops, so the retirement input never
reaches them.

A retirement taken in the first cycle of a drained quiet or fence is left out
of its register. The quiet or fence does not wait for it, because its count
reached zero from earlier retirements. A record taken in that first cycle
lowers the register at once if the pending count is above zero, and a record
taken beside its own retirement while the pending count is zero lowers no
register.

Triggered posts
---------------

Counter adds, counter sets and posts take effect in the decision stage of the
ordering unit, like every other ring command, and leave it for the counter
unit on ``ctr_cmd`` in the order they were decided. The front end sends them
on ``op`` and frees their slots on the taken report. A command of a rewound
queue is dropped as stale before it takes effect, so a replay never applies a
counter change or a post twice.

.. list-table::
   :header-rows: 1

   * - Command
     - Decision
   * - counter add or set
     - leaves on ``ctr_cmd``, taken
   * - post with a trigger slot credit and a post-room credit
     - takes both credits, counts as open and unanswered in its queue, leaves
       on ``ctr_cmd`` with the current ``count_select``, taken
   * - post with no trigger slot credit
     - completes at once with ``NO_TRIGGER_SLOT``, taken
   * - post with a trigger slot credit but no post-room credit or post
       place, or with 4 unanswered posts of its queue
     - not taken, rewind, room wait
   * - post of a disabling queue
     - completes at once with ``CANCELLED``, taken
   * - fence, quiet, queue error or disabled event with an open post of its
       queue
     - not taken, rewind, answer wait

A counter add or set enters the decision stage only while the buffer in front
of the counter unit has room for it and for an add or set still in the
decision stage (see Post room). A post enters without that check, so the
decision stage's input never stalls on a post.

Trigger slot credits
~~~~~~~~~~~~~~~~~~~~

The ordering unit counts free trigger slots, 1,024 at reset (64 in the
reduced configuration), and a post takes one in its decision. A credit comes
back with each ``slot_return`` whose ``handback`` is clear. A handed-back
release keeps its slot. A post that finds no credit completes at once with
``NO_TRIGGER_SLOT`` through the completion merge, with the failure count of its
counter field and a completion event, and its queue goes on. No queue waits
for a trigger slot, because the counter add that would free one may lie
behind that wait in another queue's ring.

Post room
~~~~~~~~~

A post is sent only with a post-room credit, and ``PostRoom`` (8) credits are
shared by all queues. A credit is taken when the post leaves on ``ctr_cmd``
and comes back with its answer, so no shared room is held past an answer. A
queue may hold at most 4 unanswered posts, so the walks of one queue cannot
hold every credit. A post that finds no free credit or no free post place
(see below), or whose queue already holds 4, is reported not taken with a
rewind, and its queue's room wait bit is set. The queue gives back its
commands as for any wait, and the decision stage takes the next operation, of
any queue, in the same cycle.

A free credit is given to one room-waiting queue with fewer than 4
unanswered posts, picked round robin with a pointer in each group of 16
queues, and that queue is marked ready and resumed on way 3. The credit is
kept for it until its head is decided again. A post then takes the kept
credit, and any other head, a stale command excepted, gives it back. Posts of
queues that hold no kept credit take only credits that are not kept, and
none while any queue is registered as waiting for room, so a waiting queue
cannot be overtaken by a queue that keeps posting. Both levels of the pick
are round robin, so no waiting queue is passed over without bound.

The buffer in front of the counter unit holds 6 entries, 3 for counter adds
and sets and 3 for posts. An add or set enters the decision stage only while
the adds and sets in the buffer and in the decision stage leave room for it.
A kept credit also keeps one of the three post places, so a credit is
granted, and a post without a kept credit is sent, only while the posts in
the buffer and the kept credits together are fewer than 3. A post that holds a kept
credit therefore always finds a place, and room on ``ctr_cmd`` is never the
reason a resumed post is refused.

Open posts
~~~~~~~~~~

Each queue has two post counts in flops.

.. list-table::
   :header-rows: 1

   * - Count
     - Raised
     - Lowered
     - Bits
     - Gates
   * - open
     - post sent
     - answer with ``at_once`` clear, or a cycle after the release at once
       leaves the ordering unit (issues, completes, or leaves its parking
       slot), to keep the tracker's retirement off the counts
     - 11
     - fences, quiets and queue events of the queue
   * - unanswered
     - post sent
     - any answer of the queue
     - 4
     - the disable sweep of the queue

A fence, quiet, queue error event or disabled event of a queue whose open
count is not zero is reported not taken with a rewind, and the queue's answer
wait bit is set. The queue is marked ready in the first cycle in which its
open count after that cycle's changes is zero, so an answer in the cycle of
the decision marks it at once. A pick that goes round groups of 16 queues
resumes one ready queue per cycle on way 3, two registers after the event, so
the resume always follows the report. Open counts reach at most the trigger
slots plus ``PostRoom``, because every open post holds a slot or a post-room
credit.

Releases
~~~~~~~~

A release arrives on ``rel`` with its trigger slot, ``at_once``,
``count_select`` and ``cancelled``. The decision stage decides it at once and
returns its slot on ``slot_return`` in the next cycle.

.. list-table::
   :header-rows: 1

   * - Case
     - Decision
     - ``handback``
   * - ``cancelled`` set, its queue disabling, or a status other than
       ``ST_OK``
     - completes at once, as ``CANCELLED`` with its failure count and an
       error event in the first two cases
     - 0
   * - need not wait
     - issues, or completes at once
     - 0
   * - must wait, its queue holds no parked release and a kept slot is free
     - parks in the lowest free kept slot
     - 0
   * - must wait, otherwise
     - handed back, the queue's ``rel_open`` bit is cleared
     - 1

A release from a counter's list takes its place in its queue in the cycle
the decision stage takes it without handing it back. It joins the count that
is current then, so a fence or quiet decided before that cycle does not wait
for it. One that must wait behind a fenced entry parks in a kept slot as a
ring command does: it is counted into the entry and the current count, takes
its tag and waits on its own count, so it issues once the operations counted
before it have completed. A later fence of its queue sets the entry's fenced
bit over it, so later puts to that node wait for it. A release behind a
fence that switched counts parks uncounted and waits for the old count. It
then enters the decision stage again, ahead of ``rel`` and ``op``, and issues
or parks again in the same slot. A parked list release of a disabling queue
leaves through the release register as an issued operation when it waits on
its entry, and is decided again at once and completes as cancelled when it
waits for the old count.

A release at once keeps its post's place. It joins the ``count_select`` of
its post, which equals the current select because no whole-queue wait can
switch while its post is open. It waits only behind a fence on its entry, is
counted and takes its tag when it parks, as a ring command does, and leaves
through the release register, also when its queue is disabled meanwhile.
Its post stays open until then.

A queue holds at most one kept slot with a release, so no queue's releases
can take every kept slot, and ring slots are never used by a release. A
handed-back release arms a release wait for its queue, kept in flops as a
blocked queue's wait: the entry or old count it waits for, counted down by
retirements. ``rel_open`` is set again when that count reaches zero, and it
is always set while the queue is disabling. A newer handback of the queue
replaces the wait. The count is not raised by operations counted after the
handback, so the bit can rise before the wait has really ended, and the
release is then handed back again.

Disable sweep
~~~~~~~~~~~~~

The decision stage marks a queue disabling when a cancelled command or a
disabled event of the queue reaches it. Posts of the queue then complete as
cancelled, its ``rel_open`` bit is set, and every release of it that reaches
the decision stage completes as cancelled. Once the queue's unanswered count
is zero, the unit sends ``sweep`` for it. Queues waiting to be swept are
picked round robin in groups of 16, one sweep request at a time. The
disabled event is reported not taken, as an answer wait, until
``sweep_done`` of the queue has arrived, its open count is zero and it holds
no parked release. The marks are cleared when the event is taken.

Counter lists and walks
~~~~~~~~~~~~~~~~~~~~~~~

The counter unit takes a counter add or set on ``ctr_cmd`` in every cycle in
which the counter pipeline's input is free, and a post whenever a free
trigger slot is ready, which the trigger slot credits of the ordering unit
guarantee. Neither waits for a walk or for another post. A post takes one
pass through the list stages, and the decision stage places it from the list
state that the access ahead of it leaves, so posts and updates of one counter
may follow each other in consecutive cycles.

.. list-table::
   :header-rows: 1

   * - Counter state at the decision
     - Threshold
     - Placement
   * - idle
     - reached, and no listed node at or below the count
     - appended to its queue's released list, answered with ``at_once`` set
   * - idle
     - list empty, or at or above the tail, or below the head
     - first node, append or prepend in constant time, answered
   * - idle
     - strictly inside the list
     - handed to the walker, the counter busy and walking
   * - walking, no update has reached its head since the walk began
     - at or above the tail, or below the head, and not released at once
     - append or prepend in constant time, answered
   * - walking otherwise, in a release run, locked by the sweep, or posts of
       the counter held in the walker
     - any
     - held in the walker and taken again once the counter is idle

The walker holds up to ``PostRoom`` posts, since every post that it holds is
unanswered. It walks one post at a time from the head that the decision
stage saw. Next and previous links are two flop arrays of 1,024 x 10 bits, so
the next node's slot is known at once and each node takes one read of the
threshold array. Reads are issued ahead of the compares, and a walk stops at
the first node whose threshold is above the post's, so equal thresholds stay
in posting order. A counter is busy from the decision that hands its post to
the walker, also while that post waits behind another counter's walk, so a
later post of the same counter is never released at once ahead of it. Such a
post is appended or prepended only when its threshold lies outside the list,
and is otherwise held in the walker behind the walked post. The walker writes its own slot's links, and a check access
through the pipeline links the two neighbours to it, answers the post and
looks at the head again. A walk passes at most the 1,022 nodes between the
head and the tail of a full list.

.. list-table::
   :header-rows: 1

   * - Walk
     - Cycles
   * - per node, threshold port free
     - 1
   * - per node, run and sweep reads in every other cycle
     - 2
   * - fixed part, from the post's acceptance to its answer
     - 16
   * - longest walk, a list of 1,024 nodes
     - 2,060

An update of a walked counter changes its count at once. Once the count
reaches the head, the due count is raised as for a release run and the
counter takes no more appends or prepends, because a node linked after that
update could be released by a count that it never saw. The check access then
starts the release run, and the run takes every due head to its end before
the counter is idle again. A run reads the thresholds ahead of its compares
in the same way as a walk, so it releases one node per read, and it appends
each released slot to its queue's released list a cycle later. A held post of that counter is taken again only
then, so posts of other queues can hold a counter's due releases back by at
most one walk.

A post held in the walker keeps the count at its decision and notes whether a
success update of its counter has reached its threshold since. It is
released at once when it is taken again if such an update came, or if the
count at its decision reached its threshold and lies below the head that it
finds then, which is the head it would have met at its decision less the
nodes released since. Otherwise it is placed by thresholds only, because a
register write of the count must release nothing. Posts of one counter are
taken again oldest first and one at a time, so a new post of a counter with
held posts is held behind them.

Released lists
~~~~~~~~~~~~~~

A released operation keeps its trigger slot. Each queue has a released list
in flops, a head, a tail and a filled bit, linked through the same next links
as the counter lists. Four changes can meet in one cycle, and each is taken
from the state that the one before it leaves:

#. the head of the picked queue is sent,
#. a slot handed back on ``slot_return`` goes to the head of its list,
#. a release at once or a swept slot from the pipeline is appended,
#. a release of a run is appended.

The unit registers ``rel_open`` and ``slot_return`` as they arrive, because
both fan out to every queue or slot, so each takes effect one cycle later. A
pick goes round 16 groups of 16 queues and takes one queue with a filled list
and its registered ``rel_open`` bit set, into a register. The next cycle unlinks
that queue's head and reads its command, and the command leaves through a
three-entry buffer on ``release``. A queue picked last cycle is left out of
the pick, because its list may just have emptied. A slot returned with
``handback`` clear is free again and goes straight to the buffer of free
slots when nothing waits ahead of it, so a post sent two cycles after the
return finds it. Each queue counts its releases that are out, for the sweep.

Counter unit sweep
~~~~~~~~~~~~~~~~~~

The sweep of a queue reads the state and queue of one slot per cycle from
flops, so it takes no port of the pipeline while it scans. A slot of the
queue in a counter's list stops the scan. The sweep reads the slot's counter
from the threshold array, holds new posts of that counter in the walker, and
locks the counter through the pipeline once it is idle, that is once any walk
has written its links and any run has ended. A lock that meets a counter made
busy by an update ahead of it in the pipeline is refused and tried again.
Note that a run can release the slot between the scan and the lock, so the
lock reads the slot's state and queue from the flops again. A slot that has
left its counter's list is not unlinked, and the sweep frees the counter and
goes on with the next slot. Otherwise it reads the threshold of
the node that becomes the new head or tail, if any, and an unlink access
joins the two neighbours through the previous link, appends the slot to its
queue's released list with ``cancelled`` set, and frees the counter or starts
its release run. A scan of 1,024 slots takes 1,024 cycles plus about 17 cycles
for each slot unlinked (3,981 cycles for 174 slots in the unit testbench). ``sweep_done`` is sent once the scan has ended, the
queue's released list is empty and every release of it that was sent has come
back.

Counter unit arrays
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Array
     - Entries x bits
     - Storage
     - Macros
   * - success counts
     - 2,048 x 64
     - two-port, 128 x 64
     - 16
   * - failure counts
     - 2,048 x 64
     - two-port, 128 x 64
     - 16
   * - list state
     - 2,048 x 214
     - two-port, 128 x 64
     - 64
   * - threshold and counter of each slot
     - 1,024 x 75
     - two-port, 128 x 64
     - 16
   * - commands
     - 1,024 x 549
     - two-port, 128 x 64
     - 72
   * - due counters
     - 1,024 x 11
     - flops
     - 0
   * - free slots
     - 1,024 x 10
     - flops
     - 0
   * - next and previous links
     - 2 x 1,024 x 10
     - flops
     - 0
   * - slot state, queue, at once and cancelled
     - 1,024 x 13
     - flops
     - 0
   * - released lists
     - 256 x 21
     - flops
     - 0
   * - releases out per queue
     - 256 x 11
     - flops
     - 0

The threshold array is written once for each post taken and read by walks,
release runs and the sweep, one read a cycle. The queues of due counters and
of free slots are held in flops with a load enable per entry, because each
would use only 11 or 10 bits of a 64-bit macro word. They are written in the
unit as packed register arrays, not through the RAM wrapper, whose flop limit
of 4,096 bits would place them in macros. The unit holds 184 macros. The
counts and the list state are not merged into one word yet.

Read-ahead of parked puts
-------------------------

The initiator has a buffer of two slots, each holding one whole first packet
of a parked put: the header beat in flops and up to 64 payload beats in a
128-beat two-port RAM. The ordering unit offers a notice for a put that parks
to wait for a fence, and the initiator takes it while a slot is free. The
first segment is cut from the notice and goes to the source read stage ahead
of other segments, and packet build rotates its data as usual but writes the
beats into the slot instead of the request channel. Packet build works in plan
order, so the buffer's reads use the put-data read client and its share of the
reorder buffer like any other read.

When the released put reaches the initiator, its tag and generation are
matched against the slots. On a hit the segmentation stage passes over the
first segment and cuts the rest as usual. If the slot is whole and the request
output is between packets, the header leaves in the next cycle, and the
payload follows from the RAM at one beat per cycle after two cycles. Otherwise
the slot joins a queue of released slots. The head of that queue claims the
request output at a packet boundary, ahead of packet build, only once it is
whole, so packet build is never held by a slot that waits for its own data.
Packet build reaches a later segment of the put only after the slot's beats,
so the later segments never pass the first.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect on the slot
   * - notice taken
     - slot allocated, first segment queued for reads
   * - last payload beat written
     - slot whole
   * - work with the same tag and generation
     - released, sent when whole
   * - drop, or work or notice with the same tag and another generation,
       before the release
     - discarded
   * - last beat of a released slot sent, or a discarded slot whole
     - slot free

A released slot is never discarded and stays in the queue of released slots
until its packet has been sent, even if its operation has completed and its
tag has been reused meanwhile. The tracker then ignores any response to that
packet by its generation. A discarded slot is freed only once it is whole, that is after every read
issued for it has returned and been written, so no late beat can land in a
slot that another put has taken. A source read error poisons the beats built
from it, which are stored and sent poisoned. The error is reported on
``err_o`` when the beat is built, so it is reported even for a put that is
dropped afterwards.

Host read buffer
----------------

Every read that the host memory port issues has its own ARID, and each ARID
owns four beats of the reorder buffer, so a read always finds room for its data
and the tag count also bounds the beats in use. The tags are not split between
the clients. Each client keeps a reserve, and the rest is shared.

.. list-table::
   :header-rows: 1

   * - Client
     - Class
     - Reserved tags
     - Reduced configuration
   * - command fetch
     - request
     - 16
     - 4
   * - put data
     - request
     - 32
     - 8
   * - get data
     - response
     - 32
     - 8
   * - atomic fills
     - response
     - 8
     - 2
   * - shared by all
     -
     - 168
     - 42

A client may issue a read while it holds fewer tags than its reserve, or while
the tags that all clients hold above their reserves are fewer than the shared
rest. A client that holds its data can therefore take at most its reserve and
the shared rest, and every other client still has its own reserve, so neither
traffic class can starve the other. A lone stream may hold 200 tags (800
beats), twice what 400-cycle host reads need at one beat per cycle.

Free tags come from a counter after reset and then from a list of returned
tags. Each client keeps its tags in request order in a queue of its own, and
its oldest read sits in a head register with a count of its landed beats, so
the choice of the next beat to deliver depends only on registers. A tag returns
to the free list when the last beat of its read leaves the reorder buffer.
Read and write addresses leave from two-entry buffers, so the host's
``arready`` and ``awready`` reach no arbiter.

The reorder buffer is built from four one-port banks behind the banked RAM
wrapper. Beat b of tag t lies in bank (b + t) mod 4, so the four beats of a
read visit every bank and reads of one beat spread over them. Read beats
enter a two-entry skid buffer and are written from there, and ``rready``
comes from the skid buffer's register. A write to a bank that is not read
in its cycle goes straight to the bank. A write that meets a delivery read in
its bank waits in the bank's write buffer, or in the skid buffer for a cycle
if that buffer is still full. A client is offered the next beat only while that beat's bank is not
draining a held write, so a delivery read is never refused. A beat counts as
landed once it is written, so it can be delivered from the next cycle, from
the write buffer if it is still there.

Write responses
---------------

The engine takes every write response that host memory offers. From the
second cycle after reset, ``m_axi_bready`` is high whenever the host port is
enabled, and one client's responses never wait behind another's. Each write
client in turn takes the responses from its own queue on a path that never
waits on anything that can itself wait for a write response (a signal request, the atomic unit's input, a
completion, an event or a fill). Where the effect of a response must go on
through a stream that can stall, the client records it in storage sized for
every write it can have outstanding, and grants of the coherence interlock are
returned as the response is taken. A ready output is still qualified by the
unit's registered clock enable, which is not a wait of this kind because the
enable rises in the cycle after a valid appears.

Each client has a response queue of its own in the host port, and room in it
is reserved when the client's burst is granted on AW. A pool client is granted
only while its reservations, which count its bursts from grant until the
client takes their response, are below its queue's depth, so a returning
response always finds room. The count is raised from the registered grant and
the room check adds the grant of the cycle before, so the late grant stays off
the counter. A response passes two registers, the ID's owner is read in the
first, and the response is written into its client's queue in the second,
without a wait. Its pool ID is freed there, not when the client takes it.

.. list-table::
   :header-rows: 1

   * - Client
     - Depth
     - Reduced configuration
     - Storage
   * - target memory engine
     - 128
     - 63
     - tag and response code, 18 bits, flops
   * - tracker
     - 128
     - 63
     - tag and response code, 18 bits, flops
   * - event unit
     - 128
     - 63
     - tag and response code, 18 bits, flops
   * - atomic unit
     - 256
     - 256
     - response code, 2 bits, flops

The three pool clients share the 255 pool IDs (63 in the reduced
configuration). Their depth is ``WrClientBursts`` of ``trm_pkg``, and 128
covers the about 100 bursts that a writer needs in flight at line rate with
400-cycle write responses. In the reduced configuration each queue has as
many entries as the pool has IDs. An ID returns to the pool when its response
is queued, but the reservation lasts until the client takes the response, so
a client could hold more responses than the pool has IDs, and the room check
is kept in every configuration. The atomic unit's write-throughs use the ordered ID, and their tags wait in the
ordered tag queue of 256 entries, whose room already limits the grants. A tag
leaves that queue only when the atomic unit takes its response, so the
atomic unit's queue holds only the response codes and can never hold more
entries than the tag queue.

The target memory engine takes a response whenever its lock return is
ready, which depends only on the atomic unit's clock enable. It returns the
burst's grant and counts the burst off its segment at once. The last burst
of a segment writes the segment's slot, status and signal flag into the done
queue, which holds 128 entries, one per write segment, and the segment's entry
is freed only when its done entry leaves. The done queue therefore never
fills, whether its output waits for the response channel or for the atomic
unit's input.

The atomic unit takes every write-through response at once. The line of the
response is read at intake, so the line's work count falls and its interlock
and invalidation waits end without delay, and the response slot and error go
into an answer queue of one entry per response slot (256, or 32 in the
reduced configuration). The result value is read from the result storage as
an answer leaves that queue for the result stream, which waits for the
target memory engine and the response channel. Every write-through holds a
response slot until its result leaves, so the answer queue cannot fill.

The tracker and the event unit take their write responses in the same way,
as their own sections describe. The tracker sets a retire entry aside before
it writes a burst, so its intake needs no room check of its own.

Memory-region table
-------------------

The target front end keeps the check value, the read, write and atomic rights,
the base and the length of each entry in one 151-bit word, in a one-port RAM
of 4,096 words that is placed in eight 2,048 x 39 macros. The valid bits are
held apart in 4,096 flops with a reset, so the table needs no clearing after
reset. A header lookup reads the word in the cycle the header is taken and the
entry's valid bit in the next cycle, when the word arrives.

A register access uses the cycles in which no header is taken, and takes the
RAM after 4 cycles of waiting. A register write cannot write one field of a
word, because the macros have no write mask. It reads the word, then merges
the field into the read data and writes the word back in the next cycle, and
no header is taken in that cycle. A header lookup and a register access never
share a cycle, so a lookup sees the word and its valid bit as they were
before the same register access.

Target and event arrays
-----------------------

The target memory engine and the event unit keep their arrays in one-port
256 x 256 macros, and the target front end keeps its table in 2,048 x 39
macros. Every macro leaks the same power whatever its size, so the arrays
are arranged for the fewest macros that their accesses allow. Small state
stays in flops with load enables. The table below gives every array of the
three units in the full configuration.

.. list-table::
   :header-rows: 1

   * - Array
     - Entries x bits
     - Accesses per cycle at full rate
     - Before: shape and macros
     - Now: shape and macros
   * - memory-region table
     - 4,096 x 151, valid bits in 4,096 flops
     - one lookup per header, register writes in free cycles
     - six arrays of 20, 4, 32, 32, 32 and 32 bits, 2,048 x 39 and 512 x 8,
       18 macros
     - one word, 2,048 x 39, 8 macros
   * - put data buffer
     - 512 beats in 256 rows x 1,024
     - one beat written and one read
     - 128 x 512 two-port, 128 x 64 register files, 8 macros
     - 256 x 256, 4 macros
   * - get data buffer
     - 512 beats in 256 rows x 1,024
     - one beat written and one read
     - 128 x 512 two-port, 128 x 64 register files, 8 macros
     - 256 x 256, 4 macros
   * - response headers and signals
     - 256 x 186 and 256 x 129, in two banks of 256 x 256
     - one request and one response
     - two 256-entry two-port arrays, 128 x 64 register files, 12 macros
     - 256 x 256, 2 macros
   * - event ring words
     - 256 x 127
     - one operation
     - 256 x 127 two-port, 128 x 64 register files, 4 macros
     - 256 x 128, 1 macro
   * - event moderation settings
     - 256 x 32
     - one operation, one landed event
     - 256 x 32 two-port, 128 x 64 register files, 2 macros
     - flops with load enables (8,192 bits)
   * - put write segments, get poison bits, queue flags
     - 128 x 20, 512 x 1, 256 x 1 each
     - one write and one read
     - flops
     - flops

The three units go from 52 macros to 19. The 256 x 256 macros are larger
than the register files they replace, so the target memory engine grows in
area while its macro count falls from 28 to 10.

Put and get data buffers
~~~~~~~~~~~~~~~~~~~~~~~~

Each data buffer is a ring of beats written at consecutive addresses and read
in the same order, with at most one write and one read per cycle. A RAM row
holds two neighbouring beats, so each direction needs the port in every
second cycle. An even beat waits in a register for its odd partner, and the
pair is written as one row. When the pair meets a row read, the read takes
the port and the odd beat waits one cycle in a second register, with its even
partner still in the first. A row read returns both beats, and the odd half
is kept for the next read. An even beat that still waits for its partner is
read from its register, and the kept half is dropped when its row is written
again. A read that needs the port waits only in the cycle in which a held
pair is written, which is also the wait of a read of that pair. Because that cycle follows a row read, the next read is
usually of the kept half, so the two directions settle into alternate cycles
and a stream in each direction loses no cycles. The measured fills are
98.6% (``put_beat_fill``), 98.5% (``e2e_put_fill``) and 99.6%
(``e2e_get_fill``), against 95%.

The four macros that carry 1,024 bits per access hold 512 beats, so both
buffers grew to 512 beats at no macro cost. The reduced configuration keeps
64 put beats and 128 get beats.

Response slot store
~~~~~~~~~~~~~~~~~~~

The header that a response copies from its request and the signal of a put
with signal are kept by response slot. The header of slot S sits in bank
``S mod 2`` at row ``S / 2``, and its signal in the other bank at row
``128 + S / 2``, so the two writes of one request never meet in a bank. A
write never waits. It goes to its bank at once when the bank is free, and
otherwise to the bank's one-entry write buffer, which is written back in the
next cycle. A header read waits one cycle when its bank is writing back its
buffer, which also covers a read of the buffered row, and
a signal read also waits when a header read takes its bank. With a request
and a response in every cycle, a write meets the read's bank in half of the
cycles, and the next read finds that bank busy in half of those, so about
one header read in four waits a cycle. The response arbiter works ahead of a
three-beat output queue, which absorbs the wait. ``e2e_inline_put_rate`` measures 0.512
operations per cycle and ``atomic_add_rate`` one fetch-add every 2 cycles.

Event queue state
~~~~~~~~~~~~~~~~~

The ring state of an event queue is one word, read when an event or a
register access enters the pipeline and written back two cycles later. The
update stage forwards its write to the next operation. No read shares a
cycle with a possible write, so an operation enters only when the update
stage is empty, and the unit takes at most two operations in four cycles.

The moderation settings (threshold and holdoff, 32 bits per queue) are kept
in flops with load enables. A landed event needs them under its own queue,
which is seldom the queue in the pipeline, and in the macro that read would
be a third access per event. Write responses are therefore taken in every
cycle and never hold back a completion. The event unit testbench sends
events to seven queues in turn, with every write answered within 16 cycles,
and measures 0.500 events taken per cycle over 2,000 cycles, against 0.334
when the settings shared the ring word. The 8,192 flops and their selects
grow the unit from 12,390 to 16,900 square microns in synthesis, with the
ring words in one 256 x 128 macro in place of a 256 x 256 one.

Taking a write response only lowers the count of event writes outstanding and
hands the landed event to the interrupt moderation, and neither can wait. The
intake therefore never depends on the completion input, the output queue or
a queue error or disabled event that waits at its head for earlier writes.
The event unit tests hold the write responses until a queue disabled event
waits at the head and the completion input has closed behind it, and then
check that every held response is taken while the input stays closed.

Put segment hand-off
--------------------

When the last beat of a put segment is stored, the segment waits one cycle
in a register before it enters the lock queue and the write segment queue.
The register ends the path from the put queue's head through the last beat
test, which would otherwise drive the select nets of both queues in the same
cycle. The last beat of the next segment is taken while the register pushes,
so back-to-back segments lose no cycle.

Burst requests wait in a two-entry queue with the stream work of their data.
A burst is loaded when that queue has room at the start of the cycle, so
the load never waits on the host port's handshake of the same cycle, which
arrives late. With the write address channel ready, the queue holds one
burst and loads one in every cycle.

Target payload checks
---------------------

The target front end compares each payload beat of a passed put with the
keep and last flag that the header gives, and the target memory engine
stores the whole segment before it asks for any lock. A segment with a
malformed or poisoned beat therefore never reaches the lock queue. Its beats
are skipped in the buffer, which frees their space, and its answer comes from
the put path with ``BAD_REQUEST`` if any beat was malformed and ``POISON``
otherwise. A malformed segment takes no grant, no write entry and no
signal, so only its response slot is returned, when its answer leaves.

The front end reports a payload fault when the last beat of its packet
leaves the beat queue. The report waits in a register while the check
reports header failures, which go first because they cannot wait. While a
report waits, no payload beat moves, so a second fault cannot arrive before
the first has been reported. The wait lasts one cycle unless header failures
are reported back to back, and it never occurs without a fault.

Target get reads
----------------

The target memory engine issues the reads of a get segment as soon as the
segment enters its read queue, which holds eight segments, so reads run ahead
as far as that queue and the get-data share of read tags allow. Their data
waits in the host port's reorder buffer. The get data buffer holds 512 beats
in the initiator's lanes, and a segment's output beats are reserved there only
when rotation reaches the segment, before its first beat is taken. The buffer
therefore covers the time from rotation to sending, and the read latency is
covered by the reorder buffer, whose share is sized for it.

Power and idle
--------------

Every unit has ``clk_i`` (its gated clock), ``clk_en_i`` (the registered
enable that gates it), ``idle_o`` and ``err_o``. Every ready and valid output of
a unit is qualified by ``clk_en_i``. A unit raises ``idle_o`` only when none of
its outputs is valid, nothing is buffered or outstanding and no timer runs.
``err_o`` is valid for one cycle per error, and the control unit captures the
first one. The target memory engine holds the fields of its response channel
at the last beat offered while ``tvalid`` is low, because its FIFO heads move
on after a packet's last beat.

Free tags and free response slots are the exception. The tracker and the
target memory engine offer them while idle, and a gated unit's offer drops
with its enable. An operation arriving at the ordering unit wakes the tracker,
and a request arriving at the target front end wakes the target memory engine,
so the offer returns in the cycle after the consumer needs it.

Arrays
------

Every macro of the platform leaks the same 128.9 µW, so the number of macros
N sets idle power. With L the full-load power of the logic, idle power is
about 0.1289 N + 0.26 mW and full-load power about L + 0.1689 N mW, and the
idle limit of 5% holds while

   N ≤ (0.05 L − 0.26 mW) / 0.1205 mW.

The arrays are therefore placed in the largest one-port shapes (2048 x 39,
256 x 256 and 256 x 128) and in flops where an array holds at most 16 Kbit.
No word is stored twice, fields that no reader uses are removed, and arrays
read and written under one index are merged into one word. The tables below
give every array of the full configuration as it is built today and the
organization it moves to. Today's macros are counted from the wrapper
instances at full size with ``TRM_ASAP7_MACROS``. The organization assumes
the counter unit with its next and previous links in two flop arrays of
10 Kbit, a released list per queue (head, tail and a non-empty bit in flops),
and no release queue or answer buffer of released operations.

Organizations
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Organization
     - Wrapper
     - Accesses per cycle
   * - flops
     - ``trm_ram_1p`` or ``trm_ram_1r1w`` with ``FlopBits`` raised
     - any
   * - 1R1W register file
     - ``trm_ram_1r1w``
     - one read and one write
   * - one-port
     - ``trm_ram_1p``
     - one read or one write
   * - pseudo-two-port
     - ``trm_ram_paired``
     - one macro access moves a row of two neighbouring entries, and reads
       and writes take alternate cycles when both wait
   * - banked
     - ``trm_ram_banked``
     - one access per bank, a one-entry write buffer per bank for a write
       that meets a read, and a stall of the later access on a conflict

The rates below are those of the targets: 0.48 inline puts per cycle, one
beat per cycle on each data channel, and one fetch-add every two cycles. A
stall of a pseudo-two-port or banked array holds its user for one cycle and
never loses or reorders an access.

Array table
~~~~~~~~~~~

Entries and bits are those of the new organization. Where the word shrinks,
the old width is given under Today.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Entries x bits
     - Access, per cycle at the target rates
     - Today
     - New organization
     - Macros
   * - front end
     - command buffer
     - 256 x 512
     - write per fetched command in runs of up to four neighbouring slots,
       read per issued command (0.48 and 0.48)
     - 529 bits, 1R1W, 18 x 128x64
     - pseudo-two-port, 128 rows of two entries, fields kept by command kind
     - 4 x 256x256
   * - front end
     - ring base
     - 256 x 58
     - written by registers, read per fetch read (0.12)
     - two arrays, 1R1W, 4 x 128x64
     - one word, flops (14,848 bits)
     - 0
   * - ordering
     - destination nodes
     - 256 x 256
     - read per put or atomic (0.48), written when an entry is allocated
     - with the issued numbers in one 454-bit word, 1R1W, 16 x 128x64
     - one-port
     - 1 x 256x256
   * - ordering
     - outstanding counts (16 entries and 2 queue counts of 11 bits)
     - 256 x 198
     - read and written at issue and at completion (1.92 in all)
     - issued numbers with the nodes, retired numbers stored twice,
       1R1W, 2 x 8 x 128x64
     - one count per entry in place of the two numbers, banked by queue
       bits 1:0, two read and two write ports
     - 4 x 64x256
   * - tracker
     - entries, progress and held segments
     - 1,024 x 469
     - written at record (0.48), read and written per response (0.48 and
       0.48)
     - 281, 59 and 161 bits in three arrays, 1R1W, 40 + 8 + 24 x 128x64
     - one word without the copy of the remaining count, banked by tag
       bit 0, tags handed out from the two banks in turn
     - 8 x 256x256
   * - tracker
     - failed-node map
     - 2,048 x 32
     - read per recorded operation (0.48), written per failure notice
     - one-port, 1 x 2048x39
     - unchanged
     - 1 x 2048x39
   * - tracker
     - free tags
     - 1,024 x 16
     - one in and one out per operation
     - FIFO, 1R1W, 8 x 128x64
     - two lists by tag bit 0, flops (2 x 8,192 bits)
     - 0
   * - tracker
     - handback queue
     - 1,024 x 16
     - one per held segment
     - FIFO, 1R1W, 8 x 128x64
     - flops (16,384 bits)
     - 0
   * - tracker
     - retire queue and grant release queue
     - 128 x 27 and 128 x 7
     - one of each in and out per local write burst
     - FIFOs, 4 x 33 and 4 x 7, flops
     - one entry per grant, flops (3,456 and 896 bits)
     - 0
   * - tracker
     - get data write buffer
     - 32 x 512
     - one beat in and one out per cycle
     - 64 x 576, 1R1W, 9 x 64x64
     - flops, byte strobes formed from the burst's first and last byte,
       a poison bit per beat
     - 0
   * - initiator
     - read-ahead buffer
     - 128 x 512
     - write per built beat of a parked put, read per sent beat (one of
       each only while one slot fills and the other is sent)
     - 577 bits, 1R1W, 10 x 128x64
     - banked with one bank, keep formed from the packet length, poison in
       flops
     - 2 x 256x256
   * - initiator
     - put plans
     - 32 x 301
     - one in and one out per put
     - FIFO, 1R1W, 7 x 32x46
     - flops (9,632 bits)
     - 0
   * - target front end
     - memory-region table
     - 4,096 x 152
     - read per request header, written by registers in free cycles
     - six arrays, one-port, 10 x 2048x39 and 8 x 512x8
     - one word, one-port, valid bits in 4,096 flops
     - 8 x 2048x39
   * - target memory
     - put buffer
     - 128 x 512
     - one beat in and one out per cycle, both in order
     - 1R1W, 8 x 128x64
     - pseudo-two-port, 64 rows of two beats
     - 4 x 64x256
   * - target memory
     - get buffer
     - 32 x 512
     - one beat in and one out per cycle
     - 128 beats, 1R1W, 8 x 128x64
     - flops, the read latency stays covered by the reorder buffer
     - 0
   * - target memory
     - response headers
     - 256 x 186
     - written per request, read per response (0.5 and 0.5 at the atomic
       rate)
     - 1R1W, 6 x 128x64
     - banked by slot bit 0
     - 2 x 256x256
   * - target memory
     - put-with-signal signals
     - 64 x 129
     - one in and one out per put-with-signal
     - 256 entries, 1R1W, 6 x 128x64
     - flops (8,256 bits), a put-with-signal waits for a free entry
     - 0
   * - atomic
     - line data
     - 4 banks of 128 x 64
     - read per operation, written per result (1 and 1 at most)
     - 8 banks, 1R1W, 8 x 64x64
     - two words of each line per bank, a fill takes two cycles
     - 4 x regfile 128x64
   * - atomic
     - results
     - 256 x 64
     - written per fetching atomic, read per answer
     - 1R1W, 2 x 128x64, with the line of each result apart in flops
     - flops (16,384 bits)
     - 0
   * - counter
     - counts and list state
     - 2,048 x 150
     - read and written per counter update
     - success, failure and list arrays of 64, 64 and 213 bits, 1R1W,
       16 + 16 + 64 x 128x64
     - one word (success, failure, head, tail, listed, busy), one-port,
       read-modify-write with forwarding
     - 4 x 2048x39
   * - counter
     - trigger slots
     - 1,024 x 468
     - post (two writes), release (two reads), walk step and head check
       (one read each)
     - commands of 536 bits, 1R1W, 72 x 128x64, and thresholds in the links
     - one-port, two rows per slot, threshold and counter in the first row
     - 6 x 2048x39
   * - counter
     - next and previous links
     - 2 x 1,024 x 10
     - per link change
     - one 74-bit array with the next node's threshold, 1R1W, 16 x 128x64
     - flops (10,240 bits each)
     - 0
   * - counter
     - released lists
     - 256 x 21
     - per release and pick
     - none
     - flops
     - 0
   * - counter
     - free slots
     - 1,024 x 10
     - one in and one out per post
     - FIFO, 1R1W, 8 x 128x64
     - flops (10,240 bits)
     - 0
   * - counter
     - due counters
     - 1,024 x 11
     - one in and one out per due counter
     - FIFO, 1R1W, 8 x 128x64
     - flops (11,264 bits)
     - 0
   * - counter
     - release queue
     - none
     -
     - FIFO, 1R1W, 8 x 128x64
     - removed
     - 0
   * - event
     - ring and moderation state
     - 256 x 159
     - read and written per event
     - two arrays of 127 and 32 bits, 1R1W, 4 + 2 x 128x64
     - one word, one-port, read-modify-write with forwarding
     - 1 x 256x256
   * - host port
     - reorder buffer
     - 1,024 x 512
     - one beat written and one delivered per cycle
     - 1R1W, 64 x 128x64
     - banked, four banks by beat (turned by the tag's low bits)
     - 8 x 256x256
   * - host port
     - response codes
     - 1,024 x 2
     - as the reorder buffer
     - flops
     - unchanged
     - 0
   * - host port
     - write owners
     - 256 x 18
     - one write per burst, one read per response
     - 1R1W, 2 x 128x64
     - flops (4,608 bits)
     - 0

Arrays of at most 4,096 bits that are flops today and stay so (the wait
storage of the atomic unit, the host port's free read tags and ordered write
stream) and the per-queue registers that arbiters scan are not listed.

Macro count
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Power report
     - Today
     - New
   * - command front end
     - 22
     - 22
     - 4
   * - ordering unit
     - 35
     - 32
     - 5
   * - request tracker
     - 113
     - 98
     - 9
   * - initiator engine
     - 7
     - 17
     - 2
   * - target front end
     - 18
     - 18
     - 8
   * - target memory engine
     - 28
     - 28
     - 6
   * - atomic unit
     - 4
     - 10
     - 4
   * - counter unit
     - 208
     - 208
     - 10
   * - event unit
     - 6
     - 6
     - 1
   * - host memory port
     - 74
     - 66
     - 8
   * - total
     - 515
     - 505
     - 57

The power report's column belongs to the revision of its results, and
today's column to the wrapper instances of the current design. The new total
is 4 + 5 + 9 + 2 + 8 + 6 + 4 + 10 + 1 + 8 = 57.

With L = 130 mW the rule allows (0.05 x 130 − 0.26) / 0.1205 = 51.8, so 51
macros, and 57 macros meet it only from L = (57 x 0.1205 + 0.26) / 0.05 =
142.6 mW. The last measured L is 132.3 mW (171.0 mW full load less 229 x
0.1689 mW, from the arrangement with 229 macros in Power, section Fewer
macros), which allows 52, but in that run each data channel was busy in only about half of the cycles. The
budget must be checked again with ``make power`` once the full-load run keeps
four data channels busy in at least 90% of its cycles. If L stays below
142.6 mW, the reductions below are taken in this order until the rule holds.

.. list-table::
   :header-rows: 1

   * - Reduction
     - Macros saved
     - Cost
   * - read-ahead buffer in one 256x256, two rows per beat
     - 1
     - a read-ahead packet leaves at half a beat per cycle
   * - response headers in one bank
     - 1
     - the port is full at one fetch-add every two cycles
   * - atomic line data in two one-port 64x256 banks of four words
     - 2
     - every result rewrites four words, so forwarding must cover the row
   * - command buffer one-port, one entry per row
     - 2
     - 0.96 accesses per cycle at the inline-put rate

Rate budgets
~~~~~~~~~~~~

Every array that needs a read and a write in one cycle is listed with its
macro accesses per cycle at the target rates. A pseudo-two-port array reaches
one read row and one write row every two cycles, so it carries a stream of
one entry per cycle each way when reads and writes come in pairs. A banked
array carries one access per bank per cycle.

.. list-table::
   :header-rows: 1

   * - Array
     - Accesses per cycle
     - Limit
     - Where a stall falls
   * - command buffer
     - 0.24 row writes and 0.48 reads, 0.72
     - 1
     - command landing or issue, whose queues have slack at 0.48
   * - destination nodes
     - 0.48 reads and rare allocations
     - 1
     - the put after an allocation waits one cycle
   * - outstanding counts
     - 1.92 over four banks, 0.48 per bank with 16 queues
     - 1 per bank
     - issue, one cycle per conflict, because a retirement has no ready and
       takes its bank first
   * - tracker entries
     - 1.44 over two banks at most, 0.72 per bank with alternate tags,
       less because a response that completes its entry writes nothing
     - 1 per bank
     - record (at most three cycles) or response header
   * - read-ahead buffer
     - at most 1 read and 1 write, only while both slots are busy
     - 1
     - the sent packet takes alternate cycles, which no target measures
   * - put buffer
     - 0.5 row writes and 0.5 row reads at line rate
     - 1
     - request receive or host write, at most one cycle per row
   * - response headers
     - 1 over two banks at the atomic rate, 0.5 per bank
     - 1 per bank
     - response send, one cycle per conflict
   * - atomic line data
     - 1 read and 1 write at most
     - 1 and 1 (register file)
     - none, a fill takes two write cycles
   * - counts and list state
     - 0.96 at 0.48 updates of different counters, 0.48 when the updates
       fall on one counter and are forwarded
     - 1
     - the completion stream, which the rate tests count on one counter
   * - trigger slots
     - walk steps on even cycles, 0.5 at most, posts and releases on odd
       cycles
     - 1
     - posts and releases, which no target measures
   * - ring and moderation state
     - 2 per event of a new queue, none for a forwarded queue
     - 1
     - the event stream, 0.5 events per cycle at most
   * - reorder buffer
     - 1 write and 1 read, 0.5 per bank
     - 1 per bank
     - the read data landing, one cycle per conflict

A reorder buffer read has priority over a write to its bank. A write that
finds its bank read and its buffer full waits, and in the next cycle the
buffer drains ahead of any read of that bank, so neither side waits more than
one cycle in two. A read of four beats walks through the four banks, and the
tag turns the starting bank, so reads of one beat do not fall on one bank.

Pseudo-two-port and banked wrappers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both wrappers take reads and writes as valid/ready requests, which must stay
stable until they are taken. A read returns every write taken before it or
in its own cycle, and its data is valid only in the cycle after the
handshake. Below 4,096 bits (or ``FlopBits``) the storage is flops, and with
``TRM_ASAP7_MACROS`` it is one-port macros of the shape with the fewest
macros, then the least area.

.. list-table::
   :header-rows: 1

   * - Port of ``trm_ram_banked``
     - Use
   * - ``read_valid_i``, ``read_ready_o``, ``read_addr_i``
     - one read request per read port (``ReadPorts``)
   * - ``read_data_o``
     - data of the read taken in the cycle before
   * - ``write_valid_i``, ``write_ready_o``, ``write_addr_i``, ``write_data_i``
     - one write request per write port (``WritePorts``)
   * - ``bank_draining_o``
     - the bank takes no read in this cycle

``trm_ram_paired`` has one read port and one write port of the same kind
and no ``bank_draining_o``. Entries 2n and 2n+1 share a macro row. A pending
row collects the writes of one row and forwards them to reads. A full row is
written in a cycle in which no read needs the macro, or as soon as a write
to another row waits. A lone half is merged by a read of its row first, and
that row's write follows at once. The last row read stays in a register, so
the second entry of a pair is read without a macro access. When both sides
need the macro for a waiting request they alternate, so that a stream of one
entry per cycle each way falls into step with one macro access per cycle.

``trm_ram_banked`` takes the bank from the low address bits, and each bank
makes one macro access per cycle. A read goes first. A write to a bank that
is not read goes straight to it, and a write that meets a read waits in the
bank's one-entry buffer until the next cycle in which the bank is not read.
A write that finds the buffer holding another row while the bank is read is
refused. In the next cycle the bank drains its buffer and refuses reads,
which ``bank_draining_o`` shows, so neither side waits more than one cycle in
two. A port refused in the last cycle goes ahead of the other ports of its
kind.

.. list-table::
   :header-rows: 1

   * - Unit test
     - Wrapper and configuration
   * - ``trm_ram_banked_w32_d256_b4_r1_w1``
     - four banks, one read and one write port
   * - ``trm_ram_banked_w13_d64_b1_r1_w1``
     - one bank, the one-port use
   * - ``trm_ram_banked_w16_d128_b4_r2_w2``
     - four banks, two read and two write ports
   * - ``trm_ram_banked_w100_d512_b4_r1_w1_macros``
     - four banks of 256x128 macros
   * - ``trm_ram_paired_w32_d256``, ``trm_ram_paired_w13_d8``
     - flops
   * - ``trm_ram_paired_w200_d128_macros``
     - 64x256 macros

Every test checks each read against a reference memory, under random
traffic, on one bank, on the address written in the same cycle, and as a
stream each way. It fails unless it has seen a read of a word written in the
same and in the cycle before, a read forwarded from a buffer or the pending
row, a full buffer, a refused read and write, two requests of one kind on
one bank (with two ports) and a lone half merged, and unless the stream
moves at least 95% of one entry per cycle each way (45% with one bank).

Arrays moved so far
~~~~~~~~~~~~~~~~~~~

The host memory port has its final organization. Its synthesis alone
(``make synth-trm_host_port``) holds eight ``fakeram7_256x256`` macros, where
its wrapper instances gave 66 before, and its write owners and response codes
are registers. The request tracker also has its final organization, which
is described below. Its wrapper instances at full size with
``TRM_ASAP7_MACROS`` come to nine macros (eight ``fakeram7_256x256`` and the
failed-node map's ``fakeram7_2048x39``), where they gave 98 before. Every
other unit keeps today's arrays.

Tracker entry banks
~~~~~~~~~~~~~~~~~~~

Each tracker entry is one 469-bit word: the fields written at issue (249
bits), the progress fields that the response pipeline updates (59 bits) and
the command fields of a held last segment (161 bits). The words are placed
in two one-port banks of 512 words by tag bit 0 (``trm_ram_banked``, four
256x256 macros per bank). The word keeps one remaining count, the bytes that
the fabric still owes, and issue writes it with the rest of the word, so no
entry needs a first-update flag. A handback finds the bytes before the held
segment from the length and the low bits of the remote address, in a
register stage of its own.

.. list-table::
   :header-rows: 1

   * - Access
     - Port
     - When
   * - record
     - write
     - once per operation that takes an entry
   * - response, sweep step, write retirement or handback
     - read
     - in the stage before the decision
   * - write-back
     - write
     - a cycle after the decision, only for an entry that stays live

Every access that the tracker offers to the banks is taken in its cycle, and
the wrapper never has to hold one. To keep it so, the tracker follows each
bank's write buffer, which fills when a write meets a read and empties in a
cycle without a read, and it holds the access that would meet a full buffer:

* A read waits while a write goes to its bank and the bank's buffer is full.
* A record waits for a write-back to its bank, and for one cycle when its
  bank's buffer is full. After that cycle, reads of its bank wait for it, so
  a record waits at most three cycles (``CommitHeldAtMostThree_A``).
* A response header that its bank held takes the next slot ahead of the
  sweep and of internal events.

The write-back reaches a read of the same entry in its cycle through the
wrapper's forwarding, and the progress bypass covers the event right behind
the decision as before. An event that waits in the decision stage keeps its
read word in a register, because a write to its bank leaves the macro output
undefined.

Returned tags wait in two lists by tag bit 0 (flops, 512 x 16 each). The
next tag comes from the list of the other bank than the tag before, and
from the same bank only when that list is empty, so records and responses
turn between the banks while both lists hold tags. A destination that holds
most tags of one bank empties that list, and hand-outs then stay in the
other bank.

The get data write buffer holds 32 beats of data in flops (16,384 bits). A
beat's byte strobes are formed from its burst's first and last byte as it
leaves the buffer, and a poisoned beat, marked by one bit per beat, leaves
with none.

The failed-node map keeps one bit for every node number in both
configurations, 2,048 words of 32 bits in one 2048x39 macro. The reduced
configuration therefore holds the same macro as the full one, where its map
of 1,024 nodes was 1,024 flops.

After reset the map is cleared one word per cycle. The tracker is not idle
while the clear runs, so its enable stays high and the clear ends 2,048
cycles after reset. Map updates wait for its end, and a lookup meanwhile
answers live without reading the macro, which leaves every cycle to the
clear. ``trk_idle_after_reset_small`` and ``trk_idle_after_reset_full`` drop
the enable after one idle cycle for 3,000 cycles after reset and then read
``FAIL_MAP``, which is answered in 8 cycles.

The tracker takes a local write's response in the cycle it arrives, whatever
the completion output does. A burst is written only once a retire entry is
set aside for it, and the retire queue holds one entry for each of the 128
grants the tracker can hold (tag, bytes and a 2-bit outcome, 3,456 bits in
flops). At intake the response's retire entry is queued and its grant goes
to a release queue of the same depth (896 bits), so neither queue can be
full. Retire entries reach the entries through the response pipeline and wait
there while completions are held, which holds the next bursts but never a
write response. ``trk_cpl_stall_small`` and ``trk_cpl_stall_full`` stop the
completion output for 800 cycles at a time and check that every write
response is taken in its first enabled cycle, up to 53 and 60 of them within
one stall.

The unit tests count the cycles that a record or a response header waits for
its bank. ``trk_bank_skew_full`` answers odd tags late, as a slow destination
would, and checks that a tag goes to the bank of the tag before only while no
tag of the other bank is free.

.. list-table::
   :header-rows: 1

   * - Test
     - Tags handed out
     - In the bank of the tag before
     - Records held
     - Headers held
     - Longest wait, record and header
   * - ``trk_random_full``
     - 3,004
     - 753
     - 705
     - 483
     - 3 and 3 cycles
   * - ``trk_bank_skew_full``
     - 4,004
     - 2,051
     - 2,019
     - 3,031
     - 3 and 3 cycles

At the top level, ``inline_put_rate`` measures 0.502 operations per cycle
against 0.48, every round of the ``fence_latency`` tests measures 6 cycles,
and ``e2e_get_fill`` fills the local writes in every cycle.

Per-queue state
~~~~~~~~~~~~~~~

The per-queue state of the front end and the ordering unit that is read for
one queue at a time stays in flops, because moving it to SRAM costs at least
one macro that the budget above does not hold.

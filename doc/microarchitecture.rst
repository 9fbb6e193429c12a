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
     - Ring commands that are not counter commands or posts, per queue in
       ring order, each with its queue's replay epoch, and queue-level events.
       A command may appear more than once when its queue is rewound. A
       status other than ``ST_OK`` means complete at once as failed.
       ``event_type`` other than ``EV_COMPLETION`` is a queue-level event.
   * - ``rel``
     - front end, ordering unit
     - ``trm_op_t``
     - Released triggered commands (``released`` set). The ordering unit takes
       one only when a parking slot is free, so a waiting release never holds
       up ring commands.
   * - ``report``
     - ordering unit, front end
     - ``trm_ord_report_t``
     - One per ring command that the decision stage did not drop, in the
       cycle after its decision: whether it was taken, and whether the later
       commands of its queue are stale (rewind). Also one for each queue
       disabled event. No ready. The front end registers it, and the resumes,
       before it applies them.
   * - ``resume``
     - ordering unit, front end
     - three queue numbers, each with a valid
     - Queues that may go on: a ring command left its parking slot by release
       or completion, or a blocked queue's count reached zero. No ready.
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
     - Operation with its tag, destination slot and whether the slot counts
       it.
   * - ``work``
     - tracker, initiator
     - ``trm_work_t``
     - Operation to build into packets. Operations to failed destinations
       never appear here. The last segment of a put-with-signal is held by
       the tracker and handed back on this stream once every earlier segment
       is acknowledged, as a one-segment put-with-signal with bit 0 of the
       command's reserved flags set.
   * - ``cpl`` (tracker)
     - tracker, ordering unit
     - ``trm_cpl_t``
     - One per issued operation, when it completes.
   * - ``ctr_cpl``, ``evt_cpl``
     - ordering unit, counter and event units
     - ``trm_cpl_t``
     - The merged completions in retirement order. Only completions with the
       counter enable bit go to the counter unit. Only failures, completions
       that ask for an event and queue-level events go to the event unit.
   * - ``ctr_cmd``
     - front end, counter unit
     - ``trm_ctr_cmd_t``
     - Counter add, counter set and triggered posts. A post is accepted only
       when a trigger slot is free and its counter has no walk or release run
       in progress.
   * - ``post_done``
     - counter unit, front end
     - queue number
     - One per post, once it is stored in a list, or, for a post released at
       once, when the front end takes its release.
   * - ``release``
     - counter unit, front end
     - ``trm_release_t``
     - A released triggered command, issued ahead of queued commands.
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
     - Payload beats of puts that passed their checks, in packet order.
       Payload of a failed request is discarded.
   * - ``areq``, ``arsp``
     - target memory engine, atomic unit
     - ``trm_areq_t``, ``trm_arsp_t``
     - Atomics and signals in arrival order, results by slot.
   * - lock request, grant, release
     - target memory engine or tracker, atomic unit
     - ``trm_lock_req_t``, lock number
     - A lock covers one 256-byte block. Grants return in request order with
       a lock number, and the writer releases the lock by number after its
       write responses. Up to 32 locks per writer.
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
       tracker's tag is its entry number and lock number, and it keeps the
       entry's generation per lock, so a late write response never touches a
       reused entry.

Ordering rules inside the block
-------------------------------

The protocol model of the fence, quiet and failure rules fixed two internal
rules. A fence or quiet may leave the front end only when no post of its queue
is unanswered and no released operation of its queue is still between the
counter unit and the ordering unit, so the counter unit answers a post that it
releases at once only when the front end accepts the release. The atomic
unit's interlock grant waits until no operation, write-through or fill of a
covered line is outstanding, and invalidates a line whose fill was in flight
once the fill returns.

Blocked-queue replay
--------------------

A ring command takes effect in exactly one place, the decision stage of the
ordering unit. The front end keeps every command in its buffer until that
stage reports it taken, and only then frees the slot. A counter command or a
post takes effect as it leaves the front end, so it leaves only when every
earlier command of its queue has been reported taken. It then frees its slot
at once.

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
   * - Queue disabled event with operations in flight
     - records a wait for the whole count
     - not taken, rewind
     - the whole count reaches zero, and the front end sends the event again

A parked operation, ring command or release, is counted in its entry and in
its queue when it parks, as an issued one is. It waits on its own count, the
entry's count at the decision, which is lowered by each retirement of that
entry and never includes itself, so the entry's count need not reach zero for
it to leave. A later fence of the queue sets the entry's fenced bit because
the count is not zero, and every later operation to that node waits for the
parked one to complete.

A blocked queue waits for its entry's count (a put or atomic behind a fence)
or its whole count (a quiet, a fence on an overflowed table, or the disabled
event). The ordering unit keeps one such wait per queue in flops: a flag, the
kind, the entry and an 11-bit count. The count is armed with the count that
the decision saw, which already leaves out the retirement in completion stage
1 of that cycle. From the next cycle it is lowered in stage 1 by each
retirement of the entry (entry kind) or of the queue (whole kind), and raised
by a released operation counted while the queue waits for its whole count.
An operation only waits on a busy entry, so the count is never armed at zero.
At zero the unit reports the queue on ``resume``. The resume is registered, so
it always arrives after the report of the block. A new block of the queue
replaces its wait: this happens only for the disabled event of a queue that
was blocked before its commands were cancelled, and the event's wait for the
whole count covers the old one. A stale resume that arrives after such a
replacement makes the front end send the event again, and it blocks again.

A released ring command lets its queue go on only once the tracker has taken
it from the release register, and the release register waits behind an
earlier command of the same queue in the issue register. Later commands of
the queue therefore reach the tracker after it, and every queue issues in
ring order.

Parking slots are split. The lowest 12 of the 16 (three of four in the reduced
configuration) are for ring commands, and the other four (one) are kept for
released operations. A released operation enters the decision stage only with
a slot reserved, a kept one if any is free and otherwise the highest free
ring slot while two are free (a ring command may take the lowest in the same
cycle), so it is never dropped and waits at its input only while nearly all
slots are in use. A
release that must wait for a fence parks in its slot without stopping its
queue, and one that need not wait gives its slot back at once.

A queue that waits, parked or blocked, fetches no more commands while it
holds four or more. It keeps those it already holds. Other queues go on at one
command per cycle.

Neither ``report`` nor ``resume`` has a ready, so the front end must be awake
whenever one can arrive. It is not idle while it holds a command that the
ordering unit has not taken, while a queue is parked or blocked, and while a
queue's disabled event has not been reported, and the ordering unit is not
idle while a report or resume is pending or a queue is blocked.

A queue being disabled is read again while it waits in a parking slot, so
that its untaken commands complete as cancelled. A blocked queue being
disabled waits for its resume first, because its head would only block again.
A cancelled quiet waits for its queue's whole count as a quiet does. Its disabled event goes through the decision
stage, which blocks the queue until its whole count is zero, and the front
end then sends the event again. The front end sets the queue's state to
disabled only when the event is reported taken. The
ordering unit never cancels a parked operation. Every one leaves its slot for
the tracker when its wait ends, also after its queue was disabled, so a
read-ahead put is never cancelled in the ordering unit.

Fence release path
------------------

A parked operation whose fence clears is released by the ordering unit in the
cycle after the completion that clears it. The fenced bit of its entry is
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
An initiator with nothing in flight takes an inline put or an atomic straight
into its output register, so the header leaves six cycles after the
acknowledgement. The tracker records the operation one cycle before the header
is built, not in the same cycle, because the failed-node check needs that
cycle.

Power and idle
--------------

Every unit has ``clk_i`` (its gated clock), ``clk_en_i`` (the registered
enable that gates it), ``idle_o`` and ``err_o``. Every ready and valid output of
a unit is qualified by ``clk_en_i``. A unit raises ``idle_o`` only when none of
its outputs is valid, nothing is buffered or outstanding and no timer runs.
``err_o`` is valid for one cycle per error, and the control unit captures the
first one.

Free tags and free response slots are the exception. The tracker and the
target memory engine offer them while idle, and a gated unit's offer drops
with its enable. An operation arriving at the ordering unit wakes the tracker,
and a request arriving at the target front end wakes the target memory engine,
so the offer returns in the cycle after the consumer needs it.

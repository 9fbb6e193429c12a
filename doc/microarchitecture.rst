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
     - One entry per fetched command that is not a counter command or a post,
       per queue in ring order, and one per released triggered command
       (``released`` set). A status other than ``ST_OK`` means complete at
       once as failed. ``event_type`` other than ``EV_COMPLETION`` is a
       queue-level event.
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
block number's 8-bit groups. A writer is held, and gets no lock either, while
its bucket holds 254 tickets or more, so that a ticket from each writer in the
same cycle cannot overflow the count.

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

Ordering rules inside the block
-------------------------------

The protocol model of the fence, quiet and failure rules fixed two internal
rules. A fence or quiet may leave the front end only when no post of its queue
is unanswered and no released operation of its queue is still between the
counter unit and the ordering unit, so the counter unit answers a post that it
releases at once only when the front end accepts the release. The atomic
unit's interlock grant waits until no operation, write-through or fill of a
covered line is outstanding, and invalidates a line whose fill was in flight
once the fill returns. The model of the atomic pipeline fixed four more: a
write ticket is given only to a block with no allocated line, filling lines
included, a fill issues only with its bucket zero, a dropped burst returns
its grant, and a fill waits only for granted locks while a lock waits for a
filling line.

Fence release path
------------------

A parked operation whose fence clears is released by the ordering unit in the
cycle after the completion that clears it. The tracker records it in its issue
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

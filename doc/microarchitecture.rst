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
     - Payload beats of puts that passed their checks, in packet order,
       with the keep and beat count that the header gives. A beat that
       breaks them is sent poisoned, a packet that ends early is padded with
       poisoned beats, and the extra beats of a packet that runs on are
       dropped. Payload of a failed request is discarded.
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

Fence release path
------------------

A parked operation whose fence clears is released by the ordering unit in the
cycle after the completion that clears it. The tracker records it in its issue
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

Test plan
=========

Tahiti-RMA is verified at two levels. Every unit has its own testbench with a
reference model of the unit, listed in ``dv/unit/<unit>/tests.list``, and the
top-level testbench runs four engines joined by a fabric model against the
reference model of the block (``dv/tb/tests.list``). Both run in the simulator
with ``make test``, and every concurrent assertion of the RTL is checked in
every test. Coverage and formal proofs then show what the tests leave out.

Coverage
--------

``make coverage`` builds each testbench configuration once in Verilator with
line and user coverage, runs every test of ``dv/coverage/tests.list`` from
that build, merges the data with ``verilator_coverage`` and checks it. That
list holds every unit and top-level test but not the rate measurements of
``dv/perf``, which repeat traffic the other tests drive and take most of the
run time. A line counts as
covered when a test executed one of the statements on it. A branch is either
arm of an ``if`` or ``?:``, a ``case`` item or an ``else if``, and counts as
covered when a test took it. The figures are summed over every instance of a
module and every configuration. Code inside a generate branch that no test
configuration elaborates is not measured, and a source file of ``rtl/`` that
holds logic but has no data fails the check.

The goal is 90% of the lines and 90% of the branches in each unit and in the
whole of ``rtl/``. The report lists each unit, the block, the exclusions used
and every missed line and branch (``build/coverage/missed.txt``, with the
annotated sources in ``build/coverage/annotated``). Run ``make
coverage-report`` to print the report of the last run again.

Exclusions
~~~~~~~~~~

Every exclusion is listed in ``dv/coverage/exclusions.txt`` with the file, the
line range, the text of the first line and the reason. Only code that no input
sequence can reach may be excluded, never code that the tests happen to miss.
The check fails if the first line of a range no longer holds its text, so a
range that moved with an edit must be checked again.

Cover points
------------

Each feature has cover points, written as cover properties in the RTL or in
the top-level testbench. The top-level points are in ``tb_trm_cover`` (bound
into ``trm_rma``) and ``tb_trm_event_cover`` (bound into ``trm_event``).
``make coverage`` reports each point below as hit or missed, and a missed or
missing point fails the check.

==============================  ===================================================
Feature                         Cover points
==============================  ===================================================
Puts                            ``tb_trm_cover.PutOp_C``, ``tb_trm_cover.PutInlineOp_C``,
                                ``tb_trm_cover.LongPut_C``, ``tb_trm_cover.UnalignedPut_C``,
                                ``trm_initiator.DirectPacket_C``
Puts with signal                ``tb_trm_cover.PutSignalOp_C``, ``tb_trm_cover.SignalAddOp_C``,
                                ``tb_trm_cover.AtomicSignalSet_C``,
                                ``tb_trm_cover.AtomicSignalAdd_C``
Gets                            ``tb_trm_cover.GetOp_C``, ``tb_trm_cover.StatusLocalWrite_C``
Atomic operations               ``tb_trm_cover.AtomicOp_C``, ``tb_trm_cover.AtomicAdd_C``,
                                ``tb_trm_cover.AtomicAnd_C``, ``tb_trm_cover.AtomicOr_C``,
                                ``tb_trm_cover.AtomicXor_C``, ``tb_trm_cover.AtomicSwap_C``,
                                ``tb_trm_cover.AtomicCswap_C``, ``tb_trm_cover.AtomicMinS_C``,
                                ``tb_trm_cover.AtomicMaxS_C``, ``tb_trm_cover.AtomicMinU_C``,
                                ``tb_trm_cover.AtomicMaxU_C``, ``tb_trm_cover.AtomicFadd_C``,
                                ``tb_trm_cover.Atomic32_C``, ``tb_trm_cover.Atomic64_C``,
                                ``tb_trm_cover.AtomicFetch_C``, ``tb_trm_cover.AtomicError_C``,
                                ``tb_trm_cover.StatusAtomicHost_C``, ``tb_trm_cover.StatusFetch_C``
Fences and quiets               ``tb_trm_cover.FenceOp_C``, ``tb_trm_cover.QuietOp_C``,
                                ``trm_ordering.CountBesideRetire_C``,
                                ``trm_ordering.ReleaseOnRetire_C``, ``trm_ordering.TableFull_C``,
                                ``trm_ordering_park.ArmOnRetire_C``,
                                ``trm_ordering_park.HeldFull_C``,
                                ``trm_ordering_park.HoldBehindLeavingHead_C``
Counters and triggered posts    ``tb_trm_cover.CounterAdd_C``, ``tb_trm_cover.CounterSet_C``,
                                ``tb_trm_cover.TriggeredPost_C``, ``tb_trm_cover.Release_C``,
                                ``tb_trm_cover.ReleasedOp_C``
Event rings                     ``tb_trm_event_cover.EventWritten_C``,
                                ``tb_trm_event_cover.RingOverflow_C``,
                                ``tb_trm_event_cover.ModerationCount_C``,
                                ``tb_trm_event_cover.ModerationHoldoff_C``,
                                ``tb_trm_cover.Interrupt_C``
Queue control                   ``tb_trm_cover.QueueDisabledEvent_C``,
                                ``tb_trm_cover.QueueErrorEvent_C``,
                                ``tb_trm_cover.StatusCancelled_C``
Command checks                  ``tb_trm_cover.RejectedOp_C``, ``tb_trm_cover.StatusMalformed_C``
Protection                      ``tb_trm_cover.StatusKey_C``, ``tb_trm_cover.StatusBounds_C``,
                                ``tb_trm_cover.StatusRights_C``
Errors and poison               ``tb_trm_cover.StatusPoison_C``,
                                ``tb_trm_cover.StatusTargetWrite_C``,
                                ``tb_trm_cover.StatusTargetRead_C``,
                                ``tb_trm_cover.StatusSourceRead_C``
Destination failure             ``tb_trm_cover.StatusDestFailed_C``
Normal completion               ``tb_trm_cover.StatusOk_C``
Back-pressure                   ``tb_trm_cover.NoResponseSlot_C``,
                                ``tb_trm_cover.RequestChannelStall_C``,
                                ``tb_trm_cover.ResponseChannelStall_C``,
                                ``tb_trm_cover.InterlockStall_C``
==============================  ===================================================

Directed tests of the specification
-----------------------------------

These top-level tests each take one rule of the interface specification and
check it at the ports and registers, with the reference model as the
scoreboard. They sit in ``dv/tb/tests.list`` beside the other top-level tests.

==============================  ===================================================
Test                            Rule checked
==============================  ===================================================
``fetch_error``                 After a command fetch answered with SLVERR or
                                DECERR, the commands ahead issue, the failed one and
                                those after it never take effect, and the queue
                                error event (``FETCH``, ring index at ``CONSUMER``)
                                follows every completion of the queue.
                                ``ERR_STATUS`` names the front end and ``ERR_INFO``
                                the queue.
``atomic_fill_error``           A failed fill fails the oldest atomic waiting for
                                the line with ``ATOMIC_HOST``, and the atomics that
                                arrived during the fill refill the line.
``atomic_write_error``          A failed write-through fails its atomic, the word
                                keeps its old value, and a later atomic fetches it.
``atomic_local_write_error``    A fetched value whose local write fails ends the
                                atomic with ``LOCAL_WRITE``, and its update stays at
                                the target.
``signal_write_error``          A put with signal, stored or added, whose signal
                                write fails lands its data, leaves the signal word
                                alone and fails with ``ATOMIC_HOST``.
``protection_order``            A request that fails several target checks gets the
                                status of the first in the order key, bounds,
                                rights, and a key index beyond the table fails the
                                key check.
``quiet_source_read``           No put after a quiet reads its source before the
                                quiet completes.
``giveback_consumer``           ``CONSUMER`` stops right after a parked put or quiet
                                and at a blocked put or quiet while the queue waits.
``giveback_rewrite``            Slots of an eight-command ring rewritten as soon as
                                ``CONSUMER`` passes them, through waits that park and
                                block, run each command exactly once.
``giveback_full_ring``,         One and twelve queues with full rings wait behind
``giveback_many_full_rings``    fences while three queues stream puts at no less
                                than 90% of their rate alone.
``giveback_disable``            Disabling a waiting queue completes its parked put,
                                cancels its head if the queue kept it, and never
                                runs the commands it gave back.
``giveback_refetch_error``      A slot that faults after the queue read and gave it
                                back fails the refetch, with the queue error event
                                at that index.
``giveback_stale_fetch``        A fetch read still out when its queue starts to wait
                                is dropped, a read error on it is ignored, and the
                                commands are read again after the wait.
``giveback_dest_failure``       A queue that waits behind a fence to a node marked
                                failed goes on once the node's operations complete
                                with ``DEST_FAILED``.
``register_map``                Addresses without a register answer SLVERR with zero
                                data in every window, and configuration writes to an
                                enabled queue are ignored.
``counter_registers``           A ``_LO`` read captures the high half for one
                                ``_HI`` read, and a ``_LO`` write waits for the
                                ``_HI`` write.
``event_queue_control``         Events for a disabled event queue are dropped,
                                enabling restarts the ring, a ``CONTROL`` write with
                                both bits clear drops the pending count, and no
                                interrupt comes while interrupts are off.
``gate_control``                With ``GATE_CONTROL`` at 0 every enable stays high,
                                and an idle engine drops them all once it is 1, also
                                with ``IDLE_LIMIT`` written above 64.
``atomic_invalidate``           An invalidation requested while a fill is out reads
                                pending until that atomic has written through, and a
                                new atomic waits for it.
``counter_command_flags``       Counter commands write no event, even when asked,
                                and use their counter whatever its enable bit.
``error_capture``               ``ERR_STATUS`` keeps the first error until a 1 is
                                written to bit 0, and ``ERR_COUNT`` counts every one.
``reset_values``                Every register with a reset value holds it after a
                                reset that follows traffic.
``trigger_slots_full``          Posts beyond the trigger slots wait with their queue
                                alone, and a counter add from another queue releases
                                the stored ones.
``ring_two_slots``              A ring of two commands wraps correctly, and a
                                doorbell uses only bits 15:0 of its write.
``queue_enable_draining``       Setting the enable bit of a draining queue, and a
                                doorbell to it, are ignored.
==============================  ===================================================

Formal proofs
-------------

``make formal`` runs every SymbiYosys job in ``formal/<unit>/`` and fails on
any result but a pass, including a time-out or an undecided proof. Each proved
property is written in the RTL as a one-expression concurrent assertion
(``TRM_PROVE`` in ``trm_assert.svh``), so the same check runs in every test in
the simulator. A harness in ``formal/`` holds the unit in reset for the first
cycle and constrains its inputs. A unit's own assertions on its inputs become
assumptions of its proof (``chformal -assert2assume`` in the job), and they
stay assertions in simulation, where the neighbouring units drive them.

==================================  ==================================================  ======================
Proof                               Properties                                          Size and depth
==================================  ==================================================  ======================
``trm_fifo`` (FIFOs, skid buffer)   Words leave in order, none lost, changed or         Unbounded, flop FIFO
                                    duplicated. The output is valid whenever a word is  of 3 and 4, RAM FIFO
                                    held, and the input is ready whenever there is      of 4
                                    room.
``trm_tracker_tags``                A tag is handed out only while the free list holds  Unbounded with 4 tags,
                                    it, and the tags held equal those queued and on     16 cycles with 8 tags
                                    offer. An offer follows within one cycle, and a
                                    tag held by the free list is handed out within
                                    Tags cycles in which the ordering unit is ready
                                    (``HandOutWithinBound_A``).
``trm_counter_release``             A trigger slot is allocated only when free, and     Unbounded with 4
                                    the slots in use and queued add up. A queued        slots, 14 cycles with
                                    release is read while the output is empty, and it   8 slots
                                    leaves within Slots cycles in which the front end
                                    is ready (``ReleaseWithinBound_A``).
``trm_target_memory_slots``         A response slot is never handed out twice, and the  Unbounded with 4 slots
                                    slots out, free and not yet handed out add up. A
                                    free slot is taken within Slots + 1 cycles in
                                    which the target front end is ready
                                    (``SlotOfferWithinBound_A``).
``trm_atomic_lock_writer``          A lock is granted only while requested and not yet  14 cycles, 32 locks
                                    granted, the requests waiting match the order       and 2 cache lines
                                    ring, and the locks granted equal the grants taken
                                    and not released plus the grant on offer. The
                                    lines a grant invalidates are idle. The oldest
                                    request is granted at most one cycle after its
                                    lines are idle and a lock or ticket, a grant
                                    number and the grant output are free for it
                                    (``GrantWithinBound_A``).
``trm_ordering_fence``              Nothing is issued to a node while an operation of   9 cycles, 2 queues,
                                    its queue to that node from before a later fence    3 nodes, puts and
                                    is unacknowledged, and only commands reported       fences only
                                    taken and releases taken are issued
                                    (``NothingPassesFence_A``).
``trm_ordering_retire``             Every taken operation is issued once, with its own  9 cycles, 2 queues,
                                    queue, node and opcode, and every completion        3 nodes
                                    leaves once, after the tracker's completion or at
                                    once for a command that is not issued
                                    (``RetireOnlyIssued_A``). A quiet completes after
                                    every earlier issued operation of its queue
                                    (``CountMatchesIssued_A``).
``trm_ordering_progress``           An offered command is taken within 1 cycle, an      14 cycles, 2 queues,
                                    operation with no earlier operation of its queue    3 nodes
                                    to its node in flight is issued within 3, and a
                                    quiet whose queue has drained completes within 4
                                    (``OfferTaken_A``, ``IssueAfterEarlier_A``,
                                    ``QuietAfterDrain_A``).
``trm_ordering_quiet_order``        A quiet completes after every earlier command of    9 cycles
                                    its queue that failed at once.
``trm_ordering_overflow``           The fence order as in ``trm_ordering_fence``, on    11 cycles, 1 queue,
                                    one queue with five nodes and the tracker always    5 nodes
                                    ready, so that the destination table overflows.
==================================  ==================================================  ======================

The target memory proof cuts the response engine's slot release and assumes
that it frees only a slot that is out. That check, the check that the tracker
returns only tags that are out, and the check that a writer releases only a
granted lock run in every test in the simulator.

The progress bounds of the tracker, counter, target memory and interlock
count only cycles in which the unit's neighbour is ready, so the same
assertions hold in every simulation and need no fairness assumption in the
proofs. Each bound is the one proved, not a measured wait. The tag, release
and grant bounds fail when lowered by one.

A proof named in an ``expected-fail`` line of the known issues is reported as
XFAIL when it ends in a counterexample. If it passes, it is reported as a pass
with a note, so that you can drop the line, and a time-out or an error still
fails the run. You can run one proof with ``make formal PROOFS=<name>``, where the
name is the job's file name and task (``trm_ordering_fence``).

The ordering unit is proved at its ports in the reduced configuration, with
queues 0 and 1 and three destination nodes, so that its split into smaller
modules does not change the harness. The harness plays the front end, the
counter unit's release output and the tracker. Each command carries an
identifier in its ring index, and the harness follows it from its offer to its
completion. It learns the decision of each ring command from the report,
drops the commands that the unit drops as stale, and orders a release taken
in cycle t after the ring command reported in cycle t + 1. An operation counts
as acknowledged once the unit accepts its tracker completion. The front end
offers a queue only while it has no rewind outstanding and sends no queue
disabled event. The unit's own shadow counts for the simulation assertions
named above are left out of the proofs, because the proof reader takes no
increment of an array element, so the harness checks the same rules on its
own reference.

The progress task keeps the tracker's issue input, tag supply, read-ahead
notice input and both completion outputs ready. The front end, the release
output and the tracker's completions each offer a new item at most every
other cycle, so that none can hold the decision stage or the completion merge
for ever. Each of its three bounds fails when lowered by one.


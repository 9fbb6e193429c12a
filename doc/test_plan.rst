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
                                ``tb_trm_cover.StatusTargetRead_C``
Destination failure             ``tb_trm_cover.StatusDestFailed_C``
Normal completion               ``tb_trm_cover.StatusOk_C``
Back-pressure                   ``tb_trm_cover.NoResponseSlot_C``,
                                ``tb_trm_cover.RequestChannelStall_C``,
                                ``tb_trm_cover.ResponseChannelStall_C``,
                                ``tb_trm_cover.InterlockStall_C``
==============================  ===================================================

The completion status ``SOURCE_READ`` has no cover point. The specification
reserves it for the initiator and completes an operation whose source read
fails with ``POISON``, which ``StatusPoison_C`` covers, so no completion can
carry it. The property ``StatusSourceRead_C`` is still bound in
``tb_trm_cover``, and the report lists it among the points outside the plan.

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
                                    offer. An offer follows within one cycle.
``trm_counter_release``             A trigger slot is allocated only when free, and     Unbounded with 4
                                    the slots in use and queued add up. A queued        slots, 14 cycles with
                                    release is read while the output is empty.          8 slots
``trm_target_memory_slots``         A response slot is never handed out twice, and the  Unbounded with 4 slots
                                    slots out, free and not yet handed out add up.
``trm_atomic_lock_writer``          A lock is granted only while requested and not yet  14 cycles, 32 locks
                                    granted, the requests waiting match the order       and 2 cache lines
                                    ring, and the locks granted equal the grants taken
                                    and not released plus the grant on offer. The
                                    lines a grant invalidates are idle.
==================================  ==================================================  ======================

The target memory proof cuts the response engine's slot release and assumes
that it frees only a slot that is out. That check, the check that the tracker
returns only tags that are out, and the check that a writer releases only a
granted lock run in every test in the simulator. The ordering unit has no
proof yet, so the fence order and the retirement of counted operations are
checked by its tests and assertions only.

Known issues
============

Each line gives a feature not yet built, a target not yet met or a test that
fails, with the reason. A test named in an ``expected-fail`` line still runs in
``make test`` and is reported as an expected failure.

Features not complete
---------------------

* A triggered post that walks its counter's list takes two cycles per node
  passed, where the plan allows one RAM access per node. The counter unit
  registers its RAM outputs to meet the clock, so each step of the walk is a
  read and a compare in separate cycles.
* A post to a counter whose walk or release run is in progress waits at the
  counter unit's input and holds every counter command and post behind it.
  Once the buffer in front of the counter unit is full, the next counter
  command or post waits at the ordering unit's decision stage input, and the
  ring commands of every queue wait behind it for as long as the walk lasts
  (two cycles per node passed). Releases and answers pass it. One queue that
  keeps posting thresholds in the middle of a long list can repeat this
  without end, so counter adds and sets of other queues do wait behind its
  posts, against the plan. A post whose counter is busy would have to wait
  apart from the stream, or be refused so that only its queue waits.
* The ordering unit keeps at most seven posts open, from their entry into the
  decision stage to their answer. An eighth post waits at the decision stage's
  input, and the ring commands of every queue behind it wait with it, until
  an answer is stored or a release at once is decided. Answers go ahead of
  it, so the wait lasts the counter unit's latency, or a walk, or until a
  parking slot can be reserved for a release at once. Releases of a queue
  whose fence waits for an overflowed table to drain can hold every release
  slot, and then seven releases at once of another queue stay in the answer
  buffer and the eighth post of any queue stops every queue until that drain
  ends. A full answer buffer would have to be a wait of the posting queue
  alone, and releases that wait for a drain would have to leave one slot
  free.
* A queue disable does not sweep the trigger slots. A post of the queue
  stored in a counter's list stays there and keeps its slot, and once
  released it completes after the disabled event and counts in the queue
  when it is enabled again, possibly under a new owner. Each such teardown
  keeps a slot until the counter reaches the threshold. The answer stream
  carries a cancelled flag for the sweep, which is not built. A sweep alone
  would also miss a release that has left the counter unit but waits at the
  front end's release output when the queue is disabled, so the disabled
  event must also wait for the queue's releases in flight, or the decision
  stage must complete releases of a draining queue with ``CANCELLED``.
* A released put or atomic that waits behind a fence of its own queue on an
  overflowed table holds its parking slot until the operations before the
  fence have completed. A stream of such releases can take every kept slot
  and every queue-head slot that a release may use, and releases of every
  queue then wait at the front end's release output until that fence's
  queue drains. Releases at once of other queues wait in the answer buffer
  meanwhile, and once the open posts reach their limit, a post of any queue
  stops the decision stage's input, and every queue's ring commands with it.
* A quiet or a fence on an overflowed table that finds no free queue-head
  parking slot blocks its queue, and completes only once its queue is read
  again after the drain, about one host read later. The bound of 4 cycles
  holds only for one that parks. A whole-queue wait that arrives while the
  old count of its queue is still not zero (a cancelled quiet read during a
  disable) also blocks, and is decided again after the drain.
* After a fence on an overflowed table completes, an entry counting a
  release that waited behind it keeps its fenced bit while that release is
  outstanding, so a later put or atomic of the queue to the same node waits
  for the release although no fence lies between them.
* The second outstanding count adds 11 bits to each of the ordering unit's
  three count arrays, which takes them from 26 to 32 register-file macros in
  the full configuration, against the macro budget of the power rule. Both
  totals of the issued array and of one retired copy could be held in flops
  instead (5,632 bits each), which would keep the arrays at 26 macros. This
  was not done.
* A fence on an overflowed table stops its queue's ring while it waits, so
  the first put after it is decided only after the fence completes, its
  queue is resumed and the front end offers it again. Its header leaves
  about 12 cycles after the last earlier acknowledgement when the queue kept
  that put as its head, and about one host read later when it did not,
  against the 6 cycles of ``fence_latency``, which uses a table with room.
  These figures are estimated from the pipeline, not measured.
* A queue event may use a drained-wait flag only when an event set it. No
  unit or top-level test reaches the case in which a disable gives back a
  blocked quiet that is never read again before the disabled event.
* A post released at once can take effect before an earlier post of the same
  counter and threshold whose list release still waits at the front end's
  release output, so a fence after the later post can order a put behind it
  but not behind the earlier one. Posting order of equal thresholds holds
  only where releases leave the counter unit.
* A register write to a queue's ``CONTROL`` waits while a give-back or a
  rewind report is pending in the front end, so that a disable never meets
  another give-back. Rewinds in nearly every cycle could hold such a write
  for as long as they last.
* While fewer than four command slots are free, the front end gives kept
  heads back, so under sustained load a waiting queue keeps no head for long
  and reads its blocked command again after its wait, about one host read
  later. Kept heads save that read only while the buffer has slots to spare.
* Reads in flight of a queue that starts to wait are marked stale but still
  count in the front end's limit of 64 fetch reads until they land. When 16
  queues with four reads each start to wait together, no other queue can
  start a fetch read for one host read latency (about 400 cycles with slow
  host memory), and streaming queues run dry after the commands they hold.
  Not measured.
* A queue in the error state that refetches after a wait may read up to 16
  commands past the failed one before its refetch count runs out, because
  the fetch is not bounded by the failed index. Those reads are dropped when
  they land.
* A release from a counter's list waits at the front end's release output,
  and a release at once in the ordering unit's answer buffer, when no kept
  parking slot is free and fewer than two queue-head slots are. A fence or
  quiet behind the post of a release at once waits with it.
* The ordering unit's properties that nothing passes a fence to a fenced
  destination and that every counted operation retires exactly once are
  proved at its ports to 9 cycles only, and its progress bounds to 14, with
  two queues and three nodes, so the destination table never overflows in
  them. Only a proof on one queue with five nodes reaches the overflow
  (``trm_ordering_overflow``, 11 cycles). The fence proof sends only puts,
  inline puts and fences.
  The proofs leave out the queue disabled event, counter commands, posts and
  their answers, and puts with signal, and hold the clock enable high.
* While an atomic cache line is marked for invalidation, the atomics that
  wait for it hold entries of the atomic unit's wait storage (16, or 8 in
  the reduced configuration). A stream of atomics to the marked line fills
  the storage, and every later atomic, to any line, then waits at the unit's
  input until the line is invalidated, about one host write latency. In
  ``trm_atomic_pipe_invalidate_stream_small`` an atomic to an uncached line
  waits more than 100 cycles at the input for this reason.
* Each write of ``INVALIDATE`` marks the lines whose fill is in flight, and
  a marked line's fill data is never used. Software that writes the
  register again before every refill of a line has returned keeps the
  atomics waiting for that line from ever issuing.

Test weaknesses
---------------

* The ordering unit testbench orders a quiet or queue event that blocked at
  its first block when it checks the quiet's completion, which is right for
  one that switched counts there. For one that blocked for post answers or
  behind an earlier wait, the design waits for more than the check asks.
* The bound of 4 cycles for a parked quiet or fence, and the rate of
  another queue's releases beside a fence on an overflowed table, are
  checked exactly only in the ordering unit testbench (``ord_quiet_stream_*``,
  ``ord_quiet_pairs_small``, ``ord_fence_stream_*``). At the top level,
  ``quiet_release_stream_bound`` and ``fence_overflow_release_stream_bound``
  see the completion only as an event write, and allow 64 cycles more for
  the event path.
* The front end's unit test checks the first-come order of the kept-head
  allowance only in the full configuration, because the reduced one has 16
  queues and an allowance of 16, so every waiting queue may keep its head.
  The allowance count and its bound are otherwise checked by assertions in
  the front end.
* The ordering unit's testbench accepts a post that fails with
  ``NO_TRIGGER_SLOT`` when, at its report, at most five fewer slots than all
  were held by posts it had sent, because the slots freed between the
  decision and the report are not tracked exactly. No test reads
  ``TRIGGER_FREE`` yet to predict a failure exactly. It checks that a fence or
  quiet acted at least three cycles after the answers of the earlier posts of
  its queue were driven, which is looser than the unit needs by one cycle for
  a stored answer and by three for a release at once.
* No directed test delivers the last answer of a queue in the cycle of its
  fence's decision. A cover point (``ReadyInBlockCycle_C``) marks the case,
  and whether the random ordering tests reach it was not measured.
* No assertion checks that a release at once joins the outstanding count
  that its post joined. The microarchitecture notes argue that no count
  switch of its queue can fall between the two.
* ``trigger_thresholds`` checks that equal thresholds are released in posting
  order by the order in which their inline puts leave the engine, although
  the specification leaves the departure order of one queue's packets free.
  Release order has no other effect at the ports.
* ``release_run_counter_path_full`` sees the counter command path only from
  the ports. It checks that the run's releases were sent before the other
  two queues' commands had all been taken, with ``CONSUMER`` polled every 10
  cycles, not that the path was full in any given cycle. The depth of the
  release buffers is not visible at the ports, so the test relies on 40
  posts being more than they hold. A second release of a post is found by
  its request count, which works because every post is an inline put of one
  packet.
* ``switched_fence_release_order`` runs one timing from one seed: A
  completes about 2,300 cycles after the fence was taken and B about 4,000
  cycles after A. The model's fence check covers the released post only
  because the test marks it as released behind the fence, once it has seen
  A complete after the fence was taken. The check was seen to fail only with
  the fence left out of the test, where the post landed about 3,700 cycles
  before B, not on a design that lets a released post pass B.
* The mixed random test checks fence order only between operations with
  writes of their own. Atomics on a shared word and triggered operations are
  left out, because the landing of one of them cannot be told apart or its
  release point is not seen.
* When the mixed random test disables a queue, it stops checking the remote
  bytes of every open put of that queue, because which commands were fetched
  is known only from the consumer index after the drain. It still checks that
  no command at or after that index completes.
* Mutant M24 is waived, not proved. Its effect is masked inside the get path
  for every get that keeps to the 4 KB rule of both addresses, and the target
  front end refuses every other get, so no test can reach it.
* The formal proofs cover the FIFOs, the tracker's free list, the counter's
  trigger slots, the target memory engine's response slots, the grants of one
  interlock writer, the write ticket counts and the ordering unit at its ports
  (``make formal``). The 8-tag, 8-slot and interlock writer proofs are bounded
  (16, 14 and 14 cycles), because the unbounded engine did not converge on
  them within ten minutes. The counter's 4-slot proof is unbounded by
  k-induction on invariants of its own, but the same induction on 8 slots did
  not finish within ten minutes. Every ordering unit proof is bounded,
  because each cycle past its depth roughly doubles its time.
* The target memory proof takes the response engine's slot release as given,
  constrained only by the check that a freed slot is out, so a response that
  is never sent and holds its slot is not found by it. It also leaves out the
  put path's segment and grant checks, because its harness drives host write
  responses and interlock grants freely. Those checks run in simulation only.
* The fence model still sends posts and counter commands from the front end,
  under the earlier rules, so the replay of posts and counter commands
  decided in the ordering unit is not model-checked. The post and count model checks
  the new post path without the front end, give-back or epochs, and neither
  model has queue error or disabled events, counter sets, the trigger slot
  sweep of a disable, or more than one counter.

* ``full_threshold_cross`` cannot check that equal thresholds are released in
  posting order, because release order has no effect at the ports. It checks
  which posts an add releases, and prints how many neighbouring posts of equal
  threshold left in posting order without judging it.
* ``full_fence_table_full`` and ``full_fence_17th_dest`` reach 16 and 17
  destinations through phantom nodes of the fabric model, which acknowledge
  puts without a key check or a memory write. Only puts go to them, so the
  fences at full size are not tested with atomics.
* ``full_dest_fail_1024`` holds the failing node's host, so no operation to it
  is acknowledged before the failure. An acknowledgement that races the
  failure notice at full size is left to ``dest_failure_many_full``.
* In ``reset_node_1`` to ``reset_node_4`` the AXI4-Lite write data can follow
  the address by up to two cycles, because the software model draws that
  delay. The response, read data and write response inputs get no transfer in
  the first cycle after reset, because nothing is outstanding then.

* ``invalidate_under_fetch_add`` takes W and F of the invalidation bound at
  the AXI port, not at the atomic unit's own ports, and counts no held
  cycles, because neither is visible at the top level. Every host and fabric
  ready is held high to keep held cycles few, but the host port's own
  latency and any held cycle inside the engine make the test's bound tighter
  than the specification's, so a failure must be confirmed in the atomic
  unit's testbench. The whole-queue wait bounds at the top level likewise
  add an allowance of 64 cycles for the event path that the specification
  does not give.
* The overflow tests of the wait rules (``fence_overflow_release_stream_bound``
  and ``fence_overflow_other_releases``) run in the reduced configuration with
  five engines, because the four-engine testbench has no 17 destinations to
  overflow a full-size table.

Targets missed
--------------

* The fence latency is exactly 6 cycles (``fence_latency``), with no margin.
  It holds only while the request channel is free, as the measurement
  definition says. A post-fence packet that finds another operation's packet
  in progress on the request channel waits for that packet's last beat.
* The front end, synthesized alone (``make synth-trm_frontend`` at 3bcb2c6),
  meets 2.5 ns by 58.0 ps, short of the 200 ps kept as margin for layout.
  Its 172 endpoints under 200 ps end in the fetch index register of stage 1
  (``u_fetch.f1_index_q``), from the queue of stage 2 (``u_fetch.f2_queue_q``).
* The ordering unit, synthesized alone (``make synth-trm_ordering`` at
  d131218), meets 2.5 ns by 158.9 ps, short of the 200 ps kept as margin
  for layout. Its 53 endpoints under 200 ps run from the completion stage's
  queue register (``u_counts.c1_queue_q``) through both outstanding counts
  and the whole-queue wait rules into the parking slots' counts
  (``u_park.count_q``). The arming count of a parked wait could be taken a
  cycle later to shorten them. The path from the tracker's completion input
  to the release register, which cannot be registered without a cycle of the
  fence latency, is not among them.
* The block (``make synth-trm_rma``) meets 2.5 ns by 21.5 ps, with 2,279
  endpoints under 200 ps: 1,690 in the front end, 526 in the ordering unit,
  62 on the atomic unit's ticket counts (125.8 ps in the block against
  292.7 ps alone, from the interlock writers' head registers) and 1 in the
  tracker.
* A response header can wait for its entry bank, up to three cycles in the
  unit tests, while a write-back goes to a bank whose write buffer is full
  or a record has waited for its bank. An acknowledgement that meets such a
  conflict reaches the ordering unit later, so the fence latency of 6 cycles
  holds only when the last pre-fence acknowledgement meets none. The
  ``fence_latency`` tests measure 6 cycles, and no test places a conflict on
  that acknowledgement.
* The organization of the arrays in the microarchitecture notes (section
  Arrays) comes to 57 macros, above the 51 that the power rule allows with a
  full-load logic power of 130 mW. It meets the rule from 142.6 mW, which the
  full-load run with four data channels busy in 90% of its cycles has not yet
  measured. The four further reductions listed there reach 51 at a cost in
  rate margin. Only the host memory port has been moved to that organization
  (66 macros to 8) and the tracker (98 to 9), so the design holds 360
  macros.
* Idle power is 43.8% of full-load power against the limit of 5% (``make
  power``, described in the power notes), after two attempts. Almost all of
  the idle power is the leakage of the 515 SRAM macros, which the platform
  gives as one placeholder value per macro. The standard cells alone fall to
  0.40% of their full-load power when idle. The best figure, 17.4% with 229
  macros, came from a trial that banked two-port arrays in one-port macros.
  It was not taken into the design, because it grew the block by 83% and
  broke 2.5 ns, and the power notes explain why no arrangement of these
  macros reaches 5%. The figures of the design predate the full-load run
  that loads the target side.
* The full-size corner tests and ``mixed_random_full`` add to ``make test``
  and ``make coverage``, which were not rerun whole after they were added.
  On a machine loaded by other work (load average 40 to 60 on 8 cores) each
  full-size test took 167 s to 283 s of wall time, and ``mixed_random_full``
  took 776 s against its limit of 900 s. Each spends about 40,000 cycles
  clearing the region tables in its bring-up.
* ``make ci`` took 2,861 s (47.7 minutes) on 8 cores with no other work, run
  whole by ``.ci/run`` in a fresh clone, above the half hour aimed at: lint
  21 s, test 1,054 s, elaboration 5 s, coverage 1,555 s, formal 185 s and
  mutants 41 s. The shared compiles, the slowest-first order and the
  k-induction proof saved time, but the new top-level tests, several of them
  in the full configuration, added more. The test step is held by
  ``replay_fenced_rate`` (643 s) and ``mixed_random_full`` (571 s), and the
  coverage step by its 9,005 s of CPU time.
* The invariants of the counter's proof read the pointers and words of the
  release unit's FIFOs by hierarchical names, including the flop array of
  the RAM wrapper, so a change inside ``trm_fifo``, ``trm_fifo_ram`` or
  ``trm_ram_1r1w`` can break the proof's build. They run in simulation only
  in the reduced configuration (64 slots), in the two tests of
  ``formal/tests.list``.

Checks not rerun
----------------

* The counter unit, synthesized alone (``make synth-trm_counter`` at d131218),
  meets 2.5 ns by 522.9 ps. The unit synthesis figures of the other units
  were not taken again on the merged design.

* The block was last synthesized whole (``make synth-trm_rma``) at the
  commit named in the synthesis notes, before the last timing changes of
  the tracker, counter unit and host port, each of which was then
  synthesized alone.
* ``make pnr`` was not run as one target and does not pass. The control unit
  passes every layout criterion. The target memory engine and the event unit
  now route without DRC violations and meet setup and hold at both corners,
  but the proof of their synthesized netlists against the sources gave no
  answer within 20 minutes. The tracker still ends detailed routing with
  2,893 violations at the pins of its macros, and the initiator with 3
  (router seed 2). The target front end was not laid out again, and the
  counter unit, host port, atomic unit, ordering unit and front end have no
  complete layout, after two attempts. The layout notes give the figures.
* ``make gate-test`` passes on the netlists of the current sources, and nine
  more top-level tests pass on the reduced block netlist. The other top-level
  tests were not run on a netlist.
* Layout, equivalence and the gate-level tests have not been rerun on the
  units that other changes touch after the commits named in the layout notes.

Failing tests
-------------

.. expected-fail: disable_sweep_posts

* ``disable_sweep_posts`` fails because a disable does not sweep the trigger
  slots. The posts that a disabled queue left in counters' lists are never
  completed, the queue reads disabled without them, and their slots stay in
  use, so a later burst of posts that needs those slots fails with
  ``NO_TRIGGER_SLOT``.

.. expected-fail: giveback_full_ring

* ``giveback_full_ring`` fails in ``make coverage``, where the simulator's
  random sequence differs: three queues streaming beside one queue with a
  full ring that waits behind a fence reach 87.2% of their rate alone, below
  the 90% that the test asks. ``make coverage`` was not run again on the
  current design. The same test now measures 100.8% in ``make test`` and
  92.3% in ``make test-verilator`` (0.1026 puts per cycle beside the waiting
  queue, 0.1111 alone), and both report an unexpected pass. The drop is in
  the reference window, not beside the waiting queue. Under ``make
  test-verilator``, before counter commands moved to the ordering unit, the
  rate beside the waiting queue was 0.0988 puts per cycle against 0.0980 in
  ``make test``, but the rate alone was 0.1109 against 0.0999, which gave
  89.1%. Each window is 150 puts
  of about 1,400 cycles. In every window but that fast one, the second and
  third queues complete their first put 100 to 350 cycles after the first
  queue, so the window's length is set by when they get going, and this
  depends on the random host and fabric latencies of the first puts. The
  waiting queue holds one kept head and one parking slot, and nothing of it
  was found in the streaming queues' way. What the later queues wait on at
  the start of a window was not traced further.

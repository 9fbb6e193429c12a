Known issues
============

Each line gives a feature not yet built, a target not yet met or a test that
fails, with the reason. A test named in an ``expected-fail`` line still runs in
``make test`` and is reported as an expected failure.

Features not complete
---------------------

* The counter unit's walker walks one post at a time, so walks of different
  counters do not interleave. A post that must walk can wait for the walks
  of the other posts that the walker holds, up to seven, each of up to 2,060
  cycles. Appends, prepends, updates and releases of every counter go on
  meanwhile.
* A post whose counter is in a release run, locked by the sweep, or walked
  after an update reached its head waits in the walker and is placed once
  the counter is idle. If a success update reached its threshold meanwhile,
  it is released at once then, after list releases of higher thresholds that
  became due while it waited, so release order by threshold does not hold
  for such a post. Posts taken again use the pipeline ahead of completions
  and counter commands, at most one access each time their counter becomes
  idle. How often this happens under load was not measured.
* The counter unit's sweep takes about 17 cycles for each slot that it
  unlinks, one slot at a time.
* The counter unit holds 184 macros at full size. The counts and list state
  are not merged into one word, and the arrays are not in the largest
  one-port shapes that the plan asks for. Its slot state is held in flops
  beside the two link arrays (1,024 x 13 bits, with 256 x 32 bits of released
  lists and counts per queue), and so are the queues of due counters and free
  slots (1,024 x 11 and 1,024 x 10 bits). With those two queues in flops the
  unit synthesized alone has 75,141 registers, a cell area of 59,105 µm²
  besides 50,635 µm² of macros, and meets 2.5 ns by 139.7 ps. Its power was
  not estimated again. The flops that replace the 16 macros also leak, so the
  saving is smaller than the macros' own leakage.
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
* A handed-back release keeps its queue's ``rel_open`` bit clear until the
  entry or old count that it waited for has counted down from its value at
  the handback. Operations counted into that entry after the handback are
  not added, so the bit can rise early and the release can be handed back
  again, once for each retirement of the entry at most.
* A list release behind a fence that switched counts parks uncounted and
  without a tag, so the initiator gets no read-ahead notice for it, and once
  the old count drains it is decided again before it issues, two cycles later
  than a parked ring command. The 6-cycle fence latency is not met for such
  a release.
* Every disable sweeps all trigger slots, also for a queue that holds none,
  so a disabled event waits at least one sweep of 1,024 slots (64 in the
  reduced configuration).
* A post-room credit kept for a waiting queue is unused from its grant until
  the queue's head comes back to the decision stage, about one command read
  later, and while any queue was seen waiting in the last cycle no other
  queue's post takes a free credit. A queue may hold only 4 unanswered
  posts, so one queue that posts alone uses half of ``PostRoom``. How much
  posting rate either costs was not measured.
* The buffer in front of the counter unit holds 6 counter commands instead
  of 3, so that a post with a kept credit always has a place, which adds
  three entries of ``trm_ctr_cmd_t`` (539 bits each) in flops. Only three
  posts can be in the buffer or kept at once, so a stall of the counter
  unit's command input stops grants as well as posts.
* The order in which equal-threshold releases leave on the request channel
  depends on timing downstream of the ordering unit. With two post places
  instead of three, ``trigger_thresholds`` saw the second of three releases
  at threshold 107 leave three cycles before the first, although the ordering
  unit had issued them in posting order one cycle apart. The cause in the
  tracker or initiator was not found.
* A queue is marked disabling only when a cancelled command or its disabled
  event reaches the decision stage. A release of the queue decided before
  that is decided as for an active queue.
* The open and unanswered post counts (15 bits a queue) and the wait of a
  handed-back release (18 bits a queue) are held in flops with an adder per
  queue, 8,448 bits at full size. The ordering unit, synthesized alone
  (``make synth-trm_ordering``), grew from 30,840 to 37,282 square microns
  and from 33,448 to 40,022 registers. A wait per queue in an array would
  save most of the second part.
* A post released at once can take effect before an earlier post of the same
  counter and threshold whose list release still waits at the front end's
  release output, so a fence after the later post can order a put behind it
  but not behind the earlier one. Posting order of equal thresholds holds
  only where releases leave the counter unit.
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
* The ordering unit's properties that nothing passes a fence to a fenced
  destination and that every counted operation retires exactly once are
  proved at its ports to 9 cycles only, and its progress bounds to 14, with
  two queues and three nodes, so the destination table never overflows in
  them. Only a proof on one queue with five nodes reaches the overflow
  (``trm_ordering_overflow``, 11 cycles). The fence proof sends only puts,
  inline puts and fences.
  The proofs leave out the queue disabled event, counter commands, posts and
  their answers, the disable sweep and puts with signal, and hold the clock
  enable high. Their releases come from a counter's list only. A release
  that parks uncounted or is handed back is not seen at the ports, so the
  harness places a release in its queue's order in the cycle the decision
  stage counts it, read from the unit, and forgets one that is handed back.
  The progress proof lets a ring command wait three cycles at the unit's
  input, two more than before, because a list release whose drain wait
  ended is decided again ahead of it, a release from the counter unit goes
  next, and the retried release's issue can meet one from the parking slots,
  which holds the decision stage for a cycle. Giving the ring a turn after
  each release would make a release wait two cycles instead.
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

* The event unit takes at most two operations in four cycles. Its ring
  words sit in a one-port macro, and an operation enters only when the
  update stage, which may write, is empty. A burst of error events, such as
  a failed destination with 1,024 operations outstanding, drains at half
  the rate of the earlier two-port arrays. No rate target applies to events.
  While the event unit is behind, the tracker's completion buffer fills and
  the response channel holds acknowledgements at ``s_axis_rsp``. In
  ``fence_latency_events_16`` they wait 8 to 12 cycles in all in a round.
  The fence latency counts from the acceptance of the last acknowledgement,
  so these cycles fall outside it. An accepted acknowledgement retires
  without waiting for the event unit.

Test weaknesses
---------------

* The counter unit's answers name only the queue, so its testbench matches
  each answer to the oldest open post of that queue and checks the
  ``at_once`` flag only by totals at the end. Its order check excuses a list
  release that passes an owed post of the same counter and queue only when
  that post then comes at once, and it accepts ``at_once`` on a release that
  the model listed, or the reverse, as long as the release is owed.
* The counter unit testbench plays the ordering unit itself. It gives slots
  back in the order of their releases, one a cycle, and closes a queue for 20
  cycles after a handback, not until a real wait ends.
* The counter unit's tests of a sweep beside release runs and of equal
  thresholds behind the walker read the sweep's lock results from inside the
  unit to show that the cases were reached. They check posting order only
  between releases of one queue at the release port.
* ``trigger_thresholds`` checks that three posts of equal threshold leave the
  engine in posting order, which the specification does not require for posts
  of one queue. The counter unit releases them in posting order, but the check
  fails on 3 of the seeds 2 to 9, so whether its listed seed passes depends on
  timing outside the counter unit.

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
* The ordering unit's testbench enters a list release into its model when
  its slot comes back without a handback, a cycle after the decision stage
  takes it. It accepts a ``CANCELLED`` completion of such a release whenever
  its queue was marked disabling since, because whether the unit parked it
  uncounted for a drain is not visible at the ports. It treats a release at
  once as no longer open once its slot comes back, also when it parked, and
  leaves the rest of that rule to the fence order check.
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
  (``make formal``). The 8-tag and interlock writer proofs are bounded (16
  and 14 cycles), because the unbounded engine did not converge on them
  within ten minutes. The counter's proof of its trigger slots and released
  lists is bounded to 10 cycles with 4 slots, because one more cycle took
  seven minutes. It covers the slot store alone, with the decision stage,
  walker, release run and sweep left free within the store's own input
  checks, which the simulator runs as assertions. It replaces the unbounded
  k-induction proof of the release unit that the released lists removed, and
  the 8-slot bounded proof of that unit, so ``make formal`` runs 19 proofs
  where it ran 20, and no counter property is proved unbounded now. Every
  ordering unit proof is bounded,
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
* The host port hands each client its reads in request order, so a read
  that host memory returns late holds every later read of that client. The
  testbench's host memory picks at random among the reads that are due, with
  no bound on how long one of them waits, so in a burst of reads one can come
  back 150 cycles or more after its due cycle, and the initiator sends no
  request packet until it does. In ``giveback_full_ring`` (seed 126) a source
  read due at cycle 2,457 came back at 2,633, and no request left the engine
  in between. The second and third streaming queues also sent their first put
  240 and 320 cycles after the first queue, because their command reads waited
  behind a late command read of the first queue. A streaming rate timed from
  the first request to the last acknowledgement of 150 puts therefore varied
  from 0.097 to 0.110 puts per cycle over eight seeds in the simulator, and
  the window alone reached 0.114 under Verilator, which failed the 90% check
  in ``make coverage``. The rate tests now
  time the middle two thirds of the acknowledgements of each round, and
  ``giveback_full_ring`` and ``giveback_many_full_rings`` take four rounds, over
  which eight seeds gave 95.6% to 102.0% in the simulator.

* The walk bound (W and C) and the ``CONTROL`` write bound (K) are not set
  in the interface specification. ``walk_bound_full``, ``disable_own_walk``
  and ``disable_other_walk`` read them from constants at the top of
  ``dv/tb/tb_post_path_test.svh`` and fail while those are zero, so they
  cannot pass before both the specification and the constants are set.
* A walk is not visible at the ports. ``walk_bound_full`` starts the counter
  stream once the first of 12 posts into the middle of its 600-node list has
  been taken and reports how many were taken by the end, but it cannot show
  that a walk ran through the whole window. ``disable_own_walk`` disables the
  queue once its first walking post has been taken, and cannot show that a
  post of the queue was in the walker at that moment.
* The reduced configuration has 16 queues and 64 trigger slots. In
  ``passed_posts_fenced_rate`` the 200 posts of the fenced queue come in five
  rounds of 40, each behind a fence of its own, beside 15 streaming queues
  rather than 16. ``fence_overflow_many_releases`` likewise releases its 100
  operations in five rounds of 20, one round per fence, beside 15 other
  queues, so at most 20 of them wait at once.
* The reference model has no model of the counters' lists. A test tells it
  which posts were released at once and which list releases were issued
  after a given fence, so the fence and quiet checks of triggered operations
  cover only the tests that do so.
* No top-level test stops the write responses through the target memory
  engine and the atomic unit on the design before the write response rule:
  ``write_response_hold`` and ``write_response_deadlock`` passed on it too.
  ``write_response_deadlock`` sends its atomics after the puts that hold the
  bucket's tickets, and with 13 or more atomics in the reduced configuration
  the target takes no later put while the write responses are held, so a put
  with signal can only come before them, and its data is then answered
  first. That chain is covered by the unit tests
  ``trm_target_memory_hold_done`` and ``trm_host_port_stall_target``, and the
  chain through the tracker and the event unit by ``write_response_events``.
* ``release_order_free`` places its eight releases to the free node between
  the first and the second release to the fenced node, because a second
  release that must wait stops the queue's later releases until the fence
  ends. With the free releases last, they may wait for the fence.
* ``walker_equal_threshold_order`` sees release order only as departure
  order. It relies on P2 and P3 going to two free nodes from a queue with no
  fence or quiet, so nothing makes either of them wait once it is released.
  The specification lets releases of one queue leave in any order, so a
  design that reorders them without a wait fails the test without breaking a
  rule. A (queue 0) is not checked against P2 (queue 1), because releases of
  different queues are picked round-robin. That P2 met a walk is shown only
  by the walking queue still holding untaken posts once P2's queue was taken.
* ``post_room_fairness`` assumes 2 cycles per list node for its bound,
  because W and C are not set. A command counts as taken once ``CONSUMER``
  has passed it. The 64 trigger slots of the reduced configuration hold the
  list, 14 walking posts and the 8 appends, so the walking queue runs out of
  posts early. On the current design only the first 2 of the 16 commands
  were rung while it still had untaken posts.
* The round trip of ``fenced_release_stream_recovers`` is the longest time
  from request to acknowledgement among the puts ahead of the fence in the
  same run, not a figure of the specification.
* In ``disable_parked_release`` a parking slot is free, so the release
  parks. The case in which it goes back to its queue's released list at the
  disable is not forced.

Targets missed
--------------

* The counter unit, synthesized alone (``make synth`` at ``68e1de7``), meets
  2.5 ns by 184.6 ps, short of the 200 ps kept as margin for layout. Its 15
  endpoints under 200 ps are next links (``u_slots.next_q``) and slot states
  (``u_slots.state_q``), the worst from the walker's entry
  (``u_walker.entry_q``). At ``da4c6f0`` it met 2.5 ns by 94.2 ps with 922
  endpoints under 200 ps, from the picked queue's register
  (``u_slots.pick_queue_q``) through the pop and the other list changes of
  the same cycle. Runs of the same logic met 2.5 ns by 88.1 ps to 190.5 ps
  on these paths (139.7 ps at ``15b8dbd``), so their margin is not settled.
  The unit grew from 9,898 to 75,141 registers, nearly all of them the link,
  slot, released list and queue flops.
* The fence latency is exactly 6 cycles (``fence_latency``), with no margin.
  It holds only while the request channel is free, as the measurement
  definition says. A post-fence packet that finds another operation's packet
  in progress on the request channel waits for that packet's last beat.
* The front end, synthesized alone (``make synth`` at ``68e1de7``, the same
  figures as at ``da4c6f0``), meets 2.5 ns by 61.2 ps, short of the 200 ps margin, with 43
  endpoints under 200 ps, the worst from the give-back queue register
  (``u_issue.giveback_queue_q``) to the issue stage's epoch
  (``u_issue.b_epoch_q``). The run at ``15b8dbd``, with nearly the same logic,
  missed 2.5 ns by 47.2 ps at two bits of the credit count (``credits_q``),
  on paths from the clock enable input under its 750 ps input budget, so the
  unit's timing is not settled.
* The ordering unit, synthesized alone (``make synth`` at ``68e1de7``, the
  same figures as at ``9df8cda``), meets 2.5 ns by 107.5 ps, short of the 200 ps kept as margin
  for layout, with 12 endpoints under 200 ps, the worst from the retired
  count's known flag (``u_counts.retired_known_q``) to a parking slot's count
  (``u_park.count_q``). The run at ``da4c6f0`` met it by 150.9 ps on the same
  path. The unit has 43,474 registers.
* The block (``make synth`` at ``68e1de7``) meets 2.5 ns by 51.7 ps, short
  of the 200 ps margin, with 625 endpoints under 200 ps: 417 in the event
  unit, 91 in the ordering unit, 88 in the counter unit and 29 in the front
  end. Its worst path lies in the event unit, from the queue of the read
  stage (``u_event.r1_queue_q``) to the interrupt holdoff timers
  (``u_event.u_irq.g_queue[*].timer_q``), which the event unit alone meets
  by more than 200 ps. At ``9df8cda`` the block met 2.5 ns by 53.2 ps with
  its worst path in the counter unit (``u_slots.return_q`` to
  ``u_slots.next_q``).
* The target front end, synthesized alone (``make synth`` at ``68e1de7``),
  meets 2.5 ns by 141.1 ps (155.4 ps at ``da4c6f0``), short of the 200 ps
  margin, at five endpoints, bits of the request's last byte and the bounds
  flag in the check pipeline
  (``u_check.entry_last_q``), from the lookup address
  (``u_check.lookup_addr_q``).
* The target memory engine, synthesized alone (``make synth`` at
  ``68e1de7``), meets 2.5 ns by 10.3 ps, short of the 200 ps margin, with 37
  endpoints under 200 ps, all in the done queue (``u_put.u_resp.u_done_fifo``),
  which holds an entry for each of the 128 write segments: the worst runs
  from its head register through 31 cells to its first entry. At
  ``da4c6f0`` it met 2.5 ns by 51.1 ps on the same queue. Its layout
  synthesis, under the layout constraints, met 2.5 ns by 50.2 ps.
* The host port, synthesized alone (``make synth`` at ``68e1de7``), meets
  2.5 ns by 170.7 ps (313.0 ps at ``da4c6f0``), short of the 200 ps margin,
  at one endpoint, the read data register of the response reorder store
  (``u_read.u_rob_resp``), from the head beat count (``u_read.head_beat_q``).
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
  rate margin. The host memory port (66 macros to 8), the tracker (98 to 9),
  the memory-region table (18 to 8), the target memory engine and event unit
  (34 to 11) have moved to that organization, and the counter unit has moved
  its queues of due counters and free slots to flops (208 to 184). The front
  end, ordering unit, initiator, atomic unit and the counter unit's counts,
  list state and commands have not, so the design still holds several times
  the budget. The block synthesized at ``15b8dbd`` holds 303 macros.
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
* The simulator's time for one test depends on other work of the machine far
  more than its CPU time suggests. ``replay_fenced_rate`` took 34 s of wall
  time with little other work, 100 s to 303 s with load averages of 24 to 47
  on 8 cores, and 643 s in a whole ``make ci`` before the tests shared their
  compiled code. The runs' wall-clock limits allow for this only by a factor
  of two.
* Compiling the reduced top-level coverage model with ``-O1`` did not finish
  one file of its initial values (``trm_rma__17__Slow.cpp``, 4.5 MB) within
  20 minutes, so that model's initial and rarely run code stays at ``-O0``
  while its evaluation code is compiled at ``-O1``. The other coverage models
  stay at ``-O0``. In the whole coverage runs at 51c2c86 and ecfab6f the
  rule that picks the model by its tests' time in the simulator chose only
  the reduced top-level model, and two unit models whose coverage runs take
  longest (the initiator's ``trm_initiator_ahead_reuse`` and
  ``trm_initiator_idle_latency``, about 96 s each) stay at ``-O0``.

* The target memory engine's ten 256 x 256 macros take about 32,800 square
  microns with their halos, against about 13,000 for the 28 register files
  that they replace. The RAM wrapper picks the shape of least area, so the
  slot store is padded to 256 bits and the data
  buffers are given 256 rows to make it take 256 x 256 macros. Four 64 x 256
  macros would hold 128 rows of each data buffer at less area, but the
  wrapper would split such an array into 64 x 22 macros.
* In the reduced configuration the RAM wrapper picks narrow macros for the
  new arrays in a build with macros: seven 64 x 22 macros for the
  memory-region table (64 x 151 bits), whose six narrow arrays were flops,
  and 23, 37 and 12 small macros for the put buffer, the get buffer and the
  slot banks, against 24 register files before. The target memory engine is
  laid out at full size, where the counts of the microarchitecture notes
  hold.

* Every port of a unit is padded for hold against a virtual clock whose
  latency spans the clock tree's arrival at both corners (the layout notes,
  Hold padding of the ports), so hold repair adds many buffers on port paths
  that one die at one corner would not need: the host port grows from 93,061
  cells after synthesis to about 140,000 routed, and needs its own hook and
  a less full core to place them. A timing mode for each corner would give
  each its own latency; it was not tried in the stock flow.

Checks not rerun
----------------

* ``make pnr`` passes at ``052c6e4`` after ``make synth``, both run in a
  fresh clone on 8 cores (see the layout notes for the figures and run
  times). Its gate-level tests run the block netlist of ``make synth`` and
  the reduced block netlist; nine more top-level tests passed on the reduced
  block netlist of ``6746038`` and were not run again. The other top-level
  tests were not run on a netlist.
* ``make power`` was not rerun after the target front end, the target
  memory engine and the event unit moved their arrays to one-port macros,
  so the macro counts and figures of the power notes are those of the
  earlier arrays.

Failing tests
-------------

.. expected-fail: passed_posts_fenced_rate

* ``passed_posts_fenced_rate`` depends on the seed. At its listed seed it
  passes on the merged design (108.4%), but seeds 2, 3 and 4 give 53.4%,
  48.6% and 39.3% of the rate alone. The other queues wait for post room,
  not for the fenced queue. Once a burst of posts fills the three post places
  in front of the counter unit, every post needs a kept credit: a queue
  without one is refused while any queue waits, each grant reserves a post
  place as well as a credit, so three kept credits stop every post although
  the buffer is empty, and a kept credit sits unused for about 51 cycles
  until its queue's head comes back. The state also occurs in the window
  alone, so the verdict follows how much of each window it covers. A trial
  in which a kept credit no longer reserves a post place passed seeds 2, 3,
  4 and 173 at 96.2% to 100.0%, but it lets a resumed post be refused for a
  place and was not taken into the design.

.. expected-fail: fenced_release_stream_recovers

* ``fenced_release_stream_recovers`` fails: the list release was sent 161
  cycles after the last acknowledgement ahead of the fence, against a round
  trip of 153, and the 48 puts after the fence ran at 51.0% of the rate
  before it. A wait on a destination entry is armed with the entry's whole
  count, so the release, which parks after the first post-fence put has
  parked, also waits for that put, and the entry stays fenced while the
  release waits, so the next put parks behind the release. The stream stops
  for two round trips and a command read. A trial in which a new wait on an
  entry takes the count of a slot of its queue already waiting on that entry
  for the same fence sent the release 7 cycles after the acknowledgement and
  kept 95.5% of the rate, but it was not taken into the design, because its
  correctness rests on every later operation of the queue on a fenced entry
  parking, and the fence proof was not run on it.

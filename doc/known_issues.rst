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
* A waiting queue keeps its head only while fewer than a quarter of the
  command slots are in use, decided at its give-back, and keeps it for as
  long as it waits. Under load no head is kept, so the command that blocked
  is read again after its wait, about one host read later.
* A queue in the error state that waits keeps all its commands until its
  wait ends, also those after the failed one.
* Every released operation waits at the ordering unit's input while any
  fence is parked on an overflowed table, which lasts until that fence's
  queue has drained, so releases of every queue can wait a round trip.
* A post released at once can take effect before an earlier post of the same
  counter and threshold whose list release still waits at the front end's
  release output, so a fence after the later post can order a put behind it
  but not behind the earlier one. Posting order of equal thresholds holds
  only where releases leave the counter unit.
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
* A released operation counts in its queue when the ordering unit takes it,
  so a fence on an overflowed table or a quiet that waits for its whole count
  also waits for releases taken while it waits. A steady stream of releases
  to the queue can delay it for as long as the stream lasts.
* A write of ``INVALIDATE`` while an invalidation is pending marks every
  atomic then in the atomic unit again, so the invalidation also waits for
  atomics that arrived after the first write. Software that writes
  ``INVALIDATE`` over and over can put off its end for as long as atomics
  keep arriving.

Test weaknesses
---------------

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
  them within ten minutes. Every ordering unit proof is bounded, because each
  cycle past its depth roughly doubles its time.
* The target memory proof takes the response engine's slot release as given,
  constrained only by the check that a freed slot is out, so a response that
  is never sent and holds its slot is not found by it. It also leaves out the
  put path's segment and grant checks, because its harness drives host write
  responses and interlock grants freely. Those checks run in simulation only.

Targets missed
--------------

* The fence latency is exactly 6 cycles (``fence_latency``), with no margin.
  It holds only while the request channel is free, as the measurement
  definition says. A post-fence packet that finds another operation's packet
  in progress on the request channel waits for that packet's last beat.
* The front end, synthesized alone (``make synth-trm_frontend``), misses
  2.5 ns by 42.0 ps at two endpoints, the read size of the fetch pipeline
  (``u_fetch.f1_queue_q`` to ``u_fetch.f2_count_q``). The same path met the
  clock by 18.3 ps before counter commands and posts moved to the ordering
  unit. The path's logic did not change, but the netlist buffers the queue
  select differently, and the stage needs to be split. The front end has 132
  endpoints under 200 ps, down from 3,607, because stage B no longer keeps
  post counts or holds counter commands.
* The ordering unit, synthesized alone (``make synth-trm_ordering``), meets
  2.5 ns by 192.9 ps, short of the 200 ps kept as margin for layout. Its 12
  endpoints under 200 ps start at the tracker's completion input and end in
  the release register, and registering that input would cost a cycle of the
  fence latency, which has no margin.
* The block (``make synth-trm_rma``) meets 2.5 ns by 21.5 ps, with 2,279
  endpoints under 200 ps: 1,690 in the front end, 526 in the ordering unit,
  62 on the atomic unit's ticket counts (125.8 ps in the block against
  292.7 ps alone, from the interlock writers' head registers) and 1 in the
  tracker.
* The tracker, synthesized alone (``make synth-trm_tracker``), meets 2.5 ns
  by 148.8 ps, short of the 200 ps margin. Its five endpoints under 200 ps
  are the progress bypass register, which takes the decision stage's own
  progress update back into the same stage in one cycle.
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
* ``make ci`` took 2,010 s (33.5 minutes) on 8 cores with no other work,
  above the half hour aimed at: lint 19 s, test 559 s, elab 5 s, coverage
  943 s, formal 435 s and mutants 49 s. The 52 coverage builds and the
  unbounded proof of the counter's release slots (429 s) take most of it.

Checks not rerun
----------------

* The unbounded proof of the counter's trigger slots
  (``trm_counter_release_prove_4``, part of ``make formal``) no longer ends
  within its 900 s limit since posts released at once are read from their
  slot ahead of list releases and slots are freed at their read. Before that
  change it ended in 429 s. The bounded proof with eight slots
  (``trm_counter_release_bmc_8``, 14 cycles) and the cover pass, so
  ``make formal`` fails on this time-out until the proof is eased or split.
* The unit synthesis figures of the ordering unit, front end and counter
  unit were taken before the counter command buffer grew to three entries,
  the ``TRIGGER_FREE`` register was added and the counter unit frees a slot
  at its read.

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

.. expected-fail: giveback_full_ring

* ``giveback_full_ring`` fails in ``make coverage``, where the simulator's
  random sequence differs: three queues streaming beside one queue with a
  full ring that waits behind a fence reach 87.2% of their rate alone, below
  the 90% that the test asks. In ``make test`` the same test measures 98.2%
  and is reported as an unexpected pass. The cause has not been traced.

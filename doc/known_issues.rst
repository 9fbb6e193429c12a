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
* A queue whose oldest untaken command is a post that finds no free trigger
  slot, or a fence or quiet held in the front end for unanswered posts,
  keeps its commands, because only a wait in the ordering unit gives them
  back. Sixteen such queues fill the command buffer, and the post at the
  head of the counter command path holds every counter command behind it.
* A disable does not say what becomes of a queue's triggered operations
  stored in a counter's list. One released after the disabled event
  completes after it and counts in the queue once it is enabled again.
* A waiting queue keeps its head only while fewer than a quarter of the
  command slots are in use, decided at its give-back, and keeps it for as
  long as it waits. Under load no head is kept, so the command that blocked
  is read again after its wait, about one host read later.
* A queue in the error state that waits keeps all its commands until its
  wait ends, also those after the failed one.
* Every released operation waits at the ordering unit's input while any
  fence is parked on an overflowed table, which lasts until that fence's
  queue has drained, so releases of every queue can wait a round trip.
* A released operation waits at the front end's release output when no kept
  slot is free and fewer than two queue-head slots are. A post that the
  counter unit released at once stays unanswered while it waits, so the fence
  or quiet behind it in its queue waits too.
* The ordering unit's properties that nothing passes a fence to a fenced
  destination and that every counted operation retires exactly once are
  proved at its ports to 9 cycles only, and its progress bounds to 14, with
  two queues and three nodes, so the destination table never overflows in
  them. Only a proof on one queue with five nodes reaches the overflow
  (``trm_ordering_overflow``, 11 cycles). The fence proof sends only puts,
  inline puts and fences.
  The proofs leave out the queue disabled event, counter commands and puts
  with signal, and hold the clock enable high.
* A released operation counts in its queue when the ordering unit takes it,
  so a fence on an overflowed table or a quiet that waits for its whole count
  also waits for releases taken while it waits. A steady stream of releases
  to the queue can delay it for as long as the stream lasts.
* A post released at once holds one of eight report credits until the front
  end takes its release, so with a long release backlog a ninth such post
  stalls the counter command path and any counter add or set behind it.
* A write of ``INVALIDATE`` while an invalidation is pending marks every
  atomic then in the atomic unit again, so the invalidation also waits for
  atomics that arrived after the first write. Software that writes
  ``INVALIDATE`` over and over can put off its end for as long as atomics
  keep arriving.

Test weaknesses
---------------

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
  them within ten minutes. Every ordering unit proof is bounded, because each
  cycle past its depth roughly doubles its time.
* The target memory proof takes the response engine's slot release as given,
  constrained only by the check that a freed slot is out, so a response that
  is never sent and holds its slot is not found by it. It also leaves out the
  put path's segment and grant checks, because its harness drives host write
  responses and interlock grants freely. Those checks run in simulation only.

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
* The ordering unit and the front end, each synthesized alone
  (``make synth-trm_ordering``, ``make synth-trm_frontend``), meet 2.5 ns by
  155.5 ps and 18.3 ps, short of the 200 ps kept as margin for layout. The
  ordering unit's 34 endpoints under 200 ps start at the tracker's
  completion input and end in the release register, and registering that
  input would cost a cycle of the fence latency, which has no margin. The
  front end has 3,607 such endpoints, on the read size of the fetch
  pipeline and the per-queue updates from command stage B (post counts,
  consumer index, read pointers), which need those stages split.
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
  the 90% that the test asks. In ``make test`` the same test measures 98.2%
  and is reported as an unexpected pass. The cause has not been traced.

.. expected-fail: trigger_slots_full

* ``trigger_slots_full`` fails because a post that finds every trigger slot
  in use holds up the commands of every queue, so no counter add or
  completion can release the stored posts and the engine stops.


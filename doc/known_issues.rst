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
* A queue that starts to wait while it holds more than four commands keeps
  them until it moves, because the consumer index counts commands that have
  arrived and they cannot be fetched again. Only new fetches stop, so
  sixteen queues that each fill their 16 commands before they wait can still
  fill the command buffer, and so can a few hundred waiting queues that hold
  one to four commands each. Queues that stream beside them then find no free
  command slot and stop.
* A released operation waits at the front end's release output when no kept
  slot is free and fewer than two queue-head slots are. A post that the
  counter unit released at once stays unanswered while it waits, so the fence
  or quiet behind it in its queue waits too.
* The ordering unit's properties that nothing passes a fence to a fenced
  destination and that every counted operation retires exactly once run as
  assertions in every simulation, but have no formal proof yet.
* A released operation counts in its queue when the ordering unit takes it,
  so a fence on an overflowed table or a quiet that waits for its whole count
  also waits for releases taken while it waits. A steady stream of releases
  to the queue can delay it for as long as the stream lasts.
* A post released at once holds one of eight report credits until the front
  end takes its release, so with a long release backlog a ninth such post
  stalls the counter command path and any counter add or set behind it.
* A put whose header passes the target's checks but whose payload breaks
  the format (a beat's keep differs from the segment's bytes, or the packet
  ends early or late) is answered ``POISON`` rather than with a status of its
  own, and the fault is not reported on the unit's error output. The target
  front end finds it only on the payload beats, after the target memory
  engine has begun the segment. Nothing of the segment is written
  (``malformed_requests``).

Test weaknesses
---------------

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
  interlock writer and the write ticket counts (``make formal``). The
  ordering unit has no proof, so the rule that nothing passes a fence to a
  fenced destination and the retirement of each counted operation exactly
  once rest on its tests and assertions. The 8-tag, 8-slot and interlock
  writer proofs are bounded (16, 14 and 14 cycles), because the unbounded
  engine did not converge on them within ten minutes.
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
* Idle power is 43.8% of full-load power against the limit of 5% (``make
  power``, described in the power notes). Almost all of the idle power is the
  leakage of the 515 SRAM macros, which the platform gives as one placeholder
  value per macro. The standard cells alone fall to 0.40% of their full-load
  power when idle.
* The counter unit's count update (``s2_old_q`` to ``s2_old_q`` and
  ``last_value_q``) meets 2.5 ns alone by 134.6 ps in ``make synth``, short
  of the 200 ps kept as margin for layout. The synthesis notes give the
  reason.

* Five cover points of the test plan are missed, each named in a line below,
  and ``make coverage`` counts them as expected. No top-level test raises a
  command fetch error, so no queue error event or ``FETCH`` completion is
  seen, and none makes an atomic fill or write-through fail.
  ``StatusSourceRead_C`` cannot be hit, because a source read error completes
  its operation with ``POISON`` and ``SOURCE_READ`` is only the initiator's
  error code. Lines and branches meet the 90% goal in every unit. The rate
  measurements are not run under coverage.

.. cover-missed: tb_trm_cover.StatusFetch_C
.. cover-missed: tb_trm_cover.QueueErrorEvent_C
.. cover-missed: tb_trm_cover.StatusAtomicHost_C
.. cover-missed: tb_trm_cover.AtomicError_C
.. cover-missed: tb_trm_cover.StatusSourceRead_C

Checks not rerun
----------------

* ``make coverage`` is not part of ``make ci`` yet. Its last complete run
  was made before the fence replay, read-ahead, write tickets and new
  top-level tests were merged. On the merged design its Verilator builds of
  the 52 testbench configurations alone took more than 20 minutes on 8
  cores, and the run was not completed, so neither its figures on this
  design nor its run time in CI are known. The coverage figures and missed
  cover points given here are from that earlier run.
* ``make synth`` was run on every unit and the block at the commit named in
  the synthesis notes, and every run meets 2.5 ns. The ordering unit, front
  end, initiator, tracker, atomic unit, target memory engine, host port and
  target front end changed after it. Each was synthesized alone at 2.5 ns
  after its change, with positive static slack (ordering unit 65.7 ps, front
  end 48.8 ps, initiator 66.6 ps, tracker 97.3 ps, target front end 124 ps,
  atomic unit 158.9 ps, host port 161 ps, target memory engine 174.8 ps), but
  the block was not synthesized again with all of them.
* ``make pnr`` was not run as one target and does not pass. The control unit
  passes every layout criterion. The target memory engine and the event unit
  now route without DRC violations and meet setup and hold at both corners,
  but the proof of their synthesized netlists against the sources gave no
  answer within 20 minutes. The tracker still ends detailed routing with
  2,893 violations at the pins of its macros, and the initiator with 7. The
  target front end was not laid out again, and the counter unit, host port,
  atomic unit, ordering unit and front end have no complete layout. The layout notes give
  the figures.
* ``make gate-test`` passes on the netlists of the current sources, and nine
  more top-level tests pass on the reduced block netlist. The other top-level
  tests were not run on a netlist.
* Layout, equivalence and the gate-level tests have not been rerun on the
  units that other changes touch after the commits named in the layout notes.

Failing tests
-------------

.. expected-fail: replay_fenced_rate

* ``replay_fenced_rate`` fails because queues that wait for fences keep the
  commands they hold, so 200 of them fill the command buffer and the
  streaming queues stop issuing until the slow destination answers (see
  Features not complete).

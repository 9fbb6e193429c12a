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
* The ordering unit's read-ahead notices of parked puts are not connected at
  the top, because the initiator has no input for them yet.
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

* The tracker testbench stops on its own check failures but not on failed
  assertions, and its watchdog counts any handshake as progress, so a fault
  that breaks the tracker's invariants can run until the wall-clock limit
  instead of ending at a cycle limit.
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

Targets missed
--------------

* The fence latency is exactly 6 cycles (``fence_latency``), with no margin.
  It holds only while the request channel is free, as the measurement
  definition says. A post-fence packet that finds another operation's packet
  in progress on the request channel waits for that packet's last beat.
* The ordering unit does not offer read-ahead notices yet, so a post-fence put
  that reads source data still leaves only after its source read, about 400
  cycles later with 400-cycle host reads (``fence_latency_put`` with 256 bytes
  and ``fence_latency_put_4k`` with 4 KB). The initiator's read-ahead is
  built and covered by its testbench, and the tracker offers the drops that
  it needs, but no test checks the drops against the operations that end
  without work.
* Idle power is 43.8% of full-load power against the limit of 5% (``make
  power``, described in the power notes). Almost all of the idle power is the
  leakage of the 515 SRAM macros, which the platform gives as one placeholder
  value per macro. The standard cells alone fall to 0.40% of their full-load
  power when idle.

* Engine to engine, the initiator's host write channel carries get data in
  68.3% of cycles against the target of 95% (``e2e_get_fill``). What limits
  it has not been found yet.

Checks not rerun
----------------

* The block-level synthesis results in the synthesis notes are from the
  commit they name. The tracker, initiator, target memory engine, counter and
  atomic units changed after it and were each synthesized alone at 2.5 ns with
  positive slack (the atomic unit by 25 ps), but ``make synth`` was not rerun
  on the whole block. The host memory port (161 ps of slack, 34,637 square
  microns) and the target front end (124 ps, 38,592 square microns) changed
  after it too and were likewise synthesized alone
  (``make synth-trm_host_port``, ``make synth-trm_target_frontend``).
* Layout (place and route), the equivalence check and the gate-level test are
  not run yet.

Failing tests
-------------

.. expected-fail: fence_latency_put
.. expected-fail: fence_latency_put_4k

* ``fence_latency_put`` and ``fence_latency_put_4k`` fail because the ordering
  unit offers no read-ahead notices yet.

.. expected-fail: e2e_get_fill

* ``e2e_get_fill`` fails for the reason under Targets missed.

.. expected-fail: replay_many_blocks

* ``replay_many_blocks`` fails because every queue stops while each parking
  slot holds a waiting queue, so the test's queue never waits and moves again
  while the slots are full.

.. expected-fail: replay_release_blocked

* ``replay_release_blocked`` fails because the other queues' puts stop while
  every parking slot holds a waiting queue.

.. expected-fail: replay_readahead_failure

* ``replay_readahead_failure`` fails because the source of a parked put is
  not read ahead, and because a disabled queue reports its drain while a put
  of it still waits in a parking slot.

.. expected-fail: replay_fenced_rate

* ``replay_fenced_rate`` fails because queues that wait for fences fill the
  parking slots and the command buffer, so the other queues stop issuing
  until the slow destination answers.

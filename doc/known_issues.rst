Known issues
============

Each line gives a feature not yet built, a target not yet met or a test that
fails, with the reason. A test named in an ``expected-fail`` line still runs in
``make test`` and is reported as an expected failure.

Features not complete
---------------------

* Get data is written locally with at most 32 bursts in flight, one interlock
  lock each, so with 400-cycle host writes a get stream is limited to about
  20 bytes per cycle, below line rate.
* A triggered post that walks its counter's list takes two cycles per node
  passed, where the plan allows one RAM access per node. The counter unit
  registers its RAM outputs to meet the clock, so each step of the walk is a
  read and a compare in separate cycles.
* Operations that wait for a fence are held inside the ordering unit, in
  parking slots and a list of 64 behind them (16 in the reduced
  configuration). When that list is full, or every parking slot holds a
  waiting queue, every queue stalls until a fence clears. The plan has a
  blocked queue replay its operations from the front end, which needs a path
  from the ordering unit back to the front end that the top does not have yet.
* A post released at once holds one of eight report credits until the front
  end takes its release, so with a long release backlog a ninth such post
  stalls the counter command path and any counter add or set behind it.

* The target front end does not check an atomic request's operation code
  or alignment. A well-formed initiator never sends such a request, because
  its front end fails the command as malformed, but a faulty remote engine
  could, and the atomic unit only checks them with assertions.
* The atomic cache's line data is held in flops (32 Kbit), because each of
  its eight banks is exactly at the RAM wrapper's 4,096-bit flop limit.

Test weaknesses
---------------

* The formal proofs cover the FIFOs, the tracker's free list, the counter's
  trigger slots, the target memory engine's response slots and the interlock
  locks of one writer (``make formal``). The ordering unit has no proof, so
  the rule that nothing passes a fence to a fenced destination and the
  retirement of each counted operation exactly once rest on its tests and
  assertions. The interlock proof has no write tickets and does not relate
  grants to the bursts of the writing units. The 8-tag, 8-slot and interlock
  proofs are bounded (16, 14 and 14 cycles), because the unbounded engine did
  not converge on them within ten minutes.
* The target memory proof takes the response engine's slot release as given,
  constrained only by the check that a freed slot is out, so a response that
  is never sent and holds its slot is not found by it.
* Mutant M24 is waived, not proved: its effect is masked inside the get path
  only for segments that follow the rule that a get is cut at 4 KB boundaries
  of both addresses, which the sending engine enforces.

Targets missed
--------------

* The fence latency of 6 cycles (``fence_latency``) holds when the initiator
  is empty, and has no margin. A post-fence inline put queued behind another
  queue's packet in the initiator takes 9 cycles or more.
* A post-fence put that reads source data leaves only after its source read,
  about 400 cycles later with 400-cycle host reads (``fence_latency_put``).
  Source data of a parked put is not read ahead.
* Idle power is 43.8% of full-load power against the limit of 5% (``make
  power``, described in the power notes). Almost all of the idle power is the
  leakage of the 515 SRAM macros, which the platform gives as one placeholder
  value per macro. The standard cells alone fall to 0.40% of their full-load
  power when idle.

* ``make coverage`` fails on its cover points: 53 of the 65 in the test plan
  are hit. No top-level test yet performs an atomic AND, OR, swap, signed
  minimum or unsigned maximum, an atomic host error, a command fetch error, a
  source read error, a cancelled operation, or a queue error or disabled
  event (``AtomicAnd_C``, ``AtomicOr_C``, ``AtomicSwap_C``, ``AtomicMinS_C``,
  ``AtomicMaxU_C``, ``AtomicError_C``, ``StatusAtomicHost_C``,
  ``StatusFetch_C``, ``StatusSourceRead_C``, ``StatusCancelled_C``,
  ``QueueErrorEvent_C`` and ``QueueDisabledEvent_C``). Lines and branches meet
  the 90% goal in every unit, at 99.9% of the lines and 99.7% of the branches
  of the block, with the lowest unit at 97.5% of its branches (the event
  unit). The expected failure ``fence_latency_put`` ends before Verilator
  writes its coverage data, so its run is not counted.

Checks not rerun
----------------

* The block-level synthesis results in the synthesis notes are from the
  commit they name. The tracker, initiator, target memory engine, counter and
  atomic units changed after it and were each synthesized alone at 2.5 ns with
  positive slack (the atomic unit by 25 ps), but ``make synth`` was not rerun
  on the whole block.
* Layout (place and route), the equivalence check and the gate-level test are
  not run yet.

Failing tests
-------------

.. expected-fail: fence_latency_put

* ``fence_latency_put`` fails for the reason under Targets missed.

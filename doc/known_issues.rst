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

* The tracker testbench stops on its own check failures but not on failed
  assertions, and its watchdog counts any handshake as progress, so a fault
  that breaks the tracker's invariants can run until the wall-clock limit
  instead of ending at a cycle limit.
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
* The counter unit's count update (``s2_old_q`` to ``s2_old_q`` and
  ``last_value_q``) meets 2.5 ns alone by 134.6 ps in ``make synth``, short
  of the 200 ps kept as margin for layout. The synthesis notes give the
  reason.

Checks not rerun
----------------

* ``make synth`` was run on every unit and the block at the commit named in
  the synthesis notes, and every run meets 2.5 ns. Units that other changes
  touch after it were not synthesized again.
* ``make pnr`` was not run as one target and does not pass. The control unit
  and the initiator pass every layout criterion, equivalence included. The
  target front end passes layout, but its equivalence check ended without an
  answer. The target memory engine fails in detailed routing with 2,631 DRC
  violations, and the tracker's routing was stopped with 8,383. The event
  unit meets timing at both corners but ends routing with 665 DRC
  violations, and its equivalence check ended without an answer. The counter unit, host port, atomic unit, ordering unit and
  front end have no layout. The layout notes give
  the figures.
* ``make gate-test`` passes: the full-size block netlist leaves reset from
  unknown state with every control output known, and the reduced block
  netlist passes ``put_single``. The other top-level tests were not run on a
  netlist.
* Layout, equivalence and the gate-level tests have not been rerun on the
  units that other changes touch after the commits named in the layout notes.

Failing tests
-------------

.. expected-fail: fence_latency_put

* ``fence_latency_put`` fails for the reason under Targets missed.

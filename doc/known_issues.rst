Known issues
============

Each line gives a feature not yet built, a target not yet met or a test that
fails, with the reason. A test named in an ``expected-fail`` line still runs in
``make test`` and is reported as an expected failure.

Features not built
------------------

* Gets complete only at the target. The tracker consumes get responses but
  does not write their data to local memory, so a get never completes at the
  initiator.
* Atomics are not executed. The atomic unit has its coherence interlock and
  invalidate register but no cache tags and no arithmetic pipeline, so it
  never accepts an atomic. An atomic or a put-with-signal that reaches a
  target stalls that target's atomic and signal path, and with it the
  target's responses.
* Put-with-signal sends its last segment, which carries the signal, without
  waiting for the earlier segments' acknowledgements. The target hands the
  signal to the atomic unit, which does not execute it yet.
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
* A fence or quiet cannot see a released triggered operation that is still on
  its way from the counter unit to the ordering unit.
* The tracker does not take the coherence interlock, because it makes no local
  writes yet.

Targets not yet measured
------------------------

* The inline-put rate, the 4 KB put beat fill, the atomic rates, the fence
  latency and the idle power ratio have no measurement run yet.

Failing tests
-------------

.. expected-fail: random_init_put
.. expected-fail: get_single
.. expected-fail: get_basic
.. expected-fail: quiet_order
.. expected-fail: atomic_single
.. expected-fail: atomic_serial

* ``random_init_put`` starts every register of the block from a random value
  with reset low from the first cycle. Without a falling edge on the reset,
  the simulator applies the asynchronous reset only at a clock edge, so outputs
  are seen high in the first cycles of reset.
* ``get_single``, ``get_basic`` and ``quiet_order`` fail because the initiator
  side of gets is not built (see above).
* ``atomic_single`` and ``atomic_serial`` fail because atomics are not
  executed.

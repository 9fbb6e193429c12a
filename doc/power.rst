Power
=====

The power of the block is computed by OpenSTA from the switching activity of
two gate-level simulations of the synthesized netlist, one under full load
and one idle. Each run records the activity of 2,000 cycles (5 µs at 2.5 ns),
and the requirement is met when the idle total is at most 5% of the
full-load total.

Running the measurement
-----------------------

You run the measurement with ``make power``. Until the top Makefile includes
``syn/power/power.mk``, call it as ``make -f syn/power/power.mk power``.
``$FLOW_HOME`` must be set, because the libraries and the cell models are
taken from the ASAP7 platform there.

The design and the testbench are exported from one revision into
``build/power/src`` before anything runs, so the figures belong to that
revision. It is ``HEAD`` unless you set ``POWER_REVISION``. Local changes
are not measured, and the target lists them as it starts.

The target runs four steps and prints a line as each one ends:

#. synthesis of the block,
#. the full-load and the idle simulation, side by side,
#. the power analysis of each run, side by side,
#. the comparison of the two totals.

It fails if a step fails, if a run does not reach the state that its window
needs, if an activity file does not cover exactly 2,000 cycles, if a net of
the activity file is missing from the netlist, if a power report cannot be
read, or if idle power is above 5% of full-load power. On a loaded machine
with 8 cores the whole target took 23 minutes, of which synthesis took 4,
the simulations 2 and the power analyses 17.

.. list-table::
   :header-rows: 1

   * - File in ``build/power``
     - Contents
   * - ``result.txt``
     - both runs by group, the ratio and the verdict
   * - ``syn/``, ``syn.log``
     - the netlist and the synthesis reports
   * - ``full.log``, ``idle.log``
     - the simulation of each run, with its window report
   * - ``full.saif``, ``idle.saif``
     - the activity of each window
   * - ``full.power``, ``idle.power``
     - the power report of each run
   * - ``<run>.power.units``
     - instance power added up per unit
   * - ``<run>.power.instances``
     - the power of every instance
   * - ``<run>.power.annotation``
     - how many pins were annotated, and ``<run>.power.unannotated`` which
       were not
   * - ``<run>.sta.log``
     - the log of the power analysis

Netlist
-------

The block is synthesized in its full configuration with the SRAM macros
(``TRM_ASAP7_MACROS``) and the clock gate cell (``TRM_ASAP7_CELLS``), so the
ten unit clocks are gated in the netlist as they would be on the chip. The
libraries, constraints and script are those of the timing synthesis
described in Synthesis and timing, at the slow corner.

One thing differs. The seven- to nine-input AND-OR and OR-AND cells
(``AO322``, ``AO331``, ``AO332``, ``AO333``, ``OA331``, ``OA332``, ``OA333``)
are barred as well. Their power data is given for 700 to 2,700 input states,
and OpenSTA takes 30 to 100 ms for each instance of them, against 3 ms or
less for the other cells. With them the analysis of one run would take more
than an hour. At the measured revision the power netlist has 847,702 cells
and 296,000 square microns, against 838,540 cells and 294,482 square microns
from the timing synthesis (1.1% and 0.5% more), with the same 187,299
registers.

Runs
----

Both runs use the testbench ``tb_power``. It has the engine, the host memory
model and the emulated remote nodes of the measurement testbench, and the
conditions of its beat fill measurement: puts of 4 KB from 16 queues to 8
destinations, host reads of 400 cycles and a round trip of 2,000 cycles. The
emulated nodes check every request against the source data, so the netlist
is checked while it runs. Registers start from random values (seed 1) and
the reset is applied as usual.

In the full-load run the emulated nodes also act as initiators
(``tb_power_target``). They send 160 rounds of one 4 KB put, one 4 KB get and
one fetching 64-bit add into the engine's request input, back to back, all
within one memory region of the engine. Every response is matched to its
request. Get data must equal the host memory, each fetched value must be new
for its word and lie within the adds sent to it, and once the window closes
every acknowledged put must be found in the host memory. The engine's own
puts ask for a completion event, and every event in the ring must match a
put that was posted.

.. list-table::
   :header-rows: 1

   * - Run
     - Work posted
     - Window (cycles)
     - State in the window
   * - full
     - 40 puts on each queue (640), and 160 puts, gets and atomics from the
       emulated nodes
     - 4,000 to 6,000
     - Every queue and the emulated nodes still hold work at the end.
   * - idle
     - 1 put on each queue (16)
     - 5,500 to 7,500
     - Every put has been acknowledged and counted, every clock enable is
       low, and no transfer happens at any port.

The full-load window opens once acknowledgements return at a steady rate.
The idle window opens well after the last unit has dropped its enable, which
happens near cycle 4,900. The testbench fails a run whose window does not
find this state, and it ends the simulation at the last cycle of the window.
The simulator writes the time at 0, at 1 and at unknown and the toggle count
of every net from the window start to the end of the run.

In the full-load window a request beat leaves the engine in about half of
the cycles, a request beat enters it in about half and a response beat
leaves it in about half, because the engine's put source reads and the
target's get reads share the host read channel. Every unit is enabled in
every cycle of the window except the counter unit and the event unit.

Power analysis
--------------

OpenSTA reads the regular threshold voltage libraries at the typical corner
(``TT``, 0.7 V, 25 °C), the macro libraries with their single corner, the
netlist and the block constraints. The constraints give the input drivers
and output loads. The clock is then redefined as a virtual clock with the
same period, because OpenSTA gives every pin that a real clock reaches the
full toggle rate of that clock and ignores its activity, so a gated unit
would be counted as running. Without a clock source, every clock pin takes
the toggles seen in simulation.

The simulator writes the activity of every net of the netlist but not of the
cell pins, so the analysis gives each net's toggles per cycle and duty to
every pin on it and to the input port that drives it. A net that is unknown
for the whole window counts no toggles and a duty of one half. Only the
output ports are left unannotated, and their load is counted at the pin that
drives them.

Results
-------

Revision ``2c2c3cd``, ``make power``. At that revision the full-load run
had no traffic into the engine, so the target front end, target memory
engine, atomic unit and event unit stayed gated in it. ``make power`` has not
been run with the loaded target side on the current design. Power is in
milliwatts. The clock and pad groups of the report are empty, because the
clock is virtual and the block has no pads.

.. list-table::
   :header-rows: 1

   * - Run
     - Group
     - Internal
     - Switching
     - Leakage
     - Total
   * - full
     - sequential
     - 62.00
     - 0.145
     - 0.046
     - 62.19
   * - full
     - combinational
     - 0.778
     - 2.27
     - 0.077
     - 3.12
   * - full
     - macro
     - 20.50
     - 0
     - 66.38
     - 86.88
   * - full
     - total
     - 83.27
     - 2.41
     - 66.51
     - 152.19
   * - idle
     - sequential
     - 0.136
     - 0
     - 0.048
     - 0.185
   * - idle
     - combinational
     - 0.002
     - 0
     - 0.078
     - 0.079
   * - idle
     - macro
     - 0
     - 0
     - 66.38
     - 66.38
   * - idle
     - total
     - 0.138
     - 0
     - 66.51
     - 66.65

Idle power is 43.8% of full-load power, so the target of 5% is missed.

The totals are the sums of the groups, which agree with the sums of the
per-instance reports. The total row that OpenSTA prints is smaller than the
sum of its groups, by the leakage of the standard cells and, at full load,
0.05 mW of internal power, so it is not used. It gives 43.8% as well.

Where idle power goes
---------------------

Leakage of the SRAM macros is 99.6% of idle power. The block holds 515
macros, and the platform gives each of them a leakage of 128.9 µW, so they
leak 66.38 mW in both runs and no clock gating can remove it. The standard
cells alone take 65.31 mW at full load and 0.264 mW idle, which is 0.40%.
Of that idle power, 0.135 mW is taken by the registers of the control unit,
whose clock is never gated, and 0.126 mW is leakage.

With the logic as measured, the target is met when the macros together leak
less than 4.2 mW at the typical corner, which is 8.2 µW for each of the 515.
The platform's figures are placeholders, so whether the block meets the
target depends on the leakage of the real macros.

The table adds up the registers and macros of each unit. Synthesis names the
combinational cells by number only, so they are counted apart.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
     - Full load (mW)
     - Idle (mW)
   * - command front end
     - 22
     - 26.18
     - 2.85
   * - ordering unit
     - 35
     - 16.89
     - 4.52
   * - request tracker
     - 113
     - 25.69
     - 14.57
   * - initiator engine
     - 7
     - 8.01
     - 0.90
   * - target front end
     - 18
     - 2.32
     - 2.32
   * - target memory engine
     - 28
     - 3.61
     - 3.61
   * - atomic unit
     - 4
     - 0.53
     - 0.53
   * - counter unit
     - 208
     - 38.09
     - 26.81
   * - event unit
     - 6
     - 0.78
     - 0.78
   * - host memory port
     - 74
     - 26.82
     - 9.54
   * - control and power
     - 0
     - 0.136
     - 0.135
   * - clock gates and reset synchronizer
     - 0
     - 0.238
     - 0.003
   * - combinational cells
     - 0
     - 2.89
     - 0.078

Fewer macros
------------

A second arrangement of the arrays was tried on the RAM wrappers, the
counter unit, the tracker and the host port. Each large two-port array was
built from two banks of one-port SRAM macros with a one-bit table of the bank
that holds each word, and macro shapes were chosen by count before area.
``make power`` on that trial, with the loaded target side, gave the results
below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Design as built
     - Trial
   * - SRAM macros
     - 515
     - 229
   * - full-load power (mW)
     - 152.2 (target side idle)
     - 171.0
   * - idle power (mW)
     - 66.65
     - 29.80
   * - idle against full load
     - 43.8%
     - 17.4%
   * - area of the power netlist (square microns)
     - 296,000
     - 541,517

The trial was not taken into the design. It stores every word of a banked
array twice, so the block area grew by 83%, and with the bank table in the
read path the initiator and the atomic unit missed 2.5 ns when synthesized
alone, and the block netlist missed it in the front end. It would still miss 5%, because with the platform's figure of
128.9 µW per macro the target needs 52 macros or fewer, and the 3.9 Mbit of
arrays need at least 90 even when banked and packed without waste. Real
macros leak roughly in proportion to their bits, so with real figures the
doubled storage could raise idle power rather than lower it.

Not modelled
------------

* Wires and the clock tree. Without a layout the netlist has no wire
  capacitance and no clock buffers, so switching power is that of the pins
  alone. The clock tree up to the ten clock gates and the control unit is
  never gated and would add to both runs.
* Nets driven by input ports, the clock input among them, carry no switching
  power, because no cell of the netlist drives them.
* Glitches. The simulation has no delays.
* The macros' own figures. The platform gives every macro shape the same
  leakage (128.9 µW) and the same clock energy, and that energy is counted
  on every clock edge whether the macro is selected or not.
* Traffic into the engine, in the figures above, which predate the loaded
  target side of the full-load run.
* Unknown values. The macro models drive their read data unknown after a
  write, and a net counts no toggles while it is unknown.
* Other corners. Only the typical corner is analysed.
* The barred cells named above.

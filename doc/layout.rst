Layout
======

Each unit is placed and routed on its own in the stock OpenROAD flow with
the ASAP7 platform, at the clock of the requirements, 2.5 ns (400 MHz) on
``clk_i``. The flow runs from one settings file, ``syn/pnr/config.mk``, and
one constraints file, ``syn/pnr/trm_layout.sdc``, for every unit. The whole
block, at about 1.7 million cells, is past the 40,000 cells up to which
it would be laid out whole, so it is laid out unit by unit. It is
synthesized and timed at full size by ``make synth``, as described in
Synthesis and timing. A unit of up to 100,000 cells is laid out at full
size. The front end, the ordering unit, the tracker, the atomic unit, the
counter unit, the event unit and the host port are larger and take too long
at full size on a shared machine, so they are laid out in the reduced
configuration (``TRM_SMALL``). The top module of the block adds to the
units only the reset synchronizer, a clock gate for each gated unit, the OR
of each unit's wake signals and wiring; it is synthesized and timed with the
block by ``make synth`` and is not laid out on its own. The layout make file
holds the two lists,
and ``make pnr-report`` fails a unit of the full-size list that synthesis
takes past 100,000 cells.

After routing, the routed netlist of each unit is proved equal to the unit's
sources by the equivalence check. The tools and their versions are listed in
the tools README.

Running layout
--------------

You lay out every unit with ``make pnr`` after ``make synth``. It runs two
units at a time, each on two cores, then the gate-level tests of ``make
gate-test`` (below), whose reset test takes the block netlist that ``make
synth`` wrote, and ends with ``make pnr-report``, which reads the reports of
every unit and fails on any miss. ``make pnr`` fails if either the gate-level
tests or the report fail. A single unit runs as ``make
pnr-trm_ctrl``, and its three steps as ``pnr-syn-<unit>``,
``pnr-route-<unit>`` and ``pnr-eq-<unit>``. ``make pnr-resume-<unit>`` goes on
with a layout from the last step that finished, with the same settings.
``$FLOW_HOME`` must be set. Each
unit writes to ``build/pnr/<unit>/``:

.. list-table::
   :header-rows: 1

   * - Path
     - Contents
   * - ``rtl_commit.txt``
     - the last commit that changed the unit's sources, the package or the
       common modules, and any local change to them when it was synthesized
   * - ``syn/``, ``syn.log``
     - the netlist that is laid out, its synthesis reports and the inner
       stages of synthesis that guide the equivalence check
   * - ``flow/``, ``flow.log``
     - the work folder of the flow: ``results/``, ``reports/`` and
       ``logs/`` under ``asap7/<unit>/base``
   * - ``flow/reports/.../layout_figures.txt``
     - slack per corner, routed and unrouted nets, cells and area of the
       routed design
   * - ``ref.v``, ``eq/``
     - the reference of the equivalence check, its jobs, logs,
       ``steps.txt`` and ``result.txt``
   * - ``build/pnr/summary.txt``
     - the table that ``pnr-report`` prints

A unit passes when all of the following hold:

* every signal net with two or more pins carries a wire,
* the router reports no DRC violation,
* the worst setup and hold slack are zero or more at both corners,
* the equivalence check proves the routed netlist equal to the sources,
* a unit laid out at full size has at most 100,000 cells after synthesis,
* the unit was synthesized from committed sources.

A missing report, a line that cannot be read or an equivalence check that
ends without a proof fails the unit.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - corners
     - ``WC`` (slow, 0.63 V, 100 °C) and ``BC`` (fast, 0.77 V, 25 °C)
     - the flow repairs and reports both
   * - cell libraries
     - regular threshold voltage, NLDM
     - as in synthesis
   * - SRAM macros
     - the platform's ``fakeram`` and ``fakeregfile`` LEF and Liberty files,
       read at both corners
     - the macros have one timing corner only
   * - core utilization, placement density
     - 45%, 0.60
     - room for the hold buffers of the fast corner
   * - macro halo
     - 2 µm
     - the platform's guidance for its macros
   * - macro position
     - pins half way between two M5 tracks (``syn/pnr/macro_tracks.tcl``)
     - see below
   * - hold margin
     - 15 ps
     - keeps hold positive at the fast corner after the final extraction

Three units take their own floorplan settings in the same file:

.. list-table::
   :header-rows: 1

   * - Unit
     - Core utilization
     - Placement density
     - Macro halo
     - Cell padding
   * - ``trm_target_memory``, ``trm_tracker``
     - 30%
     - 0.50
     - 8 µm beside, 3 µm above and below
     - none
   * - ``trm_event``
     - 40%
     - 0.60
     - 8 µm beside, 3 µm above and below
     - one site on each side in detailed placement

The initiator is routed with router seed 2 (``OR_SEED``), as described in
Results.

Synthesis for layout uses the libraries and the script of ``make synth``,
with the layout constraints.

Macro pins and the M5 tracks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``fakeregfile`` macros have all their pins on one long edge, on M4, each
0.024 µm square, at a pitch of 0.144 µm. The M4 power straps inside the
macro start 0.024 µm from the pins. Where an M5 track runs over a pin, the
router drops its via into the pin, and the M4 wire end then reaches toward
the straps, which gives spacing faults and shorts. Before the change below,
almost every router violation of the target memory engine and the event unit
lay within 0.3 µm of a macro's pin edge.

A single ``fakeregfile_128x64`` with its 210 signal pins wired to registers
shows it plainly. Placed with the centres of its pins 0 µm, 0.004 µm or 0.006 µm
to the right of an M5 track, it left about 400 violations after eight
routing iterations, and at 0.012 µm to 0.042 µm it left none. ``macro_tracks.tcl``
therefore runs after macro placement and moves each macro sideways by less
than half a track pitch (0.048 µm), so that the centres of its pins lie half
way between two M5 tracks.

In the full units this is not enough by itself. After the move, about half of
the target memory engine's macros still showed some 110 violations each in
the early routing iterations, and the router cleared them only in its later
iterations. The tracker, with 113 macros, did not get there (see Results).

Constraints
-----------

The clock and the port budgets are those of synthesis, with a latest and an
earliest arrival on every port.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - clock ``clk`` on ``clk_i``
     - 2500 ps
   * - virtual clock ``clk_ports`` of the port delays
     - 2500 ps, source latency that of the unit's clock tree
   * - input delay, maximum and minimum
     - 750 ps and 20 ps, on every input including ``rst_ni``
   * - output delay, maximum and minimum
     - 750 ps and -20 ps
   * - driving cell, output load
     - ``BUFx2``, 2 fF
   * - reset pins of registers
     - false path until placement

Every port is timed against the virtual clock ``clk_ports``. From the
floorplan on, the router gives that clock the arrival of the unit's own
clock tree at its registers as source latency, early and late, so a port is
timed as if the register at its far side sat on a tree like this one. This is
how the ports meet their registers in the block, where every unit hangs on
the one tree of ``clk_i``. With the ports on the ideal ``clk`` instead, a
minimum input delay of 20 ps faced a tree of 450 ps to 600 ps in the large
units, and hold repair on the tracker stopped at its buffer limit with 611 ps
still missing.

A unit's ``rst_ni`` comes from the reset synchronizer of the block, a
register on the same clock, so it takes the budget of a data input. Before
placement the reset is one unbuffered net to every register, so only data
pins are timed until then. The floorplan step removes the exception on the
reset pins (``syn/pnr/reset_timing.tcl``), and recovery and removal are
timed from placement on.

Equivalence check
-----------------

The routed netlist is proved equal to the sources in two steps. First the
synthesized netlist is proved against the unit's sources, read with the same
defines, with the macros compared at their pins. This step proves that every
power-up of the netlist behaves as some power-up of the sources after reset,
with registers free to be merged, copied or moved by synthesis. An unknown
value (x) of the sources is taken as free: the netlist has to agree whatever
value it holds. Then the routed netlist is proved against the synthesized
netlist register by register from the first cycle, because layout sizes,
buffers and copies gates but keeps every register under its name. Both steps
must end with a proof.

Because an x of the sources is free, a read that the sources leave unknown
in a state that reset never reaches still has to be matched by the netlist,
and the check can then find no relation between the registers of the two
designs. The sources therefore read no array past its end: a FIFO whose depth
is not a power of two, and a memory of a single row of macros, map every
pointer or row value past the last entry onto an entry that exists
(``rtl/common/trm_fifo.sv``, ``trm_ram_1p.sv`` and ``trm_ram_1r1w.sv``). The
reference that the check reads may still hold x as the default arm of a
choice whose selects always pick an arm, which the check decides without
reaching a state. The settings of each step are listed in the tools README.

Gate-level tests
----------------

``make gate-test`` runs two tests of synthesized block netlists in the
simulator with the platform's cell models, without timing and with every
register starting unknown:

* ``gate_reset`` takes the full-size block netlist of ``make
  synth-trm_rma`` (run it first). The testbench holds every input idle,
  clocks the unknown state for four cycles, holds reset for eight and then
  checks for 200 cycles that every handshake output, every ``irq_o`` bit
  and every ``clk_en_o`` bit is known. It fails if no control output was
  unknown before reset, because the run would then not have started from
  an unknown state.
* ``gate_put_single`` synthesizes the block in the reduced configuration and
  runs the top-level test ``put_single`` with all four engines of the
  testbench replaced by that netlist. The top-level testbench runs only the
  reduced configuration.

You can run another top-level test on the reduced netlist with ``make
gate-top GATE_TEST=<name> GATE_SEED=<seed>``, and add ``-o gate-syn-small``
to reuse the netlist of the last run.

Both tests passed at commit ``68e1de7`` (``make synth``, then ``make
gate-test``, in 5 minutes on 8 cores). The full-size block netlist had
1,725,953 cells; 25 control outputs were unknown before the reset and every
control output was known for the 200 cycles after it. The reduced block
netlist had 633,240 cells, and ``put_single`` completed its put with all four
engines as netlists. That synthesis, in the reduced configuration, misses the
clock by 155.2 ps at 528 endpoints, which does not affect a test without
timing; the reduced block is not laid out. Nine more top-level tests were
run on the reduced netlist of an earlier commit, ``6746038``, with ``make
gate-top -o gate-syn-small`` and the seeds of the test list, and all passed;
they were not run again:

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Result
   * - ``put_inline``
     - 2
     - pass
   * - ``fence_order``
     - 9
     - pass
   * - ``get_single``
     - 10
     - pass
   * - ``get_basic``
     - 11
     - pass
   * - ``quiet_order``
     - 12
     - pass
   * - ``atomic_single``
     - 13
     - pass
   * - ``atomic_serial``
     - 14
     - pass
   * - ``dest_failure``
     - 15
     - pass
   * - ``command_checks``
     - 18
     - pass

Results
-------

Each unit below was run with ``make pnr-<unit>`` and the flow settings,
constraints and scripts of commit ``6150e39`` of this branch. The column
"Sources" gives the last commit that changed the unit's sources, the package
or the common modules, and no unit had local changes. Area is the cell and
macro area in square microns, without fillers and taps. Slack is in
picoseconds. Cells are counted after synthesis and in the routed design,
which adds the clock tree, hold buffers and repairs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Sources
     - Cells, synthesis
     - Cells, routed
     - Macros
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Router DRC
     - Unrouted nets
     - Equivalence
   * - ``trm_ctrl``
     - full
     - ``6d6ffdb``
     - 1,699
     - 2,897
     - 0
     - 337
     - 1157.9
     - 27.6
     - 1431.9
     - 14.0
     - 0
     - 0
     - proved
   * - ``trm_target_memory``
     - full
     - ``ea353da``
     - 60,210
     - 94,539
     - 28
     - 19,661
     - 282.3
     - 29.9
     - 559.0
     - 19.1
     - 0
     - 0
     - no answer in 20 minutes
   * - ``trm_event``
     - full
     - ``a023594``
     - 70,555
     - 80,431
     - 6
     - 12,394
     - 442.6
     - 45.4
     - 670.9
     - 22.3
     - 0
     - 0
     - no answer in 20 minutes

The control unit passes every criterion. Its equivalence took 10 s for the
sources step and 3 s for the layout step.

The target memory engine now routes with no DRC violation, where the first
attempt ended with 2,631, and meets setup and hold at both corners. It fails
on equivalence only. The layout step proved the routed netlist equal to the
synthesized one in 23 s (run by hand with the job that the script had
written, after the sources step had stopped), but the sources step ended
without an answer (exit 2) when its budget of 1,200 s ran out, with 99,405
compare points undecided. A longer budget and a check by submodule were not
tried.

The event unit routes with no DRC violation, where the first attempt ended
with 665, and meets setup and hold at both corners. It too fails on
equivalence only. The layout step proved the routed netlist equal to the
synthesized one in 56 s (again run by hand), and the sources step ended
without an answer after 1,200 s with 78,185 compare points undecided. In both
units the hints of the synthesis stages were read as data only. The stuck
step is therefore the proof of the synthesized netlist against the sources,
which does not depend on layout.

The event unit now has 103,660 cells after synthesis (``make
synth-trm_event`` at ``15b8dbd``), past the limit of a full-size layout, so
it is laid out in the reduced configuration. ``make pnr-trm_event`` at
``f32eef6``, with the sources of ``cd8c7e2``, synthesized it to 22,966
cells with no macros. It routes with no DRC violation and every net routed,
and it meets setup and hold at both corners:

.. list-table::
   :header-rows: 1

   * - Cells, routed
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - 27,223
     - 3,907
     - 484.0
     - 46.1
     - 714.5
     - 21.3

It fails on equivalence only. The sources step ended without an answer
(exit 2) when its budget ran out after 1,197 s, so the layout step was not
run.

The tracker (sources at ``ea353da``, 61,304 cells after synthesis, 113
macros, 104 of them ``fakeregfile_128x64``) does not pass. Its detailed
routing ended after four rounds with 2,893 violations, where the first
attempt was stopped with 8,383, and the flow stopped there, so it has no
timing, cell or area figures and no equivalence result. The run was resumed
from global routing with ``make pnr-resume-trm_tracker`` after a first pass
of the same settings had been stopped in its third routing iteration. Almost
every violation lies at a macro's pin edge: via spacing on V4, line-end
spacing on M4 and M5, and 244 shorts on M4. The router reports that they do
not move and names too many wires over the macros as the cause. The macros
fill 24% of the core at 30% utilization. A larger die with wider channels
between the macros was not tried. The tracker now has 245,154 cells after
synthesis (``make synth-trm_tracker`` at ``15b8dbd``), past the limit of a
full-size layout, so it is laid out in the reduced configuration, which has
not been run.

The initiator (sources at ``6d6ffdb``, now 35,068 cells after synthesis,
with 17 macros) does not pass. With the router's default seed, its detailed
routing ended after 20 rounds with 7 violations at the pins of one macro, one
of them a short, and the final extraction refused the shorted net, so that
run has no timing figures. The detailed route was then run again from the
same global route with ``OR_SEED=2`` (``make pnr-resume-trm_initiator``, with
the routed results removed first), which ``config.mk`` now sets for this
unit. It ended after eight rounds with 3 spacing violations at the pins of
one macro and no short, and it meets timing with every net routed:

.. list-table::
   :header-rows: 1

   * - Cells, routed
     - Macros
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Router DRC
     - Unrouted nets
   * - 47,785
     - 17
     - 9,593
     - 160.6
     - 29.5
     - 620.6
     - 17.1
     - 3
     - 0

Its equivalence was run with a budget of 480 s per step (``EQ_BUDGET_S=480``)
to end in the time left, and the sources step ended without an answer, so
the layout step was not run. The first attempt had proved the initiator at an
earlier commit, when it had 22,236 cells.

The other units were not laid out again on this branch. The first attempt
laid out the target front end at an earlier commit, and its reports are not
in this build. ``make pnr`` therefore fails until every
unit below has been run:

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout size
     - State
   * - ``trm_target_frontend``
     - full
     - passed layout in the first attempt, equivalence gave no answer, not
       run again
   * - ``trm_counter``
     - reduced
     - not run in the reduced configuration. At full size it was
       synthesized for layout (48,193 cells, 208 ``fakeregfile_128x64``
       macros) before its slot state and queues moved to flops, and that
       layout stopped in placement for lack of time.
   * - ``trm_host_port``
     - reduced
     - not run, 136,322 cells at full size
   * - ``trm_atomic``
     - reduced
     - not run
   * - ``trm_ordering``
     - reduced
     - not run
   * - ``trm_frontend``
     - reduced
     - not run

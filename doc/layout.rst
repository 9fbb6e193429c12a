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

Four units take their own floorplan settings in the same file:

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
   * - ``trm_host_port``
     - 35%
     - 0.50
     - 2 µm
     - none

The initiator is routed with router seed 2 (``OR_SEED``): with the default
seed, an earlier netlist of it ended detailed routing with a short at one
macro pin, which the final extraction refused.

Hold padding of the ports
~~~~~~~~~~~~~~~~~~~~~~~~~

Every port is timed against the virtual clock ``clk_ports``, which follows
the clock tree (see Constraints). The tree reaches the registers at about
205 ps at the fast corner and 380 ps to 450 ps at the slow one, and the
virtual clock has one latency for both corners: its earliest value is the
fast corner's arrival and its latest the slow corner's. A hold check at a
port therefore launches at the earliest and captures at the latest
latency, and the repair pads each port path by up to about 200 ps. The
layout tool warns of this and names a timing mode for each corner as the
way to give each corner its own latency; the stock flow times all corners
in one mode, and this was not changed, so the ports are timed as before.

In the host port, 4,779 endpoints missed hold after the clock tree, the
worst at output ports such as the write data of its memory port. The flow's
repair after the clock tree stops adding hold buffers at a fifth of the
design, and at ``68e1de7`` that cap was reached in the clock tree step and
again after global routing, and the routed unit missed hold by 21.8 ps at
the slow corner and 130.5 ps at the fast one. For the host port alone, a
hook after the clock tree step (``syn/pnr/hold_repair.tcl``) goes on with
the same 15 ps hold margin up to 60% of the design in buffers, and the
core is less full (35%, placement density 0.50) so that the buffers fit
beside the pins. With the hook alone, global routing failed on congestion at
the corner of the die that holds the pins and the read reorder macros.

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
gate-test``, in 5 minutes on 8 cores), and again within ``make pnr`` at
``052c6e4``, whose sources are the same. The full-size block netlist had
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

``make synth`` and then ``make pnr`` were run at commit ``052c6e4`` in a
fresh clone on 8 cores, and both passed: ``make synth`` in 10 minutes and
``make pnr`` in 38 minutes, the gate-level tests included. The column
"Sources" gives the last commit that changed the unit's sources, the
package or the common modules; no unit had local changes. The host port's
settings changed after ``68e1de7``; the other units' settings are those of
earlier commits. Area is the cell and macro area in square microns,
without fillers and taps. Slack is in picoseconds. Cells are counted after
synthesis and in the routed design, which adds the clock tree, hold buffers
and repairs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Sources
     - Cells, synthesis
     - Cells, routed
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
     - ``68e1de7``
     - 1,685
     - 2,892
     - 340
     - 1186.6
     - 27.4
     - 1441.3
     - 13.6
     - 0
     - 0
     - proved
   * - ``trm_initiator``
     - full
     - ``68e1de7``
     - 35,076
     - 48,788
     - 9,680
     - 403.0
     - 16.6
     - 659.9
     - 14.6
     - 0
     - 0
     - proved
   * - ``trm_target_frontend``
     - full
     - ``68e1de7``
     - 48,286
     - 67,992
     - 36,076
     - 96.3
     - 48.5
     - 643.6
     - 29.7
     - 0
     - 0
     - proved
   * - ``trm_target_memory``
     - full
     - ``68e1de7``
     - 87,331
     - 125,956
     - 44,341
     - 57.4
     - 23.2
     - 443.2
     - 7.8
     - 0
     - 0
     - proved
   * - ``trm_atomic``
     - reduced
     - ``68e1de7``
     - 91,854
     - 105,529
     - 16,372
     - 479.3
     - 38.4
     - 687.7
     - 25.8
     - 0
     - 0
     - proved
   * - ``trm_ordering``
     - reduced
     - ``68e1de7``
     - 62,021
     - 85,391
     - 11,211
     - 216.6
     - 39.7
     - 625.4
     - 17.1
     - 0
     - 0
     - proved
   * - ``trm_frontend``
     - reduced
     - ``68e1de7``
     - 45,191
     - 59,895
     - 9,932
     - 423.1
     - 38.5
     - 729.3
     - 13.9
     - 0
     - 0
     - proved
   * - ``trm_tracker``
     - reduced
     - ``68e1de7``
     - 131,388
     - 160,926
     - 32,157
     - 345.3
     - 28.2
     - 606.7
     - 8.7
     - 0
     - 0
     - proved
   * - ``trm_counter``
     - reduced
     - ``68e1de7``
     - 73,701
     - 88,366
     - 15,277
     - 57.0
     - 50.1
     - 602.1
     - 17.2
     - 0
     - 0
     - proved
   * - ``trm_event``
     - reduced
     - ``68e1de7``
     - 22,714
     - 26,488
     - 3,865
     - 550.5
     - 38.8
     - 748.4
     - 15.1
     - 0
     - 0
     - proved
   * - ``trm_host_port``
     - reduced
     - ``68e1de7``
     - 93,061
     - 140,357
     - 30,374
     - 128.1
     - 52.8
     - 488.6
     - 19.5
     - 0
     - 0
     - proved

Every unit routes with no DRC violation and every net routed, and meets
setup and hold at both corners. The least margins are the fast corner's
hold slack of the target memory engine (7.8 ps) and of the tracker
(8.7 ps), above the zero that the check asks for. The ordering unit, the
front end and the tracker miss 2.5 ns in their layout synthesis, under the
layout constraints and at the reduced size, by 7.9 ps, 112.2 ps and 63.0 ps,
which the flow's repairs after placement recover.

The proof of each routed netlist took 2 s to 68 s for the sources step and
1 s to 13 s for the layout step. Before ``68e1de7`` the sources step ended
without an answer on every unit but the control unit (see Equivalence
check).

The gate-level tests of the same run passed as described in Gate-level
tests: the full-size block netlist of ``make synth`` (1,725,953 cells) left
reset with every control output known, and ``put_single`` passed on the
reduced block netlist (633,240 cells).

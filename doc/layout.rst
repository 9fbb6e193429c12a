Layout
======

Each unit is placed and routed on its own in the stock OpenROAD flow with
the ASAP7 platform, at the clock of the requirements, 2.5 ns (400 MHz) on
``clk_i``. The flow runs from one settings file, ``syn/pnr/config.mk``, and
one constraints file, ``syn/pnr/trm_layout.sdc``, for every unit. The whole
block, at about half a million cells, is past the 40,000 cells up to which
it would be laid out whole, so it is laid out unit by unit. It is
synthesized and timed at full size by ``make synth``, as described in
Synthesis and timing. A unit of up to 100,000 cells is laid out at full
size. The atomic unit, the ordering unit and the front end are larger and
take too long at full size on a shared machine, so they are laid out in the
reduced configuration (``TRM_SMALL``).

After routing, the routed netlist of each unit is proved equal to the unit's
sources by the equivalence check. The tools and their versions are listed in
the tools README.

Running layout
--------------

You lay out every unit with ``make pnr``. It runs two units at a time, each
on two cores, and ends with ``make pnr-report``, which reads the reports of
every unit and fails on any miss. A single unit runs as ``make
pnr-trm_ctrl``, and its three steps as ``pnr-syn-<unit>``,
``pnr-route-<unit>`` and ``pnr-eq-<unit>``. ``$FLOW_HOME`` must be set. Each
unit writes to ``build/pnr/<unit>/``:

.. list-table::
   :header-rows: 1

   * - Path
     - Contents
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
     - the reference of the equivalence check, its job, log and
       ``result.txt``
   * - ``build/pnr/summary.txt``
     - the table that ``pnr-report`` prints

A unit passes when all of the following hold:

* every signal net with two or more pins carries a wire,
* the router reports no DRC violation,
* the worst setup and hold slack are zero or more at both corners,
* the equivalence check proves the routed netlist equal to the sources,
* a unit laid out at full size has at most 100,000 cells after synthesis.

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
     - room for the hold buffers of the fast corner and for macro halos
   * - macro halo
     - 2 µm
     - the platform's guidance for its macros
   * - hold margin
     - 15 ps
     - keeps hold positive at the fast corner after the final extraction

Synthesis for layout uses the libraries and the script of ``make synth``,
with the layout constraints.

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
   * - input delay, maximum and minimum
     - 750 ps and 20 ps, on every input including ``rst_ni``
   * - output delay, maximum and minimum
     - 750 ps and -20 ps
   * - driving cell, output load
     - ``BUFx2``, 2 fF
   * - reset pins of registers
     - false path until placement

A unit's ``rst_ni`` comes from the reset synchronizer of the block, a
register on the same clock, so it takes the budget of a data input. Before
placement the reset is one unbuffered net to every register, so only data
pins are timed until then. The floorplan step removes the exception on the
reset pins (``syn/pnr/reset_timing.tcl``), and recovery and removal are
timed from placement on.

Equivalence check
-----------------

The reference is the unit's sources, read with the same defines as the
netlist, and the macros are compared at their pins. The check proves that
every power-up of the routed netlist behaves as some power-up of the
sources, with registers free to be merged, copied or moved by synthesis and
repair, and with an unknown value of the sources matched by any value. Only
a proof counts. The settings are listed in the tools README.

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

Results
-------

Each unit was run with ``make pnr-<unit>`` at commit ``6872d1b`` or
earlier on this branch, with the RTL of the unit as it stands at ``6872d1b``.
Area is the cell and macro area in square microns, without fillers and taps.
Slack is in picoseconds. Cells are counted after synthesis and in the
routed design, which adds the clock tree, hold buffers and repairs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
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
     - 1,696
     - 2,911
     - 339
     - 1281.9
     - 34.7
     - 1523.0
     - 19.8
     - 0
     - 0
     - proved
   * - ``trm_initiator``
     - full
     - 22,236
     - 35,981
     - 5,100
     - 315.8
     - 62.5
     - 856.6
     - 7.1
     - 0
     - 0
     - proved
   * - ``trm_target_frontend``
     - full
     - 23,769
     - 41,407
     - 40,382
     - 150.6
     - 73.3
     - 763.9
     - 33.4
     - 0
     - 0
     - no answer in 20 minutes
   * - ``trm_event``
     - full
     - 70,512
     - 81,686
     - 12,514
     - 334.0
     - 70.6
     - 747.0
     - 32.4
     - 665
     - 0
     - no answer in 20 minutes
   * - ``trm_target_memory``
     - full
     - 48,755
     - no final report
     - 
     - 
     - 
     - 
     - 
     - 2,631
     - 
     - not run

The control unit and the initiator pass every criterion. The target front
end meets timing at both corners and routes without DRC violations, but its
equivalence check ended without an answer (exit 2) when its 20-minute
budget ran out, so it fails. An earlier run, stopped by hand after 27
minutes, had found none either. The target memory engine fails in detailed
routing with 2,631 DRC violations, 325 of them shorts, at 45% core
utilization with its macros, and the final extraction then refuses the
shorted nets, so the flow writes no timing. The tracker's detailed routing
still had 8,383 violations after its sixth iteration, more than 20 minutes
into routing, and the run was stopped there. Both units hold many macros,
and a lower core utilization for them is the next thing to try. The event
unit meets setup and hold at both corners with every net routed, but the
router ended with 665 spacing violations (no shorts), having reached 206 in
its eighth iteration, and its equivalence check ended without an answer
when its budget ran out. A trial at 35% core utilization still had 551
violations in its sixth routing iteration and was stopped.

The remaining units were not laid out at this commit, because the runs on
the shared machine took 20 to 60 minutes each. ``make pnr`` therefore fails
until they are run. The units and the size each is laid out at:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, full size
     - Layout size
     - State
   * - ``trm_tracker``
     - 51,951
     - full
     - stopped in detailed routing with 8,383 violations
   * - ``trm_counter``
     - 48,108
     - full
     - not run
   * - ``trm_host_port``
     - 64,508
     - full
     - not run
   * - ``trm_atomic``
     - 221,191
     - reduced
     - not run
   * - ``trm_ordering``
     - 108,616
     - reduced
     - not run
   * - ``trm_frontend``
     - 198,872
     - reduced
     - not run

The gate-level tests were run with ``make gate-reset`` on the full-size block
netlist of ``make synth`` at ``6872d1b`` (845,196 cells) and ``make gate-top``
on the reduced block netlist (450,975 cells). Both pass. In ``gate_reset``,
25 control outputs are unknown before the reset and every control output is
known for the 200 cycles after it. ``gate_put_single`` completes its put
with all four engines as netlists.

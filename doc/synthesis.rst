Synthesis and timing
====================

The block is synthesized for the ASAP7 slow corner at the clock of the
requirements, 2.5 ns (400 MHz) on ``clk_i``, and the netlist is timed
statically. Every unit is also synthesized alone from its own file list with
the package and the common primitives, so that you can find a late path in a
small netlist and in the unit that owns it. All runs use the full
configuration with the SRAM macros (``TRM_ASAP7_MACROS``) and the clock gate
cell (``TRM_ASAP7_CELLS``). Assertions are left out because ``SYNTHESIS`` is
defined. Place and route, the equivalence check and the gate-level tests are
described in Layout.

Running synthesis
-----------------

You run every unit and the block with ``make synth``. A single unit runs as
``make synth-trm_counter``. The libraries are taken
from the platform in ``$FLOW_HOME``, which must be set. On 8 cores the whole
set takes about 6 minutes, half of it for the block.

The target prints one line per run as it ends and a table at the end. It
fails if a run fails, if a run leaves no summary, or if any netlist has
negative slack. Each run writes its log to ``build/syn/<top>.log`` and the
files below to ``build/syn/<top>/``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - cells, registers, area, worst and total negative slack, failing
       endpoints, and the slack of the layout estimate
   * - ``paths.txt``
     - the 100 worst endpoints, each with its full path
   * - ``failing.txt``
     - every endpoint with negative slack and its start point
   * - ``margin.txt``
     - every endpoint within 200 ps of the clock and its start point
   * - ``estimate.txt``
     - the latest paths under the layout estimate, and the largest operators
   * - ``cells.txt``, ``area.txt``
     - cell usage and area
   * - ``memories.txt``
     - arrays that were built from flip-flops
   * - ``design_rules.txt``
     - nets over the slew, capacitance and fan-out limits
   * - ``<top>.v``
     - the netlist

The synthesis tool and its version are named in the tools README. The script
that this target runs lies beside it.

Libraries
---------

The standard cells are the regular threshold voltage libraries of the ASAP7
platform at the slow corner (``SS``): ``SIMPLE``, ``AO``, ``OA``, ``INVBUF``
and ``SEQ``. The SRAM macros (``fakeram`` and ``fakeregfile``) have a single
typical corner, so paths that start at a macro read are timed with its typical
clock-to-output delay of 218 ps.

The cells that the platform keeps out of layout are barred in synthesis too:
fractional drive strengths, scan flip-flops and integrated clock gates. The
ten clock gates of the block are placed by hand inside the clock gate wrapper,
so they stay, and synthesis notes them as barred cells in use.

Constraints
-----------

``syn/trm_rma.sdc`` holds the constraints of the block, and the same file is
used for every unit. All times are in picoseconds, the unit of the ASAP7
libraries.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - clock ``clk`` on ``clk_i``
     - 2500
     - the clock of the requirements
   * - input delay, maximum
     - 750 (30%)
     - a neighbor launches from a register and may add output logic and a wire
   * - input delay, minimum
     - 20
     - a neighbor's register with no logic behind it, at the fast corner
   * - output delay, maximum
     - 750 (30%)
     - the neighbor's input logic and setup
   * - output delay, minimum
     - -20
     - a neighbor register's hold time at the fast corner
   * - driving cell, output load
     - ``BUFx2``, 2 fF
     - a small buffer at each end of a port
   * - ``rst_ni``
     - false path
     - asserts without a clock, and its release is synchronized inside
   * - reset pins of registers
     - false path before placement
     - the synchronized reset is one unbuffered net until its tree is built

Synthesis times setup only, so the minimum delays serve hold checks in layout.
Layout must set the environment variable ``RESET_TREE_BUILT`` from placement
on, so that recovery and removal at the reset pins are timed once the reset
tree exists. A unit's ``rst_ni`` comes from the block's synchronizer and
reaches only reset pins, so the false path from the port hides nothing there
before placement.

How slack is measured
---------------------

Two figures are given for every run. The static slack is the timing of the
written netlist with an ideal clock, wires estimated from fan-out and area,
and the buffer trees that synthesis builds. It is the figure of record, and a
path fails when it is negative. The estimate slack comes from a rough
placement with a clock tree. Synthesis sizes the cells until this estimate
just meets the clock and spends the rest on area, so it sits near zero on
every unit that meets it and says little about margin.

A unit synthesized alone sees the 30% budgets at every port. A path that
starts at a unit input is therefore stricter there than in the block, where
the neighbor's register launches it with the full period ahead.

Results
-------

Commit ``6872d1b``, ``make synth``, except the rows of the front end and the
ordering unit, which come from ``make synth-trm_frontend`` at commit
``a2c356f`` and ``make synth-trm_ordering`` at ``5ec8560``, after the
give-back of waiting queues. Area is in square microns and includes
the macros. Slack is in picoseconds. The last column but one counts the
endpoints within 200 ps of the clock (``margin.txt``).

.. list-table::
   :header-rows: 1

   * - Top
     - Cells
     - Registers
     - Area
     - Static slack
     - Failing endpoints
     - Endpoints under 200 ps
     - Estimate slack
   * - ``trm_ctrl``
     - 1,696
     - 269
     - 246
     - 861.8
     - 0
     - 0
     - 944.1
   * - ``trm_frontend``
     - 278,081
     - 50,619
     - 47,021
     - 18.3
     - 0
     - 3,607
     - 17.9
   * - ``trm_ordering``
     - 118,337
     - 25,367
     - 24,631
     - 155.5
     - 0
     - 34
     - 12.1
   * - ``trm_tracker``
     - 51,951
     - 12,655
     - 38,375
     - 61.9
     - 0
     - 10
     - 70.3
   * - ``trm_initiator``
     - 22,236
     - 5,016
     - 3,784
     - 107.3
     - 0
     - 2
     - 29.2
   * - ``trm_target_frontend``
     - 23,769
     - 6,388
     - 38,353
     - 130.1
     - 0
     - 2
     - 118.3
   * - ``trm_target_memory``
     - 48,755
     - 12,364
     - 14,807
     - 101.1
     - 0
     - 1,145
     - 23.5
   * - ``trm_atomic``
     - 221,191
     - 53,463
     - 33,353
     - 25.3
     - 0
     - 59
     - 28.5
   * - ``trm_counter``
     - 48,108
     - 9,527
     - 64,258
     - 134.6
     - 0
     - 7
     - 10.7
   * - ``trm_event``
     - 70,512
     - 12,709
     - 11,508
     - 242.0
     - 0
     - 0
     - 118.2
   * - ``trm_host_port``
     - 64,508
     - 16,222
     - 29,906
     - 77.0
     - 0
     - 7
     - 72.2
   * - ``trm_rma``
     - 845,196
     - 188,189
     - 295,125
     - 91.3
     - 0
     - 1,123
     - 133.3

The block and every unit meet 2.5 ns in the static timing. The control and
event units have no endpoint within 200 ps of the clock. Units that other
changes touch after this commit were not synthesized again.

Paths changed for margin
------------------------

Static slack has no wires, no clock skew and no clock gate delay, so a path
of a unit that meets the clock alone by less than 200 ps is taken as a
layout risk. These changes were made in the event, counter and control
units. Each slack before is that of ``make synth-<unit>`` on the version just
before the change, and the slacks after are in the results above. Because
synthesis draws its cells anew when the text changes, a path that was not
near the clock can come near it after an unrelated change, which is how the
last two counter paths came up.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Before
     - Change
   * - ``trm_event``
     - ``s2_slot_q`` to ``u_out.storage_q``
     - 37.4
     - The increment of the high part of the ring base is taken in the
       update stage (``s2_high_next_q``), so the address stage adds only the
       slot to the low 16 bits and selects the high part.
   * - ``trm_event``
     - ``u_ring`` row select to ``fwd_row_q`` and the ring RAM write data
     - 64.5
     - The ring RAM read is registered in a new read stage
       (``s1_row_q``), with the write of the read's cycle forwarded there.
       The occupancy check, the producer and overflow increments, the slot
       and the phase of the read row are computed in that stage
       (``s1_step_q``). The update stage forwards the write of the cycle
       before and steps only a forwarded row. An event takes one cycle more
       from completion to write, and the output queue has five entries in
       place of four, so that its credits still cover the pipeline.
   * - ``trm_counter``
     - ``s0_valid_q`` to ``u_release.u_recycle`` ready and count
     - 67.3
     - Free trigger slots wait in a two-entry buffer (``u_spare``) that
       refills from its registered ready, so the late take of a slot pops
       only that buffer and no longer reaches the fresh count or the
       recycle queue.
   * - ``trm_counter``
     - ``u_list.s3_q`` to ``u_list.s4_list_q``
     - 172.0
     - The listed and busy flags of the counter (2,048 in the full
       configuration) are selected in the stage before the decision
       (``s3_listed_q``, ``s3_busy_q``), with the write of the last stage in
       that cycle forwarded, and the write of the next cycle forwarded in
       the decision stage as before.
   * - ``trm_counter``
     - ``s2_old_q`` to ``s2_old_q`` and ``last_value_q``
     - -45.3
     - The count add is written as one operator. The carry-select blocks
       were built as rippled full adders. The path still meets the clock by
       less than 200 ps, see below.

The control unit has no path within 200 ps of the clock. The counter's count
update remains under 200 ps. An update that depends on the one just before
it needs the 64-bit sum and the forwarding select in one cycle, and synthesis
builds the add only as fast as its estimate needs, so a written-out
parallel-prefix carry network was rebuilt as a ripple and ended at 63.6 ps.
More margin there needs the add split over two stages, with the count
compares of the list moved one stage later.

Paths at the edge
-----------------

The worst endpoint of every run that has endpoints within 200 ps of the
clock, at the commit of the results. Those of the counter unit are discussed
above. The others belong to units under change and are listed for their
owners.

.. list-table::
   :header-rows: 1

   * - Run
     - Start
     - Worst end
     - Slack
     - Endpoints under 200 ps
   * - ``trm_frontend``
     - ``u_fetch.f1_queue_q[2]``
     - ``u_fetch.f2_count_q[1]``
     - 18.3
     - 3,607
   * - ``trm_ordering``
     - ``trk_cpl_i[228]``
     - ``u_issue.release_q[483]``
     - 155.5
     - 34
   * - ``trm_tracker``
     - ``u_handback.entry_q[144]``
     - ``u_handback.last_remote_q[63]``
     - 61.9
     - 10
   * - ``trm_initiator``
     - ``u_read.seg_q[156]``
     - ``u_read.page_next_q[63]``
     - 107.3
     - 2
   * - ``trm_target_frontend``
     - ``u_check.lookup_signal_addr_q[4]``
     - ``u_check.entry_signal_end_q[63]``
     - 130.1
     - 2
   * - ``trm_target_memory``
     - ``u_put.u_put_fifo.read_ptr_q``
     - ``u_put.u_write_seg_fifo.storage_q[0][0]``
     - 101.1
     - 1,145
   * - ``trm_atomic``
     - ``u_lines.u_queue.read_ptr_q[0]``
     - ``u_lines.u_flight.ready_q``
     - 25.3
     - 59
   * - ``trm_counter``
     - ``s2_old_q[1]``
     - ``last_value_q[62]``
     - 134.6
     - 7
   * - ``trm_host_port``
     - ``u_read.head_id_q[1][4]``
     - ``u_read.count_q[1][8]``
     - 77.0
     - 7
   * - ``trm_rma``
     - ``u_frontend.u_issue.b_queue_q[7]``
     - ``u_frontend.u_issue.posts_q[87][9]``
     - 91.3
     - 1,123

Notes from synthesis
--------------------

Three reads can pass the end of an array whose depth is not a power of two:
``trm_fifo`` at depths 3 and 5, and the row select of a one-row
``trm_ram_1r1w``. Simulation gives x there, and the netlist any value, so a
test never sees what the netlist does at those addresses.

Not run
-------

Hold and the fast corner are checked in layout, unit by unit, as described
in Layout. The static slack of the block uses an ideal clock, so clock skew
and the clock gates' insertion delay are not in it, and the block is not
laid out whole.

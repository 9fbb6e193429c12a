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

Commit ``458e785``, ``make synth``. Area is in square microns and includes the
macros. Slack is in picoseconds.

.. list-table::
   :header-rows: 1

   * - Top
     - Cells
     - Area
     - Macro area
     - Static slack
     - Failing endpoints
     - Estimate slack
   * - ``trm_ctrl``
     - 1,696
     - 246
     - 0
     - 861.8
     - 0
     - 944.1
   * - ``trm_frontend``
     - 198,872
     - 36,437
     - 6,054
     - 46.1
     - 0
     - 20.2
   * - ``trm_ordering``
     - 109,066
     - 25,502
     - 9,219
     - 82.3
     - 0
     - 80.9
   * - ``trm_tracker``
     - 21,422
     - 23,016
     - 19,814
     - 13.4
     - 0
     - 28.1
   * - ``trm_initiator``
     - 21,933
     - 3,729
     - 577
     - 102.8
     - 0
     - 124.1
   * - ``trm_target_frontend``
     - 23,769
     - 38,353
     - 34,915
     - 130.1
     - 0
     - 118.3
   * - ``trm_target_memory``
     - 47,827
     - 14,700
     - 7,705
     - 159.8
     - 0
     - 16.4
   * - ``trm_atomic``
     - 2,879
     - 340
     - 0
     - 897.7
     - 0
     - 828.7
   * - ``trm_counter``
     - 4,299
     - 9,395
     - 8,806
     - -90.4
     - 4
     - 6.4
   * - ``trm_event``
     - 67,782
     - 11,059
     - 1,651
     - 37.4
     - 0
     - 95.1
   * - ``trm_host_port``
     - 64,508
     - 29,906
     - 20,364
     - 77.0
     - 0
     - 72.2
   * - ``trm_rma``
     - 514,136
     - 184,429
     - 107,453
     - 39.6
     - 0
     - 115.7

The block meets 2.5 ns in the static timing, and only the counter unit misses
it alone. The atomic unit holds only its interlock and register window at this
commit. Its operation pipeline, with the integer and FP64 adders, is not in
the RTL yet, so the path that matters most there has not been timed.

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

These paths meet the clock by less than 100 ps. Each is a candidate for
layout to push past 2.5 ns. A slack marked as written comes from timing the
written netlist as it stands, with its widest nets unbuffered, because the
run's own report lists its 100 worst endpoints only. Most slacks move by a few
picoseconds there, but the front end's issue pick moves by about 50 ps and
misses.

.. list-table::
   :header-rows: 1

   * - Run
     - Start
     - End
     - Slack
     - Levels
     - Diagnosis
   * - ``trm_tracker``
     - ``u_entries`` row select
     - ``u_tags.u_returned.ready_q``, ``bypass_q``
     - 13.4
     - 37
     - The entry RAM read passes the macro row select, the generation and
       source node compare and the remaining-bytes subtract into the bypass
       register and the tag return in one cycle. Register the match before
       the subtract.
   * - ``trm_rma``
     - ``u_ordering.unfence_queue_q``
     - ``u_ordering.fenced_q``
     - 39.6
     - 35
     - The registered release clears one of 4,096 fenced bits in the same
       cycle as the fence and new-entry updates of the decision stage, so the
       decode of ``unfence_queue_q`` meets the rest of the fenced update.
   * - ``trm_rma``
     - ``u_frontend.u_fetch.f1_queue_q``
     - ``u_frontend.u_fetch.f2_count_q``
     - 38.5 as written
     - 37
     - Producer, fetch index and ring size are read out of 256 queues by
       ``f1_queue_q``, then the ring distance is subtracted and limited by
       room and credits in one cycle. Register the selected pointers before
       the count.
   * - ``trm_rma``
     - ``u_initiator.u_segment.local_q``
     - ``u_initiator.u_segment.remote_q``
     - 96.7 as written
     - 45
     - The segment length (room to the next 4 KB boundary of either address,
       or the remaining bytes) feeds the 64-bit address advance in one
       cycle.
   * - ``trm_frontend``
     - ``u_issue.issuable_q``
     - ``state_q``
     - -2.2 as written
     - 37
     - The queue events that leave the 256-queue issue pick (``event_take``,
       ``event_queue``) update the queue state in the same cycle. Register
       them before the state update.
   * - ``trm_frontend``
     - ``u_issue.b_queue_q``
     - ``u_issue.posts_q``
     - 46.1
     - 40
     - Each of the 256 post counts compares its queue with ``b_queue_q`` and
       steps up or down in the same cycle.
   * - ``trm_event``
     - ``s2_slot_q``
     - ``u_out.storage_q``
     - 36.2
     - 44
     - The host line address is added from the ring base and the slot and
       written into the output queue in the same cycle.
   * - ``trm_event``
     - ``u_ring`` row select
     - ``fwd_row_q``
     - 64.5
     - 45
     - The ring RAM read and its row select compute the next ring state for
       the forwarding register in one cycle.
   * - ``trm_ordering``
     - ``trk_cpl_i``
     - ``release_q``
     - 57.5 as written
     - 17
     - The completion input reaches the release register through the
       parking slots. It has the 30% input budget only when the unit is run
       alone, and is not near the clock in the block.
   * - ``trm_ordering``
     - ``table_known_q``
     - ``fenced_q``
     - 82.3
     - 50
     - The choice of table data (forwarded, read or zero) steers the count
       subtract and busy test into the 4,096 fenced bits.
   * - ``trm_host_port``
     - ``u_read.head_id_q``
     - ``u_read.count_q``
     - 77.0
     - 42
     - Each client's last-beat flag is read by its head ID out of 256 entries
       and decides the count update in the same cycle.

Notes from synthesis
--------------------

Three reads can pass the end of an array whose depth is not a power of two:
``trm_fifo`` at depths 3 and 5, and the row select of a one-row
``trm_ram_1r1w``. Simulation gives x there, and the netlist any value, so a
test never sees what the netlist does at those addresses.

Not run
-------

Hold, the fast corner, layout and the equivalence check of the netlist have
not been run. The static slack uses an ideal clock, so clock skew and the
clock gates' insertion delay are not in it.

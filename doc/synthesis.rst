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
``make synth-trm_counter``. The libraries are taken from the platform in
``$FLOW_HOME``, which must be set. The runs take ``JOBS`` threads each, and
run one after another. With three threads on a machine busy with other
work, the eleven units took 15 minutes together, and the block took 11 to
16 minutes.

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
   * - ``reset.txt``
     - the four latest paths to reset pins, each in full
   * - ``estimate.txt``
     - the latest paths under the layout estimate, and the largest operators
   * - ``cells.txt``, ``area.txt``
     - cell usage and area
   * - ``memories.txt``
     - arrays that were built from flip-flops
   * - ``commit.txt``
     - the commit of the run, and any local change to the sources, the
       constraints or the synthesis script
   * - ``design_rules.txt``
     - nets over the slew, capacitance and fan-out limits
   * - ``<top>.v``
     - the netlist

The synthesis tool and its version are named in the tools README. The script
that this target runs lies beside it.

``make synth-table`` enters the figures of the last runs in the results
table below, replacing the rows of every unit and the block. To enter only
some of them, name them, for example ``make synth-table
SYN_TABLE_TOPS="trm_tracker trm_event"``. A run with local changes is
refused, so that every row names the commit that it was taken at. The text
around the table is not rewritten, so you check it against the new rows.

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

The reset pins of the registers carry no exception. In the block, the reset
release leaves the second register of the reset synchronizer on ``clk_i``
and reaches every reset pin through the reset net, so recovery and removal
are timed there like any other path. A unit synthesized alone takes its
reset at ``rst_ni``, whose false path covers its reset pins, so these are
timed only in the block and in layout, where the layout constraints give
``rst_ni`` the budgets of a data input.

Synthesis times setup and recovery but not hold or removal, so the minimum
delays and removal are checked in layout. Synthesis leaves the buffer tree
of the reset net to layout and counts that net as buffered when it times
recovery. The latest recovery paths of a run are in ``reset.txt``, which
reports no path for a unit alone.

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

Every row comes from ``make synth`` at the commit in its last column.
Area is in square microns and includes the macros, whose number is given
beside it. Slack is in picoseconds. The column before the estimate counts
the endpoints within 200 ps of the clock (``margin.txt``).

.. list-table::
   :header-rows: 1

   * - Top
     - Cells
     - Registers
     - Area
     - Macros
     - Static slack
     - Failing endpoints
     - Endpoints under 200 ps
     - Estimate slack
     - Commit
   * - ``trm_ctrl``
     - 1,686
     - 270
     - 249
     - 0
     - 813.4
     - 0
     - 0
     - 846.9
     - ``68e1de7``
   * - ``trm_frontend``
     - 255,927
     - 45,474
     - 43,405
     - 22
     - 61.2
     - 0
     - 43
     - 2.3
     - ``68e1de7``
   * - ``trm_ordering``
     - 209,618
     - 43,474
     - 39,606
     - 32
     - 107.5
     - 0
     - 12
     - 15.6
     - ``68e1de7``
   * - ``trm_tracker``
     - 261,506
     - 71,358
     - 64,037
     - 9
     - 272.8
     - 0
     - 0
     - 0.3
     - ``68e1de7``
   * - ``trm_initiator``
     - 34,813
     - 8,304
     - 8,351
     - 17
     - 228.5
     - 0
     - 0
     - 25.9
     - ``68e1de7``
   * - ``trm_target_frontend``
     - 47,962
     - 11,268
     - 34,109
     - 8
     - 141.1
     - 0
     - 5
     - 94.9
     - ``68e1de7``
   * - ``trm_target_memory``
     - 91,413
     - 22,696
     - 40,573
     - 10
     - 10.3
     - 0
     - 37
     - 3.7
     - ``68e1de7``
   * - ``trm_atomic``
     - 150,682
     - 31,248
     - 24,030
     - 10
     - 210.6
     - 0
     - 0
     - 62.8
     - ``68e1de7``
   * - ``trm_counter``
     - 424,072
     - 75,141
     - 109,690
     - 184
     - 184.6
     - 0
     - 15
     - 33.1
     - ``68e1de7``
   * - ``trm_event``
     - 103,618
     - 20,607
     - 16,853
     - 1
     - 201.3
     - 0
     - 0
     - 87.4
     - ``68e1de7``
   * - ``trm_host_port``
     - 166,291
     - 42,684
     - 46,021
     - 8
     - 170.7
     - 0
     - 1
     - 101.1
     - ``68e1de7``
   * - ``trm_rma``
     - 1,725,953
     - 366,434
     - 424,637
     - 301
     - 51.7
     - 0
     - 625
     - 63.0
     - ``68e1de7``

The block meets 2.5 ns by 51.7 ps at ``68e1de7``. Its reset release is
timed from the reset synchronizer's second register
(``u_rst_sync.stage_q[1]``) through the reset net to every reset pin, and
its latest recovery path meets the clock by 2,107.0 ps. At ``68e1de7`` every
unit meets 2.5 ns alone. The front end, the ordering unit, the target front
end, the target memory engine, the counter unit and the host port meet it by
less than 200 ps, and the control unit, tracker, initiator, atomic unit and
event unit keep 200 ps. The known issues list each unit short of the margin.
The front end missed 2.5 ns by 47.2 ps at
``15b8dbd`` on paths from its clock enable input, and the counter unit met it
by 139.7 ps there, with few changes to either since, which shows how far the
slack of these units moves between runs.

Paths changed for margin
------------------------

Static slack has no wires, no clock skew and no clock gate delay, so a path
of a unit that meets the clock alone by less than 200 ps is taken as a
layout risk. These changes were made in the event, counter, initiator,
atomic and target memory units. Each slack before is that of ``make synth-<unit>``, or of
``make synth-trm_rma`` where the block is named, on the version just before
the change, and the slacks after are in the results above. Because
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
   * - ``trm_target_memory``
     - ``u_put.u_fill.u_put_fifo.read_ptr_q`` to
       ``u_put.u_burst.u_write_seg_fifo.storage_q``
     - 24.4
     - A buffered segment waits one cycle in a register (``pend_seg_q``)
       before it enters the lock and write segment queues, so the last beat
       test no longer drives their selects in the same cycle.
   * - ``trm_target_memory``
     - ``clk_en_i`` through the write request handshake to
       ``u_put.u_resp.u_free_seg_fifo`` ready and count
     - 33.9
     - Burst requests wait in a two-entry queue (``u_req_fifo``) with their
       stream work, and a burst loads on that queue's registered ready, so
       the handshake of the cycle no longer reaches the burst load or the
       free segment queue.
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
     - The count add is built as carry-select blocks whose halves are
       chosen by the carry of the block below, and the run queue's head and
       one more release output entry are registered, so the unit meets
       2.5 ns alone by 315.8 ps (``make synth-trm_counter`` at ``173c738``).
   * - ``trm_initiator``
     - ``u_segment.local_q``, ``remote_q`` and ``kind_q`` to the address
       registers of ``u_segment``
     - 100.5 in the block, 138.4 alone
     - The room of the segment and its last-segment flag are registers
       (``room_q``, ``seg_last_q``) set a cycle ahead. At the work they come
       from the work's page offsets and length, and on a move from the
       offsets before it: the next room of a get is the distance between
       its two page offsets, and that of a put is a whole page. The compare
       no longer reaches the enables of the address registers. The
       increment of the high 48 address bits is made as two halves with a
       carry select.
   * - ``trm_initiator``
     - ``u_read.seg_q`` to ``u_read.page_next_q``
     - 79.2
     - The increment of the local page number is made as two 26-bit
       halves with a carry select.
   * - ``trm_initiator``
     - ``work_i`` to ``u_tx_skid.main_data_q`` and ``u_segment.seg_last_q``
     - 140.4
     - An inline put and an atomic that leave directly are told apart by one
       opcode compare, with the inline lanes rotated beside it. The first
       segment's two last-segment compares, against the local and the
       remote room, are made beside the offset compare that selects one.
   * - ``trm_atomic``
     - ``u_lines.issued_line_q`` (merged with ``u_exec.e0_q``) through the
       victim check to ``u_lookup.s1_line_q`` and the wait storage read
     - 158.9
     - The issued line is kept one-hot from the decide stage
       (``issued_lines_q``), an issue on the victim is noted in a register
       of its own (``victim_issued_q``), and entries that wait for a victim
       replay on the victim of the cycle before (``victim_ready_q``). A
       replay that finds no victim waits again, as before.
   * - ``trm_atomic``
     - ``u_lock`` writer ``head_bucket_q`` to ``u_lock.u_tickets.count_q``
     - 171.9 alone, 195.8 in the block
     - The writers are held from a registered flag that is set while any
       bucket holds 252 tickets or more (``near_full_q``), in place of a
       compare of the head bucket's count against 254. The count select no
       longer lies between the head bucket and the take, and a bucket can
       hold two tickets fewer before its writers wait.
   * - ``trm_atomic``
     - ``u_exec.u_alu.out_valid_q`` to ``u_exec.u_fpadd.s1_shift_q``
     - 152.7
     - A result forwarded from writeback is taken from the unit that the
       issue history names (``e0_fwd_float_q``), not through the writeback
       select, which fans out from the result valid. This path came up
       after the change above.

The counter's count update has no endpoint within 200 ps of the clock at
``15b8dbd``. A written-out parallel-prefix carry network on that path was
rebuilt by synthesis as a ripple, because synthesis builds an add only as
fast as its estimate needs.

The initiator's direct packet path, from ``work_i`` through the opcode
compare and the load of the 600-bit output register, keeps its margin only
by the draw. It starts at the 30% input budget and ends behind a wide
enable, and its slack moved by about 200 ps between netlists of the same
structure, so a change elsewhere in the initiator can bring it under 200 ps
again. A register ahead of the output would cost a cycle of the fence
latency, which has no cycle to spare.

Paths at the edge
-----------------

The worst endpoint of every run that has endpoints within 200 ps of the
clock, at the commit of its row in the results.

.. list-table::
   :header-rows: 1

   * - Run
     - Start
     - Worst end
     - Slack
     - Endpoints under 200 ps
   * - ``trm_frontend``
     - ``u_issue.giveback_queue_q[1]``
     - ``u_issue.b_epoch_q[1]``
     - 61.2
     - 43
   * - ``trm_ordering``
     - ``u_counts.retired_known_q``
     - ``u_park.count_q[119]``
     - 107.5
     - 12
   * - ``trm_target_frontend``
     - ``u_check.lookup_addr_q[12]``
     - ``u_check.entry_last_q[62]``
     - 155.4
     - 2
   * - ``trm_target_memory``
     - ``u_put.u_resp.u_done_fifo.head_q``
     - ``u_put.u_resp.u_done_fifo.ready_q``
     - 51.1
     - 38
   * - ``trm_counter``
     - ``u_slots.pick_queue_q[5]``
     - ``u_slots.next_q[2660]``
     - 94.2
     - 922
   * - ``trm_rma``
     - ``u_counter.u_slots.return_q[1]``
     - ``u_counter.u_slots.next_q[91]``
     - 53.2
     - 1,625

In the block, 1,529 of the endpoints under 200 ps lie in the counter unit,
63 in the ordering unit and 33 in the front end. Of the ordering unit's, 53
are the counter output's spill register, reached from the counter unit's
ready.

Notes from synthesis
--------------------

In the block at ``15b8dbd``, ten reads can pass the end of an array whose
depth is not a power of two: the storage read of ``trm_fifo`` at depths 3,
5, 6, 176, 184 and 200, the row select of a one-row ``trm_ram_1p`` and
``trm_ram_1r1w``, and the write row and write data selects of a one-row
``trm_ram_banked``. Simulation gives x there, and the netlist any value, so
a test never sees what the netlist does at those addresses.

Not run
-------

Hold and the fast corner are checked in layout, unit by unit, as described
in Layout. The static slack of the block uses an ideal clock, so clock skew
and the clock gates' insertion delay are not in it, and the block is not
laid out whole. Removal at the block's reset pins, and recovery through a
built reset tree, are therefore checked only in the layouts of single
units.

Mutation check
==============

The mutation check measures whether the tests notice a fault in the RTL. Each
row of the table below is a deliberate test bug: one line of a unit's RTL with
one small change. The change is applied to a copy of the repository, never to
the design itself, and the row's test is run on that copy. A row is killed when
its test fails, an assertion fires or the testbench's cycle watchdog stops the
run. A row survives when its test still passes.

Running the check
-----------------

Run ``make mutants``. It first runs every unit's own tests on an unchanged
copy. The rows of a unit whose own tests do not all pass yet are skipped, so a
unit's rows join the check in the change where its tests first pass. Every
other row is then copied to ``build/mutants/<ID>``, changed and run, up to
``JOBS`` at a time, and one line is printed per row as it finishes.

=================  ==========================================================
Result             Meaning
=================  ==========================================================
killed             The test failed on the mutant
survived           The test passed on the mutant
equivalent         The test passed, and the row's committed proof passed
waived             The test passed, and the row is waived below
no build           The mutant did not compile, so the row must be replaced
time-out           The run hit its wall-clock limit, which is no kill
line gone          The old text is no longer in the file
not run            The test fails on the unchanged design or is in no list
skipped            The unit's own tests do not all pass yet
=================  ==========================================================

A test fails when it reports a line that begins with ``FAIL``, when an
assertion fires, when the simulator exits with an error at run time, or when
the testbench's cycle watchdog stops it. Each mutant run is limited to 300
seconds of wall-clock time. The target fails when a row of a joined unit
survives, and when a row cannot be decided (no build, time-out, line gone or
not run). A run of ``python3 dv/mutants/run.py --record`` also writes each
result into the Result column of this document, and you can name rows to run
only those.

Where a row has moved, the check finds the one line in the same file that
holds the old text. A row whose line is gone or whose change does not build is
moved to the removed rows with ``draw.py --remove ID --reason``, and a new row
is drawn for it with ``--unit`` and ``--kind``. A row that survives gets a new test, or a proof that
the mutant is equivalent, kept as a script and listed under the equivalent
rows. At most two rows may be waived, each with its reason.

Drawing rows
------------

``dv/mutants/draw.py`` takes the candidate lines from the units' RTL at a
commit. A candidate is an executable line of ``rtl/units/<unit>/*.sv``:
an assignment, the first line of a statement that spans several lines, an
``if`` or ``case`` condition, or a ``return``. Package files, comments,
declarations, port lists, instance connections, assertion macros, regions of
``ifndef SYNTHESIS``, the heads of ``always`` blocks and loops, and the reset
test of each flop are left out, and so is a line whose text appears more than
once in its file, because the check could not find it again after an edit. A
line is control when it is a condition, when the name of its target holds a
word such as valid, ready, state, count, enable, busy or error, or when it
assigns a comparison, a one-bit constant or a step of one. Every other line is
data.

The rows are shared out over the units in proportion to their candidate lines,
with at least one row a unit, and half of them are control lines. ``shuf``
orders the candidates with the committed random source
``dv/mutants/random_source.bin``, and the first lines that fit the shares are
taken. Each line's operator, and its site where it applies more than once, is
picked from a hash of the random source and the line, so the draw gives the
same rows whenever it is run on the same commit. Run ``draw.py`` alone to see
the candidates and the next draw, ``draw.py --add N`` to append N rows, and
``draw.py --check`` to redraw every recorded draw and compare it with the
table. Existing rows are never rewritten.

.. list-table:: Operators
   :header-rows: 1
   :widths: 16 84

   * - Operator
     - Change
   * - eq-to-ne
     - ``==`` becomes ``!=``
   * - ne-to-eq
     - ``!=`` becomes ``==``
   * - and-to-or
     - ``&&`` becomes ``||``
   * - or-to-and
     - ``||`` becomes ``&&``
   * - lt-to-le
     - ``<`` becomes ``<=``
   * - le-to-lt
     - ``<=`` as a comparison becomes ``<``
   * - gt-to-ge
     - ``>`` becomes ``>=``
   * - ge-to-gt
     - ``>=`` becomes ``>``
   * - add-to-sub
     - binary ``+`` becomes ``-``
   * - sub-to-add
     - binary ``-`` becomes ``+``
   * - bitand-to-bitor
     - binary ``&`` becomes ``|``
   * - bitor-to-bitand
     - binary ``|`` becomes ``&``
   * - drop-not
     - a logical ``!`` is removed
   * - drop-invert
     - a bitwise ``~`` is removed
   * - flip-constant
     - ``1'b0``, ``1'b1``, ``'0`` or ``'1`` takes the other value
   * - off-by-one
     - a number other than a width or a bit index is one higher, or one lower at its maximum
   * - swap-arms
     - the two arms of a ``?:`` change places
   * - negate-if
     - the condition of an ``if`` is inverted
   * - hold-value
     - a nonblocking assignment keeps the register's old value

Draws
-----

.. list-table:: Draws
   :header-rows: 1
   :widths: 30 70

   * - Rows
     - Commit
   * - M01 to M30
     - 076a7875ea54a960ca76da0dca39b636f53b4aa0
   * - M31 (trm_ordering, data)
     - e4894c93ec2b79fde1113e2c39040be3ffc55257
   * - M32 (trm_counter, control)
     - 82259555368fd447ee569d6b6bfbd80d5546af4a
   * - M33 (trm_counter, data)
     - 82259555368fd447ee569d6b6bfbd80d5546af4a
   * - M34 (trm_atomic, data)
     - 13a32850393b01230db9ae87bc2c380efd7f95ed
   * - M35 (trm_event, data)
     - c7baba0903fd0da5535c5d6d555120e643455f68
   * - M36 (trm_frontend, control)
     - 8011450a800b6fdedc96fedeb92b21175313c288
   * - M37 (trm_ordering, control)
     - e23169eda683477c57c05ec8a49c174ecb2bfa70
   * - M38 (trm_target_memory, control)
     - e23169eda683477c57c05ec8a49c174ecb2bfa70
   * - M39 (trm_target_memory, control)
     - e23169eda683477c57c05ec8a49c174ecb2bfa70
   * - M40 (trm_target_memory, data)
     - e23169eda683477c57c05ec8a49c174ecb2bfa70
   * - M41 (trm_counter, control)
     - e23169eda683477c57c05ec8a49c174ecb2bfa70
   * - M42 (trm_counter, data)
     - e23169eda683477c57c05ec8a49c174ecb2bfa70

Rows
----

Every row below is a deliberate test bug. It is applied only to a copy of the
repository while the check runs, and none of them is in the design.

The Result column was last written by a run at commit 3a98492.

.. list-table:: Mutants, M01 to M30 from commit 076a7875ea54, M31 from commit e4894c93ec2b, M32 from commit 82259555368f, M33 from commit 82259555368f, M34 from commit 13a32850393b, M35 from commit c7baba0903fd, M36 from commit 8011450a800b, M37 from commit e23169eda683, M38 from commit e23169eda683, M39 from commit e23169eda683, M40 from commit e23169eda683, M41 from commit e23169eda683, M42 from commit e23169eda683
   :header-rows: 1
   :widths: 4 10 22 4 6 10 40 40 14 12

   * - ID
     - Unit
     - File
     - Line
     - Class
     - Operator
     - Old text
     - New text
     - Test
     - Result
   * - M04
     - trm_ctrl
     - ``rtl/units/trm_ctrl/trm_ctrl.sv``
     - 136
     - data
     - hold-value
     - ``access_q.wdata  <= '0;``
     - ``access_q.wdata  <= access_q.wdata;``
     - trm_ctrl_regs
     - waived
   * - M05
     - trm_ctrl
     - ``rtl/units/trm_ctrl/trm_ctrl.sv``
     - 440
     - control
     - add-to-sub
     - ``if (idle_count_q[unit] + 1'b1 >= idle_limit_q) begin``
     - ``if (idle_count_q[unit] - 1'b1 >= idle_limit_q) begin``
     - trm_ctrl_regs
     - killed
   * - M07
     - trm_event
     - ``rtl/units/trm_event/trm_event.sv``
     - 399
     - data
     - flip-constant
     - ``rsp_d.rdata = '0;``
     - ``rsp_d.rdata = '1;``
     - trm_event_random
     - killed
   * - M08
     - trm_event
     - ``rtl/units/trm_event/trm_event.sv``
     - 427
     - control
     - drop-not
     - ``if (s1_op_q.wdata[0] && !s1_enabled_q) begin``
     - ``if (s1_op_q.wdata[0] && s1_enabled_q) begin``
     - trm_event_random
     - killed
   * - M10
     - trm_frontend
     - ``rtl/units/trm_frontend/trm_frontend_fetch.sv``
     - 183
     - data
     - sub-to-add
     - ``assign f1_to_end = f1_ring_commands - (RingIndexW + 1)'(f1_pos);``
     - ``assign f1_to_end = f1_ring_commands + (RingIndexW + 1)'(f1_pos);``
     - trm_frontend_small
     - killed
   * - M11
     - trm_frontend
     - ``rtl/units/trm_frontend/trm_frontend_fetch.sv``
     - 198
     - control
     - flip-constant
     - ``f2_valid_q <= 1'b0;``
     - ``f2_valid_q <= 1'b1;``
     - trm_frontend_small
     - killed
   * - M12
     - trm_frontend
     - ``rtl/units/trm_frontend/trm_frontend_fetch.sv``
     - 251
     - control
     - hold-value
     - ``f3_count_q <= f2_count_q;``
     - ``f3_count_q <= f3_count_q;``
     - trm_frontend_small
     - killed
   * - M13
     - trm_frontend
     - ``rtl/units/trm_frontend/trm_frontend_fetch.sv``
     - 270
     - data
     - hold-value
     - ``reads_q[queue] <= '0;``
     - ``reads_q[queue] <= reads_q[queue];``
     - trm_frontend_small
     - killed
   * - M14
     - trm_host_port
     - ``rtl/units/trm_host_port/trm_host_port.sv``
     - 99
     - control
     - flip-constant
     - ``active_q <= 1'b0;``
     - ``active_q <= 1'b1;``
     - trm_host_port_random
     - killed
   * - M15
     - trm_host_port
     - ``rtl/units/trm_host_port/trm_host_port_write.sv``
     - 304
     - data
     - hold-value
     - ``w_beat_q  <= '0;``
     - ``w_beat_q  <= w_beat_q;``
     - trm_host_port_random
     - killed
   * - M16
     - trm_initiator
     - ``rtl/units/trm_initiator/trm_initiator_build.sv``
     - 209
     - data
     - hold-value
     - ``prev_q <= src_data_i.data;``
     - ``prev_q <= prev_q;``
     - trm_initiator_random
     - killed
   * - M17
     - trm_initiator
     - ``rtl/units/trm_initiator/trm_initiator_read.sv``
     - 76
     - control
     - and-to-or
     - ``assign reads_left = seg_valid_q && (issued_q != src_beats);``
     - ``assign reads_left = seg_valid_q || (issued_q != src_beats);``
     - trm_initiator_random
     - killed
   * - M19
     - trm_ordering
     - ``rtl/units/trm_ordering/trm_ordering_counts.sv``
     - 182
     - data
     - hold-value
     - ``c1_entry_q   <= retire_entry_i;``
     - ``c1_entry_q   <= c1_entry_q;``
     - ord_random_small
     - killed
   * - M21
     - trm_target_frontend
     - ``rtl/units/trm_target_frontend/trm_target_frontend.sv``
     - 106
     - control
     - negate-if
     - ``end else if (header_take) begin``
     - ``end else if (!(header_take)) begin``
     - trm_target_frontend_rate
     - killed
   * - M22
     - trm_target_frontend
     - ``rtl/units/trm_target_frontend/trm_target_frontend_check.sv``
     - 135
     - data
     - hold-value
     - ``entry_info_q <= lookup_info_q;``
     - ``entry_info_q <= entry_info_q;``
     - trm_target_frontend_random
     - killed
   * - M23
     - trm_target_memory
     - ``rtl/units/trm_target_memory/trm_target_memory.sv``
     - 470
     - control
     - hold-value
     - ``in_flight_q <= in_flight_d;``
     - ``in_flight_q <= in_flight_q;``
     - trm_target_memory_random
     - killed
   * - M24
     - trm_target_memory
     - ``rtl/units/trm_target_memory/trm_target_memory_get.sv``
     - 219
     - data
     - flip-constant
     - ``assign hi_data = data_fire ? rd_data_i.data : '0;``
     - ``assign hi_data = data_fire ? rd_data_i.data : '1;``
     - trm_target_memory_random
     - waived
   * - M28
     - trm_tracker
     - ``rtl/units/trm_tracker/trm_tracker.sv``
     - 465
     - data
     - hold-value
     - ``bypass_q <= progress_wdata;``
     - ``bypass_q <= bypass_q;``
     - trk_random_small
     - killed
   * - M29
     - trm_tracker
     - ``rtl/units/trm_tracker/trm_tracker_map.sv``
     - 237
     - control
     - and-to-or
     - ``assign lookup_read = lookup_cleared_q && ram_rdata[lookup_bit_q];``
     - ``assign lookup_read = lookup_cleared_q || ram_rdata[lookup_bit_q];``
     - trk_random_small
     - killed
   * - M30
     - trm_tracker
     - ``rtl/units/trm_tracker/trm_tracker_tags.sv``
     - 66
     - control
     - add-to-sub
     - ``fresh_d = fresh_q + 1'b1;``
     - ``fresh_d = fresh_q - 1'b1;``
     - trk_random_small
     - killed
   * - M31
     - trm_ordering
     - ``rtl/units/trm_ordering/trm_ordering_counts.sv``
     - 173
     - data
     - hold-value
     - ``c1_known_q <= retired_written_q[retire_queue_i];``
     - ``c1_known_q <= c1_known_q;``
     - ord_random_small
     - killed
   * - M34
     - trm_atomic
     - ``rtl/units/trm_atomic/trm_atomic_wait.sv``
     - 165
     - data
     - hold-value
     - ``reason_q[return_entry_i] <= return_reason_i;``
     - ``reason_q[return_entry_i] <= reason_q[return_entry_i];``
     - trm_atomic_pipe_lock_small
     -
   * - M35
     - trm_event
     - ``rtl/units/trm_event/trm_event_irq.sv``
     - 105
     - data
     - flip-constant
     - ``irq_q <= '0;``
     - ``irq_q <= '1;``
     - trm_event_random
     - killed
   * - M36
     - trm_frontend
     - ``rtl/units/trm_frontend/trm_frontend_issue.sv``
     - 254
     - control
     - negate-if
     - ``if (take_queue) begin``
     - ``if (!(take_queue)) begin``
     - trm_frontend_small
     -
   * - M37
     - trm_ordering
     - ``rtl/units/trm_ordering/trm_ordering_posts.sv``
     - 219
     - control
     - negate-if
     - ``if (once_leave_i) begin``
     - ``if (!(once_leave_i)) begin``
     - ord_random_small
     -
   * - M38
     - trm_target_memory
     - ``rtl/units/trm_target_memory/trm_target_memory_put_fill.sv``
     - 194
     - control
     - and-to-or
     - ``pend_lock_q <= !seg_poisoned && !seg_malformed;``
     - ``pend_lock_q <= !seg_poisoned || !seg_malformed;``
     - trm_target_memory_random
     -
   * - M39
     - trm_target_memory
     - ``rtl/units/trm_target_memory/trm_target_memory_put_resp.sv``
     - 110
     - control
     - negate-if
     - ``end else if (seg_alloc_i && fresh_seg_left) begin``
     - ``end else if (!(seg_alloc_i && fresh_seg_left)) begin``
     - trm_target_memory_random
     -
   * - M40
     - trm_target_memory
     - ``rtl/units/trm_target_memory/trm_target_memory_beat_ram.sv``
     - 168
     - data
     - hold-value
     - ``held_data_q <= held_data;``
     - ``held_data_q <= held_data_q;``
     - trm_target_memory_random
     -
   * - M41
     - trm_counter
     - ``rtl/units/trm_counter/trm_counter.sv``
     - 820
     - control
     - drop-not
     - ``assign idle_o = !reg_pending_q && !rsp_valid_q && !s0_valid_q && !s1_valid_q && !s2_valid_q``
     - ``assign idle_o = !reg_pending_q && rsp_valid_q && !s0_valid_q && !s1_valid_q && !s2_valid_q``
     - trm_counter_random
     -
   * - M42
     - trm_counter
     - ``rtl/units/trm_counter/trm_counter_engine.sv``
     - 202
     - data
     - hold-value
     - ``compare_threshold_q <= word_rdata_i.threshold;``
     - ``compare_threshold_q <= compare_threshold_q;``
     - trm_counter_random
     -

Waived rows
-----------

A waived row survives its test because its change is not a fault of the
block.

.. list-table:: Waived rows
   :header-rows: 1
   :widths: 6 94

   * - ID
     - Reason
   * - M04
     - The change leaves the data of the last write in the write data field of
       a read request on the register bus. The register bus contract
       (microarchitecture, Unit streams) says that the write data of a read
       request is ignored, and every register write of the control unit
       itself is qualified by the write bit, so no unit may act on the field.
       Keeping the old data also saves toggling on the bus.
   * - M24
     - The change puts all ones instead of zero into the high half of the
       rotation window on the flush step of a get segment. Those bytes reach
       only lanes outside the segment's keep: the lanes after its last byte in
       its last output beat and, through the saved previous beat, the lanes
       before the first byte of the next segment. The get path forces every
       lane outside keep to zero before its output FIFO, so the payload is
       unchanged for every segment that keeps to the packet format (interface
       specification, Segmentation and payload), where a get is cut at every
       4 KB boundary of both addresses. Only a segment that breaks that rule
       could bring such a lane inside keep, and the target front end refuses
       every such get with ``BAD_REQUEST`` before it reaches the get path, so
       the malformed-request test (``malformed_requests``) cannot reach the
       row either. An equivalence proof would need the rule as an assumption
       on the request stream. Without it, eqy at the ports of
       ``trm_target_memory`` proves every partition but the internal read
       data, which differs in the masked lanes by design.

Equivalent rows
---------------

Each proof is a committed command that ``make mutants`` runs when its row
survives. ``dv/mutants/prove.py`` applies the row to a copy of its file and
compares the two designs with eqy at the ports of the named module, after
flattening and constant propagation. It passes only when eqy proves every
partition equivalent.

.. list-table:: Equivalent rows
   :header-rows: 1
   :widths: 6 40 54

   * - ID
     - Proof
     - Reason

Removed rows
------------

.. list-table:: Removed rows
   :header-rows: 1
   :widths: 6 24 28 28 14

   * - ID
     - File
     - Old text
     - New text
     - Reason
   * - M20
     - ``rtl/units/trm_ordering/trm_ordering_park.sv``
     - ``succ_q <= '0;``
     - ``succ_q <= succ_q;``
     - line gone at commit e4894c93ec2b
   * - M02
     - ``rtl/units/trm_counter/trm_counter.sv``
     - ``assign source_request[0] = cpl_valid_i && cpl_counted && !reg_pending_q && active_q;``
     - ``assign source_request[0] = cpl_valid_i && cpl_counted && reg_pending_q && active_q;``
     - line gone at commit 82259555368f
   * - M03
     - ``rtl/units/trm_counter/trm_counter.sv``
     - ``assign release_o = '0;``
     - ``assign release_o = '1;``
     - line gone at commit 82259555368f
   * - M01
     - ``rtl/units/trm_atomic/trm_atomic.sv``
     - ``assign line_addr[i] = '0;``
     - ``assign line_addr[i] = '1;``
     - line gone at commit 13a32850393b
   * - M06
     - ``rtl/units/trm_event/trm_event.sv``
     - ``s1_fields_q.dest <= cpl_i.dest;``
     - ``s1_fields_q.dest <= s1_fields_q.dest;``
     - line gone at commit c7baba0903fd
   * - M09
     - ``rtl/units/trm_frontend/trm_frontend_decode.sv``
     - ``if (triggered && !bad) begin``
     - ``if (triggered && bad) begin``
     - line gone at commit 8011450a800b
   * - M18
     - ``rtl/units/trm_ordering/trm_ordering.sv``
     - ``end else if (take_new) begin``
     - ``end else if (!(take_new)) begin``
     - line gone at commit e23169eda683
   * - M25
     - ``rtl/units/trm_target_memory/trm_target_memory_put.sv``
     - ``locks_out_q <= '0;``
     - ``locks_out_q <= '1;``
     - line gone at commit e23169eda683
   * - M26
     - ``rtl/units/trm_target_memory/trm_target_memory_put.sv``
     - ``end else if (stream_skip) begin``
     - ``end else if (!(stream_skip)) begin``
     - line gone at commit e23169eda683
   * - M27
     - ``rtl/units/trm_target_memory/trm_target_memory_put.sv``
     - ``seg_signal_q[s] <= wseg.signal;``
     - ``seg_signal_q[s] <= seg_signal_q[s];``
     - line gone at commit e23169eda683
   * - M32
     - ``rtl/units/trm_counter/trm_counter_release.sv``
     - ``fresh_q <= fresh_q + 1'b1;``
     - ``fresh_q <= fresh_q + 1'b0;``
     - line gone at commit e23169eda683
   * - M33
     - ``rtl/units/trm_counter/trm_counter_engine.sv``
     - ``run_index_q <= run_queue_index;``
     - ``run_index_q <= run_index_q;``
     - line gone at commit e23169eda683

Tahiti-RMA interface specification
==================================

Tahiti-RMA moves data between the host memories of network nodes without the
remote processor taking part. Software on a node writes 64-byte commands into
host rings and rings a doorbell. The engine fetches the commands, reads the
source data from host memory over its AXI4 master and sends packets on the
request channel. The engine of the destination node checks each request
against its memory-region table, writes or reads its own host memory and
answers on the response channel. Completions update counters and are reported
as events in host rings.

This document gives everything that you can see at the ports and registers. A
testbench written from it alone must be able to predict every packet, host
memory access that matters, completion, counter value and event.

All multi-byte fields are little-endian. Byte 0 of a 64-byte structure is in
bits 7:0 of the 512-bit beat that carries it. The package ``trm_pkg`` defines
every format below as a packed struct, with the same names.

Ports
-----

There is one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``, whose release is synchronized inside the block. All other ports are
synchronous to the rising edge of ``clk_i``.

.. list-table::
   :header-rows: 1

   * - Port group
     - Direction
     - Width
     - Use
   * - ``node_id_i``
     - in
     - 16
     - this engine's node number, static while out of reset
   * - ``s_axil_*``
     - AXI4-Lite slave
     - 24-bit address, 32-bit data
     - registers and doorbells
   * - ``m_axi_*``
     - AXI4 master
     - 64-bit address, 512-bit data, 8-bit ID
     - all host memory traffic
   * - ``m_axis_req_*``
     - AXI4-Stream out
     - 512-bit ``tdata``, ``tkeep``, ``tlast``, 16-bit ``tdest``, 1-bit ``tuser``
     - requests sent
   * - ``s_axis_req_*``
     - AXI4-Stream in
     - as above
     - requests received
   * - ``m_axis_rsp_*``
     - AXI4-Stream out
     - as above
     - responses sent
   * - ``s_axis_rsp_*``
     - AXI4-Stream in
     - as above
     - responses received
   * - ``fail_valid_i``, ``fail_ready_o``, ``fail_node_i``
     - valid/ready in
     - 16-bit node
     - the transport declares a node failed
   * - ``irq_o``
     - out
     - 256
     - one-cycle pulse per event-queue interrupt
   * - ``clk_en_o``
     - out
     - 10
     - per-unit clock enables, for the chip's clock controller

AXI signals not listed (lock, cache, prot, qos, region, user) are absent. The
master accepts read data of different IDs interleaved beat by beat. It always
issues INCR bursts (``awburst``/``arburst`` = 1) of full 64-byte
beats (``awsize``/``arsize`` = 6) with ``awlen``/``arlen`` of 0 to 3, and a
burst never crosses a 256-byte boundary. Write strobes select the bytes that
are written. The master accepts read data and write responses for different
IDs in any order, and it relies on the AXI rule that responses with one ID
return in issue order. From the second cycle after reset, ``m_axi_bready_o`` is
high in every cycle in which the host port's clock enable is high, so write
responses never wait on the engine.

On the four streams, ``tdest`` carries the destination node of the packet and
``tuser`` is the poison bit of the beat. Every beat is 64 bytes wide. The
first beat of a packet is its header and ``tlast`` marks its last beat.

The transport
~~~~~~~~~~~~~

The engine expects the following of the transport that connects it to the
fabric.

* Every packet is delivered exactly once, whole, to the node named in
  ``tdest``. Packets may be reordered in any way, within and across classes.
* Requests and responses travel in separate classes, so a blocked request
  channel never blocks responses.
* After the transport declares node N failed (``fail_valid_i`` with
  ``fail_node_i`` = N, held until ``fail_ready_o``), it discards every packet
  to N and delivers none from N. An engine may still send packets to N for
  operations issued before it accepted the notice, and the transport discards
  them. When N is reset and comes back, the declaration covers only N's
  previous session. The other engines keep N marked failed until software
  clears it with ``FAIL_CLEAR``.
* When the engine is reset, the transport's engine-side streams are reset with
  it. The transport drops any packet that was partly transferred on them and
  every packet that belongs to the engine's previous session, in both
  directions, before the engine leaves reset. The other engines are told that
  this node failed.

Registers
---------

The AXI4-Lite address space of 16 MB is split into windows of 1 MB selected by
address bits 23:20. Every register is 32 bits wide and must be accessed as a
whole word at a word-aligned address. Byte strobes other than ``4'b1111`` are
ignored for read-only registers and give undefined results elsewhere. A
write to a read-only register is answered OKAY and has no effect. An
access to an address that holds no register returns SLVERR, with read data of
zero, and has no effect. The block accepts one AXI4-Lite transaction at a
time and returns its response before it accepts the next.

.. list-table::
   :header-rows: 1

   * - Window
     - Base
     - Contents
   * - 0
     - ``0x000000``
     - global registers
   * - 1
     - ``0x100000``
     - doorbell pages, 4 KB per queue
   * - 2
     - ``0x200000``
     - queue configuration, 64 bytes per queue
   * - 3
     - ``0x300000``
     - memory-region table, 32 bytes per entry
   * - 4
     - ``0x400000``
     - counters, 16 bytes per counter
   * - 5
     - ``0x500000``
     - event queues, 64 bytes per event queue
   * - 6
     - ``0x600000``
     - request tracker and failed-node map
   * - 7
     - ``0x700000``
     - atomic unit
   * - 8
     - ``0x800000``
     - host memory port status
   * - 9
     - ``0x900000``
     - reserved for target memory engine status (no registers yet)
   * - 10
     - ``0xA00000``
     - ordering unit status

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - ``0x00``
     - ``ID``
     - RO
     - ``0x54524D41``
     - block identifier
   * - ``0x04``
     - ``VERSION``
     - RO
     - ``0x00010000``
     - major version in bits 31:16, minor in bits 15:0
   * - ``0x08``
     - ``NODE_ID``
     - RO
     - strap
     - ``node_id_i`` in bits 15:0
   * - ``0x0C``
     - ``CONFIG``
     - RO
     - build
     - log2 of the queue count in bits 3:0, log2 of the tag count in bits 7:4,
       log2 of the event-queue count in bits 11:8, log2 of the counter count
       in bits 15:12, log2 of the region count in bits 19:16
   * - ``0x10``
     - ``IDLE_LIMIT``
     - RW
     - 32
     - idle cycles before a unit's clock enable drops, 1 to 64 (values
       outside are clamped)
   * - ``0x14``
     - ``CLOCK_ENABLE``
     - RO
     - 
     - the ten unit clock enables, as on ``clk_en_o``
   * - ``0x18``
     - ``GATE_CONTROL``
     - RW
     - 1
     - bit 0: clock gating allowed. When 0 every enable stays high.
   * - ``0x1C``
     - ``UNIT_IDLE``
     - RO
     - 
     - the ten unit idle flags
   * - ``0x20``
     - ``ERR_STATUS``
     - RW1C
     - 0
     - bit 0: an error was captured. Bits 11:8 unit, bits 23:16 status code of
       the first error captured since the bit was cleared. Write 1 to bit 0 to
       clear.
   * - ``0x24``
     - ``ERR_INFO``
     - RO
     - 0
     - detail of the captured error, as the table of captured errors below
       gives it
   * - ``0x28``
     - ``ERR_COUNT``
     - RO
     - 0
     - errors reported since reset, saturating

The unit numbers used in ``CLOCK_ENABLE``, ``UNIT_IDLE``, ``ERR_STATUS`` and
``clk_en_o`` are: 0 command front end, 1 ordering unit, 2 request tracker,
3 initiator engine, 4 target front end, 5 target memory engine, 6 atomic unit,
7 counter unit, 8 event unit, 9 host memory port.

``ERR_STATUS`` captures, and ``ERR_COUNT`` counts, the errors below. When
several units report in one cycle, ``ERR_STATUS`` takes the lowest unit number
and ``ERR_COUNT`` counts each of them.

.. list-table::
   :header-rows: 1

   * - Error
     - Unit
     - Code
     - ``ERR_INFO``
   * - command fetch error
     - 0
     - ``FETCH``
     - queue number
   * - SLVERR or DECERR on a local get-data or fetched-value write
     - 2
     - ``LOCAL_WRITE``
     - the operation's packet tag (``tag`` field format)
   * - a response that matches no tracker entry
     - 2
     - ``MALFORMED``
     - the response's ``tag`` field
   * - a failure notice or ``FAIL_SET`` that finds operations to the node
       outstanding
     - 2
     - ``DEST_FAILED``
     - the node
   * - SLVERR or DECERR on a source read (the operation completes with
       ``POISON``)
     - 3
     - ``SOURCE_READ``
     - the operation's tag
   * - a request that fails a check at the target
     - 4
     - the request's status
     - ``src_node`` in bits 31:16, key index in bits 15:0
   * - SLVERR or DECERR on a target write or read
     - 5
     - ``TARGET_WRITE`` or ``TARGET_READ``
     - initiator node in bits 31:16, the request's ``tag`` in bits 15:0
   * - SLVERR or DECERR on an atomic fill or write-through
     - 6
     - ``ATOMIC_HOST``
     - the response slot
   * - SLVERR or DECERR on an event write
     - 8
     - ``LOCAL_WRITE``
     - event queue number

Malformed commands, poisoned payloads at the target, error answers of remote
targets and a ``FAIL_SET`` that finds nothing outstanding are not captured.

Queues and doorbells
~~~~~~~~~~~~~~~~~~~~

A queue is a ring of 2^SIZE commands of 64 bytes in host memory, starting at a
64-byte aligned base. The command with index I is at base + 64 x (I mod
2^SIZE). Indexes are 16 bits and wrap. You write commands at the producer
index and then write the new producer index to the queue's doorbell at
``0x100000 + 0x1000 x Q``. Only bits 15:0 of the write are used, and the other
offsets of the page are reserved. A doorbell write to a disabled queue is
ignored.

The engine fetches commands from the consumer index up to the producer index.
The consumer index counts the commands that have taken effect: issued, waiting
in a parking slot, completed at once (cancelled, malformed, a post with no
free trigger slot, a fence or a quiet with nothing to wait for), or, for a
counter command or post, passed to the counter unit. You may rewrite a slot
only once the consumer index has passed it. The engine may have read commands
beyond the consumer index and may read them again, so the consumer index can
lag the fetches by up to 16 commands.
The producer index must never run ahead of the consumer index by more than
2^SIZE. Reading a doorbell returns zero.

.. list-table::
   :header-rows: 1

   * - Offset (queue Q at ``0x200000 + 0x40 x Q``)
     - Name
     - Access
     - Reset
     - Contents
   * - ``0x00``
     - ``RING_BASE_LO``
     - RW
     - 0
     - ring base bits 31:6 (bits 5:0 read as zero)
   * - ``0x04``
     - ``RING_BASE_HI``
     - RW
     - 0
     - ring base bits 63:32
   * - ``0x08``
     - ``RING_SIZE``
     - RW
     - 0
     - log2 of the ring size in commands, 1 to 15
   * - ``0x0C``
     - ``CONTROL``
     - RW
     - 0
     - bit 0: enable. Bits 15:8: error event queue. A write is answered
       within K cycles (see Triggered operations).
   * - ``0x10``
     - ``PRODUCER``
     - RO
     - 0
     - last producer index written to the doorbell
   * - ``0x14``
     - ``CONSUMER``
     - RO
     - 0
     - index of the oldest command that has not taken effect
   * - ``0x18``
     - ``STATUS``
     - RO
     - 0
     - bits 1:0: state (0 disabled, 1 active, 2 draining, 3 error). Bit 8:
       commands buffered or in flight, and set in every read of the draining
       state.

Enable a queue by writing ``RING_BASE_*`` and ``RING_SIZE`` while it is
disabled, then setting ``CONTROL`` bit 0. Enabling a queue sets its producer
and consumer indexes to zero. Configuration writes to an enabled queue are
ignored, except to ``CONTROL``, and so is setting the enable bit of a queue
that is still draining. Clearing the enable bit starts a drain, which is
described under Queue disable.

Memory-region table
~~~~~~~~~~~~~~~~~~~

A remote key is a 32-bit value. Its bits 11:0 select an entry of the
4,096-entry memory-region table of the target, and its bits 31:12 must match
the entry's check value. In a build with fewer entries, a key index beyond the
table fails the key check.

.. list-table::
   :header-rows: 1

   * - Offset (entry E at ``0x300000 + 0x20 x E``)
     - Name
     - Access
     - Reset
     - Contents
   * - ``0x00``
     - ``CHECK``
     - RW
     - none
     - check value in bits 19:0
   * - ``0x04``
     - ``RIGHTS``
     - RW
     - bit 3 is 0, bits 2:0 none
     - bit 0 remote read, bit 1 remote write, bit 2 remote atomic, bit 3
       valid
   * - ``0x08``
     - ``BASE_LO``
     - RW
     - none
     - region base bits 31:0
   * - ``0x0C``
     - ``BASE_HI``
     - RW
     - none
     - region base bits 63:32
   * - ``0x10``
     - ``LENGTH_LO``
     - RW
     - none
     - region length in bytes, bits 31:0
   * - ``0x14``
     - ``LENGTH_HI``
     - RW
     - none
     - region length bits 63:32

Clear the valid bit before you change an entry and set it last. A request
that is checked while an entry changes sees either the old or the new value of
each register.

Reset clears the valid bit of every entry and leaves the other fields as they
were. You therefore write only the entries that you use, and every field of
such an entry must be written before its valid bit is set. A request whose key
selects an entry that has not been made valid since reset fails the key check
(``KEY``), from the first cycle in which the target takes requests. A read of a
field that has not been written since power-up returns an undefined value.

A register access to the table waits behind request checks for at most 4
cycles. A write reads its entry and writes it back in the next cycle, in which
no request header is taken, so its response comes as soon as that of a read.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset (counter C at ``0x400000 + 0x10 x C``)
     - Name
     - Access
     - Contents
   * - ``0x0``
     - ``SUCCESS_LO``
     - RW
     - success count bits 31:0
   * - ``0x4``
     - ``SUCCESS_HI``
     - RW
     - success count bits 63:32
   * - ``0x8``
     - ``FAILURE_LO``
     - RW
     - failure count bits 31:0
   * - ``0xC``
     - ``FAILURE_HI``
     - RW
     - failure count bits 63:32

Reading a ``_LO`` register returns the low half and captures the high half of
the same 64-bit value, which the next read of the matching ``_HI`` register
returns once. A ``_HI`` read without a preceding ``_LO`` read returns the
current high half. A register access is ordered after every counter update
that the counter unit accepted before it. Writing a ``_LO`` register holds the value, and writing the matching
``_HI`` register then stores the 64-bit value through the counter pipeline, as
a counter set would. A ``_HI`` write with no ``_LO`` write before it changes
only the high half. Triggered operations are not released by a register
write. Counter values are not reset. Software must set every counter it uses
after each reset.

Event queues
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset (event queue V at ``0x500000 + 0x40 x V``)
     - Name
     - Access
     - Reset
     - Contents
   * - ``0x00``
     - ``BASE_LO``
     - RW
     - none
     - ring base bits 31:6 (bits 5:0 read as zero)
   * - ``0x04``
     - ``BASE_HI``
     - RW
     - none
     - ring base bits 63:32
   * - ``0x08``
     - ``SIZE``
     - RW
     - 0
     - log2 of the ring size in events, 1 to 15
   * - ``0x0C``
     - ``CONSUMER``
     - RW
     - 0
     - index of the next event software will read (16 bits)
   * - ``0x10``
     - ``PRODUCER``
     - RO
     - 0
     - index of the next event the engine will write
   * - ``0x14``
     - ``THRESHOLD``
     - RW
     - 1
     - events that raise an interrupt at once, 1 to 65,535
   * - ``0x18``
     - ``HOLDOFF``
     - RW
     - 0
     - holdoff time in units of 256 cycles, 0 to 65,535
   * - ``0x1C``
     - ``CONTROL``
     - RW
     - 0
     - bit 0: enable. Bit 1: interrupts enabled.
   * - ``0x20``
     - ``OVERFLOW_COUNT``
     - RO
     - 0
     - events dropped because the ring was full, saturating. Cleared with the
       flag.
   * - ``0x24``
     - ``STATUS``
     - RW1C
     - 0
     - bit 0: overflow flag. Write 1 to clear the flag and the count.

Setting the enable bit sets the producer index to zero and the phase to 1.
``BASE`` and ``SIZE`` should only be changed while the queue is disabled. A
``CONTROL`` write that leaves both bits clear also clears the interrupt's
pending count and timer. An event for a disabled event queue is dropped and
not counted.

Request tracker
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset (``0x600000 +``)
     - Name
     - Access
     - Contents
   * - ``0x0000``
     - ``FAIL_SET``
     - WO
     - write a node number to mark it failed
   * - ``0x0004``
     - ``FAIL_CLEAR``
     - WO
     - write a node number to mark it live
   * - ``0x0008``
     - ``ACTIVE``
     - RO
     - tracker entries in use
   * - ``0x2000 + 4 x W``
     - ``FAIL_MAP``
     - RO
     - failed-node map, nodes 32W to 32W+31 in bits 0 to 31

The map has 2,048 ``FAIL_MAP`` words (W from 0 to 2,047), one bit for every
16-bit node number, in the full and the reduced configuration alike. Marking
a node failed through ``FAIL_SET`` has the same effect as a failure notice on
``fail_*``. Reading ``FAIL_SET`` or ``FAIL_CLEAR`` returns zero.
While a failure sweep runs, tracker register accesses wait until it ends
(about 2,048 cycles in the full configuration). Reset clears the map, so after
a reset you must mark again the nodes that you know to be failed. The clear
takes the first 2,048 cycles after reset in both configurations, whatever the
clock gating. A ``FAIL_SET``, ``FAIL_CLEAR`` or ``FAIL_MAP`` access or a
failure notice in that time waits until the clear ends, and operations
issued meanwhile find every node live.

Host memory port
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset (``0x800000 +``)
     - Name
     - Access
     - Contents
   * - ``0x00``
     - ``READS_OUTSTANDING``
     - RO
     - AXI reads issued and not yet returned whole
   * - ``0x04``
     - ``WRITES_OUTSTANDING``
     - RO
     - AXI writes issued and not yet answered
   * - ``0x08``
     - ``READ_ERRORS``
     - RO
     - read beats returned with SLVERR or DECERR, saturating
   * - ``0x0C``
     - ``WRITE_ERRORS``
     - RO
     - write bursts answered with SLVERR or DECERR, saturating

Writes to these registers are ignored.

Ordering unit
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset (``0xA00000 +``)
     - Name
     - Access
     - Contents
   * - ``0x0``
     - ``PARKED``
     - RO
     - parking slots in use
   * - ``0x4``
     - ``TRIGGER_FREE``
     - RO
     - free trigger slots as the ordering unit counts them

Atomic unit
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset (``0x700000 +``)
     - Name
     - Access
     - Contents
   * - ``0x0``
     - ``INVALIDATE``
     - RW
     - write 1 to bit 0 to invalidate every line that holds data or has a fill
       in flight. Bit 0 reads as 1 until each of those lines is invalidated.
   * - ``0x4``
     - ``STATUS``
     - RO
     - valid cache lines in bits 7:0, fills outstanding in bits 11:8

The atomic cache does not see stores by the host processors. When software
changes a word in host memory that remote atomics use, it must stop the
atomics on that word and wait for their responses, make its store, then
write ``INVALIDATE`` and wait for bit 0 to read 0 before atomics on the word
resume. A put or get whose data lands in a cached line needs no such step,
because the engine's own writes take the coherence interlock.

The write marks every line that holds data and every line whose fill has
been issued. Lines whose fill has not issued yet are not marked, because
their fills read host memory after the write. An atomic to a marked line
waits, and atomics to other lines go on, misses included, while fewer than
16 atomics wait in the unit (8 in the reduced configuration). Atomics arrive
in one stream, so once that many wait for a marked line, every later atomic
waits at the unit's input until the line is invalidated.

A marked line is invalidated only when every write-through of it has been
answered with its write response, no atomic on it is still in the pipeline,
and its fill, if one was in flight, has returned. Until then the line stays
allocated, so the engine's own writes to its block take the locked path of
the coherence interlock and cannot pass those write-throughs. The atomics
waiting for the line then refill it in arrival order, and that fill reads
host memory after every write-through of the marked line. Bit 0 reads 0 once
no line is marked. Lines filled after the write may then be valid, so
``STATUS`` need not read zero valid lines. A write while an invalidation is
pending marks the lines that hold data or have a fill issued at that moment
as well, and the bound below runs from the last write.

The invalidation ends within a bound that atomics arriving after the write
cannot extend. Every cycle and handshake in it is seen at the atomic unit's
own ports: its register port, its fill reads and write-throughs to the host
port, and its results to the target memory engine. Let t be the cycle in
which the last write of ``INVALIDATE`` is accepted at the register port, W
the longest time from a write-through's request handshake to its write
response, and F the longest time from a fill's request handshake to its
data, taken over the write-throughs and fills of marked lines. A held cycle
is a cycle in which the unit offers a write-through request, a write-through
data beat or a fill request that the host port does not take, or an atomic
result that the target memory engine does not take. Every read of
``INVALIDATE`` accepted at cycle t + max(W, F) + 32 + H or later returns bit
0 clear, where H is the number of held cycles from t until bit 0 first reads
0. The 32 cycles cover the pipeline of the last atomic that issued before
the write, up to 16 write-throughs that the unit holds before the host port
takes them, and the return of up to 8 fills. Arbitration inside the host
port counts in W once it has taken a write-through, and as held cycles
while it has not. As an example, with 400-cycle write responses, a
fetch-add stream on one word every 2 cycles and no held cycles, about 200
write-throughs are outstanding on its line, and the invalidation ends within
432 cycles of the write. The atomic-unit tests
``trm_atomic_pipe_invalidate_stream_full``, ``_stream_small``,
``_twice_full``, ``_fill_small``, ``_fill_full``, ``_held_full`` and
``_held_small`` measure the bound at these ports.

Software that writes ``INVALIDATE`` again and again can delay the end of an
invalidation, and can hold the atomics of a line it keeps marking.

The interlock delays only writes to memory that the cache holds or is
filling. A put or get-data burst to a 256-byte block with no cached line, no
fill and no atomic outstanding is written at once, with up to 128 bursts in
flight for incoming puts and as many for landing get data. An atomic that
misses waits for its fill, and the fill waits for the engine's writes already
granted to its block and to other blocks that share its interlock bucket.
Later writes to its block wait for the fill to return, and later writes to
the other blocks of its bucket take the slower locked path, so the wait lasts
at most about one host write latency. A put to a block that
atomics keep in the cache is written after the atomics in flight on it, and
the block is then dropped from the cache.

A failed 64-bit atomic whose update was read by a later 32-bit atomic on one
half of the word may leave that half updated in host memory, because the
later atomic's write-through carries only its own four bytes.

Commands
--------

A command is 64 bytes. Reserved fields and flags must be zero. Fields that a
command does not use are ignored.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Contents
   * - 0
     - ``opcode``
     - operation, see below
   * - 1
     - ``flags``
     - bit 0 event on success, bit 1 triggered, bit 2 signal adds
   * - 2..3
     - ``dest``
     - destination node
   * - 4..7
     - ``length``
     - bytes to move
   * - 8..15
     - ``local_addr``
     - put source, get destination or fetched-value address
   * - 16..23
     - ``remote_addr``
     - address in the destination's host memory
   * - 24..27
     - ``rkey``
     - remote key
   * - 28..29
     - ``counter``
     - bits 10:0 completion counter, bit 15 counter enable
   * - 30
     - ``event_queue``
     - event queue of the completion
   * - 31
     - ``atomic_op``
     - bits 3:0 operation, bit 4 64-bit, bit 5 fetch
   * - 32..63
     - ``payload``
     - inline data, operands, signal or trigger fields

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Fields used
   * - ``0x00``
     - no operation
     - completes at once, with an event if asked
   * - ``0x01``
     - put
     - dest, length (1 to 2^32 - 1), local_addr, remote_addr, rkey
   * - ``0x02``
     - inline put
     - dest, length (1 to 32), remote_addr, rkey, data in payload bytes 0 to
       length - 1
   * - ``0x03``
     - put with signal
     - as put, with the signal address in payload bytes 0..7 (8-byte
       aligned) and the signal value in bytes 8..15. The signal is stored, or
       added when flag bit 2 is set, as a 64-bit word, after every byte of the
       data has been written. It is not written when any segment of the put
       fails. A signal address outside the put's region fails the last
       segment's check, and a host error on the signal's write fails it with
       ``ATOMIC_HOST``.
   * - ``0x04``
     - get
     - dest, length, local_addr (destination), remote_addr (source), rkey
   * - ``0x05``
     - atomic
     - dest, remote_addr, rkey, atomic_op, operand in payload bytes 0..7,
       compare value in bytes 8..15, local_addr for the fetched value
   * - ``0x06``
     - fence
     - none
   * - ``0x07``
     - quiet
     - none
   * - ``0x08``
     - counter add
     - counter bits 10:0 (bit 15 is ignored), value in payload bytes 0..7
   * - ``0x09``
     - counter set
     - counter bits 10:0 (bit 15 is ignored), value in payload bytes 0..7

A command with the triggered flag is not issued when it is fetched. It is
posted to the trigger counter named in command bytes 56..57 (bits 10:0), with
the 64-bit threshold in command bytes 48..55, and issued when the counter's success count reaches the threshold.
Puts, inline puts of at most 16 bytes, puts with signal, gets and atomics may
be triggered.

Atomic operations
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Operation
     - New value of the word
   * - 0
     - add
     - old + operand, modulo 2^32 or 2^64
   * - 1
     - and
     - old AND operand
   * - 2
     - or
     - old OR operand
   * - 3
     - xor
     - old XOR operand
   * - 4
     - swap
     - operand
   * - 5
     - compare-swap
     - operand if old equals compare, else old
   * - 6, 7
     - signed min, max
     - the smaller or larger as two's complement
   * - 8, 9
     - unsigned min, max
     - the smaller or larger as unsigned
   * - 10
     - floating-point add
     - old + operand in IEEE 754 binary32 or binary64, round to nearest even,
       subnormals kept, a NaN result is the default quiet NaN
       (``0x7FC00000`` in binary32, ``0x7FF8000000000000`` in binary64)

An atomic request carries the command's 64-bit operand and compare fields
whole, and the target of a 32-bit atomic ignores their upper halves. A 32-bit
atomic uses the low 32 bits of the operand and compare fields and
must be 4-byte aligned. A 64-bit atomic must be 8-byte aligned. With the fetch
bit set, the old value is written to local_addr (4 or 8 bytes, aligned like
the operand) and the operation completes only after that write has landed.
A failed atomic writes no fetched value. Every atomic's new value is written to host memory before the operation is
acknowledged.

Malformed commands
~~~~~~~~~~~~~~~~~~

A command completes at once with status ``MALFORMED``, without any packet,
when its opcode is unknown, a reserved bit is set, a put or get has length 0,
an inline put has length 0 or above 32 (above 16 when triggered), an atomic is
misaligned or has an unknown operation, or a triggered flag is set on a
no-operation, fence, quiet or counter command. The queue goes on with its next command.

Packets
-------

Every packet starts with a header beat. Bits 255:0 of the header beat hold the
common header and bits 511:256 hold fields that depend on the packet type.
The header beat has ``tkeep`` all ones and ``tuser`` zero.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Contents
   * - 0
     - ``pkt_type``
     - ``0x01`` put, ``0x02`` get, ``0x03`` atomic, ``0x81`` acknowledgement,
       ``0x82`` get response, ``0x83`` atomic response
   * - 1
     - ``flags``
     - bit 0 last segment, bit 1 inline data, bit 2 signal, bit 3 signal adds
   * - 2..3
     - ``src_node``
     - sender
   * - 4..5
     - ``dst_node``
     - receiver, equal to ``tdest``
   * - 6..7
     - ``tag``
     - bits 9:0 initiator tag, bits 15:10 tag generation
   * - 8..15
     - ``remote_addr``
     - target address of the segment
   * - 16..19
     - ``rkey``
     - remote key
   * - 20..21
     - ``length``
     - bytes in the segment, 1 to 4,096 (8 or 4 for atomics)
   * - 22
     - ``atomic_op``
     - as in the command
   * - 23
     - ``status``
     - responses only, status code
   * - 24..31
     - ``local_addr``
     - get request and get response: the initiator's address of the segment
   * - 32..63
     - type-specific
     - inline data, atomic operand (bytes 32..39) and compare (bytes 40..47),
       signal address (32..39) and value (40..47), fetched value in an atomic
       response (32..39)

A request carries the initiator's node in ``src_node`` and the target's in
``dst_node``. A response copies ``tag``, ``remote_addr``, ``length``,
``atomic_op`` and ``local_addr`` from its request, swaps the two nodes and sets
``status``. Fields that a packet type does not use are zero. A target may
answer a request that fails its checks before it has taken the request's
payload beats.

Segmentation and payload
~~~~~~~~~~~~~~~~~~~~~~~~

A put is cut into segments at every 4 KB boundary of the remote address, so
that a segment never crosses one. An inline put is never cut: its bytes travel
in one packet even when they cross a 4 KB boundary, and the target writes them
in bursts that do not. A get is cut at every 4 KB boundary of the remote
address and of the local address. Segments of one operation may
leave in any order relative to other operations, but the segments of one put
leave in address order. The last segment has flag bit 0 set.

A put segment's data follows the header in payload beats. Payload beat k holds
the 64-byte aligned block that starts at (segment address rounded down to 64)
+ 64k, with each data byte in the lane of its remote address modulo 64.
``tkeep`` marks the bytes of the segment, and lanes outside it are zero. A
beat that carries a byte whose source data came with SLVERR or DECERR has
``tuser`` set. An inline put has no payload beats. Its data is in the upper
half of the header beat, with the byte for address A in byte 32 + (A mod 32),
flag bit 1 set and the other upper-half bytes zero. An atomic request, like
an inline put, has flag bit 0 (last segment) set.

A get request has no payload. Its get response carries the data in payload
beats placed by the initiator's address of the segment (``local_addr``), in
the same way. A beat that the target read with an error has ``tuser`` set.

Acknowledgements and atomic responses are a header beat alone, with their
flags zero. A non-fetching atomic's response carries zero as its fetched
value. A get response has its flags zero. One refused by a check at the
target is a header beat alone, and one with ``TARGET_READ`` carries all its
payload beats.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - success
   * - 1
     - ``KEY``
     - no valid region entry, or the check value differs
   * - 2
     - ``BOUNDS``
     - the segment is not inside the region
   * - 3
     - ``RIGHTS``
     - the region lacks the read, write or atomic right
   * - 4
     - ``POISON``
     - a payload beat arrived poisoned, nothing of the segment was written
   * - 5
     - ``TARGET_WRITE``
     - SLVERR or DECERR on a target write
   * - 6
     - ``TARGET_READ``
     - SLVERR or DECERR on a target read
   * - 7
     - ``LOCAL_WRITE``
     - SLVERR or DECERR on a local get-data or fetched-value write
   * - 8
     - ``DEST_FAILED``
     - the destination failed
   * - 9
     - ``MALFORMED``
     - the command was malformed
   * - 10
     - ``CANCELLED``
     - the queue was disabled before the command was issued
   * - 11
     - ``FETCH``
     - SLVERR or DECERR on a command fetch
   * - 12
     - ``ATOMIC_HOST``
     - SLVERR or DECERR on an atomic fill or write-through
   * - 13
     - ``SOURCE_READ``
     - SLVERR or DECERR on a source read, seen only in ``ERR_STATUS`` (the
       operation completes with ``POISON``)
   * - 14
     - ``BAD_REQUEST``
     - the request packet broke the packet format
   * - 15
     - ``NO_TRIGGER_SLOT``
     - a triggered post found every trigger slot in use

The checks at the target are made in the order format, key, bounds, rights,
and the first that fails gives the status. A request fails the format check
with ``BAD_REQUEST`` when any of the following holds:

* its header beat has ``tkeep`` other than all ones or ``tuser`` set;
* its packet type is not put, get or atomic (it is answered with an
  acknowledgement);
* an inline put has a length of 0 or above 32, a signal flag, or payload beats;
* any other put has a length of 0 or above 4,096, runs past the 4 KB boundary
  of its remote address, has no payload beats, or carries a signal address
  that is not 8-byte aligned;
* a get has a length of 0 or above 4,096, runs past the 4 KB boundary of its
  remote or its local address, has payload beats, or has the inline or signal
  flag;
* an atomic has an operation code above 10, a set bit in bits 7:6 of
  ``atomic_op``, a length other than 8 for a 64-bit or 4 for a 32-bit
  operand, a remote address that is not aligned to that length, payload
  beats, or the inline or signal flag.

A segment is inside the region when
``base <= remote_addr`` and ``remote_addr + length <= base + length of
region``, computed without wrap-around. Puts need the write right, gets the
read right and atomics the atomic right. A put-with-signal's signal address
must lie in the same region and needs the write right.

A put whose payload breaks the format also fails with ``BAD_REQUEST``. The
payload breaks it when a beat's ``tkeep`` differs from the bytes of the
segment that the beat carries, or when the packet ends before or after the
beat count that its address and length give. The target issues no host write
for such a segment, takes no interlock grant for it and does not write its
signal. When a packet runs on past its last expected beat, the rest of it is
discarded up to and including the beat with ``tlast`` set, and the beat after
that one is taken as the header of the next packet. The payload is checked
only for a put that passed the header checks, so a put that fails the key,
bounds or rights check gets that status whatever its payload holds. A
malformed payload is answered ``BAD_REQUEST`` even when one of its beats also
has ``tuser`` set.

Every request that fails a check at the target is reported once on the target
front end's error output (unit 4), whether its header or its payload failed.
The report carries the request's status as its code, and ``ERR_INFO`` holds
``src_node`` in bits 31:16 and the key index in bits 15:0.

Events
------

An event queue is a ring of 2^SIZE events of 64 bytes. The engine writes each
event as one 64-byte aligned write. The phase bit is 1 on the first pass over
the ring after the queue is enabled and flips on every wrap, so software needs
no producer index.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Contents
   * - 0
     - ``event_type``
     - 1 completion, 2 queue error, 3 queue disabled
   * - 2
     - ``status``
     - status code
   * - 3
     - ``opcode``
     - opcode of the command
   * - 4..5
     - ``queue``
     - queue number
   * - 6..7
     - ``ring_index``
     - ring index of the command
   * - 8..9
     - ``dest``
     - destination node
   * - 10..11
     - ``counter``
     - counter field of the command
   * - 12..15
     - ``length``
     - length field of the command
   * - 16..23
     - ``local_addr``
     - local address of the command
   * - 24..31
     - ``remote_addr``
     - remote address of the command
   * - 63
     - ``phase``
     - bit 7

Every other byte is zero. A completion event is written for every command that
completes with an error, and for a successful one whose flag bit 0 is set. A
queue error event (fetch error) and a queue disabled event go to the queue's
error event queue and carry only type, status, queue and ring index.

When the ring holds 2^SIZE unread events (producer - consumer = 2^SIZE), a new
event is dropped, ``OVERFLOW_COUNT`` is incremented and the overflow flag set.
Completions never wait for ring space.

Interrupts
~~~~~~~~~~

With interrupts enabled, event queue V pulses ``irq_o[V]`` for one cycle when
the events written since its last pulse reach ``THRESHOLD``, or when the
holdoff time has passed since the first such event and at least one is
pending. An event counts 4 cycles after its write response (OKAY) is
accepted on the B channel, later while other write responses wait ahead of it
in the engine. A threshold interrupt pulses in the cycle after the event that
reaches ``THRESHOLD`` counts, and a holdoff interrupt between H x 256 + 2 and
(H + 1) x 256 + 1 cycles after the first counted event, for ``HOLDOFF`` = H.
A pulse clears the pending count and stops
the timer. With ``HOLDOFF`` = 0 only the threshold raises an interrupt. A
pulse lasts one cycle, and pulses of one queue may come in consecutive cycles,
each a separate request. Events written while interrupts are disabled are not
counted.

Operation
---------

Issue and completion
~~~~~~~~~~~~~~~~~~~~

The engine fetches each queue's commands in ring order and issues them in ring
order. Queues are served round-robin, one command per cycle in all. Operations
of one queue are unordered by default: their packets may leave, land and
complete in any order, except as fences order them.

A put completes when acknowledgements for all of its bytes have arrived. A
target acknowledges a segment only after the write responses for all its
bytes, so a completed put is remotely visible. A get completes when its data
has been written to local memory and the write responses have returned. An
atomic completes when its response has arrived and, for a fetching atomic, the
fetched value's local write has its write response. A put with signal
completes when the acknowledgement of its last segment, which carries the
signal, has arrived.

Every operation that takes part in issue completes exactly once, with status
``OK`` or the first error status seen for it. On completion:

* if the command's counter enable bit is set, the counter's success count is
  incremented for status ``OK`` and the failure count otherwise;
* a completion event is written when the status is not ``OK`` or the command
  asks for one.

Counter add and counter set change the success count of the counter in their
counter field. They complete without an event or counter update of their own.
A counter command that a disable cancels is not applied, changes no counter,
and completes with ``CANCELLED`` and an event, as other cancelled commands
do.
They take effect in ring order with the queue's other commands, but they
reach the counters on a path of their own, so their order against the
completions of earlier operations of the queue is free. Counter commands and
triggered posts take effect exactly once, also when their queue is replayed
(see Blocked queues).

Fence and quiet
~~~~~~~~~~~~~~~

A fence orders every put and atomic issued before it on its queue against
every put and atomic after it to the same destination. No write of a later put
or atomic to destination D lands before every earlier put and atomic to D has
completed. Gets are not ordered by fences. Each queue tracks up to 16
destinations. When a fence finds more destinations in use than that, it waits
until every earlier operation of the queue has completed. A fence completes
without an event unless it asks for one.

A quiet completes once every earlier operation of its queue has completed,
which means remotely visible for puts and atomics and landed locally for gets
and fetched values. The quiet's own completion (its counter update and event)
is reported after the completions of those operations.

A triggered operation takes its place in its queue's order at its post or at
its issue, as described under Triggered operations, and fences and quiets
order it from there.

A quiet, or a fence that finds more than 16 destinations in use, waits only
for the operations taken before it. Operations released while it waits do
not delay it, however many arrive. Counted from the cycle in which the last
operation taken before it completes, it completes within 4 cycles (the quiet
bound in Measurement definitions). This holds for a quiet or fence that
waits in a parking slot. One that finds every queue-head
slot in use blocks its queue (see Blocked queues) and completes only once its
queue is read again, which costs a host read but still does not depend on
later releases.

While such a fence waits, a put, inline put, put with signal or atomic
released from a list to its own queue waits too, until every operation taken
before the fence has completed, because the fence orders it against
destinations that the table does not track. Released gets of the queue, and
released operations of other queues, are not held by it. A released
operation never waits for a fence or quiet of another queue.

A ring command that waits for a fence is counted in its queue and in its
destination's count from the moment it starts to wait. A later fence of the
queue therefore covers it, and a later operation to the same destination
waits for it to complete. A released operation that waits is counted only
from its issue (see Triggered operations).

When a fenced destination's count reaches zero, the waiting queue head and any
parked operation to that destination that started to wait before the same
fence are released with no order between them, because all of them follow
that fence.

Blocked queues
~~~~~~~~~~~~~~

A command that must wait (a put or atomic to a fenced destination, a quiet,
or a fence on a queue with more than 16 destinations in use) waits in one of
the ordering unit's parking slots, and its queue stops behind it. When no slot
is free, the queue is blocked instead: the command does not take effect, and
once the count it waits for reaches zero the queue is offered again from that
command. Every later command of the queue that was already on its way to the
ordering unit is discarded and is offered again after it. A command takes
effect exactly once either way, and commands of one queue take effect in ring
order. A blocked quiet or fence on an overflowed table is ordered against
released operations where it first blocks. Operations released after that
do not delay it, a blocked fence holds them as a parked one does, and once
the operations before it have completed it completes as soon as it is
offered again.

A fence, quiet or queue event that waits for the answers to earlier posts of
its queue blocks the queue in the same way, without taking effect, and the
queue is offered again from it once the last of those posts is answered.

Other queues are not held by a waiting or blocked queue, and go on at one
command per cycle in all. Twelve of the 16 parking slots (three of four in the
reduced configuration) are for queue heads, and four (one) are kept for
released triggered operations, which are never blocked or discarded. A queue
holds at most one kept slot (see Triggered operations).

A waiting or blocked queue reads no commands, whatever it waits for. It gives
back the commands it has read, except that it may keep its oldest untaken
one. Kept commands come from an allowance of a quarter of the command buffer
(64 commands, 16 in the reduced configuration), one per waiting queue, taken
in the order in which queues start to wait. A queue that starts to wait once
the allowance is used keeps nothing. A queue in the error state or being
disabled keeps nothing. A kept command returns its place in the allowance
when it takes effect, and is given back while other queues find fewer than
four free command slots. When a queue goes on, a kept command is offered at once
and the given-back commands are read again from the ring, so they wait about
one host read. At least three quarters of the command buffer therefore
always serve queues that are not waiting.

The ``PARKED`` register counts the parking slots in use. A blocked queue
holds no slot, and its ``STATUS`` bit 8 stays set while it holds commands.

A fence orders the writes that puts and atomics make at their destinations,
not the engine's reads of local source data. A put that carries source data
(any put but an inline put) and waits for a fence in a parking slot can have
its first packet read while it waits: the bytes up to the first 4 KB boundary
of its remote address, at most 4,096 bytes. The initiator holds two such
packets at a time. A put that parks while both are held is read after its
release, as a put that did not wait. Only the first packet is read ahead, so
the last segment of a put with signal that has several segments is still read
only after the earlier segments are acknowledged. A put with signal that ends
before the first 4 KB boundary of its remote address is a single segment that
carries its signal, and it is read ahead whole and sent once. A quiet orders
source reads as well: no ring command after a quiet reads its source before
the quiet completes. A triggered operation released while a quiet of its
queue waits is not held by the quiet and may read its source at once. Because
of read-ahead, the source buffer of a put may be read at
any time between its doorbell write and its completion, and you must not
change it in that time.

A put that was read ahead and then fails at issue, because its destination is
marked failed, sends no packet, and its data is discarded. A queue disable
does not cancel a parked put, which completes normally as an issued operation
does. The engine
reuses its buffer space only after every read issued for it has returned, so
its source may still be read after the put has completed. A source read error
on a beat that was read ahead poisons that beat, as on any source read.

Triggered operations
~~~~~~~~~~~~~~~~~~~~

A counter holds the triggered operations posted to it in a list ordered by
threshold, with equal thresholds in posting order. When its success count
reaches or passes the threshold of the list's head, the head is released, and
so on down the list, so one update can release several operations. They leave
the list in list order. Every counter add or set is an update, an add of 0
included, and releases the heads that the count has reached. A post whose threshold the success count has already
reached is released at once, provided nothing in the list is at or below the
count. A counter set that follows an update is applied only after every
operation that the update made due has been released.

A counter set changes the count at once, while the operations that earlier
updates made due are still being released. Those releases compare thresholds
with the highest count written since the counter became due, so a set never
cancels them.

Each post takes one of 1,024 trigger slots (64 in the reduced configuration)
when the ordering unit takes it. The slot is in use until the post is released
and the ordering unit has taken the release, which for a post released at once
is a few cycles after the post, and for a stored post a few cycles after its
release unless the release must wait. ``TRIGGER_FREE`` in the ordering unit's
window reads the slots free by that count, and a post fails exactly when the
count is zero as the ordering unit takes it. A post that finds every slot in
use completes at once with ``NO_TRIGGER_SLOT``: the failure count of the
counter in its counter field is incremented if that counter is enabled, a
completion event is written, its trigger counter's list is not changed, and
its queue goes on. No queue ever waits for a trigger slot, and a released
operation that waits holds nothing but its slot. You must budget the slots
across your queues.

Walks
^^^^^

A post whose threshold falls between the head and the tail of its counter's
list is linked by a walk from the head. A walk takes at most W cycles for
every list node passed plus C cycles, counted from the cycle in which the
counter unit takes the post, whatever other counters do meanwhile. Adds,
sets, appends and releases of every counter go on during a walk. An add to
the walked counter changes its count at once, and the counter's releases wait
until the walk has linked its post. The operations that are then due leave
the list before another walk of that counter starts, so a due operation
waits for at most one walk of its counter.

.. list-table::
   :header-rows: 1

   * - Bound
     - Symbol
     - Cycles
   * - walk, for every list node passed
     - W
     - 2
   * - walk, beyond the nodes passed
     - C
     - 16
   * - ``CONTROL`` write, from its address and data handshakes to its write
       response
     - K
     - 40

A list of 1,024 nodes is therefore walked in at most 2,060 cycles. K holds
while the host port takes the queue's command fetch reads, and a fetch read of
the queue that waits for the host port adds its wait to K, because the write
waits until the fetch pipeline lets go of the queue.

Where a release takes its place
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A triggered operation belongs to the queue that posted it. Its place in the
queue's order depends on how it was released:

* A post released at once keeps its post's place. Every fence of the queue
  before the post orders it, and every fence and quiet after the post waits
  until it has been issued. A put after such a fence therefore lands after
  it, and such a quiet completes after it has completed.
* An operation released from a list takes its place in the cycle in which
  the ordering unit takes it, as a new operation of its queue: when it is
  issued, or when it waits for a fence in a parking slot. Every fence and
  quiet of the queue that took effect before then orders it, and one that
  takes effect later waits for it only if it has taken its place by then. If
  it must wait for a fence, it waits for the operations that the fence
  ordered ahead of it, as a parked put of the ring does, and later operations
  of the queue to its destination are not held by it.

A fence, quiet or queue event of a queue takes effect only once every earlier
post of the queue is stored in its counter's list, has failed with
``NO_TRIGGER_SLOT``, or, if it was released at once, has been issued. Until
then its queue waits as a blocked queue does (see Blocked queues). You can
see that a command has taken effect when ``CONSUMER`` has passed it.

Equal thresholds are released in posting order where the releases leave the
counter's list. A post released at once can take effect before an earlier
post of the same counter and threshold whose list release has not been
issued yet.

Order of released operations
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Operations of one queue that counters release can leave the engine in another
order than they were released, because each takes its place only when the
ordering unit takes it. A released operation that must wait for a fence of its own queue
waits in a parking slot kept for releases if its queue holds none and one is
free. Otherwise it goes back to the counter unit, and the queue's releases
are offered again, in any order, once the wait that stopped it has ended.
Releases that need not wait and reach the ordering unit before that are
issued. A released operation never waits behind a release, fence or quiet of
another queue.

Posts and other queues
^^^^^^^^^^^^^^^^^^^^^^

A post never holds another queue. Counter adds and sets of every queue never
wait behind a post, whether it walks, waits for its answer or has a release
that waits. A post that finds the room of the post path full (the counter
command stream or the walker) is not taken: its queue waits as a blocked
queue does, and the next operation of another queue is taken in the same
cycle.

Destination failure
~~~~~~~~~~~~~~~~~~~

After node N is marked failed, by the transport or by ``FAIL_SET``, every
operation to N that has not completed completes with ``DEST_FAILED``, or with
the error status it has already seen, and every later operation to N completes with ``DEST_FAILED`` without sending a packet.
After ``FAIL_SET``, an operation that was already issued can still send its
packet after it has completed with ``DEST_FAILED``. The transport delivers it
unless it has declared the node failed, so its data can land at N after the
completion.
A queue that waits or is blocked behind operations to N goes on once they have
completed this way.
An operation whose local get-data or fetched-value writes have been issued
completes after their write responses, so no write of a completed operation
lands later. The queue goes on serving other destinations. A failure notice
while the engine is idle wakes it, and a notice is never lost.

Queue disable
~~~~~~~~~~~~~

Clearing a queue's enable bit stops its fetches. Commands that are buffered
but not issued complete with ``CANCELLED``, including the command kept by a
queue that waits in a parking slot. A blocked queue gives back its kept
command when it is disabled, and a queue that starts to wait while it drains
gives back every untaken command. Given-back commands are not read again and
get no completion. When the queue reads
disabled, every command before ``CONSUMER`` has completed and no command at
or after it has taken effect. The queue disabled event carries that final
``CONSUMER`` as its ring index.
Issued operations complete normally,
including one that waits for a fence in a parking slot. A cancelled quiet is
still reported after the completions of the earlier operations of its queue.
When nothing of the
queue is buffered or in flight, the queue's state becomes disabled and a
queue disabled event is written to its error event queue. Until then the
state reads draining, with ``STATUS`` bit 8 set. A queue disabled event has
status ``OK``. It can be written after ``STATUS`` reads disabled, so wait for
it before you enable the queue again.

A disable also sweeps the queue's posts. The engine stops taking the
queue's posts, waits until every post it has taken is stored or released,
and then completes every post of the queue that is stored in a counter's
list or released but not yet taken by the ordering unit exactly once with
``CANCELLED``. Each such completion increments the failure count of the
counter in the post's counter field and writes a completion event, and all
of them are reported before the queue disabled event. A post that is being
linked by a walk is swept once the walk has linked it. A released operation
that already waits in a parking slot completes normally, as a parked ring
command does. Nothing of the queue is released after its disabled event. Once the queue reads disabled,
``TRIGGER_FREE`` reads as it did before the swept posts were taken. A queue
that you enable again, with the same ring or a new one, starts with nothing
of its old ring: no later update releases an old post, and no old post is
reported or counted again.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Error
     - Effect
   * - key, bounds or rights failure at the target
     - error response, no memory access at the target, the operation fails
   * - malformed request at the target
     - error response with ``BAD_REQUEST``, its payload discarded, no memory
       access at the target, the operation fails
   * - SLVERR or DECERR on a source read beat
     - beat sent poisoned, the target writes nothing of that segment, the
       operation fails with ``POISON``
   * - SLVERR or DECERR on any beat of a target write burst or read
     - that segment's response carries ``TARGET_WRITE`` or ``TARGET_READ``,
       the operation fails
   * - SLVERR or DECERR on a local get-data or fetched-value write
     - the operation fails with ``LOCAL_WRITE``
   * - SLVERR or DECERR on an atomic write-through
     - that atomic fails with ``ATOMIC_HOST``. Its update stays in host memory
       if a later atomic on the word has already read it, because that
       atomic's write-through carries it, and is lost otherwise. Later atomics
       are not affected: the line is refilled only after every write-through
       of it has finished.
   * - SLVERR or DECERR on an atomic fill
     - the oldest atomic waiting for that line fails with ``ATOMIC_HOST``, and
       the others refill the line
   * - SLVERR or DECERR on a command fetch
     - commands before the failed one still issue. The failed command and
       every later one are dropped, the queue enters the error state, and once
       nothing of the queue is in flight a queue error event with ``FETCH`` is
       written to its error event queue, with the consumer index as its ring
       index. A queue in the error state that waits reads the commands before
       the failed one again after its wait, and an error on that read moves
       the failed command to the one read in error. A fetch error on a read
       whose commands the queue gave back when it started to wait takes
       effect when they are read again after the wait
   * - SLVERR or DECERR on an event write
     - the event is lost, its slot is skipped (``PRODUCER`` counts it), it
       does not count toward ``THRESHOLD``, and the error is captured
   * - malformed command
     - the command fails with ``MALFORMED``, the queue goes on
   * - failed destination
     - see Destination failure

Each failed operation completes exactly once, with its failure count and an
error event. A target that receives a poisoned beat writes none of the
segment's bytes. After a target write error the other bytes of that segment
may or may not have been written. After a failed get the contents of its local
buffer are unspecified.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - two puts to overlapping bytes, from one or several initiators, without
       a fence between them
     - order free: each byte ends with the value of one of the puts
   * - put and atomic on one word
     - order free, but each is whole: the word ends with the put's bytes or
       the atomic's result, and the atomic's fetched value is the word before
       or after the put
   * - get and put on overlapping bytes
     - order free per 64-byte beat
   * - get and atomic on one word
     - the get returns the word before or after the atomic
   * - atomics from several nodes on one word
     - serialized at the target in arrival order: every fetched value is the
       result of the previous atomic in that order
   * - atomic and a write of ``INVALIDATE`` on one cached line
     - an atomic that issued before the write finishes on the cached line. One
       that had not issued waits, and reads the line from host memory once
       every earlier write-through of the line has been answered
   * - counter update and post on one counter
     - handled in the order they reach the counter unit
   * - release and walk on one counter
     - the walk links its post first, and the due releases follow before
       the next walk of that counter
   * - completions of one queue
     - reported in the order the operations completed, a quiet after those
       it waited for

Reset
-----

The whole engine is one reset domain. While ``rst_ni`` is low, and for the
cycles its synchronizer takes after release, every valid and ready output is
low and every register holds its reset value. A reset abandons all work in
flight. The host's AXI4 slave must be reset with the engine, because the
engine drops every outstanding transaction. The host's AXI4-Lite master must
be reset with the engine too, because an access that is open when the engine
is reset gets no response. The transport must reset the
engine-side streams and tell the other engines that this node failed, as
described under The transport. Registers that have no reset value (the
fields of the memory-region table other than the valid bit, and the counters)
hold unknown values until software writes them. The valid bit of every
memory-region entry is cleared by reset, so software need not clear the table,
and a request to any entry fails the key check until software sets that
entry's valid bit.

The first AXI4-Lite access after reset may start in the first cycle in which
``s_axil_awready_o`` or ``s_axil_arready_o`` is high.

Clock gating
------------

The control unit gates the clocks of the ten other units. A unit whose queues,
pipelines and timers are empty and that has nothing outstanding is idle. After
``IDLE_LIMIT`` consecutive idle cycles its enable drops. The enable rises
again in the cycle after a valid appears at one of the unit's inputs or a
register access targets it, so a gated unit costs one cycle of latency on its
first transfer. A unit whose enable is low neither offers nor accepts a
transfer. The event unit stays enabled while an interrupt holdoff timer runs,
and the initiator stays enabled while an operation waits for a fence, so
neither pays the wake-up cycle.

Measurement definitions
-----------------------

Each target of the requirements is measured by a top-level test, with the make
target named in the results table of the README.

.. list-table::
   :header-rows: 1

   * - Target
     - Definition
   * - inline-put rate
     - eight-byte inline puts from 16 queues to 8 destinations, in steady
       state, operations completed per cycle at the initiator, with the round
       trip (last request beat leaving the engine to its acknowledgement
       arriving) set to 2,000 cycles
   * - put beat fill
     - 4 KB puts with host reads of 400 cycles, request beats sent divided by
       cycles, in steady state
   * - atomic rate
     - 64-bit fetch-adds to one word from four initiators, hitting the atomic
       cache, cycles between successive write-throughs of the word at the
       target; likewise for FP64 adds
   * - fence latency
     - from the cycle the last pre-fence acknowledgement is accepted on
       ``s_axis_rsp`` to the cycle the first post-fence header beat is
       accepted on ``m_axis_req``, with no other queue active, clock gating on,
       and after the fence an eight-byte inline put, a 256-byte put or a 4 KB
       put. The request channel is ready and no packet of another operation
       is in progress on it or waits in the initiator. A post-fence put with
       source data is read ahead while it waits, so the host read latency
       (400 cycles) must be shorter than the pre-fence round trip (2,000
       cycles) and no other put may hold the read-ahead buffer
   * - quiet bound
     - at the ports of the ordering unit, in its unit testbench: from the
       cycle in which the tracker's completion record of the last operation taken
       before a parked quiet, or a parked fence on an overflowed table, is
       accepted to the cycle in which the quiet's or fence's completion is
       first valid on the counter or event output, with both outputs always
       ready
   * - idle power
     - power reported for an idle run against a full-load run, each with its
       own switching activity
   * - put fill at the target, engine to engine
     - 4 KB puts, aligned to 4 KB, from 16 queues on each of three engines
       into a fourth, with every host read and write taking 400 cycles on
       every node and the fabric delaying each packet by 50 cycles. The
       figure is the fraction of cycles in which the target's host write
       channel moves a beat, over 10,000 cycles that start 4,000 cycles after
       the doorbells, with at least a quarter of the puts still open at the
       end of the window.
   * - get fill at the initiator, engine to engine
     - 4 KB gets, aligned to 4 KB, from 16 queues on one engine to the other
       three in turn, under the same host and fabric timing. The figure is
       the fraction of cycles in which the initiator's host write channel
       moves a beat, over the same window.
   * - inline-put rate, engine to engine
     - eight-byte inline puts from 16 queues on one engine to eight other
       engines in turn, under the same host timing, with the fabric delay set
       so that the mean round trip (last request beat leaving the initiator
       to its acknowledgement arriving) is 2,000 cycles within 5%. The figure
       is operations completed per cycle, read from the completion counter,
       over 10,000 cycles that start 8,000 cycles after the doorbells.

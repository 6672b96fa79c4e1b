Record DMA
==========

The record DMA (``chp_dma``) moves fixed-size records from the units into four ring buffers in host
memory through the AXI4 64-bit write master. Every record is 64 bytes (``chp_pkg::record_t``), already
carries its type, channel, generation, task number and receiver time, and is written unchanged. The DMA
adds nothing to it.

Record sources
--------------

Each source has a record interface (``chp_record_if``), a landing register and a region of its own
in the DMA's record buffer. A source presents a record by asserting ``valid`` for one cycle and is
never stalled. The record is taken into the source's landing register if that is free or empties in
the same cycle. Otherwise it is dropped, counted in the source's drop counter, and ``dropped`` is
asserted for one cycle, one cycle after the ``valid`` of the lost record.

The sequencer's source (index 6) holds its record instead. It keeps ``valid`` and the record until
``ready`` is set, and the record is taken in the cycle in which both are set. The DMA sets ``ready``
while the source's landing register is empty, and during a soft reset. A record of this source is
therefore never dropped at a full landing register, and its drop counter stays at 0. In soft reset
the record taken is dropped with ``dropped`` asserted one cycle later, as for every source. The DMA
drives ``ready`` on every record interface with the same rule, and the other sources ignore it.

A mover copies one landing register at a time into the source's region of the record buffer. The
record buffer is one ``chp_ram_2p`` of 64-bit words that holds every region (50 records at the
default depths, 56 in the dual-antenna build) and the export buffer (16 beats), 416 words (464 in
the dual-antenna build) in two 2P 512x32 macros. The mover takes eight cycles for a record and
moves a record only when its region has room. Each region is a FIFO of its own, and a record
becomes visible to the arbiter when its move ends.

In the dual-antenna build the integration unit sends its pair records on the dump port, and a pair
record can follow a dump record by one cycle. The dump source there has a second landing register
behind the first, and a record is dropped only when both are full. A pair record is moved in four
cycles, because beats 4 to 7 of a pair record are zero by its format (tracking document, Records).
The DMA writes them to memory as zeros without reading the buffer.

The mover picks the next landing register in three steps:

1. Each source has a spacing, the shortest time between two of its records (with two landing
   registers, between a record and the one after next). A landing register is due to be empty when
   its source's spacing has passed since its record came, and the mover counts this time down for
   each register. A record that comes before the spacing since its source's last record (or the one
   before, with two landing registers) has passed, whether taken or dropped, is late at once.
2. Late registers are moved first, round robin, starting after the source moved last. While any
   other register is late, the sequencer's source takes part in this round too. So a flood far
   above the spacings gives every source the same share of the mover.
3. Otherwise the register with the least time left is moved, the lowest source index on a tie. The
   sequencer's source becomes due 64 cycles after its last take, with 192 cycles left from then.
   Before that it is moved only while the DMA holds no other record, because its record waits on
   its port at no cost.

A source's next landing register, in the dual-antenna build the second one, can be picked in the
last cycle of the move before it.

.. list-table::
   :header-rows: 1

   * - Source
     - Index
     - Port
     - Default FIFO depth (records)
     - Ring after reset
   * - Measurement records (time base)
     - 0
     - ``measurement_records``
     - 10
     - 0
   * - Time base events
     - 1
     - ``timebase_event_records``
     - 4
     - 3
   * - Correlator-dump and pair records (IDU)
     - 2
     - ``dump_records``
     - 10 (16 in the dual-antenna build)
     - 1
   * - Loop records
     - 3
     - ``loop_records``
     - 10
     - 2
   * - Bit-stream records (FEC)
     - 4
     - ``bit_stream_records``
     - 10
     - 3
   * - Acquisition records (acquisition engine)
     - 5
     - ``acquisition_records``
     - 2
     - 3
   * - Sequencer event records
     - 6
     - ``seq_event_records``
     - 4
     - 3

Spacing of the sources
~~~~~~~~~~~~~~~~~~~~~~

The no-loss bound rests on these spacings and bursts, which the units keep:

.. list-table::
   :header-rows: 1

   * - Source
     - Shortest spacing (cycles)
     - Longest burst
   * - Measurement records
     - 32
     - 48 records, one epoch (epochs at most 100 Hz)
   * - Time-base events
     - 1,024 (time-mark edges, see the interface document)
     - unbounded
   * - Correlator-dump records
     - 32
     - unbounded (48 channels on short codes dump continuously)
   * - Pair records (dual-antenna build)
     - one cycle after a dump record, 32 from a dump or pair record to the one after next
     - 24 in a row, and at most (n + 24) / 2 pair records in n dumps
   * - Loop records
     - 64
     - unbounded
   * - Bit-stream records
     - 100 (a decoder step)
     - unbounded
   * - Acquisition records
     - 64
     - 2 records a job, jobs at least 131,072 cycles apart (acquisition document, Pass schedule
       and time)
   * - Sequencer event records
     - held on ``ready``, due 64 cycles after the last take with 192 cycles left
     - 64 records in its queue

No record is dropped while the AXI slave accepts every address and beat in the cycle it is
offered, answers every burst within 64 cycles of its last beat and the rings have room, even with
every source at the spacings above from any phase. Two figures carry the bound.

The mover meets every deadline. A record must have left its landing register by the time the next
record of its source can come (with two landing registers, the one after next). In any window of L
cycles, the moves due in it, 8 cycles a record and 4 a pair record, plus 8 cycles of a move decided
just before the window, must fit in L. The time-base events count with 256 cycles left, because
the countdowns are 8 bits wide, and the sequencer counts as a record due 64 cycles after the last
one with 192 cycles left. Worked out cycle by cycle for every L from 32 to 8,000 cycles:

.. list-table::
   :header-rows: 1

   * - Build
     - Cycles due in the first 32, 64, 128, 256 and 1,024 cycles
     - Least margin
     - Long-run load of the mover
   * - Single-antenna
     - 24, 56, 112, 240, 976
     - 8 cycles, at L = 32
     - 8 x (2/32 + 3/64 + 1/100 + 1/1,024) = 0.96
   * - Dual-antenna
     - 24, 60, 124, 252, 984
     - 1 cycle, at L = 65
     - 0.96 - 8/64 + 4/64 = 0.90

The single-antenna figures hold with the measurement and acquisition records as endless streams.
The dual-antenna figures hold with the measurement records as an endless stream and the
acquisition records as two a job. Pair records moved in eight cycles would need 72 cycles in the
first 65, which is why they are moved in four. The pair records' limit brings the load below 1
after the 24 in a row, so the margin only grows beyond 8,000 cycles.

No region fills in the single-antenna build. The write engine takes 9 cycles a record and 17 for
two. With the sources at their spacings, the records that arrive in any window of D cycles, less
those written in it (one per 9 cycles after a burst of up to 17 cycles already under way), reach
at most 9 over all sources together, at D = 65. Every region that can see a burst holds 10 records.
In the dual-antenna build the same sum reaches 35 records, at D = 1,409 cycles with 24 pair
records and an epoch's measurement records together. That is more than one region holds, so for
this build the region figure is measured rather than derived. In ``dma_unit_dual_rates`` the dump
region reached 12 of its 16 records and every other region at most 3.

The sequencer's share counts in the region figure as one record per 64 cycles, because the
arbiter serves its region only when no other region holds a record or when its region is full.
While its region is full, its countdown stops. Its record is therefore taken at most 376 cycles
after the one before (64 + 192 cycles, and up to 119 cycles for the arbiter to reach its full
region). Outside these conditions records are dropped and counted as before: a full ring, a slow
slave, or a source faster than its spacing.

Arbitration
-----------

Sources with a queued record are served round robin, starting after the source served last. The
sequencer's source joins the round only when no other source has a record queued or its own FIFO
is full. The DMA
takes the record at the head of the chosen FIFO and looks up its ring in ``DMA_RING_MAP``. If the ring is
not running (disabled or stopped by an error) or has no free slot, the record is discarded and counted in
that ring's ``RING_DROPS``. Otherwise it is written to the ring's next slot. When the source has a second
record queued, the ring has two free slots, the second slot follows the first without wrapping, and both
lie in the same 4 KB page, the two records go out as one 16-beat burst.

Records of one source reach its ring in the order they arrived. Records of different sources that share
a ring are interleaved in arbitration order. A change of ``DMA_RING_MAP`` applies to every record chosen
after the write, including records already queued.

Ring buffers
------------

A ring is a contiguous array of ``RING_SIZE`` slots of 64 bytes at ``RING_BASE``, which must be
64-byte aligned (the low six bits of ``RING_BASE_LO`` read as zero). Slot ``i`` is at byte address
``RING_BASE + 64·i``. The DMA owns the write index and you own the read index.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
   * - Write index ``W``
     - The next slot the DMA makes visible, ``0 <= W < RING_SIZE``. It advances by the burst's record
       count when the burst's write response is OKAY, so every slot from ``R`` up to, not including,
       ``W`` holds a complete record in memory.
   * - Read index ``R``
     - The next slot you will read. You write it after consuming records.
   * - Empty
     - ``W == R``.
   * - Fill
     - ``(W - R) mod RING_SIZE`` records.
   * - Issue index
     - The slot after the last one handed to the AXI master. It runs ahead of ``W`` while bursts are
       outstanding and is not visible to you.
   * - Full
     - A record is written only when ``(R - issue index - 1) mod RING_SIZE`` is at least 1, so a ring
       holds at most ``RING_SIZE - 1`` records. Otherwise the record is discarded and counted.
   * - Wrap
     - After slot ``RING_SIZE - 1`` the DMA continues at slot 0. A burst never wraps.

A ring needs ``RING_SIZE`` of at least 2. With a smaller size every record for the ring is discarded.
The DMA never writes outside ``RING_BASE`` to ``RING_BASE + 64·RING_SIZE - 1``, whatever you write to
the read index. A read index of ``RING_SIZE`` or more leaves the free-slot count undefined.

To set up a ring, write ``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SIZE`` and ``RING_THRESHOLD`` while
the ring is disabled, then set ``enable`` in ``RING_CONTROL``. Setting ``enable`` resets ``W`` and ``R``
to 0. A write to the base or size registers while the ring is enabled or busy is refused.

To service a ring, read ``RING_WRITE_INDEX``, consume the slots from your read index up to it, and write
the new read index. A record that the DMA discards for lack of space is not written at all, so the
contents of the ring are always complete records in order.

Snapshot export
---------------

The snapshot memory sends a capture to the host through the export port (``chp_export_if``). The
command gives a host byte address, which must be 8-byte aligned (bits 2 to 0 are ignored), and a
number of 64-bit beats. The DMA accepts a command (``start_ready``) only while no export is running
and it is not in soft reset. It then takes the beats in address order with ``valid`` and ``ready``
and writes beat ``k`` to ``address + 8·k``. The DMA keeps up to 16 beats in the record buffer and
asks for a burst only once every beat of it is buffered, so the write channel never waits for the
snapshot memory. A beat is taken only in a cycle in which the mover leaves the record buffer's write
port free, so ``ready`` is low while a record is moved.

Export bursts are INCR bursts of 64-bit beats. Each is 16 beats long, except where the beats left or
the next 4 KB boundary end it sooner, so a burst never crosses 4 KB and bursts follow each other
without gaps in the address range. An export burst starts only in a cycle in which no source FIFO
holds a record, so records always go first and the export takes the bandwidth that is left. While
the sources present records faster than the slave accepts them, an export makes no progress.
Records and export bursts interleave on the master, and every burst keeps its data together.

``done`` is asserted for one cycle when the transfer ends, with ``error`` valid in the same cycle:

.. list-table::
   :header-rows: 1

   * - End
     - ``error``
     - Beats written
   * - Every burst answered OKAY
     - 0
     - all
   * - A burst answered SLVERR or DECERR
     - 1
     - a subset, from the bursts answered OKAY
   * - DMA soft reset with beats not yet sent
     - 1
     - a subset
   * - Command with zero beats
     - 0
     - none

After an error response the DMA takes no more beats and starts no more export bursts. It waits for
the responses of the export bursts already started and then asserts ``done``. The snapshot memory
drops the beats it has not handed over. A soft reset ends the transfer once the bursts in flight
have completed, in the cycle in which the DMA enters its reset. An error response of an export
burst does not stop any ring. ``DMA_STATUS`` shows a running export and whether the last one ended
on an error response.

AXI4 write master
-----------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``m_axi_awid``
     - 0 for every burst, so write responses return in issue order
   * - ``m_axi_awlen``
     - 7 (one record) or 15 (two records), 0 to 15 for an export burst
   * - ``m_axi_awsize``, ``m_axi_awburst``
     - 3 (8 bytes), INCR
   * - ``m_axi_awlock``, ``m_axi_awcache``, ``m_axi_awprot``
     - 0, 4'b0011 (normal non-cacheable bufferable), 0
   * - ``m_axi_wstrb``
     - all ones
   * - ``m_axi_bready``
     - 1 outside hardware reset
   * - Read channels
     - ``m_axi_arvalid`` low, ``m_axi_rready`` high, other read outputs 0

A record burst starts at a 64-byte aligned address, an export burst at an 8-byte aligned address,
and no burst crosses a 4 KB boundary. Beat ``k`` of a record
carries bits ``64·k + 63`` down to ``64·k`` of ``record_t`` at byte address ``slot + 8·k``, so the
header (word 0) is at the slot address and the receiver time (word 1) follows it. The byte order in each
beat is little-endian.

Write data goes out in the order of the bursts' addresses, never interleaved, with ``m_axi_wlast`` on
the last beat of each burst. The data of a burst can be presented before its address is accepted. Since
``m_axi_awvalid`` never waits for ``m_axi_wready``, a slave that holds ``m_axi_wready`` low until it has
seen the address is served as well. Up to eight bursts (parameter ``MaxOutstanding``) are outstanding, a
burst being outstanding from the cycle its address is presented until its write response. The address
of the next burst does not wait for earlier responses.

Error responses
---------------

A write response of SLVERR or DECERR stops the burst's ring. The ring's ``error`` bit in
``DMA_STATUS`` and its error bit in ``DMA_IRQ_STATUS`` are set, and the write index stays at the first
slot of the failed burst. From then on every record for the ring is discarded and counted in
``RING_DROPS``, and the responses of the ring's other outstanding bursts are ignored, even when OKAY.
A burst of the ring that was chosen before the error response arrived, up to the cycle of the
response, is still presented and completed, so its address can be accepted later than the response.
Other rings continue.

To restart a stopped ring, consume the records below its write index, clear ``enable``, wait until the
ring's ``busy`` bit in ``DMA_STATUS`` is clear, and set ``enable`` again. Clearing ``enable`` also clears
``error``. A write that sets ``enable`` while the ring is busy is refused, because a response of the
earlier bursts would otherwise move the new write index. A response for a ring that is disabled is
ignored in the same way. An error response in the same cycle as your write that clears ``enable``
sets the ring's error bit in ``DMA_IRQ_STATUS``, but the ring ends disabled with ``error`` clear.

Interrupts
----------

``DMA_IRQ_STATUS`` holds one fill bit and one error bit per ring. The DMA registers the fill of each
ring every cycle and sets the ring's fill bit while the ring is running, ``RING_THRESHOLD`` is not
zero and the registered fill is at least ``RING_THRESHOLD``. So the bit is set two cycles after the
change of the write or read index that brings the fill to the threshold. You clear a bit by writing
1 to it. A fill bit that you clear while the fill is still at the threshold stays set, so advance the
read index first, and write the clear at least two cycles later. The DMA raises the block's
interrupt (``IrqDma`` in the global interrupt status) with a one-cycle pulse when a bit of
``DMA_IRQ_STATUS`` that is enabled in ``DMA_IRQ_ENABLE`` becomes set, when you enable a bit that is
already set, and when a bit stays set after you write 1 to it. Clear the bits in ``DMA_IRQ_STATUS``
before the global bit, so that a cause that persists raises the interrupt again.

Soft reset
----------

Bit ``ControlResetDma`` of the global control register resets the DMA. When the DMA sees it set, it
stops taking records (a record presented from then on is dropped with ``dropped`` asserted, and not
counted), starts no new burst, completes the address, data and response of every burst it has started,
and then resets. Every DMA register, FIFO and counter returns to its reset value. The reset lasts at
least one cycle and holds while the bit is set, and the DMA leaves it in the cycle after it sees the
bit clear. A bit set for a single cycle gives exactly one reset.

From the cycle the DMA sees the bit until it leaves reset, every access to the DMA register window is
answered with an error response and has no effect, and reads return 0. You detect the end of the reset
by a read of ``DMA_STATUS`` that succeeds. A hardware reset resets the DMA at once, and the AXI slave
must be reset with it.

Channel commits and aborts
--------------------------

The DMA keeps no per-channel configuration, so it reports every generation switch done one cycle after
it sees it.

An abort marks its channel as aborted. From the next cycle on, every record of the channel from the
measurement, correlator-dump, loop, bit-stream and sequencer-event sources is discarded, in its
landing register or when the arbiter reaches it, and counted in ``DMA_ABORT_DROPS``. Time-base event
and acquisition records belong to no channel and are kept. A sequencer-event record with bit 0 of
``flags`` set (``AfterAbortBit``) reports work that began after an abort of its channel, and it is
kept and written whatever the marks, before and after it arrives. A record that was chosen for a
burst before the abort is still written. The mark stays until a switch of the channel with
``started`` set, which the register file sends only once the abort is complete.

A paired slave never reports a switch, and its dump and measurement records carry its master's
generation and task number, with the slave bit in bit 0 of ``flags``. A record with that bit set
is therefore discarded for its channel's mark only until the DMA acknowledges the channel's abort.
After the acknowledge the slave's records are written again, whether the abort was the one that
paired the slave or an abort of the slave alone while its master runs. The records of the slave
that were held at its abort are discarded, because the acknowledge waits for them. Records without
the slave bit (for example those of the channel's own task before it was paired) stay discarded
until the channel starts again.

Aborts are acknowledged in arrival order, in batches. When an abort reaches the head of the queue,
the DMA counts the records held in each region and in the mover, and it waits until that many
records have left each region. It then waits for the write responses of every burst decided until
that moment, so every record of the old task has been written or discarded, because a channel that
starts again must not find a record of its old task still on its way to memory. It then
acknowledges that abort and every abort queued behind it at that moment, one a cycle. An abort
therefore waits for at most two drains of the record buffer and the acknowledges ahead of it. With
the AXI slave ready in most cycles this is a few hundred cycles, well inside the 50 µs that an
abort may take (``dma_unit_abort_burst`` checks 4,092 cycles with an abort every 25 cycles), but
a slave that holds off the writes delays it without bound. During a soft reset the
records are lost anyway, and aborts are acknowledged without waiting. A hardware reset clears the
marks and the queue.

Registers
---------

Offsets are bytes from the DMA window (``WindowDma``). Every register is 32 bits. In
``include/chp_l5_regs.h`` the global offsets are ``CHP_DMA_STATUS`` to ``CHP_DMA_SOURCE_DROPS``, and
ring ``r``'s registers are at ``CHP_DMA_RING_BLOCK + r·CHP_DMA_RING_STRIDE`` plus ``CHP_DMA_RING_BASE_LO``
to ``CHP_DMA_RING_DROPS``. An access to an offset
not listed is answered with an error response and has no effect. A write to a read-only register is
answered with an error response and has no effect. Write strobes select the bytes written.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``DMA_STATUS``
     - RO
     - 0x100
     - [3:0] ring stopped by an error, [7:4] ring busy (bursts outstanding), [8] idle (no record
       queued, no export running and no burst outstanding), [9] export running, [10] the last export
       ended on an error response (cleared when the next export starts)
   * - 0x004
     - ``DMA_IRQ_STATUS``
     - W1C
     - 0
     - [3:0] ring fill at threshold, [7:4] ring error
   * - 0x008
     - ``DMA_IRQ_ENABLE``
     - RW
     - 0
     - same layout as ``DMA_IRQ_STATUS``
   * - 0x00C
     - ``DMA_RING_MAP``
     - RW
     - 0x3F9C
     - ring of source ``s`` in bits [2s+1:2s], for the seven sources
   * - 0x010
     - ``DMA_ABORT_DROPS``
     - RO, write clears
     - 0
     - [15:0] records discarded for aborted channels, saturating
   * - 0x040 + 4·s
     - ``DMA_SOURCE_DROPS``
     - RO, write clears
     - 0
     - [15:0] records of source ``s`` dropped at a full FIFO, saturating
   * - 0x100 + 32·r
     - ``RING_BASE_LO``
     - RW
     - 0
     - [31:6] byte address bits 31 to 6 of ring ``r``
   * - 0x104 + 32·r
     - ``RING_BASE_HI``
     - RW
     - 0
     - [7:0] byte address bits 39 to 32
   * - 0x108 + 32·r
     - ``RING_SIZE``
     - RW
     - 0
     - [15:0] number of slots
   * - 0x10C + 32·r
     - ``RING_CONTROL``
     - RW
     - 0
     - [0] enable
   * - 0x110 + 32·r
     - ``RING_WRITE_INDEX``
     - RO
     - 0
     - [15:0] write index ``W``
   * - 0x114 + 32·r
     - ``RING_READ_INDEX``
     - RW
     - 0
     - [15:0] read index ``R``
   * - 0x118 + 32·r
     - ``RING_THRESHOLD``
     - RW
     - 0
     - [15:0] fill that sets the fill interrupt bit, 0 for none
   * - 0x11C + 32·r
     - ``RING_DROPS``
     - RO, write clears
     - 0
     - [15:0] records discarded for ring ``r`` (not running or full), saturating

The refused writes are these, each answered with an error response and without effect:

* ``RING_BASE_LO``, ``RING_BASE_HI`` or ``RING_SIZE`` while the ring is enabled or busy,
* ``RING_CONTROL`` setting ``enable`` while the ring is disabled and busy.

Register accesses are answered one cycle after the request. Because a record is chosen in one cycle and
a register write takes effect in one cycle, the order of a register write and a record decision in the
same cycle is free: the record may see the old or the new value of ``DMA_RING_MAP``, ``RING_CONTROL``
or ``RING_READ_INDEX``.

Structure
---------

``chp_dma`` holds the soft-reset sequence and joins the parts below, one module to a file in
``rtl/dma``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``chp_dma``
     - ports, soft-reset sequence, the four rings, and the write index that a response advances
   * - ``chp_dma_records``
     - landing registers with ``ready`` for the held source, mover, record buffer RAM with the export
       buffer, slot kill bits
   * - ``chp_dma_arbiter``
     - round-robin choice of a source, look-ahead of the chosen ring's issue index, burst or discard
       decision, export burst start
   * - ``chp_dma_writer``
     - AXI4 write address, beat reads from the record buffer, beat queue, outstanding bursts and
       their responses, idle read channel
   * - ``chp_dma_export``
     - snapshot export burst planning
   * - ``chp_dma_ring``
     - layout, indices, error, fill interrupt cause and drop counter of one ring
   * - ``chp_dma_csr``
     - register decode and read values, ``DMA_RING_MAP``, interrupt status and enable, source drop
       counters
   * - ``chp_dma_abort``
     - commit done, abort marks, abort queue with its batch acknowledge, ``DMA_ABORT_DROPS``
   * - ``chp_dma_checker``
     - assertions, bound to ``chp_dma``
   * - ``chp_dma_abort_checker``
     - abort assertions, bound to ``chp_dma``

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst``
     - logic
     - clock, synchronous active-high reset
   * - ``measurement_records``, ``timebase_event_records``, ``dump_records``, ``loop_records``,
       ``bit_stream_records``, ``acquisition_records``, ``seq_event_records``
     - ``chp_record_if.sink``
     - record sources 0 to 6
   * - ``snapshot_export``
     - ``chp_export_if.sink``
     - snapshot export
   * - ``m_axi_*``
     - flat AXI4 master
     - named as at ``chp_l5_top``
   * - ``ctrl``
     - ``chp_unit_ctrl_if.unit``
     - commit done and abort acknowledge
   * - ``csr``
     - ``chp_csr_if.unit``
     - register window, soft reset and interrupt

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``MeasurementDepth``, ``EventDepth``, ``DumpDepth``, ``LoopDepth``, ``BitStreamDepth``,
       ``AcquisitionDepth``, ``SeqEventDepth``
     - 10, 4, 10, 10, 10, 2, 4
     - record buffer region depths in records
   * - ``DumpPairDepth``
     - 16
     - depth of the dump region with ``PairRecords`` set
   * - ``PairRecords``
     - 0
     - pair records among the dump records, with a second landing register for them (set by
       ``chp_core`` in the dual-antenna build)
   * - ``MaxOutstanding``
     - 8
     - bursts outstanding at most

Area
----

The budget of the DMA is 15,000 standard cells at full size, and the unit misses it. Most of its
area is storage that the record interface asks for. Every source may present a 512-bit record in
any cycle and is never stalled, so the seven landing registers hold 3,584 bits, each a flop with a
hold multiplexer, and the mover selects one of 56 beats of 64 bits from them. The abort queue keeps
up to 48 channel numbers in arrival order in flops.

The record buffer RAM also holds the export buffer, so the 16 export beats take no flops, and one
read port and one beat path feed the write channel for records and exports alike. The buffer holds
416 words, 400 for the regions and 16 for the export, in two 2P 512x32 macros. The dual-antenna
build adds a second 512-bit landing register for the dump source and 48 words of dump region,
which still fit the two macros.

Three parts of the logic are shared rather than repeated:

- The look-ahead of the issue index (the next one and two slots, their wrap, the free-slot test and
  the 4 KB test) is worked out once, for the ring that the chosen source maps to, rather than in each
  of the four rings. The same holds for the write index advanced by a write response and for the
  byte-strobe merge of a register write.
- A ring keeps no slot address of its own. The address of a burst is the ring's base plus its issue
  index, added once for the chosen ring when the burst is issued.
- Each slot of the record buffer carries a kill bit that follows ``kill`` of its record's channel. An
  abort sets the bits of the slots holding that channel and a start clears them, in the same cycle as
  the channel's own mark, so the arbiter reads one bit for the head and the next record of a source
  instead of looking up the channel of each.

.. list-table:: Area of ``chp_dma`` at full size
   :header-rows: 1

   * - Version
     - Standard cells
     - Flops
     - Macros
     - Make target
   * - Rings with their own arithmetic, channel lookup at the heads
     - 32,691
     - 6,762
     - 2
     - ``make synth_unit UNIT=chp_dma``
   * - Shared look-ahead, slot kill bits
     - 28,871
     - 6,769
     - 2
     - ``make synth_unit UNIT=chp_dma``
   * - Export buffer in the record RAM, slot address added at issue
     - 24,403
     - 5,540
     - 2
     - ``make synth_unit UNIT=chp_dma``
   * - As above, with the abort queue in the record RAM as well (not kept)
     - 24,749
     - 5,267
     - 2
     - ``make synth_unit UNIT=chp_dma``
   * - Same logic split into one module per file
     - 24,982
     - 5,540
     - 2
     - ``make synth_unit UNIT=chp_dma``
   * - Mover by deadline and round robin among late registers, regions of 10 records (this version)
     - 28,178
     - 5,913
     - 2
     - ``make synth_unit UNIT=chp_dma``

Moving the export buffer saved about 3,000 cells and the slot addresses about 950 in the rings.
Moving the abort queue as well removed 1,130 cells of queue and 270 flops, but the record buffer
and its control grew by more than that, so the queue stays in flops.

The split into files changes no output of the unit, but it raised the count from 24,547 to 24,982
cells when both trees were synthesized on the same day. The unsplit tree gave 24,547 then rather
than the 24,403 listed above. With the new modules folded back into ``chp_dma`` for one run, the
count was 24,823, and between these runs the unchanged record buffer and ring modules moved by up
to 87 and 61 cells each. So about 280 cells of the difference are the flow's variation from run to
run, and about 160 come from the module boundaries that synthesis keeps.

In this version the record buffer module takes 16,538 of the 28,178 cells and 4,274 flops. With
the regions grown to 10 records and a mover by deadline alone it took 15,607 (27,413 in all), and
the round robin among late registers with 8-bit countdowns adds the rest. The single-antenna
configuration is measured, as ``make synth_unit`` builds ``chp_l5_top``. The dual-antenna build adds the second landing register
of the dump source, 512 flops with their multiplexers, which no run has measured yet.

Of the 24,982 cells of the split version, the record buffer module took 13,434 and held 3,962
flops, 3,584 of them in the landing registers. Those registers with their hold multiplexers and enable buffers and the
mover's select take about 9,000 cells, and no arrangement of the logic behind them removes them
while a source may present a whole record in one cycle. The four rings take 1,068 cells each and
the abort queue 1,137. The budget can be met only with a record interface on which the source holds
its record until the DMA has copied it, so that the mover reads the source's own output register
beat by beat. That changes every record source and is not made in this version.

Verification
------------

The bound checker ``chp_dma_checker`` asserts the AXI rules on the master (payload held while valid
and not ready, record bursts of 8 or 16 beats at 64-byte aligned addresses, export bursts of up to
16 beats at 8-byte aligned addresses, no 4 KB crossing, ``m_axi_wlast`` on
the last beat, no more than ``MaxOutstanding`` bursts, idle read channels), the record buffer rules,
the ring index invariants, a ring base and size held while the ring is enabled, and the one-cycle
register answer.
The bound checker ``chp_dma_abort_checker`` follows the channels of the records in every burst until
its write response. It asserts that an abort is acknowledged only when no burst holding a record of
the channel waits for its response (a soft reset excepted), and that no record of the channel is read
for a burst after the acknowledgement until the channel's next start. For a paired slave's records
it asserts that none decided while its channel's abort waits is written, that the slave marks lie
within the channel marks, that an abort sets them and that only an acknowledge or a start clears
them.
The bound checker ``chp_dma_records_checker`` asserts the mover's rule: a move takes a full landing
register whose region has room, a late register first, otherwise one with the least time left, and
the sequencer's source before it is due only while the DMA holds no other record or in the
round of late registers. It also asserts that no countdown exceeds its source's spacing, that no
record is taken into a full landing register, and that no landing register passes its deadline
once every source has kept its spacing and no region has been full for 2,048 cycles.

The unit testbench ``tb_dma`` (and ``tb_dma_dual``, the same testbench on the dual-antenna
configuration with pair records among the dump records) drives the seven sources with random records and bursts, holding each
record of the sequencer's source until ``ready`` and checking that no held record is dropped, answers the
master from a memory model with random ready, response latency and injected error responses, and
services the rings through the register window as firmware would. It checks every record read
against the record sent (contents, source order, ring), the fill and error interrupts, and at the end
of each phase that every record sent was received, dropped at its FIFO or counted by
``RING_DROPS`` (or lost in a failed burst). For every export it checks that the bursts follow each
other through the address range, end short only at a 4 KB boundary or the end of the transfer, that
every beat reaches its address after a clean end, and that ``error`` is set exactly when an error
response was injected or a soft reset cut the transfer short. The tests run under ``make test``:

.. list-table::
   :header-rows: 1

   * - Test
     - Conditions
   * - ``dma_unit_random``
     - moderate load and backpressure, enable and base writes refused on a busy ring
   * - ``dma_unit_random_remap``
     - large rings, new ``DMA_RING_MAP`` half way
   * - ``dma_unit_backpressure``
     - slave ready 10 to 15 % of cycles, long response latency, FIFO drops
   * - ``dma_unit_ring_full``
     - rings of one to four slots serviced rarely
   * - ``dma_unit_error``, ``dma_unit_error_under_backpressure``
     - SLVERR and DECERR in mid-traffic, ring restart
   * - ``dma_unit_soft_reset``
     - soft reset with a burst in flight, accesses during and in the first cycle after it
   * - ``dma_unit_soft_reset_pulse``
     - a one-cycle soft reset request under heavy backpressure
   * - ``dma_unit_hw_reset``
     - hardware reset in mid-traffic, access and record in the first cycle after it
   * - ``dma_unit_saturation``
     - every source at one record a cycle into disabled rings, both drop counters saturate, every
       source the same share of the mover within 12 records
   * - ``dma_unit_masked_interrupts``, ``dma_unit_no_interrupts``
     - part of the causes enabled, and none
   * - ``dma_unit_export``
     - exports of 1 to 700 beats, half of them a few beats short of a 4 KB boundary, among records
   * - ``dma_unit_export_error``
     - an error response in the middle of an export, later exports clean
   * - ``dma_unit_export_soft_reset``
     - soft reset with an export half sent, which must end with ``error``
   * - ``dma_unit_export_backpressure``
     - slave ready 10 to 15 % of cycles and the snapshot side valid 20 % of cycles
   * - ``dma_unit_abort``, ``dma_unit_abort_backpressure``
     - aborts of random channels among records, no record queued before an abort written after it,
       every abort acknowledged, the sum of ring and abort drop counters
   * - ``dma_unit_abort_soft_reset``
     - aborts and exports with a soft reset in the middle
   * - ``dma_unit_abort_burst``
     - an abort every 25 cycles on average, every acknowledge within 4,092 cycles
   * - ``dma_unit_rates``
     - every source at its shortest spacing from a random phase, ten rounds, a sweep of 48 records
       queued behind the sequencer's port, the slave ready in every cycle, no record dropped and
       no held record waiting more than 376 cycles
   * - ``dma_unit_rates_slow``
     - the same rounds with the slave ready in 10 to 15 % of cycles, every drop in its counter
   * - ``dma_unit_slave``
     - a pairing abort and an abort of the slave alone with records held at each and sent while it
       waits, then a start: every slave record after an acknowledge written, every held slave
       record and every record without the slave bit discarded until the start
   * - ``dma_unit_dual_rates``
     - dual-antenna configuration, the paced rounds with 24 dump records in a row each followed by
       a pair record one cycle before the next dump record, no record dropped
   * - ``dma_unit_dual_random``
     - dual-antenna configuration, random records with pair records, aborts and exports
   * - ``dma_unit_dual_saturation``
     - dual-antenna configuration, the flood of ``dma_unit_saturation`` with pair records

A read index of ``RING_SIZE`` or more is not exercised by these tests.

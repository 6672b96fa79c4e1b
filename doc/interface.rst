Interface
=========

Chepstow-GNSS is one synchronous block on a single 81.84 MHz clock. It takes 4-bit complex samples
from one or two antennas, tracks up to 48 channels and writes measurement, correlator-dump, loop and
event records into host memory through an AXI4 master. The host controls it through an AXI4-Lite
slave. Two builds wrap the same core (``chp_core``):

.. list-table::
   :header-rows: 1

   * - Build
     - Top module
     - Antennas
     - Channels
   * - Single antenna
     - ``chp_l5_top``
     - 1
     - 48
   * - Dual antenna
     - ``chp_l5_dual_top``
     - 2
     - 48, or up to 24 master and slave pairs

Both tops take the parameter ``NumSlices`` (12 in the shipped builds, four channels a slice). Smaller
values are used by tests and reduced-size layout runs only.

Ports
-----

All ports are synchronous to ``clk`` except ``rst_n`` and ``time_mark``, which pass through
synchronizers.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 81.84 MHz clock
   * - ``rst_n``
     - in
     - 1
     - Hardware reset, active low. It passes two flops on ``clk`` with no asynchronous path, so it
       acts only while ``clk`` runs and must stay low for at least two ``clk`` edges.
   * - ``antN_valid``
     - in
     - 1
     - Sample strobe of antenna N, nominally every fourth cycle (20.46 Msps)
   * - ``antN_i``, ``antN_q``
     - in
     - 4
     - Two's complement sample, valid with the strobe
   * - ``antN_gain``
     - out
     - 3
     - Gain code for the front end of antenna N
   * - ``s_axil_*``
     - slave
     - 16-bit address, 32-bit data
     - AXI4-Lite register slave, all five channels
   * - ``m_axi_*``
     - master
     - 40-bit address, 64-bit data, 4-bit ID
     - AXI4 record master; the read channels stay idle (``arvalid`` low, ``rready`` high)
   * - ``pps``
     - out
     - 1
     - Pulse per second on receiver time
   * - ``time_mark``
     - in
     - 1
     - Asynchronous time-mark input. An edge captures receiver time. Hold each level for at least
       two ``clk`` cycles, because a shorter level can be missed without trace. Captured edges must be
       at least 1,024 cycles apart, or their event records can be dropped (counted).
   * - ``irq``
     - out
     - 1
     - Interrupt, level, high while any enabled interrupt status bit is set

In the single-antenna build N is 0. In the dual build N is 0 and 1, and both antennas must strobe in
the same cycle.

Samples
-------

The front-end conditioner accepts a strobe into a two-entry elastic buffer and issues one sample tick
for each accepted sample, at most one every four cycles, so one cycle of strobe jitter is absorbed. A
strobe that finds the buffer full is dropped and counted. In the dual build a strobe on one antenna
alone substitutes zero for the missing sample and is counted. Receiver time counts sample ticks and
nothing else, so every channel, the time base and the measurement latch see the same sample sequence.
The front-end document gives the conditioning and the gain loop.

Registers
---------

The register map, the access rules and the reset value of every register are in the register
document. Each unit's own window is described in that unit's document. The configuration document
gives the commit scheme (owners, groups, generations, queueing, start, retask, abort and pairs) and
the outcome wherever two requests meet on one register or channel.

Every AXI4-Lite access ends within a bounded time, whatever the units do. Each unit window answers
within its own fixed latency, and an access that a window leaves unanswered for 256 cycles ends with
SLVERR and sets the sticky ``ErrorTimeout`` bit. Reads and writes that wait together are served
alternately, so neither stream can hold off the other. The register document gives the rule.

Records
-------

Every record is 64 bytes: a header word (type, channel, generation, task number, sequence number and
flags), the receiver time of the sample it refers to, and six payload words. The DMA document gives
the ring buffers and the AXI behaviour. The payload layouts are in the documents of the units that
produce them (measurement and time-mark records in the time-base document, correlator-dump and pair
records in the tracking document, loop records in the loop-engine document).

Acquisition and snapshot
------------------------

The snapshot memory has one owner at a time, and the acquisition engine runs one command at a time.
Where requests meet, the outcome is fixed:

- A capture, export or search that finds the snapshot owned is refused with a status bit and changes
  nothing. The snapshot window acts on a command one cycle after its access, and the command goes
  ahead of an engine request made in that cycle.
- A code command or search job written while the engine runs is refused with ``AcqErrorBusy``. A
  sequencer request waits until the engine is idle and then runs, ahead of any later host command.
- When the sequencer stops waiting for its request, it names the channel on the internal
  ``acq_cancels`` stream from the sequencer to the engine. The engine drops that request whether it
  waits or runs, without a result, and takes host commands again from the fourth cycle after the
  cancel. An answer already offered when the cancel arrives still goes out, and the sequencer drops
  it with ``SeqStatus.ResultDropped``. A cancel never ends a host job.
- Every acquisition result and record says whether it answers a sequencer request or a host job
  (``from_request`` of the result, flag bit 3 of the acquisition record). The sequencer takes only
  the former as its request's answer.
- Engine settings are copied when a command starts, so writing them during a job changes only the
  next job.
- The acquisition soft reset ends the engine's command at once and releases the snapshot. An AXI error
  that stops an export releases the snapshot too, so the next capture is accepted.

The acquisition and snapshot documents give the commands, registers, records and results.

Resets
------

There is one clock domain, so a hardware reset resets the whole block. The table gives what each reset
does on its own. While the logic behind a port is in reset, that port accepts no transfer.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect
   * - Hardware (``rst_n`` low)
     - Clears all control state. The AXI4-Lite slave then holds its ready outputs low until every shadow
       page word holds its reset value (3,072 cycles in the 48-channel builds). The AXI4 master issues
       nothing until it is out of reset. SRAM contents are undefined and are never read before being
       written.
   * - Front-end statistics (control bit 0)
     - Holds the overrun and mismatch counters, the front-end status, the amplitude statistics and the
       gain-loop block position at zero and takes no gain step while set. Samples, DC estimates and gain
       codes carry on.
   * - DMA (control bit 2)
     - Completes every AXI burst already started, then returns every DMA register, FIFO and counter to
       its reset value. Records offered from the moment the bit is seen until the DMA leaves reset are
       dropped without being counted, and its register window answers with an error response.
   * - Channel abort (command)
     - Stops one channel at the next sample tick, cancels its queued and armed commits, drops its queued
       items in every unit and gives it a fresh generation and task number, whose slot holds the
       configuration the channel stopped on (see the configuration document). Other channels run on
       untouched.
   * - Acquisition (control bit 1)
     - Ends the engine's command or sequencer request at once, resets the FFT, releases the snapshot,
       clears the code-ready bit and holds the engine's registers at their reset values. The window
       answers SLVERR while the bit is set (see the acquisition document).
   * - FEC (control bit 3)
     - Clears every symbol FIFO, pair alignment and decoder context and stops a running step without a
       record. Running channels keep their task numbers and start from a clear context when the bit
       clears. The IDU waits for the unit meanwhile (see the FEC document).

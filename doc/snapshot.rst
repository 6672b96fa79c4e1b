Snapshot memory
===============

The snapshot memory (``chp_snapshot``) holds up to 11 ms of the decimated 10.23 Msps stream of one
antenna, 112,530 samples, for the acquisition engine and for export to host memory. A capture runs
on command while every tracking channel carries on untouched, because the correlator array takes the
full-rate ticks and the snapshot only listens to the decimated stream. The samples are kept in one
``chp_ram_1p`` of 14,067 words of 64 bits, eight samples a word, which the wrapper builds from seven
2048x64 single-port macros. One access a cycle is enough because only one owner uses the memory at
a time: a capture writes one word every 64 cycles, and a search or an export reads at most one word
a cycle.

Sample format
-------------

Sample k of a capture sits in byte k mod 8 of word k div 8, with I in bits 3 to 0 and Q in bits 7
to 4, both 4-bit two's complement. An exported word is written to host memory little-endian, so byte
k of the exported buffer is sample k when the export starts at word 0. A sample marked by
``decimated_blank`` for the captured antenna is stored as zero (both nibbles). The unused bytes of
the last word of a capture whose length is not a multiple of eight are zero.

Ownership
---------

The memory has one owner at a time. The owner is one of the four states below, and it reads in
``SnapStatus`` bits 1 to 0.

.. list-table::
   :header-rows: 1

   * - Owner
     - Value
     - Taken by
     - Released when
   * - Free
     - 0
     - hardware reset
     -
   * - Capture
     - 1
     - a capture command, or the acquisition engine asking for a fresh snapshot
     - the last sample is stored (a capture for the engine then passes to Search), or the snapshot
       soft reset ends a capture started from this window
   * - Search
     - 2
     - the acquisition engine when it starts a search job
     - the job ends, is refused for its range, or the acquisition soft reset is set
   * - Export
     - 3
     - an export command
     - the DMA reports every beat written, or an error response that stops the export

A capture or export command that finds another owner is refused. It sets ``SnapErrorBusy`` and
changes nothing else. The acquisition engine is refused in the same way. For a host search job it
reports the refusal in its own error register, and for a sequencer request it sets no error bit and
asks again until the memory is free (see the acquisition document). The window registers each
access and acts on it one cycle later, one command a cycle, and the engine is checked after the
window in that cycle. A window command therefore wins the memory over an engine request made in the
cycle after the command's access, and the engine is refused.

Capture
-------

Write the antenna to ``SnapCaptureControl`` and the number of samples to ``SnapCaptureLength``, then
write ``SnapCommand`` with bit 0 set. The capture stores the next decimated samples of the selected
antenna, starting with the first ``decimated_valid`` after the command is taken, until the programmed
length is reached. A capture of 112,530 samples takes 11 ms. ``SnapStatusValidBit`` clears when a
capture starts and sets when it completes, and only then do ``SnapLength``, ``SnapBlanked``,
``SnapTimeLo`` and ``SnapTimeHi`` describe the new contents.

The start time is the receiver time of the first captured sample. Decimated sample k is formed at
the tick of full-rate sample 2k + 1 (see the front-end document), and the start time is that
sample's index on ``time_bus.sample_index``. Sample m of the capture therefore belongs to receiver
time start + 2m.

``SnapBlanked`` counts the captured samples that were blanked. A length of zero, or more than 112,530,
is refused with ``SnapErrorRange``.

Export
------

Write the host byte address (a multiple of 8) to ``SnapExportAddrLo`` and ``SnapExportAddrHi``, the
first word to ``SnapExportFirst`` and the number of 64-bit words to ``SnapExportWords``, then write
``SnapCommand`` with bit 1 set. The range must lie in the last completed capture: the first word plus
the count must not exceed ``ceil(SnapLength / 8)``, and the count must be at least one. A command
outside that range, or with no valid capture, is refused with ``SnapErrorRange``.

The export hands the address and count to the DMA through ``chp_export_if`` and then offers one word a
cycle in address order. The DMA writes them as a bulk transfer with the bandwidth that records leave
free (see the DMA document). When the DMA reports ``done``, ``SnapEventExportDone`` is set and the
memory is free. When it reports ``error``, the export stops, ``SnapErrorExport`` is set and the
memory is free, so a following capture is accepted.

Soft reset
----------

The snapshot soft reset (``ControlResetSnapshot`` in ``RegControl``) is registered together with the
window's accesses, so it acts from the cycle after the bit is set to the cycle after it clears, and
the window answers every access made while the bit is set with SLVERR. While it acts, every control
register of the window is held at its reset value. It ends a capture started from the window at
once, leaving ``SnapStatusValidBit`` clear, and frees the memory. An export that the DMA has already
taken cannot stop in the middle of a burst, so the snapshot goes on offering its remaining words as
zeros and frees the memory at ``done`` or ``error``. A capture or search owned by the acquisition
engine is left alone, because the engine's own soft reset releases it. ``SnapLength``,
``SnapBlanked``, the start time and the valid bit describe the memory contents and keep their
values.

Registers
---------

The window is ``WindowSnapshot`` (0x3000). It registers each access and answers it two cycles after
the request. Offsets are bytes inside the window. Bits not listed read
as zero and ignore writes. A write to a read-only register, a partial write, or an access to an offset
not listed answers SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``SnapCommand``
     - W
     - 0
     - Bit 0 starts a capture, bit 1 an export. Writing both is refused with ``SnapErrorBusy``.
       Reads as zero.
   * - 0x004
     - ``SnapStatus``
     - R
     - 0
     - Bits 1 to 0 owner, bit 4 valid capture held
   * - 0x008
     - ``SnapError``
     - R/W1C
     - 0
     - Sticky: bit 0 ``SnapErrorBusy``, bit 1 ``SnapErrorRange``, bit 2 ``SnapErrorExport``
   * - 0x00C
     - ``SnapIrqEnable``
     - RW
     - 0
     - Bit 0 capture done, bit 1 export done, bit 2 any error bit
   * - 0x010
     - ``SnapEvents``
     - R/W1C
     - 0
     - Sticky: bit 0 ``SnapEventCaptureDone``, bit 1 ``SnapEventExportDone``
   * - 0x014
     - ``SnapCaptureControl``
     - RW
     - 0
     - Bit 0 antenna (0 in the single build)
   * - 0x018
     - ``SnapCaptureLength``
     - RW
     - 112,530
     - Bits 16 to 0, samples to capture
   * - 0x01C
     - ``SnapLength``
     - R
     - 0
     - Samples of the last completed capture
   * - 0x020
     - ``SnapBlanked``
     - R
     - 0
     - Blanked samples of the last completed capture
   * - 0x024, 0x028
     - ``SnapTimeLo``, ``SnapTimeHi``
     - R
     - 0
     - Receiver time of the first sample of the last completed capture
   * - 0x02C, 0x030
     - ``SnapExportAddrLo``, ``SnapExportAddrHi``
     - RW
     - 0
     - Host byte address, bits 31 to 0 and 39 to 32
   * - 0x034
     - ``SnapExportFirst``
     - RW
     - 0
     - Bits 13 to 0, first word to export
   * - 0x038
     - ``SnapExportWords``
     - RW
     - 0
     - Bits 14 to 0, number of words to export

The interrupt cause of the window is a pulse whenever an event or error bit goes from clear to set
while its enable is set. It sets ``IrqSnapshot`` in ``RegIrqStatus``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst``
     - input
     - Clock and synchronous hardware reset
   * - ``samples``
     - ``chp_sample_if.sink``
     - Decimated stream and blanking flags
   * - ``time_bus``
     - ``chp_time_if.sink``
     - Receiver time of each tick
   * - ``acq``
     - ``chp_snapshot_if.memory``
     - Ownership requests and word reads of the acquisition engine
   * - ``export_port``
     - ``chp_export_if.source``
     - Bulk export to the DMA
   * - ``csr``
     - ``chp_csr_if.unit``
     - Register window ``WindowSnapshot``

The module takes the parameters ``NumAntennas`` and ``Samples`` (112,530 in the shipped builds, smaller
in unit tests).

Engine port
~~~~~~~~~~~

``chp_snapshot_if`` connects the acquisition engine. The engine holds ``acquire`` high for as long as
it wants the memory, with ``capture`` set when it wants a fresh capture first. If the memory is free
when ``acquire`` rises, ``granted`` rises in the next cycle and stays high until the engine drops
``acquire``. With ``capture`` set the owner is Capture until the capture completes, during which
``capturing`` is high, and then Search. If the memory is busy, ``refused`` pulses for one cycle and
the engine must drop ``acquire`` before it asks again. While ``granted`` is high the engine reads a
word by setting ``request`` with the word ``address``, and ``response`` and ``data`` follow exactly two
cycles later. The engine must not set ``request`` while ``capturing`` is high or in the cycle after it
falls, because the last word of the capture is written in that cycle and a read would get no
response. ``length`` and ``start_time`` give the last completed capture.

Tests
-----

The snapshot memory is tested with the acquisition engine in ``dv/acq`` (see the acquisition
document). ``acq_export`` and ``acq_export_error`` capture with blanked samples, export a range under
backpressure and compare every word with the captured samples, refuse a capture during the export and
an export past the capture, and end one export with an error response, after which a capture must be
accepted. ``acq_snapshot_soft_reset`` sets the snapshot soft reset in mid-capture (SLVERR while set, the
capture ended and the settings back to reset) and in mid-export, whose remaining words must arrive as
zeros before the memory is free for the next capture. ``acq_soft_reset`` and ``acq_refused`` cover
the engine's ownership, and every test checks the start time and the blanked count of its
captures.

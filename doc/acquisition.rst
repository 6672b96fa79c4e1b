Acquisition engine
==================

The acquisition engine (``chp_acq``) searches a snapshot for one PRN over a set of 500 Hz Doppler bins
and all code phases with one streaming FFT (``chp_acq_fft``, see the FFT document), which it uses for
forward and inverse transforms. It first computes the spectrum of the PRN's code from generator
settings that you load, so no PRN table is held anywhere. A search then rotates each block of
snapshot samples by the bin frequency, transforms it, multiplies the spectrum with the code spectrum
for both relative signs of the data and pilot codes, transforms back and adds the power of the
better sign into a non-coherent sum for every code phase. The last block of every bin feeds a
streaming top-4 peak list and a floor sum. The rules below bind the RTL, the reference model and the
float64 NumPy search alike.

The core passes two parameters. ``FftLog2`` sets the transform size N = 2^FftLog2 (15 in the shipped
builds) and ``CodeLength`` sets L, the number of chips and of code phases (10,230). A block is 2L
snapshot samples, and N must be at least 2L. Unit tests use small values with the same RTL. A
third parameter, ``WriteDepth``, sets the depth of the spectrum write queue (128). Only the
testbench changes it.

Code spectrum
-------------

The code command generates L chips at one sample per chip from the generator settings in ``AcqXa``,
``AcqXbi``, ``AcqXbq`` and ``AcqCodeLengths``. The generators follow the correlator document exactly
(13-stage registers, output in bit 12, XA restarting from its initial state after the short cycle and
all three at the code length). Chip k (k = 0 to L − 1) enters the FFT as

.. code-block:: none

   re = (1 - 2·cI[k]) · 2^a        im = (1 - 2·cQ[k]) · 2^a

with a = ``AcqCodeControl`` bits 3 to 0 (0 to 14), followed by N − L zeros. The transform uses the scaling
schedule in ``AcqCodeControl`` bits 8 + FftLog2 − 1 to 8, and its output X[k] is stored as 16-bit
complex words in natural order. The command takes two passes of N cycles (the second pushes the
spectrum out of the pipeline) and sets ``AcqStatusCodeReadyBit``, which a soft reset clears. It needs
no samples, so you can run it while a capture fills the snapshot.

Search
------

A job searches B blocks (1 to 16) in each of K bins (1 to 63). Bin i has the frequency word

.. code-block:: none

   F[i] = AcqFreqFirst + i · AcqFreqStep      (mod 2^32)

in the scaling of the correlator's carrier frequency word: signed cycles per 20.46 Msps sample × 2^32.
500 Hz is 104,960, the reset value of ``AcqFreqStep``. Block b (b = 0 to B − 1) covers snapshot
samples b·S to b·S + 2L − 1, where S is ``AcqStride``. The job is refused unless
(B − 1)·S + 2L does not exceed ``SnapLength``. With S = 6,138 sixteen blocks fill the 112,530
samples exactly.

Rotation
~~~~~~~~

Within a block the phase P (32 bits) starts at zero on the first sample and grows by 2·F[i] after
each sample, because a decimated sample spans two full-rate samples. With j = P[31:26] the table
values are

.. code-block:: none

   C[j] = round(127·cos(2π(j + 0.5)/64))      S[j] = round(127·sin(2π(j + 0.5)/64))

and the sample x = i + jq (4-bit two's complement) enters the FFT as the exact value

.. code-block:: none

   re = i·C[j] + q·S[j]        im = q·C[j] − i·S[j]

that is x·e^(−jθ), which lies within ±2,032. The 2L rotated samples are followed by N − 2L zeros and
transformed with the schedule in ``AcqForwardScale`` into the spectrum S_b[k].

Sign hypotheses
~~~~~~~~~~~~~~~

Two inverse passes follow, one for each relative sign of the data and pilot replicas. The first
transforms ``S_b[k]·conj(X[k])``, which correlates with ``cI + j·cQ``, and the second
``S_b[k]·X[(N − k) mod N]``, which correlates with ``cI − j·cQ``. Each product component is formed
exactly in 33 bits and then rounded and saturated to 16 bits:

.. code-block:: none

   v' = saturate16((v + 2^(p−1)) >>> p)      (v' = saturate16(v) for p = 0)

with p = ``AcqJobControl`` bits 28 to 24. A saturation sets ``AcqErrorProductSaturation``. The inverse
passes use the schedule in ``AcqInverseScale``. Output lag l of an inverse pass is valid for
l = 0 to L − 1, where the whole code period lies inside the block, and its power is

.. code-block:: none

   w = (re² + im²) >> s

with s = ``AcqJobControl`` bits 20 to 16. Use s = ceil(log2(B)) unless you have a reason to differ.

Sign hypothesis per block
~~~~~~~~~~~~~~~~~~~~~~~~~

The relative sign of I5 and Q5 is the product of NH10, NH20 and the data symbol, so it changes from
one 1 ms block to the next (over one NH20 period NH10 xor NH20 is ``00001001100101111011``). A block
therefore carries the signal in one hypothesis only, and which one is not known in advance. The
engine chooses the hypothesis afresh for every block and lag:

1. The first inverse pass of a block writes w of every valid lag into the hypothesis buffer.
2. The second pass reads the hypothesis buffer at the same lag, takes the larger of the two powers and
   adds it with saturation into the non-coherent sum (the first block writes instead of adding).

The non-coherent store thus holds one sum per lag, built from the better hypothesis of each block.
Summing each hypothesis separately over all blocks would put the signal of roughly half the blocks into
each sum and the noise of all of them, about 3 dB below the per-block choice, and a model written the
same way would not notice. The NumPy search that checks the peak-to-floor figure makes the same
per-block choice.

Non-coherent sum
~~~~~~~~~~~~~~~~

Block b starts b·S samples into the snapshot, so its lag l belongs to code phase

.. code-block:: none

   q = (l + b·S) mod L

and code phase q is where the code epoch (chip 0) falls: snapshot sample q, q + L, q + 2L and so on
start a code period. With u the larger of the two powers of lag l,

.. code-block:: none

   sum[q] = u                                 for b = 0
   sum[q] = min(sum[q] + u, 2^32 − 1)         for b > 0

A saturated add sets ``AcqErrorSumSaturation``. The sums are 32-bit words in one ``chp_ram_1p`` of L
words. Valid lags leave an inverse pass only with even output indices, so the store is read on even
cycles and written on odd ones, and a single-port macro suffices whatever the order of q.

Peaks and floor
~~~~~~~~~~~~~~~

After the last block of a bin, its L final sums are offered in output order to a top-4 list: the
order is l = bitrev(j) for j = 0, 1, ..., N − 1 (bit reversal over FftLog2 bits), skipping l ≥ L,
and each candidate carries its q, its bin i and its sum. Bins are offered in increasing i. Two
entries are neighbours when their bins differ by at most one and their circular code-phase distance
min(|q − q'|, L − |q − q'|) is at most E (``AcqExclusion``, reset 2). The list holds up to four
entries in descending order of power, and a candidate c is handled as follows:

1. If some entries are neighbours of c, c replaces all of them when its power is greater than every
   one of theirs, and is dropped otherwise.
2. Otherwise c is inserted when the list holds fewer than four entries or c's power is greater than
   the weakest entry's, which then leaves the list.

An inserted candidate goes after every entry of equal or greater power. Once a bin's candidates are
done, each entry from that bin takes the sums of its two neighbouring code phases, (q − 1) mod L as
early and (q + 1) mod L as late, from the same bin.

The floor sum adds the final sum of every code phase of every bin into 56 bits, peaks included. At
the end of the job a sequential divider forms

.. code-block:: none

   floor mean = floor(floor sum / (K·L))          saturated to 2^32 − 1
   ratio      = floor(256 · power[0] / power[1])  saturated to 0xFFFF, and 0xFFFF when power[1] = 0

so the secondary-peak ratio is unsigned 8.8 fixed point.

Refine job
~~~~~~~~~~

With ``AcqRefineBit`` set, two more bins follow the search, at F − step/2 and F + step/2, where F is
the frequency word of peak 0 and step/2 is ``AcqFreqStep`` shifted right arithmetically by one. With
the reset step that is ±250 Hz. They use the same blocks and settings, feed neither the peak list
nor the floor, and report the final sums at peak 0's code phase as the below and above powers.
Together with the early and late sums they let the handoff interpolate Doppler and code phase.

Pass schedule and time
~~~~~~~~~~~~~~~~~~~~~~

Each pass streams N samples into the FFT, one a cycle, and a pass's output leaves while the next
pass streams in. Spectra of forward passes go to two ping-pong buffers, so the forward pass of the
next block streams in ahead of the two inverse passes of the current one. The pass order of a job is

.. code-block:: none

   F(0), F(1), I0(0), I1(0), F(2), I0(1), I1(1), ..., I0(last), I1(last), zero pass

where F(n), I0(n) and I1(n) are the forward and the two inverse passes of the n-th (bin, block) pair
in bin-major order, and the zero pass pushes the last output out. A search therefore takes
(3·K·B + 1)·N cycles plus a few hundred, and a refine job adds (6·B + 1)·N.

The last outputs of F(0) leave the FFT while I0(0) already reads the same buffer. Each spectrum
buffer is therefore split into two single-port banks by address parity, so natural-order reads leave
each bank free on every other cycle, and the forward outputs pass through a write queue of 128
entries that writes its head whenever the head's bank is not being read. At 32,768 points the
addresses still queued are never among those that I0(0) reads before the queue has drained. At
smaller transform sizes that is not guaranteed, so builds with ``FftLog2`` below 15, and every run
with a single (bin, block) pair, put one extra zero pass between F(0) or F(1) and I0(0).

The write queue cannot refuse a write, because the FFT has no backpressure, so the source holds
back instead. ``chp_acq_spectrum`` counts every sample that the source has sent towards the FFT
and that has not yet left it, whatever its pass, and adds the write waiting in the sink's output
register and the entries in the queue. The source sends a sample only while that sum is below the
queue depth. The FFT marks every sample that leaves it with ``out_step``, including those dropped
after a reset, so the count returns to zero whatever the FFT's latency. At 32,768 points about 80
samples are in flight, and the backlog of the last F(0) writes behind the reads of I0(0) briefly
fills the rest. The source then waits 18 cycles once per run, which adds nothing measurable to a
search. The bench prints the count at the end of every test, and ``acq_full_size`` measured the 18.
A write that meets the engine's reset is dropped with everything else in flight and is not an
overflow.

The full search of one
PRN (41 bins, 10 blocks, both hypotheses) is 1,231 passes of 32,768 cycles, 492.9 ms at 81.84 MHz,
against the budget of 493 ms. With the code spectrum computed during the capture, that is the whole
engine time. ``make acq_search`` runs this search on the engine's testbench and prints the cycle
count, which ``AcqCycles`` also gives for every job. It measured 40,337,701 cycles (492.88 ms).

Commands and jobs
-----------------

Write the generator and job registers, then ``AcqCommand``. Bit 0 starts the code command and bit 1
a search job. The engine copies every setting when it starts a command, so you can write the
registers for the next job while one runs, and the running job never sees them. A search job:

1. is refused with ``AcqErrorBusy`` if a command or a sequencer request is running,
2. is refused with ``AcqErrorSettings`` if B is 0 or above 16, K is 0, or S is 0,
3. is refused with ``AcqErrorNoCode`` if no code spectrum is ready,
4. asks the snapshot for the memory and is refused with ``AcqErrorSnapshotBusy`` if it has another
   owner,
5. is refused with ``AcqErrorRange`` and releases the memory if its last block runs past
   ``SnapLength`` (no valid capture counts as length zero),
6. runs, then writes the results, sends the records and the sequencer result, sets
   ``AcqIrqDoneBit`` in ``AcqError`` and releases the memory.

A code command while anything runs is refused with ``AcqErrorBusy``. A refused command changes no
result register. Writing both bits at once starts the code command and refuses the search.

Sequencer requests
~~~~~~~~~~~~~~~~~~

The sequencer asks for a narrow search with an ``acq_request_t`` on ``acq_requests``. The engine
takes a request only when no command runs, so a request waits behind a job in progress, and host
commands that arrive while it runs are refused with ``AcqErrorBusy``. For a request the engine asks
the snapshot for a fresh capture (antenna and length from the snapshot window, waiting while the
memory has another owner), computes the code spectrum from the request's generator settings while
the capture runs, and then searches ``bin_count`` bins (0 counts as 1) with

.. code-block:: none

   AcqFreqFirst = carrier_freq − ((bin_count − 1) >> 1) · AcqFreqStep

and the blocks, stride and scaling of the job registers, always with the refine job. It answers with
one ``acq_result_t`` on ``acq_results`` with ``named_channel`` and ``from_request`` set.
``carrier_freq`` in both has the scaling of the correlator's carrier frequency word. A request whose
blocks run past the capture answers with every power zero.

Cancels
~~~~~~~

The sequencer sends a cancel naming a channel on ``acq_cancels`` when it stops waiting for that
channel's request. The engine takes a cancel in every cycle outside hardware reset, and it ends the
sequencer request of that channel as follows.

- A request that is offered on ``acq_requests`` is taken in the cycle of the cancel and is not run,
  even while a host job or another channel's request runs. A cancel that arrives during the acquisition soft reset is kept, and
  the request is taken and dropped in the first cycle after the soft reset.
- A request that runs is stopped in the cycle of the cancel. The engine drops ``acquire``, which
  also ends a capture for the request, and holds the FFT, the pass source, the sink, the spectrum
  stores and the divider in reset for 3 cycles, so that snapshot reads in flight land there. It is
  idle (engine state 0) from the fourth cycle after the cancel and accepts a host command from then
  on. ``AcqStatus`` shows engine state 14 in the 3 cycles before.

A cancelled request writes no result register, sends no result or record and does not count in
``AcqJobs``. The code-ready bit stays clear unless the request's code spectrum was complete, in which
case it is set for the request's code, as after a finished request. The engine ignores a cancel that
names a channel whose request it does not hold, and one that arrives once the request's answer is
being reported (engine states 11 and 12), so that answer still goes out. A cancel never ends a host
job, whatever channel ``AcqJobChannel`` names.

Results to the sequencer
~~~~~~~~~~~~~~~~~~~~~~~~

Every finished job sends one ``acq_result_t``. ``named_channel`` and ``channel`` come from
``AcqJobChannel`` for a host job and from the request for a sequencer request.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``from_request``
     - 1 for the answer to a sequencer request, 0 for a host job
   * - ``snapshot_time``
     - Start time of the searched capture
   * - ``lag``, ``carrier_freq``, ``peak_power``
     - Code phase q, frequency word and power of peak 0
   * - ``early_power``, ``late_power``
     - Sums at (q − 1) mod L and (q + 1) mod L
   * - ``below_power``, ``above_power``
     - Refine sums at q, zero without the refine job
   * - ``floor_power``
     - Floor mean

``lag`` is the epoch sample q in every result, host job or request, and the sequencer passes it on
unchanged. The loop engine's handoff program turns it into the chip of the signal at
``snapshot_time`` (loop document, Handoff).

The result waits for ``ready``. The engine starts no further command until it is taken.

Records
~~~~~~~

With ``AcqRecordBit`` set, a finished job sends two acquisition records (type 0x06) through the DMA.
The header carries the job channel when it is named (0xFF otherwise), generation and task number
zero, the low 16 bits of ``AcqJobs`` as sequence number, and in its flags bit 0 the part (0 or 1),
bit 1 named channel, bit 2 refined and bit 3 sequencer request (``from_request`` of the result). The time word is the snapshot start time.

.. list-table::
   :header-rows: 1

   * - Word
     - Part 0
     - Part 1
   * - 2
     - Bits 31 to 0 power of peak 0, 63 to 32 power of peak 1
     - Early and late sums of peak 0
   * - 3
     - Powers of peaks 2 and 3
     - Early and late sums of peak 1
   * - 4
     - Code phases of peaks 0 to 3, 16 bits each from bit 0
     - Early and late sums of peak 2
   * - 5
     - Bins of peaks 0 to 3, 8 bits each from bit 0, ratio in bits 47 to 32, result flags in bits
       63 to 48
     - Early and late sums of peak 3
   * - 6
     - Floor mean in bits 31 to 0, frequency word of peak 0 in bits 63 to 32
     - Floor sum in bits 55 to 0
   * - 7
     - Refine below and above powers
     - ``AcqCycles`` in bits 31 to 0

Part 1 follows part 0 64 cycles later, the spacing that the DMA gives the acquisition source (see
the DMA document, Spacing of the sources). A record the DMA drops sets ``AcqErrorRecordDrop``.

Errors and soft reset
~~~~~~~~~~~~~~~~~~~~~

An FFT frame that saturated sets ``AcqErrorFftOverflow``. FFT overflow, product saturation and sum
saturation of the job are also in ``AcqResultFlags`` bits 0 to 2, which start clear for each job. The
results are meaningful whatever these flags say, but a saturated peak is smaller than its true value.

The acquisition soft reset (``ControlResetAcq``) ends a command or request at once, resets the FFT,
drops a sequencer request in progress without an answer, releases the snapshot, clears the code-ready
bit and returns every register of the window to its reset value for as long as it is set. The window
answers every access with SLVERR while it is set, and ``acq_requests`` takes nothing. A cancel
that arrives meanwhile is kept (see `Cancels`_). The
non-coherent store, the spectrum buffers and the code spectrum are rewritten by the next commands
before they are read.

Registers
---------

The window is ``WindowAcq`` (0x2C00). Offsets are bytes inside the window. Bits not listed read as
zero and ignore writes. A write to a read-only register, a partial write, or an access to an offset
not listed answers SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``AcqCommand``
     - W
     - 0
     - Bit 0 code command, bit 1 search job. Reads as zero.
   * - 0x004
     - ``AcqStatus``
     - R
     - 0
     - Bit 0 busy, bit 1 code ready, bit 2 snapshot owned, bit 3 sequencer request running, bits 7
       to 4 engine state (0 idle)
   * - 0x008
     - ``AcqError``
     - R/W1C
     - 0
     - Sticky: bit 0 busy, 1 snapshot busy, 2 range, 3 no code, 4 settings, 5 FFT overflow, 6 product
       saturation, 7 sum saturation, 8 record drop, 9 job done
   * - 0x00C
     - ``AcqIrqEnable``
     - RW
     - 0
     - One enable per bit of ``AcqError``
   * - 0x010, 0x014, 0x018
     - ``AcqXa``, ``AcqXbi``, ``AcqXbq``
     - RW
     - L5 taps, all ones
     - Bits 12 to 0 taps, bits 28 to 16 initial state
   * - 0x01C
     - ``AcqCodeLengths``
     - RW
     - 8,190 and 10,230
     - Bits 13 to 0 code length, bits 29 to 16 XA short cycle
   * - 0x020
     - ``AcqCodeControl``
     - RW
     - a = 8, schedule 0
     - Bits 3 to 0 code amplitude exponent a, bits 8 + FftLog2 − 1 to 8 code scaling schedule
   * - 0x024
     - ``AcqForwardScale``
     - RW
     - 0
     - Bits FftLog2 − 1 to 0, scaling schedule of forward passes
   * - 0x028
     - ``AcqInverseScale``
     - RW
     - 0
     - Bits FftLog2 − 1 to 0, scaling schedule of inverse passes
   * - 0x02C
     - ``AcqJobControl``
     - RW
     - 0x40000101
     - Bits 4 to 0 blocks B, 13 to 8 bins K, 20 to 16 power shift s, 28 to 24 product shift p, bit
       29 refine, bit 30 records
   * - 0x030
     - ``AcqJobChannel``
     - RW
     - 0
     - Bits 5 to 0 channel, bit 8 named
   * - 0x034
     - ``AcqFreqFirst``
     - RW
     - 0
     - Frequency word of bin 0
   * - 0x038
     - ``AcqFreqStep``
     - RW
     - 104,960
     - Bin step word
   * - 0x03C
     - ``AcqStride``
     - RW
     - L
     - Bits 16 to 0, block stride S in samples
   * - 0x040
     - ``AcqExclusion``
     - RW
     - 2
     - Bits 3 to 0, neighbour distance E in code phases
   * - 0x080 + 16·n
     - ``AcqPeakLag``
     - R
     - 0
     - Peak n (0 to 3): bits 13 to 0 code phase q, bits 21 to 16 bin
   * - 0x084 + 16·n
     - ``AcqPeakPower``
     - R
     - 0
     - Power of peak n
   * - 0x088 + 16·n, 0x08C + 16·n
     - ``AcqPeakEarly``, ``AcqPeakLate``
     - R
     - 0
     - Sums at (q − 1) mod L and (q + 1) mod L
   * - 0x0C0, 0x0C4
     - ``AcqFloorLo``, ``AcqFloorHi``
     - R
     - 0
     - Floor sum, bits 31 to 0 and 55 to 32
   * - 0x0C8
     - ``AcqFloorMean``
     - R
     - 0
     - Floor mean
   * - 0x0CC
     - ``AcqRatio``
     - R
     - 0
     - Bits 15 to 0, secondary-peak ratio (8.8)
   * - 0x0D0, 0x0D4
     - ``AcqRefineBelow``, ``AcqRefineAbove``
     - R
     - 0
     - Refine sums at peak 0's code phase
   * - 0x0D8
     - ``AcqPeakFreq``
     - R
     - 0
     - Frequency word of peak 0
   * - 0x0DC
     - ``AcqCycles``
     - R
     - 0
     - Cycles of the last finished job, from the command to the results
   * - 0x0E0, 0x0E4
     - ``AcqTimeLo``, ``AcqTimeHi``
     - R
     - 0
     - Start time of the searched capture
   * - 0x0E8
     - ``AcqResultFlags``
     - R
     - 0
     - Bit 0 FFT overflow, 1 product saturation, 2 sum saturation, 3 refined, 4 named, bits 11 to 8
       one bit for each valid peak (bit 8 for peak 0)
   * - 0x0EC
     - ``AcqJobs``
     - R
     - 0
     - Finished jobs, wrapping

Result registers change only when a job finishes, all in the same cycle, and keep their values until
the next one finishes. The interrupt cause of the window is a pulse whenever a bit of ``AcqError``
goes from clear to set while its enable is set. It sets ``IrqAcq`` in ``RegIrqStatus``.

Structure
---------

``chp_acq`` joins the parts below, one module to a file in ``rtl/acq``. The FFT and its own modules
are described in the FFT document.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``chp_acq``
     - ports, engine soft reset, the stores and the FFT
   * - ``chp_acq_csr``
     - register window, commands, result registers, interrupt cause
   * - ``chp_acq_control``
     - command and request sequencing, snapshot claim, range check, peak frequency, refine job,
       ratio and floor division, error causes
   * - ``chp_acq_schedule``
     - pass order of a job and the bin, block, buffer and lag offset of each pass
   * - ``chp_acq_report``
     - result of a finished job, the result to the sequencer and the two records
   * - ``chp_acq_source``
     - FFT input streams, which are the snapshot reads and their rotation, the code generators and
       the spectrum products
   * - ``chp_acq_sink``
     - FFT output handling, which covers the spectrum writes, the power of each lag, the
       non-coherent sums and the feed of the peak list
   * - ``chp_acq_spectrum``
     - spectrum and code spectrum stores, the spectrum write queue and its credit count
   * - ``chp_acq_peaks``
     - streaming top-4 peak list with neighbour exclusion
   * - ``chp_acq_multiply``
     - two-stage signed multiplier
   * - ``chp_acq_divide``
     - sequential divider for the ratio and the floor mean
   * - ``chp_acq_checker``
     - assertions, bound to ``chp_acq``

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
   * - ``snapshot``
     - ``chp_snapshot_if.reader``
     - Ownership and word reads of the snapshot memory
   * - ``acq_requests``
     - ``chp_stream_if.sink`` of ``acq_request_t``
     - Narrow searches from the sequencer
   * - ``acq_cancels``
     - ``chp_stream_if.sink`` of ``channel_t``
     - Cancels of sequencer requests, taken in every cycle outside hardware reset
   * - ``acq_results``
     - ``chp_stream_if.source`` of ``acq_result_t``
     - One result per finished job
   * - ``records``
     - ``chp_record_if.source``
     - Acquisition records to the DMA
   * - ``csr``
     - ``chp_csr_if.unit``
     - Register window ``WindowAcq``

Memories
--------

The macros follow from the selection rule of the memories document.

.. list-table::
   :header-rows: 1

   * - Store
     - Wrapper
     - Words × bits at full size
     - Built from
   * - Code spectrum
     - ``chp_ram_1p``
     - 32,768 × 32
     - 4 × 1P 8192x32
   * - Spectrum buffers, ping and pong, two banks each
     - ``chp_ram_1p``
     - 4 × 16,384 × 32
     - 8 × 1P 8192x32
   * - Spectrum write queue
     - ``chp_fifo`` (``chp_ram_2p``)
     - 128 × 48
     - 3 × 2P 256x16
   * - Hypothesis buffer
     - ``chp_ram_1p``
     - 10,230 × 32
     - 10 × 1P 1024x32
   * - Non-coherent sums
     - ``chp_ram_1p``
     - 10,230 × 32
     - 10 × 1P 1024x32

The FFT's own delay lines are listed in the FFT document.

Testbench
---------

The engine and the snapshot memory have a testbench of their own in ``dv/acq``. It drives the
decimated stream from a model of up to two satellites (4-bit samples of
A·(d·cI + j·cQ)·e^{jθ} plus Gaussian noise, with the relative sign following NH10 xor NH20 from one
code period to the next), captures it, and compares every result register, both records and the
sequencer result with a float search written from this document in SystemVerilog real arithmetic
(``dv/acq/acq_ref_pkg.sv``). The float search uses the same rotation table, scaling schedules and
per-block sign rule, and keeps every final sum, so code phase and bin are compared exactly wherever
a peak stands clear of the next one by more than the tolerance.

A power P from the engine must lie within 0.03·P_model + 0.03·F + 4·B of the model, where F is the
model's floor mean. The first term covers the rounding of the FFT stages and of the product, which
moves each inverse output by a few LSB and so a strong peak's power by well under 1 %. The second
covers the same few LSB on lags near the floor, where 2·|r|·δr is comparable with F, and the last
covers the truncation of w by the power shift, at most one LSB a block. The ratio must agree within
7 % (both of its powers within 3 %) and the floor sum within 3 %. The bench runs at 256 points and
a code length of 100 (a snapshot of 1,100 samples, 11 code periods), once more so with a write
queue of 16 entries (``tb_acq_shallow``), and once at full size.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``acq_search``
     - Five bins, four blocks and the refine job, then a second job with a named channel and no
       refine: every result register, both records and the sequencer result
   * - ``acq_strong_weak``
     - One strong and one weak satellite at 16 blocks and a 0.6-period stride: both peaks, the
       saturated sums and the saturation status
   * - ``acq_stride``
     - Sixteen blocks at a 0.6-period stride (6,138 samples at full size): peak at the model's lag
   * - ``acq_sign_per_block``
     - Relative sign changing from block to block over ten blocks, summed by the per-block rule
   * - ``acq_soft_reset``
     - Acquisition soft reset in mid-search: SLVERR while set, the snapshot released, a capture
       accepted in the first cycles after, no result from the ended job, then a clean search
   * - ``acq_soft_reset_sweep``
     - Eight soft resets, 3,000 to 3,679 cycles after the start of a search and 97 cycles apart, so
       that some land while spectrum writes are in flight: each ends the job and releases the
       snapshot, none gives a result, then a clean search
   * - ``acq_export``, ``acq_export_error``
     - Capture with blanked samples and export of a range under backpressure, word for word; an
       error response in mid-export, which releases the memory for a capture; refused commands
   * - ``acq_refused``
     - Search without a code spectrum, without a capture, past the snapshot, with zero blocks and
       during a capture; code command during a capture; commands during a search and settings
       written during it, which leave the running job unchanged
   * - ``acq_request``
     - A sequencer request that waits for a running capture, captures, computes the code spectrum
       from its own generator settings and answers with the refine powers, a named channel and
       ``from_request`` set, which both records carry in flag bit 3
   * - ``acq_request_cancel``
     - Ten cancels of a running request, one in each state of its run (setup, claim behind a host
       capture, code spectrum, capture, check, prime, passes, peak, ratio and floor), each of which
       must leave the engine idle within 4 cycles with the snapshot free, no result, record or job
       count. The bench prints the longest wait on a line beginning ``FIGURE``. Then a
       cancel naming another channel, which the request must outlive with its answer, a cancel of a
       request offered behind a host job that names the same channel, which must take the request off
       the port and let the host job finish with ``from_request`` clear, a cancel during the soft
       reset, after which the offered request must not run, and a clean host search
   * - ``acq_full_size``
     - 32,768 points, code length 10,230, two bins of one block against the model
   * - ``acq_search_shallow``, ``acq_request_shallow``, ``acq_soft_reset_sweep_shallow``
     - ``acq_search``, ``acq_request`` and ``acq_soft_reset_sweep`` with a write queue of 16
       entries, fewer than the samples in flight, so that the source often waits for credit. The
       bench checks that it waited at least once.

Run them with ``python3 scripts/run_tests.py acq_``. ``make acq_search`` runs the full search of one
PRN (41 bins, 10 blocks, both hypotheses, no refine) at full size and prints the engine cycles
against the 493 ms cycle budget and the 600 ms limit.

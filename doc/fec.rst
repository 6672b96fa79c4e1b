Symbol and FEC unit
===================

The symbol and FEC unit (``chp_fec``) takes the 100 sps soft symbols of every channel's data
component from the IDU, pairs them, and decodes the K = 7, rate 1/2 convolutional code of the L5
navigation message with one shared soft-decision Viterbi decoder. The decoded bits are collected per
channel and leave as bit-stream records through the record DMA. The decoder works on one channel
at a time. Each channel's path metrics, survivor decisions and bit buffer stay in SRAM between its
steps, so 48 channels share four add-compare-select units.

Every rule below is integer arithmetic, so a reference decoder that follows it reproduces every
decoded bit and every record field exactly.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Interface
     - Use
   * - ``clk``, ``rst``
     - wires
     - Clock, synchronous active-high reset
   * - ``symbols``
     - ``chp_stream_if.sink`` of ``symbol_t``
     - Soft symbols from the IDU
   * - ``ctrl``
     - ``chp_unit_ctrl_if.unit``
     - Generation switches, aborts and their acknowledges
   * - ``bit_records``
     - ``chp_record_if.source``
     - Bit-stream records to the DMA
   * - ``csr``
     - ``chp_csr_if.unit``
     - Register window ``WindowFec``, soft reset ``ControlResetFec``, interrupt ``IrqFec``
   * - ``viterbi_g1``, ``viterbi_g2``
     - ``logic [6:0]``
     - Code polynomials from ``RegViterbi``, reset to ``ViterbiG1L5`` (171 octal) and
       ``ViterbiG2L5`` (133 octal)

The parameter ``NumChannels`` (48 at full size) sets the number of channels.

Symbols and pair alignment
--------------------------

The L5 specification (IS-GPS-705, *Navstar GPS Space Segment / User Segment L5 Interfaces*,
section 3.3.3.1.1, Forward Error Correction) encodes the 50 bps message continuously, without tail
bits at message boundaries, and puts the G1 symbol of each data bit in the first half of its 20 ms
bit period. The NH20 code on Q5 is synchronized with that 20 ms data bit (*GPS L5 Software Receiver
Development for High-Accuracy Applications*, section 2.3). The first symbol after an NH20 boundary is
therefore the G1 symbol of a pair, and the symbol after it is the G2 symbol. The IDU marks that first
symbol with ``nh20_start``, and the unit pairs symbols by this flag alone:

- a symbol with ``nh20_start`` set opens a pair as its G1 symbol;
- a symbol with ``nh20_start`` clear closes the open pair as its G2 symbol.

A symbol that does not fit resolves the ambiguity with an erasure instead of a guess. If a symbol
with ``nh20_start`` set arrives while a pair is open, the open pair is closed with an erased G2 symbol
first. If a symbol with ``nh20_start`` clear arrives while no pair is open, an erased G1 symbol opens a
pair for it. Both count as a slip in ``FecSlips``. An inserted erasure takes the generation, task
number and sample time of the symbol that caused it. Because message boundaries fall on data-bit
boundaries (300 bits in 6 s) and the code runs across them, the decoder needs no message framing.

A symbol with ``erasure`` set (an interval the IDU discarded) enters the pair with zero confidence,
whatever its value.

Each channel has a FIFO of eight symbols (four pairs). A symbol that opens a pair is stored only if
two places are free, so a pair is never split, and a symbol that closes a pair always has its place.
A symbol that finds no room is dropped and counted in the channel's ``FecOverflow`` counter.
Inserted erasures take their places the same way. Symbols for a channel that is not running, or
whose task number is not the channel's current one, are dropped and counted in ``FecStale``.

The input takes one symbol and then holds ``ready`` low for one cycle, or for two when an erasure is
inserted. While ``rst`` is asserted, and during a soft reset as described under `Reset`_, ``ready``
is low.

Decoder
-------

Code
~~~~

The encoder state before data bit u[n] is s = (u[n-1], ..., u[n-6]) as a 6-bit number with u[n-1]
in bit 5. The register r = 64·u[n] + s is 7 bits wide, and the two code symbols are

.. code-block:: none

   c1 = parity(r & G1)        (G1 symbol, sent first)
   c2 = parity(r & G2)        (G2 symbol)

with G1 = ``viterbi_g1`` and G2 = ``viterbi_g2``. Bit 6 of a polynomial taps the newest bit, so the
L5 values 171 and 133 octal are 1 + D + D² + D³ + D⁶ and 1 + D² + D³ + D⁵ + D⁶. The next state is
r >> 1, so the state n reached by the transition has the data bit in bit 5, and its two
predecessors are p = 2·(n mod 32) + x for x = 0 and 1, with r = 2·n + x.

Branch costs
~~~~~~~~~~~~

A soft symbol v (8-bit two's complement) is positive for code bit 0. It is clipped to
q = max(v, -127), and its cost against a code bit c is

.. code-block:: none

   cost(v, c) = 127 - q   for c = 0
   cost(v, c) = 127 + q   for c = 1
   cost(v, c) = 0         for an erased symbol, either c

The branch cost of a transition is cost(v1, c1) + cost(v2, c2), from 0 to 508. Smaller is better.

Add, compare, select
~~~~~~~~~~~~~~~~~~~~

Each pair is one step. For every new state n the two candidates are M[p] + branch(r) with the
metrics M of the previous step. The survivor is the smaller candidate, and on a tie the even
predecessor (x = 0) wins. The decision bit of state n is x of the survivor. A channel's first step
after a start, retask, abort or soft reset takes every previous metric as zero.

Path metrics are 13 bits wide and wrap modulo 8,192. Candidates and metrics are compared through
the sign bit of their 13-bit difference, which gives the same result as comparing the unbounded
integers, because within one step no two metrics differ by more than 6 × 508 = 3,048 (every state is
reached from the best state of six steps earlier) and a candidate adds at most 508. No normalization
step is needed, and a reference decoder can use plain integers.

Traceback and decision
~~~~~~~~~~~~~~~~~~~~~~

After step t the best state is the one with the smallest metric, the lowest state number winning a
tie. Let D be the traceback depth in ``FecTraceback`` (1 to 64) and let t count the steps from 0 since
the channel's context was last cleared. From step t = D on, every step decodes one bit: starting
from the best state s, D times

.. code-block:: none

   s = 2·(s mod 32) + d[t-i][s]        for i = 0, 1, ..., D-1

where d[k][s] is the decision of state s at step k, and the decoded bit is bit 5 of the final s. It is
the data bit of step t - D, so bits leave D steps (20·D ms) behind their symbols and the first D bits
of a channel's stream are decoded first, at step D. Steps before D decode nothing. The decisions of
the last 64 steps are kept per channel. The bits still inside the traceback window are not flushed
and are lost when the channel is aborted or retasked.

The traceback depth, record length and polynomials are taken at the start of each step. A change
of the depth while channels decode moves the decoded bit of each later step, so bits are repeated
or skipped at the change. Change them while no channel runs, or restart the channels.

Bit-stream records
~~~~~~~~~~~~~~~~~~

Decoded bits collect per channel. When a step brings a channel's count to ``FecRecordBits`` (1 to
64) or more, the bits leave as one record and the count starts again. The record format is
``chp_pkg::record_t``:

.. list-table::
   :header-rows: 1

   * - Field
     - Contents
   * - ``header.record_type``
     - ``RecordBitStream`` (0x05)
   * - ``header.channel``
     - Channel
   * - ``header.generation``, ``header.task_num``
     - Of the G1 symbol of the step that completed the record
   * - ``header.sequence_num``
     - Record count of the channel, from 0 after each start, retask, abort or soft reset, wrapping
   * - ``header.flags``
     - Number of bits in the record
   * - ``time_stamp``
     - Sample time of the G1 symbol of the step that completed the record. The last bit of the
       record belongs to the pair D steps earlier.
   * - ``payload[0]``
     - Bits, the oldest in bit 0
   * - ``payload[1]``
     - [6:0] G1, [14:8] G2, [22:16] traceback depth D, as used by that step
   * - ``payload[5:2]``
     - Zero

A record is sent for one cycle and is never held back. A record that the DMA drops (``dropped``
asserted in the next cycle) is counted in ``FecRecordDrops``, and its bits are lost.

Schedule and throughput
~~~~~~~~~~~~~~~~~~~~~~~

A scan visits one channel per cycle and starts a step for the first channel with a complete pair
while the decoder is idle, so channels are served round robin. A step reads the pair (4 cycles),
loads the context (2 cycles), runs two butterflies every 6 cycles (96 cycles), stores the 64 decision
bits, traces back at one decision per cycle (D + 3 cycles) and writes the context. The longest step,
measured from the pair read to the record, is held in ``FecStepCycles``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Need
     - Measured
     - Make target (test)
   * - Longest step, traceback depth 64
     - 
     - 171 cycles
     - ``make test`` (``fec_throughput48``)
   * - Step capacity
     - 2,400 steps/s (48 channels at 50 bps)
     - 478,596 steps/s
     - ``make test`` (``fec_throughput48``)
   * - All 48 channels complete a pair at once, time to decode every pair
     - 818,400 cycles (one symbol period)
     - 7,008 cycles (86 µs)
     - ``make test`` (``fec_throughput48``)

The four-pair FIFO therefore never fills at the real symbol rate.

Abort, retask and commits
-------------------------

The unit keeps no per-channel configuration, so it reports every generation switch done in the
cycle after it (``ctrl.done_valid``). A switch with ``started`` set (a start or retask) opens the
channel under the new task number and clears its FIFO, its pair alignment and its decoder context,
so the next step starts from zero metrics, an empty bit buffer and sequence number 0. An abort
(``ctrl.abort_valid``) clears the same state and stops the channel until its next start. A step
already running for the channel finishes without a record. The abort is acknowledged
(``ctrl.abort_ack_valid``) once no step holds the channel, at most one step (under 200 cycles)
later, lowest channel first when several wait.

Registers
---------

Offsets are bytes from ``WindowFec`` (0x2800). Every register is 32 bits, and bits not listed read
0. Write strobes select the bytes written. An access to an offset not listed, a write to a read-only
register and a write whose 32-bit word is out of range are answered with an error response and
have no effect. Every access is answered one cycle after the request.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``FecStatus``
     - W1C
     - 0
     - Sticky: [0] ``FecStatusOverflow``, [1] ``FecStatusRecordDrop``, [2] ``FecStatusSlip``,
       [3] ``FecStatusStale``
   * - 0x004
     - ``FecIrqEnable``
     - RW
     - 0
     - [3:0] interrupt enable for each ``FecStatus`` bit
   * - 0x008
     - ``FecTraceback``
     - RW
     - 35
     - [6:0] traceback depth D, 1 to 64
   * - 0x00C
     - ``FecRecordBits``
     - RW
     - 64
     - [6:0] bits per record, 1 to 64
   * - 0x010
     - ``FecSymbols``
     - RO
     - 0
     - Symbols stored, inserted erasures not included, wrapping
   * - 0x014
     - ``FecBits``
     - RO
     - 0
     - Bits decoded, wrapping (bits of steps that an abort cut short are not counted)
   * - 0x018
     - ``FecSlips``
     - RO
     - 0
     - [15:0] inserted erasures, saturating
   * - 0x01C
     - ``FecStale``
     - RO
     - 0
     - [15:0] symbols of stopped channels or old tasks, saturating
   * - 0x020
     - ``FecRecordDrops``
     - RO
     - 0
     - [15:0] records dropped by the DMA, saturating
   * - 0x024
     - ``FecStepCycles``
     - RO
     - 0
     - [15:0] longest step in cycles
   * - 0x100 + 4·c
     - ``FecOverflow`` of channel c
     - RO
     - 0
     - [7:0] symbols dropped for a full FIFO, saturating

A ``FecStatus`` bit is set by the event it names, and a set wins over a clear in the same cycle.
``csr.interrupt`` is set for one cycle, the first cycle in which an enabled ``FecStatus`` bit reads
as set after reading clear.

Reset
-----

The unit registers the soft reset (``ControlResetFec`` in ``RegControl``) at its input, because the
bit reaches the enables of the FIFO macros and most of the unit's flops. The soft reset therefore
acts from the cycle after the bit is set to the cycle after it clears. In that time every FIFO, pair
alignment and decoder context is cleared, a running step stops without a record, and the counters,
``FecStatus`` and ``FecStepCycles`` are held at zero. ``ready`` is low from the cycle in which the
bit is set to the last cycle in which the soft reset acts, so no symbol is taken while it acts.
Running channels stay open under their task numbers and start from a clear context when the soft
reset ends. The traceback depth, record length and interrupt enables keep their values. Hold the
soft reset only briefly while channels run, because the IDU waits for ``ready`` meanwhile.

A hardware reset clears all of the above, stops every channel until its next start, and sets the
registers to their reset values. The SRAM contents are not cleared, and no word is read before the
step that writes it. The register window answers from the first cycle after reset.

Storage and area
----------------

.. list-table::
   :header-rows: 1

   * - Store
     - Words × bits (48 channels)
     - Wrapper
   * - Symbol FIFOs
     - 384 × 89
     - ``chp_ram_2p``
   * - Path metrics, two banks, two states a word
     - 3,072 × 26
     - ``chp_ram_1p``
   * - Survivor decisions, 64 steps
     - 3,072 × 64
     - ``chp_ram_1p``
   * - Context (step count, survivor slot, metric bank, bits, sequence)
     - 48 × 101
     - ``chp_ram_1p``

The cell budget of the unit is 25,000 cells at full size, macros excluded.

Tests
-----

The testbench ``dv/fec/tb_fec.sv`` drives the unit at full size. Its symbol source encodes random
bits with the polynomials in force, maps code bit 0 to +A, adds Gaussian noise, quantizes to 8 bits,
and erases a share of the symbols. A reference decoder in ``dv/fec/fec_ref_pkg.sv``, written from this
document, runs a full-state Viterbi on unbounded integers and predicts every record field. Every
run also compares the reference's bits with the sent message as a check of the reference itself.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
   * - ``fec_viterbi_l5``
     - L5 polynomials, eight channels, 3 % erasures, noisy symbols, three rounds of random depth and
       record length
   * - ``fec_viterbi_random_poly``
     - Eight rounds of random polynomials, depths and record lengths, heavy noise, 10 % of records
       dropped by the DMA
   * - ``fec_viterbi_slips``
     - 1.5 % of symbols never sent, so erasures are inserted on both sides, symbols clipped at -128
   * - ``fec_viterbi_backpressure``
     - 48 channels sending in aligned bursts, so every symbol meets ``ready`` low
   * - ``fec_throughput48``
     - 48 channels completing pairs in one burst, depth 64, throughput figures
   * - ``fec_overflow``
     - Two channels flooded, overflow counters, status and its clear, then retasked and checked
   * - ``fec_abort_retask``
     - Aborts and retasks in mid-stream while the other channels run, acknowledge latency
   * - ``fec_reset_midtraffic``
     - Hardware reset in mid-traffic, register read in the first cycle after it, stale symbols,
       refused settings
   * - ``fec_soft_reset_midtraffic``
     - Three soft resets in mid-traffic
   * - ``fec_viterbi_ties``
     - Small soft values and 40 % erasures, so that equal candidates and equal best metrics are
       frequent and the tie rules decide the bits

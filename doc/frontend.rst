Front-end conditioner
=====================

The front-end conditioner (``chp_fe``) takes the 4-bit I and Q samples of each antenna with their
valid strobes, paces them into one sample tick per accepted strobe, removes the DC offset, blanks
DME-type pulses, runs the gain loop that drives each antenna's 3-bit gain code, and produces the 2:1
decimated stream at 10.23 Msps for the snapshot memory. It also measures the blanking duty and an
amplitude histogram of each antenna. It has the parameter ``NumAntennas`` (1 or 2) and runs on
``clk`` with the synchronous reset ``rst``.

Every rule below is integer arithmetic on stated cycles, so a model that follows it predicts every
tick, sample, decimated sample and gain code bit for bit.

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
   * - ``antenna_valid``
     - ``logic [NumAntennas-1:0]``
     - Sample strobe of each antenna, one cycle per sample
   * - ``antenna_i``, ``antenna_q``
     - ``sample_t [NumAntennas-1:0]``
     - Two's-complement samples, valid with the strobe
   * - ``antenna_gain``
     - ``logic [NumAntennas-1:0][GainWidth-1:0]``
     - Gain code of each antenna, 7 for the highest gain
   * - ``samples``
     - ``chp_sample_if.source``
     - Sample tick with the corrected samples, and the decimated stream
   * - ``csr``
     - ``chp_csr_if.unit``
     - Register window ``WindowFe``

A sample code c stands for the level c + 1/2, so codes -8 to 7 cover the levels -7.5 to 7.5.

Elastic buffer and ticks
------------------------

The strobes and samples are registered at the pins. In the cycle after a strobe, the strobe is
offered to a two-entry elastic buffer. In the dual build the two antennas share the buffer and the
tick. A cycle in which only one antenna strobed is a mismatch: the entry holds zero for the antenna
that did not strobe, and the mismatch counter advances.

The buffer issues a sample (a pop) in every cycle in which it holds an entry and the previous pop
lies at least four cycles back, so pops are never closer than four cycles. The tick follows its pop
by one cycle. A strobe is stored if the buffer holds fewer than two entries or a pop happens in the
same cycle. Otherwise it is dropped as an overrun, and the overrun counter advances. A front end
that strobes every four cycles with one cycle of jitter therefore never overruns.

Because of the registered pins and the pop, a tick comes at the earliest three cycles after the
strobe whose sample enters the delay line in that tick (see Pulse blanking). The sample that the
tick carries is 16 ticks older.

DC removal
----------

Each component of each antenna has its own DC estimate d, a signed 24-bit value with 16 fraction
bits. For a popped code x, the output code is

.. code-block:: none

   y = clamp(x - ((d + 2^15) >>> 16), -8, 7)

computed with the estimate as it stands in the pop cycle. In the tick cycle the estimate then moves
toward x by

.. code-block:: none

   d = d + (((x <<< 16) - d) >>> s)

where s is ``FeDcShift`` (1 to 15) as it stands in the tick cycle, and ``>>>`` is an arithmetic
shift that rounds toward minus infinity. While ``DcEnable`` is clear, both estimates of every
antenna are held at zero, so the samples pass unchanged. The estimates reset to zero.

Because the estimate is rounded to whole codes, a residual offset of up to half a code can remain.
The corrected sample y goes to the pulse blanker.

Pulse blanking
--------------

Each antenna has a delay line of 16 samples. In every tick cycle the corrected sample of the tick
enters the line, and the sample that entered 16 ticks earlier leaves it on ``samples.i`` and
``samples.q``. Every sample therefore reaches the correlators, the decimation filter and the gain
loop exactly 16 ticks after its own tick, and the tick timing itself is unchanged. Counting ticks
from reset as 0, 1, 2 and so on, tick n carries the corrected sample of tick n - 16, and ticks 0 to
15 carry zero. Because the receiver sample counter counts ticks, every measurement refers to the
antenna sample 16 ticks (782 ns) earlier than its sample index says, the same for every channel.
The delay does not depend on whether blanking is enabled.

The magnitude of a code c is m(c) = c for c ≥ 0 and m(c) = -1 - c for c < 0, which is the magnitude of
its level minus one half (0 to 7). While ``BlankEnable`` is set, the corrected sample n is a hit when
m(I) ≥ T or m(Q) ≥ T, where T is ``FeBlankThreshold``. A hit blanks the samples n - B to n + A, where
B is the hold-off before (0 to 16) and A the hold-off after (0 to 255) in ``FeBlankHold``. The
zero entries that ticks 0 to 15 carry count as samples -16 to -1, so a hit in the first 16 ticks
blanks those within its hold-off before, and the duty count and the gain loop see them as blanked.
A hit inside the hold-off of an earlier one extends it. A blanked sample leaves the delay line with
I and Q both forced to zero. Both components of an antenna are blanked together, and each antenna
blanks on its own hits.

Note that four bits leave little room between noise and pulse. At the reset gain target of 600 the
noise has a standard deviation of about 4.3 codes, and about 15 % of the samples reach magnitude 7
on noise alone. To blank pulses and little noise, lower ``FeGainTarget`` (at 60 the noise is about
2.1 codes and 0.06 % of the samples reach magnitude 7) and use a threshold of 7.

The settings apply from the tick after the write. A hit uses the settings of its own tick, and the
hold-off after counts down one per tick from A. Clearing ``BlankEnable`` stops new hits, while the
samples already marked are still blanked when they leave the line.

Blanking duty and histogram
---------------------------

The blanked samples leaving the delay line of each antenna are counted over windows of W ticks,
where W is ``FeBlankWindow``. The windows run from reset or from the last statistics soft reset, and
at the end of each window the count of that window is published in ``FeBlankDuty``. A window length
written while a window runs ends the current window at the first tick whose position in it is W - 1
or more.

Each antenna has a histogram of eight 32-bit bins. In every tick cycle the corrected samples
entering the delay line, before blanking, add one count to bin m(I) and one to bin m(Q), so a
tick adds two counts. A bin saturates at 2^32 - 1. While ``HistogramFreeze`` is set the bins hold
their values, so that you can read a consistent set. A write of 1 to ``FeHistogramClear`` clears the
bins of every antenna in the cycle after the write, whether or not they are frozen.

Decimation
----------

The ticked samples of each component (after the delay line and blanking) pass a 1-3-3-1 low-pass
filter, and every second one leaves on the decimated stream. Number the ticks after reset from 0.
With the tick of sample n = 2k + 1, decimated sample k is

.. code-block:: none

   (y[n-3] + 3·y[n-2] + 3·y[n-1] + y[n] + 4) >>> 3

where y is the ticked sample and samples before sample 0 count as zero. If ticked sample n - 1 or n
was blanked, decimated sample k is zero on both components and ``samples.decimated_blank`` is set
for its antenna. ``samples.decimated_valid`` is set for one cycle, in
the cycle after that tick, with the results of every antenna on ``decimated_i`` and ``decimated_q``.
The filter has unity gain, so the result always lies between -8 and 7 and needs no saturation.

Gain loop
---------

The gain loop of each antenna counts large ticked samples over blocks of 1,024 unblanked ticks of
that antenna, counted from reset or from the last statistics soft reset. Blanked ticks are skipped,
so pulses do not move the gain, and while every sample is blanked the gain holds. A component is
large when its code is 4 or more, or -5 or less (a level of 4.5 or more in magnitude), so a sample
adds 0, 1 or 2 and a block counts 0 to 2,048. At the end of each block the count is published in
``FeAmplitude``.

The gain code is the top 3 bits of a 16-bit integrator g with 13 fraction bits. In the cycle after
a block ends, unless ``GainFreeze`` is set, the integrator steps to

.. code-block:: none

   g = clamp(g - ((A - T) >>> L), 0, 65535)

where A is the block's count, T is ``FeGainTarget`` and L is ``FeGainLoopShift``. The gain code
therefore falls while more samples than the target are large. A write to ``FeGain`` loads g with
the written code and zero fraction bits, which takes precedence over a step in the same cycle and
works whether or not the loop is frozen. After reset g holds code 4 with zero fraction bits.
``antenna_gain`` follows g in the cycle after it changes.

With the reset loop shift of 4, a count 2,048 away from the target moves the code by 1/64 per block,
or one code in about 3 ms. A shift of 0 gives one code in about 200 µs.

Registers
---------

Offsets are bytes from ``WindowFe``. Every register is 32 bits, and bits not listed read 0. Write
strobes select the bytes written. An access to an offset not listed, a write to a read-only
register, and a write whose whole 32-bit word is out of the range given below are answered with an
error response and have no effect. Every access is answered one cycle after the request, and a
write takes effect in the cycle after the request.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x00
     - ``FeControl``
     - RW
     - 0x1
     - [0] ``DcEnable``, [1] ``GainFreeze``
   * - 0x04
     - ``FeDcShift``
     - RW
     - 10
     - [3:0] DC loop shift s, 1 to 15
   * - 0x08
     - ``FeGainTarget``
     - RW
     - 600
     - [11:0] target count T, 0 to 2,048
   * - 0x0C
     - ``FeGainLoopShift``
     - RW
     - 4
     - [3:0] gain loop shift L, 0 to 12
   * - 0x10 + 4·a
     - ``FeGain`` of antenna a
     - RW
     - 4
     - [2:0] gain code, 0 to 7 (a write loads the integrator)
   * - 0x18 + 4·a
     - ``FeAmplitude`` of antenna a
     - RO
     - 0
     - [11:0] large-sample count of the last block
   * - 0x20
     - ``FeStatus``
     - W1C
     - 0
     - Sticky: [0] ``FeStatusOverrun``, [1] ``FeStatusMismatch``
   * - 0x24
     - ``FeIrqEnable``
     - RW
     - 0
     - [1:0] interrupt enable for each ``FeStatus`` bit
   * - 0x28
     - ``FeOverruns``
     - RO
     - 0
     - [15:0] strobes dropped by the elastic buffer, saturating
   * - 0x2C
     - ``FeMismatches``
     - RO
     - 0
     - [15:0] strobes on one antenna only, saturating
   * - 0x30
     - ``FeBlankControl``
     - RW
     - 0
     - [0] ``BlankEnable``, [1] ``HistogramFreeze``
   * - 0x34
     - ``FeBlankThreshold``
     - RW
     - 6
     - [2:0] threshold T on the code magnitude, 1 to 7
   * - 0x38
     - ``FeBlankHold``
     - RW
     - 0x0020_0004
     - [4:0] hold-off before B, 0 to 16, [23:16] hold-off after A, 0 to 255 (ticks)
   * - 0x3C
     - ``FeBlankWindow``
     - RW
     - 20,460
     - [15:0] duty window W in ticks, 1 to 65,535
   * - 0x40
     - ``FeHistogramClear``
     - W
     - 0
     - [0] write 1 to clear every histogram bin, reads 0
   * - 0x48 + 4·a
     - ``FeBlankDuty`` of antenna a
     - RO
     - 0
     - [15:0] blanked samples in the last complete window
   * - 0x80 + 32·a + 4·b
     - ``FeHistogram`` bin b of antenna a
     - RO
     - 0
     - Samples of code magnitude b (0 to 7), two per tick, saturating

The registers of antenna 1 exist only in the dual build. A ``FeBlankHold`` write is out of range
when its bits [15:0] exceed 16 or its bits [31:16] exceed 255. ``FeStatus`` bits are set by an overrun or
a mismatch, and a set wins over a clear in the same cycle. ``csr.interrupt`` is set for one cycle,
the first cycle in which an enabled ``FeStatus`` bit reads as set after reading clear.

Statistics soft reset
---------------------

While ``csr.soft_reset`` (``ControlResetFeStats`` in ``RegControl``) is set, the overrun and mismatch
counters, ``FeStatus``, the large-sample counts, ``FeAmplitude``, the block positions, the duty
counts and window position, ``FeBlankDuty`` and the histogram bins are held at zero, and no gain step
is taken. The samples, delay lines, blanking, DC estimates, gain integrators and registers carry on.

Reset
-----

A hardware reset empties the elastic buffer, clears the registered strobes, the DC estimates, the
delay lines and their blank marks, the filter history, the decimation phase, the statistics and
counters, and sets the gain integrators
and registers to their reset values. While ``rst`` is set, from its first cycle on, no tick or
decimated sample goes out and the register window gives no response. A strobe in the first cycle
after reset is accepted, and its sample is sample 0 of the decimation phase. The register window
answers from the first cycle after reset.

Tests
-----

The testbench ``dv/fe/tb_chp_fe_bench.sv`` models the RF front end. It strobes on a four-cycle
grid, delaying half of the strobes by one cycle, and draws Gaussian noise whose amplitude follows
the gain code at 3 dB per code, quantized to 4 bits. A reference in the testbench, written from
this document by the designer of the unit, checks every tick, corrected sample, decimated sample,
gain code, counter and status bit. The runs also check that the gain loop settles with the mean
large-sample count within a third of its target (400 to 800 against the default 600, and within a
half for targets below 200, where one gain step moves the count by more than a third), and that the
output mean is within one code of zero after a DC step of two codes. For the blanking runs the model
adds DME-like pulse pairs (Gaussian pulses 3.5 µs wide at half amplitude, 12 µs apart, peak 12
codes before the gain, on a random carrier offset), and the reference follows every hit, hold-off,
duty window and histogram bin.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
   * - ``fe_jitter_dc_step``
     - Strobe jitter, gain loop convergence, DC step
   * - ``fe_overrun``
     - 3,000 cycles of strobes three cycles apart, overrun counter, status and interrupt
   * - ``fe_gain_freeze``
     - DC removal off for five blocks, then gain frozen, written to 2, checked constant over five
       blocks, released and settled again
   * - ``fe_reset_midrun``
     - Hardware reset in mid-traffic, register read in the first cycle after it
   * - ``fe_dual_mismatch``, ``fe_dual_reset_midrun``
     - Dual build with 3 % and 1 % of strobes on one antenna only, one with a reset in mid-traffic
   * - ``fe_blank_dme``
     - Pulse pairs every 2,500 to 5,000 samples, blanking at threshold 7, new threshold (6 or 7),
       hold-offs (including 0 and 16 before, 0 and 255 after) and window every eight blocks, duty
       read every seven blocks, histogram frozen, read twice, cleared while frozen and released
   * - ``fe_blank_dme_reset_midrun``
     - As above with denser pulses and a hardware reset in mid-traffic
   * - ``fe_dual_blank_dme``
     - Dual build with pulses weaker on antenna 1, mismatches and a reset in mid-traffic

All runs end with a statistics soft reset and check the cleared counters. The blanking runs first
compare every histogram bin and the duty of each antenna with the reference.

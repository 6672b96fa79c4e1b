Integration and discriminators
==============================

The integration and discriminator unit (``chp_idu``) turns each channel's 1 ms correlator dumps into
one packet per coherent interval for the loop engine. It removes the Neuman-Hofman (NH) overlay codes,
sums data and pilot over intervals on a fixed grid, combines the two components, and evaluates the
discriminators, lock detectors and C/N0 through one pipelined CORDIC. Everything in this document is
integer arithmetic, and a reference model that follows it will match the unit bit for bit.

In the formulas, ``>>>`` is an arithmetic right shift that rounds toward minus infinity, ``<<`` a left
shift, and ``sat16(v)`` clamps ``v`` to the range -32,768 to 32,767. Complex values are written
``v.re`` and ``v.im``. The pilot sums reach the unit already rotated by -90 degrees in the correlator,
so with the carrier locked both components carry their signal on ``re``.

Configuration
-------------

The unit keeps two slots per channel and selects the slot of every dump from that dump's generation
(slot = ``generation[0]``). It stores page words 24 to 27, the sequencer's stage word 56 and the NH
phase word 57. Every other word on the configuration bus is ignored, except that a write to the
correlator group is noted for restarts (see `Restarts and discarded intervals`_).

.. list-table:: Page word ``PageIntegCtrl`` (24)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
     - Reset
   * - 4:0
     - ``DataMs``
     - Data coherent length in ms
     - 1
   * - 14:8
     - ``PilotMs``
     - Pilot coherent length in ms
     - 1
   * - 17:16
     - ``Combine``
     - 0 data only, 1 pilot only, 2 combined, 3 is treated as 2
     - 1
   * - 19:18
     - ``PllDisc``
     - 0 coherent, 1 dot-product, 2 and 3 are treated as 0
     - 0
   * - 21:20
     - ``FllDisc``
     - 0 four-quadrant, 1 two-quadrant, 2 and 3 are treated as 0
     - 0
   * - 23:22
     - ``DllDisc``
     - 0 normalized early-minus-late envelope, other values are treated as 0
     - 0
   * - 24
     - ``DumpRecord``
     - Send a correlator-dump record for every dump of the channel
     - 0
   * - 29:25
     - ``SymbolShift``
     - Right shift ``ss`` of the soft symbols
     - 0

.. list-table:: Page words ``PageLockCtrl`` (25), ``PageLockThresholds`` (26), ``PageCn0Ctrl`` (27)
   and ``PageSeqNhPhase`` (57)
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
     - Reset
   * - 25
     - 3:0
     - ``PhaseLockShift``
     - Smoothing shift ``sp`` of the phase lock detector at 1 ms
     - 7
   * - 25
     - 7:4
     - ``FrequencyLockShift``
     - Smoothing shift ``sf`` of the frequency lock detector at 1 ms
     - 8
   * - 26
     - 15:0
     - ``PhaseLockThreshold``
     - Signed, LSB 2^-15 (0x1800 is 0.1875)
     - 0x1800
   * - 26
     - 31:16
     - ``FrequencyLockThreshold``
     - Unsigned, LSB 2^-16 cycle per interval
     - 0x3600
   * - 27
     - 3:0
     - ``Cn0Shift``
     - Smoothing shift ``sc`` of the C/N0 estimator
     - 3
   * - 27
     - 31:16
     - ``CodeLockThreshold``
     - Unsigned C/N0, LSB 1/256 dB-Hz (0x1A00 is 26 dB-Hz)
     - 0x1A00
   * - 57
     - 4:0
     - ``NhPhase``
     - NH phase written by the sequencer, 0 to 31
     - 0

Coherent lengths are rounded down to the nearest supported value, and 0 is read as 1:

.. list-table::
   :header-rows: 1

   * - Length
     - Supported values (ms)
   * - Data (``DataMs``)
     - 1, 2, 5, 10, 20
   * - Pilot (``PilotMs``)
     - 1, 2, 4, 5, 10, 20, 40, 60, 80, 100

The sequencer's stage word overrides three host fields while its stage needs them. A zero override
leaves the host's field in force.

.. list-table:: Page word ``PageSeqStage`` (56), fields used by the unit
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
     - Reset
   * - 2:0
     - ``Stage``
     - 0 manual, 1 handoff, 2 pull-in, 3 NH20 search, 4 tracking, 5 loss
     - 0
   * - 5
     - ``NhKnown``
     - The NH phase in word 57 is valid
     - 0
   * - 12:8
     - ``StageDataMs``
     - Replaces ``DataMs`` when not 0
     - 0
   * - 22:16
     - ``StagePilotMs``
     - Replaces ``PilotMs`` when not 0
     - 0
   * - 25:24
     - ``StageCombine``
     - Replaces ``Combine`` when not 0 (1 pilot only, 2 and 3 combined)
     - 0

The loop-type override in bits 31:28 belongs to the loop engine. Data-only mode cannot be forced by an
override, because its code is 0. The effective ``DataMs``, ``PilotMs`` and ``Combine`` are the results
of these overrides, and everything below uses them.

The interval length ``L`` of a channel is the data length in data-only and combined modes and the
pilot length in pilot-only mode.

The NH phase is unknown when ``NhKnown`` is clear and the stage is pull-in, NH20 search or loss. While
it is unknown, the unit sends no soft symbols, and a 1 ms interval runs in coarse mode (see
`Coarse mode`_).

NH wipe-off and the grid
------------------------

Every dump carries its channel's millisecond epoch ``e`` (``dump_t.epoch``, a 32-bit count). With
``p`` the ``NhPhase`` field of the dump's slot, reduced to ``p - 20`` when it is 20 or more, the dump's
position in the NH20 period and in the data symbol are

::

   k = (e + p) mod 20
   j = k mod 10

The unit computes ``e mod 20`` from the residues of ``e`` modulo 4 and modulo 5, so no divider is
involved. The NH bits come from the ``RegNh10`` and ``RegNh20`` registers, first chip in the most
significant bit (the reset values are the NH10 and NH20 sequences of IS-GPS-705, section 3.3.2).
Each dump is multiplied by its NH chip, where a register bit of 1 means -1:

::

   a_data  = nh10[9 - j] ? -1 : +1
   a_pilot = nh20[19 - k] ? -1 : +1
   D_t = a_data  * data_t     for t in early, prompt, late
   Q_t = a_pilot * pilot_t

An interval of ``L`` ms of at most 20 starts at a dump with ``k mod L = 0`` and ends at a dump with
``k mod L = L - 1``. A pilot interval of 40, 60, 80 or 100 ms starts at ``k = 0`` and ends at the
``k = 19`` dump of its ``L/20``-th NH20 period. Every interval is therefore aligned to the NH20
period, and every data interval to the 10 ms symbols.

A task's epoch must not wrap, so choose ``PageEpochInit`` such that ``e`` stays below 2^32 while the
task runs (a millisecond of the GPS week never wraps). At the wrap ``e mod 20`` goes from 15 to 0, so
the grid and the wipe-off are not continuous across it.

Coherent sums
-------------

The unit adds the wiped dumps of an interval into 36-bit sums ``C_early``, ``C_prompt`` and
``C_late``, which go out in the packet unnormalized (``combined_t``, LSB one correlator count).
Dump components are ``AccWidth`` (28) bits, so an interval of at most 100 pilot dumps, or of 20 data
and 20 pilot dumps, stays below 100 × 2^27 < 2^34 in size. The sums therefore never saturate, and
100 ms of full-scale pilot is summed exactly.

In pilot-only mode ``C_t`` is the sum of ``Q_t``.

In data-only and combined modes the data are summed per symbol segment first. A segment ends at a
dump with ``j = 9`` or at the end of the interval, so a 20 ms interval has two segments and a shorter
one has one. With ``S_t`` the sum of ``D_t`` over a segment, the segment's symbol decision is

::

   s = (S_prompt.re < 0) ? -1 : +1

and the segment adds ``s * S_t`` to ``C_t``. In data-only mode with ``L`` of 10 ms or less there is no
decision (``s = +1``), because the symbol is constant over the interval and the Costas discriminator
below absorbs it. In combined mode ``C_t`` also contains the sum of ``Q_t`` over the interval, which
is correlator-level data/pilot combining with the data symbols removed by decision, as described for
L5 tracking by Tran and Hegarty, Performance Evaluations of the New GPS L5 and L2 Civil (L2C)
Signals, section on tracking.

Coarse mode
-----------

In coarse mode (``L = 1`` with the NH phase unknown) the NH codes are not wiped off, and the data and
pilot dumps are added coherently under the sign hypothesis that gives the larger sum, as the coarse
acquisition search does with its two hypotheses. With ``d`` and ``q`` the raw data and pilot prompts,

::

   s   = -1  when |d.re - q.re| + |d.im - q.im| > |d.re + q.re| + |d.im + q.im|,  else +1
   C_t = data_t + s * pilot_t      for t in early, prompt, late

whatever the ``Combine`` field says. The C/N0 input ``q`` of the dump is the raw pilot prompt,
negated when its ``re`` is negative. This fold also rectifies noise, and the C/N0 estimator removes
the bias it causes (see `C/N0 estimator`_). No symbol decision is made. Because the sign of ``C_t`` follows the data chip of each
millisecond, the FLL discriminator of a coarse-mode interval is always the two-quadrant form, as for
``FllDisc`` 1, whatever ``FllDisc`` says.

Normalization and the CORDIC
----------------------------

Sums are wider than the CORDIC, so every CORDIC input pair is first scaled by a power of two. For a
set of values ``v`` (a pair, or the six components of the three sums of a packet), let ``m`` be the
largest ``|v|`` and ``b`` its bit length (0 when ``m`` is 0). Each value becomes

::

   v' = v >>> (b - 20)   when b > 20
   v' = v << (20 - b)    otherwise

so the largest lands between 2^19 and 2^20. For a ratio the pair is (divisor, dividend) and ``m`` is
taken over both.

The CORDIC has eight stages, and every operation passes through them twice, so iteration ``i`` runs
in stage ``i mod 8``. An operation is taken by the first stage again 8 cycles after it entered, and
no new operation can enter in that cycle (see `Shared datapath`_). Its x and y paths are 26 bits
wide (inputs are scaled by 4 on entry), and every iteration uses an arithmetic right shift.

Circular vectoring gives the angle and magnitude of ``(x, y)``. The angle register ``z`` is 18 bits
and wraps, one cycle being 2^18.

::

   if x < 0: x0 = -4x, y0 = -4y, z0 = 2^17
   else:     x0 =  4x, y0 =  4y, z0 = 0
   for i = 0 .. 15:
     if y_i >= 0: x += y_i >>> i, y -= x_i >>> i, z += A_i
     else:        x -= y_i >>> i, y += x_i >>> i, z -= A_i
   angle     = ((z16 + 2) >>> 2) mod 2^16, read as signed (LSB 2^-16 cycle)
   magnitude = x16 >>> 2

where ``A_i = round(2^18 * atan(2^-i) / (2 pi))`` (32768, 19344, 10221, 5188, 2604, 1303, 652, 326,
163, 81, 41, 20, 10, 5, 3, 1). The magnitude carries the CORDIC gain, 1.6467602 times the length of
``(x, y)``. Both updates of an iteration use the values from before it.

Linear vectoring gives the ratio ``y/x`` for ``x > 0`` and ``|y| <= x``. Its ``z`` is 18 bits signed,
LSB 2^-15:

::

   x0 = 4x, y0 = 4y, z0 = 0
   for i = 0 .. 15:
     if y_i >= 0: y -= x0 >>> i, z += 2^(15-i)
     else:        y += x0 >>> i, z -= 2^(15-i)
   ratio = z16   (LSB 2^-15)

For inputs normalized as above, the angle is within 3 LSB (2^-16 cycle) of the exact arctangent, the
magnitude within 2^-14 of ``1.6467602 * |(x, y)|`` relative plus 4 LSB, and the ratio within 1.25 LSB
(2^-15) of ``y/x``. ``make test`` checks these bounds in the CORDIC unit test (``idu_cordic_random``)
against real arithmetic.

Discriminators
--------------

At the end of an interval the unit normalizes ``C_early``, ``C_prompt`` and ``C_late`` together (one
shift for all six components) into ``E'``, ``P'`` and ``L'`` and runs circular vectoring on each. Call
the results ``theta`` (the angle of ``P'``) and ``|E|``, ``|P|``, ``|L|`` (the magnitudes). The
products below are exact integers of ``P'``:

::

   ii = P'.re * P'.re,  qq = P'.im * P'.im,  iq = P'.re * P'.im

The discriminators follow Kaplan and Hegarty, Understanding GPS: Principles and Applications, second
edition, chapter 5 (the carrier and code tracking sections and their PLL, FLL and DLL discriminator
tables). All outputs are ``disc_t`` (16 bits
signed).

.. list-table::
   :header-rows: 1

   * - Output
     - Selection
     - Value
     - LSB
   * - ``pll_error``
     - ``PllDisc`` 0, coherent (pilot and combined)
     - ``theta``
     - 2^-16 cycle
   * - ``pll_error``
     - ``PllDisc`` 1, dot-product (Costas, for data)
     - ``sat16((r * 20861) >>> 16)`` with ``r`` the ratio of ``iq`` over ``ii + qq``
     - 2^-16 cycle for small errors
   * - ``fll_error``
     - ``FllDisc`` 0, four-quadrant
     - ``d = (theta - theta_prev) mod 2^16``, read as signed
     - 2^-16 cycle per interval
   * - ``fll_error``
     - ``FllDisc`` 1, two-quadrant
     - ``d`` folded into -16,384 to 16,383 by adding or subtracting 32,768
     - 2^-16 cycle per interval
   * - ``dll_error``
     - ``DllDisc`` 0
     - ``sat16(r)`` with ``r`` the ratio of ``|E| - |L|`` over ``|E| + |L|``
     - 2^-15

The dot-product discriminator is ``I*Q/(I^2+Q^2)``, which is ``sin(2 phi)/2``. The constant 20861 is
``round(2^17 / (2 pi))`` and turns it into cycles for small errors. The frequency discriminators are
the arctangent forms of the cross and dot products of consecutive prompts, ``atan2(cross, dot)``
(four-quadrant, for the pilot and for combined tracking) and ``atan(cross/dot)`` (two-quadrant,
insensitive to data transitions), computed as the difference of the prompt angles of consecutive
intervals. The loop engine converts ``fll_error`` to hertz by dividing by the interval length, which
the packet carries in ``length_ms``. The DLL output is the normalized ratio. Its gain in chips
depends on the early-late spacing and is applied by the loop engine.

``disc_valid.pll`` is always 1. ``disc_valid.fll`` is 1 when the previous interval of the channel
ended on the dump just before this interval started, so ``theta_prev`` is its prompt angle, and 0
after a start or a restart, with ``fll_error`` then 0. ``disc_valid.dll`` is 0 when ``|E| + |L|`` is
0, and ``dll_error`` is then 0. A prompt sum of zero still goes through the circular iteration, which
then returns the sum of the ``A_i`` as its angle.

Every ratio uses the normalization of its pair and linear vectoring. Ratios of a zero divisor are not
computed and read as 0.

Lock detectors
--------------

The phase and code lock detectors follow Van Dierendonck, GPS Receivers, chapter 8 of Global
Positioning System: Theory and Applications, volume I, section on lock detectors. The phase detector
smooths the per-interval ratio instead of filtering the narrowband difference and power separately,
because the normalization of each interval changes their scale. The frequency lock detector smooths
the size of the FLL output, which needs no further CORDIC operation. The detectors are updated once
per packet and carried in the packet's ``locks`` field.

The phase lock detector smooths the normalized ``cos(2 phi)`` estimate, ``c = ratio of (ii - qq)
over (ii + qq)`` (0 when ``ii + qq`` is 0):

::

   ph = ph + ((c - ph) >>> sp(L))    ph: 18 bits signed, LSB 2^-15
   locks.phase = (ph >= PhaseLockThreshold)

A coarse-mode interval sets ``ph`` to 0 instead, because its prompt follows the sign hypothesis and
carries no carrier phase. The phase flag is therefore clear in coarse mode (for a threshold above 0),
and tracking starts its phase detector from 0.

The frequency lock detector smooths the size ``f`` of the frequency error of every packet that has
``disc_valid.fll`` set. The two-quadrant error covers half the range of the four-quadrant one, so
its size is doubled, and noise then gives the same mean in both forms:

::

   f  = 2 * |fll_error|     two-quadrant (FllDisc 1 or coarse mode)
   f  = |fll_error|         four-quadrant
   fr = fr + ((f - fr) >>> sf(L))    fr: 18 bits signed
   locks.frequency = (fr < FrequencyLockThreshold)

The code lock detector compares the C/N0 estimate: ``locks.code = (cn0 >= CodeLockThreshold)``.

The fields ``sp`` and ``sf`` give the smoothing of 1 ms intervals. An interval of ``L`` ms (the
packet's ``length_ms``) is smoothed with the field reduced by the length class ``n(L)``, the bit index
of the leading one of ``L``, but never below 3, so that a detector averages several intervals and one
interval alone never sets a flag. A field below 3 is used as written.

::

   n(L)  = 0, 1, 2, 2, 3, 4, 5, 5, 6, 6   for L = 1, 2, 4, 5, 10, 20, 40, 60, 80, 100
   sp(L) = max(sp - n(L), min(sp, 3))
   sf(L) = max(sf - n(L), min(sf, 3))

A field of ``s`` (with ``s - n(L)`` at least 3) therefore gives a time constant of ``2^s`` ms at 1 ms
and between ``2^s`` and ``2^(s+1)`` ms at the other lengths (1.25 times ``2^s`` at 20 ms), so you set
each field as the base-2 logarithm of the time constant in milliseconds, whatever coherent length the
channel runs. The C/N0 estimator smooths blocks of ten dumps at every interval length, so
``Cn0Shift`` is used as written.

After a start, ``ph`` is 0 and ``fr`` is 16,384, the mean of ``f`` on noise alone, so every flag
starts clear. A restart keeps them.
Each packet whose three flags differ from the channel's previous packet also sends an
``EventLockChange`` event with the new flags in ``data[2:0]``.

C/N0 estimator
--------------

C/N0 uses the narrowband-wideband power ratio of Van Dierendonck (same chapter, section on C/N0
estimation) over blocks of ``M = 10`` dumps, each block aligned to a data symbol (``j = 0`` to
``j = 9``), so that no block contains a symbol edge. Blocks do not depend on the coherent intervals.
After a start or a restart the first block begins at the next dump with ``j = 0``, whether or not an
interval is running. The input ``q`` of each dump is the wiped pilot
prompt ``Q_prompt`` in pilot-only and combined modes and the wiped data prompt ``D_prompt`` in
data-only mode.

::

   Sq  = sum of q over the block                                (33 bits)
   W   = sum of q.re^2 + q.im^2 over the block                  (62 bits)
   NBP = (Sq.re >>> 8)^2 + (Sq.im >>> 8)^2
   WBP = W >>> 16
   n   = ratio of NBP over 16 * WBP      (the block's NBP/WBP divided by 16, LSB 2^-15)

A block with ``WBP = 0`` is skipped. In coarse mode the fold of ``q`` rectifies noise. Every folded
``q.re`` then has a mean of ``sigma * sqrt(2/pi)``, and the ratio of noise alone has the mean
``1 + (M - 1)/pi`` (3.865) instead of 1. A coarse-mode block therefore maps that mean to 1 and leaves
``n = M`` in place:

::

   n = 2048 + (((n - 7915) * 1502) >>> 10)       coarse mode only

where 7915 is ``round(2048 * (1 + 9/pi))`` and 1502 is ``round(1024 * 18432 / (20480 - 7915))``. A
signal whose carrier phase is near a quarter cycle has its pilot chips in ``q.im``, which the fold
does not align, so a coarse-mode reading is low for such a phase. The sequencer uses no coarse-mode
code lock.

The first block after a start sets ``mu = n``, and every later one smooths
``mu = mu + ((n - mu) >>> sc)`` (18 bits signed). Then, with ``a = mu - 2048`` and
``b = 20480 - mu`` (which are ``mu_NP - 1`` and ``M - mu_NP`` in units of 2^-11):

::

   cn0 = 0                                   when a <= 0
   cn0 = 65535                               when b <= 0
   cn0 = clamp(7680 + (((lg(a) - lg(b)) * 3083) >>> 12), 0, 65535)   otherwise

``cn0`` has an LSB of 1/256 dB-Hz. The offset 7680 is 30 dB (the 1 ms sub-interval), and 3083 is
``round(2^12 * 2560 * log10(2) / 1024)``. ``lg(v)`` is a base-2 logarithm with 10 fractional bits:

::

   e = position of the leading one of v (bit index, 0 for v = 1)
   f = the 6 bits below the leading one (zero-filled on the right when e < 6)
   lg(v) = 1024 * e + T[f],  T[f] = round(1024 * log2(1 + f/64))

The packet carries the ``cn0`` after any block that ends on the packet's own dump, and 0 before the
first block of a task.

Reset lock settings
-------------------

The reset values of ``PageLockCtrl``, ``PageLockThresholds``, ``PageCn0Ctrl`` and ``IduNh20Ctrl`` are
set so that noise alone never meets a sequencer stage's lock requirement within the stage's dwell,
while a signal of 34 dB-Hz of total C/N0 (31 dB-Hz in each component, the pilot C/N0 that the
estimator reads) locks in every stage. At the sequencer's reset settings the stages give the
detectors these inputs:

.. list-table::
   :header-rows: 1

   * - Stage
     - Interval
     - Frequency error
     - Lock requirement
     - Dwell (ms)
   * - Pull-in
     - 1 ms, coarse mode
     - Two-quadrant
     - ``locks.frequency``
     - 1000 (``SeqPullInTimeout``)
   * - NH20 search
     - 1 ms, coarse mode
     - Two-quadrant
     - A decided NH20 phase
     - 200 (``SeqNh20Timeout``)
   * - Tracking step 0
     - 1 ms pilot
     - Four-quadrant
     - All three flags (``LossMask`` 7)
     - 200 (``SeqTrackDwell0``)
   * - Tracking step 1
     - 20 ms pilot
     - Four-quadrant
     - All three flags
     - 200 (``SeqLossTime``)

On noise alone the prompt angles of consecutive intervals are independent and uniform, so ``f`` is
uniform between 0 and half a cycle in both forms, with a mean of 16,384 and a spread (standard
deviation) of 9,459. Smoothing independent values with a weight of ``2^-s`` leaves a spread of
``sqrt(2^-s / (2 - 2^-s))`` times theirs. The phase estimate ``c`` of noise is ``cos(2 phi)`` with
``phi`` uniform, with a mean of 0 and a spread of 0.707. The wiped C/N0 ratio of noise has ``n / M``
distributed as Beta(1, M - 1), with a mean of 1, a spread of 0.905 and ``P(n >= x) = (1 - x/M)^(M-1)``.
For a prompt of signal-to-noise ratio ``rho`` (C/N0 times the interval) with the carrier phase at 0,
the mean of ``c`` is ``1 - (1 - exp(-rho)) / rho``, which is 0.43 at 31 dB-Hz and 1 ms and 0.26 at
28 dB-Hz. Because ``>>>`` rounds toward minus infinity, a smoothed detector settles about ``2^(s-1)``
LSB below the mean of its input, which matters only for the frequency detector (128 at ``sf`` 8, 512
at ``sf`` 10).

.. list-table::
   :header-rows: 1

   * - Detector
     - Reset setting
     - Noise alone
     - Margin of the threshold
   * - Frequency
     - ``sf`` 8, threshold 0x3600 (13,824)
     - ``fr`` mean 16,256, spread 418
     - 5.8 spreads below the mean
   * - Phase
     - ``sp`` 7, threshold 0x1800 (0.1875)
     - ``ph`` mean 0, spread 0.044
     - 4.2 spreads above the mean
   * - Code
     - ``sc`` 3, threshold 0x1A00 (26 dB-Hz, ``mu`` = 3.56)
     - ``mu`` mean 1, spread 0.23 (wiped)
     - 11 spreads above the mean
   * - NH20 search
     - 4 periods, ``Nh20Threshold`` 0x98 (0.594)
     - ``P_p / E`` about 0.22 at every phase
     - Above the largest ratio of noise, below the true phase at 28 dB-Hz in the pilot

The first C/N0 block after a start is not smoothed, so on noise alone it passes 26 dB-Hz with a
probability of 0.64^9 (1.9 %) when wiped and more often in coarse mode, where the bias removal widens
the spread. No stage requires the code flag alone, and the frequency flag, which every stage but the
NH20 search requires, starts at the mean of noise. At 31 dB-Hz ``ph`` rises toward 0.43 once
tracking starts it from 0, and both smoothed detectors take a good part of a dwell to lock.
Tracking step 1 smooths its 20 ms intervals with ``sp(20)`` of 3 and ``sf(20)`` of 4 (160 ms and
320 ms), so only a few intervals stand behind each decision, and noise alone passes the phase and
frequency thresholds far more often there than at 1 ms. The step still needs all three flags, and
the code flag of noise is rare.

``make test`` measures the settings on the unit testbench. ``idu_noise_locks_reset`` runs at least
100,000 noise-only dumps through the settings of each stage, in runs of one dwell from a start, and
fails if any run meets its stage's lock requirement. ``idu_signal_locks_reset`` takes 48 channels at
34 dB-Hz of total C/N0 through the stages as the sequencer steps them, with the carrier phase held at
0 from tracking step 0 on, and fails unless every channel meets each requirement within its dwell.
Because the phase is held, the phase lock figures leave out the jitter of a real loop.

.. list-table:: Noise alone at the reset settings, per decision (``idu_noise_locks_reset``)
   :header-rows: 1

   * - Stage
     - Decisions
     - Code lock
     - Frequency lock
     - Phase lock
     - Runs meeting the requirement
   * - Pull-in
     - 100,000
     - 3.2e-3
     - 0
     - 0
     - 0 of 100
   * - NH20 search
     - 100,000
     - 1.1e-2
     - 0
     - 0
     - 0 of 500 (0 of 1,000 searches decided)
   * - Tracking step 0
     - 100,000
     - 3.2e-3
     - 0
     - 0
     - 0 of 500
   * - Tracking step 1
     - 4,526
     - 2.2e-4
     - 1.4e-2
     - 1.2e-1
     - 0 of 500

.. list-table:: 34 dB-Hz of total C/N0 on 48 channels at the reset settings (``idu_signal_locks_reset``)
   :header-rows: 1

   * - Stage
     - Result
   * - Pull-in
     - Frequency lock after 219 ms (median) and 419 ms (longest)
   * - NH20 search
     - Correct phase decided after 87 ms (median) and 99 ms (longest)
   * - Tracking step 0
     - All three flags after 76 ms (median) and 120 ms (longest), 379 ms and 598 ms after the start
   * - Tracking steps 0 and 1
     - All three flags set at the end of each dwell on every channel

Weak-signal setting
-------------------

At the reset settings a satellite of 31 dB-Hz of total C/N0 (28 dB-Hz in each component) does not
reach frequency lock in the pull-in reliably. The doubled two-quadrant error ``f`` of its coarse-mode
prompt averages 14,674 (measured by ``idu_signal_locks``) against 16,384 for noise, and with ``sf`` 8
the spread of noise leaves no room for a threshold between the two. Run at 31 dB-Hz of total C/N0
with the reset settings (``+cn0_total=31`` in place of 34.0103), the testbench of
``idu_signal_locks_reset`` fails, with 20 of its 48 channels without frequency lock at the end of the
1,000 ms pull-in dwell before it stops at its limit of errors.

The setting below takes such a satellite through every stage to all three locks and keeps noise below
every stage's lock requirement. It trades time to lock for sensitivity, so you use it for channels
that are expected to be weak. Write the lock words to the page of every channel that uses it, and the
sequencer registers while no channel is under sequencer control.

.. list-table::
   :header-rows: 1

   * - Register
     - Field
     - Reset
     - Weak-signal setting
   * - ``PageLockCtrl``
     - ``PhaseLockShift``
     - 7
     - 8 (256 ms)
   * - ``PageLockCtrl``
     - ``FrequencyLockShift``
     - 8
     - 10 (1,024 ms)
   * - ``PageLockThresholds``
     - ``PhaseLockThreshold``
     - 0x1800 (0.1875)
     - 0x1000 (0.125)
   * - ``PageLockThresholds``
     - ``FrequencyLockThreshold``
     - 0x3600 (13,824)
     - 0x3A00 (14,848)
   * - ``PageCn0Ctrl``
     - ``Cn0Shift``
     - 3
     - 3
   * - ``PageCn0Ctrl``
     - ``CodeLockThreshold``
     - 0x1A00 (26 dB-Hz)
     - 0x1800 (24 dB-Hz)
   * - ``IduNh20Ctrl``
     - ``Nh20Periods``, ``Nh20Threshold``
     - 4, 0x98
     - 4, 0x98
   * - ``SeqPullInTimeout``
     -
     - 1000
     - 3000
   * - ``SeqNh20Timeout``
     -
     - 200
     - 200
   * - ``SeqTrackDwell0``
     -
     - 200
     - 600
   * - ``SeqLossTime``
     -
     - 200
     - 600

The page words are 0x000000A8 (word 25), 0x3A001000 (word 26) and 0x18000003 (word 27).

With ``sf`` 10 the frequency detector of noise settles at 15,872 (512 below 16,384, from the rounding
of the shift) with a spread of 209, so the threshold of 14,848 is 4.9 spreads below it and about 3.3
spreads above the weak signal's detector (14,162). A signal only has to cross the threshold once to
end the pull-in, while noise must never cross it within the 3 s dwell. With ``sp`` 8 the phase detector of
noise has a spread of 0.031 at 1 ms, so 0.125 is 4.0 spreads above its mean, and a 28 dB-Hz pilot,
whose ``c`` averages 0.26 with the carrier phase held, passes it about 170 ms after tracking starts
the detector from 0. The code threshold of 24 dB-Hz is ``mu`` = 2.81, 7.8 spreads above noise, where
the pilot at 28 dB-Hz reads 4.48. The NH20 search decides at 31 dB-Hz of total C/N0 within one
200 ms attempt at its reset settings. Tracking step 1 relies on needing all three flags, as at the
reset settings, since its 20 ms intervals smooth with ``sp(20)`` of 4 and ``sf(20)`` of 6.

``idu_noise_locks`` and ``idu_signal_locks`` (``make test``) measure the setting as the reset tests do,
with the longer dwells, and ``idu_signal_locks`` runs 31 dB-Hz of total C/N0.

.. list-table:: Noise alone at the weak-signal setting, per decision (``idu_noise_locks``)
   :header-rows: 1

   * - Stage
     - Decisions
     - Code lock
     - Frequency lock
     - Phase lock
     - Runs meeting the requirement
   * - Pull-in
     - 102,000
     - 4.9e-4
     - 0
     - 0
     - 0 of 34
   * - NH20 search
     - 100,000
     - 2.3e-2
     - 0
     - 0
     - 0 of 500 (0 of 1,000 searches decided)
   * - Tracking step 0
     - 100,200
     - 5.0e-3
     - 0
     - 0
     - 0 of 167
   * - Tracking step 1
     - 4,849
     - 2.7e-3
     - 5.6e-3
     - 9.7e-2
     - 0 of 167

.. list-table:: 31 dB-Hz of total C/N0 on 48 channels at the weak-signal setting (``idu_signal_locks``)
   :header-rows: 1

   * - Stage
     - Result
   * - Pull-in
     - Frequency lock after 1,124 ms (median) and 2,426 ms (longest), dwell 3,000 ms
   * - NH20 search
     - Correct phase decided after 88 ms (median) and 176 ms (longest), dwell 200 ms
   * - Tracking step 0
     - All three flags after 163 ms (median) and 332 ms (longest), dwell 600 ms
   * - From the start
     - All three flags after 1,406 ms (median) and 2,621 ms (longest), against 379 ms and 598 ms at
       the reset settings and 34 dB-Hz
   * - Tracking steps 0 and 1
     - All three flags set at the end of each dwell on every channel

31 dB-Hz of total C/N0 is the lowest level, in steps of 1 dB, at which every channel locks at the
weak-signal setting. Run at 30 dB-Hz (``+cn0_total=30`` in place of 31, same seed), the testbench of
``idu_signal_locks`` fails, with two of its 48 channels without frequency lock at the end of the
3,000 ms pull-in dwell and two without the phase flag at the end of the tracking step 0 dwell.

NH20 search
-----------

A channel runs the NH20 search while its stage is NH20 search, ``NhKnown`` is clear and it is not a
paired slave. The search correlates the raw pilot prompt of every dump against all 20 phases of the
``RegNh20`` sequence and decides the phase ``p`` to write into ``NhPhase``, so that
``k = (e + p) mod 20`` is the dump's NH20 chip. With ``u = e mod 20`` the dump's place in the epoch's
NH20 period and ``x = pilot_prompt >>> 12`` (16 bits per component),

::

   a_p   = nh20[19 - ((u + p) mod 20)] ? -1 : +1
   C_p   = sum of a_p * x over the dumps u = 0 to 19 of one period        (21 bits)
   P_p   = sum over the periods of the search of env(C_p)                  (25 bits)
   E     = sum over all dumps of the search of env(x)                      (25 bits)
   env(v) = max(|v.re|, |v.im|) + (min(|v.re|, |v.im|) >> 1)

A search starts on the first dump with ``u = 0`` and runs for ``M`` periods (``Nh20Periods`` in
``IduNh20Ctrl``, 0 read as 1). On the ``u = 19`` dump that ends the last period, phase ``p`` passes
when

::

   256 * P_p >= T * E

with ``T`` the ``Nh20Threshold`` field (LSB 1/256). For a steady signal ``P_p / E`` is 1 at the true
phase and 0.2 or less at the others, the largest cyclic sidelobe of the reset sequence, and noise
alone gives about 0.22 at every phase. The reset settings are discussed in `Reset lock settings`_. The unit then sends an ``EventNh20Found`` event with the
dump's channel and generation:

.. list-table::
   :header-rows: 1

   * - ``data`` bits
     - Contents
   * - 4:0
     - The phase of the largest ``P_p`` (the lowest such phase on a tie)
   * - 16 (``Nh20DecidedBit``)
     - Exactly one phase passed
   * - 17 (``Nh20AmbiguousBit``)
     - Two or more phases passed

Both bits clear means the search failed. A new search starts on the next ``u = 0`` dump for as long
as the channel stays in the stage. A new task or a restart drops a search in progress. Note that a
missing dump is not detected, so its period is summed without it. The sums ``C_p`` and ``P_p`` are
kept in a two-port SRAM of 20 words per channel.

Each dump of a search steps through its channel's 20 words, one word per cycle, from the second
cycle after the dump enters the search. A step reads its word, registers the read data in the next
cycle and adds the wiped prompt in the cycle after. The word is written back three cycles after its
read, with ``env(C_p)`` added to ``P_p`` on the last dump of a period. No arithmetic is placed in the
macro's read cycle, because the read alone takes most of the clock period at the slow corner (7.1 ns
of 12.2 ns in the full-size ``make synth``). The last write comes 24 cycles after
the dump enters the search. Within a dump every step has its own word, and the next search can
start no earlier than 32 cycles later, so a step never reads a word whose write is still pending.
The unit checker asserts that a search never starts while the previous one runs.

Soft symbols
------------

The unit sends one soft symbol per 10 ms data symbol to the FEC unit on its ``symbols`` port. A
symbol is the sum of the wiped data prompt over the ten dumps ``j = 0`` to ``j = 9`` of one symbol,

::

   Y     = sum of D_prompt.re over the symbol                  (33 bits)
   value = clamp(Y >>> ss, -127, 127)

and it leaves after its ``j = 9`` dump, so symbols follow the grid that the NH phase sets. The value
is 8 bits signed (``symbol_t.value``), and -128 never occurs. You choose ``SymbolShift`` so that the noise of ``Y`` spans a few
LSB, because the Viterbi decoder only needs the ratio of the values.

Symbols are independent of the coherent intervals. After a start the first symbol begins at the first
dump with ``j = 0``, whether or not an interval is running, and a paired slave sends no symbols. A
restart (see `Restarts and discarded intervals`_) breaks the symbol in progress. That symbol leaves
as an erasure (``erasure`` set, ``value`` 0) on the dump that restarts, and the next symbol begins
at the next dump with ``j = 0``. A new task drops the symbol in progress without an erasure.

.. list-table::
   :header-rows: 1

   * - Field
     - Contents
   * - ``channel``, ``generation``, ``task_num``, ``sample_time``
     - From the symbol's ``j = 9`` dump, or from the restarting dump for an erasure
   * - ``erasure``
     - 1 for a symbol lost to a restart
   * - ``nh20_start``
     - 1 when the symbol began on a dump with ``k = 0``, so it is the first symbol of an NH20 period
   * - ``value``
     - The soft value above, 0 for an erasure

The unit queues up to four symbols and never holds a dump for the FEC unit. A symbol that finds the
queue full is dropped, counted in ``IduSymbolDrops`` and sets ``IduStatus`` bit 3. Symbols of one
channel leave in symbol order.

Packets
-------

A packet leaves for every completed interval of a channel that is not a paired slave.

.. list-table::
   :header-rows: 1

   * - Field
     - Contents
   * - ``channel``, ``generation``, ``task_num``, ``epoch``, ``sample_time``
     - From the interval's last dump
   * - ``length_ms``
     - ``L``
   * - ``disc_valid``, ``pll_error``, ``fll_error``, ``dll_error``
     - See `Discriminators`_
   * - ``early``, ``prompt``, ``late``
     - ``C_early``, ``C_prompt``, ``C_late``
   * - ``locks``, ``cn0``
     - See `Lock detectors`_ and `C/N0 estimator`_

Packets of one channel leave in interval order. Packets of different channels leave in the order of
their last dumps.

Restarts and discarded intervals
--------------------------------

The first dump of a task (a task number different from the last one the unit saw on the channel, or
any dump after an abort) starts the channel afresh: the unit clears its sums, ``mu``, the lock
detectors and ``theta_prev``, and then waits for the next interval start on the grid, which can be
that same dump. Dumps before it are not summed and not counted.

A dump whose generation differs from the previous dump's restarts integration when either of these
holds:

- its slot was marked. Every ``CfgCopy`` clears the slot's mark, and every ``CfgWrite`` of a word in
  the correlator group (0 to 23) or the integration group (24 to 39) sets it.
- its grid differs from the previous dump's. The grid is the tuple of ``L``, the effective
  ``Combine`` (3 counted as 2), the reduced NH phase ``p`` and the coarse mode flag.

The sequencer's words (56 to 63) set no mark, so a sequencer commit restarts integration only when it
moves the grid:

.. list-table::
   :header-rows: 1

   * - Sequencer change
     - Restart
   * - Stage, or the loop-type override, with ``L``, ``Combine``, ``p`` and coarse mode kept
     - No
   * - ``NhPhase``, ``NhKnown`` or the stage moving the channel into or out of coarse mode
     - Yes, when the reduced phase or the coarse flag changes
   * - ``StageDataMs``, ``StagePilotMs`` or ``StageCombine``
     - Yes, when the effective ``L`` or ``Combine`` changes

On a restart the interval in progress is discarded and counted in ``IduDiscarded`` if it held at
least one dump, the C/N0 block and the symbol in progress are dropped (the symbol as an erasure), and
an NH20 search in progress starts again. The unit then waits for the next interval start on the new
grid, which keeps intervals on the NH20 and symbol grid after a change of spacing, code or coherent
length. A change of the loop group alone does not interrupt the interval, and the packet carries the
new generation. A restart keeps ``mu`` and the lock detectors, and the first packet after it has
``disc_valid.fll`` clear.

Paired channels
---------------

In the dual build a slave's dumps carry ``slave = 1``. The unit integrates a slave like any other
channel under its own slots (which the register file fills with the master's words) but sends no
packet for it. When the master (even channel ``c``) and its slave (``c + 1``) have both completed an
interval with the same last epoch, the unit sends a pair record with the inter-antenna phase
difference

::

   delta = (theta_slave - theta_master) mod 2^16, read as signed, LSB 2^-16 cycle

whichever of the two completes second. The dot-product discriminator is not used for the difference,
``theta`` is always the four-quadrant angle of the channel's ``C_prompt``.

Records
-------

Records go to the DMA on the dump-record port and never stall the unit. A record the DMA cannot take
is counted in ``IduRecordDrops``. The header follows ``record_header_t``, with ``sequence_num``
counting every record the unit offers and every pair record that an abort dropped, and the time
stamp is the dump's ``sample_time``.

.. list-table:: Correlator-dump record (``RecordDump``)
   :header-rows: 1

   * - Part
     - Contents
   * - Header
     - ``channel``, ``generation``, ``task_num`` of the dump, ``flags[0]`` = ``slave``,
       ``flags[1]`` = ``last``
   * - Payload bits 335:0
     - The six early, prompt and late sums of ``dump_t.sums`` in ``corr_sums_t`` order, 28 bits each
       (``data_early.re`` in bits 335:308, ``pilot_late.im`` in bits 27:0)
   * - Payload bits 351:336
     - ``epoch[15:0]``
   * - Payload bits 367:352
     - ``noise.re >>> 12``
   * - Payload bits 383:368
     - ``noise.im >>> 12``

The noise tap is recorded without its 12 low bits and the epoch is cut to 16 bits, because the
record has no room for more. You extend the epoch from the time stamp.

.. list-table:: Pair record (``RecordPair``)
   :header-rows: 1

   * - Part
     - Contents
   * - Header
     - ``channel`` of the master, ``generation`` and ``task_num`` of the dump that completed the
       pair, ``flags`` 0
   * - Payload bits 31:0
     - Last epoch of the interval
   * - Payload bits 47:32
     - ``delta``
   * - Payload bits 63:48
     - 0
   * - Payload bits 79:64
     - ``theta_slave``
   * - Payload bits 95:80
     - ``theta_master``
   * - Payload bits 383:96
     - 0

Commits and aborts
------------------

The slots are kept in a two-port SRAM, one word per channel and slot. A configuration access reads
the word in the cycle it is taken and writes it in the next, and a slot never written since reset
reads as its reset value. The configuration bus ``ready`` is low only in the cycle in which the unit
takes a dump, because the dump's slot lookup then uses the read port. The looked-up slot is
registered as it leaves the macro and decoded in the next cycle, so no comparison follows the
macro's read data in its own cycle. On a switch event the unit reports done for the channel once it has taken a dump of that
channel with the new generation or a new task. It reports done at once when the channel has not
started in the unit, when the switch started a task, or when the switch has ``started`` = 0 and a
task number other than that of the channel's last start. The last case is a retask whose start
sample had passed when the old task stopped, after which the channel is idle and sends no dump of
the new generation. An abort of a channel that still waits for such a dump also reports done.

The unit takes an abort in the first cycle in which no dump is in its integration stage, one abort at
a time and the lowest channel first. In that cycle it forgets the channel's state, so the next dump
starts it afresh, clears the channel's status lookup, and drops everything of the channel that has
not left yet:

- packets, events and symbols waiting in their queues,
- the packet, lock event, pair record and state update of a discriminator job in flight,
- an NH20 search event waiting for the event queue.

A packet, event or symbol that is already offered on its port (``valid`` high) cannot be withdrawn, so
it still leaves with the old task number. The unit acknowledges the abort once none of the three
ports offers an item of the channel. After the abort, a dump of the channel with ``slave`` clear that
still carries the aborted task number (one that waited at the dump port while the packet queue was
full) is taken and dropped without any output, until the unit takes another dump of the channel.
A slave dump is never dropped this way, because it carries the master's task number, which can equal
the aborted one. For example, pairing channels 2 and 3 aborts slave 3 while it runs task 0, and its
later dumps under master 2's task 0 are integrated and end the drop.

A hardware reset puts the page reset values into both slots of every channel (so ``NhPhase`` is 0
until a commit writes word 57), forgets every channel, and
empties the packet, event and symbol queues and the discriminator pipeline. The dump port is closed while the
reset is asserted and accepts a dump in the first cycle after it.

Throughput
----------

The unit accepts a dump in any cycle and needs 32 cycles before it takes the next one, which matches
the dump rate of 48 channels at 1 ms with margin. ``ready`` stays low for longer only while the packet
queue is full, and for one cycle for each abort it executes. A packet is offered about 60 cycles after its
last dump was taken. Two dumps of one channel must be at least 64 cycles
apart, which the 1 ms dump period of a channel guarantees many times over. An NH20 search event
is offered about 33 cycles after its dump was taken, and a symbol about 8 cycles after.

Shared datapath
---------------

Because the unit takes at most one dump every 32 cycles, its arithmetic is built once and stepped on
a fixed schedule. The integration window of a dump squares the C/N0 input in window cycles 5 and 6
and adds the wiped dump into the channel's sums in cycles 5 to 8. Each component of the early,
prompt and late sums has one adder, which forms the segment sum in cycle 5, adds the decided segment
to the interval sum in cycle 6 and the pilot dump in cycle 7. A seventh adder forms the symbol sum
in cycle 5, where the soft symbol reads it in cycle 6, and the two block sums in cycles 6 and 7. The
block power takes one square in cycle 7 and the other in cycle 8. The state therefore holds partial
interval and block sums in cycle 7 and a partial block power in cycle 8. Every sum is final in
cycle 9, when the state is written back and handed to the job, and nothing else reads the sums of
the state. The discriminator job of the dump starts in window cycle 9 and lasts 48 cycles,
so two jobs overlap at most. Each step of a job (normalization, product sums, filters,
logarithms and the C/N0 level) has one datapath that serves whichever job has reached that step,
because two jobs started at least 32 cycles apart never reach the same step together.

.. list-table::
   :header-rows: 1

   * - Unit
     - Used for
   * - Multiplier, 29 by 29 bits, two stages
     - C/N0 squares of the window, and the block power and prompt products of the job (window
       cycles 9 to 14 of its own dump)
   * - Adders, six of 36 bits and one of 33 bits
     - Segment, interval, symbol and block sums of the window (window cycles 5 to 7)
   * - Adder, 62 bits
     - Block power of the window (window cycles 7 and 8)
   * - Multiplier, 18 by 16 bits, two stages
     - C/N0 scale and dot-product scale of the job
   * - Normalizer, and CORDIC of eight stages run twice
     - Every angle, magnitude and ratio of the job (job cycles 3 to 6, 9, 10 and 26)
   * - Multiplier of the NH20 search
     - Detection threshold of the search

A job issues seven CORDIC operations, each of which gives its result 20 cycles after its issue:

.. list-table::
   :header-rows: 1

   * - Job cycle
     - Operation
     - Result used in job cycle
   * - 3
     - Circular vectoring of ``P'`` (``theta``)
     - 24 (FLL error), 25 (pair)
   * - 4
     - Circular vectoring of ``E'`` (``|E|``)
     - 25 (DLL operands)
   * - 5
     - Circular vectoring of ``L'`` (``|L|``)
     - 25 (DLL operands, taken from the CORDIC output)
   * - 6
     - Ratio ``n`` of the C/N0 block
     - 27
   * - 9
     - Ratio ``c`` of the phase lock detector
     - 30
   * - 10
     - Ratio of the dot-product discriminator
     - 32
   * - 26
     - Ratio of the DLL discriminator
     - 47 (packet)

The job ends in job cycle 47, when it writes the packet and the tracking state. An operation
returns to the first CORDIC stage 8 cycles after its issue, so no two operations may be issued
exactly 8 cycles apart. The schedule keeps the seven issues of a job within 24 cycles (3 to 26)
and never 8 apart, and the issues of two jobs, which start at least 32 cycles apart, are then at
least 9 cycles apart. The DLL operands add ``|E|`` to the late magnitude in the cycle in which the
CORDIC delivers it, because one more cycle would put the DLL issue at job cycle 27, 8 cycles before
the prompt issue of a job that starts 32 cycles later.

The unit has cycles to spare. 48 channels at 1 ms give 48 jobs per millisecond, which is one job
every 1,705 cycles at 81.84 MHz, against the 32 cycles that the unit needs between dumps. The CORDIC
can hold 8 operations in every 16 cycles, 16 in the 32 cycles between two jobs, of which a job
uses 7.

Linear vectoring never changes ``x``, so ``x`` serves as the divisor and the two modes share the
``y`` and ``z`` adders of each stage. A stage selects its shift and its angle step by the pass,
and the first stage also selects between a new operation and one that returns. The first stage
therefore has two multiplexers ahead of its 26-bit adders and the others one, where the unrolled
pipeline had none. The unit checker asserts that two jobs never meet on a step,
that a job never uses the shared multiplier in the cycles of the C/N0 squares, that no CORDIC
operation is issued in a cycle in which one returns, and that the job hand-off and the state write
never take an interval sum, block sum or block power that holds only part of its dump.

.. list-table:: Full-size synthesis of the unit (``make synth_unit UNIT=chp_idu``, single build)
   :header-rows: 1

   * - Standard cells
     - Flops
     - Macros
     - Budget (cells)
   * - 90,868
     - 12,555
     - 23
     - 40,000

The unit is over its budget. Its shared datapath (the discriminator block, the sums, the shared
multiplier and the wipe-off) takes 58,084 of the cells, of which the CORDIC has 8,867
(:doc:`physical` gives the split by module).

Structure
---------

The unit is built from the modules below, one module per file in ``rtl/idu``. The integration
window runs through ``chp_idu``, ``chp_idu_grid``, ``chp_idu_wipe`` and ``chp_idu_sums``, and the
discriminator job through ``chp_idu_discriminate`` and the modules it contains.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``chp_idu``
     - Dump intake and integration window, integration state store, the multiplier shared by the
       C/N0 squares and the jobs, soft symbols, and the wiring of the other parts
   * - ``chp_idu_config``
     - Configuration slots of every channel
   * - ``chp_idu_grid``
     - Stage overrides, NH position, and the interval, segment, block, symbol and NH20 search
       decisions of each dump
   * - ``chp_idu_wipe``
     - NH10 and NH20 wipe-off and the coarse combination
   * - ``chp_idu_sums``
     - Interval, segment, symbol and C/N0 block sums
   * - ``chp_idu_nh20``
     - NH20 search
   * - ``chp_idu_discriminate``
     - Job contexts and schedule, tracking state store, operand selection for the CORDIC, packet,
       lock event and tracking state update
   * - ``chp_idu_operands``
     - Normalized sums, power products and DLL envelopes
   * - ``chp_idu_normalize``, ``chp_idu_cordic``
     - Shared normalizer and CORDIC
   * - ``chp_idu_lock``
     - FLL error, lock detector filters, C/N0, dot-product scaling and the lock flags
   * - ``chp_idu_pair``
     - Inter-antenna phase difference (dual build)
   * - ``chp_idu_outputs``, ``chp_idu_queue``
     - Packet, event and symbol queues
   * - ``chp_idu_records``
     - Correlator-dump and pair records
   * - ``chp_idu_abort``
     - Commit completion and abort drain
   * - ``chp_idu_registers``
     - Registers and status lookups
   * - ``chp_idu_multiply``
     - Two-stage signed multiplier
   * - ``chp_idu_checker``
     - Bound assertions of the unit

Storage
-------

Every per-channel store is an SRAM behind the RAM wrappers, which keep a store of 4,096 bits or less
in flops:

.. list-table::
   :header-rows: 1

   * - Store
     - Words
     - Contents
   * - Configuration slots (``chp_ram_2p``)
     - 2 per channel
     - The decoded words 24 to 27, 56 and 57 of one slot, with its restart mark
   * - Integration state (``chp_ram_1p``)
     - 1 per channel
     - Interval, segment, C/N0 block and symbol sums, grid, NH20 search state
   * - Tracking state (``chp_ram_2p``)
     - 1 per channel
     - ``theta_prev``, lock detectors, ``mu`` and ``cn0``
   * - NH20 search sums (``chp_ram_2p``)
     - 20 per channel
     - ``C_p`` and ``P_p`` of one phase

Ports
-----

``chp_idu`` has the parameters ``NumChannels`` (48 in both builds) and ``NumAntennas`` (1 or 2).
Pair records are only produced when ``NumAntennas`` is 2.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst``
     - Input
     - Clock and synchronous active-high reset
   * - ``dumps``
     - ``chp_stream_if.sink`` of ``dump_t``
     - Correlator dumps in arrival order
   * - ``packets``
     - ``chp_stream_if.source`` of ``packet_t``
     - One packet per completed interval, to the loop engine
   * - ``cfg``
     - ``chp_cfg_if.sink``
     - Configuration bus, ``ready`` low in the cycle a dump is taken
   * - ``ctrl``
     - ``chp_unit_ctrl_if.unit``
     - Switch events in, done and abort acknowledge out
   * - ``status``
     - ``chp_status_if.server``
     - Lock flags and C/N0 of a channel, answered in the cycle after the request
   * - ``dump_records``
     - ``chp_record_if.source``
     - Correlator-dump and pair records to the DMA
   * - ``events``
     - ``chp_stream_if.source`` of ``event_t``
     - Lock-change and NH20 search events to the sequencer, through a queue of four
   * - ``symbols``
     - ``chp_stream_if.source`` of ``symbol_t``
     - Soft symbols and erasures to the FEC unit, through a queue of four
   * - ``nh10``, ``nh20``
     - Input
     - NH sequences from ``RegNh10`` and ``RegNh20``
   * - ``csr``
     - ``chp_csr_if.unit``
     - Register window ``WindowIdu``

A status lookup returns the flags and C/N0 that the channel's last dump left, which are 0 after a
start until the first interval or block completes.

Registers
---------

The unit's registers are in ``WindowIdu``. Offsets are bytes from the window base.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x00
     - ``IduStatus``
     - Read, write 1 to clear
     - Sticky bits: 0 interval discarded, 1 record dropped, 2 event dropped, 3 symbol dropped
   * - 0x04
     - ``IduIrqEnable``
     - Read, write
     - Interrupt enable for each ``IduStatus`` bit, reset 0
   * - 0x08
     - ``IduDiscarded``
     - Read
     - Discarded intervals, wraps at 2^32
   * - 0x0C
     - ``IduRecordDrops``
     - Read
     - Records refused by the DMA
   * - 0x10
     - ``IduEventDrops``
     - Read
     - Lock-change events lost because the event queue was full
   * - 0x14
     - ``IduPackets``
     - Read
     - Packets taken by the loop engine
   * - 0x18
     - ``IduSymbolDrops``
     - Read
     - Symbols lost because the symbol queue was full
   * - 0x1C
     - ``IduNh20Ctrl``
     - Read, write
     - Bits 7:0 ``Nh20Threshold`` (reset 0x98), bits 11:8 ``Nh20Periods`` (reset 4)

An interrupt pulse is raised when an enabled ``IduStatus`` bit goes from clear to set. Writes to the
read-only counters are ignored, and any other offset in the window answers with an error. The unit
has no soft reset.

Unit tests
----------

The unit tests are in ``dv/idu`` and run with ``make test``. The unit testbench checks every packet,
record, event, symbol, commit completion, abort acknowledge, counter and status lookup against a
behavioural model written from this document (``dv/idu/idu_ref_pkg.sv``). It runs random
configurations with host, loop-only and sequencer commits, retasks and aborts in mid-traffic, packet
and symbol backpressure, symbol drops on a stopped FEC sink, DMA record drops, a reset in mid-traffic with a dump and a register access in the first cycle after it,
prompt steps of exactly a quarter cycle through the two-quadrant FLL, and full-scale dumps whose
100 ms sums pass 2^31 and must come out exact. Directed parts run the NH20 search at every phase, on noise alone and with a
threshold below the sidelobes (checked against the phase the testbench put in the signal), walk
through the stage overrides checking each packet length, check that a loop-override change in
mid-interval discards nothing and that a phase change discards one interval and erases one symbol,
check that coarse 1 ms sums double the prompt, and abort channels whose packets wait in a full queue
while the next dump waits at the port, checking that the queued packet is dropped at once, that the
acknowledge waits for an offered packet to be taken, and that a late dump of the aborted task is
swallowed. A directed part aborts channel 3 under the task number that master 2 runs, then
pairs the two and checks that every slave dump is kept and every 1 ms interval gives a pair
record. The last directed part stops a retask whose start sample had passed (a switch with
``started`` = 0 and a new task number, followed by the old task's last dump) and checks that done
comes within 16 cycles, then starts the channel again under the same task number and checks that
an ordinary commit still waits for a dump of its generation. Assertions are on and the state starts random.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``idu_cordic_random``, ``idu_cordic_random_second_seed``
     - 200,000 CORDIC operations each against the bit-exact iteration and real arithmetic, offered
       in every cycle that the CORDIC takes one, which must be every cycle but the one 8 cycles
       after each operation it took
   * - ``idu_random``, ``idu_random_second_seed``
     - Dual build, NH registers at their reset values, with the directed parts above
   * - ``idu_random_nh``
     - Dual build, random NH registers
   * - ``idu_single_random``
     - Single-antenna build
   * - ``idu_stopped_retask``
     - The stopped retask of the directed parts alone
   * - ``idu_noise_locks_reset``, ``idu_signal_locks_reset``
     - Lock detectors and NH20 search at their reset settings, on noise alone and at 34 dB-Hz of
       total C/N0 (see `Reset lock settings`_)
   * - ``idu_noise_locks``, ``idu_signal_locks``
     - The same at the weak-signal setting, on noise alone and at 31 dB-Hz of total C/N0 (see
       `Weak-signal setting`_)

``idu_random`` also measures the longest wait of a dump with all 48 channels active and the packet
sink always ready, which must be at most 31 cycles.


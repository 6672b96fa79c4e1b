FFT pipeline
============

``chp_acq_fft`` is the acquisition engine's transform: a streaming radix-2² single-path
delay-feedback FFT of ``2^Log2Points`` points (32,768 at full size) on 16-bit complex
samples. It takes one sample per cycle, in natural order, and returns the spectrum in bit-reversed
order. The same pipeline computes the inverse by conjugation. Each frame carries its own scaling
schedule, and a sticky flag reports whether any value of the frame saturated.

The pipeline is a chain of ``Log2Points`` radix-2 stages. Stage ``s`` holds a delay line of
``D = 2^(Log2Points-1-s)`` samples, so stage 0 sees the input first and has the longest line.
Stages pair up into radix-2² blocks: the second stage of each pair applies the trivial factor ``-j``
inside its butterfly, and a twiddle multiplier follows every pair except one that ends the
pipeline. An odd ``Log2Points`` leaves a final radix-2 stage of its own, so at 32,768 points there
are seven pairs, seven twiddle multipliers and one single stage.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``clk``, ``rst``
     - 1
     - Clock and synchronous reset. The acquisition engine also asserts ``rst`` on its soft reset.
   * - ``inverse``
     - 1
     - Inverse transform for the frame, taken with its first sample
   * - ``scale``
     - ``Log2Points``
     - Scaling schedule for the frame, taken with its first sample. Bit ``s`` set halves the
       results of stage ``s``.
   * - ``in_valid``, ``in_re``, ``in_im``
     - 1, 16, 16
     - Input sample in natural order. A frame is ``2^Log2Points`` valid samples, and ``in_valid``
       may drop in any cycle.
   * - ``out_valid``, ``out_re``, ``out_im``
     - 1, 16, 16
     - Output sample. Output ``j`` of a frame is ``X[bitrev(j)]``.
   * - ``out_index``
     - ``Log2Points``
     - ``j``
   * - ``out_last``
     - 1
     - Set with ``j = 2^Log2Points - 1``
   * - ``out_overflow``
     - 1
     - Set with ``out_last`` when some value of that frame saturated
   * - ``out_step``
     - 1
     - Set for every sample that leaves the pipeline, ``P`` cycles after the input that releases
       it, including the samples dropped after reset

There is no backpressure. ``inverse`` and ``scale`` are ignored on every sample but the first of a
frame, and every input is ignored while ``rst`` is asserted.

Arithmetic
----------

Samples are 16-bit two's-complement integers, and every value between stages keeps that format. With
``N = 2^Log2Points`` and ``S`` the number of bits set in ``scale``, the forward transform is

.. math::

   X[k] = 2^{-S} \sum_{n=0}^{N-1} x[n]\, e^{-j 2\pi nk/N}.

The inverse swaps the real and imaginary parts of every input and output sample, which equals
``conj(FFT(conj(x)))`` without the negation that would overflow at -32,768. It gives
``N · 2^-S`` times the inverse DFT.

Each stage forms the sum and the difference of a delayed sample ``a`` and the current sample ``b``
at 17 bits. In the second stage of a pair, ``b`` is first multiplied by ``-j`` when it lies in the
last quarter of its block of ``M`` samples (defined below) as the first stage of the pair delivers
them, which is exact at 17 bits. If bit ``s`` of the frame's schedule
is set, stage ``s`` then halves both results and rounds half to even. Finally, each result is
saturated to 16 bits.

After pair ``k`` the samples of each block of ``M = N / 4^k`` points are multiplied by
``W_M^(r·e(a))``, where the sample's position in its block, in the order the samples leave the
pair, is ``a·M/4 + r`` with ``a`` from 0 to 3, ``e`` is
0, 2, 1 and 3 for ``a`` = 0, 1, 2 and 3, and ``W_M = exp(-j2π/M)``. The product
``(x_r + j x_i)(w_r + j w_i)`` is formed exactly with three multipliers, as
``k1 = w_r (x_r + x_i)``, ``k2 = x_r (w_i - w_r)`` and ``k3 = x_i (w_r + w_i)``, with real part
``k1 - k3`` and imaginary part ``k1 + k2``. It is rounded half to even to 15 fractional bits and
saturated to 16 bits. A sample whose exponent is zero passes unchanged. The twiddles of an 8-point
block (after the last pair when ``Log2Points`` is odd) are 1, ``c(1 - j)``, ``-j`` and ``-c(1 + j)``
with ``c`` = 23,170, so there the products come from two constant multiplications of
``x_r + x_i`` and ``x_i - x_r`` by shifts and adds, with the same result.

Twiddle factors
---------------

Twiddles are 16 bits with 15 fractional bits. A component that would round to +1 is held at
32,767, and -1 is exact. Every component lies within 1 LSB (2^-15) of its exact value, so the error
of a twiddle is at most ``√2·2^-15`` in magnitude.

The generator folds the exponent into a quarter circle and looks up the cosine and sine of the
remaining angle. For blocks of 4,096 points and fewer the quarter-circle table is a single table of
up to 1,024 entries, rounded to 15 fractional bits. For larger blocks the angle splits into a coarse
part ``c`` (the upper half of the index bits) and a fine part ``f``, and

.. math::

   \cos(c + f) = \cos c - \cos c\,(1 - \cos f) - \sin c \sin f

   \sin(c + f) = \sin c - \sin c\,(1 - \cos f) + \cos c \sin f.

The coarse table keeps the cosine and sine with 17 fractional bits. The fine table keeps
``sin f`` and ``1 - cos f`` with 17 fractional bits but only as many bits as the small fine angle
needs. The four products are summed and rounded to 15 fractional bits. At 32,768 points the blocks
of 32,768 and 8,192 points use factored tables (128 coarse and 64 fine entries, and 64 and 32), and
the largest single table is the 512-entry table of the 2,048-point blocks. The tables are constants
computed during elaboration from ``$cos`` and ``$sin``.

Saturation and overflow
-----------------------

A value that leaves the 16-bit range, in a butterfly, in its rounding or in a twiddle
multiplication, is clamped to 32,767 or -32,768 and never wraps. The saturation is recorded with
the frame it belongs to, and ``out_overflow`` is set with that frame's last output. The flag of
the next frame starts clear.

Let ``h_s`` be 1 if bit ``s`` of the schedule is set and 2 otherwise, and let ``A`` be the largest
magnitude ``|x[n]|`` of the frame. No value saturates, and ``out_overflow`` stays clear, if

.. math::

   A \prod_{s=0}^{L-1} h_s \le 32{,}000,

where ``L = Log2Points``. With every stage halving, any frame whose samples have magnitudes of
32,000 or less is safe. Note that a full-scale input can saturate even then: the difference
32,767 - (-32,768) halves to 32,767.5, which rounds to 32,768.

Error bound
-----------

Against the exact transform of the same input and schedule, and as long as no value saturates,
every output satisfies

.. math::

   |\hat X[k] - X[k]| \le \sum_{s \in H} \tfrac{\sqrt 2}{2}\, G_s
     + \sum_{s \in T} \left(\tfrac{\sqrt 2}{2} + \sqrt 2 \cdot 2^{-15} A_s\right) G_s,

where ``H`` is the set of halving stages, ``T`` the set of stages followed by a twiddle
multiplication (odd ``s`` below ``L - 1``), ``G_s`` the product of ``h`` over the stages after ``s``
and ``A_s = min(A·h_0···h_s, 32,768·√2)``. The bound is worst case. A tighter estimate of the RMS
error over a frame of random samples is ``σ``, with

.. math::

   \sigma^2 = \sum_{s \in H} \tfrac14 Q_s + \sum_{s \in T} \left(\tfrac16 + 2^{-31} P_s\right) Q_s,

``Q_s`` the product of ``h²/2`` over the stages after ``s``, ``P = mean |x[n]|²`` and ``P_s`` the
product of ``P`` and ``h²/2`` over stages 0 to ``s``. At 32,768 points with every stage halving, the
bound is about 25 LSB and ``σ`` about 0.78 LSB.

Output order and latency
------------------------

Output ``j`` of a frame is ``X[bitrev(j)]``, with ``j`` on ``out_index``. At 32,768 points the bins
below 16,384 therefore leave on even ``j``. An output leaves only when a later input pushes it
through the delay lines: output 0 of frame ``f`` is released by the last sample of frame ``f``, and
output ``j > 0`` by sample ``j - 1`` of frame ``f + 1``. It appears ``P`` cycles after the clock
edge that takes the releasing sample, where ``P`` counts the registers of the pipeline. The
latency is thus one frame less one sample, plus ``P`` cycles. To drain the last frame, feed a frame
of zeros (its first ``N - 1`` samples are enough).

.. list-table::
   :header-rows: 1

   * - ``Log2Points``
     - 4
     - 5
     - 8
     - 11
     - 15
   * - ``P`` (cycles)
     - 13
     - 21
     - 31
     - 48
     - 72

``P`` is 2 for the input and output registers, plus 1 per stage, plus 7 for each twiddle
multiplication of a block of 4,096 points or fewer and 10 for each larger one. Gaps in ``in_valid``
add no cycles to ``P``, but they delay the releasing sample.

Reset
-----

``rst`` clears the sample counters, the valid bits of the pipeline and the fill state of the delay
lines, but not the contents of the lines. ``out_valid`` is low from the cycle after the reset edge
until the first output of the first frame after reset, so nothing of a frame cut by the reset
leaves. That first frame starts with the first valid sample after ``rst`` is released, which may
come in the very next cycle.

Storage
-------

Every delay line of 32 samples or more goes through ``chp_ram_1p`` with two samples in each 64-bit
word. The line reads the next pair of samples when an even sample arrives and writes the current
pair when the odd sample arrives, so the single port serves one access per cycle, gaps or not. The
word read is registered before any arithmetic. After reset the line reads nothing until its words
have been written once. Shorter lines are flop shift registers.

The lines of 32 to 128 samples hold 4,096 bits or fewer, so they set ``ForceMacro`` on the wrapper.
In flops, every bit of a line would need a multiplexer to hold it across gaps in ``in_valid``,
because the library has no enable flop. A 64x64 macro (50,489 µm²) is smaller than the 1,024 flops
of the 32-sample line with their multiplexers (about 69,000 µm²). The 16-sample line and the
shorter ones stay in flops, because a macro would be larger than the 512 bits of the longest.

.. list-table:: Delay lines at 32,768 points
   :header-rows: 1

   * - Stages
     - Samples
     - Store
   * - 0
     - 16,384
     - ``chp_ram_1p`` 8,192 × 64, 2 × 1P 8192x32
   * - 1
     - 8,192
     - ``chp_ram_1p`` 4,096 × 64, 2 × 1P 2048x64
   * - 2
     - 4,096
     - ``chp_ram_1p`` 2,048 × 64, 1P 2048x64
   * - 3
     - 2,048
     - ``chp_ram_1p`` 1,024 × 64, 1P 1024x64
   * - 4
     - 1,024
     - ``chp_ram_1p`` 512 × 64, 2 × 1P 512x32
   * - 5, 6
     - 512, 256
     - ``chp_ram_1p`` 256 × 64 and 128 × 64, 2 × 1P 256x32 each
   * - 7, 8, 9
     - 128, 64, 32
     - ``chp_ram_1p`` 64 × 64, 32 × 64 and 16 × 64, 1P 64x64 each
   * - 10 to 14
     - 16 down to 1
     - 992 flops

Multipliers
-----------

Every multiplier is pipelined over two stages. It recodes its narrower operand into radix-4 Booth
digits, sums the rows of the lower and the upper half of the digits in the first stage and adds the
two sums in the second. The product is exact, so the recoding changes no result.

Area
----

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Standard cells of ``chp_acq_fft`` at 32,768 points in the flow's synthesis, SRAM macros
       excluded
     - 25,000 (the FFT's share of the 60,000 cells of ``chp_acq``)
     - 118,342, of which 9,451 flops, and 15 SRAM macros
     - ``make synth_unit UNIT=chp_acq``
   * - The same flattened, with the flow's adders and ABC script, SRAM macros counted as cells
     - none of its own
     - 181,430, of which 93,087 ``sg13g2_buf_1``, 9,306 flops and 15 SRAM macros
     - ``make fft_area FFT_AREA_MAP=flow``
   * - The same flattened, with Yosys's default mapping, SRAM macros counted as cells
     - none of its own
     - 62,893, of which 9,147 flops and 15 SRAM macros
     - ``make fft_area``

The first figure counts against the budget, because the budgets are those of the flow's
synthesis. ``make fft_area`` reads only the FFT's own files and takes a few minutes, so it is the
quicker way to compare two versions of the RTL, but its figure is about half the flow's and cannot
be set against the budget. ``FFT_AREA_MAP=flow`` maps the flattened FFT with the flow's adders and
ABC script. It takes over an hour and buffers the flat netlist far more than the flow does, so it
only serves to separate the effect of the mapping from that of the module boundaries.
:doc:`physical` (The FFT in the flow and in make fft_area) sets out where the three runs differ.
None of them was timed.

The flow keeps every module boundary, so a register bit that no later module reads is not removed.
Each stage therefore clears the scaling bits of itself and the stages before it, and each twiddle
rotation carries only the bits of the stages after it.

The FFT misses its share of the budget by a factor of 4.7 and alone exceeds the budget of
``chp_acq``. With its delay lines of 32 to 128 samples in flops and its multipliers built from two
half-width products, ``make fft_area`` gave 85,949 cells on an earlier tree. What remains is mostly
arithmetic. The six general twiddle multiplications need 18 multipliers of 16 × 17 bits, the
factored twiddle generators of the two largest blocks add eight smaller ones, and each of the 15
stages forms four 17-bit sums, rounds them and saturates them. The pipeline takes one sample per
cycle, so none of this arithmetic can be shared over cycles. Meeting 25,000 cells needs narrower
twiddles or data, which changes the results. A radix-2³ pipeline would need four general twiddle
multiplications instead of six, with constant multiplications by ``W_8`` in place of the other two.
That also moves the rounding, and it would not close the gap on its own.

Tests
-----

The testbench ``dv/fft/tb_fft.sv`` holds one FFT of each of 16, 32, 256, 2,048 and 32,768 points
and compares every output with its own double-precision radix-2 decimation-in-time FFT. It checks
each frame against the error bound above, the RMS error of random frames against ``2σ``, the
output index and last flag, ``out_overflow`` on frames that must saturate and on frames that cannot,
and the latency ``P``. Inputs arrive with random gaps, and ``inverse`` and ``scale`` take random
values on every sample but the first of a frame.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``fft_twiddle_tables``
     - Every twiddle of every block size from 8 to 32,768 points against its exact value
   * - ``fft_random_16``, ``fft_random_32``, ``fft_random_256``, ``fft_random_2048``,
       ``fft_random_32768``
     - Random frames, forward and inverse, with full, no and random scaling in turn
   * - ``fft_streaming_2048``
     - The same without gaps
   * - ``fft_tones_256``, ``fft_tones_32768``
     - Tones and impulses under several schedules
   * - ``fft_overflow_256``, ``fft_overflow_32768``
     - Two frames that must saturate (a full-scale constant without scaling, and halves of
       opposite full scale with every stage halving) between clean frames
   * - ``fft_reset_32``, ``fft_reset_2048``
     - A reset in mid-frame, with the frame before it still in the pipeline, then clean frames
       from the first cycle after reset

Run them with ``python3 scripts/run_tests.py fft_``. The bound checker ``chp_acq_fft_checker``
asserts that every output and every ``out_step`` follows a valid input by exactly ``P`` cycles,
that ``out_index`` steps by one from zero after reset, that ``out_last`` marks the last index and
that ``out_overflow`` comes only with it.

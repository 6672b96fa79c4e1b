Formal proofs
=============

The correlator array rests on three invariants, and SymbiYosys proves each of them on a small
array: ``chp_corr`` with one slice (four channels) and one antenna. A fifth task proves that the
snapshot memory has one owner at a time. You run every proof with ``make formal``. The target fails
when a proof fails, times out or ends undecided, so it passes only when every task reports ``PASS``.
The CI run calls it as ``make formal``.

The same properties are written as concurrent assertions in two bound checkers, so every simulation
that compiles ``rtl/chp_checkers.f`` checks them at the array size it builds. The correlator unit
testbenches compile the dump invariant checker as well.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Task
     - Assertion
     - Invariant
   * - ``channel_once``
     - ``sample_reaches_channel_once``
     - Every tick is followed by exactly one processing cycle of each slot. A channel that runs at
       both ticks of a sample interval processes that sample exactly once, a channel that is idle at
       both processes none, and no channel processes a sample twice.
   * - ``one_generation``
     - ``dump_under_one_generation``
     - Every sample accumulated into a dump was processed under the generation that the dump
       carries, so each dump is computed under one configuration.
   * - ``dump_spacing``
     - ``dump_spacing``
     - Two dumps of one channel leave its slice at least 188 cycles apart (47 samples at the
       closest tick spacing).
   * - ``dump_order``
     - ``dump_order_inductive``
     - A channel's dump register takes a new dump only after the channel's previous dump has been
       accepted on ``dumps`` (at the latest in the same cycle), and only a dump that is outstanding
       is accepted. Dumps therefore leave in the order they were produced, none is lost and none is
       duplicated. This is ``dump_consumed_in_order`` together with its lemmas.

The checkers count per slot in shadow registers, so each property is one boolean expression over
registered state, as the proof flow requires.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - Assertions
     - Simulation
   * - ``formal/chp_corr_slot_invariant_checker.sv``
     - ``chp_corr_slice``
     - ``sample_reaches_channel_once``, ``dump_under_one_generation``
     - yes
   * - ``formal/chp_corr_dump_invariant_checker.sv``
     - ``chp_corr``
     - ``dump_consumed_in_order``, ``dump_held_once``
     - yes
   * - ``formal/chp_corr_dump_spacing_checker.sv``
     - ``chp_corr_slice``
     - ``dump_spacing``
     - no
   * - ``formal/chp_corr_dump_drain_checker.sv``
     - ``chp_corr``
     - ``dump_order_inductive``
     - no

``dump_held_once`` states that a channel's outstanding dump count equals its full dump register
plus its dump in the output stage. A dump that finds its register full is dropped and never counted
as outstanding. The two checkers that simulation does not compile rest on the proof environment (a
code period of at least 48 chips and a consumer that is ready once in every 32 cycles), which the
testbenches do not promise.

The proofs state the order invariant for every dump (the expression ``dumps_ok``, which
``dump_order_inductive`` contains), because in the proof environment every dump is accepted at
most 168 cycles after it was produced and the channel's next one comes at least 188 cycles later
(see Splitting the order proof). In simulation ``dump_consumed_in_order``
asserts the same rule for each dump that the drain bound covers, and otherwise allows a dump to wait
behind its channel's next one or to be dropped. A dump is covered when its channel's previous dump
had been taken from its register at least 32 cycles before it came, its channel's next dump comes at
least 32 cycles per channel of the build after it (1,536 at full size), and the consumer meanwhile
never keeps an offered dump waiting for more than 29 cycles, as the integration unit never does. A
covered dump leaves its register within 1,504 cycles of its arrival at full size, so the next dump
of the channel is covered again.

A slave slot of the dual build takes its master's sample without running itself. The checker
counts that cycle as the slot's visit and bounds only the slot's own processing when it is idle.

Environment
-----------

The harness ``chp_corr_formal`` drives every input of the array freely, and
``chp_corr_formal_env`` constrains them only by the documented protocol:

.. list-table::
   :header-rows: 1

   * - Assumption
     - Rule
     - Source
   * - ``tick_spacing``
     - Ticks are at least four cycles apart.
     - Correlator, Sample processing
   * - ``ready_within_window``
     - ``dumps.ready`` is high at least once in every 32 cycles.
     - Tracking, Throughput
   * - ``cfg_protocol``
     - A configuration access names a channel of the build and writes its pending slot, never while
       the channel is armed, has a start pending or is being armed in the same cycle.
     - Configuration, commits and the copy
   * - ``arm_protocol``
     - An arm names a channel of the build that is not armed, has no start pending and has no abort
       in progress, and its pending slot holds a code length of at least 48 chips.
     - Correlator, Commits and generations; Configuration, Abort
   * - ``abort_protocol``
     - An abort names a channel of the build with no abort in progress.
     - Configuration, Abort
   * - ``rate_range``
     - A rate write names a channel of the build.
     - Correlator, Rate updates

Samples, sample indices, epoch flags, configuration data, arm kinds, rate values, register accesses
and reset are otherwise unconstrained, and reset may be asserted in any cycle. The slot storage has
no reset, so the proofs start in reset from any contents.

The code period of 48 chips is the small-size budget. Four channels whose dumps complete on the same
sample leave through the output register at one dump per 33 cycles or faster, so a channel's next
dump must come at least about 130 cycles behind its last one. The code period gives 188 cycles.

Abstractions
------------

Before the proof the flow replaces three groups of signals with free values, which can only add
behaviour:

- the start sample compares (``start_hit`` and ``arm_refused``), so a pending start can begin on
  any sample and a start arm can be refused in any cycle,
- the chip carry of the code NCO, so a chip can advance on any sample,
- the code epoch compare (``wrap``), so a code epoch can fall on any sample.

Logic that reaches no assertion (the mixers, multipliers, accumulators and carrier NCO) is then
removed. ``channel_once`` and ``one_generation`` hold for any code epoch pattern. The bound checker
``chp_corr_formal_code_env`` adds two assumptions:

.. list-table::
   :header-rows: 1

   * - Assumption
     - Rule
     - Tasks
   * - ``code_period_bound``
     - The code epochs of a slot are at least 47 processed samples apart, and none falls on a start
       sample. A 48-chip code period guarantees this because a chip advances at most once a sample.
       The code NCO itself is not part of the proof.
     - ``dump_spacing``, ``dump_order``
   * - ``start_hit_pending``
     - A start sample matches only if the slot had a start pending in the cycle of the compare,
       which runs one cycle ahead of the slot's processing cycle, as the array's own compare does.
     - all

Splitting the order proof
-------------------------

The order invariant is not inductive on its own. A state in which a dump has just entered its
register looks the same whether the channel's next code epoch is one sample or 47 samples away, and
the first dump of a channel comes at least 188 cycles after its start, far deeper than a bounded
search reaches in the whole array. The proof is therefore split in two, and each half carries the
lemmas that make it inductive.

``dump_spacing`` proves, in the whole array, that every dump of a slot leaves the slice at least
188 cycles after the slot's previous one (or is its first since reset). Its lemmas relate, per
slot, the cycles since the last code epoch to the processed samples counted by
``code_period_bound``, place each slot's processing cycle in the tick window, and follow a code
epoch through the three datapath stages to ``dump_valid``. The checker restates the tick spacing on
its own counter (``slice_tick_spacing``), which follows the same ticks from the same reset as
``tick_spacing`` and adds no constraint.

``dump_order`` cuts the slices' ``dump_valid`` and ``flush_valid`` free and assumes the spacing at
the collector (``dump_spacing_assumed``), which is exactly the statement ``dump_spacing`` proves
about the same signal. The spacing proof does not rely on the collector, so the argument is not
circular. Its lemmas bound the time that every stored dump still needs. A dump in the output stage
leaves within 32 cycles, less the cycles that ``dumps.ready`` has already been low, and every pick
of the round-robin takes at most 34 cycles. A channel at round-robin distance d from the channel last
served therefore leaves within the output stage's remainder plus 34·d cycles, and every dump is
accepted at most 168 cycles after it was produced, which is less than 188. The bound is kept as
``DrainBound`` in the checker, and elaboration stops if it does not fit within the spacing.

Both halves are proved by k-induction at depth 3 with ``smtbmc`` and ``yices``, which is an
unbounded proof. Each half is written as one assertion that joins the invariant and its lemmas,
because ``abc pdr`` treats every assertion as a property of its own and does not use one as a lemma
for another. Written that way, ``dump_order`` is also proved by ``abc pdr``, in under four minutes.

Results
-------

``make formal`` runs the four correlator tasks with ``sby -j 3`` and then the snapshot task. Each
task has a limit of 480 seconds.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
     - Run time
   * - ``channel_once``
     - ``abc pdr``
     - Unbounded
     - Pass
     - 34 s (``make formal``)
   * - ``one_generation``
     - ``abc pdr``
     - Unbounded
     - Pass
     - 106 s (``make formal``)
   * - ``dump_spacing``
     - ``smtbmc yices``, k-induction
     - Unbounded (induction depth 3)
     - Pass
     - 39 s (``make formal``)
   * - ``dump_order``
     - ``smtbmc yices``, k-induction
     - Unbounded (induction depth 3)
     - Pass
     - 67 s (``make formal``)
   * - ``owner`` (snapshot)
     - ``smtbmc yices``, k-induction
     - Unbounded (induction depth 4)
     - Pass
     - 2 s (``make formal``)

The whole target took 1 min 50 s of wall time on a shared eight-core machine at a load average of
about 19, and 56 s in a quieter moment. Most of each task's time is spent reading and preparing the
design, and the induction steps of the two order tasks take about a second each.

Snapshot ownership
------------------

``formal/snapshot.sby`` proves two properties of ``chp_snapshot`` with 20 samples (three words)
and one antenna. The checker ``formal/chp_snapshot_owner_checker.sv`` is bound into
``chp_snapshot`` and listed in ``rtl/chp_checkers.f``, so every simulation that compiles that list
checks the same assertions.

.. list-table::
   :header-rows: 1

   * - Task
     - Assertion
     - Property
   * - ``owner``
     - ``snapshot_one_owner``
     - Capture writes, engine reads and export reads never share a cycle. The engine is granted only
       while it owns the memory (Search, or a Capture it asked for), the export port is active only
       while Export owns it, and a capture write follows a cycle owned by Capture. The memory passes
       from one owner to another only through Free, except that a capture for the engine passes
       directly to its search.
   * - ``owner``
     - ``snapshot_released``
     - The memory is Free in the cycle after any of these: the snapshot soft reset (as the unit's
       input register holds it) during a capture started from the register window, the engine dropping ``acquire`` while it owns the memory,
       the snapshot soft reset before the DMA has taken an export, and ``done`` or ``error`` of an
       export the DMA has taken.

Every input of the memory is free, and reset may be asserted in any cycle. The harness
``chp_snapshot_formal`` starts in reset. ``chp_snapshot_formal_env`` adds one rule for the
acquisition engine (``engine_reads_after_capture``): it does not read while ``capturing`` is high
or in the cycle after it falls. The rule is needed because the last word of a capture is written in
the cycle after ``capturing`` falls, and a read in that cycle meets the write on the single port.
Without the rule the proof fails at step 5 with exactly that collision. The acquisition engine's
own control waits several cycles after ``capturing`` falls, and the rule is stated in the engine
port section of ``doc/snapshot.rst``. The acquisition soft reset reaches this proof only as
``acquire`` falling, so the engine's part of that release is not proved here.

The task is proved by k-induction at depth 4 with ``smtbmc`` and ``yices`` (unbounded) in about
2 seconds of proof after the design is read.

Planted faults
--------------

Deliberate test bugs, each applied to a copy of one RTL file and never to the product, show that the
proofs can fail:

.. list-table::
   :header-rows: 1

   * - File
     - Deliberate test bug
     - Task
     - Outcome
   * - ``chp_corr.sv``
     - The slot sequence of the slice stops after slot 2, so slot 3 never gets a processing cycle
     - ``channel_once``
     - Fails at step 12
   * - ``chp_corr_slice.sv``
     - A commit switches the generation on any processed sample instead of at a code epoch
     - ``one_generation``
     - Fails at step 28
   * - ``chp_corr_collector.sv``
     - The output register keeps its dump after ``dumps.ready``, so the dump is delivered twice
     - ``dump_order``
     - The induction step fails at depth 3, so the task ends undecided and ``make formal`` fails.
       A bounded run at depth 12 shows the trace, failing at step 5.
   * - ``chp_corr_datapath.sv``
     - A code epoch raises ``dump_valid`` in two consecutive cycles
     - ``dump_spacing``
     - The induction step fails at depth 3, so the task ends undecided and ``make formal`` fails.
       No trace is shown, because the first dump comes at least 188 cycles after a start and
       ``abc pdr`` reached frame 132 in 500 seconds without one.

Three faults in copies of ``chp_snapshot.sv`` make the ``owner`` task fail at depth 20: a capture
command accepted while another owner holds the memory (``snapshot_one_owner``, step 4), a window
capture that the snapshot soft reset does not free (``snapshot_released``, step 4), and export reads
that no longer check the owner (``snapshot_one_owner``).

``sample_reaches_channel_once`` counts the slot cycles of each tick as well as the processing
cycles, because a slot that never gets a cycle never starts, and its running state alone would then
hide the fault.

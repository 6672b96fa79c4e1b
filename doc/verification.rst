Verification
============

The top-level testbench drives the block through its own ports only, with behavioural models of the
front end, the host and the memory, and checks what comes out against a transaction-level reference
model written from the specification. The model also watches the core's specified interfaces
(``samples``, ``time_bus``, ``dumps``, ``latches``, ``cfg``, ``commit``, ``rates`` and the record
streams), so a fault is reported at the unit that produced it rather than only at the AXI ports.

Every test starts from random register and RAM contents (``+verilator+rand+reset+2``), runs with
assertions on, holds reset for a random number of cycles, and ends by printing ``TEST PASSED`` or
``TEST FAILED``. A cycle watchdog (``+watchdog_cycles=N``, five million cycles by default) ends a
test that hangs, and it counts as a failure. At the end of every sample-path test the dump-overrun
count of every channel in ``CorrChannelCounters`` must be zero, because the budgets leave no room for
a lost dump.

Testbench structure
-------------------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/top/tb_top_single.sv``
     - Harness around ``chp_l5_top`` with 12 slices
   * - ``dv/top/tb_top_small.sv``
     - The same harness with 2 slices (8 channels), for tests that do not need 48 channels. It
       compiles every top-level test package of the single build and both sequencer testbenches.
   * - ``dv/top/tb_top_dual.sv``
     - Harness around ``chp_l5_dual_top`` with 12 slices
   * - ``dv/top/chp_tb_common.svh``
     - Clock, interfaces, monitors of the core interfaces, and the test start
   * - ``dv/cascade/tb_cascade.sv``, ``dv/seq/tb_top_seq.sv``
     - Sequencer testbenches placed inside the harness, with their own environment and test start
   * - ``dv/top/chp_top_tests.sv``
     - The sample-path and configuration tests
   * - ``dv/env/chp_env_pkg.sv``
     - Environment classes: front-end model, host model, memory model, reporting
   * - ``dv/model/ref_sample_pkg.sv``
     - Reference model of the correlator array
   * - ``dv/model/ref_config_pkg.sv``
     - Reference model of the register file
   * - ``dv/tests/cases/l5_code_phase_assignments.txt``
     - XB initial states of PRN 1 to 10 (IS-GPS-705, Table 3-Ia), shared with the correlator tests

You select a test with ``+test=<name>``. The tests are listed in ``dv/top/tests.txt`` and
``dv/top/regress.txt`` and run with ``python3 scripts/run_tests.py --regress top_``.

The sequencer testbenches force the core's internal stream ends and watch more of its interfaces
than the harness does, so they keep their own environment, monitors and watchdog. Each is compiled
into the harness under a define (``CHP_CASCADE_TESTS``, ``CHP_SEQUENCER_TESTS``), reaches the
harness's design through the upward name ``dut``, and starts only the tests it names. The harness
starts no environment for those tests, and the testbench's blocks stay idle in every other test, so
one build serves all of them.

The monitors sample every core interface at the clock edge and hand each transfer (a tick, a dump
or latch on its handshake, a configuration access, an arm, switch or abort) to every subscriber.
A checker is a subscriber, so you add a check by extending ``chp_subscriber`` and calling
``env.subscribe``. When a test fails, ``+trace_channel=<n>`` prints every dump, packet, rate write,
arm, switch, abort and record of channel n.

The bound checkers are switched off until the first reset ends, because every flop starts random
and the synchronized reset needs a few clock edges to reach them.

Models of the outside world
---------------------------

Front end
~~~~~~~~~

The front-end model generates the complex baseband of several satellites at 20.46 Msps. Each
satellite has its own PRN, C/N0, code phase, Doppler and Doppler rate, and carrier phase. The code
Doppler follows the carrier at 115 carrier cycles per chip. The I5 component carries NH10 and
100 sps data symbols, and the Q5 component NH20, both aligned to the satellite's code epochs. The
codes come from the testbench's own generator, which steps XA and XB from the initial states in the
code phase table. Every state in that table was checked to be the all-ones XB register advanced by
the table's code advance.

A common oscillator adds white phase noise and a random-walk frequency. White Gaussian noise of unit
variance per component sets the scale, and each satellite's amplitude follows from its C/N0. The sum
is scaled by the gain selected by the block's gain code (``gain_db``, 3 dB steps by default),
rounded and saturated to 4-bit two's complement.

A strobe comes every fourth cycle. With jitter on, each strobe is late by one cycle at random. On
demand the model sends a burst of strobes on consecutive cycles (overrun) or, in the dual build,
strobes on one antenna only. Each satellite can carry a different carrier phase on each antenna.
DME-like interferers add Gaussian pulse pairs at a carrier offset.

The model rounds to the nearest code, so its codes have zero mean and the conditioner's DC removal
passes them unchanged. Because the first strobes after reset may be dropped, the environment finds
which model sample the design ticked as sample 0 by matching a run of 24 observed samples against the
model's recent output. Tests use this offset to start a channel exactly at a satellite's code epoch.

The model also runs the conditioner's two-entry elastic buffer as the front-end document states it
(pops at least four cycles apart, a strobe stored when fewer than two entries are held or a pop
happens in the same cycle), and so predicts how far the overrun and mismatch counters advance.

Host
~~~~

The host model drives the AXI4-Lite port with random delays before each valid and random ready
timing, keeps each channel independent (``AWVALID`` and ``WVALID`` arrive in either order), and
gives up with an error after 20,000 cycles without a handshake. A transfer cut off by a hardware
reset is counted and not checked. It can also present a write and a read of one address in the same
cycle. On top of it sit the firmware routines: page writes, commit, start, abort and status reads.

Memory
~~~~~~

The memory model answers AXI4 write bursts with random ``AWREADY`` and ``WREADY``, a write response
after a random latency of 1 to 12 cycles, and SLVERR on request. It checks that every burst is INCR
of 64-bit beats, at most 16 beats long, aligned, inside one 4 KB page, and that ``WLAST`` marks
exactly the last beat. It also checks that ``AW`` and ``W`` hold their values until accepted and that
the read channel stays idle. Every completed burst is stored and logged for the ring checks.

Reference models
----------------

Correlator array
~~~~~~~~~~~~~~~~

The correlator model consumes the samples seen on the core's ``samples`` interface and the
configuration seen on ``cfg``, so the front end's own processing is checked separately. It follows
the integer rules of the correlator document: carrier table and mixing, code NCO, generators with the
chip window, half-chip tap replicas, noise tap, saturating accumulators, dumps at each code epoch,
starts, commits with the NH20 hold, retasks, aborts, rate writes and the measurement latch.

Events on the commit and rate interfaces are applied with the cycle rules of the correlator and
configuration documents, where channel 4k + s processes the sample of a tick in cycle T in cycle
T + 1 + s. An arm sent in cycle t acts on the samples a channel processes from cycle t + 2 on (Commit
timing in the configuration document), and an abort or a rate write in cycle t acts on the samples
processed after t. Every top-level test uses this one model. The model predicts every dump
(all fourteen sums, generation, task, epoch, sample time and flags), every latch record, every
switch, abort completion and start refusal, and compares them exactly. A dump that completed
before an abort of its channel may be dropped by the abort and is accepted either way. From each
active latch it also builds the measurement record of the time-base document and compares every
field except C/N0, the lock flags and the lookup time-out flag, which come from the tracking unit.

A commit checker follows every host page write and command. For each accepted commit or start it
expects, on the configuration bus of that channel, an optional ``CfgCopy`` (required for a start)
to the pending slot and then one ``CfgWrite`` per word of the committed groups, in increasing word
order, with the page contents as they stood at the command. In the dual build a paired master's
copy must repeat for its slave with the master's words.

Register file
~~~~~~~~~~~~~

The register model holds every global register, the channel status words and every page word, and
predicts the response and read data of each access from the registers document: reset values,
SLVERR with ``ErrorDecode`` for unmapped addresses, SLVERR with ``ErrorAccess`` for a write with a
strobe low or to a read-only word, write-one-to-clear error bits and the interrupt output.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``top_regs_reset``
     - single, dual
     - A read in the first cycle after reset, then every global register, channel status word and
       page word against its reset value
   * - ``top_regs_access``
     - single
     - 600 random accesses (page words, global registers, unmapped addresses, strobes low, error
       bits) against the register model, and the interrupt output
   * - ``top_reset_midtraffic``
     - small
     - Two hardware resets while two channels run and the host writes pages, an access in the first
       cycle after each, reset values, then a channel started again with its dumps exact
   * - ``top_corr_open_loop``
     - small
     - One channel started at a satellite's code epoch and Doppler, eight dumps bit-exact
   * - ``top_corr_dme``
     - small
     - One channel under strong DME-like pulse pairs (samples at full scale), four dumps bit-exact
   * - ``top_corr_all_channels``
     - single
     - All 48 channels started on one sample on four PRNs (several channels share a PRN), so every
       dump completes on one sample, two dumps each bit-exact
   * - ``top_latch_rollover``
     - small
     - Two measurement epochs with a code epoch on the epoch sample for half of the channels, every
       latch record and measurement record exact (C/N0 and lock flags excepted)
   * - ``top_abort_queued``
     - small
     - Aborts that meet a dump waiting in the dump register, abort completion, status and restart
   * - ``top_sample_overrun``
     - small
     - Strobe jitter and overrun bursts while a channel runs, dumps exact on the ticked samples,
       ``FeOverruns`` and ``FeStatusOverrun`` against the elastic-buffer prediction
   * - ``top_commit_running``
     - small
     - Correlator commit switching at the dump boundary, integration commit held for the NH20
       boundary, queued commit, refused third commit and page lock
   * - ``top_commit_idle``
     - small
     - Commit to an idle channel, start refused in the past, start in the future, held commit met by
       an abort, commit accepted after the abort
   * - ``top_retask``
     - small
     - Retask of a running channel to another PRN beside an untouched neighbour
   * - ``top_commands``
     - small
     - Refused commands (unknown operation, missing channel, empty mask, commit while aborting) with
       their error bits, abort of an idle channel, commit after it, and eight writes and reads of one
       page word presented in the same cycle, where the read must return the new value
   * - ``top_dual_antenna_mismatch``
     - dual
     - Strobes on one antenna only tick with zero for the missing antenna, ``FeMismatches`` and
       ``FeStatusMismatch`` against the prediction
   * - ``top_dual_pair``
     - dual
     - A master and slave pair on one satellite with an inter-antenna phase difference, slave dumps
       exact
   * - ``top_dual_pair_commit``
     - dual
     - Two running channels paired by a master commit (the slave is aborted first), the copy repeated
       for the slave, ``ChannelSlaveBit``, a refused correlator commit to the slave, then unpairing
   * - ``top_dual_pair_retask``
     - dual
     - Retask of a paired master to another PRN, so both channels end the old task on one boundary
       with the last flag and the master's generation, and restart together
   * - ``top_corr_saturation``
     - small
     - One channel with all-zero generators (every chip +1) and a code rate of one chip in eight
       samples (81,840 samples a dump) on a full-scale carrier, with DC removal off, during the five
       +1 chips of the pilot's NH20 period. Two dumps bit-exact, and components of the channel's
       dumps must reach both 2^27 − 1 and −2^27
   * - ``top_nh_phase_host``
     - small
     - A channel in 1 ms FLL tracking under the tracking model. Host writes of ``NhPhase`` values 20
       to 31 (word 57) to it and to another channel must answer SLVERR, set ``ErrorAccess`` and read
       back 0, and a later loop-group commit must carry no sequencer word on the configuration bus.
       Packets stay exact against the model with the NH phase at 0
   * - ``top_corr_saturation_traffic``
     - small
     - As ``top_corr_saturation``, with the seven other channels dumping on one sample with dump
       records into rings of 32 slots, the write channel ready in 15 % of cycles, a hardware reset
       while a record burst is outstanding (then an access in the first cycle after it), and two
       error responses after the restart. The stopped ring is disabled, waited for and enabled again,
       and every burst, ring slot, drop count and ``DMA_STATUS`` is checked against the DMA model
   * - ``top_nh_phase_host_traffic``
     - small
     - As ``top_nh_phase_host``, with three more channels in 1 ms FLL tracking and dump and loop
       records from all four under the same backpressure, reset and error responses as above, the
       channels restarted after the reset and every packet, rate write and record checked
   * - ``top_export_records``
     - small
     - Every channel tracks in 1 ms FLL pull-in with dump and loop records while a capture of about
       9,500 samples is exported to an address a few words below a 4 KB boundary, starting just after
       a dump boundary. The write channel is ready in 40 % of cycles. The DMA model checks export and
       record bursts together, at least one record burst must fall between the first and the last
       export burst, and every exported byte must equal the front-end model's decimated sample
   * - ``top_export_records_error``
     - small
     - As ``top_export_records`` with the write channel ready in 60 % of cycles and an error response
       for the burst that completes after a random export burst (the 2nd to the 30th). Export or
       ring, whichever the error hits, must end as the DMA model predicts (``SnapErrorExport`` without
       ``SnapEventExportDone`` for the export, only bytes of bursts answered OKAY in memory), a capture
       must be accepted after a failed export, and a stopped ring is restarted
   * - ``top_snapshot_irq``
     - small
     - The snapshot window's interrupt cause with only ``IrqSnapshot`` enabled in ``RegIrqEnable``.
       After every step ``IrqSnapshot``, the ``irq`` pin, its rising edges, ``SnapEvents`` and
       ``SnapError`` are compared with a model of the window's events, errors and enables. Writes of
       non-zero ``SnapIrqEnable`` mixes must raise nothing, with the window idle or with every event and
       error held, after thousands of idle cycles and after ``RegIrqStatus`` is cleared. Capture done,
       export done and the error bits (refused commands of both kinds, an export ended by an error
       response) must raise it only while enabled and when the bit was clear. A snapshot soft reset in
       mid-capture must answer SLVERR while set, read ``SnapIrqEnable`` as 0 in the first cycle after
       it, end the capture without an interrupt and leave the window able to capture. The cases run
       in a random order and the write channel is ready in 35 % of cycles
   * - ``top_abort_all``
     - single
     - All 48 channels run in 1 ms pull-in with dump and loop records into a memory ready in 35 % of
       cycles. While the dumps of one code period leave the array, a three-group commit of channel 47
       is put on the copy engine and every channel is aborted as fast as the host port takes the
       commands. Each abort is timed from the start of its command to the end of the abort and must
       end within 4,092 cycles (50 µs). The worst time is printed as a ``FIGURE`` line. Then every
       status word, the restores against the commit model, the DMA counters and the tracking
       scoreboard are checked. ``+abort_spacing=<cycles>`` spaces the aborts,
       ``+abort_channels=<n>`` aborts only the first n channels and ``+abort_commit=0`` leaves out
       the commit
   * - ``top_abort_pair``
     - dual, two slices
     - A running master is aborted with an integration commit armed for the NH20 boundary. Master and
       slave must each get one ``CfgCopy`` into the slot of the master's new generation, both stop,
       the slave keeps ``ChannelSlaveBit`` and refuses a commit. The pair is then started again, and
       the dumps of both are exact against the correlator model throughout
   * - ``top_abort_slave``
     - dual, two slices
     - The slave of a running pair is aborted alone. It must get no restore and stay a slave, the
       master's dumps and the pair records must continue, and the dumps of both must stay exact
       against the correlator model
   * - ``top_cn0_truth``
     - small
     - Eight satellites at 35, 42 and 50 dB-Hz, one per channel, tracked open loop (FLL with zero
       gains) with the 1 ms pilot and ``Cn0Shift`` 0, so every block of ten dumps gives one
       independent reading. The expected mean reading comes from a Monte Carlo run of the estimator
       of the tracking document through its integer steps, at the SNR the correlator sees. That SNR
       is the pilot's C/N0 (the front-end model's C/N0 less 3.01 dB, because data and pilot carry
       equal power), times the quantizer efficiency at the gain codes seen, the carrier table
       efficiency and the sample-phase efficiency of each block. Each level must be within three
       standard deviations of its mean plus 0.3 dB, and so must the mean offset over all channels.
       Packets are exact against the tracking model
   * - ``top_abort_dump_waiting``
     - small
     - All eight channels run in 1 ms pull-in with dump and loop records into a memory ready in 35 %
       of cycles, with every dump on one sample, so the integration unit takes one dump every 32
       cycles and the rest wait on ``dumps``. Once the first dump of a bunch is taken, every other
       channel in the integration unit's rotating order is aborted as soon as the dump ahead of it
       has been taken, so the abort meets its own dump offered without ``ready``. Each abort must find
       its dump not yet taken and end within 4,092 cycles with the channel idle. No record of an
       aborted task may start its burst after that abort ended. The channels then start a new task,
       and every dump, packet, rate write and record is checked against the tracking and DMA models
   * - ``top_abort_dump_waiting_errors``
     - small
     - As ``top_abort_dump_waiting``, with error responses for the two bursts that complete after the
       aborts, which stop their rings while records of the aborted tasks drain
   * - ``top_abort_wrap_epochs``
     - small
     - A channel on a code of 400 to 600 chips with 1 ms pilot intervals and dump and loop records
       runs until the loop record of its latest dump (epoch E) is out, so the loop engine has taken
       that dump's job. The channel is then aborted 256 times. Each abort must end within 4,092
       cycles, and its report and the status word must show the next generation and task number, so
       after the last one generation 1 and task 0 again. The channel is started with
       ``PageEpochInit`` = E + 1, its first dump must have generation 2, task 0 and epoch E + 1, and
       every dump, packet, rate write and record is checked against the correlator, tracking and DMA
       models. ``top_abort_wrap_epochs_single`` and ``top_dual_abort_wrap_epochs`` run the same steps
       on the single and dual builds
   * - ``top_abort_wrap_retask``
     - small
     - A channel with dump and loop records into a memory ready in 35 % of cycles is aborted once the
       loop engine has written back its last dump (epoch E), while its records queue, then aborted
       255 times more while idle, so that its task number and generation come back. It is started
       again with ``PageEpochInit`` = E + 1, takes a loop-group commit, and is retasked to another
       PRN with its epochs again following on. Every dump, packet, rate write, record, commit and DMA
       counter is checked against the models (``make regress``). ``top_abort_wrap_retask_fresh_epochs``
       restarts at fresh epochs, and ``top_abort_wrap_retask_backpressure`` does so into a memory ready
       in 15 % of cycles (both ``make regress``)
   * - ``top_dual_abort_wrap_pair``
     - dual small
     - A pair with dump records. Its slave is aborted alone 256 times while the master runs, the pair
       records must carry on, then the master is aborted 256 times and the pair is started again with
       epochs following on from the master's last dump. Every record of the slave must be found in
       host memory and match the tracking and DMA models (``make regress``).
       ``top_dual_abort_wrap_pair_fresh_epochs`` restarts the pair at fresh epochs
   * - ``top_abort_wrap_handoff``
     - small
     - ``top_abort_new_work`` followed by a second handoff of the commanded channel, an abort in
       pull-in and 255 aborts of the idle channel, so that its numbers come back, then one more
       handoff from the held result. Its records of new work carry the aborted task's number with
       ``SeqAfterAbortBit`` set, and every stage-change record and sequence number must match the
       model (``make regress``)
   * - ``top_search_cancel``
     - small
     - A host job named to a channel hands it off, the pull-in times out because the front end does
       not send the channel's PRN, and a narrow search of one bin runs in the acquisition engine. A
       second channel, handed off 1 ms later by ``SeqCommand``, offers its own narrow search behind
       it and is retasked by a host start (cause 19). The host then aborts the first channel, at most
       about 170,000 cycles into the search of its request. When 40,000 cycles have passed since the
       sample of the abort record, the engine must be idle, ``AcqJobs`` unchanged and a code command
       accepted without ``AcqErrorBusy``. Neither withdrawn request may give an acquisition record,
       result register, stage record, start or ``ResultDropped``, and the second must not run after
       the host job. A host capture and an unnamed search of the satellite's bin then get the
       checks of ``acq_cold``, against the float64 search and the satellite. The rules are in the
       sequencer document (Narrow search) and the acquisition document (Sequencer requests). The
       memory is ready in 40 % of cycles
   * - ``top_search_tag``
     - small
     - The same path to a narrow search, then an acquisition soft reset 1,000 to 100,000 cycles into
       its search (SLVERR while set, the engine idle after it) and a release of the channel (cause
       20). The bench waits up to 22 ms for the release's manual word to complete, because it is held
       for an NH20 boundary. A host search of the satellite's bin in a job named to the channel must
       reach the host, with the result registers and records carrying the channel and named flag and
       peak 0 at the satellite's code phase. The sequencer must take it as a host job's result and
       hand the manual channel off by the named-result row (cause 2, then cause 3, and within 1 ms the
       start's carrier word within 4 LSB of ``AcqPeakFreq``), with ``ResultDropped`` clear

Tracking path and record DMA
----------------------------

The tracking checks follow a channel from its dumps to the rate writes that close the loop. Each
stage is predicted from the design's own input to that stage, so a fault is reported once, at the
unit that made it, and does not spread around the loop. The dumps themselves are checked by the
correlator model above.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/model/ref_track_fp32_pkg.sv``
     - Binary32 arithmetic with the loop document's rules
   * - ``dv/model/ref_track_cfg_pkg.sv``
     - Mirror of every unit's two configuration slots per channel, filled from ``cfg``
   * - ``dv/model/ref_track_idu_pkg.sv``
     - Integration and discriminator unit
   * - ``dv/model/ref_track_loop_pkg.sv``
     - Loop engine
   * - ``dv/model/ref_track_nco_pkg.sv``
     - Carrier and code NCO state at dump boundaries and measurement epochs
   * - ``dv/model/ref_dma_pkg.sv``
     - Record DMA: source FIFOs, rings, drops, error stop and soft reset
   * - ``dv/toptrack/chp_track_scoreboard.svh``
     - Checker of dumps, packets, rate writes, latches and tracking records
   * - ``dv/toptrack/chp_dma_scoreboard.svh``
     - Checker of the write master against the DMA model
   * - ``dv/toptrack/chp_track_tests.sv``
     - The tracking and DMA tests, listed in ``dv/toptrack/tests.txt`` and ``dv/toptrack/regress.txt``

Integration and discriminator model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model takes every dump accepted on ``dumps`` and selects its configuration by the dump's
generation. It applies the NH wipe-off, the interval grid, the symbol decisions, the joint
normalization, the CORDIC iterations, the discriminators, the lock detectors and the C/N0
estimator exactly as the tracking document states them, in integer arithmetic, and predicts every
packet and every correlator-dump and pair record. The CORDIC of the model stays within the error
bounds that the tracking document gives. This was checked once on 20,000 random vectors against
real arithmetic, and the check is not part of the suite.

The model makes these readings where the tracking document leaves a choice open:

- ``fll_error`` is 0 when ``disc_valid.fll`` is clear,
- the dump that starts a task, or the first dump after a restart, can itself start an interval when
  it lies on the grid,
- C/N0 blocks contain only the dumps that the unit takes, not the ones it drops while it waits for
  the grid.

Loop engine model
~~~~~~~~~~~~~~~~~

Each operation of a program is computed in binary64 and rounded once to binary32, with subnormal
operands read as zero and results below 2^-126 flushed to a signed zero before rounding. The
arithmetic was checked once against NumPy's binary32 on 20,000 random additions and multiplications
spread over the whole exponent range, and that check is not part of the suite. It runs the seed program on every switch
that starts a task and the packet program of the packet's slot on every packet accepted on
``packets``, and predicts each rate write and loop record bit for bit. A job whose task has since
been replaced can be dropped by the engine before it runs, so its write and record are accepted but
not required.

NCO model
~~~~~~~~~

The NCO model advances each channel over whole code periods from its start words and the rate
writes that the correlator accepts, and predicts the ``sample_time``, ``epoch``, generation and
``last`` flag of every dump and the state latched at every measurement epoch. It counts the rate
writes that the correlator must drop as stale (another task, or an idle channel), and the tests
compare that count with ``CorrChannelCounters``.

DMA model
~~~~~~~~~

The DMA model follows every record offered on the four record ports and the ``dropped`` flag one
cycle later. Each burst on the write master is checked for its ring, slot, length, 4 KB page and
attributes, and each record in it must be the next record its source delivered, in order. Records
that were skipped are counted as discarded by the ring, and the counts must equal
``DMA_SOURCE_DROPS`` and ``RING_DROPS``. The write index advances only on an OKAY response, an error
response stops the ring at the failed burst, and the ring service compares every slot below the
write index with the record the model placed there. A burst that leaves up to three cycles after
the error response of its ring is accepted, because its record may have been chosen before the
response arrived. A record of a channel that was aborted after the record arrived, or that
arrives while its channel aborts, may be written or discarded, because the moment the DMA sees the
abort is not visible to the testbench. Each such record that is not written must be counted in
``DMA_ABORT_DROPS`` rather than in a ring's drops.

A test that starts a snapshot export tells the model the export's address and word count before it
writes ``SnapCommand``. A burst at the export's next address is then taken as an export burst, and
record bursts may come between export bursts. Each export burst must continue the address range
where the last one ended and hold 16 beats, or fewer where the export or the 4 KB page ends first.
Its response does not touch any ring. An error response ends the export, and an export burst that
leaves more than three cycles after it is an error. ``DMA_STATUS`` bit 10 is expected set after an
export that ended on an error response. The model does not check that an export burst starts only
while no source FIFO holds a record, because the FIFO contents are not visible at the ports.

Tracking and DMA tests
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``track_closed_loop``
     - small
     - One channel started 25 Hz and 0.2 chip off, 20 ms of 1 ms FLL pull-in, then 24 ms of a 2 ms
       pilot PLL with carrier-aided DLL. Every packet, rate write, dump time, record and ring slot against the
       models, the final loop frequency within 10 Hz of the signal, and no missed update
   * - ``track_epochs``
     - small
     - Two channels with measurement epochs at 1, 10 and 100 Hz, the number of epochs in each window
       and every latched state against the NCO model and the correlator model
   * - ``track_load48``
     - single
     - All 48 channels in 1 ms FLL pull-in with every dump on one sample. Every write-back within
       4,092 cycles (50 us) of its dump, none missed, and the worst latency printed
   * - ``track_retask_stale``
     - single
     - Channel 9 retasked from -1,100 Hz to +2,300 Hz under the 48-channel load. The old task's last
       write is dropped and counted as stale, and the new task's dumps and writes follow the seed
   * - ``dma_backpressure``
     - single
     - Dump records of 48 channels on one sample with the memory ready 15 % of the time
   * - ``dma_ring_full``
     - single
     - Rings of 16 slots that the host never reads, so every ring fills and discards
   * - ``dma_error_midburst``
     - single
     - Two error responses in mid-traffic, the ring stopped at the failed burst, other rings running
   * - ``dma_reset``
     - single
     - DMA soft reset and hardware reset in mid-traffic, an access at once after each, then traffic
       again
   * - ``track_dual_closed_loop``
     - dual
     - ``track_closed_loop`` in the dual build

Measured results
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Run
   * - Worst write-back latency, 48 channels in 1 ms pull-in, dumps on one sample
     - 4,092 cycles (50 us)
     - 2,892 cycles (35.3 us) over 288 write-backs
     - ``make test`` (``track_load48``, seed 1103)

Tracking and DMA checks still missing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The Kalman filter program (loop type 3), which the loop document leaves unsupported.
- ``LoopStale``, ``LoopJobs``, ``IduDiscarded`` and the interrupt output are not compared with the
  model.
- Pair records and a paired master and slave are modeled but not exercised by these tests.
- DMA soft reset: records queued in the DMA when the reset begins may or may not be written, so after
  a soft reset the test waits until the DMA is idle and clears the drop counters before it counts
  again.
- Lock-change and loop-fault events to the sequencer.
- The 1 Hz and 10 Hz epoch intervals are not observed, because a second of signal is too long for the
  suite (the top level simulates about 0.6 ms of signal per second). The test checks the first epoch
  at each rate and that no second one follows within 6 ms and 12 ms. The 100 Hz interval is observed.
- The tracking tests run 7 to 44 ms of signal, so loop convergence is shown only for the FLL and a
  short PLL stretch. Jitter against the thermal-noise formula is measured on the loop engine's own
  testbench.

Live retuning, heading, aborts and the front end
------------------------------------------------

These tests are listed in the ``tests.txt`` and ``regress.txt`` files of ``dv/retune``, ``dv/heading``,
``dv/frontend`` and ``dv/blanking`` and run in the harnesses with two slices
(``tb_top_small`` and ``tb_top_dual_small``, eight channels). Every one of them also runs the correlator, tracking and DMA
models of the sections above, so each dump, packet, rate write and record is checked as well.

Repeated runs
~~~~~~~~~~~~~

The requirements ask that the dumps of untouched channels be bit-identical to a run without the
change. A retuning test therefore runs its scenario twice in one simulation. Before each run the
environment stops the samples, resets the block for 20 cycles and restarts the front-end model at
model sample 0 on the same four-cycle grid (``chp_env::fresh_start``). The front-end model then
draws its noise from a hash of a seed, the sample number, the antenna and the component
(``noise_seed``), not from the simulator's random generator, so the host's random timing cannot
change the samples. Both runs see the same samples on the same design sample indices, and the test
checks that the alignment offset is equal. Memory backpressure (50 % ready) and the host's random
timing still differ between the runs, which is intended, because neither may change a dump.

The first run keeps every dump that ends at or before the common end sample. The second applies the
change and is compared with it:

- every untouched channel has the same number of dumps, each equal in every field,
- the touched channel's dumps equal the first run's up to the last dump of the old generation,
  which ends at the first code epoch after the arm (and carries ``last`` on a retask),
- every later dump carries the new generation (and the new task on a retask), and at least one of
  them differs from the first run,
- the touched channel's dump and loop records never return to the old generation once a record of
  the new one has been offered, per source.

That a dump does not mix two generations is checked sample for sample by the correlator model,
which computes each dump under the configuration of its generation and compares all fourteen sums.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Change and extra checks
   * - ``retune_prn``
     - small
     - One of six channels in 1 ms FLL pull-in is retasked to another satellite's PRN at one of its
       code epochs
   * - ``retune_bandwidth``
     - small
     - Loop-group commit from 40 Hz to 8 Hz. The first dump of the new generation equals the first
       run's in every sum, because its rates still come from jobs of the old generation
   * - ``retune_spacing``
     - small
     - Correlator-group commit from 8/16 to 3/16 chip. The first dump of the new generation keeps its
       prompt sums and changes its early sums
   * - ``retune_epoch_rate``
     - small
     - ``TbEpochPeriod`` from 10 to 11 ms between two epochs. Every channel is untouched. The first two
       epochs and their latches are equal, and the third epoch follows the second by 11 ms instead of 10
   * - ``retune_antenna``
     - dual, two slices
     - Correlator-group commit that moves an unpaired channel to antenna 1
   * - ``retune_nh20_commit``
     - small
     - Integration-group commits aimed at the NH20 boundary of six channels, from four cycles before
       to one cycle after the cycle in which the channel processes the boundary's last sample. The
       landing of each arm is measured from the tick cycles and judged by the commit timing rule of
       the configuration document. At least one arm must land two cycles before that cycle, the last
       that still catches the boundary, and one in the cycle before it, the first that misses
   * - ``retune_loop_switch``
     - small
     - Loop-group commit from the FLL to the Kalman filter (loop type 3) 3 ms after the first
       measurement epoch of the running channels, and back to the FLL 10 ms later, with epochs every
       10 ms. The first dump
       under the Kalman generation equals the first run's in every sum. The carrier phase check is
       described below
   * - ``retune_kalman_length``
     - small
     - One channel without a second run. FLL pull-in, the Kalman filter at 1 ms, then an
       integration-group commit to 20 ms pilot intervals whose switch lands 10 ms before the
       integration unit's next 20 ms interval (epochs counted from 90), and after two 20 ms loop
       records a commit back to 1 ms, whose switch cuts a 20 ms interval in half. The last 1 ms
       record before the first change and the last 20 ms record before the second must hold all
       three lock flags, and so must every 20 ms record and every 1 ms record after the return (at
       least ten). Every Kalman job, rate write and loop record is predicted by the loop engine's
       program model. ``+epoch=100`` puts both switches on the integration unit's grid
   * - ``retune_pll_length``
     - small
     - ``retune_kalman_length`` on a 40 Hz PLL2 with FLL assist at 1 ms and a 10 Hz PLL3 designed
       for 20 ms, after an FLL run at first order. The 20 ms commit comes 20 ms later than on the
       Kalman filter so that the PLL settles. Every job, rate write and loop record is checked against
       the tracking model (``make regress``)
   * - ``commit_generation_wrap``
     - small
     - 260 commits to a channel on a short code, the correlator and loop groups in turn, each landing
       at a random point of the code period, with dump and loop records and a second channel on the
       same code untouched. The generation must wrap, every dump must follow the last by one epoch
       with its generation kept or one more, and every dump, packet, rate write and record is checked
       against the models (``make regress``)
   * - ``retune_acquisition``
     - small
     - Code command for PRN 3 while a capture of one block (20,460 samples) fills the snapshot, a
       search of two bins and one block, then the code command for PRN 7. Every channel is
       untouched. The search must finish without a refusal and find its peak in bin 0, which holds
       the satellite's Doppler

Each retuning test simulates two runs of about 12 ms of signal (23 ms for ``retune_epoch_rate``),
and ``retune_spacing`` took 74 s on an idle machine (``make test``). ``retune_loop_switch`` simulates
50 ms in all and needed 502 s of CPU time, which took 1,326 s on a loaded machine, above the runner's
limit of 1,200 s (the test binary run with the arguments of ``dv/retune/tests.txt``).

The landing delay of a commit is measured first on two spare channels with the host's valid delay
set to zero. In ``retune_nh20_commit`` the commit model (``ref_commit_checker`` with
``check_arm_timing`` set) also requires every arm of an unpaired channel exactly two cycles after
the cycle in which the last configuration access of its copy was accepted.

The rule itself is in ``ref_config_pkg`` (``arm_catches``). An arm sent in cycle t acts from
processing cycle t + 2 on, and the correlator model in ``ref_sample_pkg`` applies it by the same
constant. Applied from t + 1 instead, the model makes ``retune_nh20_commit`` fail, because the
model then expects its commit one NH20 boundary early. ``top_commit_running`` passes under both rules.

Loop switches
~~~~~~~~~~~~~

The requirements allow the touched channel's carrier phase to move by at most one NCO LSB across a
loop switch. The carrier phase is visible at the ports only in the measurement latch, so
``retune_loop_switch`` latches every channel at the epochs before the first switch, between the two
switches and after the second. For each latch of the touched channel the test compares the latched
64-bit carrier phase (cycles and fraction) with the NCO model, which integrates the design's own
rate writes from the start phase at the dump boundaries where they apply. The difference must not
exceed one LSB, and the latches must fall under all three generations. The scoreboard compares
every latch exactly as well.

The tracking model has no Kalman program. From the first Kalman generation on, the touched channel's
loop jobs, rate writes and loop records are therefore not compared with a model in this test, and
its rate writes only feed the NCO model. Its dumps and packets are still checked. The loop engine
document names ``loop_function`` on the engine's own testbench as the test that checks the Kalman and
switch programs job by job.

Reprogramming acquisition
~~~~~~~~~~~~~~~~~~~~~~~~~

``retune_acquisition`` runs the acquisition engine with its records switched off, because the
harness publishes no acquisition record to the DMA model, and an unexpected record in a ring would
fail the ring check. The test therefore does not cover the acquisition records sharing the DMA with
the tracking records.

Chip rollover on the epoch sample
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_latch_rollover`` starts the even channels at a millisecond sample plus 2 with a code fraction
of one half and a code rate of exactly half a chip per sample, so their code epoch, and with it a
chip rollover, falls on the epoch sample itself. The test counts the latches of active channels with
chip index 0 and fraction 0 and requires one for every even channel at every epoch, so the exact case
is known to be hit.

Heading
~~~~~~~

``heading_pairs`` runs in the dual build with two slices. Pair 0/1 is started together on one
satellite, channels 2 and 3 run alone and are then paired by a commit of channel 2 (which aborts
channel 3 first), and pair 0/1 is then retasked to the other satellite, while channels 4 and 6 run
untouched. Each satellite has its own carrier phase offset on antenna 1. The tracking model computes
each pair record from the thetas of the design's own master and slave dumps as the tracking document
states it, and the scoreboard compares every pair record bit for bit, in order with the dump
records. The test also compares the reported difference with the signal's true offset. Records more
than 3 ms after a change must lie within 0.06 cycle of it, and at least 20 must be checked.
``heading_pair_move`` continues the same scenario and then moves pair 2/3 to the other antenna
with a commit of the master, after which the difference must change sign.

The scoreboard leaves slave dumps to the correlator model, because they follow the master's NCO.
Pairing channels 2 and 3 aborts slave 3 while it runs task 0, and its later dumps carry master 2's
task number, which is also 0. The tracking model follows the tracking document's abort rule and
keeps them, because the rule drops only late dumps with ``slave`` clear.

Figures of one run of each (``make regress``):

.. list-table::
   :header-rows: 1

   * - Test
     - Pair records
     - Checked against the signal
     - Worst error (limit 0.06 cycle)
   * - ``heading_pairs``
     - 29
     - 22
     - 0.0541 cycle
   * - ``heading_pair_move``
     - 39
     - 29
     - 0.0279 cycle

Aborts
~~~~~~

``abort_queued_records`` runs eight channels with dump and loop records, slows the memory to 4 %
ready so that records queue in the DMA, and aborts one channel a few cycles after its dump has left
the array. It then starts the channel again. Following the plan, no record of the aborted task may
reach host memory after the channel status shows the abort ended (``ChannelAbortBit`` clear), and
the new task must write records. The DMA discards the aborted channel's queued records, while the correlator and tracking
documents still let a dump in the collector's output register and a queued packet through (the loop
engine drops that packet as stale), so the test checks the plan's rule at host memory only. The DMA
counters, including ``DMA_ABORT_DROPS``, are compared with the DMA model. ``top_abort_queued``
covers the dump waiting in the correlator's dump register, and ``top_abort_dump_waiting`` the dump
offered on ``dumps`` while the integration unit takes the other dumps of the same sample. In the last
run at its listed seed, all four of its aborts met their own dump offered, which the integration
unit took after the abort. Each abort ended within 58 cycles, no record of an aborted task was
written after its abort, and ``abort_with_dump_waiting`` was hit four times. ``top_abort_dump_waiting_errors``
runs the same case with error responses. The DMA model allows a burst of a stopped ring 3 cycles
from the ring's error response to the cycle its address is first presented, because the DMA document
lets a burst chosen before the response be presented and accepted later.

``abort_done`` on the commit interface is the correlator's report that it stopped the channel. The
other units take the abort later, at cycles the ports do not show, so a dump in the collector's output
register, a packet already in the discriminator and the rate writes and records that follow from them
can still appear after it. The retuning scoreboard (``retune_scoreboard``) therefore keeps the
aborted task's items optional until the channel starts again. It checks those that the model still
holds and counts the others without checking them.

``abort_copy_restart`` runs the same eight channels and aborts one of them twice, each time starting
it again on a new page and checking the new task with the models. The first abort command is
accepted while a commit of all three groups is being copied, so at least one configuration write of
that copy must follow it, and the commit must not be armed. The second waits for the arm of a
correlator-group commit and cancels the armed switch. After each abort the test checks the rules of
the configuration document:

- the abort reports the next generation and task number, and the channel status shows them,
- a ``CfgCopy`` into the slot of the new generation (the restore) appears on the configuration bus
  before the status shows the abort ended, and the commit model requires it exactly once,
- the restarted task's dumps carry the task number of the abort, because a start of an idle channel
  keeps it,
- no record of the aborted task reaches host memory after the abort ended.

The restored slot differs from the other one only in the words that the start does not rewrite, the
sequencer words 56 to 63. A host-only test never changes them, so the test checks the restore on the
configuration bus and not through the dumps.

The tracking scoreboard keeps every loop job it predicted until the job's rate write and loop record
arrive, and a job whose write never came stays in its queue. At every abort and start of a channel
it marks the channel's queued jobs as ones that may never be seen, because the task number comes
back after 256 aborts and the owner check alone would then count an aborted job as owed by the new
task. ``top_abort_job_wrap`` aborts a channel in the cycle after the loop engine takes one of its
packets, so that the job ends without a write, aborts it 255 times more and starts it again under
the same task number with ``PageEpochInit`` 500. Every rate write and loop record of the new task
must then match the model. The test fails if the first abort dropped no job. An abort of a paired
slave alone excuses none of the slave's dump records, because they carry the master's task number,
and only a pair record completed by a slave dump before the abort ended may be missing, with its
sequence number still taken.

Front-end conditioning
~~~~~~~~~~~~~~~~~~~~~~

The reference model in ``dv/model/ref_fe_pkg.sv`` follows the front-end document. The front-end
model keeps every code and gain code it drove (``history``), and tick n of the design carries model
sample n plus the alignment offset. From those codes the model predicts every ticked sample after
DC removal, every decimated sample of the 1-3-3-1 filter, and the gain integrator at every
1,024-tick block, and it checks that each sample was quantized under the gain code the integrator
gives from four ticks after the step on. The gain loop counts the corrected codes. Register writes
are made with the samples stopped, so the model knows the tick from which each applies. The
harness publishes ``samples.decimated_valid`` with ``decimated_i`` and ``decimated_q`` from the core.

``fe_conditioning`` (small) and ``fe_conditioning_dual`` (dual, two slices) start from the reset
settings, then add a DC offset of 1.6 to 2.1 codes on I and -2.2 codes on Q, set the DC shift to 4
and the loop shift to 0, load gain code 1 and let the loop climb while a channel tracks a satellite,
whose dumps the correlator model checks. They then freeze the loop and load code 6. About 150,000
ticks, 75,000 decimated samples and 149 gain blocks are checked, and the loop must have used at least
three gain codes.

``fe_blanking_dual`` (dual, two slices) checks blanking on each antenna of the dual build. It sets the
gain target to 30, the loop shift to 0, the threshold to 7, random hold-offs (0 to 16 before, 8 to 96
after) and a random window of 1,500 to 4,000 ticks. Each antenna gets pulse pairs of its own (4,000
and 9,000 pairs a second), and every ticked sample, decimated sample and gain code of both antennas
is checked by the model, which blanks each antenna on its own hits. ``FeBlankDuty`` of both antennas
is compared with the model in eight windows in a row, and ``FeHistogram`` after them. The pulses of
antenna 0 are then switched off, and over two windows antenna 0 must blank less than a quarter as
many ticks as antenna 1. Two window lengths are then written in mid-window, one below the position
reached, which ends the running window at the next tick, and one above it, which extends the
window. The duty is read before and after each new window ends.

Pulse blanking
~~~~~~~~~~~~~~

``fe_conditioning_dme`` (``dv/blanking``, two slices) runs the conditioner with blanking on while a
channel tracks in closed loop. The test restarts the samples from model sample 0 after a reset, so the
front-end model (``ref_fe_pkg``) sees every tick, and with the samples stopped it sets the gain target
to 60, the loop shift to 0, the threshold to 7, random hold-offs (0 to 16 before, 8 to 64 after) and a
random duty window of 2,000 to 8,000 ticks. A satellite at 50 dB-Hz carries DME-like pulse pairs
(peak 30 times the noise before the gain, random offset of up to 900 kHz) at 1,000 pairs a second.
Channel 0 pulls in with the FLL for 20 ms and then runs the 2 ms pilot PLL with DLL, with every dump,
packet and rate write checked by the tracking scoreboard and every ticked and decimated sample and
gain code by the front-end model.

At 26 ms a burst of 12,000 pairs a second starts and lasts 4 ms. Half a millisecond into it the host
captures 20,460 samples of antenna 0. The front-end model records each decimated sample as the
snapshot stores it (zero when either ticked sample was blanked), and the checks are these:

.. list-table::
   :header-rows: 1

   * - Check
     - Expected
   * - ``SnapBlanked``
     - The model's count of blanked samples from ``SnapTimeLo`` on, and at least one
   * - Exported capture
     - Every byte equal to the model's decimated sample, blanked ones zero, unused bytes zero
   * - Loop frequency 10 ms after the burst
     - Within 10 Hz of the satellite's Doppler
   * - Lock flags of the packets from the burst to the end
     - Every flag set in the last packet before the burst still set, and code and frequency lock among
       them
   * - ``FeBlankDuty``
     - The model's count of the last complete window
   * - ``FeHistogram``
     - The model's bins after the burst, unchanged over one window with ``HistogramFreeze`` set, zero
       after ``FeHistogramClear`` while frozen, and the model's bins again one window after release

In the last run at its listed seed (``make regress``), 850,502 ticks (40,135 blanked) and 425,251
decimated samples were checked, the capture held 1,289 blanked samples of 20,460, every exported
byte matched, all 13 packets from the burst on kept code and frequency lock, and the loop was
1.41 Hz from the satellite's Doppler 10 ms after the burst. The run took 127 s of processor time.

The phase lock flag is not part of the check, because it did not set in any packet of the 20 ms PLL
stage in three runs (``PhaseLockShift`` 3 twice and 1 once), before the burst or after it, while the
design's packets matched the tracking model. The duty and histogram are read with the samples
stopped. The capture is exported after the tracking and DMA checks with the DMA scoreboard on, so
the export bursts are checked by the DMA model (see `DMA model`_). Records and export bursts meet on
the master in ``top_export_records``.

Reference Viterbi decoder
~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/ref_viterbi_pkg.sv`` is the only Viterbi model. It decodes step by step as the FEC
document states it (branch costs, tie rules, traceback from the best state) with plain integer
metrics, pairs symbols by ``nh20_start`` with an inserted erasure on a slip, and builds the
bit-stream records. ``fec_bits`` and ``model_viterbi`` both use it. ``model_viterbi`` checks it
alone on 3,000 random bits encoded with the L5 polynomials and fed through the pairing:

.. list-table::
   :header-rows: 1

   * - Case
     - Expected
   * - Noiseless, depth 32
     - No bit wrong, 2,968 bits decoded, no slip
   * - Noiseless, 10 % erased symbols, depth 64
     - No bit wrong, 2,936 bits decoded
   * - Noiseless, every 201st symbol dropped, depth 32
     - No bit wrong, 29 slips, one per dropped symbol
   * - Eb/N0 of 4 dB, depth 32
     - At most five bits wrong

Not checked yet
---------------

- The front-end conditioner's tick timing in cycles. The samples, the decimated stream and the gain
  codes are predicted (see `Front-end conditioning`_), but ticks are only checked to come in order
  without a gap.
- Saturation of a histogram bin at 2^32 - 1. A bin gains at most two counts a tick, so it needs
  2^31 ticks (105 s of signal) to saturate, far beyond the length of a top-level test, and the bins
  cannot be written. Only the model's saturating read (``histogram_bin``) is in place.
- Pulse blanking in the dual build while channels track. ``fe_blanking_dual`` runs no channel, and
  ``top_corr_dme`` runs with blanking off.
- Whether a commit to an idle channel omits ``CfgCopy``: the commit checker accepts it with or
  without the copy, as long as every access goes to one slot.
- Sequencer commits: the sequencer is not part of this release.
- Time-mark event records and PPS at the top level, and the missed-update field of
  ``CorrChannelCounters``.
- The cycle of the integration unit's ``EventNh20Found`` event and of the sequencer's NH20-found
  record. The tracking document gives the event only as about 33 cycles after its dump was taken,
  and the sequencer document stamps the record with the sample index of the transition cycle, which
  follows the event after a wait it bounds only as a few tens of cycles. No exact cycle is specified,
  so no test checks one.
- The reduction of an ``NhPhase`` of 20 to 31 to ``p - 20``. The host cannot write word 57 (the
  write answers SLVERR, see ``top_nh_phase_host``), and the sequencer writes only the phase of an
  NH20 search event, which is 0 to 19, so no port reaches the rule.

Test plan for units not yet built
---------------------------------

The cases below bind the tests of units that are not in this release. They are part of the plan, not
of ``make test``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Case
     - Expected
   * - Acquisition engine
     - A 10-block search that starts 4 ms into an NH20 period with equal data symbols, so the relative
       I5/Q5 sign over the blocks is 1001100101
     - The peak at the model's lag and bin, and a peak-to-floor ratio within 1.0 dB of the float64
       NumPy search that also chooses the sign per block and lag (see :doc:`acquisition`)
   * - Acquisition engine
     - One strong and one weak satellite, 16 blocks
     - Both peaks found, saturation status as the model predicts
   * - Acquisition engine
     - 16 blocks at a 6,138-sample stride
     - The peak at the model's lag
   * - Acquisition engine
     - Full search of one PRN, ±10 kHz in 41 bins, 10 blocks, both hypotheses
     - Engine cycles reported against 493 ms and 600 ms
   * - Snapshot memory
     - Acquisition soft reset in mid-search and an error response in mid-export
     - A following capture is accepted
   * - Sequencer and handoff
     - Cold start with the true Doppler 240 Hz off the bin centre
     - Pull-in succeeds and the handoff error is within its budget
   * - Symbol and FEC unit
     - Spacing change in the middle of a 20 ms data interval
     - Next interval boundaries on the symbol grid and one erasure per lost symbol, against the model

Acquisition and navigation bits at the top level
------------------------------------------------

These tests run the full-size acquisition engine inside the single build with two slices
(``tb_top_small``), so every search pass takes 32,768 cycles. They are listed in ``dv/acqtop/tests.txt``
and ``dv/fectop/tests.txt``. The pulse blanking tests run in the same testbench. The float64
search is ``scripts/acq_search.py``, which the test runs through ``$system`` on files it writes under ``build/acqtop/``. The script and the test fail on a
missing file, a line they cannot parse, a missing result or a non-zero exit.

Cold acquisition
~~~~~~~~~~~~~~~~

``acq_cold`` places three satellites at 47 to 51 dB-Hz in the front-end model. Two of them are two
500 Hz bins apart (each up to 120 Hz off its bin centre) and are tracked open loop on two channels,
and the third lies eight bins away. Every satellite's code phase is set so that the centre of the
decimation filter of every decimated sample falls in the middle of a chip, which gives each satellite
one clear code phase. The test then:

1. starts a capture of (B − 1)·S + 2L samples with B = 2 and S = L (3 ms of signal) and runs the code
   command of the first PRN while the capture fills,
2. searches three bins that hold both tracked satellites, with the refine job and records enabled,
3. exports the capture through the DMA with the memory model's random ready and latency,
4. runs the float64 search on the exported bytes and compares,
5. computes the code spectrum of the second PRN and searches the same snapshot again.

.. list-table::
   :header-rows: 1

   * - Check
     - Expected
   * - Correlator dumps of the tracked channels while capture, code command, searches and export run
     - Every dump equal to the correlator model, which is computed from the published ticks alone and
       so gives the dumps of a run without the capture; at least four dumps fall in the capture
   * - Exported bytes
     - Every byte equal to the 1-3-3-1 decimation of the published ticks from ``SnapTime`` on, zero
       padding in the last word
   * - Peak 0 code phase and bin
     - Equal to the float64 search and to the satellite's own code phase and bin
   * - Peak-to-floor ratio, power of peak 0 over floor sum / (K·L)
     - Within 1.0 dB of the float64 search (requirements use case 4)
   * - Refine sums at peak 0's code phase, over the floor
     - Each within 1.0 dB of the float64 sums at F ± step/2, and the same one of the two larger
   * - ``AcqFloorMean``, ``AcqRatio``, ``AcqPeakFreq``, ``AcqTime``, ``AcqResultFlags``
     - Derived from the other results as the acquisition document states, no overflow or saturation
   * - Acquisition records in ring 3
     - Two records per job, each word equal to the result registers

The float64 search rotates each block by the exact phase 2·F·n / 2^32 cycles, correlates with
cI + j·cQ and cI − j·cQ through 32,768-point transforms, takes the larger power per block and lag,
and adds it at code phase (l + b·S) mod L, as the acquisition document states.

Capture for a narrow search
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``acq_blank_capture`` covers a pulse burst during a capture of the acquisition engine and a refused
snapshot request. It restarts the front-end model from sample 0, so that the front-end model of the
front-end document predicts every tick and decimated sample, and blanks at threshold 7 with a gain
target of 60. One satellite at 49 to 51 dB-Hz is searched by a host job named to a channel, whose
result hands the channel off under automatic handoff. The pull-in timeout of 4 ms then sends the
channel to loss and to a narrow search of three bins. Just before that, the host starts a capture of
81,840 samples, so the engine's request for a fresh capture is refused and waits. A host search job
during the host capture, and a host capture command during the engine's capture, are refused too. A
burst of pulse pairs (12,000 a second) starts when the host capture ends and lasts until the engine's
capture of the same length ends.

.. list-table::
   :header-rows: 1

   * - Check
     - Expected
   * - ``AcqStatus`` during the host capture
     - The sequencer request runs, the engine does not own the snapshot
   * - ``AcqError`` after the host search job
     - Snapshot busy alone
   * - ``SnapError`` after the host capture, and after the capture command during the engine's
     - Clear, then ``SnapErrorBusy`` alone
   * - ``SnapLength`` and ``SnapBlanked`` of the engine's capture
     - The window's length, and the blanked count of the front-end model, which must not be zero
   * - Exported bytes of the engine's capture
     - Every byte equal to the front-end model's decimated sample, blanked ones as zero
   * - Result registers and records of the narrow search
     - As for ``acq_cold``, with the bins centred on the carrier word of the channel's handoff start,
       the refine job, and the named flag and channel in the flags and record headers
   * - Peak 0 and the peak-to-floor ratio
     - The float64 search's code phase and bin, and within 1.0 dB. The code phase must also be one of
       the two lags around the satellite's true code phase, because at a Doppler of up to 3 kHz the
       code Doppler moves the chips by more than half a chip off the sample centres before the capture

In the last run at its listed seed, ``acq_blank_capture`` passed. The engine's capture held 13,563
blanked samples, equal to the front-end model, and every exported byte was equal. The narrow search
found code phase 3,614 in bin 1, as the float64 search gives, with the satellite's true code phase
between 3,614 and 3,615, and a peak-to-floor ratio of 13.78 dB in both searches. It hit
``blanking_during_capture`` 13,563 times and ``snapshot_refused_seen`` 105,678 times, because the
engine asks again after each refusal while it waits.

Design review rows
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Row
     - Test
     - What it covers
   * - DR-08
     - ``acq_cold``
     - Sum saturation and overflow flags stay clear at the chosen shifts, floor sum checked against the
       floor mean. The strong and weak satellite case at 16 blocks is not run at the top level.
   * - DR-09
     - ``acq_cold``
     - ``AcqCycles`` reported in the record, the code command run during the capture. The full-size
       cycle count is measured by ``acq_full_size`` on the engine's own testbench, not at the top.
   * - DR-10
     - none at the top level
     - ``acq_cold`` uses S = L with two blocks. The 6,138-sample stride runs on the engine's testbench
       (``acq_stride``).
   * - DR-12
     - none at the top level
     - Soft reset in mid-search and an error in mid-export run on the engine's testbench
       (``acq_soft_reset``, ``acq_export_error``).
   * - Per-block sign
     - ``acq_cold``
     - The front-end model's NH10, NH20 and data symbols set the relative sign of each block, and the
       engine matches the float64 search that chooses the sign per block and lag. Whether the sign
       differs between the two blocks depends on the seed and is not checked.

Navigation bits
~~~~~~~~~~~~~~~

``fec_bits`` runs four channels of the two-slice build on four satellites, each with its own random
message encoded with the L5 polynomials (``ref_viterbi_pkg::encode``, from the zero state, G1 symbol
first) and loaded into the front-end model, so the G1 symbol of every bit starts on an NH20 boundary.
The satellites are spread from 30 to 40 dB-Hz, so the weakest symbols are noisy. Each channel tracks
open loop from a code epoch two epochs before a symbol edge, with its epoch count set to the
satellite's so that the IDU's NH phase matches. Two channels start before a G1 symbol and two before a
G2 symbol, and the FEC unit must close the first pair of the latter with an inserted erasure (a slip).
After 30 ms a spacing commit on the first channel lands in the fourth dump of a symbol, which the IDU
must send as an erasure. The testbench monitors the core's ``symbols`` stream and
``bit_stream_records``, feeds every observed soft symbol to its channel's reference decoder, and
compares every record in order.

.. list-table::
   :header-rows: 1

   * - Check
     - Expected
   * - Record header
     - Type 0x05, channel, sequence number, bit count, generation, task number and time of the G1
       symbol of the completing step, as the reference predicts
   * - ``payload[0]``
     - The reference decoder's bits on the same soft symbols (requirements use case 5)
   * - ``payload[1]``, ``payload[5:2]``
     - G1, G2 and D of the step, zero
   * - Records
     - At least one per channel, none predicted and missing, none unpredicted
   * - Erasures
     - A slip on each channel that started on a G2 symbol, an erased symbol after the commit
   * - ``FecRecordDrops``, ``FecSlips``, ``FecSymbols``, ``FecBits``
     - Zero, and the sums of the reference's slips, the observed symbols and the reference's decoded
       bits
   * - Correlator dumps of every channel
     - Equal to the correlator model

The run is held to 26 ms of signal plus 20 ms for each step of traceback depth (46 ms at depth 1),
because each millisecond costs several seconds of simulation. The depth is 1 or 2 and a record holds
one bit, so every channel completes depth + 1 steps and sends at least one record. ``+duration_ms``,
``+channels`` and ``+symbol_shift`` change the run. Deeper traceback, heavy noise and loadable
polynomials are left to the FEC unit's own testbench.

In one run at its listed seed (depth 1), the four channels sent 16 symbols, of which one was erased by
the commit, the two channels that started on a G2 symbol slipped once each, and all four records
matched the reference. The run took 441 s of processor time. The earlier single-channel form with 190 ms
of signal was not run again, but 20 ms of it took 160 s on the same machine.

Sequencer cascade tests
-----------------------

The tests in ``dv/cascade`` run the channel sequencer at the top level from an acquisition result
to tracking and back through a loss. The testbench forces each acquisition result onto the core's
``acq_results`` stream, and everything after it runs in the design: the sequencer sends the handoff
request, the loop engine's handoff program answers it, and the sequencer starts the channel.

A result is built from the front-end model's truth, as a search of the satellite would report it.
Its lag is the satellite's code chip at the snapshot sample rounded to a whole chip, its carrier
word is a bin centre placed a chosen distance from the true Doppler (240 Hz in ``cascade_track``,
as in the handoff case of the design review), and its five powers are the noise-free values of a
triangular code correlation and of a 1 ms coherent block at the neighbouring lags and half bins.

Every handoff answer is compared bit for bit with a reference of the handoff program written from
the loop document. An answer to a search result must also meet the handoff error budget of the
loop document at its own start sample (code within 0.25 chip of the satellite's, Doppler within
25 Hz). Answers to reacquisitions from the anchor are printed with their errors but have no budget
of their own.

The tracking scoreboard of ``dv/toptrack`` is attached to every cascade test. Its model follows the
stage word of each slot (coherent lengths, combining, the loop-type override, coarse mode while the
NH phase is unknown, and the restart rules of the tracking document), so dumps, packets, rate writes
and latched states are compared with the model in every stage. The testbench also checks these
outputs of the sequencer and the integration unit:

.. list-table::
   :header-rows: 1

   * - Item
     - Expected
   * - Sequencer commit
     - Stage word equal to the stage register of the channel's latest recorded stage (with
       ``StageHandoffStartBit`` in a start and ``NhKnownBit`` in tracking), word 57 equal to the
       recorded NH20 phase in tracking and 0 otherwise, the loop group in the mask, the integration
       group in a start and whenever the coherent lengths of the stage word differ from those of the
       channel's previous commit or either word leaves one to the host, the correlator group only in
       a start, and the start words equal to the handoff answer
   * - ``EventLockChange``
     - One for every packet whose lock flags differ from the channel's previous packet of the same
       task, with the packet's generation and flags
   * - ``EventNh20Found`` with a decided phase
     - The phase that puts every dump of the channel on the satellite's own NH20 chip
   * - Event records
     - Causes and stages in the order of the stage machine table, taken from the sequencer's record
       port as offered, because the DMA may drop records. Every record written to memory (ring 3 of
       the reset ring map) must equal the DMA model, which also receives the acquisition and
       bit-stream records

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``cascade_track``
     - two slices
     - Two channels (1 and 6) on the same PRN at 50 dB-Hz, each from its own search result to
       tracking step 1 (20 ms intervals on a 10 Hz PLL). Per channel the causes must be 2, 3, 5, 6 and
       9 with the stages 1, 2, 3, 4 and 4, the tracking steps 0 then 1, the same NH20 phase in both
       tracking records, and generations g, g, g + 1, g + 2 and g + 3. Every packet of generation
       g + 4 must be 20 ms long, at least three must arrive, every one from the second on must hold
       all three lock flags, and so must the last packet. Each channel must decide its NH20 phase
       once, and its first dump of tracking must end within two code periods of the decision.
   * - ``cascade_loss``
     - two slices
     - One channel tracks with step 0 final, a loss time of 2 ms and code lock alone required, with
       the C/N0 estimate unsmoothed. The satellite is switched off, and the loop engine's answer to
       the first reacquisition is hidden from the sequencer (its ``valid`` forced low), so the
       handoff stage times out. The satellite comes back with the second reacquisition. The causes must be 2, 3, 5, 6, 10, 13, 11, 13, 3, 5 and 6, which
       includes the handoff timeout. The anchor result must have the fields the sequencer document
       gives, and its sample must lie within half a chip of the satellite's code epoch.
   * - ``cascade_nh20_timeout``
     - two slices
     - Channel 3 gets an NH20 timeout of 3 ms, shorter than one NH20 period, and channel 5 a result
       for a PRN that the front end does not send, so its pull-in times out (40 ms). Each then makes
       a narrow search that gets no result in time. The causes must be 2, 3, 5, 11, 14 and 16 on
       channel 3 and 2, 3, 11, 14 and 16 on channel 5, each with one search request that carries
       five bins, the carrier word of the last handoff and the committed generator settings. The
       test waits up to 40 ms after both search timeouts for the acquisition engine to take each
       request, and then checks the causes again.
   * - ``cascade_nh20_timeout_short``
     - two slices
     - ``cascade_nh20_timeout`` with a pull-in timeout of 20 ms (``+pull_in_ms=20``). Channel 5 then
       asks for its narrow search while the engine still runs channel 3's, so its request waits at
       the port past its own search timeout and is taken after the channel has become manual. The
       checks are those of ``cascade_nh20_timeout``.
   * - ``cascade_load48``
     - full size
     - All 48 channels from results placed so that every handoff answer starts within two samples
       of one sample, in the sequencer's 1 ms FLL pull-in. Every rate write must follow its dump
       within 4,092 cycles (50 µs), and no update may be missed or overrun. Exactly 48 named-result
       and 48 handoff-done records must be offered, ``SeqTransitions`` must equal the records
       offered, ``SeqRecordDrops`` the records the DMA refused, and the records in memory plus the
       drops must equal ``SeqTransitions``.
   * - ``cascade_satellite_off``
     - two slices
     - One channel is handed off at 50 dB-Hz and its satellite is switched off as it enters the NH20
       search, which is given a timeout of 55 ms and three NH20 periods a search, so no search can
       decide before the timeout. ``CodeLockThreshold`` is 32 dB-Hz with ``Cn0Shift`` 1 and
       ``FrequencyLockShift`` 3. The last packet before the switch-off must hold frequency lock, and
       every packet from 35 ms after it to the end of the stage must hold no lock flag. The causes
       read back from ring 3 must be 2, 3, 5, 11, 14 and 16 with the stages 1, 2, 3, 5, 5 and 0, the
       NH20 timeout must come 54 to 56 ms after the stage was entered, the narrow search request
       within 2 ms of the loss and the search timeout (3 ms) 2 to 4 ms after it. ``SeqTransitions``
       must equal the records offered.

The settings below follow from the documents and from the limit of 0.2 s of signal.

- The pull-in stage runs 1 ms intervals with the NH phase unknown, which is the coarse mode of the
  tracking document. Its sign hypothesis flips the prompt at every data and NH10 transition, so the
  tests set the two-quadrant frequency discriminator (``FllDisc`` 1). With the four-quadrant one,
  each flip is half a cycle of ``fll_error`` and frequency lock is never reported.
- The tests set the lock thresholds of 4,096 (frequency) and 0.8 (phase) and a shift of 2 for both
  detectors, so that they lock within the short dwells of a test at 50 dB-Hz. The frequency lock
  detector starts at 16,384 and falls below 4,096 within about five 1 ms packets. On noise alone the
  doubled two-quadrant error averages 16,384, four times the threshold. The channel without a
  satellite in ``cascade_nh20_timeout`` keeps a shift of 3.
- ``Nh20Periods`` is 1. At 50 dB-Hz one period separates the true phase from the sidelobes.
- ``cascade_satellite_off`` raises ``CodeLockThreshold`` to 32 dB-Hz with ``Cn0Shift`` 1. The
  channel does not reach code lock at that threshold in coarse mode, so the lock that the test sees
  drop is the frequency lock, which the channel must hold in its last packet before the switch-off.
- Every stage of ``cascade_track`` names its own gain set. Set 1 holds the FLL of the pull-in and
  the NH20 search, designed at 1 ms for 40 Hz but run at first order (``F2`` = 0). Set 2 holds a
  second-order PLL of 25 Hz designed at 1 ms with an FLL assist of 0.02 Hz per Hz for tracking step 0,
  and set 3 the third-order PLL of 10 Hz designed in discrete time for 20 ms by the procedure of the
  loop document (``G1`` 21.0414, ``G2`` 1.69102 and ``G3`` 13.4778, realized 10.000 Hz) for step 1.
  The other tests name no set and run on the host's gains, the second-order FLL and the PLL of set 2.
- The third-order PLL takes over the frequency-rate integrator ``a``, which the PLL of step 0 leaves
  as the FLL left it. With the second-order FLL, ``a`` held about -39 Hz/s of noise at the start of
  step 1, and both channels lost phase lock on their third 20 ms packet. With the first-order FLL
  ``a`` stays zero. A second-order PLL of 10 Hz at 20 ms, which ignores ``a``, also passed.
- The phase lock detector is smoothed by 1/4. The 15 Hz PLL with an assist of 0.05 Hz per Hz used
  before for step 0 has a closed-loop pole near 10 rad/s, because at 1 ms the assist adds 50 Hz per
  cycle to the loop's proportional path. In a traced run its phase error fell only from 0.40 to
  0.14 cycle in 53 ms, and step 1 was not reached within the test's wait of 130 ms.
- A reacquisition retasks a running channel. Its start commit queues behind the tracking commit and
  the loss words of the lock loss and of the handoff timeout, each held for an NH20 boundary of the
  old task, so it can wait three periods of 20 ms, and a start sample that has passed is refused.
  Once its channel tracks, ``cascade_loss`` therefore raises the start lead from 3 ms to 55 ms and
  the pull-in timeout, which runs from the handoff answer, from 40 ms to 100 ms. In a run with a
  22 ms lead the start was refused, the old task kept running and the pull-in timed out again. The
  other tests start idle channels and use 3 ms.

The front-end model samples ideal chips without band limiting. At two samples per chip the samples
then do not change while the code moves by less than the distance to the next chip edge, so the
zero of the DLL discriminator moves with the sample phase by up to a quarter chip and ``dll_error``
can read 0.3 with the code aligned. In a traced run of ``cascade_track`` (``+trace_channel=1``),
``dll_error`` followed this prediction within 0.06 (standard deviation over 44 packets) and the code
error stayed within 0.13 chip, so the DLL tracks.

The stage timeout of the narrow search is also hit in ``seq_top_handoff``. A commit landing exactly
on an NH20 boundary is tested by ``retune_nh20_commit``, so no cascade test repeats it. Every cascade
test is limited to 0.2 s of signal by its watchdog. The snapshot of every result is at most a few
milliseconds old, so the handoff's propagation over half a second is left to ``loop_handoff``.

The last runs at the listed seeds gave the results below. Each test is limited to 0.2 s of signal.

.. list-table:: Sequencer cascade tests (``make regress``)
   :header-rows: 1

   * - Test
     - Signal
     - Result
   * - ``cascade_track``
     - 151 ms
     - Passed. Both channels entered step 1 with ``a`` at zero, and each of their three 20 ms packets
       held all three lock flags. 292 dumps and 166 packets and rate writes equal to the model, worst
       handoff error 0.126 chip and 0.68 Hz
   * - ``cascade_track_short``
     - 131 ms
     - Passed. Both channels entered step 1, and the second of their two 20 ms packets held all three
       lock flags. 252 dumps and 164 packets and rate writes equal to the model, worst handoff error
       0.126 chip and 0.68 Hz. It hit ``commit_on_nh20_boundary``, ``two_channels_one_code``,
       ``dump_backpressure`` and ``record_refused_by_dma``
   * - ``cascade_loss``
     - 165 ms
     - Passed. The causes were as listed above, the anchor lay 0.236 chip from the satellite's code
       epoch, and the reacquisition from it started 0.216 chip and 35.2 Hz off. 106 dumps, packets
       and rate writes equal to the model
   * - ``cascade_nh20_timeout``
     - 46 ms
     - Passed, with 82 dumps, packets and rate writes equal to the model
   * - ``cascade_nh20_timeout_short``
     - 38 ms
     - Passed, with 66 dumps, packets and rate writes equal to the model. Channel 5 offered its
       request at sample 450,128, its search timed out at sample 511,505, and the engine took the
       request at sample 740,938, when channel 3's search ended
   * - ``cascade_satellite_off``
     - 79 ms
     - Passed. None of the 19 packets from 35 ms after the switch-off held a lock flag. The NH20
       timeout came 54.53 ms after the stage was entered, the narrow search request 1.00 ms after the
       loss and the search timeout 3.00 ms after the request. 74 dumps, packets and rate writes equal
       to the model

``cascade_load48`` gave:

.. list-table:: ``cascade_load48`` (``make regress``)
   :header-rows: 1

   * - Item
     - Result
     - Limit
   * - Rate writes measured for latency
     - 344
     -
   * - Worst write-back latency
     - 2,896 cycles (35.4 µs)
     - 4,092 cycles (50 µs)
   * - Missed updates and overruns
     - 0
     - 0
   * - Packets and dumps against the model
     - 366 and 368, all equal
     -
   * - Event records offered, written, dropped
     - 96, 96, 0
     - written + dropped = offered

Test tiers
----------

The suite has two tiers. ``make test``, which CI runs, takes the tests of ``dv/*/tests.txt``.
``make regress`` takes those and then the tests of ``dv/*/regress.txt``, which have the same format,
and runs them without coverage. Both use one runner, so a test passes and a known issue is reported
in the same way in either tier. ``scripts/run_tests.py --regress`` selects from both lists, and a name
that only the regression list holds is refused without it.

The CI tier holds every unit test, at least one top-level test of each feature and of each corner case
of the requirements, every test that a row of ``dv/mutants.tsv`` names, and a test for every row of
the design review. A test goes to the regression tier when it exists to measure a figure or a
statistic, or when it is a longer form of a path that a CI test also crosses. It keeps its name and
every check, and the README lists each one beside the CI tests that cross its path. Where a regression
test had no such partner, a CI test runs the same testbench and checks with a plusarg that shortens
the run:

.. list-table::
   :header-rows: 1

   * - CI test
     - Plusarg
     - Regression test
     - What the CI test still reaches
   * - ``cascade_track_short``
     - ``+long_packets=2`` (default 3)
     - ``cascade_track``
     - Every stage from handoff to tracking step 1, the NH20 decision, and a 20 ms packet with all
       three locks after the first
   * - ``idu_noise_locks_short``
     - ``+noise_dumps=10000`` (default 100,000)
     - ``idu_noise_locks``
     - Noise-only runs through the settings of all four stages, none meeting its lock requirement
       within the dwell
   * - ``loop_jitter_short``
     - ``+jitter_updates=400`` (default 3,000)
     - ``loop_jitter``
     - The realized bandwidth, the FLL pull-in, the jitter at 36 and 31 dB-Hz against the 1 dB limit
       and the loop switches

The shortened jitter and false-lock runs check the same limits on fewer samples, so their figures
are less precise. A figure that a regression test measures names ``make regress`` or ``make jitter``
as its run.

Regression results
~~~~~~~~~~~~~~~~~~

The table gives one run of the 20 tests of ``dv/*/regress.txt`` alone, each at its listed seed, with
``python3 scripts/run_tests.py --jobs 2 --regress --exact`` and their names (the regression part of
``make regress``). The CI tests were not part of this run. The CPU seconds are those the runner
printed, on the shared 8-core machine at a load of 10 to 23, and ``dv/test_seconds.txt`` holds them.

The 22 regression tests of the final tree of this release (with ``cascade_nh20_timeout`` and
``retune_pll_length``) were run again the same way at three jobs, and all 22 passed, with 1,489 CPU
seconds of builds and 4,411 of tests. Their figures differ from the table where the noise drawn by
the testbench changed: ``heading_pairs`` gave a worst error of 0.0231 cycle, ``top_cn0_truth`` read
31.71, 38.31 and 46.66 dB-Hz against 31.38, 38.35 and 46.67 (mean offset +0.11 dB), the
reacquisition of ``cascade_loss`` started 0.248 chip and 22.8 Hz off, and ``retune_pll_length``
held all three locks in both 20 ms records and in the 12 records of 1 ms after the return.
The table of ``cascade_load48`` under Sequencer cascade tests comes from a later run of that test
alone, on the tree in which the sequencer decides and writes back in separate cycles.

.. list-table:: Regression tests (``make regress``)
   :header-rows: 1

   * - Test
     - Result
     - CPU seconds
     - Figures
   * - ``loop_jitter``
     - passed
     - 294
     - Realized bandwidth 10.035 Hz (18.47 Hz with analog-derived gains), pull-in −0.024 Hz left after
       600 updates, jitter 2.926° against 2.881° (+0.14 dB) at 36 dB-Hz and 5.378° against 5.157°
       (+0.37 dB) at 31 dB-Hz, Kalman filter 3.353° and 5.605°, 0 LSB across both switches, largest
       phase error after the switches 0.024 cycle
   * - ``idu_noise_locks``
     - passed
     - 66
     - No noise-only run met its stage's lock requirement (0 of 34, 500, 167 and 167), code lock
       4.9e-4, 2.3e-2, 5.0e-3 and 2.7e-3 per decision, tracking step 1 frequency lock 5.6e-3 and phase
       lock 9.7e-2, no NH20 phase decided in 1,000 searches
   * - ``idu_noise_locks_reset``
     - passed
     - 67
     - No noise-only run met its stage's lock requirement (0 of 100, 500, 500 and 500), code lock
       3.2e-3, 1.1e-2, 3.2e-3 and 2.2e-4 per decision, tracking step 1 frequency lock 1.4e-2 and phase
       lock 1.2e-1, no NH20 phase decided in 1,000 searches
   * - ``top_cn0_truth``
     - passed
     - 217
     - Mean reading 31.23 against 31.31 dB-Hz (±2.07) at 35 dB-Hz, 37.97 against 38.71 (±1.50) at
       42 dB-Hz and 46.68 against 46.67 (±1.60) at 50 dB-Hz, mean offset −0.31 dB (±1.17)
   * - ``timebase_epoch_1hz``
     - passed
     - 138
     - Two epochs and two PPS pulses (samples 0 and 20,460,000), 11 records
   * - ``cascade_track``
     - passed
     - 478
     - 151 ms of signal, three 20 ms packets per channel with all three lock flags, 292 dumps and
       166 packets and rate writes equal to the model, worst handoff error 0.126 chip and 0.68 Hz
   * - ``cascade_loss``
     - passed
     - 509
     - 165 ms of signal, causes as listed, anchor 0.236 chip from the satellite's code epoch,
       reacquisition from it started 0.216 chip and 35.20 Hz off, 106 dumps, packets and rate writes
       equal to the model
   * - ``cascade_satellite_off``
     - passed
     - 253
     - 79 ms of signal, none of 19 packets from 35 ms after the switch-off held a lock flag, NH20
       timeout 54.53 ms, narrow search request 1.00 ms, search timeout 3.00 ms, 74 dumps, packets and
       rate writes equal to the model
   * - ``cascade_load48``
     - passed
     - 144
     - Worst write-back 2,897 cycles (35.4 µs) over 343 rate writes, none missed, 366 dumps and 364
       packets equal to the model, 96 event records offered, 49 written and 47 dropped
   * - ``track_closed_loop``
     - passed
     - 135
     - Loop frequency 1,245.0 Hz after 20 ms of FLL and 1,247.90 Hz after the PLL against 1,250.00 Hz,
       44 dumps, 42 packets and rate writes and 86 records equal to the models
   * - ``track_dual_closed_loop``
     - passed
     - 330
     - Loop frequency 1,245.5 Hz after 20 ms of FLL and 1,247.13 Hz after the PLL against 1,250.00 Hz,
       44 dumps, 42 packets and rate writes and 86 records equal to the models
   * - ``track_epochs``
     - passed
     - 165
     - One epoch at 1 Hz and at 10 Hz and four at 100 Hz, 48 latches, 105 dumps, packets and rate
       writes equal to the models
   * - ``heading_pairs``
     - passed
     - 57
     - 29 pair records equal to the model, 22 checked against the signal, worst error 0.0541 cycle
       (limit 0.06)
   * - ``fe_conditioning_dme``
     - passed
     - 127
     - 850,502 ticks (40,135 blanked) and 425,251 decimated samples checked, capture with 1,289 blanked
       samples of 20,460 and every exported byte equal, 13 of 13 packets from the burst on kept code and
       frequency lock, loop 1.41 Hz from the satellite's Doppler 10 ms after the burst
   * - ``retune_acquisition``
     - passed
     - 100
     - Six untouched channels with 13 dumps each bit-identical, peak in bin 0 (code phase 10,212,
       secondary-peak ratio 2.17) after 229,655 engine cycles
   * - ``top_commit_running``
     - passed
     - 85
     - 32 dumps and 5 switches against the correlator model, 5 copies and 165 configuration accesses
       against the commit model
   * - ``top_dual_pair``
     - passed
     - 33
     - 8 dumps and 2 switches against the correlator model, 2 copies against the commit model
   * - ``dma_backpressure``
     - passed
     - 53
     - 158 bursts and 292 records with at most 3 bursts outstanding, 240 dumps, packets and rate
       writes equal to the models
   * - ``dma_error_midburst``
     - passed
     - 61
     - Two error responses, 290 bursts and records, 240 dumps, packets and rate writes equal to the
       models
   * - ``dma_reset``
     - passed
     - 90
     - DMA out of soft reset after 2 status polls, first access after the hardware reset answered 0,
       481 bursts and 700 records, 384 dumps, packets and rate writes equal to the models

Every test passed. The figures of these tests in the sections above come from the same run.

Coverage
--------

``make test`` builds every testbench with Verilator's coverage and gives each test its own data file
(``build/coverage/data/<test>.dat``), so the coverage comes from the same runs as the test results.
The 17 unit testbenches on the list ``LINE_COVERAGE`` in ``scripts/run_tests.py`` are built with line
and cover-point coverage (``--coverage-line --coverage-user``). The five top-level testbenches
(``tb_top_small``, ``tb_top_single``, ``tb_top_dual``, ``tb_top_dual_small`` and ``tb_cascade_full``)
count the cover points only (``--coverage-user``), because line points double the build of a
top-level testbench and make its tests run up to twice as long (see Cost below). The line and branch
figures below were measured with ``tb_top_seq`` on the list as well. Its two tests now run in
``tb_top_small`` and count cover points only, and the figures have not been measured again without
them. ``tb_seq_regs`` was put on the list in their place, because ``tb_top_seq`` reached the
register file's sequencer commits. Seven unit testbenches (``tb_acq_full``, ``tb_chp_ram``,
``tb_corr_code``, ``tb_idu_cordic``, ``tb_idu_single``, ``tb_ref_viterbi`` and ``tb_regs_single``)
count cover points only as well, because they reached no line or branch point that the listed ones, with ``tb_top_seq``,
do not reach. The list is kept by hand and does not follow the test costs, so moving tests between tiers leaves it unchanged.
A testbench added later must be put on the list when it is the only one to reach some RTL lines.
``make jitter`` builds without coverage. ``make mutants`` builds each mutant copy with the same options
as ``make test``, so that after a ``make test`` the compiler cache already holds every object of the
testbench except those that the changed line touches.

``make coverage`` merges the data files with ``verilator_coverage`` and writes the merged data, an
lcov file (``coverage.info``) and the annotated sources to ``build/coverage/``. It reports for each
RTL unit (a folder of ``rtl/``) and in total the share of line points and of branch points that were
hit, as ``verilator_coverage --write-info`` counts them. A line point is a statement block and a
branch point is one arm of an ``if`` or a conditional operator. Then it prints the number of hits of
every cover point below. The target is met when lines and branches each reach 90 % in every unit and
in total, and every cover point is hit at least once. A miss fails ``make coverage`` unless
``dv/known_issues.txt`` lists it as ``coverage_<unit>`` or ``cover_<point>`` with its figure and
reason, in which case it is reported and passes. ``make coverage`` also fails when a test left no
data file, when an RTL file that holds a statement block (``always``, ``initial``, ``final``, a
function or a task) is compiled by no testbench with line points, or when an excluded file carries
points. A file without statement blocks gets no line point from Verilator, so it is only reported
when no listed testbench builds it (``rtl/top/chp_l5_dual_top.sv``, which only connects the core).

You run it after ``make test``:

.. code-block:: none

   make test coverage

To find the statements that were never reached, open the file of interest in
``build/coverage/annotated/``, where each unreached point is marked with ``%000000``.

Cost
~~~~

The cost of the instrumentation was measured on three testbenches, each built alone and running
three of its tests two at a time on the shared 8-core machine, once without coverage and once with
it. The figures are CPU seconds of ``scripts/run_tests.py``.

.. list-table::
   :header-rows: 1

   * - Testbench and tests
     - Without coverage (build, tests)
     - Lines and cover points (build, tests)
   * - ``tb_top_small``: ``top_reset_midtraffic``, ``top_corr_open_loop``, ``top_latch_rollover``
     - 193, 76
     - 235, 151
   * - ``tb_top_single``: ``dma_backpressure``, ``dma_error_midburst``, ``dma_reset``
     - 286, 265
     - 351, 379
   * - ``tb_fec``: ``fec_viterbi_random_poly``, ``fec_viterbi_l5``, ``fec_viterbi_slips``
     - 80, 47
     - 88, 64

The sample-path tests of ``tb_top_small`` ran twice as long with coverage. Line points alone cost 83 %
there (139 s), and an earlier form of the cover-point module, which searched every channel in every
cycle, cost 30 % alone (99 s). The module now searches only when a dump is accepted. Builds took 10 %
to 23 % longer. Instrumenting every testbench would therefore add far more than a third to the test
phase, which is why the two most expensive testbenches count cover points only.

In the one run of the suite with coverage, the 149 tests with line points took 60 % (top level) and
70 % (unit testbenches) more CPU time than their figures in ``dv/test_seconds.txt``. The testbenches
compiled at ``-O0`` slowed most, ``tb_corr_dual`` from 17 to 192 s and ``tb_chp_fe`` from 7 to 71 s,
more than ``-O0`` saves on their builds, so both are now compiled at ``-O1`` (see below).

Build and mutant cost
~~~~~~~~~~~~~~~~~~~~~

The figures below are CPU seconds printed by ``scripts/run_tests.py --jobs 2`` and by
``scripts/mutants.sh``, measured with an empty compiler cache (``CCACHE_DIR`` pointing at an empty
folder) on the shared 8-core machine while other builds and layout runs kept its load between 15 and
21. Under that load a build costs between about the same and 1.6 times its earlier figure
(``tb_loop`` 857 against 847 s in the last ``.ci/run``, ``tb_idu`` 231 against 171 s in
``dv/test_seconds.txt``), so the sums below are an upper estimate for CI rather than a forecast.

.. list-table::
   :header-rows: 1

   * - Build or row
     - Before
     - After
     - Change
   * - ``tb_regs``, ``tb_regs_single``
     - 448, 451 (``dv/test_seconds.txt``, from an ``-O1`` run)
     - 142, 130
     - both were already at ``-O0`` and the table was stale, ``tb_regs_single`` now counts cover points
       only (141 with line points)
   * - ``tb_corr_dual`` with its two tests
     - build at ``-O0``, tests 192
     - build 55, ``corr_dual_pairs`` 8
     - back to ``-O1``
   * - ``tb_chp_fe`` with its six tests
     - build at ``-O0``, tests 71
     - build 42, tests 6
     - back to ``-O1``
   * - Five top-level testbenches that counted line points
     - 1,207 in ``dv/test_seconds.txt``
     - about 1,000 (estimate)
     - cover points only
   * - Mutant row 45 (``tb_loop``, ``loop_function``)
     - 857 for the build alone
     - 136 (build 135, test 1)
     - ``-O0`` without coverage, test stopped at its first error
   * - Mutant rows 20, 22 and 50 (``tb_regs``), after the builds of ``make test``
     - 25, 199, 29
     - 21, 186, 21
     - tests stopped at their first error
   * - Mutant rows 06, 07 (``tb_chp_ram``) and 24, 25, 26 (``tb_chp_fe``)
     - not measured
     - 41 together, row 25 surviving as waived
     - ``tb_chp_ram`` counts cover points only, ``tb_chp_fe`` is at ``-O1``
   * - ``tb_loop`` with line points
     - 813
     - 80
     - tasks and functions in a class
   * - ``tb_regs``, ``tb_regs_single``
     - 126, 91
     - 71, 39
     - tasks and functions in a class
   * - The ten ``tb_loop`` tests of ``make test``, by the simulator's own CPU figure
     - 171
     - 15
     - tasks and functions in a class
   * - Mutant row 45 (``tb_loop``, ``loop_function``)
     - 136
     - 49
     - tasks and functions in a class, still ``-O0`` without coverage

``tb_regs`` and ``tb_regs_single`` must stay two builds. The register file's ``NumAntennas`` changes its
RTL (the pair registers and the antenna fields exist only in the dual build), and Verilator compiles each
parameter set as a module of its own, so one binary holding both would compile the testbench twice as
well. Most of either build is the testbench, not the register file. Its tasks used to become one
coroutine of 92,000 lines (a 6.9 MB C++ file) for the reason given below for ``tb_loop``, and they now
sit in a class too (``regs_bench``). Both builds stay at ``-O0``, because ``tb_regs`` then costs 71 s
against 120 s at ``-O1``, and their 23 tests still take a few seconds each. The response-ready
process of the testbench draws its random numbers at the same falling edges as the test tasks, whose
event controls are now resumed by Verilator's dynamic scheduler in another order. 13 of the 23 tests
therefore draw a different random sequence from the same seed. All of them pass, seven with the same
number of checks, and the random stress and AXI tests with between 14 % fewer (``regs_single_stress``,
1,252 against 1,456) and 21 % more checks (``regs_stress``, 1,589 against 1,313).

Verilator inlines a module task into every caller, and it refuses to keep a task out of line when the
task touches module signals (``IMPURE``) or when a control file asks for it. The test tasks of
``tb_loop`` therefore became one coroutine of 201,000 lines of C++ (15 MB), on which GCC spent more
than 680 s of the build. The testbench now keeps its tasks and functions in a class declared inside the
module (``loop_bench``). Verilator compiles each class method once, as a function of its own, so the
largest function is now 12,900 lines, and the module keeps the declarations and every process. A
task added to the testbench goes into the class, and a process calls it through the class handle
(``bench``). The Verilator options that limit inlining do not reach this. On the earlier testbench,
``--inline-mult 0``, ``-fno-inline``, ``--output-split-cfuncs 2000`` and ``--output-split 2000`` each left
the coroutine at 199,670 lines or more, because a coroutine is never split, so none of them is used.

The builds of ``tb_loop``, ``tb_regs`` and ``tb_regs_single`` in the table above were measured one after
the other before and after the change, each time with one private empty cache, and the test figures
were read from each test's own CPU line. The ``tb_loop`` tests run about ten times faster
(``loop_jitter`` 276 s against 26 s), and the cause was not examined further. Event controls inside
class methods are resumed by Verilator's dynamic scheduler, which can order them differently from
module processes waiting on the same edge, but every ``tb_loop`` test prints exactly the lines it
printed before, because the module processes that draw random numbers have no timing control. The
testbench stays at ``-O1`` with line points, because without its data the loop unit falls below 90 %.

Mutant row 45 drops a case item of the loop program table, which still renumbers every object of the
module, so it builds at ``-O0`` without coverage, for 49 s against 61 s with the options of
``make test``.

The same inlining puts every test of a testbench into one coroutine when a process picks the test by
name and calls it. GCC spends much of such a build on that one function, most of it in incremental SSA
updates, whose cost grows faster than the function (215 of the 463 CPU seconds of ``tb_top_small``
went to the file that held its test coroutine of 59,000 lines). Each such call is therefore placed in
a ``fork``/``join`` of its own, which Verilator compiles as a coroutine of its own. This is done for
the test packages in the harness of the top-level testbenches (``dv/top/chp_tb_common.svh``) and for
the tests of ``tb_cascade`` and ``tb_acq_bench``. A fork with one branch and ``join`` suspends its
parent until the test ends, so a test runs exactly as it did when it was called directly. When you add
a test package to the harness or a test to one of these ``case`` statements, wrap it the same way. The
largest coroutine left in the top-level testbenches is that of the retuning package (32,600 lines),
which only an edit of that package can split.

The builds below were measured with ``CCACHE_DISABLE=1`` on the shared machine under a load of 25 to
37, the old and the new tree at the same time. The test logs of the new builds were compared with
those of the old ones and hold the same lines, final simulation time included (apart from the CPU
line and the source line of ``$finish``).

.. list-table::
   :header-rows: 1

   * - Build (tests compared)
     - Before
     - After
   * - ``tb_top_small``, cover points (``top_corr_open_loop``, ``top_abort_dump_waiting``,
       ``fe_conditioning``, ``cascade_nh20_timeout_short``)
     - 463
     - 332
   * - ``tb_top_dual_small``, cover points (built by the runner's Verilator command alone, no test run)
     - 271
     - 243
   * - ``tb_acq``, line points (its eleven tests of ``make test``)
     - 226
     - 178
   * - ``tb_seq`` at ``-O0``, line points (not kept)
     - 77
     - 77
   * - ``tb_corr_array``, line points (not kept)
     - 113
     - 111
   * - ``tb_fec``, line points (not kept)
     - 94
     - 88

``tb_seq`` (a coroutine of 65,000 lines, compiled at ``-O0``), ``tb_corr_array`` (21,000 lines) and
``tb_fec`` (14,000 lines) gained no more than the spread of the measurement, so they still call their
tests directly. ``tb_top_dual_small`` gains less than ``tb_top_small`` because the retuning package
is most of its test coroutine. ``tb_top_single``, ``tb_top_dual``, ``tb_acq_shallow`` and
``tb_acq_full`` have the change through the shared files but were not measured, and no whole
``.ci/run`` has been made since.

The list of testbenches with line points was chosen from one run of all 24 unit testbenches and
``tb_top_seq`` with line points and a cheap part of their tests (124 tests of 8 s or less in
``dv/test_seconds.txt``, the cheapest test where a testbench had none, and ``timebase_epoch_1hz``),
followed by merges of the 125 data files as ``make coverage`` does them. Line and branch points only
grow with more tests, so the whole list of tests reaches at least these figures. Leaving out the data
of each testbench in turn showed the eight that add nothing. All of their tests were in the run, and
leaving out all eight at once left every figure below unchanged. ``tb_fft`` and ``tb_acq_full`` both hold
50 branch points of ``acq`` (all hit) that no other testbench builds, so ``tb_fft``, the cheaper build,
keeps its line points.

.. list-table:: Lines and branches hit by the 17 listed testbenches alone (cheap part of their tests)
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``acq``
     - 1247/1297 (96.1 %)
     - 1424/1489 (95.6 %)
   * - ``common``
     - 65/65 (100.0 %)
     - 84/84 (100.0 %)
   * - ``corr``
     - 693/707 (98.0 %)
     - 833/860 (96.9 %)
   * - ``dma``
     - 427/439 (97.3 %)
     - 526/544 (96.7 %)
   * - ``fe``
     - 286/290 (98.6 %)
     - 336/345 (97.4 %)
   * - ``fec``
     - 448/452 (99.1 %)
     - 551/559 (98.6 %)
   * - ``idu``
     - 1233/1238 (99.6 %)
     - 1355/1383 (98.0 %)
   * - ``loop``
     - 1452/1516 (95.8 %)
     - 1623/1696 (95.7 %)
   * - ``regs``
     - 587/604 (97.2 %)
     - 742/763 (97.2 %)
   * - ``seq``
     - 798/810 (98.5 %)
     - 922/938 (98.3 %)
   * - ``snapshot``
     - 218/223 (97.8 %)
     - 256/269 (95.2 %)
   * - ``timebase``
     - 229/231 (99.1 %)
     - 269/271 (99.3 %)
   * - Total
     - 7683/7872 (97.6 %)
     - 8921/9201 (97.0 %)

The cover points were not part of this run, since they are bound only into the top-level testbenches,
which still count them. Of the 25 builds of that run, 24 cost 2,823 CPU seconds with an empty
cache. ``tb_corr_array`` is not counted, because its objects were partly cached (111 s in the last
``.ci/run``). The eight unit testbenches that now count cover points only were not built again. The seven
top-level builds were not measured again. Taking them at their figures of the last ``.ci/run``, less
about a sixth for the five that no longer count line points, gives about 1,400 s, so the builds of
``make test`` come to roughly 4,300 CPU seconds against the aim of 3,000. Four of the top-level
testbenches (``tb_top_small``, ``tb_acqtop``, ``tb_cascade_small`` and ``tb_top_seq``) build the same
two-slice single configuration, and ``tb_top_single`` and ``tb_cascade_full`` the same twelve-slice one.
Merging each group into one testbench would save about 600 s. The first group has since been merged
(see below).

The mutant run costs about 2,006 CPU seconds less the 720 s that row 45 no longer spends on an
``-O1`` build with coverage, so about 1,300 s after the builds of ``make test``. Only rows 06, 07, 20, 22, 24,
25, 26, 45 and 50 were run with the new handling. All were killed but row 25, which survived as before
under its waiver.

The next ``.ci/run`` on a clean clone measured these costs whole: 31 builds 4,213 CPU seconds from an
empty cache, 198 tests 4,438, and the 42 mutant rows 960 after the builds (39 killed, 2 waived, row 49
listed), with 9,852 CPU seconds and 43 min 26 s of wall time for the whole run on the shared 8-core
machine.

After that run, ``tb_acqtop``, ``tb_cascade_small`` and ``tb_top_seq`` were merged into
``tb_top_small``, which now holds all 36 tests of ``make test`` on the two-slice single configuration.
The merged build cost 388 CPU seconds with cover points (``scripts/run_tests.py --coverage --jobs 2``,
with a compiler cache shared with other builds, which held no earlier build of the merged model),
against 785 s for the four builds in ``dv/test_seconds.txt`` (223, 212, 196 and 154, the last with
line points). ``make test`` therefore has 28 builds, and its build phase should fall by about 400 s. ``tb_top_single`` and ``tb_cascade_full``
stay two builds, because ``tb_cascade_full`` is built by ``make regress`` alone, and merging it would add
the cascade testbench to a build of ``make test``.

A mutant's test stops at the first line that reports an error: a testbench ``ERROR`` line, which also
adds to the error count that fails the test at its end, a ``TEST FAILED`` line, or a Verilator
``%Error`` or ``%Fatal``. Every ``ERROR`` line of the testbenches was checked to come with an error
count, and no passing log of the coverage run below holds such a line. A mutant that hangs the design
still runs to the testbench's cycle watchdog (row 22: 186 s).

Test cost
~~~~~~~~~

The CPU time of a top-level test goes mostly to the design, not to the testbench. The table gives the
shares that ``perf record`` found in the ``tb_top_small`` binary of ``make test`` (cover points,
``-O1``) over the whole of ``retune_kalman_length`` and ``seq_start_lead`` and over the first 150 s
of ``cascade_track_short`` and ``fec_bits``.

.. list-table::
   :header-rows: 1

   * - Part
     - Share of the CPU time
   * - Clocked processes of the RTL, its bound checkers, the cover points and the harness monitors
     - 54 to 61 %
   * - Verilator's trigger, combinational and sampling passes
     - 12 to 15 %
   * - Assertion-control lookups (``VerilatedContext::assertCtlGet`` and ``assertOnMask``)
     - 8 to 9 %
   * - Reads of the core streams that ``tb_cascade`` and ``tb_top_seq`` force
     - 5 to 6 %
   * - Coroutine scheduling, memory allocation and reference counts
     - 7 to 9 %
   * - Front-end model, with its noise, sine and cosine
     - 1.3 to 2.0 %
   * - Correlator reference model
     - up to 2 %
   * - Other testbench classes and models
     - 1 to 4 %

A test therefore costs about 30 CPU microseconds for every clock cycle it simulates, whatever it
checks. Verilator emits an assertion-control lookup, a call into its runtime, for every evaluation of
every assertion, also in a design that never calls ``$assertoff``, so the testbench cannot remove
them. A signal that a testbench forces is read through Verilator's force table everywhere, also in
the tests that never force it.

Three more builds of ``tb_top_small``, with ``OPT_FAST=-O2``, with ``OPT_GLOBAL=-O2`` and with both,
each ran ``top_corr_open_loop`` six times beside the ``-O1`` build on the shared machine. The means of
all four builds lay between 23.0 and 24.0 CPU seconds, against a spread of 18 to 29 s between single
runs, so ``-O2`` gains nothing that can be measured here and the builds stay at ``-O1``.

Exclusions
~~~~~~~~~~

Exclusions are kept in one file, ``dv/coverage/coverage.vlt``, which switches coverage off at build
time. Each line carries its reason.

.. list-table::
   :header-rows: 1

   * - Files
     - Reason
   * - ``dv/``, ``formal/``
     - Testbench, reference models, SRAM macro models and proof harnesses are not RTL of the block
   * - ``rtl/*_checker.sv``, ``rtl/common/chp_ram_check_pkg.sv``
     - Bound checkers contain the assertions and their shadow state. A passing run never takes their
       failure branches
   * - ``select_macro`` in ``rtl/common/chp_ram_1p.sv`` and ``rtl/common/chp_ram_2p.sv`` (line
       ranges)
     - The RAM wrappers choose their macro tiling in a constant function, which runs only while the
       design is elaborated. The ranges must follow the function when a wrapper is edited

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in ``dv/coverage/chp_cover_points.sv``, which is
bound into ``chp_core`` of every top-level testbench. They watch the core's interfaces and ports
only, and each counts the cycles in which its condition holds. ``make coverage`` checks that this
table and the file name the same points.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Counted when
   * - ``commit_on_nh20_boundary``
     - A commit that was armed with ``nh20_hold`` switches its channel, so it lands on an NH20
       boundary
   * - ``latch_chip_rollover``
     - An active channel is latched with a code fraction of 0, so a chip starts on the epoch sample
   * - ``latch_code_epoch``
     - As above with chip index 0, so the code epoch falls on the epoch sample
   * - ``two_channels_one_code``
     - A master channel's dump is accepted while another running master uses the same XBI initial
       state (two channels on one PRN)
   * - ``blanking_during_capture``
     - A decimated sample is blanked while the snapshot memory captures for the acquisition engine
       (``capturing`` on the engine port)
   * - ``abort_with_dump_waiting``
     - An abort is sent to a channel whose dump is offered on ``dumps`` and not yet taken
   * - ``every_channel_dumps_on_one_sample``
     - Every channel of the build has a dump accepted with one sample time, one after the other
   * - ``dump_backpressure``
     - A dump is offered on ``dumps`` without ``ready``
   * - ``record_refused_by_dma``
     - The DMA drops a record of any source
   * - ``memory_write_error``
     - The AXI4 master accepts a write response with SLVERR
   * - ``start_refused``
     - The correlator refuses an arm
   * - ``retask_armed``
     - A retask is armed
   * - ``pair_armed``
     - An arm carries the pair flag (dual build)
   * - ``abort_done_seen``
     - The correlator reports an abort done
   * - ``snapshot_refused_seen``
     - The snapshot memory refuses its port
   * - ``register_write_read_one_address``
     - ``AWVALID`` and ``ARVALID`` are high in one cycle with one address
   * - ``reset_during_dump``
     - Reset is asserted in the cycle after a dump was offered
   * - ``reset_during_memory_write``
     - Reset is asserted in the cycle after ``WVALID`` was high

Results
~~~~~~~

The figures below come from one ``make coverage`` after a whole ``make test`` of 198 tests in a
``.ci/run`` on a clean clone. Line and branch points come from the 17 testbenches on the list
``LINE_COVERAGE`` of ``scripts/run_tests.py``, and the other testbenches count cover points only.
``retune_kalman_length``, a listed known issue, left no data. Every cover point was hit.

.. list-table:: Lines and branches hit (``make coverage``)
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``top``
     - no points
     - no points
   * - ``acq``
     - 1254/1297 (96.7 %)
     - 1433/1489 (96.2 %)
   * - ``common``
     - 65/65 (100.0 %)
     - 84/84 (100.0 %)
   * - ``corr``
     - 707/707 (100.0 %)
     - 853/860 (99.2 %)
   * - ``dma``
     - 427/439 (97.3 %)
     - 527/544 (96.9 %)
   * - ``fe``
     - 286/290 (98.6 %)
     - 336/345 (97.4 %)
   * - ``fec``
     - 450/452 (99.6 %)
     - 554/559 (99.1 %)
   * - ``idu``
     - 1241/1246 (99.6 %)
     - 1358/1386 (98.0 %)
   * - ``loop``
     - 1504/1579 (95.3 %)
     - 1688/1785 (94.6 %)
   * - ``regs``
     - 588/604 (97.4 %)
     - 743/763 (97.4 %)
   * - ``seq``
     - 811/823 (98.5 %)
     - 935/951 (98.3 %)
   * - ``snapshot``
     - 218/223 (97.8 %)
     - 257/269 (95.5 %)
   * - ``timebase``
     - 231/231 (100.0 %)
     - 270/271 (99.6 %)
   * - Total
     - 7782/7956 (97.8 %)
     - 9038/9306 (97.1 %)

.. list-table:: Cover points hit (``make coverage``)
   :header-rows: 1

   * - Cover point
     - Hits
   * - ``commit_on_nh20_boundary``
     - 10
   * - ``latch_chip_rollover``
     - 8
   * - ``latch_code_epoch``
     - 8
   * - ``two_channels_one_code``
     - 3,000
   * - ``blanking_during_capture``
     - 13,563
   * - ``abort_with_dump_waiting``
     - 9
   * - ``every_channel_dumps_on_one_sample``
     - 51
   * - ``dump_backpressure``
     - 74,231
   * - ``record_refused_by_dma``
     - 38
   * - ``memory_write_error``
     - 7
   * - ``start_refused``
     - 1
   * - ``retask_armed``
     - 7
   * - ``pair_armed``
     - 11
   * - ``abort_done_seen``
     - 75
   * - ``snapshot_refused_seen``
     - 105,678
   * - ``register_write_read_one_address``
     - 8
   * - ``reset_during_dump``
     - 2
   * - ``reset_during_memory_write``
     - 2


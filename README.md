# Chepstow-GNSS L5 baseband

Chepstow-GNSS is a 48-channel GPS L5 acquisition and tracking baseband in SystemVerilog for IHP SG13G2
at 81.84 MHz, eight times the chip rate. It comes as a single-antenna build (`chp_l5_top`) and a
dual-antenna build (`chp_l5_dual_top`) around one core.

```
          ticks              dumps              packets              rate writes at the
 ant ─► chp_fe ──► chp_corr ───────► chp_idu ─────────► chp_loop ───► next dump boundary
          │          │ latches         │ symbols  │ events  ▲ handoff      (to chp_corr)
          │          ▼                 ▼          ▼         │
          │      chp_timebase       chp_fec     chp_seq ────┘
          │ decimated                             ▲ results, narrow searches
          └──► chp_snapshot ◄────────────────► chp_acq (FFT search)

 records of every unit ─► chp_dma ─► AXI4 64-bit master (host rings, snapshot export)
 AXI4-Lite ─► chp_regs (shadow pages, host and sequencer commits) ─► configuration bus
```

## Features

| Unit | Module | In this release |
| --- | --- | --- |
| Front-end conditioner | `chp_fe` | Two-entry elastic buffer with overrun and antenna-mismatch counts, DC removal, DME pulse blanking with hold-off before and after each pulse, blanking duty and amplitude histogram, 3-bit gain loop, 2:1 decimation to 10.23 Msps |
| Snapshot memory | `chp_snapshot` | 11 ms capture of one antenna in SRAM while tracking runs, start time and blanked-sample count, one owner at a time, export through the DMA |
| Acquisition engine | `chp_acq`, `chp_acq_fft` | Code spectrum command from loaded generator settings, streaming radix-2² SDF FFT of 32,768 points with a scaling schedule, Doppler rotation in 500 Hz bins, ping-pong spectrum buffers, both sign hypotheses chosen per block, up to 16 blocks with stride and lag offset, saturating sums, top-4 peaks with neighbour powers, 56-bit floor, secondary-peak ratio, refine job, acquisition records, narrow searches for the sequencer |
| Correlator array | `chp_corr` | 12 slices of 4 time-shared channels; 32-bit carrier NCO with cycle counter; code NCO with 32 fractional chip bits; XA, XBI and XBQ generators with loadable taps, states and lengths; early, prompt and late taps on I5 and Q5 at 1/8 to 1 chip in 1/16-chip steps, with replicas averaged over each half-chip sample; noise tap; dumps on every code epoch; measurement latch; master and slave pairs in the dual build |
| Channel sequencer | `chp_seq` | Per-channel stage machine for coarse handoff, FLL pull-in, NH20 search, tracking in up to four steps, loss, reacquisition and narrow search, each with a timeout and its own coherent lengths, loop type and loop gain set; sequencer commits with handoff starts, held for an NH20 boundary only when they change the coherent lengths; stage-change event records |
| Integration and discriminator unit | `chp_idu` | NH10 and NH20 wipe-off, coherent sums of 1 to 20 ms (data) and 1 to 100 ms (pilot) on the NH20 grid, data/pilot combining, one pipelined CORDIC, PLL, FLL and DLL discriminators, lock detectors, C/N0, NH20 search, stage overrides, 100 sps soft symbols with erasures, correlator-dump records with the noise tap, pair records |
| Loop engine | `chp_loop` | Shared binary32 adder, multiplier and reciprocal under a microsequencer; 1 ms FLL, FLL-assisted PLL of second and third order, carrier-aided DLL, seed program; gains defined in discrete time, from the channel's page or one of three global gain sets named by the stage; four-state Kalman filter with sequential scalar updates, prediction over each step's own span and a switch to and from it without a phase step; handoff program from an acquisition result; every job on the configuration of its own generation |
| Symbol and FEC unit | `chp_fec` | Per-channel soft-symbol FIFOs with pair alignment on the NH20 flag, one shared soft-decision Viterbi decoder for the K = 7 rate 1/2 code with loadable polynomials, per-channel bit buffers and bit-stream records |
| Time base | `chp_timebase` | 64-bit receiver time in samples, measurement epochs at 1 to 100 Hz, measurement records, PPS, time-mark capture |
| Register file | `chp_regs` | AXI4-Lite slave, shadow pages in SRAM initialized after reset, commits with field owners, groups, generations, queueing, page lock, start, retask and abort, sequencer commits, unit windows answered within a bounded time |
| Record DMA | `chp_dma` | Seven record sources with landing registers (a second one for the dump source in the dual build), a mover by deadline with late registers served round robin, one SRAM record buffer, four host rings, 64-bit INCR bursts of up to 16 beats that never cross 4 KB, several writes outstanding, snapshot export, error stop, abort drops, soft reset |

RAMs sit behind `chp_ram_1p` or `chp_ram_2p`, which map arrays over 4,096 bits to IHP SG13G2 SRAM
macros (see `doc/memories.rst`). The correlator's configuration slots are in a slot RAM, but the
slices keep working copies of them, and its dumps and latched states are still in flops (see Known
issues).

## Using it

| Item | Where |
| --- | --- |
| RTL and file lists | `rtl/`, `rtl/chp_l5_top.f`, `rtl/chp_l5_dual_top.f` |
| Register header | `include/chp_l5_regs.h` |
| Specification | `doc/` (start with `doc/interface.rst`) |
| Testbench | `dv/` |
| Synthesis and layout setup | `syn/` |

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make elab` reads both builds into Yosys and
fails on a latch, a combinational loop, an undriven or a multiply driven net, and `make test` builds and
runs every self-checking test listed in `dv/*/tests.txt` with assertions on and from random initial state.
The list holds every unit test, at least one top-level test of each feature and of each of the
requirements' corner cases, every test that a mutant row names, and a test for every row of the design
review.
`make mutants` applies each deliberate fault of `dv/mutants.tsv` to a copy of the tree under
`build/mutants/` and runs the test named for it, which must fail. `make jitter` prints the loop
engine's acceptance figures.

`make regress`, which CI does not run, runs every test of `make test` and then the regression tests
listed in `dv/*/regress.txt`, without coverage but with the same pass rule and known issues. A
regression test is a run that measures a figure or a statistic, or a longer form of a path that a
shorter CI test also crosses. It keeps its name and every check. You run `make regress` in full before
a release, and after a change that reaches a unit that one of the tests below covers. To run single tests, give their names, for example `make regress TESTS="--exact loop_jitter"`,
or pass `--regress` to `scripts/run_tests.py`. The CI tests that were cut from a regression test by a
plusarg still reach what they check, for example lock in `cascade_track_short`.

| Regression test | Kind | CI tests that cross the same path |
| --- | --- | --- |
| `loop_jitter` | bandwidth and jitter figures (`make jitter`) | `loop_jitter_short`, the same run with 400 updates a jitter point instead of 3,000 |
| `idu_noise_locks` | false-lock statistic over 100,000 dumps a stage | `idu_noise_locks_short`, the same run with 10,000 dumps a stage |
| `top_cn0_truth` | C/N0 statistic | `top_corr_open_loop` (open-loop dumps against the model) |
| `timebase_epoch_1hz` | 1 Hz form of the epoch runs | `timebase_epoch_10hz`, `timebase_epoch_100hz` |
| `cascade_track` | three 20 ms packets of the last tracking step | `cascade_track_short`, the same run ended after two |
| `cascade_loss` | loss and two reacquisitions, 165 ms of signal | `cascade_track_short` and `cascade_nh20_timeout_short` at the top level; loss and reacquisition decisions in `seq_directed` and `seq_random` |
| `cascade_satellite_off` | noise-only NH20 search | `cascade_nh20_timeout_short` (the same stages from handoff to manual), `idu_noise_locks_short` |
| `cascade_nh20_timeout` | both timeouts after a 40 ms pull-in | `cascade_nh20_timeout_short`, the same run with a 20 ms pull-in, which also queues channel 5's narrow search behind channel 3's |
| `cascade_load48` | 48 handoffs onto one sample | `track_load48` (48 channels in pull-in on one sample), `cascade_track_short` (handoffs) |
| `track_closed_loop` | closed loop in the single build | `cascade_track_short` (FLL pull-in and PLL tracking against the tracking model) |
| `track_dual_closed_loop` | closed loop in the dual build | `heading_pair_move` (FLL closed loop in the dual build against the tracking model), `cascade_track_short` (PLL) |
| `track_epochs` | latches at 1, 10 and 100 Hz | `top_latch_rollover`, `retune_epoch_rate`, `retune_loop_switch` (latches against the model) |
| `heading_pairs` | pair records | `heading_pair_move`, the same run with a pair moved to the other antennas |
| `fe_conditioning_dme` | closed loop through a pulse burst | `acq_blank_capture` (capture through a burst), `fe_blanking_dual`, `fe_blank_dme` |
| `retune_pll_length` | a PLL across a change of coherent length and back, added as a regression test | `retune_kalman_length`, the same commits on the Kalman filter |
| `retune_acquisition` | acquisition reprogrammed while tracking | `acq_blank_capture` (searches while a channel runs), `retune_prn` (untouched channels bit-identical) |
| `top_commit_running` | commit on a running channel with the page lock | `regs_commit` (page lock), `retune_nh20_commit` (NH20 hold), `top_commit_idle` (refusal) |
| `top_dual_pair` | pairing in the dual build | `top_dual_pair_commit`, `top_dual_pair_retask` |
| `dma_backpressure`, `dma_error_midburst`, `dma_reset` | record DMA at the top level | `top_corr_saturation_traffic`, `top_nh_phase_host_traffic`, `top_export_records_error`, `dma_ring_full` and the `dma_unit_` tests |

`make test` also collects coverage from the same runs, one data file a test in `build/coverage/data/`,
and `make coverage` merges it with `verilator_coverage`. It reports the share of line and branch
points hit over `rtl/`, per unit and in total, against the target of 90 %, and the hits of each cover
point of the test plan (`doc/verification.rst`, Coverage). A miss fails it unless `dv/known_issues.txt`
lists it as `coverage_<unit>` or `cover_<point>`. Only the 17 unit testbenches on the list `LINE_COVERAGE` in
`scripts/run_tests.py` count line and branch points. The five top-level testbenches count cover
points only, because line points double the build of a top-level testbench and make its tests run up
to twice as long. `tb_seq_regs` counts line points as well, because `tb_top_seq`, which reached the
register file's sequencer commits and is now part of `tb_top_small`, no longer does. Seven unit testbenches (`tb_acq_full`,
`tb_chp_ram`, `tb_corr_code`, `tb_idu_cordic`, `tb_idu_single`, `tb_ref_viterbi`, `tb_regs_single`)
count cover points only too,
because they reached no line or branch that the listed ones miss. The listed testbenches alone reached
95 % or more in every unit while `tb_top_seq` still counted line points (`doc/verification.rst`,
Build and mutant cost). The list is kept by
hand, so moving tests between `make test` and `make regress` does not change it.
`rtl/top/chp_l5_dual_top.sv` is then built with cover points only, which `make coverage` reports and
accepts because the file holds no statement block. The exclusions are in `dv/coverage/coverage.vlt`, each with its reason.
`make jitter` builds without coverage.

`scripts/run_tests.py` runs the builds and the tests in one pool of `--jobs` workers (one per core by
default) and always starts the ready item with the longest chain of work behind it, so that the longest
tests do not start last. The costs come from `dv/test_seconds.txt`, and a test missing there counts as
60 s. Every run prints the CPU seconds of each build and test and merges them into
`build/sim/test_seconds.txt`, which has the same format. The C++ of the models is compiled at `-O1`,
and its initialization code at `-O0`. The testbenches on the list `QUICK_BUILDS` in
`scripts/run_tests.py` are compiled at `-O0` throughout, which builds them two to four times faster
and runs their tests five to ten times slower. It holds the register-file, sequencer, FFT and small
unit testbenches, whose tests are short beside their builds. `tb_corr_dual` and `tb_chp_fe` left the
list because their tests cost more at `-O0` than the build saves. Both lists are kept by hand and do
not follow the costs in `dv/test_seconds.txt`, which change when tests move. When ccache is
installed, every build goes through it with the cache in `build/ccache`. The builds of `make test`
came to 2,785 CPU seconds from an empty cache in the last `.ci/run`, within the 3,000 aimed at, and
the mutant run to 932 after them (`doc/verification.rst`, Build and mutant cost). Pass `--exact` to select
tests by their whole name instead of a prefix.

`make mutants` builds each mutant copy with the options of `make test`, so the cache already holds
every object of the testbench except those that the changed line touches. The first row of each
testbench runs in a first wave and the rest after it, the costliest testbenches first. The runner
stops a mutant's test at the first line that reports an error (an `ERROR` line of the testbench,
whose error count fails the test at its end anyway, a `TEST FAILED` line or a Verilator `%Error` or
`%Fatal`) and
counts the row as killed. A test that reports no error runs to its end as in `make test`. Row 45
drops a case item of the loop program table, which renumbers the temporaries of the whole Verilator
model, so no object of `tb_loop` is found in the cache. That row builds at `-O0` without coverage
instead (list `rebuild_rows` in `scripts/mutants.sh`). Every row prints its CPU seconds, and the run
prints their sum.

The CI run (`make lint elab test coverage formal mutants`) is meant to finish in half an hour and
to cost no more than 9,000 CPU seconds, so that it also fits 120 minutes on a machine with two cores.
The last `.ci/run`, on a clean clone of this release with an empty HOME and an empty compiler
cache, ran under `taskset -c 0-1` on an otherwise idle 8-core 2.0 GHz machine, so the runner and
the mutant run took two jobs at a time. It passed in 89 min 14 s of wall time, inside the 120
minutes, with 10,512 CPU seconds (10,111 s user and 401 s system, from `time bash .ci/run`), over
the 9,000 aimed at.

| Phase | CPU seconds | Measured with |
| --- | --- | --- |
| 29 testbench builds, with coverage, from an empty compiler cache | 2,785 | `make test` |
| 232 tests, with coverage | 6,581 | `make test` |
| 43 mutant rows, after the builds of `make test` | 932 | `make mutants` |
| Lint, elaboration, header check, coverage merge and five proofs | about 100, the rest of the total | `make lint elab coverage formal` |

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Realized noise bandwidth of a 10 Hz pilot PLL at T = 20 ms | 10 Hz | 10.035 Hz (gains carried over from the analog loop: 18.47 Hz) | `make jitter` |
| Phase jitter against the thermal-noise formula, 36 dB-Hz, 3,000 updates | within 1.0 dB | +0.14 dB (2.93° against 2.88°; Kalman filter 3.35°) | `make jitter` |
| Phase jitter against the thermal-noise formula, 31 dB-Hz, 3,000 updates | within 1.0 dB | −0.06 dB (5.12° against 5.16°; Kalman filter 5.68°) | `make jitter` |
| Carrier NCO phase across a switch between PLL and Kalman filter, both ways | 1 LSB | 0 LSB | `make jitter` |
| Longest Kalman step, start to rate write; 48 Kalman steps of 1 ms arriving together | 1,200 cycles; 1 ms | 506 cycles (550 with the switch program); 25,843 cycles (32 % of 1 ms) | `make test` (`loop_load`) |
| Longest FLL/PLL/DLL job, start to rate write | 64 cycles | 60 cycles | `make test` (`loop_function`) |
| 48 channels in 1 ms FLL pull-in, dumps on one sample, worst write-back after its dump | 4,092 cycles (50 µs), none missed | 2,892 cycles (35.3 µs), none missed; 3,176 cycles with a handoff job just ahead and every channel's loop records on, on the loop engine's testbench | `make test` (`track_load48`, `loop_load`) |
| Handoff error against the true code phase and Doppler, 400 random results built from noise-free powers of an ideal triangular code correlation | 0.25 chip, 25 Hz (loop document, Error budget, for that response) | 0.131 chip, 0.688 Hz | `make test` (`loop_handoff`) |
| 48 dumps on one sample into a sink taking one every 32 cycles | no overrun | no overrun | `make test` (`corr_array_bunched`, `top_corr_all_channels`) |
| Shortest code period at which 48 channels never overrun, sink taking one dump every 32 cycles | 192 chips (correlator document, Drain bound) | no drop at 192 chips, drops counted at 191 | `make test` (`corr_array_overrun_bound`) |
| DLL discriminator at zero Doppler, 1/8-chip early-late spacing, over fractions 0.125 to 0.375 | no dead zone | (E−L)/(E+L) falls linearly from +0.143 to −0.143 | `make test` (`corr_array_dll_zero_doppler`) |
| Latched code and carrier states against the model's integer states | equal | equal at every epoch of every test | `make test` (`top_latch_rollover`), `make regress` (`track_epochs`) |
| Dumps, packets, rate writes and records of a closed loop against the model | bit-exact | bit-exact | `make test` (`cascade_track_short`, `retune_kalman_length`), `make regress` (`track_closed_loop`, `track_dual_closed_loop`) |
| Dumps of untouched channels with and without a retask, loop-gain, spacing, epoch-rate, antenna or loop-type change, or reprogrammed acquisition | bit-identical | bit-identical | `make test` (`retune_prn`, `retune_bandwidth`, `retune_spacing`, `retune_epoch_rate`, `retune_antenna`, `retune_loop_switch`), `make regress` (`retune_acquisition`) |
| Latched carrier phase of the touched channel across a switch from the FLL to the Kalman filter and back, against the NCO model | 1 LSB | 0 LSB | `make test` (`retune_loop_switch`) |
| Acquisition peaks, sums and floor against a float search of the same snapshot | lag and bin exact | exact, powers within 0.5 % | `make test` (`acq_search`, `acq_strong_weak`, `acq_stride`, `acq_sign_per_block`) |
| Full search of one PRN, 41 bins of 500 Hz, 10 blocks, both hypotheses, at 32,768 points | 493 ms budget, 600 ms limit | 40,337,701 engine cycles, 492.88 ms at 81.84 MHz, with 1,853,858 checks against the model and none failed (the run takes about 4,300 CPU seconds, so it is not in CI) | `make acq_search` |
| Peak-to-floor ratio against a NumPy float64 search of the exported snapshot, with code phase and bin | within 1.0 dB, equal | 0.00 dB and 0.01 dB on two PRNs, equal | `make test` (`acq_cold`) |
| Engine cycles of one 32,768-point pass | 32,768 a pass | 32 passes and 364 cycles in a full-size job | `make test` (`acq_full_size`) |
| Heading: pair phase-difference records against the model's value, dual build | equal | equal, every pair record in order; worst 0.0231 cycle from the signal's offset in `heading_pairs` (0.0541 on an earlier tree) and 0.0443 in `heading_pair_move` (limit 0.06) | `make test` (`heading_pair_move`), `make regress` (`heading_pairs`) |
| Decoded navigation bits against the model's Viterbi decoder on the same soft symbols, top level | equal | equal on four channels from 30 to 40 dB-Hz, with two slips and one erased symbol (4 records, depth 1) | `make test` (`fec_bits`) |
| Abort to idle, all 48 channels aborted together while running with records in flight, nothing of an aborted task in memory after its abort | 4,092 cycles (50 µs) | 918 cycles (11.2 µs), on channel 47; no record of an aborted task after its abort | `make test` (`top_abort_all`) |
| Noise-only channels meeting a stage's lock requirement within its dwell, at least 100,000 noise-only dumps through each of pull-in, NH20 search and tracking steps 0 and 1, reset lock settings | none | none (0 of 100, 500, 500 and 500 runs); per decision: code lock 3.2e-3, 1.1e-2, 3.2e-3 and 2.2e-4, and in tracking step 1 frequency lock 1.4e-2 and phase lock 1.2e-1; no NH20 phase decided in 1,000 searches | `make regress` (`idu_noise_locks_reset`) |
| The same at the weak-signal setting of the tracking document | none | none (0 of 34, 500, 167 and 167 runs); in tracking step 1 frequency lock 5.6e-3 and phase lock 9.7e-2 per decision | `make regress` (`idu_noise_locks`) |
| Lock of a satellite of 34 dB-Hz total C/N0 within the dwells, 48 channels, reset lock settings | within the dwell | frequency lock in pull-in after 219 ms median, 419 ms longest (dwell 1,000 ms); NH20 phase after 87 ms median, 99 ms longest (dwell 200 ms); all three locks 379 ms median, 598 ms longest from the start | `make test` (`idu_signal_locks_reset`) |
| Lock of a satellite of 31 dB-Hz total C/N0, 48 channels, weak-signal setting | within the dwell | frequency lock after 1,124 ms median, 2,426 ms longest (dwell 3,000 ms); NH20 phase after 88 ms median, 176 ms longest; all three locks 1,406 ms median, 2,621 ms longest from the start; 30 dB-Hz does not lock | `make test` (`idu_signal_locks`) |
| Kalman tracking across a change of coherent length from 1 ms to 20 ms and back, lowest smoothed phase lock | 0.8 | 0.907, 0.977 and 0.926 in the three segments | `make test` (`loop_kalman_length`) |
| Reacquisition start wait, loop fault just after the commit of tracking step 1 was armed, reset stage registers | 61 ms computed, 65 ms reset start lead | 60.0 ms, start not refused | `make test` (`seq_start_lead`) |
| Sequencer cascade from handoff to a 10 Hz pilot PLL at 20 ms, each stage on its own gain set | all three locks | all three lock flags on every 20 ms packet from the second on, both channels; dumps, packets and rate writes bit-exact | `make regress` (`cascade_track`), `make test` (`cascade_track_short`, two 20 ms packets) |
| Mean C/N0 reading against the estimator's expectation for the front-end model's satellites, 1 ms pilot, open loop | within the derived tolerance | 35 dB-Hz: 31.71 against 31.38 dB-Hz (±2.01); 42 dB-Hz: 38.31 against 38.35 (±1.51); 50 dB-Hz: 46.66 against 46.67 (±1.63); mean offset +0.11 dB (±1.15) | `make regress` (`top_cn0_truth`) |
| Viterbi steps per second, traceback depth 64 (48 channels at 50 bps need 2,400) | 2,400 | 478,596 (171 cycles a step) | `make test` (`fec_throughput48`) |
| Correlator invariants at one slice (`chp_corr`, four channels) | proved | all three proved unbounded (four tasks) | `make formal` |
| Snapshot memory with one owner at a time, freed by the owner's soft reset (`chp_snapshot`, 20 samples) | proved | proved unbounded; the whole target in 1 min 50 s on a loaded machine | `make formal` |
| Mutants, one-line faults drawn across the units | every one killed, at most two waived | 43 rows (42 drawn, and row 51 in the snapshot's interrupt cause): 40 killed, 2 waived as equivalent (rows 25 and 43) and 1 equivalent beyond the two waivers, listed as a known issue (row 49), in a full run on a clean clone of this tree | `make mutants` |
| RTL line and branch points hit, over `rtl/`, by the 17 testbenches that count line points (`doc/verification.rst`) | 90 % in every unit and in total | 97.5 % of lines and 97.1 % of branches in total, every unit at 92.0 % or more (`dma` branches lowest, `loop` lines 95.2 %) | `make coverage` |
| Cover points of the test plan (`doc/verification.rst`) hit | every one of 18 | 18 of 18 | `make coverage` |
| Standard cells of the FFT alone (`chp_acq_fft`), 32,768 points, in the flow's synthesis | 25,000 (its share of 60,000 for `chp_acq`) | 118,342 and 9,451 flops; 62,893 flattened with Yosys's default mapping, which gives about half the flow's cells (`doc/physical.rst`) | `make synth_unit UNIT=chp_acq`, `make fft_area` |
| Yosys time of the full-size synthesis (`chp_l5_top`, 12 slices) | 1 h | 15 min 0 s (907 CPU seconds, 1.7 GB) with `SYN_CORES=2`, beside the dual build's run; the whole target took 19 min | `make synth` |
| Setup at the slow corner after `repair_design`, without wires, full size | no negative slack | met, worst slack +1.461 ns (into the DMA's record tags), total negative slack 0 | `make synth` |
| Units within their standard-cell budgets at full size | every unit | 4 of 11; 1,096,095 standard cells in all (`doc/physical.rst`) | `make synth` |
| Dual build at full size (`chp_l5_dual_top`, 12 slices): standard cells, and setup at the slow corner after `repair_design` without wires | no negative slack | 1,142,889 cells and 137 macros; met, worst slack +1.348 ns (into the DMA's record tags), total negative slack 0; Yosys took 15 min 23 s | `make synth SYNTH_TOP=chp_l5_dual_top` |
| Paths from `rst_n` and `time_mark` to the first flop of their synchronizers, both builds | one clock period (`syn/constraint.sdc`) | met, slack 12.018 ns and 11.829 ns (single), 12.018 ns and 11.831 ns (dual) | `make synth` |
| Standard cells of `chp_dma` at full size | 15,000 | 28,178, with the deadline mover and the slave marks (24,982 before) | `make synth_unit UNIT=chp_dma` |
| Standard cells of `chp_loop` with the Kalman program at full size | 50,000 | 55,641 (7,268 flops) with one order-FIFO place per channel, the record spacing and the stop rule, against 55,744 for the same flow on the tree before them (the count moves by about 200 cells between runs) | `make synth_unit UNIT=chp_loop` |
| Standard cells of `chp_idu` at full size | 40,000 | 90,868, with the CORDIC on eight stages passed twice (98,201 before) | `make synth_unit UNIT=chp_idu` |
| Standard cells of `chp_acq` at full size | 60,000 | 174,129, of which 118,342 in the FFT (173,175 before the FFT's scaling bits were trimmed, with the same multiplier body mapped 97 cells larger) | `make synth_unit UNIT=chp_acq` |
| Standard cells of one correlator slice | about 20,000 | 36,307 | `make synth_unit UNIT=chp_corr_slice` |
| Standard cells of `chp_regs` at full size | 15,000 | 24,878 | `make synth_unit UNIT=chp_regs` |
| Standard cells of `chp_seq` at full size | 15,000 | 15,773, with the registered decision (15,611 for the same flow on the tree before it; the count moves by about 100 cells between runs of the same RTL) | `make synth_unit UNIT=chp_seq` |
| Synthesized netlist of the one-slice top: control outputs after reset from unknown values (Icarus), and `top_regs_reset` (Verilator) | every control output known; test passes | every control output known for 400 cycles; 271 accesses checked, passes | `make netlist` |
| Layout of `chp_timebase` at full size: routed, router DRC, setup and hold at the slow and fast corners | all nets routed, no violation, no negative slack | 9,270 cells, 0 unrouted, 0 violations, setup +0.642 ns slow and +1.588 ns fast, hold +0.339 ns slow and +0.194 ns fast | `make pnr_unit UNIT=chp_timebase` |
| Layout of `chp_fe` at full size: routed, router DRC, setup and hold at the slow and fast corners | all nets routed, no violation, no negative slack | 8,315 cells, 0 unrouted, 0 violations, setup +0.611 ns slow and +1.918 ns fast, hold +0.455 ns slow and +0.180 ns fast | `make pnr_unit UNIT=chp_fe` |
| Layout of `chp_fec` at full size, second run: routed, router DRC, setup and hold at the slow and fast corners | all nets routed, no violation, no negative slack | 26,126 cells, 0 unrouted, 0 violations, setup −0.516 ns slow and +1.477 ns fast, hold −0.050 ns slow and −0.063 ns fast (missed) | `make pnr_unit UNIT=chp_fec` |

The C/N0 estimate reads the pilot alone. For a satellite whose data and pilot carry equal power, as in
the front-end model, it therefore reads 3.01 dB below the satellite's total C/N0, and the front end
and correlator take off a little more: about 0.13 dB of 4-bit quantization at the gain codes the loop
settles at (5 and 6), 0.06 dB of the 16-entry carrier table, and 0 to 1.25 dB of sample phase, because
each replica is the code averaged over half a chip while the model samples the chips at points (0.10 to
0.45 dB over the sweeps of code phase in `top_cn0_truth`). The estimator itself, with ten 1 ms dumps a
block and no smoothing, reads about 0.1 dB low at 31 dB-Hz and 0.2 dB high at 38 and 46 dB-Hz of
pilot after these losses, from a Monte Carlo run of its integer steps. A 50 dB-Hz satellite of the
model therefore reads about 46.5 dB-Hz, and the design's readings agree with the tracking document's
formula within the tolerance above.

Not measured in this release: a completed layout of the other units (`make pnr`, see Known issues).

## Known issues

No test is listed in `dv/known_issues.txt`. It holds one mutant row, which is reported by
`make mutants` without failing it:

- Row 49 (`chp_idu_wipe.sv`, a cast to 28 bits instead of 30) survives `idu_random`. The prompt sum
  is already 28 bits wide and signed, so the assignment's sign extension gives the same value, and
  eqy proved the mutant equivalent (smtbmc, depth 2, on a copy). Rows 25 and 43 already use the two
  waivers that the requirements allow, so the mutant check is unmet by this third equivalent row.

Targets missed:

- Layout. `make pnr` lays out every unit of `chp_core` as its own top, and the IDU as twelve
  submodules at full size (`doc/physical.rst`). The time base and the front end have completed the
  flow and pass every check (9,270 and 8,315 cells, worst setup +0.642 and +0.611 ns slow, worst
  hold +0.194 and +0.180 ns fast, no router violation, no unrouted net). Three units are listed
  after two attempts each. The snapshot memory is routed with no violation and no unrouted net but
  misses setup by 1.032 ns and hold by 0.393 ns at the slow corner and hold by 0.137 ns at the fast
  corner, on paths from input ports through hold delay cells and into its SRAM macros. The FEC unit,
  on its second run (40 µm macro halo), is routed with no violation and no unrouted net (26,126
  cells) but misses setup by 0.516 ns at the slow corner, from the input `csr.soft_reset` into a
  FIFO macro, and hold by 0.050 and 0.063 ns slow and fast, into its survivor macros. Both figures
  come from the RTL before the FEC unit registered its soft reset and the snapshot memory its window
  inputs. On this release's RTL the snapshot memory stopped in global routing twice (24,575 and
  262 overflowed tracks, at 20 and 40 µm macro halos), and the FEC unit's second run, which skips the
  repair after global routing because `repair_design` stopped the router (`GRT-0183`), was in
  detailed routing when this release was made. The DMA's
  first run stopped in global routing on congestion, and its second run (20 % utilization) stopped
  in clock tree synthesis when hold repair reached the flow's buffer limit with 7,304 buffers and
  −1.057 ns left on landing registers fed from input ports. The hold misses come from the unit
  constraints, which count the minimum input delay from the ideal clock edge while the flops see
  the clock tree's delay of about 1 to 1.5 ns, so every flop fed straight from a port needs delay
  cells. The register file's first run stopped in global routing on congestion (24,034 overflowed
  tracks) and its second run (20 % utilization) had not completed. The other units have not
  completed the flow, so the layout checks of the requirements are unmet. The IDU's own logic
  (5,643 cells) and the paths between its submodules are not covered by any layout run.
- Area is over the plan's budgets in seven units, five of them after two or more attempts each.
  `make synth` of this release's RTL gives 1,096,095 standard cells in the single build, with the
  correlator at 662,335 against 260,000, `chp_acq` at 175,587 against 60,000, the IDU at 95,719
  against 40,000, the loop engine at 55,119 against 50,000, `chp_dma` at 28,708 (37,766 in the dual
  build) and `chp_regs` at 25,014 against 15,000 each, and the sequencer at 15,745 against 15,000
  (`doc/physical.rst`). The DMA grew by its deadline mover and slave marks, and the sequencer by its
  registered decision. One correlator slice gives 36,307
  cells in `make synth_unit UNIT=chp_corr_slice` against about 20,000, and the FFT 118,342 in the
  flow's synthesis against its share of 25,000 (62,893 in `make fft_area`, whose default Yosys
  mapping gives about half the flow's cells). The IDU's CORDIC now shares its stages, and the loop
  engine's handoff unit, control and queue were cut, but neither reaches its budget. The loop's
  register block keeps 1,248 bits of global parameters in flops, because the sequencer reads them
  in the cycle it issues an instruction.
- Three correlator arrays stay in flops against the plan's storage rule: the dump registers
  (48 × 512 bits), the latch registers (48 × 230) and the slices' working copies of the slot RAM
  (21,888 bits at full size). Every slice processes the same slot index in a cycle, so twelve dumps,
  twelve latches or twelve reads of the run settings can fall in one cycle, and each RAM arrangement
  that provides that bandwidth costs more area than the flops (`doc/correlator.rst`, Storage). The
  register file keeps 46 bits of commit state a channel in flops for the same reason (up to 18
  channels updated in one cycle).

Known weaknesses:

- The IDU's CORDIC passes every operation twice through eight stages (8,867 cells against 14,301
  unrolled) with a result latency of 20 cycles. It refuses an operation in the cycle one returns to
  its first stage, so the job schedule never issues two operations 8 cycles apart, which leaves no
  spare cycle in the DLL chain (the checker asserts the rule). The integration sums share eight
  adders over window cycles 5 to 8, and the checker asserts that neither the job hand-off nor the
  state write reads a partial sum.
- A narrow search request whose channel stops waiting for it is cancelled, and the acquisition
  engine is free 4 cycles later (`acq_request_cancel`). An answer that was already being reported
  when the cancel arrived still reaches the sequencer and is dropped with `SeqStatus.ResultDropped`.
  After an acquisition soft reset, the sequencer still counts the dropped request as running until
  the channel's timeout or a host result, and the cancel it then sends is ignored. The drop of an
  offered request while another channel's request runs is checked only at the top level
  (`top_search_cancel`). A start that queues behind a commit held for an NH20 boundary and whose
  start sample passes meanwhile is refused by the correlator array, and the channel then times out
  of pull-in into loss. `SeqStartLead` must cover such holds, as the sequencer document gives, and
  nothing in the hardware checks it (`top_search_tag` waits out the release's held word for this
  reason).
- The heading checks have little margin on some noise draws. On an earlier tree of this release,
  whose testbench drew other noise, `heading_pairs` gave a worst pair error of 0.0541 cycle against
  its limit of 0.06, on pair 2/3 a few ms after the pairing commit while channel 2 was still in FLL
  pull-in, and `heading_pair_move` gave 0.0443. The last `make regress` gave 0.0231.
- In `cascade_loss` the reacquisition from the anchor started 0.216 chip and 35.2 Hz off on an
  earlier tree of this release, more than the 25 Hz handoff budget that the loop document sets for
  search results, and 0.248 chip and 22.8 Hz off in the last `make regress`. Nothing checks an
  anchor's error against a budget.
- The reset lock settings lock satellites of 34 dB-Hz of total C/N0 or more. Weaker ones need the
  weak-signal setting of the tracking document, which locks 31 dB-Hz total after 1.4 s median and
  2.6 s longest, with a thin margin in the 3 s pull-in dwell, and does not lock 30 dB-Hz
  (`idu_signal_locks`). Its phase-lock figures come from a unit test that holds the carrier phase,
  so they leave out the jitter of a real loop. The first C/N0 block after a start is not smoothed, so
  noise passes the code lock threshold in about 2 % of first blocks, which is why the per-decision
  code-lock rates of the noise runs are not zero (no stage requires code lock alone).
- The reset `SeqStartLead` of 65 ms covers the worst reacquisition wait of 61 ms at the reset stage
  registers (sequencer document, `seq_start_lead` measures 60.0 ms), and it makes every
  reacquisition start 20 ms later than a lead of 45 ms would. The IDU's NH20 search still decides
  just after the correlator's NH20 boundary, so a tracking step 0 that changes the coherent length
  would again lose one NH20 period.
- A PLL job spreads its proportional term over the wait and the next interval when it sees a change
  of coherent length (loop document, Proportional term at a change of length), but the DLL's
  `D1 * ed` is not spread, so the last job before a change from 1 ms to 20 ms applies its code
  correction for up to 39 times the interval it was sized for, and the frequency integrator's step
  `T * a'` leaves out the wait (0.2 Hz at 20 Hz/s and a 10 ms wait). A change that the job does not
  see is not spread. `retune_pll_length` held all three locks through both changes on seeds 2112,
  2113 and 2114.
- A change from 20 ms back to 1 ms that does not meet the interval grid cannot use the wait rule,
  because the last 20 ms job runs before the switch. Aligning the correlator's NH20 hold with the
  integration unit's grid would cover it. `retune_kalman_length` holds all three locks through such
  a return. The loop engine's switch-order check (`chp_loop_switch_checker`) skips a boundary whose
  first dump of the new generation is lost to an overrun, and a packet that is taken only after its
  channel's second generation change.
- The global gain sets of the loop engine and the global Kalman parameters are not double-buffered,
  and nothing checks that a set is rewritten only while no stage selects it. A configuration write
  held for a running job's slot can stall the configuration bus for up to one Kalman step (about
  550 cycles). The Kalman prediction spans assume adjoining intervals, so an interval that the IDU
  discards leaves a gap that the span does not include.
- `loop_jitter_short` draws its noise from the generator that the SRAM models' random initial
  contents also use, so a RAM macro added to `tb_loop` moves its 31 dB-Hz point (1.36 dB against its
  limit of 1.0 dB with an order FIFO in a macro, which was therefore not kept). A loop job that waits
  for the 64-cycle record spacing holds its slot, so a configuration write to that slot can stall
  for up to about 60 cycles.
- `make synth_unit` reports no timing, so a path between units, or one inside a unit that only the
  full build times, is seen only by `make synth` (the sequencer and loop engine paths of review row
  TR-27 were found that way).
- `cascade_satellite_off` raises the code lock threshold to 32 dB-Hz, at which the channel does not
  reach code lock in coarse mode, so the lock seen to drop is the frequency lock. Its channel goes
  from the NH20 timeout to loss, a narrow search and its timeout, as the sequencer document gives
  for a channel with no anchor. `top_abort_dump_waiting` relies on the order in which the IDU takes a
  bunch of dumps, which the specification does not state, and fails if no abort meets its dump.
  `acq_blank_capture` checks no commits, and at its gain target noise alone blanks some samples.
- Pair records are not checked by the abort-tag checker, because they carry the task of whichever
  dump completed them. If an abort lands between a retask's stop and its start sample, the records
  after it carry a task number one below the next start (sequencer document). `tb_dma` does not
  check directly that flagged sequencer records are never discarded; the top-level DMA model does.
- The FFT's write-queue credit also counts inverse-pass samples, which never become writes (18
  cycles a full-size job), and the credit path, combinational from three counters into the source's
  issue enable, has not been timed.
- The smallest setup margins after `repair_design` without wires are on the path from the loop
  engine's handoff unit into its multiplier (+0.28 ns in the one-slice build, +0.99 ns in the dual
  build). Hold repair at the unit layouts adds delay cells on inputs, because the constraints count
  the minimum input delay from the ideal clock edge.
- Mutant rows 18, 19 and 21 left the table when their statements were rewritten (a label width, a
  renamed variable). Each was run once from a temporary table and killed, but they are not in the
  table, whose rows are never rewritten.
- Verilator starts a register that directly drives a submodule's output port at zero whatever the
  seed (195 such variables in the two-slice single build), so random initial state does not reach them.
- `tb_loop`, `tb_regs` and `tb_regs_single` keep their test tasks in a class inside the module,
  because Verilator copies a module task into every caller and had turned each testbench into one
  coroutine of up to 201,000 lines. From an empty cache `tb_loop` now builds in 80 CPU seconds with
  line points instead of 813, and `tb_regs` and `tb_regs_single` in 71 and 39 instead of 126 and 91
  (`doc/verification.rst`, Build and mutant cost). Verilator resumes event controls inside class
  methods with its dynamic scheduler, so 13 of the 23 register-file tests draw a different random
  sequence from their seeds than before, with between 14 % fewer and 21 % more checks, while every
  `tb_loop` test prints exactly what it printed before.
- The line ranges that exclude the RAM wrappers' `select_macro` functions in
  `dv/coverage/coverage.vlt` are not checked against the function, so an edit of a wrapper can move
  them.
- The DMA unit testbench does not check `DMA_ABORT_DROPS` against zero after a soft reset when
  aborts are on, because a soft reset keeps the abort marks and a record of a channel aborted before
  it can be dropped after it. The sum over each phase is still checked.
- The flow's memory check is met by splitting every read-only indexed select (the FFT's twiddle
  tables) into multiplexers before the check; written arrays are still checked.
- The specification gives no exact cycle for the IDU's NH20 event or the sequencer's NH20-found
  record, so neither is checked. The reduction of an `NhPhase` of 20 to 31 cannot be reached from
  the ports, because the host's write of word 57 is refused (`top_nh_phase_host`) and an NH20 search
  decides only phases 0 to 19.
- An abort restores the configuration the channel stopped on with one extra copy, so every abort
  takes a turn of the copy engine. The abort of a paired master restores the slave too, and a slave
  aborted alone gets no restore, as the configuration document specifies (`top_abort_pair`,
  `top_abort_slave`).
- Saturation of an amplitude histogram bin is not tested. A bin needs 2^31 ticks (105 s of signal)
  to saturate, and the bins cannot be written, so no test of a reasonable length reaches it.
- The longest tests take up to 9 minutes of CPU (`cascade_loss` 509 s, `cascade_track` 478 s in
  `make regress`; `retune_kalman_length` about 300 s is the longest of `make test`). The runner stops a test after one
  hour of wall time, which only a hung test reaches on this machine, and every test also ends at its
  own cycle watchdog.
- Every record source but the sequencer must keep the spacing that the DMA document gives (Spacing
  of the sources). Within those spacings, and with an AXI slave that keeps up, no record is dropped
  and the sequencer's record is taken within 376 cycles. Time-mark edges must be at least 1,024
  cycles apart, and nothing in the time base enforces it. In the dual build the mover has one cycle
  to spare in a 65-cycle window, and that no region fills is shown by `dma_unit_dual_rates` (the dump
  region peaked at 12 of 16) rather than by the arithmetic, which bounds the single build only. A
  record of a paired slave built before its abort that reached the DMA after the abort's
  acknowledge would be written, because both carry the master's task; no test produces one. The
  sequencer queues up to 64 records and holds each until the DMA is ready, so it loses records only
  when more than 64 wait at once or the DMA is in soft reset (`seq_record_burst`). Abort acknowledgements wait for the record buffer and the
  sequencer's record queue to drain, and can take longer than 50 µs under heavy backpressure. The
  landing registers also keep `chp_dma` over its budget, because a source presents a whole record
  in one cycle (`doc/dma.rst`, Area).
- The loop engine's reference functions for the Kalman and handoff programs are written together with
  their program tables, so the bit-exact tests check the datapath and sequencing but not the choice
  of formulas. Those are checked by the closed-loop jitter, switch and handoff-error runs and by the
  float64 filter of `loop_kalman_length`.
- The FEC pairs symbols on the IDU's NH20 flag alone, so a wrong NH phase shows only in the slip
  counter, and the cited L5 specification section for pair alignment was not read from the document.
- The time base's PPS is checked only by its unit testbench, and the front end's tick timing in
  cycles is not checked at the top level.
- No test checks the interrupt cause of the acquisition engine, the sequencer or the FEC unit. The
  fault of mutant row 51 (a cause held high while any of its enables is set), applied on copies to
  `chp_acq_csr.sv`, `chp_seq_csr.sv` and `chp_fec.sv`, survived `acq_refused`, `seq_registers` and
  `fec_overflow`, and no other testbench reads those causes. The correlator array's test only checks
  that an enabled stale write raises its cause, so a cause held high would pass there too (found by
  reading, not run). At the top level only the register file's and the snapshot's causes are
  compared with `irq` (`top_regs_access`, `top_snapshot_irq`).
- The FLL discriminators are the arctangent forms of the cross and composite dot-product
  discriminators, and the lock detectors are smoothed variants of the standard ones (see
  `doc/tracking.rst`).
- The code table in `dv/tests/cases` holds PRN 1 to 10 only.
- The handoff's 0.375-chip code bound for a search of the engine's own snapshot (loop document,
  Error budget) was worked out on a NumPy model of the chain, not simulated. `top_search_handoff`
  checks a code epoch in the middle of a half-chip step only, and the acquisition tests accept the
  sample below or above the documented q where two samples tie.
- The abort tag checker forgets an ended task at the 256th abort since its start. If an abort meets
  a retask whose start sample has not come, the start after 256 aborts carries the old number plus
  one, so a stale item of the ended task after that start would go unseen. No test builds it.
- The tracking model of the integration unit applies an abort when the correlator reports it done,
  while the unit takes it at a later cycle that the ports do not show. With coherent intervals over
  1 ms, a paired slave's dump in that gap could complete an interval in the design and not in the
  model. The pair tests use 1 ms intervals.
- The tracking scoreboard keeps the cycle of each channel's dumps by epoch and never forgets it, so
  the latency of a late rate write of a retasked task could be measured from a newer dump at the
  same epoch. No check reads a stale entry, because the new dump overwrites it first.
- The retuning scoreboard compares generations as a signed 8-bit difference, so it would misjudge
  a free channel after 128 or more generations. No retuning test gets there.
- The last `.ci/run` cost 10,512 CPU seconds on two cores of an idle 2.0 GHz machine, over the
  9,000 aimed at. Its 89 min 14 s of wall time fits the 120 minutes but is three times the half
  hour aimed at (see Using it).
- In simulation, `dump_consumed_in_order` keeps the strict order only within the correlator
  document's drain bound, so a sink that keeps a dump waiting more than 29 cycles excuses the dumps
  it affects. The proofs keep the strict invariant.
- A sequencer start on a running channel whose start sample passes while it waits for an NH20
  boundary stops the old task. The commit completes, but the sequencer waits for the start until the
  stage's timeout.
- A narrow search request picks its carrier from the anchor's valid flag when it is decided, and
  reads the anchor's frequency word one cycle later when it is issued. An anchor that became valid
  between the two would give a stale word. Anchors are written within cycles of their dump and a
  narrow search comes at least a millisecond after a loss, so no test reaches it.

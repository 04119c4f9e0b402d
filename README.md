# Didsbury-GNSS

Didsbury-GNSS is a multi-constellation, dual-frequency GNSS acquisition and
tracking subsystem written in SystemVerilog. It takes up to four complex
sample streams, from an RF port in the sample clock domain or from a playback
port, tracks up to 128 channels with six complex correlators each, and
searches up to 32 codes over up to 64 Doppler bins with FFT correlation. The
carrier and code loops close in hardware. Measurement, marker, symbol, search,
verification and error records go to host memory through an AXI4 master, and
an AXI4-Lite slave holds the registers. The core clock is 327.36 MHz and the
sample clock 81.84 MHz. The reference flow is ASAP7.

The block is specified in `doc/interface.rst`. The C register header is
`include/dgn_regs.h`, written by hand from the register package and checked
against it by `make lint`.

## Block diagram

```
        sample clock | core clock
                     |
 RF port --> regs ---+--> CDC FIFOs --+
 o_pps <-- 1PPS  ----+                +--> stream datapath x4 --> sample ring
 playback port ------+----------------+    blanking, histograms,  163 blocks
                     |                     mixer, decimator,      per stream
                     |                     requantizer               |
                     |      scheduler and context store              +-----------+
                     |         | dispatch       ^ write-back         v           v
                     |         v                |          correlator lanes x4   acquisition input
                     |      correlator lanes x4 +--- code memory  codegen, NCOs, resampler, snapshot,
                     |         | dumps, tick latches  |          six taps        replica
                     |         v                      +-------------------+      |
                     |      event queue --> lock unit --> loop processor  |      v
                     |                        |    |          | results   |   FFT engine
                     |                        |    v          v to sched  |   forward and inverse
                     |                 symbols|  time base                |   pipelines, cache
                     |                        v    v measurements         |      |
                     |                     host interface <-- detector <---------+
 AXI4-Lite slave ----+-------------------> registers,         records
 o_irq <-------------+                     command queue ---> AXI4 master, record rings
```

## Features

The features below are built and exercised by the tests in `make test`.

| Unit | Features |
|---|---|
| Front end | RF input with one CDC FIFO per stream and a four-phase clear handshake in every synchronizer, playback port with backpressure, 48-bit input index, reset offset recording, pulse blanking with pre and post extension and a blanked-sample count, magnitude and sign histograms double-buffered per window, per-stream NCO mixer, decimation by 1, 2, 4 or 8, requantizer, all computing with the converter levels 2x + 1 of the codes |
| Sample ring | 163 blocks of 1,024 samples per stream (160 usable), six-slot bank schedule, lane prefetch, acquisition read slot, overrun check at dispatch and at every read |
| Code generator | Gold codes from two LFSRs of up to 14 stages, memory codes, secondary codes up to 1,024 chips, sine and cosine BOC, noise tap sequence, data/pilot pairs |
| Correlator lanes | Four lanes at four samples per clock, 32-bit carrier and code NCOs, 3-bit phase table, six complex taps with two spacings, dumps on any sample, pair-mode data dumps, tick latches, two context sets |
| Scheduler | Block-serial dispatch, context and configuration store, command queue (configure, start, stop, NCO write, readback), START range and code memory checks, loop-result interlock with the half-cycle carrier step applied at dispatch, release point shared with acquisition, utilization counters |
| Acquisition input | Job registers and code table of 32 codes, checks with refusal reasons, ring reader with overrun and stop detection, center-frequency mixer, NCO-controlled integrate-and-dump resampler, 8-bit requantizer, 65,536-point snapshot, search and verification blocks in place or captured afresh, streamed capture of blocks larger than the snapshot in groups of up to 3 FFT_MAX / N bins that share each block, with the group reduced when a block is too short for the engine, half-bin premix, half-block split, LFSR and memory-code replicas with BOC |
| FFT engine | Forward and inverse 4-parallel radix-2^2 pipelines from 1,024 to 8,192 points, full and half scaling per pass, block floating point with one exponent per pass, signal spectra in banks read at any rotation, four-entry code-spectrum cache with least-recently-used replacement, half-block sum and difference passes, search and dwell sequencer |
| Detector | Cell powers at four per clock, noncoherent accumulation of up to 255 blocks with exponent alignment in one-port banks, half-block maximum, peak, second peak outside a circular exclusion, noise floor, threshold and ratio compare without division, 32-entry candidate queue, three-bin verification dwells with interpolated Doppler, search and verification records |
| Lock unit | Phase-lock indicator, frequency lock, cycle slips, loss-of-lock detection, M2M4 C/N0, bit sync, secondary-code sync in the background with the events of the searching channel deferred so that other channels pass, index corrections kept pending until the scheduler reports the dispatch that applies them, carried again after an NCO write lost them and applied to tick latches taken before they reached the context, START and CONFIGURE of a channel with held dumps kept in a store of eight without holding the command queue, symbol records |
| Loop processor | Costas and atan2 PLL, FLL cross-product, early-minus-late power DLL normalized by a noise-corrected prompt power, bump-jump, half-cycle check on leaving the two-quadrant PLL, FLL-assisted PLL of order 2 or 3, DLL of order 1 or 2, coefficients computed in hardware, pull-in stages, return to FLL-assisted pull-in on loss of lock |
| Time base | Receiver ticks with the period and phase taken at enable and each channel's next tick derived after START, tick enable and stream start, measurement records, epoch markers with missing and excluded masks, markers that wait for the latch of a channel stopped while its latch is still in the event queue, 1PPS on the sample clock aligned through the recorded index offset |
| Host interface | AXI4-Lite registers with an acquisition register window, eight-entry command queue, AXI4 record writer with three rings, producer-index write-back, a drained flag per disabled ring (R_STATUS.IDLE), interrupts |

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL, one folder per unit, with the file lists `rtl/dgn.f` and `rtl/<unit>/<unit>.f` |
| `dv/unit/` | Unit testbenches |
| `dv/top/`, `dv/model/` | Top-level Verilator harness and tests, transaction-level and double-precision models |
| `dv/formal/`, `dv/coverage/`, `dv/mutants/` | SymbiYosys proofs, coverage and the mutant table |
| `dv/gate/` | Gate-level simulation: unit netlist wrappers, the reset testbench of the whole netlist and the netlist build of the top |
| `doc/` | Specification, design review record, and the proof, coverage and mutation reports |
| `syn/` | OpenROAD flow settings and constraints for ASAP7 |
| `include/` | C register header |
| `scripts/` | File-list, elaboration, build, synthesis report, twiddle table and mutation scripts |

## Running

The test command, which CI runs through `.ci/run`, is

```
make lint test coverage elab
```

`make lint` runs Verilator `-Wall` and slang on the default build and on both
ends of every parameter. `make test` runs every unit and top-level test on
models built with coverage counters and ends with a line `N passed, N failed`,
then with the processor time of the test runs and of the model builds, each
split into unit and top level. Tests named in `dv/known_issues.txt` are
reported but do not fail the target. `make coverage` checks the coverage data
of that run (below). `make elab` reads the whole design in Yosys and fails on
any latch, combinational loop, undriven or multiply driven net. Every
top-level build binds the checker `dgn_top_check` (`dv/top/dgn_top_bind.sv`)
and the command queue checker of the proofs
(`dv/formal/dgn_host_cmdq_bind.sv`), so every top-level test also checks the
cross-unit rules, both AXI ports and the command queue.

`.ci/run` installs the packages the build needs, checks the tools, and runs
`make lint`, `make test`, `make coverage`, `make elab`, `make formal-ci` (the
proofs that finish within minutes) and `make mutants-ci` (the fixed list of
mutant rows below), each as a timed step. Its budget is 90 minutes with the
whole script pinned to two cores (`taskset -c 0,1 bash .ci/run` on a clean
clone with an empty `HOME`), and it aims at 30 minutes on eight cores.

`.ci/run` was timed on a clean clone of 7846159 with an empty `HOME`,
pinned to cores 0 and 1 (`taskset -c 0,1`) of the eight-core development
machine while layouts ran on the other six. It passed in 5,328 s (88.8
minutes): `make lint` 40 s, `make test` 3,942 s (378 passed, and
`model_accuracy_dll` failed as listed), `make coverage` 15 s, `make elab`
32 s, `make formal-ci` 132 s and `make mutants-ci` 1,162 s.

### Coverage in CI

The instrumented run is the test run. Every model that `make test` builds,
unit models and top-level builds alike, is compiled with
`--coverage-line --coverage-user` (`COV_FLAGS` in the Makefile), and every
run writes its own data file, `build/coverage/data/<test>.dat`, with the
top-level harness's functional cover points in `<test>.cover`. `make test`
empties that folder first and lists every test of the run with its exit code
in `results.txt`. `make coverage` builds and runs nothing: it merges the data
with `verilator_coverage`, and `dv/coverage/coverage.py` reads the merged
data and lcov file to check that every unit (a folder of `rtl/`) has 90% of
its lines and of its branches after the exclusions of
`dv/coverage/exclusions.txt`, that every cover point of
`dv/coverage/points.txt` is hit or waived with its reason in
`points_waived.txt`, and that every exclusion still matches its line. It
fails on missing data, a test of `make test` without its data file, an
unparsed line or a stale exclusion, and after a partial `make test` (a `T=`
list) it prints the figures of that part, says that the run was partial and
fails. A failing test still fails `make test`. The method and the last
figures are in the coverage document (`doc/coverage.rst`).

Toggle coverage is left out of CI. It is not part of the requirement's
figure, and the line counters alone make the top-level tests about 1.8 times
as long. In runs side by side on an otherwise idle machine the counters took
`sched_full_load` from 51 s to 82 s of processor time, `fft_engine_rate`
from 23 s to 29 s, `top_multi` from 17 s to 30 s and `top_acq_rate` from
35 s to 62 s. Built afresh with an empty ccache on a loaded machine, the 56
models of `make test` took 2,443 s of processor time without counters and
2,869 s with them, the default top level 302 s and 411 s. The twiddle ROM of
the FFT, a generated constant table whose entries the twiddle tests check
against its generator, carries no counters (`dv/coverage/coverage.vlt`):
with a counter in each of its case arms Verilator no longer turns the case
into a table, and the default top level then took 596 s to build, the
forward FFT pipeline model 75 s instead of 31 s, and `fft_engine_rate` 42 s
to run.

### Mutants in CI

`make mutants` runs every row of the mutant table (`dv/mutants/table.tsv`).
`make mutants-ci` runs the fixed list of `dv/mutants/ci_rows.txt`, 122 of the
160 rows, because the 143 rows of the unit tests took 1,970 s of processor
time in one run with the coverage builds, about 16 minutes on two cores,
where `make mutants-ci` has about 12. The list holds every row of the first
draw (m001 to m048), at least two rows of every unit with at least half of
each unit's rows in control logic, two of the top-level checker's rows
(m306 and m307) and the rows added after them, 1,358 s of processor time in
that run. The list names each row left out with its reason: the eleven other
top-level rows, each of which builds the top level again (85 s to 150 s),
the survivors proved equivalent, rows of 20 s or more outside the first
draw, further rows of tests that keep two, and m109, which survives with the
coverage counters because `codegen_wrap` reaches its fault only from some
seeds (Mutation Testing). Every run of `scripts/mutants.py run` writes each
row's result, the commit it ran on, the day and its processor seconds to
`dv/mutants/results.tsv`, which keeps the last entry of every row, and ends
with the processor time of the rows' builds and runs.

### Speed-ups

Every model is compiled through ccache (Debian package `ccache`, installed
by `.ci/run`). `make test` builds the unit models whose tests decide the rows
of `make mutants-ci` as the rows build them, without module inlining or
Verilator's DFG pass and at `-O1`, and `make mutants-ci` uses those models as
its unmutated builds, so a mutant compiles only the files of the module that
it changes, coverage counters included. A test that passed in the last
`make test` is not run again as the unmutated run of its rows, unless a file
of `rtl/`, `dv/` or `scripts/` has changed since. The testbenches of the det,
host, lock, scheduler and time base models are compiled at `-O0`, each precompiled
header is built ahead of its model with a checksum that ccache reads in place
of the header, the Verilator run-time objects are compiled once at `-O3`, the
top-level checker counts owed results only for the channels of the clock's
dumps, and the harness holds its inputs over the falling edge. A row's copy
and build are deleted once it is decided, and its log is kept.
`scripts/mutants.py run` places every row again by its line history before a
run and fails on a row that it cannot place, and `scripts/mutants.py reline`
writes the new line numbers into the table. `make mutants MUTANT_ROWS="m300
m301"` runs chosen rows. The 30 unit models whose compile and tests
together take less processor time at `-O0` are compiled at `-O0`
(`VERILATOR_QUICK` in the Makefile), and five whose tests ran up to nine
times as long at `-O0` are compiled at `-O1` (`VERILATOR_MID`).

`make test` starts the tests that took the most processor time first, in the
order kept in `dv/test_times.txt`, so the last tests to start are short. Each
result line gives the test's wall and processor seconds. After a full run,
`make test-times` writes the new times into that file and keeps the earlier
times of tests that did not run. A test without a time starts first.

### Long tests

No test leaves CI silently. A test moved out of `make test` goes to
`make test-long`, which is run in full before a release, and is named in the
table below with the reason and its last result. The acquisition rate
(`top_acq_rate`) and the short accuracy runs (`model_accuracy`,
`model_accuracy_pll` and `model_accuracy_dll`) stay in
`make test`.

| Test | Reason | Last result |
|---|---|---|
| `top_capacity` | 64 channels at 40.92 Msps for 20 ms of simulated time | passed on a032646, 647 s of processor time with the coverage counters |
| `top_r1` | full load, 16 channel-samples per clock for 20 ms | passed on a032646, 657 s of processor time with the coverage counters |
| `top_rf_live` | live RF input through the CDC FIFOs at 81.84 Msps, 2.3 million core clocks | passed on a032646, 237 s of processor time with the coverage counters |
| `top_acq_s5_live` | review case S5 on the live RF port: 32 codes over 21 bins, N = 4,096, K = 16, 16.7 million core clocks | passed on a032646, 1,674 s of processor time with the coverage counters |
| `top_accuracy` | 2 x 1,500 ms at 4.092 Msps, about 12 minutes of processor time | passed on 8b9ab5e with the level datapath, about 27 minutes of processor time with the coverage counters |
| `top_tick5` | Channel 3, started with ticks disabled, takes its next tick when ticks are enabled and latches each of six ticks with channel 6, so every marker counts two records and names no channel missing or excluded, and LAST_MARKED names each tick in turn. Six ticks at the shortest tick period of 524,288 instants take 2.7 million clocks | passed on e4ef98a, with the coverage counters |
| `top_blank` | One satellite on two streams meets a pulse train from 150 ms on. The channel on the blanked stream keeps phase lock at ticks 1 and 2 and the other loses it, and BLANK_COUNT is checked against the model. Three ticks take 1.64 million instants. Blanking stays in `make test` through `top_blank_rf` and `top_blank_edge` | passed on a032646, 176 s of processor time with the coverage counters |
| `top_pair_boc` | BOC(1,1) sine and cosine pairs with 4,092-chip memory codes, one with bump-jump, and a secondary sync declared in the second 32-sign window. The fifth tick, after the sync, comes at 2.25 million instants. BOC codes stay in `make test` through `top_boc_codes`, secondary sync through `top_r5_r9_sync_pending_pilot_half` and `top_lol_fade_step_pilot` | passed on a032646, 229 s of processor time with the coverage counters |
| `top_acq_stream` | Streamed searches of two codes of seven bins in groups of six with K = 17 at N = 4,096, two streamed dwells, a half-block streamed search and the refusal of a dwell that cannot keep up, at the live rate of one instant every four clocks: 1.8 million clocks. The streamed dwell stays in `make test` through `top_acq_dwell_streamed`, and a streamed search through `top_acq_overrun` and the acquisition unit tests | passed on a032646, 233 s of processor time with the coverage counters |

### Other targets

The targets below are run by hand and are not part of `.ci/run`.

| Target | What it does |
|---|---|
| `make test-long` | the long tests above, in full before a release |
| `make mutants` | every row of the mutant table, the top-level rows included |
| `make mutants-equiv` | equivalence proofs and miters of the surviving rows |
| `make formal` | every SymbiYosys proof, the long ones included |
| `make accuracy-pooled` | pooled PLL and DLL jitter and bias of the bit-exact model at both sample rates |
| `make accuracy-sweep` | code bias and jitter of the model against sample rate, Doppler and spacing |
| `make accuracy-sweep-pooled` | the conditions of `make accuracy-sweep` pooled over 120 windows each (`ACC_SWEEP_WINDOWS`) |
| `make synth`, `make synth-unit UNIT=<unit>`, `make synth-lines UNIT=<unit>`, `make synth-ports UNIT=<unit>` | ASAP7 synthesis and timing, generic gates by source section, and the combinational port-to-port paths of a unit |
| `make pnr` | ASAP7 place and route of every unit in turn, at reduced size for a unit past 40,000 cells whose parameters make it smaller, failing if any unit misses; `make pnr UNIT=<unit>` for one unit, with slack at both corners, DRC count, unconstrained endpoints and area (`syn/README.md` section 5) |
| `make gate-units` | the unit tests of the time base and event queue on their synthesized netlists, and on their routed netlists where present, in Icarus Verilog (`make gate-<unit>` for one unit) |
| `make gate-reset` | the netlist of `make synth` from unknown state through both resets, with every control output checked and the ID register read, in Icarus Verilog |
| `make gate-reset-host` | the host interface netlist from unknown state through reset, with its handshake outputs checked and the ID register read, in Icarus Verilog |
| `make gate-top` | the single-channel test `gate_channel` on the default build with the netlists of the time base, event queue, code memory, front end and host interface in place of their RTL, in Verilator |
| `make test-powerup-sweep` | the tracking power-up test with initial-state seeds 5 to 40, the idle power-up test from seeds 9, 17, 25 and 33, and the reset tests with seeds 2 to 5 |

### Clock domain crossings

No CDC tool was run. The requirement puts home-made CDC tools out of scope,
so the structural check `scripts/cdc.py`, its deliberate faults
`scripts/cdc_faults.py` and their targets `make cdc` and `make cdc-faults`
were removed. The crossings rest on the synchronizer wrappers of
`rtl/common` (`dgn_sync2`, `dgn_pulse_sync`, `dgn_hs_sync`, `dgn_clear_hs`
and `dgn_async_fifo`), through which alone the two clock domains meet; on
their proofs (`make formal`, the asynchronous FIFO with free and spaced
resets, in the formal proofs document); on simulations with the
synchronizers' simulated jitter (`+dgn_sync_jitter`) in the unit tests of
the wrappers and in the top-level power-up and reset tests; and on the layout
constraints (`syn/constraint.sdc`), which declare the core and sample clocks
asynchronous and so cut every crossing, without a maximum delay on the
multi-bit synchronizer paths.

The source of `dgn_pulse_sync` pulses for one clock, and only while
`o_src_busy` is low. `o_src_busy` is high from the clock after a pulse until
the destination's echo has come back, each such pulse gives one destination
pulse of one clock, and a reset of either side delivers a pulse in flight at
most once. No crossing of the block instantiates it, and its unit tests
and proofs exercise it alone.

## Measured results

The figures below were measured by the make target named in each row. The
requirement's targets are given beside them unchanged.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Acquisition | 3.6 cells per clock, 32 codes, 21 bins, 1 ms, N = 4,096, K = 1 | 3.974 cells per clock, 692,630 clocks counted by the harness from the playback port's acceptance of the last search sample to the write response of the last record (ACQ_CYCLES 692,334), verification off. With eight candidates verified (review R4): 3.815 cells per clock, 721,474 clocks (ACQ_CYCLES 721,176) | `make test T=top_acq_rate`, `make test T=top_acq_r4` |
| FFT engine pass rate | 4,096 cells per 1,024-clock pass | 4.000 cells per clock over 672 passes, spectra kept; 3.996 with spectra recomputed (K = 16) | `make test T=fft_engine_rate` |
| Detector rate | four cells per clock | 688,128 beats in 688,128 clocks at N = 4,096 | `make test T=det_rate` |
| FFT correlation against double precision | 30 dB SQNR at every size (specification) | at least 41.3 dB at N = 1,024 to 4,096 and 32.6 dB at 8,192 (half-block difference pass), complex Gaussian points of 24 LSB with a code 10 dB below | `make test T=model_acq_sqnr` |
| Capacity | 64 channels at 40.92 Msps for 20 ms, no overrun, utilization under 60% | no overrun, utilization 50.2% (818,400 instants over 6,547,216 clocks), no error record, with the scheduler after its area cut | `make test.top_capacity` (long run, not in `make test`) |
| Full load (review finding R1) | 16 channel-samples per clock for 20 ms, no overrun | no overrun, utilization 99.9% (1,636,800 instants over 6,547,217 clocks), with the scheduler after its area cut | `make test.top_r1` (long run, not in `make test`) |
| Lane issue rate | one beat per clock across block swaps | 12,288 beats in 12,288 clocks, 48 blocks of six channels | `make test T=lane_back2back` |
| Scheduler at full load | no idle lane clock | 100% busy lane clocks, 2,618,880 of 2,618,880 on four lanes over 654,720 clocks (2 ms), 64 channels | `make test T=sched_full_load` |
| PLL jitter, 35 dB-Hz, 10 Hz PLL, 1 ms, 500 updates | within 25% of the thermal-noise expression | model with the specified converter levels, pooled: 114.8% (3.980 degrees, standard error 1.9%, bias -0.35 degrees) over 90 windows at 4.092 Msps and 117.8% (4.085 degrees, standard error 2.7%, bias +0.05 degrees) over 60 windows at 16.368 Msps, 1,000 Hz Doppler, met. Short run: 119.1% over six windows | `make accuracy-pooled`, `make test T=model_accuracy_pll` |
| DLL jitter, 35 dB-Hz, 1 Hz DLL, 1 ms, 500 updates | within 25% of the thermal-noise expression | model with the specified converter levels, pooled: 141.5% (0.0227 chip, standard error 4.5%, bias -0.0040 chip) over 90 windows at 4.092 Msps, target missed. 102.3% (0.0164 chip, standard error 5.0%, bias -0.0025 chip) over 60 windows at 16.368 Msps, met. Short run: 148.0% over six windows | `make accuracy-pooled`, `make test T=model_accuracy_dll` |
| DLL jitter in the loop unit's closed-loop harness, 35 dB-Hz, 1 Hz DLL, 1 ms | within 25% of the expression | 103% over 25,000 updates, against the true code phase | `make test T=loop_dll_noise` |
| Loop processor rate | one dump every 128 clocks | 72.5 clocks per dump | `make test T=loop_throughput` |
| Lock unit during secondary searches | (no stated figure) | dumps of other channels out within 58 clocks while four channels search | `make test T=lock_search_load` |
| C/N0 estimate | (no stated figure) | within 0.022 dB of a double-precision M2M4 on the same prompts, 25 to 50 dB-Hz | `make test T=lock_cn0` |
| Core clock, tracking units | 327.36 MHz on ASAP7 | every tracking unit meets 3,055 ps before placement at both corners with the unit port budgets, which sum to one period along every chain of port-to-port paths; worst slack 111.6 ps (event queue on 40f0b5b, `i_ev_ready` into its FIFO). The scheduler, the lock unit, the loop processor, the front end and the time base were synthesized again with the budgets of 9251371 and meet both corners (scheduler 252.9 ps at WC, lock unit 569.1 ps, loop processor 559.0 ps, front end 510.4 ps, time base 504.8 ps). Placed and routed with the unit port budgets and a 20 ps hold margin, the event queue has 21.8 ps of setup slack at WC and 3.8 ps of hold slack at BC, the 1PPS block 669.3 ps and 11.5 ps, and the time base 151.9 ps and 9.6 ps, each with no DRC violation. The scheduler at reduced size misses setup by 203.4 ps after clock tree synthesis and the front end by 19.1 ps after global routing, and the other units have no routed figure (known issues) | `make synth-unit UNIT=<unit>`, `make pnr UNIT=<unit>`, tables in `syn/README.md` section 5 |
| Core clock, acquisition units and whole design | 327.36 MHz on ASAP7 | with the unit port budgets the acquisition input (153.6 ps at WC) and the detector (264.4 ps) meet 3,055 ps before placement at both corners (40f0b5b); the FFT engine (678,550 cells, 335.2 ps on fe14fef) was timed only with the earlier 40 % budgets. The whole default build, 1,675,047 cells, meets it with 698.0 ps at WC and 1,618.4 ps at BC, timed from the unit netlists before placement on 1333d62 | `make synth-unit UNIT=<unit>` and `make synth`, table in `syn/README.md` |
| Code and functional coverage | 90% of the lines and branches of every unit, every cover point of the test plan | lowest unit: loop 98.6% of lines and 96.6% of branches, whole RTL 99.5% of lines and 98.7% of branches; 144 of 145 cover points hit, one waived with its reason; from the instrumented `make test` of `.ci/run` on f6766c4 | `make test` then `make coverage`, per-unit table in the coverage document |

The accuracy rows are measured on the bit-exact model of the specification,
as the specification's tracking accuracy section defines them. The
samples are the codes of the specified converter, so a converter input v
gives the code floor(v), and the stream datapath, the lanes and the
acquisition input compute with the levels 2x + 1 of the codes. Each window
of 500 updates comes from a run with its own noise seed and opens 1,000 ms
after START. The bias is the mean error over every pooled window and the
jitter is the RMS error about it, so a window's own mean is never taken
off. `make test.top_accuracy` runs seeds 1000 and 1001 of the same stimulus
through the RTL, adds ticks and symbol records, and reads the channel's
context back every fourth block over the last 508 updates and every 64th
block before them. Both runs matched the model at all 571 readbacks and in
every record, so the RTL's figures are the model's. A run takes about
27 minutes of processor time with the coverage counters.

The conditions of `make accuracy-sweep` were pooled over 120 windows each by
`make accuracy-sweep-pooled`, with the sweep's seeds (from 1000 at 4.092 and
4.1 Msps, from 2000 at 16.368 Msps) on two processes in 27 minutes. The
table below gives the figures. Both jitters are percentages of their
thermal-noise expressions, and the standard error is that of the DLL
jitter. Every DLL figure above the 125% that the target allows is marked.

| Sample rate | Doppler | Spacing | Windows | DLL jitter | Standard error | DLL bias | PLL jitter | DLL above 125% |
|---|---|---|---|---|---|---|---|---|
| 4.092 Msps | 0 Hz | 1 chip | 120 | 209.4% | 8.0% | +0.0428 chip | 31.3% (standard error 1.1%) | yes |
| 4.092 Msps | 500 Hz | 1 chip | 120 | 185.1% | 5.1% | -0.0001 chip | 112.9% | yes |
| 4.092 Msps | 1,000 Hz | 1 chip | 120 | 140.5% | 4.1% | -0.0039 chip | 116.4% | yes |
| 4.092 Msps | 3,000 Hz | 1 chip | 120 | 109.2% | 4.5% | -0.0045 chip | 114.2% | no |
| 4.092 Msps | 1,000 Hz | 0.5 chip | 120 | 140.4% | 3.7% | -0.0029 chip | 116.6% | yes |
| 4.1 Msps | 1,000 Hz | 1 chip | 120 | 107.8% | 3.9% | -0.0008 chip | 112.6% | no |
| 16.368 Msps | 0 Hz | 1 chip | 120 | 134.3% | 2.6% | +0.0313 chip | 298.9% (standard error 49.4%) | yes |
| 16.368 Msps | 3,000 Hz | 1 chip | 120 | 114.6% | 4.1% | -0.0030 chip | 192.0% (standard error 30.7%) | no |

The two DLL figures at 4.092 Msps and 0 Hz and 500 Hz have standard errors
above the 5% at which a figure decides a target, although both lie more
than five standard errors above 125%. Every bias lies within the
half-sample bound that the sweep checks, the largest (+0.0313 chip at
16.368 Msps and 0 Hz, standard error 0.0017 chip) at the bound of 1/32 chip
within its standard error.

## Known issues

Each line gives an issue and its reason. Tests that are expected to fail are
also named in `dv/known_issues.txt`.

- `.ci/run` takes 88.8 minutes pinned to two cores (7846159, see Running),
  within its 90-minute budget by 1.2 minutes. Its 30-minute aim on eight
  cores was not measured.
- The tests of the sync correction applied once (`top_sync_once_*`) hold the
  loops still in stage 0, so the group alignment after a correction in
  stages 2 and 3 is not run with them, and they pause playback at every
  block boundary to read the context back.
- A stepping update whose dump also declares a loss of lock still returns
  half_step = 1, so the carrier is stepped as the channel returns to stage 1.
- DLL jitter misses its target at 4.092 Msps: 141.5% of the thermal-noise
  expression over 90 pooled windows (standard error 4.5%,
  `make accuracy-pooled`), where 125% is allowed. At exactly four samples
  per chip the code discriminator of an update moves in one-sample steps,
  and a code Doppler of 0.65 chip/s moves the steps too slowly for a 1 Hz
  loop to average them (the sampled replica in the specification's tracking
  accuracy section). At 16.368 Msps the target is met (102.3%), and the PLL
  meets it at both rates. The code bias is -0.0040 chip and lies within the
  half-sample bound of the specification. Earlier attempts changed the
  discriminator's normalization, and an early and late tap offset of up to
  half a sample per block gave about 129% in a copy of the model, so the
  miss is listed after three attempts. `model_accuracy_dll` is listed.
  Pooled over 120 windows each (`make accuracy-sweep-pooled`, table in
  Measured results), the DLL is above 125% in five conditions of the sweep:
  4.092 Msps at 0 Hz (209%), 500 Hz (185%) and 1,000 Hz (141%) of Doppler
  with 1 chip spacing, 4.092 Msps at 1,000 Hz with 0.5 chip spacing (140%),
  and 16.368 Msps at 0 Hz (134%). All five are at exact multiples of the
  chip rate with a code Doppler of 0.65 chip/s or less. At 4.1 Msps, no
  multiple of the chip rate, the DLL gives 108%, and at 3,000 Hz it gives
  109% (4.092 Msps) and 115% (16.368 Msps).
- Outside the target's 1,000 Hz of Doppler the PLL jitter of the model
  leaves the 25% band in three conditions of `make accuracy-sweep-pooled`.
  At 4.092 Msps and 0 Hz it is 31.3% of the thermal-noise expression
  (standard error 1.1%), below the expression itself. At 16.368 Msps it is
  298.9% at 0 Hz (standard error 49.4%) and 192.0% at 3,000 Hz (standard
  error 30.7%), both undecided, and at 3,000 Hz a single window of the 120
  loses phase lock. `make accuracy-pooled` stops at 60 windows at
  16.368 Msps by its standard-error rule, so a rare loss of lock at that
  rate can stay unseen there. The cause was not investigated. A carrier
  phase that stays within one step of the 3-bit phase table at 0 Hz, and
  cycle slips at 1 ms and 35 dB-Hz, are unchecked candidates.
- Without mixing, the level sums of a decimated stream lie on a grid of half
  an output LSB, so the requantizer leaves a bias of up to a quarter of an
  output LSB, and a blanked instant reaches the lanes as the level of code 0
  (+1/2 LSB) when SHIFT is 0 and the stream is not decimated (Stream
  datapath, in the specification).
- With a sample rate that is an exact multiple of the chip rate (81.84 MHz
  and its decimations), code tracking moves in steps of one sample until code
  Doppler carries the chip edges across the samples, so it is coarse at low
  code Doppler. Its bias is bounded by half a sample, as the specification
  states.
- After a loss of lock, stage 2 with 8 Hz of FLL assistance and a 10 Hz
  PLL takes about 200 ms to set phase lock again, because the FLL opposes
  the PLL's proportional path. This is the programmed behaviour, and the
  specification gives the settling root and the setting that avoids it
  (FLL_BW_AID at a quarter of PLL_BW or less). The data channels of the
  loss-of-lock test `top_lol_fade_step_pilot` keep 8 Hz and a loss-of-lock
  count of 30, and its pilot uses 2 Hz and a count of 10.
- An event of a channel with a dump held for its secondary-code search is
  moved to the lock unit's queue of eight deferred events, so the events of
  other channels pass it (`make test T=lock_defer`). An event still waits at
  the head of the event queue while that queue or the queue of held dumps is
  full, as the lock unit operation section of the specification states. At
  the top level that needs eight held dumps, or four channels with dumps held
  at once and a tick latch and a data dump of each deferred, or fewer
  channels whose code periods are shorter than a block. This is a limit of
  the specification. No top-level run at full load with secondary-code
  searches was made.
- `make pnr` fails. It lays the design out unit by unit (`syn/README.md`
  section 5), and of its 15 units only the event queue (21.8 ps of setup
  slack at WC, 3.8 ps of hold slack at BC), the 1PPS block (669.3 ps and
  11.5 ps) and the time base (151.9 ps and 9.6 ps) were routed with every
  check met in this release's runs. Detailed routing of the
  sample ring and the acquisition registers was stopped by the kernel for
  lack of memory at 14 GiB on two threads, within the first fifth of its
  first iteration, and the code memory, front end and lock unit were
  stopped in or before it, because detailed routing takes 5 to 9 GiB at two
  threads for the smaller units and the 24 GiB build machine held at most
  two such runs beside the others. The host interface at reduced size
  failed global routing on congestion at 20 % utilization. The scheduler at reduced size misses
  setup after clock tree synthesis by 203.4 ps on its port-to-port path from
  `i_wb` to `o_wb_ready` (15 % of the period), and the front end after
  global routing by 19.1 ps on the reset gate of `o_pb_ready` (10 %). The
  acquisition input missed setup after clock tree synthesis by 118.8 ps from
  `i_job` to `o_fwd_req_ready`. Its job size now reaches that ready through
  a register, and that path has 498.6 ps at WC before placement, but the
  unit was not placed again. The loop processor, correlator lane and
  detector were stopped in global routing with positive setup slack after
  clock tree synthesis, and the FFT engine was not run. The whole of
  `make pnr` from a clean checkout was not run. The code memory arbiter is
  not laid out: its hold repair stopped at the buffer cap with 39.8 ps
  missing against the 20 ps margin, because one output must both be held
  5 % after the edge from its owner register and pass the code memory's read
  valid within 10 % of the period. The time base layout of 9251371 passed
  `make gate-timebase GATE_ROUTED=required`, which was not run on this
  release's layout. The routed event queue netlist was not simulated, and
  `make gate-top` was not run on this release.
- The assembled design is not laid out whole, so no path between units is
  timed after placement. The unit port budgets (`syn/README.md` section
  2.1) make every path between two units, and every chain of port-to-port
  paths through units, sum to at most one period at the units' own ports.
  The top level's wires and buffers between units, the skew between the
  units' clock trees and the top's reset tree (given 5 %) are not timed,
  and the top-level gates between units (control broadcast fork, release
  point, code memory arbiter, reset gates of the top's handshake outputs,
  the acquisition wrapper's mark queues and record merge) are timed only by
  `make synth`, last run on 1333d62 before the budgets. The FFT engine's budgets were not timed, because its
  synthesis takes about two hours.
- A correlator lane is 75,601 cells (`make synth-unit UNIT=lane`), 21% less
  than the 95,732 of the previous trim and 35% less than at first, where
  several times less was asked. The event path (21,510 cells with its
  three-entry FIFO) and the code generator (21,297 cells) remain the largest
  blocks. Both hold what the lane's capacity needs, four events of 384 bits
  of sums each and two sets of two code components with their word queues,
  so a further large cut needs a different structure there.
- The scheduler is 137,075 cells after its area cut (170,848 before) and the
  sample ring 64,103 (108,488 before). The scheduler's dispatch keys are now
  formed by a sweep of eight channels a clock, so a key can be up to 17
  clocks old at the selection tree, which can delay a dispatch only while no
  other channel is ready. `make test.top_r1` ran without overrun after the
  cut, and so did the capacity run `make test.top_capacity` (utilization
  50.2%, 598 s of processor time). The START range checks, which keep the
  code length and pair flag of every channel and select them in the command
  engine, brought the scheduler to 147,920 cells with 192.3 ps of slack at WC,
  and the code memory bound, with its memory flags per channel and a
  multiplier in a second stage of the check, and the START tick flag to
  151,692 cells with 324.0 ps (`make synth-unit UNIT=sched` on e808a13).
  The next-tick derivation brought it to 182,923 cells (on 9ef5d07). Of
  the 31,231 cells added, 21,421 are the tick store of 4,096 bits, which the
  RAM wrapper keeps as flops at that size. With the half-cycle step and the
  sync report it is 184,122 cells with 252.9 ps of slack at WC and 364.3 ps
  at BC under the unit port budgets (`make synth-unit UNIT=sched` on
  9251371).
- Mutation testing (`make mutants`, deliberate faults planted in copies of the
  RTL): the table holds 160 rows, and CI runs the 122 of
  `dv/mutants/ci_rows.txt` (`make mutants-ci`, see Running). In one run of
  all 143 rows of the unit tests with the coverage builds of `make test`,
  132 were killed, m015 and m023 survived as waived with their reasons in the
  table, m001, m020, m046, m112, m114, m131, m132 and m144 survived as proved
  equivalent (`make mutants-equiv`, not part of CI), and m109 survived: its
  test `codegen_wrap` kills it without the coverage counters and from seeds
  44, 45 and 48, but not from its seed 43 with them, so m109 is out of the CI
  list until the test reaches it. The 13 rows m300 to m312 plant faults for
  the top-level checker, and all 13 were killed in a run of those rows with
  the coverage builds. Every row of the table was run on commit ec76f0e, and
  `dv/mutants/results.tsv` keeps every row's last result and commit. Mutation
  Testing gives every row's result in the section of its rows. Rows m452
  and m453 of the code memory bound were added after that run and were
  killed in a run of the lock and scheduler rows, with m123 and m451. Rows
  m460, m461 and m463 of the half-cycle step and the sync report, and m121
  placed again, were added after it and killed in runs of those rows on
  the RTL of c448b25.
- Toggle coverage is not measured. The line counters of `make test` make the
  top-level tests about 1.8 times as long, and toggle counters would add to
  that in CI, where the requirement's figure asks for lines and branches.
- `make formal` ran in full three times with all 17 proofs passing, the
  last pinned to two cores in 8 min 27 s, before the change of the clear
  handshake. After it, the five async FIFO proofs were run again and pass,
  with the free-reset proof taking about 2.8 times as long, and the full
  target was not run again. Four proofs stay bounded: the
  scheduler's order proof at 35 steps, the ring reader's word proof at 14
  steps, which covers only the first words of a block, and the async FIFO's
  word checks with free resets at 52 steps, where abc pdr left four of the
  ten assertions open after 16 minutes. The time limits allow about ten
  times each proof's processor time, so a heavily loaded machine can still
  fail a proof on time.
  START takes one clock more since its code memory check, so the
  scheduler's cover proof now reaches the next block of a channel at step 35
  and runs to 40 steps, and its order proof at 35 steps reaches less far
  past a START than before. The full `make formal` was not run after the
  changes to the scheduler, lock unit, time base and event queue.
- The command queue checker of the proofs is also bound into the host unit
  tests and every top-level build, and the scheduler and ring reader
  checkers into their own unit tests only. Bound at top level as well, those
  two made the top-level tests 7% to 15% slower, which CI cannot spare. The
  scheduler checker makes `sched_full_load` about 54% slower, about 25 s on
  its 46 s. Every top-level test of `make test` passed with the command
  queue checker bound, and 13 of them with the other two bound as well. The ring reader checker relies on the distance from a held block to
  W never falling, which a stream restart during a read would break, and
  asserts it (`a_distance_never_falls`). The figures are in Checkers in
  Simulation of the formal proofs document.
- The test memory of the top-level harness checks the AXI4 rules one clock
  before the bound checker, so rows m308, m311 and m312 are run on
  `top_backlog_axi_unchecked`, which turns the memory's own checks off, to
  show `a_axi_valid_hold`, `a_axi_outstanding` and
  `a_axi_response_after_last` failing. Row m311 relies on a repeated address
  before the ninth outstanding burst, which seed 1 gives and other seeds were
  not tried for. In `top_backlog` the scheduler's hold of a dispatch while a
  loop result is owed is shown only by the kill of m302, not observed by the
  test itself.
- The unit-level reference models of the lane, loop processor, lock unit and
  host share their RTL's reading of the specification where it was open. The
  top-level models, and the acquisition model used by the acquisition unit
  tests, are independent of the RTL.
- No CDC tool was run (Clock domain crossings, under Running).
- Code lengths below 5 chips are refused, because a lane allows at most one
  epoch per beat.
- START refuses a code position outside the configured code, but it does
  not check the LFSR states of shadow words 19 and 20 against the chip
  index. A state that does not produce chip i-1 leaves the chips of the
  start period undefined, as the START section of the specification says.
  The top-level model generates every period from A_INIT and B_INIT, so it
  does not reproduce those chips.
- START refuses a channel whose memory codes would read more code memory
  words than a lane's slot can spare, or whose code rate is 31/32 chip per
  sample or more (the code memory bound in the START section of the
  specification, `make test T=sched_start_checks`). The bound was set from
  lane unit runs of memory-code pairs and single memory codes of 32 lengths
  from 5 to 16,383 chips with three to six seeds, in which no lane waited
  for code memory at the bound after the first 2,000 clocks of the run,
  where both context sets start empty. Just below one chip per sample,
  single memory codes of 127 to 513 chips made a lane wait 28 to 221 clocks
  in 40 blocks, which the 31/32 limit excludes. These runs used a copy of
  the lane testbench that is not part of the repository. The check uses the
  code rate at START only, so a rate raised beyond the bound by NCO_WRITE or
  the loop processor can still make a lane wait for code memory, which never
  produces wrong chips. LFSR codes were not measured above 31/32 chip per
  sample, where the generator's short chunk at a period end may also hold a
  lane.
- A channel's next tick is derived by the scheduler within CHANNELS + 4
  clocks after START, after ticks are enabled and after its stream starts a
  run, and a tick that arrives before the derivation leaves the channel out
  (Next tick, in the START section of the specification). The top-level
  model derives at once, so the top-level tests keep ticks away from those
  windows, and the windows themselves are checked only by the scheduler's
  unit tests. Stream starts or tick enables that recur within the window
  restart the derivation, so the bound can then be exceeded.
- A lane can latch a tick that never arrives when ticks are disabled after
  the channel's next tick was derived. The time base drops such a latch, as
  it has no waiting tick to match, while the top-level model writes a
  record for it. No test reaches the case, which was found by reading the
  model.
- A marker is forced out by a fifth tick only when the latches of a tick's
  set are held for four tick periods. A channel that far behind its stream
  is stopped by the overrun rule first, so no top-level test reaches it, and
  the forcing is checked by the unit test `timebase_fifth` alone.
- A record burst granted in the clock before an error response is seen can
  still raise AWVALID at the edge that takes that response. The Record
  writer section of the specification allows it, because the response
  reaches the arbiter only through a register.
- `top_evq_search` allows a tracking channel to fall at most four blocks
  behind its stream's write block while seven pilot channels hold dumps for
  their secondary-code searches. The four blocks were derived for the test
  from the lock unit's rule that other channels' events pass, and the
  specification states no such figure.
- Gate-level checks (`dv/gate/`, none in CI). `make gate-units` runs the
  unit tests of the time base and event queue on their synthesized netlists
  in Icarus Verilog from unknown flops, and those of the code memory and
  front end in Verilator from random flops, because Icarus 13 does not read
  their testbenches. The host interface's unit tests read and force signals
  inside its RTL and do not run on its netlist. The netlist of the whole
  design from unknown state was not simulated: the smallest build
  synthesized whole has 2,483,368 cells, and Icarus ran out of memory on it
  at 14.4 GiB. `make gate-reset-host` stands in for the host interface alone
  (handshake outputs and interrupt known after reset, ID register read),
  and does not cover 1PPS or the valids of the other units. `make gate-top`
  runs one playback channel to its measurement records with the netlists of
  the time base, event queue, code memory, front end and host interface in
  place of their RTL, checked by the model. The lanes, scheduler, lock unit,
  loop processor, sample ring and acquisition units were not swapped in: a
  build with the lock, loop and ring netlists did not finish Verilator's
  conversion in 40 minutes, the cross-unit checker reads signals inside the
  scheduler, and the FFT engine takes about two hours to synthesize. These
  runs used the netlists of 083af75, before this release's changes to the
  time base, event queue, lock unit and scheduler.
- With blanking enabled, the last 15 instants before a pause in playback
  reach the stream only when the next beats arrive. The pre-extension of a
  pulse needs the 15 instants after a sample before that sample can leave
  the blanker, so this is a limit of the blanking window and not a loss. A
  host that wants the end of a snapshot processed follows it with at least
  15 instants of padding, which no test shows.
- The power-up rule of the async FIFOs, both resets for eight clocks of the
  slower clock, is proved only with both clocks running through the reset.
  With one clock stopped for part of it the proofs fail, so the
  specification asks for both clocks to run. The proofs do not model a
  synchronizer whose first flop resolves a clock late, and that case is
  covered only by the 128 random power-up states of
  `common_async_fifo_power_up_1` to `_4`.
- The time base's record output `o_rec` has no reset and is unknown after
  reset until the first record, while `o_rec_valid` is low. The gate-level
  run checks the control outputs only.
- The AXI payload outputs `o_axi_awaddr`, `o_axi_awlen`, `o_axi_wdata`,
  `o_axil_rdata`, `o_axil_bresp` and `o_axil_rresp` depend on the initial
  state after power-up until their first transfer, while their valid is low
  (`top_powerup_idle` names them in a note). The specification gives them no
  reset value and the AXI protocol ignores them then, so they are listed and
  not failed. A 4-state simulation would show them unknown. Every control
  output, and every one of the 411 registers read after power-up, matched
  the specification's reset value or agreed across the initial states.
- Only the power-up and reset tests run the synchronizers with their
  simulated jitter (`+dgn_sync_jitter`). The other top-level tests run
  without it.
- No top-level test checks the host-side rules below, for the reason given
  with each.
  - INDEX_HI, UTIL_BUSY_HI, UTIL_ELAP_HI and PPS_INDEX_HI hold the value
    captured at a read of their low half. Only their zero after reset is
    checked, because the counts do not pass 2^32 in a simulation.
  - An R_SIZE_LOG2 above 16 acts as 16. Filling such a ring takes 65,536
    records, so `top_ring_regs` shows only that it reads back as written and
    that five records are placed in order.
  - An event in the same clock as the write-one-to-clear of its status bit
    leaves the bit set, and a CMD write that meets eight entries gets SLVERR
    even if the head leaves in that clock. Both need a register write timed
    to the clock of an internal event.
  - A record taken but not yet issued when its ring halts or restarts is
    dropped and counted, and responses to bursts still outstanding when a
    ring is enabled again are ignored. The tests cannot place a halt or a
    restart between a record's production and its burst.
  - An acquisition record cancelled by ABORT is taken by the record writer
    and dropped without a count. `top_acq_dma` aborts with records in DMA
    and fills the ring in a later job, but never aborts while a record waits
    for the full ring. The two halves are checked by the unit tests
    `acq_abort_held` and `host_dma_acq_cancel`.
  - START clears the channel's overrun status bit. An overrun needs about
    160 blocks of input, more than a short test can feed.
  - CONFIGURE is refused for a STREAM at or above STREAMS. Only a build with
    fewer than four streams can send one, and `top_configure_checks` needs the
    channels of the default build.
- A search whose K blocks exceed the 65,536-point snapshot is streamed in
  groups of G bins of one code per K captured blocks (G = 6 at N = 4,096
  with FFT_MAX 8,192, fewer when a block is too short for half-block passes),
  so it lasts codes times ceil(B / G) times K block durations. A streamed
  dwell takes its three bins in one group of VK blocks. `top_acq_stream`
  (a long run, outside `make test`) runs two codes of seven bins with
  K = 17 in 68.2 block durations for 68 blocks, then a half-block search in
  groups of two in 34.3 for 34.
- The top-level acquisition tests run a 32-code search with twelve signals
  present, whose twelve candidates all wait in the queue before the first
  dwell ends (review R3, `top_acq_r3`), and dwells of codes that have left
  the code-spectrum cache (`top_acq_evict`). In that job the verification
  blocks do not fit in the snapshot beside the search blocks, so they are
  captured after the last search pass and every dwell follows the search of
  all six codes.
- With VERIFY set, the FFT engine keeps the signal spectra only when 2KN fits
  in 2 FFT_MAX points, and half-block jobs recompute them at 3.994 cells per
  clock. A dwell can start up to four passes after it becomes eligible.

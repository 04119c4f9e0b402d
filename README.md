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
| Front end | RF input with one CDC FIFO per stream and a four-phase clear handshake in every synchronizer, playback port with backpressure, 48-bit input index, reset offset recording, pulse blanking with pre and post extension and a blanked-sample count, magnitude and sign histograms double-buffered per window, per-stream NCO mixer, decimation by 1, 2, 4 or 8, requantizer |
| Sample ring | 163 blocks of 1,024 samples per stream (160 usable), six-slot bank schedule, lane prefetch, acquisition read slot, overrun check at dispatch and at every read |
| Code generator | Gold codes from two LFSRs of up to 14 stages, memory codes, secondary codes up to 1,024 chips, sine and cosine BOC, noise tap sequence, data/pilot pairs |
| Correlator lanes | Four lanes at four samples per clock, 32-bit carrier and code NCOs, 3-bit phase table, six complex taps with two spacings, dumps on any sample, pair-mode data dumps, tick latches, two context sets |
| Scheduler | Block-serial dispatch, context and configuration store, command queue (configure, start, stop, NCO write, readback), START range and code memory checks, loop-result interlock, release point shared with acquisition, utilization counters |
| Acquisition input | Job registers and code table of 32 codes, checks with refusal reasons, ring reader with overrun and stop detection, center-frequency mixer, NCO-controlled integrate-and-dump resampler, 8-bit requantizer, 65,536-point snapshot, search and verification blocks in place or captured afresh, streamed capture of blocks larger than the snapshot in groups of up to 3 FFT_MAX / N bins that share each block, with the group reduced when a block is too short for the engine, half-bin premix, half-block split, LFSR and memory-code replicas with BOC |
| FFT engine | Forward and inverse 4-parallel radix-2^2 pipelines from 1,024 to 8,192 points, full and half scaling per pass, block floating point with one exponent per pass, signal spectra in banks read at any rotation, four-entry code-spectrum cache with least-recently-used replacement, half-block sum and difference passes, search and dwell sequencer |
| Detector | Cell powers at four per clock, noncoherent accumulation of up to 255 blocks with exponent alignment in one-port banks, half-block maximum, peak, second peak outside a circular exclusion, noise floor, threshold and ratio compare without division, 32-entry candidate queue, three-bin verification dwells with interpolated Doppler, search and verification records |
| Lock unit | Phase-lock indicator, frequency lock, cycle slips, loss-of-lock detection, M2M4 C/N0, bit sync, secondary-code sync in the background with the events of the searching channel deferred so that other channels pass, index corrections carried again after an NCO write, symbol records |
| Loop processor | Costas and atan2 PLL, FLL cross-product, early-minus-late power DLL normalized by a noise-corrected prompt power, bump-jump, FLL-assisted PLL of order 2 or 3, DLL of order 1 or 2, coefficients computed in hardware, pull-in stages, return to FLL-assisted pull-in on loss of lock |
| Time base | Receiver ticks, measurement records, epoch markers with missing and excluded masks, markers that wait for the latch of a channel stopped while its latch is still in the event queue, 1PPS on the sample clock aligned through the recorded index offset |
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
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on the default build and on both
ends of every parameter. `make test` runs every unit and top-level test and
ends with a line `N passed, N failed`. Tests named in `dv/known_issues.txt`
are reported but do not fail the target. `make elab` reads the whole design in
Yosys and fails on any latch, combinational loop, undriven or multiply driven
net. `.ci/run` also runs `make mutants-ci`, the mutant rows of the units
listed in `dv/mutants/ci_units.txt`, and `make formal-ci`, the proofs that
finish within minutes. Every top-level build binds the checker
`dgn_top_check` (`dv/top/dgn_top_bind.sv`) and the command queue checker of
the proofs (`dv/formal/dgn_host_cmdq_bind.sv`), so every top-level test also
checks the cross-unit rules, both AXI ports and the command queue.

Top-level runs start from a random initial state (`+verilator+rand+reset+2`
with the seed of `+verilator+seed`). The power-up tests hold both resets for
exactly the eight sample clocks that the specification asks for, release them
together or three sample clocks apart in either order, at the harness clocks
and with a sample clock of 19,858 ps. `top_powerup_idle` powers up eight
initial states in each of these six ways and checks every output after every
edge and 410 register reads against the specification's reset values and
across the initial states. Each of `top_powerup_track_s1` to `_s4` powers up
one initial state in all six ways with RF strobes from the first edge, then
runs four channels on the RF port against the model. `top_reset_core_traffic`,
`top_reset_sample_traffic` and `top_reset_burst` reset each domain alone in
mid-traffic and in quick succession. All but `top_powerup_idle` run with the
synchronizers' simulated jitter (`+dgn_sync_jitter`).

Every model is compiled through ccache (Debian package `ccache`, installed
by `.ci/run`) where it is installed. `make test` builds the 19 unit models
whose tests decide the rows of `make mutants-ci` as the rows build them,
without module inlining or Verilator's DFG pass and at `-O1` (`-O0` for
those in `VERILATOR_QUICK`), and
`make mutants-ci` uses those models as its unmutated builds, so a mutant
compiles only the files of the module that it changes. A test that passed
in the last `make test` is not run again as the unmutated run of its rows,
unless a file of `rtl/`, `dv/` or `scripts/` has changed since. The
testbenches of the det, host, lock, scheduler and time base models are
compiled at `-O0`, and each precompiled header is built ahead of its
model with a checksum that ccache reads in place of the header. A row's copy and
build are deleted once it is decided, and its log is kept.
`scripts/mutants.py run` places every row again by its line history before
a run and fails on a row that it cannot place, and
`scripts/mutants.py reline` writes the new line numbers into the table.
`make mutants MUTANT_ROWS="m300 m301"` runs chosen rows.

The targets below are run by hand and are not part of `.ci/run`.

| Target | What it does |
|---|---|
| `make mutants` | every row of the mutant table, the top-level rows included |
| `make mutants-equiv` | equivalence proofs and miters of the surviving rows |
| `make formal` | every SymbiYosys proof, the long ones included |
| `make cdc` | structural clock domain crossing check of the default, st1 and sb2 builds |
| `make cdc-faults` | the crossing check on ten deliberate test bugs, each in a copy of the RTL |
| `make coverage` | line and branch coverage per unit and the functional cover points, from the tests of `make test` rebuilt with coverage |
| `make accuracy-pooled` | pooled PLL and DLL jitter and bias of the bit-exact model at both sample rates |
| `make accuracy-sweep` | code bias and jitter of the model against sample rate, Doppler and spacing |
| `make accuracy-sweep-pooled` | the conditions of `make accuracy-sweep` pooled over 120 windows each (`ACC_SWEEP_WINDOWS`) |
| `make synth`, `make synth-unit UNIT=<unit>`, `make synth-lines UNIT=<unit>` | ASAP7 synthesis and timing, and generic gates by source section |
| `make pnr UNIT=<unit>` | place and route of one unit, with slack at both corners, DRC count and area |
| `make gate-units` | the unit tests of the time base and event queue on their synthesized netlists, and on their routed netlists where present, in Icarus Verilog (`make gate-<unit>` for one unit) |
| `make gate-reset` | the netlist of `make synth` from unknown state through both resets, with every control output checked and the ID register read, in Icarus Verilog |
| `make gate-reset-host` | the host interface netlist from unknown state through reset, with its handshake outputs checked and the ID register read, in Icarus Verilog |
| `make gate-top` | the single-channel test `gate_channel` on the default build with the netlists of the time base, event queue, code memory, front end and host interface in place of their RTL, in Verilator |
| `make test-powerup-sweep` | the tracking power-up test with initial-state seeds 5 to 40, the idle power-up test from seeds 9, 17, 25 and 33, and the reset tests with seeds 2 to 5 |

`make test` starts the tests that took the most processor time first, in
the order kept in `dv/test_times.txt`, so the last tests to start are short.
Each result line gives the test's wall and processor seconds. After a full
run, `make test-times` writes the new times into that file and keeps the
earlier times of tests that did not run. A test without a time starts first.

`.ci/run` was timed four times on clean clones. Pinned to two cores of an
eight-core machine whose other six cores carried synthesis, layout and test
runs, commit fe14fef took 2 h 34 min: `make lint` 139 s, `make test`
7,183 s, `make elab` 50 s, `make mutants-ci` 1,678 s and `make formal-ci`
161 s. In that run the code generator and lane models of the mutant rows did
not build, which the waiver of their flattened chains has since fixed, so
their tests and rows ended at once. On all eight cores of the same loaded
machine, commit 45290bb took 132 s for `make lint`, 2,529 s for `make test`,
44 s for `make elab`, 593 s for `make mutants-ci` (114 rows killed and 10
waived or proved equivalent) and 138 s for `make formal-ci`, 57 minutes in
all. `make test` failed there, because `top_tick5` reached the 600 s
wall-clock limit that tests had then (190 s of processor time in an
unloaded run), so the last three steps were run after it by hand. The test
passed on its own with 262 s of processor time in 619 s. Each test now has 1,200 s (`TEST_TIMEOUT`). The 30 unit models whose compile
and tests together take less processor time at `-O0` are compiled at
`-O0` (`VERILATOR_QUICK` in the Makefile), and five whose tests ran up to
nine times as long at `-O0` are compiled at `-O1` (`VERILATOR_MID`).

Commit 0f1380a was timed pinned to cores 6 and 7 of the same machine, whose
load average stood between 13 and 26 with layout, synthesis and test runs.
For most of the first hour the run had less than half of its two cores.
`make lint` took 166 s, `make test` 6,792 s (296 passed, and
`model_accuracy` failed as listed in `dv/known_issues.txt`) and `make elab`
48 s. The test runs took 5,232 s of processor time and the model builds
3,978 s. Every unmutated run of `make mutants-ci` was taken from
`make test`. The run was stopped in `make mutants-ci` after 470 s, with
41 of its 124 rows decided, so `make mutants-ci` and `make formal-ci`
were not timed on this commit. The measurement is of that commit alone, and
top-level tests added on other branches are not in it.

Commit 8c59e08, with those changes and 34 more tests, passed `.ci/run` on
all eight cores of the same machine while a six-thread layout and test runs
shared it, in 72 minutes: `make lint` 74 s, `make test` 3,348 s (329
passed, `acq_abort_held` and `model_accuracy` failed as listed),
`make elab` 53 s, `make mutants-ci` 524 s (128 rows killed and 10 waived or
proved equivalent) and `make formal-ci` 227 s. The later commits add the
cancelled acquisition record, the queue room of the lock unit, the FIFO's
reset read and documents. On them `make lint`, `make elab`, the unit tests
of the acquisition, host and lock units and the FIFOs, 14 top-level tests of
those paths (122 tests, all passed), `make mutants-ci` (133 rows killed and
10 waived or proved equivalent) and the FIFO proofs of `make formal-ci`
passed. `.ci/run` itself was not run again.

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
| PLL jitter, 35 dB-Hz, 10 Hz PLL, 1 ms, 500 updates | within 25% of the thermal-noise expression | model, pooled: 114.7% (3.975 degrees, standard error 2.0%, bias -0.30 degrees) over 90 windows at 4.092 Msps and 114.8% (3.981 degrees, standard error 2.9%, bias +0.01 degrees) over 60 windows at 16.368 Msps, 1,000 Hz Doppler. Short run: 118.7% over six windows | `make accuracy-pooled`, `make test T=model_accuracy` |
| DLL jitter, 35 dB-Hz, 1 Hz DLL, 1 ms, 500 updates | within 25% of the thermal-noise expression | model, pooled: 143.0% (0.0230 chip, standard error 4.7%, bias -0.0029 chip) over 90 windows at 4.092 Msps, target missed. 102.3% (0.0164 chip, standard error 4.6%, bias -0.0020 chip) over 60 windows at 16.368 Msps, met. Short run: 144.9% over six windows | `make accuracy-pooled`, `make test T=model_accuracy` |
| DLL jitter in the loop unit's closed-loop harness, 35 dB-Hz, 1 Hz DLL, 1 ms | within 25% of the expression | 103% over 25,000 updates, against the true code phase | `make test T=loop_dll_noise` |
| Loop processor rate | one dump every 128 clocks | 74.4 clocks per dump | `make test T=loop_throughput` |
| Lock unit during secondary searches | (no stated figure) | dumps of other channels out within 58 clocks while four channels search | `make test T=lock_search_load` |
| C/N0 estimate | (no stated figure) | within 0.022 dB of a double-precision M2M4 on the same prompts, 25 to 50 dB-Hz | `make test T=lock_cn0` |
| Core clock, tracking units | 327.36 MHz on ASAP7 | every tracking unit meets 3,055 ps before placement at both corners, worst slack 125.9 ps (lock unit on 74c3936, a path between ports). After their area cut the scheduler has 175.0 ps, with the START range and code memory checks, and the sample ring 439.5 ps at WC. The time base, placed and routed, has 395.9 ps of setup slack at WC and 7.3 ps of hold slack at BC, with no DRC violation | `make synth-unit UNIT=<unit>`, `make pnr UNIT=timebase`, tables in `syn/README.md` |
| Core clock, acquisition units and whole design | 327.36 MHz on ASAP7 | the acquisition input (215.2 ps at WC), the FFT engine (678,550 cells, 335.2 ps) and the detector (310.5 ps) meet 3,055 ps before placement at both corners. The whole default build, 1,675,047 cells, meets it with 698.0 ps at WC and 1,618.4 ps at BC, timed from the unit netlists before placement | `make synth-unit UNIT=<unit>` and `make synth`, table in `syn/README.md` |
| Code and functional coverage | 90% of the lines and branches of every unit, every cover point of the test plan | lowest unit: lock 97.3% of lines, loop 96.3% of branches, whole RTL 99.2% of lines and 98.9% of branches; 144 of 145 cover points hit, one waived with its reason | `make coverage`, per-unit table in the coverage document |

The accuracy rows are measured on the bit-exact model of the specification,
as the specification's tracking accuracy section defines them. Each window
of 500 updates comes from a run with its own noise seed and opens 1,000 ms
after START. The bias is the mean error over every pooled window and the
jitter is the RMS error about it, so a window's own mean is never taken
off. `make test.top_accuracy` runs seeds 1000 and 1001 of the same stimulus
through the RTL, adds ticks and symbol records, and reads the channel's
context back every fourth block over the last 508 updates and every 64th
block before them. Both runs matched the model at all 571 readbacks and in
every record, so the RTL's figures are the model's. A run takes about
12 minutes of processor time.

The conditions of `make accuracy-sweep` were pooled over 120 windows each by
`make accuracy-sweep-pooled`, with the sweep's seeds (from 1000 at 4.092 and
4.1 Msps, from 2000 at 16.368 Msps) on two processes in 55 minutes. The
table below gives the figures. Both jitters are percentages of their
thermal-noise expressions, and the standard error is that of the DLL
jitter. Every DLL figure above the 125% that the target allows is marked.

| Sample rate | Doppler | Spacing | Windows | DLL jitter | Standard error | DLL bias | PLL jitter | DLL above 125% |
|---|---|---|---|---|---|---|---|---|
| 4.092 Msps | 0 Hz | 1 chip | 120 | 209.3% | 6.7% | +0.0432 chip | 245.4% (standard error 49.1%) | yes |
| 4.092 Msps | 500 Hz | 1 chip | 120 | 181.5% | 5.4% | +0.0004 chip | 112.3% | yes |
| 4.092 Msps | 1,000 Hz | 1 chip | 120 | 144.9% | 4.4% | -0.0028 chip | 116.0% | yes |
| 4.092 Msps | 3,000 Hz | 1 chip | 120 | 110.5% | 4.3% | -0.0048 chip | 114.0% | no |
| 4.092 Msps | 1,000 Hz | 0.5 chip | 120 | 142.3% | 3.6% | -0.0022 chip | 116.6% | yes |
| 4.1 Msps | 1,000 Hz | 1 chip | 120 | 107.8% | 3.9% | -0.0004 chip | 113.5% | no |
| 16.368 Msps | 0 Hz | 1 chip | 120 | 134.0% | 2.7% | +0.0314 chip | 31.0% | yes |
| 16.368 Msps | 3,000 Hz | 1 chip | 120 | 115.2% | 4.2% | -0.0033 chip | 118.0% | no |

The two DLL figures at 4.092 Msps and 0 Hz and 500 Hz have standard errors
above the 5% at which a figure decides a target, although both lie more
than five standard errors above 125%. Every bias lies within the
half-sample bound that the sweep checks.

## Known issues

Each line gives an issue and its reason. Tests that are expected to fail are
also named in `dv/known_issues.txt`.

- DLL jitter misses its target at 4.092 Msps: 143% of the thermal-noise
  expression over 90 pooled windows (`make accuracy-pooled`), where 125% is
  allowed. At exactly four samples per chip the code discriminator of an
  update moves in one-sample steps, and a code Doppler of 0.65 chip/s moves
  the steps too slowly for a 1 Hz loop to average them (the sampled replica
  in the specification's tracking accuracy section). At 16.368 Msps the target
  is met (102%), and the PLL meets it at both rates. The code bias is
  -0.003 chip and lies within the half-sample bound of the specification
  (`make accuracy-sweep`). Earlier attempts changed the discriminator's
  normalization, and an early and late tap offset of up to half a sample per
  block gave about 129% in a copy of the model, so the miss is listed after
  three attempts. `model_accuracy` is listed. Pooled over 120 windows each
  (`make accuracy-sweep-pooled`, table in Measured results), the DLL is above
  125% in five conditions of the sweep: 4.092 Msps at 0 Hz (209%), 500 Hz
  (182%) and 1,000 Hz (145%) of Doppler with 1 chip spacing, 4.092 Msps at
  1,000 Hz with 0.5 chip spacing (142%), and 16.368 Msps at 0 Hz (134%).
  All five are at exact multiples of the chip rate with a code Doppler of
  0.65 chip/s or less, where the sampled replica moves the discriminator in
  one-sample steps. At 4.1 Msps, no multiple of the chip rate, the DLL
  gives 108% and meets the target, and at 3,000 Hz it gives 111%
  (4.092 Msps) and 115% (16.368 Msps).
- At 0 Hz of Doppler the PLL jitter of the model lies outside the 25% band
  at both rates: 245% at 4.092 Msps, with a standard error of 49% that
  leaves the figure undecided, and 31% at 16.368 Msps, below the
  thermal-noise expression itself (`make accuracy-sweep-pooled`). The
  conditions of the target have 1,000 Hz of Doppler and meet it. The cause
  was not investigated, and a carrier phase that stays within one step of
  the 3-bit phase table over many updates is one unchecked candidate.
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
- Only the time base has a layout that meets every check (`make pnr
  UNIT=timebase`, setup slack 395.9 ps at WC and 502.3 ps at BC, hold
  42.6 ps and 7.3 ps, no DRC violation), and it was run with the port delays
  taken from the clock at the port, before the change to the register
  clock. Its routed netlist passes the nine time base unit tests in Icarus
  Verilog from unknown flops (`make gate-timebase`). That layout predates
  the time base's two ports for tick latches on their way, so the gate-level
  run needs a new layout and has not been run since. The front end is routed
  with no DRC violation and meets setup at both corners (277.3 ps at WC,
  459.1 ps at BC) and hold at WC (65.3 ps), but misses hold at BC by 6.6 ps
  (-25.4 ps in all) on registered outputs to its ports, whose budget asks
  for 5 % of the period of hold after the edge. The flow repairs hold only up
  to global routing. It is listed as missed after two runs, and its
  detailed routing took 18,891 MiB. The event queue and the code memory
  were each run twice with `make pnr UNIT=<unit>` and are listed as missed
  with their best figures in the implementation notes (`syn/README.md`).
  With floorplans of their own both now pass global routing without
  overflow (`make pnr-step UNIT=<unit> PNR_STEP=grt`: event queue 202.3 ps
  setup and 6.5 ps hold slack, code memory 804.0 ps and 1.8 ps), and neither
  has been detail-routed with them. The host interface, floorplanned at
  20 % for its 8,267 ports, was stopped in detailed placement and has no
  routed figure. The correlator lane, lock unit and loop processor have not
  been laid out, and at the front end's routing memory they are not
  expected to fit a 24 GiB machine. The rows of the synthesis table name
  their commits, and those of the host interface, acquisition input and
  loop processor predate their latest RTL changes. The whole-design timing
  (`make synth`) is of 1333d62, and the whole design is far above the size
  at which the flow places and routes whole.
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
  multiplier in a second stage of the check, to 151,251 cells with 175.0 ps
  (`make synth-unit UNIT=sched`).
- Mutation testing (`make mutants`, deliberate faults planted in copies of the
  RTL): the table holds 158 rows. The 145 rows of the unit tests run in CI
  (`make mutants-ci`), and of those 135 are killed, m015 and m023 are waived
  as equivalent with their reasons in the table, and m001, m020, m046, m112,
  m114, m131, m132 and m144 are proved equivalent (`make mutants-equiv`,
  not part of CI). Rows m425 and m426 were decided in runs of those rows
  alone, after the tests that kill them were added, and row m313 of the
  command queue checker in a run of the host, scheduler and ring rows. Rows
  m430 to m435 of the AXI4-Lite slave and m436 to m438 of a ring's drain
  state were decided in runs of the host rows, rows m439 to m444 of the
  START checks in a run of the scheduler rows, and rows m445 to m447 of the
  cancelled acquisition record in a run of those three rows alone. Rows
  m450 and m451 of the lock unit's queue of held dumps were decided in a run
  of those two rows, and m451 again with m123, m452 and m453 after the
  deferred events and the code memory bound were added. The 13 rows m300 to m312 plant faults for the top-level
  checker and run by hand, and all 13 are killed with the checker's own
  message in the log.
  Rows m302, m305, m306 and m309 were run again after the checker's count
  of owed results and the harness's input timing changed, and all four were
  killed at their own assertions. The other nine were not run after that
  change, and m300, m301, m303, m304, m307 and m310 were last run before the
  harness gained its `+axi_checks=0` option. Every row's result is given in
  Mutation Testing, in the section of its rows.
- `.ci/run` has not been shown to fit 90 minutes on a two-core machine.
  Pinned to two cores of a loaded machine, commit fe14fef took 2 h 34 min,
  and commit 0f1380a took 6,792 s for `make test` alone, in a run stopped
  in `make mutants-ci` (see Running). That run had used 117 minutes when
  `make mutants-ci` started, so with its 124 rows and `make formal-ci` it
  would have passed the 120-minute limit as well. The run fits that limit on
  an eight-core machine only.
- Coverage is not part of `.ci/run`, because its instrumented builds and
  runs took about twice the processor time of `make test` (4 h 15 min on a
  loaded eight-core machine). `make coverage` passed, with every unit at
  96.3% or more of its lines and branches and 144 of the 145 cover points
  hit (one waived with its reason), but from a full run followed by two
  reruns of the six tests that were added for the points it had missed,
  not from one clean run. Its figures are in the coverage document.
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
- No commercial CDC tool was run. `make cdc` checks the crossings
  structurally on the Yosys netlist of the default, st1 and sb2 builds:
  every path between the core and sample domains must enter the first flop
  of a dgn_sync2 straight from a flop, or be a word held by dgn_hs_sync or
  the storage read of dgn_async_fifo with its enables from the synchronized
  side. All three builds pass, and the ten deliberate test bugs of
  `make cdc-faults` are caught. The check does not cover the timing of the
  crossings, glitches after synthesis, the reconvergence of separately
  synchronized bits or the Gray values themselves, which rest on the
  simulations and the proofs of the FIFO and synchronizers (Clock Domain
  Crossings in the formal proofs document). The layout constraints cut
  every crossing without a maximum delay on the multi-bit synchronizer
  paths.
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
- With blanking enabled, the last 15 instants before a pause in playback
  reach the stream only when the next beats arrive.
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
  output, and every one of the 410 registers read after power-up, matched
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

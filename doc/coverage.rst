.. ============================================================================
.. coverage.rst : line, branch and functional coverage of the RTL
.. ============================================================================

========
Coverage
========

.. sectnum::

Method
======

``make test`` is the coverage run. Every model that it builds, unit models
and top-level builds alike, is compiled with the Verilator options
``--coverage-line --coverage-user`` (``COV_FLAGS`` in the Makefile), and
every test run writes its own data file. Toggle coverage is not measured.
The twiddle ROM of the FFT carries no counters (``coverage_off`` in
``dv/coverage/coverage.vlt``): it is a generated constant table whose
entries the twiddle tests check one by one against its generator, and with
a counter in each case arm Verilator no longer turns the case into a table,
which nearly doubled the build of the default top level.
``make coverage`` builds and runs nothing: it merges and checks the data of
the last ``make test``. ``make test COVERAGE=0`` builds without the counters,
and ``make coverage`` then refuses to run.

Data files
----------

``make test`` empties ``build/coverage/data`` before its runs. Each run
writes ``<test>.dat`` there, named with ``+verilator+coverage+file+``. A
top-level test that builds several models in one run, as the power-up tests
do, writes ``<test>.<k>.dat`` for its k-th model, because the counters live
in the model. The top-level harness also writes the functional cover points
it counts to ``<test>.cover``. ``results.txt`` lists every test of the run
with its exit code. The names come from ``run.%`` in the Makefile, which
passes ``COV_PLUSARGS`` to every run: the unit runs of ``verilator_run`` and
the top-level runs of ``dv/top/tests.mk`` add it to their plusargs, so a new
test defined with those rules is counted without more work. A unit model
with ``--main`` writes its file when the simulation finishes, and the
top-level harness when its bench is destroyed.

Check
-----

``verilator_coverage --write`` merges the data files, and
``verilator_coverage --write-info`` and ``--annotate`` write the lcov file
and the annotated sources (``build/coverage/annotated``).
``dv/coverage/coverage.py`` reads that output and counts:

* a line: a line of a file under ``rtl/`` in the lcov file, hit when any
  point on it is hit in any instance, build or test,
* a branch: an arm of an if, case or ``?:``, a point of the merged data other
  than a plain block, merged across instances and builds by source position
  (file, line, column and kind).

Every unit (a folder under ``rtl/``) must reach 90% of its lines and 90% of
its branches after exclusions. The target also fails when:

* a test of ``make test`` (other than the model self-tests, which hold no
  RTL) did not run in the last ``make test``, so a partial run says that it
  is partial and fails,
* a test passed without its data file, or a top-level test without its
  cover-point file, or a test failed that is not a listed known issue,
* a line of the results, of the lcov file, of the merged data or of a
  cover-point file cannot be parsed,
* an RTL file holds a module that no test simulated, other than a file
  whose counters ``dv/coverage/coverage.vlt`` turns off, or an entry of that
  file names no file,
* a functional cover point that is not waived is never hit, or a waived
  point is hit, or a point is missing from the point table,
* a cover statement of a checker bound into a testbench is never hit, which
  is counted for each instance of the checker,
* an exclusion no longer fits its code, matches no point or matches code
  that a test reached.

The report is written to ``build/coverage/summary.txt``.

Exclusions and waivers
======================

Only code that no stimulus can reach is excluded. Each exclusion names a
file, a line range, the kind of point and a word that the first line of the
range must contain, so an exclusion that has drifted off its code fails the
target. The exclusions are listed in the table below.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 30 8 62

   * - File
     - Line
     - Reason
   * - ``rtl/host/dgn_host_axil.sv``
     - 136
     - The four states fill the 2-bit state code, so no value reaches the
       default arm.
   * - ``rtl/host/dgn_host_cmwin.sv``
     - 89
     - The state register leaves reset in CM_IDLE and only takes the three
       named states, never 2'd3.

The functional cover point that no stimulus can reach is given in the table
below.

.. list-table:: Waived cover point
   :header-rows: 1
   :widths: 25 75

   * - Point
     - Reason
   * - axil.read.slverr
     - The specification gives SLVERR only to writes (a full command queue,
       a code memory write without all byte strobes). Reads get OKAY or
       DECERR.

Results
=======

The figures below were measured by ``make coverage`` on the data of the
``make test`` of ``.ci/run`` on f6766c4, in which all 379 tests passed or
failed as listed (``model_accuracy_dll``). The twiddle ROM of the
FFT carries no counters, so the FFT figures leave out its table lines. The
two exclusions match four points that no test reached.

.. list-table:: Line and branch coverage per unit
   :header-rows: 1
   :widths: 16 14 12 12 14 12 12

   * - Unit
     - Lines hit
     - Lines
     - Line %
     - Branches hit
     - Branches
     - Branch %
   * - acq
     - 924
     - 929
     - 99.5
     - 408
     - 412
     - 99.0
   * - codegen
     - 205
     - 205
     - 100.0
     - 97
     - 97
     - 100.0
   * - common
     - 181
     - 181
     - 100.0
     - 99
     - 101
     - 98.0
   * - det
     - 511
     - 513
     - 99.6
     - 211
     - 213
     - 99.1
   * - fe
     - 279
     - 279
     - 100.0
     - 134
     - 134
     - 100.0
   * - fft
     - 866
     - 873
     - 99.2
     - 431
     - 437
     - 98.6
   * - host
     - 702
     - 703
     - 99.9
     - 413
     - 414
     - 99.8
   * - lane
     - 563
     - 563
     - 100.0
     - 166
     - 166
     - 100.0
   * - lock
     - 727
     - 735
     - 98.9
     - 386
     - 393
     - 98.2
   * - loop
     - 865
     - 877
     - 98.6
     - 425
     - 440
     - 96.6
   * - ring
     - 144
     - 144
     - 100.0
     - 54
     - 54
     - 100.0
   * - sched
     - 748
     - 750
     - 99.7
     - 273
     - 274
     - 99.6
   * - timebase
     - 339
     - 340
     - 99.7
     - 106
     - 109
     - 97.2
   * - top
     - 40
     - 40
     - 100.0
     - 25
     - 25
     - 100.0
   * - total
     - 7094
     - 7132
     - 99.5
     - 3228
     - 3269
     - 98.7

The missed lines lie in small areas of at most seven lines each, the largest
in the loop unit's discriminators, core and divider, the acquisition input
chain and replica, the twiddle generator and write sequencer of the FFT, and
the search, sync, C/N0 and symbol parts of the lock unit.

The former separate coverage run took 2 h 7 min of wall time on top of
``make test``. Now the counters cost only their share of ``make test``. In runs side by side on an otherwise
idle machine, with and without them, ``sched_full_load`` took 82 s and 51 s
of processor time, ``fft_engine_rate`` 29 s and 23 s, ``top_multi`` 30 s and
17 s and ``top_acq_rate`` 62 s and 35 s. Built afresh with an empty ccache,
the 56 models of ``make test`` took 2,869 s and 2,443 s, the default top
level 411 s and 302 s. With counters in the twiddle ROM the default top level
took 596 s to build and ``fft_engine_rate`` 42 s to run, because Verilator
no longer turns the ROM's case into a table (``dv/coverage/coverage.vlt``).

Functional cover points
=======================

All 145 points of the point table were hit, except the waived one, by the
93 top-level tests of the same run. Every cover statement of the checkers bound into the unit
testbenches (the detector's candidate and record queues and the replayed
asynchronous FIFO) was hit.

The tests in the table below were added, or extended in the case of the
FIFO replay, for points that no other test reached. Each compares its records with the reference model, and the
expected ring states follow from the record counts of the model and the
ring rules of the specification.

.. list-table:: Tests added or extended for cover points
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Points
   * - top_boc_codes
     - sig.boc_sin.lfsr.single, sig.boc_sin.lfsr.pair,
       sig.boc_sin.memory.single, sig.boc_cos.lfsr.single,
       sig.boc_cos.lfsr.pair, sig.boc_cos.memory.single, fe.decim4,
       loop.pll3, loop.dll2
   * - top_sym_ring
     - ring.sym_full_drop, axi.error.sym, axi.decerr
   * - top_acq_ring_error
     - axi.error.acq, axi.decerr
   * - top_acq_cand_full
     - acq.cand_queue_full
   * - det_cand_full
     - c_cand_full of ``dgn_det_check`` and c_full of its candidate queue
       checker
   * - common_async_fifo_replay
     - c_read_after_two_clears, c_drop_on_read_clear and
       c_drop_on_write_clear of ``dgn_async_fifo_check``, reached by a
       write-side clear and a read-side reset with three words held, after
       the replay

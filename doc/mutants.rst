.. ============================================================================
.. mutants.rst : mutant table results and equivalence proofs
.. ============================================================================

================
Mutation Testing
================

.. sectnum::

Method
======

Each row of the mutant table is one fault on one line of the RTL. The rows
are deliberate test bugs. Each fault is planted only in a copy of the RTL in
the work folder and is never a switch in the product. The line is drawn with
shuf from the mutable lines of a unit, or placed by hand with
``scripts/mutants.py place`` where the specification names a hazard, and in
both cases the operator is taken from the fixed list of the mutant script.
The row's unit test runs on the copy. A failing test
or a testbench watchdog kills the mutant. A build error or a time-out decides
nothing. A row leaves the table only when it does not build or its line is
gone, and later draws only add rows. Generated constant tables (the twiddle
table of the FFT pipeline) are left out of the draw, because their values are
checked entry by entry against their generator's model.

``make mutants`` runs every row of the table. CI runs ``make mutants-ci``,
which runs the fixed list of ``dv/mutants/ci_rows.txt``, because every row
of the unit tests took 1,970 s of processor time in one run with the
coverage builds of ``make test``, about 16 minutes on two cores, where
``make mutants-ci`` has about 12 minutes. The list holds every row of the
first draw (m001 to m048), at least two rows of every unit with at least
half of each unit's rows in control logic (codegen's first draw rows are
both data logic, so m110 and m111 join them), two top-level rows on the
AXI4-Lite ports of ``dgn_top`` (m306 and m307, whose builds of the top level
took 150 s and 85 s), and the rows added after them: 122 of the 160 rows,
1,358 s in the same run. The rows left out, each with its reason at the end
of the list, are the eleven other top-level rows, each of which builds the
top level again,
the survivors that are proved equivalent, whose runs only repeat the whole
test, the rows of 20 s or more outside the first draw, further rows of tests
that keep two rows in the list, and m109, which survives with the coverage
counters (below). A row whose test fails without the fault, whose build fails
or times out, or whose old text no longer matches its line is reported as
undecided, and the target fails.

Every run of ``scripts/mutants.py run``, by ``make mutants`` or
``make mutants-ci``, writes the result of each row that it ran, the commit
it ran on (with ``+`` where ``rtl/``, ``dv/``, ``scripts/`` or the Makefile
differed from it), the day and the row's processor seconds to
``dv/mutants/results.tsv``, and keeps the last entry of every other row, so
that every row's last result and commit stay beside the table.

Row m109 (``wrap`` of ``dgn_codegen_comp.sv`` with ``==`` for ``!=``)
survives ``codegen_wrap`` in the model with coverage counters and is killed
in the model without them. Seed 43 gives another run in the model with
counters: without the fault it takes 40,309 cycles there and 39,175 in the
model without them. With the counters, seeds 44, 45 and 48 kill the row and
seeds 43, 46 and 47 do not, so the test reaches the row's fault only for
some stimuli. The row stays out of
``make mutants-ci`` until the test reaches it for every seed.

A row is keyed by file and line, so an edit above it moves it. Before a run
every row is placed again. The version of the file that the row was written
against is taken from git, the newest one at or before the commit that last
changed the row in which the row's line holds the old text, and the line is
followed into the current file through the unchanged blocks of a line diff.
A line that was itself edited is found by its old text on a new or edited
line, and where several such lines hold it, by at least four of its eight
neighbours. A row that cannot be placed exactly once is reported as stale,
and the run fails. ``scripts/mutants.py reline`` writes the new line numbers
into the table and lists stale rows.

Every build of a run, the unmutated build of each test included, uses the
same flags, the coverage counters of ``make test`` among them. Modules are not inlined (``-fno-inline``), so Verilator writes
the code of each module to files of its own, the DFG pass is off
(``-fno-dfg``), and the C++ is compiled at ``-O1``. The copy's files begin with a ``line`` directive that names the
original file, because assertions carry their file name into the C++. The
objects are cached by ccache in the work folder, so a mutant compiles only
the files of the module that it changes. Each test first runs on the
unmutated build and must pass there. In ``make mutants-ci`` that build is
the one of ``make test``, and a pass of the test in the last ``make test``
stands for this run when no file of ``rtl/``, ``dv/`` or ``scripts/`` has
changed since.

A surviving mutant either gets a test that kills it or is shown to be
equivalent. At most two rows may be waived with a written reason instead.
Equivalence is proved in one of two ways.

* Where the mutated register differs from the original only in states that
  no other register or port can read, the Yosys equivalence passes compare
  the mutant with the original signal by signal (``make mutants-equiv``).
* Where the mutated state also reaches ports whose valid is low, a miter in
  SymbiYosys holds both designs side by side and compares every port only
  where its valid qualifies it.

Results
=======

The table below gives the result of every row against its named test. The
results come from one run of the whole CI set from a fresh work folder,
``scripts/mutants.py run --ci --jobs 3``, which is the command of
``make mutants-ci`` without the shared test build. Logic says whether the
line is control or data logic.

.. list-table:: Mutant results
   :header-rows: 1
   :widths: 7 9 30 18 8 22 16

   * - Row
     - Unit
     - Line
     - Operator
     - Logic
     - Test
     - Result
   * - m001
     - fe
     - dgn_fe.sv, RF input valid reset
     - stuck-reset-value
     - control
     - fe_playback
     - survived, proved equivalent
   * - m002
     - fe
     - dgn_fe_stream.sv, decimator group reset
     - invert-condition
     - control
     - fe_playback
     - killed
   * - m003
     - fe
     - dgn_fe_stream.sv, running flag reset
     - invert-condition
     - control
     - fe_playback
     - killed
   * - m004
     - ring
     - dgn_ring.sv, bank schedule reset phase
     - constant-off-by-one
     - control
     - ring_slots
     - killed
   * - m005
     - ring
     - dgn_ring_writer.sv, stream start
     - invert-condition
     - control
     - ring_slots
     - killed
   * - m006
     - ring
     - dgn_ring_reader.sv, return valid reset
     - stuck-reset-value
     - control
     - ring_slots
     - killed
   * - m007
     - sched
     - dgn_sched_err.sv, holding register reset
     - invert-condition
     - control
     - sched_commands
     - killed
   * - m008
     - sched
     - dgn_sched_err.sv, refusal record load
     - invert-condition
     - data
     - sched_err_wait
     - killed
   * - m009
     - sched
     - dgn_sched_disp.sv, dispatch with a free lane
     - swap-eq-ne
     - control
     - sched_commands
     - killed
   * - m010
     - sched
     - dgn_sched_pick.sv, round robin tie-break
     - swap-lt-le
     - control
     - sched_round_robin
     - killed
   * - m012
     - lock
     - dgn_lock_cn0.sv, C/N0 product shift
     - constant-off-by-one
     - data
     - lock_mix
     - killed
   * - m013
     - lock
     - dgn_lock_search.sv, consumed count reset
     - stuck-reset-value
     - control
     - lock_mix
     - killed
   * - m014
     - lock
     - dgn_lock_search.sv, chips needed
     - swap-plus-minus
     - control
     - lock_mix
     - killed
   * - m015
     - loop
     - dgn_loop_disc.sv, FLL product tag
     - constant-off-by-one
     - data
     - loop_random
     - survived, waived
   * - m016
     - loop
     - dgn_loop_core.sv, aiding step
     - swap-eq-ne
     - control
     - loop_random
     - killed
   * - m017
     - loop
     - dgn_loop_disc.sv, tap sum loop
     - swap-lt-le
     - data
     - loop_random
     - killed
   * - m018
     - timebase
     - dgn_timebase.sv, record valid set
     - stuck-reset-value
     - control
     - timebase_random
     - killed
   * - m019
     - timebase
     - dgn_timebase.sv, tick set loop
     - constant-off-by-one
     - control
     - timebase_first_channel
     - killed
   * - m020
     - host
     - dgn_host_ring.sv, full flag reset
     - stuck-reset-value
     - control
     - host_dma_stream
     - survived, proved equivalent
   * - m021
     - host
     - dgn_host_ring.sv, ring reset
     - invert-condition
     - control
     - host_dma_stream
     - killed
   * - m022
     - host
     - dgn_host_axil.sv, read start
     - swap-eq-ne
     - control
     - host_dma_stream
     - killed, row since removed
   * - m023
     - host
     - dgn_host_regs.sv, read data reset
     - stuck-reset-value
     - data
     - host_dma_stream
     - survived, waived
   * - m025
     - lane
     - dgn_lane_accum.sv, tap loop
     - constant-off-by-one
     - data
     - lane_gold_ca
     - killed
   * - m026
     - lane
     - dgn_lane_accum.sv, accumulate valid
     - invert-condition
     - control
     - lane_gold_ca
     - killed
   * - m029
     - codegen
     - dgn_codegen.sv, component loop
     - constant-off-by-one
     - data
     - codegen_memory
     - killed
   * - m030
     - codegen
     - dgn_codegen_comp.sv, secondary code address
     - swap-plus-minus
     - data
     - codegen_memory
     - killed
   * - m031
     - sched
     - dgn_sched_cmd.sv, context request
     - swap-eq-ne
     - control
     - sched_commands
     - killed
   * - m033
     - fft
     - dgn_fft_seq.sv, dwell entry latch
     - invert-condition
     - control
     - fft_engine_cache
     - killed
   * - m034
     - fft
     - dgn_fft_wr.sv, beat maximum
     - invert-condition
     - data
     - fft_engine_basic
     - killed
   * - m035
     - fft
     - dgn_fft_feed.sv, third read stage advance
     - invert-condition
     - control
     - fft_engine_basic
     - killed
   * - m036
     - fft
     - dgn_fft_feed.sv, region read flag
     - swap-eq-ne
     - control
     - fft_engine_recompute
     - killed
   * - m037
     - det
     - dgn_det_interp.sv, divider step
     - swap-plus-minus
     - control
     - det_interp
     - killed
   * - m039
     - det
     - dgn_det_accum.sv, cell sum loop
     - constant-off-by-one
     - data
     - det_random
     - killed
   * - m040
     - det
     - dgn_det_scan.sv, read pipeline kill
     - drop-term
     - control
     - det_kill
     - killed
   * - m041
     - acq
     - dgn_acq_in_ring.sv, stale word halt
     - drop-term
     - control
     - acq_in_overrun
     - killed
   * - m044
     - acq
     - dgn_acq_regs.sv, pending flush
     - invert-condition
     - control
     - acq_regs_ends
     - killed
   * - m045
     - acq
     - dgn_acq_in.sv, ring reader gate
     - swap-eq-ne
     - control
     - acq_in_capture
     - killed
   * - m046
     - acq
     - dgn_acq_in.sv, ring reader arm
     - drop-term
     - control
     - acq_in_kill_wait
     - survived, proved equivalent
   * - m047
     - lane
     - dgn_lane.sv, dump count
     - swap-plus-minus
     - control
     - lane_gold_ca
     - killed
   * - m048
     - lane
     - dgn_lane.sv, base chip at a code epoch
     - swap-plus-minus
     - data
     - lane_epoch_edge
     - killed

Of the 41 rows, 36 are killed, m015 and m023 are waived, and m001, m020 and
m046 survive their tests and are proved equivalent. No row is undecided, so
the run passes. Thirty of the 41 lines are control logic. Since that run,
m038 (the scan's bank step in dgn_det_scan.sv) has left the table with its
line, because the scan now takes each finished bin's slot from a queue, and
the rows on lines of the acquisition units that moved name their new lines.

Test and line changes
=====================

The six rows in the table below name a different test or line than before.
In the earlier CI run, which covered eight units, m019 survived and m013 and
m014 were undecided.

.. list-table:: Rows changed
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - Change
     - Reason
   * - m008
     - sched_commands to sched_err_wait
     - The row survived sched_commands, where no refused command waits in
       its holding register while a command of another channel or operation
       is at the queue head, so a record built from the queue head matched.
   * - m010
     - sched_commands to sched_round_robin
     - The row survived sched_commands, where the channel served last is
       never ready again at the same lag as another channel at the next pick.
   * - m013
     - line 190 to 194
     - The line moved when the secondary-code search was changed. Its text is
       unchanged.
   * - m014
     - line 101 to 102
     - As m013.
   * - m019
     - timebase_random to timebase_first_channel
     - See below.
   * - m016
     - loop_random to loop_closed
     - The mutant stalls the loop processor, and loop_random then ends only
       at its cycle watchdog, which a loaded machine did not reach within the
       wall-clock limit of 600 s, so the row was undecided. loop_closed
       fails its drain check after a few seconds.

Later RTL changes moved the lines of m015 to m017 (loop processor), m025,
m026, m029, m030 and m047 (lane and code generator), m033 (FFT sequencer) and
m041 and m044 to m046 (acquisition input). Their text is unchanged and only
the line numbers were followed. The line of m032 (the BOC offset shift of the
lane) is gone since the tap offsets were narrowed, so m032 left the table and
m048 was drawn in its place with seed 32.

Row m019 starts the loop that builds the tick set at channel 1, so bit 0 of
the set is never assigned. The tests are built with ``--x-initial unique``,
so the bit keeps a random value for the whole run. With the value 1 the
mutant behaves as the original while channel 0 is active, and the random
test with its fixed seed did not tell the two apart. timebase_first_channel
runs two ticks with channel 0 alone, each of which must give its measurement
record and then its marker, and then two ticks with only channel 1 active,
whose markers must not wait for channel 0. Whichever value the bit takes, one
half of the test fails. In the run behind the results table the bit was
set. The mutant's simulation was also run with seeds 1 to 6, both values
occurred (seeds 1 and 4 gave 0), and every run failed.

sched_err_wait holds the error output not ready while two refused commands
(START of channel 5 and STOP of channel 6) and a CONFIGURE and READBACK of
channel 7 pass through the queue. The second refusal waits in its holding
register while channel 7 is at the queue head, and its record must still
carry channel 6 and STOP. sched_round_robin serves channel 0 alone, then
makes channels 0 and 1 ready at the same lag in one clock. Round robin from
the last channel served requires channel 1 to be dispatched first.

Row m004 keeps its test. The ring testbench now checks the bank schedule in
every ring test against its own count from reset. The schedule starts with
lane port 0 in the first clock after reset, lane port p reads the banks only
in slot p, the acquisition port in slot 4 and the writers in slot 5. Because
the ports show the schedule only through their latencies, the checker probes
the bank enables inside the ring.

Survivors
=========

Waived rows
-----------

Two rows are waived, with their reasons in the table header. Row m015 moves
the products Ir*I and Qr*Q of the FLL dot product onto each other's MAC tag,
and the two tags are read only as their sum. Row m023 resets the read-data
register to all ones, and that register is written before every response.

Equivalence with the Yosys passes
---------------------------------

``dv/mutants/eqy/equiv.py`` reads the original design from ``rtl/`` and the
mutant from a copy made as the mutant script makes it. Submodules that the
fault cannot reach are cut out of both designs, so their inputs become
compared outputs and their outputs become shared inputs. The mutated
register, and wires that only carry it, are left unmatched. equiv_simple and
equiv_induct over two steps must then prove every other signal and every
port equal. Each row also has a control, a second change that lets the fault
reach a port, and the control must leave cells unproven. The settings of
each row are in ``dv/mutants/eqy/<row>.equiv``.

The table below gives both proofs, as run by ``make mutants-equiv``.

.. list-table:: Equivalence proofs
   :header-rows: 1
   :widths: 7 11 30 24 12 16

   * - Row
     - Top
     - Cut out
     - Unmatched
     - Proof
     - Control
   * - m001
     - dgn_fe
     - CDC FIFOs, blanking, histograms, stream datapaths
     - rf_valid_r
     - proved, 3,607 cells, 1.0 s
     - unproven, as expected
   * - m020
     - dgn_host
     - command queue, code memory window
     - full_r of the three rings, ring status wires
     - proved, 37,267 cells, 100 s
     - unproven, as expected

Row m001 resets the RF input valid register to one. That register is read
only by the sample write, together with the synchronized core flag, and the
same sample-domain reset clears the synchronizer. The passes treat the two
clocks of ``dgn_fe`` as one. To cover every order of sample and core clocks,
core_up_r, the one core-domain register that the sample-domain logic reads
outside the FIFOs, is cut into a free input, and the core-domain logic is the
same in both designs and sees equal inputs. The control drops the core flag
from the sample write.

Row m020 resets the full flag of a host record ring to one. In the first
clock after reset active_r holds the ring's ready low, so the flag reaches
only the ring status. The status is read into the register response only for
a request from the AXI4-Lite slave, which cannot arrive in that clock. The
status wires between the ring and the read multiplexer are left unmatched,
and the read stage registers behind them are compared. The control drops
active_r from the ring's ready.

Equivalence with a miter
------------------------

Row m046 drops the kill term from the arm of the ring reader in
``dgn_acq_in``. The proof ``dv/mutants/eqy/m046.sby`` compares two ring
readers, one armed as ``dgn_acq_in`` arms it and one as the mutant does,
with stop driven by kill or the end of capture, the stream held within a job
and the reader armed only while it is idle. Every port is compared where its
valid qualifies it.

On an earlier reader, task race failed with a counterexample of six steps. A
request still waiting from the previous job when the next job armed the
reader and was killed in the same clock kept its stream in the original and
took the new stream in the mutant. The same reading showed a fault in the
original, because an arm without a kill also changed the stream of a waiting
request. The reader now keeps the stream of a request in its own register,
and assertion a_req_stable covers the stream as well as the block. Test
acq_in_kill_wait covers the case, and it failed on the earlier reader at the
third job without the mutant and at the second job with it. With the stream
held, task race passes (abc pdr, unbounded), so m046 is equivalent on the
current reader under the assumptions listed above, and it survives
acq_in_kill_wait as an equivalent mutant must. Task no_wait, which adds the
condition that no request waits at an arm, passed on the earlier reader and
was not run again.

Tracking and host rows
======================

Rows m100 to m161 add six rows to each tracking and host unit. In each unit
three lines were drawn by ``scripts/mutants.py draw --first-id`` with the seed
of the unit (5101 fe, 5102 codegen, 5103 lane, 5104 lock, 5105 loop, 5106
timebase, 5107 host, 5108 sched, 5109 ring), and three were placed by hand in
the logic that the rules of the specification rest on most. These are the clear
handshake of the clock-crossing FIFOs of the front end, code period and
word wraps, the stale check of the lane and the event queue, sync and index
correction of the lock unit, the dump checks of the loop processor, the marker
masks of the time base, command shadow commit, DMA ordering and PI write-back
of the host, the interlock, overrun check and dispatch order of the
scheduler, and the overrun check of the ring at every read. The scheduler and
ring rows were drawn last and only from ``dgn_sched_disp.sv``,
``dgn_sched_pick.sv`` and ``dgn_ring_reader.sv``, where the dispatch order and
the overrun checks sit. Rows m104 and m105 did not build, because Verilator
rejects the signal that each left unused, so they left the table, and m160
and m161 were placed in their stead.

The table below gives the result of every new row. The results come from runs
of ``scripts/mutants.py run`` by unit with two jobs, and every row was run
again in the run of ``make mutants-ci`` given under run times.

.. list-table:: Tracking and host mutant results
   :header-rows: 1
   :widths: 7 9 30 16 8 8 20 14

   * - Row
     - Unit
     - Line
     - Operator
     - Origin
     - Logic
     - Test
     - Result
   * - m100
     - fe
     - dgn_fe.sv, instant valid of playback
     - drop-term
     - drawn
     - control
     - fe_playback
     - killed
   * - m101
     - fe
     - dgn_fe_hist.sv, histogram valid
     - stuck-reset-value
     - drawn
     - control
     - fe_hist
     - killed
   * - m102
     - fe
     - dgn_fe_blank.sv, blanking look-ahead
     - invert-condition
     - drawn
     - control
     - fe_blank
     - killed
   * - m103
     - fe
     - dgn_clear_hs.sv, request rise after the acknowledge falls
     - drop-term
     - by hand
     - control
     - common_async_fifo_clear_burst
     - killed
   * - m160
     - fe
     - dgn_clear_hs.sv, request fall only after the clear
     - drop-term
     - by hand
     - control
     - common_async_fifo_clear_burst
     - killed
   * - m161
     - fe
     - dgn_async_fifo.sv, write pointer zeroed while answering
     - drop-term
     - by hand
     - control
     - common_async_fifo_fast_write
     - killed
   * - m106
     - codegen
     - dgn_codegen.sv, memory fetch issue
     - invert-condition
     - drawn
     - control
     - codegen_memory
     - killed
   * - m107
     - codegen
     - dgn_codemem.sv, code memory reset
     - invert-condition
     - drawn
     - control
     - codegen_memory
     - killed
   * - m108
     - codegen
     - dgn_codegen_comp.sv, LFSR A top bit
     - swap-plus-minus
     - drawn
     - data
     - codegen_lfsr
     - killed
   * - m109
     - codegen
     - dgn_codegen_comp.sv, primary period wrap
     - swap-eq-ne
     - by hand
     - control
     - codegen_wrap
     - killed without coverage counters, survives with them (Method)
   * - m110
     - codegen
     - dgn_codegen_comp.sv, secondary index wrap
     - swap-eq-ne
     - by hand
     - control
     - codegen_wrap
     - killed
   * - m111
     - codegen
     - dgn_codegen_comp.sv, memory word crossing
     - constant-off-by-one
     - by hand
     - control
     - codegen_memory
     - killed
   * - m112
     - lane
     - dgn_lane.sv, event credit loop bound
     - swap-lt-le
     - drawn
     - control
     - lane_back2back
     - survived, proved equivalent
   * - m113
     - lane
     - dgn_lane_issue.sv, third load stage
     - invert-condition
     - drawn
     - control
     - lane_back2back
     - killed
   * - m114
     - lane
     - dgn_lane_issue.sv, tick flag clear after the tick
     - stuck-reset-value
     - drawn
     - control
     - lane_tick_sweep
     - survived, proved equivalent
   * - m115
     - lane
     - dgn_evq.sv, event queue push
     - swap-eq-ne
     - by hand
     - control
     - lane_evq
     - killed
   * - m116
     - lane
     - dgn_lane.sv, stale word discard at every read
     - drop-term
     - by hand
     - control
     - lane_stale
     - killed
   * - m117
     - lane
     - dgn_lane.sv, stale flag kept for the block
     - stuck-reset-value
     - by hand
     - control
     - lane_stale
     - killed
   * - m118
     - lock
     - dgn_lock_cn0.sv, C/N0 start
     - invert-condition
     - drawn
     - control
     - lock_mix
     - killed
   * - m119
     - lock
     - dgn_lock_search.sv, unique match
     - swap-eq-ne
     - drawn
     - control
     - lock_mix
     - killed
   * - m120
     - lock
     - dgn_lock_search.sv, chip position step
     - swap-plus-minus
     - drawn
     - control
     - lock_secsync_short
     - killed
   * - m121
     - lock
     - dgn_lock_sync.sv, generation test of a carried correction
     - swap-eq-ne
     - by hand
     - control
     - lock_regen
     - killed
   * - m122
     - lock
     - dgn_lock_sync.sv, bit sync count threshold
     - drop-term
     - by hand
     - control
     - lock_bitsync
     - killed
   * - m123
     - lock
     - dgn_lock_sync.sv, index correction of bit sync
     - swap-plus-minus
     - by hand
     - data
     - lock_bitsync
     - killed
   * - m125
     - loop
     - dgn_loop_coef.sv, coefficient index
     - constant-off-by-one
     - drawn
     - data
     - loop_random
     - killed
   * - m126
     - loop
     - dgn_loop_core.sv, MAC idle
     - swap-eq-ne
     - drawn
     - control
     - loop_random
     - killed
   * - m127
     - loop
     - dgn_loop_core.sv, dump session check
     - swap-eq-ne
     - by hand
     - control
     - loop_random
     - killed
   * - m128
     - loop
     - dgn_loop_core.sv, dump generation check
     - swap-eq-ne
     - by hand
     - control
     - loop_random
     - killed
   * - m129
     - loop
     - dgn_loop_core.sv, MAC batch start
     - swap-eq-ne
     - by hand
     - control
     - loop_closed
     - killed
   * - m130
     - timebase
     - dgn_timebase.sv, marker word 0
     - constant-off-by-one
     - drawn
     - data
     - timebase_random
     - killed
   * - m131
     - timebase
     - dgn_timebase.sv, slot update loop bound
     - swap-lt-le
     - drawn
     - control
     - timebase_random
     - survived, proved equivalent
   * - m132
     - timebase
     - dgn_timebase.sv, arrival cut bound
     - drop-term
     - drawn
     - control
     - timebase_stop
     - survived, proved equivalent
   * - m133
     - timebase
     - dgn_timebase.sv, stream mask of the markers
     - swap-eq-ne
     - by hand
     - control
     - timebase_stream
     - killed
   * - m134
     - timebase
     - dgn_timebase.sv, stopped-stream bound of a waiting tick
     - swap-lt-le
     - by hand
     - control
     - timebase_stream_bound
     - killed
   * - m135
     - timebase
     - dgn_timebase.sv, mask update of unforced entries
     - invert-condition
     - by hand
     - control
     - timebase_stop
     - killed
   * - m136
     - host
     - dgn_host_dma.sv, burst tracker count
     - swap-plus-minus
     - drawn
     - control
     - host_dma_stream
     - killed
   * - m137
     - host
     - dgn_host_regs_stream.sv, stream register select
     - swap-eq-ne
     - drawn
     - control
     - host_registers
     - killed
   * - m138
     - host
     - dgn_host_regs_global.sv, OVERRUN write decode loop
     - constant-off-by-one
     - drawn
     - control
     - host_overrun_clear
     - killed
   * - m139
     - host
     - dgn_host_regs_cmd.sv, shadow word write
     - swap-eq-ne
     - by hand
     - control
     - host_cmdq
     - killed
   * - m140
     - host
     - dgn_host_dma.sv, outstanding burst limit
     - swap-lt-le
     - by hand
     - control
     - host_dma_stream
     - killed
   * - m141
     - host
     - dgn_host_ring.sv, write-back busy clear
     - drop-term
     - by hand
     - control
     - host_dma_stream
     - killed
   * - m142
     - sched
     - dgn_sched_disp.sv, lane register load
     - invert-condition
     - drawn
     - control
     - sched_commands
     - killed
   * - m143
     - sched
     - dgn_sched_disp.sv, lane reservation
     - stuck-reset-value
     - drawn
     - control
     - sched_commands
     - killed
   * - m144
     - sched
     - dgn_sched_disp.sv, delta register reset
     - stuck-reset-value
     - drawn
     - data
     - sched_commands
     - survived, proved equivalent
   * - m145
     - sched
     - dgn_sched_disp.sv, overrun at dispatch
     - swap-lt-le
     - by hand
     - control
     - sched_overrun
     - killed
   * - m146
     - sched
     - dgn_sched.sv, interlock on owed loop results
     - drop-term
     - by hand
     - control
     - sched_interlock
     - killed
   * - m148
     - ring
     - dgn_ring_reader.sv, reader reset
     - invert-condition
     - drawn
     - control
     - ring_restart
     - killed
   * - m149
     - ring
     - dgn_ring_reader.sv, return stage reset
     - invert-condition
     - drawn
     - control
     - ring_restart
     - killed
   * - m150
     - ring
     - dgn_ring_reader.sv, request pop
     - invert-condition
     - drawn
     - control
     - ring_restart
     - killed
   * - m151
     - ring
     - dgn_ring_reader.sv, stale distance at every read
     - swap-plus-minus
     - by hand
     - control
     - ring_stale
     - killed
   * - m152
     - ring
     - dgn_ring_reader.sv, stale limit
     - constant-off-by-one
     - by hand
     - control
     - ring_stale
     - killed
   * - m153
     - ring
     - dgn_ring_reader.sv, slot of an old block
     - swap-lt-le
     - by hand
     - control
     - ring_stale
     - killed
   * - m162
     - sched
     - dgn_sched_disp.sv, lag of the oldest-first order
     - swap-eq-ne
     - by hand
     - control
     - sched_oldest_first
     - killed

Of the 54 new rows, 49 are killed, and m112, m114, m131, m132 and m144
survive every test and are proved equivalent. m147 left the table when the
scheduler's dispatch keys became a sweep, because its line is gone, and m162
was placed on the line that now computes the same lag. Forty-nine of the 54 lines are
control logic. With the earlier rows the table then held 95 rows, of which 85 were
killed, m015 and m023 were waived and eight were proved equivalent.

New and sharpened tests
-----------------------

Rows m120, m129 and m133, and m016 of the earlier rows, survived their first
test or ran into its time-out, and another existing test kills them. Rows
m103, m134, m138, m141, m160 and m162 are killed by the tests in the table
below, which check rules of the specification and pass on the unmutated RTL.

.. list-table:: Tests added for surviving rows
   :header-rows: 1
   :widths: 26 10 64

   * - Test
     - Rows
     - Stimulus and check
   * - common_async_fifo_clear_burst
     - m103, m160
     - Every clear of the FIFO test is followed, 0 to 30 write clocks later,
       by a second clear, so the second clear meets the first handshake in
       every phase. Words must arrive in order and unharmed, and gaps only
       near a reset or clear.
   * - sched_oldest_first
     - m162
     - Channel 0 is served alone, then channels 0 and 1 become ready in one
       clock with lags 4 and 3. Channel 0 must go first although round robin
       alone would take channel 1.
   * - timebase_stream_bound
     - m134
     - Stream 1 stops with its first incomplete block starting exactly at
       tick 1. Tick 0 must wait for every channel, and tick 1 must be marked
       without the channels of stream 1.
   * - host_overrun_clear
     - m138
     - OVERRUN0 bits are set, other registers are written with all ones and
       OVERRUN0 must keep its bits, then a write of one bit to OVERRUN0 must
       clear that bit alone.
   * - every host test
     - m141
     - The host testbench follows every burst on the AXI4 port, and a second
       single-beat write-back to an address with one outstanding fails the
       test.

The FIFO scoreboard first counted no event for the power-up reset. With
seed 204 and the mutant build flags, word 0 was written before the write side
saw the read side's power-up request and was dropped, and the new test failed
at 148 ns on the unmutated RTL. The power-up reset was then made an event of
the scoreboard. That loss came from the power-up state of the clear
handshake, which has since been fixed (see the clear handshake rows after
the power-up change below), so the power-up reset is no longer an event and
a word lost after it fails the test.

Clear handshake rows after the power-up change
----------------------------------------------

The pending flag of ``dgn_clear_hs.sv`` is now dropped while the request is
high, so that a power-up value cannot start a second handshake after the
power-up reset. The rows on ``dgn_clear_hs.sv``, ``dgn_async_fifo.sv``,
``dgn_pulse_sync.sv``, ``dgn_hs_sync.sv`` and ``dgn_sync2.sv`` were run
again, and row m163 was placed by hand on the changed line with
``scripts/mutants.py place``. The lines of m103, m160 and m161 did not move.
No row stands on the synchronizers. The results are given in the table
below, from ``make mutants MUTANT_ROWS="m103 m160 m161 m163" JOBS=2``, with
the check that failed first.

.. list-table:: Clear handshake rows
   :header-rows: 1
   :widths: 7 33 12 22 26

   * - Row
     - Line
     - Operator
     - Test
     - Result
   * - m103
     - dgn_clear_hs.sv, request rise after the acknowledge falls
     - drop-term
     - common_async_fifo_clear_burst
     - killed, a_rise_after_ack_fell
   * - m160
     - dgn_clear_hs.sv, request fall only after the clear
     - drop-term
     - common_async_fifo_clear_burst
     - killed, a_fall_after_ack
   * - m161
     - dgn_async_fifo.sv, write pointer zeroed while answering
     - drop-term
     - common_async_fifo_fast_write
     - killed, a_wr_no_overflow
   * - m163
     - dgn_clear_hs.sv, pending flag dropped while the request is high
     - drop-term
     - common_async_fifo_power_up_1
     - killed, a_pending_only_while_low

Row m163 keeps the flag beside a high request, so every clear runs a second
handshake after its first. The earlier design, which kept the flag only when
it was already set, is no row of the table, because no operator of the fixed
list gives it. On that design common_async_fifo_power_up_1 to _4 and
common_async_fifo_slow_write fail by a lost word.

Equivalence proofs of the new rows
----------------------------------

Five of the new rows survive every test and are proved equivalent by
``make mutants-equiv``, which runs ``dv/mutants/eqy/equiv.py``. Rows with a
settings file ``<row>.equiv`` are proved with the Yosys passes as described
above. A row with a settings file ``<row>.miter`` is proved with SymbiYosys.
The mutated module is renamed in its copy, a miter in
``dv/mutants/eqy/<row>_miter.sv`` holds both modules side by side, and the
miter's assertions are proved by k-induction. Each proof has a control that
must fail, as above.

.. list-table:: Equivalence proofs of the new rows
   :header-rows: 1
   :widths: 7 14 44 35

   * - Row
     - Top
     - Reason
     - Proof
   * - m112
     - dgn_lane
     - The extra pass of the event credit loop writes ev_added[SETS] and
       ev_removed[SETS], outside both arrays, so the writes are dropped.
     - proved, one step, 13,133 cells, 26 s, submodules cut out
   * - m131
     - m132_env
     - The extra pass of the slot update loop writes slot_upd[SLOTS], outside
       the array.
     - proved, one step, 5,834 cells, 157 s, four channels and two streams
   * - m132
     - m132_env
     - An arriving tick holds only channels whose stream ran when it arrived,
       and a stream that stops in the next clock did not run then, so the
       arrival cut meets no channel of the set.
     - proved, two steps, 5,740 cells, 122 s, four channels and two streams
   * - m144
     - dgn_sched_disp
     - form_deltas_r is written in every clock after reset, and the record
       built from it is taken only with form_valid_r, which is low in the
       first clock after reset.
     - proved, two steps, 12,171 cells, 573 s, eight channels and one
       stream
   * - m114
     - m114_miter
     - A block holds at most one tick. After the tick the beat count of the
       set only rises until the last beat, and the set is not fired again
       until a load sets the flag afresh, so the kept flag never meets its
       tick offset again.
     - proved, k-induction at depth 1, 35 s, control fails at depth 10

Row m132 rests on a rule of the specification, that CONFIGURE of an active
channel is refused, so a channel active in one clock has the same stream in
the next. The frame ``m132_env`` holds the stream of such a channel, and
m131 is proved in the same frame. The cut and the arrival entry of the time
base differ in clocks without an arrival, where no register takes them, and
are left unmatched. At 64 channels the proof of m131 passed in 385 s, and its
control did not finish within the limit of 900 s, so the proof at four
channels is the one recorded.

The miter of m114 assumes the rules by which the lane uses its issue stage,
and these rules are not proved here: a set is loaded in the order of the three load
stages, only a loaded set that has not issued its last beat is fired, the
run pointer selects the fired set, and a set is not loaded while it runs. It
compares every output where the lane reads it, the issue record when its
valid is set, the event count, advance and beat of a running set, and the
state of a loaded set. Its invariants state that both copies hold the same
registers of every loaded set except the tick flag, which differs only after
the set's tick has passed. The control sets the tick flag at every load.

Open points
-----------

* The proof of m132 shows that the arrival cut of the time base meets no
  channel while CONFIGURE of an active channel is refused, so that logic
  has no effect at the ports of the time base.
* The miter of m114 rests on the lane's load and fire rules, which are
  assumed and not proved. Rows m131 and m132 are proved at four channels and
  m144 at eight. A first control of m144, which took the record into a lane
  register without its valid, did not finish within 900 s, so its control
  sets the valid in the first clock after reset instead.
* A mutant that stalls a loop test ends only at its watchdog of 16,000,000
  clocks, which a loaded machine may not reach within 600 s. Such a row is
  undecided, as m016 was with loop_random.
* Every mutant is verilated in full, since only the C++ compile is cached,
  and no row starts before every unmutated test has run.

Acquisition rows
================

The rows of the FFT engine, the detector and the acquisition input were drawn
with seed 4101, four per unit. Two acquisition input rows (m042, m043) did
not build, because Verilator rejects the signal that each left unused. They
left the table and were replaced by two rows drawn with seed 4102. Ten of the
twelve lines are control logic, which is more than the half in control logic
that the mutant table calls for. The draw was not repeated to balance it.

Row m033 first named fft_engine_verify and survived it. Every verification
job of that test has at most four codes, so each dwell code is still held in
the four-entry code-spectrum cache, and the entry that the mutant latches is
the right one by chance. fft_engine_cache kills it, because the stray pin
that the mutant leaves changes the replacement order. A verification job
with more codes than cache entries, which makes a dwell look up a code that
has been replaced, is not yet in the engine tests.

Acquisition rows placed by hand
===============================

Rows m400 to m429 were placed by hand with ``scripts/mutants.py place`` in
the control that decides the results of the acquisition units. In the
acquisition input these are the premix, the resampler dump, the half-block
split, the capture slot release, the overrun check and the group count of a
streamed search. In the FFT engine they are the cache tags and replacement,
the block exponent of a half-block pair, the rotation index and its wrap, the
second half-block pass and the streamed groups (group size G, bin order,
accumulator bank and premix release). In the detector they are the
second-peak exclusion across the circular wrap, the power sum that sets the
noise floor, the threshold compare, the candidate push, the first and last
bin of a search, the dwell bin and the Doppler interpolation, and the
accumulator slot check. Every line is control logic.

Rows m401 and m402 did not build, because Verilator rejects the width and the
unused signal that each left, so they left the table, and m428 and m429 were
placed in their stead. Three rows name a different test than when they were
placed. Row m418 survived acq_in_capture, whose jobs do not stream, and is
killed by acq_stream, where the second release of a half block trips the
release check of ``dgn_acq_in``. Row m427 survived det_random and is killed
by det_backpressure. Row m421 survived det_random and is killed by the new
test det_search_only. Row m426 survived acq_in_capture and is killed by the
new test acq_in_fresh_wait. Row m425 survived fft_engine_stream, whose job
with seed 91 takes no candidate and so streams no dwell, and is killed by the
new test fft_engine_stream_dwell. Rows m422 and m424 hung the engine and ran into the
wall-clock limit of 600 s, undecided, before the stall check below was added.

The table below gives the result of every row. The results come from the run
of ``scripts/mutants.py run --unit acq fft det --jobs 3`` given under run
times.

.. list-table:: Acquisition rows placed by hand
   :header-rows: 1
   :widths: 7 7 36 16 18 16

   * - Row
     - Unit
     - Line
     - Operator
     - Test
     - Result
   * - m400
     - det
     - dgn_det_scan.sv, second-peak exclusion across the wrap
     - drop-term
     - det_peaks
     - killed
   * - m403
     - det
     - dgn_det_result.sv, last bin of a search
     - swap-eq-ne
     - det_random
     - killed
   * - m404
     - det
     - dgn_det_result.sv, dwell bin that sets h*
     - swap-eq-ne
     - det_interp
     - killed
   * - m405
     - det
     - dgn_det_interp.sv, Doppler interpolation numerator
     - swap-plus-minus
     - det_interp
     - killed
   * - m406
     - det
     - dgn_det.sv, accumulator slot free
     - swap-eq-ne
     - det_group
     - killed (watchdog)
   * - m407
     - fft
     - dgn_fft_cache.sv, cache tag compare
     - swap-eq-ne
     - fft_engine_cache
     - killed
   * - m408
     - fft
     - dgn_fft_feed.sv, block exponent of a half-block pair
     - drop-term
     - fft_engine_half
     - killed
   * - m409
     - fft
     - dgn_fft_feed.sv, rotation index from the half-bin
     - constant-off-by-one
     - fft_engine_basic
     - killed
   * - m410
     - fft
     - dgn_fft_feed.sv, second half-block pass
     - drop-term
     - fft_engine_half
     - killed
   * - m411
     - fft
     - dgn_fft_seq.sv, accumulator bank of a group bin
     - swap-plus-minus
     - fft_engine_stream
     - killed
   * - m412
     - fft
     - dgn_fft_seq.sv, bin order in a group
     - swap-plus-minus
     - fft_engine_stream
     - killed
   * - m413
     - fft
     - dgn_fft_seq.sv, search bin step of G
     - swap-plus-minus
     - fft_engine_stream
     - killed
   * - m414
     - acq
     - dgn_acq_in_chain.sv, premix phase step
     - swap-plus-minus
     - acq_in_capture
     - killed
   * - m415
     - acq
     - dgn_acq_in_chain.sv, resampler dump in a beat
     - invert-condition
     - acq_in_capture
     - killed
   * - m416
     - acq
     - dgn_acq_in_chain.sv, resampler sum after a dump
     - invert-condition
     - acq_in_capture
     - killed
   * - m417
     - acq
     - dgn_acq_in_fwd.sv, zeroed half of a half block
     - swap-eq-ne
     - acq_in_capture
     - killed
   * - m418
     - acq
     - dgn_acq_in_fwd.sv, capture slot release
     - drop-term
     - acq_stream
     - killed
   * - m419
     - acq
     - dgn_acq_in.sv, groups left of a streamed search
     - swap-plus-minus
     - acq_stream
     - killed
   * - m420
     - acq
     - dgn_acq_in.sv, blocks of a streamed search
     - swap-plus-minus
     - acq_stream
     - killed
   * - m421
     - det
     - dgn_det_result.sv, candidate only with VERIFY
     - drop-term
     - det_search_only
     - killed
   * - m422
     - fft
     - dgn_fft_cache.sv, victim without references
     - swap-eq-ne
     - fft_engine_cache
     - killed (stall check)
   * - m423
     - fft
     - dgn_fft_feed.sv, rotation wrap of the read point
     - swap-plus-minus
     - fft_engine_basic
     - killed
   * - m424
     - fft
     - dgn_fft_seq.sv, premix release in a group
     - swap-plus-minus
     - fft_engine_stream
     - killed (stall check)
   * - m425
     - fft
     - dgn_fft_seq.sv, group size of a streamed dwell
     - constant-off-by-one
     - fft_engine_stream_dwell
     - killed
   * - m426
     - acq
     - dgn_acq_in_ring.sv, gate of the overrun check
     - drop-term
     - acq_in_fresh_wait
     - killed
   * - m427
     - det
     - dgn_det_result.sv, peak scale of the threshold compare
     - constant-off-by-one
     - det_backpressure
     - killed
   * - m428
     - det
     - dgn_det_scan.sv, power sum of a word
     - swap-plus-minus
     - det_random
     - killed
   * - m429
     - det
     - dgn_det_result.sv, first bin of a search
     - swap-eq-ne
     - det_random
     - killed

New and sharpened acquisition tests
-----------------------------------

The detector test det_search_only runs three search jobs without VERIFY and
with a threshold of one, so that every code with a nonzero peak passes. The
expected records and candidates come from the acquisition model, which gives
a candidate only where VERIFY is set, and the test fails if no record passed
or a candidate is left in the queue. It kills m421, which pushes a candidate
for every passing search.

The input test acq_in_fresh_wait arms a fresh verification capture while a
search pass held by the engine still reads the snapshot, and lets the ring
run 163 blocks past the armed block. No block is requested in that wait, so
the test expects no early end, and it then kills the job and expects no
overrun. In a second job the pass is released, and exactly one overrun is
expected at the first request, for the armed block and with no block
requested. It kills m426, which reports the overrun during the wait.

The FFT engine testbench now stops a running job that makes no handshake at
any port for 100,000 clocks. A mutant that hangs the engine would otherwise
run to the cycle watchdog of 40,000,000 clocks, which takes longer than the
wall-clock limit of a row, so the row would be undecided.

The FFT engine test fft_engine_stream_dwell takes a candidate for every code
and streams each dwell, at N = FFT_MAX (VK = 9) and at N = FFT_MAX / 2
(VK = 17). Every dwell pass is checked for its code, vbin, half-bin, detector
slot and model values, and the test fails unless every candidate got a
streamed dwell. Row m425 now names this test and is killed by it in the run
of ``scripts/mutants.py run --only m425 --jobs 2 --timeout 900``. The fourth
bin of the first dwell trips the group size assertion of the FFT sequencer,
and with assertions off the testbench's detector slot check fails on the same
job. The results above are from the earlier run.

Of the 28 rows, 26 were killed in the run of the acquisition units, m422
and m424 by the stall check of the FFT engine testbench. m425 and m426
survived it and were then killed, each in a run of that row alone
(``scripts/mutants.py run --only m425`` and ``--only m426``, two jobs,
900 s limit), by the tests named in the table, and the other rows were not
run again. With the earlier rows the
acquisition units hold 39 rows.

Run times
=========

The table below gives the wall time of the CI set, from a fresh work folder
(so the unmutated baseline builds are included), with three jobs in parallel
unless the row says otherwise, on an eight-core machine shared with other
work.

.. list-table:: Wall time of the CI set
   :header-rows: 1
   :widths: 34 12 18 18 18

   * - Set
     - Rows
     - Wall time
     - Processor time
     - Load average
   * - Eight units, before fe, ring, sched and host were added
     - 26
     - 25 min 23 s
     - 47 min 30 s
     - about 20
   * - Every unit
     - 41
     - 36 min 36 s
     - 74 min 0 s
     - about 17
   * - Every unit, two jobs, before the row build changes
     - 41
     - 50 min 51 s
     - 51 min 6 s
     - 35 to 49
   * - Every unit, three jobs, with ccache and the new rows
     - 95
     - 46 min 54 s
     - 48 min 45 s
     - 44 to 49
   * - Acquisition units (acq, fft, det), three jobs, warm ccache
     - 39
     - 19 min 38 s
     - 36 min 3 s
     - about 20

The last two rows were measured with ``make mutants-ci`` from a fresh
build folder, so the unmutated builds, the Verilator run-time objects and an
empty ccache folder are included. The processor time is the user and system
time of every process of the target. In the run before the change, m016 ran
into the wall-clock limit of 600 s and was undecided, and that run is counted.
In the run after the change, about 22 min of processor time went to the
unmutated builds and runs of the 50 tests, which no longer share the models
of make test, and the 95 rows took about 17 s each, against about 75 s per
row before. In that run m144 survived, because its proof was recorded only
afterwards, so the target failed on it.

The row of the acquisition units was measured with ``scripts/mutants.py run
--unit acq fft det --jobs 3 --timeout 600``, which runs the acquisition rows
of ``make mutants-ci``. Its work folder held the ccache objects and the
Verilator run-time objects of earlier runs, so it is not a fresh-folder
figure. The FFT engine and detector testbenches had changed since the
earlier runs, so their unmutated builds were made again. In that run 36 rows were
killed, m046 survived as proved, and m425 and m426 survived.

The proofs of ``make mutants-equiv`` are not part of ``make mutants-ci``.
Both proofs with their controls took 4 min 8 s of wall time on the same
machine. On an earlier reader the proof tasks of ``m046.sby`` took 11 s (race,
failed) and 542 s (no_wait), and on the current reader task race passes in
209 s of process time.

Top-level assertion rows
========================

Rows m300 to m312 are written by hand, one for each assertion of the
top-level checker ``dgn_top_check`` (see the top-level checker in the formal
proofs document), and are not drawn. Each plants a fault that the assertion
must report, and its named test is a top-level test, so a row builds the
whole design. Their unit is given as top, which keeps them out of
``make mutants-ci``. The operator names the kind of change, as in the drawn
rows, where it is one of the fixed list, and otherwise describes it: a wrong
signal on a port of a unit instance (wrong-signal), an added or dropped term,
a lowered limit (reduce-limit) and an added constant (add-constant). Four
rows change the port connections of dgn_top and one its AXI4 write valid
output, where the units' own assertions cannot see the fault.

The rows were run with ``make mutants MUTANT_ROWS="m300 ... m312" JOBS=3
TEST_TIMEOUT=3600`` on a machine shared with other work, and the rows changed
afterwards were run again on their own in the same way. A row counts as shown
only when the log of its test ends at the named assertion of
``dgn_top_check``. The last five lines of the test's log are also in the
row's own log.

The four rows changed last (m302, m308, m311 and m312) were run again with
``make mutants MUTANT_ROWS="m302 m308 m311 m312" JOBS=2 TEST_TIMEOUT=3600`` on
a machine shared with other work, without ccache, so each row compiled the
whole model. All four were killed, in 7 min 53 s of wall time and 18 min 15 s
of processor time (user and system) of the target, with the unmutated build of
an earlier run of the target brought up to date. Two earlier runs of the same
target, before the last changes to the test memory and the test rule, gave the
same four results.

After the owed-result count of ``a_results_before_dispatch`` was limited to
the channels of each clock's dumps and result, and the harness began to
settle inputs driven after a rising edge at the falling edge of the same
clock, rows m302, m305, m306 and m309 were run with ``make mutants
MUTANT_ROWS="m302 m305 m306 m309" JOBS=2``. All four were killed, each at its
own assertion of ``dgn_top_check``. The other nine rows were not run again
after these changes.

.. list-table:: Top-level assertion rows
   :header-rows: 1
   :widths: 7 24 32 15 22

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - m300
     - dgn_ring_reader.sv, reader issue credit
     - The reader keeps one word in flight instead of two
     - top_gps_l1
     - killed by a_ring_word_ahead
   * - m301
     - dgn_sched_disp.sv, dispatch valid clear
     - A taken dispatch stays offered, so a lane takes the block again
     - top_gps_l1
     - killed by a_blocks_in_order
   * - m302
     - dgn_sched.sv, channel ready
     - A channel is ready with loop results owed
     - top_backlog
     - killed by a_results_before_dispatch
   * - m303
     - dgn_sched.sv, loop result apply
     - Results of the channel's generation are dropped and others applied
     - top_gps_l1
     - killed by a_result_in_slot
   * - m304
     - dgn_evq.sv, queue push
     - The queue pushes whenever it has room, with or without a lane event
     - top_gps_l1
     - killed by a_evq_no_overflow
   * - m305
     - dgn_sched_cmd.sv, first tick at START
     - The first tick's stream index is one sample late
     - top_tick_all
     - killed by a_tick_latch_index
   * - m306
     - dgn_top.sv, host BREADY
     - The host takes RREADY as a write response's ready too
     - top_axil_order
     - killed by a_axil_response_hold
   * - m307
     - dgn_top.sv, host WVALID
     - The host takes AWVALID as write data too
     - top_axil_order
     - killed by a_axil_response_requested
   * - m308
     - dgn_top.sv, DMA WREADY
     - The record writer takes AWREADY as WREADY
     - top_backlog_axi_unchecked
     - killed by a_axi_valid_hold
   * - m309
     - dgn_host_dma.sv, AWPROT
     - AWPROT is 1
     - top_gps_l1
     - killed by a_axi_burst_shape
   * - m310
     - dgn_host_dma.sv, record beat count
     - A record burst is one beat with WLAST
     - top_gps_l1
     - killed by a_axi_wlast
   * - m311
     - dgn_top.sv, DMA AWREADY
     - The record writer sees AWREADY only with WREADY, so the port repeats addresses
     - top_backlog_axi_unchecked
     - killed by a_axi_outstanding
   * - m312
     - dgn_top.sv, AXI4 WVALID
     - WVALID is low in the last beat of every burst, which the record writer counts as sent
     - top_backlog_axi_unchecked
     - killed by a_axi_response_after_last

Each of the 13 assertions is the first check to fail on its row. The four
rows changed last end at the messages in the table below, which also gives
the core cycle of the failure.

.. list-table:: Failing message of the rows changed last
   :header-rows: 1
   :widths: 8 62 14

   * - Row
     - Message
     - Core cycle
   * - m302
     - dgn_top_check: channel dispatched before every result of its dumps arrived
     - 36,597
   * - m308
     - dgn_top_check: AXI4 address or beat dropped or changed before ready
     - 82,275
   * - m311
     - dgn_top_check: more than eight bursts outstanding
     - 88,010
   * - m312
     - dgn_top_check: write response taken before the last beat of its burst
     - 90,600

Row m302 survived top_gps_l1 and top_r5, because in both every loop result
arrives before its channel is otherwise ready for its next block. In
top_backlog 16 channels start 24 blocks behind the write block with a code
period of exactly one block (256 chips at four samples a chip), and the epoch
falls just before the block boundary. Every block therefore ends in a pilot
dump. The channel's next block is already complete when the block is written
back, and the loop processor needs about 74 clocks for each dump, so the next
block is ready except for its owed result. The test checks on the model that
each of the 480 dumps of the run falls in the last 16 samples of its block,
and compares every record and the readback of every channel with the model. By
reading, the scheduler's own a_dispatch_interlock fails on the same dispatch
of the mutant. The run stops at the first message, which in the mutant build
is the checker's.

The test memory of the top-level bench checks the rules of a_axi_valid_hold,
a_axi_outstanding and a_axi_wlast itself, one clock before the bound assertion
samples them, and answers a burst only after it has checked WLAST on its last
beat. Rows m308, m311 and m312 therefore run top_backlog_axi_unchecked, which
is top_backlog with the plusarg ``+axi_checks=0``. It turns off the checks of
the memory that dgn_top_check also makes (AW and W held stable while waiting,
AWID, AWSIZE, AWBURST, AWCACHE, AWPROT and AWLEN, at most eight outstanding
bursts and WLAST on the last beat), and the memory then answers a burst after
AWLEN + 1 beats whatever their WLAST. The run is defined for these rows only
and is not in the test list of ``make test``, where every check of the memory
stays on. In top_backlog the write responses to the records of the tick are
held for 6,000 clocks and the record writer reaches eight outstanding bursts,
so a repeated address of m311 takes the count past eight. On top_gps_l1 m311
had failed first at a_axi_wlast.

Rows m304, m306 and m307 first planted other faults. m304 first offered the
lanes ready while the event queue was full. Its test (top_r5) ran for 30
minutes of wall time without a result, so it was stopped, and the row was
changed to a queue that pushes without a lane event. m306 first wired the read
channel's ready to BREADY, which holds the first write response until the test
memory reports a response before its address. Row m307 first dropped the held
read address from the read start, which the test memory also reports first.
Row m312 first gave the record writer WREADY only together with AWREADY, so
the port repeated beats. With the memory's checks off the memory then
completes a burst before the design's last beat, but the WLAST beat is taken
before the response, so a_axi_wlast fails first on the extra beats. That fault
was run once on top_backlog_axi_unchecked from a copy of the table holding it,
with ``scripts/mutants.py run``, and failed at a_axi_wlast at core cycle
82,282. The row now drops WVALID in the last beat, so the bus never carries a
WLAST, the memory completes each burst with the first beat of the next and
answers it, and a_axi_response_after_last is the first check to fail. Row m302
first named top_gps_l1, was run again on top_r5, and now names top_backlog.

Checker rows
============

Row m313 is written by hand for the command queue checker
``dgn_host_cmdq_check``, which is bound into the host unit tests and the
top-level builds (see Checkers in Simulation in the formal proofs document).
No other row plants a fault in dgn_host_cmdq. The row reads the queue's RAM
one entry past the read pointer, so each command leaves with the word of the
entry behind it, while the pointers, the count and the head valid stay right
and the design's own assertions see nothing. Its operator names the change,
as in the top-level rows, because the fixed list has none for it. Its unit
is host, so it runs in ``make mutants-ci``.

The row was run with the other 30 rows of the host, scheduler and ring
units in ``make mutants MUTANT_ROWS="..." JOBS=2`` and was killed.
host_cmdq stopped at a_first_command_at_head of the checker, before the
testbench compared the commands that left the queue. In the same run the
scheduler and ring checkers, which those unit tests now bind, were the
first check to fail on the rows listed in the table below. The other rows
of the three units were killed as before, by the testbench or the design's
own assertions, and m020, m023 and m144 survived as waived or proved
equivalent.

.. list-table:: Rows first caught by a bound checker
   :header-rows: 1
   :widths: 10 20 70

   * - Row
     - Test
     - First failing check
   * - m143
     - sched_commands
     - a_dispatch_stable of dgn_sched_check
   * - m146
     - sched_interlock
     - a_no_dispatch_while_owed of dgn_sched_check
   * - m150
     - ring_restart
     - a_fresh_when_recent of dgn_ring_reader_check
   * - m151
     - ring_stale
     - a_fresh_when_recent of dgn_ring_reader_check
   * - m152
     - ring_stale
     - a_fresh_when_recent of dgn_ring_reader_check
   * - m313
     - host_cmdq
     - a_first_command_at_head of dgn_host_cmdq_check

AXI4-Lite slave rows
====================

Row m022 held its fault on the read start of the AXI4-Lite slave. That line
was rewritten when reads were allowed to pass a write with only one half
taken, so the row could no longer be placed and left the table. Rows m430 to
m435 were added in its place. Rows m430 to m432 were placed by hand with
``scripts/mutants.py place`` on the three lines that choose between a write
and a read, and m433 to m435 were drawn from ``dgn_host_axil.sv`` with
``scripts/mutants.py draw`` and seed 5122.

Every row of the host unit was run with ``scripts/mutants.py run --unit host
--jobs 2 --timeout 1200``, given the test build as the baseline build and its
Verilator run-time objects and ccache folder, as ``make mutants-ci`` gives
them. The new rows were all killed, with the results in the table below. Of
the other host rows, m020 and m023 survived as waived or proved equivalent
and the rest were killed, as before.

.. list-table:: AXI4-Lite slave mutant results
   :header-rows: 1
   :widths: 7 27 14 8 16 28

   * - Row
     - Line
     - Operator
     - Origin
     - Test
     - First failing check
   * - m430
     - dgn_host_axil.sv, write start needs both halves
     - drop-term
     - placed
     - host_axil_half_aw
     - BVALID without a write address and data taken
   * - m431
     - dgn_host_axil.sv, read start
     - invert-condition
     - placed
     - host_axil_half_w
     - RVALID without a read address taken
   * - m432
     - dgn_host_axil.sv, start only while idle
     - swap-eq-ne
     - placed
     - host_axil_stream
     - testbench watchdog, nothing is started
   * - m433
     - dgn_host_axil.sv, request kind load
     - invert-condition
     - drawn
     - host_axil_stream
     - RVALID without a read address taken
   * - m434
     - dgn_host_axil.sv, held read address reset
     - stuck-reset-value
     - drawn
     - host_axil_stream
     - RVALID without a read address taken
   * - m435
     - dgn_host_axil.sv, read address ready
     - swap-eq-ne
     - drawn
     - host_axil_stream
     - a_no_capture_busy of dgn_host_axil

The response checks of the host testbench, which count the addresses and
data taken on each AXI4-Lite channel and fail on a response without its
request or on a response that changes before it is taken, were added with
these tests and were the first check to fail on four of the rows.


Ring drain rows
===============

Rows m436 to m438 were placed by hand with ``scripts/mutants.py place`` in
the drain state of a record ring, from which R_STATUS.IDLE is read. Row m436
drops the held record from IDLE, m437 counts a granted burst down instead of
up, and m438 resets the burst count to all ones. The table keys a row by its
line, so the line of IDLE carries m436 alone, and its enable term and count
compare have no row. The drop-term operator applies only to ``&&`` and
``||``, so IDLE is written with them.

The rows were run with the other 11 host rows by ``scripts/mutants.py run
--unit host --jobs 2``, with the unmutated host model of the test build as
baseline. All three are killed, each first by an assertion
of ``dgn_host_ring``, as the table below gives. In a copy of m436 without
a_idle_no_request, host_dma_drain_restart failed on its own check, because
R_STATUS read 0x10 while the ring held a record behind the symbol ring's
waiting address. The other host rows ended as before, with m020 and m023
left as proved equivalent and waived.

.. list-table:: Ring drain mutant results
   :header-rows: 1
   :widths: 7 30 16 20 10 17

   * - Row
     - Line
     - Operator
     - Test
     - Result
     - First failing check
   * - m436
     - dgn_host_ring.sv, held record term of IDLE
     - drop-term
     - host_dma_drain_restart
     - killed
     - a_idle_no_request
   * - m437
     - dgn_host_ring.sv, burst count update
     - swap-plus-minus
     - host_dma_drain
     - killed
     - a_outstanding_limit
   * - m438
     - dgn_host_ring.sv, burst count reset
     - stuck-reset-value
     - host_registers
     - killed
     - a_outstanding_limit

START check rows
================

Rows m439 to m444 were placed by hand with ``scripts/mutants.py place`` on
the range checks of START and on the dispatch step that leaves the
component 1 values of a single-mode channel as written. Before the run,
``scripts/mutants.py reline`` moved rows m031, m142, m143, m301 and m305 to
their new lines, and no row was stale. Every new line is control logic.

The table below gives the result of every new row from one run of the
scheduler rows, ``scripts/mutants.py run --unit sched --jobs 2`` against the
unmutated scheduler tests of the same checkout. In the same run the other
eleven scheduler rows were killed as before, except m144, which survived and
is proved equivalent. Rows m439 to m443 were stopped by
the testbench, which found a START applied that the specification refuses,
and row m444 by the dispatch context check of sched_commands.

.. list-table:: START check rows
   :header-rows: 1
   :widths: 7 7 36 16 18 16

   * - Row
     - Unit
     - Line
     - Operator
     - Test
     - Result
   * - m439
     - sched
     - dgn_sched_pkg.sv, chip index against L
     - swap-lt-le
     - sched_start_checks
     - killed
   * - m440
     - sched
     - dgn_sched_pkg.sv, component 1 checks in pair mode
     - invert-condition
     - sched_start_checks
     - killed
   * - m441
     - sched
     - dgn_sched_pkg.sv, m1 against D
     - swap-lt-le
     - sched_start_checks
     - killed
   * - m442
     - sched
     - dgn_sched_cmd.sv, START refusal term
     - drop-term
     - sched_start_checks
     - killed
   * - m443
     - sched
     - dgn_sched_pkg.sv, secondary index 0 against S0
     - swap-lt-le
     - sched_start_checks
     - killed
   * - m444
     - sched
     - dgn_sched_disp.sv, component 1 deltas in pair mode
     - drop-term
     - sched_commands
     - killed

Cancelled record rows
=====================

Rows m445 to m447 were placed by hand with ``scripts/mutants.py place`` on
the cancel of an acquisition record that waits at the record port when
ABORT ends its job. Row m445 inverts the condition that sets the cancel
flag in the acquisition unit, m446 drops the cancel term from a ring's
accept, so a cancelled record is written, and m447 drops it from the ring's
ready, so a cancelled record waits for room like any other. The ring's
intake lines are written with ``&&`` and ``||``, to which the drop-term
operator applies. Before the placement, ``scripts/mutants.py reline`` moved
rows m020, m021, m136, m140, m141, m306 to m311 and m436 to m438 to their
new lines, and no row was stale.

The rows were run alone by ``scripts/mutants.py run --only m445 m446 m447
--jobs 1``, with the unmutated acquisition and record writer models of the
test build as baseline. All three are killed, as the table below gives.

.. list-table:: Cancelled record mutant results
   :header-rows: 1
   :widths: 7 7 30 16 18 10 17

   * - Row
     - Unit
     - Line
     - Operator
     - Test
     - Result
     - First failing check
   * - m445
     - acq
     - dgn_acq.sv, cancel set at the job's end
     - invert-condition
     - acq_abort_held
     - killed
     - a_cancel_stable
   * - m446
     - host
     - dgn_host_ring.sv, cancel term of accept
     - drop-term
     - host_dma_acq_cancel
     - killed
     - a_cancel_not_kept
   * - m447
     - host
     - dgn_host_ring.sv, cancel term of ready
     - drop-term
     - host_dma_acq_cancel
     - killed
     - testbench check of the taken count

Held dump queue rows
====================

Rows m450 and m451 were placed by hand with ``scripts/mutants.py place`` on
the room of the queue of held dumps in the lock unit. Row m450 lets the
count of held dumps reach nine before the queue is taken as full, and m451
drops the room term from the event admission. Before the placement,
``scripts/mutants.py reline`` moved no row, and no row was stale.

The table below gives the result of both rows from one run of
``scripts/mutants.py run --only m450 m451 --jobs 2`` against the unmutated
lock tests of the same checkout. Both rows were stopped by the testbench,
which found the ninth window-filling dump taken one clock after it was
offered while eight dumps were held.

.. list-table:: Held dump queue rows
   :header-rows: 1
   :widths: 7 7 36 16 18 16

   * - Row
     - Unit
     - Line
     - Operator
     - Test
     - Result
   * - m450
     - lock
     - dgn_lock.sv, room of the held dump queue
     - swap-lt-le
     - lock_held_full
     - killed
   * - m451
     - lock
     - dgn_lock.sv, room term of event admission
     - drop-term
     - lock_held_full
     - killed

Deferred event and code memory bound rows
=========================================

Row m452 was placed by hand on the doubling of the words read by a pair of
memory codes in the scheduler's code memory bound, and m453 on the term
that keeps a deferred event of the lock unit waiting while its channel
still has a held dump. Before the placement, ``scripts/mutants.py reline``
moved 11 rows. Rows m123 and m451 could not be placed, because their lines
were reformatted and rewritten, and were placed again by hand: m123 on the
reformatted line with the same substitution, and m451 on the room term of
the new event admission.

The table below gives the result of the four rows from one run of
``make mutants MUTANT_ROWS="m123 m451 m452 m453" JOBS=2`` against the
unmutated tests of the same checkout.

.. list-table:: Deferred event and code memory bound rows
   :header-rows: 1
   :widths: 7 7 30 14 16 10 16

   * - Row
     - Unit
     - Line
     - Operator
     - Test
     - Result
     - First failing check
   * - m123
     - lock
     - dgn_lock_sync.sv, index correction of bit sync
     - swap-plus-minus
     - lock_bitsync
     - killed
     - testbench check of the dump's lock fields
   * - m451
     - lock
     - dgn_lock.sv, room term of event admission
     - drop-term
     - lock_held_full
     - killed
     - testbench check of the ninth window-filling dump
   * - m452
     - sched
     - dgn_sched_pkg.sv, doubling for a pair of memory codes
     - swap-eq-ne
     - sched_start_checks
     - killed
     - testbench check of the refusal of channel 3
   * - m453
     - lock
     - dgn_lock.sv, held term of the deferred event's turn
     - drop-term
     - lock_defer
     - killed
     - a_deferred_unheld

Half-cycle step and sync report rows
====================================

Row m124 left the table when the half-cycle step became a flag of the loop
result, because its line is gone, and m460 was placed on the reset value of
the discriminator's step flag. Row m121 was placed again on the generation
test that carries a pending correction again, because the confirmation of a
correction by a dump of its own generation is gone. Rows m461 and m463 were
placed on the scheduler's half-cycle carry into the cycle count and on the
lock unit's drop of a pending correction at the scheduler's report. Row m462
was placed on the report's valid and left the table, because its fault
leaves the slot's sync flag unread and the lint of the build refuses it.
The sync report itself is covered by the scheduler's assertions and its unit
tests, not by a row.

The table below gives the result of the rows from two runs without ccache,
``scripts/mutants.py run --only m460 m461 m462 m463 --jobs 2`` on c448b25
and ``scripts/mutants.py run --only m121`` on the same RTL.

.. list-table:: Half-cycle step and sync report rows
   :header-rows: 1
   :widths: 7 7 30 14 16 10

   * - Row
     - Unit
     - Line
     - Operator
     - Test
     - Result
   * - m121
     - lock
     - dgn_lock_sync.sv, generation test of a carried correction
     - swap-eq-ne
     - lock_regen
     - killed
   * - m460
     - loop
     - dgn_loop_disc.sv, reset value of the step flag
     - stuck-reset-value
     - loop_random
     - killed
   * - m461
     - sched
     - dgn_sched_disp.sv, carry of the half-cycle step into the cycle count
     - swap-plus-minus
     - sched_phase_step
     - killed
   * - m463
     - lock
     - dgn_lock.sv, pending flag at the scheduler's report
     - stuck-reset-value
     - lock_report_applied
     - killed

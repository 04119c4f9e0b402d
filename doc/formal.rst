.. ============================================================================
.. formal.rst : formal proofs and the clock domain crossing check
.. ============================================================================

=============
Formal Proofs
=============

.. sectnum::

Design
======

SymbiYosys proves at small sizes the properties that simulation reaches
least easily: order, exclusive ownership, nothing lost or duplicated and
progress within a bound. Each proved unit has a checker module that is bound
into the unit (``dgn_<unit>_check``, attached by ``dgn_<unit>_bind.sv``) and a
proof harness (``dgn_<unit>_formal``) that drives the unit's inputs within its
handshake rules. The checker builds its own reference from the ports and
states each property as a clocked ``assert property`` of one expression, so
the same text can run in the proofs and, through the bind files, in
Verilator. Every checker also runs in the unit tests of its unit, and the
command queue checker in every top-level test as well (see Checkers in
Simulation).

Queues are checked with two tracked words. The proof tags any accepted word,
and a second one behind it, and follows the distance of each from the head.
When a tagged word reaches the head it must be the word that was written, so
a lost, repeated or reordered word shows up as a wrong word at the head. A
simulation tags words at random and does the same.

The design files are read with ``SYNTHESIS`` defined, so the proofs see the
plain two-flop synchronizer and the flop arrays of the RAM wrappers. The
design's own assertions are then left to simulation.

Proofs and Results
==================

The proofs run by ``make formal`` are listed in the table below with the
result of the last full run. A bounded proof holds for the stated number of
clocks (steps) after reset, and an unbounded proof holds in every reachable
state. A cover task passes when every cover statement of its unit is
reached, which shows that the harness is not vacuous. The time is the wall
time and then the processor time that ``make formal`` printed for the proof.
The proofs marked CI also run in ``make formal-ci``.

The run was made with ``make formal FORMAL_JOBS=2`` pinned to two cores
(taskset) of an eight-core machine that carried a synthesis and a layout run
at the same time, at a load average of 13 to 16. The five async_fifo rows
come from a later run of those proofs alone, ``make formal FORMAL_JOBS=2``
with FORMAL_PROOFS set to their five entries, on the same shared machine
without pinning and with two simulation processes running beside it.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 20 34 13 17 10 6

   * - Proof
     - Unit, size and checks
     - Engine
     - Result
     - Time (s)
     - CI
   * - fifo_depth4
     - dgn_fifo, DEPTH 4, WIDTH 4, every dgn_fifo_check property
     - abc pdr
     - pass, unbounded
     - 2 / 2
     - yes
   * - fifo_depth5
     - dgn_fifo, DEPTH 5, WIDTH 4, every dgn_fifo_check property
     - abc pdr
     - pass, unbounded
     - 6 / 6
     - yes
   * - fifo_depth3_out_reg
     - dgn_fifo, DEPTH 3, OUT_REG 1, every dgn_fifo_check property
     - abc pdr
     - pass, unbounded
     - 2 / 1
     - yes
   * - fifo_cover
     - dgn_fifo, DEPTH 4, full queue and second tracked word leaving
     - smtbmc yices
     - pass, cover, depth 16
     - 0 / 0
     - yes
   * - async_fifo_resets_free
     - dgn_async_fifo, DEPTH 4, WIDTH 2, resets and clear at any time,
       pointer, hold exit, stable and power-up word checks
     - abc pdr
     - pass, unbounded
     - 564 / 468
     - no
   * - async_fifo_words_free
     - dgn_async_fifo, resets and clear at any time, every check
     - smtbmc bitwuzla
     - pass, bounded, 52 steps
     - 311 / 246
     - no
   * - async_fifo_resets_once
     - dgn_async_fifo, power-up reset only, every check
     - smtbmc bitwuzla
     - pass, bounded, 40 steps
     - 35 / 28
     - yes
   * - async_fifo_resets_spaced
     - dgn_async_fifo, each reset or clear after the previous handshake, every
       check
     - smtbmc bitwuzla
     - pass, bounded, 40 steps
     - 48 / 34
     - yes
   * - async_fifo_cover
     - dgn_async_fifo, resets free, full queue, words dropped by each side,
       read after two write-side clears, first word read after power-up
     - smtbmc bitwuzla
     - pass, cover, depth 60
     - 52 / 41
     - yes
   * - cmdq_queue
     - dgn_host_cmdq, eight entries, every dgn_host_cmdq_check property
     - smtbmc yices
     - pass, unbounded (k-induction, depth 6)
     - 10 / 8
     - yes
   * - cmdq_cover
     - dgn_host_cmdq, full queue and second tracked command leaving
     - smtbmc yices
     - pass, cover, depth 40
     - 4 / 3
     - yes
   * - sched_bounded
     - dgn_sched, CHANNELS 8, STREAMS 1, every dgn_sched_check property
     - smtbmc bitwuzla
     - pass, bounded, 35 steps
     - 305 / 247
     - no
   * - sched_cover
     - dgn_sched, dispatch, write-back and next block of a channel
     - smtbmc bitwuzla
     - pass, cover, depth 40
     - 126 / 111
     - yes
   * - ring_reader_words
     - dgn_ring_reader, STREAMS 1, SAMPLE_BITS 2, every dgn_ring_reader_check
       property and word placement
     - abc bmc3
     - pass, bounded, 14 steps
     - 110 / 103
     - no
   * - ring_reader_cover
     - dgn_ring_reader, a word delivered with two requests held
     - smtbmc yices
     - pass, cover, depth 11
     - 1 / 1
     - yes
   * - det_queues
     - dgn_det candidate queue (32 entries) and record queue (4 entries), room
       and dgn_fifo_check
     - smtbmc yices
     - pass, unbounded (k-induction, depth 4)
     - 15 / 12
     - yes
   * - det_cover
     - dgn_det, both queues full and second tracked word leaving each
     - smtbmc yices
     - pass, cover, depth 40
     - 5 / 5
     - yes

The cover traces reach the first dispatch at step 23, its write-back at step
25 and the next block of the same channel at step 35 (sched_cover, whose
depth went from 35 to 40 when START gained its code memory check), the first
word read after power-up at step 32 and the read after two write-side clears
at step 51 (async_fifo_cover) and a full candidate queue at step 34
(det_cover). The two clocks of the asynchronous
FIFO are free inputs (``multiclock on``), so every order of write and read
edges is covered, including edges in the same step.

Three deliberate test bugs were planted in copies of the RTL to show that
the longest bounded proofs can fail. They are listed in the table below with
the assertion that failed. The scheduler fault first fails at step 34, so a
bound of 30 steps would not find it.

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 22 50 28

   * - Proof
     - Fault in the copy
     - Result
   * - async_fifo_words_free
     - dgn_async_fifo sees the FIFO full only while bit 0 of the write
       pointer is set
     - a_wr_no_overflow fails at step 34
   * - ring_reader_words
     - dgn_ring_reader marks a word stale when its distance is exactly
       RING_BLOCKS - 1 (``>=`` in place of ``>``)
     - a_fresh_when_recent fails at step 6
   * - sched_bounded
     - dgn_sched adds two instead of one to a channel's next block at
       write-back
     - a_blocks_in_order fails at step 34

Properties
==========

The properties of each checker are listed in the table below.

.. list-table:: Checked properties
   :header-rows: 1
   :widths: 22 78

   * - Checker
     - Properties
   * - dgn_fifo_check
     - o_count equals accepted writes less reads. o_wr_ready is high exactly
       while the FIFO holds fewer than its capacity (DEPTH, plus one with
       OUT_REG). o_rd_valid is high exactly while a word is held (with
       OUT_REG, a held word is valid by the next clock). Both tracked words
       reach the head intact. The head is stable while it waits.
   * - dgn_async_fifo_check
     - Each Gray pointer changes in at most one bit per clock, and a
       multi-bit jump to zero happens only while the other side's
       synchronizer is held by a registered handshake flag. A side that
       leaves a hold in which it zeroed its pointer finds the FIFO empty
       (ready to write, nothing to read), and the read word is stable while
       it waits. Against a reference queue of the words written and not yet
       read or dropped, where a pointer zeroed on either side drops them
       all, every word read is the head of the queue, no read finds it empty
       and no write finds it full. The pointer checks alone form
       async_fifo_resets_free.
   * - dgn_async_fifo_formal
     - Once a word has been written after the power-up reset, neither side
       zeroes its pointer until a new reset or clear is asserted, so no word
       written after power-up is dropped by the power-up handshakes. A
       power-up reset that is held beyond the power-up edges counts as the
       same reset. This check is part of every async_fifo proof.
   * - dgn_host_cmdq_check
     - o_count equals commands pushed less commands taken, a push finds
       room, the head appears within three clocks of a command being stored,
       both tracked commands reach the head intact and the head is stable.
   * - dgn_sched_check
     - A channel is offered to or held by at most one lane, from dispatch
       until its write-back is accepted. Blocks of one channel and session
       are dispatched with numbers increasing by exactly one. No channel is
       chosen for dispatch while a loop result of its session is owed, or
       while a command for it has waited at the queue head for a clock. A
       dispatch offer is stable until accepted.
   * - dgn_ring_reader_check
     - Every word belongs to an accepted request, the last flag marks the
       sixteenth word, a word of a block older than the ring when requested
       is stale, and a word of a block still in the ring when delivered is
       not. The harness also checks that each word comes from the slot of
       its block and in word order. In simulation the checker also asserts
       that the distance from a held block to W never falls from one clock
       to the next (a_distance_never_falls), which the proof assumes.
   * - dgn_det_check
     - Every candidate and every record that the detector pushes finds room
       in its queue, because the detector pushes without a handshake and a
       refused word would be lost. Each queue is also checked by
       dgn_fifo_check at the detector's depth and width, so words leave in
       the order pushed, none is lost or repeated, and the count is exact.

Environment
===========

The harnesses constrain only what the neighbouring units guarantee. The
scheduler harness models the lanes as two-entry queues that write back their
blocks in order with the dispatched channel and session, the loop processor
as returning one result per reported pilot dump after the write-back (a
result of another session is always an old one), and the command queue head
as stable until taken. W rises by at most one block a clock. To keep the
solver on control, the shadow words (other than START_BLOCK), the written
back context and the loop rates are held at one legal value. The command
queue harness pushes only with room, as the register file does. The ring
reader harness leaves the read slot free, which includes the one slot in six
clocks that dgn_ring gives each port, and returns each word one clock after
its read.

The detector harness holds the two queues as dgn_det builds them, with kill
as a reset at any time, and pushes only with room. The room that the
detector's record slot reservation and code count provide is therefore
assumed in the proof, and is checked in every detector unit test, where
dgn_det_bind.sv attaches the checker to dgn_det. The harness proves the
record queue on an 8-bit slice of the record, since every bit takes the same
path.

Limits
======

The bounded scheduler proof runs to step 34, the first step at which a
channel's second block can be dispatched, so the block order check holds
for the earliest second dispatch. Later blocks are checked only in
simulation, by a_blocks_in_order of this checker in the scheduler unit tests
and of the top-level checker. The ring reader proof is bounded at 14 steps.
Its first word is delivered at step 6, so the bound covers the first words
of a block and not a whole block. Each further step of the ring reader
proof roughly doubles the solver time (abc bmc3 took 17 s to 11 steps and
110 s to 14 steps), and abc pdr did not converge in 10 minutes.

With free resets the word checks of the asynchronous FIFO are proved to 52
steps (async_fifo_words_free), which reaches the read after two write-side
clears that the cover task finds at step 51. An unbounded run of the same
checks with abc pdr was stopped after 16 minutes. It had proved six of the
ten assertions and left a_wr_no_overflow, a_rd_only_written,
a_rd_word_in_order and a_rd_stable open, so the proof stays bounded.

Every flop of the design starts from any value. The harness holds both
resets at power-up until each clock has run eight edges, the
specification's eight clocks of the slower clock, and leaves them free after
that. During power-up the clocks are assumed to run steadily: the slower
clock, which may be either, never runs two edges without an edge of the
faster clock between them. Two running clocks of fixed frequency always meet
this, and it leaves the ratio free. After power-up the edges come in any
order.

Without the steady-clock assumption the proofs fail. In the counterexample
of async_fifo_resets_once (power-up word check, step 27) the write clock runs
most of its edges while the read clock is stopped and then stops itself.
The write request rises on a flag value left from power-up, and its
handshake later ends on an acknowledge of the same origin, so the write side
leaves its hold before the read side's request, raised while the write clock
was stopped, has reached it. In an earlier run, in which the word check
applied only to steady clocks, a_wr_jump_while_held (async_fifo_words_free),
a_rd_only_written (async_fifo_resets_once and async_fifo_resets_spaced) and
a_rd_stable (async_fifo_resets_free) failed, and their traces were not
examined. A first flop
that resolves a clock late is not modelled, so that case of the power-up
rule is shown only in simulation, by common_async_fifo_power_up_1 to _4 with
the synchronizer jitter model.

The command queue proof shows that o_count is exact and that a push always
finds room when the register file pushes only below eight entries. The
SLVERR decision itself sits in the register file, which is not part of the
proof. The slot schedule of dgn_ring is not proved. The synchronizer model
is the plain two-flop chain, so metastability is covered only by the
single-bit and held-jump checks.

The scheduler checker compares sessions of eight bits, as the top-level
checker does. A channel started a multiple of 256 times between two of its
dispatches would have its block compared with that of the earlier dispatch,
and a_blocks_in_order would fail on a correct design.

The detector proof covers the two queues and not the record slot
reservation or the code count that keep their pushes within room. Those are
checked only in simulation.

Clear Handshake
===============

Before the clear handshake became four-phase, async_fifo_resets_free failed.
A reset or clear that started while the far side's acknowledge of the
previous handshake was still seen high was acknowledged by that stale flag
at once. The side then zeroed its pointer while the other side's
synchronizer sampled it, and the other side might never hold, so a word
written before a clear could be read after it and the read pointer could
pass the write pointer. The counterexample, found again from a clean
power-up, is replayed in simulation by common_async_fifo_replay with the
checker bound in, and fails there on the earlier design at the same step.
dgn_clear_hs now raises a request only after the acknowledge of the previous
one has fallen and holds it for the whole reset or clear, and dgn_async_fifo,
dgn_pulse_sync and dgn_hs_sync use it.

The flops of dgn_clear_hs have no reset, and in the earlier design the
pending flag kept its value while the request was high. A flag that powered
up high beside a high request therefore outlasted the power-up reset. Once
the request had fallen and the acknowledge with it, the flag raised a second
request, which reached the far side after that side had left its own
handshake and taken a word, and that word was dropped. The flag is now
dropped while the request is high. On the earlier design the power-up word
check fails in async_fifo_resets_once at step 32 and in
async_fifo_resets_free at step 46, and both pass on the current design.

Checkers in Simulation
======================

Every checker is also bound into the Verilator builds listed in the table
below and runs in each test of those builds. In simulation the tracked words
are tagged at random by ``$urandom``, so each seed follows other words, and
the checks start at the first reset.

.. list-table:: Bound checkers
   :header-rows: 1
   :widths: 30 48 22

   * - Checker
     - Builds
     - Bind file
   * - dgn_fifo_check, dgn_det_check
     - det, det_fft1024
     - dgn_det_bind.sv
   * - dgn_async_fifo_check
     - common_async_fifo_replay
     - dgn_async_fifo_bind.sv
   * - dgn_host_cmdq_check
     - host, host_small, host_large and the three top-level builds
       (default, min and max)
     - dgn_host_cmdq_bind.sv
   * - dgn_sched_check
     - sched, sched_small
     - dgn_sched_bind.sv
   * - dgn_ring_reader_check
     - ring, ring_sb2, one instance on each of the five read ports
     - dgn_ring_reader_bind.sv

The tag draws share the random generator of the testbench. Binding the
command queue checker therefore changes the stimulus that the host
testbench draws for a seed, and host_large_dma_stream, host_small_dma_error
and host_small_dma_stream now end at other simulated times than before.

Assumptions Checked in Simulation
---------------------------------

In simulation the testbench or the neighbouring units drive the inputs that
a harness constrains, so a property that rests on a proof assumption is
checked there as an assertion on the environment. The command queue
harness assumes that the register file pushes only with room. In
simulation the real register file drives the push, and a_push_with_room
checks it.

The stale and fresh checks of the ring reader hold only while the distance
from a held block to W does not fall. The proof has this from its
assumptions that W never falls and that no block is requested ahead of W.
In simulation a stream start returns W to zero, and W can pass a block that
was requested ahead of it, so the checker adds a_distance_never_falls. It
compares the distance of every held request with its distance one clock
earlier and is compiled only outside the proofs. The ring tests restart a
stream only after its reads have finished. Two probe edits of tb_ring,
which were not kept, stopped at a_distance_never_falls: ring_restart with a
read of block 0 held across a restart, and ring_stale with W passing a
block requested one ahead of it while its read was held.

The scheduler checker needs lanes that write back each block they take
once, with its channel and session, as the lanes of the scheduler
testbench do. A second write-back of a block would break
a_channel_on_one_lane.

Top Level
---------

Only the command queue checker is bound at top level. A probe build with
the scheduler and ring reader checkers also bound at top level passed the
30 top-level tests that were run on it: the 17 tests listed under results
and costs below, top_ring_errors, top_acq_resets, top_acq_ring_error,
top_acq_evict, top_r10, top_r9, top_oversub, top_epoch_swap, top_index,
top_pps, top_r2, top_hist_min and top_acq_fft1024. The two checkers made
the top-level tests 7% to 15% slower (see the processor times below), which
``.ci/run`` cannot spare, so they stay in their unit builds. The
scheduler's block order and result interlock are checked at top level by
dgn_top_check.

Deliberate Test Bugs
--------------------

Each newly bound checker was shown to fail on deliberate test bugs, rows of
the mutant table that are planted only in a copy of the RTL. The 31 rows of
the host, scheduler and ring units, m313 included, were run with ``make
mutants MUTANT_ROWS="..." JOBS=2``. Of these 28 were killed, and m020, m023
and m144 survived as waived or proved equivalent in the table. Row m313 was
added for the command queue, in which no other row plants a fault. The rows
on which a checker was the first check to fail are listed in the table
below.

.. list-table:: Checker failures on deliberate test bugs
   :header-rows: 1
   :widths: 8 46 18 28

   * - Row
     - Fault in the copy
     - Test
     - First failing check
   * - m143
     - dgn_sched_disp.sv does not reserve the lane of a dispatch decision,
       so the next dispatch overwrites an offer still waiting
     - sched_commands
     - a_dispatch_stable
   * - m146
     - dgn_sched.sv makes a channel ready with loop results owed
     - sched_interlock
     - a_no_dispatch_while_owed
   * - m150
     - dgn_ring_reader.sv loads the active block in every clock without a
       request pop
     - ring_restart
     - a_fresh_when_recent
   * - m151
     - dgn_ring_reader.sv takes the stale distance as W plus the block
     - ring_stale
     - a_fresh_when_recent
   * - m152
     - dgn_ring_reader.sv marks a word stale at a distance of 162 blocks
     - ring_stale
     - a_fresh_when_recent
   * - m313
     - dgn_host_cmdq.sv reads the queue entry after the head
     - host_cmdq
     - a_first_command_at_head

On the other rows the testbench or the design's own assertions failed
first, on m006, m148 and m149 the reader's own a_credit_matches. A test
stops at its first failing assertion, so each row shows one check. The
scheduler checker's a_channel_on_one_lane, a_blocks_in_order and
a_no_dispatch_while_command_waits, the ring reader checker's
a_requests_held, a_word_requested, a_sixteen_words and a_stale_when_old,
and every command queue property but a_first_command_at_head were not seen
failing in simulation.

Results and Costs
-----------------

With the checkers bound, the 52 tests of the host, host_small, host_large,
sched, sched_small, ring and ring_sb2 builds passed in ``make test
T="..." JOBS=2``, and so did 17 top-level tests: top_regs, top_cmdq_full,
top_cmd_states, top_nco_write, top_r5, top_s2, top_gps_l1, top_multi,
top_abort_dma, top_core_reset, top_overrun, top_r7, top_backlog,
top_sample_reset, top_tick_all, top_corner_min and top_corner_max. The 13
further top-level tests of the probe ran with the command queue checker
too, beside the other two, and the remaining top-level tests were not run
with it.

The checkers add processor time to the tests of their builds. To compare
them on a shared machine, the models that ``make test`` built with and
without the checkers were run side by side on two cores of the eight-core
machine at a load average of 8 to 16, with the arguments of each test, and
again with the cores swapped. The mean processor times of the two runs are
given in the table below, and of four runs for sched_full_load, whose pair
was repeated later. The top-level rows add the times of top_cmdq_full,
top_gps_l1, top_r5 and top_s2.

.. list-table:: Processor time with and without the checkers
   :header-rows: 1
   :widths: 30 30 13 13 14

   * - Test
     - Build and checkers
     - Without (s)
     - With (s)
     - Change
   * - sched_full_load
     - sched, scheduler checker
     - 92.6
     - 142.2
     - +54%
   * - sched_small_r2_two
     - sched_small, scheduler checker
     - 3.79
     - 3.96
     - +5%
   * - ring_slots_sb2
     - ring_sb2, ring reader checker
     - 13.68
     - 16.56
     - +21%
   * - ring_slots
     - ring, ring reader checker
     - 2.00
     - 2.27
     - +14%
   * - host_large_registers
     - host_large, command queue checker
     - 1.60
     - 1.75
     - +9%
   * - four top-level tests
     - default, command queue checker
     - 340.0
     - 335.6
     - -1%
   * - four top-level tests
     - default, all three checkers (probe)
     - 348.6
     - 382.1
     - +10%

The scheduler checker follows every channel in every clock, and
sched_full_load runs 64 channels for 6,547,200 clocks, so it is about half
as slow again (+49% and +58% in the two pairs of runs). At the 46 s that
the test times give for it, that adds about 25 s to ``make test``. The
other unit tests of these builds take a few seconds each. The command queue checker's share of the top-level tests lies within
the spread of the runs, in which single tests differed by -16% to +9%. With
the scheduler and ring reader checkers, every run of the probe was slower,
by 7% to 15%.

Top-Level Checker
=================

The checker ``dgn_top_check`` is bound into every top-level build by
``dgn_top_bind.sv`` and holds the assertions that span units or stand at the
ports of dgn_top. It runs in simulation only, in every top-level test. As in
the unit checkers, each property is one clocked expression built from
registers beside the design, so no sequence operator is needed. The
properties are listed in the table below, with the mutant row planted for
each. Every row fails first at its own assertion, rows m308, m311 and m312
with the test memory's own bus checks turned off (see the top-level
assertion rows of the mutation testing document).

.. list-table:: Top-level assertions
   :header-rows: 1
   :widths: 26 60 14

   * - Assertion
     - Property
     - Mutant
   * - a_ring_word_ahead
     - When a lane takes a ring word that is not the last of its block, the
       next word is at the ring reader's queue head in the following clock.
       The lane reads each word in place for its 16 beats, so the reader's
       two-word queue must fetch ahead of it.
     - m300
   * - a_blocks_in_order
     - Every dispatch of a channel in the session of its previous dispatch
       carries the previous block plus one, so no block is skipped or
       repeated.
     - m301
   * - a_results_before_dispatch
     - When the scheduler decides to dispatch a channel, every pilot dump that
       the lanes pushed into the event queue for the channel's session has its
       loop result taken, counted from the clock after it is taken, when it
       reaches the pending slot.
     - m302
   * - a_result_in_slot
     - A dispatch carries the carrier rate, code rate and code_step of the
       last result with apply set that was taken for its channel, session and
       generation since the channel's previous dispatch.
     - m303
   * - a_evq_no_overflow
     - The events taken from the lanes less those taken by the lock unit never
       exceed the 17 words of the event queue (16 and the output register),
       and the queue offers no event it has not taken.
     - m304
   * - a_tick_latch_index
     - A tick latch that a lane pushes carries the tick number of an arrival
       of the time base and the stream sample index ``(T - n0) >> DECIM`` of
       that arrival's input index T. Latches of channels started before the
       last enable of ticks, or before their stream last started, are not
       checked.
     - m305
   * - a_axil_response_hold
     - BVALID and RVALID stay high until taken, with BRESP, RRESP and RDATA
       stable.
     - m306
   * - a_axil_response_requested
     - A write response follows an accepted address and data, and a read
       response an accepted address.
     - m307
   * - a_axi_valid_hold
     - AWVALID and WVALID stay high until taken, with every AW field, WDATA,
       WSTRB and WLAST stable.
     - m308
   * - a_axi_burst_shape
     - Every address is INCR on ID 0 with AWSIZE 3, AWCACHE 4'b0011, AWPROT 0,
       AWLEN 7 or 0 and within one 4 KB page, and WSTRB is all ones.
     - m309
   * - a_axi_wlast
     - The W burst that ends with WLAST has AWLEN + 1 beats of its address,
       matched in order. A W burst that runs ahead of its address is checked
       when the address is taken.
     - m310
   * - a_axi_outstanding
     - At most eight addresses are taken without their write response.
     - m311
   * - a_axi_response_after_last
     - No write response is taken before WLAST of as many bursts.
     - m312

The last two AXI4 rules also cover a W burst that never ends, because the
test memory with its bus checks off answers a burst after AWLEN + 1 beats.
The checker reads the scheduler's dispatch decision (``fire_dispatch`` and
``check_index``) hierarchically, and everything else from nets of dgn_top.

Running
=======

``make formal`` runs every proof and prints one line per proof with its
result, kind, depth, wall time and process time. It fails if any proof
fails, is undecided, ends in an error or times out, and it fails before the
first proof if sby, yosys, yosys-smtbmc, yosys-abc, yices-smt2 or bitwuzla
is missing. ``make formal-ci`` runs the proofs marked CI in the same way and
is a step of the CI script. Both run two proofs at a time unless FORMAL_JOBS
says otherwise, and the five longest proofs start first. Each proof runs one
solver at a time.

Each proof has a wall-clock time limit in its ``.sby`` file of at least ten
times its processor time and at least 300 s, because a shared machine at a
load average of 30 to 40 has stretched proofs by that factor. A proof that
reaches its limit is undecided, and the target fails.

The full run of ``make formal`` in the table took 8 min 27 s of wall time and
881 s of processor time. Another full run with FORMAL_JOBS=2 and no
pinning, at a load average of 16 to 18, also passed all 17 proofs, in 9 min
2 s of wall time and 918 s of processor time. ``make formal-ci`` pinned to
two cores passed its 13 proofs in each of two runs, in 128 s and 172 s of
wall time with 199 s and 250 s of processor time, at load averages of 13 to
17. More than half of that processor time was sched_cover (118 s and
143 s).

Clock Domain Crossings
======================

The block has two clocks, the core clock ``i_clk`` and the sample clock
``i_sclk``. No CDC tool was run. The requirement puts home-made CDC tools
out of scope, so the structural check that this section described before,
``scripts/cdc.py`` with its deliberate test bugs and the targets
``make cdc`` and ``make cdc-faults``, was removed. The two domains meet only
through the synchronizer wrappers of ``rtl/common``: dgn_sync2 for single
bits and Gray pointers, dgn_hs_sync for held words, dgn_clear_hs for the
clear handshakes and dgn_async_fifo for the sample streams. The crossings
rest on

- the wrappers' own code, by which a held word is stable while the other
  side samples it (below),
- the proofs of the asynchronous FIFO and its clear handshakes in this
  document, among them ``a_wr_gray_code`` and ``a_rd_gray_code``, which show
  that the pointers change in one bit at a time,
- simulation with the synchronizers' jitter (``+dgn_sync_jitter``), which
  lets a first flop resolve a clock late, in the unit tests of the wrappers
  and in the top-level power-up and reset tests, and
- the layout constraints (``syn/constraint.sdc``), which declare the two
  clocks asynchronous and so cut every crossing, without a maximum delay on
  the multi-bit synchronizer paths.

Held Words
----------

A held word rests on the synchronizers' own code. In dgn_hs_sync the word is
loaded into ``src_data_r`` only when ``o_src_busy`` is low, and busy stays
high from the toggle of ``src_req_r`` until the acknowledge has come back
through ``u_src_sync``. The destination loads ``dst_data_r`` only in the
clock in which the request seen through ``u_dst_sync`` differs from
``dst_ack_r``. The word is therefore stable from the source clock edge that
toggles the request, two destination clocks before it is sampled, until
the destination has taken it and the acknowledge has crossed back. A clear
handshake holds the destination while either side is in reset, and
``a_data_held`` checks the hold in simulation.

In dgn_async_fifo an entry is written only while ``o_wr_ready`` is high,
which requires the synchronized read pointer to show the entry free. The
read side offers the entry at ``rd_bin_r`` only when the synchronized write
pointer has passed it, so the entry was written at least two read clocks
earlier, and it is not written again until the read pointer has moved on
and crossed back. The front end takes a word from all streams together
(``rf_take``), when every FIFO is valid.

The table below lists the held words that cross.

.. list-table:: Held words
   :header-rows: 1
   :widths: 32 12 16 40

   * - Instance
     - Bits
     - Direction
     - Destination
   * - ``u_pps.u_target_sync``
     - 74
     - core to sample
     - ``dst_data_r``, enable ``dst_take``
   * - ``u_pps.u_report_sync``
     - 2
     - sample to core
     - ``dst_data_r``, enable ``dst_take``
   * - ``u_fe.g_cdc[s].u_fifo``
     - 2 SAMPLE_BITS + 1 a stream
     - sample to core
     - ``inst_i_r`` and ``inst_q_r`` of u_fe (enable ``rf_take || pb_fire``)
       and ``inst_first_r`` (``rf_take && |fifo_first``)

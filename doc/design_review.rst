.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

====================
Design Review Record
====================

.. sectnum::

Findings
========

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. Every finding below was fixed in the plan, or in the specification
where the plan left the behaviour open. The table gives the failing case, its
severity, the fix and the test or run that covers it. A finding whose test
is not yet run says so in its row.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - 64 channels at 81.84 Msps is exactly 16 channel-samples per clock, and
       eight swap clocks per 256-clock block cap the lanes at 15.5, so every
       channel overruns after about 63 ms.
     - serious
     - Two context sets per lane and channel-tagged stages make a swap cost
       no clock. A lane whose channel waits on the interlock takes another.
     - lane_back2back, sched_full_load, top_r1 (long run, outside the default set)
   * - R2
     - A lone channel in playback has block n+1 dispatched to another lane
       before block n is written back, so it runs on stale NCO and code
       state.
     - serious
     - A channel stays in flight until its write-back commits. Lanes never
       forward context, so the next block is always read from the context
       store.
     - sched_r2_one, sched_r2_two, top_r2
   * - R3
     - A 32-code search with nine or more satellites above threshold
       overflows an eight-entry candidate queue.
     - serious
     - 32-entry candidate queue, dwells run during the search.
     - top_acq_r3 (twelve candidates, more than eight waiting at once, every
       one verified), top_acq_cand_full, det_cand_full (32 waiting at once),
       det_queues (proof of the queue), fft_engine_verify
   * - R4
     - Capturing fresh data for each dwell after the search costs 81,840
       clocks or more and misses 3.6 cells per clock.
     - serious
     - Verification blocks are captured while the search runs.
     - acq_in_inplace, fft_engine_verify, top_acq_gps, top_acq_rate,
       top_acq_r4
   * - R5
     - In pull-in, an unknown secondary-code or bit phase flips the prompt
       sign between dumps, so four-quadrant discriminators never settle.
     - serious
     - Secondary-code sync by rotation matching, two-quadrant discriminators
       until sync. The search takes off the secondary chip that the replica
       already carries at the channel's own index.
     - lock_bitsync, lock_secsync_long, lock_secsync_short,
       lock_secsync_index, loop_closed, top_r5_r9_sync_pending_pilot_half
   * - R6
     - A dump just before a tick gives C/N0 and lock fields that depend on
       whether the lock unit has processed the dump yet.
     - serious
     - Dumps and tick latches share one event queue in sample order, and the
       lock unit takes every event first.
     - top_r6_light, top_r6_heavy
   * - R7
     - A STOP for a channel whose stream has stopped waits for a dispatch that
       never comes and blocks the command queue.
     - serious
     - Commands apply at the channel's current block boundary, at once when it
       is not in flight.
     - sched_r7, top_r7
   * - R8
     - A core reset alone restarts the core index while the sample-domain
       index runs on, so 1PPS fires at the wrong sample.
     - serious
     - The sample-domain index restarts on either reset and the core records
       the offset at the first flagged instant.
     - top_pps (1PPS position after a sample-domain reset alone and after a
       core reset alone), timebase_pps, fe_rf, top_pps_playback,
       top_core_reset and top_sample_reset (index and offset only)
   * - R9
     - A pair with 20 ms pilot integration sums several data symbols of random
       sign into each data dump.
     - serious
     - The data prompt dumps on its own count of code periods as separate
       events.
     - lane_pair, top_r5_r9_sync_pending_pilot_half
   * - R10
     - A channel started before a tick whose marker was written latches that
       tick, so its record follows the marker.
     - minor
     - A channel latches only ticks that had not arrived when it started.
     - timebase_late_start, top_r10
   * - R11
     - Half-block mode with K of 2 or more needs 12 cell accesses per clock
       against 8.
     - minor
     - Separate half-block power RAM.
     - top_review_half_rate (K = 4, ACQ_CYCLES within the passes at four
       points per clock), det_half, fft_engine_half and top_acq_half
       (half-block records, no rate check)
   * - R12
     - A two-block guard with one block being written leaves 157 usable
       blocks, short of 2 ms.
     - minor
     - 163 blocks per stream, 160 usable.
     - ring_stale, top_overrun

Second review cases
===================

A second reading of the plan against the requirement raised the cases below.
Each is entered with its outcome on the design as it stands.

.. list-table:: Second review cases
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - No.
     - Failing case
     - Severity
     - Fix or outcome
     - Covered by
   * - S1
     - A handover 240 Hz from the carrier at 35 dB-Hz lies at the edge of the
       two-quadrant FLL range at 1 ms, so the loop can settle 500 Hz off and
       bit sync never completes.
     - serious
     - The detector interpolates the Doppler across the three verification
       bins and the host starts from it, well inside the FLL range.
     - det_interp, top_acq_handover
   * - S2
     - A lane stalled behind a full event path reads a block the writer has
       since overwritten, and no overrun is reported.
     - serious
     - Every ring word read repeats the check. A failing word discards the
       block's results from that word on and stops the channel with an
       overrun.
     - ring_stale, fe_ring_s2 (live input, lane held off), lane_stale,
       sched_overrun, top_s2
   * - S3
     - A command waiting for a channel is lost when the lane forwards the
       channel's state to its next block.
     - serious
     - No forwarding, and no dispatch of a channel while a command for it
       waits.
     - sched_commands
   * - S4
     - Secondary-code sync on a 5-chip code accepts a wrong rotation across a
       data transition.
     - serious
     - At least 32 signs over several periods with free polarity per period,
       and sync only when exactly one rotation matches.
     - lock_secsync_short
   * - S5
     - With the search blocks filling the snapshot memory, the verification
       blocks have no room and the ring overruns.
     - serious
     - Fresh verification blocks after the search. Search and verification
       blocks larger than the snapshot are streamed through it, a group of
       bins of one code sharing each block, and the reader waits for
       snapshot room.
     - acq_in_fresh, acq_stream, acq_stream_verify, acq_stream_both,
       acq_stream_overrun, top_acq_s5 (three codes, five bins, live-rate
       playback), top_acq_s5_live (32 codes, 21 bins, RF port, long run),
       top_acq_stream (streamed search of two codes and two bins with two
       streamed dwells, live-rate playback, long run), top_acq_dwell_streamed
       (streamed dwell of three bins, live-rate playback), top_acq_overrun
       (streamed search held back by a full acquisition ring)
   * - S6
     - One disabled stream holds back the epoch markers of every channel.
     - serious
     - Channels of a disabled stream leave a tick's set beyond the stream's
       last complete block and are flagged in the marker.
     - top_review_s6 (two streams tracked, the marker of the tick written
       with both masks), timebase_stream, timebase_stream_bound

Tracking review cases
=====================

A review of the lock unit and loop processor raised the cases below. Each is
entered with its fix and the tests that fail on the design before it.

.. list-table:: Tracking review cases
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - No.
     - Failing case
     - Severity
     - Fix or outcome
     - Covered by
   * - T1
     - DLL jitter at 35 dB-Hz, 1 Hz, 1 ms is 38% of the thermal-noise
       expression. The normalized early-minus-late envelope has half its gain
       at 35 dB-Hz, because noise biases its normalization, so the loop runs
       at about half the programmed bandwidth.
     - serious
     - Early-minus-late power normalized by a smoothed prompt power with the
       noise tap's power taken off. Jitter is measured as the specification's
       tracking accuracy section defines it, over pooled windows of fresh
       seeds with one bias per condition. The target is met at 16.368 Msps
       and missed at 4.092 Msps, where the sampled replica bounds the
       discriminator.
     - loop_dll_gain, loop_dll_noise, model_accuracy_dll (listed),
       make accuracy-pooled, make test.top_accuracy
   * - T2
     - A channel whose phase lock is lost stays in the tracking stage until
       the next START, with no report.
     - serious
     - Loss of lock after LOL_COUNT dumps below the lock thresholds returns
       the loop to FLL-assisted pull-in, finds sync again and is reported in
       CH_STATUS, the measurement records and IRQ_LOSS_OF_LOCK.
     - lock_lol, lockloop_fade, lockloop_doppler
   * - T3
     - An index correction carried by a dump of an old generation is dropped
       with the dump while the lock unit treats sync as declared, so the
       secondary code stays misaligned.
     - serious
     - The correction stays pending until the scheduler reports the dispatch
       that applies it, and a dump of another generation carries it again.
     - lock_regen, lock_report_lost, top_sync_once_lost
   * - T4
     - A secondary-code search holds the event queue for about 1,070 clocks
       and delays the events of every other channel.
     - minor
     - The dump that fills a sign window is held while the search runs in
       the background, and other channels' events pass it.
     - lock_search_load
   * - T5
     - A correction declared late in a block, whose next block holds no dump,
       is applied at that block's dispatch, which the lock unit never sees.
       An NCO_WRITE after it gives the next dump a new generation, so the
       dump carries the correction again and it is applied twice. A later
       dump of the declaring block also confirmed the correction before it
       was applied, so an NCO_WRITE then lost it.
     - serious
     - The scheduler reports every dispatch that applies a slot holding a
       sync correction, and only that report drops the pending correction.
     - lock_report_applied, lock_report_block, lock_report_race,
       sched_sync_report, top_sync_once_gap
   * - T6
     - The half-cycle step was a rate held for the blocks predicted from
       t + M * NC. A next dump a sample away on the other side of a block
       boundary held it a block more or less and left the carrier 180 / j
       degrees off.
     - serious
     - The step is a flag of the loop result, and the scheduler adds half a
       cycle to the carrier phase at the dispatch that applies it.
     - loop_half_span, sched_phase_step, top_half_cross_late,
       top_half_cross_early and their 2-bit runs, top_half_step

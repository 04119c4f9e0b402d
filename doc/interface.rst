.. ============================================================================
.. interface.rst : Didsbury-GNSS block specification
.. ============================================================================

=====================================
Didsbury-GNSS Interface Specification
=====================================

.. sectnum::
   :depth: 3

Design
======

Didsbury-GNSS turns up to four complex sample streams into loop-closed
tracking measurements and navigation symbols, and writes them as 64-byte
records into rings in host memory. Host firmware configures the block
through an AXI4-Lite slave and receives records through a write-only AXI4
master.

Samples arrive either on the RF port in the sample clock domain or on the
playback port in the core clock domain. Each stream passes through its own
mixer, decimator and requantizer and is written into a ring of 163 blocks of
1,024 samples. Tracking is block-serial. The scheduler hands (channel, block)
pairs to four correlator lanes, each of which processes four samples per
clock with six complex correlators, restoring the channel's context at the
start of the block and returning it at the end. Dumps and tick latches pass
through the lock unit, which appends its lock state, to the loop processor
and the time base. Loop results return to the scheduler and take effect at
the channel's next block. Measurement, marker, symbol and error records leave
through the record writer.

The acquisition path reads the same ring through its own slot. The
acquisition input resamples a stream to N points per coherent block in a
snapshot memory, the FFT engine correlates every block with every code and
Doppler bin, and the detector accumulates, thresholds and verifies the
results, which leave as search and verification records.

All behaviour in this document is bit-exact unless it says otherwise. Where
two requests can meet on one address or resource, the outcome is given in
the section on ordering and conflicts.

Ports
=====

Every port is listed in the table below. Bus widths with a stream dimension
are packed arrays with stream 0 in the least significant position.

.. list-table:: Top-level ports of dgn_top
   :header-rows: 1
   :widths: 22 8 8 12 50

   * - Port
     - Dir
     - Domain
     - Width
     - Function
   * - i_clk
     - in
     - core
     - 1
     - Core clock, 327.36 MHz
   * - i_rst_n
     - in
     - core
     - 1
     - Core reset, synchronous, active low
   * - i_sclk
     - in
     - sample
     - 1
     - Sample clock, 81.84 MHz, asynchronous to i_clk
   * - i_srst_n
     - in
     - sample
     - 1
     - Sample-domain reset, synchronous, active low
   * - i_rf_valid
     - in
     - sample
     - 1
     - One sample instant of every stream
   * - i_rf_i, i_rf_q
     - in
     - sample
     - STREAMS x SAMPLE_BITS
     - Two's complement I and Q of each stream
   * - o_pps
     - out
     - sample
     - 1
     - 1PPS output
   * - i_pb_valid, o_pb_ready
     - in, out
     - core
     - 1
     - Playback handshake, one instant of every stream per beat
   * - i_pb_i, i_pb_q
     - in
     - core
     - STREAMS x SAMPLE_BITS
     - Two's complement I and Q of each stream
   * - i_axil_*, o_axil_*
     - 
     - core
     - 20-bit address, 32-bit data
     - AXI4-Lite slave (AW, W, B, AR, R channels, no PROT)
   * - o_axi_aw*, o_axi_w*, i_axi_b*
     - 
     - core
     - 40-bit address, 64-bit data, 4-bit ID
     - AXI4 master, write channels only
   * - o_irq
     - out
     - core
     - 1
     - Level interrupt

The AXI4 master drives o_axi_awid = 0, o_axi_awsize = 3 (eight bytes),
o_axi_awburst = INCR, o_axi_awcache = 4'b0011 and o_axi_awprot = 3'b000.
o_axi_wstrb is all ones. Records are written as one burst of eight beats
(o_axi_awlen = 7) and producer-index write-backs as one beat (o_axi_awlen =
0). i_axi_bid is ignored.

Clocks, resets and parameters
=============================

Clock domains
-------------

The sample clock carries only the RF input registers, the write side of one
CDC FIFO per stream and the sample-domain index counter. Everything else,
the playback port and both AXI ports included, runs on the core clock. The two
clocks are asynchronous. At most one RF sample instant arrives per sample
clock, which is at most one every four core clocks.

Resets
------

Each domain has its own synchronous active-low reset. A reset of either
domain empties the CDC FIFOs on both sides, through reset flags synchronized
into the other domain, so their pointers never disagree. The flags follow a
four-phase handshake in each direction. A side raises its request only after
the acknowledge of its previous request has fallen, and it leaves the
handshake only after its request has been acknowledged and the acknowledge
has fallen again. The request stays high for as long as the reset or clear
lasts, so the far side holds for all of it. A reset that arrives while an
earlier handshake is still ending therefore runs a full handshake of its
own, and after power-up the resets of either domain may come at any time,
in any order and of any length. At power-up both resets must be asserted
together for at least eight clocks of the slower clock, so that every
synchronizer is flushed of its power-up value. Both clocks must run through
that time, because a handshake flag that crosses from a stopped clock keeps
its power-up value. Each side then holds until it has seen the other side's
power-up request, so no word written after the resets end is dropped by
them.

A sample-domain reset alone drops every RF sample that arrives while it is
asserted or while the FIFOs are held empty. It sets the sticky stream-gap
flag of every enabled stream and raises IRQ_STREAM_GAP. Core state, channels
and the core input index continue. The core input index counts only instants
that reach the core, so a gap is not counted in it.

A core reset alone returns every core register, queue and channel to its
reset value. The sample side discards RF samples until it sees the core out
of reset.

No port accepts a transfer while the logic behind it is in reset. During a
core reset o_pb_ready, o_axil_awready, o_axil_wready, o_axil_arready,
o_axi_awvalid and o_axi_wvalid are low. During either reset RF samples are
dropped.

The AXI4 master and the AXI4-Lite slave share the core reset with the
interconnect, as the AXI protocol requires of both ends of a bus. A core
reset abandons every burst and response in flight, so the interconnect and
the memory must be reset with the block, and a write response or read that
arrives for a transaction issued before the reset is outside the protocol.

Sample-domain index and offset
------------------------------

The sample-domain index counts the i_rf_valid strobes written into the CDC
FIFOs, so strobes dropped while the FIFOs are held empty are not counted. It
restarts at zero after either reset: after a sample-domain reset ends, and
after the sample side sees a core reset end. The first instant written into the CDC FIFOs after
such a restart carries a flag. When the core takes a flagged instant it
records OFFSET = core input index of that instant minus its sample-domain
index (which is zero), sets STATUS.OFFSET_VAL and keeps the value until the
next flagged instant. A flagged instant that is discarded because playback
is selected does not update OFFSET. The 1PPS generator uses this offset to
convert core input indices to sample-domain indices.

Build parameters
----------------

The parameters in the table below select the build. The lane count is fixed
at four.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - CHANNELS
     - 8 to 128
     - 64
     - Tracking channels
   * - STREAMS
     - 1 to 4
     - 4
     - Input streams
   * - SAMPLE_BITS
     - 2 to 4
     - 4
     - Width of I and Q at the inputs and in the ring
   * - FFT_MAX
     - 1,024 to 8,192
     - 8,192
     - Largest FFT size of an acquisition job

Sample input
============

Instants and the input index
----------------------------

One instant carries one sample of every stream. The source is the RF port
(CTRL.SOURCE = 0, through the CDC FIFOs) or the playback port
(CTRL.SOURCE = 1, one instant per accepted beat). Instants of the source
that is not selected are discarded. The core input index is a 48-bit count of
instants taken by the core since core reset. It is the receiver's time
reference, and every sample index in records and registers is either this
index or a stream sample index derived from it.

CTRL.SOURCE can change only while every stream is disabled. A write that
would change it while any stream is enabled leaves it unchanged, sets
STATUS.SRC_REFUSED and raises IRQ_SRC_REFUSED. The rest of the write takes
effect.

Playback
--------

A beat is accepted when i_pb_valid and o_pb_ready are both high on a rising
edge of i_clk. o_pb_ready is high only when CTRL.SOURCE = 1, the core is out
of reset and, with CTRL.BACKPRESSURE = 1, no enabled stream is held by the
ring (see the section on the sample ring). With CTRL.BACKPRESSURE = 0
playback never waits for the ring and behaves like live input. Up to one
beat per core clock is accepted. A beat stays unchanged, with i_pb_valid
high, from the clock in which it is offered until it is accepted, and the
source may withdraw it only while i_rst_n is low.

Stream datapath
---------------

Each stream takes at most one instant per core clock and applies, in order,
pulse blanking, the mixer, the decimator and the requantizer. The bit
histograms are taken from the raw samples, before blanking. The raw sample
(I, Q) is SAMPLE_BITS two's complement. The magnitude of a raw code x is
``m(x) = x`` for x >= 0 and ``m(x) = -1 - x`` for x < 0, so a code is a sign
and a magnitude from 0 to ``2^(SAMPLE_BITS-1) - 1`` (the converter levels
``+-(2m + 1)/2``). Code x therefore stands for the level ``x + 1/2`` LSB.
Blanking and the bit histograms work on the codes, and the mixer, the
decimator and the requantizer on the levels in units of half an LSB,
``u = 2x + 1``, which is always odd.

Pulse blanking. The blanker of each stream runs on every instant taken by the
core since core reset, whatever the stream's other settings. An instant is a
detection when ``m(I) + m(Q) >= BLANK_CTRL.THRESHOLD``. Instant k is blanked
when a detection j lies in ``k - POST <= j <= k + PRE``, with PRE (0 to 15)
and POST (0 to 65,535) from BLANK_EXT. A blanked instant enters the mixer
as the level (0, 0).

With BLANK_CTRL.ENABLE = 0 nothing is blanked and the stream datapath takes
each instant in the clock in which the core takes it. With ENABLE = 1 a delay
line of 15 instants lets the blanker see ahead: the datapath takes instant k
in the clock after the one in which the core takes instant k + 15, and the
start rule of the stream applies to the instants as they reach the datapath. In playback
the last 15 instants before a pause in the beats therefore reach the stream
only with the next beats. A write to BLANK_CTRL leaves ENABLE unchanged while
S_CTRL.ENABLE is 1 and changes THRESHOLD. THRESHOLD, PRE and POST can change
at any time. A new THRESHOLD applies to the instants taken after the write,
and a new PRE or POST to the instants that reach the datapath after it, so
only the blanking of instants within 15 + POST of the write depends on the
clock of the write. A detection blanks with the POST in effect when the
detection reaches the datapath, also when it was made before the write.

BLANK_COUNT counts the blanked instants that the stream takes while it runs,
that is the instants from its start index up to its stop, summed over all
runs since core reset, modulo 2^32.

Bit histograms. Each stream counts, for I and for Q, the raw codes of every
magnitude and the negative codes, over windows of HIST_CTRL.LENGTH instants.
Every instant taken by the core counts while HIST_CTRL.ENABLE = 1, whatever
the stream's other settings. Writing ENABLE from 0 to 1 clears the held
window, HIST_STATUS and HIST_START, and the first window starts with the
first instant taken after the write. Windows follow back to back, and LENGTH
is read at the start of each window (a LENGTH of 0 acts as 1). In the clock
after the last instant of a window is taken, its counts become the held
window, HIST_START takes the input index of its first instant,
HIST_STATUS.WINDOWS increments, HIST_STATUS.VALID is set and IRQ_HIST is
raised. The next window fills in the meantime, so the host has LENGTH
instants to read the held one. It reads HIST_STATUS before and after the
counts and repeats the reads if WINDOWS has changed. Writing ENABLE to 0
discards the window being filled and keeps the held one.

Counts are 16 bits. LENGTH is at most 65,535, so no count overflows and two
counts share a register word. A histogram of every code would need 16 such
words per stream besides HIST_CTRL and HIST_STATUS, more than the 16 words of
the stream's register block, so magnitudes and signs are counted instead. The
count of codes of magnitude m is in word ``HIST_I0 + m/2`` (HIST_Q0 for Q),
bits 15:0 for even m and 31:16 for odd m. HIST_NEG holds the negative codes of
I in bits 15:0 and of Q in bits 31:16. Words and halves of magnitudes that
SAMPLE_BITS does not reach read as zero.

Mixer. With S_CTRL.MIX_EN = 0 the mixed sample equals the level (uI, uQ).
With MIX_EN = 1 the stream keeps a 32-bit phase p, loaded with S_MIX_PHASE
when the stream starts. The mixed sample of an instant is
``Im = uI*C[k] + uQ*S[k]`` and ``Qm = uQ*C[k] - uI*S[k]`` with ``k = p[31:29]``,
after which ``p = p + S_MIX_RATE`` modulo 2^32. The phase table is the same
one the lanes use for carrier wipe-off and is given in the table below.

.. list-table:: Phase table, k = phase[31:29]
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - C[k]
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1
     - 1
     - 2
   * - S[k]
     - 1
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -1

Decimator. With factor ``d = 2^S_CTRL.DECIM`` (1, 2, 4 or 8) the decimator sums
d consecutive mixed samples and outputs the sum once every d instants. The
groups are aligned so that the first group starts at the stream's start
index. With d = 1 the mixed sample passes unchanged.

Requantizer. The level sum L is shifted right arithmetically by one bit more
than ``sh = S_CTRL.SHIFT``, ``y = L >>> (sh + 1) = floor(L / 2^(sh+1))``,
with no rounding term, and saturated to the SAMPLE_BITS two's complement
range. The result is the stream sample, and it is written to the ring. A
stream sample y is a code in the same sense as a raw code and stands for the
level ``y + 1/2`` LSB. With MIX_EN = 0, d = 1 and SHIFT = 0 the stream sample
equals the raw code. With MIX_EN = 0 and SHIFT = DECIM it is the mean of the
group's raw codes rounded half up when no instant of the group is blanked.

Without mixing, the level sums of a group lie on a grid of half an output
LSB, so the requantizer leaves a bias of up to a quarter of an output LSB.
With SHIFT = 0 and d = 1 a blanked instant reaches the lanes as the level of
code 0 (+1/2 LSB).

Stream start and stream sample index
------------------------------------

Writing S_CTRL.ENABLE from 0 to 1 starts the stream at the first instant
taken after the write whose input index is a multiple of 8. That input index
is the stream's start index n0, readable in S_START. The stream sample index
s counts stream samples from zero at each start, and sample s is the output
of the decimator group that begins at input index ``n0 + s*d``. Writing
ENABLE to 0 stops the stream at once. The partly written block is discarded
and never becomes ready. While a stream is enabled, writes to its MIX_EN,
DECIM, SHIFT and S_MIX_PHASE fields are ignored, and S_MIX_RATE takes effect
at the next instant to reach the mixer.

Sample ring
===========

Geometry
--------

Each stream has its own ring of 163 blocks of 1,024 stream samples. Block b
holds stream samples ``1024*b`` to ``1024*b + 1023``. Blocks are numbered with
38 bits from zero at each stream start. W denotes the stream's write block,
the block that is being filled, so blocks below W are complete. A block
becomes ready for dispatch when it is complete.

Usable depth and overrun
------------------------

A channel's next block b is usable while ``W - b <= 160``. The scheduler
checks this when it dispatches the block. If ``W - b > 160`` the channel is
stopped with an overrun, as described under channel commands, and its block
is not processed.

Each read of a ring word of block b by a lane also checks ``W - b <= 162``.
If the check fails the ring word may already be overwritten. The lane then
discards every result of that block from the failing word on: it pushes no
further event for the block, except a dump whose sample t is the failing
word's first sample, because its integration closed before that word, and at the end of the block the channel is
stopped with an overrun exactly as at dispatch, with error code
ERR_OVERRUN_READ. Events pushed before the failing word stand.

Release point and backpressure
------------------------------

The release point R of a stream is the oldest block that an active channel
of the stream still needs (its next block, or the block in flight), or W when
no channel of the stream is active. With CTRL.BACKPRESSURE = 1 and
CTRL.SOURCE = 1, o_pb_ready is low while ``W - R >= 160`` for any enabled
stream, so a blocked channel is never overrun by playback. R may lag the true
oldest block by a few clocks, which only delays playback.

Live input (CTRL.SOURCE = 0) has no backpressure. The writer then runs on
whatever the lanes do, and a channel whose lane falls more than 160 blocks
behind is stopped with an overrun at dispatch, or with ERR_OVERRUN_READ when
its lane is held off in the middle of a block, as given under usable depth
and overrun. Either way the overrun is reported in OVERRUN, IRQ_OVERRUN and
an error record.

Code generation
===============

Components
----------

A channel has one component (single mode) or two (pair mode,
SH_CFG0.PAIR = 1). Component 0 is the pilot, or the only signal in single
mode. Component 1 is the data signal of a pair. Both components share the
channel's code NCO, code length L and modulation.

Primary codes
-------------

Each component's primary code has L chips (5 to 16,383), numbered 0 to L-1.
Chip value 0 maps to +1 and chip value 1 to -1.

LFSR codes (SRC_LFSR). Two Fibonacci registers A and B of ``NA`` and ``NB``
stages (1 to 14) are used. A register r of N stages has bits r[1] to r[N].
Its output is r[N]. One step computes the feedback f as the exclusive OR of
the stages r[k] whose tap bit k-1 is set, shifts r[k] = r[k-1] for k = 2 to N,
and sets r[1] = f. At chip 0 of every period both registers hold their
period-start states (A_INIT, B_INIT). Chip j is ``A[NA] xor B[NB]`` after j
steps from those states. Register bit r[k] is stored in bit k-1 of the state
fields. For GPS C/A the host programs G1 as A (taps 3 and 10, all-ones start)
and G2 as B with the start state that yields the satellite's delayed
sequence.

Memory codes (SRC_MEMORY). Chip j is bit ``j mod 64`` of code memory word
``MEM_BASE + floor(j/64)``. Bit 0 is the least significant bit of the word.

Secondary codes
---------------

Each component has a secondary code of S_k chips (1 to 1,024) held in code
memory, with chip t in bit ``t mod 64`` of word ``SEC_BASE + floor(t/64)``.
The component's secondary index advances by one at every primary epoch and
wraps at S_k. The chip of a primary chip j of the period with secondary index
t is ``primary(j) xor secondary(t)``. A signal with no secondary code and
1 ms data bits, such as GPS C/A, is programmed with S = 20 and an all-zero
secondary code, so the secondary index is the position within the data bit.

Subcarrier
----------

With SH_CFG0.BOC_EN = 0 the modulation is BPSK and the subcarrier is +1.
With BOC_EN = 1 the ratio ``K = 2m/n`` (1 to 31) gives the number of
subcarrier half-periods per chip. For a chip fraction u (32 bits, 2^32 is one
chip) the sine-phased subcarrier is +1 when ``floor(K*u / 2^32)`` is even and -1
otherwise. The cosine-phased subcarrier (BOC_COS = 1) takes
``q = floor(2*K*u / 2^32) mod 4`` and is +1 for q = 0 or 3 and -1 for q = 1 or 2.

Noise sequence
--------------

In single mode the auxiliary tap correlates against the prompt replica
scrambled chip by chip. A 15-stage register of the same form as above with
taps at stages 14 and 15 is loaded at START with ``0x4000 | channel``. Its
output bit n(j) belongs to the prompt chip at START, and the register steps
once each time the prompt advances to a new chip. The scrambled chip is the
prompt chip xor n(j).

Code memory
-----------

The code memory holds 16,384 words of 64 bits. The host writes and reads it
through the code memory window as 32-bit halves: the word w is at window byte
offset 8w (bits 31:0) and 8w+4 (bits 63:32). A write of a low half is held in
a buffer and a write of the high half writes the word made of the written high
half and the held low half. The buffer is zero after reset, and a high-half
write uses the last low half written, whatever its word. Writes must use all
four byte strobes, and other writes get SLVERR and are ignored. Code memory words that an active channel
reads must not be rewritten, and the codes seen by that channel are
undefined if they are.

Each lane reads one code memory word every six clocks for the channels it
runs. START refuses a channel whose memory codes would need more than that,
as given under START.

Correlation
===========

Carrier NCO
-----------

Each channel has a 32-bit carrier phase phi, a 32-bit cycle count C and a
signed 32-bit carrier rate r (cycles per stream sample times 2^32). The pair
(C, phi) is one 64-bit phase. Sample n is wiped off with phi_n and the next
sample uses ``(C, phi)_(n+1) = (C, phi)_n + sign_extend(r)`` modulo 2^64.
The carrier phase and cycle count of every sample therefore equal the start
values plus the sum of the programmed rates and of the half-cycle steps
(2^31 each, see the loop processor), bit for bit, across any number of
blocks and context swaps.

Carrier wipe-off works on the level of each stream sample (I, Q) in half
LSBs, ``vI = 2I + 1`` and ``vQ = 2Q + 1``, with I and Q sign-extended from
SAMPLE_BITS. The wiped-off sample is ``Iw = vI*C[k] + vQ*S[k]`` and
``Qw = vQ*C[k] - vI*S[k]`` with ``k = phi_n[31:29]`` and the phase table of
the section on the stream datapath.

Code NCO
--------

The code NCO has a 32-bit chip fraction f, an unsigned 32-bit code rate c
(chips per stream sample times 2^32, below 2^32), the chip index i (0 to L-1),
one secondary index per component, one integration count per component and
a 32-bit epoch count. The prompt position of sample n is (i_n, f_n). For the
next sample, ``f + c_eff`` is formed in 33 bits. Its low 32 bits are the new
fraction. A carry advances i by one, and when i reaches L it returns to 0,
which is a primary epoch.

The effective rate for a block is ``c_eff = c + (code_step >>> 10)``
modulo 2^32, where code_step is the signed code-phase step pending from the
loop processor or the host. code_step returns to zero after the block, so a
step moves the code phase by ``1024 * (code_step >>> 10)`` over one block.
The loop processor keeps c_eff within 0 to 2^32 - 1.

At a primary epoch the epoch count increments, each component's secondary
index advances modulo S_k and each component's integration count increments.
Integration counts are described under dumps. In single mode component 1 is
unused, and its secondary index and integration count hold their START
values.

Taps
----

The six taps are very early (VE), early (E), prompt (P), late (L), very late
(VL) and auxiliary (AUX). With spacings d1 (E and L) and d2 (VE and VL) in
units of 1/1024 chip (52 to 1,024), the tap offsets are +d2, +d1, 0, -d1 and
-d2 for VE, E, P, L and VL. For an offset o the tap position of sample n is
``g = f_n + o * 2^22`` formed as a signed value. The chip is
``i_n + floor(g / 2^32)`` taken modulo L across period boundaries, with the
secondary chip of the period it falls in, and the chip fraction for the
subcarrier is ``g mod 2^32``. The replica value is the chip value times the
subcarrier value at that fraction.

The auxiliary tap uses the prompt position. In single mode its chip is the
component 0 prompt chip xor the noise bit. In pair mode it is the component 1
prompt chip with component 1's secondary code. Every other tap follows
component 0.

Tap positions are taken at the samples only. At a sample rate that is an
exact multiple of the chip rate, the samples of one integration therefore
fall on few chip fractions, and the code discriminator moves in steps of one
sample. The bound this sets on code tracking is given under tracking
accuracy in the loop processor section.

Sums
----

Each tap keeps two 32-bit signed sums, ``SI += Iw * rep`` and
``SQ += Qw * rep``, over the samples of one integration, with wrap-around
arithmetic. Every tap, the noise tap included, correlates the wiped-off
levels, so sums are in half-LSB units. The magnitudes of Iw and Qw are at
most 45, so a sum cannot overflow in an integration of up to 2^31 / 45
samples (47.7 million, 0.58 s at 81.84 Msps). In pair mode the AUX sums
belong to the data integration and the other five to the pilot integration.
In single mode all six belong to one integration.

Dumps
-----

Integration boundaries fall on primary epochs. Component 0 keeps integration
count m0 and programmed length M (SH_CFG1.INTEG, 1 to 20 periods).
Component 1 keeps m1 and D (SH_CFG1.DATA_INTEG, 1 to 20), used in pair mode
only. At an epoch ``m0 = m0 + 1``. If m0 equals M, the pilot integration
closes and m0 returns to 0. In pair mode m1 and D do the same for the data
integration. Integrations are aligned to the secondary code when M divides
S0 (and D divides S1), which is the host's responsibility. The host starts a
channel with ``m0 = s0 mod M`` for that reason.

The epoch falls at sample t, the first sample whose chip index is 0 after a
sample with chip index L-1. Samples before t belong to the closing
integration and sample t opens the next one, wherever t falls within a beat.
A dump produces an event with sample index t. It belongs to the block that
holds sample t - 1, the last sample of the closing integration, so a dump
whose t is the first sample of block b is pushed and counted with block b - 1.
When pilot and data dumps fall on the same sample, the pilot dump comes
first. Any number of dumps can fall in one block.

A pilot dump carries the VE, E, P, L and VL sums and, in single mode, the AUX
sums. In pair mode the pilot dump's AUX sums are zero, and the data dump
carries only the AUX sums (the other five are zero). A dump carries
``partial = 1`` if it closes the first integration of its own component
after START. Its ``periods`` field counts the epochs in the closed
integration. The state fields of a dump event are those of sample t, its
code_rate is the effective rate and its tick_num is zero.

Tick latches
------------

When a block contains the channel's next tick sample (stream sample index
next_tick_sidx), the lane latches the state of that sample: carrier phase,
cycle count, carrier rate, chip fraction, effective code rate, chip index,
secondary indices, integration counts and epoch count, all as used for that
sample. It then advances next_tick_sidx by the tick period in stream samples
and next_tick_num by one. A dump at the same sample comes before the latch.
A channel latches only ticks that had not yet arrived when its next tick was
derived (see START), so a tick whose marker has been written is never latched.

Event order
-----------

A lane pushes the events of a block (pilot dumps, data dumps, tick latches)
into one shared event queue in sample order, and the block completes only
when all of them are in. The events of one channel are therefore in sample
order across lanes and blocks. The events of different channels interleave
in an order that is free.

Channel commands and scheduling
===============================

Commands
--------

The host stages a command in the 32 shadow words and commits it by writing
CMD with the opcode and channel. The command and a copy of all shadow words
enter an eight-entry queue. A write to CMD with a full queue gets SLVERR, is
dropped, sets STATUS.CMDQ_FULL and raises IRQ_CMD_ERROR.

Commands take effect in the order written, each at its channel's current
block boundary: at once when the channel is not in flight, otherwise right
after its lane's write-back. A command therefore waits at most one block's
processing, including when the channel's stream has stopped and when the
channel is blocked in the lock unit. The one exception is a START or
CONFIGURE while eight broadcasts already wait in the lock unit, which waits
until one of them takes effect (see lock unit operation). While a
command for a channel waits at the head of the queue, the channel's next
block is not dispatched.

.. list-table:: Command opcodes
   :header-rows: 1

   * - Opcode
     - Name
     - Effect
   * - 1
     - CONFIGURE
     - Loads the static configuration from shadow words 0 to 11 and the loop
       and lock settings from words 21 to 31. Refused if the channel is active
       or a field is out of range.
   * - 2
     - START
     - Starts a configured, inactive channel. Increments the session number
       and the update generation, loads the context from words 12 to 20.
       Refused if a code position lies outside the configured code or the
       code rate exceeds the code memory bound.
   * - 3
     - STOP
     - Makes the channel inactive. Records already queued are written.
   * - 4
     - NCO_WRITE
     - On an active channel, sets the carrier rate (word 12) and code rate
       (word 14), sets code_step to word 15, increments the update
       generation and discards any pending loop update.
   * - 5
     - READBACK
     - Copies the channel's architectural context into the readback words.

A refused command sets STATUS.CMD_REFUSED, raises IRQ_CMD_ERROR and writes an
error record ERR_CMD_REFUSED for the channel. The fields that make
CONFIGURE refuse are: STREAM not below STREAMS, L below 5, INTEG of 0 or above
20, DATA_INTEG of 0 or above 20 in pair mode, a spacing outside 52 to 1,024,
a secondary length of 0 or above 1,024, an LFSR length of 0 or above 14
for an LFSR component, and a BOC ratio of 0 with BOC_EN set. START on an
unconfigured or active channel, START with a code position outside the
channel's code or a code rate above the code memory bound (see START), STOP
on an inactive channel and NCO_WRITE on an inactive channel are refused.
READBACK of a channel below CHANNELS is never refused.

Command details
---------------

The rules below complete the command table.

* Opcodes 0 and 6 to 15 are refused with ERR_CMD_REFUSED.
* CONFIGURE checks component 1's secondary and LFSR lengths also in single
  mode, and DATA_INTEG only in pair mode.
* START clears the channel's overrun status bit.
* READBACK of a channel that was never started returns zeros, except word 10.
* At write-back the next block becomes the dispatched block plus one and
  code_step returns to zero. A write-back that reports a stale ring word
  discards the returned context and stops the channel, as an overrun at
  dispatch does.
* Oldest block first compares the lag ``W - b`` of each channel's next block
  against its own stream's write block, so the largest lag goes first.

Shadow words
------------

The shadow words are laid out as in the table below. Unlisted bits are
reserved and read as written.

.. list-table:: Shadow words
   :header-rows: 1
   :widths: 8 20 72

   * - Word
     - Name
     - Fields
   * - 0
     - CFG0
     - [1:0] STREAM, [2] PAIR, [3] SRC0 (1 memory), [4] SRC1, [5] BOC_EN,
       [6] BOC_COS, [11:7] BOC_RATIO
   * - 1
     - CFG1
     - [13:0] L, [20:16] INTEG (M), [28:24] DATA_INTEG (D)
   * - 2
     - SPACING
     - [10:0] d1, [26:16] d2
   * - 3, 6
     - Cn_LFSR_CFG
     - [13:0] A taps, [19:16] NA, [23:20] NB
   * - 4, 7
     - Cn_B_TAPS
     - [13:0] B taps
   * - 5, 8
     - Cn_INIT
     - [13:0] A_INIT, [29:16] B_INIT
   * - 9
     - MEM_BASE
     - [13:0] component 0 MEM_BASE, [29:16] component 1 MEM_BASE
   * - 10, 11
     - Cn_SEC
     - [13:0] SEC_BASE, [26:16] S (secondary length)
   * - 12
     - CARR_RATE
     - Signed carrier rate
   * - 13
     - CARR_PHASE
     - Carrier phase at the start sample
   * - 14
     - CODE_RATE
     - Code rate
   * - 15
     - CODE_FRAC
     - START: chip fraction at the start sample. NCO_WRITE: code_step
   * - 16
     - CODE_POS
     - [13:0] chip index, [25:16] component 0 secondary index
   * - 17
     - CODE_POS1
     - [9:0] component 1 secondary index, [20:16] m0, [28:24] m1
   * - 18
     - START_BLOCK
     - Low 32 bits of the start block
   * - 19, 20
     - Cn_STATE
     - [13:0] A, [29:16] B: LFSR states that produce chip i-1 (mod L)
   * - 21 to 27
     - LOOP
     - Loop processor settings (see the loop processor)
   * - 28 to 31
     - LOCK
     - Lock unit settings (see lock and data)

CMD is written as [3:0] opcode, [14:8] channel and [16] START_AT_BLOCK.
A channel number at or above CHANNELS is refused.

START
-----

START sets the context for the first sample of the start block. With
START_AT_BLOCK = 0 the start block is the stream's write block W at the time
the command takes effect. With START_AT_BLOCK = 1 it is the block b with
``b mod 2^32 = START_BLOCK`` nearest to W, that is
``b = W + sign_extend(START_BLOCK - W[31:0])``. A start block with
``W - b > 160`` is accepted and stopped with an overrun at its first dispatch.

The context is loaded as follows: carrier rate, phase, code rate and chip
fraction from words 12 to 15, chip index and secondary indices from words 16
and 17, m0 and m1 from word 17, cycle count, epoch count and code_step zero,
the LFSR states from words 19 and 20 and the noise register as given under
code generation. The channel's next tick is then derived as given below.

Next tick
~~~~~~~~~

The next tick of a channel is derived after START takes effect, for every
active channel after ticks are enabled, and for every active channel of a
stream after the stream starts a run. Let b be the channel's next block, n0
the start index of the stream's current run and ``T_b = n0 + b * 1024 *
2^DECIM`` the input index of the first sample of block b. The next tick is the
first tick k with ``T_k >= T_b`` that has not arrived when the tick is
derived. Its stream sample index ``(T_k - n0) >> DECIM`` and its number k are
held in the context and appear in readback words 12 to 14, which read all
ones and zero before the first derivation after START. A derivation made
while ticks are disabled or while the stream is not running gives stream
sample index all ones and number zero, and the channel latches no tick until
its next tick is derived again. A channel started while its stream is
disabled, or enabled but short of its start index, is therefore derived again
when the stream starts, with the n0 of that run.

A derivation waits while the channel is in flight and while ``T_b`` lies more
than one tick period beyond the time base's next tick, and it is made within
CHANNELS + 4 clocks after it stops waiting. Until then the channel is not
dispatched and is in no tick's set, and a tick that arrives before the
derivation, or in its clock, is left out. When START takes effect with
``T_b`` more than CHANNELS + 4 instants ahead of the input index and with the
time base's next tick not behind the input index, the channel therefore
latches exactly the first tick at or after ``T_b``. A channel started at W or
behind it latches from the first tick that arrives after its derivation.

START checks the code position against the channel's configuration and is
refused, as given under commands, when any of the values in the table below
is out of range. A refused START leaves the channel inactive with its
session, generation and context unchanged.

.. list-table:: START range checks
   :header-rows: 1

   * - Field
     - Word
     - Refused when
     - Mode
   * - Chip index i
     - 16
     - i >= L
     - Both
   * - Component 0 secondary index
     - 16
     - index >= S0
     - Both
   * - m0
     - 17
     - m0 >= M
     - Both
   * - Component 1 secondary index
     - 17
     - index >= S1
     - Pair
   * - m1
     - 17
     - m1 >= D
     - Pair

In single mode the component 1 secondary index and m1 are not checked. They
are held in the context exactly as written, appear in readback and events,
and no replica or dump depends on them.

START also refuses a channel with a memory code whose code rate exceeds the
code memory bound. Let n be the number of memory components (component 0
with SRC0 = 1, and component 1 with SRC1 = 1 in pair mode), c the code rate
of word 14 and P the code memory words one component reads per code period,
counted as ``P = L/64`` when L is a multiple of 64 and ``P = floor(L/64) + 2``
otherwise. With n of 1 or 2, START is refused when either condition below
holds.

* ``n * P * c > 30 * L * 2^22``, that is, the channel would read more than
  30 words in a block of 1,024 samples, with one word counted extra for
  every period that ends inside a word.
* ``c >= 31 * 2^27``, a code rate of 31/32 chip per sample or more.

A block takes at least 256 clocks on a lane, in which the lane's code memory
slot delivers 42 words. The words left over by a channel within the bound
serve the prefetch of the lane's next channel, so a lane running channels
within the bound never waits for code memory. The check uses the code rate at
START only. A later code rate from NCO_WRITE or from the loop processor is not
checked, and a lane that runs a channel beyond the bound can wait for code
memory. It never produces wrong chips. For example, a pair of memory codes with
L = 1,023 is accepted up to 0.881 chip per sample and a pair with L = 64 up
to 0.937.

The LFSR states of words 19 and 20 are not checked, and a memory component
ignores them. Bits at and above NA (NB) are ignored. A state that does not
produce chip i-1 leaves the chips of the code period in which the channel
starts undefined, and the sums that use them. Every later period is generated
from A_INIT and B_INIT, because both registers take these states at chip 0.

Scheduling
----------

A channel is dispatched for its next block when it is active, not in flight,
its block is complete, no command for it is waiting and every loop result
owed for its previous block has arrived. Among ready channels the oldest
block goes first, and channels with the same block are served round robin.
A channel is in flight on at most one lane, from dispatch until its context
write-back has committed, and its blocks are dispatched strictly in order, so
each channel consumes each sample of its stream exactly once, in order. A
lane never forwards its outgoing context to the same channel's next block.
That block is dispatched from the context store after the write-back, which
costs a few clocks only when a lane has no other channel to run.

Loop results
------------

Every pilot dump (and single-mode dump) produces exactly one loop result for
its channel and session. The scheduler counts the dumps of each block at
write-back and does not dispatch the channel's next block until that many
results have arrived. Results of another session are ignored, and do not
count.

A result with apply = 1 whose session and generation match the channel's
is held in the channel's pending slot, replacing the carrier rate, code rate
and code_step held there, adding its secondary and integration deltas to
those held there, each sum reduced modulo its length (S_k, M or D), and
setting the slot's sync and half_step flags where the result has them set.
At the next dispatch the slot is applied to the context: the rates and
code_step are replaced, each secondary index becomes ``(s + delta) mod S``,
each integration count ``(m + delta) mod M`` (or D), and with half_step the
carrier phase (C, phi) becomes ``(C, phi) + 2^31`` modulo 2^64. The slot is
then emptied. A result whose generation differs is dropped but still
counts. NCO_WRITE empties the slot, so where a host NCO write and a loop
result meet on one block the host write wins.

A dispatch that applies a slot with the sync flag set reports the channel
to the lock unit, two clocks after the dispatch is chosen. The report
reaches the lock unit before any event of the dispatched block, and tells it
that the sync correction it keeps pending is now in the context (see
correction delivery in the lock unit section).

Overrun
-------

A channel stopped by overrun becomes inactive, its bit in OVERRUN is set,
IRQ_OVERRUN is raised and an error record is written with ERR_OVERRUN_DISPATCH
or ERR_OVERRUN_READ. Oversubscription of the lanes therefore shows as
overruns and is never silent.

Readback
--------

READBACK copies the context at the block boundary into RB0 to RB15 and sets
RB_STATUS.VALID with the channel number and IRQ_READBACK. The words are
listed in the table below.

.. list-table:: Readback words
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - carrier phase
   * - 1
     - carrier cycle count
   * - 2
     - carrier rate
   * - 3
     - chip fraction
   * - 4
     - code rate
   * - 5
     - [13:0] chip index, [25:16] secondary index 0
   * - 6
     - [9:0] secondary index 1, [20:16] m0, [28:24] m1
   * - 7
     - epoch count
   * - 8, 9
     - next block, bits 31:0 and 37:32
   * - 10
     - [0] active, [1] configured, [2] overrun, [15:8] session, [23:16]
       generation
   * - 11
     - code_step
   * - 12, 13
     - next tick stream sample index, bits 31:0 and 47:32
   * - 14
     - [15:0] next tick number
   * - 15
     - zero

Utilization
-----------

UTIL_BUSY counts, every core clock, the number of lanes that hold a block
(processing or draining it), and UTIL_ELAPSED counts core clocks. Both are
48-bit and cleared by writing 1 to UTIL_CTRL bit 0. Utilization is
``UTIL_BUSY / (4 * UTIL_ELAPSED)``.

Lock and data
=============

The lock unit takes every event first, in queue order, and appends its lock
state for the channel as it stands after that event. It then passes dumps to
the loop processor and tick latches to the time base, so the lock fields of a
measurement record reflect exactly the dumps before its tick. Data dumps and,
in single mode, pilot dumps feed the symbol buffer. The arithmetic is given in
the lock unit section below.

.. include:: interface_lock.rst

Loop processor
==============

The loop processor takes each dump with its lock state, in order, and
returns one loop result per pilot dump. Its arithmetic is given below.

.. include:: interface_loop.rst

Time base
=========

Ticks
-----

With TB_CTRL.ENABLE = 1, ticks fall at input indices ``T_k = TICK_PHASE +
k * TICK_PERIOD`` for k = 0, 1, and so on. TICK_PHASE and TICK_PERIOD must be
multiples of 8, and TICK_PERIOD must be at least 524,288, so at most four
ticks are ever waiting for their marker. A tick arrives when the core takes
the instant with its input index. Every enabled stream has a sample at every
tick.

At a tick's arrival the time base takes its set. A channel is in the set when
it is active, its next tick has been derived (see START) as this tick or an
earlier one, and its stream is running with a start index n0 at or before
the tick. A channel is in the set exactly when its lane will latch the tick,
which it does at stream sample index ``(T - n0) >> DECIM`` with the n0 of the
stream's current run. A measurement record is written for every tick latch,
with the lock fields the lock unit appended and the secondary indices and
integration counts as the lock unit corrected them (see lock unit operation).
A record holds the indices of its sample with every correction of an earlier
dump of the channel applied, so a record with bit_sync or sec_sync set holds
the synchronized indices. The epoch marker of tick k
follows the last measurement record of tick k when every channel of its set
has latched the tick or has left it. A channel leaves the set when it stops
for any reason, when its stream is disabled while the tick lies at or beyond
the stream's first incomplete block, and when its next tick is to be derived
again. A channel that leaves the set without latching is reported in the
marker's missing mask, and one whose stream was disabled also in its
excluded mask. If a fifth tick arrives while four wait, the oldest is marked
at once with its missing channels in the missing mask.

A channel has latched a tick once its lane has pushed the tick latch into the
event queue. The lane pushes every event of a block before the block's
write-back, and a channel stops only between blocks, so every latch of a
block processed before the channel stopped has been pushed. Such a latch is
written as a measurement record ahead of its tick's marker, and the channel
is not in that marker's missing mask. This holds when the channel stops, or
stops and is started again, while the latch is still in the event queue or
the lock unit, and the marker then waits for the latch as it would for an
active channel. A latch that lies past the stale word of a ring read overrun
is discarded with the rest of the block and is never pushed, and the channel
is in the missing mask of that tick.

Markers are written in tick order. LAST_MARKED holds the input index and
number of the last marked tick and changes when its marker is produced.

TICK_PHASE and TICK_PERIOD are taken when ticks are enabled, which includes
the first clock after reset with ticks enabled. The taken period sets both the
tick sequence and the step by which a lane advances a channel's next tick
until ticks are enabled again, so a write to either register takes effect at
the next enable. Enabling ticks starts the numbers at zero and marks every
tick still waiting at once, with the channels that have not latched it in its
missing mask. A latch of a tick of an earlier sequence that arrives after the
enable is dropped, and every active channel's next tick is derived again from
the new sequence.

A tick arrives at the first instant whose index is at or beyond T_k, which is
the instant T_k itself whenever the phase lies ahead of the index at enable.
A tick latch whose tick is not yet marked is always written, and it takes the
channel out of the marker's missing and excluded masks. A tick latch of a
tick already marked is dropped, with no record and no count. For a channel of
the tick's set this happens only after a fifth arrival or an enable has marked
the tick, and that marker names the channel in its missing mask. The record
path must not be held off for a whole tick period.

1PPS
----

The 1PPS generator issues pulses on o_pps at the core input indices
``T_k = PPS_PHASE + k * PPS_PERIOD`` for k = 0, 1, and so on, counted from the
write that sets PPS_CTRL.ENABLE. PPS_PHASE is taken at that write.
PPS_PERIOD is read when a pulse is reported or missed, to form the next
target, and PPS_WIDTH when a target is handed over. PPS_PERIOD must be at
least 256.

The pulses are placed in the sample clock domain. For each pulse the core
converts T_k into the sample-domain index ``t = (T_k - OFFSET) mod 2^48``
with the offset recorded at the last flagged instant, and hands t over to the
sample side through a handshake. o_pps is a register on i_sclk. It rises at
the rising edge of i_sclk at which the strobe with sample-domain index t is
written into the CDC FIFOs, which is the edge after the one that samples that
strobe on i_rf_valid, and it stays high for PPS_WIDTH sample clocks (a WIDTH
of 0 acts as 1). A pulse that starts while o_pps is high restarts the width.

When the sample side reports the pulse, the core sets PPS_INDEX to T_k,
increments PPS_STATUS.COUNT, raises IRQ_PPS and hands over the next target.
The report takes at most 12 core clocks after o_pps rises. A target whose
strobe has already been written when the target reaches the sample side is
not issued. PPS_STATUS.MISSED is set instead and the next target is handed
over, so a PPS_PHASE in the past gives missed targets until the sequence has
caught up.

The generator waits for STATUS.OFFSET_VAL before the first handover. Every
restart of the sample-domain index is followed by a new OFFSET, and the core
hands the pending target over again with it, so the pulses stay at the same
core input indices across a sample-domain reset. A target that falls within
the first 32 strobes after a sample-domain reset can be missed for this
reason. A reset of either domain ends a pulse in progress, and a core reset
disables the generator. Writing ENABLE to 0 withdraws the pending target, and
a pulse whose strobe is written before the withdrawal reaches the sample side
is still issued and reported. The pulses follow the RF port. With playback
selected they keep the last recorded offset and bear no relation to the
played-back samples.

Host interface
==============

AXI4-Lite slave
---------------

The slave serves one transaction at a time. A write needs both its address
and data, which may arrive in either order or together, and completes with
one response. A read completes with one response. Unmapped addresses get
DECERR (writes are ignored, reads return zero). Writes honour byte strobes on
read-write registers. Writes to read-only registers are ignored with OKAY.

A write is served once both its address and its data are held. A read is
served while only one of the two has been taken, and it returns the register
as it was before that write, because a master may supply the other half only
after the read returns. When a whole write and a read are both held, the
write is served first. A channel takes its next request only while the slave
is idle, and the held read starts in the first idle clock after that write,
so a read waits for at most one write and a whole write for at most one
read. A read issued after a write's response returns the written value.

While the master holds BREADY and RREADY high, BVALID is asserted at most 20
clocks after the edge that accepts the later half of a write, and RVALID at
most 17 clocks after the edge that accepts a read. These bounds cover code
memory window accesses, which wait up to five clocks for their slot of the
code memory, and the wait for the one transaction that may be served first.
Served alone, a register or acquisition window access is answered 3 clocks
after acceptance (4 for a register read), a code memory read 6 to 11 clocks
and a code memory high-half write 4 to 9 clocks after it.

Register map
------------

The registers are listed in the table below. Addresses are byte offsets.
Read-write registers reset to zero unless stated. Bits that a register's
fields do not list read as zero and ignore writes, except in the shadow words.

.. list-table:: Register map
   :header-rows: 1
   :widths: 14 18 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00000
     - ID
     - RO
     - Block identifier, 0x44474E31
   * - 0x00004
     - PARAMS
     - RO
     - [7:0] CHANNELS, [10:8] STREAMS, [14:12] SAMPLE_BITS,
       [19:16] FFT_LOG2
   * - 0x00008
     - CTRL
     - RW
     - [0] SOURCE (0 RF, 1 playback), [1] BACKPRESSURE (reset 1)
   * - 0x0000C
     - STATUS
     - W1C
     - [0] SRC_REFUSED, [1] CMDQ_FULL, [2] CMD_REFUSED, [7:4] GAP per
       stream, [8] OFFSET_VAL (read only)
   * - 0x00010, 0x00014
     - INDEX_LO, INDEX_HI
     - RO
     - Core input index, the number of instants taken since core reset,
       which is the input index that the next instant will carry. Reading
       INDEX_LO captures INDEX_HI.
   * - 0x00018, 0x0001C
     - OFFSET_LO, OFFSET_HI
     - RO
     - Index offset recorded at the last flagged instant
   * - 0x00020, 0x00024
     - UTIL_BUSY_LO, _HI
     - RO
     - Busy lane clocks. Reading _LO captures _HI.
   * - 0x00028, 0x0002C
     - UTIL_ELAP_LO, _HI
     - RO
     - Elapsed clocks. Reading _LO captures _HI.
   * - 0x00030
     - UTIL_CTRL
     - WO
     - [0] clear both counters
   * - 0x00040
     - IRQ_STATUS
     - W1C
     - Interrupt status, bits as in the interrupt table
   * - 0x00044
     - IRQ_ENABLE
     - RW
     - Interrupt enables
   * - 0x00050 to 0x0005C
     - OVERRUN0 to 3
     - W1C
     - Channels stopped by overrun, channel c in word c/32 bit c mod 32
   * - 0x00060 to 0x0006C
     - ACTIVE0 to 3
     - RO
     - Active channels
   * - 0x0007C
     - VERSION
     - RO
     - [15:0] MINOR, [31:16] MAJOR
   * - 0x00100 + 0x20 s
     - S_CTRL
     - RW
     - [0] ENABLE, [1] MIX_EN, [3:2] DECIM, [7:4] SHIFT
   * - 0x00104 + 0x20 s
     - S_MIX_RATE
     - RW
     - Mixer rate
   * - 0x00108 + 0x20 s
     - S_MIX_PHASE
     - RW
     - Mixer start phase
   * - 0x0010C, 0x00110 + 0x20 s
     - S_START_LO, _HI
     - RO
     - Start index n0 of the stream
   * - 0x00114 + 0x20 s
     - S_BLOCK
     - RO
     - Write block W, bits 31:0
   * - 0x00118 + 0x20 s
     - S_STATUS
     - RO
     - [0] running, 1 from the stream's start index until ENABLE is written 0
   * - 0x00200 + 0x40 r
     - R_BASE_LO, _HI (+0x04)
     - RW
     - Ring base, 40 bits, 64-byte aligned (bits 5:0 ignored)
   * - 0x00208 + 0x40 r
     - R_SIZE_LOG2
     - RW
     - [4:0] log2 of the ring size in records, 1 to 16
   * - 0x0020C + 0x40 r
     - R_CTRL
     - RW
     - [0] ENABLE, [1] PI write-back enable
   * - 0x00210 + 0x40 r
     - R_PI
     - RO
     - Producer index
   * - 0x00214 + 0x40 r
     - R_CI
     - RW
     - Consumer index
   * - 0x00218 + 0x40 r
     - R_WB_LO, _HI (+0x1C)
     - RW
     - Producer index write-back address, 8-byte aligned
   * - 0x00220 + 0x40 r
     - R_STATUS
     - RO
     - [0] halted by error response, [1] full, [3:2] last error response,
       [4] IDLE, ring disabled and drained (reset 1)
   * - 0x00224 + 0x40 r
     - R_DROPS
     - RO
     - Records dropped because the ring was full or halted
   * - 0x00300
     - TB_CTRL
     - RW
     - [0] tick enable
   * - 0x00304
     - TICK_PERIOD
     - RW
     - Input samples between ticks
   * - 0x00308, 0x0030C
     - TICK_PHASE_LO, _HI
     - RW
     - Input index of tick 0
   * - 0x00310, 0x00314
     - MARKED_LO, _HI
     - RO
     - Input index of the last marked tick
   * - 0x00318
     - MARKED_NUM
     - RO
     - [15:0] number of the last marked tick
   * - 0x00340
     - PPS_CTRL
     - RW
     - [0] ENABLE
   * - 0x00344
     - PPS_PERIOD
     - RW
     - Sample-domain indices between pulses, at least 256
   * - 0x00348
     - PPS_WIDTH
     - RW
     - [23:0] pulse width in sample clocks
   * - 0x0034C, 0x00350
     - PPS_PHASE_LO, _HI
     - RW
     - Core input index of pulse 0, bits 47:0
   * - 0x00354, 0x00358
     - PPS_INDEX_LO, _HI
     - RO
     - Core input index of the last pulse issued. Reading _LO captures _HI.
   * - 0x0035C
     - PPS_STATUS
     - W1C
     - [15:0] COUNT, pulses issued since enable (read only), [16] MISSED
   * - 0x00400 to 0x0047C
     - SHADOW0 to 31
     - RW
     - Command shadow words
   * - 0x00480
     - CMD
     - WO
     - [3:0] opcode, [14:8] channel, [16] START_AT_BLOCK
   * - 0x00484
     - CMDQ_STATUS
     - RO
     - [3:0] entries waiting, [8] empty
   * - 0x00490
     - RB_STATUS
     - RO
     - [0] VALID, [14:8] channel. Cleared by the next READBACK.
   * - 0x004A0 to 0x004DC
     - RB0 to RB15
     - RO
     - Readback words
   * - 0x00800 + 4 c
     - CH_STATUS
     - RO
     - [0] active, [1] configured, [2] overrun, [3] LOL (loss of lock since
       START), [15:8] session, [23:16] generation
   * - 0x00C00 + 0x10 s
     - BLANK_CTRL
     - RW
     - [0] ENABLE, [11:8] THRESHOLD
   * - 0x00C04 + 0x10 s
     - BLANK_EXT
     - RW
     - [3:0] PRE, [31:16] POST, in instants
   * - 0x00C08 + 0x10 s
     - BLANK_COUNT
     - RO
     - Blanked instants taken by the running stream, modulo 2^32
   * - 0x00D00 + 0x40 s
     - HIST_CTRL
     - RW
     - [0] ENABLE, [31:16] LENGTH, instants per window
   * - 0x00D04 + 0x40 s
     - HIST_STATUS
     - RO
     - [15:0] WINDOWS completed since enable, [16] VALID (a window is held)
   * - 0x00D08 + 0x40 s
     - HIST_START
     - RO
     - Input index of the first instant of the held window, bits 31:0
   * - 0x00D0C + 0x40 s
     - HIST_NEG
     - RO
     - [15:0] negative I codes, [31:16] negative Q codes
   * - 0x00D10 to 0x00D1C + 0x40 s
     - HIST_I0 to HIST_I3
     - RO
     - I codes by magnitude, two counts per word
   * - 0x00D20 to 0x00D2C + 0x40 s
     - HIST_Q0 to HIST_Q3
     - RO
     - Q codes by magnitude, two counts per word
   * - 0x01000 to 0x01FFF
     - ACQ window
     - 
     - Acquisition registers, given in the acquisition section
   * - 0x80000 to 0x9FFFF
     - CODEMEM
     - RW
     - Code memory window

Identification
--------------

The ID, PARAMS and VERSION registers tell firmware which block it drives,
which version of this specification the block implements and how it was
built. They hold constants, which read the same from the first clock after
reset onwards. Writes to them are ignored and answered with OKAY, as for every
read-only register. ID stays 0x44474E31, the ASCII characters "DGN1" with "D"
in bits 31:24, in every version and build, so firmware can probe for the block
with one read at offset 0x00000. The version is 1.0.

The fields are listed in the table below. Bits not listed read as zero.

.. list-table:: Identification fields
   :header-rows: 1
   :widths: 14 10 16 60

   * - Register
     - Bits
     - Field
     - Value
   * - ID
     - 31:0
     - ID
     - 0x44474E31
   * - PARAMS
     - 7:0
     - CHANNELS
     - CHANNELS of the build, 8 to 128
   * - PARAMS
     - 10:8
     - STREAMS
     - STREAMS of the build, 1 to 4
   * - PARAMS
     - 14:12
     - SAMPLE_BITS
     - SAMPLE_BITS of the build, 2 to 4
   * - PARAMS
     - 19:16
     - FFT_LOG2
     - log2 of FFT_MAX of the build, 10 to 13
   * - VERSION
     - 15:0
     - MINOR
     - 0
   * - VERSION
     - 31:16
     - MAJOR
     - 1

Register rules
--------------

The rules below complete the register table.

* Stream, blanking and histogram registers of a stream at or above STREAMS,
  and CH_STATUS words of a channel at or above CHANNELS, answer DECERR. So do
  0x00C0C + 0x10 s and 0x00D30 to 0x00D3C + 0x40 s.
* A write to BLANK_CTRL while the stream's S_CTRL.ENABLE is 1 leaves
  BLANK_CTRL.ENABLE unchanged and writes THRESHOLD.
* PPS_INDEX_HI returns the value captured by the last read of PPS_INDEX_LO,
  zero after reset. PPS_STATUS.MISSED is cleared by writing 1, and an event
  in the same clock leaves it set.
* Every access to the acquisition window is passed to the acquisition unit,
  which gives the response and the read data as the acquisition section
  describes.
* The rule that freezes MIX_EN, DECIM, SHIFT and S_MIX_PHASE uses ENABLE as it
  was before the write, so a write that sets ENABLE also loads those fields.
* R_BASE_LO bits 5:0 and R_WB_LO bits 2:0 read as zero. R_SIZE_LOG2 reads back
  as written, and a value outside 1 to 16 acts as the nearer end.
* INDEX_HI and the UTIL_*_HI registers return the value captured by the last
  read of the matching _LO register, zero after reset.
* RB_STATUS.VALID is cleared when a READBACK enters the queue.
* A write-one-to-clear (STATUS, IRQ_STATUS, OVERRUN, PPS_STATUS, ACQ_STATUS)
  clears only bits in bytes whose write strobe is set.
* An event in the same clock as a write-one-to-clear of its status bit leaves
  the bit set.
* A CMD write that meets eight waiting entries gets SLVERR, even if the head
  leaves in the same clock.
* CH_STATUS.LOL is the lock unit's loss-of-lock flag of the channel. Readback
  word 10 holds the other CH_STATUS fields only.

Ring index registers are 32-bit free-running counts. Record p is written at
``R_BASE + 64 * (p mod 2^SIZE)``. A ring is full when ``PI - CI = 2^SIZE``.
Writing R_CTRL.ENABLE from 0 to 1 sets PI to zero and clears the halted
state. The host sets CI to zero before it enables a ring.

Record writer
-------------

Records go to three rings: measurement (0, for measurement, marker and
error records of tracking), symbol (1) and acquisition (2, for search,
verification and acquisition error records). Each record is
written as one 8-beat INCR burst of its eight 64-bit words, word 0 first. Up
to eight bursts, write-backs included, may be outstanding, all on ID 0, and
the rings are served round robin. Records of one ring are written in the order they were
produced.

The producer index of a ring advances only after the write response of its
record. With write-back enabled, the ring's new PI is then written as one
64-bit beat (PI in bits 31:0, zero above) to R_WB. At most one write-back per
ring is outstanding. A later advance while one is outstanding is written by
the next write-back, which carries the PI at the time it is issued. IRQ_MEAS
or IRQ_SYM is raised when the ring's PI advances, and IRQ_MARKER when a
marker record's write response arrives.

A record for a disabled, full or halted measurement or symbol ring is dropped
and counted in R_DROPS, and IRQ_RING_DROP is raised. The acquisition ring
stalls its source while full, and drops and counts while disabled or halted.
An acquisition record offered as cancelled after an ABORT (section Errors,
aborts and resets) is taken without waiting for room in the ring, also while
the ring is disabled or halted. It is not written and not counted, so PI,
R_DROPS and IRQ_RING_DROP do not change.
R_STATUS.FULL means that the records issued but not yet answered, plus those
written, fill the ring (``issued - CI >= 2^SIZE``). A record taken but not yet
issued when its ring halts or restarts is dropped and counted. Responses to
bursts still outstanding when a ring is enabled again are ignored. R_STATUS
bits 3:2 survive a re-enable, and R_DROPS is cleared only by reset. IRQ_MARKER
needs an OKAY response. An error response (SLVERR
or DECERR) to a record or write-back halts that ring: R_STATUS[0] is set,
IRQ_RING_ERROR is raised, PI stays at the last good record and responses of
later bursts of that ring are ignored. No record burst of the ring is issued
after the rising edge that takes the error response. A ring halted by an
error to a record still writes the PI of its last good record to R_WB when
write-back is enabled, and a ring halted by an error to a write-back makes no
further write-back until it is enabled again.

Clearing R_CTRL.ENABLE stops a ring from taking records, but the ring can
still write to host memory for a while. A record taken before the disable is
still issued unless the ring is halted, and every burst already issued
completes. A disabled ring issues no write-back, so an advance of PI after
the disable appears in R_PI and not at R_WB. R_STATUS.IDLE tells the host
when the ring memory and the write-back word may be reused. The bit is 1
exactly while all of the following hold:

* R_CTRL.ENABLE is 0.
* The ring holds no record taken but not yet issued.
* No record burst or write-back of the ring is outstanding on the AXI4
  master, that is, issued and without its write response. Bursts whose
  responses are ignored, those of a halted ring and those issued before the
  ring was last enabled, count until their responses arrive.

IDLE is 1 after reset and 0 while the ring is enabled, whether or not it is
halted. A ring halted by an error response therefore shows IDLE only after
the host clears R_CTRL.ENABLE and the ring's outstanding bursts are
answered. A write-back owed when the ring is disabled is never issued and
does not hold IDLE at 0. IDLE is set one clock after the rising edge at which
the last write response of the ring is taken, or in the clock of the
R_CTRL write when nothing is outstanding, and it is cleared in the clock of
the write that enables the ring. Once IDLE reads 1 the ring writes nothing
to host memory until it is enabled again.

Interrupts
----------

o_irq is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. The status bits
are listed in the table below and are set by the events named there. Both
registers hold bits 13:0, and bits 31:14 read as zero.

.. list-table:: Interrupt bits
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - MEAS
     - Measurement ring PI advanced
   * - 1
     - SYM
     - Symbol ring PI advanced
   * - 2
     - ACQ
     - An acquisition job ended or was refused
   * - 3
     - OVERRUN
     - A channel stopped by overrun
   * - 4
     - RING_ERROR
     - A ring halted by an error response
   * - 5
     - RING_DROP
     - A record dropped
   * - 6
     - STREAM_GAP
     - Samples lost to a sample-domain reset
   * - 7
     - CMD_ERROR
     - Command queue full or command refused
   * - 8
     - SRC_REFUSED
     - Source change refused
   * - 9
     - READBACK
     - Readback words valid
   * - 10
     - MARKER
     - Epoch marker written
   * - 11
     - HIST
     - Histogram window completed in any stream
   * - 12
     - PPS
     - 1PPS pulse issued
   * - 13
     - LOSS_OF_LOCK
     - Loss of lock in a tracking channel

Records
=======

Every record is 64 bytes, eight little-endian 64-bit words. Word 0 bits 7:0
hold the record type, bits 15:8 the channel and bits 23:16 the session. In a
marker record the channel and session are zero. Unlisted bits are zero.

.. list-table:: Measurement record (type 0x01)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 24, 25, 26, 27, 28
     - pll_lock, fll_lock, bit_sync, sec_sync, cycle_slip
   * - 0
     - 29
     - pair mode
   * - 0
     - 30
     - loss of lock since START (lol)
   * - 0
     - 47:32
     - C/N0, dB-Hz, unsigned Q8.8
   * - 0
     - 63:48
     - tick number
   * - 1
     - 47:0
     - tick input index
   * - 2
     - 31:0, 63:32
     - carrier phase, carrier cycle count
   * - 3
     - 31:0, 63:32
     - carrier rate, effective code rate
   * - 4
     - 31:0, 45:32
     - chip fraction, chip index
   * - 5
     - 9:0, 25:16
     - secondary index 0, secondary index 1
   * - 5
     - 36:32, 44:40
     - m0, m1
   * - 5
     - 63:48
     - phase-lock indicator, signed Q1.14
   * - 6
     - 31:0
     - epoch count
   * - 7
     - 47:0
     - tick stream sample index

.. list-table:: Epoch marker record (type 0x02)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 47:32
     - measurement records written for the tick
   * - 0
     - 63:48
     - tick number
   * - 1
     - 47:0
     - tick input index
   * - 2, 3
     - 127:0
     - missing mask, channel c in bit c
   * - 4, 5
     - 127:0
     - excluded mask (stream disabled)

The symbol record (type 0x03) is given in the lock unit section.

.. list-table:: Error record (type 0x06)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:24
     - error code: 1 overrun at dispatch, 2 overrun at read, 3 command
       refused, 4 acquisition overrun, 5 acquisition stream stopped
   * - 0
     - 35:32
     - opcode of the refused command
   * - 1
     - 37:0
     - block of the overrun
   * - 2
     - 37:0
     - write block W at detection

Ordering and conflicts
======================

The table below gives the outcome wherever two requests meet on one
resource.

.. list-table:: Conflicts
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Host NCO write and loop result for the same block
     - The host write wins and the pending result is discarded. Later results
       of the old generation are dropped.
   * - Command for a channel in flight
     - Applied right after the lane's write-back, before the next dispatch
       of that channel.
   * - Command for a channel whose stream has stopped
     - Applied at once, because the channel is not in flight.
   * - STOP while the channel's records are queued or in DMA
     - Queued records are written whole. Loop results of the old session
       are dropped.
   * - START of a channel at a block before an arrived tick
     - The channel latches ticks only from the first tick not yet arrived
       when its next tick is derived.
   * - START of a channel at a block beyond the next tick
     - The channel leaves out every tick before its start block and latches
       the first tick at or after it.
   * - Ticks enabled again while channels are active
     - Waiting ticks are marked at once. Every active channel's next tick is
       derived from the new sequence.
   * - TICK_PERIOD or TICK_PHASE written while ticks are enabled
     - The time base and the lanes keep the values taken at enable until
       ticks are enabled again.
   * - Two dumps, or a dump and a tick latch, on one sample
     - Pilot dump, then data dump, then tick latch.
   * - Events of different channels
     - Order free. Each channel's events stay in sample order.
   * - Records of different rings
     - Order free. Records of one ring are in production order.
   * - AXI4-Lite write and read pending together
     - A write with both halves held is served first. A read goes ahead of a
       write with only one half taken.
   * - Host code memory write and a lane read of the same word
     - Undefined codes for that channel. The host must not rewrite codes in
       use.
   * - Stream disabled while channels on it are active
     - The channels stay active with no further blocks while the stream is
       disabled. Ticks beyond the stream's last complete block exclude them
       from markers. Commands to them apply at once.
   * - Stream enabled again while channels on it are active
     - The channels stay active and continue at their next block numbers in
       the new run. Their next ticks are derived again with the new start
       index, and they leave every waiting tick that they have not latched.
   * - CTRL.SOURCE change with a stream enabled
     - Refused, STATUS.SRC_REFUSED, IRQ_SRC_REFUSED.
   * - Ring read of a block already being overwritten
     - The block's results from that word on are discarded and the channel
       stops with ERR_OVERRUN_READ.

Acquisition
===========

.. include:: interface_acq.rst

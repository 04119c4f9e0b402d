.. ============================================================================
.. interface_loop.rst : loop processor arithmetic and results
.. ============================================================================

Operation
---------

The loop processor takes pilot and single-mode dumps (EV_DUMP) with the lock
state that the lock unit appended, one at a time and in arrival order, and
returns exactly one loop result for each of them. It is a single sequenced
datapath built from a pipelined CORDIC, an iterative divider and one
multiply-accumulate unit. Each channel keeps its settings and loop state in
its own RAM words, which are read at the start of a dump and written back at
its end. Channel control broadcasts (CONFIGURE, START, STOP, NCO_WRITE) are
taken only between dumps, and one waiting at the same time as a dump is taken
first.

A dump that carries an EV_DATA_DUMP or EV_TICK kind is consumed and produces
no result. The lock unit never forwards such events to the loop processor.

The carrier loop works in the units of the carrier NCO (rate in cycles per
stream sample times 2^32) and the code loop in those of the code NCO (chips
per stream sample times 2^32). The conversion from seconds to stream samples
comes from two settings, the code period TC and the number of stream samples
per code period NC. A loop update that covers P code periods therefore has
the integration time ``T = P * TC / 1,023,000`` seconds and spans
``N = P * NC`` stream samples.

All arithmetic is on integers. ``a >>> s`` is an arithmetic right shift
(floor division by 2^s), and ``round_s(v) = (v + 2^(s-1)) >>> s``. Division
is exact floor division of non-negative integers unless stated otherwise.

Settings
--------

CONFIGURE loads shadow words 21 to 27 into the channel's settings, together
with these fields of the static configuration: PAIR, BOC_EN and BOC_RATIO
(K) from word 0, INTEG (M) and DATA_INTEG (D) from word 1, d1 from word 2
and the secondary lengths S0 and S1 from words 10 and 11. The settings are
listed in the table below. Bandwidths are unsigned Q8.8 in hertz (the
one-sided noise bandwidth Bn).

.. list-table:: Loop settings, shadow words 21 to 27
   :header-rows: 1
   :widths: 8 16 12 64

   * - Word
     - Field
     - Bits
     - Meaning
   * - 21
     - PLL_BW_PULL
     - [15:0]
     - PLL bandwidth in stage 1
   * - 21
     - PLL_BW
     - [31:16]
     - PLL bandwidth in stages 2 and 3
   * - 22
     - FLL_BW_PULL
     - [15:0]
     - FLL bandwidth in stage 0 (FLL alone)
   * - 22
     - FLL_BW_AID
     - [31:16]
     - FLL bandwidth in stages 1 and 2 (FLL assistance)
   * - 23
     - DLL_BW_PULL
     - [15:0]
     - DLL bandwidth in stages 0 and 1
   * - 23
     - DLL_BW
     - [31:16]
     - DLL bandwidth in stages 2 and 3
   * - 24
     - PLL3
     - [0]
     - 0: second-order PLL with first-order FLL assistance. 1: third-order
       PLL with second-order FLL assistance
   * - 24
     - DLL2
     - [1]
     - 0: first-order DLL. 1: second-order DLL
   * - 24
     - PILOT
     - [2]
     - Component 0 carries no data (allows the four-quadrant forms in single
       mode)
   * - 24
     - NO_SYNC
     - [3]
     - Stage 1 does not wait for bit or secondary-code sync
   * - 24
     - LOCK_USE
     - [4]
     - Stage 2 keeps FLL assistance until pll_lock is set. With 0, stage 2
       is skipped
   * - 24
     - BJ_EN
     - [5]
     - Bump-jump enable (acts only with BOC_EN = 1)
   * - 24
     - TRACK_ACC
     - [12:8]
     - A, dumps summed per update in stages 2 and 3 (1 to 20)
   * - 24
     - BJ_LIMIT
     - [23:16]
     - Bump-jump counter limit (1 to 255)
   * - 25
     - NC
     - [23:0]
     - Stream samples per code period (1,024 or more)
   * - 26
     - AID_SCALE
     - [31:0]
     - Carrier aiding scale, code rate per carrier rate, unsigned Q0.32
       (2^32/1540 rounded, 2,788,943, for L1)
   * - 27
     - TC
     - [13:0]
     - Code period in units of 1/1.023 MHz (1,023 for 1 ms)
   * - 27
     - FLL_LEN
     - [23:16]
     - Updates in stage 0
   * - 27
     - PLL_LEN
     - [31:24]
     - Minimum updates in stage 1

The host keeps ``Bn * T`` below 0.5 for every loop and stage, TRACK_ACC from
1 to 20, BJ_LIMIT from 1 to 255 and NC from 1,024 up. An NC of at least 1,024
means that a block holds at most one pilot dump, so every dump after a loop
result already runs with it applied. Values outside these ranges give
results that are defined by the arithmetic below but are of no use. In that
arithmetic a remainder modulo zero is zero. For a
tracking integration of A dumps that is aligned to the data bits or the
secondary code, ``M * A`` must divide S0.

Pull-in stages
--------------

Each channel is in one of four stages. START enters stage 0. A stage selects
the bandwidths, the number of dumps A_s per loop update and the
discriminator forms, as given in the table below. A bandwidth of zero makes
the loop's coefficients zero, which is how a loop is switched off.

.. list-table:: Stages
   :header-rows: 1
   :widths: 8 14 14 14 10 40

   * - Stage
     - PLL Bn
     - FLL Bn
     - DLL Bn
     - A_s
     - Discriminators
   * - 0
     - 0
     - FLL_BW_PULL
     - DLL_BW_PULL
     - 1
     - Two-quadrant FLL
   * - 1
     - PLL_BW_PULL
     - FLL_BW_AID
     - DLL_BW_PULL
     - 1
     - Two-quadrant PLL and FLL
   * - 2
     - PLL_BW
     - FLL_BW_AID
     - DLL_BW
     - TRACK_ACC
     - Four-quadrant PLL and FLL when Q4 = 1, otherwise two-quadrant
   * - 3
     - PLL_BW
     - 0
     - DLL_BW
     - TRACK_ACC
     - Four-quadrant PLL when Q4 = 1, otherwise two-quadrant

Here ``Q4 = PAIR or PILOT``. The pull-in integration is the lane's own
integration of M code periods, which is one code period when the host
programs M = 1. The tracking integration is M * TRACK_ACC code periods.

The stage moves on only at the end of a dump that made a loop update, using
the stage's update count u (8 bits, saturating at 255, cleared on every
stage change) and the dump's lock state:

1. Stage 0 increments u, and moves to stage 1 when ``u >= FLL_LEN``, so it
   lasts at least one update.
2. Stage 1 increments u, and moves on when ``u >= PLL_LEN`` and either
   NO_SYNC = 1 or the dump's bit_sync or sec_sync is set. It moves to stage 2
   when LOCK_USE = 1 and to stage 3 otherwise.
3. Stage 2 moves to stage 3 when the dump's pll_lock is set.
4. Stage 3 is kept until the next START or a loss of lock.

A dump whose lock state carries ``lol_new = 1`` (see loss of lock in the lock
unit section) returns a channel in stage 1, 2 or 3 to stage 1 at its end,
whether or not it made a loop update, and its update count is not
incremented. In stage 0 it has no effect. Stage 1 then waits again for
PLL_LEN updates and, unless NO_SYNC = 1, for the bit or secondary-code sync
that the lock unit finds again.

A stage change, including this fallback, clears the coefficients' valid
flag, the FLL reference, the DLL power estimate and the tracking sum, and
the group waits for alignment. Only START and a loss of lock lead back to an
earlier stage. The acc state is kept across stages. Note that
with the third-order PLL the second-order FLL of stage 0 builds up acc during
a large pull-in, so stage 0 must last long enough for it to settle (several
times 1/Bn) before the FLL is narrowed or removed.

FLL assistance and phase settling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FLL discriminator measures the whole rotation of the prompt between
updates, including the rotation that the PLL's own proportional term
commands. In stages 1 and 2 the FLL therefore opposes the proportional path,
and a phase error settles more slowly than in the PLL alone. For the
second-order PLL with first-order assistance, the phase error settles with
the slower root of

.. code-block:: text

   s^2 + (2.67 * Bp + 4 * Bf) * s + 3.56 * Bp^2 = 0

where Bp is the PLL bandwidth and Bf the FLL bandwidth of the stage, both in
hertz. With Bp = 10 Hz the time constant is about 150 ms for Bf = 8 Hz and
about 60 ms for Bf = 2 Hz. A channel that returns to stage 2 after a loss of
lock with a phase error of 60 degrees can therefore wait a few time
constants for pll_lock. This is the programmed behaviour of stage 2. A host
that needs a short stage 2 keeps FLL_BW_AID at a quarter of PLL_BW or less,
or sets LOCK_USE = 0.

Half-cycle step
~~~~~~~~~~~~~~~

The two-quadrant PLL of stage 1 can settle half a cycle from the signal. A
channel with Q4 = 1 resolves this when it leaves stage 1 for stage 2 or 3,
because the prompt of a pilot then has a known sign (a pilot in single mode
reaches stage 2 only after secondary-code sync, unless NO_SYNC = 1). The
four-quadrant PLL would otherwise pull the carrier through half a cycle at
the bandwidth of the stage.

For such a channel, the change from stage 1 to stage 2 or 3 sets a
half-cycle check. The next update of the channel then computes e_p with the
two-quadrant form and clears the check. If its normalized prompt has
``I < 0``, the update takes a half-cycle step:

* its result carries ``half_step = 1`` with the rates of the update. The
  scheduler adds 2^31 to the 64-bit carrier phase (C, phi) at the dispatch
  that applies the result, the dispatch of the block after the dump's block,
  so the carrier moves by exactly half a cycle at that block boundary,
  whatever the sample index of the channel's next dump,
* the FLL reference is left invalid,
* the next update of the channel takes ``e_p = 0`` and also leaves the FLL
  reference invalid.

The prompts integrated from the stepping dump to the block boundary are
half a cycle from those after it, so the next update's prompt can have
either sign and takes no phase or frequency error. An NCO_WRITE that empties
the scheduler's pending slot before that dispatch discards the step with the
rest of the result, as it discards any loop result (see loop results in the
scheduling section). START clears the check, and START and NCO_WRITE clear
the state that follows a step. Any other stage change, including a loss of
lock, clears the check.

Tracking sums
~~~~~~~~~~~~~

In stages 0 and 1 every accepted dump with ``partial = 0`` makes a loop
update from its own sums. In stages 2 and 3 the loop processor sums the VE,
E, P, L, VL and AUX sums of A = TRACK_ACC dumps into 40-bit signed sums
(wrapping) and makes one update per group. On entry to stage 2 or 3, after a
reseed, after a partial dump and after a dump that carries ``sync_valid = 1``,
the group waits for alignment. The correction of such a dump moves the
secondary index after it, so the wait starts at the end of that dump, after
its own group step. A waiting channel
computes ``sec_idx[0] mod (M * A)`` of each dump (sec_idx is the dump's own
field, the index of the period that opens the next integration). When it is
zero the group starts empty with the next dump, and the aligning dump itself
makes no update. A started group adds each dump and makes its update at the
dump that brings its count to A, after which the next group starts empty.

In stages 0 and 1 the sums are used as 32-bit values sign-extended to 40
bits, so every later step sees 40-bit tap sums.

Discriminators
--------------

Normalization
~~~~~~~~~~~~~

The taps of one update are scaled together. Let m be the bitwise OR of
``|v|`` over the I and Q sums of VE, E, P, L, VL and AUX, and ``bitlen(m)`` the
number of bits of m (0 for m = 0). The shift is
``s = max(0, bitlen(m) - 22)``, and every tap sum becomes ``v >>> s``. The
results lie in -2^22 to 2^22 - 1. The same rule with its own shift is used
for the FLL vector below.

CORDIC
~~~~~~

The CORDIC takes a vector (x, y) after normalization and a form (two- or
four-quadrant). It first folds the vector into the right half plane: if
``x < 0``, x and y are negated and the start angle z0 is 2^19 for the
four-quadrant form and 0 for the two-quadrant form. Otherwise z0 = 0. It then
runs 16 iterations, i = 0 to 15, on x and y with 26-bit signed registers and
an angle z that starts at 0:

* if ``y >= 0``: ``x' = x + (y >>> i)``, ``y' = y - (x >>> i)``,
  ``z' = z + A_i``
* otherwise: ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)``, ``z' = z - A_i``

The angle table A_i is ``round(atan(2^-i) * 2^20 / (2*pi))``, given in the
table below.

.. list-table:: CORDIC angle table, 2^-20 cycle
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - A_i
     - 131072
     - 77376
     - 40884
     - 20753
     - 10417
     - 5213
     - 2607
     - 1304
   * - i
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - A_i
     - 652
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5

The angle output is ``((z0 + z + 8) >>> 4)`` taken modulo 2^16 as a signed
16-bit value, in units of 2^-16 cycle. The magnitude output is the final x.
It carries the CORDIC gain (about 1.6468), which is not removed because
magnitudes are only compared with and divided by one another.

Carrier phase
~~~~~~~~~~~~~

The PLL error is the CORDIC angle of the normalized prompt (x = I, y = Q),
two-quadrant (Costas, atan(Q/I)) or four-quadrant (atan2) as the stage
selects. The result e_p is a signed 16-bit value in units of 2^-16 cycle.

Carrier frequency
~~~~~~~~~~~~~~~~~

The FLL uses the normalized prompt of the previous update of the same stage,
(Ir, Qr), as a 24-bit signed reference, and the current normalized prompt
(I, Q):

* ``cross = Ir*Q - Qr*I``
* ``dot = Ir*I + Qr*Q``

The vector (x = dot, y = cross) is normalized to 22 bits with its own shift
and passed through the CORDIC, two-quadrant or four-quadrant as the stage
selects. The angle is the FLL error e_f in units of 2^-16 cycle per update.
When there is no valid reference, e_f = 0. The current normalized prompt
then becomes the reference for the next update. START, NCO_WRITE, a stage
change and a partial dump make the reference invalid.

Code phase
~~~~~~~~~~

The DLL uses the early-minus-late power, normalized by a smoothed estimate
of the prompt signal power. The power of the auxiliary tap is taken off that
estimate, which removes the noise bias of the normalization, so the
discriminator keeps its gain at low C/N0. In single mode the auxiliary tap of
a pilot dump is the noise tap. In pair mode it is zero, and the estimate then
keeps the noise power of the prompt.

With ``p(v) = v.I^2 + v.Q^2`` for a normalized tap v, the update forms
``pE = p(E)``, ``pL = p(L)`` and the prompt signal power
``x = p(P) - p(AUX)``. The channel keeps an estimate S (signed 48-bit), the
normalization shift r of the update that last wrote it and a valid flag. For
an update with the normalization shift s:

1. A valid estimate is first brought to the shift s. For ``r > s``,
   ``S' = S * 4^(r-s)`` saturated to -(2^47 - 1) to 2^47 - 1. Otherwise
   ``S' = S >>> (2 * (s - r))``. Then ``S = S' + ((x - S') >>> 5)``.
2. An estimate that is not valid becomes ``S = x``.
3. r becomes s and the estimate is valid.

With ``n = pE - pL`` and ``D = round_10(S * (1024 - d1))``:

``e_c = sign(n) * min(131071, floor(|n| * 2^14 / D))``

and ``e_c = 0`` when S <= 0 or D = 0. e_c is a signed 18-bit value in units
of 2^-16 chip, so it reaches two chips. A positive e_c means the replica lags
the signal. For a BPSK code and a code error tau within d1/1024 chip, pE - pL
is ``4 * (1 - d1/1024) * tau`` times the prompt signal power, so e_c equals
tau while the prompt power is that of the peak. Away from the peak the prompt
power falls and the gain rises as ``1 / (1 - |tau|)^2``. START, NCO_WRITE, a
stage change and a partial dump make the estimate invalid.

The thermal-noise code jitter of this discriminator is that of the
non-coherent early-minus-late power DLL. Its expression and the way jitter is
measured are given under tracking accuracy.

Bump-jump
~~~~~~~~~

With BJ_EN = 1 and BOC_EN = 1, every update in stages 2 and 3 also runs the
bump-jump counter c (9-bit signed, zero at START and NCO_WRITE) on the
CORDIC magnitudes mVE, mP and mVL of the same update:

1. If ``mVE > mP`` and ``mVE >= mVL``, c is incremented.
2. Otherwise, if ``mVL > mP``, c is decremented.
3. Otherwise c moves one step towards zero.

When c reaches +BJ_LIMIT the result carries ``code_step = J`` and when it
reaches -BJ_LIMIT ``code_step = -J``, and c returns to zero. The step is
``J = min(floor(2^32 / K), 2^31 - 1)``, one subcarrier half-period in units
of 2^-32 chip. Very early sits ahead of prompt, so a positive step advances
the replica.

Loop filters
------------

Coefficients
~~~~~~~~~~~~

Coefficients are computed by the loop processor from the stage's
bandwidths, M, A_s, TC and NC when a dump finds the valid flag clear (after
CONFIGURE, START and every stage change). The flag is then set. The
arithmetic uses ``mulsh(a, b, s) = min(2^32 - 1, round_s(a * b))`` on
unsigned values. For each loop with bandwidth field B and the constant G of
its loop type:

1. ``P = M * A_s`` and ``N = P * NC`` (N is kept in 32 bits).
2. ``bt = B * TC * P``, saturated to 2^32 - 1.
3. ``x = mulsh(bt, G, 24)``, which is w0*T in unsigned Q2.30.
4. ``x2 = mulsh(x, x, 30)`` and ``x3 = mulsh(x2, x, 30)``.
5. With ``cx = mulsh(C, xn, 30)`` for the constant C and power xn of the
   table below, each coefficient is 0 when cx = 0 and otherwise
   ``K = min(2^48 - 1, floor(cx * 2^26 / N))``, taken as 2^48 - 1 when N = 0.
   K is unsigned Q24.24 in NCO rate units per cycle (or per chip) of error per
   update.

The constants G are ``round(g * 2^54 / 261,888,000)`` for the natural
frequency ``w0 = g * Bn``. The table below lists them with the coefficient
constants C, which are ``round(c * 2^30)``.

.. list-table:: Loop types and constants
   :header-rows: 1
   :widths: 22 14 12 52

   * - Loop
     - w0
     - G
     - Coefficients (C, xn)
   * - PLL, second order
     - Bn/0.53
     - 129786134
     - Kp1 (1.414: 1518270939, x), Kp2 (1.0: 1073741824, x2)
   * - PLL, third order
     - Bn/0.7845
     - 87682156
     - Kp1 (2.4: 2576980378, x), Kp2 (1.1: 1181116006, x2), Kp3 (1.0, x3)
   * - FLL, first order (with second-order PLL)
     - 4*Bn
     - 275146605
     - Kf1 (1.0, x)
   * - FLL, second order (with third-order PLL)
     - Bn/0.53
     - 129786134
     - Kf1 (1.414, x), Kf2 (1.0, x2)
   * - DLL, first order
     - 4*Bn
     - 275146605
     - Kd1 (1.0, x)
   * - DLL, second order
     - Bn/0.53
     - 129786134
     - Kd1 (1.414, x), Kd2 (1.0, x2)

Coefficients that a loop type does not list are zero (Kp3 for the
second-order PLL, Kf2 with first-order assistance and Kd2 for the
first-order DLL).

Update
~~~~~~

The filter state is held in signed 48-bit registers in Q32.16 NCO rate units,
relative to the seeds of the last START or NCO_WRITE, and wraps modulo 2^48.
A product term is ``t(K, e) = round_24(K * e)`` with the signed error e
(16 bits for e_p and e_f, 18 bits for e_c). One update runs in this order:

1. ``acc = acc + t(Kp3, e_p) + t(Kf2, e_f)``
2. ``vel = vel + acc + t(Kp2, e_p) + t(Kf1, e_f)``
3. ``out = vel + t(Kp1, e_p)``
4. ``vel_c = vel_c + t(Kd2, e_c)``
5. ``out_c = vel_c + t(Kd1, e_c)``

acc is always zero with the second-order PLL, because Kp3 and Kf2 are zero.
vel_c is always zero with the first-order DLL.

The new rates are then formed as follows, with ``dc = round_16(out)`` taken as
a signed 32-bit value:

* ``carr_rate = (carr_seed + dc) mod 2^32``
* ``aid = round_32(AID_SCALE * dc)``, signed
* ``c = code_seed + aid + round_16(out_c)``, signed, not wrapped
* ``code_rate = min(hi, max(lo, c))``, with ``j = code_step >>> 10``,
  ``lo = max(0, -j)`` and ``hi = 2^32 - 1 - max(0, j)``

The clamp keeps the lane's effective code rate ``code_rate + j`` within 0 to
2^32 - 1. The carrier and code rates of the update are stored as the
channel's last rates.

Reseed
~~~~~~

START and NCO_WRITE reseed the loop from the shadow words of the command:
``carr_seed`` and the last carrier rate from word 12, ``code_seed`` and the
last code rate from word 14. acc, vel and vel_c become zero, and so do the
tracking sum, its group count and the bump-jump counter. The FLL reference
and the DLL power estimate become invalid and the group waits for
alignment. START also sets the
channel active, stage 0 with u = 0, the session and generation of the
broadcast, and clears the coefficients' valid flag. NCO_WRITE keeps the stage
and the coefficients and takes the new generation. STOP makes the channel
inactive. CONFIGURE loads the settings and clears the coefficients' valid
flag.

Index correction
----------------

When a dump's lock state has ``sync_valid = 1``, its ``sync_delta`` is the
correction to add to component 0's secondary index modulo S0. The loop
processor turns it into the result's deltas with the divider:

* ``sec_delta[0] = sync_delta mod S0``
* ``sec_delta[1] = sync_delta mod S1`` in pair mode, otherwise 0
* ``integ_delta[0] = sync_delta mod M``
* ``integ_delta[1] = sync_delta mod D`` in pair mode, otherwise 0

A correction carried by a dump of an old generation is lost, because the
dump is not accepted or the scheduler drops its result. The lock unit then
carries the same correction again on the first dump of the new generation
(see correction delivery in the lock unit section).

Results
-------

Every EV_DUMP produces one loop_update_t with the dump's channel, session
and generation. The dump is accepted when the channel is active and the
dump's session and generation equal the channel's. An accepted dump runs the
sequence above. A dump that is not accepted leaves the channel's state
unchanged and returns apply = 0.

An accepted dump returns apply = 1 when it made a loop update, when it carries
``sync_valid = 1`` or when it carries a bump-jump step. The fields of the
result are listed in the table below.

.. list-table:: Loop result fields
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Content
   * - channel, session, gen
     - Copied from the dump
   * - apply
     - 1 as above, otherwise 0
   * - carr_rate
     - With apply = 1, the rate of this update, or the channel's last
       carrier rate when the dump made no update. Zero with apply = 0
   * - code_rate
     - With apply = 1, the clamped rate of this update, or the channel's last
       code rate. Zero with apply = 0
   * - code_step
     - Bump-jump step J or -J, otherwise 0
   * - sec_delta[1:0]
     - Index corrections, 0 without sync_valid
   * - integ_delta[1:0]
     - Integration count corrections, 0 without sync_valid
   * - sync
     - 1 when apply = 1 and the dump carries ``sync_valid = 1``, otherwise 0
   * - half_step
     - 1 when the update takes a half-cycle step, otherwise 0

A partial dump (``partial = 1``) makes no loop update and starts the group's
alignment wait. It still applies an index correction.

Timing
------

Results leave in dump order, one at a time, on a valid/ready port that holds
the result until it is taken. CONFIGURE and STOP take one clock and START and
NCO_WRITE up to three. A dump with valid coefficients and without an
index correction or a bump-jump step takes at most 128 clocks from its
acceptance to its result. A coefficient calculation adds up to 600 clocks
and happens only after CONFIGURE, START and a stage change. An index
correction adds up to 60 clocks and a bump-jump step up to 40.

Tracking accuracy
-----------------

Errors and figures
~~~~~~~~~~~~~~~~~~

The errors of a channel are taken at every dump with ``partial = 0``, from
the state fields of the dump's sample t. The carrier error is the carrier
phase and cycle count less their START values, minus the true carrier phase
advance of the signal from the start sample to sample t, in cycles with the
nearest whole cycle taken off. The code error is the replica position
``epoch_cnt * L + chip_idx + code_frac / 2^32`` minus the true code phase of
the signal at sample t, in chips, both counted from the same origin. Both
errors are replica minus signal, so a positive code error means that the
replica leads.

A condition is measured over windows of 500 consecutive updates. Every
window comes from its own run with its own noise seed, and opens 1,000 ms
after START, which is 800 ms after the channel with the settings below
enters stage 3. For one condition:

* the bias is the mean error over every update of every window,
* the jitter is the root-mean-square error about that bias,
* the standard error of the jitter is half the standard deviation of the
  windows' mean-square errors about the bias, divided by the square root of
  the number of windows and by the jitter.

The mean of a single window is never taken off. With a 1 Hz DLL the code
error stays correlated for about 0.25 s, so a window mean removes much of
the thermal error. A constant bias is reported beside the jitter and is not
counted in it. A jitter figure decides a target only when its standard error
is below 5%.

Targets and conditions
~~~~~~~~~~~~~~~~~~~~~~

The PLL jitter must lie within 25% of
``(180 / pi) * sqrt(Bn / CN0 * (1 + 1 / (2 * T * CN0)))`` degrees and the DLL
jitter within 25% of
``sqrt(Bn * d / (2 * CN0) * (1 + 2 / ((2 - d) * T * CN0)))`` chip, for the
loop's noise bandwidth Bn, a C/N0 of CN0 (ratio, not dB), the update's
integration time T and an early-to-late spacing ``d = 2 * d1 / 1024`` chip.
The conditions are given in the table below. The target holds at both
sample rates.

.. list-table:: Accuracy conditions
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Value
   * - Signal
     - GPS C/A satellite 1, pilot (no data bits), 35 dB-Hz, carrier Doppler
       1,000 Hz, code Doppler the carrier Doppler over 1,540
   * - Samples
     - 4.092 Msps and 16.368 Msps, 4-bit codes of the converter levels of
       the stream datapath, Gaussian noise of 2 LSB per component. A
       converter input v (in LSB) gives the code floor(v), saturated.
   * - Start
     - START at the true code phase, carrier phase, code rate and carrier
       rate
   * - Channel
     - M = 1, d1 = 512, NC = sample rate over 1,000, TC = 1,023
   * - Loop settings
     - PLL_BW_PULL 15 Hz, PLL_BW 10 Hz, FLL_BW_PULL 5 Hz, FLL_BW_AID 0,
       DLL_BW_PULL and DLL_BW 1 Hz, second-order PLL, first-order DLL,
       PILOT = 1, NO_SYNC = 1, LOCK_USE = 0, TRACK_ACC 1, FLL_LEN and
       PLL_LEN 100, AID_SCALE 2,788,943
   * - Windows
     - 500 updates, opening 1,000 ms after START, one noise seed each

Sampled replica
~~~~~~~~~~~~~~~

When the sample rate is an exact multiple of the chip rate, with k samples
per chip, the samples of one update fall on only k positions within the
chips. The early-minus-late power of an update then changes in steps as the
code error crosses a sample, and is constant over an interval one sample
(1/k chip) wide that holds the zero of the discriminator. Within that
interval the DLL is steered by noise alone. Code Doppler moves the chip edges
across the samples at ``k * fd / 1540`` samples per second for a carrier
Doppler fd on L1, and moves the interval with them. The code error
therefore wanders within the interval, and its bias is at most half a
sample, ``1 / (2 * k)`` chip. The bias and the excess jitter fall as the edges cross
more samples within the DLL's time constant of ``1 / (4 * Bn)``. A sample
rate that is no multiple of the chip rate has no such interval.

The table below gives the DLL bias and jitter of the bit-exact model against
samples per chip and code Doppler, with the standard error of each figure
in parentheses. The pooled rows were measured by ``make accuracy-pooled`` and
the others by ``make accuracy-sweep-pooled``. The largest biases are at zero
code Doppler, with the chip edges on the samples. At 4.092 Msps the bias lies
within the half-sample bound of 1/8 chip, and at 16.368 Msps it equals the
bound of 1/32 chip within its standard error.

.. list-table:: DLL bias and jitter of the model, 35 dB-Hz, 1 Hz, 1 ms
   :header-rows: 1
   :widths: 14 9 11 13 10 17 16 10

   * - Sample rate
     - k
     - Doppler
     - Code Doppler
     - Spacing
     - Bias
     - Jitter
     - Windows
   * - 4.092 Msps
     - 4
     - 0 Hz
     - 0 chip/s
     - 1 chip
     - +0.0428 (0.0029) chip
     - 209.4% (8.0%)
     - 120
   * - 4.092 Msps
     - 4
     - 500 Hz
     - 0.32 chip/s
     - 1 chip
     - -0.0001 (0.0024) chip
     - 185.1% (5.1%)
     - 120
   * - 4.092 Msps
     - 4
     - 1,000 Hz
     - 0.65 chip/s
     - 1 chip
     - -0.0040 (0.0017) chip
     - 141.5% (4.5%)
     - 90, pooled
   * - 4.092 Msps
     - 4
     - 3,000 Hz
     - 1.95 chip/s
     - 1 chip
     - -0.0045 (0.0012) chip
     - 109.2% (4.5%)
     - 120
   * - 4.092 Msps
     - 4
     - 1,000 Hz
     - 0.65 chip/s
     - 0.5 chip
     - -0.0029 (0.0009) chip
     - 140.4% (3.7%)
     - 120
   * - 4.1 Msps
     - 4.008
     - 1,000 Hz
     - 0.65 chip/s
     - 1 chip
     - -0.0008 (0.0011) chip
     - 107.8% (3.9%)
     - 120
   * - 16.368 Msps
     - 16
     - 0 Hz
     - 0 chip/s
     - 1 chip
     - +0.0313 (0.0017) chip
     - 134.3% (2.6%)
     - 120
   * - 16.368 Msps
     - 16
     - 1,000 Hz
     - 0.65 chip/s
     - 1 chip
     - -0.0025 (0.0014) chip
     - 102.3% (5.0%)
     - 60, pooled
   * - 16.368 Msps
     - 16
     - 3,000 Hz
     - 1.95 chip/s
     - 1 chip
     - -0.0030 (0.0013) chip
     - 114.6% (4.1%)
     - 120

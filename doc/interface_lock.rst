.. ============================================================================
.. interface_lock.rst : lock unit arithmetic, sync and symbol records
.. ============================================================================

Lock unit operation
-------------------

The lock unit keeps the state of every channel in one RAM word and handles
one request at a time: a channel control broadcast, a waiting broadcast, an
event, a deferred event, or a held dump whose secondary-code search has
ended. For an event the channel's state is read, updated and written back,
and the event leaves with the lock state appended. A control broadcast at the
input is taken first, then a waiting broadcast that is due, then a held dump,
then a deferred event, then the event. Nothing is accepted in reset or in the
first clock after it.

A pilot dump that fills a sign window of the secondary-code search is held
in a queue of eight while the search runs in the background, and the unit
goes on with other requests. The held dump leaves when its search has ended,
so the outputs of different channels may leave in another order than their
events came in. The events of one channel keep their order.

A channel is blocked while it has a held dump, a deferred event or a waiting
broadcast. An event of a blocked channel that reaches the head of the event
queue is not handled there. It is moved in one clock into a queue of eight
deferred events, and the events behind it are then taken. The deferred event
at the head of that queue is handled once its channel no longer has a held
dump or a waiting broadcast that came in before it. Every event of a blocked
channel is deferred, so the events of one channel keep their order.

A START or CONFIGURE broadcast for a blocked channel is taken in one clock
into a store of eight waiting broadcasts, so the command that sent it does
not wait (see Commands). A waiting broadcast is due, and takes effect, once
its channel has no held dump and every deferred event of the channel that
came in before it has been handled. Events of the channel that come in after
it are deferred behind it. The held and deferred events of the old session
are therefore handled with the old session's state and settings, and the
events of the new session with the new ones. Broadcasts of one channel take
effect in the order they came in, and broadcasts and events of other
channels pass them. While eight broadcasts wait, every further START or
CONFIGURE is held at the input until one of them takes effect, and the other
requests are handled meanwhile. STOP and NCO_WRITE are never held.

Apart from the time the unit spends on other requests, an event waits at the
head of the event queue only in two cases. An event of
a blocked channel waits while the queue of deferred events is full, and any
other event waits while the queue of held dumps is full. While the queue of
held dumps is full, no event and no deferred event is handled, but an event
of a blocked channel can still be deferred. At the top level only events of
one block of each session can be deferred behind a held dump, because the
channel's next block waits for the loop results of the dumps of its block
before. These are a tick latch and a data dump, and further pilot dumps when
the code period is shorter than a block. A new session's block is
dispatched without waiting for the old session's results, so its events are
deferred behind a waiting START.

Only events whose session equals the channel's session, as set by the last
START broadcast to take effect, change the state. An event of another session leaves the
state unchanged. A dump or tick of another session is passed on with every
lock field zero, and a data dump of another session is dropped.

The functions below use only the dumps that qualify for them. A pilot dump
(EV_DUMP) qualifies for the phase-lock indicator, frequency lock, cycle
slips, C/N0, bit sync and secondary sync when its session matches and it is
not partial. The symbol buffer uses pilot dumps in single mode and data dumps
(EV_DATA_DUMP) in pair mode.

The lock state appended to a pilot dump is the state after that dump. The
state appended to a tick latch is the state after every earlier event of the
channel, after which the tick clears the channel's cycle-slip flag. Data
dumps are not passed on. The lock fields are listed in the table below.

A tick latch also leaves with its indices corrected when its block was
processed before a correction of an earlier dump reached the context. That
is the case when the channel holds a correction carried by a dump (sync_valid
set, at a declaration or carried again) and either the latch lies in the
block of the last dump that carried it, or the correction is still pending
(the scheduler has not reported it applied) and the latch's generation
differs from the generation it is pending with. A block after the carrying
dump's block is dispatched with the correction applied unless an NCO_WRITE
lost it first, and a block dispatched after that NCO_WRITE has another
generation, so these two cases are exactly the blocks processed without it.
A dump with sample index t belongs to block ``(t - 1) >> 10`` and a latch
at t to block ``t >> 10``. With ``d = sync_delta`` of that correction the
unit applies the deltas of the loop result (see index correction under the
loop processor) as the scheduler does at dispatch:

* component 0 secondary index ``(s0 + d) mod S0``,
* m0 ``(m0 + (d mod M)) mod M``,
* in pair mode, component 1 secondary index ``(s1 + (d mod S1)) mod S1``
  and m1 ``(m1 + (d mod D)) mod D``.

Every tick latch, and so every measurement record, therefore holds indices
that include every correction an earlier dump of the channel carried. The
other fields of the latch are unchanged. Symbol records carry no index.

.. list-table:: Lock state fields (lock_state_t)
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Width
     - Content
   * - pair
     - 1
     - PAIR of the channel's configuration
   * - pll_lock
     - 1
     - Phase lock, from the phase-lock indicator with hysteresis
   * - fll_lock
     - 1
     - Frequency lock, from the prompt rotation between dumps
   * - bit_sync
     - 1
     - Bit sync declared in this session (sticky)
   * - sec_sync
     - 1
     - Secondary-code sync declared in this session (sticky)
   * - cycle_slip
     - 1
     - A phase jump seen while pll_lock since the last tick latch
   * - cn0
     - 16
     - Last C/N0 estimate, dB-Hz, unsigned Q8.8, zero until the first one
   * - pli
     - 16
     - Phase-lock indicator, signed Q1.14
   * - sync_delta
     - 10
     - Correction to add to the component 0 secondary index modulo S0.
       Zero unless sync_valid is set
   * - sync_valid
     - 1
     - Set on the dump that declares bit sync or secondary sync, and on a
       dump that carries a lost correction again
   * - lol
     - 1
     - Loss of lock declared in this session (sticky)
   * - lol_new
     - 1
     - Set on the one dump that declares a loss of lock

A START broadcast sets the channel's session and clears its whole state. A
CONFIGURE broadcast loads the settings below together with PAIR from word 0,
M and D from word 1, SEC_BASE and S of component 0 from word 10 and S of
component 1 from word 11. STOP and NCO_WRITE change nothing in the lock
unit.

Settings
--------

Shadow words 28 to 31 hold the lock settings, as listed in the table below.
Unlisted bits are ignored.

.. list-table:: Lock settings
   :header-rows: 1
   :widths: 8 14 16 62

   * - Word
     - Name
     - Bits
     - Field
   * - 28
     - LOCK_PLI
     - [14:0]
     - PLI_THRESHOLD, unsigned Q1.14 (0.8 is 13107)
   * -
     -
     - [19:16]
     - PLI_FILTER k, filter gain 2^-k
   * -
     -
     - [23:20]
     - LOCK_COUNT N, 1 to 15 (0 acts as 1)
   * -
     -
     - [26:24]
     - FLL_SHIFT f, 0 to 7
   * - 29
     - LOCK_CN0
     - [15:0]
     - CODE_PERIOD_DB, ``-10 log10(Tc)`` for the primary code period Tc in
       seconds, unsigned Q8.8 (1 ms is 0x1E00)
   * -
     -
     - [19:16]
     - CN0_AVG n, 2^n dumps per estimate, 1 to 10 (0 acts as 1, above 10
       as 10)
   * -
     -
     - [28:24]
     - PROMPT_SHIFT, right shift of the prompt sums, 0 to 31
   * - 30
     - LOCK_SYNC
     - [1:0]
     - SYNC_MODE: 0 none, 1 bit sync, 2 secondary sync, 3 acts as 0
   * -
     -
     - [15:8]
     - BS_COUNT, transitions a bin needs for bit sync
   * -
     -
     - [23:16]
     - BS_MARGIN, lead of that bin over every other bin
   * -
     -
     - [31:24]
     - LOL_COUNT, dumps below a lock threshold that declare a loss of lock,
       0 disables it
   * - 31
     - LOCK_SYM
     - [4:0]
     - SYM_PERIODS, primary periods per symbol, 0 disables symbol records

Scaled prompt
-------------

Each qualifying pilot dump gives the scaled prompt ``(Is, Qs)``. With the
prompt sums (P.I, P.Q) and ``sh = PROMPT_SHIFT``, ``Is = sat16(P.I >>> sh)``
and ``Qs = sat16(P.Q >>> sh)``, where ``>>>`` is the arithmetic shift
(rounding towards minus infinity) and sat16 clamps to -32,768 to 32,767. The
host chooses sh so that the largest expected prompt stays within 16 bits.
The sign of Is is always the sign of P.I.

From the scaled prompt the unit forms ``NBD = Is^2 - Qs^2`` (signed 32-bit)
and ``NBP = Is^2 + Qs^2`` (unsigned 32-bit). When the channel holds the
scaled prompt of the previous qualifying dump ``(Ip, Qp)``, it also forms
``DOT = Ip*Is + Qp*Qs`` and ``CROSS = Ip*Qs - Qp*Is`` (signed 33-bit). The
previous prompt is held from the first qualifying dump on.

Logarithm tables
----------------

C/N0 and the phase-lock indicator use a base-2 logarithm and its inverse
from two tables of 256 entries. Both tables are fixed by the formulas below,
evaluated in double precision with ``round(v) = floor(v + 0.5)``.

.. code-block:: text

   LT[m] = round(65536 * log2(1 + (m + 0.5) / 256))     m = 0 .. 255
   ET[m] = round(32768 * 2^((m + 0.5) / 256))           m = 0 .. 255

LT lies between 184 and 65,444 and ET between 32,812 and 65,447. The RTL
holds them as a constant package produced by a generator script kept beside
it.

The logarithm LG(x) of an integer x from 1 to 2^64 - 1 is an unsigned
Q6.16 value. With e the position of the leading one of x, that is
``e = floor(log2 x)``, the index m is the eight bits of x below the leading
one, bits e-1 down to e-8, with zeros in place of bits below bit 0. Then
``LG(x) = e * 65536 + LT[m]``.

The inverse EX(y) of a value ``y >= 0`` in Q.16 is an integer. With
``j = floor(y / 65536)`` and ``m = floor(y / 256) mod 256``,
``EX(y) = floor(ET[m] * 2^j / 32768)``.

Phase-lock indicator
~~~~~~~~~~~~~~~~~~~~

NBD and NBP are filtered by first-order filters of gain 2^-k into FD (signed
32-bit) and FP (unsigned 32-bit). The first qualifying dump after START
loads ``FD = NBD`` and ``FP = NBP``. Every later one computes, with 33-bit
signed differences and the arithmetic shift,

.. code-block:: text

   FD = FD + ((NBD - FD) >>> k)
   FP = FP + ((NBP - FP) >>> k)

A dump is above threshold when ``FD * 16384 > PLI_THRESHOLD * FP``, compared
as exact integers. The channel keeps a counter c from 0 to N. A dump above
threshold sets ``c = min(c + 1, N)`` and any other qualifying dump sets
``c = max(c - 1, 0)``. pll_lock is set when c reaches N and cleared when c
reaches 0, and holds its value in between.

The pli field is FD / FP in Q1.14. It is zero when FD or FP is zero.
Otherwise, with ``d = LG(FP) - LG(|FD|)`` and ``y = 14 * 65536 - d``, the
magnitude is ``min(EX(y), 16384)`` for ``y >= 0`` and zero for ``y < 0``, and
pli takes the sign of FD. A negative d gives 16,384 through the same rule.

Frequency lock and cycle slips
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A qualifying dump with a previous prompt is frequency-good when
``|CROSS| * 2^f < |DOT|``, which holds while the prompt turns by less than
about ``atan(2^-f)`` between dumps, modulo half a cycle. A second counter
from 0 to N follows the rule of the phase-lock counter with frequency-good
in place of above threshold, and fll_lock follows it in the same way. The
first qualifying dump after START leaves both the counter and fll_lock
unchanged.

A qualifying dump with a previous prompt that finds ``|CROSS| > |DOT|``
while pll_lock is set (as it stood before the dump) sets cycle_slip. The
flag is cleared after the next tick latch of the channel has left with it.

Loss of lock
~~~~~~~~~~~~

Each qualifying dump updates three run counters (8-bit, saturating at 255)
with N = LOL_COUNT. The high run counts consecutive dumps above the
threshold of the phase-lock indicator and the low run consecutive dumps that
are not above it. The frequency run counts consecutive dumps with a previous
prompt that are not frequency-good, and a dump without a previous prompt
leaves it. Each run returns to zero at a dump that breaks it.

Loss of lock is armed once the high run reaches N. An armed channel declares
a loss of lock at the dump that brings the low run or the frequency run to N
or more. The dump whose high run reaches N arms the channel, and it declares
a loss of lock itself when its frequency run is then N or more. The
channel's lock is lost before sync is found again, so that dump
sets lol and lol_new and clears, with no further effect of the dump on them:

* pll_lock, fll_lock and both lock counters, the three runs and the arming,
* bit_sync, sec_sync, the bit-sync histogram, the sign window and a pending
  correction, and it carries no correction itself,
* with SYNC_MODE other than 0, the symbol buffer, which returns to waiting
  and drops its partial symbol.

Sync is then found again from nothing. The loop processor returns the
channel to FLL-assisted pull-in, as given in its section. N = 0 never
declares a loss of lock. The unit also keeps a loss-of-lock flag per channel
for CH_STATUS, set with lol and cleared by START, and raises IRQ_LOSS_OF_LOCK
at every declaration.

C/N0 estimator
~~~~~~~~~~~~~~

C/N0 is estimated by the moments method (M2M4) over windows of ``K = 2^n``
qualifying dumps that all have the same periods count P. The unit sums
``p = NBP`` and ``p^2`` into S2 (42-bit) and S4 (73-bit) and counts the
window's dumps. A dump whose periods count differs from the window's first
dump starts a new window with itself. When the K-th dump of a window
arrives, the estimate below is formed and the window restarts empty.

.. code-block:: text

   M2  = S2 >> n
   M4  = S4 >> n
   Z   = 2 * M2 * M2 - M4
   D   = M4 - M2 * M2
   lr  = LG(Z) >> 1
   R   = EX(lr)
   L   = lr + LG(M2 + R) - LG(D) - LG(P)
   cn0 = ((L * 197283) >>> 24) + CODE_PERIOD_DB

Z and D are exact signed integers. R approximates the signal amplitude
squared, sqrt(Z), and L is the base-2 logarithm of the signal-to-noise ratio
per integration, ``R * (M2 + R) / D``, divided by P, in Q.16. The factor
197,283 is ``round(65536 * 10 * log10(2))``. The result is clamped to 0 to
65,535. When Z is zero or negative cn0 is 0, and otherwise when D is zero or
negative cn0 is 65,535.

The form ``R * (M2 + R) / D`` equals the usual ``sqrt(Z) / (M2 - sqrt(Z))``
and avoids the cancellation of the latter at high C/N0. The tables and the
integer steps add little to the error of the estimator itself. In the unit
test the result stays within 0.05 dB of the same estimator evaluated in
double precision on the unscaled prompts, from 25 to 50 dB-Hz at 1 ms.

Bit sync
--------

With SYNC_MODE = 1 the unit finds the data bit edges of a signal with no
real secondary code, programmed with S0 = 20 and an all-zero secondary code
so that the secondary index is the position within the bit. Only
qualifying dumps with a periods count of 1 take part.

Such a dump closes the period with local index ``t = (s - 1) mod S0``, where
s is the dump's component 0 secondary index. When the previous qualifying
dump also had a periods count of 1 and the signs of Ip and Is differ, bin t
of a 20-bin histogram (8-bit counts) counts one transition. Transitions with
t of 20 or more are not counted. A bin at 255 first halves every bin
(rounding down) and then counts.

Bit sync is declared at a dump that counts a transition in bin t when the
count of bin t is then at least BS_COUNT and exceeds the count of every other
bin by at least BS_MARGIN. The edge lies at local index t, so
``sync_delta = (S0 - t) mod S0``. After bit sync the histogram stops.

Correction delivery
~~~~~~~~~~~~~~~~~~~

A declaration's correction reaches the channel only through the loop result
of its dump, and that result is lost when an NCO_WRITE raises the update
generation before the scheduler applies it: the loop processor or the
scheduler then drops the result, or the NCO_WRITE empties the pending slot
that holds it. The unit therefore keeps the correction pending, with the
generation of the dump that carried it, until the scheduler reports the
dispatch that applies it to the context (see loop results in the scheduling
section). The report drops the channel's pending correction. It reaches the
unit before any event of the dispatched block, and it refers to a
correction the unit has already carried, because the dispatch waits for the
loop results of every dump of the block before.

A report is taken in every clock, also while the unit handles an event of
the same channel. An event whose state was read before the report, which
belongs to an earlier block, is handled with the correction pending, and
the report still drops it. A correction declared by a dump whose state is
written in the clock of a report, or later, stays pending.

At a qualifying dump, before anything else, a pending correction whose
generation differs from the dump's was lost, because the dump's block was
dispatched after the NCO_WRITE that dropped it. The dump carries it again,
with sync_valid set and the same sync_delta, and it stays pending with the
new generation. A dump of the pending generation leaves it pending and does
not carry it, also when it lies in the same block as the dump that carried
it. A loss of lock drops a pending correction. bit_sync and sec_sync stay
set throughout.

Secondary-code sync
-------------------

With SYNC_MODE = 2 the unit finds the phase of the component 0 secondary
code, of length S0 and read from code memory at SEC_BASE, by matching prompt
signs against every rotation of the code. The replica already carries the
secondary chip of the channel's own index, so a prompt sign holds the data
sign, the chip at the true index and the chip at the channel's index.

Only qualifying dumps with a periods count of 1 take part. Each contributes
the sign ``g = 1`` for Is < 0 (else 0) at the local index t of the period it
closes, as for bit sync. Signs are collected into a window of 32 consecutive
periods. A sign whose index is not the successor modulo S0 of the previous
sign's starts a new window with itself, and a qualifying dump with another
periods count empties the window.

When the window holds 32 signs ``g[0]`` (oldest) to ``g[31]`` at local
indices ``t[j] = (t[0] + j) mod S0``, the unit tests every rotation r from 0
to S0 - 1 at one rotation per clock. Under rotation r the sign g[j] belongs
to the code chip ``u[j] = (t[j] + r) mod S0``. Let ``x[j] = g[j] xor
c[t[j]] xor c[u[j]]``, which for rotation 0 is g[j] itself. Rotation r
matches when, for every j from 1 to 31, either ``u[j] = 0`` or
``x[j] = x[j-1]``. The data polarity is therefore free in
every period of the secondary code, and a window of 32 signs spans several
periods of a short code.

Secondary sync is declared at the dump that fills the window when exactly
one rotation matches, with ``sync_delta = r``. Otherwise the window restarts
empty and the next 32 signs are tested. With S0 = 1 the only rotation always
matches.

The dump that fills the window is held, as given under lock unit operation,
until the search ends. Its lock state and outputs are those it would have
with the search done in the dump. The search reads the code through the code
memory slot of the acquisition path, one 64-bit word per round of six
clocks, while the unit handles other requests. Searches run one at a time in
the order of their windows. A dump that declares a loss of lock empties its
window instead of starting a search.

Symbols
-------

The symbol buffer sums soft symbols over SYM_PERIODS primary periods. Its
source is the prompt (P.I, P.Q) of each pilot dump in single mode, and the
auxiliary sums (AUX.I, AUX.Q) of each data dump in pair mode. Sums wrap
around in 32 bits. The buffer is either waiting, skipping or running.

Alignment. After START the buffer waits. In pair mode, and in single mode
with SYNC_MODE = 0, it starts running at the first dump of its source, and
that dump is not summed. In single mode with bit sync or secondary sync it
starts at the dump that declares sync. That dump opens a period whose true
secondary index is ``u = (s + sync_delta) mod S0``. If u is zero the buffer
runs from that dump. Otherwise it skips ``S0 - u`` periods. Each later
non-partial dump of the source subtracts its periods count, and the buffer
starts running at the dump that brings the count to zero or below. In pair
mode with SYNC_MODE other than 0 the buffer starts running at the first
data dump after bit_sync or sec_sync is set. The edges of a pair's symbols
are those of its data integration.

Running. A buffer starts running with zero sums and zero periods, and its
symbol starts at the sample index of the dump that started it. Each
non-partial dump of the source adds its sums and its periods count. When the
periods reach SYM_PERIODS or more, a symbol record is written, the symbol
count increments, the sums and periods return to zero and the next symbol
starts at that dump's sample index.

Symbol records go to the symbol ring with the layout in the table below.

.. list-table:: Symbol record (type 0x03)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 24, 25, 26
     - pair mode, bit_sync, sec_sync
   * - 0
     - 63:32
     - symbol count, zero for the first symbol after START
   * - 1
     - 47:0
     - stream sample index of the first sample of the symbol
   * - 2
     - 31:0, 63:32
     - soft I sum, soft Q sum
   * - 3
     - 9:0
     - primary periods in the symbol

The host programs SYM_PERIODS as a multiple of the integration of the
source (M in single mode, D in pair mode). In single mode with sync, it
also divides S0, so that the symbols stay aligned to secondary index 0.

Throughput
----------

The unit handles one request at a time. The time each takes is given in the
table below. Outputs that are not accepted add their waiting time.

.. list-table:: Processing time
   :header-rows: 1
   :widths: 50 50

   * - Request
     - Clocks
   * - Control broadcast, taken into the store or applied
     - 1
   * - Waiting broadcast that is due
     - 1
   * - Event of a blocked channel, moved to the deferred queue
     - 1
   * - Tick latch, event of another session
     - 3
   * - Tick latch with its indices corrected
     - 14
   * - Data dump, partial pilot dump
     - 5
   * - Qualifying pilot dump
     - 16
   * - Pilot dump that closes a C/N0 window
     - 13 more
   * - Pilot dump that fills a sign window
     - 14, and 6 when it leaves after its search
   * - Secondary-code search, in the background
     - S0 + 40 for S0 of 64 or more, at most about 200 below

A search runs at most once per 32 signs of a channel, so a channel searches
at most once per 32 of its dumps. Events of other channels are handled while
a search runs, and events of the searching channel are deferred. Searches of several channels run one after another, so a
channel whose window fills while others wait is held until theirs have run.

.. ============================================================================
.. interface_acq.rst : acquisition input, FFT engine and detector
.. ============================================================================

An acquisition job searches up to 32 codes over up to 64 Doppler bins on one
stream. The acquisition input reads the job's samples from the ring, mixes
them by a center frequency and resamples them to N points per coherent block,
which it keeps in a 65,536-point snapshot memory. Blocks that do not fit the
snapshot are streamed through it. The FFT engine correlates
each block with each code by forward transform, multiplication with the
conjugate code spectrum and inverse transform, forming Doppler bins by
rotating the signal spectrum. The detector accumulates the cell powers of K
blocks, finds the peak of every bin and the best bin of every code, and
verifies each candidate on fresh blocks over three bins around it. One search
record per code and one verification record per candidate go to the
acquisition ring.

Job settings
------------

A job is described by the registers of the acquisition window, listed in the
table below. Offsets are relative to 0x01000. The job registers and the code
table are read-write, reset to zero, and ignore writes while ACQ_STATUS.BUSY
is set.

.. list-table:: Acquisition registers
   :header-rows: 1
   :widths: 14 18 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ACQ_CTRL
     - RW
     - [1:0] STREAM, [2] START_AT, [3] HALF, [5:4] SIZE (N = 1,024 << SIZE),
       [6] VERIFY, [11:8] SHIFT
   * - 0x004
     - ACQ_K
     - RW
     - [7:0] K, [15:8] VK, [23:16] EXCL
   * - 0x008
     - ACQ_CODES
     - RW
     - [5:0] number of codes, 1 to 32
   * - 0x00C
     - ACQ_BINS
     - RW
     - [6:0] number of bins B, 1 to 64, [23:16] BIN0, signed half-bin index
       of bin 0
   * - 0x010, 0x014
     - ACQ_START_LO, _HI
     - RW
     - Stream sample index of the start, 48 bits (_HI bits 15:0)
   * - 0x018
     - ACQ_CENTER
     - RW
     - Center frequency, signed cycles per stream sample times 2^32
   * - 0x01C
     - ACQ_RATIO
     - RW
     - Resampling ratio, points per stream sample times 2^32
   * - 0x020
     - ACQ_THRESH
     - RW
     - [15:0] search threshold, [31:16] verification threshold, both
       unsigned Q8.8
   * - 0x024
     - ACQ_CMD
     - WO
     - [0] GO, [1] ABORT, [2] FLUSH (code-spectrum cache)
   * - 0x028
     - ACQ_STATUS
     - mixed
     - [0] BUSY (RO), [1] DONE, [2] REFUSED, [3] OVERRUN, [4] ABORTED,
       [5] STOPPED (bits 5:1 W1C), [15:8] REASON (RO), [23:16] JOB (RO)
   * - 0x02C
     - ACQ_CYCLES
     - RO
     - Core clocks from buffer full to the end of the last job
   * - 0x100 + 0x10 c
     - CODE_CFG
     - RW
     - [13:0] code length L, [14] SRC (0 LFSR, 1 memory), [15] BOC_EN,
       [16] BOC_COS, [21:17] BOC_RATIO, [31:24] TAG
   * - 0x104 + 0x10 c
     - CODE_LFSR
     - RW
     - [3:0] A_LEN, [7:4] B_LEN, [21:8] A_TAPS
   * - 0x108 + 0x10 c
     - CODE_TAPS
     - RW
     - [13:0] B_TAPS, [29:16] MEM_BASE
   * - 0x10C + 0x10 c
     - CODE_INIT
     - RW
     - [13:0] A_INIT, [29:16] B_INIT

Other offsets of the window answer DECERR. The code c of a job is code table
entry c, for c below the number of codes. Its primary code, subcarrier and
chip values follow the section on code generation, with no secondary code.
TAG names the code for the code-spectrum cache, and the host must give one
tag to exactly one set of code settings until it flushes the cache.

Bin j of a job has the half-bin index ``h = BIN0 + j``. Its Doppler hypothesis
is the center frequency plus h half-bins, where one bin is the inverse of the
coherent block duration, so with 1 ms blocks a half-bin is 500 Hz.

GO starts a job when the checks of the table below pass. Otherwise the job is
refused with ACQ_STATUS.REFUSED, the reason in REASON and IRQ_ACQ, and nothing
else happens. A GO while BUSY is refused with reason 10 and does not disturb
the running job. Otherwise, when several checks fail, REASON is the lowest
of their numbers. Each accepted GO increments JOB, which every record of the
job carries.

.. list-table:: Job checks
   :header-rows: 1
   :widths: 10 90

   * - Reason
     - Refused when
   * - 1
     - The number of codes is 0 or above 32.
   * - 2
     - The number of bins is 0 or above 64, or a half-bin index of the job
       lies outside -127 to 126 (``BIN0 < -127`` or ``BIN0 + B - 1 > 126``).
   * - 3
     - N is above FFT_MAX.
   * - 4
     - K is 0, or VERIFY is set and VK is 0.
   * - 5
     - ACQ_RATIO is below 256.
   * - 6
     - STREAM is at or above STREAMS, or the stream is not running.
   * - 7
     - START_AT is set and the start block ``floor(start / 1024)`` is more
       than 158 blocks behind the stream's write block W.
   * - 8
     - VERIFY is set, ``VK * N`` is above 65,536 points and a streamed
       dwell would not keep up with its capture:
       ``5 * (1 + HALF) * ACQ_RATIO > 2^35`` (see streamed verification).
   * - 9
     - A code of the job has L = 0, or BOC_EN with BOC_RATIO = 0.
   * - 10
     - A job is running.

Input chain
-----------

Start. With START_AT = 0 the job starts at stream sample ``1024 * W``, the
first sample of the block being written when GO is taken. With START_AT = 1 it
starts at ACQ_START, which may lie in the future. The start sample is s0.

Mixer. Stream sample s0 + m, with the components of the ring sample (x_I,
x_Q), enters as its levels ``u_I = 2*x_I + 1`` and ``u_Q = 2*x_Q + 1`` in
half LSBs and is mixed to ``y_I = u_I*C[k] + u_Q*S[k]`` and
``y_Q = u_Q*C[k] - u_I*S[k]`` with ``k = theta_m[31:29]`` and the phase
table of the stream datapath, where ``theta_m = m * ACQ_CENTER`` modulo 2^32.

Resampler. A 32-bit accumulator rho and two sums start at zero. For every
mixed sample the sums add (y_I, y_Q), and then ``rho + ACQ_RATIO`` is formed.
When it reaches 2^32 the sums are output as one point and cleared. rho takes
the sum modulo 2^32 in either case. Each point is requantized component by
component to ``clamp((v + 2^sh) >>> (sh + 1), -127, 127)`` with sh = SHIFT,
and stored as 8-bit I and Q. The extra bit of shift undoes the half-LSB unit
of the levels, so a point is the sum of its mixed samples in LSBs, divided by
2^sh and rounded half up.

Blocks. Points p to p + N - 1 with p a multiple of N form one coherent block.
When ``K * N`` fits in 65,536 points, the job captures K search blocks,
points 0 to KN - 1, into snapshot slots 0 to K - 1, and every code and bin
uses them. The search starts when the last of them is captured (buffer full).
Larger searches are streamed as described below. With VERIFY set the job also
captures VK verification blocks. If ``(K + VK) * N`` fits in 65,536 points
they are the blocks that follow the search blocks in the same point sequence,
captured into slots K to K + VK - 1 while the search runs. Otherwise, when
``VK * N`` fits, they are captured after the search passes have been issued
into slots 0 to VK - 1, starting afresh at the first sample of the stream's
write block at that moment, with the mixer phase, rho and the sums restarted
at zero. Every dwell uses them.

Ring use. The input reads whole ring blocks and discards samples before s0.
Its oldest block still needed holds the stream's release point, exactly as an
active channel does, until capture ends. Every block read is checked against
the overrun rule of the ring, at the request and at every word, with the
same bounds as a lane. A failing check ends the job with OVERRUN (see errors).

Streamed search. A search with ``K * N`` above 65,536 points gives its
blocks to groups of bins, captured while the engine uses them. The
detector's accumulator holds four banks of FFT_MAX cells, and a bin takes N
cells of one bank, so a bank holds FFT_MAX / N bins. A group is as many bins
of one code as three banks hold, beside the bank whose bins the peak scan
still reads, at most

``G_N = 3 * FFT_MAX / N``

.. list-table:: Largest group G_N
   :header-rows: 1

   * - FFT_MAX
     - N = 1,024
     - 2,048
     - 4,096
     - 8,192
   * - 8,192
     - 24
     - 12
     - 6
     - 3
   * - 4,096
     - 12
     - 6
     - 3
     -
   * - 2,048
     - 6
     - 3
     -
     -
   * - 1,024
     - 3
     -
     -
     -

Passes of a group. A group of n bins gives every block ``P(n)`` forward
passes of the signal, one per premix, with ``P(1) = 1`` and ``P(n) = 2`` for
n of 2 or more, and n inverse passes, one per bin at its rotation; in
half-block mode each of them is two passes (halves 0 and 1 forward, sum and
difference inverse). A pass moves four points per clock, so the passes of
one block take ``T(n) * N / 4`` core clocks with

``T(n) = (1 + HALF) * (P(n) + n)``

Keeping up. A block of N points spans about ``N * 2^32 / ACQ_RATIO``
stream samples, and a stream brings at most one sample every four core
clocks (81.84 Msps at 327.36 MHz), so a block lasts at least about
``2^34 * N / ACQ_RATIO`` core clocks. The engine keeps up with the capture
when the passes of a block take at most half of that, which leaves the other
half for pipeline gaps, the peak scan between groups and short stalls:

``T(n) * ACQ_RATIO <= 2^35``

The group size of a streamed search is the largest n from 1 to ``min(G_N,
B)`` that keeps up, and is called G. A block too short for ``G_N`` bins thus
reduces G for the job instead of falling behind. Since ACQ_RATIO is below
2^32 and ``T(1) <= 6``, n = 1 always keeps up, and a streamed search is never
refused for its speed. For example at FFT_MAX 8,192 and N = 4,096 without
half-block mode, G is 6 at every ACQ_RATIO. In half-block mode it is 6 for
ACQ_RATIO up to 2^31 (two stream samples per point or more), and falls from
5 to 2 as ACQ_RATIO rises towards 2^32 (5 up to 2^35 / 14, 4 up to
2^35 / 12, 3 up to 2^35 / 10, 2 above).

Groups. Code c has ``Q = ceil(B / G)`` groups. Group q of code c holds bins
qG to ``min(qG + G, B) - 1`` (the last group may hold fewer than G), and
group ``g = c * Q + q`` uses blocks gK to gK + K - 1 of one point sequence
from s0, in search order. All bins of a group accumulate the same K blocks.
The job captures its ``codes * Q * K`` blocks in one run, without restarting
the mixer or the resampler.

Order of passes. For every block i of a group of bins j0 to j1, in block
order, the engine issues the forward pass of premix ``p0 = h(j0) mod 2``, then,
when the group has two bins or more, that of premix 1 - p0 (in half-block
mode each premix is its half 0 pass and then its half 1 pass), and then the
inverse passes of bins j0 to j1 in bin order, each with the spectrum of its
own premix (in half-block mode the sum pass and then the difference pass of
each bin). The detector accumulates each bin of the group from its K blocks
in block order. After the group's last block it ends the group's bins in bin
order, so bin results and the code's search record come in the same order
as in a buffered search.

Snapshot. Block i is stored in snapshot slot ``i mod (65536 / N)``, and its
forward passes are issued as soon as the block is complete. A slot is written
again only after the last forward pass of its block has read it, which is the
pass of premix 1 - p0 when the group has two bins or more, and in half-block
mode the pass of its second half. A streamed search lasts
``codes * Q * K`` block durations: the engine waits only for the capture,
apart from the last block's passes.

Streamed verification. With VERIFY and ``VK * N`` above 65,536 points, every
dwell captures its own VK blocks. A dwell's capture starts once the search
passes have been issued, its candidate has been taken and every block of the
dwell before it has been read. It starts afresh at the first sample of the
stream's write block, as a fresh verification does, and the three bins h* - 1,
h* and h* + 1 of the dwell form one group that accumulates blocks 0 to VK - 1
of that point sequence. Every block gets the forward pass of the premix of
h* - 1 and then that of the other premix (each as two half passes in
half-block mode), then the inverse passes of h* - 1, h* and h* + 1 in that
order. A streamed dwell thus lasts VK block durations. Its group of three
fits beside the scanned bank at every N (``G_N >= 3``), and it keeps up when
``T(3) * ACQ_RATIO = 5 * (1 + HALF) * ACQ_RATIO <= 2^35``; a job whose dwell
would not is refused with reason 8. Without half-block mode every ACQ_RATIO
keeps up. Nothing is captured between dwells.

Streamed ring use. The input asks for a ring block only while the snapshot
holds at most 61,440 points that are stored and not yet read, which leaves
room for the blocks already asked for. It keeps the release point at the
oldest ring block it still has to read, so the release point advances as
the engine frees the snapshot. The lag check goes on while the reader waits.
A reader that the ring overtakes, because the engine or the record ring
holds it back, ends the job with OVERRUN as a buffered capture does.

Forward input. A forward pass takes N complex 16-bit points u[n]. For a
signal block with points x[n] and no premix, ``u[n] = 128 * x[n]``. With the
half-bin premix the components are

``u_re = (x_I*c + x_Q*s + 64) >>> 7`` and ``u_im = (x_Q*c - x_I*s + 64) >>> 7``

with ``c = TC[n * 2^(13 - nu)]`` and ``s = TS[n * 2^(13 - nu)]``, where
``N = 2^nu`` and TC, TS are the twiddle tables below. In half-block mode half 0
keeps points 0 to N/2 - 1 and sets the others to zero, and half 1 keeps points
N/2 to N - 1. The premix is applied before the zeroing. A code replica has
``u[n] = (16384 * chip * sub, 0)``, where chip is +1 or -1 for code chip
``j = floor(n * L / N)``, and sub is the subcarrier for the chip fraction
``u = ((n * L) mod N) * 2^(32 - nu)`` (+1 for BPSK).

FFT arithmetic
--------------

Both pipelines use the same fixed-point algorithm, radix-2^2 decimation in
frequency on complex values with 16-bit components in the range -32,767 to
32,767. A pass runs in one of two scalings. In full scaling, used for code
spectra, every butterfly output is halved with rounding, ``g(v) = h(v) = (v +
1) >>> 1``, so the pass scales its result by 1/N and no butterfly can leave
the range. In half scaling, used for signal spectra and for every inverse
pass, the first butterfly of each stage pair and the radix-2 step halve with
h, while the second butterfly of each pair saturates instead,
``g(v) = clamp(v, -32767, 32767)``. A half-scaled pass keeps the rms level of a
noise-like input, so its rounding stays far below the signal. Its second
butterflies can saturate only when the input rms exceeds about 7,000 (points
of about 55 LSB rms), which the host avoids with the requantizer shift. In an
inverse pass a correlation peak saturates only above about 29 dB of
post-correlation SNR, far above a GNSS signal in noise.

Twiddles come from two tables of 16,384 entries. A quarter-wave table holds
``Q[k] = round(16384 * cos(2*pi*k / 16384))`` for k = 0 to 4,096, and

* ``TC[k] = Q[k]`` for k up to 4,096, ``-Q[8192 - k]`` up to 8,192,
  ``-Q[k - 8192]`` up to 12,288 and ``Q[16384 - k]`` above,
* ``TS[k] = TC[(k - 4096) mod 16384]``.

The twiddle of exponent e in an M-point sub-transform has index ``k = e *
16384 / M``. A forward twiddle multiply gives ``re = a*TC[k] + b*TS[k]`` and
``im = b*TC[k] - a*TS[k]`` for the value a + jb, an inverse one ``re =
a*TC[k] - b*TS[k]`` and ``im = b*TC[k] + a*TS[k]``. Both are rounded as
``(v + 8192) >>> 14`` and saturated to plus or minus 32,767. The rotation r is
-j in a forward pass (a + jb becomes b - ja) and +j in an inverse one.

A pass on x[0..N-1] runs the steps below on sub-arrays of length M, starting
with the whole array.

#. Odd nu only, once on the whole array: for n = 0 to N/2 - 1, with
   a = x[n] and b = x[n + N/2], set x[n] = h(a + b) and x[n + N/2] = the
   twiddle multiply of h(a - b) with exponent n in an N-point transform.
   The two halves then continue as sub-arrays of length N/2.
#. First butterfly: for n = 0 to M/2 - 1, with a = x[n] and b = x[n + M/2],
   set x[n] = h(a + b) and x[n + M/2] = h(a - b).
#. Second butterfly, in each half q = 0 and 1: for n = 0 to M/4 - 1, with
   a = x[qM/2 + n] and b = x[qM/2 + M/4 + n], where b is first rotated by r
   in half 1, set x[qM/2 + n] = g(a + b) and x[qM/2 + M/4 + n] = g(a - b).
#. Twiddles, only if M > 4: in quarter t = 0 to 3 (positions tM/4 to
   tM/4 + M/4 - 1) the element at offset n is twiddle-multiplied with
   exponent ``n * ((t >> 1) + 2*(t & 1))`` in an M-point transform.
#. Each quarter continues as a sub-array of length M/4 from step 2, until
   M = 1.

The value at position p after the pass is the result for index
``bit_reverse(p)`` over nu bits: frequency bin k in a forward pass, cell tau in
an inverse pass.

Block floating point
--------------------

A stored pass is normalized by its own maximum. For a signal spectrum S (one
block, one premix, and in half-block mode one half) the maximum m is the
largest absolute value of any component, and sigma is the largest shift from
0 to 15 with ``m * 2^sigma <= 32767`` (15 when m = 0). The spectrum is used as
``S' = S * 2^sigma``. In half-block mode the two halves of one block and
premix share ``sigma = min(sigma_0, sigma_1)``.

A code spectrum X is stored as ``C = clamp((X + 2) >>> 2, -2047, 2047)`` per
component. Its maximum m over the stored components gives the shift sigma_C,
the largest from 0 to 11 with ``m * 2^sigma_C <= 2047`` (11 when m = 0), and
it is used as ``C' = C * 2^sigma_C``. A cached spectrum keeps its sigma_C.

Correlation
-----------

The inverse input for half-bin index h, with ``d = floor(h / 2)`` and
premix ``p = h mod 2``, is

``Y[k] = (V[(k + d) mod N] * conj(C'[k]) + 2048) >>> 12``

per component of the complex product, where V is S' of premix p. In half-block
mode V is ``h(S'_0 + S'_1)`` in the first pass of the bin and ``h(S'_0 -
S'_1)`` in the second. Y always lies within plus or minus 32,767. The inverse
pass of Y gives Z, and its exponent is ``E = sigma + sigma_C``. Cell tau of Z is
the correlation for code chip 0 starting at point tau of the block, so a signal
at h half-bins above the center frequency peaks in bin h.

The FFT correlation matches the double-precision circular correlation
``sum_n u[n + tau] * conj(c[n])`` of the same points and replica, scaled by
its least-squares gain, with a signal-to-quantization-noise ratio of at least
30 dB at every size, for points of complex Gaussian noise of 24 LSB per
component with a code signal 10 dB below it.

Detector
--------

The power of a cell is ``P = Z_re^2 + Z_im^2``. In half-block mode the
power of a block is the larger of the two passes' powers of the cell.

Accumulation. A bin accumulates the powers of its K blocks (VK in a dwell)
into 32-bit cells A with an exponent E_A. The first block sets A = P and
E_A = E. A later block with exponent E sets, for every cell,

* ``A = sat32(A + (P >> 2(E - E_A)))`` if E >= E_A,
* ``A = sat32((A >> 2(E_A - E)) + P)`` and ``E_A = E`` otherwise,

where a shift of 32 or more gives zero and sat32 saturates at 2^32 - 1.

Bin result. After the last block the detector finds the peak, the largest A,
and its cell tau_p (the lowest cell among equal values), the sum of A over all
N cells, and the second peak, the largest A over the cells whose circular
distance ``min(|tau - tau_p|, N - |tau - tau_p|)`` exceeds EXCL.

Threshold. A bin passes threshold T (Q8.8) when
``peak * 2^(nu + 8) > sum * T``, which is peak above T times the mean power.
Bins are compared by their peak-to-sum ratio, ``peak_a * sum_b > peak_b *
sum_a``, and of equal ratios the lower bin wins.

Search. The best bin of a code is the one with the highest ratio. The code's
search record reports it and whether it passes ACQ_THRESH[15:0]. A passing
code becomes a candidate with the half-bin index h* of its best bin.

Verification. With VERIFY set every candidate gets a dwell over the bins
h* - 1, h* and h* + 1, each accumulating the VK verification blocks. The best
of the three by ratio is verified when it passes ACQ_THRESH[31:16]. The three
peaks are brought to the smallest of their exponents, ``P_i' = peak_i >>
2(E_i - E_min)``, and with ``num = P+' - P-'`` and ``den = 2 P0' - P-' - P+'``
the offset is ``delta = trunc(128 * num / den)`` clamped to plus or minus 128,
or plus or minus 128 by the sign of num (0 for num = 0) when den is not
positive. The Doppler estimate is ``256 * h* + delta`` half-bins in Q8.8.

Handover. The host starts a channel at the Doppler estimate. Parabolic
interpolation of the three powers keeps the error of the estimate well inside
the plus or minus 250 Hz pull-in range of the two-quadrant FLL at 1 ms, so a
handover from the edge of a half-bin step does not settle 500 Hz from the
carrier.

Sequencing
----------

A buffered search runs code by code, bin by bin and then block by block,
so the passes of one bin are consecutive. A streamed search runs code by
code, group by group, block by block and then bin by bin, so the passes of
one block are consecutive (see streamed search). In a streamed search or
verification a forward pass waits for its block to be captured, and
streamed dwells run after the search. A dwell runs its three bins in the
order h* - 1, h*, h* + 1 as one unit, once its code's search is decided and
its verification blocks are captured, between two bins of the remaining
search or after it. A buffered dwell runs bin by bin and then block by
block, and a streamed dwell block by block and then bin by bin. Dwells run in candidate order. The code-spectrum cache holds four
spectra tagged by (TAG, N), replaced least recently used. A code whose tag
hits skips its forward pass. FLUSH and a core reset empty the cache.

Records
-------

Search records are written in code order and verification records in
candidate order. The order between the two kinds is free, except that a
code's verification record follows its search record. Both go to the
acquisition ring, which stalls the search while it is full.

.. list-table:: Search record (type 0x04)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:8, 23:16
     - code index, TAG
   * - 0
     - 24, 25
     - passed, half-block mode
   * - 0
     - 39:32, 47:40, 63:56
     - best bin j, K, job number
   * - 1
     - 47:0, 49:48
     - stream sample index s0 of search block 0, stream (streamed: the first stream
       sample summed into point ``c * Q * K * N``, which starts the code's first group)
   * - 2
     - 31:0, 44:32, 63:48
     - peak, peak cell tau_p, half-bin index h of the best bin (signed)
   * - 3
     - 31:0
     - second peak
   * - 4
     - 44:0, 53:48
     - sum, exponent E_A
   * - 5
     - 2:0
     - log2(N) - 10

.. list-table:: Verification record (type 0x05)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:8, 23:16
     - code index, TAG
   * - 0
     - 24, 25
     - verified, half-block mode
   * - 0
     - 33:32, 47:40, 63:56
     - best of three (0, 1, 2 for h* - 1, h*, h* + 1), VK, job number
   * - 1
     - 47:0, 49:48
     - stream sample index of verification block 0, stream (streamed: the
       start of the dwell's capture)
   * - 2
     - 31:0, 44:32, 63:48
     - peak, peak cell tau_p of the best bin, candidate h* (signed)
   * - 3
     - 15:0, 63:32
     - Doppler estimate (signed Q8.8 half-bins), second peak of the best bin
   * - 4
     - 44:0, 53:48
     - sum and exponent E_A of the best bin
   * - 5
     - 31:0, 63:32
     - P-', P0'
   * - 6
     - 31:0, 37:32
     - P+', E_min

Error records of the acquisition (type 0x06, error code 4 overrun and 5
stream stopped) go to the acquisition ring with the job number in word 0 bits
63:56, the failing block in word 1 and W in word 2. For code 5 the failing
block is the oldest ring block that the job still needed.

Errors, aborts and resets
-------------------------

A job ends when its last record has been accepted by the record writer, and
then sets DONE. It also ends early in the cases below, each of which sets its
status bit. Every end raises IRQ_ACQ and clears BUSY. ACQ_CYCLES counts core
clocks from buffer full to the end, and reads zero for a job that ended before
buffer full. A streamed search is full when its first block is captured.
Buffer full comes at most 1,024 core clocks, one per sample of a ring block,
after the core takes the instant that completes the ring block holding the
last sample of the blocks it waits for. The end comes before the write
response of the job's last record, so ACQ_CYCLES can be checked at the ports.

.. list-table:: Early ends
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Input overrun
     - OVERRUN and an error record with code 4. No later record of the job.
   * - Stream disabled while the job still reads the ring
     - STOPPED and an error record with code 5. No later record of the job.
   * - ABORT while BUSY
     - ABORTED. No later record. A record already accepted by the record
       writer is written whole, and a record still offered to it is
       cancelled. An ABORT after the job's last record has been accepted,
       while BUSY is still set, ends the job as ABORTED with every record
       written.
   * - Sample-domain reset
     - No effect on the job. The samples lost to the reset are missing from
       the stream, as for a channel.
   * - Core reset
     - Every acquisition register, the job and the cache return to reset.

Records leave the acquisition unit through one output register, which the
record writer reads over the port below. An offer is never withdrawn, so
valid and the record stay unchanged until the record writer takes them.

.. list-table:: Acquisition record port
   :header-rows: 1
   :widths: 22 8 70

   * - Signal
     - Dir
     - Function
   * - o_rec_valid
     - out
     - A record is offered
   * - i_rec_ready
     - in
     - The record writer takes the offered record in this clock
   * - o_rec
     - out
     - The eight words of the record
   * - o_rec_cancel
     - out
     - The offered record is cancelled and must not be written

A record that is still offered when ABORT ends the job, for example one that
waits for room in a full acquisition ring, stays offered with o_rec_cancel
asserted. A record taken in the clock of the ABORT counts as accepted and is
written. The normal end and the error ends wait until the output register is
empty, so only ABORT can cancel a record. The record writer takes a cancelled
record without waiting for room in the ring and drops it (section Record
writer). The record is not counted anywhere, so PI, R_DROPS and
IRQ_RING_DROP do not show it.

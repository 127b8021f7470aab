Valetudinary-RX specification
=============================

Valetudinary-RX receives up to eight narrowband channels that arrive interleaved
on one AXI4-Stream input. Every packet starts with a chirp spread spectrum (CSS)
preamble and header and continues with an OFDM payload on the same channel. The
block finds each packet, solves its frequency and timing offset from the chirps,
decodes the header, demodulates the OFDM symbols and sends max-log LLRs out on
one AXI4-Stream output. Everything runs on one 600 MHz clock. One FFT engine
and one earliest-deadline-first scheduler serve all channels, the block holds
exactly four general multipliers, and its RAMs hold 1,235,776 bits. The asap7
build keeps 1,232,896 of them in SRAM macros, within the budget of 1.25 Mbit,
and the other 2,880 in flip-flops (``make synth``).

This document defines the waveform, the receive algorithm with its numeric
formats, the scheduling rules and the error behaviour. What is seen at the
ports and registers is in the interface document, and the unit boundaries are
in the unit document. Where this document and the code disagree, this document
decides which is fixed.

Notation
--------

``N = 2^SF`` is the number of chips (and samples) of one CSS symbol, SF is 7 to
12. The sample rate of a channel equals its bandwidth B (125, 250 or 500 kHz).
M is the OFDM subcarrier count, 64, 128 or 256. Phases are given in turns, and
a 32-bit phase word counts 2^-32 turn. ``x mod N`` is always taken into
``[0, N)``, and "signed modulo N" means the representative in ``[-N/2, N/2)``.

Waveform
--------

A packet is the following sequence of samples, all at one sample per chip.

.. list-table::
   :header-rows: 1

   * - Part
     - Samples
     - Content
   * - Preamble
     - 8N
     - eight up-chirps
   * - Sync word
     - 2N
     - two up-chirps at cyclic shifts s1 and s2
   * - Down-chirps
     - 2N
     - two down-chirps
   * - Header
     - 8N
     - eight CSS symbols, value v at cyclic shift 4v
   * - Training
     - 2 x 9M/8
     - two identical OFDM training symbols
   * - Payload
     - n x 9M/8
     - n OFDM data symbols, n from 1 to 1,024

Chirps
~~~~~~

The base up-chirp is ``c(n) = exp(j 2 pi (n^2/(2N) - n/2))`` for ``n = 0 .. N-1``.
Because N is even, c is periodic in N. The up-chirp at cyclic shift k is
``c(n) exp(j 2 pi k n / N)``, and the down-chirp is ``conj(c(n))``. The
transmitter sends chirps with unit amplitude.

A receiver window that starts tau samples before a chirp boundary sees the
shifted chirp, so dechirping with ``conj(c)`` puts the peak of an up-chirp at bin
``f + t`` and dechirping a down-chirp with ``c`` puts it at bin ``f - t``, modulo N,
where f is the carrier offset in bins (``B/N`` Hz) and ``t = -tau`` is the timing
offset in samples. A positive t means that the symbol boundary lies t samples
before the window start.

Header
~~~~~~

Each header symbol carries ``SF - 2`` bits. The 8 (SF - 2)-bit header word H is
sent least significant bit first: symbol h carries the word
``w_h = H[(SF-2) h + SF - 3 : (SF-2) h]``. The transmitter sends the symbol value
``v_h = G^-1(w_h)``, the inverse Gray code (bit i of v is the XOR of bits i and
above of w), at cyclic shift ``4 v_h``. The receiver decides v from the power
of the bins around each multiple of four (Receive algorithm, Header) and takes
``w = v ^ (v >> 1)``. A one-step error in v therefore flips exactly one bit.

.. list-table::
   :header-rows: 1

   * - Bits of H
     - Field
     - Values
   * - 1:0
     - MOD
     - 0 BPSK, 1 QPSK, 2 16-QAM; 3 is invalid
   * - 3:2
     - M_CODE
     - 0 for M = 64, 1 for 128, 2 for 256; 3 is invalid
   * - 13:4
     - NSYM_M1
     - payload symbol count minus one
   * - 17:14
     - reserved
     - zero
   * - 25:18
     - CRC
     - ``H[18+i] = crc[7-i]``
   * - 8(SF-2)-1:26
     - padding
     - zero

The CRC-8 has the polynomial ``x^8 + x^2 + x + 1`` (0x07) and starts at 0xFF. It
runs over bits 0 to 17 of H in that order: for each bit b,
``fb = crc[7] ^ b``, ``crc = (crc << 1) & 0xFF``, and if fb is set
``crc ^= 0x07``. Run over bits 0 to 25 the same register ends at zero, which is
how the receiver checks it. A header passes when the CRC checks, MOD and M_CODE
are valid, and the reserved and padding bits are zero.

OFDM symbols
~~~~~~~~~~~~

Subcarrier k runs from ``-M/2`` to ``M/2 - 1`` and sits in FFT bin ``k mod M``.
The used subcarriers are ``1 <= |k| <= 3M/8``. Pilots are the used subcarriers
with ``|k| mod 8 = 4``, and the others are data. DC and the guard band
``|k| > 3M/8`` are null.

.. list-table::
   :header-rows: 1

   * - M
     - Used
     - Pilots
     - Data
     - Prefix
   * - 64
     - 48
     - 6
     - 42
     - 8
   * - 128
     - 96
     - 12
     - 84
     - 16
   * - 256
     - 192
     - 24
     - 168
     - 32

A symbol is ``s(n) = (1/sqrt(U)) sum X_k exp(j 2 pi k n / M)`` over the U used
subcarriers, for ``n = -M/8 .. M-1``, so the first M/8 samples are the cyclic
prefix and the mean power is one, like the chirps.

Training symbols carry ``X_k = 1 - 2 o`` on every used subcarrier, in increasing
k, where o is the output of a 9-bit LFSR with polynomial ``x^9 + x^5 + 1``. The
state starts at 0x1FF for each training symbol, the output bit is ``s[8]``, and
each step shifts ``s = {s[7:0], s[8] ^ s[4]}``. Both training symbols are
identical.

Payload symbols carry pilots ``X_k = +1`` and data subcarriers in increasing k.
Each data subcarrier takes ``b`` bits (1, 2 or 4 for BPSK, QPSK, 16-QAM) from the
payload bit stream, first bit b0. The mapping is Gray, with per-axis levels
``A(u0, u1) = (1 - 2 u0)(1 + 2 u1)``:

.. list-table::
   :header-rows: 1

   * - Modulation
     - X
   * - BPSK
     - ``1 - 2 b0``
   * - QPSK
     - ``((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2)``
   * - 16-QAM
     - ``(A(b0, b1) + j A(b2, b3)) / sqrt(10)``

Channel impairments
~~~~~~~~~~~~~~~~~~~

The receiver tolerates a carrier offset of up to ``B/4`` (N/4 CSS bins) either
way and a sample clock offset of up to 20 ppm. The frequency offset is expressed
in CSS bins throughout.

Sample ingest
-------------

Input samples are 24-bit signed I and Q. Each enabled channel has a 32-bit
phase accumulator p and a 32-bit signed frequency word nu from its NCO_FREQ
register. A sample is first derotated by ``exp(-j 2 pi p 2^-32)`` and p then
advances by nu. The accumulator is cleared when the channel becomes active.

The NCO phasor uses ``i = p[31:22]``, one of 1,024 phases, and a table of 257
values ``Q[m] = round(32767 sin(2 pi m / 1024))`` for m = 0 .. 256, giving
``cos = Q(256 - i)`` and ``sin = Q(i)`` with the usual quadrant folding (cos and
sin are exactly ``round(32767 cos(2 pi i/1024))`` and
``round(32767 sin(2 pi i/1024))``). With x the input sample,

- ``r_I = (x_I cos + x_Q sin + 2^14) >>> 15``
- ``r_Q = (x_Q cos - x_I sin + 2^14) >>> 15``
- ``y = sat10((r g + 2^21) >>> 22)`` for each of I and Q, with g the 16-bit
  unsigned GAIN (256 is unity) and sat10 the clamp to ``[-512, 511]``.

A sample is counted as saturated when either component was clamped. The ring
word is ``{y_Q[9:0], y_I[9:0]}``. Full scale in (``2^23``) maps to full scale in
the ring (``2^9``) at unity gain. We recommend a gain that puts the chirps near
one quarter of full scale, so that OFDM peaks do not clip.

Sample indices and the ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every channel counts its accepted samples in a write count W, modulo
``INDEX_MOD = 3 x 2^30``. W is set to INDEX_START (0 in a product build, always below INDEX_MOD) when
the channel becomes active, so the first sample after an enable has that index,
and the channel's write slot is set to ``INDEX_START mod RING_LEN``. A sample
still in the ingest pipeline when its channel is deactivated is dropped, and it
never updates the phase accumulator or W of a later activation. A sample
accepted after the write that clears ENABLE is dropped and counted, although
the channel stays active until its last job has retired, so W stops at that
write. A sample accepted before the write is still written if the channel is
still active when the ingest decides its write. Sample i is stored in ring slot
``i mod RING_LEN`` of its channel, where

``RING_LEN = 1.5 x 2^R``, ``R = max(MAX_SF, 9)``

(6,144 samples in the default build, 768 at MAX_SF 8). The floor of 768 keeps
both training symbols at M = 256 in the ring. INDEX_MOD is a multiple of every
RING_LEN and of the 256-sample capture grid, so slots never jump when W wraps.
Every difference of indices is taken modulo INDEX_MOD and read as a signed
number, so that a window start ahead of W is not mistaken for an old one.

A window ``[S, S + L)`` is ready when ``W - S >= L``. Sample S is about to be
overwritten when ``W - S >= RING_LEN``, and a job whose operand load has not
ended at that point is aborted.

Timestamp capture
~~~~~~~~~~~~~~~~~

The 64-bit timestamp counter counts clock cycles. It is zero in the first cycle
after reset, counts every cycle and can be loaded by software. Whenever a sample of a channel
is accepted whose index is a multiple of 256, the ingest keeps the counter value
and that index as the channel's newest capture. The receiver copies the newest
capture into the packet when it processes the record of header symbol h_p, and
reports it with the signed offset
from the captured sample to the header start. The header start is the true
boundary of the first header symbol, ``H_0 + T_c - t'`` (Header below),
so OFFSET carries the fraction of t' in 2^-8 sample.

FFT engine
----------

The engine computes an in-place radix-2 decimation-in-time transform of
``L = 2^l`` points, l from 6 to 12, over 16-bit I and Q words in a one-port RAM
of 4,096 words. Its operand load reads ring samples x and multiplies each by a
generator phasor g. The first stage pairs ``x[n]`` with ``x[n + L/2]``, has unit
twiddles and is fused into the load, so the load reads two samples, forms eight
real products in eight cycles, and writes ``u = x[n] g[n] + x[n+L/2] g[n+L/2]``
and ``v = x[n] g[n] - x[n+L/2] g[n+L/2]`` to word addresses ``rev(n)`` and
``rev(n) + 1`` (rev is the l-bit bit reversal). The load stores
``(u + 2^10) >>> 11`` per component with g in Q1.15, which is 16 times the
product in ring units. Later stages do one butterfly every four cycles on the
one multiplier, and the output leaves in natural order.

Twiddles and generator phasors come from one quarter-wave table of 1,024
entries, ``T[i] = round(32767 sin(2 pi i / 4096))``, with ``sin(pi/2)`` taken as
32767. Twiddle ``exp(-j 2 pi k / L)`` is table phase ``k 4096 / L``.

Generator
~~~~~~~~~

The generator phase for sample n of the window is

``phi(n) = sigma (n^2 / (2L) - n/2) + nu n + phi0``

in turns, where sigma is -1 for an up-dechirp (multiply by ``conj(c)``), +1 for a
down-dechirp (multiply by c) and 0 for a plain rotation, nu is the job's 32-bit
signed frequency word and phi0 its start phase. The quadratic term is exact in
32-bit arithmetic, and the engine forms phi by second-order recurrences for n
and ``n + L/2`` (additions only). The table phase is
``(phi_word + 2^19) >> 20``, modulo 4,096.

Conditional block floating point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stage s (2 to l) scales its outputs by one half, rounding half up, exactly when
some component written by stage s-1 has a magnitude of 2^13 or more. The
decision is made after the last output of stage s-1 has been written, because
the pipeline is drained between stages. This keeps every stored magnitude below
``2^14 sqrt(2)``, so no stage can overflow. The exponent e is the number of
scaled stages, and the transform result is

``X[k] = mant[k] 2^(e-4) = sum_n x[n] g[n] exp(-j 2 pi n k / L)``

in ring units. Every consumer applies e. Powers compare mantissa and exponent
together (power exponent ``2e - 8``).

Error bound
~~~~~~~~~~~

Against NumPy's double-precision FFT of the same ring samples times the exact
generator phasors, the error of ``mant[k] 2^(e-4)``, in units of ``2^(e-4)`` (one
output LSB), must meet, for every transform:

- RMS over all bins at most ``sqrt(l) (1 + 2^((l - 1 - e)/2))``, and
- every bin at most four times that.

The first term covers rounding in scaled stages, and the second covers growth of
earlier rounding through unscaled stages, which is what a small input sees.
Gross faults such as a wrong twiddle, address or scale exceed this by orders of
magnitude.

Cycle count
~~~~~~~~~~~

From dispatch to the hand-over to the consumer, a transform takes at most
``4L + 2L (l - 1) + 24 l + 64`` cycles plus one cycle for every ring write that
meets a load read. The consumer's read-out follows and counts as FFT
occupancy.

Peak search
-----------

For CSS jobs the peak unit reads every bin in order, and forms
``P[k] = mant_I^2 + mant_Q^2``. It reports the peak bin (the lowest index on a
tie), ``P`` at the peak and its two neighbours ``k - 1`` and ``k + 1`` modulo L,
the total ``T = sum P``, the exponent e, and the PAR flag. The flag is set when
``16 L P_peak > THR T``, with THR the channel's PAR threshold (Q8.4) and T
rounded half up to its 17 most significant bits before the product.

Fractional estimate
~~~~~~~~~~~~~~~~~~~

The estimate is made on the leading bin q, which is the peak bin k unless the
window's path pair puts it elsewhere (Leading path, below). While the bins stream past, the
unit also keeps the complex mantissas of the
running peak and of its two neighbours, so the three values
``a = X[k-1]``, ``b = X[k]`` and ``c = X[k+1]`` (indices modulo L) are known when
the last bin has been read, without a second pass over the FFT RAM (only the
bins of the path tests are read again). The bin
after the running peak is taken when it arrives, and for a peak at bin L - 1
the right neighbour is bin 0, which the unit keeps from the start of the
read-out. Bin 0 as the peak takes bin L - 1 as its left neighbour.

For a complex tone at ``k + delta`` (``|delta| <= 1/2``) in a rectangular window
of L samples, the complex ratio

``r = Re{ (a - c) / (2b - a - c) } = Re{n conj(d)} / |d|^2``, with
``n = a - c`` and ``d = 2b - a - c``,

equals delta to within ``7.6e-5`` bin at L = 128 and less at larger L. The
residual comes from the ratio of the Dirichlet kernel to its first-order form.
Expanding ``sin(pi x / L)`` to third order in the kernel gives the correction
``delta = r tan(pi/L) / (pi/L) = r (1 + pi^2 / (3 L^2))``, which leaves at most
``2.6e-5`` bin. The unit applies the second form with the constant written as
``13/4``, ``delta = r + (13 r) 2^-(2 m + 2)`` with ``m = log2 L``, at 2^-16 bin
before rounding. The result is rounded half up to the record's resolution of
2^-10 bin and clamped to ``[-1/2, 1/2]``. FRAC in the record is this estimate,
limited by the power centroid below, plus the leading offset (Leading path).

Two cases are defined apart from the formula. When ``|d|^2`` is zero (a null
spectrum, or noise that cancels exactly) the estimate is 0. When the tone sits exactly
half-way between two bins, ``|b| = |c|`` and the lower index wins the peak, so
the estimate is ``+1/2`` from bin k. Neighbours of zero magnitude need no
special case because the ratio is formed from the complex values.

The products ``Re{n conj(d)}`` and ``|d|^2`` (four real products) and the final
product with the reciprocal use the unit's own multiplier. Both n and d are
first shifted right by the same amount, the smallest (0 to 3 bits) that brings
both parts of d within plus or minus 32,767, so that ``|d|^2`` fits the 31-bit
input of the shared reciprocal. The shift does not change the ratio. The
reciprocal sits in vrx_ofdm and is shared through a two-way round-robin
arbiter: when both units request in the same cycle, the one that was not
served last goes first. A peak request is at most one per CSS job and is
acknowledged within 18 cycles, and an OFDM request starts within 23 cycles
(the end of its own previous reciprocal and one peak reciprocal), so neither
side can starve the other. The record leaves when the fraction is ready, at most 120 cycles
after the last bin, not counting the wait for the reciprocal. The leading offset
needs the last of the 58 bins that the path tests read again, about 70 cycles
after the last bin, and the fraction with the reciprocal follows it.

Two paths less than two samples apart merge into one peak, and its shape is
not the same in an up and a down window, because the phase between the two
paths differs between them. The three-bin estimate follows the shape, so f,
which averages an up and a down peak, can come out a bin off (an echo of 0.75
at 0.7 samples in the opposite phase does this). The power centroid of the
peak depends less on that phase and lies near the energy-weighted mean
delay of the paths in both windows. We therefore keep the estimate of a window
without a path pair within 1/8 bin of the centroid of the seven windowed bins
around the peak,

``C = (sum_i i V[k+i]^2) / (sum_i V[k+i]^2)`` for i = -3 to 3,

where ``V[m] = |Y[m]|`` is the magnitude estimate of the windowed bins (Earliest
path), so the estimate becomes ``min(max(r, C - 1/8), C + 1/8)``. The limit
applies when the job's PAIR is 0 or 1 and l = 0 (Leading path), and not to
search windows and plain rotations. The squares and sums are exact, and C is
formed in 2^-10 bin, rounded toward minus infinity, by a shift-and-subtract
division; a zero denominator leaves the estimate as it is. For a single
noise-free path C lies within 0.04 bin of the tone, so the limit never moves
the estimate. With noise it moves it toward the noisier C in about two
aligned windows in five at the 90 % detection point of SF 7 (-5.5 dB), and the
received single-path packets there carry an RMS error of f of 0.082 bin
(``make lead-study``, 4,000 packets).

C still moves with the phase between two close paths and with where they fall
between bins, because the cross term of their overlapping lobes does not
cancel. For the echo of 0.75 at 0.7 samples, whose energy-weighted mean delay
is 0.25 samples, C lies from 0.11 bin on the far side of the stronger path to
0.30 bin towards the echo. Over echoes of 0.3 to 0.75 of the stronger path up
to three samples behind it, C lies up to 0.45 bin from the mean delay for
echoes within a sample, up to 0.13 bin from 1.5 to 2.5 samples, and up to 0.69
bin at three samples, where part of the echo's lobe falls outside the seven
bins (``make centroid-study``, 64 phases of the echo and 8 fractions of the
stronger path at L = 128). f and the timing of a packet without a pair follow
the mean delay only to within this spread of C and the 1/8 bin of the limit.

Leading path
~~~~~~~~~~~~

Two paths a few samples apart give two peaks as many bins apart. Which of them
is the strongest bin depends on the phase between the paths, on where each one
falls between two bins and on the phase steps inside the window, so it can
change from window to window of one packet. When an up window and a down
window measure different paths, f comes out off by half their distance, and
a window timed from the later path puts the earlier one outside its bins. So
each packet decides once which two paths it sees, and every later window
measures the same one, the earlier of the two, whichever of them is the
strongest there. We call it the reference path, and its bin the leading bin
``q = k + l u``. A path i samples earlier than another sits i bins above it in
an up-dechirped window and i bins below it in a down-dechirped one, so the
direction towards earlier paths is ``u = +1`` for an up-dechirp and ``u = -1``
for a down-dechirp.

Search windows and plain rotations (``u = 0``) keep l = 0. A plain rotation has
no direction, and a search window's grid is not aligned, so the first window of
a packet can hold a tenth of a chirp and a later one a chirp boundary near its
middle. The aligned windows take over from U in any case (Sync word).

For every other CSS window, after the last bin the unit reads ``X[k + i u]``
and ``X[k - i u]`` for i = 2 to 30 (indices modulo L) once more and forms the
windowed magnitudes ``V_i^+ = |Y[k + i u]|`` and ``V_i^- = |Y[k - i u]|`` for
i = 1 to 29, and ``V_0 = |Y[k]|``, by the formulas of the earliest-path map
(Earliest path, below). Two results follow.

The other path of the window. On each side, the candidate is the largest V_i
for i from 2 to 28 that is a local maximum (``V_i >= V_(i-1)`` and
``V_i > V_(i+1)``), the nearest one on a tie, where i = 2 qualifies only with
``4 V_2 > 3 V_0``. Of the two candidates the larger is taken, the one on the u
side on a tie. The record carries OTHER = +i for a candidate on the u side and
-i for one on the other side when both

- ``2 V_i > V_0``, the other path within 6 dB of the strongest, and
- ``L V_i^2 > 16 T'`` with ``T' = TOTAL - P_PEAK - P_LEFT - P_RIGHT``, the
  other path 12 dB above the average power of the bins outside the peak,

and OTHER = 0 otherwise. The first condition leaves out the window's own
leakage, which stays about 22 dB down two bins or more from a single path. The
second keeps noise out at low SNR, where a noise bin above half the peak is
common among 54 bins, while a noise-free window has almost no power outside
its paths. Two bins from the peak, a local maximum can also be the second lobe
of one smeared peak (two paths less than a sample apart in opposite phase),
which is why it must come within 2.5 dB there. The products are formed
exactly.

The leading offset. The job descriptor carries the packet's PAIR (Sync word):
0 before the packet has decided, 1 when it has no pair, and D from 2 to 28 for
a pair D bins apart. vrx_sync never writes 29 to 31, which act as 1.

- PAIR 0: l = OTHER when OTHER is positive, else 0. The earlier path of the
  pair is the reference path from the first window on.
- PAIR D: A and B are the largest ``V_i^+`` and ``V_i^-`` for i in
  ``{D - 1, D, D + 1}`` from 2 to 28, and ``i_A`` the lowest i that gives A.
  l is ``i_A`` when ``A > B`` and ``4 A > V_0``, else 0.
- PAIR 1: l = 0.

With a pair, the strongest bin is either the later path, and the earlier one
lies D bins away in the direction u, or it is the earlier path, and the later
one lies D bins the other way. The test only asks which side holds the other
path, which a path within 6 dB of the strongest decides with a wide margin,
also where a phase step has split one of them into two lobes. The slack of a
bin either side covers a path between two bins and a distance that the
deciding window measured a bin off. Without ``4 A > V_0`` a window in which the
other path has merged into the peak would choose between two leakage levels.

The fractional estimate uses ``a = X[q-1]``, ``b = X[q]`` and ``c = X[q+1]``,
and the record's FRAC is ``l u`` plus that estimate. ``BIN + FRAC`` is thus the
fractional peak of the reference path, and FRAC lies in ``[-28.5, 28.5]`` bins
(16 bits, 2^-10 bin), or in ``[-3.125, 3.125]`` when l = 0 and the centroid
limit (Fractional estimate) has moved the estimate. BIN stays the strongest bin.

For example, with taps 0.71 at delay 0 and 1.0 at 4.3 samples the first aligned
window peaks on the later path at bin 0 and finds OTHER = +4 or +5, depending
on where the two paths fall between bins, so l is the same there and PAIR
becomes 4 or 5. A header window later in the packet may peak on either path:
when its strongest bin is the later one, the earlier lies 4 or 5 bins above it
and l takes that value, and when it is the earlier one, only the bins below
hold a path, so l = 0. Either way q is the earlier path. With taps 1.0 and 0.78 at 5.5 samples, a sync-word window whose
wrap splits the first path into two lobes of 0.72 of the echo still has l = 5
from the echo, where a fixed threshold on the split lobes would fail.

The test against ``16 T'`` keeps noise out of OTHER. At the 90 % detection
point of SF 7 (-5.5 dB), none of the 18,949 aligned windows of 4,000
single-path packets in the model gives an OTHER, so no packet decides a pair
and every leading offset is 0. Of the 3,673 packets detected there, 57 are
lost after detection (55 with a sync failure, 2 with a header error), and no
received packet has f more than half a bin off (``make lead-study``).

Receive algorithm
-----------------

One shared state machine processes one FFT result at a time for the channel it
belongs to, and writes that channel's next job. Each channel has at most one job,
or one pair of jobs (see Scheduling), outstanding. The states are SEARCH, ALIGN, SYNC, DOWN, HEADER, TRAINING and
PAYLOAD, plus IDLE while disabled.

Search and detection
~~~~~~~~~~~~~~~~~~~~

Search windows of N samples sit on the grid ``S = INDEX_START + m N``, counted
from the enable.
Each is up-dechirped. A run starts at a window whose PAR flag is set, and its
first peak bin is ``b0``. A later window continues the run when its PAR flag is
set and its peak is within one bin of b0 modulo N. A window with the flag clear
ends the run, and one with the flag set at another bin starts a new run. A
preamble is detected when a run reaches K windows (``K = 2^DET_LOG2K``). A
search window lost to an abort ends the run, and the search continues at the
end of that window.

Every peak below is the fractional peak ``p = BIN + FRAC`` of the reference path,
in units of 2^-10 bin, and every integer test uses BIN. The up-chirp peak is ``U = b0 + (sum_i d_i) / K`` modulo N, where ``d_i`` is
the signed offset of the fractional peak of window i from the integer b0,
reduced modulo N into ``[-N/2, N/2)``, and the division by K is a shift that
keeps 2^-10 bin. This averages a peak that wraps across bin 0 correctly. For
example at N = 128 with a peak at 127.5, windows reporting bin 127 with
FRAC +1/2 and bin 0 with FRAC -1/2 both give ``d = +1/2`` against b0 = 127, so
U = 127.5. RSSI and SNR are taken from
the same K windows:

- ``RSSI = 10 log10(sum T / (K N^2))`` in dB relative to one ring LSB squared,
- ``SNR = 10 log10(sum P_peak / sum (T - P_peak))`` in dB,

each sum with the windows brought to one exponent. Both are reported in Q8.8
with an error of at most 0.1 dB. The sums include every window of the
detecting run, also a first window that holds only part of a chirp. When the
noise sum is zero, SNR reads 0x7FFF.

Alignment
~~~~~~~~~

With ``R = round(U)`` (half up) and the detecting window at ``S_d``, the aligned
grid starts at ``A_0 = S_d + N + ((N - R) mod N)``, which only ever moves
forward. On it the up-chirp peak is ``U' = U - R`` and the timing is
``t' = U' - f``. U' lies in ``[-1/2, 1/2)`` for a clean tone, but a search window
whose chirp boundary sits near its middle can bias its peak by up to 1.5
bins, so an aligned window can peak a bin away from 0.

Sync word
~~~~~~~~~

Aligned windows ``A_m = A_0 + m N`` are up-dechirped. Each is tested twice:
by its leading bin ``Q = floor(BIN + FRAC + 1/2)`` modulo N, the nearest bin
to the reference path's fractional peak, against a reference bin r, and by its
strongest bin BIN against 0, the bin of the path that U followed. r is 0 at
the start of the aligned grid and then the Q of the last window accepted as
preamble by its Q. A window is still preamble when Q lies within three bins
of r, or BIN within three bins of 0, modulo N, and at most ``9 - K`` such
windows may follow detection. The first window that is not preamble must
have Q within three bins of ``s1 + r`` or BIN within three bins of s1, and the
next Q within three of ``s2 + r`` or BIN within three of s2. The tests are made
in this order: preamble by Q, sync word by Q, preamble by BIN, sync word by
BIN. Once ``9 - K`` preamble windows have followed detection, the next window
is checked as the sync word only. Taking r from the aligned windows instead of
from U keeps the search windows' bias out of the test, which otherwise fails
about one noise-free packet in a hundred at K = 2.

The two tests carry the sync word over multipath. An echo d samples behind the
first path adds a second tone d bins below it, with a phase against the first
that depends on the chirp's cyclic shift, and a shifted chirp's wrap puts a
phase step into the window that can split the first path into two lobes a bin
either side. The strongest bin can therefore sit on the echo in one window and
on the first path in the next. Q follows the reference path of the packet's
pair (Leading path) in both cases, and BIN stays on the path that the grid was
aligned to when the window holds no other strong bin. For example, with taps
1.0 and 0.78 at 5.5 samples the second sync-word window of a packet peaked on
the echo at ``s2 + r - 6`` and took ``s2 + r + 1``, the upper lobe of the split
first path, as its Q, and with taps 1.0 and 0.75 at 12.6 samples, the grid
aligned on the echo and r = 12, the first
sync-word window peaked on the echo at s1 and took ``s1 + r`` as its Q. BIN
guards against noise, which can move Q but not BIN. The sync-word test by Q
comes before the preamble test by BIN, because with an echo whose delay is
near s1 the echo of the first sync-word chirp lies near bin 0. A noise offset
that puts Q within three bins of ``s1 + r`` in a preamble window would
therefore end the preamble early. Noise can move Q that far only through a
leading offset, which it does not give at low SNR (Leading path), and none of
the 3,673 packets detected at the 90 % detection point of SF 7 ends its
preamble this way in the model (``make lead-study``). Three bins of slack remain
for the lobes of a split reference path and for the bias of the search
windows. The slack raises the chance that a false detection passes both
sync-word windows from ``(3/N)^2`` to about ``(14/N)^2``, because each window
has two bins that may pass.

vrx_sync keeps PAIR for each channel and writes it into every CSS job of the
channel. A detection and a capture set it to 0. The first window accepted as
preamble by its Q while PAIR is 0 sets it to ``max(|OTHER|, 1)``, and so does
a first window held as the first sync-word window (below). PAIR then stays for
the rest of the packet, also through a "both" outcome (below), so
every later window tests for the same pair. In a noise-free
packet the aligned preamble windows all see the same chirp, so the decision
does not depend on which of them makes it.

The first aligned window after a detection or a capture is preamble when its
Q lies from three bins below r to 31 above it. The search windows keep
l = 0, so U can follow an echo that was the strongest path there, and the
reference path then sits up to 28 bins above 0 on the aligned grid. A detection
late in the preamble can instead make the first aligned window the first
sync-word chirp, whose Q lies within that range when s1 does, as with the
default sync word (s1 = 16). So a first window whose Q lies within three bins
of ``s1 + r``, or whose BIN lies within three bins of s1, while its BIN lies
more than three bins from 0, is taken as the first sync-word window for now,
and its Q is kept. The next window then decides: when it passes the sync-word
test for s2, or its Q lies within three bins of ``s2 + Q_kept - s1``, the
channel goes on to the down-chirps, and otherwise, when its Q lies within
three bins of the kept Q, both windows count as preamble and the second sets
r and U'. Anything else is a sync failure. The test by BIN and the test
against the kept Q cover a grid aligned on the later path of a pair whose
earlier path leads by more than three bins: the first sync-word window then
peaks at s1 on the later path, its Q lies at ``s1 + l``, and the next window's
Q at ``s2 + l``. With the default sync word, an echo whose delay lies within
three samples of s1, a grid aligned on that echo and only one aligned
preamble window before the sync word, the second window is taken for s2 and
the packet is lost.

The fractional peak of the last window accepted as preamble by its Q, as a
signed offset from 0 modulo N, replaces U' for the offset solution. When no
such window was seen, U' stays ``U - R``, moved by ``Q_kept - BIN_kept``
(signed modulo N) of a first window held as the first sync-word window, because
U followed the strongest path of the search windows and the pair decided in
that window puts the reference path that many bins away. A window accepted by its BIN alone
changes neither r nor U'. Aligned windows do not use the PAR flag. Anything
else counts a sync failure and returns the channel to SEARCH with a fresh grid
that starts at the next window start on the aligned grid. s1 and s2 must lie
more than six bins from 0 and from each other modulo N, so that the preamble
test and the sync-word tests never accept the same bin.

Offset solution
~~~~~~~~~~~~~~~

A chirp's frequency wrap, sampled with a fractional delay ``delta``, becomes a
phase step of ``2 pi delta`` at the wrap. Every aligned window holds such a step
at the chirp boundary inside it, and the shifted sync-word chirps hold a second
one at their own wrap. A step biases the three-bin estimate, by up to half a
bin near the B/4 edges, so the aligned windows give only a coarse solution. The
fine solution uses two windows that start within a sample or two of a chirp
boundary, where no step falls inside: one on the second down-chirp and one on a
header symbol of value 0. Every header carries such a symbol, because the
padding bits are zero, and the first one is symbol ``h_p = ceil(26 / (SF - 2))``
(6, 5, 4, 4, 3 and 3 for SF 7 to 12). The sync-word windows are never used for
a fraction.

Two windows follow the sync word, then one of two more, all down-dechirped
without frequency removal. E1 and D1 are queued together on the record of the
second sync-word window (see Scheduling), and the third window on the record
of D1:

.. list-table::
   :header-rows: 1

   * - Window
     - Start
     - Use
   * - E1
     - ``A_j - N/4``
     - sign near the edges
   * - D1
     - ``A_j``
     - coarse down peak
   * - E2, near the edges
     - ``A_j + 5N/4``
     - sign near the edges
   * - DF, otherwise
     - ``A_j - T_c + N``
     - fine down peak

Here ``A_j`` is the first aligned window after the sync word. The coarse
solution is made after D1:

1. With the fractional peak D1 and ``s = (U' + D1) mod N`` in ``[0, N)``, the
   coarse frequency is ``f_c = s/2`` when ``s/2 <= N/4`` and ``s/2 - N/2``
   otherwise, ``t_c = U' - f_c`` and ``T_c = floor(t_c)`` at SF 7 to 10, or
   ``floor(t_c + 1/2)`` at SF 11 and 12 (see Header for the reason).
2. When s is within one bin of N/2, the peaks cannot tell f from ``f - N/2``.
   E2 is transformed, and the window that lies wholly inside the two
   down-chirps holds an unbroken chirp while the other holds only about half
   of one. f is negative (``f_c = s/2 - N/2``) when E1 is stronger and positive
   (``f_c = s/2``) when E2 is stronger, a tie counting as E1. Comparing two
   aligned down windows is not safe here, because at ``f = N/4 - 1/2`` a window
   holding parts of two down-chirps with a half-sample step beats one holding
   three quarters of a single chirp by 3.5 dB. t_c and T_c follow from the
   chosen f_c.
3. Otherwise DF is transformed. It starts within about a sample of the
   second down-chirp.

The fine down peak ``F_D`` is the fractional peak of DF, or near the edges of
the stronger E window, which then starts within about a sample of a
down-chirp. Its start lies ``t' - T_c + c`` samples after that chirp's
boundary, with ``c = 0`` for DF, ``T_c - N/4`` for E1 and ``T_c + N/4`` for E2, so
``F_D = f - (t' - T_c) - c``. It is taken as the value nearest
``f_c - (t_c - T_c) - c`` modulo N.

Header windows start at ``H_h = A_{j+2+h} - T_c`` and remove ``g = U' - T_c``
(Header), so header symbol h_p gives ``F_U = (f + t' - T_c) - g``, taken as the
value nearest 0 modulo N. Then

``f = (F_U + g + F_D + c) / 2`` and ``t' = T_c + F_U + g - f``.

For the report, ``t = t' + R``, the timing on the grid of the detecting
windows, which keeps the search windows' bias out of T.

Peak powers compare mantissa and exponent together. The average of U is
rounded half up to 2^-10 bin, and so is U_c of a capture. g is rounded half
up to 2^-8 bin, and the solution uses the same rounded g that the header
windows removed. The halving in f is an arithmetic
shift, so f is rounded toward minus infinity to 2^-11. f, t' and t carry 2^-11 bin and sample
internally. For the report F and T are rounded half up to 2^-8 (Q11.8) first,
and T is then reduced into ``[-N/2, N/2)``. OFFSET is rounded half up from
2^-11 to 2^-8 sample.

Noise-free and without a sample clock offset, the double-precision algorithm
gives an error below 0.001 bin over the whole range of f at N = 128, including
the edges, as long as T_c is within two samples of t'. The coarse solution's
error stays below half a bin, so that holds. With a sample clock offset eps,
the timing drifts by ``(h_p + 1) N eps`` samples between DF and header symbol
h_p, which adds half that to the error of f (0.16 bin at SF12 and 20 ppm,
0.009 bin at SF7). For top-level checks F and T are compared with the model of
this algorithm, within 2^-6 bin or sample.

Header
~~~~~~

Header symbol h starts at ``H_h = A_{j+2+h} - T_c`` and is up-dechirped with
``g = U' - T_c`` removed, ``nu = -g 2^32 / N``, which is g rounded half up to
2^-8 bin and shifted left by ``24 - SF`` bits. The up-chirp peak of the
reference path is ``f + t'``, which U' measures, and the window starts T_c
samples early, so the reference path of a symbol of value v peaks near bin 4v
whatever the split of U' between f and t' and whatever the timing fraction.
What remains is the error of U', which a chirp boundary inside the aligned
windows and two paths less than a sample apart can make more than a bin, and
at SF 11 and 12 the drift of a 20 ppm sample clock over the header, up to 0.5
and 1.1 bins.

The wrap of a shifted header chirp puts a phase step into the window that can
split the reference path into two lobes about a bin either side, and with a
pair the other path carries energy that belongs to the same symbol. The symbol
is therefore decided from sums of power, not from one bin. For header windows
the peak unit also forms, for v = 0 to ``N/4 - 1``,

``S_v = P[4v-2] + P[4v-1] + P[4v] + P[4v+1] + P[4v+2]``

(indices modulo N, and v modulo N/4), and with a job's PAIR D from 2 to 28 the
sum over the five bins around the other path,

``S'_v = P[4v-D-2] + P[4v-D-1] + P[4v-D] + P[4v-D+1] + P[4v-D+2]``,

because the other path of a pair is the later one, D bins below the reference
path in an up window. Z_v is the sum of P over the bins of both spans, each bin
once, so ``Z_v = S_v + S'_v`` for D of 5 or more and the sum over ``4v - D - 2``
to ``4v + 2`` for D up to 4, where the spans overlap. GROUP is the v of the
largest Z_v, or of the largest S_v when PAIR is 0 or 1, the lowest v on a tie,
with the sums formed exactly. The symbol value is GROUP. Neighbouring groups share one bin,
so a clean peak is decided right up to 1.5 bins either side of 4v, which
covers an error of U' and the drift of the sample clock, and the group holds
both lobes of a split path. For the right v both paths add, while a wrong v
collects at most one of them, so the earlier path wins even when it is the
weaker one. For example, with taps 0.71 and 1.0 at 4.3 samples and PAIR 5,
the stronger path of a symbol of value v sits near ``4v - 4.3``, the middle of
group v - 1, but Z_v holds both paths and ``Z_(v-1)`` only the stronger one.
T_c is floored at SF 7 to 10 and rounded at SF 11 and 12, which keeps the
header windows within about a sample of the symbol boundaries while the sample
clock drifts over the header.

After eight symbols the header is checked. A good header sends the metadata
burst and moves to TRAINING. A bad header counts a header error and returns
the channel to SEARCH, starting a fresh grid at ``H_7 + N``.

Capture
~~~~~~~

While the header is decoded, every header window is also compared with the
preamble of its packet. The reference is the P_PEAK and exponent of the last
detecting window (after a capture, of the last capturing window). A header
window with peak power P and exponent e is stronger when
``16 P 4^e > CAP_THR P_ref 4^e_ref``, with CAP_THR in Q8.4, compared exactly.
A run of stronger windows starts at a stronger window with leading bin ``b_c``
(Q, see Sync word) and goes on while each following header window is stronger
and has its Q within one bin of ``b_c`` modulo N. A window that is not stronger
ends the run, and a stronger one at another bin starts a new run. When a run reaches CAP_K windows,
a stronger preamble has arrived. The packet is dropped and counted in
CH_CAPTURE, and because no metadata has been sent it gets no end status. The 5
reserved beats are returned. The check of a header window comes before its
word is used, so a capture on the eighth window wins over the header check.
CAP_K 0 turns capture off. A CAP_THR below 96 (6.0) acts as 96, because on a
clean channel the packet's own header windows of value 0, which sit on a bin
centre once g is removed, reach up to 4.5 times a reference that a peak
between bins, fractional timing and an offset near B/4 have weakened
(``test-model``). A capture does not count as a
detection in CH_DETECT. CAP_K and CAP_THR are read when a header record is
processed and are not sampled at the enable.

The capturing window takes the place of a detecting window. With the capturing
window at ``H_h`` and fractional peak b, the new up-chirp peak on the aligned
grid is ``U_c = (b + g + T_c) mod N``, because the header window removed g
and starts ``T_c`` samples before ``A_{j+2+h}``. The window ``A_{j+2+h} = H_h + T_c`` acts as ``S_d``
and ``U_c`` as U, so with ``R_c = round(U_c)`` (half up) the channel moves to
ALIGN with the aligned grid starting at ``A_{j+2+h} + N + ((N - R_c) mod N)`` and
``U' = U_c - R_c``. At most ``9 - CAP_K`` preamble windows may then
follow. RSSI and SNR of the new packet come from the capturing window alone
(K = 1 in the formulas above), its P_PEAK becomes the new reference, and T is
reported against the aligned grid ``A_m`` of the dropped packet, on which
``A_{j+2+h}`` lies.

For example, at SF 7 with f = 5, CAP_THR 6.0 and CAP_K 2, a preamble 16 times
stronger at f = -9 that starts 50 samples into header window 2 puts its peak at
bin 64 in windows 2 and 3. Both are stronger, so the packet is dropped after
window 3 and the next aligned window starts at ``A_{j+5} + N + 64``.

OFDM windows
~~~~~~~~~~~~

Symbol j of the OFDM part (j = 0 and 1 are training) has its window at

``O_j = Q_0 - e + 8N + j 9M/8 + M/8 - b + sigma_j``, with the back-off ``b = M/64``,

which is 1, 2 and 4 samples at M = 64, 128 and 256. Here
``Q_0 = A_{j+2} - floor(t')`` is the start of the first header symbol of the
reference path with the timing fraction dropped. It uses the fine t', so it can
lie a sample away from the header windows, which start from the coarse T_c.
The earliest-path
advance e and the slip count ``sigma_j`` before symbol j (0 for the training
symbols) are defined below. OFDM windows are transformed with the
frequency offset removed, and the generator phase is continuous from window to
window: ``phi0(j+1) = phi0(j) + nu (O_{j+1} - O_j)``, formed with shifts and
adds. The first training window starts with ``phi0 = 0``.

Every window starts between b and b - 1 samples ahead of the earliest path's
symbol, inside its prefix, and the channel estimate absorbs the resulting
phase ramp. A window whose samples all fall inside one symbol of every path
takes no intersymbol interference. With a delay spread of D samples behind the
earliest path, that holds for starts from ``-(M/8 - D)`` to just under +1
sample of the earliest path's symbol. The start lies in ``[-b, 1 - b)`` at the
training windows and moves by less than 5/8 sample plus eight symbols' drift
before a slip (see Sample slip), so a spread up to ``M/8 - b - 0.7`` samples is
served: 6 samples at M = 64, 13 at M = 128 and 27 at M = 256.

The back-off grows with M to keep the end of the window away from the
following symbol, whose boundary a band-limited transmitter smears over
several samples. With one sample at M = 256, that smear alone leaves the EVM
worse than -35 dB through a sinc channel at 20 ppm (``make evm-study``). At
M = 64 we keep one sample, because the 6-sample spread leaves no more room.
Rounding t' instead, or a back-off of 2, puts the window at the early edge of
the range for that spread.

Earliest path
~~~~~~~~~~~~~

Q_0 follows the reference path (Leading path). That is wrong for a channel
whose earliest path is too weak to form a pair with the strongest (below half
of it), and for a third path ahead of a pair. With taps 0.4 at delay 0 and 1.0
at delay 6 at M = 64, a window placed from the strong path takes 5 to 6
samples of the weak path's next symbol, which leaves about -19 dB of
intersymbol interference. A path i samples earlier than
the strongest sits i bins lower in the down-chirp spectrum, because a larger
timing t lowers the peak ``f - t``. The peak record of every down-dechirped
window therefore carries EARLY, a 31-bit map of the bins below the peak.

The map is taken on windowed bins, because the rectangular window's leakage
from a single path whose fraction is near -1/2 already reaches -10 dB two bins
below its peak. For each bin m, with X the complex mantissas as stored (indices
modulo L), the peak unit forms

``Y[m] = X[m] - ((X[m-1] + X[m+1]) >>> 2)``

for I and Q apart, with the 17-bit sum shifted arithmetically, so Y has 18
bits and each part lies within 49,151 of zero. This is the transform of the window ``1 - cos(2 pi n / L) / 2``, whose leakage
two bins or more from a tone stays about 22 dB below the tone at every
fraction. The magnitude is estimated with shifts, from ``A = max(|Y_I|, |Y_Q|)``
and ``B = min(|Y_I|, |Y_Q|)``, as

``|Y| = max(A, A - (A >> 3) + (B >> 1))``,

which is within 3% of the true magnitude and fits 17 bits. Bit ``i - 2`` of
EARLY is set, for i = 2 to 32 and with k the peak bin of the record and
``V_i = |Y[(k - i) mod L]|``, when

- ``8 V_i > |Y[k]|``,
- ``V_i >= V_(i-1)``, so the nearer neighbour is not larger, and
- ``V_i > V_(i+1)``, so the farther neighbour is smaller.

A path is therefore taken as significant down to about 18 dB below the
strongest, so a path of 0.24 (12.4 dB down) is found with room for the
scalloping of a path between samples. The last two conditions keep a bit to
the top of a path's own lobe. The window puts a quarter of every path into
the bins beside it, which for a path above half the peak would otherwise set
the next bit as well. A path half-way between two bins sets the farther one.
Bin k - 1 is left out because it belongs to the main lobe of a fractional
peak.

The map above counts from the peak bin k, while t' follows the leading bin
``q = k - l``. The record therefore carries the map shifted down by l bits
(l from 0 to 28, see Leading path), so that bit ``i - 2`` of EARLY stands for
bin ``q - i``, still tested against ``|Y[k]|``. The top l bits are zero. The
map reaches ``32 - l`` bins below q, which covers the largest e below for l up
to 5. With a larger l, a third path earlier than the leading one and further
than ``32 - l`` samples from it is not mapped.

vrx_sync keeps the map of the fine down window in the channel context (31
bits). That is the window whose fractional peak gives F_D: DF away from the
edges, and the stronger of E1 and E2 near them. These windows start within
about a sample of a down-chirp boundary, so no phase step falls inside them.
D1 holds a chirp boundary at t', and the step there spreads even a single
path past the threshold, so its map is not used. Once the header gives M, e is
the largest i up to ``M/8 - M/64 - 1`` (6, 13 and 27 at M = 64, 128 and 256,
the spread that the window placement serves) whose bit is set, or 0, and every
OFDM window of the packet and the search grid after it move e samples earlier.
In the example the bit of i = 6 is set (0.4 against 1/8 of 1.0), so e = 6. In
the mirrored channel (1.0 at delay 0, 0.4 at delay 6) the weaker path lies
above the peak, and e = 0. With 0.7 in place of 0.4 the earlier path forms a
pair with the strong one and is the reference path itself, so e = 0 as well. A path between samples is mapped to the nearer bin,
so e can be half a sample short of the earliest path, which the window
placement's budget above does not count.

For a single noise-free path, with the fraction swept in 1/64-bin steps, no
bit is set (``test-model``, ``test-peak``). At low SNR a noise bin can pass 1/8
of the peak and give a false e, which the limit on e keeps within the spread
that the placement serves.

Training and channel estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each training window is transformed twice. The first pair of jobs
(TRAIN_INDEX 0 and 1) uses the generator frequency ``nu_c`` of the offset
solution. vrx_ofdm keeps Y1 of the first and, in the second, forms
``Z = sum Y2_k conj(Y1_k)`` over the used subcarriers from the mantissas as
stored, whatever the two exponents. Each component of every product is halved
and rounded toward minus infinity before the sum, which keeps Z below 2^37 in
magnitude for any mantissas without a pass to find a shift. Its angle psi
(CORDIC vectoring, rounded half up from 2^-24 turn to 2^-16 turn) is the phase
that the residual frequency offset adds over 9M/8 samples, and the record of
the second job carries it (FINE, signed). For verification psi matches when it
is within 2 LSB of ``arg Z``. vrx_sync then sets the channel's OFDM frequency to ``nu = nu_c - psi 2^19 / (9M)``, with
the division by 9 written as ``x/8 - x/64 + x/512 - x/4096 + x/32768``, and
queues the second pair (TRAIN_INDEX 2 and 3) over the same two windows, still
in the ring, with the new nu, ``phi0 = 0`` for the first and ``nu 9M/8`` for the
second. The estimate is unambiguous while the residual stays within 4/9 of a
subcarrier, which is ``4N / (9M)`` CSS bins (0.22 bin at SF7 with M = 256).
Without the second pair, a residual of 0.02 bin at SF7 with M = 256 leaves
about -20 dB of intercarrier interference in H.

The jobs carry TRAIN_INDEX in two bits of AUX. vrx_ofdm treats jobs 0 and 2
alike (keep Y1) and jobs 1 and 3 alike (form Z and psi, then H), so the record
of job 3 carries the psi left after the correction; vrx_sync uses FINE of job 1
only. Each pair is queued as one paired job (see Scheduling): jobs 0 and 1 on
the record of the last header window, jobs 2 and 3 on the record of job 1, and
the first payload window, 9M/8 after the second training window, on the record
of job 3. The records of jobs 0 and 2 only count. The corrected nu is kept in
the channel context and serves every later window of the packet. Jobs 0 and 1
take their deadline from the first training window, less a lead that leaves
room for the second pair (see Start bound), because the record of job 1 must
come back before that window is overwritten. Jobs 2 and 3 take their deadlines
from their own windows as for any job. A window about to be overwritten before
its job is loaded aborts the packet with OVERFLOW as any other. A channel
disabled while a training job is queued or running ends its open packet with
DISABLED, as at any job boundary.

The second pair gives ``Y1`` and ``Y2``. The estimate on every used
subcarrier is ``H_k = X_k (Y1_k + Y2_k) / 2``, in ring units at the training
exponent, so that ``Y = H X`` for a unit constellation point. The unit keeps
``H_k`` and ``1/|H_k|^2`` per channel and subcarrier. The reciprocal saturates to
its largest value for ``H_k = 0``, and the LLRs of that subcarrier are then zero.

Pilot tracking
~~~~~~~~~~~~~~

Each payload symbol is tracked on its own pilots against H, so no state is
carried from one symbol to the next. The unit first reads the pilots, in
increasing k, and forms ``c_k = Y_k conj(H_k)`` (pilots send +1). From them it
forms

- ``S = sum c_{k+8} conj(c_k)`` over the pairs of neighbouring pilots, whose
  angle is ``8 alpha``, with alpha the phase slope per subcarrier,
- then ``C = sum c_k exp(-j 2 pi k alpha)`` over the pilots, whose angle is the
  common phase theta.

Before the products of S, every c_k is shifted right by one amount common to
the symbol, chosen so that the largest component fits 16 bits, and rounded.
Both angles come from a CORDIC in vectoring mode and are kept in 2^-24 turn
(alpha as 8 alpha, so alpha itself in 2^-27 turn). Neighbouring pilots are 8
subcarriers apart across DC as well (k = -4 and +4), so every pair counts.

C needs alpha, so it takes a second pass over the pilots once S is known. Each
shifted c_k is rotated by ``-k alpha`` with the CORDIC in rotation mode, the
angle starting at ``(3M/8 - 4) alpha`` for the lowest pilot and stepping by
``-8 alpha`` from pilot to pilot, and the rotated values are summed. Only the
angle of C is used, so its scale does not matter. A plain sum of the c_k would
put theta off by alpha times the power-weighted mean pilot index whenever
``|H_k|`` is not symmetric in k, which with two complex taps costs about -30 dB
of EVM at a drift of 0.6 sample.

Each data subcarrier's product ``p_k = Y_k conj(H_k)`` is then rotated by
``-(theta + k alpha)`` with the same CORDIC in rotation mode, and the LLRs (or
the equalized values in capture mode) are formed from the rotated product as
in the next section. The angle starts at ``theta - (3M/8) alpha`` (a constant
scaling, written as shifts and adds) for ``k = -3M/8`` and steps by alpha once
per subcarrier index, pilots and DC included, so no product is needed for
``k alpha``. The angle runs in 2^-27 turn and is rounded to 2^-24 turn for
each rotation.

The CORDIC brings its input to a 24-bit mantissa and runs 24 iterations with
an angle table in 2^-28 turn. The iterations converge only within about plus
or minus 100 degrees, so both modes first rotate by a multiple of a quarter
turn: vectoring brings the vector into the right half-plane and adds the
quarter turns to the angle, and rotation takes the quarter turns from the top
two bits of the angle. Its gain of about 1.6468 is removed by a constant
scaling written as shifts and adds. A rotation is within ``2^-21 |v| + 2`` LSB
of the exact rotation of v by its angle, and a vectoring gives the angle of v
within ``2^-23 + 1 / (2 min(|v|, 2^23))`` turn, the second term being the
guard bits' share for a vector too small to fill the mantissa. With the
rounding of the angle to 2^-24 turn, every rotated product is within
``2^-20 |p_k| + 2`` LSB of the exact rotation by ``-(theta + k alpha)`` with
theta and alpha as kept. The pilots are rotated at 2^8 times their shifted
value, so that C, like S, fills the CORDIC's mantissa.

Sample slip
~~~~~~~~~~~

The slope also measures the timing drift since the training windows. A delay
of tau samples turns every subcarrier by ``-k tau / M`` turns, so
``tau = -M alpha`` with alpha in turns. The record of every payload symbol
carries tau in 2^-8 sample (DRIFT, signed), formed from alpha as the CORDIC
gave it and rounded half away from zero. Because 8 alpha stays within half a
turn, tau never exceeds M/16 samples and the field needs no saturation. For
verification DRIFT matches when it is within one LSB of ``-M alpha`` from the
tracking above with H as stored.

One reading is too noisy to move a window on. At 5 dB SNR DRIFT scatters by
about 0.17 sample RMS at M = 64 and 0.24 to 0.32 sample at M = 128 and 256,
and a rule on single readings at a limit of 5/8 sample makes a wrong move on
3 to 11% of the symbols of a 20 ppm packet (``make slip-study``). vrx_sync
therefore decides on a filtered drift. Each
channel keeps the slip count sigma and the slip level L, both in its context
and both set to 0 on the record of TRAIN_INDEX 3.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - sigma
     - 8, signed
     - windows moved so far in this packet, in samples, saturating at 127
       and -128
   * - L
     - 14, signed
     - the filtered drift, in 2^-11 sample (eight times it in DRIFT units)

On the record of payload symbol j, with D the DRIFT limited to plus or minus
512 (2 samples), vrx_sync forms

``L' = L - floor(L / 8) + D``

with the division taken as an arithmetic shift. L' is the drift filtered with
weight 1/8, in 2^-11 sample, because a steady DRIFT of D settles it at 8D.
When ``L' > 1280`` (5/8 sample), the window of symbol j + 1 starts one
sample later (a slip, sigma + 1) and L becomes ``L' - 2048``. When
``L' < -1280``, it starts one sample earlier (a repeat, sigma - 1) and L
becomes ``L' + 2048``. Otherwise L becomes L'. From any
stored level within plus or minus 1,280, L' stays within 1,632 and the new L
within 1,280 again (416 to 767 in magnitude after a move). Twelve bits would
hold both, so two bits of the 14-bit field are spare.

The slip count saturates at 127 and -128 while the windows keep moving. The
distance from one window to the next carries every move, and nothing in the
hardware reads sigma back, so a saturated count changes no window. Only a
drift far beyond the budget below gets there. A DRIFT held at its limit of 2
samples moves the window every four or five records, and the count then
reaches 127 on record 546.

A moved window reads one sample less drift, so we take one sample (8 x 256)
off the level rather than clear it. L then stays the filtered drift of the
window where it now sits, and the next decision has the same settled filter
behind it. A cleared level would claim the window sits at the training
position, 3/8 sample from where it is, and would let the first noisy readings
after the move decide alone.

At the start of the payload L is 0, which is the drift of the training windows
by definition. The filter therefore needs no fill and decides from the first
payload symbol on, with the training position weighing in for the first few
symbols. The true drift over those symbols is below 0.05 sample at 20 ppm.

The requirement asks for a slip or repeat when the drift passes half a
sample. We move at a filtered 5/8 instead, which departs from that wording to
give hysteresis. With a limit of 1/2, a window just moved would read -1/2
sample, right at the opposite limit, and the scatter of the filtered drift
would move it back and forth. The filter keeps ``sqrt(1/15)`` of the scatter of
single readings, 0.05 to 0.08 sample at 5 dB. At 5/8 the level right after a
slip reads about ``1280 - 2048``, which is -3/8 sample, so the filtered drift
can scatter by 1/4 sample before the window moves back. The later limit still
keeps a window within the 0.7 sample budget of the OFDM windows up to 32 ppm
at M = 256 (see below), which covers the 20 ppm of the requirement. Because D is
limited to 2 samples, one wild reading moves the window only when the
filtered drift is already above 0.43 sample (L above 877). A sudden step of
one sample, as a dropped sample gives, moves the window after the eighth
record.

On a steady drift of r samples per symbol, the filtered drift lags the
readings by 7 r, so a window stays within ``5/8 + 8 r`` sample of the training
position. The budget under OFDM windows takes 0.7 sample, which holds up to
r = 0.0094 sample per symbol: 130 ppm at M = 64, 65 ppm at M = 128 and 32 ppm
at M = 256. The drift counts samples, so the bandwidth does not enter. At
20 ppm a symbol drifts by 0.0014, 0.0029 and 0.0058 sample at M = 64, 128 and
256, so a window stays within 0.637, 0.648 and 0.671 sample. These bounds
hold without noise. At 5 dB SNR the noise on the training symbols biases every
DRIFT of a packet by up to about a quarter sample, and in the twelve packets of
1,024 symbols at 20 ppm of ``make slip-study`` the windows stood up to 0.90
sample from the training position, beyond the budget. The EVM target applies
to a noise-free channel, so no target is missed. A 1,024-symbol
packet at M = 256 lasts 294,912 samples (0.59 s at 500 kHz, 2.36 s at
125 kHz) and drifts by 5.9 samples at 20 ppm, which takes six moves. Above the
budget the window still follows, by one sample per symbol at most, but further
from the training position.

The generator phase follows the moved window as given under OFDM windows, with
a step of ``nu (9M/8 + 1)`` or ``nu (9M/8 - 1)``. The capture mode takes the
same path.

For verification the hardware's level stays within 16 of the level that the
model forms from its own rounded DRIFT values, each of which may be one LSB
off. A model level within 24 of either limit (1,256 to 1,304 in magnitude) may
therefore move the next window either way. At such a record the model follows
both placements, each with its own window, DRIFT and level, and any later
record may split them again. The top-level testbench only counts the LLRs or
equalized values of a symbol whose window may sit a sample off the model's,
and checks every other symbol in full against the placement that the model
keeps. Two placements are merged once they reach the same window with levels
within 8 of each other, which the margin of 24 includes. A split on the last
record, whose DRIFT moves nothing, leaves the search grid after the packet
open, and the model refuses a case that detects a packet after it. The slip cases of the
top level (``slip_in_pilot`` and ``repeat_in_pilot``) reach the band, and
four or five symbols of each of their packets are counted only.

Per symbol the tracking adds three pilot passes (6, 8 and 25 cycles per
pilot), two vectorings and one CORDIC rotation per data subcarrier (25 cycles,
overlapped with the equalizer pipeline). A tracked symbol at M = 64 sends its
record 1,448 cycles after the hand-off starts (5,328 at M = 256, ``make
test-ofdm``), within the 10,800 cycles that one 72-sample symbol of each of
eight 500 kHz channels leaves.

After the last payload symbol the end-status burst closes the packet, and the
channel returns to SEARCH with a fresh grid starting at
``Q_0 - e + 8N + (n + 2) 9M/8 + sigma``, the first sample after the packet,
with sigma the net moves of the packet's windows (the DRIFT of the last record
moves nothing). The grid is placed from the last window, so it stays right
when the count in the context has saturated.

Equalizer and LLRs
~~~~~~~~~~~~~~~~~~

Each data subcarrier of a payload symbol is equalized with one tap,
``z = Y conj(H) / |H|^2``, and ``g = |H|^2``. With ``a`` the axis unit (1 for BPSK,
``1/sqrt(2)`` for QPSK, ``1/sqrt(10)`` for 16-QAM) and ``u = z / a``, the max-log
metrics are

- BPSK: ``m0 = Re u``
- QPSK: ``m0 = Re u``, ``m1 = Im u``
- 16-QAM: ``m0 = Re u`` when ``|Re u| <= 2``, else ``2 Re u - 2 sgn(Re u)``;
  ``m1 = 2 - |Re u|``; m2 and m3 the same with ``Im u``.

A positive value favours bit 0. The LLR of bit i is
``sat127(round(g m_i 2^-LLR_SHIFT))``, where g and ``Y`` are in ring units
squared as defined above, round is half away from zero and sat127 clamps to
``[-127, 127]``. LLRs leave in subcarrier order, b0 first. For verification an
LLR matches when it is within ``2 + |expected|/16`` of the model's value.

The tolerance takes the rounding of the LLR arithmetic and up to one LSB from
the tracking's own arithmetic. An error d in the rotated product moves
``g m_i`` by at most ``2 d / a``, because ``g u = p / a`` and every metric has a
slope of 1 or 2 in Re u and Im u. When S and C fill the CORDIC's mantissa
(2^23 or more, which pilot products of about 2^11 give), 8 alpha is within
2^-22 turn of ``arg S`` and theta within 2^-21 turn of the angle that C would
have with alpha exact. An error of alpha also turns C, by the pilots'
power-weighted mean index, so the angle of data subcarrier k is off the exact
angles of the same pilot products by at most ``2^-21 + (3M/4 + 1) 2^-25``
turn, counting the rounding to 2^-24 turn. At M = 256 that is 2^-17.3 turn, or
``2^-14.6 |p|`` in the product. With the rotation's ``2^-20 |p| + 2``, an LLR
then moves by at most ``2^-13.5 |u| g 2^-LLR_SHIFT + 4 l / a``, where l is one
LSB of the rotated product in LLR units, ``2^(e_Y + e_T - 8 - LLR_SHIFT)``
with the exponents of the symbol and of the training. This stays below one
while ``|u| g 2^-LLR_SHIFT`` is below 2^12 and l is at most 2^-5, which covers
an LLR_SHIFT up to 6 below the scaling that brings typical LLRs near 60. The
rounding of H to its stored mantissas and of the pilot products to 16 bits
belongs to the algorithm, not to this term, and far past that range it can
also move an LLR near a decision boundary by more than the tolerance.

Because ``g m(z/a)`` is linear in ``Y conj(H)`` and g for every metric, the LLRs
are formed from those two directly, which keeps the reciprocal's rounding out
of them. The stored reciprocal gives z itself for the capture mode, in which a
payload symbol sends its equalized values instead of its LLRs (interface
document, Output stream).

Scheduling
----------

A job is one FFT over one window of one channel. Its descriptor and the records
that follow it are defined in the unit document.

.. list-table::
   :header-rows: 1

   * - Job
     - Window
     - Load mode
     - Preemption
   * - SEARCH
     - N on the grid
     - up-dechirp
     - can be preempted once
   * - SYNC
     - N aligned
     - up- or down-dechirp
     - none
   * - HEADER
     - N aligned and corrected
     - up-dechirp, f removed
     - preempts search
   * - TRAINING
     - M
     - f removed
     - none
   * - PAYLOAD
     - M
     - f removed
     - preempts search

A job is ready when its window is in the ring. Its deadline, in base ticks, is
``tick + ((RING_LEN - G - (W - S)) << rate)``, or tick when that sum is below
it, computed when the job becomes ready,
where the tick counts TICK_CYCLES clock cycles and rate is 0, 1 or 2 for 500,
250 or 125 kHz. The lead G is 0 for every job except the first training pair:
``G = RING_LEN/8`` for TRAIN_INDEX 0 and ``RING_LEN/8 + 9M/8`` for TRAIN_INDEX
1, so both take the deadline of the first training window less RING_LEN/8. TICK_CYCLES must be the clock cycles of one sample at 500 kHz
(1,200 at 600 MHz, the reset value), so that a tick is one sample at rate 0.
Deadlines are compared modulo 2^16. A ready job is eligible when it needs no
output room or the room is there. The queue dispatches the eligible job with
the earliest deadline, the lowest channel first on a tie, so a job waiting for
room never holds up another channel. A HEADER or PAYLOAD job
preempts a running SEARCH job when its deadline is earlier, the SEARCH job has
not been preempted before and its transform has not ended. The preempted job
returns to the queue with its old deadline.

A job that writes output (the first HEADER job of a packet, and every PAYLOAD
job) is dispatched only when the LLR FIFO has room for all of it. The first
HEADER job reserves the 4 metadata beats and the 1 end-status beat of its
packet. The reservation is returned when a header fails. A PAYLOAD job reserves
``ceil(D b / 8)`` beats, D data subcarriers of b bits (D/2 beats in capture
mode). A job still waiting for room when its window is about to be overwritten
is aborted with output overrun. A job is not dispatched once
``W - S >= RING_LEN - 1``, so that its first ring read cannot meet the overwrite
point. Reservations are never lost: the scheduler
returns the reservation of every dispatched job that is aborted, cancelled or
preempted, and the state machine returns the 5 beats of a packet whose first
header job completed but whose header does not end good, whatever the cause
(CRC, field check, a later abort, disable or capture).
A packet is open from its metadata burst, and only an open packet gets an end
status. At every cycle the free credits, the reserved beats not yet written
and the beats in the two FIFOs add up to 256.

A job ends without a result when it is aborted before its load ends (window
overwrite, output overrun) or cancelled by a disable. The abort falls due in
the cycle the scheduler decides it, and the scheduler then holds it for the
state machine, at most one per channel, because a channel takes no new job
until its abort record has been taken. The records leave one at a time on the
abort port. A new record is loaded in every cycle in which an abort is held
and the port is empty or its record is being taken, and it is the first channel
holding an abort after the channel of the previous record, counting upwards
and wrapping from NUM_CHANNELS - 1 to 0 (after reset, channel 0 counts as the
previous one). For example, with the previous record from channel 5 and aborts
held for channels 2, 3 and 6, and no further abort, the records leave in the
order 6, 2, 3. An abort therefore waits for at most NUM_CHANNELS - 1 records
of other channels. Its record is loaded within the first NUM_CHANNELS cycles
after the one it falls due in, counting only cycles in which the port can take
a new record, so it appears at most NUM_CHANNELS + 1 cycles after it falls due
(9 in the default build) when the state machine takes every record in the
cycle it appears.

Paired jobs
~~~~~~~~~~~

Three pairs of windows are known together, so their jobs are queued together:
E1 with D1, training job 0 with job 1, and job 2 with job 3. vrx_sync writes
such a pair in one transfer, and the channel's slot holds both windows. Each
window has its own readiness, deadline and overwrite guard, exactly as a
single job. The slot offers the first window to the queue until it has been
dispatched and the second one after that, so the two run in order, and the
second competes in deadline order from the moment its data is in, without
waiting for the first record. For example, at SF12 D1 is ready at
``A_j + 4,096`` whatever happened to E1, and keeps 2,048 samples to its
overwrite point.

vrx_sync counts both jobs of a pair as outstanding. The record of the first
window is taken into the context and queues nothing, and the record of the
second window plans the next job as before. vrx_sync drops any record whose
type is not the one that the channel's state waits for (SEARCH in SEARCH, SYNC
in ALIGN, SYNC and DOWN, HEADER in HEADER, TRAINING in TRAINING, PAYLOAD in
PAYLOAD), besides records of an old generation and records of a channel with
nothing outstanding.

A pair ends with at most one abort record, which ends every job of the pair
that has not ended. No job of a pair reserves output room (the first HEADER
job and the PAYLOAD jobs are never paired), so a pair is never aborted for
output overrun, and its abort record is OVERWRITE or CANCEL:

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - First window overwritten while queued or in its load
     - both dropped, one abort record OVERWRITE
   * - Second window overwritten while queued
     - the second is dropped at once, and its abort record follows when the first
       job has left the FFT (at once if it has already)
   * - Second window overwritten in its own load, the first job finished
     - the load is abandoned, and the abort record OVERWRITE follows at once
   * - Cancel (the channel is disabled) with the first window queued or in its
       load
     - both dropped, one abort record CANCEL
   * - Cancel with the first job past its load and the second window queued
     - the first job finishes and sends its record, the second is dropped, and
       its abort record CANCEL follows when the first job has left the FFT
   * - Cancel with the second window in its own load, the first job finished
     - the load is abandoned, and the abort record CANCEL follows at once

The abort record comes only once no job of the pair holds the FFT, so a
disable waits for the whole pair to leave the FFT, and a generation change
never meets a pair still queued. The record of a first job that finished can
still reach vrx_sync after the abort record of its pair, because vrx_peak
forms it after the read-out, vrx_ofdm after the hand-off, and vrx_sync takes
abort records first. The abort record of a pair therefore carries FIRST_DONE,
which is set when the first window finished, and the pair retires on the
later of its abort record and, with FIRST_DONE set, the record of its first
window. What the abort record does to the channel's outstanding jobs depends
on which came first:

.. list-table::
   :header-rows: 1

   * - Abort record
     - Outstanding after it
   * - FIRST_DONE clear (the first job did not finish)
     - none, both jobs retire
   * - FIRST_DONE set, the first record already taken
     - none, the second job retires
   * - FIRST_DONE set, the first record not yet taken
     - the pair stays outstanding, and the abort is held

The pair must stay outstanding while the abort is held, because vrx_sync
drops records of a channel with nothing outstanding, and a dropped first
record would leave the abort held for good. A held abort keeps its cause in
the context, writes no job and does not close the channel. The first record
then ends the pair as the abort record would have: an open packet ends with
OVERFLOW and the search restarts after the second window. When the first
record came before the abort record, the abort record retires the pair at
once.

A held abort ends within P = 2,048 cycles of its abort record (see Start
bound). The first job left the FFT before the abort record was sent, and
vrx_sync takes the record of a job that left the FFT within P. Every job that
finishes sends exactly one record, so a held abort ends in every case, but
the figure assumes the conditions of Start bound.

A disable that comes while an abort is held only marks the channel as
cancelled. The first record then closes the channel as a cancel does: an open
packet ends with DISABLED and with no OVERFLOW end status before it, the
search does not restart, and a pending enable takes effect afterwards. The
overflow flag and its interrupt were already raised when the window was
overwritten, but the packet is not counted in CH_ABORT_OVERFLOW. For example,
with job 3's window overwritten while queued and job 2 still to send its
record, a disable ends the packet with DISABLED on job 2's record.

No record of a retired pair is therefore ever in flight. An enable held
pending during the disable takes effect only after both records, so the
generation of a late record can never come back, however many enables
follow. For example, a channel disabled while E1 is past its load and
enabled, disabled and enabled again gets the abort record CANCEL with
FIRST_DONE once E1 has left the FFT and E1's record up to 140 cycles later.
Only then does it close and start the next generation, once.

A capture ends a packet only on a HEADER record, when no pair is outstanding.
An abort ends the packet with OVERFLOW as for any job, and the fresh grid
after it starts from the second window of the pair, not the first.

Start bound
~~~~~~~~~~~

Every figure in this section assumes TICK_CYCLES 1,200, input samples at
their nominal rate and a sink that keeps ``m_axis_tready`` high, so that no
job waits for output room. Times in samples are samples of a 500 kHz channel
(1,200 cycles). A channel at a lower rate is never the worst case, because its
windows are longer in time and the work per window is the same.

A CSS job of ``L = 2^l`` points holds the FFT for at most
``T_CSS(L) = 2L (l + 2) + 24 l + 135 + ceil(4L / 7)`` cycles from dispatch to
the release of the buffer, including its read-out, the 58 bins that the peak
unit reads again for the path tests and the ring-write stalls of its load. An OFDM job of M points holds it for at most
``T_OFDM(M) = 2M (m + 1) + 24 m + 64 + ceil(4M / 7) + 32 M``, because the
hand-off to vrx_ofdm takes at most 32M cycles (an odd training job at M = 256
asks the reciprocal for each of 192 subcarriers). A payload job in capture mode
takes up to 36M cycles (8,441 at M = 256), because each equalized value waits
for the whole tracking rotation before its products. The bounds below leave
capture mode out. It is a measurement mode, and with it the six-channel builds
at MAX_SF 8 and 9 would miss the retransform chain by a few samples. The load ends at most
``4L + ceil(4L / 7)`` cycles after dispatch. The longest job is
``T_max = max(T_CSS(2^MAX_SF), T_OFDM(256))``, 117,452 cycles at MAX_SF 12 and
13,203 at MAX_SF 8 and 9. vrx_sync writes a channel's next job at most
``P = 2,048`` cycles after the last job of the link before it released the
FFT, or after the link's abort record. For a held abort (see Paired jobs), P
counts from the later of the abort record and the record of the pair's first
window, which can come up to about 140 cycles later for a CSS first job. The
hold only delays the search after an aborted packet, so no chain bound below
changes. Assertions check the hand-off and P.

A ready job of a channel at rate code r starts within

``B_start = 2 NUM_CHANNELS T_max 2^r``

cycles, 1,879,232 for a 500 kHz channel in the default build, counting only
the cycles in which the job was eligible. The argument: a job passes a waiting
job only with an earlier overwrite time. Every other channel holds at most
``2^r`` rings' worth of such windows, which is at most ``2^(r+1) T_max`` of
work, the first window of a pair is the one job of the own channel that can be
ahead, the running job finishes first, and a preempted search job is repeated
at most once. An assertion checks the bound on every ready job, the second
window of a pair counted from its own readiness. The chain bounds below do not
depend on B_start.

B_start bounds the wait of one job, but not a chain, in which each link is
queued only when the record of the link before it is back. The links of a
packet are: each search window, each aligned window, E1 with D1, DF or E2,
each header window, jobs 0 with 1, jobs 2 with 3, and each payload window. Two
further bounds cover chains.

Demand bound. Each window has a latest offer: the time its data is in, or,
when that is later, the latest time at which the record of the link before it
can be back (below). Let ``D(x)`` be the largest total cost of the jobs of one
channel whose latest offer is at or after some time t and whose deadline
(overwrite point less G) is at or before ``t + x``, over every t and every packet
at every SF and M, with each SEARCH job counted twice for a preemption. A job
whose data came in before t but which is offered after t still runs after t,
which is why the latest offer counts and not the data. Let R
be the smallest x from which on

``T_max + 2,400 + NUM_CHANNELS D(x) <= x``

(in cycles, the 2,400 covering the deadline's rounding to ticks). Then a window
offered to the queue at least R before its deadline is loaded before it,
because the FFT can only serve jobs with earlier deadlines and one job started
before. The latest offers depend on R, so R and the offers are evaluated
together, starting from the arrival of the data, until R no longer grows. R is
100 samples in the default build, 48 at MAX_SF 11, 24 at MAX_SF 10, and 14 at
MAX_SF 8 and 9 with at most six channels.

Interference bound. Let ``W(x)`` be the largest total cost of the jobs of one
channel, SEARCH counted twice, whose window starts after ``t - RING_LEN - T_max``
and is complete by ``t + x``. In any interval of length x the FFT serves the
other channels for at most ``I(x) = T_max + (NUM_CHANNELS - 1) W(x)``. A link k
of a chain is then loaded by the latest, over the links j up to k, of the time
its data is in plus the smallest x with
``x >= I(x) + sum over links j to k of (T + P)``.

A link is offered when its data is in and the record of the link before it is
back, which is at most ``T - 4L - ceil(4L/7) + P`` after the earlier link's
load ends, its deadline if the demand bound is used for it. A window is shown
to be loaded in time when it is offered at least R before its deadline, or
when the interference bound loads it before its overwrite point. The first
pair's lead G exists for the link from job 1 to jobs 2 and 3, whose windows
are older than job 1's. Without it the record of job 1 can come back after the
first training window is overwritten at six channels and MAX_SF 9, where jobs 2
with 3 miss their deadline by 99 samples (``chain_bound.py --no-lead``).

``make chain-bound`` evaluates both bounds over every link of a packet at
every SF from 7 to MAX_SF, M of 64, 128 and 256, and T_c, e and the edge case
at their extremes, for eight channels at MAX_SF 10 to 12, six channels at
MAX_SF 8 and 9, and the small build. It gives, for every chain, the least slack between the time a window is
offered and its deadline, which must not be below R. Every window of the
table is shown by the demand bound, and the interference bound serves to
bound the time at which records come back:

.. list-table::
   :header-rows: 1

   * - Chain
     - 8 channels, MAX_SF 12
     - 1 channel, MAX_SF 8
     - 6 channels, MAX_SF 9
   * - R
     - 100
     - 14
     - 14
   * - search windows
     - 2,048
     - 512
     - 256
   * - aligned windows
     - 2,048
     - 512
     - 256
   * - E1 with D1
     - 2,048
     - 512
     - 256
   * - DF or E2
     - 2,048
     - 512
     - 256
   * - header windows
     - 1,856
     - 512
     - 245
   * - jobs 0 with 1
     - 2,109
     - 128
     - 128
   * - jobs 2 with 3
     - 2,372
     - 199
     - 84
   * - payload windows
     - 2,924
     - 512
     - 422

Every chain therefore meets the ring at these builds, and a packet at full
load is never aborted for overwrite. The bounds hold for NUM_CHANNELS from 1
to 8 at MAX_SF 10 to 12, and from 1 to 6 at MAX_SF 8 and 9, because fewer
channels only lower every term. The 768-sample ring of MAX_SF 8 and 9 is too
short for more: at seven channels R grows to 91 samples against the 84 that
jobs 2 with 3 keep, and at eight to 278. A build outside that range stops at
elaboration.

Errors and mode changes
-----------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - A packet job aborted (overflow or overrun)
     - the channel returns to SEARCH with a fresh grid starting at the end of
       the aborted window, its start plus its length (for a pair, of the
       second window)
   * - Header CRC or field check fails
     - no metadata, header error counter, interrupt, back to search
   * - Sync word mismatch
     - sync failure counter, back to search
   * - Stronger preamble during the header (see Capture)
     - packet dropped without end status, capture counter, back to ALIGN
   * - Window about to be overwritten before its load ends
     - job aborted, overflow flag; a search window is skipped, a packet ends
       with OVERFLOW
   * - LLR FIFO without room until the deadline
     - job aborted; an open packet ends with OUTPUT_OVERRUN, which sets neither
       the overflow flag nor its interrupt; a first header job aborted this
       way ends the packet before it opens, with no burst and no counter
   * - Channel disabled
     - at a job boundary: a queued job or one in its load is cancelled, a job past
       its load finishes, an open packet ends with DISABLED, also when a pair's
       abort is held for its first record (see Paired jobs)
   * - Channel enabled while its disable is still in progress
     - held pending (CH_STATUS.PENDING) until the old job has retired and the end
       status is queued
   * - Sample for a disabled or absent channel
     - accepted, dropped and counted
   * - Reciprocal of zero
     - saturates, that subcarrier's LLRs are zero
   * - APB access to an unmapped address
     - PSLVERR, read data zero, no effect

A channel becomes active, and CH_STATUS.STATE leaves IDLE, at most 256 cycles
after the APB write that sets its ENABLE bit (the shared state machine may be
busy with another channel's record). Samples of the channel accepted before
that are dropped and counted in CH_DROPPED, so software waits for SEARCH before
it starts the channel's samples. Mode fields of a channel (SF, BW, sync word,
K, EQ_CAPTURE and LLR_SHIFT) are sampled when the channel becomes active. Enabling a channel restarts its
SEQUENCE at zero and leaves its counters unchanged. Out-of-range values act as the nearest legal one: SF below 7
as 7 and above MAX_SF as MAX_SF, BW 3 as 2, DET_LOG2K 0 as 1 and 3 as 2.
K is at most 4 because a run of 8 windows ends so late in the eight-chirp
preamble that the aligned grid can start past the first sync-word chirp. NCO frequency and gain take effect at the channel's next
sample. Jobs, results and context write-backs carry the channel's generation
bit, and any that carry an old generation are dropped.

Reset
-----

``rst_n`` is a synchronous active-low reset, and rst_n low at one rising edge
of clk is a full reset. While it is asserted,
``s_axis_tready``, ``m_axis_tvalid``, ``s_apb_pready`` and ``irq`` are low, and
every context, queue, FIFO and counter returns to its reset value. RAM contents
are not cleared, and nothing reads a RAM word before it has been written. Each
channel's ENABLE bit is that channel's own reset as described above. The
generation bit toggles when the channel becomes active. When ENABLE is cleared,
a queued job or one in its load is cancelled. A job past its load finishes and
sends its burst and record. The job has retired once its record or abort has
been taken by the state machine (a pair once its second record has, or its
abort record and, with FIRST_DONE set, the record of its first window, see
Paired jobs), and only then is the DISABLED end status of an
open packet queued, the channel deactivated and a pending enable allowed to
take effect.

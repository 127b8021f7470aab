Design review
=============

Each row below is one fault, shown with a failing case, with its severity,
the fix in the specification or the reason there is none, and the test or run
that covers it. A row marked open has no fix or no test, and says why. Each
section says what was read for it and what was run.

First review
------------

The plan was read independently against the requirements before any RTL was
written, with concrete cases worked through it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - SF7, f = 10.5, t = 0: the grid moved by the integer part of U, the
       aligned peak was frac(U), and f came out as 10.25
     - high
     - align by R = round(U) and solve on the aligned grid. The offset comes
       from the fine solution (specification, Offset solution), not from the
       sync-word windows
     - top-level ``pkt_sf7`` to ``pkt_sf12`` and ``frac_half_bin``, the bias
       sweeps of ``test-frac`` and ``frac-full``, and the sync unit test
   * - f = +N/4 aliased to -N/4 because (f, t) and (f - N/2, t + N/2) give the
       same peaks
     - high
     - near the edges, the sign of f comes from the stronger down window
     - top-level ``foff_edge_*`` at SF7 and SF12, sync unit test
   * - U = 127.5 at N = 128 averaged as 63.5 when the windows reported 127.5
       and -0.5
     - high
     - average signed offsets from the first detecting peak, modulo N
     - top-level ``peak_wrap`` and ``frac_peak_wrap`` (U = N - 0.5), sync
       unit test (wrap with a fraction, rounding)
   * - after 2.4 hours at 500 kHz a 32-bit index wrap moved the ring slot by
       4,096
     - high
     - count indices modulo 3 x 2^30 and take every difference modulo that
     - top-level ``index_wrap`` (build with INDEX_START just below the wrap),
       ingest unit test
   * - at SF12 the capture history no longer held the capture of the header
       start when the metadata was built
     - high
     - keep the newest capture per channel, copy it at the offset solution and
       report the signed offset to the header start
     - every top-level packet test checks TIMESTAMP and OFFSET against the
       testbench's own cycle count; ``timestamp_loaded`` does so at SF7 and SF12
       while four SF12 search channels keep the FFT busy
   * - LLR FIFO nearly full when a header is accepted: the shared state
       machine waited for room and stalled every channel
     - high
     - room for metadata and end status is a dispatch condition of the first
       header job
     - scheduler unit test (reservation and overrun); top-level ``sink_stall``,
       where TREADY is held low while two channels stream payload and a third
       passes its header, and a fourth channel is still detected
   * - disable in the middle of an LLR burst, or an immediate re-enable that
       let a late result land in the fresh context
     - high
     - disable acts at a job boundary, jobs and records carry a generation bit
     - sync and scheduler unit tests; top-level ``disable_mid_packet``,
       ``reenable_immediate`` and ``tb_enable_reset``
   * - SF7, M = 256, a residual of 0.02 bin left about -23 dB of intercarrier
       interference in H
     - high
     - transform both training windows again with the corrected rotation
     - OFDM unit cases ``fine``, ``second_pair`` and ``second_pair_turns``,
       sync unit cases of the four training jobs and the corrected frequency,
       ``evm_sf7_m256_residual`` in ``test-evm`` and ``evm-full`` (-41.3 dB
       over 1,024 symbols on the RTL with a one-sample back-off, not rerun.
       The test plan, Results under EVM at the port, gives this RTL's
       figures)
   * - M = 64 at 20 ppm over 1,024 symbols: drift and rounding pushed the
       window into the next symbol
     - high
     - every OFDM window starts b = M/64 samples inside the prefix, placed
       from the floor of the fine timing (Review of the tracking half and
       Review of the window back-off)
     - back-off in every top-level packet test and ``track_drift_m64``, the
       EVM runs at 20 ppm (``evm_*`` in ``test-evm`` and ``evm-full``) and
       ``ppm20_long_m256`` (``test-top-full``); the back-off through a
       band-limited channel is an open row of Review of the tracking half

Second review
-------------

The same plan was read a second time in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - f = 0, t' = 0.25, s1 = s2 = N/2: the wrap inside each sync chirp
       becomes a 90-degree phase step and the sync windows' peak moves to
       -0.13 bin, so f comes out as -0.19 bin
     - high
     - the fractional offset solution models the phase step at the known wrap
       positions (specification, Offset solution)
     - top-level ``frac_sync_step``; the sync-word windows are never used for
       a fraction
   * - M = 64, taps 0.7 at delay 0 and 1.0 at delay 6: timing locks to the
       strong late path and the window takes 4 samples of the next symbol
     - high
     - place OFDM windows from the earliest significant path within one prefix
       of the strongest (specification, OFDM windows)
     - peak unit test (EARLY), sync unit cases of e at every M, top-level
       ``early_path_m64`` (e = 6 and its mirror e = 0), and
       ``evm_m64_early_*`` and ``evm_m64_late_*`` in ``test-evm`` and
       ``evm-full``
   * - f = N/4 - 0.5, U' = 0: the partial down window wins by 3.5 dB because
       of a half-sample phase step, and the wrong sign of f is chosen
     - high
     - with fractional timing, the edge decision compares windows N/4 before
       the first and N/4 after the second down window (specification, Offset
       solution)
     - top-level ``frac_edge_sf7`` and ``frac_edge_sf12`` (full), sync unit
       tests of the E1 and E2 sign decision
   * - M = 64: the largest word of stage 5 is written by its last butterfly,
       stage 6 starts unscaled and bin 15 overflows
     - high
     - drain the butterfly pipeline between stages and decide the scale after
       the last output is checked
     - FFT unit test, case ``late_max``
   * - two quick disable and enable pairs bring a one-bit generation back to
       its old value, and a stale SF12 result is taken by the new SF7 context
     - high
     - a re-enable is held pending until the old job has retired
     - sync unit test, case ``reenable_pending``
   * - MAX_SF = 8: a 384-sample ring cannot hold both training symbols at
       M = 256, so every such packet ends with overflow
     - high
     - RING_LEN = 1.5 x 2^max(MAX_SF, 9), 768 samples at MAX_SF 8
     - top-level ``small_m256`` on the NUM_CHANNELS = 1, MAX_SF = 8 build

Review of the changed plan
--------------------------

This reading covers the plan with the fixes of the first two reviews (ring
floor, pending re-enable, drained FFT stages, control FIFO and credits, K as
a power of two, INDEX_START, the start bound, and the fixed waveform and
register details), read against the requirements in the same way. Nothing
was run for it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - a payload job reserving 84 beats is cancelled in its load, and nothing
       returns the credits; three such events starve every header
     - high
     - the scheduler returns the reservation of every aborted or cancelled
       job, the state machine returns the packet's 5 beats whenever a header
       does not end good, and credits, reserved beats and FIFO beats always
       add up to 256
     - scheduler unit test (credits, cancel, overrun); sync unit tests
       ``credit_release_on_abort``, ``credit_release_on_crc``,
       ``credit_release_on_field_check``; top-level ``sink_stall``
   * - a DISABLED end status queued at the disable overtakes the LLR burst of
       the job that is still running
     - medium
     - the generation toggles at activation, a job past its load sends its
       burst and record, and the end status is queued only after the record
       or abort has been taken
     - sync unit tests ``disable_in_header``,
       ``disable_payload_job_finishes``, ``disable_after_last_symbol``;
       top-level ``disable_mid_packet``
   * - with the sink stalled, a payload job waiting for room holds the queue,
       and the start-bound assertion fires in a legal test
     - medium
     - only eligible jobs (room available or none needed) compete, and the
       bound counts eligible cycles only
     - scheduler unit test; top-level ``sink_stall`` with the start-bound
       assertion of the block checker, which counts eligible cycles only
   * - K = 8 at SF7 with f = +20: the aligned grid starts past the first
       sync-word chirp and every such packet fails
     - medium
     - K is 2 or 4 (DET_LOG2K 1 or 2)
     - sync unit tests ``k8_clamped``, ``k8_clamped_sf9``, ``k1_clamped``
   * - INDEX_START near the wrap while the ingest clears the slot to 0: the FFT
       reads slots that hold no sample
     - medium
     - the slot starts at INDEX_START mod RING_LEN
     - top-level ``index_wrap``, ingest unit test (wrap build)
   * - M = 64, taps 1.0 at 0 and 0.5 at 7: b = 2 leaves an ISI floor of about
       -22 dB for a channel that fills the prefix
     - medium
     - windows from the floor of the fine timing with b = M/64, which serves
       a spread up to M/8 - b - 0.7 samples (specification, OFDM windows), 6
       at M = 64, so the 7-sample spread of this case is not served
     - ``evm_m64_*`` (6-sample spread at M = 64) in ``test-evm`` and
       ``evm-full``; open for a spread above M/8 - b - 0.7
   * - capture mode at M = 256 with BPSK reserves 21 beats and writes 84
     - medium
     - a payload job in capture mode reserves D/2 beats
     - OFDM unit test (capture cases) and top-level ``eq_capture``
   * - TICK_CYCLES = 16 breaks the modulo-2^16 deadline compare
     - low
     - TICK_CYCLES must be the cycles of one 500 kHz sample
     - specification only, no test
   * - SF left at its reset value 12 in a MAX_SF = 8 build aborts every search
       job; BW = 3 breaks the deadline compare
     - low
     - out-of-range mode fields act as the nearest legal value
     - sync unit tests ``sf_high_clamped``, ``sf_low_bw_clamped``
   * - a fast disable and enable meets a sample still in the ingest pipeline,
       which then advances the fresh phase accumulator
     - low
     - a sample in flight when its channel is deactivated is dropped
     - ingest unit test, with a disable one cycle after a sample; the
       limit cycle of the ingest pipeline is not tested
   * - ring-write stalls lengthen the load, so L/2 understates them
     - low
     - T_max uses ceil(4L/7) stalls, B_start is 1,879,232 cycles
     - scheduler checker constant

Review of the fractional offset solution and pilot tracking
-----------------------------------------------------------

This reading covers the fractional estimator, the fractional offset solution
with its extra down windows, and pilot tracking, read independently in the
specification against the requirements. The review modelled the algorithm in
double precision (continuous-phase chirps with fractional delay and clock
offset, no fixed-point FFT) and reproduced the plan's own bias figures.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - SF7, f swept in 1/64 bin with four timing fractions: the error exceeds
       0.02 bin in 24% of cases for 8 <= abs(f) < 16 and reaches 0.49 bin near
       B/4, because the chirp boundary inside the aligned windows puts a phase
       step into both the up and the down window
     - high
     - the aligned windows give only a coarse solution; the fine solution
       takes one down window and one header symbol of value 0 (a padding
       symbol), both started within a sample or two of a chirp boundary, so
       no step falls inside them (specification, Offset solution)
     - the bias sweeps of ``test-frac`` and ``frac-full``, the double-precision
       check of ``test-model`` over the whole range, top-level
       ``frac_edge_sf7`` and ``frac_edge_sf12`` (full)
   * - SF7, K = 2, f = -10.53 with the boundary 71.5 samples into a search
       window: the search peak is biased by a bin, U' = 0.48, the second sync
       window peaks at 34 against 32.48 and the packet fails noise-free (about
       1% of random offsets)
     - high
     - the preamble and sync-word tests compare peak bins with the peak bin of
       the last aligned preamble window (0 at the start of the aligned grid)
     - sync unit tests of the reference bin (a test bug that drops r is
       caught), and every top-level case with a fractional offset
   * - SF7, a residual of 0.02 bin at M = 256 leaves -19.5 dB EVM with pilot
       tracking alone, and a residual of 0.49 bin aliases the training-pair
       estimate
     - high
     - the training-pair fine frequency with the repeated training transforms
       (specification, Training and channel estimate); the CSS error must stay
       below 4N/(9M) bin
     - ``evm_m256_*`` and ``evm_sf7_m256_residual`` in ``test-evm`` and
       ``evm-full``, and the model test of the second pair (a 0.02-bin
       residual leaves at most 4 LSB of psi)
   * - SF12 with eight 500 kHz channels: E1 becomes ready at A_j + 3,072 and
       its record can come back so late that D1 has 1,409 samples of slack,
       below the start bound of 1,565 samples; E2 after D2 likewise
     - medium
     - E1 and D1 are queued as one paired job, so D1 is offered when its data
       is in, with 2,048 samples to its deadline; the chain bounds of the
       specification (Start bound) show every window of a packet loaded in
       time, against R = 100 samples instead of the start bound
     - ``make chain-bound``; ``test-sched`` pair cases; ``test-sync``
       ``pairs_in_one_packet`` and the pair abort and cancel cases
   * - CORDIC of 16 iterations starting at i = 0: a vector at 170 degrees
       comes out at 99.88 degrees
     - medium
     - both modes first rotate by a multiple of a quarter turn
     - OFDM unit test, case ``cordic`` (every angle, quarter turns, axes), and
       ``test-track`` on the model
   * - M = 64, tau = 0.5 sample: stepping the angle by alpha per data
       subcarrier skips pilots and DC and leaves 19.7 degrees at k = 24
     - medium
     - step alpha once per subcarrier index, starting from
       theta - (3M/8) alpha
     - OFDM unit test, every rotated product against the exact rotation by
       theta + k alpha; ``test-track`` reproduces the 19.7 degrees of
       data-only stepping
   * - capture with a fractional U_c = 63.7 gives a grid start of 64.3, which
       is not an index
     - low
     - align the capture by R_c = round(U_c) and keep U' = U_c - R_c
     - sync unit test (capture with a fraction), top-level
       ``capture_stronger``
   * - SF7, f = -28.625 with fractional timing: the packet's own header
       windows of value 0 reach 3.2 times the preamble reference, so
       CAP_THR below 3.2 with CAP_K <= 2 drops a good packet
     - low
     - a CAP_THR below a floor acts as the floor and reads back as written.
       The floor is 96 (6.0), because the header windows sit on bin centres
       (Review of the leading bin, the header groups and g)
     - ``test-model`` (value-0 header windows against the floor), top-level
       ``capture_floor``
   * - SF7, f = -8.64: T reported from the biased search-window U is 55.947
       against 56.620
     - low
     - report T = t' + R
     - sync unit test, and every top-level packet case compares T with the
       model
   * - t = N/2 - 2^-11 rounds to +N/2, outside the range and past Q11.8 at
       SF12; the rounding of OFFSET and of the U average was not stated
     - low
     - round first, then reduce; every rounding is stated
     - sync unit tests of the F, T and OFFSET rounding ties
   * - the example sync-peak shift did not reproduce, and used s1 = s2,
       which the same section does not allow
     - low
     - example restated without the figure
     - specification only


Code review of the receiver RTL
-------------------------------

The receiver RTL, as first integrated, was read unit by unit against the
specification, and its CI was run from a clean clone. One finding is a design
fault.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - the context store selected one of eight 563-bit words with a variable
       part-select, which synthesis built as barrel shifters: 57,547
       multiplexer cells and 4,511 reset flops, over a third of the block
     - medium
     - one word per channel with a one-hot write and an AND-OR read, a reset
       on the flags and STATE only, and AND-OR selects of the per-channel
       configuration (16,971 cells in the store on this RTL in
       ``make synth``)
     - ``make synth`` (Cells by unit), the sync unit test,
       and every top-level case, which starts from random initial flop values


Review of the tracking half
---------------------------

This reading covers the second training pair, the slip limit of 5/8 sample,
the earliest-path advance and the wider TRAIN_INDEX, read independently
against the requirements before the sync unit used them, with small
calculations and runs of the reference model over an exact channel. Three
rows come from elsewhere. The row on the sinc resampler comes from the model
study of the EVM channels (``make evm-study``), the row on the tracking angles
from the OFDM unit test, and the row on the wait for psi from asking which
one-line faults the unit test would miss. The open rows are listed in the
README (Known issues).

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - M = 64, taps 0.7 at 0 and 1.0 at 6, 20 ppm: windows placed from
       round(t') with b = 2 start at the early edge of the 2-sample range free
       of intersymbol interference, and the model gives -7.7 to -17.5 dB
     - high
     - windows start from floor(t') with b = M/64, so the start lies in
       [-b, 1 - b) of the earliest path's symbol and a spread up to
       M/8 - b - 0.7 samples is served (specification, OFDM windows). At
       M = 64, b = 1, the start lies in [-1, 0) and the spread served is
       M/8 - 1.7 samples
     - the M = 64 cases of ``test-evm`` and ``evm-full`` and the top-level
       case ``early_path_m64``
   * - two complex taps with a drift of 0.6 sample: theta from the plain sum
       of the pilot products is off by alpha times the power-weighted mean
       pilot index, about -30 dB at M = 256
     - high
     - C is summed from the pilot products rotated by -k alpha in a second
       pilot pass
     - OFDM unit case ``track_skew`` (taps 0.7 and j six samples apart, drifts
       of 0.5 to 0.6 sample) with a direct check of theta, and the M = 256
       cases of ``test-evm`` and ``evm-full``
   * - SF12 at 20 ppm: the timing drifts over the header, so the training
       windows sit up to 0.54 sample off the fine timing, which slips do not
       see
     - high
     - open: re-time from the last header symbol (always padding) before the
       OFDM windows; not built
     - open. The SF12 cases of the EVM matrix exercise it, and the six
       that ran whole in ``evm-full`` meet the target (Review of the window
       back-off)
   * - single path, no noise, FRAC below -0.4 or a chirp boundary inside D1:
       EARLY sets false bits, e >= 2 in about a quarter of a sweep at SF7 and
       SF10, about -12 dB on a channel whose weak path is late
     - high
     - the map is taken from the fine down window, which holds no chirp
       boundary, on bins windowed with ``1 - cos/2`` and a magnitude estimate
       (specification, Earliest path)
     - ``test-model`` and ``test-peak`` single-path sweeps at every 1/64 bin,
       the peak checker's own model of the rule, ``make path-sweep`` (0 of 390
       packets with a bit, worst bin -22.2 dB), top-level
       ``evm_echo_m64`` and ``evm_echo_sweep_m64``
   * - an early path 0.24 against 1.0 five samples later is below the 1/16
       threshold and costs -22.7 dB
     - medium
     - bits are set above 1/8 of the peak in windowed amplitude (-18 dB)
     - ``test-model`` (e = 5 at six fractions), ``test-peak`` weak-path
       windows, top-level ``evm_weak_first_m64`` and ``evm_weak_early_m64``
   * - at 0 dB SNR at SF7, one of about a hundred M = 256 packets gets a
       false e from noise in one window
     - medium
     - open: require the bit in two maps, or a noise floor
     - open
   * - at 5 dB SNR, a single noisy DRIFT reading makes a wrong slip in 2 to 6%
       of symbols
     - medium
     - the window moves on the drift filtered with weight 1/8 (the slip level
       L of the specification), with the limit of 5/8 sample kept for
       hysteresis and one sample taken off L at a move
     - ``make slip-study`` (model, wrong moves at 5 dB SNR with single
       readings and with the filtered drift),
       sync unit cases ``slip_outliers_m64``, ``slip_level_limit_m64``,
       ``slip_steady_drift_m128``, ``slip_level_after_move_m128``,
       ``slip_repeat_m256_early``, ``drift_eq_capture``,
       ``slip_level_new_packet`` and ``slip_level_disable_reenable``, the
       top-level cases ``slip_in_pilot`` and ``repeat_in_pilot``
   * - two near-equal paths two samples apart: the up and down peaks lock to
       different paths and f is off by a whole bin, beyond the range of FINE
     - medium
     - fixed: the fraction is taken on the leading path (Review of the
       leading path, the preamble slack and the floored T_c)
     - ``near_paths_sf7``, ``near_paths_sf7_mirror`` and
       ``near_paths_sf7_set`` in ``test-top`` (the mirror's known failure is
       one equalized symbol)
   * - MAX_SF 9 with eight channels: each retransform job is queued only
       after the previous record, and the start bound alone does not show
       that the chain meets the ring
     - medium
     - jobs 2 and 3 are queued together, jobs 0 and 1 take the deadline of
       the first training window less RING_LEN/8, and MAX_SF 8 and 9 serve
       at most six channels (see the review of the job chains)
     - ``make chain-bound``; ``test-sync`` training pair cases
   * - the slip margin was stated against the training position only
     - low
     - restated against the earliest path's symbol under OFDM windows
     - specification only
   * - M = 256, 20 ppm, through the sinc resampler (an ideal band-limited
       transmitter): with the one-sample back-off the window sits next to the
       following symbol's smeared boundary, -26.9 dB over a whole packet
     - high
     - a back-off of M/64 samples, which gives -38.9 to -39.9 dB through the
       resampler at M = 256 (model). At M = 64 a 6-sample spread leaves no
       room whatever the back-off, so that case is open (Review of the
       window back-off)
     - ``make evm-study`` (model only); the EVM cases run on the exact channel
   * - ``deep_saturate_tracked``, LLR_SHIFT 10 and 12 below the scaling that
       brings typical LLRs near 60: with theta, alpha and the rotation angles
       in 2^-16 turn an LLR near a decision boundary moves by up to 6, beyond
       the tolerance of 2 + abs(e)/16, and the specification gave no range
       of LLR_SHIFT in which the tracking fits the tolerance
     - medium
     - angles in 2^-24 turn from a CORDIC of 24 iterations on a 24-bit
       mantissa, rotations within 2^-20 abs(p) + 2, and a tracking term of the
       LLR tolerance derived in the specification (Equalizer and LLRs), which
       covers an LLR_SHIFT up to 6 below that scaling, where angles in 2^-16
       turn cover none. The rounding of H and of the pilot products is outside
       the term
     - OFDM unit test, ``deep_saturate_tracked`` (largest error 2) and every
       rotated product against 2^-20 abs(p) + 2; case ``cordic`` against the
       CORDIC's own bounds
   * - the record of an odd training job waits for psi, but psi was ready one
       cycle before the last reciprocal, so the wait never acted and a fault
       that removed it would pass every test
     - low
     - kept; with the CORDIC of 24 iterations psi comes eleven cycles after the
       last reciprocal, so the wait holds every estimate record that the peak
       side does not delay, and an assertion checks that no estimate record
       leaves before psi
     - OFDM unit test: every estimate record of case ``cycles`` (no peak
       requests) must be held for psi, FINE is checked in every record, and
       ``a_fine_before_record`` in the bound checker

Review of the window back-off
-----------------------------

This reading covers the back-off of M/64 samples for every OFDM window and
for the grid after a packet, in place of one sample. The rule was read
independently against the requirements, with runs of the reference model
over both channels on single seeds and no RTL simulation. The rule addresses
two faults only in part, because a full fix needs a measure of the spread or
the re-timing over the header, and neither is built. Every open row is in the
README (Known issues). The reading found no fault in the grid after a
packet, in the phase ramp that b puts into H (it cancels in the pilot
products) or in the window's distance from the earliest path's prefix when e
is right.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - M = 64, single path, SF7, sinc resampler, 20 ppm: b = 1 gives -26.6
       to -36.9 dB over eight packets, below the target in seven; b = 3 gives
       -35.0 to -38.3 dB. M = 128, taps at 0, 5 and 10: b = 2 gives -33.8 dB,
       b = 4 gives -40.0 dB. The smear is a number of samples, not a share
       of M
     - high
     - open: a back-off of three or four samples where the spread leaves
       room, chosen per packet from a spread measured in D1 like EARLY; not
       built
     - ``make evm-study`` (model only) for the existing cases; the M = 128
       case through the resampler is not in it
   * - SF12, M = 64, single path, exact channel, +20 ppm: the timing drifts
       over the header by up to 0.53 sample before the training windows, so
       the window passes the end of the prefix before the first repeat,
       -31.2 dB over the packet (b = 2 gives -46.8 dB). SF12, M = 128, taps
       at 0 and 13, -20 ppm: -34.3 dB. The spread served is about M/8 - b -
       1.2 at SF12
     - high
     - open: re-time Q_0 from the last header symbol and carry the drift to
       the training windows (the SF12 row of Review of the tracking half);
       not built
     - open. On this RTL ``evm-full`` gives -46.6 and -46.4 dB for
       ``evm_sf12_m64_single_p20`` and ``_m20``, -43.5 dB for
       ``evm_sf12_m128_early_m20`` and ``_p20``, and -41.8 and -41.1 dB for
       ``evm_sf12_m256_early_p20`` and ``_m20``, so the drift does not show
       in these six. The other SF12 cases have not been run whole
   * - M = 256 with a tap at 29 samples, M = 128 with a tap at 14 (within
       the prefix, beyond M/8 - b - 0.7): b = 1 gives -43.7 and -44.7 dB, b =
       M/64 gives -13.8 and -15.7 dB
     - medium
     - open: the per-packet back-off of the first row; the spread served is
       stated in the specification and the README
     - ``evm_m128_*`` (13 samples) and ``evm_m256_early_*`` (27 samples) at
       the limit in ``test-evm`` and ``evm-full``; beyond it, model only
   * - M = 256, taps at 0 and 26 samples, -20 ppm: D1 gives a false e of 2,
       and with b = 4 the window takes the next symbol, -28.9 dB (-42.3 dB
       with b = 1, -42.6 dB with e from the taps)
     - medium
     - the windowed map of the fine down window sets no false bits. The error
       term for e is open (Review of the sync-word slack and the windowed path
       map)
     - ``make path-sweep``, model only
   * - the channel model's exact and resampled packets end with the floor of
       the last instant, so the last receiver sample of a packet can be left
       zero (SF11, M = 64, +20 ppm: the last symbol reads -23.8 dB)
     - low
     - the packet ends at the ceiling, so every receiver instant inside it is
       sampled
     - ``test-model`` check of the last sample; ``test-evm`` and the
       top-level cases with a fractional delay or a clock offset run on this
       stimulus


Review of the job chains
------------------------

This reading covers paired jobs (windows known together, queued as one job),
the lead of the first training pair and the chain bounds of the
specification (Scheduling, Start bound). They were read independently against
the requirements before the RTL was written, and the bounds were recomputed
with a separate evaluation.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - eight channels, MAX_SF 9, M = 256: the demand bound counted a job only
       when its data came in after the start of the interval, so a link
       offered late (jobs 2 and 3 always are) was left out; seven other
       channels' jobs 2 with equal deadlines and one blocking job put 88
       samples of work ahead of a job 2 with 84 samples of slack
     - high
     - the demand bound counts every job by its latest offer, evaluated to a
       fixed point with R; R stays at 100, 48 and 24 samples at MAX_SF 12, 11
       and 10 with eight channels, but at MAX_SF 8 and 9 it is 278 samples at
       eight channels and 91 at seven, so those builds serve at most six
       channels (R = 14) and any other build stops at elaboration
     - ``make chain-bound`` (six channels at MAX_SF 8 and 9, eight at 10 to 12,
       the small build); ``make lint`` checks that NUM_CHANNELS 7 with
       MAX_SF 9 stops at elaboration
   * - disable while E1 is past its load: the abort record of D1 leaves when
       E1 releases the FFT, E1's record comes later, vrx_sync retires the
       channel on the abort, and after two enables the late record carries
       the current generation again; the specification claimed a pending
       enable could not reuse a generation in flight
     - low
     - the abort record of a pair carries FIRST_DONE when its first window
       finished, and vrx_sync retires the pair on the later of the abort
       record and that window's record, holding the abort until then, so a
       pending enable waits for both and no record of a retired pair is in
       flight (specification, Paired jobs)
     - ``test-sched`` ``pair_record_owed`` and FIRST_DONE checked on every
       abort record; ``test-sync`` ``pair_late_e1_record_retires``,
       ``pair_late_training2_record_retires``,
       ``pair_late_e1_record_two_reenables`` and
       ``pair_late_training2_record_two_reenables``; the bound checkers of
       vrx_sched and vrx_sync and ``sched.accounting`` assert the flag and
       the held abort

Review of the filtered slip decision and the retirement of paired jobs
----------------------------------------------------------------------

This reading covers the slip decision on a filtered drift (specification,
Sample slip) and the retirement of a paired job on the later of its abort
record and its first window's record (Paired jobs). Both were read
independently against the requirements, with small NumPy checks. The slip
rule was read as a draft, and the specification carries its corrected range
and noise figures. The paired-job rule was read together with its RTL. Every
row on it asks for behaviour to be stated rather than changed, so the RTL was
read against each row, and the specification states what the RTL does.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - the table gave L as eight times the filtered drift in 2^-11 sample,
       where a steady DRIFT D settles L at 8D, the filtered drift in 2^-11
       sample
     - low
     - L is the filtered drift in 2^-11 sample (eight times it in DRIFT
       units), in the specification and the comments
     - wording; the limits 1280 and 2048 are unchanged and checked by the
       ``slip_level_*`` sync cases and the model check ``slip_level``
   * - the range of L was claimed from a filter that never moves
     - low
     - L' stays within 1,632 and L within 1,280 in magnitude, so two bits of
       the 14-bit field are spare
     - model check ``slip_level_bounds`` (every stored L with every D),
       checker assertions ``a_level_*``
   * - a level within the verification band of a limit may move either way,
       and the text did not say how the comparison stays in step after such
       a move
     - medium
     - the specification describes the model's two placements inside the
       band, the symbols counted only for EVM while they differ, and their
       merge once they share a window
     - top-level ``slip_in_pilot`` and ``repeat_in_pilot``, which reach the
       band, and the model check ``slip_hysteresis``
   * - the window's bound of 5/8 sample plus eight symbols' drift holds only
       without noise; at 5 dB a window stood 0.77 sample from its training
       position
     - low
     - the specification says the bound is noise-free and gives the 5 dB
       figure (0.90 sample in ``make slip-study``); the EVM target is for a
       noise-free channel, and the excess is a known issue
     - ``make slip-study``
   * - the 8-bit slip count wrapped under a persistent large drift
     - low
     - sigma saturates at 127 and -128 in the RTL and the model
     - sync cases ``slip_count_saturate_high`` and ``slip_count_saturate_low``,
       checker assertion ``a_sigma_saturate``, model check
       ``slip_count_saturates``, mutant m34
   * - the window moves at a filtered 5/8 sample where the requirements say
       half a sample
     - low
     - recorded as a deviation with its reason: a window just moved reads
       -1/2, so a limit of 1/2 would move it back on noise, and 5/8 keeps
       windows within the 0.7-sample budget up to 32 ppm at M = 256
     - model check ``slip_hysteresis``
   * - an abort record with FIRST_DONE held for the first record: the
       specification did not say that the pair stays outstanding, and a
       count cleared on the abort would drop the first record and leave the
       channel waiting for ever
     - medium
     - the specification gives the outstanding count after the abort record
       in each of the three cases (FIRST_DONE clear, first record taken,
       first record still owed), and a held abort ends within P = 2,048
       cycles of its record
     - ``a_owed_outstanding`` and ``a_held_outstanding`` in the vrx_sync
       checker, ``a_held_abort_bound`` in the top checker, ``test-sync``
       ``pair_late_*_record_retires``
   * - a disable while an OVERWRITE abort is held for the first record: end
       status and the channel's next state were undefined
     - medium
     - the first record closes the channel, an open packet ends with DISABLED
       and no OVERFLOW status, the search does not restart and a pending
       enable then takes effect (Paired jobs, Errors and mode changes)
     - ``test-sync`` ``pair_late_e1_record_disable`` and
       ``pair_late_training2_record_disable``, the second against the
       reference's end status
   * - the start bound's P counted from the pair's abort record, although the
       next job is written only after a held abort ends
     - low
     - P counts from the later of the abort record and the first window's
       record; the hold only delays the search after an aborted packet, so no
       chain bound changes
     - ``a_record_latency`` in the top checker, counting from the later record
   * - the outcome table of a pair left out the second window overwritten or
       cancelled in its own load after the first job finished, and named
       OUTPUT_OVERRUN although no job of a pair reserves output room
     - low
     - two rows added (the load is abandoned and the abort record follows at
       once), OUTPUT_OVERRUN dropped for pairs
     - ``test-sched`` ``pair_record_owed`` (overwrite and cancel in the second
       load), ``a_pair_no_reserve`` in the vrx_sync checker

Review of the drafted path map and window placement
---------------------------------------------------

This reading covers drafted rules that are not in the design. They are a path
map from Hann-windowed bins, path offsets e and l with a same-path rule in the
offset solution, re-timing at the last header symbol, and a window placed in
the middle of the range free of intersymbol interference. The drafts were
read independently against the requirements, with small NumPy checks on clean
and cyclic channels rather than the project's model. The path map, the
offsets and the placement in use are the ones in the specification, and every
row below is open until a design that builds the drafted rules answers it.
Model runs of the drafts on the exact channel met -35 dB at SF7, SF10 and
SF12 for the single path and both orders of the largest spread they served,
so the drafts are worth taking up again once these rows are fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - same-path rule: the near-equal threshold (half the peak's amplitude)
       was applied to the up and the down window separately, so a path near
       half amplitude was moved to in one window only; with 0.5 ten samples
       early the windows disagreed in 381 of 1,000 draws and f came out
       5 bins off in 364
     - high
     - decide the path once for both windows and move neither peak when they
       disagree
     - open. A test with an early path of 0.45 to 0.55 at 10 and 30 samples
       in the coarse and the fine solution belongs with the rule
   * - spread served: M/8 - 2 samples holds only for paths on whole samples;
       two taps at that spread with a half-sample delay gave -24.2 dB at
       M = 64 and -26.8 dB at M = 256
     - high
     - run the EVM targets at delays 0 and 0.5 and state as served the spread
       that meets -35 dB in that run
     - open
   * - placement in the middle of the measured range gives away the room kept
       for paths below the significance threshold: 0.17 at 29 samples
       (M = 256) gave -24.5 dB against -34.6 dB with the back-off of M/64,
       and dense exponential tails at M = 64 gave -25 to -31 dB
     - high
     - keep the window near the earliest path with a capped back-off, or take
       l as the last bin above a lower threshold; add an exponential profile
       to the EVM runs
     - open
   * - the exception for the bin two from the peak reported a false
       near-equal path on the aligned windows, which hold a chirp boundary
       (15 of 1,040 single paths at N = 128), putting f_c a bin off
     - medium
     - apply the near-equal move only to windows without a chirp boundary
     - open
   * - peak bin chosen on rectangular bins and path bins on Hann bins, so near
       a fraction of 1/2 e and l came out one sample off (up to 32 of 2,048
       draws), and a path one sample away was never mapped
     - medium
     - measure path positions from the Hann maximum at the peak, or budget
       half a sample more per side
     - open
   * - the second read of the FFT buffer for the path map was not counted in
       the job's hold time, so the start bound and the chain bounds were
       understated
     - medium
     - add the second read to T_CSS and recompute every bound
     - open
   * - the drafted placement moved the windows by e in the Earliest path
       section although V already contained e
     - medium
     - one definition of e and l, measured on the fine down window
     - open
   * - no rule for a measured spread above the served spread or above M/8
     - medium
     - clamp the spread at the served value, report the clamp, and test it
     - open
   * - the context fields kept for the path choices were listed incompletely
     - low
     - list every kept field with its width and lifetime
     - open
   * - the second read was given as bins k - 33 to k + 33; it needs k - 34 to
       k + 34 (69 cycles)
     - low
     - correct the range
     - open
   * - rounding interval of the placement given as [-1/2, 1/2) where it is
       (-1/2, 1/2]
     - low
     - correct the interval
     - open
   * - the slip allowance of the placement budget did not follow the filtered
       slip decision (5/8 plus eight symbols' drift)
     - low
     - use the filtered decision's bound
     - open


Review of the sync-word slack and the windowed path map
-------------------------------------------------------

This reading covers the three bins of slack of the sync word and the
earliest-path map on windowed bins of the fine down window, with a threshold
of 1/8 in amplitude. Both rules were read independently against the
requirements, with closed-form chirps at delayed instants in NumPy and the
rules' integer formulas on 16-bit mantissas. The rows marked open are listed
in the README (Known issues).

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - SF 7, taps 1.0 and 0.9 six samples later, f = 0.5, t = 0.5, s1 = 32,
       s2 = 49: the second sync-word window peaks 7 bins below ``s2 + r``,
       beyond the three bins of slack, although six samples is the spread
       the placement serves (more than 3 bins off in 37% of windows with
       0.95 at six samples, 6% with 0.7 at 3.5)
     - high
     - fixed by the leading-bin tests of the sync word (review of the leading
       bin below)
     - ``test-model`` (the case at eight lead-ins and four echo phases, both
       flavours), ``make sync-echo-study``
   * - SF 7, K = 2, an echo of 1.0 two samples later: the first aligned
       window, still preamble, peaks two bins from r = 0 and is tested as the
       sync word, so the packet is lost (21 to 26% of packets with 0.9 to 1.0
       at two samples)
     - high
     - fixed: the preamble test allows the sync word's three bins
     - the ``preamble_r_*`` cases of ``test-sync``, ``make sync-echo-study``
   * - taps 0.7 six samples early and 1.0: the window puts a quarter of the
       early path into the bin beside it, which passes 1/8, so e = 7 in 62% of
       trials and the M = 64 window sits at the edge of its ISI-free range
       (-13 dB at 0.3 sample of drift)
     - high
     - a bit is set only at a local maximum of the windowed magnitudes, a tie
       going to the farther bin (e = 6 in about 95% of trials, 5 or 7 in the
       rest)
     - ``test-model`` (e = 6, bit 7 clear), ``test-peak`` against the
       testbench's integer rule, the peak checker, top-level
       ``early_path_m64`` and the ``evm_*_early_*`` cases
   * - taps 1.0 and 0.8 five and a half samples early, f = 13.25, t = -0.75:
       the up peak falls on the early path and the down peak on the strong
       one, so f is 2.75 bins off and the header CRC fails
     - high
     - open: take both peaks from the same path (see the row on two
       near-equal paths in Review of the tracking half)
     - ``test-model`` (the case at eight lead-ins and four phases of the
       later path, listed as a known issue)
   * - e may reach M/8, where a single path's window starts before its
       prefix; at 0 dB SNR per sample at SF 7 and M = 64 a noise bin gives
       e = 8 in 24% of packets
     - medium
     - e is at most ``M/8 - M/64 - 1`` (6, 13 and 27), the spread the
       placement serves
     - ``test-sync`` ``early_path_m64``, ``early_path_m128`` and
       ``early_path_m256`` at the limit, ``test-model`` early-rule check
   * - the rules' windows, peaks and word widths were not defined in the
       text that was read
     - medium
     - DF, E1, E2 and F_D are defined in the specification's Offset solution;
       the widths of Y and of the magnitude estimate are stated
     - ``test-peak`` and the peak checker at full width
   * - a single echo of 0.5 three samples later gives sync-word offsets of 2
       and 3 bins, and near-equal paths two samples apart up to 4
     - low
     - the specification's example figures were corrected; offsets of 4 bins
       stay open with the first row
     - ``sync_echo_sf7`` and ``sync_echo_sf9`` hold offsets of 2 and 3
   * - the example of taps 0.7 and 1.0 six samples apart takes 5 to 6 samples
       of the next symbol, not 4
     - low
     - wording corrected
     - none needed
   * - three bins of slack raise the chance that a false detection also passes
       both sync-word windows from ``(3/N)^2`` to ``(7/N)^2``, 0.30% at SF 7
     - low
     - accepted; stated in the specification
     - none
   * - the EVM target covers any spread within the prefix, but the placement
       serves ``M/8 - M/64 - 0.7`` samples
     - medium
     - open (README, Known issues)
     - ``evm_*_early_*`` at the served limit
   * - a path between two samples is mapped to the nearer bin, so e can be
       half a sample short, which the placement budget does not count
     - medium
     - open
     - open

Review of the leading path, the preamble slack and the floored T_c
------------------------------------------------------------------

This reading covers the fractional peak taken on the leading path, the sync
word's three bins of slack in the preamble test of the aligned windows, and
T_c as ``floor(t_c)``, which the design keeps at SF 7 to 10 (fourth row). The
specification was checked against the requirements with closed-form chirps
over delayed paths in NumPy, with the rules' integer formulas applied to
16-bit mantissas. The rows marked open are listed in the README (Known
issues).

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - a search window that holds 10 to 25 % of a chirp, or a chirp boundary
       near its middle, gives l = 2 or 3 on a single noise-free path (16 to
       19 % of packets at SF 7 and 9); with two near-equal paths two samples
       apart (f = 1.941, fraction 0.565) both search windows report FRAC
       +3.5, the first aligned window peaks four bins from r = 0 and the sync
       word fails (9 of 6,000 packets)
     - medium
     - search windows keep l = 0 (specification, Leading path)
     - ``test-peak`` search windows with two paths expect l = 0,
       ``test-model``
   * - the header decision is placed by U', which comes from an aligned
       window with a chirp boundary inside, and a shifted header chirp's own
       wrap spreads its peak by about a bin at timing fractions near 1/2
       (f = 29.445, fraction 0.493, taps 1.0 and 0.602 - 0.731j at two
       samples: values 16 and 20 decided as 17 and 21). Two near-equal paths
       two samples apart lose 1.0 to 1.4 % of packets over f, 4.5 to 9 % for
       f within 1.5 bins of B/4, single echoes about 0.1 %
     - high
     - fixed: header windows remove ``g = U' - T_c``, so the leading path peaks
       near 4v whatever the timing fraction, and each symbol is decided from
       five-bin power sums and the group above (specification, Header, and
       the review of the leading bin and the header groups below)
     - ``test-model`` (the row's channel at eight lead-ins),
       ``make sync-echo-study`` (near-equal paths)
   * - the floor puts a single path's or a weak echo's header peak at
       ``[0, 1)`` bin, and a U' error near B/4 adds up to 0.9 bin, where the
       decision fails (0.91 and -0.39 at 1.292 samples, f = 31.649, fraction
       0.605: 5 symbols wrong; echoes at SF 7 with f in [-32, -30.5]: 8 of
       600 lost, none with T_c rounded)
     - medium
     - fixed with the row above: the header windows remove the timing
       fraction with g, so T_c does not place the peak within its bins.
       T_c is floored at SF 7 to 10 and rounded at SF 11 and 12
     - ``test-model`` (the row's channel at eight lead-ins),
       ``make sync-echo-study``
   * - at SF 12 and +20 ppm the sample clock moves the header peaks by about
       0.4 bin before the header and 0.08 bin a symbol during it, so with the
       floor the peaks of symbols 5 to 7 reach ``4v + 2`` and all nine
       ``evm_sf12_*_p20`` cases lose their header (found by the model, outside
       this reading)
     - high
     - T_c is ``floor(t_c + 1/2)`` at SF 11 and 12, where the drift at 20 ppm
       reaches 0.5 and 1.1 bins. Because the header windows remove g, the
       five-bin groups take the drift, and near-equal paths at SF 12 are not
       lost at the header (specification, Header)
     - ``test-evm`` (``evm_sf12_m64_single_p20``, ``evm_sf12_m256_late_p20``),
       ``make sync-echo-study`` (near-equal paths at SF 12)
   * - near B/4 a D1 on two near-equal paths sits 1.2 bins high, or l
       differs between U' and D1, so s misses the edge test and f comes out
       about N/2 off (f = 31.989, fraction 0.825, taps 1.0 and
       -0.299 + 0.949j at two samples); 6 of 3,200 near-equal packets per
       tap order with f in [30, 32], and the 0.91/0.39 channel also
       without the rules of this reading (E1 72.0 against E2 72.8 at
       f = -31.809)
     - medium
     - open: widen the edge test to ``|s - N/2| <= 2`` and compare E1 and E2
       by ``P_LEFT + P_PEAK + P_RIGHT`` (0 of 16,000 in the review's model)
     - open
   * - three bins of sync-word slack are too few near B/4
       (f = -29.985, fraction 0.514, taps 0.795 - 0.472j and 1.0 at two
       samples: the second sync-word window four bins off, 2 of 1,000
       packets with f in [-32, -29])
     - medium
     - fixed: the sync word is tested by the leading bin Q and, failing that,
       by BIN against the path the grid was aligned on (specification, Sync
       word)
     - ``test-model`` (the row's channel at eight lead-ins)
   * - the noise figure of the leading test named an SNR 6 dB above the 90 %
       detection point, but the lowest RMS SNR is about 0.5 dB above it, where
       a clean window gives l > 0 in about 10^-4 of windows (3 of 8,000
       packets at SF 7 and -5.07 dB with f 1 to 1.4 bins off, RMS 0.0648
       against 0.0655)
     - low
     - the specification states the rates at the 90 % detection point, for
       offsets up to 28 (Leading path)
     - ``make lead-study`` (model). The ``frac-full`` RMS figures were
       measured on the RTL before the leading path and not rerun on this RTL
   * - sync-word shifts of 5 and 6 are legal but had no stated outcome, and
       with S1 = 5 near-equal packets fail the sync stage in 218 of 1,500
     - low
     - the register table says that such a shift is taken as written and
       that the preamble test comes first
     - ``sync_shift_near_zero_is_preamble``, ``sync_shift_plus6_is_preamble``
       and ``sync_shift_minus6_is_preamble`` in ``test-sync``

Review of the leading bin, the header groups and g
---------------------------------------------------

This reading covers the rules for echoes. The leading-path test spans 28
bins, the aligned windows are tested by their leading bin Q with BIN as the
fallback, the header windows remove g, and the header is decided over
five-bin groups. When the sync-word tests and the header decision take the
strongest integer bin, clean packets over a single echo of 0.5 to 0.8 of the
first path, within the spread that the OFDM windows serve, are lost at the
sync word or at the header CRC (the first three rows). The specification was
checked against the requirements with a NumPy rendering of its integer rules
on closed-form chirps over delayed paths. The other rows come from that check
and from the model.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - SF 7, start 297.3788, f = -14.8538, phase 0.7154 turn, taps 1.0 and
       0.7284 e^(j 2 pi 0.7141) at 4.4942 samples: U followed the echo, the
       first aligned window peaked five bins above r = 0, and a later
       detection failed its second sync-word window at ``s2 + r - 5``; four
       sync failures and no packet
     - high
     - the aligned windows are tested by Q first, the first aligned window
       takes Q up to 31 bins above r (specification, Sync word)
     - ``echo_sync_word_sf7`` (``test-top``), ``test-model``
   * - SF 7, start 372.6049, f = 11.76, phase 0.6746 turn, taps 1.0 and
       0.7516 e^(j 2 pi 0.1366) at 5.4034 samples: the echo took the
       strongest bin of five header windows at ``4v - 5``, and the header
       CRC failed
     - high
     - header windows remove g, and the symbol is the five-bin group of the
       leading path (specification, Header)
     - ``echo_header_sf7`` (``test-top``), ``test-model``
   * - single echoes of 0.5 to 0.8 at any phase within the served spread: 5 to
       8 of 60 packets lost at SF 7 and M = 64, 2 to 6 at SF 8 and M = 128,
       1 to 5 at SF 8 and M = 256 in the model
     - high
     - all of the above
     - ``echo_set_sf7``, ``echo_set_sf8`` (``test-top``), ``echo_set_sf12``
       (``test-top-full``), ``test-model`` (168 packets at SF 7, 8 and 12),
       ``make sync-echo-study``
   * - groups of five bins without the group above lose two near-equal paths
       two samples apart when both are split by a header chirp's wrap: the
       later path's lower lobe at ``4v - 3`` makes group ``v - 1`` the
       strongest (SF 7, f = -29.1, start 370.701, taps 1.0 and 0.9 - 0.283j
       at two samples; 17 of 400 at SF 7, 203 of 300 at SF 12 and -20 ppm)
     - high
     - GROUP is the group above the strongest when its sum is within
       1.25 dB. Six-bin groups do not serve, because a clean peak one bin
       above 4v then ties with the next group, which fails the SF 12 cases at
       +20 ppm in the model
     - ``test-model`` (group rule, clean-tone tolerance, the evm_sf12 cases),
       ``make sync-echo-study``
   * - with the grid aligned on an echo and r moved to the first path, the
       second sync-word window splits the first path, Q falls back to the
       echo at s2 and BIN was tested against ``s2 + r`` (SF 7, f = -22.87,
       start 311.471, taps 1.0 and -0.182 + 0.779j at 9.5 samples; 36 of 800
       echoes of 0.8 at 3 to 27 samples)
     - high
     - BIN is tested against 0 and s, the path that U followed
     - ``test-model`` (the 9.5-sample echo), ``test-sync``
   * - an echo whose delay lies within three samples of s1 puts the first
       path of a normal first aligned window near ``s1 + r``, which the first
       rule took for the sync word (SF 7, f = 1.897, start 343.546, taps 1.0
       and 0.095 + 0.663j at 14.631 samples; 7 to 10 % of 0.8 echoes at 13 to
       19 samples)
     - high
     - such a first window is held as a provisional sync-word window and the
       next window decides
     - ``test-model`` (an echo near s1), ``test-sync``
   * - noise can pass the leading test at a far bin; with the sync-word test
       by Q ahead of the preamble test by BIN, an offset near s1 = 16 ends the
       preamble early (13 of 5,528 detected packets at SF 7 and -5.5 dB)
     - medium
     - none: the order is needed for echoes near s1. The specification states
       the cost, and the losses after detection at that SNR change by one
       packet (122 against 121 of 6,000)
     - ``make lead-study`` (model)
   * - near B/4 with an echo of 0.8 at 20 to 27 samples, the aligned windows
       keep l = 0 on the echo while D1 finds the first path, so s misses the
       edge test and f comes out on the wrong side (SF 7, f = -31.954, start
       333.459, taps 1.0 and -0.747 + 0.286j at 24.682 samples; 2 of 400)
     - medium
     - the path pair fixes the reference path once per packet (Review of the
       path pair). The case of this row is received with f 0.12 bin off at
       M = 256 in the model, and no count over many packets was made
     - ``test-model`` (the five two-path packets), not this case itself
   * - T_CSS kept the three reads of the leading test, while 28 reads hold the
       buffer 25 cycles longer
     - medium
     - T_CSS, T_max and B_start follow the measured release, now 70 cycles
       after the last bin with the 58 reads of the path tests, and the chain
       bounds are computed with it
     - ``test-peak`` (release cycles), ``make chain-bound``, the start-bound
       assertion in ``test-top``
   * - the units document (Valetudinary-RX units) gave FRAC as 13 bits and
       the three reads
     - low
     - updated with the record
     - none (text)
   * - the reach of the shifted earliest-path map was given as ``30 - l``
     - low
     - ``32 - l``, which covers e = 27 for l up to 5
     - none (text)
   * - once g removes the fraction, a packet's own header windows of value 0
       sit on a bin centre and reach 4.49 times the capture reference, within
       0.4 dB of the floor of 4.5 (SF 7, f = 29.5, timing fraction 0.5)
     - medium
     - the CAP_THR floor is 6.0 (96)
     - ``test-model`` (floor margin of 1 dB), ``capture_floor`` (``test-top``)
   * - an earlier path of 0.7 six samples ahead of a path of 1.0 sits at the
       3/4 threshold of the leading test in the first aligned window, and
       when it leads, U' follows it while the stronger path takes the header
       groups two groups low (``evm_sf12_m64_early_m20``)
     - medium
     - the path pair takes the earlier path of 0.7 as the reference path, so
       e = 0 and the header sums count both paths (Review of the path pair)
     - ``test-model`` (the case check of ``evm_sf12_m64_early_m20``)

Review of the path pair
-----------------------

The path pair, the centroid limit of the fraction, the header sums over both
paths and the first-window rules were read against the requirements by a
reviewer who had no part in them, with packets worked through a
double-precision rendering of the rules. The review read the specification and
the unit document, not the RTL. The first five rows are the packets that the
previous rules lost or misread and that the change was made for.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - SF 7, M 64, taps 1.0 and 0.78 at 5.5 samples: the wrap of the second
       sync-word chirp splits the first path into two lobes of 0.72 of the
       echo, the per-window leading test found nothing, and BIN and Q fell on
       the echo six bins from s2
     - high
     - the packet decides a path pair once, and every later window finds the
       reference path by the side that holds the other path
     - ``pair_split_sync_word_sf7`` (``test-top``), ``test-model``
   * - SF 7, M 128, taps 1.0 and 0.75 at 12.6 samples, grid on the echo: the
       first sync-word window peaked on the echo at s1 = 16 within the preamble
       slack of r = 13
     - high
     - as above, Q lies on the first path at ``s1 + r``
     - ``pair_echo_near_s1_sf7``, ``echo_near_s1_sf7`` (``test-top``),
       ``test-model``
   * - SF 7, M 256, taps 1.0 and 0.73 at 0.87 samples nearly opposite in
       phase: one smeared peak, every header symbol of value 0 one group high
     - high
     - the fraction of an unpaired window stays within 1/8 bin of the power
       centroid, and the group-above rule is gone
     - ``pair_close_echo_header_sf7``, ``echo_close_header_sf7``
       (``test-top``), ``test-model``
   * - SF 7, M 64, taps 0.71 and 1.0 at 4.3 samples: U' followed the earlier
       path while the header groups took the stronger one, one group low
     - high
     - header sums over the bins of both paths of the pair
     - ``pair_weak_first_header_sf7`` (``test-top``), ``test-model``
   * - SF 7, M 64, taps 0.59 and 0.81 at 5.2 samples: DF and header symbol
       h_p led on different paths, F 2.56 bins off
     - high
     - both windows measure the reference path of the pair
     - ``pair_weak_first_offset_sf7`` (``test-top``), ``test-model``
   * - a late detection whose first aligned window is the first sync-word
       chirp left PAIR at 0 for the whole packet, so the header sums ignored
       the pair (SF 7, M 64, K 2, search from inside preamble chirp 6, taps
       0.676 - 0.140j and 1.0 at 4.257 samples; 6 of 60 such packets lost or
       misread in either order)
     - high
     - the provisional first window decides the pair too, and U' moves by its
       ``Q - BIN``. The review's study left 3 of 60 in each order, which stay
       as a known issue
     - ``test-model`` (the late detection), ``test-sync``
   * - two paths less than a sample apart show two lobes two bins apart in the
       aligned windows, which pass as a pair at distance 2, and f comes out up
       to a bin off (SF 7, taps -0.088 - 0.600j and 1.0 at 1.064 samples; 5 of
       400 with the weaker path first, 0 of 400 the other way)
     - high
     - open: starting the pair at three bins cured these but lost near-equal
       paths two samples apart. Listed as a known issue
     - ``make sync-echo-study`` (counts)
   * - S_v and S'_v overlap for D up to 4, so a bin counted twice took symbols
       of a drifting SF 12 header one group low (SF 12, M 64, -20 ppm, taps
       0.572 - 0.215j and 1.0 at 4.79 samples; 4 of 200), and the refinement
       at the fine down window moved D from 5 to 4 in the same case
     - high
     - Z_v sums each bin of the two spans once, and the refinement is gone
     - ``test-model``, ``test-peak`` (Z_v at D up to 4)
   * - the unit document still described the one-sided reads, the 3/4 test
       and one running group sum
     - high
     - rewritten with the RTL
     - none (text)
   * - the bound of 100 cycles from the last bin to the record no longer held
       with 58 reads and the centroid division
     - medium
     - the bound and the release time are measured and stated again
     - ``test-peak`` (cycle counts)
   * - T_max and B_start were not recomputed for the 30 added reads
       (117,452 and 1,879,232 cycles at MAX_SF 12)
     - medium
     - figures and ``chain_bound.py`` follow T_CSS
     - ``make chain-bound``, the start-bound assertion in ``test-top``
   * - the centroid limit also acts on an unpaired window whose OTHER is not 0
       (taps 1.0 and 0.8 at 3.0 samples: FRAC -1.04 in the first aligned
       window against -0.11 later)
     - medium
     - none: limiting only windows with OTHER = 0 raised the losses over
       close paths from 1 to 16 of 360 in the double-precision study, and the
       window that decides the pair is not the one that sets U'
     - ``test-model``
   * - figures of the noise behaviour were cited from a model that did not yet
       have the new rules
     - medium
     - measured again with the new model (``make lead-study``)
     - ``make lead-study``
   * - three paths between 0.5 and 1.0 within the served spread: 23 of 300 at
       M 64 and 31 of 300 at M 256 lost or misread (the previous rules 87 and
       133)
     - medium
     - open: the pair covers two paths. Listed as a known issue
     - none
   * - the Header example gave PAIR 4 for a channel that decides 5, and the
       FRAC range did not cover a limited estimate beyond 1/2
     - low
     - example and range corrected
     - none (text)
   * - shifts s1 and s2 within three bins of each other let a preamble
       window held as provisional pass the new s2 test
     - low
     - s1 and s2 must lie more than six bins apart, as they must from 0
     - none (register rule)

Review of the memory tiling and the layout flow
-----------------------------------------------

This reading covers the packed tiling of the one-port RAM wrapper, the register
column and the registered write of the one-read one-write wrapper, the larger
buffer allowance of the hold repair, and the order in which ``make pnr`` runs
the layouts and the gate-level checks. The reviewer read the requirements, the
changed plan, the layout and timing documents, the flow settings and the SDC,
not the RTL, and built nothing. The reviewer recomputed the tilings of every
wrapper at both builds and the budget (1,232,896 macro bits), and worked the
same-address cases of the registered write through cycle by cycle without
finding a fault.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - picking the tiling with the fewest macro bits changes the small build
       (ring 768 x 20 from 3 ``fakeram7_256x32`` to 12 ``fakeram7_64x21``,
       OFDM context from 2 ``fakeram7_128x64`` to 8 ``fakeram7_64x25``), so
       units that passed their layouts (vrx_ofdm with +3.1 ps of setup slack)
       would meet new macros, while the packed tiling itself is picked at no
       size that is laid out
     - medium
     - the plain tiling is again picked by footprint, and the packed tiling
       replaces it only where it saves macro bits. The small build keeps its
       tilings, and the packed tiling is timed only by ``make synth`` and
       simulated only by the RAM wrapper test on the macro models
     - ``make synth``, ``test-ingest`` (``ram_macros``), ``make pnr``
   * - the register column of the FIFOs (256 x 9 and 64 x 9 bits) was written
       straight from the write inputs, so in the vrx_regs layout each of its
       2,880 flip-flops would be a hold endpoint fed from an input port
     - medium
     - the column is written from the write register like the macros, and the
       bypass covers the whole word
     - ``test-ingest`` (``ram_macros``), ``make pnr-vrx_regs``
   * - the read enables of the FIFO macros still come from input ports of
       vrx_regs, with 50 ps of minimum input delay against a macro clock pin
       about 220 ps down the tree
     - low
     - none in the RTL, because registering the read enable would change the
       FIFO's fetch timing. The hold repair buffers these three pins
     - ``make pnr-vrx_regs``
   * - the plan gave the default buffer cap of the hold repair as about 1,030
       (a fifth of the synthesized cells of vrx_sched), while the repair
       counts instances after placement (1,180 buffers inserted before it
       stopped), and gave no figure for vrx_regs
     - low
     - the cap is given as half the instance count, and the layout document
       gives the hold buffers of each unit
     - ``make pnr``
   * - the plan said that the FFT RAM keeps 16 ``fakeram7_256x32``, while it
       was 2 ``fakeram7_2048x39`` before
     - low
     - corrected: the full build now packs it into 16 ``fakeregfile_128x64``
       (131,072 bits) and ``make synth`` times it
     - ``make synth``
   * - ``make gate-test`` had never finished, so adding it to ``make pnr``
       would make a check that cannot run
     - medium
     - the netlist's cells are simulated from models written from the
       Liberty files, compared cell by cell with the platform's models first,
       and the top-level case finishes in about 11 minutes
     - ``make gate-test``
   * - two large layouts at once (vrx_sync and vrx_ofdm) could need about
       20 GB on a machine of 23 GB
     - low
     - measured: a detailed route of vrx_sync took 12.0 GB and one of
       vrx_peak 11.1 GB and one of vrx_regs 9.5 GB on four cores, so
       ``make pnr`` runs the layouts one after another
     - ``make pnr``

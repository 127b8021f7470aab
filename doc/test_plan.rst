Test plan
=========

The block is verified at two levels. The hardest units have testbenches of
their own, and the whole block is run at the top level against the NumPy
transaction-level model. Expected values come from the model or from NumPy,
never from the design. Every test runs with the bound checkers of
``dv/sva/`` compiled in and with random initial state, and fails on any
assertion, on a scoreboard mismatch or when its cycle watchdog expires.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Target
     - Unit
     - What it checks
   * - ``test-fft``
     - vrx_fft
     - every size from 64 to 4,096 against ``numpy.fft`` with the error bound of
       the specification, cycle counts, tones, noise, full-scale and small
       inputs, up- and down-dechirp, rotation, aborts, the late stage maximum
       (``late_max``); ``test-fft-full`` adds random jobs with random aborts
   * - ``test-ingest``
     - vrx_ingest, RAM wrappers
     - ring words against the ingest formulas (NCO, gain, rounding,
       saturation), disabled and absent channels, samples dropped from the
       disabling write while the channel is still active (``disable``),
       interleaving, read and write collisions, the index wrap, timestamp
       captures, reset in traffic, and the RAM wrappers at every shape of both
       builds, with and without the macro models: directed lane, bank-edge,
       held-data and same-address sequences, then random traffic
   * - ``test-sched``
     - vrx_sched
     - EDF order and ties, readiness, the index wrap, overwrite aborts,
       preemption once and only before the transform ends, credits, overrun,
       cancel, deadlines across 2^16, abort records held by their consumer
       while further aborts fall due (``abort_stall`` and a random storm, each
       aborted job exactly one record, in order within its channel, and across
       channels in the turn and within the bound of the specification, which
       ``vrx_sched_abort_sva`` asserts), paired jobs (``pair_order``,
       ``pair_cancel``, ``pair_overwrite``, ``pair_preempt``: order and own
       deadlines, a cancel queued, in the first load and between the two
       windows, each window's own overwrite abort, preemption of and by either
       window), FIRST_DONE on every abort record against the model, with
       ``pair_record_owed`` setting it by a cancel past the first load, by an
       overwrite of the second after the first has left, by a cancel in the
       second's load and by an overwrite in the second's load, and clearing it
       on the jobs of two re-enables and on a first aborted in its load, two
       random runs with pairs, and a reset at a single clock edge while a job
       holds the FFT (``reset_one_cycle``)
   * - ``test-sync``
     - vrx_sync
     - detection runs, averaging across bin 0, alignment, the offset solution
       at and near plus and minus B/4, header checks, metadata fields, OFDM
       window positions, aborts, credits, disable and pending re-enable,
       capture and clamping of mode fields. Window starts, F and T are checked
       against hand-worked values, among them t_c just below and above an
       integer at SF 7, 10 and 11 (floored, then rounded) and t_c = -5.5 at SF
       11 and 12 (rounded up to T_c = -5). Further cases cover FRAC with
       leading offsets on U', D1, DF, h_p and a capture, FRAC at +29184 up and
       -29184 down, Q rounded at exactly half a bin, g in the header frequency
       and the solution, and GROUP as the header value. The sync-word cases put
       peaks three bins either side of s1 + r and s2 + r (passed) and four bins
       off (a sync failure), take aligned windows two and three bins from r as
       preamble and test one four bins from r as the sync word, move r to 3 and
       then 6 with two preamble windows, and take a shift within six bins of 0
       as written, also at exactly plus and minus six. They test Q first and
       then BIN against 0 and s with r moved to 10 (a preamble at BIN 0 and a
       sync word at BIN s1 and s2 pass, BIN near r or near s + r alone fails),
       the wide first window at r - 3, r + 31 and r + 32, and a first aligned
       window held as the first sync-word window and decided by the next (s2, a
       window within three bins of the kept Q that makes both preamble with
       count 2 and r and U' from the second, or a failure), also with s1 beyond
       r + 31. A first window is also held by BIN within three bins of s1 and
       not at four, and the window after it passes at s2 + Q_kept - s1 up to
       three bins off and fails at four. HELD is cleared by a detection after an
       abort and by a capture. The PAIR cases check AUX of every CSS job
       against hand-worked values: PAIR from the first preamble window by Q
       (also 1 for OTHER 0, 30 and -32), none from a preamble window by BIN,
       PAIR from a held first window (4 for OTHER +4, 1 for OTHER 0) and kept
       by the second window of a held pair, PAIR cleared by a detection and
       by a capture, and PAIR kept by DF at OTHER -5 and 3 and by E1 or E2 near
       the edges. A held window followed by s2 moves U' by Q_kept - BIN_kept
       (+5, and +20 from Q 16 and BIN 124 across the wrap of N), checked in
       the context, in the DF start and in the g of the header jobs, and a held
       window followed by a "both" outcome takes U' from the second window
       alone and keeps the held window's PAIR. Every other aligned, down and
       header window carries an OTHER hashed from the channel, job and test, so
       the reference checks PAIR in every job of every test.
       The capture run is tested by Q, and CAP_THR 95 and 96 both act as the
       floor of 96 (6.0). The reference counts every case of these sync-word,
       HELD, PAIR and capture rules, and the run fails when one is never reached
       (``rule_cases_reached``). The paired-job cases cover E1 with D1 and both
       training pairs in one transfer with the second window checked against
       the reference, cancels between the windows, aborts of either window, and
       an abort record with FIRST_DONE ahead of the first record, held until
       that record with no job written (``pair_late_*_record_retires``), also
       across a disable and two enables, which stay pending until the record
       and then restart the channel once on the other generation
       (``pair_late_*_record_two_reenables``), and across a disable that comes
       while an overwrite abort is held, where the first record closes the
       channel with DISABLED for an open packet and no search follows
       (``pair_late_*_record_disable``). The slip cases check the filtered
       level in the context against the reference. Single readings past 5/8
       sample and clipped outliers move nothing, 1280 stays and 1281 slips, a
       steady drift of one sample slips at the eighth record, and the cases add
       a repeat, capture mode, a fresh level after a new packet and after a
       re-enable, and a DRIFT held at its limit for 700 symbols each way, which
       stops the slip count at 127 and -128 while the windows move on. The
       checker asserts that a held abort keeps the pair outstanding, that no
       pair reserves output room, and that HELD is stored only in SYNC, SEARCH
       and IDLE, is set only on the first aligned window and lasts for one
       window
   * - ``test-peak``
     - vrx_peak
     - peak bin, powers, TOTAL, PAR and FRAC of random buffers and tones
       against the testbench's own formulas, and EARLY of every down window
       against an integer rendering of the specification's rule (windowed bins,
       magnitude estimate, factor 8), zero for up windows. The down windows
       include the fine down windows of single-path packets at f + i/64, i = 0
       to 63, at SF7 and SF10 with the start up to two samples off, where every
       map must be clear, and of the two-path channels of ``evm_weak_first_m64``,
       ``evm_weak_early_m64`` and ``evm_echo_m64``, which must give e = 5 and
       e = 0 at M = 64. ``dv/peak/gen_peak.py`` takes these windows from the
       model's transmitter, channel and receiver and stores them as 16-bit
       mantissas with the block exponent of the transform. Synthetic spectra
       add peaks at bins 0 to 3, L - 1, L - 2, L - 33 and L - 34 for L = 64,
       128 and 4096, with paths and ties on bins 0, 1 and L - 1 and full-scale
       windows followed by small ones, where EARLY must equal the model's map.
       OTHER, the leading offset for the job's PAIR (random over 0, 1, 2 to 28
       and 29 to 31), the bin its fraction is taken on, the centroid limit and
       the shifted map are checked on every window against the testbench's own
       rendering, and on the windows of ``gen_peak.py`` also against the
       model's l, OTHER and GROUP. Two-path windows put a second path 2 to 28
       bins above and below the strongest, and at i = 2, where OTHER asks for
       ``4 V_2 > 3 V_0``, level with ``4 V_2 = 3 V_0`` and one step either
       side, with leading bins across the wrap. Pair
       windows put a second path of 0.8 on either side at 3, 5, 12 and 27 bins
       with PAIR 0, 1 and its distance, a path of 0.2 on the u side of a pair
       (A > B without ``4 A > V_0``), level paths on both sides, a path within
       6 dB over noise just held back and just passed by the noise test, and
       two paths 0.7 bins apart whose merged peak the centroid limit moves.
       Every window with a leading offset is sent again as a search window and
       as a rotation, where OTHER and l must be 0, and single tones swept in
       fraction must give l = 0 under the centroid limit as well. Windows with
       l = 28 and the estimate clamped give FRAC of +29184 and -29184, and down
       windows carry paths that tell the shifted map from a map counted from q
       or thresholded on ``|Y[q]|``. Header jobs check GROUP against the
       testbench's own sums, ``Z_v`` over the bins of both spans, each bin
       once, with a pair distance (random from 2 to 28, so the overlapping
       spans of D up to 4 are among them) and ``S_v`` without, on random
       spectra, ties (group 0 across the wrap among them),
       the last group, peaks on a shared bin, groups that lead by one LSB and
       header windows whose later path moves the largest ``S_v`` off the
       symbol, and every other record must carry GROUP 0. The testbench counts
       each of these cases and fails when any count is zero. The checker
       asserts that the buffer is released within 70 cycles of the last bin
       of the stream, and both the testbench and the checker hold the record
       to 120 cycles after the last bin, not counting the wait for the
       reciprocal
   * - ``test-ofdm``
     - vrx_ofdm, vrx_recip
     - channel estimate and LLRs for every modulation and M against the
       specification's formula, exponents, zero channel estimate, LLR_SHIFT
       saturation, eight interleaved channels, output backpressure, both
       training pairs (H from the second), FINE, DRIFT and pilot tracking
   * - ``test-regs``
     - vrx_regs
     - reset values and access types, unmapped addresses, W1C and counters
       meeting events, atomic timestamp read and load, interrupts, output
       merge (its bound checker asserts the turns), the control FIFO filled
       to its depth behind an open LLR burst, and agreement of
       ``sw/vrx_regs.h`` with the RTL address map
   * - ``test-model``
     - reference model
     - CRC, Gray mapping, LFSR, constellations, that a delayed or drifted
       packet keeps its last receiver sample, the header windows of value 0
       against the CAP_THR floor in the worst noise-free cases (1 dB below
       6.0), and that CAP_THR below 6.0 acts as 6.0 (register values 0, 40, 72,
       95 and 96). The model has three flavours. The strict one works at the
       hardware's precision and refuses a decision that a margin leaves open,
       the loose one takes such a decision as it falls, and the double one
       runs the algorithm in double precision.

       The path rules are checked on made-up spectra and dechirped tones.
       OTHER must be the larger local maximum 2 to 28 bins either side of the
       peak, at i = 2 only with ``4 V_2 > 3 V_0``, kept within 6 dB of the peak
       and 12 dB above the bins outside it, also against a bin-by-bin
       rendering on 400 random spectra. The leading offset takes a positive
       OTHER under PAIR 0, compares the bins D - 1 to D + 1 on both sides under
       PAIR D (A > B and ``4 A > V_0``, the lowest i on a tie) and stays 0
       under PAIR 1 and 29 to 31. FRAC carries l u and reaches 28.5 bins, an
       echo of 0.75 at 20 samples leads from the first path under PAIR 19 to
       21, and two paths 2 to 5 bins apart within 6 dB lead from the earlier
       path under PAIR D in every up and down window at eight phases and 16
       fractions. Search windows keep l = 0 and OTHER = 0 and take no centroid
       limit. A single path at every 1/64 bin gives no OTHER, no leading offset
       and an estimate that the limit never moves, with C within 0.04 bin of
       the tone. The centroid limit is written out from the magnitude
       estimates (C floored to 2^-10 bin, r kept within 1/8 bin of it, no limit
       with a pair or a zero denominator) and must move the merged peak of an
       echo of 0.75 at 0.7 samples. ``centroid_study.py`` must give C from
       -0.11 to 0.30 bin for that echo over its phase, within 0.13 bin of the
       mean delay for echoes 1.5 to 2.5 samples behind and more than 0.6 bin
       off at three samples.

       GROUP is the largest five-bin sum ``S_v`` (the lowest v on a tie, the
       wrap across bin 0, shared bins, and a neighbouring group of 0.75 to 0.98
       that does not count), and a clean tone keeps its value from just above
       -2 to +2 bins of 4v, exactly 2 bins being a tie to the lower v. Under
       PAIR D, ``Z_v`` counts each bin of both spans once. It is checked bin by
       bin for D = 2, 3, 4, 5, 17 and 28, and on two spectra where a bin in
       both spans would decide the group if it were counted twice. PAIR 0, 1
       and 29 to 31 use ``S_v`` alone.

       PAIR must become ``max(|OTHER|, 1)`` on the first window accepted as
       preamble by its Q or held as the first sync-word window, stay for the
       packet (also through a "both" outcome), not be decided by a window
       taken by BIN, and start at 0 after a detection and after a capture.
       Where OTHER lies within the margin of a threshold, the strict model
       keeps both values and follows each one. The first aligned window is
       preamble with Q from r - 3 to r + 31, and it is held as the first
       sync-word window with Q at s1 + r or BIN at s1 while its BIN lies away
       from 0. After a held window that goes on to the down-chirps, U' is
       U - R moved by Q_kept - BIN_kept (by 11, by 0 when BIN is the earlier
       path, and by 5 across bin 0), a "both" outcome takes U' from its second
       window, and the strict model refuses a move that the margin leaves open.
       Q rounding near a half bin, the order and slack of the sync-word tests,
       and g and the fine solution on 36 noise-free packets are checked as
       well.

       Whole packets must be received in a hardware flavour and in the double
       one, with every LLR of the right sign: the two echo packets of
       ``echo_sync_word_sf7`` and ``echo_header_sf7``, an echo of 0.8 at 9.5
       samples with the grid on the echo (PAIR 10 for the whole packet, and Q
       of the second sync-word window on the upper lobe of the split first
       path), an echo of 0.68 at 13.4 samples whose first aligned window is
       held near s1 and turns out preamble with the next one, and 168 random
       echoes of 0.5 to 0.8 within the served
       spread at SF 7, 8 and 12 and each M. The five two-path packets of the
       ``pair_*_sf7`` cases must be received in all three flavours with F
       within 0.05 bin and the header start within 0.3 sample, the first,
       fourth and fifth with PAIR 6, 5 and 5, and the fifth as 16-QAM in
       capture mode must meet the EVM target of -35 dB over 64 symbols. Two
       late detections, with the ring started inside preamble chirp 6 so that
       the first aligned window is the first sync-word chirp, must decide
       PAIR 4 in that window, with no move of U' for taps 0.676 - 0.140j and
       1.0 at 4.257 samples and a move of 4 for -0.419 + 0.377j and 1.0 at
       4.225 samples, and be received in all three flavours with the same
       bounds. With U' left unmoved, the second must fail its header. An SF 12
       packet at M = 64 and -20 ppm over 0.61 and 1.0 at 4.79 samples must be
       received with PAIR 5, and its header windows must also decode under
       PAIR 4 with each bin counted once, where sums that count the shared
       bins twice lose symbols 4 to 7. Eight packets over near-equal paths two
       samples apart must give f and the header start within 0.3 of the
       earlier path. Four two-path channels with paths 1.3 to 2 samples apart
       and f from -30 to +32 bins must be received at eight lead-ins,
       and an echo of 0.9 six samples late with s1 = 32 and s2 = 49 and an
       earlier path of 0.8 five and a half samples ahead of 1.0 (f within
       0.25 bin) at 32 lead-ins and phases.

       The earliest-path map is checked on a made-up spectrum (bin k - 1 left
       out, the magnitude estimate rather than the magnitude, a bin exactly at
       the threshold not set) and counted from the leading bin, shifted down
       by l. A single path at every 1/64 bin at SF7 and SF10 must leave the map
       clear, a path of 0.24 five samples before the strongest must give e = 5
       and a late echo of 0.37 e = 0 at six fractions, and a path of 0.4 six
       samples early must give e = 6, without which its LLRs leave the
       tolerance. An earlier path of 0.7 six samples ahead forms a pair, so it
       must give e = 0 and PAIR 6 with the header start on it, and
       ``early_path_m64`` must need no advance.

       Every case's transmitted packets must be received as intended. The
       intended header start of a two-path packet is the earlier path of the
       packet's pair, and without a pair the energy-weighted mean delay of the
       paths within three samples of the strongest, where the bound grows by
       1/8 bin and by the spread of C for that echo. The generated EVM cases
       must match the served spreads of the specification
       (``gen_evm_cases.py --check``). Cases marked ``"test_model": "short"``
       are checked in their short EVM form, because the exact channel of a
       whole packet costs minutes of model time, and ``evm-full`` checks their
       whole packets. A case on the known-failure list may miss here exactly
       the intent checks that its line names, and the miss is printed.

       The checks that ``test_model.py`` lists as known issues print as KNOWN
       with their reasons when they fail in the listed way. One is a third late
       detection (-0.623 + 0.262j and 1.0 at 3.610 samples, the ring started at
       sample 985). The wrap of the first sync-word chirp splits the earlier
       path there, so BIN_kept lies on the later path while U followed the
       earlier one, and the move of Q_kept - BIN_kept = 3 puts every header
       symbol a group low in all three flavours. This is a gap in the
       specification's rule. Another is the case check of ``near_paths_sf7``,
       whose channel 2 decides no pair and gives F 0.0205 bin off against the
       case's ``f_tolerance`` of 0.02. The list also holds the case checks of
       ``echo_near_s1_sf7`` (an LLR median of 127 at LLR_SHIFT 16),
       ``echo_set_sf7`` (refused by the strict model on seed 7000) and
       ``track_drift_m64`` (an echo of exactly 0.5 on the threshold of
       ``2 V_i > V_0``). Those case files carry LLR_SHIFT 18, seed 7001
       and an echo of 0.45, and a listed check that passes is printed with a
       note that its issue no longer shows

Top-level tests
---------------

``test-top`` runs every case of ``dv/tests/cases`` except those marked full,
which ``test-top-full`` adds. Each packet case checks the metadata (header,
F, T, RSSI, SNR, sequence, TIMESTAMP and OFFSET against the testbench's own
cycle count), every LLR within the specification's tolerance and the end
status, then reads the channel's counters and state. F, T and the header
start that OFFSET gives must be within 2^-6 bin or sample of the model. The
testbench reads registers with a mask, so CH_FREQ and CH_TIME are compared on
the bits that every value within that tolerance shares, and not at all when
the tolerance band crosses zero.

A case listed in ``dv/tests/known_failures.txt`` counts as a known failure
only when it fails on nothing but the checks and channels that its line names.
In ``test-top`` the testbench must pass and the model may miss only the named
intent checks. In ``test-evm`` the named channels may also miss the EVM
target, while the scoreboard, the bursts of every channel and the EVM of every
other channel must pass. Any other failure of a listed case fails the run, and
so does a line that the runners cannot parse.

Most cases send their samples faster than real time to keep the run short.
The case's gap between samples is written to TICK_CYCLES as well, so
deadlines still count samples and only the FFT's spare time between jobs
shrinks. Only the ``multi8_*`` cases other than ``multi8_mixed_fast`` and the
``chain_*`` cases run in real time (1,200 cycles per sample at 500 kHz),
because FFT occupancy is measured there or the jobs of several channels must
meet as they would in service, and ``overflow_abort`` sets TICK_CYCLES apart
from the gap on purpose. A single SF12 channel needs a gap of at least about
48 cycles, because the E1 window ends 3N/4 into D1, and at 40 cycles per
sample the ring overwrites D1 before the FFT can start it. The SF12 packet
cases use 64.

.. list-table::
   :header-rows: 1

   * - Case
     - Purpose
   * - ``smoke``
     - SF7, M = 64, BPSK, two symbols
   * - ``pkt_sf7`` to ``pkt_sf12``
     - one packet at each SF, every M and modulation across them, integer
       frequency and timing offsets, multipath, NCO and saturation variants
   * - ``pkt_sf7_snr``, ``pkt_sf9_snr``, ``pkt_sf12_snr``
     - the same at 10 to 16 dB SNR
   * - ``hdr_crc_fail``, ``hdr_field_fail``
     - bad CRC and invalid fields: no output, counters move, a later packet is
       received
   * - ``hdr_mcode_pad_fail``
     - the same with M_CODE 3, then with a padding bit set, each under a CRC
       that checks. The padding bit lies in symbol 5, so symbol h_p = 6 still
       gives the fine solution its zero
   * - ``sync_mismatch``
     - wrong s1, then wrong s2, then a good packet
   * - ``foff_edge_sf7``, ``foff_edge_sf12``
     - frequency offset at exactly plus and minus B/4
   * - ``peak_wrap``
     - timing plus frequency offset that wraps the up-chirp peak across bin 0
   * - ``frac_peak_wrap``
     - fractional timing and frequency offsets that put the up-chirp peak at
       U = N - 0.5, 0.3 and N - 0.3 at SF7, one packet on each of three channels
   * - ``frac_half_bin``
     - f exactly half-way between two bins (5.5 and -9.5 at SF7, 20.5 at SF9)
       with integer timing, so that two bins tie and the lower one wins
   * - ``frac_sync_step``
     - f = 0 with t' = 0.25 and 0.4 at SF7 and the sync word at N/2 and
       N/2 + 2, which puts the sync chirps' wrap step in the middle of their
       windows, where it would pull a fraction taken from them far off
   * - ``frac_edge_sf7``, ``frac_edge_sf12`` (full)
     - f at plus and minus B/4 and 0.25 and 0.5 bin inside each edge, each with
       timing fractions 0, 0.25 and 0.5, three packets on each of six channels
   * - ``frac_ppm_sf12``
     - SF12 at +20 and -20 ppm with a half-sample timing fraction, f = 37.3 and
       -101.7; the drift puts f about 0.16 bin off, as the specification
       states, and the RTL must still match the model
   * - ``index_wrap``
     - a packet received across the 3 x 2^30 index wrap (INDEX_START near it)
   * - ``small_m256``
     - M = 256 on the NUM_CHANNELS = 1, MAX_SF = 8 build (768-sample ring), at
       120 cycles per sample. At 40 the window of the third training job is
       overwritten before it loads, which the specification allows outside
       real time
   * - ``training_overflow``
     - the packet of ``small_m256`` at 40 cycles per sample, where a training
       window is overwritten before its job loads, so the packet ends with
       OVERFLOW after its metadata and before any payload symbol
   * - ``multi8_sf7``
     - eight channels at SF7 and 500 kHz in real time, no input overflow (no
       search window skipped, no overflow flag), FFT occupancy read from the
       counters at most 50%
   * - ``multi8_mixed_short``, ``multi8_mixed``, ``multi8_sf12`` (full)
     - the same with SF 7 to 9, with SF 7 to 12 and with SF12
   * - ``multi8_mixed_fast``
     - the channels of ``multi8_mixed_short`` with samples five times faster
       than real time (240 cycles), so the FFT carries five times the
       real-time load, LLRs and counters against the model, no search window
       skipped and no overflow flag. It takes the place of
       ``multi8_mixed_short`` in ``test-top``. Occupancy is not checked here,
       because a limit at five times the load would not be the requirement's
   * - ``multi8_same_symbol``
     - all eight channels reach header decode in the same symbol
   * - ``capture_stronger``
     - a preamble 10 dB stronger arrives during a header and takes over
   * - ``capture_floor``
     - CAP_THR 2.5 and CAP_K 2 at SF7 with f = -28.625 and 0.375 sample of
       delay, where the packet's own header windows reach about 3.4 times the
       detecting window's peak. CAP_THR acts as 6.0, so the packet must be
       received with its LLRs and no capture counted
   * - ``chain_sf12`` (full)
     - eight SF12 channels at 500 kHz in real time. Six receive a packet each,
       placed so that their E1 windows become ready within 15 samples of one
       another (well inside one 98-sample FFT job), and so do their D1
       windows. The other two search, and their grid puts a search window
       due 50 samples ahead of every E1, so two search jobs run first. No
       abort, no search window skipped, no overflow flag, every packet's LLRs
       against the model, and FFT occupancy at most 50%
   * - ``chain_m256``
     - eight SF7 channels at 500 kHz in real time, each with an M = 256
       packet, placed so that every channel's training windows start at the
       same sample. The eight first training pairs and the eight
       retransforms fall due together. No abort, no overflow flag, LLRs
       against the model
   * - ``chain_m256_six9`` (full)
     - six channels with SF9 packets on the ``six9`` build (NUM_CHANNELS 6,
       MAX_SF 9, the widest build at that MAX_SF in the specification's
       range), whose 768-sample ring leaves the third training job of every
       channel about 220 samples after its first pair is ready
   * - ``sink_stall``
     - TREADY held low while two channels stream payload and a third passes
       its header; a fourth channel is still detected, waiting packets end
       with OUTPUT_OVERRUN
   * - ``preempt_search``
     - header and payload jobs of an SF7 channel preempt SF12 search jobs of a
       125 kHz channel, each search job at most once (the scheduler checker
       counts preemptions)
   * - ``overflow_abort``
     - TICK_CYCLES at 65,535 keeps the deadlines from moving, so the queue
       orders jobs by their slack alone and a 125 kHz SF7 channel comes last.
       Five SF10 search channels at 125 kHz and two SF7 channels at 250 kHz,
       which receive two packets each, keep the FFT busy until a payload
       window of that channel is overwritten. Its packet ends with OVERFLOW
       after the symbols sent so far, and CH_ABORT_OVERFLOW, the OVERFLOW
       flag and the overflow interrupt are set. The search grid after an
       abort starts at the end of the starved window, which the model cannot
       know, so a packet with a bad CRC follows to bring the grid back in step
       with the model's, and the next packet is received
   * - ``disable_mid_packet``, ``reenable_immediate``
     - a channel disabled in its payload, and disabled and enabled again at
       once in its header, while others receive
   * - ``search_overflow``
     - eight SF9 search channels without packets at 16 cycles per sample,
       several times the FFT's capacity, until search windows are skipped
       (their count and the OVERFLOW flag are not checked, because the
       model does not schedule)
   * - ``disable_each_state``
     - five SF7 channels, each disabled in one of SEARCH, ALIGN, SYNC, DOWN
       and HEADER (at samples 600, 1,200, 1,620, 1,810 and 2,300 of a packet
       that starts at 400), then enabled again to receive a packet against
       the model
   * - ``disable_retrain``
     - an SF7 channel at M = 256 disabled while its second training pair is
       queued or running, beside two 125 kHz channels that receive packets.
       FFT_BUSY, cleared at the last sample of the second training window and
       read just before the disable, must lie between one longest job and
       three shortest, which places the disable inside the retransform. The
       packet ends with DISABLED and no symbols, the other channels' LLRs
       match the model, and the channel receives its next packet once enabled
       again
   * - ``early_path_m64``
     - 16-QAM at M = 64 over taps 0.7 at delay 0 and 1.0 at delay 6 and over
       the mirror, LLRs against the model. The first path of 0.7 lies within
       6 dB of the later one, so the packet decides a pair and measures the
       earlier path, and the model must find e = 0 on both channels
       (``test-model``)
   * - ``timestamp_loaded`` (full)
     - TIMESTAMP and OFFSET at SF7 and SF12 while four SF12 search channels
       load the FFT, at 300 cycles per sample
   * - ``timestamp_loaded_fast``
     - the same with one SF12 search channel at 150 cycles per sample, which
       puts the same share of the FFT's time (about half) on half as many
       cycles. The search channel's windows become ready together with the
       SF12 channel's search windows, so one of the two waits for the other's
       transform, and the SF7 search jobs, whose deadlines are later, wait
       behind both
   * - ``near_paths_sf7``, ``near_paths_sf7_mirror``
     - two near-equal paths two samples apart at SF7 (1.0 at delay 0 and
       0.9j at delay 2, and the mirror 0.9j at delay 0 and 1.0 at delay 2), on
       four channels with f fractions and timing fractions of (0, 0), (0.25,
       0.25), (0.5, 0) and (0.875, 0.25), in capture mode. F, T and the
       equalized values must match the model. Every channel of the mirror, and
       channels 0, 1 and 3 of ``near_paths_sf7``, whose packets form a pair,
       must also be received with the model's f within 0.02 bin of the sent
       one (``f_tolerance``). At an f
       fraction of 0.5 the lobes of channel 2 merge and its packet forms no
       pair, so its f is held only to the bound that the specification gives
       for a peak without a pair (Fractional estimate), 0.29 bin for this
       echo. Capture mode is used because the null that the two paths leave
       in the band takes some LLRs to zero, which the intent check would
       count as bit errors. The mirror misses its intent on one equalized
       symbol in the model (README, Known issues)
   * - ``near_paths_sf7_set``
     - eight packets on each of four channels over 1.0 and 0.9 to 1.0 two
       samples apart, either order, at timing fractions 0 to 0.75, SF7,
       M = 64, QPSK, drawn by ``dv/evm/sync_echo_study.py --write-case`` on
       the first seed whose packets the strict model accepts. Every packet
       must be received with its LLRs, zero LLRs at the channel's null
       counting as erasures
   * - ``sync_echo_report``
     - one SF7 packet at K = 2 over 0.91 at delay 0 and -0.39 at 1.292
       samples, 341.513 samples after the enable, with f = 5.176, a carrier
       phase of 0.3 turn and 40 cycles per sample. The second sync-word window
       peaks two bins below s2 + r, and the packet must be received with its
       LLRs
   * - ``sync_echo_sf7``, ``sync_echo_sf9``, ``sync_echo_sf12``
     - single echoes of 0.3 to 0.5 at 0.5 to 3 samples and any phase, one
       packet per channel (three at SF7, four at SF9, one at SF12), each with
       a sync-word window two or three bins from its target. Every packet must
       be received with its LLRs. An echo that forms no pair pulls f and the
       header start through the centroid limit, so these cases bound both to
       0.3 (``offset_tolerance``) instead of 0.05. The SF12 case runs in
       ``test-top-full``
   * - ``echo_sync_word_sf7``, ``echo_header_sf7``
     - one SF7 packet each, M = 64, QPSK, header word 0x3040001, over 1.0 and
       an echo of 0.7284 e^(j 2 pi 0.7141) at 4.4942 samples (start 297.3788,
       f = -14.8538) and of 0.7516 e^(j 2 pi 0.1366) at 5.4034 samples (start
       372.6049, f = 11.76), at 40 cycles per sample. Tests on the strongest
       bin lose the first at the sync word and the second at the header CRC.
       Each packet must be received with its LLRs, and CH_SYNC_FAIL and
       CH_HEADER_ERROR must read zero
   * - ``echo_set_sf7``, ``echo_set_sf8``, ``echo_one_sf12``,
       ``echo_set_sf7_full``, ``echo_set_sf8_full``, ``echo_set_sf12`` (full)
     - packets of one QPSK symbol over 1.0 and a later path of 0.5 to 0.8 at
       any phase, 0.5 samples to the served spread behind, with f within
       0.24 N and M = 64, 128 and 256 in turn. ``echo_set_sf7`` and
       ``echo_set_sf8`` hold two packets on each of six channels and
       ``echo_one_sf12`` one packet at M = 64. The full sets hold four packets
       on each of eight channels at SF7 and SF8 and one on each of three at
       SF12. Each file is written by ``dv/evm/sync_echo_study.py
       --write-case`` on the first seed from the one given whose packets the
       strict model receives as intended, and its ``generated_by`` gives the
       command. Every packet must be received with its LLRs, f and the header
       start within 0.3 of the intent
   * - ``weak_first_set_sf7``, ``weak_first_set_sf8``,
       ``weak_first_one_sf12``, ``weak_first_set_sf7_full``,
       ``weak_first_set_sf8_full``, ``weak_first_set_sf12`` (full)
     - packets drawn the same way in the other order (``--case-set
       weak-first``), a first path of 0.5 to 0.8 at any phase ahead of a later
       path of 1.0.
       ``weak_first_set_sf7`` and ``weak_first_set_sf8`` hold two packets on
       each of three channels and ``weak_first_one_sf12`` one packet at
       M = 64. The full sets hold three packets on each of six channels at SF7
       and SF8 and one on each of three at SF12. A seed is kept only when
       every packet is received as intended, so the sets hold no packet that
       the model loses or misreads
   * - ``echo_close_header_sf7``, ``echo_near_s1_sf7``
     - one SF7 packet each at 40 cycles per sample. The first has an echo of
       0.77 at 0.857 samples nearly opposite in phase at M = 64, whose lobe
       merges with the first path into one smeared peak, as a case for the
       centroid limit and the header sums. The
       second has an echo of 0.75 at 17.8 samples at M = 256 and K = 4, with
       the grid aligned on the echo, so that the echo of the first sync-word
       chirp falls near s1 = 16 while Q must find the first path at s1 + r.
       LLR_SHIFT 18 keeps its LLRs off the clip. Each packet must be received
       with its LLRs, f and the header start within 0.3
   * - ``pair_split_sync_word_sf7``, ``pair_echo_near_s1_sf7``,
       ``pair_close_echo_header_sf7``, ``pair_weak_first_header_sf7``,
       ``pair_weak_first_offset_sf7``
     - the five two-path packets of ``test-model``, one SF7 packet of one
       QPSK symbol per case at 40 cycles per sample. They are an echo of 0.78
       at 5.51 samples (M = 64), whose wrap splits the first path in the
       second sync-word window, an echo of 0.75 at 12.57 samples (M = 128,
       +20 ppm) with the grid on the echo and the first sync-word window near
       s1, an echo of 0.73 at 0.87 samples nearly opposite in phase (M = 256,
       -20 ppm), which merges with the first path into one peak, a weaker
       first path of 0.71 ahead of 1.0 at 4.29 samples (M = 64), where the
       header sums must hold both paths, and a first path of 0.59 ahead of
       0.81 at 5.15 samples (M = 64, -20 ppm), where DF and header symbol h_p
       must measure the same path. Each packet must be
       received with its LLRs, f and the header start within 0.3, and
       CH_SYNC_FAIL and CH_HEADER_ERROR must read zero at the end. The two
       weaker-first packets also ask for e = 0, because the earlier path of a
       pair is the reference path. The M = 128 and 256 cases use LLR_SHIFT 17
   * - ``pair_echo_offset_sf7``, ``pair_weak_first_close_offset_sf7``,
       ``pair_weak_first_close_bits_sf7``,
       ``pair_weak_first_header_loss_sf7``, ``pair_near_paths_bits_sf7``
     - five SF7 packets at M = 64, two QPSK symbols each at 48 cycles per
       sample, taken from the draws of ``make sync-echo-study`` on seed 2700
       with its settings. They are an echo of 0.59 at 3.26 samples, first paths
       of 0.66, 0.60 and 0.55 at 0.92, 1.18 and 3.03 samples ahead of 1.0, and
       0.995 and 1.0 two samples apart, where zero LLRs at the channel's null
       count as erasures. The intent check asks for the LLRs, f and the header
       start within 0.3. The path-pair rules lose or misread each of these
       packets in the model, and the known-failure list names the miss of
       each (f, the header start, bits or the header itself). The testbench
       compares the port with the model as for any other case, so these cases
       hold the RTL to the model where the rules go wrong
   * - ``snr5_long_m64``
     - two channels at SF7, M = 64, QPSK, 1,024 symbols at 5 dB SNR, at +20
       and -20 ppm. Every LLR must match the model, except the symbols
       whose window the hardware may place a sample apart near a slip
       decision, so the hardware's window moves must follow the model's. The
       drift over the packet needs two moves at most. With the filtered drift
       of the specification the model makes 2 and 1 moves, and none is wrong.
       A slip decided on single DRIFT readings would make 142 and 88 moves,
       of which 140 and 86 (13.7% and 8.4% of the symbols) go beyond the net
       movement and are wrong (both counted by the model on this case's own
       packets)
   * - ``eq_capture``
     - equalized-symbol bursts in capture mode against the model
   * - ``ppm20_long_m256`` (full)
     - +20 ppm over 1,024 symbols at M = 256, so the drift passes 5/8 sample
       about six times and the window is moved each time, LLRs against the
       model
   * - ``tb_reset``, ``tb_enable_reset``
     - reset in the middle of an LLR burst, and a channel's enable cleared and
       set in mid-traffic, each with an APB access and an input sample in the
       first cycle after
   * - ``tb_enable_each``
     - every channel in turn at SF7: ENABLE cleared while its samples arrive
       every 40 cycles, CH_DROPPED of the samples after the disable, then
       ENABLE set under samples of that channel in every cycle and CH_STATUS
       reads, so that a sample is presented in the first cycle in which the
       channel is active again. SEARCH must follow within 260 cycles of the
       write, some samples are dropped and the eight after SEARCH is read are
       taken, and no burst leaves
   * - ``tb_disable_dropped``
     - one SF8 channel at 40 cycles per sample with samples of value zero,
       disabled once its third search job is past its load while the samples
       keep coming until STATE reads IDLE and for 64 more. CH_DROPPED must rise
       by the number of samples accepted from the access phase of the
       disabling write on, or by one more for a sample still in the ingest
       pipeline at the write, and no burst leaves
   * - ``tb_reset_short``
     - rst_n low at exactly one rising edge of clk about 600 cycles into the
       second search job of an SF7 channel at 40 cycles per sample (FFT_BUSY
       must count every cycle between two reads just before), an APB read set
       up in the first cycle after it, FFT_BUSY and CH_STATUS read as zero,
       then the packet of ``pkt_sf7`` in full
   * - ``tb_enable_sample``
     - an SF7 channel at 20 cycles per sample disabled in header window 6 of
       a packet (f 5.3 bins, start 116.5 samples) while its samples keep
       coming, then enabled so that it turns active in the cycle in which the
       first sample of the next packet is accepted. The delay from an enabling
       write to the first sample written to the ring is found beforehand with
       single samples on the idle channel. The sample must be written as the
       first of the new activation, so CH_DROPPED does not move from the
       enabling write on, and the packet is checked against the model
   * - ``tb_regs``, ``tb_regs_small``, ``tb_irq``
     - every register's reset value and access type on both builds, and each
       interrupt cause raised, masked and cleared

``chain_sf12`` loads the E1 and D1 windows of six channels at once, but it
cannot tell whether D1 is queued with E1 or only after E1's record. When D1
is queued late, it loses at most one job, to a window of another channel that
was ready when E1 handed over the FFT. A window that becomes ready later and
is due before D1 would have to start before D1 does, and a 4,096-sample
window that starts there is ready before D1 is. That one job makes D1 miss
its load only when E1 itself loads within one job of its own deadline and a
job lasts more than 512 samples, which at SF12 means a gap below about 229
cycles. Eight SF12 channels at 500 kHz then ask more of the FFT than it has,
so no gap at which every search window is served makes this case end a
packet with OVERFLOW when D1 waits for E1's record. With a shorter window in
the mix (an SF11 search job, say), the late D1 can also wait behind a header
job that preempts that search job. Such a case would show the order. No such
case exists, so the top level does not show whether D1 is queued with E1.
``chain_sf12`` itself has not reached a verdict on any RTL (README, Known
issues). ``chain_m256_six9`` passes.

EVM at the port
---------------

``test-evm`` runs the cases that carry an ``evm`` section, through the same
testbench, with ``dv/evm/run_evm.py``. The channel under test is in capture
mode, and its EVM is taken from the equalized values at the port against the
constellation points that were sent, over every data subcarrier of the
packet. The target is the requirements' figure of -35 dB or better, at
20 ppm over a 1,024-symbol packet. In ``test-evm`` every packet is cut to 32
symbols and the input runs faster than real time (the case's gap, which
TICK_CYCLES follows), and ``make evm-full`` runs the 1,024-symbol packets.
The scoreboard checks the end status against the model, F, T and the header
are read from the channel registers at the end, and the runner checks that
every symbol sent its equalized values. The metadata burst and the equalized
values are not compared with the model burst by burst, because the testbench
stops at its first mismatch and we want the EVM of the whole packet. The
runner prints the model's EVM next to the one measured at the port, and
``make evm-model`` prints the model's EVM of every whole packet without
simulating. Without the cases of the SF, M and spread matrix and the
weak-path cases (their cost is given below), ``test-evm`` takes about one
minute on two jobs when the testbench is already built, and a fresh Verilator
build adds about five.

The EVM cases sample the sent waveform in closed form at the receiver's
drifted instants (``exact_channel`` in the case file), with each tap a delayed
copy evaluated the same way. The sinc resampler of the other cases smears
every OFDM symbol boundary over its kernel, which on a single path already
leaves -36 to -44 dB on the subcarriers, and it hides a window placed at the
edge of the prefix. The exact channel switches symbols at once, which no
filtered transmitter does, so it is the harsher of the two at the window
edges. ``make test-channel`` checks it against the sampled packet, and ``make
evm-study`` runs every EVM case through the model on both channels.

A case with ``compare`` set also checks the equalized values and LLRs
against the model. A slip level within 24 of either limit (the
specification's band) may go either way in the hardware, so the model follows
both placements, each with its own level, and the windows that may sit a
sample apart are checked for EVM only. The runner prints how many there were.

.. list-table::
   :header-rows: 1

   * - Case
     - Channel
   * - ``evm_m64_early_p20``, ``evm_m64_early_m20``
     - SF7, M = 64, QPSK, taps 0.7 at delay 0 and 1.0 at delay 6, +20 and
       -20 ppm
   * - ``evm_m64_late_p20``, ``evm_m64_late_m20``
     - the same with taps 1.0 at delay 0 and 0.7 at delay 6
   * - ``evm_m256_p20``, ``evm_m256_m20``
     - SF7, M = 256, 16-QAM, taps at delays 0, 9 and 20 (gains 1.0, 0.5 and
       0.36), +20 and -20 ppm
   * - ``evm_sf7_m256_residual``
     - as ``evm_m256_p20``, with 0.02 bin of frequency offset added to the OFDM
       part alone, which is what an offset solution at its bias limit leaves
   * - ``evm_m128_early_p20``, ``evm_m128_early_m20``
     - SF7, M = 128, QPSK, taps 0.7 at delay 0 and 1.0 at delay 13 (the
       widest spread served at M = 128), +20 and -20 ppm
   * - ``evm_m128_late_p20``, ``evm_m128_late_m20``
     - the same with taps 1.0 at delay 0 and 0.7 at delay 13
   * - ``evm_m256_early_p20``, ``evm_m256_early_m20``
     - SF7, M = 256, 16-QAM, taps 0.7 at delay 0 and 1.0 at delay 27 (the
       widest spread served at M = 256), +20 and -20 ppm
   * - ``evm_sf<SF>_m<M>_<paths>_<p20|m20>``
     - the matrix that ``dv/evm/gen_evm_cases.py`` writes (``make evm-cases``):
       SF7 and SF12 at M = 64, 128 and 256, and SF10 at M = 64, each at +20
       and -20 ppm with a single path (``single``), with taps 0.7 at delay 0
       and 1.0 at the widest spread served (``early``) and with 1.0 at delay 0
       and 0.7 at that spread (``late``). QPSK at M = 64 and 128, 16-QAM at
       M = 256. The spread is read from the specification's OFDM windows
       (6, 13 and 27 samples), so the files follow it once regenerated,
       and ``test-model`` fails while they differ. The model must find e = 0
       in every profile. In ``early`` the first path of 0.7 lies within 6 dB
       of the later one, so it forms a pair and is the reference path, and
       these cases measure windows placed from the earlier path of a pair. A
       false path on a single path fails the intent check. ``test-evm`` runs
       the SF7 and SF10 cases and three SF12 cases in their short form
       (``evm_sf12_m64_single_p20``, ``evm_sf12_m128_early_m20`` and
       ``evm_sf12_m256_late_p20``). The other SF12 cases carry ``"ci":
       false`` and run whole in ``evm-full`` only
   * - ``evm_weak_early_m64``, ``evm_weak_late_m64``
     - SF7, M = 64, QPSK, +20 ppm, taps 0.24 at delay 0 and 1.0 at delay 5,
       and the mirror 1.0 at delay 0 and 0.24 at delay 5, on four channels
       with f fractions and timing fractions of (0, 0), (0, 0.25), (0.25, 0)
       and (0.5, 0.5). The model must find e = 5, and e = 0 in the mirror.
       The hardware's e and l are not visible at the ports and are judged by
       the EVM, which a window placed from the strong path alone misses
   * - ``evm_echo_m64``
     - SF7, M = 64, QPSK, 24 symbols, one sample every 64 cycles, taps 0.92 at
       delay 0 and 0.37 e^(j 1.0) at delay 5.5, f = -19.563, start 300.25
       samples after the enable, carrier phase 0.2 turn, -20 ppm. Channel 0
       sends equalized values and channel 1 the LLRs of the same packet,
       both checked against the model, which must find e = 0. A false path
       moves the windows into the echo (-21.2 dB with a path map taken from
       D1 rather than from the fine down window)
   * - ``evm_weak_first_m64``
     - the same settings with 12 symbols over taps 0.24 at delay 0 and 1.0 at
       delay 5, three packets in a row at f = -26.5 with a start half-way
       between samples, f = -25.625 with the same start, and f = -26.0 on a
       whole sample. Channel 0 sends them in capture mode (QPSK) and channel
       1 as 16-QAM LLRs, and the model must find e = 5 in each
   * - ``evm_pair_weak_first_m64``
     - the packet of ``pair_weak_first_offset_sf7`` (SF7, M = 64, -20 ppm, a
       first path of 0.59 ahead of 0.81 at 5.15 samples) as 16-QAM with 64
       symbols in capture mode, equalized values against the model. The
       earlier path is the reference path of the pair, so the model must find
       e = 0
   * - ``evm_echo_sweep_m64``
     - SF7, M = 64, QPSK, 4 symbols, taps 1.0 at delay 0 and 0.37 at delay 6,
       at f = 5 + i/64 for i = 0 to 63, sixteen packets on each of four
       channels with timing fractions 0, 0.25, 0.5 and 0.75, +20 ppm on
       channels 0 and 2 and -20 ppm on 1 and 3. The model must find e = 0, and
       the equalized values must match it. A false path on a single path moves
       the window inside the prefix, where the port cannot see it, so the echo
       at the widest spread served makes any e of 2 or more cost intersymbol
       interference. It simulates 10.7 million cycles, 195 s of CPU (``make
       test-evm``)
   * - ``slip_in_pilot``, ``repeat_in_pilot``
     - -20 and +20 ppm at M = 256 over 124 symbols, so the filtered drift
       passes 5/8 sample inside a payload symbol (after symbol 114 and 115 in
       the model) and the next window moves one sample later or earlier.
       Channel 0 sends LLRs and channel 1 equalized values, both checked
       against the model, and the EVM over the 8 symbols either side of the
       move must meet the target as well. These are not shortened.
   * - ``track_drift_m64``
     - two channels at SF7, M = 64, 16-QAM, 5 ppm and 128 symbols, with taps
       within the prefix. Channel 0 sends LLRs and channel 1 equalized values,
       both checked against the model. Not shortened. The samples come every
       80 cycles, 15 times faster than real time. At 48 cycles a symbol of
       both channels (3,456 cycles) is shorter than their two transforms and
       tracked hand-offs (about 5,440 cycles), and bursts are still queued
       when the testbench stops waiting.

The SF12 cases of the matrix take 64 cycles per sample, as the SF12 packet
cases do, and the others 48. The four-channel cases take 192.

In their short form an SF7 case of the matrix simulates 0.29, 0.41 and 0.65
million cycles at M = 64, 128 and 256 (10 to 21 s of CPU), an SF10 case 1.36
million (about 48 s) and an SF12 case 6.6 million (220 s), almost all of it in
the CSS part of the packet, so a shorter payload saves little. The weak-path
cases simulate 1.35 million cycles each (45 s). Together the matrix and
weak-path cases add about 39 million cycles and 22 minutes of CPU to
``test-evm``, and
``near_paths_sf7``, ``near_paths_sf7_mirror`` and ``snr5_long_m64`` add 1.0,
1.0 and 7.5 million cycles (32, 32 and 243 s) to ``test-top``. Running every
SF12 short form would add another 55 minutes of CPU, which is why
``test-evm`` takes three of them.

The two-path cases ``sync_echo_report``, ``sync_echo_sf7`` and
``sync_echo_sf9`` need about 0.34, 0.92 and 3.2 million cycles, and took 9, 19
and 128 s on a machine loaded with other runs. At the rate of the cases
above (about 31,000 cycles a second) that comes to about 2.4 CPU-minutes.
``sync_echo_sf12`` needs about 9.1 million cycles and runs in
``test-top-full``.

Earliest-path map on a single path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make path-sweep`` (``dv/evm/path_sweep.py``) sends one noise-free packet
on a single path for each fraction f + i/64, i = 0 to 64, at SF7 and SF10
with timing fractions 0, 0.25 and 0.5 (390 packets), and reads the path maps
that the model keeps for the OFDM windows from its packet record. Every bit
set is a false path, and the run fails on any. It lists each packet with a
bit set and how many give e (or l) above 0 at each M, and prints the
strongest windowed bin 2 to 32 below the peak over all packets against the
threshold. No packet sets a bit, and the strongest such bin is 22.2 dB below
the peak, against a threshold of 18.1 dB (``make path-sweep``). It is not
part of ``make test``, because ``test-peak`` and ``evm_echo_sweep_m64``
sweep the fraction on the RTL.

Pilot tracking
~~~~~~~~~~~~~~

``track_drift_m64`` shows that the pilot tracking does its job. At 5 ppm the
timing drifts by about 0.05 sample over the packet, which turns the edge
subcarriers by up to 0.02 turn, and the error that the clock offset leaves in
F adds a common phase that grows from symbol to symbol. Both are removed only
by the common phase and slope from the pilots. With ``untracked_above_db`` set
the runner also runs the same ring samples through the model with tracking
switched off, and fails the case unless that EVM is above the given figure
and some LLRs leave the tolerance. In ``make test-evm`` the model without
tracking gives -26.5 dB on channel 1, and 2,220 of the 21,504 LLRs of
channel 0 leave the tolerance, the first in symbol 34.

``make test-track`` checks the model's float tracking against a fixed-point
rendering of the specification in ``vrx_track.py``: pilots in increasing k,
the normalizing shift with rounding before the pair products, pairs across
DC, the common phase from the shifted pilot products rotated by -k alpha,
angles in 2^-24 turn from a 24-iteration CORDIC with the quarter-turn
pre-rotation in both modes, and the angle stepped by alpha once per
subcarrier index from ``theta - (3M/8) alpha``. Symbols with their common
phase all round the circle and slopes up to 0.4 turn in 8 alpha, at every M,
must give LLRs and equalized values within the specification's tolerances of
the model. The same check shows that vectoring without the pre-rotation
returns 99.88 degrees for a vector at 170 degrees, and that stepping on data
subcarriers alone leaves 19.7 degrees at k = 24 for M = 64 and tau = 0.5,
which falls outside the tolerance.

Sample slip
~~~~~~~~~~~

``make slip-study`` counts the model's wrong window moves at 5 dB SNR. It
receives QPSK packets of 1,024 symbols at SF7 on the exact channel, two at
each of M = 64, 128 and 256 and +20 and -20 ppm, and decides the slips of
every packet twice on the same samples, once on single DRIFT readings and
once with the filtered drift of the specification. A move
is wrong when it leaves the window no nearer its training position, so when
the window's true drift before the move is half a sample or less in the
move's direction. Because the noise on the training symbols also biases the
reference of every reading (by up to 0.26 sample in these packets), the study
prints a second count against each packet's own mean DRIFT error. A
noise-free packet of each M and clock offset must read the true drift within
0.02 sample and make no wrong move with the filter, or the study fails.

.. list-table::
   :header-rows: 1

   * - Figure, 12 packets, 12,288 symbols
     - Single reading
     - Filtered drift
     - Make target
   * - wrong moves, share of symbols
     - 869 of 1,739 moves, 7.07% (3.0 to 3.8% at M = 64, 6.9 to 10.9% at
       M = 128 and 256)
     - 12 of 41 moves, 0.098%
     - ``slip-study``
   * - wrong moves against each packet's bias
     - 868, 7.06%
     - 4, 0.033%
     - ``slip-study``
   * - largest distance of a window from its training position
     - 1.63 sample
     - 0.90 sample
     - ``slip-study``

The requirements give no figure for wrong moves. The noise-free packets make
1, 3 and 6 moves at M = 64, 128 and 256 with the filter and keep every window
within 0.637, 0.649 and 0.673 sample of its training position, as the
specification expects. The 0.90 sample at 5 dB comes from a packet whose
readings are biased by 0.24 sample, which the filter follows (README, Known
issues).

With the filtered drift the model moves the window of ``slip_in_pilot`` after
payload symbol 114 and that of ``repeat_in_pilot`` after symbol 115. Both
cases pass at the port with LLRs and equalized values against the model, and
the EVM over the 8 symbols either side of the move is -45.8 and -46.0 dB
(``make test-evm``). ``ppm20_long_m256`` passes as well, with its LLRs over
1,024 symbols against the model (``make test-top-full``).

Results
~~~~~~~

The EVM at the port comes from ``make test-evm`` (32 symbols) and ``make
evm-full`` (whole packets), both on the exact channel, with the model's
figure on the same samples beside it. Every case in the table meets the
target.

.. list-table::
   :header-rows: 1

   * - Case
     - Port, 32 symbols
     - Model, 32 symbols
     - Port, whole
     - Model, whole
   * - ``track_drift_m64`` (128 symbols)
     - -46.3 dB
     - -46.3 dB
     - -46.3 dB
     - -46.3 dB
   * - ``evm_m64_early_p20``, ``evm_m64_early_m20``
     - -43.2, -44.0 dB
     - -43.3, -43.9 dB
     - -43.7, -42.4 dB
     - -43.7, -42.4 dB
   * - ``evm_m64_late_p20``, ``evm_m64_late_m20``
     - -43.1, -43.9 dB
     - -43.2, -43.9 dB
     - -43.7, -43.7 dB
     - -43.7, -43.8 dB
   * - ``evm_m256_p20``, ``evm_m256_m20``
     - -42.1, -41.4 dB
     - -42.1, -41.6 dB
     - -41.0, -41.5 dB
     - -41.1, -41.7 dB
   * - ``evm_sf7_m256_residual``
     - -41.6 dB
     - -41.6 dB
     - -40.8 dB
     - -40.9 dB
   * - ``evm_m128_early_p20``, ``evm_m128_early_m20``
     - -43.7, -43.5 dB
     - -43.8, -43.6 dB
     - -43.5, -43.4 dB
     - -43.6, -43.4 dB
   * - ``evm_m128_late_p20``, ``evm_m128_late_m20``
     - -43.4, -43.3 dB
     - -43.4, -43.3 dB
     - -42.2, -43.4 dB
     - -42.3, -43.5 dB
   * - ``evm_m256_early_p20``, ``evm_m256_early_m20``
     - -41.9, -41.2 dB
     - -41.9, -41.3 dB
     - -40.7, -40.3 dB
     - -40.6, -40.4 dB
   * - ``slip_in_pilot``, ``repeat_in_pilot`` (124 symbols)
     - -45.7, -46.1 dB
     - -45.7, -46.1 dB
     - not shortened
     -

Every column comes from the RTL before the path pair, the 32-symbol ones from
``make test-evm`` and the whole packets from ``evm-full``. That ``evm-full``
run covered every SF7 and SF10 case, all of which met the target, and 6 of the
18 SF12 cases, which met it too (``evm_sf12_m64_single_p20`` and ``_m20`` at
-46.6 and -46.4 dB, ``evm_sf12_m128_early_m20`` and ``_p20`` at -43.5 dB, and
``evm_sf12_m256_early_p20`` and ``_m20`` at -41.8 and -41.1 dB over 1,024
symbols, the model giving -41.9 and -41.4 dB). The other SF12 cases were not
run whole.

What is left at the port is about -41 dB at M = 256 and -43 dB at M = 64,
set by the 10-bit ingest. The design review (Review of the tracking half)
gives the three causes that kept the model over the sinc channel between -21
and -34 dB over whole packets with the earlier placement and tracking. These
figures come from the model study of ``make evm-study`` on that earlier
design and were not rerun. Windows placed from round(t') with a back-off of
2 sit at the early edge of the range free of intersymbol interference for a
6-sample spread at M = 64 (-7.7 to -17.5 dB on the exact channel). A common
phase taken before the slope turns the drift into phase error when ``|H_k|``
is uneven (-34.6 dB at M = 256). The sinc resampler itself costs 2.5 to 5 dB
at M = 256.

Through the sinc resampler the model (``make evm-study``) gives -38.9 to
-39.9 dB over whole packets at M = 256, where the back-off of M/64 keeps the
window clear of the following symbol's smeared boundary (-26.9 to -31.9 dB
with a one-sample back-off). At M = 64 the back-off is one sample, and the
same study gives -25.8 to -28.8 dB, which the README lists (Known issues).
The drift of the timing over the header at SF11 and SF12 (design review) is
exercised at SF12 only, by the SF12 cases of the matrix (three short forms in
``test-evm`` and the six whole packets above in ``evm-full``). The
``evm_m128_*`` and ``evm_m256_early_*`` cases sit exactly at the widest
spread served. A model study one sample beyond it, or with a back-off one
sample too large, gives -12 to -14 dB, so they check the placement to within
a sample.

Fractional offset targets
-------------------------

``test-frac`` and ``make frac-full`` run ``dv/frac/run_frac.py``, which
measures the requirements' three targets for the offset solution on the RTL.
Every run drives eight channels faster than real time (the case's gap, which
TICK_CYCLES follows) with the shortest payload, one BPSK symbol at M = 64. All
bursts are accepted by the scoreboard, which prints every metadata burst, and
the runner matches each one to the packet that was sent by its header start.
The double-precision model runs the same algorithm on the same ring samples
without any rounding of FRAC, U, f or t.

.. list-table::
   :header-rows: 1

   * - Target
     - Stimulus
     - Pass
   * - noise-free bias
     - f = 1 + i/64 and timing fractions j/64, each step of both once when 64
       packets are sent, random integer timing
     - every packet received with its header, ``|F - f| <= 0.02`` bin, the
       header start from OFFSET within 0.02 sample of the sent one, and F and
       T within 2^-6 of the model
   * - RMS error of F
     - f uniform in [-4, 4] and random timing at three SNRs per SF, 6, 10 and
       16 dB above ``-10 log10(N/10)``, on two, two and four of the eight
       channels
     - the RMS of ``F - f`` over the packets that both the RTL and the
       double-precision model received is within 10% of the model's
   * - detection probability
     - one packet per channel and simulation, random f in [-4, 4] and timing,
       at the SNR where the double-precision model detects 90% of isolated
       preambles, found by bisection to 0.1 dB
     - the number of channels whose CH_DETECT is above zero lies between the
       least and the most of the model's counts, taken the same way on the
       same noise with the signal 0.5 dB weaker, as sent and 0.5 dB stronger

Because the RTL and the model see the same noise, the RMS and detection
checks compare paired trials, which is why a few packets per SNR already
separate a real loss from chance. The highest RMS SNR needs more. There the
error of F is only two or three steps of its 2^-8-bin rounding, which the
double-precision model leaves out, so the rounding of a single packet can
move the ratio by several percent, and that SNR gets half of the channels.
The detection band is only as wide as the model's own count moves over 1 dB,
so it needs enough trials to move at all.
With 24 trials at SF7 the model's count can sit at 24 of 24 over the whole
band, while 64 trials give a band of about 55 to 62.

Each detection simulation sends one packet per channel, and a channel counts
as one trial, detected when its CH_DETECT is above zero. CH_DETECT counts
every detection, and a search window that falls on the sync word or on a
later preamble chirp can find the same preamble again. With several packets
per channel the sum is therefore no count of packets, and it can exceed the
trials and fall as the SNR rises. A packet found at one level can be missed
at a higher one on the same noise, so the band runs from the least to the
most of the model's three counts. The runner spreads the simulations of one
figure over a pool of processes, ``--jobs`` at a time.

The reduced run in ``make test`` takes 16 bias points at SF7 and 8 at SF8,
the RMS at SF7 and SF8 with 6, 6 and 12 packets at the three SNRs, and
detection at SF7 and SF8 over 64 trials each. The full run covers SF 7 to 12
with all 64 bias points at every SF. An SF12 packet costs about 55 million
cycles, because eight channels can only run about twice as fast as real time
before a
window's wait behind the other channels' jobs exceeds the ring's slack, so
the RMS and detection runs at SF11 and SF12 get fewer packets (``FULL_RMS``
and ``FULL_PD`` in the runner). The SF12 cases ``frac_ppm_sf12`` and
``frac_edge_sf12`` follow the same rule for their own channel count (a gap of
at least 72 cycles per active channel, which is one longest job of each
channel within the ring's slack, plus a quarter). A faster input lets a
window be overwritten, which the specification allows outside real time. Each
figure is printed with its packet or trial count and, for detection, the 95%
Clopper-Pearson interval. The full run also prints, as a figure only, the
model's worst noise-free bias at SF7 over the whole plus and minus B/4 range.

The figures below come from ``test-frac`` (3,635 s in a CI run with coverage,
beside the other tests) and from the experiments of ``frac-full``, run as
separate ``--only`` selections side by side. On the RTL before the path pair
``frac-full`` has run every SF7 and SF8 experiment and the SF9 bias. The other
rows marked ``frac-full`` (SF9 RMS and detection, and every SF 10 to 12 row)
were measured on the previous release's RTL, before the paired jobs, the
output-merge turns and the 2^-24-turn tracking, and have not been rerun. Every
packet of these runs has M = 64 and a one-symbol payload, so those changes act
only after the offset solution that the runs measure. The path pair changes
the offset solution itself, and none of these figures has been taken since.

The detection rows give the model's counts at -0.5, 0 and +0.5 dB. In every
detection run the RTL detected exactly as many packets as the model at the
90% point. At SF12 the model's count moves by only one over the whole band
with 64 trials, so the check there allows almost no difference. Every
noise-free F equalled the sent f in Q11.8, so the bias is
below half an LSB (2^-9 bin).

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Target
     - Make target
   * - worst ``|F - f|``, SF7 and SF8, 16 and 8 points
     - 0 in Q11.8
     - 0.02 bin
     - ``test-frac``
   * - RMS of F against the model, SF7 at -5.1, -1.1 and 4.9 dB
     - ratio 1.005, 0.989 and 1.014 (6, 6 and 12 packets)
     - within 10%
     - ``test-frac``
   * - RMS of F against the model, SF8 at -8.1, -4.1 and 1.9 dB
     - ratio 1.001, 0.984 and 0.991 (6, 6 and 12 packets)
     - within 10%
     - ``test-frac``
   * - worst ``|F - f|``, SF 7 to 12 with 64 points each
     - 0 in Q11.8
     - 0.02 bin
     - ``frac-full``
   * - worst header start error, the same points
     - 0 (SF 7 to 9 on the RTL before the path pair, SF 10 to 12 on the
       previous release's RTL)
     - 0.02 sample
     - ``frac-full``
   * - RMS of F against the model, SF7 at -5.1, -1.1 and 4.9 dB
     - ratio 1.004, 1.013 and 0.995 (14, 16 and 32 packets)
     - within 10%
     - ``frac-full``
   * - RMS of F against the model, SF8 at -8.1, -4.1 and 1.9 dB
     - ratio 0.999, 1.014 and 1.021 (15, 16 and 32 packets)
     - within 10%
     - ``frac-full``
   * - RMS of F against the model, SF9, three SNRs
     - ratio 0.996 to 1.000 (16 to 24 packets per SNR)
     - within 10%
     - ``frac-full``
   * - RMS of F against the model, SF10 at -14.1, -10.1 and -4.1 dB
     - ratio 1.003, 0.990 and 0.957 (12, 12 and 8 packets)
     - within 10%
     - ``frac-full``
   * - RMS of F against the model, SF11 at -17.1, -13.1 and -7.1 dB
     - ratio 0.995, 0.994 and 0.998 (12, 12 and 8 packets)
     - within 10%
     - ``frac-full``
   * - RMS of F against the model, SF12 at -20.1, -16.1 and -10.1 dB
     - ratio 0.985, 1.019 and 1.046 (11, 12 and 8 packets)
     - within 10%
     - ``frac-full``
   * - detection, SF7 at -5.5 dB (model 90% point)
     - 59 of 64, 95% interval 0.827 to 0.974, model 57, 59 and 62
     - within 0.5 dB of the model
     - ``test-frac``
   * - detection, SF8 at -8.9 dB (model 90% point)
     - 58 of 64, 95% interval 0.807 to 0.965, model 51, 58 and 60
     - within 0.5 dB of the model
     - ``test-frac``
   * - detection, SF7 at -5.7 dB (model 90% point)
     - 184 of 200, 95% interval 0.873 to 0.954, model 175, 184 and 192
     - within 0.5 dB of the model
     - ``frac-full``
   * - detection, SF8 at -9.2 dB (model 90% point)
     - 184 of 200, 95% interval 0.873 to 0.954, model 172, 184 and 195
     - within 0.5 dB of the model
     - ``frac-full``
   * - detection, SF9 at -12.3 dB (model 90% point)
     - 187 of 200, 95% interval 0.891 to 0.965, model 179, 187 and 193
     - within 0.5 dB of the model
     - ``frac-full``
   * - detection, SF10 at -15.4 dB (model 90% point)
     - 95 of 96, 95% interval 0.943 to 1.000, model 91, 95 and 96
     - within 0.5 dB of the model
     - ``frac-full``
   * - detection, SF11 at -18.3 dB (model 90% point)
     - 60 of 64, 95% interval 0.848 to 0.983, model 55, 60 and 61
     - within 0.5 dB of the model
     - ``frac-full``
   * - detection, SF12 at -21.5 dB (model 90% point)
     - 61 of 64, 95% interval 0.869 to 0.990, model 61, 61 and 62
     - within 0.5 dB of the model
     - ``frac-full``

The channel model delays a packet with a Kaiser-windowed sinc, which smears
the chirps near the band edge. Through it the double-precision model shows up
to about 0.007 bin of noise-free bias at SF7 for ``|f|`` above N/8, against the
0.001 bin that the specification gives for the algorithm. With an exact
chirp delay the model stays below 0.001 bin over the whole range (a
``test-model`` check), so the
rest belongs to the channel model and is far inside the 0.02 bin target.

Block invariants
----------------

The checker bound to ``vrx_top`` asserts that no FFT ring read returns a sample
that has been overwritten, that every ready and eligible job starts within the
start bound of the specification (the second window of a pair from its own
readiness), and that every sample accepted while its channel is live (active,
ENABLE set and no disable under way) is written to its ring exactly once, unless
the channel turns inactive first, and that no other sample is. At the nominal
tick and with a sink that has never held the output, it asserts one chain bound
per chain of a packet (search, sync, header, training, payload): every window is
offered at least R samples before its deadline. It also asserts the OFDM
hand-off bound of 32M cycles and the record latency P of 2,048 cycles that the
chain bounds assume, counted for a held pair abort from the record of the first
window, and that a held pair abort ends within P of its abort record. Each
unit's checker covers its own handshakes, FIFOs and records.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` side by side,
one engine each, and prints one line per proof with its engine and depth.
Each property module wraps one unit at a small size and keeps the little
history its one-line assertions need, because the formal front end takes no
implications or sequences. The same properties are written as concurrent SVA
in the unit's bound checker, so every simulation checks them too.

.. list-table::
   :header-rows: 1

   * - Proof
     - Properties
     - Engine and depth
   * - ``sched_edf`` (eight leaves)
     - the winner is the earliest valid leaf, the lower channel wins a tie,
       valid flag and tag follow the leaves
     - k-induction at depth 5, unbounded
   * - ``sched.accounting`` (two channels, MAX_SF 9)
     - every queued job ends exactly once, by its transform or by the abort
       record of its channel (a transfer queues one window or a pair), no
       abort record while a job of its channel holds the FFT, the windows of
       a pair dispatched in order, FIRST_DONE set on an abort record exactly
       when the first window of its pair finished, at most one preemption per
       job, exactly one running slot, and a ready job starts within 4 cycles
       of a free FFT
     - abc pdr, unbounded
   * - ``sched.order``
     - each dispatched job is the earliest of those eligible over the last 4
       cycles, with the tie rule. Pairs written to it are never SEARCH jobs,
       which the bound checker of vrx_sync asserts, and the induction is
       strengthened by the dispatched descriptor being the running slot's,
       exactly one running slot and no second window running while its first
       is busy
     - k-induction at depth 16, unbounded
   * - ``sched_abort`` (eight channels, MAX_SF 9)
     - each abort record is the first channel holding an abort after the
       channel of the previous record, a record is loaded in every cycle after
       a free one while an abort is held, and a held abort waits for fewer than
       eight free cycles
     - abc pdr, unbounded
   * - ``fifo`` (depth 4)
     - count, order and data of a tracked word, no write when full, no read
       when empty, a held word reaches the output within 3 cycles
     - abc pdr, unbounded
   * - ``out_merge.bursts``
     - beat count, each beat into the LLR FIFO from exactly one source,
       bursts leave whole
     - abc pdr, unbounded
   * - ``out_merge.turns``
     - while the head of one side waits, at most one burst of the other side
       ends
     - abc pdr, unbounded
   * - ``out_merge.marked``
     - one marked beat leaves exactly once, with its own fields, and is never
       lost while beats are held; the marked beat is the one input beat with
       data bit 0 set, and only that data bit is followed (the bound checker
       compares whole words in simulation)
     - abc pdr, unbounded
   * - ``recip_arbiter``
     - exclusive grant, each result to the side that started it, a waiting
       side sees at most one start of the other side
     - abc pdr, unbounded

Deadlines compare modulo 2^16, so the order proofs cover every window of half
that range with a free base, and do not show that the scheduler keeps live
deadlines within it. The start bound of the specification is a system
property and is not proved; the bound checker of ``vrx_top`` asserts it in
simulation. The abort proof reads the scheduler's internal abort set to know
when an abort falls due, so it follows that signal if the scheduler changes.
The checker ``vrx_sched_abort_sva`` asserts the same order and bound in every
simulation that contains the scheduler, and the checker of the output merge
asserts the turns and that the waiting side takes the next burst.
``make formal-bugs`` applies thirteen deliberate test bugs
(``dv/formal/test_bugs.tsv``) to copies of the RTL, and every one makes its
proof fail. The abort bug among them also fails ``test-sched`` in the case
``abort_stall``.

Coverage
--------

Coverage is taken from the simulations of ``make test`` themselves. When
``coverage`` is among the goals of a make run, every unit testbench and the
top-level testbench are built with Verilator line and user coverage into
``build/coverage`` (``VRX_COVERAGE_FLAGS``, empty in every other build), so
``make test coverage`` runs each simulation once and ``coverage`` only merges
the coverage files and reports. ``make coverage`` alone runs the tests first.
Each simulation writes its own coverage file through Verilator's user finish
hook, so the simulations that run side by side do not overwrite one another.

The report counts rtl/ alone, and a point counts as covered when any build or
instance reaches it. Verilator's line points are statement blocks rather than
source lines. ``make coverage`` fails below 90% of line or of branch points,
on a test target that failed or left no coverage file, on a simulation that
stopped before ``$finish`` (unless its case is a listed known failure), on an
unparsed line of the merged database, and on an exclusion without a reason or
one that no longer matches an uncovered point. ``dv/coverage/exclusions.txt``
holds the exclusions: the three generated tables, the instance-only top
level, and the constant functions of the RAM wrappers that run only during
elaboration.

The cover points are SVA ``cover property`` statements in the bound checkers
``dv/sva/vrx_cover_*.sv``, each labelled with a name that starts with
``cover_``, and the section below lists them in a table whose first column is
the label. ``make coverage`` reads the hit count of every label from the merged
database, summed over every instance and build, and prints one line per point
with the hits of the top-level testbench and of the unit testbenches apart. It
fails on a point without hits unless ``dv/coverage/cover_waivers.txt`` gives it
with a reason, on a waiver whose point is hit, on a label that is not in the
database (its checker was not compiled or not bound), and when the labels in
``dv/sva`` and those of the table differ.

Cover points
------------

Each ``dv/sva/vrx_cover_*.sv`` file is bound to the unit whose signals its
points read. The files are listed in ``dv/sva/vrx_sva.f``, so the top-level
testbench compiles every point, and each unit build also compiles the file of
its own unit.

Most points sit where a unit takes its decision, so they show that the
decision went each way and not only that a stimulus was sent. A job counts when
the scheduler starts it, an abort when the scheduler raises its record, with
the cause and the type of the job in the channel's slot, and a disable when
ENABLE falls, with CH_STATUS.STATE of that cycle. The SF, bandwidth, M and
modulation points read the descriptor that the FFT accepts: a HEADER job of
N = 2^SF shows a packet at that SF reaching its header, and a PAYLOAD job
carries the rate, M and modulation of its packet. The state before the first
reset is random, so the reset points count only resets after the first
release.

A few combinations cannot happen, and they are not points:

- Only a SEARCH job can be preempted, and only by a HEADER or a PAYLOAD job,
  so there is one preemption point for each of those two.
- Only the first HEADER job of a packet and the PAYLOAD jobs reserve output
  room, so only they can be aborted with output overrun. SEARCH, SYNC and
  TRAINING jobs never wait for room.
- The end status CAPTURE (3) is never sent. A capture happens only in the
  header, before the metadata burst opens the packet, and only an open packet
  gets an end status (specification, Capture).
- A channel in IDLE has no job and no packet, so a disable there is not a
  point.
- Neither FIFO of the output merge may refuse a beat, which its checker
  asserts. The control FIFO is full when it holds 64 beats, its depth, and the
  LLR FIFO when it holds all 256 credits' worth, the words of the output stage
  counted in both.
- The ring requests of the FFT's operand load claim a place in its
  eight-sample FIFO when they are raised, and no request is raised while all
  eight are claimed. The words present stay below eight (seen in the FFT
  unit test and in some top-level cases), because the words of the last requests
  are still on their way when the load pops. The full point is therefore
  every place claimed, which holds the next request back.

The test named for each point hits it in its coverage build. A point marked
waived is hit by no test of ``make test``, and ``dv/coverage/cover_waivers.txt``
gives the stimulus that would hit it and why that is not in ``make test``.

.. list-table::
   :header-rows: 1

   * - Label
     - What it shows
     - Test
   * - cover_dispatch_search
     - a SEARCH job starts on the FFT
     - ``smoke``
   * - cover_dispatch_sync
     - a SYNC job starts
     - ``smoke``
   * - cover_dispatch_header
     - a HEADER job starts
     - ``smoke``
   * - cover_dispatch_training
     - a TRAINING job starts
     - ``smoke``
   * - cover_dispatch_payload
     - a PAYLOAD job starts
     - ``smoke``
   * - cover_preempt_by_header
     - a HEADER job preempts a running SEARCH job
     - ``overflow_abort``
   * - cover_preempt_by_payload
     - a PAYLOAD job preempts a running SEARCH job
     - ``overflow_abort``, ``sink_stall``
   * - cover_overflow_search
     - a SEARCH job aborted because its window is about to be overwritten (a
       skipped search window)
     - ``search_overflow``
   * - cover_overflow_sync
     - the same for a SYNC job
     - ``test-sched``
   * - cover_overflow_header
     - the same for a HEADER job
     - ``test-sched``
   * - cover_overflow_training
     - the same for a TRAINING job
     - ``training_overflow``
   * - cover_overflow_payload
     - the same for a PAYLOAD job
     - ``overflow_abort``
   * - cover_overrun_header
     - a first HEADER job aborted with output overrun while it waits for room
     - waived
   * - cover_overrun_payload
     - a PAYLOAD job aborted with output overrun
     - ``sink_stall``
   * - cover_cancel_search
     - a queued or loading SEARCH job cancelled by a disable
     - ``tb_enable_each``, ``disable_each_state``
   * - cover_cancel_sync
     - the same for a SYNC job
     - ``disable_each_state``
   * - cover_cancel_header
     - the same for a HEADER job
     - ``disable_each_state``, ``reenable_immediate``
   * - cover_cancel_training
     - the same for a TRAINING job
     - ``test-sched``
   * - cover_cancel_payload
     - the same for a PAYLOAD job
     - ``disable_mid_packet``
   * - cover_end_ok
     - an end-status burst with OK
     - ``smoke``
   * - cover_end_overflow
     - an end-status burst with OVERFLOW
     - ``overflow_abort``, ``training_overflow``
   * - cover_end_overrun
     - an end-status burst with OUTPUT_OVERRUN
     - ``sink_stall``
   * - cover_end_disabled
     - an end-status burst with DISABLED
     - ``disable_mid_packet``
   * - cover_header_crc
     - a header fails its CRC
     - ``hdr_crc_fail``
   * - cover_header_mod
     - a header with a good CRC fails on MOD = 3
     - ``hdr_field_fail``
   * - cover_header_m_code
     - a header with a good CRC fails on M_CODE = 3
     - ``hdr_mcode_pad_fail``
   * - cover_header_reserved
     - a header with a good CRC fails on reserved bits
     - ``hdr_field_fail``
   * - cover_header_padding
     - a header with a good CRC fails on padding bits
     - ``hdr_mcode_pad_fail``
   * - cover_capture
     - a stronger preamble captures a channel during its header
     - ``capture_stronger``
   * - cover_header_sf7
     - a packet reaches its header at SF7 (a HEADER job of N = 128 starts)
     - ``smoke``
   * - cover_header_sf8
     - the same at SF8
     - ``pkt_sf8``
   * - cover_header_sf9
     - the same at SF9
     - ``pkt_sf9``
   * - cover_header_sf10
     - the same at SF10
     - ``pkt_sf10``
   * - cover_header_sf11
     - the same at SF11
     - ``pkt_sf11``
   * - cover_header_sf12
     - the same at SF12
     - ``pkt_sf12``
   * - cover_payload_500k
     - a PAYLOAD job of a 500 kHz channel starts
     - ``smoke``
   * - cover_payload_250k
     - the same at 250 kHz
     - ``overflow_abort``
   * - cover_payload_125k
     - the same at 125 kHz
     - ``disable_retrain``
   * - cover_payload_m64
     - a PAYLOAD job at M = 64 starts
     - ``smoke``
   * - cover_payload_m128
     - the same at M = 128
     - ``pkt_sf8``
   * - cover_payload_m256
     - the same at M = 256
     - ``pkt_sf9``
   * - cover_payload_bpsk
     - a BPSK PAYLOAD job starts
     - ``smoke``
   * - cover_payload_qpsk
     - a QPSK PAYLOAD job starts
     - ``pkt_sf7``
   * - cover_payload_qam16
     - a 16-QAM PAYLOAD job starts
     - ``pkt_sf8``
   * - cover_slip
     - a slip level above 1280 moves the next payload window one sample later
     - ``slip_in_pilot``
   * - cover_repeat
     - a slip level below -1280 moves it one sample earlier
     - ``repeat_in_pilot``
   * - cover_edge_e1
     - near the B/4 edges E1 is stronger than E2, so f is negative
     - ``foff_edge_sf7``
   * - cover_edge_e2
     - near the edges E2 is stronger, so f is positive
     - ``foff_edge_sf7``
   * - cover_edge_tie
     - E1 and E2 have the same peak power and exponent, which counts as E1
     - ``test-sync``
   * - cover_pair_abort_held
     - the abort record of a pair arrives before the record of its finished
       first window and is held until that record, which retires the pair
     - ``test-sync``
   * - cover_peak_wrap_left
     - a peak at bin 0, whose left neighbour is bin L - 1
     - ``test-peak``, ``smoke``
   * - cover_peak_wrap_right
     - a peak at bin L - 1, whose right neighbour is bin 0
     - ``test-peak``, ``peak_wrap``
   * - cover_fft_sample_fifo_full
     - every place of the FFT's ring sample FIFO is claimed by a request, so
       the next request waits
     - ``tb_enable_each``, ``search_overflow``
   * - cover_fft_sample_fifo_empty
     - the ring sample FIFO runs empty after holding samples
     - ``test-fft``, ``smoke``
   * - cover_ofdm_llr_fifo_full
     - the four-beat output FIFO of vrx_ofdm is full
     - ``test-ofdm``
   * - cover_ofdm_llr_fifo_empty
     - it runs empty after holding beats
     - ``smoke``
   * - cover_ctl_fifo_full
     - the control FIFO of the output merge holds 64 beats
     - ``test-regs``
   * - cover_ctl_fifo_empty
     - the control FIFO runs empty after holding beats
     - ``test-regs``, ``smoke``
   * - cover_llr_fifo_full
     - the LLR FIFO holds 256 beats, every credit
     - ``test-regs``
   * - cover_llr_fifo_empty
     - the LLR FIFO runs empty after holding beats
     - ``test-regs``, ``smoke``
   * - cover_recip_saturate
     - the shared reciprocal starts on an OFDM value of zero (H = 0), which
       saturates
     - ``test-ofdm``
   * - cover_disable_search
     - ENABLE cleared while the channel is in SEARCH
     - ``tb_enable_each``, ``disable_each_state``
   * - cover_disable_align
     - the same in ALIGN
     - ``disable_each_state``
   * - cover_disable_sync
     - the same in SYNC
     - ``disable_each_state``
   * - cover_disable_down
     - the same in DOWN
     - ``disable_each_state``
   * - cover_disable_header
     - the same in HEADER
     - ``disable_each_state``, ``reenable_immediate``
   * - cover_disable_training
     - the same in TRAINING
     - ``disable_retrain``
   * - cover_disable_payload
     - the same in PAYLOAD
     - ``disable_mid_packet``
   * - cover_reset_mid_traffic
     - rst_n asserted while an output beat waits or the FFT holds a job
     - ``tb_reset``
   * - cover_reset_first_apb
     - an APB setup phase in the first cycle after rst_n is released
     - ``tb_reset``
   * - cover_reset_first_sample
     - a sample presented in the first cycle after rst_n is released
     - ``tb_reset``
   * - cover_enable_cut_ch0
     - ENABLE of channel 0 cleared while the channel is active and has a job
       queued or running
     - ``tb_enable_each``
   * - cover_enable_cut_ch1
     - ENABLE of channel 1 cleared while the channel is active and has a job
       queued or running
     - ``tb_enable_each``
   * - cover_enable_cut_ch2
     - ENABLE of channel 2 cleared while the channel is active and has a job
       queued or running
     - ``tb_enable_each``
   * - cover_enable_cut_ch3
     - ENABLE of channel 3 cleared while the channel is active and has a job
       queued or running
     - ``tb_enable_each``
   * - cover_enable_cut_ch4
     - ENABLE of channel 4 cleared while the channel is active and has a job
       queued or running
     - ``tb_enable_each``
   * - cover_enable_cut_ch5
     - ENABLE of channel 5 cleared while the channel is active and has a job
       queued or running
     - ``tb_enable_each``
   * - cover_enable_cut_ch6
     - ENABLE of channel 6 cleared while the channel is active and has a job
       queued or running
     - ``tb_enable_each``
   * - cover_enable_cut_ch7
     - ENABLE of channel 7 cleared while the channel is active and has a job
       queued or running
     - ``tb_enable_each``
   * - cover_enable_first_access_ch0
     - after such a cut, an APB setup phase or a sample of channel 0 in the
       first cycle in which the channel is active again
     - ``tb_enable_each``
   * - cover_enable_first_access_ch1
     - after such a cut, an APB setup phase or a sample of channel 1 in the
       first cycle in which the channel is active again
     - ``tb_enable_each``
   * - cover_enable_first_access_ch2
     - after such a cut, an APB setup phase or a sample of channel 2 in the
       first cycle in which the channel is active again
     - ``tb_enable_each``
   * - cover_enable_first_access_ch3
     - after such a cut, an APB setup phase or a sample of channel 3 in the
       first cycle in which the channel is active again
     - ``tb_enable_each``
   * - cover_enable_first_access_ch4
     - after such a cut, an APB setup phase or a sample of channel 4 in the
       first cycle in which the channel is active again
     - ``tb_enable_each``
   * - cover_enable_first_access_ch5
     - after such a cut, an APB setup phase or a sample of channel 5 in the
       first cycle in which the channel is active again
     - ``tb_enable_each``
   * - cover_enable_first_access_ch6
     - after such a cut, an APB setup phase or a sample of channel 6 in the
       first cycle in which the channel is active again
     - ``tb_enable_each``
   * - cover_enable_first_access_ch7
     - after such a cut, an APB setup phase or a sample of channel 7 in the
       first cycle in which the channel is active again
     - ``tb_enable_each``

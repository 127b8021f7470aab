Valetudinary-RX units
=====================

The block is split into seven units and a few shared leaf modules. A sample
enters ``vrx_ingest``, is derotated, scaled and written to the channel's ring.
``vrx_sync`` keeps one context per channel and writes the channel's next job
into ``vrx_sched``, which dispatches ready jobs in deadline order to ``vrx_fft``.
The FFT reads the window from the ring, transforms it and hands the buffer to
``vrx_peak`` (CSS jobs) or ``vrx_ofdm`` (OFDM jobs). Their records go back to
``vrx_sync``, and ``vrx_ofdm`` writes LLR bursts to ``vrx_regs``, which also
takes the metadata and end-status bursts of ``vrx_sync`` and drives the output
stream.

::

  s_axis -> vrx_ingest -> ring RAM -----------------+
               | write counts, captures              v
               v                                  vrx_fft --+-- vrx_peak --+
  vrx_regs <-> vrx_sync <-> vrx_sched -- dispatch -^        |              |
     ^  ^        ^   ^                                       +-- vrx_ofdm --+
     |  |        |   +--------- peak records ------------------------------+
     |  |        +------------- symbol records ----------------------------+
     |  +-- metadata, end status (vrx_sync)
     +----- LLR bursts (vrx_ofdm)

Shared definitions are in ``rtl/vrx_defs.vh``. Every unit takes ``clk`` and
``rst_n`` and the parameters NUM_CHANNELS (NC below) and MAX_SF where it needs
them. A per-channel vector packs channel c at bits ``[c W +: W]``.

Leaf modules
------------

``vrx_mult`` (parameters A_W, B_W): signed product ``out_p = in_a * in_b``,
registered twice, so the product of operands presented in cycle k appears in
cycle k + 2. It is the only place where two signals are multiplied and is
instantiated exactly four times: in vrx_ingest (25 x 17), vrx_fft, vrx_peak and
vrx_ofdm.

``vrx_ram_sp`` (DEPTH, WIDTH) has one port (``en``, ``we``, ``addr``,
``wdata``, ``rdata``). Read data is valid the cycle after a read with ``en``
high and holds until the next read. ``vrx_ram_1r1w`` (DEPTH, WIDTH) has a write
port (``wr_en``, ``wr_addr``, ``wr_data``) and a read port (``rd_en``,
``rd_addr``, ``rd_data``) with the same one-cycle read latency, and a read and
a write of one address in one cycle return the old word. Both are register
arrays without ``VRX_ASAP7_MACROS``, and so is any array of 4,096 bits or less.
Above that size and with the define, they are tiled from the asap7 fakeram and
fakeregfile macros, and the port behaviour stays exactly that of the register
array.

``vrx_ram_sp`` has two kinds of tiling. A plain tiling uses one fakeram7 kind,
padded to the word width, in rows decoded from the upper address bits, and we
take the kind with the smallest footprint including the 2 um halo. A packed
tiling uses ``fakeregfile_128x64`` and places LANES = 64 / gcd(WIDTH, 64) words
side by side in one row, so the row is LANES x WIDTH bits and exactly
LANES x WIDTH / 64 macros wide. The lowest address bits pick the lane, the next
seven the row and the rest the bank of 128 rows. A write sends the word to
every lane and sets the mask of the addressed lane only, and only the
addressed bank sees ``wen_in``. A read registers the bank and the lane, so the
lane mux keeps its word for as long as the macro holds its output. The packed
tiling replaces the plain one where it needs fewer macro bits, up to 16 lanes.
In the ring, for example, 16 words of 20 bits fill five macros, and 24 banks
hold its 983,040 bits with no padding, where 24 ``fakeram7_2048x39`` would
hold 1,916,928. The budget of 1.25 Mbit counts macro bits, so this is what
brings the default build within it.

Synthesis does not buffer a net that reaches only macro pins, so the packed
tiling gates the row address, the write data and the mask with the bank select,
and splits each lane's mask over four gates. Each net then stays within one
bank. The packed tiling drives the macros straight from the wrapper inputs.
This is safe only because every user drives ``en``, ``we``, ``addr`` and
``wdata`` from registers with no path from an input port of its unit, which
must stay true.

``vrx_ram_1r1w`` picks its fakeregfile by footprint. When the macro width leaves
a narrow last column and DEPTH x its width is at most 4,096 bits, that column
is a register array, and otherwise it is padded. The 73-bit FIFOs of the output
merge, for example, keep 64 bits in macros and 9 in registers. Macros and
register column are written one cycle late from a register of ``wr_en``,
``wr_addr`` and ``wr_data``. In a unit layout the write inputs come from input
ports with 50 ps of minimum input delay, while the macro clock pin sits about
220 ps down the clock tree and asks for 50 ps of hold, so no macro pin may be
driven from them. A read in the cycle in which the registered write lands on
its address would get the old word, so the wrapper registers a hit flag and a
copy of the registered word and returns that copy instead.

.. list-table:: Tilings picked at the shipped builds
   :header-rows: 1

   * - Instance
     - Default build (``make synth``)
     - Small build (``make gate-synth``, ``make pnr``)
   * - ``u_ingest.u_ring``
     - 49,152 x 20, 120 ``fakeregfile_128x64`` (packed, 16 lanes)
     - 768 x 20, 3 ``fakeram7_256x32``
   * - ``u_fft.u_ram``
     - 4,096 x 32, 16 ``fakeregfile_128x64`` (packed, 2 lanes)
     - 256 x 32, 1 ``fakeram7_256x32``
   * - ``u_ofdm.u_ctx_ram``
     - 2,048 x 48, 12 ``fakeregfile_128x64`` (packed, 4 lanes)
     - 256 x 48, 2 ``fakeram7_128x64``
   * - ``u_regs.u_out_merge.u_llr_fifo.u_ram``
     - 256 x 73, 2 ``fakeregfile_128x64`` and 256 x 9 in registers
     - as in the default build
   * - ``u_regs.u_out_merge.u_ctl_fifo.u_ram``
     - 64 x 73, 1 ``fakeregfile_64x64`` and 64 x 9 in registers
     - as in the default build

The packed tiling is picked only at the default build, so no unit layout
contains it. It is timed by ``make synth`` before placement and simulated on
the macro models by the RAM wrapper test of ``make test-ingest``.

Job descriptor
--------------

One job is described by a ``VRX_JOB_W``-bit word that vrx_sync writes, vrx_sched
holds and dispatches, and vrx_fft passes on to the consumer.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - CH
     - 3
     - channel
   * - GEN
     - 1
     - channel generation when the job was written
   * - TYPE
     - 3
     - SEARCH, SYNC, HEADER, TRAINING, PAYLOAD
   * - MODE
     - 2
     - ROTATE, UP (multiply by conj(c)), DOWN (multiply by c)
   * - LOG2N
     - 4
     - transform size, 6 to 12
   * - RATE
     - 2
     - channel rate code for the deadline
   * - START
     - 32
     - window start index modulo INDEX_MOD
   * - SLOT
     - 13
     - ring slot of START
   * - FREQ
     - 32
     - generator frequency nu, signed, 2^-32 turn per sample
   * - PHASE
     - 32
     - generator start phase, 2^-32 turn
   * - AUX
     - 16
     - OFDM jobs: MOD [1:0], LAST [2], EQ_CAPTURE [3], TRAIN_INDEX [5:4] (0 to 3),
       LLR_SHIFT [10:6]. CSS jobs: PAIR [4:0] (0 undecided, 1 no pair, 2 to 28
       the pair distance D)
   * - RESERVE
     - 8
     - LLR FIFO beats to reserve before dispatch

Peak record
-----------

vrx_peak sends one ``VRX_PK_W``-bit record (233 bits) per CSS job. BIN and the
three powers belong to the strongest bin k, while BIN + FRAC is the fractional
peak of the reference path.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Contents
   * - CH, GEN, TYPE, MODE, LOG2N
     - 2:0, 3, 6:4, 8:7, 12:9
     - as in the job descriptor
   * - EXP
     - 16:13
     - block exponent e of the transform
   * - BIN
     - 28:17
     - peak bin k, the lowest index on a tie
   * - PAR
     - 29
     - PAR flag
   * - P_PEAK, P_LEFT, P_RIGHT
     - 61:30, 93:62, 125:94
     - mantissa squares of bins k, k - 1 and k + 1 modulo L
   * - TOTAL
     - 169:126
     - sum of the mantissa squares over all bins
   * - FRAC
     - 185:170
     - ``l u`` plus the fractional estimate on the leading bin ``q = k + l u``,
       limited by the power centroid when l = 0 and PAIR is 0 or 1, signed,
       2^-10 bin, within ``[-29184, 29184]``
   * - EARLY
     - 216:186
     - earliest-path map counted from the leading bin, zero for windows that are
       not down-dechirped
   * - GROUP
     - 226:217
     - v of the largest group sum Z_v (or S_v) of a header window, zero for other
       jobs
   * - OTHER
     - 232:227
     - signed offset of the window's other path from k, +i towards earlier
       paths, zero when there is none and for search windows and rotations

vrx_peak_early forms EARLY while the bins stream past, because the multiplier
is busy with the squares. A bin is windowed with its two neighbours once the
next bin has arrived, and its 17-bit magnitude estimate waits in a 32-entry
shift register until every peak that could claim it has been seen. When it
leaves, it is tested against an eighth of the peak's own estimate and against
its two neighbours, which are the next entry of the shift register and the bin
that left just before it. All three comparisons use the full 17 bits, so that
two neighbours above 2^14 are still told apart. A move of the peak clears the
map. Bins L - 1 and 0 need the wrap, so we form them after the last bin from
the kept bins 0 and 1 and then flush the shift register, which tests the bins
below a peak near bin 0. Bin 0 therefore leaves last, and bin 1 is first
tested without its farther neighbour. Its bit is cleared again when bin 0
leaves, if bin 0 is not lower, and bin 0 takes the level of bin 1 from a
register of its own.

Once the peak bin k is final, vrx_peak reads ``X[k+2u]`` to ``X[k+30u]`` and then
``X[k-2u]`` to ``X[k-30u]`` once more, one a cycle, and releases the buffer. Every
CSS job does the 58 reads, so the hold time of the buffer does not depend on the
window's type or PAIR. vrx_peak_early windows each of them with the two words
before it, so that the windowed magnitudes leave its window, sort and level
stages one a cycle as ``V_0``, ``V_1^+`` to ``V_29^+`` and ``V_1^-`` to
``V_29^-``. ``V_0`` takes the cycle before the first re-read word arrives and is
formed from the kept peak and neighbours. The first word of each side is windowed
with the kept ``X[k]`` and ``X[k+u]`` (or ``X[k-u]``), so no word is read twice.

vrx_peak_path judges each ``V_i`` one cycle after it, when ``V_(i+1)`` has
arrived, with ``V_(i-1)`` and ``V_i`` held in two registers. On each side it keeps
the largest local maximum so far and its i, and replaces it only by a strictly
larger one, so the nearest wins a tie. For the pair comparison it keeps A and B,
the largest ``V_i^+`` and ``V_i^-`` with i in ``{D-1, D, D+1}``, and the lowest i
that gives A, in the same way. When the u-side candidate (PAIR 0) or A (PAIR 2
to 28) changes, vrx_peak_early keeps the three words of that bin from a line of
the last seven words read. These become ``X[q-1]``, ``X[q]`` and ``X[q+1]`` for
vrx_peak_frac when l is not 0, turned around for a down-dechirp.

The test ``L V_i^2 > 16 T'`` needs a square, which the unit's own multiplier
forms after the stream (it is 18 x 18 bits, so that a 17-bit level is squared in
one issue). The u-side candidate is final with ``V_29^+`` and is squared at the
slot of ``V_4^-``, and the other side's candidate is squared the cycle after
``V_29^-``. ``T' = TOTAL - P_PEAK - P_LEFT - P_RIGHT`` is formed while the PAR
test runs, and the 48-bit compare is split at bit 24 over two cycles. l is
decided the cycle after ``V_29^-``, because with PAIR 0 it only needs the
u-side test and ``V^+ >= V^-`` of the two candidates. OTHER follows a few cycles
later, once the other side's square has been compared. For example, a down
window with its peak at bin 40 and a second path at bin 36 of 0.8 the peak's
level finds the candidate i = 4 on the u side, the other side holds only leakage,
and with a clean window the significance test passes, so OTHER = +4 and, with
PAIR 0, l = 4 and the fraction is taken around bin 36.

vrx_peak_centroid forms C from the squares of ``V_0``, ``V_1^+`` to ``V_3^+`` and
``V_1^-`` to ``V_3^-``, which the multiplier takes as those levels pass, one a
cycle. Each square is added to the denominator and, times ``|i|`` (a shift and
one add), to the positive or negative part of the numerator, where i counts in
natural bin order, so the u side counts ``+i`` in an up window and ``-i`` in a
down window. The quotient ``floor(1024 |N| / D)`` takes twelve restoring steps
of two cycles each, because a 40-bit subtract is split at bit 20, and a negative
N with a remainder goes one lower. The record then carries
``min(max(r, C - 128), C + 128)`` in place of the estimate r when the job is
neither a search window nor a rotation, PAIR is 0, 1 or 29 to 31, l is 0 and the
denominator is not zero. The limited estimate lies within 3,200 of zero, so
FRAC still fits 16 bits.

vrx_peak_group sums the groups of a header window with two copies of
vrx_peak_fives, a running five-bin sum over the power stream. Group v of the
first closes at bin ``4v + 2``, which opens group ``v + 1`` at the same time,
and the sum of bins 0 to 2 waits in a register and closes group 0 after bin
L - 1. With a pair distance D the second copy forms ``S'_v``, the bins around
``4v - D`` that ``S_v`` does not hold, so that ``Z_v = S_v + S'_v`` counts each bin
once. From D = 5 on, ``S'_v`` is the five-bin sum around ``4v - D`` and closes at
``4v - D + 2``. For D of 2 to 4 the spans overlap, and ``S'_v`` is the D bins from
``4v - D - 2`` to ``4v - 3``, a narrow window that leaves the bins between windows
out. For example, with D = 3 and v = 5, ``S'_5`` holds bins 15 to 17 and ``S_5``
bins 18 to 22. The second copy runs one cycle behind the first, so that the two
never close in the same cycle. The partner of a closing sum
waits in one of eight slots: ``S'_v`` in slot ``v mod 8`` until ``S_v`` closes,
and ``S_v`` in slot v when its partner lies across bin 0 and closes at the end
(v up to 7). Each pair is added and compared with the best so far, and a larger
``Z_v``, or an equal one with a lower v, takes GROUP. Without a pair distance
every ``S_v`` goes to the compare on its own. The five-bin sums are split into
halves over two cycles, which the stream allows because a power arrives only
every other cycle, and GROUP is final a few cycles after the last bin, long
before the record leaves.

The cycle counts below were measured with ``make test-peak``, from the read of
the last bin of the stream.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycles
   * - buffer released (``res_done``)
     - 70
   * - record, fraction without the reciprocal (``|d|^2 = 0``)
     - 81
   * - record, fraction with the reciprocal, not counting the wait for it
     - 111

The record with the reciprocal leaves within the 120 cycles that the
specification allows after the last bin (Fractional estimate). l needs the last
of the 58 re-read bins, which arrives about 70 cycles after the last bin, and
the fraction takes about 37 cycles after l. The earliest-path map is complete before l is
known. OTHER and the centroid follow within a few cycles of l, well before a
fraction that waits for the reciprocal, and a record without the reciprocal
leaves once all of them are ready.

Symbol record
-------------

vrx_ofdm sends one ``VRX_OF_W``-bit record per OFDM job after its output burst
has been written completely. The fields are as follows.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Contents
   * - CH, GEN, TYPE, AUX
     - 2:0, 3, 6:4, 22:7
     - as in the job descriptor
   * - ZERO_H
     - 23
     - some subcarrier had a zero channel estimate
   * - BEATS
     - 31:24
     - beats written
   * - FINE
     - 47:32
     - psi of a TRAIN_INDEX 1 or 3 job (signed, 2^-16 turn), zero in other records
   * - DRIFT
     - 63:48
     - tau of a payload symbol (signed, 2^-8 sample), zero in other records

Unit ports
----------

vrx_ingest:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - s_axis_tvalid, s_axis_tready, s_axis_tdata, s_axis_tuser
     - in/out
     - 1, 1, 48, 3
     - sample input, as at the top
   * - ch_active
     - in
     - NC
     - effective channel enable; a rising bit clears W, the slot and the NCO phase
   * - ch_live
     - in
     - NC
     - active with ENABLE set and no disable under way. A sample is written only
       if its channel is live at acceptance and stays active up to the write
       decision, and is dropped and counted otherwise.
   * - cfg_nco_freq, cfg_gain
     - in
     - 32 NC, 16 NC
     - per-channel settings
   * - timestamp
     - in
     - 64
     - free-running counter
   * - ring_rd_valid, ring_rd_ready
     - in, out
     - 1
     - FFT read request; ready is low in a cycle with a ring write
   * - ring_rd_ch, ring_rd_slot
     - in
     - 3, 13
     - read address
   * - ring_rd_data_valid, ring_rd_data
     - out
     - 1, 20
     - read data, exactly two cycles after the accepted request
   * - write_count
     - out
     - 32 NC
     - W per channel
   * - cap_timestamp, cap_index
     - out
     - 64 NC, 32 NC
     - newest capture per channel
   * - ev_dropped, ev_saturated
     - out
     - NC
     - one-cycle event pulses
   * - ev_absent
     - out
     - 1
     - a sample for a channel at or above NC was dropped

vrx_sched:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - job_valid, job_ready, job_desc
     - in, out, in
     - 1, 1, JOB_W
     - new job from vrx_sync; ready when the channel's slot is free
   * - job_pair, job_second
     - in
     - 1, JOB_W
     - the transfer carries a paired job, and job_second is its second window
   * - ch_active, ch_cancel
     - in
     - NC
     - cancel: drop the queued or loading job of that channel and take no new one
   * - write_count
     - in
     - 32 NC
     - from vrx_ingest
   * - cfg_tick_cycles
     - in
     - 16
     - base tick period
   * - disp_valid, disp_ready, disp_desc
     - out, in, out
     - 1, 1, JOB_W
     - dispatch to vrx_fft
   * - fft_abort
     - out
     - 1
     - pulse: abandon the running job (overwrite, cancel, preemption)
   * - fft_load_done, fft_xform_done, fft_done
     - in
     - 1
     - pulses: load ended, transform ended, consumer released the buffer
   * - abort_valid, abort_ready
     - out, in
     - 1
     - a job ended without a result; for a paired job, every job of the pair
       that had not ended
   * - abort_ch, abort_gen, abort_cause
     - out
     - 3, 1, 2
     - its channel, generation and cause (OVERWRITE, OVERRUN, CANCEL)
   * - abort_first_done
     - out
     - 1
     - FIRST_DONE: the first window of the pair finished, so its record may
       still follow
   * - fifo_pop
     - in
     - 1
     - one beat left the output, one credit back
   * - credit_release_valid, credit_release_count
     - in
     - 1, 8
     - credits handed back by vrx_sync
   * - ev_search_skip, ev_overflow
     - out
     - NC
     - event pulses
   * - fft_owned
     - out
     - 1
     - the FFT is owned by a job this cycle

vrx_fft:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - disp_valid, disp_ready, disp_desc, abort
     - in, out, in, in
     - 1, 1, JOB_W, 1
     - from vrx_sched; ready only when idle
   * - load_done, xform_done, done
     - out
     - 1
     - pulses as above; an aborted job gives none of them
   * - ring_rd_valid, ring_rd_ready, ring_rd_ch, ring_rd_slot
     - out, in, out, out
     - 1, 1, 3, 13
     - ring read port
   * - ring_rd_data_valid, ring_rd_data
     - in
     - 1, 20
     - ring data
   * - pk_res_valid, of_res_valid
     - out
     - 1
     - the buffer is handed to vrx_peak (CSS types) or vrx_ofdm (OFDM types)
   * - res_desc, res_exp
     - out
     - JOB_W, 4
     - descriptor of the job and block exponent, valid with res_valid
   * - pk_res_done, of_res_done
     - in
     - 1
     - pulse: the consumer has finished reading
   * - pk_rd_en, pk_rd_addr, of_rd_en, of_rd_addr
     - in
     - 1, 12
     - buffer read by bin number, in natural order (vrx_peak then reads 58
       bins near the peak again)
   * - buf_rd_data
     - out
     - 32
     - ``{Q[15:0], I[15:0]}``, exactly two cycles after the read

vrx_peak: ``res_valid`` (from pk_res_valid), ``res_desc``, ``res_exp``,
``res_done``, ``rd_en``, ``rd_addr``, ``rd_data``, ``cfg_par_thr`` (12 NC), and the
record output ``pk_valid``, ``pk_ready``, ``pk_record``.

vrx_ofdm: ``res_valid`` (from of_res_valid), ``res_desc``, ``res_exp``,
``res_done``, ``rd_en``, ``rd_addr``, ``rd_data``; the LLR stream
``m_llr_valid``, ``m_llr_ready``, ``m_llr_data`` (64), ``m_llr_keep`` (8),
``m_llr_last``, ``m_llr_ch`` (3), ``m_llr_type`` (2); and the record output
``of_valid``, ``of_ready``, ``of_record``.

The shared reciprocal connects vrx_peak to vrx_ofdm with a request-acknowledge
pair and a shared result:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir (at vrx_peak)
     - Width
     - Description
   * - recip_req
     - out
     - 1
     - request, held with its value until recip_ack
   * - recip_value
     - out
     - 31
     - unsigned input, nonzero unless the ratio is undefined
   * - recip_ack
     - in
     - 1
     - one cycle, the request has started the reciprocal
   * - recip_done
     - in
     - 1
     - one cycle, the peak unit's result is on recip_exp and recip_frac
   * - recip_exp, recip_frac
     - in
     - 5, 11
     - ``1/value = (1 + frac 2^-11) 2^-exp``, as vrx_recip gives it

recip_done follows recip_ack by the reciprocal's fixed latency (18 cycles).
The arbiter in vrx_ofdm is round robin, as the specification describes.

vrx_sync:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - cfg_enable, cfg_eq_capture
     - in
     - NC
     - register bits
   * - cfg_sf, cfg_bw, cfg_det_log2k, cfg_s1, cfg_s2, cfg_llr_shift
     - in
     - 4 NC, 2 NC, 2 NC, 12 NC, 12 NC, 5 NC
     - register fields
   * - cfg_cap_k, cfg_cap_thr
     - in
     - 3 NC, 12 NC
     - capture rule, read at every header record
   * - ch_active, ch_live, ch_pending, ch_state
     - out
     - NC, NC, NC, 3 NC
     - effective enable, live (low from the cycle after the disabling write),
       enable held pending, state
   * - job_valid, job_ready, job_desc, job_pair, job_second, ch_cancel
     - out, in, out, out, out, out
     - 1, 1, JOB_W, 1, JOB_W, NC
     - to vrx_sched
   * - abort_valid, abort_ready, abort_ch, abort_gen, abort_cause,
       abort_first_done
     - in, out, in, in, in, in
     - 1, 1, 3, 1, 2, 1
     - from vrx_sched
   * - credit_release_valid, credit_release_count
     - out
     - 1, 8
     - to vrx_sched
   * - pk_valid, pk_ready, pk_record
     - in, out, in
     - 1, 1, PK_W
     - from vrx_peak
   * - of_valid, of_ready, of_record
     - in, out, in
     - 1, 1, OF_W
     - from vrx_ofdm
   * - cap_timestamp, cap_index
     - in
     - 64 NC, 32 NC
     - from vrx_ingest
   * - m_ctl_valid, m_ctl_ready, m_ctl_data, m_ctl_last, m_ctl_ch, m_ctl_type
     - out, in, out, out, out, out
     - 1, 1, 64, 1, 3, 2
     - metadata and end-status bursts
   * - ev_detect, ev_sync_fail, ev_header_error, ev_packet, ev_capture,
       ev_end_overflow, ev_end_overrun, ev_packet_end
     - out
     - NC each
     - event pulses
   * - st_valid, st_ch, st_header, st_freq, st_time, st_rssi, st_snr
     - out
     - 1, 3, 26, 20, 20, 16, 16
     - status of a good header
   * - st_end_valid, st_end_ch, st_end_status
     - out
     - 1, 3, 8
     - status of an ended packet

vrx_regs: the APB port and ``irq``; the output stream ``m_axis_*``; the LLR
stream from vrx_ofdm (``s_llr_*``) and the control stream from vrx_sync
(``s_ctl_*``), with the same fields as the sending side; ``fifo_pop`` to
vrx_sched; the configuration outputs ``cfg_enable``, ``cfg_sf``, ``cfg_bw``,
``cfg_eq_capture``, ``cfg_det_log2k``, ``cfg_cap_k`` (3 NC), ``cfg_s1``,
``cfg_s2``, ``cfg_par_thr``, ``cfg_cap_thr`` (12 NC), ``cfg_nco_freq``,
``cfg_gain``, ``cfg_llr_shift``, ``cfg_tick_cycles``; ``timestamp``; and every
event, state and status input listed above, plus ``fft_owned``.

Sync unit
---------

vrx_sync keeps one context word per channel and runs one shared machine over
all channels. The machine takes one event at a time: enable changes first, then
abort, peak and symbol records, in that order. It copies the channel's context
into a working word and drops a record that does not answer the channel's
outstanding job, or whose type is not the one the channel's state waits for. A
record that does goes to the step unit of the channel's state, and an abort
record restarts the search instead. An abort record with FIRST_DONE whose
first record has not come yet is kept in the channel flags, with its cause,
until that record, which then acts as the abort. The plan that comes
back moves the window, may ask for a metadata or end-status burst, and gives
the next job. When the plan asks for a pair, the machine forms the second
window from the first (moved by N/4 for D1 and by 9M/8 for a training window,
with the generator phase advanced by nu 9M/8), and both go to vrx_sched in one
transfer. The record of the first window of a pair only updates the context.
The working word is then written back, and the plan's notes
become event pulses. The unit is split as follows.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - vrx_sync
     - instances of the blocks below and the words of the control bursts
   * - vrx_sync_control
     - the shared machine: event choice, load, record check, abort and close,
       window advance, burst request, job and write-back
   * - vrx_sync_store
     - context words and channel flags (with a held abort and its cause),
       enable and disable held pending, and the live flags of the ingest
   * - vrx_sync_select
     - settings and capture timestamp of the selected channel, the fresh context
       of a channel being enabled
   * - vrx_sync_job
     - job descriptor from the working word and plan, and the generator frequency nu
   * - vrx_sync_steps
     - the step units below and the choice among them by channel state
   * - vrx_sync_detect
     - search runs, detection and the sync words
   * - vrx_sync_offset
     - the down-chirp windows, the coarse frequency and the earliest-path map
       of the window that gives F_D
   * - vrx_sync_solve, vrx_sync_header
     - header decode and checks, the fine offset solution and capture
   * - vrx_sync_ofdm
     - training and payload windows
   * - vrx_sync_db, vrx_sync_log_table
     - preamble power sums and their RSSI and SNR in dB (the table is generated
       by ``scripts/gen_sync_log_table.py``)
   * - vrx_sync_burst
     - metadata and end-status bursts on m_ctl
   * - vrx_sync_status
     - event pulses, packet status and credit release

The sync-word tests of vrx_sync_detect run in the order of the
specification: preamble by Q, the expected shift by Q, preamble by BIN and the
expected shift by BIN, where the shift is s1 in ALIGN and s2 in SYNC. The first
aligned window after a detection or a capture is tested for a hold before
anything else. It is held as the first sync-word window when its Q lies within
three bins of s1 + r or its BIN within three bins of s1, and its BIN lies more
than three bins from 0. A held window is therefore never preamble, even with Q
near r. Otherwise the first window is preamble by Q anywhere from r - 3 to
r + 31. HELD and HELD_Q (the kept Q) are the context fields of a held window.
The window after it goes on to E1 when its Q lies within three bins of s2 + r
or of s2 + HELD_Q - s1, or its BIN within three bins of s2. Otherwise it makes
both windows preamble when its Q lies within three bins of HELD_Q, and anything
else is a sync failure.

A held window also moves U' from U - R by its Q - BIN, taken signed modulo N,
and the result is kept in the usual U' format (2^-10 bin, reduced into
[-N/2, N/2)). vrx_sync_detect writes the moved U' when the window is held
rather than when s2 passes. This is safe because a "both" outcome replaces U'
with the fractional peak of its second window and a sync failure ends the
packet. The move is a whole number of bins, so only the 12 integer bits of U'
take part. Their sum with Q - BIN is formed in the cycle that forms the other
sync-word differences and is registered, and the check cycle only reduces and
selects it. For example, a held window at BIN 124 with Q = 16 at N = 128 and
U - R = 0 gives Q - BIN = -108, which is +20 modulo N, so U' = 20.

The context also keeps the packet's path pair PAIR. vrx_sync_job copies it into
AUX[4:0] of every aligned, down and header job, and search jobs carry 0. The
value is the one in the context when the job is written, so a job carries what
the record before it left. PAIR changes on these records:

.. list-table::
   :header-rows: 1

   * - Record
     - PAIR afterwards
   * - detecting search window, capturing header window
     - 0
   * - first aligned window taken as preamble by Q, or held as the first
       sync-word window, while PAIR is 0
     - ``max(|OTHER|, 1)``, or 1 when ``|OTHER|`` lies above 28
   * - any other
     - unchanged

PAIR 29 to 31 is never written, because the peak unit reads it as 1. For
example, when the first aligned window reports OTHER = -4, every aligned, down
and header job written from its record on carries PAIR 4, whatever the OTHER
of the later windows, DF included. After a late detection whose first aligned
window is held with OTHER = +4, the s2 window and every job after it carry 4.
When that held window is followed by a "both" outcome instead, the second
window sets r and U', and PAIR stays at 4.

The context word is 727 bits per channel, and PAIR takes 5 of them (40 flops
in the eight-channel build). vrx_sync_detect adds one 12-bit register for the
moved U'.

OFDM unit
---------

vrx_ofdm takes the FFT buffer of every TRAINING and PAYLOAD job. A sequencer
walks the used subcarriers in increasing k and issues one read at a pace set
by the job kind, and each issued subcarrier runs down a fixed-latency pipeline
keyed by its age, so no handshake is needed inside the unit. The per-channel
context RAM (NC x 256 words of 48 bits) holds Y1 after the first training job
and H with ``1/|H|^2`` after the second. The unit is split as follows.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - vrx_ofdm
     - sequencer, pipeline ages, job fields and exponents, context RAM, record
   * - vrx_ofdm_products
     - the unit's multiplier and the products the ages take from it (``rho = Y conj(H)``, ``|H|^2``,
       Y2 conj(Y1))
   * - vrx_ofdm_estimate
     - ``H = X (Y1 + Y2) / 2`` at the larger exponent, rounded half away from zero
   * - vrx_ofdm_track
     - the three pilot passes with S and C, the CORDIC and its phase ramps, Z with psi, and tau
   * - vrx_ofdm_recip
     - vrx_recip behind the two-way arbiter shared with vrx_peak
   * - vrx_ofdm_llr
     - LLRs, or equalized symbols in capture mode, packed into beats and a small FIFO

A training job with an even TRAIN_INDEX (0 or 2) only copies Y1 into the
context RAM, one subcarrier per cycle. A job with an odd index (1 or 3) forms H
and asks the reciprocal for
``1/|H|^2``, one subcarrier at a time, so its pace is the reciprocal's latency.
In the same pass it forms ``Y2 conj(Y1)`` on the multiplier at ages 3 to 6, ahead
of the squares of H, with Y1 from the context word in the place that H takes
in a payload job. vrx_ofdm_track adds each component, halved, into the
registers that hold S in a payload job, and starts the CORDIC on Z at age 10
of the last subcarrier. psi is ready 32 cycles later, at age 42, and rounded
from 2^-24 to the record's 2^-16 turn. The reciprocal of that subcarrier
returns at age 31 unless the peak side holds the reciprocal, so the record
usually waits about eleven cycles for psi. In the case cycles of ``make
test-ofdm``, which sends no peak requests, the testbench requires every
estimate record to be held this way, and the bound checker asserts that no
estimate record leaves before psi (``a_fine_before_record``). There the record
follows the hand-off by 40 cycles at every M.

A payload job rounds ``-M alpha`` into DRIFT once alpha is known, before its
data pass, and sends it with the record.

The unit test checks every FINE and DRIFT field. Z must equal, bit for bit, the
sum that the testbench forms from the buffer words, and DRIFT must be the
unit's own alpha rounded as specified. With alpha in 2^-27 turn an exact tie of
that rounding comes up about once in 2^11 to 2^13 symbols, and none of the 266
payload symbols of the unit test is one, so the tie rule itself is not
exercised. Every payload record is also held against theta, which the generator
forms as ``arg C`` from the pilots with H as stored. The case fine applies
residual offsets of 0.05, 0.2, 0.35 and 0.44 subcarrier of both signs, and the
case drift applies timing shifts growing to 1.8 samples at M = 64 and 2.25
samples at M = 256 in both directions. The cases second_pair and
second_pair_turns send all four training jobs, the first pair turned by an
extra residual of up to 0.35 subcarrier, and check that H, the LLRs and the
equalized values after job 3 come from jobs 2 and 3 alone, with two channels
alternating job by job in the second. The case track_skew sends two taps, one
of 0.7 and one of 1.0j or -1.0j, six samples apart at M = 64 and 30 at M = 256,
so ``|H_k|`` slopes across the band, with timing shifts of 0.5 to 0.6 sample
per symbol. The cases deep_saturate and deep_saturate_tracked run at an
LLR_SHIFT 10 to 12 below the scaling that brings typical LLRs near 60, with
flat pilots and with tracking. That is past the range that the specification's
tracking term covers, and in both the largest LLR error is 2, at the edge of
the tolerance.

.. list-table::
   :header-rows: 1

   * - Figure (``make test-ofdm``)
     - Measured
     - Bound
   * - FINE against ``arg Z``, worst over 99 estimate jobs
     - 0.49 LSB
     - 2 LSB
   * - Estimate records held for psi, of 99 (all 3 of case cycles)
     - 62
     - every one without peak requests
   * - DRIFT against ``-M alpha`` with H as stored, worst over 266 payload symbols
     - 0.50 LSB
     - 1 LSB
   * - theta against ``arg C`` with H as stored, worst over 266 payload symbols
     - 4.95 LSB of 2^-16 turn
     - 16 LSB, the testbench's own limit
   * - psi against 9/8 of the applied offset (case fine)
     - 5.6e-4 turn
     - 2^-9 turn, the testbench's own limit
   * - tau against the applied shift (case drift)
     - 0.0059 sample
     - 0.05 sample, the testbench's own limit

A payload job makes four passes over the buffer. The first pass reads the
pilots six cycles apart and finds the shift that brings every component of
the pilot products below 2^14 in magnitude, which leaves them within 16 bits
after rounding. The second reads them again eight cycles apart, rounds each
c_k with that shift and sums the pair products of S on the multiplier in the
cycles that no other age uses. The CORDIC gives 8 alpha from S, and the third
pass reads the pilots once more, 25 cycles apart, forms the same rounded c_k
and rotates each on the CORDIC by ``-k alpha``, starting at
``(3M/8 - 4) alpha`` and stepping by ``-8 alpha``. Each c_k goes in at 2^8 times
its value, so that C fills the CORDIC's mantissa as S does. The rotated pilots
are summed into C, and the CORDIC gives theta from C once the last rotation is
in. We re-read the pilots rather than keep the rounded c_k, because the third
pass needs only a pass code and a pace, while a buffer would take 24 words of
32 bits. The data pass then issues one data subcarrier every 25 cycles.
vrx_ofdm_track keeps theta and 8 alpha in 2^-24 turn and the phase
``-(theta + k alpha)`` in 2^-27 turn, steps it by alpha at every k, pilots and
DC included, and each data product is rotated by that phase rounded to 2^-24
turn. The rotated product and ``|H|^2`` then go to vrx_ofdm_llr. The unit test compares every rotated product with the exact
rotation by the unit's own theta and alpha, and the worst error over all cases
of ``make test-ofdm`` is 0.40 of the specification's bound ``2^-20 |p| + 2``.
In capture mode the data pass slows to 44 cycles per subcarrier, because the
equalized values borrow the multiplier for the stored reciprocal after the
rotation.

CORDIC
~~~~~~

vrx_cordic is a shift-add CORDIC of 24 iterations, one per cycle, used for
both modes. It takes a 38-bit complex input, which one shift common to x and
y brings to a 24-bit mantissa with four guard bits, so the iteration adders
are 32 bits wide. In vectoring mode a vector in the left half-plane is first
turned by a half turn, and in rotation mode the nearest quarter turn is taken
out of the angle exactly, so the iterations only see a residual within 1/8
turn. Angles are kept in 2^-28 turn inside and in 2^-24 turn at the ports. The
gain of 1.6467603 is removed with the constant
``2^-1 + 2^-3 + 2^-14 + 2^-16 - 2^-6 - 2^-9 - 2^-12 - 2^-20 - 2^-23 - 2^-26``
(relative error 9e-9), summed over three stages of two-input adds, after which
the guard bits are rounded off and the input shift is undone. An input on an
axis, or a rotation by a whole number of quarter turns, skips the iterations
and is exact when no shift was needed.

An iteration shifts by up to 23 places, with five select bits, and adds 32
bits. The add is written as a carry select at bit 16, so both upper sums are
formed while the lower carry ripples, and a subtraction adds the inverted step
with a carry in. The loaded operands (the shifted input, turned by the half or quarter
turn) are registered a cycle before the first iteration, which keeps the load
select out of the iteration add. The gain removal takes three stages, so that
every stage keeps a single two-input add, and the last add with the rounding
is registered before the input shift is undone. The input shift needs four
select bits, and its encoder looks only at the 14 bits above the mantissa.
Done follows start by 32 cycles, and a new start may come every 25 cycles, so
two rotations can be in flight. This spacing sets the 25-cycle pace of the
data pass and of the third pilot pass.
The unit test drives random vectors of every size in both modes, with axes and
quarter turns among them.

.. list-table::
   :header-rows: 1

   * - Figure (``make test-ofdm``, case cordic)
     - Measured
     - Bound
   * - Rotation error, worst over 10,053 rotations
     - ``2 + 2.1e-7 |v|`` LSB
     - ``2 + 2^-21 |v|`` LSB (``2^-21`` is 4.8e-7)
   * - Vectoring angle error for ``|v| >= 2^23``, worst over 9,968 vectors of
       every size
     - 0.92 LSB of 2^-24 turn
     - 3 LSB
   * - Vectoring angle error below 2^23, as ``(error - 2) |v|``
     - 7.3e5 LSB
     - 2^23 LSB

The bounds are the specification's (Pilot tracking). The rotation bound adds
the guard bits' truncation over 24 iterations, about 2.5 mantissa LSB on a
mantissa of at least 2^23, and the last iteration's 2^-23 radian. Below 2^23 a
vector keeps its integer scale, and the same truncation leaves an angle error
of about 2.5 / |v| radian.

Shared reciprocal
~~~~~~~~~~~~~~~~~

vrx_recip forms ``1/x = (1 + frac 2^-11) 2^-exp`` for a 31-bit unsigned x by a
restoring recurrence, one quotient bit per cycle, and its done follows start
by exactly 18 cycles. Zero gives exp 0 with every fraction bit set, which is
larger than any true result. The reciprocal takes one start at a time.

vrx_ofdm_recip places it between the two users. The OFDM side posts one
request at a time with a tag (its H, bin and last flag) that comes back with
the result. The peak side holds its request and value until the acknowledge,
which is the start itself. When both wait at a free reciprocal, the side that
was not served last goes first, so neither side can starve the other, and
either side waits for at most one reciprocal of the other. The wait bounds of
the specification (section "Fractional estimate") are asserted in the bound
checker, and the unit test measures the peak side.

.. list-table::
   :header-rows: 1

   * - Figure (``make test-ofdm``)
     - Measured
     - Bound
   * - Relative error, worst over 20,092 random inputs (case recip)
     - 2.7e-4
     - 2^-11
   * - Peak request to acknowledge, longest (cases contention, retrain)
     - 18 cycles
     - 18 cycles

Cycle budget
~~~~~~~~~~~~

A payload symbol at M = 64 lasts 72 samples, which is 86,400 cycles at
500 kHz, so eight such channels leave 10,800 cycles to each symbol. The
budget grows with M in the same ratio. We measure the tracked payload path
in the case cycles of ``make test-ofdm``, with a sink that is always ready and
no peak requests, and the testbench fails a payload record that comes later
than the budget in any case with an always-ready sink. The hand-off runs from
res_valid to res_done and holds the FFT buffer. The record follows the last
LLR beat.

.. list-table::
   :header-rows: 1

   * - Figure (``make test-ofdm``, case cycles)
     - M = 64
     - M = 256
   * - Data subcarriers per symbol
     - 42
     - 168
   * - Hand-off
     - 1,393 cycles
     - 5,274 cycles
   * - Record after res_valid
     - 1,448 cycles
     - 5,328 cycles
   * - Hand-off per data subcarrier
     - 33.17 cycles
     - 31.39 cycles
   * - Data pass per data subcarrier
     - 25.00 cycles
     - 25.00 cycles
   * - Budget per symbol, eight channels at 500 kHz
     - 10,800 cycles
     - 43,200 cycles

At M = 64 a symbol thus takes 13.4% of its budget. The data pass takes 25
cycles per data subcarrier, and the rest of the hand-off (about 343 cycles at
M = 64, 1,074 at M = 256) goes to the three pilot passes, the pilot rotations,
the two vectorings and the pipeline drains. A capture symbol takes a hand-off
of 2,211 cycles at M = 64 and 8,441 at M = 256.

Output path
-----------

vrx_regs stages control beats from vrx_sync in a 64-entry FIFO and merges them
with the LLR stream of vrx_ofdm into the 256-entry LLR FIFO one whole burst at a
time. Metadata and end status are reserved by the first header job of the
packet and payload bursts by their own jobs, so neither FIFO can overflow and
vrx_sync never waits for room. vrx_sched holds the credit count: 256 after
reset, less each reservation at dispatch, plus one for every beat that leaves
the output and every credit that vrx_sync hands back.

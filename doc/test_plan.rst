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
       saturation), disabled and absent channels, interleaving, read and write
       collisions, the index wrap, timestamp captures, reset in traffic, and
       the RAM wrappers on the macro models
   * - ``test-sched``
     - vrx_sched
     - EDF order and ties, readiness, the index wrap, overwrite aborts,
       preemption once and only before the transform ends, credits, overrun,
       cancel, deadlines across 2^16, and two random runs
   * - ``test-sync``
     - vrx_sync
     - detection runs, averaging across bin 0, alignment, sync word, offset
       solution at and near plus and minus B/4, header checks, metadata fields,
       OFDM window positions, aborts, credits, disable and pending re-enable,
       capture, clamping of mode fields
   * - ``test-ofdm``
     - vrx_ofdm, vrx_recip
     - channel estimate and LLRs for every modulation and M against the
       specification's formula, exponents, zero channel estimate, LLR_SHIFT
       saturation, eight interleaved channels, output backpressure
   * - ``test-regs``
     - vrx_regs
     - reset values and access types, unmapped addresses, W1C and counters
       meeting events, atomic timestamp read and load, interrupts, output
       merge, and agreement of ``sw/vrx_regs.h`` with the RTL address map
   * - ``test-model``
     - reference model
     - CRC, Gray mapping, LFSR, constellations, and that the model receives
       every case's transmitted packets

Top-level tests
---------------

``test-top`` runs every case of ``dv/tests/cases`` except those marked full,
which ``test-top-full`` adds. Each packet case checks the metadata (header,
F, T, RSSI, SNR, sequence, TIMESTAMP and OFFSET against the testbench's own
cycle count), every LLR within the specification's tolerance and the end
status, then reads the channel's counters and state.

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
   * - ``sync_mismatch``
     - wrong s1, then wrong s2, then a good packet
   * - ``foff_edge_sf7``, ``foff_edge_sf12``
     - frequency offset at exactly plus and minus B/4
   * - ``peak_wrap``
     - timing plus frequency offset that wraps the up-chirp peak across bin 0
   * - ``index_wrap``
     - a packet received across the 3 x 2^30 index wrap (INDEX_START near it)
   * - ``small_m256``
     - M = 256 on the NUM_CHANNELS = 1, MAX_SF = 8 build (768-sample ring)
   * - ``multi8_sf7``, ``multi8_mixed_short``
     - eight channels at 500 kHz in real time, no input overflow, FFT
       occupancy read from the counters at most 50%; ``multi8_mixed`` and
       ``multi8_sf12`` (full) do the same with SF 7 to 12 and with SF12
   * - ``multi8_same_symbol``
     - all eight channels reach header decode in the same symbol
   * - ``capture_stronger``
     - a preamble 10 dB stronger arrives during a header and takes over
   * - ``sink_stall``
     - TREADY held low while two channels stream payload and a third passes
       its header; a fourth channel is still detected, waiting packets end
       with OUTPUT_OVERRUN
   * - ``preempt_search``
     - header and payload jobs of an SF7 channel preempt SF12 search jobs of a
       125 kHz channel, each search job at most once (the scheduler checker
       counts preemptions)
   * - ``disable_mid_packet``, ``reenable_immediate``
     - a channel disabled in its payload, and disabled and enabled again at
       once in its header, while others receive
   * - ``timestamp_loaded``
     - TIMESTAMP and OFFSET at SF7 and SF12 while four SF12 search channels
       load the FFT
   * - ``eq_capture``
     - equalized-symbol bursts in capture mode against the model
   * - ``ppm20_long_m256`` (full)
     - +20 ppm over 1,024 symbols at M = 256, so the drift passes half a
       sample about six times and the window is moved each time, LLRs against
       the model with ``complete_ofdm`` set (see EVM at the port)
   * - ``tb_reset``, ``tb_enable_reset``
     - reset in the middle of an LLR burst, and a channel's enable cleared and
       set in mid-traffic, each with an APB access and an input sample in the
       first cycle after
   * - ``tb_regs``, ``tb_regs_small``, ``tb_irq``
     - every register's reset value and access type on both builds, and each
       interrupt cause raised, masked and cleared

EVM at the port
---------------

``test-evm`` runs the cases that carry an ``evm`` section, through the same
testbench, with ``dv/evm/run_evm.py``. The channel under test is in capture
mode, and its EVM is taken from the equalized values at the port against the
constellation points that were sent, over every data subcarrier of the
packet. The target is the requirements' figure of -35 dB or better. In
``test-evm`` every packet is cut to 32 symbols and the input runs faster
than real time (the case's gap, which TICK_CYCLES follows), and
``make evm-full`` runs the 1,024-symbol packets. The metadata, the end status
and the equalized values also go through the scoreboard against the model.

These cases set ``complete_ofdm``, which makes the model do what the
receiver must do once it is finished: earliest-path placement, fine frequency
from the phase between the two training symbols with both training windows
transformed again, and sample slip when the drift passes half a sample, with
the generator phase running on across the moved window. A slip decision
within 2^-8 sample of the limit may fall one symbol apart in the hardware, so
the equalized values of the window after such a decision are checked for EVM
only, and the runner prints how many there were.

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
   * - ``slip_in_pilot``, ``repeat_in_pilot``
     - -20 and +20 ppm at M = 256 over 100 symbols, so the drift passes half a
       sample inside a payload symbol (symbol 87 or 84) and the next window
       moves one sample later or earlier. Channel 0 sends LLRs, which are
       checked against the model, and channel 1 sends equalized values. The
       EVM over the 8 symbols either side of the move must meet the target as
       well. These are not shortened.

Block invariants
----------------

The checker bound to ``vrx_top`` asserts that no FFT ring read returns a
sample that has been overwritten, that every ready and eligible job starts
within the start bound of the specification, and that every accepted sample
of an active channel is written to its ring exactly once. Each unit's checker
covers its own handshakes, FIFOs and records.

Cases not built yet
-------------------

These cases belong to parts of the receiver that are not built yet, and they
are listed here so that they are written with those parts:

- the fractional offset sweep in steps of 1/64 bin at every SF, with f = 0,
  t' = 0.25 and s1 = s2 = N/2 among them (phase step at the sync-chirp wrap);
- f = N/4 - 0.5 with U' = 0 (edge sign decision with a half-sample step);
- SF12 at 20 ppm with a half-sample timing fraction;
- detection probability against the model at the 90% SNR of each SF.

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
   * - ``tb_reset``, ``tb_regs``
     - reset in traffic with an access in the first cycle after it; every
       register's reset value and access type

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
- M = 64 with taps 0.7 at delay 0 and 1.0 at delay 6 (earliest-path
  placement), and the EVM target at plus and minus 20 ppm over 1,024 symbols;
- a sample slip inside a pilot symbol, and SF12 at 20 ppm with a half-sample
  timing fraction;
- detection probability against the model at the 90% SNR of each SF.

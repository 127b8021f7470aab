# Valetudinary-RX

Valetudinary-RX is an eight-channel receiver for sub-GHz metering gateways,
written in Verilog-2005 for ASAP7 at 600 MHz. Every packet starts with a chirp
spread spectrum (CSS) preamble and header and continues with an OFDM payload on
the same channel. Samples of up to eight channels arrive interleaved on one
AXI4-Stream input. The block finds each packet, solves its frequency and timing
offset from the chirps, decodes the header and turns the OFDM symbols into
max-log LLRs, which leave with the packet metadata and an end status on one
AXI4-Stream output. One FFT engine and one earliest-deadline-first scheduler
serve all channels, the block has exactly four general multipliers, and its
SRAM holds 1,235,776 bits.

```
 s_axis --> vrx_ingest --(write)--> ring RAM (8 x 6144 x 20) --(read)--+
            NCO, gain, sat                                             |
                 | write counts, timestamp captures                    v
                 v                                     +----------> vrx_fft ----------+
 vrx_regs <--> vrx_sync <----> vrx_sched --dispatch----+   dechirp and rotation in    |
 APB, IRQ,     per-channel     EDF queue, deadlines,       the operand load, radix-2  |
 timestamp,    contexts,       preemption, overwrite       DIT, block floating point, |
 output FIFOs, shared state    guard, output credits       quarter-wave table         |
 m_axis        machine                                                                |
      ^          ^   ^                                                                |
      |          |   +---- peak records ---- vrx_peak <-- bins of CSS jobs -----------+
      |          +-------- symbol records -- vrx_ofdm <-- bins of OFDM jobs ----------+
      +------------------- LLR bursts -------+  channel estimate, reciprocal, LLRs
```

## Features

- Waveform of the specification: eight up-chirps, a two-chirp sync word at
  register-set shifts, two down-chirps, an eight-symbol Gray-coded header with
  CRC-8, two training symbols from a 9-bit LFSR and 1 to 1,024 OFDM payload
  symbols at M = 64, 128 or 256 with BPSK, QPSK or 16-QAM.
- SF 7 to 12 at 125, 250 or 500 kHz per channel, with eight channels on one
  input stream.
- Per-channel NCO derotation and digital gain to 10-bit ring samples, with
  saturation counting and a ring of 1.5 x 2^MAX_SF samples per channel (at
  least 768).
- One FFT engine from 64 to 4,096 points with the dechirp and frequency
  removal fused into its operand load, one butterfly every four cycles and
  conditional block floating point.
- Detection by peak-to-average ratio over two or four windows, alignment,
  sync-word check, and a fractional frequency and timing solution over plus
  or minus B/4. The peak unit forms a three-bin complex-ratio fraction with
  its bias correction, and the solution takes a down window and a header
  padding symbol that both start on a chirp boundary. Header decode with CRC
  and field checks, and capture of a stronger preamble during the header.
- Channel estimate from the two training symbols, transformed twice: the
  phase between the first pair gives the residual frequency, which is removed
  before the second pair forms the estimate. Pilot tracking of the phase slope
  and then the common phase of every payload symbol with a shift-add CORDIC,
  sample slip and repeat when the drift passes 5/8 sample, and OFDM windows
  placed from the earliest path seen in the down-chirp spectrum. Max-log LLRs
  scaled by the channel gain, 8 bits each, with a register-set scaling.
- Earliest-deadline-first scheduling with preemption of search jobs, an
  overwrite guard, and output-space reservation, so a stalled sink delays only
  the packets that wait for room.
- APB4 register file with per-channel configuration, status and statistics,
  interrupts, a 64-bit timestamp counter, and metadata carrying the arrival
  time, RSSI, SNR and the offset estimates in Q11.8.
- Per-channel enable that acts as that channel's own reset.
- A capture mode that sends the one-tap equalized symbols (Q3.12) instead
  of LLRs, for measuring the constellation at the port.

## Running the checks

```
make lint elab test formal mutants
```

`lint` runs Verilator `-Wall` and slang on the two shipped builds
(NUM_CHANNELS 8 with MAX_SF 12, and NUM_CHANNELS 1 with MAX_SF 8). Waivers are
kept in `rtl/vrx_lint.vlt`, each with its reason. `elab` reads the whole design
into Yosys and fails on a latch, an asynchronous reset, a combinational loop or
an undriven or multiply driven net. `test` runs every unit test and the
top-level cases and ends with a line `N passed, N failed`. Its reduced
fractional-offset run (`test-frac`) and EVM run (`test-evm`) share the
top-level testbench build. `formal` runs the SymbiYosys proofs of the
scheduler, a FIFO, the output merge and the reciprocal arbiter at small sizes,
and `make formal-bugs` shows that each proof fails on its deliberate test
bugs. `make mutants` runs the mutant table of
`dv/mutants/mutants.tsv`. Outside CI, `make test-top-full` adds the long
top-level cases, `make frac-full` and `make evm-full` run the full statistics,
`make evm-study` compares the model's EVM on the exact channel and through the
sinc resampler, `make coverage` measures line and branch coverage over the
simulations of `make test`, and `make synth` synthesizes the default build and times it at the slow
corner. Everything is written under `build/`, and `make clean` removes it. CI
runs `.ci/run`, which checks the tools and runs this command.

Several top-level cases feed samples faster than real time, with the
TICK_CYCLES register scaled by the same factor so that the scheduler sees the
same deadlines in ticks. The test plan names them.

## Measured results

| Figure | Result | Target | Make target |
|---|---|---|---|
| FFT error against NumPy, RMS over bins, 4,096 points, full-scale input | 1.40 LSB (bound 13.3) | the specification's bound | `test-fft` |
| FFT cycles, 4,096 points, dispatch to hand-over | 106,660 (bound 107,337) | the specification's bound | `test-fft` |
| FFT cycles, 64 points | 982 (bound 1,104) | the specification's bound | `test-fft` |
| FFT occupancy, eight channels at SF7 and 500 kHz | 10.8% | at most 50% | `test-top` (`multi8_sf7`) |
| FFT occupancy, eight channels at SF7 to 9 mixed | 8.7% | at most 50% | `test-top-full` (`multi8_mixed_short`) |
| FFT occupancy, eight channels at SF12 and 500 kHz | 18.1% | at most 50% | `test-top-full` (`multi8_sf12`) |
| FFT occupancy, eight channels at SF7 to 12 mixed | 5.1% | at most 50% | `test-top-full` (`multi8_mixed`) |
| Input overflow with eight channels at 500 kHz | none (no skipped window) | none | `test-top` (`multi8_sf7`) |
| Packets received end to end, SF7 to SF12, every M and modulation | LLRs match the model | match within the specification's tolerance | `test-top` |
| Noise-free bias of F, 16 points at SF7 and 8 at SF8 | below 2^-9 bin (every F equal to the sent f in Q11.8) | at most 0.02 bin | `test-frac` |
| Noise-free bias of F, 64 points at each SF 7 to 12 | below 2^-9 bin (every F equal to the sent f in Q11.8) | at most 0.02 bin | `frac-full` |
| RMS error of F against the double-precision model, three SNRs per SF, SF 7 to 9 | ratio 0.987 to 1.015 (16 to 24 packets per SNR) | within 10% | `frac-full` |
| RMS error of F against the double-precision model, three SNRs per SF, SF 10 to 12 | ratio 0.957 to 1.046 (8 to 12 packets per SNR) | within 10% | `frac-full` |
| Packets detected at the model's 90% point, 200 trials, SF 7 to 9 | SF7 184, SF8 184, SF9 187 of 200, each equal to the model's count and inside its counts at -0.5 and +0.5 dB | within 0.5 dB of the model | `frac-full` |
| Packets detected at the model's 90% point, SF 10 to 12 (96, 64 and 64 trials) | 95, 60 and 61, each equal to the model's count and inside its counts at -0.5 and +0.5 dB | within 0.5 dB of the model | `frac-full` |
| Packets detected at the model's 90% point, 64 trials | SF7 59 at -5.5 dB, SF8 58 at -8.9 dB, both equal to the model's count and inside its counts at -0.5 and +0.5 dB | within 0.5 dB of the model | `test-frac` |
| Post-equalization EVM at +-20 ppm, multipath within the prefix, 1,024 symbols, SF7, exact channel | -42.4 to -43.7 dB at M = 64 (6-sample spread, both tap orders), -42.2 to -43.5 dB at M = 128 (13 samples), -41.0 and -41.5 dB at M = 256 (20 samples), -40.4 and -40.7 dB at M = 256 (27 samples), -40.8 dB with a 0.02-bin residual | -35 dB or better | `evm-full` |
| Post-equalization EVM, the same cases cut to 32 symbols, and across a slip and a repeat | -41.3 to -44.0 dB, and -45.7 and -46.0 dB | -35 dB or better | `test-evm` |
| OFDM payload symbol with tracking, hand-off cycles | 986 at M = 64, 3,711 at M = 256 | 10,800 at M = 64 (eight 500 kHz channels) | `test-ofdm` |
| SRAM, logical bits | 1,235,776 | at most 1,250,000 | `synth` |
| General multipliers | 4 | 4 | `synth` |
| Standard cells after synthesis (plus 34 macros) | 183,103 | | `synth` |
| Cells with the hierarchy kept | 142,261, of which the context store 16,525 | | `synth` |
| Cells with the hierarchy kept, one earlier tree with the old and the new context store | 157,972 and 136,750 | | `synth` |
| Worst setup slack at the slow corner, 600 MHz, before placement | +148.8 ps (the tracking CORDIC of vrx_ofdm) | not negative | `synth` |
| `make lint elab test` from a clean clone, 8-core machine busy with other runs (load 15 to 30) | about 30 minutes with `formal`, not measured on an idle machine | about 10 minutes | `.ci/run` |

The detection figures carry their 95% Clopper-Pearson intervals in the test
plan. A figure marked `test-top-full`, `frac-full` or `evm-full` is run
outside CI. The occupancy figures of `test-top-full` were measured on this
release's RTL.

## Known issues

Each line is a feature not built yet, a target not measured or missed, or a
weakness found by a test, a probe or a review, with its reason.

- The EVM figures hold on the exact channel, which switches OFDM symbols at
  once. Through the sinc resampler of the other cases, which smears every
  symbol boundary as an ideal band-limited transmitter would, the model over
  whole packets misses the target at M = 64: -25.8 to -28.8 dB
  (`evm-study`, model only). The one-sample back-off that the 6-sample spread
  at M = 64 needs puts the window next to the following symbol's smeared
  boundary, and a back-off of three samples (-35.0 to -38.3 dB on a single
  path) leaves no room for that spread. At M = 256 the back-off of M/64 gives
  -38.9 to -39.9 dB, and at M = 128 the cases at the 13-sample limit give
  -36.2 to -38.1 dB, but a 10-sample spread at M = 128 gives -33.8 dB with
  b = 2 (model, design review). A back-off chosen per packet from a measured
  spread is not built.
- A delay spread above M/8 - M/64 - 0.7 samples (6, 13 and 27 at M = 64, 128
  and 256) behind the earliest path leaves intersymbol interference, because
  the window placement serves no more (specification, OFDM windows). A
  29-sample spread at M = 256 gives -13.8 dB in the model, where the former
  one-sample back-off gave -43.7 dB.
- Every EVM case is at SF7. At SF11 and SF12 the timing drifts over the header
  at 20 ppm by up to 0.54 sample before the training windows, which no slip
  sees. At SF12, M = 64 and +20 ppm even a single path on the exact channel
  gives -31.2 dB over a whole packet in the model, and a 13-sample spread at
  M = 128 and -20 ppm gives -34.3 dB. Re-timing from the last header symbol is
  not built (design review).
- The earliest-path map of D1 sets false bits on a single noise-free path
  when the peak's fraction is below about -0.4 bin or a chirp boundary lies
  inside D1 (e of 2 or more in about a quarter of a frequency sweep), the
  1/16 threshold misses an early path at -12 dB, and one window decides e at
  low SNR. A false e moves the windows earlier, which costs about -12 dB on a
  channel whose weak path comes late (design review). Ten `frac_*` packets
  get a false e of 2 or 3 and still pass, because their windows stay in the
  prefix. With the back-off of 4 at M = 256 a false e of 2 on a 26-sample
  spread gives -28.9 dB in the model.
- The slip decision uses one DRIFT reading, so at 5 dB SNR 2 to 6% of symbols
  make a wrong move (design review).
- Two near-equal paths two samples apart can put f a whole bin off, beyond
  the range of FINE (design review).
- The start bound does not cover the chain of retransform jobs, each queued
  after the previous record (design review). At 40 cycles per sample the
  small build's `small_m256` case overflows in that chain, so it now runs at
  120.
- At SF12 with eight 500 kHz channels, E1 can return so late that D1 keeps
  only 1,409 samples of slack against a start bound of 1,565 (design review,
  fractional offset solution). No fix is in this release. The overwrite
  guard aborts such a window and ends the packet with overflow status. The
  same order of E1 and D1 is why the SF12 single-channel cases now run at
  64 rather than 40 cycles per sample.
- With CAP_THR below 3.2 and CAP_K of 2 or less, a packet's own header
  windows of value 0 can reach the capture threshold against a preamble
  reference taken from search windows, which drops a good packet (design
  review).
- `deep_saturate_tracked` in the OFDM unit test fails. The tracking's angles
  are kept in 2^-16 turn, which the specification allows, but at an LLR_SHIFT
  far below the usual scaling an LLR near a decision boundary moves by up to
  about 6 in that case for that angle error, beyond the LLR tolerance of `2 + |e|/16`.
  The specification's tolerance needs a tracking term (listed in
  `dv/ofdm/known_failures.txt`).
- vrx_ofdm holds the record of the second training job until its angle is
  ready, a wait that never acts with the present latencies, so a mutant that
  removes it would survive.
- The OFDM unit case `track_skew` places its windows with its own back-off of
  2 samples and a 30-sample spread at M = 256, which the block no longer
  serves with its back-off of 4. It checks the tracking arithmetic only.
- The channel model ends an exact or resampled packet at the floor of its
  last instant, so the last receiver sample of a packet can be left zero
  (the last symbol of an SF11 packet at +20 ppm reads -23.8 dB). The EVM
  cases are not affected (design review).
- The specification gives no order or latency bound for abort records of
  different channels, so `test-sched` checks each aborted job's single record
  and the order within a channel only. Nor does it bound how long LLR bursts
  can wait behind control bursts in the output merge, so no fairness is
  proved. The proof that a marked beat leaves the merge once is bounded to
  12 cycles.
- Timing comes from synthesis before placement with an ideal clock. make pnr
  (layout at both corners) and the gate-level reset check have not been run.
- `make coverage` runs the simulations of `make test` with Verilator line
  coverage, merges them and reports rtl/ alone, with the exclusions of
  `dv/coverage/exclusions.txt`. It is not part of CI, because one run took
  113 minutes on a loaded machine. That run gave 697 of 700 line points
  (99.6%) and 1,089 of 1,096 branch points (99.4%), but without
  `test-ingest`, whose build did not take the coverage options then, so the
  target failed. `test-ingest` alone has since given 29 of 29 and 88 of 88;
  the whole target has not been run again. Verilator's line points are
  statement blocks rather than source lines. The uncovered points are
  saturation and limit branches of vrx_ofdm_estimate and vrx_sync_db, the
  channel-limit branches of vrx_sync_control, the default of vrx_peak_early's
  state machine and CAP_K of 0 in vrx_sync_solve. The test plan lists no
  cover points, and the cover properties of the bound checkers are not
  counted.
- `frac_edge_sf12` of `make test-top-full` last passed (6,803 s on a loaded
  machine) on this release's RTL from before the sync split and the back-off
  change, neither of which changes its M = 64 packets. The other cases of
  `test-top-full` passed on this release's RTL, `multi8_sf12` and
  `multi8_mixed` in 4,343 and 4,285 s.
- CI (`.ci/run`: `make lint elab test formal mutants`) took 57 minutes from
  a clean clone on the 8-core machine while other simulations and a
  synthesis ran beside it (load 15 to 30), about half an hour of it for
  `lint elab test formal`, against the aims of ten minutes for `lint elab
  test` and half an hour with the others. It has not been timed on an idle machine. The
  mutant runs are the longest part after `test`, with the eqy proof of m18 at
  15 to 20 minutes. `make coverage` is not in CI (see above).
- Mutant m09 survives and is waived as equivalent by reasoning (written in
  the table), not proved with eqy. m15, m18 and m22 are proved equivalent
  with eqy. The line of the former m17 (a reset value of the training
  exponents) is gone because that reset was dead and was removed, and m31 was
  drawn in its place. The loop of the former m25 went with the rewrite of the
  context store, and m32 was drawn in its place.
- The asap7 fakeram macros hold 2,277,376 bits for the 1,235,776 logical bits,
  mostly because the 20-bit ring words sit in 39-bit macros.
- The register port decodes addresses in the setup phase, so an APB access
  phase without a setup phase (a protocol violation) writes nothing and reads
  zero.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, file list `rtl/vrx.f`, shared definitions `rtl/vrx_defs.vh` |
| `dv/` | unit testbenches, top-level testbench `dv/tb`, bound checkers `dv/sva` (list `dv/sva/vrx_sva.f`), NumPy model `dv/model`, test cases `dv/tests/cases`, mutants `dv/mutants` |
| `doc/` | specification, interface, units, design review and test plan |
| `syn/` | elaboration script, synthesis and timing setup, macro simulation models |
| `sw/` | C register header `vrx_regs.h` |
| `scripts/` | generators of the constant tables |

The tools used are Verilator 5, slang, Verible, Yosys with the slang front end,
the OpenROAD flow scripts for asap7 with OpenSTA, Python 3 with NumPy.

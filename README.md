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
RAMs hold 1,235,776 bits, of which the asap7 build places 1,232,896 in SRAM
macros, within the budget of 1.25 Mbit.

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
  or minus B/4. Each packet decides once which pair of paths it sees (a second
  path within 6 dB of the strongest, 2 to 28 samples from it), and every later
  window measures the earlier path of the pair, whichever path is strongest in
  it, so that up and down windows over an echo, a weaker first path or two
  near-equal paths give the same path in most packets (paths closer than two
  samples, a pair that the first window misses and a third path still lead
  some astray, see Known issues). The peak unit forms a three-bin
  complex-ratio fraction with its bias correction on that path, kept within
  1/8 bin of the power centroid in windows without a pair. The sync word is
  tested by that leading bin and by the strongest bin. The solution takes a
  down window and a header padding symbol that both start on a chirp boundary.
  Header windows remove the up-chirp peak's fraction, and each symbol is
  decided from five-bin power sums over both paths of the pair. Header decode with CRC and field
  checks, and capture of a stronger preamble during the header.
- Channel estimate from the two training symbols, transformed twice: the
  phase between the first pair gives the residual frequency, which is removed
  before the second pair forms the estimate. Pilot tracking of the phase slope
  and then the common phase of every payload symbol with a shift-add CORDIC
  whose angles are kept in 2^-24 turn,
  sample slip and repeat when the filtered drift passes 5/8 sample, and OFDM windows
  placed from the earliest path seen in the down-chirp spectrum two or more
  bins below the leading bin. Max-log LLRs
  scaled by the channel gain, 8 bits each, with a register-set scaling.
- Earliest-deadline-first scheduling with preemption of search jobs, an
  overwrite guard, and output-space reservation, so a stalled sink delays only
  the packets that wait for room. Windows whose positions are known together
  (E1 with D1, each pair of training transforms) are queued together as one
  paired job, and the specification bounds every chain of jobs of a packet
  against the ring (`make chain-bound`). Builds at MAX_SF 8 and 9 serve at
  most six channels, because their 768-sample ring is too short for the
  training chain at seven or eight, and `vrx_top` stops at elaboration above
  that.
- Abort records leave in turn across channels within NUM_CHANNELS + 1 cycles.
  Control and LLR bursts take turns where they enter the output FIFO when both
  wait, so neither kind is passed there by more than one burst of the other.
  At m_axis a burst also waits behind every beat already in that FIFO (up to
  256).
- APB4 register file with per-channel configuration, status and statistics,
  interrupts, a 64-bit timestamp counter, and metadata carrying the arrival
  time, RSSI, SNR and the offset estimates in Q11.8.
- Per-channel enable that acts as that channel's own reset.
- A capture mode that sends the one-tap equalized symbols (Q3.12) instead
  of LLRs, for measuring the constellation at the port.

## Running the checks

```
make lint elab test formal coverage mutants
```

`lint` runs Verilator `-Wall` and slang on the two shipped builds
(NUM_CHANNELS 8 with MAX_SF 12, and NUM_CHANNELS 1 with MAX_SF 8). Waivers are
kept in `rtl/vrx_lint.vlt`, each with its reason. It also checks that a build
outside the range of the chain bounds (NUM_CHANNELS 7 with MAX_SF 9) stops at
elaboration. `elab` reads the whole design
into Yosys and fails on a latch, an asynchronous reset, a combinational loop or
an undriven or multiply driven net. `test` runs the unit tests and the
top-level cases side by side, at most `TEST_JOBS` simulations at once (the
number of cores by default), and ends with each target's wall time and a line
`N passed, N failed`. The top-level testbench is built once for `test-top`,
the reduced fractional-offset run `test-frac` and the EVM run `test-evm`.
When `coverage` is among the goals, `test` builds every testbench with
Verilator line and user coverage into `build/coverage`, and `coverage` merges
the files of those simulations. It fails below 90% of the line or branch
points of rtl/, and on any cover point of the test plan that no simulation
hit unless `dv/coverage/cover_waivers.txt` gives the reason. `make coverage`
alone runs the tests first. `formal` runs the SymbiYosys proofs of the
scheduler and its abort records, a FIFO, the output merge (bursts, turns and a
marked beat) and the reciprocal arbiter at small sizes, side by side, and
`make formal-bugs` shows that each proof fails on its deliberate test bugs.
`make mutants` runs the mutant table of `dv/mutants/mutants.tsv` side by side,
each test's mutants once that test passes on an unmutated copy, and
`python3 dv/mutants/run_mutants.py --check` lists rows whose line moved or
whose old text is gone. Outside CI, `make test-top-full` adds the long
top-level cases, `make frac-full` and `make evm-full` run the full statistics,
`make evm-study` compares the model's EVM on the exact channel and through the
sinc resampler, `make evm-cases` writes the SF, M and spread matrix of EVM cases
from the specification's served spreads, `make path-sweep` counts the false
paths of the model's earliest-path map on a single path, `make sync-echo-study` counts the
model's packet outcomes over two- and three-path channels, also by payload EVM, `make chain-bound` evaluates the specification's chain bounds,
and `make synth` synthesizes the default build and times it at the slow
corner. `make pnr` lays out each unit at the small build with the stock
OpenROAD flow and checks routing and timing at both corners
(see the Layout document), and `make gate-reset` and `make gate-test` check the small
build's synthesized netlist from X in Icarus and against the model. Everything is written under `build/`, and `make clean` removes it. CI
runs `.ci/run`, which checks the tools and runs
`make -k -j2 --output-sync=target lint elab test formal coverage mutants`, so
that the tests run beside the proofs and the mutants.

Several top-level cases feed samples faster than real time, with the
TICK_CYCLES register scaled by the same factor so that the scheduler sees the
same deadlines in ticks. The test plan names them.

## Measured results

| Figure | Result | Target | Make target |
|---|---|---|---|
| FFT error against NumPy, RMS over bins, 4,096 points, full-scale input | 1.40 LSB (bound 13.3) | the specification's bound | `test-fft` |
| FFT cycles, 4,096 points, dispatch to hand-over | 106,660 (bound 107,337) | the specification's bound | `test-fft` |
| FFT cycles, 64 points | 982 (bound 1,104) | the specification's bound | `test-fft` |
| FFT occupancy, eight channels at SF7 and 500 kHz | 11.6% | at most 50% | `test-top` (`multi8_sf7`) |
| FFT occupancy, eight channels at SF7 to 9 mixed | 8.9% | at most 50% | `test-top-full` (`multi8_mixed_short`) |
| FFT occupancy, eight channels at SF12 and 500 kHz | 18.1% | at most 50% | `test-top-full` (`multi8_sf12`) |
| FFT occupancy, eight channels at SF7 to 12 mixed | 5.1% | at most 50% | `test-top-full` (`multi8_mixed`) |
| Input overflow with eight channels at 500 kHz | none (no skipped window) | none | `test-top` (`multi8_sf7`) |
| Packets received end to end, SF7 to SF12, every M and modulation | LLRs match the model | match within the specification's tolerance | `test-top` |
| Noise-free bias of F, 16 points at SF7 and 8 at SF8 | below 2^-9 bin (every F equal to the sent f in Q11.8) | at most 0.02 bin | `test-frac` |
| RMS error of F against the double-precision model, SF7 and SF8 at three SNRs (6, 6 and 12 packets) | ratio 0.984 to 1.014 | within 10% | `test-frac` |
| Noise-free bias of F, 64 points at each SF 7 to 12 | below 2^-9 bin (every F equal to the sent f in Q11.8) | at most 0.02 bin | `frac-full` |
| RMS error of F against the double-precision model, three SNRs per SF, SF 7 and 8 | ratio 0.995 to 1.021 (14 to 32 packets per SNR) | within 10% | `frac-full` |
| RMS error of F against the double-precision model, three SNRs, SF 9 | ratio 0.996 to 1.000 (16 to 24 packets per SNR) | within 10% | `frac-full` |
| RMS error of F against the double-precision model, three SNRs per SF, SF 10 to 12 | ratio 0.957 to 1.046 (8 to 12 packets per SNR) | within 10% | `frac-full` |
| Packets detected at the model's 90% point, 200 trials, SF 7 to 9 | SF7 184, SF8 184, SF9 187 of 200, each equal to the model's count and inside its counts at -0.5 and +0.5 dB | within 0.5 dB of the model | `frac-full` |
| Packets detected at the model's 90% point, SF 10 to 12 (96, 64 and 64 trials) | 95, 60 and 61, each equal to the model's count and inside its counts at -0.5 and +0.5 dB | within 0.5 dB of the model | `frac-full` |
| Packets detected at the model's 90% point, 64 trials | SF7 59 at -5.5 dB, SF8 58 at -8.9 dB, both equal to the model's count and inside its counts at -0.5 and +0.5 dB | within 0.5 dB of the model | `test-frac` |
| Post-equalization EVM at +-20 ppm, multipath within the prefix, 1,024 symbols, SF7, exact channel | -42.4 to -43.7 dB at M = 64 (6-sample spread, both tap orders), -42.2 to -43.5 dB at M = 128 (13 samples), -41.0 and -41.5 dB at M = 256 (20 samples), -40.3 and -40.7 dB at M = 256 (27 samples), -40.8 dB with a 0.02-bin residual | -35 dB or better | `evm-full` |
| Post-equalization EVM, the same cases cut to 32 symbols, and across a slip and a repeat | -41.2 to -44.0 dB, and -45.7 and -46.1 dB over 124 symbols | -35 dB or better | `test-evm` |
| Clean packets received over an echo of 0.5 to 0.8 behind the first path, within the served spread (6, 13 and 27 samples at M = 64, 128 and 256), model, hardware and double flavours alike | SF7 2,497, 2,497 and 2,500 of 2,500 at M = 64, 128 and 256, SF8 2,496, 2,498 and 2,499 of 2,500, SF12 799, 798 and 800 of 800 (the others lost or with F more than 0.3 bin off) | every packet | `sync-echo-study` |
| Clean packets received with the weaker path of 0.5 to 0.8 first, within the served spread, model | SF7 2,488, 2,492 and 2,497 of 2,500 at M = 64, 128 and 256, SF8 2,486, 2,494 and 2,496 of 2,500, SF12 795, 798 and 799 of 800 | every packet | `sync-echo-study` |
| Clean packets over an echo of 0.5 to 0.8 behind the first path, taps of unit power 0.5 samples to the served spread apart, f within 0.23 N, 0 or +-20 ppm, scored by payload EVM, model | lost, f more than 4N/(9M) bins off, or above the EVM floor: SF7 1, 0 and 11 of 5,000 at M = 64, 128 and 256, SF8 2, 1 and 11 of 5,000, SF12 4, 7 and 10 of 1,000 | none | `sync-echo-study` (`--multipath 5000 5000 1000`) |
| The same with the weaker path of 0.5 to 0.8 first, model | SF7 89, 4 and 12 of 5,000, SF8 95, 0 and 15 of 5,000, SF12 38, 6 and 10 of 1,000 | none | `sync-echo-study` (`--multipath 5000 5000 1000`) |
| The same over three paths of 0.5 to 1.0, model | SF7 464, 667 and 723 of 5,000, SF8 321, 574 and 639 of 5,000, SF12 123, 125 and 167 of 1,000 | none | `sync-echo-study` (`--multipath 5000 5000 1000`) |
| Clean packets received over a single echo of 0.3 to 0.5 at 0.5 to 3 samples, model | SF7 2,000 of 2,000, SF9 1,000 of 1,000, SF12 400 of 400 | every packet | `sync-echo-study` |
| Clean packets received over two near-equal paths two samples apart, f within +-20 bins, model | SF7 1,996 of 2,000 at a quarter turn and 1,996 of 2,000 at any phase, SF12 1,999 of 2,000 | every packet | `sync-echo-study` |
| Packets received over two paths at the port, LLRs as the model's | the five directed two-path packets (`pair_split_sync_word_sf7`, `pair_echo_near_s1_sf7`, `pair_close_echo_header_sf7`, `pair_weak_first_header_sf7`, `pair_weak_first_offset_sf7`), `echo_sync_word_sf7`, `echo_header_sf7`, `echo_close_header_sf7`, `echo_near_s1_sf7`, 24 random packets with the echo behind and 12 with the weaker path first at SF7 and SF8 (`echo_set_sf7`, `echo_set_sf8`, `weak_first_set_sf7`, `weak_first_set_sf8`), and at SF12 `echo_one_sf12`, `weak_first_one_sf12` and the three packets of `echo_set_sf12` | every packet | `test-top` (`echo_set_sf12` in `test-top-full`) |
| Clean packets over two and three paths at the port, capture mode, EVM | the eight `paths_*` packets: none at -35 dB, each with the model's outcome (F 0.23 to 1.33 bins off, windows a sample or more late for the earliest path, or the header lost). `multipath_*_set_sf7` and `_sf8`: 48 of 48 packets received with the model's F and header, 47 at -38.5 to -48.9 dB and one at -30.2 dB (model -30.7 dB, ring floor of that channel -33.3 dB) | every packet at -35 dB or better | `test-evm` |
| The same at SF12, three channels of two packets per set | 18 of 18 packets received with the model's F and header; weaker path first one at -13.6 dB (model -13.6 dB), the others at -36.3 dB or better | every packet at -35 dB or better | `evm-full` |
| Packets received over two near-equal paths two samples apart at the port, SF7, four channels | 32 of 32, LLRs as the model's | every packet | `test-top` (`near_paths_sf7_set`) |
| Wrong window moves at 5 dB SNR in the model, 12 packets of 1,024 symbols, M = 64 to 256, +-20 ppm | 0.098% of symbols (the former single-reading rule 7.07%) | none set | `slip-study` |
| OFDM payload symbol with tracking, hand-off cycles | 1,393 at M = 64, 5,274 at M = 256 | 10,800 at M = 64 (eight 500 kHz channels) | `test-ofdm` |
| Least slack of any chain of a packet against the ring when its window is offered, eight channels at MAX_SF 12 | 1,856 samples (header), against a demand bound of 100 | not below the demand bound | `chain-bound` |
| SRAM of the asap7 macros in the netlist, beside the logical bits of the RAM wrappers | 1,232,896 bits in 151 macros (42,369 um^2 by the platform's LEF sizes, logical 1,235,776 bits, 2,880 of them in flip-flops) | at most 1,250,000 bits | `synth` |
| General multipliers | 4 | 4 | `synth` |
| Standard cells after synthesis (plus 151 macros) | 252,780 | | `synth` |
| Cells after synthesis, small build (NUM_CHANNELS 1, MAX_SF 8) | 149,622 (plus 9 macros) | | `gate-synth` |
| Cells with the hierarchy kept | 206,657, of which the context store 17,086 and the ring 18,147 | | `synth` |
| Worst setup slack at the slow corner, 600 MHz, before placement | +192.9 ps (into the CORDIC of vrx_ofdm from its input shift register) | not negative | `synth` |
| Gate-level reset from X in Icarus, small build netlist | every control output known after reset, ID register read back | every control output known | `gate-reset` |
| Packet received end to end on the small build's netlist, LLRs against the model | `small_m256` passed, with the 52 cell types of the netlist first checked against the platform's models | LLRs match the model | `gate-test` |
| Layout of each unit at the small build: routed nets, router DRC, setup and hold slack at WC and BC | vrx_sync (34,739 cells, WC setup slack +46.4 ps), vrx_ofdm (33,706, +3.1 ps), vrx_peak (33,436, +68.1 ps), vrx_regs (26,310, +211.3 ps, BC hold +13.6 ps), vrx_sched (5,163, +127.4 ps), vrx_fft (13,573, +267.4 ps) and vrx_ingest (7,924, +130.6 ps, BC hold +9.6 ps): every net routed, 0 DRC, no negative setup or hold slack at WC or BC (Layout, Results) | every net routed, 0 DRC, no negative slack | `pnr` (`pnr-<unit>`) |
| `make lint elab test formal coverage mutants` from a clean clone, 8-core machine | on this tree before the last repair of `test-model`: lint, elab, formal (9 of 9), test 13 of 14 targets (`test-top` 73 passed with 6 listed known failures), coverage passed (86 of 87 cover points, 1 waived), mutants 32 of 32, in 63 minutes beside layouts and other runs. `test-model` failed on a table that an edit had removed, which was put back; the two checks it affected then passed alone, and the whole run was not repeated | about half an hour | `.ci/run` |

The detection figures carry their 95% Clopper-Pearson intervals in the test
plan. A figure marked `test-top-full`, `frac-full` or `evm-full` is run
outside CI. The `test-top-full`, `evm-full` and `frac-full` figures above come
from the RTL before the path pair (commit bd82b4f), and of the `frac-full`
figures only SF7 and SF8 and the SF9 bias from that RTL, the rest from the
release before it (see Known issues). None of them has been run on this RTL.
The `test-top`, `test-frac` and `test-evm` figures come from `.ci/run` on this
release, and those of the `paths_*` and `multipath_*` cases from their own runs
of `dv/evm/run_evm.py --case` on this RTL. The synthesis and
gate-level figures come from `make synth`, `make gate-reset` and
`make gate-test` on this release, and the layout figures are described with
the Layout row.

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
- At SF11 and SF12 the timing drifts over the header
  at 20 ppm by up to 0.54 sample before the training windows, which no slip
  sees. The design review's model gave -31.2 dB over a whole packet for a
  single path at SF12, M = 64 and +20 ppm, and -34.3 dB for a 13-sample
  spread at M = 128 and -20 ppm. On the RTL before the path pair the six whole
  SF12 packets that `evm-full` ran met the target (`evm_sf12_m64_single_p20` and
  `_m20` at -46.6 and -46.4 dB, `evm_sf12_m128_early_m20` and `_p20` at
  -43.5 dB, `evm_sf12_m256_early_p20` and `_m20` at -41.8 and -41.1 dB),
  and the other SF12 cases have not been run whole. Re-timing from the last
  header symbol is not built (design review).
- Clean packets over two or three paths within the served spread are not all
  received with an f and OFDM windows that let the payload meet the -35 dB
  EVM target of the requirements. In the model (`make sync-echo-study` with
  `--multipath 5000 5000 1000`, seed 2700, one payload symbol per packet,
  scored against -35 dB or 3 dB above an ideal one-tap equalizer on the
  10-bit ring where that is higher), 0 to 11 of 5,000 packets per SF and M
  at SF 7 and 8 and 4 to 10 of 1,000 at SF 12 are lost, off in f by more than
  4N/(9M) bins or above the floor with an echo of 0.5 to 0.8 behind the
  first path. With the weaker path first that is 89 and 95 of 5,000 at M = 64
  at SF 7 and 8 and 38 of 1,000 at SF 12, nearly all with every OFDM window
  a sample or more late for an earlier path one to two samples ahead, and 0
  to 15 at M = 128 and 256. With three paths of 0.5 to 1.0 it is 321 to 723 of
  5,000 (6 to 15 %) at SF 7 and 8 and 123 to 167 of 1,000 at SF 12. The
  design review gives the causes (faults of the path pair over close and
  third paths): the centroid limit that holds an unpaired merged peak near
  the mean delay, the bins next to the peak that EARLY leaves out, a pair at
  distance 2 decided from the shape of one merged peak, PAIR decided from
  the first aligned window alone, and a third path that moves the leading
  offset from window to window. The eight `paths_*` EVM cases and the
  `multipath_*_set_*` cases show them at the port and are listed as known
  failures (`test-evm`, `evm-full`), and `test-model` lists the eight
  `paths_*` packets. No rule of the specification has changed for them.
- The three-path `multipath_three_set_*` cases measure EVM at the port
  without the value compare against the model, because at a deep null of the
  channel (|H| 0.02 to 0.09 of its mean) the FFT's rounding through 1/H moved
  single equalized values up to 103 LSB from the model's, past the
  interface's tolerance, while every other value, F and the header matched.
  Their EVM at the port lies within 0.8 dB of the model's.
- Four of the `paths_*` EVM cases measure EVM at the port without the value
  compare against the model. Their packets are received with f 0.23 to 1.04
  bins off and their payloads are lost on both sides (+3.3 to +4.1 dB). The
  pilot sums of such symbols nearly cancel, so the rounding of the FFT and of
  H, which the specification leaves to the algorithm, turns the port's
  values up to 4.2 degrees from the model's, although the tracking of the
  RTL computes the specified angles of its own pilot products (S bit-exact,
  every data rotation within 0.40 of its bound, read by a scratch print of
  the RTL's tracking values, not a committed test).
- One window decides e, so at low SNR a noise bin above 1/8 of the peak
  gives a false e, up to the limit of M/8 - M/64 - 1. A path between two
  samples is mapped to the nearer bin, so e can be half a sample short of the
  earliest path, which the window placement's budget does not count (design
  review).
- A few clean packets over two paths are still lost or received with F more
  than 0.3 bin off in the model (`make sync-echo-study`, seed 2700): with an
  echo of 0.5 to 0.8 behind the first path 3 to 5 of 2,500 at SF 7 and SF 8 and
  1 to 2 of 800 at SF 12 at each M, with the weaker path first 3 to 14 of 2,500
  at SF 7 and SF 8 and 1 to 5 of 800 at SF 12, and over two near-equal paths two
  samples apart 1 to 4 of 2,000. Most of them were received by the rules before
  the path pair. Five of them are top-level cases listed as known failures
  (`pair_echo_offset_sf7`, `pair_weak_first_close_offset_sf7`,
  `pair_weak_first_close_bits_sf7`, `pair_weak_first_header_loss_sf7`,
  `pair_near_paths_bits_sf7`). Two paths less than a sample apart can show two
  lobes two bins apart in the aligned windows, which decide a pair at distance
  2, and f then comes out up to a bin off (5 of 400 with the weaker path first
  in the design review's study).
- The centroid limit raises the RMS error of f at the 90 % detection point of
  SF 7 (-5.5 dB) from 0.064 to 0.082 bin, where noise makes the limit move the
  estimate towards the noisier centroid (`make lead-study`, model, 3,673
  detected packets of 4,000). The packets lost after detection fall from 78 to
  57, and none has a wide f error, against 8 before.
- A detection so late that its first aligned window holds the first
  sync-word chirp is taken as preamble when s1 lies within 31 bins above 0
  and its BIN lies within three bins of 0, which an echo whose delay is near
  s1 can cause, and the packet is then lost (specification, Sync word).
- With a leading offset l above 5, the earliest-path map reaches only
  ``32 - l`` bins below the leading bin, so a third path earlier still and
  further than that is not mapped (specification, Earliest path).
- Near B/4, two near-equal paths can move D1 or the leading offsets of U' and
  D1 apart, so that s misses the edge test and f comes out about N/2 off (6
  of 3,200 packets per tap order with f in [30, 32] bins at SF 7 in the
  design review's model, before the path pair, not counted again since). A wider
  edge test with E1 and E2 compared over three bins is not built (design
  review).
- A detection so late that its first aligned window holds the first sync-word
  chirp decides the pair in that window and moves U' by its ``Q - BIN``. When
  the wrap of that chirp splits the path that U followed, the move goes the
  wrong way and the header is lost (taps -0.623 + 0.262j and 1.0 at 3.61
  samples, search from inside the preamble, `test-model`, listed as a known
  issue). The design review's study still lost 3 of 60 late packets in each
  tap order.

- At 5 dB SNR the noise on the training symbols biases the reference of the
  drift readings by up to 0.26 sample, and the filtered slip decision follows
  the readings, so a window may sit 0.90 sample from its training position,
  beyond the 0.7 sample that the window placement budgets (`make slip-study`).
- `near_paths_sf7_mirror` fails its intent on one equalized symbol of
  channel 1, which lies off its sent point in the model. The case samples two
  near-equal paths through the sinc resampler at a timing fraction of 0.25,
  where the equalized values stray up to 0.63 from their points against at
  most 0.09 over the exact channel, so the resampler's smear of the symbol
  boundaries is the likely cause (`test-top`). Its line in
  `dv/tests/known_failures.txt` names that miss.
- The SF, M and spread matrix of EVM cases has not been run whole
  (`evm-full`). On the RTL before the path pair every SF7 and SF10 case and 6
  of the 18 SF12 cases ran whole and met the target. On this RTL no case has
  run whole. `test-evm` runs the SF7 and SF10 cases
  and one SF12 case per M on 32-symbol packets. `make path-sweep` (0 of 390
  single-path packets with a bit set) is a model study outside CI.
- A path map from Hann-windowed bins, re-timing at the last header symbol
  and windows placed from the measured earliest and latest paths were
  drafted and run in the model, where they met -35 dB at SF7, SF10 and SF12
  on the exact channel. They are not in this release, because their review
  found three faults of high severity (design review, drafted path map and
  window placement): the same-path rule decided per window, a served spread
  that holds only for paths on whole samples, and a placement that gives
  away the room kept for weak late paths.
- `small_m256` of the small build still runs at 120 cycles per sample. Its
  overflow at 40 came from the chain of retransform jobs, which the paired
  jobs and the chain bounds now cover at the nominal input rate, but the case
  has not been tried at 40 again.
- The SF12 single-channel cases run at 64 rather than 40 cycles per sample.
  At 40, an SF12 channel's E1 transform ends past D1's overwrite point
  whatever the order of E1 and D1 (test plan), so the paired jobs do not
  change this.
- `chain_sf12` and `frac_edge_sf12` (`make test-top-full`) have not reached
  a verdict on any RTL. On this release they were stopped after 108 and 90
  minutes of CPU, at 71.2 million of 131.9 million and 60.2 million of 150
  million cycles, with nothing failed by then. At about 11,000 cycles per
  CPU second they need about three hours of CPU each.
- No case tells the paired order from the old one, in which the second
  window is queued after the first record, and the deliberate test bug of
  that order has not been built. The old order also meets the ring
  (`chain_bound.py --serial`): E1 with D1 keeps 940 samples at offer with
  eight channels at MAX_SF 12 (2,048 paired), and E1 with D1 and the two
  training pairs keep 118, 93 and 84 samples with six channels at MAX_SF 9
  (256, 128 and 84 paired), all above R. By these bounds no abort and no
  chain assertion can fail on such a copy at the nominal rate, in
  `chain_sf12` or in any other case. By reading the testbench, `test-sync`
  would fail on it, because it checks that E1 and each training pair are
  written in one transfer, but that has not been run.
- The top checker's bound on a held pair abort (`a_held_abort_bound`) and
  the latency of a held abort's record counted from the first window's
  record (`a_record_latency`) compile and run in every top-level case, but
  no top-level case is known to hold an abort. The unit cases
  `pair_late_*_record_*` of `test-sync` hold one and check the vrx_sync
  checker's own assertions.
- The chain assertions of the `vrx_top` checker act only at the nominal tick
  and input rate with a sink that never held the output, and no case of
  `make test` runs so.
- The OFDM unit case `track_skew` places its windows with its own back-off of
  2 samples and a 30-sample spread at M = 256, which the block no longer
  serves with its back-off of 4. It checks the tracking arithmetic only.
- Timing of the whole block comes from synthesis before placement with an
  ideal clock. `make pnr` lays each unit out at the small build (NUM_CHANNELS
  1, MAX_SF 8), because even the small top has 149,631 cells. It has not been
  run as one command on this tree. Its layouts were run unit by unit with
  `make pnr-<unit> PNR_CORES=4` (Layout, Results), and all seven pass (every
  net routed, 0 DRC, no negative setup or hold slack at WC or BC).
  `vrx_sync` and `vrx_peak` ran on the tree before the change of the RAM
  wrappers, with synthesized netlists identical to this tree's. A second
  layout of `vrx_peak` on this tree was ended by the kernel for want of
  memory in its detailed route beside a CI run, and one of `vrx_sync` was
  stopped to give that run the machine. So the layouts, and not
  `make pnr` as one command, are shown to pass.
  Every path from a unit's input port needs hold buffers, because the SDC
  starts it 50 ps after the ideal clock edge while the register at its end
  sits more than 200 ps down the propagated clock tree in `vrx_regs`. The hold repair may
  therefore insert buffers up to half the instance count, and `vrx_regs`
  takes 5,099 of them. One-by-one on all cores, `make pnr` is expected to take
  several hours, and it has not been timed.
- `make coverage` reuses the simulations of `make test`, whose coverage
  instrumentation roughly doubles their CPU time (1.9 times on `smoke`).
  `cover_overrun_header` has no test and is waived with the stimulus it needs.
  Verilator's line points are statement blocks rather than source lines, and
  the cover properties of the other bound checkers are not counted.
- `make frac-full` has not been run on this RTL, whose peak unit limits the
  fraction of unpaired windows by the power centroid. Its SF7, SF8 and SF9
  bias figures come from the RTL before the path pair, and its SF9 RMS and
  detection and its SF 10 to 12 figures from the release before that, before
  the paired jobs, the output-merge turns and the 2^-24-turn tracking.
- `.ci/run` misses its aim of half an hour. On this release it used 622
  CPU minutes and 85 minutes of wall time on the 8-core machine, and its
  longest parts are the top-level, fractional and EVM cases with coverage (55
  to 57 minutes of wall time each, side by side) and the mutants (81 minutes
  on four jobs beside the tests). On two cores it
  would take several hours, past the two-hour limit of a CI run. It has not
  been timed on an idle machine or on two cores.
- A mutant whose copy fails to compile inside its test's own build (after
  the runner's lint of the copy has passed, for example when the compiler
  runs out of memory) counts as killed, because the runner sees only the
  test's exit status.
- Mutant m09 survives and is waived as equivalent by reasoning (written in
  the table). eqy cannot decide it, because the two registers it changes
  differ outside ST_FIX and so cannot be match points, and the partitions that
  read them then take the state register as a free input. m15, m18 and m22
  are proved equivalent with eqy. The table has no m17 or m25, because the
  lines they mutated are gone from the RTL. The old text of m06, m09 and m21
  occurs twice in its file, so their line numbers must be kept exact.
- The SRAM budget is met with 17,104 bits to spare. The ring, the FFT RAM and
  the OFDM context RAM of the default build pack several words into each row
  of `fakeregfile_128x64` macros, and this packed tiling is picked at no size
  that `make pnr` lays out. It is timed only by `make synth`, before placement
  and with no wire load, and simulated on the macro models by the RAM wrapper
  test of `make test-ingest`. Selecting 20 bits out of 24 banks of 320 takes
  18,147 cells in the ring.
- The register port decodes addresses in the setup phase, so an APB access
  phase without a setup phase (a protocol violation) writes nothing and reads
  zero.
- The specification's tracking term of the LLR tolerance covers an
  LLR_SHIFT up to 6 below the scaling that brings typical LLRs near 60.
  Further down, the rounding of H and of the pilot products alone can break
  the tolerance near a decision boundary (an emulation outside the repository
  missed on 3 of 40 seeds without tracking, a script that is not in the tree).
  `deep_saturate` and
  `deep_saturate_tracked` pass on their own seeds.
- With alpha kept in 2^-27 turn, no payload symbol of the OFDM unit test
  meets an exact tie of DRIFT's rounding, so the tie rule is not exercised.
  `track_drift_m64` runs at 80 rather than 48 cycles per sample, because its
  two channels' tracked symbols no longer fit a symbol at 48.
- The reset value of CAP_THR (4.0) lies below the floor of 6.0 and acts as
  6.0. The register reads back what was written.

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

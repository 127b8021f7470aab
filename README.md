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
  sync-word check, integer frequency and timing solution over plus or minus
  B/4 (peaks wrapping across bin 0 and the B/4 edges included), header decode
  with CRC and field checks, and capture of a stronger preamble during the
  header.
- Channel estimate from the two training symbols and max-log LLRs scaled by
  the channel gain, 8 bits each, with a register-set scaling.
- Earliest-deadline-first scheduling with preemption of search jobs, an
  overwrite guard, and output-space reservation, so a stalled sink delays only
  the packets that wait for room.
- APB4 register file with per-channel configuration, status and statistics,
  interrupts, a 64-bit timestamp counter, and metadata carrying the arrival
  time, RSSI, SNR and the offset estimates.
- Per-channel enable that acts as that channel's own reset.

- A capture mode that sends the one-tap equalized symbols (Q3.12) instead
  of LLRs, for measuring the constellation at the port.

The fractional offset estimator, fine frequency estimation, pilot tracking and
sample slip are not built yet, so the receiver handles integer frequency and
timing offsets and no sample clock offset (see Known issues).

## Running the checks

```
make lint elab test mutants
```

`lint` runs Verilator `-Wall` and slang on the two shipped builds
(NUM_CHANNELS 8 with MAX_SF 12, and NUM_CHANNELS 1 with MAX_SF 8). Waivers are
kept in `rtl/vrx_lint.vlt`, each with its reason. `elab` reads the whole design
into Yosys and fails on a latch, an asynchronous reset, a combinational loop or
an undriven or multiply driven net. `test` runs every unit test and the
top-level cases and ends with a line `N passed, N failed`. `make mutants` runs
the mutant table of `dv/mutants/mutants.tsv`, `make test-top-full` adds the
long top-level cases, and `make synth` synthesizes the default build and times
it at the slow corner. Everything is written under `build/`, and `make clean`
removes it. CI runs `.ci/run`, which checks the tools and runs this command.

## Measured results

| Figure | Result | Target | Make target |
|---|---|---|---|
| FFT error against NumPy, RMS over bins, 4,096 points, full-scale input | 1.40 LSB (bound 13.3) | the specification's bound | `test-fft` |
| FFT cycles, 4,096 points, dispatch to hand-over | 106,660 (bound 107,337) | the specification's bound | `test-fft` |
| FFT cycles, 64 points | 982 (bound 1,104) | the specification's bound | `test-fft` |
| FFT occupancy, eight channels at SF7 and 500 kHz | 10.2% | at most 50% | `test-top` (`multi8_sf7`) |
| FFT occupancy, eight channels at SF7 to 9 mixed | 7.9% | at most 50% | `test-top` (`multi8_mixed_short`) |
| FFT occupancy, eight channels at SF12 and 500 kHz | 17.3% | at most 50% | `test-top-full` (`multi8_sf12`) |
| FFT occupancy, eight channels at SF7 to 12 mixed | 4.8% | at most 50% | `test-top-full` (`multi8_mixed`) |
| Input overflow with eight channels at 500 kHz | none (no skipped window) | none | `test-top` (`multi8_*`) |
| Packets received end to end, SF7 to SF12, every M and modulation | LLRs match the model | match within the specification's tolerance | `test-top` |
| SRAM, logical bits | 1,235,776 | at most 1,250,000 | `synth` |
| General multipliers | 4 | 4 | `synth` |
| Standard cells after synthesis (plus 34 macros) | 160,726 | | `synth` |
| Worst setup slack at the slow corner, 600 MHz, before placement | +314 ps | not negative | `synth` |

## Known issues

Each line is a feature not built yet, a target not measured or missed, or a
weakness found by a test, a probe or a review, with its reason.

- The three-bin fractional frequency and timing estimator is not built, so F
  and T are integers, and the fractional bias, RMS error and detection
  probability targets have not been measured. The rules it must follow for the
  phase step at a chirp's wrap and for the sign near plus or minus B/4 are in
  the specification (Offset solution).
- Fine frequency estimation from the training pair, the repeated training
  transforms, pilot tracking, sample slip and sample clock offset are not
  built, and the EVM target has not been measured. A packet with a sample
  clock offset or a fractional frequency offset is not received correctly.
- OFDM windows follow the strongest path with a back-off of 2 samples, so a
  channel with a weaker earlier path, or a delay spread above M/8 - 2 samples,
  leaves intersymbol interference (review of the changed plan). The
  earliest-path placement in the specification is not built.
- vrx_recip serves vrx_ofdm only. The two-way arbiter that shares it with
  vrx_peak belongs to the fractional estimator.
- Timing comes from synthesis before placement with an ideal clock. make pnr
  (layout at both corners) and the gate-level reset check have not been run.
- The coverage and formal targets are not set up yet.
- CI takes about half an hour, over the ten-minute aim, mostly for the
  real-time eight-channel cases and the mutant runs.
- An overwrite abort on one channel while others receive has no top-level
  case. It is covered by the scheduler unit test and, on one channel, by
  ``tb_irq``.
- Mutants m09 and m15 survive and are waived as equivalent by reasoning
  (written in the table), not proved with eqy. m18 and m22 are proved equivalent
  with eqy. The line of the former m17 (a reset value of the training exponents)
  is gone because that reset was dead and was removed, and m31 was drawn in
  its place.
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

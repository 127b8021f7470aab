# Valetudinary-RX

Valetudinary-RX is an eight-channel chirp-preamble OFDM receiver for ASAP7 at
600 MHz. Samples of up to eight channels arrive interleaved on one AXI4-Stream
input, and packet metadata, LLR bursts and end status leave on one AXI4-Stream
output. Software sees the block through an APB4 register port and one
interrupt. The specification, the interface document and the unit document
are in `doc/`, and the C register header is `sw/vrx_regs.h`.

## Running the checks

```
make lint elab test
```

`lint` runs Verilator `-Wall` and slang on the two shipped builds
(NUM_CHANNELS 8 with MAX_SF 12, and NUM_CHANNELS 1 with MAX_SF 8). Waivers are
kept in `rtl/vrx_lint.vlt`, each with its reason. `elab` reads the whole design
into Yosys and fails on a latch, an asynchronous reset, a combinational loop or
an undriven or multiply driven net. `test` runs every unit and top-level test
target and ends with a line `N passed, N failed`. Everything is written under
`build/`, and `make clean` removes it. CI runs `.ci/run`, which checks the
tools and then runs the same command.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, file list `rtl/vrx.f` |
| `dv/` | testbenches, bound checkers (`dv/sva/vrx_sva.f`), reference model, test cases |
| `doc/` | specification, interface and unit documents |
| `syn/` | elaboration script and synthesis setup |
| `sw/` | register header |

# Equivalence of mutant m15, run in the mutant's copy of the tree: gold is the shipped RTL
# The gate's setup counter runs 0, 3, 2 where the gold's runs 0, 1, 2, so neither counter
# is a match point and the partitions that decode them hold both. k-induction cannot close
# the partition of state_next, so eqy falls back to PDR, which finds the invariant between
# the two counters. We use sby rather than sat because the sat strategy of this Yosys did
# not find the three-cycle difference of a counter stepping by two (every base case
# passed), while sby reports that mutant as not equivalent.
[gold]
read_verilog -I../../../rtl ../../../rtl/vrx_ram_sp.v ../../../rtl/vrx_fft_gen.v ../../../rtl/vrx_fft_path.v ../../../rtl/vrx_fft.v
blackbox vrx_ram_sp vrx_fft_gen vrx_fft_path
prep -top vrx_fft

[gate]
read_verilog -Irtl rtl/vrx_ram_sp.v rtl/vrx_fft_gen.v rtl/vrx_fft_path.v rtl/vrx_fft.v
blackbox vrx_ram_sp vrx_fft_gen vrx_fft_path
prep -top vrx_fft

[match vrx_fft]
gold-nomatch setup_count_reg
gate-nomatch setup_count_reg

[strategy sby]
use sby
depth 5

[strategy pdr]
use sby
engine abc pdr

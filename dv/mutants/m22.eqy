# Equivalence of mutant m22, run in the mutant's copy of the tree: gold is the shipped RTL
# sby, not sat: with this Yosys the sat strategy ends unknown, never not equivalent,
# on a mutant that does differ, so only sby can show a difference
[gold]
read_verilog -I../../../rtl ../../../rtl/vrx_sched_edf.v
prep -top vrx_sched_edf

[gate]
read_verilog -Irtl rtl/vrx_sched_edf.v
prep -top vrx_sched_edf

[strategy sby]
use sby
depth 5

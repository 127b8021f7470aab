# Equivalence of mutant m22, run in the mutant's copy of the tree: gold is the shipped RTL
[gold]
read_verilog -I../../../rtl ../../../rtl/vrx_sched_edf.v
prep -top vrx_sched_edf

[gate]
read_verilog -Irtl rtl/vrx_sched_edf.v
prep -top vrx_sched_edf

[strategy sat]
use sat
depth 5

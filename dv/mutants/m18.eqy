# Equivalence of mutant m18, run in the mutant's copy of the tree: gold is the shipped RTL
# sby, not sat: with this Yosys the sat strategy ends unknown, never not equivalent,
# on a mutant that does differ, so only sby can show a difference
[gold]
read_verilog -I../../../rtl ../../../rtl/vrx_mult.v ../../../rtl/vrx_ram_sp.v ../../../rtl/vrx_recip.v ../../../rtl/vrx_cordic.v ../../../rtl/vrx_ofdm_recip.v ../../../rtl/vrx_ofdm_track.v ../../../rtl/vrx_ofdm_estimate.v ../../../rtl/vrx_ofdm_products.v ../../../rtl/vrx_ofdm_llr.v ../../../rtl/vrx_ofdm.v
blackbox vrx_ram_sp vrx_mult vrx_cordic
prep -top vrx_ofdm

[gate]
read_verilog -Irtl rtl/vrx_mult.v rtl/vrx_ram_sp.v rtl/vrx_recip.v rtl/vrx_cordic.v rtl/vrx_ofdm_recip.v rtl/vrx_ofdm_track.v rtl/vrx_ofdm_estimate.v rtl/vrx_ofdm_products.v rtl/vrx_ofdm_llr.v rtl/vrx_ofdm.v
blackbox vrx_ram_sp vrx_mult vrx_cordic
prep -top vrx_ofdm

[strategy sby]
use sby
depth 5

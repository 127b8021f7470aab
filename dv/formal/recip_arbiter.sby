# Reciprocal arbiter with a two-bit tag: one owner, results to their owner, and at
# most one start of the other side while a side waits
[options]
mode prove

[engines]
abc pdr

[script]
read_slang vrx_recip.v vrx_ofdm_recip.v vrx_ofdm_recip_props.sv --top vrx_ofdm_recip_props
prep -top vrx_ofdm_recip_props

[files]
../../rtl/vrx_recip.v
../../rtl/vrx_ofdm_recip.v
vrx_ofdm_recip_props.sv

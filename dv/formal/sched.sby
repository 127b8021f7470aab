# Scheduler at two channels and MAX_SF 9 against a free-running FFT model. The
# accounting, preemption, ownership and progress properties are proved by abc pdr.
# The order check is bounded: since the slot holds a pair, k-induction does not
# close at depth 16 or 28, while every trace from reset up to 28 cycles holds.
[tasks]
accounting
order

[options]
accounting: mode prove
order: mode bmc
order: depth 28

[engines]
accounting: abc pdr
order: smtbmc bitwuzla

[script]
accounting: read_slang -I. vrx_sched.v vrx_sched_pair.v vrx_sched_slot.v vrx_sched_edf.v vrx_sched_props.sv --top vrx_sched_props
order: read_slang -I. -D VRX_SCHED_ORDER vrx_sched.v vrx_sched_pair.v vrx_sched_slot.v vrx_sched_edf.v vrx_sched_props.sv --top vrx_sched_props
prep -top vrx_sched_props

[files]
../../rtl/vrx_defs.vh
../../rtl/vrx_sched.v
../../rtl/vrx_sched_pair.v
../../rtl/vrx_sched_slot.v
../../rtl/vrx_sched_edf.v
vrx_sched_props.sv

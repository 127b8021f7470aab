# Scheduler at two channels and MAX_SF 9 against a free-running FFT model. The
# accounting, preemption, ownership and progress properties are proved by abc pdr,
# and the order check by k-induction with its own strengthening invariants. The
# induction closes at depth 8, and the depth is 16 so that the inverted comparison
# of the test bugs fails on a trace from reset (at step 11) and not only in the
# induction step.
[tasks]
accounting
order

[options]
accounting: mode prove
order: mode prove
order: depth 16

[engines]
accounting: abc pdr
order: smtbmc yices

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
vrx_sched_harness.svh

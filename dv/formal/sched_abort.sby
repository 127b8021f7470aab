# Abort records of the scheduler at eight channels and MAX_SF 9 against a free-running
# FFT model: each record is the first channel due after the previous record, a record
# is shown in every cycle after a free one while an abort is due, and a due abort waits
# for fewer than eight free cycles. Proved by abc pdr.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. vrx_sched.v vrx_sched_pair.v vrx_sched_slot.v vrx_sched_edf.v vrx_sched_abort_props.sv --top vrx_sched_abort_props
prep -top vrx_sched_abort_props

[files]
../../rtl/vrx_defs.vh
../../rtl/vrx_sched.v
../../rtl/vrx_sched_pair.v
../../rtl/vrx_sched_slot.v
../../rtl/vrx_sched_edf.v
vrx_sched_abort_props.sv
vrx_sched_harness.svh

# Earliest-deadline tree: winner, tie rule and tag, full proof by k-induction
[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang vrx_sched_edf.v vrx_sched_edf_props.sv --top vrx_sched_edf_props
prep -top vrx_sched_edf_props

[files]
../../rtl/vrx_sched_edf.v
vrx_sched_edf_props.sv

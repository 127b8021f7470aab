# Output merge with two-word FIFOs, every task proved by abc pdr: the count of beats
# held, the routing of each beat into the LLR FIFO and whole bursts at the output,
# the turns of control and LLR bursts, and a marked beat that leaves exactly once
# with its own fields. k-induction does not close the marked task.
[tasks]
bursts
turns
marked

[options]
bursts: mode prove
turns: mode prove
marked: mode prove

[engines]
bursts: abc pdr
turns: abc pdr
marked: abc pdr

[script]
bursts: read_slang -I. vrx_ram_1r1w.v vrx_fifo.v vrx_out_merge.v vrx_out_merge_props.sv --top vrx_out_merge_props
turns: read_slang -I. -D VRX_MERGE_TURNS vrx_ram_1r1w.v vrx_fifo.v vrx_out_merge.v vrx_out_merge_props.sv --top vrx_out_merge_props
marked: read_slang -I. -D VRX_MERGE_MARKED vrx_ram_1r1w.v vrx_fifo.v vrx_out_merge.v vrx_out_merge_props.sv --top vrx_out_merge_props
prep -top vrx_out_merge_props

[files]
../../rtl/vrx_defs.vh
../../rtl/vrx_ram_1r1w.v
../../rtl/vrx_fifo.v
../../rtl/vrx_out_merge.v
vrx_out_merge_props.sv

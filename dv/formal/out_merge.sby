# Output merge with two-word FIFOs. The count of beats held, the routing of each
# beat into the LLR FIFO and whole bursts at the output are proved by abc pdr. A
# marked beat that leaves exactly once, with its own fields, is checked by bounded
# model checking to 12 cycles only, because deeper runs did not finish in minutes.
[tasks]
bursts
marked

[options]
bursts: mode prove
marked: mode bmc
marked: depth 12

[engines]
bursts: abc pdr
marked: smtbmc yices

[script]
bursts: read_slang -I. vrx_ram_1r1w.v vrx_fifo.v vrx_out_merge.v vrx_out_merge_props.sv --top vrx_out_merge_props
marked: read_slang -I. -D VRX_MERGE_MARKED vrx_ram_1r1w.v vrx_fifo.v vrx_out_merge.v vrx_out_merge_props.sv --top vrx_out_merge_props
prep -top vrx_out_merge_props

[files]
../../rtl/vrx_defs.vh
../../rtl/vrx_ram_1r1w.v
../../rtl/vrx_fifo.v
../../rtl/vrx_out_merge.v
vrx_out_merge_props.sv

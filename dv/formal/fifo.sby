# FIFO at depth 4 and width 4: count, order, full, empty and fill time
[options]
mode prove

[engines]
abc pdr

[script]
read_slang vrx_ram_1r1w.v vrx_fifo.v vrx_fifo_props.sv --top vrx_fifo_props
prep -top vrx_fifo_props

[files]
../../rtl/vrx_ram_1r1w.v
../../rtl/vrx_fifo.v
vrx_fifo_props.sv

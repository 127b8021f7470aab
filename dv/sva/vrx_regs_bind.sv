// Checkers of vrx_regs and its output path
bind vrx_regs vrx_regs_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .MAX_SF      (MAX_SF)
) u_vrx_regs_sva (.*);

bind vrx_out_merge vrx_out_merge_sva u_vrx_out_merge_sva (.*);

bind vrx_fifo vrx_fifo_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_vrx_fifo_sva (.*);

// Abort record checker of vrx_sched
bind vrx_sched vrx_sched_abort_sva #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_sched_abort_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .abort_valid(abort_valid),
    .abort_ready(abort_ready),
    .abort_ch   (abort_ch),
    .abort_set  (abort_set)
);

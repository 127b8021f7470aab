// Block invariants bound to vrx_top
bind vrx_top vrx_top_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .MAX_SF(MAX_SF)
) u_top_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tuser   (s_axis_tuser),
    .ch_active      (ch_active),
    .ch_cancel      (ch_cancel),
    .write_count    (write_count),
    .job_valid      (job_valid),
    .job_ready      (job_ready),
    .job_desc       (job_desc),
    .disp_valid     (disp_valid),
    .disp_ready     (disp_ready),
    .disp_desc      (disp_desc),
    .fft_abort      (fft_abort),
    .fft_done       (fft_done),
    .ring_rd_valid  (ring_rd_valid),
    .ring_rd_ready  (ring_rd_ready),
    .ring_rd_ch     (ring_rd_ch),
    .ring_rd_slot   (ring_rd_slot),
    .sched_abort_set(u_sched.abort_set),
    .sched_preempt  (u_sched.preempt),
    .sched_credit   (u_sched.credit_reg)
);

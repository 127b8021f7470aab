// Checker of vrx_sched
bind vrx_sched vrx_sched_sva #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_sched_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .job_desc      (job_desc),
    .ch_active     (ch_active),
    .ch_cancel     (ch_cancel),
    .disp_valid    (disp_valid),
    .disp_ready    (disp_ready),
    .disp_desc     (disp_desc),
    .fft_abort     (fft_abort),
    .fft_load_done (fft_load_done),
    .fft_xform_done(fft_xform_done),
    .fft_done      (fft_done),
    .abort_valid   (abort_valid),
    .abort_ready   (abort_ready),
    .abort_ch      (abort_ch),
    .abort_gen     (abort_gen),
    .abort_cause   (abort_cause),
    .ev_search_skip(ev_search_skip),
    .ev_overflow   (ev_overflow),
    .fft_owned     (fft_owned),
    .credit_reg    (credit_reg),
    .pending_reg   (pending_reg),
    .preempt       (preempt),
    .abort_load    (abort_load),
    .start         (start),
    .finished      (finished),
    .run_valid_reg (run_valid_reg),
    .run_ch_reg    (run_ch_reg),
    .slot_busy     (slot_busy),
    .slot_candidate(slot_candidate),
    .slot_deadline (slot_deadline),
    .leaf_valid    (leaf_valid),
    .win_ch        (win_ch),
    .win_deadline  (win_deadline)
);

bind vrx_sched_edf vrx_sched_edf_sva u_sched_edf_sva (.*);

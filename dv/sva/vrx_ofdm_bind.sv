// Checker of vrx_ofdm, with the back end's inputs, FIFO level, the rho product ages, the
// reciprocal arbiter and the CORDIC with its starts and the pilot rotations in flight
bind vrx_ofdm vrx_ofdm_sva #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_vrx_ofdm_sva (
    .*,
    .llr_in_valid (u_llr.in_valid),
    .eq_in_valid  (u_llr.eq_valid),
    .eq_in_imag   (u_llr.eq_imag),
    .product_ages (pipe_reg[8:5]),
    .llr_push     (u_llr.push),
    .llr_level    (u_llr.level_reg),
    .recip_start  (u_recip.start),
    .recip_busy   (u_recip.busy),
    .recip_din    (u_recip.din),
    .cordic_start (u_track.cordic_start),
    .theta_wait   (u_track.theta_wait_reg),
    .theta_begin  (u_track.theta_begin_reg),
    .slope_wait   (u_track.slope_wait_reg),
    .pilot_count  (u_track.pilot_count_reg),
    .rotate_start (u_track.rotate_start),
    .rotation_done(u_track.rotation_done),
    .fine_start   (u_track.fine_start)
);

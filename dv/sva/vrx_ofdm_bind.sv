// Checker of vrx_ofdm, with the back end's inputs, FIFO level and the rho product ages
bind vrx_ofdm vrx_ofdm_sva #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_vrx_ofdm_sva (
    .*,
    .llr_in_valid(u_llr.in_valid),
    .eq_in_valid (u_llr.eq_valid),
    .eq_in_imag  (u_llr.eq_imag),
    .product_ages(pipe_reg[8:5]),
    .llr_push    (u_llr.push),
    .llr_level   (u_llr.level_reg)
);

// Checker of vrx_ofdm, with the LLR back end's input and FIFO level
bind vrx_ofdm vrx_ofdm_sva #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_vrx_ofdm_sva (
    .*,
    .llr_in_valid(u_llr.in_valid),
    .llr_push    (u_llr.push),
    .llr_level   (u_llr.level_reg)
);

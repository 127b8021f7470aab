// Checker of vrx_peak
bind vrx_peak vrx_peak_sva #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_peak_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .res_valid  (res_valid),
    .res_desc   (res_desc),
    .res_done   (res_done),
    .rd_en      (rd_en),
    .rd_addr    (rd_addr),
    .rd_data    (rd_data),
    .cfg_par_thr(cfg_par_thr),
    .pk_valid   (pk_valid),
    .pk_ready   (pk_ready),
    .pk_record  (pk_record),
    .recip_req  (recip_req),
    .recip_value(recip_value),
    .recip_ack  (recip_ack),
    .recip_done (recip_done),
    .state_reg  (state_reg)
);

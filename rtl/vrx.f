// Shipped RTL, leaf modules first
+incdir+rtl
rtl/vrx_mult.v
rtl/vrx_ram_sp.v
rtl/vrx_ram_1r1w.v
rtl/vrx_sin_table.v
rtl/vrx_nco_table.v
rtl/vrx_sync_log_table.v
rtl/vrx_fifo.v
rtl/vrx_regs_counter.v
rtl/vrx_fft_trig.v
rtl/vrx_fft_gen.v
rtl/vrx_fft_path.v
rtl/vrx_recip.v
rtl/vrx_cordic.v
rtl/vrx_ofdm_recip.v
rtl/vrx_ofdm_track.v
rtl/vrx_ofdm_estimate.v
rtl/vrx_ofdm_products.v
rtl/vrx_ofdm_llr.v
rtl/vrx_sched_slot.v
rtl/vrx_sched_pair.v
rtl/vrx_sched_edf.v
rtl/vrx_sync_db.v
rtl/vrx_sync_header.v
rtl/vrx_sync_burst.v
rtl/vrx_sync_store.v
rtl/vrx_sync_detect.v
rtl/vrx_sync_solve.v
rtl/vrx_sync_offset.v
rtl/vrx_sync_ofdm.v
rtl/vrx_sync_status.v
rtl/vrx_sync_steps.v
rtl/vrx_sync_select.v
rtl/vrx_sync_job.v
rtl/vrx_sync_control.v
rtl/vrx_out_merge.v
rtl/vrx_regs_channel.v
rtl/vrx_ingest.v
rtl/vrx_sched.v
rtl/vrx_fft.v
rtl/vrx_peak_frac.v
rtl/vrx_peak_early.v
rtl/vrx_peak_centroid.v
rtl/vrx_peak_path.v
rtl/vrx_peak_fives.v
rtl/vrx_peak_group.v
rtl/vrx_peak.v
rtl/vrx_ofdm.v
rtl/vrx_sync.v
rtl/vrx_regs.v
rtl/vrx_top.v

// Bound checkers, each checker before its bind file
dv/sva/vrx_ingest_sva.sv
dv/sva/vrx_ingest_bind.sv
dv/sva/vrx_sched_sva.sv
dv/sva/vrx_sched_bind.sv
dv/sva/vrx_sched_abort_sva.sv
dv/sva/vrx_sched_abort_bind.sv
dv/sva/vrx_fft_sva.sv
dv/sva/vrx_fft_bind.sv
dv/sva/vrx_peak_sva.sv
dv/sva/vrx_peak_bind.sv
dv/sva/vrx_ofdm_sva.sv
dv/sva/vrx_ofdm_bind.sv
dv/sva/vrx_sync_sva.sv
dv/sva/vrx_sync_bind.sv
dv/sva/vrx_regs_sva.sv
dv/sva/vrx_out_merge_sva.sv
dv/sva/vrx_fifo_sva.sv
dv/sva/vrx_regs_bind.sv
dv/sva/vrx_top_sva.sv
dv/sva/vrx_top_bind.sv
// Cover points, each file with its own bind
dv/sva/vrx_cover_sched.sv
dv/sva/vrx_cover_fft.sv
dv/sva/vrx_cover_peak.sv
dv/sva/vrx_cover_ofdm.sv
dv/sva/vrx_cover_sync.sv
dv/sva/vrx_cover_regs.sv
dv/sva/vrx_cover_top.sv

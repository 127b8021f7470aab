// Bound checkers, each checker before its bind file
dv/sva/vrx_ingest_sva.sv
dv/sva/vrx_ingest_bind.sv
dv/sva/vrx_sched_sva.sv
dv/sva/vrx_sched_bind.sv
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

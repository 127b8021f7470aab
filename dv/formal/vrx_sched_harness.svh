// Scheduler under proof at two channels, reset and the FFT model, shared by the scheduler proofs
  localparam [1:0] FFT_IDLE = 2'd0;
  localparam [1:0] FFT_LOAD = 2'd1;
  localparam [1:0] FFT_XFORM = 2'd2;
  localparam [1:0] FFT_READOUT = 2'd3;

  wire                  job_ready;
  wire                  disp_valid;
  wire                  disp_ready;
  wire [`VRX_JOB_W-1:0] disp_desc;
  wire                  fft_abort;
  wire                  abort_valid;
  wire [           2:0] abort_ch;
  wire                  abort_gen;
  wire [           1:0] abort_cause;
  wire                  abort_first_done;
  wire [        NC-1:0] ev_search_skip;
  wire [        NC-1:0] ev_overflow;
  wire                  fft_owned;

  vrx_sched #(
      .NUM_CHANNELS(NC),
      .MAX_SF      (9)
  ) u_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_valid           (job_valid),
      .job_ready           (job_ready),
      .job_desc            (job_desc),
      .job_pair            (job_pair),
      .job_second          (job_second),
      .ch_active           (ch_active),
      .ch_cancel           (ch_cancel),
      .write_count         (write_count),
      .cfg_tick_cycles     (cfg_tick_cycles),
      .disp_valid          (disp_valid),
      .disp_ready          (disp_ready),
      .disp_desc           (disp_desc),
      .fft_abort           (fft_abort),
      .fft_load_done       (fft_load_done),
      .fft_xform_done      (fft_xform_done),
      .fft_done            (fft_done),
      .abort_valid         (abort_valid),
      .abort_ready         (abort_ready),
      .abort_ch            (abort_ch),
      .abort_gen           (abort_gen),
      .abort_cause         (abort_cause),
      .abort_first_done    (abort_first_done),
      .fifo_pop            (fifo_pop),
      .credit_release_valid(credit_release_valid),
      .credit_release_count(credit_release_count),
      .ev_search_skip      (ev_search_skip),
      .ev_overflow         (ev_overflow),
      .fft_owned           (fft_owned)
  );

  // Start in reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  // FFT model: ready only when idle, each pulse only in its own phase, and an
  // abort may meet a pulse in the cycle it arrives
  reg [1:0] fft_phase_reg;

  assign disp_ready = fft_ready & (fft_phase_reg == FFT_IDLE);

  always @* begin
    assume (!fft_load_done || fft_phase_reg == FFT_LOAD);
    assume (!fft_xform_done || fft_phase_reg == FFT_XFORM);
    assume (!fft_done || fft_phase_reg == FFT_READOUT);
  end

  always @(posedge clk) begin
    if (!rst_n) fft_phase_reg <= FFT_IDLE;
    else if (fft_abort) fft_phase_reg <= FFT_IDLE;
    else if (disp_valid && disp_ready) fft_phase_reg <= FFT_LOAD;
    else if (fft_load_done) fft_phase_reg <= FFT_XFORM;
    else if (fft_xform_done) fft_phase_reg <= FFT_READOUT;
    else if (fft_done) fft_phase_reg <= FFT_IDLE;
  end

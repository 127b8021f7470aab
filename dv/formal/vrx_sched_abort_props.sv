// Formal properties of the abort records of vrx_sched at eight channels, with a free-running FFT model
`include "vrx_defs.vh"

module vrx_sched_abort_props #(
    parameter NC = 8
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      job_valid,
    input wire [    `VRX_JOB_W-1:0] job_desc,
    input wire                      job_pair,
    input wire [    `VRX_JOB_W-1:0] job_second,
    input wire [               NC-1:0] ch_active,
    input wire [               NC-1:0] ch_cancel,
    input wire [NC*`VRX_INDEX_W-1:0] write_count,
    input wire [              15:0] cfg_tick_cycles,
    input wire                      fft_ready,
    input wire                      fft_load_done,
    input wire                      fft_xform_done,
    input wire                      fft_done,
    input wire                      abort_ready,
    input wire                      fifo_pop,
    input wire                      credit_release_valid,
    input wire [               7:0] credit_release_count
);

  localparam CW = $clog2(NC);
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

  // FFT model: ready only when idle, each pulse only in its own phase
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

  // Aborts due and not yet shown at abort_valid, the channel shown last, and the
  // cycles with the record register free that each due abort has waited
  wire [NC-1:0] abort_set = u_sched.abort_set;
  wire          free = !abort_valid || abort_ready;
  reg           free_reg;
  reg  [   2:0] last_ch_reg;
  reg  [NC-1:0] due_reg;
  reg  [NC-1:0] due_before_reg;
  reg  [   3:0] wait_count     [NC];
  reg  [NC-1:0] due;
  wire          shown = abort_valid && free_reg;
  integer       c;

  always @* begin
    for (c = 0; c < NC; c = c + 1) due[c] = due_reg[c] && !(shown && abort_ch == c);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= 1'b1;
      last_ch_reg <= 3'd0;
      due_reg <= {NC{1'b0}};
      due_before_reg <= {NC{1'b0}};
      for (c = 0; c < NC; c = c + 1) wait_count[c] <= 4'd0;
    end else begin
      free_reg <= free;
      if (shown) last_ch_reg <= abort_ch;
      due_reg <= due | abort_set;
      due_before_reg <= due;
      for (c = 0; c < NC; c = c + 1) begin
        if (abort_set[c]) wait_count[c] <= 4'd0;
        else if (due[c] && free && wait_count[c] != 4'd15) wait_count[c] <= wait_count[c] + 4'd1;
      end
    end
  end

  // The record shown must be the first channel due after the one shown before it.
  // NC is a power of two, so the distance wraps in CW bits.
  reg          first_after;
  reg [CW-1:0] shown_distance;
  reg [CW-1:0] distance;

  always @* begin
    first_after = 1'b1;
    shown_distance = abort_ch[CW-1:0] - last_ch_reg[CW-1:0] - 1'b1;
    for (c = 0; c < NC; c = c + 1) begin
      distance = c[CW-1:0] - last_ch_reg[CW-1:0] - 1'b1;
      if (due_before_reg[c] && distance < shown_distance) first_after = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!init && rst_n) begin
      assert (!shown || (abort_ch < NC && due_before_reg[abort_ch[CW-1:0]]));
      assert (!shown || first_after);
      assert (!(free_reg && due_before_reg != {NC{1'b0}}) || abort_valid);
      for (c = 0; c < NC; c = c + 1) assert (!due[c] || wait_count[c] < NC);
    end
  end

endmodule

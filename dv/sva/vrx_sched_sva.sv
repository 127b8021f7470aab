// Handshake, credit and ownership checks of vrx_sched
`include "vrx_defs.vh"

module vrx_sched_sva #(
    parameter NUM_CHANNELS = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    job_valid,
    input logic                    job_ready,
    input logic [  `VRX_JOB_W-1:0] job_desc,
    input logic [NUM_CHANNELS-1:0] ch_active,
    input logic [NUM_CHANNELS-1:0] ch_cancel,
    input logic                    disp_valid,
    input logic                    disp_ready,
    input logic [  `VRX_JOB_W-1:0] disp_desc,
    input logic                    fft_abort,
    input logic                    fft_load_done,
    input logic                    fft_xform_done,
    input logic                    fft_done,
    input logic                    abort_valid,
    input logic                    abort_ready,
    input logic [             2:0] abort_ch,
    input logic                    abort_gen,
    input logic [             1:0] abort_cause,
    input logic [NUM_CHANNELS-1:0] ev_search_skip,
    input logic [NUM_CHANNELS-1:0] ev_overflow,
    input logic                    fft_owned,
    input logic [             8:0] credit_reg,
    input logic [NUM_CHANNELS-1:0] pending_reg,
    input logic                    preempt,
    input logic                    abort_load
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [2:0] job_ch;
  logic [2:0] disp_ch;
  assign job_ch  = job_desc[2:0];
  assign disp_ch = disp_desc[2:0];

  // Handshakes hold until taken
  a_disp_hold :
  assert property (disp_valid && !disp_ready |=> disp_valid && $stable(disp_desc));
  a_abort_hold :
  assert property (abort_valid && !abort_ready |=> abort_valid && $stable(
      {abort_ch, abort_gen, abort_cause}
  ));
  a_abort_cause_legal :
  assert property (abort_valid |-> abort_cause != 2'd3);
  a_abort_ch_legal :
  assert property (abort_valid |-> int'(abort_ch) < NUM_CHANNELS);

  // A job is taken only for a free, active, uncancelled channel
  a_job_channel :
  assert property (job_ready |-> int'(job_ch) < NUM_CHANNELS);
  a_job_cancel :
  assert property (job_ready |-> !ch_cancel[job_ch] && ch_active[job_ch]);

  // FFT ownership
  a_disp_owned :
  assert property ($rose(disp_valid) |-> $rose(fft_owned));
  a_disp_channel :
  assert property ($rose(disp_valid) |-> int'(disp_ch) < NUM_CHANNELS);
  a_owned_end :
  assert property ($fell(fft_owned) |-> $past(fft_done) || fft_abort);
  a_abort_pulse :
  assert property (fft_abort |=> !fft_abort);
  a_abort_not_pending :
  assert property (fft_abort |-> !disp_valid);
  a_abort_reason :
  assert property (fft_abort |-> $past(preempt || abort_load));
  a_one_reason :
  assert property (!(preempt && abort_load));

  // The model FFT and the real one give no pulses while unowned
  a_pulse_owned :
  assert property ((fft_load_done || fft_xform_done || fft_done) |-> fft_owned || fft_abort);

  // Credits never exceed the FIFO
  a_credit_range :
  assert property (credit_reg <= 9'd256);

  // Every overflow and skip event has its abort record queued
  a_skip_has_record :
  assert property (|ev_search_skip |-> |pending_reg || abort_valid);
  a_overflow_has_record :
  assert property (|ev_overflow |-> |pending_reg || abort_valid);

  // Preemption bookkeeping
  // A job is preempted twice when it is preempted, dispatched again with the
  // same descriptor and preempted once more. A new job of the channel clears
  // the record, because the slot then holds another job.
  logic [`VRX_JOB_W-1:0] running_desc;
  logic [`VRX_JOB_W-1:0] victim_desc;
  logic [2:0] victim_ch;
  logic [`VRX_JOB_W-1:0] preempted_desc[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] preempted_once;
  logic [NUM_CHANNELS-1:0] preempted_rerun;
  logic victim_repeat;
  // Two-state counts start at zero and run across resets
  int unsigned preempt_cycles;
  int unsigned preempted_twice;

  assign victim_desc = disp_valid && disp_ready ? disp_desc : running_desc;
  assign victim_ch = victim_desc[`VRX_JOB_CH];
  assign victim_repeat = preempted_once[victim_ch] && preempted_rerun[victim_ch] &&
      preempted_desc[victim_ch] == victim_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_desc <= '0;
      preempted_once <= '0;
      preempted_rerun <= '0;
    end else begin
      if (disp_valid && disp_ready) begin
        running_desc <= disp_desc;
        if (preempted_once[disp_ch] && preempted_desc[disp_ch] == disp_desc)
          preempted_rerun[disp_ch] <= 1'b1;
      end
      if (job_valid && job_ready) begin
        preempted_once[job_ch]  <= 1'b0;
        preempted_rerun[job_ch] <= 1'b0;
      end
      if (preempt) begin
        preempt_cycles <= preempt_cycles + 1;
        if (victim_repeat) preempted_twice <= preempted_twice + 1;
        if (!preempted_once[victim_ch]) begin
          preempted_once[victim_ch] <= 1'b1;
          preempted_desc[victim_ch] <= victim_desc;
        end
      end
    end
  end

  a_preempt_search :
  assert property (preempt |-> victim_desc[`VRX_JOB_TYPE] == `VRX_TYPE_SEARCH);
  a_preempt_once :
  assert property (preempt |-> !victim_repeat);

  final begin
    $display("PREEMPTIONS %0d", preempt_cycles);
    $display("PREEMPTED_TWICE %0d", preempted_twice);
  end

  // Coverage of the interesting decisions
  c_preempt :
  cover property (preempt);
  c_abort_load :
  cover property (abort_load);
  c_overrun :
  cover property (abort_valid && abort_ready && abort_cause == 2'd1);
  c_cancel :
  cover property (abort_valid && abort_ready && abort_cause == 2'd2);
  c_overwrite :
  cover property (abort_valid && abort_ready && abort_cause == 2'd0);
  c_abort_stall :
  cover property (abort_valid && !abort_ready);

endmodule

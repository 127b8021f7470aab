// Checker for vrx_fft
`include "vrx_defs.vh"

module vrx_fft_sva #(
    parameter int MAX_SF = 12
) (
    input logic clk,
    input logic rst_n,
    input logic disp_valid,
    input logic disp_ready,
    input logic [`VRX_JOB_W-1:0] disp_desc,
    input logic abort,
    input logic load_done,
    input logic xform_done,
    input logic done,
    input logic ring_rd_valid,
    input logic ring_rd_ready,
    input logic [`VRX_SLOT_W-1:0] ring_rd_slot,
    input logic ring_rd_data_valid,
    input logic pk_res_valid,
    input logic of_res_valid,
    input logic [`VRX_JOB_W-1:0] res_desc,
    input logic [`VRX_FFT_EXP_W-1:0] res_exp,
    input logic pk_res_done,
    input logic of_res_done,
    input logic [3:0] log2n,
    input logic [`VRX_FFT_EXP_W-1:0] exp_now,
    input logic ram_consumer_read,
    input logic ram_write,
    input logic ram_read_a,
    input logic ram_read_b,
    input logic [20:0] out_a_re,
    input logic [20:0] out_a_im,
    input logic [20:0] out_b_re,
    input logic [20:0] out_b_im,
    input logic pack_load,
    input logic pack_unscaled
);

  localparam int RingR = (MAX_SF > 9) ? MAX_SF : 9;
  localparam int RingLen = 3 << (RingR - 1);
  localparam int AbortIdleLimit = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire start = disp_valid && disp_ready && !abort;
  wire stop = abort && !disp_ready;
  wire res_valid = pk_res_valid || of_res_valid;
  wire ring_accept = ring_rd_valid && ring_rd_ready;

  // Job sequence
  // 0 idle, 1 loading, 2 loaded, 3 handed over
  int  sequence_step;
  int  accepted;
  int  returned;
  int  job_size;
  int  abort_age;

  always @(posedge clk) begin
    if (!rst_n) begin
      sequence_step <= 0;
      accepted <= 0;
      returned <= 0;
      job_size <= 0;
      abort_age <= -1;
    end else begin
      if (start) begin
        sequence_step <= 1;
        accepted <= 0;
        returned <= 0;
        job_size <= 1 << disp_desc[`VRX_JOB_LOG2N];
      end else begin
        if (stop) sequence_step <= 0;
        else if (load_done) sequence_step <= 2;
        else if (xform_done) sequence_step <= 3;
        else if (done) sequence_step <= 0;
        accepted <= accepted + int'(ring_accept);
        returned <= returned + int'(ring_rd_data_valid);
      end
      if (stop) abort_age <= 0;
      else if (disp_ready) abort_age <= -1;
      else if (abort_age >= 0) abort_age <= abort_age + 1;
    end
  end

  // Dispatch
  a_start_from_idle :
  assert property (start |-> sequence_step == 0);
  a_busy_after_start :
  assert property (start |=> !disp_ready);
  a_dispatch_size :
  assert property (start |-> disp_desc[`VRX_JOB_LOG2N] >= 6 && int'(disp_desc[`VRX_JOB_LOG2N]) <= MAX_SF);
  a_dispatch_slot :
  assert property (start |-> int'(disp_desc[`VRX_JOB_SLOT]) < RingLen);
  a_idle_quiet :
  assert property (disp_ready |-> !ring_rd_valid && !res_valid);

  // Pulse order, one of each per job that is not aborted
  a_load_done_order :
  assert property (load_done |-> sequence_step == 1);
  a_xform_done_order :
  assert property (xform_done |-> sequence_step == 2);
  a_done_order :
  assert property (done |-> sequence_step == 3);
  a_done_follows_consumer :
  assert property (done |-> $past(pk_res_valid && pk_res_done || of_res_valid && of_res_done));
  a_no_pulse_when_aborted :
  assert property (stop |=> !load_done && !xform_done && !done);

  // Ring reads
  a_ring_data_latency :
  assert property (ring_accept |-> ##2 ring_rd_data_valid);
  a_ring_data_requested :
  assert property (ring_rd_data_valid |-> $past(ring_accept, 2));
  a_ring_request_held :
  assert property (ring_rd_valid && !ring_rd_ready && !abort |=> ring_rd_valid && $stable(
      ring_rd_slot
  ));
  a_ring_slot_range :
  assert property (ring_rd_valid |-> int'(ring_rd_slot) < RingLen);
  a_ring_count :
  assert property (ring_accept |-> accepted < job_size);
  a_ring_complete :
  assert property (load_done |-> accepted == job_size && returned == job_size);
  a_ring_only_loading :
  assert property (ring_rd_valid |-> sequence_step == 1);

  // Consumer hand-off
  a_one_consumer :
  assert property (!(pk_res_valid && of_res_valid));
  a_handoff_with_xform :
  assert property ($rose(res_valid) |-> xform_done);
  a_route :
  assert property (res_valid |-> of_res_valid == (res_desc[`VRX_JOB_TYPE] == `VRX_TYPE_TRAINING ||
                                                  res_desc[`VRX_JOB_TYPE] == `VRX_TYPE_PAYLOAD));
  a_pk_held :
  assert property (pk_res_valid && !pk_res_done && !abort |=> pk_res_valid && $stable(
      res_desc
  ) && $stable(
      res_exp
  ));
  a_of_held :
  assert property (of_res_valid && !of_res_done && !abort |=> of_res_valid && $stable(
      res_desc
  ) && $stable(
      res_exp
  ));
  a_pk_release :
  assert property (pk_res_valid && pk_res_done && !abort |=> done && !pk_res_valid);
  a_of_release :
  assert property (of_res_valid && of_res_done && !abort |=> done && !of_res_valid);

  // RAM port
  a_ram_one_requester :
  assert property ($onehot0({ram_consumer_read, ram_write, ram_read_a, ram_read_b}));
  a_ram_consumer_only_handoff :
  assert property (ram_consumer_read |-> res_valid);

  // Block exponent and word range
  a_exp_range :
  assert property (!disp_ready |-> exp_now <= log2n - 4'd1);
  a_res_exp_range :
  assert property (res_valid |-> res_exp <= res_desc[`VRX_JOB_LOG2N] - 4'd1);
  // A stored word drops the bits above its slice, which must repeat the sign
  function automatic logic fits(input logic [20:0] value, input int top);
    logic [20:0] upper;
    upper = value >> top;
    return (upper == '0) || (upper == (21'h1FFFFF >> top));
  endfunction

  a_unscaled_fits :
  assert property (pack_unscaled |-> fits(
      out_a_re, 19
  ) && fits(
      out_a_im, 19
  ) && fits(
      out_b_re, 19
  ) && fits(
      out_b_im, 19
  ));
  a_load_fits :
  assert property (pack_load |-> fits(
      out_a_re, 15
  ) && fits(
      out_a_im, 15
  ) && fits(
      out_b_re, 15
  ) && fits(
      out_b_im, 15
  ));

  // Abort
  a_idle_after_abort :
  assert property (abort_age <= AbortIdleLimit);

  c_abort_loading :
  cover property (stop && sequence_step == 1);
  c_abort_transform :
  cover property (stop && sequence_step == 2);
  c_handoff_of :
  cover property (of_res_valid && of_res_done);
  c_handoff_pk :
  cover property (pk_res_valid && pk_res_done);
  c_ring_refused :
  cover property (ring_rd_valid && !ring_rd_ready);

endmodule

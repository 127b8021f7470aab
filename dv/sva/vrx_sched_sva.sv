// Handshake, credit and ownership checks of vrx_sched
`include "vrx_defs.vh"

module vrx_sched_sva #(
    parameter NUM_CHANNELS = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_valid,
    input logic                       job_ready,
    input logic [     `VRX_JOB_W-1:0] job_desc,
    input logic                       job_pair,
    input logic [     `VRX_JOB_W-1:0] job_second,
    input logic [   NUM_CHANNELS-1:0] ch_active,
    input logic [   NUM_CHANNELS-1:0] ch_cancel,
    input logic                       disp_valid,
    input logic                       disp_ready,
    input logic [     `VRX_JOB_W-1:0] disp_desc,
    input logic                       fft_abort,
    input logic                       fft_load_done,
    input logic                       fft_xform_done,
    input logic                       fft_done,
    input logic                       abort_valid,
    input logic                       abort_ready,
    input logic [                2:0] abort_ch,
    input logic                       abort_gen,
    input logic [                1:0] abort_cause,
    input logic                       abort_first_done,
    input logic [   NUM_CHANNELS-1:0] ev_search_skip,
    input logic [   NUM_CHANNELS-1:0] ev_overflow,
    input logic                       fft_owned,
    input logic [                8:0] credit_reg,
    input logic [   NUM_CHANNELS-1:0] pending_reg,
    input logic                       preempt,
    input logic                       abort_load,
    input logic                       start,
    input logic                       finished,
    input logic                       run_valid_reg,
    input logic [                2:0] run_ch_reg,
    input logic [   NUM_CHANNELS-1:0] slot_busy,
    input logic [   NUM_CHANNELS-1:0] slot_candidate,
    input logic [16*NUM_CHANNELS-1:0] slot_deadline,
    input logic [                7:0] leaf_valid,
    input logic [                2:0] win_ch,
    input logic [               15:0] win_deadline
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
      {abort_ch, abort_gen, abort_cause, abort_first_done}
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
  assert property ($fell(fft_owned) && $past(rst_n) |-> $past(fft_done) || fft_abort);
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

  // Every queued job ends exactly once, by its fft_done or by the abort record of
  // its channel, which ends every job of the channel left. A paired transfer
  // queues two. The count per channel runs from the accepted transfer to the end.
  localparam int NC = NUM_CHANNELS;

  logic [1:0] outstanding[NC];
  logic [NC-1:0] queued;
  logic [NC-1:0] done;
  logic [NC-1:0] recorded;
  logic [NC-1:0] holds_job;
  logic [NC-1:0] preempted_since_queued;
  logic [NC-1:0] slot_running;
  logic [NC-1:0] running;

  // Order within a pair, windows told apart by type and start
  logic [34:0] first_tag[NC];
  logic [34:0] second_tag[NC];
  logic [NC-1:0] paired;
  logic [NC-1:0] first_done;
  logic [NC-1:0] first_running;
  logic [34:0] disp_tag;
  assign disp_tag = {disp_desc[`VRX_JOB_TYPE], disp_desc[`VRX_JOB_START]};

  for (genvar c = 0; c < NC; c++) begin : g_account
    assign queued[c] = job_valid && job_ready && job_ch == c;
    assign done[c] = finished && run_ch_reg == c;
    assign recorded[c] = abort_valid && abort_ready && abort_ch == c;
    assign running[c] = run_valid_reg && run_ch_reg == c;
    assign holds_job[c] = slot_busy[c] || pending_reg[c] || (abort_valid && abort_ch == c);
    assign slot_running[c] = vrx_sched.g_slot[c].u_pair.u_first.running ||
        vrx_sched.g_slot[c].u_pair.u_second.running;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[c] <= 2'd0;
        preempted_since_queued[c] <= 1'b0;
        paired[c] <= 1'b0;
        first_done[c] <= 1'b0;
        first_running[c] <= 1'b0;
      end else begin
        if (queued[c]) outstanding[c] <= job_pair ? 2'd2 : 2'd1;
        else if (recorded[c]) outstanding[c] <= 2'd0;
        else if (done[c]) outstanding[c] <= outstanding[c] - 2'd1;
        if (queued[c] || (done[c] && first_running[c])) preempted_since_queued[c] <= 1'b0;
        else if (preempt && run_ch_reg == c) preempted_since_queued[c] <= 1'b1;
        if (queued[c]) begin
          paired[c] <= job_pair;
          first_done[c] <= 1'b0;
          first_running[c] <= 1'b0;
          first_tag[c] <= {job_desc[`VRX_JOB_TYPE], job_desc[`VRX_JOB_START]};
          second_tag[c] <= {job_second[`VRX_JOB_TYPE], job_second[`VRX_JOB_START]};
        end else begin
          if (start && win_ch == c) first_running[c] <= !first_done[c];
          if (done[c] && first_running[c]) first_done[c] <= 1'b1;
          if (recorded[c]) paired[c] <= 1'b0;
        end
      end
    end

    a_job_count :
    assert property (outstanding[c] <= (paired[c] ? 2'd2 : 2'd1));
    a_job_held :
    assert property ((outstanding[c] != 2'd0) == holds_job[c]);
    a_job_end_once :
    assert property (!(done[c] && outstanding[c] == 2'd0));
    a_abort_after_fft :
    assert property ((pending_reg[c] || (abort_valid && abort_ch == c)) |-> !running[c]);
    a_pair_order :
    assert property (disp_valid && disp_ready && disp_ch == c && paired[c] |->
        disp_tag == (first_done[c] ? second_tag[c] : first_tag[c]));
    a_preempt_per_job :
    assert property (!(preempt && run_ch_reg == c && preempted_since_queued[c]));
    c_pair_second :
    cover property (disp_valid && disp_ready && disp_ch == c && paired[c] && first_done[c]);
    // The abort record of a pair whose first window finished says so, because
    // vrx_sync must then wait for that window's record before the pair retires
    a_abort_first_done :
    assert property (abort_valid && abort_ch == c |->
        abort_first_done == (paired[c] && first_done[c]));
    c_abort_first_done :
    cover property (abort_valid && abort_ready && abort_ch == c && abort_first_done);
  end

  // Exactly one slot runs, the one the FFT works for
  a_one_running :
  assert property (slot_running == (run_valid_reg ? NC'(1) << run_ch_reg : '0));

  // A dispatched job is the earliest of those eligible through the tree latency,
  // the lower channel first on a tie. Deadlines are compared modulo 2^16, so we
  // check only while they lie within half the range.
  logic [NC-1:0] eligible_history[3];
  logic [NC-1:0] steady;
  logic order_ok;
  logic window_ok;

  always_ff @(posedge clk) begin
    eligible_history[0] <= rst_n ? leaf_valid[NC-1:0] : '0;
    eligible_history[1] <= rst_n ? eligible_history[0] : '0;
    eligible_history[2] <= rst_n ? eligible_history[1] : '0;
  end

  assign steady = leaf_valid[NC-1:0] & eligible_history[0] & eligible_history[1] &
      eligible_history[2];

  always_comb begin
    logic [15:0] lead;
    logic [15:0] offset;
    logic fits;
    order_ok  = 1'b1;
    window_ok = 1'b0;
    for (int c = 0; c < NC; c++) begin
      lead = slot_deadline[c*16+:16] - win_deadline;
      if (steady[c] && (lead[15] || (lead == 16'd0 && c < int'(win_ch)))) order_ok = 1'b0;
    end
    for (int base = -1; base < NC; base++) begin
      fits = base < 0 || steady[base];
      for (int c = -1; c < NC; c++) begin
        offset = (c < 0 ? win_deadline : slot_deadline[c*16+:16]) -
            (base < 0 ? win_deadline : slot_deadline[base*16+:16]);
        if ((c < 0 || steady[c]) && offset[15]) fits = 1'b0;
      end
      if (fits) window_ok = 1'b1;
    end
  end

  a_dispatch_earliest :
  assert property (start && window_ok |-> order_ok);

  // With the FFT free and ready, a job starts within the three tree stages and
  // the decision, unless a job eligible at the start has since dropped out
  a_dispatch_progress :
  assert property ((!run_valid_reg) [* 4] ##0 (disp_ready && $past(
      |leaf_valid[NC-1:0], 3
  ) && ($past(
      leaf_valid[NC-1:0], 3
  ) & ~slot_candidate) == '0) |-> start);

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
  c_pair :
  cover property (job_valid && job_ready && job_pair);

endmodule

// Earliest-deadline tree: the winner three cycles on is the earliest valid leaf
module vrx_sched_edf_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] leaf_valid,
    input logic [127:0] leaf_deadline,
    input logic         tag_in,
    input logic         win_valid,
    input logic [  2:0] win_ch,
    input logic [ 15:0] win_deadline,
    input logic         tag_out
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Leaves as the tree took them, cleared in reset like the tree
  logic [7:0] old_valid[3];
  logic [127:0] old_deadline[3];
  logic [2:0] old_tag;

  always_ff @(posedge clk) begin
    old_valid[0] <= rst_n ? leaf_valid : '0;
    old_valid[1] <= rst_n ? old_valid[0] : '0;
    old_valid[2] <= rst_n ? old_valid[1] : '0;
    old_deadline[0] <= leaf_deadline;
    old_deadline[1] <= old_deadline[0];
    old_deadline[2] <= old_deadline[1];
    old_tag <= rst_n ? {old_tag[1:0], tag_in} : '0;
  end

  logic order_ok;
  logic window_ok;

  always_comb begin
    logic [15:0] lead;
    logic [15:0] offset;
    logic fits;
    order_ok  = 1'b1;
    window_ok = 1'b0;
    for (int leaf = 0; leaf < 8; leaf++) begin
      lead = old_deadline[2][leaf*16+:16] - win_deadline;
      if (old_valid[2][leaf] && (lead[15] || (lead == 16'd0 && leaf < int'(win_ch))))
        order_ok = 1'b0;
    end
    for (int base = 0; base < 8; base++) begin
      fits = old_valid[2][base];
      for (int leaf = 0; leaf < 8; leaf++) begin
        offset = old_deadline[2][leaf*16+:16] - old_deadline[2][base*16+:16];
        if (old_valid[2][leaf] && offset[15]) fits = 1'b0;
      end
      if (fits) window_ok = 1'b1;
    end
  end

  a_edf_valid :
  assert property (win_valid == |old_valid[2]);
  a_edf_winner :
  assert property (win_valid |-> old_valid[2][win_ch] &&
      old_deadline[2][win_ch*16+:16] == win_deadline);
  a_edf_earliest :
  assert property (win_valid && window_ok |-> order_ok);
  a_edf_tag :
  assert property (tag_out == old_tag[2]);

endmodule

// Formal properties of vrx_sched at two channels, with a free-running FFT model
`include "vrx_defs.vh"

module vrx_sched_props (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      job_valid,
    input wire [    `VRX_JOB_W-1:0] job_desc,
    input wire                      job_pair,
    input wire [    `VRX_JOB_W-1:0] job_second,
    input wire [               1:0] ch_active,
    input wire [               1:0] ch_cancel,
    input wire [2*`VRX_INDEX_W-1:0] write_count,
    input wire [              15:0] cfg_tick_cycles,
    input wire                      fft_ready,
    input wire                      fft_load_done,
    input wire                      fft_xform_done,
    input wire                      fft_done,
    input wire                      abort_ready,
    input wire                      fifo_pop,
    input wire                      credit_release_valid,
    input wire [               7:0] credit_release_count,
    input wire [              15:0] window_base
);

  localparam NC = 2;
  localparam [1:0] SLOT_RUN = 2'd2;
  `include "vrx_sched_harness.svh"

  // Job accounting per channel. A transfer queues one or two jobs, fft_done ends
  // one, and an abort record ends every job of its channel that is left.
  wire    [   2:0] job_ch = job_desc[`VRX_JOB_CH];
  reg [NC-1:0] paired;
  reg [NC-1:0] first_done;
  reg [NC-1:0] first_running;
  reg     [NC-1:0] slot_running;
  reg     [   1:0] outstanding                    [NC];
  reg     [NC-1:0] preempted_once;
  reg     [NC-1:0] holds_job;
  reg     [NC-1:0] queued;
  reg     [NC-1:0] finished;
  reg     [NC-1:0] recorded;
  reg     [NC-1:0] running;
  integer          c;

  always @* begin
    for (c = 0; c < NC; c = c + 1) begin
      queued[c] = job_valid && job_ready && job_ch == c;
      finished[c] = u_sched.finished && u_sched.run_ch_reg == c;
      recorded[c] = abort_valid && abort_ready && abort_ch == c;
      running[c] = u_sched.run_valid_reg && u_sched.run_ch_reg == c;
      holds_job[c] = u_sched.slot_busy[c] || u_sched.pending_reg[c] ||
          (abort_valid && abort_ch == c);
    end
    slot_running[0] = u_sched.g_slot[0].u_pair.u_first.running |
        u_sched.g_slot[0].u_pair.u_second.running;
    slot_running[1] = u_sched.g_slot[1].u_pair.u_first.running |
        u_sched.g_slot[1].u_pair.u_second.running;
  end

  always @(posedge clk) begin
    for (c = 0; c < NC; c = c + 1) begin
      if (!rst_n) begin
        outstanding[c] <= 2'd0;
        preempted_once[c] <= 1'b0;
      end else begin
        if (queued[c]) outstanding[c] <= job_pair ? 2'd2 : 2'd1;
        else if (recorded[c]) outstanding[c] <= 2'd0;
        else if (finished[c]) outstanding[c] <= outstanding[c] - 2'd1;
        if (queued[c] || (finished[c] && first_running[c])) preempted_once[c] <= 1'b0;
        else if (u_sched.preempt && u_sched.run_ch_reg == c) preempted_once[c] <= 1'b1;
      end
    end
  end

  // Order within a pair: the first window is dispatched until it has finished,
  // the second only after that. Windows are told apart by start and type.
  reg [NC-1:0] first_slot_running;

  always @* begin
    first_slot_running[0] = u_sched.g_slot[0].u_pair.u_first.running;
    first_slot_running[1] = u_sched.g_slot[1].u_pair.u_first.running;
  end

  always @(posedge clk) begin
    for (c = 0; c < NC; c = c + 1) begin
      if (!rst_n) begin
        paired[c] <= 1'b0;
        first_done[c] <= 1'b0;
        first_running[c] <= 1'b0;
      end else if (queued[c]) begin
        paired[c] <= job_pair;
        first_done[c] <= 1'b0;
        first_running[c] <= 1'b0;
      end else begin
        if (u_sched.start && u_sched.win_ch == c) first_running[c] <= !first_done[c];
        if (finished[c] && first_running[c]) first_done[c] <= 1'b1;
        if (recorded[c]) paired[c] <= 1'b0;
      end
    end
  end

  // Channels eligible through the tree latency. A dispatch must be the earliest of
  // them, lower channel first on a tie, whenever their deadlines and the winner's lie
  // in the half range from window_base, a free input.
  reg [NC-1:0] eligible_history[3];
  reg [15:0] base_history[3];
  wire [NC-1:0] eligible = u_sched.leaf_valid[NC-1:0];
  wire [NC-1:0] steady = eligible & eligible_history[0] & eligible_history[1] & eligible_history[2];

  always @(posedge clk) begin
    eligible_history[0] <= rst_n ? eligible : {NC{1'b0}};
    eligible_history[1] <= rst_n ? eligible_history[0] : {NC{1'b0}};
    eligible_history[2] <= rst_n ? eligible_history[1] : {NC{1'b0}};
    base_history[0] <= window_base;
    base_history[1] <= base_history[0];
    base_history[2] <= base_history[1];
  end

  reg        order_ok;
  reg        window_ok;
  reg [15:0] lead;
  reg [15:0] offset;

  always @* begin
    order_ok  = 1'b1;
    window_ok = 1'b1;
    for (c = 0; c < NC; c = c + 1) begin
      lead   = u_sched.slot_deadline[c*16+:16] - u_sched.win_deadline;
      offset = u_sched.slot_deadline[c*16+:16] - base_history[2];
      if (steady[c] && offset[15]) window_ok = 1'b0;
      if (steady[c] && (lead[15] || (lead == 16'd0 && c < u_sched.win_ch))) order_ok = 1'b0;
    end
    offset = u_sched.win_deadline - base_history[2];
    if (offset[15]) window_ok = 1'b0;
  end

  // Progress. With the FFT free and ready for four cycles (three tree stages and the
  // decision), a job starts unless a channel eligible at the start has dropped out.
  reg [2:0] idle_history;
  wire      settled_pick = |eligible_history[2] &&
      ((eligible_history[2] & ~u_sched.slot_candidate[NC-1:0]) == {NC{1'b0}});

  always @(posedge clk) idle_history <= rst_n ? {idle_history[1:0], ~u_sched.run_valid_reg} : 3'd0;

  // The order check is proved apart, by k-induction. A pair is a SYNC or TRAINING
  // job, never SEARCH, which alone can be preempted, so a channel's offer never
  // swaps back from the second window to the first. The induction also needs the
  // dispatched descriptor tied to the running slot.
`ifdef VRX_SCHED_ORDER
  always @* if (job_valid && job_pair) assume (job_desc[`VRX_JOB_TYPE] != `VRX_TYPE_SEARCH);

  reg [NC-1:0] search_pair;
  reg [NC-1:0] second_early;
  reg [NC-1:0] state_bad;

  always @* begin
    search_pair[0] = u_sched.g_slot[0].u_pair.u_first.busy &&
        u_sched.g_slot[0].u_pair.u_second.busy &&
        u_sched.g_slot[0].u_pair.u_first.desc[`VRX_JOB_TYPE] == `VRX_TYPE_SEARCH;
    search_pair[1] = u_sched.g_slot[1].u_pair.u_first.busy &&
        u_sched.g_slot[1].u_pair.u_second.busy &&
        u_sched.g_slot[1].u_pair.u_first.desc[`VRX_JOB_TYPE] == `VRX_TYPE_SEARCH;
    second_early[0] = u_sched.g_slot[0].u_pair.u_second.running &&
        u_sched.g_slot[0].u_pair.u_first.busy;
    second_early[1] = u_sched.g_slot[1].u_pair.u_second.running &&
        u_sched.g_slot[1].u_pair.u_first.busy;
    state_bad[0] = u_sched.g_slot[0].u_pair.u_first.state_reg == 2'd3 ||
        u_sched.g_slot[0].u_pair.u_second.state_reg == 2'd3;
    state_bad[1] = u_sched.g_slot[1].u_pair.u_first.state_reg == 2'd3 ||
        u_sched.g_slot[1].u_pair.u_second.state_reg == 2'd3;
  end
`endif

  always @(posedge clk) begin
`ifdef VRX_SCHED_ORDER
    if (!init && rst_n) begin
      // Strengthening invariants
      assert (search_pair == {NC{1'b0}});
      assert (second_early == {NC{1'b0}});
      assert (state_bad == {NC{1'b0}});
      assert (u_sched.run_valid_reg ? slot_running == (2'b01 << u_sched.run_ch_reg) :
              slot_running == 2'b00);
      for (c = 0; c < NC; c = c + 1)
      if (running[c]) assert (u_sched.disp_desc_reg == u_sched.slot_desc[c*`VRX_JOB_W+:`VRX_JOB_W]);

      // Order
      assert (!u_sched.start || !window_ok || order_ok);
    end
`else
    if (!init && rst_n) begin
      // Each queued job ends once, by fft_done or by the abort record of its
      // channel, and an abort record never leaves while a job of its channel
      // holds the FFT
      for (c = 0; c < NC; c = c + 1) begin
        assert (outstanding[c] <= 2'd2);
        assert ((outstanding[c] != 2'd0) == holds_job[c]);
        assert (!(finished[c] && outstanding[c] == 2'd0));
        assert (!((u_sched.pending_reg[c] || (abort_valid && abort_ch == c)) && running[c]));
        assert (!(u_sched.preempt && u_sched.run_ch_reg == c && preempted_once[c]));
        // Order within a pair: until the first window has finished, only its
        // own slot runs for the channel
        if (running[c] && paired[c]) assert (first_done[c] != first_slot_running[c]);
      end
      // One running slot, the one the FFT works for
      assert (u_sched.run_valid_reg ? slot_running == (2'b01 << u_sched.run_ch_reg) :
              slot_running == 2'b00);
      // A single job queues one
      for (c = 0; c < NC; c = c + 1) assert (paired[c] || outstanding[c] <= 2'd1);
      // An abort record is marked exactly when the first window of its pair finished
      for (c = 0; c < NC; c = c + 1)
      assert (!(abort_valid && abort_ch == c) || abort_first_done == (paired[c] && first_done[c]));
      assert (!(&idle_history && !u_sched.run_valid_reg && disp_ready && settled_pick) ||
              u_sched.start);
    end
`endif
  end

endmodule

// Earliest-deadline-first job queue in front of the one FFT engine.
// Every channel owns one slot, which holds one window or a pair of windows queued
// together, turns ready from the write count and takes its deadline then. A three-stage tree picks the earliest ready slot, and the
// decision stage below re-checks that pick against the slots before it dispatches,
// preempts a search job or leaves the pick alone. Aborts are queued per channel
// and leave one at a time, and the output credits are counted here.
`include "vrx_defs.vh"

module vrx_sched #(
    parameter NUM_CHANNELS = 8,
    parameter MAX_SF = 12
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 job_valid,
    output wire                                 job_ready,
    input  wire [               `VRX_JOB_W-1:0] job_desc,
    input  wire                                 job_pair,
    input  wire [               `VRX_JOB_W-1:0] job_second,
    input  wire [             NUM_CHANNELS-1:0] ch_active,
    input  wire [             NUM_CHANNELS-1:0] ch_cancel,
    input  wire [`VRX_INDEX_W*NUM_CHANNELS-1:0] write_count,
    input  wire [                         15:0] cfg_tick_cycles,
    output wire                                 disp_valid,
    input  wire                                 disp_ready,
    output wire [               `VRX_JOB_W-1:0] disp_desc,
    output wire                                 fft_abort,
    input  wire                                 fft_load_done,
    input  wire                                 fft_xform_done,
    input  wire                                 fft_done,
    output wire                                 abort_valid,
    input  wire                                 abort_ready,
    output wire [                          2:0] abort_ch,
    output wire                                 abort_gen,
    output wire [                          1:0] abort_cause,
    output wire                                 abort_first_done,
    input  wire                                 fifo_pop,
    input  wire                                 credit_release_valid,
    input  wire [                          7:0] credit_release_count,
    output wire [             NUM_CHANNELS-1:0] ev_search_skip,
    output wire [             NUM_CHANNELS-1:0] ev_overflow,
    output wire                                 fft_owned
);

  localparam NC = NUM_CHANNELS;
  localparam RING_LOG2 = (MAX_SF > 9) ? MAX_SF : 9;
  localparam RING_LEN = 3 << (RING_LOG2 - 1);
  localparam CREDIT_W = 9;
  localparam [CREDIT_W-1:0] CREDIT_RESET = `VRX_LLR_FIFO_DEPTH;
  localparam [15:0] TICK_MIN = 16'd16;

  localparam [1:0] PHASE_DISP = 2'd0;
  localparam [1:0] PHASE_LOAD = 2'd1;
  localparam [1:0] PHASE_XFORM = 2'd2;
  localparam [1:0] PHASE_READOUT = 2'd3;

  // Base tick
  reg     [             15:0] tick_reg;
  reg     [             15:0] tick_next;
  reg     [             15:0] tick_count_reg;
  reg     [             15:0] tick_count_next;
  reg     [             15:0] tick_last_reg;

  // Running job
  reg                         run_valid_reg;
  reg                         run_valid_next;
  reg     [              2:0] run_ch_reg;
  reg     [              2:0] run_ch_next;
  reg     [              1:0] run_phase_reg;
  reg     [              1:0] run_phase_next;
  reg     [             15:0] run_deadline_reg;
  reg     [             15:0] run_deadline_next;
  reg                         run_preempted_reg;
  reg                         run_preempted_next;
  reg                         disp_valid_reg;
  reg                         disp_valid_next;
  reg     [   `VRX_JOB_W-1:0] disp_desc_reg;
  reg                         fft_abort_reg;
  reg                         fft_abort_next;

  // Credits
  reg     [     CREDIT_W-1:0] credit_reg;
  reg     [     CREDIT_W-1:0] credit_next;

  // Abort queue
  reg     [           NC-1:0] pending_reg;
  reg     [           NC-1:0] pending_next;
  reg     [         2*NC-1:0] pending_cause_reg;
  reg     [         2*NC-1:0] pending_cause_next;
  reg     [           NC-1:0] pending_gen_reg;
  reg     [           NC-1:0] pending_gen_next;
  reg     [           NC-1:0] pending_done_reg;
  reg     [           NC-1:0] pending_done_next;
  reg                         abort_valid_reg;
  reg                         abort_valid_next;
  reg     [              2:0] abort_ch_reg;
  reg     [              2:0] abort_ch_next;
  reg                         abort_gen_reg;
  reg                         abort_gen_next;
  reg     [              1:0] abort_cause_reg;
  reg     [              1:0] abort_cause_next;
  reg                         abort_done_reg;
  reg                         abort_done_next;
  reg     [           NC-1:0] ev_search_skip_reg;
  reg     [           NC-1:0] ev_overflow_reg;

  // Slot interface
  wire    [`VRX_JOB_W*NC-1:0] slot_desc;
  wire    [           NC-1:0] slot_busy;
  wire    [           NC-1:0] slot_candidate;
  wire    [        16*NC-1:0] slot_deadline;
  wire    [           NC-1:0] slot_preempted;
  wire    [           NC-1:0] slot_over;
  wire    [           NC-1:0] slot_queued_abort;
  wire    [         2*NC-1:0] slot_queued_cause;
  wire    [           NC-1:0] slot_first_done;
  reg     [           NC-1:0] slot_write;
  reg     [           NC-1:0] slot_dispatch;
  reg     [           NC-1:0] slot_requeue;
  reg     [           NC-1:0] slot_retire;
  reg     [           NC-1:0] slot_abandon;
  wire    [           NC-1:0] cancel;

  // Selection
  reg     [              7:0] leaf_valid;
  reg     [            127:0] leaf_deadline;
  wire                        win_valid;
  wire    [              2:0] win_ch;
  wire    [             15:0] win_deadline;
  wire                        win_restricted;
  // Only the sign of the difference is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [             15:0] win_lead;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                         win_candidate;
  reg     [   `VRX_JOB_W-1:0] win_desc;
  reg                         win_preempted;
  reg                         run_over;
  reg                         run_cancel;
  reg                         job_slot_free;

  wire    [              2:0] job_ch;
  wire    [              2:0] run_type;
  wire    [              7:0] run_reserve;
  wire    [              2:0] win_type;
  wire                        win_preempts;
  wire                        preemptable;
  wire                        abort_load;
  wire                        preempt;
  wire                        start;
  wire                        accepted;
  wire                        finished;
  wire                        abort_free;
  reg     [           NC-1:0] abort_set;
  reg     [         2*NC-1:0] abort_set_cause;
  reg     [           NC-1:0] blocked;
  reg     [           NC-1:0] search_set;
  reg                         pick_found;
  reg     [              2:0] pick_ch;

  integer                     c;

  assign cancel = ch_cancel | ~ch_active;
  assign job_ch = job_desc[`VRX_JOB_CH];

  // Slots
  genvar ch;
  generate
    for (ch = 0; ch < NC; ch = ch + 1) begin : g_slot
      vrx_sched_pair #(
          .RING_LEN(RING_LEN)
      ) u_pair (
          .clk         (clk),
          .rst_n       (rst_n),
          .write_en    (slot_write[ch]),
          .write_pair  (job_pair),
          .write_desc  (job_desc),
          .write_second(job_second),
          .write_count (write_count[ch*`VRX_INDEX_W+:`VRX_INDEX_W]),
          .tick        (tick_reg),
          .credits     (credit_reg),
          .cancel      (cancel[ch]),
          .dispatch    (slot_dispatch[ch]),
          .requeue     (slot_requeue[ch]),
          .retire      (slot_retire[ch]),
          .abandon     (slot_abandon[ch]),
          .desc        (slot_desc[ch*`VRX_JOB_W+:`VRX_JOB_W]),
          .busy        (slot_busy[ch]),
          .candidate   (slot_candidate[ch]),
          .deadline    (slot_deadline[ch*16+:16]),
          .preempted   (slot_preempted[ch]),
          .over        (slot_over[ch]),
          .queued_abort(slot_queued_abort[ch]),
          .queued_cause(slot_queued_cause[ch*2+:2]),
          .first_done  (slot_first_done[ch])
      );
    end
  endgenerate

  // New jobs
  always @* begin
    job_slot_free = 1'b0;
    slot_write = {NC{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      if (job_ch == c[2:0]) begin
        job_slot_free = ~slot_busy[c] & ~blocked[c] & ~cancel[c];
        slot_write[c] = job_valid & ~slot_busy[c] & ~blocked[c] & ~cancel[c];
      end
    end
  end

  assign job_ready = job_slot_free;

  // Base tick, values below 16 act as 16
  always @* begin
    tick_next = tick_reg;
    tick_count_next = tick_count_reg + 1'b1;
    if (tick_count_reg >= tick_last_reg) begin
      tick_count_next = 16'd0;
      tick_next = tick_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_reg <= 16'd0;
      tick_count_reg <= 16'd0;
      tick_last_reg <= TICK_MIN - 1'b1;
    end else begin
      tick_reg <= tick_next;
      tick_count_reg <= tick_count_next;
      tick_last_reg <= ((cfg_tick_cycles < TICK_MIN) ? TICK_MIN : cfg_tick_cycles) - 1'b1;
    end
  end

  // EDF tree
  assign run_type = disp_desc_reg[`VRX_JOB_TYPE];
  assign run_reserve = disp_desc_reg[`VRX_JOB_RESERVE];
  assign preemptable = run_valid_reg & (run_type == `VRX_TYPE_SEARCH) & ~run_preempted_reg &
      ((run_phase_reg == PHASE_LOAD) | ((run_phase_reg == PHASE_XFORM) & ~fft_xform_done));

  always @* begin
    leaf_valid = 8'd0;
    leaf_deadline = 128'd0;
    for (c = 0; c < NC; c = c + 1) begin
      leaf_valid[c] = slot_candidate[c] & (~preemptable |
          (slot_desc[c*`VRX_JOB_W+4+:3] == `VRX_TYPE_HEADER) |
          (slot_desc[c*`VRX_JOB_W+4+:3] == `VRX_TYPE_PAYLOAD));
      leaf_deadline[c*16+:16] = slot_deadline[c*16+:16];
    end
  end

  vrx_sched_edf u_edf (
      .clk          (clk),
      .rst_n        (rst_n),
      .leaf_valid   (leaf_valid),
      .leaf_deadline(leaf_deadline),
      .tag_in       (preemptable),
      .win_valid    (win_valid),
      .win_ch       (win_ch),
      .win_deadline (win_deadline),
      .tag_out      (win_restricted)
  );

  // Re-check the pick against the slots as they are now
  always @* begin
    win_candidate = 1'b0;
    win_desc = {`VRX_JOB_W{1'b0}};
    win_preempted = 1'b0;
    run_over = 1'b0;
    run_cancel = 1'b0;
    for (c = 0; c < NC; c = c + 1) begin
      if (win_ch == c[2:0]) begin
        win_candidate = slot_candidate[c];
        win_desc = slot_desc[c*`VRX_JOB_W+:`VRX_JOB_W];
        win_preempted = slot_preempted[c];
      end
      if (run_ch_reg == c[2:0]) begin
        run_over   = slot_over[c];
        run_cancel = cancel[c];
      end
    end
  end

  assign win_type = win_desc[`VRX_JOB_TYPE];
  assign win_lead = win_deadline - run_deadline_reg;
  assign win_preempts = ((win_type == `VRX_TYPE_HEADER) | (win_type == `VRX_TYPE_PAYLOAD)) &
      win_lead[15];

  // Decisions
  assign accepted = disp_valid_reg & disp_ready;
  assign abort_load = run_valid_reg & (run_phase_reg == PHASE_LOAD) & ~fft_load_done &
      (run_over | run_cancel);
  assign preempt = ~abort_load & preemptable & win_valid & win_candidate & win_preempts;
  assign start = ~run_valid_reg & disp_ready & win_valid & ~win_restricted & win_candidate;
  assign finished = run_valid_reg & (run_phase_reg == PHASE_READOUT) & fft_done;

  always @* begin
    run_valid_next = run_valid_reg;
    run_ch_next = run_ch_reg;
    run_phase_next = run_phase_reg;
    run_deadline_next = run_deadline_reg;
    run_preempted_next = run_preempted_reg;
    disp_valid_next = disp_valid_reg & ~disp_ready;
    fft_abort_next = 1'b0;

    if (start) begin
      run_valid_next = 1'b1;
      run_ch_next = win_ch;
      run_phase_next = PHASE_DISP;
      run_deadline_next = win_deadline;
      run_preempted_next = win_preempted;
      disp_valid_next = 1'b1;
    end else if (abort_load | preempt) begin
      run_valid_next = 1'b0;
      fft_abort_next = 1'b1;
    end else if (finished) begin
      run_valid_next = 1'b0;
    end else if (run_valid_reg) begin
      case (run_phase_reg)
        PHASE_DISP: if (accepted) run_phase_next = PHASE_LOAD;
        PHASE_LOAD: if (fft_load_done) run_phase_next = PHASE_XFORM;
        PHASE_XFORM: if (fft_xform_done) run_phase_next = PHASE_READOUT;
        default: run_phase_next = run_phase_reg;
      endcase
    end
  end

  always @* begin
    for (c = 0; c < NC; c = c + 1) begin
      slot_dispatch[c] = start & (win_ch == c[2:0]);
      slot_requeue[c]  = preempt & (run_ch_reg == c[2:0]);
      slot_retire[c]   = (abort_load | finished) & (run_ch_reg == c[2:0]);
      slot_abandon[c]  = abort_load & (run_ch_reg == c[2:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_valid_reg <= 1'b0;
      run_ch_reg <= 3'd0;
      run_phase_reg <= PHASE_DISP;
      run_deadline_reg <= 16'd0;
      run_preempted_reg <= 1'b0;
      disp_valid_reg <= 1'b0;
      fft_abort_reg <= 1'b0;
    end else begin
      run_valid_reg <= run_valid_next;
      run_ch_reg <= run_ch_next;
      run_phase_reg <= run_phase_next;
      run_deadline_reg <= run_deadline_next;
      run_preempted_reg <= run_preempted_next;
      disp_valid_reg <= disp_valid_next;
      fft_abort_reg <= fft_abort_next;
    end
  end

  always @(posedge clk) begin
    if (start) disp_desc_reg <= win_desc;
  end

  // Credits, with the reservation of an abandoned job handed back
  always @* begin
    credit_next = credit_reg + {{(CREDIT_W - 1) {1'b0}}, fifo_pop};
    if (credit_release_valid) credit_next = credit_next + {1'b0, credit_release_count};
    if (start) credit_next = credit_next - {1'b0, win_desc[`VRX_JOB_RESERVE]};
    if (abort_load | preempt) credit_next = credit_next + {1'b0, run_reserve};
  end

  always @(posedge clk) begin
    if (!rst_n) credit_reg <= CREDIT_RESET;
    else credit_reg <= credit_next;
  end

  // Abort queue
  always @* begin
    abort_set = slot_queued_abort;
    abort_set_cause = slot_queued_cause;
    search_set = {NC{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      if (abort_load && run_ch_reg == c[2:0]) begin
        abort_set[c] = 1'b1;
        abort_set_cause[c*2+:2] = run_cancel ? `VRX_ABORT_CANCEL : `VRX_ABORT_OVERWRITE;
      end
      search_set[c] = abort_set[c] & (slot_desc[c*`VRX_JOB_W+4+:3] == `VRX_TYPE_SEARCH);
    end
  end

  assign abort_free = ~abort_valid_reg | abort_ready;

  // Round robin, starting after the channel sent last
  always @* begin
    pick_found = 1'b0;
    pick_ch = 3'd0;
    for (c = NC - 1; c >= 0; c = c - 1) begin
      if (pending_reg[c]) begin
        pick_found = 1'b1;
        pick_ch = c[2:0];
      end
    end
    for (c = NC - 1; c >= 0; c = c - 1) begin
      if (pending_reg[c] && c[2:0] > abort_ch_reg) pick_ch = c[2:0];
    end
  end

  always @* begin
    pending_next = pending_reg | abort_set;
    pending_cause_next = pending_cause_reg;
    pending_gen_next = pending_gen_reg;
    pending_done_next = pending_done_reg;
    abort_valid_next = abort_valid_reg & ~abort_ready;
    abort_ch_next = abort_ch_reg;
    abort_gen_next = abort_gen_reg;
    abort_cause_next = abort_cause_reg;
    abort_done_next = abort_done_reg;

    for (c = 0; c < NC; c = c + 1) begin
      if (abort_set[c]) begin
        pending_cause_next[c*2+:2] = abort_set_cause[c*2+:2];
        pending_gen_next[c] = slot_desc[c*`VRX_JOB_W+`VRX_JOB_GEN];
        pending_done_next[c] = slot_first_done[c];
      end
    end

    if (abort_free && pick_found) begin
      abort_valid_next = 1'b1;
      abort_ch_next = pick_ch;
      for (c = 0; c < NC; c = c + 1) begin
        if (pick_ch == c[2:0]) begin
          abort_gen_next   = pending_gen_reg[c];
          abort_cause_next = pending_cause_reg[c*2+:2];
          abort_done_next  = pending_done_reg[c];
          pending_next[c]  = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {NC{1'b0}};
      pending_cause_reg <= {(2 * NC) {1'b0}};
      pending_gen_reg <= {NC{1'b0}};
      pending_done_reg <= {NC{1'b0}};
      abort_valid_reg <= 1'b0;
      abort_ch_reg <= 3'd0;
      abort_gen_reg <= 1'b0;
      abort_cause_reg <= 2'd0;
      abort_done_reg <= 1'b0;
    end else begin
      pending_reg <= pending_next;
      pending_cause_reg <= pending_cause_next;
      pending_gen_reg <= pending_gen_next;
      pending_done_reg <= pending_done_next;
      abort_valid_reg <= abort_valid_next;
      abort_ch_reg <= abort_ch_next;
      abort_gen_reg <= abort_gen_next;
      abort_cause_reg <= abort_cause_next;
      abort_done_reg <= abort_done_next;
    end
  end

  // A channel with an abort on its way takes no new job
  always @* begin
    for (c = 0; c < NC; c = c + 1) begin
      blocked[c] = pending_reg[c] | (abort_valid_reg & (abort_ch_reg == c[2:0]));
    end
  end

  // Events
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_search_skip_reg <= {NC{1'b0}};
      ev_overflow_reg <= {NC{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        ev_search_skip_reg[c] <= search_set[c] & (abort_set_cause[c*2+:2] == `VRX_ABORT_OVERWRITE);
        ev_overflow_reg[c] <= abort_set[c] & (abort_set_cause[c*2+:2] == `VRX_ABORT_OVERWRITE);
      end
    end
  end

  assign disp_valid = disp_valid_reg;
  assign disp_desc = disp_desc_reg;
  assign fft_abort = fft_abort_reg;
  assign abort_valid = abort_valid_reg;
  assign abort_ch = abort_ch_reg;
  assign abort_gen = abort_gen_reg;
  assign abort_cause = abort_cause_reg;
  assign abort_first_done = abort_done_reg;
  assign ev_search_skip = ev_search_skip_reg;
  assign ev_overflow = ev_overflow_reg;
  assign fft_owned = run_valid_reg;

endmodule

// Shared receive machine of vrx_sync. It takes one event at a time (an enable
// change, a peak, symbol or abort record), copies that channel's context from
// the store into a working word and hands records to the step unit of the
// channel's state. The unit's plan then gives the channel's next window, which
// is written to vrx_sched as a job after any burst the plan asks for. A paired
// plan adds the window after it to the same transfer, and the record of the
// first window of a pair only updates the context. An abort record that arrives
// before the record of a finished first window is held until that record.
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_control #(
    parameter NUM_CHANNELS = 8,
    parameter MAX_SF       = 12
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    abort_valid,
    output wire                    abort_ready,
    input  wire [             2:0] abort_ch,
    input  wire                    abort_gen,
    input  wire [             1:0] abort_cause,
    input  wire                    abort_first_done,
    input  wire                    pk_valid,
    output wire                    pk_ready,
    input  wire [   `VRX_PK_W-1:0] pk_record,
    input  wire                    of_valid,
    output wire                    of_ready,
    input  wire [   `VRX_OF_W-1:0] of_record,
    output wire                    job_valid,
    input  wire                    job_ready,
    output wire [  `VRX_JOB_W-1:0] job_desc,
    output wire                    job_pair,
    output wire [  `VRX_JOB_W-1:0] job_second,
    input  wire [NUM_CHANNELS-1:0] off_pending,
    input  wire [NUM_CHANNELS-1:0] on_pending,
    input  wire [  `VRX_CTX_W-1:0] fresh_work,
    input  wire [             2:0] sel_cap_k,
    input  wire [            11:0] sel_cap_thr,
    input  wire [            63:0] sel_cap_timestamp,
    input  wire [            23:0] sel_cap_index,
    input  wire [  `VRX_CTX_W-1:0] load_work,
    input  wire                    load_active,
    input  wire                    load_cancel,
    input  wire                    load_outstanding,
    input  wire                    load_paired,
    input  wire                    load_gen,
    input  wire                    load_held,
    input  wire [             1:0] load_held_cause,
    output wire [             2:0] sel,
    output reg                     activate,
    output wire                    store,
    output wire                    store_off,
    output wire [  `VRX_CTX_W-1:0] work,
    output wire                    active,
    output wire                    cancel,
    output wire                    outstanding,
    output wire                    paired,
    output wire                    gen,
    output wire                    held,
    output wire [             1:0] held_cause,
    output wire [ `VRX_PLAN_W-1:0] plan,
    output reg                     burst_valid,
    input  wire                    burst_ready
);

  localparam NC = NUM_CHANNELS;
  localparam CTX_W = `VRX_CTX_W;
  localparam PLAN_W = `VRX_PLAN_W;
  localparam IDX_W = `VRX_INDEX_W;
  localparam SLOT_W = `VRX_SLOT_W;
  localparam BIN_W = `VRX_FFT_AW;
  localparam EXP_W = `VRX_FFT_EXP_W;
  localparam POWER_W = `VRX_POWER_W;
  localparam TOTAL_W = `VRX_TOTAL_W;
  localparam FRAC_W = `VRX_PK_FRAC_W;
  localparam DIST_W = 15;
  localparam SENT_W = 11;

  localparam RING_LOG2 = (MAX_SF > 9) ? MAX_SF : 9;
  localparam [31:0] RING_LEN_FULL = 32'd3 << (RING_LOG2 - 1);
  localparam [SLOT_W+2:0] RING_LEN = RING_LEN_FULL[SLOT_W+2:0];
  localparam [31:0] NC_FULL = NUM_CHANNELS;
  localparam [3:0] NC_LIMIT = NC_FULL[3:0];

  // Shared machine steps
  localparam [3:0] P_IDLE = 4'd0;
  localparam [3:0] P_LOAD = 4'd1;
  localparam [3:0] P_CHECK = 4'd2;
  localparam [3:0] P_UNIT = 4'd3;
  localparam [3:0] P_ABORT = 4'd4;
  localparam [3:0] P_CLOSE = 4'd5;
  localparam [3:0] P_ADV_SUM = 4'd6;
  localparam [3:0] P_ADV_WRAP = 4'd7;
  localparam [3:0] P_BURST = 4'd8;
  localparam [3:0] P_JOB_PREP = 4'd9;
  localparam [3:0] P_JOB = 4'd10;
  localparam [3:0] P_STORE = 4'd11;
  localparam [3:0] P_PAIR_SUM = 4'd12;
  localparam [3:0] P_PAIR_PREP = 4'd13;

  // Event kinds
  localparam [2:0] EV_ON = 3'd0;
  localparam [2:0] EV_OFF = 3'd1;
  localparam [2:0] EV_ABORT = 3'd2;
  localparam [2:0] EV_PEAK = 3'd3;
  localparam [2:0] EV_SYMBOL = 3'd4;

  reg [3:0] proc_reg;
  reg [3:0] proc_next;
  reg [2:0] event_reg;
  reg [2:0] event_next;
  reg [2:0] sel_reg;
  reg [2:0] sel_next;

  // Peak record being processed: OTHER, GROUP, EARLY, FRAC, BIN, PAR, EXP, P_PEAK and TOTAL
  localparam OTHER_W = `VRX_PK_OTHER_W;
  localparam GROUP_W = `VRX_PK_GROUP_W;
  localparam EARLY_W = `VRX_PK_EARLY_W;
  localparam REC_W = OTHER_W + GROUP_W + EARLY_W + FRAC_W + BIN_W + 1 + EXP_W + POWER_W + TOTAL_W;
  reg [REC_W-1:0] rec_reg;
  reg [REC_W-1:0] rec_next;
  reg rec_gen_reg;
  reg rec_gen_next;
  reg [1:0] rec_cause_reg;
  reg [1:0] rec_cause_next;
  reg rec_done_reg;
  reg rec_done_next;
  reg [2:0] rec_type_reg;
  reg [2:0] rec_type_next;

  // Symbol record being processed: FINE and DRIFT
  reg [15:0] rec_fine_reg;
  reg [15:0] rec_fine_next;
  reg [15:0] rec_drift_reg;
  reg [15:0] rec_drift_next;

  // Working copy of the channel
  reg [CTX_W-1:0] work_reg;
  reg [CTX_W-1:0] work_next;
  reg cur_active_reg;
  reg cur_active_next;
  reg cur_cancel_reg;
  reg cur_cancel_next;
  reg cur_outstanding_reg;
  reg cur_outstanding_next;
  reg cur_paired_reg;
  reg cur_paired_next;
  reg first_record_reg;
  reg first_record_next;
  reg cur_gen_reg;
  reg cur_gen_next;
  reg cur_held_reg;
  reg cur_held_next;
  reg [1:0] cur_held_cause_reg;
  reg [1:0] cur_held_cause_next;

  // Plan of the next job
  reg [PLAN_W-1:0] plan_reg;
  reg [PLAN_W-1:0] plan_next;
  reg has_job_reg;
  reg has_job_next;
  reg [IDX_W:0] sum_index_reg;
  reg [IDX_W:0] sum_index_next;
  reg [SLOT_W+2:0] sum_slot_reg;
  reg [SLOT_W+2:0] sum_slot_next;
  reg [`VRX_JOB_W-1:0] job_desc_reg;
  reg [`VRX_JOB_W-1:0] job_desc_next;
  reg [`VRX_JOB_W-1:0] job_second_reg;
  reg [`VRX_JOB_W-1:0] job_second_next;
  reg second_reg;
  reg second_next;
  reg [31:0] phase_nine_reg;
  reg [31:0] phase_nine_next;

  reg start_step;

  function [2:0] lowest;
    input [NC-1:0] bits;
    integer i;
    begin
      lowest = 3'd0;
      for (i = NC - 1; i >= 0; i = i - 1) begin
        if (bits[i]) lowest = i[2:0];
      end
    end
  endfunction

  // Record fields. The neighbour powers are used by vrx_peak alone, and the
  // record type, mode and size repeat what the channel context already holds.
  wire [2:0] pk_ch = pk_record[`VRX_PK_CH];
  wire [REC_W-1:0] pk_fields = {
    pk_record[`VRX_PK_OTHER],
    pk_record[`VRX_PK_GROUP],
    pk_record[`VRX_PK_EARLY],
    pk_record[`VRX_PK_FRAC],
    pk_record[`VRX_PK_BIN],
    pk_record[`VRX_PK_PAR],
    pk_record[`VRX_PK_EXP],
    pk_record[`VRX_PK_P_PEAK],
    pk_record[`VRX_PK_TOTAL]
  };
  wire [OTHER_W-1:0] rec_other;
  wire [GROUP_W-1:0] rec_group;
  wire [EARLY_W-1:0] rec_early;
  wire [FRAC_W-1:0] rec_frac;
  wire [BIN_W-1:0] rec_bin;
  wire rec_par;
  wire [EXP_W-1:0] rec_exp;
  wire [POWER_W-1:0] rec_peak;
  wire [TOTAL_W-1:0] rec_total;
  assign {rec_other, rec_group, rec_early, rec_frac, rec_bin, rec_par, rec_exp, rec_peak, rec_total} = rec_reg;
  wire [2:0] of_ch = of_record[`VRX_OF_CH];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`VRX_PK_W-1:0] pk_unused = pk_record;
  wire [`VRX_OF_W-1:0] of_unused = of_record;
  /* verilator lint_on UNUSEDSIGNAL */

  wire record_open = (proc_reg == P_IDLE) & ~|off_pending & ~|on_pending;

  // Working fields
  wire [3:0] cur_sf = work_reg[`VRX_CTX_SF];
  wire [IDX_W-1:0] cur_start = work_reg[`VRX_CTX_START];
  wire [SLOT_W-1:0] cur_slot = work_reg[`VRX_CTX_SLOT];
  wire [SENT_W-1:0] cur_sent = work_reg[`VRX_CTX_SENT];
  wire [31:0] cur_sequence = work_reg[`VRX_CTX_SEQUENCE];
  wire cur_reserved = work_reg[`VRX_CTX_RESERVED];
  wire cur_open = work_reg[`VRX_CTX_OPEN];
  wire [2:0] cur_state = work_reg[`VRX_CTX_STATE];

  wire [DIST_W-1:0] plan_dist = plan_reg[`VRX_PLAN_DIST];
  wire [1:0] burst_type = plan_reg[`VRX_PLAN_BURST_TYPE];

  wire [12:0] n_value = 13'd1 << cur_sf;
  wire [DIST_W-1:0] n_dist = {{(DIST_W - 13) {1'b0}}, n_value};
  wire [1:0] m_code = work_reg[`VRX_CTX_HDR_LSB+2+:2];
  wire [9:0] nsym_m1 = work_reg[`VRX_CTX_HDR_LSB+4+:10];
  wire [8:0] m_value = 9'd64 << m_code;
  wire [DIST_W-1:0] m_dist = {{(DIST_W - 9) {1'b0}}, m_value};

  // Second window of a pair: D1 N/4 after E1, a training window 9M/8 after the
  // first, with the generator phase advanced by nu 9M/8
  wire plan_pair = plan_reg[`VRX_PLAN_PAIR];
  wire pair_training = plan_reg[`VRX_PLAN_TYPE] == `VRX_TYPE_TRAINING;
  wire [DIST_W-1:0] pair_dist = pair_training ?
      m_dist + {{(DIST_W - 6) {1'b0}}, m_value[8:3]} : {2'b00, n_dist[DIST_W-1:2]};
  wire [31:0] first_freq = job_desc_reg[`VRX_JOB_FREQ];
  wire [31:0] cur_phase = work_reg[`VRX_CTX_PHASE];

  // Type of the job the channel's state waits for
  reg [2:0] state_type;
  always @(*) begin
    case (cur_state)
      `VRX_STATE_SEARCH: state_type = `VRX_TYPE_SEARCH;
      `VRX_STATE_HEADER: state_type = `VRX_TYPE_HEADER;
      `VRX_STATE_TRAINING: state_type = `VRX_TYPE_TRAINING;
      `VRX_STATE_PAYLOAD: state_type = `VRX_TYPE_PAYLOAD;
      default: state_type = `VRX_TYPE_SYNC;
    endcase
  end

  // Next job and the frequency word of the offset
  wire [`VRX_JOB_W-1:0] job_word;
  wire [31:0] nu;

  vrx_sync_job u_job (
      .ch  (sel_reg),
      .gen (cur_gen_reg),
      .work(work_reg),
      .plan(plan_reg),
      .desc(job_word),
      .nu  (nu)
  );

  // Window advance, index modulo INDEX_MOD and slot modulo RING_LEN
  wire [SLOT_W+2:0] slot_less_one = sum_slot_reg - RING_LEN;
  wire [SLOT_W+2:0] slot_less_two = sum_slot_reg - {RING_LEN[SLOT_W+1:0], 1'b0};
  wire [SLOT_W-1:0] slot_plus_one = sum_slot_reg[SLOT_W-1:0] + RING_LEN[SLOT_W-1:0];
  wire index_wraps = sum_index_reg[IDX_W-1] & sum_index_reg[IDX_W-2];

  // A backward step of less than 2^30 borrows from 11 in the top two bits, and
  // adding INDEX_MOD turns them into 10
  wire plan_back = plan_reg[`VRX_PLAN_BACK];
  wire index_borrows = plan_back & sum_index_reg[IDX_W];
  wire slot_borrows = plan_back & sum_slot_reg[SLOT_W+2];

  // Step units
  wire step_write;
  wire step_done;
  wire [CTX_W-1:0] step_work;
  wire [PLAN_W-1:0] step_plan;

  vrx_sync_steps u_steps (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start_step),
      .symbol       (event_reg == EV_SYMBOL),
      .work_in      (work_reg),
      .rec_bin      (rec_bin),
      .rec_frac     (rec_frac),
      .rec_group    (rec_group),
      .rec_early    (rec_early),
      .rec_other    (rec_other),
      .rec_par      (rec_par),
      .rec_exp      (rec_exp),
      .rec_peak     (rec_peak),
      .rec_total    (rec_total),
      .cap_timestamp(sel_cap_timestamp),
      .cap_index    (sel_cap_index),
      .cfg_cap_k    (sel_cap_k),
      .cfg_cap_thr  (sel_cap_thr),
      .nu           (nu),
      .rec_fine     (rec_fine_reg),
      .rec_drift    (rec_drift_reg),
      .work_write   (step_write),
      .work_out     (step_work),
      .done         (step_done),
      .plan_out     (step_plan)
  );

  always @(*) begin
    proc_next = proc_reg;
    event_next = event_reg;
    sel_next = sel_reg;
    rec_next = rec_reg;
    rec_gen_next = rec_gen_reg;
    rec_cause_next = rec_cause_reg;
    rec_done_next = rec_done_reg;
    rec_type_next = rec_type_reg;
    rec_fine_next = rec_fine_reg;
    rec_drift_next = rec_drift_reg;
    work_next = work_reg;
    cur_active_next = cur_active_reg;
    cur_cancel_next = cur_cancel_reg;
    cur_outstanding_next = cur_outstanding_reg;
    cur_paired_next = cur_paired_reg;
    first_record_next = first_record_reg;
    cur_gen_next = cur_gen_reg;
    cur_held_next = cur_held_reg;
    cur_held_cause_next = cur_held_cause_reg;
    plan_next = plan_reg;
    has_job_next = has_job_reg;
    sum_index_next = sum_index_reg;
    sum_slot_next = sum_slot_reg;
    job_desc_next = job_desc_reg;
    job_second_next = job_second_reg;
    second_next = second_reg;
    phase_nine_next = phase_nine_reg;
    activate = 1'b0;
    start_step = 1'b0;
    burst_valid = 1'b0;

    case (proc_reg)

      // Pick the next event: enable changes first, then records
      P_IDLE: begin
        rec_gen_next = 1'b0;
        if (|off_pending) begin
          sel_next   = lowest(off_pending);
          event_next = EV_OFF;
          proc_next  = P_LOAD;
        end else if (|on_pending) begin
          sel_next   = lowest(on_pending);
          event_next = EV_ON;
          proc_next  = P_LOAD;
        end else if (abort_valid) begin
          sel_next = abort_ch;
          event_next = EV_ABORT;
          rec_gen_next = abort_gen;
          rec_cause_next = abort_cause;
          rec_done_next = abort_first_done;
          if ({1'b0, abort_ch} < NC_LIMIT) proc_next = P_LOAD;
        end else if (pk_valid) begin
          sel_next = pk_ch;
          event_next = EV_PEAK;
          rec_gen_next = pk_record[`VRX_PK_GEN];
          rec_type_next = pk_record[`VRX_PK_TYPE];
          rec_next = pk_fields;
          if ({1'b0, pk_ch} < NC_LIMIT) proc_next = P_LOAD;
        end else if (of_valid) begin
          sel_next = of_ch;
          event_next = EV_SYMBOL;
          rec_gen_next = of_record[`VRX_OF_GEN];
          rec_type_next = of_record[`VRX_OF_TYPE];
          rec_fine_next = of_record[`VRX_OF_FINE];
          rec_drift_next = of_record[`VRX_OF_DRIFT];
          if ({1'b0, of_ch} < NC_LIMIT) proc_next = P_LOAD;
        end
      end

      P_LOAD: begin
        work_next = load_work;
        cur_active_next = load_active;
        cur_cancel_next = load_cancel;
        cur_outstanding_next = load_outstanding;
        cur_paired_next = load_paired;
        cur_gen_next = load_gen;
        cur_held_next = load_held;
        cur_held_cause_next = load_held_cause;
        plan_next = {PLAN_W{1'b0}};
        has_job_next = 1'b0;
        first_record_next = 1'b0;
        second_next = 1'b0;
        proc_next = P_CHECK;
      end

      P_CHECK: begin
        case (event_reg)

          // Enable: the channel starts afresh on a new generation. Out-of-range
          // mode fields act as the nearest legal value.
          EV_ON: begin
            work_next = fresh_work;
            cur_active_next = 1'b1;
            cur_cancel_next = 1'b0;
            cur_gen_next = ~cur_gen_reg;
            cur_held_next = 1'b0;
            activate = 1'b1;
            plan_next[`VRX_PLAN_TYPE] = `VRX_TYPE_SEARCH;
            plan_next[`VRX_PLAN_MODE] = `VRX_MODE_UP;
            has_job_next = 1'b1;
            proc_next = P_JOB_PREP;
          end

          // Disable: wait for the outstanding job to retire, or close now
          EV_OFF: begin
            if (cur_outstanding_reg) begin
              cur_cancel_next = 1'b1;
              proc_next = P_STORE;
            end else begin
              proc_next = P_CLOSE;
            end
          end

          default: begin
            if (!cur_active_reg || !cur_outstanding_reg || (cur_gen_reg != rec_gen_reg) ||
                (event_reg == EV_PEAK && cur_state >= `VRX_STATE_TRAINING) ||
                (event_reg == EV_SYMBOL && cur_state < `VRX_STATE_TRAINING) ||
                (event_reg != EV_ABORT && rec_type_reg != state_type)) begin
              proc_next = P_IDLE;
            end else if (cur_paired_reg && event_reg == EV_ABORT && rec_done_reg) begin
              // Hold the abort until the record of the finished first window
              // has come, so that no record of the pair is left in flight
              cur_held_next = 1'b1;
              cur_held_cause_next = rec_cause_reg;
              proc_next = P_STORE;
            end else if (cur_paired_reg && event_reg != EV_ABORT) begin
              // First record of a pair, the second window is still out
              cur_paired_next = 1'b0;
              if (cur_held_reg) begin
                cur_outstanding_next = 1'b0;
                cur_held_next = 1'b0;
                rec_cause_next = cur_held_cause_reg;
                proc_next = cur_cancel_reg ? P_CLOSE : P_ABORT;
              end else if (cur_cancel_reg) begin
                proc_next = P_STORE;
              end else begin
                first_record_next = 1'b1;
                start_step = 1'b1;
                proc_next = P_UNIT;
              end
            end else begin
              cur_outstanding_next = 1'b0;
              cur_paired_next = 1'b0;
              if (cur_cancel_reg) begin
                // A job that finished its burst still counts as sent, and a
                // finished first header job holds the packet reservation
                if (event_reg == EV_SYMBOL && cur_state == `VRX_STATE_PAYLOAD)
                  work_next[`VRX_CTX_SENT] = cur_sent + 1'b1;
                if (event_reg == EV_PEAK && cur_state == `VRX_STATE_HEADER)
                  work_next[`VRX_CTX_RESERVED] = 1'b1;
                proc_next = P_CLOSE;
              end else if (event_reg == EV_ABORT) begin
                proc_next = P_ABORT;
              end else begin
                start_step = 1'b1;
                proc_next  = P_UNIT;
              end
            end
          end
        endcase
      end

      P_UNIT: begin
        if (step_write) work_next = step_work;
        if (step_done && first_record_reg) begin
          // The phase and the window of the second are already in the context
          work_next[`VRX_CTX_PHASE] = cur_phase;
          proc_next = P_STORE;
        end else if (step_done) begin
          plan_next = step_plan;
          proc_next = P_ADV_SUM;
        end
      end

      // A job ended without a result, search restarts after the lost window
      P_ABORT: begin
        if (cur_open) begin
          plan_next[`VRX_PLAN_END_STATUS] = (rec_cause_reg == `VRX_ABORT_OVERRUN) ?
              `VRX_END_OVERRUN : `VRX_END_OVERFLOW;
          plan_next[`VRX_PLAN_BURST] = 1'b1;
          plan_next[`VRX_PLAN_BURST_TYPE] = `VRX_BURST_END;
          plan_next[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_PACKET_END] = 1'b1;
          plan_next[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_END_OVERRUN] =
              (rec_cause_reg == `VRX_ABORT_OVERRUN);
          plan_next[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_END_OVERFLOW] =
              (rec_cause_reg != `VRX_ABORT_OVERRUN);
          plan_next[`VRX_PLAN_DIST] = m_dist;
          work_next[`VRX_CTX_OPEN] = 1'b0;
          work_next[`VRX_CTX_PHASE] = 32'd0;
        end else begin
          plan_next[`VRX_PLAN_RELEASE] = cur_reserved;
          plan_next[`VRX_PLAN_DIST] = n_dist;
          work_next[`VRX_CTX_RESERVED] = 1'b0;
        end
        work_next[`VRX_CTX_STATE] = `VRX_STATE_SEARCH;
        work_next[`VRX_CTX_COUNT] = 4'd0;
        plan_next[`VRX_PLAN_TYPE] = `VRX_TYPE_SEARCH;
        plan_next[`VRX_PLAN_MODE] = `VRX_MODE_UP;
        proc_next = P_ADV_SUM;
      end

      // Disable completes once nothing is outstanding
      P_CLOSE: begin
        if (cur_open) begin
          plan_next[`VRX_PLAN_END_STATUS] = (cur_state == `VRX_STATE_PAYLOAD &&
                                             cur_sent == {1'b0, nsym_m1} + 1'b1) ?
              `VRX_END_OK : `VRX_END_DISABLED;
          plan_next[`VRX_PLAN_BURST] = 1'b1;
          plan_next[`VRX_PLAN_BURST_TYPE] = `VRX_BURST_END;
          plan_next[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_PACKET_END] = 1'b1;
          work_next[`VRX_CTX_OPEN] = 1'b0;
        end
        plan_next[`VRX_PLAN_RELEASE] = cur_reserved;
        work_next[`VRX_CTX_RESERVED] = 1'b0;
        work_next[`VRX_CTX_STATE] = `VRX_STATE_IDLE;
        cur_active_next = 1'b0;
        cur_cancel_next = 1'b0;
        proc_next = P_BURST;
      end

      P_ADV_SUM: begin
        if (plan_back) begin
          sum_index_next = {1'b0, cur_start} - {{(IDX_W + 1 - DIST_W) {1'b0}}, plan_dist};
          sum_slot_next  = {3'd0, cur_slot} - {1'b0, plan_dist};
        end else begin
          sum_index_next = {1'b0, cur_start} + {{(IDX_W + 1 - DIST_W) {1'b0}}, plan_dist};
          sum_slot_next  = {3'd0, cur_slot} + {1'b0, plan_dist};
        end
        has_job_next = 1'b1;
        proc_next = P_ADV_WRAP;
      end

      P_ADV_WRAP: begin
        if (index_borrows) work_next[`VRX_CTX_START] = {2'b10, sum_index_reg[IDX_W-3:0]};
        else if (index_wraps) work_next[`VRX_CTX_START] = {2'b00, sum_index_reg[IDX_W-3:0]};
        else work_next[`VRX_CTX_START] = sum_index_reg[IDX_W-1:0];
        if (slot_borrows) work_next[`VRX_CTX_SLOT] = slot_plus_one;
        else if (!slot_less_two[SLOT_W+2]) work_next[`VRX_CTX_SLOT] = slot_less_two[SLOT_W-1:0];
        else if (!slot_less_one[SLOT_W+2]) work_next[`VRX_CTX_SLOT] = slot_less_one[SLOT_W-1:0];
        else work_next[`VRX_CTX_SLOT] = sum_slot_reg[SLOT_W-1:0];
        if (second_reg && pair_training)
          work_next[`VRX_CTX_PHASE] = cur_phase + (phase_nine_reg << (3'd3 + {1'b0, m_code}));
        proc_next = second_reg ? P_PAIR_PREP : P_BURST;
      end

      P_BURST: begin
        if (!plan_reg[`VRX_PLAN_BURST]) begin
          proc_next = has_job_reg ? P_JOB_PREP : P_STORE;
        end else begin
          burst_valid = 1'b1;
          if (burst_ready) begin
            plan_next[`VRX_PLAN_BURST] = 1'b0;
            if (burst_type == `VRX_BURST_END) work_next[`VRX_CTX_SEQUENCE] = cur_sequence + 32'd1;
            proc_next = has_job_reg ? P_JOB_PREP : P_STORE;
          end
        end
      end

      P_JOB_PREP: begin
        job_desc_next = job_word;
        proc_next = plan_pair ? P_PAIR_SUM : P_JOB;
      end

      // Second window of a pair, moved forward from the first
      P_PAIR_SUM: begin
        sum_index_next = {1'b0, cur_start} + {{(IDX_W + 1 - DIST_W) {1'b0}}, pair_dist};
        sum_slot_next = {3'd0, cur_slot} + {1'b0, pair_dist};
        phase_nine_next = {first_freq[28:0], 3'd0} + first_freq;
        plan_next[`VRX_PLAN_BACK] = 1'b0;
        plan_next[`VRX_PLAN_TRAIN] = plan_reg[`VRX_PLAN_TRAIN] + 2'd1;
        second_next = 1'b1;
        proc_next = P_ADV_WRAP;
      end

      P_PAIR_PREP: begin
        job_second_next = job_word;
        proc_next = P_JOB;
      end

      P_JOB: begin
        if (job_ready) begin
          cur_outstanding_next = 1'b1;
          cur_paired_next = plan_pair;
          proc_next = P_STORE;
        end
      end

      P_STORE: proc_next = P_IDLE;

      default: proc_next = P_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      proc_reg <= P_IDLE;
      event_reg <= EV_ON;
      sel_reg <= 3'd0;
      rec_reg <= {REC_W{1'b0}};
      rec_gen_reg <= 1'b0;
      rec_cause_reg <= 2'd0;
      rec_done_reg <= 1'b0;
      rec_type_reg <= 3'd0;
      rec_fine_reg <= 16'd0;
      rec_drift_reg <= 16'd0;
      work_reg <= {CTX_W{1'b0}};
      cur_active_reg <= 1'b0;
      cur_cancel_reg <= 1'b0;
      cur_outstanding_reg <= 1'b0;
      cur_paired_reg <= 1'b0;
      first_record_reg <= 1'b0;
      cur_gen_reg <= 1'b0;
      cur_held_reg <= 1'b0;
      cur_held_cause_reg <= 2'd0;
      plan_reg <= {PLAN_W{1'b0}};
      has_job_reg <= 1'b0;
      sum_index_reg <= {(IDX_W + 1) {1'b0}};
      sum_slot_reg <= {(SLOT_W + 3) {1'b0}};
      job_desc_reg <= {`VRX_JOB_W{1'b0}};
      job_second_reg <= {`VRX_JOB_W{1'b0}};
      second_reg <= 1'b0;
      phase_nine_reg <= 32'd0;
    end else begin
      proc_reg <= proc_next;
      event_reg <= event_next;
      sel_reg <= sel_next;
      rec_reg <= rec_next;
      rec_gen_reg <= rec_gen_next;
      rec_cause_reg <= rec_cause_next;
      rec_done_reg <= rec_done_next;
      rec_type_reg <= rec_type_next;
      rec_fine_reg <= rec_fine_next;
      rec_drift_reg <= rec_drift_next;
      work_reg <= work_next;
      cur_active_reg <= cur_active_next;
      cur_cancel_reg <= cur_cancel_next;
      cur_outstanding_reg <= cur_outstanding_next;
      cur_paired_reg <= cur_paired_next;
      first_record_reg <= first_record_next;
      cur_gen_reg <= cur_gen_next;
      cur_held_reg <= cur_held_next;
      cur_held_cause_reg <= cur_held_cause_next;
      plan_reg <= plan_next;
      has_job_reg <= has_job_next;
      sum_index_reg <= sum_index_next;
      sum_slot_reg <= sum_slot_next;
      job_desc_reg <= job_desc_next;
      job_second_reg <= job_second_next;
      second_reg <= second_next;
      phase_nine_reg <= phase_nine_next;
    end
  end

  assign abort_ready = record_open;
  assign pk_ready = record_open & ~abort_valid;
  assign of_ready = record_open & ~abort_valid & ~pk_valid;

  assign job_valid = (proc_reg == P_JOB);
  assign job_desc = job_desc_reg;
  assign job_pair = (proc_reg == P_JOB) & plan_pair;
  assign job_second = job_second_reg;

  // Working copy and its write-back
  assign store = (proc_reg == P_STORE);
  assign store_off = store && event_reg == EV_OFF;
  assign sel = sel_reg;
  assign work = work_reg;
  assign active = cur_active_reg;
  assign cancel = cur_cancel_reg;
  assign outstanding = cur_outstanding_reg;
  assign paired = cur_paired_reg;
  assign gen = cur_gen_reg;
  assign held = cur_held_reg;
  assign held_cause = cur_held_cause_reg;
  assign plan = plan_reg;

endmodule

// Channel receive sequencer. Each channel keeps its context in vrx_sync_store,
// and one shared machine takes one event at a time (an enable change, a peak,
// symbol or abort record), copies that channel's context into a working word
// and hands records to the step unit of the channel's state. The unit's plan
// then gives the channel's next window, which is written to vrx_sched as a job,
// and metadata and end status leave as bursts on m_ctl.
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync #(
    parameter        NUM_CHANNELS = 8,
    parameter        MAX_SF       = 12,
    parameter [31:0] INDEX_START  = 32'd0
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [   NUM_CHANNELS-1:0] cfg_enable,
    input  wire [   NUM_CHANNELS-1:0] cfg_eq_capture,
    input  wire [ 4*NUM_CHANNELS-1:0] cfg_sf,
    input  wire [ 2*NUM_CHANNELS-1:0] cfg_bw,
    input  wire [ 2*NUM_CHANNELS-1:0] cfg_det_log2k,
    input  wire [ 3*NUM_CHANNELS-1:0] cfg_cap_k,
    input  wire [12*NUM_CHANNELS-1:0] cfg_cap_thr,
    input  wire [12*NUM_CHANNELS-1:0] cfg_s1,
    input  wire [12*NUM_CHANNELS-1:0] cfg_s2,
    input  wire [ 5*NUM_CHANNELS-1:0] cfg_llr_shift,
    output wire [   NUM_CHANNELS-1:0] ch_active,
    output wire [   NUM_CHANNELS-1:0] ch_pending,
    output wire [ 3*NUM_CHANNELS-1:0] ch_state,
    output wire                       job_valid,
    input  wire                       job_ready,
    output wire [     `VRX_JOB_W-1:0] job_desc,
    output wire [   NUM_CHANNELS-1:0] ch_cancel,
    input  wire                       abort_valid,
    output wire                       abort_ready,
    input  wire [                2:0] abort_ch,
    input  wire                       abort_gen,
    input  wire [                1:0] abort_cause,
    output wire                       credit_release_valid,
    output wire [                7:0] credit_release_count,
    input  wire                       pk_valid,
    output wire                       pk_ready,
    input  wire [      `VRX_PK_W-1:0] pk_record,
    input  wire                       of_valid,
    output wire                       of_ready,
    input  wire [      `VRX_OF_W-1:0] of_record,
    input  wire [64*NUM_CHANNELS-1:0] cap_timestamp,
    input  wire [32*NUM_CHANNELS-1:0] cap_index,
    output wire                       m_ctl_valid,
    input  wire                       m_ctl_ready,
    output wire [               63:0] m_ctl_data,
    output wire                       m_ctl_last,
    output wire [                2:0] m_ctl_ch,
    output wire [                1:0] m_ctl_type,
    output wire [   NUM_CHANNELS-1:0] ev_detect,
    output wire [   NUM_CHANNELS-1:0] ev_sync_fail,
    output wire [   NUM_CHANNELS-1:0] ev_header_error,
    output wire [   NUM_CHANNELS-1:0] ev_packet,
    output wire [   NUM_CHANNELS-1:0] ev_capture,
    output wire [   NUM_CHANNELS-1:0] ev_end_overflow,
    output wire [   NUM_CHANNELS-1:0] ev_end_overrun,
    output wire [   NUM_CHANNELS-1:0] ev_packet_end,
    output wire                       st_valid,
    output wire [                2:0] st_ch,
    output wire [               25:0] st_header,
    output wire [               19:0] st_freq,
    output wire [               19:0] st_time,
    output wire [               15:0] st_rssi,
    output wire [               15:0] st_snr,
    output wire                       st_end_valid,
    output wire [                2:0] st_end_ch,
    output wire [                7:0] st_end_status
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
  localparam DIST_W = 15;
  localparam OFF_W = 13;
  localparam SENT_W = 11;

  localparam RING_LOG2 = (MAX_SF > 9) ? MAX_SF : 9;
  localparam [31:0] RING_LEN_FULL = 32'd3 << (RING_LOG2 - 1);
  localparam [31:0] START_SLOT_FULL = INDEX_START % RING_LEN_FULL;
  localparam [SLOT_W-1:0] START_SLOT = START_SLOT_FULL[SLOT_W-1:0];
  localparam [SLOT_W+2:0] RING_LEN = RING_LEN_FULL[SLOT_W+2:0];
  localparam [3:0] SF_MIN = 4'd7;
  localparam [31:0] MAX_SF_FULL = MAX_SF;
  localparam [3:0] SF_MAX = MAX_SF_FULL[3:0];
  localparam [31:0] NC_FULL = NUM_CHANNELS;
  localparam [3:0] NC_LIMIT = NC_FULL[3:0];
  localparam [1:0] RATE_MAX = 2'd2;
  localparam [1:0] LOG2K_MIN = 2'd1;
  localparam [1:0] LOG2K_MAX = 2'd2;

  // Shared machine steps
  localparam [3:0] P_IDLE = 4'd0;
  localparam [3:0] P_LOAD = 4'd1;
  localparam [3:0] P_CHECK = 4'd2;
  localparam [3:0] P_UNIT = 4'd3;
  localparam [3:0] P_ABORT = 4'd4;
  localparam [3:0] P_CLOSE = 4'd5;
  localparam [3:0] P_ADV_SUM = 4'd6;
  localparam [3:0] P_ADV_WRAP = 4'd7;
  localparam [3:0] P_OFF_DIFF = 4'd8;
  localparam [3:0] P_BURST = 4'd9;
  localparam [3:0] P_JOB_PREP = 4'd10;
  localparam [3:0] P_JOB = 4'd11;
  localparam [3:0] P_STORE = 4'd12;

  // Event kinds
  localparam [2:0] EV_ON = 3'd0;
  localparam [2:0] EV_OFF = 3'd1;
  localparam [2:0] EV_ABORT = 3'd2;
  localparam [2:0] EV_PEAK = 3'd3;
  localparam [2:0] EV_SYMBOL = 3'd4;

  // Step units
  localparam [1:0] U_DETECT = 2'd0;
  localparam [1:0] U_SOLVE = 2'd1;
  localparam [1:0] U_OFDM = 2'd2;

  reg [3:0] proc_reg;
  reg [3:0] proc_next;
  reg [2:0] event_reg;
  reg [2:0] event_next;
  reg [2:0] sel_reg;
  reg [2:0] sel_next;
  reg [1:0] unit_reg;
  reg [1:0] unit_next;

  // Record being processed
  reg [BIN_W-1:0] rec_bin_reg;
  reg [BIN_W-1:0] rec_bin_next;
  reg rec_par_reg;
  reg rec_par_next;
  reg [EXP_W-1:0] rec_exp_reg;
  reg [EXP_W-1:0] rec_exp_next;
  reg [POWER_W-1:0] rec_peak_reg;
  reg [POWER_W-1:0] rec_peak_next;
  reg [TOTAL_W-1:0] rec_total_reg;
  reg [TOTAL_W-1:0] rec_total_next;
  reg rec_gen_reg;
  reg rec_gen_next;
  reg [1:0] rec_cause_reg;
  reg [1:0] rec_cause_next;

  // Working copy of the channel
  reg [CTX_W-1:0] work_reg;
  reg [CTX_W-1:0] work_next;
  reg cur_active_reg;
  reg cur_active_next;
  reg cur_cancel_reg;
  reg cur_cancel_next;
  reg cur_outstanding_reg;
  reg cur_outstanding_next;
  reg cur_gen_reg;
  reg cur_gen_next;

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

  reg activate;
  reg start_detect;
  reg start_solve;
  reg start_ofdm;
  reg burst_valid;
  wire burst_ready;

  reg [NC-1:0] sel_mask;
  integer c;
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) sel_mask[c] = (sel_reg == c[2:0]);
  end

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

  // Record fields. The neighbour powers wait for the fractional estimate, and the
  // record type, mode and size repeat what the channel context already holds.
  wire [2:0] pk_ch = pk_record[`VRX_PK_CH];
  wire [2:0] of_ch = of_record[`VRX_OF_CH];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`VRX_PK_W-1:0] pk_unused = pk_record;
  wire [`VRX_OF_W-1:0] of_unused = of_record;
  wire [31:0] cap_index_unused = cap_index[sel_reg*32+:32];
  /* verilator lint_on UNUSEDSIGNAL */

  // Context store
  wire [CTX_W-1:0] load_work;
  wire load_active;
  wire load_cancel;
  wire load_outstanding;
  wire load_gen;
  wire [NC-1:0] off_pending;
  wire [NC-1:0] on_pending;
  wire store = (proc_reg == P_STORE);

  vrx_sync_store #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_store (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .sel              (sel_reg),
      .activate         (activate),
      .store            (store),
      .store_off        (store && event_reg == EV_OFF),
      .store_work       (work_reg),
      .store_active     (cur_active_reg),
      .store_cancel     (cur_cancel_reg),
      .store_outstanding(cur_outstanding_reg),
      .store_gen        (cur_gen_reg),
      .load_work        (load_work),
      .load_active      (load_active),
      .load_cancel      (load_cancel),
      .load_outstanding (load_outstanding),
      .load_gen         (load_gen),
      .off_pending      (off_pending),
      .on_pending       (on_pending),
      .ch_active        (ch_active),
      .ch_cancel        (ch_cancel),
      .ch_state         (ch_state),
      .ch_pending       (ch_pending)
  );

  wire record_open = (proc_reg == P_IDLE) & ~|off_pending & ~|on_pending;

  // Working fields
  wire [3:0] cur_sf = work_reg[`VRX_CTX_SF];
  wire [1:0] cur_rate = work_reg[`VRX_CTX_RATE];
  wire [1:0] cur_log2k = work_reg[`VRX_CTX_LOG2K];
  wire cur_eq = work_reg[`VRX_CTX_EQ];
  wire [4:0] cur_llr_shift = work_reg[`VRX_CTX_LLR_SHIFT];
  wire [IDX_W-1:0] cur_start = work_reg[`VRX_CTX_START];
  wire [SLOT_W-1:0] cur_slot = work_reg[`VRX_CTX_SLOT];
  wire [OFF_W-1:0] cur_f = work_reg[`VRX_CTX_F];
  wire [OFF_W-1:0] cur_t = work_reg[`VRX_CTX_T];
  wire [15:0] cur_rssi = work_reg[`VRX_CTX_RSSI];
  wire [15:0] cur_snr = work_reg[`VRX_CTX_SNR];
  wire [63:0] cur_cap_ts = work_reg[`VRX_CTX_CAP_TS];
  wire [31:0] cur_offset = work_reg[`VRX_CTX_OFFSET];
  wire [25:0] cur_hdr = work_reg[`VRX_CTX_HDR];
  wire [SENT_W-1:0] cur_sent = work_reg[`VRX_CTX_SENT];
  wire [31:0] cur_phase = work_reg[`VRX_CTX_PHASE];
  wire [31:0] cur_sequence = work_reg[`VRX_CTX_SEQUENCE];
  wire cur_reserved = work_reg[`VRX_CTX_RESERVED];
  wire cur_open = work_reg[`VRX_CTX_OPEN];
  wire [2:0] cur_state = work_reg[`VRX_CTX_STATE];

  wire [DIST_W-1:0] plan_dist = plan_reg[`VRX_PLAN_DIST];
  wire [2:0] job_type = plan_reg[`VRX_PLAN_TYPE];
  wire [1:0] burst_type = plan_reg[`VRX_PLAN_BURST_TYPE];
  wire [7:0] end_status = plan_reg[`VRX_PLAN_END_STATUS];

  wire [12:0] n_value = 13'd1 << cur_sf;
  wire [DIST_W-1:0] n_dist = {{(DIST_W - 13) {1'b0}}, n_value};
  wire [1:0] m_code = cur_hdr[3:2];
  wire [9:0] nsym_m1 = cur_hdr[13:4];
  wire [8:0] m_value = 9'd64 << m_code;
  wire [DIST_W-1:0] m_dist = {{(DIST_W - 9) {1'b0}}, m_value};

  // Frequency word of the offset, nu = -f 2^32 / N
  wire [OFF_W-1:0] f_negated = {OFF_W{1'b0}} - cur_f;
  wire [31:0] nu = {{(32 - OFF_W) {f_negated[OFF_W-1]}}, f_negated} << (6'd32 - {2'b00, cur_sf});

  // Window advance, index modulo INDEX_MOD and slot modulo RING_LEN
  wire [SLOT_W+2:0] slot_less_one = sum_slot_reg - RING_LEN;
  wire [SLOT_W+2:0] slot_less_two = sum_slot_reg - {RING_LEN[SLOT_W+1:0], 1'b0};
  wire index_wraps = sum_index_reg[IDX_W-1] & sum_index_reg[IDX_W-2];
  wire [25:0] off_diff = cur_start[25:0] - plan_reg[`VRX_PLAN_CAP_WORK];

  // Mode fields of the channel being enabled
  wire [3:0] cfg_sf_selected = cfg_sf[sel_reg*4+:4];
  wire [1:0] cfg_bw_selected = cfg_bw[sel_reg*2+:2];
  wire [1:0] cfg_log2k_selected = cfg_det_log2k[sel_reg*2+:2];

  // Preamble levels
  wire detect_acc_start;
  wire detect_acc_first;
  wire detect_conv_start;
  wire solve_acc_start;
  wire solve_conv_start;
  wire db_done;
  wire [47:0] db_sum_total;
  wire [35:0] db_sum_peak;
  wire [EXP_W-1:0] db_sum_exp;
  wire [15:0] db_rssi;
  wire [15:0] db_snr;

  // A capture takes its levels from one window, so it converts with K = 1
  wire [1:0] db_log2k = (cur_state == `VRX_STATE_HEADER) ? 2'd0 : cur_log2k;

  vrx_sync_db #(
      .SUM_TOTAL_W(48),
      .SUM_PEAK_W (36)
  ) u_db (
      .clk          (clk),
      .rst_n        (rst_n),
      .acc_start    (detect_acc_start | solve_acc_start),
      .acc_first    (detect_acc_first | solve_acc_start),
      .acc_total    (rec_total_reg),
      .acc_peak     (rec_peak_reg),
      .acc_exp      (rec_exp_reg),
      .conv_start   (detect_conv_start | solve_conv_start),
      .conv_log2k   (db_log2k),
      .conv_sf      (cur_sf),
      .sum_total_in (work_reg[`VRX_CTX_SUM_TOTAL]),
      .sum_peak_in  (work_reg[`VRX_CTX_SUM_PEAK]),
      .sum_exp_in   (work_reg[`VRX_CTX_SUM_EXP]),
      .done         (db_done),
      .sum_total_out(db_sum_total),
      .sum_peak_out (db_sum_peak),
      .sum_exp_out  (db_sum_exp),
      .rssi         (db_rssi),
      .snr          (db_snr)
  );

  // Step units
  wire detect_write;
  wire detect_done;
  wire [CTX_W-1:0] detect_work;
  wire [PLAN_W-1:0] detect_plan;
  wire solve_write;
  wire solve_done;
  wire [CTX_W-1:0] solve_work;
  wire [PLAN_W-1:0] solve_plan;
  wire ofdm_write;
  wire ofdm_done;
  wire [CTX_W-1:0] ofdm_work;
  wire [PLAN_W-1:0] ofdm_plan;

  vrx_sync_detect u_detect (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start_detect),
      .work_in      (work_reg),
      .rec_bin      (rec_bin_reg),
      .rec_par      (rec_par_reg),
      .rec_exp      (rec_exp_reg),
      .rec_peak     (rec_peak_reg),
      .db_acc_start (detect_acc_start),
      .db_acc_first (detect_acc_first),
      .db_conv_start(detect_conv_start),
      .db_done      (db_done),
      .db_sum_total (db_sum_total),
      .db_sum_peak  (db_sum_peak),
      .db_sum_exp   (db_sum_exp),
      .db_rssi      (db_rssi),
      .db_snr       (db_snr),
      .work_write   (detect_write),
      .work_out     (detect_work),
      .done         (detect_done),
      .plan_out     (detect_plan)
  );

  vrx_sync_solve u_solve (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start_solve),
      .work_in      (work_reg),
      .rec_bin      (rec_bin_reg),
      .rec_exp      (rec_exp_reg),
      .rec_peak     (rec_peak_reg),
      .cap_timestamp(cap_timestamp[sel_reg*64+:64]),
      .cap_index    (cap_index[sel_reg*32+:26]),
      .cfg_cap_k    (cfg_cap_k[sel_reg*3+:3]),
      .cfg_cap_thr  (cfg_cap_thr[sel_reg*12+:12]),
      .db_acc_start (solve_acc_start),
      .db_conv_start(solve_conv_start),
      .db_done      (db_done),
      .db_sum_total (db_sum_total),
      .db_sum_peak  (db_sum_peak),
      .db_sum_exp   (db_sum_exp),
      .db_rssi      (db_rssi),
      .db_snr       (db_snr),
      .work_write   (solve_write),
      .work_out     (solve_work),
      .done         (solve_done),
      .plan_out     (solve_plan)
  );

  vrx_sync_ofdm u_ofdm (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_ofdm),
      .work_in   (work_reg),
      .nu        (nu),
      .work_write(ofdm_write),
      .work_out  (ofdm_work),
      .done      (ofdm_done),
      .plan_out  (ofdm_plan)
  );

  // Control bursts
  wire [19:0] f_q6 = {cur_f[OFF_W-1], cur_f, 6'd0};
  wire [19:0] t_q6 = {cur_t[OFF_W-1], cur_t, 6'd0};
  wire [63:0] meta_word1 = {cur_sequence, cur_offset};
  wire [63:0] meta_word2 = {24'd0, t_q6, f_q6};
  wire [63:0] meta_word3 = {cur_rate, cur_sf, cur_hdr, cur_snr, cur_rssi};
  wire [63:0] end_word = {cur_sequence, {(24 - SENT_W) {1'b0}}, cur_sent, end_status};
  wire [255:0] burst_data = (burst_type == `VRX_BURST_META) ?
      {meta_word3, meta_word2, meta_word1, cur_cap_ts} : {192'd0, end_word};

  vrx_sync_burst u_burst (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (burst_valid),
      .req_ready  (burst_ready),
      .req_type   (burst_type),
      .req_ch     (sel_reg),
      .req_data   (burst_data),
      .m_ctl_valid(m_ctl_valid),
      .m_ctl_ready(m_ctl_ready),
      .m_ctl_data (m_ctl_data),
      .m_ctl_last (m_ctl_last),
      .m_ctl_ch   (m_ctl_ch),
      .m_ctl_type (m_ctl_type)
  );

  // Job descriptor
  wire job_ofdm = (job_type == `VRX_TYPE_TRAINING) | (job_type == `VRX_TYPE_PAYLOAD);
  wire job_corrected = job_ofdm | (job_type == `VRX_TYPE_HEADER);
  reg [15:0] job_aux;
  always @(*) begin
    job_aux = 16'd0;
    job_aux[`VRX_AUX_MOD] = cur_hdr[1:0];
    job_aux[`VRX_AUX_LAST] = plan_reg[`VRX_PLAN_LAST];
    job_aux[`VRX_AUX_EQ_CAPTURE] = cur_eq;
    job_aux[`VRX_AUX_TRAIN_INDEX] = plan_reg[`VRX_PLAN_TRAIN];
    job_aux[`VRX_AUX_LLR_SHIFT] = cur_llr_shift;
  end

  always @(*) begin
    proc_next = proc_reg;
    event_next = event_reg;
    sel_next = sel_reg;
    unit_next = unit_reg;
    rec_bin_next = rec_bin_reg;
    rec_par_next = rec_par_reg;
    rec_exp_next = rec_exp_reg;
    rec_peak_next = rec_peak_reg;
    rec_total_next = rec_total_reg;
    rec_gen_next = rec_gen_reg;
    rec_cause_next = rec_cause_reg;
    work_next = work_reg;
    cur_active_next = cur_active_reg;
    cur_cancel_next = cur_cancel_reg;
    cur_outstanding_next = cur_outstanding_reg;
    cur_gen_next = cur_gen_reg;
    plan_next = plan_reg;
    has_job_next = has_job_reg;
    sum_index_next = sum_index_reg;
    sum_slot_next = sum_slot_reg;
    job_desc_next = job_desc_reg;
    activate = 1'b0;
    start_detect = 1'b0;
    start_solve = 1'b0;
    start_ofdm = 1'b0;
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
          if ({1'b0, abort_ch} < NC_LIMIT) proc_next = P_LOAD;
        end else if (pk_valid) begin
          sel_next = pk_ch;
          event_next = EV_PEAK;
          rec_gen_next = pk_record[`VRX_PK_GEN];
          rec_bin_next = pk_record[`VRX_PK_BIN];
          rec_par_next = pk_record[`VRX_PK_PAR];
          rec_exp_next = pk_record[`VRX_PK_EXP];
          rec_peak_next = pk_record[`VRX_PK_P_PEAK];
          rec_total_next = pk_record[`VRX_PK_TOTAL];
          if ({1'b0, pk_ch} < NC_LIMIT) proc_next = P_LOAD;
        end else if (of_valid) begin
          sel_next = of_ch;
          event_next = EV_SYMBOL;
          rec_gen_next = of_record[`VRX_OF_GEN];
          if ({1'b0, of_ch} < NC_LIMIT) proc_next = P_LOAD;
        end
      end

      P_LOAD: begin
        work_next = load_work;
        cur_active_next = load_active;
        cur_cancel_next = load_cancel;
        cur_outstanding_next = load_outstanding;
        cur_gen_next = load_gen;
        plan_next = {PLAN_W{1'b0}};
        has_job_next = 1'b0;
        proc_next = P_CHECK;
      end

      P_CHECK: begin
        case (event_reg)

          // Enable: the channel starts afresh on a new generation. Out-of-range
          // mode fields act as the nearest legal value.
          EV_ON: begin
            work_next = {CTX_W{1'b0}};
            work_next[`VRX_CTX_SF] = (cfg_sf_selected < SF_MIN) ? SF_MIN :
                (cfg_sf_selected > SF_MAX) ? SF_MAX : cfg_sf_selected;
            work_next[`VRX_CTX_RATE] = (cfg_bw_selected > RATE_MAX) ? RATE_MAX : cfg_bw_selected;
            work_next[`VRX_CTX_LOG2K] = (cfg_log2k_selected < LOG2K_MIN) ? LOG2K_MIN :
                (cfg_log2k_selected > LOG2K_MAX) ? LOG2K_MAX : cfg_log2k_selected;
            work_next[`VRX_CTX_S1] = cfg_s1[sel_reg*12+:12];
            work_next[`VRX_CTX_S2] = cfg_s2[sel_reg*12+:12];
            work_next[`VRX_CTX_EQ] = |(cfg_eq_capture & sel_mask);
            work_next[`VRX_CTX_LLR_SHIFT] = cfg_llr_shift[sel_reg*5+:5];
            work_next[`VRX_CTX_START] = INDEX_START;
            work_next[`VRX_CTX_SLOT] = START_SLOT;
            work_next[`VRX_CTX_STATE] = `VRX_STATE_SEARCH;
            cur_active_next = 1'b1;
            cur_cancel_next = 1'b0;
            cur_gen_next = ~cur_gen_reg;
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
                (event_reg == EV_SYMBOL && cur_state < `VRX_STATE_TRAINING)) begin
              proc_next = P_IDLE;
            end else begin
              cur_outstanding_next = 1'b0;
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
                if (event_reg == EV_SYMBOL) begin
                  unit_next  = U_OFDM;
                  start_ofdm = 1'b1;
                end else if (cur_state == `VRX_STATE_DOWN || cur_state == `VRX_STATE_HEADER) begin
                  unit_next   = U_SOLVE;
                  start_solve = 1'b1;
                end else begin
                  unit_next = U_DETECT;
                  start_detect = 1'b1;
                end
                proc_next = P_UNIT;
              end
            end
          end
        endcase
      end

      P_UNIT: begin
        case (unit_reg)
          U_DETECT: begin
            if (detect_write) work_next = detect_work;
            if (detect_done) begin
              plan_next = detect_plan;
              proc_next = P_ADV_SUM;
            end
          end
          U_SOLVE: begin
            if (solve_write) work_next = solve_work;
            if (solve_done) begin
              plan_next = solve_plan;
              proc_next = P_ADV_SUM;
            end
          end
          default: begin
            if (ofdm_write) work_next = ofdm_work;
            if (ofdm_done) begin
              plan_next = ofdm_plan;
              proc_next = P_ADV_SUM;
            end
          end
        endcase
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
        sum_index_next = {1'b0, cur_start} + {{(IDX_W + 1 - DIST_W) {1'b0}}, plan_dist};
        sum_slot_next = {3'd0, cur_slot} + {1'b0, plan_dist};
        has_job_next = 1'b1;
        proc_next = P_ADV_WRAP;
      end

      P_ADV_WRAP: begin
        work_next[`VRX_CTX_START] = index_wraps ? {2'b00, sum_index_reg[IDX_W-3:0]} :
            sum_index_reg[IDX_W-1:0];
        if (!slot_less_two[SLOT_W+2]) work_next[`VRX_CTX_SLOT] = slot_less_two[SLOT_W-1:0];
        else if (!slot_less_one[SLOT_W+2]) work_next[`VRX_CTX_SLOT] = slot_less_one[SLOT_W-1:0];
        else work_next[`VRX_CTX_SLOT] = sum_slot_reg[SLOT_W-1:0];
        proc_next = plan_reg[`VRX_PLAN_NEED_OFFSET] ? P_OFF_DIFF : P_BURST;
      end

      // OFFSET = header start minus captured index in Q25.6. The INDEX_MOD wrap drops
      // out of the low 26 bits because 3 x 2^30 is a multiple of 2^26.
      P_OFF_DIFF: begin
        work_next[`VRX_CTX_OFFSET] = {off_diff, 6'd0};
        proc_next = P_BURST;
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
        job_desc_next = {`VRX_JOB_W{1'b0}};
        job_desc_next[`VRX_JOB_CH] = sel_reg;
        job_desc_next[`VRX_JOB_GEN] = cur_gen_reg;
        job_desc_next[`VRX_JOB_TYPE] = job_type;
        job_desc_next[`VRX_JOB_MODE] = plan_reg[`VRX_PLAN_MODE];
        job_desc_next[`VRX_JOB_LOG2N] = job_ofdm ? 4'd6 + {2'b00, m_code} : cur_sf;
        job_desc_next[`VRX_JOB_RATE] = cur_rate;
        job_desc_next[`VRX_JOB_START] = cur_start;
        job_desc_next[`VRX_JOB_SLOT] = cur_slot;
        job_desc_next[`VRX_JOB_FREQ] = job_corrected ? nu : 32'd0;
        job_desc_next[`VRX_JOB_PHASE] = job_ofdm ? cur_phase : 32'd0;
        job_desc_next[`VRX_JOB_AUX] = job_ofdm ? job_aux : 16'd0;
        job_desc_next[`VRX_JOB_RESERVE] = plan_reg[`VRX_PLAN_RESERVE];
        proc_next = P_JOB;
      end

      P_JOB: begin
        if (job_ready) begin
          cur_outstanding_next = 1'b1;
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
      unit_reg <= U_DETECT;
      rec_bin_reg <= {BIN_W{1'b0}};
      rec_par_reg <= 1'b0;
      rec_exp_reg <= {EXP_W{1'b0}};
      rec_peak_reg <= {POWER_W{1'b0}};
      rec_total_reg <= {TOTAL_W{1'b0}};
      rec_gen_reg <= 1'b0;
      rec_cause_reg <= 2'd0;
      work_reg <= {CTX_W{1'b0}};
      cur_active_reg <= 1'b0;
      cur_cancel_reg <= 1'b0;
      cur_outstanding_reg <= 1'b0;
      cur_gen_reg <= 1'b0;
      plan_reg <= {PLAN_W{1'b0}};
      has_job_reg <= 1'b0;
      sum_index_reg <= {(IDX_W + 1) {1'b0}};
      sum_slot_reg <= {(SLOT_W + 3) {1'b0}};
      job_desc_reg <= {`VRX_JOB_W{1'b0}};
    end else begin
      proc_reg <= proc_next;
      event_reg <= event_next;
      sel_reg <= sel_next;
      unit_reg <= unit_next;
      rec_bin_reg <= rec_bin_next;
      rec_par_reg <= rec_par_next;
      rec_exp_reg <= rec_exp_next;
      rec_peak_reg <= rec_peak_next;
      rec_total_reg <= rec_total_next;
      rec_gen_reg <= rec_gen_next;
      rec_cause_reg <= rec_cause_next;
      work_reg <= work_next;
      cur_active_reg <= cur_active_next;
      cur_cancel_reg <= cur_cancel_next;
      cur_outstanding_reg <= cur_outstanding_next;
      cur_gen_reg <= cur_gen_next;
      plan_reg <= plan_next;
      has_job_reg <= has_job_next;
      sum_index_reg <= sum_index_next;
      sum_slot_reg <= sum_slot_next;
      job_desc_reg <= job_desc_next;
    end
  end

  // Event pulses and status
  vrx_sync_status #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_status (
      .clk                 (clk),
      .rst_n               (rst_n),
      .store               (store),
      .sel                 (sel_reg),
      .note                (plan_reg[`VRX_PLAN_NOTE]),
      .release_credits     (plan_reg[`VRX_PLAN_RELEASE]),
      .header              (cur_hdr),
      .freq                (f_q6),
      .time_offset         (t_q6),
      .rssi                (cur_rssi),
      .snr                 (cur_snr),
      .end_status          (end_status),
      .ev_detect           (ev_detect),
      .ev_sync_fail        (ev_sync_fail),
      .ev_header_error     (ev_header_error),
      .ev_packet           (ev_packet),
      .ev_capture          (ev_capture),
      .ev_end_overflow     (ev_end_overflow),
      .ev_end_overrun      (ev_end_overrun),
      .ev_packet_end       (ev_packet_end),
      .st_valid            (st_valid),
      .st_ch               (st_ch),
      .st_header           (st_header),
      .st_freq             (st_freq),
      .st_time             (st_time),
      .st_rssi             (st_rssi),
      .st_snr              (st_snr),
      .st_end_valid        (st_end_valid),
      .st_end_ch           (st_end_ch),
      .st_end_status       (st_end_status),
      .credit_release_valid(credit_release_valid)
  );

  assign abort_ready = record_open;
  assign pk_ready = record_open & ~abort_valid;
  assign of_ready = record_open & ~abort_valid & ~pk_valid;

  assign job_valid = (proc_reg == P_JOB);
  assign job_desc = job_desc_reg;
  assign credit_release_count = `VRX_PACKET_RESERVE;

endmodule

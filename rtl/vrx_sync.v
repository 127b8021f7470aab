// Channel receive sequencer. Each channel keeps its context in flops, and one
// shared machine takes one event at a time (an enable change, a peak, symbol or
// abort record), copies that channel's context into working registers, decides
// the channel's next window and writes it to vrx_sched as a job. Metadata and
// end status leave as bursts on m_ctl, and counters leave as event pulses.
`include "vrx_defs.vh"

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
  localparam IDX_W = `VRX_INDEX_W;
  localparam SLOT_W = `VRX_SLOT_W;
  localparam BIN_W = `VRX_FFT_AW;
  localparam EXP_W = `VRX_FFT_EXP_W;
  localparam POWER_W = `VRX_POWER_W;
  localparam TOTAL_W = `VRX_TOTAL_W;
  localparam SUM_TOTAL_W = 48;
  localparam SUM_PEAK_W = 36;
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

  // Context layout
  localparam CTX_W = 4 + 2 + 12 + 12 + 2 + 1 + 5 + IDX_W + SLOT_W + 4 + BIN_W + 5 + SUM_TOTAL_W +
      SUM_PEAK_W + EXP_W + BIN_W + POWER_W + EXP_W + OFF_W + OFF_W + 16 + 16 + 64 + 32 + 26 + 1 +
      7 + SENT_W + 32 + 32 + 1 + 1;

  // Shared machine steps
  localparam [4:0] P_IDLE = 5'd0;
  localparam [4:0] P_LOAD = 5'd1;
  localparam [4:0] P_CHECK = 5'd2;
  localparam [4:0] P_SEARCH_DIFF = 5'd3;
  localparam [4:0] P_SEARCH_RUN = 5'd4;
  localparam [4:0] P_SEARCH_ACC = 5'd5;
  localparam [4:0] P_DETECT_ROUND = 5'd6;
  localparam [4:0] P_DETECT_CONV = 5'd7;
  localparam [4:0] P_SYNC_DIFF = 5'd8;
  localparam [4:0] P_SYNC_CHECK = 5'd9;
  localparam [4:0] P_DOWN_ALIGN = 5'd10;
  localparam [4:0] P_DOWN_SOLVE = 5'd11;
  localparam [4:0] P_DOWN_FREQ = 5'd12;
  localparam [4:0] P_DOWN_ROUND = 5'd13;
  localparam [4:0] P_DOWN_HEAD = 5'd14;
  localparam [4:0] P_HDR_WORD = 5'd15;
  localparam [4:0] P_HDR_INSERT = 5'd16;
  localparam [4:0] P_HDR_CHECK = 5'd17;
  localparam [4:0] P_OFDM_STEP = 5'd18;
  localparam [4:0] P_OFDM_SHIFT = 5'd19;
  localparam [4:0] P_OFDM_NEXT = 5'd20;
  localparam [4:0] P_ABORT = 5'd21;
  localparam [4:0] P_CLOSE = 5'd22;
  localparam [4:0] P_ADV_SUM = 5'd23;
  localparam [4:0] P_ADV_WRAP = 5'd24;
  localparam [4:0] P_OFF_DIFF = 5'd25;
  localparam [4:0] P_BURST = 5'd26;
  localparam [4:0] P_JOB_PREP = 5'd27;
  localparam [4:0] P_JOB = 5'd28;
  localparam [4:0] P_STORE = 5'd29;

  // Event kinds
  localparam [2:0] EV_ON = 3'd0;
  localparam [2:0] EV_OFF = 3'd1;
  localparam [2:0] EV_ABORT = 3'd2;
  localparam [2:0] EV_PEAK = 3'd3;
  localparam [2:0] EV_SYMBOL = 3'd4;

  // Notes collected for the pulses of the store step
  localparam NOTE_DETECT = 0;
  localparam NOTE_SYNC_FAIL = 1;
  localparam NOTE_HEADER_ERROR = 2;
  localparam NOTE_PACKET = 3;
  localparam NOTE_END_OVERFLOW = 4;
  localparam NOTE_END_OVERRUN = 5;
  localparam NOTE_PACKET_END = 6;
  localparam NOTE_W = 7;

  // Per-channel control
  reg [NC-1:0] active_reg;
  reg [NC-1:0] active_next;
  reg [NC-1:0] cancel_reg;
  reg [NC-1:0] cancel_next;
  reg [NC-1:0] outstanding_reg;
  reg [NC-1:0] outstanding_next;
  reg [NC-1:0] gen_reg;
  reg [NC-1:0] gen_next;
  reg [NC-1:0] off_request_reg;
  reg [NC-1:0] off_request_next;
  reg [3*NC-1:0] state_reg;
  reg [3*NC-1:0] state_next;
  reg [NC*CTX_W-1:0] ctx_reg;
  reg [NC*CTX_W-1:0] ctx_next;

  // Shared machine
  reg [4:0] proc_reg;
  reg [4:0] proc_next;
  reg [2:0] event_reg;
  reg [2:0] event_next;
  reg [2:0] sel_reg;
  reg [2:0] sel_next;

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

  // Working copy of the channel context
  reg [3:0] cur_sf_reg;
  reg [3:0] cur_sf_next;
  reg [1:0] cur_rate_reg;
  reg [1:0] cur_rate_next;
  reg [11:0] cur_s1_reg;
  reg [11:0] cur_s1_next;
  reg [11:0] cur_s2_reg;
  reg [11:0] cur_s2_next;
  reg [1:0] cur_log2k_reg;
  reg [1:0] cur_log2k_next;
  reg cur_eq_reg;
  reg cur_eq_next;
  reg [4:0] cur_llr_shift_reg;
  reg [4:0] cur_llr_shift_next;
  reg [IDX_W-1:0] cur_start_reg;
  reg [IDX_W-1:0] cur_start_next;
  reg [SLOT_W-1:0] cur_slot_reg;
  reg [SLOT_W-1:0] cur_slot_next;
  reg [3:0] cur_count_reg;
  reg [3:0] cur_count_next;
  reg [BIN_W-1:0] cur_b0_reg;
  reg [BIN_W-1:0] cur_b0_next;
  reg [4:0] cur_run_sum_reg;
  reg [4:0] cur_run_sum_next;
  reg [SUM_TOTAL_W-1:0] cur_sum_total_reg;
  reg [SUM_TOTAL_W-1:0] cur_sum_total_next;
  reg [SUM_PEAK_W-1:0] cur_sum_peak_reg;
  reg [SUM_PEAK_W-1:0] cur_sum_peak_next;
  reg [EXP_W-1:0] cur_sum_exp_reg;
  reg [EXP_W-1:0] cur_sum_exp_next;
  reg [BIN_W-1:0] cur_d1_bin_reg;
  reg [BIN_W-1:0] cur_d1_bin_next;
  reg [POWER_W-1:0] cur_d1_power_reg;
  reg [POWER_W-1:0] cur_d1_power_next;
  reg [EXP_W-1:0] cur_d1_exp_reg;
  reg [EXP_W-1:0] cur_d1_exp_next;
  reg [OFF_W-1:0] cur_f_reg;
  reg [OFF_W-1:0] cur_f_next;
  reg [OFF_W-1:0] cur_t_reg;
  reg [OFF_W-1:0] cur_t_next;
  reg [15:0] cur_rssi_reg;
  reg [15:0] cur_rssi_next;
  reg [15:0] cur_snr_reg;
  reg [15:0] cur_snr_next;
  reg [63:0] cur_cap_ts_reg;
  reg [63:0] cur_cap_ts_next;
  reg [31:0] cur_offset_reg;
  reg [31:0] cur_offset_next;
  reg [25:0] cur_hdr_reg;
  reg [25:0] cur_hdr_next;
  reg cur_pad_reg;
  reg cur_pad_next;
  reg [6:0] cur_pos_reg;
  reg [6:0] cur_pos_next;
  reg [SENT_W-1:0] cur_sent_reg;
  reg [SENT_W-1:0] cur_sent_next;
  reg [31:0] cur_phase_reg;
  reg [31:0] cur_phase_next;
  reg [31:0] cur_sequence_reg;
  reg [31:0] cur_sequence_next;
  reg cur_reserved_reg;
  reg cur_reserved_next;
  reg cur_open_reg;
  reg cur_open_next;
  reg [2:0] cur_state_reg;
  reg [2:0] cur_state_next;
  reg cur_active_reg;
  reg cur_active_next;
  reg cur_cancel_reg;
  reg cur_cancel_next;
  reg cur_outstanding_reg;
  reg cur_outstanding_next;
  reg cur_gen_reg;
  reg cur_gen_next;

  // Work registers
  reg [BIN_W-1:0] diff_a_reg;
  reg [BIN_W-1:0] diff_a_next;
  reg [BIN_W-1:0] diff_b_reg;
  reg [BIN_W-1:0] diff_b_next;
  reg [POWER_W:0] cmp_a_reg;
  reg [POWER_W:0] cmp_a_next;
  reg [POWER_W:0] cmp_b_reg;
  reg [POWER_W:0] cmp_b_next;
  reg stronger_reg;
  reg stronger_next;
  reg [OFF_W:0] f2_reg;
  reg [OFF_W:0] f2_next;
  reg [9:0] word_reg;
  reg [9:0] word_next;
  reg [31:0] step_reg;
  reg [31:0] step_next;
  reg [DIST_W-1:0] dist_reg;
  reg [DIST_W-1:0] dist_next;
  reg [IDX_W:0] sum_index_reg;
  reg [IDX_W:0] sum_index_next;
  reg [SLOT_W+2:0] sum_slot_reg;
  reg [SLOT_W+2:0] sum_slot_next;
  reg [25:0] cap_work_reg;
  reg [25:0] cap_work_next;
  reg need_offset_reg;
  reg need_offset_next;
  reg has_job_reg;
  reg has_job_next;
  reg [2:0] job_type_reg;
  reg [2:0] job_type_next;
  reg [1:0] job_mode_reg;
  reg [1:0] job_mode_next;
  reg job_last_reg;
  reg job_last_next;
  reg job_train_reg;
  reg job_train_next;
  reg [7:0] job_reserve_reg;
  reg [7:0] job_reserve_next;
  reg [`VRX_JOB_W-1:0] job_desc_reg;
  reg [`VRX_JOB_W-1:0] job_desc_next;
  reg burst_reg;
  reg burst_next;
  reg [1:0] burst_type_reg;
  reg [1:0] burst_type_next;
  reg [7:0] end_status_reg;
  reg [7:0] end_status_next;
  reg release_reg;
  reg release_next;
  reg [NOTE_W-1:0] note_reg;
  reg [NOTE_W-1:0] note_next;

  // Outputs
  reg [NC-1:0] ev_detect_reg;
  reg [NC-1:0] ev_sync_fail_reg;
  reg [NC-1:0] ev_header_error_reg;
  reg [NC-1:0] ev_packet_reg;
  reg [NC-1:0] ev_end_overflow_reg;
  reg [NC-1:0] ev_end_overrun_reg;
  reg [NC-1:0] ev_packet_end_reg;
  reg st_valid_reg;
  reg st_end_valid_reg;
  reg [2:0] st_ch_reg;
  reg [25:0] st_header_reg;
  reg [19:0] st_freq_reg;
  reg [19:0] st_time_reg;
  reg [15:0] st_rssi_reg;
  reg [15:0] st_snr_reg;
  reg [7:0] st_end_status_reg;
  reg credit_release_reg;

  // Channel picks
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

  reg [NC-1:0] sel_mask;
  integer c;
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) sel_mask[c] = (sel_reg == c[2:0]);
  end

  wire [NC-1:0] off_pending = off_request_reg & active_reg & ~cancel_reg;
  wire [NC-1:0] on_pending = cfg_enable & ~active_reg & ~cancel_reg;
  wire record_open = (proc_reg == P_IDLE) & ~|off_pending & ~|on_pending;

  // Record fields. The neighbour powers wait for the fractional estimate, and the
  // record type, mode and size repeat what the channel context already holds.
  wire [2:0] pk_ch = pk_record[`VRX_PK_CH];
  wire [2:0] of_ch = of_record[`VRX_OF_CH];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`VRX_PK_W-1:0] pk_unused = pk_record;
  wire [`VRX_OF_W-1:0] of_unused = of_record;
  /* verilator lint_on UNUSEDSIGNAL */

  // Mode-dependent values of the working channel
  wire [12:0] n_value = 13'd1 << cur_sf_reg;
  wire [BIN_W-1:0] n_mask = n_value[BIN_W-1:0] - 12'd1;
  wire [BIN_W-1:0] n_half = n_value[BIN_W:1];
  wire [3:0] k_value = 4'd1 << cur_log2k_reg;
  wire [3:0] preamble_limit = 4'd9 - k_value;
  wire [1:0] hdr_mod = cur_hdr_reg[1:0];
  wire [1:0] m_code = cur_hdr_reg[3:2];
  wire [9:0] nsym_m1 = cur_hdr_reg[13:4];
  wire [8:0] m_value = 9'd64 << m_code;
  wire [DIST_W-1:0] m_dist = {{(DIST_W - 9) {1'b0}}, m_value};
  wire [DIST_W-1:0] n_dist = {{(DIST_W - 13) {1'b0}}, n_value};
  wire [DIST_W-1:0] symbol_dist = m_dist + {{(DIST_W - 6) {1'b0}}, m_value[8:3]};

  // Frequency word of the offset, nu = -f 2^32 / N
  wire [OFF_W-1:0] f_negated = {OFF_W{1'b0}} - cur_f_reg;
  wire [31:0] nu = {{(32 - OFF_W) {f_negated[OFF_W-1]}}, f_negated} << (6'd32 - {2'b00, cur_sf_reg});

  // LLR beats of one payload symbol, ceil(D b / 8) with D = 42 M / 64
  wire [2:0] bits_log2 = (hdr_mod == `VRX_MOD_BPSK) ? 3'd0 :
      (hdr_mod == `VRX_MOD_QPSK) ? 3'd1 : 3'd2;
  wire [2:0] beat_shift = {1'b0, m_code} + bits_log2;
  reg [7:0] payload_beats;
  always @(*) begin
    case (beat_shift)
      3'd0: payload_beats = 8'd6;
      3'd1: payload_beats = 8'd11;
      3'd2: payload_beats = 8'd21;
      3'd3: payload_beats = 8'd42;
      default: payload_beats = 8'd84;
    endcase
  end

  // Peak within one bin of a reference, differences taken modulo N
  function near;
    input [BIN_W-1:0] diff;
    input [BIN_W-1:0] mask;
    begin
      near = (diff == {BIN_W{1'b0}}) | (diff == {{(BIN_W - 1) {1'b0}}, 1'b1}) | (diff == mask);
    end
  endfunction

  // Header decode
  wire [9:0] symbol_word;
  wire [25:0] header_inserted;
  wire pad_inserted;
  wire header_good;

  vrx_sync_header u_header (
      .bin        (rec_bin_reg),
      .sf         (cur_sf_reg),
      .word       (word_reg),
      .position   (cur_pos_reg),
      .header_in  (cur_hdr_reg),
      .pad_in     (cur_pad_reg),
      .symbol_word(symbol_word),
      .header_out (header_inserted),
      .pad_out    (pad_inserted),
      .header_good(header_good)
  );

  // Preamble levels
  reg db_acc_start;
  reg db_acc_first;
  reg db_conv_start;
  wire db_done;
  wire [SUM_TOTAL_W-1:0] db_sum_total;
  wire [SUM_PEAK_W-1:0] db_sum_peak;
  wire [EXP_W-1:0] db_sum_exp;
  wire [15:0] db_rssi;
  wire [15:0] db_snr;

  vrx_sync_db #(
      .SUM_TOTAL_W(SUM_TOTAL_W),
      .SUM_PEAK_W (SUM_PEAK_W)
  ) u_db (
      .clk          (clk),
      .rst_n        (rst_n),
      .acc_start    (db_acc_start),
      .acc_first    (db_acc_first),
      .acc_total    (rec_total_reg),
      .acc_peak     (rec_peak_reg),
      .acc_exp      (rec_exp_reg),
      .conv_start   (db_conv_start),
      .conv_log2k   (cur_log2k_reg),
      .conv_sf      (cur_sf_reg),
      .sum_total_in (cur_sum_total_reg),
      .sum_peak_in  (cur_sum_peak_reg),
      .sum_exp_in   (cur_sum_exp_reg),
      .done         (db_done),
      .sum_total_out(db_sum_total),
      .sum_peak_out (db_sum_peak),
      .sum_exp_out  (db_sum_exp),
      .rssi         (db_rssi),
      .snr          (db_snr)
  );

  // Control bursts
  reg burst_valid;
  wire burst_ready;
  wire [19:0] f_q6 = {cur_f_reg[OFF_W-1], cur_f_reg, 6'd0};
  wire [19:0] t_q6 = {cur_t_reg[OFF_W-1], cur_t_reg, 6'd0};
  wire [63:0] meta_word1 = {cur_sequence_reg, cur_offset_reg};
  wire [63:0] meta_word2 = {24'd0, t_q6, f_q6};
  wire [63:0] meta_word3 = {cur_rate_reg, cur_sf_reg, cur_hdr_reg, cur_snr_reg, cur_rssi_reg};
  wire [63:0] end_word = {cur_sequence_reg, {(24 - SENT_W) {1'b0}}, cur_sent_reg, end_status_reg};
  wire [255:0] burst_data = (burst_type_reg == `VRX_BURST_META) ?
      {meta_word3, meta_word2, meta_word1, cur_cap_ts_reg} : {192'd0, end_word};

  vrx_sync_burst u_burst (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (burst_valid),
      .req_ready  (burst_ready),
      .req_type   (burst_type_reg),
      .req_ch     (sel_reg),
      .req_data   (burst_data),
      .m_ctl_valid(m_ctl_valid),
      .m_ctl_ready(m_ctl_ready),
      .m_ctl_data (m_ctl_data),
      .m_ctl_last (m_ctl_last),
      .m_ctl_ch   (m_ctl_ch),
      .m_ctl_type (m_ctl_type)
  );

  wire [CTX_W-1:0] cur_packed = {
    cur_sf_reg,
    cur_rate_reg,
    cur_s1_reg,
    cur_s2_reg,
    cur_log2k_reg,
    cur_eq_reg,
    cur_llr_shift_reg,
    cur_start_reg,
    cur_slot_reg,
    cur_count_reg,
    cur_b0_reg,
    cur_run_sum_reg,
    cur_sum_total_reg,
    cur_sum_peak_reg,
    cur_sum_exp_reg,
    cur_d1_bin_reg,
    cur_d1_power_reg,
    cur_d1_exp_reg,
    cur_f_reg,
    cur_t_reg,
    cur_rssi_reg,
    cur_snr_reg,
    cur_cap_ts_reg,
    cur_offset_reg,
    cur_hdr_reg,
    cur_pad_reg,
    cur_pos_reg,
    cur_sent_reg,
    cur_phase_reg,
    cur_sequence_reg,
    cur_reserved_reg,
    cur_open_reg
  };

  wire [CTX_W-1:0] ctx_selected = ctx_reg[sel_reg*CTX_W+:CTX_W];
  wire [3:0] cfg_sf_selected = cfg_sf[sel_reg*4+:4];
  wire [1:0] cfg_bw_selected = cfg_bw[sel_reg*2+:2];

  // Window advance, index modulo INDEX_MOD and slot modulo RING_LEN
  wire [SLOT_W+2:0] slot_less_one = sum_slot_reg - RING_LEN;
  wire [SLOT_W+2:0] slot_less_two = sum_slot_reg - {RING_LEN[SLOT_W+1:0], 1'b0};
  wire index_wraps = sum_index_reg[IDX_W-1] & sum_index_reg[IDX_W-2];

  // Rounded mean offset, (sum + K/2) >>> log2 K
  wire [4:0] run_sum_biased = cur_run_sum_reg + {1'b0, k_value[3:1]};
  wire [4:0] cur_run_sum_rounded = $signed(run_sum_biased) >>> cur_log2k_reg;

  // Offset solution pieces. The power of the larger exponent is shifted up, and
  // anything past 32 bits collapses into one bit that still orders correctly.
  wire [EXP_W-1:0] exp_gap = (rec_exp_reg >= cur_d1_exp_reg) ? rec_exp_reg - cur_d1_exp_reg :
      cur_d1_exp_reg - rec_exp_reg;
  wire [POWER_W-1:0] power_larger = (rec_exp_reg >= cur_d1_exp_reg) ? rec_peak_reg :
      cur_d1_power_reg;
  wire [POWER_W+29:0] power_shifted = {30'd0, power_larger} << {exp_gap, 1'b0};
  wire [POWER_W:0] power_scaled = {|power_shifted[POWER_W+29:POWER_W], power_shifted[POWER_W-1:0]};
  wire [BIN_W-1:0] down_sum = (stronger_reg ? rec_bin_reg : cur_d1_bin_reg) & n_mask;
  wire down_edge = (down_sum >= n_half - 12'd1) & (down_sum <= n_half + 12'd1);
  wire down_positive = down_edge ? stronger_reg : (down_sum <= n_half);
  wire [BIN_W-1:0] time_mod = (cur_b0_reg - cur_f_reg[BIN_W-1:0]) & n_mask;
  wire [OFF_W-1:0] time_signed = (time_mod >= n_half) ? {1'b0, time_mod} - n_value :
      {1'b0, time_mod};

  wire [25:0] off_diff = cur_start_reg[25:0] - cap_work_reg;

  wire job_ofdm = (job_type_reg == `VRX_TYPE_TRAINING) | (job_type_reg == `VRX_TYPE_PAYLOAD);
  reg [15:0] job_aux;
  always @(*) begin
    job_aux = 16'd0;
    job_aux[`VRX_AUX_MOD] = hdr_mod;
    job_aux[`VRX_AUX_LAST] = job_last_reg;
    job_aux[`VRX_AUX_EQ_CAPTURE] = cur_eq_reg;
    job_aux[`VRX_AUX_TRAIN_INDEX] = job_train_reg;
    job_aux[`VRX_AUX_LLR_SHIFT] = cur_llr_shift_reg;
  end

  wire job_corrected = job_ofdm | (job_type_reg == `VRX_TYPE_HEADER);

  always @(*) begin
    active_next = active_reg;
    cancel_next = cancel_reg;
    outstanding_next = outstanding_reg;
    gen_next = gen_reg;
    state_next = state_reg;
    ctx_next = ctx_reg;
    off_request_next = (off_request_reg | (~cfg_enable & active_reg & ~cancel_reg)) &
        ~(sel_mask & {NC{proc_reg == P_STORE && event_reg == EV_OFF}});

    proc_next = proc_reg;
    event_next = event_reg;
    sel_next = sel_reg;
    rec_bin_next = rec_bin_reg;
    rec_par_next = rec_par_reg;
    rec_exp_next = rec_exp_reg;
    rec_peak_next = rec_peak_reg;
    rec_total_next = rec_total_reg;
    rec_gen_next = rec_gen_reg;
    rec_cause_next = rec_cause_reg;

    cur_sf_next = cur_sf_reg;
    cur_rate_next = cur_rate_reg;
    cur_s1_next = cur_s1_reg;
    cur_s2_next = cur_s2_reg;
    cur_log2k_next = cur_log2k_reg;
    cur_eq_next = cur_eq_reg;
    cur_llr_shift_next = cur_llr_shift_reg;
    cur_start_next = cur_start_reg;
    cur_slot_next = cur_slot_reg;
    cur_count_next = cur_count_reg;
    cur_b0_next = cur_b0_reg;
    cur_run_sum_next = cur_run_sum_reg;
    cur_sum_total_next = cur_sum_total_reg;
    cur_sum_peak_next = cur_sum_peak_reg;
    cur_sum_exp_next = cur_sum_exp_reg;
    cur_d1_bin_next = cur_d1_bin_reg;
    cur_d1_power_next = cur_d1_power_reg;
    cur_d1_exp_next = cur_d1_exp_reg;
    cur_f_next = cur_f_reg;
    cur_t_next = cur_t_reg;
    cur_rssi_next = cur_rssi_reg;
    cur_snr_next = cur_snr_reg;
    cur_cap_ts_next = cur_cap_ts_reg;
    cur_offset_next = cur_offset_reg;
    cur_hdr_next = cur_hdr_reg;
    cur_pad_next = cur_pad_reg;
    cur_pos_next = cur_pos_reg;
    cur_sent_next = cur_sent_reg;
    cur_phase_next = cur_phase_reg;
    cur_sequence_next = cur_sequence_reg;
    cur_reserved_next = cur_reserved_reg;
    cur_open_next = cur_open_reg;
    cur_state_next = cur_state_reg;
    cur_active_next = cur_active_reg;
    cur_cancel_next = cur_cancel_reg;
    cur_outstanding_next = cur_outstanding_reg;
    cur_gen_next = cur_gen_reg;

    diff_a_next = diff_a_reg;
    diff_b_next = diff_b_reg;
    cmp_a_next = cmp_a_reg;
    cmp_b_next = cmp_b_reg;
    stronger_next = stronger_reg;
    f2_next = f2_reg;
    word_next = word_reg;
    step_next = step_reg;
    dist_next = dist_reg;
    sum_index_next = sum_index_reg;
    sum_slot_next = sum_slot_reg;
    cap_work_next = cap_work_reg;
    need_offset_next = need_offset_reg;
    has_job_next = has_job_reg;
    job_type_next = job_type_reg;
    job_mode_next = job_mode_reg;
    job_last_next = job_last_reg;
    job_train_next = job_train_reg;
    job_reserve_next = job_reserve_reg;
    job_desc_next = job_desc_reg;
    burst_next = burst_reg;
    burst_type_next = burst_type_reg;
    end_status_next = end_status_reg;
    release_next = release_reg;
    note_next = note_reg;

    db_acc_start = 1'b0;
    db_acc_first = 1'b0;
    db_conv_start = 1'b0;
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
        {cur_sf_next,
         cur_rate_next,
         cur_s1_next,
         cur_s2_next,
         cur_log2k_next,
         cur_eq_next,
         cur_llr_shift_next,
         cur_start_next,
         cur_slot_next,
         cur_count_next,
         cur_b0_next,
         cur_run_sum_next,
         cur_sum_total_next,
         cur_sum_peak_next,
         cur_sum_exp_next,
         cur_d1_bin_next,
         cur_d1_power_next,
         cur_d1_exp_next,
         cur_f_next,
         cur_t_next,
         cur_rssi_next,
         cur_snr_next,
         cur_cap_ts_next,
         cur_offset_next,
         cur_hdr_next,
         cur_pad_next,
         cur_pos_next,
         cur_sent_next,
         cur_phase_next,
         cur_sequence_next,
         cur_reserved_next,
         cur_open_next} = ctx_selected;
        cur_state_next = state_reg[sel_reg*3+:3];
        cur_active_next = |(active_reg & sel_mask);
        cur_cancel_next = |(cancel_reg & sel_mask);
        cur_outstanding_next = |(outstanding_reg & sel_mask);
        cur_gen_next = |(gen_reg & sel_mask);
        need_offset_next = 1'b0;
        has_job_next = 1'b0;
        job_last_next = 1'b0;
        job_train_next = 1'b0;
        job_reserve_next = 8'd0;
        burst_next = 1'b0;
        release_next = 1'b0;
        note_next = {NOTE_W{1'b0}};
        proc_next = P_CHECK;
      end

      P_CHECK: begin
        case (event_reg)

          // Enable: the channel starts afresh on a new generation
          EV_ON: begin
            cur_sf_next = (cfg_sf_selected < SF_MIN) ? SF_MIN :
                (cfg_sf_selected > SF_MAX) ? SF_MAX : cfg_sf_selected;
            cur_rate_next = (cfg_bw_selected > RATE_MAX) ? RATE_MAX : cfg_bw_selected;
            cur_s1_next = cfg_s1[sel_reg*12+:12];
            cur_s2_next = cfg_s2[sel_reg*12+:12];
            cur_log2k_next = cfg_det_log2k[sel_reg*2+:2];
            cur_eq_next = |(cfg_eq_capture & sel_mask);
            cur_llr_shift_next = cfg_llr_shift[sel_reg*5+:5];
            cur_start_next = INDEX_START;
            cur_slot_next = START_SLOT;
            cur_count_next = 4'd0;
            cur_b0_next = {BIN_W{1'b0}};
            cur_run_sum_next = 5'd0;
            cur_sum_total_next = {SUM_TOTAL_W{1'b0}};
            cur_sum_peak_next = {SUM_PEAK_W{1'b0}};
            cur_sum_exp_next = {EXP_W{1'b0}};
            cur_f_next = {OFF_W{1'b0}};
            cur_t_next = {OFF_W{1'b0}};
            cur_hdr_next = 26'd0;
            cur_pad_next = 1'b0;
            cur_pos_next = 7'd0;
            cur_sent_next = {SENT_W{1'b0}};
            cur_phase_next = 32'd0;
            cur_sequence_next = 32'd0;
            cur_reserved_next = 1'b0;
            cur_open_next = 1'b0;
            cur_state_next = `VRX_STATE_SEARCH;
            cur_active_next = 1'b1;
            cur_cancel_next = 1'b0;
            cur_gen_next = ~cur_gen_reg;
            // vrx_sched takes no job for an inactive channel, so the channel goes
            // active before its first job is offered
            active_next = active_reg | sel_mask;
            state_next[sel_reg*3+:3] = `VRX_STATE_SEARCH;
            job_type_next = `VRX_TYPE_SEARCH;
            job_mode_next = `VRX_MODE_UP;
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
                (event_reg == EV_PEAK && cur_state_reg >= `VRX_STATE_TRAINING) ||
                (event_reg == EV_SYMBOL && cur_state_reg < `VRX_STATE_TRAINING)) begin
              proc_next = P_IDLE;
            end else begin
              cur_outstanding_next = 1'b0;
              if (cur_cancel_reg) begin
                // A job that finished its burst still counts as sent
                if (event_reg == EV_SYMBOL && cur_state_reg == `VRX_STATE_PAYLOAD)
                  cur_sent_next = cur_sent_reg + 1'b1;
                if (event_reg == EV_PEAK && cur_state_reg == `VRX_STATE_HEADER)
                  cur_reserved_next = 1'b1;
                proc_next = P_CLOSE;
              end else if (event_reg == EV_ABORT) begin
                proc_next = P_ABORT;
              end else if (event_reg == EV_SYMBOL) begin
                proc_next = P_OFDM_STEP;
              end else begin
                case (cur_state_reg)
                  `VRX_STATE_SEARCH: proc_next = P_SEARCH_DIFF;
                  `VRX_STATE_DOWN: proc_next = P_DOWN_ALIGN;
                  `VRX_STATE_HEADER: proc_next = P_HDR_WORD;
                  default: proc_next = P_SYNC_DIFF;
                endcase
              end
            end
          end
        endcase
      end

      // Search run
      P_SEARCH_DIFF: begin
        diff_a_next = (rec_bin_reg - cur_b0_reg) & n_mask;
        proc_next   = P_SEARCH_RUN;
      end

      P_SEARCH_RUN: begin
        job_type_next = `VRX_TYPE_SEARCH;
        job_mode_next = `VRX_MODE_UP;
        dist_next = n_dist;
        if (!rec_par_reg) begin
          cur_count_next = 4'd0;
          proc_next = P_ADV_SUM;
        end else begin
          db_acc_start = 1'b1;
          if (cur_count_reg != 4'd0 && near(diff_a_reg, n_mask)) begin
            cur_count_next = cur_count_reg + 4'd1;
            cur_run_sum_next = cur_run_sum_reg +
                ((diff_a_reg == n_mask) ? 5'h1F : {4'd0, diff_a_reg[0]});
          end else begin
            db_acc_first = 1'b1;
            cur_count_next = 4'd1;
            cur_b0_next = rec_bin_reg & n_mask;
            cur_run_sum_next = 5'd0;
          end
          proc_next = P_SEARCH_ACC;
        end
      end

      P_SEARCH_ACC: begin
        if (db_done) begin
          cur_sum_total_next = db_sum_total;
          cur_sum_peak_next = db_sum_peak;
          cur_sum_exp_next = db_sum_exp;
          proc_next = (cur_count_reg == k_value) ? P_DETECT_ROUND : P_ADV_SUM;
        end
      end

      // Detection: U = b0 + round(sum d / K), the grid moves forward by (N - U) mod N
      P_DETECT_ROUND: begin
        cur_b0_next = (cur_b0_reg + {{(BIN_W - 5) {cur_run_sum_rounded[4]}}, cur_run_sum_rounded}) &
            n_mask;
        db_conv_start = 1'b1;
        proc_next = P_DETECT_CONV;
      end

      P_DETECT_CONV: begin
        dist_next = n_dist + {{(DIST_W - BIN_W) {1'b0}}, (n_value[BIN_W-1:0] - cur_b0_reg) & n_mask};
        if (db_done) begin
          cur_rssi_next = db_rssi;
          cur_snr_next = db_snr;
          cur_state_next = `VRX_STATE_ALIGN;
          cur_count_next = 4'd0;
          note_next[NOTE_DETECT] = 1'b1;
          job_type_next = `VRX_TYPE_SYNC;
          job_mode_next = `VRX_MODE_UP;
          proc_next = P_ADV_SUM;
        end
      end

      // Remaining preamble and the sync word, with U' = 0 in this release
      P_SYNC_DIFF: begin
        diff_a_next = (rec_bin_reg - cur_s1_reg) & n_mask;
        diff_b_next = (rec_bin_reg - cur_s2_reg) & n_mask;
        proc_next   = P_SYNC_CHECK;
      end

      P_SYNC_CHECK: begin
        dist_next = n_dist;
        job_type_next = `VRX_TYPE_SYNC;
        job_mode_next = `VRX_MODE_UP;
        if (cur_state_reg == `VRX_STATE_ALIGN && cur_count_reg < preamble_limit && near(
                rec_bin_reg & n_mask, n_mask
            )) begin
          cur_count_next = cur_count_reg + 4'd1;
        end else if (cur_state_reg == `VRX_STATE_ALIGN && near(diff_a_reg, n_mask)) begin
          cur_state_next = `VRX_STATE_SYNC;
        end else if (cur_state_reg == `VRX_STATE_SYNC && near(diff_b_reg, n_mask)) begin
          cur_state_next = `VRX_STATE_DOWN;
          cur_count_next = 4'd0;
          job_mode_next  = `VRX_MODE_DOWN;
        end else begin
          note_next[NOTE_SYNC_FAIL] = 1'b1;
          cur_state_next = `VRX_STATE_SEARCH;
          cur_count_next = 4'd0;
          job_type_next = `VRX_TYPE_SEARCH;
        end
        proc_next = P_ADV_SUM;
      end

      // Down windows and the offset solution
      P_DOWN_ALIGN: begin
        if (cur_count_reg == 4'd0) begin
          cur_d1_bin_next = rec_bin_reg & n_mask;
          cur_d1_power_next = rec_peak_reg;
          cur_d1_exp_next = rec_exp_reg;
          cur_count_next = 4'd1;
          dist_next = n_dist;
          job_type_next = `VRX_TYPE_SYNC;
          job_mode_next = `VRX_MODE_DOWN;
          proc_next = P_ADV_SUM;
        end else begin
          if (rec_exp_reg >= cur_d1_exp_reg) begin
            cmp_a_next = power_scaled;
            cmp_b_next = {1'b0, cur_d1_power_reg};
          end else begin
            cmp_a_next = {1'b0, rec_peak_reg};
            cmp_b_next = power_scaled;
          end
          proc_next = P_DOWN_SOLVE;
        end
      end

      P_DOWN_SOLVE: begin
        stronger_next = (cmp_a_reg > cmp_b_reg);
        proc_next = P_DOWN_FREQ;
      end

      // s = U' + D', f = s/2 or s/2 - N/2, the sign from the stronger window near N/2
      P_DOWN_FREQ: begin
        if (down_positive) f2_next = {{(OFF_W + 1 - BIN_W) {1'b0}}, down_sum};
        else f2_next = {{(OFF_W + 1 - BIN_W) {1'b0}}, down_sum} - {1'b0, n_value};
        proc_next = P_DOWN_ROUND;
      end

      P_DOWN_ROUND: begin
        cur_f_next = f2_reg[OFF_W:1] + {{(OFF_W - 1) {1'b0}}, f2_reg[0]};
        proc_next  = P_DOWN_HEAD;
      end

      P_DOWN_HEAD: begin
        cur_t_next = time_signed;
        dist_next = n_dist + {{(DIST_W - OFF_W) {cur_f_reg[OFF_W-1]}}, cur_f_reg};
        cur_cap_ts_next = cap_timestamp[sel_reg*64+:64];
        cap_work_next = cap_index[sel_reg*32+:26];
        cur_state_next = `VRX_STATE_HEADER;
        cur_count_next = 4'd0;
        cur_hdr_next = 26'd0;
        cur_pad_next = 1'b0;
        cur_pos_next = 7'd0;
        cur_reserved_next = 1'b0;
        need_offset_next = 1'b1;
        job_type_next = `VRX_TYPE_HEADER;
        job_mode_next = `VRX_MODE_UP;
        job_reserve_next = `VRX_PACKET_RESERVE;
        proc_next = P_ADV_SUM;
      end

      // Header symbols
      P_HDR_WORD: begin
        word_next = symbol_word;
        if (cur_count_reg == 4'd0) cur_reserved_next = 1'b1;
        proc_next = P_HDR_INSERT;
      end

      P_HDR_INSERT: begin
        cur_hdr_next = header_inserted;
        cur_pad_next = pad_inserted;
        cur_pos_next = cur_pos_reg + {3'd0, cur_sf_reg} - 7'd2;
        cur_count_next = cur_count_reg + 4'd1;
        dist_next = n_dist;
        job_type_next = `VRX_TYPE_HEADER;
        job_mode_next = `VRX_MODE_UP;
        proc_next = (cur_count_reg == 4'd7) ? P_HDR_CHECK : P_ADV_SUM;
      end

      P_HDR_CHECK: begin
        cur_count_next = 4'd0;
        if (header_good) begin
          note_next[NOTE_PACKET] = 1'b1;
          burst_next = 1'b1;
          burst_type_next = `VRX_BURST_META;
          cur_reserved_next = 1'b0;
          cur_open_next = 1'b1;
          cur_sent_next = {SENT_W{1'b0}};
          cur_phase_next = 32'd0;
          cur_state_next = `VRX_STATE_TRAINING;
          dist_next = n_dist + {{(DIST_W - 6) {1'b0}}, m_value[8:3]} - {{(DIST_W - 2) {1'b0}}, 2'd2};
          job_type_next = `VRX_TYPE_TRAINING;
          job_mode_next = `VRX_MODE_ROTATE;
          job_train_next = 1'b0;
        end else begin
          note_next[NOTE_HEADER_ERROR] = 1'b1;
          release_next = cur_reserved_reg;
          cur_reserved_next = 1'b0;
          cur_state_next = `VRX_STATE_SEARCH;
          dist_next = n_dist;
          job_type_next = `VRX_TYPE_SEARCH;
          job_mode_next = `VRX_MODE_UP;
        end
        proc_next = P_ADV_SUM;
      end

      // OFDM symbols, phase step nu 9M/8 = (8 nu + nu) << (log2 M - 3)
      P_OFDM_STEP: begin
        step_next = {nu[28:0], 3'd0} + nu;
        proc_next = P_OFDM_SHIFT;
      end

      P_OFDM_SHIFT: begin
        step_next = step_reg << (3'd3 + {1'b0, m_code});
        proc_next = P_OFDM_NEXT;
      end

      P_OFDM_NEXT: begin
        dist_next = symbol_dist;
        job_mode_next = `VRX_MODE_ROTATE;
        cur_phase_next = cur_phase_reg + step_reg;
        if (cur_state_reg == `VRX_STATE_TRAINING) begin
          if (cur_count_reg == 4'd0) begin
            cur_count_next = 4'd1;
            job_type_next  = `VRX_TYPE_TRAINING;
            job_train_next = 1'b1;
          end else begin
            cur_count_next = 4'd0;
            cur_state_next = `VRX_STATE_PAYLOAD;
            job_type_next = `VRX_TYPE_PAYLOAD;
            job_last_next = (nsym_m1 == 10'd0);
            job_reserve_next = payload_beats;
          end
        end else begin
          cur_sent_next = cur_sent_reg + 1'b1;
          if (cur_sent_reg == {1'b0, nsym_m1}) begin
            end_status_next = `VRX_END_OK;
            burst_next = 1'b1;
            burst_type_next = `VRX_BURST_END;
            note_next[NOTE_PACKET_END] = 1'b1;
            cur_open_next = 1'b0;
            cur_state_next = `VRX_STATE_SEARCH;
            cur_count_next = 4'd0;
            cur_phase_next = 32'd0;
            dist_next = m_dist + {{(DIST_W - 2) {1'b0}}, 2'd2};
            job_type_next = `VRX_TYPE_SEARCH;
            job_mode_next = `VRX_MODE_UP;
          end else begin
            job_type_next = `VRX_TYPE_PAYLOAD;
            job_last_next = (cur_sent_reg + 1'b1 == {1'b0, nsym_m1});
            job_reserve_next = payload_beats;
          end
        end
        proc_next = P_ADV_SUM;
      end

      // A job ended without a result, search restarts after the lost window
      P_ABORT: begin
        if (cur_open_reg) begin
          end_status_next = (rec_cause_reg == `VRX_ABORT_OVERRUN) ? `VRX_END_OVERRUN :
              `VRX_END_OVERFLOW;
          burst_next = 1'b1;
          burst_type_next = `VRX_BURST_END;
          note_next[NOTE_PACKET_END] = 1'b1;
          note_next[NOTE_END_OVERRUN] = (rec_cause_reg == `VRX_ABORT_OVERRUN);
          note_next[NOTE_END_OVERFLOW] = (rec_cause_reg != `VRX_ABORT_OVERRUN);
          cur_open_next = 1'b0;
          cur_phase_next = 32'd0;
          dist_next = m_dist;
        end else begin
          release_next = cur_reserved_reg;
          cur_reserved_next = 1'b0;
          dist_next = n_dist;
        end
        cur_state_next = `VRX_STATE_SEARCH;
        cur_count_next = 4'd0;
        job_type_next = `VRX_TYPE_SEARCH;
        job_mode_next = `VRX_MODE_UP;
        proc_next = P_ADV_SUM;
      end

      // Disable completes once nothing is outstanding
      P_CLOSE: begin
        if (cur_open_reg) begin
          end_status_next = (cur_state_reg == `VRX_STATE_PAYLOAD &&
                             cur_sent_reg == {1'b0, nsym_m1} + 1'b1) ? `VRX_END_OK :
              `VRX_END_DISABLED;
          burst_next = 1'b1;
          burst_type_next = `VRX_BURST_END;
          note_next[NOTE_PACKET_END] = 1'b1;
          cur_open_next = 1'b0;
        end
        release_next = cur_reserved_reg;
        cur_reserved_next = 1'b0;
        cur_active_next = 1'b0;
        cur_cancel_next = 1'b0;
        cur_state_next = `VRX_STATE_IDLE;
        proc_next = P_BURST;
      end

      P_ADV_SUM: begin
        sum_index_next = {1'b0, cur_start_reg} + {{(IDX_W + 1 - DIST_W) {1'b0}}, dist_reg};
        sum_slot_next = {3'd0, cur_slot_reg} + {1'b0, dist_reg};
        has_job_next = 1'b1;
        proc_next = P_ADV_WRAP;
      end

      P_ADV_WRAP: begin
        cur_start_next = index_wraps ? {2'b00, sum_index_reg[IDX_W-3:0]} : sum_index_reg[IDX_W-1:0];
        if (!slot_less_two[SLOT_W+2]) cur_slot_next = slot_less_two[SLOT_W-1:0];
        else if (!slot_less_one[SLOT_W+2]) cur_slot_next = slot_less_one[SLOT_W-1:0];
        else cur_slot_next = sum_slot_reg[SLOT_W-1:0];
        proc_next = need_offset_reg ? P_OFF_DIFF : P_BURST;
      end

      // OFFSET = header start minus captured index in Q25.6. The INDEX_MOD wrap drops
      // out of the low 26 bits because 3 x 2^30 is a multiple of 2^26.
      P_OFF_DIFF: begin
        cur_offset_next = {off_diff[25:0], 6'd0};
        proc_next = P_BURST;
      end

      P_BURST: begin
        if (!burst_reg) begin
          proc_next = has_job_reg ? P_JOB_PREP : P_STORE;
        end else begin
          burst_valid = 1'b1;
          if (burst_ready) begin
            burst_next = 1'b0;
            if (burst_type_reg == `VRX_BURST_END) cur_sequence_next = cur_sequence_reg + 32'd1;
            proc_next = has_job_reg ? P_JOB_PREP : P_STORE;
          end
        end
      end

      P_JOB_PREP: begin
        job_desc_next = {`VRX_JOB_W{1'b0}};
        job_desc_next[`VRX_JOB_CH] = sel_reg;
        job_desc_next[`VRX_JOB_GEN] = cur_gen_reg;
        job_desc_next[`VRX_JOB_TYPE] = job_type_reg;
        job_desc_next[`VRX_JOB_MODE] = job_mode_reg;
        job_desc_next[`VRX_JOB_LOG2N] = job_ofdm ? 4'd6 + {2'b00, m_code} : cur_sf_reg;
        job_desc_next[`VRX_JOB_RATE] = cur_rate_reg;
        job_desc_next[`VRX_JOB_START] = cur_start_reg;
        job_desc_next[`VRX_JOB_SLOT] = cur_slot_reg;
        job_desc_next[`VRX_JOB_FREQ] = job_corrected ? nu : 32'd0;
        job_desc_next[`VRX_JOB_PHASE] = job_ofdm ? cur_phase_reg : 32'd0;
        job_desc_next[`VRX_JOB_AUX] = job_ofdm ? job_aux : 16'd0;
        job_desc_next[`VRX_JOB_RESERVE] = job_reserve_reg;
        proc_next = P_JOB;
      end

      P_JOB: begin
        if (job_ready) begin
          cur_outstanding_next = 1'b1;
          proc_next = P_STORE;
        end
      end

      P_STORE: begin
        ctx_next[sel_reg*CTX_W+:CTX_W] = cur_packed;
        state_next[sel_reg*3+:3] = cur_state_reg;
        active_next = (active_reg & ~sel_mask) | (sel_mask & {NC{cur_active_reg}});
        cancel_next = (cancel_reg & ~sel_mask) | (sel_mask & {NC{cur_cancel_reg}});
        outstanding_next = (outstanding_reg & ~sel_mask) | (sel_mask & {NC{cur_outstanding_reg}});
        gen_next = (gen_reg & ~sel_mask) | (sel_mask & {NC{cur_gen_reg}});
        proc_next = P_IDLE;
      end

      default: proc_next = P_IDLE;
    endcase
  end

  // Store-step pulses
  wire store = (proc_reg == P_STORE);
  wire [NC-1:0] store_mask = sel_mask & {NC{store}};

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= {NC{1'b0}};
      cancel_reg <= {NC{1'b0}};
      outstanding_reg <= {NC{1'b0}};
      gen_reg <= {NC{1'b0}};
      off_request_reg <= {NC{1'b0}};
      state_reg <= {3 * NC{1'b0}};
      ctx_reg <= {NC * CTX_W{1'b0}};
      proc_reg <= P_IDLE;
      event_reg <= EV_ON;
      sel_reg <= 3'd0;
      rec_bin_reg <= {BIN_W{1'b0}};
      rec_par_reg <= 1'b0;
      rec_exp_reg <= {EXP_W{1'b0}};
      rec_peak_reg <= {POWER_W{1'b0}};
      rec_total_reg <= {TOTAL_W{1'b0}};
      rec_gen_reg <= 1'b0;
      rec_cause_reg <= 2'd0;
      cur_sf_reg <= SF_MIN;
      cur_rate_reg <= 2'd0;
      cur_s1_reg <= 12'd0;
      cur_s2_reg <= 12'd0;
      cur_log2k_reg <= 2'd0;
      cur_eq_reg <= 1'b0;
      cur_llr_shift_reg <= 5'd0;
      cur_start_reg <= {IDX_W{1'b0}};
      cur_slot_reg <= {SLOT_W{1'b0}};
      cur_count_reg <= 4'd0;
      cur_b0_reg <= {BIN_W{1'b0}};
      cur_run_sum_reg <= 5'd0;
      cur_sum_total_reg <= {SUM_TOTAL_W{1'b0}};
      cur_sum_peak_reg <= {SUM_PEAK_W{1'b0}};
      cur_sum_exp_reg <= {EXP_W{1'b0}};
      cur_d1_bin_reg <= {BIN_W{1'b0}};
      cur_d1_power_reg <= {POWER_W{1'b0}};
      cur_d1_exp_reg <= {EXP_W{1'b0}};
      cur_f_reg <= {OFF_W{1'b0}};
      cur_t_reg <= {OFF_W{1'b0}};
      cur_rssi_reg <= 16'd0;
      cur_snr_reg <= 16'd0;
      cur_cap_ts_reg <= 64'd0;
      cur_offset_reg <= 32'd0;
      cur_hdr_reg <= 26'd0;
      cur_pad_reg <= 1'b0;
      cur_pos_reg <= 7'd0;
      cur_sent_reg <= {SENT_W{1'b0}};
      cur_phase_reg <= 32'd0;
      cur_sequence_reg <= 32'd0;
      cur_reserved_reg <= 1'b0;
      cur_open_reg <= 1'b0;
      cur_state_reg <= `VRX_STATE_IDLE;
      cur_active_reg <= 1'b0;
      cur_cancel_reg <= 1'b0;
      cur_outstanding_reg <= 1'b0;
      cur_gen_reg <= 1'b0;
      diff_a_reg <= {BIN_W{1'b0}};
      diff_b_reg <= {BIN_W{1'b0}};
      cmp_a_reg <= {(POWER_W + 1) {1'b0}};
      cmp_b_reg <= {(POWER_W + 1) {1'b0}};
      stronger_reg <= 1'b0;
      f2_reg <= {(OFF_W + 1) {1'b0}};
      word_reg <= 10'd0;
      step_reg <= 32'd0;
      dist_reg <= {DIST_W{1'b0}};
      sum_index_reg <= {(IDX_W + 1) {1'b0}};
      sum_slot_reg <= {(SLOT_W + 3) {1'b0}};
      cap_work_reg <= 26'd0;
      need_offset_reg <= 1'b0;
      has_job_reg <= 1'b0;
      job_type_reg <= `VRX_TYPE_SEARCH;
      job_mode_reg <= `VRX_MODE_UP;
      job_last_reg <= 1'b0;
      job_train_reg <= 1'b0;
      job_reserve_reg <= 8'd0;
      job_desc_reg <= {`VRX_JOB_W{1'b0}};
      burst_reg <= 1'b0;
      burst_type_reg <= `VRX_BURST_META;
      end_status_reg <= `VRX_END_OK;
      release_reg <= 1'b0;
      note_reg <= {NOTE_W{1'b0}};
      ev_detect_reg <= {NC{1'b0}};
      ev_sync_fail_reg <= {NC{1'b0}};
      ev_header_error_reg <= {NC{1'b0}};
      ev_packet_reg <= {NC{1'b0}};
      ev_end_overflow_reg <= {NC{1'b0}};
      ev_end_overrun_reg <= {NC{1'b0}};
      ev_packet_end_reg <= {NC{1'b0}};
      st_valid_reg <= 1'b0;
      st_end_valid_reg <= 1'b0;
      st_ch_reg <= 3'd0;
      st_header_reg <= 26'd0;
      st_freq_reg <= 20'd0;
      st_time_reg <= 20'd0;
      st_rssi_reg <= 16'd0;
      st_snr_reg <= 16'd0;
      st_end_status_reg <= 8'd0;
      credit_release_reg <= 1'b0;
    end else begin
      active_reg <= active_next;
      cancel_reg <= cancel_next;
      outstanding_reg <= outstanding_next;
      gen_reg <= gen_next;
      off_request_reg <= off_request_next;
      state_reg <= state_next;
      ctx_reg <= ctx_next;
      proc_reg <= proc_next;
      event_reg <= event_next;
      sel_reg <= sel_next;
      rec_bin_reg <= rec_bin_next;
      rec_par_reg <= rec_par_next;
      rec_exp_reg <= rec_exp_next;
      rec_peak_reg <= rec_peak_next;
      rec_total_reg <= rec_total_next;
      rec_gen_reg <= rec_gen_next;
      rec_cause_reg <= rec_cause_next;
      cur_sf_reg <= cur_sf_next;
      cur_rate_reg <= cur_rate_next;
      cur_s1_reg <= cur_s1_next;
      cur_s2_reg <= cur_s2_next;
      cur_log2k_reg <= cur_log2k_next;
      cur_eq_reg <= cur_eq_next;
      cur_llr_shift_reg <= cur_llr_shift_next;
      cur_start_reg <= cur_start_next;
      cur_slot_reg <= cur_slot_next;
      cur_count_reg <= cur_count_next;
      cur_b0_reg <= cur_b0_next;
      cur_run_sum_reg <= cur_run_sum_next;
      cur_sum_total_reg <= cur_sum_total_next;
      cur_sum_peak_reg <= cur_sum_peak_next;
      cur_sum_exp_reg <= cur_sum_exp_next;
      cur_d1_bin_reg <= cur_d1_bin_next;
      cur_d1_power_reg <= cur_d1_power_next;
      cur_d1_exp_reg <= cur_d1_exp_next;
      cur_f_reg <= cur_f_next;
      cur_t_reg <= cur_t_next;
      cur_rssi_reg <= cur_rssi_next;
      cur_snr_reg <= cur_snr_next;
      cur_cap_ts_reg <= cur_cap_ts_next;
      cur_offset_reg <= cur_offset_next;
      cur_hdr_reg <= cur_hdr_next;
      cur_pad_reg <= cur_pad_next;
      cur_pos_reg <= cur_pos_next;
      cur_sent_reg <= cur_sent_next;
      cur_phase_reg <= cur_phase_next;
      cur_sequence_reg <= cur_sequence_next;
      cur_reserved_reg <= cur_reserved_next;
      cur_open_reg <= cur_open_next;
      cur_state_reg <= cur_state_next;
      cur_active_reg <= cur_active_next;
      cur_cancel_reg <= cur_cancel_next;
      cur_outstanding_reg <= cur_outstanding_next;
      cur_gen_reg <= cur_gen_next;
      diff_a_reg <= diff_a_next;
      diff_b_reg <= diff_b_next;
      cmp_a_reg <= cmp_a_next;
      cmp_b_reg <= cmp_b_next;
      stronger_reg <= stronger_next;
      f2_reg <= f2_next;
      word_reg <= word_next;
      step_reg <= step_next;
      dist_reg <= dist_next;
      sum_index_reg <= sum_index_next;
      sum_slot_reg <= sum_slot_next;
      cap_work_reg <= cap_work_next;
      need_offset_reg <= need_offset_next;
      has_job_reg <= has_job_next;
      job_type_reg <= job_type_next;
      job_mode_reg <= job_mode_next;
      job_last_reg <= job_last_next;
      job_train_reg <= job_train_next;
      job_reserve_reg <= job_reserve_next;
      job_desc_reg <= job_desc_next;
      burst_reg <= burst_next;
      burst_type_reg <= burst_type_next;
      end_status_reg <= end_status_next;
      release_reg <= release_next;
      note_reg <= note_next;
      ev_detect_reg <= store_mask & {NC{note_reg[NOTE_DETECT]}};
      ev_sync_fail_reg <= store_mask & {NC{note_reg[NOTE_SYNC_FAIL]}};
      ev_header_error_reg <= store_mask & {NC{note_reg[NOTE_HEADER_ERROR]}};
      ev_packet_reg <= store_mask & {NC{note_reg[NOTE_PACKET]}};
      ev_end_overflow_reg <= store_mask & {NC{note_reg[NOTE_END_OVERFLOW]}};
      ev_end_overrun_reg <= store_mask & {NC{note_reg[NOTE_END_OVERRUN]}};
      ev_packet_end_reg <= store_mask & {NC{note_reg[NOTE_PACKET_END]}};
      st_valid_reg <= store & note_reg[NOTE_PACKET];
      st_end_valid_reg <= store & note_reg[NOTE_PACKET_END];
      credit_release_reg <= store & release_reg;
      if (store) begin
        st_ch_reg <= sel_reg;
        st_header_reg <= cur_hdr_reg;
        st_freq_reg <= f_q6;
        st_time_reg <= t_q6;
        st_rssi_reg <= cur_rssi_reg;
        st_snr_reg <= cur_snr_reg;
        st_end_status_reg <= end_status_reg;
      end
    end
  end

  assign ch_active = active_reg;
  assign ch_cancel = cancel_reg;
  assign ch_state = state_reg;
  assign ch_pending = cfg_enable & (cancel_reg | off_request_reg);

  assign abort_ready = record_open;
  assign pk_ready = record_open & ~abort_valid;
  assign of_ready = record_open & ~abort_valid & ~pk_valid;

  assign job_valid = (proc_reg == P_JOB);
  assign job_desc = job_desc_reg;

  assign credit_release_valid = credit_release_reg;
  assign credit_release_count = `VRX_PACKET_RESERVE;

  assign ev_detect = ev_detect_reg;
  assign ev_sync_fail = ev_sync_fail_reg;
  assign ev_header_error = ev_header_error_reg;
  assign ev_packet = ev_packet_reg;
  assign ev_capture = {NC{1'b0}};
  assign ev_end_overflow = ev_end_overflow_reg;
  assign ev_end_overrun = ev_end_overrun_reg;
  assign ev_packet_end = ev_packet_end_reg;

  assign st_valid = st_valid_reg;
  assign st_ch = st_ch_reg;
  assign st_header = st_header_reg;
  assign st_freq = st_freq_reg;
  assign st_time = st_time_reg;
  assign st_rssi = st_rssi_reg;
  assign st_snr = st_snr_reg;
  assign st_end_valid = st_end_valid_reg;
  assign st_end_ch = st_ch_reg;
  assign st_end_status = st_end_status_reg;

endmodule

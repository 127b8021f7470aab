// Channel receive sequencer. Each channel keeps its context in vrx_sync_store,
// and the shared machine in vrx_sync_control takes one event at a time, runs it
// through the step unit of the channel's state and writes the channel's next
// window to vrx_sched as a job. Metadata and end status leave as bursts on
// m_ctl, and event pulses and packet status follow each write-back.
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
    output wire [   NUM_CHANNELS-1:0] ch_live,
    output wire [   NUM_CHANNELS-1:0] ch_pending,
    output wire [ 3*NUM_CHANNELS-1:0] ch_state,
    output wire                       job_valid,
    input  wire                       job_ready,
    output wire [     `VRX_JOB_W-1:0] job_desc,
    output wire                       job_pair,
    output wire [     `VRX_JOB_W-1:0] job_second,
    output wire [   NUM_CHANNELS-1:0] ch_cancel,
    input  wire                       abort_valid,
    output wire                       abort_ready,
    input  wire [                2:0] abort_ch,
    input  wire                       abort_gen,
    input  wire [                1:0] abort_cause,
    input  wire                       abort_first_done,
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

  localparam CTX_W = `VRX_CTX_W;
  localparam PLAN_W = `VRX_PLAN_W;
  localparam OFF_W = `VRX_CTX_OFF_W;
  localparam SENT_W = 11;

  // Working copy of the selected channel
  wire [2:0] sel;
  wire [CTX_W-1:0] work;
  wire active;
  wire cancel;
  wire outstanding;
  wire paired;
  wire gen;
  wire held;
  wire [1:0] held_cause;
  wire [PLAN_W-1:0] plan;
  wire activate;
  wire store;
  wire store_off;
  wire burst_valid;
  wire burst_ready;

  // Settings and capture of the selected channel
  wire [CTX_W-1:0] fresh_work;
  wire [2:0] sel_cap_k;
  wire [11:0] sel_cap_thr;
  wire [63:0] sel_cap_timestamp;
  wire [23:0] sel_cap_index;

  vrx_sync_select #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_SF      (MAX_SF),
      .INDEX_START (INDEX_START)
  ) u_select (
      .sel              (sel),
      .cfg_eq_capture   (cfg_eq_capture),
      .cfg_sf           (cfg_sf),
      .cfg_bw           (cfg_bw),
      .cfg_det_log2k    (cfg_det_log2k),
      .cfg_cap_k        (cfg_cap_k),
      .cfg_cap_thr      (cfg_cap_thr),
      .cfg_s1           (cfg_s1),
      .cfg_s2           (cfg_s2),
      .cfg_llr_shift    (cfg_llr_shift),
      .cap_timestamp    (cap_timestamp),
      .cap_index        (cap_index),
      .fresh_work       (fresh_work),
      .sel_cap_k        (sel_cap_k),
      .sel_cap_thr      (sel_cap_thr),
      .sel_cap_timestamp(sel_cap_timestamp),
      .sel_cap_index    (sel_cap_index)
  );

  // Context store
  wire [CTX_W-1:0] load_work;
  wire load_active;
  wire load_cancel;
  wire load_outstanding;
  wire load_paired;
  wire load_gen;
  wire load_held;
  wire [1:0] load_held_cause;
  wire [NUM_CHANNELS-1:0] off_pending;
  wire [NUM_CHANNELS-1:0] on_pending;

  vrx_sync_store #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_store (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_enable       (cfg_enable),
      .sel              (sel),
      .activate         (activate),
      .store            (store),
      .store_off        (store_off),
      .store_work       (work),
      .store_active     (active),
      .store_cancel     (cancel),
      .store_outstanding(outstanding),
      .store_paired     (paired),
      .store_gen        (gen),
      .store_held       (held),
      .store_held_cause (held_cause),
      .load_work        (load_work),
      .load_active      (load_active),
      .load_cancel      (load_cancel),
      .load_outstanding (load_outstanding),
      .load_paired      (load_paired),
      .load_gen         (load_gen),
      .load_held        (load_held),
      .load_held_cause  (load_held_cause),
      .off_pending      (off_pending),
      .on_pending       (on_pending),
      .ch_active        (ch_active),
      .ch_cancel        (ch_cancel),
      .ch_live          (ch_live),
      .ch_state         (ch_state),
      .ch_pending       (ch_pending)
  );

  // Shared machine with its step units
  vrx_sync_control #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_SF      (MAX_SF)
  ) u_control (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort_valid      (abort_valid),
      .abort_ready      (abort_ready),
      .abort_ch         (abort_ch),
      .abort_gen        (abort_gen),
      .abort_cause      (abort_cause),
      .abort_first_done (abort_first_done),
      .pk_valid         (pk_valid),
      .pk_ready         (pk_ready),
      .pk_record        (pk_record),
      .of_valid         (of_valid),
      .of_ready         (of_ready),
      .of_record        (of_record),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job_desc         (job_desc),
      .job_pair         (job_pair),
      .job_second       (job_second),
      .off_pending      (off_pending),
      .on_pending       (on_pending),
      .fresh_work       (fresh_work),
      .sel_cap_k        (sel_cap_k),
      .sel_cap_thr      (sel_cap_thr),
      .sel_cap_timestamp(sel_cap_timestamp),
      .sel_cap_index    (sel_cap_index),
      .load_work        (load_work),
      .load_active      (load_active),
      .load_cancel      (load_cancel),
      .load_outstanding (load_outstanding),
      .load_paired      (load_paired),
      .load_gen         (load_gen),
      .load_held        (load_held),
      .load_held_cause  (load_held_cause),
      .sel              (sel),
      .activate         (activate),
      .store            (store),
      .store_off        (store_off),
      .work             (work),
      .active           (active),
      .cancel           (cancel),
      .outstanding      (outstanding),
      .paired           (paired),
      .gen              (gen),
      .held             (held),
      .held_cause       (held_cause),
      .plan             (plan),
      .burst_valid      (burst_valid),
      .burst_ready      (burst_ready)
  );

  // Working fields
  wire [3:0] cur_sf = work[`VRX_CTX_SF];
  wire [1:0] cur_rate = work[`VRX_CTX_RATE];
  wire [OFF_W-1:0] cur_f = work[`VRX_CTX_F];
  wire [OFF_W-1:0] cur_t = work[`VRX_CTX_T];
  wire [15:0] cur_rssi = work[`VRX_CTX_RSSI];
  wire [15:0] cur_snr = work[`VRX_CTX_SNR];
  wire [63:0] cur_cap_ts = work[`VRX_CTX_CAP_TS];
  wire [31:0] cur_offset = work[`VRX_CTX_OFFSET];
  wire [25:0] cur_hdr = work[`VRX_CTX_HDR];
  wire [SENT_W-1:0] cur_sent = work[`VRX_CTX_SENT];
  wire [31:0] cur_sequence = work[`VRX_CTX_SEQUENCE];

  wire [1:0] burst_type = plan[`VRX_PLAN_BURST_TYPE];
  wire [7:0] end_status = plan[`VRX_PLAN_END_STATUS];

  // The job fields of the plan are used inside vrx_sync_control alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PLAN_W-1:0] plan_unused = plan;
  /* verilator lint_on UNUSEDSIGNAL */

  // Control bursts
  wire [63:0] meta_word1 = {cur_sequence, cur_offset};
  wire [63:0] meta_word2 = {24'd0, cur_t, cur_f};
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
      .req_ch     (sel),
      .req_data   (burst_data),
      .m_ctl_valid(m_ctl_valid),
      .m_ctl_ready(m_ctl_ready),
      .m_ctl_data (m_ctl_data),
      .m_ctl_last (m_ctl_last),
      .m_ctl_ch   (m_ctl_ch),
      .m_ctl_type (m_ctl_type)
  );

  // Event pulses and status
  vrx_sync_status #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_status (
      .clk                 (clk),
      .rst_n               (rst_n),
      .store               (store),
      .sel                 (sel),
      .note                (plan[`VRX_PLAN_NOTE]),
      .release_credits     (plan[`VRX_PLAN_RELEASE]),
      .header              (cur_hdr),
      .freq                (cur_f),
      .time_offset         (cur_t),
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

  assign credit_release_count = `VRX_PACKET_RESERVE;

endmodule

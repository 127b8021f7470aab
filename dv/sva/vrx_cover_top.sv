// Cover points of the block as seen at vrx_top
`include "vrx_defs.vh"

module vrx_cover_top #(
    parameter NUM_CHANNELS = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_axis_tvalid,
    input logic [               2:0] s_axis_tuser,
    input logic                      m_axis_tvalid,
    input logic                      s_apb_psel,
    input logic                      s_apb_penable,
    input logic [  NUM_CHANNELS-1:0] cfg_enable,
    input logic [  NUM_CHANNELS-1:0] ch_active,
    input logic [3*NUM_CHANNELS-1:0] ch_state,
    input logic [  NUM_CHANNELS-1:0] job_held,
    input logic                      disp_valid,
    input logic                      disp_ready,
    input logic [    `VRX_JOB_W-1:0] disp_desc,
    input logic                      fft_owned,
    input logic [  NUM_CHANNELS-1:0] ev_capture,
    input logic                      st_end_valid,
    input logic [               7:0] st_end_status
);

  localparam int NC = NUM_CHANNELS;

  default clocking cb @(posedge clk);
  endclocking

  // Jobs taken by the FFT
  logic       accepted;
  logic [2:0] job_type;
  logic [3:0] job_log2n;
  logic [1:0] job_rate;
  logic [1:0] job_mod;
  logic       header_job;
  logic       payload_job;

  assign accepted = disp_valid && disp_ready;
  assign job_type = disp_desc[`VRX_JOB_TYPE];
  assign job_log2n = disp_desc[`VRX_JOB_LOG2N];
  assign job_rate = disp_desc[`VRX_JOB_RATE];
  assign job_mod = disp_desc[`VRX_JOB_AUX][`VRX_AUX_MOD];
  assign header_job = accepted && job_type == `VRX_TYPE_HEADER;
  assign payload_job = accepted && job_type == `VRX_TYPE_PAYLOAD;

  // Channel state at a disable, padded to eight channels
  logic [7:0] enable_prev;
  logic [7:0] enable_now;
  logic [7:0] active_now;
  logic [7:0] disabled;
  logic [7:0] disabled_in_traffic;
  logic [7:0] disabled_in[0:7];

  always_comb begin
    enable_now = '0;
    active_now = '0;
    disabled_in_traffic = '0;
    for (int s = 0; s < 8; s++) disabled_in[s] = '0;
    for (int c = 0; c < NC; c++) begin
      enable_now[c] = cfg_enable[c];
      active_now[c] = ch_active[c];
    end
    disabled = enable_prev & ~enable_now;
    for (int c = 0; c < NC; c++) begin
      disabled_in[ch_state[3*c+:3]][c] = disabled[c];
      disabled_in_traffic[c] = disabled[c] && ch_active[c] && job_held[c];
    end
  end

  // A channel cut with a job queued or running, until it is active again
  logic [7:0] restart_reg;
  logic [7:0] first_active;
  logic [7:0] first_access;
  logic [7:0] active_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_prev <= '0;
      active_prev <= '0;
      restart_reg <= '0;
    end else begin
      enable_prev <= enable_now;
      active_prev <= active_now;
      restart_reg <= (restart_reg | disabled_in_traffic) & ~first_active;
    end
  end

  // An access is an APB setup phase or a sample of the channel
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      first_active[c] = active_now[c] && !active_prev[c];
      first_access[c] = restart_reg[c] && first_active[c] &&
          ((s_apb_psel && !s_apb_penable) || (s_axis_tvalid && s_axis_tuser == c[2:0]));
    end
  end

  // Set once at the first release of reset, and never cleared
  bit released;

  initial begin
    released = 1'b0;
    @(posedge clk iff rst_n);
    released = 1'b1;
  end

  // End status of every packet
  cover_end_ok :
  cover property (disable iff (!rst_n) st_end_valid && st_end_status == `VRX_END_OK);
  cover_end_overflow :
  cover property (disable iff (!rst_n) st_end_valid && st_end_status == `VRX_END_OVERFLOW);
  cover_end_overrun :
  cover property (disable iff (!rst_n) st_end_valid && st_end_status == `VRX_END_OVERRUN);
  cover_end_disabled :
  cover property (disable iff (!rst_n) st_end_valid && st_end_status == `VRX_END_DISABLED);

  cover_capture :
  cover property (disable iff (!rst_n) ev_capture != '0);

  // Packets at every SF reach their header
  cover_header_sf7 :
  cover property (disable iff (!rst_n) header_job && job_log2n == 4'd7);
  cover_header_sf8 :
  cover property (disable iff (!rst_n) header_job && job_log2n == 4'd8);
  cover_header_sf9 :
  cover property (disable iff (!rst_n) header_job && job_log2n == 4'd9);
  cover_header_sf10 :
  cover property (disable iff (!rst_n) header_job && job_log2n == 4'd10);
  cover_header_sf11 :
  cover property (disable iff (!rst_n) header_job && job_log2n == 4'd11);
  cover_header_sf12 :
  cover property (disable iff (!rst_n) header_job && job_log2n == 4'd12);

  // Payload symbols at every bandwidth, M and modulation
  cover_payload_500k :
  cover property (disable iff (!rst_n) payload_job && job_rate == 2'd0);
  cover_payload_250k :
  cover property (disable iff (!rst_n) payload_job && job_rate == 2'd1);
  cover_payload_125k :
  cover property (disable iff (!rst_n) payload_job && job_rate == 2'd2);
  cover_payload_m64 :
  cover property (disable iff (!rst_n) payload_job && job_log2n == 4'd6);
  cover_payload_m128 :
  cover property (disable iff (!rst_n) payload_job && job_log2n == 4'd7);
  cover_payload_m256 :
  cover property (disable iff (!rst_n) payload_job && job_log2n == 4'd8);
  cover_payload_bpsk :
  cover property (disable iff (!rst_n) payload_job && job_mod == `VRX_MOD_BPSK);
  cover_payload_qpsk :
  cover property (disable iff (!rst_n) payload_job && job_mod == `VRX_MOD_QPSK);
  cover_payload_qam16 :
  cover property (disable iff (!rst_n) payload_job && job_mod == `VRX_MOD_QAM16);

  // ENABLE cleared in every active channel state
  cover_disable_search :
  cover property (disable iff (!rst_n) disabled_in[`VRX_STATE_SEARCH] != '0);
  cover_disable_align :
  cover property (disable iff (!rst_n) disabled_in[`VRX_STATE_ALIGN] != '0);
  cover_disable_sync :
  cover property (disable iff (!rst_n) disabled_in[`VRX_STATE_SYNC] != '0);
  cover_disable_down :
  cover property (disable iff (!rst_n) disabled_in[`VRX_STATE_DOWN] != '0);
  cover_disable_header :
  cover property (disable iff (!rst_n) disabled_in[`VRX_STATE_HEADER] != '0);
  cover_disable_training :
  cover property (disable iff (!rst_n) disabled_in[`VRX_STATE_TRAINING] != '0);
  cover_disable_payload :
  cover property (disable iff (!rst_n) disabled_in[`VRX_STATE_PAYLOAD] != '0);

  // Block reset under traffic, and both ports used in the first cycle after it.
  // These sample rst_n itself, so they have no disable. The state before the
  // first reset is random, so only resets after the first release count.
  cover_reset_mid_traffic :
  cover property (released && $fell(rst_n) && (m_axis_tvalid || fft_owned));
  cover_reset_first_apb :
  cover property (released && $rose(rst_n) && s_apb_psel);
  cover_reset_first_sample :
  cover property (released && $rose(rst_n) && s_axis_tvalid);

  // Each channel's own reset: ENABLE cleared while the channel has a job in
  // the scheduler, then an access in the first cycle it is active again
  cover_enable_cut_ch0 :
  cover property (disable iff (!rst_n) disabled_in_traffic[0]);
  cover_enable_cut_ch1 :
  cover property (disable iff (!rst_n) disabled_in_traffic[1]);
  cover_enable_cut_ch2 :
  cover property (disable iff (!rst_n) disabled_in_traffic[2]);
  cover_enable_cut_ch3 :
  cover property (disable iff (!rst_n) disabled_in_traffic[3]);
  cover_enable_cut_ch4 :
  cover property (disable iff (!rst_n) disabled_in_traffic[4]);
  cover_enable_cut_ch5 :
  cover property (disable iff (!rst_n) disabled_in_traffic[5]);
  cover_enable_cut_ch6 :
  cover property (disable iff (!rst_n) disabled_in_traffic[6]);
  cover_enable_cut_ch7 :
  cover property (disable iff (!rst_n) disabled_in_traffic[7]);
  cover_enable_first_access_ch0 :
  cover property (disable iff (!rst_n) first_access[0]);
  cover_enable_first_access_ch1 :
  cover property (disable iff (!rst_n) first_access[1]);
  cover_enable_first_access_ch2 :
  cover property (disable iff (!rst_n) first_access[2]);
  cover_enable_first_access_ch3 :
  cover property (disable iff (!rst_n) first_access[3]);
  cover_enable_first_access_ch4 :
  cover property (disable iff (!rst_n) first_access[4]);
  cover_enable_first_access_ch5 :
  cover property (disable iff (!rst_n) first_access[5]);
  cover_enable_first_access_ch6 :
  cover property (disable iff (!rst_n) first_access[6]);
  cover_enable_first_access_ch7 :
  cover property (disable iff (!rst_n) first_access[7]);

endmodule

bind vrx_top vrx_cover_top #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_cover_top (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tuser (s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .cfg_enable   (cfg_enable),
    .ch_active    (ch_active),
    .ch_state     (ch_state),
    .job_held     (u_sched.slot_busy),
    .disp_valid   (disp_valid),
    .disp_ready   (disp_ready),
    .disp_desc    (disp_desc),
    .fft_owned    (fft_owned),
    .ev_capture   (ev_capture),
    .st_end_valid (st_end_valid),
    .st_end_status(st_end_status)
);

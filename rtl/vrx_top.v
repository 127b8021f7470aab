// Valetudinary-RX top level
`include "vrx_defs.vh"

module vrx_top #(
    parameter NUM_CHANNELS = 8,
    parameter MAX_SF = 12,
    parameter INDEX_START = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    // sample input
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [47:0] s_axis_tdata,
    input  wire [ 2:0] s_axis_tuser,
    // packet output
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [63:0] m_axis_tdata,
    output wire [ 7:0] m_axis_tkeep,
    output wire        m_axis_tlast,
    output wire [ 2:0] m_axis_tid,
    output wire [ 1:0] m_axis_tuser,
    // registers
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq
);

  localparam NC = NUM_CHANNELS;

  // The chain bounds of the specification hold only over this range, because
  // the ring of MAX_SF 8 and 9 is too short for more than six channels
  generate
    if (NUM_CHANNELS < 1 || NUM_CHANNELS > 8 || MAX_SF < 8 || MAX_SF > 12 ||
        (MAX_SF < 10 && NUM_CHANNELS > 6)) begin : g_range
      $error(
          "vrx_top: NUM_CHANNELS %0d with MAX_SF %0d is outside the range of the chain bounds",
          NUM_CHANNELS,
          MAX_SF
      );
    end
  endgenerate

  // Configuration
  wire [                 NC-1:0] cfg_enable;
  wire [               4*NC-1:0] cfg_sf;
  wire [               2*NC-1:0] cfg_bw;
  wire [                 NC-1:0] cfg_eq_capture;
  wire [               2*NC-1:0] cfg_det_log2k;
  wire [               3*NC-1:0] cfg_cap_k;
  wire [              12*NC-1:0] cfg_s1;
  wire [              12*NC-1:0] cfg_s2;
  wire [              12*NC-1:0] cfg_par_thr;
  wire [              12*NC-1:0] cfg_cap_thr;
  wire [              32*NC-1:0] cfg_nco_freq;
  wire [              16*NC-1:0] cfg_gain;
  wire [               5*NC-1:0] cfg_llr_shift;
  wire [                   15:0] cfg_tick_cycles;
  wire [   `VRX_TIMESTAMP_W-1:0] timestamp;

  // Channel state
  wire [                 NC-1:0] ch_active;
  wire [                 NC-1:0] ch_live;
  wire [                 NC-1:0] ch_pending;
  wire [               3*NC-1:0] ch_state;
  wire [                 NC-1:0] ch_cancel;

  // Ring
  wire                           ring_rd_valid;
  wire                           ring_rd_ready;
  wire [                    2:0] ring_rd_ch;
  wire [        `VRX_SLOT_W-1:0] ring_rd_slot;
  wire                           ring_rd_data_valid;
  wire [   `VRX_RING_WORD_W-1:0] ring_rd_data;
  wire [    `VRX_INDEX_W*NC-1:0] write_count;
  wire [`VRX_TIMESTAMP_W*NC-1:0] cap_timestamp;
  wire [    `VRX_INDEX_W*NC-1:0] cap_index;

  // Jobs
  wire                           job_valid;
  wire                           job_ready;
  wire [         `VRX_JOB_W-1:0] job_desc;
  wire                           job_pair;
  wire [         `VRX_JOB_W-1:0] job_second;
  wire                           disp_valid;
  wire                           disp_ready;
  wire [         `VRX_JOB_W-1:0] disp_desc;
  wire                           fft_abort;
  wire                           fft_load_done;
  wire                           fft_xform_done;
  wire                           fft_done;
  wire                           abort_valid;
  wire                           abort_ready;
  wire [                    2:0] abort_ch;
  wire                           abort_gen;
  wire [                    1:0] abort_cause;
  wire                           abort_first_done;
  wire                           fifo_pop;
  wire                           credit_release_valid;
  wire [                    7:0] credit_release_count;
  wire                           fft_owned;

  // FFT results
  wire                           pk_res_valid;
  wire                           of_res_valid;
  wire [         `VRX_JOB_W-1:0] res_desc;
  wire [     `VRX_FFT_EXP_W-1:0] res_exp;
  wire                           pk_res_done;
  wire                           of_res_done;
  wire                           pk_rd_en;
  wire [        `VRX_FFT_AW-1:0] pk_rd_addr;
  wire                           of_rd_en;
  wire [        `VRX_FFT_AW-1:0] of_rd_addr;
  wire [    `VRX_FFT_WORD_W-1:0] buf_rd_data;

  // Records
  wire                           pk_valid;
  wire                           pk_ready;
  wire [          `VRX_PK_W-1:0] pk_record;
  wire                           of_valid;
  wire                           of_ready;
  wire [          `VRX_OF_W-1:0] of_record;

  // Shared reciprocal between vrx_peak and vrx_ofdm
  wire                           peak_recip_req;
  wire [    `VRX_RECIP_IN_W-1:0] peak_recip_value;
  wire                           peak_recip_ack;
  wire                           peak_recip_done;
  wire [   `VRX_RECIP_EXP_W-1:0] peak_recip_exp;
  wire [  `VRX_RECIP_FRAC_W-1:0] peak_recip_frac;

  // Output bursts
  wire                           llr_valid;
  wire                           llr_ready;
  wire [                   63:0] llr_data;
  wire [                    7:0] llr_keep;
  wire                           llr_last;
  wire [                    2:0] llr_ch;
  wire [                    1:0] llr_type;
  wire                           ctl_valid;
  wire                           ctl_ready;
  wire [                   63:0] ctl_data;
  wire                           ctl_last;
  wire [                    2:0] ctl_ch;
  wire [                    1:0] ctl_type;

  // Events and packet status
  wire [                 NC-1:0] ev_dropped;
  wire [                 NC-1:0] ev_saturated;
  wire                           ev_absent;
  wire [                 NC-1:0] ev_search_skip;
  wire [                 NC-1:0] ev_overflow;
  wire [                 NC-1:0] ev_detect;
  wire [                 NC-1:0] ev_sync_fail;
  wire [                 NC-1:0] ev_header_error;
  wire [                 NC-1:0] ev_packet;
  wire [                 NC-1:0] ev_capture;
  wire [                 NC-1:0] ev_end_overflow;
  wire [                 NC-1:0] ev_end_overrun;
  wire [                 NC-1:0] ev_packet_end;
  wire                           st_valid;
  wire [                    2:0] st_ch;
  wire [                   25:0] st_header;
  wire [                   19:0] st_freq;
  wire [                   19:0] st_time;
  wire [                   15:0] st_rssi;
  wire [                   15:0] st_snr;
  wire                           st_end_valid;
  wire [                    2:0] st_end_ch;
  wire [                    7:0] st_end_status;

  vrx_ingest #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_SF      (MAX_SF),
      .INDEX_START (INDEX_START)
  ) u_ingest (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .ch_active         (ch_active),
      .ch_live           (ch_live),
      .cfg_nco_freq      (cfg_nco_freq),
      .cfg_gain          (cfg_gain),
      .timestamp         (timestamp),
      .ring_rd_valid     (ring_rd_valid),
      .ring_rd_ready     (ring_rd_ready),
      .ring_rd_ch        (ring_rd_ch),
      .ring_rd_slot      (ring_rd_slot),
      .ring_rd_data_valid(ring_rd_data_valid),
      .ring_rd_data      (ring_rd_data),
      .write_count       (write_count),
      .cap_timestamp     (cap_timestamp),
      .cap_index         (cap_index),
      .ev_dropped        (ev_dropped),
      .ev_saturated      (ev_saturated),
      .ev_absent         (ev_absent)
  );

  vrx_sched #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_SF      (MAX_SF)
  ) u_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_valid           (job_valid),
      .job_ready           (job_ready),
      .job_desc            (job_desc),
      .job_pair            (job_pair),
      .job_second          (job_second),
      .ch_active           (ch_active),
      .ch_cancel           (ch_cancel),
      .write_count         (write_count),
      .cfg_tick_cycles     (cfg_tick_cycles),
      .disp_valid          (disp_valid),
      .disp_ready          (disp_ready),
      .disp_desc           (disp_desc),
      .fft_abort           (fft_abort),
      .fft_load_done       (fft_load_done),
      .fft_xform_done      (fft_xform_done),
      .fft_done            (fft_done),
      .abort_valid         (abort_valid),
      .abort_ready         (abort_ready),
      .abort_ch            (abort_ch),
      .abort_gen           (abort_gen),
      .abort_cause         (abort_cause),
      .abort_first_done    (abort_first_done),
      .fifo_pop            (fifo_pop),
      .credit_release_valid(credit_release_valid),
      .credit_release_count(credit_release_count),
      .ev_search_skip      (ev_search_skip),
      .ev_overflow         (ev_overflow),
      .fft_owned           (fft_owned)
  );

  vrx_fft #(
      .MAX_SF(MAX_SF)
  ) u_fft (
      .clk               (clk),
      .rst_n             (rst_n),
      .disp_valid        (disp_valid),
      .disp_ready        (disp_ready),
      .disp_desc         (disp_desc),
      .abort             (fft_abort),
      .load_done         (fft_load_done),
      .xform_done        (fft_xform_done),
      .done              (fft_done),
      .ring_rd_valid     (ring_rd_valid),
      .ring_rd_ready     (ring_rd_ready),
      .ring_rd_ch        (ring_rd_ch),
      .ring_rd_slot      (ring_rd_slot),
      .ring_rd_data_valid(ring_rd_data_valid),
      .ring_rd_data      (ring_rd_data),
      .pk_res_valid      (pk_res_valid),
      .of_res_valid      (of_res_valid),
      .res_desc          (res_desc),
      .res_exp           (res_exp),
      .pk_res_done       (pk_res_done),
      .of_res_done       (of_res_done),
      .pk_rd_en          (pk_rd_en),
      .pk_rd_addr        (pk_rd_addr),
      .of_rd_en          (of_rd_en),
      .of_rd_addr        (of_rd_addr),
      .buf_rd_data       (buf_rd_data)
  );

  vrx_peak #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_peak (
      .clk        (clk),
      .rst_n      (rst_n),
      .res_valid  (pk_res_valid),
      .res_desc   (res_desc),
      .res_exp    (res_exp),
      .res_done   (pk_res_done),
      .rd_en      (pk_rd_en),
      .rd_addr    (pk_rd_addr),
      .rd_data    (buf_rd_data),
      .cfg_par_thr(cfg_par_thr),
      .pk_valid   (pk_valid),
      .pk_ready   (pk_ready),
      .pk_record  (pk_record),
      .recip_req  (peak_recip_req),
      .recip_value(peak_recip_value),
      .recip_ack  (peak_recip_ack),
      .recip_done (peak_recip_done),
      .recip_exp  (peak_recip_exp),
      .recip_frac (peak_recip_frac)
  );

  vrx_ofdm #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ofdm (
      .clk             (clk),
      .rst_n           (rst_n),
      .res_valid       (of_res_valid),
      .res_desc        (res_desc),
      .res_exp         (res_exp),
      .res_done        (of_res_done),
      .rd_en           (of_rd_en),
      .rd_addr         (of_rd_addr),
      .rd_data         (buf_rd_data),
      .m_llr_valid     (llr_valid),
      .m_llr_ready     (llr_ready),
      .m_llr_data      (llr_data),
      .m_llr_keep      (llr_keep),
      .m_llr_last      (llr_last),
      .m_llr_ch        (llr_ch),
      .m_llr_type      (llr_type),
      .of_valid        (of_valid),
      .of_ready        (of_ready),
      .of_record       (of_record),
      .peak_recip_req  (peak_recip_req),
      .peak_recip_value(peak_recip_value),
      .peak_recip_ack  (peak_recip_ack),
      .peak_recip_done (peak_recip_done),
      .peak_recip_exp  (peak_recip_exp),
      .peak_recip_frac (peak_recip_frac)
  );

  vrx_sync #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_SF      (MAX_SF),
      .INDEX_START (INDEX_START)
  ) u_sync (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_enable          (cfg_enable),
      .cfg_eq_capture      (cfg_eq_capture),
      .cfg_sf              (cfg_sf),
      .cfg_bw              (cfg_bw),
      .cfg_det_log2k       (cfg_det_log2k),
      .cfg_cap_k           (cfg_cap_k),
      .cfg_cap_thr         (cfg_cap_thr),
      .cfg_s1              (cfg_s1),
      .cfg_s2              (cfg_s2),
      .cfg_llr_shift       (cfg_llr_shift),
      .ch_active           (ch_active),
      .ch_live             (ch_live),
      .ch_pending          (ch_pending),
      .ch_state            (ch_state),
      .job_valid           (job_valid),
      .job_ready           (job_ready),
      .job_desc            (job_desc),
      .job_pair            (job_pair),
      .job_second          (job_second),
      .ch_cancel           (ch_cancel),
      .abort_valid         (abort_valid),
      .abort_ready         (abort_ready),
      .abort_ch            (abort_ch),
      .abort_gen           (abort_gen),
      .abort_cause         (abort_cause),
      .abort_first_done    (abort_first_done),
      .credit_release_valid(credit_release_valid),
      .credit_release_count(credit_release_count),
      .pk_valid            (pk_valid),
      .pk_ready            (pk_ready),
      .pk_record           (pk_record),
      .of_valid            (of_valid),
      .of_ready            (of_ready),
      .of_record           (of_record),
      .cap_timestamp       (cap_timestamp),
      .cap_index           (cap_index),
      .m_ctl_valid         (ctl_valid),
      .m_ctl_ready         (ctl_ready),
      .m_ctl_data          (ctl_data),
      .m_ctl_last          (ctl_last),
      .m_ctl_ch            (ctl_ch),
      .m_ctl_type          (ctl_type),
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
      .st_end_status       (st_end_status)
  );

  vrx_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_SF      (MAX_SF)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tid     (m_axis_tid),
      .m_axis_tuser   (m_axis_tuser),
      .s_llr_valid    (llr_valid),
      .s_llr_ready    (llr_ready),
      .s_llr_data     (llr_data),
      .s_llr_keep     (llr_keep),
      .s_llr_last     (llr_last),
      .s_llr_ch       (llr_ch),
      .s_llr_type     (llr_type),
      .s_ctl_valid    (ctl_valid),
      .s_ctl_ready    (ctl_ready),
      .s_ctl_data     (ctl_data),
      .s_ctl_last     (ctl_last),
      .s_ctl_ch       (ctl_ch),
      .s_ctl_type     (ctl_type),
      .fifo_pop       (fifo_pop),
      .cfg_enable     (cfg_enable),
      .cfg_sf         (cfg_sf),
      .cfg_bw         (cfg_bw),
      .cfg_eq_capture (cfg_eq_capture),
      .cfg_det_log2k  (cfg_det_log2k),
      .cfg_cap_k      (cfg_cap_k),
      .cfg_s1         (cfg_s1),
      .cfg_s2         (cfg_s2),
      .cfg_par_thr    (cfg_par_thr),
      .cfg_cap_thr    (cfg_cap_thr),
      .cfg_nco_freq   (cfg_nco_freq),
      .cfg_gain       (cfg_gain),
      .cfg_llr_shift  (cfg_llr_shift),
      .cfg_tick_cycles(cfg_tick_cycles),
      .timestamp      (timestamp),
      .ev_dropped     (ev_dropped),
      .ev_saturated   (ev_saturated),
      .ev_absent      (ev_absent),
      .ev_search_skip (ev_search_skip),
      .ev_overflow    (ev_overflow),
      .ev_detect      (ev_detect),
      .ev_sync_fail   (ev_sync_fail),
      .ev_header_error(ev_header_error),
      .ev_packet      (ev_packet),
      .ev_capture     (ev_capture),
      .ev_end_overflow(ev_end_overflow),
      .ev_end_overrun (ev_end_overrun),
      .ev_packet_end  (ev_packet_end),
      .fft_owned      (fft_owned),
      .ch_state       (ch_state),
      .ch_pending     (ch_pending),
      .st_valid       (st_valid),
      .st_ch          (st_ch),
      .st_header      (st_header),
      .st_freq        (st_freq),
      .st_time        (st_time),
      .st_rssi        (st_rssi),
      .st_snr         (st_snr),
      .st_end_valid   (st_end_valid),
      .st_end_ch      (st_end_ch),
      .st_end_status  (st_end_status)
  );

endmodule

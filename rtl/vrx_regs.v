// APB register file, interrupt, timestamp counter and output path.
// The slave has no wait states. In the setup phase we decode the address into
// registers and sample the read data from the next-state values, which are the
// register values of the access phase, and the access phase then writes and
// answers from those registers. Channel registers sit in one vrx_regs_channel
// per channel, and the output path in vrx_out_merge.
module vrx_regs #(
    parameter NUM_CHANNELS = 8,
    parameter MAX_SF = 12
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // APB
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [               11:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       irq,
    // output stream
    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    output wire [               63:0] m_axis_tdata,
    output wire [                7:0] m_axis_tkeep,
    output wire                       m_axis_tlast,
    output wire [                2:0] m_axis_tid,
    output wire [                1:0] m_axis_tuser,
    // LLR bursts from vrx_ofdm
    input  wire                       s_llr_valid,
    output wire                       s_llr_ready,
    input  wire [               63:0] s_llr_data,
    input  wire [                7:0] s_llr_keep,
    input  wire                       s_llr_last,
    input  wire [                2:0] s_llr_ch,
    input  wire [                1:0] s_llr_type,
    // control bursts from vrx_sync
    input  wire                       s_ctl_valid,
    output wire                       s_ctl_ready,
    input  wire [               63:0] s_ctl_data,
    input  wire                       s_ctl_last,
    input  wire [                2:0] s_ctl_ch,
    input  wire [                1:0] s_ctl_type,
    output wire                       fifo_pop,
    // configuration
    output wire [   NUM_CHANNELS-1:0] cfg_enable,
    output wire [ 4*NUM_CHANNELS-1:0] cfg_sf,
    output wire [ 2*NUM_CHANNELS-1:0] cfg_bw,
    output wire [   NUM_CHANNELS-1:0] cfg_eq_capture,
    output wire [ 2*NUM_CHANNELS-1:0] cfg_det_log2k,
    output wire [ 3*NUM_CHANNELS-1:0] cfg_cap_k,
    output wire [12*NUM_CHANNELS-1:0] cfg_s1,
    output wire [12*NUM_CHANNELS-1:0] cfg_s2,
    output wire [12*NUM_CHANNELS-1:0] cfg_par_thr,
    output wire [12*NUM_CHANNELS-1:0] cfg_cap_thr,
    output wire [32*NUM_CHANNELS-1:0] cfg_nco_freq,
    output wire [16*NUM_CHANNELS-1:0] cfg_gain,
    output wire [ 5*NUM_CHANNELS-1:0] cfg_llr_shift,
    output wire [               15:0] cfg_tick_cycles,
    output wire [               63:0] timestamp,
    // events
    input  wire [   NUM_CHANNELS-1:0] ev_dropped,
    input  wire [   NUM_CHANNELS-1:0] ev_saturated,
    input  wire                       ev_absent,
    input  wire [   NUM_CHANNELS-1:0] ev_search_skip,
    input  wire [   NUM_CHANNELS-1:0] ev_overflow,
    input  wire [   NUM_CHANNELS-1:0] ev_detect,
    input  wire [   NUM_CHANNELS-1:0] ev_sync_fail,
    input  wire [   NUM_CHANNELS-1:0] ev_header_error,
    input  wire [   NUM_CHANNELS-1:0] ev_packet,
    input  wire [   NUM_CHANNELS-1:0] ev_capture,
    input  wire [   NUM_CHANNELS-1:0] ev_end_overflow,
    input  wire [   NUM_CHANNELS-1:0] ev_end_overrun,
    input  wire [   NUM_CHANNELS-1:0] ev_packet_end,
    input  wire                       fft_owned,
    // channel state and packet status
    input  wire [ 3*NUM_CHANNELS-1:0] ch_state,
    input  wire [   NUM_CHANNELS-1:0] ch_pending,
    input  wire                       st_valid,
    input  wire [                2:0] st_ch,
    input  wire [               25:0] st_header,
    input  wire [               19:0] st_freq,
    input  wire [               19:0] st_time,
    input  wire [               15:0] st_rssi,
    input  wire [               15:0] st_snr,
    input  wire                       st_end_valid,
    input  wire [                2:0] st_end_ch,
    input  wire [                7:0] st_end_status
);

  // Global word offsets
  localparam GLOBAL_ID = 6'd0;
  localparam GLOBAL_BUILD = 6'd1;
  localparam GLOBAL_TICK_CYCLES = 6'd2;
  localparam GLOBAL_IRQ_RAW = 6'd4;
  localparam GLOBAL_IRQ_ENABLE = 6'd5;
  localparam GLOBAL_IRQ_STATUS = 6'd6;
  localparam GLOBAL_TIMESTAMP_LO = 6'd8;
  localparam GLOBAL_TIMESTAMP_HI = 6'd9;
  localparam GLOBAL_TIMESTAMP_LOAD_LO = 6'd10;
  localparam GLOBAL_TIMESTAMP_LOAD_HI = 6'd11;
  localparam GLOBAL_FFT_BUSY = 6'd12;
  localparam GLOBAL_FFT_CYCLES = 6'd13;
  localparam GLOBAL_DROPPED_ABSENT = 6'd16;

  // Channel word offsets in use
  localparam CHANNEL_STATUS = 5'd5;
  localparam CHANNEL_LAST_CONFIG = 5'd9;
  localparam CHANNEL_FIRST_COUNTER = 5'd16;
  localparam CHANNEL_LAST_COUNTER = 5'd26;

  // Writable global registers, one select bit each
  localparam WRITE_TICK_CYCLES = 0;
  localparam WRITE_IRQ_RAW = 1;
  localparam WRITE_IRQ_ENABLE = 2;
  localparam WRITE_LOAD_LO = 3;
  localparam WRITE_LOAD_HI = 4;
  localparam WRITE_FFT_BUSY = 5;
  localparam WRITE_FFT_CYCLES = 6;
  localparam WRITE_DROPPED_ABSENT = 7;
  localparam GLOBAL_WRITES = 8;

  // Constants
  localparam [31:0] ID_VALUE = 32'h5652_5801;
  localparam [31:0] BUILD_VALUE = (MAX_SF << 4) + NUM_CHANNELS;
  localparam [15:0] TICK_RESET = 16'd1200;
  localparam [15:0] TICK_MIN = 16'd16;
  localparam IRQ_W = NUM_CHANNELS << 2;
  localparam [32:0] IRQ_LIMIT = 33'd1 << IRQ_W;
  localparam [31:0] IRQ_MASK = IRQ_LIMIT[31:0] - 32'd1;

  function [31:0] merge_bytes;
    input [31:0] old_word;
    input [31:0] new_word;
    input [3:0] strobe;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        merge_bytes[8*byte_index+:8] = strobe[byte_index] ? new_word[8*byte_index+:8] :
            old_word[8*byte_index+:8];
      end
    end
  endfunction

  reg                        ready_reg;
  reg  [               15:0] tick_reg;
  reg  [               31:0] irq_raw_reg;
  reg  [               31:0] irq_enable_reg;
  reg                        irq_reg;
  reg  [               31:0] timestamp_low_reg;
  reg  [               31:0] timestamp_high_reg;
  reg                        timestamp_low_ones_reg;
  reg  [               31:0] timestamp_copy_reg;
  reg  [               31:0] load_low_reg;
  reg  [               31:0] load_high_reg;

  // Decode registers, loaded in the setup phase and clear otherwise
  reg  [  GLOBAL_WRITES-1:0] global_write_reg;
  reg  [   NUM_CHANNELS-1:0] channel_write_reg;
  reg  [                4:0] channel_offset_reg;
  reg                        copy_reg;
  reg  [   NUM_CHANNELS-1:0] status_read_reg;
  reg                        error_reg;
  reg  [               31:0] read_data_reg;

  reg                        global_mapped;
  reg  [  GLOBAL_WRITES-1:0] global_write_select;
  reg  [               31:0] global_data;
  reg  [               31:0] channel_data;
  reg  [                3:0] status_live;

  wire                       decode;
  wire                       global_space;
  wire [                5:0] global_offset;
  wire                       channel_space;
  wire [                2:0] channel_index;
  wire [                4:0] channel_offset;
  wire                       channel_offset_mapped;
  wire [   NUM_CHANNELS-1:0] channel_select;
  wire                       mapped;
  wire                       copy_select;
  wire [               31:0] strobe_mask;
  wire [               31:0] irq_clear;
  wire [               31:0] irq_events;
  wire [               31:0] irq_status;
  wire [               31:0] irq_raw_next;
  wire [               31:0] irq_enable_write;
  wire [               31:0] irq_enable_next;
  wire [               15:0] tick_next;
  wire [               31:0] tick_write;
  wire [               31:0] load_low_write;
  wire [               31:0] load_low_next;
  wire [               31:0] load_high_write;
  wire [               31:0] load_high_next;
  wire                       timestamp_load;
  wire                       timestamp_low_ones_next;
  wire [               31:0] timestamp_low_count;
  wire [               31:0] timestamp_low_next;
  wire [               31:0] timestamp_high_next;
  wire [               31:0] fft_busy_count;
  wire [               31:0] fft_cycles_count;
  wire [               31:0] dropped_absent_count;
  wire [32*NUM_CHANNELS-1:0] channel_read;

  genvar channel;

  // Address decode
  // An access phase with PREADY low also decodes. That only happens in the
  // first cycle after reset, and the transfer then completes one cycle later.
  assign decode = s_apb_psel & ~(s_apb_penable & ready_reg);

  assign global_space = s_apb_paddr[11:8] == 4'd0;
  assign global_offset = s_apb_paddr[7:2];
  assign channel_space = s_apb_paddr[11:10] == 2'b01;
  assign channel_index = s_apb_paddr[9:7];
  assign channel_offset = s_apb_paddr[6:2];
  assign channel_offset_mapped = channel_offset <= CHANNEL_LAST_CONFIG ||
      (channel_offset >= CHANNEL_FIRST_COUNTER && channel_offset <= CHANNEL_LAST_COUNTER);

  always @* begin
    global_mapped = global_space;
    global_write_select = {GLOBAL_WRITES{1'b0}};
    case (global_offset)
      GLOBAL_ID, GLOBAL_BUILD, GLOBAL_IRQ_STATUS, GLOBAL_TIMESTAMP_LO, GLOBAL_TIMESTAMP_HI: ;
      GLOBAL_TICK_CYCLES: global_write_select[WRITE_TICK_CYCLES] = global_space;
      GLOBAL_IRQ_RAW: global_write_select[WRITE_IRQ_RAW] = global_space;
      GLOBAL_IRQ_ENABLE: global_write_select[WRITE_IRQ_ENABLE] = global_space;
      GLOBAL_TIMESTAMP_LOAD_LO: global_write_select[WRITE_LOAD_LO] = global_space;
      GLOBAL_TIMESTAMP_LOAD_HI: global_write_select[WRITE_LOAD_HI] = global_space;
      GLOBAL_FFT_BUSY: global_write_select[WRITE_FFT_BUSY] = global_space;
      GLOBAL_FFT_CYCLES: global_write_select[WRITE_FFT_CYCLES] = global_space;
      GLOBAL_DROPPED_ABSENT: global_write_select[WRITE_DROPPED_ABSENT] = global_space;
      default: global_mapped = 1'b0;
    endcase
  end

  assign mapped = global_mapped | (|channel_select);
  assign copy_select = decode && !s_apb_pwrite && global_mapped &&
      global_offset == GLOBAL_TIMESTAMP_LO;

  always @(posedge clk) begin
    if (!rst_n) begin
      global_write_reg   <= {GLOBAL_WRITES{1'b0}};
      channel_write_reg  <= {NUM_CHANNELS{1'b0}};
      channel_offset_reg <= 5'd0;
      copy_reg           <= 1'b0;
      status_read_reg    <= {NUM_CHANNELS{1'b0}};
      error_reg          <= 1'b0;
      read_data_reg      <= 32'd0;
    end else begin
      global_write_reg <= global_write_select & {GLOBAL_WRITES{decode & s_apb_pwrite}};
      channel_write_reg <= channel_select & {NUM_CHANNELS{decode & s_apb_pwrite}};
      channel_offset_reg <= channel_offset;
      copy_reg <= copy_select;
      status_read_reg <= (decode && !s_apb_pwrite && channel_offset == CHANNEL_STATUS) ?
          channel_select : {NUM_CHANNELS{1'b0}};
      error_reg <= decode & ~mapped;
      read_data_reg <= (decode && !s_apb_pwrite) ? (global_data | channel_data) : 32'd0;
    end
  end

  assign strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // Global registers
  assign irq_clear = global_write_reg[WRITE_IRQ_RAW] ? (s_apb_pwdata & strobe_mask) : 32'd0;
  assign irq_raw_next = (irq_raw_reg & ~irq_clear) | (irq_events & IRQ_MASK);
  assign irq_status = irq_raw_reg & irq_enable_reg;
  assign irq_enable_write = merge_bytes(irq_enable_reg, s_apb_pwdata, s_apb_pstrb) & IRQ_MASK;
  assign irq_enable_next = global_write_reg[WRITE_IRQ_ENABLE] ? irq_enable_write : irq_enable_reg;
  assign tick_write = merge_bytes({16'd0, tick_reg}, s_apb_pwdata, s_apb_pstrb);
  assign tick_next = global_write_reg[WRITE_TICK_CYCLES] ? tick_write[15:0] : tick_reg;
  assign load_low_write = merge_bytes(load_low_reg, s_apb_pwdata, s_apb_pstrb);
  assign load_low_next = global_write_reg[WRITE_LOAD_LO] ? load_low_write : load_low_reg;
  assign timestamp_load = global_write_reg[WRITE_LOAD_HI];
  assign load_high_write = merge_bytes(load_high_reg, s_apb_pwdata, s_apb_pstrb);
  assign load_high_next = timestamp_load ? load_high_write : load_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg      <= 1'b0;
      tick_reg       <= TICK_RESET;
      irq_raw_reg    <= 32'd0;
      irq_enable_reg <= 32'd0;
      irq_reg        <= 1'b0;
      load_low_reg   <= 32'd0;
      load_high_reg  <= 32'd0;
    end else begin
      ready_reg      <= 1'b1;
      tick_reg       <= tick_next;
      irq_raw_reg    <= irq_raw_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |irq_status;
      load_low_reg   <= load_low_next;
      load_high_reg  <= load_high_next;
    end
  end

  // Timestamp counter
  // The high half adds a carry flag registered one cycle ahead, which keeps the
  // 64-bit count to one 32-bit increment per stage.
  assign timestamp_low_count = timestamp_low_reg + 32'd1;
  assign timestamp_low_next = timestamp_load ? load_low_reg : timestamp_low_count;
  assign timestamp_low_ones_next = timestamp_load ? &load_low_reg :
      timestamp_low_reg == 32'hFFFF_FFFE;
  assign timestamp_high_next = timestamp_load ? load_high_next :
      timestamp_high_reg + {31'd0, timestamp_low_ones_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      timestamp_low_reg      <= 32'd0;
      timestamp_high_reg     <= 32'd0;
      timestamp_low_ones_reg <= 1'b0;
      timestamp_copy_reg     <= 32'd0;
    end else begin
      timestamp_low_reg <= timestamp_low_next;
      timestamp_high_reg <= timestamp_high_next;
      timestamp_low_ones_reg <= timestamp_low_ones_next;
      if (copy_reg) begin
        timestamp_copy_reg <= timestamp_high_reg;
      end
    end
  end

  // Global counters
  vrx_regs_counter u_fft_busy (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_en    (global_write_reg[WRITE_FFT_BUSY]),
      .write_data  (s_apb_pwdata),
      .write_strobe(s_apb_pstrb),
      .count_en    (fft_owned),
      .read_value  (fft_busy_count)
  );

  vrx_regs_counter u_fft_cycles (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_en    (global_write_reg[WRITE_FFT_CYCLES]),
      .write_data  (s_apb_pwdata),
      .write_strobe(s_apb_pstrb),
      .count_en    (1'b1),
      .read_value  (fft_cycles_count)
  );

  vrx_regs_counter u_dropped_absent (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_en    (global_write_reg[WRITE_DROPPED_ABSENT]),
      .write_data  (s_apb_pwdata),
      .write_strobe(s_apb_pstrb),
      .count_en    (ev_absent),
      .read_value  (dropped_absent_count)
  );

  // Channel registers
  generate
    for (channel = 0; channel < 8; channel = channel + 1) begin : g_channel
      localparam [2:0] CHANNEL = channel;
      if (channel < NUM_CHANNELS) begin : g_present
        wire [3:0] irq_channel;

        assign channel_select[channel] = channel_space && channel_index == CHANNEL &&
            channel_offset_mapped;

        vrx_regs_channel u_channel (
            .clk            (clk),
            .rst_n          (rst_n),
            .write_en       (channel_write_reg[channel]),
            .write_offset   (channel_offset_reg),
            .write_data     (s_apb_pwdata),
            .write_strobe   (s_apb_pstrb),
            .read_offset    (channel_offset),
            .read_data      (channel_read[32*channel+:32]),
            .ev_detect      (ev_detect[channel]),
            .ev_sync_fail   (ev_sync_fail[channel]),
            .ev_header_error(ev_header_error[channel]),
            .ev_packet      (ev_packet[channel]),
            .ev_capture     (ev_capture[channel]),
            .ev_end_overflow(ev_end_overflow[channel]),
            .ev_end_overrun (ev_end_overrun[channel]),
            .ev_search_skip (ev_search_skip[channel]),
            .ev_dropped     (ev_dropped[channel]),
            .ev_saturated   (ev_saturated[channel]),
            .ev_packet_end  (ev_packet_end[channel]),
            .ev_overflow    (ev_overflow[channel]),
            .header_update  (st_valid && st_ch == CHANNEL),
            .st_header      (st_header),
            .st_freq        (st_freq),
            .st_time        (st_time),
            .st_rssi        (st_rssi),
            .st_snr         (st_snr),
            .end_update     (st_end_valid && st_end_ch == CHANNEL),
            .st_end_status  (st_end_status),
            .cfg_enable     (cfg_enable[channel]),
            .cfg_sf         (cfg_sf[4*channel+:4]),
            .cfg_bw         (cfg_bw[2*channel+:2]),
            .cfg_eq_capture (cfg_eq_capture[channel]),
            .cfg_det_log2k  (cfg_det_log2k[2*channel+:2]),
            .cfg_cap_k      (cfg_cap_k[3*channel+:3]),
            .cfg_s1         (cfg_s1[12*channel+:12]),
            .cfg_s2         (cfg_s2[12*channel+:12]),
            .cfg_par_thr    (cfg_par_thr[12*channel+:12]),
            .cfg_cap_thr    (cfg_cap_thr[12*channel+:12]),
            .cfg_nco_freq   (cfg_nco_freq[32*channel+:32]),
            .cfg_gain       (cfg_gain[16*channel+:16]),
            .cfg_llr_shift  (cfg_llr_shift[5*channel+:5]),
            .irq_event      (irq_channel)
        );

        assign irq_events[4*channel+:4] = irq_channel;
      end else begin : g_absent
        assign irq_events[4*channel+:4] = 4'd0;
      end
    end
  endgenerate

  // Read data of the setup phase
  always @* begin
    global_data = 32'd0;
    if (global_space) begin
      case (global_offset)
        GLOBAL_ID:                global_data = ID_VALUE;
        GLOBAL_BUILD:             global_data = BUILD_VALUE;
        GLOBAL_TICK_CYCLES:       global_data = {16'd0, tick_next};
        GLOBAL_IRQ_RAW:           global_data = irq_raw_next;
        GLOBAL_IRQ_ENABLE:        global_data = irq_enable_next;
        GLOBAL_IRQ_STATUS:        global_data = irq_raw_next & irq_enable_next;
        GLOBAL_TIMESTAMP_LO:      global_data = timestamp_low_next;
        GLOBAL_TIMESTAMP_HI:      global_data = timestamp_copy_reg;
        GLOBAL_TIMESTAMP_LOAD_LO: global_data = load_low_next;
        GLOBAL_TIMESTAMP_LOAD_HI: global_data = load_high_next;
        GLOBAL_FFT_BUSY:          global_data = fft_busy_count;
        GLOBAL_FFT_CYCLES:        global_data = fft_cycles_count;
        GLOBAL_DROPPED_ABSENT:    global_data = dropped_absent_count;
        default:                  global_data = 32'd0;
      endcase
    end
  end

  always @* begin : read_channel
    integer index;
    channel_data = 32'd0;
    for (index = 0; index < NUM_CHANNELS; index = index + 1) begin
      channel_data = channel_data | (channel_read[32*index+:32] & {32{channel_select[index]}});
    end
  end

  // STATE and PENDING are inputs whose next value we cannot see, so CH_STATUS
  // takes them live in the access phase.
  always @* begin : read_status
    integer index;
    status_live = 4'd0;
    for (index = 0; index < NUM_CHANNELS; index = index + 1) begin
      status_live = status_live | ({ch_pending[index], ch_state[3*index+:3]} &
          {4{status_read_reg[index]}});
    end
  end

  assign s_apb_prdata = {read_data_reg[31:4], read_data_reg[3:0] | status_live};
  assign s_apb_pready = ready_reg;
  assign s_apb_pslverr = error_reg;

  // Outputs
  assign irq = irq_reg;
  assign cfg_tick_cycles = (tick_reg < TICK_MIN) ? TICK_MIN : tick_reg;
  assign timestamp = {timestamp_high_reg, timestamp_low_reg};

  vrx_out_merge u_out_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_ctl_valid  (s_ctl_valid),
      .s_ctl_ready  (s_ctl_ready),
      .s_ctl_data   (s_ctl_data),
      .s_ctl_last   (s_ctl_last),
      .s_ctl_ch     (s_ctl_ch),
      .s_ctl_type   (s_ctl_type),
      .s_llr_valid  (s_llr_valid),
      .s_llr_ready  (s_llr_ready),
      .s_llr_data   (s_llr_data),
      .s_llr_keep   (s_llr_keep),
      .s_llr_last   (s_llr_last),
      .s_llr_ch     (s_llr_ch),
      .s_llr_type   (s_llr_type),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tuser (m_axis_tuser),
      .fifo_pop     (fifo_pop)
  );

endmodule

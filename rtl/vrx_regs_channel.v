// Registers of one channel.
// Every register word has a next-state word, and the read mux selects from
// those: vrx_regs samples the read at the end of the APB setup phase, and the
// next-state word is exactly what the register holds in the access phase.
// STATE and PENDING of CH_STATUS read as zero here and are added by vrx_regs.
module vrx_regs_channel (
    input  wire        clk,
    input  wire        rst_n,
    // register access, offsets in words
    input  wire        write_en,
    input  wire [ 4:0] write_offset,
    input  wire [31:0] write_data,
    input  wire [ 3:0] write_strobe,
    input  wire [ 4:0] read_offset,
    output reg  [31:0] read_data,
    // events
    input  wire        ev_detect,
    input  wire        ev_sync_fail,
    input  wire        ev_header_error,
    input  wire        ev_packet,
    input  wire        ev_capture,
    input  wire        ev_end_overflow,
    input  wire        ev_end_overrun,
    input  wire        ev_search_skip,
    input  wire        ev_dropped,
    input  wire        ev_saturated,
    input  wire        ev_packet_end,
    input  wire        ev_overflow,
    // packet status
    input  wire        header_update,
    input  wire [25:0] st_header,
    input  wire [19:0] st_freq,
    input  wire [19:0] st_time,
    input  wire [15:0] st_rssi,
    input  wire [15:0] st_snr,
    input  wire        end_update,
    input  wire [ 7:0] st_end_status,
    // configuration
    output wire        cfg_enable,
    output wire [ 3:0] cfg_sf,
    output wire [ 1:0] cfg_bw,
    output wire        cfg_eq_capture,
    output wire [ 1:0] cfg_det_log2k,
    output wire [ 2:0] cfg_cap_k,
    output wire [11:0] cfg_s1,
    output wire [11:0] cfg_s2,
    output wire [11:0] cfg_par_thr,
    output wire [11:0] cfg_cap_thr,
    output wire [31:0] cfg_nco_freq,
    output wire [15:0] cfg_gain,
    output wire [ 4:0] cfg_llr_shift,
    output wire [ 3:0] irq_event
);

  // Word offsets
  localparam OFFSET_CONFIG = 5'd0;
  localparam OFFSET_SYNC_WORD = 5'd1;
  localparam OFFSET_THRESHOLD = 5'd2;
  localparam OFFSET_NCO_FREQ = 5'd3;
  localparam OFFSET_GAIN = 5'd4;
  localparam OFFSET_STATUS = 5'd5;
  localparam OFFSET_HEADER = 5'd6;
  localparam OFFSET_FREQ = 5'd7;
  localparam OFFSET_TIME = 5'd8;
  localparam OFFSET_LEVEL = 5'd9;
  localparam OFFSET_COUNTER = 5'd16;
  localparam COUNTERS = 11;

  // Reset values and defined bits
  localparam [31:0] CONFIG_RESET = 32'h0002_20C0;
  localparam [31:0] SYNC_WORD_RESET = 32'h0020_0010;
  localparam [31:0] THRESHOLD_RESET = 32'h0040_00A0;
  localparam [31:0] GAIN_RESET = 32'h000C_0100;
  localparam [31:0] CONFIG_BITS = 32'h0007_37F1;
  localparam [31:0] SYNC_WORD_BITS = 32'h0FFF_0FFF;
  localparam [31:0] THRESHOLD_BITS = 32'h0FFF_0FFF;
  localparam [31:0] GAIN_BITS = 32'h001F_FFFF;

  localparam STATUS_OVERFLOW_BIT = 4;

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

  reg                 enable_reg;
  reg  [         3:0] sf_reg;
  reg  [         1:0] bw_reg;
  reg                 eq_capture_reg;
  reg  [         1:0] det_log2k_reg;
  reg  [         2:0] cap_k_reg;
  reg  [        11:0] s1_reg;
  reg  [        11:0] s2_reg;
  reg  [        11:0] par_thr_reg;
  reg  [        11:0] cap_thr_reg;
  reg  [        31:0] nco_freq_reg;
  reg  [        15:0] gain_reg;
  reg  [         4:0] llr_shift_reg;
  reg                 overflow_reg;
  reg  [         7:0] end_status_reg;
  reg  [        25:0] header_reg;
  reg  [        19:0] freq_reg;
  reg  [        19:0] time_reg;
  reg  [        15:0] rssi_reg;
  reg  [        15:0] snr_reg;

  wire [        31:0] config_word;
  wire [        31:0] sync_word;
  wire [        31:0] threshold_word;
  wire [        31:0] gain_word;
  wire [        31:0] config_next;
  wire [        31:0] sync_word_next;
  wire [        31:0] threshold_next;
  wire [        31:0] nco_freq_next;
  wire [        31:0] gain_next;
  wire                overflow_clear;
  wire                overflow_next;
  wire [         7:0] end_status_next;
  wire [        25:0] header_next;
  wire [        19:0] freq_next;
  wire [        19:0] time_next;
  wire [        15:0] rssi_next;
  wire [        15:0] snr_next;

  wire [COUNTERS-1:0] counter_events;
  wire [        31:0] counter_value   [0:COUNTERS-1];

  genvar counter_index;

  // Register words
  assign config_word = {
    13'd0, cap_k_reg, 2'd0, det_log2k_reg, 1'b0, eq_capture_reg, bw_reg, sf_reg, 3'd0, enable_reg
  };
  assign sync_word = {4'd0, s2_reg, 4'd0, s1_reg};
  assign threshold_word = {4'd0, cap_thr_reg, 4'd0, par_thr_reg};
  assign gain_word = {11'd0, llr_shift_reg, gain_reg};

  // Writes
  assign config_next = (write_en && write_offset == OFFSET_CONFIG) ? merge_bytes(
      config_word, write_data, write_strobe
  ) & CONFIG_BITS : config_word;
  assign sync_word_next = (write_en && write_offset == OFFSET_SYNC_WORD) ? merge_bytes(
      sync_word, write_data, write_strobe
  ) & SYNC_WORD_BITS : sync_word;
  assign threshold_next = (write_en && write_offset == OFFSET_THRESHOLD) ? merge_bytes(
      threshold_word, write_data, write_strobe
  ) & THRESHOLD_BITS : threshold_word;
  assign nco_freq_next = (write_en && write_offset == OFFSET_NCO_FREQ) ? merge_bytes(
      nco_freq_reg, write_data, write_strobe
  ) : nco_freq_reg;
  assign gain_next = (write_en && write_offset == OFFSET_GAIN) ? merge_bytes(
      gain_word, write_data, write_strobe
  ) & GAIN_BITS : gain_word;

  // Status, where a new overflow wins over a clear in the same cycle
  assign overflow_clear = write_en && write_offset == OFFSET_STATUS && write_strobe[0] &&
      write_data[STATUS_OVERFLOW_BIT];
  assign overflow_next = ev_overflow | (overflow_reg & ~overflow_clear);
  assign end_status_next = end_update ? st_end_status : end_status_reg;
  assign header_next = header_update ? st_header : header_reg;
  assign freq_next = header_update ? st_freq : freq_reg;
  assign time_next = header_update ? st_time : time_reg;
  assign rssi_next = header_update ? st_rssi : rssi_reg;
  assign snr_next = header_update ? st_snr : snr_reg;

  // Configuration
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= CONFIG_RESET[0];
      sf_reg         <= CONFIG_RESET[7:4];
      bw_reg         <= CONFIG_RESET[9:8];
      eq_capture_reg <= CONFIG_RESET[10];
      det_log2k_reg  <= CONFIG_RESET[13:12];
      cap_k_reg      <= CONFIG_RESET[18:16];
      s1_reg         <= SYNC_WORD_RESET[11:0];
      s2_reg         <= SYNC_WORD_RESET[27:16];
      par_thr_reg    <= THRESHOLD_RESET[11:0];
      cap_thr_reg    <= THRESHOLD_RESET[27:16];
      nco_freq_reg   <= 32'd0;
      gain_reg       <= GAIN_RESET[15:0];
      llr_shift_reg  <= GAIN_RESET[20:16];
    end else begin
      enable_reg     <= config_next[0];
      sf_reg         <= config_next[7:4];
      bw_reg         <= config_next[9:8];
      eq_capture_reg <= config_next[10];
      det_log2k_reg  <= config_next[13:12];
      cap_k_reg      <= config_next[18:16];
      s1_reg         <= sync_word_next[11:0];
      s2_reg         <= sync_word_next[27:16];
      par_thr_reg    <= threshold_next[11:0];
      cap_thr_reg    <= threshold_next[27:16];
      nco_freq_reg   <= nco_freq_next;
      gain_reg       <= gain_next[15:0];
      llr_shift_reg  <= gain_next[20:16];
    end
  end

  // Status
  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_reg   <= 1'b0;
      end_status_reg <= 8'd0;
      header_reg     <= 26'd0;
      freq_reg       <= 20'd0;
      time_reg       <= 20'd0;
      rssi_reg       <= 16'd0;
      snr_reg        <= 16'd0;
    end else begin
      overflow_reg   <= overflow_next;
      end_status_reg <= end_status_next;
      header_reg     <= header_next;
      freq_reg       <= freq_next;
      time_reg       <= time_next;
      rssi_reg       <= rssi_next;
      snr_reg        <= snr_next;
    end
  end

  // Counters
  assign counter_events = {
    ev_packet_end,
    ev_saturated,
    ev_dropped,
    ev_search_skip,
    ev_end_overrun,
    ev_end_overflow,
    ev_capture,
    ev_packet,
    ev_header_error,
    ev_sync_fail,
    ev_detect
  };

  generate
    for (
        counter_index = 0; counter_index < COUNTERS; counter_index = counter_index + 1
    ) begin : g_counter
      vrx_regs_counter u_counter (
          .clk         (clk),
          .rst_n       (rst_n),
          .write_en    (write_en && write_offset == OFFSET_COUNTER + counter_index),
          .write_data  (write_data),
          .write_strobe(write_strobe),
          .count_en    (counter_events[counter_index]),
          .read_value  (counter_value[counter_index])
      );
    end
  endgenerate

  // Read data, counters indexed by the low offset bits
  always @* begin
    read_data = 32'd0;
    case (read_offset)
      OFFSET_CONFIG:    read_data = config_next;
      OFFSET_SYNC_WORD: read_data = sync_word_next;
      OFFSET_THRESHOLD: read_data = threshold_next;
      OFFSET_NCO_FREQ:  read_data = nco_freq_next;
      OFFSET_GAIN:      read_data = gain_next;
      OFFSET_STATUS:    read_data = {16'd0, end_status_next, 3'd0, overflow_next, 4'd0};
      OFFSET_HEADER:    read_data = {6'd0, header_next};
      OFFSET_FREQ:      read_data = {{12{freq_next[19]}}, freq_next};
      OFFSET_TIME:      read_data = {{12{time_next[19]}}, time_next};
      OFFSET_LEVEL:     read_data = {snr_next, rssi_next};
      default: begin
        if (read_offset[4] && read_offset[3:0] < COUNTERS) begin
          read_data = counter_value[read_offset[3:0]];
        end
      end
    endcase
  end

  // Outputs
  assign cfg_enable = enable_reg;
  assign cfg_sf = sf_reg;
  assign cfg_bw = bw_reg;
  assign cfg_eq_capture = eq_capture_reg;
  assign cfg_det_log2k = det_log2k_reg;
  assign cfg_cap_k = cap_k_reg;
  assign cfg_s1 = s1_reg;
  assign cfg_s2 = s2_reg;
  assign cfg_par_thr = par_thr_reg;
  assign cfg_cap_thr = cap_thr_reg;
  assign cfg_nco_freq = nco_freq_reg;
  assign cfg_gain = gain_reg;
  assign cfg_llr_shift = llr_shift_reg;
  assign irq_event = {ev_overflow, ev_sync_fail | ev_header_error, ev_packet_end, ev_packet};

endmodule

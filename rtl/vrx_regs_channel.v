// Registers of one channel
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
    // state and packet status
    input  wire [ 2:0] ch_state,
    input  wire        ch_pending,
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

  // Reset values
  localparam CONFIG_RESET = 32'h0002_20C0;
  localparam SYNC_WORD_RESET = 32'h0020_0010;
  localparam THRESHOLD_RESET = 32'h0040_00A0;
  localparam GAIN_RESET = 32'h000C_0100;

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

  reg                    enable_reg;
  reg  [            3:0] sf_reg;
  reg  [            1:0] bw_reg;
  reg                    eq_capture_reg;
  reg  [            1:0] det_log2k_reg;
  reg  [            2:0] cap_k_reg;
  reg  [           11:0] s1_reg;
  reg  [           11:0] s2_reg;
  reg  [           11:0] par_thr_reg;
  reg  [           11:0] cap_thr_reg;
  reg  [           31:0] nco_freq_reg;
  reg  [           15:0] gain_reg;
  reg  [            4:0] llr_shift_reg;
  reg                    overflow_reg;
  reg  [            7:0] end_status_reg;
  reg  [           25:0] header_reg;
  reg  [           19:0] freq_reg;
  reg  [           19:0] time_reg;
  reg  [           15:0] rssi_reg;
  reg  [           15:0] snr_reg;

  wire [           31:0] config_word;
  wire [           31:0] sync_word;
  wire [           31:0] threshold_word;
  wire [           31:0] gain_word;
  wire [           31:0] status_word;
  wire [           31:0] config_write;
  wire [           31:0] sync_word_write;
  wire [           31:0] threshold_write;
  wire [           31:0] nco_freq_write;
  wire [           31:0] gain_write;
  wire                   overflow_clear;

  wire [   COUNTERS-1:0] counter_events;
  wire [32*COUNTERS-1:0] counter_values;

  genvar counter_index;

  // Register words
  assign config_word = {
    13'd0, cap_k_reg, 2'd0, det_log2k_reg, 1'b0, eq_capture_reg, bw_reg, sf_reg, 3'd0, enable_reg
  };
  assign sync_word = {4'd0, s2_reg, 4'd0, s1_reg};
  assign threshold_word = {4'd0, cap_thr_reg, 4'd0, par_thr_reg};
  assign gain_word = {11'd0, llr_shift_reg, gain_reg};
  assign status_word = {16'd0, end_status_reg, 3'd0, overflow_reg, ch_pending, ch_state};

  assign config_write = merge_bytes(config_word, write_data, write_strobe);
  assign sync_word_write = merge_bytes(sync_word, write_data, write_strobe);
  assign threshold_write = merge_bytes(threshold_word, write_data, write_strobe);
  assign nco_freq_write = merge_bytes(nco_freq_reg, write_data, write_strobe);
  assign gain_write = merge_bytes(gain_word, write_data, write_strobe);

  // A new overflow wins over a clear in the same cycle
  assign overflow_clear = write_en && write_offset == OFFSET_STATUS && write_strobe[0] &&
      write_data[STATUS_OVERFLOW_BIT];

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
    end else if (write_en) begin
      if (write_offset == OFFSET_CONFIG) begin
        enable_reg     <= config_write[0];
        sf_reg         <= config_write[7:4];
        bw_reg         <= config_write[9:8];
        eq_capture_reg <= config_write[10];
        det_log2k_reg  <= config_write[13:12];
        cap_k_reg      <= config_write[18:16];
      end
      if (write_offset == OFFSET_SYNC_WORD) begin
        s1_reg <= sync_word_write[11:0];
        s2_reg <= sync_word_write[27:16];
      end
      if (write_offset == OFFSET_THRESHOLD) begin
        par_thr_reg <= threshold_write[11:0];
        cap_thr_reg <= threshold_write[27:16];
      end
      if (write_offset == OFFSET_NCO_FREQ) begin
        nco_freq_reg <= nco_freq_write;
      end
      if (write_offset == OFFSET_GAIN) begin
        gain_reg      <= gain_write[15:0];
        llr_shift_reg <= gain_write[20:16];
      end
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
      overflow_reg <= ev_overflow | (overflow_reg & ~overflow_clear);
      if (end_update) begin
        end_status_reg <= st_end_status;
      end
      if (header_update) begin
        header_reg <= st_header;
        freq_reg   <= st_freq;
        time_reg   <= st_time;
        rssi_reg   <= st_rssi;
        snr_reg    <= st_snr;
      end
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
          .value       (counter_values[32*counter_index+:32])
      );
    end
  endgenerate

  // Read data
  always @* begin
    read_data = 32'd0;
    case (read_offset)
      OFFSET_CONFIG:    read_data = config_word;
      OFFSET_SYNC_WORD: read_data = sync_word;
      OFFSET_THRESHOLD: read_data = threshold_word;
      OFFSET_NCO_FREQ:  read_data = nco_freq_reg;
      OFFSET_GAIN:      read_data = gain_word;
      OFFSET_STATUS:    read_data = status_word;
      OFFSET_HEADER:    read_data = {6'd0, header_reg};
      OFFSET_FREQ:      read_data = {{12{freq_reg[19]}}, freq_reg};
      OFFSET_TIME:      read_data = {{12{time_reg[19]}}, time_reg};
      OFFSET_LEVEL:     read_data = {snr_reg, rssi_reg};
      default: begin
        if (read_offset >= OFFSET_COUNTER && read_offset < OFFSET_COUNTER + COUNTERS) begin
          read_data = counter_values[32*(read_offset-OFFSET_COUNTER)+:32];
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

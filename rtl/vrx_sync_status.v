// Event pulses, packet status and credit release of vrx_sync
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_status #(
    parameter NUM_CHANNELS = 8
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    store,
    input  wire [             2:0] sel,
    input  wire [ `VRX_NOTE_W-1:0] note,
    input  wire                    release_credits,
    input  wire [            25:0] header,
    input  wire [            19:0] freq,
    input  wire [            19:0] time_offset,
    input  wire [            15:0] rssi,
    input  wire [            15:0] snr,
    input  wire [             7:0] end_status,
    output wire [NUM_CHANNELS-1:0] ev_detect,
    output wire [NUM_CHANNELS-1:0] ev_sync_fail,
    output wire [NUM_CHANNELS-1:0] ev_header_error,
    output wire [NUM_CHANNELS-1:0] ev_packet,
    output wire [NUM_CHANNELS-1:0] ev_capture,
    output wire [NUM_CHANNELS-1:0] ev_end_overflow,
    output wire [NUM_CHANNELS-1:0] ev_end_overrun,
    output wire [NUM_CHANNELS-1:0] ev_packet_end,
    output wire                    st_valid,
    output wire [             2:0] st_ch,
    output wire [            25:0] st_header,
    output wire [            19:0] st_freq,
    output wire [            19:0] st_time,
    output wire [            15:0] st_rssi,
    output wire [            15:0] st_snr,
    output wire                    st_end_valid,
    output wire [             2:0] st_end_ch,
    output wire [             7:0] st_end_status,
    output wire                    credit_release_valid
);

  localparam NC = NUM_CHANNELS;

  reg [NC-1:0] sel_mask;
  integer c;
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) sel_mask[c] = store && (sel == c[2:0]);
  end

  reg [NC-1:0] ev_detect_reg;
  reg [NC-1:0] ev_sync_fail_reg;
  reg [NC-1:0] ev_header_error_reg;
  reg [NC-1:0] ev_packet_reg;
  reg [NC-1:0] ev_capture_reg;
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

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_detect_reg <= {NC{1'b0}};
      ev_sync_fail_reg <= {NC{1'b0}};
      ev_header_error_reg <= {NC{1'b0}};
      ev_packet_reg <= {NC{1'b0}};
      ev_capture_reg <= {NC{1'b0}};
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
      ev_detect_reg <= sel_mask & {NC{note[`VRX_NOTE_DETECT]}};
      ev_sync_fail_reg <= sel_mask & {NC{note[`VRX_NOTE_SYNC_FAIL]}};
      ev_header_error_reg <= sel_mask & {NC{note[`VRX_NOTE_HEADER_ERROR]}};
      ev_packet_reg <= sel_mask & {NC{note[`VRX_NOTE_PACKET]}};
      ev_capture_reg <= sel_mask & {NC{note[`VRX_NOTE_CAPTURE]}};
      ev_end_overflow_reg <= sel_mask & {NC{note[`VRX_NOTE_END_OVERFLOW]}};
      ev_end_overrun_reg <= sel_mask & {NC{note[`VRX_NOTE_END_OVERRUN]}};
      ev_packet_end_reg <= sel_mask & {NC{note[`VRX_NOTE_PACKET_END]}};
      st_valid_reg <= store & note[`VRX_NOTE_PACKET];
      st_end_valid_reg <= store & note[`VRX_NOTE_PACKET_END];
      credit_release_reg <= store & release_credits;
      if (store) begin
        st_ch_reg <= sel;
        st_header_reg <= header;
        st_freq_reg <= freq;
        st_time_reg <= time_offset;
        st_rssi_reg <= rssi;
        st_snr_reg <= snr;
        st_end_status_reg <= end_status;
      end
    end
  end

  assign ev_detect = ev_detect_reg;
  assign ev_sync_fail = ev_sync_fail_reg;
  assign ev_header_error = ev_header_error_reg;
  assign ev_packet = ev_packet_reg;
  assign ev_capture = ev_capture_reg;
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
  assign credit_release_valid = credit_release_reg;

endmodule

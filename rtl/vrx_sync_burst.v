// Metadata and end-status burst writer for the control stream
`include "vrx_defs.vh"

module vrx_sync_burst (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         req_valid,
    output wire         req_ready,
    input  wire [  1:0] req_type,
    input  wire [  2:0] req_ch,
    input  wire [255:0] req_data,
    output wire         m_ctl_valid,
    input  wire         m_ctl_ready,
    output wire [ 63:0] m_ctl_data,
    output wire         m_ctl_last,
    output wire [  2:0] m_ctl_ch,
    output wire [  1:0] m_ctl_type
);

  localparam BEAT_W = 64;
  localparam [2:0] META_BEATS = `VRX_META_BEATS;

  reg [2:0] beats_reg;
  reg [2:0] beats_next;
  reg [255:0] data_reg;
  reg [255:0] data_next;
  reg [2:0] ch_reg;
  reg [2:0] ch_next;
  reg [1:0] type_reg;
  reg [1:0] type_next;

  wire busy = (beats_reg != 3'd0);
  wire beat_taken = busy & m_ctl_ready;

  always @(*) begin
    beats_next = beats_reg;
    data_next = data_reg;
    ch_next = ch_reg;
    type_next = type_reg;
    if (!busy && req_valid) begin
      beats_next = (req_type == `VRX_BURST_META) ? META_BEATS : 3'd1;
      data_next = req_data;
      ch_next = req_ch;
      type_next = req_type;
    end else if (beat_taken) begin
      beats_next = beats_reg - 3'd1;
      data_next  = {{BEAT_W{1'b0}}, data_reg[255:BEAT_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_reg <= 3'd0;
      data_reg <= 256'd0;
      ch_reg <= 3'd0;
      type_reg <= 2'd0;
    end else begin
      beats_reg <= beats_next;
      data_reg <= data_next;
      ch_reg <= ch_next;
      type_reg <= type_next;
    end
  end

  assign req_ready = ~busy;
  assign m_ctl_valid = busy;
  assign m_ctl_data = data_reg[BEAT_W-1:0];
  assign m_ctl_last = (beats_reg == 3'd1);
  assign m_ctl_ch = ch_reg;
  assign m_ctl_type = type_reg;

endmodule

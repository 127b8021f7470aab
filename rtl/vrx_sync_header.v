// Header symbol decode, header word assembly and header checks
`include "vrx_defs.vh"

module vrx_sync_header (
    input  wire [`VRX_PK_GROUP_W-1:0] group,
    input  wire [                3:0] sf,
    input  wire [                9:0] word,
    input  wire [                6:0] position,
    input  wire [               25:0] header_in,
    input  wire                       pad_in,
    output wire [                9:0] symbol_word,
    output wire [               25:0] header_out,
    output wire                       pad_out,
    output wire                       header_good
);

  localparam WIDE_W = 80;
  localparam [7:0] CRC_POLY = 8'h07;
  localparam [7:0] CRC_INIT = 8'hFF;
  localparam [1:0] FIELD_INVALID = 2'd3;

  // Gray decode of the symbol value GROUP, bits outside the value are dropped
  wire [9:0] value_mask = ~(10'h3FF << (sf - 4'd2));
  wire [9:0] value = group & value_mask;

  assign symbol_word = value ^ (value >> 1);

  // Word insertion
  wire [WIDE_W-1:0] placed = {{(WIDE_W - 10) {1'b0}}, word} << position;

  assign header_out = header_in | placed[25:0];
  assign pad_out = pad_in | (|placed[WIDE_W-1:26]);

  // CRC over bits 0 to 25 ends at zero for a good header
  function [7:0] crc_residue;
    input [25:0] bits;
    integer i;
    reg [7:0] crc;
    reg feedback;
    begin
      crc = CRC_INIT;
      for (i = 0; i < 26; i = i + 1) begin
        feedback = crc[7] ^ bits[i];
        crc = {crc[6:0], 1'b0};
        if (feedback) crc = crc ^ CRC_POLY;
      end
      crc_residue = crc;
    end
  endfunction

  wire crc_ok = (crc_residue(header_in) == 8'd0);
  wire mod_ok = (header_in[1:0] != FIELD_INVALID);
  wire m_code_ok = (header_in[3:2] != FIELD_INVALID);
  wire reserved_ok = (header_in[17:14] == 4'd0);

  assign header_good = crc_ok & mod_ok & m_code_ok & reserved_ok & ~pad_in;

endmodule

// 32-bit wrapping event counter with a byte-strobed write
module vrx_regs_counter (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        write_en,
    input  wire [31:0] write_data,
    input  wire [ 3:0] write_strobe,
    input  wire        count_en,
    output wire [31:0] read_value
);

  reg  [31:0] value_reg;
  reg         pending_reg;
  wire [31:0] value_next;
  wire [31:0] merged;
  wire [ 1:0] increment;
  wire [31:0] counted;

  genvar byte_index;

  generate
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin : g_byte
      assign merged[8*byte_index+:8] = write_strobe[byte_index] ?
          write_data[8*byte_index+:8] : value_reg[8*byte_index+:8];
    end
  endgenerate

  // A write loads the merged word without an add, and an event in the same
  // cycle waits in pending_reg for one cycle to keep the write path short. Two
  // writes are never in adjacent cycles on APB, so the pending event is always
  // added before the next merge reads value_reg.
  assign increment = {1'b0, count_en} + {1'b0, pending_reg};
  assign counted = value_reg + {30'd0, increment};
  assign value_next = write_en ? merged : counted;

  always @(posedge clk) begin
    if (!rst_n) begin
      value_reg   <= 32'd0;
      pending_reg <= 1'b0;
    end else begin
      value_reg   <= value_next;
      pending_reg <= write_en & count_en;
    end
  end

  // Count of the next cycle when there is no write in this one
  assign read_value = counted;

endmodule

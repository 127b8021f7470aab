// 32-bit event counter with a byte-strobed write, wrapping
module vrx_regs_counter (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        write_en,
    input  wire [31:0] write_data,
    input  wire [ 3:0] write_strobe,
    input  wire        count_en,
    output wire [31:0] value
);

  reg  [31:0] value_reg;
  wire [31:0] value_next;
  wire [31:0] base;

  genvar byte_index;

  // A write in the cycle of an event keeps the event, so we add after the merge
  generate
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin : g_byte
      assign base[8*byte_index+:8] = (write_en && write_strobe[byte_index]) ?
          write_data[8*byte_index+:8] : value_reg[8*byte_index+:8];
    end
  endgenerate

  assign value_next = base + {31'd0, count_en};

  always @(posedge clk) begin
    if (!rst_n) begin
      value_reg <= 32'd0;
    end else begin
      value_reg <= value_next;
    end
  end

  assign value = value_reg;

endmodule

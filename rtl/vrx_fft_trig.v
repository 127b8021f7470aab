// Sine of a 12-bit table phase from the quarter-wave table, three cycles
// after the request. Cosines and negated sines are asked for by offsetting the
// phase by a quarter or half turn.
module vrx_fft_trig (
    input wire clk,
    input wire rst_n,
    input wire req_valid,
    input wire [11:0] req_phase,
    input wire [1:0] req_tag,
    output reg value_valid,
    output reg [1:0] value_tag,
    output reg signed [15:0] value
);

  localparam signed [15:0] SINE_PEAK = 16'sd32767;

  wire [1:0] quadrant = req_phase[11:10];
  wire [9:0] offset = req_phase[9:0];

  reg fold_valid_reg;
  reg [1:0] fold_tag_reg;
  reg [9:0] fold_addr_reg;
  reg fold_negate_reg;
  reg fold_peak_reg;

  reg table_valid_reg;
  reg [1:0] table_tag_reg;
  reg table_negate_reg;
  reg table_peak_reg;
  wire [15:0] table_data;

  // Quadrant fold
  // Index 1024 (a quarter turn) is not in the table, so it is flagged and
  // replaced by the peak value after the read.
  always @(posedge clk) begin
    if (!rst_n) begin
      fold_valid_reg <= 1'b0;
    end else begin
      fold_valid_reg <= req_valid;
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      fold_tag_reg <= req_tag;
      fold_addr_reg <= quadrant[0] ? (10'd0 - offset) : offset;
      fold_negate_reg <= quadrant[1];
      fold_peak_reg <= quadrant[0] && (offset == 10'd0);
    end
  end

  vrx_sin_table u_table (
      .clk(clk),
      .rd_en(fold_valid_reg),
      .rd_addr(fold_addr_reg),
      .rd_data(table_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      table_valid_reg <= 1'b0;
      value_valid <= 1'b0;
    end else begin
      table_valid_reg <= fold_valid_reg;
      value_valid <= table_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fold_valid_reg) begin
      table_tag_reg <= fold_tag_reg;
      table_negate_reg <= fold_negate_reg;
      table_peak_reg <= fold_peak_reg;
    end
  end

  // Peak and sign
  always @(posedge clk) begin
    if (table_valid_reg) begin
      value_tag <= table_tag_reg;
      if (table_peak_reg) begin
        value <= table_negate_reg ? -SINE_PEAK : SINE_PEAK;
      end else begin
        value <= table_negate_reg ? -$signed(table_data) : $signed(table_data);
      end
    end
  end

endmodule

// Two-stage signed multiplier, out_p = in_a * in_b two cycles after the operands.
// Each operand is split into an unsigned low half and a signed high half, the first
// stage registers the four partial products and the second adds them at their weights.
// Operands may come straight from logic, since stage one is only a quarter-size multiply.
// A_W and B_W must both be at least 2.
module vrx_mult #(
    parameter A_W = 16,
    parameter B_W = 16
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] in_a,
    input  wire signed [    B_W-1:0] in_b,
    output wire signed [A_W+B_W-1:0] out_p
);

  localparam A_LOW_W = A_W / 2;
  localparam A_HIGH_W = A_W - A_LOW_W;
  localparam B_LOW_W = B_W / 2;
  localparam B_HIGH_W = B_W - B_LOW_W;
  localparam PRODUCT_W = A_W + B_W;
  localparam LOW_HIGH_W = A_LOW_W + B_HIGH_W;
  localparam HIGH_LOW_W = A_HIGH_W + B_LOW_W;

  // Operand halves
  wire        [          A_LOW_W-1:0] a_low = in_a[A_LOW_W-1:0];
  wire        [          B_LOW_W-1:0] b_low = in_b[B_LOW_W-1:0];
  wire signed [            A_LOW_W:0] a_low_signed = $signed({1'b0, a_low});
  wire signed [            B_LOW_W:0] b_low_signed = $signed({1'b0, b_low});
  wire signed [         A_HIGH_W-1:0] a_high = in_a[A_W-1:A_LOW_W];
  wire signed [         B_HIGH_W-1:0] b_high = in_b[B_W-1:B_LOW_W];

  // Partial products
  reg         [  A_LOW_W+B_LOW_W-1:0] low_low_reg;
  reg signed  [       LOW_HIGH_W-1:0] low_high_reg;
  reg signed  [       HIGH_LOW_W-1:0] high_low_reg;
  reg signed  [A_HIGH_W+B_HIGH_W-1:0] high_high_reg;

  always @(posedge clk) begin
    low_low_reg   <= a_low * b_low;
    low_high_reg  <= a_low_signed * b_high;
    high_low_reg  <= a_high * b_low_signed;
    high_high_reg <= a_high * b_high;
  end

  // Partial products at their weights, sign extended to the product width
  wire [PRODUCT_W-1:0] low_low_term = {{(A_HIGH_W + B_HIGH_W) {1'b0}}, low_low_reg};
  wire [PRODUCT_W-1:0] low_high_term = {
    {(PRODUCT_W - LOW_HIGH_W - B_LOW_W) {low_high_reg[LOW_HIGH_W-1]}}, low_high_reg, {B_LOW_W{1'b0}}
  };
  wire [PRODUCT_W-1:0] high_low_term = {
    {(PRODUCT_W - HIGH_LOW_W - A_LOW_W) {high_low_reg[HIGH_LOW_W-1]}}, high_low_reg, {A_LOW_W{1'b0}}
  };
  wire [PRODUCT_W-1:0] high_high_term = {high_high_reg, {(A_LOW_W + B_LOW_W) {1'b0}}};

  reg [PRODUCT_W-1:0] product_reg;

  always @(posedge clk) begin
    product_reg <= high_high_term + low_high_term + high_low_term + low_low_term;
  end

  assign out_p = product_reg;

endmodule

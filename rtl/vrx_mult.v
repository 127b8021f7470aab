// Signed multiplier with registered operands and registered product
module vrx_mult #(
    parameter A_W = 16,
    parameter B_W = 16
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] in_a,
    input  wire signed [    B_W-1:0] in_b,
    output wire signed [A_W+B_W-1:0] out_p
);

  reg signed [A_W-1:0] a_reg;
  reg signed [B_W-1:0] b_reg;
  reg signed [A_W+B_W-1:0] product_reg;

  always @(posedge clk) begin
    a_reg <= in_a;
    b_reg <= in_b;
    product_reg <= a_reg * b_reg;
  end

  assign out_p = product_reg;

endmodule

// The unit's multiplier and the products that the subcarrier pipeline takes from it.
// A data subcarrier needs |H|^2 and rho = Y conj(H), a pilot only rho, and an estimate
// subcarrier Y2 conj(Y1) for the frequency estimate and |H|^2 of its new H. The
// equalized-symbol path and the pilot pairs borrow the multiplier in cycles that no
// subcarrier age uses.
module vrx_ofdm_products #(
    parameter PIPE_DEPTH = 22
) (
    input  wire                clk,
    input  wire                mode_payload,
    input  wire                mode_estimate,
    input  wire                squares,
    // Only the product ages are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [PIPE_DEPTH:1] ages,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        31:0] sample,
    input  wire [        31:0] channel,
    input  wire [        15:0] estimate_i,
    input  wire [        15:0] estimate_q,
    input  wire                eq_mult_valid,
    input  wire [        15:0] eq_mult_a,
    input  wire [        15:0] eq_mult_b,
    input  wire                pair_mult_valid,
    input  wire [        15:0] pair_mult_a,
    input  wire [        15:0] pair_mult_b,
    output wire [        31:0] mult_p,
    output wire [        30:0] power,
    output wire [        31:0] rho_re,
    output wire [        31:0] rho_im
);

  // Operands at these ages, products two cycles later
  localparam AT_PRODUCT = 3;
  localparam AT_HOLD_POWER = 5;
  localparam AT_SUM_POWER = 6;
  localparam AT_HOLD_RE = 7;
  localparam AT_SUM_RE = 8;
  localparam AT_HOLD_IM = 9;
  localparam AT_SUM_IM = 10;
  localparam AT_SQUARE_I = 8;
  localparam AT_SQUARE_Q = 9;
  localparam AT_HOLD_SQUARE = 10;
  localparam AT_SUM_SQUARE = 11;

  // Y2 conj(Y1) of an estimate subcarrier, ahead of the squares of its H
  localparam AT_FINE = 3;
  localparam AT_FINE_HOLD_RE = 5;
  localparam AT_FINE_SUM_RE = 6;
  localparam AT_FINE_HOLD_IM = 7;
  localparam AT_FINE_SUM_IM = 8;

  reg  [31:0] hold_reg;
  reg  [30:0] power_reg;
  reg  [31:0] rho_re_reg;
  reg  [31:0] rho_im_reg;
  reg  [15:0] mult_a;
  reg  [15:0] mult_b;

  wire [15:0] y_i;
  wire [15:0] y_q;
  wire [15:0] h_i;
  wire [15:0] h_q;
  wire [30:0] power_sum;

  assign y_i = sample[15:0];
  assign y_q = sample[31:16];
  assign h_i = channel[15:0];
  assign h_q = channel[31:16];

  // Operands: |H|^2 from ages 3 and 4, then Y conj(H) from ages 5 to 8. An estimate subcarrier
  // has Y2 in the sample and Y1 in place of H.
  always @* begin
    mult_a = 16'd0;
    mult_b = 16'd0;
    if (mode_payload) begin
      if (eq_mult_valid) begin
        mult_a = eq_mult_a;
        mult_b = eq_mult_b;
      end else if (pair_mult_valid) begin
        mult_a = pair_mult_a;
        mult_b = pair_mult_b;
      end else if (ages[AT_PRODUCT] & squares) begin
        mult_a = h_i;
        mult_b = h_i;
      end else if (ages[AT_PRODUCT+1] & squares) begin
        mult_a = h_q;
        mult_b = h_q;
      end else if (ages[AT_PRODUCT+2]) begin
        mult_a = y_i;
        mult_b = h_i;
      end else if (ages[AT_PRODUCT+3]) begin
        mult_a = y_q;
        mult_b = h_q;
      end else if (ages[AT_PRODUCT+4]) begin
        mult_a = y_q;
        mult_b = h_i;
      end else if (ages[AT_PRODUCT+5]) begin
        mult_a = y_i;
        mult_b = h_q;
      end
    end else if (mode_estimate) begin
      if (ages[AT_FINE]) begin
        mult_a = y_i;
        mult_b = h_i;
      end else if (ages[AT_FINE+1]) begin
        mult_a = y_q;
        mult_b = h_q;
      end else if (ages[AT_FINE+2]) begin
        mult_a = y_q;
        mult_b = h_i;
      end else if (ages[AT_FINE+3]) begin
        mult_a = y_i;
        mult_b = h_q;
      end else if (ages[AT_SQUARE_I]) begin
        mult_a = estimate_i;
        mult_b = estimate_i;
      end else if (ages[AT_SQUARE_Q]) begin
        mult_a = estimate_q;
        mult_b = estimate_q;
      end
    end
  end

  vrx_mult #(
      .A_W(16),
      .B_W(16)
  ) u_mult (
      .clk  (clk),
      .in_a (mult_a),
      .in_b (mult_b),
      .out_p(mult_p)
  );

  // Both squares are below 2^30, so their sum fits 31 bits
  assign power_sum = {1'b0, hold_reg[29:0]} + {1'b0, mult_p[29:0]};

  always @(posedge clk) begin
    if (mode_payload) begin
      if (ages[AT_HOLD_POWER] | ages[AT_HOLD_RE] | ages[AT_HOLD_IM]) hold_reg <= mult_p;
      if (ages[AT_SUM_POWER]) power_reg <= power_sum;
      if (ages[AT_SUM_RE]) rho_re_reg <= hold_reg + mult_p;
      if (ages[AT_SUM_IM]) rho_im_reg <= hold_reg - mult_p;
    end else if (mode_estimate) begin
      if (ages[AT_FINE_HOLD_RE] | ages[AT_FINE_HOLD_IM] | ages[AT_HOLD_SQUARE]) hold_reg <= mult_p;
      if (ages[AT_FINE_SUM_RE]) rho_re_reg <= hold_reg + mult_p;
      if (ages[AT_FINE_SUM_IM]) rho_im_reg <= hold_reg - mult_p;
      if (ages[AT_SUM_SQUARE]) power_reg <= power_sum;
    end
  end

  assign power  = power_reg;
  assign rho_re = rho_re_reg;
  assign rho_im = rho_im_reg;

endmodule

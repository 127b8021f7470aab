// Channel estimate of one subcarrier, H = X (Y1 + Y2) / 2, over five pipeline steps: bring
// Y1 and Y2 to the larger exponent, add, bias for rounding half away from zero, halve past
// the exponent difference and apply the sign of the training value X. A halved sum of
// -32768 is taken as -32767, so that H stays symmetric.
module vrx_ofdm_estimate (
    input  wire        clk,
    input  wire        job_first_big,
    input  wire [ 2:0] job_spread,
    input  wire [ 4:0] steps,
    input  wire        negative,
    input  wire [31:0] first,
    input  wire [31:0] second,
    output wire [15:0] estimate_i,
    output wire [15:0] estimate_q
);

  localparam EST_W = 25;
  localparam STEP_ALIGN = 0;
  localparam STEP_ADD = 1;
  localparam STEP_BIAS = 2;
  localparam STEP_SHIFT = 3;
  localparam STEP_SIGN = 4;

  reg  [EST_W-1:0] align_i_reg;
  reg  [EST_W-1:0] align_q_reg;
  reg  [     15:0] small_i_reg;
  reg  [     15:0] small_q_reg;
  reg  [EST_W-1:0] sum_i_reg;
  reg  [EST_W-1:0] sum_q_reg;
  reg  [EST_W-1:0] biased_i_reg;
  reg  [EST_W-1:0] biased_q_reg;
  reg  [     15:0] quotient_i_reg;
  reg  [     15:0] quotient_q_reg;
  reg  [     15:0] estimate_i_reg;
  reg  [     15:0] estimate_q_reg;

  wire [     15:0] first_i;
  wire [     15:0] first_q;
  wire [     15:0] second_i;
  wire [     15:0] second_q;
  wire [     15:0] big_i;
  wire [     15:0] big_q;
  wire [     15:0] small_i;
  wire [     15:0] small_q;
  wire [EST_W-1:0] half;
  wire [      3:0] halving;
  // The halved sum fits 16 bits, so the bits above are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EST_W-1:0] shifted_i;
  wire [EST_W-1:0] shifted_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign first_i = first[15:0];
  assign first_q = first[31:16];
  assign second_i = second[15:0];
  assign second_q = second[31:16];
  assign big_i = job_first_big ? first_i : second_i;
  assign big_q = job_first_big ? first_q : second_q;
  assign small_i = job_first_big ? second_i : first_i;
  assign small_q = job_first_big ? second_q : first_q;
  assign half = {{(EST_W - 1) {1'b0}}, 1'b1} << job_spread;
  assign halving = {1'b0, job_spread} + 4'd1;
  assign shifted_i = $signed(biased_i_reg) >>> halving;
  assign shifted_q = $signed(biased_q_reg) >>> halving;

  always @(posedge clk) begin
    if (steps[STEP_ALIGN]) begin
      align_i_reg <= {{(EST_W - 16) {big_i[15]}}, big_i} << job_spread;
      align_q_reg <= {{(EST_W - 16) {big_q[15]}}, big_q} << job_spread;
      small_i_reg <= small_i;
      small_q_reg <= small_q;
    end
    if (steps[STEP_ADD]) begin
      sum_i_reg <= align_i_reg + {{(EST_W - 16) {small_i_reg[15]}}, small_i_reg};
      sum_q_reg <= align_q_reg + {{(EST_W - 16) {small_q_reg[15]}}, small_q_reg};
    end
    if (steps[STEP_BIAS]) begin
      biased_i_reg <= sum_i_reg + half - {{(EST_W - 1) {1'b0}}, sum_i_reg[EST_W-1]};
      biased_q_reg <= sum_q_reg + half - {{(EST_W - 1) {1'b0}}, sum_q_reg[EST_W-1]};
    end
    if (steps[STEP_SHIFT]) begin
      quotient_i_reg <= (shifted_i[15:0] == 16'h8000) ? 16'h8001 : shifted_i[15:0];
      quotient_q_reg <= (shifted_q[15:0] == 16'h8000) ? 16'h8001 : shifted_q[15:0];
    end
    if (steps[STEP_SIGN]) begin
      estimate_i_reg <= negative ? 16'd0 - quotient_i_reg : quotient_i_reg;
      estimate_q_reg <= negative ? 16'd0 - quotient_q_reg : quotient_q_reg;
    end
  end

  assign estimate_i = estimate_i_reg;
  assign estimate_q = estimate_q_reg;

endmodule

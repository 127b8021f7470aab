// Operand generator of the FFT load. It tracks the phase words of samples n
// and n + L/2 with second-order recurrences (adds only) and presents both as
// 12-bit table phases rounded to the nearest step. After `start` it needs three
// cycles of setup, and every `advance` moves both phases on by one sample.
`include "vrx_defs.vh"

module vrx_fft_gen (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [1:0] mode,
    input wire [3:0] log2n,
    input wire [31:0] freq,
    input wire [31:0] phase,
    input wire advance,
    output reg [11:0] phase_a,
    output reg [11:0] phase_b
);

  localparam PHASE_W = 32;

  localparam SETUP_IDLE = 2'd0;
  localparam SETUP_DELTA = 2'd1;
  localparam SETUP_PRIME = 2'd2;

  reg [1:0] setup_reg;
  reg [1:0] setup_next;

  reg [PHASE_W-1:0] quad_reg;
  reg [PHASE_W-1:0] quad_next;
  reg [PHASE_W-1:0] freq_reg;
  reg [PHASE_W-1:0] freq_shift_reg;
  reg [PHASE_W-1:0] freq_shift_next;
  reg sweep_reg;

  reg [PHASE_W-1:0] phase_a_reg;
  reg [PHASE_W-1:0] phase_b_reg;
  reg [PHASE_W-1:0] delta_a_reg;
  reg [PHASE_W-1:0] delta_b_reg;
  reg [PHASE_W-1:0] step_reg;

  wire [PHASE_W-1:0] delta_sum;

  // Quadratic term sigma 2^(31-l) and the offset nu 2^(l-1) to sample L/2
  always @(*) begin
    case (mode)
      `VRX_MODE_UP: quad_next = {PHASE_W{1'b1}} << (5'd31 - {1'b0, log2n});
      `VRX_MODE_DOWN: quad_next = {{(PHASE_W - 1) {1'b0}}, 1'b1} << (5'd31 - {1'b0, log2n});
      default: quad_next = {PHASE_W{1'b0}};
    endcase
    freq_shift_next = freq << (log2n - 4'd1);
  end

  always @(*) begin
    setup_next = SETUP_IDLE;
    if (start) begin
      setup_next = SETUP_DELTA;
    end else if (setup_reg == SETUP_DELTA) begin
      setup_next = SETUP_PRIME;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_reg <= SETUP_IDLE;
    end else begin
      setup_reg <= setup_next;
    end
  end

  // Job constants
  always @(posedge clk) begin
    if (start) begin
      quad_reg <= quad_next;
      freq_reg <= freq;
      freq_shift_reg <= freq_shift_next;
      sweep_reg <= (mode == `VRX_MODE_UP) || (mode == `VRX_MODE_DOWN);
    end
  end

  assign delta_sum = quad_reg + freq_reg;

  // Recurrences
  // The first difference at n = 0 carries an extra half turn (the -n/2 term of
  // the chirp), which sample L/2 does not, so only the top bit differs.
  always @(posedge clk) begin
    if (start) begin
      phase_a_reg <= phase;
    end else if (setup_reg == SETUP_DELTA) begin
      phase_b_reg <= phase_a_reg + freq_shift_reg;
      delta_a_reg <= {delta_sum[PHASE_W-1] ^ sweep_reg, delta_sum[PHASE_W-2:0]};
      delta_b_reg <= delta_sum;
      step_reg <= {quad_reg[PHASE_W-2:0], 1'b0};
    end else if ((setup_reg == SETUP_PRIME) || advance) begin
      phase_a_reg <= phase_a_reg + delta_a_reg;
      phase_b_reg <= phase_b_reg + delta_b_reg;
      delta_a_reg <= delta_a_reg + step_reg;
      delta_b_reg <= delta_b_reg + step_reg;
    end
  end

  // Table phases, (phi + 2^19) >> 20
  always @(posedge clk) begin
    if ((setup_reg == SETUP_PRIME) || advance) begin
      phase_a <= phase_a_reg[PHASE_W-1:20] + {11'd0, phase_a_reg[19]};
      phase_b <= phase_b_reg[PHASE_W-1:20] + {11'd0, phase_b_reg[19]};
    end
  end

endmodule

// Fractional peak estimate from the complex bins a, b and c around the leading bin.
// We form n = a - c and d = 2b - a - c, shift both right until each part of d
// fits 16 bits, and take Re{n conj(d)} and |d|^2 on the peak unit's multiplier.
// The shared reciprocal of |d|^2 then scales the ratio, and the bias correction,
// rounding to 2^-10 bin and the clamp to [-1/2, 1/2] are shifts and adds.
`include "vrx_defs.vh"

module vrx_peak_frac #(
    parameter MULT_A_W = 18,
    parameter MULT_B_W = 16,
    // The estimate in 2^-10 bin, within [-512, 512]
    parameter FRAC_W   = 11
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         start,
    input  wire [                  3:0] log2n,
    input  wire [  `VRX_FFT_WORD_W-1:0] left,
    input  wire [  `VRX_FFT_WORD_W-1:0] peak,
    input  wire [  `VRX_FFT_WORD_W-1:0] right,
    output wire [         MULT_A_W-1:0] mult_a,
    output wire [         MULT_B_W-1:0] mult_b,
    input  wire [MULT_A_W+MULT_B_W-1:0] mult_p,
    output wire                         recip_req,
    output wire [  `VRX_RECIP_IN_W-1:0] recip_value,
    input  wire                         recip_ack,
    input  wire                         recip_done,
    input  wire [ `VRX_RECIP_EXP_W-1:0] recip_exp,
    input  wire [`VRX_RECIP_FRAC_W-1:0] recip_frac,
    output wire                         done,
    output wire [           FRAC_W-1:0] frac
);

  localparam PRODUCT_W = MULT_A_W + MULT_B_W;
  localparam N_W = 17;
  localparam D_W = 18;
  localparam PART_W = 16;
  localparam POWER_W = 32;
  localparam LOW_W = 16;
  localparam HIGH_W = POWER_W - LOW_W;
  localparam SCALE_W = 16;
  localparam WIDE_W = PRODUCT_W + SCALE_W;
  localparam ROUND_W = SCALE_W - 10;
  localparam RATIO_W = 20;
  localparam TERM_W = 24;
  localparam SUM_W = 21;
  localparam EXP_W = `VRX_RECIP_EXP_W;
  localparam RFRAC_W = `VRX_RECIP_FRAC_W;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DIFF = 4'd1;
  localparam [3:0] ST_SHIFT = 4'd2;
  localparam [3:0] ST_PRODUCT = 4'd3;
  localparam [3:0] ST_RECIP = 4'd4;
  localparam [3:0] ST_SCALE = 4'd5;
  localparam [3:0] ST_FINAL = 4'd6;
  localparam [3:0] ST_CORRECT = 4'd7;
  localparam [3:0] ST_ADD = 4'd8;
  localparam [3:0] ST_LIMIT = 4'd9;

  // Issue order on the multiplier, each product two cycles later
  localparam [2:0] STEP_POWER_I = 3'd0;
  localparam [2:0] STEP_POWER_Q = 3'd1;
  localparam [2:0] STEP_CROSS_I = 3'd2;
  localparam [2:0] STEP_CROSS_Q = 3'd3;
  localparam [2:0] MULT_LATENCY = 3'd2;
  localparam [2:0] STEP_LAST = STEP_CROSS_Q + MULT_LATENCY;
  localparam [2:0] STEP_FINAL = MULT_LATENCY;

  localparam signed [D_W-1:0] PART_MAX = 18'sd32767;
  localparam signed [D_W-1:0] PART_MIN = -18'sd32767;
  // Sums at 2^-16 bin that round to beyond +-512
  localparam signed [SUM_W-1:0] SUM_HIGH = 21'sd32736;
  localparam signed [SUM_W-1:0] SUM_LOW = -21'sd32800;
  localparam signed [SUM_W-1:0] SUM_HALF = 21'sd32;
  localparam [PRODUCT_W-1:0] PRODUCT_HALF = 1 << (RFRAC_W - 1);
  localparam signed [FRAC_W-1:0] FRAC_HALF = 11'sd512;
  localparam signed [FRAC_W-1:0] FRAC_MINUS_HALF = -11'sd512;

  // Control state
  reg         [          3:0] state_reg;
  reg         [          3:0] state_next;
  reg         [          2:0] step_reg;
  reg         [          2:0] step_next;
  reg                         req_reg;
  reg                         req_next;
  reg                         done_reg;
  reg                         done_next;

  // Datapath
  reg signed  [      N_W-1:0] n_i_reg;
  reg signed  [      N_W-1:0] n_q_reg;
  reg signed  [      D_W-1:0] d_i_reg;
  reg signed  [      D_W-1:0] d_q_reg;
  reg         [  POWER_W-1:0] power_reg;
  reg signed  [PRODUCT_W-1:0] numerator_reg;
  reg         [    EXP_W-1:0] recip_exp_reg;
  reg         [  RFRAC_W-1:0] recip_frac_reg;
  reg signed  [ MULT_A_W-1:0] scaled_reg;
  reg signed  [  RATIO_W-1:0] ratio_reg;
  reg signed  [   TERM_W-1:0] term_reg;
  reg signed  [    SUM_W-1:0] sum_reg;
  reg signed  [   FRAC_W-1:0] frac_reg;

  wire signed [      D_W-1:0] a_i = {{(D_W - 16) {left[15]}}, left[15:0]};
  wire signed [      D_W-1:0] a_q = {{(D_W - 16) {left[31]}}, left[31:16]};
  wire signed [      D_W-1:0] b_i = {{(D_W - 16) {peak[15]}}, peak[15:0]};
  wire signed [      D_W-1:0] b_q = {{(D_W - 16) {peak[31]}}, peak[31:16]};
  wire signed [      D_W-1:0] c_i = {{(D_W - 16) {right[15]}}, right[15:0]};
  wire signed [      D_W-1:0] c_q = {{(D_W - 16) {right[31]}}, right[31:16]};

  wire signed [      D_W-1:0] d_i_shifted;
  wire signed [      D_W-1:0] d_q_shifted;
  reg         [          1:0] shift;
  reg         [ MULT_A_W-1:0] operand_a;
  reg         [ MULT_B_W-1:0] operand_b;

  // Bits below the rounding point and the top guard bits carry no information
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] product;
  wire signed [   WIDE_W-1:0] scaled_wide;
  wire signed [PRODUCT_W-1:0] ratio_rounded;
  wire signed [    SUM_W-1:0] sum_rounded;
  wire signed [   TERM_W-1:0] correction;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [   TERM_W-1:0] ratio_wide;
  wire        [          4:0] correction_shift;
  wire        [      LOW_W:0] power_low;
  wire        [   HIGH_W-1:0] power_high_zero;
  wire        [  POWER_W-1:0] power_sum;
  // Bit 0 only carries the extra one into the upper sum
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [     HIGH_W:0] power_high_one;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                        scaled_fits;
  wire                        d_zero;

  assign product = mult_p;
  assign recip_req = req_reg;
  assign recip_value = power_reg[`VRX_RECIP_IN_W-1:0];
  assign done = done_reg;
  assign frac = frac_reg;
  assign d_zero = (d_i_reg == {D_W{1'b0}}) & (d_q_reg == {D_W{1'b0}});

  function part_fits;
    input signed [D_W-1:0] part;
    begin
      part_fits = (part <= PART_MAX) && (part >= PART_MIN);
    end
  endfunction

  // Smallest common shift that brings both parts of d into +-32767
  always @* begin
    if (part_fits(d_i_reg) && part_fits(d_q_reg)) shift = 2'd0;
    else if (part_fits(d_i_reg >>> 1) && part_fits(d_q_reg >>> 1)) shift = 2'd1;
    else if (part_fits(d_i_reg >>> 2) && part_fits(d_q_reg >>> 2)) shift = 2'd2;
    else shift = 2'd3;
  end

  assign d_i_shifted = d_i_reg >>> shift;
  assign d_q_shifted = d_q_reg >>> shift;

  // Control
  always @* begin
    state_next = state_reg;
    step_next  = step_reg;
    req_next   = req_reg & ~recip_ack;
    done_next  = 1'b0;

    case (state_reg)
      ST_IDLE: if (start) state_next = ST_DIFF;
      ST_DIFF: state_next = ST_SHIFT;
      ST_SHIFT: begin
        step_next = 3'd0;
        if (d_zero) begin
          state_next = ST_IDLE;
          done_next  = 1'b1;
        end else begin
          state_next = ST_PRODUCT;
        end
      end
      ST_PRODUCT: begin
        step_next = step_reg + 1'b1;
        // |d|^2 is complete at the end of this step
        if (step_reg == STEP_CROSS_Q) req_next = 1'b1;
        if (step_reg == STEP_LAST) state_next = ST_RECIP;
      end
      ST_RECIP: if (recip_done) state_next = ST_SCALE;
      ST_SCALE: begin
        step_next  = 3'd0;
        state_next = ST_FINAL;
      end
      ST_FINAL: begin
        step_next = step_reg + 1'b1;
        if (step_reg == STEP_FINAL) state_next = ST_CORRECT;
      end
      ST_CORRECT: state_next = ST_ADD;
      ST_ADD: state_next = ST_LIMIT;
      ST_LIMIT: begin
        state_next = ST_IDLE;
        done_next  = 1'b1;
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      step_reg  <= 3'd0;
      req_reg   <= 1'b0;
      done_reg  <= 1'b0;
    end else begin
      state_reg <= state_next;
      step_reg  <= step_next;
      req_reg   <= req_next;
      done_reg  <= done_next;
    end
  end

  // Multiplier operands
  always @* begin
    operand_a = {{(MULT_A_W - N_W) {n_q_reg[N_W-1]}}, n_q_reg};
    operand_b = d_q_reg[PART_W-1:0];
    if (state_reg == ST_FINAL) begin
      operand_a = scaled_reg;
      operand_b = {{(MULT_B_W - RFRAC_W - 1) {1'b0}}, 1'b1, recip_frac_reg};
    end else begin
      case (step_reg)
        STEP_POWER_I: begin
          operand_a = {{(MULT_A_W - PART_W) {d_i_reg[PART_W-1]}}, d_i_reg[PART_W-1:0]};
          operand_b = d_i_reg[PART_W-1:0];
        end
        STEP_POWER_Q: begin
          operand_a = {{(MULT_A_W - PART_W) {d_q_reg[PART_W-1]}}, d_q_reg[PART_W-1:0]};
        end
        STEP_CROSS_I: begin
          operand_a = {{(MULT_A_W - N_W) {n_i_reg[N_W-1]}}, n_i_reg};
          operand_b = d_i_reg[PART_W-1:0];
        end
        default: ;
      endcase
    end
  end

  assign mult_a = operand_a;
  assign mult_b = operand_b;

  // Differences and the common shift
  always @(posedge clk) begin
    if (state_reg == ST_DIFF) begin
      n_i_reg <= a_i[N_W-1:0] - c_i[N_W-1:0];
      n_q_reg <= a_q[N_W-1:0] - c_q[N_W-1:0];
      d_i_reg <= (b_i <<< 1) - a_i - c_i;
      d_q_reg <= (b_q <<< 1) - a_q - c_q;
    end
    if (state_reg == ST_SHIFT) begin
      n_i_reg <= n_i_reg >>> shift;
      n_q_reg <= n_q_reg >>> shift;
      d_i_reg <= d_i_shifted;
      d_q_reg <= d_q_shifted;
    end
  end

  // The power sum takes a carry select at bit LOW_W, because a full 32-bit carry chain missed
  // setup. Both upper sums are formed while the low carry ripples.
  assign power_low = {1'b0, power_reg[LOW_W-1:0]} + {1'b0, product[LOW_W-1:0]};
  assign power_high_zero = power_reg[POWER_W-1:LOW_W] + product[POWER_W-1:LOW_W];
  assign power_high_one = {power_reg[POWER_W-1:LOW_W], 1'b1} + {product[POWER_W-1:LOW_W], 1'b1};
  assign power_sum = {
    power_low[LOW_W] ? power_high_one[HIGH_W:1] : power_high_zero, power_low[LOW_W-1:0]
  };

  // |d|^2 and Re{n conj(d)}
  always @(posedge clk) begin
    if (state_reg == ST_PRODUCT) begin
      if (step_reg == STEP_POWER_I + MULT_LATENCY) power_reg <= product[POWER_W-1:0];
      if (step_reg == STEP_POWER_Q + MULT_LATENCY) power_reg <= power_sum;
      if (step_reg == STEP_CROSS_I + MULT_LATENCY) numerator_reg <= product;
      if (step_reg == STEP_CROSS_Q + MULT_LATENCY) numerator_reg <= numerator_reg + product;
    end
  end

  // Reciprocal result
  always @(posedge clk) begin
    if (state_reg == ST_RECIP && recip_done) begin
      recip_exp_reg  <= recip_exp;
      recip_frac_reg <= recip_frac;
    end
  end

  // r = Re{n conj(d)} (1 + f 2^-11) 2^-(exp + 11), so the numerator is first
  // brought to 2^(16 - exp)
  assign scaled_wide = $signed({numerator_reg, {SCALE_W{1'b0}}}) >>> recip_exp_reg;
  assign scaled_fits = (scaled_wide[WIDE_W-1:MULT_A_W-1] == {(WIDE_W - MULT_A_W + 1) {1'b0}}) |
      (scaled_wide[WIDE_W-1:MULT_A_W-1] == {(WIDE_W - MULT_A_W + 1) {1'b1}});

  // A ratio of two or more saturates, which the clamp turns into +-1/2
  always @(posedge clk) begin
    if (state_reg == ST_SCALE) begin
      if (scaled_fits) scaled_reg <= scaled_wide[MULT_A_W-1:0];
      else if (scaled_wide[WIDE_W-1]) scaled_reg <= {1'b1, {(MULT_A_W - 2) {1'b0}}, 1'b1};
      else scaled_reg <= {1'b0, {(MULT_A_W - 1) {1'b1}}};
    end
  end

  // Ratio at 2^-16 bin, rounded half up
  assign ratio_rounded = product + PRODUCT_HALF;

  always @(posedge clk) begin
    if (state_reg == ST_FINAL && step_reg == STEP_FINAL)
      ratio_reg <= ratio_rounded[RATIO_W+RFRAC_W-1:RFRAC_W];
  end

  // Correction r + 13 r 2^-(2 log2 L + 2)
  assign ratio_wide = {{(TERM_W - RATIO_W) {ratio_reg[RATIO_W-1]}}, ratio_reg};
  assign correction_shift = {log2n, 1'b0} + 5'd2;
  assign correction = term_reg >>> correction_shift;

  always @(posedge clk) begin
    if (state_reg == ST_CORRECT) term_reg <= (ratio_wide <<< 3) + (ratio_wide <<< 2) + ratio_wide;
    if (state_reg == ST_ADD) sum_reg <= ratio_wide[SUM_W-1:0] + correction[SUM_W-1:0];
  end

  // Round half up to 2^-10 bin and clamp to [-1/2, 1/2]
  assign sum_rounded = sum_reg + SUM_HALF;

  always @(posedge clk) begin
    if (state_reg == ST_SHIFT && d_zero) begin
      frac_reg <= {FRAC_W{1'b0}};
    end else if (state_reg == ST_LIMIT) begin
      if (sum_reg >= SUM_HIGH) frac_reg <= FRAC_HALF;
      else if (sum_reg < SUM_LOW) frac_reg <= FRAC_MINUS_HALF;
      else frac_reg <= sum_rounded[FRAC_W+ROUND_W-1:ROUND_W];
    end
  end

endmodule

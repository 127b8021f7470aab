// Shift-add CORDIC with 24 iterations, giving the angle of x + jy in vectoring mode or
// (x + jy) exp(j 2 pi angle) in rotation mode, angles in 2^-24 turn. We bring the input to a
// 24-bit mantissa with one shift for x and y, take out a quarter-turn part of the angle
// exactly, iterate once per cycle and remove the gain with a shift-add constant before the
// shift is undone. Inputs on an axis and quarter-turn rotations skip the iterations, so they
// are exact when no shift was needed. Done follows start by 32 cycles, starts are at least 25
// cycles apart, and |x + jy| must stay below 2^(DATA_W-1).
module vrx_cordic #(
    parameter DATA_W = 38
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              start,
    input  wire              vector,
    input  wire [DATA_W-1:0] in_x,
    input  wire [DATA_W-1:0] in_y,
    input  wire [      23:0] in_angle,
    output wire              done,
    output wire [DATA_W-1:0] out_x,
    output wire [DATA_W-1:0] out_y,
    output wire [      23:0] out_angle
);

  localparam ANGLE_W = 24;
  localparam NORM_W = 24;
  localparam GUARD_W = 4;
  localparam CORE_W = NORM_W + GUARD_W + 4;
  localparam ROUND_W = CORE_W - GUARD_W;
  localparam SHIFT_W = 4;
  localparam Z_W = 28;
  localparam COUNT_W = 5;
  localparam LOW_W = 16;
  localparam HIGH_W = CORE_W - LOW_W;
  localparam [COUNT_W-1:0] COUNT_LAST = 5'd23;
  localparam [Z_W-1:0] HALF_TURN = 28'h8000000;
  localparam [Z_W-1:0] ROUND_ANGLE = 28'd8;
  localparam signed [CORE_W-1:0] ROUND_HALF = 32'sd8;

  // Input stage
  reg                              input_valid_reg;
  reg         [        DATA_W-1:0] input_x_reg;
  reg         [        DATA_W-1:0] input_y_reg;
  reg         [       ANGLE_W-1:0] input_angle_reg;
  reg                              input_vector_reg;
  reg                              input_y_zero_reg;
  reg         [       SHIFT_W-1:0] input_shift_reg;

  // Loaded operands
  reg                              load_valid_reg;
  reg         [        CORE_W-1:0] load_x_reg;
  reg         [        CORE_W-1:0] load_y_reg;
  reg         [           Z_W-1:0] load_z_reg;
  reg                              load_vector_reg;
  reg                              load_bypass_reg;
  reg         [       SHIFT_W-1:0] load_shift_reg;

  // Iterations
  reg                              core_busy_reg;
  reg                              core_done_reg;
  reg         [       COUNT_W-1:0] count_reg;
  reg         [        CORE_W-1:0] x_reg;
  reg         [        CORE_W-1:0] y_reg;
  reg         [           Z_W-1:0] z_reg;
  reg                              core_vector_reg;
  reg                              core_bypass_reg;
  reg         [       SHIFT_W-1:0] core_shift_reg;

  // Gain removal and output
  reg                              scale_valid_reg;
  reg                              merge_valid_reg;
  reg                              sum_valid_reg;
  reg         [        CORE_W-1:0] scale_x_reg      [0:4];
  reg         [        CORE_W-1:0] scale_y_reg      [0:4];
  reg         [        CORE_W-1:0] merge_x_reg      [0:2];
  reg         [        CORE_W-1:0] merge_y_reg      [0:2];
  reg         [        CORE_W-1:0] sum_x_reg        [0:1];
  reg         [        CORE_W-1:0] sum_y_reg        [0:1];
  reg         [           Z_W-1:0] scale_z_reg;
  reg         [           Z_W-1:0] merge_z_reg;
  reg         [           Z_W-1:0] sum_z_reg;
  reg         [       SHIFT_W-1:0] scale_shift_reg;
  reg         [       SHIFT_W-1:0] merge_shift_reg;
  reg         [       SHIFT_W-1:0] sum_shift_reg;
  reg                              round_valid_reg;
  reg         [       ROUND_W-1:0] round_x_reg;
  reg         [       ROUND_W-1:0] round_y_reg;
  reg         [       ANGLE_W-1:0] round_angle_reg;
  reg         [       SHIFT_W-1:0] round_shift_reg;
  reg                              done_reg;
  reg         [        DATA_W-1:0] out_x_reg;
  reg         [        DATA_W-1:0] out_y_reg;
  reg         [       ANGLE_W-1:0] out_angle_reg;

  reg         [       SHIFT_W-1:0] shift_wide;
  reg         [           Z_W-1:0] arctangent;
  reg         [        CORE_W-1:0] load_x;
  reg         [        CORE_W-1:0] load_y;
  reg         [           Z_W-1:0] load_z;
  reg                              load_bypass;
  integer                          bit_index;

  wire        [        DATA_W-1:0] magnitude;
  // Only the top bits of the biased angle give the quadrant
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [       ANGLE_W-1:0] quadrant_bias;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bits that survive the shift are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [DATA_W+GUARD_W-1:0] shifted_x;
  wire        [DATA_W+GUARD_W-1:0] shifted_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [        CORE_W-1:0] norm_x;
  wire        [        CORE_W-1:0] norm_y;
  wire        [               1:0] quadrant;
  wire        [       ANGLE_W-1:0] residual;
  wire                             clockwise;
  wire signed [        CORE_W-1:0] x_signed;
  wire signed [        CORE_W-1:0] y_signed;
  wire        [        CORE_W-1:0] x_step;
  wire        [        CORE_W-1:0] y_step;
  wire        [        CORE_W-1:0] x_next;
  wire        [        CORE_W-1:0] y_next;
  wire        [        CORE_W-1:0] total_x;
  wire        [        CORE_W-1:0] total_y;
  // The rounded values are below 2^26 in magnitude, and the guard bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [        CORE_W-1:0] rounded_x;
  wire        [        CORE_W-1:0] rounded_y;
  wire        [           Z_W-1:0] rounded_z;
  /* verilator lint_on UNUSEDSIGNAL */

  assign done = done_reg;
  assign out_x = out_x_reg;
  assign out_y = out_y_reg;
  assign out_angle = out_angle_reg;

  // Shift that leaves both magnitudes below 2^24; the ones' complement is close enough here
  assign magnitude = (in_x ^ {DATA_W{in_x[DATA_W-1]}}) | (in_y ^ {DATA_W{in_y[DATA_W-1]}});

  // Only the bits above the mantissa are searched, which keeps the encoder short
  always @* begin
    shift_wide = {SHIFT_W{1'b0}};
    for (bit_index = NORM_W; bit_index < DATA_W; bit_index = bit_index + 1) begin
      if (magnitude[bit_index]) shift_wide = bit_index[SHIFT_W-1:0] - NORM_W[SHIFT_W-1:0] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) input_valid_reg <= 1'b0;
    else input_valid_reg <= start;
  end

  always @(posedge clk) begin
    if (start) begin
      input_x_reg      <= in_x;
      input_y_reg      <= in_y;
      input_angle_reg  <= in_angle;
      input_vector_reg <= vector;
      input_y_zero_reg <= (in_y == {DATA_W{1'b0}});
      input_shift_reg  <= shift_wide;
    end
  end

  // Mantissas with guard bits
  assign shifted_x = $signed({input_x_reg, {GUARD_W{1'b0}}}) >>> input_shift_reg;
  assign shifted_y = $signed({input_y_reg, {GUARD_W{1'b0}}}) >>> input_shift_reg;
  assign norm_x = shifted_x[CORE_W-1:0];
  assign norm_y = shifted_y[CORE_W-1:0];

  // Nearest quarter turn, leaving a residual in [-1/8, 1/8) turn
  assign quadrant_bias = input_angle_reg + 24'h200000;
  assign quadrant = quadrant_bias[ANGLE_W-1:ANGLE_W-2];
  assign residual = input_angle_reg - {quadrant, 22'd0};

  always @* begin
    if (input_vector_reg) begin
      // Vectoring: a vector in the left half plane is turned by a half turn first
      load_bypass = input_y_zero_reg;
      if (norm_x[CORE_W-1]) begin
        load_x = {CORE_W{1'b0}} - norm_x;
        load_y = {CORE_W{1'b0}} - norm_y;
        load_z = HALF_TURN;
      end else begin
        load_x = norm_x;
        load_y = norm_y;
        load_z = {Z_W{1'b0}};
      end
    end else begin
      load_bypass = (residual == {ANGLE_W{1'b0}});
      load_z = {{(Z_W - ANGLE_W) {residual[ANGLE_W-1]}}, residual} << (Z_W - ANGLE_W);
      case (quadrant)
        2'd1: begin
          load_x = {CORE_W{1'b0}} - norm_y;
          load_y = norm_x;
        end
        2'd2: begin
          load_x = {CORE_W{1'b0}} - norm_x;
          load_y = {CORE_W{1'b0}} - norm_y;
        end
        2'd3: begin
          load_x = norm_y;
          load_y = {CORE_W{1'b0}} - norm_x;
        end
        default: begin
          load_x = norm_x;
          load_y = norm_y;
        end
      endcase
    end
  end

  // The loaded operands get a cycle of their own. With the shift, turn and load select in front
  // of the iteration add, the path missed setup at the slow corner.
  always @(posedge clk) begin
    if (!rst_n) load_valid_reg <= 1'b0;
    else load_valid_reg <= input_valid_reg;
  end

  always @(posedge clk) begin
    if (input_valid_reg) begin
      load_x_reg      <= load_x;
      load_y_reg      <= load_y;
      load_z_reg      <= load_z;
      load_vector_reg <= input_vector_reg;
      load_bypass_reg <= load_bypass;
      load_shift_reg  <= input_shift_reg;
    end
  end

  // atan(2^-i) in 2^-28 turn
  always @* begin
    case (count_reg)
      5'd0:    arctangent = 28'd33554432;
      5'd1:    arctangent = 28'd19808338;
      5'd2:    arctangent = 28'd10466182;
      5'd3:    arctangent = 28'd5312797;
      5'd4:    arctangent = 28'd2666708;
      5'd5:    arctangent = 28'd1334654;
      5'd6:    arctangent = 28'd667490;
      5'd7:    arctangent = 28'd333765;
      5'd8:    arctangent = 28'd166885;
      5'd9:    arctangent = 28'd83443;
      5'd10:   arctangent = 28'd41722;
      5'd11:   arctangent = 28'd20861;
      5'd12:   arctangent = 28'd10430;
      5'd13:   arctangent = 28'd5215;
      5'd14:   arctangent = 28'd2608;
      5'd15:   arctangent = 28'd1304;
      5'd16:   arctangent = 28'd652;
      5'd17:   arctangent = 28'd326;
      5'd18:   arctangent = 28'd163;
      5'd19:   arctangent = 28'd81;
      5'd20:   arctangent = 28'd41;
      5'd21:   arctangent = 28'd20;
      5'd22:   arctangent = 28'd10;
      default: arctangent = 28'd5;
    endcase
  end

  // a + b + carry with a carry select at bit LOW_W. Both upper sums are formed while the low
  // carry ripples, because a full 32-bit carry chain behind the shift missed setup.
  function [CORE_W-1:0] add_select;
    input [CORE_W-1:0] a;
    input [CORE_W-1:0] b;
    input carry;
    // Bit 0 of each padded sum only brings a carry in
    /* verilator lint_off UNUSEDSIGNAL */
    reg [ LOW_W+1:0] low;
    reg [  HIGH_W:0] high_one;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [HIGH_W-1:0] high_zero;
    begin
      low = {1'b0, a[LOW_W-1:0], 1'b1} + {1'b0, b[LOW_W-1:0], carry};
      high_zero = a[CORE_W-1:LOW_W] + b[CORE_W-1:LOW_W];
      high_one = {a[CORE_W-1:LOW_W], 1'b1} + {b[CORE_W-1:LOW_W], 1'b1};
      add_select = {low[LOW_W+1] ? high_one[HIGH_W:1] : high_zero, low[LOW_W:1]};
    end
  endfunction

  // Vectoring drives y to zero, rotation drives z to zero
  assign clockwise = core_vector_reg ? ~y_reg[CORE_W-1] : z_reg[Z_W-1];
  assign x_signed = x_reg;
  assign y_signed = y_reg;
  assign x_step = x_signed >>> count_reg;
  assign y_step = y_signed >>> count_reg;

  // Subtraction as the inverted step plus one
  assign x_next = add_select(x_reg, clockwise ? y_step : ~y_step, ~clockwise);
  assign y_next = add_select(y_reg, clockwise ? ~x_step : x_step, clockwise);

  always @(posedge clk) begin
    if (!rst_n) begin
      core_busy_reg <= 1'b0;
      core_done_reg <= 1'b0;
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      core_done_reg <= core_busy_reg & (count_reg == COUNT_LAST);
      if (load_valid_reg) begin
        core_busy_reg <= 1'b1;
        count_reg     <= {COUNT_W{1'b0}};
      end else if (core_busy_reg) begin
        if (count_reg == COUNT_LAST) core_busy_reg <= 1'b0;
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load_valid_reg) begin
      x_reg           <= load_x_reg;
      y_reg           <= load_y_reg;
      z_reg           <= load_z_reg;
      core_vector_reg <= load_vector_reg;
      core_bypass_reg <= load_bypass_reg;
      core_shift_reg  <= load_shift_reg;
    end else if (core_busy_reg & ~core_bypass_reg) begin
      x_reg <= x_next;
      y_reg <= y_next;
      if (clockwise) z_reg <= z_reg + arctangent;
      else z_reg <= z_reg - arctangent;
    end
  end

  // Gain 1/1.6467603 = 2^-1 + 2^-3 + 2^-14 + 2^-16 - 2^-6 - 2^-9 - 2^-12 - 2^-20 - 2^-23 - 2^-26,
  // summed in three stages of two-input adds, with the rounding half folded in. A bypassed
  // value has no gain to remove.
  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg <= 1'b0;
      merge_valid_reg <= 1'b0;
      sum_valid_reg   <= 1'b0;
      round_valid_reg <= 1'b0;
      done_reg        <= 1'b0;
    end else begin
      scale_valid_reg <= core_done_reg;
      merge_valid_reg <= scale_valid_reg;
      sum_valid_reg   <= merge_valid_reg;
      round_valid_reg <= sum_valid_reg;
      done_reg        <= round_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (core_done_reg) begin
      if (core_bypass_reg) begin
        scale_x_reg[0] <= x_reg;
        scale_x_reg[1] <= {CORE_W{1'b0}};
        scale_x_reg[2] <= {CORE_W{1'b0}};
        scale_x_reg[3] <= {CORE_W{1'b0}};
        scale_x_reg[4] <= {CORE_W{1'b0}};
        scale_y_reg[0] <= y_reg;
        scale_y_reg[1] <= {CORE_W{1'b0}};
        scale_y_reg[2] <= {CORE_W{1'b0}};
        scale_y_reg[3] <= {CORE_W{1'b0}};
        scale_y_reg[4] <= {CORE_W{1'b0}};
      end else begin
        scale_x_reg[0] <= (x_signed >>> 1) + (x_signed >>> 3);
        scale_x_reg[1] <= (x_signed >>> 14) + (x_signed >>> 16);
        scale_x_reg[2] <= (x_signed >>> 6) + (x_signed >>> 9);
        scale_x_reg[3] <= (x_signed >>> 12) + (x_signed >>> 20);
        scale_x_reg[4] <= (x_signed >>> 23) + (x_signed >>> 26);
        scale_y_reg[0] <= (y_signed >>> 1) + (y_signed >>> 3);
        scale_y_reg[1] <= (y_signed >>> 14) + (y_signed >>> 16);
        scale_y_reg[2] <= (y_signed >>> 6) + (y_signed >>> 9);
        scale_y_reg[3] <= (y_signed >>> 12) + (y_signed >>> 20);
        scale_y_reg[4] <= (y_signed >>> 23) + (y_signed >>> 26);
      end
      scale_z_reg     <= z_reg;
      scale_shift_reg <= core_shift_reg;
    end
  end

  always @(posedge clk) begin
    if (scale_valid_reg) begin
      merge_x_reg[0]  <= scale_x_reg[0] + scale_x_reg[1];
      merge_x_reg[1]  <= scale_x_reg[2] + scale_x_reg[3];
      merge_x_reg[2]  <= ROUND_HALF - scale_x_reg[4];
      merge_y_reg[0]  <= scale_y_reg[0] + scale_y_reg[1];
      merge_y_reg[1]  <= scale_y_reg[2] + scale_y_reg[3];
      merge_y_reg[2]  <= ROUND_HALF - scale_y_reg[4];
      merge_z_reg     <= scale_z_reg;
      merge_shift_reg <= scale_shift_reg;
    end
  end

  always @(posedge clk) begin
    if (merge_valid_reg) begin
      sum_x_reg[0]  <= merge_x_reg[0] - merge_x_reg[1];
      sum_x_reg[1]  <= merge_x_reg[2];
      sum_y_reg[0]  <= merge_y_reg[0] - merge_y_reg[1];
      sum_y_reg[1]  <= merge_y_reg[2];
      sum_z_reg     <= merge_z_reg;
      sum_shift_reg <= merge_shift_reg;
    end
  end

  // Round off the guard bits, then undo the input shift a cycle later
  assign total_x   = sum_x_reg[0] + sum_x_reg[1];
  assign total_y   = sum_y_reg[0] + sum_y_reg[1];
  assign rounded_x = $signed(total_x) >>> GUARD_W;
  assign rounded_y = $signed(total_y) >>> GUARD_W;
  assign rounded_z = sum_z_reg + ROUND_ANGLE;

  always @(posedge clk) begin
    if (sum_valid_reg) begin
      round_x_reg     <= rounded_x[ROUND_W-1:0];
      round_y_reg     <= rounded_y[ROUND_W-1:0];
      round_angle_reg <= rounded_z[Z_W-1:Z_W-ANGLE_W];
      round_shift_reg <= sum_shift_reg;
    end
  end

  always @(posedge clk) begin
    if (round_valid_reg) begin
      out_x_reg <= {{(DATA_W - ROUND_W) {round_x_reg[ROUND_W-1]}}, round_x_reg} << round_shift_reg;
      out_y_reg <= {{(DATA_W - ROUND_W) {round_y_reg[ROUND_W-1]}}, round_y_reg} << round_shift_reg;
      out_angle_reg <= round_angle_reg;
    end
  end

endmodule

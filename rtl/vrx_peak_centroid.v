// Power centroid of the seven windowed bins around the peak, C = floor(1024 N / D) with
// D = sum W_i and N = sum i W_i. We add the weights as their squares arrive, with the
// positive and negative terms of N apart, then divide |N| by D with twelve restoring
// steps. Each step subtracts in two halves over two cycles, because a 40-bit borrow
// chain does not fit one cycle.
`include "vrx_defs.vh"

module vrx_peak_centroid (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        weight_valid,
    input  wire [33:0] weight,
    // Signed bin distance i from -3 to 3
    input  wire [ 2:0] coef,
    input  wire        weight_last,
    output wire        done,
    output wire        zero,
    output wire [12:0] centroid
);

  localparam WEIGHT_W = 34;
  localparam TERM_W = WEIGHT_W + 2;
  localparam SUM_W = 40;
  localparam HALF_W = SUM_W / 2;
  localparam QUOTIENT_W = 12;
  localparam STEP_W = 4;
  localparam [STEP_W-1:0] STEP_LAST = 4'd11;
  localparam C_W = 13;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SUM = 3'd1;
  localparam [2:0] ST_SIGN = 3'd2;
  localparam [2:0] ST_LOW = 3'd3;
  localparam [2:0] ST_HIGH = 3'd4;
  localparam [2:0] ST_RESULT = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  // Control state
  reg  [           2:0] state_reg;
  reg  [           2:0] state_next;
  reg  [    STEP_W-1:0] step_reg;
  reg  [    STEP_W-1:0] step_next;

  // Terms and sums
  reg                   term_valid_reg;
  reg                   term_last_reg;
  reg                   term_negative_reg;
  reg  [    TERM_W-1:0] term_reg;
  reg  [    TERM_W-1:0] term_weight_reg;
  reg                   summed_reg;
  reg  [     SUM_W-1:0] denominator_reg;
  reg  [     SUM_W-1:0] positive_reg;
  reg  [     SUM_W-1:0] negative_reg;

  // Division
  reg  [     SUM_W-1:0] difference_reg;
  reg                   below_reg;
  reg  [     SUM_W-1:0] remainder_reg;
  reg  [    HALF_W-1:0] low_reg;
  reg                   borrow_reg;
  reg  [QUOTIENT_W-1:0] quotient_reg;
  reg  [       C_W-1:0] centroid_reg;

  wire [    TERM_W-1:0] weight_wide;
  wire [           1:0] distance;
  wire [     SUM_W-1:0] divisor;
  wire [      HALF_W:0] low_trial;
  wire [      HALF_W:0] high_trial;
  wire [     SUM_W-1:0] kept;
  wire                  fits;

  // |i| W from shifts and one add
  assign weight_wide = {2'b00, weight};
  assign distance = coef[2] ? 2'd0 - coef[1:0] : coef[1:0];

  always @(posedge clk) begin
    if (!rst_n || start) begin
      term_valid_reg <= 1'b0;
      term_last_reg  <= 1'b0;
      summed_reg     <= 1'b0;
    end else begin
      term_valid_reg <= weight_valid;
      term_last_reg  <= weight_valid & weight_last;
      summed_reg     <= term_last_reg;
    end
    if (weight_valid) begin
      term_negative_reg <= coef[2];
      term_weight_reg   <= weight_wide;
      case (distance)
        2'd1: term_reg <= weight_wide;
        2'd2: term_reg <= weight_wide << 1;
        2'd3: term_reg <= weight_wide + (weight_wide << 1);
        default: term_reg <= {TERM_W{1'b0}};
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      denominator_reg <= {SUM_W{1'b0}};
      positive_reg <= {SUM_W{1'b0}};
      negative_reg <= {SUM_W{1'b0}};
    end else if (term_valid_reg) begin
      denominator_reg <= denominator_reg + {{(SUM_W - TERM_W) {1'b0}}, term_weight_reg};
      if (term_negative_reg) negative_reg <= negative_reg + {{(SUM_W - TERM_W) {1'b0}}, term_reg};
      else positive_reg <= positive_reg + {{(SUM_W - TERM_W) {1'b0}}, term_reg};
    end
  end

  // Control
  always @* begin
    state_next = state_reg;
    step_next  = step_reg;
    case (state_reg)
      ST_IDLE: if (summed_reg) state_next = ST_SUM;
      ST_SUM: state_next = ST_SIGN;
      ST_SIGN: begin
        step_next  = {STEP_W{1'b0}};
        state_next = (denominator_reg == {SUM_W{1'b0}}) ? ST_DONE : ST_LOW;
      end
      ST_LOW: state_next = ST_HIGH;
      ST_HIGH: begin
        step_next  = step_reg + 1'b1;
        state_next = (step_reg == STEP_LAST) ? ST_RESULT : ST_LOW;
      end
      ST_RESULT: state_next = ST_DONE;
      default: state_next = state_reg;
    endcase
    if (start) state_next = ST_IDLE;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      step_reg  <= {STEP_W{1'b0}};
    end else begin
      state_reg <= state_next;
      step_reg  <= step_next;
    end
  end

  // |N| and its sign
  always @(posedge clk) begin
    if (state_reg == ST_SUM) begin
      difference_reg <= positive_reg - negative_reg;
      below_reg <= positive_reg < negative_reg;
    end
  end

  // Step 0 tests 2D, every later step tests D against the doubled remainder, which
  // stays below 2D
  assign divisor = (step_reg == {STEP_W{1'b0}}) ? {denominator_reg[SUM_W-2:0], 1'b0} :
      denominator_reg;
  assign low_trial = {1'b0, remainder_reg[HALF_W-1:0]} - {1'b0, divisor[HALF_W-1:0]};
  assign high_trial = {1'b0, remainder_reg[SUM_W-1:HALF_W]} - {1'b0, divisor[SUM_W-1:HALF_W]} -
      {{HALF_W{1'b0}}, borrow_reg};
  assign fits = ~high_trial[HALF_W];
  assign kept = fits ? {high_trial[HALF_W-1:0], low_reg} : remainder_reg;

  always @(posedge clk) begin
    if (state_reg == ST_SIGN) begin
      remainder_reg <= below_reg ? {SUM_W{1'b0}} - difference_reg : difference_reg;
      quotient_reg  <= {QUOTIENT_W{1'b0}};
    end
    if (state_reg == ST_LOW) begin
      low_reg <= low_trial[HALF_W-1:0];
      borrow_reg <= low_trial[HALF_W];
    end
    if (state_reg == ST_HIGH) begin
      quotient_reg <= {quotient_reg[QUOTIENT_W-2:0], fits};
      remainder_reg <= (step_reg == {STEP_W{1'b0}} || step_reg == STEP_LAST) ? kept :
          {kept[SUM_W-2:0], 1'b0};
    end
  end

  // Rounded toward minus infinity, so a negative N with a remainder goes one lower
  always @(posedge clk) begin
    if (state_reg == ST_RESULT) begin
      if (below_reg)
        centroid_reg <= {C_W{1'b0}} - {1'b0, quotient_reg} -
            {{(C_W - 1) {1'b0}}, (remainder_reg != {SUM_W{1'b0}})};
      else centroid_reg <= {1'b0, quotient_reg};
    end
  end

  assign done = (state_reg == ST_DONE);
  assign zero = (denominator_reg == {SUM_W{1'b0}});
  assign centroid = centroid_reg;

endmodule

// Normalized reciprocal by restoring digit recurrence, one quotient bit per cycle.
// We find the leading one of the input, shift it to the top and keep FRAC_W + 4
// bits as the divisor d in [1, 2). The recurrence then divides 1 by d, and the
// result leaves as 1/din = (1 + frac 2^-FRAC_W) 2^-exp. An input of zero gives
// exp 0 with every fraction bit set, which is larger than any true result.
// Done follows start by exactly FRAC_W + 7 cycles, and EXP_W must be wide
// enough to hold IN_W.
module vrx_recip #(
    parameter IN_W   = 31,
    parameter FRAC_W = 11,
    parameter EXP_W  = 5
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              start,
    input  wire [  IN_W-1:0] din,
    output wire              busy,
    output wire              done,
    output wire [ EXP_W-1:0] recip_exp,
    output wire [FRAC_W-1:0] recip_frac
);

  localparam DIV_W = FRAC_W + 4;
  localparam QUO_W = FRAC_W + 3;
  localparam COUNT_W = $clog2(QUO_W);
  localparam [COUNT_W-1:0] COUNT_LAST = QUO_W - 1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LEAD = 3'd1;
  localparam [2:0] ST_SHIFT = 3'd2;
  localparam [2:0] ST_ITER = 3'd3;
  localparam [2:0] ST_FINISH = 3'd4;

  reg     [        2:0] state_reg;
  reg     [        2:0] state_next;
  reg     [   IN_W-1:0] din_reg;
  reg     [   IN_W-1:0] din_next;
  reg     [  EXP_W-1:0] lead_reg;
  reg     [  EXP_W-1:0] lead_next;
  reg                   zero_reg;
  reg                   zero_next;
  reg     [  DIV_W-1:0] divisor_reg;
  reg     [  DIV_W-1:0] divisor_next;
  reg     [    DIV_W:0] remainder_reg;
  reg     [    DIV_W:0] remainder_next;
  reg     [  QUO_W-1:0] quotient_reg;
  reg     [  QUO_W-1:0] quotient_next;
  reg     [COUNT_W-1:0] count_reg;
  reg     [COUNT_W-1:0] count_next;
  reg                   done_reg;
  reg                   done_next;
  reg     [  EXP_W-1:0] exp_reg;
  reg     [  EXP_W-1:0] exp_next;
  reg     [ FRAC_W-1:0] frac_reg;
  reg     [ FRAC_W-1:0] frac_next;

  reg     [  EXP_W-1:0] lead_found;
  // The leading one lands on the top bit, and the bits below DIV_W are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [   IN_W-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [    DIV_W:0] difference;
  wire                  quotient_bit;
  wire    [   FRAC_W:0] rounded;
  integer               bit_index;

  assign busy = (state_reg != ST_IDLE);
  assign done = done_reg;
  assign recip_exp = exp_reg;
  assign recip_frac = frac_reg;

  // Leading one
  always @* begin
    lead_found = {EXP_W{1'b0}};
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      if (din_reg[bit_index]) lead_found = bit_index[EXP_W-1:0];
    end
  end

  assign normalized = din_reg << (IN_W - 1 - lead_reg);

  // One restoring step
  assign difference = remainder_reg - {1'b0, divisor_reg};
  assign quotient_bit = ~difference[DIV_W];

  // The top quotient bit is set only for d = 1, which the finish step handles apart
  assign rounded = {1'b0, quotient_reg[QUO_W-3:1]} + {{FRAC_W{1'b0}}, quotient_reg[0]};

  always @* begin
    state_next = state_reg;
    din_next = din_reg;
    lead_next = lead_reg;
    zero_next = zero_reg;
    divisor_next = divisor_reg;
    remainder_next = remainder_reg;
    quotient_next = quotient_reg;
    count_next = count_reg;
    done_next = 1'b0;
    exp_next = exp_reg;
    frac_next = frac_reg;

    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          din_next   = din;
          state_next = ST_LEAD;
        end
      end

      ST_LEAD: begin
        lead_next  = lead_found;
        zero_next  = ~|din_reg;
        state_next = ST_SHIFT;
      end

      ST_SHIFT: begin
        divisor_next = normalized[IN_W-1-:DIV_W];
        remainder_next = {2'b01, {(DIV_W - 1) {1'b0}}};
        quotient_next = {QUO_W{1'b0}};
        count_next = COUNT_LAST;
        state_next = ST_ITER;
      end

      ST_ITER: begin
        quotient_next = {quotient_reg[QUO_W-2:0], quotient_bit};
        if (quotient_bit) remainder_next = {difference[DIV_W-1:0], 1'b0};
        else remainder_next = {remainder_reg[DIV_W-1:0], 1'b0};
        count_next = count_reg - 1'b1;
        if (count_reg == {COUNT_W{1'b0}}) state_next = ST_FINISH;
      end

      ST_FINISH: begin
        done_next  = 1'b1;
        state_next = ST_IDLE;
        if (zero_reg) begin
          exp_next  = {EXP_W{1'b0}};
          frac_next = {FRAC_W{1'b1}};
        end else if (quotient_reg[QUO_W-1] || rounded[FRAC_W]) begin
          exp_next  = lead_reg;
          frac_next = {FRAC_W{1'b0}};
        end else begin
          exp_next  = lead_reg + 1'b1;
          frac_next = rounded[FRAC_W-1:0];
        end
      end

      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      count_reg <= {COUNT_W{1'b0}};
      done_reg  <= 1'b0;
      exp_reg   <= {EXP_W{1'b0}};
      frac_reg  <= {FRAC_W{1'b0}};
    end else begin
      state_reg <= state_next;
      count_reg <= count_next;
      done_reg  <= done_next;
      exp_reg   <= exp_next;
      frac_reg  <= frac_next;
    end
  end

  // Datapath
  always @(posedge clk) begin
    din_reg       <= din_next;
    lead_reg      <= lead_next;
    zero_reg      <= zero_next;
    divisor_reg   <= divisor_next;
    remainder_reg <= remainder_next;
    quotient_reg  <= quotient_next;
  end

endmodule

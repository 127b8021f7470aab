// Five-bin groups of a header window. We add the powers as they stream past, and
// group v closes at bin 4v + 2, which also opens group v + 1. Group 0 wraps, so its
// first three powers wait in a register and close it after bin L - 1. The strongest
// group w is the v of the largest sum, the lowest v on a tie, and GROUP is w + 1 when
// 4 S_(w+1) > 3 S_w, else w. The 34-bit sums and compares are cut into halves over
// two cycles, which the stream allows because a power arrives only every other cycle.
`include "vrx_defs.vh"

module vrx_peak_group (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire                       power_valid,
    input  wire [   `VRX_POWER_W-1:0] power,
    input  wire [      `VRX_FFT_AW:0] bin,
    input  wire [      `VRX_FFT_AW:0] last,
    output wire [`VRX_PK_GROUP_W-1:0] group
);

  localparam AW = `VRX_FFT_AW;
  localparam POWER_W = `VRX_POWER_W;
  localparam GROUP_W = `VRX_PK_GROUP_W;
  // Five powers of at most 2^31 each
  localparam SUM_W = 34;
  localparam HALF_W = SUM_W / 2;
  localparam [1:0] CLOSING = 2'd2;
  localparam [AW:0] HEAD_LAST = 2;

  // Stage A: low halves
  reg                tail_wait_reg;
  reg                tail_reg;
  reg  [ HALF_W-1:0] running_low_reg;
  reg                carry_reg;
  reg  [ HALF_W-1:0] operand_high_reg;
  reg                high_valid_reg;
  reg                high_close_reg;
  reg                high_head_reg;
  reg  [GROUP_W-1:0] high_index_reg;

  // Stage B: high halves
  reg  [ HALF_W-1:0] running_high_reg;
  reg  [ HALF_W-1:0] head_low_reg;
  reg  [ HALF_W-1:0] head_high_reg;
  reg  [ HALF_W-1:0] sum_low_reg;
  reg  [ HALF_W-1:0] sum_high_reg;
  reg                sum_valid_reg;
  reg  [GROUP_W-1:0] sum_index_reg;

  // Stages C and D: compare, then keep the larger
  reg                compare_valid_reg;
  reg  [GROUP_W-1:0] compare_index_reg;
  reg                high_greater_reg;
  reg                high_equal_reg;
  reg                low_greater_reg;
  reg                low_equal_reg;
  reg  [ HALF_W-1:0] best_low_reg;
  reg  [ HALF_W-1:0] best_high_reg;
  reg  [GROUP_W-1:0] group_reg;

  // The sum of the group above the strongest, and of group 1 for a strongest group 0
  reg                next_pending_reg;
  reg  [ HALF_W-1:0] next_low_reg;
  reg  [ HALF_W-1:0] next_high_reg;
  reg  [ HALF_W-1:0] one_low_reg;
  reg  [ HALF_W-1:0] one_high_reg;

  // Stages E and F: 3 S_w against 4 S_(w+1) once group 0 has been compared
  reg                last_compare_reg;
  reg                above_valid_reg;
  reg  [  SUM_W+1:0] best_three_reg;
  reg  [  SUM_W+1:0] next_four_reg;
  reg  [GROUP_W-1:0] group_final_reg;

  wire               stage_a;
  wire               closing;
  wire               head;
  wire [ HALF_W-1:0] operand_low;
  wire [ HALF_W-1:0] operand_high;
  wire [   HALF_W:0] low_sum;
  wire [ HALF_W-1:0] high_sum;
  wire               wins;

  // The tail closes group 0 with the three powers kept from bins 0 to 2
  assign stage_a = power_valid | tail_reg;
  assign head = ~tail_reg & (bin == HEAD_LAST);
  assign closing = tail_reg | (bin[1:0] == CLOSING);
  assign operand_low = tail_reg ? head_low_reg : power[HALF_W-1:0];
  assign operand_high = tail_reg ? head_high_reg :
      {{(SUM_W - POWER_W) {1'b0}}, power[POWER_W-1:HALF_W]};
  assign low_sum = {1'b0, running_low_reg} + {1'b0, operand_low};
  assign high_sum = running_high_reg + operand_high_reg + {{(HALF_W - 1) {1'b0}}, carry_reg};

  // The tail follows the high half of bin L - 1
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_wait_reg <= 1'b0;
      tail_reg <= 1'b0;
      high_valid_reg <= 1'b0;
      sum_valid_reg <= 1'b0;
      compare_valid_reg <= 1'b0;
    end else begin
      tail_wait_reg <= power_valid & (bin == last);
      tail_reg <= tail_wait_reg;
      high_valid_reg <= stage_a;
      sum_valid_reg <= high_valid_reg & high_close_reg;
      compare_valid_reg <= sum_valid_reg;
    end
  end

  // Stage A. A closing bin starts the next group with its own power.
  always @(posedge clk) begin
    if (start) begin
      running_low_reg <= {HALF_W{1'b0}};
    end else if (stage_a) begin
      running_low_reg <= closing ? operand_low : low_sum[HALF_W-1:0];
    end
    if (stage_a) begin
      carry_reg <= low_sum[HALF_W];
      operand_high_reg <= operand_high;
      high_close_reg <= closing & ~head;
      high_head_reg <= head;
      high_index_reg <= tail_reg ? {GROUP_W{1'b0}} : bin[AW-1:2];
      if (head) head_low_reg <= low_sum[HALF_W-1:0];
      else if (closing) sum_low_reg <= low_sum[HALF_W-1:0];
    end
  end

  // Stage B
  always @(posedge clk) begin
    if (start) begin
      running_high_reg <= {HALF_W{1'b0}};
    end else if (high_valid_reg) begin
      running_high_reg <= (high_close_reg | high_head_reg) ? operand_high_reg : high_sum;
    end
    if (high_valid_reg && high_head_reg) head_high_reg <= high_sum;
    if (high_valid_reg && high_close_reg) begin
      sum_high_reg  <= high_sum;
      sum_index_reg <= high_index_reg;
    end
  end

  // Stage C
  always @(posedge clk) begin
    if (sum_valid_reg) begin
      compare_index_reg <= sum_index_reg;
      high_greater_reg <= sum_high_reg > best_high_reg;
      high_equal_reg <= sum_high_reg == best_high_reg;
      low_greater_reg <= sum_low_reg > best_low_reg;
      low_equal_reg <= sum_low_reg == best_low_reg;
    end
  end

  // Stage D. Groups 1 to L/4 - 1 arrive in order and group 0 last, so group 0 alone wins
  // a tie. The sums are still held here, because the next group closes four cycles or
  // more after this one.
  assign wins = high_greater_reg |
      high_equal_reg & (low_greater_reg | low_equal_reg & (compare_index_reg == {GROUP_W{1'b0}}));

  always @(posedge clk) begin
    if (start) begin
      best_low_reg <= {HALF_W{1'b0}};
      best_high_reg <= {HALF_W{1'b0}};
      group_reg <= {GROUP_W{1'b0}};
    end else if (compare_valid_reg && wins) begin
      best_low_reg <= sum_low_reg;
      best_high_reg <= sum_high_reg;
      group_reg <= compare_index_reg;
    end
  end

  // The group that closes after a new strongest one is the group above it, except
  // after group 0, which closes last and takes group 1 from its own register
  always @(posedge clk) begin
    if (start) begin
      next_pending_reg <= 1'b0;
      next_low_reg <= {HALF_W{1'b0}};
      next_high_reg <= {HALF_W{1'b0}};
    end else if (compare_valid_reg && wins) begin
      next_pending_reg <= (compare_index_reg != {GROUP_W{1'b0}});
      if (compare_index_reg == {GROUP_W{1'b0}}) begin
        next_low_reg  <= one_low_reg;
        next_high_reg <= one_high_reg;
      end
    end else if (compare_valid_reg && next_pending_reg) begin
      next_pending_reg <= 1'b0;
      next_low_reg <= sum_low_reg;
      next_high_reg <= sum_high_reg;
    end
    if (compare_valid_reg && compare_index_reg == {{(GROUP_W - 1) {1'b0}}, 1'b1}) begin
      one_low_reg  <= sum_low_reg;
      one_high_reg <= sum_high_reg;
    end
  end

  // Stages E and F
  always @(posedge clk) begin
    if (!rst_n || start) begin
      last_compare_reg <= 1'b0;
      above_valid_reg  <= 1'b0;
    end else begin
      last_compare_reg <= compare_valid_reg & (compare_index_reg == {GROUP_W{1'b0}});
      above_valid_reg  <= last_compare_reg;
    end
    if (last_compare_reg) begin
      best_three_reg <= {1'b0, best_high_reg, best_low_reg, 1'b0} +
          {2'b00, best_high_reg, best_low_reg};
      next_four_reg <= {next_high_reg, next_low_reg, 2'b00};
    end
  end

  always @(posedge clk) begin
    if (start) group_final_reg <= {GROUP_W{1'b0}};
    else if (above_valid_reg)
      group_final_reg <= (next_four_reg > best_three_reg) ?
          (group_reg + 1'b1) & last[AW-1:2] : group_reg;
  end

  assign group = group_final_reg;

endmodule

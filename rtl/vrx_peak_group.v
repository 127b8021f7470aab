// Group sums of a header window. S_v, the five-bin sum centred at 4v, and with a pair
// distance D the sum S'_v over the bins around 4v - D that S_v does not hold come from
// two running sums over the stream, the second one a cycle behind, so at most one of
// them closes in any cycle. S'_v is the five bins around 4v - D for D from 5, and bins
// 4v - D - 2 to 4v - 3 for D up to 4. A sum whose partner has not closed yet waits in a
// slot, and each Z_v = S_v + S'_v (or S_v alone without a pair) is compared with the best
// so far. The lowest v wins a tie.
`include "vrx_defs.vh"

module vrx_peak_group (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire [`VRX_AUX_PAIR_W-1:0] pair,
    input  wire                       power_valid,
    input  wire [   `VRX_POWER_W-1:0] power,
    input  wire [      `VRX_FFT_AW:0] bin,
    input  wire [      `VRX_FFT_AW:0] last,
    output wire [`VRX_PK_GROUP_W-1:0] group
);

  localparam AW = `VRX_FFT_AW;
  localparam POWER_W = `VRX_POWER_W;
  localparam GROUP_W = `VRX_PK_GROUP_W;
  localparam PAIR_W = `VRX_AUX_PAIR_W;
  localparam SUM_W = 34;
  localparam Z_W = SUM_W + 1;
  localparam SLOTS = 8;
  localparam SLOT_W = 3;
  localparam [1:0] GROUP_PHASE = 2'd2;
  localparam [PAIR_W-1:0] PAIR_FIRST = 5'd2;
  localparam [PAIR_W-1:0] PAIR_LAST = 5'd28;
  localparam [PAIR_W-1:0] OVERLAP_LAST = 5'd4;
  localparam [2:0] SHARED_WIDTH = 3'd5;
  // The narrow windows end at 4v - 3
  localparam [1:0] NARROW_PHASE = 2'd1;
  localparam [AW-1:0] NARROW_OFFSET = 3;

  reg                    paired_reg;
  reg  [            1:0] other_phase_reg;
  reg  [            2:0] other_width_reg;
  reg  [         AW-1:0] other_offset_reg;

  // The stream one cycle later for the sums around the other path
  reg                    delayed_valid_reg;
  reg  [    POWER_W-1:0] delayed_power_reg;
  reg  [           AW:0] delayed_bin_reg;

  // Sums waiting for their partners, S_v by v and S'_v by v mod 8
  reg  [SLOTS*SUM_W-1:0] group_slot_reg;
  reg  [SLOTS*SUM_W-1:0] other_slot_reg;
  reg  [      SLOTS-1:0] other_held_reg;

  // Pair, Z and the best so far
  reg                    pair_valid_reg;
  reg  [      SUM_W-1:0] pair_a_reg;
  reg  [      SUM_W-1:0] pair_b_reg;
  reg  [    GROUP_W-1:0] pair_index_reg;
  reg                    z_valid_reg;
  reg  [        Z_W-1:0] z_reg;
  reg  [    GROUP_W-1:0] z_index_reg;
  reg                    best_valid_reg;
  reg  [        Z_W-1:0] best_reg;
  reg  [    GROUP_W-1:0] group_reg;

  wire                   group_valid;
  wire [      SUM_W-1:0] group_sum;
  // The v of a sum is its bin over four, and the tail is group 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   group_tail;
  wire [         AW-1:0] group_bin;
  wire [         AW-1:0] other_position;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   other_valid;
  wire [      SUM_W-1:0] other_sum;
  wire [         AW-1:0] other_bin;
  wire                   other_tail;
  wire [    GROUP_W-1:0] group_index;
  wire [    GROUP_W-1:0] other_index;
  wire [     SLOT_W-1:0] group_slot;
  wire [     SLOT_W-1:0] other_slot;
  wire                   other_late;
  wire                   wins;
  wire [    GROUP_W-1:0] index_mask;

  assign index_mask = last[AW-1:2];

  always @(posedge clk) begin
    if (start) begin
      paired_reg <= (pair >= PAIR_FIRST) && (pair <= PAIR_LAST);
      if (pair <= OVERLAP_LAST) begin
        other_phase_reg  <= NARROW_PHASE;
        other_width_reg  <= pair[2:0];
        other_offset_reg <= NARROW_OFFSET;
      end else begin
        other_phase_reg  <= GROUP_PHASE - pair[1:0];
        other_width_reg  <= SHARED_WIDTH;
        other_offset_reg <= {{(AW - PAIR_W) {1'b0}}, pair} - {{(AW - 2) {1'b0}}, GROUP_PHASE};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) delayed_valid_reg <= 1'b0;
    else delayed_valid_reg <= power_valid & paired_reg;
    delayed_power_reg <= power;
    delayed_bin_reg   <= bin;
  end

  vrx_peak_fives u_group_sums (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .phase      (GROUP_PHASE),
      .width      (SHARED_WIDTH),
      .power_valid(power_valid),
      .power      (power),
      .bin        (bin),
      .last       (last),
      .sum_valid  (group_valid),
      .sum        (group_sum),
      .sum_bin    (group_bin),
      .sum_tail   (group_tail)
  );

  vrx_peak_fives u_other_sums (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .phase      (other_phase_reg),
      .width      (other_width_reg),
      .power_valid(delayed_valid_reg),
      .power      (delayed_power_reg),
      .bin        (delayed_bin_reg),
      .last       (last),
      .sum_valid  (other_valid),
      .sum        (other_sum),
      .sum_bin    (other_bin),
      .sum_tail   (other_tail)
  );

  // S'_v closes at bin 4v - D + 2, or 4v - 3 for D up to 4, modulo L
  assign group_index = group_bin[AW-1:2] & index_mask;
  assign other_position = other_bin + other_offset_reg;
  assign other_index = other_position[AW-1:2] & index_mask;
  assign group_slot = group_index[SLOT_W-1:0];
  assign other_slot = other_index[SLOT_W-1:0];

  // S'_v finds S_v waiting when S_v closed first: at the tail, or with 4v + 2 at or below
  // its own closing bin. The slots of S_v are only taken for v up to 7, and a later S'_v
  // with the same v mod 8 must not read them.
  assign other_late = other_tail | ((other_index != {GROUP_W{1'b0}}) &
      ({other_index, 2'b10} <= other_bin));

  always @(posedge clk) begin
    if (!rst_n || start) begin
      other_held_reg <= {SLOTS{1'b0}};
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= 1'b0;
      if (group_valid && !paired_reg) begin
        pair_valid_reg <= 1'b1;
      end else if (group_valid && other_held_reg[group_slot]) begin
        pair_valid_reg <= 1'b1;
        other_held_reg[group_slot] <= 1'b0;
      end
      if (other_valid && other_late) begin
        pair_valid_reg <= 1'b1;
      end else if (other_valid) begin
        other_held_reg[other_slot] <= 1'b1;
      end
    end
  end

  // A slot is written only by a sum that waits, because S_v of v from 8 up shares the
  // slot of an S_v that waits for its partner across bin 0
  always @(posedge clk) begin
    if (group_valid) begin
      pair_a_reg <= group_sum;
      pair_b_reg <= paired_reg ? other_slot_reg[group_slot*SUM_W+:SUM_W] : {SUM_W{1'b0}};
      pair_index_reg <= group_index;
      if (paired_reg && !other_held_reg[group_slot])
        group_slot_reg[group_slot*SUM_W+:SUM_W] <= group_sum;
    end
    if (other_valid) begin
      pair_a_reg <= other_sum;
      pair_b_reg <= group_slot_reg[other_slot*SUM_W+:SUM_W];
      pair_index_reg <= other_index;
      if (!other_late) other_slot_reg[other_slot*SUM_W+:SUM_W] <= other_sum;
    end
  end

  // Z, then the compare. A larger Z wins, and an equal one with a lower v.
  always @(posedge clk) begin
    if (!rst_n || start) z_valid_reg <= 1'b0;
    else z_valid_reg <= pair_valid_reg;
    if (pair_valid_reg) begin
      z_reg <= {1'b0, pair_a_reg} + {1'b0, pair_b_reg};
      z_index_reg <= pair_index_reg;
    end
  end

  assign wins = ~best_valid_reg | (z_reg > best_reg) |
      ((z_reg == best_reg) & (z_index_reg < group_reg));

  always @(posedge clk) begin
    if (!rst_n || start) begin
      best_valid_reg <= 1'b0;
      group_reg <= {GROUP_W{1'b0}};
    end else if (z_valid_reg && wins) begin
      best_valid_reg <= 1'b1;
      best_reg <= z_reg;
      group_reg <= z_index_reg;
    end
  end

  assign group = group_reg;

endmodule

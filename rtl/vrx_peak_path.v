// Path tests on the windowed magnitudes of the bins read once more. The levels come one a
// cycle as V_0, V_1+ to V_29+ and V_1- to V_29-, and each V_i is judged when V_(i+1) has
// arrived, for the other path of the window (OTHER), for the pair comparison of the job's
// PAIR and for the leading offset l. The squares of the significance test and of the
// centroid use the peak unit's multiplier, one issue a cycle, at fixed level slots.
`include "vrx_defs.vh"

module vrx_peak_path (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire [`VRX_AUX_PAIR_W-1:0] pair,
    // Neither a search window nor a rotation
    input  wire                       lead_on,
    input  wire                       down,
    input  wire [                3:0] log2n,
    // TOTAL - P_PEAK - P_LEFT - P_RIGHT, stable before the first square
    input  wire [   `VRX_TOTAL_W-1:0] rest,
    input  wire                       level_valid,
    input  wire [               16:0] level,
    output wire                       mult_issue,
    output wire [               16:0] mult_operand,
    input  wire [               33:0] mult_p,
    output wire                       capture,
    output wire                       lead_done,
    output wire [                4:0] lead,
    output wire [`VRX_PK_OTHER_W-1:0] other,
    output wire                       limit,
    output wire [               12:0] centroid,
    output wire                       done
);

  localparam LEVEL_W = 17;
  localparam INDEX_W = 5;
  localparam COUNT_W = 6;
  localparam SQUARE_W = 2 * LEVEL_W;
  localparam WIDE_W = 48;
  localparam HALF_W = WIDE_W / 2;
  localparam OTHER_W = `VRX_PK_OTHER_W;
  localparam PAIR_W = `VRX_AUX_PAIR_W;

  // Level slots: n = i for V_i+, n = 29 + i for V_i-
  localparam [COUNT_W-1:0] UP_FIRST = 6'd3;
  localparam [COUNT_W-1:0] UP_LAST = 6'd29;
  localparam [COUNT_W-1:0] OTHER_START = 6'd30;
  localparam [COUNT_W-1:0] OTHER_FIRST = 6'd32;
  localparam [COUNT_W-1:0] OTHER_LAST = 6'd58;
  localparam [COUNT_W-1:0] CENTROID_UP_LAST = 6'd3;
  localparam [COUNT_W-1:0] UP_SQUARE = 6'd33;
  localparam [INDEX_W-1:0] NEAREST = 5'd2;
  localparam [PAIR_W-1:0] PAIR_FIRST = 5'd2;
  localparam [PAIR_W-1:0] PAIR_LAST = 5'd28;

  // Square tags
  localparam [1:0] TAG_NONE = 2'd0;
  localparam [1:0] TAG_CENTROID = 2'd1;
  localparam [1:0] TAG_UP = 2'd2;
  localparam [1:0] TAG_OTHER = 2'd3;

  // Level history
  reg  [COUNT_W-1:0] count_reg;
  reg  [LEVEL_W-1:0] zero_reg;
  reg  [LEVEL_W+1:0] zero_three_reg;
  reg  [LEVEL_W-1:0] nearer_reg;
  reg  [LEVEL_W-1:0] farther_reg;

  // Candidates of both sides and the pair comparison
  reg  [LEVEL_W-1:0] up_best_reg;
  reg  [INDEX_W-1:0] up_index_reg;
  reg  [LEVEL_W-1:0] other_best_reg;
  reg  [INDEX_W-1:0] other_index_reg;
  reg  [LEVEL_W-1:0] pair_up_reg;
  reg  [INDEX_W-1:0] pair_index_reg;
  reg  [LEVEL_W-1:0] pair_other_reg;
  reg                capture_reg;

  // Squares in flight and the significance test
  reg  [        1:0] tag_d1_reg;
  reg  [        1:0] tag_d2_reg;
  reg  [        2:0] coef_d1_reg;
  reg  [        2:0] coef_d2_reg;
  reg                last_d1_reg;
  reg                last_d2_reg;
  reg  [ WIDE_W-1:0] scaled_reg;
  reg  [        1:0] scaled_tag_reg;
  reg                high_greater_reg;
  reg                high_equal_reg;
  reg                low_greater_reg;
  reg  [        1:0] compare_tag_reg;
  reg                up_twice_reg;
  reg                up_significant_reg;
  reg                other_twice_reg;

  // Decisions
  reg                final_reg;
  reg                decided_reg;
  reg                up_wins_reg;
  reg  [INDEX_W-1:0] lead_reg;
  reg  [OTHER_W-1:0] other_reg;
  reg                other_done_reg;

  wire [INDEX_W-1:0] index;
  wire               up_step;
  wire               other_step;
  wire               local_top;
  wire               in_pair;
  wire               up_update;
  wire               other_update;
  wire               pair_up_update;
  wire               pair_other_update;
  wire               pair_none;
  wire               pair_distance;
  wire               centroid_slot;
  wire               up_slot;
  wire [        2:0] coef;
  wire [ WIDE_W-1:0] rest_scaled;
  wire               significant;
  wire               up_passes;
  wire               other_passes;
  wire               centroid_done;
  wire               centroid_zero;
  wire [INDEX_W-1:0] up_distance;
  wire [INDEX_W-1:0] other_distance;
  wire [        2:0] centroid_distance;

  assign pair_none = (pair == {PAIR_W{1'b0}});
  assign pair_distance = (pair >= PAIR_FIRST) & (pair <= PAIR_LAST);

  // V_i is judged at the arrival of V_(i+1), from V_(i-1) and V_i held in the history
  assign up_step = level_valid & (count_reg >= UP_FIRST) & (count_reg <= UP_LAST);
  assign other_step = level_valid & (count_reg >= OTHER_FIRST) & (count_reg <= OTHER_LAST);
  // Slot counts modulo 32, which is exact over the slots that are judged
  assign up_distance = count_reg[INDEX_W-1:0] - 5'd1;
  assign other_distance = count_reg[INDEX_W-1:0] - OTHER_START[INDEX_W-1:0];
  assign index = up_step ? up_distance : other_distance;

  // Local maximum, where i = 2 must also pass 4 V_2 > 3 V_0
  assign local_top = (nearer_reg >= farther_reg) & (nearer_reg > level) &
      ((index != NEAREST) | ({nearer_reg, 2'b00} > zero_three_reg));
  assign in_pair = pair_distance & ({1'b0, index} + 6'd1 >= {1'b0, pair}) &
      ({1'b0, index} <= {1'b0, pair} + 6'd1);

  // Strictly larger, so the nearest candidate and the lowest i of the pair keep a tie
  assign up_update = up_step & local_top & (nearer_reg > up_best_reg);
  assign other_update = other_step & local_top & (nearer_reg > other_best_reg);
  assign pair_up_update = up_step & in_pair & (nearer_reg > pair_up_reg);
  assign pair_other_update = other_step & in_pair & (nearer_reg > pair_other_reg);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      count_reg <= {COUNT_W{1'b0}};
      up_best_reg <= {LEVEL_W{1'b0}};
      up_index_reg <= {INDEX_W{1'b0}};
      other_best_reg <= {LEVEL_W{1'b0}};
      other_index_reg <= {INDEX_W{1'b0}};
      pair_up_reg <= {LEVEL_W{1'b0}};
      pair_index_reg <= {INDEX_W{1'b0}};
      pair_other_reg <= {LEVEL_W{1'b0}};
      capture_reg <= 1'b0;
    end else begin
      if (level_valid) count_reg <= count_reg + 1'b1;
      if (up_update) begin
        up_best_reg  <= nearer_reg;
        up_index_reg <= index;
      end
      if (other_update) begin
        other_best_reg  <= nearer_reg;
        other_index_reg <= index;
      end
      if (pair_up_update) begin
        pair_up_reg <= nearer_reg;
        pair_index_reg <= index;
      end
      if (pair_other_update) pair_other_reg <= nearer_reg;
      capture_reg <= pair_none ? up_update : pair_up_update;
    end
  end

  always @(posedge clk) begin
    if (level_valid) begin
      farther_reg <= nearer_reg;
      nearer_reg  <= level;
    end
    if (level_valid && count_reg == {COUNT_W{1'b0}}) begin
      zero_reg <= level;
      zero_three_reg <= {1'b0, level, 1'b0} + {2'b00, level};
    end
  end

  // Squares: V_0, V_1+ to V_3+ and V_1- to V_3- for the centroid as they arrive, then the
  // u-side candidate, and the other side's candidate once its last level has been judged
  assign centroid_slot = level_valid & ((count_reg <= CENTROID_UP_LAST) |
      ((count_reg >= OTHER_START) & (count_reg < UP_SQUARE)));
  assign up_slot = level_valid & (count_reg == UP_SQUARE);
  assign mult_issue = centroid_slot | up_slot | final_reg;
  assign mult_operand = up_slot ? up_best_reg : final_reg ? other_best_reg : level;

  // Weight of V[k + i] in natural bin order, i u for the u side and -i u for the other
  assign centroid_distance = count_reg[2:0] - UP_LAST[2:0];
  assign coef = (count_reg <= CENTROID_UP_LAST) ?
      (down ? 3'd0 - count_reg[2:0] : count_reg[2:0]) :
      (down ? centroid_distance[2:0] : 3'd0 - centroid_distance[2:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_d1_reg <= TAG_NONE;
      tag_d2_reg <= TAG_NONE;
      scaled_tag_reg <= TAG_NONE;
      compare_tag_reg <= TAG_NONE;
    end else begin
      tag_d1_reg <= centroid_slot ? TAG_CENTROID : up_slot ? TAG_UP :
          final_reg ? TAG_OTHER : TAG_NONE;
      tag_d2_reg <= tag_d1_reg;
      scaled_tag_reg <= (tag_d2_reg == TAG_CENTROID) ? TAG_NONE : tag_d2_reg;
      compare_tag_reg <= scaled_tag_reg;
    end
    coef_d1_reg <= coef;
    coef_d2_reg <= coef_d1_reg;
    last_d1_reg <= centroid_slot & (count_reg == UP_SQUARE - 6'd1);
    last_d2_reg <= last_d1_reg;
  end

  // L V_i^2 > 16 T', split at bit 24 over two cycles
  assign rest_scaled = {rest, 4'b0000};

  always @(posedge clk) begin
    scaled_reg <= {{(WIDE_W - SQUARE_W) {1'b0}}, mult_p} << log2n;
    high_greater_reg <= scaled_reg[WIDE_W-1:HALF_W] > rest_scaled[WIDE_W-1:HALF_W];
    high_equal_reg <= scaled_reg[WIDE_W-1:HALF_W] == rest_scaled[WIDE_W-1:HALF_W];
    low_greater_reg <= scaled_reg[HALF_W-1:0] > rest_scaled[HALF_W-1:0];
  end

  assign significant = high_greater_reg | (high_equal_reg & low_greater_reg);

  always @(posedge clk) begin
    if (up_slot) up_twice_reg <= {up_best_reg, 1'b0} > {1'b0, zero_reg};
    if (final_reg) other_twice_reg <= {other_best_reg, 1'b0} > {1'b0, zero_reg};
    if (compare_tag_reg == TAG_UP) up_significant_reg <= significant;
  end

  assign up_passes = up_twice_reg & up_significant_reg;
  assign other_passes = other_twice_reg & significant;

  // l once the other side's last level has been judged. PAIR 1 and 29 to 31 keep l = 0.
  always @(posedge clk) begin
    if (!rst_n || start) begin
      final_reg <= 1'b0;
      decided_reg <= 1'b0;
      lead_reg <= {INDEX_W{1'b0}};
      up_wins_reg <= 1'b0;
    end else begin
      final_reg <= other_step & (count_reg == OTHER_LAST);
      if (final_reg) begin
        decided_reg <= 1'b1;
        up_wins_reg <= (up_best_reg >= other_best_reg);
        if (lead_on && pair_none && up_best_reg >= other_best_reg && up_passes)
          lead_reg <= up_index_reg;
        if (lead_on && pair_distance && pair_up_reg > pair_other_reg &&
            {pair_up_reg, 2'b00} > {2'b00, zero_reg})
          lead_reg <= pair_index_reg;
      end
    end
  end

  // OTHER once the other side's candidate has been tested
  always @(posedge clk) begin
    if (!rst_n || start) begin
      other_reg <= {OTHER_W{1'b0}};
      other_done_reg <= 1'b0;
    end else if (compare_tag_reg == TAG_OTHER) begin
      other_done_reg <= 1'b1;
      if (lead_on && up_wins_reg && up_passes) other_reg <= {1'b0, up_index_reg};
      if (lead_on && !up_wins_reg && other_passes) other_reg <= 6'd0 - {1'b0, other_index_reg};
    end
  end

  vrx_peak_centroid u_centroid (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .weight_valid(tag_d2_reg == TAG_CENTROID),
      .weight      (mult_p),
      .coef        (coef_d2_reg),
      .weight_last (last_d2_reg),
      .done        (centroid_done),
      .zero        (centroid_zero),
      .centroid    (centroid)
  );

  assign capture = capture_reg;
  assign lead_done = decided_reg;
  assign lead = lead_reg;
  assign other = other_reg;
  assign limit = lead_on & ~pair_distance & (lead_reg == {INDEX_W{1'b0}}) & ~centroid_zero;
  assign done = other_done_reg & centroid_done;

endmodule

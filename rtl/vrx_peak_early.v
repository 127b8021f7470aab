// Earliest-path map of a down-dechirped window, and the windowed magnitudes of the
// bins read once more. Each bin of the stream is windowed with its two neighbours, and
// its magnitude waits 32 bins in a shift register before it is tested against the
// peak's and its two neighbours'. Bins L - 1 and 0 are formed after the last bin, and
// the history is then flushed. The re-read bins pass the same window and magnitude
// functions one a cycle, and the map leaves shifted down by the leading offset l.
`include "vrx_defs.vh"

module vrx_peak_early #(
    // A bin and its two neighbours, from the top
    parameter TRIPLE_W = 3 * `VRX_FFT_WORD_W
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire                       down,
    input  wire [      `VRX_FFT_AW:0] last,
    input  wire                       word_valid,
    input  wire [`VRX_FFT_WORD_W-1:0] word,
    input  wire [`VRX_FFT_WORD_W-1:0] previous,
    input  wire [`VRX_FFT_WORD_W-1:0] first,
    input  wire [      `VRX_FFT_AW:0] bin,
    input  wire                       peak_move,
    // X[k-1], X[k] and X[k+1] around the peak bin k
    input  wire [       TRIPLE_W-1:0] peak_words,
    // The bins read once more, X[k+2u] to X[k+30u], then X[k-2u] to X[k-30u]. The
    // cycle before the first of them is given to V_0.
    input  wire                       reread_first,
    input  wire                       far_valid,
    input  wire [`VRX_FFT_WORD_W-1:0] far_word,
    output wire                       done,
    output wire [`VRX_PK_EARLY_W-1:0] early,
    // V_0, V_1+ to V_29+, V_1- to V_29-, one a cycle
    output wire                       level_valid,
    output wire [               16:0] level_out,
    // Keeps the words of V_i+ one cycle after V_(i+1)+ has left
    input  wire                       lead_capture,
    input  wire [                4:0] lead,
    // X[q-u], X[q] and X[q+u] around the leading bin q = k + l u, from the top
    output wire [       TRIPLE_W-1:0] lead_words
);

  localparam AW = `VRX_FFT_AW;
  localparam BIN_W = `VRX_FFT_AW + 1;
  localparam WORD_W = `VRX_FFT_WORD_W;
  localparam MAP_W = `VRX_PK_EARLY_W;
  localparam SUM_W = 17;
  localparam WINDOWED_W = 18;
  localparam LEVEL_W = 17;
  // Both parts of Y, then A and B/2 of its magnitude
  localparam PAIR_W = 2 * WINDOWED_W;
  localparam SORTED_W = 2 * LEVEL_W - 1;
  localparam RATIO_LOG2 = 3;
  localparam EIGHTH_W = LEVEL_W - RATIO_LOG2;
  localparam DEPTH = 32;
  localparam DEPTH_LOG2 = 5;
  localparam HISTORY_W = DEPTH * LEVEL_W;
  localparam [AW-1:0] NEAREST = 2;
  localparam [AW-1:0] FARTHEST = DEPTH;
  localparam [BIN_W-1:0] FIRST_ENTRY = 1;
  localparam [BIN_W-1:0] FILLED_AFTER = DEPTH;
  localparam [DEPTH_LOG2-1:0] FLUSH_LAST = {DEPTH_LOG2{1'b1}};
  // Arrivals 1 to 29 hold the u side, 30 to 58 the other side
  localparam COUNT_W = 6;
  localparam [COUNT_W-1:0] OTHER_SIDE = 6'd29;
  // Words read once more, newest first. The words of V_i+ sit at entries 4 to 6 when
  // the capture for i comes.
  localparam LINE_DEPTH = 7;
  localparam LINE_W = LINE_DEPTH * `VRX_FFT_WORD_W;

  localparam [2:0] ST_DONE = 3'd0;
  localparam [2:0] ST_STREAM = 3'd1;
  localparam [2:0] ST_WRAP_LAST = 3'd2;
  localparam [2:0] ST_WRAP_FIRST = 3'd3;
  localparam [2:0] ST_FLUSH = 3'd4;
  localparam [2:0] ST_FINISH = 3'd5;

  // Control state
  reg  [           2:0] state_reg;
  reg  [           2:0] state_next;
  reg  [DEPTH_LOG2-1:0] flush_count_reg;
  reg  [DEPTH_LOG2-1:0] flush_count_next;

  // Bins kept for the window
  reg  [    WORD_W-1:0] before_reg;
  reg  [    WORD_W-1:0] second_reg;
  reg                   previous_move_reg;
  reg                   moved_reg;

  // Windowed bin, then its parts sorted, then its level
  reg                   windowed_valid_reg;
  reg                   windowed_move_reg;
  reg  [     BIN_W-1:0] windowed_index_reg;
  reg  [WINDOWED_W-1:0] windowed_i_reg;
  reg  [WINDOWED_W-1:0] windowed_q_reg;
  reg                   sorted_valid_reg;
  reg                   sorted_move_reg;
  reg  [     BIN_W-1:0] sorted_index_reg;
  reg  [   LEVEL_W-1:0] larger_reg;
  reg  [   LEVEL_W-2:0] smaller_half_reg;

  // History and map
  reg  [ HISTORY_W-1:0] history_reg;
  reg  [   LEVEL_W-1:0] first_level_reg;
  reg                   exit_valid_reg;
  reg  [   LEVEL_W-1:0] exit_level_reg;
  reg  [        AW-1:0] exit_bin_reg;
  reg                   not_below_nearer_reg;
  reg                   above_farther_reg;
  reg                   one_above_reg;
  reg  [  EIGHTH_W-1:0] peak_eighth_reg;
  reg  [        AW-1:0] peak_bin_reg;
  reg  [     MAP_W-1:0] map_reg;
  reg  [     MAP_W-1:0] map_next;

  reg                   issue;
  reg                   issue_move;
  reg  [    WORD_W-1:0] left_word;
  reg  [    WORD_W-1:0] centre_word;
  reg  [    WORD_W-1:0] right_word;
  wire [   LEVEL_W-1:0] level;
  wire [   LEVEL_W-1:0] oldest;
  wire [   LEVEL_W-1:0] second_oldest;
  wire                  push;
  wire                  capture;
  wire                  filled;
  wire [        AW-1:0] distance;
  // Only the bit index within the map is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        AW-1:0] map_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  in_map;
  wire                  exit_zero;
  wire                  exit_one;
  wire                  exit_above;
  wire                  exit_nearer;
  wire                  exit_farther;
  wire [        AW-1:0] one_distance;
  // Only the bit index within the map is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        AW-1:0] one_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  one_in_map;

  // Y = X[m] - ((X[m-1] + X[m+1]) >>> 2) for one part, with the 17-bit sum shifted
  function [WINDOWED_W-1:0] windowed_part;
    input [15:0] left_part;
    input [15:0] centre_part;
    input [15:0] right_part;
    reg [SUM_W-1:0] sum;
    begin
      sum = {left_part[15], left_part} + {right_part[15], right_part};
      windowed_part = {{2{centre_part[15]}}, centre_part} - {{3{sum[SUM_W-1]}}, sum[SUM_W-1:2]};
    end
  endfunction

  // Y as {Q, I} from the words {X[m-1], X[m], X[m+1]}
  function [PAIR_W-1:0] windowed;
    input [TRIPLE_W-1:0] words;
    begin
      windowed = {
        windowed_part(words[3*WORD_W-1-:16], words[2*WORD_W-1-:16], words[WORD_W-1-:16]),
        windowed_part(words[2*WORD_W+15-:16], words[WORD_W+15-:16], words[15:0])
      };
    end
  endfunction

  // Each part of Y lies within 49,151 of zero, so its magnitude fits 17 bits
  function [LEVEL_W-1:0] part_magnitude;
    input [WINDOWED_W-1:0] part;
    begin
      part_magnitude = part[WINDOWED_W-1] ?
          ~part[LEVEL_W-1:0] + {{(LEVEL_W - 1) {1'b0}}, 1'b1} : part[LEVEL_W-1:0];
    end
  endfunction

  // A, the larger magnitude of the two parts, then half the smaller, B/2
  function [SORTED_W-1:0] sorted;
    input [LEVEL_W-1:0] magnitude_i;
    input [LEVEL_W-1:0] magnitude_q;
    sorted = (magnitude_i > magnitude_q) ? {magnitude_i, magnitude_q[LEVEL_W-1:1]} :
        {magnitude_q, magnitude_i[LEVEL_W-1:1]};
  endfunction

  // |Y| = max(A, A - A/8 + B/2)
  function [LEVEL_W-1:0] level_of;
    input [LEVEL_W-1:0] larger;
    input [LEVEL_W-2:0] smaller_half;
    begin
      level_of = larger - {{RATIO_LOG2{1'b0}}, larger[LEVEL_W-1:RATIO_LOG2]} + {1'b0, smaller_half};
      if (larger > level_of) level_of = larger;
    end
  endfunction

  assign done = (state_reg == ST_DONE);

  // Source bins: X[m-2], X[m-1], X[m] while streaming, then the two wrapped bins
  always @* begin
    issue = 1'b0;
    issue_move = previous_move_reg;
    left_word = before_reg;
    centre_word = previous;
    right_word = word;
    case (state_reg)
      ST_STREAM: issue = word_valid & down & (bin[BIN_W-1:1] != {(BIN_W - 1) {1'b0}});
      ST_WRAP_LAST: begin
        issue = 1'b1;
        right_word = first;
      end
      ST_WRAP_FIRST: begin
        issue = 1'b1;
        issue_move = ~moved_reg;
        left_word = previous;
        centre_word = first;
        right_word = second_reg;
      end
      ST_FLUSH: begin
        issue = 1'b1;
        issue_move = 1'b0;
      end
      default:   issue = 1'b0;
    endcase
  end

  assign level = level_of(larger_reg, smaller_half_reg);

  assign oldest = history_reg[HISTORY_W-1-:LEVEL_W];
  assign second_oldest = history_reg[HISTORY_W-LEVEL_W-1-:LEVEL_W];
  assign push = sorted_valid_reg;
  assign capture = sorted_valid_reg & sorted_move_reg;
  assign filled = (sorted_index_reg > FILLED_AFTER);

  // Bins below the peak, modulo the transform size
  assign distance = (peak_bin_reg - exit_bin_reg) & last[AW-1:0];
  assign in_map = (distance >= NEAREST) & (distance <= FARTHEST);
  assign map_index = distance - NEAREST;
  assign exit_zero = ((exit_bin_reg & last[AW-1:0]) == {AW{1'b0}});
  assign exit_one = ((exit_bin_reg & last[AW-1:0]) == {{(AW - 1) {1'b0}}, 1'b1});

  // Local maximum above an eighth of the peak, at the full 17-bit level. A tie
  // with a neighbour goes to the farther bin.
  assign exit_above = (exit_level_reg > {{RATIO_LOG2{1'b0}}, peak_eighth_reg});
  assign exit_nearer = exit_zero ? ~one_above_reg : not_below_nearer_reg;
  assign exit_farther = exit_one | above_farther_reg;

  // Bin 0 leaves last, so bin 1 is tested without its farther neighbour and
  // loses its bit at the exit of bin 0 when bin 0 is not lower
  assign one_distance = (distance - 1'b1) & last[AW-1:0];
  assign one_in_map = (one_distance >= NEAREST) & (one_distance <= FARTHEST);
  assign one_index = one_distance - NEAREST;

  // Control
  always @* begin
    state_next = state_reg;
    flush_count_next = flush_count_reg;

    case (state_reg)
      ST_DONE: if (start) state_next = ST_STREAM;
      ST_STREAM: begin
        flush_count_next = {DEPTH_LOG2{1'b0}};
        if (word_valid && bin == last) state_next = down ? ST_WRAP_LAST : ST_DONE;
      end
      ST_WRAP_LAST: state_next = ST_WRAP_FIRST;
      ST_WRAP_FIRST: state_next = ST_FLUSH;
      ST_FLUSH: begin
        flush_count_next = flush_count_reg + 1'b1;
        if (flush_count_reg == FLUSH_LAST) state_next = ST_FINISH;
      end
      // The last exit is tested on the way out
      ST_FINISH: if (!windowed_valid_reg && !sorted_valid_reg) state_next = ST_DONE;
      default: state_next = ST_DONE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_DONE;
      flush_count_reg <= {DEPTH_LOG2{1'b0}};
      windowed_valid_reg <= 1'b0;
      sorted_valid_reg <= 1'b0;
      exit_valid_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      flush_count_reg <= flush_count_next;
      windowed_valid_reg <= issue;
      sorted_valid_reg <= windowed_valid_reg;
      exit_valid_reg <= push & filled;
    end
  end

  // Kept bins and peak moves
  always @(posedge clk) begin
    if (word_valid) begin
      before_reg <= previous;
      previous_move_reg <= peak_move;
      if (bin == {{(BIN_W - 1) {1'b0}}, 1'b1}) second_reg <= word;
    end
    if (state_reg == ST_DONE && start) moved_reg <= 1'b0;
    else if (word_valid && peak_move && bin != {BIN_W{1'b0}}) moved_reg <= 1'b1;
  end

  // Windowing and sorting. Entries are numbered 1 to L - 1, then L for bin 0,
  // then on through the flush.
  always @(posedge clk) begin
    if (state_reg == ST_DONE && start) windowed_index_reg <= {BIN_W{1'b0}};
    else if (issue) windowed_index_reg <= windowed_index_reg + 1'b1;
    if (issue) begin
      windowed_move_reg <= issue_move;
      {windowed_q_reg, windowed_i_reg} <= windowed({left_word, centre_word, right_word});
    end
    if (windowed_valid_reg) begin
      sorted_move_reg <= windowed_move_reg;
      sorted_index_reg <= windowed_index_reg;
      {larger_reg, smaller_half_reg} <= sorted(
          part_magnitude(windowed_i_reg), part_magnitude(windowed_q_reg)
      );
    end
  end

  // History shift, neighbour tests and the peak's own level. The exit that
  // leaves is compared with the next one in and the last one out.
  always @(posedge clk) begin
    if (push) begin
      history_reg <= {history_reg[HISTORY_W-LEVEL_W-1:0], level};
      exit_level_reg <= oldest;
      exit_bin_reg <= sorted_index_reg[AW-1:0] - FARTHEST;
      not_below_nearer_reg <= (oldest >= second_oldest);
      above_farther_reg <= (oldest > exit_level_reg);
      one_above_reg <= (first_level_reg > oldest);
    end
    if (push && sorted_index_reg == FIRST_ENTRY) first_level_reg <= level;
    if (capture) begin
      peak_eighth_reg <= level[LEVEL_W-1:RATIO_LOG2];
      peak_bin_reg <= sorted_index_reg[AW-1:0] & last[AW-1:0];
    end
  end

  // A move of the peak clears the map. Each bin within 32 below a peak leaves
  // the history after that peak's own level is taken, so every bit is decided
  // once against the final peak. The exit tested beside a move is 33 bins below
  // it, so the clear may win.
  always @* begin
    map_next = map_reg;
    if (exit_valid_reg && in_map)
      map_next[map_index[DEPTH_LOG2-1:0]] = exit_above & exit_nearer & exit_farther;
    if (exit_valid_reg && exit_zero && one_in_map && !one_above_reg)
      map_next[one_index[DEPTH_LOG2-1:0]] = 1'b0;
    if (capture) map_next = {MAP_W{1'b0}};
  end

  always @(posedge clk) begin
    map_reg <= map_next;
  end

  // Re-read bins. Arrival 1 (X[k+2u]) windows X[k+u] between X[k] and itself, arrival 30
  // (X[k-2u]) does the same with X[k-u], and every other arrival the two before it.
  // The order of the two neighbours does not change Y.
  reg  [ COUNT_W-1:0] arrival_count_reg;
  reg  [  WORD_W-1:0] older_reg;
  reg  [  WORD_W-1:0] newer_reg;
  reg  [  LINE_W-1:0] line_reg;
  reg  [TRIPLE_W-1:0] reread_source;
  wire [  WORD_W-1:0] centre_kept;
  wire [  WORD_W-1:0] near_up;
  wire [  WORD_W-1:0] near_other;
  wire                side_start;

  assign centre_kept = peak_words[2*WORD_W-1-:WORD_W];
  assign near_up = down ? peak_words[TRIPLE_W-1-:WORD_W] : peak_words[WORD_W-1:0];
  assign near_other = down ? peak_words[WORD_W-1:0] : peak_words[TRIPLE_W-1-:WORD_W];
  assign side_start = (arrival_count_reg == {COUNT_W{1'b0}}) | (arrival_count_reg == OTHER_SIDE);

  always @* begin
    if (reread_first) reread_source = peak_words;
    else if (arrival_count_reg == {COUNT_W{1'b0}}) reread_source = {centre_kept, near_up, far_word};
    else if (arrival_count_reg == OTHER_SIDE) reread_source = {centre_kept, near_other, far_word};
    else reread_source = {older_reg, newer_reg, far_word};
  end

  always @(posedge clk) begin
    if (!rst_n || (state_reg == ST_DONE && start)) arrival_count_reg <= {COUNT_W{1'b0}};
    else if (far_valid) arrival_count_reg <= arrival_count_reg + 1'b1;
    if (far_valid) begin
      older_reg <= side_start ? reread_source[2*WORD_W-1-:WORD_W] : newer_reg;
      newer_reg <= far_word;
    end
  end

  // The line takes X[k+u] ahead of the first arrival, so that V_2+ finds its three words
  always @(posedge clk) begin
    if (far_valid && arrival_count_reg == {COUNT_W{1'b0}})
      line_reg <= {line_reg[LINE_W-2*WORD_W-1:0], near_up, far_word};
    else if (far_valid) line_reg <= {line_reg[LINE_W-WORD_W-1:0], far_word};
  end

  // Window, sort and level stages, as for the stream
  reg                  reread_windowed_valid_reg;
  reg                  reread_sorted_valid_reg;
  reg                  reread_level_valid_reg;
  reg [WINDOWED_W-1:0] reread_i_reg;
  reg [WINDOWED_W-1:0] reread_q_reg;
  reg [  SORTED_W-1:0] reread_sorted_reg;
  reg [   LEVEL_W-1:0] reread_level_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reread_windowed_valid_reg <= 1'b0;
      reread_sorted_valid_reg <= 1'b0;
      reread_level_valid_reg <= 1'b0;
    end else begin
      reread_windowed_valid_reg <= reread_first | far_valid;
      reread_sorted_valid_reg <= reread_windowed_valid_reg;
      reread_level_valid_reg <= reread_sorted_valid_reg;
    end
    if (reread_first || far_valid) {reread_q_reg, reread_i_reg} <= windowed(reread_source);
    if (reread_windowed_valid_reg)
      reread_sorted_reg <= sorted(part_magnitude(reread_i_reg), part_magnitude(reread_q_reg));
    if (reread_sorted_valid_reg)
      reread_level_reg <= level_of(
          reread_sorted_reg[SORTED_W-1:LEVEL_W-1], reread_sorted_reg[LEVEL_W-2:0]
      );
  end

  assign level_valid = reread_level_valid_reg;
  assign level_out   = reread_level_reg;

  // Words around the leading bin
  reg [TRIPLE_W-1:0] lead_words_reg;

  always @(posedge clk) begin
    if (lead_capture) lead_words_reg <= line_reg[LINE_W-1-:TRIPLE_W];
  end

  // The map leaves shifted down by l bits, so that it counts from the leading bin
  assign early = map_reg >> lead;
  assign lead_words = lead_words_reg;

endmodule

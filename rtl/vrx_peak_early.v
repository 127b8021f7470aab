// Earliest-path map of a down-dechirped window, built in the peak unit's one pass.
// Each power waits 32 bins in a shift register and is tested against the running
// peak as it leaves. Every peak that can have that bin in its map has arrived by
// then, and a later move of the peak leaves the bin too far below it, so each bit
// is decided once and against the final peak. A move clears the map. After the last
// bin we push the 32 kept powers out at one per cycle, which completes the map of a
// late peak and, for a peak below bin 32, fills in the bins below it that wrap to
// the end of the spectrum.
`include "vrx_defs.vh"

module vrx_peak_early (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire                       down,
    input  wire [      `VRX_FFT_AW:0] last,
    input  wire                       power_valid,
    input  wire [   `VRX_POWER_W-1:0] power,
    input  wire [      `VRX_FFT_AW:0] bin,
    input  wire                       peak_move,
    // The low four bits of the peak drop out of the compare
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `VRX_POWER_W-1:0] peak_power,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `VRX_FFT_AW-1:0] peak_bin,
    output wire                       done,
    output wire [`VRX_PK_EARLY_W-1:0] early
);

  localparam AW = `VRX_FFT_AW;
  localparam BIN_W = `VRX_FFT_AW + 1;
  localparam POWER_W = `VRX_POWER_W;
  localparam MAP_W = `VRX_PK_EARLY_W;
  localparam DEPTH = 32;
  localparam DEPTH_LOG2 = 5;
  localparam RATIO_LOG2 = 4;
  localparam KEEP_W = POWER_W - RATIO_LOG2;
  localparam ENTRY_W = KEEP_W + 1;
  localparam HISTORY_W = DEPTH * ENTRY_W;
  localparam [AW-1:0] NEAREST = 2;
  localparam [AW-1:0] FARTHEST = DEPTH;
  localparam [DEPTH_LOG2-1:0] FLUSH_LAST = {DEPTH_LOG2{1'b1}};

  localparam [1:0] ST_DONE = 2'd0;
  localparam [1:0] ST_STREAM = 2'd1;
  localparam [1:0] ST_FLUSH = 2'd2;
  localparam [1:0] ST_FINISH = 2'd3;

  // Control state
  reg  [           1:0] state_reg;
  reg  [           1:0] state_next;
  reg  [DEPTH_LOG2-1:0] flush_count_reg;
  reg  [DEPTH_LOG2-1:0] flush_count_next;
  reg                   exit_valid_reg;

  // History and map
  reg  [ HISTORY_W-1:0] history_reg;
  reg  [   ENTRY_W-1:0] exit_power_reg;
  reg  [        AW-1:0] exit_bin_reg;
  reg  [     MAP_W-1:0] map_reg;
  reg  [     MAP_W-1:0] map_next;

  wire                  flushing;
  wire                  shift;
  wire                  exit_valid;
  wire                  filled;
  wire [   ENTRY_W-1:0] entry;
  wire [   ENTRY_W-1:0] oldest;
  wire [        AW-1:0] distance;
  // Only the bit index within the map is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        AW-1:0] map_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  in_map;
  wire                  exit_above;

  assign done = (state_reg == ST_DONE);
  assign early = map_reg;
  assign flushing = (state_reg == ST_FLUSH);
  assign shift = (power_valid & down) | flushing;

  // A bin leaving before bin 32 was pushed in by the previous job
  assign filled = (bin[BIN_W-1:DEPTH_LOG2] != {(BIN_W - DEPTH_LOG2) {1'b0}});
  assign exit_valid = flushing | (power_valid & down & filled);

  // 16 P > P_PEAK is P > P_PEAK >> 4, and any P from 2^28 up passes
  assign entry = {|power[POWER_W-1:KEEP_W], power[KEEP_W-1:0]};
  assign oldest = history_reg[HISTORY_W-1-:ENTRY_W];
  assign exit_above = exit_power_reg[KEEP_W] |
      (exit_power_reg[KEEP_W-1:0] > peak_power[POWER_W-1:RATIO_LOG2]);

  // Bins below the peak, modulo the transform size
  assign distance = (peak_bin - exit_bin_reg) & last[AW-1:0];
  assign in_map = (distance >= NEAREST) & (distance <= FARTHEST);
  assign map_index = distance - NEAREST;

  // Control
  always @* begin
    state_next = state_reg;
    flush_count_next = flush_count_reg;

    case (state_reg)
      ST_DONE:   if (start) state_next = ST_STREAM;
      ST_STREAM: begin
        flush_count_next = {DEPTH_LOG2{1'b0}};
        if (power_valid && bin == last) state_next = down ? ST_FLUSH : ST_DONE;
      end
      ST_FLUSH: begin
        flush_count_next = flush_count_reg + 1'b1;
        if (flush_count_reg == FLUSH_LAST) state_next = ST_FINISH;
      end
      ST_FINISH: state_next = ST_DONE;
      default:   state_next = ST_DONE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_DONE;
      flush_count_reg <= {DEPTH_LOG2{1'b0}};
      exit_valid_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      flush_count_reg <= flush_count_next;
      exit_valid_reg <= exit_valid;
    end
  end

  // History shift
  always @(posedge clk) begin
    if (shift) begin
      history_reg <= {history_reg[HISTORY_W-ENTRY_W-1:0], entry};
      exit_power_reg <= oldest;
      if (flushing) exit_bin_reg <= exit_bin_reg + 1'b1;
      else exit_bin_reg <= bin[AW-1:0] - FARTHEST;
    end
  end

  // Map update, one cycle after the bin so that the peak has moved
  always @* begin
    map_next = map_reg;
    if (power_valid && down && peak_move) map_next = {MAP_W{1'b0}};
    if (exit_valid_reg && in_map) map_next[map_index[DEPTH_LOG2-1:0]] = exit_above;
  end

  always @(posedge clk) begin
    map_reg <= map_next;
  end

endmodule

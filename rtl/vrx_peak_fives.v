// Running power sums over windows that end at the bins with bin mod 4 = phase. A window
// of five bins shares its closing bin with the next window, so one running sum serves
// every window, and a narrower window (width 1 to 4) leaves the bins between windows
// out. A window across bin 0 is summed up to its first closing bin, waits in a register
// and closes after bin L - 1. The 34-bit sums are cut into halves over two cycles, which
// the stream allows because a power arrives only every other cycle.
`include "vrx_defs.vh"

module vrx_peak_fives (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire [             1:0] phase,
    // 5, or 1 to 4 bins ending at the closing bin
    input  wire [             2:0] width,
    input  wire                    power_valid,
    input  wire [`VRX_POWER_W-1:0] power,
    input  wire [   `VRX_FFT_AW:0] bin,
    input  wire [   `VRX_FFT_AW:0] last,
    output wire                    sum_valid,
    output wire [            33:0] sum,
    // Closing bin of the sum, or phase for the window across bin 0
    output wire [ `VRX_FFT_AW-1:0] sum_bin,
    output wire                    sum_tail
);

  localparam AW = `VRX_FFT_AW;
  localparam POWER_W = `VRX_POWER_W;
  // Five powers of at most 2^31 each
  localparam SUM_W = 34;
  localparam HALF_W = SUM_W / 2;
  localparam [2:0] SHARED_WIDTH = 3'd5;

  // Stage A: low halves
  reg               tail_wait_reg;
  reg               tail_reg;
  reg  [HALF_W-1:0] running_low_reg;
  reg               carry_reg;
  reg  [HALF_W-1:0] operand_high_reg;
  reg               high_valid_reg;
  reg               high_close_reg;
  reg               high_head_reg;
  reg               high_tail_reg;
  reg  [    AW-1:0] high_bin_reg;

  // Stage B: high halves
  reg  [HALF_W-1:0] running_high_reg;
  reg  [HALF_W-1:0] head_low_reg;
  reg  [HALF_W-1:0] head_high_reg;
  reg  [HALF_W-1:0] sum_low_reg;
  reg  [HALF_W-1:0] sum_high_reg;
  reg               sum_valid_reg;
  reg               sum_tail_reg;
  reg  [    AW-1:0] sum_bin_reg;

  wire              shared;
  wire              straddle;
  wire              in_window;
  wire [       1:0] before_close;
  wire              stage_a;
  wire              closing;
  wire              head;
  wire [HALF_W-1:0] operand_low;
  wire [HALF_W-1:0] operand_high;
  wire [  HALF_W:0] low_sum;
  wire [HALF_W-1:0] high_sum;

  // A narrow window crosses bin 0 only when it reaches below bin 0 from bin phase. The
  // tail closes that window with the powers kept from bins 0 to phase.
  assign shared = (width == SHARED_WIDTH);
  assign straddle = shared | ({1'b0, phase} + 3'd1 < width);
  assign before_close = phase - bin[1:0];
  assign in_window = shared | ({1'b0, before_close} < width);
  assign stage_a = power_valid | tail_reg;
  assign head = ~tail_reg & straddle & (bin == {{(AW - 1) {1'b0}}, phase});
  assign closing = tail_reg | (bin[1:0] == phase);
  assign operand_low = tail_reg ? head_low_reg : in_window ? power[HALF_W-1:0] : {HALF_W{1'b0}};
  assign operand_high = tail_reg ? head_high_reg :
      in_window ? {{(SUM_W - POWER_W) {1'b0}}, power[POWER_W-1:HALF_W]} : {HALF_W{1'b0}};
  assign low_sum = {1'b0, running_low_reg} + {1'b0, operand_low};
  assign high_sum = running_high_reg + operand_high_reg + {{(HALF_W - 1) {1'b0}}, carry_reg};

  // The tail follows the high half of bin L - 1
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_wait_reg  <= 1'b0;
      tail_reg       <= 1'b0;
      high_valid_reg <= 1'b0;
      sum_valid_reg  <= 1'b0;
    end else begin
      tail_wait_reg  <= power_valid & (bin == last) & straddle;
      tail_reg       <= tail_wait_reg;
      high_valid_reg <= stage_a;
      sum_valid_reg  <= high_valid_reg & high_close_reg;
    end
  end

  // Stage A. A closing bin starts the next window with its own power.
  always @(posedge clk) begin
    if (start) begin
      running_low_reg <= {HALF_W{1'b0}};
    end else if (stage_a) begin
      running_low_reg <= !closing ? low_sum[HALF_W-1:0] : shared ? operand_low : {HALF_W{1'b0}};
    end
    if (stage_a) begin
      carry_reg <= low_sum[HALF_W];
      operand_high_reg <= operand_high;
      high_close_reg <= closing & ~head;
      high_head_reg <= head;
      high_tail_reg <= tail_reg;
      high_bin_reg <= tail_reg ? {{(AW - 2) {1'b0}}, phase} : bin[AW-1:0];
      if (head) head_low_reg <= low_sum[HALF_W-1:0];
      else if (closing) sum_low_reg <= low_sum[HALF_W-1:0];
    end
  end

  // Stage B
  always @(posedge clk) begin
    if (start) begin
      running_high_reg <= {HALF_W{1'b0}};
    end else if (high_valid_reg) begin
      running_high_reg <= !(high_close_reg | high_head_reg) ? high_sum :
          shared ? operand_high_reg : {HALF_W{1'b0}};
    end
    if (high_valid_reg && high_head_reg) head_high_reg <= high_sum;
    if (high_valid_reg && high_close_reg) begin
      sum_high_reg <= high_sum;
      sum_bin_reg  <= high_bin_reg;
      sum_tail_reg <= high_tail_reg;
    end
  end

  assign sum_valid = sum_valid_reg;
  assign sum = {sum_high_reg, sum_low_reg};
  assign sum_bin = sum_bin_reg;
  assign sum_tail = sum_tail_reg;

endmodule

// Preamble power sums and their RSSI and SNR in Q8.8 dB. A window is added to
// the running sums after both are brought to the larger block exponent, and
// wide adds are split in two halves to keep each cycle short. The conversion
// takes log2 of each sum with a leading-one detector and a 32-entry correction
// table, then scales by 10 log10(2) with shifts and adds.
`include "vrx_defs.vh"

module vrx_sync_db #(
    parameter SUM_TOTAL_W = 48,
    parameter SUM_PEAK_W  = 36
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      acc_start,
    input  wire                      acc_first,
    input  wire [  `VRX_TOTAL_W-1:0] acc_total,
    input  wire [  `VRX_POWER_W-1:0] acc_peak,
    input  wire [`VRX_FFT_EXP_W-1:0] acc_exp,
    input  wire                      conv_start,
    input  wire [               1:0] conv_log2k,
    input  wire [               3:0] conv_sf,
    input  wire [   SUM_TOTAL_W-1:0] sum_total_in,
    input  wire [    SUM_PEAK_W-1:0] sum_peak_in,
    input  wire [`VRX_FFT_EXP_W-1:0] sum_exp_in,
    output wire                      done,
    output wire [   SUM_TOTAL_W-1:0] sum_total_out,
    output wire [    SUM_PEAK_W-1:0] sum_peak_out,
    output wire [`VRX_FFT_EXP_W-1:0] sum_exp_out,
    output wire [              15:0] rssi,
    output wire [              15:0] snr
);

  localparam HALF_W = SUM_TOTAL_W / 2;
  localparam LOG_W = 26;
  localparam SCALE_W = 28;
  localparam LOD_W = 6;
  localparam TABLE_W = 13;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_ACC_SHIFT = 4'd1;
  localparam [3:0] S_ACC_LOW = 4'd2;
  localparam [3:0] S_ACC_HIGH = 4'd3;
  localparam [3:0] S_NOISE_HIGH = 4'd4;
  localparam [3:0] S_LOD = 4'd5;
  localparam [3:0] S_NORM = 4'd6;
  localparam [3:0] S_LOG = 4'd7;
  localparam [3:0] S_LEVEL = 4'd8;
  localparam [3:0] S_SCALE = 4'd9;
  localparam [3:0] S_ROUND = 4'd10;

  localparam [1:0] OP_TOTAL = 2'd0;
  localparam [1:0] OP_PEAK = 2'd1;
  localparam [1:0] OP_NOISE = 2'd2;

  localparam [15:0] DB_MAX = 16'h7FFF;
  localparam [15:0] DB_MIN = 16'h8000;

  reg [3:0] step_reg;
  reg [3:0] step_next;
  reg done_reg;
  reg done_next;

  reg [SUM_TOTAL_W-1:0] a_total_reg;
  reg [SUM_TOTAL_W-1:0] a_total_next;
  reg [SUM_TOTAL_W-1:0] b_total_reg;
  reg [SUM_TOTAL_W-1:0] b_total_next;
  reg [SUM_PEAK_W-1:0] a_peak_reg;
  reg [SUM_PEAK_W-1:0] a_peak_next;
  reg [SUM_PEAK_W-1:0] b_peak_reg;
  reg [SUM_PEAK_W-1:0] b_peak_next;
  reg [3:0] shift_a_reg;
  reg [3:0] shift_a_next;
  reg [3:0] shift_b_reg;
  reg [3:0] shift_b_next;
  reg [`VRX_FFT_EXP_W-1:0] exp_reg;
  reg [`VRX_FFT_EXP_W-1:0] exp_next;
  reg carry_total_reg;
  reg carry_total_next;
  reg carry_peak_reg;
  reg carry_peak_next;

  reg [SUM_TOTAL_W-1:0] sum_total_reg;
  reg [SUM_TOTAL_W-1:0] sum_total_next;
  reg [SUM_PEAK_W-1:0] sum_peak_reg;
  reg [SUM_PEAK_W-1:0] sum_peak_next;

  reg signed [6:0] adjust_reg;
  reg signed [6:0] adjust_next;
  reg [SUM_TOTAL_W-1:0] noise_reg;
  reg [SUM_TOTAL_W-1:0] noise_next;
  reg noise_negative_reg;
  reg noise_negative_next;
  reg [1:0] op_reg;
  reg [1:0] op_next;
  reg [SUM_TOTAL_W-1:0] x_reg;
  reg [SUM_TOTAL_W-1:0] x_next;
  reg [LOD_W-1:0] lead_reg;
  reg [LOD_W-1:0] lead_next;
  reg [15:0] frac_reg;
  reg [15:0] frac_next;
  reg [2:0] zero_reg;
  reg [2:0] zero_next;
  reg signed [LOG_W-1:0] log_total_reg;
  reg signed [LOG_W-1:0] log_total_next;
  reg signed [LOG_W-1:0] log_peak_reg;
  reg signed [LOG_W-1:0] log_peak_next;
  reg signed [LOG_W-1:0] log_noise_reg;
  reg signed [LOG_W-1:0] log_noise_next;
  reg signed [LOG_W-1:0] level_rssi_reg;
  reg signed [LOG_W-1:0] level_rssi_next;
  reg signed [LOG_W-1:0] level_snr_reg;
  reg signed [LOG_W-1:0] level_snr_next;
  reg signed [SCALE_W-1:0] scale_rssi_reg;
  reg signed [SCALE_W-1:0] scale_rssi_next;
  reg signed [SCALE_W-1:0] scale_snr_reg;
  reg signed [SCALE_W-1:0] scale_snr_next;
  reg [2:0] term_reg;
  reg [2:0] term_next;
  reg [15:0] rssi_reg;
  reg [15:0] rssi_next;
  reg [15:0] snr_reg;
  reg [15:0] snr_next;

  wire [TABLE_W-1:0] correction;

  vrx_sync_log_table u_table (
      .index(frac_reg[15:11]),
      .value(correction)
  );

  // Leading one by halving, six levels instead of a 48-deep priority chain. Bit 0
  // of the last part only matters through the zero flag.
  /* verilator lint_off UNUSEDSIGNAL */
  function [LOD_W-1:0] lead_one;
    input [SUM_TOTAL_W-1:0] value;
    reg [63:0] part64;
    reg [31:0] part32;
    reg [15:0] part16;
    reg [ 7:1] part8;
    reg [ 3:1] part4;
    begin
      part64 = {{(64 - SUM_TOTAL_W) {1'b0}}, value};
      lead_one[5] = |part64[63:32];
      part32 = lead_one[5] ? part64[63:32] : part64[31:0];
      lead_one[4] = |part32[31:16];
      part16 = lead_one[4] ? part32[31:16] : part32[15:0];
      lead_one[3] = |part16[15:8];
      part8 = lead_one[3] ? part16[15:9] : part16[7:1];
      lead_one[2] = |part8[7:4];
      part4 = lead_one[2] ? part8[7:5] : part8[3:1];
      lead_one[1] = |part4[3:2];
      lead_one[0] = lead_one[1] ? part4[3] : part4[1];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One term of 10 log10(2) = 2 + 1 + 2^-7 + 2^-9 + 2^-11 + 2^-15 + 2^-16
  function signed [SCALE_W-1:0] scale_term;
    input signed [LOG_W-1:0] level;
    input [2:0] term;
    reg signed [SCALE_W-1:0] wide;
    begin
      wide = {{(SCALE_W - LOG_W) {level[LOG_W-1]}}, level};
      case (term)
        3'd0: scale_term = wide;
        3'd1: scale_term = wide >>> 7;
        3'd2: scale_term = wide >>> 9;
        3'd3: scale_term = wide >>> 11;
        3'd4: scale_term = wide >>> 15;
        default: scale_term = wide >>> 16;
      endcase
    end
  endfunction

  // Q.16 to Q8.8, half up, saturated; the argument is the value without its low 7 bits
  function [15:0] round_db;
    input signed [SCALE_W-8:0] value;
    reg signed [SCALE_W-9:0] q8;
    begin
      q8 = value[SCALE_W-8:1] + {{(SCALE_W - 9) {1'b0}}, value[0]};
      if (q8 > $signed({{(SCALE_W - 24) {1'b0}}, 16'h7FFF})) round_db = DB_MAX;
      else if (q8 < $signed({{(SCALE_W - 24) {1'b1}}, 16'h8000})) round_db = DB_MIN;
      else round_db = q8[15:0];
    end
  endfunction

  // Only the 16 bits below the leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_TOTAL_W-1:0] normalized = x_reg << (SUM_TOTAL_W - 1 - lead_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_TOTAL_W-1:0] peak_wide = {{(SUM_TOTAL_W - SUM_PEAK_W) {1'b0}}, a_peak_reg};
  wire [LOG_W-1:0] log_value = {{(LOG_W - LOD_W - 16) {1'b0}}, lead_reg, frac_reg} +
      {{(LOG_W - TABLE_W) {1'b0}}, correction};
  wire signed [SCALE_W-1:0] scale_level_rssi = {
    {(SCALE_W - LOG_W) {level_rssi_reg[LOG_W-1]}}, level_rssi_reg
  };
  wire signed [SCALE_W-1:0] scale_level_snr = {
    {(SCALE_W - LOG_W) {level_snr_reg[LOG_W-1]}}, level_snr_reg
  };

  always @(*) begin
    step_next = step_reg;
    done_next = 1'b0;
    a_total_next = a_total_reg;
    b_total_next = b_total_reg;
    a_peak_next = a_peak_reg;
    b_peak_next = b_peak_reg;
    shift_a_next = shift_a_reg;
    shift_b_next = shift_b_reg;
    exp_next = exp_reg;
    carry_total_next = carry_total_reg;
    carry_peak_next = carry_peak_reg;
    sum_total_next = sum_total_reg;
    sum_peak_next = sum_peak_reg;
    adjust_next = adjust_reg;
    noise_next = noise_reg;
    noise_negative_next = noise_negative_reg;
    op_next = op_reg;
    x_next = x_reg;
    lead_next = lead_reg;
    frac_next = frac_reg;
    zero_next = zero_reg;
    log_total_next = log_total_reg;
    log_peak_next = log_peak_reg;
    log_noise_next = log_noise_reg;
    level_rssi_next = level_rssi_reg;
    level_snr_next = level_snr_reg;
    scale_rssi_next = scale_rssi_reg;
    scale_snr_next = scale_snr_reg;
    term_next = term_reg;
    rssi_next = rssi_reg;
    snr_next = snr_reg;

    case (step_reg)
      S_IDLE: begin
        if (acc_start) begin
          b_total_next = {{(SUM_TOTAL_W - `VRX_TOTAL_W) {1'b0}}, acc_total};
          b_peak_next  = {{(SUM_PEAK_W - `VRX_POWER_W) {1'b0}}, acc_peak};
          if (acc_first) begin
            a_total_next = {SUM_TOTAL_W{1'b0}};
            a_peak_next = {SUM_PEAK_W{1'b0}};
            shift_a_next = 4'd0;
            shift_b_next = 4'd0;
            exp_next = acc_exp;
          end else if (acc_exp > sum_exp_in) begin
            a_total_next = sum_total_in;
            a_peak_next = sum_peak_in;
            shift_a_next = acc_exp - sum_exp_in;
            shift_b_next = 4'd0;
            exp_next = acc_exp;
          end else begin
            a_total_next = sum_total_in;
            a_peak_next = sum_peak_in;
            shift_a_next = 4'd0;
            shift_b_next = sum_exp_in - acc_exp;
            exp_next = sum_exp_in;
          end
          step_next = S_ACC_SHIFT;
        end else if (conv_start) begin
          a_total_next = sum_total_in;
          a_peak_next = sum_peak_in;
          adjust_next = $signed({2'b00, sum_exp_in, 1'b0}) - 7'sd8 - $signed({5'd0, conv_log2k}) -
              $signed({2'b00, conv_sf, 1'b0});
          {carry_total_next, noise_next[HALF_W-1:0]} = {1'b0, sum_total_in[HALF_W-1:0]} -
              {1'b0, sum_peak_in[HALF_W-1:0]};
          step_next = S_NOISE_HIGH;
        end
      end

      // Accumulate one window
      S_ACC_SHIFT: begin
        a_total_next = a_total_reg >> {shift_a_reg, 1'b0};
        a_peak_next = a_peak_reg >> {shift_a_reg, 1'b0};
        b_total_next = b_total_reg >> {shift_b_reg, 1'b0};
        b_peak_next = b_peak_reg >> {shift_b_reg, 1'b0};
        step_next = S_ACC_LOW;
      end
      S_ACC_LOW: begin
        {carry_total_next, sum_total_next[HALF_W-1:0]} = {1'b0, a_total_reg[HALF_W-1:0]} +
            {1'b0, b_total_reg[HALF_W-1:0]};
        {carry_peak_next, sum_peak_next[HALF_W-1:0]} = {1'b0, a_peak_reg[HALF_W-1:0]} +
            {1'b0, b_peak_reg[HALF_W-1:0]};
        step_next = S_ACC_HIGH;
      end
      S_ACC_HIGH: begin
        sum_total_next[SUM_TOTAL_W-1:HALF_W] = a_total_reg[SUM_TOTAL_W-1:HALF_W] +
            b_total_reg[SUM_TOTAL_W-1:HALF_W] + {{(SUM_TOTAL_W - HALF_W - 1) {1'b0}},
            carry_total_reg};
        sum_peak_next[SUM_PEAK_W-1:HALF_W] = a_peak_reg[SUM_PEAK_W-1:HALF_W] +
            b_peak_reg[SUM_PEAK_W-1:HALF_W] + {{(SUM_PEAK_W - HALF_W - 1) {1'b0}},
            carry_peak_reg};
        done_next = 1'b1;
        step_next = S_IDLE;
      end

      // Noise power is the total less the peak, borrow carried from the low half
      S_NOISE_HIGH: begin
        {noise_negative_next, noise_next[SUM_TOTAL_W-1:HALF_W]} =
            {1'b0, a_total_reg[SUM_TOTAL_W-1:HALF_W]} -
            {{(SUM_TOTAL_W - SUM_PEAK_W + 1) {1'b0}}, a_peak_reg[SUM_PEAK_W-1:HALF_W]} -
            {{(SUM_TOTAL_W - HALF_W) {1'b0}}, carry_total_reg};
        op_next = OP_TOTAL;
        x_next = a_total_reg;
        step_next = S_LOD;
      end

      // log2 of the operand in Q.16
      S_LOD: begin
        lead_next = lead_one(x_reg);
        zero_next[op_reg] = ~|x_reg;
        step_next = S_NORM;
      end
      S_NORM: begin
        frac_next = normalized[SUM_TOTAL_W-2:SUM_TOTAL_W-17];
        step_next = S_LOG;
      end
      S_LOG: begin
        case (op_reg)
          OP_TOTAL: log_total_next = log_value;
          OP_PEAK:  log_peak_next = log_value;
          default:  log_noise_next = log_value;
        endcase
        if (op_reg == OP_NOISE) begin
          step_next = S_LEVEL;
        end else begin
          op_next = op_reg + 2'd1;
          x_next = (op_reg == OP_TOTAL) ? peak_wide : noise_reg;
          step_next = S_LOD;
        end
      end

      S_LEVEL: begin
        level_rssi_next = log_total_reg + {{(LOG_W - 23) {adjust_reg[6]}}, adjust_reg, 16'd0};
        level_snr_next = log_peak_reg - log_noise_reg;
        term_next = 3'd0;
        step_next = S_SCALE;
      end

      // Times 10 log10(2), one term per cycle
      S_SCALE: begin
        if (term_reg == 3'd0) begin
          scale_rssi_next = (scale_level_rssi <<< 1) + scale_term(level_rssi_reg, term_reg);
          scale_snr_next  = (scale_level_snr <<< 1) + scale_term(level_snr_reg, term_reg);
        end else begin
          scale_rssi_next = scale_rssi_reg + scale_term(level_rssi_reg, term_reg);
          scale_snr_next  = scale_snr_reg + scale_term(level_snr_reg, term_reg);
        end
        term_next = term_reg + 3'd1;
        if (term_reg == 3'd5) step_next = S_ROUND;
      end

      S_ROUND: begin
        rssi_next = zero_reg[OP_TOTAL] ? DB_MIN : round_db(scale_rssi_reg[SCALE_W-1:7]);
        if (noise_negative_reg || zero_reg[OP_NOISE]) snr_next = DB_MAX;
        else if (zero_reg[OP_PEAK]) snr_next = DB_MIN;
        else snr_next = round_db(scale_snr_reg[SCALE_W-1:7]);
        done_next = 1'b1;
        step_next = S_IDLE;
      end

      default: step_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= S_IDLE;
      done_reg <= 1'b0;
      a_total_reg <= {SUM_TOTAL_W{1'b0}};
      b_total_reg <= {SUM_TOTAL_W{1'b0}};
      a_peak_reg <= {SUM_PEAK_W{1'b0}};
      b_peak_reg <= {SUM_PEAK_W{1'b0}};
      shift_a_reg <= 4'd0;
      shift_b_reg <= 4'd0;
      exp_reg <= {`VRX_FFT_EXP_W{1'b0}};
      carry_total_reg <= 1'b0;
      carry_peak_reg <= 1'b0;
      sum_total_reg <= {SUM_TOTAL_W{1'b0}};
      sum_peak_reg <= {SUM_PEAK_W{1'b0}};
      adjust_reg <= 7'sd0;
      noise_reg <= {SUM_TOTAL_W{1'b0}};
      noise_negative_reg <= 1'b0;
      op_reg <= OP_TOTAL;
      x_reg <= {SUM_TOTAL_W{1'b0}};
      lead_reg <= {LOD_W{1'b0}};
      frac_reg <= 16'd0;
      zero_reg <= 3'd0;
      log_total_reg <= {LOG_W{1'b0}};
      log_peak_reg <= {LOG_W{1'b0}};
      log_noise_reg <= {LOG_W{1'b0}};
      level_rssi_reg <= {LOG_W{1'b0}};
      level_snr_reg <= {LOG_W{1'b0}};
      scale_rssi_reg <= {SCALE_W{1'b0}};
      scale_snr_reg <= {SCALE_W{1'b0}};
      term_reg <= 3'd0;
      rssi_reg <= 16'd0;
      snr_reg <= 16'd0;
    end else begin
      step_reg <= step_next;
      done_reg <= done_next;
      a_total_reg <= a_total_next;
      b_total_reg <= b_total_next;
      a_peak_reg <= a_peak_next;
      b_peak_reg <= b_peak_next;
      shift_a_reg <= shift_a_next;
      shift_b_reg <= shift_b_next;
      exp_reg <= exp_next;
      carry_total_reg <= carry_total_next;
      carry_peak_reg <= carry_peak_next;
      sum_total_reg <= sum_total_next;
      sum_peak_reg <= sum_peak_next;
      adjust_reg <= adjust_next;
      noise_reg <= noise_next;
      noise_negative_reg <= noise_negative_next;
      op_reg <= op_next;
      x_reg <= x_next;
      lead_reg <= lead_next;
      frac_reg <= frac_next;
      zero_reg <= zero_next;
      log_total_reg <= log_total_next;
      log_peak_reg <= log_peak_next;
      log_noise_reg <= log_noise_next;
      level_rssi_reg <= level_rssi_next;
      level_snr_reg <= level_snr_next;
      scale_rssi_reg <= scale_rssi_next;
      scale_snr_reg <= scale_snr_next;
      term_reg <= term_next;
      rssi_reg <= rssi_next;
      snr_reg <= snr_next;
    end
  end

  assign done = done_reg;
  assign sum_total_out = sum_total_reg;
  assign sum_peak_out = sum_peak_reg;
  assign sum_exp_out = exp_reg;
  assign rssi = rssi_reg;
  assign snr = snr_reg;

endmodule

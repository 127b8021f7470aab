// Down-chirp steps of the offset solution. E1 and D1 follow the sync word, and
// D1 with U' gives s and the coarse frequency f_c. Near the B/4 edges E2 is
// transformed and the stronger of E1 and E2 sets the sign of f_c, and
// otherwise DF starts on the second down-chirp. The chosen window's peak,
// taken nearest its expected value, is kept as F_D + g + c for the header
// step that ends the solution, with g = U' - T_c, which the header windows
// remove. The first header window is placed at A_{j+2} - T_c. The
// earliest-path map of the window that gives F_D is kept for the OFDM windows.
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_offset (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire [     `VRX_CTX_W-1:0] work_in,
    input  wire [    `VRX_FFT_AW-1:0] rec_bin,
    input  wire [ `VRX_PK_FRAC_W-1:0] rec_frac,
    input  wire [`VRX_PK_EARLY_W-1:0] rec_early,
    input  wire [ `VRX_FFT_EXP_W-1:0] rec_exp,
    input  wire [   `VRX_POWER_W-1:0] rec_peak,
    output wire                       work_write,
    output reg  [     `VRX_CTX_W-1:0] work_out,
    output wire                       done,
    output reg  [    `VRX_PLAN_W-1:0] plan_out
);

  localparam BIN_W = `VRX_FFT_AW;
  localparam EXP_W = `VRX_FFT_EXP_W;
  localparam POWER_W = `VRX_POWER_W;
  localparam FRAC_W = `VRX_PK_FRAC_W;
  localparam FRAC_BITS = `VRX_CTX_FRAC_BITS;
  localparam PEAK_W = `VRX_CTX_PEAK_W;
  localparam ROUND_W = `VRX_CTX_T_ROUND_W;
  localparam FC_W = `VRX_CTX_FC_W;
  localparam SUM_W = `VRX_CTX_DOWN_SUM_W;
  localparam DIST_W = 15;
  localparam VAL_W = 27;

  localparam [3:0] O_IDLE = 4'd0;
  localparam [3:0] O_STORE = 4'd1;
  localparam [3:0] O_COARSE = 4'd2;
  localparam [3:0] O_SIGN = 4'd3;
  localparam [3:0] O_TIME = 4'd4;
  localparam [3:0] O_FLOOR = 4'd5;
  localparam [3:0] O_TARGET = 4'd6;
  localparam [3:0] O_REDUCE = 4'd7;
  localparam [3:0] O_SUM = 4'd8;
  localparam [3:0] O_HEAD = 4'd9;

  reg [3:0] step_reg;
  reg [3:0] step_next;
  reg [POWER_W:0] cmp_a_reg;
  reg [POWER_W:0] cmp_a_next;
  reg [POWER_W:0] cmp_b_reg;
  reg [POWER_W:0] cmp_b_next;
  reg [PEAK_W-1:0] sum_reg;
  reg [PEAK_W-1:0] sum_next;
  reg positive_reg;
  reg positive_next;
  reg [VAL_W-1:0] coarse_reg;
  reg [VAL_W-1:0] coarse_next;
  reg [PEAK_W-1:0] peak_reg;
  reg [PEAK_W-1:0] peak_next;
  reg [VAL_W-1:0] time_reg;
  reg [VAL_W-1:0] time_next;
  reg [ROUND_W-1:0] tc_reg;
  reg [ROUND_W-1:0] tc_next;
  reg [VAL_W-1:0] offset_reg;
  reg [VAL_W-1:0] offset_next;
  reg [VAL_W-1:0] target_reg;
  reg [VAL_W-1:0] target_next;
  reg [VAL_W-1:0] nearest_reg;
  reg [VAL_W-1:0] nearest_next;
  reg [VAL_W-1:0] base_reg;
  reg [VAL_W-1:0] base_next;
  reg [VAL_W-1:0] shift_reg;
  reg [VAL_W-1:0] shift_next;
  reg [VAL_W-1:0] g_reg;
  reg [VAL_W-1:0] g_next;
  reg done_flag;

  // Context fields
  wire [3:0] sf = work_in[`VRX_CTX_SF];
  wire [3:0] count = work_in[`VRX_CTX_COUNT];
  wire [PEAK_W-1:0] up_prime = work_in[`VRX_CTX_UPRIME];
  wire [EXP_W-1:0] e1_exp = work_in[`VRX_CTX_E1_EXP];
  wire [POWER_W-1:0] e1_power = work_in[`VRX_CTX_E1_POWER];
  wire [PEAK_W-1:0] e1_peak = work_in[`VRX_CTX_E1_PEAK];
  wire [FC_W-1:0] fc_saved = work_in[`VRX_CTX_FC];
  wire edge_saved = work_in[`VRX_CTX_EDGE];

  wire [12:0] n_value = 13'd1 << sf;
  wire [BIN_W-1:0] n_mask = n_value[BIN_W-1:0] - 12'd1;
  wire [PEAK_W-1:0] peak_mask = {n_mask, {FRAC_BITS{1'b1}}};
  wire [DIST_W-1:0] n_dist = {{(DIST_W - 13) {1'b0}}, n_value};
  wire [DIST_W-1:0] quarter_dist = {2'b00, n_dist[DIST_W-1:2]};
  wire [DIST_W-1:0] three_quarter_dist = {1'b0, n_dist[DIST_W-1:1]} + quarter_dist;

  // N/2 and one bin in 2^-10, N/4, N/2 and the mask of N in 2^-11
  wire [VAL_W-1:0] half_fine = {
    {(VAL_W - FRAC_BITS - 12) {1'b0}}, n_value[12:1], {FRAC_BITS{1'b0}}
  };
  wire [VAL_W-1:0] one_bin = {{(VAL_W - FRAC_BITS - 1) {1'b0}}, 1'b1, {FRAC_BITS{1'b0}}};
  wire [VAL_W-1:0] quarter_n = half_fine;
  wire [VAL_W-1:0] half_n = {half_fine[VAL_W-2:0], 1'b0};
  wire [VAL_W-1:0] full_mask = {half_n[VAL_W-2:0], 1'b0} - {{(VAL_W - 1) {1'b0}}, 1'b1};

  // The record's fractional peak in 2^-10 bin, modulo N
  wire [BIN_W-1:0] bin_masked = rec_bin & n_mask;
  wire [PEAK_W-1:0] rec_fine = ({bin_masked, {FRAC_BITS{1'b0}}} +
                                {{(PEAK_W - FRAC_W) {rec_frac[FRAC_W-1]}}, rec_frac}) & peak_mask;

  // Values in 2^-11
  wire [VAL_W-1:0] up_double = {{(VAL_W - PEAK_W - 1) {up_prime[PEAK_W-1]}}, up_prime, 1'b0};
  wire [VAL_W-1:0] peak_double = {{(VAL_W - PEAK_W - 1) {1'b0}}, peak_reg, 1'b0};
  wire [VAL_W-1:0] sum_wide = {{(VAL_W - PEAK_W) {1'b0}}, sum_reg};
  wire [VAL_W-1:0] fc_wide = {{(VAL_W - FC_W) {fc_saved[FC_W-1]}}, fc_saved};
  wire [VAL_W-1:0] tc_wide = {{(VAL_W - ROUND_W - 11) {tc_reg[ROUND_W-1]}}, tc_reg, 11'd0};

  // E2 against E1, mantissa and exponent together. The power of the larger
  // exponent is shifted up, and anything past 32 bits collapses into one bit
  // that still orders correctly.
  wire rec_larger_exp = (rec_exp >= e1_exp);
  wire [EXP_W-1:0] exp_gap = rec_larger_exp ? rec_exp - e1_exp : e1_exp - rec_exp;
  wire [POWER_W-1:0] power_larger = rec_larger_exp ? rec_peak : e1_power;
  wire [POWER_W+29:0] power_shifted = {30'd0, power_larger} << {exp_gap, 1'b0};
  wire [POWER_W:0] power_scaled = {|power_shifted[POWER_W+29:POWER_W], power_shifted[POWER_W-1:0]};
  wire e2_stronger = (cmp_a_reg > cmp_b_reg);

  // s within one bin of N/2 leaves the sign to E1 and E2
  wire sum_edge = (sum_wide >= half_fine - one_bin) & (sum_wide <= half_fine + one_bin);
  wire sum_low = (sum_wide <= half_fine);

  // t_c = U' - f_c. T_c = floor(t_c) drops its fraction bits, but at SF 11 and 12
  // it is floor(t_c + 1/2), which keeps the header windows within about a sample
  // of the symbol boundaries while the sample clock drifts over the header.
  wire [VAL_W-1:0] time_coarse = up_double - coarse_reg;
  wire time_centred = (sf > 4'd10);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VAL_W-1:0] time_biased = time_reg + {{(VAL_W - 11) {1'b0}}, time_centred, 10'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  // F_D is the peak taken nearest f_c - (t_c - T_c) - c, modulo N
  wire [VAL_W-1:0] nearest_raw = (peak_double - target_reg) & full_mask;
  wire nearest_negative = |(nearest_raw & ~{1'b0, full_mask[VAL_W-1:1]});
  wire [SUM_W-1:0] down_sum = base_reg[SUM_W-1:0] + shift_reg[SUM_W-1:0];

  // g = U' - T_c rounded half up from 2^-11 to 2^-8 bin
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VAL_W-1:0] g_biased = g_reg + {{(VAL_W - 3) {1'b0}}, 3'd4};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [VAL_W-1:0] g_rounded = {g_biased[VAL_W-1:3], 3'd0};

  // The first header window starts at A_{j+2} - T_c, 3N/4 - T_c after E2 or N after DF
  wire [DIST_W-1:0] tc_dist = {{(DIST_W - ROUND_W) {tc_reg[ROUND_W-1]}}, tc_reg};

  always @(*) begin
    step_next = step_reg;
    cmp_a_next = cmp_a_reg;
    cmp_b_next = cmp_b_reg;
    sum_next = sum_reg;
    positive_next = positive_reg;
    coarse_next = coarse_reg;
    peak_next = peak_reg;
    time_next = time_reg;
    tc_next = tc_reg;
    offset_next = offset_reg;
    target_next = target_reg;
    nearest_next = nearest_reg;
    base_next = base_reg;
    shift_next = shift_reg;
    g_next = g_reg;
    work_out = work_in;
    plan_out = {`VRX_PLAN_W{1'b0}};
    plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_SYNC;
    plan_out[`VRX_PLAN_MODE] = `VRX_MODE_DOWN;
    plan_out[`VRX_PLAN_DIST] = quarter_dist;
    done_flag = 1'b0;

    case (step_reg)
      O_IDLE: begin
        if (start) step_next = O_STORE;
      end

      // E1 is kept for the sign and F_D, D1 gives s = (U' + D1) mod N
      O_STORE: begin
        peak_next = rec_fine;
        if (rec_larger_exp) begin
          cmp_a_next = power_scaled;
          cmp_b_next = {1'b0, e1_power};
        end else begin
          cmp_a_next = {1'b0, rec_peak};
          cmp_b_next = power_scaled;
        end
        sum_next = (up_prime + rec_fine) & peak_mask;
        if (count == 4'd0) begin
          work_out[`VRX_CTX_E1_PEAK] = rec_fine;
          work_out[`VRX_CTX_E1_POWER] = rec_peak;
          work_out[`VRX_CTX_E1_EXP] = rec_exp;
          work_out[`VRX_CTX_EARLY] = rec_early;
          work_out[`VRX_CTX_COUNT] = 4'd1;
          done_flag = 1'b1;
          step_next = O_IDLE;
        end else if (count == 4'd1) begin
          step_next = O_COARSE;
        end else begin
          step_next = O_SIGN;
        end
      end

      // f_c = s/2 or s/2 - N/2 in 2^-11, which is s or s - N in 2^-10. Near
      // the edges the positive form waits for E2.
      O_COARSE: begin
        positive_next = sum_edge | sum_low;
        coarse_next = (sum_edge | sum_low) ? sum_wide : sum_wide - half_n;
        work_out[`VRX_CTX_EDGE] = sum_edge;
        work_out[`VRX_CTX_FC] = {{(FC_W - PEAK_W) {1'b0}}, sum_reg};
        if (sum_edge) begin
          work_out[`VRX_CTX_COUNT] = 4'd2;
          plan_out[`VRX_PLAN_DIST] = n_dist + quarter_dist;
          done_flag = 1'b1;
          step_next = O_IDLE;
        end else begin
          step_next = O_TIME;
        end
      end

      // A tie counts as E1, and the stronger E window gives F_D and the map
      O_SIGN: begin
        positive_next = ~edge_saved | e2_stronger;
        coarse_next   = (~edge_saved | e2_stronger) ? fc_wide : fc_wide - half_n;
        if (edge_saved && !e2_stronger) peak_next = e1_peak;
        else work_out[`VRX_CTX_EARLY] = rec_early;
        step_next = O_TIME;
      end

      O_TIME: begin
        time_next = time_coarse;
        step_next = O_FLOOR;
      end

      O_FLOOR: begin
        tc_next   = time_biased[ROUND_W+10:11];
        base_next = coarse_reg - time_reg;
        step_next = O_TARGET;
      end

      // After D1 off the edges, DF starts at A_j - T_c + N. Otherwise the
      // target of F_D is f_c - (t_c - T_c) - c, with c 0 for DF, T_c - N/4 for
      // E1 and T_c + N/4 for E2.
      O_TARGET: begin
        g_next = up_double - tc_wide;
        if (!edge_saved) begin
          offset_next = {VAL_W{1'b0}};
          target_next = base_reg + tc_wide;
        end else if (positive_reg) begin
          offset_next = tc_wide + quarter_n;
          target_next = base_reg - quarter_n;
        end else begin
          offset_next = tc_wide - quarter_n;
          target_next = base_reg + quarter_n;
        end
        if (count == 4'd1) begin
          work_out[`VRX_CTX_FC] = coarse_reg[FC_W-1:0];
          work_out[`VRX_CTX_T_C] = tc_reg;
          work_out[`VRX_CTX_COUNT] = 4'd2;
          plan_out[`VRX_PLAN_DIST] = n_dist - tc_dist;
          done_flag = 1'b1;
          step_next = O_IDLE;
        end else begin
          step_next = O_REDUCE;
        end
      end

      O_REDUCE: begin
        nearest_next = nearest_negative ? (nearest_raw | ~full_mask) : nearest_raw;
        g_next = g_rounded;
        step_next = O_SUM;
      end

      // F_D and g + c, then F_D + g + c for the header step
      O_SUM: begin
        base_next  = target_reg + nearest_reg;
        shift_next = g_reg + offset_reg;
        step_next  = O_HEAD;
      end

      // The header step ends the solution with F_U from symbol h_p. FC holds g
      // from here on, for the header windows, the solution and a capture.
      O_HEAD: begin
        work_out[`VRX_CTX_FC] = g_reg[FC_W-1:0];
        work_out[`VRX_CTX_T_C] = tc_reg;
        work_out[`VRX_CTX_DOWN_SUM] = down_sum;
        work_out[`VRX_CTX_STATE] = `VRX_STATE_HEADER;
        work_out[`VRX_CTX_COUNT] = 4'd0;
        work_out[`VRX_CTX_HDR] = 26'd0;
        work_out[`VRX_CTX_PAD] = 1'b0;
        work_out[`VRX_CTX_POS] = 7'd0;
        work_out[`VRX_CTX_RESERVED] = 1'b0;
        work_out[`VRX_CTX_CAP_RUN] = 3'd0;
        plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_HEADER;
        plan_out[`VRX_PLAN_MODE] = `VRX_MODE_UP;
        plan_out[`VRX_PLAN_DIST] = edge_saved ? three_quarter_dist - tc_dist : n_dist;
        plan_out[`VRX_PLAN_RESERVE] = `VRX_PACKET_RESERVE;
        done_flag = 1'b1;
        step_next = O_IDLE;
      end

      default: step_next = O_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= O_IDLE;
      cmp_a_reg <= {(POWER_W + 1) {1'b0}};
      cmp_b_reg <= {(POWER_W + 1) {1'b0}};
      sum_reg <= {PEAK_W{1'b0}};
      positive_reg <= 1'b0;
      coarse_reg <= {VAL_W{1'b0}};
      peak_reg <= {PEAK_W{1'b0}};
      time_reg <= {VAL_W{1'b0}};
      tc_reg <= {ROUND_W{1'b0}};
      offset_reg <= {VAL_W{1'b0}};
      target_reg <= {VAL_W{1'b0}};
      nearest_reg <= {VAL_W{1'b0}};
      base_reg <= {VAL_W{1'b0}};
      shift_reg <= {VAL_W{1'b0}};
      g_reg <= {VAL_W{1'b0}};
    end else begin
      step_reg <= step_next;
      cmp_a_reg <= cmp_a_next;
      cmp_b_reg <= cmp_b_next;
      sum_reg <= sum_next;
      positive_reg <= positive_next;
      coarse_reg <= coarse_next;
      peak_reg <= peak_next;
      time_reg <= time_next;
      tc_reg <= tc_next;
      offset_reg <= offset_next;
      target_reg <= target_next;
      nearest_reg <= nearest_next;
      base_reg <= base_next;
      shift_reg <= shift_next;
      g_reg <= g_next;
    end
  end

  assign work_write = (step_reg != O_IDLE);
  assign done = done_flag;

endmodule

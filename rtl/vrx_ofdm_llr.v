// Output back end of a payload symbol: max-log LLRs, or equalized symbols in capture mode.
// We never divide: g m(z/a) is a linear form in rho = Y conj(H) and g = |H|^2 for every
// metric, so we scale rho by 1/a with shifts and adds, line g up with it and pick the metric
// with one compare. In capture mode each rho component instead goes through a 16-bit window
// times the stored reciprocal on the shared multiplier. Both streams are packed into
// eight-byte beats and a small output FIFO.
`include "vrx_defs.vh"

module vrx_ofdm_llr (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        job_start,
    input  wire [ 1:0] job_mod,
    input  wire [ 4:0] job_llr_shift,
    input  wire [ 2:0] job_exp,
    input  wire [ 2:0] job_train_exp,
    input  wire        reserve,
    output wire        room,
    input  wire        in_valid,
    input  wire [31:0] in_rho_re,
    input  wire [31:0] in_rho_im,
    input  wire [30:0] in_power,
    input  wire        in_last,
    input  wire        job_capture,
    input  wire        eq_valid,
    input  wire        eq_imag,
    input  wire        eq_last,
    input  wire [31:0] eq_rho,
    input  wire [ 5:0] eq_shift,
    input  wire [10:0] eq_frac,
    input  wire        eq_zero,
    output wire        eq_mult_valid,
    output wire [15:0] eq_mult_a,
    output wire [15:0] eq_mult_b,
    input  wire [28:0] eq_mult_p,
    output wire        m_llr_valid,
    input  wire        m_llr_ready,
    output wire [63:0] m_llr_data,
    output wire [ 7:0] m_llr_keep,
    output wire        m_llr_last,
    output wire        burst_done,
    output wire [ 7:0] burst_beats
);

  // rho carries FRAC_BITS fraction bits after the 1/a scaling
  localparam [5:0] FRAC_BITS = 6'd8;
  localparam RHO_W = 32;
  localparam POWER_W = 31;
  localparam TERM_W = 44;
  localparam ALIGNED_W = 48;
  localparam METRIC_W = 50;
  localparam FIFO_DEPTH = 4;
  localparam FIFO_AW = 2;
  localparam CREDIT_W = 6;
  localparam [CREDIT_W-1:0] CREDIT_MAX = 8 * FIFO_DEPTH;

  // Equalized symbols: rho with one window fraction bit and room for a left shift of 19
  localparam EQ_FRAC_W = 11;
  localparam EQ_WIDE_W = RHO_W + 20;
  localparam EQ_VALUE_W = EQ_WIDE_W - 1;
  localparam EQ_PRODUCT_W = 29;
  localparam EQ_QUOTIENT_W = EQ_PRODUCT_W - EQ_FRAC_W;
  localparam EQ_STAGES = 6;
  localparam [15:0] EQ_LIMIT = 16'd32767;

  localparam [1:0] KIND_LINEAR = 2'd0;
  localparam [1:0] KIND_OUTER = 2'd1;
  localparam [1:0] KIND_INNER = 2'd2;

  // Job settings
  reg  [              1:0] mod_reg;
  reg  [              2:0] bytes_reg;
  reg  [              4:0] align_shift_reg;
  reg  [              5:0] round_shift_reg;
  reg  [     METRIC_W-1:0] half_reg;
  reg  [     METRIC_W-1:0] half_less_reg;
  reg  [              7:0] beats_reg;

  // Input and 1/a scaling
  reg  [              6:1] group_reg;
  reg  [        RHO_W-1:0] rho_re_reg;
  reg  [        RHO_W-1:0] rho_im_reg;
  reg  [      POWER_W-1:0] power_reg;
  reg                      last_reg;
  reg  [    ALIGNED_W-1:0] aligned_reg;
  reg  [       TERM_W-1:0] level1_reg        [           0:4];
  reg  [       TERM_W-1:0] level2_reg        [           0:2];
  reg  [       TERM_W-1:0] level3_reg        [           0:1];
  reg  [       TERM_W-1:0] scaled_reg;
  reg  [       TERM_W-1:0] scaled_re_reg;

  // Metric stream
  reg  [       TERM_W-1:0] axis_re_reg;
  reg  [       TERM_W-1:0] axis_im_reg;
  reg  [    ALIGNED_W-1:0] axis_power_reg;
  reg                      axis_last_reg;
  reg  [              2:0] pending_reg;
  reg  [              1:0] index_reg;
  reg                      axis_imag_reg;
  reg                      metric_valid_reg;
  reg  [              1:0] metric_kind_reg;
  reg                      metric_last_reg;
  reg  [     METRIC_W-1:0] metric_x_reg;
  reg  [     METRIC_W-1:0] power_minus_reg;
  reg  [     METRIC_W-1:0] power_plus_reg;
  reg  [     METRIC_W-1:0] double_minus_reg;
  reg  [     METRIC_W-1:0] double_plus_reg;
  reg                      lambda_valid_reg;
  reg                      lambda_last_reg;
  reg  [     METRIC_W-1:0] lambda_reg;
  reg                      biased_valid_reg;
  reg                      biased_last_reg;
  reg  [     METRIC_W-1:0] biased_reg;
  reg                      byte_valid_reg;
  reg                      byte_last_reg;
  reg  [              7:0] byte_reg;

  // Equalized-symbol stages
  reg  [      EQ_STAGES:1] eq_valid_reg;
  reg  [      EQ_STAGES:1] eq_imag_reg;
  reg  [      EQ_STAGES:1] eq_last_reg;
  reg  [      EQ_STAGES:1] eq_zero_reg;
  reg  [    EQ_STAGES-1:2] eq_over_reg;
  reg  [    EQ_STAGES-1:2] eq_negative_reg;
  reg  [    EQ_FRAC_W-1:0] eq_frac_1_reg;
  reg  [    EQ_FRAC_W-1:0] eq_frac_2_reg;
  reg  [    EQ_WIDE_W-1:0] eq_window_reg;
  reg                      eq_sticky_reg;
  reg  [             15:0] eq_operand_reg;
  reg  [EQ_QUOTIENT_W-1:0] eq_quotient_reg;
  reg  [             15:0] eq_component_reg;
  reg  [             15:0] eq_real_reg;

  // Beat packing and output FIFO
  reg  [             63:0] beat_reg;
  reg  [              2:0] fill_reg;
  reg  [             63:0] fifo_data_reg     [0:FIFO_DEPTH-1];
  reg  [              3:0] fifo_count_reg    [0:FIFO_DEPTH-1];
  reg  [   FIFO_DEPTH-1:0] fifo_last_reg;
  reg  [      FIFO_AW-1:0] write_ptr_reg;
  reg  [      FIFO_AW-1:0] read_ptr_reg;
  reg  [        FIFO_AW:0] level_reg;
  reg  [     CREDIT_W-1:0] outstanding_reg;

  reg  [              2:0] bytes_for_mod;
  reg  [              1:0] mod_next;
  reg  [              1:0] index_next;
  reg  [       TERM_W-1:0] term_pos          [           0:5];
  reg  [       TERM_W-1:0] term_neg          [           0:3];
  reg  [       TERM_W-1:0] axis_select;
  reg  [              1:0] kind_select;
  reg  [              7:0] byte_next;
  wire [        RHO_W-1:0] scale_in;
  wire [       TERM_W-1:0] rho_wide;
  wire [     METRIC_W-1:0] x_wide;
  wire [     METRIC_W-1:0] power_wide;
  wire [     METRIC_W-1:0] inner;
  wire [     METRIC_W-1:0] outer;
  wire                     x_negative;
  wire [     METRIC_W-1:0] half;
  wire [     METRIC_W-1:0] rounding;
  wire [     METRIC_W-1:0] shifted;
  wire                     fits_positive;
  wire                     fits_negative;
  reg  [             15:0] eq_component_next;
  wire [    EQ_WIDE_W-1:0] eq_wide;
  wire [    EQ_WIDE_W-1:0] eq_below_mask;
  wire [   EQ_VALUE_W-1:0] eq_value;
  wire                     eq_round_up;
  wire                     eq_fits;
  wire [             16:0] eq_rounded;
  // The fraction bits of the rounded product are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ EQ_PRODUCT_W-1:0] eq_biased;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     eq_out_valid;
  wire                     piece_valid;
  wire                     piece_last;
  wire [             31:0] piece_data;
  wire [              3:0] piece_bytes;
  wire [              3:0] fill_sum;
  wire [             63:0] beat_merged;
  wire                     push;
  wire                     pop;
  wire                     axis_load;
  wire                     entry_valid;
  wire                     entry_last;
  wire [              4:0] align_sum;
  wire [              5:0] round_sum;

  assign room = ({1'b0, outstanding_reg} + {4'd0, bytes_reg}) <= {1'b0, CREDIT_MAX};
  assign m_llr_valid = (level_reg != {(FIFO_AW + 1) {1'b0}});
  assign m_llr_data = fifo_data_reg[read_ptr_reg];
  assign m_llr_keep = 8'hFF >> (4'd8 - fifo_count_reg[read_ptr_reg]);
  assign m_llr_last = fifo_last_reg[read_ptr_reg];
  assign pop = m_llr_valid & m_llr_ready;
  assign burst_done = pop & m_llr_last;
  assign burst_beats = beats_reg;

  // Bytes per subcarrier
  always @* begin
    case (job_mod)
      `VRX_MOD_QPSK:  bytes_for_mod = 3'd2;
      `VRX_MOD_QAM16: bytes_for_mod = 3'd4;
      default:        bytes_for_mod = 3'd1;
    endcase
  end

  // Shifts that line g up with rho and bring the result to 2^LLR_SHIFT. Both exponents
  // are below 8, so the first stays in 2..16 and the second in 2..47.
  assign align_sum = {2'd0, job_train_exp} - {2'd0, job_exp} + 5'd1 + FRAC_BITS[4:0];
  assign round_sum = {1'b0, job_llr_shift} + 6'd8 + FRAC_BITS[5:0] - {3'd0, job_exp} - {3'd0, job_train_exp};

  always @(posedge clk) begin
    if (!rst_n) begin
      mod_reg         <= `VRX_MOD_BPSK;
      bytes_reg       <= 3'd1;
      align_shift_reg <= 5'd0;
      round_shift_reg <= 6'd0;
      half_reg        <= {METRIC_W{1'b0}};
      half_less_reg   <= {METRIC_W{1'b0}};
    end else if (job_start) begin
      mod_reg         <= job_mod;
      bytes_reg       <= job_capture ? 3'd4 : bytes_for_mod;
      align_shift_reg <= align_sum;
      round_shift_reg <= round_sum;
      half_reg        <= half;
      half_less_reg   <= half - 1'b1;
    end
  end

  // Input group
  always @(posedge clk) begin
    if (!rst_n) group_reg <= 6'd0;
    else group_reg <= {group_reg[5:1], in_valid};
  end

  always @(posedge clk) begin
    if (in_valid) begin
      rho_re_reg <= in_rho_re;
      rho_im_reg <= in_rho_im;
      power_reg  <= in_power;
      last_reg   <= in_last;
    end
    if (group_reg[1]) aligned_reg <= {{(ALIGNED_W - POWER_W) {1'b0}}, power_reg} << align_shift_reg;
  end

  // Scaling by 1/a: rho_re enters in the first cycle after the input, rho_im in the second
  assign scale_in = group_reg[1] ? rho_re_reg : rho_im_reg;
  assign rho_wide = {{(TERM_W - RHO_W) {scale_in[RHO_W-1]}}, scale_in};

  always @* begin
    term_pos[0] = {TERM_W{1'b0}};
    term_pos[1] = {TERM_W{1'b0}};
    term_pos[2] = {TERM_W{1'b0}};
    term_pos[3] = {TERM_W{1'b0}};
    term_pos[4] = {TERM_W{1'b0}};
    term_pos[5] = {TERM_W{1'b0}};
    term_neg[0] = {TERM_W{1'b0}};
    term_neg[1] = {TERM_W{1'b0}};
    term_neg[2] = {TERM_W{1'b0}};
    term_neg[3] = {TERM_W{1'b0}};
    case (mod_reg)
      // sqrt(2) = 2 + 2^-5 + 2^-7 + 2^-13 + 2^-15 + 2^-21 - 2^-1 - 2^-3 - 2^-19 - 2^-23
      `VRX_MOD_QPSK: begin
        term_pos[0] = rho_wide <<< 9;
        term_pos[1] = rho_wide <<< 3;
        term_pos[2] = rho_wide <<< 1;
        term_pos[3] = $signed(rho_wide) >>> 5;
        term_pos[4] = $signed(rho_wide) >>> 7;
        term_pos[5] = $signed(rho_wide) >>> 13;
        term_neg[0] = rho_wide <<< 7;
        term_neg[1] = rho_wide <<< 5;
        term_neg[2] = $signed(rho_wide) >>> 11;
        term_neg[3] = $signed(rho_wide) >>> 15;
      end
      // sqrt(10) = 4 + 2^-3 + 2^-5 + 2^-7 + 2^-12 + 2^-21 - 1 - 2^-9 - 2^-14 - 2^-16
      `VRX_MOD_QAM16: begin
        term_pos[0] = rho_wide <<< 10;
        term_pos[1] = rho_wide <<< 5;
        term_pos[2] = rho_wide <<< 3;
        term_pos[3] = rho_wide <<< 1;
        term_pos[4] = $signed(rho_wide) >>> 4;
        term_pos[5] = $signed(rho_wide) >>> 13;
        term_neg[0] = rho_wide <<< 8;
        term_neg[1] = $signed(rho_wide) >>> 1;
        term_neg[2] = $signed(rho_wide) >>> 6;
        term_neg[3] = $signed(rho_wide) >>> 8;
      end
      default: begin
        term_pos[0] = rho_wide <<< 8;
      end
    endcase
  end

  always @(posedge clk) begin
    level1_reg[0] <= term_pos[0] + term_pos[1];
    level1_reg[1] <= term_pos[2] + term_pos[3];
    level1_reg[2] <= term_pos[4] - term_neg[0];
    level1_reg[3] <= term_pos[5] - term_neg[1];
    level1_reg[4] <= term_neg[2] + term_neg[3];
    level2_reg[0] <= level1_reg[0] + level1_reg[1];
    level2_reg[1] <= level1_reg[2] + level1_reg[3];
    level2_reg[2] <= level1_reg[4];
    level3_reg[0] <= level2_reg[0] + level2_reg[1];
    level3_reg[1] <= level2_reg[2];
    scaled_reg    <= level3_reg[0] - level3_reg[1];
    if (group_reg[5]) scaled_re_reg <= scaled_reg;
  end

  // Axis values of one subcarrier, handed to the metric stream after the scaling
  assign axis_load = group_reg[6];

  always @(posedge clk) begin
    if (axis_load) begin
      axis_re_reg    <= scaled_re_reg;
      axis_im_reg    <= scaled_reg;
      axis_power_reg <= aligned_reg;
      axis_last_reg  <= last_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 3'd0;
      index_reg   <= 2'd0;
    end else if (axis_load) begin
      pending_reg <= bytes_reg;
      index_reg   <= 2'd0;
    end else if (entry_valid) begin
      pending_reg <= pending_reg - 1'b1;
      index_reg   <= index_reg + 1'b1;
    end
  end

  // Entry order: BPSK Re; QPSK Re, Im; 16-QAM Re outer, Re inner, Im outer, Im inner
  assign entry_valid = (pending_reg != 3'd0);
  assign entry_last  = axis_last_reg & (pending_reg == 3'd1);

  // The Im choice is registered from the next mode and index. Decoding it from mod_reg in front
  // of the 50-bit metric adds missed setup.
  always @* begin
    mod_next = job_start ? job_mod : mod_reg;
    if (axis_load) index_next = 2'd0;
    else if (entry_valid) index_next = index_reg + 1'b1;
    else index_next = index_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) axis_imag_reg <= 1'b0;
    else if (mod_next == `VRX_MOD_QAM16) axis_imag_reg <= index_next[1];
    else axis_imag_reg <= index_next[0];
  end

  always @* begin
    axis_select = axis_imag_reg ? axis_im_reg : axis_re_reg;
    if (mod_reg == `VRX_MOD_QAM16) kind_select = index_reg[0] ? KIND_INNER : KIND_OUTER;
    else kind_select = KIND_LINEAR;
  end

  // Metric candidates, with x the scaled axis value and G = 2g on its scale
  assign x_wide = {{(METRIC_W - TERM_W) {axis_select[TERM_W-1]}}, axis_select};
  assign power_wide = {{(METRIC_W - ALIGNED_W) {1'b0}}, axis_power_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      metric_valid_reg <= 1'b0;
      metric_last_reg  <= 1'b0;
    end else begin
      metric_valid_reg <= entry_valid;
      metric_last_reg  <= entry_valid & entry_last;
    end
  end

  always @(posedge clk) begin
    metric_kind_reg  <= kind_select;
    metric_x_reg     <= x_wide;
    power_minus_reg  <= power_wide - x_wide;
    power_plus_reg   <= power_wide + x_wide;
    double_minus_reg <= (x_wide <<< 1) - power_wide;
    double_plus_reg  <= (x_wide <<< 1) + power_wide;
  end

  // Inner is G - |x|; a negative inner means |x| > G and the outer metric takes the steep branch
  assign x_negative = metric_x_reg[METRIC_W-1];
  assign inner = x_negative ? power_plus_reg : power_minus_reg;
  assign outer = inner[METRIC_W-1] ? (x_negative ? double_plus_reg : double_minus_reg) : metric_x_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lambda_valid_reg <= 1'b0;
      lambda_last_reg  <= 1'b0;
    end else begin
      lambda_valid_reg <= metric_valid_reg;
      lambda_last_reg  <= metric_last_reg;
    end
  end

  always @(posedge clk) begin
    case (metric_kind_reg)
      KIND_OUTER: lambda_reg <= outer;
      KIND_INNER: lambda_reg <= inner;
      default:    lambda_reg <= metric_x_reg;
    endcase
  end

  // Round half away from zero: add half, less one for a negative value, then shift
  assign half = {{(METRIC_W - 1) {1'b0}}, 1'b1} << (round_sum - 1'b1);
  assign rounding = lambda_reg[METRIC_W-1] ? half_less_reg : half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      biased_valid_reg <= 1'b0;
      biased_last_reg  <= 1'b0;
    end else begin
      biased_valid_reg <= lambda_valid_reg;
      biased_last_reg  <= lambda_last_reg;
    end
  end

  always @(posedge clk) begin
    biased_reg <= lambda_reg + rounding;
  end

  // Saturate to [-127, 127]
  assign shifted = $signed(biased_reg) >>> round_shift_reg;
  assign fits_positive = ~|shifted[METRIC_W-1:7];
  assign fits_negative = (&shifted[METRIC_W-1:7]) & (shifted[6:0] != 7'd0);

  always @* begin
    if (fits_positive || fits_negative) byte_next = shifted[7:0];
    else if (shifted[METRIC_W-1]) byte_next = 8'h81;
    else byte_next = 8'h7F;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      byte_valid_reg <= 1'b0;
      byte_last_reg  <= 1'b0;
    end else begin
      byte_valid_reg <= biased_valid_reg;
      byte_last_reg  <= biased_last_reg;
    end
  end

  always @(posedge clk) begin
    byte_reg <= byte_next;
  end

  // Equalized symbols, one rho component per input. The window is rho 2^(19 - shift) with one
  // more fraction bit, and a sticky bit keeps the rounding half away from zero for negative rho.
  assign eq_wide = {eq_rho, 20'd0};
  assign eq_below_mask = ~({EQ_WIDE_W{1'b1}} << eq_shift);

  always @(posedge clk) begin
    eq_window_reg <= $signed(eq_wide) >>> eq_shift;
    eq_sticky_reg <= |(eq_wide & eq_below_mask);
    eq_frac_1_reg <= eq_frac;
  end

  // A window that does not fit 16 bits means a clamped result, because 1 + frac is at least one
  assign eq_value = eq_window_reg[EQ_WIDE_W-1:1];
  assign eq_round_up = eq_window_reg[0] & (~eq_value[EQ_VALUE_W-1] | eq_sticky_reg);
  assign eq_fits = (&eq_value[EQ_VALUE_W-1:15]) | ~(|eq_value[EQ_VALUE_W-1:15]);
  assign eq_rounded = {eq_value[15], eq_value[15:0]} + {16'd0, eq_round_up};

  always @(posedge clk) begin
    eq_operand_reg <= eq_rounded[15:0];
    eq_over_reg <= {eq_over_reg[EQ_STAGES-2:2], ~eq_fits | (eq_rounded[16] ^ eq_rounded[15])};
    eq_negative_reg <= {eq_negative_reg[EQ_STAGES-2:2], eq_value[EQ_VALUE_W-1]};
    eq_frac_2_reg <= eq_frac_1_reg;
  end

  // Window times 1 + frac 2^-11 on the shared multiplier
  assign eq_mult_valid = eq_valid_reg[2];
  assign eq_mult_a = eq_operand_reg;
  assign eq_mult_b = {4'd0, 1'b1, eq_frac_2_reg};

  // The product stays below 2^27 in magnitude, so 29 bits hold it with the rounding bias
  assign eq_biased = eq_mult_p + (eq_mult_p[EQ_PRODUCT_W-1] ? 29'd1023 : 29'd1024);

  always @(posedge clk) begin
    eq_quotient_reg <= eq_biased[EQ_PRODUCT_W-1:EQ_FRAC_W];
  end

  // Clamp to +-32767, and zero where H = 0
  always @* begin
    if (eq_zero_reg[EQ_STAGES-1]) eq_component_next = 16'd0;
    else if (eq_over_reg[EQ_STAGES-1])
      eq_component_next = eq_negative_reg[EQ_STAGES-1] ? 16'd0 - EQ_LIMIT : EQ_LIMIT;
    else if (eq_quotient_reg != {{(EQ_QUOTIENT_W - 16) {eq_quotient_reg[15]}}, eq_quotient_reg[15:0]})
      eq_component_next = eq_quotient_reg[EQ_QUOTIENT_W-1] ? 16'd0 - EQ_LIMIT : EQ_LIMIT;
    else if (eq_quotient_reg[15:0] == 16'h8000) eq_component_next = 16'd0 - EQ_LIMIT;
    else eq_component_next = eq_quotient_reg[15:0];
  end

  always @(posedge clk) begin
    eq_component_reg <= eq_component_next;
    if (eq_valid_reg[EQ_STAGES] & ~eq_imag_reg[EQ_STAGES]) eq_real_reg <= eq_component_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) eq_valid_reg <= {EQ_STAGES{1'b0}};
    else eq_valid_reg <= {eq_valid_reg[EQ_STAGES-1:1], eq_valid};
    eq_imag_reg <= {eq_imag_reg[EQ_STAGES-1:1], eq_imag};
    eq_last_reg <= {eq_last_reg[EQ_STAGES-1:1], eq_last};
    eq_zero_reg <= {eq_zero_reg[EQ_STAGES-1:1], eq_zero};
  end

  assign eq_out_valid = eq_valid_reg[EQ_STAGES] & eq_imag_reg[EQ_STAGES];

  // Beat packing: byte j of a beat is LLR 8i + j, or four bytes {Im z, Re z} per subcarrier
  assign piece_valid = byte_valid_reg | eq_out_valid;
  assign piece_last = eq_out_valid ? eq_last_reg[EQ_STAGES] : byte_last_reg;
  assign piece_data = eq_out_valid ? {eq_component_reg, eq_real_reg} : {24'd0, byte_reg};
  assign piece_bytes = eq_out_valid ? 4'd4 : 4'd1;
  assign fill_sum = {1'b0, fill_reg} + piece_bytes;
  assign beat_merged = beat_reg | ({32'd0, piece_data} << {fill_reg, 3'b000});
  assign push = piece_valid & (piece_last | fill_sum[3]);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 64'd0;
      fill_reg <= 3'd0;
    end else if (job_start) begin
      beat_reg <= 64'd0;
      fill_reg <= 3'd0;
    end else if (push) begin
      beat_reg <= 64'd0;
      fill_reg <= 3'd0;
    end else if (piece_valid) begin
      beat_reg <= beat_merged;
      fill_reg <= fill_sum[2:0];
    end
  end

  // Output FIFO; reserve keeps it from overflowing
  always @(posedge clk) begin
    if (push) begin
      fifo_data_reg[write_ptr_reg]  <= beat_merged;
      fifo_count_reg[write_ptr_reg] <= fill_sum;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_last_reg   <= {FIFO_DEPTH{1'b0}};
      write_ptr_reg   <= {FIFO_AW{1'b0}};
      read_ptr_reg    <= {FIFO_AW{1'b0}};
      level_reg       <= {(FIFO_AW + 1) {1'b0}};
      outstanding_reg <= {CREDIT_W{1'b0}};
      beats_reg       <= 8'd0;
    end else begin
      if (push) begin
        fifo_last_reg[write_ptr_reg] <= piece_last;
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (pop) read_ptr_reg <= read_ptr_reg + 1'b1;
      level_reg <= level_reg + {{FIFO_AW{1'b0}}, push} - {{FIFO_AW{1'b0}}, pop};
      outstanding_reg <= outstanding_reg
          + (reserve ? {{(CREDIT_W - 3) {1'b0}}, bytes_reg} : {CREDIT_W{1'b0}})
          - (pop ? {{(CREDIT_W - 4) {1'b0}}, fifo_count_reg[read_ptr_reg]} : {CREDIT_W{1'b0}});
      if (job_start) beats_reg <= 8'd0;
      else if (pop) beats_reg <= beats_reg + 1'b1;
    end
  end

endmodule

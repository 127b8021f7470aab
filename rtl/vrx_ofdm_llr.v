// Max-log LLRs of one data subcarrier from rho = Y conj(H) and g = |H|^2.
// We never divide: g m(z/a) is a linear form in rho and g for every metric, so
// we scale rho by 1/a with shifts and adds, line g up with it and pick the
// metric with one compare. The LLRs then go one per cycle through rounding and
// saturation into eight-byte beats and a small output FIFO.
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

  localparam [1:0] KIND_LINEAR = 2'd0;
  localparam [1:0] KIND_OUTER = 2'd1;
  localparam [1:0] KIND_INNER = 2'd2;

  // Job settings
  reg  [           1:0] mod_reg;
  reg  [           2:0] bytes_reg;
  reg  [           4:0] align_shift_reg;
  reg  [           5:0] round_shift_reg;
  reg  [  METRIC_W-1:0] half_reg;
  reg  [  METRIC_W-1:0] half_less_reg;
  reg  [           7:0] beats_reg;

  // Input and 1/a scaling
  reg  [           6:1] group_reg;
  reg  [     RHO_W-1:0] rho_re_reg;
  reg  [     RHO_W-1:0] rho_im_reg;
  reg  [   POWER_W-1:0] power_reg;
  reg                   last_reg;
  reg  [ ALIGNED_W-1:0] aligned_reg;
  reg  [    TERM_W-1:0] level1_reg       [           0:4];
  reg  [    TERM_W-1:0] level2_reg       [           0:2];
  reg  [    TERM_W-1:0] level3_reg       [           0:1];
  reg  [    TERM_W-1:0] scaled_reg;
  reg  [    TERM_W-1:0] scaled_re_reg;

  // Metric stream
  reg  [    TERM_W-1:0] axis_re_reg;
  reg  [    TERM_W-1:0] axis_im_reg;
  reg  [ ALIGNED_W-1:0] axis_power_reg;
  reg                   axis_last_reg;
  reg  [           2:0] pending_reg;
  reg  [           1:0] index_reg;
  reg                   metric_valid_reg;
  reg  [           1:0] metric_kind_reg;
  reg                   metric_last_reg;
  reg  [  METRIC_W-1:0] metric_x_reg;
  reg  [  METRIC_W-1:0] power_minus_reg;
  reg  [  METRIC_W-1:0] power_plus_reg;
  reg  [  METRIC_W-1:0] double_minus_reg;
  reg  [  METRIC_W-1:0] double_plus_reg;
  reg                   lambda_valid_reg;
  reg                   lambda_last_reg;
  reg  [  METRIC_W-1:0] lambda_reg;
  reg                   biased_valid_reg;
  reg                   biased_last_reg;
  reg  [  METRIC_W-1:0] biased_reg;
  reg                   byte_valid_reg;
  reg                   byte_last_reg;
  reg  [           7:0] byte_reg;

  // Beat packing and output FIFO
  reg  [          63:0] beat_reg;
  reg  [           2:0] fill_reg;
  reg  [          63:0] fifo_data_reg    [0:FIFO_DEPTH-1];
  reg  [           3:0] fifo_count_reg   [0:FIFO_DEPTH-1];
  reg  [FIFO_DEPTH-1:0] fifo_last_reg;
  reg  [   FIFO_AW-1:0] write_ptr_reg;
  reg  [   FIFO_AW-1:0] read_ptr_reg;
  reg  [     FIFO_AW:0] level_reg;
  reg  [  CREDIT_W-1:0] outstanding_reg;

  reg  [           2:0] bytes_for_mod;
  reg  [    TERM_W-1:0] term_pos         [           0:5];
  reg  [    TERM_W-1:0] term_neg         [           0:3];
  reg  [    TERM_W-1:0] axis_select;
  reg  [           1:0] kind_select;
  reg  [           7:0] byte_next;
  wire [     RHO_W-1:0] scale_in;
  wire [    TERM_W-1:0] rho_wide;
  wire [  METRIC_W-1:0] x_wide;
  wire [  METRIC_W-1:0] power_wide;
  wire [  METRIC_W-1:0] inner;
  wire [  METRIC_W-1:0] outer;
  wire                  x_negative;
  wire [  METRIC_W-1:0] half;
  wire [  METRIC_W-1:0] rounding;
  wire [  METRIC_W-1:0] shifted;
  wire                  fits_positive;
  wire                  fits_negative;
  wire [          63:0] beat_merged;
  wire                  push;
  wire                  pop;
  wire                  axis_load;
  wire                  entry_valid;
  wire                  entry_last;
  wire [           4:0] align_sum;
  wire [           5:0] round_sum;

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
      bytes_reg       <= bytes_for_mod;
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

  always @* begin
    if (mod_reg == `VRX_MOD_QAM16) begin
      axis_select = index_reg[1] ? axis_im_reg : axis_re_reg;
      kind_select = index_reg[0] ? KIND_INNER : KIND_OUTER;
    end else begin
      axis_select = index_reg[0] ? axis_im_reg : axis_re_reg;
      kind_select = KIND_LINEAR;
    end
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

  // Beat packing, byte j of a beat is LLR 8i + j
  assign beat_merged = beat_reg | ({56'd0, byte_reg} << {fill_reg, 3'b000});
  assign push = byte_valid_reg & (byte_last_reg | (fill_reg == 3'd7));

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
    end else if (byte_valid_reg) begin
      beat_reg <= beat_merged;
      fill_reg <= fill_reg + 1'b1;
    end
  end

  // Output FIFO; reserve keeps it from overflowing
  always @(posedge clk) begin
    if (push) begin
      fifo_data_reg[write_ptr_reg]  <= beat_merged;
      fifo_count_reg[write_ptr_reg] <= {1'b0, fill_reg} + 1'b1;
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
        fifo_last_reg[write_ptr_reg] <= byte_last_reg;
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

// Header decode, fine offset solution and capture steps of the shared receive
// machine. Each header record adds its word to the header, and after the
// eighth the header is checked and the first training window is placed e
// samples ahead of the leading path, e from the kept earliest-path map. Symbol
// h_p, made of padding bits, gives F_U and ends the offset solution with f,
// t', t, the header start and the capture.
// Every header record is also compared with the preamble peak, and CAP_K
// stronger windows at one leading bin drop the packet and realign the channel
// on the new preamble, whose fractional peak is taken back to the aligned grid.
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_solve (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire [     `VRX_CTX_W-1:0] work_in,
    input  wire [    `VRX_FFT_AW-1:0] rec_bin,
    input  wire [ `VRX_PK_FRAC_W-1:0] rec_frac,
    input  wire [`VRX_PK_GROUP_W-1:0] rec_group,
    input  wire [ `VRX_FFT_EXP_W-1:0] rec_exp,
    input  wire [   `VRX_POWER_W-1:0] rec_peak,
    input  wire [               63:0] cap_timestamp,
    input  wire [               23:0] cap_index,
    input  wire [                2:0] cfg_cap_k,
    input  wire [               11:0] cfg_cap_thr,
    output wire                       db_acc_start,
    output wire                       db_conv_start,
    input  wire                       db_done,
    input  wire [               47:0] db_sum_total,
    input  wire [               35:0] db_sum_peak,
    input  wire [ `VRX_FFT_EXP_W-1:0] db_sum_exp,
    input  wire [               15:0] db_rssi,
    input  wire [               15:0] db_snr,
    output wire                       work_write,
    output reg  [     `VRX_CTX_W-1:0] work_out,
    output wire                       done,
    output reg  [    `VRX_PLAN_W-1:0] plan_out
);

  localparam BIN_W = `VRX_FFT_AW;
  localparam EXP_W = `VRX_FFT_EXP_W;
  localparam POWER_W = `VRX_POWER_W;
  localparam DIST_W = 15;
  localparam THR_W = 12;
  localparam PRODUCT_W = POWER_W + THR_W;
  localparam CMP_W = 48;
  localparam FRAC_W = `VRX_PK_FRAC_W;
  localparam FRAC_BITS = `VRX_CTX_FRAC_BITS;
  localparam PEAK_W = `VRX_CTX_PEAK_W;
  localparam OFF_W = `VRX_CTX_OFF_W;
  localparam ROUND_W = `VRX_CTX_T_ROUND_W;
  localparam FC_W = `VRX_CTX_FC_W;
  localparam DOWN_W = `VRX_CTX_DOWN_SUM_W;
  localparam VAL_W = 27;
  localparam GRID_W = 24;
  localparam HEAD_W = GRID_W + 11;

  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_HDR_WORD = 5'd1;
  localparam [4:0] S_CAP_MULT = 5'd2;
  localparam [4:0] S_CAP_SHIFT = 5'd3;
  localparam [4:0] S_CAP_CMP = 5'd4;
  localparam [4:0] S_CAP_RUN = 5'd5;
  localparam [4:0] S_CAP_ACC = 5'd6;
  localparam [4:0] S_CAP_LEVEL = 5'd7;
  localparam [4:0] S_CAP_CONV = 5'd8;
  localparam [4:0] S_HDR_INSERT = 5'd9;
  localparam [4:0] S_HDR_CHECK = 5'd10;
  localparam [4:0] S_FINE_SUM = 5'd11;
  localparam [4:0] S_FINE_FREQ = 5'd12;
  localparam [4:0] S_FINE_TIME = 5'd13;
  localparam [4:0] S_FINE_ROUND = 5'd14;
  localparam [4:0] S_FINE_REPORT = 5'd15;
  localparam [4:0] S_HDR_EARLY = 5'd16;
  localparam [4:0] S_FINE_BOUNDARY = 5'd17;
  localparam [4:0] S_FINE_START = 5'd18;

  reg [4:0] step_reg;
  reg [4:0] step_next;
  reg [9:0] word_reg;
  reg [9:0] word_next;
  reg [POWER_W-1:0] mult_high_reg;
  reg [POWER_W-1:0] mult_high_next;
  reg [THR_W-1:0] mult_low_reg;
  reg [THR_W-1:0] mult_low_next;
  reg [3:0] mult_count_reg;
  reg [3:0] mult_count_next;
  reg [CMP_W:0] window_level_reg;
  reg [CMP_W:0] window_level_next;
  reg [CMP_W:0] preamble_level_reg;
  reg [CMP_W:0] preamble_level_next;
  reg [BIN_W-1:0] cap_lead_reg;
  reg [BIN_W-1:0] cap_lead_next;
  reg [BIN_W-1:0] cap_diff_reg;
  reg [BIN_W-1:0] cap_diff_next;
  reg [PEAK_W-1:0] cap_up_reg;
  reg [PEAK_W-1:0] cap_up_next;
  reg [BIN_W-1:0] cap_round_reg;
  reg [BIN_W-1:0] cap_round_next;
  reg [PEAK_W-1:0] cap_frac_reg;
  reg [PEAK_W-1:0] cap_frac_next;
  reg [PEAK_W-1:0] cap_peak_reg;
  reg [PEAK_W-1:0] cap_peak_next;
  reg [PEAK_W-1:0] cap_shift_reg;
  reg [PEAK_W-1:0] cap_shift_next;
  reg [VAL_W-1:0] fine_up_reg;
  reg [VAL_W-1:0] fine_up_next;
  reg [VAL_W-1:0] fine_sum_reg;
  reg [VAL_W-1:0] fine_sum_next;
  reg [VAL_W-1:0] freq_reg;
  reg [VAL_W-1:0] freq_next;
  reg [VAL_W-1:0] time_aligned_reg;
  reg [VAL_W-1:0] time_aligned_next;
  reg [VAL_W-1:0] time_grid_reg;
  reg [VAL_W-1:0] time_grid_next;
  reg [VAL_W-1:0] part_reg;
  reg [VAL_W-1:0] part_next;
  reg [VAL_W-1:0] fraction_reg;
  reg [VAL_W-1:0] fraction_next;
  reg [GRID_W-1:0] grid_start_reg;
  reg [GRID_W-1:0] grid_start_next;
  reg [HEAD_W-1:0] boundary_reg;
  reg [HEAD_W-1:0] boundary_next;
  reg [31:0] header_start_reg;
  reg [31:0] header_start_next;
  reg [DIST_W-1:0] ofdm_lead_reg;
  reg [DIST_W-1:0] ofdm_lead_next;
  reg done_flag;
  reg acc_start;
  reg conv_start;

  // Context fields
  wire [3:0] sf = work_in[`VRX_CTX_SF];
  wire [3:0] count = work_in[`VRX_CTX_COUNT];
  wire [ROUND_W-1:0] t_floor = work_in[`VRX_CTX_T_FLOOR];
  wire [ROUND_W-1:0] t_coarse = work_in[`VRX_CTX_T_C];
  wire [FC_W-1:0] fc = work_in[`VRX_CTX_FC];
  wire [DOWN_W-1:0] down_sum = work_in[`VRX_CTX_DOWN_SUM];
  wire [BIN_W-1:0] grid_round = work_in[`VRX_CTX_B0];
  wire [GRID_W-1:0] window_start = work_in[`VRX_CTX_START_LSB+:GRID_W];
  wire [`VRX_PK_EARLY_W-1:0] early = work_in[`VRX_CTX_EARLY];
  wire [25:0] hdr = work_in[`VRX_CTX_HDR];
  wire pad = work_in[`VRX_CTX_PAD];
  wire [6:0] pos = work_in[`VRX_CTX_POS];
  wire reserved = work_in[`VRX_CTX_RESERVED];
  wire [POWER_W-1:0] pre_power = work_in[`VRX_CTX_PRE_POWER];
  wire [EXP_W-1:0] pre_exp = work_in[`VRX_CTX_PRE_EXP];
  wire [2:0] cap_run = work_in[`VRX_CTX_CAP_RUN];
  wire [BIN_W-1:0] cap_bin = work_in[`VRX_CTX_CAP_BIN];

  wire [12:0] n_value = 13'd1 << sf;
  wire [BIN_W-1:0] n_mask = n_value[BIN_W-1:0] - 12'd1;
  wire [PEAK_W-1:0] peak_mask = {n_mask, {FRAC_BITS{1'b1}}};
  wire [DIST_W-1:0] n_dist = {{(DIST_W - 13) {1'b0}}, n_value};
  wire [BIN_W-1:0] bin_masked = rec_bin & n_mask;
  wire [5:0] prefix = 6'd8 << hdr[3:2];
  // Earliest-path advance e, the largest i up to M/8 - M/64 - 1 whose bit i - 2 is set, or 0
  reg [`VRX_PK_EARLY_W-1:0] early_mask;
  always @(*) begin
    case (hdr[3:2])
      2'd0: early_mask = 31'h0000_001F;
      2'd1: early_mask = 31'h0000_0FFF;
      default: early_mask = 31'h03FF_FFFF;
    endcase
  end
  wire [`VRX_PK_EARLY_W-1:0] early_used = early & early_mask;
  reg [5:0] advance;
  integer i;
  always @(*) begin
    advance = 6'd0;
    for (i = 0; i < `VRX_PK_EARLY_W; i = i + 1) begin
      if (early_used[i]) advance = i[5:0] + 6'd2;
    end
  end
  wire [DIST_W-1:0] tc_dist = {{(DIST_W - ROUND_W) {t_coarse[ROUND_W-1]}}, t_coarse};
  wire [DIST_W-1:0] floor_dist = {{(DIST_W - ROUND_W) {t_floor[ROUND_W-1]}}, t_floor};

  function near;
    input [BIN_W-1:0] diff;
    input [BIN_W-1:0] mask;
    begin
      near = (diff == {BIN_W{1'b0}}) | (diff == {{(BIN_W - 1) {1'b0}}, 1'b1}) | (diff == mask);
    end
  endfunction

  // Header decode
  wire [9:0] symbol_word;
  wire [25:0] header_inserted;
  wire pad_inserted;
  wire header_good;

  vrx_sync_header u_header (
      .group      (rec_group),
      .sf         (sf),
      .word       (word_reg),
      .position   (pos),
      .header_in  (hdr),
      .pad_in     (pad),
      .symbol_word(symbol_word),
      .header_out (header_inserted),
      .pad_out    (pad_inserted),
      .header_good(header_good)
  );

  // Leading bin Q = floor(b + 1/2) mod N of the fractional peak b
  wire [PEAK_W-1:0] cap_peak = {bin_masked, {FRAC_BITS{1'b0}}} +
      {{(PEAK_W - FRAC_W) {rec_frac[FRAC_W-1]}}, rec_frac};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PEAK_W-1:0] cap_lead_biased = cap_peak +
      {{(PEAK_W - FRAC_BITS) {1'b0}}, 1'b1, {(FRAC_BITS - 1) {1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BIN_W-1:0] cap_lead = cap_lead_biased[PEAK_W-1:FRAC_BITS] & n_mask;

  // U_c = (b + g + T_c) mod N, exact in the 2^-10 of U' because g has no bits
  // below 2^-8, then R_c and U' as after a detection
  wire [PEAK_W-1:0] cap_shift = fc[PEAK_W:1] + {t_coarse[PEAK_W-FRAC_BITS-1:0], {FRAC_BITS{1'b0}}};
  wire [PEAK_W-1:0] cap_up_biased = cap_up_reg +
      {{(PEAK_W - FRAC_BITS) {1'b0}}, 1'b1, {(FRAC_BITS - 1) {1'b0}}};

  // Fine solution in 2^-11: F_U from symbol h_p as a signed peak nearest 0,
  // f = (F_U + g + F_D + c) / 2, t' = T_c + F_U + g - f and t = t' + R
  reg [2:0] pad_symbol;
  always @(*) begin
    case (sf)
      4'd7: pad_symbol = 3'd6;
      4'd8: pad_symbol = 3'd5;
      4'd9, 4'd10: pad_symbol = 3'd4;
      default: pad_symbol = 3'd3;
    endcase
  end
  wire fine_due = (count == {1'b0, pad_symbol});
  wire [VAL_W-1:0] fine_mask = {{(VAL_W - FRAC_BITS - 14) {1'b0}}, n_value, {(FRAC_BITS + 1) {1'b0}}} -
      {{(VAL_W - 1) {1'b0}}, 1'b1};
  wire [VAL_W-1:0] peak_double = {{(VAL_W - PEAK_W - 1) {1'b0}}, cap_peak_reg & peak_mask, 1'b0};
  wire peak_negative = |(peak_double & ~{1'b0, fine_mask[VAL_W-1:1]});
  wire [VAL_W-1:0] fc_wide = {{(VAL_W - FC_W) {fc[FC_W-1]}}, fc};
  wire [VAL_W-1:0] tc_wide = {{(VAL_W - ROUND_W - 11) {t_coarse[ROUND_W-1]}}, t_coarse, 11'd0};
  wire [VAL_W-1:0] grid_wide = {{(VAL_W - BIN_W - 11) {1'b0}}, grid_round, 11'd0};
  wire [VAL_W-1:0] down_wide = {{(VAL_W - DOWN_W) {down_sum[DOWN_W-1]}}, down_sum};

  // Reports rounded half up to 2^-8, T reduced into [-N/2, N/2) after rounding.
  // The roundings keep the upper bits of their sums.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [VAL_W-1:0] freq_biased = freq_reg + {{(VAL_W - 3) {1'b0}}, 3'd4};
  wire [VAL_W-1:0] time_biased = time_grid_reg + {{(VAL_W - 3) {1'b0}}, 3'd4};
  wire [HEAD_W-1:0] boundary_biased = boundary_reg + {{(HEAD_W - 3) {1'b0}}, 3'd4};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] pad_dist = {13'd0, pad_symbol} << sf;
  wire [OFF_W-1:0] time_report = time_biased[OFF_W+2:3];
  // At SF 12, N 2^8 wraps to zero and the 20-bit field itself is the modulus
  wire [OFF_W-1:0] report_n = {n_value[OFF_W-9:0], 8'd0};
  wire [OFF_W-1:0] report_mask = report_n - {{(OFF_W - 1) {1'b0}}, 1'b1};
  wire [OFF_W-1:0] report_half = {1'b0, report_n[OFF_W-1:1]};
  wire time_negative = |(time_report & report_half);
  wire [OFF_W-1:0] time_reduced = time_negative ? (time_report | ~report_mask) :
      (time_report & report_mask);
  wire [31:0] offset = header_start_reg - {cap_index, 8'd0};

  // Capture levels, 16 P_window 4^e_window against CAP_THR P_preamble 4^e_preamble.
  // A level shifted past 48 bits saturates, which still orders correctly
  // because the unshifted side is below 2^44.
  wire window_larger_exp = (rec_exp >= pre_exp);
  wire [EXP_W-1:0] level_gap = window_larger_exp ? rec_exp - pre_exp : pre_exp - rec_exp;
  wire [CMP_W-1:0] window_base = {{(CMP_W - POWER_W - 4) {1'b0}}, rec_peak, 4'd0};
  wire [CMP_W-1:0] preamble_base = {{(CMP_W - PRODUCT_W) {1'b0}}, mult_high_reg, mult_low_reg};
  wire [CMP_W-1:0] level_unshifted = window_larger_exp ? window_base : preamble_base;
  wire [CMP_W+29:0] level_wide = {30'd0, level_unshifted} << {level_gap, 1'b0};
  wire [CMP_W:0] level_shifted = {|level_wide[CMP_W+29:CMP_W], level_wide[CMP_W-1:0]};
  wire [POWER_W:0] mult_sum = {1'b0, mult_high_reg} + (mult_low_reg[0] ? {1'b0, pre_power} :
      {(POWER_W + 1) {1'b0}});
  wire window_stronger = (window_level_reg > preamble_level_reg);
  wire [2:0] cap_run_next = !window_stronger ? 3'd0 : (cap_run != 3'd0 && near(
      cap_diff_reg, n_mask
  )) ? cap_run + 3'd1 : 3'd1;

  always @(*) begin
    step_next = step_reg;
    word_next = word_reg;
    mult_high_next = mult_high_reg;
    mult_low_next = mult_low_reg;
    mult_count_next = mult_count_reg;
    window_level_next = window_level_reg;
    preamble_level_next = preamble_level_reg;
    cap_lead_next = cap_lead_reg;
    cap_diff_next = cap_diff_reg;
    cap_up_next = cap_up_reg;
    cap_round_next = cap_round_reg;
    cap_frac_next = cap_frac_reg;
    cap_peak_next = cap_peak_reg;
    cap_shift_next = cap_shift_reg;
    fine_up_next = fine_up_reg;
    fine_sum_next = fine_sum_reg;
    freq_next = freq_reg;
    time_aligned_next = time_aligned_reg;
    time_grid_next = time_grid_reg;
    header_start_next = header_start_reg;
    part_next = part_reg;
    fraction_next = fraction_reg;
    grid_start_next = grid_start_reg;
    boundary_next = boundary_reg;
    ofdm_lead_next = ofdm_lead_reg;
    work_out = work_in;
    plan_out = {`VRX_PLAN_W{1'b0}};
    plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_HEADER;
    plan_out[`VRX_PLAN_MODE] = `VRX_MODE_UP;
    plan_out[`VRX_PLAN_DIST] = n_dist;
    done_flag = 1'b0;
    acc_start = 1'b0;
    conv_start = 1'b0;

    case (step_reg)
      S_IDLE: begin
        if (start) step_next = S_HDR_WORD;
      end

      // Header symbols, each checked for a stronger preamble first
      S_HDR_WORD: begin
        word_next = symbol_word;
        if (count == 4'd0) work_out[`VRX_CTX_RESERVED] = 1'b1;
        mult_high_next = {POWER_W{1'b0}};
        mult_low_next = cfg_cap_thr;
        mult_count_next = 4'd0;
        cap_lead_next = cap_lead;
        cap_peak_next = cap_peak;
        cap_shift_next = cap_shift;
        step_next = (cfg_cap_k == 3'd0) ? S_HDR_INSERT : S_CAP_MULT;
      end

      // CAP_THR x P_preamble, one multiplier bit per cycle, low bit first
      S_CAP_MULT: begin
        mult_high_next  = mult_sum[POWER_W:1];
        mult_low_next   = {mult_sum[0], mult_low_reg[THR_W-1:1]};
        mult_count_next = mult_count_reg + 4'd1;
        if (mult_count_reg == THR_W - 1) step_next = S_CAP_SHIFT;
      end

      S_CAP_SHIFT: begin
        cap_diff_next = (cap_lead_reg - cap_bin) & n_mask;
        if (window_larger_exp) begin
          window_level_next   = level_shifted;
          preamble_level_next = {1'b0, preamble_base};
        end else begin
          window_level_next   = {1'b0, window_base};
          preamble_level_next = level_shifted;
        end
        step_next = S_CAP_CMP;
      end

      S_CAP_CMP: begin
        work_out[`VRX_CTX_CAP_RUN] = cap_run_next;
        if (cap_run_next == 3'd1) work_out[`VRX_CTX_CAP_BIN] = cap_lead_reg;
        step_next = (cap_run_next == cfg_cap_k) ? S_CAP_RUN : S_HDR_INSERT;
      end

      // Capture: levels from the last window alone, then alignment as after a detection
      S_CAP_RUN: begin
        acc_start   = 1'b1;
        cap_up_next = (cap_peak_reg + cap_shift_reg) & peak_mask;
        step_next   = S_CAP_ACC;
      end

      S_CAP_ACC: begin
        if (db_done) begin
          work_out[`VRX_CTX_SUM_TOTAL] = db_sum_total;
          work_out[`VRX_CTX_SUM_PEAK] = db_sum_peak;
          work_out[`VRX_CTX_SUM_EXP] = db_sum_exp;
          step_next = S_CAP_LEVEL;
        end
      end

      // The conversion reads the sums from the context, one cycle after they are written
      S_CAP_LEVEL: begin
        conv_start = 1'b1;
        cap_round_next = cap_up_biased[PEAK_W-1:FRAC_BITS] & n_mask;
        cap_frac_next = {
          {(PEAK_W - FRAC_BITS + 1) {~cap_up_biased[FRAC_BITS-1]}}, cap_up_biased[FRAC_BITS-2:0]
        };
        step_next = S_CAP_CONV;
      end

      S_CAP_CONV: begin
        plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_SYNC;
        plan_out[`VRX_PLAN_DIST] = n_dist + tc_dist +
            {{(DIST_W - BIN_W) {1'b0}}, (n_value[BIN_W-1:0] - cap_round_reg) & n_mask};
        plan_out[`VRX_PLAN_RELEASE] = reserved;
        plan_out[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_CAPTURE] = 1'b1;
        if (db_done) begin
          work_out[`VRX_CTX_RSSI] = db_rssi;
          work_out[`VRX_CTX_SNR] = db_snr;
          work_out[`VRX_CTX_B0] = cap_round_reg;
          work_out[`VRX_CTX_UPRIME] = cap_frac_reg;
          work_out[`VRX_CTX_REF] = {BIN_W{1'b0}};
          work_out[`VRX_CTX_HELD] = 1'b0;
          work_out[`VRX_CTX_PAIR] = {`VRX_AUX_PAIR_W{1'b0}};
          work_out[`VRX_CTX_PRE_POWER] = rec_peak;
          work_out[`VRX_CTX_PRE_EXP] = rec_exp;
          work_out[`VRX_CTX_PRE_LIMIT] = 4'd9 - {1'b0, cfg_cap_k};
          work_out[`VRX_CTX_CAP_RUN] = 3'd0;
          work_out[`VRX_CTX_RESERVED] = 1'b0;
          work_out[`VRX_CTX_STATE] = `VRX_STATE_ALIGN;
          work_out[`VRX_CTX_COUNT] = 4'd0;
          done_flag = 1'b1;
          step_next = S_IDLE;
        end
      end

      S_HDR_INSERT: begin
        work_out[`VRX_CTX_HDR] = header_inserted;
        work_out[`VRX_CTX_PAD] = pad_inserted;
        work_out[`VRX_CTX_POS] = pos + {3'd0, sf} - 7'd2;
        work_out[`VRX_CTX_COUNT] = count + 4'd1;
        fine_up_next = peak_negative ? (peak_double | ~fine_mask) : peak_double;
        if (count == 4'd7) begin
          step_next = S_HDR_EARLY;
        end else if (fine_due) begin
          step_next = S_FINE_SUM;
        end else begin
          done_flag = 1'b1;
          step_next = S_IDLE;
        end
      end

      // The first training window starts at Q_0 - e + 8N + M/8 - b, b = M/64
      S_HDR_EARLY: begin
        ofdm_lead_next = {{(DIST_W - 6) {1'b0}}, prefix} - {{(DIST_W - 3) {1'b0}}, prefix[5:3]} -
            {{(DIST_W - 6) {1'b0}}, advance};
        step_next = S_HDR_CHECK;
      end

      S_HDR_CHECK: begin
        work_out[`VRX_CTX_COUNT] = 4'd0;
        work_out[`VRX_CTX_RESERVED] = 1'b0;
        if (header_good) begin
          work_out[`VRX_CTX_OPEN] = 1'b1;
          work_out[`VRX_CTX_SENT] = {11{1'b0}};
          work_out[`VRX_CTX_PHASE] = 32'd0;
          work_out[`VRX_CTX_STATE] = `VRX_STATE_TRAINING;
          plan_out[`VRX_PLAN_DIST] = n_dist + ofdm_lead_reg + tc_dist - floor_dist;
          plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_TRAINING;
          plan_out[`VRX_PLAN_PAIR] = 1'b1;
          plan_out[`VRX_PLAN_MODE] = `VRX_MODE_ROTATE;
          plan_out[`VRX_PLAN_BURST] = 1'b1;
          plan_out[`VRX_PLAN_BURST_TYPE] = `VRX_BURST_META;
          plan_out[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_PACKET] = 1'b1;
        end else begin
          work_out[`VRX_CTX_STATE] = `VRX_STATE_SEARCH;
          plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_SEARCH;
          plan_out[`VRX_PLAN_RELEASE] = reserved;
          plan_out[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_HEADER_ERROR] = 1'b1;
        end
        done_flag = 1'b1;
        step_next = S_IDLE;
      end

      S_FINE_SUM: begin
        fine_sum_next = fine_up_reg + down_wide;
        part_next = tc_wide + fine_up_reg;
        step_next = S_FINE_FREQ;
      end

      S_FINE_FREQ: begin
        freq_next = {fine_sum_reg[VAL_W-1], fine_sum_reg[VAL_W-1:1]};
        part_next = part_reg + fc_wide;
        step_next = S_FINE_TIME;
      end

      S_FINE_TIME: begin
        time_aligned_next = part_reg - freq_reg;
        step_next = S_FINE_ROUND;
      end

      // The header start A_{j+2} - t' is H_{h_p} - h_p N - (t' - T_c)
      S_FINE_ROUND: begin
        time_grid_next = time_aligned_reg + grid_wide;
        fraction_next = time_aligned_reg - tc_wide;
        grid_start_next = window_start - {{(GRID_W - 16) {1'b0}}, pad_dist};
        step_next = S_FINE_BOUNDARY;
      end

      S_FINE_BOUNDARY: begin
        boundary_next = {grid_start_reg, 11'd0} -
            {{(HEAD_W - VAL_W) {fraction_reg[VAL_W-1]}}, fraction_reg};
        step_next = S_FINE_START;
      end

      S_FINE_START: begin
        header_start_next = boundary_biased[HEAD_W-1:3];
        step_next = S_FINE_REPORT;
      end

      // The capture is copied with the offset from it to the header start
      S_FINE_REPORT: begin
        work_out[`VRX_CTX_F] = freq_biased[OFF_W+2:3];
        work_out[`VRX_CTX_T] = time_reduced;
        work_out[`VRX_CTX_T_FLOOR] = time_aligned_reg[ROUND_W+10:11];
        work_out[`VRX_CTX_OFFSET] = offset;
        work_out[`VRX_CTX_CAP_TS] = cap_timestamp;
        done_flag = 1'b1;
        step_next = S_IDLE;
      end

      default: step_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= S_IDLE;
      word_reg <= 10'd0;
      mult_high_reg <= {POWER_W{1'b0}};
      mult_low_reg <= {THR_W{1'b0}};
      mult_count_reg <= 4'd0;
      window_level_reg <= {(CMP_W + 1) {1'b0}};
      preamble_level_reg <= {(CMP_W + 1) {1'b0}};
      cap_lead_reg <= {BIN_W{1'b0}};
      cap_diff_reg <= {BIN_W{1'b0}};
      cap_up_reg <= {PEAK_W{1'b0}};
      cap_round_reg <= {BIN_W{1'b0}};
      cap_frac_reg <= {PEAK_W{1'b0}};
      cap_peak_reg <= {PEAK_W{1'b0}};
      cap_shift_reg <= {PEAK_W{1'b0}};
      fine_up_reg <= {VAL_W{1'b0}};
      fine_sum_reg <= {VAL_W{1'b0}};
      freq_reg <= {VAL_W{1'b0}};
      time_aligned_reg <= {VAL_W{1'b0}};
      time_grid_reg <= {VAL_W{1'b0}};
      header_start_reg <= 32'd0;
      part_reg <= {VAL_W{1'b0}};
      fraction_reg <= {VAL_W{1'b0}};
      grid_start_reg <= {GRID_W{1'b0}};
      boundary_reg <= {HEAD_W{1'b0}};
      ofdm_lead_reg <= {DIST_W{1'b0}};
    end else begin
      step_reg <= step_next;
      word_reg <= word_next;
      mult_high_reg <= mult_high_next;
      mult_low_reg <= mult_low_next;
      mult_count_reg <= mult_count_next;
      window_level_reg <= window_level_next;
      preamble_level_reg <= preamble_level_next;
      cap_lead_reg <= cap_lead_next;
      cap_diff_reg <= cap_diff_next;
      cap_up_reg <= cap_up_next;
      cap_round_reg <= cap_round_next;
      cap_frac_reg <= cap_frac_next;
      cap_peak_reg <= cap_peak_next;
      cap_shift_reg <= cap_shift_next;
      fine_up_reg <= fine_up_next;
      fine_sum_reg <= fine_sum_next;
      freq_reg <= freq_next;
      time_aligned_reg <= time_aligned_next;
      time_grid_reg <= time_grid_next;
      header_start_reg <= header_start_next;
      part_reg <= part_next;
      fraction_reg <= fraction_next;
      grid_start_reg <= grid_start_next;
      boundary_reg <= boundary_next;
      ofdm_lead_reg <= ofdm_lead_next;
    end
  end

  assign work_write = (step_reg != S_IDLE);
  assign done = done_flag;
  assign db_acc_start = acc_start;
  assign db_conv_start = conv_start;

endmodule

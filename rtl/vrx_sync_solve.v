// Offset solution, header decode and capture steps of the shared receive
// machine. The two down windows give f and t and place the header grid. Each
// header record adds its word to the header, and after the eighth the header
// is checked. Every header record is also compared with the preamble peak,
// and CAP_K stronger windows at one bin drop the packet and realign the
// channel on the new preamble.
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_solve (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start,
    input  wire [    `VRX_CTX_W-1:0] work_in,
    input  wire [   `VRX_FFT_AW-1:0] rec_bin,
    input  wire [`VRX_FFT_EXP_W-1:0] rec_exp,
    input  wire [  `VRX_POWER_W-1:0] rec_peak,
    input  wire [              63:0] cap_timestamp,
    input  wire [              25:0] cap_index,
    input  wire [               2:0] cfg_cap_k,
    input  wire [              11:0] cfg_cap_thr,
    output wire                      db_acc_start,
    output wire                      db_conv_start,
    input  wire                      db_done,
    input  wire [              47:0] db_sum_total,
    input  wire [              35:0] db_sum_peak,
    input  wire [`VRX_FFT_EXP_W-1:0] db_sum_exp,
    input  wire [              15:0] db_rssi,
    input  wire [              15:0] db_snr,
    output wire                      work_write,
    output reg  [    `VRX_CTX_W-1:0] work_out,
    output wire                      done,
    output reg  [   `VRX_PLAN_W-1:0] plan_out
);

  localparam BIN_W = `VRX_FFT_AW;
  localparam EXP_W = `VRX_FFT_EXP_W;
  localparam POWER_W = `VRX_POWER_W;
  localparam DIST_W = 15;
  localparam OFF_W = 13;
  localparam THR_W = 12;
  localparam PRODUCT_W = POWER_W + THR_W;
  localparam CMP_W = 48;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_DOWN_ALIGN = 4'd1;
  localparam [3:0] S_DOWN_SOLVE = 4'd2;
  localparam [3:0] S_DOWN_FREQ = 4'd3;
  localparam [3:0] S_DOWN_ROUND = 4'd4;
  localparam [3:0] S_DOWN_HEAD = 4'd5;
  localparam [3:0] S_HDR_WORD = 4'd6;
  localparam [3:0] S_CAP_MULT = 4'd7;
  localparam [3:0] S_CAP_SHIFT = 4'd8;
  localparam [3:0] S_CAP_CMP = 4'd9;
  localparam [3:0] S_CAP_RUN = 4'd10;
  localparam [3:0] S_CAP_ACC = 4'd11;
  localparam [3:0] S_CAP_CONV = 4'd12;
  localparam [3:0] S_CAP_LEVEL = 4'd13;
  localparam [3:0] S_HDR_INSERT = 4'd14;
  localparam [3:0] S_HDR_CHECK = 4'd15;

  reg [3:0] step_reg;
  reg [3:0] step_next;
  reg [POWER_W:0] cmp_a_reg;
  reg [POWER_W:0] cmp_a_next;
  reg [POWER_W:0] cmp_b_reg;
  reg [POWER_W:0] cmp_b_next;
  reg stronger_reg;
  reg stronger_next;
  reg [OFF_W:0] f2_reg;
  reg [OFF_W:0] f2_next;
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
  reg [BIN_W-1:0] cap_diff_reg;
  reg [BIN_W-1:0] cap_diff_next;
  reg done_flag;
  reg acc_start;
  reg conv_start;

  // Context fields
  wire [3:0] sf = work_in[`VRX_CTX_SF];
  wire [3:0] count = work_in[`VRX_CTX_COUNT];
  wire [BIN_W-1:0] b0 = work_in[`VRX_CTX_B0];
  wire [BIN_W-1:0] d1_bin = work_in[`VRX_CTX_D1_BIN];
  wire [POWER_W-1:0] d1_power = work_in[`VRX_CTX_D1_POWER];
  wire [EXP_W-1:0] d1_exp = work_in[`VRX_CTX_D1_EXP];
  wire [OFF_W-1:0] f = work_in[`VRX_CTX_F];
  wire [25:0] hdr = work_in[`VRX_CTX_HDR];
  wire pad = work_in[`VRX_CTX_PAD];
  wire [6:0] pos = work_in[`VRX_CTX_POS];
  wire reserved = work_in[`VRX_CTX_RESERVED];
  wire [POWER_W-1:0] pre_power = work_in[`VRX_CTX_PRE_POWER];
  wire [EXP_W-1:0] pre_exp = work_in[`VRX_CTX_PRE_EXP];
  wire [2:0] cap_run = work_in[`VRX_CTX_CAP_RUN];
  wire [BIN_W-1:0] cap_bin = work_in[`VRX_CTX_CAP_BIN];
  wire [2:0] state = work_in[`VRX_CTX_STATE];

  wire [12:0] n_value = 13'd1 << sf;
  wire [BIN_W-1:0] n_mask = n_value[BIN_W-1:0] - 12'd1;
  wire [BIN_W-1:0] n_half = n_value[BIN_W:1];
  wire [DIST_W-1:0] n_dist = {{(DIST_W - 13) {1'b0}}, n_value};
  wire [BIN_W-1:0] bin_masked = rec_bin & n_mask;
  wire [5:0] prefix = 6'd8 << hdr[3:2];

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
      .bin        (rec_bin),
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

  // Down-window powers. The power of the larger exponent is shifted up, and
  // anything past 32 bits collapses into one bit that still orders correctly.
  wire [EXP_W-1:0] exp_gap = (rec_exp >= d1_exp) ? rec_exp - d1_exp : d1_exp - rec_exp;
  wire [POWER_W-1:0] power_larger = (rec_exp >= d1_exp) ? rec_peak : d1_power;
  wire [POWER_W+29:0] power_shifted = {30'd0, power_larger} << {exp_gap, 1'b0};
  wire [POWER_W:0] power_scaled = {|power_shifted[POWER_W+29:POWER_W], power_shifted[POWER_W-1:0]};

  // s = U' + D', f = s/2 or s/2 - N/2, the sign from the stronger window near N/2
  wire [BIN_W-1:0] down_sum = (stronger_reg ? rec_bin : d1_bin) & n_mask;
  wire down_edge = (down_sum >= n_half - 12'd1) & (down_sum <= n_half + 12'd1);
  wire down_positive = down_edge ? stronger_reg : (down_sum <= n_half);
  wire [BIN_W-1:0] time_mod = (b0 - f[BIN_W-1:0]) & n_mask;
  wire [OFF_W-1:0] time_signed = (time_mod >= n_half) ? {1'b0, time_mod} - n_value :
      {1'b0, time_mod};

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
    cmp_a_next = cmp_a_reg;
    cmp_b_next = cmp_b_reg;
    stronger_next = stronger_reg;
    f2_next = f2_reg;
    word_next = word_reg;
    mult_high_next = mult_high_reg;
    mult_low_next = mult_low_reg;
    mult_count_next = mult_count_reg;
    window_level_next = window_level_reg;
    preamble_level_next = preamble_level_reg;
    cap_diff_next = cap_diff_reg;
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
        if (start) step_next = (state == `VRX_STATE_DOWN) ? S_DOWN_ALIGN : S_HDR_WORD;
      end

      // Down windows
      S_DOWN_ALIGN: begin
        if (count == 4'd0) begin
          work_out[`VRX_CTX_D1_BIN] = bin_masked;
          work_out[`VRX_CTX_D1_POWER] = rec_peak;
          work_out[`VRX_CTX_D1_EXP] = rec_exp;
          work_out[`VRX_CTX_COUNT] = 4'd1;
          plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_SYNC;
          plan_out[`VRX_PLAN_MODE] = `VRX_MODE_DOWN;
          done_flag = 1'b1;
          step_next = S_IDLE;
        end else begin
          if (rec_exp >= d1_exp) begin
            cmp_a_next = power_scaled;
            cmp_b_next = {1'b0, d1_power};
          end else begin
            cmp_a_next = {1'b0, rec_peak};
            cmp_b_next = power_scaled;
          end
          step_next = S_DOWN_SOLVE;
        end
      end

      S_DOWN_SOLVE: begin
        stronger_next = (cmp_a_reg > cmp_b_reg);
        step_next = S_DOWN_FREQ;
      end

      S_DOWN_FREQ: begin
        if (down_positive) f2_next = {{(OFF_W + 1 - BIN_W) {1'b0}}, down_sum};
        else f2_next = {{(OFF_W + 1 - BIN_W) {1'b0}}, down_sum} - {1'b0, n_value};
        step_next = S_DOWN_ROUND;
      end

      S_DOWN_ROUND: begin
        work_out[`VRX_CTX_F] = f2_reg[OFF_W:1] + {{(OFF_W - 1) {1'b0}}, f2_reg[0]};
        step_next = S_DOWN_HEAD;
      end

      // Header grid, capture copy and the output reservation of the packet
      S_DOWN_HEAD: begin
        work_out[`VRX_CTX_T] = time_signed;
        work_out[`VRX_CTX_CAP_TS] = cap_timestamp;
        work_out[`VRX_CTX_STATE] = `VRX_STATE_HEADER;
        work_out[`VRX_CTX_COUNT] = 4'd0;
        work_out[`VRX_CTX_HDR] = 26'd0;
        work_out[`VRX_CTX_PAD] = 1'b0;
        work_out[`VRX_CTX_POS] = 7'd0;
        work_out[`VRX_CTX_RESERVED] = 1'b0;
        work_out[`VRX_CTX_CAP_RUN] = 3'd0;
        plan_out[`VRX_PLAN_DIST] = n_dist + {{(DIST_W - OFF_W) {f[OFF_W-1]}}, f};
        plan_out[`VRX_PLAN_RESERVE] = `VRX_PACKET_RESERVE;
        plan_out[`VRX_PLAN_NEED_OFFSET] = 1'b1;
        plan_out[`VRX_PLAN_CAP_WORK] = cap_index;
        done_flag = 1'b1;
        step_next = S_IDLE;
      end

      // Header symbols, each checked for a stronger preamble first
      S_HDR_WORD: begin
        word_next = symbol_word;
        if (count == 4'd0) work_out[`VRX_CTX_RESERVED] = 1'b1;
        mult_high_next = {POWER_W{1'b0}};
        mult_low_next = cfg_cap_thr;
        mult_count_next = 4'd0;
        cap_diff_next = (rec_bin - cap_bin) & n_mask;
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
        if (cap_run_next == 3'd1) work_out[`VRX_CTX_CAP_BIN] = bin_masked;
        step_next = (cap_run_next == cfg_cap_k) ? S_CAP_RUN : S_HDR_INSERT;
      end

      // Capture: levels from the last window alone, then alignment as after a detection
      S_CAP_RUN: begin
        acc_start = 1'b1;
        step_next = S_CAP_ACC;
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
        step_next  = S_CAP_CONV;
      end

      S_CAP_CONV: begin
        plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_SYNC;
        plan_out[`VRX_PLAN_DIST] = n_dist - {{(DIST_W - OFF_W) {f[OFF_W-1]}}, f} +
            {{(DIST_W - BIN_W) {1'b0}}, (n_value[BIN_W-1:0] - bin_masked) & n_mask};
        plan_out[`VRX_PLAN_RELEASE] = reserved;
        plan_out[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_CAPTURE] = 1'b1;
        if (db_done) begin
          work_out[`VRX_CTX_RSSI] = db_rssi;
          work_out[`VRX_CTX_SNR] = db_snr;
          work_out[`VRX_CTX_B0] = bin_masked;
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
        work_out[`VRX_CTX_HDR]   = header_inserted;
        work_out[`VRX_CTX_PAD]   = pad_inserted;
        work_out[`VRX_CTX_POS]   = pos + {3'd0, sf} - 7'd2;
        work_out[`VRX_CTX_COUNT] = count + 4'd1;
        if (count == 4'd7) begin
          step_next = S_HDR_CHECK;
        end else begin
          done_flag = 1'b1;
          step_next = S_IDLE;
        end
      end

      S_HDR_CHECK: begin
        work_out[`VRX_CTX_COUNT] = 4'd0;
        work_out[`VRX_CTX_RESERVED] = 1'b0;
        if (header_good) begin
          work_out[`VRX_CTX_OPEN] = 1'b1;
          work_out[`VRX_CTX_SENT] = {11{1'b0}};
          work_out[`VRX_CTX_PHASE] = 32'd0;
          work_out[`VRX_CTX_STATE] = `VRX_STATE_TRAINING;
          plan_out[`VRX_PLAN_DIST] = n_dist + {{(DIST_W - 6) {1'b0}}, prefix} -
              {{(DIST_W - 2) {1'b0}}, 2'd2};
          plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_TRAINING;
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

      default: step_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= S_IDLE;
      cmp_a_reg <= {(POWER_W + 1) {1'b0}};
      cmp_b_reg <= {(POWER_W + 1) {1'b0}};
      stronger_reg <= 1'b0;
      f2_reg <= {(OFF_W + 1) {1'b0}};
      word_reg <= 10'd0;
      mult_high_reg <= {POWER_W{1'b0}};
      mult_low_reg <= {THR_W{1'b0}};
      mult_count_reg <= 4'd0;
      window_level_reg <= {(CMP_W + 1) {1'b0}};
      preamble_level_reg <= {(CMP_W + 1) {1'b0}};
      cap_diff_reg <= {BIN_W{1'b0}};
    end else begin
      step_reg <= step_next;
      cmp_a_reg <= cmp_a_next;
      cmp_b_reg <= cmp_b_next;
      stronger_reg <= stronger_next;
      f2_reg <= f2_next;
      word_reg <= word_next;
      mult_high_reg <= mult_high_next;
      mult_low_reg <= mult_low_next;
      mult_count_reg <= mult_count_next;
      window_level_reg <= window_level_next;
      preamble_level_reg <= preamble_level_next;
      cap_diff_reg <= cap_diff_next;
    end
  end

  assign work_write = (step_reg != S_IDLE);
  assign done = done_flag;
  assign db_acc_start = acc_start;
  assign db_conv_start = conv_start;

endmodule

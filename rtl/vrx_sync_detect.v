// Search run, detection and sync-word steps of the shared receive machine. A
// search record extends or restarts the channel's run, and the K-th window of
// a run gives the fractional up-chirp peak U, the preamble levels and the
// aligned grid at R = round(U). Aligned records are tested by their leading
// bin Q against the reference bin r first and by BIN against bin 0 after it,
// and only a window taken as preamble by Q moves r to Q and replaces U' with
// its peak. The first such window of a packet or a held first sync-word window
// decides the path pair PAIR from its OTHER, and a held window moves U' by its
// Q - BIN.
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_detect (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire [     `VRX_CTX_W-1:0] work_in,
    input  wire [    `VRX_FFT_AW-1:0] rec_bin,
    input  wire [ `VRX_PK_FRAC_W-1:0] rec_frac,
    input  wire [`VRX_PK_OTHER_W-1:0] rec_other,
    input  wire                       rec_par,
    input  wire [ `VRX_FFT_EXP_W-1:0] rec_exp,
    input  wire [   `VRX_POWER_W-1:0] rec_peak,
    output wire                       db_acc_start,
    output wire                       db_acc_first,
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
  localparam DIST_W = 15;
  localparam FRAC_BITS = `VRX_CTX_FRAC_BITS;
  localparam PEAK_W = `VRX_CTX_PEAK_W;
  localparam SUM_W = `VRX_CTX_RUN_SUM_W;
  localparam FRAC_W = `VRX_PK_FRAC_W;
  localparam OTHER_W = `VRX_PK_OTHER_W;
  localparam PAIR_W = `VRX_AUX_PAIR_W;

  localparam [BIN_W-1:0] ALIGNED_SLACK = 3;
  localparam [BIN_W-1:0] FIRST_REACH = 31;
  localparam [OTHER_W-1:0] PAIR_MAX = 28;

  localparam [3:0] D_IDLE = 4'd0;
  localparam [3:0] D_SEARCH_DIFF = 4'd1;
  localparam [3:0] D_SEARCH_RUN = 4'd2;
  localparam [3:0] D_SEARCH_ACC = 4'd3;
  localparam [3:0] D_DETECT_MEAN = 4'd4;
  localparam [3:0] D_DETECT_ROUND = 4'd5;
  localparam [3:0] D_DETECT_CONV = 4'd6;
  localparam [3:0] D_SYNC_LEAD = 4'd7;
  localparam [3:0] D_SYNC_DIFF = 4'd8;
  localparam [3:0] D_SYNC_CHECK = 4'd9;

  reg [3:0] step_reg;
  reg [3:0] step_next;
  reg [BIN_W-1:0] diff_a_reg;
  reg [BIN_W-1:0] diff_a_next;
  reg [BIN_W-1:0] lead_reg;
  reg [BIN_W-1:0] lead_next;
  reg [BIN_W-1:0] lead_pre_reg;
  reg [BIN_W-1:0] lead_pre_next;
  reg [BIN_W-1:0] lead_shift_reg;
  reg [BIN_W-1:0] lead_shift_next;
  reg [BIN_W-1:0] lead_held_reg;
  reg [BIN_W-1:0] lead_held_next;
  reg [BIN_W-1:0] kept_base_reg;
  reg [BIN_W-1:0] kept_base_next;
  reg [BIN_W-1:0] lead_kept_reg;
  reg [BIN_W-1:0] lead_kept_next;
  reg [BIN_W-1:0] bin_pre_reg;
  reg [BIN_W-1:0] bin_pre_next;
  reg [BIN_W-1:0] bin_shift_reg;
  reg [BIN_W-1:0] bin_shift_next;
  reg [BIN_W-1:0] up_moved_reg;
  reg [BIN_W-1:0] up_moved_next;
  reg [PEAK_W-1:0] up_reg;
  reg [PEAK_W-1:0] up_next;
  reg done_flag;
  reg acc_start;
  reg acc_first;
  reg conv_start;

  // Context fields
  wire [3:0] sf = work_in[`VRX_CTX_SF];
  wire [1:0] log2k = work_in[`VRX_CTX_LOG2K];
  wire [11:0] s1 = work_in[`VRX_CTX_S1];
  wire [11:0] s2 = work_in[`VRX_CTX_S2];
  wire [3:0] count = work_in[`VRX_CTX_COUNT];
  wire [BIN_W-1:0] b0 = work_in[`VRX_CTX_B0];
  wire [SUM_W-1:0] run_sum = work_in[`VRX_CTX_RUN_SUM];
  wire [BIN_W-1:0] ref_bin = work_in[`VRX_CTX_REF];
  wire held = work_in[`VRX_CTX_HELD];
  wire [BIN_W-1:0] held_lead = work_in[`VRX_CTX_HELD_Q];
  wire [3:0] pre_limit = work_in[`VRX_CTX_PRE_LIMIT];
  wire [2:0] state = work_in[`VRX_CTX_STATE];
  wire [PAIR_W-1:0] pair = work_in[`VRX_CTX_PAIR];
  wire [PEAK_W-1:0] up_saved = work_in[`VRX_CTX_UPRIME];

  wire [12:0] n_value = 13'd1 << sf;
  wire [BIN_W-1:0] n_mask = n_value[BIN_W-1:0] - 12'd1;
  wire [DIST_W-1:0] n_dist = {{(DIST_W - 13) {1'b0}}, n_value};
  wire [3:0] k_value = 4'd1 << log2k;
  wire [BIN_W-1:0] bin_masked = rec_bin & n_mask;
  wire [PEAK_W-1:0] peak_mask = {n_mask, {FRAC_BITS{1'b1}}};

  // Offset d of a run window from b0, its bin step of -1, 0 or +1 plus FRAC
  // (search windows carry no leading offset)
  wire [SUM_W-1:0] frac_wide = $signed(rec_frac);
  wire run_below = (diff_a_reg == n_mask);
  wire run_beside = (diff_a_reg != {BIN_W{1'b0}});
  wire [SUM_W-1:0] run_offset = {{(SUM_W - FRAC_BITS - 1) {run_below}}, run_beside,
                                 {FRAC_BITS{1'b0}}} + frac_wide;

  // Fractional peak as a signed offset from bin 0, reduced modulo N into [-N/2, N/2)
  wire [PEAK_W-1:0] rec_fine = ({bin_masked, {FRAC_BITS{1'b0}}} +
                                {{(PEAK_W - FRAC_W) {rec_frac[FRAC_W-1]}}, rec_frac}) & peak_mask;
  wire rec_fine_negative = |(rec_fine & ~{1'b0, peak_mask[PEAK_W-1:1]});
  wire [PEAK_W-1:0] rec_signed = rec_fine_negative ? (rec_fine | ~peak_mask) : rec_fine;

  // Leading bin Q = floor(BIN + FRAC + 1/2) mod N
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PEAK_W-1:0] rec_lead_biased = rec_fine + {{(PEAK_W - FRAC_BITS) {1'b0}}, 1'b1,
                                                  {(FRAC_BITS - 1) {1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BIN_W-1:0] rec_lead = rec_lead_biased[PEAK_W-1:FRAC_BITS] & n_mask;

  // U = b0 + (sum d) / K, the mean rounded half up to 2^-10 bin
  wire [SUM_W-1:0] k_half = {{(SUM_W - 2) {1'b0}}, k_value[2:1]};
  wire [SUM_W-1:0] run_mean = $signed(run_sum + k_half) >>> log2k;
  wire [PEAK_W-1:0] up_mean = ({b0, {FRAC_BITS{1'b0}}} +
                               {{(PEAK_W - SUM_W) {run_mean[SUM_W-1]}}, run_mean}) & peak_mask;

  // R = round(U) half up and U' = U - R in [-1/2, 1/2)
  wire [PEAK_W-1:0] up_biased = up_reg + {{(PEAK_W - FRAC_BITS) {1'b0}}, 1'b1,
                                          {(FRAC_BITS - 1) {1'b0}}};
  wire [BIN_W-1:0] up_round = up_biased[PEAK_W-1:FRAC_BITS] & n_mask;
  wire [PEAK_W-1:0] up_prime = {
    {(PEAK_W - FRAC_BITS + 1) {~up_biased[FRAC_BITS-1]}}, up_biased[FRAC_BITS-2:0]
  };

  function near;
    input [BIN_W-1:0] diff;
    input [BIN_W-1:0] mask;
    begin
      near = (diff == {BIN_W{1'b0}}) | (diff == {{(BIN_W - 1) {1'b0}}, 1'b1}) | (diff == mask);
    end
  endfunction

  // Aligned windows, preamble and sync word alike, may lie up to three bins
  // off. Two near-equal paths two samples apart move the leading peak of the
  // window that holds the first samples of the sync word by two or three bins,
  // and the search windows bias U.
  function near_slack;
    input [BIN_W-1:0] diff;
    input [BIN_W-1:0] mask;
    begin
      near_slack = (diff <= ALIGNED_SLACK) | (diff >= mask - (ALIGNED_SLACK - 1'b1));
    end
  endfunction

  // Sync-word tests. Q is tested against r and s + r, BIN against 0 and s, the
  // path the grid was aligned on, with s = s1 in ALIGN and s2 in SYNC. The first
  // aligned window after a detection or a capture is also preamble when Q lies
  // from r - 3 to r + 31, because the search windows keep l = 0 and U can sit on
  // an echo up to 28 bins below the reference path. Such a window with Q near
  // s1 + r or BIN near s1, and BIN away from 0, may instead be the first
  // sync-word chirp of a late detection, so it is held as one with its Q kept,
  // and the next window decides. That window also passes as s2 when its Q lies
  // near s2 + Q_kept - s1, which covers a grid aligned on the later path of a
  // pair.
  wire aligning = (state == `VRX_STATE_ALIGN);
  wire [11:0] shift = aligning ? s1 : s2;
  wire preamble_open = aligning && (count < pre_limit);
  wire first_window = aligning && (count == 4'd0);
  wire lead_near = near_slack(lead_pre_reg, n_mask);
  wire lead_expected = near_slack(lead_shift_reg, n_mask);
  wire bin_near = near_slack(bin_pre_reg, n_mask);
  wire bin_expected = near_slack(bin_shift_reg, n_mask);
  wire kept_expected = held & near_slack(lead_kept_reg, n_mask);
  wire lead_reach = (lead_pre_reg <= FIRST_REACH) |
      (lead_pre_reg >= n_mask - (ALIGNED_SLACK - 1'b1));
  wire first_held = first_window & (lead_expected | bin_expected) & ~bin_near;
  wire lead_open = first_window ? lead_reach : lead_near;
  wire lead_preamble = preamble_open & lead_open & ~first_held;
  wire bin_preamble = preamble_open & bin_near;
  wire held_preamble = held & near_slack(lead_held_reg, n_mask);
  wire sync_passed = lead_expected | bin_expected | kept_expected;

  // U' of a held window, U - R moved by the whole bins Q - BIN into [-N/2, N/2).
  // We write it when the window is held, because a "both" outcome replaces it
  // and a sync failure ends the packet.
  wire up_moved_negative = |(up_moved_reg & ~{1'b0, n_mask[BIN_W-1:1]});
  wire [BIN_W-1:0] up_moved_bins = up_moved_negative ? (up_moved_reg | ~n_mask) : up_moved_reg;
  wire [PEAK_W-1:0] up_held = {up_moved_bins, up_saved[FRAC_BITS-1:0]};

  // PAIR from the first window taken as preamble by Q or held, max(|OTHER|, 1). A
  // distance past 28 is written as 1, because the peak unit reads 29 to 31 as 1.
  wire [OTHER_W-1:0] other_size = rec_other[OTHER_W-1] ? -rec_other : rec_other;
  wire other_paired = (other_size >= 6'd2) & (other_size <= PAIR_MAX);
  wire [PAIR_W-1:0] pair_decided = other_paired ? other_size[PAIR_W-1:0] : 5'd1;
  wire pair_open = (pair == {PAIR_W{1'b0}});

  always @(*) begin
    step_next = step_reg;
    diff_a_next = diff_a_reg;
    lead_next = lead_reg;
    lead_pre_next = lead_pre_reg;
    lead_held_next = lead_held_reg;
    kept_base_next = kept_base_reg;
    lead_kept_next = lead_kept_reg;
    lead_shift_next = lead_shift_reg;
    bin_pre_next = bin_pre_reg;
    bin_shift_next = bin_shift_reg;
    up_moved_next = up_moved_reg;
    up_next = up_reg;
    work_out = work_in;
    plan_out = {`VRX_PLAN_W{1'b0}};
    plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_SEARCH;
    plan_out[`VRX_PLAN_MODE] = `VRX_MODE_UP;
    plan_out[`VRX_PLAN_DIST] = n_dist;
    done_flag = 1'b0;
    acc_start = 1'b0;
    acc_first = 1'b0;
    conv_start = 1'b0;

    case (step_reg)
      D_IDLE: begin
        if (start) step_next = (state == `VRX_STATE_SEARCH) ? D_SEARCH_DIFF : D_SYNC_LEAD;
      end

      // Search run
      D_SEARCH_DIFF: begin
        diff_a_next = (rec_bin - b0) & n_mask;
        step_next   = D_SEARCH_RUN;
      end

      D_SEARCH_RUN: begin
        if (!rec_par) begin
          work_out[`VRX_CTX_COUNT] = 4'd0;
          done_flag = 1'b1;
          step_next = D_IDLE;
        end else begin
          acc_start = 1'b1;
          if (count != 4'd0 && near(diff_a_reg, n_mask)) begin
            work_out[`VRX_CTX_COUNT]   = count + 4'd1;
            work_out[`VRX_CTX_RUN_SUM] = run_sum + run_offset;
          end else begin
            acc_first = 1'b1;
            work_out[`VRX_CTX_COUNT] = 4'd1;
            work_out[`VRX_CTX_B0] = bin_masked;
            work_out[`VRX_CTX_RUN_SUM] = frac_wide;
          end
          step_next = D_SEARCH_ACC;
        end
      end

      D_SEARCH_ACC: begin
        if (db_done) begin
          work_out[`VRX_CTX_SUM_TOTAL] = db_sum_total;
          work_out[`VRX_CTX_SUM_PEAK]  = db_sum_peak;
          work_out[`VRX_CTX_SUM_EXP]   = db_sum_exp;
          if (count == k_value) begin
            step_next = D_DETECT_MEAN;
          end else begin
            done_flag = 1'b1;
            step_next = D_IDLE;
          end
        end
      end

      // The detecting window is the capture reference
      D_DETECT_MEAN: begin
        up_next = up_mean;
        work_out[`VRX_CTX_PRE_POWER] = rec_peak;
        work_out[`VRX_CTX_PRE_EXP] = rec_exp;
        work_out[`VRX_CTX_PRE_LIMIT] = 4'd9 - k_value;
        step_next = D_DETECT_ROUND;
      end

      // B0 now holds R for the grid
      D_DETECT_ROUND: begin
        work_out[`VRX_CTX_B0] = up_round;
        work_out[`VRX_CTX_UPRIME] = up_prime;
        work_out[`VRX_CTX_REF] = {BIN_W{1'b0}};
        work_out[`VRX_CTX_HELD] = 1'b0;
        work_out[`VRX_CTX_PAIR] = {PAIR_W{1'b0}};
        conv_start = 1'b1;
        step_next = D_DETECT_CONV;
      end

      // The aligned grid starts (N - R) mod N after the next window
      D_DETECT_CONV: begin
        plan_out[`VRX_PLAN_DIST] = n_dist + {{(DIST_W - BIN_W) {1'b0}}, (n_value[BIN_W-1:0] - b0) &
            n_mask};
        plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_SYNC;
        plan_out[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_DETECT] = 1'b1;
        if (db_done) begin
          work_out[`VRX_CTX_RSSI] = db_rssi;
          work_out[`VRX_CTX_SNR] = db_snr;
          work_out[`VRX_CTX_STATE] = `VRX_STATE_ALIGN;
          work_out[`VRX_CTX_COUNT] = 4'd0;
          done_flag = 1'b1;
          step_next = D_IDLE;
        end
      end

      // Remaining preamble and the sync word, Q against r and BIN against 0
      D_SYNC_LEAD: begin
        lead_next = rec_lead;
        kept_base_next = s2 + held_lead - s1;
        step_next = D_SYNC_DIFF;
      end

      D_SYNC_DIFF: begin
        lead_pre_next = (lead_reg - ref_bin) & n_mask;
        lead_shift_next = (lead_reg - shift - ref_bin) & n_mask;
        lead_held_next = (lead_reg - held_lead) & n_mask;
        lead_kept_next = (lead_reg - kept_base_reg) & n_mask;
        bin_pre_next = rec_bin & n_mask;
        bin_shift_next = (rec_bin - shift) & n_mask;
        up_moved_next = (up_saved[PEAK_W-1:FRAC_BITS] + lead_reg - rec_bin) & n_mask;
        step_next = D_SYNC_CHECK;
      end

      // Preamble by Q, the expected shift by Q, preamble by BIN, the expected
      // shift by BIN. After the sync word, E1 starts a quarter symbol before the
      // next aligned window.
      D_SYNC_CHECK: begin
        plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_SYNC;
        if (lead_preamble) begin
          work_out[`VRX_CTX_COUNT]  = count + 4'd1;
          work_out[`VRX_CTX_REF]    = lead_reg;
          work_out[`VRX_CTX_UPRIME] = rec_signed;
          if (pair_open) work_out[`VRX_CTX_PAIR] = pair_decided;
        end else if (bin_preamble && !lead_expected) begin
          work_out[`VRX_CTX_COUNT] = count + 4'd1;
        end else if (first_held) begin
          work_out[`VRX_CTX_STATE]  = `VRX_STATE_SYNC;
          work_out[`VRX_CTX_HELD]   = 1'b1;
          work_out[`VRX_CTX_HELD_Q] = lead_reg;
          work_out[`VRX_CTX_UPRIME] = up_held;
          if (pair_open) work_out[`VRX_CTX_PAIR] = pair_decided;
        end else if (aligning && (lead_expected || bin_expected)) begin
          work_out[`VRX_CTX_STATE] = `VRX_STATE_SYNC;
        end else if (state == `VRX_STATE_SYNC && sync_passed) begin
          work_out[`VRX_CTX_STATE] = `VRX_STATE_DOWN;
          work_out[`VRX_CTX_COUNT] = 4'd0;
          work_out[`VRX_CTX_HELD]  = 1'b0;
          plan_out[`VRX_PLAN_MODE] = `VRX_MODE_DOWN;
          plan_out[`VRX_PLAN_DIST] = {1'b0, n_dist[DIST_W-1:1]} + {2'b00, n_dist[DIST_W-1:2]};
          plan_out[`VRX_PLAN_PAIR] = 1'b1;
        end else if (state == `VRX_STATE_SYNC && held_preamble) begin
          // The held window and this one were both preamble
          work_out[`VRX_CTX_STATE]  = `VRX_STATE_ALIGN;
          work_out[`VRX_CTX_COUNT]  = count + 4'd2;
          work_out[`VRX_CTX_REF]    = lead_reg;
          work_out[`VRX_CTX_UPRIME] = rec_signed;
          work_out[`VRX_CTX_HELD]   = 1'b0;
          if (pair_open) work_out[`VRX_CTX_PAIR] = pair_decided;
        end else begin
          work_out[`VRX_CTX_STATE] = `VRX_STATE_SEARCH;
          work_out[`VRX_CTX_COUNT] = 4'd0;
          work_out[`VRX_CTX_HELD] = 1'b0;
          plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_SEARCH;
          plan_out[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_SYNC_FAIL] = 1'b1;
        end
        done_flag = 1'b1;
        step_next = D_IDLE;
      end

      default: step_next = D_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= D_IDLE;
      diff_a_reg <= {BIN_W{1'b0}};
      lead_reg <= {BIN_W{1'b0}};
      lead_pre_reg <= {BIN_W{1'b0}};
      lead_shift_reg <= {BIN_W{1'b0}};
      lead_held_reg <= {BIN_W{1'b0}};
      kept_base_reg <= {BIN_W{1'b0}};
      lead_kept_reg <= {BIN_W{1'b0}};
      bin_pre_reg <= {BIN_W{1'b0}};
      bin_shift_reg <= {BIN_W{1'b0}};
      up_moved_reg <= {BIN_W{1'b0}};
      up_reg <= {PEAK_W{1'b0}};
    end else begin
      step_reg <= step_next;
      diff_a_reg <= diff_a_next;
      lead_reg <= lead_next;
      lead_pre_reg <= lead_pre_next;
      lead_shift_reg <= lead_shift_next;
      lead_held_reg <= lead_held_next;
      kept_base_reg <= kept_base_next;
      lead_kept_reg <= lead_kept_next;
      bin_pre_reg <= bin_pre_next;
      bin_shift_reg <= bin_shift_next;
      up_moved_reg <= up_moved_next;
      up_reg <= up_next;
    end
  end

  assign work_write = (step_reg != D_IDLE);
  assign done = done_flag;
  assign db_acc_start = acc_start;
  assign db_acc_first = acc_first;
  assign db_conv_start = conv_start;

endmodule

// OFDM training and payload over one transform held in the FFT buffer.
// A sequencer walks the used subcarriers in increasing k and issues one at a
// fixed pace, and each issued subcarrier runs down a fixed-latency pipeline
// keyed by its age. The first training job stores Y1, the second forms H and
// 1/|H|^2 into the context RAM, and a payload job forms rho and |H|^2 on the
// one multiplier and hands them to vrx_ofdm_llr. In capture mode the payload job
// skips |H|^2 and lends the multiplier to the equalized-symbol path instead.
`include "vrx_defs.vh"

module vrx_ofdm #(
    parameter NUM_CHANNELS = 8
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       res_valid,
    // We take only the header and AUX fields of the descriptor
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `VRX_JOB_W-1:0] res_desc,
    // OFDM transforms have at most seven scaled stages, so bit 3 stays clear
    input  wire [ `VRX_FFT_EXP_W-1:0] res_exp,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       res_done,
    output wire                       rd_en,
    output wire [    `VRX_FFT_AW-1:0] rd_addr,
    input  wire [`VRX_FFT_WORD_W-1:0] rd_data,
    output wire                       m_llr_valid,
    input  wire                       m_llr_ready,
    output wire [               63:0] m_llr_data,
    output wire [                7:0] m_llr_keep,
    output wire                       m_llr_last,
    output wire [                2:0] m_llr_ch,
    output wire [                1:0] m_llr_type,
    output wire                       of_valid,
    input  wire                       of_ready,
    output wire [      `VRX_OF_W-1:0] of_record
);

  // Context word: H in [31:0] like an FFT word, 1/|H|^2 above it
  localparam CTX_DEPTH = NUM_CHANNELS * 256;
  localparam CTX_AW = $clog2(CTX_DEPTH);
  localparam CTX_W = 48;
  localparam RECIP_FRAC_W = 11;
  localparam RECIP_EXP_W = 5;
  localparam [CTX_W-1-32:0] RECIP_SATURATED = {{RECIP_EXP_W{1'b0}}, {RECIP_FRAC_W{1'b1}}};

  // Must match the start-to-done latency of vrx_recip
  localparam RECIP_LATENCY = RECIP_FRAC_W + 7;

  localparam BIN_W = 8;
  localparam K_W = 9;
  localparam EXP_W = 3;
  localparam EST_W = 25;
  localparam PIPE_DEPTH = 12;
  localparam TAG_W = BIN_W + 2;
  localparam TAG_LAST = BIN_W + 1;
  localparam TAG_X = BIN_W;
  localparam PACE_W = 5;

  // Issue spacing less one
  localparam [PACE_W-1:0] PACE_PAYLOAD = 5'd5;
  // The capture products run from age 5 to age 13, so subcarriers must be nine cycles apart
  localparam [PACE_W-1:0] PACE_CAPTURE = 5'd8;
  localparam [PACE_W-1:0] PACE_STORE = 5'd0;
  localparam [PACE_W-1:0] PACE_ESTIMATE = RECIP_LATENCY;

  // Pipeline ages
  localparam AT_CAPTURE = 2;
  localparam AT_STORE = 3;
  localparam AT_ALIGN = 3;
  localparam AT_ADD = 4;
  localparam AT_BIAS = 5;
  localparam AT_SHIFT = 6;
  localparam AT_SIGN = 7;
  localparam AT_SQUARE_I = 8;
  localparam AT_SQUARE_Q = 9;
  localparam AT_PRODUCT = 3;
  localparam AT_HOLD_POWER = 5;
  localparam AT_SUM_POWER = 6;
  localparam AT_HOLD_RE = 7;
  localparam AT_SUM_RE = 8;
  localparam AT_HOLD_IM = 9;
  localparam AT_SUM_IM = 10;
  localparam AT_HANDOFF = 11;
  localparam AT_HOLD_SQUARE = 10;
  localparam AT_SUM_SQUARE = 11;
  localparam AT_RECIP = 12;
  localparam AT_EQ_SETUP = 3;
  localparam AT_EQ_RE = 9;
  localparam AT_EQ_IM = 11;

  // Window shift of the equalized symbols: 7 plus the training exponent less the symbol's
  localparam EQ_BASE_W = 4;
  localparam [EQ_BASE_W-1:0] EQ_BASE = 4'd7;

  localparam [1:0] MODE_STORE = 2'd0;
  localparam [1:0] MODE_ESTIMATE = 2'd1;
  localparam [1:0] MODE_PAYLOAD = 2'd2;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;
  localparam [1:0] ST_RECORD = 2'd3;

  // Control state
  reg     [                   1:0] state_reg;
  reg     [                   1:0] state_next;
  reg                              release_wait_reg;
  reg                              done_pulse_reg;
  reg     [                   1:0] mode_reg;
  reg     [               K_W-1:0] k_reg;
  reg     [               K_W-1:0] k_end_reg;
  reg     [             BIN_W-1:0] bin_mask_reg;
  reg     [                   8:0] lfsr_reg;
  reg     [            PACE_W-1:0] pace_reg;
  reg     [            PACE_W-1:0] pace_reload_reg;
  reg                              zero_seen_reg;
  reg     [          PIPE_DEPTH:1] pipe_reg;
  reg     [             TAG_W-1:0] tag_reg           [1:PIPE_DEPTH];

  // Job fields
  reg     [                   2:0] job_ch_reg;
  reg                              job_gen_reg;
  reg     [                   2:0] job_type_reg;
  reg     [                  15:0] job_aux_reg;
  reg                              job_first_big_reg;
  reg     [             EXP_W-1:0] job_spread_reg;
  reg                              job_capture_reg;
  reg     [         EQ_BASE_W-1:0] job_eq_base_reg;

  // Per-channel exponents of Y1 and of H
  reg     [EXP_W*NUM_CHANNELS-1:0] first_exp_reg;
  reg     [EXP_W*NUM_CHANNELS-1:0] train_exp_reg;

  // Shared datapath
  reg     [                  31:0] sample_reg;
  reg     [             CTX_W-1:0] context_reg;
  reg     [                  31:0] hold_reg;
  reg     [                  30:0] power_reg;
  reg     [                  31:0] rho_re_reg;
  reg     [                  31:0] rho_im_reg;
  reg                              zero_hold_reg;
  reg     [                   5:0] eq_shift_reg;
  reg     [      RECIP_FRAC_W-1:0] eq_frac_reg;
  reg                              eq_zero_reg;

  // Channel estimate
  reg     [             EST_W-1:0] align_i_reg;
  reg     [             EST_W-1:0] align_q_reg;
  reg     [                  15:0] small_i_reg;
  reg     [                  15:0] small_q_reg;
  reg     [             EST_W-1:0] sum_i_reg;
  reg     [             EST_W-1:0] sum_q_reg;
  reg     [             EST_W-1:0] biased_i_reg;
  reg     [             EST_W-1:0] biased_q_reg;
  reg     [                  15:0] quotient_i_reg;
  reg     [                  15:0] quotient_q_reg;
  reg     [                  15:0] estimate_i_reg;
  reg     [                  15:0] estimate_q_reg;
  reg     [                  31:0] recip_h_reg;
  reg     [             BIN_W-1:0] recip_bin_reg;
  reg                              recip_last_reg;

  reg     [             EXP_W-1:0] first_exp_sel;
  reg     [             EXP_W-1:0] train_exp_sel;
  reg     [               K_W-1:0] k_first;
  reg     [               K_W-1:0] k_end;
  reg     [             BIN_W-1:0] bin_mask;
  reg     [            PACE_W-1:0] pace_reload;
  reg     [                   1:0] mode_select;
  reg                              capture_select;
  reg     [                  15:0] mult_a;
  reg     [                  15:0] mult_b;
  integer                          c;
  integer                          j;

  wire                             accept;
  wire                             running;
  wire                             mode_store;
  wire                             mode_estimate;
  wire                             mode_payload;
  wire                             is_target;
  wire                             issue;
  wire                             advance;
  wire                             k_at_end;
  wire    [             BIN_W-1:0] k_bin;
  wire    [             TAG_W-1:0] issue_tag;
  wire    [             EXP_W-1:0] res_exp_low;
  wire    [                  15:0] res_aux;
  wire                             llr_room;
  wire                             eq_mult_valid;
  wire    [                  15:0] eq_mult_a;
  wire    [                  15:0] eq_mult_b;
  wire                             llr_burst_done;
  wire    [                   7:0] llr_beats;
  wire                             job_end;
  wire    [                  31:0] mult_p;
  wire    [                  30:0] power_sum;
  wire    [                  15:0] y_i;
  wire    [                  15:0] y_q;
  wire    [                  15:0] h_i;
  wire    [                  15:0] h_q;
  wire    [                  15:0] big_i;
  wire    [                  15:0] big_q;
  wire    [                  15:0] small_i;
  wire    [                  15:0] small_q;
  wire    [             EST_W-1:0] half;
  wire    [                   3:0] halving;
  // The halved sum fits 16 bits, so the bits above are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [             EST_W-1:0] shifted_i;
  wire    [             EST_W-1:0] shifted_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                             recip_start;
  // The bound checker watches busy
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             recip_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                             recip_done;
  wire    [       RECIP_EXP_W-1:0] recip_exp;
  wire    [      RECIP_FRAC_W-1:0] recip_frac;
  wire                             store_write;
  wire                             estimate_write;
  wire                             ctx_write;
  wire                             ctx_en;
  wire                             ctx_we;
  wire    [            CTX_AW-1:0] ctx_addr;
  wire    [             CTX_W-1:0] ctx_wdata;
  wire    [             CTX_W-1:0] ctx_rdata;
  // Channel bits above the context depth stay unused in builds with few channels
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [             BIN_W+2:0] ctx_read_full;
  wire    [             BIN_W+2:0] ctx_write_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign res_exp_low = res_exp[EXP_W-1:0];
  assign res_aux = res_desc[`VRX_JOB_AUX];
  assign accept = (state_reg == ST_IDLE) & res_valid & ~release_wait_reg;
  assign running = (state_reg == ST_RUN);
  assign mode_store = (mode_reg == MODE_STORE);
  assign mode_estimate = (mode_reg == MODE_ESTIMATE);
  assign mode_payload = (mode_reg == MODE_PAYLOAD);

  // Per-channel exponents of the job's channel
  always @* begin
    first_exp_sel = {EXP_W{1'b0}};
    train_exp_sel = {EXP_W{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (res_desc[`VRX_JOB_CH] == c[2:0]) begin
        first_exp_sel = first_exp_reg[c*EXP_W+:EXP_W];
        train_exp_sel = train_exp_reg[c*EXP_W+:EXP_W];
      end
    end
  end

  // Subcarrier range and bin mask of the transform size
  always @* begin
    case (res_desc[`VRX_JOB_LOG2N])
      4'd6: begin
        k_first  = -9'sd24;
        k_end    = 9'd24;
        bin_mask = 8'h3F;
      end
      4'd7: begin
        k_first  = -9'sd48;
        k_end    = 9'd48;
        bin_mask = 8'h7F;
      end
      default: begin
        k_first  = -9'sd96;
        k_end    = 9'd96;
        bin_mask = 8'hFF;
      end
    endcase
  end

  always @* begin
    capture_select = 1'b0;
    if (res_desc[`VRX_JOB_TYPE] == `VRX_TYPE_TRAINING) begin
      if (res_aux[`VRX_AUX_TRAIN_INDEX]) begin
        mode_select = MODE_ESTIMATE;
        pace_reload = PACE_ESTIMATE;
      end else begin
        mode_select = MODE_STORE;
        pace_reload = PACE_STORE;
      end
    end else begin
      mode_select = MODE_PAYLOAD;
      capture_select = res_aux[`VRX_AUX_EQ_CAPTURE];
      pace_reload = capture_select ? PACE_CAPTURE : PACE_PAYLOAD;
    end
  end

  // Sequencer: skip DC, and pilots in payload symbols, one step per cycle
  assign is_target = (k_reg != {K_W{1'b0}}) & ~(mode_payload & (k_reg[2:0] == 3'b100));
  assign issue = running & is_target & (pace_reg == {PACE_W{1'b0}}) & (~mode_payload | llr_room) &
      ~estimate_write;
  assign advance = running & (~is_target | issue);
  assign k_at_end = (k_reg == k_end_reg);
  assign k_bin = k_reg[BIN_W-1:0] & bin_mask_reg;
  assign issue_tag = {k_at_end, lfsr_reg[8], k_bin};

  assign rd_en = issue;
  assign rd_addr = {{(`VRX_FFT_AW - BIN_W) {1'b0}}, k_bin};

  // Job end
  assign store_write = mode_store & pipe_reg[AT_STORE];
  assign estimate_write = mode_estimate & recip_done;
  assign job_end = (store_write & tag_reg[AT_STORE][TAG_LAST]) |
      (estimate_write & recip_last_reg) | (mode_payload & llr_burst_done);

  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:   if (accept) state_next = ST_RUN;
      ST_RUN:    if (issue & k_at_end) state_next = ST_DRAIN;
      ST_DRAIN:  if (job_end) state_next = ST_RECORD;
      ST_RECORD: if (of_ready) state_next = ST_IDLE;
      default:   state_next = ST_IDLE;
    endcase
  end

  // Training exponents need no reset: a channel's second training job writes
  // them before any payload job of that channel reads them
  always @(posedge clk) begin
    if (accept && (mode_select == MODE_ESTIMATE)) begin
      for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
        if (res_desc[`VRX_JOB_CH] == c[2:0]) begin
          train_exp_reg[c*EXP_W+:EXP_W] <= (first_exp_sel >= res_exp_low) ? first_exp_sel :
              res_exp_low;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= ST_IDLE;
      release_wait_reg  <= 1'b0;
      done_pulse_reg    <= 1'b0;
      mode_reg          <= MODE_STORE;
      k_reg             <= {K_W{1'b0}};
      k_end_reg         <= {K_W{1'b0}};
      bin_mask_reg      <= {BIN_W{1'b0}};
      lfsr_reg          <= 9'h1FF;
      pace_reg          <= {PACE_W{1'b0}};
      pace_reload_reg   <= {PACE_W{1'b0}};
      zero_seen_reg     <= 1'b0;
      pipe_reg          <= {PIPE_DEPTH{1'b0}};
      job_ch_reg        <= 3'd0;
      job_gen_reg       <= 1'b0;
      job_type_reg      <= 3'd0;
      job_aux_reg       <= 16'd0;
      job_first_big_reg <= 1'b0;
      job_spread_reg    <= {EXP_W{1'b0}};
      job_capture_reg   <= 1'b0;
      job_eq_base_reg   <= {EQ_BASE_W{1'b0}};
      first_exp_reg     <= {(EXP_W * NUM_CHANNELS) {1'b0}};
    end else begin
      state_reg      <= state_next;
      done_pulse_reg <= pipe_reg[AT_CAPTURE] & tag_reg[AT_CAPTURE][TAG_LAST];

      // A store job ends with its earlier subcarriers still in the older ages, so we clear them here
      if (accept) pipe_reg <= {PIPE_DEPTH{1'b0}};
      else pipe_reg <= {pipe_reg[PIPE_DEPTH-1:1], issue};

      // The buffer stays ours until its valid drops after our done pulse
      if (done_pulse_reg) release_wait_reg <= 1'b1;
      else if (!res_valid) release_wait_reg <= 1'b0;

      if (accept) begin
        mode_reg <= mode_select;
        k_reg <= k_first;
        k_end_reg <= k_end;
        bin_mask_reg <= bin_mask;
        lfsr_reg <= 9'h1FF;
        pace_reg <= {PACE_W{1'b0}};
        pace_reload_reg <= pace_reload;
        zero_seen_reg <= 1'b0;
        job_ch_reg <= res_desc[`VRX_JOB_CH];
        job_gen_reg <= res_desc[`VRX_JOB_GEN];
        job_type_reg <= res_desc[`VRX_JOB_TYPE];
        job_aux_reg <= res_aux;
        job_first_big_reg <= (first_exp_sel >= res_exp_low);
        job_capture_reg <= capture_select;
        job_eq_base_reg <= EQ_BASE + {1'b0, train_exp_sel} - {1'b0, res_exp_low};
        job_spread_reg    <= (first_exp_sel >= res_exp_low) ? first_exp_sel - res_exp_low :
            res_exp_low - first_exp_sel;
        for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
          if (res_desc[`VRX_JOB_CH] == c[2:0]) begin
            if (mode_select == MODE_STORE) first_exp_reg[c*EXP_W+:EXP_W] <= res_exp_low;
          end
        end
      end else begin
        if (advance) k_reg <= k_reg + 1'b1;
        if (issue) begin
          lfsr_reg <= {lfsr_reg[7:0], lfsr_reg[8] ^ lfsr_reg[4]};
          pace_reg <= pace_reload_reg;
        end else if (pace_reg != {PACE_W{1'b0}}) begin
          pace_reg <= pace_reg - 1'b1;
        end
      end

      if (mode_payload & pipe_reg[AT_HANDOFF] & zero_hold_reg) zero_seen_reg <= 1'b1;
      if (recip_start & (power_reg == 31'd0)) zero_seen_reg <= 1'b1;
    end
  end

  // Tags follow the issue pipeline
  always @(posedge clk) begin
    tag_reg[1] <= issue_tag;
    for (j = 2; j <= PIPE_DEPTH; j = j + 1) tag_reg[j] <= tag_reg[j-1];
  end

  assign res_done = done_pulse_reg;

  // Capture Y from the buffer and the context word of the same bin
  always @(posedge clk) begin
    if (pipe_reg[AT_CAPTURE]) begin
      sample_reg  <= rd_data;
      context_reg <= ctx_rdata;
    end
  end

  assign y_i = sample_reg[15:0];
  assign y_q = sample_reg[31:16];
  assign h_i = context_reg[15:0];
  assign h_q = context_reg[31:16];

  // Multiplier operands: six products per payload subcarrier, two per estimate. In capture
  // mode the two squares give way to the two equalized-symbol products.
  always @* begin
    mult_a = 16'd0;
    mult_b = 16'd0;
    if (mode_payload) begin
      if (eq_mult_valid) begin
        mult_a = eq_mult_a;
        mult_b = eq_mult_b;
      end else if (pipe_reg[AT_PRODUCT] & ~job_capture_reg) begin
        mult_a = h_i;
        mult_b = h_i;
      end else if (pipe_reg[AT_PRODUCT+1] & ~job_capture_reg) begin
        mult_a = h_q;
        mult_b = h_q;
      end else if (pipe_reg[AT_PRODUCT+2]) begin
        mult_a = y_i;
        mult_b = h_i;
      end else if (pipe_reg[AT_PRODUCT+3]) begin
        mult_a = y_q;
        mult_b = h_q;
      end else if (pipe_reg[AT_PRODUCT+4]) begin
        mult_a = y_q;
        mult_b = h_i;
      end else if (pipe_reg[AT_PRODUCT+5]) begin
        mult_a = y_i;
        mult_b = h_q;
      end
    end else if (mode_estimate) begin
      if (pipe_reg[AT_SQUARE_I]) begin
        mult_a = estimate_i_reg;
        mult_b = estimate_i_reg;
      end else if (pipe_reg[AT_SQUARE_Q]) begin
        mult_a = estimate_q_reg;
        mult_b = estimate_q_reg;
      end
    end
  end

  vrx_mult #(
      .A_W(16),
      .B_W(16)
  ) u_mult (
      .clk  (clk),
      .in_a (mult_a),
      .in_b (mult_b),
      .out_p(mult_p)
  );

  // Both squares are below 2^30, so their sum fits 31 bits
  assign power_sum = {1'b0, hold_reg[29:0]} + {1'b0, mult_p[29:0]};

  // Products: |H|^2, then rho = Y conj(H)
  always @(posedge clk) begin
    if (mode_payload) begin
      if (pipe_reg[AT_HOLD_POWER] | pipe_reg[AT_HOLD_RE] | pipe_reg[AT_HOLD_IM]) hold_reg <= mult_p;
      if (pipe_reg[AT_SUM_POWER]) power_reg <= power_sum;
      if (pipe_reg[AT_SUM_RE]) rho_re_reg <= hold_reg + mult_p;
      if (pipe_reg[AT_SUM_IM]) rho_im_reg <= hold_reg - mult_p;
      if (pipe_reg[AT_SUM_RE]) zero_hold_reg <= (context_reg[CTX_W-1:32] == RECIP_SATURATED);
      if (pipe_reg[AT_EQ_SETUP]) begin
        eq_shift_reg <= {1'b0, context_reg[CTX_W-1-:RECIP_EXP_W]} + {2'd0, job_eq_base_reg};
        eq_frac_reg  <= context_reg[32+:RECIP_FRAC_W];
        eq_zero_reg  <= (context_reg[CTX_W-1:32] == RECIP_SATURATED);
      end
    end else if (mode_estimate) begin
      if (pipe_reg[AT_HOLD_SQUARE]) hold_reg <= mult_p;
      if (pipe_reg[AT_SUM_SQUARE]) power_reg <= power_sum;
    end
  end

  // Estimate: bring Y1 and Y2 to the larger exponent, halve with rounding, apply X
  assign big_i = job_first_big_reg ? h_i : y_i;
  assign big_q = job_first_big_reg ? h_q : y_q;
  assign small_i = job_first_big_reg ? y_i : h_i;
  assign small_q = job_first_big_reg ? y_q : h_q;
  assign half = {{(EST_W - 1) {1'b0}}, 1'b1} << job_spread_reg;
  assign halving = {1'b0, job_spread_reg} + 4'd1;
  assign shifted_i = $signed(biased_i_reg) >>> halving;
  assign shifted_q = $signed(biased_q_reg) >>> halving;

  always @(posedge clk) begin
    if (mode_estimate) begin
      if (pipe_reg[AT_ALIGN]) begin
        align_i_reg <= {{(EST_W - 16) {big_i[15]}}, big_i} << job_spread_reg;
        align_q_reg <= {{(EST_W - 16) {big_q[15]}}, big_q} << job_spread_reg;
        small_i_reg <= small_i;
        small_q_reg <= small_q;
      end
      if (pipe_reg[AT_ADD]) begin
        sum_i_reg <= align_i_reg + {{(EST_W - 16) {small_i_reg[15]}}, small_i_reg};
        sum_q_reg <= align_q_reg + {{(EST_W - 16) {small_q_reg[15]}}, small_q_reg};
      end
      if (pipe_reg[AT_BIAS]) begin
        biased_i_reg <= sum_i_reg + half - {{(EST_W - 1) {1'b0}}, sum_i_reg[EST_W-1]};
        biased_q_reg <= sum_q_reg + half - {{(EST_W - 1) {1'b0}}, sum_q_reg[EST_W-1]};
      end
      if (pipe_reg[AT_SHIFT]) begin
        quotient_i_reg <= (shifted_i[15:0] == 16'h8000) ? 16'h8001 : shifted_i[15:0];
        quotient_q_reg <= (shifted_q[15:0] == 16'h8000) ? 16'h8001 : shifted_q[15:0];
      end
      if (pipe_reg[AT_SIGN]) begin
        estimate_i_reg <= tag_reg[AT_SIGN][TAG_X] ? 16'd0 - quotient_i_reg : quotient_i_reg;
        estimate_q_reg <= tag_reg[AT_SIGN][TAG_X] ? 16'd0 - quotient_q_reg : quotient_q_reg;
      end
      if (recip_start) begin
        recip_h_reg    <= {estimate_q_reg, estimate_i_reg};
        recip_bin_reg  <= tag_reg[AT_RECIP][BIN_W-1:0];
        recip_last_reg <= tag_reg[AT_RECIP][TAG_LAST];
      end
    end
  end

  assign recip_start = mode_estimate & pipe_reg[AT_RECIP];

  vrx_recip #(
      .IN_W  (31),
      .FRAC_W(RECIP_FRAC_W),
      .EXP_W (RECIP_EXP_W)
  ) u_recip (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (recip_start),
      .din       (power_reg),
      .busy      (recip_busy),
      .done      (recip_done),
      .recip_exp (recip_exp),
      .recip_frac(recip_frac)
  );

  // Context RAM: one word per channel and bin
  assign ctx_write = store_write | estimate_write;
  assign ctx_en = ctx_write | (issue & ~mode_store);
  assign ctx_we = ctx_write;
  assign ctx_read_full = {job_ch_reg, k_bin};
  assign ctx_write_full = {job_ch_reg, mode_store ? tag_reg[AT_STORE][BIN_W-1:0] : recip_bin_reg};
  assign ctx_addr = ctx_write ? ctx_write_full[CTX_AW-1:0] : ctx_read_full[CTX_AW-1:0];
  assign ctx_wdata = mode_store ? {{(CTX_W - 32) {1'b0}}, sample_reg} :
      {recip_exp, recip_frac, recip_h_reg};

  vrx_ram_sp #(
      .DEPTH(CTX_DEPTH),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .clk  (clk),
      .en   (ctx_en),
      .we   (ctx_we),
      .addr (ctx_addr),
      .wdata(ctx_wdata),
      .rdata(ctx_rdata)
  );

  // LLRs or equalized symbols
  vrx_ofdm_llr u_llr (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_start    (accept),
      .job_mod      (res_aux[`VRX_AUX_MOD]),
      .job_llr_shift(res_aux[`VRX_AUX_LLR_SHIFT]),
      .job_exp      (res_exp_low),
      .job_train_exp(train_exp_sel),
      .reserve      (issue & mode_payload),
      .room         (llr_room),
      .in_valid     (mode_payload & ~job_capture_reg & pipe_reg[AT_HANDOFF]),
      .in_rho_re    (rho_re_reg),
      .in_rho_im    (rho_im_reg),
      .in_power     (power_reg),
      .in_last      (tag_reg[AT_HANDOFF][TAG_LAST]),
      .job_capture  (capture_select),
      .eq_valid     (mode_payload & job_capture_reg & (pipe_reg[AT_EQ_RE] | pipe_reg[AT_EQ_IM])),
      .eq_imag      (pipe_reg[AT_EQ_IM]),
      .eq_last      (tag_reg[AT_EQ_IM][TAG_LAST]),
      .eq_rho       (pipe_reg[AT_EQ_IM] ? rho_im_reg : rho_re_reg),
      .eq_shift     (eq_shift_reg),
      .eq_frac      (eq_frac_reg),
      .eq_zero      (eq_zero_reg),
      .eq_mult_valid(eq_mult_valid),
      .eq_mult_a    (eq_mult_a),
      .eq_mult_b    (eq_mult_b),
      .eq_mult_p    (mult_p[28:0]),
      .m_llr_valid  (m_llr_valid),
      .m_llr_ready  (m_llr_ready),
      .m_llr_data   (m_llr_data),
      .m_llr_keep   (m_llr_keep),
      .m_llr_last   (m_llr_last),
      .burst_done   (llr_burst_done),
      .burst_beats  (llr_beats)
  );

  assign m_llr_ch = job_ch_reg;
  assign m_llr_type = job_capture_reg ? `VRX_BURST_EQ : `VRX_BURST_LLR;

  // Symbol record, sent after the burst has left
  assign of_valid = (state_reg == ST_RECORD);
  assign of_record = {llr_beats, zero_seen_reg, job_aux_reg, job_type_reg, job_gen_reg, job_ch_reg};

endmodule

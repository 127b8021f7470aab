// OFDM training and payload over one transform held in the FFT buffer. A sequencer walks the used
// subcarriers in increasing k and issues one at a fixed pace, and each issued subcarrier runs down
// a fixed-latency pipeline keyed by its age. An even training job (TRAIN_INDEX 0 or 2) stores Y1,
// and the odd one after it forms H and 1/|H|^2 over it in the context RAM and sums Y2 conj(Y1) for
// the residual frequency offset of its record. A payload job walks its pilots three times for
// the tracking angles and then rotates rho = Y conj(H) of each data subcarrier before handing it
// with |H|^2 to vrx_ofdm_llr. In capture mode the payload job skips |H|^2 and lends the multiplier to
// the equalized-symbol path instead.
`include "vrx_defs.vh"

module vrx_ofdm #(
    parameter NUM_CHANNELS = 8
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         res_valid,
    // We take only the header and AUX fields of the descriptor
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `VRX_JOB_W-1:0] res_desc,
    // OFDM transforms have at most seven scaled stages, so bit 3 stays clear
    input  wire [   `VRX_FFT_EXP_W-1:0] res_exp,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         res_done,
    output wire                         rd_en,
    output wire [      `VRX_FFT_AW-1:0] rd_addr,
    input  wire [  `VRX_FFT_WORD_W-1:0] rd_data,
    output wire                         m_llr_valid,
    input  wire                         m_llr_ready,
    output wire [                 63:0] m_llr_data,
    output wire [                  7:0] m_llr_keep,
    output wire                         m_llr_last,
    output wire [                  2:0] m_llr_ch,
    output wire [                  1:0] m_llr_type,
    output wire                         of_valid,
    input  wire                         of_ready,
    output wire [        `VRX_OF_W-1:0] of_record,
    input  wire                         peak_recip_req,
    input  wire [  `VRX_RECIP_IN_W-1:0] peak_recip_value,
    output wire                         peak_recip_ack,
    output wire                         peak_recip_done,
    output wire [ `VRX_RECIP_EXP_W-1:0] peak_recip_exp,
    output wire [`VRX_RECIP_FRAC_W-1:0] peak_recip_frac
);

  // Context word: H in [31:0] like an FFT word, 1/|H|^2 above it
  localparam CTX_DEPTH = NUM_CHANNELS * 256;
  localparam CTX_AW = $clog2(CTX_DEPTH);
  localparam CTX_W = 48;
  localparam BIN_W = 8;
  localparam RECIP_FRAC_W = `VRX_RECIP_FRAC_W;
  localparam RECIP_EXP_W = `VRX_RECIP_EXP_W;
  localparam RECIP_TAG_W = 32 + BIN_W + 1;
  localparam [CTX_W-1-32:0] RECIP_SATURATED = {{RECIP_EXP_W{1'b0}}, {RECIP_FRAC_W{1'b1}}};

  // Must match the start-to-done latency of vrx_recip
  localparam RECIP_LATENCY = RECIP_FRAC_W + 7;

  localparam K_W = 9;
  localparam EXP_W = 3;
  localparam PIPE_DEPTH = 22;
  localparam TAG_DEPTH = 12;
  localparam TAG_W = BIN_W + 2;
  localparam TAG_LAST = BIN_W + 1;
  localparam TAG_X = BIN_W;
  localparam PACE_W = 6;
  localparam [K_W-1:0] PILOT_STEP = 9'd8;
  localparam [K_W-1:0] PILOT_OFFSET = 9'd4;

  // Issue spacing less one. Y and H are held from age 2 to the last product at age 8, so
  // pilots are six cycles apart. Data subcarriers and the pilots of the third pass follow the
  // CORDIC, which takes a rotation every 25 cycles. In capture mode the equalized-symbol
  // products end at age 48, after the rotation, so the next subcarrier's products may start at
  // age 5 of a 44-cycle spacing.
  localparam [PACE_W-1:0] PACE_DATA = 6'd24;
  localparam [PACE_W-1:0] PACE_CAPTURE = 6'd43;
  localparam [PACE_W-1:0] PACE_PILOT_SUM = 6'd5;
  localparam [PACE_W-1:0] PACE_PILOT_PAIR = 6'd7;
  localparam [PACE_W-1:0] PACE_PILOT_ROTATE = 6'd24;
  localparam [PACE_W-1:0] PACE_STORE = 6'd0;
  localparam [PACE_W-1:0] PACE_ESTIMATE = RECIP_LATENCY;

  // Pipeline ages
  localparam AT_CAPTURE = 2;
  localparam AT_STORE = 3;
  localparam AT_ALIGN = 3;
  // rho and |H|^2 from vrx_ofdm_products are complete at age 11
  localparam AT_ROTATE = 11;
  localparam AT_RECIP = 12;
  localparam AT_EQ_SETUP = 3;
  localparam AT_FINE_START = 10;

  // Window shift of the equalized symbols: 7 plus the training exponent less the symbol's
  localparam EQ_BASE_W = 4;
  localparam [EQ_BASE_W-1:0] EQ_BASE = 4'd7;

  localparam [1:0] MODE_STORE = 2'd0;
  localparam [1:0] MODE_ESTIMATE = 2'd1;
  localparam [1:0] MODE_PAYLOAD = 2'd2;

  // Passes of a payload job
  localparam [2:0] PASS_SUM = 3'd0;
  localparam [2:0] PASS_PAIR = 3'd1;
  localparam [2:0] PASS_SLOPE = 3'd2;
  localparam [2:0] PASS_COMMON = 3'd3;
  localparam [2:0] PASS_DATA = 3'd4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_SETTLE = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_RECORD = 3'd4;

  // Control state
  reg     [                   2:0] state_reg;
  reg     [                   2:0] state_next;
  reg     [                   2:0] pass_reg;
  reg                              release_wait_reg;
  reg                              done_pulse_reg;
  reg     [                   1:0] mode_reg;
  reg     [               K_W-1:0] k_reg;
  reg     [               K_W-1:0] k_end_reg;
  reg     [               K_W-1:0] k_edge_reg;
  reg     [             BIN_W-1:0] bin_mask_reg;
  reg     [                   8:0] lfsr_reg;
  reg     [            PACE_W-1:0] pace_reg;
  reg     [            PACE_W-1:0] pace_reload_reg;
  reg                              zero_seen_reg;
  reg     [          PIPE_DEPTH:1] pipe_reg;
  reg     [             TAG_W-1:0] tag_reg           [1:TAG_DEPTH];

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
  reg     [                   5:0] eq_shift_reg;
  reg     [      RECIP_FRAC_W-1:0] eq_frac_reg;
  reg                              eq_zero_reg;

  reg     [             EXP_W-1:0] first_exp_sel;
  reg     [             EXP_W-1:0] train_exp_sel;
  reg     [               K_W-1:0] k_edge;
  reg     [             BIN_W-1:0] bin_mask;
  reg     [            PACE_W-1:0] pace_reload;
  reg     [                   1:0] mode_select;
  reg                              capture_select;
  integer                          c;
  integer                          j;

  wire                             accept;
  wire                             running;
  wire                             mode_store;
  wire                             mode_estimate;
  wire                             mode_payload;
  wire                             pilot_pass;
  wire                             data_pass;
  wire                             pipe_empty;
  wire                             pair_begin;
  wire                             slope_begin;
  wire                             common_begin;
  wire                             data_begin;
  wire                             slope_ready;
  wire                             angles_ready;
  wire    [               K_W-1:0] k_step;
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
  wire    [                  30:0] power;
  wire    [                  31:0] rho_re;
  wire    [                  31:0] rho_im;
  wire    [                  15:0] estimate_i;
  wire    [                  15:0] estimate_q;
  wire                             recip_request;
  wire                             recip_pending;
  wire                             recip_done;
  wire    [       RECIP_TAG_W-1:0] recip_tag;
  wire    [       RECIP_TAG_W-1:0] recip_done_tag;
  wire    [       RECIP_EXP_W-1:0] recip_exp;
  wire    [      RECIP_FRAC_W-1:0] recip_frac;
  wire                             pair_mult_valid;
  wire    [                  15:0] pair_mult_a;
  wire    [                  15:0] pair_mult_b;
  wire                             rotated_valid;
  wire                             rotated_imag;
  wire    [                  31:0] rotated_re;
  wire    [                  31:0] rotated_im;
  wire    [                  30:0] rotated_power;
  wire                             rotated_last;
  wire                             fine_busy;
  wire    [                  15:0] fine;
  wire    [                  15:0] drift;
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
  assign pilot_pass = mode_payload & (pass_reg != PASS_SLOPE) & (pass_reg != PASS_DATA);
  assign data_pass = mode_payload & (pass_reg == PASS_DATA);
  assign pipe_empty = ~|pipe_reg;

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

  // Band edge 3M/8 and bin mask of the transform size
  always @* begin
    case (res_desc[`VRX_JOB_LOG2N])
      4'd6: begin
        k_edge   = 9'd24;
        bin_mask = 8'h3F;
      end
      4'd7: begin
        k_edge   = 9'd48;
        bin_mask = 8'h7F;
      end
      default: begin
        k_edge   = 9'd96;
        bin_mask = 8'hFF;
      end
    endcase
  end

  always @* begin
    capture_select = 1'b0;
    if (res_desc[`VRX_JOB_TYPE] == `VRX_TYPE_TRAINING) begin
      if (res_aux[`VRX_AUX_TRAIN_ODD]) begin
        mode_select = MODE_ESTIMATE;
        pace_reload = PACE_ESTIMATE;
      end else begin
        mode_select = MODE_STORE;
        pace_reload = PACE_STORE;
      end
    end else begin
      mode_select = MODE_PAYLOAD;
      capture_select = res_aux[`VRX_AUX_EQ_CAPTURE];
      pace_reload = PACE_PILOT_SUM;
    end
  end

  // Sequencer: one step per cycle, skipping DC and, in the data pass, the pilots. The pilot
  // passes step from pilot to pilot. An estimate subcarrier waits until the one before it
  // holds the reciprocal, because the request has room for one.
  assign is_target = pilot_pass | ((k_reg != {K_W{1'b0}}) & ~(data_pass & (k_reg[2:0] == 3'b100)));
  assign issue = running & is_target & (pace_reg == {PACE_W{1'b0}}) & (~data_pass | llr_room) &
      ~estimate_write & ~(mode_estimate & recip_pending);
  assign advance = running & (~is_target | issue);
  assign k_step = pilot_pass ? PILOT_STEP : {{(K_W - 1) {1'b0}}, 1'b1};
  assign k_at_end = (k_reg == k_end_reg);
  assign k_bin = k_reg[BIN_W-1:0] & bin_mask_reg;
  assign issue_tag = {k_at_end, lfsr_reg[8], k_bin};

  assign rd_en = issue;
  assign rd_addr = {{(`VRX_FFT_AW - BIN_W) {1'b0}}, k_bin};

  // Job end
  assign store_write = mode_store & pipe_reg[AT_STORE];
  assign estimate_write = mode_estimate & recip_done;
  assign job_end = (store_write & tag_reg[AT_STORE][TAG_LAST]) |
      (estimate_write & recip_done_tag[RECIP_TAG_W-1]) | (mode_payload & llr_burst_done);

  // Between passes: the second pilot pass starts once the first has drained, S goes to the
  // CORDIC once the second has, the third starts when alpha is known, and the data pass when
  // theta is
  assign pair_begin = (state_reg == ST_SETTLE) & (pass_reg == PASS_SUM) & pipe_empty;
  assign slope_begin = (state_reg == ST_SETTLE) & (pass_reg == PASS_PAIR) & pipe_empty;
  assign common_begin = (state_reg == ST_SETTLE) & (pass_reg == PASS_SLOPE) & slope_ready;
  assign data_begin = (state_reg == ST_SETTLE) & (pass_reg == PASS_COMMON) & angles_ready;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:   if (accept) state_next = ST_RUN;
      ST_RUN:    if (issue & k_at_end) state_next = pilot_pass ? ST_SETTLE : ST_DRAIN;
      ST_SETTLE: if (pair_begin | common_begin | data_begin) state_next = ST_RUN;
      ST_DRAIN:  if (job_end) state_next = ST_RECORD;
      ST_RECORD: if (of_valid & of_ready) state_next = ST_IDLE;
      default:   state_next = ST_IDLE;
    endcase
  end

  // Training exponents need no reset: a channel's odd training job writes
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
      pass_reg          <= PASS_SUM;
      k_reg             <= {K_W{1'b0}};
      k_end_reg         <= {K_W{1'b0}};
      k_edge_reg        <= {K_W{1'b0}};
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
      done_pulse_reg <= pipe_reg[AT_CAPTURE] & tag_reg[AT_CAPTURE][TAG_LAST] & ~pilot_pass;

      // A store job ends with its earlier subcarriers still in the older ages, so we clear them here
      if (accept) pipe_reg <= {PIPE_DEPTH{1'b0}};
      else pipe_reg <= {pipe_reg[PIPE_DEPTH-1:1], issue};

      // The buffer stays ours until its valid drops after our done pulse
      if (done_pulse_reg) release_wait_reg <= 1'b1;
      else if (!res_valid) release_wait_reg <= 1'b0;

      if (accept) begin
        mode_reg   <= mode_select;
        pass_reg   <= PASS_SUM;
        k_edge_reg <= k_edge;
        if (mode_select == MODE_PAYLOAD) begin
          k_reg <= PILOT_OFFSET - k_edge;
          k_end_reg <= k_edge - PILOT_OFFSET;
        end else begin
          k_reg <= {K_W{1'b0}} - k_edge;
          k_end_reg <= k_edge;
        end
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
      end else if (pair_begin) begin
        pass_reg <= PASS_PAIR;
        k_reg <= PILOT_OFFSET - k_edge_reg;
        pace_reload_reg <= PACE_PILOT_PAIR;
      end else if (slope_begin) begin
        pass_reg <= PASS_SLOPE;
      end else if (common_begin) begin
        pass_reg <= PASS_COMMON;
        k_reg <= PILOT_OFFSET - k_edge_reg;
        pace_reload_reg <= PACE_PILOT_ROTATE;
      end else if (data_begin) begin
        pass_reg <= PASS_DATA;
        k_reg <= {K_W{1'b0}} - k_edge_reg;
        k_end_reg <= k_edge_reg;
        pace_reload_reg <= job_capture_reg ? PACE_CAPTURE : PACE_DATA;
      end else begin
        if (advance) k_reg <= k_reg + k_step;
        if (issue) begin
          lfsr_reg <= {lfsr_reg[7:0], lfsr_reg[8] ^ lfsr_reg[4]};
          pace_reg <= pace_reload_reg;
        end else if (pace_reg != {PACE_W{1'b0}}) begin
          pace_reg <= pace_reg - 1'b1;
        end
      end

      if (data_pass & pipe_reg[AT_EQ_SETUP] & (context_reg[CTX_W-1:32] == RECIP_SATURATED))
        zero_seen_reg <= 1'b1;
      if (recip_request & (power == 31'd0)) zero_seen_reg <= 1'b1;
    end
  end

  // Tags follow the issue pipeline
  always @(posedge clk) begin
    tag_reg[1] <= issue_tag;
    for (j = 2; j <= TAG_DEPTH; j = j + 1) tag_reg[j] <= tag_reg[j-1];
  end

  assign res_done = done_pulse_reg;

  // Capture Y from the buffer and the context word of the same bin
  always @(posedge clk) begin
    if (pipe_reg[AT_CAPTURE]) begin
      sample_reg  <= rd_data;
      context_reg <= ctx_rdata;
    end
  end

  // Multiplier and products
  vrx_ofdm_products #(
      .PIPE_DEPTH(PIPE_DEPTH)
  ) u_products (
      .clk            (clk),
      .mode_payload   (mode_payload),
      .mode_estimate  (mode_estimate),
      .squares        (data_pass & ~job_capture_reg),
      .ages           (pipe_reg),
      .sample         (sample_reg),
      .channel        (context_reg[31:0]),
      .estimate_i     (estimate_i),
      .estimate_q     (estimate_q),
      .eq_mult_valid  (eq_mult_valid),
      .eq_mult_a      (eq_mult_a),
      .eq_mult_b      (eq_mult_b),
      .pair_mult_valid(pair_mult_valid),
      .pair_mult_a    (pair_mult_a),
      .pair_mult_b    (pair_mult_b),
      .mult_p         (mult_p),
      .power          (power),
      .rho_re         (rho_re),
      .rho_im         (rho_im)
  );

  // Equalized-symbol setup from the stored reciprocal
  always @(posedge clk) begin
    if (mode_payload & pipe_reg[AT_EQ_SETUP]) begin
      eq_shift_reg <= {1'b0, context_reg[CTX_W-1-:RECIP_EXP_W]} + {2'd0, job_eq_base_reg};
      eq_frac_reg  <= context_reg[32+:RECIP_FRAC_W];
      eq_zero_reg  <= (context_reg[CTX_W-1:32] == RECIP_SATURATED);
    end
  end

  // Channel estimate: Y1 is in the context word, Y2 in the sample
  vrx_ofdm_estimate u_estimate (
      .clk          (clk),
      .job_first_big(job_first_big_reg),
      .job_spread   (job_spread_reg),
      .steps        (mode_estimate ? pipe_reg[AT_ALIGN+4:AT_ALIGN] : 5'd0),
      .negative     (tag_reg[AT_ALIGN+4][TAG_X]),
      .first        (context_reg[31:0]),
      .second       (sample_reg),
      .estimate_i   (estimate_i),
      .estimate_q   (estimate_q)
  );

  // Shared reciprocal: H, bin and last flag come back with the result
  assign recip_request = mode_estimate & pipe_reg[AT_RECIP];
  assign recip_tag = {
    tag_reg[AT_RECIP][TAG_LAST], tag_reg[AT_RECIP][BIN_W-1:0], estimate_q, estimate_i
  };

  vrx_ofdm_recip #(
      .TAG_W(RECIP_TAG_W)
  ) u_recip (
      .clk          (clk),
      .rst_n        (rst_n),
      .ofdm_request (recip_request),
      .ofdm_value   (power),
      .ofdm_tag     (recip_tag),
      .ofdm_pending (recip_pending),
      .ofdm_done    (recip_done),
      .ofdm_done_tag(recip_done_tag),
      .peak_request (peak_recip_req),
      .peak_value   (peak_recip_value),
      .peak_ack     (peak_recip_ack),
      .peak_done    (peak_recip_done),
      .recip_exp    (recip_exp),
      .recip_frac   (recip_frac)
  );

  assign peak_recip_exp  = recip_exp;
  assign peak_recip_frac = recip_frac;

  // Pilot tracking and rotation
  vrx_ofdm_track #(
      .PIPE_DEPTH(PIPE_DEPTH)
  ) u_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_start      (accept),
      .job_log2n      (res_desc[`VRX_JOB_LOG2N]),
      .pass_sum       (mode_payload & (pass_reg == PASS_SUM)),
      .pass_pair      (mode_payload & (pass_reg == PASS_PAIR)),
      .pass_common    (mode_payload & (pass_reg == PASS_COMMON)),
      .pass_data      (data_pass),
      .pass_fine      (mode_estimate),
      .ages           (pipe_reg),
      .rho_re         (rho_re),
      .rho_im         (rho_im),
      .power          (power),
      .last           (tag_reg[AT_ROTATE][TAG_LAST]),
      .fine_last      (tag_reg[AT_FINE_START][TAG_LAST]),
      .pair_begin     (pair_begin),
      .slope_begin    (slope_begin),
      .slope_ready    (slope_ready),
      .angles_ready   (angles_ready),
      .advance        (advance),
      .issue          (issue),
      .pair_mult_valid(pair_mult_valid),
      .pair_mult_a    (pair_mult_a),
      .pair_mult_b    (pair_mult_b),
      .mult_p         (mult_p),
      .rotated_valid  (rotated_valid),
      .rotated_imag   (rotated_imag),
      .rotated_re     (rotated_re),
      .rotated_im     (rotated_im),
      .rotated_power  (rotated_power),
      .rotated_last   (rotated_last),
      .fine_busy      (fine_busy),
      .fine           (fine),
      .drift          (drift)
  );

  // Context RAM: one word per channel and bin
  assign ctx_write = store_write | estimate_write;
  assign ctx_en = ctx_write | (issue & ~mode_store);
  assign ctx_we = ctx_write;
  assign ctx_read_full = {job_ch_reg, k_bin};
  assign ctx_write_full = {
    job_ch_reg, mode_store ? tag_reg[AT_STORE][BIN_W-1:0] : recip_done_tag[32+:BIN_W]
  };
  assign ctx_addr = ctx_write ? ctx_write_full[CTX_AW-1:0] : ctx_read_full[CTX_AW-1:0];
  assign ctx_wdata = mode_store ? {{(CTX_W - 32) {1'b0}}, sample_reg} :
      {recip_exp, recip_frac, recip_done_tag[31:0]};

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
      .reserve      (issue & data_pass),
      .room         (llr_room),
      .in_valid     (data_pass & ~job_capture_reg & rotated_valid),
      .in_rho_re    (rotated_re),
      .in_rho_im    (rotated_im),
      .in_power     (rotated_power),
      .in_last      (rotated_last),
      .job_capture  (capture_select),
      .eq_valid     (data_pass & job_capture_reg & (rotated_valid | rotated_imag)),
      .eq_imag      (rotated_imag),
      .eq_last      (rotated_last),
      .eq_rho       (rotated_imag ? rotated_im : rotated_re),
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

  // Symbol record, sent after the burst has left and, in an estimate job, after psi. The
  // CORDIC gives psi at age 42 of the last subcarrier and its reciprocal ends at age 31 or
  // later, so an estimate record usually waits here for psi.
  assign of_valid = (state_reg == ST_RECORD) & ~fine_busy;
  assign of_record = {
    mode_payload ? drift : 16'd0,
    mode_estimate ? fine : 16'd0,
    llr_beats,
    zero_seen_reg,
    job_aux_reg,
    job_type_reg,
    job_gen_reg,
    job_ch_reg
  };

endmodule

// Peak search over one CSS transform held in the FFT buffer. We read every bin once and
// square it on our one multiplier for the peak bin k, its neighbours, the total and the
// PAR test, while vrx_peak_early maps the earliest path and vrx_peak_group forms the
// group sums of a header window. Then we read X[k+2u] to X[k+30u] and X[k-2u] to
// X[k-30u] once more, one a cycle (u = -1 for a down-dechirp, +1 otherwise), release the
// buffer, and vrx_peak_path finds OTHER, the leading offset l and the power centroid from
// their windowed magnitudes. vrx_peak_frac takes the fraction on the leading bin k + l u.
`include "vrx_defs.vh"

module vrx_peak #(
    parameter NUM_CHANNELS = 8
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         res_valid,
    // We take only the header fields and PAIR of the descriptor
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `VRX_JOB_W-1:0] res_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `VRX_FFT_EXP_W-1:0] res_exp,
    output wire                         res_done,
    output wire                         rd_en,
    output wire [      `VRX_FFT_AW-1:0] rd_addr,
    input  wire [  `VRX_FFT_WORD_W-1:0] rd_data,
    input  wire [  12*NUM_CHANNELS-1:0] cfg_par_thr,
    output wire                         pk_valid,
    input  wire                         pk_ready,
    output wire [        `VRX_PK_W-1:0] pk_record,
    output wire                         recip_req,
    output wire [  `VRX_RECIP_IN_W-1:0] recip_value,
    input  wire                         recip_ack,
    input  wire                         recip_done,
    input  wire [ `VRX_RECIP_EXP_W-1:0] recip_exp,
    input  wire [`VRX_RECIP_FRAC_W-1:0] recip_frac
);

  localparam BIN_W = `VRX_FFT_AW + 1;
  localparam WORD_W = `VRX_FFT_WORD_W;
  localparam POWER_W = `VRX_POWER_W;
  localparam TOTAL_W = `VRX_TOTAL_W;
  localparam THR_W = 12;
  localparam FRAC_W = `VRX_PK_FRAC_W;
  localparam EARLY_W = `VRX_PK_EARLY_W;
  localparam MANT_W = 17;
  localparam MULT_A_W = 18;
  localparam MULT_B_W = 18;
  localparam FRAC_MULT_B_W = 16;
  localparam FRAC_PRODUCT_W = MULT_A_W + FRAC_MULT_B_W;
  // The PAR product of a 17-bit mantissa and a 12-bit threshold
  localparam PRODUCT_W = 34;
  localparam FULL_PRODUCT_W = MULT_A_W + MULT_B_W;
  localparam WIDE_W = 64;
  localparam LOW_W = 22;
  localparam HIGH_W = TOTAL_W - LOW_W;
  localparam AW = `VRX_FFT_AW;
  // FRAC in 2^-10 bin: the leading offset above the estimate of vrx_peak_frac
  localparam BIN_POINT = 10;
  localparam ESTIMATE_W = BIN_POINT + 1;
  localparam OFFSET_W = FRAC_W - BIN_POINT;
  // The estimate limited to C -+ 1/8 with C up to 3 bins from k
  localparam CENTROID_W = 13;
  localparam LIMITED_W = CENTROID_W + 1;
  localparam signed [LIMITED_W-1:0] CENTROID_SLACK = 14'sd128;
  // The words captured are bins 0 to L - 1, then the 58 bins read once more, the last
  // of them word L + 57. Read 30 turns to X[k-2u].
  localparam LEAD_W = 5;
  localparam READS_W = 6;
  localparam [BIN_W-1:0] LEAD_LAST = 57;
  localparam [READS_W-1:0] LEAD_READS = 6'd58;
  // Reads left, counting the one issued, when X[k+30u] is read
  localparam [READS_W-1:0] TURN_COUNT = 6'd30;
  localparam GROUP_W = `VRX_PK_GROUP_W;
  localparam OTHER_W = `VRX_PK_OTHER_W;
  localparam PAIR_W = `VRX_AUX_PAIR_W;
  localparam LEVEL_W = 17;
  localparam SUM3_W = POWER_W + 2;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_READ = 4'd1;
  localparam [3:0] ST_DRAIN = 4'd2;
  localparam [3:0] ST_FIX = 4'd3;
  localparam [3:0] ST_TRIM = 4'd4;
  localparam [3:0] ST_ROUND = 4'd5;
  localparam [3:0] ST_MULT = 4'd6;
  localparam [3:0] ST_SHIFT = 4'd7;
  localparam [3:0] ST_COMPARE = 4'd8;
  localparam [3:0] ST_DECIDE = 4'd9;
  localparam [3:0] ST_FRAC = 4'd10;
  localparam [3:0] ST_SEND = 4'd11;
  localparam [3:0] ST_EARLY = 4'd12;
  localparam [3:0] ST_LEAD = 4'd13;

  // Control state
  reg         [               3:0] state_reg;
  reg         [               3:0] state_next;
  reg         [         BIN_W-1:0] read_addr_reg;
  reg         [         BIN_W-1:0] read_addr_next;
  reg                              read_phase_reg;
  reg                              read_phase_next;
  reg         [         BIN_W-1:0] capture_count_reg;
  reg         [         BIN_W-1:0] capture_count_next;
  reg         [         BIN_W-1:0] bin_a_reg;
  reg         [         BIN_W-1:0] bin_a_next;
  reg         [         BIN_W-1:0] bin_b_reg;
  reg         [         BIN_W-1:0] bin_b_next;
  reg         [               1:0] wait_count_reg;
  reg         [               1:0] wait_count_next;
  reg                              done_pulse_reg;
  reg                              done_pulse_next;
  reg                              pk_valid_reg;
  reg                              pk_valid_next;
  reg         [       READS_W-1:0] lead_count_reg;
  reg         [       READS_W-1:0] lead_count_next;

  // Valid pipeline of the power stream
  reg                              read_d1_reg;
  reg                              read_d2_reg;
  reg                              sample_valid_reg;
  reg                              square_q_reg;
  reg                              product_i_reg;
  reg                              product_q_reg;
  reg                              power_valid_reg;
  reg                              stage_b_valid_reg;
  reg                              lead_d1_reg;
  reg                              lead_d2_reg;
  reg                              far_valid_reg;

  // Job fields
  reg         [               2:0] job_ch_reg;
  reg                              job_gen_reg;
  reg         [               2:0] job_type_reg;
  reg         [               1:0] job_mode_reg;
  reg         [               3:0] job_log2n_reg;
  reg         [`VRX_FFT_EXP_W-1:0] job_exp_reg;
  reg         [         THR_W-1:0] job_thr_reg;
  reg         [         BIN_W-1:0] job_last_reg;
  reg         [         BIN_W-1:0] job_release_reg;
  reg         [        PAIR_W-1:0] job_pair_reg;

  // Power datapath
  reg         [              15:0] sample_i_reg;
  reg         [              15:0] sample_q_reg;
  reg         [       POWER_W-1:0] square_i_reg;
  reg         [       POWER_W-1:0] power_reg;
  reg         [       POWER_W-1:0] power_b_reg;
  reg                              greater_reg;
  reg         [         LOW_W-1:0] total_low_reg;
  reg                              total_carry_reg;
  reg         [ POWER_W-LOW_W-1:0] power_high_reg;
  reg         [        HIGH_W-1:0] total_high_reg;

  // Peak tracking
  reg         [       POWER_W-1:0] peak_power_reg;
  reg         [       POWER_W-1:0] peak_power_next;
  reg         [   `VRX_FFT_AW-1:0] peak_bin_reg;
  reg         [   `VRX_FFT_AW-1:0] peak_bin_next;
  reg         [       POWER_W-1:0] left_power_reg;
  reg         [       POWER_W-1:0] left_power_next;
  reg         [       POWER_W-1:0] right_power_reg;
  reg         [       POWER_W-1:0] right_power_next;
  reg                              right_pending_reg;
  reg                              right_pending_next;
  reg         [       POWER_W-1:0] first_power_reg;
  reg         [       POWER_W-1:0] first_power_next;
  reg         [       POWER_W-1:0] last_power_reg;
  reg         [       POWER_W-1:0] last_power_next;

  // Complex bins beside the power stream
  reg         [        WORD_W-1:0] bin_square_reg;
  reg         [        WORD_W-1:0] bin_product_reg;
  reg         [        WORD_W-1:0] bin_b_word_reg;
  reg         [        WORD_W-1:0] peak_word_reg;
  reg         [        WORD_W-1:0] peak_word_next;
  reg         [        WORD_W-1:0] left_word_reg;
  reg         [        WORD_W-1:0] left_word_next;
  reg         [        WORD_W-1:0] right_word_reg;
  reg         [        WORD_W-1:0] right_word_next;
  reg         [        WORD_W-1:0] first_word_reg;
  reg         [        WORD_W-1:0] first_word_next;
  reg         [        WORD_W-1:0] last_word_reg;
  reg         [        WORD_W-1:0] last_word_next;
  // The last bin read once more
  reg         [        WORD_W-1:0] far_word_reg;

  // PAR test
  reg         [               5:0] total_msb_reg;
  reg         [          MANT_W:0] trim_reg;
  reg         [               5:0] scale_reg;
  reg         [        MANT_W-1:0] mant_reg;
  reg         [     PRODUCT_W-1:0] product_reg;
  reg         [        WIDE_W-1:0] lhs_reg;
  reg         [        WIDE_W-1:0] rhs_reg;
  reg                              high_greater_reg;
  reg                              high_equal_reg;
  reg                              low_greater_reg;
  reg                              par_reg;
  reg         [        SUM3_W-1:0] sum3_reg;
  reg         [       TOTAL_W-1:0] rest_reg;
  reg         [     `VRX_PK_W-1:0] record_reg;
  reg         [     `VRX_PK_W-1:0] record_next;

  wire        [       TOTAL_W-1:0] total;
  // Bits above the kept 18 are zero, because we shift the leading one down to bit 17
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [       TOTAL_W-1:0] total_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                             rd_issue;
  wire                             capture_last;
  wire                             record_free;
  wire        [      MULT_A_W-1:0] mult_a;
  wire        [      MULT_B_W-1:0] mult_b;
  // Every product fits 34 bits, so the top two are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [FULL_PRODUCT_W-1:0] mult_p;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [      MULT_A_W-1:0] frac_mult_a;
  wire        [ FRAC_MULT_B_W-1:0] frac_mult_b;
  wire                             frac_start;
  wire                             frac_done;
  wire        [    ESTIMATE_W-1:0] estimate;
  wire                             early_start;
  wire                             early_down;
  wire                             early_done;
  wire        [       EARLY_W-1:0] early;
  wire                             lead_done;
  wire        [        LEAD_W-1:0] lead;
  wire                             lead_on;
  wire        [       GROUP_W-1:0] group;
  wire                             reread_first;
  wire                             level_valid;
  wire        [       LEVEL_W-1:0] level;
  wire                             capture;
  wire                             path_issue;
  wire        [       LEVEL_W-1:0] path_operand;
  wire                             path_done;
  wire        [       OTHER_W-1:0] other;
  wire                             limit;
  wire        [    CENTROID_W-1:0] centroid;
  wire signed [     LIMITED_W-1:0] estimate_wide;
  wire signed [     LIMITED_W-1:0] centroid_low;
  wire signed [     LIMITED_W-1:0] centroid_high;
  reg signed  [     LIMITED_W-1:0] limited;
  // Leading path: the reads, the bins around the leading bin, and l u
  wire                             lead_issue;
  wire        [            AW-1:0] lead_step;
  wire                             lead_load;
  wire        [      3*WORD_W-1:0] lead_words;
  wire        [      OFFSET_W-1:0] lead_offset;
  // PAIR is the only part of AUX that a CSS job carries
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [              15:0] res_aux;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [          MANT_W:0] rounded;
  reg         [         THR_W-1:0] thr_select;
  reg         [               5:0] msb_index;
  integer                          c;
  integer                          b;

  assign total = {total_high_reg, total_low_reg};
  assign total_shifted = total >> (total_msb_reg - MANT_W);
  assign rd_issue = (state_reg == ST_READ) & ~read_phase_reg;
  assign lead_issue = (lead_count_reg != {READS_W{1'b0}});
  assign rd_en = rd_issue | lead_issue;
  assign rd_addr = read_addr_reg[`VRX_FFT_AW-1:0];
  assign capture_last = lead_d2_reg & (capture_count_reg == job_release_reg);
  assign record_free = ~pk_valid_reg | pk_ready;
  assign res_done = done_pulse_reg;
  assign pk_valid = pk_valid_reg;
  assign pk_record = record_reg;
  assign frac_start = (state_reg == ST_LEAD) & lead_done;
  assign reread_first = lead_d2_reg & (capture_count_reg == job_last_reg + 1'b1);
  assign early_start = (state_reg == ST_IDLE) & res_valid;
  assign early_down = (job_mode_reg == `VRX_MODE_DOWN);
  assign lead_step = early_down ? {AW{1'b1}} : {{(AW - 1) {1'b0}}, 1'b1};
  // Search windows keep l = 0, because a partial chirp or a chirp boundary near
  // the middle of their unaligned window can spread a single path past the test
  assign lead_on = (job_type_reg != `VRX_TYPE_SEARCH) & (job_mode_reg != `VRX_MODE_ROTATE);
  assign res_aux = res_desc[`VRX_JOB_AUX];
  assign lead_load = (state_reg == ST_LEAD) & lead_done & (lead != {LEAD_W{1'b0}});

  // Threshold of the job's channel
  always @* begin
    thr_select = {THR_W{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (res_desc[`VRX_JOB_CH] == c[2:0]) thr_select = cfg_par_thr[c*THR_W+:THR_W];
    end
  end

  // Leading one of the total
  always @* begin
    msb_index = 6'd0;
    for (b = 0; b < TOTAL_W; b = b + 1) begin
      if (total[b]) msb_index = b[5:0];
    end
  end

  // Control
  always @* begin
    state_next = state_reg;
    read_addr_next = read_addr_reg;
    read_phase_next = read_phase_reg;
    wait_count_next = wait_count_reg;
    pk_valid_next = pk_valid_reg & ~pk_ready;
    done_pulse_next = capture_last;
    lead_count_next = lead_count_reg;

    // Bins read once more, one a cycle, then the buffer is released. After X[k+30u]
    // the reads turn to X[k-2u].
    if (lead_issue) begin
      lead_count_next = lead_count_reg - 1'b1;
      if (lead_count_reg == TURN_COUNT)
        read_addr_next = {1'b0, (peak_bin_reg - {lead_step[AW-2:0], 1'b0}) & job_last_reg[AW-1:0]};
      else if (lead_count_reg > TURN_COUNT)
        read_addr_next = {1'b0, (read_addr_reg[AW-1:0] + lead_step) & job_last_reg[AW-1:0]};
      else read_addr_next = {1'b0, (read_addr_reg[AW-1:0] - lead_step) & job_last_reg[AW-1:0]};
    end

    case (state_reg)
      ST_IDLE: begin
        if (res_valid) begin
          state_next = ST_READ;
          read_addr_next = {BIN_W{1'b0}};
          read_phase_next = 1'b0;
        end
      end
      ST_READ: begin
        read_phase_next = ~read_phase_reg;
        if (rd_issue) begin
          read_addr_next = read_addr_reg + 1'b1;
          if (read_addr_reg == job_last_reg) state_next = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (~read_d1_reg & ~read_d2_reg & ~sample_valid_reg & ~square_q_reg & ~product_i_reg &
            ~product_q_reg & ~power_valid_reg & ~stage_b_valid_reg) begin
          state_next = ST_FIX;
          // The peak bin k is final, so X[k+2u] is read first
          lead_count_next = LEAD_READS;
          read_addr_next = {
            1'b0, (peak_bin_reg + {lead_step[AW-2:0], 1'b0}) & job_last_reg[AW-1:0]
          };
        end
      end
      ST_FIX: state_next = ST_TRIM;
      ST_TRIM: state_next = ST_ROUND;
      ST_ROUND: begin
        state_next = ST_MULT;
        wait_count_next = 2'd0;
      end
      ST_MULT: begin
        wait_count_next = wait_count_reg + 1'b1;
        if (wait_count_reg == 2'd2) state_next = ST_SHIFT;
      end
      ST_SHIFT: state_next = ST_COMPARE;
      ST_COMPARE: state_next = ST_DECIDE;
      ST_DECIDE: state_next = ST_LEAD;
      ST_LEAD: if (lead_done) state_next = ST_FRAC;
      ST_FRAC: if (frac_done) state_next = (early_done && path_done) ? ST_SEND : ST_EARLY;
      ST_EARLY: if (early_done && path_done) state_next = ST_SEND;
      ST_SEND: begin
        if (record_free) begin
          state_next = ST_IDLE;
          pk_valid_next = 1'b1;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      read_addr_reg <= {BIN_W{1'b0}};
      read_phase_reg <= 1'b0;
      wait_count_reg <= 2'd0;
      pk_valid_reg <= 1'b0;
      done_pulse_reg <= 1'b0;
      lead_count_reg <= {READS_W{1'b0}};
    end else begin
      state_reg <= state_next;
      read_addr_reg <= read_addr_next;
      read_phase_reg <= read_phase_next;
      wait_count_reg <= wait_count_next;
      pk_valid_reg <= pk_valid_next;
      done_pulse_reg <= done_pulse_next;
      lead_count_reg <= lead_count_next;
    end
  end

  // Job capture
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && res_valid) begin
      job_ch_reg <= res_desc[`VRX_JOB_CH];
      job_gen_reg <= res_desc[`VRX_JOB_GEN];
      job_type_reg <= res_desc[`VRX_JOB_TYPE];
      job_mode_reg <= res_desc[`VRX_JOB_MODE];
      job_log2n_reg <= res_desc[`VRX_JOB_LOG2N];
      job_exp_reg <= res_exp;
      job_thr_reg <= thr_select;
      job_last_reg <= ({{(BIN_W - 1) {1'b0}}, 1'b1} << res_desc[`VRX_JOB_LOG2N]) - 1'b1;
      job_release_reg <= ({{(BIN_W - 1) {1'b0}}, 1'b1} << res_desc[`VRX_JOB_LOG2N]) + LEAD_LAST;
      job_pair_reg <= res_aux[`VRX_AUX_PAIR];
    end
  end

  // Valid pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      read_d1_reg <= 1'b0;
      read_d2_reg <= 1'b0;
      sample_valid_reg <= 1'b0;
      square_q_reg <= 1'b0;
      product_i_reg <= 1'b0;
      product_q_reg <= 1'b0;
      power_valid_reg <= 1'b0;
      stage_b_valid_reg <= 1'b0;
      lead_d1_reg <= 1'b0;
      lead_d2_reg <= 1'b0;
      far_valid_reg <= 1'b0;
    end else begin
      read_d1_reg <= rd_issue;
      read_d2_reg <= read_d1_reg;
      sample_valid_reg <= read_d2_reg;
      square_q_reg <= sample_valid_reg;
      product_i_reg <= square_q_reg;
      product_q_reg <= product_i_reg;
      power_valid_reg <= product_q_reg;
      stage_b_valid_reg <= power_valid_reg;
      lead_d1_reg <= lead_issue;
      lead_d2_reg <= lead_d1_reg;
      far_valid_reg <= lead_d2_reg;
    end
  end

  // Bin counters. Every captured word counts, the bins and then the bins read once more.
  always @* begin
    capture_count_next = capture_count_reg;
    bin_a_next = bin_a_reg;
    bin_b_next = bin_b_reg;
    if (state_reg == ST_IDLE) begin
      capture_count_next = {BIN_W{1'b0}};
      bin_a_next = {BIN_W{1'b0}};
      bin_b_next = {BIN_W{1'b0}};
    end else begin
      if (read_d2_reg | lead_d2_reg) capture_count_next = capture_count_reg + 1'b1;
      if (power_valid_reg) bin_a_next = bin_a_reg + 1'b1;
      if (stage_b_valid_reg) bin_b_next = bin_b_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_count_reg <= {BIN_W{1'b0}};
      bin_a_reg <= {BIN_W{1'b0}};
      bin_b_reg <= {BIN_W{1'b0}};
    end else begin
      capture_count_reg <= capture_count_next;
      bin_a_reg <= bin_a_next;
      bin_b_reg <= bin_b_next;
    end
  end

  // Squares, the PAR product, the path squares and the fraction on the one multiplier.
  // The PAR product is taken from its first cycle in ST_MULT, so the path squares of
  // V_0 onwards may follow it at once.
  assign mult_a = path_issue ? {{(MULT_A_W - LEVEL_W) {1'b0}}, path_operand} :
      (state_reg == ST_FRAC) ? frac_mult_a :
      (state_reg == ST_MULT) ? {{(MULT_A_W - MANT_W) {1'b0}}, mant_reg} :
      square_q_reg ? {{(MULT_A_W - 16) {sample_q_reg[15]}}, sample_q_reg} :
      {{(MULT_A_W - 16) {sample_i_reg[15]}}, sample_i_reg};
  assign mult_b = path_issue ? {{(MULT_B_W - LEVEL_W) {1'b0}}, path_operand} :
      (state_reg == ST_FRAC) ? {{(MULT_B_W - FRAC_MULT_B_W) {frac_mult_b[FRAC_MULT_B_W-1]}}, frac_mult_b} :
      (state_reg == ST_MULT) ? {{(MULT_B_W - THR_W) {1'b0}}, job_thr_reg} :
      square_q_reg ? {{(MULT_B_W - 16) {sample_q_reg[15]}}, sample_q_reg} :
      {{(MULT_B_W - 16) {sample_i_reg[15]}}, sample_i_reg};

  vrx_mult #(
      .A_W(MULT_A_W),
      .B_W(MULT_B_W)
  ) u_mult (
      .clk  (clk),
      .in_a (mult_a),
      .in_b (mult_b),
      .out_p(mult_p)
  );

  // Power per bin, and the bins read once more
  always @(posedge clk) begin
    if (read_d2_reg) begin
      sample_i_reg <= rd_data[15:0];
      sample_q_reg <= rd_data[31:16];
    end
    if (lead_d2_reg) far_word_reg <= rd_data;
    if (product_i_reg) square_i_reg <= mult_p[POWER_W-1:0];
    if (product_q_reg) power_reg <= square_i_reg + mult_p[POWER_W-1:0];
  end

  // Complex bin delayed to stage B
  always @(posedge clk) begin
    if (square_q_reg) bin_square_reg <= {sample_q_reg, sample_i_reg};
    if (product_q_reg) bin_product_reg <= bin_square_reg;
    if (power_valid_reg) bin_b_word_reg <= bin_product_reg;
  end

  // Stage A: compare and low half of the total
  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      total_low_reg   <= {LOW_W{1'b0}};
      total_carry_reg <= 1'b0;
    end else if (power_valid_reg) begin
      {total_carry_reg, total_low_reg} <= {1'b0, total_low_reg} + {1'b0, power_reg[LOW_W-1:0]};
    end
    if (power_valid_reg) begin
      greater_reg <= (bin_a_reg == {BIN_W{1'b0}}) | (power_reg > peak_power_reg);
      power_b_reg <= power_reg;
      power_high_reg <= power_reg[POWER_W-1:LOW_W];
    end
  end

  // Stage B: high half of the total
  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      total_high_reg <= {HIGH_W{1'b0}};
    end else if (stage_b_valid_reg) begin
      total_high_reg <= total_high_reg + {{(HIGH_W - POWER_W + LOW_W) {1'b0}}, power_high_reg} +
          {{(HIGH_W - 1) {1'b0}}, total_carry_reg};
    end
  end

  // Stage B: peak and neighbours
  always @* begin
    peak_power_next = peak_power_reg;
    peak_bin_next = peak_bin_reg;
    left_power_next = left_power_reg;
    right_power_next = right_power_reg;
    right_pending_next = right_pending_reg;
    first_power_next = first_power_reg;
    last_power_next = last_power_reg;
    peak_word_next = peak_word_reg;
    left_word_next = left_word_reg;
    right_word_next = right_word_reg;
    first_word_next = first_word_reg;
    last_word_next = last_word_reg;

    if (stage_b_valid_reg) begin
      if (greater_reg) begin
        peak_power_next = power_b_reg;
        peak_bin_next = bin_b_reg[`VRX_FFT_AW-1:0];
        left_power_next = last_power_reg;
        right_pending_next = 1'b1;
        peak_word_next = bin_b_word_reg;
        left_word_next = last_word_reg;
      end else if (right_pending_reg) begin
        right_power_next = power_b_reg;
        right_pending_next = 1'b0;
        right_word_next = bin_b_word_reg;
      end
      if (bin_b_reg == {BIN_W{1'b0}}) begin
        first_power_next = power_b_reg;
        first_word_next  = bin_b_word_reg;
      end
      last_power_next = power_b_reg;
      last_word_next  = bin_b_word_reg;
    end

    // Wrap at bin 0 and bin L-1
    if (state_reg == ST_FIX) begin
      if (peak_bin_reg == {`VRX_FFT_AW{1'b0}}) begin
        left_power_next = last_power_reg;
        left_word_next  = last_word_reg;
      end
      if (right_pending_reg) begin
        right_power_next   = first_power_reg;
        right_pending_next = 1'b0;
        right_word_next    = first_word_reg;
      end
    end

    // The fraction is taken on X[q-1], X[q], X[q+1] of the leading bin q = k + l u
    if (lead_load && early_down) {right_word_next, peak_word_next, left_word_next} = lead_words;
    if (lead_load && !early_down) {left_word_next, peak_word_next, right_word_next} = lead_words;
  end

  always @(posedge clk) begin
    peak_power_reg <= peak_power_next;
    peak_bin_reg <= peak_bin_next;
    left_power_reg <= left_power_next;
    right_power_reg <= right_power_next;
    right_pending_reg <= right_pending_next;
    first_power_reg <= first_power_next;
    last_power_reg <= last_power_next;
    peak_word_reg <= peak_word_next;
    left_word_reg <= left_word_next;
    right_word_reg <= right_word_next;
    first_word_reg <= first_word_next;
    last_word_reg <= last_word_next;
  end

  // Fractional estimate
  vrx_peak_frac #(
      .MULT_A_W(MULT_A_W),
      .MULT_B_W(FRAC_MULT_B_W),
      .FRAC_W  (ESTIMATE_W)
  ) u_frac (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (frac_start),
      .log2n      (job_log2n_reg),
      .left       (left_word_reg),
      .peak       (peak_word_reg),
      .right      (right_word_reg),
      .mult_a     (frac_mult_a),
      .mult_b     (frac_mult_b),
      .mult_p     (mult_p[FRAC_PRODUCT_W-1:0]),
      .recip_req  (recip_req),
      .recip_value(recip_value),
      .recip_ack  (recip_ack),
      .recip_done (recip_done),
      .recip_exp  (recip_exp),
      .recip_frac (recip_frac),
      .done       (frac_done),
      .frac       (estimate)
  );

  // Earliest-path map
  vrx_peak_early u_early (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (early_start),
      .down        (early_down),
      .last        (job_last_reg),
      .word_valid  (stage_b_valid_reg),
      .word        (bin_b_word_reg),
      .previous    (last_word_reg),
      .first       (first_word_reg),
      .bin         (bin_b_reg),
      .peak_move   (greater_reg),
      .peak_words  ({left_word_reg, peak_word_reg, right_word_reg}),
      .reread_first(reread_first),
      .far_valid   (far_valid_reg),
      .far_word    (far_word_reg),
      .done        (early_done),
      .early       (early),
      .level_valid (level_valid),
      .level_out   (level),
      .lead_capture(capture),
      .lead        (lead),
      .lead_words  (lead_words)
  );

  // Path tests on the bins read once more
  vrx_peak_path u_path (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (early_start),
      .pair        (job_pair_reg),
      .lead_on     (lead_on),
      .down        (early_down),
      .log2n       (job_log2n_reg),
      .rest        (rest_reg),
      .level_valid (level_valid),
      .level       (level),
      .mult_issue  (path_issue),
      .mult_operand(path_operand),
      .mult_p      (mult_p[2*LEVEL_W-1:0]),
      .capture     (capture),
      .lead_done   (lead_done),
      .lead        (lead),
      .other       (other),
      .limit       (limit),
      .centroid    (centroid),
      .done        (path_done)
  );

  // Group sums. GROUP is final a few cycles after the last bin, long before the fraction
  // that the record waits for.
  vrx_peak_group u_group (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (early_start),
      .pair       (res_aux[`VRX_AUX_PAIR]),
      .power_valid(power_valid_reg),
      .power      (power_reg),
      .bin        (bin_a_reg),
      .last       (job_last_reg),
      .group      (group)
  );

  // PAR test
  assign rounded = {1'b0, trim_reg[MANT_W:1]} + {{MANT_W{1'b0}}, trim_reg[0]};

  always @(posedge clk) begin
    if (state_reg == ST_FIX) begin
      total_msb_reg <= msb_index;
      lhs_reg <= {{(WIDE_W - POWER_W) {1'b0}}, peak_power_reg} << ({1'b0, job_log2n_reg} + 5'd4);
    end

    // T' = TOTAL - P_PEAK - P_LEFT - P_RIGHT for the significance test of OTHER
    if (state_reg == ST_TRIM) begin
      sum3_reg <= {2'b00, peak_power_reg} + {2'b00, left_power_reg} + {2'b00, right_power_reg};
    end
    if (state_reg == ST_ROUND) rest_reg <= total - {{(TOTAL_W - SUM3_W) {1'b0}}, sum3_reg};

    // Keep 17 bits and the rounding bit
    if (state_reg == ST_TRIM) begin
      if (total_msb_reg > MANT_W - 1) begin
        trim_reg  <= total_shifted[MANT_W:0];
        scale_reg <= total_msb_reg - (MANT_W - 1);
      end else begin
        trim_reg  <= {total[MANT_W-1:0], 1'b0};
        scale_reg <= 6'd0;
      end
    end

    // A carry out of the rounding renormalises to 2^16
    if (state_reg == ST_ROUND) begin
      if (rounded[MANT_W]) begin
        mant_reg  <= {1'b1, {(MANT_W - 1) {1'b0}}};
        scale_reg <= scale_reg + 1'b1;
      end else begin
        mant_reg <= rounded[MANT_W-1:0];
      end
    end

    if (state_reg == ST_MULT && wait_count_reg == 2'd2) product_reg <= mult_p[PRODUCT_W-1:0];

    if (state_reg == ST_SHIFT) begin
      rhs_reg <= {{(WIDE_W - PRODUCT_W) {1'b0}}, product_reg} << scale_reg;
    end

    if (state_reg == ST_COMPARE) begin
      high_greater_reg <= lhs_reg[WIDE_W-1:WIDE_W/2] > rhs_reg[WIDE_W-1:WIDE_W/2];
      high_equal_reg   <= lhs_reg[WIDE_W-1:WIDE_W/2] == rhs_reg[WIDE_W-1:WIDE_W/2];
      low_greater_reg  <= lhs_reg[WIDE_W/2-1:0] > rhs_reg[WIDE_W/2-1:0];
    end

    if (state_reg == ST_DECIDE) par_reg <= high_greater_reg | (high_equal_reg & low_greater_reg);
  end

  // Record. FRAC is l u plus the estimate on the leading bin, which the centroid limits
  // to within 1/8 bin when l = 0 without a pair.
  assign lead_offset   = early_down ? -{1'b0, lead} : {1'b0, lead};
  assign estimate_wide = {{(LIMITED_W - ESTIMATE_W) {estimate[ESTIMATE_W-1]}}, estimate};
  assign centroid_low  = {centroid[CENTROID_W-1], centroid} - CENTROID_SLACK;
  assign centroid_high = {centroid[CENTROID_W-1], centroid} + CENTROID_SLACK;

  always @* begin
    limited = estimate_wide;
    if (limit && limited < centroid_low) limited = centroid_low;
    if (limit && limited > centroid_high) limited = centroid_high;
  end

  always @* begin
    record_next = {`VRX_PK_W{1'b0}};
    record_next[`VRX_PK_CH] = job_ch_reg;
    record_next[`VRX_PK_GEN] = job_gen_reg;
    record_next[`VRX_PK_TYPE] = job_type_reg;
    record_next[`VRX_PK_MODE] = job_mode_reg;
    record_next[`VRX_PK_LOG2N] = job_log2n_reg;
    record_next[`VRX_PK_EXP] = job_exp_reg;
    record_next[`VRX_PK_BIN] = peak_bin_reg;
    record_next[`VRX_PK_PAR] = par_reg;
    record_next[`VRX_PK_P_PEAK] = peak_power_reg;
    record_next[`VRX_PK_P_LEFT] = left_power_reg;
    record_next[`VRX_PK_P_RIGHT] = right_power_reg;
    record_next[`VRX_PK_TOTAL] = total;
    record_next[`VRX_PK_FRAC] = {lead_offset, {BIN_POINT{1'b0}}} +
        {{(FRAC_W - LIMITED_W) {limited[LIMITED_W-1]}}, limited};
    record_next[`VRX_PK_OTHER] = other;
    if (early_down) record_next[`VRX_PK_EARLY] = early;
    if (job_type_reg == `VRX_TYPE_HEADER) record_next[`VRX_PK_GROUP] = group;
  end

  always @(posedge clk) begin
    if (state_reg == ST_SEND && record_free) record_reg <= record_next;
  end

endmodule

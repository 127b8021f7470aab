// Pilot tracking of one payload symbol. The first pilot pass finds the shift that leaves every
// component of c = Y conj(H) at most 2^14 in magnitude. The second shifts and rounds every c,
// multiplies it by the conjugate of the previous pilot's on the unit's multiplier and sums S,
// whose angle is 8 alpha. The third rotates every shifted c by -k alpha on the CORDIC and sums C,
// whose angle is theta, and the data pass then rotates each data product by -(theta + k alpha).
// An odd training job sums Z = Y2 conj(Y1) in the registers of S, and the CORDIC gives
// psi = arg Z after its last subcarrier.
module vrx_ofdm_track #(
    parameter PIPE_DEPTH = 22
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                job_start,
    // Transform sizes of 64 to 256 points differ in the two low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         3:0] job_log2n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                pass_sum,
    input  wire                pass_pair,
    input  wire                pass_common,
    input  wire                pass_data,
    input  wire                pass_fine,
    input  wire [PIPE_DEPTH:1] ages,
    input  wire [        31:0] rho_re,
    input  wire [        31:0] rho_im,
    input  wire [        30:0] power,
    input  wire                last,
    input  wire                fine_last,
    input  wire                pair_begin,
    input  wire                slope_begin,
    output wire                slope_ready,
    output wire                angles_ready,
    input  wire                advance,
    input  wire                issue,
    output wire                pair_mult_valid,
    output wire [        15:0] pair_mult_a,
    output wire [        15:0] pair_mult_b,
    input  wire [        31:0] mult_p,
    output wire                rotated_valid,
    output wire                rotated_imag,
    output wire [        31:0] rotated_re,
    output wire [        31:0] rotated_im,
    output wire [        30:0] rotated_power,
    output wire                rotated_last,
    output wire                fine_busy,
    output wire [        15:0] fine,
    output wire [        15:0] drift
);

  localparam SUM_W = 38;
  localparam RHO_W = 32;
  localparam PILOT_W = 16;
  localparam PILOT_SCALE_W = 8;
  localparam SHIFT_W = 5;
  localparam LEAD_W = 6;
  localparam ANGLE_W = 24;
  localparam FINE_W = 16;
  localparam PHASE_W = ANGLE_W + 3;
  localparam [ANGLE_W-1:0] FINE_HALF = 24'd128;
  localparam [LEAD_W-1:0] PILOT_BITS = 6'd14;

  // Ages of a pilot, counted from its issue like those of vrx_ofdm
  localparam AT_PILOT_RE = 9;
  localparam AT_PILOT_IM = 11;
  localparam AT_ROUND_RE = 9;
  localparam AT_SHIFT_RE = 10;
  localparam AT_ROUND_IM = 11;
  localparam AT_SHIFT_IM = 12;
  localparam AT_LATCH = 16;
  localparam AT_PAIR = 17;
  localparam AT_PAIR_SUM = 19;
  localparam AT_ROTATE = 11;
  localparam AT_PILOT_ROTATE = 13;

  // Ages of an estimate subcarrier: Re and Im of Y2 conj(Y1), and the CORDIC start after the last
  localparam AT_FINE_RE = 7;
  localparam AT_FINE_IM = 9;
  localparam AT_FINE_START = 10;

  // Sums of the pilot passes
  reg     [  SUM_W-1:0] common_re_reg;
  reg     [  SUM_W-1:0] common_im_reg;
  reg     [  RHO_W-1:0] magnitude_reg;
  reg     [SHIFT_W-1:0] shift_reg;
  reg     [  RHO_W-1:0] half_reg;
  reg     [  RHO_W-1:0] biased_reg;
  reg     [PILOT_W-1:0] pilot_re_reg;
  reg     [PILOT_W-1:0] pilot_im_reg;
  reg     [PILOT_W-1:0] newer_re_reg;
  reg     [PILOT_W-1:0] newer_im_reg;
  reg     [PILOT_W-1:0] older_re_reg;
  reg     [PILOT_W-1:0] older_im_reg;
  reg                   have_newer_reg;
  reg                   have_older_reg;
  reg     [  SUM_W-1:0] slope_re_reg;
  reg     [  SUM_W-1:0] slope_im_reg;

  // Frequency and timing estimates for the record
  reg                   fine_wait_reg;
  reg     [ FINE_W-1:0] fine_reg;
  reg     [ FINE_W-1:0] drift_reg;

  // Angles
  reg                   theta_wait_reg;
  reg                   slope_wait_reg;
  reg     [        1:0] pilot_count_reg;
  reg                   pilot_last_reg;
  reg                   pilot_final_reg;
  reg                   theta_begin_reg;
  reg                   alpha_load_reg;
  reg                   pilot_load_reg;
  reg                   slope_ready_reg;
  reg                   phase_load_reg;
  reg                   angles_ready_reg;
  reg     [ANGLE_W-1:0] theta_reg;
  reg     [ANGLE_W-1:0] alpha_reg;
  reg     [        1:0] edge_shift_reg;
  reg     [PHASE_W-1:0] edge_phase_reg;
  reg     [  ANGLE_W:0] drift_biased_reg;
  reg     [PHASE_W-1:0] phase_reg;
  reg     [ANGLE_W-1:0] angle_reg;

  // Products waiting for their rotation
  reg     [       31:0] queue_reg          [0:1];
  reg                   write_select_reg;
  reg                   read_select_reg;
  reg                   rotated_valid_reg;
  reg     [        2:1] imag_delay_reg;
  reg     [       30:0] rotated_power_reg;
  reg                   rotated_last_reg;

  reg     [ LEAD_W-1:0] lead;
  reg                   cordic_vector;
  reg     [  SUM_W-1:0] cordic_x;
  reg     [  SUM_W-1:0] cordic_y;
  reg     [PHASE_W-1:0] edge_phase;
  integer               bit_index;

  wire    [  RHO_W-1:0] rho_magnitude;
  wire    [ LEAD_W-1:0] shift_next;
  wire    [  RHO_W-1:0] rho_select;
  // The shifted pilot fits 16 bits by the choice of the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  RHO_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [  SUM_W-1:0] product_wide;
  wire    [  SUM_W-1:0] fine_term;
  wire                  fine_start;
  wire    [        3:0] drift_shift;
  wire    [  ANGLE_W:0] drift_half;
  wire    [  ANGLE_W:0] drift_biased;
  // tau is within M/16 samples, so the bits above the field are sign copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  ANGLE_W:0] drift_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [PHASE_W-1:0] alpha_wide;
  // The CORDIC takes the rounded phase in 2^-24 turn
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [PHASE_W-1:0] angle_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  rotate_start;
  wire                  pilot_rotate_start;
  wire                  pilot_done;
  wire                  cordic_start;
  wire                  cordic_done;
  wire                  rotation_done;
  // Rotated products keep the magnitude of the input, so 32 bits hold them
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  SUM_W-1:0] cordic_out_x;
  wire    [  SUM_W-1:0] cordic_out_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [ANGLE_W-1:0] cordic_angle;
  // psi goes into the record in 2^-16 turn
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ANGLE_W-1:0] fine_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  // First pass: the largest magnitude, ones' complement like the CORDIC's own
  assign rho_select = ages[AT_PILOT_IM] ? rho_im : rho_re;
  assign rho_magnitude = rho_select ^ {RHO_W{rho_select[RHO_W-1]}};

  always @(posedge clk) begin
    if (job_start) magnitude_reg <= {RHO_W{1'b0}};
    else if (pass_sum & (ages[AT_PILOT_RE] | ages[AT_PILOT_IM]))
      magnitude_reg <= magnitude_reg | rho_magnitude;
  end

  always @* begin
    lead = {LEAD_W{1'b0}};
    for (bit_index = 0; bit_index < RHO_W; bit_index = bit_index + 1) begin
      if (magnitude_reg[bit_index]) lead = bit_index[LEAD_W-1:0] + 1'b1;
    end
  end

  assign shift_next = (lead > PILOT_BITS) ? lead - PILOT_BITS : {LEAD_W{1'b0}};

  always @(posedge clk) begin
    if (pair_begin) begin
      shift_reg <= shift_next[SHIFT_W-1:0];
      half_reg  <= {{(RHO_W - 1) {1'b0}}, (shift_next != {LEAD_W{1'b0}})} << (shift_next - 1'b1);
    end
  end

  // Second and third passes: round each c to 16 bits, and keep it and the one before for S
  assign shifted = $signed(biased_reg) >>> shift_reg;

  always @(posedge clk) begin
    if (ages[AT_ROUND_RE] | ages[AT_ROUND_IM]) biased_reg <= rho_select + half_reg;
    if (ages[AT_SHIFT_RE]) pilot_re_reg <= shifted[PILOT_W-1:0];
    if (ages[AT_SHIFT_IM]) pilot_im_reg <= shifted[PILOT_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      have_newer_reg <= 1'b0;
      have_older_reg <= 1'b0;
    end else if (pair_begin) begin
      have_newer_reg <= 1'b0;
      have_older_reg <= 1'b0;
    end else if (pass_pair & ages[AT_LATCH]) begin
      have_newer_reg <= 1'b1;
      have_older_reg <= have_newer_reg;
    end
  end

  always @(posedge clk) begin
    if (pass_pair & ages[AT_LATCH]) begin
      newer_re_reg <= pilot_re_reg;
      newer_im_reg <= pilot_im_reg;
      older_re_reg <= newer_re_reg;
      older_im_reg <= newer_im_reg;
    end
  end

  // S = sum of newer conj(older): Re from ac + bd, Im from bc - ad
  assign pair_mult_valid = pass_pair & have_older_reg & (|ages[AT_PAIR+3:AT_PAIR]);
  assign pair_mult_a = (ages[AT_PAIR] | ages[AT_PAIR+3]) ? newer_re_reg : newer_im_reg;
  assign pair_mult_b = (ages[AT_PAIR] | ages[AT_PAIR+2]) ? older_re_reg : older_im_reg;
  assign product_wide = {{(SUM_W - 32) {mult_p[31]}}, mult_p};

  // Z takes every component halved and rounded down, which keeps 192 terms within the CORDIC's
  // range at any exponent without a pass to find a shift
  assign fine_term = ages[AT_FINE_IM] ? {{(SUM_W - RHO_W + 1) {rho_im[RHO_W-1]}}, rho_im[RHO_W-1:1]} :
      {{(SUM_W - RHO_W + 1) {rho_re[RHO_W-1]}}, rho_re[RHO_W-1:1]};

  always @(posedge clk) begin
    if (job_start | pair_begin) begin
      slope_re_reg <= {SUM_W{1'b0}};
      slope_im_reg <= {SUM_W{1'b0}};
    end else if (pass_pair & have_older_reg) begin
      if (ages[AT_PAIR_SUM] | ages[AT_PAIR_SUM+1]) slope_re_reg <= slope_re_reg + product_wide;
      if (ages[AT_PAIR_SUM+2]) slope_im_reg <= slope_im_reg + product_wide;
      if (ages[AT_PAIR_SUM+3]) slope_im_reg <= slope_im_reg - product_wide;
    end else if (pass_fine) begin
      if (ages[AT_FINE_RE]) slope_re_reg <= slope_re_reg + fine_term;
      if (ages[AT_FINE_IM]) slope_im_reg <= slope_im_reg + fine_term;
    end
  end

  // CORDIC: S after the second pass, one rotation per pilot in the third, C after it, then one
  // rotation per data subcarrier. An estimate job uses it once, for Z.
  assign rotate_start = pass_data & ages[AT_ROTATE];
  assign pilot_rotate_start = pass_common & ages[AT_PILOT_ROTATE];
  assign fine_start = pass_fine & ages[AT_FINE_START] & fine_last;
  assign cordic_start = slope_begin | pilot_rotate_start | theta_begin_reg | rotate_start |
      fine_start;

  always @* begin
    cordic_vector = 1'b1;
    cordic_x = common_re_reg;
    cordic_y = common_im_reg;
    if (slope_begin | fine_start) begin
      cordic_x = slope_re_reg;
      cordic_y = slope_im_reg;
    end else if (pilot_rotate_start) begin
      // Pilots go in at 2^8 times their value, so that C fills the CORDIC's mantissa for theta
      cordic_vector = 1'b0;
      cordic_x = {
        {(SUM_W - PILOT_W - PILOT_SCALE_W) {pilot_re_reg[PILOT_W-1]}},
        pilot_re_reg,
        {PILOT_SCALE_W{1'b0}}
      };
      cordic_y = {
        {(SUM_W - PILOT_W - PILOT_SCALE_W) {pilot_im_reg[PILOT_W-1]}},
        pilot_im_reg,
        {PILOT_SCALE_W{1'b0}}
      };
    end else if (rotate_start) begin
      cordic_vector = 1'b0;
      cordic_x = {{(SUM_W - RHO_W) {rho_re[RHO_W-1]}}, rho_re};
      cordic_y = {{(SUM_W - RHO_W) {rho_im[RHO_W-1]}}, rho_im};
    end
  end

  vrx_cordic #(
      .DATA_W(SUM_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_start),
      .vector   (cordic_vector),
      .in_x     (cordic_x),
      .in_y     (cordic_y),
      .in_angle (angle_reg),
      .done     (cordic_done),
      .out_x    (cordic_out_x),
      .out_y    (cordic_out_y),
      .out_angle(cordic_angle)
  );

  // C from the rotated pilots
  always @(posedge clk) begin
    if (job_start) begin
      common_re_reg <= {SUM_W{1'b0}};
      common_im_reg <= {SUM_W{1'b0}};
    end else if (pilot_done) begin
      common_re_reg <= common_re_reg + cordic_out_x;
      common_im_reg <= common_im_reg + cordic_out_y;
    end
  end

  // Angles: alpha in 2^-27 turn is arg S in 2^-24 turn. The third pass starts at the lowest
  // pilot k = -(3M/8 - 4) with the phase (3M/8 - 4) alpha, and the data pass at k = -3M/8
  // with -theta + (3M/8) alpha.
  assign alpha_wide = {{(PHASE_W - ANGLE_W) {alpha_reg[ANGLE_W-1]}}, alpha_reg};
  assign pilot_done = cordic_done & pass_common & ~theta_wait_reg;
  assign rotation_done = cordic_done & pass_data;

  always @* begin
    case (edge_shift_reg)
      2'd0:    edge_phase = (alpha_wide << 3) + (alpha_wide << 4);
      2'd1:    edge_phase = (alpha_wide << 4) + (alpha_wide << 5);
      default: edge_phase = (alpha_wide << 5) + (alpha_wide << 6);
    endcase
  end

  // A vectoring has the CORDIC to itself, so its flag says whose result comes back. Pilot
  // rotations overlap by seven cycles, and C goes to the CORDIC the cycle after the last one is in.
  // The third pass waits one cycle more after alpha, for the registered edge phase.
  always @(posedge clk) begin
    if (!rst_n) begin
      theta_wait_reg   <= 1'b0;
      slope_wait_reg   <= 1'b0;
      pilot_count_reg  <= 2'd0;
      pilot_final_reg  <= 1'b0;
      theta_begin_reg  <= 1'b0;
      fine_wait_reg    <= 1'b0;
      alpha_load_reg   <= 1'b0;
      pilot_load_reg   <= 1'b0;
      slope_ready_reg  <= 1'b0;
      phase_load_reg   <= 1'b0;
      angles_ready_reg <= 1'b0;
    end else begin
      if (fine_start) fine_wait_reg <= 1'b1;
      else if (cordic_done) fine_wait_reg <= 1'b0;
      if (slope_begin) slope_wait_reg <= 1'b1;
      else if (cordic_done) slope_wait_reg <= 1'b0;
      alpha_load_reg <= cordic_done & slope_wait_reg;
      pilot_load_reg <= alpha_load_reg;

      if (job_start) pilot_final_reg <= 1'b0;
      else if (pilot_rotate_start) pilot_final_reg <= pilot_last_reg;
      pilot_count_reg <= pilot_count_reg + {1'b0, pilot_rotate_start} - {1'b0, pilot_done};
      theta_begin_reg <= pilot_done & pilot_final_reg & (pilot_count_reg == 2'd1) &
          ~pilot_rotate_start;

      if (theta_begin_reg) theta_wait_reg <= 1'b1;
      else if (cordic_done) theta_wait_reg <= 1'b0;
      phase_load_reg <= cordic_done & theta_wait_reg;

      if (job_start) begin
        slope_ready_reg  <= 1'b0;
        angles_ready_reg <= 1'b0;
      end else begin
        if (pilot_load_reg) slope_ready_reg <= 1'b1;
        if (phase_load_reg) angles_ready_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (job_start) edge_shift_reg <= job_log2n[1:0] - 2'd2;
    if (pass_common & ages[AT_ROTATE]) pilot_last_reg <= last;
    if (cordic_done & theta_wait_reg) theta_reg <= cordic_angle;
    if (cordic_done & slope_wait_reg) alpha_reg <= cordic_angle;
    if (cordic_done & fine_wait_reg) fine_reg <= fine_rounded[ANGLE_W-1:ANGLE_W-FINE_W];
  end

  // psi rounded half up to the record's 2^-16 turn
  assign fine_rounded = cordic_angle + FINE_HALF;

  // tau = -M alpha in 2^-8 sample is alpha in 2^-27 turn times -M 2^-19, rounded half away
  // from zero. The bias is half less one for a positive alpha, whose tau is negative.
  assign drift_shift = 4'd13 - {2'b00, edge_shift_reg};
  assign drift_half = {{ANGLE_W{1'b0}}, 1'b1} << (drift_shift - 1'b1);
  assign drift_biased = drift_half - {{ANGLE_W{1'b0}}, ~alpha_reg[ANGLE_W-1] & (|alpha_reg)} -
      {alpha_reg[ANGLE_W-1], alpha_reg};
  assign drift_rounded = $signed(drift_biased_reg) >>> drift_shift;

  // The edge phase and the biased drift follow alpha a cycle later, which the passes allow
  always @(posedge clk) begin
    edge_phase_reg   <= edge_phase;
    drift_biased_reg <= drift_biased;
    if (phase_load_reg) drift_reg <= drift_rounded[FINE_W-1:0];
  end

  // In the data pass the phase runs through every k, so it steps on every advance and not only
  // on issue. The third pass steps from pilot to pilot.
  assign angle_rounded = phase_reg + 27'd4;

  always @(posedge clk) begin
    if (pilot_load_reg) phase_reg <= edge_phase_reg - (alpha_wide << 2);
    else if (phase_load_reg) phase_reg <= edge_phase_reg - {theta_reg, 3'b000};
    else if (pass_common & advance) phase_reg <= phase_reg - (alpha_wide << 3);
    else if (pass_data & advance) phase_reg <= phase_reg - alpha_wide;
    if ((pass_common | pass_data) & issue) angle_reg <= angle_rounded[PHASE_W-1:3];
  end

  // |H|^2 and the last flag wait beside the rotation, at most two deep
  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      write_select_reg <= 1'b0;
      read_select_reg  <= 1'b0;
    end else begin
      if (rotate_start) write_select_reg <= ~write_select_reg;
      if (rotation_done) read_select_reg <= ~read_select_reg;
    end
  end

  always @(posedge clk) begin
    if (rotate_start) queue_reg[write_select_reg] <= {last, power};
    if (rotation_done) begin
      rotated_power_reg <= queue_reg[read_select_reg][30:0];
      rotated_last_reg  <= queue_reg[read_select_reg][31];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rotated_valid_reg <= 1'b0;
      imag_delay_reg    <= 2'b00;
    end else begin
      rotated_valid_reg <= rotation_done;
      imag_delay_reg    <= {imag_delay_reg[1], rotated_valid_reg};
    end
  end

  assign slope_ready = slope_ready_reg;
  assign angles_ready = angles_ready_reg;
  assign rotated_valid = rotated_valid_reg;
  assign rotated_imag = imag_delay_reg[2];
  assign rotated_re = cordic_out_x[RHO_W-1:0];
  assign rotated_im = cordic_out_y[RHO_W-1:0];
  assign rotated_power = rotated_power_reg;
  assign rotated_last = rotated_last_reg;
  assign fine_busy = fine_wait_reg;
  assign fine = fine_reg;
  assign drift = drift_reg;

endmodule

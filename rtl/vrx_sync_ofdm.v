// OFDM sequencing step of the shared receive machine. Both training windows
// are transformed at the offset solution's nu, then the FINE angle of the
// second corrects nu and both windows are transformed again, still in the ring.
// Payload windows follow 9M/8 apart, one sample more or less when the drift
// filtered over the records so far passes 5/8 sample, and the last record
// closes the packet. The generator phase runs on by nu times the distance from
// window to window.
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_ofdm (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire [ `VRX_CTX_W-1:0] work_in,
    input  wire [           31:0] nu,
    input  wire [           15:0] rec_fine,
    input  wire [           15:0] rec_drift,
    output wire                   work_write,
    output reg  [ `VRX_CTX_W-1:0] work_out,
    output wire                   done,
    output reg  [`VRX_PLAN_W-1:0] plan_out
);

  localparam DIST_W = 15;
  localparam SENT_W = 11;
  localparam CORR_W = 27;
  localparam LEVEL_W = 14;

  localparam [2:0] O_IDLE = 3'd0;
  localparam [2:0] O_STEP = 3'd1;
  localparam [2:0] O_NINE = 3'd2;
  localparam [2:0] O_SHIFT = 3'd3;
  localparam [2:0] O_SLIP = 3'd4;
  localparam [2:0] O_FINE = 3'd5;
  localparam [2:0] O_NEXT = 3'd6;

  // Level limits of 5/8 sample and the move of one sample, in 2^-11 sample, and
  // DRIFT limited to 2 samples, in 2^-8 sample
  localparam signed [LEVEL_W-1:0] SLIP_LIMIT = 14'sd1280;
  localparam signed [LEVEL_W-1:0] REPEAT_LIMIT = -14'sd1280;
  localparam signed [LEVEL_W-1:0] MOVE_STEP = 14'sd2048;
  localparam signed [15:0] DRIFT_HIGH = 16'sd512;
  localparam signed [15:0] DRIFT_LOW = -16'sd512;

  reg [2:0] step_reg;
  reg [2:0] step_next;
  reg [31:0] nu_reg;
  reg [31:0] nu_next;
  reg [31:0] phase_step_reg;
  reg [31:0] phase_step_next;
  reg [CORR_W-1:0] term_reg;
  reg [CORR_W-1:0] term_next;
  reg [CORR_W-1:0] corr_reg;
  reg [CORR_W-1:0] corr_next;
  reg [2:0] term_count_reg;
  reg [2:0] term_count_next;
  reg signed [LEVEL_W-1:0] drift_reg;
  reg signed [LEVEL_W-1:0] drift_next;
  reg signed [LEVEL_W-1:0] level_reg;
  reg signed [LEVEL_W-1:0] level_next;
  reg slip_reg;
  reg slip_next;
  reg repeat_reg;
  reg repeat_next;
  reg done_flag;

  // Context fields
  wire [3:0] count = work_in[`VRX_CTX_COUNT];
  wire [13:0] hdr = work_in[`VRX_CTX_HDR_LSB+:14];
  wire [SENT_W-1:0] sent = work_in[`VRX_CTX_SENT];
  wire [31:0] phase = work_in[`VRX_CTX_PHASE];
  wire [2:0] state = work_in[`VRX_CTX_STATE];
  wire [7:0] sigma = work_in[`VRX_CTX_SIGMA];
  wire signed [LEVEL_W-1:0] level = work_in[`VRX_CTX_SLIP_LEVEL];
  wire eq_capture = work_in[`VRX_CTX_EQ];

  wire [1:0] hdr_mod = hdr[1:0];
  wire [1:0] m_code = hdr[3:2];
  wire [9:0] nsym_m1 = hdr[13:4];
  wire [8:0] m_value = 9'd64 << m_code;
  wire [DIST_W-1:0] m_dist = {{(DIST_W - 9) {1'b0}}, m_value};
  wire [DIST_W-1:0] symbol_dist = m_dist + {{(DIST_W - 6) {1'b0}}, m_value[8:3]};

  wire training = (state == `VRX_STATE_TRAINING);
  wire last_symbol = (sent == {1'b0, nsym_m1});

  // Filtered drift L - floor(L/8) + DRIFT. A level above 1280 slips the next
  // window a sample later, below -1280 repeats one.
  wire signed [15:0] drift_in = rec_drift;
  wire signed [LEVEL_W-1:0] drift_clipped = (drift_in > DRIFT_HIGH) ? DRIFT_HIGH[LEVEL_W-1:0] :
      (drift_in < DRIFT_LOW) ? DRIFT_LOW[LEVEL_W-1:0] : drift_in[LEVEL_W-1:0];
  wire signed [LEVEL_W-1:0] level_eighth = level >>> 3;
  wire slip = slip_reg;
  wire repeat_sample = repeat_reg;

  // The slip count saturates, while the window itself keeps moving
  wire sigma_top = (sigma == 8'h7F);
  wire sigma_bottom = (sigma == 8'h80);

  // LLR beats of one payload symbol, ceil(D b / 8) with D = 42 M / 64
  wire [2:0] bits_log2 = (hdr_mod == `VRX_MOD_BPSK) ? 3'd0 :
      (hdr_mod == `VRX_MOD_QPSK) ? 3'd1 : 3'd2;
  wire [2:0] beat_shift = {1'b0, m_code} + bits_log2;
  reg [7:0] payload_beats;
  always @(*) begin
    case (beat_shift)
      3'd0: payload_beats = 8'd6;
      3'd1: payload_beats = 8'd11;
      3'd2: payload_beats = 8'd21;
      3'd3: payload_beats = 8'd42;
      default: payload_beats = 8'd84;
    endcase
  end

  // Capture mode sends D/2 beats of two equalized subcarriers each
  wire [7:0] capture_beats = 8'd21 << m_code;
  wire [7:0] payload_reserve = eq_capture ? capture_beats : payload_beats;

  // Fine correction psi 2^19 / (9M) = x/8 - x/64 + x/512 - x/4096 + x/32768
  // with x = psi 2^19 / M, an exact integer. Each term is x shifted right
  // arithmetically, so rounded toward minus infinity, and is formed as the
  // previous term shifted right by three, which gives the same value.
  wire [CORR_W-1:0] psi_wide = {{(CORR_W - 16) {rec_fine[15]}}, rec_fine};
  wire [CORR_W-1:0] first_term = psi_wide << (4'd10 - {2'b00, m_code});
  wire [31:0] corr_wide = {{(32 - CORR_W) {corr_reg[CORR_W-1]}}, corr_reg};

  always @(*) begin
    step_next = step_reg;
    nu_next = nu_reg;
    phase_step_next = phase_step_reg;
    term_next = term_reg;
    corr_next = corr_reg;
    term_count_next = term_count_reg;
    drift_next = drift_reg;
    level_next = level_reg;
    slip_next = slip_reg;
    repeat_next = repeat_reg;
    work_out = work_in;
    plan_out = {`VRX_PLAN_W{1'b0}};
    plan_out[`VRX_PLAN_DIST] = symbol_dist;
    plan_out[`VRX_PLAN_MODE] = `VRX_MODE_ROTATE;
    plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_PAYLOAD;
    done_flag = 1'b0;

    case (step_reg)
      O_IDLE: begin
        if (start) step_next = O_STEP;
      end

      // nu comes from a shift of F, so it is registered before any sum. The
      // record of job 1 needs no phase step, because job 2 starts at phase 0.
      O_STEP: begin
        nu_next = nu;
        term_next = first_term;
        corr_next = {CORR_W{1'b0}};
        term_count_next = 3'd0;
        drift_next = drift_clipped;
        slip_next = 1'b0;
        repeat_next = 1'b0;
        step_next = (training && count == 4'd1) ? O_FINE : O_NINE;
      end

      // nu 9M/8 = (8 nu + nu) << (log2 M - 3)
      O_NINE: begin
        phase_step_next = {nu_reg[28:0], 3'd0} + nu_reg;
        level_next = level - level_eighth + drift_reg;
        step_next = O_SHIFT;
      end

      O_SHIFT: begin
        phase_step_next = phase_step_reg << (3'd3 + {1'b0, m_code});
        slip_next = !training && (level_reg > SLIP_LIMIT);
        repeat_next = !training && (level_reg < REPEAT_LIMIT);
        step_next = O_SLIP;
      end

      // A moved window moves the phase by one more or one less nu, and its
      // level by one sample
      O_SLIP: begin
        if (slip) begin
          phase_step_next = phase_step_reg + nu_reg;
          level_next = level_reg - MOVE_STEP;
        end
        if (repeat_sample) begin
          phase_step_next = phase_step_reg - nu_reg;
          level_next = level_reg + MOVE_STEP;
        end
        step_next = O_NEXT;
      end

      // Terms with alternating signs, one a cycle
      O_FINE: begin
        corr_next = term_count_reg[0] ? corr_reg - term_reg : corr_reg + term_reg;
        term_next = {{3{term_reg[CORR_W-1]}}, term_reg[CORR_W-1:3]};
        term_count_next = term_count_reg + 3'd1;
        if (term_count_reg == 3'd4) step_next = O_NEXT;
      end

      O_NEXT: begin
        work_out[`VRX_CTX_PHASE] = phase + phase_step_reg;
        if (training) begin
          work_out[`VRX_CTX_COUNT]  = count + 4'd1;
          plan_out[`VRX_PLAN_TYPE]  = `VRX_TYPE_TRAINING;
          plan_out[`VRX_PLAN_TRAIN] = count[1:0] + 2'd1;
          case (count[1:0])
            // The second pair goes back to the first training window at the
            // corrected nu, which serves the rest of the packet
            2'd1: begin
              work_out[`VRX_CTX_NU] = nu_reg - corr_wide;
              work_out[`VRX_CTX_PHASE] = 32'd0;
              plan_out[`VRX_PLAN_BACK] = 1'b1;
              plan_out[`VRX_PLAN_PAIR] = 1'b1;
            end
            2'd3: begin
              work_out[`VRX_CTX_COUNT] = 4'd0;
              work_out[`VRX_CTX_STATE] = `VRX_STATE_PAYLOAD;
              work_out[`VRX_CTX_SIGMA] = 8'd0;
              work_out[`VRX_CTX_SLIP_LEVEL] = {LEVEL_W{1'b0}};
              plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_PAYLOAD;
              plan_out[`VRX_PLAN_TRAIN] = 2'd0;
              plan_out[`VRX_PLAN_LAST] = (nsym_m1 == 10'd0);
              plan_out[`VRX_PLAN_RESERVE] = payload_reserve;
            end
            default: ;
          endcase
        end else if (last_symbol) begin
          // The grid after the packet starts M + M/64 after the last window,
          // so it carries -e and the slips of the packet
          work_out[`VRX_CTX_SENT] = sent + 1'b1;
          work_out[`VRX_CTX_OPEN] = 1'b0;
          work_out[`VRX_CTX_STATE] = `VRX_STATE_SEARCH;
          work_out[`VRX_CTX_COUNT] = 4'd0;
          work_out[`VRX_CTX_PHASE] = 32'd0;
          plan_out[`VRX_PLAN_DIST] = m_dist + {{(DIST_W - 3) {1'b0}}, m_value[8:6]};
          plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_SEARCH;
          plan_out[`VRX_PLAN_MODE] = `VRX_MODE_UP;
          plan_out[`VRX_PLAN_BURST] = 1'b1;
          plan_out[`VRX_PLAN_BURST_TYPE] = `VRX_BURST_END;
          plan_out[`VRX_PLAN_END_STATUS] = `VRX_END_OK;
          plan_out[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_PACKET_END] = 1'b1;
        end else begin
          work_out[`VRX_CTX_SENT] = sent + 1'b1;
          plan_out[`VRX_PLAN_LAST] = (sent + 1'b1 == {1'b0, nsym_m1});
          plan_out[`VRX_PLAN_RESERVE] = payload_reserve;
          work_out[`VRX_CTX_SLIP_LEVEL] = level_reg;
          if (slip) begin
            if (!sigma_top) work_out[`VRX_CTX_SIGMA] = sigma + 8'd1;
            plan_out[`VRX_PLAN_DIST] = symbol_dist + {{(DIST_W - 1) {1'b0}}, 1'b1};
          end
          if (repeat_sample) begin
            if (!sigma_bottom) work_out[`VRX_CTX_SIGMA] = sigma - 8'd1;
            plan_out[`VRX_PLAN_DIST] = symbol_dist - {{(DIST_W - 1) {1'b0}}, 1'b1};
          end
        end
        done_flag = 1'b1;
        step_next = O_IDLE;
      end

      default: step_next = O_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= O_IDLE;
      nu_reg <= 32'd0;
      phase_step_reg <= 32'd0;
      term_reg <= {CORR_W{1'b0}};
      corr_reg <= {CORR_W{1'b0}};
      term_count_reg <= 3'd0;
      drift_reg <= {LEVEL_W{1'b0}};
      level_reg <= {LEVEL_W{1'b0}};
      slip_reg <= 1'b0;
      repeat_reg <= 1'b0;
    end else begin
      step_reg <= step_next;
      nu_reg <= nu_next;
      phase_step_reg <= phase_step_next;
      term_reg <= term_next;
      corr_reg <= corr_next;
      term_count_reg <= term_count_next;
      drift_reg <= drift_next;
      level_reg <= level_next;
      slip_reg <= slip_next;
      repeat_reg <= repeat_next;
    end
  end

  assign work_write = (step_reg != O_IDLE);
  assign done = done_flag;

endmodule

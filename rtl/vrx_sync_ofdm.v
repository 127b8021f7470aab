// OFDM sequencing step of the shared receive machine. A symbol record moves
// the channel from the first to the second training window, then through the
// payload windows, and the last payload record closes the packet with its end
// status. The generator phase advances by nu 9M/8 from window to window.
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_ofdm (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire [ `VRX_CTX_W-1:0] work_in,
    input  wire [           31:0] nu,
    output wire                   work_write,
    output reg  [ `VRX_CTX_W-1:0] work_out,
    output wire                   done,
    output reg  [`VRX_PLAN_W-1:0] plan_out
);

  localparam DIST_W = 15;
  localparam SENT_W = 11;

  localparam [1:0] O_IDLE = 2'd0;
  localparam [1:0] O_STEP = 2'd1;
  localparam [1:0] O_SHIFT = 2'd2;
  localparam [1:0] O_NEXT = 2'd3;

  reg [1:0] step_reg;
  reg [1:0] step_next;
  reg [31:0] phase_step_reg;
  reg [31:0] phase_step_next;
  reg done_flag;

  // Context fields
  wire [3:0] count = work_in[`VRX_CTX_COUNT];
  wire [13:0] hdr = work_in[`VRX_CTX_HDR_LSB+:14];
  wire [SENT_W-1:0] sent = work_in[`VRX_CTX_SENT];
  wire [31:0] phase = work_in[`VRX_CTX_PHASE];
  wire [2:0] state = work_in[`VRX_CTX_STATE];
  wire eq_capture = work_in[`VRX_CTX_EQ];

  wire [1:0] hdr_mod = hdr[1:0];
  wire [1:0] m_code = hdr[3:2];
  wire [9:0] nsym_m1 = hdr[13:4];
  wire [8:0] m_value = 9'd64 << m_code;
  wire [DIST_W-1:0] m_dist = {{(DIST_W - 9) {1'b0}}, m_value};
  wire [DIST_W-1:0] symbol_dist = m_dist + {{(DIST_W - 6) {1'b0}}, m_value[8:3]};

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

  always @(*) begin
    step_next = step_reg;
    phase_step_next = phase_step_reg;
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

      // nu 9M/8 = (8 nu + nu) << (log2 M - 3)
      O_STEP: begin
        phase_step_next = {nu[28:0], 3'd0} + nu;
        step_next = O_SHIFT;
      end

      O_SHIFT: begin
        phase_step_next = phase_step_reg << (3'd3 + {1'b0, m_code});
        step_next = O_NEXT;
      end

      O_NEXT: begin
        work_out[`VRX_CTX_PHASE] = phase + phase_step_reg;
        if (state == `VRX_STATE_TRAINING) begin
          if (count == 4'd0) begin
            work_out[`VRX_CTX_COUNT]  = 4'd1;
            plan_out[`VRX_PLAN_TYPE]  = `VRX_TYPE_TRAINING;
            plan_out[`VRX_PLAN_TRAIN] = 1'b1;
          end else begin
            work_out[`VRX_CTX_COUNT] = 4'd0;
            work_out[`VRX_CTX_STATE] = `VRX_STATE_PAYLOAD;
            plan_out[`VRX_PLAN_LAST] = (nsym_m1 == 10'd0);
            plan_out[`VRX_PLAN_RESERVE] = payload_reserve;
          end
        end else begin
          work_out[`VRX_CTX_SENT] = sent + 1'b1;
          if (sent == {1'b0, nsym_m1}) begin
            work_out[`VRX_CTX_OPEN] = 1'b0;
            work_out[`VRX_CTX_STATE] = `VRX_STATE_SEARCH;
            work_out[`VRX_CTX_COUNT] = 4'd0;
            work_out[`VRX_CTX_PHASE] = 32'd0;
            plan_out[`VRX_PLAN_DIST] = m_dist + {{(DIST_W - 2) {1'b0}}, 2'd2};
            plan_out[`VRX_PLAN_TYPE] = `VRX_TYPE_SEARCH;
            plan_out[`VRX_PLAN_MODE] = `VRX_MODE_UP;
            plan_out[`VRX_PLAN_BURST] = 1'b1;
            plan_out[`VRX_PLAN_BURST_TYPE] = `VRX_BURST_END;
            plan_out[`VRX_PLAN_END_STATUS] = `VRX_END_OK;
            plan_out[`VRX_PLAN_NOTE_LSB+`VRX_NOTE_PACKET_END] = 1'b1;
          end else begin
            plan_out[`VRX_PLAN_LAST] = (sent + 1'b1 == {1'b0, nsym_m1});
            plan_out[`VRX_PLAN_RESERVE] = payload_reserve;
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
      phase_step_reg <= 32'd0;
    end else begin
      step_reg <= step_next;
      phase_step_reg <= phase_step_next;
    end
  end

  assign work_write = (step_reg != O_IDLE);
  assign done = done_flag;

endmodule

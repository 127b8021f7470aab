// Job descriptor of a channel's next window, from its context and plan
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_job (
    input  wire [            2:0] ch,
    input  wire                   gen,
    input  wire [ `VRX_CTX_W-1:0] work,
    input  wire [`VRX_PLAN_W-1:0] plan,
    output reg  [ `VRX_JOB_W-1:0] desc,
    output wire [           31:0] nu
);

  localparam OFF_W = `VRX_CTX_OFF_W;
  localparam FC_W = `VRX_CTX_FC_W;

  // The descriptor takes a few fields of the context and plan words
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`VRX_CTX_W-1:0] work_unused = work;
  wire [`VRX_PLAN_W-1:0] plan_unused = plan;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [3:0] sf = work[`VRX_CTX_SF];
  wire [3:0] hdr = work[`VRX_CTX_HDR_LSB+:4];
  wire [OFF_W-1:0] f_fine = work[`VRX_CTX_F];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FC_W-1:0] g_value = work[`VRX_CTX_FC];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] job_type = plan[`VRX_PLAN_TYPE];
  wire job_ofdm = (job_type == `VRX_TYPE_TRAINING) | (job_type == `VRX_TYPE_PAYLOAD);
  wire job_corrected = job_ofdm | (job_type == `VRX_TYPE_HEADER);
  wire job_search = (job_type == `VRX_TYPE_SEARCH);

  // Header windows remove g, which FC keeps in 2^-11 but already rounded to
  // 2^-8 bin, and OFDM windows F. The choice follows the channel state,
  // because the OFDM step forms its phase step from nu before it has a plan.
  wire state_training = (work[`VRX_CTX_STATE] == `VRX_STATE_TRAINING);
  wire state_payload = (work[`VRX_CTX_STATE] == `VRX_STATE_PAYLOAD);
  wire state_ofdm = state_training | state_payload;
  wire [OFF_W-1:0] f = state_ofdm ? f_fine : g_value[OFF_W+2:3];

  // nu = -f 2^32 / N with f in 2^-8 bin. From the record of TRAIN_INDEX 1 on,
  // the corrected nu in the context serves the packet.
  wire [OFF_W-1:0] f_negated = {OFF_W{1'b0}} - f;
  wire [31:0] nu_offset = {{(32 - OFF_W) {f_negated[OFF_W-1]}}, f_negated} << (5'd24 - {1'b0, sf});
  wire corrected = state_payload | (state_training & work[`VRX_CTX_COUNT_LSB+1]);
  assign nu = corrected ? work[`VRX_CTX_NU] : nu_offset;

  // CSS jobs past the search carry the packet's PAIR
  reg [15:0] css_aux;
  always @(*) begin
    css_aux = 16'd0;
    if (!job_search) css_aux[`VRX_AUX_PAIR] = work[`VRX_CTX_PAIR];
  end

  reg [15:0] ofdm_aux;
  always @(*) begin
    ofdm_aux = 16'd0;
    ofdm_aux[`VRX_AUX_MOD] = hdr[1:0];
    ofdm_aux[`VRX_AUX_LAST] = plan[`VRX_PLAN_LAST];
    ofdm_aux[`VRX_AUX_EQ_CAPTURE] = work[`VRX_CTX_EQ];
    ofdm_aux[`VRX_AUX_TRAIN_INDEX] = plan[`VRX_PLAN_TRAIN];
    ofdm_aux[`VRX_AUX_LLR_SHIFT] = work[`VRX_CTX_LLR_SHIFT];
  end

  always @(*) begin
    desc = {`VRX_JOB_W{1'b0}};
    desc[`VRX_JOB_CH] = ch;
    desc[`VRX_JOB_GEN] = gen;
    desc[`VRX_JOB_TYPE] = job_type;
    desc[`VRX_JOB_MODE] = plan[`VRX_PLAN_MODE];
    desc[`VRX_JOB_LOG2N] = job_ofdm ? 4'd6 + {2'b00, hdr[3:2]} : sf;
    desc[`VRX_JOB_RATE] = work[`VRX_CTX_RATE];
    desc[`VRX_JOB_START] = work[`VRX_CTX_START];
    desc[`VRX_JOB_SLOT] = work[`VRX_CTX_SLOT];
    desc[`VRX_JOB_FREQ] = job_corrected ? nu : 32'd0;
    desc[`VRX_JOB_PHASE] = job_ofdm ? work[`VRX_CTX_PHASE] : 32'd0;
    desc[`VRX_JOB_AUX] = job_ofdm ? ofdm_aux : css_aux;
    desc[`VRX_JOB_RESERVE] = plan[`VRX_PLAN_RESERVE];
  end

endmodule

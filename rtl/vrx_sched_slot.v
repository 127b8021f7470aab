// Job slot of one window in the scheduler.
// The slot holds one descriptor and follows the channel's write count through a
// three-stage pipeline (raw difference, modulo fold, flags). It takes its deadline
// in the cycle the window becomes ready, offers itself to the EDF tree while
// dispatchable, and drops a queued job that is cancelled or about to be overwritten.
// The first training pair takes its deadline a lead G ahead of its overwrite point.
`include "vrx_defs.vh"

module vrx_sched_slot #(
    parameter RING_LEN = 6144
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    write_en,
    input  wire [  `VRX_JOB_W-1:0] write_desc,
    input  wire [`VRX_INDEX_W-1:0] write_count,
    input  wire [            15:0] tick,
    input  wire [             8:0] credits,
    input  wire                    cancel,
    input  wire                    dispatch,
    input  wire                    requeue,
    input  wire                    retire,
    output wire [  `VRX_JOB_W-1:0] desc,
    output wire                    busy,
    output wire                    waiting,
    output wire                    running,
    output wire                    ready,
    output wire                    candidate,
    output wire [            15:0] deadline,
    output wire                    preempted,
    output wire                    over,
    output wire                    queued_abort,
    output wire [             1:0] queued_cause
);

  localparam [1:0] SLOT_EMPTY = 2'd0;
  localparam [1:0] SLOT_WAIT = 2'd1;
  localparam [1:0] SLOT_RUN = 2'd2;
  localparam [`VRX_INDEX_W-1:0] INDEX_MOD = `VRX_INDEX_MOD;
  localparam [`VRX_INDEX_W-1:0] HALF_MOD = `VRX_INDEX_MOD >> 1;
  localparam [`VRX_INDEX_W-1:0] RING = RING_LEN;
  localparam [`VRX_INDEX_W-1:0] RING_NEAR = RING_LEN - 1;
  localparam DIST_W = 14;
  localparam [DIST_W-1:0] RING_SHORT = RING[DIST_W-1:0];
  localparam [DIST_W-1:0] LEAD_BASE = RING_SHORT >> 3;

  reg  [             1:0] state_reg;
  reg  [             1:0] state_next;
  reg  [  `VRX_JOB_W-1:0] desc_reg;
  reg  [`VRX_INDEX_W-1:0] wrap_start_reg;
  reg  [             1:0] settle_reg;
  reg  [             1:0] settle_next;
  reg                     ready_reg;
  reg                     ready_next;
  reg  [            15:0] deadline_reg;
  reg  [            15:0] deadline_next;
  reg                     preempted_reg;
  reg                     preempted_next;
  reg  [      DIST_W-1:0] limit_reg;

  // Distance pipeline
  reg  [  `VRX_INDEX_W:0] raw_reg;
  reg  [`VRX_INDEX_W-1:0] alt_reg;
  reg  [`VRX_INDEX_W-1:0] distance_reg;
  reg                     positive_reg;
  reg                     enough_reg;
  reg                     over_reg;
  reg                     near_reg;
  reg  [      DIST_W-1:0] remaining_reg;

  wire [`VRX_INDEX_W-1:0] start;
  wire [             3:0] log2n;
  wire [             1:0] rate;
  wire [             7:0] reserve;
  wire [`VRX_INDEX_W-1:0] length;
  wire                    settled;
  wire                    room;
  wire                    abort_now;
  wire [            15:0] slack;
  // Only the TRAIN_INDEX bits of AUX set the lead
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            15:0] write_aux;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    write_lead;
  wire [      DIST_W-1:0] write_points;
  wire [      DIST_W-1:0] write_limit;

  assign start = desc_reg[`VRX_JOB_START];
  assign log2n = desc_reg[`VRX_JOB_LOG2N];
  assign rate = desc_reg[`VRX_JOB_RATE];
  assign reserve = desc_reg[`VRX_JOB_RESERVE];
  assign length = {{(`VRX_INDEX_W - 1) {1'b0}}, 1'b1} << log2n;
  assign settled = settle_reg == 2'd0;
  assign room = {1'b0, reserve} <= credits;

  // Distance W - S modulo INDEX_MOD
  always @(posedge clk) begin
    raw_reg <= {1'b0, write_count} - {1'b0, start};
    alt_reg <= write_count + wrap_start_reg;
    distance_reg <= raw_reg[`VRX_INDEX_W] ? alt_reg : raw_reg[`VRX_INDEX_W-1:0];
    positive_reg <= distance_reg < HALF_MOD;
    enough_reg <= distance_reg >= length;
    over_reg <= distance_reg >= RING;
    near_reg <= distance_reg >= RING_NEAR;
    remaining_reg <= (distance_reg < {{(`VRX_INDEX_W - DIST_W) {1'b0}}, limit_reg}) ?
        limit_reg - distance_reg[DIST_W-1:0] : {DIST_W{1'b0}};
  end

  // Deadline limit RING_LEN - G, with G = RING_LEN/8 for TRAIN_INDEX 0 and
  // RING_LEN/8 + 9M/8 for TRAIN_INDEX 1
  assign write_aux = write_desc[`VRX_JOB_AUX];
  assign write_lead = (write_desc[`VRX_JOB_TYPE] == `VRX_TYPE_TRAINING) &
      ~write_aux[`VRX_AUX_TRAIN_INDEX_HIGH];
  assign write_points = {{(DIST_W - 1) {1'b0}}, 1'b1} << write_desc[`VRX_JOB_LOG2N];
  assign write_limit = ~write_lead ? RING_SHORT :
      ~write_aux[`VRX_AUX_TRAIN_ODD] ? RING_SHORT - LEAD_BASE :
      RING_SHORT - LEAD_BASE - write_points - (write_points >> 3);

  always @(posedge clk) begin
    if (write_en) begin
      desc_reg <= write_desc;
      wrap_start_reg <= INDEX_MOD - write_desc[`VRX_JOB_START];
      limit_reg <= write_limit;
    end
  end

  // Queued job that must go
  assign abort_now = (state_reg == SLOT_WAIT) & (cancel | (settled & positive_reg & over_reg));
  assign queued_abort = abort_now;
  assign queued_cause = cancel ? `VRX_ABORT_CANCEL :
      room ? `VRX_ABORT_OVERWRITE : `VRX_ABORT_OVERRUN;

  // Deadline in base ticks
  assign slack = {2'b00, remaining_reg} << rate;

  always @* begin
    state_next = state_reg;
    settle_next = (settle_reg == 2'd0) ? 2'd0 : settle_reg - 1'b1;
    ready_next = ready_reg;
    deadline_next = deadline_reg;
    preempted_next = preempted_reg;

    case (state_reg)
      SLOT_EMPTY: begin
        if (write_en) begin
          state_next = SLOT_WAIT;
          settle_next = 2'd3;
          ready_next = 1'b0;
          preempted_next = 1'b0;
        end
      end
      SLOT_WAIT: begin
        if (abort_now) begin
          state_next = SLOT_EMPTY;
        end else if (dispatch) begin
          state_next = SLOT_RUN;
        end else if (settled & ~ready_reg & positive_reg & enough_reg) begin
          ready_next = 1'b1;
          deadline_next = tick + slack;
        end
      end
      SLOT_RUN: begin
        if (requeue) begin
          state_next = SLOT_WAIT;
          preempted_next = 1'b1;
        end else if (retire) begin
          state_next = SLOT_EMPTY;
        end
      end
      default: state_next = SLOT_EMPTY;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= SLOT_EMPTY;
      settle_reg <= 2'd0;
      ready_reg <= 1'b0;
      deadline_reg <= 16'd0;
      preempted_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      settle_reg <= settle_next;
      ready_reg <= ready_next;
      deadline_reg <= deadline_next;
      preempted_reg <= preempted_next;
    end
  end

  assign desc = desc_reg;
  assign busy = state_reg != SLOT_EMPTY;
  assign waiting = state_reg == SLOT_WAIT;
  assign running = state_reg == SLOT_RUN;
  assign ready = ready_reg;
  assign candidate = (state_reg == SLOT_WAIT) & settled & ready_reg & positive_reg & ~near_reg &
      room & ~cancel;
  assign deadline = deadline_reg;
  assign preempted = preempted_reg;
  assign over = positive_reg & over_reg;

endmodule

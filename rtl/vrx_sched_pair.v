// Job slot of one channel: a first window and, for a paired job, a second one.
// Each window sits in its own vrx_sched_slot with its own readiness, deadline and
// overwrite guard. The first is offered until it has been dispatched and the
// second after that, so the two run in order. A pair ends with at most one abort
// record, sent only when no window of the pair holds the FFT.
`include "vrx_defs.vh"

module vrx_sched_pair #(
    parameter RING_LEN = 6144
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    write_en,
    input  wire                    write_pair,
    input  wire [  `VRX_JOB_W-1:0] write_desc,
    input  wire [  `VRX_JOB_W-1:0] write_second,
    input  wire [`VRX_INDEX_W-1:0] write_count,
    input  wire [            15:0] tick,
    input  wire [             8:0] credits,
    input  wire                    cancel,
    input  wire                    dispatch,
    input  wire                    requeue,
    input  wire                    retire,
    input  wire                    abandon,
    output wire [  `VRX_JOB_W-1:0] desc,
    output wire                    busy,
    output wire                    candidate,
    output wire [            15:0] deadline,
    output wire                    preempted,
    output wire                    over,
    output wire                    queued_abort,
    output wire [             1:0] queued_cause,
    output wire                    first_done
);

  wire [`VRX_JOB_W-1:0] first_desc;
  wire                  first_busy;
  wire                  first_waiting;
  wire                  first_running;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  first_ready;
  wire                  second_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  first_candidate;
  wire [          15:0] first_deadline;
  wire                  first_preempted;
  wire                  first_over;
  wire                  first_abort;
  wire [           1:0] first_cause;

  wire [`VRX_JOB_W-1:0] second_desc;
  wire                  second_busy;
  wire                  second_waiting;
  wire                  second_running;
  wire                  second_candidate;
  wire [          15:0] second_deadline;
  wire                  second_preempted;
  wire                  second_over;
  wire                  second_abort;
  wire [           1:0] second_cause;

  reg                   lost_reg;
  reg                   lost_next;
  reg  [           1:0] lost_cause_reg;
  reg  [           1:0] lost_cause_next;
  reg                   first_done_reg;
  reg                   first_done_next;

  wire                  offer_first;
  wire                  offer_second;
  wire                  drop_second;
  wire                  second_alone;

  // Windows
  vrx_sched_slot #(
      .RING_LEN(RING_LEN)
  ) u_first (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_en    (write_en),
      .write_desc  (write_desc),
      .write_count (write_count),
      .tick        (tick),
      .credits     (credits),
      .cancel      (cancel),
      .dispatch    (dispatch & offer_first),
      .requeue     (requeue & first_running),
      .retire      (retire & first_running),
      .desc        (first_desc),
      .busy        (first_busy),
      .waiting     (first_waiting),
      .running     (first_running),
      .ready       (first_ready),
      .candidate   (first_candidate),
      .deadline    (first_deadline),
      .preempted   (first_preempted),
      .over        (first_over),
      .queued_abort(first_abort),
      .queued_cause(first_cause)
  );

  vrx_sched_slot #(
      .RING_LEN(RING_LEN)
  ) u_second (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_en    (write_en & write_pair),
      .write_desc  (write_second),
      .write_count (write_count),
      .tick        (tick),
      .credits     (credits),
      .cancel      (cancel | drop_second),
      .dispatch    (dispatch & offer_second),
      .requeue     (requeue & second_running),
      .retire      (retire & second_running),
      .desc        (second_desc),
      .busy        (second_busy),
      .waiting     (second_waiting),
      .running     (second_running),
      .ready       (second_ready),
      .candidate   (second_candidate),
      .deadline    (second_deadline),
      .preempted   (second_preempted),
      .over        (second_over),
      .queued_abort(second_abort),
      .queued_cause(second_cause)
  );

  // Offer in order. The second is shown to the tree already while the first
  // runs, so that the pick is ready when the FFT comes free. It cannot preempt
  // its own first, because the tree masks a search channel's leaf by the type of
  // the first.
  assign offer_first  = first_waiting;
  assign offer_second = (~first_busy | first_running) & second_waiting;

  // The abort of the first window ends the second with it, and so does a load
  // abort of the first. Once the first has left, the second is a job of its own.
  assign drop_second  = first_abort | (abandon & first_running);
  assign second_alone = ~first_busy;

  // A second window dropped while the first is queued or running keeps its
  // cause until the first has left the FFT, so that the record comes last
  always @* begin
    lost_next = lost_reg;
    lost_cause_next = lost_cause_reg;
    if (write_en) begin
      lost_next = 1'b0;
    end else if (first_abort | (abandon & first_running)) begin
      lost_next = 1'b0;
    end else if (second_abort & ~second_alone) begin
      lost_next = 1'b1;
      lost_cause_next = second_cause;
    end else if (lost_reg & second_alone) begin
      lost_next = 1'b0;
    end
  end

  // First window of a pair finished, so a record of it is owed
  always @* begin
    first_done_next = first_done_reg;
    if (write_en) first_done_next = 1'b0;
    else if (retire & ~abandon & first_running & (second_busy | lost_reg)) first_done_next = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_reg <= 1'b0;
      lost_cause_reg <= 2'd0;
      first_done_reg <= 1'b0;
    end else begin
      lost_reg <= lost_next;
      lost_cause_reg <= lost_cause_next;
      first_done_reg <= first_done_next;
    end
  end

  assign queued_abort = first_abort | (second_abort & second_alone) | (lost_reg & second_alone);
  assign queued_cause = first_abort ? first_cause : lost_reg ? lost_cause_reg : second_cause;

  assign desc = first_busy ? first_desc : second_desc;
  assign busy = first_busy | second_busy | lost_reg;
  assign candidate = offer_first ? first_candidate : offer_second & second_candidate;
  assign deadline = offer_first ? first_deadline : second_deadline;
  assign preempted = offer_first ? first_preempted : second_preempted;
  assign over = first_running ? first_over : second_over;
  assign first_done = first_done_reg;

endmodule

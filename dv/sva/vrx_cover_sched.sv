// Cover points of vrx_sched: dispatch, preemption and every abort by job type
`include "vrx_defs.vh"

module vrx_cover_sched #(
    parameter NUM_CHANNELS = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               start,
    input logic                               preempt,
    input logic [                        2:0] win_type,
    input logic [           NUM_CHANNELS-1:0] abort_set,
    input logic [         2*NUM_CHANNELS-1:0] abort_set_cause,
    input logic [`VRX_JOB_W*NUM_CHANNELS-1:0] slot_desc
);

  localparam int NC = NUM_CHANNELS;
  localparam int TYPES = 5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Abort records raised this cycle, by cause and job type
  logic [TYPES-1:0] overwrite_of;
  logic [TYPES-1:0] overrun_of;
  logic [TYPES-1:0] cancel_of;

  always_comb begin
    overwrite_of = '0;
    overrun_of = '0;
    cancel_of = '0;
    for (int c = 0; c < NC; c++) begin
      logic [2:0] kind;
      kind = slot_desc[c*`VRX_JOB_W+4+:3];
      if (abort_set[c] && 32'(kind) < TYPES) begin
        case (abort_set_cause[2*c+:2])
          `VRX_ABORT_OVERWRITE: overwrite_of[kind] = 1'b1;
          `VRX_ABORT_OVERRUN: overrun_of[kind] = 1'b1;
          `VRX_ABORT_CANCEL: cancel_of[kind] = 1'b1;
          default: ;
        endcase
      end
    end
  end

  cover_dispatch_search :
  cover property (start && win_type == `VRX_TYPE_SEARCH);
  cover_dispatch_sync :
  cover property (start && win_type == `VRX_TYPE_SYNC);
  cover_dispatch_header :
  cover property (start && win_type == `VRX_TYPE_HEADER);
  cover_dispatch_training :
  cover property (start && win_type == `VRX_TYPE_TRAINING);
  cover_dispatch_payload :
  cover property (start && win_type == `VRX_TYPE_PAYLOAD);

  // Only a search job is preempted, by a header or a payload job
  cover_preempt_by_header :
  cover property (preempt && win_type == `VRX_TYPE_HEADER);
  cover_preempt_by_payload :
  cover property (preempt && win_type == `VRX_TYPE_PAYLOAD);

  cover_overflow_search :
  cover property (overwrite_of[`VRX_TYPE_SEARCH]);
  cover_overflow_sync :
  cover property (overwrite_of[`VRX_TYPE_SYNC]);
  cover_overflow_header :
  cover property (overwrite_of[`VRX_TYPE_HEADER]);
  cover_overflow_training :
  cover property (overwrite_of[`VRX_TYPE_TRAINING]);
  cover_overflow_payload :
  cover property (overwrite_of[`VRX_TYPE_PAYLOAD]);

  // Only the jobs that reserve output room can wait for it
  cover_overrun_header :
  cover property (overrun_of[`VRX_TYPE_HEADER]);
  cover_overrun_payload :
  cover property (overrun_of[`VRX_TYPE_PAYLOAD]);

  cover_cancel_search :
  cover property (cancel_of[`VRX_TYPE_SEARCH]);
  cover_cancel_sync :
  cover property (cancel_of[`VRX_TYPE_SYNC]);
  cover_cancel_header :
  cover property (cancel_of[`VRX_TYPE_HEADER]);
  cover_cancel_training :
  cover property (cancel_of[`VRX_TYPE_TRAINING]);
  cover_cancel_payload :
  cover property (cancel_of[`VRX_TYPE_PAYLOAD]);

endmodule

bind vrx_sched vrx_cover_sched #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_cover_sched (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .preempt        (preempt),
    .win_type       (win_type),
    .abort_set      (abort_set),
    .abort_set_cause(abort_set_cause),
    .slot_desc      (slot_desc)
);

// Per-channel context store of vrx_sync
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_store #(
    parameter NUM_CHANNELS = 8
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [  NUM_CHANNELS-1:0] cfg_enable,
    input  wire [               2:0] sel,
    input  wire                      activate,
    input  wire                      store,
    input  wire                      store_off,
    input  wire [    `VRX_CTX_W-1:0] store_work,
    input  wire                      store_active,
    input  wire                      store_cancel,
    input  wire                      store_outstanding,
    input  wire                      store_gen,
    output wire [    `VRX_CTX_W-1:0] load_work,
    output wire                      load_active,
    output wire                      load_cancel,
    output wire                      load_outstanding,
    output wire                      load_gen,
    output wire [  NUM_CHANNELS-1:0] off_pending,
    output wire [  NUM_CHANNELS-1:0] on_pending,
    output wire [  NUM_CHANNELS-1:0] ch_active,
    output wire [  NUM_CHANNELS-1:0] ch_cancel,
    output wire [3*NUM_CHANNELS-1:0] ch_state,
    output wire [  NUM_CHANNELS-1:0] ch_pending
);

  localparam NC = NUM_CHANNELS;
  localparam CTX_W = `VRX_CTX_W;

  reg [NC-1:0] active_reg;
  reg [NC-1:0] active_next;
  reg [NC-1:0] cancel_reg;
  reg [NC-1:0] cancel_next;
  reg [NC-1:0] outstanding_reg;
  reg [NC-1:0] outstanding_next;
  reg [NC-1:0] gen_reg;
  reg [NC-1:0] gen_next;
  reg [NC-1:0] off_request_reg;
  reg [NC-1:0] off_request_next;
  reg [NC*CTX_W-1:0] ctx_reg;
  reg [NC*CTX_W-1:0] ctx_next;

  reg [NC-1:0] sel_mask;
  reg [3*NC-1:0] state_all;
  integer c;
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      sel_mask[c] = (sel == c[2:0]);
      state_all[c*3+:3] = ctx_reg[c*CTX_W+`VRX_CTX_STATE_LSB+:3];
    end
  end

  always @(*) begin
    active_next = active_reg;
    cancel_next = cancel_reg;
    outstanding_next = outstanding_reg;
    gen_next = gen_reg;
    ctx_next = ctx_reg;
    off_request_next = (off_request_reg | (~cfg_enable & active_reg & ~cancel_reg)) &
        ~(sel_mask & {NC{store_off}});

    // vrx_sched takes no job for an inactive channel, so the channel goes
    // active before its first job is offered
    if (activate) begin
      active_next = active_reg | sel_mask;
      ctx_next[sel*CTX_W+`VRX_CTX_STATE_LSB+:3] = `VRX_STATE_SEARCH;
    end

    if (store) begin
      ctx_next[sel*CTX_W+:CTX_W] = store_work;
      active_next = (active_reg & ~sel_mask) | (sel_mask & {NC{store_active}});
      cancel_next = (cancel_reg & ~sel_mask) | (sel_mask & {NC{store_cancel}});
      outstanding_next = (outstanding_reg & ~sel_mask) | (sel_mask & {NC{store_outstanding}});
      gen_next = (gen_reg & ~sel_mask) | (sel_mask & {NC{store_gen}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= {NC{1'b0}};
      cancel_reg <= {NC{1'b0}};
      outstanding_reg <= {NC{1'b0}};
      gen_reg <= {NC{1'b0}};
      off_request_reg <= {NC{1'b0}};
      ctx_reg <= {NC * CTX_W{1'b0}};
    end else begin
      active_reg <= active_next;
      cancel_reg <= cancel_next;
      outstanding_reg <= outstanding_next;
      gen_reg <= gen_next;
      off_request_reg <= off_request_next;
      ctx_reg <= ctx_next;
    end
  end

  assign load_work = ctx_reg[sel*CTX_W+:CTX_W];
  assign load_active = |(active_reg & sel_mask);
  assign load_cancel = |(cancel_reg & sel_mask);
  assign load_outstanding = |(outstanding_reg & sel_mask);
  assign load_gen = |(gen_reg & sel_mask);

  assign off_pending = off_request_reg & active_reg & ~cancel_reg;
  assign on_pending = cfg_enable & ~active_reg & ~cancel_reg;
  assign ch_active = active_reg;
  assign ch_cancel = cancel_reg;
  assign ch_state = state_all;
  assign ch_pending = cfg_enable & (cancel_reg | off_request_reg);

endmodule

// Per-channel context store of vrx_sync. Every channel keeps its own context
// word, written through a one-hot enable decoded from sel and read back through
// an AND-OR select. Only the channel flags and the STATE field have a reset,
// because enabling a channel rewrites its whole word before any other field is
// read.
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
    input  wire                      store_paired,
    input  wire                      store_gen,
    input  wire                      store_held,
    input  wire [               1:0] store_held_cause,
    output wire [    `VRX_CTX_W-1:0] load_work,
    output wire                      load_active,
    output wire                      load_cancel,
    output wire                      load_outstanding,
    output wire                      load_paired,
    output wire                      load_gen,
    output wire                      load_held,
    output wire [               1:0] load_held_cause,
    output wire [  NUM_CHANNELS-1:0] off_pending,
    output wire [  NUM_CHANNELS-1:0] on_pending,
    output wire [  NUM_CHANNELS-1:0] ch_active,
    output wire [  NUM_CHANNELS-1:0] ch_cancel,
    output wire [  NUM_CHANNELS-1:0] ch_live,
    output wire [3*NUM_CHANNELS-1:0] ch_state,
    output wire [  NUM_CHANNELS-1:0] ch_pending
);

  localparam NC = NUM_CHANNELS;
  localparam CTX_W = `VRX_CTX_W;
  localparam STATE_W = 3;

  reg [NC-1:0] active_reg;
  reg [NC-1:0] active_next;
  reg [NC-1:0] cancel_reg;
  reg [NC-1:0] cancel_next;
  reg [NC-1:0] outstanding_reg;
  reg [NC-1:0] outstanding_next;
  reg [NC-1:0] paired_reg;
  reg [NC-1:0] paired_next;
  reg [NC-1:0] gen_reg;
  reg [NC-1:0] gen_next;
  reg [NC-1:0] held_reg;
  reg [NC-1:0] held_next;
  reg [2*NC-1:0] held_cause_reg;
  reg [2*NC-1:0] held_cause_next;
  reg [NC-1:0] off_request_reg;
  reg [NC-1:0] off_request_next;

  reg [NC-1:0] sel_mask;
  wire [NC-1:0] write_mask = sel_mask & {NC{store}};
  wire [NC-1:0] activate_mask = sel_mask & {NC{activate}};
  wire [NC*CTX_W-1:0] context_all;
  wire [NC*STATE_W-1:0] state_all;
  reg [CTX_W-1:0] load_word;
  reg [1:0] load_cause;

  integer c;
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) sel_mask[c] = (sel == c[2:0]);
  end

  // Channel flags
  always @(*) begin
    active_next = active_reg;
    cancel_next = cancel_reg;
    outstanding_next = outstanding_reg;
    paired_next = paired_reg;
    gen_next = gen_reg;
    held_next = held_reg;
    held_cause_next = held_cause_reg;
    off_request_next = (off_request_reg | (~cfg_enable & active_reg & ~cancel_reg)) &
        ~(sel_mask & {NC{store_off}});

    // vrx_sched takes no job for an inactive channel, so the channel goes
    // active before its first job is offered
    if (activate) active_next = active_reg | sel_mask;

    if (store) begin
      active_next = (active_reg & ~sel_mask) | (sel_mask & {NC{store_active}});
      cancel_next = (cancel_reg & ~sel_mask) | (sel_mask & {NC{store_cancel}});
      outstanding_next = (outstanding_reg & ~sel_mask) | (sel_mask & {NC{store_outstanding}});
      paired_next = (paired_reg & ~sel_mask) | (sel_mask & {NC{store_paired}});
      gen_next = (gen_reg & ~sel_mask) | (sel_mask & {NC{store_gen}});
      held_next = (held_reg & ~sel_mask) | (sel_mask & {NC{store_held}});
      for (c = 0; c < NC; c = c + 1) begin
        if (sel_mask[c]) held_cause_next[c*2+:2] = store_held_cause;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= {NC{1'b0}};
      cancel_reg <= {NC{1'b0}};
      outstanding_reg <= {NC{1'b0}};
      paired_reg <= {NC{1'b0}};
      gen_reg <= {NC{1'b0}};
      held_reg <= {NC{1'b0}};
      held_cause_reg <= {(2 * NC) {1'b0}};
      off_request_reg <= {NC{1'b0}};
    end else begin
      active_reg <= active_next;
      cancel_reg <= cancel_next;
      outstanding_reg <= outstanding_next;
      paired_reg <= paired_next;
      gen_reg <= gen_next;
      held_reg <= held_next;
      held_cause_reg <= held_cause_next;
      off_request_reg <= off_request_next;
    end
  end

  // Context words
  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_channel
      reg [  CTX_W-1:0] data_reg;
      reg [STATE_W-1:0] state_reg;
      reg [STATE_W-1:0] state_next;
      reg [  CTX_W-1:0] context_word;

      always @(*) begin
        state_next = state_reg;
        if (activate_mask[g]) state_next = `VRX_STATE_SEARCH;
        if (write_mask[g]) state_next = store_work[`VRX_CTX_STATE];
      end

      always @(posedge clk) begin
        if (!rst_n) state_reg <= `VRX_STATE_IDLE;
        else state_reg <= state_next;
      end

      always @(posedge clk) begin
        if (write_mask[g]) data_reg <= store_work;
      end

      // The STATE bits of data_reg are never read, so synthesis drops them
      always @(*) begin
        context_word = data_reg;
        context_word[`VRX_CTX_STATE] = state_reg;
      end

      assign context_all[g*CTX_W+:CTX_W]   = context_word;
      assign state_all[g*STATE_W+:STATE_W] = state_reg;
    end
  endgenerate

  // Read select
  always @(*) begin
    load_word  = {CTX_W{1'b0}};
    load_cause = 2'd0;
    for (c = 0; c < NC; c = c + 1) begin
      load_word  = load_word | (context_all[c*CTX_W+:CTX_W] & {CTX_W{sel_mask[c]}});
      load_cause = load_cause | (held_cause_reg[c*2+:2] & {2{sel_mask[c]}});
    end
  end

  assign load_work = load_word;
  assign load_active = |(active_reg & sel_mask);
  assign load_cancel = |(cancel_reg & sel_mask);
  assign load_outstanding = |(outstanding_reg & sel_mask);
  assign load_paired = |(paired_reg & sel_mask);
  assign load_gen = |(gen_reg & sel_mask);
  assign load_held = |(held_reg & sel_mask);
  assign load_held_cause = load_cause;

  assign off_pending = off_request_reg & active_reg & ~cancel_reg;
  assign on_pending = cfg_enable & ~active_reg & ~cancel_reg;
  assign ch_active = active_reg;
  assign ch_cancel = cancel_reg;
  // ch_live falls with the disabling write, while ch_active stays high until
  // the last job of the channel has retired
  assign ch_live = active_reg & cfg_enable & ~cancel_reg & ~off_request_reg;
  assign ch_state = state_all;
  assign ch_pending = cfg_enable & (cancel_reg | off_request_reg);

endmodule

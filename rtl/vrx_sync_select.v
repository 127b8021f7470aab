// Settings and timestamp capture of the selected channel, and the fresh context
// of a channel being enabled
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_select #(
    parameter        NUM_CHANNELS = 8,
    parameter        MAX_SF       = 12,
    parameter [31:0] INDEX_START  = 32'd0
) (
    input  wire [                2:0] sel,
    input  wire [   NUM_CHANNELS-1:0] cfg_eq_capture,
    input  wire [ 4*NUM_CHANNELS-1:0] cfg_sf,
    input  wire [ 2*NUM_CHANNELS-1:0] cfg_bw,
    input  wire [ 2*NUM_CHANNELS-1:0] cfg_det_log2k,
    input  wire [ 3*NUM_CHANNELS-1:0] cfg_cap_k,
    input  wire [12*NUM_CHANNELS-1:0] cfg_cap_thr,
    input  wire [12*NUM_CHANNELS-1:0] cfg_s1,
    input  wire [12*NUM_CHANNELS-1:0] cfg_s2,
    input  wire [ 5*NUM_CHANNELS-1:0] cfg_llr_shift,
    input  wire [64*NUM_CHANNELS-1:0] cap_timestamp,
    input  wire [32*NUM_CHANNELS-1:0] cap_index,
    output reg  [     `VRX_CTX_W-1:0] fresh_work,
    output reg  [                2:0] sel_cap_k,
    output reg  [               11:0] sel_cap_thr,
    output reg  [               63:0] sel_cap_timestamp,
    output wire [               23:0] sel_cap_index
);

  localparam NC = NUM_CHANNELS;
  localparam SLOT_W = `VRX_SLOT_W;
  localparam RING_LOG2 = (MAX_SF > 9) ? MAX_SF : 9;
  localparam [31:0] RING_LEN_FULL = 32'd3 << (RING_LOG2 - 1);
  localparam [31:0] START_SLOT_FULL = INDEX_START % RING_LEN_FULL;
  localparam [SLOT_W-1:0] START_SLOT = START_SLOT_FULL[SLOT_W-1:0];
  localparam [3:0] SF_MIN = 4'd7;
  localparam [31:0] MAX_SF_FULL = MAX_SF;
  localparam [3:0] SF_MAX = MAX_SF_FULL[3:0];
  localparam [1:0] RATE_MAX = 2'd2;
  localparam [1:0] LOG2K_MIN = 2'd1;
  localparam [1:0] LOG2K_MAX = 2'd2;
  localparam [11:0] CAP_THR_MIN = 12'd96;

  // One-hot AND-OR selects over the channels
  reg [3:0] sf;
  reg [1:0] bw;
  reg [1:0] log2k;
  reg [11:0] cap_thr;
  reg [11:0] s1;
  reg [11:0] s2;
  reg [4:0] llr_shift;
  reg eq_capture;
  reg [31:0] index;
  reg hit;
  integer c;
  always @(*) begin
    sf = 4'd0;
    bw = 2'd0;
    log2k = 2'd0;
    s1 = 12'd0;
    s2 = 12'd0;
    llr_shift = 5'd0;
    eq_capture = 1'b0;
    index = 32'd0;
    sel_cap_k = 3'd0;
    cap_thr = 12'd0;
    sel_cap_timestamp = 64'd0;
    for (c = 0; c < NC; c = c + 1) begin
      hit = (sel == c[2:0]);
      sf = sf | (cfg_sf[c*4+:4] & {4{hit}});
      bw = bw | (cfg_bw[c*2+:2] & {2{hit}});
      log2k = log2k | (cfg_det_log2k[c*2+:2] & {2{hit}});
      s1 = s1 | (cfg_s1[c*12+:12] & {12{hit}});
      s2 = s2 | (cfg_s2[c*12+:12] & {12{hit}});
      llr_shift = llr_shift | (cfg_llr_shift[c*5+:5] & {5{hit}});
      eq_capture = eq_capture | (cfg_eq_capture[c] & hit);
      index = index | (cap_index[c*32+:32] & {32{hit}});
      sel_cap_k = sel_cap_k | (cfg_cap_k[c*3+:3] & {3{hit}});
      cap_thr = cap_thr | (cfg_cap_thr[c*12+:12] & {12{hit}});
      sel_cap_timestamp = sel_cap_timestamp | (cap_timestamp[c*64+:64] & {64{hit}});
    end
  end

  // OFFSET keeps the low 24 bits of an index, because INDEX_MOD is a multiple of 2^24
  assign sel_cap_index = index[23:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] index_unused = index[31:24];
  /* verilator lint_on UNUSEDSIGNAL */

  // Out-of-range mode fields act as the nearest legal value
  always @(*) begin
    fresh_work = {`VRX_CTX_W{1'b0}};
    fresh_work[`VRX_CTX_SF] = (sf < SF_MIN) ? SF_MIN : (sf > SF_MAX) ? SF_MAX : sf;
    fresh_work[`VRX_CTX_RATE] = (bw > RATE_MAX) ? RATE_MAX : bw;
    fresh_work[`VRX_CTX_LOG2K] = (log2k < LOG2K_MIN) ? LOG2K_MIN :
        (log2k > LOG2K_MAX) ? LOG2K_MAX : log2k;
    fresh_work[`VRX_CTX_S1] = s1;
    fresh_work[`VRX_CTX_S2] = s2;
    fresh_work[`VRX_CTX_EQ] = eq_capture;
    fresh_work[`VRX_CTX_LLR_SHIFT] = llr_shift;
    fresh_work[`VRX_CTX_START] = INDEX_START;
    fresh_work[`VRX_CTX_SLOT] = START_SLOT;
    fresh_work[`VRX_CTX_STATE] = `VRX_STATE_SEARCH;
  end

  // A threshold that a packet's own header windows could pass acts as the floor
  always @(*) begin
    sel_cap_thr = (cap_thr < CAP_THR_MIN) ? CAP_THR_MIN : cap_thr;
  end

endmodule

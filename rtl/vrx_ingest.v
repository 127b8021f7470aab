`include "vrx_defs.vh"

// Sample ingest. A sample accepted while its channel is live (active, enabled and
// with no disable under way) is derotated by the channel's NCO, scaled by the
// channel gain, rounded, clamped to 10-bit I and Q, and written to the ring unless
// the channel is deactivated first. Any other sample is dropped and counted. A
// sample walks a fixed 12-step pipeline with one shared multiplier for its six
// products, so the input takes one sample every 8 cycles. The ring port is shared
// with the FFT's read requests, and a write always wins.
module vrx_ingest #(
    parameter        NUM_CHANNELS = 8,
    parameter        MAX_SF       = 12,
    parameter [31:0] INDEX_START  = 32'd0
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [47:0] s_axis_tdata,
    input  wire [ 2:0] s_axis_tuser,

    input wire [   NUM_CHANNELS-1:0] ch_active,
    input wire [   NUM_CHANNELS-1:0] ch_live,
    input wire [32*NUM_CHANNELS-1:0] cfg_nco_freq,
    input wire [16*NUM_CHANNELS-1:0] cfg_gain,
    input wire [               63:0] timestamp,

    input  wire        ring_rd_valid,
    output wire        ring_rd_ready,
    input  wire [ 2:0] ring_rd_ch,
    input  wire [12:0] ring_rd_slot,
    output wire        ring_rd_data_valid,
    output wire [19:0] ring_rd_data,

    output wire [32*NUM_CHANNELS-1:0] write_count,
    output wire [64*NUM_CHANNELS-1:0] cap_timestamp,
    output wire [32*NUM_CHANNELS-1:0] cap_index,
    output wire [   NUM_CHANNELS-1:0] ev_dropped,
    output wire [   NUM_CHANNELS-1:0] ev_saturated,
    output wire                       ev_absent
);

  // Widths
  localparam CH_W = 3;
  localparam CH_SLOTS = 1 << CH_W;
  localparam SAMPLE_W = 24;
  localparam FREQ_W = 32;
  localparam GAIN_W = 16;
  localparam TS_W = `VRX_TIMESTAMP_W;
  localparam INDEX_W = `VRX_INDEX_W;
  localparam SLOT_W = `VRX_SLOT_W;
  localparam WORD_W = `VRX_RING_WORD_W;
  localparam TABLE_AW = 9;
  localparam MAG_W = 15;
  localparam COEF_W = 16;
  localparam MULT_A_W = 25;
  localparam MULT_B_W = 17;
  localparam PRODUCT_W = MULT_A_W + MULT_B_W;
  localparam ROT_W = 40;
  localparam ROT_SHIFT = 15;
  localparam ROTATED_W = ROT_W - ROT_SHIFT;
  localparam GAIN_SHIFT = 22;
  localparam SCALED_W = PRODUCT_W - GAIN_SHIFT;
  localparam Y_W = WORD_W / 2;
  localparam CAPTURE_LOG2 = 8;

  // Rounding constants
  localparam [ROT_W-1:0] ROUND_ROTATE = 1 << (ROT_SHIFT - 1);
  localparam [PRODUCT_W-1:0] ROUND_GAIN = 1 << (GAIN_SHIFT - 1);

  // Ring geometry
  localparam RING_LOG2 = (MAX_SF > 9) ? MAX_SF : 9;
  localparam RING_LEN = 3 << (RING_LOG2 - 1);
  localparam RING_DEPTH = NUM_CHANNELS * RING_LEN;
  localparam RING_AW = $clog2(RING_DEPTH);
  localparam [INDEX_W-1:0] INDEX_LAST = `VRX_INDEX_MOD - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = RING_LEN - 1;
  localparam SLOT_START_VALUE = INDEX_START % RING_LEN;
  localparam [SLOT_W-1:0] SLOT_START = SLOT_START_VALUE[SLOT_W-1:0];

  // One sample every 8 cycles
  localparam [2:0] GAP_RELOAD = 3'd7;

  // Pipeline steps, numbered by cycles after acceptance
  localparam STEP_LOAD = 1;
  localparam STEP_COS = 2;
  localparam STEP_SIN = 3;
  localparam STEP_MUL_I_COS = 3;
  localparam STEP_MUL_Q_SIN = 4;
  localparam STEP_MUL_Q_COS = 5;
  localparam STEP_MUL_I_SIN = 6;
  localparam STEP_MUL_I_GAIN = 7;
  localparam STEP_HANDOVER = 8;
  localparam STEP_MUL_Q_GAIN = 9;
  localparam STEP_SATURATE_I = 10;
  localparam STEP_DECIDE = 11;
  localparam STEPS = STEP_DECIDE;
  localparam PRODUCT_LATENCY = 2;

  // Input handshake
  reg tready_reg;
  reg tready_next;
  reg [2:0] gap_count_reg;
  reg [2:0] gap_count_next;

  wire accept = s_axis_tvalid && s_axis_tready;
  wire [CH_W-1:0] ch_in = s_axis_tuser;
  wire present_in = ({29'd0, ch_in} < NUM_CHANNELS);

  always @* begin
    gap_count_next = gap_count_reg;
    if (accept) gap_count_next = GAP_RELOAD;
    else if (gap_count_reg != 3'd0) gap_count_next = gap_count_reg - 3'd1;
    tready_next = !accept && (gap_count_reg <= 3'd1);
  end

  // The flop resets high and is gated by rst_n, so tready is low in every reset
  // cycle and high in the first cycle after it
  assign s_axis_tready = tready_reg && rst_n;

  // Channel activity, padded to every channel number
  wire [CH_SLOTS-1:0] active_all;
  wire [CH_SLOTS-1:0] live_all;
  reg [NUM_CHANNELS-1:0] active_prev_reg;
  wire [NUM_CHANNELS-1:0] rise = ch_active & ~active_prev_reg;

  genvar pad;
  generate
    for (pad = 0; pad < CH_SLOTS; pad = pad + 1) begin : g_active
      if (pad < NUM_CHANNELS) begin : g_present
        assign active_all[pad] = ch_active[pad];
        assign live_all[pad]   = ch_live[pad];
      end else begin : g_absent
        assign active_all[pad] = 1'b0;
        assign live_all[pad]   = 1'b0;
      end
    end
  endgenerate

  // Step flags and per-sample control
  reg [STEPS:1] step_reg;
  reg keep_early_reg;
  reg keep_early_next;
  reg keep_late_reg;
  reg keep_late_next;
  reg absent_reg;
  reg absent_late_reg;
  reg [CH_W-1:0] ch_reg;
  reg [CH_W-1:0] ch_late_reg;
  reg write_reg;
  reg write_next;
  reg dropped_next;

  // A sample is written only if its channel is live at acceptance and stays
  // active up to the write decision. A disable and re-enable while it is in
  // flight would otherwise put it at the new start index.
  always @* begin
    if (accept) keep_early_next = present_in && live_all[ch_in];
    else keep_early_next = keep_early_reg && active_all[ch_reg];

    if (step_reg[STEP_HANDOVER]) keep_late_next = keep_early_reg && active_all[ch_reg];
    else keep_late_next = keep_late_reg && active_all[ch_late_reg];

    write_next   = step_reg[STEP_DECIDE] && keep_late_reg && active_all[ch_late_reg];
    dropped_next = step_reg[STEP_DECIDE] && !absent_late_reg && !write_next;
  end

  // Per-channel state
  reg [FREQ_W*NUM_CHANNELS-1:0] phase_reg;
  reg [FREQ_W*NUM_CHANNELS-1:0] phase_next;
  reg [INDEX_W*NUM_CHANNELS-1:0] write_count_reg;
  reg [INDEX_W*NUM_CHANNELS-1:0] write_count_next;
  reg [SLOT_W*NUM_CHANNELS-1:0] slot_reg;
  reg [SLOT_W*NUM_CHANNELS-1:0] slot_next;
  reg [INDEX_W*NUM_CHANNELS-1:0] cap_index_reg;
  reg [INDEX_W*NUM_CHANNELS-1:0] cap_index_next;
  reg [TS_W*NUM_CHANNELS-1:0] cap_timestamp_reg;
  reg [TS_W*NUM_CHANNELS-1:0] cap_timestamp_next;

  // Sample registers
  reg signed [SAMPLE_W-1:0] x_i_reg;
  reg signed [SAMPLE_W-1:0] x_q_reg;
  reg [TS_W-1:0] stamp_reg;
  reg [TS_W-1:0] stamp_late_reg;
  reg [GAIN_W-1:0] gain_reg;
  reg [GAIN_W-1:0] gain_late_reg;
  reg [FREQ_W-1:0] freq_reg;
  reg [FREQ_W-1:0] phase_sel_reg;
  reg [TABLE_AW-1:0] cos_addr_reg;
  reg [TABLE_AW-1:0] sin_addr_reg;
  reg cos_neg_reg;
  reg sin_neg_reg;
  reg signed [COEF_W-1:0] cos_reg;
  reg signed [COEF_W-1:0] sin_reg;
  reg signed [COEF_W-1:0] neg_sin_reg;
  reg signed [ROT_W-1:0] partial_reg;
  reg signed [ROTATED_W-1:0] rotated_i_reg;
  reg signed [ROTATED_W-1:0] rotated_q_reg;
  reg signed [SCALED_W-1:0] scaled_i_reg;
  reg signed [SCALED_W-1:0] scaled_q_reg;
  reg [Y_W-1:0] y_i_reg;
  reg sat_i_reg;
  reg [INDEX_W-1:0] index_reg;
  reg [INDEX_W-1:0] index_inc_reg;
  reg [SLOT_W-1:0] slot_sel_reg;
  reg [SLOT_W-1:0] slot_inc_reg;

  // Channel selection
  reg [FREQ_W-1:0] freq_in;
  reg [GAIN_W-1:0] gain_in;
  reg [FREQ_W-1:0] phase_sel;
  reg [INDEX_W-1:0] index_sel;
  reg [SLOT_W-1:0] slot_sel;

  always @* begin : p_select
    integer c;
    freq_in   = {FREQ_W{1'b0}};
    gain_in   = {GAIN_W{1'b0}};
    phase_sel = {FREQ_W{1'b0}};
    index_sel = {INDEX_W{1'b0}};
    slot_sel  = {SLOT_W{1'b0}};
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (ch_in == c[CH_W-1:0]) begin
        freq_in = cfg_nco_freq[c*FREQ_W+:FREQ_W];
        gain_in = cfg_gain[c*GAIN_W+:GAIN_W];
      end
      if (ch_reg == c[CH_W-1:0]) phase_sel = phase_reg[c*FREQ_W+:FREQ_W];
      if (ch_late_reg == c[CH_W-1:0]) begin
        index_sel = write_count_reg[c*INDEX_W+:INDEX_W];
        slot_sel  = slot_reg[c*SLOT_W+:SLOT_W];
      end
    end
  end

  // Table addresses with quadrant folding
  wire [1:0] quadrant = phase_sel[31:30];
  wire [TABLE_AW-1:0] offset = {1'b0, phase_sel[29:22]};
  wire [TABLE_AW-1:0] offset_comp = 9'd256 - offset;
  wire [TABLE_AW-1:0] cos_addr = quadrant[0] ? offset : offset_comp;
  wire [TABLE_AW-1:0] sin_addr = quadrant[0] ? offset_comp : offset;

  // Table lookup, cos first then sin
  wire [TABLE_AW-1:0] table_addr = step_reg[STEP_COS] ? cos_addr_reg : sin_addr_reg;
  wire [MAG_W-1:0] table_value;
  wire signed [COEF_W-1:0] coef_pos = {1'b0, table_value};
  wire signed [COEF_W-1:0] coef_neg = -coef_pos;

  vrx_nco_table u_table (
      .addr (table_addr),
      .value(table_value)
  );

  // Phase advance
  wire [FREQ_W-1:0] phase_sum = phase_sel_reg + freq_reg;

  // Multiplier operands
  reg signed [MULT_A_W-1:0] mult_a;
  reg signed [MULT_B_W-1:0] mult_b;
  wire signed [PRODUCT_W-1:0] product;

  always @* begin
    mult_a = {x_i_reg[SAMPLE_W-1], x_i_reg};
    mult_b = {cos_reg[COEF_W-1], cos_reg};
    if (step_reg[STEP_MUL_Q_SIN]) begin
      mult_a = {x_q_reg[SAMPLE_W-1], x_q_reg};
      mult_b = {sin_reg[COEF_W-1], sin_reg};
    end else if (step_reg[STEP_MUL_Q_COS]) begin
      mult_a = {x_q_reg[SAMPLE_W-1], x_q_reg};
      mult_b = {cos_reg[COEF_W-1], cos_reg};
    end else if (step_reg[STEP_MUL_I_SIN]) begin
      mult_a = {x_i_reg[SAMPLE_W-1], x_i_reg};
      mult_b = {neg_sin_reg[COEF_W-1], neg_sin_reg};
    end else if (step_reg[STEP_MUL_I_GAIN]) begin
      mult_a = rotated_i_reg;
      mult_b = {1'b0, gain_reg};
    end else if (step_reg[STEP_MUL_Q_GAIN]) begin
      mult_a = rotated_q_reg;
      mult_b = {1'b0, gain_late_reg};
    end
  end

  vrx_mult #(
      .A_W(MULT_A_W),
      .B_W(MULT_B_W)
  ) u_mult (
      .clk  (clk),
      .in_a (mult_a),
      .in_b (mult_b),
      .out_p(product)
  );

  // Rotation sums. A rotated product fits 39 bits, and the low bits of the sum only carry.
  wire signed [ROT_W-1:0] rot_product = product[ROT_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ROT_W-1:0] rot_sum = partial_reg + rot_product;
  wire signed [PRODUCT_W-1:0] scale_sum = product + ROUND_GAIN;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROTATED_W-1:0] rotated = rot_sum[ROT_W-1:ROT_SHIFT];
  wire signed [SCALED_W-1:0] scaled = scale_sum[PRODUCT_W-1:GAIN_SHIFT];

  // Clamp to [-512, 511]
  function [Y_W:0] saturate;
    input [SCALED_W-1:0] value;
    begin
      if (value[SCALED_W-1:Y_W-1] == {(SCALED_W - Y_W + 1) {1'b0}} ||
          value[SCALED_W-1:Y_W-1] == {(SCALED_W - Y_W + 1) {1'b1}})
        saturate = {1'b0, value[Y_W-1:0]};
      else if (value[SCALED_W-1]) saturate = {1'b1, 1'b1, {(Y_W - 1) {1'b0}}};
      else saturate = {1'b1, 1'b0, {(Y_W - 1) {1'b1}}};
    end
  endfunction

  wire [Y_W:0] y_q_sat = saturate(scaled_q_reg);
  wire [Y_W:0] y_i_sat = saturate(scaled_i_reg);

  // Per-channel next state
  reg [NUM_CHANNELS-1:0] ev_dropped_next;
  reg [NUM_CHANNELS-1:0] ev_saturated_next;

  always @* begin : p_channel_next
    integer c;
    ev_dropped_next = {NUM_CHANNELS{1'b0}};
    ev_saturated_next = {NUM_CHANNELS{1'b0}};
    phase_next = phase_reg;
    write_count_next = write_count_reg;
    slot_next = slot_reg;
    cap_index_next = cap_index_reg;
    cap_timestamp_next = cap_timestamp_reg;
    for (c = 0; c < NUM_CHANNELS; c = c + 1) begin
      if (step_reg[STEP_COS] && keep_early_reg && ch_reg == c[CH_W-1:0]) begin
        phase_next[c*FREQ_W+:FREQ_W] = phase_sum;
      end

      if (dropped_next && ch_late_reg == c[CH_W-1:0]) ev_dropped_next[c] = 1'b1;

      if (write_reg && ch_late_reg == c[CH_W-1:0]) begin
        ev_saturated_next[c] = sat_i_reg || y_q_sat[Y_W];
        write_count_next[c*INDEX_W+:INDEX_W] = index_inc_reg;
        slot_next[c*SLOT_W+:SLOT_W] = slot_inc_reg;
        if (index_reg[CAPTURE_LOG2-1:0] == {CAPTURE_LOG2{1'b0}}) begin
          cap_index_next[c*INDEX_W+:INDEX_W] = index_reg;
          cap_timestamp_next[c*TS_W+:TS_W]   = stamp_late_reg;
        end
      end

      if (rise[c]) begin
        phase_next[c*FREQ_W+:FREQ_W] = {FREQ_W{1'b0}};
        write_count_next[c*INDEX_W+:INDEX_W] = INDEX_START;
        slot_next[c*SLOT_W+:SLOT_W] = SLOT_START;
      end
    end
  end

  // Ring port
  reg rd_pending_reg;
  reg rd_data_valid_reg;
  reg req_valid_reg;
  reg req_we_reg;
  reg [CH_W-1:0] req_ch_reg;
  reg [SLOT_W-1:0] req_slot_reg;
  reg [WORD_W-1:0] req_wdata_reg;
  reg [NUM_CHANNELS-1:0] ev_dropped_reg;
  reg [NUM_CHANNELS-1:0] ev_saturated_reg;
  reg ev_absent_reg;

  wire rd_accept = ring_rd_valid && ring_rd_ready;

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      tready_reg <= 1'b1;
      gap_count_reg <= 3'd0;
      active_prev_reg <= {NUM_CHANNELS{1'b0}};
      step_reg <= {STEPS{1'b0}};
      keep_early_reg <= 1'b0;
      keep_late_reg <= 1'b0;
      absent_reg <= 1'b0;
      absent_late_reg <= 1'b0;
      ch_reg <= {CH_W{1'b0}};
      ch_late_reg <= {CH_W{1'b0}};
      write_reg <= 1'b0;
      phase_reg <= {FREQ_W * NUM_CHANNELS{1'b0}};
      write_count_reg <= {NUM_CHANNELS{INDEX_START}};
      slot_reg <= {NUM_CHANNELS{SLOT_START}};
      cap_index_reg <= {INDEX_W * NUM_CHANNELS{1'b0}};
      cap_timestamp_reg <= {TS_W * NUM_CHANNELS{1'b0}};
      rd_pending_reg <= 1'b0;
      rd_data_valid_reg <= 1'b0;
      req_valid_reg <= 1'b0;
      req_we_reg <= 1'b0;
      ev_dropped_reg <= {NUM_CHANNELS{1'b0}};
      ev_saturated_reg <= {NUM_CHANNELS{1'b0}};
      ev_absent_reg <= 1'b0;
    end else begin
      tready_reg <= tready_next;
      gap_count_reg <= gap_count_next;
      active_prev_reg <= ch_active;
      step_reg <= {step_reg[STEPS-1:1], accept};
      keep_early_reg <= keep_early_next;
      keep_late_reg <= keep_late_next;
      if (accept) begin
        absent_reg <= !present_in;
        ch_reg <= ch_in;
      end
      if (step_reg[STEP_HANDOVER]) begin
        absent_late_reg <= absent_reg;
        ch_late_reg <= ch_reg;
      end
      write_reg <= write_next;
      phase_reg <= phase_next;
      write_count_reg <= write_count_next;
      slot_reg <= slot_next;
      cap_index_reg <= cap_index_next;
      cap_timestamp_reg <= cap_timestamp_next;
      rd_pending_reg <= rd_accept;
      rd_data_valid_reg <= rd_pending_reg;
      req_valid_reg <= write_reg || rd_accept;
      req_we_reg <= write_reg;
      ev_absent_reg <= step_reg[STEP_DECIDE] && absent_late_reg;
      ev_dropped_reg <= ev_dropped_next;
      ev_saturated_reg <= ev_saturated_next;
    end
  end

  // Datapath registers
  always @(posedge clk) begin
    if (accept) begin
      x_i_reg   <= s_axis_tdata[SAMPLE_W-1:0];
      x_q_reg   <= s_axis_tdata[2*SAMPLE_W-1:SAMPLE_W];
      stamp_reg <= timestamp;
      gain_reg  <= gain_in;
      freq_reg  <= freq_in;
    end

    if (step_reg[STEP_LOAD]) begin
      phase_sel_reg <= phase_sel;
      cos_addr_reg  <= cos_addr;
      sin_addr_reg  <= sin_addr;
      cos_neg_reg   <= quadrant[1] ^ quadrant[0];
      sin_neg_reg   <= quadrant[1];
    end

    if (step_reg[STEP_COS]) cos_reg <= cos_neg_reg ? coef_neg : coef_pos;

    if (step_reg[STEP_SIN]) begin
      sin_reg <= sin_neg_reg ? coef_neg : coef_pos;
      neg_sin_reg <= sin_neg_reg ? coef_pos : coef_neg;
    end

    if (step_reg[STEP_MUL_I_COS+PRODUCT_LATENCY] || step_reg[STEP_MUL_Q_COS+PRODUCT_LATENCY]) begin
      partial_reg <= rot_product + ROUND_ROTATE;
    end
    if (step_reg[STEP_MUL_Q_SIN+PRODUCT_LATENCY]) rotated_i_reg <= rotated;
    if (step_reg[STEP_MUL_I_SIN+PRODUCT_LATENCY]) rotated_q_reg <= rotated;
    if (step_reg[STEP_MUL_I_GAIN+PRODUCT_LATENCY]) scaled_i_reg <= scaled;
    if (step_reg[STEP_MUL_Q_GAIN+PRODUCT_LATENCY]) scaled_q_reg <= scaled;

    // The next sample reloads the early registers 8 cycles after this one, so what
    // is needed after this step moves to late copies
    if (step_reg[STEP_HANDOVER]) begin
      stamp_late_reg <= stamp_reg;
      gain_late_reg  <= gain_reg;
    end

    // W is read here and advanced with the write rather than at acceptance, so a
    // reader that sees the new count finds the word in the ring
    if (step_reg[STEP_SATURATE_I]) begin
      y_i_reg <= y_i_sat[Y_W-1:0];
      sat_i_reg <= y_i_sat[Y_W];
      index_reg <= index_sel;
      slot_sel_reg <= slot_sel;
    end

    if (step_reg[STEP_DECIDE]) begin
      index_inc_reg <= (index_reg == INDEX_LAST) ? {INDEX_W{1'b0}} : index_reg + 1'b1;
      slot_inc_reg  <= (slot_sel_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : slot_sel_reg + 1'b1;
    end

    if (write_reg) begin
      req_ch_reg <= ch_late_reg;
      req_slot_reg <= slot_sel_reg;
      req_wdata_reg <= {y_q_sat[Y_W-1:0], y_i_reg};
    end else if (rd_accept) begin
      req_ch_reg   <= ring_rd_ch;
      req_slot_reg <= ring_rd_slot;
    end
  end

  // Ring address ch * RING_LEN + slot, with RING_LEN = 3 << (RING_LOG2 - 1)
  localparam ADDR_CALC_W = RING_LOG2 + CH_W + 1;
  wire [ADDR_CALC_W-1:0] req_ch_wide = {{(ADDR_CALC_W - CH_W) {1'b0}}, req_ch_reg};
  wire [ADDR_CALC_W-1:0] req_slot_wide = {{(ADDR_CALC_W - SLOT_W) {1'b0}}, req_slot_reg};
  // The bits above RING_AW are zero for every channel below NUM_CHANNELS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_CALC_W-1:0] ring_addr_wide = (req_ch_wide << RING_LOG2) +
      (req_ch_wide << (RING_LOG2 - 1)) + req_slot_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RING_AW-1:0] ring_addr = ring_addr_wide[RING_AW-1:0];
  wire [WORD_W-1:0] ring_rdata;

  vrx_ram_sp #(
      .DEPTH(RING_DEPTH),
      .WIDTH(WORD_W)
  ) u_ring (
      .clk  (clk),
      .en   (req_valid_reg),
      .we   (req_we_reg),
      .addr (ring_addr),
      .wdata(req_wdata_reg),
      .rdata(ring_rdata)
  );

  // Outputs
  assign ring_rd_ready = !write_reg && rst_n;
  assign ring_rd_data_valid = rd_data_valid_reg;
  assign ring_rd_data = ring_rdata;
  assign write_count = write_count_reg;
  assign cap_timestamp = cap_timestamp_reg;
  assign cap_index = cap_index_reg;
  assign ev_dropped = ev_dropped_reg;
  assign ev_saturated = ev_saturated_reg;
  assign ev_absent = ev_absent_reg;

endmodule

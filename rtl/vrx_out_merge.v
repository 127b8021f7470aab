// Output path from the control and LLR streams to m_axis. Control bursts from
// vrx_sync wait in their own FIFO so that vrx_sync never stalls behind an LLR
// burst. The merge moves whole bursts into the LLR FIFO. At a burst boundary
// with both sides waiting it takes the side that did not send the last burst,
// so each side waits behind at most one burst of the other. The LLR FIFO head
// register drives m_axis with one credit returned per accepted beat.
module vrx_out_merge #(
    parameter CTL_DEPTH = 64,
    parameter LLR_DEPTH = 256
) (
    input  wire        clk,
    input  wire        rst_n,
    // control bursts
    input  wire        s_ctl_valid,
    output wire        s_ctl_ready,
    input  wire [63:0] s_ctl_data,
    input  wire        s_ctl_last,
    input  wire [ 2:0] s_ctl_ch,
    input  wire [ 1:0] s_ctl_type,
    // LLR bursts
    input  wire        s_llr_valid,
    output wire        s_llr_ready,
    input  wire [63:0] s_llr_data,
    input  wire [ 7:0] s_llr_keep,
    input  wire        s_llr_last,
    input  wire [ 2:0] s_llr_ch,
    input  wire [ 1:0] s_llr_type,
    // output stream
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [63:0] m_axis_tdata,
    output wire [ 7:0] m_axis_tkeep,
    output wire        m_axis_tlast,
    output wire [ 2:0] m_axis_tid,
    output wire [ 1:0] m_axis_tuser,
    output wire        fifo_pop
);

  // FIFO entry
  localparam DATA_W = 64;
  localparam KEEP_COUNT_W = 3;
  localparam ENTRY_W = DATA_W + KEEP_COUNT_W + 1 + 3 + 2;
  localparam KEEP_LSB = DATA_W;
  localparam LAST_BIT = KEEP_LSB + KEEP_COUNT_W;
  localparam CH_LSB = LAST_BIT + 1;
  localparam TYPE_LSB = CH_LSB + 3;

  // Merge owner
  localparam OWNER_NONE = 2'd0;
  localparam OWNER_CTL = 2'd1;
  localparam OWNER_LLR = 2'd2;

  // Byte count of a contiguous keep, 0 standing for all eight bytes
  function [KEEP_COUNT_W-1:0] keep_count;
    input [7:0] keep;
    begin
      case (keep)
        8'h01:   keep_count = 3'd1;
        8'h03:   keep_count = 3'd2;
        8'h07:   keep_count = 3'd3;
        8'h0F:   keep_count = 3'd4;
        8'h1F:   keep_count = 3'd5;
        8'h3F:   keep_count = 3'd6;
        8'h7F:   keep_count = 3'd7;
        default: keep_count = 3'd0;
      endcase
    end
  endfunction

  function [7:0] keep_mask;
    input [KEEP_COUNT_W-1:0] count;
    begin
      case (count)
        3'd1:    keep_mask = 8'h01;
        3'd2:    keep_mask = 8'h03;
        3'd3:    keep_mask = 8'h07;
        3'd4:    keep_mask = 8'h0F;
        3'd5:    keep_mask = 8'h1F;
        3'd6:    keep_mask = 8'h3F;
        3'd7:    keep_mask = 8'h7F;
        default: keep_mask = 8'hFF;
      endcase
    end
  endfunction

  reg  [        1:0] owner_reg;
  reg  [        1:0] owner_next;
  reg                last_ctl_reg;
  reg                last_ctl_next;
  reg                fifo_pop_reg;

  wire [ENTRY_W-1:0] ctl_entry;
  wire [ENTRY_W-1:0] llr_entry;
  wire [ DATA_W-1:0] llr_data_masked;
  wire               ctl_fifo_valid;
  wire               ctl_fifo_ready;
  wire [ENTRY_W-1:0] ctl_fifo_entry;
  wire               ctl_first;
  wire               take_ctl;
  wire               take_llr;
  wire               merge_valid;
  wire               merge_ready;
  wire [ENTRY_W-1:0] merge_entry;
  wire               merge_beat;
  wire [ENTRY_W-1:0] out_entry;

  genvar byte_index;

  // Entries
  generate
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_llr_byte
      assign llr_data_masked[8*byte_index+:8] = s_llr_data[8*byte_index+:8] &
          {8{s_llr_keep[byte_index]}};
    end
  endgenerate

  assign ctl_entry = {s_ctl_type, s_ctl_ch, s_ctl_last, {KEEP_COUNT_W{1'b0}}, s_ctl_data};
  assign llr_entry = {s_llr_type, s_llr_ch, s_llr_last, keep_count(s_llr_keep), llr_data_masked};

  vrx_fifo #(
      .DEPTH(CTL_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ctl_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_ctl_valid),
      .s_ready(s_ctl_ready),
      .s_data (ctl_entry),
      .m_valid(ctl_fifo_valid),
      .m_ready(ctl_fifo_ready),
      .m_data (ctl_fifo_entry)
  );

  // Burst merge, control first unless it sent the last burst and LLR waits
  assign ctl_first = ctl_fifo_valid && !(last_ctl_reg && s_llr_valid);
  assign take_ctl = (owner_reg == OWNER_CTL) || (owner_reg == OWNER_NONE && ctl_first);
  assign take_llr = (owner_reg == OWNER_LLR) || (owner_reg == OWNER_NONE && !ctl_first);

  assign merge_valid = take_ctl ? ctl_fifo_valid : (take_llr & s_llr_valid);
  assign merge_entry = take_ctl ? ctl_fifo_entry : llr_entry;
  assign merge_beat = merge_valid & merge_ready;

  assign ctl_fifo_ready = take_ctl & merge_ready;
  assign s_llr_ready = take_llr & merge_ready;

  always @* begin
    owner_next = owner_reg;
    last_ctl_next = last_ctl_reg;
    if (merge_beat) begin
      if (merge_entry[LAST_BIT]) begin
        owner_next = OWNER_NONE;
        last_ctl_next = take_ctl;
      end else if (take_ctl) begin
        owner_next = OWNER_CTL;
      end else begin
        owner_next = OWNER_LLR;
      end
    end
  end

  vrx_fifo #(
      .DEPTH(LLR_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_llr_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(merge_valid),
      .s_ready(merge_ready),
      .s_data (merge_entry),
      .m_valid(m_axis_tvalid),
      .m_ready(m_axis_tready),
      .m_data (out_entry)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg    <= OWNER_NONE;
      last_ctl_reg <= 1'b0;
      fifo_pop_reg <= 1'b0;
    end else begin
      owner_reg    <= owner_next;
      last_ctl_reg <= last_ctl_next;
      fifo_pop_reg <= m_axis_tvalid & m_axis_tready;
    end
  end

  // Output stream
  // Side bands are held low without a beat, because the FIFO head register has
  // no reset and they must be known from reset on.
  assign m_axis_tdata = out_entry[DATA_W-1:0];
  assign m_axis_tkeep = keep_mask(out_entry[KEEP_LSB+:KEEP_COUNT_W]) & {8{m_axis_tvalid}};
  assign m_axis_tlast = out_entry[LAST_BIT] & m_axis_tvalid;
  assign m_axis_tid = out_entry[CH_LSB+:3] & {3{m_axis_tvalid}};
  assign m_axis_tuser = out_entry[TYPE_LSB+:2] & {2{m_axis_tvalid}};
  assign fifo_pop = fifo_pop_reg;

endmodule

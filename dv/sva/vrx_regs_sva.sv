// Checker for vrx_regs: APB responses, reset outputs, interrupt and m_axis rules
module vrx_regs_sva #(
    parameter NUM_CHANNELS = 8,
    parameter MAX_SF = 12
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_apb_psel,
    input logic                    s_apb_penable,
    input logic [            31:0] s_apb_prdata,
    input logic                    s_apb_pready,
    input logic                    s_apb_pslverr,
    input logic [             7:0] global_write_reg,
    input logic [NUM_CHANNELS-1:0] channel_write_reg,
    input logic [NUM_CHANNELS-1:0] status_read_reg,
    input logic                    copy_reg,
    input logic                    error_reg,
    input logic [            31:0] read_data_reg,
    input logic                    irq,
    input logic [            31:0] irq_status,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic [            63:0] m_axis_tdata,
    input logic [             7:0] m_axis_tkeep,
    input logic                    m_axis_tlast,
    input logic [             2:0] m_axis_tid,
    input logic [             1:0] m_axis_tuser,
    input logic                    fifo_pop,
    input logic                    s_ctl_ready,
    input logic                    s_llr_ready
);

  localparam logic [1:0] BURST_LLR = 2'd1;

  logic        in_reset;
  logic        burst_open;
  logic [ 2:0] burst_id;
  logic [ 1:0] burst_user;
  logic [63:0] keep_bytes;
  logic        write_decoded;
  logic        decoded;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // Open burst tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      burst_open <= !m_axis_tlast;
      burst_id   <= m_axis_tid;
      burst_user <= m_axis_tuser;
    end
  end

  always_comb begin
    for (int index = 0; index < 8; index++) begin
      keep_bytes[8*index+:8] = {8{m_axis_tkeep[index]}};
    end
  end

  assign write_decoded = |global_write_reg || |channel_write_reg;
  assign decoded = write_decoded || |status_read_reg || copy_reg || error_reg ||
      read_data_reg != 32'd0;

  default clocking @(posedge clk);
  endclocking

  // Reset, checked from the first edge that samples it
  a_reset_outputs :
  assert property (disable iff (1'b0) !rst_n |=> !s_apb_pready && !m_axis_tvalid && !irq &&
      !fifo_pop && !s_ctl_ready && !s_llr_ready);

  default disable iff (!rst_n);

  // APB
  a_pready_access :
  assert property (!in_reset && s_apb_psel && s_apb_penable |-> s_apb_pready);
  a_pslverr_access :
  assert property (s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);
  a_pslverr_rdata :
  assert property (s_apb_pslverr |-> s_apb_prdata == 32'd0);
  a_prdata_idle :
  assert property (!(s_apb_psel && s_apb_penable) |-> s_apb_prdata == 32'd0);

  // Setup-phase decode is used only in the access phase that follows it
  a_decode_in_access :
  assert property (decoded |-> s_apb_psel && s_apb_penable && s_apb_pready);
  // A counter write with an event leaves one increment pending for a cycle,
  // which is only correct when the next write is at least two cycles later
  a_write_spacing :
  assert property (write_decoded |=> !write_decoded);

  // Interrupt
  a_irq_level :
  assert property (!in_reset |=> irq == |$past(irq_status));

  // m_axis
  a_tvalid_held :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_payload_stable :
  assert property (m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tuser}
  ));
  a_tkeep_full :
  assert property (m_axis_tvalid && !(m_axis_tlast && m_axis_tuser == BURST_LLR) |->
      m_axis_tkeep == 8'hFF);
  a_tkeep_contiguous :
  assert property (m_axis_tvalid |-> m_axis_tkeep != 8'd0 &&
      ((m_axis_tkeep & (m_axis_tkeep + 8'd1)) == 8'd0));
  a_unused_bytes_zero :
  assert property (m_axis_tvalid |-> (m_axis_tdata & ~keep_bytes) == 64'd0);
  a_burst_not_interleaved :
  assert property (burst_open && m_axis_tvalid |-> m_axis_tid == burst_id &&
      m_axis_tuser == burst_user);

  // Credits
  a_pop_after_beat :
  assert property (m_axis_tvalid && m_axis_tready |=> fifo_pop);
  a_pop_only_after_beat :
  assert property (fifo_pop |-> $past(rst_n && m_axis_tvalid && m_axis_tready));

endmodule

// Cover points of the output merge: both FIFOs full and drained
module vrx_cover_regs #(
    parameter CTL_DEPTH = 64,
    parameter LLR_DEPTH = 256
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [$clog2(CTL_DEPTH):0] ctl_ram_used,
    input logic [                1:0] ctl_stage_used,
    input logic                       ctl_valid,
    input logic                       ctl_drained,
    input logic [$clog2(LLR_DEPTH):0] llr_ram_used,
    input logic [                1:0] llr_stage_used,
    input logic                       llr_valid,
    input logic                       llr_drained
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Neither FIFO may refuse a beat, so each is full when it holds as many beats
  // as it can be given: the control FIFO its depth, and the LLR FIFO every
  // credit. The words in the output stage count as well.
  logic [$clog2(CTL_DEPTH)+1:0] ctl_words;
  logic [$clog2(LLR_DEPTH)+1:0] llr_words;
  assign ctl_words = {1'b0, ctl_ram_used} + {{$clog2(CTL_DEPTH) {1'b0}}, ctl_stage_used};
  assign llr_words = {1'b0, llr_ram_used} + {{$clog2(LLR_DEPTH) {1'b0}}, llr_stage_used};

  cover_ctl_fifo_full :
  cover property (ctl_words == CTL_DEPTH);
  cover_ctl_fifo_empty :
  cover property (ctl_drained && $past(ctl_valid) && $past(rst_n));
  cover_llr_fifo_full :
  cover property (llr_words == LLR_DEPTH);
  cover_llr_fifo_empty :
  cover property (llr_drained && $past(llr_valid));

endmodule

bind vrx_out_merge vrx_cover_regs #(
    .CTL_DEPTH(CTL_DEPTH),
    .LLR_DEPTH(LLR_DEPTH)
) u_cover_regs (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_ram_used  (u_ctl_fifo.ram_used),
    .ctl_stage_used({1'b0, u_ctl_fifo.head_valid_reg} + {1'b0, u_ctl_fifo.tail_valid_reg} +
                    {1'b0, u_ctl_fifo.fetch_reg}),
    .ctl_valid     (ctl_fifo_valid),
    .ctl_drained   (!ctl_fifo_valid && u_ctl_fifo.ram_empty && !u_ctl_fifo.fetch_reg),
    .llr_ram_used  (u_llr_fifo.ram_used),
    .llr_stage_used({1'b0, u_llr_fifo.head_valid_reg} + {1'b0, u_llr_fifo.tail_valid_reg} +
                    {1'b0, u_llr_fifo.fetch_reg}),
    .llr_valid     (m_axis_tvalid),
    .llr_drained   (!m_axis_tvalid && u_llr_fifo.ram_empty && !u_llr_fifo.fetch_reg)
);

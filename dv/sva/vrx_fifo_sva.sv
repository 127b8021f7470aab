// Checker for vrx_fifo: no overflow or underflow, stable output
module vrx_fifo_sva #(
    parameter DEPTH = 64,
    parameter WIDTH = 73
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [$clog2(DEPTH):0] ram_used,
    input logic                   push,
    input logic                   pop,
    input logic                   fetch_next,
    input logic                   fetch_reg,
    input logic                   tail_valid_reg,
    input logic                   head_valid_reg,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_ram_bound :
  assert property (ram_used <= DEPTH);
  a_no_overflow :
  assert property (push |-> ram_used < DEPTH);
  a_no_underflow :
  assert property (fetch_next |-> ram_used != 0);
  // A fetched word always finds the tail free
  a_stage_room :
  assert property (fetch_reg |-> !tail_valid_reg);
  a_tail_behind_head :
  assert property (tail_valid_reg |-> head_valid_reg);
  a_output_held :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_data));

endmodule

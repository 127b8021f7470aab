// Checker for vrx_fifo: no overflow or underflow, stable output
module vrx_fifo_sva #(
    parameter DEPTH = 64,
    parameter WIDTH = 73
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      WIDTH-1:0] s_data,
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

  // Words leave in order, each once, and a held word reaches the head within three cycles
  logic [WIDTH-1:0] expected[$];
  logic [WIDTH-1:0] expected_head;
  int unsigned count;
  int unsigned held;

  assign held = int'(ram_used) + int'(head_valid_reg) + int'(tail_valid_reg) + int'(fetch_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      count <= 0;
    end else begin
      if (pop && expected.size() != 0) void'(expected.pop_front());
      if (push) expected.push_back(s_data);
      count <= count + int'(push) - int'(pop);
    end
    expected_head <= expected.size() != 0 ? expected[0] : '0;
  end

  a_count :
  assert property (count == held);
  a_no_empty_read :
  assert property (m_valid |-> count != 0);
  a_order :
  assert property (pop |-> m_data == expected_head);
  a_fill :
  assert property ((count != 0 && !m_valid) [* 2] |=> count == 0 || m_valid);

endmodule

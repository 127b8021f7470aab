// Order and latency of the scheduler's abort records
module vrx_sched_abort_sva #(
    parameter NUM_CHANNELS = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    abort_valid,
    input logic                    abort_ready,
    input logic [             2:0] abort_ch,
    input logic [NUM_CHANNELS-1:0] abort_set
);

  localparam int NC = NUM_CHANNELS;

  // Record register free for a new record, as seen a cycle later
  logic          free_reg;
  logic          shown;
  logic [   2:0] last_ch_reg;

  // Aborts due and not yet shown, with the free cycles each has waited
  logic [NC-1:0] due_reg;
  logic [NC-1:0] due;
  logic [NC-1:0] due_before_reg;
  int unsigned   wait_count     [NC];

  logic          first_after;
  logic          picked_due;

  assign shown = abort_valid && free_reg;

  always_comb begin
    for (int c = 0; c < NC; c++) due[c] = due_reg[c] && !(shown && abort_ch == 3'(c));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= 1'b1;
      last_ch_reg <= 3'd0;
      due_reg <= '0;
      due_before_reg <= '0;
      for (int c = 0; c < NC; c++) wait_count[c] <= 0;
    end else begin
      free_reg <= !abort_valid || abort_ready;
      if (shown) last_ch_reg <= abort_ch;
      due_reg <= due | abort_set;
      due_before_reg <= due;
      for (int c = 0; c < NC; c++) begin
        if (abort_set[c]) wait_count[c] <= 0;
        else if (due[c] && (!abort_valid || abort_ready)) wait_count[c] <= wait_count[c] + 1;
      end
    end
  end

  // The record shown is the first channel due after the one shown before it,
  // wrapping from the highest channel to channel 0
  function automatic int unsigned distance(input int unsigned from, input int unsigned to);
    return (to > from) ? to - from - 1 : to + NC - from - 1;
  endfunction

  always_comb begin
    picked_due  = abort_ch < NC && due_before_reg[abort_ch];
    first_after = 1'b1;
    for (int c = 0; c < NC; c++) begin
      if (due_before_reg[c] && distance(last_ch_reg, c) < distance(last_ch_reg, abort_ch))
        first_after = 1'b0;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_abort_shown_due :
  assert property (shown |-> picked_due);
  a_abort_order :
  assert property (shown |-> first_after);
  a_abort_no_idle :
  assert property (free_reg && due_before_reg != '0 |-> abort_valid);

  generate
    for (genvar c = 0; c < NC; c++) begin : g_wait
      a_abort_wait :
      assert property (due[c] |-> wait_count[c] < NC);
    end
  endgenerate

  c_abort_pair :
  cover property (shown && $countones(due_before_reg) >= 2);

endmodule

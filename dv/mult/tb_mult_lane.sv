// One vrx_mult instance driven with new operands every cycle and checked against a 64-bit product

module tb_mult_lane #(
    parameter int A_W = 16,
    parameter int B_W = 16,
    parameter bit EXHAUSTIVE = 1'b0,
    parameter int RANDOM_COUNT = 1000,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   checked,
    output int   failures,
    output int   expected_checks
);

  localparam longint LATENCY = 2;
  localparam longint PAIRS = longint'(1) << (A_W + B_W);

  logic signed [    A_W-1:0] in_a;
  logic signed [    B_W-1:0] in_b;
  logic signed [A_W+B_W-1:0] out_p;

  vrx_mult #(
      .A_W(A_W),
      .B_W(B_W)
  ) dut (
      .clk  (clk),
      .in_a (in_a),
      .in_b (in_b),
      .out_p(out_p)
  );

  // Corner operands: both extremes, their neighbours, -1, 0 and 1
  function automatic longint corner(input int width, input int pick);
    longint low = -(longint'(1) << (width - 1));
    longint high = (longint'(1) << (width - 1)) - 1;
    case (pick)
      0: return low;
      1: return low + 1;
      2: return -1;
      3: return 0;
      4: return 1;
      5: return high - 1;
      default: return high;
    endcase
  endfunction

  function automatic longint random_operand(input int width);
    longint raw = {$urandom(), $urandom()};
    if ($urandom_range(3) == 0) return corner(width, $urandom_range(6));
    return (raw <<< (64 - width)) >>> (64 - width);
  endfunction

  longint stimulus_count;
  longint expected_fifo  [$];
  longint a_value;
  longint b_value;
  longint got;

  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    checked = 0;
    failures = 0;
    stimulus_count = EXHAUSTIVE ? PAIRS : longint'(RANDOM_COUNT) + 49;
    expected_checks = int'(stimulus_count);
    in_a = '0;
    in_b = '0;

    for (longint n = 0; n < stimulus_count + LATENCY; n++) begin
      @(negedge clk);

      // Product of the operands driven LATENCY cycles ago
      if (n >= LATENCY) begin
        got = longint'(out_p);
        if (got !== expected_fifo.pop_front()) begin
          failures++;
          if (failures <= 5)
            $display("ERROR: %0dx%0d pair %0d: product %0d", A_W, B_W, n - LATENCY, got);
        end
        checked++;
      end

      // Next operands: exhaustive sweep, or the corner grid followed by random pairs
      if (n < stimulus_count) begin
        if (EXHAUSTIVE) begin
          a_value = ((n >> B_W) <<< (64 - A_W)) >>> (64 - A_W);
          b_value = (n <<< (64 - B_W)) >>> (64 - B_W);
        end else if (n < 49) begin
          a_value = corner(A_W, int'(n / 7));
          b_value = corner(B_W, int'(n % 7));
        end else begin
          a_value = random_operand(A_W);
          b_value = random_operand(B_W);
        end
        in_a = a_value[A_W-1:0];
        in_b = b_value[B_W-1:0];
        expected_fifo.push_back(a_value * b_value);
      end else begin
        in_a = '0;
        in_b = '0;
      end
    end

    done = 1'b1;
  end

endmodule

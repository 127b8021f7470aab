// Unit testbench of vrx_recip against 1/x in double precision

// The clock starts from its declared value
/* verilator lint_off PROCASSINIT */

module tb_recip;

  localparam IN_W = 31;
  localparam FRAC_W = 11;
  localparam EXP_W = 5;
  localparam LATENCY = FRAC_W + 7;
  localparam RANDOM_COUNT = 20000;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              start = 1'b0;
  logic [  IN_W-1:0] din = '0;
  logic              busy;
  logic              done;
  logic [ EXP_W-1:0] recip_exp;
  logic [FRAC_W-1:0] recip_frac;

  int                failures = 0;
  int                checked = 0;
  real               worst = 0.0;
  string             first_failure = "";

  always #1 clk = ~clk;

  vrx_recip #(
      .IN_W  (IN_W),
      .FRAC_W(FRAC_W),
      .EXP_W (EXP_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .din       (din),
      .busy      (busy),
      .done      (done),
      .recip_exp (recip_exp),
      .recip_frac(recip_frac)
  );

  task automatic fail(input string reason);
    failures++;
    if (first_failure == "") first_failure = reason;
    $display("ERROR: %s", reason);
  endtask

  function automatic real magnitude(input real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // One reciprocal: done exactly LATENCY cycles after start, value within one fraction LSB
  task automatic check_one(input logic [IN_W-1:0] value);
    int cycles;
    real got;
    real error;
    if (busy) fail("busy before start");
    din <= value;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    din <= IN_W'($urandom);
    cycles = 1;
    @(posedge clk);
    while (!done && cycles < 4 * LATENCY) begin
      if (!busy) fail($sformatf("not busy while working on %0d", value));
      cycles++;
      @(posedge clk);
    end
    if (cycles != LATENCY) fail($sformatf("latency %0d for %0d, expected %0d", cycles, value, LATENCY));
    checked++;
    if (value == 0) begin
      if (recip_exp != 0 || recip_frac != {FRAC_W{1'b1}}) fail("reciprocal of zero not saturated");
    end else begin
      got = (1.0 + real'(recip_frac) / real'(1 << FRAC_W)) / (2.0 ** recip_exp);
      error = magnitude(got * real'(value) - 1.0);
      if (error > worst) worst = error;
      if (error > 1.0 / real'(1 << FRAC_W)) fail($sformatf("1/%0d: got %e, relative error %e", value, got, error));
    end
  endtask

  initial begin
    logic [IN_W-1:0] value;
    void'($urandom(32'd4242));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Edges: zero, one, powers of two and their neighbours, the largest input
    check_one('0);
    for (int b = 0; b < IN_W; b++) begin
      check_one(IN_W'(1) << b);
      if (b > 0) check_one((IN_W'(1) << b) - 1'b1);
      if (b > 1) check_one((IN_W'(1) << b) + 1'b1);
    end
    check_one({IN_W{1'b1}});

    // Random values over every magnitude
    for (int i = 0; i < RANDOM_COUNT; i++) begin
      value = IN_W'($urandom) >> $urandom_range(0, IN_W - 1);
      check_one(value);
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 5)) @(posedge clk);
    end

    $display("recip: %0d reciprocals, worst relative error %e", checked, worst);
    if (failures == 0) begin
      $display("TEST PASSED recip");
      $finish;
    end else begin
      $display("TEST FAILED recip: %s", first_failure);
      $fatal(1);
    end
  end

endmodule

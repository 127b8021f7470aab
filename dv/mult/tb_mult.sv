// vrx_mult at the shipped operand widths and at small widths swept exhaustively

// The clock starts from its declared value
/* verilator lint_off PROCASSINIT */

module tb_mult;

  localparam int LANES = 6;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  logic [LANES-1:0] done;
  int checked[LANES];
  int failures[LANES];
  int expected_checks[LANES];

  // Shipped widths: ingest, FFT and OFDM, peak
  tb_mult_lane #(
      .A_W(25),
      .B_W(17),
      .RANDOM_COUNT(200000),
      .SEED(11)
  ) u_ingest_width (
      .clk(clk),
      .done(done[0]),
      .checked(checked[0]),
      .failures(failures[0]),
      .expected_checks(expected_checks[0])
  );

  tb_mult_lane #(
      .A_W(16),
      .B_W(16),
      .RANDOM_COUNT(200000),
      .SEED(12)
  ) u_fft_width (
      .clk(clk),
      .done(done[1]),
      .checked(checked[1]),
      .failures(failures[1]),
      .expected_checks(expected_checks[1])
  );

  tb_mult_lane #(
      .A_W(18),
      .B_W(16),
      .RANDOM_COUNT(200000),
      .SEED(13)
  ) u_peak_width (
      .clk(clk),
      .done(done[2]),
      .checked(checked[2]),
      .failures(failures[2]),
      .expected_checks(expected_checks[2])
  );

  // Small widths, every operand pair
  tb_mult_lane #(
      .A_W(9),
      .B_W(7),
      .EXHAUSTIVE(1'b1)
  ) u_sweep_odd (
      .clk(clk),
      .done(done[3]),
      .checked(checked[3]),
      .failures(failures[3]),
      .expected_checks(expected_checks[3])
  );

  tb_mult_lane #(
      .A_W(8),
      .B_W(8),
      .EXHAUSTIVE(1'b1)
  ) u_sweep_even (
      .clk(clk),
      .done(done[4]),
      .checked(checked[4]),
      .failures(failures[4]),
      .expected_checks(expected_checks[4])
  );

  tb_mult_lane #(
      .A_W(5),
      .B_W(2),
      .EXHAUSTIVE(1'b1)
  ) u_sweep_narrow (
      .clk(clk),
      .done(done[5]),
      .checked(checked[5]),
      .failures(failures[5]),
      .expected_checks(expected_checks[5])
  );

  // Verdict once every lane has finished, or at the watchdog
  initial begin
    int total_checked;
    int total_failures;
    int total_expected;
    int cycles;
    cycles = 0;
    while (done != {LANES{1'b1}} && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end

    total_checked  = 0;
    total_failures = 0;
    total_expected = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total_checked += checked[lane];
      total_failures += failures[lane];
      total_expected += expected_checks[lane];
    end
    $display("mult: %0d products checked, %0d expected, %0d wrong", total_checked, total_expected,
             total_failures);

    if (done != {LANES{1'b1}}) $display("TEST FAILED mult: watchdog after %0d cycles", cycles);
    else if (total_failures != 0 || total_checked != total_expected || total_checked == 0)
      $display("TEST FAILED mult");
    else $display("TEST PASSED mult");
    $finish;
  end

endmodule

// Directed and random test of the RAM wrappers at every size of the shipped builds
module tb_ram;
  localparam int Count = 10;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors[Count];
  int checks[Count];
  bit done[Count];
  string test_name = "ram";

  // One-port shapes, with the words per macro row and per macro bank or tile. Shapes held in one
  // macro or in registers take a smaller bank, so that the edge steps still have edges to cross.
  ram_sp_check #(
      .DEPTH(49152),
      .WIDTH(20),
      .LANES(16),
      .BANK_WORDS(2048)
  ) u_ring (
      .clk(clk),
      .errors(errors[0]),
      .checks(checks[0]),
      .done(done[0])
  );
  ram_sp_check #(
      .DEPTH(768),
      .WIDTH(20),
      .LANES(16),
      .BANK_WORDS(64)
  ) u_ring_small (
      .clk(clk),
      .errors(errors[1]),
      .checks(checks[1]),
      .done(done[1])
  );
  ram_sp_check #(
      .DEPTH(4096),
      .WIDTH(32),
      .LANES(2),
      .BANK_WORDS(256)
  ) u_fft (
      .clk(clk),
      .errors(errors[2]),
      .checks(checks[2]),
      .done(done[2])
  );
  ram_sp_check #(
      .DEPTH(256),
      .WIDTH(32),
      .LANES(2),
      .BANK_WORDS(64)
  ) u_fft_small (
      .clk(clk),
      .errors(errors[3]),
      .checks(checks[3]),
      .done(done[3])
  );
  ram_sp_check #(
      .DEPTH(2048),
      .WIDTH(48),
      .LANES(4),
      .BANK_WORDS(512)
  ) u_context (
      .clk(clk),
      .errors(errors[4]),
      .checks(checks[4]),
      .done(done[4])
  );
  ram_sp_check #(
      .DEPTH(256),
      .WIDTH(48),
      .LANES(4),
      .BANK_WORDS(64)
  ) u_context_small (
      .clk(clk),
      .errors(errors[5]),
      .checks(checks[5]),
      .done(done[5])
  );
  ram_sp_check #(
      .DEPTH(64),
      .WIDTH(20),
      .LANES(16),
      .BANK_WORDS(32)
  ) u_small (
      .clk(clk),
      .errors(errors[6]),
      .checks(checks[6]),
      .done(done[6])
  );

  // Two-port shapes
  ram_1r1w_check #(
      .DEPTH(256),
      .WIDTH(73),
      .BANK_WORDS(128)
  ) u_llr_fifo (
      .clk(clk),
      .errors(errors[7]),
      .checks(checks[7]),
      .done(done[7])
  );
  ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(73),
      .BANK_WORDS(32)
  ) u_control_fifo (
      .clk(clk),
      .errors(errors[8]),
      .checks(checks[8]),
      .done(done[8])
  );
  ram_1r1w_check #(
      .DEPTH(32),
      .WIDTH(16),
      .BANK_WORDS(16)
  ) u_small_fifo (
      .clk(clk),
      .errors(errors[9]),
      .checks(checks[9]),
      .done(done[9])
  );

  initial begin
    int total_errors;
    int min_checks;
    void'($value$plusargs("name=%s", test_name));
    wait (done.and());
    total_errors = errors.sum();
    min_checks   = checks.min() [0];
    if (total_errors != 0) begin
      $display("TEST FAILED %s: %0d errors", test_name, total_errors);
      $fatal(1);
    end
    if (min_checks < 1000) begin
      $display("TEST FAILED %s: only %0d reads checked on one RAM", test_name, min_checks);
      $fatal(1);
    end
    $display("TEST PASSED %s: %0d reads checked", test_name, checks.sum());
    $finish;
  end

  initial begin
    #50_000_000;
    $display("TEST FAILED %s: watchdog", test_name);
    $fatal(1);
  end
endmodule

// Random check of one vrx_ram_sp against a reference array
// Stimulus starts from declared values, and the reference array updates at once.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off BLKSEQ */
module ram_sp_check
  import ram_test_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 20,
    parameter int OPS   = 20000
) (
    input  logic clk,
    output int   errors,
    output int   checks,
    output bit   done
);
  localparam int AW = $clog2(DEPTH);

  logic en = 1'b0;
  logic we = 1'b0;
  logic [AW-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;

  vrx_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[int unsigned];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  address_pool pool;

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom, $urandom, $urandom});
  endfunction

  // Read data must hold its value until the next read
  always @(posedge clk) begin
    if (expected_known) begin
      checks <= checks + 1;
      if (rdata !== expected) begin
        errors <= errors + 1;
        $display("vrx_ram_sp %0dx%0d read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
    if (en && !we) begin
      expected_known <= model.exists(int'(addr));
      expected <= model.exists(int'(addr)) ? model[int'(addr)] : '0;
    end
    if (en && we) model[int'(addr)] = wdata;
  end

  initial begin
    errors = 0;
    checks = 0;
    done   = 1'b0;
    pool   = new(DEPTH);
    repeat (OPS) begin
      @(negedge clk);
      en = ($urandom % 4) != 0;
      we = ($urandom % 2) != 0;
      addr = AW'(pool.pick());
      wdata = random_word();
    end
    @(negedge clk);
    en = 1'b0;
    repeat (3) @(negedge clk);
    done = 1'b1;
  end
endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */

// Random check of one vrx_ram_1r1w against a reference array
// Stimulus starts from declared values, and the reference array updates at once.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off BLKSEQ */
module ram_1r1w_check
  import ram_test_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 73,
    parameter int OPS   = 20000
) (
    input  logic clk,
    output int   errors,
    output int   checks,
    output bit   done
);
  localparam int AW = $clog2(DEPTH);

  logic wr_en = 1'b0;
  logic [AW-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic rd_en = 1'b0;
  logic [AW-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;

  vrx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  logic [WIDTH-1:0] model[int unsigned];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  int collisions = 0;
  address_pool pool;

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom, $urandom, $urandom});
  endfunction

  // A read of the address being written returns the old word
  always @(posedge clk) begin
    if (expected_known) begin
      checks <= checks + 1;
      if (rd_data !== expected) begin
        errors <= errors + 1;
        $display("vrx_ram_1r1w %0dx%0d read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
      end
    end
    if (rd_en) begin
      expected_known <= model.exists(int'(rd_addr));
      expected <= model.exists(int'(rd_addr)) ? model[int'(rd_addr)] : '0;
      if (wr_en && wr_addr == rd_addr && model.exists(int'(rd_addr))) collisions++;
    end
    if (wr_en) model[int'(wr_addr)] = wr_data;
  end

  initial begin
    errors = 0;
    checks = 0;
    done   = 1'b0;
    pool   = new(DEPTH);
    repeat (OPS) begin
      @(negedge clk);
      wr_en   = ($urandom % 2) != 0;
      rd_en   = ($urandom % 2) != 0;
      wr_addr = AW'(pool.pick());
      rd_addr = ($urandom % 8 == 0) ? wr_addr : AW'(pool.pick());
      wr_data = random_word();
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (3) @(negedge clk);
    if (collisions == 0) begin
      errors = errors + 1;
      $display("vrx_ram_1r1w %0dx%0d saw no read of a word being written", DEPTH, WIDTH);
    end
    done = 1'b1;
  end
endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */

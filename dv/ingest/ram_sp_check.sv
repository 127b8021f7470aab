// Directed and random check of one vrx_ram_sp against a reference array
// Stimulus starts from declared values, and the reference array updates at once.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off BLKSEQ */
module ram_sp_check
  import ram_test_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 20,
    parameter int LANES = 1,
    parameter int BANK_WORDS = 32,
    parameter int OPS = 20000
) (
    input  logic clk,
    output int   errors,
    output int   checks,
    output bit   done
);
  localparam int AW = $clog2(DEPTH);
  localparam int REPORT_LIMIT = 8;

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
  int unsigned expected_addr = 0;
  sp_step_e drive_step = SP_SWEEP;
  sp_step_e read_step = SP_SWEEP;
  int step_checks[SP_STEPS];
  int step_errors[SP_STEPS];
  int unwritten_reads = 0;
  address_pool pool;

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom, $urandom, $urandom});
  endfunction

  // A directed write always changes the word, so a lost write cannot pass
  function automatic logic [WIDTH-1:0] fresh_word(int unsigned address);
    logic [WIDTH-1:0] value;
    do value = random_word(); while (model.exists(address) && value == model[address]);
    return value;
  endfunction

  // Scoreboard, every cycle after a read, so rdata must also hold
  always @(posedge clk) begin
    if (expected_known) begin
      checks++;
      step_checks[read_step]++;
      if (rdata !== expected) begin
        errors++;
        step_errors[read_step]++;
        if (errors <= REPORT_LIMIT)
          $display(
              "vrx_ram_sp %0dx%0d %s: word %0d read %h, expected %h at %0t",
              DEPTH,
              WIDTH,
              read_step.name(),
              expected_addr,
              rdata,
              expected,
              $time
          );
      end
    end
    if (en && !we) begin
      expected_known <= model.exists(int'(addr));
      expected <= model.exists(int'(addr)) ? model[int'(addr)] : '0;
      expected_addr <= int'(addr);
      read_step <= drive_step;
      if (!model.exists(int'(addr)) && drive_step != SP_RANDOM) unwritten_reads++;
    end
    if (en && we) model[int'(addr)] = wdata;
  end

  function automatic string step_summary();
    string line = "";
    for (int s = 0; s < SP_STEPS; s++) begin
      sp_step_e which = sp_step_e'(s);
      string name = which.name();
      line = {
        line, $sformatf(" %s %0d", name.substr(3, name.len() - 1).tolower(), step_checks[which])
      };
      if (step_errors[which] != 0) line = {line, $sformatf(" (%0d wrong)", step_errors[which])};
    end
    return line;
  endfunction

  initial begin
    sp_plan   plan;
    sp_op_t   op;
    sp_step_e which;
    errors = 0;
    checks = 0;
    done   = 1'b0;
    pool   = new(DEPTH);
    plan   = new(DEPTH, LANES, BANK_WORDS);
    if (!plan.fits()) begin
      errors++;
      $display("vrx_ram_sp %0dx%0d: lanes %0d and bank of %0d words do not fit the depth", DEPTH,
               WIDTH, LANES, BANK_WORDS);
    end

    // Directed steps. Write data is drawn at the cycle, once the model holds every earlier
    // write. Idle cycles carry random we, addr and wdata, which en must gate.
    plan.build();
    foreach (plan.ops[i]) begin
      op = plan.ops[i];
      @(negedge clk);
      en = op.enable;
      we = op.enable ? op.write : 1'($urandom);
      addr = op.enable ? AW'(op.address) : AW'(pool.pick());
      wdata = (op.enable && op.write) ? fresh_word(op.address) : random_word();
      drive_step = op.step;
    end

    // Random traffic
    repeat (OPS) begin
      @(negedge clk);
      en = ($urandom % 4) != 0;
      we = ($urandom % 2) != 0;
      addr = AW'(pool.pick());
      wdata = random_word();
      drive_step = SP_RANDOM;
    end
    @(negedge clk);
    en = 1'b0;
    repeat (3) @(negedge clk);

    for (int s = 0; s < SP_STEPS; s++) begin
      which = sp_step_e'(s);
      if (step_checks[which] == 0) begin
        errors++;
        $display("vrx_ram_sp %0dx%0d: no read checked in %s", DEPTH, WIDTH, which.name());
      end
    end
    if (unwritten_reads != 0) begin
      errors++;
      $display("vrx_ram_sp %0dx%0d: %0d directed reads of unwritten words", DEPTH, WIDTH,
               unwritten_reads);
    end
    $display("vrx_ram_sp %0dx%0d reads checked:%s", DEPTH, WIDTH, step_summary());
    done = 1'b1;
  end
endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */

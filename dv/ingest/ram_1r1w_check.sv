// Directed and random check of one vrx_ram_1r1w against a reference array
// Stimulus starts from declared values, and the reference array updates at once.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off BLKSEQ */
module ram_1r1w_check
  import ram_test_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 73,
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
  // Bit where the register column starts above one 64-bit macro, or mid-word on narrow shapes
  localparam int SPLIT = (WIDTH > 64) ? 64 : WIDTH / 2;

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
  int unsigned expected_addr = 0;
  int collisions = 0;
  tp_step_e drive_step = TP_SWEEP;
  tp_step_e read_step = TP_SWEEP;
  int step_checks[TP_STEPS];
  int step_errors[TP_STEPS];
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

  // Scoreboard, every cycle after a read, so rd_data must also hold.
  // A read of the address being written returns the old word.
  always @(posedge clk) begin
    if (expected_known) begin
      checks++;
      step_checks[read_step]++;
      if (rd_data !== expected) begin
        errors++;
        step_errors[read_step]++;
        if (errors <= REPORT_LIMIT)
          $display(
              "vrx_ram_1r1w %0dx%0d %s: word %0d read %h, expected %h at %0t",
              DEPTH,
              WIDTH,
              read_step.name(),
              expected_addr,
              rd_data,
              expected,
              $time
          );
      end
    end
    if (rd_en) begin
      expected_known <= model.exists(int'(rd_addr));
      expected <= model.exists(int'(rd_addr)) ? model[int'(rd_addr)] : '0;
      expected_addr <= int'(rd_addr);
      read_step <= drive_step;
      if (wr_en && wr_addr == rd_addr && model.exists(int'(rd_addr))) collisions++;
      if (!model.exists(int'(rd_addr)) && drive_step != TP_RANDOM) unwritten_reads++;
    end
    if (wr_en) model[int'(wr_addr)] = wr_data;
  end

  function automatic logic [WIDTH-1:0] flip_mask(flip_e flip);
    case (flip)
      FLIP_REGISTERS: return {WIDTH{1'b1}} << SPLIT;
      FLIP_MACRO: return ~({WIDTH{1'b1}} << SPLIT);
      FLIP_BELOW_SPLIT: return WIDTH'(1) << (SPLIT - 1);
      FLIP_AT_SPLIT: return WIDTH'(1) << SPLIT;
      default: return {WIDTH{1'b1}};
    endcase
  endfunction

  function automatic string step_summary();
    string line = "";
    for (int s = 0; s < TP_STEPS; s++) begin
      tp_step_e which = tp_step_e'(s);
      string name = which.name();
      line = {
        line, $sformatf(" %s %0d", name.substr(3, name.len() - 1).tolower(), step_checks[which])
      };
      if (step_errors[which] != 0) line = {line, $sformatf(" (%0d wrong)", step_errors[which])};
    end
    return line;
  endfunction

  initial begin
    tp_plan   plan;
    tp_op_t   op;
    tp_step_e which;
    errors = 0;
    checks = 0;
    done   = 1'b0;
    pool   = new(DEPTH);
    plan   = new(DEPTH, BANK_WORDS, pool);
    if (!plan.fits()) begin
      errors++;
      $display("vrx_ram_1r1w %0dx%0d: a bank of %0d words does not fit the depth", DEPTH, WIDTH,
               BANK_WORDS);
    end

    // Directed steps. Write data is drawn at the cycle, once the model holds every earlier
    // write. Ports that are not enabled carry random values.
    plan.build();
    foreach (plan.ops[i]) begin
      op = plan.ops[i];
      @(negedge clk);
      wr_en   = op.write;
      wr_addr = op.write ? AW'(op.write_address) : AW'(pool.pick());
      if (!op.write) wr_data = random_word();
      else if (op.flip != FLIP_NONE) wr_data = model[op.write_address] ^ flip_mask(op.flip);
      else wr_data = fresh_word(op.write_address);
      rd_en = op.read;
      rd_addr = op.read ? AW'(op.read_address) : AW'(pool.pick());
      drive_step = op.step;
    end

    // Random traffic
    repeat (OPS) begin
      @(negedge clk);
      wr_en = ($urandom % 2) != 0;
      rd_en = ($urandom % 2) != 0;
      wr_addr = AW'(pool.pick());
      rd_addr = ($urandom % 8 == 0) ? wr_addr : AW'(pool.pick());
      wr_data = random_word();
      drive_step = TP_RANDOM;
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (3) @(negedge clk);

    if (collisions == 0) begin
      errors++;
      $display("vrx_ram_1r1w %0dx%0d saw no read of a word being written", DEPTH, WIDTH);
    end
    for (int s = 0; s < TP_STEPS; s++) begin
      which = tp_step_e'(s);
      if (step_checks[which] == 0) begin
        errors++;
        $display("vrx_ram_1r1w %0dx%0d: no read checked in %s", DEPTH, WIDTH, which.name());
      end
    end
    if (unwritten_reads != 0) begin
      errors++;
      $display("vrx_ram_1r1w %0dx%0d: %0d directed reads of unwritten words", DEPTH, WIDTH,
               unwritten_reads);
    end
    $display("vrx_ram_1r1w %0dx%0d reads checked:%s", DEPTH, WIDTH, step_summary());
    done = 1'b1;
  end
endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */

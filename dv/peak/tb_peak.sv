// Peak unit testbench: random buffers against powers, peak, neighbours, total and PAR
`timescale 1ns / 1ps
`include "vrx_defs.vh"
module tb_peak;
  localparam int NC = 8;
  logic clk = 0, rst_n = 0;
  always #1 clk = ~clk;
  logic res_valid = 0;
  logic [`VRX_JOB_W-1:0] res_desc = '0;
  logic [3:0] res_exp = '0;
  logic res_done, rd_en;
  logic [11:0] rd_addr;
  logic [31:0] rd_data, d1, d2;
  logic [12*NC-1:0] cfg_par_thr;
  logic pk_valid, pk_ready = 1;
  logic [`VRX_PK_W-1:0] pk_record;
  logic [31:0] mem[4096];
  int errors = 0, jobs = 0, par_set = 0;

  vrx_peak #(.NUM_CHANNELS(NC)) dut (.*);

  always @(posedge clk) begin
    d1 <= rd_en ? mem[rd_addr] : 32'hx;
    d2 <= d1;
  end
  assign rd_data = d2;

  function automatic longint pw(logic [31:0] w);
    longint i, q;
    i = longint'($signed(w[15:0]));
    q = longint'($signed(w[31:16]));
    return i * i + q * q;
  endfunction

  task automatic run_job(int ch, int l, int seed_mode);
    int L;
    longint p[4096];
    longint tot, best;
    int k, kb;
    logic [11:0] thr;
    int msb, scale;
    longint mant;
    logic [127:0] lhs, rhs;
    bit par;
    L = 1 << l;
    for (int n = 0; n < L; n++) begin
      int amp;
      amp = (seed_mode == 0) ? 2000 : (seed_mode == 1) ? 32767 : (seed_mode == 2) ? 3 : 0;
      mem[n] = {16'($urandom_range(0, 2*amp) - amp), 16'($urandom_range(0, 2*amp) - amp)};
      if (seed_mode == 1 && $urandom_range(0, 3) == 0) mem[n] = 32'h8000_8000;
    end
    if (seed_mode == 0) begin
      kb = $urandom_range(0, 2) == 0 ? (($urandom_range(0,1)) ? 0 : L - 1) : $urandom_range(0, L - 1);
      mem[kb] = {16'($urandom_range(4000, 20000)), 16'($urandom_range(4000, 20000))};
      if ($urandom_range(0, 2) == 0) mem[(kb + 7) % L] = mem[kb];
    end
    tot = 0; best = -1; kb = 0;
    for (int n = 0; n < L; n++) begin
      p[n] = pw(mem[n]);
      tot += p[n];
      if (p[n] > best) begin best = p[n]; kb = n; end
    end
    thr = 12'($urandom_range(0, 4095));
    if ($urandom_range(0,1)) begin
      // Threshold right at the flag boundary
      longint t2; t2 = tot;
      thr = (t2 == 0) ? 12'd1 : 12'(((best * L * 16) / t2) > 4095 ? 4095 : ((best * L * 16) / t2));
    end
    cfg_par_thr[ch*12+:12] = thr;
    msb = -1;
    for (int b = 0; b < 44; b++) if (tot[b]) msb = b;
    if (msb <= 16) begin mant = tot; scale = 0; end
    else begin scale = msb - 16; mant = (tot + (64'd1 << (scale - 1))) >> scale; end
    lhs = 128'(best) << (l + 4);
    rhs = (128'(mant) * thr) << scale;
    par = lhs > rhs;
    res_desc = '0;
    res_desc[`VRX_JOB_CH] = 3'(ch);
    res_desc[`VRX_JOB_GEN] = 1'($urandom);
    res_desc[`VRX_JOB_TYPE] = 3'($urandom_range(0, 2));
    res_desc[`VRX_JOB_MODE] = 2'($urandom_range(0, 2));
    res_desc[`VRX_JOB_LOG2N] = 4'(l);
    res_exp = 4'($urandom);
    @(posedge clk);
    res_valid <= 1;
    while (!res_done) @(posedge clk);
    res_valid <= 0;
    while (!(pk_valid && pk_ready)) begin
      @(posedge clk);
      pk_ready <= $urandom_range(0, 2) != 0;
    end
    if (pk_record[`VRX_PK_BIN] != kb || pk_record[`VRX_PK_P_PEAK] != best ||
        pk_record[`VRX_PK_P_LEFT] != p[(kb + L - 1) % L] || pk_record[`VRX_PK_P_RIGHT] != p[(kb + 1) % L] ||
        pk_record[`VRX_PK_TOTAL] != tot || pk_record[`VRX_PK_PAR] != par ||
        pk_record[`VRX_PK_CH] != ch || pk_record[`VRX_PK_EXP] != res_exp ||
        pk_record[`VRX_PK_LOG2N] != l || pk_record[`VRX_PK_GEN] != res_desc[`VRX_JOB_GEN] ||
        pk_record[`VRX_PK_TYPE] != res_desc[`VRX_JOB_TYPE] || pk_record[`VRX_PK_MODE] != res_desc[`VRX_JOB_MODE]) begin
      errors++;
      $display("ERROR job %0d L=%0d: bin %0d/%0d peak %0d/%0d left %0d/%0d right %0d/%0d total %0d/%0d par %0d/%0d",
               jobs, L, pk_record[`VRX_PK_BIN], kb, pk_record[`VRX_PK_P_PEAK], best,
               pk_record[`VRX_PK_P_LEFT], p[(kb+L-1)%L], pk_record[`VRX_PK_P_RIGHT], p[(kb+1)%L],
               pk_record[`VRX_PK_TOTAL], tot, pk_record[`VRX_PK_PAR], par);
    end
    if (par) par_set++;
    jobs++;
    @(posedge clk);
    pk_ready <= 1;
  endtask

  initial begin
    void'($urandom(32'h1234));
    cfg_par_thr = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    for (int i = 0; i < 300; i++) run_job($urandom_range(0, NC-1), $urandom_range(6, 12), i % 4);
    $display("peak: %0d jobs, %0d with PAR set, %0d errors", jobs, par_set, errors);
    if (errors) $fatal(1, "peak test failed");
    $finish;
  end
  // Cycle watchdog
  initial begin
    repeat (50_000_000) @(posedge clk);
    $fatal(1, "watchdog");
  end
endmodule

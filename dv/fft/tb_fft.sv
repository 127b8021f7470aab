// FFT engine testbench
`timescale 1ns / 1ps
`include "vrx_defs.vh"

module tb_fft;

  localparam int MaxSf = 12;
  localparam int RingLen = 6144;
  localparam int NumChannels = 8;
  localparam int MaxSize = 4096;
  localparam int AbortIdleLimit = 4;
  localparam int AbortQuietCycles = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Engine ports
  logic disp_valid = 1'b0;
  wire disp_ready;
  logic [`VRX_JOB_W-1:0] disp_desc = '0;
  logic abort_pulse = 1'b0;
  wire load_done;
  wire xform_done;
  wire done;
  wire ring_rd_valid;
  logic ring_rd_ready = 1'b0;
  wire [2:0] ring_rd_ch;
  wire [`VRX_SLOT_W-1:0] ring_rd_slot;
  logic ring_rd_data_valid = 1'b0;
  logic [`VRX_RING_WORD_W-1:0] ring_rd_data = '0;
  wire pk_res_valid;
  wire of_res_valid;
  wire [`VRX_JOB_W-1:0] res_desc;
  wire [`VRX_FFT_EXP_W-1:0] res_exp;
  logic pk_res_done = 1'b0;
  logic of_res_done = 1'b0;
  logic pk_rd_en = 1'b0;
  logic [`VRX_FFT_AW-1:0] pk_rd_addr = '0;
  logic of_rd_en = 1'b0;
  logic [`VRX_FFT_AW-1:0] of_rd_addr = '0;
  wire [`VRX_FFT_WORD_W-1:0] buf_rd_data;

  vrx_fft #(
      .MAX_SF(MaxSf)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .disp_valid(disp_valid),
      .disp_ready(disp_ready),
      .disp_desc(disp_desc),
      .abort(abort_pulse),
      .load_done(load_done),
      .xform_done(xform_done),
      .done(done),
      .ring_rd_valid(ring_rd_valid),
      .ring_rd_ready(ring_rd_ready),
      .ring_rd_ch(ring_rd_ch),
      .ring_rd_slot(ring_rd_slot),
      .ring_rd_data_valid(ring_rd_data_valid),
      .ring_rd_data(ring_rd_data),
      .pk_res_valid(pk_res_valid),
      .of_res_valid(of_res_valid),
      .res_desc(res_desc),
      .res_exp(res_exp),
      .pk_res_done(pk_res_done),
      .of_res_done(of_res_done),
      .pk_rd_en(pk_rd_en),
      .pk_rd_addr(pk_rd_addr),
      .of_rd_en(of_rd_en),
      .of_rd_addr(of_rd_addr),
      .buf_rd_data(buf_rd_data)
  );

  // Current job, written by the sequencer before dispatch
  int job_index;
  int job_size;
  int job_log2n;
  int job_channel;
  int job_slot;
  int job_type;
  int stall_permille;
  int read_order;
  int read_gap_permille;
  logic [`VRX_JOB_W-1:0] job_desc;
  logic job_to_ofdm;

  // Job progress, written by the monitor
  longint unsigned cycle = 0;
  logic job_live = 1'b0;
  logic job_aborted = 1'b0;
  logic job_finished = 1'b0;
  logic load_seen;
  logic xform_seen;
  longint unsigned dispatch_cycle;
  longint unsigned abort_cycle;
  longint unsigned handover_cycle;
  longint unsigned done_request_cycle = 0;
  int stall_count;
  int reads_accepted;
  int slot_hits[MaxSize];
  logic [`VRX_FFT_EXP_W-1:0] handover_exp;
  int job_errors = 0;
  int total_errors = 0;
  logic watchdog_fired = 1'b0;

  logic [`VRX_FFT_WORD_W-1:0] result_words[MaxSize];
  logic [`VRX_RING_WORD_W-1:0] ring_mem[NumChannels*RingLen];

  function automatic void note_error(string text);
    $display("ERROR cycle %0d job %0d: %s", cycle, job_index, text);
    job_errors++;
    total_errors++;
  endfunction

  function automatic longint unsigned cycle_bound(int log2n);
    int size = 1 << log2n;
    return 4 * size + 2 * size * (log2n - 1) + 24 * log2n + 64;
  endfunction

  // Ring model
  // Ready drops at random to stand in for ring writes. Data comes back
  // exactly two cycles after the accepted request.
  logic pipe0_valid = 1'b0;
  logic [`VRX_RING_WORD_W-1:0] pipe0_data;
  wire ring_accept = ring_rd_valid && ring_rd_ready;

  always @(posedge clk) begin
    ring_rd_ready <= rst_n && ($urandom_range(999) >= stall_permille);
    pipe0_valid   <= ring_accept;
    if (ring_accept) pipe0_data <= ring_mem[int'(ring_rd_ch)*RingLen+int'(ring_rd_slot)];
    ring_rd_data_valid <= pipe0_valid;
    ring_rd_data <= pipe0_valid ? pipe0_data : `VRX_RING_WORD_W'($urandom);
  end

  // Monitor
  wire handshake = disp_valid && disp_ready && !abort_pulse;
  wire routed_valid = job_to_ofdm ? of_res_valid : pk_res_valid;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      job_live = 1'b0;
      job_aborted = 1'b0;
    end else begin
      if (pk_res_valid && of_res_valid) note_error("both result valids high");

      // Pulses
      if (load_done) begin
        if (!job_live || job_aborted) note_error("load_done without a live job");
        else if (load_seen) note_error("second load_done");
        else if (reads_accepted != job_size)
          note_error($sformatf("load_done after %0d of %0d reads", reads_accepted, job_size));
        load_seen = 1'b1;
      end
      if (xform_done) begin
        if (!job_live || job_aborted) note_error("xform_done without a live job");
        else if (!load_seen || xform_seen) note_error("xform_done out of order");
        else if (!routed_valid) note_error("xform_done without the result valid");
        xform_seen = 1'b1;
        handover_cycle = cycle;
        handover_exp = res_exp;
      end
      if (done) begin
        if (!job_live || job_aborted) note_error("done without a live job");
        else if (!xform_seen) note_error("done before xform_done");
        else if (done_request_cycle != cycle - 2) note_error("done not one cycle after res_done");
        job_live = 1'b0;
        job_finished = 1'b1;
      end

      // Hand-off
      if (pk_res_valid || of_res_valid) begin
        if (!job_live || job_aborted || !xform_seen)
          note_error("result valid outside the hand-off");
        else begin
          if (!routed_valid) note_error("result handed to the wrong consumer");
          if (res_desc != job_desc) note_error("res_desc differs from the dispatched job");
          if (res_exp != handover_exp) note_error("res_exp changed during the hand-off");
        end
      end
      if (job_live && xform_seen && !routed_valid && !done)
        note_error("result valid dropped before done");

      // Ring reads
      if (ring_accept) begin
        int offset;
        offset = (int'(ring_rd_slot) - job_slot + RingLen) % RingLen;
        if (!job_live || job_aborted) note_error("ring read without a live job");
        else if (int'(ring_rd_ch) != job_channel) note_error("ring read of another channel");
        else if (offset >= job_size)
          note_error($sformatf("ring slot %0d outside the window", ring_rd_slot));
        else begin
          if (slot_hits[offset] != 0)
            note_error($sformatf("ring slot %0d read twice", ring_rd_slot));
          slot_hits[offset]++;
          reads_accepted++;
        end
      end
      if (job_live && !job_aborted && ring_rd_valid && !ring_rd_ready) stall_count++;

      // Readiness
      if (job_live && !job_aborted && disp_ready) note_error("disp_ready high while busy");
      if (job_aborted && !disp_ready && (cycle - abort_cycle > AbortIdleLimit))
        note_error("not idle after abort");
      if (job_aborted && disp_ready) job_live = 1'b0;

      // Abort and dispatch
      if (abort_pulse && job_live && !job_aborted) begin
        job_aborted = 1'b1;
        abort_cycle = cycle;
      end
      if (handshake) begin
        if (job_live && !job_aborted) note_error("dispatch while busy");
        job_live = 1'b1;
        job_aborted = 1'b0;
        job_finished = 1'b0;
        load_seen = 1'b0;
        xform_seen = 1'b0;
        dispatch_cycle = cycle;
        stall_count = 0;
        reads_accepted = 0;
        for (int i = 0; i < MaxSize; i++) slot_hits[i] = 0;
      end

      // Cycle watchdog
      if (job_live && !job_aborted && !xform_seen && (cycle - dispatch_cycle > 2 * cycle_bound(
              job_log2n
          ) + 1000)) begin
        note_error("watchdog: no hand-off");
        watchdog_fired = 1'b1;
      end
    end
  end

  // Consumer
  // It reads every bin through its own port, with random gaps, and checks
  // nothing itself. Meanwhile the other consumer port reads at random to
  // show that the engine ignores it.
  typedef enum int {
    ConsumerIdle,
    ConsumerRead,
    ConsumerDrain,
    ConsumerWait
  } consumer_state_t;
  consumer_state_t consumer_state = ConsumerIdle;
  int read_count;
  int drain_count;
  logic capture0_valid = 1'b0;
  logic capture1_valid = 1'b0;
  logic [`VRX_FFT_AW-1:0] capture0_addr;
  logic [`VRX_FFT_AW-1:0] capture1_addr;

  always @(posedge clk) begin
    logic read_now;
    logic [`VRX_FFT_AW-1:0] read_addr;
    logic stray_read;
    read_now  = 1'b0;
    read_addr = '0;
    pk_res_done <= 1'b0;
    of_res_done <= 1'b0;

    // Read data two cycles after the read
    capture0_valid <= job_to_ofdm ? of_rd_en : pk_rd_en;
    capture0_addr <= job_to_ofdm ? of_rd_addr : pk_rd_addr;
    capture1_valid <= capture0_valid;
    capture1_addr <= capture0_addr;
    if (capture1_valid) result_words[capture1_addr] = buf_rd_data;

    case (consumer_state)
      ConsumerIdle: begin
        if (routed_valid && job_live && !job_aborted) begin
          read_count = 0;
          consumer_state = ConsumerRead;
        end
      end
      ConsumerRead: begin
        if ($urandom_range(999) >= read_gap_permille) begin
          read_now = 1'b1;
          read_addr = (read_order == 1) ? `VRX_FFT_AW'(job_size - 1 - read_count) :
              `VRX_FFT_AW'(read_count);
          read_count++;
          if (read_count == job_size) begin
            drain_count = 3 + $urandom_range(5);
            consumer_state = ConsumerDrain;
          end
        end
      end
      ConsumerDrain: begin
        drain_count--;
        if (drain_count == 0) begin
          if (job_to_ofdm) of_res_done <= 1'b1;
          else pk_res_done <= 1'b1;
          done_request_cycle <= cycle;
          consumer_state = ConsumerWait;
        end
      end
      default: begin
        if (!job_live) consumer_state = ConsumerIdle;
      end
    endcase
    if (job_aborted || !rst_n) consumer_state = ConsumerIdle;

    stray_read = ($urandom_range(9) < 3);
    if (job_to_ofdm) begin
      of_rd_en   <= read_now;
      of_rd_addr <= read_addr;
      pk_rd_en   <= stray_read;
      pk_rd_addr <= `VRX_FFT_AW'($urandom);
    end else begin
      pk_rd_en   <= read_now;
      pk_rd_addr <= read_addr;
      of_rd_en   <= stray_read;
      of_rd_addr <= `VRX_FFT_AW'($urandom);
    end
  end

  // Sequencer
  int jobs_file;
  int results_file;
  int abort_after;
  int reset_after;
  int jobs_run = 0;

  task automatic load_window(input int count);
    int word;
    for (int n = 0; n < count; n++) begin
      if ($fscanf(jobs_file, "%h", word) != 1) $fatal(1, "jobs file: short sample list");
      ring_mem[job_channel*RingLen+(job_slot+n)%RingLen] = `VRX_RING_WORD_W'(word);
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic idle_abort_probe;
    // An abort while idle, or in the cycle of a dispatch, must start nothing
    abort_pulse <= 1'b1;
    if ($urandom_range(1) == 1) begin
      disp_valid <= 1'b1;
      disp_desc  <= job_desc;
    end
    @(posedge clk);
    abort_pulse <= 1'b0;
    disp_valid  <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (job_live) note_error("abort while idle started a job");
  endtask

  task automatic run_job;
    longint unsigned start_cycle;
    job_errors = 0;
    for (int k = 0; k < MaxSize; k++) result_words[k] = 32'hDEAD_BEEF;
    if ($urandom_range(3) == 0) idle_abort_probe();

    @(posedge clk);
    disp_valid <= 1'b1;
    disp_desc  <= job_desc;
    start_cycle = cycle;
    while (!(job_live && !job_aborted && !job_finished)) begin
      @(posedge clk);
      if (cycle - start_cycle > 100) $fatal(1, "dispatch not accepted");
    end
    disp_valid <= 1'b0;
    disp_desc  <= {`VRX_JOB_W{1'b1}};

    if (reset_after != 0) begin
      wait_cycles(reset_after);
      rst_n <= 1'b0;
      wait_cycles(3);
      rst_n <= 1'b1;
      @(posedge clk);
      $fdisplay(results_file, "result %0d 3 0 0 0 %0d 0", job_index, job_errors);
    end else if (abort_after != 0) begin
      wait_cycles(abort_after);
      if (job_finished || xform_seen) note_error("abort point lies after the transform");
      abort_pulse <= 1'b1;
      @(posedge clk);
      abort_pulse <= 1'b0;
      @(posedge clk);
      while (!disp_ready) @(posedge clk);
      $fdisplay(results_file, "result %0d 1 0 0 0 %0d 0", job_index, job_errors);
    end else begin
      while (!job_finished && !watchdog_fired) @(posedge clk);
      $fdisplay(results_file, "result %0d %0d %0d %0d %0d %0d %0d", job_index,
                watchdog_fired ? 2 : 0, handover_exp, handover_cycle - dispatch_cycle, stall_count,
                job_errors, job_size);
      for (int k = 0; k < job_size; k++) $fdisplay(results_file, "%08h", result_words[k]);
    end
  endtask

  initial begin
    string jobs_path;
    string results_path;
    string keyword;
    int fields;
    int gen_bit;
    int rate;
    int aux;
    int reserve;
    int mode;
    logic [31:0] freq;
    logic [31:0] phase;
    logic [31:0] start_index;

    if (!$value$plusargs("jobs=%s", jobs_path)) $fatal(1, "+jobs= missing");
    if (!$value$plusargs("results=%s", results_path)) $fatal(1, "+results= missing");
    jobs_file = $fopen(jobs_path, "r");
    if (jobs_file == 0) $fatal(1, "cannot open %s", jobs_path);
    results_file = $fopen(results_path, "w");
    if (results_file == 0) $fatal(1, "cannot open %s", results_path);
    void'($urandom(32'd20240));
    for (int i = 0; i < NumChannels * RingLen; i++) ring_mem[i] = `VRX_RING_WORD_W'($urandom);

    stall_permille = 0;
    job_to_ofdm = 1'b0;
    job_index = -1;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);

    forever begin
      if ($fscanf(jobs_file, "%s", keyword) != 1) $fatal(1, "jobs file: missing end");
      if (keyword == "end") break;
      if (keyword != "job") $fatal(1, "jobs file: unexpected %s", keyword);
      fields = $fscanf(
          jobs_file,
          "%d %d %d %d %d %d %h %h %h %d %d %d %d %d",
          job_index,
          job_channel,
          job_type,
          mode,
          job_log2n,
          job_slot,
          freq,
          phase,
          start_index,
          abort_after,
          reset_after,
          stall_permille,
          read_order,
          read_gap_permille
      );
      if (fields != 14) $fatal(1, "jobs file: bad job line");
      job_size = 1 << job_log2n;
      load_window(job_size);

      gen_bit = $urandom_range(1);
      rate = $urandom_range(2);
      aux = $urandom_range(65535);
      reserve = $urandom_range(255);
      job_desc = '0;
      job_desc[`VRX_JOB_CH] = 3'(job_channel);
      job_desc[`VRX_JOB_GEN] = 1'(gen_bit);
      job_desc[`VRX_JOB_TYPE] = 3'(job_type);
      job_desc[`VRX_JOB_MODE] = 2'(mode);
      job_desc[`VRX_JOB_LOG2N] = 4'(job_log2n);
      job_desc[`VRX_JOB_RATE] = 2'(rate);
      job_desc[`VRX_JOB_START] = start_index;
      job_desc[`VRX_JOB_SLOT] = `VRX_SLOT_W'(job_slot);
      job_desc[`VRX_JOB_FREQ] = freq;
      job_desc[`VRX_JOB_PHASE] = phase;
      job_desc[`VRX_JOB_AUX] = 16'(aux);
      job_desc[`VRX_JOB_RESERVE] = 8'(reserve);
      job_to_ofdm = (job_type == 3) || (job_type == 4);

      run_job();
      jobs_run++;
      if (watchdog_fired) break;
    end

    // Nothing may follow the last job
    job_index = -1;
    wait_cycles(AbortQuietCycles);
    $fdisplay(results_file, "summary %0d %0d", total_errors, jobs_run);
    $fclose(results_file);
    $display("testbench finished: %0d jobs, %0d errors", jobs_run, total_errors);
    $finish;
  end

endmodule

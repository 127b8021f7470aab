// Unit testbench of vrx_ofdm: plays the FFT hand-off and the peak side of the shared reciprocal,
// and checks LLRs, equalized symbols, records with their FINE and DRIFT, context words and the
// peak's reciprocals
`include "vrx_defs.vh"

// Testbench signals start from their declared values, and job numbers are wider than needed
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */

module tb_ofdm;

  localparam NUM_CHANNELS = 8;
  localparam MAX_JOBS = 64;
  localparam MAX_LLRS = 704;
  localparam MAX_WORDS = 256;
  localparam READ_GARBAGE = 32'hDEAD_BEEF;
  localparam RECIP_LATENCY = 18;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       res_valid = 1'b0;
  logic [     `VRX_JOB_W-1:0] res_desc = '0;
  logic [ `VRX_FFT_EXP_W-1:0] res_exp = '0;
  logic                       res_done;
  logic                       rd_en;
  logic [    `VRX_FFT_AW-1:0] rd_addr;
  logic [`VRX_FFT_WORD_W-1:0] rd_data;
  logic                       m_llr_valid;
  logic                       m_llr_ready = 1'b0;
  logic [               63:0] m_llr_data;
  logic [                7:0] m_llr_keep;
  logic                       m_llr_last;
  logic [                2:0] m_llr_ch;
  logic [                1:0] m_llr_type;
  logic                       of_valid;
  logic                       of_ready = 1'b0;
  logic [      `VRX_OF_W-1:0] of_record;
  logic                       peak_recip_req = 1'b0;
  logic [`VRX_RECIP_IN_W-1:0] peak_recip_value = '0;
  logic                       peak_recip_ack;
  logic                       peak_recip_done;
  logic [`VRX_RECIP_EXP_W-1:0] peak_recip_exp;
  logic [`VRX_RECIP_FRAC_W-1:0] peak_recip_frac;

  always #1 clk = ~clk;

  vrx_ofdm #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .res_valid  (res_valid),
      .res_desc   (res_desc),
      .res_exp    (res_exp),
      .res_done   (res_done),
      .rd_en      (rd_en),
      .rd_addr    (rd_addr),
      .rd_data    (rd_data),
      .m_llr_valid(m_llr_valid),
      .m_llr_ready(m_llr_ready),
      .m_llr_data (m_llr_data),
      .m_llr_keep (m_llr_keep),
      .m_llr_last (m_llr_last),
      .m_llr_ch   (m_llr_ch),
      .m_llr_type (m_llr_type),
      .of_valid   (of_valid),
      .of_ready   (of_ready),
      .of_record  (of_record),
      .peak_recip_req  (peak_recip_req),
      .peak_recip_value(peak_recip_value),
      .peak_recip_ack  (peak_recip_ack),
      .peak_recip_done (peak_recip_done),
      .peak_recip_exp  (peak_recip_exp),
      .peak_recip_frac (peak_recip_frac)
  );

  // Case contents
  int job_count;
  int ready_pct;
  int record_pct;
  int stall_max;
  int peak_pct;
  int stall_left = 0;
  int job_type[MAX_JOBS];
  int job_ch[MAX_JOBS];
  int job_gen[MAX_JOBS];
  int job_log2n[MAX_JOBS];
  int job_mod[MAX_JOBS];
  int job_train_index[MAX_JOBS];
  int job_shift[MAX_JOBS];
  int job_capture[MAX_JOBS];
  int job_last[MAX_JOBS];
  int job_exp[MAX_JOBS];
  int job_zero_h[MAX_JOBS];
  int job_beats[MAX_JOBS];
  int job_llr_count[MAX_JOBS];
  logic [31:0] job_words[MAX_JOBS][MAX_WORDS];
  int job_llrs[MAX_JOBS][MAX_LLRS];
  bit job_exact[MAX_JOBS][MAX_LLRS];
  int job_h_count[MAX_JOBS];
  int job_h_bin[MAX_JOBS][MAX_WORDS];
  real job_h_re[MAX_JOBS][MAX_WORDS];
  real job_h_im[MAX_JOBS][MAX_WORDS];
  bit job_has_fine[MAX_JOBS];
  longint job_z_re[MAX_JOBS];
  longint job_z_im[MAX_JOBS];
  real job_psi_applied[MAX_JOBS];
  real job_psi_tolerance[MAX_JOBS];
  bit job_has_drift[MAX_JOBS];
  bit job_has_theta[MAX_JOBS];
  real job_theta[MAX_JOBS];
  real job_tau_formula[MAX_JOBS];
  real job_tau_applied[MAX_JOBS];
  real job_tau_tolerance[MAX_JOBS];

  // Run state
  string case_name;
  int failures = 0;
  string first_failure = "";
  longint cycle = 0;
  longint max_cycles = 2000000;
  logic [31:0] buffer[MAX_WORDS];
  logic handed = 1'b0;
  int done_count = 0;
  int hand_job = -1;
  int burst_job_queue[$];
  int record_job_queue[$];
  int burst_beat = 0;
  int burst_bytes[$];
  int records_seen = 0;
  int llrs_checked = 0;
  int llr_max_error = 0;
  int llr_off_by_more_than_one = 0;
  int eq_checked = 0;
  int eq_max_error = 0;
  int eq_capture_jobs = 0;
  int words_checked = 0;
  bit burst_complete[MAX_JOBS];
  int hand_cycles[MAX_JOBS];
  int record_cycles[MAX_JOBS];
  longint hand_start;
  longint job_start_cycle[MAX_JOBS];
  longint read_cycles[$];
  real data_pace[MAX_JOBS];

  task automatic fail(input string reason);
    failures++;
    if (first_failure == "") first_failure = reason;
    $display("ERROR %0t: %s", $time, reason);
  endtask

  function automatic bit is_capture(input int job);
    return job_type[job] == int'(`VRX_TYPE_PAYLOAD) && job_capture[job] != 0;
  endfunction

  // TRAIN_INDEX 1 and 3 form H and psi, 0 and 2 only keep Y1
  function automatic bit is_estimate(input int job);
    return job_type[job] == int'(`VRX_TYPE_TRAINING) && job_train_index[job] % 2 == 1;
  endfunction

  // Reads the case file written by gen_ofdm.py
  task automatic load_case(input string path);
    int fd;
    int n;
    string tag;
    int job;
    int count;
    int index;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED %s: cannot open %s", case_name, path);
      $fatal(1);
    end
    n = $fscanf(fd, "%s %d %d %d %d %d", tag, ready_pct, record_pct, stall_max, peak_pct, job_count);
    if (n != 6 || tag != "C" || job_count > MAX_JOBS) begin
      $display("TEST FAILED %s: bad case header", case_name);
      $fatal(1);
    end
    job = -1;
    while (!$feof(fd)) begin
      n = $fscanf(fd, "%s", tag);
      if (n != 1) break;
      if (tag == "J") begin
        job++;
        n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d", job_type[job], job_ch[job],
                    job_gen[job], job_log2n[job], job_mod[job], job_train_index[job],
                    job_shift[job], job_capture[job], job_last[job], job_exp[job],
                    job_zero_h[job], job_beats[job], job_llr_count[job]);
        if (n != 13 || job_train_index[job] < 0 || job_train_index[job] > 3 ||
            (job_type[job] != int'(`VRX_TYPE_TRAINING) && job_train_index[job] != 0)) begin
          $display("TEST FAILED %s: bad job line %0d", case_name, job);
          $fatal(1);
        end
        job_h_count[job] = 0;
        job_has_fine[job] = 1'b0;
        job_has_drift[job] = 1'b0;
        job_has_theta[job] = 1'b0;
        for (int i = 0; i < MAX_LLRS; i++) job_exact[job][i] = 1'b0;
      end else if (tag == "B") begin
        for (int w = 0; w < (1 << job_log2n[job]); w++) begin
          n = $fscanf(fd, "%h", job_words[job][w]);
          if (n != 1) begin
            $display("TEST FAILED %s: short buffer in job %0d", case_name, job);
            $fatal(1);
          end
        end
      end else if (tag == "L" || tag == "E") begin
        // E lists Re z and Im z per data subcarrier of a capture job, L the LLRs of the others
        if ((tag == "E") != is_capture(job)) begin
          $display("TEST FAILED %s: %s list in job %0d of the wrong kind", case_name, tag, job);
          $fatal(1);
        end
        for (int i = 0; i < job_llr_count[job]; i++) begin
          n = $fscanf(fd, "%d", job_llrs[job][i]);
          if (n != 1) begin
            $display("TEST FAILED %s: short value list in job %0d", case_name, job);
            $fatal(1);
          end
        end
      end else if (tag == "X") begin
        n = $fscanf(fd, "%d", count);
        for (int i = 0; i < count; i++) begin
          n = $fscanf(fd, "%d", index);
          if (n != 1 || index >= job_llr_count[job]) begin
            $display("TEST FAILED %s: bad exact list in job %0d", case_name, job);
            $fatal(1);
          end
          job_exact[job][index] = 1'b1;
        end
      end else if (tag == "F") begin
        // Z of the unit's own definition, and psi as the channel applied it with its tolerance
        n = $fscanf(fd, "%d %d %f %f", job_z_re[job], job_z_im[job], job_psi_applied[job], job_psi_tolerance[job]);
        if (n != 4) begin
          $display("TEST FAILED %s: bad F line in job %0d", case_name, job);
          $fatal(1);
        end
        job_has_fine[job] = 1'b1;
      end else if (tag == "D") begin
        // tau from the tracked slope in 2^-8 sample, and the applied shift in samples
        n = $fscanf(fd, "%f %f %f", job_tau_formula[job], job_tau_applied[job], job_tau_tolerance[job]);
        if (n != 3) begin
          $display("TEST FAILED %s: bad D line in job %0d", case_name, job);
          $fatal(1);
        end
        job_has_drift[job] = 1'b1;
      end else if (tag == "T") begin
        // theta in turns from the pilots with H as stored
        n = $fscanf(fd, "%f", job_theta[job]);
        if (n != 1) begin
          $display("TEST FAILED %s: bad T line in job %0d", case_name, job);
          $fatal(1);
        end
        job_has_theta[job] = 1'b1;
      end else if (tag == "H") begin
        n = $fscanf(fd, "%d", job_h_count[job]);
        for (int i = 0; i < job_h_count[job]; i++) begin
          n = $fscanf(fd, "%d %f %f", job_h_bin[job][i], job_h_re[job][i], job_h_im[job][i]);
          if (n != 3) begin
            $display("TEST FAILED %s: short H list in job %0d", case_name, job);
            $fatal(1);
          end
        end
      end else begin
        $display("TEST FAILED %s: unknown line %s", case_name, tag);
        $fatal(1);
      end
    end
    $fclose(fd);
    if (job + 1 != job_count) begin
      $display("TEST FAILED %s: %0d jobs read, %0d announced", case_name, job + 1, job_count);
      $fatal(1);
    end
  endtask

  function automatic logic [15:0] aux_field(input int job);
    logic [15:0] aux;
    aux = '0;
    aux[`VRX_AUX_MOD] = job_mod[job][1:0];
    aux[`VRX_AUX_LAST] = job_last[job][0];
    aux[`VRX_AUX_EQ_CAPTURE] = job_capture[job][0];
    aux[`VRX_AUX_TRAIN_INDEX] = job_train_index[job][1:0];
    aux[`VRX_AUX_LLR_SHIFT] = job_shift[job][4:0];
    return aux;
  endfunction

  function automatic real magnitude(input real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic logic [`VRX_JOB_W-1:0] descriptor(input int job);
    logic [`VRX_JOB_W-1:0] desc;
    desc = '0;
    desc[`VRX_JOB_CH] = job_ch[job][2:0];
    desc[`VRX_JOB_GEN] = job_gen[job][0];
    desc[`VRX_JOB_TYPE] = job_type[job][2:0];
    desc[`VRX_JOB_MODE] = `VRX_MODE_ROTATE;
    desc[`VRX_JOB_LOG2N] = job_log2n[job][3:0];
    desc[`VRX_JOB_START] = $urandom;
    desc[`VRX_JOB_FREQ] = $urandom;
    desc[`VRX_JOB_PHASE] = $urandom;
    desc[`VRX_JOB_AUX] = aux_field(job);
    return desc;
  endfunction

  // FFT buffer: data exactly two cycles after the read, garbage otherwise
  logic [31:0] read_d1 = READ_GARBAGE;
  logic [31:0] read_d2 = READ_GARBAGE;
  assign rd_data = read_d2;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    read_d1 <= READ_GARBAGE;
    if (rd_en) begin
      if (!handed) fail("buffer read while the buffer is not handed over");
      else if (rd_addr >= (1 << job_log2n[hand_job])) fail($sformatf("read of bin %0d outside M", rd_addr));
      else read_d1 <= buffer[rd_addr[7:0]];
      read_cycles.push_back(cycle);
    end
    read_d2 <= read_d1;
    if (res_done) begin
      if (!handed) fail("res_done without a hand-off");
      done_count <= done_count + 1;
    end
  end

  // Hand-off driver, one job at a time like the FFT engine
  task automatic run_jobs();
    for (int job = 0; job < job_count; job++) begin
      repeat ($urandom_range(0, 40)) @(posedge clk);
      for (int w = 0; w < MAX_WORDS; w++) buffer[w] = (w < (1 << job_log2n[job])) ? job_words[job][w] : READ_GARBAGE;
      if (job_type[job] == int'(`VRX_TYPE_PAYLOAD)) burst_job_queue.push_back(job);
      record_job_queue.push_back(job);
      hand_job = job;
      handed = 1'b1;
      res_desc <= descriptor(job);
      res_exp <= job_exp[job][`VRX_FFT_EXP_W-1:0];
      res_valid <= 1'b1;
      read_cycles.delete();
      @(posedge clk);
      hand_start = cycle;
      job_start_cycle[job] = cycle;
      while (!res_done) @(posedge clk);
      hand_cycles[job] = int'(cycle - hand_start);
      data_pace[job] = data_pass_pace(job);
      // The engine may take a few cycles to drop its valid after our done
      repeat ($urandom_range(0, 3)) @(posedge clk);
      res_valid <= 1'b0;
      res_desc <= '0;
      @(posedge clk);
      handed = 1'b0;
      if (done_count != job + 1) fail($sformatf("job %0d: %0d done pulses in all", job, done_count));
    end
  endtask

  // LLR sink with random ready
  logic held_valid = 1'b0;
  logic [63:0] held_data;
  logic [7:0] held_keep;
  logic held_last;

  always @(posedge clk) begin
    if (rst_n) begin
      if (held_valid && !m_llr_valid) fail("m_llr_valid dropped before ready");
      if (held_valid && m_llr_valid && (m_llr_data != held_data || m_llr_keep != held_keep || m_llr_last != held_last))
        fail("LLR beat changed while waiting");
      held_valid <= m_llr_valid && !m_llr_ready;
      held_data  <= m_llr_data;
      held_keep  <= m_llr_keep;
      held_last  <= m_llr_last;
      if (m_llr_valid && m_llr_ready) take_beat();
    end
    // Random ready, with an occasional long stall when the case asks for it
    if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      m_llr_ready <= 1'b0;
    end else if (stall_max > 0 && $urandom_range(0, 63) == 0) begin
      stall_left <= $urandom_range(1, stall_max);
      m_llr_ready <= 1'b0;
    end else begin
      m_llr_ready <= ($urandom_range(0, 99) < ready_pct);
    end
  end

  task automatic take_beat();
    int job;
    logic [1:0] burst_type;
    if (burst_job_queue.size() == 0) begin
      fail("LLR beat without a payload job");
      return;
    end
    job = burst_job_queue[0];
    burst_type = is_capture(job) ? `VRX_BURST_EQ : `VRX_BURST_LLR;
    if (m_llr_type != burst_type) fail($sformatf("job %0d: burst type %0d", job, m_llr_type));
    if (m_llr_ch != job_ch[job][2:0]) fail($sformatf("job %0d: burst channel %0d", job, m_llr_ch));
    if (is_capture(job)) take_equalized_beat(job);
    else take_llr_beat(job);
    burst_beat++;
    if (m_llr_last) begin
      if (is_capture(job)) check_equalized(job);
      else check_burst(job);
      burst_complete[job] = 1'b1;
      void'(burst_job_queue.pop_front());
      burst_beat = 0;
      burst_bytes.delete();
    end
  endtask

  // Four Q3.12 components per beat, Re z0 in the low half-word
  task automatic take_equalized_beat(input int job);
    if (m_llr_keep != 8'hFF) fail($sformatf("job %0d beat %0d: keep %02x in an equalized burst", job, burst_beat, m_llr_keep));
    for (int part = 0; part < 4; part++) begin
      if (m_llr_data[16*part+:16] == 16'h8000)
        fail($sformatf("job %0d beat %0d: component -32768 outside [-32767, 32767]", job, burst_beat));
      burst_bytes.push_back(int'($signed(m_llr_data[16*part+:16])));
    end
  endtask

  task automatic take_llr_beat(input int job);
    int count;
    count = 0;
    for (int b = 0; b < 8; b++) begin
      if (m_llr_keep[b]) begin
        if (count != b) fail($sformatf("job %0d beat %0d: keep %02x not contiguous", job, burst_beat, m_llr_keep));
        count++;
        if (m_llr_data[8*b+:8] == 8'h80) fail($sformatf("job %0d beat %0d: LLR -128 outside [-127, 127]", job, burst_beat));
        burst_bytes.push_back(int'($signed(m_llr_data[8*b+:8])));
      end else if (m_llr_data[8*b+:8] != 8'd0) begin
        fail($sformatf("job %0d beat %0d: unused byte %0d not zero", job, burst_beat, b));
      end
    end
    if (!m_llr_last && m_llr_keep != 8'hFF) fail($sformatf("job %0d beat %0d: partial keep before last", job, burst_beat));
  endtask

  // Equalized values within 16 + |expected|/128 of the model, and exact where the datapath is
  task automatic check_equalized(input int job);
    int expect_value;
    int error;
    int bad;
    if (burst_beat != job_beats[job]) fail($sformatf("job %0d: %0d beats, expected %0d", job, burst_beat, job_beats[job]));
    if (burst_bytes.size() != job_llr_count[job]) begin
      fail($sformatf("job %0d: %0d z components, expected %0d", job, burst_bytes.size(), job_llr_count[job]));
      return;
    end
    bad = 0;
    for (int i = 0; i < job_llr_count[job]; i++) begin
      expect_value = job_llrs[job][i];
      error = burst_bytes[i] - expect_value;
      if (error < 0) error = -error;
      if (error > eq_max_error) eq_max_error = error;
      eq_checked++;
      if (job_exact[job][i] && error != 0) begin
        fail($sformatf("job %0d z component %0d: got %0d, expected exactly %0d", job, i, burst_bytes[i], expect_value));
      end else if (real'(error) > 16.0 + magnitude(real'(expect_value)) / 128.0) begin
        if (bad < 5) fail($sformatf("job %0d z component %0d: got %0d, expected %0d", job, i, burst_bytes[i], expect_value));
        bad++;
      end
    end
    if (bad >= 5) fail($sformatf("job %0d: %0d z components outside the tolerance", job, bad));
  endtask

  task automatic check_burst(input int job);
    int expect_value;
    int error;
    int bad;
    if (burst_beat != job_beats[job]) fail($sformatf("job %0d: %0d beats, expected %0d", job, burst_beat, job_beats[job]));
    if (burst_bytes.size() != job_llr_count[job]) begin
      fail($sformatf("job %0d: %0d LLRs, expected %0d", job, burst_bytes.size(), job_llr_count[job]));
      return;
    end
    bad = 0;
    for (int i = 0; i < job_llr_count[job]; i++) begin
      expect_value = job_llrs[job][i];
      error = burst_bytes[i] - expect_value;
      if (error < 0) error = -error;
      if (error > llr_max_error) llr_max_error = error;
      if (error > 1) begin
        llr_off_by_more_than_one++;
        $display("NOTE job %0d LLR %0d: got %0d, expected %0d", job, i, burst_bytes[i], expect_value);
      end
      llrs_checked++;
      // Directed bins are exact in the datapath, so they must match to the bit
      if (job_exact[job][i] && error != 0) begin
        fail($sformatf("job %0d LLR %0d: got %0d, expected exactly %0d", job, i, burst_bytes[i], expect_value));
      end else if (error > 2 + (expect_value < 0 ? -expect_value : expect_value) / 16) begin
        if (bad < 5) fail($sformatf("job %0d LLR %0d: got %0d, expected %0d", job, i, burst_bytes[i], expect_value));
        bad++;
      end
    end
    if (bad >= 5) fail($sformatf("job %0d: %0d LLRs outside the tolerance", job, bad));
  endtask

  // Peak side of the shared reciprocal: requests of every magnitude, held until the
  // acknowledge, and each result checked against 1/x when its done arrives. Like vrx_peak, we
  // ask again only after the result. At 100 percent we ask often between estimate jobs, so
  // that the peak side was served last when one starts, and during an estimate job only in
  // the cycle after every third OFDM request, so that both meet a free reciprocal after
  // either side was served last.
  typedef struct {
    longint ack_cycle;
    logic [`VRX_RECIP_IN_W-1:0] value;
  } peak_request_t;

  peak_request_t peak_queue[$];
  longint peak_rise_cycle = 0;
  int peak_requests = 0;
  int peak_results = 0;
  int peak_longest_wait = 0;
  int contention_cycles = 0;
  int ties[2] = '{0, 0};
  int ofdm_requests = 0;
  real peak_worst = 0.0;
  logic estimate_job;

  assign estimate_job = handed && is_estimate(hand_job);

  function automatic logic [`VRX_RECIP_IN_W-1:0] peak_value();
    logic [`VRX_RECIP_IN_W-1:0] value;
    if ($urandom_range(0, 49) == 0) return '0;
    value = `VRX_RECIP_IN_W'($urandom) >> $urandom_range(0, `VRX_RECIP_IN_W - 1);
    return (value == '0) ? `VRX_RECIP_IN_W'(1) : value;
  endfunction

  task automatic check_peak_result();
    peak_request_t request;
    real got;
    real error;
    if (peak_queue.size() == 0) begin
      fail("peak done without an acknowledged request");
      return;
    end
    request = peak_queue.pop_front();
    peak_results++;
    if (cycle - request.ack_cycle != RECIP_LATENCY)
      fail($sformatf("peak done %0d cycles after its acknowledge", cycle - request.ack_cycle));
    if (request.value == '0) begin
      if (peak_recip_exp != '0 || peak_recip_frac != '1) fail("peak reciprocal of zero not saturated");
    end else begin
      got = (1.0 + real'(peak_recip_frac) / 2048.0) / (2.0 ** peak_recip_exp);
      error = magnitude(got * real'(request.value) - 1.0);
      if (error > peak_worst) peak_worst = error;
      if (error > 1.0 / 2048.0) fail($sformatf("peak 1/%0d: got %e, relative error %e", request.value, got, error));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (peak_recip_done) check_peak_result();
      if (peak_recip_req && dut.recip_pending) contention_cycles++;
      if (peak_recip_req && dut.recip_pending && !dut.u_recip.busy) ties[dut.u_recip.served_peak_reg]++;
      if (peak_recip_req && peak_recip_ack) begin
        peak_queue.push_back('{cycle, peak_recip_value});
        if (int'(cycle - peak_rise_cycle) > peak_longest_wait) peak_longest_wait = int'(cycle - peak_rise_cycle);
        if (cycle - peak_rise_cycle > RECIP_LATENCY)
          fail($sformatf("peak request waited %0d cycles for its acknowledge", cycle - peak_rise_cycle));
      end
      if (peak_recip_ack) begin
        peak_recip_req <= 1'b0;
        peak_recip_value <= `VRX_RECIP_IN_W'($urandom);
      end else if (!peak_recip_req && peak_queue.size() == 0 && handed &&
                   ((peak_pct < 100) ? ($urandom_range(0, 99) < peak_pct) :
                    estimate_job ? (dut.recip_request && (ofdm_requests % 3 == 0)) : ($urandom_range(0, 4) == 0))) begin
        peak_recip_req <= 1'b1;
        peak_recip_value <= peak_value();
        peak_rise_cycle <= cycle + 1;
        peak_requests++;
      end
      if (dut.recip_request) ofdm_requests++;
    end
  end

  // Rotation of every data product against the exact rotation by -(theta + k alpha), with
  // theta and 8 alpha as the unit's CORDIC gave them in 2^-24 turn, within 2^-20 |p| + 2
  typedef struct {
    real re;
    real im;
    int k;
  } rotation_t;

  rotation_t rotation_queue[$];
  int rotation_job = 0;
  int rotation_k = 0;
  int rotations_checked = 0;
  int rotation_bad = 0;
  int rotation_count[MAX_JOBS];
  int payload_jobs = 0;
  real rotation_theta = 0.0;
  real rotation_alpha = 0.0;
  real rotation_worst = 0.0;
  localparam real ROTATION_SCALE = 1048576.0;

  function automatic int next_data_k(input int k);
    int next;
    next = k + 1;
    while (next == 0 || ((next < 0 ? -next : next) % 8 == 4)) next++;
    return next;
  endfunction

  task automatic check_rotation();
    rotation_t request;
    real turn;
    real exact_re;
    real exact_im;
    real length;
    real error;
    if (rotation_queue.size() == 0) begin
      fail("rotated product without a rotation");
      return;
    end
    request = rotation_queue.pop_front();
    rotation_count[rotation_job]++;
    if (request.k > 3 * (1 << job_log2n[rotation_job]) / 8) fail($sformatf("job %0d: more rotations than data subcarriers", rotation_job));
    turn = -2.0 * 3.14159265358979323846 * (rotation_theta + real'(request.k) * rotation_alpha);
    exact_re = request.re * $cos(turn) - request.im * $sin(turn);
    exact_im = request.re * $sin(turn) + request.im * $cos(turn);
    length = $sqrt(request.re ** 2 + request.im ** 2);
    error = $sqrt((real'($signed(dut.u_track.rotated_re)) - exact_re) ** 2 +
                  (real'($signed(dut.u_track.rotated_im)) - exact_im) ** 2);
    rotations_checked++;
    if (error / (length / ROTATION_SCALE + 2.0) > rotation_worst) rotation_worst = error / (length / ROTATION_SCALE + 2.0);
    if (error > length / ROTATION_SCALE + 2.0) begin
      if (rotation_bad < 5)
        fail($sformatf("job %0d k %0d: rotated (%0d, %0d), expected (%f, %f)", rotation_job, request.k,
                       $signed(dut.u_track.rotated_re), $signed(dut.u_track.rotated_im), exact_re, exact_im));
      rotation_bad++;
    end
  endtask

  // Angles in 2^-24 turn, alpha in 2^-27 turn as 8 alpha in 2^-24
  task automatic load_angles();
    rotation_job = hand_job;
    rotation_theta = real'($signed(dut.u_track.theta_reg)) / 16777216.0;
    rotation_alpha = real'($signed(dut.u_track.alpha_reg)) / 134217728.0;
    rotation_k = -3 * (1 << job_log2n[hand_job]) / 8;
    if (rotation_queue.size() != 0) fail("rotations left over from the previous symbol");
  endtask

  task automatic queue_rotation();
    rotation_queue.push_back('{real'($signed(dut.u_track.rho_re)), real'($signed(dut.u_track.rho_im)), rotation_k});
    rotation_k = next_data_k(rotation_k);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_track.phase_load_reg) load_angles();
      if (dut.u_track.rotated_valid) check_rotation();
      if (dut.u_track.rotate_start) queue_rotation();
    end
  end

  // Records with random ready
  always @(posedge clk) begin
    if (rst_n && of_valid && of_ready) take_record();
    of_ready <= ($urandom_range(0, 99) < record_pct);
  end

  task automatic take_record();
    int job;
    if (record_job_queue.size() == 0) begin
      fail("record without a job");
      return;
    end
    job = record_job_queue.pop_front();
    records_seen++;
    record_cycles[job] = int'(cycle - job_start_cycle[job]);
    if (of_record[`VRX_OF_CH] != job_ch[job][2:0]) fail($sformatf("job %0d: record channel", job));
    if (of_record[`VRX_OF_GEN] != job_gen[job][0]) fail($sformatf("job %0d: record generation", job));
    if (of_record[`VRX_OF_TYPE] != job_type[job][2:0]) fail($sformatf("job %0d: record type", job));
    if (of_record[`VRX_OF_AUX] != aux_field(job)) fail($sformatf("job %0d: record AUX", job));
    if (of_record[`VRX_OF_ZERO_H] != job_zero_h[job][0])
      fail($sformatf("job %0d: ZERO_H %0d, expected %0d", job, of_record[`VRX_OF_ZERO_H], job_zero_h[job]));
    if (of_record[`VRX_OF_BEATS] != job_beats[job][7:0])
      fail($sformatf("job %0d: BEATS %0d, expected %0d", job, of_record[`VRX_OF_BEATS], job_beats[job]));
    if (job_type[job] == int'(`VRX_TYPE_PAYLOAD) && !burst_complete[job]) fail($sformatf("job %0d: record before its burst", job));
    if (job_type[job] == int'(`VRX_TYPE_PAYLOAD) && rotation_count[job] != data_subcarriers(job))
      fail($sformatf("job %0d: %0d rotations, expected %0d", job, rotation_count[job], data_subcarriers(job)));
    if (job_h_count[job] != 0) check_context(job);
    check_fine(job);
    check_drift(job);
    check_theta(job);
  endtask

  // Z as the unit summed it, taken when its CORDIC starts. The buffer has gone back by then,
  // and the job is the one whose record comes next.
  longint fine_z_re[MAX_JOBS];
  longint fine_z_im[MAX_JOBS];
  int fine_starts[MAX_JOBS];
  int fines_checked = 0;
  int fines_second_pair = 0;
  int estimate_jobs = 0;
  int drifts_checked = 0;
  int drift_ties[2] = '{0, 0};
  int drift_slips = 0;
  int fines_applied = 0;
  int drifts_applied = 0;
  real fine_worst = 0.0;
  real fine_applied_worst = 0.0;
  real drift_worst = 0.0;
  real drift_applied_worst = 0.0;

  task automatic take_fine_start();
    int job;
    if (record_job_queue.size() == 0) begin
      fail("CORDIC start for psi without a job");
      return;
    end
    job = record_job_queue[0];
    if (!is_estimate(job)) begin
      fail("CORDIC start for psi outside an estimate job");
      return;
    end
    fine_z_re[job] = longint'($signed(dut.u_track.slope_re_reg));
    fine_z_im[job] = longint'($signed(dut.u_track.slope_im_reg));
    fine_starts[job]++;
  endtask

  always @(posedge clk) begin
    if (rst_n && dut.u_track.fine_start) take_fine_start();
  end

  // Estimate records that the unit held for psi after the job's last reciprocal
  int psi_waits = 0;

  always @(posedge clk) begin
    if (rst_n && dut.job_end && dut.mode_estimate && dut.fine_busy) psi_waits++;
  end

  // Distance of two angles in turns, folded into [-1/2, 1/2)
  function automatic real turn_distance(input real a, input real b);
    real d;
    d = a - b;
    return d - $floor(d + 0.5);
  endfunction

  // FINE: Z exactly as the specification sums it, psi within the CORDIC's 2 LSB of arg Z, and
  // close to the offset that the channel applied where the case gives a tolerance
  task automatic check_fine(input int job);
    real got;
    real expect_value;
    real error;
    if (!is_estimate(job)) begin
      if (of_record[`VRX_OF_FINE] != 16'd0) fail($sformatf("job %0d: FINE %04x outside an estimate job", job, of_record[`VRX_OF_FINE]));
      return;
    end
    if (!job_has_fine[job]) begin
      fail($sformatf("job %0d: estimate job without an expected psi", job));
      return;
    end
    if (fine_starts[job] != 1) fail($sformatf("job %0d: %0d CORDIC starts for psi", job, fine_starts[job]));
    if (fine_z_re[job] != job_z_re[job] || fine_z_im[job] != job_z_im[job])
      fail($sformatf("job %0d: Z (%0d, %0d), expected (%0d, %0d)", job, fine_z_re[job], fine_z_im[job], job_z_re[job], job_z_im[job]));
    if (real'(job_z_re[job]) ** 2 + real'(job_z_im[job]) ** 2 < 4096.0 ** 2)
      fail($sformatf("job %0d: |Z| below 4096, where the CORDIC bound does not hold", job));
    got = real'($signed(of_record[`VRX_OF_FINE])) / 65536.0;
    expect_value = $atan2(real'(job_z_im[job]), real'(job_z_re[job])) / (2.0 * 3.14159265358979323846);
    error = magnitude(turn_distance(got, expect_value)) * 65536.0;
    fines_checked++;
    if (job_train_index[job] == 3) fines_second_pair++;
    if (error > fine_worst) fine_worst = error;
    if (error > 2.0) fail($sformatf("job %0d: FINE %0d, expected %.2f in 2^-16 turn", job, $signed(of_record[`VRX_OF_FINE]), expect_value * 65536.0));
    if (job_psi_tolerance[job] > 0.0) begin
      error = magnitude(turn_distance(got, job_psi_applied[job]));
      fines_applied++;
      if (error > fine_applied_worst) fine_applied_worst = error;
      if (error > job_psi_tolerance[job])
        fail($sformatf("job %0d: psi %f turn, applied %f", job, got, job_psi_applied[job]));
    end
  endtask

  // DRIFT: -M alpha of the unit's own slope rounded half away from zero, that slope within
  // a 2^-8 sample of the one the specification's tracking gives, and the applied timing shift
  // where the case gives a tolerance
  task automatic check_drift(input int job);
    real exact;
    real rounded;
    real got;
    real error;
    if (job_type[job] != int'(`VRX_TYPE_PAYLOAD)) begin
      if (of_record[`VRX_OF_DRIFT] != 16'd0) fail($sformatf("job %0d: DRIFT %04x outside a payload job", job, of_record[`VRX_OF_DRIFT]));
      return;
    end
    if (!job_has_drift[job]) begin
      fail($sformatf("job %0d: payload job without an expected tau", job));
      return;
    end
    got = real'($signed(of_record[`VRX_OF_DRIFT]));
    exact = -real'($signed(dut.u_track.alpha_reg)) * real'(1 << job_log2n[job]) / 524288.0;
    rounded = (exact < 0.0) ? -$floor(-exact + 0.5) : $floor(exact + 0.5);
    if (exact - $floor(exact) == 0.5) drift_ties[exact > 0.0]++;
    if (got != rounded) fail($sformatf("job %0d: DRIFT %0d, expected %0d from alpha %0d", job, int'(got), int'(rounded), $signed(dut.u_track.alpha_reg)));
    error = magnitude(got - job_tau_formula[job]);
    drifts_checked++;
    if (magnitude(got) > 128.0) drift_slips++;
    if (error > drift_worst) drift_worst = error;
    if (error > 1.0) fail($sformatf("job %0d: DRIFT %0d, expected %.2f in 2^-8 sample", job, int'(got), job_tau_formula[job]));
    if (job_tau_tolerance[job] > 0.0) begin
      error = magnitude(got / 256.0 - job_tau_applied[job]);
      drifts_applied++;
      if (error > drift_applied_worst) drift_applied_worst = error;
      if (error > job_tau_tolerance[job])
        fail($sformatf("job %0d: tau %f sample, applied %f", job, got / 256.0, job_tau_applied[job]));
    end
  endtask

  // theta as the unit's CORDIC gave it against arg C from the generator. The limit is the
  // testbench's own: it takes the rounding of the pilots, of alpha and of the rotation angles,
  // and a plain sum of the pilots misses it by far in the case track_skew.
  localparam real THETA_LIMIT = 16.0;
  int thetas_checked = 0;
  real theta_worst = 0.0;

  task automatic check_theta(input int job);
    real error;
    if (job_type[job] != int'(`VRX_TYPE_PAYLOAD)) return;
    if (!job_has_theta[job]) begin
      fail($sformatf("job %0d: payload job without an expected theta", job));
      return;
    end
    error = real'($signed(dut.u_track.theta_reg)) / 16777216.0 - job_theta[job];
    error = (error - $floor(error + 0.5)) * 65536.0;
    thetas_checked++;
    if (magnitude(error) > theta_worst) theta_worst = magnitude(error);
    if (magnitude(error) > THETA_LIMIT)
      fail($sformatf("job %0d: theta %.1f in 2^-16 turn, expected %.1f", job,
                     real'($signed(dut.u_track.theta_reg)) / 256.0, job_theta[job] * 65536.0));
  endtask

  // After the second training job: stored H within half an LSB, 1/|H|^2 within one fraction LSB
  task automatic check_context(input int job);
    logic [47:0] word;
    int addr;
    int h_re;
    int h_im;
    longint power;
    real value;
    real error;
    int bad;
    bad = 0;
    for (int i = 0; i < job_h_count[job]; i++) begin
      addr = job_ch[job] * 256 + job_h_bin[job][i];
      word = dut.u_ctx_ram.g_regs.mem[addr];
      h_re = int'($signed(word[15:0]));
      h_im = int'($signed(word[31:16]));
      words_checked++;
      if (magnitude(real'(h_re) - job_h_re[job][i]) > 0.5001 || magnitude(real'(h_im) - job_h_im[job][i]) > 0.5001) begin
        if (bad < 5)
          fail($sformatf("job %0d bin %0d: H (%0d, %0d), expected (%f, %f)", job, job_h_bin[job][i], h_re, h_im,
                         job_h_re[job][i], job_h_im[job][i]));
        bad++;
      end
      power = longint'(h_re) * h_re + longint'(h_im) * h_im;
      if (power == 0) begin
        if (word[47:32] != {5'd0, 11'h7FF}) fail($sformatf("job %0d bin %0d: reciprocal of zero not saturated", job, job_h_bin[job][i]));
      end else begin
        value = (1.0 + real'(word[42:32]) / 2048.0) / (2.0 ** word[47:43]);
        error = magnitude(value * real'(power) - 1.0);
        if (error > 1.0 / 2048.0) begin
          if (bad < 5) fail($sformatf("job %0d bin %0d: reciprocal %e of %0d off by %e", job, job_h_bin[job][i], value, power, error));
          bad++;
        end
      end
    end
    if (bad >= 5) fail($sformatf("job %0d: %0d context words wrong", job, bad));
  endtask

  // Shortest and longest hand-off, from res_valid to res_done, and the record's latency from
  // res_valid, per job kind and size
  task automatic report_cycles();
    int longest[4][3];
    int shortest[4][3];
    int record_longest[4][3];
    int record_shortest[4][3];
    int kind;
    string names[4] = '{"store", "estimate", "payload", "capture"};
    for (int k = 0; k < 4; k++)
      for (int m = 0; m < 3; m++) begin
        longest[k][m] = 0;
        shortest[k][m] = 1 << 30;
        record_longest[k][m] = 0;
        record_shortest[k][m] = 1 << 30;
      end
    for (int job = 0; job < job_count; job++) begin
      kind = is_capture(job) ? 3 : (job_type[job] == int'(`VRX_TYPE_PAYLOAD)) ? 2 : int'(is_estimate(job));
      if (hand_cycles[job] > longest[kind][job_log2n[job]-6]) longest[kind][job_log2n[job]-6] = hand_cycles[job];
      if (hand_cycles[job] < shortest[kind][job_log2n[job]-6]) shortest[kind][job_log2n[job]-6] = hand_cycles[job];
      if (record_cycles[job] > record_longest[kind][job_log2n[job]-6])
        record_longest[kind][job_log2n[job]-6] = record_cycles[job];
      if (record_cycles[job] < record_shortest[kind][job_log2n[job]-6])
        record_shortest[kind][job_log2n[job]-6] = record_cycles[job];
    end
    for (int k = 0; k < 4; k++)
      for (int m = 0; m < 3; m++)
        if (longest[k][m] != 0)
          $display("%s: %s M=%0d hand-off %0d to %0d cycles, record after %0d to %0d cycles", case_name, names[k],
                   64 << m, shortest[k][m], longest[k][m], record_shortest[k][m], record_longest[k][m]);
  endtask

  function automatic int data_subcarriers(input int job);
    return 21 * (1 << job_log2n[job]) / 32;
  endfunction

  // The data pass reads the data subcarriers last, one read each
  function automatic real data_pass_pace(input int job);
    int count;
    int size;
    count = data_subcarriers(job);
    size = read_cycles.size();
    if (job_type[job] != int'(`VRX_TYPE_PAYLOAD) || size < count) return 0.0;
    return real'(read_cycles[size-1] - read_cycles[size-count]) / real'(count - 1);
  endfunction

  // Cycle budget of a tracked payload symbol. One symbol of 9M/8 samples at 500 kHz lasts
  // 1350 M cycles at 600 MHz, and eight such channels leave an eighth of that to each. Only
  // a sink that is always ready gives latencies that mean something here.
  task automatic check_budget();
    int budget;
    int latency;
    int measured[3];
    bit free_running;
    free_running = (ready_pct >= 100) && (record_pct >= 100) && (stall_max == 0);
    for (int m = 0; m < 3; m++) measured[m] = 0;
    for (int job = 0; job < job_count; job++) begin
      if (job_type[job] != int'(`VRX_TYPE_PAYLOAD) || is_capture(job)) continue;
      budget = 1350 * (1 << job_log2n[job]) / 8;
      latency = record_cycles[job];
      if (free_running && measured[job_log2n[job]-6] == 0)
        $display("%s: tracked payload M=%0d record after %0d cycles, hand-off %0d cycles, %0d data subcarriers, %.2f cycles each over the hand-off, data pass %.2f cycles each, budget %0d cycles",
                 case_name, 1 << job_log2n[job], latency, hand_cycles[job], data_subcarriers(job),
                 real'(hand_cycles[job]) / real'(data_subcarriers(job)), data_pace[job], budget);
      measured[job_log2n[job]-6]++;
      if (free_running && latency > budget)
        fail($sformatf("job %0d: payload record after %0d cycles, over the budget of %0d", job, latency, budget));
    end
    if (case_name == "cycles" && (measured[0] == 0 || measured[2] == 0))
      fail("no tracked payload symbol at M = 64 or M = 256 to hold against the budget");
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("case=%s", case_name)) case_name = "mix_m64";
    if (!$value$plusargs("dir=%s", dir)) dir = "build/ofdm/cases";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(32'd7331));
    load_case({dir, "/", case_name, "/case.txt"});
    for (int j = 0; j < MAX_JOBS; j++) begin
      burst_complete[j] = 1'b0;
      rotation_count[j] = 0;
      fine_starts[j] = 0;
    end
    for (int j = 0; j < job_count; j++) if (job_type[j] == int'(`VRX_TYPE_PAYLOAD)) payload_jobs++;
    for (int j = 0; j < job_count; j++) if (is_capture(j)) eq_capture_jobs++;
    for (int j = 0; j < job_count; j++) if (is_estimate(j)) estimate_jobs++;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_jobs();
    while (records_seen < job_count && cycle < max_cycles) @(posedge clk);
    repeat (50) @(posedge clk);

    if (records_seen != job_count) fail($sformatf("%0d of %0d records after %0d cycles", records_seen, job_count, cycle));
    if (burst_job_queue.size() != 0) fail($sformatf("%0d LLR bursts missing", burst_job_queue.size()));
    if (m_llr_valid || of_valid) fail("output still pending at the end");
    if (llrs_checked == 0 && eq_checked == 0) fail("no LLR or z component was checked");
    if (rotation_bad >= 5) fail($sformatf("%0d rotated products outside the bound", rotation_bad));
    if (rotation_queue.size() != 0) fail($sformatf("%0d rotations without a result", rotation_queue.size()));
    if (payload_jobs != 0 && rotations_checked == 0) fail("payload symbols but no rotation checked");
    if (eq_capture_jobs != 0 && eq_checked == 0) fail("capture jobs but no z component checked");
    if (fines_checked != estimate_jobs) fail($sformatf("%0d of %0d FINE values checked", fines_checked, estimate_jobs));
    // Without peak requests the last reciprocal of an estimate job ends before psi
    if (peak_pct == 0 && psi_waits != estimate_jobs)
      fail($sformatf("%0d of %0d estimate records held for psi without peak requests", psi_waits, estimate_jobs));
    if (payload_jobs != 0 && drifts_checked != payload_jobs) fail($sformatf("%0d of %0d DRIFT values checked", drifts_checked, payload_jobs));
    if (thetas_checked != payload_jobs) fail($sformatf("%0d of %0d theta values checked", thetas_checked, payload_jobs));
    if (peak_recip_req) fail("peak request still waiting at the end");
    if (peak_queue.size() != 0) fail($sformatf("%0d peak reciprocals without a result", peak_queue.size()));
    if (peak_pct >= 100 && (ties[0] == 0 || ties[1] == 0))
      fail($sformatf("ties at a free reciprocal: %0d after an OFDM start, %0d after a peak start", ties[0], ties[1]));

    report_cycles();
    check_budget();
    $display("%s: %0d jobs, %0d LLRs checked, largest error %0d, %0d off by more than one, %0d context words, %0d cycles",
             case_name, job_count, llrs_checked, llr_max_error, llr_off_by_more_than_one, words_checked, cycle);
    $display("%s: %0d rotations checked, worst error %.3f of 2^-20 |p| + 2", case_name, rotations_checked, rotation_worst);
    $display("%s: %0d FINE checked (%0d of a second pair), worst %.2f LSB from arg Z, %0d against the applied offset, worst %.5f turn, %0d records held for psi",
             case_name, fines_checked, fines_second_pair, fine_worst, fines_applied, fine_applied_worst, psi_waits);
    $display("%s: %0d DRIFT checked, worst %.2f LSB from the tracked slope, %0d against the applied shift, worst %.4f sample, %0d over half a sample, %0d + %0d ties",
             case_name, drifts_checked, drift_worst, drifts_applied, drift_applied_worst, drift_slips, drift_ties[0],
             drift_ties[1]);
    $display("%s: %0d theta checked, worst %.2f LSB of 2^-16 turn from arg C", case_name, thetas_checked, theta_worst);
    if (eq_checked != 0)
      $display("%s: %0d z components checked in %0d capture jobs, largest error %0d", case_name, eq_checked,
               eq_capture_jobs, eq_max_error);
    $display("%s: %0d peak reciprocals, longest wait %0d cycles, %0d cycles of contention, %0d + %0d ties, worst relative error %e",
             case_name, peak_results, peak_longest_wait, contention_cycles, ties[0], ties[1], peak_worst);
    if (failures == 0) begin
      $display("TEST PASSED %s", case_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", case_name, first_failure);
      $fatal(1);
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles + 100) begin
      $display("TEST FAILED %s: watchdog after %0d cycles", case_name, cycle);
      $fatal(1);
    end
  end

endmodule

// Directed and random scenarios of the vrx_sched testbench

localparam int T_SEARCH = 0;
localparam int T_SYNC = 1;
localparam int T_HEADER = 2;
localparam int T_TRAINING = 3;
localparam int T_PAYLOAD = 4;
localparam int C_OVERWRITE = 0;
localparam int C_OVERRUN = 1;
localparam int C_CANCEL = 2;

task automatic wait_tick_start();
  while (m_phase != 0) @(posedge clk);
endtask

// Write a job that is already ready, d samples into its window
task automatic write_ready(int c, int job_type, int log2n, int rate, int d, int reserve);
  write_job(make_desc(c, job_type, log2n, rate, index_add(wc[c], -d), reserve));
endtask

task automatic wait_run_phase(int c, int phase, int limit);
  int t;
  t = 0;
  while (!(run_ch == c && run_phase == phase) && t < limit) begin
    @(posedge clk);
    t++;
  end
  if (t >= limit) fail($sformatf("ch %0d never reached phase %0d", c, phase));
endtask

task automatic expect_count(string what, int got, int expected);
  if (got != expected) fail($sformatf("%s: %0d, expected %0d", what, got, expected));
endtask

// Eight ready jobs of mixed length and rate, dispatched earliest deadline first
task automatic test_edf_order();
  int chs[$];
  int dl[$];
  int order[$];
  fft_load_delay = 5;
  fft_xform_delay = 5;
  fft_read_delay = 5;
  fft_block <= 1'b1;
  for (int c = 0; c < NC; c++) set_w(c, 32'(5000 + 17 * c));
  write_ready(0, T_SEARCH, 7, 2, 500, 0);
  write_ready(1, T_SYNC, 6, 0, 300, 0);
  write_ready(3, T_PAYLOAD, 6, 1, 640, 7);
  write_ready(4, T_HEADER, 8, 0, 256, 5);
  write_ready(6, T_TRAINING, 7, 1, 200, 0);
  write_ready(7, T_SEARCH, 8, 2, 700, 0);
  // Equal deadlines on channels 5 and 2 need the same tick
  wait_tick_start();
  write_ready(5, T_SEARCH, 6, 0, 400, 0);
  write_ready(2, T_SEARCH, 6, 0, 400, 0);
  cycles(20);
  chs = '{0, 1, 2, 3, 4, 5, 6, 7};
  for (int c = 0; c < NC; c++) dl.push_back(m_deadline[c]);
  edf_order(chs, dl, order);
  if (m_deadline[2] != m_deadline[5]) fail("tie setup: deadlines of ch 2 and 5 differ");
  fft_block <= 1'b0;
  wait_drained(5000);
  expect_disp(order);
endtask

// Ready exactly at W - S = L, never for a window ahead of W
task automatic test_ready_rule();
  int none[$];
  fft_load_delay = 5;
  set_w(3, 32'd2000);
  write_job(make_desc(3, T_SYNC, 7, 0, 32'd1873, 0));
  cycles(60);
  expect_disp(none);
  step_w(3, 1);
  cycles(20);
  expect_disp('{3});
  wait_drained(2000);

  // Far ahead of W: an unsigned difference would call this overwritten
  set_w(4, 32'd100);
  write_job(make_desc(4, T_SEARCH, 6, 0, 32'h4000_0000, 0));
  write_job(make_desc(5, T_SEARCH, 6, 0, 32'd400, 0));
  set_w(4, 32'd3000);
  set_w(5, 32'd460);
  cycles(100);
  expect_disp('{3});
  expect_count("abort records", log_abort_ch.size(), 0);
  ch_cancel[4] <= 1'b1;
  ch_cancel[5] <= 1'b1;
  cycles(20);
  ch_cancel[4] <= 1'b0;
  ch_cancel[5] <= 1'b0;
  expect_aborts('{4, 5}, '{C_CANCEL, C_CANCEL});
endtask

// Window starts and write counts on both sides of the index wrap
task automatic test_index_wrap();
  logic [31:0] top;
  top = INDEX_MOD;
  fft_load_delay = 5;
  set_w(1, top - 150);
  write_job(make_desc(1, T_SEARCH, 7, 0, top - 100, 0));
  set_w(1, top - 1);
  cycles(40);
  expect_count("dispatches before the wrap", log_disp.size(), 0);
  set_w(1, 32'd28);
  cycles(40);
  expect_disp('{1});
  wait_drained(2000);

  set_w(2, top - 5);
  write_job(make_desc(2, T_SEARCH, 7, 0, 32'd10, 0));
  cycles(40);
  expect_disp('{1});
  set_w(2, 32'd138);
  cycles(40);
  expect_disp('{1, 2});
  wait_drained(2000);

  fft_block <= 1'b1;
  set_w(3, top - 200);
  write_job(make_desc(3, T_SEARCH, 6, 0, top - 300, 0));
  set_w(3, 32'd467);
  cycles(40);
  expect_count("abort records at d = RL - 1", log_abort_ch.size(), 0);
  step_w(3, 1);
  cycles(40);
  expect_aborts('{3}, '{C_OVERWRITE});
  fft_block <= 1'b0;
endtask

// A queued job is dropped when its first sample is about to be overwritten
task automatic test_overwrite_queued();
  fft_block <= 1'b1;
  set_w(2, 32'd64);
  write_job(make_desc(2, T_SEARCH, 6, 0, 32'd0, 0));
  set_w(5, 32'd1128);
  write_job(make_desc(5, T_SYNC, 7, 1, 32'd1000, 0));
  set_w(2, 32'(RL - 1));
  set_w(5, 32'(1000 + RL - 1));
  cycles(40);
  expect_count("abort records at RL - 1", log_abort_ch.size(), 0);
  step_w(2, 1);
  step_w(5, 1);
  cycles(40);
  expect_aborts('{2, 5}, '{C_OVERWRITE, C_OVERWRITE});
  expect_count("ev_overflow ch 2", ev_ovf_count[2], 1);
  expect_count("ev_overflow ch 5", ev_ovf_count[5], 1);
  expect_count("ev_search_skip ch 2", ev_skip_count[2], 1);
  expect_count("ev_search_skip ch 5", ev_skip_count[5], 0);
  fft_block <= 1'b0;
  expect_count("dispatches", log_disp.size(), 0);
endtask

// Overwrite point in the load aborts, after the load it does not
task automatic test_overwrite_load();
  fft_load_delay = 2000;
  set_w(6, 32'd128);
  write_job(make_desc(6, T_PAYLOAD, 7, 0, 32'd0, 10));
  wait_run_phase(6, PH_LOAD, 100);
  cycles(30);
  set_w(6, 32'(RL));
  cycles(40);
  expect_count("fft_abort", n_fft_abort, 1);
  expect_aborts('{6}, '{C_OVERWRITE});
  expect_count("ev_overflow ch 6", ev_ovf_count[6], 1);

  // The reservation came back: 250 must fit again
  fft_load_delay = 10;
  fft_xform_delay = 400;
  set_w(7, 32'd1128);
  write_job(make_desc(7, T_PAYLOAD, 7, 0, 32'd1000, 250));
  wait_run_phase(7, PH_XFORM, 200);
  set_w(7, 32'(1000 + RL + 5));
  wait_drained(3000);
  expect_disp('{6, 7});
  expect_count("fft_abort", n_fft_abort, 1);
  expect_count("abort records", log_abort_ch.size(), 1);
endtask

// One sample before the overwrite point a job is held, then dropped
task automatic test_near_overwrite();
  int none[$];
  fft_block <= 1'b1;
  set_w(0, 32'd300);
  write_job(make_desc(0, T_SEARCH, 6, 0, 32'd200, 0));
  set_w(0, 32'(200 + RL - 1));
  cycles(20);
  fft_block <= 1'b0;
  cycles(60);
  expect_disp(none);
  step_w(0, 1);
  cycles(40);
  expect_aborts('{0}, '{C_OVERWRITE});
endtask

// Header and payload jobs preempt a search job once, in its load or transform
task automatic test_preempt();
  fft_load_delay = 300;
  fft_xform_delay = 300;
  fft_read_delay = 50;
  set_w(1, 32'd1064);
  write_job(make_desc(1, T_SEARCH, 6, 0, 32'd1000, 0));
  wait_run_phase(1, PH_LOAD, 100);
  cycles(20);
  set_w(2, 32'd2000);
  write_ready(2, T_HEADER, 6, 0, 600, 5);
  wait_run_phase(2, PH_LOAD, 100);
  expect_count("preemptions", n_preempt, 1);
  wait_run_phase(1, PH_LOAD, 2000);

  // The search job was preempted once and now runs to its end
  set_w(3, 32'd3000);
  write_ready(3, T_PAYLOAD, 6, 0, 650, 9);
  wait_drained(5000);
  expect_disp('{1, 2, 1, 3});
  expect_count("preemptions", n_preempt, 1);

  // Preemption in the transform
  set_w(4, 32'd4064);
  write_job(make_desc(4, T_SEARCH, 7, 1, 32'd3936, 0));
  wait_run_phase(4, PH_XFORM, 1000);
  cycles(20);
  set_w(5, 32'd5000);
  write_ready(5, T_PAYLOAD, 6, 0, 700, 3);
  wait_drained(5000);
  expect_disp('{1, 2, 1, 3, 4, 5, 4});
  expect_count("preemptions", n_preempt, 2);
  expect_count("abort records", log_abort_ch.size(), 0);
endtask

// No preemption by a later deadline, by other job types, after the
// transform, or of a job that is not a search
task automatic test_no_preempt();
  fft_load_delay = 200;
  fft_xform_delay = 200;
  fft_read_delay = 400;
  set_w(0, 32'd1400);
  write_job(make_desc(0, T_SEARCH, 6, 0, 32'd1000, 0));
  wait_run_phase(0, PH_LOAD, 100);
  set_w(1, 32'd2000);
  write_ready(1, T_HEADER, 6, 0, 70, 5);
  set_w(2, 32'd2000);
  write_ready(2, T_SYNC, 6, 0, 700, 0);
  set_w(3, 32'd2000);
  write_ready(3, T_TRAINING, 6, 0, 700, 0);
  wait_run_phase(0, PH_READOUT, 1000);
  set_w(4, 32'd2000);
  write_ready(4, T_PAYLOAD, 6, 0, 720, 2);
  wait_drained(10000);
  expect_count("fft_abort", n_fft_abort, 0);
  expect_disp('{0, 4, 2, 3, 1});

  fft_read_delay = 30;
  set_w(5, 32'd3000);
  write_ready(5, T_SYNC, 6, 0, 64, 0);
  wait_run_phase(5, PH_LOAD, 100);
  set_w(6, 32'd3000);
  write_ready(6, T_HEADER, 6, 0, 700, 5);
  wait_drained(5000);
  expect_count("fft_abort", n_fft_abort, 0);
endtask

// Output credits: reserve at dispatch, back by fifo_pop and release
task automatic test_credits();
  fft_load_delay = 20;
  fft_xform_delay = 20;
  fft_read_delay = 20;
  set_w(0, 32'd1000);
  write_ready(0, T_PAYLOAD, 6, 0, 64, 200);
  wait_drained(2000);
  fft_block <= 1'b1;
  set_w(1, 32'd1000);
  write_ready(1, T_PAYLOAD, 6, 0, 500, 100);
  set_w(2, 32'd1000);
  write_ready(2, T_SEARCH, 6, 0, 64, 0);
  cycles(10);
  fft_block <= 1'b0;
  cycles(300);
  expect_disp('{0, 2});
  pop(43);
  cycles(30);
  expect_disp('{0, 2});
  pop(1);
  wait_drained(2000);
  expect_disp('{0, 2, 1});

  // No credits left: a first header waits for its 5
  set_w(3, 32'd1000);
  write_ready(3, T_HEADER, 6, 0, 64, 5);
  cycles(40);
  expect_disp('{0, 2, 1});
  release_credits(4);
  cycles(40);
  expect_disp('{0, 2, 1});
  expect_count("model credits", m_credits, 4);
  release_credits(1);
  wait_drained(2000);
  expect_disp('{0, 2, 1, 3});
  expect_count("model credits", m_credits, 0);
endtask

// A payload job still without room at the overwrite point ends as overrun
task automatic test_overrun();
  fft_load_delay = 20;
  fft_xform_delay = 20;
  fft_read_delay = 20;
  set_w(0, 32'd1000);
  write_ready(0, T_PAYLOAD, 6, 0, 64, 255);
  wait_drained(2000);
  set_w(1, 32'd1000);
  write_ready(1, T_PAYLOAD, 6, 0, 64, 10);
  fft_block <= 1'b1;
  set_w(2, 32'd1000);
  write_ready(2, T_SEARCH, 6, 0, 64, 0);
  set_w(1, 32'(936 + RL));
  set_w(2, 32'(936 + RL));
  cycles(60);
  expect_aborts('{1, 2}, '{C_OVERRUN, C_OVERWRITE});
  expect_count("ev_overflow ch 1", ev_ovf_count[1], 0);
  expect_count("ev_overflow ch 2", ev_ovf_count[2], 1);
  fft_block <= 1'b0;
  release_credits(255);
endtask

// Cancel drops a queued job and one in its load, a job past its load finishes
task automatic test_cancel();
  fft_block <= 1'b1;
  set_w(3, 32'd1000);
  write_ready(3, T_SYNC, 6, 0, 100, 0);
  set_w(1, 32'd1000);
  write_job(make_desc(1, T_SEARCH, 6, 0, 32'd990, 0));
  cycles(20);
  ch_cancel[3] <= 1'b1;
  ch_cancel[1] <= 1'b1;
  cycles(10);
  // A new job for a cancelled channel is refused
  job_desc <= make_desc(3, T_SEARCH, 6, 0, 32'd2000, 0);
  job_valid <= 1'b1;
  cycles(10);
  job_valid <= 1'b0;
  ch_cancel[3] <= 1'b0;
  ch_cancel[1] <= 1'b0;
  cycles(20);
  expect_aborts('{1, 3}, '{C_CANCEL, C_CANCEL});
  fft_block <= 1'b0;

  // In the load
  fft_load_delay = 500;
  set_w(4, 32'd1000);
  write_ready(4, T_PAYLOAD, 6, 0, 100, 20);
  wait_run_phase(4, PH_LOAD, 100);
  cycles(50);
  ch_cancel[4] <= 1'b1;
  cycles(20);
  ch_cancel[4] <= 1'b0;
  expect_count("fft_abort", n_fft_abort, 1);
  expect_aborts('{1, 3, 4}, '{C_CANCEL, C_CANCEL, C_CANCEL});

  // Past the load
  fft_load_delay = 10;
  fft_xform_delay = 300;
  set_w(5, 32'd1000);
  write_ready(5, T_PAYLOAD, 6, 0, 100, 236);
  wait_run_phase(5, PH_XFORM, 100);
  ch_cancel[5] <= 1'b1;
  wait_drained(2000);
  ch_cancel[5] <= 1'b0;
  expect_count("fft_abort", n_fft_abort, 1);
  expect_disp('{4, 5});
  expect_count("model credits", m_credits, 20);

  // An inactive channel is treated as cancelled
  fft_block <= 1'b1;
  set_w(6, 32'd1000);
  write_ready(6, T_SEARCH, 6, 0, 100, 0);
  ch_active[6] <= 1'b0;
  cycles(20);
  ch_active[6] <= 1'b1;
  fft_block <= 1'b0;
  expect_aborts('{1, 3, 4, 6}, '{C_CANCEL, C_CANCEL, C_CANCEL, C_CANCEL});
  expect_count("ev_search_skip ch 1", ev_skip_count[1], 0);
  expect_count("ev_search_skip ch 6", ev_skip_count[6], 0);
  release_credits(236);
endtask

// Deadlines on both sides of the 2^16 tick wrap
task automatic test_deadline_wrap();
  int chs[$];
  int dl[$];
  int order[$];
  fft_load_delay = 5;
  fft_xform_delay = 5;
  fft_read_delay = 5;
  while (m_tick < 16'hff80) cycles(1000);
  fft_block <= 1'b1;
  for (int c = 0; c < 3; c++) set_w(c, 32'd5000);
  write_ready(0, T_SEARCH, 6, 0, 64, 0);
  write_ready(1, T_SEARCH, 6, 0, 600, 0);
  write_ready(2, T_SEARCH, 6, 0, 700, 0);
  write_ready(3, T_SEARCH, 6, 2, 100, 0);
  cycles(20);
  chs = '{0, 1, 2, 3};
  for (int c = 0; c < 4; c++) dl.push_back(m_deadline[c]);
  edf_order(chs, dl, order);
  if (!(m_deadline[0] < 16'h0400 && m_deadline[2] > 16'hff00))
    fail($sformatf("wrap setup: deadlines %p", dl));
  fft_block <= 1'b0;
  wait_drained(5000);
  expect_disp(order);
endtask

// Random traffic on all channels against the model
bit random_on = 0;
int writing_ch = -1;
int last_step[NC];

task automatic test_random(int seed);
  void'($urandom(seed));
  owed = 0;
  random_on = 1;
  fork
    // Write counts
    begin
      while (random_on) begin
        int c;
        c = $urandom_range(0, NC - 1);
        if (c != writing_ch && now - last_step[c] >= 8) begin
          wait_safe();
          if (c != writing_ch) begin
            wc[c] <= index_add(wc[c], 1);
            last_step[c] = now;
          end
        end
        cycles($urandom_range(1, 3));
      end
    end
    // Jobs from a sync-like writer
    begin
      while (random_on) begin
        int c;
        int job_type;
        int log2n;
        int reserve;
        c = $urandom_range(0, NC - 1);
        if (m_state[c] == M_EMPTY && !cancelled(c) && !abort_valid) begin
          job_type = $urandom_range(0, 4);
          log2n = $urandom_range(6, 8);
          reserve = (job_type == T_HEADER) ? 5 : (job_type == T_PAYLOAD) ? $urandom_range(1, 90) : 0;
          writing_ch = c;
          cycles(2);
          if ($urandom_range(0, 2) == 0) begin
            logic [31:0] first_start;
            first_start = index_add(wc[c], longint'($urandom_range(0, 900)) - 600);
            write_pair(make_desc(c, job_type, log2n, $urandom_range(0, 2), first_start, reserve),
                       make_desc(c, $urandom_range(0, 4), log2n, $urandom_range(0, 2),
                                 index_add(first_start, longint'($urandom_range(0, 300)) - 60),
                                 $urandom_range(0, 1) * $urandom_range(1, 40)));
          end else begin
            write_job(make_desc(c, job_type, log2n, $urandom_range(0, 2),
                                index_add(wc[c], longint'($urandom_range(0, 900)) - 600), reserve));
          end
          writing_ch = -1;
        end
        cycles($urandom_range(1, 20));
      end
    end
    // Output drain and credit releases
    begin
      while (random_on) begin
        if (owed > 0 && $urandom_range(0, 3) == 0) begin
          if ($urandom_range(0, 9) == 0) begin
            int n;
            n = $urandom_range(1, (owed > 255) ? 255 : owed);
            owed -= n;
            release_credits(n);
          end else begin
            owed--;
            pop(1);
          end
        end else cycles(1);
      end
    end
    // Back-pressure on abort records
    begin
      while (random_on) begin
        abort_ready <= $urandom_range(0, 9) < 7;
        cycles(1);
      end
    end
    // Cancels and FFT timing
    begin
      while (random_on) begin
        if ($urandom_range(0, 999) == 0) begin
          int c;
          c = $urandom_range(0, NC - 1);
          ch_cancel[c] <= 1'b1;
          cycles($urandom_range(10, 100));
          ch_cancel[c] <= 1'b0;
        end
        if ($urandom_range(0, 99) == 0) begin
          fft_load_delay = $urandom_range(5, 400);
          fft_xform_delay = $urandom_range(5, 400);
          fft_read_delay = $urandom_range(5, 200);
          fft_recover = $urandom_range(1, 6);
        end
        if ($urandom_range(0, 1999) == 0) begin
          fft_block <= 1'b1;
          cycles($urandom_range(100, 3000));
          fft_block <= 1'b0;
        end
        cycles(1);
      end
    end
    begin
      cycles(150000);
      random_on = 0;
    end
  join
  // Windows ahead of W would wait forever now, so we cancel what is left
  abort_ready <= 1'b1;
  fft_block <= 1'b0;
  ch_cancel <= '1;
  cycles(50);
  ch_cancel <= '0;
  wait_drained(100000);
  $display("  random seed %0d: %0d dispatches, %0d aborts, %0d preemptions", seed,
           log_disp.size(), log_abort_ch.size(), n_preempt);
  if (log_disp.size() < 100 || log_abort_ch.size() < 5 || n_preempt < 1)
    fail("random run did not reach enough dispatches, aborts and preemptions");
endtask

// Every expected record exactly once, the records of one channel in the order
// of their aborts. The specification sets no order between channels.
task automatic expect_records(int chs[$], int gens[$], int causes[$]);
  if (log_abort_ch.size() != chs.size())
    fail($sformatf("%0d abort records, expected %0d: %p/%p/%p", log_abort_ch.size(), chs.size(),
                   log_abort_ch, log_abort_gen, log_abort_cause));
  for (int c = 0; c < NC; c++) begin
    int got[$];
    int want[$];
    foreach (log_abort_ch[i])
    if (log_abort_ch[i] == c) got.push_back(4 * log_abort_gen[i] + log_abort_cause[i]);
    foreach (chs[i]) if (chs[i] == c) want.push_back(4 * gens[i] + causes[i]);
    if (got != want)
      fail($sformatf("ch %0d abort records (4 gen + cause) %p, expected %p", c, got, want));
  end
endtask

task automatic ready_pulse(int low);
  abort_ready <= 1'b1;
  @(posedge clk);
  abort_ready <= 1'b0;
  cycles(low);
endtask

// Aborts of queued and loading jobs pile up behind a record the consumer holds
task automatic test_abort_stall();
  logic [`VRX_JOB_W-1:0] d[NC];
  logic [`VRX_JOB_W-1:0] again;
  int chs[$];
  int gens[$];
  int causes[$];
  int limit;

  // Leave 6 credits, so that a payload of 10 finds no room
  fft_load_delay = 20;
  fft_xform_delay = 20;
  fft_read_delay = 20;
  set_w(2, 32'd1000);
  write_ready(2, T_PAYLOAD, 6, 0, 64, 250);
  wait_drained(2000);

  // A payload job in its load
  abort_ready <= 1'b0;
  fft_load_delay = 3000;
  set_w(5, 32'd2000);
  d[5] = make_desc(5, T_PAYLOAD, 6, 0, 32'd1900, 3);
  write_job(d[5]);
  wait_run_phase(5, PH_LOAD, 100);
  fft_block <= 1'b1;

  // Queued jobs on five more channels
  set_w(0, 32'd3000);
  d[0] = make_desc(0, T_SEARCH, 6, 0, 32'd2900, 0);
  write_job(d[0]);
  set_w(1, 32'd4000);
  d[1] = make_desc(1, T_PAYLOAD, 6, 0, 32'd3900, 10);
  write_job(d[1]);
  set_w(3, 32'd5000);
  d[3] = make_desc(3, T_SYNC, 7, 1, 32'd4800, 0);
  write_job(d[3]);
  set_w(6, 32'd6000);
  d[6] = make_desc(6, T_SEARCH, 6, 0, 32'd5900, 0);
  write_job(d[6]);
  set_w(7, 32'd7000);
  d[7] = make_desc(7, T_HEADER, 6, 0, 32'd6900, 5);
  write_job(d[7]);
  cycles(20);
  expect_count("dispatches before the aborts", log_disp.size(), 2);

  // First record, held
  set_w(6, 32'(5900 + RL));
  cycles(30);
  if (!(abort_valid && abort_ch == 3'd6)) fail("no record for ch 6 on offer");
  chs.push_back(6);
  gens.push_back(int'(d[6][`VRX_JOB_GEN]));
  causes.push_back(C_OVERWRITE);

  // The loading job and a queued one cancelled in one cycle, a payload overrun
  ch_cancel[5] <= 1'b1;
  ch_cancel[3] <= 1'b1;
  cycles(10);
  ch_cancel[5] <= 1'b0;
  ch_cancel[3] <= 1'b0;
  set_w(1, 32'(3900 + RL));
  cycles(30);
  expect_count("fft_abort", n_fft_abort, 1);
  expect_count("records taken while held", log_abort_ch.size(), 0);
  if (!(abort_valid && abort_ch == 3'd6)) fail("record for ch 6 not held");
  chs = '{6, 5, 3, 1};
  gens = '{int'(d[6][`VRX_JOB_GEN]), int'(d[5][`VRX_JOB_GEN]), int'(d[3][`VRX_JOB_GEN]),
           int'(d[1][`VRX_JOB_GEN])};
  causes = '{C_OVERWRITE, C_CANCEL, C_CANCEL, C_OVERRUN};

  // One record out, two more aborts behind the next one
  ready_pulse(4);
  ch_cancel[0] <= 1'b1;
  set_w(7, 32'(6900 + RL));
  ch_cancel[0] <= 1'b0;
  cycles(20);
  expect_count("records after one pulse", log_abort_ch.size(), 1);
  chs.push_back(0);
  gens.push_back(int'(d[0][`VRX_JOB_GEN]));
  causes.push_back(C_CANCEL);
  chs.push_back(7);
  gens.push_back(int'(d[7][`VRX_JOB_GEN]));
  causes.push_back(C_OVERWRITE);

  // Channel 6 takes a new job once its record is gone, and loses it too
  set_w(6, 32'd9000);
  again = make_desc(6, T_SEARCH, 6, 0, 32'd8950, 0);
  again[`VRX_JOB_GEN] = ~d[6][`VRX_JOB_GEN];
  write_job(again);
  ch_cancel[6] <= 1'b1;
  cycles(10);
  ch_cancel[6] <= 1'b0;
  chs.push_back(6);
  gens.push_back(int'(again[`VRX_JOB_GEN]));
  causes.push_back(C_CANCEL);

  // Drain with one ready cycle in seven
  limit = 0;
  while ((abort_valid || log_abort_ch.size() < chs.size()) && limit < 40) begin
    ready_pulse(6);
    limit++;
  end
  abort_ready <= 1'b1;
  fft_block <= 1'b0;
  cycles(20);
  expect_records(chs, gens, causes);
  expect_disp('{2, 5});
  if (n_stall_owed < 50)
    fail($sformatf("only %0d held cycles with another abort due", n_stall_owed));
  release_credits(250);
endtask

// Random aborts on every channel against a consumer that stalls in bursts
task automatic test_abort_storm(int seed);
  void'($urandom(seed));
  owed = 0;
  random_on = 1;
  fft_load_delay = 300;
  fft_xform_delay = 100;
  fft_read_delay = 50;
  fork
    // Write counts, in steps and in jumps past the overwrite point
    begin
      while (random_on) begin
        int c;
        c = $urandom_range(0, NC - 1);
        if (c != writing_ch) begin
          wait_safe();
          if (c != writing_ch) wc[c] <= index_add(wc[c], $urandom_range(0, 3) == 0 ?
                                                  $urandom_range(100, 500) : 1);
        end
        cycles($urandom_range(2, 12));
      end
    end
    // Jobs
    begin
      while (random_on) begin
        int c;
        int job_type;
        int reserve;
        c = $urandom_range(0, NC - 1);
        if (m_state[c] == M_EMPTY && !cancelled(c)) begin
          job_type = $urandom_range(0, 4);
          reserve = (job_type == T_HEADER) ? 5 : (job_type == T_PAYLOAD) ? $urandom_range(1, 60) : 0;
          writing_ch = c;
          cycles(2);
          write_job(make_desc(c, job_type, $urandom_range(6, 7), $urandom_range(0, 2),
                              index_add(wc[c], -longint'($urandom_range(0, 700))), reserve));
          writing_ch = -1;
        end
        cycles($urandom_range(1, 8));
      end
    end
    // Output drain
    begin
      while (random_on) begin
        if (owed > 0 && $urandom_range(0, 1) == 0) begin
          owed--;
          pop(1);
        end else cycles(1);
      end
    end
    // Consumer of abort records, low in bursts
    begin
      while (random_on) begin
        abort_ready <= 1'b0;
        cycles($urandom_range(3, 30));
        abort_ready <= 1'b1;
        cycles($urandom_range(1, 4));
      end
    end
    // Cancels and FFT stalls
    begin
      while (random_on) begin
        if ($urandom_range(0, 59) == 0) begin
          int c;
          c = $urandom_range(0, NC - 1);
          ch_cancel[c] <= 1'b1;
          cycles($urandom_range(5, 40));
          ch_cancel[c] <= 1'b0;
        end
        if ($urandom_range(0, 499) == 0) begin
          fft_block <= 1'b1;
          cycles($urandom_range(50, 500));
          fft_block <= 1'b0;
        end
        cycles(1);
      end
    end
    begin
      cycles(40000);
      random_on = 0;
    end
  join
  abort_ready <= 1'b1;
  fft_block <= 1'b0;
  ch_cancel <= '1;
  cycles(50);
  ch_cancel <= '0;
  wait_drained(100000);
  $display("  abort storm seed %0d: %0d dispatches, %0d aborts, %0d held cycles with another due",
           seed, log_disp.size(), log_abort_ch.size(), n_stall_owed);
  if (log_abort_ch.size() < 200 || n_stall_owed < 400)
    fail("abort storm did not reach enough aborts behind a held record");
endtask

// ---------------------------------------------------------------------------
// Paired jobs

task automatic write_pair(logic [`VRX_JOB_W-1:0] first, logic [`VRX_JOB_W-1:0] second);
  int guard;
  second[`VRX_JOB_CH] = first[`VRX_JOB_CH];
  second[`VRX_JOB_GEN] = first[`VRX_JOB_GEN];
  wait_safe();
  job_desc <= first;
  job_second <= second;
  job_pair <= 1'b1;
  job_valid <= 1'b1;
  @(posedge clk);
  guard = 0;
  while (!job_ready) begin
    @(posedge clk);
    guard++;
    if (guard > 100000) begin
      fail("pair write timed out");
      break;
    end
  end
  job_valid <= 1'b0;
  job_pair <= 1'b0;
  cycles(2);
endtask

// Both windows of a pair d1 and d2 samples into their data
task automatic write_pair_ready(int c, int job_type, int second_type, int log2n, int d1, int d2);
  write_pair(make_desc(c, job_type, log2n, 0, index_add(wc[c], -d1), 0),
             make_desc(c, second_type, log2n, 0, index_add(wc[c], -d2), 0));
endtask

// The first window runs first, and the second then competes in deadline order
// at once, with its own deadline
task automatic test_pair_order();
  fft_block <= 1'b1;
  set_w(2, 32'd1000);
  set_w(5, 32'd1000);
  write_pair_ready(2, T_SYNC, T_SYNC, 7, 300, 268);
  write_ready(5, T_SYNC, 7, 0, 280, 0);
  cycles(20);
  fft_block <= 1'b0;
  wait_drained(3000);
  expect_disp('{2, 5, 2});

  // A second window with the earliest deadline goes straight after its first
  fft_block <= 1'b1;
  set_w(3, 32'd2000);
  set_w(6, 32'd2000);
  write_ready(6, T_SYNC, 7, 0, 200, 0);
  write_pair_ready(3, T_TRAINING, T_TRAINING, 7, 400, 390);
  cycles(20);
  fft_block <= 1'b0;
  wait_drained(3000);
  expect_disp('{2, 5, 2, 3, 3, 6});
  expect_count("second windows dispatched", n_second_disp, 2);
  expect_count("abort records", log_abort_ch.size(), 0);

  // A second window not yet ready is offered once its data is in
  set_w(4, 32'd3000);
  write_pair(make_desc(4, T_SYNC, 7, 0, 32'd2800, 0), make_desc(4, T_SYNC, 7, 0, 32'd2900, 0));
  cycles(600);
  expect_disp('{2, 5, 2, 3, 3, 6, 4});
  set_w(4, 32'd3028);
  wait_drained(3000);
  expect_disp('{2, 5, 2, 3, 3, 6, 4, 4});
endtask

// Cancels of a pair: queued, in the first load, and between the two windows
task automatic test_pair_cancel();
  int none[$];
  fft_block <= 1'b1;
  set_w(1, 32'd1000);
  write_pair_ready(1, T_SYNC, T_SYNC, 7, 300, 200);
  cycles(20);
  ch_cancel[1] <= 1'b1;
  cycles(20);
  ch_cancel[1] <= 1'b0;
  fft_block <= 1'b0;
  cycles(40);
  expect_aborts('{1}, '{C_CANCEL});
  expect_disp(none);

  // In the load of the first window
  fft_load_delay = 500;
  set_w(2, 32'd1000);
  write_pair_ready(2, T_TRAINING, T_TRAINING, 7, 300, 200);
  wait_run_phase(2, PH_LOAD, 100);
  cycles(50);
  ch_cancel[2] <= 1'b1;
  cycles(20);
  ch_cancel[2] <= 1'b0;
  wait_drained(2000);
  expect_count("fft_abort", n_fft_abort, 1);
  expect_aborts('{1, 2}, '{C_CANCEL, C_CANCEL});
  expect_disp('{2});

  // Between the two windows: the first finishes, and the record of the second
  // comes only after the first has left the FFT
  fft_load_delay = 10;
  fft_xform_delay = 600;
  set_w(3, 32'd1000);
  write_pair_ready(3, T_SYNC, T_SYNC, 7, 300, 200);
  wait_run_phase(3, PH_XFORM, 100);
  ch_cancel[3] <= 1'b1;
  cycles(100);
  ch_cancel[3] <= 1'b0;
  expect_count("abort records while the first runs", log_abort_ch.size(), 2);
  wait_drained(3000);
  expect_aborts('{1, 2, 3}, '{C_CANCEL, C_CANCEL, C_CANCEL});
  expect_disp('{2, 3});
  expect_count("fft_abort", n_fft_abort, 1);
  expect_count("second windows dispatched", n_second_disp, 0);
endtask

// Each window of a pair keeps its own overwrite guard
task automatic test_pair_overwrite();
  int none[$];
  // The first overwritten in the queue ends both with one record
  fft_block <= 1'b1;
  set_w(0, 32'd500);
  write_pair(make_desc(0, T_SYNC, 7, 0, 32'd100, 0), make_desc(0, T_SYNC, 7, 0, 32'd132, 0));
  set_w(0, 32'(100 + RL));
  cycles(40);
  fft_block <= 1'b0;
  cycles(40);
  expect_aborts('{0}, '{C_OVERWRITE});
  expect_disp(none);
  expect_count("ev_overflow ch 0", ev_ovf_count[0], 1);

  // The second overwritten while the first runs: its record follows the first
  fft_load_delay = 10;
  fft_xform_delay = 800;
  set_w(6, 32'd1000);
  write_pair(make_desc(6, T_TRAINING, 7, 0, 32'd800, 0),
             make_desc(6, T_TRAINING, 7, 0, 32'd810, 0));
  wait_run_phase(6, PH_XFORM, 100);
  set_w(6, 32'(810 + RL));
  cycles(100);
  expect_count("abort records while the first runs", log_abort_ch.size(), 1);
  expect_count("second windows lost", n_second_lost, 1);
  wait_drained(3000);
  expect_aborts('{0, 6}, '{C_OVERWRITE, C_OVERWRITE});
  expect_disp('{6});
  expect_count("ev_overflow ch 6", ev_ovf_count[6], 1);

  // The second overwritten before the first has run, the first then runs alone
  fft_load_delay = 40;
  fft_xform_delay = 60;
  fft_block <= 1'b1;
  set_w(7, 32'd1500);
  write_pair(make_desc(7, T_SYNC, 6, 0, 32'd1400, 0), make_desc(7, T_SYNC, 6, 0, 32'd1000, 0));
  set_w(7, 32'(1000 + RL));
  cycles(40);
  expect_count("abort records before the first has run", log_abort_ch.size(), 2);
  fft_block <= 1'b0;
  wait_drained(3000);
  expect_aborts('{0, 6, 7}, '{C_OVERWRITE, C_OVERWRITE, C_OVERWRITE});
  expect_disp('{6, 7});
  expect_count("second windows dispatched", n_second_disp, 0);

  // The first aborted in its load ends both
  fft_load_delay = 2000;
  set_w(5, 32'd2200);
  write_pair(make_desc(5, T_SYNC, 7, 0, 32'd2000, 0), make_desc(5, T_SYNC, 7, 0, 32'd2040, 0));
  wait_run_phase(5, PH_LOAD, 100);
  cycles(30);
  set_w(5, 32'(2000 + RL));
  wait_drained(4000);
  expect_aborts('{0, 6, 7, 5}, '{C_OVERWRITE, C_OVERWRITE, C_OVERWRITE, C_OVERWRITE});
  expect_disp('{6, 7, 5});
  expect_count("fft_abort", n_fft_abort, 1);
endtask

// Preemption of and by each window of a pair
task automatic test_pair_preempt();
  fft_load_delay = 300;
  fft_xform_delay = 300;
  fft_read_delay = 50;

  // A first window that is a search is preempted, runs again, then the second
  set_w(1, 32'd1100);
  write_pair(make_desc(1, T_SEARCH, 6, 0, 32'd1000, 0), make_desc(1, T_SEARCH, 6, 0, 32'd1030, 0));
  wait_run_phase(1, PH_LOAD, 100);
  cycles(20);
  set_w(2, 32'd2000);
  write_ready(2, T_HEADER, 6, 0, 700, 5);
  wait_drained(6000);
  expect_disp('{1, 2, 1, 1});
  expect_count("preemptions", n_preempt, 1);
  pop(5);

  // A first window that is a header preempts a search, and the second, with
  // the earlier deadline, runs before the search comes back
  set_w(4, 32'd3100);
  write_job(make_desc(4, T_SEARCH, 6, 0, 32'd3000, 0));
  wait_run_phase(4, PH_LOAD, 100);
  cycles(20);
  set_w(3, 32'd4000);
  write_pair_ready(3, T_HEADER, T_HEADER, 6, 720, 710);
  wait_drained(6000);
  expect_disp('{1, 2, 1, 1, 4, 3, 3, 4});
  expect_count("preemptions", n_preempt, 2);

  // A second window that is a header preempts a search started between the two
  set_w(5, 32'd5000);
  set_w(6, 32'd5100);
  write_pair(make_desc(5, T_SYNC, 6, 0, 32'd4930, 0), make_desc(5, T_HEADER, 6, 0, 32'd4970, 0));
  write_job(make_desc(6, T_SEARCH, 6, 0, 32'd5030, 0));
  wait_run_phase(6, PH_LOAD, 2000);
  cycles(20);
  set_w(5, 32'd5600);
  wait_drained(6000);
  expect_disp('{1, 2, 1, 1, 4, 3, 3, 4, 5, 6, 5, 6});
  expect_count("preemptions", n_preempt, 3);

  // A second window that is a search is preempted by a header
  set_w(7, 32'd6000);
  write_pair_ready(7, T_SYNC, T_SEARCH, 6, 200, 100);
  wait_run_phase(7, PH_READOUT, 2000);
  wait_run_phase(7, PH_LOAD, 2000);
  cycles(20);
  set_w(0, 32'd7000);
  write_ready(0, T_PAYLOAD, 6, 0, 700, 4);
  wait_drained(6000);
  expect_disp('{1, 2, 1, 1, 4, 3, 3, 4, 5, 6, 5, 6, 7, 7, 0, 7});
  expect_count("preemptions", n_preempt, 4);
  expect_count("abort records", log_abort_ch.size(), 0);
  expect_count("second windows dispatched", n_second_disp, 5);
endtask

task automatic expect_done_marks(int expected[$]);
  if (log_abort_done != expected)
    fail($sformatf("first_done of the abort records %p, expected %p", log_abort_done, expected));
endtask

// The abort record of a pair is marked when the first window finished, because
// that window's record can still be on its way to vrx_sync. Here the channel is
// disabled with the first past its load and re-enabled twice while that record
// would still be in flight: the jobs of both new generations end unmarked.
task automatic test_pair_record_owed();
  logic [`VRX_JOB_W-1:0] first;
  logic [`VRX_JOB_W-1:0] second;
  logic [`VRX_JOB_W-1:0] single;
  fft_load_delay = 10;
  fft_xform_delay = 400;
  set_w(3, 32'd1000);
  first = make_desc(3, T_SYNC, 7, 0, 32'd700, 0);
  second = make_desc(3, T_SYNC, 7, 0, 32'd732, 0);
  write_pair(first, second);
  wait_run_phase(3, PH_XFORM, 100);
  ch_cancel[3] <= 1'b1;
  cycles(20);
  expect_count("abort records while the first runs", log_abort_ch.size(), 0);
  wait_drained(3000);
  expect_aborts('{3}, '{C_CANCEL});
  expect_done_marks('{1});

  // First re-enable: the other generation, cancelled while queued
  ch_active[3] <= 1'b0;
  cycles(4);
  ch_cancel[3] <= 1'b0;
  ch_active[3] <= 1'b1;
  cycles(4);
  fft_block <= 1'b1;
  single = make_desc(3, T_SEARCH, 7, 0, 32'd1000, 0);
  single[`VRX_JOB_GEN] = ~first[`VRX_JOB_GEN];
  write_job(single);
  ch_cancel[3] <= 1'b1;
  cycles(20);
  ch_cancel[3] <= 1'b0;
  cycles(20);

  // Second re-enable: the first generation again, a pair whose first window
  // is cancelled before it has run
  single = make_desc(3, T_SEARCH, 7, 0, 32'd1000, 0);
  second = make_desc(3, T_SEARCH, 7, 0, 32'd1128, 0);
  single[`VRX_JOB_GEN] = first[`VRX_JOB_GEN];
  write_pair(single, second);
  ch_cancel[3] <= 1'b1;
  cycles(20);
  ch_cancel[3] <= 1'b0;
  fft_block <= 1'b0;
  wait_drained(3000);
  expect_aborts('{3, 3, 3}, '{C_CANCEL, C_CANCEL, C_CANCEL});
  expect_done_marks('{1, 0, 0});
  if (log_abort_gen[0] != log_abort_gen[2] || log_abort_gen[0] == log_abort_gen[1])
    fail($sformatf("generations of the abort records %p", log_abort_gen));

  // The second window overwritten after the first has left the FFT, and
  // aborted in its own load: both marked
  fft_xform_delay = 60;
  set_w(4, 32'd2000);
  write_pair(make_desc(4, T_SYNC, 7, 0, 32'd1800, 0), make_desc(4, T_SYNC, 7, 0, 32'd1832, 0));
  wait_run_phase(4, PH_READOUT, 2000);
  fft_block <= 1'b1;
  cycles(60);
  set_w(4, 32'(1832 + RL));
  cycles(40);
  fft_block <= 1'b0;
  wait_drained(3000);
  expect_aborts('{3, 3, 3, 4}, '{C_CANCEL, C_CANCEL, C_CANCEL, C_OVERWRITE});
  expect_done_marks('{1, 0, 0, 1});
  expect_disp('{3, 4});

  fft_load_delay = 1000;
  set_w(5, 32'd3000);
  write_pair_ready(5, T_SYNC, T_SYNC, 7, 500, 468);
  wait_run_phase(5, PH_XFORM, 2000);
  wait_run_phase(5, PH_LOAD, 4000);
  ch_cancel[5] <= 1'b1;
  cycles(30);
  ch_cancel[5] <= 1'b0;
  wait_drained(4000);
  expect_aborts('{3, 3, 3, 4, 5}, '{C_CANCEL, C_CANCEL, C_CANCEL, C_OVERWRITE, C_CANCEL});
  expect_done_marks('{1, 0, 0, 1, 1});
  expect_count("fft_abort", n_fft_abort, 1);

  // The first aborted in its load: unmarked
  set_w(2, 32'd4000);
  write_pair_ready(2, T_SYNC, T_SYNC, 7, 400, 368);
  wait_run_phase(2, PH_LOAD, 2000);
  cycles(30);
  set_w(2, 32'(4000 - 400 + RL));
  wait_drained(4000);
  expect_done_marks('{1, 0, 0, 1, 1, 0});
  expect_count("fft_abort", n_fft_abort, 2);

  // The second overwritten in its own load after the first finished: one
  // record OVERWRITE, marked, as soon as the load is abandoned
  fft_load_delay = 1000;
  set_w(6, 32'd5000);
  write_pair_ready(6, T_TRAINING, T_TRAINING, 7, 500, 468);
  wait_run_phase(6, PH_XFORM, 2000);
  wait_run_phase(6, PH_LOAD, 4000);
  cycles(30);
  set_w(6, 32'(5000 - 468 + RL));
  wait_drained(4000);
  expect_aborts('{3, 3, 3, 4, 5, 2, 6},
                '{C_CANCEL, C_CANCEL, C_CANCEL, C_OVERWRITE, C_CANCEL, C_OVERWRITE, C_OVERWRITE});
  expect_done_marks('{1, 0, 0, 1, 1, 0, 1});
  expect_count("fft_abort", n_fft_abort, 3);
  expect_count("ev_overflow ch 6", ev_ovf_count[6], 1);
endtask

// Reset at one clock edge while a job holds the FFT. The block starts afresh as
// after a longer reset, and the next job runs.
task automatic test_reset_one_cycle();
  fft_xform_delay = 300;
  set_w(2, 32'd1000);
  write_ready(2, T_PAYLOAD, 6, 0, 100, 20);
  wait_run_phase(2, PH_XFORM, 200);
  cycles(50);
  if (!fft_owned) fail("FFT not owned before the reset");
  rst_n <= 1'b0;
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  if (fft_owned) fail("FFT still owned after the reset");

  fft_xform_delay = 60;
  log_disp.delete();
  set_w(2, 32'd2000);
  write_ready(2, T_SEARCH, 6, 0, 100, 0);
  wait_drained(2000);
  expect_disp('{2});
  expect_count("model credits", m_credits, 256);
endtask

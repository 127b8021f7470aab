// Directed tests of vrx_sync, included into tb_sync

int want_packets[NC];
int want_ends[NC];

task automatic begin_test();
  reset_all();
  for (int c = 0; c < NC; c++) begin
    want_packets[c] = -1;
    want_ends[c] = -1;
  end
endtask

// One packet on a channel, with the job budget covering the packet and some search after it
task automatic packet(input int ch, input int sf, input int log2k, input longint lead, input longint f,
                      input int mod, input int mcode, input int nsym);
  sc[ch] = default_scen();
  sc[ch].sf = sf;
  sc[ch].log2k = log2k;
  sc[ch].lead = lead;
  sc[ch].f = f;
  sc[ch].mod = mod;
  sc[ch].mcode = mcode;
  sc[ch].nsym = nsym;
  sc[ch].budget = int'(lead >> sf) + 38 + nsym;
  want_packets[ch] = 1;
  want_ends[ch] = 1;
endtask

task automatic go();
  for (int c = 0; c < NC; c++) if (sc[c].budget > 0) enable(c);
  run_until_budget();
endtask

task automatic done(input string name);
  finish(name, want_packets, want_ends);
endtask

task automatic expect_at_least(input string what, input int got, input int least);
  if (got < least) fail($sformatf("%s is %0d, the scenario needs at least %0d", what, got, least));
endtask

localparam longint N7 = 128;
localparam int SYNC_SLACK_EDGES[2] = '{3, -3};
localparam int PREAMBLE_MOVES[4] = '{2, -2, 3, -3};
localparam int TIME_SFS[3] = '{7, 10, 11};

// Window start of a job as the design wrote it, counted from INDEX_START
task automatic expect_start(input int job, input longint start);
  if (!got_start[0].exists(job)) fail($sformatf("job %0d was not written", job));
  else if (got_start[0][job] != start)
    fail($sformatf("job %0d starts at %0d, expected %0d", job, got_start[0][job], start));
endtask

// Window start of a job less that of the job before it
task automatic expect_step(input int job, input longint step);
  if (!got_start[0].exists(job) || !got_start[0].exists(job - 1))
    fail($sformatf("job %0d or the one before was not written", job));
  else if (got_start[0][job] - got_start[0][job-1] != step)
    fail($sformatf("job %0d starts %0d after job %0d, expected %0d", job,
                   got_start[0][job] - got_start[0][job-1], job - 1, step));
endtask

// Header windows of channel ch report the sent symbol values as GROUP
task automatic header_groups_as_sent(input int ch);
  for (int h = 0; h < 8; h++) begin
    int content;
    longint shift;
    symbol_content(ch, 12 + h, sc[ch].sf, content, shift);
    ov_hdr_group[ch * 1000 + h] = int'(shift / 4);
  end
endtask

task automatic expect_kind(input int job, input int kind);
  if (!got_kind[0].exists(job)) fail($sformatf("job %0d was not written", job));
  else if (got_kind[0][job] != kind)
    fail($sformatf("job %0d has type %0d, expected %0d", job, got_kind[0][job], kind));
endtask

// F and T of the packet status, in 2^-8 bin and sample
task automatic expect_report(input longint f_q8, input longint t_q8);
  if (got_freq[0] != f_q8 || got_time[0] != t_q8)
    fail($sformatf("F %0d and T %0d, expected %0d and %0d", got_freq[0], got_time[0], f_q8, t_q8));
endtask

// Slip count in channel 0's context. Its field is not rewritten until the next
// E1, so it still holds the packet's count while the search runs after it.
function automatic int rtl_sigma();
  bit [`VRX_CTX_W-1:0] word;
  word = dut.u_store.g_channel[0].data_reg;
  return int'($signed(word[`VRX_CTX_SIGMA]));
endfunction

// The context's count saturates at 127 and -128, the reference's follows the window
task automatic check_sigma(input int expected);
  int saturated;
  saturated = (r_sigma[0] > 127) ? 127 : (r_sigma[0] < -128) ? -128 : r_sigma[0];
  if (rtl_sigma() != expected) fail($sformatf("context sigma %0d, expected %0d", rtl_sigma(), expected));
  if (saturated != expected)
    fail($sformatf("reference sigma %0d saturates to %0d, expected %0d", r_sigma[0], saturated, expected));
endtask

// Slip level in channel 0's context, as left by the last record before the
// packet's last one
function automatic int rtl_level();
  bit [`VRX_CTX_W-1:0] word;
  word = dut.u_store.g_channel[0].data_reg;
  return int'($signed(word[`VRX_CTX_SLIP_LEVEL]));
endfunction

task automatic check_level(input int expected);
  if (rtl_level() != expected) fail($sformatf("context slip level %0d, expected %0d", rtl_level(), expected));
  if (r_level[0] != expected) fail($sformatf("reference slip level %0d, expected %0d", r_level[0], expected));
endtask

task automatic check_moves(input int slips, input int repeats);
  if (r_slips[0] != slips || r_repeats[0] != repeats)
    fail($sformatf("%0d slips and %0d repeats, expected %0d and %0d", r_slips[0], r_repeats[0], slips,
                   repeats));
endtask

// AUX of jobs first to last of channel 0, as the design wrote them
task automatic expect_aux(input int first, input int last, input int value);
  for (int j = first; j <= last; j++) begin
    if (!got_aux[0].exists(j)) fail($sformatf("job %0d was not written", j));
    else if (got_aux[0][j] != 16'(value))
      fail($sformatf("job %0d carries AUX %0d, expected PAIR %0d", j, got_aux[0][j], value));
  end
endtask

// U' in the context of channel 0 when job j was answered, in 2^-10 bin
task automatic expect_uprime(input int job, input longint value);
  if (!got_uprime.exists(job)) fail($sformatf("job %0d was not answered", job));
  else if (longint'($signed(got_uprime[job])) != value)
    fail($sformatf("U' is %0d/1024 when job %0d is answered, expected %0d/1024", $signed(got_uprime[job]),
                   job, value));
endtask

// FREQ of job j of channel 0 for a header window that removes g (2^-8 bin)
task automatic expect_header_g(input int job, input longint g_q8);
  if (!got_job_freq[0].exists(job)) fail($sformatf("job %0d was not written", job));
  else if (got_job_freq[0][job] != freq_word(g_q8, sc[0].sf))
    fail($sformatf("job %0d FREQ %h, expected %h for g = %0d/256", job, got_job_freq[0][job],
                   freq_word(g_q8, sc[0].sf), g_q8));
endtask

// OTHER 0 on jobs first to last of channel 0
task automatic clear_other(input int first, input int last);
  for (int j = first; j <= last; j++) ov_other[j] = 0;
endtask

task automatic run_tests();

  // Detection with K = 2, 4, 8
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  go();
  done("detect_k2_sf7");

  begin_test();
  packet(0, 8, 2, 2 * 256 + 100, -7, 2, 1, 2);
  go();
  done("detect_k4_sf8");

  // DET_LOG2K 3 acts as 2 and 0 as 1, so these detect with K = 4 and K = 2
  begin_test();
  packet(0, 7, 3, 3 * N7 + 37, 5, 1, 0, 2);
  go();
  if (r_k(0) != 4) fail("reference K is not 4");
  done("k8_clamped");

  begin_test();
  packet(0, 7, 0, 3 * N7 + 37, 5, 1, 0, 2);
  go();
  done("k1_clamped");

  if (MAX_SF >= 9) begin
    // Search windows start 5 samples late, so U = f - 5 is negative
    begin_test();
    packet(0, 9, 3, 2 * 512 + 5, 3, 0, 2, 2);
    go();
    done("k8_clamped_sf9");
  end else begin
    $display("SKIP k8_clamped_sf9: needs MAX_SF 9 or more, run in the default build");
  end

  // SF below 7 acts as 7 and BW 3 as 2, SF above MAX_SF as MAX_SF (search jobs only)
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].sf = 5;
  sc[0].bw = 3;
  sc[0].truth_geometry = 0;
  go();
  done("sf_low_bw_clamped");

  begin_test();
  sc[0] = default_scen();
  sc[0].packet = 0;
  sc[0].sf = 15;
  sc[0].budget = 12;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  done("sf_high_clamped");

  if (MAX_SF >= 12) begin
    begin_test();
    packet(0, 12, 2, 4096 + 1000, -100, 1, 0, 2);
    go();
    done("detect_k4_sf12");

    begin_test();
    packet(0, 12, 1, 4096 + 1000, 1024, 0, 0, 1);
    go();
    done("foff_plus_quarter_sf12");

    begin_test();
    packet(0, 12, 1, 4096 + 1000, -1024, 0, 0, 1);
    go();
    done("foff_minus_quarter_sf12");
  end else begin
    $display("SKIP detect_k4_sf12: needs MAX_SF 12, run in the default build");
    $display("SKIP foff_plus_quarter_sf12: needs MAX_SF 12, run in the default build");
    $display("SKIP foff_minus_quarter_sf12: needs MAX_SF 12, run in the default build");
  end

  // Run broken by a clear flag and restarted by a peak at another bin
  begin_test();
  packet(0, 7, 2, 3 * N7 + 37, 5, 1, 0, 2);
  ov_par[4] = 0;
  ov_delta[6] = 5;
  go();
  if (r_detect_start[0] != longint'(INDEX_START) + 10 * N7)
    fail($sformatf("detection at %0d, expected window 10", r_detect_start[0] - INDEX_START));
  done("run_broken_restarted");

  // Peak wrapping across bin 0: 127 then 0, and 0 then 127, both give U = 127.5,
  // which rounds half up to R = 0
  begin_test();
  packet(0, 7, 1, 3 * N7 + 3, 3, 1, 0, 2);
  ov_delta[3] = -1;
  sc[0].truth_t = 0;
  go();
  if (r_u[0] != 127.5) fail($sformatf("U = %f, expected 127.5", r_u[0]));
  done("peak_wrap_127_0");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 3, 3, 1, 0, 2);
  ov_delta[4] = -1;
  sc[0].truth_t = 0;
  go();
  if (r_u[0] != 127.5) fail($sformatf("U = %f, expected 127.5", r_u[0]));
  done("peak_wrap_0_127_half_up");

  // The specification's example: bin 127 with FRAC +1/2 and bin 0 with FRAC -1/2
  begin_test();
  packet(0, 7, 1, 3 * N7 + 3, 3, 1, 0, 2);
  ov_bin[3] = 127;
  ov_frac[3] = 512;
  ov_bin[4] = 0;
  ov_frac[4] = -512;
  sc[0].truth_t = 0;
  go();
  if (r_u[0] != 127.5) fail($sformatf("U = %f, expected 127.5", r_u[0]));
  done("peak_wrap_fractions");

  // Fractions across bin 0 need the rounding of the mean: 127 + 300/1024 and
  // 0 - 101/1024 give d = 300 and 923, whose mean 611.5 rounds half up to 612,
  // so U = 127 + 612/1024 and R = 128, which is bin 0
  begin_test();
  packet(0, 7, 1, 3 * N7 + 3, 3, 1, 0, 2);
  ov_bin[3] = 127;
  ov_frac[3] = 300;
  ov_bin[4] = 0;
  ov_frac[4] = -101;
  sc[0].truth_t = 0;
  go();
  if (r_u[0] != 127.0 + 612.0 / 1024.0) fail($sformatf("U = %f, expected 127 + 612/1024", r_u[0]));
  if (r_grid_r[0] != 128) fail($sformatf("R = %0d, expected 128", r_grid_r[0]));
  done("peak_wrap_fraction_rounded");

  // A peak exactly half way: both windows at bin 40 with FRAC +1/2 give U = 40.5,
  // R = 41 and U' = -1/2
  begin_test();
  packet(0, 7, 1, 3 * N7 + 3, 3, 1, 0, 2);
  ov_bin[3] = 40;
  ov_frac[3] = 512;
  ov_bin[4] = 40;
  ov_frac[4] = 512;
  sc[0].truth_geometry = 0;
  sc[0].budget = 6;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (r_grid_r[0] != 41 || r_detect_start[0] != longint'(INDEX_START) + 4 * N7)
    fail($sformatf("R = %0d at window %0d, expected 41 at window 4", r_grid_r[0],
                   (r_detect_start[0] - INDEX_START) / N7));
  done("half_bin_tie_rounds_up");

  // Extra preamble windows: an early detection leaves exactly 9 - K aligned
  // preamble windows, and one more preamble-like window is a sync failure. The
  // noise window made a preamble peak gets FRAC 0 like the real ones.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_par[2] = 1;
  ov_bin[2] = 96;
  ov_frac[2] = 0;
  go();
  done("preamble_9_minus_k");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_par[2] = 1;
  ov_bin[2] = 96;
  ov_frac[2] = 0;
  ov_bin[11] = 0;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  done("preamble_one_too_many");

  // The reference bin r follows the aligned preamble: windows 9 and 10 peak at
  // bins 1 and 2, and the sync word at s1 + 2 and s2 + 2 passes by Q. Its BIN
  // lies near s as well, and sync_reference_follows_two_moves moves r too far
  // for that.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[9] = 1;
  ov_bin[10] = 2;
  ov_bin[11] = 16 + 2;
  ov_bin[12] = 32 + 2;
  sc[0].truth_geometry = 0;
  want_packets[0] = -1;
  want_ends[0] = -1;
  sc[0].budget = 20;
  go();
  if (got_ev_sync_fail[0] != 0) fail("sync word at s + r failed");
  if (r_ref[0] != 2) fail($sformatf("r = %0d, expected 2", r_ref[0]));
  done("sync_reference_follows_preamble");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[9] = 1;
  ov_bin[10] = 2;
  ov_bin[11] = 3;
  ov_bin[12] = 4;
  ov_bin[13] = 16;
  sc[0].truth_geometry = 0;
  want_packets[0] = 0;
  want_ends[0] = 0;
  sc[0].budget = 20;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  done("sync_word_without_reference_fails");

  // Sync word
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].s1_tx = 20;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  done("sync_s1_mismatch");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].s2_tx = 40;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  done("sync_s2_mismatch");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].s1 = 100;
  sc[0].s2 = 7;
  sc[0].s1_tx = 100;
  sc[0].s2_tx = 7;
  go();
  done("sync_word_other_shifts");

  // Offset solution at the edges, sign from the stronger down window
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 32, 1, 0, 2);
  go();
  done("foff_plus_quarter_sf7");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, -32, 1, 0, 2);
  go();
  done("foff_minus_quarter_sf7");

  begin_test();
  packet(0, 8, 1, 2 * 256 + 77, -63, 2, 2, 1);
  go();
  done("foff_inside_minus_edge_sf8");

  // Timing offset of exactly N/2 reads as -N/2
  begin_test();
  packet(0, 7, 1, 3 * N7 + 64, 5, 1, 0, 2);
  go();
  if (r_t[0] != -64 * 256) fail($sformatf("T = %0d, expected -64 x 256", r_t[0]));
  done("time_offset_half_n");

  // D1 and DF (jobs 14 and 15) one bin high: f_c = 5.5 and t_c = -5.5, which
  // floors to T_c = -6, and F_D one bin high gives f = 5.5, which keeps its
  // half bin
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_delta[14] = 1;
  ov_delta[15] = 1;
  sc[0].truth_geometry = 0;
  go();
  if (r_f[0] != 1408) fail($sformatf("F = %0d, expected 5.5 x 256", r_f[0]));
  done("offset_odd_down_sum_half_bin");

  // Header checks
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].crc_flip = 8'h10;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("header errors", got_ev_header_error[0], 1);
  done("header_bad_crc");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 3, 0, 2);
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("header errors", got_ev_header_error[0], 1);
  done("header_invalid_mod");

  begin_test();
  packet(0, 8, 1, 2 * 256 + 9, 2, 1, 3, 2);
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("header errors", got_ev_header_error[0], 1);
  done("header_invalid_m_code");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].reserved = 4;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("header errors", got_ev_header_error[0], 1);
  done("header_reserved_set");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].pad = 2;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("header errors", got_ev_header_error[0], 1);
  done("header_padding_set");

  // Metadata: two packets give SEQUENCE 0 and 1, a weak one checks the levels
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].lead2 = sc[0].lead + packet_length(0) + 4 * N7 + 51;
  sc[0].budget = 118;
  want_packets[0] = 2;
  want_ends[0] = 2;
  go();
  done("two_packets_sequence");

  begin_test();
  packet(0, 8, 2, 2 * 256 + 100, 9, 0, 0, 2);
  sc[0].amp = 64'd1 << 22;
  sc[0].eq = 1;
  sc[0].llr_shift = 7;
  sc[0].bw = 2;
  go();
  done("weak_levels_eq_capture");

  // End status after n symbols, LAST on the only payload symbol
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 2, 2, 1);
  go();
  done("one_payload_symbol");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, -3, 0, 1, 9);
  go();
  done("nine_payload_symbols");

  // Aborts
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_abort[1] = `VRX_ABORT_OVERWRITE;
  go();
  done("abort_search_skip");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_PAYLOAD;
  sc[0].trig_index = 1;
  sc[0].trig_cause = `VRX_ABORT_OVERWRITE;
  go();
  if (got_ev_overflow[0] != 1) fail("no OVERFLOW end");
  done("abort_payload_overflow");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_PAYLOAD;
  sc[0].trig_index = 0;
  sc[0].trig_cause = `VRX_ABORT_OVERRUN;
  go();
  if (got_ev_overrun[0] != 1) fail("no OUTPUT_OVERRUN end");
  done("abort_payload_overrun");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_TRAINING;
  sc[0].trig_index = 1;
  sc[0].trig_cause = `VRX_ABORT_OVERWRITE;
  go();
  if (got_ev_overflow[0] != 1) fail("no OVERFLOW end");
  done("abort_training_overflow");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_HEADER;
  sc[0].trig_index = 3;
  sc[0].trig_cause = `VRX_ABORT_OVERWRITE;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (got_credits != 5) fail($sformatf("%0d credits returned, expected 5", got_credits));
  done("abort_header_returns_credits");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_HEADER;
  sc[0].trig_index = 1;
  sc[0].trig_cause = `VRX_ABORT_OVERWRITE;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (got_credits != 5) fail($sformatf("%0d credits returned, expected 5", got_credits));
  done("abort_second_header_returns_credits");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_HEADER;
  sc[0].trig_index = 0;
  sc[0].trig_cause = `VRX_ABORT_OVERRUN;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (got_credits != 0) fail($sformatf("%0d credits returned, expected 0", got_credits));
  done("abort_first_header_overrun");

  // Disable in mid-packet
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 4);
  sc[0].trig_state = ST_PAYLOAD;
  sc[0].trig_index = 1;
  sc[0].trig_kind = TRIG_DISABLE_RECORD;
  go();
  done("disable_payload_job_finishes");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 4);
  sc[0].trig_state = ST_PAYLOAD;
  sc[0].trig_index = 1;
  sc[0].trig_kind = TRIG_DISABLE_CANCEL;
  go();
  done("disable_payload_job_cancelled");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].trig_state = ST_PAYLOAD;
  sc[0].trig_index = 1;
  sc[0].trig_kind = TRIG_DISABLE_RECORD;
  go();
  done("disable_on_last_symbol");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].trig_state = ST_HEADER;
  sc[0].trig_index = 2;
  sc[0].trig_kind = TRIG_REENABLE_CANCEL;
  sc[0].budget = 92;
  go();
  if (got_credits != 5) fail($sformatf("%0d credits returned, expected 5", got_credits));
  done("disable_header_reenable_pending");

  // Enable low for two cycles in mid-record: the channel still restarts
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].trig_state = ST_SEARCH;
  sc[0].trig_index = 1;
  sc[0].trig_kind = TRIG_TOGGLE;
  sc[0].budget = 70;
  go();
  done("enable_pulse_low_restarts");

  // Generation bit: a record of the old generation after a re-enable is dropped
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].trig_state = ST_SEARCH;
  sc[0].trig_index = 2;
  sc[0].trig_kind = TRIG_REENABLE_CANCEL;
  ov_stale[4] = 1;
  ov_stale[9] = 1;
  sc[0].budget = 60;
  go();
  done("generation_drops_stale_record");

  // The 5 reserved beats come back exactly once for every header that does not end good
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_HEADER;
  sc[0].trig_index = 5;
  sc[0].trig_cause = `VRX_ABORT_OVERRUN;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (got_credits != 5) fail($sformatf("%0d credits returned, expected 5", got_credits));
  done("credit_release_on_abort");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].crc_flip = 8'h01;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (got_credits != 5 * got_ev_header_error[0])
    fail($sformatf("%0d credits returned for %0d header errors", got_credits, got_ev_header_error[0]));
  done("credit_release_on_crc");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 3, 0, 2);
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (got_credits != 5 * got_ev_header_error[0])
    fail($sformatf("%0d credits returned for %0d header errors", got_credits, got_ev_header_error[0]));
  done("credit_release_on_field_check");

  // Disable in HEADER: the packet is not open, so no end status, and the beats come back
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].trig_state = ST_HEADER;
  sc[0].trig_index = 4;
  sc[0].trig_kind = TRIG_DISABLE_RECORD;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (got_credits != 5) fail($sformatf("%0d credits returned, expected 5", got_credits));
  if (ch_active[0]) fail("channel still active after the disable");
  done("disable_in_header");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].trig_state = ST_HEADER;
  sc[0].trig_index = 0;
  sc[0].trig_kind = TRIG_DISABLE_RECORD;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (got_credits != 5) fail($sformatf("%0d credits returned, expected 5", got_credits));
  done("disable_in_first_header_finishes");

  // A cancelled first header job was never charged by vrx_sync, the scheduler returns it
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].trig_state = ST_HEADER;
  sc[0].trig_index = 0;
  sc[0].trig_kind = TRIG_DISABLE_CANCEL;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (got_credits != 0) fail($sformatf("%0d credits returned, expected 0", got_credits));
  done("disable_in_first_header_cancelled");

  // A disable after the packet has closed sends no second end status
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].trig_state = ST_SEARCH;
  sc[0].trig_index = TRIG_AFTER_END;
  sc[0].trig_kind = TRIG_DISABLE_RECORD;
  go();
  if (exp_bursts[0].size() == 0 && got_bursts[0] != 2)
    fail($sformatf("%0d bursts, expected metadata and one end status", got_bursts[0]));
  done("disable_after_last_symbol");

  // Two quick disable and enable pairs while a job is out: one restart, one
  // generation step, and stale records of the old generation stay out
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].trig_state = ST_SEARCH;
  sc[0].trig_index = 2;
  sc[0].trig_kind = TRIG_DOUBLE_REENABLE;
  ov_stale[3] = 1;
  ov_stale[6] = 1;
  sc[0].budget = 60;
  go();
  if (r_gen[0] != 1'b0) fail("reference generation did not step twice over two activations");
  done("reenable_pending");

  // Every channel enabled at once while a record is in flight
  begin_test();
  for (int c = 0; c < NC; c++) begin
    sc[c] = default_scen();
    sc[c].packet = 0;
    sc[c].budget = 4;
  end
  enable(0);
  serve_enable = 1;
  repeat (60) @(posedge clk);
  for (int c = 1; c < NC; c++) enable(c);
  begin
    int waited;
    waited = 0;
    while (ch_active != {NC{1'b1}} && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (ch_active != {NC{1'b1}}) fail("a channel was not active 400 cycles after its enable");
    else if (waited > 256) fail($sformatf("activation took %0d cycles", waited));
  end
  run_until_budget();
  for (int c = 0; c < NC; c++) want_packets[c] = 0;
  done("enable_all_within_256");

  // Capture of a stronger preamble that starts in header window 2. The
  // detecting window holds a whole chirp, and header window 2 holds 78 of 128
  // samples of the stronger one, so 20 times the power puts that window 7.4
  // times above the reference, past the floor of 6.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
  sc[0].cap_f = -9;
  sc[0].cap_amp = sc[0].amp * 20;
  sc[0].budget = 74;
  go();
  if (got_ev_capture[0] != 1) fail($sformatf("%0d captures, expected 1", got_ev_capture[0]));
  if (got_credits != 5) fail($sformatf("%0d credits returned, expected 5", got_credits));
  done("capture_stronger");

  // Exactly CAP_THR times the preamble power is not stronger
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
  sc[0].cap_f = -9;
  sc[0].cap_amp = sc[0].amp * 4;
  sc[0].truth_geometry = 0;
  sc[0].budget = 74;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (got_ev_capture[0] != 0) fail($sformatf("%0d captures, expected none", got_ev_capture[0]));
  done("capture_too_weak");

  // Stronger windows whose bins jump never make CAP_K = 3 in a row
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
  sc[0].cap_f = -9;
  sc[0].cap_amp = sc[0].amp * 16;
  sc[0].cap_k = 3;
  sc[0].truth_geometry = 0;
  sc[0].budget = 74;
  ov_hdr_bin[3] = 20;
  ov_hdr_bin[5] = 100;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (got_ev_capture[0] != 0) fail($sformatf("%0d captures, expected none", got_ev_capture[0]));
  done("capture_not_consecutive");

  // Channels interleaved
  if (NC >= 3 && MAX_SF >= 9) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
    packet(1, 8, 2, 2 * 256 + 100, -7, 2, 1, 2);
    packet(2, 9, 3, 2 * 512 + 5, 3, 0, 2, 2);
    if (NC >= 4) begin
      packet(3, 7, 1, 3 * N7 + 37, -32, 1, 0, 2);
      sc[3].trig_state = ST_PAYLOAD;
      sc[3].trig_index = 0;
      sc[3].trig_cause = `VRX_ABORT_OVERRUN;
    end
    go();
    done("four_channels_interleaved");
  end else begin
    $display("SKIP four_channels_interleaved: needs 3 channels and MAX_SF 9, run in the default build");
  end

  // Packet received across the index wrap when INDEX_START sits just below it
  begin_test();
  packet(0, 7, 1, 2600, 6, 1, 0, 2);
  sc[0].lead2 = sc[0].lead + packet_length(0) + 300;
  sc[0].budget = 108;
  want_packets[0] = 2;
  want_ends[0] = 2;
  go();
  done("two_packets_from_index_start");

  // Fractional offsets. Jobs 5 to 10 are the aligned preamble windows of the
  // default packet, 11 and 12 the sync word, then E1 and D1 are 13 and 14.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].f_frac = 307;
  sc[0].lead_frac = 410;
  go();
  done("frac_offsets_sf7");

  begin_test();
  packet(0, 8, 2, 2 * 256 + 100, -8, 2, 1, 2);
  sc[0].f_frac = 256;
  sc[0].lead_frac = 921;
  go();
  done("frac_offsets_k4_sf8");

  // A timing fraction of exactly one half puts t_c = 11.5 and t' half way, and
  // T_c = floor(t_c) goes down to 11
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, -12, 1, 0, 2);
  sc[0].f_frac = 512;
  sc[0].lead_frac = 512;
  go();
  done("frac_half_sample_half_bin");

  if (MAX_SF >= 12) begin
    begin_test();
    packet(0, 12, 1, 4096 + 1000, 100, 0, 0, 1);
    sc[0].f_frac = 777;
    sc[0].lead_frac = 100;
    go();
    done("frac_offsets_sf12");
  end else begin
    $display("SKIP frac_offsets_sf12: needs MAX_SF 12, run in the default build");
  end

  // Near the B/4 edges s lies within one bin of N/2, and E1 against E2 gives the sign
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 31, 1, 0, 2);
  sc[0].f_frac = 768;
  sc[0].lead_frac = 200;
  go();
  if (!r_edge[0]) fail("s was not within one bin of N/2");
  done("frac_edge_plus_sf7");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, -32, 1, 0, 2);
  sc[0].f_frac = 512;
  sc[0].lead_frac = 700;
  go();
  if (!r_edge[0]) fail("s was not within one bin of N/2");
  done("frac_edge_minus_sf7");

  // Jobs 13 and 14 are E1 and D1, and job 15 is E2 near the edges or DF
  // otherwise. At f = 32 E2 is the stronger window. Equal powers at different
  // exponents count as E1 and give f_c = s/2 - N/2 = -32, and one more LSB in
  // E2 gives f_c = 32.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 32, 1, 0, 2);
  ov_exp[13] = 3;
  ov_peak[13] = 1000;
  ov_exp[15] = 1;
  ov_peak[15] = 16000;
  sc[0].truth_geometry = 0;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (!r_edge[0] || r_positive[0] || r_fc[0] != -32.0)
    fail($sformatf("edge %0d positive %0d f_c %f, expected an edge with f_c = -32", r_edge[0],
                   r_positive[0], r_fc[0]));
  done("edge_sign_tie_is_e1");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 32, 1, 0, 2);
  ov_exp[13] = 3;
  ov_peak[13] = 1000;
  ov_exp[15] = 1;
  ov_peak[15] = 16001;
  go();
  if (!r_edge[0] || !r_positive[0]) fail("E2 did not win the sign");
  if (r_f[0] != 32 * 256) fail($sformatf("F = %0d, expected 32 x 256", r_f[0]));
  done("edge_sign_e2_stronger");

  // At f = -32 + 1/2 the packet's E1 holds the whole down-chirp and wins
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, -32, 1, 0, 2);
  sc[0].f_frac = 512;
  ov_exp[13] = 2;
  ov_peak[13] = 50000;
  ov_exp[15] = 2;
  ov_peak[15] = 20000;
  go();
  if (!r_edge[0] || r_positive[0]) fail("E1 did not win the sign");
  done("edge_sign_e1_stronger");

  // Off the edges DF follows D1 at A_j - T_c + N, here with t_c = 19.6 and
  // T_c = 19, and F_D = f - (t' - T_c) is taken near -20, not at bin 108
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, -20, 1, 0, 2);
  sc[0].f_frac = 307;
  sc[0].lead_frac = 410;
  go();
  if (r_edge[0]) fail("s was within one bin of N/2");
  if (r_fd[0] > -19.0 || r_fd[0] < -21.0) fail($sformatf("F_D = %f, expected near -20", r_fd[0]));
  done("df_path_negative_f");

  // F, T and OFFSET at a tie of their 2^-8 rounding: DF four 2^-10 high moves
  // f to 5 + 4/2048 and t' by -4/2048, so F rounds up to 1281 and T and
  // OFFSET sit half way between two codes
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_frac[15] = 4;
  sc[0].truth_geometry = 0;
  go();
  if (r_f[0] != 1281) fail($sformatf("F = %0d, expected 1281", r_f[0]));
  if (r_t_prime[0] * 256.0 - $floor(r_t_prime[0] * 256.0) != 0.5)
    fail($sformatf("t' = %f is not half way between two 2^-8 codes", r_t_prime[0]));
  done("report_rounding_ties_up");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, -3, 1, 0, 2);
  ov_frac[15] = -4;
  sc[0].truth_geometry = 0;
  go();
  if (r_f[0] != -768) fail($sformatf("F = %0d, expected -768", r_f[0]));
  if (r_t_prime[0] * 256.0 - $floor(r_t_prime[0] * 256.0) != 0.5)
    fail($sformatf("t' = %f is not half way between two 2^-8 codes", r_t_prime[0]));
  done("report_rounding_negative_tie");

  // h_p = ceil(26 / (SF - 2)) is the only header symbol whose fraction counts:
  // +200/1024 there moves F by +25/256, and the symbols either side are ignored
  for (int sf = 7; sf <= 12; sf++) begin
    int hp_table[6] = '{6, 5, 4, 4, 3, 3};
    if (sf > MAX_SF) begin
      $display("SKIP pad_symbol_sf%0d: needs MAX_SF %0d, run in the default build", sf, sf);
      continue;
    end
    begin_test();
    packet(0, sf, 1, (longint'(1) << sf) * 3 + 37, 5, 1, 0, 1);
    if (pad_symbol(sf) != hp_table[sf-7]) fail($sformatf("h_p %0d at SF %0d", pad_symbol(sf), sf));
    ov_hdr_frac[hp_table[sf-7]] = 200;
    ov_hdr_frac[hp_table[sf-7] - 1] = -300;
    ov_hdr_frac[hp_table[sf-7] + 1] = 300;
    sc[0].truth_geometry = 0;
    go();
    if (r_f[0] < 5 * 256 + 24 || r_f[0] > 5 * 256 + 26)
      fail($sformatf("F = %0d, expected about 5 x 256 + 25", r_f[0]));
    done($sformatf("pad_symbol_sf%0d", sf));
  end

  // The last aligned preamble window sets U', the sync-word fractions are not used
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_frac[5] = 200;
  ov_frac[8] = -150;
  ov_frac[10] = 37;
  ov_frac[11] = 400;
  ov_frac[12] = -400;
  sc[0].truth_geometry = 0;
  go();
  if (r_u_prime[0] != 37.0 / 1024.0) fail($sformatf("U' = %f, expected 37/1024", r_u_prime[0]));
  if (r_fc[0] != 5.0 + 37.0 / 2048.0) fail($sformatf("f_c = %f, expected 5 + 37/2048", r_fc[0]));
  done("last_preamble_sets_u_prime");

  // Detection on the last two preamble windows leaves no aligned preamble
  // window, so U' stays U - R. Offsets 200 and -401 average to -100.5/1024,
  // which rounds half up to -100/1024, and f_c = 5 - 100/2048.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  for (int j = 3; j <= 8; j++) ov_par[j] = 0;
  ov_frac[9] = 200;
  ov_frac[10] = -401;
  sc[0].truth_geometry = 0;
  go();
  if (r_u_prime[0] != -100.0 / 1024.0) fail($sformatf("U' = %f, expected -100/1024", r_u_prime[0]));
  if (r_fc[0] != 5.0 - 100.0 / 2048.0) fail($sformatf("f_c = %f, expected 5 - 100/2048", r_fc[0]));
  done("no_aligned_preamble_keeps_u_prime");

  // A window of the offset solution lost to an abort restarts the search after it
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].trig_state = ST_DOWN;
  sc[0].trig_index = 2;
  sc[0].trig_cause = `VRX_ABORT_OVERWRITE;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  done("abort_df_restarts_search");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].trig_state = ST_DOWN;
  sc[0].trig_index = 0;
  sc[0].trig_cause = `VRX_ABORT_OVERWRITE;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  done("abort_e1_restarts_search");

  // Capture while the dropped packet has fractional offsets: U_c = b + f_c + T_c
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].f_frac = 300;
  sc[0].lead_frac = 600;
  sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
  sc[0].cap_f = -9;
  sc[0].cap_f_frac = 100;
  sc[0].cap_amp = sc[0].amp * 16;
  sc[0].budget = 74;
  go();
  if (got_ev_capture[0] != 1) fail($sformatf("%0d captures, expected 1", got_ev_capture[0]));
  done("capture_fractional");

  // The last aligned window (job 10) with FRAC 3 gives U' = 3/1024, so s =
  // 10 + 3/1024, f_c = 5 + 3/2048, t_c = -5 + 3/2048, T_c = -5 and g = 5 +
  // 3/1024, which rounds half up to 5 + 1/256. The capturing window (job 19)
  // with FRAC 508 puts U_c = 64 + 508/1024 + g + T_c exactly at 64.5, so R_c
  // rounds up to 65, U' = -1/2 and the next aligned window starts at
  // A_{j+5} + N + 63 = 2527.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
  sc[0].cap_f = -9;
  sc[0].cap_amp = sc[0].amp * 20;
  sc[0].budget = 74;
  ov_frac[10] = 3;
  ov_frac[19] = 508;
  sc[0].truth_geometry = 0;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (got_ev_capture[0] != 1) fail($sformatf("%0d captures, expected 1", got_ev_capture[0]));
  if (r_g_captured[0] != 5.0 + 1.0 / 256.0) fail($sformatf("g = %f, expected 5 + 1/256", r_g_captured[0]));
  if (r_u[0] != 64.5 || r_grid_r[0] != 65)
    fail($sformatf("U_c = %f and R_c = %0d, expected 64.5 and 65", r_u[0], r_grid_r[0]));
  expect_start(20, 2527);
  done("capture_u_c_half_rounds_up");

  // Fractional packets across the index wrap when INDEX_START sits just below it
  begin_test();
  packet(0, 7, 1, 2600, 6, 1, 0, 2);
  sc[0].f_frac = 900;
  sc[0].lead_frac = 50;
  sc[0].lead2 = sc[0].lead + packet_length(0) + 300;
  sc[0].budget = 108;
  want_packets[0] = 2;
  want_ends[0] = 2;
  go();
  done("frac_two_packets_from_index_start");

  // Earliest path: off the edges only the map of DF counts (job 15), and only
  // bits of i up to M/8 - M/64 - 1. At M = 64 the bit of i = 6 wins over i = 3,
  // and i = 7, 9 and 12 lie past that limit.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_early[13] = 31'h7FFF_FFFF;
  ov_early[14] = 31'h7FFF_FFFF;
  ov_early[15] = (1 << 4) | (1 << 1) | (1 << 5) | (1 << 7) | (1 << 10);
  go();
  if (r_advance[0] != 6) fail($sformatf("e = %0d, expected 6", r_advance[0]));
  done("early_path_m64");

  // At M = 128 the bit of i = 13 counts and i = 14 does not, at M = 256 i = 27
  // counts and i = 28 and 32 do not
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 1, 2);
  ov_early[15] = (1 << 11) | (1 << 12);
  go();
  if (r_advance[0] != 13) fail($sformatf("e = %0d, expected 13", r_advance[0]));
  done("early_path_m128");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 2, 2);
  ov_early[15] = (1 << 30) | (1 << 26) | (1 << 25) | (1 << 5);
  go();
  if (r_advance[0] != 27) fail($sformatf("e = %0d, expected 27", r_advance[0]));
  done("early_path_m256");

  // A clear DF map leaves e = 0 whatever E1 and D1 hold
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 2, 2);
  ov_early[13] = 31'h0000_0010;
  ov_early[14] = 31'h0000_0010;
  ov_early[15] = 0;
  go();
  if (r_advance[0] != 0) fail($sformatf("e = %0d, expected 0", r_advance[0]));
  done("early_path_clear");

  // Strongest path first: at M = 64 only bits of i = 9 and above are set, so e = 0
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_early[15] = 31'h7FFF_FF80;
  go();
  if (r_advance[0] != 0) fail($sformatf("e = %0d, expected 0", r_advance[0]));
  done("early_path_above_m8_ignored");

  // Near the edges the map follows F_D: E2's when E2 is the stronger window,
  // here i = 3, and E1's when E1 is, here i = 4
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 32, 1, 0, 2);
  ov_exp[13] = 3;
  ov_peak[13] = 1000;
  ov_exp[15] = 1;
  ov_peak[15] = 16001;
  ov_early[13] = 1 << 2;
  ov_early[14] = 31'h7FFF_FFFF;
  ov_early[15] = 1 << 1;
  go();
  if (!r_edge[0] || !r_positive[0]) fail("E2 did not win the sign");
  if (r_advance[0] != 3) fail($sformatf("e = %0d, expected 3", r_advance[0]));
  done("early_path_edge_e2");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, -32, 1, 0, 2);
  sc[0].f_frac = 512;
  ov_exp[13] = 2;
  ov_peak[13] = 50000;
  ov_exp[15] = 2;
  ov_peak[15] = 20000;
  ov_early[13] = 1 << 2;
  ov_early[14] = 31'h7FFF_FFFF;
  ov_early[15] = 1 << 1;
  go();
  if (!r_edge[0] || r_positive[0]) fail("E1 did not win the sign");
  if (r_advance[0] != 4) fail($sformatf("e = %0d, expected 4", r_advance[0]));
  done("early_path_edge_e1");

  // Second training pair: FINE of both signs and both ends of its range at every M.
  // The job FREQ words of jobs 2 and on carry nu_c - psi 2^19 / (9M).
  for (int mcode = 0; mcode < 3; mcode++) begin
    int psis[6] = '{12345, -12345, 32767, -32768, 1, -1};
    foreach (psis[i]) begin
      begin_test();
      packet(0, 7, 1, 3 * N7 + 37, 5, 1, mcode, 2);
      sc[0].fine = psis[i];
      sc[0].fine_given = 1;
      go();
      if (r_fine_used[0] != psis[i]) fail($sformatf("FINE %0d was not used", psis[i]));
      done($sformatf("fine_m%0d_psi%0d", 64 << mcode, psis[i]));
    end
  end

  // Two values worked by hand. At M = 64 and psi = -32768, x = -2^28 and every
  // term is exact: -2^25 + 2^22 - 2^19 + 2^16 - 2^13 = -29827072. At M = 256
  // and psi = 12345, x = 25282560 and the last two terms round down:
  // 3160320 - 395040 + 49380 - 6172 + 771 = 2809259.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].fine = -32768;
  sc[0].fine_given = 1;
  go();
  if (r_nu[0] != 32'(freq_word(r_f[0], 7) + 32'd29827072))
    fail($sformatf("nu %h, expected nu_c + 29827072", r_nu[0]));
  done("fine_by_hand_m64");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 2, 2);
  sc[0].fine = 12345;
  sc[0].fine_given = 1;
  go();
  if (r_nu[0] != 32'(freq_word(r_f[0], 7) - 32'd2809259))
    fail($sformatf("nu %h, expected nu_c - 2809259", r_nu[0]));
  done("fine_by_hand_m256");

  // Single readings past 5/8 sample and two outliers move nothing. Levels by
  // hand: 161, 141, -37, 128, -48, 470, -100, 72, and the last record counts
  // for nothing.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 9);
  begin
    int drifts[9] = '{161, 0, -161, 160, -160, 32767, -32768, 159, 400};
    foreach (drifts[j]) ov_drift[j] = drifts[j];
  end
  go();
  check_moves(0, 0);
  check_sigma(0);
  check_level(72);
  done("slip_outliers_m64");

  // A level of exactly 1280 stays, 1281 slips: 512, 960, 1280, 1280, 1281 and
  // then -767, -671, -587
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 8);
  begin
    int drifts[8] = '{512, 512, 440, 160, 161, 0, 0, 0};
    foreach (drifts[j]) ov_drift[j] = drifts[j];
  end
  go();
  check_moves(1, 0);
  check_sigma(1);
  check_level(-587);
  done("slip_level_limit_m64");

  // A steady drift of one sample slips at the eighth record (256, 480, 676,
  // 848, 998, 1130, 1245, 1346), then -702, -358, -57, 207
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, -3, 0, 1, 12);
  for (int j = 0; j < 12; j++) ov_drift[j] = 256;
  go();
  check_moves(1, 0);
  check_sigma(1);
  check_level(207);
  done("slip_steady_drift_m128");

  // The move on the record before the last leaves its corrected level
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, -3, 0, 1, 9);
  for (int j = 0; j < 9; j++) ov_drift[j] = 256;
  go();
  check_moves(1, 0);
  check_level(-702);
  done("slip_level_after_move_m128");

  // DRIFT of -600 counts as -512: -512, -960, -1352 repeats to 696, then 97,
  // -427, -885, -1286 repeats to 762. The early path moves every window too.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 2, 2, 8);
  for (int j = 0; j < 8; j++) ov_drift[j] = -600;
  ov_early[15] = 1 << 20;
  go();
  check_moves(0, 2);
  if (r_sigma[0] != -2 || r_advance[0] != 22)
    fail($sformatf("sigma %0d and e %0d, expected -2 and 22", r_sigma[0], r_advance[0]));
  check_sigma(-2);
  check_level(762);
  done("slip_repeat_m256_early");

  // No drift moves nothing
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 5);
  for (int j = 0; j < 5; j++) ov_drift[j] = 0;
  go();
  if (r_sigma[0] != 0 || r_slips[0] != 0 || r_repeats[0] != 0) fail("a window moved without drift");
  done("drift_none");

  // A persistent DRIFT of 2 samples moves the window every four or five
  // records, so the count passes its range within 700 symbols. It stays at
  // its limit while the windows keep moving.
  for (int sign = -1; sign <= 1; sign += 2) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 700);
    for (int j = 0; j < 700; j++) ov_drift[j] = sign * 600;
    go();
    expect_at_least("net moves", sign * r_sigma[0], 140);
    if (sign > 0) check_moves(r_sigma[0], 0);
    else check_moves(0, -r_sigma[0]);
    check_sigma(sign > 0 ? 127 : -128);
    done(sign > 0 ? "slip_count_saturate_high" : "slip_count_saturate_low");
  end

  // Capture mode takes the same path
  begin_test();
  packet(0, 8, 2, 2 * 256 + 100, 9, 0, 0, 5);
  sc[0].eq = 1;
  sc[0].nsym = 9;
  sc[0].budget += 4;
  begin
    int drifts[9] = '{512, 512, 512, -512, -512, -512, -512, 0, 0};
    foreach (drifts[j]) ov_drift[j] = drifts[j];
  end
  go();
  check_moves(1, 1);
  check_level(-466);
  done("drift_eq_capture");

  // Each packet starts its level from 0. The first packet ends near 1280
  // without a move, and a level carried into the second would slip on its
  // first record.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 20);
  ov_drift[0] = 512;
  for (int j = 1; j < 20; j++) ov_drift[j] = 160;
  sc[0].lead2 = sc[0].lead + packet_length(0) + 300;
  sc[0].budget = 170;
  want_packets[0] = 2;
  want_ends[0] = 2;
  go();
  check_moves(0, 0);
  expect_at_least("slip level at the end", rtl_level(), 1150);
  if (rtl_level() != r_level[0]) fail($sformatf("context slip level %0d, reference %0d", rtl_level(), r_level[0]));
  done("slip_level_new_packet");

  // A disable in mid-payload with the enable set again before the record. The
  // channel restarts its sample count, so the same packet is received afresh.
  // The on-air truth of the metadata counts a second packet at lead2, so only
  // the reference's jobs and bursts are checked.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 20);
  ov_drift[0] = 512;
  for (int j = 1; j < 20; j++) ov_drift[j] = 160;
  sc[0].trig_state = ST_PAYLOAD;
  sc[0].trig_index = 15;
  sc[0].trig_kind = TRIG_REENABLE_CANCEL;
  sc[0].truth_geometry = 0;
  sc[0].budget = 150;
  want_packets[0] = 2;
  want_ends[0] = 2;
  go();
  check_moves(0, 0);
  if (rtl_level() != r_level[0]) fail($sformatf("context slip level %0d, reference %0d", rtl_level(), r_level[0]));
  done("slip_level_disable_reenable");

  // Disable while training job 2 or 3 is queued (cancelled) or running (record)
  for (int job = 2; job <= 3; job++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
    sc[0].trig_state = ST_TRAINING;
    sc[0].trig_index = job;
    sc[0].trig_kind = TRIG_DISABLE_CANCEL;
    go();
    done($sformatf("disable_training%0d_queued", job));

    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
    sc[0].trig_state = ST_TRAINING;
    sc[0].trig_index = job;
    sc[0].trig_kind = TRIG_DISABLE_RECORD;
    go();
    done($sformatf("disable_training%0d_running", job));

    // An overwritten window aborts the packet with OVERFLOW as any other
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
    sc[0].trig_state = ST_TRAINING;
    sc[0].trig_index = job;
    sc[0].trig_cause = `VRX_ABORT_OVERWRITE;
    go();
    done($sformatf("abort_training%0d_overflow", job));
  end

  // Job 2 goes back across the ring's wrap: the second training window starts
  // 10 samples past a slot (and, in the wrap build, index) boundary
  begin_test();
  begin
    longint target;
    target = 2700;
    while (pmod(longint'(INDEX_START) + target, RING_LEN) != 0) target++;
    packet(0, 7, 1, target + 10 - 2638, 5, 1, 0, 2);
  end
  ov_early[15] = 0;
  go();
  done("training_back_across_wrap");

  // Paired windows: E1 with D1 and every training pair go out in one transfer,
  // the first record queues nothing, and each end of a pair is handled
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  go();
  if (pairs_seen[0] != 3) fail($sformatf("%0d paired transfers, expected 3", pairs_seen[0]));
  done("pairs_in_one_packet");

  // A cancel between the two windows: E1 finishes, D1 is cancelled, and the
  // channel closes only on the abort record of D1
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_DOWN;
  sc[0].trig_index = 0;
  sc[0].trig_kind = TRIG_DISABLE_RECORD;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  done("pair_cancel_between_e1_d1");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_TRAINING;
  sc[0].trig_index = 0;
  sc[0].trig_kind = TRIG_DISABLE_RECORD;
  go();
  done("pair_cancel_between_training0_1");

  // The first window aborted ends both, the second aborted on its own ends the pair
  for (int index = 0; index <= 1; index++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
    sc[0].trig_state = ST_DOWN;
    sc[0].trig_index = index;
    sc[0].trig_cause = `VRX_ABORT_OVERWRITE;
    want_packets[0] = 0;
    want_ends[0] = 0;
    go();
    done($sformatf("pair_abort_%0s", index == 0 ? "e1" : "d1"));

    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
    sc[0].trig_state = ST_TRAINING;
    sc[0].trig_index = index;
    sc[0].trig_cause = `VRX_ABORT_OVERWRITE;
    go();
    done($sformatf("pair_abort_training%0d", index));
  end

  // The abort record of a pair reaches the channel before the record of its
  // finished first window: the pair retires on that record, with the packet's
  // end and the search after the second window
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_DOWN;
  sc[0].trig_index = 0;
  sc[0].trig_kind = TRIG_LATE_FIRST;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (late_taken[0] != 1) fail("the late first record was not sent");
  done("pair_late_e1_record_retires");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_TRAINING;
  sc[0].trig_index = 2;
  sc[0].trig_kind = TRIG_LATE_FIRST;
  go();
  if (late_taken[0] != 1) fail("the late first record was not sent");
  done("pair_late_training2_record_retires");

  // The same with a disable and two enables while the record is on its way: the
  // enable stays pending until the record, and the channel restarts once, on
  // the other generation
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_DOWN;
  sc[0].trig_index = 0;
  sc[0].trig_kind = TRIG_LATE_FIRST_REENABLE;
  sc[0].budget = 60;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (late_taken[0] != 1) fail("the late first record was not sent");
  done("pair_late_e1_record_two_reenables");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_TRAINING;
  sc[0].trig_index = 2;
  sc[0].trig_kind = TRIG_LATE_FIRST_REENABLE;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (late_taken[0] != 1) fail("the late first record was not sent");
  done("pair_late_training2_record_two_reenables");

  // A disable while an overwrite abort is held for the first record: that
  // record closes the channel, with DISABLED for an open packet and no search
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_DOWN;
  sc[0].trig_index = 0;
  sc[0].trig_kind = TRIG_LATE_FIRST_DISABLE;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  if (late_taken[0] != 1) fail("the late first record was not sent");
  done("pair_late_e1_record_disable");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 3);
  sc[0].trig_state = ST_TRAINING;
  sc[0].trig_index = 2;
  sc[0].trig_kind = TRIG_LATE_FIRST_DISABLE;
  go();
  if (late_taken[0] != 1) fail("the late first record was not sent");
  done("pair_late_training2_record_disable");

  // Edges of the sync-word slack: windows 11 (s1) and 12 (s2) moved by 3 bins
  // either way still pass, by 4 bins they fail. They run last, so that the
  // random draws of the tests above stay as they were.
  for (int job = 11; job <= 12; job++) begin
    foreach (SYNC_SLACK_EDGES[i]) begin
      int slack;
      string side;
      slack = SYNC_SLACK_EDGES[i];
      side = (slack > 0) ? "plus" : "minus";

      begin_test();
      packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
      ov_delta[job] = slack;
      go();
      if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
      done($sformatf("sync_s%0d_%s3_accepted", job - 10, side));

      begin_test();
      packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
      ov_delta[job] = (slack > 0) ? slack + 1 : slack - 1;
      want_packets[0] = 0;
      want_ends[0] = 0;
      go();
      expect_at_least("sync failures", got_ev_sync_fail[0], 1);
      done($sformatf("sync_s%0d_%s4_refused", job - 10, side));
    end
  end

  // The cases below run last as well, so that the draws above stay as they were

  // The last aligned preamble window (job 10) two or three bins from r = 0 is
  // still preamble and its Q becomes r. It keeps FRAC 0, or -1/2 at +3, so
  // U' = 2, 2.5, -2 or -3 and T_c = floor(U'/2 - 5) = -4, -4, -6 or -7. Both
  // sync-word windows sit three bins beyond s + r on the far side, which
  // passes only from the moved r. U' two or three bins off moves the header
  // peaks as far, so the header windows are given the sent GROUPs. F_U + g
  // still follows the packet, and in every case the fine solution gives back
  // f = 5 and T = -37.
  foreach (PREAMBLE_MOVES[i]) begin
    int move;
    longint t_c_integer;
    real u_prime;
    string side;
    move = PREAMBLE_MOVES[i];
    side = (move > 0) ? "plus" : "minus";
    u_prime = (move == 3) ? 2.5 : real'(move);
    t_c_integer = (move == 2 || move == 3) ? -4 : (move == -2) ? -6 : -7;

    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    ov_bin[10]  = move;
    ov_frac[10] = (move == 3) ? -512 : 0;
    ov_bin[11]  = 16 + move + ((move > 0) ? 3 : -3);
    ov_bin[12]  = 32 + move + ((move > 0) ? 3 : -3);
    header_groups_as_sent(0);
    go();
    if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
    if (r_ref[0] != pmod(move, N7))
      fail($sformatf("r = %0d, expected %0d", r_ref[0], pmod(move, N7)));
    if (r_u_prime[0] != u_prime) fail($sformatf("U' = %f, expected %f", r_u_prime[0], u_prime));
    if (r_tc_integer[0] != t_c_integer)
      fail($sformatf("T_c = %0d, expected %0d", r_tc_integer[0], t_c_integer));
    expect_start(15, 1696 - t_c_integer + N7);
    expect_start(16, 1952 - t_c_integer);
    expect_report(5 * 256, -37 * 256);
    done($sformatf("preamble_r_%s%0d_accepted", side, (move > 0) ? move : -move));
  end

  // Four bins from r the window is tested as the sync word. With s1 = 16 it
  // fails there and the search restarts on the next aligned window. With s1 =
  // 7 (or -7) it passes as s1, and job 11, which holds the real s1 chirp, then
  // fails as s2.
  for (int sign = -1; sign <= 1; sign += 2) begin
    string side;
    side = (sign > 0) ? "plus" : "minus";

    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    ov_bin[10] = 4 * sign;
    want_packets[0] = 0;
    want_ends[0] = 0;
    go();
    expect_at_least("sync failures", got_ev_sync_fail[0], 1);
    expect_kind(11, `VRX_TYPE_SEARCH);
    expect_start(11, 672 + 6 * N7);
    done($sformatf("preamble_r_%s4_fails_as_sync_word", side));

    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    sc[0].s1 = int'(pmod(7 * sign, N7));
    sc[0].s1_tx = sc[0].s1;
    ov_bin[10] = 4 * sign;
    want_packets[0] = 0;
    want_ends[0] = 0;
    go();
    expect_at_least("sync failures", got_ev_sync_fail[0], 1);
    expect_kind(11, `VRX_TYPE_SYNC);
    expect_kind(12, `VRX_TYPE_SEARCH);
    done($sformatf("preamble_r_%s4_taken_as_s1", side));
  end

  // A shift nearer 0 than seven bins is taken as written, and the preamble
  // test comes first. With s1 = 2 the s1 window becomes the seventh preamble
  // window and r = 2, so the s2 window fails as s1 and the search restarts.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].s1 = 2;
  sc[0].s1_tx = 2;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  expect_kind(12, `VRX_TYPE_SYNC);
  expect_kind(13, `VRX_TYPE_SEARCH);
  done("sync_shift_near_zero_is_preamble");

  // After a preamble window at r + 3 the first sync-word window with Q three
  // bins below s1 + r still passes. Its BIN 12 with FRAC +4 bins lies four
  // bins from s1, so only Q can pass it. s2 sits three bins above s2 + r. U' =
  // 2.5 moves the header peaks as far, so the header windows are given the
  // sent GROUPs.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[10]  = 3;
  ov_frac[10] = -512;
  ov_bin[11]  = 12;
  ov_frac[11] = 4 * 1024;
  ov_bin[12]  = 32 + 6;
  header_groups_as_sent(0);
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  if (r_ref[0] != 3) fail($sformatf("r = %0d, expected 3", r_ref[0]));
  done("sync_s1_minus3_after_preamble_plus3");

  // Leading offsets in FRAC carry through the offset solution. The last
  // aligned window and h_p (jobs 10 and 22) give BIN 126 with FRAC +3000, D1
  // and DF (jobs 14 and 15) BIN 40 with FRAC -2150. Job 10 has Q = 1, which
  // becomes r. In 2^-10 bin, U' = 952 and D1 = 38810, so s = 39762, f_c =
  // 39762/2048 and t_c = -37858/2048, which floors to T_c = -19 (rounding
  // gives -18). DF then starts at A_j + 147 = 1843 and H_0 at A_{j+2} + 19 =
  // 1971. F_D = 37 + 922/1024 is taken near f_c - (t_c - T_c) = 18 + 922/1024,
  // g = 19 + 952/1024 is exact at 2^-8, and F_U = 952/1024. In 2^-11,
  // f = floor((1904 + 40816 + 77620) / 2) = 60170, so F = 7521 (7521.25).
  // t' = -38912 + 1904 + 40816 - 60170 = -56362, and with R = 96 T rounds
  // from 17530.75 to 17531, which reduces to -15237. The training window
  // follows Q_0 = A_{j+2} - floor(t') = 1980 at 1980 + 8N + 8 - 1 = 3011.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[10] = 126;
  ov_frac[10] = 3000;
  ov_bin[14] = 40;
  ov_frac[14] = -2150;
  ov_bin[15] = 40;
  ov_frac[15] = -2150;
  ov_bin[22] = 126;
  ov_frac[22] = 3000;
  ov_early[15] = 0;
  sc[0].truth_geometry = 0;
  go();
  if (r_ref[0] != 1) fail($sformatf("r = %0d, expected 1", r_ref[0]));
  if (r_u_prime[0] != 952.0 / 1024.0) fail($sformatf("U' = %f, expected 952/1024", r_u_prime[0]));
  if (r_fc[0] != 39762.0 / 2048.0) fail($sformatf("f_c = %f, expected 39762/2048", r_fc[0]));
  if (r_tc_integer[0] != -19) fail($sformatf("T_c = %0d, expected -19", r_tc_integer[0]));
  if (r_g[0] != 19.0 + 952.0 / 1024.0) fail($sformatf("g = %f, expected 19 + 952/1024", r_g[0]));
  if (r_f[0] != 7521 || r_t[0] != -15237)
    fail($sformatf("reference F %0d and T %0d, expected 7521 and -15237", r_f[0], r_t[0]));
  expect_start(15, 1843);
  expect_start(16, 1971);
  expect_start(24, 3011);
  expect_report(7521, -15237);
  done("leading_frac_offset_solution");

  // Search windows keep l = 0, so the offsets of a run stay within 1.5 bins.
  // With K = 4, window 3 at BIN 96 and windows 4 to 6 at BIN 95, all with FRAC
  // -512, give d = -512 and three times -1536. U = 96 - 5120/4096 = 94.75 and
  // R = 95, so A_0 = 768 + N + 33 lies one sample later than in the clean
  // packet, and the solution still gives f = 5 and T = -37.
  begin_test();
  packet(0, 7, 2, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[3] = 96;
  for (int j = 4; j <= 6; j++) ov_bin[j] = 95;
  for (int j = 3; j <= 6; j++) ov_frac[j] = -512;
  go();
  if (r_u[0] != 94.75) fail($sformatf("U = %f, expected 94.75", r_u[0]));
  expect_start(7, 929);
  expect_start(15, 1829);
  expect_start(16, 1957);
  expect_report(5 * 256, -37 * 256);
  done("search_mean_k4_frac_limits");

  // The capturing windows (jobs 18 and 19) peak three bins below the stronger
  // preamble, with FRAC carrying the leading path back up by 3072. The run
  // goes on because both Qs agree, and U_c = 64 as without the offset, so
  // the next aligned window starts at A_{j+5} + N + 64 = 2528.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
  sc[0].cap_f = -9;
  sc[0].cap_amp = sc[0].amp * 20;
  sc[0].budget = 74;
  ov_delta[18] = -3;
  ov_delta[19] = -3;
  ov_frac_add[18] = 3072;
  ov_frac_add[19] = 3072;
  go();
  if (got_ev_capture[0] != 1) fail($sformatf("%0d captures, expected 1", got_ev_capture[0]));
  if (r_u[0] != 64.0) fail($sformatf("U_c = %f, expected 64", r_u[0]));
  expect_start(20, 2528);
  done("capture_leading_frac");

  // T_c on either side of an integer, for the same packet at SF 7, 10 and 11.
  // D1 two 2^-10 high gives t_c = -5 - 1/1024, which floors to T_c = -6 at SF
  // 7 and 10 and rounds to -5 at SF 11. Two 2^-10 low gives t_c = -5 + 1/1024
  // and T_c = -5 at every SF. With A_j = 13N + 32, DF starts at 14N + 32 - T_c
  // and H_0 at 15N + 32 - T_c. The solution adds back the same g that the
  // header windows removed, so t' = -5 exactly on both sides, and the first
  // training window follows Q_0 = 15N + 37 at 23N + 44. All report F = 5 and
  // T = -37.
  foreach (TIME_SFS[i]) begin
    int sf;
    sf = TIME_SFS[i];
    for (int side = 0; side <= 1; side++) begin
      longint n, t_c_integer;
      string name;
      n = longint'(1) << sf;
      t_c_integer = (side == 0 && sf <= 10) ? -6 : -5;
      name = $sformatf("t_c_just_%s_integer_sf%0d", (side == 0) ? "below" : "above", sf);
      if (sf > MAX_SF) begin
        $display("SKIP %s: needs MAX_SF %0d, run in the default build", name, sf);
        continue;
      end
      begin_test();
      packet(0, sf, 1, 3 * n + 37, 5, 1, 0, 2);
      ov_frac[14]  = (side == 0) ? 2 : -2;
      ov_early[15] = 0;
      go();
      if (r_tc_integer[0] != t_c_integer)
        fail($sformatf("T_c = %0d, expected %0d", r_tc_integer[0], t_c_integer));
      expect_start(15, 14 * n + 32 - t_c_integer);
      expect_start(16, 15 * n + 32 - t_c_integer);
      expect_start(24, 23 * n + 44);
      expect_report(5 * 256, -37 * 256);
      done(name);
    end
  end

  // Both aligned preamble windows move, job 9 to bin 3 and job 10 to bin 6,
  // which lies within three bins of r = 3 only. The sync word then peaks at
  // s1 + 6 and s2 + 6.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[9] = 3;
  ov_bin[10] = 6;
  ov_bin[11] = 16 + 6;
  ov_bin[12] = 32 + 6;
  sc[0].truth_geometry = 0;
  want_packets[0] = -1;
  want_ends[0] = -1;
  sc[0].budget = 20;
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  if (r_ref[0] != 6) fail($sformatf("r = %0d, expected 6", r_ref[0]));
  expect_kind(13, `VRX_TYPE_SYNC);
  done("sync_reference_follows_two_moves");

  // t_c = -5.5 exactly at SF 11 and 12, as in offset_odd_down_sum_half_bin,
  // rounds half up to T_c = -5. DF then starts at 14N + 37 and H_0 at
  // 15N + 37. F_D = 6 and F_U = -1/2 give f = 5.5 and t' = -5.5, so T reads
  // -37.5 and Q_0 = 15N + 38 puts the first training window at 23N + 45.
  for (int sf = 11; sf <= 12; sf++) begin
    longint n;
    string name;
    n = longint'(1) << sf;
    name = $sformatf("offset_odd_down_sum_half_bin_sf%0d", sf);
    if (sf > MAX_SF) begin
      $display("SKIP %s: needs MAX_SF %0d, run in the default build", name, sf);
      continue;
    end
    begin_test();
    packet(0, sf, 1, 3 * n + 37, 5, 1, 0, 2);
    ov_delta[14] = 1;
    ov_delta[15] = 1;
    ov_early[15] = 0;
    sc[0].truth_geometry = 0;
    go();
    if (r_tc_integer[0] != -5) fail($sformatf("T_c = %0d, expected -5", r_tc_integer[0]));
    if (r_f[0] != 1408) fail($sformatf("F = %0d, expected 5.5 x 256", r_f[0]));
    expect_start(15, 14 * n + 37);
    expect_start(16, 15 * n + 37);
    expect_start(24, 23 * n + 45);
    expect_report(1408, -9600);
    done(name);
  end

  // Shifts of exactly six bins are taken as written, so the s1 window three
  // bins from r on the same side is still preamble and becomes r. The s2
  // window then fails as s1.
  for (int sign = -1; sign <= 1; sign += 2) begin
    string side;
    side = (sign > 0) ? "plus" : "minus";

    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    sc[0].s1 = int'(pmod(6 * sign, N7));
    sc[0].s1_tx = sc[0].s1;
    ov_bin[11] = int'(pmod(3 * sign, N7));
    want_packets[0] = 0;
    want_ends[0] = 0;
    go();
    expect_at_least("sync failures", got_ev_sync_fail[0], 1);
    expect_kind(12, `VRX_TYPE_SYNC);
    expect_kind(13, `VRX_TYPE_SEARCH);
    done($sformatf("sync_shift_%s6_is_preamble", side));
  end

  // FRAC at its limits: +29184 on the up windows and -29184 on the down ones.
  // Job 10 at BIN 100 has Q = 1, which becomes r, and U' = 1/2, so the sync
  // word at 20 and 36 lies three bins above s + r and passes only from the
  // moved r. D1 and DF at BIN 66 give 37.5, so s = 38, f_c = 19 and t_c =
  // -18.5, which floors to T_c = -19. DF starts at A_j + 147 = 1843 and H_0 at
  // A_{j+2} + 19 = 1971. F_D = 37.5 is taken near 18.5, g = 19.5, and h_p at
  // BIN 101 gives F_U = 1.5. Then f = (1.5 + 19.5 + 37.5) / 2 = 29.25, so
  // F = 7488, and t' = -19 + 1.5 + 19.5 - 29.25 = -27.25. With R = 96, t =
  // 68.75 reduces to T = -59.25 (-15168), and Q_0 = 1952 + 28 = 1980 puts the
  // training window at 3011.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[10] = 100;
  ov_frac[10] = 29184;
  ov_bin[11] = 20;
  ov_bin[12] = 36;
  ov_bin[14] = 66;
  ov_frac[14] = -29184;
  ov_bin[15] = 66;
  ov_frac[15] = -29184;
  ov_bin[22] = 101;
  ov_frac[22] = 29184;
  ov_early[15] = 0;
  sc[0].truth_geometry = 0;
  go();
  if (r_ref[0] != 1) fail($sformatf("r = %0d, expected 1", r_ref[0]));
  if (r_u_prime[0] != 0.5) fail($sformatf("U' = %f, expected 1/2", r_u_prime[0]));
  if (r_fc[0] != 19.0) fail($sformatf("f_c = %f, expected 19", r_fc[0]));
  if (r_tc_integer[0] != -19) fail($sformatf("T_c = %0d, expected -19", r_tc_integer[0]));
  if (r_g[0] != 19.5) fail($sformatf("g = %f, expected 19.5", r_g[0]));
  if (r_f[0] != 7488 || r_t[0] != -15168)
    fail($sformatf("reference F %0d and T %0d, expected 7488 and -15168", r_f[0], r_t[0]));
  expect_start(15, 1843);
  expect_start(16, 1971);
  expect_start(24, 3011);
  expect_report(7488, -15168);
  done("leading_frac_limits_offset_solution");

  // The cases below test the leading bin Q and run last as well

  // Q rounds half up: job 10 at BIN 2 with FRAC +512 has Q = 3, which becomes
  // r, and the sync word three bins above s + 3 passes. With FRAC +511 Q = 2,
  // and the same sync word lies four bins off. U' = 2.5 moves the header peaks
  // as far, so the header windows are given the sent GROUPs.
  for (int frac = 511; frac <= 512; frac++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    ov_bin[10]  = 2;
    ov_frac[10] = frac;
    ov_bin[11]  = 16 + 6;
    ov_bin[12]  = 32 + 6;
    header_groups_as_sent(0);
    if (frac == 511) begin
      want_packets[0] = 0;
      want_ends[0] = 0;
    end
    go();
    if (frac == 512) begin
      if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
      if (r_ref[0] != 3) fail($sformatf("r = %0d, expected 3", r_ref[0]));
      expect_report(5 * 256, -37 * 256);
      done("q_half_bin_rounds_up");
    end else begin
      expect_at_least("sync failures", got_ev_sync_fail[0], 1);
      expect_kind(12, `VRX_TYPE_SEARCH);
      done("q_below_half_bin_rounds_down");
    end
  end

  // Order of the tests. With s1 = 108, the s1 window (job 11) with FRAC +20
  // bins has Q = 0 near r and BIN at s1. Preamble by Q comes first, so it is
  // the seventh preamble window, and job 12 then fails as s1.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].s1 = 108;
  sc[0].s1_tx = 108;
  ov_frac[11] = 20 * 1024;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  expect_kind(12, `VRX_TYPE_SYNC);
  expect_kind(13, `VRX_TYPE_SEARCH);
  done("order_preamble_by_q_before_shift_by_bin");

  // The s1 window (job 11) at BIN 0 with FRAC +16 bins has Q at s1 + r and BIN
  // near 0. The expected shift by Q comes before preamble by BIN, so the
  // packet is received.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[11]  = 0;
  ov_frac[11] = 16 * 1024;
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  done("order_shift_by_q_before_preamble_by_bin");

  // BIN is the fallback: both sync-word windows with FRAC +10 bins have their
  // Q ten bins above s + r, which fails every test by Q, and pass by BIN
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_frac[11] = 10 * 1024;
  ov_frac[12] = 10 * 1024;
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  done("sync_word_by_bin_alone");

  // Job 9 at BIN 1 sets r = 1 and U' = 1. Job 10 at BIN 2 with FRAC +10 bins
  // has Q = 12, which is neither near r nor near s1 + r, so it is preamble by
  // BIN alone and leaves r and U'. The sync word three bins above s + 1, four
  // above s, passes from r = 1 only. U' = 1 gives s = 11, f_c = 5.5, t_c = -4.5 and
  // T_c = -5, so DF starts at 1829 and H_0 at 1957, and the fine solution
  // gives back f = 5 and T = -37.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[9]   = 1;
  ov_bin[10]  = 2;
  ov_frac[10] = 10 * 1024;
  ov_bin[11]  = 16 + 1 + 3;
  ov_bin[12]  = 32 + 1 + 3;
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  if (r_ref[0] != 1 || r_u_prime[0] != 1.0)
    fail($sformatf("r = %0d and U' = %f, expected 1 and 1", r_ref[0], r_u_prime[0]));
  if (r_tc_integer[0] != -5) fail($sformatf("T_c = %0d, expected -5", r_tc_integer[0]));
  expect_start(15, 1829);
  expect_start(16, 1957);
  expect_report(5 * 256, -37 * 256);
  done("preamble_by_bin_alone_keeps_r_and_u_prime");

  // A window taken by BIN alone still counts. An early detection leaves seven
  // aligned preamble windows (jobs 4 to 10). Job 9 with FRAC +10 bins is
  // preamble by BIN alone, so the preamble-like s1 window (job 11) is one too
  // many and fails, and job 12 is a search window.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_par[2] = 1;
  ov_bin[2] = 96;
  ov_frac[2] = 0;
  ov_frac[9] = 10 * 1024;
  ov_bin[11] = 0;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  expect_kind(12, `VRX_TYPE_SEARCH);
  done("preamble_by_bin_alone_counts");

  // First aligned window (job 5) from r + 4 to r + 31. At Q = 31, with BIN 3
  // near 0 or BIN 10 away from it (Q far from s1 + r), it is preamble and r =
  // 31. The later preamble windows peak at 31 and the sync word at s + 31.
  // U' = 31 is far from the packet on air, so only the windows are checked.
  for (int away = 0; away <= 1; away++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    ov_bin[5]  = away ? 10 : 3;
    ov_frac[5] = away ? 21 * 1024 : 28 * 1024;
    for (int j = 6; j <= 10; j++) ov_bin[j] = 31;
    ov_bin[11] = 16 + 31;
    ov_bin[12] = 32 + 31;
    sc[0].truth_geometry = 0;
    want_packets[0] = -1;
    want_ends[0] = -1;
    go();
    if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
    if (r_ref[0] != 31) fail($sformatf("r = %0d, expected 31", r_ref[0]));
    expect_step(13, 3 * N7 / 4);
    done(away ? "first_window_r_plus31_bin_away" : "first_window_r_plus31_bin_near");
  end

  // At Q = 32 the first window is past the wide range. With BIN 3 near 0 it is
  // preamble by BIN alone, r stays 0 and the packet is received. With BIN 10
  // it fails every test, and the next job is a search window.
  for (int away = 0; away <= 1; away++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    ov_bin[5]  = away ? 10 : 3;
    ov_frac[5] = away ? 22 * 1024 : 29184;
    if (away) begin
      want_packets[0] = -1;
      want_ends[0] = -1;
    end
    go();
    if (away) begin
      expect_at_least("sync failures", got_ev_sync_fail[0], 1);
      expect_kind(6, `VRX_TYPE_SEARCH);
      done("first_window_r_plus32_bin_away");
    end else begin
      if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
      if (r_ref[0] != 0) fail($sformatf("r = %0d, expected 0", r_ref[0]));
      done("first_window_r_plus32_bin_near");
    end
  end

  // At Q = r - 3 (125) the first window is preamble, with BIN 125 or with BIN
  // 123 and FRAC +2 bins, and r = 125. The later preamble windows peak at 124,
  // which lies within three bins of 125 only, and the sync word at s + 124.
  // U' = -4 moves the header peaks by four bins, so the header windows are
  // given the sent GROUPs, and the fine solution gives back f = 5, T = -37.
  for (int away = 0; away <= 1; away++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    ov_bin[5]  = away ? 123 : 125;
    ov_frac[5] = away ? 2048 : 0;
    for (int j = 6; j <= 10; j++) ov_bin[j] = 124;
    ov_bin[11] = 16 + 124 - N7;
    ov_bin[12] = 32 + 124 - N7;
    header_groups_as_sent(0);
    go();
    if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
    if (r_ref[0] != 124) fail($sformatf("r = %0d, expected 124", r_ref[0]));
    expect_report(5 * 256, -37 * 256);
    done(away ? "first_window_r_minus3_bin_away" : "first_window_r_minus3_bin_near");
  end

  // At Q = r - 4 (124, BIN 124) the first window is below the wide range and
  // fails every test, and the next job is a search window. An up window's Q
  // never lies below its BIN, so its BIN cannot lie near 0.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[5] = 124;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  expect_kind(6, `VRX_TYPE_SEARCH);
  done("first_window_r_minus4_fails");

  // Q near s1 + r in the first window: BIN 0 with FRAC +16 bins is preamble
  // and r = 16, with the later windows at 16 and the sync word at s + 16. U' =
  // 16 gives T_c = 3 and g = 13, the header windows are given the sent
  // GROUPs, and the fine solution gives back f = 5 and T = -37. BIN 8 with
  // FRAC +8 bins is held as the first sync-word window instead, and the
  // preamble window after it, neither s2 nor near the kept Q, fails.
  for (int away = 0; away <= 1; away++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    ov_bin[5]  = away ? 8 : 0;
    ov_frac[5] = away ? 8 * 1024 : 16 * 1024;
    if (away) begin
      want_packets[0] = -1;
      want_ends[0] = -1;
    end else begin
      for (int j = 6; j <= 10; j++) ov_bin[j] = 16;
      ov_bin[11] = 16 + 16;
      ov_bin[12] = 32 + 16;
      header_groups_as_sent(0);
    end
    go();
    if (away) begin
      if (got_ev_sync_fail[0] != 1) fail($sformatf("%0d sync failures, expected 1", got_ev_sync_fail[0]));
      expect_kind(6, `VRX_TYPE_SYNC);
      expect_kind(7, `VRX_TYPE_SEARCH);
      done("first_window_near_s1_bin_away");
    end else begin
      if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
      if (r_ref[0] != 16) fail($sformatf("r = %0d, expected 16", r_ref[0]));
      if (r_tc_integer[0] != 3 || r_g[0] != 13.0)
        fail($sformatf("T_c = %0d and g = %f, expected 3 and 13", r_tc_integer[0], r_g[0]));
      expect_report(5 * 256, -37 * 256);
      done("first_window_near_s1_bin_near");
    end
  end

  // The wide range holds for the first window only: job 6 at Q = 10 is
  // preamble by BIN alone. So is job 6 at Q = 20 after a first window that was
  // preamble by BIN alone (Q = 32), because that window already counted. In
  // both r stays 0 and the packet is received.
  for (int after_bin = 0; after_bin <= 1; after_bin++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    if (after_bin) begin
      ov_bin[5]  = 3;
      ov_frac[5] = 29184;
    end
    ov_frac[6] = after_bin ? 20 * 1024 : 10 * 1024;
    go();
    if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
    if (r_ref[0] != 0) fail($sformatf("r = %0d, expected 0", r_ref[0]));
    done(after_bin ? "wide_range_not_after_bin_alone" : "wide_range_first_window_only");
  end

  // The first aligned window after a capture (job 20) has the wide range too:
  // BIN 2 with FRAC +20 bins gives Q = 22, which becomes r. The rest of the
  // new preamble (jobs 21 to 25) is put at 22 and its sync word at s + 22.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
  sc[0].cap_f = -9;
  sc[0].cap_amp = sc[0].amp * 20;
  sc[0].budget = 74;
  ov_bin[20]  = 2;
  ov_frac[20] = 20 * 1024;
  for (int j = 21; j <= 25; j++) ov_bin[j] = 22;
  ov_bin[26] = 16 + 22;
  ov_bin[27] = 32 + 22;
  sc[0].truth_geometry = 0;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (got_ev_capture[0] != 1) fail($sformatf("%0d captures, expected 1", got_ev_capture[0]));
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  if (r_ref[0] != 22) fail($sformatf("r = %0d, expected 22", r_ref[0]));
  expect_step(28, 3 * N7 / 4);
  done("first_window_after_capture_wide");

  // g = U' - T_c at an exact half of 2^-8. Job 10 with FRAC +2 gives U' =
  // 2/1024, s = 10 + 2/1024, f_c = 5 + 1/1024, t_c = -5 + 1/1024 and T_c = -5,
  // so g = 5 + 2/1024 rounds up to 5 + 1/256. F_U + g follows the packet, so
  // f = 5 and t' = -5, and the training window follows Q_0 = A_{j+2} + 5 at
  // 23N + 44. A solution that used g before rounding would give
  // t' = -5 - 1/1024 and start it a sample later.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_frac[10] = 2;
  ov_early[15] = 0;
  go();
  if (r_tc_integer[0] != -5 || r_g[0] != 5.0 + 1.0 / 256.0)
    fail($sformatf("T_c = %0d and g = %f, expected -5 and 5 + 1/256", r_tc_integer[0], r_g[0]));
  expect_start(24, 23 * N7 + 44);
  expect_report(5 * 256, -37 * 256);
  done("g_half_rounds_up");

  // Negative g at an exact half: at f = -3, R = 88, U' = 0 and T_c = 3. Job 10
  // with FRAC -2 gives U' = -2/1024, s = 122 - 2/1024, f_c = -3 - 1/1024 and
  // t_c = 3 - 1/1024, which floors to T_c = 2. g = -2 - 2/1024 rounds half
  // up to -2, so the header windows remove -2 bins (nu for -512/256). F_D =
  // -4 and F_U = 0 give f = -3 and t' = 3, and T = -37.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, -3, 1, 0, 2);
  ov_frac[10] = -2;
  go();
  if (r_tc_integer[0] != 2 || r_g[0] != -2.0)
    fail($sformatf("T_c = %0d and g = %f, expected 2 and -2", r_tc_integer[0], r_g[0]));
  expect_report(-3 * 256, -37 * 256);
  done("g_negative_half_rounds_up");

  // Header symbol 0 of MOD 0, M_CODE 0 and two payload symbols carries the
  // word 16, so its value is 31 = N/4 - 1. Its BIN is moved to 2, where the
  // rounded bin would give 1, and the header is still received from GROUP.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 0, 0, 2);
  ov_hdr_bin[0] = 2;
  go();
  done("header_group_top_value");

  // GROUP decides the symbol: one header window with the right BIN but the
  // wrong GROUP fails the header check
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  header_groups_as_sent(0);
  ov_hdr_group[3] = (ov_hdr_group[3] + 1) % 32;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("header errors", got_ev_header_error[0], 1);
  done("header_group_decides");

  // Capture runs by Q. Job 19 three bins low with FRAC +3 bins keeps its Q,
  // so the run that job 18 started goes on and the capture comes on job 19.
  // The same holds when job 18, which starts the run, is the one moved: b_c
  // is its Q, not its BIN. Either way the next aligned window starts at 2528.
  for (int job = 18; job <= 19; job++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
    sc[0].cap_f = -9;
    sc[0].cap_amp = sc[0].amp * 20;
    sc[0].budget = 74;
    ov_delta[job] = -3;
    ov_frac_add[job] = 3072;
    go();
    if (got_ev_capture[0] != 1) fail($sformatf("%0d captures, expected 1", got_ev_capture[0]));
    expect_kind(20, `VRX_TYPE_SYNC);
    expect_start(20, 2528);
    done((job == 18) ? "capture_first_q_not_bin" : "capture_q_with_bin_moving");
  end

  // Job 19 with its BIN kept and FRAC +4 bins has Q = 68, which breaks the run
  // and starts one at 68. Job 20 at Q = 64 starts another, and job 21 ends it
  // with the capture, so job 21 is still a header window.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
  sc[0].cap_f = -9;
  sc[0].cap_amp = sc[0].amp * 16;
  sc[0].budget = 74;
  ov_frac_add[19] = 4096;
  sc[0].truth_geometry = 0;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (got_ev_capture[0] != 1) fail($sformatf("%0d captures, expected 1", got_ev_capture[0]));
  expect_kind(21, `VRX_TYPE_HEADER);
  expect_kind(22, `VRX_TYPE_SYNC);
  done("capture_run_broken_by_q");

  // BIN is tested against 0 and s whatever r is. The first window (job 5) at
  // BIN 10 is preamble by Q from the wide range and moves r to 10. The later
  // preamble windows at BIN 0 are then preamble by BIN alone, and the sync word
  // at BIN s1 and s2 passes by BIN, its Q lying ten bins below s + r. U' = 10
  // moves the header peaks as far, so the header windows are given the sent
  // GROUPs.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[5] = 10;
  header_groups_as_sent(0);
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  if (r_ref[0] != 10) fail($sformatf("r = %0d, expected 10", r_ref[0]));
  expect_step(13, 3 * N7 / 4);
  done("bin_at_zero_and_s_with_r_moved");

  // With r = 10 as above, a preamble window (job 6) at BIN 10 with FRAC +10
  // bins has Q = 20, six bins from s1 + r. Its BIN lies near r but not near 0,
  // so it fails every test, and job 7 is a search window.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[5] = 10;
  ov_bin[6] = 10;
  ov_frac[6] = 10 * 1024;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  expect_kind(6, `VRX_TYPE_SYNC);
  expect_kind(7, `VRX_TYPE_SEARCH);
  done("bin_near_r_not_zero_fails");

  // With r = 10 and the preamble at 10, a sync-word window at BIN s + r with
  // FRAC +10 bins has Q ten bins above s + r and BIN ten bins from s, so it
  // fails: the s1 window (job 11) in the first case, the s2 window (job 12)
  // after an s1 window at s1 + r in the second.
  for (int job = 11; job <= 12; job++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    for (int j = 5; j <= 10; j++) ov_bin[j] = 10;
    ov_bin[11] = 16 + 10;
    ov_bin[12] = 32 + 10;
    ov_frac[job] = 10 * 1024;
    want_packets[0] = -1;
    want_ends[0] = -1;
    go();
    expect_at_least("sync failures", got_ev_sync_fail[0], 1);
    expect_kind(job, `VRX_TYPE_SYNC);
    expect_kind(job + 1, `VRX_TYPE_SEARCH);
    done($sformatf("bin_near_s%0d_plus_r_not_s%0d_fails", job - 10, job - 10));
  end

  // A detection on the last two preamble windows (jobs 9 and 10) makes the s1
  // chirp the first aligned window (job 11). Its Q lies at s1 + r and its BIN
  // away from 0, so it is held, and the s2 window (job 12) takes the channel
  // to the down-chirps with E1 3N/4 later.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  for (int j = 3; j <= 8; j++) ov_par[j] = 0;
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  expect_kind(12, `VRX_TYPE_SYNC);
  expect_step(13, 3 * N7 / 4);
  done("held_first_window_then_s2");

  // The first window (job 5) at BIN 16 is held, and job 6 at BIN 19 is neither
  // s2 nor away from the kept Q, so both count as preamble and job 6 sets r =
  // 19. Jobs 7 to 10 at 22 lie within three bins of 19 but not of 16, and the
  // sync word sits three bins above s + 22. U' = 22 moves the header peaks as
  // far, so the header windows are given the sent GROUPs.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[5] = 16;
  ov_bin[6] = 19;
  for (int j = 7; j <= 10; j++) ov_bin[j] = 22;
  ov_bin[11] = 16 + 22 + 3;
  ov_bin[12] = 32 + 22 + 3;
  header_groups_as_sent(0);
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  if (r_ref[0] != 22) fail($sformatf("r = %0d, expected 22", r_ref[0]));
  expect_step(13, 3 * N7 / 4);
  done("held_first_window_then_kept_q");

  // U' comes from the second window of the pair: job 5 at BIN 17 is held, and
  // job 6 at BIN 20 with FRAC +200 sets r = 20 and U' = 20 + 200/1024. The
  // later preamble windows at BIN 0 are preamble by BIN alone and the sync
  // word passes by BIN, so none of them moves U' again, and the down windows
  // follow from it.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[5] = 17;
  ov_bin[6] = 20;
  ov_frac[6] = 200;
  header_groups_as_sent(0);
  sc[0].truth_geometry = 0;
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  if (r_ref[0] != 20 || r_u_prime[0] != 20.0 + 200.0 / 1024.0)
    fail($sformatf("r = %0d and U' = %f, expected 20 and 20 + 200/1024", r_ref[0], r_u_prime[0]));
  expect_step(13, 3 * N7 / 4);
  done("held_then_kept_q_sets_u_prime");

  // The held window and the one after it count as two preamble windows. Job 5
  // at BIN 17 is held, and jobs 6 to 11 at 20 make job 11 the seventh
  // preamble window, so job 12 at 20, four bins from s1, is one too many and
  // fails.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[5] = 17;
  for (int j = 6; j <= 12; j++) ov_bin[j] = 20;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  expect_kind(12, `VRX_TYPE_SYNC);
  expect_kind(13, `VRX_TYPE_SEARCH);
  done("held_then_kept_q_counts_two");

  // Four bins from the kept Q the window after a held one fails
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_bin[5] = 16;
  ov_bin[6] = 20;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  expect_kind(6, `VRX_TYPE_SYNC);
  expect_kind(7, `VRX_TYPE_SEARCH);
  done("held_then_kept_q_plus4_fails");

  // A first window is held wherever s1 lies. With s1 = 40 and s2 = 80, job 5 at
  // BIN 40 lies beyond r + 31 and is held, and job 6 at 41 counts both as
  // preamble with r = 41. The sync word follows at s + 41.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].s1 = 40;
  sc[0].s2 = 80;
  sc[0].s1_tx = 40;
  sc[0].s2_tx = 80;
  ov_bin[5] = 40;
  for (int j = 6; j <= 10; j++) ov_bin[j] = 41;
  ov_bin[11] = 40 + 41;
  ov_bin[12] = 80 + 41;
  header_groups_as_sent(0);
  sc[0].truth_geometry = 0;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  if (r_ref[0] != 41) fail($sformatf("r = %0d, expected 41", r_ref[0]));
  expect_step(13, 3 * N7 / 4);
  done("held_first_window_beyond_reach");

  // A detection clears HELD. The held s1 window of a late detection (job 11)
  // is followed by an abort of job 12, which leaves HELD set in SEARCH. The
  // rest of the packet is kept from a detection (jobs 13 to 27), and a second
  // packet is detected on jobs 28 and 29. Its s1 window (job 35) passes and its
  // s2 window (job 36) is put at the kept Q of 16: it must fail.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  for (int j = 3; j <= 8; j++) ov_par[j] = 0;
  for (int j = 13; j <= 27; j++) ov_par[j] = 0;
  sc[0].lead2 = sc[0].lead + packet_length(0) + 300;
  sc[0].trig_state = ST_SYNC;
  sc[0].trig_index = 0;
  sc[0].trig_kind = TRIG_ABORT;
  sc[0].trig_cause = `VRX_ABORT_OVERWRITE;
  ov_bin[36] = 16;
  sc[0].budget = 45;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  expect_at_least("detections", got_ev_detect[0], 2);
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  expect_kind(35, `VRX_TYPE_SYNC);
  expect_kind(36, `VRX_TYPE_SYNC);
  expect_kind(37, `VRX_TYPE_SEARCH);
  done("detection_clears_held");

  // A capture clears HELD. No legal sequence reaches HEADER with HELD set, so
  // the flag and a kept Q of 50 are written into the context before the
  // capturing record (job 19). The captured packet's s1 window (job 26)
  // passes and its s2 window (job 27) is put at 50: it must fail.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
  sc[0].cap_f = -9;
  sc[0].cap_amp = sc[0].amp * 20;
  sc[0].budget = 40;
  ov_stale_held[19] = 50;
  ov_bin[27] = 50;
  sc[0].truth_geometry = 0;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (got_ev_capture[0] != 1) fail($sformatf("%0d captures, expected 1", got_ev_capture[0]));
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  expect_kind(20, `VRX_TYPE_SYNC);
  expect_kind(27, `VRX_TYPE_SYNC);
  expect_kind(28, `VRX_TYPE_SEARCH);
  done("capture_clears_held");

  // CAP_THR floor. The detecting window (job 4) is set to 2^24 at exponent 5,
  // and header windows 3 and 4 (jobs 19 and 20) of a preamble 8 times
  // stronger are set to 95.5 or 96.5 times 2^20 at exponent 5, so that 16 P
  // is 95.5 or 96.5 times the reference. Header window 2 holds too little of
  // the new preamble, and the later windows are 8 times stronger. With
  // CAP_THR 95, which acts as 96, the pair at 95.5 is not stronger and the
  // capture comes on job 22. With CAP_THR 96 the pair at 96.5 is stronger and
  // the capture comes on job 20.
  for (int thr = 95; thr <= 96; thr++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
    sc[0].cap_f = -9;
    sc[0].cap_amp = sc[0].amp * 8;
    sc[0].cap_thr = thr;
    sc[0].budget = 40;
    ov_exp[4] = 5;
    ov_peak[4] = longint'(1) << 24;
    for (int j = 19; j <= 20; j++) begin
      ov_exp[j] = 5;
      ov_peak[j] = (thr == 95) ? 191 * (longint'(1) << 19) : 193 * (longint'(1) << 19);
    end
    sc[0].truth_geometry = 0;
    want_packets[0] = -1;
    want_ends[0] = -1;
    go();
    if (got_ev_capture[0] != 1) fail($sformatf("%0d captures, expected 1", got_ev_capture[0]));
    expect_kind((thr == 95) ? 22 : 20, `VRX_TYPE_HEADER);
    expect_kind((thr == 95) ? 23 : 21, `VRX_TYPE_SYNC);
    done($sformatf("cap_thr_floor_%0d", thr));
  end

  // PAIR. Jobs 0 to 4 search (detection on job 4), job 5 is the first
  // aligned window, 6 to 10 preamble, 11 and 12 the sync word, 13 and 14 E1
  // and D1, 15 DF and 16 to 23 the header. A job carries the PAIR in force
  // when it is written, so job 5, written on the detecting record, carries 0
  // and job 6, written on the record of job 5, the PAIR that job 5 decided.
  // OTHER -4 in job 5 gives PAIR 4, which the later windows keep whatever
  // their OTHER, up to the header with DF at OTHER 0.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  clear_other(5, 23);
  ov_other[5] = -4;
  ov_other[6] = 9;
  ov_other[9] = 3;
  ov_other[11] = 7;
  ov_other[12] = -6;
  ov_other[14] = 2;
  go();
  expect_aux(0, 5, 0);
  expect_aux(6, 23, 4);
  expect_kind(24, `VRX_TYPE_TRAINING);
  done("pair_first_preamble_decides");

  // A first preamble window without another path decides PAIR 1, and so does
  // an |OTHER| past 28, because PAIR 29 to 31 would read as 1 anyway. PAIR 1
  // stays through a DF whose OTHER lies within one of it.
  for (int i = 0; i < 3; i++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    clear_other(5, 23);
    ov_other[5] = (i == 0) ? 0 : (i == 1) ? 30 : -32;
    ov_other[7] = 5;
    ov_other[15] = 2;
    go();
    expect_aux(5, 5, 0);
    expect_aux(6, 23, 1);
    done((i == 0) ? "pair_none_is_one" : (i == 1) ? "pair_other_30_is_one" : "pair_other_minus32_is_one");
  end

  // A window taken as preamble by BIN alone does not decide. Job 5 at Q = 32
  // with BIN 3 (first_window_r_plus32_bin_near) carries OTHER 6 and leaves
  // PAIR 0, and job 6, preamble by Q, decides PAIR 3 from OTHER -3.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  clear_other(5, 23);
  ov_bin[5] = 3;
  ov_frac[5] = 29184;
  ov_other[5] = 6;
  ov_other[6] = -3;
  go();
  expect_aux(5, 6, 0);
  expect_aux(7, 23, 3);
  done("pair_not_from_preamble_by_bin");

  // The held first window decides, and PAIR then stays. Jobs as in
  // held_first_window_then_kept_q: job 5 at BIN 16 with OTHER 5 is held and
  // gives PAIR 5 to job 6, job 6 at 19 with OTHER -8 makes both preamble and
  // leaves PAIR 5, and job 7 with OTHER 3 leaves it too.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  clear_other(5, 23);
  ov_bin[5] = 16;
  ov_bin[6] = 19;
  for (int j = 7; j <= 10; j++) ov_bin[j] = 22;
  ov_bin[11] = 16 + 22 + 3;
  ov_bin[12] = 32 + 22 + 3;
  ov_other[5] = 5;
  ov_other[6] = -8;
  ov_other[7] = 3;
  header_groups_as_sent(0);
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  expect_aux(5, 5, 0);
  expect_aux(6, 6, 5);
  expect_aux(7, 23, 5);
  done("pair_from_held_pair");

  // A detection clears PAIR. Job 5 decides PAIR 5 and job 6 at BIN 60 fails,
  // so the search restarts on the aligned grid at job 7, detects again on job 8
  // and job 9 is the new first aligned window. It carries 0, and its OTHER -9
  // decides PAIR 9 for job 10 on, which a PAIR left at 5 would not.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  clear_other(5, 23);
  ov_other[5] = 5;
  ov_bin[6] = 60;
  ov_other[9] = -9;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (got_ev_sync_fail[0] != 1) fail($sformatf("%0d sync failures, expected 1", got_ev_sync_fail[0]));
  expect_kind(7, `VRX_TYPE_SEARCH);
  expect_kind(8, `VRX_TYPE_SEARCH);
  expect_kind(9, `VRX_TYPE_SYNC);
  expect_aux(6, 6, 5);
  expect_aux(7, 9, 0);
  expect_aux(10, 12, 9);
  done("pair_cleared_by_detection");

  // A capture clears PAIR. The first packet has PAIR 6 from job 5, the
  // capture comes on header job 19, and job 20, the first aligned window of
  // the new packet, carries 0 and decides PAIR 3 from OTHER -3.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
  sc[0].cap_f = -9;
  sc[0].cap_amp = sc[0].amp * 20;
  sc[0].budget = 40;
  clear_other(5, 40);
  ov_other[5] = 6;
  ov_other[20] = -3;
  sc[0].truth_geometry = 0;
  want_packets[0] = -1;
  want_ends[0] = -1;
  go();
  if (got_ev_capture[0] != 1) fail($sformatf("%0d captures, expected 1", got_ev_capture[0]));
  expect_kind(20, `VRX_TYPE_SYNC);
  expect_aux(6, 19, 6);
  expect_aux(20, 20, 0);
  expect_aux(21, 27, 3);
  done("pair_cleared_by_capture");

  // PAIR stays from the first preamble window to the end of the packet. With
  // PAIR 4 from job 5, a DF (job 15) at OTHER -5 or 3, one from 4, leaves the
  // header jobs at 4.
  for (int i = 0; i < 2; i++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    clear_other(5, 23);
    ov_other[5] = 4;
    ov_other[15] = (i == 0) ? -5 : 3;
    go();
    expect_aux(6, 23, 4);
    done((i == 0) ? "pair_kept_at_df_other_minus5" : "pair_kept_at_df_other_3");
  end

  // Near the edges the stronger E window gives F_D, and its OTHER leaves PAIR
  // alone too. PAIR 4 from job 5, E1 (job 13) at OTHER 5 and E2 (job 15) at
  // OTHER -3, with E1 winning (edge_sign_e1_stronger) and E2 winning
  // (edge_sign_e2_stronger): the header jobs carry 4.
  for (int e2 = 0; e2 <= 1; e2++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, e2 ? 32 : -32, 1, 0, 2);
    if (!e2) sc[0].f_frac = 512;
    ov_exp[13] = e2 ? 3 : 2;
    ov_peak[13] = e2 ? 1000 : 50000;
    ov_exp[15] = e2 ? 1 : 2;
    ov_peak[15] = e2 ? 16001 : 20000;
    clear_other(5, 23);
    ov_other[5] = 4;
    ov_other[13] = 5;
    ov_other[15] = -3;
    go();
    if (!r_edge[0] || r_positive[0] != e2) fail("the expected E window did not win the sign");
    expect_aux(6, 23, 4);
    done(e2 ? "pair_kept_near_edges_e2" : "pair_kept_near_edges_e1");
  end

  // A held first window decides PAIR. After a late detection (as in
  // held_first_window_then_s2) the s1 window, job 11, is the first aligned
  // window and is held with Q = BIN = 16. Its OTHER +4 gives PAIR 4 and OTHER 0
  // gives 1, from job 12 on. The s2 window (OTHER -9) and DF (OTHER 5) leave
  // it, and job 11 itself was written on the detecting record with PAIR 0.
  for (int i = 0; i < 2; i++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    for (int j = 3; j <= 8; j++) ov_par[j] = 0;
    clear_other(9, 23);
    ov_other[11] = (i == 0) ? 4 : 0;
    ov_other[12] = -9;
    ov_other[15] = 5;
    go();
    if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
    expect_kind(11, `VRX_TYPE_SYNC);
    expect_step(13, 3 * N7 / 4);
    expect_aux(9, 11, 0);
    expect_aux(12, 23, (i == 0) ? 4 : 1);
    done((i == 0) ? "pair_from_held_window_other_4" : "pair_from_held_window_other_0");
  end

  // U' after a held window and an s2 pass. In the default packet every search
  // window peaks at bin 96 exactly, so U = 96, R = 96 and U - R = 0, the
  // aligned grid starts 5 samples before a chirp boundary and D1 peaks at
  // f - (N - 5) = 10 modulo N. In the late detection the held s1 window (job
  // 11) has BIN 16, and the s2 window (job 12) passes by Q and BIN.
  //
  // With FRAC +5 bins + 300/1024, job 11 has Q = 21 and is held by its BIN,
  // so U' = 0 + (21 - 16) = 5. Then s = 15, f_c = 7.5, t_c = -2.5 and
  // T_c = -3, so DF starts N + 3 after D1, and the header windows remove
  // g = 8.
  //
  // With BIN 124 and FRAC +20 bins, job 11 has Q = 144 mod 128 = 16 and is
  // held by its Q, four bins from 0 by BIN. Q - BIN = -108 is +20 signed
  // modulo N, so U' = 20, s = 30, f_c = 15, T_c = 5, DF starts N - 5 after D1
  // and g = 15. PAIR 20 from OTHER +20.
  //
  // The records do not model the second path, so F and T are not compared
  // with the packet on air, and the header windows report the sent GROUPs.
  for (int i = 0; i < 2; i++) begin
    longint up_q10, df_step, g_q8;
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    for (int j = 3; j <= 8; j++) ov_par[j] = 0;
    clear_other(9, 23);
    if (i == 0) begin
      ov_frac[11] = 5 * 1024 + 300;
      up_q10 = 5 * 1024;
      df_step = N7 + 3;
      g_q8 = 8 * 256;
    end else begin
      ov_bin[11] = 124;
      ov_frac[11] = 20 * 1024;
      ov_other[11] = 20;
      up_q10 = 20 * 1024;
      df_step = N7 - 5;
      g_q8 = 15 * 256;
    end
    header_groups_as_sent(0);
    sc[0].truth_geometry = 0;
    go();
    if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
    expect_kind(12, `VRX_TYPE_SYNC);
    expect_step(13, 3 * N7 / 4);
    expect_uprime(13, up_q10);
    expect_step(15, df_step);
    expect_step(16, N7);
    for (int j = 16; j <= 23; j++) expect_header_g(j, g_q8);
    if (i == 1) expect_aux(12, 23, 20);
    done((i == 0) ? "held_then_s2_moves_u_prime" : "held_then_s2_moves_u_prime_across_wrap");
  end

  // A "both" outcome takes U' from the second window. Job 5 at BIN 17 with
  // FRAC +2 bins has Q = 19 and is held, which would move U' by 2, and its
  // OTHER 6 gives PAIR 6 to job 6. Job 6 at BIN 20 with FRAC +200/1024 has
  // Q = 20, one from the kept Q, so both are preamble, r = 20, U' = 20 +
  // 200/1024, and PAIR stays 6 although its OTHER is -3. Jobs 7 to 10 are preamble by BIN and
  // the sync word passes by BIN, so U' stays. With D1 at 10, s = 30 + 200/1024,
  // f_c = 15 + 100/1024, t_c = 5 + 100/1024, T_c = 5, DF starts N - 5 after D1
  // and g = 15 + 200/1024 = 15 + 50/256.
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  clear_other(5, 23);
  ov_bin[5] = 17;
  ov_frac[5] = 2 * 1024;
  ov_other[5] = 6;
  ov_bin[6] = 20;
  ov_frac[6] = 200;
  ov_other[6] = -3;
  header_groups_as_sent(0);
  sc[0].truth_geometry = 0;
  go();
  if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
  expect_step(13, 3 * N7 / 4);
  expect_uprime(13, 20 * 1024 + 200);
  expect_step(15, N7 - 5);
  for (int j = 16; j <= 23; j++) expect_header_g(j, 15 * 256 + 50);
  expect_aux(5, 5, 0);
  expect_aux(6, 6, 6);
  expect_aux(7, 23, 6);
  done("held_then_both_takes_u_prime");

  // First window held by BIN. After a late detection the s1 window (job 11) is
  // the first aligned window, at BIN 16. With FRAC +5 bins its Q is 21, five
  // bins from s1 + r, but BIN lies near s1, so it is held with Q_kept = 21.
  // Job 12 at BIN 20 is twelve bins from s2, and with FRAC +17 bins its Q of
  // 37 lies five bins from s2 + r and sixteen from Q_kept, but exactly at
  // s2 + Q_kept - s1, so the channel goes on to E1 3N/4 later. At Q = 40 it
  // still passes, and at Q = 41 it fails and job 13 is a search window. The
  // hold moves U' by Q_kept - 16 = 5, which the records do not model, so the
  // header windows report the sent GROUPs and F and T are not compared with
  // the packet on air.
  for (int i = 0; i < 3; i++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    for (int j = 3; j <= 8; j++) ov_par[j] = 0;
    ov_frac[11] = 5 * 1024;
    header_groups_as_sent(0);
    sc[0].truth_geometry = 0;
    ov_bin[12] = 20;
    ov_frac[12] = (17 + ((i == 0) ? 0 : (i == 1) ? 3 : 4)) * 1024;
    if (i == 2) begin
      want_packets[0] = -1;
      want_ends[0] = -1;
    end
    go();
    if (i < 2) begin
      if (got_ev_sync_fail[0] != 0) fail($sformatf("%0d sync failures", got_ev_sync_fail[0]));
      expect_step(13, 3 * N7 / 4);
    end else begin
      expect_at_least("sync failures", got_ev_sync_fail[0], 1);
      expect_kind(13, `VRX_TYPE_SEARCH);
    end
    done((i == 0) ? "held_by_bin_then_kept_shift" : (i == 1) ? "held_by_bin_then_kept_shift_plus3" :
         "held_by_bin_then_kept_shift_plus4_fails");
  end

  // BIN within three bins of s1 holds the first window, four bins does not.
  // In the default packet job 5 at BIN 19 with FRAC +10 bins (Q = 29) is held,
  // and job 6 at BIN 0 and Q = 0 is neither s2 nor near Q_kept, so it fails
  // and job 7 is a search window. At BIN 20 (Q = 30) job 5 is preamble by Q
  // from the wide range and moves r to 30, and job 6 is then preamble by BIN,
  // so job 7 is still an aligned window.
  for (int i = 0; i < 2; i++) begin
    begin_test();
    packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
    ov_bin[5] = 19 + i;
    ov_frac[5] = 10 * 1024;
    sc[0].truth_geometry = 0;
    want_packets[0] = -1;
    want_ends[0] = -1;
    go();
    expect_kind(6, `VRX_TYPE_SYNC);
    if (i == 0) begin
      expect_at_least("sync failures", got_ev_sync_fail[0], 1);
      expect_kind(7, `VRX_TYPE_SEARCH);
      done("first_window_bin_s1_plus3_held");
    end else begin
      expect_kind(7, `VRX_TYPE_SYNC);
      expect_step(7, N7);
      done("first_window_bin_s1_plus4_not_held");
    end
  end

  // Every case of the rules above must have been reached, in this build's run
  begin
    int missing;
    missing = 0;
    foreach (REACH_NAMES[i]) begin
      int count;
      count = reached.exists(REACH_NAMES[i]) ? reached[REACH_NAMES[i]] : 0;
      $display("  %0d x %s", count, REACH_NAMES[i]);
      if (count == 0) begin
        missing++;
        $display("  ERROR never reached: %s", REACH_NAMES[i]);
      end
    end
    if (missing == 0) begin
      passed++;
      $display("PASS rule_cases_reached");
    end else begin
      failed++;
      $display("FAIL rule_cases_reached: %0d cases never reached", missing);
    end
  end
endtask

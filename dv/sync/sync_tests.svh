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
  sc[ch].budget = int'(lead >> sf) + 34 + nsym;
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

  // Peak wrapping across bin 0: 127 then 0, and 0 then 127, both give U = 0
  begin_test();
  packet(0, 7, 1, 3 * N7 + 3, 3, 1, 0, 2);
  ov_delta[3] = -1;
  go();
  if (r_u[0] != 0) fail($sformatf("U = %0d, expected 0", r_u[0]));
  done("peak_wrap_127_0");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 3, 3, 1, 0, 2);
  ov_delta[4] = -1;
  go();
  if (r_u[0] != 0) fail($sformatf("U = %0d, expected 0", r_u[0]));
  done("peak_wrap_0_127_half_up");

  // Extra preamble windows: an early detection leaves exactly 9 - K aligned
  // preamble windows, and one more preamble-like window is a sync failure
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_par[2] = 1;
  ov_bin[2] = 96;
  go();
  done("preamble_9_minus_k");

  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_par[2] = 1;
  ov_bin[2] = 96;
  ov_bin[11] = 0;
  want_packets[0] = 0;
  want_ends[0] = 0;
  go();
  expect_at_least("sync failures", got_ev_sync_fail[0], 1);
  done("preamble_one_too_many");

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
  if (r_t[0] != -64) fail($sformatf("t = %0d, expected -64", r_t[0]));
  done("time_offset_half_n");

  // An odd down-peak sum: f = 5.5 rounds half up to 6, and the header still
  // decodes because the one-sample shift cancels the one-bin frequency error
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  ov_delta[13] = 1;
  ov_delta[14] = 1;
  sc[0].truth_geometry = 0;
  go();
  if (r_f[0] != 6) fail($sformatf("f = %0d, expected 6", r_f[0]));
  done("offset_half_bin_rounds_up");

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
  sc[0].budget = 110;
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
  sc[0].budget = 90;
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

  // Capture of a stronger preamble that starts in header window 2
  begin_test();
  packet(0, 7, 1, 3 * N7 + 37, 5, 1, 0, 2);
  sc[0].cap_lead = sc[0].lead + 14 * N7 + 50;
  sc[0].cap_f = -9;
  sc[0].cap_amp = sc[0].amp * 16;
  sc[0].budget = 70;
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
  sc[0].budget = 70;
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
  sc[0].budget = 70;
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
  sc[0].budget = 100;
  want_packets[0] = 2;
  want_ends[0] = 2;
  go();
  done("two_packets_from_index_start");

endtask

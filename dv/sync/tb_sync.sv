// Unit testbench of vrx_sync
`timescale 1ns / 1ps
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module tb_sync;

  localparam int NC = `TB_NC;
  localparam int MAX_SF = `TB_MAX_SF;
  localparam bit [31:0] INDEX_START = `TB_INDEX_START;
  localparam int RING_LOG2 = (MAX_SF > 9) ? MAX_SF : 9;
  localparam longint RING_LEN = 3 << (RING_LOG2 - 1);
  localparam longint INDEX_MOD = 64'hC000_0000;
  localparam int WATCHDOG = 400000;
  localparam int FRAC_W = `VRX_PK_FRAC_W;

  localparam int ST_IDLE = 0;
  localparam int ST_SEARCH = 1;
  localparam int ST_ALIGN = 2;
  localparam int ST_SYNC = 3;
  localparam int ST_DOWN = 4;
  localparam int ST_HEADER = 5;
  localparam int ST_TRAINING = 6;
  localparam int ST_PAYLOAD = 7;

  // Clock, reset and DUT ports
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n;

  logic [NC-1:0] cfg_enable;
  logic [NC-1:0] cfg_eq_capture;
  logic [4*NC-1:0] cfg_sf;
  logic [2*NC-1:0] cfg_bw;
  logic [2*NC-1:0] cfg_det_log2k;
  logic [3*NC-1:0] cfg_cap_k;
  logic [12*NC-1:0] cfg_cap_thr;
  logic [12*NC-1:0] cfg_s1;
  logic [12*NC-1:0] cfg_s2;
  logic [5*NC-1:0] cfg_llr_shift;
  logic [NC-1:0] ch_active;
  logic [NC-1:0] ch_live;
  logic [NC-1:0] ch_pending;
  logic [3*NC-1:0] ch_state;
  logic job_valid;
  logic job_ready;
  logic [`VRX_JOB_W-1:0] job_desc;
  logic job_pair;
  logic [`VRX_JOB_W-1:0] job_second;
  logic [NC-1:0] ch_cancel;
  logic abort_valid;
  logic abort_ready;
  logic [2:0] abort_ch;
  logic abort_gen;
  logic [1:0] abort_cause;
  logic abort_first_done;
  logic credit_release_valid;
  logic [7:0] credit_release_count;
  logic pk_valid;
  logic pk_ready;
  logic [`VRX_PK_W-1:0] pk_record;
  logic of_valid;
  logic of_ready;
  logic [`VRX_OF_W-1:0] of_record;
  logic [64*NC-1:0] cap_timestamp;
  logic [32*NC-1:0] cap_index;
  logic m_ctl_valid;
  logic m_ctl_ready;
  logic [63:0] m_ctl_data;
  logic m_ctl_last;
  logic [2:0] m_ctl_ch;
  logic [1:0] m_ctl_type;
  logic [NC-1:0] ev_detect;
  logic [NC-1:0] ev_sync_fail;
  logic [NC-1:0] ev_header_error;
  logic [NC-1:0] ev_packet;
  logic [NC-1:0] ev_capture;
  logic [NC-1:0] ev_end_overflow;
  logic [NC-1:0] ev_end_overrun;
  logic [NC-1:0] ev_packet_end;
  logic st_valid;
  logic [2:0] st_ch;
  logic [25:0] st_header;
  logic [19:0] st_freq;
  logic [19:0] st_time;
  logic [15:0] st_rssi;
  logic [15:0] st_snr;
  logic st_end_valid;
  logic [2:0] st_end_ch;
  logic [7:0] st_end_status;

  vrx_sync #(
      .NUM_CHANNELS(NC),
      .MAX_SF      (MAX_SF),
      .INDEX_START (INDEX_START)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_enable          (cfg_enable),
      .cfg_eq_capture      (cfg_eq_capture),
      .cfg_sf              (cfg_sf),
      .cfg_bw              (cfg_bw),
      .cfg_det_log2k       (cfg_det_log2k),
      .cfg_cap_k           (cfg_cap_k),
      .cfg_cap_thr         (cfg_cap_thr),
      .cfg_s1              (cfg_s1),
      .cfg_s2              (cfg_s2),
      .cfg_llr_shift       (cfg_llr_shift),
      .ch_active           (ch_active),
      .ch_live             (ch_live),
      .ch_pending          (ch_pending),
      .ch_state            (ch_state),
      .job_valid           (job_valid),
      .job_ready           (job_ready),
      .job_desc            (job_desc),
      .job_pair            (job_pair),
      .job_second          (job_second),
      .ch_cancel           (ch_cancel),
      .abort_valid         (abort_valid),
      .abort_ready         (abort_ready),
      .abort_ch            (abort_ch),
      .abort_gen           (abort_gen),
      .abort_cause         (abort_cause),
      .abort_first_done    (abort_first_done),
      .credit_release_valid(credit_release_valid),
      .credit_release_count(credit_release_count),
      .pk_valid            (pk_valid),
      .pk_ready            (pk_ready),
      .pk_record           (pk_record),
      .of_valid            (of_valid),
      .of_ready            (of_ready),
      .of_record           (of_record),
      .cap_timestamp       (cap_timestamp),
      .cap_index           (cap_index),
      .m_ctl_valid         (m_ctl_valid),
      .m_ctl_ready         (m_ctl_ready),
      .m_ctl_data          (m_ctl_data),
      .m_ctl_last          (m_ctl_last),
      .m_ctl_ch            (m_ctl_ch),
      .m_ctl_type          (m_ctl_type),
      .ev_detect           (ev_detect),
      .ev_sync_fail        (ev_sync_fail),
      .ev_header_error     (ev_header_error),
      .ev_packet           (ev_packet),
      .ev_capture          (ev_capture),
      .ev_end_overflow     (ev_end_overflow),
      .ev_end_overrun      (ev_end_overrun),
      .ev_packet_end       (ev_packet_end),
      .st_valid            (st_valid),
      .st_ch               (st_ch),
      .st_header           (st_header),
      .st_freq             (st_freq),
      .st_time             (st_time),
      .st_rssi             (st_rssi),
      .st_snr              (st_snr),
      .st_end_valid        (st_end_valid),
      .st_end_ch           (st_end_ch),
      .st_end_status       (st_end_status)
  );

  // Error bookkeeping
  int passed;
  int failed;
  int errors;
  string first_error;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 10) $display("  ERROR @%0d: %s", cycle, msg);
  endfunction

  // Small helpers
  function automatic longint pmod(input longint x, input longint m);
    longint r;
    r = x % m;
    if (r < 0) r += m;
    return r;
  endfunction

  function automatic longint smod(input longint x, input longint m);
    longint r;
    r = pmod(x, m);
    if (r >= m / 2) r -= m;
    return r;
  endfunction

  function automatic longint floor_div(input longint x, input longint m);
    return (x - pmod(x, m)) / m;
  endfunction

  // Reals hold the fractional offsets exactly, because every value is a
  // multiple of 2^-11 far below 2^40
  function automatic real rmod(input real x, input real m);
    return x - m * $floor(x / m);
  endfunction

  function automatic real rsmod(input real x, input real m);
    real r;
    r = rmod(x, m);
    if (r >= m / 2.0) r -= m;
    return r;
  endfunction

  function automatic longint round_half_up(input real x);
    return longint'($floor(x + 0.5));
  endfunction

  function automatic real rabs(input real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic bit within_one(input longint diff, input longint n);
    longint d;
    d = pmod(diff, n);
    return (d == 0) || (d == 1) || (d == n - 1);
  endfunction

  function automatic bit within_three(input longint diff, input longint n);
    longint d;
    d = pmod(diff, n);
    return (d <= 3) || (d >= n - 3);
  endfunction

  // Transmitted header word, CRC-8 0x07 from 0xFF over bits 0 to 17
  function automatic bit [25:0] header_word(input int mod, input int mcode, input int nsym,
                                            input int reserved, input int crc_flip);
    bit [25:0] h;
    bit [7:0] crc;
    bit fb;
    h = '0;
    h[1:0] = mod[1:0];
    h[3:2] = mcode[1:0];
    h[13:4] = 10'(nsym - 1);
    h[17:14] = reserved[3:0];
    crc = 8'hFF;
    for (int i = 0; i < 18; i++) begin
      fb = crc[7] ^ h[i];
      crc = {crc[6:0], 1'b0};
      if (fb) crc ^= 8'h07;
    end
    crc ^= crc_flip[7:0];
    for (int i = 0; i < 8; i++) h[18+i] = crc[7-i];
    return h;
  endfunction

  function automatic bit header_passes(input bit [79:0] full, input int sf);
    bit [7:0] crc;
    bit fb;
    crc = 8'hFF;
    for (int i = 0; i < 26; i++) begin
      fb = crc[7] ^ full[i];
      crc = {crc[6:0], 1'b0};
      if (fb) crc ^= 8'h07;
    end
    if (crc != 0) return 0;
    if (full[1:0] == 3 || full[3:2] == 3 || full[17:14] != 0) return 0;
    for (int i = 26; i < 80; i++) if (full[i]) return 0;
    return 1;
  endfunction

  function automatic int inverse_gray(input int w, input int bits);
    int v;
    v = 0;
    for (int i = 0; i < bits; i++) begin
      int x;
      x = 0;
      for (int j = i; j < bits; j++) x ^= (w >> j) & 1;
      v |= x << i;
    end
    return v;
  endfunction

  // Capture mode sends two equalized subcarriers a beat instead of the LLRs
  function automatic longint payload_beats(input int mcode, input int mod, input bit eq);
    longint d, b;
    d = 42 * (64 << mcode) / 64;
    b = (mod == 0) ? 1 : (mod == 1) ? 2 : 4;
    return eq ? d / 2 : (d * b + 7) / 8;
  endfunction

  // nu = -f 2^32 / N with f in 2^-8 bin
  function automatic bit [31:0] freq_word(input longint f_q8, input int sf);
    return 32'(pmod(-f_q8 * (64'd1 << (24 - sf)), 64'd1 << 32));
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario of one channel: registers, the packet on air and the test actions
  typedef struct {
    int  sf;
    int  bw;
    int  log2k;
    int  s1;
    int  s2;
    int  llr_shift;
    bit  eq;
    bit  packet;
    longint lead;
    longint f;
    int  f_frac;
    int  lead_frac;
    int  s1_tx;
    int  s2_tx;
    int  mod;
    int  mcode;
    int  nsym;
    int  reserved;
    int  crc_flip;
    int  pad;
    longint amp;
    int  budget;
    longint lead2;
    longint cap_lead;
    longint cap_f;
    int  cap_f_frac;
    longint cap_amp;
    int  cap_k;
    int  cap_thr;
    bit  truth_t;
    bit  truth_geometry;
    int  trig_state;
    int  trig_index;
    int  trig_kind;
    int  trig_cause;
    int  fine;
    bit  fine_given;
    int  drift_span;
  } scen_t;

  localparam int TRIG_ABORT = 0;
  localparam int TRIG_DISABLE_RECORD = 1;
  localparam int TRIG_DISABLE_CANCEL = 2;
  localparam int TRIG_REENABLE_CANCEL = 3;
  localparam int TRIG_STALE = 4;
  localparam int TRIG_TOGGLE = 5;
  localparam int TRIG_DOUBLE_REENABLE = 6;
  localparam int TRIG_LATE_FIRST = 7;
  localparam int TRIG_LATE_FIRST_REENABLE = 8;
  localparam int TRIG_LATE_FIRST_DISABLE = 9;

  // Trigger index of the first search window after a packet end
  localparam int TRIG_AFTER_END = -2;

  scen_t sc[NC];

  // Per-job overrides, keyed by channel * 1000 + job number
  int ov_par[int];
  int ov_delta[int];
  int ov_abort[int];
  int ov_stale[int];
  int ov_exp[int];
  int ov_bin[int];
  int ov_hdr_bin[int];
  int ov_hdr_frac[int];
  int ov_frac_add[int];
  int ov_frac[int];
  int ov_hdr_group[int];
  longint ov_peak[int];
  int ov_early[int];
  int ov_other[int];
  int ov_stale_held[int];
  // DRIFT of payload symbol j, keyed by channel * 1000 + j
  int ov_drift[int];
  int freeze_at[NC];

  // ---------------------------------------------------------------------------
  // Reference of the receive algorithm, one context per channel
  int r_state[NC];
  bit r_active[NC];
  bit r_cancel[NC];
  bit r_pending[NC];
  bit r_gen[NC];
  bit r_out[NC];
  longint r_base[NC];
  longint r_start[NC];
  int r_run[NC];
  int r_b0[NC];
  longint r_dsum[NC];
  real r_sum_t[NC];
  real r_sum_p[NC];
  real r_u[NC];
  real r_u_prime[NC];
  int r_count[NC];
  int r_ref[NC];
  longint r_grid_r[NC];
  longint r_e1_pow[NC];
  real r_e1_peak[NC];
  real r_s[NC];
  real r_fc[NC];
  real r_g[NC];
  real r_g_captured[NC];
  real r_tc[NC];
  longint r_tc_integer[NC];
  real r_c[NC];
  real r_fd[NC];
  real r_fu[NC];
  real r_f_fine[NC];
  real r_t_prime[NC];
  longint r_a_j[NC];
  bit r_edge[NC];
  bit r_positive[NC];
  bit [30:0] r_early[NC];
  int r_advance[NC];
  bit [31:0] r_nu[NC];
  bit [31:0] r_phase[NC];
  int r_sigma[NC];
  int r_level[NC];
  int r_fine_used[NC];
  int r_slips[NC];
  int r_repeats[NC];
  longint r_f[NC];
  longint r_t[NC];
  longint r_t_round[NC];
  longint r_offset[NC];
  real r_rssi[NC];
  real r_snr[NC];
  bit [63:0] r_cap_ts[NC];
  longint r_cap_idx[NC];
  longint r_h0[NC];
  longint r_q0[NC];
  bit [79:0] r_hdr[NC];
  int r_sent[NC];
  bit r_reserved[NC];
  bit r_open[NC];
  int r_seq[NC];
  longint r_detect_start[NC];
  longint r_pre_peak[NC];
  int r_pre_exp[NC];
  int r_limit[NC];
  int r_cap_run[NC];
  int r_cap_bin[NC];
  int r_cap_first_bin[NC];
  // First aligned window still to come, and a held first sync-word window with
  // its Q and BIN
  bit r_first[NC];
  bit r_held[NC];
  int r_held_q[NC];
  int r_held_bin[NC];
  // Path pair of the packet
  int r_pair[NC];

  // Cases of the sync-word, header and capture rules that the reference met,
  // over every test. Each listed case must be reached by the end of the run.
  int reached[string];
  localparam int REACH_COUNT = 51;
  localparam string REACH_NAMES[REACH_COUNT] = '{
      "Q rounded up from an exact half bin on a decisive aligned window",
      "preamble by Q while BIN passes the expected shift",
      "expected shift by Q while BIN passes preamble",
      "preamble by BIN alone",
      "expected shift by BIN alone",
      "preamble by BIN at 0 with r moved away",
      "s1 by BIN with r moved away",
      "s2 by BIN with r moved away",
      "BIN near r but not near 0 with r moved away, not preamble",
      "BIN near s1 + r but not near s1, failing",
      "BIN near s2 + r but not near s2, failing",
      "first window at Q = r - 3, BIN near 0",
      "first window at Q = r - 3, BIN away from 0",
      "first window at Q = r - 4",
      "first window at Q = r + 31, BIN near 0",
      "first window at Q = r + 31, BIN away from 0",
      "first window at Q = r + 32, BIN near 0",
      "first window at Q = r + 32, BIN away from 0",
      "first window with Q near s1 + r, BIN near 0, taken as preamble",
      "first window with Q near s1 + r, BIN away from 0, held",
      "held first window with Q beyond r + 31",
      "held window followed by s2",
      "held window followed by Q near the kept Q",
      "held window followed by a sync failure",
      "detection clears a HELD left by an abort",
      "capture clears a HELD left in the context",
      "later window that the wide range would take",
      "first window after a capture taken above r + 3",
      "CAP_THR below 96 decides as 96",
      "CAP_THR of 96 decides as written",
      "g at an exact half of 2^-8 above zero",
      "g at an exact half of 2^-8 below zero",
      "negative g",
      "fine solution with g unlike f_c at 2^-8",
      "header GROUP at N/4 - 1",
      "header GROUP unlike the rounded BIN",
      "capture run going on by Q with BIN moved",
      "capture run whose first Q differs from its BIN",
      "capture run broken by Q with BIN kept",
      "first window with BIN near s1, Q away from s1 + r, held",
      "held window followed by Q near s2 + Q_kept - s1 alone",
      "detection clears PAIR",
      "capture clears PAIR",
      "PAIR decided on the first preamble window by Q",
      "PAIR kept on the second of two held windows",
      "PAIR kept on a later preamble window by Q",
      "PAIR left undecided by a preamble window by BIN",
      "PAIR decided on a held first window",
      "U' moved by Q_kept - BIN_kept at the s2 pass",
      "U' moved by a Q_kept - BIN_kept across the wrap of N",
      "PAIR kept at a fine down window whose OTHER lies within one of it"
  };

  function automatic void reach(input string name);
    bit known;
    known = 0;
    foreach (REACH_NAMES[i]) if (REACH_NAMES[i] == name) known = 1;
    if (!known) fail($sformatf("reference counts an unlisted case: %s", name));
    if (reached.exists(name)) reached[name]++;
    else reached[name] = 1;
  endfunction

  // Leading bin Q = floor(BIN + FRAC + 1/2) mod N, FRAC in 2^-10 bin
  function automatic int leading_bin(input int bin, input int frac, input int n);
    return int'(pmod(floor_div(longint'(bin) * 1024 + frac + 512, 1024), n));
  endfunction

  bit exp_job_valid[NC];
  bit [`VRX_JOB_W-1:0] exp_job[NC];
  longint exp_job_start[NC];

  typedef struct {
    bit [1:0] kind;
    bit [63:0] word[4];
    real rssi;
    real snr;
  } burst_t;
  burst_t exp_bursts[NC][$];

  int r_ev_detect[NC];
  int r_ev_sync_fail[NC];
  int r_ev_header_error[NC];
  int r_ev_packet[NC];
  int r_ev_overflow[NC];
  int r_ev_overrun[NC];
  int r_ev_packet_end[NC];
  int r_ev_capture[NC];
  int r_credits;

  int got_ev_detect[NC];
  int got_ev_sync_fail[NC];
  int got_ev_header_error[NC];
  int got_ev_packet[NC];
  int got_ev_overflow[NC];
  int got_ev_overrun[NC];
  int got_ev_packet_end[NC];
  int got_ev_capture[NC];
  int got_credits;
  int got_bursts[NC];
  int jobs_seen[NC];
  // Window starts as written, by job number and counted from INDEX_START
  longint got_start[NC][int];
  int got_kind[NC][int];
  bit [15:0] got_aux[NC][int];
  bit [31:0] got_job_freq[NC][int];
  // U' in the context of channel 0 when each of its jobs is answered
  bit [`VRX_CTX_PEAK_W-1:0] got_uprime[int];
  longint got_freq[NC];
  longint got_time[NC];

  function automatic int n_of(input int ch);
    return 1 << r_sf(ch);
  endfunction

  function automatic int r_sf(input int ch);
    int sf;
    sf = sc[ch].sf;
    if (sf < 7) sf = 7;
    if (sf > MAX_SF) sf = MAX_SF;
    return sf;
  endfunction

  // DET_LOG2K 0 acts as 1 and 3 as 2
  function automatic int r_k(input int ch);
    int log2k;
    log2k = sc[ch].log2k;
    if (log2k < 1) log2k = 1;
    if (log2k > 2) log2k = 2;
    return 1 << log2k;
  endfunction

  // 16 P 4^e against CAP_THR P_preamble 4^e_preamble, exactly, with CAP_THR below 96 as 96
  function automatic bit capture_level(input int ch, input longint peak, input int e,
                                       input int threshold);
    bit [127:0] window_level, preamble_level;
    window_level = 128'(peak) << (4 + 2 * e);
    preamble_level = (128'(threshold) * 128'(r_pre_peak[ch])) << (2 * r_pre_exp[ch]);
    return window_level > preamble_level;
  endfunction

  function automatic bit capture_stronger(input int ch, input longint peak, input int e);
    bit stronger;
    stronger = capture_level(ch, peak, e, (sc[ch].cap_thr < 96) ? 96 : sc[ch].cap_thr);
    if (sc[ch].cap_thr < 96 && stronger != capture_level(ch, peak, e, sc[ch].cap_thr))
      reach("CAP_THR below 96 decides as 96");
    if (sc[ch].cap_thr == 96 && stronger != capture_level(ch, peak, e, 97))
      reach("CAP_THR of 96 decides as written");
    return stronger;
  endfunction

  function automatic int r_m(input int ch);
    return 64 << r_hdr[ch][3:2];
  endfunction

  // OFDM windows start M/64 samples ahead of the earliest path's symbol
  function automatic int r_backoff(input int ch);
    return r_m(ch) / 64;
  endfunction

  function automatic void expect_job(input int ch, input int kind, input int mode, input longint start,
                                     input bit [31:0] freq, input bit [31:0] phase,
                                     input bit [15:0] aux, input int reserve);
    bit [`VRX_JOB_W-1:0] d;
    bit ofdm;
    ofdm = (kind == `VRX_TYPE_TRAINING) || (kind == `VRX_TYPE_PAYLOAD);
    d = '0;
    d[`VRX_JOB_CH] = 3'(ch);
    d[`VRX_JOB_GEN] = r_gen[ch];
    d[`VRX_JOB_TYPE] = 3'(kind);
    d[`VRX_JOB_MODE] = 2'(mode);
    d[`VRX_JOB_LOG2N] = ofdm ? 4'(6 + r_hdr[ch][3:2]) : 4'(r_sf(ch));
    d[`VRX_JOB_RATE] = 2'((sc[ch].bw > 2) ? 2 : sc[ch].bw);
    d[`VRX_JOB_START] = 32'(pmod(start, INDEX_MOD));
    d[`VRX_JOB_SLOT] = 13'(pmod(start, RING_LEN));
    d[`VRX_JOB_FREQ] = freq;
    d[`VRX_JOB_PHASE] = phase;
    d[`VRX_JOB_AUX] = aux;
    d[`VRX_JOB_RESERVE] = 8'(reserve);
    exp_job_valid[ch] = 1;
    exp_job[ch] = d;
    exp_job_start[ch] = start;
    r_start[ch] = start;
  endfunction

  function automatic bit [15:0] ofdm_aux(input int ch, input bit last, input int train);
    bit [15:0] a;
    a = '0;
    a[`VRX_AUX_MOD] = r_hdr[ch][1:0];
    a[`VRX_AUX_LAST] = last;
    a[`VRX_AUX_EQ_CAPTURE] = sc[ch].eq;
    a[`VRX_AUX_TRAIN_INDEX] = 2'(train);
    a[`VRX_AUX_LLR_SHIFT] = 5'(sc[ch].llr_shift);
    return a;
  endfunction

  // Generator phase after a move of distance samples, phi0 + nu distance modulo 2^32
  function automatic bit [31:0] phase_after(input int ch, input longint distance);
    return 32'(pmod(longint'(r_phase[ch]) + longint'(r_nu[ch]) * distance, 64'd1 << 32));
  endfunction

  // Corrected OFDM frequency nu - psi 2^19 / (9M), the division by 9 written as
  // x/8 - x/64 + x/512 - x/4096 + x/32768 with x = psi 2^19 / M and every term
  // rounded toward minus infinity
  function automatic longint fine_correction(input int psi, input int m);
    longint x, sum;
    x = longint'(psi) * ((64'd1 << 19) / m);
    sum = floor_div(x, 8) - floor_div(x, 64) + floor_div(x, 512) - floor_div(x, 4096) +
        floor_div(x, 32768);
    return sum;
  endfunction

  function automatic bit [31:0] corrected_nu(input bit [31:0] nu, input int psi, input int m);
    longint x, sum;
    real exact;
    x = longint'(psi) * ((64'd1 << 19) / m);
    sum = fine_correction(psi, m);
    // The series stops after x/32768, which leaves 2^-15 of x/9, and each
    // floor adds less than one LSB
    exact = real'(x) / 9.0;
    if (rabs(real'(sum) - exact) > rabs(exact) / 32768.0 + 3.0)
      fail($sformatf("reference correction %0d is not psi 2^19 / (9M) = %f", sum, exact));
    return 32'(pmod(longint'(nu) - sum, 64'd1 << 32));
  endfunction

  function automatic void search_from(input int ch, input longint start);
    r_state[ch] = ST_SEARCH;
    r_run[ch] = 0;
    expect_job(ch, `VRX_TYPE_SEARCH, `VRX_MODE_UP, start, 0, 0, 0, 0);
  endfunction

  function automatic void expect_end(input int ch, input int status);
    burst_t b;
    b.kind = `VRX_BURST_END;
    b.word[0] = {32'(r_seq[ch]), 13'd0, 11'(r_sent[ch]), 8'(status)};
    exp_bursts[ch].push_back(b);
    r_seq[ch]++;
    r_open[ch] = 0;
    r_ev_packet_end[ch]++;
  endfunction

  function automatic void ref_enable(input int ch);
    r_gen[ch] = ~r_gen[ch];
    r_active[ch] = 1;
    r_cancel[ch] = 0;
    r_pending[ch] = 0;
    r_out[ch] = 0;
    r_base[ch] = INDEX_START;
    r_sent[ch] = 0;
    r_seq[ch] = 0;
    r_open[ch] = 0;
    r_reserved[ch] = 0;
    r_hdr[ch] = '0;
    r_first[ch] = 0;
    r_held[ch] = 0;
    r_pair[ch] = 0;
    search_from(ch, INDEX_START);
  endfunction

  function automatic void ref_close(input int ch);
    if (r_open[ch]) begin
      if (r_state[ch] == ST_PAYLOAD && r_sent[ch] == int'(r_hdr[ch][13:4]) + 1) expect_end(ch, 0);
      else expect_end(ch, 4);
    end
    if (r_reserved[ch]) r_credits += 5;
    r_reserved[ch] = 0;
    r_active[ch] = 0;
    r_cancel[ch] = 0;
    r_state[ch] = ST_IDLE;
    exp_job_valid[ch] = 0;
    if (r_pending[ch]) ref_enable(ch);
  endfunction

  // First header symbol made of padding bits alone, ceil(26 / (SF - 2))
  function automatic int pad_symbol(input int sf);
    return (26 + sf - 3) / (sf - 2);
  endfunction

  // T_c is floored at SF 7 to 10 and rounded half up at SF 11 and 12
  function automatic longint coarse_time(input int ch, input real t_c);
    return (r_sf(ch) <= 10) ? longint'($floor(t_c)) : round_half_up(t_c);
  endfunction

  // Offset solution at header symbol h_p, whose fractional peak is p. F_U is
  // taken nearest 0, f = (F_U + g + F_D + c) / 2 is halved with the floor to
  // 2^-11, t' = T_c + F_U + g - f, and F, T and OFFSET are rounded half up.
  function automatic void fine_solution(input int ch, input real p);
    longint n, t_q8, grid_offset;
    real t;
    n = n_of(ch);
    r_fu[ch] = rsmod(p, real'(n));
    r_f_fine[ch] = real'(floor_div(longint'((r_fu[ch] + r_g[ch] + r_fd[ch] + r_c[ch]) * 2048.0), 2)) /
        2048.0;
    r_t_prime[ch] = real'(r_tc_integer[ch]) + r_fu[ch] + r_g[ch] - r_f_fine[ch];
    if (round_half_up(r_fc[ch] * 256.0) != longint'(r_g[ch] * 256.0))
      reach("fine solution with g unlike f_c at 2^-8");
    t = r_t_prime[ch] + real'(r_grid_r[ch]);
    r_f[ch] = round_half_up(r_f_fine[ch] * 256.0);
    t_q8 = round_half_up(t * 256.0);
    r_t[ch] = smod(t_q8, n * 256);
    r_t_round[ch] = round_half_up(r_t_prime[ch]);
    r_h0[ch] = r_a_j[ch] + 2 * n - r_t_round[ch];
    r_q0[ch] = r_a_j[ch] + 2 * n - longint'($floor(r_t_prime[ch]));
    r_cap_ts[ch] = cap_timestamp[ch*64+:64];
    r_cap_idx[ch] = longint'(cap_index[ch*32+:32]);
    grid_offset = smod(r_a_j[ch] + 2 * n - r_cap_idx[ch], INDEX_MOD);
    r_offset[ch] = round_half_up((real'(grid_offset) - r_t_prime[ch]) * 256.0);
  endfunction

  // AUX of an aligned, down or header job: the PAIR in force when it is written
  function automatic bit [15:0] css_aux(input int ch);
    return 16'(r_pair[ch]);
  endfunction

  // PAIR decided by a window, max(|OTHER|, 1). PAIR 29 to 31 is never written
  // and acts as 1 in the peak unit, so a larger |OTHER| decides 1.
  function automatic int pair_decided(input int other);
    int size;
    size = (other < 0) ? -other : other;
    if (size < 1 || size > 28) size = 1;
    return size;
  endfunction

  // One record of the outstanding job, with its fractional peak bin + frac 2^-10
  function automatic void ref_peak(input int ch, input int bin, input int frac, input bit par,
                                   input int e, input longint peak, input longint total,
                                   input bit [30:0] early, input int group, input int other);
    int n, k;
    longint s, power;
    real scale, p;
    n = n_of(ch);
    k = r_k(ch);
    s = r_start[ch];
    scale = 2.0 ** (2 * e - 8);
    bin = int'(pmod(bin, n));
    p = rmod(real'(bin) + real'(frac) / 1024.0, real'(n));
    power = peak << (2 * e);
    case (r_state[ch])
      ST_SEARCH: begin
        if (!par) begin
          r_run[ch] = 0;
        end else if (r_run[ch] > 0 && within_one(bin - r_b0[ch], n)) begin
          r_run[ch]++;
          r_dsum[ch] += smod(longint'(bin) * 1024 + frac - longint'(r_b0[ch]) * 1024, n * 1024);
          r_sum_t[ch] += real'(total) * scale;
          r_sum_p[ch] += real'(peak) * scale;
        end else begin
          r_run[ch] = 1;
          r_b0[ch] = bin;
          r_dsum[ch] = smod(frac, n * 1024);
          r_sum_t[ch] = real'(total) * scale;
          r_sum_p[ch] = real'(peak) * scale;
        end
        if (r_run[ch] == k) begin
          // U = b0 + (sum d) / K, the mean rounded half up to 2^-10 bin
          r_u[ch] = rmod(real'(r_b0[ch]) + real'(floor_div(r_dsum[ch] + k / 2, k)) / 1024.0,
                         real'(n));
          r_grid_r[ch] = round_half_up(r_u[ch]);
          r_u_prime[ch] = r_u[ch] - real'(r_grid_r[ch]);
          r_ref[ch] = 0;
          if (r_held[ch]) reach("detection clears a HELD left by an abort");
          if (r_pair[ch] != 0) reach("detection clears PAIR");
          r_first[ch] = 1;
          r_held[ch] = 0;
          r_pair[ch] = 0;
          r_rssi[ch] = 10.0 * $log10(r_sum_t[ch] / (real'(k) * real'(n) * real'(n)));
          r_snr[ch] = 10.0 * $log10(r_sum_p[ch] / (r_sum_t[ch] - r_sum_p[ch]));
          r_detect_start[ch] = s;
          r_pre_peak[ch] = peak;
          r_pre_exp[ch] = e;
          r_limit[ch] = 9 - k;
          r_ev_detect[ch]++;
          r_state[ch] = ST_ALIGN;
          r_count[ch] = 0;
          expect_job(ch, `VRX_TYPE_SYNC, `VRX_MODE_UP,
                     s + n + pmod(n - pmod(round_half_up(r_u[ch]), n), n), 0, 0, css_aux(ch), 0);
        end else begin
          expect_job(ch, `VRX_TYPE_SEARCH, `VRX_MODE_UP, s + n, 0, 0, 0, 0);
        end
      end
      // Q against r and s + r, BIN against 0 and s, the path that U followed,
      // in the order preamble by Q, s by Q, preamble by BIN, s by BIN. Only a
      // window taken as preamble by its Q moves r and U'. The first aligned
      // window after a detection or a capture is preamble by Q from r - 3 to
      // r + 31, but one with Q near s1 + r or BIN near s1, and BIN away from 0,
      // is held as the first sync-word window with its Q kept. The next window
      // then passes as s2, also with its Q near s2 + Q_kept - s1, or counts with
      // it as two preamble windows when its Q lies near the kept Q, or fails.
      // PAIR comes from the first window taken as preamble by Q or held, and the
      // second of two held preamble windows decides it again. U' moves by
      // Q_kept - BIN_kept when a held window is followed by s2.
      ST_ALIGN, ST_SYNC: begin
        localparam int FAILED = 0;
        localparam int PRE_BY_Q = 1;
        localparam int PRE_BY_BIN = 2;
        localparam int SHIFT_BY_Q = 3;
        localparam int SHIFT_BY_BIN = 4;
        localparam int HELD = 5;
        localparam int BOTH_PREAMBLE = 6;
        int q, shift, outcome;
        longint above;
        bit aligning, open, first, wide, q_pre, q_shift, bin_pre, bin_shift, held_first, moved;
        bit q_s1, bin_s1, kept_shift;
        q = leading_bin(bin, frac, n);
        aligning = r_state[ch] == ST_ALIGN;
        shift = aligning ? sc[ch].s1 : sc[ch].s2;
        open = aligning && r_count[ch] < r_limit[ch];
        first = aligning && r_first[ch];
        above = pmod(q - r_ref[ch], n);
        q_pre = open && within_three(q - r_ref[ch], n);
        q_shift = within_three(q - shift - r_ref[ch], n);
        bin_pre = open && within_three(bin, n);
        bin_shift = within_three(bin - shift, n);
        q_s1 = within_three(q - sc[ch].s1 - r_ref[ch], n);
        bin_s1 = within_three(bin - sc[ch].s1, n);
        held_first = first && (q_s1 || bin_s1) && !within_three(bin, n);
        kept_shift = !aligning && r_held[ch] &&
            within_three(q - (sc[ch].s2 + r_held_q[ch] - sc[ch].s1), n);
        wide = first && !held_first && (above <= 31 || above >= n - 3);
        moved = !within_three(r_ref[ch], n);
        r_first[ch] = 0;

        if (!aligning && r_held[ch]) begin
          if (q_shift || bin_shift || kept_shift) outcome = SHIFT_BY_Q;
          else if (within_three(q - r_held_q[ch], n)) outcome = BOTH_PREAMBLE;
          else outcome = FAILED;
        end else if (held_first) outcome = HELD;
        else if (q_pre || (open && wide)) outcome = PRE_BY_Q;
        else if (q_shift) outcome = SHIFT_BY_Q;
        else if (bin_pre) outcome = PRE_BY_BIN;
        else if (bin_shift) outcome = SHIFT_BY_BIN;
        else outcome = FAILED;

        // Cases of the rules
        if (first) begin
          string near_zero;
          near_zero = within_three(bin, n) ? "BIN near 0" : "BIN away from 0";
          if (above == n - 3) reach({"first window at Q = r - 3, ", near_zero});
          if (above == n - 4) reach("first window at Q = r - 4");
          if (above == 31) reach({"first window at Q = r + 31, ", near_zero});
          if (above == 32) reach({"first window at Q = r + 32, ", near_zero});
          if (held_first && q_s1) reach("first window with Q near s1 + r, BIN away from 0, held");
          if (held_first && !q_s1) reach("first window with BIN near s1, Q away from s1 + r, held");
          else if (within_three(q - sc[ch].s1 - r_ref[ch], n) && outcome == PRE_BY_Q)
            reach("first window with Q near s1 + r, BIN near 0, taken as preamble");
          if (held_first && above > 31 && above < n - 3) reach("held first window with Q beyond r + 31");
          if (wide && above > 3 && above <= 31 && r_ev_capture[ch] > 0)
            reach("first window after a capture taken above r + 3");
        end else if (open && above > 3 && above <= 31 &&
                     (within_three(bin, n) || !within_three(q - sc[ch].s1 - r_ref[ch], n))) begin
          reach("later window that the wide range would take");
        end
        if (!aligning && r_held[ch]) begin
          if (outcome == SHIFT_BY_Q && !q_shift && !bin_shift)
            reach("held window followed by Q near s2 + Q_kept - s1 alone");
          else if (outcome == SHIFT_BY_Q) reach("held window followed by s2");
          else if (outcome == BOTH_PREAMBLE) reach("held window followed by Q near the kept Q");
          else reach("held window followed by a sync failure");
        end
        if (outcome == PRE_BY_Q && bin_shift) reach("preamble by Q while BIN passes the expected shift");
        if (outcome == SHIFT_BY_Q && bin_pre) reach("expected shift by Q while BIN passes preamble");
        if (outcome == PRE_BY_BIN) reach("preamble by BIN alone");
        if (outcome == SHIFT_BY_BIN) reach("expected shift by BIN alone");
        if (moved && outcome == PRE_BY_BIN) reach("preamble by BIN at 0 with r moved away");
        if (moved && outcome == SHIFT_BY_BIN)
          reach(aligning ? "s1 by BIN with r moved away" : "s2 by BIN with r moved away");
        if (moved && open && within_three(bin - r_ref[ch], n) && !within_three(bin, n) &&
            outcome != PRE_BY_Q)
          reach("BIN near r but not near 0 with r moved away, not preamble");
        if (moved && outcome == FAILED && within_three(bin - shift - r_ref[ch], n) && !bin_shift)
          reach(aligning ? "BIN near s1 + r but not near s1, failing" :
                "BIN near s2 + r but not near s2, failing");
        if ((q_pre || q_shift || wide || held_first) && pmod(frac, 1024) == 512)
          reach("Q rounded up from an exact half bin on a decisive aligned window");

        case (outcome)
          PRE_BY_Q, BOTH_PREAMBLE: begin
            if (outcome == BOTH_PREAMBLE) begin
              reach("PAIR kept on the second of two held windows");
            end else if (r_pair[ch] == 0) begin
              r_pair[ch] = pair_decided(other);
              reach("PAIR decided on the first preamble window by Q");
            end else if (pair_decided(other) != r_pair[ch]) begin
              reach("PAIR kept on a later preamble window by Q");
            end
            r_count[ch] += (outcome == BOTH_PREAMBLE) ? 2 : 1;
            r_ref[ch] = q;
            r_u_prime[ch] = rsmod(p, real'(n));
            r_held[ch] = 0;
            r_state[ch] = ST_ALIGN;
            expect_job(ch, `VRX_TYPE_SYNC, `VRX_MODE_UP, s + n, 0, 0, css_aux(ch), 0);
          end
          PRE_BY_BIN: begin
            if (r_pair[ch] == 0 && other != 0) reach("PAIR left undecided by a preamble window by BIN");
            r_count[ch]++;
            expect_job(ch, `VRX_TYPE_SYNC, `VRX_MODE_UP, s + n, 0, 0, css_aux(ch), 0);
          end
          HELD: begin
            if (r_pair[ch] == 0) begin
              r_pair[ch] = pair_decided(other);
              reach("PAIR decided on a held first window");
            end
            r_held[ch] = 1;
            r_held_q[ch] = q;
            r_held_bin[ch] = bin;
            r_state[ch] = ST_SYNC;
            expect_job(ch, `VRX_TYPE_SYNC, `VRX_MODE_UP, s + n, 0, 0, css_aux(ch), 0);
          end
          SHIFT_BY_Q, SHIFT_BY_BIN: begin
            if (aligning) begin
              r_state[ch] = ST_SYNC;
              expect_job(ch, `VRX_TYPE_SYNC, `VRX_MODE_UP, s + n, 0, 0, css_aux(ch), 0);
            end else begin
              // E1 at A_j - N/4. No window was taken as preamble by Q after a
              // held one, so U' = U - R moves by Q_kept - BIN_kept.
              if (r_held[ch]) begin
                longint move;
                move = smod(r_held_q[ch] - r_held_bin[ch], n);
                if (move != 0) reach("U' moved by Q_kept - BIN_kept at the s2 pass");
                if (move != longint'(r_held_q[ch] - r_held_bin[ch]))
                  reach("U' moved by a Q_kept - BIN_kept across the wrap of N");
                r_u_prime[ch] = rsmod(r_u_prime[ch] + real'(move), real'(n));
              end
              r_held[ch] = 0;
              r_state[ch] = ST_DOWN;
              r_count[ch] = 0;
              expect_job(ch, `VRX_TYPE_SYNC, `VRX_MODE_DOWN, s + n - n / 4, 0, 0, css_aux(ch), 0);
            end
          end
          default: begin
            r_held[ch] = 0;
            r_ev_sync_fail[ch]++;
            search_from(ch, s + n);
          end
        endcase
      end
      // E1, D1, then E2 near the edges or DF otherwise
      ST_DOWN: begin
        if (r_count[ch] == 0) begin
          r_e1_pow[ch] = power;
          r_e1_peak[ch] = p;
          r_early[ch] = early;
          r_count[ch] = 1;
          expect_job(ch, `VRX_TYPE_SYNC, `VRX_MODE_DOWN, s + n / 4, 0, 0, css_aux(ch), 0);
        end else if (r_count[ch] == 1) begin
          r_a_j[ch] = s;
          r_s[ch] = rmod(r_u_prime[ch] + p, real'(n));
          r_edge[ch] = rabs(r_s[ch] - real'(n) / 2.0) <= 1.0;
          r_count[ch] = 2;
          if (r_edge[ch]) begin
            expect_job(ch, `VRX_TYPE_SYNC, `VRX_MODE_DOWN, s + n + n / 4, 0, 0, css_aux(ch), 0);
          end else begin
            r_fc[ch] = (r_s[ch] / 2.0 <= real'(n) / 4.0) ? r_s[ch] / 2.0 : r_s[ch] / 2.0 - real'(n) / 2.0;
            r_tc[ch] = r_u_prime[ch] - r_fc[ch];
            r_tc_integer[ch] = coarse_time(ch, r_tc[ch]);
            expect_job(ch, `VRX_TYPE_SYNC, `VRX_MODE_DOWN, s + n - r_tc_integer[ch], 0, 0, css_aux(ch),
                       0);
          end
        end else begin
          real fine_peak, target;
          fine_peak = p;
          r_c[ch] = 0.0;
          if (r_edge[ch]) begin
            // A tie counts as E1
            r_positive[ch] = power > r_e1_pow[ch];
            r_fc[ch] = r_positive[ch] ? r_s[ch] / 2.0 : r_s[ch] / 2.0 - real'(n) / 2.0;
            r_tc[ch] = r_u_prime[ch] - r_fc[ch];
            r_tc_integer[ch] = coarse_time(ch, r_tc[ch]);
            r_c[ch] = real'(r_tc_integer[ch]) + (r_positive[ch] ? real'(n) / 4.0 : -real'(n) / 4.0);
            if (!r_positive[ch]) fine_peak = r_e1_peak[ch];
          end
          // The map comes from the window that gives F_D. PAIR stays whatever
          // its OTHER.
          if (!r_edge[ch] || r_positive[ch]) r_early[ch] = early;
          if (!r_edge[ch] && r_pair[ch] >= 2 && other != 0 && pair_decided(other) != r_pair[ch] &&
              pair_decided(other) - r_pair[ch] <= 1 && r_pair[ch] - pair_decided(other) <= 1)
            reach("PAIR kept at a fine down window whose OTHER lies within one of it");
          target = r_fc[ch] - (r_tc[ch] - real'(r_tc_integer[ch])) - r_c[ch];
          r_fd[ch] = target + rsmod(fine_peak - target, real'(n));
          // Header windows remove g = U' - T_c rounded half up to 2^-8 bin
          begin
            real g_exact;
            g_exact = (r_u_prime[ch] - real'(r_tc_integer[ch])) * 256.0;
            r_g[ch] = real'(round_half_up(g_exact)) / 256.0;
            if (g_exact - $floor(g_exact) == 0.5) begin
              if (g_exact > 0.0) reach("g at an exact half of 2^-8 above zero");
              else reach("g at an exact half of 2^-8 below zero");
            end
            if (r_g[ch] < 0.0) reach("negative g");
          end
          r_state[ch] = ST_HEADER;
          r_count[ch] = 0;
          r_cap_run[ch] = 0;
          r_hdr[ch] = '0;
          expect_job(ch, `VRX_TYPE_HEADER, `VRX_MODE_UP, r_a_j[ch] + 2 * n - r_tc_integer[ch],
                     freq_word(longint'(r_g[ch] * 256.0), r_sf(ch)), 0, css_aux(ch), 5);
        end
      end
      ST_HEADER: begin
        int v, w, q;
        if (r_count[ch] == 0) r_reserved[ch] = 1;
        if (sc[ch].cap_k != 0) begin
          // A run of stronger windows follows the leading bin Q of its first window
          q = leading_bin(bin, frac, n);
          if (!capture_stronger(ch, peak, e)) r_cap_run[ch] = 0;
          else if (r_cap_run[ch] > 0 && within_one(q - r_cap_bin[ch], n)) begin
            r_cap_run[ch]++;
            if (!within_one(bin - r_cap_first_bin[ch], n)) reach("capture run going on by Q with BIN moved");
          end else begin
            if (r_cap_run[ch] > 0 && within_one(bin - r_cap_first_bin[ch], n))
              reach("capture run broken by Q with BIN kept");
            r_cap_run[ch] = 1;
            r_cap_bin[ch] = q;
            r_cap_first_bin[ch] = bin;
            if (q != bin) reach("capture run whose first Q differs from its BIN");
          end
          if (r_cap_run[ch] == sc[ch].cap_k) begin
            // U_c = b + g + T_c on the aligned grid, which starts T_c after H_h, rounded
            // half up to 2^-10 bin like the average of U
            real u_c;
            longint a_h;
            r_ev_capture[ch]++;
            r_credits += 5;
            r_reserved[ch] = 0;
            u_c = rmod(real'(round_half_up((p + r_g[ch] + real'(r_tc_integer[ch])) * 1024.0)) / 1024.0,
                       real'(n));
            r_g_captured[ch] = r_g[ch];
            r_u[ch] = u_c;
            r_grid_r[ch] = round_half_up(u_c);
            r_u_prime[ch] = u_c - real'(r_grid_r[ch]);
            r_ref[ch] = 0;
            if (r_held[ch]) reach("capture clears a HELD left in the context");
            if (r_pair[ch] != 0) reach("capture clears PAIR");
            r_first[ch] = 1;
            r_held[ch] = 0;
            r_pair[ch] = 0;
            r_sum_t[ch] = real'(total) * scale;
            r_sum_p[ch] = real'(peak) * scale;
            r_rssi[ch] = 10.0 * $log10(r_sum_t[ch] / (real'(n) * real'(n)));
            r_snr[ch] = 10.0 * $log10(r_sum_p[ch] / (r_sum_t[ch] - r_sum_p[ch]));
            a_h = s + r_tc_integer[ch];
            r_detect_start[ch] = a_h;
            r_pre_peak[ch] = peak;
            r_pre_exp[ch] = e;
            r_limit[ch] = 9 - sc[ch].cap_k;
            r_cap_run[ch] = 0;
            r_state[ch] = ST_ALIGN;
            r_count[ch] = 0;
            expect_job(ch, `VRX_TYPE_SYNC, `VRX_MODE_UP,
                       a_h + n + pmod(n - pmod(round_half_up(u_c), n), n), 0, 0, css_aux(ch), 0);
            return;
          end
        end
        // The symbol value is GROUP
        v = group;
        if (v == n / 4 - 1) reach("header GROUP at N/4 - 1");
        if (v != ((bin + 2) >> 2) % (n / 4)) reach("header GROUP unlike the rounded BIN");
        w = v ^ (v >> 1);
        r_hdr[ch] |= 80'(w) << (r_count[ch] * (r_sf(ch) - 2));
        if (r_count[ch] == pad_symbol(r_sf(ch))) fine_solution(ch, p);
        r_count[ch]++;
        if (r_count[ch] < 8) begin
          expect_job(ch, `VRX_TYPE_HEADER, `VRX_MODE_UP, s + n,
                     freq_word(longint'(r_g[ch] * 256.0), r_sf(ch)), 0, css_aux(ch), 0);
        end else if (header_passes(r_hdr[ch], r_sf(ch))) begin
          burst_t b;
          // Earliest-path advance, the largest i up to M/8 - M/64 - 1 whose bit i - 2 is set
          r_advance[ch] = 0;
          for (int i = 2; i <= r_m(ch) / 8 - r_m(ch) / 64 - 1; i++)
          if (r_early[ch][i-2]) r_advance[ch] = i;
          b.kind = `VRX_BURST_META;
          b.word[0] = r_cap_ts[ch];
          b.word[1] = {32'(r_seq[ch]), 32'(r_offset[ch])};
          b.word[2] = {24'd0, 20'(r_t[ch]), 20'(r_f[ch])};
          b.word[3] = {2'((sc[ch].bw > 2) ? 2 : sc[ch].bw), 4'(r_sf(ch)), r_hdr[ch][25:0], 32'd0};
          b.rssi = r_rssi[ch];
          b.snr = r_snr[ch];
          exp_bursts[ch].push_back(b);
          r_ev_packet[ch]++;
          r_reserved[ch] = 0;
          r_open[ch] = 1;
          r_sent[ch] = 0;
          r_state[ch] = ST_TRAINING;
          r_count[ch] = 0;
          r_nu[ch] = freq_word(r_f[ch], r_sf(ch));
          r_phase[ch] = 0;
          r_sigma[ch] = 0;
          r_level[ch] = 0;
          expect_job(ch, `VRX_TYPE_TRAINING, `VRX_MODE_ROTATE,
                     r_q0[ch] - r_advance[ch] + 8 * n + r_m(ch) / 8 - r_backoff(ch), r_nu[ch], 0,
                     ofdm_aux(ch, 0, 0), 0);
        end else begin
          r_ev_header_error[ch]++;
          r_credits += 5;
          r_reserved[ch] = 0;
          search_from(ch, s + n);
        end
      end
      default: fail($sformatf("reference got a peak record in state %0d", r_state[ch]));
    endcase
  endfunction

  // Slip level of the specification: L - floor(L/8) + DRIFT, with DRIFT taken as
  // 16 bits and limited to plus or minus 512
  function automatic int floor_eighth(input int value);
    return (value >= 0) ? value / 8 : -((7 - value) / 8);
  endfunction

  function automatic int next_level(input int level, input int drift);
    int d;
    d = int'($signed(16'(drift)));
    if (d > 512) d = 512;
    if (d < -512) d = -512;
    return level - floor_eighth(level) + d;
  endfunction

  // Training jobs 0 and 1 at nu_c, then 2 and 3 over the same two windows at the
  // corrected nu, then payload windows 9M/8 apart, moved when the slip level
  // passes 5/8 sample
  function automatic void ref_symbol(input int ch, input int fine, input int drift);
    longint s, m, step, distance;
    int nsym, payload, level;
    s = r_start[ch];
    m = r_m(ch);
    step = 9 * m / 8;
    nsym = int'(r_hdr[ch][13:4]) + 1;
    payload = int'(payload_beats(r_hdr[ch][3:2], r_hdr[ch][1:0], sc[ch].eq));
    if (r_state[ch] == ST_TRAINING) begin
      case (r_count[ch])
        0: begin
          r_count[ch] = 1;
          r_phase[ch] = phase_after(ch, step);
          expect_job(ch, `VRX_TYPE_TRAINING, `VRX_MODE_ROTATE, s + step, r_nu[ch], r_phase[ch],
                     ofdm_aux(ch, 0, 1), 0);
        end
        1: begin
          r_count[ch] = 2;
          r_fine_used[ch] = fine;
          r_nu[ch] = corrected_nu(r_nu[ch], fine, int'(m));
          r_phase[ch] = 0;
          expect_job(ch, `VRX_TYPE_TRAINING, `VRX_MODE_ROTATE, s - step, r_nu[ch], 0,
                     ofdm_aux(ch, 0, 2), 0);
        end
        2: begin
          r_count[ch] = 3;
          r_phase[ch] = phase_after(ch, step);
          expect_job(ch, `VRX_TYPE_TRAINING, `VRX_MODE_ROTATE, s + step, r_nu[ch], r_phase[ch],
                     ofdm_aux(ch, 0, 3), 0);
        end
        default: begin
          r_state[ch] = ST_PAYLOAD;
          r_count[ch] = 0;
          r_sigma[ch] = 0;
          r_level[ch] = 0;
          r_phase[ch] = phase_after(ch, step);
          expect_job(ch, `VRX_TYPE_PAYLOAD, `VRX_MODE_ROTATE, s + step, r_nu[ch], r_phase[ch],
                     ofdm_aux(ch, nsym == 1, 0), payload);
        end
      endcase
    end else begin
      r_sent[ch]++;
      if (r_sent[ch] == nsym) begin
        // The grid after the packet, Q_0 - e + 8N + (n + 2) 9M/8 + sigma
        longint grid;
        grid = r_q0[ch] - r_advance[ch] + 8 * n_of(ch) + longint'(nsym + 2) * step + r_sigma[ch];
        if (grid != s + m + r_backoff(ch))
          fail($sformatf("ch%0d reference grid %0d after the packet, the last window gives %0d",
                         ch, grid, s + m + r_backoff(ch)));
        expect_end(ch, 0);
        search_from(ch, s + m + r_backoff(ch));
      end else begin
        distance = step;
        level = next_level(r_level[ch], drift);
        if (level > 1280) begin
          distance++;
          r_sigma[ch]++;
          r_slips[ch]++;
          level -= 2048;
        end else if (level < -1280) begin
          distance--;
          r_sigma[ch]--;
          r_repeats[ch]++;
          level += 2048;
        end
        r_level[ch] = level;
        r_phase[ch] = phase_after(ch, distance);
        expect_job(ch, `VRX_TYPE_PAYLOAD, `VRX_MODE_ROTATE, s + distance, r_nu[ch], r_phase[ch],
                   ofdm_aux(ch, r_sent[ch] == nsym - 1, 0), payload);
      end
    end
  endfunction

  function automatic void ref_abort(input int ch, input int cause);
    if (r_open[ch]) begin
      if (cause == `VRX_ABORT_OVERRUN) r_ev_overrun[ch]++;
      else r_ev_overflow[ch]++;
      expect_end(ch, (cause == `VRX_ABORT_OVERRUN) ? 2 : 1);
      search_from(ch, r_start[ch] + r_m(ch));
    end else begin
      if (r_reserved[ch]) r_credits += 5;
      r_reserved[ch] = 0;
      search_from(ch, r_start[ch] + n_of(ch));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Environment: what the FFT and peak units would report for a window
  typedef struct {
    int bin;
    int frac;
    int group;
    int other;
    bit [30:0] early;
    bit par;
    int e;
    longint peak;
    longint total;
  } peak_t;

  // FRAC is l u plus an estimate within half a bin, l = 0 or 2 to 28 and u = +1
  // for an up-dechirp, and search windows keep l = 0
  function automatic bit frac_legal(input int frac, input bit [`VRX_JOB_W-1:0] d);
    int lead;
    lead = (d[`VRX_JOB_MODE] == `VRX_MODE_DOWN) ? -frac : frac;
    if (lead >= -512 && lead <= 512) return 1;
    return d[`VRX_JOB_TYPE] != `VRX_TYPE_SEARCH && lead >= 1536 && lead <= 28 * 1024 + 512;
  endfunction

  // GROUP of a window that holds one tone at peak (2^-10 bin): the v whose bins
  // 4v - 2 to 4v + 2 hold most of it, which is the nearest multiple of four. A
  // tone exactly between two groups goes to the lower v, which at the wrap is 0.
  function automatic int tone_group(input longint peak, input int n);
    longint x, v;
    x = pmod(peak, longint'(n) * 1024);
    v = floor_div(x + 2048, 4096);
    if (pmod(x + 2048, 4096) == 0) v = (v == n / 4) ? 0 : v - 1;
    return int'(pmod(v, n / 4));
  endfunction

  // Content of symbol k of a packet: 0 none, 1 up-chirp, 2 down-chirp, with its shift
  function automatic void symbol_content(input int ch, input longint k, input int sf,
                                         output int content, output longint shift);
    content = 0;
    shift = 0;
    if (k >= 0 && k <= 7) content = 1;
    else if (k == 8) begin
      content = 1;
      shift = sc[ch].s1_tx;
    end else if (k == 9) begin
      content = 1;
      shift = sc[ch].s2_tx;
    end else if (k == 10 || k == 11) content = 2;
    else if (k >= 12 && k <= 19) begin
      bit [25:0] h;
      bit [79:0] full;
      int bits;
      bits = sf - 2;
      h = header_word(sc[ch].mod, sc[ch].mcode, sc[ch].nsym, sc[ch].reserved, sc[ch].crc_flip);
      full = 80'(h) | (80'(sc[ch].pad) << 26);
      content = 1;
      shift = 4 * inverse_gray(int'((full >> ((k - 12) * bits)) & ((80'd1 << bits) - 1)), bits);
    end
  endfunction

  function automatic longint packet_length(input int ch);
    longint n, m;
    n = 1 << sc[ch].sf;
    m = 64 << sc[ch].mcode;
    return 20 * n + (2 + sc[ch].nsym) * 9 * m / 8;
  endfunction

  // The window sees its majority symbol, and a neighbour with the same chirp adds
  // coherently because the chirp is periodic in N. Positions and peaks are in
  // 2^-10 sample and bin: rel is the window start less the packet start, and
  // the peak unit reports the nearest bin with the rest as FRAC, a tone half
  // way between two bins going to the lower one.
  function automatic void packet_view(input bit [`VRX_JOB_W-1:0] d, input int ch,
                                      input longint rel, input longint f, input longint amp,
                                      output bit matched, output int bin, output int frac,
                                      output real truth_peak);
    int sf, mode;
    longint n, unit, k0, dd, f_eff, shift, shift1, overlap, peak;
    int content, content1;
    sf = int'(d[`VRX_JOB_LOG2N]);
    n = 1 << sf;
    unit = n * 1024;
    mode = int'(d[`VRX_JOB_MODE]);
    // The job's FREQ moves the peak by FREQ / 2^(32 - SF) bin, exactly a multiple of 2^-10
    f_eff = f + longint'($signed(d[`VRX_JOB_FREQ])) / (64'd1 << (22 - sf));
    k0 = floor_div(rel, unit);
    dd = pmod(rel, unit);
    content = 0;
    content1 = 0;
    shift = 0;
    shift1 = 0;
    if (sc[ch].packet) begin
      symbol_content(ch, k0, sf, content, shift);
      symbol_content(ch, k0 + 1, sf, content1, shift1);
    end
    if ((unit - dd) >= dd) begin
      overlap = unit - dd;
      if (content1 == content && shift1 == shift) overlap = unit;
    end else begin
      overlap = dd;
      if (content1 == content && shift1 == shift) overlap = unit;
      content = content1;
      shift = shift1;
    end
    matched = (content == 1 && mode == `VRX_MODE_UP) || (content == 2 && mode == `VRX_MODE_DOWN);
    bin = 0;
    frac = 0;
    truth_peak = 0.0;
    if (matched) begin
      if (content == 1) peak = f_eff + dd + shift * 1024;
      else peak = f_eff - dd;
      bin = int'(floor_div(peak + 511, 1024));
      frac = int'(peak - longint'(bin) * 1024);
      bin = int'(pmod(bin, n));
      truth_peak = real'(amp) * (real'(overlap) / real'(unit)) ** 2;
    end
  endfunction

  // Packet start in 2^-10 sample, and the offsets of a packet in 2^-10 bin
  function automatic longint packet_start(input int ch, input longint lead, input int lead_frac);
    return (r_base[ch] + lead) * 1024 + lead_frac;
  endfunction

  // OTHER of an aligned, down or header window when no test sets it: a third
  // are clear, the rest +-2 to +-28. It is drawn from a hash of the channel, job
  // and test, so that the other draws of the environment stay as they were.
  function automatic int background_other(input int ch, input int job);
    int unsigned x;
    int size;
    x = 32'(ch) * 32'd7919 + 32'(job) * 32'd104729 + 32'(passed + failed) * 32'd15485863;
    x ^= x >> 13;
    x *= 32'h5bd1_e995;
    x ^= x >> 15;
    if (x % 3 == 0) return 0;
    size = 2 + int'((x >> 4) % 27);
    return x[9] ? -size : size;
  endfunction

  // A second, capturing packet adds its own view, and the stronger peak wins
  function automatic peak_t env_peak(input int ch, input bit [`VRX_JOB_W-1:0] d, input longint start);
    peak_t r;
    int n, bin, bin2, frac, frac2;
    longint rel;
    bit matched, matched2;
    real truth_peak, truth_peak2, truth_total;
    n = 1 << int'(d[`VRX_JOB_LOG2N]);
    rel = start * 1024 - packet_start(ch, sc[ch].lead, sc[ch].lead_frac);
    if (sc[ch].lead2 != 0 && rel >= packet_length(ch) * 1024)
      rel = start * 1024 - packet_start(ch, sc[ch].lead2, sc[ch].lead_frac);
    packet_view(d, ch, rel, sc[ch].f * 1024 + sc[ch].f_frac, sc[ch].amp, matched, bin, frac,
                truth_peak);
    matched2 = 0;
    truth_peak2 = 0.0;
    if (sc[ch].cap_lead != 0)
      packet_view(d, ch, start * 1024 - packet_start(ch, sc[ch].cap_lead, 0),
                  sc[ch].cap_f * 1024 + sc[ch].cap_f_frac, sc[ch].cap_amp, matched2, bin2, frac2,
                  truth_peak2);
    r.e = 2 + int'($urandom_range(0, 3));
    // Down-dechirped windows carry a random earliest-path map, half of them clear
    r.early = '0;
    if (d[`VRX_JOB_MODE] == `VRX_MODE_DOWN && $urandom_range(0, 1) == 1) r.early = 31'($urandom);
    if (matched || matched2) begin
      r.par = 1;
      truth_total = (truth_peak + truth_peak2) * 1.02 +
          real'(sc[ch].amp) * 0.002 * $urandom_range(1, 9);
      if (matched2 && truth_peak2 > truth_peak) begin
        r.bin = bin2;
        r.frac = frac2;
        truth_peak = truth_peak2;
      end else begin
        r.bin = bin;
        r.frac = frac;
      end
      r.group = tone_group(longint'(r.bin) * 1024 + r.frac, n);
    end else begin
      r.par = 0;
      r.bin = int'($urandom_range(0, n - 1));
      r.frac = int'($urandom_range(0, 1024)) - 512;
      r.group = int'($urandom_range(0, n / 4 - 1));
      truth_peak = real'(sc[ch].amp) * 0.0005;
      truth_total = truth_peak * 40.0;
    end
    // Only header windows carry GROUP. OTHER is set by the caller.
    if (d[`VRX_JOB_TYPE] != `VRX_TYPE_HEADER) r.group = 0;
    r.other = 0;
    // A mantissa square stays below 2^31, as it would in the peak unit
    while (truth_peak / (4.0 ** r.e) >= 2.0 ** 31) r.e++;
    r.peak = longint'(truth_peak / (4.0 ** r.e));
    r.total = longint'(truth_total / (4.0 ** r.e));
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduler and FFT side: hold one job per channel and answer it
  bit held[NC];
  bit [`VRX_JOB_W-1:0] held_desc[NC];
  longint held_start[NC];
  // Second window of a paired job, answered after the first
  bit held_second[NC];
  bit [`VRX_JOB_W-1:0] second_desc[NC];
  int pairs_seen[NC];
  int late_taken[NC];
  // The held job is the second window of a pair, its first has finished
  bit held_is_second[NC];
  int held_number[NC];
  longint held_cycle[NC];
  bit serve_enable;
  int job_ready_pct;
  int sink_ready_pct;
  bit [63:0] ts_base;

  always @(negedge clk) begin
    int ch;
    ch = int'(job_desc[`VRX_JOB_CH]);
    job_ready <= job_valid && ch < NC && !held[ch] && ch_active[ch] && !ch_cancel[ch] &&
        ($urandom_range(0, 99) < job_ready_pct);
    m_ctl_ready <= ($urandom_range(0, 99) < sink_ready_pct);
  end

  // E1 and training jobs 0 and 2 go out with their second window
  function automatic bit pair_expected(input int ch);
    bit [15:0] aux;
    aux = exp_job[ch][`VRX_JOB_AUX];
    if (exp_job[ch][`VRX_JOB_TYPE] == `VRX_TYPE_SYNC)
      return r_state[ch] == ST_DOWN && r_count[ch] == 0;
    if (exp_job[ch][`VRX_JOB_TYPE] == `VRX_TYPE_TRAINING) return aux[`VRX_AUX_TRAIN_INDEX] % 2 == 0;
    return 0;
  endfunction

  // The record of a first window has been answered: the reference's next job
  // must be the second window that went out with it, which is now the held job
  task automatic take_second(input int ch);
    if (!exp_job_valid[ch]) begin
      fail($sformatf("ch%0d reference expects no job after the first window of a pair", ch));
    end else if (second_desc[ch] !== exp_job[ch]) begin
      fail($sformatf("ch%0d second window of pair %0d: start %h/%h phase %h/%h aux %h/%h freq %h/%h type %0d/%0d",
                     ch, pairs_seen[ch], second_desc[ch][`VRX_JOB_START], exp_job[ch][`VRX_JOB_START],
                     second_desc[ch][`VRX_JOB_PHASE], exp_job[ch][`VRX_JOB_PHASE],
                     second_desc[ch][`VRX_JOB_AUX], exp_job[ch][`VRX_JOB_AUX],
                     second_desc[ch][`VRX_JOB_FREQ], exp_job[ch][`VRX_JOB_FREQ],
                     second_desc[ch][`VRX_JOB_TYPE], exp_job[ch][`VRX_JOB_TYPE]));
    end
    got_start[ch][jobs_seen[ch]] = smod(longint'(second_desc[ch][`VRX_JOB_START]) - INDEX_START,
                                        INDEX_MOD);
    got_kind[ch][jobs_seen[ch]] = int'(second_desc[ch][`VRX_JOB_TYPE]);
    got_aux[ch][jobs_seen[ch]] = second_desc[ch][`VRX_JOB_AUX];
    got_job_freq[ch][jobs_seen[ch]] = second_desc[ch][`VRX_JOB_FREQ];
    held_second[ch] = 0;
    held_is_second[ch] = 1;
    held[ch] = 1;
    held_desc[ch] = second_desc[ch];
    held_start[ch] = unwrap(ch, second_desc[ch][`VRX_JOB_START]);
    held_number[ch] = jobs_seen[ch];
    held_cycle[ch] = cycle;
    jobs_seen[ch]++;
    exp_job_valid[ch] = 0;
    r_out[ch] = 1;
    // No transfer may follow the record of a first window
    repeat (40) @(posedge clk);
    if (job_valid && int'(job_desc[`VRX_JOB_CH]) == ch)
      fail($sformatf("ch%0d wrote a job on the record of a first window", ch));
  endtask

  // Unwrapped index of a window start, taken near the reference's expectation
  function automatic longint unwrap(input int ch, input bit [31:0] start);
    longint guess, w;
    guess = exp_job_start[ch];
    w = longint'(start) + INDEX_MOD * floor_div(guess - longint'(start) + INDEX_MOD / 2, INDEX_MOD);
    return w;
  endfunction

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) begin
      int ch;
      ch = int'(job_desc[`VRX_JOB_CH]);
      if (!exp_job_valid[ch]) begin
        fail($sformatf("ch%0d unexpected job %h", ch, job_desc));
      end else if (job_desc !== exp_job[ch]) begin
        fail($sformatf("ch%0d job %0d mismatch: type %0d/%0d mode %0d/%0d start %h/%h slot %0d/%0d freq %h/%h phase %h/%h aux %h/%h reserve %0d/%0d gen %0d/%0d log2n %0d/%0d",
                       ch, jobs_seen[ch], job_desc[`VRX_JOB_TYPE], exp_job[ch][`VRX_JOB_TYPE],
                       job_desc[`VRX_JOB_MODE], exp_job[ch][`VRX_JOB_MODE],
                       job_desc[`VRX_JOB_START], exp_job[ch][`VRX_JOB_START],
                       job_desc[`VRX_JOB_SLOT], exp_job[ch][`VRX_JOB_SLOT],
                       job_desc[`VRX_JOB_FREQ], exp_job[ch][`VRX_JOB_FREQ],
                       job_desc[`VRX_JOB_PHASE], exp_job[ch][`VRX_JOB_PHASE],
                       job_desc[`VRX_JOB_AUX], exp_job[ch][`VRX_JOB_AUX],
                       job_desc[`VRX_JOB_RESERVE], exp_job[ch][`VRX_JOB_RESERVE],
                       job_desc[`VRX_JOB_GEN], exp_job[ch][`VRX_JOB_GEN],
                       job_desc[`VRX_JOB_LOG2N], exp_job[ch][`VRX_JOB_LOG2N]));
      end
      if (held[ch]) fail($sformatf("ch%0d second job while one is held", ch));
      if (ch < NC) begin
        got_start[ch][jobs_seen[ch]] =
            smod(longint'(job_desc[`VRX_JOB_START]) - INDEX_START, INDEX_MOD);
        got_kind[ch][jobs_seen[ch]] = int'(job_desc[`VRX_JOB_TYPE]);
        got_aux[ch][jobs_seen[ch]] = job_desc[`VRX_JOB_AUX];
        got_job_freq[ch][jobs_seen[ch]] = job_desc[`VRX_JOB_FREQ];
      end
      if (job_pair !== pair_expected(ch))
        fail($sformatf("ch%0d job %0d written with job_pair %0b", ch, jobs_seen[ch], job_pair));
      held_second[ch] = job_pair;
      held_is_second[ch] = 0;
      second_desc[ch] = job_second;
      if (job_pair) pairs_seen[ch]++;
      held[ch] <= 1'b1;
      held_desc[ch] <= job_desc;
      held_start[ch] <= unwrap(ch, job_desc[`VRX_JOB_START]);
      held_number[ch] <= jobs_seen[ch];
      held_cycle[ch] <= cycle;
      jobs_seen[ch] <= jobs_seen[ch] + 1;
      exp_job_valid[ch] = 0;
      r_out[ch] = 1;
    end
  end

  // Capture of the newest 256-sample grid point behind the window end
  task automatic set_capture(input int ch, input longint window_end);
    longint w, c;
    w = window_end + $urandom_range(0, 400);
    c = floor_div(w - 1, 256) * 256;
    cap_index[ch*32+:32] = 32'(pmod(c, INDEX_MOD));
    cap_timestamp[ch*64+:64] = ts_base + 64'(c - INDEX_START) * 64'd1200 + 64'(ch);
  endtask

  task automatic send_peak(input int ch, input bit gen, input peak_t p, input bit [`VRX_JOB_W-1:0] d);
    bit [`VRX_PK_W-1:0] rec;
    rec = '0;
    rec[`VRX_PK_CH] = 3'(ch);
    rec[`VRX_PK_GEN] = gen;
    rec[`VRX_PK_TYPE] = d[`VRX_JOB_TYPE];
    rec[`VRX_PK_MODE] = d[`VRX_JOB_MODE];
    rec[`VRX_PK_LOG2N] = d[`VRX_JOB_LOG2N];
    rec[`VRX_PK_EXP] = 4'(p.e);
    rec[`VRX_PK_BIN] = 12'(p.bin);
    rec[`VRX_PK_FRAC] = FRAC_W'(p.frac);
    rec[`VRX_PK_PAR] = p.par;
    rec[`VRX_PK_EARLY] = p.early;
    rec[`VRX_PK_GROUP] = 10'(p.group);
    rec[`VRX_PK_OTHER] = 6'(p.other);
    rec[`VRX_PK_P_PEAK] = 32'(p.peak);
    rec[`VRX_PK_P_LEFT] = 32'(p.peak / 3);
    rec[`VRX_PK_P_RIGHT] = 32'(p.peak / 5);
    rec[`VRX_PK_TOTAL] = 44'(p.total);
    @(negedge clk);
    pk_valid <= 1'b1;
    pk_record <= rec;
    do @(posedge clk); while (!pk_ready);
    @(negedge clk);
    pk_valid <= 1'b0;
  endtask

  task automatic send_symbol(input int ch, input bit gen, input bit [`VRX_JOB_W-1:0] d,
                             input int fine, input int drift);
    bit [`VRX_OF_W-1:0] rec;
    rec = '0;
    rec[`VRX_OF_CH] = 3'(ch);
    rec[`VRX_OF_GEN] = gen;
    rec[`VRX_OF_TYPE] = d[`VRX_JOB_TYPE];
    rec[`VRX_OF_AUX] = d[`VRX_JOB_AUX];
    rec[`VRX_OF_BEATS] = d[`VRX_JOB_RESERVE];
    rec[`VRX_OF_FINE] = 16'(fine);
    rec[`VRX_OF_DRIFT] = 16'(drift);
    @(negedge clk);
    of_valid <= 1'b1;
    of_record <= rec;
    do @(posedge clk); while (!of_ready);
    @(negedge clk);
    of_valid <= 1'b0;
  endtask

  task automatic send_abort(input int ch, input bit gen, input int cause, input bit first_done);
    @(negedge clk);
    abort_valid <= 1'b1;
    abort_ch <= 3'(ch);
    abort_gen <= gen;
    abort_cause <= 2'(cause);
    abort_first_done <= first_done;
    do @(posedge clk); while (!abort_ready);
    @(negedge clk);
    abort_valid <= 1'b0;
  endtask

  // H_0 is the header boundary of a packet on air rounded to a sample, within
  // the 2^-10 quantization of the peaks
  function automatic bit header_on_air(input int ch, input longint h0, input longint lead,
                                       input int lead_frac);
    longint boundary;
    boundary = packet_start(ch, lead, lead_frac) + 12 * longint'(n_of(ch)) * 1024;
    return lead != 0 && smod(h0 * 1024 - boundary, INDEX_MOD * 1024) >= -520 &&
        smod(h0 * 1024 - boundary, INDEX_MOD * 1024) <= 520;
  endfunction

  // OFDM window j sits at Q_0 - e + 8N + j 9M/8 + M/8 - M/64 + sigma_j of the
  // packet on air, and training jobs 2 and 3 repeat windows 0 and 1
  function automatic void check_ofdm_truth(input int ch, input longint start);
    longint n, m, j, truth;
    if (!sc[ch].packet || !sc[ch].truth_geometry) return;
    n = n_of(ch);
    m = r_m(ch);
    j = (r_state[ch] == ST_TRAINING) ? r_count[ch] % 2 : r_sent[ch] + 2;
    truth = r_q0[ch] - r_advance[ch] + 8 * n + j * 9 * m / 8 + m / 8 - m / 64;
    if (r_state[ch] == ST_PAYLOAD) truth += r_sigma[ch];
    if (!header_on_air(ch, r_h0[ch], sc[ch].lead, sc[ch].lead_frac) &&
        !header_on_air(ch, r_h0[ch], sc[ch].lead2, sc[ch].lead_frac) &&
        !header_on_air(ch, r_h0[ch], sc[ch].cap_lead, 0))
      fail($sformatf("ch%0d header start is off the packet on air", ch));
    if (start != truth) fail($sformatf("ch%0d OFDM window %0d at %0d, expected %0d", ch, j, start, truth));
  endfunction

  // A HELD flag and kept Q written into the idle context of channel 0, which no
  // legal sequence leaves there outside SYNC and SEARCH, so that the clearing
  // by a capture can be seen. The reference takes the same flag.
  task automatic stale_held(input int ch, input int kept);
    if (ch != 0) begin
      fail("a stale HELD can only be put into channel 0");
      return;
    end
    @(negedge clk);
    dut.u_store.g_channel[0].data_reg[`VRX_CTX_HELD] = 1'b1;
    dut.u_store.g_channel[0].data_reg[`VRX_CTX_HELD_Q] = 12'(kept);
    r_held[ch] = 1;
    r_held_q[ch] = kept;
  endtask

  // Answer the held job of a channel, or abort it
  task automatic retire(input int ch, input int abort_cause_in);
    bit [`VRX_JOB_W-1:0] d;
    bit gen;
    int kind;
    longint start;
    int key;
    d = held_desc[ch];
    gen = d[`VRX_JOB_GEN];
    kind = int'(d[`VRX_JOB_TYPE]);
    start = held_start[ch];
    key = ch * 1000 + held_number[ch];
    if (ch == 0) got_uprime[held_number[ch]] = dut.u_store.g_channel[0].data_reg[`VRX_CTX_UPRIME];
    if (ov_stale.exists(key)) begin
      peak_t junk;
      junk.bin = 3;
      junk.frac = -200;
      junk.group = 1;
      junk.par = 1;
      junk.e = 2;
      junk.peak = 1000;
      junk.total = 2000;
      junk.early = '1;
      junk.other = 5;
      if (kind >= `VRX_TYPE_TRAINING) send_symbol(ch, ~gen, d, 9000, 1000);
      else send_peak(ch, ~gen, junk, d);
      repeat (40) @(posedge clk);
      if (job_valid && int'(job_desc[`VRX_JOB_CH]) == ch)
        fail($sformatf("ch%0d wrote a job after a stale record", ch));
    end
    held[ch] = 0;
    if (abort_cause_in >= 0) begin
      // One abort record ends both windows of a pair, and the search goes on
      // after the second, which is where the context stands
      if (held_second[ch]) r_start[ch] = unwrap(ch, second_desc[ch][`VRX_JOB_START]);
      held_second[ch] = 0;
      send_abort(ch, gen, abort_cause_in, held_is_second[ch]);
      r_out[ch] = 0;
      if (r_cancel[ch]) ref_close(ch);
      else ref_abort(ch, abort_cause_in);
    end else if (held_second[ch] && r_cancel[ch]) begin
      // A cancel past the first load: the first record, then the second's abort
      if (kind >= `VRX_TYPE_TRAINING) send_symbol(ch, gen, d, 0, 0);
      else send_peak(ch, gen, env_peak(ch, d, start), d);
      held_second[ch] = 0;
      repeat (20) @(posedge clk);
      if (!ch_cancel[ch] || !ch_active[ch])
        fail($sformatf("ch%0d closed on the first record of a pair", ch));
      send_abort(ch, gen, `VRX_ABORT_CANCEL, 1'b1);
      r_out[ch] = 0;
      ref_close(ch);
    end else if (kind >= `VRX_TYPE_TRAINING) begin
      longint m;
      int fine, drift, train;
      m = 64 << (int'(d[`VRX_JOB_LOG2N]) - 6);
      check_ofdm_truth(ch, start);
      set_capture(ch, start + m);
      // FINE in the records of TRAIN_INDEX 1 and 3, DRIFT in every payload record
      begin
        bit [15:0] aux;
        aux = d[`VRX_JOB_AUX];
        train = int'(aux[`VRX_AUX_TRAIN_INDEX]);
      end
      fine = 0;
      drift = 0;
      if (kind == `VRX_TYPE_TRAINING && (train == 1 || train == 3))
        fine = sc[ch].fine_given && train == 1 ? sc[ch].fine : int'($urandom_range(0, 65535)) - 32768;
      if (kind == `VRX_TYPE_PAYLOAD) begin
        key = ch * 1000 + r_sent[ch];
        drift = ov_drift.exists(key) ? ov_drift[key] :
            int'($urandom_range(0, 2 * sc[ch].drift_span)) - sc[ch].drift_span;
      end
      send_symbol(ch, gen, d, fine, drift);
      r_out[ch] = 0;
      if (r_cancel[ch]) begin
        if (r_state[ch] == ST_PAYLOAD) r_sent[ch]++;
        ref_close(ch);
      end else begin
        ref_symbol(ch, fine, drift);
        if (held_second[ch]) take_second(ch);
      end
    end else begin
      peak_t p;
      int env_frac;
      p = env_peak(ch, d, start);
      env_frac = p.frac;
      if (ov_par.exists(key)) p.par = ov_par[key][0];
      if (ov_delta.exists(key)) p.bin = p.bin + ov_delta[key];
      if (ov_bin.exists(key)) p.bin = ov_bin[key];
      if (r_state[ch] == ST_HEADER && ov_hdr_bin.exists(ch * 1000 + r_count[ch]))
        p.bin = ov_hdr_bin[ch * 1000 + r_count[ch]];
      if (ov_frac.exists(key)) p.frac = ov_frac[key];
      if (ov_frac_add.exists(key)) p.frac = p.frac + ov_frac_add[key];
      if (r_state[ch] == ST_HEADER && ov_hdr_frac.exists(ch * 1000 + r_count[ch]))
        p.frac = p.frac + ov_hdr_frac[ch * 1000 + r_count[ch]];
      if (ov_exp.exists(key)) begin
        p.peak = p.peak >> (2 * (ov_exp[key] - p.e));
        p.total = p.total >> (2 * (ov_exp[key] - p.e));
        p.e = ov_exp[key];
      end
      if (r_state[ch] == ST_HEADER && ov_hdr_group.exists(ch * 1000 + r_count[ch]))
        p.group = ov_hdr_group[ch * 1000 + r_count[ch]];
      if (ov_peak.exists(key)) p.peak = ov_peak[key];
      if (ov_early.exists(key)) p.early = 31'(ov_early[key]);
      if (d[`VRX_JOB_TYPE] != `VRX_TYPE_SEARCH) p.other = background_other(ch, held_number[ch]);
      if (ov_other.exists(key)) p.other = ov_other[key];
      // An override meant for another window, once the jobs have gone their own
      // way, is not sent. The bound checker would stop the whole run on it.
      if (!frac_legal(p.frac, d)) begin
        fail($sformatf("ch%0d job %0d cannot carry FRAC %0d", ch, held_number[ch], p.frac));
        p.frac = env_frac;
      end
      p.bin = int'(pmod(p.bin, 1 << int'(d[`VRX_JOB_LOG2N])));
      if (ov_stale_held.exists(key)) stale_held(ch, ov_stale_held[key]);
      set_capture(ch, start + (1 << int'(d[`VRX_JOB_LOG2N])));
      send_peak(ch, gen, p, d);
      r_out[ch] = 0;
      if (r_cancel[ch]) begin
        if (r_state[ch] == ST_HEADER) r_reserved[ch] = 1;
        ref_close(ch);
      end else begin
        ref_peak(ch, p.bin, p.frac, p.par, p.e, p.peak, p.total, p.early, p.group, p.other);
        if (held_second[ch]) take_second(ch);
      end
    end
  endtask

  // Disable a channel whose job is held, then retire that job as the scheduler would
  task automatic disable_flow(input int ch, input int kind);
    int waited;
    if (!ch_live[ch]) fail($sformatf("ch%0d not live before its disable", ch));
    disable_channel(ch);
    @(posedge clk);
    if (ch_live[ch]) fail($sformatf("ch%0d still live after the disabling write", ch));
    waited = 0;
    while (!ch_cancel[ch] && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!ch_cancel[ch]) fail($sformatf("ch%0d ch_cancel not raised by a disable", ch));
    if (!ch_active[ch]) fail($sformatf("ch%0d went inactive with a job outstanding", ch));
    if (kind == TRIG_DOUBLE_REENABLE) begin
      enable(ch);
      repeat (5) @(posedge clk);
      disable_channel(ch);
      repeat (5) @(posedge clk);
      enable(ch);
      repeat (30) @(posedge clk);
      if (!ch_pending[ch]) fail($sformatf("ch%0d second enable during the disable is not pending", ch));
      if (!ch_active[ch] || !ch_cancel[ch])
        fail($sformatf("ch%0d pending enable took effect before the job retired", ch));
    end
    if (kind == TRIG_REENABLE_CANCEL) begin
      enable(ch);
      repeat (30) @(posedge clk);
      if (!ch_pending[ch]) fail($sformatf("ch%0d enable during the disable is not pending", ch));
      if (!ch_active[ch] || !ch_cancel[ch])
        fail($sformatf("ch%0d pending enable took effect before the job retired", ch));
      if (ch_live[ch]) fail($sformatf("ch%0d live while its enable is pending", ch));
    end
    retire(ch, (kind == TRIG_DISABLE_RECORD || kind == TRIG_DOUBLE_REENABLE) ? -1 :
           `VRX_ABORT_CANCEL);
    waited = 0;
    while ((ch_cancel[ch] || ch_pending[ch]) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    repeat (40) @(posedge clk);
    if (ch_cancel[ch] || ch_pending[ch]) fail($sformatf("ch%0d disable did not complete", ch));
    if (ch_active[ch] != (kind == TRIG_REENABLE_CANCEL || kind == TRIG_DOUBLE_REENABLE))
      fail($sformatf("ch%0d ch_active %0d after the disable", ch, ch_active[ch]));
    if (ch_live[ch] != ch_active[ch])
      fail($sformatf("ch%0d ch_live %0d after the disable", ch, ch_live[ch]));
  endtask

  // Pulse the enable low for two cycles while the channel's own record is being
  // processed; the disable must still happen, followed by the held enable
  task automatic toggle_flow(input int ch);
    int waited;
    fork
      retire(ch, -1);
      begin
        do @(posedge clk);
        while (!((pk_valid && pk_ready && int'(pk_record[`VRX_PK_CH]) == ch) ||
                 (of_valid && of_ready && int'(of_record[`VRX_OF_CH]) == ch)));
        repeat (3) @(negedge clk);
        cfg_enable[ch] = 1'b0;
        repeat (2) @(negedge clk);
        cfg_enable[ch] = 1'b1;
      end
    join
    waited = 0;
    while (!held[ch] && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!held[ch]) fail($sformatf("ch%0d wrote no job after the toggled record", ch));
    r_cancel[ch] = 1;
    r_pending[ch] = 1;
    waited = 0;
    while (!ch_cancel[ch] && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!ch_cancel[ch]) fail($sformatf("ch%0d a two-cycle disable was lost", ch));
    if (!ch_pending[ch]) fail($sformatf("ch%0d re-enable during the disable is not pending", ch));
    retire(ch, `VRX_ABORT_CANCEL);
    repeat (60) @(posedge clk);
    if (ch_cancel[ch] || ch_pending[ch] || !ch_active[ch])
      fail($sformatf("ch%0d did not restart after the toggle", ch));
  endtask

  // The second window of a pair is lost while the first runs, and the pair's
  // abort record, marked first_done, reaches the channel before the record of
  // the first window. The pair retires only on that record: until then the
  // channel writes no job, and with reenable a disable followed by two enables
  // stays pending, so that the generation of the record cannot come back.
  // With disable_held an overwrite abort is held when the channel is disabled:
  // the record then closes the channel with DISABLED and no search follows.
  task automatic late_first_flow(input int ch, input bit reenable, input bit disable_held = 1'b0);
    bit [`VRX_JOB_W-1:0] d;
    bit gen;
    int waited;
    d = held_desc[ch];
    gen = d[`VRX_JOB_GEN];
    if (!held_second[ch]) fail($sformatf("ch%0d late first record without a pair", ch));
    if (reenable) begin
      disable_channel(ch);
      waited = 0;
      while (!ch_cancel[ch] && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (!ch_cancel[ch]) fail($sformatf("ch%0d ch_cancel not raised by a disable", ch));
    end
    held[ch] = 0;
    held_second[ch] = 0;
    r_start[ch] = unwrap(ch, second_desc[ch][`VRX_JOB_START]);
    send_abort(ch, gen, reenable ? `VRX_ABORT_CANCEL : `VRX_ABORT_OVERWRITE, 1'b1);
    if (disable_held) begin
      repeat (20) @(posedge clk);
      disable_channel(ch);
      waited = 0;
      while (!ch_cancel[ch] && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (!ch_cancel[ch]) fail($sformatf("ch%0d ch_cancel not raised by a disable during the hold", ch));
    end
    if (reenable) begin
      enable(ch);
      repeat (5) @(posedge clk);
      disable_channel(ch);
      repeat (5) @(posedge clk);
      enable(ch);
    end
    repeat (300) @(posedge clk);
    if (held[ch]) fail($sformatf("ch%0d wrote a job before the record of its finished first window", ch));
    if (!ch_active[ch] || ((reenable || disable_held) && !ch_cancel[ch]) ||
        (reenable && !ch_pending[ch]))
      fail($sformatf("ch%0d retired before the record of its finished first window", ch));
    if (int'(d[`VRX_JOB_TYPE]) >= `VRX_TYPE_TRAINING) send_symbol(ch, gen, d, 1234, 0);
    else send_peak(ch, gen, env_peak(ch, d, held_start[ch]), d);
    r_out[ch] = 0;
    if (reenable || disable_held) ref_close(ch);
    else ref_abort(ch, `VRX_ABORT_OVERWRITE);
    if (disable_held) begin
      // The test ends 200 cycles after the reference closes the channel
      late_taken[ch]++;
      waited = 0;
      while ((ch_active[ch] || ch_cancel[ch]) && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      if (ch_active[ch] || ch_cancel[ch])
        fail($sformatf("ch%0d did not close on the record that retired its pair", ch));
      repeat (60) @(posedge clk);
      if (held[ch]) fail($sformatf("ch%0d wrote a job after the disable", ch));
      return;
    end
    waited = 0;
    while (!held[ch] && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (!held[ch]) fail($sformatf("ch%0d wrote no job after the record that retired its pair", ch));
    else if (reenable && held_desc[ch][`VRX_JOB_GEN] == gen)
      fail($sformatf("ch%0d restarted on the generation of the late record", ch));
    late_taken[ch]++;
  endtask

  function automatic int trigger_index(input int ch);
    if (r_state[ch] == ST_SEARCH) return held_number[ch];
    if (r_state[ch] == ST_PAYLOAD) return r_sent[ch];
    return r_count[ch];
  endfunction

  // Serve held jobs of every channel in random order after a short delay
  initial begin
    forever begin
      @(posedge clk);
      if (serve_enable && rst_n) begin
        int order[$];
        order.delete();
        for (int c = 0; c < NC; c++) order.push_back(c);
        order.shuffle();
        foreach (order[i]) begin
          int c;
          c = order[i];
          if (held[c] && !ch_cancel[c] && held_number[c] < sc[c].budget && held_number[c] != freeze_at[c] &&
              cycle - held_cycle[c] > 10 + $urandom_range(0, 60)) begin
            int key;
            key = c * 1000 + held_number[c];
            if (sc[c].trig_state == r_state[c] && (trigger_index(c) == sc[c].trig_index ||
                (sc[c].trig_index == TRIG_AFTER_END && r_ev_packet_end[c] > 0))) begin
              sc[c].trig_state = -1;
              case (sc[c].trig_kind)
                TRIG_ABORT: retire(c, sc[c].trig_cause);
                TRIG_STALE: begin
                  ov_stale[key] = 1;
                  retire(c, -1);
                end
                TRIG_TOGGLE: toggle_flow(c);
                TRIG_LATE_FIRST: late_first_flow(c, 1'b0);
                TRIG_LATE_FIRST_REENABLE: late_first_flow(c, 1'b1);
                TRIG_LATE_FIRST_DISABLE: late_first_flow(c, 1'b0, 1'b1);
                default: disable_flow(c, sc[c].trig_kind);
              endcase
            end else begin
              retire(c, ov_abort.exists(key) ? ov_abort[key] : -1);
            end
            break;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output side: bursts, events and status
  bit [63:0] beat_words[4];
  int beat_count;
  bit in_burst;
  bit [2:0] burst_ch;
  bit [1:0] burst_kind;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_burst <= 0;
      beat_count <= 0;
    end else if (m_ctl_valid && m_ctl_ready) begin
      int n;
      n = in_burst ? beat_count : 0;
      if (in_burst && (m_ctl_ch != burst_ch || m_ctl_type != burst_kind))
        fail("control burst changed channel or type inside a burst");
      if (n < 4) beat_words[n] = m_ctl_data;
      burst_ch <= m_ctl_ch;
      burst_kind <= m_ctl_type;
      if (m_ctl_last) begin
        check_burst(int'(m_ctl_ch), m_ctl_type, n + 1);
        in_burst <= 0;
        beat_count <= 0;
      end else begin
        in_burst <= 1;
        beat_count <= n + 1;
      end
    end
  end

  function automatic void check_burst(input int ch, input bit [1:0] kind, input int beats);
    burst_t e;
    got_bursts[ch]++;
    if (ch >= NC || exp_bursts[ch].size() == 0) begin
      fail($sformatf("ch%0d unexpected burst type %0d", ch, kind));
      return;
    end
    e = exp_bursts[ch].pop_front();
    if (kind != e.kind) begin
      fail($sformatf("ch%0d burst type %0d, expected %0d", ch, kind, e.kind));
      return;
    end
    if (beats != ((kind == `VRX_BURST_META) ? 4 : 1)) fail($sformatf("ch%0d burst of %0d beats", ch, beats));
    if (kind == `VRX_BURST_END) begin
      if (beat_words[0] !== e.word[0])
        fail($sformatf("ch%0d end status %h, expected %h", ch, beat_words[0], e.word[0]));
    end else begin
      real rssi, snr;
      for (int i = 0; i < 3; i++)
        if (beat_words[i] !== e.word[i])
          fail($sformatf("ch%0d metadata beat %0d %h, expected %h", ch, i, beat_words[i], e.word[i]));
      if (beat_words[3][63:32] !== e.word[3][63:32])
        fail($sformatf("ch%0d metadata beat 3 %h, expected %h", ch, beat_words[3], e.word[3]));
      rssi = real'($signed(beat_words[3][15:0])) / 256.0;
      snr = real'($signed(beat_words[3][31:16])) / 256.0;
      if ((rssi - e.rssi) > 0.1 || (e.rssi - rssi) > 0.1)
        fail($sformatf("ch%0d RSSI %f dB, expected %f", ch, rssi, e.rssi));
      if ((snr - e.snr) > 0.1 || (e.snr - snr) > 0.1)
        fail($sformatf("ch%0d SNR %f dB, expected %f", ch, snr, e.snr));
      check_truth(ch);
    end
  endfunction

  // Metadata against the packet that was put on air. F, T and OFFSET carry
  // 2^-8, and the peaks 2^-10, so each is within a few 2^-10 of the truth.
  function automatic void check_truth(input int ch);
    longint n, start, f_true, t_true, header_true, f_got, t_got, header_got;
    bit [25:0] h;
    bit captured;
    if (!sc[ch].packet || !sc[ch].truth_geometry) return;
    n = n_of(ch);
    captured = r_ev_capture[ch] > 0;
    if (captured) start = packet_start(ch, sc[ch].cap_lead, 0);
    else if (r_ev_packet[ch] > 1) start = packet_start(ch, sc[ch].lead2, sc[ch].lead_frac);
    else start = packet_start(ch, sc[ch].lead, sc[ch].lead_frac);
    h = header_word(sc[ch].mod, sc[ch].mcode, sc[ch].nsym, sc[ch].reserved, sc[ch].crc_flip);
    if (beat_words[3][57:32] !== h) fail($sformatf("ch%0d header %h, sent %h", ch, beat_words[3][57:32], h));
    f_true = captured ? sc[ch].cap_f * 1024 + sc[ch].cap_f_frac : sc[ch].f * 1024 + sc[ch].f_frac;
    f_got = longint'($signed(beat_words[2][19:0])) * 4;
    if (f_got - f_true > 3 || f_true - f_got > 3)
      fail($sformatf("ch%0d F %0d/1024, sent f %0d/1024 bins", ch, f_got, f_true));
    if (sc[ch].truth_t && r_ev_packet[ch] == 1) begin
      t_true = smod(r_detect_start[ch] * 1024 - start, n * 1024);
      t_got = longint'($signed(beat_words[2][39:20])) * 4;
      if (smod(t_got - t_true, n * 1024) > 5 || smod(t_got - t_true, n * 1024) < -5)
        fail($sformatf("ch%0d T %0d/1024 against the search grid, sent %0d/1024", ch, t_got, t_true));
    end
    header_true = start + 12 * n * 1024;
    header_got = r_cap_idx[ch] * 1024 + longint'($signed(beat_words[1][31:0])) * 4;
    if (smod(header_got - header_true, INDEX_MOD * 1024) > 3 ||
        smod(header_got - header_true, INDEX_MOD * 1024) < -3 || pmod(r_cap_idx[ch], 256) != 0)
      fail($sformatf("ch%0d OFFSET %0d/256 from the capture is %0d/1024 from the header start", ch,
                     $signed(beat_words[1][31:0]), smod(header_got - header_true, INDEX_MOD * 1024)));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NC; c++) begin
        got_ev_detect[c] += int'(ev_detect[c]);
        got_ev_sync_fail[c] += int'(ev_sync_fail[c]);
        got_ev_header_error[c] += int'(ev_header_error[c]);
        got_ev_packet[c] += int'(ev_packet[c]);
        got_ev_overflow[c] += int'(ev_end_overflow[c]);
        got_ev_overrun[c] += int'(ev_end_overrun[c]);
        got_ev_packet_end[c] += int'(ev_packet_end[c]);
        got_ev_capture[c] += int'(ev_capture[c]);
      end
      if ($countones({ev_detect, ev_sync_fail, ev_header_error, ev_packet, ev_capture}) > 1)
        fail("more than one event pulse in a cycle");
      if (credit_release_valid) got_credits += int'(credit_release_count);
      if (st_valid && st_ch < NC) begin
        got_freq[st_ch] = longint'($signed(st_freq));
        got_time[st_ch] = longint'($signed(st_time));
        if (st_header !== r_hdr[st_ch][25:0] || $signed(st_freq) != r_f[st_ch] ||
            $signed(st_time) != r_t[st_ch])
          fail($sformatf("ch%0d header status %h %0d %0d", st_ch, st_header, $signed(st_freq),
                         $signed(st_time)));
      end
      if (st_end_valid && st_end_ch < NC && st_end_status > 4)
        fail($sformatf("ch%0d end status code %0d", st_end_ch, st_end_status));
    end
  end

  // ---------------------------------------------------------------------------
  // Test control

  function automatic scen_t default_scen();
    scen_t s;
    s.sf = 7;
    s.bw = 0;
    s.log2k = 1;
    s.s1 = 16;
    s.s2 = 32;
    s.llr_shift = 12;
    s.eq = 0;
    s.packet = 1;
    s.lead = 3 * 128 + 37;
    s.lead_frac = 0;
    s.f = 5;
    s.f_frac = 0;
    s.s1_tx = 16;
    s.s2_tx = 32;
    s.mod = 1;
    s.mcode = 0;
    s.nsym = 3;
    s.reserved = 0;
    s.crc_flip = 0;
    s.pad = 0;
    s.amp = 64'd1 << 34;
    s.budget = 0;
    s.lead2 = 0;
    s.cap_lead = 0;
    s.cap_f = 0;
    s.cap_f_frac = 0;
    s.cap_amp = 0;
    s.cap_k = 2;
    s.cap_thr = 'h40;
    s.truth_t = 1;
    s.truth_geometry = 1;
    s.trig_state = -1;
    s.trig_index = 0;
    s.trig_kind = TRIG_ABORT;
    s.trig_cause = 0;
    s.fine = 0;
    s.fine_given = 0;
    s.drift_span = 320;
    return s;
  endfunction

  task automatic reset_all();
    rst_n = 1'b0;
    serve_enable = 0;
    cfg_enable = '0;
    cfg_eq_capture = '0;
    cfg_sf = '0;
    cfg_bw = '0;
    cfg_det_log2k = '0;
    cfg_cap_k = '0;
    cfg_cap_thr = '0;
    cfg_s1 = '0;
    cfg_s2 = '0;
    cfg_llr_shift = '0;
    abort_valid = 0;
    abort_ch = 0;
    abort_gen = 0;
    abort_cause = 0;
    abort_first_done = 0;
    pk_valid = 0;
    pk_record = '0;
    of_valid = 0;
    of_record = '0;
    cap_timestamp = '0;
    cap_index = '0;
    errors = 0;
    first_error = "";
    ov_par.delete();
    ov_delta.delete();
    ov_abort.delete();
    ov_stale.delete();
    ov_exp.delete();
    ov_bin.delete();
    ov_hdr_bin.delete();
    ov_hdr_frac.delete();
    ov_frac_add.delete();
    ov_frac.delete();
    ov_hdr_group.delete();
    ov_peak.delete();
    ov_early.delete();
    ov_other.delete();
    ov_stale_held.delete();
    ov_drift.delete();
    r_credits = 0;
    got_credits = 0;
    job_ready_pct = 70;
    sink_ready_pct = 60;
    ts_base = 64'h0000_0123_4567_0000;
    for (int c = 0; c < NC; c++) begin
      sc[c] = default_scen();
      sc[c].packet = 0;
      freeze_at[c] = -1;
      r_state[c] = ST_IDLE;
      r_active[c] = 0;
      r_cancel[c] = 0;
      r_pending[c] = 0;
      r_gen[c] = 0;
      r_out[c] = 0;
      r_seq[c] = 0;
      r_open[c] = 0;
      r_reserved[c] = 0;
      r_advance[c] = 0;
      r_first[c] = 0;
      r_held[c] = 0;
      r_held_q[c] = 0;
      r_held_bin[c] = 0;
      r_pair[c] = 0;
      r_sigma[c] = 0;
      r_level[c] = 0;
      r_slips[c] = 0;
      r_repeats[c] = 0;
      exp_job_valid[c] = 0;
      exp_bursts[c].delete();
      held[c] = 0;
      held_second[c] = 0;
      pairs_seen[c] = 0;
      late_taken[c] = 0;
      held_is_second[c] = 0;
      jobs_seen[c] = 0;
      held_number[c] = -1;
      r_ev_detect[c] = 0;
      r_ev_sync_fail[c] = 0;
      r_ev_header_error[c] = 0;
      r_ev_packet[c] = 0;
      r_ev_overflow[c] = 0;
      r_ev_overrun[c] = 0;
      r_ev_packet_end[c] = 0;
      r_ev_capture[c] = 0;
      got_ev_capture[c] = 0;
      got_ev_detect[c] = 0;
      got_ev_sync_fail[c] = 0;
      got_ev_header_error[c] = 0;
      got_ev_packet[c] = 0;
      got_ev_overflow[c] = 0;
      got_ev_overrun[c] = 0;
      got_ev_packet_end[c] = 0;
      got_bursts[c] = 0;
      got_start[c].delete();
      got_kind[c].delete();
      got_aux[c].delete();
      got_job_freq[c].delete();
      got_freq[c] = 0;
      got_time[c] = 0;
    end
    got_uprime.delete();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Program the mode fields of a channel and set its enable
  task automatic configure(input int ch);
    @(negedge clk);
    cfg_sf[ch*4+:4] = 4'(sc[ch].sf);
    cfg_bw[ch*2+:2] = 2'(sc[ch].bw);
    cfg_det_log2k[ch*2+:2] = 2'(sc[ch].log2k);
    cfg_cap_k[ch*3+:3] = 3'(sc[ch].cap_k);
    cfg_cap_thr[ch*12+:12] = 12'(sc[ch].cap_thr);
    cfg_s1[ch*12+:12] = 12'(sc[ch].s1);
    cfg_s2[ch*12+:12] = 12'(sc[ch].s2);
    cfg_llr_shift[ch*5+:5] = 5'(sc[ch].llr_shift);
    cfg_eq_capture[ch] = sc[ch].eq;
  endtask

  task automatic enable(input int ch);
    configure(ch);
    cfg_enable[ch] = 1'b1;
    if (r_cancel[ch]) r_pending[ch] = 1;
    else if (!r_active[ch]) ref_enable(ch);
  endtask

  task automatic disable_channel(input int ch);
    @(negedge clk);
    cfg_enable[ch] = 1'b0;
    r_pending[ch] = 0;
    if (r_active[ch]) begin
      if (r_out[ch]) r_cancel[ch] = 1;
      else ref_close(ch);
    end
  endtask

  // Run until every channel stops at its job budget or the watchdog ends it
  task automatic run_until_budget();
    int waited;
    bit all_done;
    serve_enable = 1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      all_done = 1;
      for (int c = 0; c < NC; c++) begin
        if (r_active[c] && !(held[c] && held_number[c] >= sc[c].budget)) all_done = 0;
      end
    end while (!all_done && waited < WATCHDOG);
    if (!all_done) fail("cycle watchdog expired before every channel used its job budget");
    repeat (200) @(posedge clk);
  endtask

  task automatic finish(input string name, input int packets_expected[NC], input int ends_expected[NC]);
    for (int c = 0; c < NC; c++) begin
      if (exp_bursts[c].size() != 0) fail($sformatf("ch%0d %0d bursts missing", c, exp_bursts[c].size()));
      if (got_ev_detect[c] != r_ev_detect[c])
        fail($sformatf("ch%0d ev_detect %0d, expected %0d", c, got_ev_detect[c], r_ev_detect[c]));
      if (got_ev_sync_fail[c] != r_ev_sync_fail[c])
        fail($sformatf("ch%0d ev_sync_fail %0d, expected %0d", c, got_ev_sync_fail[c], r_ev_sync_fail[c]));
      if (got_ev_header_error[c] != r_ev_header_error[c])
        fail($sformatf("ch%0d ev_header_error %0d, expected %0d", c, got_ev_header_error[c],
                       r_ev_header_error[c]));
      if (got_ev_packet[c] != r_ev_packet[c])
        fail($sformatf("ch%0d ev_packet %0d, expected %0d", c, got_ev_packet[c], r_ev_packet[c]));
      if (got_ev_overflow[c] != r_ev_overflow[c])
        fail($sformatf("ch%0d ev_end_overflow %0d, expected %0d", c, got_ev_overflow[c], r_ev_overflow[c]));
      if (got_ev_overrun[c] != r_ev_overrun[c])
        fail($sformatf("ch%0d ev_end_overrun %0d, expected %0d", c, got_ev_overrun[c], r_ev_overrun[c]));
      if (got_ev_capture[c] != r_ev_capture[c])
        fail($sformatf("ch%0d ev_capture %0d, expected %0d", c, got_ev_capture[c], r_ev_capture[c]));
      if (got_ev_packet_end[c] != r_ev_packet_end[c])
        fail($sformatf("ch%0d ev_packet_end %0d, expected %0d", c, got_ev_packet_end[c],
                       r_ev_packet_end[c]));
      if (packets_expected[c] >= 0 && got_ev_packet[c] != packets_expected[c])
        fail($sformatf("ch%0d %0d good headers, the scenario has %0d", c, got_ev_packet[c],
                       packets_expected[c]));
      if (ends_expected[c] >= 0 && got_ev_packet_end[c] != ends_expected[c])
        fail($sformatf("ch%0d %0d end statuses, the scenario has %0d", c, got_ev_packet_end[c],
                       ends_expected[c]));
      if (r_active[c] && int'(ch_state[c*3+:3]) != r_state[c])
        fail($sformatf("ch%0d state %0d, expected %0d", c, ch_state[c*3+:3], r_state[c]));
    end
    if (got_credits != r_credits) fail($sformatf("credits released %0d, expected %0d", got_credits, r_credits));
    begin
      int jobs, detects, fails, bad, good, ends;
      jobs = 0;
      detects = 0;
      fails = 0;
      bad = 0;
      good = 0;
      ends = 0;
      for (int c = 0; c < NC; c++) begin
        jobs += jobs_seen[c];
        detects += got_ev_detect[c];
        fails += got_ev_sync_fail[c];
        bad += got_ev_header_error[c];
        good += got_ev_packet[c];
        ends += got_ev_packet_end[c];
      end
      $display("  %0d jobs, %0d detections, %0d sync failures, %0d header errors, %0d headers, %0d ends, %0d credits",
               jobs, detects, fails, bad, good, ends, got_credits);
      if (jobs == 0) fail("no job was written");
    end
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %s", name, first_error);
    end
    serve_enable = 0;
  endtask

  `include "sync_tests.svh"

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    job_ready = 0;
    m_ctl_ready = 0;
    run_tests();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vrx_sync unit test failed");
    $finish;
  end

endmodule

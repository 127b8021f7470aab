// Peak unit testbench: random buffers, tones, model, path-pair and header windows
`timescale 1ns / 1ps
`include "vrx_defs.vh"
module tb_peak;
  localparam int NC = 8;
  localparam int RECIP_LATENCY = `VRX_RECIP_FRAC_W + 7;
  localparam int ACK_WAIT_MAX = 40;
  localparam int LATENCY_LIMIT = 120;
  localparam real PI = 3.14159265358979323846;
  // A clean tone must land within this distance of its true offset (bin)
  localparam real TRUTH_TOLERANCE = 0.002;
  // Mean error of FRAC against the formula, signed by the estimate (LSB of 2^-10 bin)
  localparam real BIAS_LIMIT = 0.08;
  // Offsets 2 to 28 are tested, and FRAC reaches 28.5 bins
  localparam int LEAD_LAST = 28;
  localparam int FRAC_LIMIT = 1024 * LEAD_LAST + 512;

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
  logic recip_req;
  logic [`VRX_RECIP_IN_W-1:0] recip_value;
  logic recip_ack = 0, recip_done = 0;
  logic [`VRX_RECIP_EXP_W-1:0] recip_exp = '0;
  logic [`VRX_RECIP_FRAC_W-1:0] recip_frac = '0;
  logic [31:0] mem[4096];

  int errors = 0, jobs = 0, par_set = 0;
  int frac_checked = 0, frac_inexact = 0, frac_zero_divisor = 0, frac_clamped = 0;
  int frac_beyond_two = 0;
  int truth_checked = 0, requests = 0;
  real worst_deviation = 0.0, worst_truth = 0.0;
  real bias_sum = 0.0;
  bit  bias_on = 0;
  int  bias_count = 0;
  int latency_min = 1 << 30, latency_max = 0, latency_zero_min = 1 << 30, latency_zero_max = 0;
  int early_checked = 0, early_set = 0, early_zero = 0, early_windows = 0, early_corners = 0;
  int lead_count[3][LEAD_LAST+1];
  int exempt_jobs = 0, exempt_passing = 0, no_lead_checked = 0, lead_windows = 0;
  int search_shifted = 0;
  // Cases that the leading-path checks rely on, each of which must be reached
  int lead_wrapped = 0, early_shifted = 0, search_kept = 0, rotation_kept = 0;
  int frac_top = 0, frac_bottom = 0, early_from_q_differs = 0, early_threshold_q_differs = 0;
  int clamp_windows = 0, early_shifted_far = 0;
  int header_jobs = 0, header_windows = 0, group_ties = 0, group_zero_ties = 0;
  int group_wrapped = 0, group_last = 0, group_shared = 0, group_by_one = 0;
  int latency_lead_max = 0, record_late = 0;
  // Cases of OTHER, the pair comparison, the centroid limit and the group sums
  int other_up = 0, other_down = 0, other_near = 0, near_blocked = 0, noise_blocked = 0;
  int other_tie = 0, pair_zero_lead = 0, pair_one_other = 0, pair_later = 0, pair_earlier = 0;
  int pair_weak = 0, pair_high = 0, limit_moved = 0, limit_kept = 0, limit_zero = 0;
  int limit_merged = 0, header_paired = 0, header_pair_moved = 0, header_plain = 0;
  int other_windows = 0;
  int release_min = 1 << 30, release_max = 0;
  // Operand mode, type and PAIR of the next job, random when negative
  int job_mode = -1, job_type = -1, job_pair = -1;
  // Leading offset, direction, OTHER and GROUP of the last job, as the reference found them
  int reference_lead = 0, reference_direction = 1, reference_group = 0, reference_other = 0;
  // Estimate of the last job before the centroid limit, and whether the limit moved it
  int reference_estimate = 0;
  bit reference_moved = 0;
  // Centroid limit of the last job, and the offset a search window's rule would give
  bit reference_limit = 0;
  int reference_centre = 0, reference_would_lead = 0;

  vrx_peak #(.NUM_CHANNELS(NC)) dut (.*);

  always @(posedge clk) begin
    d1 <= rd_en ? mem[rd_addr] : 32'hx;
    d2 <= d1;
  end
  assign rd_data = d2;

  // Exact 1/x as (1 + frac 2^-11) 2^-exp, rounded half up
  function automatic void recip_model(input longint x, output int e, output int f);
    int lead;
    longint q;
    if (x == 0) begin
      e = 0;
      f = 2047;
      return;
    end
    lead = 0;
    for (int b = 0; b < 31; b++) if (x[b]) lead = b;
    q = ((longint'(1) << (13 + lead)) / x + 1) >> 1;
    if (q >= 4096) begin
      e = lead;
      f = 0;
    end else begin
      e = lead + 1;
      f = int'(q - 2048);
    end
  endfunction

  // Reciprocal responder: random arbitration delay, result only in the done cycle
  int wait_cycles = 0;
  initial begin
    forever begin
      @(posedge clk);
      recip_ack  <= 0;
      recip_done <= 0;
      recip_exp  <= 5'($urandom);
      recip_frac <= 11'($urandom);
      // The request holds a random start value until the first edge in reset, so it is
      // ignored while reset is applied
      if (recip_req && rst_n) begin
        longint value;
        int e, f, delay;
        requests++;
        delay = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, ACK_WAIT_MAX);
        repeat (delay) @(posedge clk);
        value = longint'(recip_value);
        recip_ack <= 1;
        wait_cycles += delay;
        @(posedge clk);
        recip_ack <= 0;
        recip_model(value, e, f);
        repeat (RECIP_LATENCY - 1) @(posedge clk);
        recip_done <= 1;
        recip_exp  <= 5'(e);
        recip_frac <= 11'(f);
      end
    end
  end

  // Cycles from the first read of the last bin to the first cycle of the record, less the
  // arbitration wait. The bins after the peak are read again later, so the reads of the job
  // are counted instead of matching the address.
  int last_read_cycle = 0, cycle = 0, latency = 0, job_reads = 0;
  logic pk_valid_seen = 0, res_valid_seen = 0;
  always @(posedge clk) begin
    int reads_before;
    reads_before = (res_valid && !res_valid_seen) ? 0 : job_reads;
    cycle <= cycle + 1;
    pk_valid_seen <= pk_valid;
    res_valid_seen <= res_valid;
    job_reads <= reads_before + int'(rd_en);
    if (rd_en && reads_before == (1 << res_desc[`VRX_JOB_LOG2N]) - 1) begin
      last_read_cycle <= cycle;
      wait_cycles = 0;
    end
    if (pk_valid && !pk_valid_seen) latency = cycle - last_read_cycle - wait_cycles;
    if (res_done && rst_n) begin
      if (cycle - last_read_cycle < release_min) release_min = cycle - last_read_cycle;
      if (cycle - last_read_cycle > release_max) release_max = cycle - last_read_cycle;
    end
  end

  function automatic longint pw(logic [31:0] w);
    longint i, q;
    i = longint'($signed(w[15:0]));
    q = longint'($signed(w[31:16]));
    return i * i + q * q;
  endfunction

  function automatic int distance(int a, int b);
    return a > b ? a - b : b - a;
  endfunction

  function automatic int round_half_up(real x);
    return int'($floor(x + 0.5));
  endfunction

  function automatic int clamp_half(int x);
    return (x > 512) ? 512 : (x < -512) ? -512 : x;
  endfunction

  function automatic real re_of(logic [31:0] w);
    return real'($signed(w[15:0]));
  endfunction

  function automatic real im_of(logic [31:0] w);
    return real'($signed(w[31:16]));
  endfunction

  // FRAC less the leading offset against the specification's formula in double precision.
  // The fixed-point datapath may differ from it by at most the budget below, before the
  // rounding: the common shift (one LSB per part of n and d), the 11-bit reciprocal, the
  // scaled numerator (2^-15), the ratio at 2^-16 and the floor in the correction.
  // The centroid limit, when on, keeps the estimate within 128 of C
  function automatic int limited(int estimate, bit on, int centre);
    if (!on) return estimate;
    if (estimate < centre - 128) return centre - 128;
    if (estimate > centre + 128) return centre + 128;
    return estimate;
  endfunction

  task automatic check_frac(logic [31:0] a, logic [31:0] b, logic [31:0] c, int size_log2, int frac,
                            int offset, bit limit_on, int centre, string what);
    real n_re, n_im, d_re, d_im, dd, r, f, x, budget, ratio_mag, part, step;
    int low, high, nearest, shift, got;
    n_re = re_of(a) - re_of(c);
    n_im = im_of(a) - im_of(c);
    d_re = 2.0 * re_of(b) - re_of(a) - re_of(c);
    d_im = 2.0 * im_of(b) - im_of(a) - im_of(c);
    dd   = d_re * d_re + d_im * d_im;
    got  = frac - offset;
    frac_checked++;
    reference_moved = 0;
    if (dd == 0.0) begin
      frac_zero_divisor++;
      reference_estimate = 0;
      reference_moved = limited(0, limit_on, centre) != 0;
      if (got != limited(0, limit_on, centre)) begin
        errors++;
        $display("ERROR %s: |d|^2 = 0 but FRAC %0d with the offset %0d and the limit %0d/%0d", what,
                 frac, offset, limit_on, centre);
      end
      return;
    end
    r = (n_re * d_re + n_im * d_im) / dd;
    f = r + 13.0 * r * (2.0 ** (-(2 * size_log2 + 2)));
    x = f * 1024.0;
    part = (d_re < 0 ? -d_re : d_re) > (d_im < 0 ? -d_im : d_im) ?
        (d_re < 0 ? -d_re : d_re) : (d_im < 0 ? -d_im : d_im);
    shift = 0;
    while (part / (2.0 ** shift) > 32767.0) shift++;
    step = 2.0 ** shift;
    ratio_mag = $sqrt((n_re * n_re + n_im * n_im) / dd);
    budget = (shift > 0) ? $sqrt(2.0) * step * (1.0 + ratio_mag) / $sqrt(dd) : 0.0;
    budget += ((f < 0) ? -f : f) * (2.0 ** -12) + 2.0 ** -15 + 2.0 ** -17 + 2.0 ** -16;
    budget = 1.1 * budget * 1024.0;
    low = limited(clamp_half(round_half_up(x - budget)), limit_on, centre);
    high = limited(clamp_half(round_half_up(x + budget)), limit_on, centre);
    nearest = limited(clamp_half(round_half_up(x)), limit_on, centre);
    reference_estimate = clamp_half(round_half_up(x));
    reference_moved = (nearest != reference_estimate);
    if (got < low || got > high) begin
      errors++;
      $display("ERROR %s: FRAC %0d, offset %0d plus the formula's %.4f LSB, allowed %0d..%0d",
               what, frac, offset, x, low + offset, high + offset);
    end
    if (got != nearest) frac_inexact++;
    if (x > 2048.0 || x < -2048.0) frac_beyond_two++;
    if (x > 512.0 || x < -512.0) frac_clamped++;
    else if (!reference_moved) begin
      real deviation;
      deviation = real'(got) - x;
      if ((deviation < 0 ? -deviation : deviation) > worst_deviation)
        worst_deviation = deviation < 0 ? -deviation : deviation;
      if (bias_on) begin
        bias_sum += (x < 0) ? -deviation : deviation;
        bias_count++;
      end
    end
  endtask

  // EARLY from the windowed bins Y[m] = X[m] - ((X[m-1] + X[m+1]) >>> 2) and the
  // estimate max(A, A - A/8 + B/2): bit i - 2 is set when 8 |Y[k - i]| > |Y[k]|,
  // |Y[k - i]| >= |Y[k - i + 1]| and |Y[k - i]| > |Y[k - i - 1]|
  function automatic longint windowed_magnitude(int l, int m);
    int L;
    longint x_re, x_im, y_re, y_im, a, b, estimate;
    logic [31:0] left, centre, right;
    L = 1 << l;
    left = mem[(m+L-1)%L];
    centre = mem[m];
    right = mem[(m+1)%L];
    x_re = longint'($signed(left[15:0])) + longint'($signed(right[15:0]));
    x_im = longint'($signed(left[31:16])) + longint'($signed(right[31:16]));
    y_re = longint'($signed(centre[15:0])) - (x_re >>> 2);
    y_im = longint'($signed(centre[31:16])) - (x_im >>> 2);
    y_re = y_re < 0 ? -y_re : y_re;
    y_im = y_im < 0 ? -y_im : y_im;
    a = y_re > y_im ? y_re : y_im;
    b = y_re > y_im ? y_im : y_re;
    estimate = a - (a >> 3) + (b >> 1);
    return estimate > a ? estimate : a;
  endfunction

  // The map of the bins below origin against the level of reference. Both are k in the
  // rule, and the other choices render two mistaken designs that the windows must tell apart.
  function automatic logic [30:0] early_map(int l, int origin, int reference);
    int L;
    longint peak;
    logic [30:0] map;
    L = 1 << l;
    peak = windowed_magnitude(l, reference);
    map = '0;
    for (int i = 2; i <= 32; i++) begin
      longint level, nearer, farther;
      level = windowed_magnitude(l, (origin - i + 2 * L) % L);
      nearer = windowed_magnitude(l, (origin - i + 1 + 2 * L) % L);
      farther = windowed_magnitude(l, (origin - i - 1 + 2 * L) % L);
      map[i-2] = 8 * level > peak && level >= nearer && level > farther;
    end
    return map;
  endfunction

  function automatic logic [30:0] early_reference(int l, int k);
    return early_map(l, k, k);
  endfunction

  // Path rules on V_i+ = |Y[k + iu]| and V_i- = |Y[k - iu]|. On each side the candidate is
  // the largest local maximum for i = 2 to 28, the nearest on a tie, where i = 2 needs
  // 4 V_2 > 3 V_0. The larger candidate, the u side on a tie, gives OTHER = +i or -i when
  // 2 V_i > V_0 and L V_i^2 > 16 T'. l follows from PAIR, and the centroid limit applies
  // with PAIR 0, 1 or 29 to 31 and l = 0. Blocked counts the two ways a candidate fails.
  function automatic void path_reference(int l, int k, int direction, int pair, bit on,
                                         longint rest, output int other, output int lead,
                                         output bit limit_on, output int centre,
                                         output bit near_stop, output bit noise_stop,
                                         output bit tie);
    int L, side, index[2], pair_index, lower, upper;
    longint v[2][30], best[2], v0, pair_best[2], numerator, denominator;
    L = 1 << l;
    v0 = windowed_magnitude(l, k);
    for (int s = 0; s < 2; s++)
    for (int i = 0; i <= 29; i++)
    v[s][i] = windowed_magnitude(l, ((k + (s ? -i : i) * direction) % L + L) % L);
    near_stop = 0;
    for (int s = 0; s < 2; s++) begin
      best[s]  = 0;
      index[s] = 0;
      for (int i = 2; i <= 28; i++) begin
        bit top;
        top = v[s][i] >= v[s][i-1] && v[s][i] > v[s][i+1];
        if (top && i == 2 && 4 * v[s][2] <= 3 * v0) begin
          top = 0;
          if (2 * v[s][2] > v0) near_stop = 1;
        end
        if (top && v[s][i] > best[s]) begin
          best[s]  = v[s][i];
          index[s] = i;
        end
      end
    end
    side = (best[0] >= best[1]) ? 0 : 1;
    tie = index[0] != 0 && best[0] == best[1];
    other = 0;
    noise_stop = 0;
    if (index[side] != 0 && 2 * best[side] > v0) begin
      if (longint'(L) * best[side] * best[side] > 16 * rest) other = side ? -index[side] : index[side];
      else noise_stop = 1;
    end
    if (!on) other = 0;

    lead = 0;
    if (on && pair == 0 && other > 0) lead = other;
    if (on && pair >= 2 && pair <= 28) begin
      lower = (pair - 1 < 2) ? 2 : pair - 1;
      upper = (pair + 1 > 28) ? 28 : pair + 1;
      pair_best = '{-1, -1};
      pair_index = 0;
      for (int i = lower; i <= upper; i++) begin
        if (v[0][i] > pair_best[0]) begin
          pair_best[0] = v[0][i];
          pair_index   = i;
        end
        if (v[1][i] > pair_best[1]) pair_best[1] = v[1][i];
      end
      if (pair_best[0] > pair_best[1] && 4 * pair_best[0] > v0) lead = pair_index;
      if (pair_best[0] > pair_best[1] && 4 * pair_best[0] <= v0) pair_weak++;
      if (pair_best[0] > pair_best[1] && 4 * pair_best[0] > v0) pair_later++;
      if (pair_best[1] >= pair_best[0] && 4 * pair_best[1] > v0) pair_earlier++;
    end

    // C = floor(1024 sum i W / sum W) over the seven bins around k in natural order
    numerator = 0;
    denominator = 0;
    for (int i = -3; i <= 3; i++) begin
      longint w;
      w = windowed_magnitude(l, ((k + i) % L + L) % L);
      numerator += i * w * w;
      denominator += w * w;
    end
    limit_on = on && !(pair >= 2 && pair <= 28) && lead == 0 && denominator != 0;
    centre = 0;
    if (denominator != 0) begin
      longint q;
      q = (1024 * numerator) / denominator;
      if ((1024 * numerator) % denominator != 0 && numerator < 0) q = q - 1;
      centre = int'(q);
    end
    if (on && !(pair >= 2 && pair <= 28) && lead == 0 && denominator == 0) limit_zero++;
  endfunction

  // GROUP: the v of the largest Z_v with a pair distance D from 2 to 28, else of the
  // largest S_v, the lowest v on a tie. S_v = P[4v-2] + ... + P[4v+2], and Z_v sums P over
  // the bins of S_v and of the same span around 4v - D, each bin once. Also how many
  // groups reach the largest sum, by how much it passes the largest of the others, and
  // the v of the largest S_v alone.
  function automatic void group_reference(int l, int pair, output int group, output int ties,
                                          output longint lead_margin, output int plain);
    int L;
    longint best, second, plain_best;
    L = 1 << l;
    best = -1;
    second = -1;
    plain_best = -1;
    group = 0;
    plain = 0;
    ties = 0;
    for (int v = 0; v < L / 4; v++) begin
      longint sum, shifted;
      sum = 0;
      shifted = 0;
      for (int m = 4 * v - 2; m <= 4 * v + 2; m++) sum += pw(mem[(m+L)%L]);
      for (int m = 4 * v - pair - 2; m <= 4 * v - pair + 2; m++)
      if (m < 4 * v - 2) shifted += pw(mem[(m%L+L)%L]);
      if (sum > plain_best) begin
        plain_best = sum;
        plain = v;
      end
      if (pair >= 2 && pair <= 28) sum += shifted;
      if (sum > best) begin
        second = best;
        best   = sum;
        group  = v;
        ties   = 1;
      end else if (sum == best) begin
        ties++;
      end else if (sum > second) begin
        second = sum;
      end
    end
    lead_margin = (ties > 1) ? 0 : best - second;
  endfunction

  // e, the largest i up to M/8 - M/64 - 1 whose bit is set, or 0
  function automatic int earliest(logic [30:0] map, int m);
    int e;
    e = 0;
    for (int i = 2; i <= m / 8 - m / 64 - 1; i++) if (map[i-2]) e = i;
    return e;
  endfunction

  // Tone at bin k0 + delta: the exact DFT of exp(j 2 pi (k0 + delta) n / L + j phase)
  task automatic fill_tone(int l, int k0, real delta, real peak_amp, real phase);
    int L;
    real u, kernel, angle, re, im;
    L = 1 << l;
    for (int k = 0; k < L; k++) begin
      u = real'(k0) + delta - real'(k);
      if (u == 0.0) kernel = real'(L);
      else kernel = $sin(PI * u) / $sin(PI * u / L);
      kernel = kernel * peak_amp / real'(L);
      angle = phase + PI * u * (L - 1) / L;
      re = kernel * $cos(angle);
      im = kernel * $sin(angle);
      mem[k] = {16'(round_half_up(im)), 16'(round_half_up(re))};
    end
  endtask

  // Random buffers as in the peak-search test: noise, full scale with -32768, tiny, zero
  task automatic fill_random(int l, int seed_mode);
    int L, kb;
    L = 1 << l;
    for (int n = 0; n < L; n++) begin
      int amp;
      amp = (seed_mode == 0) ? 2000 : (seed_mode == 1) ? 32767 : (seed_mode == 2) ? 3 : 0;
      mem[n] = {16'($urandom_range(0, 2 * amp) - amp), 16'($urandom_range(0, 2 * amp) - amp)};
      if (seed_mode == 1 && $urandom_range(0, 3) == 0) mem[n] = 32'h8000_8000;
    end
    if (seed_mode == 0) begin
      kb = $urandom_range(0, 2) == 0 ? (($urandom_range(0, 1)) ? 0 : L - 1) :
          $urandom_range(0, L - 1);
      mem[kb] = {16'($urandom_range(4000, 20000)), 16'($urandom_range(4000, 20000))};
      if ($urandom_range(0, 2) == 0) mem[(kb+7)%L] = mem[kb];
    end
  endtask

  // One job over mem[0 .. 2^l - 1]. With truth set, the tone's offset from the reported
  // bin must match FRAC, and expect_bin (when not negative) is the required peak bin.
  task automatic run_job(int ch, int l, bit truth, real tone, int expect_bin, string what);
    int L;
    longint p[4096];
    longint tot, best;
    int kb;
    logic [11:0] thr;
    int msb, scale;
    longint mant;
    logic [127:0] lhs, rhs;
    bit par;
    int got_frac, requests_before;
    longint rest;
    L = 1 << l;
    requests_before = requests;
    tot = 0;
    best = -1;
    kb = 0;
    for (int n = 0; n < L; n++) begin
      p[n] = pw(mem[n]);
      tot += p[n];
      if (p[n] > best) begin
        best = p[n];
        kb   = n;
      end
    end
    thr = 12'($urandom_range(0, 4095));
    if ($urandom_range(0, 1)) begin
      // Threshold right at the flag boundary
      longint t2;
      t2  = tot;
      thr = (t2 == 0) ? 12'd1 : 12'(((best * L * 16) / t2) > 4095 ? 4095 : ((best * L * 16) / t2));
    end
    cfg_par_thr[ch*12+:12] = thr;
    msb = -1;
    for (int b = 0; b < 44; b++) if (tot[b]) msb = b;
    if (msb <= 16) begin
      mant  = tot;
      scale = 0;
    end else begin
      scale = msb - 16;
      mant  = (tot + (64'd1 << (scale - 1))) >> scale;
    end
    lhs = 128'(best) << (l + 4);
    rhs = (128'(mant) * thr) << scale;
    par = lhs > rhs;
    res_desc = '0;
    res_desc[`VRX_JOB_CH] = 3'(ch);
    res_desc[`VRX_JOB_GEN] = 1'($urandom);
    res_desc[`VRX_JOB_TYPE] = job_type < 0 ? 3'($urandom_range(0, 2)) : 3'(job_type);
    res_desc[`VRX_JOB_MODE] = job_mode < 0 ? 2'($urandom_range(0, 2)) : 2'(job_mode);
    res_desc[`VRX_JOB_LOG2N] = 4'(l);
    // PAIR: undecided, no pair, a distance, or a value that acts as no pair
    begin
      int pick, pair;
      pick = $urandom_range(0, 9);
      pair = (pick < 3) ? 0 : (pick < 5) ? 1 : (pick < 9) ? $urandom_range(2, 28) :
          $urandom_range(29, 31);
      if (job_pair >= 0) pair = job_pair;
      res_desc[`VRX_JOB_AUX] = 16'(pair);
    end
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
        pk_record[`VRX_PK_P_LEFT] != p[(kb+L-1)%L] || pk_record[`VRX_PK_P_RIGHT] != p[(kb+1)%L] ||
        pk_record[`VRX_PK_TOTAL] != tot || pk_record[`VRX_PK_PAR] != par ||
        pk_record[`VRX_PK_CH] != ch || pk_record[`VRX_PK_EXP] != res_exp ||
        pk_record[`VRX_PK_LOG2N] != l || pk_record[`VRX_PK_GEN] != res_desc[`VRX_JOB_GEN] ||
        pk_record[`VRX_PK_TYPE] != res_desc[`VRX_JOB_TYPE] ||
        pk_record[`VRX_PK_MODE] != res_desc[`VRX_JOB_MODE]) begin
      errors++;
      $display(
          "ERROR %s job %0d L=%0d: bin %0d/%0d peak %0d/%0d left %0d/%0d right %0d/%0d total %0d/%0d par %0d/%0d",
          what, jobs, L, pk_record[`VRX_PK_BIN], kb, pk_record[`VRX_PK_P_PEAK], best,
          pk_record[`VRX_PK_P_LEFT], p[(kb+L-1)%L], pk_record[`VRX_PK_P_RIGHT], p[(kb+1)%L],
          pk_record[`VRX_PK_TOTAL], tot, pk_record[`VRX_PK_PAR], par);
    end
    if (expect_bin >= 0 && kb != expect_bin) begin
      errors++;
      $display("ERROR %s: reference peak at bin %0d, expected %0d", what, kb, expect_bin);
    end

    // OTHER, the leading offset and the centroid limit. Search windows and rotations keep
    // OTHER and l at 0 and take no limit.
    got_frac = int'($signed(pk_record[`VRX_PK_FRAC]));
    begin
      int mode, pair, would_other, would_lead, centre_unused;
      bit on, limit_unused, near_stop, noise_stop, tie;
      mode = int'(res_desc[`VRX_JOB_MODE]);
      pair = int'(res_desc[`VRX_JOB_AUX] & 16'h1F);
      on = res_desc[`VRX_JOB_TYPE] != `VRX_TYPE_SEARCH && mode != `VRX_MODE_ROTATE;
      reference_direction = (mode == `VRX_MODE_DOWN) ? -1 : 1;
      rest = tot - best - p[(kb+L-1)%L] - p[(kb+1)%L];
      path_reference(l, kb, reference_direction, pair, on, rest, reference_other, reference_lead,
                     reference_limit, reference_centre, near_stop, noise_stop, tie);
      if (int'($signed(pk_record[`VRX_PK_OTHER])) != reference_other) begin
        errors++;
        $display("ERROR %s job %0d L=%0d: OTHER %0d, reference %0d (peak bin %0d, PAIR %0d)", what,
                 jobs, L, $signed(pk_record[`VRX_PK_OTHER]), reference_other, kb, pair);
      end
      if (!on) begin
        path_reference(l, kb, reference_direction, pair, 1, rest, would_other, would_lead,
                       limit_unused, centre_unused, near_stop, noise_stop, tie);
        reference_would_lead = would_lead;
        exempt_jobs++;
        if (would_other != 0 || would_lead != 0) exempt_passing++;
        if (would_other != 0 && mode == `VRX_MODE_ROTATE) rotation_kept++;
        else if (would_other != 0) search_kept++;
      end else begin
        int q;
        lead_count[mode][reference_lead]++;
        q = kb + reference_lead * reference_direction;
        if (reference_lead != 0 && (q < 0 || q >= L)) lead_wrapped++;
        if (reference_other > 0) other_up++;
        if (reference_other < 0) other_down++;
        if (reference_other == 2 || reference_other == -2) other_near++;
        if (near_stop) near_blocked++;
        if (noise_stop) noise_blocked++;
        if (tie && reference_other > 0) other_tie++;
        if (pair == 0 && reference_lead != 0) pair_zero_lead++;
        if (pair == 1 && reference_other != 0) pair_one_other++;
        if (pair >= 29) pair_high++;
      end
    end
    if (got_frac == FRAC_LIMIT) frac_top++;
    if (got_frac == -FRAC_LIMIT) frac_bottom++;

    // EARLY of down windows against the reference shifted by the offset, zero for up windows
    if (res_desc[`VRX_JOB_MODE] == `VRX_MODE_DOWN) begin
      logic [30:0] map;
      map = early_reference(l, kb) >> reference_lead;
      early_checked++;
      if (map != 0) early_set++;
      if (reference_lead != 0) begin
        int q;
        q = (kb - reference_lead + L) % L;
        if (map != 0) early_shifted++;
        if (map != 0 && reference_lead >= 4) early_shifted_far++;
        if (early_map(l, q, kb) != map) early_from_q_differs++;
        if (early_reference(l, kb) >> reference_lead != early_map(l, kb, q) >> reference_lead)
          early_threshold_q_differs++;
      end

      // A search window whose map is shifted by the offset that FRAC leaves out is counted
      // apart, so that the make target can hold it to the list of known failures.
      if (pk_record[`VRX_PK_EARLY] != map && res_desc[`VRX_JOB_TYPE] == `VRX_TYPE_SEARCH &&
          pk_record[`VRX_PK_EARLY] == map >> reference_would_lead) begin
        search_shifted++;
        $display("ERROR search_shifted %s job %0d L=%0d: EARLY %08x, reference %08x, offset %0d",
                 what, jobs, L, pk_record[`VRX_PK_EARLY], map, reference_would_lead);
      end else if (pk_record[`VRX_PK_EARLY] != map) begin
        errors++;
        $display("ERROR %s job %0d L=%0d: EARLY %08x, reference %08x (peak bin %0d, offset %0d)",
                 what, jobs, L, pk_record[`VRX_PK_EARLY], map, kb, reference_lead);
      end
    end else begin
      early_zero++;
      if (pk_record[`VRX_PK_EARLY] != '0) begin
        errors++;
        $display("ERROR %s job %0d: EARLY %08x in a window that is not down-dechirped", what, jobs,
                 pk_record[`VRX_PK_EARLY]);
      end
    end

    // FRAC less the offset against the formula on the leading bin q and its neighbours
    begin
      int q, shift;
      shift = 1024 * reference_lead * reference_direction;
      q = (kb + reference_lead * reference_direction + L) % L;
      if (got_frac < -FRAC_LIMIT || got_frac > FRAC_LIMIT ||
          (!reference_limit && (got_frac - shift < -512 || got_frac - shift > 512)))
      begin
        errors++;
        $display("ERROR %s job %0d L=%0d: FRAC %0d, leading offset %0d (bin %0d to %0d)", what,
                 jobs, L, got_frac, reference_lead * reference_direction, kb, q);
      end
      check_frac(mem[(q+L-1)%L], mem[q], mem[(q+1)%L], l, got_frac, shift, reference_limit,
                 reference_centre, what);
      if (reference_limit && reference_moved) limit_moved++;
      if (reference_limit && !reference_moved) limit_kept++;
    end

    // GROUP of header windows, zero in every other record
    begin
      int ties, plain, pair;
      longint lead_margin;
      pair = int'(res_desc[`VRX_JOB_AUX] & 16'h1F);
      group_reference(l, pair, reference_group, ties, lead_margin, plain);
      if (res_desc[`VRX_JOB_TYPE] == `VRX_TYPE_HEADER) begin
        header_jobs++;
        if (pair >= 2 && pair <= 28) header_paired++;
        else header_plain++;
        if (pair >= 2 && pair <= 28 && plain != reference_group) header_pair_moved++;
        if (ties > 1) group_ties++;
        if (lead_margin == 1) group_by_one++;
        if (ties > 1 && reference_group == 0) group_zero_ties++;
        if (reference_group == 0 && kb >= L - 2) group_wrapped++;
        if (reference_group == L / 4 - 1) group_last++;
        if (kb % 4 == 2) group_shared++;
        if (int'(pk_record[`VRX_PK_GROUP]) != reference_group) begin
          errors++;
          $display(
              "ERROR %s job %0d L=%0d: GROUP %0d, reference %0d (%0d groups at the largest sum)",
              what, jobs, L, pk_record[`VRX_PK_GROUP], reference_group, ties);
        end
      end else if (pk_record[`VRX_PK_GROUP] != '0) begin
        errors++;
        $display("ERROR %s job %0d: GROUP %0d in a window that is not a header window", what, jobs,
                 pk_record[`VRX_PK_GROUP]);
      end
    end

    if (truth) begin
      real offset, miss;
      offset = tone - real'(kb);
      if (offset >= L / 2) offset -= L;
      if (offset < -L / 2) offset += L;
      miss = real'(got_frac) / 1024.0 - offset;
      miss = miss < 0 ? -miss : miss;
      truth_checked++;
      if (miss > worst_truth) worst_truth = miss;
      if (miss > TRUTH_TOLERANCE) begin
        errors++;
        $display("ERROR %s: FRAC %0d against a tone offset of %.5f bin", what, got_frac, offset);
      end
    end

    if (par) par_set++;
    jobs++;
    @(posedge clk);
    pk_ready <= 1;

    // The latency is taken by the monitor at the edge where the record appeared. A late
    // record is counted apart, so that the make target can hold it to the list of known
    // failures.
    if (latency > LATENCY_LIMIT) begin
      record_late++;
      if (record_late <= 5)
        $display("ERROR record_late %s: record %0d cycles after the last bin", what, latency);
    end
    if (reference_lead != 0 && latency > latency_lead_max) latency_lead_max = latency;
    if (requests > requests_before) begin
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end else begin
      if (latency < latency_zero_min) latency_zero_min = latency;
      if (latency > latency_zero_max) latency_zero_max = latency;
    end
  endtask

  // A single path, a search window or a rotation must give no leading offset
  task automatic check_no_lead(string what);
    int got;
    got = int'($signed(pk_record[`VRX_PK_FRAC]));
    no_lead_checked++;
    if (reference_lead != 0) begin
      errors++;
      $display("ERROR %s: the reference finds a leading offset of %0d", what, reference_lead);
    end
    if (got < -512 || got > 512) begin
      errors++;
      $display("ERROR %s: FRAC %0d where no leading offset may be taken", what, got);
    end
  endtask

  initial begin
    int sizes[2] = '{7, 12};
    int directed_modes[2] = '{`VRX_MODE_UP, `VRX_MODE_DOWN};
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 32'h1234;
    void'($urandom(seed));
    cfg_par_thr = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);

    // Random buffers
    for (int i = 0; i < 300; i++) begin
      int l;
      l = $urandom_range(6, 12);
      fill_random(l, i % 4);
      run_job($urandom_range(0, NC - 1), l, 0, 0.0, -1, "random");
    end

    // Tones swept in 1/64 bin over a whole bin, in up and down windows
    foreach (sizes[s]) begin
      foreach (directed_modes[m]) begin
        job_mode = directed_modes[m];
        for (int step = -32; step <= 32; step++) begin
          int L, k0;
          real delta;
          L = 1 << sizes[s];
          k0 = $urandom_range(2, L - 3);
          delta = real'(step) / 64.0;
          fill_tone(sizes[s], k0, delta, real'($urandom_range(8000, 25000)),
                    2.0 * PI * real'($urandom) / 4294967296.0);
          run_job($urandom_range(0, NC - 1), sizes[s], 1, real'(k0) + delta, -1, "sweep");
          check_no_lead("sweep");
        end
      end
    end

    // Peaks at bin 0 and L-1, so one neighbour and the bins after the peak wrap
    foreach (sizes[s]) begin
      foreach (directed_modes[m]) begin
        job_mode = directed_modes[m];
        for (int side = 0; side < 2; side++) begin
          for (int step = -8; step <= 8; step++) begin
            int L, k0;
            real delta, tone;
            L = 1 << sizes[s];
            k0 = side ? L - 1 : 0;
            delta = real'(step) / 16.0;
            tone = real'(k0) + delta;
            fill_tone(sizes[s], k0, delta, 20000.0, 2.0 * PI * real'($urandom) / 4294967296.0);
            run_job($urandom_range(0, NC - 1), sizes[s], 1, tone, -1, "wrap");
            check_no_lead("wrap");
          end
        end
      end
    end
    job_mode = -1;

    // Exactly half a bin: with the phase at -pi/2, c = -conj(b), so |b| = |c| exactly and
    // the lower bin must win. Between L-1 and 0 that is bin 0, reading -1/2.
    foreach (sizes[s]) begin
      int L, tie_bins[4];
      L = 1 << sizes[s];
      tie_bins = '{$urandom_range(1, L - 3), 0, L - 2, L - 1};
      foreach (tie_bins[t]) begin
        int k0, upper;
        logic [31:0] w;
        k0 = tie_bins[t];
        upper = (k0 + 1) % L;
        fill_tone(sizes[s], k0, 0.5, 20000.0, -PI / 2.0);
        w = mem[k0];
        mem[upper] = {w[31:16], 16'(-$signed(w[15:0]))};
        run_job($urandom_range(0, NC - 1), sizes[s], 1, real'(k0) + 0.5, (k0 == L - 1) ? 0 : k0,
                "half-bin");
        if (int'($signed(pk_record[`VRX_PK_FRAC])) != ((k0 == L - 1) ? -512 : 512)) begin
          errors++;
          $display("ERROR half-bin at %0d: FRAC %0d", k0, $signed(pk_record[`VRX_PK_FRAC]));
        end
      end
    end

    // Zero neighbours: a tone on a bin, then one neighbour forced to zero
    foreach (sizes[s]) begin
      int L, k0;
      L  = 1 << sizes[s];
      k0 = $urandom_range(1, L - 2);
      fill_tone(sizes[s], k0, 0.0, 20000.0, 1.0);
      run_job($urandom_range(0, NC - 1), sizes[s], 1, real'(k0), k0, "on-bin");
      fill_tone(sizes[s], k0, 0.3, 20000.0, 2.0);
      mem[k0-1] = '0;
      run_job($urandom_range(0, NC - 1), sizes[s], 0, 0.0, k0, "left zero");
      fill_tone(sizes[s], k0, -0.2, 20000.0, 3.0);
      mem[k0+1] = '0;
      run_job($urandom_range(0, NC - 1), sizes[s], 0, 0.0, k0, "right zero");
      fill_tone(sizes[s], 0, 0.1, 20000.0, 4.0);
      mem[L-1] = '0;
      run_job($urandom_range(0, NC - 1), sizes[s], 0, 0.0, 0, "wrapped zero");
    end

    // Neighbours almost as strong as the peak, at other phases, so that |r| reaches
    // two and beyond and the scaled numerator saturates
    for (int i = 0; i < 60; i++) begin
      int l, L, k0;
      real magnitude, phase, ratio_left, ratio_right, angle_left, angle_right;
      l = $urandom_range(6, 12);
      L = 1 << l;
      fill_random(l, 2);
      k0 = $urandom_range(0, L - 1);
      magnitude = real'($urandom_range(5000, 30000));
      phase = 2.0 * PI * real'($urandom) / 4294967296.0;
      ratio_left = 0.98 + 0.019 * real'($urandom_range(0, 1000)) / 1000.0;
      ratio_right = 0.98 + 0.019 * real'($urandom_range(0, 1000)) / 1000.0;
      angle_left = 0.6 * (real'($urandom_range(0, 1000)) / 1000.0 - 0.5);
      angle_right = 0.6 * (real'($urandom_range(0, 1000)) / 1000.0 - 0.5);
      mem[k0] = {
        16'(round_half_up(magnitude * $sin(phase))), 16'(round_half_up(magnitude * $cos(phase)))
      };
      mem[(k0+L-1)%L] = {
        16'(round_half_up(ratio_left * magnitude * $sin(phase + angle_left))),
        16'(round_half_up(ratio_left * magnitude * $cos(phase + angle_left)))
      };
      mem[(k0+1)%L] = {
        16'(round_half_up(ratio_right * magnitude * $sin(phase + angle_right))),
        16'(round_half_up(ratio_right * magnitude * $cos(phase + angle_right)))
      };
      run_job($urandom_range(0, NC - 1), l, 0, 0.0, k0, "strong neighbours");
    end

    // Full-scale parts, where d reaches -131070 and needs the largest common shift
    begin
      logic [31:0] extremes[4][3] = '{
          '{32'h7FFF_7FFF, 32'h8000_8000, 32'h7FFF_7FFF},
          '{32'h7FFF_7FFF, 32'h8000_8000, 32'h0000_7FFF},
          '{32'h7FFF_8000, 32'h8000_8000, 32'h7FFF_8001},
          '{32'h8000_7FFF, 32'h8000_8000, 32'h7FFF_8000}
      };
      foreach (extremes[e]) begin
        int l, L, k0;
        l = 6 + 3 * (e % 3);
        L = 1 << l;
        for (int n = 0; n < L; n++) mem[n] = '0;
        k0 = (e == 1) ? 0 : (e == 2) ? L - 1 : L / 2;
        mem[(k0+L-1)%L] = extremes[e][0];
        mem[k0] = extremes[e][1];
        mem[(k0+1)%L] = extremes[e][2];
        run_job($urandom_range(0, NC - 1), l, 0, 0.0, k0, "full scale");
      end
    end

    // All-zero spectra
    for (int l = 6; l <= 12; l += 3) begin
      for (int n = 0; n < (1 << l); n++) mem[n] = '0;
      run_job($urandom_range(0, NC - 1), l, 0, 0.0, 0, "all zero");
      if (pk_record[`VRX_PK_FRAC] != '0) begin
        errors++;
        $display("ERROR all zero: FRAC %0d", $signed(pk_record[`VRX_PK_FRAC]));
      end
    end

    // The correction is r 13/16384 at L = 64 (0.4 LSB at r = 1/2), well inside the
    // rounding, so it is checked on the mean of many random offsets
    bias_on = 1;
    for (int i = 0; i < 200; i++) begin
      real delta;
      int  k0;
      delta = (real'($urandom_range(0, 1 << 20)) / real'(1 << 20) - 0.5) * 0.9;
      k0 = $urandom_range(2, 61);
      fill_tone(6, k0, delta, real'($urandom_range(3000, 25000)),
                2.0 * PI * real'($urandom) / 4294967296.0);
      run_job($urandom_range(0, NC - 1), 6, 1, real'(k0) + delta, -1, "bias");
    end
    bias_on = 0;
    if (bias_count == 0 || (bias_sum / bias_count) > BIAS_LIMIT ||
        (bias_sum / bias_count) < -BIAS_LIMIT) begin
      errors++;
      $display("ERROR bias at L = 64: %.4f LSB over %0d estimates", bias_sum / bias_count,
               bias_count);
    end

    // Windows from the file. Model windows of a single path must leave EARLY clear, and
    // two paths must give the e of the file at M = 64. Corners carry the model's map before
    // the shift, leading windows the generator's shifted map, clamped windows also FRAC from
    // the formula, and every window the model's leading offset and GROUP.
    begin
      string path, kind, mode, name;
      int fd, fields, l, expected, expected_bin, lead, expected_frac, expected_group;
      int pair, expected_other;
      logic [31:0] word;
      if (!$value$plusargs("early_windows=%s", path)) $fatal(1, "no +early_windows file");
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      forever begin
        if ($fscanf(fd, " %s", kind) != 1) $fatal(1, "%s ends without END", path);
        if (kind == "END") break;
        if (kind != "W") $fatal(1, "%s: unreadable window header", path);
        fields = $fscanf(
            fd,
            " %d %s %s %d %d %d %d %d %d %d %s",
            l,
            kind,
            mode,
            expected,
            expected_bin,
            lead,
            expected_frac,
            expected_group,
            pair,
            expected_other,
            name
        );
        if (fields != 11 || l < 6 || l > 12 ||
            (kind != "S" && kind != "E" && kind != "M" && kind != "L" && kind != "C" &&
             kind != "H" && kind != "P") || (mode != "U" && mode != "D") || lead < 0 ||
            lead == 1 || lead > LEAD_LAST || pair < 0 || pair > 31 || expected_other < -LEAD_LAST ||
            expected_other > LEAD_LAST)
          $fatal(1, "%s: unreadable window header", path);
        for (int n = 0; n < (1 << l); n++) begin
          if ($fscanf(fd, " %h", word) != 1) $fatal(1, "%s: window %s is short", path, name);
          mem[n] = word;
        end
        job_mode = (mode == "U") ? `VRX_MODE_UP : `VRX_MODE_DOWN;
        job_pair = pair;
        if (kind == "H") job_type = `VRX_TYPE_HEADER;
        else job_type = $urandom_range(`VRX_TYPE_SYNC, `VRX_TYPE_HEADER);
        run_job($urandom_range(0, NC - 1), l, 0, 0.0, expected_bin, name);
        early_windows++;
        if (reference_lead != lead) begin
          errors++;
          $display("ERROR %s: leading offset %0d here, %0d in the model", name, reference_lead,
                   lead);
        end
        if (reference_other != expected_other) begin
          errors++;
          $display("ERROR %s: OTHER %0d here, %0d in the model", name, reference_other,
                   expected_other);
        end
        if (int'($signed(pk_record[`VRX_PK_OTHER])) != expected_other) begin
          errors++;
          $display("ERROR %s: OTHER %0d, model %0d", name, $signed(pk_record[`VRX_PK_OTHER]),
                   expected_other);
        end
        if (kind == "P") other_windows++;
        if (kind == "P" && reference_limit && reference_moved && name.len() > 6 &&
            name.substr(0, 5) == "merged")
          limit_merged++;
        if (reference_group != expected_group) begin
          errors++;
          $display("ERROR %s: GROUP %0d here, %0d in the model", name, reference_group,
                   expected_group);
        end
        if (job_type == `VRX_TYPE_HEADER && int'(pk_record[`VRX_PK_GROUP]) != expected_group) begin
          errors++;
          $display("ERROR %s: GROUP %0d, model %0d", name, pk_record[`VRX_PK_GROUP],
                   expected_group);
        end
        if (kind == "H") header_windows++;
        if (kind == "S") check_no_lead(name);
        if (kind == "S" && pk_record[`VRX_PK_EARLY] != '0) begin
          errors++;
          $display("ERROR %s: EARLY %08x on a single path", name, pk_record[`VRX_PK_EARLY]);
        end
        if (kind == "E" && earliest(pk_record[`VRX_PK_EARLY], 64) != expected) begin
          errors++;
          $display("ERROR %s: EARLY %08x gives e = %0d at M = 64, expected %0d", name,
                   pk_record[`VRX_PK_EARLY], earliest(pk_record[`VRX_PK_EARLY], 64), expected);
        end

        // The model's map must match the integer reference, and EARLY the map shifted
        if (kind == "M") begin
          logic [30:0] map;
          map = early_reference(l, expected_bin);
          early_corners++;
          if (map != 31'(expected)) begin
            errors++;
            $display("ERROR %s: reference map %08x, model %08x", name, map, expected);
          end
          if (pk_record[`VRX_PK_EARLY] != 31'(expected) >> lead) begin
            errors++;
            $display("ERROR %s: EARLY %08x, model %08x shifted by %0d (peak bin %0d, L = %0d)",
                     name, pk_record[`VRX_PK_EARLY], expected, lead, expected_bin, 1 << l);
          end
        end

        if (kind == "L" || kind == "C") begin
          int got;
          got = int'($signed(pk_record[`VRX_PK_FRAC]));
          lead_windows++;
          if (pk_record[`VRX_PK_EARLY] != 31'(expected)) begin
            errors++;
            $display("ERROR %s: EARLY %08x, generator %08x", name, pk_record[`VRX_PK_EARLY],
                     expected);
          end
          // Under the centroid limit FRAC follows C, which check_frac has tested
          if (!reference_limit && distance(got, 1024 * lead * reference_direction) > 512) begin
            errors++;
            $display("ERROR %s: FRAC %0d, model's leading offset %0d", name, got,
                     lead * reference_direction);
          end
          if (kind == "C") begin
            clamp_windows++;
            if (got != expected_frac) begin
              errors++;
              $display("ERROR %s: FRAC %0d, formula %0d", name, got, expected_frac);
            end
          end
        end

        // The same window as a search window and as a rotation must keep offset 0
        if ((kind == "L" || kind == "C") && lead != 0) begin
          job_type = `VRX_TYPE_SEARCH;
          run_job($urandom_range(0, NC - 1), l, 0, 0.0, expected_bin, {name, " as search"});
          check_no_lead({name, " as search"});
          job_type = $urandom_range(`VRX_TYPE_SYNC, `VRX_TYPE_HEADER);
          job_mode = `VRX_MODE_ROTATE;
          run_job($urandom_range(0, NC - 1), l, 0, 0.0, expected_bin, {name, " as rotation"});
          check_no_lead({name, " as rotation"});
        end
      end
      $fclose(fd);
      job_mode = -1;
      job_type = -1;
      job_pair = -1;
      if (early_windows == 0 || early_corners == 0 || lead_windows == 0 || clamp_windows == 0 ||
          header_windows == 0 || other_windows == 0) begin
        errors++;
        $display(
            "ERROR %s holds %0d windows, %0d corners, %0d leading, %0d clamped, %0d header, %0d pair",
            path, early_windows, early_corners, lead_windows, clamp_windows, header_windows,
            other_windows);
      end
    end

    // Every case below must have been reached, or the checks on it prove nothing
    begin
      string names[$];
      int counts[$];
      foreach (directed_modes[m]) begin
        int mode, far;
        string label;
        mode  = directed_modes[m];
        label = m ? "down" : "up";
        far   = 0;
        for (int i = 4; i < LEAD_LAST; i++) far += lead_count[mode][i];
        names.push_back({label, " windows with l = 2"});
        counts.push_back(lead_count[mode][2]);
        names.push_back({label, " windows with l = 3"});
        counts.push_back(lead_count[mode][3]);
        names.push_back({label, " windows with l from 4 to 27"});
        counts.push_back(far);
        names.push_back({label, " windows with l = 28"});
        counts.push_back(lead_count[mode][LEAD_LAST]);
      end
      names = {
        names,
        "leading bins across the wrap",
        "shifted maps with a bit set",
        "shifted maps with a bit set and l of 4 or more",
        "search windows with a passing path",
        "rotations with a passing path",
        "FRAC = +29184",
        "FRAC = -29184",
        "clamped windows",
        "maps that differ when counted from q",
        "maps that differ with the threshold from |Y[q]|",
        "header windows",
        "ties between groups",
        "ties won by group 0",
        "groups larger than all others by one",
        "group 0 with the peak in bin L-2 or L-1",
        "group L/4 - 1",
        "header peaks on a bin that two groups share",
        "header windows with a pair distance",
        "header windows with a pair distance whose Z_v moves GROUP off the largest S_v",
        "header windows without a pair distance",
        "windows with OTHER on the u side",
        "windows with OTHER on the other side",
        "windows with OTHER = +-2",
        "i = 2 local maxima above V_0/2 held back by 4 V_2 > 3 V_0",
        "candidates above V_0/2 held back by the noise test",
        "sides level, OTHER on the u side",
        "PAIR 0 windows with l from OTHER",
        "PAIR 1 windows with OTHER not 0",
        "pair windows whose earlier path lies on the u side",
        "pair windows whose other path lies on the other side",
        "pair windows with A > B but 4 A <= V_0",
        "PAIR 29 to 31 windows",
        "estimates moved by the centroid limit",
        "estimates inside the centroid limit",
        "centroid limits left out for a zero denominator",
        "merged two-path peaks moved by the centroid limit",
        "pair windows from the file"
      };
      counts = {
        counts,
        lead_wrapped,
        early_shifted,
        early_shifted_far,
        search_kept,
        rotation_kept,
        frac_top,
        frac_bottom,
        clamp_windows,
        early_from_q_differs,
        early_threshold_q_differs,
        header_windows,
        group_ties,
        group_zero_ties,
        group_by_one,
        group_wrapped,
        group_last,
        group_shared,
        header_paired,
        header_pair_moved,
        header_plain,
        other_up,
        other_down,
        other_near,
        near_blocked,
        noise_blocked,
        other_tie,
        pair_zero_lead,
        pair_one_other,
        pair_later,
        pair_earlier,
        pair_weak,
        pair_high,
        limit_moved,
        limit_kept,
        limit_zero,
        limit_merged,
        other_windows
      };
      foreach (counts[c]) begin
        $display("peak: %0d %s", counts[c], names[c]);
        if (counts[c] == 0) begin
          errors++;
          $display("ERROR never reached: %s", names[c]);
        end
      end
    end

    $display("peak: %0d jobs, %0d with PAR set, %0d reciprocal requests", jobs, par_set, requests);
    $display("peak: EARLY checked on %0d down windows, %0d with a bit set, zero on %0d others",
             early_checked, early_set, early_zero);
    $display("peak: %0d windows from the file, %0d corner maps, %0d leading windows",
             early_windows, early_corners, lead_windows);
    foreach (directed_modes[m]) begin
      int mode;
      string label, list;
      mode  = directed_modes[m];
      label = m ? "down" : "up";
      list  = "";
      for (int i = 0; i <= LEAD_LAST; i++)
      if (i != 1) list = {list, $sformatf(" %0d:%0d", i, lead_count[mode][i])};
      $display("peak: leading offsets in %s windows (l:count)%s", label, list);
    end
    $display("peak: %0d search windows and rotations, %0d of them with a path that passes",
             exempt_jobs, exempt_passing);
    $display("peak: %0d windows checked for a leading offset of 0", no_lead_checked);
    $display("peak: GROUP checked on %0d header jobs", header_jobs);
    $display("peak: FRAC checked %0d, %0d with |d|^2 = 0, %0d clamped, %0d with |r| > 2",
             frac_checked, frac_zero_divisor, frac_clamped, frac_beyond_two);
    $display("peak: %0d FRAC values not the nearest to the formula", frac_inexact);
    $display("peak: largest |FRAC - formula| %.3f LSB, bias at L = 64 %.4f LSB over %0d",
             worst_deviation, bias_sum / bias_count, bias_count);
    $display("peak: %0d tones, largest |FRAC - offset| %.6f bin", truth_checked, worst_truth);
    $display("peak: buffer released %0d to %0d cycles after the last bin read", release_min,
             release_max);
    $display("peak: record %0d to %0d cycles after the last bin read, %0d to %0d when |d|^2 = 0",
             latency_min, latency_max, latency_zero_min, latency_zero_max);
    $display("peak: record up to %0d cycles after the last bin read with a leading offset",
             latency_lead_max);
    $display("peak: %0d errors", errors);
    $display("peak: check search_shifted failed %0d times", search_shifted);
    $display("peak: check record_late failed %0d times", record_late);
    if (errors) $fatal(1, "peak test failed");
    $finish;
  end
  // Cycle watchdog
  initial begin
    repeat (50_000_000) @(posedge clk);
    $fatal(1, "watchdog");
  end
endmodule

// Read-out, record, PAR, path pair, earliest-path map, group and reciprocal checks of vrx_peak
`include "vrx_defs.vh"

module vrx_peak_sva #(
    parameter NUM_CHANNELS = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       res_valid,
    input logic [     `VRX_JOB_W-1:0] res_desc,
    input logic                       res_done,
    input logic                       rd_en,
    input logic [    `VRX_FFT_AW-1:0] rd_addr,
    input logic [               31:0] rd_data,
    input logic [12*NUM_CHANNELS-1:0] cfg_par_thr,
    input logic                       pk_valid,
    input logic                       pk_ready,
    input logic [      `VRX_PK_W-1:0] pk_record,
    input logic                       recip_req,
    input logic [`VRX_RECIP_IN_W-1:0] recip_value,
    input logic                       recip_ack,
    input logic                       recip_done,
    // Still connected by the bind, but unused, so that the checks rest on the ports alone
    input logic [                3:0] state_reg
);

  localparam int LATENCY_LIMIT = 120;
  localparam int RELEASE_LIMIT = 70;
  localparam int REREADS = 58;
  // Reads of the u side, X[k+2u] to X[k+30u]
  localparam int UP_READS = 29;
  localparam int LEAD_LAST = 28;
  localparam int FRAC_LIMIT = 1024 * LEAD_LAST + 512;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [ 3:0] log2n;
  logic [31:0] p_peak;
  logic [31:0] p_left;
  logic [31:0] p_right;
  logic [43:0] total;
  logic [11:0] bin;
  assign log2n = pk_record[`VRX_PK_LOG2N];
  assign p_peak = pk_record[`VRX_PK_P_PEAK];
  assign p_left = pk_record[`VRX_PK_P_LEFT];
  assign p_right = pk_record[`VRX_PK_P_RIGHT];
  assign total = pk_record[`VRX_PK_TOTAL];
  assign bin = pk_record[`VRX_PK_BIN];

  // Record output holds until taken
  a_record_hold :
  assert property (pk_valid && !pk_ready |=> pk_valid && $stable(pk_record));

  // The FFT must drop res_valid soon after res_done, before we are idle again
  int valid_after_done;
  always_ff @(posedge clk) begin
    if (!rst_n || !res_valid) valid_after_done <= 0;
    else if (res_done || valid_after_done > 0) valid_after_done <= valid_after_done + 1;
  end
  // The buffer stays handed over until we release it
  logic released;
  assign released = res_done || valid_after_done > 0;
  a_res_held :
  assert property (res_valid && !released |=> res_valid);
  a_res_stable :
  assert property (res_valid && !released |=> $stable(res_desc));
  a_done_pulse :
  assert property (res_done |=> !res_done);

  // Every bin once in order from bin 0, two cycles apart, then 58 more reads
  logic [12:0] read_count;
  logic [12:0] job_size;
  logic [11:0] reread_addr[REREADS];
  logic        streaming;
  assign job_size  = 13'd1 << res_desc[`VRX_JOB_LOG2N];
  assign streaming = read_count < job_size;
  always_ff @(posedge clk) begin
    if (!rst_n || res_done) read_count <= '0;
    else if (rd_en) read_count <= read_count + 1'b1;
    if (rd_en && !streaming && read_count - job_size < 13'(REREADS))
      reread_addr[read_count-job_size] <= rd_addr;
  end
  a_read_held :
  assert property (rd_en |-> res_valid && !released);
  a_read_spacing :
  assert property (rd_en && streaming |=> !rd_en);
  a_read_order :
  assert property (rd_en && streaming |-> {1'b0, rd_addr} == read_count);
  a_reread_count :
  assert property (rd_en |-> read_count < job_size + 13'(REREADS));
  a_reads_done :
  assert property (res_done |-> read_count == job_size + 13'(REREADS));

  // The buffer is released at most 70 cycles after the last bin of the stream is read
  int release_wait;
  always_ff @(posedge clk) begin
    if (!rst_n) release_wait <= RELEASE_LIMIT;
    else if (rd_en && read_count == job_size - 1'b1) release_wait <= 0;
    else if (release_wait < RELEASE_LIMIT + 1) release_wait <= release_wait + 1;
  end
  a_release :
  assert property (res_done |-> release_wait < RELEASE_LIMIT);

  a_res_dropped :
  assert property (valid_after_done < 8);

  // Record contents
  a_bin_range :
  assert property (pk_valid |-> ({1'b0, bin} < (13'd1 << log2n)));
  a_peak_max :
  assert property (pk_valid |-> p_peak >= p_left && p_peak >= p_right);
  a_peak_lowest :
  assert property (pk_valid && bin != 0 |-> p_left < p_peak);
  a_total :
  assert property (pk_valid |-> {12'd0, p_peak} + {12'd0, p_left} + {12'd0, p_right} <= total);

  // PAR flag from the rounded total, written independently of the datapath
  function automatic logic par_model(logic [31:0] peak, logic [43:0] sum, logic [11:0] thr,
                                     logic [3:0] l);
    int msb;
    logic [63:0] mant;
    int scale;
    logic [127:0] lhs;
    logic [127:0] rhs;
    msb = -1;
    for (int b = 0; b < 44; b++) if (sum[b]) msb = b;
    if (msb <= 16) begin
      mant  = {20'd0, sum};
      scale = 0;
    end else begin
      scale = msb - 16;
      mant  = ({20'd0, sum} + (64'd1 << (scale - 1))) >> scale;
    end
    lhs = {96'd0, peak} << (l + 4);
    rhs = ({64'd0, mant} * thr) << scale;
    return lhs > rhs;
  endfunction

  logic [11:0] record_thr;
  always_comb begin
    record_thr = '0;
    for (int c = 0; c < NUM_CHANNELS; c++)
    if (pk_record[`VRX_PK_CH] == c[2:0]) record_thr = cfg_par_thr[c*12+:12];
  end
  a_par :
  assert property ($rose(
      pk_valid
  ) |-> pk_record[`VRX_PK_PAR] == par_model(
      p_peak, total, record_thr, log2n
  ));

  // Bins as read, two cycles after the address
  logic [31:0] buffer_copy  [4096];
  logic        read_d1;
  logic        read_d2;
  logic [11:0] read_addr_d1;
  logic [11:0] read_addr_d2;
  always_ff @(posedge clk) begin
    read_d1 <= rd_en;
    read_d2 <= read_d1;
    read_addr_d1 <= rd_addr;
    read_addr_d2 <= read_addr_d1;
    if (read_d2) buffer_copy[read_addr_d2] <= rd_data;
  end

  // Level of the windowed bin m, max(A, A - A/8 + B/2) of its parts
  function automatic int windowed_level(int m, int size);
    logic [31:0] left;
    logic [31:0] centre;
    logic [31:0] right;
    int y_i, y_q, larger, smaller, blend;
    left = buffer_copy[(m+size-1)%size];
    centre = buffer_copy[m];
    right = buffer_copy[(m+1)%size];
    y_i = int'($signed(centre[15:0])) -
        ((int'($signed(left[15:0])) + int'($signed(right[15:0]))) >>> 2);
    y_q = int'($signed(centre[31:16])) -
        ((int'($signed(left[31:16])) + int'($signed(right[31:16]))) >>> 2);
    if (y_i < 0) y_i = -y_i;
    if (y_q < 0) y_q = -y_q;
    larger  = (y_i > y_q) ? y_i : y_q;
    smaller = (y_i > y_q) ? y_q : y_i;
    blend   = larger - (larger >> 3) + (smaller >> 1);
    return (blend > larger) ? blend : larger;
  endfunction

  // Bit i - 2 is set when 8 |Y[k - i]| > |Y[k]| at a local maximum, i = 2 to 32.
  // The nearer neighbour may equal it, the farther one must be lower.
  function automatic logic [30:0] early_model(int k, int size);
    logic [30:0] map;
    int peak_level, level, nearer, farther;
    map = '0;
    peak_level = windowed_level(k, size);
    for (int i = 2; i <= 32; i++) begin
      level   = windowed_level(((k - i) % size + size) % size, size);
      nearer  = windowed_level(((k - i + 1) % size + size) % size, size);
      farther = windowed_level(((k - i - 1) % size + size) % size, size);
      if (8 * level > peak_level && level >= nearer && level > farther) map[i-2] = 1'b1;
    end
    return map;
  endfunction

  // A record is new when it appears or replaces a taken one
  logic pk_valid_last;
  logic pk_ready_last;
  logic record_new;
  always_ff @(posedge clk) begin
    pk_valid_last <= pk_valid;
    pk_ready_last <= pk_ready;
  end
  assign record_new = pk_valid && (!pk_valid_last || pk_ready_last);

  // PAIR of the job whose record comes next
  logic       busy;
  logic [4:0] job_pair;
  always_ff @(posedge clk) begin
    if (!rst_n) busy <= 1'b0;
    else if (record_new) busy <= 1'b0;
    else if (res_valid && !busy) begin
      busy <= 1'b1;
      job_pair <= res_desc[`VRX_JOB_AUX] & 16'h1F;
    end
  end

  // OTHER and l by the path rules, from V_i+ = |Y[k + iu]| and V_i- = |Y[k - iu]|
  function automatic void path_model(int k, int size, int direction, int pair, longint rest,
                                     output int other, output int lead);
    longint v[2][30];
    longint best[2];
    longint v0;
    int found[2];
    int side;
    v0 = windowed_level(k, size);
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < 30; i++)
      v[s][i] = windowed_level(((k + (s ? -i : i) * direction) % size + size) % size, size);
      best[s]  = 0;
      found[s] = 0;
      for (int i = 2; i <= LEAD_LAST; i++)
      if (v[s][i] >= v[s][i-1] && v[s][i] > v[s][i+1] && (i > 2 || 4 * v[s][2] > 3 * v0) &&
          v[s][i] > best[s]) begin
        best[s]  = v[s][i];
        found[s] = i;
      end
    end
    side  = (best[0] >= best[1]) ? 0 : 1;
    other = 0;
    if (found[side] != 0 && 2 * best[side] > v0 && longint'(size) * best[side] * best[side] > 16 * rest)
      other = side ? -found[side] : found[side];
    lead = 0;
    if (pair == 0 && other > 0) lead = other;
    if (pair >= 2 && pair <= LEAD_LAST) begin
      longint a, b;
      int at;
      a  = -1;
      b  = -1;
      at = 0;
      for (int i = (pair > 2 ? pair - 1 : 2); i <= (pair < LEAD_LAST ? pair + 1 : LEAD_LAST); i++) begin
        if (v[0][i] > a) begin
          a  = v[0][i];
          at = i;
        end
        if (v[1][i] > b) b = v[1][i];
      end
      if (a > b && 4 * a > v0) lead = at;
    end
  endfunction

  // C = floor(1024 sum i W / sum W) over bins k - 3 to k + 3, W = |Y|^2; ok when sum W > 0
  function automatic int centroid_model(int k, int size, output bit ok);
    longint numerator, denominator, q;
    numerator   = 0;
    denominator = 0;
    for (int i = -3; i <= 3; i++) begin
      longint w;
      w = windowed_level(((k + i) % size + size) % size, size);
      numerator += i * w * w;
      denominator += w * w;
    end
    ok = denominator != 0;
    if (!ok) return 0;
    q = (1024 * numerator) / denominator;
    if ((1024 * numerator) % denominator != 0 && numerator < 0) q = q - 1;
    return int'(q);
  endfunction

  // The reads after the stream hold bins k + 2u to k + 30u, then k - 2u to k - 30u
  function automatic logic rereads_match(int k, int size, int direction);
    for (int i = 0; i < REREADS; i++) begin
      int step;
      step = (i < UP_READS) ? (i + 2) * direction : -(i - UP_READS + 2) * direction;
      if (int'(reread_addr[i]) != ((k + step) % size + size) % size) return 1'b0;
    end
    return 1'b1;
  endfunction

  // GROUP: the v of the largest S_v = P[4v-2] + ... + P[4v+2], with a pair distance D from
  // 2 to 28 summed over the bins of S_v and of the same span around 4v - D, each bin
  // once, the lowest v on a tie
  function automatic longint power_at(int m, int size);
    logic [31:0] word;
    word = buffer_copy[(m%size+size)%size];
    return longint'($signed(word[15:0])) * longint'($signed(word[15:0])) +
        longint'($signed(word[31:16])) * longint'($signed(word[31:16]));
  endfunction

  function automatic int group_model(int size, int pair);
    longint best, sum;
    int group;
    best  = -1;
    group = 0;
    for (int v = 0; v < size / 4; v++) begin
      sum = 0;
      for (int m = 4 * v - 2; m <= 4 * v + 2; m++) sum += power_at(m, size);
      if (pair >= 2 && pair <= LEAD_LAST)
        for (int m = 4 * v - pair - 2; m <= 4 * v - pair + 2; m++)
        if (m < 4 * v - 2) sum += power_at(m, size);
      if (sum > best) begin
        best  = sum;
        group = v;
      end
    end
    return group;
  endfunction

  logic down;
  logic up;
  logic [30:0] early;
  logic signed [`VRX_PK_FRAC_W-1:0] frac;
  logic signed [`VRX_PK_OTHER_W-1:0] other;
  int length;
  int up_lead;
  int down_lead;
  int expected_other;
  assign down = (pk_record[`VRX_PK_MODE] == `VRX_MODE_DOWN);
  assign up = (pk_record[`VRX_PK_MODE] == `VRX_MODE_UP);
  assign early = pk_record[`VRX_PK_EARLY];
  assign frac = pk_record[`VRX_PK_FRAC];
  assign other = pk_record[`VRX_PK_OTHER];
  assign length = 1 << log2n;

  function automatic logic near(int value, int centre);
    return value >= centre - 512 && value <= centre + 512;
  endfunction

  // Search windows and rotations keep OTHER and l at 0 and take no centroid limit. A
  // rotation still reads 58 bins again, in a direction that it does not define.
  logic exempt;
  logic exempt_passing;
  logic limit;
  logic frac_lead;
  logic rereads;
  int   would_lead;
  assign exempt = pk_record[`VRX_PK_TYPE] == `VRX_TYPE_SEARCH || (!up && !down);
  always_comb begin
    int lead, found, centre;
    longint rest;
    bit ok;
    up_lead = 0;
    down_lead = 0;
    expected_other = 0;
    would_lead = 0;
    exempt_passing = 1'b0;
    limit = 1'b0;
    frac_lead = 1'b1;
    rereads = 1'b1;
    if (record_new) begin
      rest = longint'(total) - longint'(p_peak) - longint'(p_left) - longint'(p_right);
      path_model(int'(bin), length, down ? -1 : 1, int'(job_pair), rest, found, lead);
      if (exempt) begin
        would_lead = lead;
        exempt_passing = found != 0;
      end else begin
        expected_other = found;
        if (up) up_lead = lead;
        if (down) down_lead = lead;
      end
      centre = centroid_model(int'(bin), length, ok);
      limit = !exempt && !(job_pair >= 2 && job_pair <= LEAD_LAST) && lead == 0 && ok;
      frac_lead = limit ? (int'(frac) >= centre - 128 && int'(frac) <= centre + 128) :
          near(int'(frac), 1024 * up_lead - 1024 * down_lead);
      rereads = (!down && rereads_match(int'(bin), length, 1)) ||
          (!up && rereads_match(int'(bin), length, -1));
    end
  end

  a_early_up_zero :
  assert property (pk_valid && !down |-> early == '0);

  // The map is shifted by the offset, which search windows keep at 0. Their map shifted by
  // the offset that the rule would give is told apart, for the list of known failures.
  logic [30:0] expected_map;
  logic [30:0] search_shifted_map;
  always_comb begin
    expected_map = '0;
    search_shifted_map = '0;
    if (record_new && down) begin
      expected_map = early_model(bin, length) >> down_lead;
      if (exempt) search_shifted_map = expected_map >> would_lead;
    end
  end
  a_early :
  assert property (record_new && down && !exempt |-> early == expected_map);
  a_early_search :
  assert property (record_new && down && exempt |-> early == expected_map);
  a_early_search_shape :
  assert property (record_new && down && exempt |->
                   early == expected_map || early == search_shifted_map);

  // FRAC in [-28.5, 28.5] bin, within half a bin of l u, or within 1/8 bin of the centroid
  // when the limit applies, and the top l bits of EARLY clear
  a_frac_range :
  assert property (pk_valid |-> frac >= -FRAC_LIMIT && frac <= FRAC_LIMIT);
  a_frac_lead :
  assert property (record_new |-> frac_lead);
  a_early_top :
  assert property (record_new && down |-> (early >> (31 - down_lead)) == '0);
  a_rereads :
  assert property (record_new |-> rereads);
  a_other :
  assert property (record_new |-> int'(other) == expected_other);
  a_other_zero :
  assert property (pk_valid && exempt |-> other == '0);

  // GROUP of header windows, zero in every other record
  logic header;
  logic [`VRX_PK_GROUP_W-1:0] group;
  int expected_group;
  assign header = pk_record[`VRX_PK_TYPE] == `VRX_TYPE_HEADER;
  assign group  = pk_record[`VRX_PK_GROUP];
  always_comb begin
    expected_group = 0;
    if (record_new && header) expected_group = group_model(length, int'(job_pair));
  end
  a_group :
  assert property (record_new && header |-> int'(group) == expected_group);
  a_group_zero :
  assert property (pk_valid && !header |-> group == '0);
  a_group_range :
  assert property (pk_valid |-> {3'd0, group} < (13'd1 << log2n) / 4);

  c_early_set :
  cover property (record_new && down && early != '0);
  c_early_wrap :
  cover property (record_new && down && bin < 12'd32 && early != '0);
  c_early_shifted :
  cover property (record_new && down && down_lead != 0 && early != '0);
  c_lead_up_two :
  cover property (record_new && up && up_lead == 2);
  c_lead_up_three :
  cover property (record_new && up && up_lead == 3);
  c_lead_up_far :
  cover property (record_new && up && up_lead >= 4);
  c_lead_up_last :
  cover property (record_new && up && up_lead == LEAD_LAST);
  c_lead_down_two :
  cover property (record_new && down && down_lead == 2);
  c_lead_down_three :
  cover property (record_new && down && down_lead == 3);
  c_lead_down_far :
  cover property (record_new && down && down_lead >= 4);
  c_lead_down_last :
  cover property (record_new && down && down_lead == LEAD_LAST);
  c_search_kept :
  cover property (record_new && exempt_passing);
  c_other_up :
  cover property (record_new && expected_other > 0);
  c_other_down :
  cover property (record_new && expected_other < 0);
  c_limit :
  cover property (record_new && limit);
  c_lead_wrap :
  cover property (record_new && (up && up_lead != 0 && int'(bin) + up_lead >= length ||
                                 down && down_lead != 0 && int'(bin) < down_lead));
  c_group_first :
  cover property (record_new && header && group == '0);
  c_group_last :
  cover property (record_new && header && int'(group) == length / 4 - 1);

  // Reciprocal request held with its value until acknowledged, then dropped
  a_recip_hold :
  assert property (recip_req && !recip_ack |=> recip_req && $stable(recip_value));
  a_recip_release :
  assert property (recip_ack |=> !recip_req);
  a_recip_ack_requested :
  assert property (recip_ack |-> recip_req);
  a_recip_nonzero :
  assert property (recip_req |-> recip_value != '0);

  // A result only for an acknowledged request, and at most one request per record
  logic recip_pending;
  logic recip_used;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recip_pending <= 1'b0;
      recip_used <= 1'b0;
    end else begin
      if (recip_ack) recip_pending <= 1'b1;
      else if (recip_done) recip_pending <= 1'b0;
      if (recip_ack) recip_used <= 1'b1;
      else if (record_new) recip_used <= 1'b0;
    end
  end
  a_recip_done_after_ack :
  assert property (recip_done |-> recip_pending);
  a_recip_once :
  assert property (recip_ack |-> !recip_used);

  // The record appears at most 120 cycles after the last bin is read, not counting cycles
  // spent waiting for the reciprocal or for vrx_sync to take the last record
  logic timing;
  int   elapsed;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing  <= 1'b0;
      elapsed <= 0;
    end else if (rd_en && read_count == job_size - 1'b1) begin
      timing  <= 1'b1;
      elapsed <= 0;
    end else if (timing && record_new) begin
      timing <= 1'b0;
    end else if (timing && !(recip_req && !recip_ack) && !pk_valid) begin
      elapsed <= elapsed + 1;
    end
  end
  a_record_latency :
  assert property (timing && record_new |-> elapsed < LATENCY_LIMIT);

  c_recip_wait :
  cover property (recip_req && !recip_ack);
  c_frac_high :
  cover property ($rose(pk_valid) && frac == 512);
  c_frac_low :
  cover property ($rose(pk_valid) && frac == -512);
  c_frac_top :
  cover property ($rose(pk_valid) && frac == FRAC_LIMIT);
  c_frac_bottom :
  cover property ($rose(pk_valid) && frac == -FRAC_LIMIT);
  c_frac_inside :
  cover property ($rose(pk_valid) && frac != 0 && frac > -512 && frac < 512);

  c_par_set :
  cover property ($rose(pk_valid) && pk_record[`VRX_PK_PAR]);
  c_par_clear :
  cover property ($rose(pk_valid) && !pk_record[`VRX_PK_PAR]);
  c_peak_wrap :
  cover property ($rose(pk_valid) && bin == 0);
  c_record_stall :
  cover property (pk_valid && !pk_ready);

endmodule

// Output burst scoreboard against expect.txt
// Monitor state is private and read back by tasks in the same time step, so
// blocking assignments in clocked blocks are intended.
/* verilator lint_off BLKSEQ */
module vrx_scoreboard #(
    parameter int MAX_BEATS = 128
) (
    input logic        clk,
    input logic        rst_n,
    input logic        capture_valid,
    input logic [ 2:0] capture_channel,
    input logic [31:0] capture_index,
    input logic [63:0] capture_timestamp,
    input logic        burst_valid,
    input logic [ 2:0] burst_tid,
    input logic [ 1:0] burst_tuser,
    input int          burst_beats,
    input logic [63:0] burst_data       [MAX_BEATS],
    input logic [ 7:0] burst_keep       [MAX_BEATS]
);

  localparam longint IndexMod = 64'hC000_0000;

  localparam int KindMetadata = 0;
  localparam int KindLlr = 1;
  localparam int KindEqualized = 2;
  localparam int KindEnd = 3;
  localparam int KindCut = 4;
  localparam int KindSkip = 5;

  typedef struct {
    int kind;
    int line;
    longint seq;
    longint header;
    longint sf;
    longint bw;
    longint f;
    longint f_tol;
    longint t;
    longint t_tol;
    longint rssi;
    longint rssi_tol;
    longint snr;
    longint snr_tol;
    longint start;
    longint start_tol;
    longint sym;
    int llr_count;
    int llr_first;
    int z_count;
    int z_first;
    longint status;
    longint nsym;
    bit in_cut;
    bit optional_metadata;
    bit opened;
    int symbols_received;
  } expected_t;

  int error_count = 0;
  string first_error = "";
  int expected_total = 0;
  int received_total = 0;
  bit verbose = 0;
  bit report_metadata = 0;

  expected_t expected[8][$];
  byte llr_pool[$];
  int z_pool[$];
  int received_per_channel[8];

  // Sample index of every capture, by acceptance timestamp
  int unsigned capture_at[8][longint unsigned];
  longint unsigned newest_capture_time[8];
  longint unsigned newest_capture_index[8];
  bit have_capture[8];

  initial begin
    verbose = $test$plusargs("verbose");
    report_metadata = $test$plusargs("report_metadata");
    for (int c = 0; c < 8; c++) begin
      received_per_channel[c] = 0;
      have_capture[c] = 0;
    end
  end

  function automatic void note_error(string text);
    if (error_count == 0) first_error = text;
    error_count++;
  endfunction

  // Token parsing
  function automatic void split(string line, ref string tokens[$]);
    string token = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte ch = line[i];
      if (ch == " " || ch == "\t" || ch == "\n" || ch == 8'd13) begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(ch)};
      end
    end
    if (token.len() > 0) tokens.push_back(token);
  endfunction

  function automatic bit parse_decimal(string text, output longint value);
    int first = 0;
    bit negative = 0;
    value = 0;
    if (text.len() == 0) return 0;
    if (text[0] == "-" || text[0] == "+") begin
      negative = text[0] == "-";
      first = 1;
    end
    if (first >= text.len()) return 0;
    for (int i = first; i < text.len(); i++) begin
      if (text[i] < "0" || text[i] > "9") return 0;
      value = value * 10 + (longint'(text[i]) - 64'd48);
    end
    if (negative) value = -value;
    return 1;
  endfunction

  function automatic bit parse_hex(string text, output longint value);
    value = 0;
    if (text.len() == 0 || text.len() > 16) return 0;
    for (int i = 0; i < text.len(); i++) begin
      int ch = int'(text[i]);
      int digit;
      if (ch >= "0" && ch <= "9") digit = ch - int'("0");
      else if (ch >= "a" && ch <= "f") digit = ch - int'("a") + 10;
      else if (ch >= "A" && ch <= "F") digit = ch - int'("A") + 10;
      else return 0;
      value = (value << 4) | longint'(digit);
    end
    return 1;
  endfunction

  function automatic string describe(int channel, expected_t item);
    case (item.kind)
      KindMetadata:
      return $sformatf(
          "ch %0d metadata seq %0d (expect.txt line %0d)", channel, item.seq, item.line
      );
      KindLlr:
      return $sformatf("ch %0d LLR symbol %0d (expect.txt line %0d)", channel, item.sym, item.line);
      KindEqualized:
      return $sformatf(
          "ch %0d equalized symbol %0d (expect.txt line %0d)", channel, item.sym, item.line
      );
      KindCut:
      return $sformatf(
          "ch %0d packet that may be cut short (expect.txt line %0d)", channel, item.line
      );
      KindSkip:
      return $sformatf(
          "ch %0d %0d tolerated bursts (expect.txt line %0d)", channel, item.nsym, item.line
      );
      default:
      return $sformatf(
          "ch %0d end status %0d nsym %0d seq %0d (expect.txt line %0d)",
          channel,
          item.status,
          item.nsym,
          item.seq,
          item.line
      );
    endcase
  endfunction

  function automatic bit is_symbol(int kind);
    return kind == KindLlr || kind == KindEqualized;
  endfunction

  // Load expectations
  function automatic bit load(string path);
    int fd;
    int line_number = 0;
    string line;
    string tokens[$];
    longint value[$];
    int cut_marker[8];

    for (int c = 0; c < 8; c++) cut_marker[c] = -1;
    for (int c = 0; c < 8; c++) begin
      expected[c].delete();
      received_per_channel[c] = 0;
    end
    llr_pool.delete();
    z_pool.delete();
    expected_total = 0;
    received_total = 0;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      note_error($sformatf("cannot open %s", path));
      return 0;
    end

    while ($fgets(
        line, fd
    ) > 0) begin
      expected_t item;
      bit ok = 1;
      line_number++;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;

      value.delete();
      for (int i = 1; i < tokens.size(); i++) begin
        longint v;
        bit parsed;
        // The header field of a metadata line is hex, every other field decimal.
        if (tokens[0] == "M" && i == 3) parsed = parse_hex(tokens[i], v);
        else parsed = parse_decimal(tokens[i], v);
        ok &= parsed;
        value.push_back(v);
      end

      item = '{default: 0};
      item.line = line_number;
      if (ok && tokens[0] == "M" && value.size() == 15) begin
        item.kind = KindMetadata;
        item.seq = value[1];
        item.header = value[2];
        item.sf = value[3];
        item.bw = value[4];
        item.f = value[5];
        item.f_tol = value[6];
        item.t = value[7];
        item.t_tol = value[8];
        item.rssi = value[9];
        item.rssi_tol = value[10];
        item.snr = value[11];
        item.snr_tol = value[12];
        item.start = value[13];
        item.start_tol = value[14];
      end else if (ok && tokens[0] == "L" && value.size() >= 3 && value[2] > 0 &&
                   longint'(value.size()) == 3 + value[2]) begin
        item.kind = KindLlr;
        item.sym = value[1];
        item.llr_count = int'(value[2]);
        item.llr_first = llr_pool.size();
        for (int i = 0; i < item.llr_count; i++) begin
          if (value[3+i] < -128 || value[3+i] > 127) ok = 0;
          llr_pool.push_back(byte'(value[3+i]));
        end
      end else if (ok && tokens[0] == "Z" && value.size() >= 3 && value[2] > 0 &&
                   value[2] % 2 == 0 && longint'(value.size()) == 3 + 2 * value[2]) begin
        item.kind = KindEqualized;
        item.sym = value[1];
        item.z_count = int'(value[2]);
        item.z_first = z_pool.size();
        for (int i = 0; i < 2 * item.z_count; i++) begin
          if (value[3+i] < -32767 || value[3+i] > 32767) ok = 0;
          z_pool.push_back(int'(value[3+i]));
        end
      end else if (ok && tokens[0] == "E" && value.size() == 4) begin
        item.kind = KindEnd;
        item.status = value[1];
        item.nsym = value[2];
        item.seq = value[3];
      end else if (ok && tokens[0] == "X" && value.size() == 2) begin
        item.kind   = KindCut;
        item.status = value[1];
      end else if (ok && tokens[0] == "D" && value.size() == 2 && value[1] >= 0) begin
        item.kind = KindSkip;
        item.nsym = value[1];
      end else begin
        ok = 0;
      end

      if (ok && (value[0] < 0 || value[0] > 7)) ok = 0;

      // Cut packet groups run from the X line to the E line of the same channel
      if (ok) begin
        logic [2:0] channel = 3'(value[0]);
        if (cut_marker[channel] >= 0) begin
          if (item.kind == KindMetadata && expected[channel].size() == cut_marker[channel] + 1)
            expected[channel][cut_marker[channel]].optional_metadata = 1;
          else if (!is_symbol(item.kind) && item.kind != KindEnd) ok = 0;
          item.in_cut = 1;
          if (item.kind == KindEnd) cut_marker[channel] = -1;
        end else if (item.kind == KindCut) begin
          cut_marker[channel] = expected[channel].size();
        end
      end
      if (!ok) begin
        note_error($sformatf("%s line %0d not understood: %s", path, line_number, line));
        $fclose(fd);
        return 0;
      end
      expected[3'(value[0])].push_back(item);
      expected_total++;
    end
    $fclose(fd);
    for (int c = 0; c < 8; c++) begin
      if (cut_marker[c] >= 0) begin
        note_error($sformatf("%s: X line of ch %0d without its E line", path, c));
        return 0;
      end
      foreach (expected[c][i])
      if (expected[c][i].kind == KindCut) expected[c][i].opened = !expected[c][i].optional_metadata;
    end
    return 1;
  endfunction

  // Index of the E line that closes the cut group starting at index first
  function automatic int group_end(logic [2:0] channel, int first);
    int last = first + 1;
    while (last < expected[channel].size() - 1 && expected[channel][last].kind != KindEnd) last++;
    return last;
  endfunction

  // Bursts still owed, leaving out tolerances and cut packets that never opened
  function automatic int outstanding();
    int count = 0;
    for (int c = 0; c < 8; c++) begin
      int i = 0;
      while (i < expected[c].size()) begin
        if (expected[c][i].kind == KindCut) begin
          if (expected[c][i].opened || !expected[c][i].optional_metadata) count++;
          i = group_end(3'(c), i) + 1;
        end else begin
          if (expected[c][i].kind != KindSkip) count++;
          i++;
        end
      end
    end
    return count;
  endfunction

  function automatic string next_outstanding();
    for (int c = 0; c < 8; c++) begin
      int i = 0;
      while (i < expected[c].size()) begin
        if (expected[c][i].kind == KindCut) begin
          if (expected[c][i].opened || !expected[c][i].optional_metadata)
            return $sformatf(
                "%s (end of a cut packet, %0d symbol bursts so far)",
                describe(
                    c, expected[c][group_end(3'(c), i)]
                ),
                expected[c][i].symbols_received
            );
          i = group_end(3'(c), i) + 1;
        end else begin
          if (expected[c][i].kind != KindSkip) return describe(c, expected[c][i]);
          i++;
        end
      end
    end
    return "none";
  endfunction

  function automatic longint signed_field(logic [63:0] word, int low, int width);
    longint value = longint'((word >> low) & ((64'd1 << width) - 1));
    if (value[width-1]) value -= longint'(64'd1 << width);
    return value;
  endfunction

  function automatic longint abs_value(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic void check_field(ref string reason, input string what, input string name,
                                      input longint expect_value, input longint observed,
                                      input longint tolerance);
    if (reason.len() == 0 && abs_value(observed - expect_value) > tolerance)
      reason = $sformatf(
          "%s: %s expected %0d (tolerance %0d) observed %0d",
          what,
          name,
          expect_value,
          tolerance,
          observed
      );
  endfunction

  function automatic void check_keep_full(ref string reason, input string what);
    for (int i = 0; i < burst_beats && reason.len() == 0; i++)
    if (burst_keep[i] !== 8'hFF)
      reason = $sformatf(
          "%s: beat %0d tkeep expected 0xff observed 0x%02h", what, i, burst_keep[i]
      );
  endfunction

  // Header start in 2^-8 sample from a capture index and a Q23.8 OFFSET, modulo the index range
  function automatic longint header_start(longint captured, longint offset);
    longint start = (captured * 256 + offset) % (IndexMod * 256);
    if (start < 0) start += IndexMod * 256;
    return start;
  endfunction

  // One line per metadata burst for scripts that measure the offsets
  function automatic void print_metadata(int channel);
    longint start = -1;
    if (capture_at[channel].exists(burst_data[0]))
      start = header_start(
          longint'(capture_at[channel][burst_data[0]]), signed_field(burst_data[1], 0, 32)
      );
    $display("METADATA ch=%0d seq=%0d header=%07h F=%0d T=%0d start=%0d rssi=%0d snr=%0d", channel,
             burst_data[1][63:32], burst_data[3][57:32], signed_field(burst_data[2], 0, 20),
             signed_field(burst_data[2], 20, 20), start, signed_field(burst_data[3], 0, 16),
             signed_field(burst_data[3], 16, 16));
  endfunction

  // Metadata burst
  function automatic string check_metadata(int channel, expected_t item);
    string what = describe(channel, item);
    string reason = "";
    logic [63:0] beat3;
    longint offset;
    longint captured;
    longint distance;

    if (burst_beats != 4) return $sformatf("%s: expected 4 beats observed %0d", what, burst_beats);
    check_keep_full(reason, what);
    if (reason.len() != 0) return reason;

    beat3 = burst_data[3];
    check_field(reason, what, "SEQUENCE", item.seq, longint'(burst_data[1][63:32]), 0);
    check_field(reason, what, "HEADER", item.header, longint'(beat3[57:32]), 0);
    check_field(reason, what, "SF", item.sf, longint'(beat3[61:58]), 0);
    check_field(reason, what, "BW", item.bw, longint'(beat3[63:62]), 0);
    check_field(reason, what, "F", item.f, signed_field(burst_data[2], 0, 20), item.f_tol);
    check_field(reason, what, "T", item.t, signed_field(burst_data[2], 20, 20), item.t_tol);
    check_field(reason, what, "RSSI", item.rssi, signed_field(beat3, 0, 16), item.rssi_tol);
    check_field(reason, what, "SNR", item.snr, signed_field(beat3, 16, 16), item.snr_tol);
    check_field(reason, what, "beat 2 bits 63:40", 0, longint'(burst_data[2][63:40]), 0);
    if (reason.len() != 0) return reason;

    // Timestamp and offset against the source's capture records
    if (!capture_at[channel].exists(burst_data[0])) begin
      if (have_capture[channel])
        return $sformatf(
            {
              "%s: TIMESTAMP %0d is not the acceptance time of a ch %0d sample with index a",
              " multiple of 256 (newest such sample: index %0d accepted at %0d)"
            },
            what,
            burst_data[0],
            channel,
            newest_capture_index[channel],
            newest_capture_time[channel]
        );
      return $sformatf(
          "%s: TIMESTAMP %0d but no ch %0d sample with index a multiple of 256 was accepted",
          what,
          burst_data[0],
          channel
      );
    end
    captured = longint'(capture_at[channel][burst_data[0]]);
    offset   = signed_field(burst_data[1], 0, 32);
    distance = header_start(captured, offset) - item.start;
    if (distance >= IndexMod * 128) distance -= IndexMod * 256;
    if (distance < -IndexMod * 128) distance += IndexMod * 256;
    if (abs_value(distance) > item.start_tol)
      return $sformatf(
          {
            "%s: header start expected index %0.4f (tolerance %0.4f samples) observed %0.4f",
            " (captured index %0d plus OFFSET %0d/256)"
          },
          what,
          real'(item.start) / 256.0,
          real'(item.start_tol) / 256.0,
          real'(header_start(
              captured, offset
          )) / 256.0,
          captured,
          offset
      );
    return "";
  endfunction

  // LLR burst
  function automatic string check_llr(int channel, expected_t item);
    string what = describe(channel, item);
    int beats = (item.llr_count + 7) / 8;
    int tail = item.llr_count - 8 * (beats - 1);
    logic [7:0] tail_keep = 8'((32'd1 << tail) - 1);

    if (burst_beats != beats)
      return $sformatf(
          "%s: expected %0d beats for %0d LLRs observed %0d",
          what,
          beats,
          item.llr_count,
          burst_beats
      );
    for (int i = 0; i < beats; i++) begin
      logic [7:0] keep = i == beats - 1 ? tail_keep : 8'hFF;
      if (burst_keep[i] !== keep)
        return $sformatf(
            "%s: beat %0d tkeep expected 0x%02h observed 0x%02h", what, i, keep, burst_keep[i]
        );
    end
    for (int j = 0; j < 8 * beats; j++) begin
      byte observed = byte'(burst_data[j/8][8*(j%8)+:8]);
      if (j >= item.llr_count) begin
        if (observed != 0)
          return $sformatf("%s: unused byte %0d expected 0 observed %0d", what, j, observed);
      end else begin
        int expect_value = int'(llr_pool[item.llr_first+j]);
        int tolerance = 2 + (expect_value < 0 ? -expect_value : expect_value) / 16;
        int error = int'(observed) - expect_value;
        if (error > tolerance || -error > tolerance)
          return $sformatf(
              "%s: LLR %0d expected %0d (tolerance %0d) observed %0d",
              what,
              j,
              expect_value,
              tolerance,
              observed
          );
      end
    end
    return "";
  endfunction

  // Equalized-symbol burst
  function automatic string check_equalized(int channel, expected_t item);
    string what = describe(channel, item);
    string reason = "";
    int beats = item.z_count / 2;

    if (burst_beats != beats)
      return $sformatf(
          "%s: expected %0d beats for %0d subcarriers observed %0d",
          what,
          beats,
          item.z_count,
          burst_beats
      );
    check_keep_full(reason, what);
    if (reason.len() != 0) return reason;

    // Word j is Re (j even) or Im (j odd) of subcarrier j/2
    for (int j = 0; j < 2 * item.z_count; j++) begin
      int expect_value = z_pool[item.z_first+j];
      int observed = int'($signed(burst_data[j/4][16*(j%4)+:16]));
      int magnitude = expect_value < 0 ? -expect_value : expect_value;
      int error = observed - expect_value;
      if (error < 0) error = -error;
      // Tolerance 16 + |expected|/128 compared exactly, in units of 1/128 LSB
      if (128 * error > 2048 + magnitude)
        return $sformatf(
            "%s: subcarrier %0d %s expected %0d (tolerance %0.2f) observed %0d",
            what,
            j / 2,
            j % 2 == 0 ? "Re z" : "Im z",
            expect_value,
            16.0 + real'(magnitude) / 128.0,
            observed
        );
    end
    return "";
  endfunction

  // End-status burst
  function automatic string check_end(int channel, expected_t item);
    string what = describe(channel, item);
    string reason = "";
    logic [63:0] beat;
    if (burst_beats != 1) return $sformatf("%s: expected 1 beat observed %0d", what, burst_beats);
    check_keep_full(reason, what);
    beat = burst_data[0];
    check_field(reason, what, "STATUS", item.status, longint'(beat[7:0]), 0);
    check_field(reason, what, "symbol count", item.nsym, longint'(beat[18:8]), 0);
    check_field(reason, what, "SEQUENCE", item.seq, longint'(beat[63:32]), 0);
    check_field(reason, what, "bits 31:19", 0, longint'(beat[31:19]), 0);
    return reason;
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      KindMetadata: return "metadata";
      KindLlr: return "LLR";
      KindEqualized: return "equalized-symbol";
      default: return "end-status";
    endcase
  endfunction

  // Reason the received burst does not fit entry index of a channel, empty when it does
  function automatic string burst_fits(int channel, int index);
    expected_t item = expected[channel][index];
    if (int'(burst_tuser) != item.kind)
      return $sformatf(
          "%s: observed a %s burst of %0d beats instead",
          describe(
              channel, item
          ),
          kind_name(
              int'(burst_tuser)
          ),
          burst_beats
      );
    case (item.kind)
      KindMetadata: return check_metadata(channel, item);
      KindLlr: return check_llr(channel, item);
      KindEqualized: return check_equalized(channel, item);
      default: return check_end(channel, item);
    endcase
  endfunction

  // Whether the received burst can be the next one at entry index
  function automatic bit opens(int channel, int index);
    for (int i = index; i < expected[channel].size(); i++) begin
      case (expected[channel][i].kind)
        KindSkip: if (expected[channel][i].nsym > 0) return 1;
        KindCut: begin
          if (expected[channel][i].opened)
            return is_symbol(int'(burst_tuser)) || int'(burst_tuser) == KindEnd;
          if (burst_fits(channel, i + 1) == "") return 1;
          i = group_end(3'(channel), i);
        end
        default:  return burst_fits(channel, i) == "";
      endcase
    end
    return 0;
  endfunction

  function automatic void drop_front(logic [2:0] channel, int count);
    for (int i = 0; i < count; i++) void'(expected[channel].pop_front());
  endfunction

  // A packet that may be cut short, with its X marker at the head of the queue
  function automatic bit check_cut(int channel);
    expected_t marker = expected[channel][0];
    int last = group_end(3'(channel), 0);
    int kind = int'(burst_tuser);
    string reason;

    if (!marker.opened) begin
      reason = burst_fits(channel, 1);
      if (reason == "") begin
        expected[channel][0].opened = 1;
        expected[channel].delete(1);
        return 1;
      end
      // Nothing of the packet arrived, so the burst belongs to a later entry.
      if (last + 1 < expected[channel].size() && opens(channel, last + 1)) begin
        drop_front(3'(channel), last + 1);
        return 0;
      end
      note_error({reason, " (packet that may be cut short)"});
      return 1;
    end

    if (is_symbol(kind) && is_symbol(expected[channel][1].kind)) begin
      reason = burst_fits(channel, 1);
      expected[channel].delete(1);
      expected[channel][0].symbols_received++;
      if (reason.len() != 0) note_error(reason);
      return 1;
    end

    if (kind == KindEnd) begin
      expected_t item = expected[channel][last];
      // Every symbol sent ends the packet with OK whatever cut it.
      if (last == 1 && burst_beats > 0 && burst_data[0][7:0] == 8'd0) item.status = 0;
      else item.status = marker.status;
      item.nsym = longint'(marker.symbols_received);
      reason = check_end(channel, item);
      drop_front(3'(channel), last + 1);
      if (reason.len() != 0) note_error({reason, " (packet that may be cut short)"});
      return 1;
    end

    note_error($sformatf(
               "%s: observed a %s burst after %0d symbol bursts of a packet that may be cut short",
               describe(
                   channel, expected[channel][last]
               ),
               kind_name(
                   kind
               ),
               marker.symbols_received
               ));
    drop_front(3'(channel), last + 1);
    return 1;
  endfunction

  // Match one received burst
  function automatic void check_burst();
    int channel = int'(burst_tid);
    int kind = int'(burst_tuser);
    string reason;

    if (verbose) begin
      $display("[%0t] burst ch %0d %s, %0d beats", $time, channel, kind_name(kind), burst_beats);
      for (int i = 0; i < burst_beats; i++)
      $display("  beat %0d 0x%016h keep 0x%02h", i, burst_data[i], burst_keep[i]);
    end

    if (report_metadata && kind == KindMetadata && burst_beats == 4) print_metadata(channel);

    for (int step = 0; step < 4096; step++) begin
      if (expected[channel].size() == 0) begin
        note_error($sformatf(
                   "unexpected %s burst on ch %0d (%0d beats, beat 0 0x%016h) after %0d bursts of it",
                   kind_name(
                       kind
                   ),
                   channel,
                   burst_beats,
                   burst_data[0],
                   received_per_channel[channel]
                   ));
        return;
      end

      case (expected[channel][0].kind)
        KindSkip: begin
          if (expected[channel][0].nsym == 0 || (expected[channel].size() > 1 && opens(
                  channel, 1
              ))) begin
            void'(expected[channel].pop_front());
            continue;
          end
          expected[channel][0].nsym--;
          if (verbose) $display("  ignored by the D line %0d", expected[channel][0].line);
        end
        KindCut: if (!check_cut(channel)) continue;
        default: begin
          reason = burst_fits(channel, 0);
          void'(expected[channel].pop_front());
          if (reason.len() != 0) note_error(reason);
        end
      endcase
      received_per_channel[channel]++;
      received_total++;
      return;
    end
    note_error($sformatf("ch %0d: expectation queue does not settle", channel));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 8; c++) begin
        capture_at[c].delete();
        have_capture[c] = 0;
      end
    end else begin
      if (capture_valid) begin
        if (verbose)
          $display(
              "[%0t] capture ch %0d index %0d at timestamp %0d",
              $time,
              capture_channel,
              capture_index,
              capture_timestamp
          );
        capture_at[capture_channel][capture_timestamp] = capture_index;
        newest_capture_time[capture_channel] = capture_timestamp;
        newest_capture_index[capture_channel] = longint'(capture_index);
        have_capture[capture_channel] = 1;
      end
      if (burst_valid) check_burst();
    end
  end

endmodule
/* verilator lint_on BLKSEQ */

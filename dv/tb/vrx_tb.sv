// Valetudinary-RX top-level testbench

`ifndef VRX_TB_NUM_CHANNELS
`define VRX_TB_NUM_CHANNELS 8
`endif
`ifndef VRX_TB_MAX_SF
`define VRX_TB_MAX_SF 12
`endif
`ifndef VRX_TB_INDEX_START
`define VRX_TB_INDEX_START 0
`endif

module vrx_tb;

  localparam int NumChannels = `VRX_TB_NUM_CHANNELS;
  localparam int MaxSf = `VRX_TB_MAX_SF;
  localparam logic [31:0] IndexStart = `VRX_TB_INDEX_START;
  localparam int MaxBeats = 128;
  // Interrupt bits of absent channels read as zero
  localparam logic [31:0] IrqMask = NumChannels >= 8 ? 32'hFFFF_FFFF : (32'd1 << (4 * NumChannels)) - 1;
  localparam int HalfPeriod = 833;

  localparam logic [31:0] IdValue = 32'h5652_5801;
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrTickCycles = 12'h008;
  localparam logic [11:0] AddrIrqRaw = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrIrqStatus = 12'h018;
  localparam logic [11:0] AddrTimestampLo = 12'h020;
  localparam logic [11:0] AddrTimestampHi = 12'h024;
  localparam logic [11:0] AddrTimestampLoadLo = 12'h028;
  localparam logic [11:0] AddrTimestampLoadHi = 12'h02C;
  localparam logic [11:0] AddrFftBusy = 12'h030;
  localparam logic [11:0] AddrFftCycles = 12'h034;
  localparam logic [11:0] AddrDroppedAbsent = 12'h040;
  localparam logic [11:0] AddrChannelBase = 12'h400;
  localparam logic [11:0] ChConfig = 12'h00;
  localparam logic [11:0] ChStatus = 12'h14;
  localparam logic [11:0] ChSearchSkip = 12'h5C;
  localparam logic [11:0] ChDropped = 12'h60;
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateSearch = 3'd1;
  localparam logic [2:0] StateHeader = 3'd5;
  localparam int StatusOverflowBit = 4;
  localparam int StatusPendingBit = 3;

  // Clock and reset
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
  end

  always #(HalfPeriod) clk = ~clk;

  // DUT ports
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [47:0] s_axis_tdata;
  logic [ 2:0] s_axis_tuser;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic [ 7:0] m_axis_tkeep;
  logic        m_axis_tlast;
  logic [ 2:0] m_axis_tid;
  logic [ 1:0] m_axis_tuser;
  logic        s_apb_psel;
  logic        s_apb_penable;
  logic        s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [ 3:0] s_apb_pstrb;
  logic [ 2:0] s_apb_pprot;
  logic [31:0] s_apb_prdata;
  logic        s_apb_pready;
  logic        s_apb_pslverr;
  logic        irq;

  vrx_top #(
      .NUM_CHANNELS(NumChannels),
      .MAX_SF(MaxSf),
      .INDEX_START(IndexStart)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tid(m_axis_tid),
      .m_axis_tuser(m_axis_tuser),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  // Bus models
  logic [63:0] timestamp_model;
  logic [ 7:0] channel_start;
  logic [ 7:0] channel_stop;
  logic        capture_valid;
  logic [ 2:0] capture_channel;
  logic [31:0] capture_index;
  logic [63:0] capture_timestamp;
  logic        burst_valid;
  logic [ 2:0] burst_tid;
  logic [ 1:0] burst_tuser;
  int          burst_beats;
  logic [63:0] burst_data        [MaxBeats];
  logic [ 7:0] burst_keep        [MaxBeats];

  vrx_axis_source #(
      .NUM_CHANNELS(NumChannels),
      .INDEX_START (IndexStart)
  ) u_source (
      .clk(clk),
      .rst_n(rst_n),
      .timestamp(timestamp_model),
      .channel_start(channel_start),
      .channel_stop(channel_stop),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .capture_valid(capture_valid),
      .capture_channel(capture_channel),
      .capture_index(capture_index),
      .capture_timestamp(capture_timestamp)
  );

  vrx_apb_master u_apb (
      .clk(clk),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  vrx_llr_sink #(
      .MAX_BEATS(MaxBeats)
  ) u_sink (
      .clk(clk),
      .rst_n(rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tid(m_axis_tid),
      .m_axis_tuser(m_axis_tuser),
      .burst_valid(burst_valid),
      .burst_tid(burst_tid),
      .burst_tuser(burst_tuser),
      .burst_beats(burst_beats),
      .burst_data(burst_data),
      .burst_keep(burst_keep)
  );

  vrx_scoreboard #(
      .MAX_BEATS(MaxBeats)
  ) u_scoreboard (
      .clk(clk),
      .rst_n(rst_n),
      .capture_valid(capture_valid),
      .capture_channel(capture_channel),
      .capture_index(capture_index),
      .capture_timestamp(capture_timestamp),
      .burst_valid(burst_valid),
      .burst_tid(burst_tid),
      .burst_tuser(burst_tuser),
      .burst_beats(burst_beats),
      .burst_data(burst_data),
      .burst_keep(burst_keep)
  );

  // Timestamp and channel-enable model from completed APB writes
  logic [31:0] load_lo_model;
  logic [31:0] load_hi_model;
  logic [ 7:0] enabled_model;

  function automatic logic [31:0] merge_strobes(logic [31:0] old, logic [31:0] data,
                                                logic [3:0] strb);
    logic [31:0] merged = old;
    for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
    return merged;
  endfunction

  always @(posedge clk) begin
    logic [11:0] addr;
    logic [31:0] merged;
    int channel;
    bit write_done;

    addr = {s_apb_paddr[11:2], 2'b00};
    write_done = rst_n && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
        !s_apb_pslverr;
    channel = (int'(addr) - int'(AddrChannelBase)) >>> 7;
    channel_start <= '0;
    channel_stop  <= '0;

    if (!rst_n) begin
      timestamp_model <= '0;
      load_lo_model   <= '0;
      load_hi_model   <= '0;
      enabled_model   <= '0;
    end else if (write_done && addr == AddrTimestampLoadHi) begin
      merged = merge_strobes(load_hi_model, s_apb_pwdata, s_apb_pstrb);
      load_hi_model   <= merged;
      timestamp_model <= {merged, load_lo_model};
    end else begin
      timestamp_model <= timestamp_model + 1;
    end

    if (write_done && addr == AddrTimestampLoadLo)
      load_lo_model <= merge_strobes(load_lo_model, s_apb_pwdata, s_apb_pstrb);

    if (write_done && addr >= AddrChannelBase && channel < NumChannels &&
        addr[6:0] == ChConfig[6:0] && s_apb_pstrb[0]) begin
      if (s_apb_pwdata[0] && !enabled_model[channel]) begin
        channel_start[channel] <= 1'b1;
        enabled_model[channel] <= 1'b1;
      end else if (!s_apb_pwdata[0] && enabled_model[channel]) begin
        channel_stop[channel]  <= 1'b1;
        enabled_model[channel] <= 1'b0;
      end
    end
  end

  // Verdict
  string case_name = "unnamed";
  string case_dir = "";
  string test_mode = "case";
  longint unsigned max_cycles = 1_000_000;
  int stim_line = 0;
  bit finished = 0;
  bit check_irq_low = 0;
  bit verbose = 0;

  function automatic string context_text();
    if (stim_line > 0) return $sformatf("stim line %0d, cycle %0d: ", stim_line, cycle);
    return $sformatf("cycle %0d: ", cycle);
  endfunction

  task automatic fail(string reason);
    if (!finished) begin
      finished = 1;
      $display("TEST FAILED %s: %s", case_name, reason);
      $fflush();
      $fatal(1, "");
    end
  endtask

  task automatic pass();
    if (!finished) begin
      finished = 1;
      $display("TEST PASSED %s", case_name);
      $fflush();
      $finish;
    end
  endtask

  // Watchdog and checker errors
  int reset_edges = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) reset_edges++;
    if (cycle >= max_cycles)
      fail({context_text(), $sformatf("watchdog expired after %0d cycles", cycle)});
    if (u_apb.error_count != 0) fail({context_text(), u_apb.first_error});
    if (u_source.error_count != 0) fail({context_text(), u_source.first_error});
    if (u_sink.error_count != 0) fail({context_text(), u_sink.first_error});
    if (u_scoreboard.error_count != 0) fail({context_text(), u_scoreboard.first_error});
    if (check_irq_low && rst_n && irq)
      fail({context_text(), "irq high with no interrupt source set"});
  end

  // Stimulus interpreter
  string stim_text[$];

  task automatic load_stim(string path);
    int fd;
    string line;
    stim_text.delete();
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(line, fd) > 0) stim_text.push_back(line);
    $fclose(fd);
  endtask

  function automatic bit blank_or_comment(string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") return 1;
      if (line[i] != " " && line[i] != "\t" && line[i] != "\n" && line[i] != 8'd13) return 0;
    end
    return 1;
  endfunction

  function automatic string trimmed(string line);
    int last = line.len() - 1;
    while (last >= 0 && (line[last] == "\n" || line[last] == 8'd13 || line[last] == " ")) last--;
    return line.substr(0, last);
  endfunction

  task automatic wait_cycles(longint unsigned count);
    for (longint unsigned i = 0; i < count; i++) @(posedge clk);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, bit expect_error);
    u_apb.write(addr, data, 4'hF, expect_error);
  endtask

  task automatic apb_read_expect(logic [11:0] addr, logic [31:0] expect_value, logic [31:0] mask,
                                 string name);
    logic [31:0] data;
    u_apb.read(addr, 1'b0, data);
    if (verbose) $display("[cycle %0d] read %s 0x%03h = 0x%08h", cycle, name, addr, data);
    if ((data & mask) !== (expect_value & mask))
      fail($sformatf(
           "%sread %s (0x%03h) expected 0x%08h mask 0x%08h observed 0x%08h",
           context_text(),
           name,
           addr,
           expect_value,
           mask,
           data
           ));
  endtask

  // Register value within a range, for counters that the stimulus can only bound
  task automatic apb_read_range(logic [11:0] addr, longint unsigned low, longint unsigned high);
    logic [31:0] data;
    u_apb.read(addr, 1'b0, data);
    $display("[cycle %0d] read 0x%03h = %0d, range %0d to %0d", cycle, addr, data, low, high);
    if (longint'(data) < low || longint'(data) > high)
      fail($sformatf(
           "%sread 0x%03h observed %0d outside %0d to %0d", context_text(), addr, data, low, high));
  endtask

  // FFT occupancy against a ceiling in percent
  task automatic check_occupancy(longint unsigned max_percent);
    logic [31:0] busy;
    logic [31:0] cycles;
    u_apb.read(AddrFftBusy, 1'b0, busy);
    u_apb.read(AddrFftCycles, 1'b0, cycles);
    $display("OCCUPANCY busy=%0d cycles=%0d percent=%0.2f", busy, cycles,
             cycles == 0 ? 0.0 : 100.0 * real'(busy) / real'(cycles));
    if (cycles == 0) fail({context_text(), "FFT_CYCLES reads zero"});
    if (100 * longint'(busy) > longint'(max_percent) * longint'(cycles))
      fail($sformatf(
           "%sFFT occupancy %0d of %0d cycles is above %0d percent",
           context_text(),
           busy,
           cycles,
           max_percent
           ));
  endtask

  // irq is a registered output, so it is sampled one full cycle after the edge that completed
  // the last access.
  task automatic check_irq(bit level, string when);
    @(posedge clk);
    @(negedge clk);
    if (irq !== level)
      fail($sformatf("%s%s: irq expected %0d observed %b", context_text(), when, level, irq));
  endtask

  // Execute one line, returning 1 at END
  task automatic execute(string line, output bit at_end);
    string command;
    int fields;
    longint unsigned count;
    logic [31:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    int gap;
    int channel;
    logic [31:0] sample_i;
    logic [31:0] sample_q;
    longint unsigned low;
    longint unsigned high;

    at_end = 0;
    fields = $sscanf(line, "%s", command);
    if (fields != 1) fail($sformatf("%snot understood: %s", context_text(), trimmed(line)));

    case (command)
      "C": begin
        if ($sscanf(line, "%s %d", command, count) != 2) fail({context_text(), "bad C line"});
        wait_cycles(count);
      end
      "W", "WE": begin
        if ($sscanf(line, "%s %h %h", command, addr, data) != 3 || addr > 32'hFFF)
          fail({context_text(), "bad W line"});
        apb_write(addr[11:0], data, command == "WE");
      end
      "R": begin
        if ($sscanf(line, "%s %h %h %h", command, addr, data, mask) != 4 || addr > 32'hFFF)
          fail({context_text(), "bad R line"});
        apb_read_expect(addr[11:0], data, mask, "register");
      end
      "RR": begin
        if ($sscanf(line, "%s %h %d %d", command, addr, low, high) != 4 || addr > 32'hFFF)
          fail({context_text(), "bad RR line"});
        apb_read_range(addr[11:0], low, high);
      end
      "RE": begin
        if ($sscanf(line, "%s %h", command, addr) != 2 || addr > 32'hFFF)
          fail({context_text(), "bad RE line"});
        u_apb.read(addr[11:0], 1'b1, data);
      end
      "S": begin
        if ($sscanf(
                line, "%s %d %d %h %h", command, gap, channel, sample_i, sample_q
            ) != 5 || channel < 0 || channel > 7 || sample_i > 32'hFFFFFF || sample_q > 32'hFFFFFF)
          fail({context_text(), "bad S line"});
        u_source.send(gap, channel[2:0], sample_i[23:0], sample_q[23:0]);
      end
      "F": begin
        if ($sscanf(line, "%s %d", command, count) != 2) fail({context_text(), "bad F line"});
        for (longint unsigned i = 0; i < count && u_scoreboard.outstanding() != 0; i++)
        @(posedge clk);
        if (u_scoreboard.outstanding() != 0)
          fail($sformatf(
               "%s%0d expected bursts missing after %0d cycles, next: %s",
               context_text(),
               u_scoreboard.outstanding(),
               count,
               u_scoreboard.next_outstanding()
               ));
      end
      "Q": begin
        if ($sscanf(line, "%s %d", command, count) != 2) fail({context_text(), "bad Q line"});
        wait_cycles(count);
      end
      "K": begin
        if ($sscanf(line, "%s %d", command, count) != 2) fail({context_text(), "bad K line"});
        u_sink.hold(int'(count));
      end
      "O": begin
        if ($sscanf(line, "%s %d", command, count) != 2) fail({context_text(), "bad O line"});
        check_occupancy(count);
      end
      "I": begin
        if ($sscanf(line, "%s %d", command, count) != 2 || count > 1)
          fail({context_text(), "bad I line"});
        check_irq(count != 0, "I line");
      end
      "END":   at_end = 1;
      default: fail($sformatf("%snot understood: %s", context_text(), trimmed(line)));
    endcase
  endtask

  task automatic finish_case();
    // Let a burst in the sink's output register reach the scoreboard.
    wait_cycles(2);
    if (u_scoreboard.outstanding() != 0)
      fail($sformatf(
           "%sEND with %0d expected bursts missing, next: %s",
           context_text(),
           u_scoreboard.outstanding(),
           u_scoreboard.next_outstanding()
           ));
    if (u_sink.open)
      fail($sformatf(
           "%sEND inside an unfinished burst of ch %0d type %0d after %0d beats",
           context_text(),
           u_sink.open_tid,
           u_sink.open_tuser,
           u_sink.open_beats
           ));
  endtask

  task automatic run_stim(int first, int last, output bit at_end);
    at_end = 0;
    for (int i = first; i <= last && i < stim_text.size() && !at_end; i++) begin
      stim_line = i + 1;
      if (!blank_or_comment(stim_text[i])) execute(stim_text[i], at_end);
    end
  endtask

  task automatic reset_dut(longint unsigned cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
  endtask

  // Packet case
  task automatic run_case();
    bit at_end;
    void'(u_scoreboard.load({case_dir, "/expect.txt"}));
    load_stim({case_dir, "/stim.txt"});
    run_stim(0, stim_text.size() - 1, at_end);
    if (!at_end) fail("stim.txt ended without END");
    stim_line = 0;
    finish_case();
  endtask

  // Reset under traffic
  task automatic check_outputs_in_reset();
    if (s_axis_tready !== 1'b0 || m_axis_tvalid !== 1'b0 || s_apb_pready !== 1'b0 || irq !== 1'b0)
      fail($sformatf(
           "%sin reset: s_axis_tready %b m_axis_tvalid %b s_apb_pready %b irq %b, all expected 0",
           context_text(),
           s_axis_tready,
           m_axis_tvalid,
           s_apb_pready,
           irq
           ));
  endtask

  // ID read set up in the first cycle after a reset
  task automatic check_id_after_reset(logic [31:0] id_value);
    if (id_value !== IdValue)
      fail($sformatf(
           "%sID read right after reset expected 0x%08h observed 0x%08h",
           context_text(),
           IdValue,
           id_value
           ));
    if (u_apb.done_cycle - u_apb.setup_cycle != 2)
      fail($sformatf(
           "%sID read right after reset took %0d cycles",
           context_text(),
           u_apb.done_cycle - u_apb.setup_cycle
           ));
  endtask

  task automatic run_reset_test();
    int sample_lines = 0;
    int first_channel = -1;
    int sent_before;
    bit at_end;
    bit ran_out = 0;
    logic [31:0] id_value;

    void'(u_scoreboard.load({case_dir, "/expect.txt"}));
    load_stim({case_dir, "/stim.txt"});
    foreach (stim_text[i]) begin
      string command;
      int gap_unused;
      int channel;
      if ($sscanf(
              stim_text[i], "%s %d %d", command, gap_unused, channel
          ) == 3 && command == "S") begin
        if (first_channel < 0) first_channel = channel;
        sample_lines++;
      end
    end
    if (sample_lines == 0) fail("reset test: stim.txt has no samples");

    // Traffic until the first LLR beat, then reset inside that burst
    apb_write(AddrIrqEnable, 32'hFFFF_FFFF, 1'b0);
    fork
      begin
        run_stim(0, stim_text.size() - 1, at_end);
        ran_out = 1;
      end
      @(posedge clk iff (rst_n && m_axis_tvalid && m_axis_tready && m_axis_tuser == 2'd1));
    join_any
    disable fork;
    if (ran_out) fail("reset test: stim.txt ended before the first LLR beat");
    @(negedge clk);
    if (!u_sink.open || u_sink.open_tuser != 2'd1)
      fail({context_text(), "reset test: the first LLR burst ended with its first beat"});
    $display(
        "reset after LLR beat %0d of ch %0d at stim line %0d (cycle %0d), %0d bursts received, irq %b",
        u_sink.open_beats, u_sink.open_tid, stim_line, cycle, u_scoreboard.received_total, irq);
    stim_line = 0;
    rst_n = 1'b0;
    u_source.flush();
    u_apb.idle();

    // Outputs low from the first reset edge, with a sample waiting from that edge on
    @(posedge clk);
    sent_before = u_source.sent_count;
    fork
      u_source.send(0, first_channel[2:0], 24'h000123, 24'hFFFEDC);
    join_none
    repeat (16) begin
      @(posedge clk);
      check_outputs_in_reset();
    end

    // Release, with an APB read set up in the first cycle after reset
    fork
      begin
        @(posedge clk);
        check_outputs_in_reset();
        rst_n <= 1'b1;
      end
      u_apb.read(AddrId, 1'b0, id_value);
    join
    check_id_after_reset(id_value);
    for (int i = 0; i < 64 && u_source.sent_count == sent_before; i++) @(posedge clk);
    if (u_source.sent_count == sent_before)
      fail($sformatf(
           "%ssample presented from the first cycle after reset not accepted in 64 cycles",
           context_text()
           ));
    @(posedge clk);
    if (u_source.last_accept_timestamp != 0)
      fail($sformatf(
           "%ssample presented in the first cycle after reset accepted at timestamp %0d, not 0",
           context_text(),
           u_source.last_accept_timestamp
           ));

    // The channel is disabled after reset, so the sample was dropped and counted once. The
    // counter is cleared again because the packet stimulus checks it.
    wait_cycles(8);
    if (first_channel < NumChannels) begin
      apb_read_expect(AddrChannelBase + 12'(first_channel) * 12'h80 + ChDropped, 32'd1,
                      32'hFFFF_FFFF, "CH_DROPPED");
      apb_write(AddrChannelBase + 12'(first_channel) * 12'h80 + ChDropped, 32'd0, 1'b0);
    end else begin
      apb_read_expect(AddrDroppedAbsent, 32'd1, 32'hFFFF_FFFF, "DROPPED_ABSENT");
      apb_write(AddrDroppedAbsent, 32'd0, 1'b0);
    end

    // The whole packet again from a clean block
    void'(u_scoreboard.load({case_dir, "/expect.txt"}));
    run_stim(0, stim_text.size() - 1, at_end);
    if (!at_end) fail("stim.txt ended without END");
    stim_line = 0;
    finish_case();
  endtask

  // Helper stimulus files
  typedef string lines_t[$];

  task automatic read_lines(string path, output lines_t lines);
    int fd;
    string line;
    lines.delete();
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(line, fd) > 0) lines.push_back(line);
    $fclose(fd);
  endtask

  function automatic string command_of(string line);
    string command = "";
    if (blank_or_comment(line)) return "";
    void'($sscanf(line, "%s", command));
    return command;
  endfunction

  function automatic int first_command(lines_t lines, string command);
    foreach (lines[i]) if (command_of(lines[i]) == command) return i;
    return -1;
  endfunction

  function automatic int last_command(lines_t lines, string command);
    for (int i = lines.size() - 1; i >= 0; i--) if (command_of(lines[i]) == command) return i;
    return -1;
  endfunction

  function automatic bit parse_sample(string line, output int channel, output logic [23:0] sample_i,
                                      output logic [23:0] sample_q);
    string command;
    int gap;
    logic [31:0] value_i;
    logic [31:0] value_q;
    channel  = -1;
    sample_i = '0;
    sample_q = '0;
    if ($sscanf(
            line, "%s %d %d %h %h", command, gap, channel, value_i, value_q
        ) != 5 || command != "S" || gap < 0 || channel < 0 || channel > 7 || value_i > 32'hFFFFFF ||
            value_q > 32'hFFFFFF)
      return 0;
    sample_i = value_i[23:0];
    sample_q = value_q[23:0];
    return 1;
  endfunction

  function automatic int sample_gap(string line);
    string command;
    int gap;
    if ($sscanf(line, "%s %d", command, gap) != 2 || command != "S") return -1;
    return gap;
  endfunction

  // Only the channel of the sample is wanted here.
  function automatic int sample_channel(string line);
    int channel;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [23:0] sample_i;
    logic [23:0] sample_q;
    /* verilator lint_on UNUSEDSIGNAL */
    if (!parse_sample(line, channel, sample_i, sample_q)) return -1;
    return channel;
  endfunction

  function automatic logic [11:0] channel_base(int channel);
    return AddrChannelBase + 12'(channel * 128);
  endfunction

  // The W line that sets ENABLE of a channel, and its data
  function automatic int enable_line(lines_t lines, int channel, output logic [31:0] data);
    foreach (lines[i]) begin
      string command;
      logic [31:0] addr;
      if ($sscanf(
              lines[i], "%s %h %h", command, addr, data
          ) == 3 && command == "W" && addr == 32'(channel_base(
              channel
          ) + ChConfig) && data[0])
        return i;
    end
    data = '0;
    return -1;
  endfunction

  task automatic run_lines(input lines_t lines, input int first, input int last, output bit at_end);
    at_end = 0;
    for (int i = first; i <= last && i < lines.size() && !at_end; i++) begin
      stim_line = i + 1;
      if (!blank_or_comment(lines[i])) execute(lines[i], at_end);
    end
  endtask

  task automatic read_status(int channel, output logic [31:0] status);
    u_apb.read(channel_base(channel) + ChStatus, 1'b0, status);
  endtask

  // Poll CH_STATUS until STATE reads the given value, returning the cycle of that read
  task automatic poll_state(int channel, logic [2:0] state, longint unsigned limit, string what,
                            output longint unsigned seen_cycle);
    logic [31:0] status;
    longint unsigned start = cycle;
    forever begin
      read_status(channel, status);
      if (status[2:0] == state) break;
      if (cycle - start > limit)
        fail($sformatf(
             "%sch %0d %s: CH_STATUS 0x%08h after %0d cycles",
             context_text(),
             channel,
             what,
             status,
             cycle - start
             ));
    end
    seen_cycle = cycle;
  endtask

  // Disable and enable under traffic
  bit hold_other = 0;
  bit other_paused = 0;
  bit other_done = 0;

  task automatic run_enable_reset_test();
    lines_t other;
    lines_t cut_packet;
    lines_t later_packet;
    int other_channel;
    int channel;
    int other_first;
    int other_last;
    int cut_start;
    int cut_end;
    int later_start;
    int later_end;
    int disable_at = -1;
    int enable_index;
    logic [31:0] enable_data;
    logic [31:0] data;
    logic [31:0] dropped;
    longint unsigned write_cycle;
    longint unsigned active_cycle;
    bit at_end;

    other_done = 0;
    void'(u_scoreboard.load({case_dir, "/expect.txt"}));
    read_lines({case_dir, "/other/stim.txt"}, other);
    read_lines({case_dir, "/before/stim.txt"}, cut_packet);
    read_lines({case_dir, "/after/stim.txt"}, later_packet);
    other_first = first_command(other, "S");
    other_last = last_command(other, "S");
    cut_start = first_command(cut_packet, "S");
    cut_end = last_command(cut_packet, "S");
    later_start = first_command(later_packet, "S");
    later_end = last_command(later_packet, "S");
    if (other_first < 0 || cut_start < 0 || later_start < 0)
      fail("enable test: a helper stim.txt has no samples");
    other_channel = sample_channel(other[other_first]);
    channel = sample_channel(cut_packet[cut_start]);
    if (channel == other_channel || sample_channel(later_packet[later_start]) != channel)
      fail("enable test: helper channels do not fit");
    enable_index = enable_line(later_packet, channel, enable_data);
    if (enable_index < 0 || enable_index > later_start)
      fail("enable test: no enabling write before the samples of the second packet");

    // Both channels configured and searching
    run_lines(other, 0, other_first - 1, at_end);
    run_lines(cut_packet, 0, cut_start - 1, at_end);

    fork
      begin
        for (int i = other_first; i <= other_last; i++) begin
          if (hold_other) begin
            other_paused = 1;
            wait (!hold_other);
            other_paused = 0;
          end
          stim_line = i + 1;
          if (!blank_or_comment(other[i])) execute(other[i], at_end);
        end
        other_done = 1;
      end
    join_none

    // Disable after the first LLR burst of the packet on the channel
    for (int i = cut_start; i <= cut_end && disable_at < 0; i++) begin
      stim_line = i + 1;
      if (!blank_or_comment(cut_packet[i])) execute(cut_packet[i], at_end);
      if (u_scoreboard.received_per_channel[channel] >= 2) disable_at = i;
    end
    if (disable_at < 0) fail("enable test: no LLR burst before the samples ran out");
    if (u_scoreboard.expected[other_channel].size() == 0)
      fail("enable test: the other channel's packet ended before the disable");
    $display("disable ch %0d at cycle %0d after %0d bursts, ch %0d has %0d bursts", channel, cycle,
             u_scoreboard.received_per_channel[channel], other_channel,
             u_scoreboard.received_per_channel[other_channel]);
    apb_write(channel_base(channel) + ChConfig, {enable_data[31:1], 1'b0}, 1'b0);
    poll_state(channel, StateIdle, 400000, "to IDLE after the disable", active_cycle);
    read_status(channel, data);
    if (data[StatusPendingBit]) fail({context_text(), "PENDING set with no enable waiting"});

    // Samples while disabled are dropped and counted
    u_apb.read(channel_base(channel) + ChDropped, 1'b0, dropped);
    for (int i = 0; i < 5; i++) u_source.send(32, channel[2:0], 24'h000010 * 24'(i), 24'h0);
    wait_cycles(16);
    apb_read_expect(channel_base(channel) + ChDropped, dropped + 5, '1,
                    "CH_DROPPED while disabled");
    apb_write(channel_base(channel) + ChDropped, 32'h0, 1'b0);

    // Enable again with the other channel's samples held back
    hold_other = 1;
    wait (other_paused || other_done);
    wait_cycles(16);
    run_lines(later_packet, 0, enable_index - 1, at_end);
    apb_write(channel_base(channel) + ChConfig, enable_data, 1'b0);
    write_cycle = cycle;
    poll_state(channel, StateSearch, 400, "to SEARCH after the enable", active_cycle);
    if (active_cycle - write_cycle > 256 + 4)
      fail($sformatf(
           "%sch %0d reached SEARCH %0d cycles after the enabling write",
           context_text(),
           channel,
           active_cycle - write_cycle
           ));

    // An APB access and a sample in the first cycle after SEARCH was seen
    fork
      apb_read_expect(channel_base(channel) + ChConfig, enable_data, '1,
                      "CH_CONFIG right after enable");
      begin
        int sample_channel_unused;
        logic [23:0] sample_i;
        logic [23:0] sample_q;
        void'(parse_sample(later_packet[later_start], sample_channel_unused, sample_i, sample_q));
        u_source.send(0, channel[2:0], sample_i, sample_q);
      end
    join
    if (u_apb.done_cycle - u_apb.setup_cycle != 2)
      fail($sformatf(
           "%sAPB read right after the enable took %0d cycles",
           context_text(),
           u_apb.done_cycle - u_apb.setup_cycle
           ));
    if (u_source.last_accept_cycle != u_source.last_present_cycle ||
        u_source.last_present_cycle > active_cycle + 1)
      fail($sformatf(
           "%ssample right after the enable: presented at cycle %0d, accepted at %0d, SEARCH seen at %0d",
           context_text(),
           u_source.last_present_cycle,
           u_source.last_accept_cycle,
           active_cycle
           ));
    hold_other = 0;

    // The second packet, then the other channel's own end checks
    run_lines(later_packet, later_start + 1, later_end, at_end);
    wait (other_done);
    run_lines(other, other_last + 1, other.size() - 1, at_end);
    if (!at_end) fail("enable test: the other channel's stim.txt ended without END");
    stim_line = 0;
    apb_read_expect(channel_base(channel) + ChDropped, 32'h0, '1, "CH_DROPPED after the enable");
    apb_read_expect(channel_base(channel) + ChStatus, 32'h0000_0001, 32'h0000_FF1F,
                    "CH_STATUS after the second packet");
    finish_case();
  endtask

  // Enabled channel at SF7 and 500 kHz, and the samples around its disable
  localparam logic [31:0] ConfigSf7 = 32'h0002_2071;
  localparam int SamplesBefore = 200;
  localparam int SamplesCut = 100;

  // Shared with the sample process that each test step forks off
  int each_channel;
  int each_sent;
  bit each_stop;

  // Each channel's ENABLE cleared while its samples flow, then set again with
  // back-to-back samples and CH_STATUS reads, so that a sample of the channel
  // is presented in the first cycle in which it is active again
  task automatic run_enable_each_test();
    logic [31:0] status;
    logic [31:0] dropped;
    longint unsigned seen_cycle;
    longint unsigned write_cycle;
    int taken;

    for (int channel = 0; channel < NumChannels; channel++) begin
      apb_write(channel_base(channel) + ChConfig, ConfigSf7, 1'b0);
      poll_state(channel, StateSearch, 400, "to SEARCH after the first enable", seen_cycle);

      // Cut while the samples of a search window still arrive
      each_channel = channel;
      each_sent = 0;
      fork
        for (int i = 0; i < SamplesBefore + SamplesCut; i++) begin
          u_source.send(40, 3'(each_channel), 24'(i * 40961), 24'(i * 20483));
          each_sent++;
        end
      join_none
      wait (each_sent == SamplesBefore);
      apb_write(channel_base(channel) + ChConfig, {ConfigSf7[31:1], 1'b0}, 1'b0);
      wait fork;
      poll_state(channel, StateIdle, 400000, "to IDLE after the disable", seen_cycle);
      u_apb.read(channel_base(channel) + ChDropped, 1'b0, dropped);
      if (dropped == 0 || dropped > SamplesCut)
        fail($sformatf(
             "%sch %0d CH_DROPPED %0d after %0d samples sent past the disable",
             context_text(),
             channel,
             dropped,
             SamplesCut
             ));
      apb_write(channel_base(channel) + ChDropped, 32'h0, 1'b0);

      // Enable again under back-to-back samples and reads
      apb_write(channel_base(channel) + ChConfig, ConfigSf7, 1'b0);
      write_cycle = cycle;
      each_stop = 0;
      each_sent = 0;
      fork
        while (!each_stop) begin
          u_source.send(0, 3'(each_channel), 24'(each_sent * 12289), 24'(each_sent * 7));
          each_sent++;
        end
      join_none
      poll_state(channel, StateSearch, 400, "to SEARCH after the enable", seen_cycle);
      taken = each_sent + 8;
      wait (each_sent >= taken);
      each_stop = 1;
      wait fork;
      if (seen_cycle - write_cycle > 256 + 4)
        fail($sformatf(
             "%sch %0d reached SEARCH %0d cycles after the enabling write",
             context_text(),
             channel,
             seen_cycle - write_cycle
             ));
      apb_read_expect(channel_base(channel) + ChConfig, ConfigSf7, '1, "CH_CONFIG after the enable");

      // Samples before the channel was active are dropped, and the eight after
      // SEARCH was seen are taken
      u_apb.read(channel_base(channel) + ChDropped, 1'b0, dropped);
      if (dropped > 32'(each_sent - 8))
        fail($sformatf(
             "%sch %0d CH_DROPPED %0d of %0d samples sent across the enable",
             context_text(),
             channel,
             dropped,
             each_sent
             ));

      // Leave the channel idle for the next one
      apb_write(channel_base(channel) + ChConfig, {ConfigSf7[31:1], 1'b0}, 1'b0);
      poll_state(channel, StateIdle, 400000, "to IDLE at the end", seen_cycle);
      read_status(channel, status);
      if (status[StatusPendingBit]) fail({context_text(), "PENDING set with no enable waiting"});
      apb_write(channel_base(channel) + ChDropped, 32'h0, 1'b0);
    end
    if (u_scoreboard.received_total != 0)
      fail($sformatf("%s%0d bursts from channels that saw no packet", context_text(),
                     u_scoreboard.received_total));
  endtask

  // Samples of value zero on one channel, each one's accepting edge kept
  int zeros_channel;
  int zeros_gap;
  int zeros_limit;
  int zeros_sent;
  bit zeros_stop;
  longint unsigned zeros_accepted[$];

  task automatic send_zeros();
    while (!zeros_stop && zeros_sent < zeros_limit) begin
      u_source.send(zeros_gap, 3'(zeros_channel), 24'h0, 24'h0);
      zeros_accepted.push_back(u_source.last_accept_cycle);
      zeros_sent++;
    end
  endtask

  task automatic start_zeros(int channel, int gap, int limit);
    zeros_channel = channel;
    zeros_gap = gap;
    zeros_limit = limit;
    zeros_sent = 0;
    zeros_stop = 0;
    zeros_accepted.delete();
  endtask

  // SF8 at 500 kHz, 40 cycles per sample
  localparam logic [31:0] ConfigSf8 = 32'h0002_2081;
  localparam int DroppedGap = 40;
  localparam int DroppedChannel = 0;

  // Disable while the third search job runs and samples keep coming. Every sample
  // accepted from the disabling write's access phase on must be counted in
  // CH_DROPPED, and one accepted before it may be counted too because it can still
  // be in the ingest pipeline.
  task automatic run_disable_dropped_test();
    logic [11:0] base = channel_base(DroppedChannel);
    logic [31:0] dropped;
    longint unsigned seen_cycle;
    longint unsigned write_cycle;
    int idle_count;
    int after_write = 0;
    int before_idle = 0;

    apb_write(AddrTickCycles, 32'(DroppedGap), 1'b0);
    apb_write(base + ChConfig, ConfigSf8, 1'b0);
    poll_state(DroppedChannel, StateSearch, 400, "to SEARCH after the enable", seen_cycle);

    // Third window's job past its load
    start_zeros(DroppedChannel, DroppedGap, 1 << 30);
    fork
      send_zeros();
    join_none
    wait (zeros_sent == 3 * 256);
    wait_cycles(4 * 256 + 4 * 256 / 7 + 200);
    apb_read_expect(base + ChStatus, 32'(StateSearch), 32'h7, "CH_STATUS before the disable");
    apb_read_expect(base + ChDropped, 32'h0, '1, "CH_DROPPED before the disable");

    // Disable, and samples until IDLE and 64 after
    apb_write(base + ChConfig, {ConfigSf8[31:1], 1'b0}, 1'b0);
    write_cycle = u_apb.done_cycle;
    poll_state(DroppedChannel, StateIdle, 400000, "to IDLE after the disable", seen_cycle);
    idle_count = zeros_sent;
    wait (zeros_sent >= idle_count + 64);
    zeros_stop = 1;
    wait fork;
    wait_cycles(32);

    foreach (zeros_accepted[i]) begin
      if (zeros_accepted[i] >= write_cycle) begin
        after_write++;
        if (i < idle_count) before_idle++;
      end
    end
    u_apb.read(base + ChDropped, 1'b0, dropped);
    $display("disable at cycle %0d: %0d samples from the write on, %0d before IDLE, CH_DROPPED %0d",
             write_cycle, after_write, before_idle, dropped);
    if (dropped != 32'(after_write) && dropped != 32'(after_write + 1))
      fail($sformatf(
           "%sCH_DROPPED %0d after %0d samples from the disabling write on, expected %0d or %0d",
           context_text(),
           dropped,
           after_write,
           after_write,
           after_write + 1
           ));
    if (u_scoreboard.received_total != 0)
      fail($sformatf(
           "%s%0d bursts from samples of value zero", context_text(), u_scoreboard.received_total));
  endtask

  // Reset held for exactly one rising edge while the FFT holds a search job, then the
  // packet of the stimulus case in full
  task automatic run_reset_short_test();
    lines_t lines;
    int first;
    int last;
    int channel;
    int gap;
    int enable_index;
    logic [31:0] config_data;
    logic [31:0] busy_first;
    logic [31:0] busy_second;
    logic [31:0] id_value;
    longint unsigned first_cycle;
    int edges_before;
    bit at_end;

    read_lines({case_dir, "/stim.txt"}, lines);
    first = first_command(lines, "S");
    last  = last_command(lines, "S");
    if (first < 0 || last <= first) fail("short reset test: stim.txt has too few samples");
    channel = sample_channel(lines[first]);
    gap = sample_gap(lines[first+1]);
    enable_index = enable_line(lines, channel, config_data);
    if (enable_index < 0 || enable_index > first)
      fail("short reset test: no enabling write before the samples");

    // Two search windows in, then 600 cycles into the second one's job
    run_lines(lines, 0, first - 1, at_end);
    stim_line = 0;
    start_zeros(channel, gap, 2 * (1 << config_data[7:4]) + 600 / gap);
    send_zeros();

    // FFT_BUSY counts every cycle between two reads while the job runs
    u_apb.read(AddrFftBusy, 1'b0, busy_first);
    first_cycle = u_apb.done_cycle;
    u_apb.read(AddrFftBusy, 1'b0, busy_second);
    if (longint'(busy_second - busy_first) != u_apb.done_cycle - first_cycle)
      fail($sformatf(
           "%sFFT_BUSY rose by %0d in %0d cycles before the reset, the FFT holds no job",
           context_text(),
           busy_second - busy_first,
           u_apb.done_cycle - first_cycle
           ));

    // rst_n low at the next rising edge only, with an APB read set up right after it
    $display("one-cycle reset at cycle %0d, FFT_BUSY %0d", cycle + 1, busy_second);
    edges_before = reset_edges;
    rst_n <= 1'b0;
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      u_apb.read(AddrId, 1'b0, id_value);
    join
    if (reset_edges != edges_before + 1)
      fail($sformatf("%srst_n low at %0d edges", context_text(), reset_edges - edges_before));
    check_id_after_reset(id_value);
    apb_read_expect(AddrFftBusy, 32'h0, '1, "FFT_BUSY after the reset");
    apb_read_expect(channel_base(channel) + ChStatus, 32'h0, '1, "CH_STATUS after the reset");

    // The whole packet from the reset block
    void'(u_scoreboard.load({case_dir, "/expect.txt"}));
    run_lines(lines, 0, lines.size() - 1, at_end);
    if (!at_end) fail("stim.txt ended without END");
    stim_line = 0;
    finish_case();
  endtask

  // Probe the delay from an enabling write to the first sample written to the ring,
  // one sample per enable on the idle channel
  localparam int ActivationLimit = 256 + 4;

  task automatic probe_activation(int channel, logic [31:0] config_data, int delay,
                                  output bit written);
    logic [31:0] dropped_first;
    logic [31:0] dropped_then;
    longint unsigned write_cycle;
    longint unsigned seen_cycle;

    u_apb.read(channel_base(channel) + ChDropped, 1'b0, dropped_first);
    apb_write(channel_base(channel) + ChConfig, config_data, 1'b0);
    write_cycle = u_apb.done_cycle;
    wait_cycles(longint'(delay - 1));
    u_source.send(0, 3'(channel), 24'h0, 24'h0);
    if (u_source.last_accept_cycle != write_cycle + longint'(delay))
      fail($sformatf(
           "%sprobe sample accepted %0d cycles after the enabling write, not %0d",
           context_text(),
           u_source.last_accept_cycle - write_cycle,
           delay
           ));
    wait_cycles(16);
    u_apb.read(channel_base(channel) + ChDropped, 1'b0, dropped_then);
    if (dropped_then != dropped_first && dropped_then != dropped_first + 1)
      fail($sformatf(
           "%sCH_DROPPED rose from %0d to %0d for one probe sample",
           context_text(),
           dropped_first,
           dropped_then
           ));
    written = dropped_then == dropped_first;
    apb_write(channel_base(channel) + ChConfig, {config_data[31:1], 1'b0}, 1'b0);
    poll_state(channel, StateIdle, 400000, "to IDLE after a probe", seen_cycle);

    // An activation without samples after a written probe leaves the write count at
    // INDEX_START, so the next probe's activation starts from there. Only the enable after
    // the cut packet then meets a write count that jumps back to INDEX_START.
    if (written) begin
      apb_write(channel_base(channel) + ChConfig, config_data, 1'b0);
      poll_state(channel, StateSearch, 400, "to SEARCH without samples", seen_cycle);
      apb_write(channel_base(channel) + ChConfig, {config_data[31:1], 1'b0}, 1'b0);
      poll_state(channel, StateIdle, 400000, "to IDLE without samples", seen_cycle);
    end
  endtask

  task automatic find_activation_delay(int channel, logic [31:0] config_data, output int delay);
    int low = 0;
    int high = ActivationLimit;
    bit written;

    probe_activation(channel, config_data, high, written);
    if (!written)
      fail($sformatf(
           "%sch %0d: sample %0d cycles after the enabling write dropped",
           context_text(),
           channel,
           high
           ));
    while (high - low > 1) begin
      int middle = (low + high) / 2;
      probe_activation(channel, config_data, middle, written);
      if (written) high = middle;
      else low = middle;
    end
    delay = high;
  endtask

  // Disable in header window 6 with samples still arriving, then an enable timed so that
  // the channel turns active in the cycle in which the next packet's first sample is
  // accepted. That sample must be the new activation's first, so no sample is dropped
  // from the enabling write on.
  task automatic run_enable_sample_test();
    lines_t cut_packet;
    lines_t later_packet;
    int channel;
    int gap;
    int cut_start;
    int cut_end;
    int later_start;
    int later_end;
    int later_flush;
    int later_channel;
    int enable_index;
    int delay;
    logic [31:0] enable_data;
    logic [31:0] dropped;
    logic [23:0] sample_i;
    logic [23:0] sample_q;
    longint unsigned seen_cycle;
    longint unsigned write_cycle;
    bit at_end;

    void'(u_scoreboard.load({case_dir, "/expect.txt"}));
    read_lines({case_dir, "/before/stim.txt"}, cut_packet);
    read_lines({case_dir, "/after/stim.txt"}, later_packet);
    cut_start = first_command(cut_packet, "S");
    cut_end = last_command(cut_packet, "S");
    later_start = first_command(later_packet, "S");
    later_end = last_command(later_packet, "S");
    if (cut_start < 0 || cut_end <= cut_start || later_start < 0)
      fail("enable sample test: a helper stim.txt has too few samples");
    channel = sample_channel(cut_packet[cut_start]);
    gap = sample_gap(cut_packet[cut_start+1]);
    if (!parse_sample(
            later_packet[later_start], later_channel, sample_i, sample_q
        ) || later_channel != channel)
      fail("enable sample test: helper channels do not fit");
    enable_index = enable_line(later_packet, channel, enable_data);
    if (enable_index < 0 || enable_index > later_start)
      fail("enable sample test: no enabling write before the samples of the second packet");
    later_flush = -1;
    for (int i = later_end + 1; i < later_packet.size() && later_flush < 0; i++)
      if (command_of(later_packet[i]) == "F") later_flush = i;
    if (later_flush < 0) fail("enable sample test: no F line after the second packet");

    // Activation delay on the idle channel
    run_lines(later_packet, 0, enable_index - 1, at_end);
    stim_line = 0;
    find_activation_delay(channel, enable_data, delay);
    $display("ch %0d: first sample written %0d cycles after the enabling write", channel, delay);
    apb_write(channel_base(channel) + ChDropped, 32'h0, 1'b0);

    // First packet up to header window 6
    run_lines(cut_packet, 0, cut_end, at_end);
    stim_line = 0;
    apb_read_expect(channel_base(channel) + ChStatus, 32'(StateHeader), 32'h7,
                    "CH_STATUS before the disable");
    apb_write(channel_base(channel) + ChConfig, {enable_data[31:1], 1'b0}, 1'b0);

    // Samples until IDLE and eight after
    start_zeros(channel, gap, 1 << 30);
    fork
      send_zeros();
    join_none
    poll_state(channel, StateIdle, 400000, "to IDLE after the disable", seen_cycle);
    zeros_limit = zeros_sent + 8;
    wait fork;
    wait_cycles(16);

    // Enable, and the second packet's first sample in the cycle of the activation
    run_lines(later_packet, 0, enable_index - 1, at_end);
    stim_line = 0;
    u_apb.read(channel_base(channel) + ChDropped, 1'b0, dropped);
    apb_write(channel_base(channel) + ChConfig, enable_data, 1'b0);
    write_cycle = u_apb.done_cycle;
    $display("ch %0d enabled at cycle %0d with %0d dropped, first sample due at cycle %0d",
             channel, write_cycle, dropped, write_cycle + longint'(delay));
    wait_cycles(longint'(delay - 1));
    u_source.send(0, channel[2:0], sample_i, sample_q);
    if (u_source.last_accept_cycle != write_cycle + longint'(delay))
      fail($sformatf(
           "%sfirst sample accepted %0d cycles after the enabling write, not %0d",
           context_text(),
           u_source.last_accept_cycle - write_cycle,
           delay
           ));

    // The second packet against the model
    run_lines(later_packet, later_start + 1, later_end, at_end);
    run_lines(later_packet, later_flush, later_flush, at_end);
    stim_line = 0;
    finish_case();
    apb_read_expect(channel_base(channel) + ChDropped, dropped, '1,
                    "CH_DROPPED after the second packet");
    apb_read_expect(channel_base(channel) + ChStatus, 32'h0000_0001, 32'h0000_FF1F,
                    "CH_STATUS after the second packet");
  endtask

  // Interrupt causes
  task automatic expect_irq_level(bit level, int cycles, string when);
    for (int i = 0; i < cycles; i++) check_irq(level, when);
  endtask

  task automatic exercise_irq_bit(int bit_index, logic [31:0] raw_before);
    logic [31:0] mask = 32'd1 << bit_index;
    string name = $sformatf("IRQ_RAW bit %0d", bit_index);

    apb_write(AddrIrqEnable, ~raw_before, 1'b0);
    expect_irq_level(1'b0, 8, {name, " masked, every clear bit enabled"});
    apb_write(AddrIrqEnable, mask, 1'b0);
    expect_irq_level(1'b1, 8, {name, " enabled"});
    apb_read_expect(AddrIrqStatus, mask, '1, {"IRQ_STATUS with ", name, " enabled"});
    apb_write(AddrIrqEnable, 32'h0, 1'b0);
    expect_irq_level(1'b0, 8, {name, " masked again"});
    apb_read_expect(AddrIrqRaw, raw_before, '1, {"IRQ_RAW with ", name, " masked"});
    apb_write(AddrIrqEnable, mask, 1'b0);
    expect_irq_level(1'b1, 8, {name, " enabled again"});
    apb_write(AddrIrqRaw, mask, 1'b0);
    expect_irq_level(1'b0, 8, {name, " cleared"});
    apb_read_expect(AddrIrqRaw, raw_before & ~mask, '1, {"IRQ_RAW after clearing ", name});
    apb_read_expect(AddrIrqStatus, 32'h0, '1, {"IRQ_STATUS after clearing ", name});
    apb_write(AddrIrqEnable, 32'h0, 1'b0);
  endtask

  task automatic run_irq_test();
    string helpers[3] = '{"packet", "header_error", "overflow"};
    logic [31:0] causes[3] = '{32'h3, 32'h4, 32'h8};

    void'(u_scoreboard.load({case_dir, "/expect.txt"}));
    apb_read_expect(AddrIrqRaw, 32'h0, '1, "IRQ_RAW after reset");
    apb_read_expect(AddrIrqEnable, 32'h0, '1, "IRQ_ENABLE after reset");

    foreach (helpers[h]) begin
      lines_t lines;
      int first;
      int last;
      int channel;
      bit at_end;
      logic [31:0] raw;

      read_lines({case_dir, "/", helpers[h], "/stim.txt"}, lines);
      first = first_command(lines, "S");
      last  = last_command(lines, "S");
      if (first < 0) fail({"irq test: ", helpers[h], " has no samples"});
      channel = sample_channel(lines[first]);
      raw = causes[h] << (4 * channel);

      // Raise the cause with every interrupt masked
      check_irq_low = 1;
      if (helpers[h] == "overflow") begin
        run_lines(lines, 0, last, at_end);
        wait_cycles(64);
        read_status(channel, raw);
        if (!raw[StatusOverflowBit])
          fail($sformatf(
               "%sch %0d CH_STATUS 0x%08h without OVERFLOW after %0d fast samples",
               context_text(),
               channel,
               raw,
               last - first + 1
               ));
        u_apb.read(channel_base(channel) + ChSearchSkip, 1'b0, raw);
        if (raw == 0) fail({context_text(), "overflow without a skipped search window"});
        $display("overflow: ch %0d skipped %0d search windows", channel, raw);
        raw = causes[h] << (4 * channel);
      end else begin
        run_lines(lines, 0, lines.size() - 1, at_end);
        if (!at_end) fail({"irq test: ", helpers[h], " stim.txt ended without END"});
      end
      stim_line = 0;
      wait_cycles(4);
      check_irq_low = 0;
      apb_read_expect(AddrIrqRaw, raw, '1, {"IRQ_RAW after the ", helpers[h], " cause"});

      // Each bit masks, raises irq and clears on its own
      for (int b = 0; b < 32; b++) begin
        if (raw[b]) begin
          exercise_irq_bit(b, raw);
          raw[b] = 1'b0;
        end
      end
      if (helpers[h] == "overflow") begin
        apb_write(channel_base(channel) + ChStatus, 32'h1 << StatusOverflowBit, 1'b0);
        apb_read_expect(channel_base(channel) + ChStatus, 32'h0000_0001, 32'h0000_001F,
                        "CH_STATUS after clearing OVERFLOW");
      end
    end
    finish_case();
  endtask

  // Register map
  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WC,
    ACCESS_TIMESTAMP,
    ACCESS_LOAD_HI,
    ACCESS_CYCLES
  } access_e;

  typedef struct {
    logic [11:0] addr;
    string name;
    access_e access;
    logic [31:0] reset_value;
    logic [31:0] mask;
  } register_t;

  register_t registers[$];

  function automatic void add_register(logic [11:0] addr, string name, access_e access,
                                       logic [31:0] reset_value, logic [31:0] mask);
    register_t item;
    item.addr = addr;
    item.name = name;
    item.access = access;
    item.reset_value = reset_value;
    item.mask = mask;
    registers.push_back(item);
  endfunction

  function automatic void build_register_map();
    registers.delete();
    add_register(12'h000, "ID", ACCESS_RO, IdValue, '1);
    add_register(12'h004, "BUILD", ACCESS_RO, {24'h0, 4'(MaxSf), 4'(NumChannels)}, '1);
    add_register(12'h008, "TICK_CYCLES", ACCESS_RW, 32'd1200, 32'h0000_FFFF);
    add_register(12'h010, "IRQ_RAW", ACCESS_W1C, 32'h0, '1);
    add_register(12'h014, "IRQ_ENABLE", ACCESS_RW, 32'h0, IrqMask);
    add_register(12'h018, "IRQ_STATUS", ACCESS_RO, 32'h0, '1);
    add_register(12'h020, "TIMESTAMP_LO", ACCESS_TIMESTAMP, 32'h0, '1);
    add_register(12'h024, "TIMESTAMP_HI", ACCESS_RO, 32'h0, '1);
    add_register(12'h028, "TIMESTAMP_LOAD_LO", ACCESS_RW, 32'h0, '1);
    add_register(12'h02C, "TIMESTAMP_LOAD_HI", ACCESS_LOAD_HI, 32'h0, '1);
    add_register(12'h030, "FFT_BUSY", ACCESS_WC, 32'h0, '1);
    add_register(12'h034, "FFT_CYCLES", ACCESS_CYCLES, 32'h0, '1);
    add_register(12'h040, "DROPPED_ABSENT", ACCESS_WC, 32'h0, '1);
    for (int c = 0; c < NumChannels; c++) begin
      logic [11:0] base = AddrChannelBase + 12'(c) * 12'h80;
      string ch = $sformatf("[%0d]", c);
      add_register(base + 12'h00, {"CH_CONFIG", ch}, ACCESS_RW, 32'h0002_20C0, 32'h0007_37F1);
      add_register(base + 12'h04, {"CH_SYNC_WORD", ch}, ACCESS_RW, 32'h0020_0010, 32'h0FFF_0FFF);
      add_register(base + 12'h08, {"CH_THRESHOLD", ch}, ACCESS_RW, 32'h0040_00A0, 32'h0FFF_0FFF);
      add_register(base + 12'h0C, {"CH_NCO_FREQ", ch}, ACCESS_RW, 32'h0, '1);
      add_register(base + 12'h10, {"CH_GAIN", ch}, ACCESS_RW, 32'h000C_0100, 32'h001F_FFFF);
      add_register(base + 12'h14, {"CH_STATUS", ch}, ACCESS_W1C, 32'h0, '1);
      add_register(base + 12'h18, {"CH_HEADER", ch}, ACCESS_RO, 32'h0, '1);
      add_register(base + 12'h1C, {"CH_FREQ", ch}, ACCESS_RO, 32'h0, '1);
      add_register(base + 12'h20, {"CH_TIME", ch}, ACCESS_RO, 32'h0, '1);
      add_register(base + 12'h24, {"CH_LEVEL", ch}, ACCESS_RO, 32'h0, '1);
      add_register(base + 12'h40, {"CH_DETECT", ch}, ACCESS_WC, 32'h0, '1);
      add_register(base + 12'h44, {"CH_SYNC_FAIL", ch}, ACCESS_WC, 32'h0, '1);
      add_register(base + 12'h48, {"CH_HEADER_ERROR", ch}, ACCESS_WC, 32'h0, '1);
      add_register(base + 12'h4C, {"CH_PACKET", ch}, ACCESS_WC, 32'h0, '1);
      add_register(base + 12'h50, {"CH_CAPTURE", ch}, ACCESS_WC, 32'h0, '1);
      add_register(base + 12'h54, {"CH_ABORT_OVERFLOW", ch}, ACCESS_WC, 32'h0, '1);
      add_register(base + 12'h58, {"CH_ABORT_OVERRUN", ch}, ACCESS_WC, 32'h0, '1);
      add_register(base + 12'h5C, {"CH_SEARCH_SKIP", ch}, ACCESS_WC, 32'h0, '1);
      add_register(base + 12'h60, {"CH_DROPPED", ch}, ACCESS_WC, 32'h0, '1);
      add_register(base + 12'h64, {"CH_SATURATED", ch}, ACCESS_WC, 32'h0, '1);
      add_register(base + 12'h68, {"CH_PACKET_END", ch}, ACCESS_WC, 32'h0, '1);
    end
  endfunction

  function automatic bit is_mapped(logic [11:0] addr);
    foreach (registers[i]) if (registers[i].addr == addr) return 1;
    return 0;
  endfunction

  // Register-specific write pattern, with the ENABLE bit kept clear
  function automatic logic [31:0] pattern(int index, bit second);
    logic [31:0] value = 32'h9E37_79B9 * 32'(index + 1);
    if (registers[index].name.substr(0, 8) == "CH_CONFIG")
      value = (second ? 32'h0000_2280 : 32'h0007_1570) | ~registers[index].mask;
    else if (second) value = ~value;
    return value;
  endfunction

  // A counter-like value must lie between what it was when the access began and ended.
  task automatic check_timestamp_read(string name, logic [63:0] observed);
    logic [63:0] latest = timestamp_model;
    if (observed > latest || observed + 64'd3 < latest)
      fail($sformatf(
           "%s%s expected %0d to %0d observed %0d",
           context_text(),
           name,
           latest - 3,
           latest,
           observed
           ));
  endtask

  task automatic check_reset_values(string when);
    logic [31:0] data;
    foreach (registers[i]) begin
      case (registers[i].access)
        ACCESS_TIMESTAMP: begin
          u_apb.read(registers[i].addr, 1'b0, data);
          check_timestamp_read({when, " TIMESTAMP_LO"}, {timestamp_model[63:32], data});
        end
        ACCESS_CYCLES: begin
          u_apb.read(registers[i].addr, 1'b0, data);
          if (64'(data) > timestamp_model)
            fail($sformatf(
                 "%s%s FFT_CYCLES %0d exceeds the cycles since reset %0d",
                 context_text(),
                 when,
                 data,
                 timestamp_model
                 ));
        end
        default:
        apb_read_expect(registers[i].addr, registers[i].reset_value, '1, {
                        when, " ", registers[i].name});
      endcase
    end
  endtask

  task automatic run_regs_test();
    logic [31:0] data;
    logic [31:0] written[$];
    logic [63:0] load_value;

    build_register_map();
    check_irq_low = 1;

    // Reset values
    check_reset_values("reset value of");
    for (int low = 1; low < 4; low++)
      apb_read_expect(12'(low), IdValue, '1, "ID with PADDR[1:0] set");

    // Read-only and write-one-to-clear registers ignore writes
    foreach (registers[i]) begin
      if (registers[i].access == ACCESS_RO || registers[i].access == ACCESS_W1C) begin
        apb_write(registers[i].addr, 32'hFFFF_FFFF, 1'b0);
        apb_read_expect(registers[i].addr, registers[i].reset_value, '1, {
                        registers[i].name, " after write"});
      end
    end

    // Read-write fields, two patterns written to every register before reading back
    for (int second = 0; second < 2; second++) begin
      foreach (registers[i])
      if (registers[i].access == ACCESS_RW)
        apb_write(registers[i].addr, pattern(i, second != 0), 1'b0);
      foreach (registers[i])
      if (registers[i].access == ACCESS_RW)
        apb_read_expect(registers[i].addr, pattern(i, second != 0) & registers[i].mask, '1, {
                        registers[i].name, " read back"});
    end
    foreach (registers[i])
      if (registers[i].access == ACCESS_RW)
        apb_write(registers[i].addr, registers[i].reset_value, 1'b0);

    // Counters take the written value
    written.delete();
    foreach (registers[i]) begin
      if (registers[i].access == ACCESS_WC || registers[i].access == ACCESS_CYCLES) begin
        written.push_back(pattern(i, 1'b0));
        apb_write(registers[i].addr, written[$], 1'b0);
      end
    end
    foreach (registers[i]) begin
      if (registers[i].access == ACCESS_WC) begin
        apb_read_expect(registers[i].addr, written.pop_front(), '1, {
                        registers[i].name, " after write"});
      end else if (registers[i].access == ACCESS_CYCLES) begin
        logic [31:0] base = written.pop_front();
        u_apb.read(registers[i].addr, 1'b0, data);
        if (data - base > 32'(registers.size() * 8))
          fail($sformatf("%sFFT_CYCLES written 0x%08h read 0x%08h", context_text(), base, data));
      end
    end
    foreach (registers[i])
      if (registers[i].access == ACCESS_WC || registers[i].access == ACCESS_CYCLES)
        apb_write(registers[i].addr, 32'h0, 1'b0);

    // Byte strobes
    u_apb.write(AddrIrqEnable, 32'hFFFF_FFFF, 4'b0101, 1'b0);
    apb_read_expect(AddrIrqEnable, 32'h00FF_00FF & IrqMask, '1, "IRQ_ENABLE after PSTRB 0101");
    u_apb.write(AddrIrqEnable, 32'h1234_5678, 4'b1010, 1'b0);
    apb_read_expect(AddrIrqEnable, 32'h12FF_56FF & IrqMask, '1, "IRQ_ENABLE after PSTRB 1010");
    u_apb.write(AddrIrqEnable, 32'hFFFF_FFFF, 4'b0000, 1'b0);
    apb_read_expect(AddrIrqEnable, 32'h12FF_56FF & IrqMask, '1, "IRQ_ENABLE after PSTRB 0000");
    apb_write(AddrIrqEnable, 32'h0, 1'b0);
    u_apb.write(AddrChannelBase + 12'h0C, 32'hAABB_CCDD, 4'b1000, 1'b0);
    apb_read_expect(AddrChannelBase + 12'h0C, 32'hAA00_0000, '1, "CH_NCO_FREQ[0] after PSTRB 1000");
    apb_write(AddrChannelBase + 12'h0C, 32'h0, 1'b0);

    // Unmapped addresses
    for (int word = 0; word < 1024; word++) begin
      logic [11:0] addr = 12'(word * 4);
      if (is_mapped(addr)) continue;
      u_apb.read(addr, 1'b1, data);
      apb_write(addr, 32'hFFFF_FFFF, 1'b1);
    end
    check_reset_values("after unmapped writes,");

    // Enable and disable with no samples
    apb_write(AddrChannelBase + ChConfig, 32'h0002_20C1, 1'b0);
    apb_read_expect(AddrChannelBase + ChConfig, 32'h0002_20C1, '1, "CH_CONFIG[0] enabled");
    wait_cycles(64);
    apb_read_expect(AddrChannelBase + ChStatus, 32'h0000_0001, '1,
                    "CH_STATUS[0] enabled, no samples");
    apb_write(AddrChannelBase + ChConfig, 32'h0002_20C0, 1'b0);
    wait_cycles(64);
    apb_read_expect(AddrChannelBase + ChStatus, 32'h0, '1, "CH_STATUS[0] disabled");

    // Timestamp load, across a carry into the upper half
    load_value = 64'h0000_0007_FFFF_FFF0;
    apb_write(AddrTimestampLoadLo, load_value[31:0], 1'b0);
    apb_write(AddrTimestampLoadHi, load_value[63:32], 1'b0);
    apb_read_expect(AddrTimestampLoadLo, load_value[31:0], '1, "TIMESTAMP_LOAD_LO");
    apb_read_expect(AddrTimestampLoadHi, load_value[63:32], '1, "TIMESTAMP_LOAD_HI");
    if (timestamp_model < load_value || timestamp_model > load_value + 64'd16)
      fail($sformatf(
           "%stimestamp model %0d after load of %0d", context_text(), timestamp_model, load_value));
    repeat (2) begin
      logic [31:0] high;
      u_apb.read(AddrTimestampLo, 1'b0, data);
      check_timestamp_read("TIMESTAMP_LO after load", {timestamp_model[63:32], data});
      u_apb.read(AddrTimestampHi, 1'b0, high);
      check_timestamp_read("TIMESTAMP_HI:TIMESTAMP_LO after load", {high, data});
    end
    check_irq_low = 0;
  endtask

  function automatic string base_name(string path);
    int last = path.len() - 1;
    while (last > 0 && path[last] == "/") last--;
    for (int i = last; i >= 0; i--) if (path[i] == "/") return path.substr(i + 1, last);
    return path.substr(0, last);
  endfunction

  // Main sequence
  initial begin
    string plus_name;
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = "";
    if ($value$plusargs("case_name=%s", plus_name)) case_name = plus_name;
    else if (case_dir.len() > 0) case_name = base_name(case_dir);
    void'($value$plusargs("test=%s", test_mode));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    verbose = $test$plusargs("verbose");

    reset_dut(16);
    @(posedge clk);

    case (test_mode)
      "case": begin
        if (case_dir.len() == 0) fail("no +case_dir given");
        run_case();
      end
      "reset": begin
        if (case_dir.len() == 0) fail("no +case_dir given");
        run_reset_test();
      end
      "enable_reset": begin
        if (case_dir.len() == 0) fail("no +case_dir given");
        run_enable_reset_test();
      end
      "enable_each": run_enable_each_test();
      "disable_dropped": run_disable_dropped_test();
      "reset_short": begin
        if (case_dir.len() == 0) fail("no +case_dir given");
        run_reset_short_test();
      end
      "enable_sample": begin
        if (case_dir.len() == 0) fail("no +case_dir given");
        run_enable_sample_test();
      end
      "irq": begin
        if (case_dir.len() == 0) fail("no +case_dir given");
        run_irq_test();
      end
      "regs":  run_regs_test();
      default: fail($sformatf("unknown +test=%s", test_mode));
    endcase
    pass();
  end

endmodule

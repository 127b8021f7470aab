// Unit testbench of vrx_ingest, driven by a command file from gen_ingest.py
// Testbench variables start from declared values, and the monitors count at once.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off BLKSEQ */
module tb_ingest;

  parameter int NUM_CHANNELS = 8;
  parameter int MAX_SF = 12;
  parameter logic [31:0] INDEX_START = 32'd0;

  localparam int DrainLimit = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic [47:0] s_axis_tdata = '0;
  logic [2:0] s_axis_tuser = '0;
  logic [NUM_CHANNELS-1:0] ch_active = '0;
  logic [NUM_CHANNELS-1:0] ch_live = '0;
  logic [32*NUM_CHANNELS-1:0] cfg_nco_freq = '0;
  logic [16*NUM_CHANNELS-1:0] cfg_gain = '0;
  logic [63:0] timestamp = '0;
  logic ring_rd_valid = 1'b0;
  logic ring_rd_ready;
  logic [2:0] ring_rd_ch = '0;
  logic [12:0] ring_rd_slot = '0;
  logic ring_rd_data_valid;
  logic [19:0] ring_rd_data;
  logic [32*NUM_CHANNELS-1:0] write_count;
  logic [64*NUM_CHANNELS-1:0] cap_timestamp;
  logic [32*NUM_CHANNELS-1:0] cap_index;
  logic [NUM_CHANNELS-1:0] ev_dropped;
  logic [NUM_CHANNELS-1:0] ev_saturated;
  logic ev_absent;

  vrx_ingest #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .MAX_SF(MAX_SF),
      .INDEX_START(INDEX_START)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .ch_active(ch_active),
      .ch_live(ch_live),
      .cfg_nco_freq(cfg_nco_freq),
      .cfg_gain(cfg_gain),
      .timestamp(timestamp),
      .ring_rd_valid(ring_rd_valid),
      .ring_rd_ready(ring_rd_ready),
      .ring_rd_ch(ring_rd_ch),
      .ring_rd_slot(ring_rd_slot),
      .ring_rd_data_valid(ring_rd_data_valid),
      .ring_rd_data(ring_rd_data),
      .write_count(write_count),
      .cap_timestamp(cap_timestamp),
      .cap_index(cap_index),
      .ev_dropped(ev_dropped),
      .ev_saturated(ev_saturated),
      .ev_absent(ev_absent)
  );

  // Test state
  string test_name = "unnamed";
  longint cycle = 0;
  longint max_cycles = 2000000;
  longint last_accept = -100;
  bit failed = 1'b0;
  int dropped_count[8] = '{default: 0};
  int saturated_count[8] = '{default: 0};
  int absent_count = 0;
  int stall_count = 0;
  int sample_count = 0;
  int check_count = 0;
  logic [63:0] accept_stamp[string];
  logic [63:0] stamp_offset = 64'd0;

  typedef struct {
    logic [2:0]  ch;
    logic [12:0] slot;
    logic [19:0] word;
    longint      due;
  } read_t;

  read_t read_queue [$];
  read_t read_flight[$];

  task automatic fail(input string reason);
    if (!failed) $display("TEST FAILED %s: %s", test_name, reason);
    failed = 1'b1;
    $fatal(1);
  endtask

  // Clock count and timestamp, driven between edges
  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) timestamp <= stamp_offset + 64'(cycle);

  always @(posedge clk) begin
    if (cycle > max_cycles) fail($sformatf("watchdog at cycle %0d", cycle));
  end

  // Event counters
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ev_dropped[c]) dropped_count[c]++;
        if (ev_saturated[c]) saturated_count[c]++;
      end
      if (ev_absent) absent_count++;
    end
  end

  // Ring reader
  always @(negedge clk) begin
    ring_rd_valid <= read_queue.size() > 0;
    if (read_queue.size() > 0) begin
      ring_rd_ch   <= read_queue[0].ch;
      ring_rd_slot <= read_queue[0].slot;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ring_rd_valid && !ring_rd_ready) stall_count++;
      if (ring_rd_data_valid) begin
        if (read_flight.size() == 0 || read_flight[0].due != cycle) begin
          fail($sformatf("ring data valid without a read due in cycle %0d", cycle));
        end else begin
          if (ring_rd_data !== read_flight[0].word) begin
            fail($sformatf(
                 "ring ch %0d slot %0d read %05h, expected %05h",
                 read_flight[0].ch,
                 read_flight[0].slot,
                 ring_rd_data,
                 read_flight[0].word
                 ));
          end
          void'(read_flight.pop_front());
          check_count++;
        end
      end else if (read_flight.size() > 0 && read_flight[0].due <= cycle) begin
        fail($sformatf(
             "ring data missing for ch %0d slot %0d", read_flight[0].ch, read_flight[0].slot));
      end
      if (ring_rd_valid && ring_rd_ready) begin
        read_t accepted;
        accepted = read_queue.pop_front();
        accepted.due = cycle + 2;
        read_flight.push_back(accepted);
      end
    end
  end

  // Commands
  function automatic string stamp_key(input int ch, input logic [31:0] index);
    return $sformatf("%0d:%08h", ch, index);
  endfunction

  task automatic send_sample(input int gap, input int ch, input logic [23:0] i_value,
                             input logic [23:0] q_value, input logic [31:0] index,
                             input bit indexed);
    while (cycle - last_accept < longint'(gap)) @(negedge clk);
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = {q_value, i_value};
    s_axis_tuser  = ch[2:0];
    forever begin
      if (s_axis_tready) begin
        @(posedge clk);
        if (indexed && index[7:0] == 8'd0) accept_stamp[stamp_key(ch, index)] = timestamp;
        last_accept = cycle;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    sample_count++;
  endtask

  task automatic drain();
    int waited = 0;
    while (read_queue.size() > 0 || read_flight.size() > 0) begin
      @(negedge clk);
      waited++;
      if (waited > DrainLimit) fail("ring reads did not drain");
    end
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      if (s_axis_tready) fail("s_axis_tready high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    last_accept = cycle;
  endtask

  int fd;
  string path;
  string line;
  string op;
  int code;
  int a0;
  int a1;
  int a2;
  // Fields are read 64 bits wide and narrowed per command
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] h0;
  logic [63:0] h1;
  logic [63:0] h2;
  /* verilator lint_on UNUSEDSIGNAL */
  int line_number = 0;

  initial begin
    if (!$value$plusargs("stim=%s", path)) begin
      $display("TEST FAILED %s: no +stim file", test_name);
      $fatal(1);
    end
    void'($value$plusargs("name=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    apply_reset(4);

    while (!$feof(
        fd
    )) begin
      code = $fgets(line, fd);
      if (code == 0) break;
      line_number++;
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      code = $sscanf(line, "%s", op);
      case (op)
        "A": begin
          code = $sscanf(line, "%s %h", op, h0);
          if (code != 2) fail($sformatf("bad line %0d", line_number));
          ch_active = h0[NUM_CHANNELS-1:0];
          ch_live   = h0[NUM_CHANNELS-1:0];
        end
        "L": begin
          code = $sscanf(line, "%s %h", op, h0);
          if (code != 2) fail($sformatf("bad line %0d", line_number));
          ch_live = h0[NUM_CHANNELS-1:0];
        end
        "N": begin
          code = $sscanf(line, "%s %d %h", op, a0, h0);
          if (code != 3) fail($sformatf("bad line %0d", line_number));
          cfg_nco_freq[32*a0+:32] = h0[31:0];
        end
        "G": begin
          code = $sscanf(line, "%s %d %h", op, a0, h0);
          if (code != 3) fail($sformatf("bad line %0d", line_number));
          cfg_gain[16*a0+:16] = h0[15:0];
        end
        "T": begin
          code = $sscanf(line, "%s %h", op, h0);
          if (code != 2) fail($sformatf("bad line %0d", line_number));
          stamp_offset = h0 - 64'(cycle);
        end
        "S": begin
          code = $sscanf(line, "%s %d %d %h %h %h", op, a0, a1, h0, h1, h2);
          if (code != 6) fail($sformatf("bad line %0d", line_number));
          send_sample(a0, a1, h0[23:0], h1[23:0], h2[31:0], h2 != 64'hFFFF_FFFF_FFFF_FFFF);
        end
        "C": begin
          code = $sscanf(line, "%s %d", op, a0);
          if (code != 2) fail($sformatf("bad line %0d", line_number));
          repeat (a0) @(negedge clk);
        end
        "R": begin
          read_t request;
          code = $sscanf(line, "%s %d %d %h", op, a0, a1, h0);
          if (code != 4) fail($sformatf("bad line %0d", line_number));
          request.ch   = a0[2:0];
          request.slot = a1[12:0];
          request.word = h0[19:0];
          request.due  = 0;
          read_queue.push_back(request);
        end
        "D": drain();
        "W": begin
          code = $sscanf(line, "%s %d %h", op, a0, h0);
          if (code != 3) fail($sformatf("bad line %0d", line_number));
          if (write_count[32*a0+:32] !== h0[31:0]) begin
            fail($sformatf(
                 "ch %0d write count %08h, expected %08h", a0, write_count[32*a0+:32], h0[31:0]));
          end
          check_count++;
        end
        "P": begin
          code = $sscanf(line, "%s %d %h", op, a0, h0);
          if (code != 3) fail($sformatf("bad line %0d", line_number));
          if (!accept_stamp.exists(stamp_key(a0, h0[31:0]))) begin
            fail($sformatf("ch %0d index %08h was never sent", a0, h0[31:0]));
          end
          if (cap_index[32*a0+:32] !== h0[31:0] ||
              cap_timestamp[64*a0+:64] !== accept_stamp[stamp_key(
                  a0, h0[31:0]
              )]) begin
            fail($sformatf(
                 "ch %0d capture %08h at %016h, expected %08h at %016h",
                 a0,
                 cap_index[32*a0+:32],
                 cap_timestamp[64*a0+:64],
                 h0[31:0],
                 accept_stamp[stamp_key(
                     a0, h0[31:0]
                 )]
                 ));
          end
          check_count++;
        end
        "E": begin
          code = $sscanf(line, "%s %d %d %d", op, a0, a1, a2);
          if (code != 4) fail($sformatf("bad line %0d", line_number));
          if (dropped_count[a0] != a1 || saturated_count[a0] != a2) begin
            fail($sformatf(
                 "ch %0d dropped %0d saturated %0d, expected %0d and %0d",
                 a0,
                 dropped_count[a0],
                 saturated_count[a0],
                 a1,
                 a2
                 ));
          end
          check_count++;
        end
        "X": begin
          code = $sscanf(line, "%s %d", op, a0);
          if (code != 2) fail($sformatf("bad line %0d", line_number));
          if (absent_count != a0) fail($sformatf("absent %0d, expected %0d", absent_count, a0));
          check_count++;
        end
        "K": begin
          code = $sscanf(line, "%s %d", op, a0);
          if (code != 2) fail($sformatf("bad line %0d", line_number));
          if (stall_count < a0) fail($sformatf("only %0d read stalls, need %0d", stall_count, a0));
          check_count++;
        end
        "Z": begin
          code = $sscanf(line, "%s %d", op, a0);
          if (code != 2) fail($sformatf("bad line %0d", line_number));
          apply_reset(a0);
        end
        "END": begin
          drain();
          if (check_count == 0) fail("no checks ran");
          $display("TEST PASSED %s: %0d samples, %0d checks, %0d read stalls", test_name,
                   sample_count, check_count, stall_count);
          $finish;
        end
        default: fail($sformatf("unknown command on line %0d: %s", line_number, line));
      endcase
    end
    fail("command file ended without END");
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on PROCASSINIT */

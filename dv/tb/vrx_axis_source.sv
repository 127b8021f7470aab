// AXI4-Stream sample source with per-channel index tracking
// Monitor state is private and read back by tasks in the same time step, so
// blocking assignments in clocked blocks are intended. Counters start from their
// declared value and are then kept by the monitor.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module vrx_axis_source #(
    parameter int NUM_CHANNELS = 8,
    parameter int unsigned INDEX_START = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] timestamp,
    input  logic [ 7:0] channel_start,
    input  logic [ 7:0] channel_stop,
    output logic        s_axis_tvalid,
    input  logic        s_axis_tready,
    output logic [47:0] s_axis_tdata,
    output logic [ 2:0] s_axis_tuser,
    output logic        capture_valid,
    output logic [ 2:0] capture_channel,
    output logic [31:0] capture_index,
    output logic [63:0] capture_timestamp
);

  localparam logic [31:0] IndexMod = 32'hC000_0000;
  localparam logic [31:0] CaptureMask = 32'h0000_00FF;

  int error_count = 0;
  string first_error = "";

  typedef struct {
    int gap;
    logic [2:0] channel;
    logic [47:0] data;
  } sample_t;

  sample_t pending[$];
  logic [7:0] counting;
  logic [31:0] next_index[8];
  longint unsigned cycle = 0;
  longint unsigned last_accept_cycle = 0;
  longint unsigned last_present_cycle = 0;
  logic [63:0] last_accept_timestamp;
  int queued_count = 0;
  int sent_count = 0;
  bit accepted = 0;

  wire accept = s_axis_tvalid && s_axis_tready && rst_n;

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    capture_valid = 1'b0;
    capture_channel = '0;
    capture_index = '0;
    capture_timestamp = '0;
    counting = '0;
    last_accept_timestamp = '0;
    for (int c = 0; c < 8; c++) next_index[c] = INDEX_START;
  end

  function automatic void note_error(string text);
    if (error_count == 0) first_error = text;
    error_count++;
  endfunction

  // Handshake monitor and channel index model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    capture_valid <= 1'b0;
    accepted = accept;

    if (!rst_n) begin
      counting <= '0;
      if (s_axis_tvalid && s_axis_tready) note_error("s_axis handshake while rst_n is low");
    end else begin
      for (int c = 0; c < 8; c++) begin
        if (channel_start[c]) begin
          counting[c] <= 1'b1;
          next_index[c] = INDEX_START;
        end else if (channel_stop[c]) begin
          counting[c] <= 1'b0;
        end
      end

      if (accept) begin
        last_accept_cycle = cycle;
        last_accept_timestamp = timestamp;
        sent_count++;

        // The first sample accepted after the enabling write is the channel's INDEX_START.
        if (int'(s_axis_tuser) < NUM_CHANNELS && !channel_stop[s_axis_tuser] &&
            (counting[s_axis_tuser] || channel_start[s_axis_tuser])) begin
          if ((next_index[s_axis_tuser] & CaptureMask) == 0) begin
            capture_valid <= 1'b1;
            capture_channel <= s_axis_tuser;
            capture_index <= next_index[s_axis_tuser];
            capture_timestamp <= timestamp;
          end
          if (next_index[s_axis_tuser] == IndexMod - 1) next_index[s_axis_tuser] = 0;
          else next_index[s_axis_tuser] = next_index[s_axis_tuser] + 1;
        end
      end
    end
  end

  // Driver, on the falling edge so that queued samples and handshakes never race
  always @(negedge clk) begin
    sample_t next;
    if (!s_axis_tvalid || accepted) begin
      accepted = 0;
      // After the rising edge numbered t the counter reads t + 1, so this is a gap of edges.
      if (pending.size() > 0 &&
          (sent_count == 0 || cycle >= last_accept_cycle + longint'(pending[0].gap))) begin
        next = pending.pop_front();
        last_present_cycle = cycle;
        s_axis_tvalid = 1'b1;
        s_axis_tdata = next.data;
        s_axis_tuser = next.channel;
      end else begin
        s_axis_tvalid = 1'b0;
      end
    end
  end

  // Forget queued samples and drop TVALID, as an upstream master does in its own reset
  function automatic void flush();
    pending.delete();
    queued_count = sent_count;
    s_axis_tvalid = 1'b0;
    accepted = 0;
  endfunction

  // Queue one sample and return when it is accepted
  task automatic send(input int gap, input logic [2:0] channel, input logic [23:0] sample_i,
                      input logic [23:0] sample_q);
    sample_t item;
    int ticket;
    item.gap = gap;
    item.channel = channel;
    item.data = {sample_q, sample_i};
    pending.push_back(item);
    queued_count++;
    ticket = queued_count;
    wait (sent_count >= ticket);
  endtask

endmodule
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */

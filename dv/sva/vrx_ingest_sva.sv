// Bound checker for vrx_ingest
// The reference models below update their arrays at once, in the order written.
/* verilator lint_off BLKSEQ */
module vrx_ingest_sva #(
    parameter int          NUM_CHANNELS = 8,
    parameter int          MAX_SF       = 12,
    parameter logic [31:0] INDEX_START  = 32'd0
) (
    input logic clk,
    input logic rst_n,

    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic [            47:0] s_axis_tdata,
    input logic [             2:0] s_axis_tuser,
    input logic [NUM_CHANNELS-1:0] ch_active,
    input logic [NUM_CHANNELS-1:0] ch_live,
    input logic [            63:0] timestamp,

    input logic        ring_rd_valid,
    input logic        ring_rd_ready,
    input logic [ 2:0] ring_rd_ch,
    input logic [12:0] ring_rd_slot,
    input logic        ring_rd_data_valid,
    input logic [19:0] ring_rd_data,

    input logic [32*NUM_CHANNELS-1:0] write_count_reg,
    input logic [13*NUM_CHANNELS-1:0] slot_reg,
    input logic [64*NUM_CHANNELS-1:0] cap_timestamp,
    input logic [32*NUM_CHANNELS-1:0] cap_index,
    input logic [NUM_CHANNELS-1:0] ev_dropped,
    input logic [NUM_CHANNELS-1:0] ev_saturated,
    input logic ev_absent,

    input logic        write_reg,
    input logic [ 2:0] ch_late_reg,
    input logic [31:0] index_reg,
    input logic [12:0] slot_sel_reg,
    input logic        req_valid_reg,
    input logic        req_we_reg,
    input logic [ 2:0] req_ch_reg,
    input logic [12:0] req_slot_reg,
    input logic [19:0] req_wdata_reg
);

  localparam int RingLog2 = (MAX_SF > 9) ? MAX_SF : 9;
  localparam int RingLen = 3 << (RingLog2 - 1);
  localparam longint IndexMod = 64'hC000_0000;
  // The ring write leaves the decision step 12 cycles after acceptance
  localparam int WriteStep = 12;
  localparam int Spacing = 8;

  // AXI4-Stream input
  property p_source_holds;
    @(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
        s_axis_tdata
    ) && $stable(
        s_axis_tuser
    );
  endproperty
  a_source_holds :
  assert property (p_source_holds)
  else $error("s_axis source changed or dropped a pending sample");

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  int since_accept;
  always @(posedge clk) begin
    if (!rst_n) since_accept <= Spacing;
    else if (s_axis_tvalid && s_axis_tready) since_accept <= 1;
    else if (since_accept < Spacing) since_accept <= since_accept + 1;
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> since_accept >= Spacing)
  else $error("s_axis accepted a sample less than %0d cycles after the last one", Spacing);

  a_ready_returns :
  assert property (@(posedge clk) disable iff (!rst_n) since_accept >= Spacing && $past(
      rst_n
  ) |-> s_axis_tready)
  else $error("s_axis_tready low without a sample in the last %0d cycles", Spacing);

  // Ring read port
  // A waiting request may be withdrawn (an aborted load), but not changed
  a_read_request_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_rd_valid && !ring_rd_ready ##1 ring_rd_valid |-> $stable(
      ring_rd_ch
  ) && $stable(
      ring_rd_slot
  ))
  else $error("ring read request changed while waiting");

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_rd_valid |-> int'(ring_rd_ch) < NUM_CHANNELS && int'(ring_rd_slot) < RingLen)
  else $error("ring read of channel %0d slot %0d out of range", ring_rd_ch, ring_rd_slot);

  a_read_data_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_rd_valid && ring_rd_ready |-> ##2 ring_rd_data_valid)
  else $error("ring read data missing two cycles after the request");

  a_read_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rd_data_valid |-> $past(
      ring_rd_valid && ring_rd_ready, 2
  ))
  else $error("ring read data without a request two cycles before");

  a_ready_low_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) !ring_rd_ready |-> write_reg)
  else $error("ring_rd_ready low without a ring write");

  a_ready_low_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_reg |-> !ring_rd_ready)
  else $error("ring write in a cycle with ring_rd_ready high");

  // A channel is live only within an activation
  a_live_active :
  assert property (@(posedge clk) disable iff (!rst_n) (ch_live & ~ch_active) == '0)
  else $error("ch_live %b outside ch_active %b", ch_live, ch_active);

  // Shadow of the ring by channel and slot, to check read data. The lookup is made
  // in the cycle the RAM is read, after any write of the cycle before.
  logic [19:0] shadow[int];
  logic read_accepted;
  logic read_looked_up;
  logic read_known;
  int read_key;
  logic [19:0] read_expect;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_accepted  <= 1'b0;
      read_looked_up <= 1'b0;
    end else begin
      if (read_looked_up && read_known) begin
        a_read_data :
        assert (ring_rd_data == read_expect)
        else $error("ring read returned %05h, last written %05h", ring_rd_data, read_expect);
      end
      read_looked_up <= read_accepted;
      read_known <= shadow.exists(read_key);
      read_expect <= shadow.exists(read_key) ? shadow[read_key] : 20'd0;
      read_accepted <= ring_rd_valid && ring_rd_ready;
      read_key <= int'(ring_rd_ch) * RingLen + int'(ring_rd_slot);
      if (req_valid_reg && req_we_reg) begin
        shadow[int'(req_ch_reg)*RingLen+int'(req_slot_reg)] = req_wdata_reg;
      end
    end
  end

  // Expected writes and events, modelled from acceptance and channel activity. A
  // sample is written only if its channel is live at acceptance and stays active
  // up to the decision step.
  typedef struct packed {
    logic        valid;
    logic        present;
    logic        alive;
    logic [2:0]  ch;
    logic [63:0] stamp;
  } flight_t;

  flight_t flight[WriteStep+1];
  flight_t arriving;
  logic [NUM_CHANNELS-1:0] active_prev;
  logic [NUM_CHANNELS-1:0] written;
  logic [NUM_CHANNELS-1:0] rose;
  logic [31:0] count_prev[NUM_CHANNELS];
  logic [31:0] written_index;
  logic [63:0] written_stamp;
  logic capture_due;
  logic [2:0] written_ch;
  logic write_prev;
  int step;

  function automatic logic active_of(logic [2:0] ch);
    return int'(ch) < NUM_CHANNELS && ch_active[ch];
  endfunction

  function automatic logic live_of(logic [2:0] ch);
    return int'(ch) < NUM_CHANNELS && ch_live[ch];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (step = 0; step <= WriteStep; step++) flight[step] <= '0;
      active_prev <= '0;
      written <= '0;
      rose <= '0;
      capture_due <= 1'b0;
      write_prev <= 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) count_prev[c] <= INDEX_START;
    end else begin
      arriving.valid = s_axis_tvalid && s_axis_tready;
      arriving.present = int'(s_axis_tuser) < NUM_CHANNELS;
      arriving.alive = arriving.valid && live_of(s_axis_tuser);
      arriving.ch = s_axis_tuser;
      arriving.stamp = timestamp;
      flight[1] <= arriving;
      for (step = 1; step < WriteStep; step++) begin
        flight[step+1] <= flight[step];
        flight[step+1].alive <= flight[step].alive && active_of(flight[step].ch);
      end

      // Writes and events at the write step
      a_write :
      assert (write_reg == (flight[WriteStep].valid && flight[WriteStep].alive))
      else $error("ring write %0d, expected %0d", write_reg, flight[WriteStep].alive);
      if (write_reg) begin
        a_write_channel :
        assert (ch_late_reg == flight[WriteStep].ch)
        else $error("ring write for channel %0d, expected %0d", ch_late_reg, flight[WriteStep].ch);
        a_write_index :
        assert (index_reg == write_count_reg[32*ch_late_reg+:32])
        else $error("written index %08h differs from the write count", index_reg);
        a_write_slot :
        assert (int'(slot_sel_reg) == int'(longint'(index_reg) % longint'(RingLen)))
        else $error("slot %0d for index %08h", slot_sel_reg, index_reg);
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        a_dropped :
        assert (ev_dropped[c] == (flight[WriteStep].valid && flight[WriteStep].present &&
                                  !flight[WriteStep].alive && int'(flight[WriteStep].ch) == c))
        else $error("ev_dropped[%0d] is %0d", c, ev_dropped[c]);
      end
      a_absent :
      assert (ev_absent == (flight[WriteStep].valid && !flight[WriteStep].present))
      else $error("ev_absent is %0d", ev_absent);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        a_saturated_only_on_write :
        assert (!ev_saturated[c] || write_prev && int'(written_ch) == c)
        else $error("ev_saturated[%0d] without a ring write", c);
      end

      // Write count, slot and capture after the previous cycle
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        a_slot_of_index :
        assert (int'(slot_reg[13*c+:13]) == int'(longint'(write_count_reg[32*c+:32]) % longint'(RingLen)))
        else
          $error(
              "channel %0d slot %0d for write count %08h",
              c,
              slot_reg[13*c+:13],
              write_count_reg[32*c+:32]
          );
        a_count_in_range :
        assert (longint'(write_count_reg[32*c+:32]) < IndexMod)
        else $error("channel %0d write count %08h past INDEX_MOD", c, write_count_reg[32*c+:32]);
        if (rose[c]) begin
          a_count_start :
          assert (write_count_reg[32*c+:32] == INDEX_START)
          else $error("channel %0d write count %08h after enable", c, write_count_reg[32*c+:32]);
        end else if (written[c]) begin
          a_count_step :
          assert (longint'(write_count_reg[32*c+:32]) == (longint'(count_prev[c]) + 1) % IndexMod)
          else
            $error(
                "channel %0d write count %08h after %08h",
                c,
                write_count_reg[32*c+:32],
                count_prev[c]
            );
        end else begin
          a_count_hold :
          assert (write_count_reg[32*c+:32] == count_prev[c])
          else $error("channel %0d write count moved without a write", c);
        end
        count_prev[c] <= write_count_reg[32*c+:32];
        written[c] <= write_reg && int'(ch_late_reg) == c;
        rose[c] <= ch_active[c] && !active_prev[c];
      end
      active_prev <= ch_active;

      if (capture_due) begin
        a_capture :
        assert (cap_index[32*written_ch+:32] == written_index &&
                cap_timestamp[64*written_ch+:64] == written_stamp)
        else $error("capture of index %08h not kept", written_index);
      end
      capture_due <= write_reg && index_reg[7:0] == 8'd0;
      write_prev <= write_reg;
      written_ch <= ch_late_reg;
      written_index <= index_reg;
      written_stamp <= flight[WriteStep].stamp;
    end
  end

endmodule
/* verilator lint_on BLKSEQ */

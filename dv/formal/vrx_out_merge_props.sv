// Formal properties of vrx_out_merge with two-word FIFOs: each beat leaves once, whole bursts, turns
`include "vrx_defs.vh"
module vrx_out_merge_props (
    input wire        clk,
    input wire        rst_n,
    input wire        s_ctl_valid,
    input wire [63:0] s_ctl_data,
    input wire        s_ctl_last,
    input wire [ 2:0] s_ctl_ch,
    input wire [ 1:0] s_ctl_type,
    input wire        s_llr_valid,
    input wire [63:0] s_llr_data,
    input wire [ 7:0] s_llr_keep,
    input wire        s_llr_last,
    input wire [ 2:0] s_llr_ch,
    input wire [ 1:0] s_llr_type,
    input wire        m_axis_tready
);

  wire        s_ctl_ready;
  wire        s_llr_ready;
  wire        m_axis_tvalid;
  wire [63:0] m_axis_tdata;
  wire [ 7:0] m_axis_tkeep;
  wire        m_axis_tlast;
  wire [ 2:0] m_axis_tid;
  wire [ 1:0] m_axis_tuser;
  wire        fifo_pop;

  vrx_out_merge #(
      .CTL_DEPTH(2),
      .LLR_DEPTH(2)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_ctl_valid  (s_ctl_valid),
      .s_ctl_ready  (s_ctl_ready),
      .s_ctl_data   (s_ctl_data),
      .s_ctl_last   (s_ctl_last),
      .s_ctl_ch     (s_ctl_ch),
      .s_ctl_type   (s_ctl_type),
      .s_llr_valid  (s_llr_valid),
      .s_llr_ready  (s_llr_ready),
      .s_llr_data   (s_llr_data),
      .s_llr_keep   (s_llr_keep),
      .s_llr_last   (s_llr_last),
      .s_llr_ch     (s_llr_ch),
      .s_llr_type   (s_llr_type),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tuser (m_axis_tuser),
      .fifo_pop     (fifo_pop)
  );

  // Start in reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  wire       ctl_beat = s_ctl_valid && s_ctl_ready;
  wire       llr_beat = s_llr_valid && s_llr_ready;
  wire       out_beat = m_axis_tvalid && m_axis_tready;

  // Senders as the interface defines them
  reg        ctl_open;
  reg  [4:0] ctl_fields;
  reg        llr_open;
  reg  [4:0] llr_fields;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_open <= 1'b0;
      llr_open <= 1'b0;
    end else begin
      if (ctl_beat) begin
        ctl_open   <= !s_ctl_last;
        ctl_fields <= {s_ctl_type, s_ctl_ch};
      end
      if (llr_beat) begin
        llr_open   <= !s_llr_last;
        llr_fields <= {s_llr_type, s_llr_ch};
      end
    end
  end

  always @* begin
    assume (!s_ctl_valid || s_ctl_type == `VRX_BURST_META || s_ctl_type == `VRX_BURST_END);
    assume (!s_llr_valid || s_llr_type == `VRX_BURST_LLR || s_llr_type == `VRX_BURST_EQ);
    assume (!s_llr_valid || s_llr_last || s_llr_keep == 8'hFF);
    assume (!s_llr_valid || (s_llr_keep != 8'd0 && (s_llr_keep & (s_llr_keep + 8'd1)) == 8'd0));
    assume (!(ctl_open && s_ctl_valid) || {s_ctl_type, s_ctl_ch} == ctl_fields);
    assume (!(llr_open && s_llr_valid) || {s_llr_type, s_llr_ch} == llr_fields);
  end

  // Each beat into the LLR FIFO is the beat that leaves exactly one source
  wire ctl_taken = u_merge.ctl_fifo_valid && u_merge.ctl_fifo_ready;

  // Beats held, counted at the ports
  reg [3:0] count;
  wire [3:0] ctl_held = u_merge.u_ctl_fifo.ram_used + u_merge.u_ctl_fifo.head_valid_reg +
      u_merge.u_ctl_fifo.tail_valid_reg + u_merge.u_ctl_fifo.fetch_reg;
  wire [3:0] llr_held = u_merge.u_llr_fifo.ram_used + u_merge.u_llr_fifo.head_valid_reg +
      u_merge.u_llr_fifo.tail_valid_reg + u_merge.u_llr_fifo.fetch_reg;

  always @(posedge clk) count <= rst_n ? count + ctl_beat + llr_beat - out_beat : 4'd0;

  // The marked beat is the one input beat with data bit 0 set, so any beat can be
  // the marked one. Only that bit of the data word is followed, which keeps the
  // state small enough for pdr. The bound checker compares whole words in simulation.
  reg marker_in;
  reg marker_out;
  reg [13:0] marker_fields;
  wire ctl_marker = ctl_beat && s_ctl_data[0];
  wire llr_marker = llr_beat && s_llr_data[0] && s_llr_keep[0];
  wire out_marker = out_beat && m_axis_tdata[0];

  always @* assume (!((ctl_marker || llr_marker) && marker_in) && !(ctl_marker && llr_marker));

  always @(posedge clk) begin
    if (!rst_n) begin
      marker_in  <= 1'b0;
      marker_out <= 1'b0;
    end else begin
      if (ctl_marker) begin
        marker_in <= 1'b1;
        marker_fields <= {s_ctl_type, s_ctl_ch, s_ctl_last, 8'hFF};
      end
      if (llr_marker) begin
        marker_in <= 1'b1;
        marker_fields <= {s_llr_type, s_llr_ch, s_llr_last, s_llr_keep};
      end
      if (out_marker) marker_out <= 1'b1;
    end
  end

  // Turns at a burst boundary. Count the bursts of one side that end while the
  // head of the other side waits.
  wire ctl_end = ctl_taken && u_merge.ctl_fifo_entry[u_merge.LAST_BIT];
  wire llr_end = llr_beat && s_llr_last;
  wire llr_waiting = s_llr_valid && !s_llr_ready;
  wire ctl_waiting = u_merge.ctl_fifo_valid && !u_merge.ctl_fifo_ready;
  reg [1:0] ctl_passed;
  reg [1:0] llr_passed;

  always @(posedge clk) begin
    if (!rst_n || !llr_waiting) ctl_passed <= 2'd0;
    else if (ctl_end && ctl_passed != 2'd3) ctl_passed <= ctl_passed + 2'd1;
    if (!rst_n || !ctl_waiting) llr_passed <= 2'd0;
    else if (llr_end && llr_passed != 2'd3) llr_passed <= llr_passed + 2'd1;
  end

  // Bursts leave whole
  reg       out_open;
  reg [4:0] out_fields;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_open <= 1'b0;
    end else if (out_beat) begin
      out_open   <= !m_axis_tlast;
      out_fields <= {m_axis_tuser, m_axis_tid};
    end
  end

`ifdef VRX_MERGE_MARKED
  // Places that can hold the marked beat in each FIFO: the head and tail registers,
  // the RAM read register while a fetch is in flight, and the RAM words between the
  // pointers. Counting them, and checking their fields, makes the proof inductive.
  function automatic [7:0] mask_of(input [2:0] count);
    mask_of = (count == 3'd0) ? 8'hFF : (8'hFF >> (4'd8 - {1'b0, count}));
  endfunction

  function automatic place_ok(input [72:0] entry);
    place_ok = entry[72:67] == marker_fields[13:8] && mask_of(entry[66:64]) == marker_fields[7:0];
  endfunction

  wire [72:0] ctl_place[5];
  wire [ 4:0] ctl_used;
  wire [72:0] llr_place[5];
  wire [ 4:0] llr_used;

  assign ctl_place[0] = u_merge.u_ctl_fifo.head_data_reg;
  assign ctl_place[1] = u_merge.u_ctl_fifo.tail_data_reg;
  assign ctl_place[2] = u_merge.u_ctl_fifo.u_ram.g_regs.rd_data_reg;
  assign ctl_place[3] = u_merge.u_ctl_fifo.u_ram.g_regs.mem[u_merge.u_ctl_fifo.rd_ptr_reg[0]];
  assign ctl_place[4] = u_merge.u_ctl_fifo.u_ram.g_regs.mem[~u_merge.u_ctl_fifo.rd_ptr_reg[0]];
  assign ctl_used = {u_merge.u_ctl_fifo.ram_used == 2'd2, u_merge.u_ctl_fifo.ram_used != 2'd0,
      u_merge.u_ctl_fifo.fetch_reg, u_merge.u_ctl_fifo.tail_valid_reg,
      u_merge.u_ctl_fifo.head_valid_reg};
  assign llr_place[0] = u_merge.u_llr_fifo.head_data_reg;
  assign llr_place[1] = u_merge.u_llr_fifo.tail_data_reg;
  assign llr_place[2] = u_merge.u_llr_fifo.u_ram.g_regs.rd_data_reg;
  assign llr_place[3] = u_merge.u_llr_fifo.u_ram.g_regs.mem[u_merge.u_llr_fifo.rd_ptr_reg[0]];
  assign llr_place[4] = u_merge.u_llr_fifo.u_ram.g_regs.mem[~u_merge.u_llr_fifo.rd_ptr_reg[0]];
  assign llr_used = {u_merge.u_llr_fifo.ram_used == 2'd2, u_merge.u_llr_fifo.ram_used != 2'd0,
      u_merge.u_llr_fifo.fetch_reg, u_merge.u_llr_fifo.tail_valid_reg,
      u_merge.u_llr_fifo.head_valid_reg};

  reg [3:0] marked_places;
  reg       places_ok;
  integer   place;

  always @* begin
    marked_places = 4'd0;
    places_ok = 1'b1;
    for (place = 0; place < 5; place = place + 1) begin
      if (ctl_used[place] && ctl_place[place][0]) begin
        marked_places = marked_places + 4'd1;
        if (!place_ok(ctl_place[place])) places_ok = 1'b0;
      end
      if (llr_used[place] && llr_place[place][0]) begin
        marked_places = marked_places + 4'd1;
        if (!place_ok(llr_place[place])) places_ok = 1'b0;
      end
    end
  end
`endif

  // Turns and the marked beat are proved apart
  always @(posedge clk) begin
    if (!init && rst_n) begin
`ifdef VRX_MERGE_TURNS
      assert (!(llr_waiting && ctl_end) || ctl_passed == 2'd0);
      assert (!(ctl_waiting && llr_end) || llr_passed == 2'd0);
`elsif VRX_MERGE_MARKED
      assert (!out_marker || (marker_in && !marker_out));
      assert (!out_marker || {m_axis_tuser, m_axis_tid, m_axis_tlast, m_axis_tkeep} == marker_fields);
      assert (!(marker_in && !marker_out) || count != 4'd0);
      assert (marked_places == {3'd0, marker_in && !marker_out});
      assert (places_ok);
`else
      // Count, routing and whole bursts
      assert (count == ctl_held + llr_held);
      assert (u_merge.merge_beat == (ctl_taken ^ llr_beat));
      assert (!ctl_taken || u_merge.merge_entry == u_merge.ctl_fifo_entry);
      assert (!llr_beat || u_merge.merge_entry == u_merge.llr_entry);
      assert (!(out_open && m_axis_tvalid) || {m_axis_tuser, m_axis_tid} == out_fields);
`endif
    end
  end

endmodule

// Checker for vrx_out_merge: input streams, burst ownership, turns and FIFO room
module vrx_out_merge_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_ctl_valid,
    input logic        s_ctl_ready,
    input logic [63:0] s_ctl_data,
    input logic        s_ctl_last,
    input logic [ 2:0] s_ctl_ch,
    input logic [ 1:0] s_ctl_type,
    input logic        s_llr_valid,
    input logic        s_llr_ready,
    input logic [63:0] s_llr_data,
    input logic [ 7:0] s_llr_keep,
    input logic        s_llr_last,
    input logic [ 2:0] s_llr_ch,
    input logic [ 1:0] s_llr_type,
    input logic [ 1:0] owner_reg,
    input logic        merge_valid,
    input logic        merge_ready,
    input logic        take_ctl,
    input logic        take_llr,
    input logic        ctl_fifo_valid,
    input logic        ctl_fifo_ready,
    input logic [72:0] ctl_fifo_entry,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic [ 7:0] m_axis_tkeep,
    input logic        m_axis_tlast,
    input logic [ 2:0] m_axis_tid,
    input logic [ 1:0] m_axis_tuser
);

  localparam logic [1:0] OWNER_LLR = 2'd2;
  localparam logic [1:0] BURST_META = 2'd0;
  localparam logic [1:0] BURST_END = 2'd3;
  localparam int LAST_BIT = 67;

  logic       llr_open;
  logic [2:0] llr_ch_open;
  logic [1:0] llr_type_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llr_open <= 1'b0;
    end else if (s_llr_valid && s_llr_ready) begin
      llr_open      <= !s_llr_last;
      llr_ch_open   <= s_llr_ch;
      llr_type_open <= s_llr_type;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Sending units
  a_ctl_held :
  assert property (s_ctl_valid && !s_ctl_ready |=> s_ctl_valid && $stable(
      {s_ctl_data, s_ctl_last, s_ctl_ch, s_ctl_type}
  ));
  a_llr_held :
  assert property (s_llr_valid && !s_llr_ready |=> s_llr_valid && $stable(
      {s_llr_data, s_llr_keep, s_llr_last, s_llr_ch, s_llr_type}
  ));
  a_ctl_type :
  assert property (s_ctl_valid |-> s_ctl_type == BURST_META || s_ctl_type == BURST_END);
  a_llr_type :
  assert property (s_llr_valid |-> s_llr_type != BURST_META && s_llr_type != BURST_END);
  a_llr_keep_full :
  assert property (s_llr_valid && !s_llr_last |-> s_llr_keep == 8'hFF);
  a_llr_keep_contiguous :
  assert property (s_llr_valid |-> s_llr_keep != 8'd0 &&
      ((s_llr_keep & (s_llr_keep + 8'd1)) == 8'd0));
  a_llr_burst_fields :
  assert property (llr_open && s_llr_valid |-> s_llr_ch == llr_ch_open &&
      s_llr_type == llr_type_open);

  // Merge
  a_owner_legal :
  assert property (owner_reg <= OWNER_LLR);
  a_one_source :
  assert property (!(take_ctl && take_llr));

  // Turns. While the head of one side waits, at most one burst of the other side
  // ends, the one in progress or the one that started at the boundary.
  logic ctl_end;
  logic llr_end;
  logic ctl_waiting;
  logic llr_waiting;
  logic ctl_passed;
  logic llr_passed;

  assign ctl_end = ctl_fifo_valid && ctl_fifo_ready && ctl_fifo_entry[LAST_BIT];
  assign llr_end = s_llr_valid && s_llr_ready && s_llr_last;
  assign ctl_waiting = ctl_fifo_valid && !ctl_fifo_ready;
  assign llr_waiting = s_llr_valid && !s_llr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || !llr_waiting) ctl_passed <= 1'b0;
    else if (ctl_end) ctl_passed <= 1'b1;
    if (!rst_n || !ctl_waiting) llr_passed <= 1'b0;
    else if (llr_end) llr_passed <= 1'b1;
  end

  a_llr_turn :
  assert property (llr_waiting && ctl_end |-> !ctl_passed);
  a_ctl_turn :
  assert property (ctl_waiting && llr_end |-> !llr_passed);

  // The waiting side takes the next burst
  a_llr_next :
  assert property (llr_waiting && ctl_end |=> take_llr);
  a_ctl_next :
  assert property (ctl_waiting && llr_end |=> take_ctl);

  // Reservations keep both FIFOs from filling
  a_llr_fifo_room :
  assert property (merge_valid |-> merge_ready);
  a_ctl_fifo_room :
  assert property (s_ctl_valid |-> s_ctl_ready);

  // Every input beat leaves exactly once, in the order of its own stream, and a
  // burst leaves whole. The burst type tells which stream a beat came from.
  typedef logic [78:0] beat_t;

  beat_t ctl_expected[$];
  beat_t llr_expected[$];
  beat_t ctl_head;
  beat_t llr_head;
  logic ctl_any;
  logic llr_any;
  logic out_open;
  logic [4:0] out_fields;
  int unsigned count;
  int unsigned held;
  logic out_beat;
  logic out_ctl;
  beat_t out_word;

  assign out_beat = m_axis_tvalid && m_axis_tready;
  assign out_ctl = m_axis_tuser == BURST_META || m_axis_tuser == BURST_END;
  assign out_word = {m_axis_tuser, m_axis_tid, m_axis_tlast, m_axis_tkeep, m_axis_tdata};
  assign held = int'(vrx_out_merge.u_ctl_fifo.ram_used) +
      int'(vrx_out_merge.u_ctl_fifo.head_valid_reg) +
      int'(vrx_out_merge.u_ctl_fifo.tail_valid_reg) + int'(vrx_out_merge.u_ctl_fifo.fetch_reg) +
      int'(vrx_out_merge.u_llr_fifo.ram_used) + int'(vrx_out_merge.u_llr_fifo.head_valid_reg) +
      int'(vrx_out_merge.u_llr_fifo.tail_valid_reg) + int'(vrx_out_merge.u_llr_fifo.fetch_reg);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_expected.delete();
      llr_expected.delete();
      count <= 0;
      out_open <= 1'b0;
    end else begin
      if (out_beat && out_ctl && ctl_expected.size() != 0) void'(ctl_expected.pop_front());
      if (out_beat && !out_ctl && llr_expected.size() != 0) void'(llr_expected.pop_front());
      if (s_ctl_valid && s_ctl_ready)
        ctl_expected.push_back({s_ctl_type, s_ctl_ch, s_ctl_last, 8'hFF, s_ctl_data});
      if (s_llr_valid && s_llr_ready)
        llr_expected.push_back({
                               s_llr_type,
                               s_llr_ch,
                               s_llr_last,
                               s_llr_keep,
                               s_llr_data &
            {{8{s_llr_keep[7]}}, {8{s_llr_keep[6]}}, {8{s_llr_keep[5]}}, {8{s_llr_keep[4]}},
             {8{s_llr_keep[3]}}, {8{s_llr_keep[2]}}, {8{s_llr_keep[1]}}, {8{s_llr_keep[0]}}}
                               });
      count <= count + int'(s_ctl_valid && s_ctl_ready) + int'(s_llr_valid && s_llr_ready) -
          int'(out_beat);
      if (out_beat) begin
        out_open   <= !m_axis_tlast;
        out_fields <= {m_axis_tuser, m_axis_tid};
      end
    end
    ctl_any  <= ctl_expected.size() != 0;
    llr_any  <= llr_expected.size() != 0;
    ctl_head <= ctl_expected.size() != 0 ? ctl_expected[0] : '0;
    llr_head <= llr_expected.size() != 0 ? llr_expected[0] : '0;
  end

  a_beat_count :
  assert property (count == held);
  a_beat_once :
  assert property (out_beat |-> out_ctl ? ctl_any && out_word == ctl_head :
      llr_any && out_word == llr_head);
  a_burst_whole :
  assert property (out_open && m_axis_tvalid |-> {m_axis_tuser, m_axis_tid} == out_fields);

endmodule

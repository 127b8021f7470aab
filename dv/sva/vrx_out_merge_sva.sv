// Checker for vrx_out_merge: input streams, burst ownership and FIFO room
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
    input logic        take_llr
);

  localparam logic [1:0] OWNER_LLR = 2'd2;
  localparam logic [1:0] BURST_META = 2'd0;
  localparam logic [1:0] BURST_END = 2'd3;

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

  // Reservations keep both FIFOs from filling
  a_llr_fifo_room :
  assert property (merge_valid |-> merge_ready);
  a_ctl_fifo_room :
  assert property (s_ctl_valid |-> s_ctl_ready);

endmodule

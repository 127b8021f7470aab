// Formal properties of vrx_fifo at depth 4: count, order, full and empty
module vrx_fifo_props (
    input wire       clk,
    input wire       rst_n,
    input wire       s_valid,
    input wire [3:0] s_data,
    input wire       m_ready,
    input wire       track
);

  localparam DEPTH = 4;

  wire       s_ready;
  wire       m_valid;
  wire [3:0] m_data;

  vrx_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(4)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  // Start in reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // Words held, counted at the ports
  reg [3:0] count;
  wire [3:0] held = u_fifo.ram_used + u_fifo.head_valid_reg + u_fifo.tail_valid_reg +
      u_fifo.fetch_reg;

  always @(posedge clk) count <= rst_n ? count + push - pop : 4'd0;

  // One word picked at random is followed to the output
  reg       tracking;
  reg [3:0] tracked_data;
  reg [3:0] ahead;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (!tracking) begin
      if (push && track) begin
        tracking <= 1'b1;
        tracked_data <= s_data;
        ahead <= count - pop;
      end
    end else if (pop) begin
      if (ahead == 4'd0) tracking <= 1'b0;
      else ahead <= ahead - 1'b1;
    end
  end

  // A held word shows at the output within three cycles
  reg [1:0] waiting;
  always @(posedge clk) waiting <= rst_n ? {waiting[0], count != 4'd0 && !m_valid} : 2'd0;

  always @(posedge clk) begin
    if (!init && rst_n) begin
      assert (count == held);
      assert (count <= DEPTH + 2);
      assert (!push || u_fifo.ram_used < DEPTH);
      assert (!m_valid || count != 4'd0);
      assert (!tracking || ahead < count);
      assert (!(tracking && pop && ahead == 4'd0) || m_data == tracked_data);
      assert (!(&waiting && count != 4'd0) || m_valid);
    end
  end

endmodule

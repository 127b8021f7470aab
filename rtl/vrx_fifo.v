// Synchronous FIFO on a one-read one-write RAM with a two-word output stage.
// The RAM has one cycle of read latency, so we fetch ahead into a head and a
// tail register, and a read is issued only when its word will find a free
// place. The head register drives m_valid and m_data. DEPTH must be a power
// of two.
module vrx_fifo #(
    parameter DEPTH = 64,
    parameter WIDTH = 73
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam ADDR_W = $clog2(DEPTH);

  reg  [ ADDR_W:0] wr_ptr_reg;
  reg  [ ADDR_W:0] wr_ptr_next;
  reg  [ ADDR_W:0] rd_ptr_reg;
  reg  [ ADDR_W:0] rd_ptr_next;
  reg              active_reg;
  reg              fetch_reg;
  reg              fetch_next;
  reg              head_valid_reg;
  reg              head_valid_next;
  reg  [WIDTH-1:0] head_data_reg;
  reg  [WIDTH-1:0] head_data_next;
  reg              tail_valid_reg;
  reg              tail_valid_next;
  reg  [WIDTH-1:0] tail_data_reg;
  reg  [WIDTH-1:0] tail_data_next;

  wire [ ADDR_W:0] ram_used;
  wire             ram_full;
  wire             ram_empty;
  wire             push;
  wire             pop;
  wire             head_free;
  wire [      1:0] stage_used;
  wire [WIDTH-1:0] ram_rd_data;

  // RAM occupancy
  assign ram_used = wr_ptr_reg - rd_ptr_reg;
  assign ram_full = ram_used[ADDR_W];
  assign ram_empty = ram_used == {(ADDR_W + 1) {1'b0}};

  // Nothing is accepted while in reset
  assign s_ready = active_reg & ~ram_full;
  assign push = s_valid & s_ready;
  assign pop = head_valid_reg & m_ready;
  assign head_free = ~head_valid_reg | pop;

  // Words left in the output stage after this edge, counting the one in flight
  assign stage_used = {1'b0, head_valid_reg} + {1'b0, tail_valid_reg} + {1'b0, fetch_reg} -
      {1'b0, pop};

  always @* begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    fetch_next  = 1'b0;
    if (push) begin
      wr_ptr_next = wr_ptr_reg + 1'b1;
    end
    if (~ram_empty && stage_used <= 2'd1) begin
      fetch_next  = 1'b1;
      rd_ptr_next = rd_ptr_reg + 1'b1;
    end
  end

  // Output stage
  always @* begin
    head_valid_next = head_valid_reg;
    head_data_next  = head_data_reg;
    tail_valid_next = tail_valid_reg;
    tail_data_next  = tail_data_reg;
    if (head_free) begin
      if (tail_valid_reg) begin
        head_valid_next = 1'b1;
        head_data_next  = tail_data_reg;
        tail_valid_next = 1'b0;
      end else begin
        head_valid_next = fetch_reg;
        head_data_next  = ram_rd_data;
      end
    end else if (fetch_reg) begin
      tail_valid_next = 1'b1;
      tail_data_next  = ram_rd_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      wr_ptr_reg     <= {(ADDR_W + 1) {1'b0}};
      rd_ptr_reg     <= {(ADDR_W + 1) {1'b0}};
      fetch_reg      <= 1'b0;
      head_valid_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
    end else begin
      active_reg     <= 1'b1;
      wr_ptr_reg     <= wr_ptr_next;
      rd_ptr_reg     <= rd_ptr_next;
      fetch_reg      <= fetch_next;
      head_valid_reg <= head_valid_next;
      tail_valid_reg <= tail_valid_next;
    end
  end

  always @(posedge clk) begin
    head_data_reg <= head_data_next;
    tail_data_reg <= tail_data_next;
  end

  vrx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg[ADDR_W-1:0]),
      .wr_data(s_data),
      .rd_en  (fetch_next),
      .rd_addr(rd_ptr_reg[ADDR_W-1:0]),
      .rd_data(ram_rd_data)
  );

  assign m_valid = head_valid_reg;
  assign m_data  = head_data_reg;

endmodule

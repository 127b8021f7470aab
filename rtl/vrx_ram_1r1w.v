// One-read one-write RAM wrapper. With VRX_ASAP7_MACROS defined, arrays over
// 4,096 bits are tiled from asap7 fakeregfile macros, picked by the smallest
// footprint including the placement halo, and a narrow last column goes into a
// register array. The macro write is registered and lands one cycle late, and a
// bypass returns the registered word to a read of its address in that cycle.
// Smaller arrays, and every array without the define, are a register array. A
// read and a write of one address in one cycle return the old word.
module vrx_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam REG_MAX_BITS = 4096;

`ifdef VRX_ASAP7_MACROS
  localparam MACROS_ENABLED = 1;
`else
  localparam MACROS_ENABLED = 0;
`endif
  localparam USE_MACROS = (MACROS_ENABLED && DEPTH * WIDTH > REG_MAX_BITS) ? 1 : 0;

  // Macro catalogue
  localparam KIND_128X64 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_32X46 = 2;
  localparam KIND_COUNT = KIND_32X46 + 1;

  // Halo on each side of a macro, 0.1 um units
  localparam HALO = 20;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: kind_depth = 128;
        KIND_64X64: kind_depth = 64;
        default: kind_depth = 32;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: kind_width = 64;
        KIND_64X64: kind_width = 64;
        default: kind_width = 46;
      endcase
    end
  endfunction

  // Footprint of one macro with its halo, 0.01 um^2 units (LEF sizes rounded up)
  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: kind_area = (84 + 2 * HALO) * (336 + 2 * HALO);
        KIND_64X64: kind_area = (84 + 2 * HALO) * (280 + 2 * HALO);
        default: kind_area = (61 + 2 * HALO) * (168 + 2 * HALO);
      endcase
    end
  endfunction

  // A last column narrower than the macro goes into registers when it is small enough
  function integer macro_cols;
    input integer kind;
    begin
      if (WIDTH % kind_width(kind) != 0 && DEPTH * (WIDTH % kind_width(kind)) <= REG_MAX_BITS)
        macro_cols = WIDTH / kind_width(kind);
      else macro_cols = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
    end
  endfunction

  function integer tiling_area;
    input integer kind;
    begin
      tiling_area = ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) * macro_cols(kind) *
          kind_area(kind);
    end
  endfunction

  function integer best_kind;
    input integer unused;
    integer kind;
    begin
      best_kind = 0;
      for (kind = 1; kind < KIND_COUNT; kind = kind + 1) begin
        if (tiling_area(kind) < tiling_area(best_kind)) best_kind = kind;
      end
    end
  endfunction

  generate
    if (USE_MACROS == 0) begin : g_regs

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
        if (rd_en) rd_data_reg <= mem[rd_addr];
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros

      localparam KIND = best_kind(0);
      localparam TILE_DEPTH = kind_depth(KIND);
      localparam TILE_WIDTH = kind_width(KIND);
      localparam TILE_AW = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = macro_cols(KIND);
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * TILE_WIDTH;
      localparam MACRO_W = (PAD_W < WIDTH) ? PAD_W : WIDTH;
      localparam REST_W = WIDTH - MACRO_W;

      reg                   wr_en_reg;
      reg  [    ADDR_W-1:0] wr_addr_reg;
      reg  [     WIDTH-1:0] wr_data_reg;
      reg                   rd_hit_reg;
      reg  [     WIDTH-1:0] rd_bypass_reg;
      wire [     PAD_W-1:0] wr_data_padded;
      wire [   TILE_AW-1:0] tile_wr_addr;
      wire [   TILE_AW-1:0] tile_rd_addr;
      wire [     ROW_W-1:0] wr_row;
      wire [     ROW_W-1:0] rd_row;
      wire [PAD_W*ROWS-1:0] tile_rd_data;
      reg  [     ROW_W-1:0] rd_row_sel_reg;
      reg  [   MACRO_W-1:0] rd_data_mux;

      // Write register. In a unit layout the write inputs come from input ports with
      // 50 ps of minimum delay, too little for the macro hold behind its clock latency,
      // so the macros and the register column are written from this register. There is
      // no reset port, so the first cycle can write an undefined word, no worse than the
      // contents at power-up.
      always @(posedge clk) begin
        wr_en_reg <= wr_en;
        if (wr_en) begin
          wr_addr_reg <= wr_addr;
          wr_data_reg <= wr_data;
        end
      end

      // Bypass for a read that meets the registered write of its address
      always @(posedge clk) begin
        if (rd_en) begin
          rd_hit_reg <= wr_en_reg && (wr_addr_reg == rd_addr);
          rd_bypass_reg <= wr_data_reg;
        end
      end

      if (PAD_W > MACRO_W) begin : g_pad
        assign wr_data_padded = {{(PAD_W - MACRO_W) {1'b0}}, wr_data_reg[MACRO_W-1:0]};
      end else begin : g_nopad
        assign wr_data_padded = wr_data_reg[MACRO_W-1:0];
      end

      if (ROWS > 1) begin : g_rows
        assign tile_wr_addr = wr_addr_reg[TILE_AW-1:0];
        assign tile_rd_addr = rd_addr[TILE_AW-1:0];
        assign wr_row = wr_addr_reg[ADDR_W-1:TILE_AW];
        assign rd_row = rd_addr[ADDR_W-1:TILE_AW];
      end else if (ADDR_W < TILE_AW) begin : g_short
        assign tile_wr_addr = {{(TILE_AW - ADDR_W) {1'b0}}, wr_addr_reg};
        assign tile_rd_addr = {{(TILE_AW - ADDR_W) {1'b0}}, rd_addr};
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end else begin : g_exact
        assign tile_wr_addr = wr_addr_reg;
        assign tile_rd_addr = rd_addr;
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) rd_row_sel_reg <= rd_row;
      end

      always @* begin : p_read_mux
        integer r;
        rd_data_mux = {MACRO_W{1'b0}};
        for (r = 0; r < ROWS; r = r + 1) begin
          if (rd_row_sel_reg == r[ROW_W-1:0]) rd_data_mux = tile_rd_data[r*PAD_W+:MACRO_W];
        end
      end

      if (REST_W > 0) begin : g_rest

        // Last column in registers, written from the write register like the macros
        reg [REST_W-1:0] rest_mem[0:DEPTH-1];
        reg [REST_W-1:0] rest_rd_data_reg;

        always @(posedge clk) begin
          if (wr_en_reg) rest_mem[wr_addr_reg] <= wr_data_reg[WIDTH-1:MACRO_W];
          if (rd_en) rest_rd_data_reg <= rest_mem[rd_addr];
        end

        assign rd_data = rd_hit_reg ? rd_bypass_reg : {rest_rd_data_reg, rd_data_mux};

      end else begin : g_full
        assign rd_data = rd_hit_reg ? rd_bypass_reg : rd_data_mux;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire tile_wen = wr_en_reg && (wr_row == r[ROW_W-1:0]);
        wire tile_ren = rd_en && (rd_row == r[ROW_W-1:0]);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wd = wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rd;
          assign tile_rd_data[r*PAD_W+c*TILE_WIDTH+:TILE_WIDTH] = tile_rd;
          if (KIND == KIND_128X64) begin : g_m
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren),
                .wen_in   (tile_wen),
                .raddr_in (tile_rd_addr),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wd),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(tile_rd)
            );
          end else if (KIND == KIND_64X64) begin : g_m
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren),
                .wen_in   (tile_wen),
                .raddr_in (tile_rd_addr),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wd),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(tile_rd)
            );
          end else begin : g_m
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren),
                .wen_in   (tile_wen),
                .raddr_in (tile_rd_addr),
                .waddr_in (tile_wr_addr),
                .wdata_in (tile_wd),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rdata_out(tile_rd)
            );
          end
        end
      end

    end
  endgenerate

endmodule

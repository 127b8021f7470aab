// One-port RAM wrapper. With VRX_ASAP7_MACROS defined, arrays over 4,096 bits are
// tiled from asap7 fakeram macros. We pick the macro whose tiling has the
// smallest footprint including the placement halo, pad the unused width and
// decode the depth tiles. Smaller arrays, and every array without the define,
// are a register array.
module vrx_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam REG_MAX_BITS = 4096;

`ifdef VRX_ASAP7_MACROS
  localparam MACROS_ENABLED = 1;
`else
  localparam MACROS_ENABLED = 0;
`endif
  localparam USE_MACROS = (MACROS_ENABLED && DEPTH * WIDTH > REG_MAX_BITS) ? 1 : 0;

  // Macro catalogue
  localparam KIND_2048X39 = 0;
  localparam KIND_256X256 = 1;
  localparam KIND_256X34 = 2;
  localparam KIND_256X32 = 3;
  localparam KIND_128X64 = 4;
  localparam KIND_64X256 = 5;
  localparam KIND_64X28 = 6;
  localparam KIND_64X25 = 7;
  localparam KIND_64X21 = 8;
  localparam KIND_COUNT = KIND_64X21 + 1;

  // Halo on each side of a macro, 0.1 um units
  localparam HALO = 20;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        KIND_2048X39: kind_depth = 2048;
        KIND_256X256: kind_depth = 256;
        KIND_256X34: kind_depth = 256;
        KIND_256X32: kind_depth = 256;
        KIND_128X64: kind_depth = 128;
        default: kind_depth = 64;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        KIND_2048X39: kind_width = 39;
        KIND_256X256: kind_width = 256;
        KIND_256X34: kind_width = 34;
        KIND_256X32: kind_width = 32;
        KIND_128X64: kind_width = 64;
        KIND_64X256: kind_width = 256;
        KIND_64X28: kind_width = 28;
        KIND_64X25: kind_width = 25;
        default: kind_width = 21;
      endcase
    end
  endfunction

  // Footprint of one macro with its halo, 0.01 um^2 units (LEF sizes rounded up)
  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_2048X39: kind_area = (204 + 2 * HALO) * (1666 + 2 * HALO);
        KIND_256X256: kind_area = (333 + 2 * HALO) * (840 + 2 * HALO);
        KIND_256X34: kind_area = (90 + 2 * HALO) * (420 + 2 * HALO);
        KIND_256X32: kind_area = (84 + 2 * HALO) * (420 + 2 * HALO);
        KIND_128X64: kind_area = (168 + 2 * HALO) * (216 + 2 * HALO);
        KIND_64X256: kind_area = (333 + 2 * HALO) * (468 + 2 * HALO);
        KIND_64X28: kind_area = (147 + 2 * HALO) * (60 + 2 * HALO);
        KIND_64X25: kind_area = (132 + 2 * HALO) * (60 + 2 * HALO);
        default: kind_area = (56 + 2 * HALO) * (112 + 2 * HALO);
      endcase
    end
  endfunction

  function integer tiling_area;
    input integer kind;
    begin
      tiling_area = ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
          ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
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
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) mem[addr] <= wdata;
          else rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      localparam KIND = best_kind(0);
      localparam TILE_DEPTH = kind_depth(KIND);
      localparam TILE_WIDTH = kind_width(KIND);
      localparam TILE_AW = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam PAD_W = COLS * TILE_WIDTH;

      wire [   PAD_W-1:0] wdata_padded;
      wire [ TILE_AW-1:0] tile_addr;
      wire [   ROW_W-1:0] row;
      wire [PAD_W*ROWS-1:0] tile_rdata;
      reg  [   ROW_W-1:0] row_sel_reg;
      reg  [   WIDTH-1:0] rdata_mux;

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_padded = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign wdata_padded = wdata;
      end

      if (ROWS > 1) begin : g_rows
        assign tile_addr = addr[TILE_AW-1:0];
        assign row = addr[ADDR_W-1:TILE_AW];
      end else if (ADDR_W < TILE_AW) begin : g_short
        assign tile_addr = {{(TILE_AW - ADDR_W) {1'b0}}, addr};
        assign row = 1'b0;
      end else begin : g_exact
        assign tile_addr = addr;
        assign row = 1'b0;
      end

      // Remember which row was read so its macro output can be picked while it holds
      always @(posedge clk) begin
        if (en && !we) row_sel_reg <= row;
      end

      always @* begin : p_read_mux
        integer r;
        rdata_mux = {WIDTH{1'b0}};
        for (r = 0; r < ROWS; r = r + 1) begin
          if (row_sel_reg == r[ROW_W-1:0]) rdata_mux = tile_rdata[r*PAD_W+:WIDTH];
        end
      end

      assign rdata = rdata_mux;

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire tile_ce = en && (row == r[ROW_W-1:0]);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [TILE_WIDTH-1:0] tile_wd = wdata_padded[c*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rd;
          assign tile_rdata[r*PAD_W+c*TILE_WIDTH+:TILE_WIDTH] = tile_rd;
          if (KIND == KIND_2048X39) begin : g_m
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (KIND == KIND_256X256) begin : g_m
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (KIND == KIND_256X34) begin : g_m
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (KIND == KIND_256X32) begin : g_m
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (KIND == KIND_128X64) begin : g_m
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (KIND == KIND_64X256) begin : g_m
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (KIND == KIND_64X28) begin : g_m
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else if (KIND == KIND_64X25) begin : g_m
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end else begin : g_m
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
        end
      end

    end
  endgenerate

endmodule

// One-port RAM wrapper. With VRX_ASAP7_MACROS defined, arrays over 4,096 bits are
// tiled from asap7 macros. A plain tiling pads one fakeram7 kind to the width and
// decodes the depth tiles, and we pick the kind with the smallest footprint
// including the placement halo. A packed tiling puts several words in one
// fakeregfile_128x64 row and writes one of them through the write mask, and it
// replaces the plain tiling where it needs fewer macro bits. Smaller arrays, and
// every array without the define, are a register array.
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

  // Packed tiling macro, fakeregfile_128x64
  localparam REGFILE_DEPTH = 128;
  localparam REGFILE_WIDTH = 64;
  localparam REGFILE_AW = 7;
  localparam PACK_MAX_LANES = 16;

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

  function integer tiling_count;
    input integer kind;
    begin
      tiling_count = ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
          ((WIDTH + kind_width(kind) - 1) / kind_width(kind));
    end
  endfunction

  function integer tiling_bits;
    input integer kind;
    begin
      tiling_bits = tiling_count(kind) * kind_depth(kind) * kind_width(kind);
    end
  endfunction

  function integer tiling_area;
    input integer kind;
    begin
      tiling_area = tiling_count(kind) * kind_area(kind);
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

  // Words per fakeregfile row, 64 / gcd(WIDTH, 64)
  function integer packed_lanes;
    input integer width;
    integer step;
    integer rest;
    begin
      packed_lanes = REGFILE_WIDTH;
      rest = width;
      for (step = 0; step < 6; step = step + 1) begin
        if (rest % 2 == 0) begin
          packed_lanes = packed_lanes / 2;
          rest = rest / 2;
        end
      end
    end
  endfunction

  // Packed tiling
  localparam PACK_LANES = packed_lanes(WIDTH);
  localparam PACK_COLS = PACK_LANES * WIDTH / REGFILE_WIDTH;
  localparam PACK_ROWS = (DEPTH + PACK_LANES - 1) / PACK_LANES;
  localparam PACK_BANKS = (PACK_ROWS + REGFILE_DEPTH - 1) / REGFILE_DEPTH;
  localparam PACK_BITS = PACK_BANKS * PACK_COLS * REGFILE_DEPTH * REGFILE_WIDTH;

  // The packed tiling is taken only where it saves macro bits over the plain one
  localparam PLAIN_KIND = best_kind(0);
  localparam PLAIN_BITS = tiling_bits(PLAIN_KIND);
  localparam USE_PACKED =
      (USE_MACROS && PACK_LANES <= PACK_MAX_LANES && PACK_BITS < PLAIN_BITS) ? 1 : 0;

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

    end else if (USE_PACKED) begin : g_packed

      localparam LANE_W = $clog2(PACK_LANES);
      localparam LANE_SEL_W = (LANE_W > 0) ? LANE_W : 1;
      localparam BANK_W = (PACK_BANKS > 1) ? $clog2(PACK_BANKS) : 0;
      localparam BANK_SEL_W = (BANK_W > 0) ? BANK_W : 1;
      localparam WIDE_W = LANE_W + REGFILE_AW + BANK_W;
      localparam LINE_W = PACK_COLS * REGFILE_WIDTH;

      wire [           WIDE_W-1:0] addr_wide;
      wire [       LANE_SEL_W-1:0] lane;
      wire [       REGFILE_AW-1:0] row;
      wire [       BANK_SEL_W-1:0] bank;
      wire [       PACK_LANES-1:0] lane_hot;
      wire [LINE_W*PACK_BANKS-1:0] bank_rdata;
      reg  [       BANK_SEL_W-1:0] bank_sel_reg;
      reg  [       LANE_SEL_W-1:0] lane_sel_reg;
      reg  [           LINE_W-1:0] line_rdata;
      reg  [            WIDTH-1:0] rdata_mux;

      // Address split into bank, row and lane
      if (WIDE_W > ADDR_W) begin : g_widen
        assign addr_wide = {{(WIDE_W - ADDR_W) {1'b0}}, addr};
      end else begin : g_fit
        assign addr_wide = addr;
      end

      if (LANE_W > 0) begin : g_lanes
        assign lane = addr_wide[LANE_SEL_W-1:0];
      end else begin : g_one_lane
        assign lane = 1'b0;
      end

      assign row = addr_wide[LANE_W+:REGFILE_AW];

      if (BANK_W > 0) begin : g_banks
        assign bank = addr_wide[WIDE_W-1-:BANK_SEL_W];
      end else begin : g_one_bank
        assign bank = 1'b0;
      end

      genvar l;
      for (l = 0; l < PACK_LANES; l = l + 1) begin : g_lane_hot
        assign lane_hot[l] = (lane == l[LANE_SEL_W-1:0]);
      end

      // Read select, held with the macro outputs until the next read
      always @(posedge clk) begin
        if (en && !we) begin
          bank_sel_reg <= bank;
          lane_sel_reg <= lane;
        end
      end

      always @* begin : p_read_mux
        integer m;
        integer k;
        line_rdata = {LINE_W{1'b0}};
        for (m = 0; m < PACK_BANKS; m = m + 1) begin
          line_rdata = line_rdata |
              (bank_rdata[m*LINE_W+:LINE_W] & {LINE_W{bank_sel_reg == m[BANK_SEL_W-1:0]}});
        end
        rdata_mux = {WIDTH{1'b0}};
        for (k = 0; k < PACK_LANES; k = k + 1) begin
          rdata_mux = rdata_mux |
              (line_rdata[k*WIDTH+:WIDTH] & {WIDTH{lane_sel_reg == k[LANE_SEL_W-1:0]}});
        end
      end

      assign rdata = rdata_mux;

      // Banks of fakeregfile_128x64. Synthesis does not buffer nets that only reach
      // macro pins, so we gate the row, the data and the mask with the bank select to
      // keep each net on one bank (the ring row address would reach 240 pins otherwise).
      genvar b;
      genvar c;
      genvar k;
      for (b = 0; b < PACK_BANKS; b = b + 1) begin : g_bank
        wire                  selected = (bank == b[BANK_SEL_W-1:0]);
        wire                  bank_wen = en && we && selected;
        wire                  bank_ren = en && !we && selected;
        wire [REGFILE_AW-1:0] bank_row = row & {REGFILE_AW{selected}};
        wire [     WIDTH-1:0] bank_wdata = wdata & {WIDTH{selected}};
        wire [    LINE_W-1:0] line_wdata = {PACK_LANES{bank_wdata}};
        wire [    LINE_W-1:0] line_mask;

        // Synthesis merges equal gates, so one lane's mask would sit on one gate and
        // load WIDTH pins (240 fF in the context RAM). We split it into four groups
        // whose terms differ only in cycles that do not write the bank.
        for (l = 0; l < PACK_LANES; l = l + 1) begin : g_lane
          wire       written = selected && lane_hot[l];
          wire [3:0] terms = {written && en && we, written && we, written && en, written};
          for (k = 0; k < WIDTH; k = k + 1) begin : g_bit
            assign line_mask[l*WIDTH+k] = terms[k*4/WIDTH];
          end
        end

        for (c = 0; c < PACK_COLS; c = c + 1) begin : g_col
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (bank_ren),
              .wen_in   (bank_wen),
              .raddr_in (bank_row),
              .waddr_in (bank_row),
              .wdata_in (line_wdata[c*REGFILE_WIDTH+:REGFILE_WIDTH]),
              .wmask_in (line_mask[c*REGFILE_WIDTH+:REGFILE_WIDTH]),
              .rdata_out(bank_rdata[b*LINE_W+c*REGFILE_WIDTH+:REGFILE_WIDTH])
          );
        end
      end

    end else begin : g_macros

      localparam KIND = PLAIN_KIND;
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

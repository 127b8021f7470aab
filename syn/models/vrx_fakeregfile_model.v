// Simulation model shared by the fakeregfile one-read one-write macro models
module vrx_fakeregfile_model #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              rclk,
    input  wire              wclk,
    input  wire              ren_in,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] raddr_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    output reg  [ WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  // With one clock on both pins a read of the address being written returns the old word
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule

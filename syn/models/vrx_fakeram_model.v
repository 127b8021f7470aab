// Simulation model shared by the fakeram7 one-port macro models
module vrx_fakeram_model #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 21,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Read output only changes on a read, so it holds across writes and idle cycles
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule

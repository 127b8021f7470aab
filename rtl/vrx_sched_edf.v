// Pipelined earliest-deadline selection over eight slots, one tree level per stage.
// Deadlines compare modulo 2^16, and the left (lower) channel wins a tie. The tag
// travels with the candidates so that the caller knows which mask a result used.
module vrx_sched_edf (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] leaf_valid,
    input  wire [127:0] leaf_deadline,
    input  wire         tag_in,
    output wire         win_valid,
    output wire [  2:0] win_ch,
    output wire [ 15:0] win_deadline,
    output wire         tag_out
);

  localparam NODE_W = 20;

  reg  [4*NODE_W-1:0] level1_reg;
  reg  [2*NODE_W-1:0] level2_reg;
  reg  [  NODE_W-1:0] level3_reg;
  reg  [         2:0] tag_reg;
  wire [8*NODE_W-1:0] leaves;

  // Node word {valid, channel, deadline}
  function [NODE_W-1:0] pick;
    input [NODE_W-1:0] left;
    input [NODE_W-1:0] right;
    // Only the sign of the difference is used
    /* verilator lint_off UNUSEDSIGNAL */
    reg [15:0] difference;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      difference = right[15:0] - left[15:0];
      if (right[NODE_W-1] & (~left[NODE_W-1] | difference[15])) pick = right;
      else pick = left;
    end
  endfunction

  genvar leaf;
  generate
    for (leaf = 0; leaf < 8; leaf = leaf + 1) begin : g_leaf
      assign leaves[leaf*NODE_W+:NODE_W] = {
        leaf_valid[leaf], leaf[2:0], leaf_deadline[leaf*16+:16]
      };
    end
  endgenerate

  integer node;

  always @(posedge clk) begin
    if (!rst_n) begin
      level1_reg <= {(4 * NODE_W) {1'b0}};
      level2_reg <= {(2 * NODE_W) {1'b0}};
      level3_reg <= {NODE_W{1'b0}};
      tag_reg <= 3'd0;
    end else begin
      for (node = 0; node < 4; node = node + 1) begin
        level1_reg[node*NODE_W+:NODE_W] <=
            pick(leaves[2*node*NODE_W+:NODE_W], leaves[(2*node+1)*NODE_W+:NODE_W]);
      end
      for (node = 0; node < 2; node = node + 1) begin
        level2_reg[node*NODE_W+:NODE_W] <=
            pick(level1_reg[2*node*NODE_W+:NODE_W], level1_reg[(2*node+1)*NODE_W+:NODE_W]);
      end
      level3_reg <= pick(level2_reg[NODE_W-1:0], level2_reg[2*NODE_W-1:NODE_W]);
      tag_reg <= {tag_reg[1:0], tag_in};
    end
  end

  assign win_valid = level3_reg[NODE_W-1];
  assign win_ch = level3_reg[NODE_W-2:16];
  assign win_deadline = level3_reg[15:0];
  assign tag_out = tag_reg[2];

endmodule

// Formal properties of vrx_sched_edf: the winner is the earliest valid leaf
module vrx_sched_edf_props (
    input wire         clk,
    input wire         rst_n,
    input wire [  7:0] leaf_valid,
    input wire [127:0] leaf_deadline,
    input wire         tag_in,
    input wire [ 15:0] window_base
);

  wire        win_valid;
  wire [ 2:0] win_ch;
  wire [15:0] win_deadline;
  wire        tag_out;

  vrx_sched_edf u_edf (
      .clk          (clk),
      .rst_n        (rst_n),
      .leaf_valid   (leaf_valid),
      .leaf_deadline(leaf_deadline),
      .tag_in       (tag_in),
      .win_valid    (win_valid),
      .win_ch       (win_ch),
      .win_deadline (win_deadline),
      .tag_out      (tag_out)
  );

  // Start in reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  // Leaves as each tree level saw them, cleared in reset like the tree
  reg [  7:0] valid_history   [3];
  reg [127:0] deadline_history[3];
  reg [ 15:0] base_history    [3];
  reg [  2:0] tag_history;

  always @(posedge clk) begin
    valid_history[0] <= rst_n ? leaf_valid : 8'd0;
    valid_history[1] <= rst_n ? valid_history[0] : 8'd0;
    valid_history[2] <= rst_n ? valid_history[1] : 8'd0;
    deadline_history[0] <= leaf_deadline;
    deadline_history[1] <= deadline_history[0];
    deadline_history[2] <= deadline_history[1];
    base_history[0] <= window_base;
    base_history[1] <= base_history[0];
    base_history[2] <= base_history[1];
    tag_history <= rst_n ? {tag_history[1:0], tag_in} : 3'd0;
  end

  // Deadlines compare modulo 2^16, which orders them only within half the range.
  // The order is checked whenever every valid deadline lies in the half range from
  // window_base, a free input, so the proof covers every such window.
  reg [ 2:0] window_ok;
  reg [15:0] offset;
  integer    stage;
  integer    index;

  always @* begin
    for (stage = 0; stage < 3; stage = stage + 1) begin
      window_ok[stage] = 1'b1;
      for (index = 0; index < 8; index = index + 1) begin
        offset = deadline_history[stage][index*16+:16] - base_history[stage];
        if (valid_history[stage][index] && offset[15]) window_ok[stage] = 1'b0;
      end
    end
  end

  // Node word {valid, channel, deadline} against the leaves it covers
  function automatic node_ok;
    input [19:0] node;
    input [7:0] valid;
    input [127:0] deadline;
    input integer first;
    input integer count;
    input in_window;
    integer leaf;
    reg [15:0] lead;
    reg [2:0] channel;
    begin
      channel = node[18:16];
      node_ok = node[19] == |((valid >> first) & ~(8'hFF << count));
      if (node[19]) begin
        if (channel < first || channel >= first + count || !valid[channel] ||
            deadline[channel*16+:16] != node[15:0])
          node_ok = 1'b0;
        for (leaf = first; leaf < first + count; leaf = leaf + 1) begin
          lead = deadline[leaf*16+:16] - node[15:0];
          if (in_window && valid[leaf] && (lead[15] || (lead == 16'd0 && leaf < channel)))
            node_ok = 1'b0;
        end
      end
    end
  endfunction

  // Each level is checked, so that the proof closes by induction at a small depth
  integer node;

  always @(posedge clk) begin
    if (!init && rst_n) begin
      for (node = 0; node < 4; node = node + 1)
      assert (node_ok(
          u_edf.level1_reg[node*20+:20],
          valid_history[0],
          deadline_history[0],
          2 * node,
          2,
          window_ok[0]
      ));
      for (node = 0; node < 2; node = node + 1)
      assert (node_ok(
          u_edf.level2_reg[node*20+:20],
          valid_history[1],
          deadline_history[1],
          4 * node,
          4,
          window_ok[1]
      ));
      assert (node_ok(
          {
            win_valid, win_ch, win_deadline
          },
          valid_history[2],
          deadline_history[2],
          0,
          8,
          window_ok[2]
      ));
      assert (u_edf.tag_reg == tag_history);
      assert (tag_out == tag_history[2]);
    end
  end

endmodule

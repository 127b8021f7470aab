// Cover points of vrx_peak: a peak whose neighbour lies across bin 0
module vrx_cover_peak (
    input logic clk,
    input logic rst_n,
    input logic fix_step,
    input logic peak_at_zero,
    input logic right_pending
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // At bin 0 the left neighbour is bin L - 1, and at bin L - 1 the right one is bin 0
  cover_peak_wrap_left :
  cover property (fix_step && peak_at_zero);
  cover_peak_wrap_right :
  cover property (fix_step && right_pending);

endmodule

bind vrx_peak vrx_cover_peak u_cover_peak (
    .clk          (clk),
    .rst_n        (rst_n),
    .fix_step     (state_reg == ST_FIX),
    .peak_at_zero (peak_bin_reg == '0),
    .right_pending(right_pending_reg)
);

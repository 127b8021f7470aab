// Cover points of vrx_ofdm: the saturated reciprocal and the LLR output FIFO
module vrx_cover_ofdm (
    input logic       clk,
    input logic       rst_n,
    input logic       recip_start,
    input logic       recip_zero,
    input logic [2:0] llr_level
);

  localparam logic [2:0] LLR_DEPTH = 3'd4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // H = 0 gives every fraction bit set
  cover_recip_saturate :
  cover property (recip_start && recip_zero);

  cover_ofdm_llr_fifo_full :
  cover property (llr_level == LLR_DEPTH);
  cover_ofdm_llr_fifo_empty :
  cover property (llr_level == 3'd0 && $past(llr_level) != 3'd0 && $past(rst_n));

endmodule

bind vrx_ofdm vrx_cover_ofdm u_cover_ofdm (
    .clk        (clk),
    .rst_n      (rst_n),
    .recip_start(u_recip.grant_ofdm),
    .recip_zero (u_recip.value_reg == '0),
    .llr_level  (u_llr.level_reg)
);

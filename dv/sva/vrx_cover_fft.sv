// Cover points of vrx_fft: the ring sample FIFO of the operand load
module vrx_cover_fft (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] sample_count,
    input logic [3:0] reserved
);

  localparam logic [3:0] SAMPLE_DEPTH = 4'd8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Every place is claimed by a request once RESERVED reaches the depth, and the
  // next request waits for a pop. The words of the last requests may still be
  // on their way from the ring.
  cover_fft_sample_fifo_full :
  cover property (reserved == SAMPLE_DEPTH);
  cover_fft_sample_fifo_empty :
  cover property (sample_count == 4'd0 && $past(sample_count) != 4'd0 && $past(rst_n));

endmodule

bind vrx_fft vrx_cover_fft u_cover_fft (
    .clk         (clk),
    .rst_n       (rst_n),
    .sample_count(fifo_count_reg),
    .reserved    (reserved_reg)
);

// Arithmetic of the FFT engine on its one multiplier. A load issue takes two
// ring samples through eight products and the fused first stage (u and v), and
// a butterfly issue takes words a and b from the RAM through four products.
// Every step runs a fixed number of cycles after its issue, tracked by one
// shift register per kind, and the results come out as write requests.
`include "vrx_defs.vh"

module vrx_fft_path (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire load_issue,
    input wire bfly_issue,
    input wire scale,
    input wire [11:0] gen_phase_a,
    input wire [11:0] gen_phase_b,
    input wire [11:0] tw_phase,
    input wire [`VRX_RING_WORD_W-1:0] sample_data,
    input wire [`VRX_FFT_WORD_W-1:0] ram_rdata,
    output wire sample_pop,
    output wire gen_advance,
    output wire wr_valid,
    output wire wr_second,
    output wire [`VRX_FFT_WORD_W-1:0] wr_data,
    output wire wr_big,
    output wire busy
);

  localparam DATA_W = 16;
  localparam SAMPLE_W = 10;
  localparam SUM_W = 32;
  localparam OUT_LOW = 11;
  localparam OUT_W = SUM_W - OUT_LOW;

  // Cycles after issue
  localparam LOAD_POP_SECOND = 4;
  localparam LOAD_ADVANCE = 3;
  localparam OP_FIRST = 4;
  localparam PRODUCT_FIRST = 7;
  localparam BFLY_DATA_A = 2;
  localparam BFLY_DATA_B = 3;
  localparam BFLY_A_MID = 5;
  localparam BFLY_A_ROUND = 8;
  localparam BFLY_OUT_RE = 9;
  localparam BFLY_OUT_IM = 11;
  localparam BFLY_PACK = 12;
  localparam BFLY_WRITE_A = 14;
  localparam BFLY_WRITE_B = 15;
  localparam LOAD_OUT_RE = 13;
  localparam LOAD_OUT_IM = 15;
  localparam LOAD_PACK = 16;
  localparam LOAD_WRITE_U = 17;
  localparam LOAD_WRITE_V = 18;

  localparam LOAD_DEPTH = LOAD_WRITE_V;
  localparam BFLY_DEPTH = BFLY_WRITE_B;

  localparam [11:0] QUARTER_TURN = 12'd1024;
  localparam [11:0] HALF_TURN = 12'd2048;
  localparam [SUM_W-1:0] LOAD_ROUND = 32'd1 << 10;
  localparam [SUM_W-1:0] BFLY_ROUND = 32'd1 << 14;
  localparam [SUM_W-1:0] BFLY_ROUND_SCALED = 32'd1 << 15;

  // Issue tracking
  reg  [LOAD_DEPTH:1] load_pipe_reg;
  reg  [BFLY_DEPTH:1] bfly_pipe_reg;
  wire [LOAD_DEPTH:0] load_at = {load_pipe_reg, load_issue};
  wire [BFLY_DEPTH:0] bfly_at = {bfly_pipe_reg, bfly_issue};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      load_pipe_reg <= {LOAD_DEPTH{1'b0}};
      bfly_pipe_reg <= {BFLY_DEPTH{1'b0}};
    end else begin
      load_pipe_reg <= load_at[LOAD_DEPTH-1:0];
      bfly_pipe_reg <= bfly_at[BFLY_DEPTH-1:0];
    end
  end

  assign busy = (|load_pipe_reg) || (|bfly_pipe_reg);
  assign sample_pop = load_at[0] || load_at[LOAD_POP_SECOND];
  assign gen_advance = load_at[LOAD_ADVANCE];

  // Coefficient lookups
  reg [11:0] tw_reg;
  reg trig_req_valid;
  reg [11:0] trig_req_phase;
  reg [1:0] trig_req_tag;
  wire trig_valid;
  wire [1:0] trig_tag;
  wire signed [DATA_W-1:0] trig_value;
  reg signed [DATA_W-1:0] coef_reg[0:3];

  always @(posedge clk) begin
    if (bfly_issue) begin
      tw_reg <= tw_phase;
    end
  end

  always @(*) begin
    trig_req_valid = 1'b1;
    trig_req_phase = gen_phase_a + QUARTER_TURN;
    trig_req_tag   = 2'd0;
    if (load_at[1]) begin
      trig_req_phase = gen_phase_a;
      trig_req_tag   = 2'd1;
    end else if (load_at[2]) begin
      trig_req_phase = gen_phase_b + QUARTER_TURN;
      trig_req_tag   = 2'd2;
    end else if (load_at[3]) begin
      trig_req_phase = gen_phase_b;
      trig_req_tag   = 2'd3;
    end else if (bfly_at[0]) begin
      trig_req_phase = tw_phase + QUARTER_TURN;
    end else if (bfly_at[1]) begin
      trig_req_phase = tw_reg + HALF_TURN;
      trig_req_tag   = 2'd1;
    end else if (!load_at[0]) begin
      trig_req_valid = 1'b0;
    end
  end

  vrx_fft_trig u_trig (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(trig_req_valid),
      .req_phase(trig_req_phase),
      .req_tag(trig_req_tag),
      .value_valid(trig_valid),
      .value_tag(trig_tag),
      .value(trig_value)
  );

  always @(posedge clk) begin
    if (trig_valid) begin
      coef_reg[trig_tag] <= trig_value;
    end
  end

  // Operands
  reg signed [DATA_W-1:0] first_re_reg;
  reg signed [DATA_W-1:0] first_im_reg;
  reg signed [DATA_W-1:0] second_re_reg;
  reg signed [DATA_W-1:0] second_im_reg;
  reg signed [DATA_W-1:0] a_re_reg;
  reg signed [DATA_W-1:0] a_im_reg;
  reg signed [DATA_W-1:0] a_mid_re_reg;
  reg signed [DATA_W-1:0] a_mid_im_reg;

  wire signed [DATA_W-1:0] sample_re = {
    {(DATA_W - SAMPLE_W) {sample_data[SAMPLE_W-1]}}, sample_data[SAMPLE_W-1:0]
  };
  wire signed [DATA_W-1:0] sample_im = {
    {(DATA_W - SAMPLE_W) {sample_data[2*SAMPLE_W-1]}}, sample_data[2*SAMPLE_W-1:SAMPLE_W]
  };

  always @(posedge clk) begin
    if (load_at[0]) begin
      first_re_reg <= sample_re;
      first_im_reg <= sample_im;
    end else if (bfly_at[BFLY_DATA_B]) begin
      first_re_reg <= ram_rdata[DATA_W-1:0];
      first_im_reg <= ram_rdata[2*DATA_W-1:DATA_W];
    end
    if (load_at[LOAD_POP_SECOND]) begin
      second_re_reg <= sample_re;
      second_im_reg <= sample_im;
    end
    if (bfly_at[BFLY_DATA_A]) begin
      a_re_reg <= ram_rdata[DATA_W-1:0];
      a_im_reg <= ram_rdata[2*DATA_W-1:DATA_W];
    end
    if (bfly_at[BFLY_A_MID]) begin
      a_mid_re_reg <= a_re_reg;
      a_mid_im_reg <= a_im_reg;
    end
  end

  // Product schedule
  // Products 0 to 3 take the first sample (or b), 4 to 7 the second sample,
  // in the order re re, im im, re im, im re of data and coefficient.
  wire [7:0] op_at;
  wire [7:0] product_at;

  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_schedule
      if (k < 4) begin : g_shared
        assign op_at[k] = load_at[OP_FIRST+k] || bfly_at[OP_FIRST+k];
        assign product_at[k] = load_at[PRODUCT_FIRST+k] || bfly_at[PRODUCT_FIRST+k];
      end else begin : g_load
        assign op_at[k] = load_at[OP_FIRST+k];
        assign product_at[k] = load_at[PRODUCT_FIRST+k];
      end
    end
  endgenerate

  reg signed  [  DATA_W-1:0] op_data_reg;
  reg signed  [  DATA_W-1:0] op_coef_reg;
  wire signed [2*DATA_W-1:0] product;

  always @(posedge clk) begin
    if (op_at[0]) begin
      op_data_reg <= first_re_reg;
      op_coef_reg <= coef_reg[0];
    end else if (op_at[1]) begin
      op_data_reg <= first_im_reg;
      op_coef_reg <= coef_reg[1];
    end else if (op_at[2]) begin
      op_data_reg <= first_re_reg;
      op_coef_reg <= coef_reg[1];
    end else if (op_at[3]) begin
      op_data_reg <= first_im_reg;
      op_coef_reg <= coef_reg[0];
    end else if (op_at[4]) begin
      op_data_reg <= second_re_reg;
      op_coef_reg <= coef_reg[2];
    end else if (op_at[5]) begin
      op_data_reg <= second_im_reg;
      op_coef_reg <= coef_reg[3];
    end else if (op_at[6]) begin
      op_data_reg <= second_re_reg;
      op_coef_reg <= coef_reg[3];
    end else if (op_at[7]) begin
      op_data_reg <= second_im_reg;
      op_coef_reg <= coef_reg[2];
    end
  end

  vrx_mult #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_mult (
      .clk  (clk),
      .in_a (op_data_reg),
      .in_b (op_coef_reg),
      .out_p(product)
  );

  // Product sums
  wire signed [SUM_W-1:0] product_wide = product;
  reg signed [SUM_W-1:0] hold_reg;
  reg signed [SUM_W-1:0] sum_reg[0:3];

  always @(posedge clk) begin
    if (load_at[PRODUCT_FIRST] || load_at[PRODUCT_FIRST+2]) begin
      hold_reg <= product_wide + LOAD_ROUND;
    end else if (product_at[0] || product_at[2] || product_at[4] || product_at[6]) begin
      hold_reg <= product_wide;
    end
    if (product_at[1]) begin
      sum_reg[0] <= hold_reg - product_wide;
    end
    if (product_at[3]) begin
      sum_reg[1] <= hold_reg + product_wide;
    end
    if (product_at[5]) begin
      sum_reg[2] <= hold_reg - product_wide;
    end
    if (product_at[7]) begin
      sum_reg[3] <= hold_reg + product_wide;
    end
  end

  // Butterfly word a, rounding constant placed under it
  reg signed [SUM_W-1:0] a_round_re_reg;
  reg signed [SUM_W-1:0] a_round_im_reg;
  wire [SUM_W-1:0] bfly_round = scale ? BFLY_ROUND_SCALED : BFLY_ROUND;

  always @(posedge clk) begin
    if (bfly_at[BFLY_A_ROUND]) begin
      a_round_re_reg <= ({{(SUM_W - DATA_W) {a_mid_re_reg[DATA_W-1]}}, a_mid_re_reg} <<< 15) +
          bfly_round;
      a_round_im_reg <= ({{(SUM_W - DATA_W) {a_mid_im_reg[DATA_W-1]}}, a_mid_im_reg} <<< 15) +
          bfly_round;
    end
  end

  // Sum and difference
  // Every sum fits 32 bits while stored magnitudes stay below 2^14 sqrt(2)
  // Bits 10:0 lie below every rounding point and are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SUM_W-1:0] sum_a_re;
  reg [SUM_W-1:0] sum_b_re;
  reg [SUM_W-1:0] sum_a_im;
  reg [SUM_W-1:0] sum_b_im;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [OUT_W-1:0] out_a_re_reg;
  reg [OUT_W-1:0] out_a_im_reg;
  reg [OUT_W-1:0] out_b_re_reg;
  reg [OUT_W-1:0] out_b_im_reg;

  always @(*) begin
    if (bfly_at[BFLY_OUT_RE]) begin
      sum_a_re = a_round_re_reg + sum_reg[0];
      sum_b_re = a_round_re_reg - sum_reg[0];
    end else begin
      sum_a_re = sum_reg[0] + sum_reg[2];
      sum_b_re = sum_reg[0] - sum_reg[2];
    end
    if (bfly_at[BFLY_OUT_IM]) begin
      sum_a_im = a_round_im_reg + sum_reg[1];
      sum_b_im = a_round_im_reg - sum_reg[1];
    end else begin
      sum_a_im = sum_reg[1] + sum_reg[3];
      sum_b_im = sum_reg[1] - sum_reg[3];
    end
  end

  always @(posedge clk) begin
    if (bfly_at[BFLY_OUT_RE] || load_at[LOAD_OUT_RE]) begin
      out_a_re_reg <= sum_a_re[SUM_W-1:OUT_LOW];
      out_b_re_reg <= sum_b_re[SUM_W-1:OUT_LOW];
    end
    if (bfly_at[BFLY_OUT_IM] || load_at[LOAD_OUT_IM]) begin
      out_a_im_reg <= sum_a_im[SUM_W-1:OUT_LOW];
      out_b_im_reg <= sum_b_im[SUM_W-1:OUT_LOW];
    end
  end

  // Output words
  reg [`VRX_FFT_WORD_W-1:0] word_a_reg;
  reg [`VRX_FFT_WORD_W-1:0] word_b_reg;

  always @(posedge clk) begin
    if (bfly_at[BFLY_PACK]) begin
      if (scale) begin
        word_a_reg <= {out_a_im_reg[20:5], out_a_re_reg[20:5]};
        word_b_reg <= {out_b_im_reg[20:5], out_b_re_reg[20:5]};
      end else begin
        word_a_reg <= {out_a_im_reg[19:4], out_a_re_reg[19:4]};
        word_b_reg <= {out_b_im_reg[19:4], out_b_re_reg[19:4]};
      end
    end else if (load_at[LOAD_PACK]) begin
      word_a_reg <= {out_a_im_reg[15:0], out_a_re_reg[15:0]};
      word_b_reg <= {out_b_im_reg[15:0], out_b_re_reg[15:0]};
    end
  end

  assign wr_second = bfly_at[BFLY_WRITE_B] || load_at[LOAD_WRITE_V];
  assign wr_valid  = bfly_at[BFLY_WRITE_A] || load_at[LOAD_WRITE_U] || wr_second;
  assign wr_data   = wr_second ? word_b_reg : word_a_reg;

  // Block floating point test, some component at 2^13 or more
  function automatic is_big;
    input [DATA_W-1:0] value;
    begin
      if (value[DATA_W-1]) begin
        is_big = (value[DATA_W-2:DATA_W-3] != 2'b11) || (value[DATA_W-4:0] == 13'd0);
      end else begin
        is_big = value[DATA_W-2] || value[DATA_W-3];
      end
    end
  endfunction

  assign wr_big = wr_valid && (is_big(wr_data[DATA_W-1:0]) || is_big(wr_data[2*DATA_W-1:DATA_W]));

endmodule

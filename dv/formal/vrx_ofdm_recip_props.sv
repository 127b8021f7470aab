// Formal properties of the two-way reciprocal arbiter: one owner, results to their owner,
// and neither side waits through more than one start of the other
module vrx_ofdm_recip_props (
    input wire        clk,
    input wire        rst_n,
    input wire        ofdm_request,
    input wire [30:0] ofdm_value,
    input wire [ 1:0] ofdm_tag,
    input wire        peak_request,
    input wire [30:0] peak_value
);

  wire        ofdm_pending;
  wire        ofdm_done;
  wire [ 1:0] ofdm_done_tag;
  wire        peak_ack;
  wire        peak_done;
  wire [ 4:0] recip_exp;
  wire [10:0] recip_frac;

  vrx_ofdm_recip #(
      .TAG_W(2)
  ) u_arbiter (
      .clk          (clk),
      .rst_n        (rst_n),
      .ofdm_request (ofdm_request),
      .ofdm_value   (ofdm_value),
      .ofdm_tag     (ofdm_tag),
      .ofdm_pending (ofdm_pending),
      .ofdm_done    (ofdm_done),
      .ofdm_done_tag(ofdm_done_tag),
      .peak_request (peak_request),
      .peak_value   (peak_value),
      .peak_ack     (peak_ack),
      .peak_done    (peak_done),
      .recip_exp    (recip_exp),
      .recip_frac   (recip_frac)
  );

  // Start in reset
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @* if (init) assume (!rst_n);

  // The peak side holds its request and value until the acknowledge, and the
  // OFDM side posts one request at a time
  reg        peak_waiting;
  reg [30:0] peak_value_held;

  always @(posedge clk) begin
    peak_waiting <= rst_n && peak_request && !peak_ack;
    peak_value_held <= peak_value;
  end

  always @* begin
    if (peak_waiting) assume (peak_request && peak_value == peak_value_held);
    assume (!ofdm_request || !ofdm_pending);
  end

  // Owner of the running reciprocal, and the OFDM tag it started with
  wire       grant_peak = u_arbiter.grant_peak;
  wire       grant_ofdm = u_arbiter.grant_ofdm;
  reg        running;
  reg        running_peak;
  reg  [1:0] posted_tag;
  reg  [1:0] running_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      if (u_arbiter.done) running <= 1'b0;
      if (grant_peak || grant_ofdm) begin
        running <= 1'b1;
        running_peak <= grant_peak;
        running_tag <= posted_tag;
      end
    end
    if (ofdm_request) posted_tag <= ofdm_tag;
  end

  // Starts of the other side while one side waits
  reg [1:0] ofdm_starts;
  reg [1:0] peak_starts;

  always @(posedge clk) begin
    if (!rst_n || !(peak_request && !peak_ack)) ofdm_starts <= 2'd0;
    else if (grant_ofdm && ofdm_starts != 2'd3) ofdm_starts <= ofdm_starts + 1'b1;
    if (!rst_n || !(ofdm_pending && !grant_ofdm)) peak_starts <= 2'd0;
    else if (grant_peak && peak_starts != 2'd3) peak_starts <= peak_starts + 1'b1;
  end

  always @(posedge clk) begin
    if (!init && rst_n) begin
      assert (!(grant_peak && grant_ofdm));
      assert (!(grant_peak || grant_ofdm) || !running || u_arbiter.done);
      assert (!u_arbiter.done || running);
      assert (!peak_done || running_peak);
      assert (!ofdm_done || (!running_peak && ofdm_done_tag == running_tag));
      assert (ofdm_starts <= 2'd1);
      assert (peak_starts <= 2'd1);
    end
  end

endmodule

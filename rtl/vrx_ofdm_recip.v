// Shared reciprocal with its two-way round-robin arbiter. The OFDM side posts one request
// at a time with a tag that comes back with its result, and the peak side holds its request
// and value until the acknowledge. When both wait, the side that was not served last goes
// first, so either side waits for at most one reciprocal.
module vrx_ofdm_recip #(
    parameter TAG_W = 41
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             ofdm_request,
    input  wire [     30:0] ofdm_value,
    input  wire [TAG_W-1:0] ofdm_tag,
    output wire             ofdm_pending,
    output wire             ofdm_done,
    output wire [TAG_W-1:0] ofdm_done_tag,
    input  wire             peak_request,
    input  wire [     30:0] peak_value,
    output wire             peak_ack,
    output wire             peak_done,
    output wire [      4:0] recip_exp,
    output wire [     10:0] recip_frac
);

  localparam IN_W = 31;
  localparam FRAC_W = 11;
  localparam EXP_W = 5;

  reg              pending_reg;
  reg  [ IN_W-1:0] value_reg;
  reg  [TAG_W-1:0] waiting_tag_reg;
  reg  [TAG_W-1:0] running_tag_reg;
  reg              owner_peak_reg;
  reg              served_peak_reg;

  wire             free;
  wire             grant_peak;
  wire             grant_ofdm;
  wire             start;
  wire [ IN_W-1:0] din;
  wire             busy;
  wire             done;

  // Round robin
  assign free = ~busy;
  assign grant_peak = free & peak_request & (~pending_reg | ~served_peak_reg);
  assign grant_ofdm = free & pending_reg & ~grant_peak;
  assign start = grant_peak | grant_ofdm;
  assign din = grant_peak ? peak_value : value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg     <= 1'b0;
      owner_peak_reg  <= 1'b0;
      served_peak_reg <= 1'b0;
    end else begin
      if (ofdm_request) pending_reg <= 1'b1;
      else if (grant_ofdm) pending_reg <= 1'b0;
      if (start) begin
        owner_peak_reg  <= grant_peak;
        served_peak_reg <= grant_peak;
      end
    end
  end

  always @(posedge clk) begin
    if (ofdm_request) begin
      value_reg       <= ofdm_value;
      waiting_tag_reg <= ofdm_tag;
    end
    if (grant_ofdm) running_tag_reg <= waiting_tag_reg;
  end

  vrx_recip #(
      .IN_W  (IN_W),
      .FRAC_W(FRAC_W),
      .EXP_W (EXP_W)
  ) u_recip (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .din       (din),
      .busy      (busy),
      .done      (done),
      .recip_exp (recip_exp),
      .recip_frac(recip_frac)
  );

  // Results go to the side that started the running reciprocal
  assign ofdm_pending = pending_reg;
  assign ofdm_done = done & ~owner_peak_reg;
  assign ofdm_done_tag = running_tag_reg;
  assign peak_ack = grant_peak;
  assign peak_done = done & owner_peak_reg;

endmodule

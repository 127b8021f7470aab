// Formal properties of the abort records of vrx_sched at eight channels, with a free-running FFT model
`include "vrx_defs.vh"

module vrx_sched_abort_props #(
    parameter NC = 8
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      job_valid,
    input wire [    `VRX_JOB_W-1:0] job_desc,
    input wire                      job_pair,
    input wire [    `VRX_JOB_W-1:0] job_second,
    input wire [               NC-1:0] ch_active,
    input wire [               NC-1:0] ch_cancel,
    input wire [NC*`VRX_INDEX_W-1:0] write_count,
    input wire [              15:0] cfg_tick_cycles,
    input wire                      fft_ready,
    input wire                      fft_load_done,
    input wire                      fft_xform_done,
    input wire                      fft_done,
    input wire                      abort_ready,
    input wire                      fifo_pop,
    input wire                      credit_release_valid,
    input wire [               7:0] credit_release_count
);

  localparam CW = $clog2(NC);
  `include "vrx_sched_harness.svh"

  // Aborts due and not yet shown at abort_valid, the channel shown last, and the
  // cycles with the record register free that each due abort has waited
  wire [NC-1:0] abort_set = u_sched.abort_set;
  wire          free = !abort_valid || abort_ready;
  reg           free_reg;
  reg  [   2:0] last_ch_reg;
  reg  [NC-1:0] due_reg;
  reg  [NC-1:0] due_before_reg;
  reg  [   3:0] wait_count     [NC];
  reg  [NC-1:0] due;
  wire          shown = abort_valid && free_reg;
  integer       c;

  always @* begin
    for (c = 0; c < NC; c = c + 1) due[c] = due_reg[c] && !(shown && abort_ch == c);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= 1'b1;
      last_ch_reg <= 3'd0;
      due_reg <= {NC{1'b0}};
      due_before_reg <= {NC{1'b0}};
      for (c = 0; c < NC; c = c + 1) wait_count[c] <= 4'd0;
    end else begin
      free_reg <= free;
      if (shown) last_ch_reg <= abort_ch;
      due_reg <= due | abort_set;
      due_before_reg <= due;
      for (c = 0; c < NC; c = c + 1) begin
        if (abort_set[c]) wait_count[c] <= 4'd0;
        else if (due[c] && free && wait_count[c] != 4'd15) wait_count[c] <= wait_count[c] + 4'd1;
      end
    end
  end

  // The record shown must be the first channel due after the one shown before it.
  // NC is a power of two, so the distance wraps in CW bits.
  reg          first_after;
  reg [CW-1:0] shown_distance;
  reg [CW-1:0] distance;

  always @* begin
    first_after = 1'b1;
    shown_distance = abort_ch[CW-1:0] - last_ch_reg[CW-1:0] - 1'b1;
    for (c = 0; c < NC; c = c + 1) begin
      distance = c[CW-1:0] - last_ch_reg[CW-1:0] - 1'b1;
      if (due_before_reg[c] && distance < shown_distance) first_after = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!init && rst_n) begin
      assert (!shown || (abort_ch < NC && due_before_reg[abort_ch[CW-1:0]]));
      assert (!shown || first_after);
      assert (!(free_reg && due_before_reg != {NC{1'b0}}) || abort_valid);
      for (c = 0; c < NC; c = c + 1) assert (!due[c] || wait_count[c] < NC);
    end
  end

endmodule

// Block invariants across units: ring reads stay inside the ring, ready jobs
// start within the start bound, and every accepted sample is written once
`include "vrx_defs.vh"

module vrx_top_sva #(
    parameter NUM_CHANNELS = 8,
    parameter MAX_SF = 12
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 s_axis_tvalid,
    input logic                                 s_axis_tready,
    input logic [                          2:0] s_axis_tuser,
    input logic [             NUM_CHANNELS-1:0] ch_active,
    input logic [             NUM_CHANNELS-1:0] ch_cancel,
    input logic [`VRX_INDEX_W*NUM_CHANNELS-1:0] write_count,
    input logic                                 job_valid,
    input logic                                 job_ready,
    input logic [               `VRX_JOB_W-1:0] job_desc,
    input logic                                 disp_valid,
    input logic                                 disp_ready,
    input logic [               `VRX_JOB_W-1:0] disp_desc,
    input logic                                 fft_abort,
    input logic                                 fft_done,
    input logic                                 ring_rd_valid,
    input logic                                 ring_rd_ready,
    input logic [                          2:0] ring_rd_ch,
    input logic [              `VRX_SLOT_W-1:0] ring_rd_slot,
    input logic [             NUM_CHANNELS-1:0] sched_abort_set,
    input logic                                 sched_preempt,
    input logic [                          8:0] sched_credit
);

  localparam int NC = NUM_CHANNELS;
  localparam int RING_LOG2 = (MAX_SF > 9) ? MAX_SF : 9;
  localparam longint RING_LEN = 3 << (RING_LOG2 - 1);
  localparam longint INDEX_MOD = 64'h0_C000_0000;
  localparam longint L_MAX = 1 << MAX_SF;
  localparam longint T_MAX = 2 * L_MAX * (MAX_SF + 2) + 24 * MAX_SF + 64 + L_MAX / 2;
  // Cycles from acceptance to the step of W, with room for a slower ingest
  localparam longint WRITE_LATENCY = 32;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic longint index_distance(logic [31:0] w, logic [31:0] s);
    longint d;
    d = longint'(w) - longint'(s);
    if (d < 0) d += INDEX_MOD;
    if (d >= INDEX_MOD / 2) d -= INDEX_MOD;
    return d;
  endfunction

  function automatic logic [31:0] count_of(int c);
    return write_count[c*`VRX_INDEX_W+:`VRX_INDEX_W];
  endfunction

  // (a) Ring reads of the running job ------------------------------------------
  logic          running;
  logic   [ 2:0] run_ch;
  logic   [31:0] run_start;
  logic   [12:0] run_slot;
  longint        run_len;
  longint        read_offset;
  longint        read_age;
  logic          read_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (disp_valid && disp_ready) begin
      running <= 1'b1;
      run_ch <= disp_desc[`VRX_JOB_CH];
      run_start <= disp_desc[`VRX_JOB_START];
      run_slot <= disp_desc[`VRX_JOB_SLOT];
      run_len <= longint'(1) << disp_desc[`VRX_JOB_LOG2N];
    end else if (fft_abort || fft_done) begin
      running <= 1'b0;
    end
  end

  assign read_fire = ring_rd_valid && ring_rd_ready;

  always_comb begin
    read_offset = longint'(ring_rd_slot) - longint'(run_slot);
    if (read_offset < 0) read_offset += RING_LEN;
    read_age = index_distance(count_of(int'(run_ch)), run_start) - read_offset;
  end

  a_read_owned :
  assert property (read_fire |-> running || $past(fft_abort) || fft_abort);
  a_read_channel :
  assert property (read_fire && running |-> ring_rd_ch == run_ch);
  a_read_window :
  assert property (read_fire && running |-> read_offset < run_len);
  a_read_written :
  assert property (read_fire && running |-> read_age >= 1);
  a_read_not_overwritten :
  assert property (read_fire && running |-> read_age < RING_LEN);

  // (b) Start bound of ready jobs ---------------------------------------------
  genvar gc;
  generate
    for (gc = 0; gc < NC; gc++) begin : g_start
      logic          queued;
      logic   [31:0] start;
      longint        length;
      logic   [ 1:0] rate;
      logic   [ 7:0] reserve;
      longint        waited;
      longint        bound;
      longint        distance;

      assign distance = index_distance(count_of(gc), start);
      assign bound = 2 * NC * T_MAX << rate;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          queued <= 1'b0;
          waited <= 0;
        end else begin
          if (job_valid && job_ready && job_desc[`VRX_JOB_CH] == gc) begin
            queued <= 1'b1;
            waited <= 0;
            start <= job_desc[`VRX_JOB_START];
            length <= longint'(1) << job_desc[`VRX_JOB_LOG2N];
            rate <= job_desc[`VRX_JOB_RATE];
            reserve <= job_desc[`VRX_JOB_RESERVE];
          end else if ((disp_valid && disp_ready && disp_desc[`VRX_JOB_CH] == gc) ||
                       sched_abort_set[gc]) begin
            queued <= 1'b0;
            waited <= 0;
          end else if (sched_preempt && running && run_ch == gc) begin
            queued <= 1'b1;
            waited <= 0;
          end else if (queued && distance >= length && distance < RING_LEN - 1 &&
                       {1'b0, reserve} <= sched_credit && !ch_cancel[gc]) begin
            waited <= waited + 1;
          end
        end
      end

      a_start_bound :
      assert property (waited <= bound);
    end
  endgenerate

  // (c) Every accepted sample of an active channel is written once ------------
  // Each channel keeps the acceptance cycles of its samples in flight. A +1 step
  // of W retires the oldest one, and the count jumps to INDEX_START when the
  // channel turns active, so we start over on any other change.
  longint cycle;
  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  generate
    for (gc = 0; gc < NC; gc++) begin : g_write
      logic   [31:0] last_count;
      longint        accepted_at [$];
      logic          accepted;
      logic          stepped;
      logic          plus_one;
      logic          extra_write;
      logic          late_write;
      longint        oldest_age;

      assign accepted = s_axis_tvalid && s_axis_tready && s_axis_tuser == gc && ch_active[gc];
      assign stepped = count_of(gc) != last_count;
      assign plus_one = index_distance(count_of(gc), last_count) == 1;
      assign oldest_age = (accepted_at.size() == 0) ? 0 : cycle - accepted_at[0];

      always_ff @(posedge clk) begin
        last_count  <= count_of(gc);
        extra_write <= 1'b0;
        late_write  <= 1'b0;
        if (!rst_n || !ch_active[gc] || (stepped && !plus_one)) begin
          accepted_at.delete();
        end else begin
          if (stepped) begin
            if (accepted_at.size() == 0) extra_write <= 1'b1;
            else void'(accepted_at.pop_front());
          end
          if (accepted) accepted_at.push_back(cycle);
        end
        if (oldest_age > WRITE_LATENCY) late_write <= 1'b1;
      end

      a_no_extra_write :
      assert property (!extra_write);
      a_no_lost_sample :
      assert property (!late_write);
    end
  endgenerate

endmodule

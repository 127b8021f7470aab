// AXI4-Stream output sink with random backpressure and protocol checks
// Monitor state is private and read back by tasks in the same time step, so
// blocking assignments in clocked blocks are intended. Counters start from their
// declared value and are then kept by the monitor.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
module vrx_llr_sink #(
    parameter int MAX_BEATS = 128
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        m_axis_tvalid,
    output logic        m_axis_tready,
    input  logic [63:0] m_axis_tdata,
    input  logic [ 7:0] m_axis_tkeep,
    input  logic        m_axis_tlast,
    input  logic [ 2:0] m_axis_tid,
    input  logic [ 1:0] m_axis_tuser,
    output logic        burst_valid,
    output logic [ 2:0] burst_tid,
    output logic [ 1:0] burst_tuser,
    output int          burst_beats,
    output logic [63:0] burst_data   [MAX_BEATS],
    output logic [ 7:0] burst_keep   [MAX_BEATS]
);

  int error_count = 0;
  string first_error = "";
  int ready_pct = 100;
  int unsigned random_state = 32'h1234_5678;
  longint unsigned beat_count = 0;
  int burst_count = 0;
  int hold_cycles = 0;

  // Assembly of the open burst
  bit open = 0;
  logic [2:0] open_tid;
  logic [1:0] open_tuser;
  int open_beats = 0;
  logic [63:0] open_data[MAX_BEATS];
  logic [7:0] open_keep[MAX_BEATS];

  // Beat held over from a stalled cycle
  bit stalled = 0;
  logic [63:0] stalled_tdata;
  logic [7:0] stalled_tkeep;
  logic stalled_tlast;
  logic [2:0] stalled_tid;
  logic [1:0] stalled_tuser;

  initial begin
    int unsigned seed;
    if ($value$plusargs("sink_ready_pct=%d", ready_pct)) begin
      if (ready_pct < 1 || ready_pct > 100) begin
        note_error($sformatf("sink_ready_pct=%0d is outside 1 to 100", ready_pct));
        ready_pct = 100;
      end
    end
    if ($value$plusargs("sink_seed=%d", seed) && seed != 0) random_state = seed;
    m_axis_tready = 1'b0;
    burst_valid = 1'b0;
    burst_tid = '0;
    burst_tuser = '0;
    burst_beats = 0;
    for (int i = 0; i < MAX_BEATS; i++) begin
      burst_data[i] = '0;
      burst_keep[i] = '0;
    end
  end

  function automatic void note_error(string text);
    if (error_count == 0) first_error = text;
    error_count++;
  endfunction

  function automatic int unsigned next_random();
    int unsigned x = random_state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    random_state = x;
    return x;
  endfunction

  function automatic string beat_text(logic [63:0] data, logic [7:0] keep, logic last,
                                      logic [2:0] tid, logic [1:0] tuser);
    return $sformatf("tdata 0x%016h tkeep 0x%02h tlast %0d tid %0d tuser %0d", data, keep, last,
                     tid, tuser);
  endfunction

  // Backpressure, with the random sequence kept running through a hold
  always @(posedge clk) begin
    bit ready;
    ready = (next_random() % 100) < ready_pct;
    if (hold_cycles > 0) begin
      hold_cycles--;
      ready = 0;
    end
    m_axis_tready <= ready;
  end

  // Hold TREADY low for the next count cycles
  function automatic void hold(int count);
    hold_cycles = count;
  endfunction

  // Protocol checks and burst assembly
  always @(posedge clk) begin
    burst_valid <= 1'b0;

    if (!rst_n) begin
      open = 0;
      open_beats = 0;
      stalled = 0;
    end else begin
      if (stalled) begin
        if (!m_axis_tvalid)
          note_error($sformatf(
                     "m_axis_tvalid dropped before TREADY (held %s)",
                     beat_text(
                         stalled_tdata, stalled_tkeep, stalled_tlast, stalled_tid, stalled_tuser
                     )
                     ));
        else if (m_axis_tdata !== stalled_tdata || m_axis_tkeep !== stalled_tkeep ||
                 m_axis_tlast !== stalled_tlast || m_axis_tid !== stalled_tid ||
                 m_axis_tuser !== stalled_tuser)
          note_error($sformatf(
                     "m_axis beat changed while stalled: %s became %s",
                     beat_text(
                         stalled_tdata, stalled_tkeep, stalled_tlast, stalled_tid, stalled_tuser
                     ),
                     beat_text(
                         m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tuser
                     )
                     ));
      end

      stalled = m_axis_tvalid && !m_axis_tready;
      stalled_tdata = m_axis_tdata;
      stalled_tkeep = m_axis_tkeep;
      stalled_tlast = m_axis_tlast;
      stalled_tid = m_axis_tid;
      stalled_tuser = m_axis_tuser;

      if (m_axis_tvalid && m_axis_tready) begin
        beat_count++;
        if (open && (m_axis_tid !== open_tid || m_axis_tuser !== open_tuser))
          note_error($sformatf(
                     "interleaved: tid %0d tuser %0d beat inside open burst of tid %0d tuser %0d",
                     m_axis_tid,
                     m_axis_tuser,
                     open_tid,
                     open_tuser
                     ));
        if (!open) begin
          open = 1;
          open_tid = m_axis_tid;
          open_tuser = m_axis_tuser;
          open_beats = 0;
        end

        if (open_beats == MAX_BEATS) begin
          note_error(
              $sformatf(
              "burst of tid %0d tuser %0d longer than %0d beats", open_tid, open_tuser, MAX_BEATS));
        end else begin
          open_data[open_beats] = m_axis_tdata;
          open_keep[open_beats] = m_axis_tkeep;
          open_beats++;
        end

        if (m_axis_tlast) begin
          burst_valid <= 1'b1;
          burst_tid   <= open_tid;
          burst_tuser <= open_tuser;
          burst_beats <= open_beats;
          burst_data  <= open_data;
          burst_keep  <= open_keep;
          burst_count++;
          open = 0;
        end
      end
    end
  end

endmodule
/* verilator lint_on PROCASSINIT */
/* verilator lint_on BLKSEQ */

// Block invariants across units: ring reads stay inside the ring, ready jobs
// start within the start bound, chains meet their bounds, and every accepted
// sample of a live channel is written once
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
    input logic [             NUM_CHANNELS-1:0] ch_live,
    input logic [             NUM_CHANNELS-1:0] ch_cancel,
    input logic [`VRX_INDEX_W*NUM_CHANNELS-1:0] write_count,
    input logic                                 job_valid,
    input logic                                 job_ready,
    input logic [               `VRX_JOB_W-1:0] job_desc,
    input logic                                 job_pair,
    input logic [               `VRX_JOB_W-1:0] job_second,
    input logic [                         15:0] cfg_tick_cycles,
    input logic                                 m_axis_tvalid,
    input logic                                 m_axis_tready,
    input logic                                 of_res_valid,
    input logic                                 of_res_done,
    input logic [               `VRX_JOB_W-1:0] res_desc,
    input logic                                 abort_valid,
    input logic                                 abort_ready,
    input logic [                          2:0] abort_ch,
    input logic                                 abort_first_done,
    input logic                                 pk_valid,
    input logic                                 pk_ready,
    input logic [                `VRX_PK_W-1:0] pk_record,
    input logic                                 of_valid,
    input logic                                 of_ready,
    input logic [                `VRX_OF_W-1:0] of_record,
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
  localparam longint T_CSS = 2 * L_MAX * (MAX_SF + 2) + 24 * MAX_SF + 135 + (4 * L_MAX + 6) / 7;
  localparam longint T_OFDM = 2 * 256 * 9 + 24 * 8 + 64 + (4 * 256 + 6) / 7 + 32 * 256;
  localparam longint T_MAX = (T_CSS > T_OFDM) ? T_CSS : T_OFDM;
  // Demand bound R of the specification at eight channels, in samples
  localparam longint R_DEMAND = (MAX_SF >= 12) ? 100 : (MAX_SF == 11) ? 48 :
      (MAX_SF == 10) ? 24 : 14;
  localparam longint RECORD_CYCLES = 2048;
  localparam logic [15:0] NOMINAL_TICK = 16'd1200;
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
  // Each channel keeps a first and a second window. The second of a pair is
  // counted from its own readiness, also while the first runs.
  genvar gc;
  generate
    for (gc = 0; gc < NC; gc++) begin : g_start
      logic          queued      [2];
      logic   [31:0] start       [2];
      longint        length      [2];
      logic   [ 1:0] rate        [2];
      logic   [ 7:0] reserve     [2];
      longint        waited      [2];
      longint        distance    [2];
      logic          waiting     [2];
      logic          run_second;
      longint        bound;

      assign bound = 2 * NC * T_MAX << rate[0];
      for (genvar w = 0; w < 2; w++) begin : g_window
        assign distance[w] = index_distance(count_of(gc), start[w]);
        assign waiting[w] = queued[w] && distance[w] >= length[w] &&
            distance[w] < RING_LEN - 1 && {1'b0, reserve[w]} <= sched_credit && !ch_cancel[gc];
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          queued[0] <= 1'b0;
          queued[1] <= 1'b0;
          waited[0] <= 0;
          waited[1] <= 0;
          run_second <= 1'b0;
        end else begin
          if (job_valid && job_ready && job_desc[`VRX_JOB_CH] == gc) begin
            queued[0] <= 1'b1;
            waited[0] <= 0;
            start[0] <= job_desc[`VRX_JOB_START];
            length[0] <= longint'(1) << job_desc[`VRX_JOB_LOG2N];
            rate[0] <= job_desc[`VRX_JOB_RATE];
            reserve[0] <= job_desc[`VRX_JOB_RESERVE];
            queued[1] <= job_pair;
            waited[1] <= 0;
            start[1] <= job_second[`VRX_JOB_START];
            length[1] <= longint'(1) << job_second[`VRX_JOB_LOG2N];
            rate[1] <= job_second[`VRX_JOB_RATE];
            reserve[1] <= job_second[`VRX_JOB_RESERVE];
          end else if (sched_abort_set[gc]) begin
            queued[0] <= 1'b0;
            queued[1] <= 1'b0;
            waited[0] <= 0;
            waited[1] <= 0;
          end else begin
            if (disp_valid && disp_ready && disp_desc[`VRX_JOB_CH] == gc) begin
              run_second <= !queued[0];
              if (queued[0]) begin
                queued[0] <= 1'b0;
                waited[0] <= 0;
              end else begin
                queued[1] <= 1'b0;
                waited[1] <= 0;
              end
            end else if (sched_preempt && running && run_ch == gc) begin
              queued[run_second] <= 1'b1;
              waited[run_second] <= 0;
            end
            for (int w = 0; w < 2; w++) if (waiting[w]) waited[w] <= waited[w] + 1;
          end
        end
      end

      a_start_bound :
      assert property (waited[0] <= bound);
      a_start_bound_second :
      assert property (waited[1] <= (2 * NC * T_MAX << rate[1]));
    end
  endgenerate

  // (b2) Chains -----------------------------------------------------------------
  // At the nominal tick and input rate and with a sink that has never held the
  // output, every
  // window is offered (written and its data in) at least R samples before its
  // deadline, the overwrite point less the lead G of the first training pair.
  // One assertion per chain of a packet.
  logic sink_held;
  always_ff @(posedge clk) begin
    if (!rst_n) sink_held <= 1'b0;
    else if (m_axis_tvalid && !m_axis_tready) sink_held <= 1'b1;
  end

  // The bounds assume samples at their nominal rate. A testbench that feeds a
  // channel faster, on average since its enable, turns the chain checks off.
  logic [NC-1:0] fed_fast;
  generate
    for (gc = 0; gc < NC; gc++) begin : g_rate
      longint      since_on;
      logic [31:0] first_count;
      logic [ 1:0] rate_seen;
      longint      samples;

      assign samples = index_distance(count_of(gc), first_count);

      always_ff @(posedge clk) begin
        if (!rst_n || !ch_active[gc]) begin
          since_on <= 0;
          first_count <= count_of(gc);
          rate_seen <= 2'd0;
        end else begin
          since_on <= since_on + 1;
          if (job_valid && job_ready && job_desc[`VRX_JOB_CH] == gc)
            rate_seen <= job_desc[`VRX_JOB_RATE];
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) fed_fast[gc] <= 1'b0;
        else if (ch_active[gc] && since_on + 24000 < ((samples * 1188) << rate_seen))
          fed_fast[gc] <= 1'b1;
      end
    end
  endgenerate

  function automatic longint lead_of(logic [`VRX_JOB_W-1:0] d);
    logic [15:0] aux;
    aux = d[`VRX_JOB_AUX];
    if (d[`VRX_JOB_TYPE] != `VRX_TYPE_TRAINING || aux[`VRX_AUX_TRAIN_INDEX] > 2'd1) return 0;
    return RING_LEN / 8 + ((aux[`VRX_AUX_TRAIN_INDEX] == 2'd1) ?
        9 * (longint'(1) << d[`VRX_JOB_LOG2N]) / 8 : 0);
  endfunction

  generate
    for (gc = 0; gc < NC; gc++) begin : g_chain
      logic   [`VRX_JOB_W-1:0] window      [2];
      logic                    unchecked   [2];
      logic                    offered     [2];
      longint                  slack       [2];
      logic   [           2:0] kind        [2];
      logic                    nominal;

      assign nominal = cfg_tick_cycles == NOMINAL_TICK && !sink_held && fed_fast == '0;
      for (genvar w = 0; w < 2; w++) begin : g_window
        longint distance;
        assign distance = index_distance(count_of(gc), window[w][`VRX_JOB_START]);
        assign offered[w] = unchecked[w] && ch_active[gc] && !ch_cancel[gc] &&
            distance >= (longint'(1) << window[w][`VRX_JOB_LOG2N]);
        assign slack[w] = (RING_LEN - lead_of(window[w]) - distance) << window[w][`VRX_JOB_RATE];
        assign kind[w] = window[w][`VRX_JOB_TYPE];

        a_chain_search :
        assert property (offered[w] && nominal && kind[w] == `VRX_TYPE_SEARCH |->
            slack[w] >= R_DEMAND);
        a_chain_sync :
        assert property (offered[w] && nominal && kind[w] == `VRX_TYPE_SYNC |->
            slack[w] >= R_DEMAND);
        a_chain_header :
        assert property (offered[w] && nominal && kind[w] == `VRX_TYPE_HEADER |->
            slack[w] >= R_DEMAND);
        a_chain_training :
        assert property (offered[w] && nominal && kind[w] == `VRX_TYPE_TRAINING |->
            slack[w] >= R_DEMAND);
        a_chain_payload :
        assert property (offered[w] && nominal && kind[w] == `VRX_TYPE_PAYLOAD |->
            slack[w] >= R_DEMAND);
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          unchecked[0] <= 1'b0;
          unchecked[1] <= 1'b0;
        end else if (job_valid && job_ready && job_desc[`VRX_JOB_CH] == gc) begin
          window[0] <= job_desc;
          window[1] <= job_second;
          unchecked[0] <= 1'b1;
          unchecked[1] <= job_pair;
        end else begin
          for (int w = 0; w < 2; w++) if (offered[w] || !ch_active[gc]) unchecked[w] <= 1'b0;
        end
      end
    end
  endgenerate

  // (b3) Record latency P and the OFDM hand-off -----------------------------------
  // A channel whose last job of a link ends, by its end or its abort record,
  // has its next job written within P cycles while it stays active. An abort
  // record marked FIRST_DONE that comes before the record of the pair's first
  // window is held, so P then counts from that record, and the hold itself
  // ends within P of the abort record.
  generate
    for (gc = 0; gc < NC; gc++) begin : g_record
      logic [1:0] outstanding;
      logic       timing;
      longint     elapsed;
      logic       ends_one;
      logic       first_owed;
      logic       held;
      longint     held_cycles;
      logic       record_take;

      assign ends_one = running && run_ch == gc && fft_done;
      assign record_take = (pk_valid && pk_ready && pk_record[`VRX_PK_CH] == gc) ||
          (of_valid && of_ready && of_record[`VRX_OF_CH] == gc);

      // The first record of a pair is owed from the pair's write to its take
      always_ff @(posedge clk) begin
        if (!rst_n || !ch_active[gc]) begin
          first_owed <= 1'b0;
          held <= 1'b0;
          held_cycles <= 0;
        end else if (job_valid && job_ready && job_desc[`VRX_JOB_CH] == gc) begin
          first_owed <= job_pair;
          held <= 1'b0;
        end else if (record_take) begin
          first_owed <= 1'b0;
          held <= 1'b0;
        end else if (abort_valid && abort_ready && abort_ch == gc) begin
          held <= first_owed && abort_first_done;
          held_cycles <= 0;
        end else if (held) begin
          held_cycles <= held_cycles + 1;
        end
      end

      a_held_abort_bound :
      assert property (held_cycles <= RECORD_CYCLES)
      else $error("vrx_top: abort of channel %0d held %0d cycles for its first record", gc,
                  held_cycles);

      always_ff @(posedge clk) begin
        if (!rst_n || !ch_active[gc] || ch_cancel[gc]) begin
          outstanding <= 2'd0;
          timing <= 1'b0;
          elapsed <= 0;
        end else if (job_valid && job_ready && job_desc[`VRX_JOB_CH] == gc) begin
          outstanding <= job_pair ? 2'd2 : 2'd1;
          timing <= 1'b0;
          elapsed <= 0;
        end else if (abort_valid && abort_ready && abort_ch == gc) begin
          outstanding <= 2'd0;
          timing <= !(first_owed && abort_first_done);
          elapsed <= 0;
        end else if (held && record_take) begin
          timing <= 1'b1;
          elapsed <= 0;
        end else if (ends_one && outstanding != 2'd0) begin
          outstanding <= outstanding - 2'd1;
          timing <= outstanding == 2'd1;
          elapsed <= 0;
        end else if (timing) begin
          elapsed <= elapsed + 1;
        end
      end

      a_record_latency :
      assert property (elapsed <= RECORD_CYCLES);
    end
  endgenerate

  logic   handoff;
  longint handoff_cycles;
  longint handoff_bound;
  always_ff @(posedge clk) begin
    logic [15:0] handoff_aux;
    if (!rst_n) begin
      handoff <= 1'b0;
      handoff_cycles <= 0;
    end else if (of_res_done) begin
      handoff <= 1'b0;
    end else if (of_res_valid && !handoff) begin
      handoff <= 1'b1;
      handoff_cycles <= 1;
      handoff_aux = res_desc[`VRX_JOB_AUX];
      handoff_bound <= (handoff_aux[`VRX_AUX_EQ_CAPTURE] ? 36 : 32) *
          (longint'(1) << res_desc[`VRX_JOB_LOG2N]);
    end else if (handoff) begin
      handoff_cycles <= handoff_cycles + 1;
    end
  end

  a_ofdm_handoff :
  assert property (handoff |-> handoff_cycles <= handoff_bound);

  // (c) Every accepted sample of a live channel is written once --------------
  // Each channel keeps the acceptance cycles of its live samples in flight until
  // it turns inactive. A +1 step of W retires the oldest one, and any other
  // change of W is an extra write, except the jump to INDEX_START in the cycle
  // after the channel turns active. That jump retires nothing, because a sample
  // taken in the first active cycle is written later, at INDEX_START.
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
      logic          was_active;
      logic          restarted;
      logic          extra_write;
      logic          late_write;
      longint        oldest_age;

      assign accepted = s_axis_tvalid && s_axis_tready && s_axis_tuser == gc && ch_live[gc];
      assign stepped = count_of(gc) != last_count;
      assign plus_one = index_distance(count_of(gc), last_count) == 1;
      assign oldest_age = (accepted_at.size() == 0) ? 0 : cycle - accepted_at[0];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          was_active <= 1'b0;
          restarted  <= 1'b0;
        end else begin
          was_active <= ch_active[gc];
          restarted  <= ch_active[gc] && !was_active;
        end
      end

      always_ff @(posedge clk) begin
        last_count  <= count_of(gc);
        extra_write <= 1'b0;
        late_write  <= 1'b0;
        if (!rst_n || !ch_active[gc]) begin
          accepted_at.delete();
        end else begin
          if (stepped && !restarted) begin
            if (!plus_one || accepted_at.size() == 0) extra_write <= 1'b1;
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

// Unit testbench of vrx_sched with a model FFT and a reference EDF model
`timescale 1ns / 1ps
`include "vrx_defs.vh"

module tb_sched;

  localparam int NC = 8;
  localparam int MAX_SF = 8;
  localparam int RING_LOG2 = (MAX_SF > 9) ? MAX_SF : 9;
  localparam int RL = 3 << (RING_LOG2 - 1);
  localparam logic [31:0] INDEX_MOD = `VRX_INDEX_MOD;
  localparam int K = 12;
  localparam int K_ABORT = 200;

  localparam int M_EMPTY = 0;
  localparam int M_WAIT = 1;
  localparam int M_RUN = 2;
  localparam int M_GONE = 3;

  localparam int PH_LOAD = 1;
  localparam int PH_XFORM = 2;
  localparam int PH_READOUT = 3;

  localparam int F_IDLE = 0;
  localparam int F_LOAD = 1;
  localparam int F_XFORM = 2;
  localparam int F_READ = 3;
  localparam int F_RECOVER = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // DUT ports
  logic job_valid = 1'b0;
  logic job_ready;
  logic [`VRX_JOB_W-1:0] job_desc = '0;
  logic job_pair = 1'b0;
  logic [`VRX_JOB_W-1:0] job_second = '0;
  logic [NC-1:0] ch_active = '1;
  logic [NC-1:0] ch_cancel = '0;
  logic [32*NC-1:0] write_count;
  int tick_period = 64;
  logic [15:0] cfg_tick_cycles = 16'd64;
  logic disp_valid;
  logic disp_ready;
  logic [`VRX_JOB_W-1:0] disp_desc;
  logic fft_abort;
  logic fft_load_done = 1'b0;
  logic fft_xform_done = 1'b0;
  logic fft_done = 1'b0;
  logic abort_valid;
  logic abort_ready = 1'b1;
  logic [2:0] abort_ch;
  logic abort_gen;
  logic [1:0] abort_cause;
  logic abort_first_done;
  logic fifo_pop = 1'b0;
  logic credit_release_valid = 1'b0;
  logic [7:0] credit_release_count = '0;
  logic [NC-1:0] ev_search_skip;
  logic [NC-1:0] ev_overflow;
  logic fft_owned;

  logic [31:0] wc[NC];

  always #1 clk = ~clk;

  genvar gc;
  generate
    for (gc = 0; gc < NC; gc++) begin : g_wc
      assign write_count[gc*32+:32] = wc[gc];
    end
  endgenerate

  vrx_sched #(
      .NUM_CHANNELS(NC),
      .MAX_SF(MAX_SF)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_desc(job_desc),
      .job_pair(job_pair),
      .job_second(job_second),
      .ch_active(ch_active),
      .ch_cancel(ch_cancel),
      .write_count(write_count),
      .cfg_tick_cycles(cfg_tick_cycles),
      .disp_valid(disp_valid),
      .disp_ready(disp_ready),
      .disp_desc(disp_desc),
      .fft_abort(fft_abort),
      .fft_load_done(fft_load_done),
      .fft_xform_done(fft_xform_done),
      .fft_done(fft_done),
      .abort_valid(abort_valid),
      .abort_ready(abort_ready),
      .abort_ch(abort_ch),
      .abort_gen(abort_gen),
      .abort_cause(abort_cause),
      .abort_first_done(abort_first_done),
      .fifo_pop(fifo_pop),
      .credit_release_valid(credit_release_valid),
      .credit_release_count(credit_release_count),
      .ev_search_skip(ev_search_skip),
      .ev_overflow(ev_overflow),
      .fft_owned(fft_owned)
  );

  // ---------------------------------------------------------------------------
  // Model FFT
  int fft_load_delay = 40;
  int fft_xform_delay = 60;
  int fft_read_delay = 30;
  int fft_recover = 3;
  bit fft_block = 1'b0;
  int f_state = F_IDLE;
  int f_count = 0;

  assign disp_ready = (f_state == F_IDLE) && !fft_block;

  always @(posedge clk) begin
    fft_load_done <= 1'b0;
    fft_xform_done <= 1'b0;
    fft_done <= 1'b0;
    if (!rst_n) begin
      f_state <= F_IDLE;
    end else if (fft_abort) begin
      f_state <= F_RECOVER;
      f_count <= fft_recover;
    end else begin
      case (f_state)
        F_IDLE:
        if (disp_valid && disp_ready) begin
          f_state <= F_LOAD;
          f_count <= fft_load_delay;
        end
        F_LOAD:
        if (f_count == 0) begin
          fft_load_done <= 1'b1;
          f_state <= F_XFORM;
          f_count <= fft_xform_delay;
        end else f_count <= f_count - 1;
        F_XFORM:
        if (f_count == 0) begin
          fft_xform_done <= 1'b1;
          f_state <= F_READ;
          f_count <= fft_read_delay;
        end else f_count <= f_count - 1;
        F_READ:
        if (f_count == 0) begin
          fft_done <= 1'b1;
          f_state <= F_IDLE;
        end else f_count <= f_count - 1;
        default:
        if (f_count == 0) f_state <= F_IDLE;
        else f_count <= f_count - 1;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  int now = 0;
  int m_tick = 0;
  int m_phase = 0;
  int m_credits = 256;
  int errors = 0;
  int owed = 0;

  int m_state[NC];
  logic [`VRX_JOB_W-1:0] m_desc[NC];
  bit m_ready[NC];
  int m_deadline[NC];
  bit m_preempted[NC];
  int m_elig_age[NC];
  int m_last_elig[NC];
  bit m_doomed[NC];
  int m_doom_time[NC];
  bit [3:0] m_causes[NC];
  int m_gone_time[NC];
  int m_doom_low[NC];
  int m_gone_low[NC];

  // Second window of a pair, held until the first has finished. A lost one
  // waits for its abort record until the first has left the FFT.
  bit s_valid[NC];
  logic [`VRX_JOB_W-1:0] s_desc[NC];
  bit s_ready[NC];
  int s_deadline[NC];
  bit s_lost[NC];
  bit [3:0] s_causes[NC];
  int n_second_disp = 0;
  int n_second_lost = 0;

  int run_ch = -1;
  int run_phase = 0;
  int run_deadline = 0;
  bit run_preempted = 0;
  int run_bad_age = 0;
  int idle_age = 0;
  int preempt_age = 0;

  // Snapshot of the previous cycle for the registered fft_abort
  bit snap_abort_ok = 0;
  bit snap_preempt_ok = 0;
  int snap_run_ch = -1;
  bit [3:0] snap_causes = 0;

  // Logs for directed checks
  int log_disp[$];
  int log_abort_ch[$];
  int log_abort_cause[$];
  int log_abort_gen[$];
  int log_abort_done[$];
  int n_ready_low = 0;
  int n_stall_owed = 0;
  bit hold_prev = 0;
  logic [6:0] hold_record;
  int n_fft_abort = 0;
  int n_preempt = 0;
  int ev_ovf_count[NC];
  int ev_skip_count[NC];
  int rec_ovf_count[NC];
  int rec_skip_count[NC];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR t=%0d: %s", now, msg);
  endfunction

  // Signed distance W - S modulo INDEX_MOD
  function automatic longint distance(logic [31:0] w, logic [31:0] s);
    longint d;
    d = longint'(w) - longint'(s);
    if (d < 0) d += longint'(INDEX_MOD);
    if (d >= longint'(INDEX_MOD) / 2) d -= longint'(INDEX_MOD);
    return d;
  endfunction

  // a before b, modulo 2^16
  function automatic bit earlier(int a, int b);
    logic [15:0] diff;
    diff = 16'(a - b);
    return diff[15];
  endfunction

  function automatic int f_len(logic [`VRX_JOB_W-1:0] d);
    return 1 << d[`VRX_JOB_LOG2N];
  endfunction

  function automatic int f_type(logic [`VRX_JOB_W-1:0] d);
    return int'(d[`VRX_JOB_TYPE]);
  endfunction

  function automatic int f_reserve(logic [`VRX_JOB_W-1:0] d);
    return int'(d[`VRX_JOB_RESERVE]);
  endfunction

  function automatic bit is_hp(logic [`VRX_JOB_W-1:0] d);
    return f_type(d) == 2 || f_type(d) == 4;
  endfunction

  function automatic bit cancelled(int c);
    return ch_cancel[c] || !ch_active[c];
  endfunction

  function automatic bit eligible(int c);
    longint d;
    d = distance(wc[c], m_desc[c][`VRX_JOB_START]);
    return m_state[c] == M_WAIT && !m_doomed[c] && m_ready[c] && d <= RL - 2 &&
        f_reserve(m_desc[c]) <= m_credits && !cancelled(c);
  endfunction

  function automatic bit recently_eligible(int c);
    return m_state[c] == M_WAIT && (now - m_last_elig[c]) <= K;
  endfunction

  bit m_second[NC];

  // Deadline lead of the first training pair, RING_LEN/8 for TRAIN_INDEX 0 and
  // RING_LEN/8 + 9M/8 for TRAIN_INDEX 1
  function automatic int lead_of(logic [`VRX_JOB_W-1:0] d);
    int index;
    if (f_type(d) != 3) return 0;
    index = int'(d[`VRX_JOB_AUX] >> 4) & 3;
    if (index == 0) return RL / 8;
    if (index == 1) return RL / 8 + 9 * f_len(d) / 8;
    return 0;
  endfunction

  function automatic int deadline_of(logic [`VRX_JOB_W-1:0] d, longint distance_now);
    longint left;
    left = longint'(RL - lead_of(d)) - distance_now;
    if (left < 0) left = 0;
    return (m_tick + int'(left << d[`VRX_JOB_RATE])) & 16'hffff;
  endfunction

  // The first window of a pair has finished: the second becomes the channel's
  // job, or its abort record is due
  function automatic void promote(int c);
    if (s_valid[c]) begin
      m_state[c] = M_WAIT;
      m_desc[c] = s_desc[c];
      m_second[c] = 1;
      m_ready[c] = s_ready[c];
      m_deadline[c] = s_deadline[c];
      m_preempted[c] = 0;
      m_elig_age[c] = 0;
      m_last_elig[c] = -1000;
      m_doomed[c] = 0;
      m_causes[c] = 0;
      s_valid[c] = 0;
    end else if (s_lost[c]) begin
      m_state[c] = M_GONE;
      m_desc[c] = s_desc[c];
      m_second[c] = 1;
      m_gone_time[c] = now;
      m_gone_low[c] = n_ready_low;
      m_causes[c] = s_causes[c];
      s_lost[c] = 0;
    end
  endfunction

  task automatic model_reset();
    for (int c = 0; c < NC; c++) begin
      m_state[c] = M_EMPTY;
      m_ready[c] = 0;
      m_preempted[c] = 0;
      m_elig_age[c] = 0;
      m_last_elig[c] = -1000;
      m_doomed[c] = 0;
      m_causes[c] = 0;
      s_valid[c] = 0;
      s_lost[c] = 0;
      s_causes[c] = 0;
      m_second[c] = 0;
    end
    m_credits = 256;
    m_tick = 0;
    m_phase = 0;
    run_ch = -1;
    run_bad_age = 0;
    idle_age = 0;
    preempt_age = 0;
    snap_abort_ok = 0;
    snap_preempt_ok = 0;
    hold_prev = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      now++;

      // Job handshake, checked against the slot state at the start of the cycle
      if (job_valid) begin
        int c;
        bit expect_ready;
        c = int'(job_desc[`VRX_JOB_CH]);
        expect_ready = m_state[c] == M_EMPTY && !cancelled(c);
        if (job_ready !== expect_ready)
          fail($sformatf("job_ready %0b for ch %0d, model %0b", job_ready, c, expect_ready));
      end

      // Registered fft_abort refers to the previous cycle
      if (fft_abort) begin
        n_fft_abort++;
        if (snap_run_ch < 0 || run_ch != snap_run_ch) begin
          fail("fft_abort without a running job");
        end else if (snap_abort_ok) begin
          m_state[run_ch] = M_GONE;
          m_gone_time[run_ch] = now;
          m_gone_low[run_ch] = n_ready_low;
          m_causes[run_ch] = snap_causes;
          m_credits += f_reserve(m_desc[run_ch]);
          s_valid[run_ch] = 0;
          s_lost[run_ch] = 0;
          run_ch = -1;
        end else if (snap_preempt_ok) begin
          n_preempt++;
          m_state[run_ch] = M_WAIT;
          m_preempted[run_ch] = 1;
          m_elig_age[run_ch] = 0;
          m_credits += f_reserve(m_desc[run_ch]);
          run_ch = -1;
        end else begin
          fail($sformatf("unexplained fft_abort of ch %0d", run_ch));
          run_ch = -1;
        end
      end else if (run_ch >= 0) begin
        // Only a job past its load can put beats into the output
        if (fft_load_done && run_phase == PH_LOAD) begin
          run_phase = PH_XFORM;
          owed += f_reserve(m_desc[run_ch]);
        end
        if (fft_xform_done && run_phase == PH_XFORM) run_phase = PH_READOUT;
        if (fft_done && run_phase == PH_READOUT) begin
          m_state[run_ch] = M_EMPTY;
          promote(run_ch);
          run_ch = -1;
        end
      end

      // Dispatch
      if (disp_valid && disp_ready) begin
        int c;
        c = int'(disp_desc[`VRX_JOB_CH]);
        log_disp.push_back(c);
        if (run_ch >= 0) fail($sformatf("dispatch of ch %0d while ch %0d runs", c, run_ch));
        if (m_state[c] != M_WAIT) fail($sformatf("dispatch of ch %0d without a queued job", c));
        else if (disp_desc !== m_desc[c]) fail($sformatf("dispatched descriptor of ch %0d differs", c));
        else begin
          if (!recently_eligible(c) && !(m_doomed[c] && now - m_doom_time[c] <= K))
            fail($sformatf("ch %0d dispatched while not eligible", c));
          if (f_reserve(m_desc[c]) > m_credits)
            fail($sformatf("ch %0d dispatched with %0d credits for %0d", c, m_credits,
                           f_reserve(m_desc[c])));
          for (int j = 0; j < NC; j++) begin
            if (j != c && m_elig_age[j] >= K && m_ready[c]) begin
              if (earlier(m_deadline[j], m_deadline[c]) ||
                  (m_deadline[j] == m_deadline[c] && j < c))
                fail($sformatf("EDF: ch %0d (dl %0d) dispatched before ch %0d (dl %0d)", c,
                               m_deadline[c], j, m_deadline[j]));
            end
          end
          if (m_second[c]) n_second_disp++;
          m_state[c] = M_RUN;
          m_doomed[c] = 0;
          m_causes[c] = 0;
          m_credits -= f_reserve(m_desc[c]);
          run_ch = c;
          run_phase = PH_LOAD;
          run_deadline = m_deadline[c];
          run_preempted = m_preempted[c];
          run_bad_age = 0;
        end
      end

      // A record not taken stays as it is
      if (hold_prev && (!abort_valid ||
                        {abort_ch, abort_gen, abort_cause, abort_first_done} !== hold_record))
        fail($sformatf("abort record ch %0d gen %0d cause %0d changed while held", hold_record[6:4],
                       hold_record[3], hold_record[2:1]));
      hold_prev = abort_valid && !abort_ready;
      if (!abort_ready) n_ready_low++;
      hold_record = {abort_ch, abort_gen, abort_cause, abort_first_done};

      // Held record with another abort due
      if (abort_valid && !abort_ready) begin
        bit owed_other;
        owed_other = 0;
        for (int c = 0; c < NC; c++) begin
          if (c != int'(abort_ch) && (m_state[c] == M_GONE ||
              (m_state[c] == M_WAIT && m_doomed[c] && now - m_doom_time[c] >= 8)))
            owed_other = 1;
        end
        if (owed_other) n_stall_owed++;
      end

      // Abort records
      if (abort_valid && abort_ready) begin
        int c;
        c = int'(abort_ch);
        log_abort_ch.push_back(c);
        log_abort_cause.push_back(int'(abort_cause));
        log_abort_gen.push_back(int'(abort_gen));
        log_abort_done.push_back(int'(abort_first_done));
        if (!(m_state[c] == M_GONE || (m_state[c] == M_WAIT && m_doomed[c]))) begin
          fail($sformatf("unexpected abort record for ch %0d cause %0d", c, abort_cause));
        end else begin
          if (!m_causes[c][abort_cause])
            fail($sformatf("abort cause %0d for ch %0d, allowed %b", abort_cause, c, m_causes[c]));
          if (abort_gen !== m_desc[c][`VRX_JOB_GEN]) fail($sformatf("abort gen of ch %0d", c));
          // Marked exactly when the first window of a pair finished, so that
          // its record can still be on its way
          if (abort_first_done !== m_second[c])
            fail($sformatf("abort record of ch %0d with first_done %0b, model %0b", c,
                           abort_first_done, m_second[c]));
          if (abort_cause == `VRX_ABORT_OVERWRITE) rec_ovf_count[c]++;
          if (f_type(m_desc[c]) == 0 && abort_cause == `VRX_ABORT_OVERWRITE) rec_skip_count[c]++;
          m_state[c] = M_EMPTY;
          m_doomed[c] = 0;
          m_causes[c] = 0;
          s_valid[c] = 0;
          s_lost[c] = 0;
        end
      end

      // New job
      if (job_valid && job_ready) begin
        int c;
        c = int'(job_desc[`VRX_JOB_CH]);
        m_state[c] = M_WAIT;
        m_desc[c] = job_desc;
        m_second[c] = 0;
        s_valid[c] = job_pair;
        s_desc[c] = job_second;
        s_ready[c] = 0;
        s_lost[c] = 0;
        s_causes[c] = 0;
        m_ready[c] = 0;
        m_preempted[c] = 0;
        m_elig_age[c] = 0;
        m_last_elig[c] = -1000;
        m_doomed[c] = 0;
        m_causes[c] = 0;
      end

      // Credits
      if (fifo_pop) m_credits++;
      if (credit_release_valid) m_credits += int'(credit_release_count);

      // Events
      for (int c = 0; c < NC; c++) begin
        if (ev_overflow[c]) ev_ovf_count[c]++;
        if (ev_search_skip[c]) ev_skip_count[c]++;
      end

      // Readiness, doom, eligibility
      for (int c = 0; c < NC; c++) begin
        longint d;
        bit room;
        if (m_state[c] == M_WAIT || m_state[c] == M_RUN || m_state[c] == M_GONE) begin
          d = distance(wc[c], m_desc[c][`VRX_JOB_START]);
          room = f_reserve(m_desc[c]) <= m_credits;
          if (m_state[c] == M_WAIT && !m_ready[c] && d >= f_len(m_desc[c]) && d < RL) begin
            m_ready[c] = 1;
            m_deadline[c] = deadline_of(m_desc[c], d);
          end
          if (m_state[c] == M_WAIT && (cancelled(c) || d >= RL)) begin
            if (!m_doomed[c]) begin
              m_doomed[c] = 1;
              m_doom_time[c] = now;
              m_doom_low[c] = n_ready_low;
            end
          end
          if (m_state[c] == M_WAIT && m_doomed[c]) begin
            if (cancelled(c)) m_causes[c][`VRX_ABORT_CANCEL] = 1;
            if (d >= RL && room) m_causes[c][`VRX_ABORT_OVERWRITE] = 1;
            if (d >= RL && !room) m_causes[c][`VRX_ABORT_OVERRUN] = 1;
          end
          // Cycles with the consumer not ready do not count
          if (m_state[c] == M_WAIT && m_doomed[c] && abort_ready &&
              now - m_doom_time[c] - (n_ready_low - m_doom_low[c]) == K_ABORT + 1)
            fail($sformatf("queued job of ch %0d not aborted", c));
          if (m_state[c] == M_GONE && abort_ready &&
              now - m_gone_time[c] - (n_ready_low - m_gone_low[c]) == K_ABORT + 1)
            fail($sformatf("no abort record for ch %0d", c));
        end
        if (eligible(c)) begin
          m_elig_age[c]++;
          m_last_elig[c] = now;
        end else begin
          m_elig_age[c] = 0;
        end
      end

      // Second windows: own readiness and deadline, and own overwrite guard
      for (int c = 0; c < NC; c++) begin
        if (s_valid[c]) begin
          longint d;
          bit room;
          d = distance(wc[c], s_desc[c][`VRX_JOB_START]);
          room = f_reserve(s_desc[c]) <= m_credits;
          if (!s_ready[c] && d >= f_len(s_desc[c]) && d < RL) begin
            s_ready[c] = 1;
            s_deadline[c] = deadline_of(s_desc[c], d);
          end
          if (cancelled(c) || d >= RL) begin
            s_valid[c] = 0;
            s_lost[c] = 1;
            n_second_lost++;
            if (cancelled(c)) s_causes[c][`VRX_ABORT_CANCEL] = 1;
            if (d >= RL && room) s_causes[c][`VRX_ABORT_OVERWRITE] = 1;
            if (d >= RL && !room) s_causes[c][`VRX_ABORT_OVERRUN] = 1;
            // The first may already have finished in this cycle
            if (m_state[c] == M_EMPTY) promote(c);
          end
        end
      end

      // Timeliness of dispatch, load aborts and preemption
      begin
        bit any_old;
        bit hp_waiting;
        any_old = 0;
        hp_waiting = 0;
        for (int c = 0; c < NC; c++) begin
          if (m_elig_age[c] >= K) any_old = 1;
          if (run_ch >= 0 && c != run_ch && m_elig_age[c] >= K && is_hp(m_desc[c]) &&
              earlier(m_deadline[c], run_deadline))
            hp_waiting = 1;
        end
        if (run_ch < 0 && f_state == F_IDLE && !fft_block && any_old) idle_age++;
        else idle_age = 0;
        if (idle_age > K) begin
          fail("eligible job left waiting while the FFT is idle");
          idle_age = 0;
        end
        if (run_ch >= 0 && run_phase == PH_LOAD &&
            (cancelled(run_ch) || distance(wc[run_ch], m_desc[run_ch][`VRX_JOB_START]) >= RL))
          run_bad_age++;
        else run_bad_age = 0;
        if (run_bad_age > K) begin
          fail($sformatf("running job of ch %0d not aborted in its load", run_ch));
          run_bad_age = 0;
        end
        if (run_ch >= 0 && f_type(m_desc[run_ch]) == 0 && !run_preempted &&
            (run_phase == PH_LOAD || run_phase == PH_XFORM) && hp_waiting)
          preempt_age++;
        else preempt_age = 0;
        if (preempt_age > K) begin
          fail($sformatf("search job of ch %0d not preempted", run_ch));
          preempt_age = 0;
        end
      end

      // Snapshot for the next cycle
      snap_run_ch = run_ch;
      snap_abort_ok = 0;
      snap_preempt_ok = 0;
      if (run_ch >= 0) begin
        snap_abort_ok = run_phase == PH_LOAD && !fft_load_done &&
            (cancelled(run_ch) || distance(wc[run_ch], m_desc[run_ch][`VRX_JOB_START]) >= RL);
        snap_causes = 0;
        if (cancelled(run_ch)) snap_causes[`VRX_ABORT_CANCEL] = 1;
        if (distance(wc[run_ch], m_desc[run_ch][`VRX_JOB_START]) >= RL)
          snap_causes[`VRX_ABORT_OVERWRITE] = 1;
        if (f_type(m_desc[run_ch]) == 0 && !run_preempted &&
            (run_phase == PH_LOAD || (run_phase == PH_XFORM && !fft_xform_done))) begin
          for (int c = 0; c < NC; c++) begin
            if (c != run_ch && is_hp(m_desc[c]) && recently_eligible(c) &&
                earlier(m_deadline[c], run_deadline))
              snap_preempt_ok = 1;
          end
        end
      end

      // Base tick
      if (m_phase >= tick_period - 1) begin
        m_phase = 0;
        m_tick = (m_tick + 1) & 16'hffff;
      end else begin
        m_phase++;
      end
    end
  end

  // Deadlines of the slots against the model once both call a job ready, for
  // the window offered and for a second window still held
  generate
    for (gc = 0; gc < NC; gc++) begin : g_deadline_check
      // The window the channel offers has turned ready in the design
      wire first_waiting = dut.g_slot[gc].u_pair.u_first.state_reg == 2'd1;
      wire first_empty = dut.g_slot[gc].u_pair.u_first.state_reg == 2'd0;
      wire second_waiting = dut.g_slot[gc].u_pair.u_second.state_reg == 2'd1;
      wire offered_ready = first_waiting ? dut.g_slot[gc].u_pair.u_first.ready_reg :
          first_empty && second_waiting && dut.g_slot[gc].u_pair.u_second.ready_reg;

      always @(posedge clk) begin
        if (rst_n && m_state[gc] == M_WAIT && m_ready[gc] && offered_ready &&
            dut.g_slot[gc].u_pair.deadline !== 16'(m_deadline[gc]))
          fail($sformatf("deadline of ch %0d is %0d, model %0d", gc,
                         dut.g_slot[gc].u_pair.deadline, m_deadline[gc]));
        if (rst_n && s_valid[gc] && s_ready[gc] && dut.g_slot[gc].u_pair.u_second.ready_reg &&
            dut.g_slot[gc].u_pair.u_second.state_reg == 2'd1 &&
            dut.g_slot[gc].u_pair.u_second.deadline_reg !== 16'(s_deadline[gc]))
          fail($sformatf("deadline of the second window of ch %0d is %0d, model %0d", gc,
                         dut.g_slot[gc].u_pair.u_second.deadline_reg, s_deadline[gc]));
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  function automatic logic [`VRX_JOB_W-1:0] make_desc(int c, int job_type, int log2n, int rate,
                                                       logic [31:0] start, int reserve);
    logic [`VRX_JOB_W-1:0] d;
    d = '0;
    d[`VRX_JOB_CH] = 3'(c);
    d[`VRX_JOB_GEN] = 1'($urandom);
    d[`VRX_JOB_TYPE] = 3'(job_type);
    d[`VRX_JOB_MODE] = 2'($urandom_range(0, 2));
    d[`VRX_JOB_LOG2N] = 4'(log2n);
    d[`VRX_JOB_RATE] = 2'(rate);
    d[`VRX_JOB_START] = start;
    d[`VRX_JOB_SLOT] = 13'(start % RL);
    d[`VRX_JOB_FREQ] = $urandom;
    d[`VRX_JOB_PHASE] = $urandom;
    d[`VRX_JOB_AUX] = 16'($urandom);
    d[`VRX_JOB_RESERVE] = 8'(reserve);
    return d;
  endfunction

  function automatic logic [31:0] index_add(logic [31:0] a, longint b);
    longint r;
    r = (longint'(a) + b) % longint'(INDEX_MOD);
    if (r < 0) r += longint'(INDEX_MOD);
    return 32'(r);
  endfunction

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Keep W steps and job writes clear of tick edges, so that the model and the
  // design take the same tick for a deadline
  task automatic wait_safe();
    while (m_phase > tick_period - 16) @(posedge clk);
  endtask

  task automatic write_job(logic [`VRX_JOB_W-1:0] d);
    int guard;
    wait_safe();
    job_desc <= d;
    job_valid <= 1'b1;
    @(posedge clk);
    guard = 0;
    while (!job_ready) begin
      @(posedge clk);
      guard++;
      if (guard > 100000) begin
        fail("job write timed out");
        break;
      end
    end
    job_valid <= 1'b0;
    cycles(2);
  endtask

  task automatic set_w(int c, logic [31:0] value);
    wait_safe();
    wc[c] <= value;
    cycles(8);
  endtask

  task automatic step_w(int c, int n);
    for (int i = 0; i < n; i++) begin
      wait_safe();
      wc[c] <= index_add(wc[c], 1);
      cycles(8);
    end
  endtask

  task automatic pop(int n);
    fifo_pop <= 1'b1;
    repeat (n) @(posedge clk);
    fifo_pop <= 1'b0;
    @(posedge clk);
  endtask

  task automatic release_credits(int n);
    credit_release_valid <= 1'b1;
    credit_release_count <= 8'(n);
    @(posedge clk);
    credit_release_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_drained(int limit);
    int t;
    bit busy;
    t = 0;
    do begin
      busy = 0;
      for (int c = 0; c < NC; c++) if (m_state[c] != M_EMPTY) busy = 1;
      if (abort_valid || f_state != F_IDLE) busy = 1;
      if (busy) @(posedge clk);
      t++;
    end while (busy && t < limit);
    if (busy) fail("jobs left after the test");
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    cfg_tick_cycles <= 16'(tick_period);
    job_valid <= 1'b0;
    ch_cancel <= '0;
    ch_active <= '1;
    fifo_pop <= 1'b0;
    credit_release_valid <= 1'b0;
    abort_ready <= 1'b1;
    fft_block <= 1'b0;
    fft_load_delay = 40;
    fft_xform_delay = 60;
    fft_read_delay = 30;
    fft_recover = 3;
    for (int c = 0; c < NC; c++) begin
      wc[c] <= 32'd0;
      ev_ovf_count[c] = 0;
      ev_skip_count[c] = 0;
      rec_ovf_count[c] = 0;
      rec_skip_count[c] = 0;
    end
    log_disp.delete();
    log_abort_ch.delete();
    log_abort_cause.delete();
    log_abort_gen.delete();
    log_abort_done.delete();
    n_ready_low = 0;
    n_stall_owed = 0;
    n_fft_abort = 0;
    n_preempt = 0;
    n_second_disp = 0;
    n_second_lost = 0;
    job_pair <= 1'b0;
    cycles(4);
    rst_n <= 1'b1;
    cycles(2);
  endtask

  task automatic check_events();
    for (int c = 0; c < NC; c++) begin
      if (ev_ovf_count[c] != rec_ovf_count[c])
        fail($sformatf("ch %0d: %0d ev_overflow pulses for %0d OVERWRITE aborts", c,
                       ev_ovf_count[c], rec_ovf_count[c]));
      if (ev_skip_count[c] != rec_skip_count[c])
        fail($sformatf("ch %0d: %0d ev_search_skip pulses for %0d overwritten search jobs", c,
                       ev_skip_count[c], rec_skip_count[c]));
    end
  endtask

  task automatic expect_disp(int expected[$]);
    if (log_disp.size() != expected.size()) begin
      fail($sformatf("dispatch order %p, expected %p", log_disp, expected));
    end else begin
      foreach (expected[i])
      if (log_disp[i] != expected[i]) begin
        fail($sformatf("dispatch order %p, expected %p", log_disp, expected));
        break;
      end
    end
  endtask

  task automatic expect_aborts(int chs[$], int causes[$]);
    if (log_abort_ch.size() != chs.size()) begin
      fail($sformatf("abort records %p/%p, expected %p/%p", log_abort_ch, log_abort_cause, chs,
                     causes));
    end else begin
      foreach (chs[i])
      if (log_abort_ch[i] != chs[i] || log_abort_cause[i] != causes[i]) begin
        fail($sformatf("abort records %p/%p, expected %p/%p", log_abort_ch, log_abort_cause, chs,
                       causes));
        break;
      end
    end
  endtask

  // Expected EDF order from the specification, for jobs that all turn ready at
  // one tick: earliest deadline first, lowest channel on a tie
  function automatic void edf_order(int chs[$], int dl[$], ref int order[$]);
    int left[$];
    order.delete();
    left = chs;
    while (left.size() > 0) begin
      int best;
      best = 0;
      for (int i = 1; i < left.size(); i++) begin
        int a, b;
        a = dl[left[i]];
        b = dl[left[best]];
        if (earlier(a, b) || (a == b && left[i] < left[best])) best = i;
      end
      order.push_back(left[best]);
      left.delete(best);
    end
  endfunction

  `include "sched_tests.svh"

  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  task automatic run_test(string name, int which);
    int errors_before;
    errors_before = errors;
    tick_period = (which == 11) ? 16 : 64;
    do_reset();
    case (which)
      0: test_edf_order();
      1: test_ready_rule();
      2: test_index_wrap();
      3: test_overwrite_queued();
      4: test_overwrite_load();
      5: test_near_overwrite();
      6: test_preempt();
      7: test_no_preempt();
      8: test_credits();
      9: test_overrun();
      10: test_cancel();
      11: test_deadline_wrap();
      12: test_random(1);
      13: test_random(7);
      14: test_abort_stall();
      15: test_abort_storm(3);
      16: test_pair_order();
      17: test_pair_cancel();
      18: test_pair_overwrite();
      19: test_pair_preempt();
      20: test_pair_record_owed();
      21: test_reset_one_cycle();
      default: fail("no such test");
    endcase
    wait_drained(200000);
    check_events();
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  initial begin
    void'($urandom(32'h5eed_0001));
    run_test("edf_order", 0);
    run_test("ready_rule", 1);
    run_test("index_wrap", 2);
    run_test("overwrite_queued", 3);
    run_test("overwrite_load", 4);
    run_test("near_overwrite", 5);
    run_test("preempt", 6);
    run_test("no_preempt", 7);
    run_test("credits", 8);
    run_test("overrun", 9);
    run_test("cancel", 10);
    run_test("deadline_wrap", 11);
    run_test("random_seed1", 12);
    run_test("random_seed7", 13);
    run_test("abort_stall", 14);
    run_test("abort_storm_seed3", 15);
    run_test("pair_order", 16);
    run_test("pair_cancel", 17);
    run_test("pair_overwrite", 18);
    run_test("pair_preempt", 19);
    run_test("pair_record_owed", 20);
    run_test("reset_one_cycle", 21);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vrx_sched unit tests failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2 * 64'd20_000_000);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule

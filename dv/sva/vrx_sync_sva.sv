// Job, record and control burst checks of vrx_sync
`include "vrx_defs.vh"

module vrx_sync_sva #(
    parameter NUM_CHANNELS = 8,
    parameter MAX_SF = 12,
    parameter [31:0] INDEX_START = 32'd0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [  NUM_CHANNELS-1:0] cfg_enable,
    input logic [  NUM_CHANNELS-1:0] ch_active,
    input logic [  NUM_CHANNELS-1:0] ch_pending,
    input logic [  NUM_CHANNELS-1:0] ch_cancel,
    input logic [3*NUM_CHANNELS-1:0] ch_state,
    input logic                      job_valid,
    input logic                      job_ready,
    input logic [    `VRX_JOB_W-1:0] job_desc,
    input logic                      job_pair,
    input logic [    `VRX_JOB_W-1:0] job_second,
    input logic                      abort_valid,
    input logic                      abort_ready,
    input logic [               2:0] abort_ch,
    input logic                      abort_gen,
    input logic                      abort_first_done,
    input logic                      pk_valid,
    input logic                      pk_ready,
    input logic [     `VRX_PK_W-1:0] pk_record,
    input logic                      of_valid,
    input logic                      of_ready,
    input logic [     `VRX_OF_W-1:0] of_record,
    input logic                      credit_release_valid,
    input logic [               7:0] credit_release_count,
    input logic                      m_ctl_valid,
    input logic                      m_ctl_ready,
    input logic [              63:0] m_ctl_data,
    input logic                      m_ctl_last,
    input logic [               2:0] m_ctl_ch,
    input logic [               1:0] m_ctl_type,
    input logic [  NUM_CHANNELS-1:0] ev_detect,
    input logic [  NUM_CHANNELS-1:0] ev_packet,
    input logic [  NUM_CHANNELS-1:0] ev_packet_end,
    input logic [  NUM_CHANNELS-1:0] ev_capture,
    input logic [               3:0] proc_reg,
    input logic                      burst_valid,
    input logic                      burst_ready,
    input logic [               1:0] burst_req_type,
    input logic [               2:0] sel_reg,
    input logic [               2:0] event_reg,
    input logic [               2:0] work_state,
    input logic [               3:0] work_count,
    input logic [               7:0] work_sigma,
    input logic [              13:0] work_level,
    input logic                      work_held,
    input logic [  NUM_CHANNELS-1:0] store_outstanding,
    input logic [  NUM_CHANNELS-1:0] store_held
);

  localparam int NC = NUM_CHANNELS;
  localparam int RING_LOG2 = (MAX_SF > 9) ? MAX_SF : 9;
  localparam longint RING_LEN = 3 << (RING_LOG2 - 1);
  localparam longint INDEX_MOD = 64'hC000_0000;
  localparam int LAST_STEP = 13;
  localparam int ACTIVATION_LIMIT = 256;
  localparam int CHECK_STEP = 2;
  localparam int STORE_STEP = 11;
  localparam int EVENT_OFF = 1;
  localparam int EVENT_SYMBOL = 4;
  localparam int BIN = 1024;
  localparam int HALF_BIN = 512;
  localparam int LEAD_LAST = 28;
  localparam int CENTROID_REACH = 3 * BIN + BIN / 8;
  localparam int DF_STEP_BELOW = 53;
  localparam int DF_STEP_ABOVE = 25;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [2:0] job_ch = job_desc[`VRX_JOB_CH];
  wire job_take = job_valid && job_ready;
  wire pk_take = pk_valid && pk_ready;
  wire of_take = of_valid && of_ready;
  wire abort_take = abort_valid && abort_ready;
  wire ctl_take = m_ctl_valid && m_ctl_ready;

  // Handshakes hold until taken
  a_job_hold :
  assert property (job_valid && !job_ready |=> job_valid && $stable(job_desc));
  a_ctl_hold :
  assert property (m_ctl_valid && !m_ctl_ready |=> m_ctl_valid && $stable(
      {m_ctl_data, m_ctl_last, m_ctl_ch, m_ctl_type}
  ));

  // FRAC is l u plus an estimate within half a bin, with l = 0 or 2 to 28 and
  // u = +1 for an up-dechirp and -1 for a down-dechirp. Search windows keep l = 0.
  // With l = 0 the centroid limit can move the estimate to 1/8 bin beyond a
  // centroid of up to 3 bins.
  wire signed [`VRX_PK_FRAC_W-1:0] pk_frac = pk_record[`VRX_PK_FRAC];
  wire signed [`VRX_PK_FRAC_W:0] pk_lead = (pk_record[`VRX_PK_MODE] == `VRX_MODE_DOWN) ?
      -pk_frac : pk_frac;
  a_frac_legal :
  assert property (pk_valid |-> (pk_lead >= -HALF_BIN && pk_lead <= HALF_BIN) ||
      (pk_record[`VRX_PK_TYPE] != `VRX_TYPE_SEARCH && pk_lead >= -CENTROID_REACH &&
       pk_lead <= CENTROID_REACH) ||
      (pk_record[`VRX_PK_TYPE] != `VRX_TYPE_SEARCH && pk_lead >= 2 * BIN - HALF_BIN &&
       pk_lead <= LEAD_LAST * BIN + HALF_BIN))
  else
    $error(
        "vrx_sync: peak record of type %0d mode %0d with FRAC %0d",
        pk_record[`VRX_PK_TYPE],
        pk_record[`VRX_PK_MODE],
        pk_frac
    );

  // GROUP of a header window is a symbol value below N/4
  wire [`VRX_PK_GROUP_W-1:0] pk_group = pk_record[`VRX_PK_GROUP];
  a_group_range :
  assert property (pk_valid && pk_record[`VRX_PK_TYPE] == `VRX_TYPE_HEADER |->
      (longint'(pk_group) << 2) < (longint'(1) << pk_record[`VRX_PK_LOG2N]))
  else
    $error(
        "vrx_sync: header record of size %0d with GROUP %0d", pk_record[`VRX_PK_LOG2N], pk_group
    );

  // Jobs only for active channels that are not being cancelled
  a_job_channel :
  assert property (job_valid |-> job_ch < NC && ch_active[job_ch] && !ch_cancel[job_ch]);

  // Legal encodings
  a_step_legal :
  assert property (proc_reg <= LAST_STEP);
  a_job_type_legal :
  assert property (job_valid |-> job_desc[`VRX_JOB_TYPE] <= `VRX_TYPE_PAYLOAD &&
      job_desc[`VRX_JOB_MODE] <= `VRX_MODE_DOWN && job_desc[`VRX_JOB_LOG2N] >= 6 &&
      job_desc[`VRX_JOB_LOG2N] <= MAX_SF)
  else
    $error(
        "vrx_sync: job type %0d mode %0d size %0d",
        job_desc[`VRX_JOB_TYPE],
        job_desc[`VRX_JOB_MODE],
        job_desc[`VRX_JOB_LOG2N]
    );
  // A pair is E1 with D1 or a training pair. The order proof of vrx_sched
  // assumes that no SEARCH job is ever written as a pair.
  a_pair_not_search :
  assert property (job_valid && job_pair |-> job_desc[`VRX_JOB_TYPE] != `VRX_TYPE_SEARCH);
  // A pair reserves no output room, so it is never aborted with output overrun
  a_pair_no_reserve :
  assert property (job_valid && job_pair |->
      job_desc[`VRX_JOB_RESERVE] == '0 && job_second[`VRX_JOB_RESERVE] == '0);
  a_credit_release :
  assert property (credit_release_valid |-> credit_release_count == `VRX_PACKET_RESERVE);
  a_events_one_channel :
  assert property ($onehot0(
      ev_detect
  ) && $onehot0(
      ev_packet
  ) && $onehot0(
      ev_packet_end
  ) && $onehot0(
      ev_capture
  ));

  genvar g;
  generate
    for (g = 0; g < NC; g++) begin : g_state
      a_idle_iff_inactive :
      assert property ((ch_state[g*3+:3] == `VRX_STATE_IDLE) == !ch_active[g]);

      // An enable that is not held pending takes effect within 256 cycles
      int enable_wait;
      always @(posedge clk) begin
        if (!rst_n || !cfg_enable[g] || ch_active[g] || ch_pending[g]) enable_wait <= 0;
        else enable_wait <= enable_wait + 1;
      end
      a_activation_bound :
      assert property (enable_wait < ACTIVATION_LIMIT)
      else $error("vrx_sync: channel %0d not active %0d cycles after its enable", g, enable_wait);
    end
  endgenerate

  // The slip count moves by at most one per payload record and never wraps, and
  // the last training record clears it
  logic [7:0] sigma_loaded;
  logic [2:0] state_loaded;
  logic [3:0] count_loaded;
  logic held_loaded;
  always @(posedge clk) begin
    if (proc_reg == CHECK_STEP) begin
      sigma_loaded <= work_sigma;
      state_loaded <= work_state;
      count_loaded <= work_count;
      held_loaded  <= work_held;
    end
  end
  wire [7:0] sigma_change = work_sigma - sigma_loaded;
  wire symbol_store = proc_reg == STORE_STEP && event_reg == EVENT_SYMBOL;
  a_sigma_step :
  assert property (symbol_store && state_loaded == `VRX_STATE_PAYLOAD &&
                   work_state == `VRX_STATE_PAYLOAD |->
                   sigma_change == 8'd0 || sigma_change == 8'd1 || sigma_change == 8'hFF);
  a_sigma_saturate :
  assert property (symbol_store && state_loaded == `VRX_STATE_PAYLOAD &&
                   work_state == `VRX_STATE_PAYLOAD |->
                   !(sigma_loaded == 8'h7F && work_sigma == 8'h80) &&
                   !(sigma_loaded == 8'h80 && work_sigma == 8'h7F));
  a_sigma_start :
  assert property (symbol_store && state_loaded == `VRX_STATE_TRAINING &&
                   work_state == `VRX_STATE_PAYLOAD |-> work_sigma == 8'd0 &&
                   count_loaded == 4'd3);

  // A held first sync-word window. HELD is set only on the first aligned
  // window, which moves to SYNC, and the next record leaves SYNC: to DOWN, to
  // ALIGN with both windows counted as preamble, or to SEARCH. An abort or a
  // disable can leave the flag in SEARCH or IDLE, where it is never read.
  wire context_store = proc_reg == STORE_STEP;
  a_held_state :
  assert property (context_store && work_held |-> work_state == `VRX_STATE_SYNC ||
                   work_state == `VRX_STATE_SEARCH || work_state == `VRX_STATE_IDLE)
  else $error("vrx_sync: HELD stored in state %0d", work_state);
  a_held_first :
  assert property (context_store && work_held && !held_loaded |->
                   state_loaded == `VRX_STATE_ALIGN && count_loaded == 4'd0 &&
                   work_state == `VRX_STATE_SYNC);
  a_held_one_window :
  assert property (context_store && held_loaded && state_loaded == `VRX_STATE_SYNC &&
                   event_reg != EVENT_OFF |-> work_state != `VRX_STATE_SYNC);
  a_held_both_preamble :
  assert property (context_store && held_loaded && state_loaded == `VRX_STATE_SYNC &&
                   work_state == `VRX_STATE_ALIGN |-> work_count == count_loaded + 4'd2);

  // The slip level starts at 0. A record that moves nothing leaves it within
  // the limits of 1280. A slip takes 2048 off a level from 1281 to 1632, and a
  // repeat adds 2048 to one from -1632 to -1281.
  wire signed [13:0] level = work_level;
  a_level_start :
  assert property (symbol_store && state_loaded == `VRX_STATE_TRAINING &&
                   work_state == `VRX_STATE_PAYLOAD |-> level == 14'sd0);
  a_level_slip :
  assert property (symbol_store && state_loaded == `VRX_STATE_PAYLOAD &&
                   work_state == `VRX_STATE_PAYLOAD && sigma_change == 8'd1 |->
                   level > -14'sd768 && level <= -14'sd416);
  a_level_repeat :
  assert property (symbol_store && state_loaded == `VRX_STATE_PAYLOAD &&
                   work_state == `VRX_STATE_PAYLOAD && sigma_change == 8'hFF |->
                   level < 14'sd768 && level >= 14'sd416);
  a_level_still :
  assert property (symbol_store && state_loaded == `VRX_STATE_PAYLOAD &&
                   work_state == `VRX_STATE_PAYLOAD && sigma_change == 8'd0 |->
                   level >= -14'sd1280 && level <= 14'sd1280);

  // Outstanding jobs, window positions and open packets per channel
  logic [NC-1:0] outstanding;
  // The first record of a pair leaves its second window outstanding
  logic [NC-1:0] pair_first;
  // An abort record came before the record of the pair's finished first window
  logic [NC-1:0] record_owed;

  // A pair whose first record is still owed has not retired, so its channel
  // stays active and its generation cannot come back
  for (genvar c = 0; c < NC; c++) begin : g_owed
    a_owed_record_active :
    assert property (record_owed[c] |-> ch_active[c]);
    // The held abort keeps the first job outstanding, or its record would be
    // dropped and the hold would never end
    a_owed_outstanding :
    assert property (record_owed[c] |-> store_outstanding[c]);
    a_held_outstanding :
    assert property (store_held[c] |-> store_outstanding[c] && ch_active[c]);
  end
  logic [NC-1:0] outstanding_gen;
  logic [NC-1:0] seen;
  logic [NC-1:0] open_packet;
  longint last_end[NC];
  longint last_start[NC];
  logic [2:0] last_type[NC];
  logic [1:0] last_mode[NC];
  logic [1:0] last_train[NC];
  logic [NC-1:0] fine_seen;
  int down_count[NC];
  logic in_burst;
  logic [2:0] burst_ch;
  logic [1:0] burst_type;
  int burst_beats;

  function automatic longint window_length(input logic [`VRX_JOB_W-1:0] d);
    return 64'd1 << d[`VRX_JOB_LOG2N];
  endfunction

  function automatic longint behind(input longint from, input longint to);
    longint r;
    r = (from - to) % INDEX_MOD;
    if (r < 0) r += INDEX_MOD;
    if (r >= INDEX_MOD / 2) r -= INDEX_MOD;
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      pair_first <= '0;
      record_owed <= '0;
      outstanding_gen <= '0;
      seen <= '0;
      open_packet <= '0;
      in_burst <= 1'b0;
      burst_beats <= 0;
      fine_seen <= '0;
    end else begin
      logic [2:0] rc;
      logic rg;

      // Retirement of the outstanding job by a record of its generation
      if (abort_take || pk_take || of_take) begin
        rc = abort_take ? abort_ch : pk_take ? pk_record[`VRX_PK_CH] : of_record[`VRX_OF_CH];
        rg = abort_take ? abort_gen : pk_take ? pk_record[`VRX_PK_GEN] : of_record[`VRX_OF_GEN];
        if (rc < NC && outstanding[rc] && outstanding_gen[rc] == rg) begin
          if (abort_take) begin
            a_one_abort :
            assert (!record_owed[rc])
            else $error("vrx_sync: second abort record of a pair on channel %0d", rc);
          end
          if (pair_first[rc] && abort_take && abort_first_done) begin
            record_owed[rc] <= 1'b1;
          end else if (pair_first[rc] && !abort_take) begin
            pair_first[rc]  <= 1'b0;
            record_owed[rc] <= 1'b0;
            if (record_owed[rc]) outstanding[rc] <= 1'b0;
          end else begin
            outstanding[rc] <= 1'b0;
            pair_first[rc]  <= 1'b0;
            record_owed[rc] <= 1'b0;
          end
        end
      end

      // FINE arrives in the record of TRAIN_INDEX 1
      if (of_take && of_record[`VRX_OF_CH] < NC) begin
        logic [15:0] aux;
        aux = of_record[`VRX_OF_AUX];
        if (of_record[`VRX_OF_TYPE] == `VRX_TYPE_TRAINING && aux[`VRX_AUX_TRAIN_INDEX] == 2'd1 &&
            outstanding[of_record[`VRX_OF_CH]] &&
            outstanding_gen[of_record[`VRX_OF_CH]] == of_record[`VRX_OF_GEN])
          fine_seen[of_record[`VRX_OF_CH]] <= 1'b1;
      end

      if (job_take && job_ch < NC) begin
        longint start;
        start = longint'(job_desc[`VRX_JOB_START]);
        a_one_outstanding :
        assert (!outstanding[job_ch])
        else $error("vrx_sync: second job for channel %0d", job_ch);
        a_start_range :
        assert (start < INDEX_MOD && longint'(job_desc[`VRX_JOB_SLOT]) == start % RING_LEN)
        else $error("vrx_sync: job start %h slot %0d", start, job_desc[`VRX_JOB_SLOT]);
        if (!seen[job_ch] || outstanding_gen[job_ch] != job_desc[`VRX_JOB_GEN]) begin
          a_first_window :
          assert (start == longint'(INDEX_START))
          else $error("vrx_sync: first window of a generation at %h", start);
          a_packet_closed :
          assert (!open_packet[job_ch])
          else $error("vrx_sync: channel %0d restarted with a packet open", job_ch);
        end else begin
          a_window_in_ring :
          assert (behind(last_end[job_ch], start) < RING_LEN)
          else
            $error(
                "vrx_sync: window %h lies %0d behind the channel position %h",
                start,
                behind(
                    last_end[job_ch], start
                ),
                last_end[job_ch]
            );
        end
        // E1 and D1 follow the sync word at 3N/4 and N/4. The third down window
        // is E2 at 5N/4 or DF at N - T_c. U' lies within half a bin of the
        // reference bin r, which the first aligned window can move from 0 by
        // -3 to +31 and up to seven more preamble windows by 3 each, so r lies
        // in [-24, 52]. With f_c in [-N/4 - 1/2, N/4 + 1/2], T_c, U' - f_c
        // floored or rounded, lies in [-N/4 - 25, N/4 + 53].
        if (seen[job_ch] && outstanding_gen[job_ch] == job_desc[`VRX_JOB_GEN]) begin
          longint step, n;
          logic down, last_down;
          step = behind(start, last_start[job_ch]);
          n = window_length(job_desc);
          down = job_desc[`VRX_JOB_TYPE] == `VRX_TYPE_SYNC && job_desc[`VRX_JOB_MODE] == `VRX_MODE_DOWN;
          last_down = last_type[job_ch] == `VRX_TYPE_SYNC && last_mode[job_ch] == `VRX_MODE_DOWN;
          if (down) begin
            a_down_step :
            assert (((down_count[job_ch] == 0) ? step == 3 * n / 4 :
                     (down_count[job_ch] == 1) ? step == n / 4 :
                     (step >= 3 * n / 4 - DF_STEP_BELOW && step <= 5 * n / 4 + DF_STEP_ABOVE)) &&
                    down_count[job_ch] < 3 &&
                    (down_count[job_ch] != 0 || (last_type[job_ch] == `VRX_TYPE_SYNC &&
                                                 last_mode[job_ch] == `VRX_MODE_UP)))
            else
              $error(
                  "vrx_sync: down window %0d of channel %0d at %0d after the last window",
                  down_count[job_ch] + 1,
                  job_ch,
                  step
              );
          end
          if (job_desc[`VRX_JOB_TYPE] == `VRX_TYPE_HEADER && last_down) begin
            a_header_after_three :
            assert (down_count[job_ch] == 3)
            else
              $error(
                  "vrx_sync: header after %0d down windows on channel %0d",
                  down_count[job_ch],
                  job_ch
              );
          end
          down_count[job_ch] <= down ? down_count[job_ch] + 1 : 0;

          // OFDM windows: the second training pair goes back 9M/8 to the first
          // window, and payload windows step 9M/8 with at most one sample of slip
          if (job_desc[`VRX_JOB_TYPE] == `VRX_TYPE_TRAINING ||
              job_desc[`VRX_JOB_TYPE] == `VRX_TYPE_PAYLOAD) begin
            logic [15:0] aux;
            logic [1:0] train;
            logic last_training;
            longint symbol;
            aux = job_desc[`VRX_JOB_AUX];
            train = aux[`VRX_AUX_TRAIN_INDEX];
            symbol = 9 * n / 8;
            last_training = last_type[job_ch] == `VRX_TYPE_TRAINING;
            if (job_desc[`VRX_JOB_TYPE] == `VRX_TYPE_TRAINING) begin
              a_training_order :
              assert ((train == 2'd0) ? last_type[job_ch] == `VRX_TYPE_HEADER :
                      (last_training && last_train[job_ch] == train - 2'd1 &&
                       step == ((train == 2'd2) ? -symbol : symbol)))
              else
                $error(
                    "vrx_sync: training job %0d of channel %0d at %0d after job %0d",
                    train,
                    job_ch,
                    step,
                    last_train[job_ch]
                );
              a_second_pair_after_fine :
              assert (train != 2'd2 || fine_seen[job_ch])
              else $error("vrx_sync: training job 2 of channel %0d without a FINE record", job_ch);
            end else if (last_training) begin
              a_payload_after_training :
              assert (last_train[job_ch] == 2'd3 && step == symbol && train == 2'd0)
              else $error("vrx_sync: first payload window of channel %0d at %0d", job_ch, step);
            end else begin
              a_payload_step :
              assert (last_type[job_ch] == `VRX_TYPE_PAYLOAD && step >= symbol - 1 &&
                      step <= symbol + 1 && train == 2'd0)
              else $error("vrx_sync: payload window of channel %0d at %0d", job_ch, step);
            end
          end
        end else begin
          down_count[job_ch] <= 0;
        end
        last_start[job_ch] <= start;
        last_type[job_ch] <= job_desc[`VRX_JOB_TYPE];
        last_mode[job_ch] <= job_desc[`VRX_JOB_MODE];
        begin
          logic [15:0] job_aux;
          job_aux = job_desc[`VRX_JOB_AUX];
          last_train[job_ch] <= job_aux[`VRX_AUX_TRAIN_INDEX];
        end
        if (job_desc[`VRX_JOB_TYPE] != `VRX_TYPE_TRAINING) fine_seen[job_ch] <= 1'b0;
        outstanding[job_ch] <= 1'b1;
        pair_first[job_ch] <= job_pair;
        outstanding_gen[job_ch] <= job_desc[`VRX_JOB_GEN];
        seen[job_ch] <= 1'b1;
        last_end[job_ch] <= (start + window_length(job_desc)) % INDEX_MOD;

        // A pair: D1 N/4 after E1, or the next training window 9M/8 on with the
        // next TRAIN_INDEX. The sequence checks go on from the second window.
        if (job_pair) begin
          longint second_start, n;
          logic [15:0] aux, second_aux;
          second_start = longint'(job_second[`VRX_JOB_START]);
          n = window_length(job_desc);
          aux = job_desc[`VRX_JOB_AUX];
          second_aux = job_second[`VRX_JOB_AUX];
          a_pair_second :
          assert (job_second[`VRX_JOB_TYPE] == job_desc[`VRX_JOB_TYPE] &&
                  job_second[`VRX_JOB_CH] == job_desc[`VRX_JOB_CH] &&
                  job_second[`VRX_JOB_GEN] == job_desc[`VRX_JOB_GEN] &&
                  ((job_desc[`VRX_JOB_TYPE] == `VRX_TYPE_SYNC) ?
                   behind(second_start, start) == n / 4 && job_desc[`VRX_JOB_MODE] == `VRX_MODE_DOWN :
                   job_desc[`VRX_JOB_TYPE] == `VRX_TYPE_TRAINING &&
                   behind(second_start, start) == 9 * n / 8 &&
                   second_aux[`VRX_AUX_TRAIN_INDEX] == aux[`VRX_AUX_TRAIN_INDEX] + 2'd1))
          else $error("vrx_sync: second window of a pair on channel %0d", job_ch);
          if (job_desc[`VRX_JOB_TYPE] == `VRX_TYPE_SYNC) down_count[job_ch] <= down_count[job_ch] + 2;
          last_start[job_ch] <= second_start;
          last_train[job_ch] <= second_aux[`VRX_AUX_TRAIN_INDEX];
          last_end[job_ch] <= (second_start + n) % INDEX_MOD;
        end
      end

      // Exactly one end status for every accepted header
      if (burst_valid && burst_ready && sel_reg < NC) begin
        if (burst_req_type == `VRX_BURST_META) begin
          a_meta_once :
          assert (!open_packet[sel_reg])
          else $error("vrx_sync: second metadata burst on channel %0d", sel_reg);
          open_packet[sel_reg] <= 1'b1;
        end else begin
          a_end_after_meta :
          assert (open_packet[sel_reg])
          else $error("vrx_sync: end status without metadata on channel %0d", sel_reg);
          open_packet[sel_reg] <= 1'b0;
        end
      end

      // Whole bursts, never interleaved
      if (ctl_take) begin
        if (in_burst) begin
          a_burst_same :
          assert (m_ctl_ch == burst_ch && m_ctl_type == burst_type)
          else $error("vrx_sync: control bursts interleaved");
        end
        a_burst_length :
        assert (m_ctl_last == ((m_ctl_type == `VRX_BURST_META) ?
                               ((in_burst ? burst_beats : 0) == `VRX_META_BEATS - 1) : 1'b1))
        else
          $error("vrx_sync: control burst of type %0d ends at beat %0d", m_ctl_type, burst_beats);
        a_burst_type :
        assert (m_ctl_type == `VRX_BURST_META || m_ctl_type == `VRX_BURST_END)
        else $error("vrx_sync: control burst of type %0d", m_ctl_type);
        in_burst <= !m_ctl_last;
        burst_beats <= m_ctl_last ? 0 : (in_burst ? burst_beats : 0) + 1;
        burst_ch <= m_ctl_ch;
        burst_type <= m_ctl_type;
      end
    end
  end

endmodule

// Checker for vrx_ofdm: output stream, record order, hand-off, multiplier sharing, context RAM
// use, the shared reciprocal and the CORDIC
`include "vrx_defs.vh"

module vrx_ofdm_sva #(
    parameter NUM_CHANNELS = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                res_valid,
    // We read only some descriptor fields, and only the channel bits of the context address
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [              `VRX_JOB_W-1:0] res_desc,
    input logic [          `VRX_FFT_EXP_W-1:0] res_exp,
    input logic                                res_done,
    input logic                                rd_en,
    input logic                                accept,
    input logic                                m_llr_valid,
    input logic                                m_llr_ready,
    input logic [                        63:0] m_llr_data,
    input logic [                         7:0] m_llr_keep,
    input logic                                m_llr_last,
    input logic [                         2:0] m_llr_ch,
    input logic [                         1:0] m_llr_type,
    input logic                                of_valid,
    input logic                                of_ready,
    input logic [               `VRX_OF_W-1:0] of_record,
    input logic                                ctx_en,
    input logic [$clog2(NUM_CHANNELS*256)-1:0] ctx_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [                         2:0] job_ch_reg,
    input logic                                recip_start,
    input logic                                recip_busy,
    input logic [         `VRX_RECIP_IN_W-1:0] recip_din,
    input logic                                recip_request,
    input logic                                recip_pending,
    input logic                                recip_done,
    input logic                                peak_recip_req,
    input logic [         `VRX_RECIP_IN_W-1:0] peak_recip_value,
    input logic                                peak_recip_ack,
    input logic                                peak_recip_done,
    input logic                                cordic_start,
    input logic                                pair_mult_valid,
    input logic                                theta_wait,
    input logic                                theta_begin,
    input logic                                slope_wait,
    input logic [                         1:0] pilot_count,
    input logic                                slope_begin,
    input logic                                common_begin,
    input logic                                rotate_start,
    input logic                                rotation_done,
    input logic                                fine_start,
    input logic                                fine_busy,
    input logic                                job_end,
    input logic                                llr_in_valid,
    input logic                                eq_in_valid,
    input logic                                eq_in_imag,
    input logic                                eq_mult_valid,
    input logic [                         3:0] product_ages,
    input logic                                llr_push,
    input logic [                         2:0] llr_level
);

  localparam CTX_AW = $clog2(NUM_CHANNELS * 256);
  localparam LLR_FIFO_DEPTH = 4;
  localparam RECIP_LATENCY = 18;
  localparam OFDM_REQUEST_GAP = 13;
  localparam OFDM_WAIT_LIMIT = RECIP_LATENCY + RECIP_LATENCY - OFDM_REQUEST_GAP;
  localparam CORDIC_SPACING = 25;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Job as taken at the hand-off
  logic [2:0] job_type;
  logic job_capture;
  logic [15:0] job_aux;
  logic [10:0] job_bytes;
  logic [7:0] job_beats;
  logic [7:0] beat_count;
  logic burst_finished;
  logic done_seen;
  logic [10:0] data_count;
  logic [2:0] bits;
  logic capture_select;
  logic estimate_job;
  logic [1:0] fine_starts;
  logic [15:0] record_fine;
  logic [15:0] record_drift;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] res_aux;
  /* verilator lint_on UNUSEDSIGNAL */

  assign res_aux = res_desc[`VRX_JOB_AUX];
  assign estimate_job = job_type == `VRX_TYPE_TRAINING && job_aux[`VRX_AUX_TRAIN_ODD];
  assign record_fine = of_record[`VRX_OF_FINE];
  assign record_drift = of_record[`VRX_OF_DRIFT];

  always_comb begin
    case (res_desc[`VRX_JOB_LOG2N])
      4'd6: data_count = 11'd42;
      4'd7: data_count = 11'd84;
      default: data_count = 11'd168;
    endcase
    case (res_aux[`VRX_AUX_MOD])
      `VRX_MOD_QPSK: bits = 3'd2;
      `VRX_MOD_QAM16: bits = 3'd4;
      default: bits = 3'd1;
    endcase
    // Capture mode: four bytes per data subcarrier, D/2 full beats
    capture_select = res_desc[`VRX_JOB_TYPE] == `VRX_TYPE_PAYLOAD && res_aux[`VRX_AUX_EQ_CAPTURE];
    if (capture_select) bits = 3'd4;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_type <= 3'd0;
      job_capture <= 1'b0;
      job_aux <= 16'd0;
      job_bytes <= 11'd0;
      job_beats <= 8'd0;
      beat_count <= 8'd0;
      burst_finished <= 1'b0;
      done_seen <= 1'b0;
      fine_starts <= 2'd0;
    end else begin
      if (accept) begin
        job_type <= res_desc[`VRX_JOB_TYPE];
        job_capture <= capture_select;
        job_aux <= res_desc[`VRX_JOB_AUX];
        job_bytes <= data_count * 11'(bits);
        job_beats <= 8'((data_count * 11'(bits) + 11'd7) >> 3);
        beat_count <= 8'd0;
        burst_finished <= 1'b0;
        done_seen <= 1'b0;
        fine_starts <= 2'd0;
      end else if (fine_start && fine_starts != 2'd3) begin
        fine_starts <= fine_starts + 2'd1;
      end
      if (m_llr_valid && m_llr_ready) begin
        beat_count <= beat_count + 8'd1;
        if (m_llr_last) burst_finished <= 1'b1;
      end
      if (res_done) done_seen <= 1'b1;
    end
  end

  // Hand-off from the FFT
  a_handoff_exponent :
  assert property (res_valid |-> res_exp < 4'd8);
  a_handoff_size :
  assert property (res_valid |-> res_desc[`VRX_JOB_LOG2N] >= 4'd6 && res_desc[`VRX_JOB_LOG2N] <= 4'd8);
  a_handoff_type :
  assert property (res_valid |-> res_desc[`VRX_JOB_TYPE] == `VRX_TYPE_TRAINING ||
                   res_desc[`VRX_JOB_TYPE] == `VRX_TYPE_PAYLOAD);
  a_handoff_channel :
  assert property (res_valid |-> int'(res_desc[`VRX_JOB_CH]) < NUM_CHANNELS);
  a_handoff_mod :
  assert property (res_valid && res_desc[`VRX_JOB_TYPE] == `VRX_TYPE_PAYLOAD |->
                   res_aux[`VRX_AUX_MOD] != 2'd3);
  a_done_once :
  assert property (res_done |-> !done_seen);
  a_done_while_handed :
  assert property (res_done |-> res_valid);
  a_read_while_handed :
  assert property (rd_en |-> res_valid && !done_seen);

  // LLR stream
  a_llr_held :
  assert property (m_llr_valid && !m_llr_ready |=> m_llr_valid && $stable(
      {m_llr_data, m_llr_keep, m_llr_last, m_llr_ch, m_llr_type}
  ));
  a_llr_type :
  assert property (m_llr_valid |-> m_llr_type == (job_capture ? `VRX_BURST_EQ : `VRX_BURST_LLR));
  a_eq_components :
  assert property (m_llr_valid && job_capture |-> m_llr_data[15:0] != 16'h8000 &&
                   m_llr_data[31:16] != 16'h8000 && m_llr_data[47:32] != 16'h8000 &&
                   m_llr_data[63:48] != 16'h8000);
  a_llr_channel :
  assert property (m_llr_valid |-> m_llr_ch == job_ch_reg);
  a_llr_payload_only :
  assert property (m_llr_valid |-> job_type == `VRX_TYPE_PAYLOAD && !burst_finished);
  a_llr_keep_full :
  assert property (m_llr_valid && !m_llr_last |-> m_llr_keep == 8'hFF);
  a_llr_keep_contiguous :
  assert property (m_llr_valid |-> m_llr_keep != 8'h00 && ((m_llr_keep & (m_llr_keep + 8'd1)) == 8'h00));
  a_llr_keep_last :
  assert property (m_llr_valid && m_llr_last |->
                   m_llr_keep == 8'hFF >> (11'd8 - (job_bytes - 11'd8 * 11'(job_beats - 8'd1))));
  a_llr_unused_zero :
  assert property (m_llr_valid |-> (m_llr_data & ~{
                   {8{m_llr_keep[7]}}, {8{m_llr_keep[6]}}, {8{m_llr_keep[5]}}, {8{m_llr_keep[4]}},
                   {8{m_llr_keep[3]}}, {8{m_llr_keep[2]}}, {8{m_llr_keep[1]}}, {8{m_llr_keep[0]}}}) == 64'd0);
  a_llr_last_on_final :
  assert property (m_llr_valid |-> m_llr_last == (beat_count + 8'd1 == job_beats));
  a_llr_length :
  assert property (m_llr_valid |-> beat_count < job_beats);

  // Record
  a_record_after_burst :
  assert property (of_valid && job_type == `VRX_TYPE_PAYLOAD |-> burst_finished && !m_llr_valid);
  a_record_beats :
  assert property (of_valid |-> of_record[`VRX_OF_BEATS] ==
                   ((job_type == `VRX_TYPE_PAYLOAD) ? job_beats : 8'd0));
  a_record_fields :
  assert property (of_valid |-> of_record[`VRX_OF_CH] == job_ch_reg &&
                   of_record[`VRX_OF_TYPE] == job_type && of_record[`VRX_OF_AUX] == job_aux);
  a_record_held :
  assert property (of_valid && !of_ready |=> of_valid && $stable(of_record));
  a_record_after_done :
  assert property (of_valid |-> done_seen);
  a_record_fine_zero :
  assert property (of_valid && !estimate_job |-> of_record[`VRX_OF_FINE] == 16'd0);
  a_record_drift_zero :
  assert property (of_valid && job_type != `VRX_TYPE_PAYLOAD |-> of_record[`VRX_OF_DRIFT] == 16'd0);
  // tau = -M alpha with 8 alpha within half a turn stays within M/16 samples
  a_record_drift_range :
  assert property (of_valid |-> $signed(record_drift) >= -16'sd4096 && $signed(record_drift) <= 16'sd4096);

  // psi: one CORDIC start per estimate job, after the accept and before the record
  a_fine_in_estimate :
  assert property (fine_start |-> estimate_job);
  a_fine_once :
  assert property (of_valid && estimate_job |-> fine_starts == 2'd1);
  a_fine_before_record :
  assert property (of_valid && estimate_job |-> !fine_busy);
  a_no_rotation_in_estimate :
  assert property (rotation_done |-> job_type == `VRX_TYPE_PAYLOAD);

  // Shared reciprocal. Either side waits for at most one reciprocal of the other. A peak
  // request is acknowledged within 18 cycles of rising, because the peak side asks again only
  // after the result of its last request, which we check as well. An OFDM request comes at
  // least 13 cycles after its previous one started, so it may also wait for the last 5
  // cycles of that one and is started within 23 cycles of its pulse.
  logic [4:0] peak_wait;
  logic [4:0] ofdm_wait;
  logic served_peak;
  logic peak_in_flight;
  logic [4:0] ofdm_since_start;
  logic [2:0] rotations_in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_wait <= 5'd0;
      ofdm_wait <= 5'd0;
      served_peak <= 1'b0;
      peak_in_flight <= 1'b0;
      ofdm_since_start <= 5'd31;
    end else begin
      if (recip_start && !peak_recip_ack) ofdm_since_start <= 5'd0;
      else if (ofdm_since_start != 5'd31) ofdm_since_start <= ofdm_since_start + 5'd1;
      if (peak_recip_ack) peak_in_flight <= 1'b1;
      else if (peak_recip_done) peak_in_flight <= 1'b0;
      peak_wait <= (peak_recip_req && !peak_recip_ack) ? peak_wait + 5'd1 : 5'd0;
      ofdm_wait <= recip_pending ? ofdm_wait + 5'd1 : 5'd0;
      if (recip_start) served_peak <= peak_recip_ack;
    end
  end

  a_recip_free :
  assert property (recip_start |-> !recip_busy);
  a_peak_request_held :
  assert property (peak_recip_req && !peak_recip_ack |=> peak_recip_req && $stable(
      peak_recip_value
  ));
  a_peak_one_outstanding :
  assert property (peak_recip_req |-> !peak_in_flight);
  a_peak_ack_bound :
  assert property (peak_recip_req && !peak_recip_ack |-> peak_wait < 5'(RECIP_LATENCY));
  a_ofdm_start_bound :
  assert property (recip_pending |-> ofdm_wait < 5'(OFDM_WAIT_LIMIT));
  a_ofdm_request_gap :
  assert property (recip_request |-> ofdm_since_start >= 5'(OFDM_REQUEST_GAP - 1));
  a_ofdm_one_request :
  assert property (recip_request |-> !recip_pending);
  a_peak_ack_starts :
  assert property (peak_recip_ack |-> peak_recip_req && recip_start && recip_din == peak_recip_value);
  a_round_robin :
  assert property (peak_recip_req && recip_pending && !recip_busy |-> recip_start && (peak_recip_ack == !served_peak));
  a_no_idle_grant :
  assert property ((peak_recip_req || recip_pending) && !recip_busy |-> recip_start);
  a_peak_done_latency :
  assert property (peak_recip_ack |-> ##RECIP_LATENCY peak_recip_done && !recip_done);
  a_ofdm_done_latency :
  assert property (recip_start && !peak_recip_ack |-> ##RECIP_LATENCY recip_done && !peak_recip_done);
  a_peak_done_owner :
  assert property (peak_recip_done |-> $past(peak_recip_ack, RECIP_LATENCY));
  a_ofdm_done_owner :
  assert property (recip_done |-> $past(recip_start && !peak_recip_ack, RECIP_LATENCY));

  // CORDIC: starts 25 cycles apart, alpha known before the third pass, C complete before its
  // vectoring, at most two rotations in flight
  always_ff @(posedge clk) begin
    if (!rst_n || accept) rotations_in_flight <= 3'd0;
    else rotations_in_flight <= rotations_in_flight + 3'(rotate_start) - 3'(rotation_done);
  end

  a_cordic_spacing :
  assert property (cordic_start |=> !cordic_start [* CORDIC_SPACING - 1]);
  a_slope_alone :
  assert property (slope_begin |-> !theta_wait && pilot_count == 2'd0);
  a_slope_before_common :
  assert property (common_begin |-> !slope_wait && !theta_wait);
  a_pilots_before_theta :
  assert property (theta_begin |-> pilot_count == 2'd0 && !slope_wait);
  a_pilots_in_flight :
  assert property (pilot_count <= 2'd2);
  a_rotations_in_flight :
  assert property (rotations_in_flight <= 3'd2);
  a_pair_mult_free :
  assert property (pair_mult_valid |-> product_ages == 4'd0 && !eq_mult_valid);

  // Internal pacing and FIFO bounds
  a_llr_spacing :
  assert property (llr_in_valid |=> !llr_in_valid [* 5]);
  a_llr_or_eq :
  assert property (!(llr_in_valid && job_capture) && !(eq_in_valid && !job_capture));
  // Re and Im of one subcarrier two cycles apart, then nothing until the next subcarrier
  a_eq_pair :
  assert property (eq_in_valid && !eq_in_imag |=>
                   !eq_in_valid ##1 eq_in_valid && eq_in_imag ##1 !eq_in_valid [* 6]);
  a_eq_imag_after_real :
  assert property (eq_in_valid && eq_in_imag |-> $past(eq_in_valid && !eq_in_imag, 2));
  a_eq_mult_free :
  assert property (eq_mult_valid |-> product_ages == 4'd0);
  a_llr_fifo_room :
  assert property (llr_push |-> llr_level < LLR_FIFO_DEPTH);

  // Context RAM only for the job's channel
  generate
    if (CTX_AW > 8) begin : g_channel_range
      a_ctx_channel :
      assert property (ctx_en |-> ctx_addr[CTX_AW-1:8] == job_ch_reg[CTX_AW-9:0]);
    end
  endgenerate

  c_zero_h :
  cover property (of_valid && of_ready && of_record[`VRX_OF_ZERO_H]);
  c_fine_negative :
  cover property (of_valid && of_ready && estimate_job && $signed(record_fine) < -16'sd8192);
  c_fine_positive :
  cover property (of_valid && of_ready && estimate_job && $signed(record_fine) > 16'sd8192);
  c_fine_after_job_end :
  cover property (job_end && estimate_job && fine_busy);
  c_fine_second_pair :
  cover property (of_valid && of_ready && estimate_job && job_aux[`VRX_AUX_TRAIN_INDEX] == 2'd3);
  c_drift_slip :
  cover property (of_valid && of_ready && $signed(record_drift) > 16'sd128);
  c_drift_repeat :
  cover property (of_valid && of_ready && $signed(record_drift) < -16'sd128);
  c_partial_last :
  cover property (m_llr_valid && m_llr_ready && m_llr_last && m_llr_keep != 8'hFF);
  c_llr_stall :
  cover property (m_llr_valid && !m_llr_ready);
  c_eq_burst :
  cover property (m_llr_valid && m_llr_ready && m_llr_last && job_capture);
  c_eq_stall :
  cover property (m_llr_valid && !m_llr_ready && job_capture);
  c_recip_contention :
  cover property (peak_recip_req && recip_pending && !recip_busy);
  c_peak_waits :
  cover property (peak_recip_req && !peak_recip_ack && peak_wait == 5'(RECIP_LATENCY - 1));
  c_ofdm_waits :
  cover property (recip_pending && ofdm_wait >= 5'(RECIP_LATENCY));

endmodule

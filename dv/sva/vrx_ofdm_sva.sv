// Checker for vrx_ofdm: output stream, record order, hand-off, multiplier sharing and context RAM use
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
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] res_aux;
  /* verilator lint_on UNUSEDSIGNAL */

  assign res_aux = res_desc[`VRX_JOB_AUX];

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

  // Internal pacing and FIFO bounds
  a_recip_free :
  assert property (recip_start |-> !recip_busy);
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
  c_partial_last :
  cover property (m_llr_valid && m_llr_ready && m_llr_last && m_llr_keep != 8'hFF);
  c_llr_stall :
  cover property (m_llr_valid && !m_llr_ready);
  c_eq_burst :
  cover property (m_llr_valid && m_llr_ready && m_llr_last && job_capture);
  c_eq_stall :
  cover property (m_llr_valid && !m_llr_ready && job_capture);

endmodule

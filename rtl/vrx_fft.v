// FFT engine shared by all channels. A dispatched job reads its window from
// the ring, loads it through the generator and the fused first stage to
// bit-reversed addresses, then runs the later radix-2 stages in place with
// conditional block floating point. The result stays in the RAM, handed to
// vrx_peak or vrx_ofdm, until that consumer has read it and pulses its done.
`include "vrx_defs.vh"

module vrx_fft #(
    parameter MAX_SF = 12
) (
    input wire clk,
    input wire rst_n,

    input wire disp_valid,
    output wire disp_ready,
    input wire [`VRX_JOB_W-1:0] disp_desc,
    // The port name is fixed by the unit document
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */

    output reg load_done,
    output reg xform_done,
    output reg done,

    output reg ring_rd_valid,
    input wire ring_rd_ready,
    output wire [2:0] ring_rd_ch,
    output reg [`VRX_SLOT_W-1:0] ring_rd_slot,
    input wire ring_rd_data_valid,
    input wire [`VRX_RING_WORD_W-1:0] ring_rd_data,

    output reg pk_res_valid,
    output reg of_res_valid,
    output wire [`VRX_JOB_W-1:0] res_desc,
    output wire [`VRX_FFT_EXP_W-1:0] res_exp,
    input wire pk_res_done,
    input wire of_res_done,
    input wire pk_rd_en,
    input wire [`VRX_FFT_AW-1:0] pk_rd_addr,
    input wire of_rd_en,
    input wire [`VRX_FFT_AW-1:0] of_rd_addr,
    output wire [`VRX_FFT_WORD_W-1:0] buf_rd_data
);

  localparam RING_R = (MAX_SF > 9) ? MAX_SF : 9;
  localparam [`VRX_SLOT_W-1:0] RING_LEN = 3 << (RING_R - 1);
  localparam RAM_AW = (MAX_SF > 8) ? MAX_SF : 8;
  localparam AW = `VRX_FFT_AW;
  localparam COUNT_W = AW + 1;

  localparam FIFO_DEPTH = 8;
  localparam FIFO_PTR_W = 3;
  localparam FIFO_COUNT_W = 4;

  localparam LOAD_GAP = 3'd7;
  localparam BFLY_GAP = 3'd3;
  localparam SETUP_LAST = 2'd2;

  localparam STATE_IDLE = 3'd0;
  localparam STATE_SETUP = 3'd1;
  localparam STATE_LOAD = 3'd2;
  localparam STATE_STAGE = 3'd3;
  localparam STATE_HANDOFF = 3'd4;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  reg [`VRX_JOB_W-1:0] desc_reg;
  reg to_ofdm_reg;
  reg [3:0] log2n_reg;
  reg [COUNT_W-1:0] total_reg;
  reg [COUNT_W-1:0] half_reg;
  reg [1:0] setup_count_reg;

  wire idle = (state_reg == STATE_IDLE);
  wire start = disp_valid && idle && !abort;
  wire stop = abort && !idle;
  wire [3:0] disp_log2n = disp_desc[`VRX_JOB_LOG2N];
  wire [2:0] disp_type = disp_desc[`VRX_JOB_TYPE];

  assign disp_ready = idle;
  assign res_desc   = desc_reg;
  assign ring_rd_ch = desc_reg[`VRX_JOB_CH];

  // Job registers
  always @(posedge clk) begin
    if (start) begin
      desc_reg <= disp_desc;
      to_ofdm_reg <= (disp_type == `VRX_TYPE_TRAINING) || (disp_type == `VRX_TYPE_PAYLOAD);
      log2n_reg <= disp_log2n;
      total_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1} << disp_log2n;
      half_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1} << (disp_log2n - 4'd1);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || (state_reg != STATE_SETUP)) begin
      setup_count_reg <= 2'd0;
    end else begin
      setup_count_reg <= setup_count_reg + 2'd1;
    end
  end

  // Generator and datapath
  wire [11:0] gen_phase_a;
  wire [11:0] gen_phase_b;
  wire gen_advance;
  wire load_issue;
  wire bfly_issue;
  wire sample_pop;
  wire path_wr_valid;
  wire path_wr_second;
  wire [`VRX_FFT_WORD_W-1:0] path_wr_data;
  wire path_wr_big;
  wire path_busy;
  wire [`VRX_RING_WORD_W-1:0] fifo_head;
  wire [`VRX_FFT_WORD_W-1:0] ram_rdata;
  reg scale_reg;
  reg [11:0] tw_reg;

  vrx_fft_gen u_gen (
      .clk(clk),
      .rst_n(rst_n),
      .start((state_reg == STATE_SETUP) && (setup_count_reg == 2'd0)),
      .mode(desc_reg[`VRX_JOB_MODE]),
      .log2n(log2n_reg),
      .freq(desc_reg[`VRX_JOB_FREQ]),
      .phase(desc_reg[`VRX_JOB_PHASE]),
      .advance(gen_advance),
      .phase_a(gen_phase_a),
      .phase_b(gen_phase_b)
  );

  vrx_fft_path u_path (
      .clk(clk),
      .rst_n(rst_n),
      .flush(stop),
      .load_issue(load_issue),
      .bfly_issue(bfly_issue),
      .scale(scale_reg),
      .gen_phase_a(gen_phase_a),
      .gen_phase_b(gen_phase_b),
      .tw_phase(tw_reg),
      .sample_data(fifo_head),
      .ram_rdata(ram_rdata),
      .sample_pop(sample_pop),
      .gen_advance(gen_advance),
      .wr_valid(path_wr_valid),
      .wr_second(path_wr_second),
      .wr_data(path_wr_data),
      .wr_big(path_wr_big),
      .busy(path_busy)
  );

  // Ring read requests
  // Requests run ahead of the load by up to the FIFO depth, counting every
  // raised request until its sample is popped, so the FIFO cannot overflow.
  reg [COUNT_W-1:0] req_count_reg;
  reg [`VRX_SLOT_W-1:0] slot_a_reg;
  reg [`VRX_SLOT_W-1:0] slot_b_reg;
  reg [`VRX_SLOT_W:0] slot_b_sum_reg;
  reg [FIFO_COUNT_W-1:0] reserved_reg;
  reg [1:0] track_reg;
  reg [COUNT_W-1:0] recv_count_reg;

  wire loading = (state_reg == STATE_LOAD);
  wire ring_accept = ring_rd_valid && ring_rd_ready;
  wire raise = loading && (req_count_reg != total_reg) &&
      (reserved_reg != FIFO_DEPTH[FIFO_COUNT_W-1:0]) && (!ring_rd_valid || ring_accept);
  wire raise_second = req_count_reg[0];
  wire [`VRX_SLOT_W-1:0] raise_slot = raise_second ? slot_b_reg : slot_a_reg;
  wire [`VRX_SLOT_W-1:0] raise_slot_next = (raise_slot == RING_LEN - 1'b1) ?
      {`VRX_SLOT_W{1'b0}} : raise_slot + 1'b1;
  wire push = track_reg[1] && ring_rd_data_valid;

  always @(posedge clk) begin
    if (!rst_n || idle || stop) begin
      ring_rd_valid <= 1'b0;
      req_count_reg <= {COUNT_W{1'b0}};
      reserved_reg <= {FIFO_COUNT_W{1'b0}};
      track_reg <= 2'b00;
      recv_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (raise) begin
        ring_rd_valid <= 1'b1;
        req_count_reg <= req_count_reg + 1'b1;
      end else if (ring_accept) begin
        ring_rd_valid <= 1'b0;
      end
      reserved_reg <= reserved_reg + {3'd0, raise} - {3'd0, sample_pop};
      track_reg <= {track_reg[0], ring_accept};
      if (push) begin
        recv_count_reg <= recv_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      slot_a_reg <= disp_desc[`VRX_JOB_SLOT];
      slot_b_sum_reg <= {1'b0, disp_desc[`VRX_JOB_SLOT]} +
          ({{`VRX_SLOT_W{1'b0}}, 1'b1} << (disp_log2n - 4'd1));
    end else if ((state_reg == STATE_SETUP) && (setup_count_reg == 2'd0)) begin
      if (slot_b_sum_reg >= {1'b0, RING_LEN}) begin
        slot_b_reg <= slot_b_sum_reg[`VRX_SLOT_W-1:0] - RING_LEN;
      end else begin
        slot_b_reg <= slot_b_sum_reg[`VRX_SLOT_W-1:0];
      end
    end else if (raise) begin
      ring_rd_slot <= raise_slot;
      if (raise_second) begin
        slot_b_reg <= raise_slot_next;
      end else begin
        slot_a_reg <= raise_slot_next;
      end
    end
  end

  // Sample FIFO
  reg [`VRX_RING_WORD_W-1:0] fifo_mem[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] fifo_wr_ptr_reg;
  reg [FIFO_PTR_W-1:0] fifo_rd_ptr_reg;
  reg [FIFO_COUNT_W-1:0] fifo_count_reg;

  assign fifo_head = fifo_mem[fifo_rd_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n || idle || stop) begin
      fifo_wr_ptr_reg <= {FIFO_PTR_W{1'b0}};
      fifo_rd_ptr_reg <= {FIFO_PTR_W{1'b0}};
      fifo_count_reg  <= {FIFO_COUNT_W{1'b0}};
    end else begin
      if (push) begin
        fifo_wr_ptr_reg <= fifo_wr_ptr_reg + 1'b1;
      end
      if (sample_pop) begin
        fifo_rd_ptr_reg <= fifo_rd_ptr_reg + 1'b1;
      end
      fifo_count_reg <= fifo_count_reg + {3'd0, push} - {3'd0, sample_pop};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      fifo_mem[fifo_wr_ptr_reg] <= ring_rd_data;
    end
  end

  // Issue pacing
  reg [2:0] gap_reg;
  reg [COUNT_W-1:0] issue_count_reg;
  reg [COUNT_W-1:0] write_count_reg;
  wire issued_all = (issue_count_reg == half_reg);

  assign load_issue = loading && !issued_all && (gap_reg == 3'd0) && (fifo_count_reg >= 4'd2);
  assign bfly_issue = (state_reg == STATE_STAGE) && !issued_all && (gap_reg == 3'd0);

  wire stage_end = issued_all && !path_busy &&
      ((state_reg == STATE_LOAD) || (state_reg == STATE_STAGE));

  always @(posedge clk) begin
    if (!rst_n || idle || stop || stage_end) begin
      gap_reg <= 3'd0;
      issue_count_reg <= {COUNT_W{1'b0}};
      write_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (load_issue) begin
        gap_reg <= LOAD_GAP;
      end else if (bfly_issue) begin
        gap_reg <= BFLY_GAP;
      end else if (gap_reg != 3'd0) begin
        gap_reg <= gap_reg - 3'd1;
      end
      if (load_issue || bfly_issue) begin
        issue_count_reg <= issue_count_reg + 1'b1;
      end
      if (path_wr_valid && path_wr_second) begin
        write_count_reg <= write_count_reg + 1'b1;
      end
    end
  end

  // Stages and block exponent
  reg [3:0] stage_reg;
  reg [AW-1:0] mask_reg;
  reg [11:0] tw_step_reg;
  reg flag_reg;
  reg [`VRX_FFT_EXP_W-1:0] exp_reg;
  wire last_stage = (stage_reg == log2n_reg);

  assign res_exp = exp_reg;

  always @(posedge clk) begin
    if (!rst_n || idle) begin
      stage_reg <= 4'd1;
      mask_reg <= {AW{1'b0}};
      tw_step_reg <= 12'd2048;
      scale_reg <= 1'b0;
      flag_reg <= 1'b0;
      exp_reg <= {`VRX_FFT_EXP_W{1'b0}};
    end else if (stage_end && !last_stage) begin
      stage_reg <= stage_reg + 4'd1;
      mask_reg <= {mask_reg[AW-2:0], 1'b1};
      tw_step_reg <= {1'b0, tw_step_reg[11:1]};
      scale_reg <= flag_reg;
      flag_reg <= 1'b0;
      exp_reg <= exp_reg + {{(`VRX_FFT_EXP_W - 1) {1'b0}}, flag_reg};
    end else if (path_wr_big) begin
      flag_reg <= 1'b1;
    end
  end

  // Twiddle phase j 4096 / 2^s for butterfly j of its group
  wire group_end = &(issue_count_reg[AW-1:0] | ~mask_reg);

  always @(posedge clk) begin
    if (!rst_n || idle || stage_end) begin
      tw_reg <= 12'd0;
    end else if (bfly_issue) begin
      tw_reg <= group_end ? 12'd0 : tw_reg + tw_step_reg;
    end
  end

  // RAM addresses
  function automatic [AW-1:0] reverse;
    input [AW-1:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < AW; bit_index = bit_index + 1) begin
        reverse[bit_index] = value[AW-1-bit_index];
      end
    end
  endfunction

  function automatic [AW-1:0] spread;
    input [AW-1:0] index;
    input [AW-1:0] mask;
    begin
      spread = ((index & ~mask) << 1) | (index & mask);
    end
  endfunction

  wire [AW-1:0] load_addr = reverse(write_count_reg[AW-1:0]) >> (4'd12 - log2n_reg);
  wire [AW-1:0] bfly_wr_addr = spread(write_count_reg[AW-1:0], mask_reg);
  wire [AW-1:0] bfly_rd_addr = spread(issue_count_reg[AW-1:0], mask_reg);
  wire [AW-1:0] span = mask_reg + 1'b1;

  // RAM port
  // The schedule keeps the four requesters apart (reads in issue phases 1 and
  // 2, writes in 3 and 0, the consumer only after the transform).
  reg ram_en_reg;
  reg ram_we_reg;
  // Bits at and above RAM_AW stay unused in builds with MAX_SF below 12
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AW-1:0] ram_addr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`VRX_FFT_WORD_W-1:0] ram_wdata_reg;
  reg read_b_reg;
  reg [AW-1:0] read_b_addr_reg;

  wire handoff = (state_reg == STATE_HANDOFF);
  wire consumer_rd_en = handoff && (to_ofdm_reg ? of_rd_en : pk_rd_en);
  wire [AW-1:0] consumer_rd_addr = to_ofdm_reg ? of_rd_addr : pk_rd_addr;
  wire [AW-1:0] write_addr = loading ? (load_addr | {{(AW - 1) {1'b0}}, path_wr_second}) :
      (path_wr_second ? (bfly_wr_addr | span) : bfly_wr_addr);

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      read_b_reg <= 1'b0;
    end else begin
      read_b_reg <= bfly_issue;
    end
  end

  always @(posedge clk) begin
    if (bfly_issue) begin
      read_b_addr_reg <= bfly_rd_addr | span;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      ram_en_reg <= 1'b0;
    end else begin
      ram_en_reg <= consumer_rd_en || path_wr_valid || bfly_issue || read_b_reg;
    end
  end

  always @(posedge clk) begin
    if (consumer_rd_en) begin
      ram_we_reg   <= 1'b0;
      ram_addr_reg <= consumer_rd_addr;
    end else if (path_wr_valid) begin
      ram_we_reg <= 1'b1;
      ram_addr_reg <= write_addr;
      ram_wdata_reg <= path_wr_data;
    end else if (bfly_issue) begin
      ram_we_reg   <= 1'b0;
      ram_addr_reg <= bfly_rd_addr;
    end else if (read_b_reg) begin
      ram_we_reg   <= 1'b0;
      ram_addr_reg <= read_b_addr_reg;
    end
  end

  vrx_ram_sp #(
      .DEPTH(1 << RAM_AW),
      .WIDTH(`VRX_FFT_WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en_reg),
      .we   (ram_we_reg),
      .addr (ram_addr_reg[RAM_AW-1:0]),
      .wdata(ram_wdata_reg),
      .rdata(ram_rdata)
  );

  assign buf_rd_data = ram_rdata;

  // Control
  wire consumer_done = to_ofdm_reg ? of_res_done : pk_res_done;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (start) begin
          state_next = STATE_SETUP;
        end
      end
      STATE_SETUP: begin
        if (setup_count_reg == SETUP_LAST) begin
          state_next = STATE_LOAD;
        end
      end
      STATE_LOAD: begin
        if (stage_end) begin
          state_next = STATE_STAGE;
        end
      end
      STATE_STAGE: begin
        if (stage_end && last_stage) begin
          state_next = STATE_HANDOFF;
        end
      end
      STATE_HANDOFF: begin
        if (consumer_done) begin
          state_next = STATE_IDLE;
        end
      end
      default: state_next = STATE_IDLE;
    endcase
    if (stop) begin
      state_next = STATE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      load_done <= 1'b0;
      xform_done <= 1'b0;
      done <= 1'b0;
      pk_res_valid <= 1'b0;
      of_res_valid <= 1'b0;
    end else begin
      state_reg <= state_next;
      load_done <= push && (recv_count_reg == total_reg - 1'b1) && !stop;
      xform_done <= (state_reg == STATE_STAGE) && (state_next == STATE_HANDOFF);
      done <= handoff && consumer_done && !stop;
      pk_res_valid <= (state_next == STATE_HANDOFF) && !to_ofdm_reg;
      of_res_valid <= (state_next == STATE_HANDOFF) && to_ofdm_reg;
    end
  end

endmodule

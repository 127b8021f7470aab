// Step units of the shared receive machine and the preamble level unit they
// share. A started record goes to the unit of the channel's state: search and
// sync words, the down-chirp windows, header with the fine solution and
// capture, or the OFDM windows.
// The unit's context writes and its plan come back through one output.
`include "vrx_defs.vh"
`include "vrx_sync_ctx.vh"

module vrx_sync_steps (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire                       symbol,
    input  wire [     `VRX_CTX_W-1:0] work_in,
    input  wire [    `VRX_FFT_AW-1:0] rec_bin,
    input  wire [ `VRX_PK_FRAC_W-1:0] rec_frac,
    input  wire [`VRX_PK_GROUP_W-1:0] rec_group,
    input  wire [`VRX_PK_EARLY_W-1:0] rec_early,
    input  wire [`VRX_PK_OTHER_W-1:0] rec_other,
    input  wire                       rec_par,
    input  wire [ `VRX_FFT_EXP_W-1:0] rec_exp,
    input  wire [   `VRX_POWER_W-1:0] rec_peak,
    input  wire [   `VRX_TOTAL_W-1:0] rec_total,
    input  wire [               63:0] cap_timestamp,
    input  wire [               23:0] cap_index,
    input  wire [                2:0] cfg_cap_k,
    input  wire [               11:0] cfg_cap_thr,
    input  wire [               31:0] nu,
    input  wire [               15:0] rec_fine,
    input  wire [               15:0] rec_drift,
    output wire                       work_write,
    output wire [     `VRX_CTX_W-1:0] work_out,
    output wire                       done,
    output wire [    `VRX_PLAN_W-1:0] plan_out
);

  localparam CTX_W = `VRX_CTX_W;
  localparam PLAN_W = `VRX_PLAN_W;
  localparam EXP_W = `VRX_FFT_EXP_W;

  localparam [1:0] U_DETECT = 2'd0;
  localparam [1:0] U_OFFSET = 2'd1;
  localparam [1:0] U_SOLVE = 2'd2;
  localparam [1:0] U_OFDM = 2'd3;

  reg  [1:0] unit_reg;
  reg  [1:0] unit_next;

  wire [2:0] state = work_in[`VRX_CTX_STATE];
  wire [3:0] sf = work_in[`VRX_CTX_SF];
  wire [1:0] log2k = work_in[`VRX_CTX_LOG2K];

  always @(*) begin
    unit_next = unit_reg;
    if (start) begin
      if (symbol) unit_next = U_OFDM;
      else if (state == `VRX_STATE_DOWN) unit_next = U_OFFSET;
      else if (state == `VRX_STATE_HEADER) unit_next = U_SOLVE;
      else unit_next = U_DETECT;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) unit_reg <= U_DETECT;
    else unit_reg <= unit_next;
  end

  wire start_detect = start & (unit_next == U_DETECT);
  wire start_offset = start & (unit_next == U_OFFSET);
  wire start_solve = start & (unit_next == U_SOLVE);
  wire start_ofdm = start & (unit_next == U_OFDM);

  // Preamble levels
  wire detect_acc_start;
  wire detect_acc_first;
  wire detect_conv_start;
  wire solve_acc_start;
  wire solve_conv_start;
  wire db_done;
  wire [47:0] db_sum_total;
  wire [35:0] db_sum_peak;
  wire [EXP_W-1:0] db_sum_exp;
  wire [15:0] db_rssi;
  wire [15:0] db_snr;

  // A capture takes its levels from one window, so it converts with K = 1
  wire [1:0] db_log2k = (state == `VRX_STATE_HEADER) ? 2'd0 : log2k;

  vrx_sync_db #(
      .SUM_TOTAL_W(48),
      .SUM_PEAK_W (36)
  ) u_db (
      .clk          (clk),
      .rst_n        (rst_n),
      .acc_start    (detect_acc_start | solve_acc_start),
      .acc_first    (detect_acc_first | solve_acc_start),
      .acc_total    (rec_total),
      .acc_peak     (rec_peak),
      .acc_exp      (rec_exp),
      .conv_start   (detect_conv_start | solve_conv_start),
      .conv_log2k   (db_log2k),
      .conv_sf      (sf),
      .sum_total_in (work_in[`VRX_CTX_SUM_TOTAL]),
      .sum_peak_in  (work_in[`VRX_CTX_SUM_PEAK]),
      .sum_exp_in   (work_in[`VRX_CTX_SUM_EXP]),
      .done         (db_done),
      .sum_total_out(db_sum_total),
      .sum_peak_out (db_sum_peak),
      .sum_exp_out  (db_sum_exp),
      .rssi         (db_rssi),
      .snr          (db_snr)
  );

  wire detect_write;
  wire detect_done;
  wire [CTX_W-1:0] detect_work;
  wire [PLAN_W-1:0] detect_plan;
  wire offset_write;
  wire offset_done;
  wire [CTX_W-1:0] offset_work;
  wire [PLAN_W-1:0] offset_plan;
  wire solve_write;
  wire solve_done;
  wire [CTX_W-1:0] solve_work;
  wire [PLAN_W-1:0] solve_plan;
  wire ofdm_write;
  wire ofdm_done;
  wire [CTX_W-1:0] ofdm_work;
  wire [PLAN_W-1:0] ofdm_plan;

  vrx_sync_detect u_detect (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start_detect),
      .work_in      (work_in),
      .rec_bin      (rec_bin),
      .rec_frac     (rec_frac),
      .rec_other    (rec_other),
      .rec_par      (rec_par),
      .rec_exp      (rec_exp),
      .rec_peak     (rec_peak),
      .db_acc_start (detect_acc_start),
      .db_acc_first (detect_acc_first),
      .db_conv_start(detect_conv_start),
      .db_done      (db_done),
      .db_sum_total (db_sum_total),
      .db_sum_peak  (db_sum_peak),
      .db_sum_exp   (db_sum_exp),
      .db_rssi      (db_rssi),
      .db_snr       (db_snr),
      .work_write   (detect_write),
      .work_out     (detect_work),
      .done         (detect_done),
      .plan_out     (detect_plan)
  );

  vrx_sync_offset u_offset (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_offset),
      .work_in   (work_in),
      .rec_bin   (rec_bin),
      .rec_frac  (rec_frac),
      .rec_early (rec_early),
      .rec_exp   (rec_exp),
      .rec_peak  (rec_peak),
      .work_write(offset_write),
      .work_out  (offset_work),
      .done      (offset_done),
      .plan_out  (offset_plan)
  );

  vrx_sync_solve u_solve (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start_solve),
      .work_in      (work_in),
      .rec_bin      (rec_bin),
      .rec_frac     (rec_frac),
      .rec_group    (rec_group),
      .rec_exp      (rec_exp),
      .rec_peak     (rec_peak),
      .cap_timestamp(cap_timestamp),
      .cap_index    (cap_index),
      .cfg_cap_k    (cfg_cap_k),
      .cfg_cap_thr  (cfg_cap_thr),
      .db_acc_start (solve_acc_start),
      .db_conv_start(solve_conv_start),
      .db_done      (db_done),
      .db_sum_total (db_sum_total),
      .db_sum_peak  (db_sum_peak),
      .db_sum_exp   (db_sum_exp),
      .db_rssi      (db_rssi),
      .db_snr       (db_snr),
      .work_write   (solve_write),
      .work_out     (solve_work),
      .done         (solve_done),
      .plan_out     (solve_plan)
  );

  vrx_sync_ofdm u_ofdm (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start_ofdm),
      .work_in   (work_in),
      .nu        (nu),
      .rec_fine  (rec_fine),
      .rec_drift (rec_drift),
      .work_write(ofdm_write),
      .work_out  (ofdm_work),
      .done      (ofdm_done),
      .plan_out  (ofdm_plan)
  );

  reg write_selected;
  reg done_selected;
  reg [CTX_W-1:0] work_selected;
  reg [PLAN_W-1:0] plan_selected;

  always @(*) begin
    case (unit_reg)
      U_DETECT: begin
        write_selected = detect_write;
        done_selected  = detect_done;
        work_selected  = detect_work;
        plan_selected  = detect_plan;
      end
      U_OFFSET: begin
        write_selected = offset_write;
        done_selected  = offset_done;
        work_selected  = offset_work;
        plan_selected  = offset_plan;
      end
      U_SOLVE: begin
        write_selected = solve_write;
        done_selected  = solve_done;
        work_selected  = solve_work;
        plan_selected  = solve_plan;
      end
      default: begin
        write_selected = ofdm_write;
        done_selected  = ofdm_done;
        work_selected  = ofdm_work;
        plan_selected  = ofdm_plan;
      end
    endcase
  end

  assign work_write = write_selected;
  assign done = done_selected;
  assign work_out = work_selected;
  assign plan_out = plan_selected;

endmodule

// Cover points of the receive steps: header failures, the E1 and E2 sign
// decision near the B/4 edges, and sample slips
`include "vrx_sync_ctx.vh"

module vrx_cover_sync (
    input logic        clk,
    input logic        rst_n,
    input logic        header_check,
    input logic        header_good,
    input logic        crc_ok,
    input logic        mod_ok,
    input logic        m_code_ok,
    input logic        reserved_ok,
    input logic        pad_set,
    input logic        sign_step,
    input logic        edge_saved,
    input logic [32:0] e2_level,
    input logic [32:0] e1_level,
    input logic        symbol_done,
    input logic        slip,
    input logic        repeat_sample,
    input logic [ 7:0] sigma_in,
    input logic [ 7:0] sigma_out
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A CRC that checks makes each field failure the only cause
  logic header_failed;
  logic sign_decided;

  assign header_failed = header_check && !header_good;
  assign sign_decided  = sign_step && edge_saved;

  cover_header_crc :
  cover property (header_failed && !crc_ok);
  cover_header_mod :
  cover property (header_failed && crc_ok && !mod_ok);
  cover_header_m_code :
  cover property (header_failed && crc_ok && !m_code_ok);
  cover_header_reserved :
  cover property (header_failed && crc_ok && !reserved_ok);
  cover_header_padding :
  cover property (header_failed && crc_ok && pad_set);

  cover_edge_e1 :
  cover property (sign_decided && e2_level < e1_level);
  cover_edge_e2 :
  cover property (sign_decided && e2_level > e1_level);
  cover_edge_tie :
  cover property (sign_decided && e2_level == e1_level);

  cover_slip :
  cover property (symbol_done && slip && sigma_out == sigma_in + 8'd1);
  cover_repeat :
  cover property (symbol_done && repeat_sample && sigma_out == sigma_in - 8'd1);

endmodule

bind vrx_sync_steps vrx_cover_sync u_cover_sync (
    .clk          (clk),
    .rst_n        (rst_n),
    .header_check (u_solve.step_reg == u_solve.S_HDR_CHECK),
    .header_good  (u_solve.header_good),
    .crc_ok       (u_solve.u_header.crc_ok),
    .mod_ok       (u_solve.u_header.mod_ok),
    .m_code_ok    (u_solve.u_header.m_code_ok),
    .reserved_ok  (u_solve.u_header.reserved_ok),
    .pad_set      (u_solve.pad),
    .sign_step    (u_offset.step_reg == u_offset.O_SIGN),
    .edge_saved   (u_offset.edge_saved),
    .e2_level     (u_offset.cmp_a_reg),
    .e1_level     (u_offset.cmp_b_reg),
    .symbol_done  (u_ofdm.done),
    .slip         (u_ofdm.slip),
    .repeat_sample(u_ofdm.repeat_sample),
    .sigma_in     (u_ofdm.sigma),
    .sigma_out    (u_ofdm.work_out[`VRX_CTX_SIGMA])
);

// Cover point of the paired jobs: an abort record held for the record of the
// pair's finished first window, which then retires the pair
module vrx_cover_sync_pair (
    input logic clk,
    input logic rst_n,
    input logic released
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  cover_pair_abort_held :
  cover property (released);

endmodule

bind vrx_sync_control vrx_cover_sync_pair u_cover_sync_pair (
    .clk     (clk),
    .rst_n   (rst_n),
    .released(proc_reg == P_CHECK && cur_held_reg && !cur_held_next)
);
